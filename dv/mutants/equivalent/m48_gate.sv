// Skid entry of the ingress port (gate)

module m48_gate
  import tgr_pkg::*;
(
    input  logic                     capture_judged_r,
    input  logic         [SEQ_W-1:0] capture_seq_r,
    input  logic         [SEQ_W-1:0] judge_seq,
    input  rec_t                     capture_rec_r,
    output stream_item_t             push_item
);

  always_comb begin
    push_item            = '1;
    push_item.is_close   = 1'b0;
    push_item.seq        = capture_judged_r ? capture_seq_r : judge_seq;
    push_item.hit.addr   = capture_rec_r.addr;
    push_item.hit.hitmap = capture_rec_r.hitmap;
    push_item.hit.tot    = capture_rec_r.tot;
    push_item.hit.fine   = capture_rec_r.fine;
  end

endmodule
