// Ingress unit testbench

module tb_ingress;
  import tgr_pkg::*;

  localparam int HALF = 5;
  localparam int CYCLES = 60000;
  localparam int RESET_AT = 35000;
  localparam int QUIET = 40;
  localparam int DRAIN = 400;
  localparam int SPAN = 20;
  localparam int RING = 1 << SEQ_W;
  localparam int BCID_RANGE = 1 << BCID_W;
  localparam int AGE_MAX = (1 << AGE_W) - 1;
  localparam int FREE_MAX = 600;
  localparam int PHASE_CYCLES = 2500;
  localparam int PHASES = 6;
  localparam int BURST_PHASE = 2;
  localparam int BURST_SETTLE = 100;
  localparam real BURST_MIN_RATE = 3.9;
  localparam int FULL_FROM = 15000;
  localparam int FULL_UNTIL = 25000;
  localparam int CLOSE_STALL_PERIOD = 700;
  localparam int CLOSE_STALL_CYCLES = 90;
  localparam int FINE_VALUES = 1 << FINE_W;
  localparam int FINE_TOP = FINE_VALUES - 1;

  // Check categories
  typedef enum int {
    CHK_IDENTITY,
    CHK_HIT,
    CHK_SEQ,
    CHK_ORDER,
    CHK_FREE,
    CHK_NOFREE,
    CHK_LATE,
    CHK_CLOSE,
    CHK_READY,
    CHK_GRANT,
    CHK_STABLE,
    CHK_COVER,
    CHK_RATE,
    CHK_COUNT
  } check_e;

  string check_name[CHK_COUNT] = '{
      "record delivered once and not late",
      "hit fields and fine time of delivered records",
      "crossing seq of delivered records",
      "no record after its close marker",
      "records only to groups with free entries",
      "no-free drops and their count",
      "late count",
      "close markers in every stream in order",
      "port ready around reset",
      "at most four grants a cycle",
      "stream head stable while stalled",
      "coverage of epochs, drops, closes and fine times",
      "four stream items a cycle with free groups"
  };
  int check_errors[CHK_COUNT];

  logic clk;
  logic rst_n;

  // Device ports
  logic [NUM_PORTS-1:0] cg_valid;
  logic [NUM_PORTS-1:0] cg_ready;
  rec_t cg_record[NUM_PORTS];
  logic sync;
  logic [SEQ_W-1:0] seq;
  logic [SEQ_W-1:0] open_span;
  epoch_t epoch[EPOCHS];
  logic [SEQ_W-1:0] close_seq;
  logic close_take;
  logic close_ready;
  logic [NUM_GROUPS-1:0] stream_valid;
  stream_item_t stream_item[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] stream_ready;
  logic [COUNT_W-1:0] free_count[NUM_GROUPS];
  logic [3:0] late_count;
  logic [2:0] nofree_count;

  tgr_ingress dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cg_valid    (cg_valid),
      .o_cg_ready    (cg_ready),
      .i_cg_record   (cg_record),
      .i_sync        (sync),
      .i_seq         (seq),
      .i_open_span   (open_span),
      .i_epoch       (epoch),
      .i_close_seq   (close_seq),
      .i_close_take  (close_take),
      .o_close_ready (close_ready),
      .o_stream_valid(stream_valid),
      .o_stream_item (stream_item),
      .i_stream_ready(stream_ready),
      .i_free_count  (free_count),
      .o_late_count  (late_count),
      .o_nofree_count(nofree_count)
  );

  initial begin
    clk = 1'b0;
    forever #HALF clk = ~clk;
  end

  // Crossing state model
  bit x_sync;
  int x_seq;
  int x_bcid;
  bit ep_valid[EPOCHS];
  bit ep_full[EPOCHS];
  int ep_end_bcid[EPOCHS];
  int ep_end_age[EPOCHS];
  int ep0_length;
  int since_sync;
  int bcr_countdown;
  int crossing_cycle;
  int bcid_history[RING];
  int close_queue[$];
  int next_close;

  // Record expectations, indexed by record id
  rec_t exp_rec[$];
  bit exp_late[$];
  int exp_seq[$];
  int exp_era[$];
  bit exp_seen[$];

  // Port sources
  bit offer_valid[NUM_PORTS];
  rec_t offer_rec[NUM_PORTS];

  // Stream observation
  int expect_close[NUM_GROUPS][$];
  bit closed[NUM_GROUPS][RING];
  bit last_valid[NUM_GROUPS];
  bit last_ready[NUM_GROUPS];
  stream_item_t last_item[NUM_GROUPS];

  // Allocator model
  int free_entries[NUM_GROUPS];
  int driven_free[NUM_GROUPS];
  int previous_free[NUM_GROUPS];

  // Totals
  int era;
  int cycle;
  int last_take_cycle;
  int taken;
  int model_late;
  int seen_late;
  int late_now;
  int late_one_back;
  int late_two_back;
  int seen_nofree;
  int era_nofree;
  int old_era_nofree;
  int old_era_unseen;
  int delivered;
  int closes_taken;
  int closes_paired;
  bit close_taken_before;
  int epoch1_kept;
  int burst_cycles;
  int burst_popped;
  int popped_now;
  int full_kept;
  int fine_seen[FINE_VALUES];
  int passed;
  int failed;

  // Report a mismatch
  function automatic void report(input check_e check, input string message);
    check_errors[check]++;
    if (check_errors[check] <= 5) begin
      $display("FAIL tb_ingress: cycle %0d: %s", cycle, message);
    end
  endfunction

  // Judge a stamp against the present crossing state
  function automatic void judge(input int stamp, output bit late, output int record_seq,
                                output int epoch_index);
    late = 1'b1;
    record_seq = 0;
    epoch_index = -1;
    if (x_sync) begin
      for (int i = 0; i < EPOCHS; i++) begin
        if (ep_valid[i] && (ep_full[i] || (stamp <= ep_end_bcid[i]))) begin
          int age;
          age = ep_end_age[i] + ((ep_end_bcid[i] - stamp + BCID_RANGE) % BCID_RANGE);
          late = (age > SPAN);
          record_seq = ((x_seq - age) % RING + RING) % RING;
          epoch_index = i;
          break;
        end
      end
    end
  endfunction

  // Reset the crossing model as the trigger unit does
  function automatic void reset_crossing();
    x_sync = 1'b0;
    x_seq = 0;
    x_bcid = 0;
    ep0_length = 0;
    since_sync = 0;
    bcr_countdown = 3;
    crossing_cycle = 0;
    for (int i = 0; i < EPOCHS; i++) begin
      ep_valid[i] = 1'b0;
      ep_full[i] = 1'b0;
      ep_end_bcid[i] = 0;
      ep_end_age[i] = 0;
    end
    for (int s = 0; s < RING; s++) begin
      bcid_history[s] = 0;
    end
    close_queue.delete();
    next_close = 0;
  endfunction

  // Apply one strobe
  function automatic void strobe();
    bit bcr;
    int closing;
    bcr = 1'b0;
    if (bcr_countdown > 0) begin
      bcr_countdown--;
      bcr = (bcr_countdown == 0);
    end
    if (bcr) begin
      if ((cycle >= FULL_FROM) && (cycle < FULL_UNTIL)) begin
        bcr_countdown = 900;
      end else begin
        bcr_countdown = 20 + int'($urandom % 26);
      end
    end
    if (bcr && !x_sync) begin
      x_sync = 1'b1;
      for (int i = 0; i < EPOCHS; i++) begin
        ep_valid[i] = 1'b0;
      end
      ep_valid[0] = 1'b1;
      ep_full[0] = 1'b0;
      ep_end_bcid[0] = 0;
      ep_end_age[0] = 0;
      ep0_length = 1;
      since_sync = 1;
      x_bcid = 0;
      next_close = (x_seq + 1) % RING;
    end else if (bcr) begin
      for (int i = EPOCHS - 1; i > 1; i--) begin
        ep_valid[i] = ep_valid[i-1];
        ep_full[i] = ep_full[i-1];
        ep_end_bcid[i] = ep_end_bcid[i-1];
        ep_end_age[i] = (ep_end_age[i-1] + 1 > AGE_MAX) ? AGE_MAX : ep_end_age[i-1] + 1;
      end
      ep_valid[1] = 1'b1;
      ep_full[1] = ep_full[0];
      ep_end_bcid[1] = x_bcid;
      ep_end_age[1] = 1;
      ep_full[0] = 1'b0;
      ep_end_bcid[0] = 0;
      ep0_length = 1;
      since_sync++;
      x_bcid = 0;
    end else begin
      x_bcid = (x_bcid + 1) % BCID_RANGE;
      if (x_sync) begin
        for (int i = 1; i < EPOCHS; i++) begin
          ep_end_age[i] = (ep_end_age[i] + 1 > AGE_MAX) ? AGE_MAX : ep_end_age[i] + 1;
        end
        ep0_length++;
        ep_end_bcid[0] = x_bcid;
        ep_full[0] = (ep0_length >= BCID_RANGE);
        since_sync++;
      end
    end
    x_seq = (x_seq + 1) % RING;
    bcid_history[x_seq] = x_bcid;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      closed[g][x_seq] = 1'b0;
    end

    // Close the crossing that leaves the open span
    if (x_sync && (since_sync >= SPAN + 2)) begin
      closing = ((x_seq - (SPAN + 1)) % RING + RING) % RING;
      close_queue.push_back(closing);
    end
  endfunction

  // Draw a stamp near the present crossing
  function automatic int draw_stamp();
    int age;
    if ($urandom % 32 == 0) begin
      return int'($urandom % BCID_RANGE);
    end
    age = int'($urandom % (SPAN + 6));
    return bcid_history[((x_seq-age)%RING+RING)%RING];
  endfunction

  // Draw a fine time, the two ends of the range more often
  function automatic logic [FINE_W-1:0] draw_fine();
    int pick;
    pick = int'($urandom % 8);
    unique case (pick)
      0: return '0;
      1: return FINE_W'(FINE_TOP);
      default: return FINE_W'($urandom % FINE_VALUES);
    endcase
  endfunction

  // Drive inputs for one cycle
  task automatic drive();
    int phase;
    int rate;
    int ready_rate;
    bit quiet;
    bit close_stall;
    phase = (cycle / PHASE_CYCLES) % PHASES;
    rate = (phase == 4) ? 25 : (phase == BURST_PHASE) ? 100 : 65;
    ready_rate = (phase == 1) ? 50 : (phase == BURST_PHASE) ? 100 : 90;
    quiet = ((cycle >= RESET_AT - QUIET) && (cycle < RESET_AT + 4)) || (cycle >= CYCLES - DRAIN);
    if (cycle >= CYCLES - DRAIN / 2) begin
      ready_rate = 100;
    end

    sync = x_sync;
    seq = SEQ_W'(x_seq);
    open_span = SEQ_W'(SPAN);
    for (int i = 0; i < EPOCHS; i++) begin
      epoch[i].valid = ep_valid[i];
      epoch[i].full = ep_full[i];
      epoch[i].end_bcid = BCID_W'(ep_end_bcid[i]);
      epoch[i].end_age = AGE_W'(ep_end_age[i]);
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!offer_valid[p] && !quiet && (int'($urandom % 100) < rate)) begin
        offer_valid[p] = 1'b1;
        offer_rec[p].addr = ADDR_W'($urandom);
        offer_rec[p].hitmap = PIXELS'($urandom);
        offer_rec[p].tot = (PIXELS * TOT_W)'(exp_late.size());
        offer_rec[p].stamp = BCID_W'(draw_stamp());
        offer_rec[p].fine = draw_fine();
        exp_rec.push_back(offer_rec[p]);
        exp_late.push_back(1'b0);
        exp_seq.push_back(0);
        exp_era.push_back(era);
        exp_seen.push_back(1'b0);
      end
      cg_valid[p]  = offer_valid[p];
      cg_record[p] = offer_rec[p];
    end

    for (int g = 0; g < NUM_GROUPS; g++) begin
      stream_ready[g] = (int'($urandom % 100) < ready_rate);
      driven_free[g]  = free_entries[g];
      free_count[g]   = COUNT_W'(free_entries[g]);
    end

    // Offer the next crossing to close, as the trigger unit does while idle
    close_seq = SEQ_W'(next_close);
    if ((close_queue.size() > 0) && (close_queue[0] != next_close)) begin
      report(CHK_CLOSE, $sformatf("model closes %0d, expected %0d", close_queue[0], next_close));
    end
    close_take = 1'b0;
    #2;
    // Hold closes back now and then so that several wait and go back to back
    close_stall = (cycle % CLOSE_STALL_PERIOD < CLOSE_STALL_CYCLES) && (cycle < CYCLES - DRAIN);
    close_take = rst_n && !close_stall && (close_queue.size() > 0) && close_ready &&
        ($urandom % 4 != 0);
  endtask

  // Take records offered this cycle
  task automatic sample_ports();
    late_now = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (cg_valid[p] && cg_ready[p]) begin
        int id;
        bit late;
        int record_seq;
        int epoch_index;
        id = int'(cg_record[p].tot);
        judge(int'(cg_record[p].stamp), late, record_seq, epoch_index);
        exp_late[id] = late;
        exp_seq[id]  = record_seq;
        exp_era[id]  = era;
        taken++;
        last_take_cycle = cycle;
        if (late) begin
          model_late++;
          late_now++;
        end else if (epoch_index >= 1) begin
          epoch1_kept++;
        end else if (ep_full[0]) begin
          full_kept++;
        end
        offer_valid[p] = 1'b0;
      end
    end
  endtask

  // Check one popped record
  task automatic check_record(input int g, input stream_item_t item);
    int   id;
    int   item_seq;
    rec_t record;
    id = int'(item.hit.tot);
    item_seq = int'(item.seq);
    if (id >= exp_late.size()) begin
      report(CHK_IDENTITY, $sformatf("group %0d delivered unknown record %0d", g, id));
      return;
    end
    record = exp_rec[id];
    if (item.hit.fine != record.fine) begin
      report(CHK_HIT, $sformatf(
             "record %0d fine time %0d, expected %0d", id, item.hit.fine, record.fine));
    end
    if ((item.hit.addr != record.addr) || (item.hit.hitmap != record.hitmap) ||
        (item.hit.tot != record.tot)) begin
      report(CHK_HIT, $sformatf(
             "record %0d hit %h, expected address %h, hitmap %h, ToT %h",
             id,
             item.hit,
             record.addr,
             record.hitmap,
             record.tot
             ));
    end
    fine_seen[int'(item.hit.fine)]++;
    if (exp_seen[id]) begin
      report(CHK_IDENTITY, $sformatf("record %0d delivered twice", id));
    end
    if (exp_era[id] != era) begin
      report(CHK_IDENTITY, $sformatf("record %0d from before a reset delivered", id));
    end
    if (exp_late[id]) begin
      report(CHK_IDENTITY, $sformatf("late record %0d delivered to group %0d", id, g));
    end else if (item_seq != exp_seq[id]) begin
      report(CHK_SEQ, $sformatf("record %0d seq %0d, expected %0d", id, item_seq, exp_seq[id]));
    end
    if (closed[g][item_seq]) begin
      report(CHK_ORDER, $sformatf(
             "record %0d of crossing %0d after its close in group %0d", id, item_seq, g));
    end
    if (free_entries[g] == 0) begin
      report(CHK_FREE, $sformatf("record %0d reached group %0d with no free entry", id, g));
    end else begin
      free_entries[g]--;
    end
    exp_seen[id] = 1'b1;
    delivered++;
  endtask

  // Pop the group streams
  task automatic sample_streams();
    popped_now = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (last_valid[g] && !last_ready[g]) begin
        if (!stream_valid[g] || (stream_item[g] != last_item[g])) begin
          report(CHK_STABLE, $sformatf("group %0d head changed while stalled", g));
        end
      end
      last_valid[g] = stream_valid[g];
      last_ready[g] = stream_ready[g];
      last_item[g]  = stream_item[g];
      if (stream_valid[g] && stream_ready[g]) begin
        popped_now++;
        if (stream_item[g].is_close) begin
          if (stream_item[g].hit != '0) begin
            report(CHK_CLOSE, $sformatf("group %0d close marker carries a record", g));
          end
          if (expect_close[g].size() == 0) begin
            report(CHK_CLOSE, $sformatf("group %0d unexpected close %0d", g, stream_item[g].seq));
          end else begin
            if (int'(stream_item[g].seq) != expect_close[g][0]) begin
              report(CHK_CLOSE, $sformatf(
                     "group %0d close %0d, expected %0d", g, stream_item[g].seq, expect_close[g][0]
                     ));
            end
            void'(expect_close[g].pop_front());
          end
          closed[g][stream_item[g].seq] = 1'b1;
        end else begin
          check_record(g, stream_item[g]);
        end
      end
    end
  endtask

  // Add entries returned to the free lists
  task automatic splice();
    int phase;
    int starved;
    phase   = (cycle / PHASE_CYCLES) % PHASES;
    starved = (cycle / (PHASES * PHASE_CYCLES)) % NUM_GROUPS;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      int add;
      unique case (phase)
        0, 5: add = int'($urandom % 3);
        1: add = (g != starved) ? int'($urandom % 3) : 0;
        BURST_PHASE: add = 2;
        3: add = 0;
        default: add = ($urandom % 8 == 0) ? 1 : 0;
      endcase
      if (cycle >= CYCLES - DRAIN) begin
        add = 1;
      end
      free_entries[g] = (free_entries[g] + add > FREE_MAX) ? FREE_MAX : free_entries[g] + add;
    end
  endtask

  // Empty the model on a core reset
  task automatic reset_model();
    for (int id = 0; id < exp_late.size(); id++) begin
      if ((exp_era[id] == era) && !exp_late[id] && !exp_seen[id]) begin
        old_era_unseen++;
      end
    end
    old_era_nofree += era_nofree;
    era_nofree = 0;
    era++;
    late_one_back = 0;
    late_two_back = 0;
    reset_crossing();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      expect_close[g].delete();
      for (int s = 0; s < RING; s++) begin
        closed[g][s] = 1'b0;
      end
      last_valid[g]   = 1'b0;
      free_entries[g] = 150 + int'($urandom % 100);
    end
  endtask

  // Hold reset and check the port handshakes around it
  task automatic apply_reset(input int length);
    reset_model();
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      rst_n = 1'b0;
      drive();
      #2;
      if (cg_ready != '0) begin
        report(CHK_READY, "o_cg_ready high during reset");
      end
      cycle++;
    end
  endtask

  // Run one cycle
  task automatic step();
    @(negedge clk);
    rst_n = 1'b1;
    drive();
    #2;
    sample_ports();
    if (late_count > 4'd8) begin
      report(CHK_LATE, $sformatf("late count %0d above eight", late_count));
    end
    seen_late += int'(late_count);
    if (int'(late_count) != late_two_back) begin
      report(CHK_LATE, $sformatf("late count %0d, model %0d", late_count, late_two_back));
    end
    late_two_back = late_one_back;
    late_one_back = late_now;
    if (nofree_count > 3'd4) begin
      report(CHK_NOFREE, $sformatf("no-free count %0d above four", nofree_count));
    end
    // Bound the free count at the dropping decision by what can be pending
    // between steering and the stream head, which the testbench cannot see.
    if (nofree_count != 3'd0) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (previous_free[g] > STREAM_DEPTH + 1) begin
          report(CHK_NOFREE, $sformatf(
                 "records dropped while group %0d had %0d free", g, previous_free[g]));
        end
      end
    end
    seen_nofree += int'(nofree_count);
    era_nofree += int'(nofree_count);
    if ($countones(dut.grant) > GRANTS) begin
      report(CHK_GRANT, "more than four grants");
    end
    sample_streams();
    if (((cycle / PHASE_CYCLES) % PHASES == BURST_PHASE) &&
        (cycle % PHASE_CYCLES >= BURST_SETTLE) && (cycle < CYCLES - DRAIN)) begin
      burst_cycles++;
      burst_popped += popped_now;
    end
    if (close_take) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        expect_close[g].push_back(close_queue[0]);
      end
      void'(close_queue.pop_front());
      next_close = (next_close + 1) % RING;
      closes_taken++;
      if (close_taken_before) begin
        closes_paired++;
      end
    end
    close_taken_before = close_take;
    previous_free = driven_free;
    splice();
    if (crossing_cycle == 0) begin
      strobe();
    end
    crossing_cycle = (crossing_cycle + 1) % CROSSING_CYCLES;
    cycle++;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    $display("tb_ingress: start");
    cycle = 0;
    era = 0;
    rst_n = 1'b0;
    cg_valid = '0;
    close_take = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      offer_valid[p] = 1'b0;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      free_entries[g]  = 150 + int'($urandom % 100);
      previous_free[g] = free_entries[g];
    end
    apply_reset(4);
    old_era_unseen = 0;
    old_era_nofree = 0;

    // Traffic up to the core reset
    while (cycle < RESET_AT) begin
      step();
      if (cycle == 1 + 4 && cg_ready != '1) begin
        report(CHK_READY, "o_cg_ready low in the first cycle after reset");
      end
      if (cycle % 10000 == 0) begin
        $display("tb_ingress: cycle %0d, %0d taken, %0d delivered, %0d late, %0d dropped", cycle,
                 taken, delivered, seen_late, seen_nofree);
      end
    end

    // Reset with records still in the streams
    if (last_take_cycle >= RESET_AT - 4) begin
      report(CHK_READY, "record taken too close to the reset for the late count to settle");
    end
    $display("tb_ingress: core reset at cycle %0d", cycle);
    apply_reset(3);
    step();
    if (cg_ready != '1) begin
      report(CHK_READY, "o_cg_ready low in the first cycle after the second reset");
    end

    // Traffic to the end, then drain
    while (cycle < CYCLES) begin
      step();
      if (cycle % 10000 == 0) begin
        $display("tb_ingress: cycle %0d, %0d taken, %0d delivered, %0d late, %0d dropped", cycle,
                 taken, delivered, seen_late, seen_nofree);
      end
    end

    // Account for every taken record
    begin
      int unseen;
      unseen = 0;
      for (int id = 0; id < exp_late.size(); id++) begin
        if ((exp_era[id] == era) && !exp_late[id] && !exp_seen[id]) begin
          unseen++;
        end
      end
      if (unseen != era_nofree) begin
        report(CHK_NOFREE, $sformatf(
               "%0d kept records missing, %0d counted as no-free drops", unseen, era_nofree));
      end
      if (old_era_nofree > old_era_unseen) begin
        report(
            CHK_NOFREE, $sformatf(
            "%0d no-free drops before the reset, only %0d missing", old_era_nofree, old_era_unseen
            ));
      end
    end
    if (seen_late != model_late) begin
      report(CHK_LATE, $sformatf("late count %0d, model %0d", seen_late, model_late));
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (expect_close[g].size() != 0) begin
        report(CHK_CLOSE, $sformatf(
               "group %0d has %0d close markers outstanding", g, expect_close[g].size()));
      end
    end
    if (epoch1_kept == 0) report(CHK_COVER, "no kept record resolved in an older epoch");
    if (full_kept == 0) report(CHK_COVER, "no kept record resolved in a full epoch");
    if (seen_nofree == 0) report(CHK_COVER, "no record dropped with every group out of entries");
    if (model_late == 0) report(CHK_COVER, "no late record");
    if (closes_taken == 0) report(CHK_COVER, "no close taken");
    if (closes_paired == 0) report(CHK_COVER, "no close taken in the cycle after another");
    begin
      int missing;
      missing = 0;
      for (int f = 0; f < FINE_VALUES; f++) begin
        if (fine_seen[f] == 0) begin
          missing++;
        end
      end
      if (missing != 0) report(CHK_COVER, $sformatf("%0d fine times never delivered", missing));
    end

    $display("tb_ingress: %0d taken, %0d delivered, %0d late, %0d no-free, %0d closes", taken,
             delivered, model_late, seen_nofree, closes_taken);
    $display("tb_ingress: %0d closes taken in the cycle after another", closes_paired);
    if ((burst_cycles == 0) || (real'(burst_popped) < BURST_MIN_RATE * real'(burst_cycles))) begin
      report(CHK_RATE, $sformatf("%0d items in %0d burst cycles", burst_popped, burst_cycles));
    end
    $display("tb_ingress: %0d items popped in %0d burst cycles", burst_popped, burst_cycles);
    $display("tb_ingress: %0d kept in an older epoch, %0d kept in a full epoch", epoch1_kept,
             full_kept);
    $display("tb_ingress: %0d delivered with fine time 0, %0d with fine time %0d", fine_seen[0],
             fine_seen[FINE_TOP], FINE_TOP);
    passed = 0;
    failed = 0;
    for (int c = 0; c < CHK_COUNT; c++) begin
      if (check_errors[c] == 0) begin
        passed++;
        $display("tb_ingress: %s passed", check_name[c]);
      end else begin
        failed++;
        $display("FAIL tb_ingress: %s failed with %0d errors", check_name[c], check_errors[c]);
      end
    end
    $display("tb_ingress: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
