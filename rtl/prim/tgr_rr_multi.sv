// Multi-grant round-robin arbiter

module tgr_rr_multi #(
    parameter int N = 8,
    parameter int G = 4,
    localparam int LIMIT_W = $clog2(G + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_req,
    input  logic [LIMIT_W-1:0] i_limit,
    output logic [      N-1:0] o_gnt,
    output logic [LIMIT_W-1:0] o_count
);

  localparam int PTR_W = (N > 1) ? $clog2(N) : 1;
  localparam logic [LIMIT_W-1:0] MAX_GRANTS = LIMIT_W'(G);
  localparam logic [PTR_W:0] WRAP = (PTR_W + 1)'(N);

  logic [PTR_W-1:0] ptr_r;
  logic [PTR_W-1:0] ptr_nxt;
  logic [LIMIT_W-1:0] limit;
  logic [LIMIT_W-1:0] granted;
  logic [N-1:0] gnt;
  logic [PTR_W:0] index;

  // Clamp limit
  assign limit = (i_limit > MAX_GRANTS) ? MAX_GRANTS : i_limit;

  // Grant in order from pointer
  always_comb begin
    gnt     = '0;
    granted = '0;
    ptr_nxt = ptr_r;
    index   = '0;
    for (int k = 0; k < N; k++) begin
      index = {1'b0, ptr_r} + (PTR_W + 1)'(k);
      if (index >= WRAP) begin
        index = index - WRAP;
      end
      if (i_req[index[PTR_W-1:0]] && (granted < limit)) begin
        gnt[index[PTR_W-1:0]] = 1'b1;
        granted = granted + 1'b1;
        ptr_nxt = (index[PTR_W-1:0] == PTR_W'(N - 1)) ? '0 : index[PTR_W-1:0] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else begin
      ptr_r <= ptr_nxt;
    end
  end

  assign o_gnt   = gnt;
  assign o_count = granted;

  // Assertions
  a_grant_requesters :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0)
  else $error("tgr_rr_multi: grant without request");

  a_grant_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(o_gnt) <= int'(i_limit))
  else $error("tgr_rr_multi: too many grants");

  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ptr_r) < N)
  else $error("tgr_rr_multi: pointer out of range");

endmodule
