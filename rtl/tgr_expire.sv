// Crossing close, splice and held ring

module tgr_expire
  import tgr_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_close_take,
    input  logic      [     SEQ_W-1:0] i_close_seq,
    input  logic      [    REFS_W-1:0] i_close_refs,
    input  logic      [    HELD_W-1:0] i_close_row,
    output logic                       o_close_ready,
    input  logic      [NUM_GROUPS-1:0] i_dec_valid,
    input  decide_t   [NUM_GROUPS-1:0] i_dec,
    output logic      [NUM_GROUPS-1:0] o_spl_valid,
    output list_t     [NUM_GROUPS-1:0] o_spl_list,
    input  logic      [NUM_GROUPS-1:0] i_spl_ready,
    output logic                       o_done_valid,
    output logic      [     SEQ_W-1:0] o_done_seq,
    output logic                       o_row_free_valid,
    output logic      [    HELD_W-1:0] o_row_free,
    input  logic                       i_hr_valid,
    input  logic      [    HELD_W-1:0] i_hr_row,
    output logic                       o_hr_grant,
    output held_t     [NUM_GROUPS-1:0] o_hr_data,
    input  logic                       i_wmsg_valid,
    input  walk_msg_t                  i_wmsg,
    output logic                       o_wmsg_ready,
    output logic      [   COUNT_W+1:0] o_leak
);

  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [REFS_W-1:0] refs;
    logic [HELD_W-1:0] row;
  } close_t;

  typedef enum logic [2:0] {
    MSG_IDLE   = 3'd0,
    MSG_DECODE = 3'd1,
    MSG_TRUNC  = 3'd2,
    MSG_FETCH  = 3'd3,
    MSG_SPLICE = 3'd4
  } msg_state_e;

  localparam int CLOSE_W = $bits(close_t);
  localparam int DEC_W = $bits(decide_t);
  localparam int LIST_W = $bits(list_t);
  localparam int HELD_DATA_W = $bits(held_t);
  localparam int SPLICE_DEPTH = 4;
  localparam int CLOSE_COUNT_W = $clog2(CLOSE_DEPTH + 1);
  localparam int SPLICE_COUNT_W = $clog2(SPLICE_DEPTH + 1);

  // Close queue
  close_t close_in;
  close_t close_head;
  logic close_full;
  logic close_valid;
  logic [CLOSE_COUNT_W-1:0] close_count;

  // Decide queues
  logic [NUM_GROUPS-1:0] dec_full;
  logic [NUM_GROUPS-1:0] dec_head_valid;
  decide_t [NUM_GROUPS-1:0] dec_head;
  logic [NUM_GROUPS-1:0][CLOSE_COUNT_W-1:0] dec_count;

  // Close processing
  logic close_triggered;
  logic [NUM_GROUPS-1:0] close_splice;
  logic close_room;
  logic close_go;
  logic close_write;
  logic done_valid_r;
  logic [SEQ_W-1:0] done_seq_r;

  // Splice queues
  logic [NUM_GROUPS-1:0] spl_push;
  list_t [NUM_GROUPS-1:0] spl_push_list;
  logic [NUM_GROUPS-1:0] spl_full;
  logic [NUM_GROUPS-1:0] spl_pop;
  // Room is taken from the full flag, so the splice queue level is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_GROUPS-1:0][SPLICE_COUNT_W-1:0] spl_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Held ring
  logic [HELD_ROWS-1:0][REFS_W-1:0] refs_r;
  logic [HELD_ROWS-1:0][REFS_W-1:0] refs_nxt;
  logic [HELD_ROWS-1:0][NUM_GROUPS-1:0] trunc_r;
  logic [HELD_ROWS-1:0][NUM_GROUPS-1:0] trunc_nxt;
  logic held_rd_en;
  logic [HELD_W-1:0] held_rd_row;
  held_t [NUM_GROUPS-1:0] held_rd_data;
  logic [NUM_GROUPS-1:0] held_wr_en;
  logic [HELD_W-1:0] held_wr_row;
  held_t [NUM_GROUPS-1:0] held_wr_data;

  // Walk messages
  msg_state_e msg_state_r;
  msg_state_e msg_state_nxt;
  walk_msg_t msg_r;
  logic msg_take;
  logic msg_flag;
  logic [REFS_W-1:0] msg_refs;
  logic own_read;
  logic refs_drop;
  logic trunc_write;
  list_t [NUM_GROUPS-1:0] release_r;
  logic [NUM_GROUPS-1:0] release_splice;
  logic release_room;
  logic release_go;
  logic row_free_valid_r;
  logic [HELD_W-1:0] row_free_r;
  logic [COUNT_W+1:0] leak_r;

  // Queue closes
  assign close_in.seq  = i_close_seq;
  assign close_in.refs = i_close_refs;
  assign close_in.row  = i_close_row;
  assign o_close_ready = !close_full;

  tgr_fifo #(
      .WIDTH(CLOSE_W),
      .DEPTH(CLOSE_DEPTH)
  ) u_close_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_close_take),
      .i_push_data(close_in),
      .o_full     (close_full),
      .o_pop_valid(close_valid),
      .o_pop_data (close_head),
      .i_pop      (close_go),
      .o_count    (close_count)
  );

  // Queue decide results
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_dec
    tgr_fifo #(
        .WIDTH(DEC_W),
        .DEPTH(CLOSE_DEPTH)
    ) u_dec_fifo (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (i_dec_valid[g]),
        .i_push_data(i_dec[g]),
        .o_full     (dec_full[g]),
        .o_pop_valid(dec_head_valid[g]),
        .o_pop_data (dec_head[g]),
        .i_pop      (close_go),
        .o_count    (dec_count[g])
    );
  end

  // Decide oldest close
  // A triggered close waits out a truncation write, which owns the held
  // write port, and an untriggered one waits out a release, which owns the
  // splice queues.
  always_comb begin
    close_triggered = (close_head.refs != '0);
    close_room = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      close_splice[g] = !close_triggered && (dec_head[g].list.count != '0);
      if (close_splice[g] && spl_full[g]) begin
        close_room = 1'b0;
      end
    end
    if (close_triggered) begin
      close_go = (msg_state_r != MSG_TRUNC);
    end else begin
      close_go = (msg_state_r != MSG_SPLICE) && close_room;
    end
    close_go    = close_go && close_valid && (&dec_head_valid);
    close_write = close_go && close_triggered;
  end

  // Report processed close
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= close_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_go) begin
      done_seq_r <= close_head.seq;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done_seq   = done_seq_r;

  // Accept walk messages
  assign o_wmsg_ready = (msg_state_r == MSG_IDLE);
  assign msg_take     = i_wmsg_valid && o_wmsg_ready;
  assign msg_flag     = trunc_r[msg_r.row][msg_r.group];
  assign msg_refs     = refs_r[msg_r.row];

  always_ff @(posedge i_clk) begin
    if (msg_take) begin
      msg_r <= i_wmsg;
    end
  end

  // Step message work
  always_comb begin
    msg_state_nxt = msg_state_r;
    own_read      = 1'b0;
    refs_drop     = 1'b0;
    trunc_write   = 1'b0;
    release_go    = 1'b0;
    unique case (msg_state_r)
      MSG_IDLE: begin
        if (msg_take) begin
          msg_state_nxt = MSG_DECODE;
        end
      end
      MSG_DECODE: begin
        if (msg_r.is_trunc) begin
          if (msg_flag) begin
            msg_state_nxt = MSG_IDLE;
          end else begin
            own_read      = 1'b1;
            msg_state_nxt = MSG_TRUNC;
          end
        end else begin
          refs_drop = 1'b1;
          if (msg_refs == REFS_W'(1)) begin
            own_read      = 1'b1;
            msg_state_nxt = MSG_FETCH;
          end else begin
            msg_state_nxt = MSG_IDLE;
          end
        end
      end
      MSG_TRUNC: begin
        trunc_write   = 1'b1;
        msg_state_nxt = MSG_IDLE;
      end
      MSG_FETCH: begin
        msg_state_nxt = MSG_SPLICE;
      end
      MSG_SPLICE: begin
        if (release_room) begin
          release_go    = 1'b1;
          msg_state_nxt = MSG_IDLE;
        end
      end
      default: begin
        msg_state_nxt = MSG_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_state_r <= MSG_IDLE;
    end else begin
      msg_state_r <= msg_state_nxt;
    end
  end

  // Capture released row
  always_ff @(posedge i_clk) begin
    if (msg_state_r == MSG_FETCH) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        release_r[g] <= held_rd_data[g].list;
      end
    end
  end

  always_comb begin
    release_room = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      release_splice[g] = (release_r[g].count != '0);
      if (release_splice[g] && spl_full[g]) begin
        release_room = 1'b0;
      end
    end
  end

  // Report freed row and leak
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_free_valid_r <= 1'b0;
      leak_r           <= '0;
    end else begin
      row_free_valid_r <= release_go;
      leak_r           <= trunc_write ? (COUNT_W + 2)'(msg_r.leaked) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_go) begin
      row_free_r <= msg_r.row;
    end
  end

  assign o_row_free_valid = row_free_valid_r;
  assign o_row_free       = row_free_r;
  assign o_leak           = leak_r;

  // Update reference counts and flags
  always_comb begin
    refs_nxt  = refs_r;
    trunc_nxt = trunc_r;
    if (refs_drop) begin
      refs_nxt[msg_r.row] = msg_refs - 1'b1;
    end
    if (trunc_write) begin
      trunc_nxt[msg_r.row][msg_r.group] = 1'b1;
    end
    if (close_write) begin
      refs_nxt[close_head.row]  = close_head.refs;
      trunc_nxt[close_head.row] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refs_r  <= '0;
      trunc_r <= '0;
    end else begin
      refs_r  <= refs_nxt;
      trunc_r <= trunc_nxt;
    end
  end

  // Share held read port
  // Message work takes the port only in its decode cycle, which is known one
  // cycle ahead, so the walk's grant comes from a flop.
  assign o_hr_grant  = i_hr_valid && (msg_state_r != MSG_DECODE);
  assign held_rd_en  = own_read || o_hr_grant;
  assign held_rd_row = (msg_state_r == MSG_DECODE) ? msg_r.row : i_hr_row;
  assign held_wr_row = close_write ? close_head.row : msg_r.row;
  assign o_hr_data   = held_rd_data;

  // Held ring and splice queue per group
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    // Select held write
    always_comb begin
      held_wr_en[g] = close_write || (trunc_write && (msg_r.group == GROUP_W'(g)));
      if (close_write) begin
        held_wr_data[g].truncated = 1'b0;
        held_wr_data[g].list      = dec_head[g].list;
      end else begin
        held_wr_data[g].truncated  = 1'b1;
        held_wr_data[g].list.head  = held_rd_data[g].list.head;
        held_wr_data[g].list.tail  = msg_r.tail;
        held_wr_data[g].list.count = msg_r.count;
      end
    end

    tgr_ram_1r1w #(
        .DEPTH(HELD_ROWS),
        .WIDTH(HELD_DATA_W)
    ) u_held_ram (
        .i_clk    (i_clk),
        .i_rd_en  (held_rd_en),
        .i_rd_addr(held_rd_row),
        .o_rd_data(held_rd_data[g]),
        .i_wr_en  (held_wr_en[g]),
        .i_wr_addr(held_wr_row),
        .i_wr_data(held_wr_data[g])
    );

    // Select splice source
    assign spl_push[g]      = (close_go && close_splice[g]) || (release_go && release_splice[g]);
    assign spl_push_list[g] = release_go ? release_r[g] : dec_head[g].list;
    assign spl_pop[g]       = o_spl_valid[g] && i_spl_ready[g];

    tgr_fifo #(
        .WIDTH(LIST_W),
        .DEPTH(SPLICE_DEPTH)
    ) u_splice_fifo (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (spl_push[g]),
        .i_push_data(spl_push_list[g]),
        .o_full     (spl_full[g]),
        .o_pop_valid(o_spl_valid[g]),
        .o_pop_data (o_spl_list[g]),
        .i_pop      (spl_pop[g]),
        .o_count    (spl_count[g])
    );
  end

  // Assertions
`ifndef SYNTHESIS
  a_close_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close_take |-> o_close_ready)
  else $error("tgr_expire: close taken while full");

  // A calibration trigger can share a strobe with a TRIG of the same window,
  // so a crossing can be covered by one more trigger than WINDOW allows.
  a_close_refs_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_close_take |-> int'(i_close_refs) <= WIN_MAX + 1)
  else $error("tgr_expire: close reference count out of range");

  a_close_never_waits_for_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   close_write |-> (refs_r[close_head.row] == '0))
  else $error("tgr_expire: close overwrites a held row still in use");

  a_refs_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (msg_state_r == MSG_DECODE) |-> (msg_refs != '0))
  else $error("tgr_expire: walk message for a row with no references");

  a_held_write_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(close_write && trunc_write))
  else $error("tgr_expire: held write port used twice");

  a_rows_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   close_write && refs_drop |-> (close_head.row != msg_r.row))
  else $error("tgr_expire: close and message on one row");

  a_splice_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(close_go && !close_triggered && release_go))
  else $error("tgr_expire: two splice sources in one cycle");

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_check
    a_dec_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid[g] |-> !dec_full[g])
    else $error("tgr_expire: decide queue overflow in group %0d", g);

    a_dec_behind_close :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_count[g] <= close_count)
    else $error("tgr_expire: decide result without a close in group %0d", g);

    a_dec_seq :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     close_go |-> (dec_head[g].seq == close_head.seq))
    else $error("tgr_expire: decide result of another crossing in group %0d", g);

    a_splice_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) spl_push[g] |-> !spl_full[g])
    else $error("tgr_expire: splice queue overflow in group %0d", g);

    a_splice_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_spl_valid[g] |-> (o_spl_list[g].count != '0))
    else $error("tgr_expire: empty splice in group %0d", g);

    a_splice_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_spl_valid[g] && !i_spl_ready[g] |=>
                     o_spl_valid[g] && $stable(
        o_spl_list[g]
    ))
    else $error("tgr_expire: splice request changed while waiting in group %0d", g);
  end
`endif

endmodule
