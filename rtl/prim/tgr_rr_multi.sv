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
    output logic [LIMIT_W-1:0] o_count,
    output logic [      N-1:0] o_pick [G]
);

  localparam int PTR_W = (N > 1) ? $clog2(N) : 1;
  localparam int ORDER_W = $clog2(N + 1);
  localparam logic [LIMIT_W-1:0] MAX_GRANTS = LIMIT_W'(G);

  logic [PTR_W-1:0] ptr_r;
  logic [PTR_W-1:0] ptr_nxt;
  logic [LIMIT_W-1:0] limit;
  logic [N-1:0][PTR_W-1:0] distance;
  logic [N-1:0][ORDER_W-1:0] order;
  logic [ORDER_W-1:0] requests;
  logic [LIMIT_W-1:0] granted;
  logic [N-1:0] gnt;

  // Check the grant count
  if (G > N) begin : g_grant_check
    $error("tgr_rr_multi: G %0d is above N %0d", G, N);
  end

  // Clamp limit
  assign limit = (i_limit > MAX_GRANTS) ? MAX_GRANTS : i_limit;

  // Place each request in order from the pointer
  // The order does not depend on the limit, so a late limit only selects
  // among requests already placed.
  always_comb begin
    for (int p = 0; p < N; p++) begin
      distance[p] = (PTR_W'(p) >= ptr_r) ? PTR_W'(p) - ptr_r :
          PTR_W'((PTR_W + 1)'(p + N) - {1'b0, ptr_r});
    end
    for (int p = 0; p < N; p++) begin
      order[p] = '0;
      for (int q = 0; q < N; q++) begin
        if (i_req[q] && (distance[q] < distance[p])) begin
          order[p] = order[p] + 1'b1;
        end
      end
    end
  end

  // Show the first G requests in order
  always_comb begin
    for (int k = 0; k < G; k++) begin
      for (int p = 0; p < N; p++) begin
        o_pick[k][p] = i_req[p] && (order[p] == ORDER_W'(k));
      end
    end
  end

  // Grant the first requests up to the limit
  always_comb begin
    requests = '0;
    for (int p = 0; p < N; p++) begin
      requests = requests + ORDER_W'(i_req[p]);
    end
    granted = (requests < ORDER_W'(limit)) ? LIMIT_W'(requests) : limit;
    for (int p = 0; p < N; p++) begin
      gnt[p] = i_req[p] && (order[p] < ORDER_W'(limit));
    end
  end

  // Move the pointer past the last grant
  always_comb begin
    ptr_nxt = ptr_r;
    for (int p = 0; p < N; p++) begin
      if (gnt[p] && (order[p] == ORDER_W'(granted) - 1'b1)) begin
        ptr_nxt = (p == N - 1) ? '0 : PTR_W'(p + 1);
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
`ifndef SYNTHESIS
  logic [N-1:0] pick_any;

  always_comb begin
    pick_any = '0;
    for (int k = 0; k < G; k++) begin
      pick_any = pick_any | o_pick[k];
    end
  end

  a_grant_requesters :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0)
  else $error("tgr_rr_multi: grant without request");

  a_grant_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(o_gnt) <= int'(i_limit))
  else $error("tgr_rr_multi: too many grants");

  a_grant_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(o_gnt) == int'(o_count))
  else $error("tgr_rr_multi: grant count disagrees with the grants");

  a_grant_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~pick_any) == '0)
  else $error("tgr_rr_multi: grant outside the picks");

  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ptr_r) < N)
  else $error("tgr_rr_multi: pointer out of range");

  for (genvar k = 0; k < G; k++) begin : g_pick_check
    a_pick_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pick[k]))
    else $error("tgr_rr_multi: pick %0d names more than one request", k);
  end
`endif

endmodule
