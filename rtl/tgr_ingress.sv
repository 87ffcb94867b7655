// Record ingress

module tgr_ingress
  import tgr_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic         [ NUM_PORTS-1:0] i_cg_valid,
    output logic         [ NUM_PORTS-1:0] o_cg_ready,
    input  rec_t                          i_cg_record   [ NUM_PORTS],
    input  logic                          i_sync,
    input  logic         [     SEQ_W-1:0] i_seq,
    input  logic         [     SEQ_W-1:0] i_open_span,
    input  epoch_t                        i_epoch       [    EPOCHS],
    input  logic         [     SEQ_W-1:0] i_close_seq,
    input  logic                          i_close_take,
    output logic                          o_close_ready,
    output logic         [NUM_GROUPS-1:0] o_stream_valid,
    output stream_item_t                  o_stream_item [NUM_GROUPS],
    input  logic         [NUM_GROUPS-1:0] i_stream_ready,
    input  logic         [   COUNT_W-1:0] i_free_count  [NUM_GROUPS],
    output logic         [           3:0] o_late_count,
    output logic         [           2:0] o_nofree_count
);

  localparam int LIMIT_W = $clog2(GRANTS + 1);
  localparam int FIFO_COUNT_W = $clog2(STREAM_DEPTH + 1);
  localparam int LATE_W = 4;
  localparam int NOFREE_W = 3;
  localparam logic [LIMIT_W-1:0] ALL_GRANTS = LIMIT_W'(GRANTS);
  localparam logic [FIFO_COUNT_W:0] RECORD_ROOM = (FIFO_COUNT_W + 1)'(STREAM_DEPTH - 2);
  localparam logic [FIFO_COUNT_W:0] CLOSE_ROOM = (FIFO_COUNT_W + 1)'(STREAM_DEPTH - 1);
  localparam logic [FIFO_COUNT_W:0] AFTER_ROOM = (FIFO_COUNT_W + 1)'(STREAM_DEPTH - 3);

  // Check depth for a record and two markers
  if (STREAM_DEPTH < 3) begin : g_depth_check
    $error("tgr_ingress: STREAM_DEPTH must be at least 3");
  end

  // Crossing state copy
  logic sync_r;
  logic [SEQ_W-1:0] seq_r;
  logic [SEQ_W-1:0] open_span_r;
  logic [EPOCHS-1:0] epoch_valid_r;
  logic [EPOCHS-1:0] epoch_full_r;
  logic [EPOCHS-1:0][BCID_W-1:0] epoch_end_bcid_r;
  logic [EPOCHS-1:0] epoch_span_ok_r;
  logic [EPOCHS-1:0] epoch_span_ok_nxt;
  logic [EPOCHS-1:0][AGE_W-1:0] epoch_span_r;
  logic [EPOCHS-1:0][AGE_W-1:0] epoch_span_nxt;
  logic [EPOCHS-1:0][SEQ_W-1:0] epoch_base_r;
  logic [EPOCHS-1:0][SEQ_W-1:0] epoch_base_nxt;
  logic [SEQ_W-1:0] close_age;
  logic close_open;
  logic [SEQ_W-1:0] after_seq;
  logic [SEQ_W-1:0] after_age;
  logic after_open;
  logic [SEQ_W-1:0] arrival_close_age;
  logic [SEQ_W-1:0] arrival_after_age;
  logic arrival_close_open;
  logic arrival_after_open;

  // Ports
  logic [NUM_PORTS-1:0] port_take;
  logic [NUM_PORTS-1:0] port_hold;
  logic [NUM_PORTS-1:0] port_after_hold;
  logic [NUM_PORTS-1:0] port_late;
  logic [NUM_PORTS-1:0] port_valid;
  stream_item_t port_item[NUM_PORTS];
  logic [NUM_PORTS-1:0] grant;
  logic [LIMIT_W-1:0] grant_count;
  logic [LIMIT_W-1:0] limit;
  logic [NUM_PORTS-1:0] pick[GRANTS];
  stream_item_t pick_item[GRANTS];

  // Groups
  logic [NUM_GROUPS-1:0][FIFO_COUNT_W-1:0] fifo_count;
  logic [NUM_GROUPS-1:0][FIFO_COUNT_W-1:0] fifo_rec_count;
  logic [NUM_GROUPS-1:0][COUNT_W-1:0] pending;
  logic [NUM_GROUPS-1:0][COUNT_W-1:0] effective;
  logic [NUM_GROUPS-1:0] has_free;
  logic [NUM_GROUPS-1:0] has_room;
  logic [NUM_GROUPS-1:0] able;
  logic [NUM_GROUPS-1:0][FIFO_COUNT_W:0] stream_load;
  logic [NUM_GROUPS-1:0] close_room;
  logic [NUM_GROUPS-1:0] after_room;
  logic nofree;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] rank_r;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] rank_nxt;
  logic [NUM_GROUPS-1:0][LIMIT_W-1:0] position;
  stream_item_t close_item;

  // Steer stage
  logic [NUM_GROUPS-1:0] steer_valid_r;
  logic [NUM_GROUPS-1:0] steer_valid_nxt;
  stream_item_t steer_item_r[NUM_GROUPS];
  stream_item_t steer_item_nxt[NUM_GROUPS];

  // Close ready
  logic arriving;
  logic close_clear;
  logic after_clear;
  logic close_ready_r;
  logic close_ready_nxt;

  // Counters
  logic [LATE_W-1:0] late_count_r;
  logic [LATE_W-1:0] late_count_nxt;
  logic [NOFREE_W-1:0] nofree_count_r;
  logic [NOFREE_W-1:0] nofree_count_nxt;

  // Precompute span and base per epoch
  // The span test is done as distance <= open_span - end_age, so the age sum
  // never wraps at AGE_W bits even when end_age has saturated.
  always_comb begin
    for (int i = 0; i < EPOCHS; i++) begin
      epoch_span_ok_nxt[i] = i_epoch[i].end_age <= AGE_W'(i_open_span);
      epoch_span_nxt[i] = AGE_W'(i_open_span) - i_epoch[i].end_age;
      epoch_base_nxt[i] = i_seq - i_epoch[i].end_age[SEQ_W-1:0] - i_epoch[i].end_bcid[SEQ_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r          <= 1'b0;
      seq_r           <= '0;
      open_span_r     <= '0;
      epoch_valid_r   <= '0;
      epoch_full_r    <= '0;
      epoch_span_ok_r <= '0;
    end else begin
      sync_r          <= i_sync;
      seq_r           <= i_seq;
      open_span_r     <= i_open_span;
      epoch_span_ok_r <= epoch_span_ok_nxt;
      for (int i = 0; i < EPOCHS; i++) begin
        epoch_valid_r[i] <= i_epoch[i].valid;
        epoch_full_r[i]  <= i_epoch[i].full;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < EPOCHS; i++) begin
      epoch_end_bcid_r[i] <= i_epoch[i].end_bcid;
    end
    epoch_span_r <= epoch_span_nxt;
    epoch_base_r <= epoch_base_nxt;
  end

  // Check the offered crossing and the one after it against the open window
  // The arrival flags use the state at the inputs, which judges a record
  // taken in this cycle.
  assign after_seq          = i_close_seq + 1'b1;
  assign close_age          = seq_r - i_close_seq;
  assign close_open         = sync_r && (close_age <= open_span_r);
  assign after_age          = seq_r - after_seq;
  assign after_open         = sync_r && (after_age <= open_span_r);
  assign arrival_close_age  = i_seq - i_close_seq;
  assign arrival_close_open = i_sync && (arrival_close_age <= i_open_span);
  assign arrival_after_age  = i_seq - after_seq;
  assign arrival_after_open = i_sync && (arrival_after_age <= i_open_span);

  // Column-group ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    tgr_ingress_port u_port (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_cg_valid      (i_cg_valid[p]),
        .o_cg_ready      (o_cg_ready[p]),
        .i_cg_record     (i_cg_record[p]),
        .i_sync          (sync_r),
        .i_epoch_valid   (epoch_valid_r),
        .i_epoch_full    (epoch_full_r),
        .i_epoch_end_bcid(epoch_end_bcid_r),
        .i_epoch_span_ok (epoch_span_ok_r),
        .i_epoch_span    (epoch_span_r),
        .i_epoch_base    (epoch_base_r),
        .i_close_seq     (i_close_seq),
        .i_after_seq     (after_seq),
        .i_close_open    (close_open),
        .i_after_open    (after_open),
        .o_close_hold    (port_hold[p]),
        .o_after_hold    (port_after_hold[p]),
        .o_late          (port_late[p]),
        .o_valid         (port_valid[p]),
        .o_item          (port_item[p]),
        .i_pop           (grant[p])
    );
  end

  // Find groups able to take a record
  // Room is kept for the record and for a marker that may be pushed in the
  // cycle before it, so the able set needs no knowledge of i_close_take.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      pending[g] = COUNT_W'(fifo_rec_count[g]) + COUNT_W'(steer_valid_r[g]);
      has_free[g] = i_free_count[g] > pending[g];
      effective[g] = has_free[g] ? i_free_count[g] - pending[g] : '0;
      has_room[g] = ({1'b0, fifo_count[g]} + (FIFO_COUNT_W + 1)'(steer_valid_r[g])) <= RECORD_ROOM;
      able[g] = has_free[g] && has_room[g];
    end
  end

  assign nofree = !(|has_free);

  // Limit grants to able groups
  always_comb begin
    limit = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      limit = limit + LIMIT_W'(able[g]);
    end
    if (nofree) begin
      limit = ALL_GRANTS;
    end
  end

  // Arbitrate ports
  tgr_rr_multi #(
      .N(NUM_PORTS),
      .G(GRANTS)
  ) u_arbiter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (port_valid),
      .i_limit(limit),
      .o_gnt  (grant),
      .o_count(grant_count),
      .o_pick (pick)
  );

  // Select the record of each grant position
  // The arbiter orders the requests before the free counts arrive, so the
  // records are muxed here and only the position of a group is late.
  always_comb begin
    for (int k = 0; k < GRANTS; k++) begin
      pick_item[k] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pick[k][p]) begin
          pick_item[k] = pick_item[k] | port_item[p];
        end
      end
    end
  end

  // Place able groups in rank order
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      position[g] = '0;
      for (int h = 0; h < NUM_GROUPS; h++) begin
        if (able[h] && (rank_r[h] < rank_r[g])) begin
          position[g] = position[g] + 1'b1;
        end
      end
    end
  end

  // Steer the n-th granted record to the n-th able group
  // Grants are counted in arbiter order from its pointer.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      steer_valid_nxt[g] = !nofree && able[g] && (position[g] < grant_count);
      steer_item_nxt[g]  = '0;
      for (int k = 0; k < GRANTS; k++) begin
        if (position[g] == LIMIT_W'(k)) begin
          steer_item_nxt[g] = pick_item[k];
        end
      end
    end
  end

  // Rank groups by effective free count
  // The ranking is registered to keep the compare tree off the grant path, so
  // steering uses the order of the previous cycle.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      rank_nxt[g] = '0;
      for (int h = 0; h < NUM_GROUPS; h++) begin
        if ((effective[h] > effective[g]) || ((effective[h] == effective[g]) && (h < g))) begin
          rank_nxt[g] = rank_nxt[g] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        rank_r[g] <= GROUP_W'(g);
      end
      steer_valid_r <= '0;
    end else begin
      rank_r        <= rank_nxt;
      steer_valid_r <= steer_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    steer_item_r <= steer_item_nxt;
  end

  // Build close marker
  always_comb begin
    close_item          = '0;
    close_item.is_close = 1'b1;
    close_item.seq      = i_close_seq;
  end

  // Group streams
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_stream
    tgr_ingress_stream u_stream (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_rec_push  (steer_valid_r[g]),
        .i_rec_item  (steer_item_r[g]),
        .i_close_push(i_close_take),
        .i_close_item(close_item),
        .o_valid     (o_stream_valid[g]),
        .o_item      (o_stream_item[g]),
        .i_ready     (i_stream_ready[g]),
        .o_count     (fifo_count[g]),
        .o_rec_count (fifo_rec_count[g])
    );
  end

  // Decide the close ready a cycle ahead
  // The ready is a flop to keep the held-record compares out of the close
  // handshake, so it is computed for both crossings tgr_trig can offer next
  // and the take picks one. A record taken now is judged next cycle on the
  // crossing state at the inputs, and the next steer stage is loaded from the
  // skid buffers checked here.
  assign port_take = i_cg_valid & o_cg_ready;
  assign arriving  = |port_take;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      stream_load[g] = {1'b0, fifo_count[g]} + (FIFO_COUNT_W + 1)'(steer_valid_r[g]);
      close_room[g]  = stream_load[g] <= CLOSE_ROOM;
      after_room[g]  = stream_load[g] <= AFTER_ROOM;
    end
  end

  assign close_clear = (&close_room) && !(|port_hold) && !(arriving && arrival_close_open);
  assign after_clear = (&after_room) && !(|port_after_hold) && !(arriving && arrival_after_open);
  assign close_ready_nxt = i_close_take ? after_clear : close_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_ready_r <= 1'b0;
    end else begin
      close_ready_r <= close_ready_nxt;
    end
  end

  assign o_close_ready = close_ready_r;

  // Count dropped records
  always_comb begin
    late_count_nxt = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      late_count_nxt = late_count_nxt + LATE_W'(port_late[p]);
    end
    nofree_count_nxt = nofree ? NOFREE_W'(grant_count) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nofree_count_r <= '0;
    end else begin
      nofree_count_r <= nofree_count_nxt;
    end
  end

  // Register the late count without a reset
  // A record taken in the last cycle before a core reset is judged in the
  // first cycle of the reset, and it must still reach LATE_HITS. The capture
  // registers are reset, so the count is zero from the second reset cycle on.
  always_ff @(posedge i_clk) begin
    late_count_r <= late_count_nxt;
  end

  assign o_late_count   = late_count_r;
  assign o_nofree_count = nofree_count_r;

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_GROUPS-1:0] steer_hold;
  logic [NUM_GROUPS-1:0] steer_granted;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      steer_hold[g] = steer_valid_r[g] && (steer_item_r[g].seq == i_close_seq);
    end
  end

  // Find a granted port whose item is the steered one
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      steer_granted[g] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (grant[p] && (port_item[p] == steer_item_nxt[g])) begin
          steer_granted[g] = 1'b1;
        end
      end
    end
  end

  a_close_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close_take |-> o_close_ready)
  else $error("tgr_ingress: close marker pushed without ready");

  a_close_take_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_close_take |-> (&close_room) && !(|port_hold) && !(|steer_hold))
  else $error("tgr_ingress: close marker pushed while a record of its crossing is held");

  a_close_take_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close_take |-> i_close_seq == $past(
      i_close_seq
  ) + SEQ_W'($past(
      i_close_take
  )))
  else $error("tgr_ingress: close taken for a crossing the ready was not computed for");

  a_late_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_late_count <= LATE_W'(NUM_PORTS))
  else $error("tgr_ingress: late count out of range");

  a_late_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |=> o_late_count == '0)
  else $error("tgr_ingress: late count after the first cycle of a core reset");

  a_nofree_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_nofree_count <= NOFREE_W'(GRANTS))
  else $error("tgr_ingress: no-free count out of range");

  a_grant_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(grant) <= GRANTS)
  else $error("tgr_ingress: more grants than groups");

  a_steer_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nofree || ($countones(
      steer_valid_nxt
  ) == int'(grant_count)))
  else $error("tgr_ingress: granted record not steered");

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_assert
    a_steer_able :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) steer_valid_nxt[g] |-> able[g])
    else $error("tgr_ingress: record steered to a group that cannot take it");

    a_steer_item :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) steer_valid_nxt[g] |-> steer_granted[g])
    else $error("tgr_ingress: steered item is not the item of a granted port");

    a_close_no_hit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_stream_valid[g] && o_stream_item[g].is_close |-> o_stream_item[g].hit == '0)
    else $error("tgr_ingress: close marker carries a hit");

    for (genvar h = g + 1; h < NUM_GROUPS; h++) begin : g_rank
      a_rank_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) rank_r[g] != rank_r[h])
      else $error("tgr_ingress: ranking is not a permutation");
    end
  end
`endif

endmodule
