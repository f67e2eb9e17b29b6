// =============================================================================
// tb_texel_fetch.sv : texel fetch and AXI read against a memory model
// =============================================================================

`timescale 1ns / 1ps

module tb_texel_fetch
  import slv_pkg::*;
#(
    parameter int unsigned LANES_PER_EYE = 4,
    parameter int unsigned CACHE_KIB = 32
) ();

  localparam int unsigned LANES = LANES_PER_EYE;
  localparam int unsigned SLICE_LINES_MODEL =
      (CACHE_KIB * 1024 / LANES / LINE_BYTES < 16) ? 16 : CACHE_KIB * 1024 / LANES / LINE_BYTES;
  localparam longint WATCHDOG_IDLE = 40000;

  // Texel positions in fixed point with 10 fraction bits
  localparam int POSITION_FRAC_W = 10;
  localparam int TEXEL_ONE = 1 << POSITION_FRAC_W;

  // ---------------------------------------------------------------------------
  // Clock, reset and run state
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                       frame_fetch_invalidate;
  logic                       lane_fetch_valid;
  slv_pixel_tag_t             lane_fetch_tag;
  slv_sample_t    [LANES-1:0] lane_fetch_sample;
  logic           [      2:0] fetch_raygen_credit;
  logic           [LANES-1:0] fetch_axi_req_valid;
  logic           [LANES-1:0] axi_fetch_req_ready;
  slv_read_req_t  [LANES-1:0] fetch_axi_req;
  logic           [LANES-1:0] axi_fetch_beat_valid;
  slv_read_beat_t             axi_fetch_beat;
  logic                       fetch_out_head_valid;
  slv_pixel_tag_t             fetch_out_head_tag;
  logic                       out_fetch_ready;
  logic                       fetch_filter_valid;
  slv_pixel_tag_t             fetch_filter_tag;
  slv_footprint_t [LANES-1:0] fetch_filter_footprint;

  slv_texel_fetch #(
      .LANES_PER_EYE(LANES),
      .CACHE_KIB    (CACHE_KIB)
  ) u_texel_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .frame_fetch_invalidate(frame_fetch_invalidate),
      .lane_fetch_valid      (lane_fetch_valid),
      .lane_fetch_tag        (lane_fetch_tag),
      .lane_fetch_sample     (lane_fetch_sample),
      .fetch_raygen_credit   (fetch_raygen_credit),
      .fetch_axi_req_valid   (fetch_axi_req_valid),
      .axi_fetch_req_ready   (axi_fetch_req_ready),
      .fetch_axi_req         (fetch_axi_req),
      .axi_fetch_beat_valid  (axi_fetch_beat_valid),
      .axi_fetch_beat        (axi_fetch_beat),
      .fetch_out_head_valid  (fetch_out_head_valid),
      .fetch_out_head_tag    (fetch_out_head_tag),
      .out_fetch_ready       (out_fetch_ready),
      .fetch_filter_valid    (fetch_filter_valid),
      .fetch_filter_tag      (fetch_filter_tag),
      .fetch_filter_footprint(fetch_filter_footprint)
  );

  // Left eye lanes only; the other requesters stay idle
  logic          [REQUESTERS-1:0] unit_axi_req_valid;
  logic          [REQUESTERS-1:0] axi_unit_req_ready;
  slv_read_req_t [REQUESTERS-1:0] unit_axi_req;
  logic          [REQUESTERS-1:0] axi_unit_beat_valid;
  logic          [  AXI_ID_W-1:0] axi_arid;
  logic          [    ADDR_W-1:0] axi_araddr;
  logic          [ AXI_LEN_W-1:0] axi_arlen;
  logic          [           2:0] axi_arsize;
  logic          [           1:0] axi_arburst;
  logic                           axi_arlock;
  logic          [           3:0] axi_arcache;
  logic          [           2:0] axi_arprot;
  logic          [           3:0] axi_arqos;
  logic                           axi_arvalid;
  logic                           axi_arready;
  logic          [  AXI_ID_W-1:0] axi_rid;
  logic          [AXI_DATA_W-1:0] axi_rdata;
  logic          [           1:0] axi_rresp;
  logic                           axi_rlast;
  logic                           axi_rvalid;
  logic                           axi_rready;
  logic                           axi_event_error;
  logic                           axi_event_protocol;

  always_comb begin
    unit_axi_req_valid            = '0;
    unit_axi_req                  = '0;
    unit_axi_req_valid[LANES-1:0] = fetch_axi_req_valid;
    unit_axi_req[LANES-1:0]       = fetch_axi_req;
  end

  assign axi_fetch_req_ready  = axi_unit_req_ready[LANES-1:0];
  assign axi_fetch_beat_valid = axi_unit_beat_valid[LANES-1:0];

  slv_axi_read #(
      .LANES_PER_EYE(LANES)
  ) u_axi_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .unit_axi_req_valid (unit_axi_req_valid),
      .axi_unit_req_ready (axi_unit_req_ready),
      .unit_axi_req       (unit_axi_req),
      .axi_unit_beat_valid(axi_unit_beat_valid),
      .axi_unit_beat      (axi_fetch_beat),
      .axi_arid           (axi_arid),
      .axi_araddr         (axi_araddr),
      .axi_arlen          (axi_arlen),
      .axi_arsize         (axi_arsize),
      .axi_arburst        (axi_arburst),
      .axi_arlock         (axi_arlock),
      .axi_arcache        (axi_arcache),
      .axi_arprot         (axi_arprot),
      .axi_arqos          (axi_arqos),
      .axi_arvalid        (axi_arvalid),
      .axi_arready        (axi_arready),
      .axi_rid            (axi_rid),
      .axi_rdata          (axi_rdata),
      .axi_rresp          (axi_rresp),
      .axi_rlast          (axi_rlast),
      .axi_rvalid         (axi_rvalid),
      .axi_rready         (axi_rready),
      .axi_event_error    (axi_event_error),
      .axi_event_protocol (axi_event_protocol)
  );

  // ---------------------------------------------------------------------------
  // Memory contents
  // ---------------------------------------------------------------------------
  int epoch = 0;
  int error_permille = 0;
  int error_salt = 1;
  bit error_once         [longint];

  function automatic logic [31:0] mix(input logic [63:0] value);
    logic [63:0] h;
    h = value * 64'h9E37_79B9_7F4A_7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58_476D_1CE4_E5B9;
    h = h ^ (h >> 32);
    return h[31:0];
  endfunction

  function automatic logic [31:0] texel_value(input int at_epoch, input longint line,
                                              input int word);
    return mix({16'(at_epoch), 41'(line), 7'(word)});
  endfunction

  function automatic bit line_errors(input longint line);
    if (error_permille == 0) return 1'b0;
    return (mix({32'(error_salt), 32'(line)}) % 1000) < error_permille;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI memory slave
  // ---------------------------------------------------------------------------
  typedef struct {
    longint line;
    longint ready_at;
    int     error_beat;
  } read_t;

  int     latency_min = 100;
  int     latency_max = 425;
  int     arready_percent = 80;
  int     rvalid_percent = 90;
  int     outstanding = 0;
  int     outstanding_peak = 0;
  longint reads_issued = 0;
  read_t  read_queue           [16] [$];
  int     beat_index           [16];
  int     current_id = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arready <= 1'b0;
      axi_rvalid  <= 1'b0;
      axi_rid     <= '0;
      axi_rdata   <= '0;
      axi_rresp   <= '0;
      axi_rlast   <= 1'b0;
      outstanding <= 0;
      current_id  <= -1;
      for (int id = 0; id < 16; id++) begin
        read_queue[id].delete();
        beat_index[id] = 0;
      end
    end else begin
      // Address channel
      if (axi_arvalid && axi_arready) begin
        read_t read;
        if (axi_arlen != 8'd3 || axi_arsize != 3'd5 || axi_arburst != 2'd1 || axi_arcache != 4'b0011 ||
            axi_arlock != 1'b0 || axi_arprot != 3'd0 || axi_arqos != 4'd0 || axi_araddr[6:0] != 7'd0) begin
          $error("AR attributes wrong: len %0d size %0d burst %0d cache %b addr %h", axi_arlen,
                 axi_arsize, axi_arburst, axi_arcache, axi_araddr);
          errors++;
        end
        if (axi_arid >= LANES) begin
          $error("ARID %0d from an unused requester", axi_arid);
          errors++;
        end
        read.line = longint'(axi_araddr >> 7);
        read.ready_at = cycle + latency_min +
            (latency_max > latency_min ? $urandom_range(latency_max - latency_min) : 0);
        read.error_beat = -1;
        if (line_errors(read.line) || error_once.exists(read.line)) begin
          read.error_beat = $urandom_range(3);
          error_once.delete(read.line);
        end
        read_queue[axi_arid].push_back(read);
        reads_issued++;
      end
      axi_arready <= ($urandom_range(99) < arready_percent);

      // Read data channel, beats of different IDs interleaved at random
      if (axi_rvalid && axi_rready) begin
        beat_index[axi_rid]++;
        if (axi_rlast) begin
          void'(read_queue[axi_rid].pop_front());
          beat_index[axi_rid] = 0;
        end
      end
      if (!axi_rvalid || axi_rready) begin
        int candidates[$];
        candidates.delete();
        axi_rvalid <= 1'b0;
        for (int id = 0; id < 16; id++) begin
          if (read_queue[id].size() != 0 && read_queue[id][0].ready_at <= cycle) begin
            candidates.push_back(id);
          end
        end
        if (candidates.size() != 0 && $urandom_range(99) < rvalid_percent) begin
          int    id;
          int    beat;
          read_t read;
          id   = candidates[$urandom_range(candidates.size()-1)];
          read = read_queue[id][0];
          beat = beat_index[id];
          axi_rvalid <= 1'b1;
          axi_rid    <= AXI_ID_W'(id);
          axi_rlast  <= (beat == 3);
          axi_rresp  <= (read.error_beat == beat) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          for (int texel = 0; texel < 8; texel++) begin
            axi_rdata[texel*32+:32] <= texel_value(epoch, read.line, beat * 8 + texel);
          end
        end
      end

      // Reads outstanding, from address handshake to last beat
      outstanding <= outstanding + ((axi_arvalid && axi_arready) ? 1 : 0) -
                     ((axi_rvalid && axi_rready && axi_rlast) ? 1 : 0);
      if (outstanding > outstanding_peak) outstanding_peak <= outstanding;
      if (outstanding > int'(READ_LIMIT) || outstanding < 0) begin
        $error("%0d reads outstanding", outstanding);
        errors++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Texture layers, one per lane
  // ---------------------------------------------------------------------------
  typedef struct {
    longint base;
    int     width;
    int     height;
  } layer_t;

  layer_t layer[LANES];

  function automatic int tiles_per_row(input layer_t texture);
    return (texture.width + 7) / 8;
  endfunction

  function automatic longint line_of(input layer_t texture, input int x, input int y);
    return texture.base + longint'(y / 4) * tiles_per_row(texture) + x / 8;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected pixels
  // ---------------------------------------------------------------------------
  typedef struct {
    slv_pixel_tag_t             tag;
    slv_footprint_t [LANES-1:0] footprint;
    logic [LANES-1:0][3:0]      used;
  } expected_t;

  typedef struct {
    slv_pixel_tag_t                  tag;
    slv_sample_t [LANES-1:0] sample;
  } pixel_t;

  expected_t      expected_queue   [$];
  slv_pixel_tag_t head_queue       [$];
  pixel_t         pixel_queue      [$];
  bit             frame_bit = 1'b0;
  int             quad_count = 0;

  // Footprint of one lane from a fixed-point position
  task automatic make_sample(input int lane, input bit hit, input int position_x,
                             input int position_y, output slv_sample_t sample,
                             output slv_footprint_t footprint, output logic [3:0] used);
    int x;
    int y;
    int frac_x;
    int frac_y;
    layer_t texture;
    texture = layer[lane];
    x       = position_x >>> POSITION_FRAC_W;
    frac_x  = position_x & (TEXEL_ONE - 1);
    y       = position_y >>> POSITION_FRAC_W;
    frac_y  = position_y & (TEXEL_ONE - 1);
    if (position_x < 0) begin
      x      = 0;
      frac_x = 0;
    end
    if (x >= texture.width - 1) begin
      x      = texture.width - 1;
      frac_x = 0;
    end
    if (position_y < 0) begin
      y      = 0;
      frac_y = 0;
    end
    if (y >= texture.height - 1) begin
      y      = texture.height - 1;
      frac_y = 0;
    end
    sample               = '0;
    sample.hit           = hit;
    sample.attr          = slv_texture_attr_t'($urandom_range(15));
    sample.rank          = RANK_W'($urandom_range(3));
    sample.level         = LEVEL_W'($urandom_range(12));
    sample.line          = LINE_ADDR_W'(line_of(texture, x, y));
    sample.tiles_per_row = TILE_ROW_W'(tiles_per_row(texture));
    sample.x             = COORD_W'(x);
    sample.y             = COORD_W'(y);
    sample.frac_x        = FRAC_W'(frac_x);
    sample.frac_y        = FRAC_W'(frac_y);

    footprint            = '0;
    footprint.hit        = hit;
    footprint.attr       = sample.attr;
    footprint.rank       = sample.rank;
    footprint.frac_x     = sample.frac_x;
    footprint.frac_y     = sample.frac_y;
    used                 = '0;
    if (hit) begin
      for (int texel = 0; texel < 4; texel++) begin
        int tx;
        int ty;
        longint line;
        tx = x + (texel & 1);
        ty = y + (texel >> 1);
        used[texel] = ((texel & 1) == 0 || frac_x != 0) && ((texel >> 1) == 0 || frac_y != 0);
        if (used[texel]) begin
          line = line_of(texture, tx, ty);
          footprint.texel[texel] = (line_errors(line) || error_once.exists(line)) ? 32'd0 :
              texel_value(epoch, line, (ty % 4) * 8 + tx % 8);
        end
      end
    end
  endtask

  // One quad; positions[lane][pixel] hold fixed-point x and y
  task automatic push_quad(input int row, input int col, input int positions_x[LANES][4],
                           input int positions_y[LANES][4], input bit hits[LANES][4]);
    for (int pixel = 0; pixel < 4; pixel++) begin
      pixel_t    drive;
      expected_t expect_pixel;
      drive.tag            = '0;
      drive.tag.frame      = frame_bit;
      drive.tag.row        = COORD_W'(row + pixel / 2);
      drive.tag.col        = COORD_W'(col + pixel % 2);
      drive.tag.quad_pos   = slv_quad_pos_e'(pixel);
      drive.tag.first_pass = 1'b1;
      drive.tag.last_pass  = 1'b1;
      expect_pixel.tag     = drive.tag;
      for (int lane = 0; lane < LANES; lane++) begin
        make_sample(lane, hits[lane][pixel], positions_x[lane][pixel], positions_y[lane][pixel],
                    drive.sample[lane], expect_pixel.footprint[lane], expect_pixel.used[lane]);
      end
      pixel_queue.push_back(drive);
      expected_queue.push_back(expect_pixel);
      head_queue.push_back(drive.tag);
    end
    quad_count++;
  endtask

  // ---------------------------------------------------------------------------
  // Ray generator and lane model: whole quads against credits
  // ---------------------------------------------------------------------------
  int credits;
  int quad_pixel = 0;
  int gap_percent = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits           <= SKID_PIXELS;
      quad_pixel        <= 0;
      lane_fetch_valid  <= 1'b0;
      lane_fetch_tag    <= '0;
      lane_fetch_sample <= '0;
    end else begin
      int returned;
      int start;
      returned = int'(fetch_raygen_credit);
      start    = 0;
      lane_fetch_valid <= 1'b0;
      if (quad_pixel != 0 || (pixel_queue.size() >= 4 && credits >= 4 && $urandom_range(
              99
          ) >= gap_percent)) begin
        pixel_t drive;
        drive = pixel_queue.pop_front();
        lane_fetch_valid  <= 1'b1;
        lane_fetch_tag    <= drive.tag;
        lane_fetch_sample <= drive.sample;
        quad_pixel        <= (quad_pixel + 1) % 4;
        start = 1;
      end
      credits <= credits + returned - start;
    end
  end

  // ---------------------------------------------------------------------------
  // Pixel buffer model and output checks
  // ---------------------------------------------------------------------------
  int     ready_percent = 80;
  longint pixels_out = 0;
  longint last_progress = 0;
  longint texels_checked = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_fetch_ready <= 1'b0;
    end else begin
      out_fetch_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && fetch_out_head_valid) begin
      if (head_queue.size() == 0) begin
        $error("head pixel shown with none expected");
        errors++;
      end else if (fetch_out_head_tag != head_queue[0]) begin
        $error("head tag %p, expected %p", fetch_out_head_tag, head_queue[0]);
        errors++;
      end
      if (out_fetch_ready && head_queue.size() != 0) void'(head_queue.pop_front());
    end
  end

  always @(posedge clk) begin
    if (rst_n && fetch_filter_valid) begin
      expected_t expect_pixel;
      pixels_out++;
      last_progress = cycle;
      if (expected_queue.size() == 0) begin
        $error("footprint with none expected");
        errors++;
      end else begin
        expect_pixel = expected_queue.pop_front();
        if (fetch_filter_tag != expect_pixel.tag) begin
          $error("tag %p, expected %p", fetch_filter_tag, expect_pixel.tag);
          errors++;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          slv_footprint_t got;
          slv_footprint_t want;
          got  = fetch_filter_footprint[lane];
          want = expect_pixel.footprint[lane];
          if (got.hit != want.hit || got.attr != want.attr || got.rank != want.rank ||
              got.frac_x != want.frac_x || got.frac_y != want.frac_y) begin
            $error("lane %0d pixel (%0d, %0d): fields differ", lane, want.hit,
                   expect_pixel.tag.col);
            errors++;
          end
          for (int texel = 0; texel < 4; texel++) begin
            if (expect_pixel.used[lane][texel]) begin
              texels_checked++;
              if (got.texel[texel] !== want.texel[texel]) begin
                if (errors < 20) begin
                  $error("lane %0d pixel (%0d, %0d) texel %0d: %h, expected %h", lane,
                         expect_pixel.tag.col, expect_pixel.tag.row, texel, got.texel[texel],
                         want.texel[texel]);
                end
                errors++;
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus patterns
  // ---------------------------------------------------------------------------
  int positions_x[LANES][4];
  int positions_y[LANES][4];
  bit hits[LANES][4];

  task automatic random_layers(input int max_size);
    for (int lane = 0; lane < LANES; lane++) begin
      layer[lane].base   = longint'($urandom_range(1 << 20)) + (longint'(lane) << 24);
      layer[lane].width  = 1 + $urandom_range(max_size - 1);
      layer[lane].height = 1 + $urandom_range(max_size - 1);
    end
  endtask

  task automatic square_layers(input int size, input longint base = 4096);
    for (int lane = 0; lane < LANES; lane++) begin
      layer[lane].base   = (longint'(lane) << 24) + base;
      layer[lane].width  = size;
      layer[lane].height = size;
    end
  endtask

  // Raster of quads in row pairs, texels per pixel as scale / TEXEL_ONE
  task automatic raster_quads(input int width, input int height, input int scale,
                              input int hit_percent, input bit stagger = 1'b0);
    for (int row = 0; row < height; row += 2) begin
      for (int col = 0; col < width; col += 2) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int offset_x;
          int offset_y;
          offset_x = 149 + lane * 1200;
          offset_y = stagger ? 327 + (lane % 2) * 2 * TEXEL_ONE : 327 + lane * 680;
          for (int pixel = 0; pixel < 4; pixel++) begin
            positions_x[lane][pixel] = (col + pixel % 2) * scale + offset_x - TEXEL_ONE / 2;
            positions_y[lane][pixel] = (row + pixel / 2) * scale + offset_y - TEXEL_ONE / 2;
            hits[lane][pixel]        = ($urandom_range(99) < hit_percent);
          end
        end
        push_quad(row, col, positions_x, positions_y, hits);
      end
    end
  endtask

  // Footprints anywhere in the texture, edges and zero fractions included
  task automatic random_quads(input int quads, input int spread);
    for (int quad = 0; quad < quads; quad++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int centre_x;
        int centre_y;
        centre_x = $urandom_range(layer[lane].width * TEXEL_ONE + 2 * TEXEL_ONE) - TEXEL_ONE;
        centre_y = $urandom_range(layer[lane].height * TEXEL_ONE + 2 * TEXEL_ONE) - TEXEL_ONE;
        for (int pixel = 0; pixel < 4; pixel++) begin
          int choice;
          choice = $urandom_range(11);
          positions_x[lane][pixel] = centre_x + int'($urandom_range(spread * 2)) - spread;
          positions_y[lane][pixel] = centre_y + int'($urandom_range(spread * 2)) - spread;
          if (choice == 0) positions_x[lane][pixel] = positions_x[lane][pixel] & ~(TEXEL_ONE - 1);
          if (choice == 1) positions_y[lane][pixel] = positions_y[lane][pixel] & ~(TEXEL_ONE - 1);
          if (choice == 2) positions_x[lane][pixel] = (layer[lane].width - 1) * TEXEL_ONE + 69;
          if (choice == 3) positions_y[lane][pixel] = -160;
          if (choice == 4)
            positions_x[lane][pixel] = (positions_x[lane][pixel] | 7 * TEXEL_ONE) | 1;
          if (choice == 5)
            positions_y[lane][pixel] = (positions_y[lane][pixel] | 3 * TEXEL_ONE) | 1;

          // Smallest fraction at the tile's last column or row
          if (choice == 6)
            positions_x[lane][pixel] = ((positions_x[lane][pixel] | 7 * TEXEL_ONE) &
                                        ~(TEXEL_ONE - 1)) | 1;
          if (choice == 7)
            positions_y[lane][pixel] = ((positions_y[lane][pixel] | 3 * TEXEL_ONE) &
                                        ~(TEXEL_ONE - 1)) | 1;
          hits[lane][pixel] = ($urandom_range(9) != 0);
        end
      end
      push_quad(2 * (quad / 64), 2 * (quad % 64), positions_x, positions_y, hits);
    end
  endtask

  // Line X, the last lookup of a quad with eight lines, is looked up again by
  // the next quad one, two or three clocks after its miss
  task automatic reuse_after_miss(input int distance, input int round);
    int tile_x[4];
    for (int pixel = 0; pixel < 4; pixel++) tile_x[pixel] = (round * 12 + pixel * 2) * 8;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pixel = 0; pixel < 4; pixel++) begin
        positions_x[lane][pixel] = (tile_x[pixel] + 7) * TEXEL_ONE + TEXEL_ONE / 2;
        positions_y[lane][pixel] = TEXEL_ONE;
        hits[lane][pixel]        = 1'b1;
      end
    end
    push_quad(0, 0, positions_x, positions_y, hits);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pixel = 0; pixel < 4; pixel++) begin
        positions_x[lane][pixel] = (pixel == distance - 1) ? (tile_x[3] + 10) * TEXEL_ONE
                                                           : (tile_x[3] + 24 + 8 * pixel) * TEXEL_ONE;
        positions_y[lane][pixel] = TEXEL_ONE;
      end
    end
    push_quad(0, 2, positions_x, positions_y, hits);
  endtask

  // Rows of 256 pixels at 0.866 texels per pixel, lane k rolled by 15 k
  // degrees. A layer whose row pairs touch on average at most 7/8 of the
  // slice's lines must have each line read once, within 5%.
  localparam int ROLLED_WIDTH = 256;
  localparam int ROLLED_ROWS = 32;
  localparam real ROLLED_TEXELS = 0.866;
  localparam real REREAD_LIMIT = 1.05;

  bit     rolled_counting = 1'b0;
  longint rolled_reads           [LANES];

  always @(posedge clk) begin
    if (rolled_counting) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (fetch_axi_req_valid[lane] && axi_fetch_req_ready[lane]) rolled_reads[lane]++;
      end
    end
  end

  task automatic rolled_layers();
    bit  lines_seen  [LANES] [longint];
    int  row_pair_sum[LANES];
    real angle       [LANES];

    square_layers(512, 1 << 20);
    pulse_invalidate();
    frame_bit = !frame_bit;
    for (int lane = 0; lane < LANES; lane++) begin
      angle[lane]        = 3.14159265358979 / 12.0 * (lane % 4);
      row_pair_sum[lane] = 0;
      rolled_reads[lane] = 0;
    end
    rolled_counting = 1'b1;

    for (int row = 0; row < ROLLED_ROWS; row += 2) begin
      bit row_pair_lines[LANES][longint];
      for (int col = 0; col < ROLLED_WIDTH; col += 2) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int pixel = 0; pixel < 4; pixel++) begin
            real across;
            real down;
            int  x;
            int  y;
            across = ROLLED_TEXELS * (col + pixel % 2 + 0.5 - ROLLED_WIDTH / 2);
            down = ROLLED_TEXELS * (row + pixel / 2 + 0.5 - ROLLED_ROWS / 2);
            positions_x[lane][pixel] = 256 * TEXEL_ONE +
                int'(TEXEL_ONE * (across * $cos(angle[lane]) - down * $sin(angle[lane])));
            positions_y[lane][pixel] = 256 * TEXEL_ONE +
                int'(TEXEL_ONE * (across * $sin(angle[lane]) + down * $cos(angle[lane])));
            hits[lane][pixel] = 1'b1;

            // Lines of the bilinear footprint
            x = positions_x[lane][pixel] >>> POSITION_FRAC_W;
            y = positions_y[lane][pixel] >>> POSITION_FRAC_W;
            for (int texel = 0; texel < 4; texel++) begin
              if (((texel & 1) == 0 || (positions_x[lane][pixel] & (TEXEL_ONE - 1)) != 0) &&
                  ((texel >> 1) == 0 || (positions_y[lane][pixel] & (TEXEL_ONE - 1)) != 0)) begin
                longint line;
                line = line_of(layer[lane], x + (texel & 1), y + (texel >> 1));
                lines_seen[lane][line] = 1'b1;
                row_pair_lines[lane][line] = 1'b1;
              end
            end
          end
        end
        push_quad(row, col, positions_x, positions_y, hits);
      end
      for (int lane = 0; lane < LANES; lane++) row_pair_sum[lane] += row_pair_lines[lane].num();
    end
    wait_drained("rolled layers");
    rolled_counting = 1'b0;

    for (int lane = 0; lane < LANES; lane++) begin
      real reads_per_line;
      real row_pair_lines;
      reads_per_line = real'(rolled_reads[lane]) / real'(lines_seen[lane].num());
      row_pair_lines = real'(row_pair_sum[lane]) / real'(ROLLED_ROWS / 2);
      $display(
          "rolled layers: lane %0d at %0d degrees, %0d lines in view, %0.1f per row pair, %0d reads, %0.2f reads per line",
          lane, 15 * (lane % 4), lines_seen[lane].num(), row_pair_lines, rolled_reads[lane],
          reads_per_line);
      // +reread_unchecked reports the reads without holding them to the limit,
      // which fetch_reread checks on the same run
      if (row_pair_lines * 8.0 <= real'(SLICE_LINES_MODEL * 7) && reads_per_line > REREAD_LIMIT)
      begin
        if (!$test$plusargs("reread_unchecked")) begin
          $error("lane %0d: %0.2f reads per line at %0.1f lines per row pair in a %0d-line slice",
                 lane, reads_per_line, row_pair_lines, SLICE_LINES_MODEL);
          errors++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  task automatic wait_drained(input string phase);
    last_progress = cycle;
    while (expected_queue.size() != 0 || pixel_queue.size() != 0) begin
      @(posedge clk);
      if (cycle - last_progress > WATCHDOG_IDLE) begin
        $error("%s: no progress for %0d cycles, %0d pixels outstanding", phase, WATCHDOG_IDLE,
               expected_queue.size());
        errors++;
        $display("FAIL tb_texel_fetch");
        $finish;
      end
    end
    repeat (20) @(posedge clk);
    $display("%s: done at cycle %0d, %0d pixels, %0d errors", phase, cycle, pixels_out, errors);
  endtask

  task automatic pulse_invalidate();
    @(posedge clk);
    frame_fetch_invalidate <= 1'b1;
    @(posedge clk);
    frame_fetch_invalidate <= 1'b0;
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    expected_queue.delete();
    head_queue.delete();
    pixel_queue.delete();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Memory is rewritten at the moment the tags are dropped, so a fill still in
  // flight or a lookup of the old frame made after it would read new texels
  bit epoch_pending = 1'b0;

  always @(posedge clk) begin
    if (u_texel_fetch.invalidate && epoch_pending) begin
      epoch         <= epoch + 1;
      epoch_pending <= 1'b0;
    end
  end

  longint stat_fifo_empty, stat_head_wait, stat_tag_stall, stat_skid_empty, stat_cycles;
  always @(posedge clk) begin
    if (rst_n) begin
      stat_cycles++;
      if (u_texel_fetch.latency_empty) stat_fifo_empty++;
      if (!u_texel_fetch.latency_empty && !u_texel_fetch.head_released) stat_head_wait++;
      if (!u_texel_fetch.advance) stat_tag_stall++;
      if (u_texel_fetch.skid_empty) stat_skid_empty++;
    end
  end

  // Lookups of lane 0 that repeat a miss made one, two or three clocks before
  int                     reuse_seen        [4];
  logic [LINE_ADDR_W-1:0] miss_line_history [4];
  bit                     miss_history_valid[4];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int distance = 0; distance < 4; distance++) miss_history_valid[distance] <= 1'b0;
    end else begin
      if (u_texel_fetch.g_lane[0].u_tag.lookup_s2) begin
        for (int distance = 1; distance < 4; distance++) begin
          if (miss_history_valid[distance] && miss_line_history[distance] == u_texel_fetch.g_lane[0].u_tag.line_s2) begin
            reuse_seen[distance]++;
          end
        end
      end
      for (int distance = 2; distance < 4; distance++) begin
        miss_line_history[distance]  <= miss_line_history[distance-1];
        miss_history_valid[distance] <= miss_history_valid[distance-1];
      end
      miss_line_history[1]  <= u_texel_fetch.g_lane[0].u_tag.line_s2;
      miss_history_valid[1] <= u_texel_fetch.g_lane[0].u_tag.alloc;
    end
  end

  // Rate measurement
  longint window_start_cycle;
  longint window_start_pixels;
  real    pixel_rate;

  task automatic measure_rate(input bit stagger, input longint base, input string name);
    square_layers(256, base);
    raster_quads(128, 96, TEXEL_ONE, 100, stagger);
    wait (pixels_out >= window_start_pixels + 4000);
    window_start_cycle = cycle;
    window_start_pixels = pixels_out;
    stat_cycles = 0;
    stat_fifo_empty = 0;
    stat_head_wait = 0;
    stat_tag_stall = 0;
    stat_skid_empty = 0;
    wait (expected_queue.size() < 1000);
    pixel_rate = real'(pixels_out - window_start_pixels) / real'(cycle - window_start_cycle);
    $display(
        "rate window of %0d cycles: FIFO empty %0d, head waiting %0d, tag stalled %0d, skid empty %0d",
        stat_cycles, stat_fifo_empty, stat_head_wait, stat_tag_stall, stat_skid_empty);
    wait_drained(name);
    window_start_pixels = pixels_out;
    $display("%s: %0.3f pixels per clock at latency 425, peak %0d reads outstanding", name,
             pixel_rate, outstanding_peak);
  endtask

  initial begin
    frame_fetch_invalidate = 1'b0;
    $display("tb_texel_fetch: %0d lanes, %0d KiB, %0d lines per slice", LANES, CACHE_KIB,
             SLICE_LINES_MODEL);
    reset_dut();

    // Random footprints with random latency, backpressure and error lines
    random_layers(200);
    error_permille = 20;
    random_quads(600, 1200);
    wait_drained("random footprints");
    error_permille = 0;

    // Wide spread: sixteen lines per quad fill the slice and stall the tags
    latency_min = 300;
    latency_max = 425;
    random_quads(200, 8000);
    wait_drained("scattered footprints");
    latency_min   = 100;

    // Lines looked up again one, two and three clocks after their miss
    ready_percent = 100;
    square_layers(1024);
    for (int round = 0; round < 6; round++) begin
      reuse_after_miss(1 + round % 3, round);
      wait_drained($sformatf("reuse after miss, round %0d", round));
    end
    $display("lookups repeating a miss after 1, 2 and 3 clocks: %0d, %0d, %0d", reuse_seen[1],
             reuse_seen[2], reuse_seen[3]);
    if (reuse_seen[1] == 0 || reuse_seen[2] == 0 || reuse_seen[3] == 0) begin
      $error("a repeat lookup one, two or three clocks after a miss was not exercised");
      errors++;
    end

    // Magnification at 8 pixels per texel
    ready_percent = 70;
    square_layers(64);
    raster_quads(64, 32, TEXEL_ONE / 8, 95);
    wait_drained("magnification");

    // A line that failed is read again by a later sample
    square_layers(64, 1 << 22);
    error_once[line_of(layer[0], 8, 8)] = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pixel = 0; pixel < 4; pixel++) begin
        positions_x[lane][pixel] = 8 * TEXEL_ONE + TEXEL_ONE / 4 * pixel;
        positions_y[lane][pixel] = 8 * TEXEL_ONE;
        hits[lane][pixel]        = 1'b1;
      end
    end
    push_quad(0, 0, positions_x, positions_y, hits);
    wait_drained("error response");
    push_quad(0, 2, positions_x, positions_y, hits);
    wait_drained("read after error");

    // Memory rewritten between frames
    square_layers(128, 1 << 23);
    raster_quads(32, 16, TEXEL_ONE, 100);
    wait_drained("frame before rewrite");
    raster_quads(32, 24, TEXEL_ONE, 100);
    wait (pixel_queue.size() == 0);
    epoch_pending = 1'b1;
    pulse_invalidate();
    frame_bit = !frame_bit;
    begin
      int saved_epoch;
      saved_epoch = epoch;
      epoch = saved_epoch + 1;
      raster_quads(32, 16, TEXEL_ONE, 100);
      epoch = saved_epoch;
    end
    wait_drained("frame after rewrite");

    // Reset in mid-traffic, then a clean run
    random_quads(100, 800);
    repeat (300) @(posedge clk);
    reset_dut();
    epoch = 0;
    random_layers(100);
    random_quads(200, 800);
    wait_drained("after reset");
    window_start_pixels = pixels_out;

    // Rate with memory latency of 425 cycles at one texel per pixel, with the
    // layers' tile rows aligned and then staggered by two texel rows
    latency_min         = 425;
    latency_max         = 425;
    arready_percent     = 100;
    rvalid_percent      = 100;
    ready_percent       = 100;
    measure_rate(1'b0, 1 << 21, "aligned layers");
    measure_rate(1'b1, 1 << 22, "staggered layers");

    // A slice below 64 lines cannot hold the lines that a full latency FIFO
    // pins at this width, so the rate is only reported there
    if (SLICE_LINES_MODEL >= 64 && pixel_rate < 0.98) begin
      $error("pixel rate %0.3f below one pixel per clock", pixel_rate);
      errors++;
    end

    // Reads per line in view for layers rolled 0, 15, 30 and 45 degrees
    latency_min     = 100;
    latency_max     = 425;
    arready_percent = 80;
    rvalid_percent  = 90;
    rolled_layers();

    $display("%0d texels checked", texels_checked);
    if (errors == 0) $display("PASS tb_texel_fetch");
    else $display("FAIL tb_texel_fetch: %0d errors", errors);
    $finish;
  end

  // Whole-run watchdog
  initial begin
    #(2 * 3_000_000);
    $error("run did not finish");
    $display("FAIL tb_texel_fetch");
    $finish;
  end

endmodule
