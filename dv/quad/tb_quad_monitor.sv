// Port monitor feeding the model of one instance

module tb_quad_monitor
  import tgr_pkg::*;
  import tb_pkg::*;
  import tb_quad_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_presetn,
    input logic [     NUM_PORTS-1:0] i_cg_valid,
    input logic [     NUM_PORTS-1:0] o_cg_ready,
    input rec_t                      i_cg_record[NUM_PORTS],
    input logic                      i_fc_strobe,
    input logic [               2:0] i_fc_cmd,
    input logic [         TAG_W-1:0] i_fc_tag,
    input logic                      i_psel,
    input logic                      i_penable,
    input logic                      i_pwrite,
    input logic [QUAD_ADDR_BITS-1:0] i_paddr,
    input logic [              31:0] i_pwdata,
    input logic [               3:0] i_pstrb,
    input logic                      o_pready,
    input logic [              31:0] o_prdata,
    input logic                      o_pslverr
);

  localparam logic [2:0] SELECT = 3'(INDEX);
  localparam int STATUS_RAW_BIT = 3;

  longint unsigned apb_writes = 0;
  longint unsigned apb_reads = 0;
  longint unsigned core_resets = 0;
  logic [31:0] last_status = '0;
  bit rst_n_before = 1;

  // Set while frames of the instance can wait in its source FIFO
  bit frames_in_fifo = 1;

  // Feed the model in the order the specification resolves meetings
  always @(posedge i_clk) begin
    logic [31:0] value;
    logic [31:0] mask;
    bit error;

    // Core side
    if (models[INDEX] != null) begin
      if (!i_rst_n) begin
        if (rst_n_before) begin
          core_resets++;
          hold_in_flight(INDEX);
        end
        models[INDEX].core_reset();

        // Frames queued in the source FIFO are removed with it
        if (frames_in_fifo) begin
          foreach (models[INDEX].readbacks[i]) models[INDEX].readbacks[i].may_lose = 1;
        end
      end else begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (i_cg_valid[p] && o_cg_ready[p]) models[INDEX].take_record(i_cg_record[p]);
        end
        if (i_fc_strobe) models[INDEX].strobe(i_fc_cmd, i_fc_tag);
      end

      // Register side, after the strobe of the same cycle
      if (!i_presetn) begin
        models[INDEX].apb_reset();
      end else if (i_psel && i_penable && o_pready && i_paddr[14:12] == SELECT) begin
        if (i_pwrite) begin
          apb_writes++;
          check(models[INDEX].write(i_paddr[11:0], i_pwdata, i_pstrb, o_pslverr), $sformatf(
                "instance %0d: APB write 0x%08h to 0x%03h (strobe %b) answered error %0d",
                INDEX,
                i_pwdata,
                i_paddr[11:0],
                i_pstrb,
                o_pslverr
                ));
        end else begin
          apb_reads++;
          error = !models[INDEX].read_value(i_paddr[11:0], value, mask);

          // Leave STATUS.RAW to the tests, which know the mode in force
          if (i_paddr[11:0] == REG_STATUS) begin
            mask[STATUS_RAW_BIT] = 1'b0;
            last_status = o_prdata;
          end
          check(o_pslverr == error, $sformatf(
                "instance %0d: APB read of 0x%03h answered error %0d", INDEX, i_paddr[11:0],
                o_pslverr));
          if (!error) begin
            check((o_prdata & mask) == (value & mask), $sformatf(
                  "instance %0d: APB read of 0x%03h returned 0x%08h, expected 0x%08h mask 0x%08h",
                  INDEX,
                  i_paddr[11:0],
                  o_prdata,
                  value,
                  mask
                  ));
          end
        end
      end
    end
    rst_n_before = i_rst_n;
  end

endmodule
