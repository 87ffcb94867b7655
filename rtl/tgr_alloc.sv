// Entry allocator and hit buffer

module tgr_alloc
  import tgr_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_stream_valid[NUM_GROUPS],
    input  stream_item_t               i_stream_item [NUM_GROUPS],
    output logic                       o_stream_ready[NUM_GROUPS],
    output logic         [COUNT_W-1:0] o_free_count  [NUM_GROUPS],
    output logic                       o_op_valid    [NUM_GROUPS],
    output bucket_op_t                 o_op          [NUM_GROUPS],
    output logic                       o_pf_valid    [NUM_GROUPS],
    output logic         [ENTRY_W-1:0] o_pf_entry    [NUM_GROUPS],
    output logic                       o_pf_follow   [NUM_GROUPS],
    input  logic                       i_pf_grant    [NUM_GROUPS],
    input  logic         [ENTRY_W-1:0] i_lnk_next    [NUM_GROUPS],
    input  logic                       i_lnk_double  [NUM_GROUPS],
    output logic                       o_pf_expect   [NUM_GROUPS],
    output logic                       o_sw_valid    [NUM_GROUPS],
    output logic         [ENTRY_W-1:0] o_sw_entry    [NUM_GROUPS],
    output logic         [ENTRY_W-1:0] o_sw_next     [NUM_GROUPS],
    input  logic                       i_sw_ready    [NUM_GROUPS],
    input  logic                       i_spl_valid   [NUM_GROUPS],
    input  list_t                      i_spl_list    [NUM_GROUPS],
    output logic                       o_spl_ready   [NUM_GROUPS],
    input  logic                       i_rd_valid    [NUM_GROUPS],
    input  logic         [ENTRY_W-1:0] i_rd_entry    [NUM_GROUPS],
    output logic                       o_rd_grant    [NUM_GROUPS],
    output hit_t                       o_rd_data     [NUM_GROUPS],
    output logic                       o_drop        [NUM_GROUPS],
    output logic         [COUNT_W-1:0] o_leak        [NUM_GROUPS],
    output logic                       o_flist_error
);

  logic [NUM_GROUPS-1:0] flist_error;

  // One allocator per group
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    tgr_alloc_group u_group (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_stream_valid(i_stream_valid[g]),
        .i_stream_item (i_stream_item[g]),
        .o_stream_ready(o_stream_ready[g]),
        .o_free_count  (o_free_count[g]),
        .o_op_valid    (o_op_valid[g]),
        .o_op          (o_op[g]),
        .o_pf_valid    (o_pf_valid[g]),
        .o_pf_entry    (o_pf_entry[g]),
        .o_pf_follow   (o_pf_follow[g]),
        .i_pf_grant    (i_pf_grant[g]),
        .i_lnk_next    (i_lnk_next[g]),
        .i_lnk_double  (i_lnk_double[g]),
        .o_pf_expect   (o_pf_expect[g]),
        .o_sw_valid    (o_sw_valid[g]),
        .o_sw_entry    (o_sw_entry[g]),
        .o_sw_next     (o_sw_next[g]),
        .i_sw_ready    (i_sw_ready[g]),
        .i_spl_valid   (i_spl_valid[g]),
        .i_spl_list    (i_spl_list[g]),
        .o_spl_ready   (o_spl_ready[g]),
        .i_rd_valid    (i_rd_valid[g]),
        .i_rd_entry    (i_rd_entry[g]),
        .o_rd_grant    (o_rd_grant[g]),
        .o_rd_data     (o_rd_data[g]),
        .o_drop        (o_drop[g]),
        .o_leak        (o_leak[g]),
        .o_flist_error (flist_error[g])
    );
  end

  // Merge error pulses
  assign o_flist_error = |flist_error;

endmodule
