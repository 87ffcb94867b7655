// SECDED encoder

module tgr_secded_enc #(
    parameter int DATA_W = 12,
    localparam int HAMMING_W = hamming_bits(DATA_W),
    localparam int CHECK_W = HAMMING_W + 1,
    localparam int CODE_W = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  // Count Hamming parity bits
  function automatic int hamming_bits(input int data_w);
    int bits;
    bits = 1;
    while ((1 << bits) < data_w + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  logic [CODE_W-1:0] code;
  logic parity;
  int data_index;

  // Place data, then parity
  // Bit 0 is the overall parity and bit 2**j the Hamming parity j, so the
  // decoder syndrome is the position of a single flipped bit.
  always_comb begin
    code = '0;
    data_index = 0;
    for (int pos = 1; pos < CODE_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        code[pos] = i_data[data_index];
        data_index++;
      end
    end
    for (int j = 0; j < HAMMING_W; j++) begin
      parity = 1'b0;
      for (int pos = 1; pos < CODE_W; pos++) begin
        if (((pos >> j) & 1) != 0) begin
          parity ^= code[pos];
        end
      end
      code[1<<j] = parity;
    end
    code[0] = ^code[CODE_W-1:1];
  end

  assign o_code = code;

  // Assertions
`ifndef SYNTHESIS
  a_even_parity :
  assert final ($isunknown(i_data) || !(^o_code))
  else $error("tgr_secded_enc: odd codeword");
`endif

endmodule
