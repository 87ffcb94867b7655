// Random check of one tgr_ram_1r1w configuration

module tb_ram_1r1w_check #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    parameter int OPS   = 4000
) (
    input  logic i_clk,
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit have_read;
  int reads_checked;
  int collisions;

  tgr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  // Draw a wide random word
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int b = 0; b < WIDTH; b += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    have_read = 1'b0;
    expected_known = 1'b0;
    reads_checked = 0;
    collisions = 0;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
    wait (i_start);

    for (int op = 0; op < OPS; op++) begin
      @(negedge i_clk);

      // Check the held or new read word
      if (have_read && expected_known) begin
        reads_checked++;
        if (rd_data !== expected) begin
          o_errors++;
          if (o_errors < 5) begin
            $display("FAIL ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data,
                     expected);
          end
        end
      end

      // Drive the next read and write
      rd_en   = ($urandom_range(9) < 7);
      wr_en   = ($urandom_range(9) < 7);
      rd_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_addr = ($urandom_range(4) == 0) ? rd_addr : ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      if (rd_en && wr_en && rd_addr == wr_addr && written[rd_addr]) begin
        collisions++;
      end
      if (rd_en) begin
        have_read = 1'b1;
        expected_known = written[rd_addr];
        expected = model[rd_addr];
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end

    @(negedge i_clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    $display("tb_prim: ram_1r1w %0dx%0d checked %0d reads (%0d same-address), %0d errors", DEPTH,
             WIDTH, reads_checked, collisions, o_errors);
    o_done = 1'b1;
  end

endmodule
