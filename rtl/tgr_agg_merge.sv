// Frame merge of the four sources

module tgr_agg_merge
  import tgr_agg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Source FIFO heads
    input  logic         [NUM_SOURCES-1:0] i_head_valid,
    input  frame_block_t                   i_head       [NUM_SOURCES],
    output logic         [NUM_SOURCES-1:0] o_pop,
    input  logic         [NUM_SOURCES-1:0] i_frame_ready,

    // Merged stream
    output logic         o_valid,
    output frame_block_t o_item,
    input  logic         i_ready,
    output logic         o_busy,

    // Counter pulses
    output logic [NUM_SOURCES-1:0] o_frame_sent,
    output logic                   o_abort_sent
);

  // Pick the first requester after the source picked last
  function automatic logic [SOURCE_W-1:0] next_source(logic [NUM_SOURCES-1:0] request,
                                                      logic [SOURCE_W-1:0] last);
    logic [SOURCE_W-1:0] pick;
    logic [SOURCE_W-1:0] candidate;
    pick = last;
    for (int step = NUM_SOURCES; step >= 1; step--) begin
      candidate = last + SOURCE_W'(step);
      if (request[candidate]) begin
        pick = candidate;
      end
    end
    return pick;
  endfunction

  // Frame lock and round-robin pointer
  logic                           locked_r;
  logic                           locked_nxt;
  logic         [   SOURCE_W-1:0] lock_source_r;
  logic         [   SOURCE_W-1:0] last_pick_r;
  logic         [NUM_SOURCES-1:0] ready_heads;
  logic         [NUM_SOURCES-1:0] request;
  logic         [   SOURCE_W-1:0] pick;
  logic         [   SOURCE_W-1:0] source;

  // Output register
  logic                           space;
  logic                           pop;
  logic                           take;
  logic                           valid_r;
  logic                           valid_nxt;
  frame_block_t                   item_r;
  frame_block_t                   head;
  logic                           busy_r;

  // Choose a source
  // A partial frame is picked only when no source holds a ready frame, so
  // the lanes never idle while a block waits.
  assign ready_heads = i_frame_ready & i_head_valid;
  assign request = (ready_heads != '0) ? ready_heads : i_head_valid;
  assign pick = next_source(request, last_pick_r);
  assign source = locked_r ? lock_source_r : pick;

  // Pop the head of the chosen source
  assign take = valid_r && i_ready;
  assign space = !valid_r || i_ready;
  assign pop = space && (locked_r ? i_head_valid[lock_source_r] : (request != '0));

  always_comb begin
    o_pop = '0;
    o_pop[source] = pop;
  end

  always_comb begin
    head = i_head[source];
    head.source = source;
  end

  assign locked_nxt = pop ? !head.last : locked_r;
  assign valid_nxt  = pop || (valid_r && !i_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r      <= 1'b0;
      lock_source_r <= '0;
      last_pick_r   <= SOURCE_W'(NUM_SOURCES - 1);
      valid_r       <= 1'b0;
      busy_r        <= 1'b0;
    end else begin
      locked_r <= locked_nxt;
      valid_r  <= valid_nxt;
      busy_r   <= locked_nxt || valid_nxt;
      if (pop) begin
        lock_source_r <= source;
      end
      if (pop && !locked_r) begin
        last_pick_r <= pick;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      item_r <= head;
    end
  end

  // Drive the stream and the counter pulses
  assign o_valid = valid_r;
  assign o_item  = item_r;
  assign o_busy  = busy_r;

  always_comb begin
    o_frame_sent = '0;
    o_frame_sent[item_r.source] = take && item_r.last;
  end

  assign o_abort_sent = take && item_r.is_abort;

  // Assertions
`ifndef SYNTHESIS
  logic                frame_open_r;
  logic [SOURCE_W-1:0] frame_source_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r   <= 1'b0;
      frame_source_r <= '0;
    end else if (take) begin
      frame_open_r   <= !item_r.last;
      frame_source_r <= item_r.source;
    end
  end

  a_item_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_item
  ))
  else $error("tgr_agg_merge: merged block changed while stalled");

  a_no_interleave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && frame_open_r |-> o_item.source == frame_source_r)
  else $error("tgr_agg_merge: frames interleaved on the merged stream");

  a_pop_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pop))
  else $error("tgr_agg_merge: two heads popped in one cycle");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pop & ~i_head_valid) == '0)
  else $error("tgr_agg_merge: empty head popped");

  a_pop_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   locked_r && pop |-> source == lock_source_r)
  else $error("tgr_agg_merge: other source popped inside a frame");

  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   space && !locked_r && i_head_valid != '0 |-> pop)
  else $error("tgr_agg_merge: block waits with the merge free");

  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy == (locked_r || valid_r))
  else $error("tgr_agg_merge: busy flag differs from the lock and the register");
`endif

endmodule
