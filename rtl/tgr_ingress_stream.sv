// Ingress group stream

module tgr_ingress_stream
  import tgr_pkg::*;
#(
    parameter  int DEPTH   = STREAM_DEPTH,
    localparam int ITEMS_W = $clog2(DEPTH + 1)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_rec_push,
    input  stream_item_t               i_rec_item,
    input  logic                       i_close_push,
    input  stream_item_t               i_close_item,
    output logic                       o_valid,
    output stream_item_t               o_item,
    input  logic                       i_ready,
    output logic         [ITEMS_W-1:0] o_count,
    output logic         [ITEMS_W-1:0] o_rec_count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam logic [ITEMS_W-1:0] FULL_COUNT = ITEMS_W'(DEPTH);

  // Check depth for pointer wrap
  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("tgr_ingress_stream: DEPTH must be a power of two");
  end

  stream_item_t mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [PTR_W-1:0] close_ptr;
  logic [ITEMS_W-1:0] count_r;
  logic [ITEMS_W-1:0] count_nxt;
  logic [ITEMS_W-1:0] rec_count_r;
  logic [ITEMS_W-1:0] rec_count_nxt;
  logic [ITEMS_W-1:0] push_count;
  logic pop;
  logic pop_rec;

  assign pop        = o_valid && i_ready;
  assign pop_rec    = pop && !o_item.is_close;
  assign push_count = ITEMS_W'(i_rec_push) + ITEMS_W'(i_close_push);

  // Place marker behind a record pushed in the same cycle
  assign close_ptr  = i_rec_push ? wr_ptr_r + 1'b1 : wr_ptr_r;

  // Advance pointers and counts
  always_comb begin
    wr_ptr_nxt    = wr_ptr_r + PTR_W'(push_count);
    rd_ptr_nxt    = pop ? rd_ptr_r + 1'b1 : rd_ptr_r;
    count_nxt     = count_r + push_count - ITEMS_W'(pop);
    rec_count_nxt = rec_count_r + ITEMS_W'(i_rec_push) - ITEMS_W'(pop_rec);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      rec_count_r <= '0;
    end else begin
      wr_ptr_r    <= wr_ptr_nxt;
      rd_ptr_r    <= rd_ptr_nxt;
      count_r     <= count_nxt;
      rec_count_r <= rec_count_nxt;
    end
  end

  // Store items
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (i_rec_push && (wr_ptr_r == PTR_W'(i))) begin
        mem_r[i] <= i_rec_item;
      end else if (i_close_push && (close_ptr == PTR_W'(i))) begin
        mem_r[i] <= i_close_item;
      end
    end
  end

  assign o_valid     = (count_r != '0);
  assign o_item      = mem_r[rd_ptr_r];
  assign o_count     = count_r;
  assign o_rec_count = rec_count_r;

  // Assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   {1'b0, count_r} + {1'b0, push_count} <= {1'b0, FULL_COUNT})
  else $error("tgr_ingress_stream: push into full stream");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT)
  else $error("tgr_ingress_stream: count out of range");

  a_rec_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_count_r <= count_r)
  else $error("tgr_ingress_stream: record count above item count");

  a_rec_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_push |-> !i_rec_item.is_close)
  else $error("tgr_ingress_stream: record push carries a marker");

  a_close_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close_push |-> i_close_item.is_close)
  else $error("tgr_ingress_stream: marker push carries a record");

  a_hold_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_item
  ))
  else $error("tgr_ingress_stream: head changed while waiting");
`endif

endmodule
