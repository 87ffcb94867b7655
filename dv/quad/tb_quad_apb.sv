// APB4 master model on the chip address map

module tb_quad_apb
  import tb_pkg::*;
  import tb_quad_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_presetn,
    output logic                      o_psel,
    output logic                      o_penable,
    output logic                      o_pwrite,
    output logic [QUAD_ADDR_BITS-1:0] o_paddr,
    output logic [              31:0] o_pwdata,
    output logic [               3:0] o_pstrb,
    output logic [               2:0] o_pprot,
    input  logic                      i_pready,
    input  logic [              31:0] i_prdata,
    input  logic                      i_pslverr
);

  localparam int READY_TIMEOUT = 16;

  bit busy = 0;
  longint unsigned transfers = 0;

  initial begin
    o_psel = 0;
    o_penable = 0;
    o_pwrite = 0;
    o_paddr = 0;
    o_pwdata = 0;
    o_pstrb = 0;
    o_pprot = 0;
  end

  // One transfer; starts at the current falling edge when now is set
  task automatic transfer(bit write, logic [QUAD_ADDR_BITS-1:0] addr, logic [31:0] data,
                          logic [3:0] strobe_bits, output logic [31:0] read_data,
                          output bit error, input bit now = 0);
    int waited;
    while (busy) @(negedge i_clk);
    busy = 1;
    if (!now) @(negedge i_clk);

    // Setup phase
    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= write;
    o_paddr <= addr;
    o_pwdata <= write ? data : 32'($urandom);
    o_pstrb <= write ? strobe_bits : 4'h0;
    o_pprot <= 3'($urandom);
    @(negedge i_clk);

    // Access phase until ready
    o_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
    end while (!(i_pready && i_presetn) && waited < READY_TIMEOUT);
    check(i_pready, $sformatf("APB access to 0x%04h never completed", addr));
    check(waited == 1 || !i_presetn, $sformatf(
          "APB access to 0x%04h took %0d wait states", addr, waited - 1));
    read_data = i_prdata;
    error = i_pslverr;
    transfers++;
    @(negedge i_clk);
    o_psel <= 1'b0;
    o_penable <= 1'b0;
    o_paddr <= QUAD_ADDR_BITS'($urandom);
    o_pwdata <= 32'($urandom);
    busy = 0;
  endtask

  task automatic write(logic [QUAD_ADDR_BITS-1:0] addr, logic [31:0] data, output bit error);
    logic [31:0] unused;
    transfer(1, addr, data, 4'hF, unused, error);
  endtask

  task automatic write_strobe(logic [QUAD_ADDR_BITS-1:0] addr, logic [31:0] data,
                              logic [3:0] strobe_bits, output bit error);
    logic [31:0] unused;
    transfer(1, addr, data, strobe_bits, unused, error);
  endtask

  task automatic read(logic [QUAD_ADDR_BITS-1:0] addr, output logic [31:0] data,
                      output bit error);
    transfer(0, addr, 0, 4'h0, data, error);
  endtask

endmodule
