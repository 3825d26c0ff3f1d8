// Control pipe of the data cache, one op a cycle through tag read, compare and state update.
module lcr_dc_ctrl
  import lcr_pkg::*;
#(
    parameter int unsigned SLOT_W = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // DRAIN TAG CHECK
    input  logic                   check_valid_i,
    output logic                   check_ready_o,
    input  logic [     SLOT_W-1:0] check_slot_i,
    input  logic [LINE_ADDR_W-1:0] check_line_i,
    output logic                   result_valid_o,
    output logic [     SLOT_W-1:0] result_slot_o,
    output logic                   result_hit_o,
    output logic [      WAY_W-1:0] result_way_o,

    // TAGS AND STATE
    output logic                      tag_rd_valid_o,
    output logic      [    SET_W-1:0] tag_rd_set_o,
    input  logic      [TAG_ROW_W-1:0] tag_row_i,
    output logic      [    SET_W-1:0] state_set_o,
    input  lcr_mesi_e [     WAYS-1:0] state_i,
    output logic                      state_wr_valid_o,
    output logic      [    SET_W-1:0] state_wr_set_o,
    output logic      [    WAY_W-1:0] state_wr_way_o,
    output lcr_mesi_e                 state_wr_state_o,
    output logic                      tag_wr_valid_o,
    output logic      [    SET_W-1:0] tag_wr_set_o,
    output logic      [TAG_ROW_W-1:0] tag_wr_row_o
);

  `include "lcr_assert.svh"

  // Ops of the pipe. Fills, probes, scrubs and atomics take C0 ahead of the drain in that order.
  typedef enum logic [0:0] {CTRL_DRAIN_CHECK = 1'b0} ctrl_op_e;

  typedef struct packed {
    logic valid;
    ctrl_op_e op;
    logic [SLOT_W-1:0] slot;
    logic [LINE_ADDR_W-1:0] line;
  } ctrl_stage_t;

  ctrl_stage_t c0;
  ctrl_stage_t c1_q;
  ctrl_stage_t c2_q;
  logic [TAG_ROW_W-1:0] c2_row_q;

  logic [SET_W-1:0] c2_set;
  logic [TAG_W-1:0] c2_tag;
  logic [WAYS-1:0] match;
  logic [WAY_W-1:0] way;
  lcr_mesi_e way_state;
  logic hit;

  // C0 SELECT
  // No op writes tags yet. Fills and scrubs will drive this port, and a tag write holds C0
  // because the control copy has one port.
  assign tag_wr_valid_o = 1'b0;
  assign tag_wr_set_o   = '0;
  assign tag_wr_row_o   = '0;

  assign check_ready_o  = !tag_wr_valid_o;

  always_comb begin
    c0 = '0;
    if (check_valid_i && check_ready_o) begin
      c0.valid = 1'b1;
      c0.op    = CTRL_DRAIN_CHECK;
      c0.slot  = check_slot_i;
      c0.line  = check_line_i;
    end
  end

  assign tag_rd_valid_o = c0.valid;
  assign tag_rd_set_o   = c0.line[SET_W-1:0];

  // C1 ROW CAPTURE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_q <= '0;
      c2_q <= '0;
    end else begin
      c1_q <= c0;
      c2_q <= c1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_q.valid) begin
      c2_row_q <= tag_row_i;
    end
  end

  // C2 COMPARE
  // The control pipe compares corrected tags, which the load pipes cannot afford. A way with an
  // uncorrectable tag never matches.
  assign c2_set = c2_q.line[SET_W-1:0];
  assign c2_tag = c2_q.line[LINE_ADDR_W-1:SET_W];
  assign state_set_o = c2_set;

  for (genvar way_index = 0; way_index < WAYS; way_index++) begin : g_way
    logic [TAG_CW_W-1:0] codeword;
    logic [TAG_W-1:0] corrected_tag;
    logic double_error;

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the corrected tag and the uncorrectable flag matter until scrubs are built.
    logic [TAG_ECC_W-1:0] syndrome;
    logic [TAG_ECC_W-1:0] corrected_check;
    logic single_error;
    /* verilator lint_on UNUSEDSIGNAL */

    assign codeword = c2_row_q[way_index*TAG_CW_W+:TAG_CW_W];

    lcr_ecc_dec #(
        .DATA_W(TAG_W)
    ) u_dec (
        .data_i        (codeword[TAG_W-1:0]),
        .check_i       (codeword[TAG_CW_W-1:TAG_W]),
        .syndrome_o    (syndrome),
        .data_o        (corrected_tag),
        .check_o       (corrected_check),
        .single_error_o(single_error),
        .double_error_o(double_error)
    );

    assign match[way_index] = state_i[way_index] != MESI_I && !double_error && corrected_tag == c2_tag;
  end

  always_comb begin
    way = '0;
    for (int way_index = 0; way_index < WAYS; way_index++) begin
      if (match[way_index]) begin
        way |= WAY_W'(way_index);
      end
    end
  end

  assign way_state = state_i[way];
  assign hit = |match && (way_state == MESI_E || way_state == MESI_M);

  // STATE UPDATE
  // E turns into M silently on the drain's tag check, before any data is written.
  assign state_wr_valid_o = c2_q.valid && c2_q.op == CTRL_DRAIN_CHECK && hit && way_state == MESI_E;
  assign state_wr_set_o = c2_set;
  assign state_wr_way_o = way;
  assign state_wr_state_o = MESI_M;

  // RESULT
  assign result_valid_o = c2_q.valid && c2_q.op == CTRL_DRAIN_CHECK;
  assign result_slot_o = c2_q.slot;
  assign result_hit_o = hit;
  assign result_way_o = way;

  // ASSERTIONS
  `LCR_ASSERT_KNOWN(a_c0_known, c0.valid)
  `LCR_ASSERT(a_match_onehot, c2_q.valid |-> $onehot0(match))
  `LCR_ASSERT(a_result_known, result_valid_o |-> !$isunknown({result_hit_o, result_way_o}))
  `LCR_COVER(c_check_e, state_wr_valid_o)
  `LCR_COVER(c_check_m, result_valid_o && hit && way_state == MESI_M)
  `LCR_COVER(c_check_s, result_valid_o && |match && way_state == MESI_S)
  `LCR_COVER(c_check_miss, result_valid_o && !(|match))
  `LCR_COVER(c_back_to_back, c1_q.valid && c2_q.valid)

endmodule
