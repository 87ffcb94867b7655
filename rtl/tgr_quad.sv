// Chip readout core

module tgr_quad
  import tgr_pkg::NUM_PORTS;
  import tgr_pkg::TAG_W;
  import tgr_pkg::rec_t;
  import tgr_agg_pkg::NUM_SOURCES;
  import tgr_agg_pkg::NUM_LANES;
  import tgr_agg_pkg::BLOCK_W;
  import tgr_agg_pkg::AGG_ADDR_W;
  import tgr_agg_pkg::QUAD_ADDR_W;
  import tgr_agg_pkg::QUAD_SELECT_W;
  import tgr_agg_pkg::QUAD_SELECT_AGG;
(
    input logic                   i_clk,
    input logic [NUM_SOURCES-1:0] i_rst_n,
    input logic                   i_agg_rst_n,
    input logic                   i_presetn,

    // Column groups of each instance
    input  logic [NUM_PORTS-1:0] i_cg_valid [NUM_SOURCES],
    output logic [NUM_PORTS-1:0] o_cg_ready [NUM_SOURCES],
    input  rec_t                 i_cg_record[NUM_SOURCES][NUM_PORTS],

    // Fast command
    input logic             i_fc_strobe,
    input logic [      2:0] i_fc_cmd,
    input logic [TAG_W-1:0] i_fc_tag,

    // APB4 slave
    input  logic                   i_psel,
    input  logic                   i_penable,
    input  logic                   i_pwrite,
    input  logic [QUAD_ADDR_W-1:0] i_paddr,
    input  logic [           31:0] i_pwdata,
    input  logic [            3:0] i_pstrb,
    input  logic [            2:0] i_pprot,
    output logic                   o_pready,
    output logic [           31:0] o_prdata,
    output logic                   o_pslverr,

    // Lanes
    output logic [NUM_LANES-1:0] o_lane_valid,
    output logic [  BLOCK_W-1:0] o_lane_block[NUM_LANES],
    input  logic [NUM_LANES-1:0] i_lane_ready
);

  localparam int NUM_FILES = NUM_SOURCES + 1;

  // APB decode
  logic [QUAD_SELECT_W-1:0] select;
  logic [   AGG_ADDR_W-1:0] file_addr;
  logic                     file_hit;
  logic [    NUM_FILES-1:0] file_psel;
  logic [    NUM_FILES-1:0] file_pready;
  logic [             31:0] file_prdata  [  NUM_FILES];
  logic [    NUM_FILES-1:0] file_pslverr;

  // Instance lanes
  logic [  NUM_SOURCES-1:0] src_valid;
  logic [      BLOCK_W-1:0] src_block    [NUM_SOURCES];
  logic [  NUM_SOURCES-1:0] src_ready;
  logic [  NUM_SOURCES-1:0] src_raw;
  logic                     raw_req;

  // Select one register file
  assign select    = i_paddr[QUAD_ADDR_W-1:AGG_ADDR_W];
  assign file_addr = i_paddr[AGG_ADDR_W-1:0];
  assign file_hit  = (32'(select) < NUM_FILES);

  for (genvar file = 0; file < NUM_FILES; file++) begin : g_psel
    assign file_psel[file] = i_psel && (32'(select) == file);
  end

  // Answer from the selected file
  // A select past the last file is answered here with an error and no data.
  always_comb begin
    o_pready  = i_presetn;
    o_prdata  = '0;
    o_pslverr = i_psel && i_penable && i_presetn;
    for (int file = 0; file < NUM_FILES; file++) begin
      if (32'(select) == file) begin
        o_pready  = file_pready[file];
        o_prdata  = file_prdata[file];
        o_pslverr = file_pslverr[file];
      end
    end
  end

  // Connect the instances
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_inst
    tgr_top u_top (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n[source]),
        .i_presetn   (i_presetn),
        .i_cg_valid  (i_cg_valid[source]),
        .o_cg_ready  (o_cg_ready[source]),
        .i_cg_record (i_cg_record[source]),
        .i_fc_strobe (i_fc_strobe),
        .i_fc_cmd    (i_fc_cmd),
        .i_fc_tag    (i_fc_tag),
        .i_psel      (file_psel[source]),
        .i_penable   (i_penable),
        .i_pwrite    (i_pwrite),
        .i_paddr     (file_addr),
        .i_pwdata    (i_pwdata),
        .i_pstrb     (i_pstrb),
        .i_pprot     (i_pprot),
        .o_pready    (file_pready[source]),
        .o_prdata    (file_prdata[source]),
        .o_pslverr   (file_pslverr[source]),
        .o_lane_valid(src_valid[source]),
        .o_lane_block(src_block[source]),
        .i_lane_ready(src_ready[source]),
        .i_lane_raw  (raw_req),
        .o_lane_raw  (src_raw[source])
    );
  end

  // Connect the aggregator
  tgr_agg u_agg (
      .i_clk       (i_clk),
      .i_rst_n     (i_agg_rst_n),
      .i_presetn   (i_presetn),
      .i_src_rst_n (i_rst_n),
      .i_src_valid (src_valid),
      .i_src_block (src_block),
      .o_src_ready (src_ready),
      .i_src_raw   (src_raw),
      .o_raw_req   (raw_req),
      .i_psel      (file_psel[QUAD_SELECT_AGG]),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (file_addr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pprot     (i_pprot),
      .o_pready    (file_pready[QUAD_SELECT_AGG]),
      .o_prdata    (file_prdata[QUAD_SELECT_AGG]),
      .o_pslverr   (file_pslverr[QUAD_SELECT_AGG]),
      .o_lane_valid(o_lane_valid),
      .o_lane_block(o_lane_block),
      .i_lane_ready(i_lane_ready)
  );

  // Assertions
`ifndef SYNTHESIS
  a_pready_reset :
  assert property (@(posedge i_clk) !i_presetn |-> !o_pready)
  else $error("tgr_quad: ready during reset");

  a_one_file :
  assert property (@(posedge i_clk) $onehot0(
      file_psel
  ) && (file_psel != '0) == (i_psel && file_hit))
  else $error("tgr_quad: select reaches other than exactly the addressed file");

  a_error_in_access :
  assert property (@(posedge i_clk) disable iff (!i_presetn) o_pslverr |-> i_psel && i_penable)
  else $error("tgr_quad: error outside an access phase");

  a_rdata_in_read :
  assert property (@(posedge i_clk) disable iff (!i_presetn)
                   !(i_psel && i_penable && !i_pwrite) |-> o_prdata == '0)
  else $error("tgr_quad: read data outside a read access phase");

  a_no_file :
  assert property (@(posedge i_clk) disable iff (!i_presetn)
                   i_psel && i_penable && !file_hit |-> o_pready && o_pslverr && o_prdata == '0)
  else $error("tgr_quad: select past the last file not answered with an error");
`endif

endmodule
