// Crossing directory and link RAM

module tgr_bucket
  import tgr_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic       [NUM_GROUPS-1:0]              i_op_valid,
    input  bucket_op_t [NUM_GROUPS-1:0]              i_op,
    output logic       [NUM_GROUPS-1:0]              o_dec_valid,
    output decide_t    [NUM_GROUPS-1:0]              o_dec,
    input  logic       [NUM_GROUPS-1:0]              i_pf_valid,
    input  logic       [NUM_GROUPS-1:0][ENTRY_W-1:0] i_pf_entry,
    input  logic       [NUM_GROUPS-1:0]              i_pf_follow,
    output logic       [NUM_GROUPS-1:0]              o_pf_grant,
    input  logic       [NUM_GROUPS-1:0]              i_wk_valid,
    input  logic       [NUM_GROUPS-1:0][ENTRY_W-1:0] i_wk_entry,
    output logic       [NUM_GROUPS-1:0]              o_wk_grant,
    output logic       [NUM_GROUPS-1:0][ENTRY_W-1:0] o_lnk_next,
    output logic       [NUM_GROUPS-1:0]              o_lnk_single,
    output logic       [NUM_GROUPS-1:0]              o_lnk_double,
    input  logic       [NUM_GROUPS-1:0]              i_pf_expect,
    input  logic       [NUM_GROUPS-1:0]              i_sw_valid,
    input  logic       [NUM_GROUPS-1:0][ENTRY_W-1:0] i_sw_entry,
    input  logic       [NUM_GROUPS-1:0][ENTRY_W-1:0] i_sw_next,
    output logic       [NUM_GROUPS-1:0]              o_sw_ready,
    output logic       [NUM_GROUPS-1:0]              o_corrected,
    output logic       [NUM_GROUPS-1:0]              o_uncorrectable
);

  // One bucket per group
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    tgr_bucket_group u_group (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_op_valid     (i_op_valid[g]),
        .i_op           (i_op[g]),
        .o_dec_valid    (o_dec_valid[g]),
        .o_dec          (o_dec[g]),
        .i_pf_valid     (i_pf_valid[g]),
        .i_pf_entry     (i_pf_entry[g]),
        .i_pf_follow    (i_pf_follow[g]),
        .o_pf_grant     (o_pf_grant[g]),
        .i_wk_valid     (i_wk_valid[g]),
        .i_wk_entry     (i_wk_entry[g]),
        .o_wk_grant     (o_wk_grant[g]),
        .o_lnk_next     (o_lnk_next[g]),
        .o_lnk_single   (o_lnk_single[g]),
        .o_lnk_double   (o_lnk_double[g]),
        .i_pf_expect    (i_pf_expect[g]),
        .i_sw_valid     (i_sw_valid[g]),
        .i_sw_entry     (i_sw_entry[g]),
        .i_sw_next      (i_sw_next[g]),
        .o_sw_ready     (o_sw_ready[g]),
        .o_corrected    (o_corrected[g]),
        .o_uncorrectable(o_uncorrectable[g])
    );
  end

  // Assertions
`ifndef SYNTHESIS
  a_op_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_op_valid))
  else $error("tgr_bucket: unknown op valid");
`endif

endmodule
