// Trigger unit testbench

module tb_trig;
  import tgr_pkg::*;

  localparam int STROBE_CYCLES = CROSSING_CYCLES;
  localparam int MAX_REPORTS = 30;
  localparam int AGE_LIMIT = 1023;

  // Design ports
  logic                     clk;
  logic                     rst_n;
  logic                     i_fc_strobe;
  logic        [       2:0] i_fc_cmd;
  logic        [ TAG_W-1:0] i_fc_tag;
  config_t                  i_cfg;
  logic                     o_sync;
  logic        [ SEQ_W-1:0] o_seq;
  logic        [BCID_W-1:0] o_bcid;
  logic        [ SEQ_W-1:0] o_open_span;
  epoch_t                   o_epoch          [EPOCHS];
  logic                     o_close_valid;
  logic        [ SEQ_W-1:0] o_close_seq;
  logic        [REFS_W-1:0] o_close_refs;
  logic        [HELD_W-1:0] o_close_row;
  logic                     i_close_ready;
  logic                     i_done_valid;
  logic        [ SEQ_W-1:0] i_done_seq;
  logic                     i_row_free_valid;
  logic        [HELD_W-1:0] i_row_free;
  logic                     o_wd_valid;
  walk_desc_t               o_wd;
  logic                     i_wd_ready;
  logic                     o_ev_valid;
  event_desc_t              o_ev;
  logic                     i_ev_ready;
  logic                     i_served_done;
  logic                     o_trig_lost;
  logic                     o_skipped;
  logic [1:0]               o_scrub;

  tgr_trig dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_fc_strobe     (i_fc_strobe),
      .i_fc_cmd        (i_fc_cmd),
      .i_fc_tag        (i_fc_tag),
      .i_cfg           (i_cfg),
      .o_sync          (o_sync),
      .o_seq           (o_seq),
      .o_bcid          (o_bcid),
      .o_open_span     (o_open_span),
      .o_epoch         (o_epoch),
      .o_close_valid   (o_close_valid),
      .o_close_seq     (o_close_seq),
      .o_close_refs    (o_close_refs),
      .o_close_row     (o_close_row),
      .i_close_ready   (i_close_ready),
      .i_done_valid    (i_done_valid),
      .i_done_seq      (i_done_seq),
      .i_row_free_valid(i_row_free_valid),
      .i_row_free      (i_row_free),
      .o_wd_valid      (o_wd_valid),
      .o_wd            (o_wd),
      .i_wd_ready      (i_wd_ready),
      .o_ev_valid      (o_ev_valid),
      .o_ev            (o_ev),
      .i_ev_ready      (i_ev_ready),
      .i_served_done   (i_served_done),
      .o_trig_lost     (o_trig_lost),
      .o_skipped       (o_skipped),
      .o_scrub         (o_scrub)
  );

  // Clock
  initial clk = 1'b0;
  always #2 clk = ~clk;

  // Testbench controls
  int cycle_count;
  int phase;
  bit stall;
  bit row_hold;
  int close_ready_pct;
  int cfg_lat;
  int cfg_win;
  int cfg_cal_delay;
  int cfg_cal_tag;
  bit check_pending;
  bit walk_hold;

  // Programmed fine-time settings
  bit cfg_send;
  bit cfg_gate;
  int cfg_start;
  int cfg_length;
  bit fine_scramble;

  // Model of the crossing time
  int t_abs;
  bit m_sync;
  int m_bcid;
  int m_lat;
  int m_win;
  int m_old_close;
  int m_old_until;
  bit m_send;
  bit m_gate;
  int m_start;
  int m_length;
  int m_fine_loads;
  int m_cal_on_bcr;
  int m_oldest_open;
  int m_bcr[$];
  int m_bcid_of[int];

  // Model of triggers
  int m_l1id;
  bit m_cal_armed;
  int m_cal_fire;
  int m_cal_tag;
  bit m_any_cov;
  int m_max_cov;
  int m_in_flight;
  int m_skip_wait;
  int m_lost_since;
  int m_reserve;
  bit m_busy[HELD_ROWS];
  int m_lost_total;
  int m_skip_total;
  int m_served_total;
  int dut_lost_total;
  bit scrub_allowed;
  int scrubs_seen;
  int dut_skip_total;
  int served_gate_on;
  int skipped_flags_set;

  // Served triggers and descriptors
  int s_first[$];
  int s_last[$];
  int s_win[$];
  gate_t s_gate[$];
  bit s_popped[$];
  bit s_dispatched[$];
  int m_finish_next;
  int m_dispatch_next;
  event_desc_t m_desc[$];
  int m_desc_index[$];

  // Closes and rows
  int m_close_next;
  int m_row_next;
  int m_row_of[int];
  int m_row_refs[HELD_ROWS];
  int free_queue[$];
  int done_due[$];
  int done_seq_q[$];
  int m_done_at[int];

  // Results
  int passed;
  int failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) begin
        $display("FAIL t=%0t strobe %0d: %s", $time, t_abs, what);
      end
    end
  endfunction

  function automatic int wrap(input int value, input int modulus);
    int r;
    r = value % modulus;
    return (r < 0) ? r + modulus : r;
  endfunction

  // Take the programmed fine-time settings as active
  function automatic void load_fine();
    m_send   = cfg_send;
    m_gate   = cfg_gate;
    m_start  = cfg_start;
    m_length = cfg_length;
    m_fine_loads++;
  endfunction

  // Gate a served trigger takes from the active settings
  function automatic gate_t model_gate();
    gate_t gate;
    gate.on    = m_gate;
    gate.start = TIME_W'(m_start);
    gate.stop  = GATE_W'(m_start + m_length);
    return gate;
  endfunction

  // Reset the model with the core
  function automatic void model_reset();
    t_abs  = 0;
    m_sync = 0;
    m_bcid = 0;
    m_lat  = cfg_lat;
    m_win  = cfg_win;
    load_fine();
    m_old_close   = 0;
    m_old_until   = -1;
    m_oldest_open = 0;
    m_bcr.delete();
    m_bcid_of.delete();
    m_bcid_of[0] = 0;
    m_l1id = 0;
    m_cal_armed = 0;
    m_any_cov = 0;
    m_max_cov = 0;
    m_in_flight = 0;
    m_skip_wait = 0;
    m_lost_since = 0;
    m_reserve = 0;
    for (int i = 0; i < HELD_ROWS; i++) begin
      m_busy[i] = 0;
      m_row_refs[i] = 0;
    end
    s_first.delete();
    s_last.delete();
    s_win.delete();
    s_gate.delete();
    s_popped.delete();
    s_dispatched.delete();
    m_finish_next   = 0;
    m_dispatch_next = 0;
    m_desc.delete();
    m_desc_index.delete();
    m_close_next = 0;
    m_row_next   = 0;
    m_row_of.delete();
    free_queue.delete();
    done_due.delete();
    done_seq_q.delete();
    m_done_at.delete();
  endfunction

  function automatic int oldest_tracked();
    int k;
    k = m_bcr.size() - 1;
    return (k >= EPOCHS - 1) ? m_bcr[k-EPOCHS+1] : m_bcr[0];
  endfunction

  // Judge one trigger against the state before the close
  function automatic void model_trigger(input int tag);
    int first;
    int last;
    int newly;
    int l1id;
    bit window_open;
    bit tracked;
    bit rows_free;
    bit served;
    event_desc_t desc;

    first = t_abs - (m_lat + m_win - 1);
    last = t_abs - m_lat;
    l1id = m_l1id;
    m_l1id = (m_l1id + 1) % 65536;

    window_open = m_sync && (first >= m_oldest_open);
    tracked = m_sync && (first >= oldest_tracked());
    newly = 0;
    for (int c = first; c <= last; c++) begin
      if (!m_any_cov || c > m_max_cov) newly++;
    end
    rows_free = 1;
    for (int k = 0; k < newly; k++) begin
      if (m_busy[wrap(m_reserve+k, HELD_ROWS)]) rows_free = 0;
    end
    served = window_open && tracked && (m_in_flight < TQ_DEPTH) && rows_free;

    desc.skipped = !served;
    desc.tag = TAG_W'(tag);
    desc.l1id = L1ID_W'(l1id);
    desc.window = WIN_W'(m_win);
    desc.lost = LOST_W'(m_lost_since);
    desc.send = m_send;
    desc.gate = m_gate;
    if (m_sync && last >= oldest_tracked()) begin
      desc.bcid = BCID_W'(m_bcid_of[last]);
    end else begin
      desc.bcid = BCID_W'(wrap(m_bcid - m_lat, 512));
    end

    if (served) begin
      for (int k = 0; k < newly; k++) begin
        m_busy[wrap(m_reserve+k, HELD_ROWS)] = 1;
      end
      m_reserve += newly;
      if (!m_any_cov || last > m_max_cov) m_max_cov = last;
      m_any_cov = 1;
      m_in_flight++;
      m_served_total++;
      m_desc_index.push_back(s_first.size());
      s_first.push_back(first);
      s_last.push_back(last);
      s_win.push_back(m_win);
      s_gate.push_back(model_gate());
      s_popped.push_back(0);
      s_dispatched.push_back(0);
      m_desc.push_back(desc);
      m_lost_since = 0;
    end else if (m_skip_wait < SKIP_DEPTH) begin
      m_skip_wait++;
      m_skip_total++;
      m_desc_index.push_back(-1);
      m_desc.push_back(desc);
      m_lost_since = 0;
    end else begin
      m_lost_total++;
      if (m_lost_since < 255) m_lost_since++;
    end
  endfunction

  // Apply one strobe to the model
  function automatic void model_strobe(input logic [2:0] cmd, input int tag);
    bit bcr;
    bit cal_fire;
    int close_age;

    t_abs++;
    bcr = (cmd == FC_BCR);
    m_bcid = bcr ? 0 : (m_bcid + 1) % 512;
    m_bcid_of[t_abs] = m_bcid;

    cal_fire = m_cal_armed && (t_abs == m_cal_fire);
    if (cmd == FC_CAL && !m_cal_armed) begin
      m_cal_armed = 1;
      m_cal_fire  = t_abs + cfg_cal_delay;
      m_cal_tag   = cfg_cal_tag;
    end else if (cal_fire) begin
      m_cal_armed = 0;
    end

    if (bcr) begin
      if (!m_sync) begin
        m_sync = 1;
        m_oldest_open = t_abs;
        m_close_next = t_abs;
      end
      m_bcr.push_back(t_abs);
      if (m_win >= 2) begin
        if (t_abs <= m_old_until) begin
          if (m_lat + m_win - 1 < m_old_close) m_old_close = m_lat + m_win - 1;
          if (t_abs + m_win - 2 > m_old_until) m_old_until = t_abs + m_win - 2;
        end else begin
          m_old_close = m_lat + m_win - 1;
          m_old_until = t_abs + m_win - 2;
        end
      end else if (t_abs > m_old_until) begin
        m_old_until = t_abs - 1;
      end
      m_lat = cfg_lat;
      m_win = cfg_win;
      load_fine();
      if (cal_fire) m_cal_on_bcr++;
    end
    if (cmd == FC_ECR) m_l1id = 0;

    if (cmd == FC_TRIG) model_trigger(tag);
    if (cal_fire) model_trigger(m_cal_tag);

    if (m_sync) begin
      close_age = (t_abs <= m_old_until) ? m_old_close : m_lat + m_win - 1;
      if (t_abs - close_age + 1 > m_oldest_open) m_oldest_open = t_abs - close_age + 1;
    end
  endfunction

  // Compare the crossing state after a strobe
  function automatic void check_state();
    int k;
    int start;
    int finish;
    int len;
    check(o_sync == m_sync, $sformatf("sync %0d, expected %0d", o_sync, m_sync));
    check(int'(o_seq) == wrap(t_abs, RING_SLOTS), $sformatf("seq %0d", o_seq));
    check(int'(o_bcid) == m_bcid, $sformatf("bcid %0d, expected %0d", o_bcid, m_bcid));
    if (m_sync) begin
      check(int'(o_open_span) == t_abs - m_oldest_open, $sformatf(
            "open span %0d, expected %0d", o_open_span, t_abs - m_oldest_open));
    end
    k = m_bcr.size() - 1;
    for (int i = 0; i < EPOCHS; i++) begin
      if (!m_sync || i > k) begin
        check(!o_epoch[i].valid, $sformatf("epoch %0d valid", i));
      end else begin
        start = m_bcr[k-i];
        finish = (i == 0) ? t_abs : m_bcr[k-i+1] - 1;
        len = finish - start + 1;
        check(o_epoch[i].valid, $sformatf("epoch %0d not valid", i));
        check(o_epoch[i].full == (len >= 512), $sformatf("epoch %0d full %0d", i, o_epoch[i].full));
        check(int'(o_epoch[i].end_bcid) == m_bcid_of[finish], $sformatf(
              "epoch %0d end bcid %0d, expected %0d", i, o_epoch[i].end_bcid, m_bcid_of[finish]));
        check(
            int'(o_epoch[i].end_age) == ((t_abs - finish > AGE_LIMIT) ? AGE_LIMIT : t_abs - finish),
            $sformatf("epoch %0d end age %0d, expected %0d", i, o_epoch[i].end_age, t_abs - finish
            ));
      end
    end
  endfunction

  // Handle the channels of one cycle
  function automatic void on_close();
    int refs;
    check(m_sync, "close while unsynchronized");
    check(int'(o_close_seq) == wrap(m_close_next, RING_SLOTS), $sformatf(
          "close seq %0d, expected %0d", o_close_seq, wrap(m_close_next, RING_SLOTS)));
    check(m_close_next < m_oldest_open, $sformatf("close of open crossing %0d", m_close_next));
    refs = 0;
    for (int i = 0; i < s_first.size(); i++) begin
      if (s_first[i] <= m_close_next && m_close_next <= s_last[i]) refs++;
    end
    check(int'(o_close_refs) == refs, $sformatf(
          "close %0d refs %0d, expected %0d", m_close_next, o_close_refs, refs));
    if (refs > 0) begin
      check(
          int'(o_close_row) == wrap(m_row_next, HELD_ROWS), $sformatf(
          "close %0d row %0d, expected %0d", m_close_next, o_close_row, wrap(m_row_next, HELD_ROWS)
          ));
      check(m_busy[wrap(m_row_next, HELD_ROWS)], "row assigned without reservation");
      m_row_of[m_close_next] = wrap(m_row_next, HELD_ROWS);
      m_row_refs[wrap(m_row_next, HELD_ROWS)] = refs;
      m_row_next++;
    end
    done_due.push_back(cycle_count + 2);
    done_seq_q.push_back(m_close_next);
    m_close_next++;
  endfunction

  function automatic void on_dispatch();
    int index;
    index = m_dispatch_next;
    if (index >= s_first.size()) begin
      check(0, "dispatch without a served trigger");
      return;
    end
    check(m_row_of.exists(s_first[index]), $sformatf("dispatch %0d before its first close", index));
    if (m_row_of.exists(s_first[index])) begin
      check(int'(o_wd.first_row) == m_row_of[s_first[index]], $sformatf(
            "dispatch %0d row %0d, expected %0d", index, o_wd.first_row, m_row_of[s_first[index]]));
    end
    check(int'(o_wd.window) == s_win[index], $sformatf("dispatch %0d window %0d", index, o_wd.window
          ));
    check(o_wd.gate == s_gate[index], $sformatf(
          "dispatch %0d gate on %0d start %0d stop %0d, expected %0d %0d %0d",
          index,
          o_wd.gate.on,
          o_wd.gate.start,
          o_wd.gate.stop,
          s_gate[index].on,
          s_gate[index].start,
          s_gate[index].stop
          ));
    if (o_wd.gate.on) served_gate_on++;
    check(m_done_at.exists(s_last[index]) && m_done_at[s_last[index]] < cycle_count, $sformatf(
          "dispatch %0d before its last crossing was done", index));
    s_dispatched[index] = 1;
    m_dispatch_next++;
  endfunction

  function automatic void on_desc();
    event_desc_t expected;
    int index;
    if (m_desc.size() == 0) begin
      check(0, "descriptor without a trigger");
      return;
    end
    expected = m_desc.pop_front();
    index = m_desc_index.pop_front();
    check(o_ev == expected, $sformatf(
          "descriptor skip %0d tag %0d bcid %0d l1id %0d win %0d lost %0d send %0d gate %0d, expected %0d %0d %0d %0d %0d %0d %0d %0d",
          o_ev.skipped,
          o_ev.tag,
          o_ev.bcid,
          o_ev.l1id,
          o_ev.window,
          o_ev.lost,
          o_ev.send,
          o_ev.gate,
          expected.skipped,
          expected.tag,
          expected.bcid,
          expected.l1id,
          expected.window,
          expected.lost,
          expected.send,
          expected.gate
          ));
    if (expected.skipped && (expected.send || expected.gate)) skipped_flags_set++;
    if (expected.skipped) begin
      m_skip_wait--;
    end else begin
      s_popped[index] = 1;
    end
  endfunction

  function automatic void on_served_done();
    int index;
    int row;
    index = m_finish_next;
    m_finish_next++;
    m_in_flight--;
    for (int c = s_first[index]; c <= s_last[index]; c++) begin
      row = m_row_of[c];
      m_row_refs[row]--;
      if (m_row_refs[row] == 0) free_queue.push_back(row);
    end
  endfunction

  function automatic bit finish_ready();
    return m_finish_next < s_first.size() && s_popped[m_finish_next] && s_dispatched[m_finish_next];
  endfunction

  // Requests from the scenario to the driver
  bit          request_valid;
  logic  [2:0] request_cmd;
  int          request_tag;
  int          request_span;
  int          span_expected;
  string       span_what;
  event        crossing_end;

  // Drive and check one cycle
  // Every cycle runs in this one process, and the scenario only queues the
  // command of the next crossing, which keeps the simulation model small.
  always @(negedge clk) begin
    bit window;
    bit strobe;
    logic [2:0] cmd;
    int tag;

    cycle_count++;
    phase++;
    window = (phase >= 5) && (phase <= 10);
    strobe = 0;
    cmd = FC_NOP;
    tag = 0;
    if (request_valid && phase >= STROBE_CYCLES) begin
      strobe = 1;
      cmd = request_cmd;
      tag = request_tag;
      span_expected = request_span;
      request_valid = 0;
    end

    i_fc_strobe = strobe;
    i_fc_cmd = cmd;
    i_fc_tag = TAG_W'(tag);
    i_cfg.latency = LAT_W'(cfg_lat);
    i_cfg.window = WIN_W'(cfg_win);
    i_cfg.cal_delay = 9'(cfg_cal_delay);
    i_cfg.cal_tag = TAG_W'(cfg_cal_tag);
    i_cfg.fine.send = cfg_send;
    i_cfg.fine.gate = cfg_gate;
    i_cfg.fine.start = TIME_W'(cfg_start);
    i_cfg.fine.length = GATE_W'(cfg_length);
    if (fine_scramble && rst_n && !strobe) begin
      // Offer other settings around the strobe, which no load may take
      i_cfg.fine.send   = 1'($urandom);
      i_cfg.fine.gate   = 1'($urandom);
      i_cfg.fine.start  = TIME_W'($urandom_range(GATE_START_MAX));
      i_cfg.fine.length = GATE_W'($urandom_range(GATE_LENGTH_MAX, GATE_LENGTH_MIN));
    end
    i_close_ready = ($urandom_range(99) < close_ready_pct);
    i_wd_ready = !walk_hold && ($urandom_range(99) < 60);

    i_done_valid = 1'b0;
    if (done_due.size() > 0 && done_due[0] <= cycle_count) begin
      i_done_valid = 1'b1;
      i_done_seq   = SEQ_W'(wrap(done_seq_q[0], RING_SLOTS));
    end
    i_ev_ready = window && !stall && ($urandom_range(99) < 70);
    i_served_done = window && !stall && finish_ready() && ($urandom_range(99) < 60);
    i_row_free_valid = window && !row_hold && (free_queue.size() > 0) && ($urandom_range(99) < 80);
    i_row_free = (free_queue.size() > 0) ? HELD_W'(free_queue[0]) : '0;
    #1;

    if (rst_n) begin
      if (check_pending) begin
        check_state();
        if (span_expected >= 0) begin
          check(int'(o_open_span) == span_expected, $sformatf(
                "%s: span %0d, expected %0d", span_what, o_open_span, span_expected));
        end
      end
      check_pending = 0;
      if (scrub_allowed) begin
        scrubs_seen += int'(o_scrub);
      end else begin
        check(o_scrub == 0, "scrub pulse without an upset");
      end
      if (o_trig_lost) dut_lost_total++;
      if (o_skipped) dut_skip_total++;

      if (o_close_valid && i_close_ready) on_close();
      if (o_wd_valid && i_wd_ready) on_dispatch();
      if (o_ev_valid && i_ev_ready) on_desc();
      if (i_served_done) on_served_done();
      if (i_row_free_valid) begin
        m_busy[free_queue[0]] = 0;
        void'(free_queue.pop_front());
      end
      if (i_done_valid) begin
        m_done_at[done_seq_q[0]] = cycle_count;
        void'(done_due.pop_front());
        void'(done_seq_q.pop_front());
      end

      if (strobe) begin
        model_strobe(cmd, tag);
        check_pending = 1;
      end
    end

    if (strobe) phase = 0;
    if (phase == STROBE_CYCLES - 1)->crossing_end;
  end

  // Run one crossing: a strobe and the cycles up to the next
  task automatic crossing(input logic [2:0] cmd, input int tag = 0, input int span = -1);
    request_cmd   = cmd;
    request_tag   = tag;
    request_span  = span;
    request_valid = 1;
    @(crossing_end);
  endtask

  task automatic idle(input int count);
    for (int i = 0; i < count; i++) crossing(FC_NOP);
  endtask

  // Draw a random command
  task automatic random_crossings(input int count, input int trig_pct, input int cal_pct,
                                  input int ecr_pct);
    int draw;
    logic [2:0] cmd;
    for (int i = 0; i < count; i++) begin
      draw = $urandom_range(99);
      if (draw < trig_pct) cmd = FC_TRIG;
      else if (draw < trig_pct + cal_pct) cmd = FC_CAL;
      else if (draw < trig_pct + cal_pct + ecr_pct) cmd = FC_ECR;
      else if (draw < trig_pct + cal_pct + ecr_pct + 2) cmd = 3'(5 + $urandom_range(2));
      else cmd = FC_NOP;
      crossing(cmd, $urandom_range(31));
    end
  endtask

  // Program random fine-time settings, the range ends now and then
  function automatic void draw_fine();
    cfg_send   = 1'($urandom);
    cfg_gate   = 1'($urandom);
    cfg_start  = $urandom_range(GATE_START_MAX);
    cfg_length = $urandom_range(GATE_LENGTH_MAX, GATE_LENGTH_MIN);
    case ($urandom_range(
        7
    ))
      0: cfg_start = 0;
      1: cfg_start = GATE_START_MAX;
      2: cfg_length = GATE_LENGTH_MIN;
      3: cfg_length = GATE_LENGTH_MAX;
      4: begin
        cfg_start  = GATE_START_MAX;
        cfg_length = GATE_LENGTH_MAX;
      end
      default: ;
    endcase
  endfunction

  // Program settings unlike the active ones
  function automatic void change_fine();
    draw_fine();
    cfg_send  = !m_send;
    cfg_gate  = !m_gate;
    cfg_start = (m_start + 1 + $urandom_range(GATE_START_MAX - 1)) % (GATE_START_MAX + 1);
  endfunction

  // Run random crossings with BCRs and setting changes between strobes
  task automatic fine_crossings(input int count, input int trig_pct, input int bcr_pct);
    int draw;
    logic [2:0] cmd;
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(99) < 30) draw_fine();
      draw = $urandom_range(99);
      if (draw < trig_pct) cmd = FC_TRIG;
      else if (draw < trig_pct + bcr_pct) cmd = FC_BCR;
      else if (draw < trig_pct + bcr_pct + 4) cmd = FC_CAL;
      else cmd = FC_NOP;
      crossing(cmd, $urandom_range(31));
    end
  endtask

  // Change the settings at a BCR every eighth crossing with triggers between
  task automatic fine_rounds(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      change_fine();
      crossing(FC_BCR);
      for (int i = 0; i < 7; i++) begin
        if (i == 3) draw_fine();
        crossing((i % 2 == 0) ? FC_TRIG : FC_NOP, $urandom_range(31));
      end
    end
  endtask

  // Expect the open span after each of the next strobes
  task automatic expect_spans(input logic [2:0] first_cmd, input int spans[$], input string what);
    span_what = what;
    for (int i = 0; i < spans.size(); i++) begin
      crossing((i == 0) ? first_cmd : FC_NOP, 0, spans[i]);
    end
  endtask

  // Pulse the core reset with a BCR strobe inside it
  task automatic core_reset();
    rst_n = 1'b0;
    crossing(FC_BCR);
    model_reset();
    rst_n = 1'b1;
  endtask

  // Check that every trigger has finished
  task automatic drain(input string what);
    stall = 0;
    row_hold = 0;
    walk_hold = 0;
    fine_scramble = 0;
    close_ready_pct = 90;
    idle(40);
    check(m_desc.size() == 0, $sformatf("%s: %0d descriptors not seen", what, m_desc.size()));
    check(m_finish_next == s_first.size(), $sformatf(
          "%s: %0d of %0d served triggers finished", what, m_finish_next, s_first.size()));
    check(!o_ev_valid && !o_wd_valid, $sformatf("%s: descriptor or dispatch left", what));
    check(m_close_next == m_oldest_open, $sformatf(
          "%s: closes at %0d, expected %0d", what, m_close_next, m_oldest_open));
    check(dut_lost_total == m_lost_total, $sformatf(
          "%s: lost pulses %0d, expected %0d", what, dut_lost_total, m_lost_total));
    check(dut_skip_total == m_skip_total, $sformatf(
          "%s: skipped pulses %0d, expected %0d", what, dut_skip_total, m_skip_total));
    $display("tb_trig: %s drained, %0d served, %0d skipped, %0d lost so far", what, m_served_total,
             m_skip_total, m_lost_total);
  endtask

  int seed;
  int spans[$];
  int lost_before;
  int skip_before;
  int loads_before;
  int cal_bcr_before;
  int flags_before;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle_count = 0;
    phase = STROBE_CYCLES;
    stall = 0;
    row_hold = 0;
    close_ready_pct = 75;
    check_pending = 0;
    request_valid = 0;
    walk_hold = 0;
    fine_scramble = 0;
    cfg_send = 0;
    cfg_gate = 0;
    cfg_start = 0;
    cfg_length = GATE_LENGTH_RESET;
    m_fine_loads = 0;
    m_cal_on_bcr = 0;
    served_gate_on = 0;
    skipped_flags_set = 0;
    span_expected = -1;
    rst_n = 1'b1;
    cfg_lat = 16;
    cfg_win = 4;
    cfg_cal_delay = 100;
    cfg_cal_tag = 0;
    i_cfg = '0;
    i_fc_strobe = 0;
    i_fc_cmd = FC_NOP;
    i_fc_tag = '0;
    i_close_ready = 0;
    i_done_valid = 0;
    i_done_seq = '0;
    i_row_free_valid = 0;
    i_row_free = '0;
    i_wd_ready = 0;
    i_ev_ready = 0;
    i_served_done = 0;
    m_served_total = 0;
    m_skip_total = 0;
    m_lost_total = 0;
    dut_lost_total = 0;
    dut_skip_total = 0;
    model_reset();

    // Reset and run unsynchronized
    $display("tb_trig: reset, unsynchronized triggers");
    core_reset();
    cfg_cal_delay = 3;
    cfg_cal_tag   = 9;
    random_crossings(12, 40, 10, 5);

    // Synchronize and run at L=16, W=4
    $display("tb_trig: synchronize at latency 16");
    crossing(FC_BCR);
    random_crossings(80, 30, 5, 3);

    // Fire a calibration trigger together with a TRIG
    $display("tb_trig: calibration trigger with TRIG");
    idle(8);
    cfg_cal_delay = 5;
    cfg_cal_tag   = 21;
    crossing(FC_CAL);
    cfg_cal_delay = 2;
    crossing(FC_NOP);
    crossing(FC_CAL);
    crossing(FC_NOP);
    crossing(FC_NOP);
    crossing(FC_TRIG, 3);
    check(!m_cal_armed, "calibration trigger did not fire in the model");
    crossing(FC_CAL);
    crossing(FC_TRIG, 4);
    crossing(FC_TRIG, 5);
    idle(4);

    // Two BCRs 20 crossings apart
    $display("tb_trig: epochs");
    crossing(FC_BCR);
    random_crossings(20, 30, 0, 0);
    crossing(FC_BCR);
    for (int i = 0; i < 20; i++) crossing((i % 3 == 0) ? FC_TRIG : FC_NOP, i);
    crossing(FC_BCR);
    random_crossings(10, 30, 0, 0);
    crossing(FC_BCR);
    random_crossings(10, 30, 0, 0);
    crossing(FC_BCR);
    random_crossings(30, 30, 0, 0);

    // Close BCRs push the window out of the tracked epochs
    for (int i = 0; i < 6; i++) begin
      crossing(FC_BCR);
      crossing(FC_TRIG, i);
      crossing(FC_TRIG, i + 8);
    end
    random_crossings(30, 30, 0, 0);
    drain("epochs");

    // Raise the latency at a BCR with triggers in flight
    $display("tb_trig: latency 16 to 500");
    cfg_lat = 500;
    crossing(FC_TRIG, 1);
    crossing(FC_TRIG, 2);
    crossing(FC_TRIG, 3);
    spans = '{18, 18, 18, 19, 20, 21};
    expect_spans(FC_BCR, spans, "raise");
    check(m_dispatch_next == s_first.size(), "triggers before the raise not dispatched");
    random_crossings(520, 4, 1, 1);
    for (int i = 0; i < 6; i++) crossing(FC_TRIG, i);

    // Lower the latency again
    $display("tb_trig: latency 500 to 16");
    cfg_lat = 16;
    close_ready_pct = 90;
    spans = '{502, 502, 502, 18, 18};
    expect_spans(FC_BCR, spans, "lower");
    random_crossings(60, 30, 3, 2);
    drain("latency");

    // Stall the event builder until triggers are lost
    $display("tb_trig: stall, skip and lose");
    stall = 1;
    for (int i = 0; i < 80; i++) crossing(FC_TRIG, i % 32);
    check(m_lost_total > 0, "no trigger was lost in the stall");
    lost_before = m_lost_since;
    check(lost_before > 0, "no lost count pending");
    stall = 0;
    random_crossings(30, 20, 0, 0);
    drain("stall");

    // Hold rows until triggers skip for rows
    $display("tb_trig: held rows busy");
    row_hold = 1;
    skip_before = m_skip_total;
    for (int i = 0; i < 36; i++) begin
      crossing(FC_TRIG, i % 32);
      idle(3);
    end
    check(m_skip_total > skip_before, "no trigger skipped for busy rows");
    row_hold = 0;
    random_crossings(40, 25, 0, 0);
    drain("rows");

    // Window of one crossing
    $display("tb_trig: window 1 and 2");
    cfg_win = 1;
    crossing(FC_BCR);
    random_crossings(40, 40, 5, 0);
    cfg_win = 2;
    cfg_lat = 20;
    crossing(FC_BCR);
    random_crossings(40, 40, 5, 0);
    cfg_win = 4;
    cfg_lat = 16;
    crossing(FC_BCR);
    random_crossings(30, 30, 0, 0);
    drain("window");

    // Reset in mid-run and synchronize again
    $display("tb_trig: core reset in traffic");
    random_crossings(10, 50, 0, 0);
    core_reset();
    random_crossings(8, 50, 0, 0);
    crossing(FC_BCR);
    random_crossings(60, 30, 5, 2);
    drain("reset");

    // Change the fine-time settings at BCR strobes in random traffic
    // Other settings are offered in every cycle but the strobe's.
    $display("tb_trig: fine-time settings at BCR strobes");
    loads_before  = m_fine_loads;
    fine_scramble = 1;
    cfg_cal_delay = 4;
    fine_crossings(200, 30, 8);
    fine_scramble = 0;
    check(m_fine_loads - loads_before >= 8, $sformatf(
          "%0d setting loads in random traffic", m_fine_loads - loads_before));
    drain("fine settings");

    // Fire a calibration trigger on a BCR strobe that changes the settings
    $display("tb_trig: calibration trigger on a BCR strobe");
    idle(4);
    check(!m_cal_armed, "calibration trigger armed before the directed CAL");
    cal_bcr_before = m_cal_on_bcr;
    cfg_cal_delay  = 3;
    crossing(FC_CAL);
    crossing(FC_NOP);
    crossing(FC_TRIG, 6);
    change_fine();
    crossing(FC_BCR);
    check(m_cal_on_bcr == cal_bcr_before + 1, "calibration trigger did not fire on the BCR strobe");
    change_fine();
    crossing(FC_TRIG, 7);
    idle(24);
    crossing(FC_CAL);
    crossing(FC_NOP);
    crossing(FC_NOP);
    crossing(FC_BCR);
    check(m_cal_on_bcr == cal_bcr_before + 2, "second calibration trigger missed the BCR strobe");
    drain("calibration on BCR");

    // Hold the walk while the settings change under waiting triggers
    $display("tb_trig: settings change with triggers waiting for the walk");
    walk_hold = 1;
    fine_rounds(6);
    check(m_dispatch_next < s_first.size(), "no served trigger waited for the walk");
    walk_hold = 0;
    fine_rounds(2);
    drain("walk hold");

    // Stall the event builder so that triggers skip and are lost across changes
    $display("tb_trig: settings change behind a stalled event builder");
    stall = 1;
    lost_before = m_lost_total;
    flags_before = skipped_flags_set;
    fine_rounds(20);
    check(m_lost_total > lost_before, "no trigger lost behind the stall");
    stall = 0;
    fine_rounds(2);
    drain("fine stall");
    check(skipped_flags_set > flags_before, "no skipped descriptor carried a set flag");

    // Hold rows so that triggers skip for rows with changing settings
    $display("tb_trig: settings change with held rows");
    row_hold = 1;
    skip_before = m_skip_total;
    fine_rounds(20);
    check(m_skip_total > skip_before, "no trigger skipped with held rows");
    row_hold = 0;
    drain("fine rows");

    // Change the programmed settings, then reset the core
    // Triggers before the reset keep the active settings, and the reset loads
    // the programmed ones.
    $display("tb_trig: core reset with changed programmed settings");
    random_crossings(6, 50, 0, 0);
    change_fine();
    random_crossings(6, 50, 0, 0);
    check(m_send != cfg_send, "programmed settings taken before a BCR");
    loads_before = m_fine_loads;
    core_reset();
    check(m_fine_loads == loads_before + 1 && m_send == cfg_send,
          "core reset did not load settings");
    random_crossings(8, 50, 0, 0);
    change_fine();
    crossing(FC_BCR);
    random_crossings(40, 30, 5, 0);
    drain("fine reset");
    check(served_gate_on > 0, "no walk descriptor had the gate on");

    // Upset one copy of the active LATENCY between strobes
    $display("tb_trig: upset of an active LATENCY copy");
    random_crossings(6, 30, 0, 0);
    scrub_allowed = 1;
    scrubs_seen   = 0;
    idle(3);
    dut.u_time.u_latency.u_copy1.value_r = ~dut.u_time.u_latency.u_copy1.value_r;
    random_crossings(20, 30, 0, 0);
    check(scrubs_seen == 1, $sformatf("%0d scrub pulses after one upset, expected 1", scrubs_seen));

    // Upset one copy of the active fine-time settings
    $display("tb_trig: upset of an active fine-time copy");
    change_fine();
    crossing(FC_BCR);
    random_crossings(6, 30, 0, 0);
    scrubs_seen = 0;
    idle(3);
    dut.u_time.u_fine.u_copy2.value_r = ~dut.u_time.u_fine.u_copy2.value_r;
    random_crossings(20, 30, 0, 0);
    check(scrubs_seen == 1, $sformatf(
          "%0d scrub pulses after a fine-time upset, expected 1", scrubs_seen));

    // Upset the three active registers in one cycle
    // Each repaired copy counts, so the cycle reports three repairs.
    $display("tb_trig: upset of LATENCY, WINDOW and fine-time copies in one cycle");
    random_crossings(6, 30, 0, 0);
    scrubs_seen = 0;
    idle(3);
    dut.u_time.u_latency.u_copy0.value_r = ~dut.u_time.u_latency.u_copy0.value_r;
    dut.u_time.u_window.u_copy1.value_r  = ~dut.u_time.u_window.u_copy1.value_r;
    dut.u_time.u_fine.u_copy2.value_r    = ~dut.u_time.u_fine.u_copy2.value_r;
    random_crossings(20, 30, 0, 0);
    check(scrubs_seen == 3, $sformatf(
          "%0d repairs counted after three upsets in one cycle, expected 3", scrubs_seen));
    scrub_allowed = 0;
    drain("upset");

    $display("tb_trig: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(4 * 2_000_000);
    $display("FAIL tb_trig: time-out");
    $display("tb_trig: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
