// Row count of trigger admission (gold)

module m19_gold
  import tgr_pkg::*;
(
    input  logic             covered_valid_r,
    input  logic [AGE_W-1:0] covered_age_r,
    input  logic [LAT_W-1:0] latency,
    input  logic [WIN_W-1:0] window,
    output logic [WIN_W-1:0] window_rows
);

  logic [AGE_W-1:0] window_edge;

  assign window_edge = AGE_W'(latency) + AGE_W'(window);

  always_comb begin
    if (!covered_valid_r || covered_age_r >= window_edge) begin
      window_rows = window;
    end else if (covered_age_r <= AGE_W'(latency)) begin
      window_rows = '0;
    end else begin
      window_rows = WIN_W'(covered_age_r - AGE_W'(latency));
    end
  end

endmodule
