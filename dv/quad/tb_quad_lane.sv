// Block monitor of one chip lane

module tb_quad_lane
  import tgr_pkg::*;
  import tb_pkg::*;
  import tb_quad_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic                  i_clk,
    input logic                  i_agg_rst_n,
    input logic                  i_lane_valid,
    input logic [BLOCK_BITS-1:0] i_lane_block,
    input logic                  i_lane_ready
);

  // Lane state as a receiver sees it
  logic [SCRAMBLER_BITS-1:0] history = '1;
  bit member = 0;

  // Statistics
  longint unsigned blocks = 0;
  longint unsigned kinds[KIND_OTHER+1];
  longint unsigned headers = 0;
  longint unsigned last_markers = 0;
  logic [63:0] last_marker = '0;
  longint unsigned last_take = 0;
  longint unsigned longest_gap = 0;

  // Trace of taken blocks between two cycles, for debugging
  longint unsigned trace_from = 0;
  longint unsigned trace_to = 0;

  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  // Timing state
  bit have_take = 0;
  logic prev_valid = 0;
  logic prev_ready = 0;
  logic prev_rst_n = 1;
  logic [BLOCK_BITS-1:0] prev_block = '0;

  initial begin
    foreach (kinds[i]) kinds[i] = 0;
  end

  // Note one block taken by the serializer
  function automatic void take_block(block_bits_t block);
    logic [63:0] payload;
    block_kind_e kind;
    take_t item;
    int source;
    header_take_t header;
    payload = descramble(history, block[65:2]);
    item.block = {payload, block[1:0]};
    kind = block_kind(item.block);
    item.kind = kind;
    item.cycle = cycle;
    blocks++;
    kinds[kind]++;
    if (cycle >= trace_from && cycle < trace_to) begin
      $display("[%0d] lane %0d takes %s %016h (sync %b)", cycle, LANE, kind.name(), payload,
               block[1:0]);
    end
    if (keep_lane_takes) lane_takes[LANE].push_back(item);

    // Follow the lane state, as the receiver does
    if (kind == KIND_MARKER) begin
      last_marker = payload;
      if (payload[tgr_agg_pkg::MARKER_LAST_BIT]) begin
        member = 0;
        last_markers++;
        lane_last_markers[LANE]++;
      end else begin
        member = 1;
      end
    end

    // Note where each service block was taken
    if (kind == KIND_SERVICE) begin
      source = member ? int'(payload[tgr_agg_pkg::SERVICE_SOURCE_LSB+:2]) : LANE;
      header.payload = payload & ~(64'h3 << tgr_agg_pkg::SERVICE_SOURCE_LSB);
      header.cycle = cycle;
      service_takes[source].push_back(header);
    end

    // Note where each header was taken
    if (kind == KIND_HEADER) begin
      headers++;
      source = member ? int'(payload[51:50]) : LANE;
      header.payload = payload & ~(64'h3 << tgr_agg_pkg::HEADER_SOURCE_LSB);
      header.cycle = cycle;
      header_takes[source].push_back(header);
      headers_taken[source]++;
      if (cycle >= trace_from && cycle < trace_to) begin
        $display("[%0d] lane %0d header of source %0d, %0d waiting", cycle, LANE, source,
                 header_takes[source].size());
      end
    end
  endfunction

  // Sample the lane
  always @(posedge i_clk) begin
    if (!i_agg_rst_n) begin
      check(!i_lane_valid || prev_rst_n, $sformatf("lane %0d offers a block in the tgr_agg reset",
                                                   LANE));
      history = '1;
      member = 0;
      lane_last_markers[LANE] = 0;
      have_take = 0;
      lane_takes[LANE].delete();
    end else begin

      // Check block spacing and holding
      if (i_lane_valid && have_take) begin
        check(cycle - last_take >= tgr_agg_pkg::BLOCK_CYCLES, $sformatf(
              "lane %0d: block offered %0d cycles after the previous one", LANE, cycle - last_take));
      end
      if (prev_rst_n && prev_valid && !prev_ready) begin
        check(i_lane_valid && i_lane_block == prev_block, $sformatf(
              "lane %0d: block dropped or changed while stalled", LANE));
      end
      check(!(lane_must_be_off[LANE] && i_lane_valid && !(prev_valid && !prev_ready)), $sformatf(
            "lane %0d offers a block while off", LANE));
      if (i_lane_valid && i_lane_ready) begin
        if (have_take && cycle - last_take > longest_gap) longest_gap = cycle - last_take;
        take_block(i_lane_block);
        have_take = 1;
        last_take = cycle;
      end
    end
    prev_valid = i_lane_valid;
    prev_ready = i_lane_ready;
    prev_rst_n = i_agg_rst_n;
    prev_block = i_lane_block;
  end

endmodule
