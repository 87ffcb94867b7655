// Chip testbench of tgr_quad

// Keep tasks out of line with no_inline_task to stop the initial block from
// growing into one C++ function that a single compiler process must build.
// The IMPURE warning on their use of testbench signals is waived.
/* verilator lint_off IMPURE */

module tb_quad;

  import tgr_pkg::*;
  import tb_pkg::*;
  import tb_model_pkg::*;
  import tb_scoreboard_pkg::*;
  import tb_quad_pkg::*;

  // Clock and resets
  logic clk = 0;
  logic [INSTANCES-1:0] rst_n = '0;
  logic agg_rst_n = 0;
  logic presetn = 0;

  always #1 clk = ~clk;

  // Chip ports
  logic [NUM_PORTS-1:0] cg_valid[INSTANCES];
  logic [NUM_PORTS-1:0] cg_ready[INSTANCES];
  rec_t cg_record[INSTANCES][NUM_PORTS];
  logic fc_strobe;
  logic [2:0] fc_cmd;
  logic [TAG_W-1:0] fc_tag;
  logic [BCID_W-1:0] strobe_bcid;
  logic psel;
  logic penable;
  logic pwrite;
  logic [QUAD_ADDR_BITS-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic [LANES-1:0] lane_valid;
  logic [BLOCK_BITS-1:0] lane_block[LANES];
  logic [LANES-1:0] lane_ready;

  tgr_quad u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_agg_rst_n (agg_rst_n),
      .i_presetn   (presetn),
      .i_cg_valid  (cg_valid),
      .o_cg_ready  (cg_ready),
      .i_cg_record (cg_record),
      .i_fc_strobe (fc_strobe),
      .i_fc_cmd    (fc_cmd),
      .i_fc_tag    (fc_tag),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pprot     (pprot),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_lane_valid(lane_valid),
      .o_lane_block(lane_block),
      .i_lane_ready(lane_ready)
  );

  tb_fast_cmd u_fast_cmd (
      .i_clk        (clk),
      .o_strobe     (fc_strobe),
      .o_cmd        (fc_cmd),
      .o_tag        (fc_tag),
      .o_strobe_bcid(strobe_bcid)
  );

  tb_quad_apb u_apb (
      .i_clk    (clk),
      .i_presetn(presetn),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  // Matrices and model feeds, one per instance
  for (genvar k = 0; k < INSTANCES; k++) begin : g_instance
    tb_matrix u_matrix (
        .i_clk        (clk),
        .i_strobe     (fc_strobe),
        .i_cmd        (fc_cmd),
        .i_strobe_bcid(strobe_bcid),
        .i_ready      (cg_ready[k]),
        .o_valid      (cg_valid[k]),
        .o_record     (cg_record[k])
    );

    tb_quad_monitor #(
        .INDEX(k)
    ) u_monitor (
        .i_clk      (clk),
        .i_rst_n    (rst_n[k]),
        .i_presetn  (presetn),
        .i_cg_valid (cg_valid[k]),
        .o_cg_ready (cg_ready[k]),
        .i_cg_record(cg_record[k]),
        .i_fc_strobe(fc_strobe),
        .i_fc_cmd   (fc_cmd),
        .i_fc_tag   (fc_tag),
        .i_psel     (psel),
        .i_penable  (penable),
        .i_pwrite   (pwrite),
        .i_paddr    (paddr),
        .i_pwdata   (pwdata),
        .i_pstrb    (pstrb),
        .o_pready   (pready),
        .o_prdata   (prdata),
        .o_pslverr  (pslverr)
    );
  end

  // Serializers and block monitors, one per lane
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    tb_quad_lane #(
        .LANE(l)
    ) u_lane (
        .i_clk       (clk),
        .i_agg_rst_n (agg_rst_n),
        .i_lane_valid(lane_valid[l]),
        .i_lane_block(lane_block[l]),
        .i_lane_ready(lane_ready[l])
    );
  end

  // Port dumps, written only with +port_dump
  for (genvar k = 0; k < INSTANCES; k++) begin : g_dump
    tb_cg_dump #(
        .NAME ("cg"),
        .INDEX(k)
    ) u_cg_dump (
        .i_clk      (clk),
        .i_cg_valid (cg_valid[k]),
        .i_cg_ready (cg_ready[k]),
        .i_cg_record(cg_record[k]),
        .i_fc_strobe(fc_strobe),
        .i_fc_cmd   (fc_cmd),
        .i_fc_tag   (fc_tag)
    );

    tb_lane_dump #(
        .NAME ("instance"),
        .INDEX(k)
    ) u_instance_dump (
        .i_clk       (clk),
        .i_lane_valid(probe_valid[k]),
        .i_lane_block(probe_block[k]),
        .i_lane_ready(probe_ready[k]),
        .i_lane_raw  (probe_raw[k])
    );
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_dump
    tb_lane_dump #(
        .NAME ("lane"),
        .INDEX(l)
    ) u_lane_dump (
        .i_clk       (clk),
        .i_lane_valid(lane_valid[l]),
        .i_lane_block(lane_block[l]),
        .i_lane_ready(lane_ready[l]),
        .i_lane_raw  (1'b0)
    );
  end

`include "tb_quad_rx.svh"
`include "tb_quad_reference.svh"
`include "tb_quad_checks.svh"
`include "tb_quad_tasks.svh"
`include "tb_quad_tests.svh"
`include "tb_quad_mixed.svh"
`include "tb_quad_cut.svh"
`include "tb_quad_svc.svh"
`include "tb_quad_svc_indep.svh"
`include "tb_quad_enter.svh"

  // Pick the defaults of each test
  function automatic void set_defaults(string name);
    case (name)
      "quad_independent": begin
        hits_mean = 4;
        drain = 8;
        trig_spacing = 12;
        stall_percent = 15;
        crossings = 3000;
      end
      "quad_bonded_n1", "quad_bonded_n2", "quad_bonded_n4": begin
        hits_mean = 4;
        drain = 16;
        trig_spacing = 12;
        stall_percent = 20;
        crossings = 3000;
      end
      "quad_load_n1", "quad_load_n1_gate": hits_mean = 2;
      "quad_load_n2", "quad_load_n2_gate": hits_mean = 6;
      "quad_load_n4", "quad_load_n4_gate": hits_mean = 12;
      "quad_mode_changes", "quad_held_reset", "quad_prbs_hold", "quad_agg_reset",
          "quad_instance_reset", "quad_stall": begin
        hits_mean = 3;
        drain = 8;
        trig_spacing = 15;
      end
      "quad_stage_reset_raw": drain = 8;
      "quad_svc_recovery_indep": begin
        hits_mean = 2;
        drain = 8;
      end
      "quad_mixed": begin
        trig_spacing = 20;
        stall_percent = 10;
        crossings = 20000;
        empty_hitmap_percent = 2;
      end
      default: ;
    endcase
    if (name.substr(0, 8) == "quad_load") begin
      drain = 64;
      trig_spacing = 20;
      crossings = 20000;
    end
    if (name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_gate") begin
      fine_settings = '{
          send: 1'b1,
          gate: 1'b1,
          start: TIME_W'(LOAD_GATE_START),
          length: GATE_W'(LOAD_GATE_LENGTH)
      };
    end
  endfunction

  initial begin
    void'($value$plusargs("test=%s", test_name));
    set_defaults(test_name);
    read_plusargs();
    make_models();
    agg_model = new();
    u_rx.reseed(seed);
    info($sformatf(
         "seed %0d, hits %.1f, drain %0d, trigger spacing %0d, stall %0d %%",
         seed,
         hits_mean,
         drain,
         trig_spacing,
         stall_percent
         ));
    case (test_name)
      "quad_independent": test_independent();
      "quad_bonded_n1": test_bonded(1);
      "quad_bonded_n2": test_bonded(2);
      "quad_bonded_n4": test_bonded(4);
      "quad_load_n1": test_load(1);
      "quad_load_n2": test_load(2);
      "quad_load_n4": test_load(4);
      "quad_load_n1_gate": test_load(1);
      "quad_load_n2_gate": test_load(2);
      "quad_load_n4_gate": test_load(4);
      "quad_latency": test_latency();
      "quad_raw_latency": test_raw_latency();
      "quad_mode_changes": test_mode_changes();
      "quad_held_reset": test_held_reset();
      "quad_prbs_hold": test_prbs_hold();
      "quad_agg_reset": test_agg_reset();
      "quad_instance_reset": test_instance_reset();
      "quad_stall": test_stall();
      "quad_regs": test_regs();
      "quad_mixed": test_mixed();
      "quad_cut_header": test_cut_header();
      "quad_cut_held": test_cut_held();
      "quad_cut_enter": test_cut_enter();
      "quad_cut_agg_reset": test_cut_agg_reset();
      "quad_stage_reset_raw": test_stage_reset_raw();
      "quad_svc_reset": test_svc_reset();
      "quad_svc_recovery": test_svc_recovery();
      "quad_svc_standalone": test_svc_standalone();
      "quad_svc_recovery_indep": test_svc_recovery_indep();
      "quad_enter_stalled_lane": test_enter_stalled_lane();
      default: check(0, $sformatf("unknown test %s", test_name));
    endcase
    end_test();
  end

endmodule
/* verilator lint_on IMPURE */
