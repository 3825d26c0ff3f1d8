// VRF side of the element sequencer: reads, the mask, index and row buffers, and row write data.
module lcr_vseq_gen_vrf
  import lcr_pkg::*;
  import lcr_vseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // OPERATION
    input logic               start_i,       // counters start at the first row
    input logic [        2:0] start_row_i,
    input logic               active_i,      // an operation runs
    input logic               mask_phase_i,  // the mask is read first
    input logic               rows_phase_i,  // rows may be read
    input logic               run_i,         // accesses issue
    input logic               dead_i,        // queued responses belong to no operation
    input logic               stop_i,        // an access faults in this cycle
    input logic               store_i,
    input logic               indexed_i,
    input logic [        1:0] dlog_i,
    input logic [FIELD_W-1:0] nf_i,
    input logic [        1:0] rlog_i,
    input logic               multi_row_i,
    input logic [        3:0] rows_i,
    input logic [ VREG_W-1:0] vd_i,
    input logic [ VREG_W-1:0] vd_old_i,
    input logic [ VREG_W-1:0] vmask_i,
    input logic [ VREG_W-1:0] ilast_i,       // last index register

    // SEQUENCE
    input logic               stopped_i,
    input logic [   VL_W-1:0] stop_elem_i,
    input logic [FIELD_W-1:0] stop_field_i,
    input logic [        2:0] stop_row_i,
    input logic [        3:0] wr_row_i,
    input logic [FIELD_W-1:0] wr_field_i,
    input logic               in0_i,
    input logic [ VREG_W-1:0] index_need_i,
    input logic               index_has_i,
    input logic [ VREG_W-1:0] index_ahead_i,
    input logic               index_has_ahead_i,

    // LOADED ELEMENTS
    input logic      load_a_i,
    input lcr_vacc_t load_a_acc_i,
    input xword_t    load_a_data_i,
    input logic      load_b_i,       // the younger of a pair
    input lcr_vacc_t load_b_acc_i,
    input xword_t    load_b_data_i,

    // VRF
    output logic                       vrf_rd_valid_o,
    input  logic                       vrf_rd_ready_i,
    output lcr_vrf_rd_req_t            vrf_rd_o,
    input  logic                       vrf_rd_rsp_valid_i,
    input  logic            [VLEN-1:0] vrf_rd_rsp_data_i,
    output lcr_vrf_wr_t                vrf_wr_o,

    // BUFFERS
    output logic [   VLEN-1:0]             mask_o,
    output logic                           mask_loaded_o,  // the mask answer arrives
    output logic [        1:0]             index_valid_o,
    output logic [        1:0][VREG_W-1:0] index_reg_o,
    output logic [        1:0][  VLEN-1:0] index_o,
    output logic [        3:0]             rd_done_o,      // rows read in full
    output logic [FIELD_W-1:0]             repair_done_o,  // repair fields answered
    output logic [ FIELDS-1:0][  VLEN-1:0] rows_o
);

  `include "lcr_assert.svh"

  localparam int unsigned TAGS = 8;
  localparam int unsigned TAG_PTR_W = 3;
  localparam int unsigned ROW_W = 4;  // row count, up to 8

  typedef logic [VREG_W-1:0] vreg_t;
  typedef logic [ROW_W-1:0] row_cnt_t;

  typedef enum logic [1:0] {
    TAG_MASK   = 2'd0,
    TAG_ROW    = 2'd1,
    TAG_INDEX  = 2'd2,
    TAG_REPAIR = 2'd3
  } tag_kind_e;

  // Where a VRF read response goes
  typedef struct packed {
    logic               live;
    tag_kind_e          kind;
    logic [FIELD_W-1:0] bsel;  // row buffer
    logic               last;  // last field of its row
    vreg_t              ireg;  // index register
  } tag_t;

  // With more than one row there are at most four fields, and odd rows use the upper four buffers.
  function automatic logic [FIELD_W-1:0] buf_sel(logic multi, logic odd_row,
                                                 logic [FIELD_W-1:0] field);
    return multi ? {odd_row, field[1:0]} : field;
  endfunction

  // COUNTERS AND BUFFERS
  row_cnt_t rd_row_q, rd_row_d;  // next row to request
  logic [FIELD_W-1:0] rd_field_q, rd_field_d;
  row_cnt_t rd_done_q, rd_done_d;
  logic [FIELD_W-1:0] repair_req_q, repair_req_d;
  logic [FIELD_W-1:0] repair_rsp_q, repair_rsp_d;

  logic [FIELDS-1:0][VLEN-1:0] buf_q, buf_d;
  logic [VLEN-1:0] mask_q, mask_d;
  logic mask_asked_q, mask_asked_d;
  logic [1:0][VLEN-1:0] index_q, index_d;  // even and odd index registers
  vreg_t [1:0] index_reg_q, index_reg_d;
  logic [1:0] index_valid_q, index_valid_d;
  logic [1:0] index_pend_q, index_pend_d;

  // Request register and tag queue
  logic rq_valid_q, rq_valid_d;
  vreg_t rq_reg_q, rq_reg_d;
  tag_t rq_tag_q, rq_tag_d;
  tag_t [TAGS-1:0] tag_q, tag_d;
  logic [TAG_PTR_W-1:0] tag_wr_q, tag_wr_d;
  logic [TAG_PTR_W-1:0] tag_rd_q, tag_rd_d;
  logic [TAG_PTR_W:0] tag_cnt_q, tag_cnt_d;

  // READ REQUESTS
  // In priority order: mask, repair, the index the next element needs, rows, the index after it.
  logic  rd_state;
  vreg_t rd_reg;
  tag_t  rd_tag;
  logic  rd_load;
  logic  rd_fire;
  logic  want_mask;
  logic  want_repair;
  logic  want_index;
  logic  want_row;
  logic  want_ahead;

  assign rd_fire = rq_valid_q && vrf_rd_ready_i;
  assign rd_load = (!rq_valid_q || vrf_rd_ready_i) && 32'(tag_cnt_q) + 32'(rq_valid_q) < TAGS;

  assign want_mask = mask_phase_i && !mask_asked_q;
  assign want_repair = run_i && stopped_i && !store_i && repair_req_q != stop_field_i;
  assign want_index = run_i && !stopped_i && indexed_i && in0_i && !index_has_i &&
      !index_pend_q[index_need_i[0]];
  assign want_row = rows_phase_i && !want_mask && rd_row_q < rows_i &&
      32'(rd_row_q) < 32'(wr_row_i) + 2 && !(store_i && stopped_i);
  assign want_ahead = run_i && !stopped_i && indexed_i && in0_i && index_ahead_i <= ilast_i &&
      index_ahead_i > index_need_i && !index_has_ahead_i && !index_pend_q[index_ahead_i[0]];

  always_comb begin
    rd_state = 1'b0;
    rd_reg = vmask_i;
    rd_tag = '0;
    rd_tag.live = 1'b1;
    if (rd_load) begin
      if (want_mask) begin
        rd_state = 1'b1;
        rd_tag.kind = TAG_MASK;
      end else if (want_repair) begin
        rd_state = 1'b1;
        rd_reg = vd_old_i + (vreg_t'(repair_req_q) << rlog_i) + vreg_t'(stop_row_i);
        rd_tag.kind = TAG_REPAIR;
        rd_tag.bsel = buf_sel(multi_row_i, stop_row_i[0], repair_req_q);
      end else if (want_index) begin
        rd_state = 1'b1;
        rd_reg = index_need_i;
        rd_tag.kind = TAG_INDEX;
        rd_tag.ireg = index_need_i;
      end else if (want_row) begin
        rd_state = 1'b1;
        rd_reg = (store_i ? vd_i : vd_old_i) + (vreg_t'(rd_field_q) << rlog_i) + vreg_t'(rd_row_q);
        rd_tag.kind = TAG_ROW;
        rd_tag.bsel = buf_sel(multi_row_i, rd_row_q[0], rd_field_q);
        rd_tag.last = rd_field_q == nf_i;
      end else if (want_ahead) begin
        rd_state = 1'b1;
        rd_reg = index_ahead_i;
        rd_tag.kind = TAG_INDEX;
        rd_tag.ireg = index_ahead_i;
      end
    end
  end

  assign vrf_rd_valid_o = rq_valid_q;
  assign vrf_rd_o.vreg  = rq_reg_q;

  // Response and its tag
  tag_t rsp_tag;
  logic rsp_live;
  logic [VLENB-1:0] repair_be;

  assign rsp_tag  = tag_q[tag_rd_q];
  assign rsp_live = vrf_rd_rsp_valid_i && rsp_tag.live;

  // A repair restores the bytes of the stop element alone.
  always_comb begin
    for (int b = 0; b < VLENB; b++) begin
      repair_be[b] = b >= 32'(VBYTE_W'(stop_elem_i << dlog_i)) &&
          b < 32'(VBYTE_W'(stop_elem_i << dlog_i)) + (32'd1 << dlog_i);
    end
  end

  // Loaded bytes placed at their row buffer bytes
  logic [VLEN-1:0] placed_a;
  logic [VLEN-1:0] placed_b;
  logic [VLENB-1:0] be_a;
  logic [VLENB-1:0] be_b;
  logic [7:0] access_bytes;

  assign access_bytes = (8'd1 << size_bytes(lcr_size_e'(dlog_i))) - 8'd1;
  assign placed_a = VLEN'(load_a_data_i) << (8 * 32'(load_a_acc_i.vbyte));
  assign placed_b = VLEN'(load_b_data_i) << (8 * 32'(load_b_acc_i.vbyte));
  assign be_a = VLENB'(access_bytes) << load_a_acc_i.vbyte;
  assign be_b = VLENB'(access_bytes) << load_b_acc_i.vbyte;

  // CONTROL
  always_comb begin
    rd_row_d      = rd_row_q;
    rd_field_d    = rd_field_q;
    rd_done_d     = rd_done_q;
    repair_req_d  = repair_req_q;
    repair_rsp_d  = repair_rsp_q;
    mask_d        = mask_q;
    mask_asked_d  = mask_asked_q;
    index_d       = index_q;
    index_reg_d   = index_reg_q;
    index_valid_d = index_valid_q;
    index_pend_d  = index_pend_q;
    buf_d         = buf_q;
    rq_valid_d    = rq_valid_q && !vrf_rd_ready_i;
    rq_reg_d      = rq_reg_q;
    rq_tag_d      = rq_tag_q;
    tag_d         = tag_q;
    tag_wr_d      = tag_wr_q;
    tag_rd_d      = tag_rd_q;
    tag_cnt_d     = tag_cnt_q;

    // read requests and the tag queue
    if (rd_fire) begin
      tag_d[tag_wr_q] = rq_tag_q;
      tag_d[tag_wr_q].live = rq_tag_q.live && !dead_i;
      tag_wr_d = tag_wr_q + 1'b1;
    end
    if (vrf_rd_rsp_valid_i) begin
      tag_rd_d = tag_rd_q + 1'b1;
    end
    tag_cnt_d = tag_cnt_q + (TAG_PTR_W + 1)'(rd_fire) - (TAG_PTR_W + 1)'(vrf_rd_rsp_valid_i);
    if (rd_state) begin
      rq_valid_d = 1'b1;
      rq_reg_d   = rd_reg;
      rq_tag_d   = rd_tag;
      case (rd_tag.kind)
        TAG_MASK:   mask_asked_d = 1'b1;
        TAG_REPAIR: repair_req_d = repair_req_q + 1'b1;
        TAG_INDEX:  index_pend_d[rd_tag.ireg[0]] = 1'b1;
        default: begin
          rd_field_d = rd_field_q + 1'b1;
          if (rd_tag.last) begin
            rd_field_d = '0;
            rd_row_d   = rd_row_q + 1'b1;
          end
        end
      endcase
    end
    if (dead_i) begin
      rq_tag_d.live = 1'b0;
      for (int t = 0; t < TAGS; t++) begin
        tag_d[t].live = 1'b0;
      end
    end

    // read responses
    if (rsp_live) begin
      case (rsp_tag.kind)
        TAG_MASK: mask_d = vrf_rd_rsp_data_i;
        TAG_INDEX: begin
          index_d[rsp_tag.ireg[0]]       = vrf_rd_rsp_data_i;
          index_reg_d[rsp_tag.ireg[0]]   = rsp_tag.ireg;
          index_valid_d[rsp_tag.ireg[0]] = 1'b1;
          index_pend_d[rsp_tag.ireg[0]]  = 1'b0;
        end
        TAG_ROW: begin
          buf_d[rsp_tag.bsel] = vrf_rd_rsp_data_i;
          if (rsp_tag.last) begin
            rd_done_d = rd_done_q + 1'b1;
          end
        end
        default: begin
          for (int b = 0; b < VLENB; b++) begin
            if (repair_be[b]) begin
              buf_d[rsp_tag.bsel][8*b+:8] = vrf_rd_rsp_data_i[8*b+:8];
            end
          end
          repair_rsp_d = repair_rsp_q + 1'b1;
        end
      endcase
    end

    // loaded elements over the row reads
    if (load_a_i) begin
      for (int b = 0; b < VLENB; b++) begin
        if (be_a[b]) begin
          buf_d[buf_sel(multi_row_i, load_a_acc_i.row[0], load_a_acc_i.field)][8*b+:8] =
              placed_a[8*b+:8];
        end
      end
    end
    if (load_b_i) begin
      for (int b = 0; b < VLENB; b++) begin
        if (be_b[b]) begin
          buf_d[buf_sel(multi_row_i, load_b_acc_i.row[0], load_b_acc_i.field)][8*b+:8] =
              placed_b[8*b+:8];
        end
      end
    end

    // stop and start
    if (stop_i) begin
      repair_req_d = '0;
      repair_rsp_d = '0;
    end
    if (start_i) begin
      rd_row_d      = row_cnt_t'(start_row_i);
      rd_field_d    = '0;
      rd_done_d     = row_cnt_t'(start_row_i);
      repair_req_d  = '0;
      repair_rsp_d  = '0;
      mask_asked_d  = 1'b0;
      index_valid_d = '0;
      index_pend_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_row_q      <= '0;
      rd_field_q    <= '0;
      rd_done_q     <= '0;
      repair_req_q  <= '0;
      repair_rsp_q  <= '0;
      mask_asked_q  <= 1'b0;
      index_valid_q <= '0;
      index_pend_q  <= '0;
      rq_valid_q    <= 1'b0;
      rq_tag_q      <= '0;
      tag_q         <= '0;
      tag_wr_q      <= '0;
      tag_rd_q      <= '0;
      tag_cnt_q     <= '0;
    end else begin
      rd_row_q      <= rd_row_d;
      rd_field_q    <= rd_field_d;
      rd_done_q     <= rd_done_d;
      repair_req_q  <= repair_req_d;
      repair_rsp_q  <= repair_rsp_d;
      mask_asked_q  <= mask_asked_d;
      index_valid_q <= index_valid_d;
      index_pend_q  <= index_pend_d;
      rq_valid_q    <= rq_valid_d;
      rq_tag_q      <= rq_tag_d;
      tag_q         <= tag_d;
      tag_wr_q      <= tag_wr_d;
      tag_rd_q      <= tag_rd_d;
      tag_cnt_q     <= tag_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    buf_q       <= buf_d;
    mask_q      <= mask_d;
    index_q     <= index_d;
    index_reg_q <= index_reg_d;
    rq_reg_q    <= rq_reg_d;
  end

  // OUTPUTS
  assign mask_o = mask_q;
  assign mask_loaded_o = rsp_live && rsp_tag.kind == TAG_MASK;
  assign index_valid_o = index_valid_q;
  assign index_reg_o = index_reg_q;
  assign index_o = index_q;
  assign rd_done_o = rd_done_q;
  assign repair_done_o = repair_rsp_q;
  assign rows_o = buf_q;

  // ROW WRITE DATA
  logic [FIELD_W-1:0] wr_sel;

  assign wr_sel        = buf_sel(multi_row_i, wr_row_i[0], wr_field_i);
  assign vrf_wr_o.vreg = vd_i + (vreg_t'(wr_field_i) << rlog_i) + vreg_t'(wr_row_i);
  assign vrf_wr_o.be   = '1;
  assign vrf_wr_o.data = buf_q[wr_sel];

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^{load_a_acc_i, load_b_acc_i};
`endif

  `LCR_ASSERT_KNOWN(a_rd_valid_known, vrf_rd_valid_o)
  `LCR_ASSERT_HANDSHAKE(a_vrf_rd, vrf_rd_valid_o, vrf_rd_ready_i, vrf_rd_o)
  `LCR_ASSERT(a_no_response_unasked, vrf_rd_rsp_valid_i |-> tag_cnt_q != '0)
  `LCR_ASSERT(a_tags_bound, 32'(tag_cnt_q) <= TAGS)
  `LCR_ASSERT(a_two_rows_read,
              active_i |-> rd_done_q <= rd_row_q && 32'(rd_row_q) <= 32'(wr_row_i) + 2)

  `LCR_COVER(c_repair, rsp_live && rsp_tag.kind == TAG_REPAIR)
  `LCR_COVER(c_drop, vrf_rd_rsp_valid_i && !rsp_tag.live)
  `LCR_COVER(c_index_ahead, rd_state && want_ahead && !want_index && !want_row)

endmodule
