// Address add and access range checks of one issue slot.
module lcr_agu
  import lcr_pkg::*;
(
    input  xword_t           base_i,
    input  logic      [11:0] imm_i,
    input  logic             use_va_i,      // take va_i instead of the sum
    input  va_t              va_i,
    input  lcr_size_e        size_i,
    output va_t              va_o,
    output logic      [ 7:0] byte_mask_o,   // access bytes, load-relative
    output logic             misaligned_o,
    output logic             line_cross_o
);

  `include "lcr_assert.svh"

  localparam int unsigned IMM_W = 12;
  localparam int unsigned HIGH_W = XLEN - IMM_W;
  localparam int unsigned WORD_OFF_W = 3;

  localparam int unsigned LEVELS = $clog2(HIGH_W);

  typedef logic [HIGH_W-1:0] high_t;

  logic  [       IMM_W:0] low_sum;
  high_t                  base_high;
  high_t                  high_up_flip;
  high_t                  high_down_flip;
  logic  [           1:0] high_select;  // imm sign, low carry
  logic  [    HIGH_W-1:0] high_sum;
  logic  [      XLEN-1:0] sum;
  logic  [WORD_OFF_W-1:0] size_mask;
  logic  [  LINE_OFF_W:0] last_byte;

  // ADD
  // The upper bits are base, base + 1 or base - 1, picked by the low carry and the sign of imm. Both neighbours
  // are built as prefix XORs rather than adders, so synthesis cannot share them into one carry chain behind the
  // low add, where the base arrives late from the bypass network.
  assign low_sum   = {1'b0, base_i[IMM_W-1:0]} + {1'b0, imm_i};
  assign base_high = base_i[XLEN-1:IMM_W];

  // The bits that flip when one is added are bit 0 and every bit above a run of ones from bit 0 (of zeros for
  // the decrement), found by a log-depth prefix AND. Each level is kept, because synthesis otherwise folds the
  // prefix into a chain whenever the path shows a little slack, and the chain fails after the next change.
  high_t up_ones  [LEVELS+1];
  high_t down_ones[LEVELS+1];

  assign up_ones[0]   = base_high;
  assign down_ones[0] = ~base_high;

  for (genvar level = 0; level < LEVELS; level++) begin : g_prefix
    localparam high_t LOW_FILL = (high_t'(1) << (1 << level)) - high_t'(1);
    (* keep *)high_t up_next;
    (* keep *)high_t down_next;

    assign up_next = up_ones[level] & ((up_ones[level] << (1 << level)) | LOW_FILL);
    assign down_next = down_ones[level] & ((down_ones[level] << (1 << level)) | LOW_FILL);
    assign up_ones[level+1] = up_next;
    assign down_ones[level+1] = down_next;
  end

  assign high_up_flip = {up_ones[LEVELS][HIGH_W-2:0], 1'b1};
  assign high_down_flip = {down_ones[LEVELS][HIGH_W-2:0], 1'b1};

  assign high_select = {imm_i[IMM_W-1], low_sum[IMM_W]};

  always_comb begin
    case (high_select)
      2'b01:   high_sum = base_high ^ high_up_flip;
      2'b10:   high_sum = base_high ^ high_down_flip;
      default: high_sum = base_high;
    endcase
  end

  assign sum  = {high_sum, low_sum[IMM_W-1:0]};
  assign va_o = use_va_i ? va_i : sum;

  // RANGE
  // The size comes from an LQ or SQ entry that holds no value before its first write, and the pipes
  // check it only while their stage is valid. A table lookup keeps that unused X out of a unique case
  // and adds nothing to the split decision that waits for it.
  localparam logic [3:0][WORD_OFF_W-1:0] SIZE_MASKS = {3'd7, 3'd3, 3'd1, 3'd0};
  localparam logic [3:0][7:0] BYTE_MASKS = {8'hff, 8'h0f, 8'h03, 8'h01};

  assign size_mask = SIZE_MASKS[size_i];
  assign byte_mask_o = BYTE_MASKS[size_i];

  assign misaligned_o = |(va_o[WORD_OFF_W-1:0] & size_mask);
  assign last_byte = {1'b0, va_o[LINE_OFF_W-1:0]} + {{(LINE_OFF_W + 1 - WORD_OFF_W) {1'b0}}, size_mask};
  assign line_cross_o = last_byte[LINE_OFF_W];

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  always_comb begin
    if (!$isunknown({va_o, size_i})) begin
      `LCR_ASSERT_I(a_cross_misaligned, !line_cross_o || misaligned_o)
    end
  end
`endif

endmodule
