// Random check of one tgr_ram_1rw configuration

module tb_ram_1rw_check #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64,
    parameter int OPS   = 4000
) (
    input  logic i_clk,
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit have_read;
  int reads_checked;

  tgr_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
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

  // Draw an address, often from a small set to force reuse
  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(3) * (DEPTH / 4) + $urandom_range(1));
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    have_read = 1'b0;
    expected_known = 1'b0;
    reads_checked = 0;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
    wait (i_start);

    for (int op = 0; op < OPS; op++) begin
      @(negedge i_clk);

      // Check the held or new read word
      if (have_read && expected_known) begin
        reads_checked++;
        if (rdata !== expected) begin
          o_errors++;
          if (o_errors < 5) begin
            $display("FAIL ram_1rw %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
          end
        end
      end

      // Drive the next operation
      en = ($urandom_range(9) < 8);
      we = $urandom_range(1) == 1;
      addr = random_addr();
      wdata = random_word();
      if (en && !we) begin
        have_read = 1'b1;
        expected_known = written[addr];
        expected = model[addr];
      end
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end

    @(negedge i_clk);
    en = 1'b0;
    $display("tb_prim: ram_1rw %0dx%0d checked %0d reads, %0d errors", DEPTH, WIDTH, reads_checked,
             o_errors);
    o_done = 1'b1;
  end

endmodule
