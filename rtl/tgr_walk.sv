// Event walks

module tgr_walk
  import tgr_pkg::*;
#(
    parameter int MSG_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Walk dispatch
    input  logic       i_wd_valid,
    input  walk_desc_t i_wd,
    output logic       o_wd_ready,

    // Held-row read
    output logic               o_hr_valid,
    output logic  [HELD_W-1:0] o_hr_row,
    input  logic               i_hr_grant,
    input  held_t              i_hr_data [NUM_GROUPS],

    // Link read
    output logic [NUM_GROUPS-1:0] o_wk_valid,
    output logic [   ENTRY_W-1:0] o_wk_entry  [NUM_GROUPS],
    input  logic [NUM_GROUPS-1:0] i_wk_grant,
    input  logic [   ENTRY_W-1:0] i_lnk_next  [NUM_GROUPS],
    input  logic [NUM_GROUPS-1:0] i_lnk_single,
    input  logic [NUM_GROUPS-1:0] i_lnk_double,

    // Data read
    output logic [NUM_GROUPS-1:0] o_rd_valid,
    output logic [   ENTRY_W-1:0] o_rd_entry[NUM_GROUPS],
    input  logic [NUM_GROUPS-1:0] i_rd_grant,
    input  hit_t                  i_rd_data [NUM_GROUPS],

    // Walk messages
    output logic      o_wmsg_valid,
    output walk_msg_t o_wmsg,
    input  logic      i_wmsg_ready,

    // Walk progress
    output logic                   o_start_valid,
    output logic                   o_hit_valid,
    output walk_hit_t              o_hit,
    output logic                   o_end_valid,
    output logic      [WALK_W-1:0] o_end_slot,
    output logic                   o_end_truncated,
    output logic                   o_end_corrected,

    // Gated hits dropped in the cycle before
    output logic [GATED_COUNT_W-1:0] o_gated_count,

    // Credit and release
    input logic [NUM_WALKS-1:0] i_credit,
    input logic                 i_release_valid,
    input logic [   WALK_W-1:0] i_release_slot
);

  localparam int CHAINS = NUM_WALKS * WIN_MAX;
  localparam int CHAIN_W = WALK_W + OFFSET_W;
  localparam int CREDIT_W = $clog2(HIT_BUF + 1);
  localparam int PENDING_W = $clog2(HIT_BUF + 1);
  localparam int MSG_COUNT_W = $clog2(MSG_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] CREDIT_FULL = CREDIT_W'(HIT_BUF);

  // Slot state
  logic [WALK_W-1:0] dispatch_slot_r;
  logic take_wd;
  logic [NUM_WALKS-1:0] busy_r;
  logic [NUM_WALKS-1:0] ended_r;
  logic [NUM_WALKS-1:0] truncated_r;
  logic [NUM_WALKS-1:0] corrected_r;
  logic [HELD_W-1:0] first_row_r[NUM_WALKS];
  logic [WIN_W-1:0] window_r[NUM_WALKS];
  logic [WIN_W-1:0] read_offset_r[NUM_WALKS];
  gate_t gate_r[NUM_WALKS];
  logic start_r;

  // Held-row reader
  logic [WALK_W-1:0] read_slot_r;
  logic read_active;
  logic hr_take;
  logic hr_wait_r;
  logic [CHAIN_W-1:0] hr_wait_chain_r;
  logic ins_valid_r;
  logic [CHAIN_W-1:0] ins_chain_r;
  held_t ins_data_r[NUM_GROUPS];
  logic [WALK_W-1:0] ins_slot;

  // Row tracking
  logic [CHAINS-1:0] row_live_r;
  logic [CHAINS-1:0] row_live_nxt;
  logic [NUM_GROUPS-1:0] row_mask_r[CHAINS];
  logic [NUM_GROUPS-1:0] row_mask_nxt[CHAINS];
  logic [CHAINS-1:0] row_done;
  logic [CHAIN_W-1:0] done_chain;
  logic done_valid;

  // Engine interface
  logic [NUM_GROUPS-1:0] ins_group;
  logic [NUM_WALKS-1:0] credit_ok_r;
  logic [NUM_GROUPS-1:0] credit_req;
  logic [WALK_W-1:0] credit_slot[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] credit_take;
  logic [NUM_GROUPS-1:0] finish_valid;
  logic [CHAIN_W-1:0] finish_chain[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] corr_valid;
  logic [WALK_W-1:0] corr_slot[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] trunc_valid;
  logic [CHAIN_W-1:0] trunc_chain[NUM_GROUPS];
  logic [ENTRY_W-1:0] trunc_tail[NUM_GROUPS];
  logic [COUNT_W-1:0] trunc_count[NUM_GROUPS];
  logic [COUNT_W-1:0] trunc_leaked[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] trunc_ready;
  logic [NUM_GROUPS-1:0] hit_valid;
  walk_hit_t hit_head[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] hit_gated;
  logic [NUM_GROUPS-1:0] hit_pop;

  // Credits
  logic [CREDIT_W-1:0] credit_r[NUM_WALKS];
  logic [CREDIT_W-1:0] credit_nxt[NUM_WALKS];
  logic [GROUP_W-1:0] credit_rotate_r;
  logic [PENDING_W-1:0] pending_r[NUM_WALKS];
  logic [PENDING_W-1:0] pending_nxt[NUM_WALKS];

  // Messages
  logic msg_push;
  walk_msg_t msg_push_data;
  logic msg_full;
  logic [MSG_COUNT_W-1:0] msg_count;
  logic msg_pop;
  logic [NUM_GROUPS-1:0] trunc_accept;

  // Gated drops
  logic [NUM_GROUPS-1:0] gated_pop;
  logic [GATED_COUNT_W-1:0] gated_count_r;

  // Hit merge
  logic [NUM_GROUPS-1:0] merge_ready;
  logic [GROUP_W-1:0] merge_pointer_r;
  logic [GROUP_W-1:0] merge_pick;
  logic merge_valid;
  logic hit_valid_r;
  walk_hit_t hit_r;

  // Walk end
  logic [NUM_WALKS-1:0] end_ready;
  logic [WALK_W-1:0] end_pick;
  logic end_pick_valid;
  logic end_valid_r;
  logic [WALK_W-1:0] end_slot_r;
  logic end_truncated_r;
  logic end_corrected_r;

  // Accept a dispatch into the next slot in order
  assign o_wd_ready = i_rst_n && !busy_r[dispatch_slot_r];
  assign take_wd = i_wd_valid && o_wd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dispatch_slot_r <= '0;
      start_r <= 1'b0;
    end else begin
      start_r <= take_wd;
      if (take_wd) begin
        dispatch_slot_r <= dispatch_slot_r + 1'b1;
      end
    end
  end

  assign o_start_valid = start_r;

  // Read the held rows of the oldest walk with rows left
  assign read_active = busy_r[read_slot_r] && (read_offset_r[read_slot_r] != window_r[read_slot_r]);
  assign o_hr_valid = read_active;
  assign o_hr_row = first_row_r[read_slot_r] + HELD_W'(read_offset_r[read_slot_r]);
  assign hr_take = read_active && i_hr_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_slot_r <= '0;
    end else if (hr_take && (read_offset_r[read_slot_r] + 1'b1 == window_r[read_slot_r])) begin
      read_slot_r <= read_slot_r + 1'b1;
    end
  end

  // Register the held row, then start its chains
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hr_wait_r   <= 1'b0;
      ins_valid_r <= 1'b0;
    end else begin
      hr_wait_r   <= hr_take;
      ins_valid_r <= hr_wait_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hr_take) begin
      hr_wait_chain_r <= {read_slot_r, read_offset_r[read_slot_r][OFFSET_W-1:0]};
    end
    if (hr_wait_r) begin
      ins_chain_r <= hr_wait_chain_r;
      ins_data_r  <= i_hr_data;
    end
  end

  assign ins_slot = ins_chain_r[CHAIN_W-1:OFFSET_W];

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ins_group[g] = ins_valid_r && (ins_data_r[g].list.count != '0);
    end
  end

  // Keep per-slot walk state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      ended_r <= '0;
      truncated_r <= '0;
      corrected_r <= '0;
      for (int s = 0; s < NUM_WALKS; s++) begin
        read_offset_r[s] <= '0;
        window_r[s] <= '0;
        first_row_r[s] <= '0;
        gate_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_WALKS; s++) begin
        if (take_wd && (dispatch_slot_r == WALK_W'(s))) begin
          busy_r[s] <= 1'b1;
          ended_r[s] <= 1'b0;
          truncated_r[s] <= 1'b0;
          corrected_r[s] <= 1'b0;
          first_row_r[s] <= i_wd.first_row;
          window_r[s] <= i_wd.window;
          gate_r[s] <= i_wd.gate;
          read_offset_r[s] <= '0;
        end else begin
          if (i_release_valid && (i_release_slot == WALK_W'(s))) begin
            busy_r[s] <= 1'b0;
          end
          if (hr_take && (read_slot_r == WALK_W'(s))) begin
            read_offset_r[s] <= read_offset_r[s] + 1'b1;
          end
          if (end_pick_valid && (end_pick == WALK_W'(s))) begin
            ended_r[s] <= 1'b1;
          end
          for (int g = 0; g < NUM_GROUPS; g++) begin
            if (ins_valid_r && (ins_slot == WALK_W'(s)) && ins_data_r[g].truncated) begin
              truncated_r[s] <= 1'b1;
            end
            if (trunc_accept[g] && (trunc_chain[g][CHAIN_W-1:OFFSET_W] == WALK_W'(s))) begin
              truncated_r[s] <= 1'b1;
            end
            if (corr_valid[g] && (corr_slot[g] == WALK_W'(s))) begin
              corrected_r[s] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Run one engine per group
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_engine
    tgr_walk_engine u_engine (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_ins_valid   (ins_group[g]),
        .i_ins_chain   (ins_chain_r),
        .i_ins_head    (ins_data_r[g].list.head),
        .i_ins_count   (ins_data_r[g].list.count),
        .i_credit_ok   (credit_ok_r),
        .o_credit_req  (credit_req[g]),
        .o_credit_slot (credit_slot[g]),
        .i_credit_take (credit_take[g]),
        .o_wk_valid    (o_wk_valid[g]),
        .o_wk_entry    (o_wk_entry[g]),
        .i_wk_grant    (i_wk_grant[g]),
        .i_lnk_next    (i_lnk_next[g]),
        .i_lnk_single  (i_lnk_single[g]),
        .i_lnk_double  (i_lnk_double[g]),
        .o_rd_valid    (o_rd_valid[g]),
        .o_rd_entry    (o_rd_entry[g]),
        .i_rd_grant    (i_rd_grant[g]),
        .i_rd_data     (i_rd_data[g]),
        .i_gate        (gate_r),
        .o_finish_valid(finish_valid[g]),
        .o_finish_chain(finish_chain[g]),
        .o_corr_valid  (corr_valid[g]),
        .o_corr_slot   (corr_slot[g]),
        .o_trunc_valid (trunc_valid[g]),
        .o_trunc_chain (trunc_chain[g]),
        .o_trunc_tail  (trunc_tail[g]),
        .o_trunc_count (trunc_count[g]),
        .o_trunc_leaked(trunc_leaked[g]),
        .i_trunc_ready (trunc_ready[g]),
        .o_hit_valid   (hit_valid[g]),
        .o_hit         (hit_head[g]),
        .o_hit_gated   (hit_gated[g]),
        .i_hit_pop     (hit_pop[g])
    );
  end

  // Give credits in rotating engine order so that no slot goes below zero
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [CREDIT_W-1:0] ahead;
      logic [ GROUP_W-1:0] rank_g;
      logic [ GROUP_W-1:0] rank_h;
      ahead  = '0;
      rank_g = GROUP_W'(g) - credit_rotate_r;
      for (int h = 0; h < NUM_GROUPS; h++) begin
        rank_h = GROUP_W'(h) - credit_rotate_r;
        if ((h != g) && credit_req[h] && (credit_slot[h] == credit_slot[g]) && (rank_h < rank_g)) begin
          ahead = ahead + 1'b1;
        end
      end
      credit_take[g] = credit_req[g] && (credit_r[credit_slot[g]] > ahead);
    end
  end

  // Count credits and hits not yet sent per slot
  // A gated hit gives its credit back here, because it never reaches the
  // slot buffer. The takes and the credit from the slot buffer settle late
  // in the cycle, so both counts are formed first for every number of takes
  // and the late terms only select one.
  always_comb begin
    for (int s = 0; s < NUM_WALKS; s++) begin
      logic [NUM_GROUPS-1:0] taken;
      logic [NUM_GROUPS-1:0] dropped;
      logic [NUM_GROUPS+1:0] at_least;
      logic                  exact;
      logic [  CREDIT_W-1:0] kept;
      logic [  CREDIT_W-1:0] credit_plain;
      logic [  CREDIT_W-1:0] credit_plus;
      logic [ PENDING_W-1:0] left;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        taken[g]   = credit_take[g] && (credit_slot[g] == WALK_W'(s));
        dropped[g] = gated_pop[g] && (hit_head[g].slot == WALK_W'(s));
      end

      // Find the number of takes as a thermometer code
      at_least = '0;
      for (int mask = 0; mask < (1 << NUM_GROUPS); mask++) begin
        if ((taken & NUM_GROUPS'(mask)) == NUM_GROUPS'(mask)) begin
          at_least[$countones(mask)] = 1'b1;
        end
      end

      // Sum the early terms
      kept = credit_r[s] + CREDIT_W'($countones(dropped));
      left = pending_r[s] - PENDING_W'($countones(dropped));
      if (merge_valid && (hit_head[merge_pick].slot == WALK_W'(s))) begin
        left = left - 1'b1;
      end

      // Select by the takes
      credit_plain = '0;
      credit_plus = '0;
      pending_nxt[s] = '0;
      for (int k = 0; k <= NUM_GROUPS; k++) begin
        exact = at_least[k] && !at_least[k+1];
        credit_plain = credit_plain | ({CREDIT_W{exact}} & (kept - CREDIT_W'(k)));
        credit_plus = credit_plus | ({CREDIT_W{exact}} & (kept + CREDIT_W'(1) - CREDIT_W'(k)));
        pending_nxt[s] = pending_nxt[s] | ({PENDING_W{exact}} & (left + PENDING_W'(k)));
      end
      credit_nxt[s] = i_credit[s] ? credit_plus : credit_plain;
      if (take_wd && (dispatch_slot_r == WALK_W'(s))) begin
        credit_nxt[s] = CREDIT_FULL;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_rotate_r <= '0;
      for (int s = 0; s < NUM_WALKS; s++) begin
        credit_r[s] <= CREDIT_FULL;
        pending_r[s] <= '0;
        credit_ok_r[s] <= 1'b0;
      end
    end else begin
      credit_rotate_r <= credit_rotate_r + 1'b1;
      for (int s = 0; s < NUM_WALKS; s++) begin
        credit_r[s] <= credit_nxt[s];
        pending_r[s] <= pending_nxt[s];
        credit_ok_r[s] <= (credit_nxt[s] != '0);
      end
    end
  end

  // Track the chains of every row
  always_comb begin
    row_live_nxt = row_live_r;
    row_mask_nxt = row_mask_r;
    if (ins_valid_r) begin
      row_live_nxt[ins_chain_r] = 1'b1;
      row_mask_nxt[ins_chain_r] = ins_group;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (finish_valid[g]) begin
        row_mask_nxt[finish_chain[g]][g] = 1'b0;
      end
      if (trunc_accept[g]) begin
        row_mask_nxt[trunc_chain[g]][g] = 1'b0;
      end
    end
    if (done_valid && !msg_full && (trunc_valid == '0)) begin
      row_live_nxt[done_chain] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_live_r <= '0;
      for (int c = 0; c < CHAINS; c++) begin
        row_mask_r[c] <= '0;
      end
    end else begin
      row_live_r <= row_live_nxt;
      row_mask_r <= row_mask_nxt;
    end
  end

  // Find a finished row
  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      row_done[c] = row_live_r[c] && (row_mask_r[c] == '0);
    end
    done_chain = '0;
    done_valid = 1'b0;
    for (int c = CHAINS - 1; c >= 0; c--) begin
      if (row_done[c]) begin
        done_chain = CHAIN_W'(c);
        done_valid = 1'b1;
      end
    end
  end

  // Queue one message a cycle, truncations first
  always_comb begin
    trunc_accept = '0;
    msg_push = 1'b0;
    msg_push_data = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (trunc_valid[g] && !msg_full) begin
        trunc_accept = '0;
        trunc_accept[g] = 1'b1;
        msg_push = 1'b1;
        msg_push_data.is_trunc = 1'b1;
        msg_push_data.row = first_row_r[trunc_chain[g][CHAIN_W-1:OFFSET_W]]
            + HELD_W'(trunc_chain[g][OFFSET_W-1:0]);
        msg_push_data.group = GROUP_W'(g);
        msg_push_data.tail = trunc_tail[g];
        msg_push_data.count = trunc_count[g];
        msg_push_data.leaked = trunc_leaked[g];
      end
    end
    if (!msg_push && done_valid && !msg_full) begin
      msg_push = 1'b1;
      msg_push_data.is_trunc = 1'b0;
      msg_push_data.row = first_row_r[done_chain[CHAIN_W-1:OFFSET_W]]
          + HELD_W'(done_chain[OFFSET_W-1:0]);
    end
  end

  assign trunc_ready = trunc_accept;

  tgr_fifo #(
      .WIDTH($bits(walk_msg_t)),
      .DEPTH(MSG_DEPTH)
  ) u_messages (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (msg_push),
      .i_push_data(msg_push_data),
      .o_full     (msg_full),
      .o_pop_valid(o_wmsg_valid),
      .o_pop_data (o_wmsg),
      .i_pop      (msg_pop),
      .o_count    (msg_count)
  );

  assign msg_pop   = o_wmsg_valid && i_wmsg_ready;

  // Drop every gated engine head at once
  assign gated_pop = hit_valid & hit_gated;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gated_count_r <= '0;
    end else begin
      gated_count_r <= GATED_COUNT_W'($countones(gated_pop));
    end
  end

  assign o_gated_count = gated_count_r;

  // Merge the other engine hits round robin
  assign merge_ready   = hit_valid & ~hit_gated;

  always_comb begin
    merge_pick  = '0;
    merge_valid = 1'b0;
    for (int k = NUM_GROUPS - 1; k >= 0; k--) begin
      if (merge_ready[GROUP_W'(k)+merge_pointer_r]) begin
        merge_pick  = GROUP_W'(k) + merge_pointer_r;
        merge_valid = 1'b1;
      end
    end
    hit_pop = gated_pop;
    if (merge_valid) begin
      hit_pop[merge_pick] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_pointer_r <= '0;
      hit_valid_r <= 1'b0;
    end else begin
      hit_valid_r <= merge_valid;
      if (merge_valid) begin
        merge_pointer_r <= merge_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge_valid) begin
      hit_r <= hit_head[merge_pick];
    end
  end

  assign o_hit_valid = hit_valid_r;
  assign o_hit = hit_r;

  // End a walk once its rows are read, its rows reported and its hits sent
  always_comb begin
    for (int s = 0; s < NUM_WALKS; s++) begin
      end_ready[s] = busy_r[s] && !ended_r[s] && (read_offset_r[s] == window_r[s])
          && !(hr_wait_r && (hr_wait_chain_r[CHAIN_W-1:OFFSET_W] == WALK_W'(s)))
          && !(ins_valid_r && (ins_slot == WALK_W'(s)))
          && (row_live_r[s*WIN_MAX+:WIN_MAX] == '0) && (pending_r[s] == '0)
          && !(hit_valid_r && (hit_r.slot == WALK_W'(s)));
    end
    end_pick = '0;
    end_pick_valid = 1'b0;
    for (int s = NUM_WALKS - 1; s >= 0; s--) begin
      if (end_ready[s]) begin
        end_pick = WALK_W'(s);
        end_pick_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r <= 1'b0;
    end else begin
      end_valid_r <= end_pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_pick_valid) begin
      end_slot_r <= end_pick;
      end_truncated_r <= truncated_r[end_pick];
      end_corrected_r <= corrected_r[end_pick];
    end
  end

  assign o_end_valid = end_valid_r;
  assign o_end_slot = end_slot_r;
  assign o_end_truncated = end_truncated_r;
  assign o_end_corrected = end_corrected_r;

  // Assertions
`ifndef SYNTHESIS
  gate_t dispatch_gate_r[NUM_WALKS];
  gate_t gate_seen_r[NUM_WALKS];
  logic [NUM_WALKS-1:0] busy_seen_r;

  // Apply the gate rule in integers
  function automatic logic gate_keeps(gate_t gate, logic [OFFSET_W-1:0] offset,
                                      logic [FINE_W-1:0] fine);
    int hit_time;
    hit_time = int'(offset) * (1 << FINE_W) + int'(fine);
    return !gate.on || ((hit_time >= int'(gate.start)) && (hit_time < int'(gate.stop)));
  endfunction

  // Copy each gate at its dispatch
  always_ff @(posedge i_clk) begin
    if (take_wd) begin
      dispatch_gate_r[dispatch_slot_r] <= i_wd.gate;
    end
  end

  // Keep last cycle's gates and busy slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_seen_r <= '0;
    end else begin
      busy_seen_r <= busy_r;
    end
    gate_seen_r <= gate_r;
  end

  for (genvar s = 0; s < NUM_WALKS; s++) begin : g_gate_check
    a_gate_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     busy_seen_r[s] |-> gate_r[s] == gate_seen_r[s])
    else $error("tgr_walk: gate of a busy slot changed");
  end

  // Count the credit and pending changes of each slot in integers
  int credit_expect [NUM_WALKS];
  int pending_expect[NUM_WALKS];

  always_comb begin
    for (int s = 0; s < NUM_WALKS; s++) begin
      credit_expect[s]  = int'(credit_r[s]) + int'(i_credit[s]);
      pending_expect[s] = int'(pending_r[s]);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (credit_take[g] && (int'(credit_slot[g]) == s)) begin
          credit_expect[s]--;
          pending_expect[s]++;
        end
        if (hit_pop[g] && hit_gated[g] && (int'(hit_head[g].slot) == s)) begin
          credit_expect[s]++;
        end
        if (hit_pop[g] && (int'(hit_head[g].slot) == s)) begin
          pending_expect[s]--;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_WALKS; s++) begin : g_count_check
    a_gated_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !(take_wd && (dispatch_slot_r == WALK_W'(s)))
                     |-> int'(credit_nxt[s]) == credit_expect[s])
    else $error("tgr_walk: credit count differs from the takes and returns of its slot");

    a_pending_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     int'(pending_nxt[s]) == pending_expect[s])
    else $error("tgr_walk: pending count differs from the takes and pops of its slot");
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_head_check
    a_head_gated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     hit_valid[g] |-> hit_gated[g] == !gate_keeps(
        dispatch_gate_r[hit_head[g].slot], hit_head[g].offset, hit_head[g].hit.fine
    ))
    else $error("tgr_walk: gated flag differs from the gate of the walk");

    a_gated_dropped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     hit_valid[g] && hit_gated[g] |-> hit_pop[g])
    else $error("tgr_walk: gated head held in its engine");
  end

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hit_pop & ~hit_valid) == '0)
  else $error("tgr_walk: pop of an empty engine queue");

  a_merge_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   merge_valid |-> hit_valid[merge_pick] && !hit_gated[merge_pick])
  else $error("tgr_walk: gated hit offered to the merge");

  a_hit_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit_valid |-> gate_keeps(
      dispatch_gate_r[o_hit.slot], o_hit.offset, o_hit.hit.fine
  ))
  else $error("tgr_walk: gated hit sent");

  // Count the gated pops of last cycle
  int gated_pops;
  int gated_seen_r;

  always_comb begin
    gated_pops = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (hit_pop[g] && hit_gated[g]) begin
        gated_pops++;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gated_seen_r <= 0;
    end else begin
      gated_seen_r <= gated_pops;
    end
  end

  a_gated_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_gated_count) == gated_seen_r)
  else $error("tgr_walk: gated count differs from the gated pops");

  a_window_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_wd |-> (i_wd.window != '0) && (32'(i_wd.window) <= WIN_MAX))
  else $error("tgr_walk: dispatch window out of range");

  a_release_ended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_release_valid |-> busy_r[i_release_slot] && ended_r[i_release_slot])
  else $error("tgr_walk: release of a slot that has not ended");

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (credit_r[0] <= CREDIT_FULL) && (credit_r[1] <= CREDIT_FULL)
                   && (credit_r[2] <= CREDIT_FULL) && (credit_r[3] <= CREDIT_FULL))
  else $error("tgr_walk: credit above the slot buffer depth");

  a_credit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_credit != '0 |-> (i_credit & busy_r) == i_credit)
  else $error("tgr_walk: credit for an idle slot");

  a_credit_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_wd |-> !i_credit[dispatch_slot_r] && (credit_r[dispatch_slot_r] == CREDIT_FULL))
  else $error("tgr_walk: slot reused with credits outstanding");

  a_hit_for_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit_valid |-> busy_r[o_hit.slot])
  else $error("tgr_walk: hit for an idle slot");

  a_row_not_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ins_valid_r |-> !row_live_r[ins_chain_r])
  else $error("tgr_walk: row started twice");

  a_message_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wmsg_valid && !i_wmsg_ready |=> o_wmsg_valid && $stable(
      o_wmsg
  ))
  else $error("tgr_walk: walk message changed while stalled");

  a_message_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(msg_count) <= MSG_DEPTH)
  else $error("tgr_walk: message queue count out of range");

  a_hr_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_hr_valid && !i_hr_grant |=> o_hr_valid && $stable(
      o_hr_row
  ))
  else $error("tgr_walk: held-row request withdrawn");
`endif

endmodule
