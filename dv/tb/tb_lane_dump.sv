// Lane block dump

module tb_lane_dump #(
    parameter string NAME  = "lane",
    parameter int    INDEX = -1
) (
    input logic        i_clk,
    input logic        i_lane_valid,
    input logic [65:0] i_lane_block,
    input logic        i_lane_ready,
    input logic        i_lane_raw
);

  localparam int SCRAMBLER_W = 58;

  int file = 0;
  logic [SCRAMBLER_W-1:0] descrambler = '1;

  // Open PREFIX.NAME, or PREFIX.NAME<INDEX>, with +port_dump=PREFIX
  initial begin
    string prefix;
    string suffix;
    suffix = INDEX >= 0 ? $sformatf("%0d", INDEX) : "";
    if ($value$plusargs("port_dump=%s", prefix)) file = $fopen({prefix, ".", NAME, suffix}, "w");
  end

  // Descramble one payload, P[0] first
  function automatic logic [63:0] descramble(logic [63:0] raw);
    logic [63:0] payload;
    for (int i = 0; i < 64; i++) begin
      payload[i]  = raw[i] ^ descrambler[38] ^ descrambler[57];
      descrambler = {descrambler[SCRAMBLER_W-2:0], raw[i]};
    end
    return payload;
  endfunction

  // Write cycle, raw mode, sync header, block and payload of each block taken
  always @(posedge i_clk) begin
    logic [63:0] payload;
    if (file != 0 && i_lane_valid && i_lane_ready) begin
      payload = i_lane_raw ? i_lane_block[65:2] : descramble(i_lane_block[65:2]);
      $fdisplay(file, "%0d %0d %b %017h %016h", tb_pkg::cycle, i_lane_raw, i_lane_block[1:0],
                i_lane_block, payload);
    end
  end

endmodule
