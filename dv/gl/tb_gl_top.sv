// Reset check harness of tgr_top

module tb_gl_top (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_unknown
);

  logic [ 7:0] cg_ready;
  logic        pready;
  logic        pslverr;
  logic        lane_valid;
  logic        lane_raw;
  logic [31:0] prdata;
  logic [65:0] lane_block;

  tgr_top dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_presetn   (i_rst_n),
      .i_cg_valid  ('0),
      .o_cg_ready  (cg_ready),
      .i_cg_record ('0),
      .i_fc_strobe (1'b0),
      .i_fc_cmd    ('0),
      .i_fc_tag    ('0),
      .i_psel      (1'b0),
      .i_penable   (1'b0),
      .i_pwrite    (1'b0),
      .i_paddr     ('0),
      .i_pwdata    ('0),
      .i_pstrb     ('0),
      .i_pprot     ('0),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_lane_valid(lane_valid),
      .o_lane_block(lane_block),
      .i_lane_ready(1'b1),
      .i_lane_raw  (1'b0),
      .o_lane_raw  (lane_raw)
  );

  // Flag an unknown control output
  // The reduction XOR is unknown when any bit is X or Z. It stands in for
  // $isunknown, which Icarus gets wrong on a concatenation.
  assign o_unknown = (^{cg_ready, pready, pslverr, lane_valid}) === 1'bx;

  task automatic show(input string what);
    $display("gl: %s: o_cg_ready=%b o_pready=%b o_pslverr=%b o_lane_valid=%b", what, cg_ready,
             pready, pslverr, lane_valid);
  endtask

endmodule
