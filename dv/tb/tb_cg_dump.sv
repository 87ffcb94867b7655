// Column-group and fast-command dump

module tb_cg_dump
  import tgr_pkg::*;
#(
    parameter string NAME  = "cg",
    parameter int    INDEX = -1
) (
    input logic                 i_clk,
    input logic [NUM_PORTS-1:0] i_cg_valid,
    input logic [NUM_PORTS-1:0] i_cg_ready,
    input rec_t                 i_cg_record[NUM_PORTS],
    input logic                 i_fc_strobe,
    input logic [          2:0] i_fc_cmd,
    input logic [    TAG_W-1:0] i_fc_tag
);

  int file = 0;

  // Open PREFIX.NAME, or PREFIX.NAME<INDEX>, with +port_dump=PREFIX
  initial begin
    string prefix;
    string suffix;
    suffix = INDEX >= 0 ? $sformatf("%0d", INDEX) : "";
    if ($value$plusargs("port_dump=%s", prefix)) file = $fopen({prefix, ".", NAME, suffix}, "w");
  end

  // Write each strobe and each cycle a port offers a record
  // The fine time is left out, so that dumps of a matrix without it compare
  // line for line.
  always @(posedge i_clk) begin
    if (file != 0) begin
      if (i_fc_strobe) $fdisplay(file, "%0d fc %0d %0d", tb_pkg::cycle, i_fc_cmd, i_fc_tag);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_cg_valid[p]) begin
          $fdisplay(file, "%0d cg %0d %0d %h %h %h %h", tb_pkg::cycle, p, i_cg_ready[p],
                    i_cg_record[p].addr, i_cg_record[p].hitmap, i_cg_record[p].tot,
                    i_cg_record[p].stamp);
        end
      end
    end
  end

endmodule
