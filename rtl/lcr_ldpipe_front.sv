// L0 of one load pipe: source select, address, split halves and the tag read.
module lcr_ldpipe_front
  import lcr_pkg::*;
  import lcr_ldpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ISSUE
    input  lcr_replay_pick_t replay_pick_i,
    input  logic             ld_issue_valid_i,
    output logic             ld_issue_ready_o,
    input  lcr_ld_issue_t    ld_issue_i,

    // LQ READ
    output lq_idx_t   lq_rd_idx_o,
    input  rob_idx_t  lq_rd_rob_idx_i,
    input  lcr_size_e lq_rd_size_i,
    input  logic      lq_rd_zero_ext_i,
    input  sq_idx_t   lq_rd_sq_tail_i,
    input  va_t       lq_rd_va_i,
    input  pa_t       lq_rd_pa_i,
    input  logic      lq_rd_pa_valid_i,
    input  logic      lq_rd_split_high_i,

    input rob_idx_t rob_head_i,
    input va_t      split_va_i,  // next line, left by the low half of a split load

    output lcr_dc_tag_req_t dc_tag_req_o,
    output logic            l0_valid_o,
    output l1_op_t          l1_op_o
);

  `include "lcr_assert.svh"

  localparam int unsigned BANK_W = $clog2(BANKS);

  // SOURCE
  logic              l0_valid;
  logic              l0_replay;
  lq_idx_t           l0_lq_idx;
  xword_t            l0_base;
  logic       [11:0] l0_imm;
  logic              l0_base_poison;
  va_t               l0_va;
  byte_mask_t        l0_byte_mask;
  logic              l0_misaligned;
  logic              l0_line_cross;

  lcr_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .replay_pick_i   (replay_pick_i),
      .ld_issue_valid_i(ld_issue_valid_i),
      .ld_issue_ready_o(ld_issue_ready_o),
      .ld_issue_i      (ld_issue_i),
      .l0_valid_o      (l0_valid),
      .l0_replay_o     (l0_replay),
      .l0_lq_idx_o     (l0_lq_idx),
      .l0_base_o       (l0_base),
      .l0_imm_o        (l0_imm),
      .l0_base_poison_o(l0_base_poison)
  );

  assign lq_rd_idx_o = l0_lq_idx;
  assign l0_valid_o  = l0_valid;

  // Replays take the VA recorded by their first pass.
  lcr_agu u_agu (
      .base_i      (l0_base),
      .imm_i       (l0_imm),
      .use_va_i    (l0_replay),
      .va_i        (lq_rd_va_i),
      .size_i      (lq_rd_size_i),
      .va_o        (l0_va),
      .byte_mask_o (l0_byte_mask),
      .misaligned_o(l0_misaligned),
      .line_cross_o(l0_line_cross)
  );

  // SPLIT HALVES
  // A line-crossing load reads its two halves in two passes, low half first. Each half is read as
  // the aligned word or doubleword that holds it, chosen so that PMP sees no byte of another 4-byte
  // grain. The low half keeps the load's page, so only its PA offset changes in L1. The high half
  // comes only from a replay on the same pipe, and takes the next line's VA that the low half left
  // in the split buffer, which keeps the line increment out of L0.
  logic                        l0_split_high;
  logic       [  LINE_OFF_W:0] l0_replay_end;  // last byte of the LQ VA, counted from the line
  logic                        l0_replay_cross;
  logic       [LINE_OFF_W-1:0] l0_offset;
  logic       [  LINE_OFF_W:0] l0_end;  // one past the last byte, counted from the line
  lcr_size_e                   l0_access_size;
  byte_mask_t                  l0_access_mask;
  logic       [     SET_W-1:0] l0_set;

  logic                        l0_split;

  // The LQ reads the address fields of a replay by the registered pick alone, and the high half is
  // told from them, so that neither the issue port's LQ index nor its address add reaches the VA and
  // set selects. Only a crossing load at the ROB head ever has its high half pending.
  assign l0_split = l0_line_cross && lq_rd_rob_idx_i == rob_head_i;
  assign l0_replay_end = {1'b0, lq_rd_va_i[LINE_OFF_W-1:0]} +
      (LINE_OFF_W + 1)'((1 << lq_rd_size_i) - 1);
  assign l0_replay_cross = l0_replay_end[LINE_OFF_W];
  assign l0_split_high = l0_replay && lq_rd_split_high_i;
  assign l0_offset = l0_va[LINE_OFF_W-1:0];
  assign l0_end = {1'b0, l0_offset} + (LINE_OFF_W + 1)'(1 << lq_rd_size_i);

  always_comb begin
    l0_access_size = lq_rd_size_i;
    l0_access_mask = l0_byte_mask;
    if (l0_split) begin
      if (l0_split_high) begin
        l0_access_size = (l0_end <= (LINE_OFF_W + 1)'(LINE_BYTES + 4)) ? SIZE_W : SIZE_D;
      end else begin
        l0_access_size = l0_offset[2] ? SIZE_W : SIZE_D;
      end
      l0_access_mask = (l0_access_size == SIZE_W) ? 8'h0f : 8'hff;
    end
  end

  assign l0_set = l0_split_high ? split_va_i[LINE_OFF_W+:SET_W] : l0_va[LINE_OFF_W+:SET_W];

  // Banks of the access for the drain's forecast. A split half reads one aligned word or doubleword, of bank 0
  // for the high half. Whether the access spills into the next bank is decided last, because it waits for
  // the LQ read of the size and for the split, which compares the LQ's ROB index with the head.
  logic [BANK_W-1:0] l0_first_bank;
  logic              l0_spill;
  logic [ BANKS-1:0] l0_banks;

  always_comb begin
    case (lq_rd_size_i)
      SIZE_B:  l0_spill = 1'b0;
      SIZE_H:  l0_spill = l0_offset[2:0] == 3'd7;
      SIZE_W:  l0_spill = l0_offset[2:0] > 3'd4;
      default: l0_spill = l0_offset[2:0] != 3'd0;
    endcase
  end

  assign l0_first_bank = l0_split_high ? '0 : l0_offset[3+:BANK_W];
  assign l0_banks = (BANKS'(1) << l0_first_bank) |
      ({BANKS{l0_spill && !l0_split && !l0_split_high}} & (BANKS'(1) << (l0_first_bank + BANK_W'(1))));

  // The tag read is not held back by a flush in the same cycle, to keep the flush compare off the RAM enable.
  // A crossing load that waits for the ROB head reads the tags too, so that the LQ read stays off the enable.
  assign dc_tag_req_o.valid = l0_valid && !l0_base_poison;
  assign dc_tag_req_o.set = l0_set;
  assign dc_tag_req_o.banks = l0_banks;

  // L1 RECORD
  always_comb begin
    l1_op_o.op.lq_idx     = l0_lq_idx;
    l1_op_o.op.rob_idx    = lq_rd_rob_idx_i;
    l1_op_o.op.size       = lq_rd_size_i;
    l1_op_o.op.zero_ext   = lq_rd_zero_ext_i;
    l1_op_o.op.va         = l0_split_high ? split_va_i : l0_va;
    l1_op_o.op.pa         = lq_rd_pa_i;
    l1_op_o.op.byte_mask  = l0_access_mask;
    l1_op_o.op.split      = l0_split;
    l1_op_o.op.split_high = l0_split_high;
    l1_op_o.sq_tail       = lq_rd_sq_tail_i;
    l1_op_o.pa_valid      = l0_replay && lq_rd_pa_valid_i && !l0_replay_cross;
    l1_op_o.misaligned    = l0_misaligned;
    l1_op_o.line_cross    = l0_line_cross && !l0_split;
    l1_op_o.load_va       = l0_va;
    l1_op_o.access_size   = l0_access_size;
    l1_op_o.poison        = l0_base_poison;
  end

  // ASSERTIONS
  `LCR_ASSERT_KNOWN(a_l0_valid_known, l0_valid)
  `LCR_ASSERT_KNOWN(a_lq_read_known, l0_valid ? {lq_rd_rob_idx_i, lq_rd_size_i} : '0)
  `LCR_ASSERT_KNOWN(a_lq_va_known, l0_valid && l0_replay ? lq_rd_va_i : '0)
  `LCR_ASSERT(a_high_half_at_head,
              l0_split_high |-> l0_replay_cross && lq_rd_rob_idx_i == rob_head_i && l0_split)

  `LCR_COVER(c_replay_pass, l0_valid && l0_replay)

endmodule
