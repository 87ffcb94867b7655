// Served trigger queue, closes and held rows

module tgr_trig_queue
  import tgr_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start,
    input  logic       [             SEQ_W-1:0] i_start_seq,
    input  logic                                i_sync,
    input  logic       [             SEQ_W-1:0] i_seq,
    input  logic       [             AGE_W-1:0] i_close_span,
    input  logic                                i_push,
    input  logic       [             SEQ_W-1:0] i_push_first,
    input  logic       [             SEQ_W-1:0] i_push_last,
    input  logic       [             WIN_W-1:0] i_push_window,
    input  logic       [             WIN_W-1:0] i_push_rows,
    input  gate_t                               i_push_gate,
    output logic       [           WIN_MAX-1:0] o_rows_free,
    output logic       [$clog2(TQ_DEPTH+1)-1:0] o_in_flight,
    output logic                                o_close_valid,
    output logic       [             SEQ_W-1:0] o_close_seq,
    output logic       [            REFS_W-1:0] o_close_refs,
    output logic       [            HELD_W-1:0] o_close_row,
    input  logic                                i_close_ready,
    input  logic                                i_done_valid,
    input  logic       [             SEQ_W-1:0] i_done_seq,
    input  logic                                i_row_free_valid,
    input  logic       [            HELD_W-1:0] i_row_free,
    output logic                                o_wd_valid,
    output walk_desc_t                          o_wd,
    input  logic                                i_wd_ready,
    input  logic                                i_served_done
);

  localparam int TQ_W = $clog2(TQ_DEPTH);
  localparam int FLIGHT_W = $clog2(TQ_DEPTH + 1);
  localparam int REFS_COUNT_W = $clog2(TQ_DEPTH + 1);
  localparam logic [FLIGHT_W-1:0] FLIGHT_FULL = FLIGHT_W'(TQ_DEPTH);
  localparam logic [REFS_COUNT_W-1:0] REFS_MAX = REFS_COUNT_W'((1 << REFS_W) - 1);

  // Entry fields
  logic  [       SEQ_W-1:0] first_seq_r    [TQ_DEPTH];
  logic  [       SEQ_W-1:0] last_seq_r     [TQ_DEPTH];
  logic  [       WIN_W-1:0] window_r       [TQ_DEPTH];
  logic  [      HELD_W-1:0] first_row_r    [TQ_DEPTH];
  logic  [    TQ_DEPTH-1:0] valid_r;
  logic  [    TQ_DEPTH-1:0] started_r;
  logic  [    TQ_DEPTH-1:0] closed_r;
  logic  [    TQ_DEPTH-1:0] ready_r;
  logic  [    TQ_DEPTH-1:0] valid_nxt;
  logic  [    TQ_DEPTH-1:0] started_nxt;
  logic  [    TQ_DEPTH-1:0] closed_nxt;
  logic  [    TQ_DEPTH-1:0] ready_nxt;

  // Gate of each entry
  gate_t [    TQ_DEPTH-1:0] gate_r;

  // Pointers and counters
  logic  [          TQ_W:0] tail_r;
  logic  [          TQ_W:0] dispatch_r;
  logic  [          TQ_W:0] head_r;
  logic  [    FLIGHT_W-1:0] in_flight_r;
  logic  [    FLIGHT_W-1:0] in_flight_nxt;

  // Close state
  logic  [       SEQ_W-1:0] close_next_r;
  logic  [       SEQ_W-1:0] close_age;
  logic                     closeable;
  logic                     close_take;
  logic  [       SEQ_W-1:0] close_after;
  logic  [    TQ_DEPTH-1:0] covers;
  logic  [    TQ_DEPTH-1:0] covers_after;
  logic  [    TQ_DEPTH-1:0] starts_here;
  logic  [    TQ_DEPTH-1:0] ends_here;
  logic  [REFS_COUNT_W-1:0] refs_count;
  logic  [REFS_COUNT_W-1:0] refs_after;
  logic  [REFS_COUNT_W-1:0] refs_load;
  logic  [      REFS_W-1:0] refs_r;
  logic                     refs_ok_r;

  // Held rows
  logic  [   HELD_ROWS-1:0] busy_r;
  logic  [   HELD_ROWS-1:0] busy_nxt;
  logic  [        HELD_W:0] reserve_r;
  logic  [        HELD_W:0] assign_r;
  logic  [        HELD_W:0] reserve_nxt;
  logic  [      HELD_W-1:0] reserve_row    [ WIN_MAX];
  logic  [     WIN_MAX-1:0] rows_needed;

  logic                     dispatch_take;
  logic  [        TQ_W-1:0] tail_index;
  logic  [        TQ_W-1:0] dispatch_index;
  logic  [        TQ_W-1:0] head_index;

  assign tail_index     = tail_r[TQ_W-1:0];
  assign dispatch_index = dispatch_r[TQ_W-1:0];
  assign head_index     = head_r[TQ_W-1:0];

  // Offer the oldest logically closed crossing
  // The reference count comes from a register that is loaded for the crossing
  // the pointer will name next. A push can only cover crossings that are not
  // offered yet, so it forces a recount unless a close stays offered.
  assign close_age      = i_seq - close_next_r;
  assign closeable      = i_sync && (AGE_W'(close_age) > i_close_span);
  assign o_close_valid  = closeable && refs_ok_r;
  assign o_close_seq    = close_next_r;
  assign o_close_refs   = refs_r;
  assign o_close_row    = assign_r[HELD_W-1:0];
  assign close_take     = o_close_valid && i_close_ready;

  // Count triggers covering the crossing
  assign close_after    = close_next_r + 1'b1;

  always_comb begin
    refs_count = '0;
    refs_after = '0;
    for (int i = 0; i < TQ_DEPTH; i++) begin
      starts_here[i] = valid_r[i] && !started_r[i] && (first_seq_r[i] == close_next_r);
      ends_here[i] = valid_r[i] && !closed_r[i] && (last_seq_r[i] == close_next_r);
      covers[i] = valid_r[i] && !closed_r[i] && (started_r[i] || starts_here[i]);
      covers_after[i] = valid_r[i] && !closed_r[i] && !ends_here[i] &&
          (started_r[i] || starts_here[i] || (first_seq_r[i] == close_after));
      refs_count = refs_count + REFS_COUNT_W'(covers[i]);
      refs_after = refs_after + REFS_COUNT_W'(covers_after[i]);
    end
  end

  assign refs_load = close_take ? refs_after : refs_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_next_r <= '0;
      refs_r       <= '0;
      refs_ok_r    <= 1'b0;
    end else begin
      if (i_start) begin
        close_next_r <= i_start_seq;
      end else if (close_take) begin
        close_next_r <= close_next_r + 1'b1;
      end
      refs_r    <= (refs_load > REFS_MAX) ? REFS_W'(REFS_MAX) : REFS_W'(refs_load);
      refs_ok_r <= !i_start && !(i_push && (!o_close_valid || close_take));
    end
  end

  // Update entry flags
  always_comb begin
    valid_nxt   = valid_r;
    started_nxt = started_r;
    closed_nxt  = closed_r;
    ready_nxt   = ready_r;
    for (int i = 0; i < TQ_DEPTH; i++) begin
      if (close_take && starts_here[i]) begin
        started_nxt[i] = 1'b1;
      end
      if (close_take && ends_here[i]) begin
        closed_nxt[i] = 1'b1;
      end
      if (i_done_valid && valid_r[i] && closed_r[i] && (last_seq_r[i] == i_done_seq)) begin
        ready_nxt[i] = 1'b1;
      end
    end
    if (i_served_done) begin
      valid_nxt[head_index] = 1'b0;
    end
    if (i_push) begin
      valid_nxt[tail_index]   = 1'b1;
      started_nxt[tail_index] = 1'b0;
      closed_nxt[tail_index]  = 1'b0;
      ready_nxt[tail_index]   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      started_r <= '0;
      closed_r  <= '0;
      ready_r   <= '0;
    end else begin
      valid_r   <= valid_nxt;
      started_r <= started_nxt;
      closed_r  <= closed_nxt;
      ready_r   <= ready_nxt;
    end
  end

  // Store entry fields
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < TQ_DEPTH; i++) begin
      if (i_push && tail_index == TQ_W'(i)) begin
        first_seq_r[i] <= i_push_first;
        last_seq_r[i]  <= i_push_last;
        window_r[i]    <= i_push_window;
        gate_r[i]      <= i_push_gate;
      end else if (close_take && starts_here[i]) begin
        first_row_r[i] <= assign_r[HELD_W-1:0];
      end
    end
  end

  // Move queue pointers
  assign dispatch_take = o_wd_valid && i_wd_ready;

  always_comb begin
    in_flight_nxt = in_flight_r;
    if (i_push && !i_served_done) begin
      in_flight_nxt = in_flight_r + 1'b1;
    end else if (i_served_done && !i_push) begin
      in_flight_nxt = in_flight_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r      <= '0;
      dispatch_r  <= '0;
      head_r      <= '0;
      in_flight_r <= '0;
    end else begin
      if (i_push) begin
        tail_r <= tail_r + 1'b1;
      end
      if (dispatch_take) begin
        dispatch_r <= dispatch_r + 1'b1;
      end
      if (i_served_done) begin
        head_r <= head_r + 1'b1;
      end
      in_flight_r <= in_flight_nxt;
    end
  end

  assign o_in_flight    = in_flight_r;

  // Dispatch in trigger order
  assign o_wd_valid     = (dispatch_r != tail_r) && ready_r[dispatch_index];
  assign o_wd.first_row = first_row_r[dispatch_index];
  assign o_wd.window    = window_r[dispatch_index];
  assign o_wd.gate      = gate_r[dispatch_index];

  // Reserve and free held rows
  always_comb begin
    for (int k = 0; k < WIN_MAX; k++) begin
      reserve_row[k] = reserve_r[HELD_W-1:0] + HELD_W'(k);
      o_rows_free[k] = !busy_r[reserve_row[k]];
      rows_needed[k] = WIN_W'(k) < i_push_rows;
    end
  end

  always_comb begin
    busy_nxt    = busy_r;
    reserve_nxt = reserve_r;
    if (i_row_free_valid) begin
      busy_nxt[i_row_free] = 1'b0;
    end
    if (i_push) begin
      for (int k = 0; k < WIN_MAX; k++) begin
        if (rows_needed[k]) begin
          busy_nxt[reserve_row[k]] = 1'b1;
        end
      end
      reserve_nxt = reserve_r + (HELD_W + 1)'(i_push_rows);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= '0;
      reserve_r <= '0;
      assign_r  <= '0;
    end else begin
      busy_r    <= busy_nxt;
      reserve_r <= reserve_nxt;
      if (close_take && refs_r != '0) begin
        assign_r <= assign_r + 1'b1;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r <= FLIGHT_FULL)
  else $error("tgr_trig_queue: more served triggers than the queue holds");

  a_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !valid_r[tail_index])
  else $error("tgr_trig_queue: push into a live entry");

  a_retire_dispatched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_served_done |-> valid_r[head_index] && head_r != dispatch_r)
  else $error("tgr_trig_queue: retire of an entry not dispatched");

  a_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (rows_needed & ~o_rows_free) == '0)
  else $error("tgr_trig_queue: reserved row is busy");

  a_assign_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_take && refs_r != '0 |-> assign_r != reserve_r && busy_r[assign_r[HELD_W-1:0]])
  else $error("tgr_trig_queue: row assigned past the reserved rows");

  a_reserve_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (reserve_r - assign_r) <= (HELD_W + 1)'(HELD_ROWS))
  else $error("tgr_trig_queue: more rows reserved than the held ring holds");

  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_free_valid |-> busy_r[i_row_free])
  else $error("tgr_trig_queue: free of a row that is not busy");

  a_close_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close_valid |-> closeable)
  else $error("tgr_trig_queue: close offered for an open crossing");

  a_close_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_close_valid && !i_close_ready |=>
      o_close_valid && $stable(
      o_close_seq
  ) && $stable(
      o_close_refs
  ) && $stable(
      o_close_row
  ))
  else $error("tgr_trig_queue: close offer changed before it was taken");

  a_close_seq_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_start |=> o_close_seq == $past(
      o_close_seq
  ) + SEQ_W'($past(
      close_take
  )))
  else $error("tgr_trig_queue: close sequence moved without a take");

  a_close_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> !o_close_valid)
  else $error("tgr_trig_queue: close offered in the cycle after a start");

  a_refs_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refs_load <= REFS_MAX)
  else $error("tgr_trig_queue: reference count overflow");

  a_wd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wd_valid && !i_wd_ready |=> o_wd_valid && $stable(
      o_wd
  ))
  else $error("tgr_trig_queue: dispatch changed before it was taken");

  a_dispatch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatch_take |-> dispatch_r != tail_r)
  else $error("tgr_trig_queue: dispatch past the tail");

  for (genvar i = 0; i < TQ_DEPTH; i++) begin : g_gate_check
    a_gate_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[i] |=> $stable(gate_r[i]))
    else $error("tgr_trig_queue: gate of a queued trigger changed");
  end
`endif

endmodule
