// Hit encoder and word packer

module tgr_enc
  import tgr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Event items
    input  logic      i_item_valid,
    input  evb_item_t i_item,
    output logic      o_item_ready,

    // Lane words
    output logic       o_word_valid,
    output lane_word_t o_word,
    input  logic       i_word_ready
);

  localparam int ITEM_W = $bits(evb_item_t);
  localparam int WORD_W = $bits(lane_word_t);
  localparam int PAYLOAD_W = 64;
  localparam int HALF_W = 6;
  localparam int HALF_LEN_W = 3;
  localparam int TREE_W = 2 + 2 * HALF_W;
  localparam int TREE_LEN_W = 4;
  localparam int TOTS_W = PIXELS * TOT_W;
  localparam int HIT_COUNT_W = 4;
  localparam int PREFIX_W = $clog2(PIXELS);
  localparam int HEAD_W = OFFSET_W + ADDR_W;
  localparam int LEAD_W = FINE_W + TREE_W;
  localparam int LEAD_LEN_W = 5;
  localparam int CODE_W = HEAD_W + LEAD_W + TOTS_W;
  localparam int CODE_LEN_W = 7;
  localparam int TAIL_W = CODE_W - PAYLOAD_W;
  localparam int TAIL_LEN_W = $clog2(TAIL_W + 1);
  localparam int FILL_W = 6;
  localparam int ACC_W = 2 * PAYLOAD_W;
  localparam int OUT_DEPTH = 4;

  typedef struct packed {
    logic [HALF_W-1:0] bits;
    logic [HALF_LEN_W-1:0] len;
  } half_code_t;

  // Code of one half of the hitmap, pair node then pixel nodes
  function automatic half_code_t half_code(logic [3:0] pixels);
    half_code_t code;
    unique case (pixels)
      4'h0: code = '{bits: 6'b000000, len: 3'd0};
      4'h1: code = '{bits: 6'b101000, len: 3'd4};
      4'h2: code = '{bits: 6'b100000, len: 3'd3};
      4'h3: code = '{bits: 6'b101100, len: 3'd4};
      4'h4: code = '{bits: 6'b010000, len: 3'd3};
      4'h5: code = '{bits: 6'b111010, len: 3'd6};
      4'h6: code = '{bits: 6'b110100, len: 3'd5};
      4'h7: code = '{bits: 6'b111110, len: 3'd6};
      4'h8: code = '{bits: 6'b000000, len: 3'd2};
      4'h9: code = '{bits: 6'b111000, len: 3'd5};
      4'hA: code = '{bits: 6'b110000, len: 3'd4};
      4'hB: code = '{bits: 6'b111100, len: 3'd5};
      4'hC: code = '{bits: 6'b011000, len: 3'd3};
      4'hD: code = '{bits: 6'b111011, len: 3'd6};
      4'hE: code = '{bits: 6'b110110, len: 3'd5};
      default: code = '{bits: 6'b111111, len: 3'd6};
    endcase
    return code;
  endfunction

  // Input buffer
  logic in_valid;
  logic in_ready;
  evb_item_t in_item;

  // Fine-time flag of the event in the code stage
  logic send_r;

  // Code stage
  logic c1_valid_r;
  logic c1_ready;
  item_kind_e c1_kind_r;
  logic [PAYLOAD_W-1:0] c1_ctrl_r;
  logic [OFFSET_W-1:0] c1_offset_r;
  logic [ADDR_W-1:0] c1_addr_r;
  logic [LEAD_W-1:0] c1_lead_r;
  logic [LEAD_LEN_W-1:0] c1_lead_len_r;
  logic [TOTS_W-1:0] c1_tots_r;
  logic [CODE_LEN_W-1:0] c1_len_r;

  // Assemble stage, a code longer than a word goes to the packer in two pieces
  logic c2_valid_r;
  logic c2_ready;
  logic c2_split_r;
  item_kind_e c2_kind_r;
  logic [CODE_W-1:0] c2_code_r;
  logic [CODE_LEN_W-1:0] c2_piece_len_r;
  logic [TAIL_LEN_W-1:0] c2_tail_len_r;
  logic [CODE_W-1:0] code;
  logic code_split;

  // Packer
  logic [ACC_W-1:0] acc_r;
  logic [ACC_W-1:0] acc_nxt;
  logic [FILL_W-1:0] fill_r;
  logic [FILL_W-1:0] fill_nxt;
  logic [PAYLOAD_W-1:0] piece;
  logic [ACC_W-1:0] merged;
  logic [CODE_LEN_W-1:0] total;
  logic pack_take;
  logic out_push;
  lane_word_t out_word;
  logic out_full;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;

  // Tree and ToT of the item in the input buffer
  half_code_t lower_code;
  half_code_t upper_code;
  logic [TREE_W-1:0] tree;
  logic [TREE_LEN_W-1:0] tree_len;
  logic [LEAD_W-1:0] lead;
  logic [LEAD_LEN_W-1:0] lead_len;
  logic [TOTS_W-1:0] tots;
  logic [HIT_COUNT_W-1:0] hit_count;
  logic [CODE_LEN_W-1:0] code_len;
  logic [PAYLOAD_W-1:0] ctrl_payload;

  // Buffer the item so that the ready is a flop
  tgr_skid #(
      .WIDTH(ITEM_W)
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_item_valid),
      .o_ready(o_item_ready),
      .i_data (i_item),
      .o_valid(in_valid),
      .i_ready(in_ready),
      .o_data (in_item)
  );

  assign in_ready = c1_ready;

  // Build the tree code from the half codes
  always_comb begin
    logic lower_hit;
    logic upper_hit;
    lower_hit = |in_item.hit.hitmap[3:0];
    upper_hit = |in_item.hit.hitmap[7:4];
    lower_code = half_code(in_item.hit.hitmap[3:0]);
    upper_code = half_code(in_item.hit.hitmap[7:4]);
    tree = {lower_hit, upper_hit, lower_code.bits, HALF_W'(0)}
        | ({2'b00, upper_code.bits, HALF_W'(0)} >> lower_code.len);
    tree_len = TREE_LEN_W'(2) + TREE_LEN_W'(lower_code.len) + TREE_LEN_W'(upper_code.len);
  end

  // Put the fine time ahead of the tree when the event sends it
  always_comb begin
    if (send_r) begin
      lead     = {in_item.hit.fine, tree};
      lead_len = LEAD_LEN_W'(FINE_W) + LEAD_LEN_W'(tree_len);
    end else begin
      lead     = {tree, FINE_W'(0)};
      lead_len = LEAD_LEN_W'(tree_len);
    end
  end

  // Compact the ToT of hit pixels by prefix count
  always_comb begin
    logic [PREFIX_W:0] prefix;
    tots   = '0;
    prefix = '0;
    for (int pixel = 0; pixel < PIXELS; pixel++) begin
      if (in_item.hit.hitmap[pixel]) begin
        tots = tots | ({in_item.hit.tot[pixel], (TOTS_W - TOT_W)'(0)} >> (TOT_W * prefix));
      end
      prefix = prefix + (PREFIX_W + 1)'(in_item.hit.hitmap[pixel]);
    end
    hit_count = HIT_COUNT_W'(prefix);
  end

  assign code_len = CODE_LEN_W'(HEAD_W) + CODE_LEN_W'(lead_len) + {1'b0, hit_count, 2'b00};

  // Lay out header and trailer payloads
  always_comb begin
    ctrl_payload = '0;
    if (in_item.kind == ITEM_HEADER) begin
      ctrl_payload[7:0]   = BT_HEADER;
      ctrl_payload[12:8]  = in_item.header.tag;
      ctrl_payload[21:13] = in_item.header.bcid;
      ctrl_payload[37:22] = in_item.header.l1id;
      ctrl_payload[40:38] = in_item.header.window;
      ctrl_payload[41]    = in_item.header.skipped;
      ctrl_payload[49:42] = in_item.header.lost;
      ctrl_payload[52]    = in_item.header.send;
      ctrl_payload[53]    = in_item.header.gate;
    end else begin
      ctrl_payload[7:0]   = BT_TRAILER;
      ctrl_payload[23:8]  = in_item.trailer.hits;
      ctrl_payload[24]    = in_item.trailer.truncated;
      ctrl_payload[25]    = in_item.trailer.corrected;
      ctrl_payload[30:26] = in_item.trailer.tag;
    end
  end

  // Latch the fine-time flag of each header
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_r <= 1'b0;
    end else if (in_valid && in_ready && (in_item.kind == ITEM_HEADER)) begin
      send_r <= in_item.header.send;
    end
  end

  // Register the code fields
  assign c1_ready = !c1_valid_r || c2_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
    end else if (c1_ready) begin
      c1_valid_r <= in_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_ready && in_valid) begin
      c1_kind_r     <= in_item.kind;
      c1_ctrl_r     <= ctrl_payload;
      c1_offset_r   <= in_item.offset;
      c1_addr_r     <= in_item.hit.addr;
      c1_lead_r     <= lead;
      c1_lead_len_r <= lead_len;
      c1_tots_r     <= tots;
      c1_len_r      <= code_len;
    end
  end

  // Assemble the hit code, MSB first
  assign code = {c1_offset_r, c1_addr_r, c1_lead_r, TOTS_W'(0)}
      | ({HEAD_W'(0), c1_tots_r, LEAD_W'(0)} >> c1_lead_len_r);
  assign code_split = (c1_kind_r == ITEM_HIT) && (c1_len_r > CODE_LEN_W'(PAYLOAD_W));
  assign c2_ready = !c2_valid_r || (pack_take && !c2_split_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
      c2_split_r <= 1'b0;
    end else if (c2_ready) begin
      c2_valid_r <= c1_valid_r;
      c2_split_r <= c1_valid_r && code_split;
    end else if (pack_take) begin
      c2_split_r <= 1'b0;
    end
  end

  // Move the tail of a split code up once the first word-long piece is taken
  always_ff @(posedge i_clk) begin
    if (c2_ready && c1_valid_r) begin
      c2_kind_r <= c1_kind_r;
      if (c1_kind_r == ITEM_HIT) begin
        c2_code_r      <= code;
        c2_piece_len_r <= code_split ? CODE_LEN_W'(PAYLOAD_W) : c1_len_r;
        c2_tail_len_r  <= TAIL_LEN_W'(c1_len_r - CODE_LEN_W'(PAYLOAD_W));
      end else begin
        c2_code_r      <= {c1_ctrl_r, TAIL_W'(0)};
        c2_piece_len_r <= '0;
        c2_tail_len_r  <= '0;
      end
    end else if (pack_take && c2_split_r) begin
      c2_code_r      <= c2_code_r << PAYLOAD_W;
      c2_piece_len_r <= CODE_LEN_W'(c2_tail_len_r);
    end
  end

  // Pack codes into words
  // A trailer behind a partly filled word is held for one cycle while the
  // padded word goes out, so that the queue takes one word a cycle.
  assign piece  = c2_code_r[CODE_W-1-:PAYLOAD_W];
  assign merged = acc_r | ({piece, PAYLOAD_W'(0)} >> fill_r);
  assign total  = CODE_LEN_W'(fill_r) + c2_piece_len_r;

  always_comb begin
    pack_take = 1'b0;
    out_push  = 1'b0;
    out_word  = '{ctrl: 1'b0, payload: acc_r[ACC_W-1-:PAYLOAD_W]};
    acc_nxt   = acc_r;
    fill_nxt  = fill_r;
    if (c2_valid_r) begin
      unique case (c2_kind_r)
        ITEM_HIT: begin
          if (total[FILL_W]) begin
            if (!out_full) begin
              out_push  = 1'b1;
              out_word  = '{ctrl: 1'b0, payload: merged[ACC_W-1-:PAYLOAD_W]};
              acc_nxt   = {merged[ACC_W-PAYLOAD_W-1:0], PAYLOAD_W'(0)};
              fill_nxt  = total[FILL_W-1:0];
              pack_take = 1'b1;
            end
          end else begin
            acc_nxt   = merged;
            fill_nxt  = total[FILL_W-1:0];
            pack_take = 1'b1;
          end
        end
        ITEM_TRAILER: begin
          if (!out_full) begin
            out_push = 1'b1;
            if (fill_r != '0) begin
              acc_nxt  = '0;
              fill_nxt = '0;
            end else begin
              out_word  = '{ctrl: 1'b1, payload: piece};
              pack_take = 1'b1;
            end
          end
        end
        default: begin
          if (!out_full) begin
            out_push  = 1'b1;
            out_word  = '{ctrl: 1'b1, payload: piece};
            pack_take = 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r  <= '0;
      fill_r <= '0;
    end else begin
      acc_r  <= acc_nxt;
      fill_r <= fill_nxt;
    end
  end

  // Queue words for the lane
  tgr_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (out_push),
      .i_push_data(out_word),
      .o_full     (out_full),
      .o_pop_valid(o_word_valid),
      .o_pop_data (o_word),
      .i_pop      (o_word_valid && i_word_ready),
      .o_count    (out_count)
  );

  // Mark the queue count unused
  // The packer stalls on the full flag, so the count is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Assertions
`ifndef SYNTHESIS
  localparam logic [PAYLOAD_W-1:0] PAYLOAD_ONES = '1;

  logic [1:0] header_flags_r;

  // Keep the flags of the header in the code stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_flags_r <= '0;
    end else if (in_valid && in_ready && (in_item.kind == ITEM_HEADER)) begin
      header_flags_r <= {in_item.header.gate, in_item.header.send};
    end
  end

  a_word_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_word_valid && !i_word_ready |=> o_word_valid && $stable(
      o_word
  ))
  else $error("tgr_enc: word changed while stalled");

  a_item_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_valid |-> in_item.kind != item_kind_e'(2'd3))
  else $error("tgr_enc: item of unknown kind");

  a_header_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   c2_valid_r && (c2_kind_r == ITEM_HEADER) |-> fill_r == '0)
  else $error("tgr_enc: header while a word is partly filled");

  a_header_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_push && (c2_kind_r == ITEM_HEADER)
                   |-> out_word.payload[53:52] == header_flags_r)
  else $error("tgr_enc: header flags differ from the event descriptor");

  a_piece_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   c2_valid_r && (c2_kind_r == ITEM_HIT)
                   |-> (c2_piece_len_r != '0) && (c2_piece_len_r <= CODE_LEN_W'(PAYLOAD_W)))
  else $error("tgr_enc: code piece of length %0d", c2_piece_len_r);

  a_split_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   c2_valid_r && c2_split_r
                   |-> (c2_kind_r == ITEM_HIT) && (c2_piece_len_r == CODE_LEN_W'(PAYLOAD_W))
                   && (c2_tail_len_r != '0) && (c2_tail_len_r <= TAIL_LEN_W'(TAIL_W)))
  else $error("tgr_enc: split code with a tail of %0d bits", c2_tail_len_r);

  a_piece_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   c2_valid_r && (c2_kind_r == ITEM_HIT)
                   |-> (piece & (PAYLOAD_ONES >> c2_piece_len_r)) == '0)
  else $error("tgr_enc: code bits beyond the piece length");

  a_pack_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pack_take && (c2_kind_r == ITEM_HIT)
                   |-> CODE_LEN_W'(fill_r) + c2_piece_len_r
                   == (out_push ? CODE_LEN_W'(PAYLOAD_W) : '0) + CODE_LEN_W'(fill_nxt))
  else $error("tgr_enc: packer lost or added code bits");

  a_pack_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !pack_take && !out_push |-> (fill_nxt == fill_r) && (acc_nxt == acc_r))
  else $error("tgr_enc: packer changed without taking a code");

  a_pad_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_push && (c2_kind_r == ITEM_TRAILER) && (fill_r != '0)
                   |-> (out_word.payload & (PAYLOAD_ONES >> fill_r)) == '0)
  else $error("tgr_enc: padding of the last word not zero");

  a_acc_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (acc_r & ({ACC_W{1'b1}} >> fill_r)) == '0)
  else $error("tgr_enc: packer bits beyond the fill");
`endif

endmodule
