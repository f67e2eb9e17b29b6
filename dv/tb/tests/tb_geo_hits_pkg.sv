// =============================================================================
// tb_geo_hits_pkg.sv : every layer hit by the model sampled by a lane
// =============================================================================

package tb_geo_hits_pkg;

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  bit sampled[longint];
  longint expected_hits = 0;
  longint missing_hits = 0;
  longint covered_hits = 0;

  function automatic longint hit_key(input int frame, input int eye, input int row, input int col,
                                     input int layer);
    return (((longint'(frame) * 2 + eye) * 4096 + row) * 4096 + col) * LAYER_LIMIT + layer;
  endfunction

  // Lane sample with a hit, placed in its frame as the scoreboard places it,
  // and its layer found by the texture that holds its line
  function automatic void record(input int eye, input int row, input int col,
                                 input slv_sample_t sample);
    int              frame;
    longint unsigned line;
    longint unsigned first;
    tb_layer_t       layer;
    frame = (sb.display_line <= row && sb.display_line < sb.timing.height) ? sb.display_frame
        : sb.display_frame + 1;
    if (sb.mode_of(frame) != MODE_PRODUCED || !sb.frame_cfg.exists(frame)) return;
    line = longint'(sample.line);
    for (int n = 0; n < LAYER_LIMIT; n++) begin
      layer = sb.frame_cfg[frame].layer[n];
      if (!layer.enable || !layer.eye_mask[eye]) continue;
      first = layer.tex_base / 128;
      if (line >= first && line < first + texture_lines(layer.w0, layer.h0, layer.levels))
        sampled[hit_key(frame, eye, row, col, n)] = 1'b1;
    end
  endfunction

  // A higher kept opaque quad that holds the pixel may have culled the
  // layer, because the model keeps layers behind a cover whose cull is in
  // doubt
  function automatic bit may_be_culled(input slv_tb_rowpair rp, input slv_tb_cfg cfg,
                                       input int index, input int n);
    tb_lane_expect_t front;
    for (int k = n + 1; k < LAYER_LIMIT; k++) begin
      front = rp.lane[index*LAYER_LIMIT+k];
      if (front.listed && front.in_rect && !cfg.layer[k].cylinder && !cfg.layer[k].use_alpha)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every pixel and layer that the model keeps for certain and hits inside,
  // away from the edges, must have had a lane sample. Eyes that filled any
  // slot with the background are left out, because their skipped row pairs
  // have no samples.
  function automatic void check_whole_eyes();
    bit              eyes_checked[EYES];
    slv_tb_rowpair   rp;
    tb_lane_expect_t wanted;
    int              row;
    int              col;
    for (int e = 0; e < EYES; e++)
    eyes_checked[e] = sb.underflow_cycles[e] == 0 && sb.background_slots[e] == 0;
    foreach (sb.rowpair[key]) begin
      rp = sb.rowpair[key];
      if (rp == null || !eyes_checked[rp.eye] || !sb.frame_cfg.exists(rp.frame)) continue;
      for (int index = 0; index < 2 * rp.width; index++) begin
        row = rp.row + index / rp.width;
        col = index % rp.width;
        for (int n = 0; n < LAYER_LIMIT; n++) begin
          wanted = rp.lane[index*LAYER_LIMIT+n];
          if (!wanted.listed || wanted.maybe || !wanted.in_rect || wanted.near_edge) continue;
          expected_hits++;
          if (sampled.exists(hit_key(rp.frame, rp.eye, row, col, n))) continue;
          if (may_be_culled(rp, sb.frame_cfg[rp.frame], index, n)) begin
            covered_hits++;
            continue;
          end
          missing_hits++;
          sb.error($sformatf(
                   "eye %0d frame %0d pixel (%0d, %0d) layer %0d: hit inside at (u %0.3f, v %0.3f), no lane sampled it",
                   rp.eye,
                   rp.frame,
                   col,
                   row,
                   n,
                   wanted.u,
                   wanted.v
                   ), "hit not sampled");
        end
      end
    end
    $display(
        "FIGURE hits kept by the model %0d, not sampled %0d, not sampled under an opaque quad %0d",
        expected_hits, missing_hits, covered_hits);
  endfunction

endpackage
