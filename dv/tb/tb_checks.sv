// Handshake assertions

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

endmodule
