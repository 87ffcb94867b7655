// Source input stage of tgr_agg

module tgr_agg_in
  import tgr_agg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_src_rst_n,

    // Instance lane
    input  logic   i_valid,
    input  block_t i_block,
    output logic   o_ready,
    input  logic   i_raw,

    // Staged blocks
    output logic   o_valid,
    output block_t o_block,
    input  logic   i_ready,
    output logic   o_raw
);

  localparam int ENTRIES = 2;
  localparam int COUNT_W = $clog2(ENTRIES + 1);
  localparam int QUIET_W = $clog2(BLOCK_CYCLES);
  localparam logic [QUIET_W-1:0] QUIET_CYCLES = QUIET_W'(BLOCK_CYCLES - 2);

  typedef struct packed {
    logic   raw;
    block_t block;
  } entry_t;

  // Handshakes
  logic take;
  logic pop;

  // Stage entries, oldest first
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0] valid_nxt;
  entry_t entry_r[ENTRIES];
  entry_t entry_nxt[ENTRIES];
  logic ready_r;
  logic level_r;
  logic hide_r;
  logic [QUIET_W-1:0] quiet_r;
  logic [QUIET_W-1:0] quiet_nxt;

  // Entries after the pop and the write
  logic [ENTRIES-1:0] moved_valid;
  entry_t moved[ENTRIES];
  logic [ENTRIES-1:0] keep;

  assign take = i_valid && ready_r;
  assign pop  = i_ready && o_valid;

  // Shift out the oldest entry and append the new block
  always_comb begin
    moved_valid[0] = pop ? valid_r[1] : valid_r[0];
    moved[0]       = pop ? entry_r[1] : entry_r[0];
    moved_valid[1] = !pop && valid_r[1];
    moved[1]       = entry_r[1];
    if (take) begin
      if (moved_valid[0]) begin
        moved_valid[1] = 1'b1;
        moved[1]       = '{raw: i_raw, block: i_block};
      end else begin
        moved_valid[0] = 1'b1;
        moved[0]       = '{raw: i_raw, block: i_block};
      end
    end
  end

  // Drop the raw entries in a core reset of the instance
  // Scrambled entries stay, because the lane already owns their place in
  // the scrambled stream of the instance.
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_keep
    assign keep[entry] = moved_valid[entry] && (i_src_rst_n || !moved[entry].raw);
  end

  // Close the gap left by a dropped entry
  always_comb begin
    valid_nxt[0] = keep[0] || keep[1];
    valid_nxt[1] = keep[0] && keep[1];
    entry_nxt[0] = keep[0] ? moved[0] : moved[1];
    entry_nxt[1] = moved[1];
  end

  // Wait for the next lane slot after a scrambled block leaves
  // After a scrambled level a block is taken only into an empty stage, and
  // no earlier than the lane can take it. The instance keeps its lane full with idles, so a
  // block taken sooner would fix its content early, and a header arriving
  // meanwhile would wait a whole block time longer than on a released
  // instance.
  always_comb begin
    quiet_nxt = (quiet_r != '0) ? quiet_r - 1'b1 : '0;
    if (pop && !entry_r[0].raw) begin
      quiet_nxt = QUIET_CYCLES;
    end
  end

  // Update the control state
  // A scrambled entry that moves up over a dropped raw head is hidden for a
  // cycle. The lane decides its ready from the raw mark of the waiting block
  // a cycle ahead, and it must see the scrambled block before it takes it,
  // to send a handover marker in front of it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      ready_r <= 1'b1;
      level_r <= 1'b0;
      hide_r  <= 1'b0;
      quiet_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      ready_r <= i_raw ? !valid_nxt[ENTRIES-1] : (!valid_nxt[0] && (quiet_nxt == '0));
      level_r <= i_raw;
      hide_r  <= moved_valid[0] && !keep[0] && keep[1];
      quiet_r <= quiet_nxt;
    end
  end

  // Store the blocks
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_r[entry] <= entry_nxt[entry];
    end
  end

  // Drive the outputs
  assign o_ready = ready_r;
  assign o_valid = valid_r[0] && !hide_r;
  assign o_block = entry_r[0].block;
  assign o_raw   = valid_r[0] ? entry_r[0].raw : level_r;

  // Assertions
`ifndef SYNTHESIS
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] scrambled_after;
  entry_t head;
  entry_t second;

  assign count  = COUNT_W'(valid_r[0]) + COUNT_W'(valid_r[1]);
  assign head   = entry_r[0];
  assign second = entry_r[1];

  always_comb begin
    scrambled_after = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      scrambled_after = scrambled_after + COUNT_W'(moved_valid[entry] && !moved[entry].raw);
    end
  end

  // Entries packed from the oldest, ready from the count
  a_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> valid_r[0])
  else $error("tgr_agg_in: second entry without a first");

  a_ready_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_ready == ($past(
      i_raw
  ) ? (count < COUNT_W'(ENTRIES)) : ((count == '0) && (quiet_r == '0))))
  else $error("tgr_agg_in: ready disagrees with the count");

  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !valid_r[1] || pop)
  else $error("tgr_agg_in: block taken into a full stage");

  // No block lost or doubled outside an instance reset
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_src_rst_n |=> count == $past(
      count + COUNT_W'(take) - COUNT_W'(pop)
  ))
  else $error("tgr_agg_in: blocks lost or doubled");

  // Blocks leave in the order they were taken
  a_head_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready && (i_src_rst_n || !o_raw) |=> o_valid && $stable(
      head
  ))
  else $error("tgr_agg_in: head changed before it left");

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pop && valid_r[1] && (i_src_rst_n || !second.raw) |=>
                   head == $past(
      second
  ))
  else $error("tgr_agg_in: second entry did not move to the head");

  a_take_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take && i_src_rst_n && (count == '0 || (pop && !valid_r[1])) |=>
                   o_valid && o_block == $past(
      i_block
  ) && o_raw == $past(
      i_raw
  ))
  else $error("tgr_agg_in: block taken into an empty stage not at its head");

  a_take_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take && i_src_rst_n && valid_r[0] && !pop |=>
                   valid_r[1] && second == $past(
      {i_raw, i_block}
  ))
  else $error("tgr_agg_in: block taken behind the head not stored");

  // Instance reset drops raw entries and keeps scrambled ones
  a_reset_raw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_src_rst_n |=> !(valid_r[0] && head.raw) && !(valid_r[1] && second.raw))
  else $error("tgr_agg_in: raw block kept in an instance reset");

  a_reset_scrambled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_src_rst_n |=> count == $past(
      scrambled_after
  ))
  else $error("tgr_agg_in: scrambled block lost in an instance reset");

  a_no_drop_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_src_rst_n |-> keep == moved_valid)
  else $error("tgr_agg_in: block dropped outside an instance reset");

  a_hide_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hide_r |=> !hide_r)
  else $error("tgr_agg_in: head hidden for more than one cycle");

  // Level of an empty stage is the lane level of the cycle before
  a_level_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid_r[0] && $past(
      i_rst_n
  ) |-> o_raw == $past(
      i_raw
  ))
  else $error("tgr_agg_in: staged level of an empty stage differs from the lane level");
`endif

endmodule
