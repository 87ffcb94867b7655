// One copy of a voted register

(* keep_hierarchy *)
module tgr_tmr_copy #(
    parameter int WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_value,
    output logic [WIDTH-1:0] o_value
);

  (* keep *) logic [WIDTH-1:0] value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_r <= RESET_VALUE;
    end else begin
      value_r <= i_value;
    end
  end

  assign o_value = value_r;

  // Assertions
`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(value_r))
  else $error("tgr_tmr_copy: unknown value");
`endif

endmodule
