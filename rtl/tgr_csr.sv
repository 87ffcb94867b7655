// APB register file

module tgr_csr
  import tgr_pkg::*;
(
    input logic i_clk,
    input logic i_presetn,

    // APB4 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    // Configuration and counters
    output config_t      o_cfg,
    input  counter_inc_t i_inc,

    // Status
    input logic i_sync,
    input logic i_flist_error,
    input logic i_prbs_active,
    input logic i_raw_active,

    // Service frames
    output logic     o_svc_valid,
    output service_t o_svc,
    input  logic     i_svc_ready,
    input  logic     i_block_tick
);

  localparam int ADDR_W_APB = 12;
  localparam int NUM_COUNTERS = 10;
  localparam int COUNTER_W = 32;
  localparam int INDEX_W = $clog2(NUM_COUNTERS);
  localparam int NUM_CONFIGS = 9;
  localparam int SVC_DEPTH = 4;
  localparam int LANE_CTRL_W = 2;
  localparam int PERIOD_W = 16;
  localparam int CAL_DELAY_W = 9;
  localparam int FINE_CTRL_W = 2;
  localparam logic [31:0] ID_VALUE = 32'h5447_5231;

  // Register map
  localparam logic [ADDR_W_APB-1:0] A_ID = 12'h000;
  localparam logic [ADDR_W_APB-1:0] A_STATUS = 12'h004;
  localparam logic [ADDR_W_APB-1:0] A_LATENCY = 12'h008;
  localparam logic [ADDR_W_APB-1:0] A_WINDOW = 12'h00C;
  localparam logic [ADDR_W_APB-1:0] A_CAL_DELAY = 12'h010;
  localparam logic [ADDR_W_APB-1:0] A_CAL_TAG = 12'h014;
  localparam logic [ADDR_W_APB-1:0] A_LANE_CTRL = 12'h018;
  localparam logic [ADDR_W_APB-1:0] A_MON_PERIOD = 12'h01C;
  localparam logic [ADDR_W_APB-1:0] A_READBACK = 12'h020;
  localparam logic [ADDR_W_APB-1:0] A_COUNTER_CLEAR = 12'h024;
  localparam logic [ADDR_W_APB-1:0] A_FINE_CTRL = 12'h028;
  localparam logic [ADDR_W_APB-1:0] A_GATE_START = 12'h02C;
  localparam logic [ADDR_W_APB-1:0] A_GATE_LENGTH = 12'h030;
  localparam logic [ADDR_W_APB-1:0] A_COUNTERS = 12'h040;
  localparam logic [ADDR_W_APB-1:0] A_COUNTERS_LAST = 12'h064;
  localparam logic [ADDR_W_APB-1:0] A_GATED_HITS = 12'h068;

  // Counter order, as in the register map
  localparam int C_LOST_HITS = 0;
  localparam int C_LATE_HITS = 1;
  localparam int C_TRIG_LOST = 2;
  localparam int C_SKIPPED = 3;
  localparam int C_EVENTS = 4;
  localparam int C_CORRECTED = 5;
  localparam int C_UNCORRECTABLE = 6;
  localparam int C_LEAKED = 7;
  localparam int C_TRUNCATED = 8;
  localparam int C_SCRUBBED = 9;

  typedef struct packed {
    logic mapped;
    logic readable;
    logic [31:0] value;
  } read_t;

  // Programmed configuration
  logic         [              LAT_W-1:0] latency;
  logic         [              WIN_W-1:0] window;
  logic         [        CAL_DELAY_W-1:0] cal_delay;
  logic         [              TAG_W-1:0] cal_tag;
  logic         [        LANE_CTRL_W-1:0] lane_ctrl;
  logic         [           PERIOD_W-1:0] mon_period;
  logic         [        FINE_CTRL_W-1:0] fine_ctrl;
  logic         [             TIME_W-1:0] gate_start;
  logic         [             GATE_W-1:0] gate_length;
  logic         [        NUM_CONFIGS-1:0] mismatch;

  // Counters and status
  logic         [          COUNTER_W-1:0] counter_r     [NUM_COUNTERS];
  logic         [          COUNTER_W-1:0] increment     [NUM_COUNTERS];
  logic         [          COUNTER_W-1:0] gated_hits_r;
  counter_inc_t                           inc_r;
  logic                                   flist_err_r;
  logic         [                   31:0] status;

  // Access decode
  logic                                   access;
  logic                                   write;
  logic                                   full_strobe;
  read_t                                  apb_read;
  read_t                                  rb_read;
  logic                                   range_ok;
  logic                                   write_error;
  logic                                   write_ok;
  logic                                   clear;
  logic                                   rb_push;
  logic                                   setup;
  logic                                   read_mapped_r;
  logic         [                   31:0] read_value_r;
  logic                                   write_error_r;
  logic                                   readback_r;

  // Service queue and monitor
  logic                                   svc_push;
  service_t                               svc_data;
  logic                                   svc_full;
  logic         [$clog2(SVC_DEPTH+1)-1:0] svc_count;
  logic         [           PERIOD_W-1:0] mon_blocks_r;
  logic                                   mon_pending_r;
  logic                                   mon_due;
  logic         [            INDEX_W-1:0] mon_index_r;
  logic                                   mon_push;
  logic                                   mon_done;

  // Read one register by address
  function automatic read_t read_reg(logic [ADDR_W_APB-1:0] addr);
    read_t result;
    result = '{mapped: 1'b1, readable: 1'b1, value: 32'd0};
    unique case (addr)
      A_ID: result.value = ID_VALUE;
      A_STATUS: result.value = status;
      A_LATENCY: result.value = 32'(latency);
      A_WINDOW: result.value = 32'(window);
      A_CAL_DELAY: result.value = 32'(cal_delay);
      A_CAL_TAG: result.value = 32'(cal_tag);
      A_LANE_CTRL: result.value = 32'(lane_ctrl);
      A_MON_PERIOD: result.value = 32'(mon_period);
      A_FINE_CTRL: result.value = 32'(fine_ctrl);
      A_GATE_START: result.value = 32'(gate_start);
      A_GATE_LENGTH: result.value = 32'(gate_length);
      A_GATED_HITS: result.value = gated_hits_r;
      A_READBACK, A_COUNTER_CLEAR: result.readable = 1'b0;
      default: begin
        if (addr >= A_COUNTERS && addr <= A_COUNTERS_LAST && addr[1:0] == 2'b00) begin
          result.value = counter_r[INDEX_W'((addr-A_COUNTERS)>>2)];
        end else begin
          result.mapped   = 1'b0;
          result.readable = 1'b0;
        end
      end
    endcase
    return result;
  endfunction

  // Decode the access phase
  assign access = i_psel && i_penable && i_presetn;
  assign write = access && i_pwrite;
  assign full_strobe = (i_pstrb == 4'b1111);
  assign status = {28'd0, i_raw_active, i_prbs_active, flist_err_r, i_sync};

  // Read the addressed register and the readback target
  always_comb begin
    apb_read = read_reg(i_paddr);
    rb_read  = read_reg(i_pwdata[ADDR_W_APB-1:0]);
  end

  // Check the written value against its range
  always_comb begin
    range_ok = 1'b0;
    unique case (i_paddr)
      A_LATENCY: range_ok = (i_pwdata >= 32'(LAT_MIN)) && (i_pwdata <= 32'(LAT_MAX));
      A_WINDOW: range_ok = (i_pwdata >= 32'd1) && (i_pwdata <= 32'(WIN_MAX));
      A_CAL_DELAY: range_ok = (i_pwdata >= 32'd1) && (i_pwdata <= 32'd511);
      A_CAL_TAG: range_ok = (i_pwdata < 32'(1 << TAG_W));
      A_LANE_CTRL: range_ok = (i_pwdata[31:LANE_CTRL_W] == '0);
      A_MON_PERIOD: range_ok = (i_pwdata >= 32'd32) && (i_pwdata <= 32'd65535);
      A_FINE_CTRL: range_ok = (i_pwdata[31:FINE_CTRL_W] == '0);
      A_GATE_START: range_ok = (i_pwdata <= 32'(GATE_START_MAX));
      A_GATE_LENGTH:
      range_ok = (i_pwdata >= 32'(GATE_LENGTH_MIN)) && (i_pwdata <= 32'(GATE_LENGTH_MAX));
      A_COUNTER_CLEAR: range_ok = (i_pwdata == 32'd1);
      A_READBACK: range_ok = rb_read.readable && (i_pwdata[31:ADDR_W_APB] == '0);
      default: range_ok = 1'b0;
    endcase
  end

  // Decode in the setup phase
  // The address, data and strobes are stable from the setup phase on, so the
  // read value and the error are registered there to keep the ports apart.
  // The registers load even in reset, so that a setup phase in the last reset
  // cycle serves an access in the first cycle after it. Only the queue room
  // is checked in the access phase, because a monitor frame may fill the
  // queue in between.
  assign setup = i_psel && !i_penable;

  always_ff @(posedge i_clk) begin
    if (setup) begin
      read_mapped_r <= apb_read.mapped;
      read_value_r  <= apb_read.value;
      write_error_r <= !apb_read.mapped || !full_strobe || !range_ok;
      readback_r    <= i_paddr == A_READBACK;
    end
  end

  assign write_error = write_error_r || (readback_r && svc_full);
  assign write_ok = write && !write_error;
  assign clear = write_ok && (i_paddr == A_COUNTER_CLEAR);
  assign rb_push = write_ok && (i_paddr == A_READBACK);

  // Answer the transfer
  assign o_pready = i_presetn;
  assign o_pslverr = access && (i_pwrite ? write_error : !read_mapped_r);
  assign o_prdata = (access && !i_pwrite) ? read_value_r : 32'd0;

  // Hold the configuration in voted copies
  tgr_tmr_reg #(
      .WIDTH      (LAT_W),
      .RESET_VALUE(LAT_W'(LAT_RESET))
  ) u_latency (
      .i_clk       (i_clk),
      .i_rst_n     (i_presetn),
      .i_load      (write_ok && (i_paddr == A_LATENCY)),
      .i_load_value(i_pwdata[LAT_W-1:0]),
      .o_value     (latency),
      .o_mismatch  (mismatch[0])
  );

  tgr_tmr_reg #(
      .WIDTH      (WIN_W),
      .RESET_VALUE(WIN_W'(WIN_RESET))
  ) u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_presetn),
      .i_load      (write_ok && (i_paddr == A_WINDOW)),
      .i_load_value(i_pwdata[WIN_W-1:0]),
      .o_value     (window),
      .o_mismatch  (mismatch[1])
  );

  tgr_tmr_reg #(
      .WIDTH      (CAL_DELAY_W),
      .RESET_VALUE(CAL_DELAY_W'(100))
  ) u_cal_delay (
      .i_clk       (i_clk),
      .i_rst_n     (i_presetn),
      .i_load      (write_ok && (i_paddr == A_CAL_DELAY)),
      .i_load_value(i_pwdata[CAL_DELAY_W-1:0]),
      .o_value     (cal_delay),
      .o_mismatch  (mismatch[2])
  );

  tgr_tmr_reg #(
      .WIDTH      (TAG_W),
      .RESET_VALUE('0)
  ) u_cal_tag (
      .i_clk       (i_clk),
      .i_rst_n     (i_presetn),
      .i_load      (write_ok && (i_paddr == A_CAL_TAG)),
      .i_load_value(i_pwdata[TAG_W-1:0]),
      .o_value     (cal_tag),
      .o_mismatch  (mismatch[3])
  );

  tgr_tmr_reg #(
      .WIDTH      (LANE_CTRL_W),
      .RESET_VALUE('0)
  ) u_lane_ctrl (
      .i_clk       (i_clk),
      .i_rst_n     (i_presetn),
      .i_load      (write_ok && (i_paddr == A_LANE_CTRL)),
      .i_load_value(i_pwdata[LANE_CTRL_W-1:0]),
      .o_value     (lane_ctrl),
      .o_mismatch  (mismatch[4])
  );

  tgr_tmr_reg #(
      .WIDTH      (PERIOD_W),
      .RESET_VALUE(PERIOD_W'(1024))
  ) u_mon_period (
      .i_clk       (i_clk),
      .i_rst_n     (i_presetn),
      .i_load      (write_ok && (i_paddr == A_MON_PERIOD)),
      .i_load_value(i_pwdata[PERIOD_W-1:0]),
      .o_value     (mon_period),
      .o_mismatch  (mismatch[5])
  );

  tgr_tmr_reg #(
      .WIDTH      (FINE_CTRL_W),
      .RESET_VALUE('0)
  ) u_fine_ctrl (
      .i_clk       (i_clk),
      .i_rst_n     (i_presetn),
      .i_load      (write_ok && (i_paddr == A_FINE_CTRL)),
      .i_load_value(i_pwdata[FINE_CTRL_W-1:0]),
      .o_value     (fine_ctrl),
      .o_mismatch  (mismatch[6])
  );

  tgr_tmr_reg #(
      .WIDTH      (TIME_W),
      .RESET_VALUE('0)
  ) u_gate_start (
      .i_clk       (i_clk),
      .i_rst_n     (i_presetn),
      .i_load      (write_ok && (i_paddr == A_GATE_START)),
      .i_load_value(i_pwdata[TIME_W-1:0]),
      .o_value     (gate_start),
      .o_mismatch  (mismatch[7])
  );

  tgr_tmr_reg #(
      .WIDTH      (GATE_W),
      .RESET_VALUE(GATE_W'(GATE_LENGTH_RESET))
  ) u_gate_length (
      .i_clk       (i_clk),
      .i_rst_n     (i_presetn),
      .i_load      (write_ok && (i_paddr == A_GATE_LENGTH)),
      .i_load_value(i_pwdata[GATE_W-1:0]),
      .o_value     (gate_length),
      .o_mismatch  (mismatch[8])
  );

  assign o_cfg = '{
          latency: latency,
          window: window,
          cal_delay: cal_delay,
          cal_tag: cal_tag,
          prbs: lane_ctrl[0],
          monitor: lane_ctrl[1],
          monitor_period: mon_period,
          fine: '{
              send: fine_ctrl[0],
              gate: fine_ctrl[1],
              start: gate_start,
              length: gate_length
          }
      };

  // Register the increments
  // The increments are summed in tgr_top from combinational unit outputs, so
  // they are taken into a register here before the counter adders. A clear
  // drops the registered increment too, so that it still wins over the
  // increments of its own cycle.
  always_ff @(posedge i_clk) begin
    if (!i_presetn || clear) begin
      inc_r <= '0;
    end else begin
      inc_r <= i_inc;
    end
  end

  // Collect counter increments
  always_comb begin
    logic [3:0] repaired;
    repaired = 4'(inc_r.scrub);
    for (int config_index = 0; config_index < NUM_CONFIGS; config_index++) begin
      repaired = repaired + 4'(mismatch[config_index]);
    end
    increment[C_LOST_HITS]     = COUNTER_W'(inc_r.lost_hits);
    increment[C_LATE_HITS]     = COUNTER_W'(inc_r.late_hits);
    increment[C_TRIG_LOST]     = COUNTER_W'(inc_r.trig_lost);
    increment[C_SKIPPED]       = COUNTER_W'(inc_r.skipped);
    increment[C_EVENTS]        = COUNTER_W'(inc_r.event_sent);
    increment[C_CORRECTED]     = COUNTER_W'(inc_r.corrected);
    increment[C_UNCORRECTABLE] = COUNTER_W'(inc_r.uncorrectable);
    increment[C_LEAKED]        = COUNTER_W'(inc_r.leaked);
    increment[C_TRUNCATED]     = COUNTER_W'(inc_r.truncated);
    increment[C_SCRUBBED]      = COUNTER_W'(repaired);
  end

  // Count with saturation, clear first
  always_ff @(posedge i_clk) begin
    if (!i_presetn || clear) begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        counter_r[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        logic [COUNTER_W:0] sum;
        sum = {1'b0, counter_r[index]} + {1'b0, increment[index]};
        counter_r[index] <= sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
      end
    end
  end

  // Count gated hits apart from the monitored counters
  always_ff @(posedge i_clk) begin
    if (!i_presetn || clear) begin
      gated_hits_r <= '0;
    end else begin
      logic [COUNTER_W:0] sum;
      sum = {1'b0, gated_hits_r} + (COUNTER_W + 1)'(inc_r.gated);
      gated_hits_r <= sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
    end
  end

  // Hold the free-list error until cleared
  // The register file never sees the core reset, so the flag is cleared by a
  // counter clear and by its own reset instead.
  always_ff @(posedge i_clk) begin
    if (!i_presetn || clear) begin
      flist_err_r <= 1'b0;
    end else if (i_flist_error) begin
      flist_err_r <= 1'b1;
    end
  end

  // Count blocks between monitor frames
  assign mon_due = lane_ctrl[1] && i_block_tick && ({1'b0, mon_blocks_r} + 1'b1 >= {1'b0, mon_period});

  always_ff @(posedge i_clk) begin
    if (!i_presetn || !lane_ctrl[1]) begin
      mon_blocks_r <= '0;
    end else if (i_block_tick) begin
      mon_blocks_r <= mon_due ? '0 : mon_blocks_r + 1'b1;
    end
  end

  // Queue a monitor frame when the readback leaves the slot free
  // A monitor frame that finds the queue full is skipped, and the next frame
  // moves on to the following counter.
  assign mon_push = mon_pending_r && !rb_push && !svc_full;
  assign mon_done = mon_pending_r && !rb_push;

  always_ff @(posedge i_clk) begin
    if (!i_presetn) begin
      mon_pending_r <= 1'b0;
      mon_index_r   <= '0;
    end else begin
      if (mon_due) begin
        mon_pending_r <= 1'b1;
      end else if (mon_done) begin
        mon_pending_r <= 1'b0;
      end
      if (mon_done) begin
        mon_index_r <= (mon_index_r == INDEX_W'(NUM_COUNTERS - 1)) ? '0 : mon_index_r + 1'b1;
      end
    end
  end

  // Queue service frames
  assign svc_push = rb_push || mon_push;

  always_comb begin
    if (rb_push) begin
      svc_data = '{
          kind: SVC_READBACK,
          addr: 16'(i_pwdata[ADDR_W_APB-1:0]),
          value: rb_read.value
      };
    end else begin
      svc_data = '{
          kind: SVC_MONITOR,
          addr: 16'(A_COUNTERS) + 16'({mon_index_r, 2'b00}),
          value: counter_r[mon_index_r]
      };
    end
  end

  tgr_fifo #(
      .WIDTH($bits(service_t)),
      .DEPTH(SVC_DEPTH)
  ) u_svc_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_presetn),
      .i_push     (svc_push),
      .i_push_data(svc_data),
      .o_full     (svc_full),
      .o_pop_valid(o_svc_valid),
      .o_pop_data (o_svc),
      .i_pop      (o_svc_valid && i_svc_ready),
      .o_count    (svc_count)
  );

  // Mark inputs the register file ignores
  /* verilator lint_off UNUSEDSIGNAL */
  // Protection attributes are accepted and not checked, and the queue count
  // is not needed beside the full flag.
  logic unused;
  assign unused = ^{i_pprot, svc_count, apb_read.readable, rb_read.mapped};
  /* verilator lint_on UNUSEDSIGNAL */

  // Assertions
`ifndef SYNTHESIS
  a_pready_reset :
  assert property (@(posedge i_clk) !i_presetn |-> !o_pready)
  else $error("tgr_csr: ready during reset");

  a_error_in_access :
  assert property (@(posedge i_clk) disable iff (!i_presetn) o_pslverr |-> i_psel && i_penable)
  else $error("tgr_csr: error outside an access phase");

  a_svc_hold :
  assert property (@(posedge i_clk) disable iff (!i_presetn)
                   o_svc_valid && !i_svc_ready |=> o_svc_valid && $stable(
      o_svc
  ))
  else $error("tgr_csr: service frame changed while stalled");

  a_svc_room :
  assert property (@(posedge i_clk) disable iff (!i_presetn) svc_push |-> !svc_full)
  else $error("tgr_csr: service frame pushed into a full queue");

  a_mon_index :
  assert property (@(posedge i_clk) disable iff (!i_presetn) 32'(mon_index_r) < NUM_COUNTERS)
  else $error("tgr_csr: monitor index out of range");

  a_gate_length :
  assert property (@(posedge i_clk) disable iff (!i_presetn)
      (gate_length >= GATE_W'(GATE_LENGTH_MIN)) && (gate_length <= GATE_W'(GATE_LENGTH_MAX)))
  else $error("tgr_csr: GATE_LENGTH out of range");

  a_gated_clear :
  assert property (@(posedge i_clk) disable iff (!i_presetn) clear |=> gated_hits_r == '0)
  else $error("tgr_csr: GATED_HITS not cleared");

  a_gated_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_presetn) !clear |=> gated_hits_r >= $past(
      gated_hits_r
  ))
  else $error("tgr_csr: GATED_HITS wrapped");

  a_one_good_write :
  assert property (@(posedge i_clk) disable iff (!i_presetn) write_ok |-> !o_pslverr)
  else $error("tgr_csr: good write answered with an error");
`endif

endmodule
