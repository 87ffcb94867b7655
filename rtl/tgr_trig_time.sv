// Crossing time and close schedule

module tgr_trig_time
  import tgr_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_strobe,
    input  logic                   i_bcr,
    input  logic      [ LAT_W-1:0] i_cfg_latency,
    input  logic      [ WIN_W-1:0] i_cfg_window,
    input  fine_cfg_t              i_cfg_fine,
    output logic                   o_start,
    output logic      [ SEQ_W-1:0] o_start_seq,
    output logic                   o_sync,
    output logic      [ SEQ_W-1:0] o_seq,
    output logic      [BCID_W-1:0] o_bcid,
    output logic      [ AGE_W-1:0] o_open_span,
    output logic      [ AGE_W-1:0] o_span_pre,
    output logic      [ AGE_W-1:0] o_tracked_age,
    output epoch_t                 o_epoch      [EPOCHS],
    output logic      [ AGE_W-1:0] o_epoch_len  [EPOCHS],
    output logic      [ LAT_W-1:0] o_latency,
    output logic      [ WIN_W-1:0] o_window,
    output logic                   o_send,
    output gate_t                  o_gate,
    output logic      [       1:0] o_scrub
);

  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] FULL_LEN = AGE_W'(512);
  localparam logic [AGE_W-1:0] AGE_ONE = AGE_W'(1);
  localparam logic [WIN_W-1:0] WIN_ONE = WIN_W'(1);
  localparam logic [WIN_W-1:0] WIN_TWO = WIN_W'(2);
  localparam logic [LAT_W-1:0] LAT_RESET_VALUE = LAT_W'(LAT_RESET);
  localparam logic [WIN_W-1:0] WIN_RESET_VALUE = WIN_W'(WIN_RESET);
  localparam int SPAN_LIMIT = LAT_MAX + WIN_MAX - 1;
  localparam logic [GATE_W-1:0] STOP_RESET = GATE_W'(GATE_LENGTH_RESET);

  // Active fine-time settings, with the gate end summed
  typedef struct packed {
    logic  send;
    gate_t gate;
  } fine_active_t;

  localparam fine_active_t FINE_RESET = '{
      send: 1'b0,
      gate: '{on: 1'b0, start: '0, stop: STOP_RESET}
  };

  logic                      latency_mismatch;
  logic                      window_mismatch;
  logic                      active_load;
  logic                      bcr_strobe;
  logic                      start;

  logic                      sync_r;
  logic                      sync_nxt;
  logic         [ SEQ_W-1:0] seq_r;
  logic         [ SEQ_W-1:0] seq_nxt;
  logic         [BCID_W-1:0] bcid_r;
  logic         [BCID_W-1:0] bcid_nxt;
  logic         [ AGE_W-1:0] open_span_r;
  logic         [ AGE_W-1:0] open_span_nxt;
  logic         [ AGE_W-1:0] span_pre_r;
  logic         [ AGE_W-1:0] span_pre_nxt;
  logic         [ AGE_W-1:0] tracked_age_r;
  logic         [ AGE_W-1:0] tracked_age_nxt;
  logic         [ AGE_W-1:0] hold_close_r;
  logic         [ AGE_W-1:0] hold_close_nxt;
  logic         [ WIN_W-1:0] hold_left_r;
  logic         [ WIN_W-1:0] hold_left_nxt;
  logic [1:0]                scrub_r;

  logic                      epoch_valid_r    [EPOCHS];
  logic                      epoch_valid_nxt  [EPOCHS];
  logic         [ AGE_W-1:0] epoch_len_r      [EPOCHS];
  logic         [ AGE_W-1:0] epoch_len_nxt    [EPOCHS];
  logic         [BCID_W-1:0] epoch_bcid_r     [EPOCHS];
  logic         [BCID_W-1:0] epoch_bcid_nxt   [EPOCHS];
  logic         [ AGE_W-1:0] epoch_age_r      [EPOCHS];
  logic         [ AGE_W-1:0] epoch_age_nxt    [EPOCHS];

  logic         [ AGE_W-1:0] close_active;
  logic         [ AGE_W-1:0] close_programmed;
  logic         [ AGE_W-1:0] close_use;
  logic                      hold_running;
  logic         [ AGE_W-1:0] hold_min;
  logic         [ WIN_W-1:0] hold_left_old;
  logic         [ WIN_W-1:0] hold_left_new;
  logic         [ AGE_W-1:0] span_step;
  logic         [   AGE_W:0] dropped_age;

  fine_active_t              fine_load;
  fine_active_t              fine_active;
  logic                      fine_mismatch;

  // Hold active LATENCY and WINDOW
  // The copies have no reset of their own. A core reset reloads them from the
  // programmed values through i_load, as does every BCR strobe.
  assign bcr_strobe  = i_strobe && i_bcr;
  assign active_load = !i_rst_n || bcr_strobe;

  tgr_tmr_reg #(
      .WIDTH      (LAT_W),
      .RESET_VALUE(LAT_RESET_VALUE)
  ) u_latency (
      .i_clk       (i_clk),
      .i_rst_n     (1'b1),
      .i_load      (active_load),
      .i_load_value(i_cfg_latency),
      .o_value     (o_latency),
      .o_mismatch  (latency_mismatch)
  );

  tgr_tmr_reg #(
      .WIDTH      (WIN_W),
      .RESET_VALUE(WIN_RESET_VALUE)
  ) u_window (
      .i_clk       (i_clk),
      .i_rst_n     (1'b1),
      .i_load      (active_load),
      .i_load_value(i_cfg_window),
      .o_value     (o_window),
      .o_mismatch  (window_mismatch)
  );

  // Take the gate end as the settings load
  // The end is summed here, so that no adder sits between the voted copies
  // and the trigger that takes them.
  assign fine_load.send       = i_cfg_fine.send;
  assign fine_load.gate.on    = i_cfg_fine.gate;
  assign fine_load.gate.start = i_cfg_fine.start;
  assign fine_load.gate.stop  = GATE_W'(i_cfg_fine.start) + i_cfg_fine.length;

  tgr_tmr_reg #(
      .WIDTH      ($bits(fine_active_t)),
      .RESET_VALUE(FINE_RESET)
  ) u_fine (
      .i_clk       (i_clk),
      .i_rst_n     (1'b1),
      .i_load      (active_load),
      .i_load_value(fine_load),
      .o_value     (fine_active),
      .o_mismatch  (fine_mismatch)
  );

  // Pick the close age of this strobe
  assign close_active = AGE_W'(o_latency) + AGE_W'(o_window) - AGE_ONE;
  assign close_programmed = AGE_W'(i_cfg_latency) + AGE_W'(i_cfg_window) - AGE_ONE;

  // A BCR inside a running hold keeps the smaller close age for the longer
  // of the two holds, so that triggers taken before either BCR still see
  // their whole window closed.
  assign hold_running = hold_left_r != '0;
  assign hold_min = (hold_running && hold_close_r < close_active) ? hold_close_r : close_active;
  assign hold_left_old = hold_running ? hold_left_r - 1'b1 : '0;
  assign hold_left_new = (o_window > WIN_ONE) ? o_window - WIN_TWO : '0;

  always_comb begin
    close_use      = close_active;
    hold_close_nxt = hold_close_r;
    hold_left_nxt  = hold_left_r;
    if (bcr_strobe) begin
      if (o_window > WIN_ONE || hold_running) begin
        close_use      = hold_min;
        hold_close_nxt = hold_min;
        hold_left_nxt  = (hold_left_old > hold_left_new) ? hold_left_old : hold_left_new;
      end else begin
        close_use     = close_programmed;
        hold_left_nxt = '0;
      end
    end else if (i_strobe && hold_left_r != '0) begin
      close_use     = hold_close_r;
      hold_left_nxt = hold_left_r - 1'b1;
    end
  end

  // Advance crossing counters
  assign start = bcr_strobe && !sync_r;

  always_comb begin
    sync_nxt        = sync_r;
    seq_nxt         = seq_r;
    bcid_nxt        = bcid_r;
    open_span_nxt   = open_span_r;
    span_pre_nxt    = span_pre_r;
    tracked_age_nxt = tracked_age_r;
    span_step       = open_span_r + AGE_ONE;
    dropped_age     = {1'b0, epoch_age_r[EPOCHS-2]} + {1'b0, epoch_len_r[EPOCHS-2]};
    if (i_strobe) begin
      seq_nxt  = seq_r + 1'b1;
      bcid_nxt = i_bcr ? '0 : bcid_r + 1'b1;
      if (start) begin
        sync_nxt        = 1'b1;
        open_span_nxt   = '0;
        span_pre_nxt    = '0;
        tracked_age_nxt = '0;
      end else if (sync_r) begin
        span_pre_nxt  = span_step;
        open_span_nxt = (close_use <= span_step) ? close_use - AGE_ONE : span_step;
        if (i_bcr && epoch_valid_r[EPOCHS-1]) begin
          tracked_age_nxt = dropped_age[AGE_W] ? AGE_MAX : dropped_age[AGE_W-1:0];
        end else if (tracked_age_r != AGE_MAX) begin
          tracked_age_nxt = tracked_age_r + AGE_ONE;
        end
      end
    end
  end

  // Shift and age epochs
  always_comb begin
    for (int i = 0; i < EPOCHS; i++) begin
      epoch_valid_nxt[i] = epoch_valid_r[i];
      epoch_len_nxt[i]   = epoch_len_r[i];
      epoch_bcid_nxt[i]  = epoch_bcid_r[i];
      epoch_age_nxt[i]   = epoch_age_r[i];
    end
    if (start) begin
      for (int i = 1; i < EPOCHS; i++) begin
        epoch_valid_nxt[i] = 1'b0;
        epoch_len_nxt[i]   = '0;
        epoch_bcid_nxt[i]  = '0;
        epoch_age_nxt[i]   = '0;
      end
      epoch_valid_nxt[0] = 1'b1;
      epoch_len_nxt[0]   = AGE_ONE;
    end else if (i_strobe && sync_r) begin
      if (i_bcr) begin
        for (int i = 1; i < EPOCHS; i++) begin
          epoch_valid_nxt[i] = epoch_valid_r[i-1];
          epoch_len_nxt[i]   = epoch_len_r[i-1];
          epoch_bcid_nxt[i]  = (i == 1) ? bcid_r : epoch_bcid_r[i-1];
          epoch_age_nxt[i]   = (epoch_age_r[i-1] == AGE_MAX) ? AGE_MAX : epoch_age_r[i-1] + AGE_ONE;
        end
        epoch_len_nxt[0] = AGE_ONE;
      end else begin
        for (int i = 1; i < EPOCHS; i++) begin
          if (epoch_age_r[i] != AGE_MAX) begin
            epoch_age_nxt[i] = epoch_age_r[i] + AGE_ONE;
          end
        end
        if (epoch_len_r[0] != FULL_LEN) begin
          epoch_len_nxt[0] = epoch_len_r[0] + AGE_ONE;
        end
      end
    end
    epoch_bcid_nxt[0] = bcid_nxt;
    epoch_age_nxt[0]  = '0;
  end

  // Update registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r        <= 1'b0;
      seq_r         <= '0;
      bcid_r        <= '0;
      open_span_r   <= '0;
      span_pre_r    <= '0;
      tracked_age_r <= '0;
      hold_close_r  <= '0;
      hold_left_r   <= '0;
      scrub_r       <= '0;
      for (int i = 0; i < EPOCHS; i++) begin
        epoch_valid_r[i] <= 1'b0;
        epoch_len_r[i]   <= '0;
        epoch_bcid_r[i]  <= '0;
        epoch_age_r[i]   <= '0;
      end
    end else begin
      sync_r        <= sync_nxt;
      seq_r         <= seq_nxt;
      bcid_r        <= bcid_nxt;
      open_span_r   <= open_span_nxt;
      span_pre_r    <= span_pre_nxt;
      tracked_age_r <= tracked_age_nxt;
      hold_close_r  <= hold_close_nxt;
      hold_left_r   <= hold_left_nxt;
      scrub_r       <= 2'(latency_mismatch) + 2'(window_mismatch) + 2'(fine_mismatch);
      for (int i = 0; i < EPOCHS; i++) begin
        epoch_valid_r[i] <= epoch_valid_nxt[i];
        epoch_len_r[i]   <= epoch_len_nxt[i];
        epoch_bcid_r[i]  <= epoch_bcid_nxt[i];
        epoch_age_r[i]   <= epoch_age_nxt[i];
      end
    end
  end

  // Drive outputs
  assign o_start       = start;
  assign o_start_seq   = seq_nxt;
  assign o_sync        = sync_r;
  assign o_seq         = seq_r;
  assign o_bcid        = bcid_r;
  assign o_open_span   = open_span_r;
  assign o_span_pre    = span_pre_r;
  assign o_tracked_age = tracked_age_r;
  assign o_scrub       = scrub_r;
  assign o_send        = fine_active.send;
  assign o_gate        = fine_active.gate;

  always_comb begin
    for (int i = 0; i < EPOCHS; i++) begin
      o_epoch[i].valid    = epoch_valid_r[i];
      o_epoch[i].full     = (epoch_len_r[i] >= FULL_LEN);
      o_epoch[i].end_bcid = epoch_bcid_r[i];
      o_epoch[i].end_age  = epoch_age_r[i];
      o_epoch_len[i]      = epoch_len_r[i];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_span_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sync_r |-> open_span_r <= AGE_W'(SPAN_LIMIT))
  else $error("tgr_trig_time: open span past the largest close age");

  a_span_pre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_span_r <= span_pre_r)
  else $error("tgr_trig_time: close widened the open span");

  a_epoch_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) epoch_valid_r[0] == sync_r)
  else $error("tgr_trig_time: current epoch validity differs from sync");

  a_epoch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      epoch_valid_r[EPOCHS-1] |-> epoch_valid_r[EPOCHS-2])
  else $error("tgr_trig_time: epochs not contiguous");

  a_fine_load :
  assert property (@(posedge i_clk) active_load |=> fine_active == $past(fine_load))
  else $error("tgr_trig_time: active fine-time settings differ from the loaded ones");

  a_gate_stop :
  assert property (@(posedge i_clk) active_load |=> o_gate.stop == GATE_W'($past(
      i_cfg_fine.start
  )) + $past(
      i_cfg_fine.length
  ))
  else $error("tgr_trig_time: active gate end is not start plus length");

  a_fine_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bcr_strobe |=> $stable(fine_active))
  else $error("tgr_trig_time: active fine-time settings changed without a BCR");
`endif

endmodule
