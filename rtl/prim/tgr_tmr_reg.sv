// Triplicated, voted and scrubbed register

module tgr_tmr_reg #(
    parameter int WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_load,
    input  logic [WIDTH-1:0] i_load_value,
    output logic [WIDTH-1:0] o_value,
    output logic             o_mismatch
);

  logic [WIDTH-1:0] copy0;
  logic [WIDTH-1:0] copy1;
  logic [WIDTH-1:0] copy2;
  logic [WIDTH-1:0] vote;
  logic [WIDTH-1:0] value_nxt;

  // Vote and scrub
  assign vote      = (copy0 & copy1) | (copy1 & copy2) | (copy0 & copy2);
  assign value_nxt = i_load ? i_load_value : vote;

  // Keep three copies apart
  // The copies sit in their own kept hierarchy because their next-state logic
  // is identical, and synthesis would otherwise merge them into one register.
  (* keep_hierarchy *)
  tgr_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_value(value_nxt),
      .o_value(copy0)
  );

  (* keep_hierarchy *)
  tgr_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_value(value_nxt),
      .o_value(copy1)
  );

  (* keep_hierarchy *)
  tgr_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_value(value_nxt),
      .o_value(copy2)
  );

  assign o_value    = vote;
  assign o_mismatch = |((copy0 ^ vote) | (copy1 ^ vote) | (copy2 ^ vote));

  // Assertions
`ifndef SYNTHESIS
  a_vote_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_value))
  else $error("tgr_tmr_reg: unknown vote");
`endif

endmodule
