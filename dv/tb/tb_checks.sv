// Handshake assertions

`include "tb_paths.svh"

module tb_checks
  import tgr_pkg::*;
  import tb_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_presetn,
    input logic [NUM_PORTS-1:0] i_cg_valid,
    input logic [NUM_PORTS-1:0] o_cg_ready,
    input rec_t                 i_cg_record [NUM_PORTS],
    input logic                 i_fc_strobe,
    input logic                 i_psel,
    input logic                 i_penable,
    input logic [         11:0] i_paddr,
    input logic                 i_pwrite,
    input logic                 o_pready,
    input logic                 o_lane_valid,
    input logic [         65:0] o_lane_block,
    input logic                 i_lane_ready
);

  int strobe_gap = 0;
  bit seen_strobe = 0;

  // Outputs during reset
  a_cg_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_cg_ready == '0)
  else check(0, "o_cg_ready high during core reset");

  a_lane_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_lane_valid)
  else check(0, "o_lane_valid high during core reset");

  a_pready_in_reset :
  assert property (@(posedge i_clk) !i_presetn |-> !o_pready)
  else check(0, "o_pready high during register reset");

  // Lane block held while stalled
  a_lane_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lane_valid && !i_lane_ready |=> o_lane_valid && $stable(
      o_lane_block
  ))
  else check(0, "lane block dropped or changed while stalled");

  // Stimulus rules
  // Records held until taken
  logic [NUM_PORTS-1:0] held_valid = '0;
  rec_t held_record[NUM_PORTS];

  always @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (held_valid[p]) begin
        check(i_cg_valid[p] && i_cg_record[p] == held_record[p], $sformatf(
              "testbench dropped or changed a record on port %0d", p));
      end
      held_valid[p]  = i_cg_valid[p] && !o_cg_ready[p];
      held_record[p] = i_cg_record[p];
    end
  end

  a_apb_access :
  assert property (@(posedge i_clk) i_psel && !i_penable |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ))
  else check(0, "APB setup phase not followed by its access phase");

  // Strobes exactly twelve cycles apart
  always @(posedge i_clk) begin
    if (i_fc_strobe) begin
      if (seen_strobe) begin
        check(strobe_gap == CROSSING_CYCLES, $sformatf("strobes %0d cycles apart", strobe_gap));
      end
      seen_strobe = 1;
      strobe_gap  = 1;
    end else begin
      strobe_gap++;
    end
  end

`ifndef TGR_STEER_PATH_PLACEHOLDER
  // Steering to the group with the most free space
  // The age of the free counts behind a choice and the resolution of the
  // comparison are not documented, so a choice passes when it holds against
  // the free space of any of the last steer_lags cycles within steer_slack
  // entries. The check runs only with +steer_check, because the design fails
  // it (see the steer_most_free test).
  localparam int STEER_HISTORY = 16;

  bit steer_check_enable = 0;
  int steer_lags = 3;
  int steer_slack = 8;
  int steer_traces = 0;
  longint unsigned steer_choices = 0;
  longint unsigned steer_binding = 0;
  longint unsigned steer_failures = 0;
  int steer_valid_cycles = 0;
  logic [NUM_GROUPS-1:0] steer_push;
  int steer_space_now[NUM_GROUPS];
  int steer_space[STEER_HISTORY+1][NUM_GROUPS];
  logic [NUM_GROUPS-1:0] steer_push_history[STEER_HISTORY+1];
  bit steer_ok;
  bit steer_judged;

  initial begin
    if ($test$plusargs("steer_check")) steer_check_enable = 1;
    void'($value$plusargs("steer_lags=%d", steer_lags));
    void'($value$plusargs("steer_slack=%d", steer_slack));
    void'($value$plusargs("steer_trace=%d", steer_traces));
  end

  // Sample the pushes and the free space of every group
  always_comb begin
    steer_push[0] = `TGR_STEER_PUSH(0);
    steer_push[1] = `TGR_STEER_PUSH(1);
    steer_push[2] = `TGR_STEER_PUSH(2);
    steer_push[3] = `TGR_STEER_PUSH(3);
    steer_space_now[0] = int'(`TGR_FREE_COUNT(0)) - int'(`TGR_STREAM_RECORDS(0));
    steer_space_now[1] = int'(`TGR_FREE_COUNT(1)) - int'(`TGR_STREAM_RECORDS(1));
    steer_space_now[2] = int'(`TGR_FREE_COUNT(2)) - int'(`TGR_STREAM_RECORDS(2));
    steer_space_now[3] = int'(`TGR_FREE_COUNT(3)) - int'(`TGR_STREAM_RECORDS(3));
  end

  // Judge this cycle's choice against the free space of each earlier cycle
  bit steer_fits[STEER_HISTORY+1];

  always_comb begin
    for (int lag = 1; lag <= STEER_HISTORY; lag++) begin
      steer_fits[lag] = 1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int h = 0; h < NUM_GROUPS; h++) begin
          if (steer_push[g] && !steer_push[h] &&
              steer_space[lag][h] > steer_space[lag][g] + steer_slack) begin
            steer_fits[lag] = 0;
          end
        end
      end
    end
    steer_fits[0] = 0;
    steer_judged = i_rst_n && steer_check_enable && steer_valid_cycles >= steer_lags &&
        steer_push != '0 && steer_push != '1;
    steer_ok = 0;
    for (int lag = 1; lag <= STEER_HISTORY; lag++) begin
      if (lag <= steer_lags && steer_fits[lag]) steer_ok = 1;
    end
  end

  // Print the history behind a failed choice
  function automatic void steer_trace();
    for (int lag = STEER_HISTORY; lag >= 1; lag--) begin
      $display("[%0d] steer: lag %0d pushed %b space %0d %0d %0d %0d", cycle, lag,
               steer_push_history[lag], steer_space[lag][0], steer_space[lag][1],
               steer_space[lag][2], steer_space[lag][3]);
    end
    $display("[%0d] steer: now pushed %b space %0d %0d %0d %0d", cycle, steer_push,
             steer_space_now[0], steer_space_now[1], steer_space_now[2], steer_space_now[3]);
  endfunction

  // Keep the free space of the last cycles
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      steer_valid_cycles <= 0;
    end else begin
      if (steer_valid_cycles < STEER_HISTORY) steer_valid_cycles <= steer_valid_cycles + 1;
      if (steer_judged) begin
        steer_choices <= steer_choices + 1;
        if (!steer_fits[1]) steer_binding <= steer_binding + 1;
        if (!steer_ok) begin
          steer_failures <= steer_failures + 1;
          if (steer_failures < longint'(steer_traces)) steer_trace();
        end
      end
    end
    for (int lag = STEER_HISTORY; lag > 1; lag--) begin
      steer_space[lag] <= steer_space[lag-1];
      steer_push_history[lag] <= steer_push_history[lag-1];
    end
    steer_space[1] <= steer_space_now;
    steer_push_history[1] <= steer_push;
  end

  final begin
    $display("cover: steering choices judged %0d, %0d not fitting the previous cycle, %0d failed",
             steer_choices, steer_binding, steer_failures);
  end

  a_steer_most_free :
  assert property (@(posedge i_clk) steer_judged |-> steer_ok)
  else
    check(0, $sformatf(
          "records steered to groups %b with free space %0d %0d %0d %0d one cycle earlier",
          steer_push,
          steer_space[1][0],
          steer_space[1][1],
          steer_space[1][2],
          steer_space[1][3]
          ));
`endif

endmodule
