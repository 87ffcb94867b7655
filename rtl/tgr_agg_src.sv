// Source FIFO of tgr_agg

module tgr_agg_src
  import tgr_agg_pkg::*;
#(
    parameter int SOURCE = 0,
    parameter int DEPTH  = SRC_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_src_rst_n,

    // Instance blocks
    input  logic   i_valid,
    input  block_t i_block,
    output logic   o_ready,

    // Routing
    input logic                         i_raw,
    input logic                         i_raw_to_fifo,
    input scr_route_e                   i_scr_route,
    input logic       [SRC_LEVEL_W-1:0] i_start_level,

    // FIFO head
    output logic         o_head_valid,
    output frame_block_t o_head,
    input  logic         i_pop,
    output logic         o_frame_ready,
    output logic         o_empty,

    // Independent path
    output logic       o_ind_valid,
    output ind_block_t o_ind,
    input  logic       i_ind_ready,

    output logic o_proto_error
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam logic [SOURCE_W-1:0] SOURCE_ID = SOURCE_W'(SOURCE);
  localparam logic [SRC_LEVEL_W-1:0] FULL_COUNT = SRC_LEVEL_W'(DEPTH);

  typedef struct packed {
    logic   last;
    logic   is_abort;
    block_t block;
  } entry_t;

  // Build an abort of this source
  function automatic entry_t abort_entry(logic [ABORT_REASON_W-1:0] reason);
    entry_t entry;
    entry = '0;
    entry.last = 1'b1;
    entry.is_abort = 1'b1;
    entry.block.sync = SYNC_CTRL;
    entry.block.payload[TYPE_W-1:0] = BT_ABORT;
    entry.block.payload[ABORT_SOURCE_LSB+:SOURCE_W] = SOURCE_ID;
    entry.block.payload[ABORT_REASON_LSB+:ABORT_REASON_W] = reason;
    return entry;
  endfunction

  // Routing
  logic take;
  logic to_fifo;
  logic to_ind;
  logic route_ready;

  // Frame check
  logic [TYPE_W-1:0] block_type;
  logic is_data;
  logic is_ctrl;
  logic is_idle;
  logic is_header;
  logic is_trailer;
  logic is_service;
  logic write_block;
  logic write_abort;
  logic proto_error;
  logic open_r;
  logic open_nxt;
  entry_t push_entry;
  logic push;
  logic push_first;

  // FIFO storage
  entry_t mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] second_ptr_r;
  logic [PTR_W-1:0] second_ptr_nxt;
  logic [SRC_LEVEL_W-1:0] count_r;
  logic [SRC_LEVEL_W-1:0] count_nxt;
  logic full_r;
  logic empty_r;
  logic head_valid_r;
  entry_t head_r;
  entry_t head_nxt;
  logic head_load;
  logic pop;

  // Frame bookkeeping
  logic started_r;
  logic started_nxt;
  logic pop_first;
  logic pop_complete;
  logic pop_open;
  logic [SRC_LEVEL_W-1:0] complete_r;
  logic [SRC_LEVEL_W-1:0] complete_nxt;
  logic open_started_r;
  logic open_started_nxt;
  logic open_started_now;
  logic [SRC_LEVEL_W-1:0] open_length_r;
  logic [SRC_LEVEL_W-1:0] open_length_nxt;
  logic frame_ready_r;
  logic frame_ready_nxt;

  // Route the block
  // A block bound for the lane is passed on without a register here, so the
  // lane ready decides. The resets stay out of the lane path, which starts
  // at the input stage registers and ends in the lane register. A scrambled
  // block therefore still leaves for its lane in an instance reset.
  assign to_fifo = i_raw && i_raw_to_fifo;
  assign to_ind  = i_raw ? !i_raw_to_fifo : (i_scr_route == SCR_LANE);

  always_comb begin
    if (i_raw) begin
      route_ready = i_raw_to_fifo ? (i_src_rst_n && !full_r) : i_ind_ready;
    end else begin
      unique case (i_scr_route)
        SCR_LANE: route_ready = i_ind_ready;
        SCR_DROP: route_ready = 1'b1;
        default:  route_ready = 1'b0;
      endcase
    end
  end

  assign o_ready = i_rst_n && route_ready;
  assign take    = i_valid && o_ready;

  // Decode the block type
  assign block_type = i_block.payload[TYPE_W-1:0];
  assign is_data    = (i_block.sync == SYNC_DATA);
  assign is_ctrl    = (i_block.sync == SYNC_CTRL);
  assign is_idle    = is_ctrl && (block_type == BT_IDLE);
  assign is_header  = is_ctrl && (block_type == BT_HEADER);
  assign is_trailer = is_ctrl && (block_type == BT_TRAILER);
  assign is_service = is_ctrl && (block_type == BT_SERVICE);

  // Check the frame
  // An idle neither opens nor closes a frame. A sync header other than data
  // or control is judged like an unknown control type.
  always_comb begin
    write_block = 1'b0;
    proto_error = 1'b0;
    open_nxt    = open_r;
    if (take && to_fifo && !is_idle) begin
      if (is_data) begin
        write_block = open_r;
        proto_error = !open_r;
      end else if (is_header) begin
        write_block = !open_r;
        proto_error = open_r;
        open_nxt    = 1'b1;
      end else if (is_trailer) begin
        write_block = open_r;
        proto_error = !open_r;
        open_nxt    = 1'b0;
      end else if (is_service) begin
        write_block = !open_r;
        proto_error = open_r;
      end else begin
        proto_error = 1'b1;
      end
    end
    write_abort = proto_error && open_r;
    if (write_abort) begin
      open_nxt = 1'b0;
    end
  end

  // Write the source field
  always_comb begin
    push_entry.last = is_trailer || is_service;
    push_entry.is_abort = 1'b0;
    push_entry.block = i_block;
    if (is_header) begin
      push_entry.block.payload[HEADER_SOURCE_LSB+:SOURCE_W] = SOURCE_ID;
    end
    if (is_service) begin
      push_entry.block.payload[SERVICE_SOURCE_LSB+:SOURCE_W] = SOURCE_ID;
    end
    if (write_abort) begin
      push_entry = abort_entry(ABORT_PROTOCOL);
    end
  end

  assign push             = write_block || write_abort;
  assign push_first       = write_block && !open_r;

  // Track the oldest frames
  // A pop with started_r low takes the first block of the oldest unstarted
  // frame. That frame is the oldest complete one when any is counted, and
  // otherwise the frame still being written.
  assign pop              = i_pop && head_valid_r;
  assign pop_first        = pop && !started_r;
  assign pop_complete     = pop_first && (complete_r != '0);
  assign pop_open         = pop_first && (complete_r == '0);
  assign open_started_now = open_started_r || pop_open;

  always_comb begin
    started_nxt      = pop ? !head_r.last : started_r;
    complete_nxt     = complete_r;
    open_started_nxt = open_started_now;
    open_length_nxt  = open_length_r;

    if (pop_complete) begin
      complete_nxt = complete_nxt - 1'b1;
    end
    if (push && push_entry.last && (push_first || !open_started_now)) begin
      complete_nxt = complete_nxt + 1'b1;
    end

    if (push_first) begin
      open_started_nxt = 1'b0;
      open_length_nxt  = SRC_LEVEL_W'(1);
    end else if (write_block && !open_started_now) begin
      open_length_nxt = open_length_r + 1'b1;
    end
    if (!open_nxt) begin
      open_started_nxt = 1'b0;
      open_length_nxt  = '0;
    end

    // Clear the counts in a source reset
    if (!i_src_rst_n) begin
      complete_nxt     = '0;
      open_started_nxt = 1'b0;
      open_length_nxt  = '0;
    end
  end

  assign frame_ready_nxt = i_src_rst_n && ((complete_nxt != '0) ||
      (open_nxt && !open_started_nxt && (open_length_nxt >= i_start_level)));

  // Move the pointers
  // The head register holds a copy of the oldest block, so a pop reloads it
  // from the slot after the head, or from the block written in the same
  // cycle when no other block is stored.
  assign head_load = pop || (push && !head_valid_r);

  always_comb begin
    wr_ptr_nxt     = wr_ptr_r + PTR_W'(push);
    second_ptr_nxt = second_ptr_r + PTR_W'(pop);
    count_nxt      = count_r + SRC_LEVEL_W'(push) - SRC_LEVEL_W'(pop);
    head_nxt       = (pop && (count_r > SRC_LEVEL_W'(1))) ? mem_r[second_ptr_r] : push_entry;
    if (!i_src_rst_n) begin
      wr_ptr_nxt     = PTR_W'(started_nxt);
      second_ptr_nxt = PTR_W'(1);
      count_nxt      = SRC_LEVEL_W'(started_nxt);
      head_nxt       = abort_entry(ABORT_SOURCE_RESET);
    end
  end

  // Update the FIFO and frame state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      second_ptr_r   <= PTR_W'(1);
      count_r        <= '0;
      full_r         <= 1'b0;
      empty_r        <= 1'b1;
      head_valid_r   <= 1'b0;
      open_r         <= 1'b0;
      started_r      <= 1'b0;
      complete_r     <= '0;
      open_started_r <= 1'b0;
      open_length_r  <= '0;
      frame_ready_r  <= 1'b0;
    end else begin
      wr_ptr_r       <= wr_ptr_nxt;
      second_ptr_r   <= second_ptr_nxt;
      count_r        <= count_nxt;
      full_r         <= (count_nxt == FULL_COUNT);
      empty_r        <= (count_nxt == '0);
      head_valid_r   <= (count_nxt != '0);
      open_r         <= i_src_rst_n && open_nxt;
      started_r      <= started_nxt;
      complete_r     <= complete_nxt;
      open_started_r <= open_started_nxt;
      open_length_r  <= open_length_nxt;
      frame_ready_r  <= frame_ready_nxt;
    end
  end

  // Store the blocks
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= push_entry;
    end
    if (head_load || !i_src_rst_n) begin
      head_r <= head_nxt;
    end
  end

  // Drive the outputs
  assign o_head_valid    = head_valid_r;
  assign o_head.source   = SOURCE_ID;
  assign o_head.last     = head_r.last;
  assign o_head.is_abort = head_r.is_abort;
  assign o_head.block    = head_r.block;
  assign o_frame_ready   = frame_ready_r;
  assign o_empty         = empty_r;
  assign o_ind_valid     = i_valid && to_ind;
  assign o_ind.raw       = i_raw;
  assign o_ind.block     = i_block;
  assign o_proto_error   = proto_error;

  // Assertions
  // The pointers wrap by overflow, so the depth must be a power of two
  if (DEPTH < 2 || DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("tgr_agg_src: DEPTH %0d is not a power of two", DEPTH);
  end

`ifndef SYNTHESIS
  logic head_first;
  logic [PAYLOAD_W-1:0] field_mask;

  assign head_first = (head_r.block.sync == SYNC_CTRL) &&
      ((head_r.block.payload[TYPE_W-1:0] == BT_HEADER) ||
       (head_r.block.payload[TYPE_W-1:0] == BT_SERVICE));

  always_comb begin
    field_mask = '0;
    if (is_header) begin
      field_mask[HEADER_SOURCE_LSB+:SOURCE_W] = '1;
    end
    if (is_service) begin
      field_mask[SERVICE_SOURCE_LSB+:SOURCE_W] = '1;
    end
  end

  a_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(push && full_r))
  else $error("tgr_agg_src: write while full");

  a_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && !o_head_valid))
  else $error("tgr_agg_src: pop while empty");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT)
  else $error("tgr_agg_src: count out of range");

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   second_ptr_r == PTR_W'(wr_ptr_r - PTR_W'(count_r) + 1'b1))
  else $error("tgr_agg_src: pointers disagree with the count");

  a_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_empty == (count_r == '0)) && (o_head_valid == (count_r != '0)) &&
                   (full_r == (count_r == FULL_COUNT)))
  else $error("tgr_agg_src: flags disagree with the count");

  a_head_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_head_valid && !i_pop && i_src_rst_n |=> o_head_valid && $stable(
      o_head
  ))
  else $error("tgr_agg_src: head changed before the pop");

  // The instance holds a waiting block, and no route changes under it
  a_ind_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_src_rst_n)
                   o_ind_valid && !i_ind_ready |=> o_ind_valid && $stable(
      o_ind
  ))
  else $error("tgr_agg_src: independent block changed or withdrawn before it was taken");

  a_fifo_raw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> take && i_raw)
  else $error("tgr_agg_src: scrambled block written to the FIFO");

  a_ind_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_ind_valid && i_ind_ready) == (take && to_ind))
  else $error("tgr_agg_src: independent block passed without its own transfer");

  a_ready_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_ready |-> o_head_valid)
  else $error("tgr_agg_src: frame ready without a head block");

  a_started_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |=> started_r == !$past(o_head.last))
  else $error("tgr_agg_src: started flag does not follow the pops");

  a_started_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop |=> started_r == $past(started_r))
  else $error("tgr_agg_src: started flag changed without a pop");

  a_no_interleave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_head_valid |-> (head_first == !started_r))
  else $error("tgr_agg_src: frames interleaved at the head");

  a_open_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_open |-> open_r)
  else $error("tgr_agg_src: unstarted head frame neither complete nor open");

  a_open_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   open_r && !open_started_r |-> (open_length_r != '0) &&
                   (open_length_r <= count_r))
  else $error("tgr_agg_src: open frame length out of range");

  a_complete_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete_r <= count_r)
  else $error("tgr_agg_src: more complete frames than blocks");

  a_error_take :
  assert property (@(posedge i_clk) o_proto_error |-> take && i_rst_n && i_src_rst_n)
  else $error("tgr_agg_src: protocol error without a transfer");

  a_abort_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_abort |-> open_r)
  else $error("tgr_agg_src: abort written outside a frame");

  a_source_field :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_block |-> ((push_entry.block.payload & ~field_mask) ==
                                    (i_block.payload & ~field_mask)) &&
                   (!is_header || (push_entry.block.payload[HEADER_SOURCE_LSB+:SOURCE_W] ==
                                   SOURCE_ID)) &&
                   (!is_service || (push_entry.block.payload[SERVICE_SOURCE_LSB+:SOURCE_W] ==
                                    SOURCE_ID)) &&
                   (push_entry.block.sync == i_block.sync) &&
                   (push_entry.last == (is_trailer || is_service)) && !push_entry.is_abort)
  else $error("tgr_agg_src: source field written wrongly");

  a_head_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head.source == SOURCE_ID)
  else $error("tgr_agg_src: head carries another source");

  a_reset_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_src_rst_n
  ) && o_head_valid |-> o_head.is_abort && o_head.last &&
      (o_head.block.payload[ABORT_REASON_LSB+:ABORT_REASON_W] == ABORT_SOURCE_RESET) &&
      (count_r == SRC_LEVEL_W'(1)))
  else $error("tgr_agg_src: block other than the reset abort shown in a source reset");

  a_reset_ready :
  assert property (@(posedge i_clk) !i_rst_n || (!i_src_rst_n && to_fifo) |-> !o_ready)
  else $error("tgr_agg_src: ready during a reset");

  a_route_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_scr_route inside {SCR_LANE, SCR_HOLD, SCR_DROP})
  else $error("tgr_agg_src: illegal scrambled route");
`endif

endmodule
