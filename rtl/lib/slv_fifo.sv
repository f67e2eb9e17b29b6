// =============================================================================
// slv_fifo.sv : synchronous FIFO with show-ahead read data
// =============================================================================

module slv_fifo #(
    parameter int unsigned WIDTH         = 32,
    parameter int unsigned DEPTH         = 4,
    parameter int unsigned RAM_MIN_DEPTH = 16,
    parameter int unsigned COUNT_W       = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               full,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);

  logic push_accept;
  logic pop_accept;

  assign push_accept = push && !full;
  assign pop_accept  = pop && !empty;

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_accept != pop_accept) begin
      count_q <= push_accept ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
    end
  end

  assign count = count_q;
  assign full  = (count_q == COUNT_W'(DEPTH));

  if (DEPTH < RAM_MIN_DEPTH) begin : g_flops

    // -------------------------------------------------------------------------
    // Register storage
    // -------------------------------------------------------------------------
    logic [DEPTH-1:0][WIDTH-1:0] slot_q;
    logic [PTR_W-1:0]            wr_ptr_q;
    logic [PTR_W-1:0]            rd_ptr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
      end else if (push_accept) begin
        wr_ptr_q <= (wr_ptr_q == LAST_SLOT) ? '0 : wr_ptr_q + PTR_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
      end else if (pop_accept) begin
        rd_ptr_q <= (rd_ptr_q == LAST_SLOT) ? '0 : rd_ptr_q + PTR_W'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (push_accept) begin
        slot_q[wr_ptr_q] <= push_data;
      end
    end

    // Read mux over the slots that exist, so that a depth that is not a power
    // of two has no read past the end.
    always_comb begin
      pop_data = slot_q[0];
      for (int slot = 1; slot < DEPTH; slot++) begin
        if (rd_ptr_q == PTR_W'(slot)) begin
          pop_data = slot_q[slot];
        end
      end
    end

    assign empty = (count_q == '0);

  end else begin : g_ram

    // -------------------------------------------------------------------------
    // RAM storage
    // -------------------------------------------------------------------------
    // Entries bypass the RAM while it holds none, and the RAM refills a
    // two-entry head queue, which hides its read latency at full rate.
    logic [  PTR_W-1:0] ram_wr_ptr_q;
    logic [  PTR_W-1:0] ram_rd_ptr_q;
    logic [COUNT_W-1:0] ram_count_q;
    logic               read_pending_q;
    logic               bypass;
    logic               ram_write;
    logic               ram_read;
    logic [  WIDTH-1:0] ram_rd_data;
    logic [        1:0] head_count_q;

    assign bypass    = push_accept && (ram_count_q == '0) && !read_pending_q &&
                       ((head_count_q != 2'd2) || pop_accept);
    assign ram_write = push_accept && !bypass;
    assign ram_read  = (ram_count_q != '0) &&
                       ((head_count_q + 2'(read_pending_q)) <= (2'd1 + 2'(pop_accept)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_wr_ptr_q <= '0;
      end else if (ram_write) begin
        ram_wr_ptr_q <= (ram_wr_ptr_q == LAST_SLOT) ? '0 : ram_wr_ptr_q + PTR_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_rd_ptr_q <= '0;
      end else if (ram_read) begin
        ram_rd_ptr_q <= (ram_rd_ptr_q == LAST_SLOT) ? '0 : ram_rd_ptr_q + PTR_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q <= '0;
      end else if (ram_write != ram_read) begin
        ram_count_q <= ram_write ? ram_count_q + COUNT_W'(1) : ram_count_q - COUNT_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pending_q <= 1'b0;
      end else begin
        read_pending_q <= ram_read;
      end
    end

    slv_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_write),
        .wr_addr(ram_wr_ptr_q),
        .wr_data(push_data),
        .rd_en  (ram_read),
        .rd_addr(ram_rd_ptr_q),
        .rd_data(ram_rd_data)
    );

    // -------------------------------------------------------------------------
    // Head queue
    // -------------------------------------------------------------------------
    logic [      1:0][WIDTH-1:0] head_slot_q;
    logic                        head_wr_ptr_q;
    logic                        head_rd_ptr_q;
    logic                        head_write;
    logic [WIDTH-1:0]            head_write_data;

    assign head_write      = bypass || read_pending_q;
    assign head_write_data = read_pending_q ? ram_rd_data : push_data;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_wr_ptr_q <= 1'b0;
      end else if (head_write) begin
        head_wr_ptr_q <= !head_wr_ptr_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_rd_ptr_q <= 1'b0;
      end else if (pop_accept) begin
        head_rd_ptr_q <= !head_rd_ptr_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_count_q <= '0;
      end else if (head_write != pop_accept) begin
        head_count_q <= head_write ? head_count_q + 2'd1 : head_count_q - 2'd1;
      end
    end

    always_ff @(posedge clk) begin
      if (head_write) begin
        head_slot_q[head_wr_ptr_q] <= head_write_data;
      end
    end

    assign pop_data = head_slot_q[head_rd_ptr_q];
    assign empty    = (head_count_q == '0);

  end

endmodule
