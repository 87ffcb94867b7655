// Gate-level reset check

`timescale 1ns / 1ps

module tb_gl;
  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic unknown_now;
  int   unknown = 0;

  always #1 clk = ~clk;

  // Hold every input of the netlist at a known value
  // The harness is chosen with GL_HARNESS and raises o_unknown while any of
  // its control outputs is X or Z.
  `GL_HARNESS u_harness (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_unknown(unknown_now)
  );

  initial begin
    // Hold reset
    #0.5;
    u_harness.show("control outputs at time zero");
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;
    $display("gl: reset released after %0d cycles", RESET_CYCLES);

    // Sample control outputs after every edge
    repeat (RUN_CYCLES) begin
      @(posedge clk);
      #0.5;
      if (unknown_now) begin
        if (unknown < 10) u_harness.show($sformatf("unknown control output at %0t", $time));
        unknown++;
      end
    end

    if (unknown == 0)
      $display("gl: 1 passed, 0 failed (control outputs known for %0d cycles)", RUN_CYCLES);
    else $display("gl: 0 passed, 1 failed (%0d cycles with an unknown control output)", unknown);
    $finish;
  end
endmodule
