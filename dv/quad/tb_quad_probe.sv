// Lane port of a chip instance as tgr_agg sees it

// Bound into every tgr_top. A copy inside the chip takes the first digit
// after the chip's name in its path as its instance number and publishes
// the port in tb_quad_pkg; the standalone instances publish nothing.
module tb_quad_probe
  import tb_quad_pkg::*;
(
    input logic                  i_clk,
    input logic                  o_lane_valid,
    input logic [BLOCK_BITS-1:0] o_lane_block,
    input logic                  i_lane_ready,
    input logic                  i_lane_raw,
    input logic                  o_lane_raw
);

  int index = -1;

  // Instance number inside the chip, or -1
  function automatic int chip_index(string path);
    for (int i = 0; i + 7 <= path.len(); i++) begin
      if (path.substr(i, i + 6) != ".u_dut.") continue;
      for (int j = i + 7; j < path.len(); j++) begin
        if (path[j] >= "0" && path[j] <= "9") return int'(path[j]) - int'("0");
      end
    end
    return -1;
  endfunction

  initial begin
    string path;
    path  = $sformatf("%m");
    index = chip_index(path);
    if (index >= INSTANCES) index = -1;
    if (index >= 0 && probe_paths[index].len() != 0) begin
      tb_pkg::check(0, $sformatf(
                    "lane probes %s and %s claim chip instance %0d", probe_paths[index], path, index
                    ));
    end
    if (index >= 0) probe_paths[index] = path;
  end

  // Sample between the edges, where the port holds its values for the next edge
  always @(negedge i_clk) begin
    if (index >= 0) begin
      probe_valid[index]   = o_lane_valid;
      probe_ready[index]   = i_lane_ready;
      probe_block[index]   = o_lane_block;
      probe_raw[index]     = o_lane_raw;
      probe_raw_req[index] = i_lane_raw;
    end
  end

endmodule

bind tgr_top tb_quad_probe u_lane_probe (
    .i_clk       (i_clk),
    .o_lane_valid(o_lane_valid),
    .o_lane_block(o_lane_block),
    .i_lane_ready(i_lane_ready),
    .i_lane_raw  (i_lane_raw),
    .o_lane_raw  (o_lane_raw)
);
