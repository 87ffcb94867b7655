// tgr_agg register file

module tgr_agg_csr
  import tgr_agg_pkg::*;
(
    input logic i_clk,
    input logic i_presetn,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [AGG_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [          31:0] o_prdata,
    output logic                  o_pslverr,

    // Configuration, status and counters
    output agg_config_t o_config,
    input  agg_status_t i_status,
    input  agg_inc_t    i_inc
);

  localparam int NUM_COUNTERS = 2 * NUM_SOURCES + 3;
  localparam int INDEX_W = $clog2(NUM_COUNTERS);
  localparam int NUM_CONFIGS = 3;
  localparam int LANES_W = $bits(lanes_e);
  localparam int REPAIR_W = 3;

  // Counter order, as in the register map
  localparam int C_FRAMES = 0;
  localparam int C_PROTO_ERRORS = NUM_SOURCES;
  localparam int C_ABORTS = 2 * NUM_SOURCES;
  localparam int C_MARKER_ROUNDS = 2 * NUM_SOURCES + 1;
  localparam int C_SCRUBBED = 2 * NUM_SOURCES + 2;

  typedef struct packed {
    logic mapped;
    logic readable;
    logic [31:0] value;
  } read_t;

  // Programmed configuration
  logic [MODE_W-1:0] mode_bits;
  agg_mode_t mode;
  logic [AM_PERIOD_W-1:0] am_period;
  logic [SRC_LEVEL_W-1:0] start_level;
  logic [NUM_CONFIGS-1:0] mismatch;

  // Counters and status
  logic [COUNTER_W-1:0] counter_r[NUM_COUNTERS];
  logic [COUNTER_W-1:0] increment[NUM_COUNTERS];
  agg_inc_t inc_r;
  logic [31:0] status;

  // Access decode
  logic access;
  logic write;
  logic full_strobe;
  logic setup;
  read_t apb_read;
  logic range_ok;
  logic write_ok;
  logic clear;
  logic read_mapped_r;
  logic [31:0] read_value_r;
  logic write_error_r;

  // Lay out STATUS
  always_comb begin
    status = '0;
    status[STATUS_BONDED_BIT] = i_status.mode.bonded;
    status[STATUS_LANES_LSB+:LANES_W] = i_status.mode.lanes;
    status[STATUS_CHANGE_BIT] = i_status.change;
    status[STATUS_RAW_LSB+:NUM_SOURCES] = i_status.raw;
    status[STATUS_LANE_ON_LSB+:NUM_LANES] = i_status.lane_on;
    status[STATUS_PRBS_BIT] = i_status.mode.prbs;
  end

  // Read one register by address
  function automatic read_t read_reg(logic [AGG_ADDR_W-1:0] addr);
    read_t result;
    result = '{mapped: 1'b1, readable: 1'b1, value: 32'd0};
    unique case (addr)
      AGG_REG_ID: result.value = AGG_ID_VALUE;
      AGG_REG_STATUS: result.value = status;
      AGG_REG_MODE: result.value = 32'(mode_bits);
      AGG_REG_AM_PERIOD: result.value = 32'(am_period);
      AGG_REG_START_LEVEL: result.value = 32'(start_level);
      AGG_REG_COUNTER_CLEAR: result.readable = 1'b0;
      default: begin
        if (addr >= AGG_REG_FRAMES0 && addr <= AGG_REG_SCRUBBED && addr[1:0] == 2'b00) begin
          result.value = counter_r[INDEX_W'((addr-AGG_REG_FRAMES0)>>2)];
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

  assign apb_read = read_reg(i_paddr);

  // Check the written value against its range
  always_comb begin
    range_ok = 1'b0;
    unique case (i_paddr)
      AGG_REG_MODE: begin
        range_ok = (i_pwdata[31:MODE_W] == '0) &&
            (i_pwdata[MODE_LANES_LSB+:LANES_W] <= LANES_W'(LANES_4)) &&
            (!i_pwdata[MODE_PRBS_BIT] || i_pwdata[MODE_BONDED_BIT]);
      end
      AGG_REG_AM_PERIOD: begin
        range_ok = (i_pwdata >= 32'(AM_PERIOD_MIN)) && (i_pwdata <= 32'(AM_PERIOD_MAX));
      end
      AGG_REG_START_LEVEL: begin
        range_ok = (i_pwdata >= 32'(START_LEVEL_MIN)) && (i_pwdata <= 32'(START_LEVEL_MAX));
      end
      AGG_REG_COUNTER_CLEAR: range_ok = (i_pwdata == 32'd1);
      default: range_ok = 1'b0;
    endcase
  end

  // Decode in the setup phase
  // The read value and the write error are registered in the setup phase,
  // when address, data and strobes are already stable, so that no port path
  // runs through the decode. They load in reset too, so that a setup phase in
  // the last reset cycle serves the access in the first cycle after it.
  assign setup = i_psel && !i_penable;

  always_ff @(posedge i_clk) begin
    if (setup) begin
      read_mapped_r <= apb_read.mapped;
      read_value_r  <= apb_read.value;
      write_error_r <= !apb_read.mapped || !full_strobe || !range_ok;
    end
  end

  assign write_ok = write && !write_error_r;
  assign clear = write_ok && (i_paddr == AGG_REG_COUNTER_CLEAR);

  // Answer the transfer
  assign o_pready = i_presetn;
  assign o_pslverr = access && (i_pwrite ? write_error_r : !read_mapped_r);
  assign o_prdata = (access && !i_pwrite) ? read_value_r : 32'd0;

  // Hold the configuration in voted copies
  tgr_tmr_reg #(
      .WIDTH      (MODE_W),
      .RESET_VALUE('0)
  ) u_mode (
      .i_clk       (i_clk),
      .i_rst_n     (i_presetn),
      .i_load      (write_ok && (i_paddr == AGG_REG_MODE)),
      .i_load_value(i_pwdata[MODE_W-1:0]),
      .o_value     (mode_bits),
      .o_mismatch  (mismatch[0])
  );

  tgr_tmr_reg #(
      .WIDTH      (AM_PERIOD_W),
      .RESET_VALUE(AM_PERIOD_W'(AM_PERIOD_RESET))
  ) u_am_period (
      .i_clk       (i_clk),
      .i_rst_n     (i_presetn),
      .i_load      (write_ok && (i_paddr == AGG_REG_AM_PERIOD)),
      .i_load_value(i_pwdata[AM_PERIOD_W-1:0]),
      .o_value     (am_period),
      .o_mismatch  (mismatch[1])
  );

  tgr_tmr_reg #(
      .WIDTH      (SRC_LEVEL_W),
      .RESET_VALUE(SRC_LEVEL_W'(START_LEVEL_RESET))
  ) u_start_level (
      .i_clk       (i_clk),
      .i_rst_n     (i_presetn),
      .i_load      (write_ok && (i_paddr == AGG_REG_START_LEVEL)),
      .i_load_value(i_pwdata[SRC_LEVEL_W-1:0]),
      .o_value     (start_level),
      .o_mismatch  (mismatch[2])
  );

  // Name the MODE fields
  assign mode = '{
          prbs: mode_bits[MODE_PRBS_BIT],
          lanes: lanes_e'(mode_bits[MODE_LANES_LSB+:LANES_W]),
          bonded: mode_bits[MODE_BONDED_BIT]
      };

  assign o_config = '{mode: mode, am_period: am_period, start_level: start_level};

  // Register the increments
  // The increments come from unit outputs through the top, so they are
  // registered ahead of the counter adders. A clear drops the registered
  // increment as well, so that it still wins over the increments of its own
  // cycle.
  always_ff @(posedge i_clk) begin
    if (!i_presetn || clear) begin
      inc_r <= '0;
    end else begin
      inc_r <= i_inc;
    end
  end

  // Collect counter increments
  always_comb begin
    logic [REPAIR_W-1:0] repaired;
    repaired = REPAIR_W'(inc_r.scrub);
    for (int config_index = 0; config_index < NUM_CONFIGS; config_index++) begin
      repaired = repaired + REPAIR_W'(mismatch[config_index]);
    end
    for (int source = 0; source < NUM_SOURCES; source++) begin
      increment[C_FRAMES+source]       = COUNTER_W'(inc_r.frame_sent[source]);
      increment[C_PROTO_ERRORS+source] = COUNTER_W'(inc_r.proto_error[source]);
    end
    increment[C_ABORTS]        = COUNTER_W'(inc_r.abort_sent);
    increment[C_MARKER_ROUNDS] = COUNTER_W'(inc_r.marker_round);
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

  // Mark inputs the register file ignores
  /* verilator lint_off UNUSEDSIGNAL */
  // Protection attributes are accepted and not checked.
  logic unused;
  assign unused = ^{i_pprot, apb_read.readable};
  /* verilator lint_on UNUSEDSIGNAL */

  // Assertions
`ifndef SYNTHESIS
  a_pready_reset :
  assert property (@(posedge i_clk) !i_presetn |-> !o_pready)
  else $error("tgr_agg_csr: ready during reset");

  a_error_in_access :
  assert property (@(posedge i_clk) disable iff (!i_presetn) o_pslverr |-> i_psel && i_penable)
  else $error("tgr_agg_csr: error outside an access phase");

  a_rdata_in_read :
  assert property (@(posedge i_clk) disable iff (!i_presetn)
                   !(access && !i_pwrite) |-> o_prdata == '0)
  else $error("tgr_agg_csr: read data outside a read access phase");

  a_good_write :
  assert property (@(posedge i_clk) disable iff (!i_presetn) write_ok |-> !o_pslverr)
  else $error("tgr_agg_csr: good write answered with an error");

  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_presetn)
                   mode_bits[MODE_LANES_LSB+:LANES_W] <= LANES_W'(LANES_4) &&
                   (!mode.prbs || mode.bonded))
  else $error("tgr_agg_csr: MODE holds an out-of-range value");

  a_am_period_range :
  assert property (@(posedge i_clk) disable iff (!i_presetn) 32'(am_period) >= AM_PERIOD_MIN)
  else $error("tgr_agg_csr: AM_PERIOD below its minimum");

  a_start_level_range :
  assert property (@(posedge i_clk) disable iff (!i_presetn)
                   32'(start_level) >= START_LEVEL_MIN && 32'(start_level) <= START_LEVEL_MAX)
  else $error("tgr_agg_csr: START_LEVEL out of range");
`endif

endmodule
