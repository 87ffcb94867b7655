// SECDED decoder

module tgr_secded_dec #(
    parameter int DATA_W = 12,
    localparam int HAMMING_W = hamming_bits(DATA_W),
    localparam int CHECK_W = HAMMING_W + 1,
    localparam int CODE_W = DATA_W + CHECK_W
) (
    input  logic [CODE_W-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic              o_single,
    output logic              o_double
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

  logic [HAMMING_W-1:0] syndrome;
  logic overall;
  logic single;
  logic double;
  logic [CODE_W-1:0] flip;
  logic [CODE_W-1:0] corrected;
  logic [DATA_W-1:0] data;
  int data_index;

  // Compute syndrome
  always_comb begin
    syndrome = '0;
    for (int j = 0; j < HAMMING_W; j++) begin
      for (int pos = 1; pos < CODE_W; pos++) begin
        if (((pos >> j) & 1) != 0) begin
          syndrome[j] ^= i_code[pos];
        end
      end
    end
    overall = ^i_code;
  end

  // Classify error
  // An odd error whose syndrome points past the codeword cannot be a single
  // flip, so it is reported as uncorrectable.
  always_comb begin
    single = overall && (int'(syndrome) < CODE_W);
    double = !single && (overall || (syndrome != '0));
  end

  // Correct and extract data
  always_comb begin
    for (int pos = 0; pos < CODE_W; pos++) begin
      flip[pos] = single && (int'(syndrome) == pos);
    end
    corrected = i_code ^ flip;
    data = '0;
    data_index = 0;
    for (int pos = 1; pos < CODE_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        data[data_index] = corrected[pos];
        data_index++;
      end
    end
  end

  assign o_data   = data;
  assign o_single = single;
  assign o_double = double;

  // Assertions
  a_one_flag :
  assert final (!(o_single && o_double))
  else $error("tgr_secded_dec: both error flags");

endmodule
