// Two-entry skid buffer

module tgr_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  typedef enum logic [1:0] {
    EMPTY = 2'd0,
    ONE   = 2'd1,
    TWO   = 2'd2
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [WIDTH-1:0] main_r;
  logic [WIDTH-1:0] main_nxt;
  logic [WIDTH-1:0] spare_r;
  logic [WIDTH-1:0] spare_nxt;
  logic push;
  logic pop;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  // Next occupancy and data
  always_comb begin
    state_nxt = state_r;
    main_nxt  = main_r;
    spare_nxt = spare_r;
    unique case (state_r)
      EMPTY: begin
        if (push) begin
          main_nxt  = i_data;
          state_nxt = ONE;
        end
      end
      ONE: begin
        if (push && pop) begin
          main_nxt = i_data;
        end else if (push) begin
          spare_nxt = i_data;
          state_nxt = TWO;
        end else if (pop) begin
          state_nxt = EMPTY;
        end
      end
      TWO: begin
        if (pop) begin
          main_nxt  = spare_r;
          state_nxt = ONE;
        end
      end
      default: begin
        state_nxt = EMPTY;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= EMPTY;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    main_r  <= main_nxt;
    spare_r <= spare_nxt;
  end

  assign o_ready = (state_r != TWO);
  assign o_valid = (state_r != EMPTY);
  assign o_data  = main_r;

  // Assertions
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != 2'd3)
  else $error("tgr_skid: illegal state");

`ifndef SYNTHESIS
  a_hold_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid)
  else $error("tgr_skid: output dropped while stalled");

  a_hold_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> $stable(o_data))
  else $error("tgr_skid: output changed while stalled");
`endif

endmodule
