// Walk engine of one group

module tgr_walk_engine
  import tgr_pkg::*;
#(
    // Size for the six cycles from a load to the pop of its hit at one load a cycle
    parameter int HIT_FIFO_DEPTH = 6,
    parameter int ISSUE_DEPTH = 2,
    parameter int TRUNC_DEPTH = 5,
    localparam int CHAINS = NUM_WALKS * WIN_MAX,
    localparam int CHAIN_W = WALK_W + OFFSET_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Chain start
    input logic               i_ins_valid,
    input logic [CHAIN_W-1:0] i_ins_chain,
    input logic [ENTRY_W-1:0] i_ins_head,
    input logic [COUNT_W-1:0] i_ins_count,

    // Credit request
    input  logic [NUM_WALKS-1:0] i_credit_ok,
    output logic                 o_credit_req,
    output logic [   WALK_W-1:0] o_credit_slot,
    input  logic                 i_credit_take,

    // Link read
    output logic               o_wk_valid,
    output logic [ENTRY_W-1:0] o_wk_entry,
    input  logic               i_wk_grant,
    input  logic [ENTRY_W-1:0] i_lnk_next,
    input  logic               i_lnk_single,
    input  logic               i_lnk_double,

    // Data read
    output logic               o_rd_valid,
    output logic [ENTRY_W-1:0] o_rd_entry,
    input  logic               i_rd_grant,
    input  hit_t               i_rd_data,

    // Gates of the walk slots
    input gate_t i_gate[NUM_WALKS],

    // Chain end
    output logic               o_finish_valid,
    output logic [CHAIN_W-1:0] o_finish_chain,
    output logic               o_corr_valid,
    output logic [ WALK_W-1:0] o_corr_slot,

    // Truncated chains
    output logic               o_trunc_valid,
    output logic [CHAIN_W-1:0] o_trunc_chain,
    output logic [ENTRY_W-1:0] o_trunc_tail,
    output logic [COUNT_W-1:0] o_trunc_count,
    output logic [COUNT_W-1:0] o_trunc_leaked,
    input  logic               i_trunc_ready,

    // Hits
    output logic      o_hit_valid,
    output walk_hit_t o_hit,
    output logic      o_hit_gated,
    input  logic      i_hit_pop
);

  localparam int SPACE_W = $clog2(HIT_FIFO_DEPTH + 1);
  localparam int HIT_COUNT_W = $clog2(HIT_FIFO_DEPTH + 1);
  localparam int ISSUE_COUNT_W = $clog2(ISSUE_DEPTH + 1);
  localparam int TRUNC_COUNT_W = $clog2(TRUNC_DEPTH + 1);
  localparam logic [SPACE_W-1:0] SPACE_FULL = SPACE_W'(HIT_FIFO_DEPTH);
  localparam logic [ISSUE_COUNT_W-1:0] ISSUE_FULL = ISSUE_COUNT_W'(ISSUE_DEPTH);
  localparam logic [TRUNC_COUNT_W-1:0] TRUNC_LIMIT = TRUNC_COUNT_W'(TRUNC_DEPTH - ISSUE_DEPTH - 2);
  localparam int BOUND_W = FINE_W + 1;
  localparam logic [BOUND_W-1:0] BOUND_ALL = BOUND_W'(1 << FINE_W);

  typedef struct packed {
    logic [CHAIN_W-1:0] chain;
    logic [ENTRY_W-1:0] entry;
    logic               need_link;
  } issue_t;

  typedef struct packed {
    logic [WALK_W-1:0]   slot;
    logic                gated;
    logic [OFFSET_W-1:0] offset;
    hit_t                hit;
  } queued_hit_t;

  typedef struct packed {
    logic [CHAIN_W-1:0] chain;
    logic [ENTRY_W-1:0] tail;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] leaked;
  } trunc_t;

  // Chain table
  logic [CHAINS-1:0] live_r;
  logic [CHAINS-1:0] live_nxt;
  logic [CHAINS-1:0] busy_r;
  logic [CHAINS-1:0] busy_nxt;
  logic [ENTRY_W-1:0] next_r[CHAINS];
  logic [COUNT_W-1:0] remaining_r[CHAINS];
  logic [COUNT_W-1:0] count_r[CHAINS];

  // Selection
  logic [CHAINS-1:0] ready;
  logic [CHAINS-1:0] ready_upper;
  logic [CHAIN_W-1:0] pointer_r;
  logic [CHAIN_W-1:0] pick;
  logic pick_valid;
  logic can_load;
  logic load;
  issue_t load_item;

  // Issue queue
  logic issue_full;
  logic [ISSUE_COUNT_W-1:0] issue_count;
  logic issue_valid;
  issue_t issue_head;
  logic step;

  // Responses
  logic lnk_wait_r;
  logic [CHAIN_W-1:0] lnk_wait_chain_r;
  logic [ENTRY_W-1:0] lnk_wait_entry_r;
  logic lnk_pend_r;
  logic [CHAIN_W-1:0] lnk_chain_r;
  logic [ENTRY_W-1:0] lnk_entry_r;
  logic dat_wait_r;
  logic [CHAIN_W-1:0] dat_wait_chain_r;
  logic dat_late_r;
  logic [CHAIN_W-1:0] dat_late_chain_r;
  logic dat_pend_r;
  logic [CHAIN_W-1:0] dat_chain_r;
  logic [SPACE_W-1:0] space_r;
  logic [SPACE_W-1:0] space_nxt;

  // Gate bounds of the returning hit
  logic [BOUND_W-1:0] low_bound;
  logic [BOUND_W-1:0] high_bound;
  logic [BOUND_W-1:0] low_bound_r;
  logic [BOUND_W-1:0] high_bound_r;

  // Truncation queue
  logic trunc_push;
  trunc_t trunc_push_data;
  logic trunc_full;
  logic [TRUNC_COUNT_W-1:0] trunc_count;
  trunc_t trunc_head;
  logic trunc_pop;

  // Hit queue
  logic hit_full;
  logic [HIT_COUNT_W-1:0] hit_count;
  queued_hit_t hit_push_data;
  queued_hit_t hit_pop_data;

  // Find ready chains
  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      ready[c] = live_r[c] && !busy_r[c] && i_credit_ok[c/WIN_MAX];
      ready_upper[c] = ready[c] && (CHAIN_W'(c) >= pointer_r);
    end
  end

  // Pick round robin from the pointer
  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int c = CHAINS - 1; c >= 0; c--) begin
      if (ready[c]) begin
        pick = CHAIN_W'(c);
        pick_valid = 1'b1;
      end
    end
    for (int c = CHAINS - 1; c >= 0; c--) begin
      if (ready_upper[c]) begin
        pick = CHAIN_W'(c);
      end
    end
  end

  // A load needs room for its hit, a free issue place and room for a possible truncation
  // Every queued step and both link stages may still truncate, so the limit
  // keeps ISSUE_DEPTH + 2 places free.
  assign can_load = pick_valid && (space_r != '0) && (issue_count != ISSUE_FULL)
      && (trunc_count <= TRUNC_LIMIT);
  assign o_credit_req = can_load;
  assign o_credit_slot = pick[CHAIN_W-1:OFFSET_W];
  assign load = can_load && i_credit_take;

  always_comb begin
    load_item.chain = pick;
    load_item.entry = next_r[pick];
    load_item.need_link = (remaining_r[pick] > COUNT_W'(1));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else if (load) begin
      pointer_r <= pick + 1'b1;
    end
  end

  // Queue issued steps
  tgr_fifo #(
      .WIDTH($bits(issue_t)),
      .DEPTH(ISSUE_DEPTH)
  ) u_issue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (load),
      .i_push_data(load_item),
      .o_full     (issue_full),
      .o_pop_valid(issue_valid),
      .o_pop_data (issue_head),
      .i_pop      (step),
      .o_count    (issue_count)
  );

  // Present reads, step only when every read is granted
  assign o_rd_valid = issue_valid;
  assign o_rd_entry = issue_head.entry;
  assign o_wk_valid = issue_valid && issue_head.need_link;
  assign o_wk_entry = issue_head.entry;
  assign step = issue_valid && i_rd_grant && (!issue_head.need_link || i_wk_grant);

  // Track responses
  // The link word returns two cycles after the step and the record three,
  // because the bucket registers its decoded link word and the hit buffer
  // registers its read request and its read data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lnk_wait_r <= 1'b0;
      lnk_pend_r <= 1'b0;
      dat_wait_r <= 1'b0;
      dat_late_r <= 1'b0;
      dat_pend_r <= 1'b0;
    end else begin
      lnk_wait_r <= step && issue_head.need_link;
      lnk_pend_r <= lnk_wait_r;
      dat_wait_r <= step;
      dat_late_r <= dat_wait_r;
      dat_pend_r <= dat_late_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      lnk_wait_chain_r <= issue_head.chain;
      lnk_wait_entry_r <= issue_head.entry;
      dat_wait_chain_r <= issue_head.chain;
    end
    if (lnk_wait_r) begin
      lnk_chain_r <= lnk_wait_chain_r;
      lnk_entry_r <= lnk_wait_entry_r;
    end
    if (dat_wait_r) begin
      dat_late_chain_r <= dat_wait_chain_r;
    end
    if (dat_late_r) begin
      dat_chain_r  <= dat_late_chain_r;
      low_bound_r  <= low_bound;
      high_bound_r <= high_bound;
    end
  end

  // Turn the gate into fine-time bounds inside the crossing of the hit
  // The bounds are set a cycle before the record returns, so that only two
  // 9-bit compares follow the read data of the hit buffer. A record is kept
  // when low_bound <= fine < high_bound, so a low bound of 256 keeps nothing
  // and a high bound of 256 keeps the rest of the crossing.
  always_comb begin
    gate_t gate;
    logic [OFFSET_W-1:0] offset;
    gate = i_gate[dat_late_chain_r[CHAIN_W-1:OFFSET_W]];
    offset = dat_late_chain_r[OFFSET_W-1:0];
    low_bound = '0;
    high_bound = BOUND_ALL;
    if (gate.on) begin
      if (offset == gate.start[TIME_W-1:FINE_W]) begin
        low_bound = {1'b0, gate.start[FINE_W-1:0]};
      end else if (offset < gate.start[TIME_W-1:FINE_W]) begin
        low_bound = BOUND_ALL;
      end
      if ({1'b0, offset} == gate.stop[GATE_W-1:FINE_W]) begin
        high_bound = {1'b0, gate.stop[FINE_W-1:0]};
      end else if ({1'b0, offset} > gate.stop[GATE_W-1:FINE_W]) begin
        high_bound = '0;
      end
    end
  end

  // Update chain state
  always_comb begin
    live_nxt = live_r;
    busy_nxt = busy_r;
    if (i_ins_valid) begin
      live_nxt[i_ins_chain] = 1'b1;
      busy_nxt[i_ins_chain] = 1'b0;
    end
    if (load) begin
      busy_nxt[pick] = 1'b1;
    end
    if (step && !issue_head.need_link) begin
      live_nxt[issue_head.chain] = 1'b0;
    end
    if (lnk_pend_r) begin
      busy_nxt[lnk_chain_r] = 1'b0;
      if (i_lnk_double) begin
        live_nxt[lnk_chain_r] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      busy_r <= '0;
    end else begin
      live_r <= live_nxt;
      busy_r <= busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ins_valid) begin
      next_r[i_ins_chain] <= i_ins_head;
      remaining_r[i_ins_chain] <= i_ins_count;
      count_r[i_ins_chain] <= i_ins_count;
    end
    if (load) begin
      remaining_r[pick] <= remaining_r[pick] - 1'b1;
    end
    if (lnk_pend_r) begin
      next_r[lnk_chain_r] <= i_lnk_next;
    end
  end

  // Report chain ends
  assign o_finish_valid = step && !issue_head.need_link;
  assign o_finish_chain = issue_head.chain;
  assign o_corr_valid = lnk_pend_r && i_lnk_single;
  assign o_corr_slot = lnk_chain_r[CHAIN_W-1:OFFSET_W];

  // Queue truncations
  assign trunc_push = lnk_pend_r && i_lnk_double;

  always_comb begin
    trunc_push_data.chain  = lnk_chain_r;
    trunc_push_data.tail   = lnk_entry_r;
    trunc_push_data.count  = count_r[lnk_chain_r] - remaining_r[lnk_chain_r];
    trunc_push_data.leaked = remaining_r[lnk_chain_r];
  end

  tgr_fifo #(
      .WIDTH($bits(trunc_t)),
      .DEPTH(TRUNC_DEPTH)
  ) u_trunc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (trunc_push),
      .i_push_data(trunc_push_data),
      .o_full     (trunc_full),
      .o_pop_valid(o_trunc_valid),
      .o_pop_data (trunc_head),
      .i_pop      (trunc_pop),
      .o_count    (trunc_count)
  );

  assign trunc_pop = o_trunc_valid && i_trunc_ready;
  assign o_trunc_chain = trunc_head.chain;
  assign o_trunc_tail = trunc_head.tail;
  assign o_trunc_count = trunc_head.count;
  assign o_trunc_leaked = trunc_head.leaked;

  // Queue hits
  always_comb begin
    hit_push_data.slot = dat_chain_r[CHAIN_W-1:OFFSET_W];
    hit_push_data.gated = ({1'b0, i_rd_data.fine} < low_bound_r)
        || ({1'b0, i_rd_data.fine} >= high_bound_r);
    hit_push_data.offset = dat_chain_r[OFFSET_W-1:0];
    hit_push_data.hit = i_rd_data;
  end

  tgr_fifo #(
      .WIDTH($bits(queued_hit_t)),
      .DEPTH(HIT_FIFO_DEPTH)
  ) u_hits (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (dat_pend_r),
      .i_push_data(hit_push_data),
      .o_full     (hit_full),
      .o_pop_valid(o_hit_valid),
      .o_pop_data (hit_pop_data),
      .i_pop      (i_hit_pop),
      .o_count    (hit_count)
  );

  always_comb begin
    o_hit.slot   = hit_pop_data.slot;
    o_hit.offset = hit_pop_data.offset;
    o_hit.hit    = hit_pop_data.hit;
  end

  assign o_hit_gated = hit_pop_data.gated;

  // Reserve hit queue space at load
  always_comb begin
    space_nxt = space_r;
    if (load && !i_hit_pop) begin
      space_nxt = space_r - 1'b1;
    end else if (i_hit_pop && !load) begin
      space_nxt = space_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      space_r <= SPACE_FULL;
    end else begin
      space_r <= space_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Apply the gate rule in integers
  function automatic logic gate_keeps(gate_t gate, logic [OFFSET_W-1:0] offset,
                                      logic [FINE_W-1:0] fine);
    int hit_time;
    hit_time = int'(offset) * (1 << FINE_W) + int'(fine);
    return !gate.on || ((hit_time >= int'(gate.start)) && (hit_time < int'(gate.stop)));
  endfunction

  a_hit_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dat_pend_r |-> hit_push_data.gated == !gate_keeps(
      i_gate[dat_chain_r[CHAIN_W-1:OFFSET_W]], dat_chain_r[OFFSET_W-1:0], i_rd_data.fine
  ))
  else $error("tgr_walk_engine: gated flag differs from the gate of the walk");

  // Keep last cycle's gates
  gate_t gate_seen_r[NUM_WALKS];

  always_ff @(posedge i_clk) begin
    gate_seen_r <= i_gate;
  end

  a_gate_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dat_pend_r |-> i_gate[dat_chain_r[CHAIN_W-1:OFFSET_W]]
                   == gate_seen_r[dat_chain_r[CHAIN_W-1:OFFSET_W]])
  else $error("tgr_walk_engine: gate changed under a returning record");

  a_insert_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_valid |-> !live_r[i_ins_chain])
  else $error("tgr_walk_engine: chain started twice");

  a_insert_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_valid |-> i_ins_count != '0)
  else $error("tgr_walk_engine: empty chain started");

  a_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_credit_take |-> o_credit_req)
  else $error("tgr_walk_engine: credit given without request");

  a_issue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !issue_full)
  else $error("tgr_walk_engine: issue queue overflow");

  a_hit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dat_pend_r |-> !hit_full)
  else $error("tgr_walk_engine: hit queue overflow");

  a_trunc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trunc_push |-> !trunc_full)
  else $error("tgr_walk_engine: truncation queue overflow");

  a_space_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(space_r) + 32'(hit_count) <= HIT_FIFO_DEPTH)
  else $error("tgr_walk_engine: hit space out of range");

  a_link_wait_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   lnk_wait_r |-> busy_r[lnk_wait_chain_r] && live_r[lnk_wait_chain_r])
  else $error("tgr_walk_engine: link read in flight for an idle chain");

  a_link_chain_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   lnk_pend_r |-> busy_r[lnk_chain_r] && live_r[lnk_chain_r])
  else $error("tgr_walk_engine: link response for an idle chain");

  a_load_link_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   load |-> !(lnk_wait_r && (lnk_wait_chain_r == pick))
                   && !(lnk_pend_r && (lnk_chain_r == pick)))
  else $error("tgr_walk_engine: chain loaded with its link response in flight");

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rd_valid && !step |=> o_rd_valid && $stable(
      o_rd_entry
  ))
  else $error("tgr_walk_engine: read request withdrawn");
`endif

endmodule
