// Pixel matrix model

module tb_matrix
  import tgr_pkg::*;
  import tb_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_strobe,
    input  logic [          2:0] i_cmd,
    input  logic [   BCID_W-1:0] i_strobe_bcid,
    input  logic [NUM_PORTS-1:0] i_ready,
    output logic [NUM_PORTS-1:0] o_valid,
    output rec_t                 o_record     [NUM_PORTS]
);

  typedef struct {
    longint unsigned release_cycle;
    rec_t rec;
  } queued_t;

  // Controls
  bit enable = 1;
  int cal_hits = 8;
  int extra_hits = 0;
  int extra_crossings = 0;
  int fixed_drain = -1;

  // Range of the fine time of random records
  // One record in FINE_EDGE_EVERY takes an end of the range, so that both
  // ends appear in every run.
  int fine_low = 0;
  int fine_high = FINE_MAX;

  // Fine times come from a generator of their own (xorshift32), so that
  // every other draw of a run stays that of a matrix without fine time. The
  // seed is mixed with the instance path to give each matrix of a chip its
  // own sequence.
  logic [31:0] fine_state = '0;

  function automatic logic [31:0] fine_random();
    string path;
    if (fine_state == 0) begin
      path = $sformatf("%m");
      fine_state = 32'(seed) * 32'h9E37_79B9 + 32'd1;
      foreach (path[i]) fine_state = fine_state * 32'd31 + 32'(path[i]);
      if (fine_state == 0) fine_state = 32'd1;
    end
    fine_state ^= fine_state << 13;
    fine_state ^= fine_state >> 17;
    fine_state ^= fine_state << 5;
    return fine_state;
  endfunction

  // Empty hitmaps come from a generator of their own too, and only while
  // empty_hitmap_percent is set, so that every other draw of a run stays that
  // of a matrix without them.
  logic [31:0] empty_state = '0;
  longint unsigned empty_generated = 0;

  function automatic logic [31:0] empty_random();
    string path;
    if (empty_state == 0) begin
      path = $sformatf("%m");
      empty_state = 32'(seed) * 32'h85EB_CA6B + 32'd7;
      foreach (path[i]) empty_state = empty_state * 32'd31 + 32'(path[i]);
      if (empty_state == 0) empty_state = 32'd1;
    end
    empty_state ^= empty_state << 13;
    empty_state ^= empty_state >> 17;
    empty_state ^= empty_state << 5;
    return empty_state;
  endfunction

  // Per-port queues in release order, directed records first
  queued_t queue[NUM_PORTS][$];
  rec_t directed[NUM_PORTS][$];
  bit offering_directed[NUM_PORTS];
  longint unsigned generated = 0;
  longint unsigned taken = 0;

  initial begin
    o_valid = '0;
    foreach (o_record[p]) o_record[p] = '0;
  end

  // Draw a fine time
  function automatic logic [FINE_W-1:0] draw_fine();
    logic [31:0] value;
    value = fine_random();
    if (value % FINE_EDGE_EVERY == 0) return FINE_W'(value[31] ? fine_high : fine_low);
    return FINE_W'(fine_low + int'(value[30:8] % 23'(fine_high - fine_low + 1)));
  endfunction

  // Build one random record of the current crossing
  function automatic rec_t make_record(logic [BCID_W-1:0] stamp);
    rec_t rec;
    rec.fine   = draw_fine();
    rec.addr   = ADDR_W'(urange(0, REGIONS - 1));
    rec.hitmap = PIXELS'(urange(1, 255));
    if (empty_hitmap_percent > 0) begin
      if (empty_random() % 100 < 32'(empty_hitmap_percent)) begin
        rec.hitmap = '0;
        empty_generated++;
      end
    end
    rec.tot   = draw_word();
    rec.stamp = stamp;
    return rec;
  endfunction

  // Queue a record behind every record released no later
  function automatic void add_record(rec_t rec, longint unsigned release_cycle);
    int port;
    int position;
    queued_t item;
    port = int'(rec.addr) / REGIONS_PER_PORT;
    item.release_cycle = release_cycle;
    item.rec = rec;
    position = queue[port].size();
    while (position > 0 && queue[port][position-1].release_cycle > release_cycle) position--;
    queue[port].insert(position, item);
    generated++;
  endfunction

  // Queue a record with a chosen fine time on a chosen port
  // The record is offered from release_cycle on, behind the records of its
  // port released no later. A stamp is the BCID of a crossing
  // (tb_fast_cmd.chip_bcid at its strobe).
  function automatic rec_t offer_record(int port, logic [BCID_W-1:0] stamp, logic [FINE_W-1:0] fine,
                                        longint unsigned release_cycle);
    rec_t rec;
    rec = make_record(stamp);
    rec.fine = fine;
    rec.addr = ADDR_W'(port * REGIONS_PER_PORT + int'(urange(0, REGIONS_PER_PORT - 1)));
    add_record(rec, release_cycle);
    return rec;
  endfunction

  // Offer a record on a chosen port ahead of every random record
  function automatic rec_t offer_now(int port, logic [BCID_W-1:0] stamp, logic [FINE_W-1:0] fine);
    rec_t rec;
    rec = make_record(stamp);
    rec.fine = fine;
    rec.addr = ADDR_W'(port * REGIONS_PER_PORT + int'(urange(0, REGIONS_PER_PORT - 1)));
    directed[port].push_back(rec);
    return rec;
  endfunction

  // Inject hits of one crossing
  function automatic void new_crossing(logic [BCID_W-1:0] stamp, int count);
    int delay;
    for (int i = 0; i < count; i++) begin
      delay = fixed_drain >= 0 ? fixed_drain : int'(urange(0, drain));
      add_record(make_record(stamp), cycle + longint'(delay) * CROSSING_CYCLES + urange(0, 11));
    end
  endfunction

  function automatic int backlog();
    int total;
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) total += queue[p].size();
    return total;
  endfunction

  // Retire taken records and start crossings
  always @(posedge i_clk) begin
    int count;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (o_valid[p] && i_ready[p]) begin
        if (offering_directed[p]) void'(directed[p].pop_front());
        else void'(queue[p].pop_front());
        taken++;
      end
    end
    if (i_strobe && enable) begin
      count = poisson(hits_mean);
      if (extra_crossings > 0) begin
        count += extra_hits;
        extra_crossings--;
      end
      if (i_cmd == FC_CAL) count += cal_hits;
      new_crossing(i_strobe_bcid, count);
    end
  end

  // Offer the head of each queue once released
  always @(negedge i_clk) begin
    logic [63:0] noise;
    for (int p = 0; p < NUM_PORTS; p++) begin
      offering_directed[p] = directed[p].size() > 0 && !(o_valid[p] && !offering_directed[p]);
      if (offering_directed[p]) begin
        o_valid[p]  <= 1'b1;
        o_record[p] <= directed[p][0];
      end else if (queue[p].size() > 0 && queue[p][0].release_cycle <= cycle) begin
        o_valid[p]  <= 1'b1;
        o_record[p] <= queue[p][0].rec;
      end else begin
        // Fill the bits above the draw from its low bits
        // Idle ports take one draw each, as in release 1.1, and every bit of
        // the record still changes.
        noise = draw_long_word();
        o_valid[p]  <= 1'b0;
        o_record[p] <= rec_t'({noise, noise});
      end
    end
  end

endmodule
