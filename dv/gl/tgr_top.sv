// Gate-level tgr_top

module tgr_top
  import tgr_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_presetn,
    input  logic [NUM_PORTS-1:0] i_cg_valid,
    output logic [NUM_PORTS-1:0] o_cg_ready,
    input  rec_t                 i_cg_record [NUM_PORTS],
    input  logic                 i_fc_strobe,
    input  logic [          2:0] i_fc_cmd,
    input  logic [    TAG_W-1:0] i_fc_tag,
    input  logic                 i_psel,
    input  logic                 i_penable,
    input  logic                 i_pwrite,
    input  logic [         11:0] i_paddr,
    input  logic [         31:0] i_pwdata,
    input  logic [          3:0] i_pstrb,
    input  logic [          2:0] i_pprot,
    output logic                 o_pready,
    output logic [         31:0] o_prdata,
    output logic                 o_pslverr,
    output logic                 o_lane_valid,
    output logic [         65:0] o_lane_block,
    input  logic                 i_lane_ready,
    input  logic                 i_lane_raw,
    output logic                 o_lane_raw
);

  localparam int REC_W = $bits(rec_t);

  logic [NUM_PORTS*REC_W-1:0] cg_record_bits;

  // Pack records in stream order
  // Synthesis flattens the unpacked record port with port 0 in the top bits.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign cg_record_bits[(NUM_PORTS-1-port)*REC_W+:REC_W] = i_cg_record[port];
  end

  tgr_top_netlist u_netlist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_presetn   (i_presetn),
      .i_cg_valid  (i_cg_valid),
      .o_cg_ready  (o_cg_ready),
      .i_cg_record (cg_record_bits),
      .i_fc_strobe (i_fc_strobe),
      .i_fc_cmd    (i_fc_cmd),
      .i_fc_tag    (i_fc_tag),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pprot     (i_pprot),
      .o_pready    (o_pready),
      .o_prdata    (o_prdata),
      .o_pslverr   (o_pslverr),
      .o_lane_valid(o_lane_valid),
      .o_lane_block(o_lane_block),
      .i_lane_ready(i_lane_ready),
      .i_lane_raw  (i_lane_raw),
      .o_lane_raw  (o_lane_raw)
  );

  // Known handshake outputs after reset
  a_known_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_presetn) !$isunknown(
      {o_cg_ready, o_lane_valid, o_lane_raw, o_pready, o_pslverr}
  ));

endmodule
