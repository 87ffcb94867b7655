// Event builder

module tgr_evb
  import tgr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Event descriptors
    input  logic        i_ev_valid,
    input  event_desc_t i_ev,
    output logic        o_ev_ready,
    output logic        o_served_done,

    // Walk progress
    input logic                   i_start_valid,
    input logic                   i_hit_valid,
    input walk_hit_t              i_hit,
    input logic                   i_end_valid,
    input logic      [WALK_W-1:0] i_end_slot,
    input logic                   i_end_truncated,
    input logic                   i_end_corrected,

    // Credit and release
    output logic [NUM_WALKS-1:0] o_credit,
    output logic                 o_release_valid,
    output logic [   WALK_W-1:0] o_release_slot,

    // Event items
    output logic      o_item_valid,
    output evb_item_t o_item,
    input  logic      i_item_ready,
    output logic      o_event_sent,
    output logic      o_truncated
);

  localparam int SLOT_COUNT_W = $clog2(HIT_BUF + 1);
  localparam int STARTS_W = WALK_W + 1;
  localparam int BUF_W = OFFSET_W + HIT_W;

  typedef enum logic [1:0] {
    ST_HEADER = 2'd0,
    ST_HITS = 2'd1,
    ST_TRAILER = 2'd2,
    ST_SKIP_TRAILER = 2'd3
  } state_e;

  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    hit_t hit;
  } slot_hit_t;

  // Output entry carries the slot so that the release follows the trailer
  typedef struct packed {
    logic served;
    logic [WALK_W-1:0] slot;
    evb_item_t item;
  } out_t;

  state_e state_r;
  state_e state_nxt;
  logic [WALK_W-1:0] slot_r;
  logic [STARTS_W-1:0] starts_r;
  logic [STARTS_W-1:0] begun_r;
  logic started;
  logic [HITS_W-1:0] hits_r;
  logic [TAG_W-1:0] tag_r;
  logic [NUM_WALKS-1:0] ended_r;
  logic [NUM_WALKS-1:0] end_truncated_r;
  logic [NUM_WALKS-1:0] end_corrected_r;
  logic [WALK_W-1:0] next_slot;
  logic kept_ready_r;

  // Slot buffers
  logic [NUM_WALKS-1:0] buf_push;
  logic [NUM_WALKS-1:0] buf_full;
  logic [NUM_WALKS-1:0] buf_valid;
  slot_hit_t buf_head[NUM_WALKS];
  logic [NUM_WALKS-1:0] buf_pop;
  logic [SLOT_COUNT_W-1:0] buf_count[NUM_WALKS];
  slot_hit_t hit_data;

  // Output
  logic out_push;
  logic out_ready;
  out_t out_data;
  logic out_valid;
  out_t out_head;
  logic out_take;
  logic trailer_taken_r;
  logic served_taken_r;
  logic truncated_taken_r;
  logic [WALK_W-1:0] release_slot_r;

  // Store hits per slot
  assign hit_data.offset = i_hit.offset;
  assign hit_data.hit = i_hit.hit;

  for (genvar s = 0; s < NUM_WALKS; s++) begin : g_slot
    assign buf_push[s] = i_hit_valid && (i_hit.slot == WALK_W'(s));

    tgr_fifo #(
        .WIDTH(BUF_W),
        .DEPTH(HIT_BUF)
    ) u_buffer (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (buf_push[s]),
        .i_push_data(hit_data),
        .o_full     (buf_full[s]),
        .o_pop_valid(buf_valid[s]),
        .o_pop_data (buf_head[s]),
        .i_pop      (buf_pop[s]),
        .o_count    (buf_count[s])
    );
  end

  // Remember walk starts and ends
  assign started   = (starts_r != begun_r);
  assign next_slot = begun_r[WALK_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starts_r <= '0;
      ended_r <= '0;
      end_truncated_r <= '0;
      end_corrected_r <= '0;
    end else begin
      if (i_start_valid) begin
        starts_r <= starts_r + 1'b1;
      end
      for (int s = 0; s < NUM_WALKS; s++) begin
        if (i_end_valid && (i_end_slot == WALK_W'(s))) begin
          ended_r[s] <= 1'b1;
          end_truncated_r[s] <= i_end_truncated;
          end_corrected_r[s] <= i_end_corrected;
        end else if ((state_r == ST_TRAILER) && out_ready && (slot_r == WALK_W'(s))) begin
          ended_r[s] <= 1'b0;
        end
      end
    end
  end

  // Step through header, hits and trailer
  always_comb begin
    state_nxt = state_r;
    out_push = 1'b0;
    out_data = '0;
    o_ev_ready = 1'b0;
    buf_pop = '0;
    unique case (state_r)
      ST_HEADER: begin
        // Hold a gated event's header until a hit to send or the walk's end
        // is there, so the lane finds its first data word ready.
        o_ev_ready = i_rst_n && out_ready
            && (i_ev.skipped || (started && (!i_ev.gate || kept_ready_r)));
        out_data.item.kind = ITEM_HEADER;
        out_data.item.header = i_ev;
        if (i_ev_valid && o_ev_ready) begin
          out_push  = 1'b1;
          state_nxt = i_ev.skipped ? ST_SKIP_TRAILER : ST_HITS;
        end
      end
      ST_HITS: begin
        out_data.item.kind = ITEM_HIT;
        out_data.item.offset = buf_head[slot_r].offset;
        out_data.item.hit = buf_head[slot_r].hit;
        if (buf_valid[slot_r]) begin
          if (out_ready) begin
            out_push = 1'b1;
            buf_pop[slot_r] = 1'b1;
          end
        end else if (ended_r[slot_r]) begin
          state_nxt = ST_TRAILER;
        end
      end
      ST_TRAILER: begin
        out_data.served = 1'b1;
        out_data.slot = slot_r;
        out_data.item.kind = ITEM_TRAILER;
        out_data.item.trailer.hits = hits_r;
        out_data.item.trailer.truncated = end_truncated_r[slot_r];
        out_data.item.trailer.corrected = end_corrected_r[slot_r];
        out_data.item.trailer.tag = tag_r;
        if (out_ready) begin
          out_push  = 1'b1;
          state_nxt = ST_HEADER;
        end
      end
      ST_SKIP_TRAILER: begin
        out_data.item.kind = ITEM_TRAILER;
        out_data.item.trailer.tag = tag_r;
        if (out_ready) begin
          out_push  = 1'b1;
          state_nxt = ST_HEADER;
        end
      end
      default: begin
        state_nxt = ST_HEADER;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_HEADER;
      slot_r  <= '0;
      begun_r <= '0;
      hits_r  <= '0;
      tag_r   <= '0;
    end else begin
      state_r <= state_nxt;
      if ((state_r == ST_HEADER) && i_ev_valid && o_ev_ready) begin
        tag_r  <= i_ev.tag;
        hits_r <= '0;
        if (!i_ev.skipped) begin
          slot_r  <= begun_r[WALK_W-1:0];
          begun_r <= begun_r + 1'b1;
        end
      end
      if ((state_r == ST_HITS) && out_push) begin
        hits_r <= hits_r + 1'b1;
      end
    end
  end

  // Note a hit or an ended walk in the next slot
  // The flag is one cycle old, which is safe because neither condition is
  // undone outside the hit state of that slot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_ready_r <= 1'b0;
    end else begin
      kept_ready_r <= buf_valid[next_slot] || ended_r[next_slot];
    end
  end

  // Return a credit for every hit that leaves a slot buffer
  assign o_credit = buf_pop;

  // Decouple the encoder handshake
  tgr_skid #(
      .WIDTH($bits(out_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (out_data),
      .o_valid(out_valid),
      .i_ready(i_item_ready),
      .o_data (out_head)
  );

  assign o_item_valid = out_valid;
  assign o_item = out_head.item;
  assign out_take = out_valid && i_item_ready;

  // Signal the trailer one cycle after the encoder takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trailer_taken_r <= 1'b0;
      served_taken_r <= 1'b0;
      truncated_taken_r <= 1'b0;
    end else begin
      trailer_taken_r <= out_take && (out_head.item.kind == ITEM_TRAILER);
      served_taken_r <= out_take && (out_head.item.kind == ITEM_TRAILER) && out_head.served;
      truncated_taken_r <= out_take && (out_head.item.kind == ITEM_TRAILER)
          && out_head.item.trailer.truncated;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_take) begin
      release_slot_r <= out_head.slot;
    end
  end

  assign o_event_sent = trailer_taken_r;
  assign o_truncated = truncated_taken_r;
  assign o_served_done = served_taken_r;
  assign o_release_valid = served_taken_r;
  assign o_release_slot = release_slot_r;

  // Assertions
`ifndef SYNTHESIS
  // Count the hits taken since the last header
  logic [HITS_W-1:0] sent_hits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_hits_r <= '0;
    end else if (out_take && (o_item.kind == ITEM_HEADER)) begin
      sent_hits_r <= '0;
    end else if (out_take && (o_item.kind == ITEM_HIT)) begin
      sent_hits_r <= sent_hits_r + 1'b1;
    end
  end

  a_trailer_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_take && (o_item.kind == ITEM_TRAILER) |-> o_item.trailer.hits == sent_hits_r)
  else $error("tgr_evb: trailer hit count differs from the hits sent");

  // Count the hits pushed for each walk
  logic [HITS_W-1:0] pushed_hits_r[NUM_WALKS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_WALKS; s++) begin
        pushed_hits_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_WALKS; s++) begin
        if ((state_r == ST_TRAILER) && out_push && (slot_r == WALK_W'(s))) begin
          pushed_hits_r[s] <= '0;
        end else if (buf_push[s]) begin
          pushed_hits_r[s] <= pushed_hits_r[s] + 1'b1;
        end
      end
    end
  end

  a_trailer_pushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_TRAILER) && out_push |-> out_data.item.trailer.hits == pushed_hits_r[slot_r])
  else $error("tgr_evb: trailer hit count differs from the hits pushed for the walk");

  a_gated_header_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_HEADER) && i_ev_valid && o_ev_ready && !i_ev.skipped && i_ev.gate
                   |-> buf_valid[next_slot] || ended_r[next_slot])
  else $error("tgr_evb: gated header sent with nothing to follow it");

  a_hits_wait_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   buf_pop != '0 |-> (state_r == ST_HITS) && out_push && (buf_pop == (NUM_WALKS'(1) << slot_r)))
  else $error("tgr_evb: hit left its slot buffer without being sent");

  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (buf_push & buf_full) == '0)
  else $error("tgr_evb: hit for a full slot buffer");

  a_start_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(STARTS_W'(starts_r - begun_r)) <= NUM_WALKS)
  else $error("tgr_evb: more walks started than slots");

  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_end_valid |-> !ended_r[i_end_slot])
  else $error("tgr_evb: walk ended twice");

  a_item_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_item_valid && !i_item_ready |=> o_item_valid && $stable(
      o_item
  ))
  else $error("tgr_evb: item changed while stalled");

  a_hits_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_HITS) && out_push |-> hits_r != '1)
  else $error("tgr_evb: hit count overflow");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (32'(buf_count[0]) <= HIT_BUF) && (32'(buf_count[1]) <= HIT_BUF)
                   && (32'(buf_count[2]) <= HIT_BUF) && (32'(buf_count[3]) <= HIT_BUF))
  else $error("tgr_evb: slot buffer count out of range");
`endif

endmodule
