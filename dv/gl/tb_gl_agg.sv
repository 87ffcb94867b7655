// Reset check harness of tgr_agg

module tb_gl_agg (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_unknown
);

  logic [  3:0] src_ready;
  logic         raw_req;
  logic         pready;
  logic         pslverr;
  logic [ 31:0] prdata;
  logic [  3:0] lane_valid;
  logic [263:0] lane_block;

  // Hold the instance side idle
  // The instances leave reset with tgr_agg and offer no block.
  tgr_agg dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_presetn   (i_rst_n),
      .i_src_rst_n ({4{i_rst_n}}),
      .i_src_valid ('0),
      .i_src_block ('0),
      .o_src_ready (src_ready),
      .i_src_raw   ('0),
      .o_raw_req   (raw_req),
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
      .i_lane_ready('1)
  );

  // Flag an unknown control output
  assign o_unknown = (^{src_ready, raw_req, pready, pslverr, lane_valid}) === 1'bx;

  task automatic show(input string what);
    $display("gl: %s: o_src_ready=%b o_raw_req=%b o_pready=%b o_pslverr=%b o_lane_valid=%b", what,
             src_ready, raw_req, pready, pslverr, lane_valid);
  endtask

endmodule
