// Upset of one voted copy

module tb_agg_flip #(
    parameter int WIDTH = 8
) (
    input logic i_clk
);

  int id;

  // Register this copy
  initial begin
    id = tb_agg_pkg::flip_paths.size();
    tb_agg_pkg::flip_paths.push_back($sformatf("%m"));
    tb_agg_pkg::flip_widths.push_back(WIDTH);
  end

  // Invert the copy for one clock edge when asked
  // The force is released at once, so the copy keeps the inverted value only
  // until its flop loads the vote at the next rising edge.
  always @(negedge i_clk) begin
    if (tb_agg_pkg::flip_request == id) begin
      tb_agg_pkg::flip_request = -1;
      force tgr_tmr_copy.value_r = ~tgr_tmr_copy.value_r;
      release tgr_tmr_copy.value_r;
    end
  end

endmodule

bind tgr_tmr_copy tb_agg_flip #(.WIDTH(WIDTH)) u_agg_flip (.i_clk(i_clk));
