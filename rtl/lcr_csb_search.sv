// Committed store buffer search for one load pipe, youngest holder per byte.
module lcr_csb_search
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ENTRY STATE
    input logic [CSB_DEPTH-1:0]                   valid_i,
    input logic [CSB_DEPTH-1:0][ LINE_ADDR_W-1:0] line_i,
    input logic [CSB_DEPTH-1:0][  LINE_BYTES-1:0] mask_i,
    input logic [CSB_DEPTH-1:0][LINE_BYTES*8-1:0] data_i,
    input logic [CSB_DEPTH-1:0][  LINE_BYTES-1:0] poison_i,
    input logic [CSB_DEPTH-1:0][   CSB_DEPTH-1:0] older_i,   // [a][b]: a is older than b

    // SEARCH
    // The LQ index and the SQ tail serve the store queue's search only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lcr_fwd_req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output lcr_fwd_rsp_t rsp_o,  // registered, answer to the search of the cycle before (L3)

    // VECTOR WINDOW, same line as the request
    input  logic [LINE_BYTES-1:0] grp_mask_i,
    output logic                  grp_overlap_o  // registered, as rsp_o
);

  `include "lcr_assert.svh"

  localparam int unsigned WORD_BYTES = XLEN / 8;
  localparam int unsigned WINDOW = 2 * WORD_BYTES;  // the load's word and the next one
  localparam int unsigned WORD_IDX_W = LINE_OFF_W - 3;
  localparam int unsigned LAST_WORD = WORDS_PER_LINE - 1;

  // LOAD BYTES
  logic [ WORD_BYTES-1:0] size_mask;
  logic [LINE_ADDR_W-1:0] load_line;
  logic [ WORD_IDX_W-1:0] load_word;
  logic [ WORD_IDX_W-1:0] next_word;  // wraps on the last word, whose bytes are then masked off
  logic [            2:0] load_byte;
  logic                   next_in_line;

  always_comb begin
    case (req_i.size)
      SIZE_B:  size_mask = 8'h01;
      SIZE_H:  size_mask = 8'h03;
      SIZE_W:  size_mask = 8'h0f;
      default: size_mask = 8'hff;
    endcase
  end

  assign load_line    = req_i.paddr[PA_W-1:LINE_OFF_W];
  assign load_word    = req_i.paddr[LINE_OFF_W-1:3];
  assign next_word    = load_word + 1'b1;
  assign load_byte    = req_i.paddr[2:0];
  assign next_in_line = load_word != WORD_IDX_W'(LAST_WORD);

  // WINDOW PER ENTRY
  logic [CSB_DEPTH-1:0][  WINDOW-1:0] hold;  // entry holds window byte
  logic [CSB_DEPTH-1:0][WINDOW*8-1:0] window_data;
  logic [CSB_DEPTH-1:0][  WINDOW-1:0] window_poisoned;

  always_comb begin
    for (int e = 0; e < CSB_DEPTH; e++) begin
      logic                  match;
      logic [WORD_BYTES-1:0] low_mask;
      logic [WORD_BYTES-1:0] high_mask;
      match = req_i.valid && valid_i[e] && line_i[e] == load_line;
      low_mask = mask_i[e][WORD_BYTES*load_word+:WORD_BYTES];
      high_mask = next_in_line ? mask_i[e][WORD_BYTES*next_word+:WORD_BYTES] : '0;
      hold[e] = match ? {high_mask, low_mask} : '0;
      window_data[e] = {data_i[e][XLEN*next_word+:XLEN], data_i[e][XLEN*load_word+:XLEN]};
      window_poisoned[e] = {
        poison_i[e][WORD_BYTES*next_word+:WORD_BYTES], poison_i[e][WORD_BYTES*load_word+:WORD_BYTES]
      };
    end
  end

  // YOUNGEST HOLDER PER BYTE
  logic [WINDOW-1:0][CSB_DEPTH-1:0] pick;
  logic [WINDOW-1:0][          7:0] window_byte;
  logic [WINDOW-1:0]                window_found;
  logic [WINDOW-1:0]                window_poison;

  always_comb begin
    for (int b = 0; b < WINDOW; b++) begin
      window_byte[b]   = '0;
      window_found[b]  = 1'b0;
      window_poison[b] = 1'b0;
      for (int e = 0; e < CSB_DEPTH; e++) begin
        logic younger_holds;
        younger_holds = 1'b0;
        for (int f = 0; f < CSB_DEPTH; f++) begin
          younger_holds = younger_holds | (hold[f][b] & older_i[e][f]);
        end
        pick[b][e]       = hold[e][b] && !younger_holds;
        window_byte[b]   = window_byte[b] | ({8{pick[b][e]}} & window_data[e][8*b+:8]);
        window_found[b]  = window_found[b] | hold[e][b];
        window_poison[b] = window_poison[b] | (pick[b][e] & window_poisoned[e][b]);
      end
    end
  end

  // LOAD-RELATIVE RESULT
  lcr_fwd_rsp_t rsp;

  always_comb begin
    rsp = '0;
    for (int i = 0; i < WORD_BYTES; i++) begin
      logic [3:0] slot;
      slot = 4'(load_byte) + 4'(i);
      rsp.mask[i] = size_mask[i] && window_found[slot];
      rsp.data[8*i+:8] = window_byte[slot];
      rsp.poison = rsp.poison | (rsp.mask[i] & window_poison[slot]);
    end
  end

  // WINDOW OVERLAP
  logic grp_overlap;

  always_comb begin
    grp_overlap = 1'b0;
    for (int e = 0; e < CSB_DEPTH; e++) begin
      grp_overlap = grp_overlap | (req_i.valid && valid_i[e] && line_i[e] == load_line &&
          |(mask_i[e] & grp_mask_i));
    end
  end

  // ANSWER REGISTER
  // The reader takes the answer in L3 straight from these flops, so no path crosses the CSB.
  lcr_fwd_rsp_t rsp_q;
  logic grp_overlap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q         <= '0;
      grp_overlap_q <= 1'b0;
    end else begin
      rsp_q         <= rsp;
      grp_overlap_q <= grp_overlap;
    end
  end

  assign rsp_o         = rsp_q;
  assign grp_overlap_o = grp_overlap_q;

  // ASSERTIONS
  for (genvar b = 0; b < WINDOW; b++) begin : g_check
    `LCR_ASSERT_ONEHOT0(CsbSearchPickOneHot, pick[b])
  end

endmodule
