// Port monitor feeding the reference model

module tb_monitor
  import tgr_pkg::*;
  import tb_pkg::*;
  import tb_scoreboard_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_presetn,
    input logic [NUM_PORTS-1:0] i_cg_valid,
    input logic [NUM_PORTS-1:0] o_cg_ready,
    input rec_t                 i_cg_record[NUM_PORTS],
    input logic                 i_fc_strobe,
    input logic [          2:0] i_fc_cmd,
    input logic [    TAG_W-1:0] i_fc_tag,
    input logic                 i_psel,
    input logic                 i_penable,
    input logic                 i_pwrite,
    input logic [         11:0] i_paddr,
    input logic [         31:0] i_pwdata,
    input logic [          3:0] i_pstrb,
    input logic                 o_pready,
    input logic [         31:0] o_prdata,
    input logic                 o_pslverr
);

  longint unsigned apb_writes = 0;
  longint unsigned apb_reads = 0;

  // Feed the model in the order the specification resolves meetings
  always @(posedge i_clk) begin
    logic [31:0] value;
    logic [31:0] mask;
    bit error;

    // Core side
    if (!i_rst_n) begin
      scoreboard_h.model.core_reset();
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_cg_valid[p] && o_cg_ready[p]) scoreboard_h.model.take_record(i_cg_record[p]);
      end
      if (i_fc_strobe) scoreboard_h.model.strobe(i_fc_cmd, i_fc_tag);
    end

    // Register side, after the strobe of the same cycle
    if (!i_presetn) begin
      scoreboard_h.model.apb_reset();
    end else if (i_psel && i_penable && o_pready) begin
      if (i_pwrite) begin
        apb_writes++;
        check(scoreboard_h.model.write(i_paddr, i_pwdata, i_pstrb, o_pslverr), $sformatf(
              "APB write 0x%08h to 0x%03h (strobe %b) answered error %0d",
              i_pwdata,
              i_paddr,
              i_pstrb,
              o_pslverr
              ));
      end else begin
        apb_reads++;
        error = !scoreboard_h.model.read_value(i_paddr, value, mask);
        check(o_pslverr == error, $sformatf(
              "APB read of 0x%03h answered error %0d", i_paddr, o_pslverr));
        if (!error) begin
          check((o_prdata & mask) == (value & mask), $sformatf(
                "APB read of 0x%03h returned 0x%08h, expected 0x%08h mask 0x%08h",
                i_paddr,
                o_prdata,
                value,
                mask
                ));
        end
      end
    end
  end

endmodule
