// Next two positions of the element sequence and the accesses that they make.
module lcr_vseq_gen_elem
  import lcr_pkg::*;
  import lcr_vseq_pkg::*;
(
    input logic clk_i,  // assertions only
    input logic rst_ni,

    // SEQUENCE
    input logic   [   VL_W-1:0] elem_i,
    input logic   [FIELD_W-1:0] field_i,
    input va_t                  elem_va_i,   // field 0 of the element
    input epoch_t               epoch_i,
    input va_t                  prep_step_i, // step times the weight of the next vstart bit

    // OPERATION
    input logic                  store_i,
    input logic                  indexed_i,
    input logic    [        1:0] dlog_i,
    input logic    [        1:0] ilog_i,
    input logic    [FIELD_W-1:0] nf_i,
    input logic                  multi_row_i,
    input logic    [   VL_W-1:0] evl_i,
    input logic                  vm_i,
    input logic    [ VREG_W-1:0] vs2_i,
    input xword_t                base_i,
    input xword_t                step_i,
    input xword_t                step2_i,
    input sq_idx_t               sq_tail_i,

    // BUFFERS
    input logic [       3:0]             rd_done_i,      // rows read in full
    input logic [  VLEN-1:0]             mask_i,
    input logic [       1:0]             index_valid_i,
    input logic [       1:0][VREG_W-1:0] index_reg_i,
    input logic [       1:0][  VLEN-1:0] index_i,
    input logic [       1:0][ VBYTE_W:0] index_pos_i,    // the element and the one after it
    input logic [FIELDS-1:0][  VLEN-1:0] rows_i,

    // POSITIONS
    output logic               in0_o,      // position 0 lies below evl
    output logic               ready0_o,
    output logic               ready1_o,
    output logic               active0_o,
    output logic               active1_o,
    output logic               ends0_o,    // position 0 is the last of its element
    output logic               ends1_o,
    output logic [   VL_W-1:0] elem1_o,
    output logic [FIELD_W-1:0] field1_o,

    // INDEX REGISTERS
    output logic [VREG_W-1:0] index_need_o,      // the index register of position 0
    output logic              index_has_o,
    output logic [VREG_W-1:0] index_ahead_o,     // the one after it
    output logic              index_has_ahead_o,

    // ACCESSES
    output lcr_vacc_t access0_o,
    output lcr_vacc_t access1_o,
    output va_t       va_plus1_o,  // field 0 of the next element
    output va_t       va_plus2_o,  // field 0 of the element after it
    output va_t       va_prep_o
);

  `include "lcr_assert.svh"

  typedef logic [VREG_W-1:0] vreg_t;

  function automatic logic [2:0] row_of(logic [VL_W-1:0] elem, logic [1:0] dlog);
    return 3'(elem >> (VBYTE_W - 32'(dlog)));
  endfunction

  // With more than one row there are at most four fields, and odd rows use the upper four buffers.
  function automatic logic [FIELD_W-1:0] buf_sel(logic multi, logic odd_row,
                                                 logic [FIELD_W-1:0] field);
    return multi ? {odd_row, field[1:0]} : field;
  endfunction

  function automatic vreg_t index_reg_of(vreg_t vs2, logic [VL_W-1:0] elem, logic [1:0] ilog);
    logic [VL_W+2:0] pos;
    pos = (VL_W + 3)'(elem) << ilog;
    return vs2 + vreg_t'(pos >> VBYTE_W);
  endfunction

  // Both index buffers are read at the byte and the parity picks between them last.
  function automatic xword_t index_value(logic [1:0][VLEN-1:0] data, logic [VBYTE_W:0] pos,
                                         logic [1:0] ilog);
    xword_t raw_even;
    xword_t raw_odd;
    xword_t raw;
    xword_t value;
    raw_even = xword_t'(data[0] >> (8 * 32'(pos[VBYTE_W-1:0])));
    raw_odd = xword_t'(data[1] >> (8 * 32'(pos[VBYTE_W-1:0])));
    raw = pos[VBYTE_W] ? raw_odd : raw_even;
    case (ilog)
      2'd0: value = {56'd0, raw[7:0]};
      2'd1: value = {48'd0, raw[15:0]};
      2'd2: value = {32'd0, raw[31:0]};
      default: value = raw;
    endcase
    return value;
  endfunction

  // THE NEXT TWO POSITIONS
  // A position is one field of an active element or a whole inactive element. The second position is the
  // next field of the same element or field 0 of the next element. Both are worked out in full and chosen
  // last, so the mask lookup of the first position does not sit in front of the second one's index and add.
  logic [VL_W-1:0] elem_next;
  logic [VL_W-1:0] elem1;
  logic [FIELD_W-1:0] field1;
  logic [2:0] row0;
  logic [2:0] row_next;
  logic [2:0] row1;
  logic in0;
  logic in_next;
  logic in1;
  logic active0;
  logic active_next;
  logic active1;
  logic ends0;
  logic ends1;
  logic [VLEN-1:0] mask_next;
  vreg_t index_need0;
  vreg_t index_need_next;
  vreg_t index_ahead;
  logic index_has0;
  logic index_has_next;
  logic index_has1;
  logic index_has_ahead;
  logic ready0;
  logic ready1;

  assign elem_next = elem_i + 1'b1;
  assign mask_next = mask_i >> 1;

  assign in0 = elem_i < evl_i;
  assign row0 = row_of(elem_i, dlog_i);
  assign active0 = vm_i || mask_i[elem_i[VL_W-2:0]];
  assign ends0 = !active0 || field_i == nf_i;

  assign in_next = elem_next < evl_i;
  assign row_next = row_of(elem_next, dlog_i);
  assign active_next = vm_i || mask_next[elem_i[VL_W-2:0]];

  assign elem1 = ends0 ? elem_next : elem_i;
  assign field1 = ends0 ? '0 : field_i + 1'b1;
  assign in1 = ends0 ? in_next : in0;
  assign row1 = ends0 ? row_next : row0;
  assign active1 = !ends0 || active_next;
  assign ends1 = !active1 || (ends0 ? nf_i == '0 : field_i + 1'b1 == nf_i);

  assign index_need0 = index_reg_of(vs2_i, elem_i, ilog_i);
  assign index_need_next = index_reg_of(vs2_i, elem_next, ilog_i);
  assign index_ahead = index_need0 + 1'b1;
  assign index_has0 = index_valid_i[index_need0[0]] && index_reg_i[index_need0[0]] == index_need0;
  assign index_has_next = index_valid_i[index_need_next[0]] &&
      index_reg_i[index_need_next[0]] == index_need_next;
  assign index_has1 = ends0 ? index_has_next : index_has0;
  assign index_has_ahead = index_valid_i[index_ahead[0]] && index_reg_i[index_ahead[0]] == index_ahead;

  assign ready0 = in0 && {1'b0, row0} < rd_done_i && (!active0 || !indexed_i || index_has0);
  assign ready1 = in1 && {1'b0, row1} < rd_done_i && (!active1 || !indexed_i || index_has1);

  // ACCESSES OF THE TWO POSITIONS
  xword_t index0;
  xword_t index_next;
  va_t field_offset0;
  va_t field_offset_same;  // next field of the same element
  va_t field_base;
  va_t field_index;
  va_t va0_sum;
  va_t va0_carry;
  va_t same_sum;
  va_t same_carry;
  va_t va_index_next;
  va_t va_plus1;
  va_t va_plus2;
  va_t va_prep;
  va_t va0;
  va_t va1_same;
  va_t va1_next;
  lcr_vacc_t access0;
  lcr_vacc_t access1;

  assign index0 = index_value(index_i, index_pos_i[0], ilog_i);
  assign index_next = index_value(index_i, index_pos_i[1], ilog_i);
  assign field_offset0 = va_t'(field_i) << dlog_i;
  assign field_offset_same = (va_t'(field_i) + va_t'(1)) << dlog_i;

  // Indexed forms add base, index and field offset, the others the element address and the field offset. The
  // three inputs are reduced to two by carry-save, so each access has a single carry chain.
  assign field_base = indexed_i ? base_i : elem_va_i;
  assign field_index = indexed_i ? index0 : '0;
  assign va0_sum = field_base ^ field_index ^ field_offset0;
  assign va0_carry = ((field_base & field_index) | (field_base & field_offset0) |
                      (field_index & field_offset0)) << 1;
  assign same_sum = field_base ^ field_index ^ field_offset_same;
  assign same_carry = ((field_base & field_index) | (field_base & field_offset_same) |
                       (field_index & field_offset_same)) << 1;

  lcr_prefix_add #(
      .WIDTH(VA_W)
  ) u_add_va0 (
      .a_i    (va0_sum),
      .b_i    (va0_carry),
      .carry_i(1'b0),
      .sum_o  (va0)
  );

  lcr_prefix_add #(
      .WIDTH(VA_W)
  ) u_add_same (
      .a_i    (same_sum),
      .b_i    (same_carry),
      .carry_i(1'b0),
      .sum_o  (va1_same)
  );

  lcr_prefix_add #(
      .WIDTH(VA_W)
  ) u_add_index_next (
      .a_i    (base_i),
      .b_i    (index_next),
      .carry_i(1'b0),
      .sum_o  (va_index_next)
  );

  lcr_prefix_add #(
      .WIDTH(VA_W)
  ) u_add_plus1 (
      .a_i    (elem_va_i),
      .b_i    (step_i),
      .carry_i(1'b0),
      .sum_o  (va_plus1)
  );

  lcr_prefix_add #(
      .WIDTH(VA_W)
  ) u_add_plus2 (
      .a_i    (elem_va_i),
      .b_i    (step2_i),
      .carry_i(1'b0),
      .sum_o  (va_plus2)
  );

  lcr_prefix_add #(
      .WIDTH(VA_W)
  ) u_add_prep (
      .a_i    (elem_va_i),
      .b_i    (prep_step_i),
      .carry_i(1'b0),
      .sum_o  (va_prep)
  );

  assign va1_next = indexed_i ? va_index_next : va_plus1;

  always_comb begin
    access0 = '0;
    access0.is_store = store_i;
    access0.epoch = epoch_i;
    access0.size = lcr_size_e'(dlog_i);
    access0.sq_tail = sq_tail_i;
    access0.elem = elem_i;
    access0.field = field_i;
    access0.row = row0;
    access0.elem_va = elem_va_i;
    access0.vbyte = VBYTE_W'(elem_i << dlog_i);
    access0.st_data =
        xword_t'(rows_i[buf_sel(multi_row_i, row0[0], field_i)] >> (8 * 32'(access0.vbyte)));
    access0.va = va0;

    // The second access is a load, so it carries no store bytes.
    access1 = access0;
    access1.elem = elem1;
    access1.field = field1;
    access1.row = row1;
    access1.elem_va = ends0 ? va_plus1 : elem_va_i;
    access1.vbyte = ends0 ? VBYTE_W'(elem_next << dlog_i) : access0.vbyte;
    access1.st_data = '0;
    access1.va = ends0 ? va1_next : va1_same;
  end

  // OUTPUTS
  assign in0_o = in0;
  assign ready0_o = ready0;
  assign ready1_o = ready1;
  assign active0_o = active0;
  assign active1_o = active1;
  assign ends0_o = ends0;
  assign ends1_o = ends1;
  assign elem1_o = elem1;
  assign field1_o = field1;
  assign index_need_o = index_need0;
  assign index_has_o = index_has0;
  assign index_ahead_o = index_ahead;
  assign index_has_ahead_o = index_has_ahead;
  assign access0_o = access0;
  assign access1_o = access1;
  assign va_plus1_o = va_plus1;
  assign va_plus2_o = va_plus2;
  assign va_prep_o = va_prep;

  // ASSERTIONS
  `LCR_ASSERT(a_va0_sum, !$isunknown({field_base, field_index, field_offset0})
                         |-> va0 == field_base + field_index + field_offset0)
  `LCR_ASSERT(a_same_sum, !$isunknown({field_base, field_index, field_offset_same})
                          |-> va1_same == field_base + field_index + field_offset_same)

endmodule
