// Instance lane model as a source of tgr_agg

module tb_agg_source
  import tgr_agg_pkg::*;
  import tb_agg_pkg::*;
#(
    parameter int SOURCE = 0
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_raw_req,
    output logic               o_valid,
    output logic [BLOCK_W-1:0] o_block,
    output logic [BLOCK_W-1:0] o_plain,
    input  logic               i_ready,
    output logic               o_raw
);

  typedef enum int {
    OFFER_ITEM,
    OFFER_INSERT,
    OFFER_IDLE
  } offer_e;

  tb_agg_source_ctl ctl;

  // Lane state
  logic [SCRAMBLER_W-1:0] scrambler = '1;
  logic [SCRAMBLER_W-1:0] scrambler_after;
  offer_e offer_kind = OFFER_IDLE;
  bit offer_raw = 0;
  bit taken = 0;
  bit have_take = 0;
  longint unsigned edges = 0;
  longint unsigned last_take = 0;
  bit in_reset = 1;
  bit reset_idle_due = 0;
  bit exit_idle_due = 0;
  logic req_at_edge = 0;
  logic [7:0] req_history = '0;
  int req_delay = 0;

  initial begin
    ctl = new(SOURCE);
    source_ctl[SOURCE] = ctl;
    o_valid = 0;
    o_block = '0;
    o_plain = '0;
    o_raw = 0;
  end

  // Offer one block for the next edge
  function automatic void offer(logic [BLOCK_W-1:0] plain, offer_e kind);
    logic [SCRAMBLER_W-1:0] state;
    o_valid = 1;
    o_plain = plain;
    ctl.offering = kind != OFFER_IDLE;
    offer_kind = kind;
    offer_raw = o_raw;
    if (o_raw) begin
      o_block = plain;
    end else begin
      state = scrambler;
      o_block = {scramble(plain[BLOCK_W-1:2], state), plain[1:0]};
      scrambler_after = state;
    end
  endfunction

  // Record a block taken at this edge
  always @(posedge i_clk) begin
    edges++;
    req_at_edge = i_raw_req;
    taken = 0;
    if (o_valid && i_ready && i_rst_n) begin
      taken = 1;
      ctl.taken_blocks++;
      ctl.offering = 0;
      have_take = 1;
      last_take = edges;
      if (!offer_raw) scrambler = scrambler_after;
      if (offer_kind == OFFER_ITEM) begin
        ctl.current_index++;
        if (ctl.current_index == ctl.current.blocks.size()) ctl.current = null;
      end
    end
  end

  // Choose the block of the next edge
  always @(negedge i_clk) begin
    req_history = {req_history[6:0], i_raw_req};
    if (req_history[0] != req_history[1]) req_delay = int'($urandom_range(0, ctl.req_delay_max));
    if (ctl.endless) begin
      while (ctl.items.size() < ctl.queue_target) ctl.add_frame();
    end

    // Core reset of the instance
    if (!i_rst_n) begin
      o_valid = 0;
      ctl.offering = 0;
      o_raw = req_at_edge;
      ctl.current = null;
      scrambler = '1;
      have_take = 0;
      exit_idle_due = 0;
      in_reset = 1;
    end else begin
      if (in_reset) begin
        in_reset = 0;
        reset_idle_due = !o_raw;
      end

      // Hold an offered block until it is taken
      if (!(o_valid && !taken)) begin
        o_valid = 0;
        ctl.offering = 0;

        // Follow the raw request between frames
        if (req_history[req_delay] != o_raw && ctl.current == null) begin
          if (o_raw) exit_idle_due = 1;
          o_raw = req_history[req_delay];
        end else if (o_raw) begin
          if (int'($urandom_range(0, 99)) >= ctl.gap_percent) begin
            if (ctl.current == null && ctl.items.size() != 0) ctl.start_next();
            if (ctl.current != null) offer(ctl.next_block(), OFFER_ITEM);
          end
        end else if (!have_take || edges + 1 - last_take >= BLOCK_CYCLES) begin
          if (reset_idle_due || exit_idle_due) begin
            reset_idle_due = 0;
            exit_idle_due = 0;
            offer(make_idle(), OFFER_IDLE);
          end else if (ctl.current != null) begin
            if (ctl.service_next() && int'($urandom_range(0, 99)) < ctl.inner_service_percent) begin
              offer(ctl.items.pop_front().blocks[0], OFFER_INSERT);
            end else if (int'($urandom_range(0, 99)) < ctl.inner_idle_percent) begin
              offer(make_idle(), OFFER_IDLE);
            end else begin
              offer(ctl.next_block(), OFFER_ITEM);
            end
          end else if (ctl.items.size() != 0) begin
            ctl.start_next();
            offer(ctl.next_block(), OFFER_ITEM);
          end else begin
            offer(make_idle(), OFFER_IDLE);
          end
        end
      end
    end
  end

endmodule
