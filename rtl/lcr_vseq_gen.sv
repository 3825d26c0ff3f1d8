// Element sequence of one vector operation: states, access queue, outcomes and the CSB write register.
module lcr_vseq_gen
  import lcr_pkg::*;
  import lcr_vseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // OPERATION
    input logic start_i,
    input logic [2:0] start_row_i,  // first destination register row, after a group load's fallback
    input lcr_vdesc_t desc_i,
    input logic is_store_i,
    input xword_t base_i,
    input xword_t stride_i,
    input logic poison_i,
    input sq_idx_t sq_tail_i,
    input logic abort_i,
    output logic busy_o,

    // VRF
    output logic                       vrf_rd_valid_o,
    input  logic                       vrf_rd_ready_i,
    output lcr_vrf_rd_req_t            vrf_rd_o,
    input  logic                       vrf_rd_rsp_valid_i,
    input  logic            [VLEN-1:0] vrf_rd_rsp_data_i,
    output logic                       vrf_wr_valid_o,
    output lcr_vrf_wr_t                vrf_wr_o,

    // ACCESSES
    output logic      [LD_PIPES-1:0] acc_valid_o,  // entry 0 is the older
    output logic                     acc_alone_o,  // entry 1 is a copy of entry 0
    output lcr_vacc_t [LD_PIPES-1:0] acc_o,
    input  logic      [LD_PIPES-1:0] acc_take_i,   // entry 1 only beside entry 0
    output epoch_t                   epoch_o,
    input  logic      [LD_PIPES-1:0] res_valid_i,  // lane 0 is the older of two
    input  lcr_vacc_t [LD_PIPES-1:0] res_acc_i,
    input  lcr_vres_t [LD_PIPES-1:0] res_i,
    input  logic                     wake_i,
    output logic                     rewind_o,     // a retry or a fault bumps the epoch

    // CSB WRITE
    output logic                     csb_wr_valid_o,
    input  logic                     csb_wr_ready_i,
    output logic   [LINE_ADDR_W-1:0] csb_wr_line_o,
    output logic   [ LINE_BYTES-1:0] csb_wr_mask_o,
    output xword_t                   csb_wr_word_o,

    // END OF THE OPERATION
    output logic                  done_o,
    output logic                  done_fault_o,  // stopped at a fault
    output logic       [VL_W-1:0] done_elem_o,
    output lcr_cause_e            done_cause_o,
    output xword_t                done_tval_o
);

  `include "lcr_assert.svh"

  localparam int unsigned INFLIGHT_W = 4;
  localparam int unsigned TIMER_W = 4;
  localparam int unsigned PREP_W = 4;
  localparam int unsigned ROW_W = 4;  // row count, up to 8

  typedef logic [VREG_W-1:0] vreg_t;
  typedef logic [ROW_W-1:0] row_cnt_t;
  typedef logic [INFLIGHT_W-1:0] inflight_t;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_MASK   = 3'd1,  // read the mask register
    ST_PREP   = 3'd2,  // address of the first element
    ST_RUN    = 3'd3,  // row reads, accesses and row writes
    ST_FINISH = 3'd4
  } state_e;

  state_e state_q, state_d;

  // START
  // The start and its operands are registered first, because the start decision is a long path.
  logic start_q;
  lcr_vdesc_t desc_in_q;
  logic store_in_q;
  xword_t base_in_q;
  xword_t stride_in_q;
  logic poison_in_q;
  sq_idx_t sq_tail_in_q;
  logic [2:0] start_row_in_q;

  // OPERATION REGISTERS
  logic store_q;
  logic indexed_q;
  logic [1:0] dlog_q;  // log2 of the data bytes
  logic [1:0] ilog_q;  // log2 of the index bytes
  logic [FIELD_W-1:0] nf_q;  // fields minus one
  logic [1:0] rlog_q;  // log2 of the registers per field
  logic [VL_W-1:0] evl_q;
  logic vm_q;
  logic desc_ff_q;
  vreg_t vd_q;
  vreg_t vd_old_q;
  vreg_t vs2_q;
  vreg_t vmask_q;
  vreg_t ilast_q;  // last index register
  xword_t base_q;
  xword_t step_q;
  xword_t step2_q;
  sq_idx_t sq_tail_q;

  // Descriptor decode
  logic signed [3:0] lmul_log;
  logic signed [3:0] emul_log;
  logic [1:0] dlog_d;
  logic [1:0] rlog_d;
  logic [FIELD_W-1:0] nf_d;
  logic [VL_W-1:0] evl_d;
  xword_t step_d;
  logic [VL_W+2:0] ilast_pos;

  always_comb begin
    lmul_log = desc_in_q.lmul[2] ? $signed({1'b1, desc_in_q.lmul}) :
        $signed({1'b0, desc_in_q.lmul});
    dlog_d = desc_in_q.eew;
    nf_d = desc_in_q.nf;
    rlog_d = '0;
    evl_d = desc_in_q.vl;
    emul_log = $signed({2'b00, desc_in_q.eew}) - $signed({2'b00, desc_in_q.sew}) + lmul_log;
    case (desc_in_q.mode)
      VMODE_IDX_UNORD, VMODE_IDX_ORD: begin
        dlog_d = desc_in_q.sew;
        rlog_d = lmul_log > 0 ? 2'(lmul_log) : 2'd0;
      end
      VMODE_WHOLE: begin
        nf_d   = '0;
        rlog_d = desc_in_q.nf[2] ? 2'd3 : desc_in_q.nf[1] ? 2'd2 : desc_in_q.nf[0] ? 2'd1 : 2'd0;
        evl_d  = (VL_W'(VLENB) << rlog_d) >> desc_in_q.eew;
      end
      VMODE_MASK: begin
        dlog_d = 2'd0;
        nf_d   = '0;
        evl_d  = (desc_in_q.vl + VL_W'(7)) >> 3;
      end
      default: begin
        rlog_d = emul_log > 0 ? 2'(emul_log) : 2'd0;
      end
    endcase
  end

  assign step_d = desc_in_q.mode == VMODE_STRIDED ? stride_in_q : (xword_t'(nf_d) + xword_t'(1)) << dlog_d;
  assign ilast_pos = ((VL_W + 3)'(desc_in_q.vl) - (VL_W + 3)'(1)) << desc_in_q.eew;

  // SEQUENCE REGISTERS
  logic [VL_W-1:0] elem_q, elem_d;
  logic [FIELD_W-1:0] field_q, field_d;
  va_t elem_va_q, elem_va_d;
  epoch_t epoch_q, epoch_d;
  logic [PREP_W-1:0] prep_q, prep_d;
  logic [VL_W-1:0] prep_rest_q, prep_rest_d;  // vstart bits not yet added
  xword_t prep_step_q, prep_step_d;  // step times the weight of the next vstart bit
  logic wait_q, wait_d;
  logic [TIMER_W-1:0] timer_q, timer_d;

  // Row pipeline
  row_cnt_t rd_done;  // rows read in full
  row_cnt_t wr_row_q, wr_row_d;  // next row to write
  logic [FIELD_W-1:0] wr_field_q, wr_field_d;
  inflight_t [1:0] inflight_q, inflight_d;  // accesses in the lanes, by buffer half

  // Stop record
  logic stopped_q, stopped_d;
  logic stop_fault_q, stop_fault_d;
  logic [VL_W-1:0] stop_elem_q, stop_elem_d;
  logic [FIELD_W-1:0] stop_field_q, stop_field_d;
  logic [2:0] stop_row_q, stop_row_d;
  lcr_cause_e stop_cause_q, stop_cause_d;
  xword_t stop_tval_q, stop_tval_d;
  logic [FIELD_W-1:0] repair_done;  // repair fields answered

  // Buffers of the VRF side
  logic [FIELDS-1:0][VLEN-1:0] rows_buf;
  logic [VLEN-1:0] mask;
  logic mask_loaded;
  logic [1:0][VLEN-1:0] index;  // even and odd index registers
  vreg_t [1:0] index_reg;
  logic [1:0] index_valid;
  logic [1:0][VBYTE_W:0] index_pos_q, index_pos_d;  // index positions of the next two elements

  // Access queue
  logic [LD_PIPES-1:0] acc_valid_q, acc_valid_d;
  lcr_vacc_t [LD_PIPES-1:0] acc_q, acc_d;
  lcr_vacc_t [LD_PIPES-1:0] req_d;  // as written into the register
  logic conflict_q, conflict_d;  // the pair goes one access at a time

  // CSB write register
  logic cw_valid_q, cw_valid_d;
  logic [LINE_ADDR_W-1:0] cw_line_q, cw_line_d;
  logic [LINE_BYTES-1:0] cw_mask_q, cw_mask_d;
  xword_t cw_word_q, cw_word_d;

  // HELPERS
  row_cnt_t rows;
  logic multi_row;

  assign rows = row_cnt_t'(1) << rlog_q;
  assign multi_row = rlog_q != '0;

  // Index position of an element: the byte within its index register, and above it the parity of that register,
  // which says whether the even or the odd index buffer holds it.
  function automatic logic [VBYTE_W:0] index_pos_of(logic vs2_odd, logic [VL_W-1:0] elem,
                                                    logic [1:0] ilog);
    logic [VBYTE_W:0] pos;
    pos = (VBYTE_W + 1)'(elem << ilog);
    return {vs2_odd ^ pos[VBYTE_W], pos[VBYTE_W-1:0]};
  endfunction

  // THE NEXT TWO POSITIONS
  logic in0;
  logic ready0;
  logic ready1;
  logic active0;
  logic active1;
  logic ends0;  // position 0 is the last of its element
  logic ends1;
  logic [VL_W-1:0] elem1;
  logic [FIELD_W-1:0] field1;
  vreg_t index_need0;
  logic index_has0;
  vreg_t index_ahead;
  logic index_has_ahead;
  lcr_vacc_t access0;
  lcr_vacc_t access1;
  va_t va_plus1;  // field 0 of the next element
  va_t va_plus2;
  va_t va_prep;

  lcr_vseq_gen_elem u_elem (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .elem_i           (elem_q),
      .field_i          (field_q),
      .elem_va_i        (elem_va_q),
      .epoch_i          (epoch_q),
      .prep_step_i      (prep_step_q),
      .store_i          (store_q),
      .indexed_i        (indexed_q),
      .dlog_i           (dlog_q),
      .ilog_i           (ilog_q),
      .nf_i             (nf_q),
      .multi_row_i      (multi_row),
      .evl_i            (evl_q),
      .vm_i             (vm_q),
      .vs2_i            (vs2_q),
      .base_i           (base_q),
      .step_i           (step_q),
      .step2_i          (step2_q),
      .sq_tail_i        (sq_tail_q),
      .rd_done_i        (rd_done),
      .mask_i           (mask),
      .index_valid_i    (index_valid),
      .index_reg_i      (index_reg),
      .index_i          (index),
      .index_pos_i      (index_pos_q),
      .rows_i           (rows_buf),
      .in0_o            (in0),
      .ready0_o         (ready0),
      .ready1_o         (ready1),
      .active0_o        (active0),
      .active1_o        (active1),
      .ends0_o          (ends0),
      .ends1_o          (ends1),
      .elem1_o          (elem1),
      .field1_o         (field1),
      .index_need_o     (index_need0),
      .index_has_o      (index_has0),
      .index_ahead_o    (index_ahead),
      .index_has_ahead_o(index_has_ahead),
      .access0_o        (access0),
      .access1_o        (access1),
      .va_plus1_o       (va_plus1),
      .va_plus2_o       (va_plus2),
      .va_prep_o        (va_prep)
  );

  // RESULTS
  // Two outcomes in one cycle are a pair from lane 0 and lane 1, lane 0 the older.
  logic cw_free;
  logic older_lane;
  logic live_a;
  logic live_b;
  logic done_a;
  logic done_b;
  logic retry_a;
  logic retry_b;
  logic fault_a;
  logic fault_b;
  logic res_retry;
  logic res_fault;
  logic res_store_write;
  logic res_trim;
  lcr_vacc_t res_a;
  lcr_vacc_t res_b;
  lcr_vres_t out_a;
  lcr_vres_t out_b;
  lcr_vacc_t rewind_acc;
  lcr_vres_t rewind_res;

  assign cw_free = !cw_valid_q || csb_wr_ready_i;
  assign older_lane = !res_valid_i[0];
  assign res_a = res_acc_i[older_lane];
  assign out_a = res_i[older_lane];
  assign res_b = res_acc_i[1];
  assign out_b = res_i[1];

  assign live_a = res_valid_i != '0 && res_a.epoch == epoch_q && state_q != ST_IDLE && !stopped_q;
  assign done_a = live_a && out_a.outcome == VOUT_DONE && (!res_a.is_store || cw_free);
  assign retry_a = live_a && (out_a.outcome == VOUT_RETRY ||
      (out_a.outcome == VOUT_DONE && res_a.is_store && !cw_free));
  assign fault_a = live_a && out_a.outcome == VOUT_FAULT;

  assign live_b = res_valid_i == '1 && res_b.epoch == epoch_q && state_q != ST_IDLE && !stopped_q &&
      !retry_a && !fault_a;
  assign done_b = live_b && out_b.outcome == VOUT_DONE;
  assign retry_b = live_b && out_b.outcome == VOUT_RETRY;
  assign fault_b = live_b && out_b.outcome == VOUT_FAULT;

  assign res_retry = retry_a || retry_b;
  assign res_fault = fault_a || fault_b;
  assign rewind_acc = retry_a || fault_a ? res_a : res_b;
  assign rewind_res = retry_a || fault_a ? out_a : out_b;
  assign res_store_write = done_a && res_a.is_store;
  assign res_trim = desc_ff_q && rewind_acc.elem != '0;
  assign rewind_o = res_retry || res_fault;

  logic [7:0] access_bytes;

  assign access_bytes = (8'd1 << size_bytes(lcr_size_e'(dlog_q))) - 8'd1;

  // Store bytes rotated onto their lanes within the word
  xword_t store_word;

  always_comb begin
    for (int lane = 0; lane < XLEN / 8; lane++) begin
      logic [2:0] source;
      source = 3'(lane) - out_a.pa[2:0];
      store_word[8*lane+:8] = res_a.st_data[8*source+:8];
    end
  end

  // ROW WRITE
  logic [VL_W:0] wr_row_end;
  logic wr_row_queued;
  logic wr_row_ready;
  logic rows_left;

  always_comb begin
    wr_row_end = {1'b0, VL_W'(wr_row_q) + 1'b1} << (VBYTE_W - 32'(dlog_q));
    if (wr_row_end > {1'b0, evl_q}) begin
      wr_row_end = {1'b0, evl_q};
    end
  end

  assign rows_left = wr_row_q < rows;
  assign wr_row_queued = (acc_valid_q[0] && {1'b0, acc_q[0].row} == wr_row_q) ||
      (acc_valid_q[1] && {1'b0, acc_q[1].row} == wr_row_q);
  assign wr_row_ready = state_q == ST_RUN && rows_left && wr_row_q < rd_done &&
      (stopped_q || {1'b0, elem_q} >= wr_row_end) && !wr_row_queued &&
      inflight_q[wr_row_q[0]] == '0 &&
      !(stopped_q && {1'b0, stop_row_q} == wr_row_q && repair_done != stop_field_q);

  // VRF READS
  logic reads_dead;

  // Tags die at the end of an operation, so none is live when the next one starts. A request chosen in that
  // cycle is taken dead.
  assign reads_dead = abort_i || (res_fault && store_q) || (state_q == ST_FINISH && !cw_valid_q);

  lcr_vseq_gen_vrf u_vrf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (state_q == ST_IDLE && start_q),
      .start_row_i       (start_row_in_q),
      .active_i          (state_q != ST_IDLE),
      .mask_phase_i      (state_q == ST_MASK),
      .rows_phase_i      (state_q inside {ST_MASK, ST_PREP, ST_RUN}),
      .run_i             (state_q == ST_RUN),
      .dead_i            (reads_dead),
      .stop_i            (res_fault),
      .store_i           (store_q),
      .indexed_i         (indexed_q),
      .dlog_i            (dlog_q),
      .nf_i              (nf_q),
      .rlog_i            (rlog_q),
      .multi_row_i       (multi_row),
      .rows_i            (rows),
      .vd_i              (vd_q),
      .vd_old_i          (vd_old_q),
      .vmask_i           (vmask_q),
      .ilast_i           (ilast_q),
      .stopped_i         (stopped_q),
      .stop_elem_i       (stop_elem_q),
      .stop_field_i      (stop_field_q),
      .stop_row_i        (stop_row_q),
      .wr_row_i          (wr_row_q),
      .wr_field_i        (wr_field_q),
      .in0_i             (in0),
      .index_need_i      (index_need0),
      .index_has_i       (index_has0),
      .index_ahead_i     (index_ahead),
      .index_has_ahead_i (index_has_ahead),
      .load_a_i          (done_a && !res_a.is_store),
      .load_a_acc_i      (res_a),
      .load_a_data_i     (out_a.data),
      .load_b_i          (done_b),
      .load_b_acc_i      (res_b),
      .load_b_data_i     (out_b.data),
      .vrf_rd_valid_o    (vrf_rd_valid_o),
      .vrf_rd_ready_i    (vrf_rd_ready_i),
      .vrf_rd_o          (vrf_rd_o),
      .vrf_rd_rsp_valid_i(vrf_rd_rsp_valid_i),
      .vrf_rd_rsp_data_i (vrf_rd_rsp_data_i),
      .vrf_wr_o          (vrf_wr_o),
      .mask_o            (mask),
      .mask_loaded_o     (mask_loaded),
      .index_valid_o     (index_valid),
      .index_reg_o       (index_reg),
      .index_o           (index),
      .rd_done_o         (rd_done),
      .repair_done_o     (repair_done),
      .rows_o            (rows_buf)
  );

  // NEXT ACCESSES
  logic [1:0] room;  // queue entries free after this cycle's takes
  logic [LD_PIPES-1:0] rest_valid;
  lcr_vacc_t rest0;
  logic gen_go;
  logic take0;
  logic take1;
  logic new0;
  logic new1;

  always_comb begin
    rest0 = acc_q[0];
    rest_valid = acc_valid_q;
    if (acc_take_i[0]) begin
      rest0 = acc_q[1];
      rest_valid = {1'b0, acc_valid_q[1] && !acc_take_i[1]};
    end
    room = (store_q ? 2'd1 : 2'd2) - 2'(rest_valid[0]) - 2'(rest_valid[1]);
  end

  assign gen_go = state_q == ST_RUN && !wait_q && !stopped_q && !res_retry && !res_fault;
  assign take0  = gen_go && ready0 && (!active0 || room != '0);
  assign take1  = take0 && ready1 && (!active1 || (!store_q && room > 2'(active0)));
  assign new0   = take0 && active0;
  assign new1   = take1 && active1;

  // CONTROL
  always_comb begin
    state_d        = state_q;
    elem_d         = elem_q;
    field_d        = field_q;
    elem_va_d      = elem_va_q;
    epoch_d        = epoch_q;
    prep_d         = prep_q;
    prep_rest_d    = prep_rest_q;
    prep_step_d    = prep_step_q;
    wait_d         = wait_q;
    timer_d        = timer_q;
    wr_row_d       = wr_row_q;
    wr_field_d     = wr_field_q;
    inflight_d     = inflight_q;
    stopped_d      = stopped_q;
    stop_fault_d   = stop_fault_q;
    stop_elem_d    = stop_elem_q;
    stop_field_d   = stop_field_q;
    stop_row_d     = stop_row_q;
    stop_cause_d   = stop_cause_q;
    stop_tval_d    = stop_tval_q;
    acc_d          = acc_q;
    acc_valid_d    = acc_valid_q;
    cw_valid_d     = cw_valid_q && !csb_wr_ready_i;
    cw_line_d      = cw_line_q;
    cw_mask_d      = cw_mask_q;
    cw_word_d      = cw_word_q;
    done_o         = 1'b0;
    vrf_wr_valid_o = 1'b0;

    // accesses entering the lanes
    for (int k = 0; k < LD_PIPES; k++) begin
      if (acc_valid_q[k] && acc_take_i[k]) begin
        inflight_d[acc_q[k].row[0]] = inflight_d[acc_q[k].row[0]] + 1'b1;
      end
      if (res_valid_i[k]) begin
        inflight_d[res_acc_i[k].row[0]] = inflight_d[res_acc_i[k].row[0]] - 1'b1;
      end
    end

    // outcomes
    if (res_store_write) begin
      cw_valid_d = 1'b1;
      cw_line_d  = out_a.pa[PA_W-1:LINE_OFF_W];
      cw_mask_d  = LINE_BYTES'(access_bytes) << out_a.pa[LINE_OFF_W-1:0];
      cw_word_d  = store_word;
    end
    if (res_retry) begin
      elem_d      = rewind_acc.elem;
      field_d     = rewind_acc.field;
      elem_va_d   = rewind_acc.elem_va;
      epoch_d     = epoch_q + 1'b1;
      acc_valid_d = '0;
      wait_d      = rewind_res.wake == VWAKE_EVENT && rewind_res.outcome == VOUT_RETRY;
      timer_d     = '1;
    end
    if (res_fault) begin
      stopped_d    = 1'b1;
      stop_fault_d = 1'b1;
      stop_elem_d  = rewind_acc.elem;
      stop_field_d = rewind_acc.field;
      stop_row_d   = rewind_acc.row;
      stop_cause_d = rewind_res.cause;
      stop_tval_d  = rewind_acc.va;
      epoch_d      = epoch_q + 1'b1;
      acc_valid_d  = '0;
      wait_d       = 1'b0;
      if (store_q) begin
        state_d = ST_FINISH;
      end
    end

    // waiting for a wake
    if (wait_q && !res_retry) begin
      timer_d = timer_q - 1'b1;
      if (wake_i || timer_q == '0) begin
        wait_d = 1'b0;
      end
    end

    // next accesses, queued behind those that stay
    if (!res_retry && !res_fault) begin
      if (acc_take_i[0]) begin
        acc_d[0] = rest0;
      end
      acc_valid_d = rest_valid;
      if (!rest_valid[0]) begin
        acc_d[0]       = new0 ? access0 : access1;
        acc_d[1]       = access1;
        acc_valid_d[0] = new0 || new1;
        acc_valid_d[1] = new0 && new1;
      end else if (!rest_valid[1]) begin
        acc_d[1]       = new0 ? access0 : access1;
        acc_valid_d[1] = new0 || new1;
      end
    end
    if (take1) begin
      elem_d    = ends1 ? elem1 + 1'b1 : elem1;
      field_d   = ends1 ? '0 : field1 + 1'b1;
      elem_va_d = ends0 ? (ends1 ? va_plus2 : va_plus1) : (ends1 ? va_plus1 : elem_va_q);
    end else if (take0) begin
      elem_d    = elem1;
      field_d   = field1;
      elem_va_d = ends0 ? va_plus1 : elem_va_q;
    end

    // row writes
    if (wr_row_ready) begin
      if (store_q) begin
        wr_row_d = wr_row_q + 1'b1;
      end else begin
        vrf_wr_valid_o = 1'b1;
        wr_field_d     = wr_field_q + 1'b1;
        if (wr_field_q == nf_q) begin
          wr_field_d = '0;
          wr_row_d   = wr_row_q + 1'b1;
        end
      end
    end

    // states
    case (state_q)
      ST_IDLE: begin
        if (start_q) begin
          state_d      = poison_in_q && store_in_q ? ST_FINISH : desc_in_q.vm ? ST_PREP : ST_MASK;
          elem_d       = desc_in_q.vstart;
          field_d      = '0;
          elem_va_d    = base_in_q;
          prep_d       = '0;
          prep_rest_d  = desc_in_q.vstart;
          prep_step_d  = step_d;
          wait_d       = 1'b0;
          wr_row_d     = row_cnt_t'(start_row_in_q);
          wr_field_d   = '0;
          stopped_d    = poison_in_q;
          stop_fault_d = 1'b0;
          stop_elem_d  = '0;
          stop_field_d = '0;
          stop_row_d   = '0;
          stop_cause_d = CAUSE_NONE;
          stop_tval_d  = '0;
          acc_valid_d  = '0;
        end
      end
      ST_MASK: begin
        if (mask_loaded) begin
          state_d = ST_PREP;
        end
      end
      ST_PREP: begin
        // base + vstart x step by shift and add, one bit a cycle, the shifted step held in a register
        if (!indexed_q && prep_rest_q[0]) begin
          elem_va_d = va_prep;
        end
        prep_d      = prep_q + 1'b1;
        prep_rest_d = prep_rest_q >> 1;
        prep_step_d = prep_step_q << 1;
        if (32'(prep_q) == VL_W - 1 || prep_rest_q == '0) begin
          state_d = ST_RUN;
        end
      end
      ST_RUN: begin
        if (!rows_left) begin
          state_d = ST_FINISH;
        end
      end
      ST_FINISH: begin
        if (!cw_valid_q) begin
          done_o  = 1'b1;
          state_d = ST_IDLE;
        end
      end
      default: ;
    endcase

    // abort
    if (abort_i) begin
      state_d     = ST_IDLE;
      epoch_d     = epoch_q + 1'b1;
      acc_valid_d = '0;
      wait_d      = 1'b0;
    end
  end

  // The index positions of the next element and the one after it are worked out from the next element number
  // and registered, so the index buffer muxes are steered from flops. ilog and vs2 of a new operation are loaded
  // at its start, and the positions are right from its first PREP cycle on, before any access.
  always_comb begin
    index_pos_d[0] = index_pos_of(vs2_q[0], elem_d, ilog_q);
    index_pos_d[1] = index_pos_of(vs2_q[0], elem_d + 1'b1, ilog_q);
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      start_q      <= 1'b0;
      elem_q       <= '0;
      field_q      <= '0;
      epoch_q      <= '0;
      prep_q       <= '0;
      prep_rest_q  <= '0;
      wait_q       <= 1'b0;
      timer_q      <= '0;
      wr_row_q     <= '0;
      wr_field_q   <= '0;
      inflight_q   <= '0;
      stopped_q    <= 1'b0;
      stop_fault_q <= 1'b0;
      stop_elem_q  <= '0;
      stop_field_q <= '0;
      stop_row_q   <= '0;
      stop_cause_q <= CAUSE_NONE;
      acc_valid_q  <= '0;
      conflict_q   <= 1'b0;
      cw_valid_q   <= 1'b0;
    end else begin
      state_q      <= state_d;
      start_q      <= start_i;
      elem_q       <= elem_d;
      field_q      <= field_d;
      epoch_q      <= epoch_d;
      prep_q       <= prep_d;
      prep_rest_q  <= prep_rest_d;
      wait_q       <= wait_d;
      timer_q      <= timer_d;
      wr_row_q     <= wr_row_d;
      wr_field_q   <= wr_field_d;
      inflight_q   <= inflight_d;
      stopped_q    <= stopped_d;
      stop_fault_q <= stop_fault_d;
      stop_elem_q  <= stop_elem_d;
      stop_field_q <= stop_field_d;
      stop_row_q   <= stop_row_d;
      stop_cause_q <= stop_cause_d;
      acc_valid_q  <= acc_valid_d;
      conflict_q   <= conflict_d;
      cw_valid_q   <= cw_valid_d;
    end
  end

  // Operation fields and payloads
  always_ff @(posedge clk_i) begin
    if (state_q == ST_IDLE && start_q) begin
      store_q <= store_in_q;
      indexed_q <= desc_in_q.mode inside {VMODE_IDX_UNORD, VMODE_IDX_ORD};
      dlog_q <= dlog_d;
      ilog_q <= desc_in_q.eew;
      nf_q <= nf_d;
      rlog_q <= rlog_d;
      evl_q <= evl_d;
      vm_q <= desc_in_q.vm || desc_in_q.mode inside {VMODE_WHOLE, VMODE_MASK};
      desc_ff_q <= desc_in_q.ff && desc_in_q.mode == VMODE_UNIT && !store_in_q;
      vd_q <= desc_in_q.vd;
      vd_old_q <= desc_in_q.vd_old;
      vs2_q <= desc_in_q.vs2;
      vmask_q <= desc_in_q.vmask;
      ilast_q <= desc_in_q.vs2 + vreg_t'(ilast_pos >> VBYTE_W);
      base_q <= base_in_q;
      step_q <= step_d;
      step2_q <= step_d << 1;
      sq_tail_q <= sq_tail_in_q;
    end
    if (state_q == ST_IDLE && !start_q) begin
      desc_in_q      <= desc_i;
      store_in_q     <= is_store_i;
      base_in_q      <= base_i;
      stride_in_q    <= stride_i;
      poison_in_q    <= poison_i;
      sq_tail_in_q   <= sq_tail_i;
      start_row_in_q <= start_row_i;
    end
    elem_va_q   <= elem_va_d;
    prep_step_q <= prep_step_d;
    stop_tval_q <= stop_tval_d;
    index_pos_q <= index_pos_d;
    acc_q       <= req_d;
    cw_line_q   <= cw_line_d;
    cw_mask_q   <= cw_mask_d;
    cw_word_q   <= cw_word_d;
  end

  // REQUEST REGISTER
  // The access queue enters L0 straight from its flops. Entry 1 holds a copy of entry 0 unless it holds the
  // younger access of a pair, so pipe 1 can take a lone access without a select, and both are zero while
  // empty, so the lanes OR them with the group engine's window.
  //
  // Two words on one sub-bank in different rows conflict in the cache. The younger access then waits for the
  // next cycle rather than retry, because the cache hands the next conflict to the pipe that lost, and a stale
  // access in flight can take that turn, so the same pair could lose forever.
  function automatic logic conflict(logic [VA_W-1:3] older, logic [VA_W-1:3] younger);
    return older[7:6] == younger[7:6] && older[4:3] == younger[4:3] && older[VA_W-1:5] != younger[VA_W-1:5];
  endfunction

  // The pairs that the queue can form are compared beside its select, because the new addresses come late.
  logic conflict_new;
  logic conflict_rest0;
  logic conflict_rest1;
  logic conflict_pair;

  assign conflict_new   = conflict(access0.va[VA_W-1:3], access1.va[VA_W-1:3]);
  assign conflict_rest0 = conflict(rest0.va[VA_W-1:3], access0.va[VA_W-1:3]);
  assign conflict_rest1 = conflict(rest0.va[VA_W-1:3], access1.va[VA_W-1:3]);

  always_comb begin
    if (rest_valid[1]) begin
      conflict_pair = conflict_q;
    end else if (rest_valid[0]) begin
      conflict_pair = new0 ? conflict_rest0 : conflict_rest1;
    end else begin
      conflict_pair = conflict_new;
    end
  end

  always_comb begin
    req_d = acc_d;
    if (!acc_valid_d[1]) begin
      req_d[1] = acc_d[0];
    end
    if (!acc_valid_d[0]) begin
      req_d = '0;
    end
    conflict_d = acc_valid_d[1] && conflict_pair;
  end

  // OUTPUTS
  assign busy_o = state_q != ST_IDLE || start_q;
  assign acc_valid_o = {acc_valid_q[1] && !conflict_q, acc_valid_q[0]};
  assign acc_alone_o = !acc_valid_q[1];
  assign acc_o = acc_q;
  assign epoch_o = epoch_q;
  assign csb_wr_valid_o = cw_valid_q;
  assign csb_wr_line_o = cw_line_q;
  assign csb_wr_mask_o = cw_mask_q;
  assign csb_wr_word_o = cw_word_q;
  assign done_fault_o = stop_fault_q;
  assign done_elem_o = stop_elem_q;
  assign done_cause_o = stop_cause_q;
  assign done_tval_o = stop_tval_q;

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic [VL_W-1:0] elem_next;
  logic conflict_now;  // of the pair in the register
  logic unused_bits;

  assign elem_next = elem_q + 1'b1;
  assign conflict_now = acc_valid_q[1] && conflict(acc_q[0].va[VA_W-1:3], acc_q[1].va[VA_W-1:3]);
  assign unused_bits = ^{res_acc_i[0].sq_tail, res_acc_i[0].grp, res_acc_i[1].sq_tail, res_acc_i[1].grp,
                         res_b.is_store, res_b.st_data, out_b.pa, out_b.cause, out_b.wake, res_b.size,
                         res_b.va, res_b.elem_va, rewind_acc, rewind_res};
`endif

  `LCR_ASSERT_KNOWN(a_state_known, state_q)
  `LCR_ASSERT_KNOWN(a_outputs_known, {acc_valid_o, vrf_rd_valid_o, vrf_wr_valid_o, csb_wr_valid_o,
                                      done_o})
  `LCR_ASSERT_HANDSHAKE(a_csb_wr, csb_wr_valid_o, csb_wr_ready_i, {csb_wr_line_o, csb_wr_mask_o,
                                                                   csb_wr_word_o})
  `LCR_ASSERT(a_inflight_bound, inflight_q[0] <= inflight_t'(8) && inflight_q[1] <= inflight_t'(8))
  `LCR_ASSERT(a_result_in_flight, res_valid_i[0] |-> inflight_q[res_acc_i[0].row[0]] != '0)
  `LCR_ASSERT(a_queue_in_order, acc_valid_q[1] |-> acc_valid_q[0])
  `LCR_ASSERT(a_take_in_order, acc_take_i[1] |-> acc_take_i[0] && acc_valid_q[1])
  `LCR_ASSERT(a_take_valid, acc_take_i[0] |-> acc_valid_q[0])
  `LCR_ASSERT(a_request_copy, !acc_valid_q[1] |-> acc_q[1] == acc_q[0])
  `LCR_ASSERT(a_request_zero_when_empty, !acc_valid_q[0] |-> acc_q == '0)
  `LCR_ASSERT(a_conflict_of_pair, conflict_q == conflict_now)
  `LCR_ASSERT(a_one_store, store_q && state_q != ST_IDLE |-> !acc_valid_q[1])
  `LCR_ASSERT(a_pair_loads, res_valid_i == '1 |-> !res_acc_i[0].is_store && !res_acc_i[1].is_store)
  `LCR_ASSERT(a_start_when_idle, start_i |-> state_q == ST_IDLE && !start_q)
  `LCR_ASSERT(a_group_fits, state_q != ST_IDLE |-> 32'(nf_q + 1'b1) * 32'(rows) <= 8)
  `LCR_ASSERT(a_store_mask, csb_wr_valid_o |-> csb_wr_mask_o != '0)
  `LCR_ASSERT(a_index_pos, state_q == ST_RUN |-> index_pos_q == {index_pos_of(
                           vs2_q[0], elem_next, ilog_q), index_pos_of(vs2_q[0], elem_q, ilog_q)})

  `LCR_COVER(c_rewind, res_retry)
  `LCR_COVER(c_fault, res_fault && !res_trim)
  `LCR_COVER(c_trim, res_fault && res_trim)
  `LCR_COVER(c_abort_busy, abort_i && state_q != ST_IDLE)
  `LCR_COVER(c_pair, new0 && new1)
  `LCR_COVER(c_two_skips, take1 && !active0 && !active1)
  `LCR_COVER(c_pair_older_done_younger_retry, done_a && retry_b)
  `LCR_COVER(c_row_overlap, wr_row_ready && acc_valid_q != '0)
  `LCR_COVER(c_pair_split, acc_valid_q == '1 && conflict_q)

endmodule
