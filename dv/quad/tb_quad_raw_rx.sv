// Raw lane receiver of a standalone instance

module tb_quad_raw_rx
  import tgr_pkg::*;
  import tb_pkg::*;
  import tb_quad_pkg::*;
#(
    parameter int BOARD = INSTANCES
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_lane_valid,
    input logic [BLOCK_BITS-1:0] i_lane_block,
    input logic                  i_lane_ready,
    input logic                  i_lane_raw
);

  // Decode raw blocks into frames while enabled
  bit enable = 0;

  bit in_frame = 0;
  block_bits_t frame[$];
  longint unsigned blocks = 0;
  longint unsigned frames = 0;
  longint unsigned scrambled_blocks = 0;

  // Take one raw block
  function automatic void take_block(block_bits_t block);
    block_kind_e kind;
    header_take_t header;
    blocks++;
    kind = block_kind(block);
    case (kind)
      KIND_HEADER: begin
        check(!in_frame, $sformatf("board %0d: raw header inside an event", BOARD));
        frame.delete();
        frame.push_back(block);
        in_frame = 1;
        header.payload = block[65:2];
        header.cycle = cycle;
        header_takes[BOARD].push_back(header);
        headers_taken[BOARD]++;
      end
      KIND_DATA: begin
        check(in_frame, $sformatf("board %0d: raw data block outside an event", BOARD));
        if (in_frame) frame.push_back(block);
      end
      KIND_TRAILER: begin
        check(in_frame, $sformatf("board %0d: raw trailer outside an event", BOARD));
        if (in_frame) begin
          frame.push_back(block);
          deliver_frame(BOARD, frame);
          frames++;
          in_frame = 0;
        end
      end
      KIND_SERVICE: begin
        check(!in_frame, $sformatf("board %0d: raw service frame inside an event", BOARD));
        frame.delete();
        frame.push_back(block);
        deliver_frame(BOARD, frame);
        frames++;
      end
      default: check(0, $sformatf("board %0d: raw block %017h", BOARD, block));
    endcase
  endfunction

  // Scrambler history of the lane, from the scrambled blocks it has sent
  logic [SCRAMBLER_BITS-1:0] history = '1;

  // Report the offered block to the model while it settles a register-file reset
  function automatic void report_offer();
    logic [SCRAMBLER_BITS-1:0] state;
    logic [63:0] payload;
    bit service;
    state = history;
    payload = i_lane_raw ? i_lane_block[65:2] : descramble(state, i_lane_block[65:2]);
    service = i_lane_valid && block_kind({payload, i_lane_block[1:0]}) == KIND_SERVICE;
    models[BOARD].lane_offer(i_lane_valid, service, payload[15:8], payload[31:16],
                             payload[63:32]);
  endfunction

  always @(posedge i_clk) begin
    logic [SCRAMBLER_BITS-1:0] state;
    logic [63:0] unused;
    if (!i_rst_n) begin
      history = '1;
    end else begin
      if (models[BOARD] != null && board_active[BOARD]) report_offer();
      if (i_lane_valid && i_lane_ready && !i_lane_raw) begin
        state = history;
        unused = descramble(state, i_lane_block[65:2]);
        history = state;
      end
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame = 0;
      frame.delete();
    end else if (enable && i_lane_valid && i_lane_ready) begin
      if (i_lane_raw) begin
        take_block(i_lane_block);
      end else begin
        scrambled_blocks++;
        check(0, $sformatf("board %0d: scrambled block with raw mode requested", BOARD));
      end
    end
  end

endmodule
