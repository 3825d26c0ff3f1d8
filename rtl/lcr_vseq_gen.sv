// Element sequence of one vector operation, with its VRF reads, row buffers and VRF writes.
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
    output logic      acc_valid_o,
    output lcr_vacc_t acc_o,
    input  logic      acc_take_i,
    output epoch_t    epoch_o,
    input  logic      res_valid_i,
    input  lcr_vacc_t res_acc_i,
    input  lcr_vres_t res_i,
    input  logic      wake_i,
    output logic      rewind_o,     // a retry or a fault bumps the epoch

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

  localparam int unsigned READ_CNT_W = 4;
  localparam int unsigned INFLIGHT_W = 3;
  localparam int unsigned TIMER_W = 4;
  localparam int unsigned PREP_W = 4;

  typedef logic [READ_CNT_W-1:0] read_cnt_t;
  typedef logic [VREG_W-1:0] vreg_t;

  typedef enum logic [3:0] {
    ST_IDLE   = 4'd0,
    ST_MASK   = 4'd1,  // read the mask register
    ST_PREP   = 4'd2,  // address of the first element
    ST_READ   = 4'd3,  // row of every field into the buffers
    ST_ELEM   = 4'd4,  // accesses of the row
    ST_INDEX  = 4'd5,  // read the index register of the next element
    ST_DRAIN  = 4'd6,  // wait for the row's outcomes
    ST_REPAIR = 4'd7,  // restore the stop element's earlier fields
    ST_WRITE  = 4'd8,  // row buffers into the destination
    ST_FINISH = 4'd9
  } state_e;

  state_e state_q, state_d;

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
  xword_t base_q;
  xword_t step_q;
  sq_idx_t sq_tail_q;

  // Descriptor decode
  logic signed [3:0] lmul_log;
  logic signed [3:0] emul_log;
  logic [1:0] dlog_d;
  logic [1:0] rlog_d;
  logic [FIELD_W-1:0] nf_d;
  logic [VL_W-1:0] evl_d;
  xword_t step_d;

  always_comb begin
    lmul_log = desc_i.lmul[2] ? $signed({1'b1, desc_i.lmul}) : $signed({1'b0, desc_i.lmul});
    dlog_d = desc_i.eew;
    nf_d = desc_i.nf;
    rlog_d = '0;
    evl_d = desc_i.vl;
    emul_log = $signed({2'b00, desc_i.eew}) - $signed({2'b00, desc_i.sew}) + lmul_log;
    case (desc_i.mode)
      VMODE_IDX_UNORD, VMODE_IDX_ORD: begin
        dlog_d = desc_i.sew;
        rlog_d = lmul_log > 0 ? 2'(lmul_log) : 2'd0;
      end
      VMODE_WHOLE: begin
        nf_d   = '0;
        rlog_d = desc_i.nf[2] ? 2'd3 : desc_i.nf[1] ? 2'd2 : desc_i.nf[0] ? 2'd1 : 2'd0;
        evl_d  = (VL_W'(VLENB) << rlog_d) >> desc_i.eew;
      end
      VMODE_MASK: begin
        dlog_d = 2'd0;
        nf_d   = '0;
        evl_d  = (desc_i.vl + VL_W'(7)) >> 3;
      end
      default: begin
        rlog_d = emul_log > 0 ? 2'(emul_log) : 2'd0;
      end
    endcase
  end

  assign step_d = desc_i.mode == VMODE_STRIDED ? stride_i : (xword_t'(nf_d) + xword_t'(1)) << dlog_d;

  // SEQUENCE REGISTERS
  logic [FIELD_W-1:0] row_q, row_d;
  logic [VL_W-1:0] elem_q, elem_d;
  logic [FIELD_W-1:0] field_q, field_d;
  va_t elem_va_q, elem_va_d;
  epoch_t epoch_q, epoch_d;
  logic [PREP_W-1:0] prep_q, prep_d;
  logic [VL_W-1:0] prep_rest_q, prep_rest_d;  // vstart bits not yet added
  xword_t prep_step_q, prep_step_d;  // step times the weight of the next vstart bit
  logic [FIELD_W-1:0] wr_field_q, wr_field_d;
  logic wait_q, wait_d;
  logic [TIMER_W-1:0] timer_q, timer_d;

  // Stop record
  logic stopped_q, stopped_d;
  logic stop_fault_q, stop_fault_d;
  logic [VL_W-1:0] stop_elem_q, stop_elem_d;
  logic [FIELD_W-1:0] stop_field_q, stop_field_d;
  lcr_cause_e stop_cause_q, stop_cause_d;
  xword_t stop_tval_q, stop_tval_d;

  // Buffers
  logic [FIELDS-1:0][VLEN-1:0] buf_q, buf_d;
  logic [VLEN-1:0] mask_q, mask_d;
  logic [VLEN-1:0] index_q, index_d;
  vreg_t index_reg_q, index_reg_d;
  vreg_t index_asked_q;  // register of the index read in flight
  vreg_t index_want_q;  // register that the index state reads
  logic index_valid_q, index_valid_d;

  // VRF read engine
  read_cnt_t rd_req_q, rd_req_d;  // requests of the current state
  read_cnt_t rd_rsp_q, rd_rsp_d;  // responses of the current state
  read_cnt_t outstanding_q, outstanding_d;
  read_cnt_t drop_q, drop_d;  // responses of an abandoned state still to come
  logic rd_pend_q, rd_pend_d;  // request offered and not yet taken
  logic rd_stale_q, rd_stale_d;  // that request belongs to an abandoned state
  vreg_t rd_pend_reg_q;

  // Access slot and lanes
  logic acc_valid_q, acc_valid_d;
  lcr_vacc_t acc_q, acc_d;
  logic [INFLIGHT_W-1:0] inflight_q, inflight_d;

  // CSB write register
  logic cw_valid_q, cw_valid_d;
  logic [LINE_ADDR_W-1:0] cw_line_q, cw_line_d;
  logic [LINE_BYTES-1:0] cw_mask_q, cw_mask_d;
  xword_t cw_word_q, cw_word_d;

  // ROW AND ELEMENT VIEW
  logic [VL_W:0] row_end;
  logic elem_in_row;
  logic elem_active;
  logic [VBYTE_W-1:0] elem_vbyte;
  logic [VL_W+2:0] index_byte_pos;
  vreg_t index_need;
  logic [VBYTE_W-1:0] index_byte;
  xword_t index_value;
  va_t cur_elem_va;
  logic [FIELD_W:0] fields;
  logic [3:0] rows;

  assign fields = {1'b0, nf_q} + 1'b1;
  assign rows   = 4'd1 << rlog_q;

  always_comb begin
    row_end = ({1'b0, VL_W'(row_q)} + 1'b1) << (VBYTE_W - 32'(dlog_q));
    if (row_end > {1'b0, evl_q}) begin
      row_end = {1'b0, evl_q};
    end
  end

  assign elem_in_row = {1'b0, elem_q} < row_end;
  assign elem_active = vm_q || mask_q[elem_q[VL_W-2:0]];
  assign elem_vbyte = VBYTE_W'(elem_q << dlog_q);

  assign index_byte_pos = (VL_W + 3)'(elem_q) << ilog_q;
  assign index_need = vs2_q + vreg_t'(index_byte_pos >> VBYTE_W);
  assign index_byte = VBYTE_W'(index_byte_pos);

  always_comb begin
    xword_t raw;
    raw = xword_t'(index_q >> (8 * 32'(index_byte)));
    case (ilog_q)
      2'd0: index_value = {56'd0, raw[7:0]};
      2'd1: index_value = {48'd0, raw[15:0]};
      2'd2: index_value = {32'd0, raw[31:0]};
      2'd3: index_value = raw;
    endcase
  end

  assign cur_elem_va = indexed_q ? base_q + index_value : elem_va_q;

  // VRF READ TARGETS
  read_cnt_t rd_need;
  vreg_t rd_reg;
  logic rd_state;
  logic rd_fire;
  logic rsp_take;
  logic rsp_drop;

  always_comb begin
    rd_need  = '0;
    rd_reg   = vmask_q;
    rd_state = 1'b0;
    case (state_q)
      ST_MASK: begin
        rd_need  = 4'd1;
        rd_reg   = vmask_q;
        rd_state = 1'b1;
      end
      ST_READ: begin
        rd_need  = read_cnt_t'(fields);
        rd_reg   = (store_q ? vd_q : vd_old_q) + (vreg_t'(rd_req_q) << rlog_q) + vreg_t'(row_q);
        rd_state = 1'b1;
      end
      ST_INDEX: begin
        rd_need  = 4'd1;
        rd_reg   = index_want_q;
        rd_state = 1'b1;
      end
      ST_REPAIR: begin
        rd_need  = read_cnt_t'(stop_field_q);
        rd_reg   = vd_old_q + (vreg_t'(rd_req_q) << rlog_q) + vreg_t'(row_q);
        rd_state = 1'b1;
      end
      default: ;
    endcase
  end

  // A request once offered is held until taken, even when its state is abandoned. Its response is then
  // dropped.
  logic rd_fire_stale;
  logic rd_fire_live;

  assign vrf_rd_valid_o = rd_pend_q || (rd_state && rd_req_q < rd_need);
  assign vrf_rd_o.vreg = rd_pend_q ? rd_pend_reg_q : rd_reg;
  assign rd_fire = vrf_rd_valid_o && vrf_rd_ready_i;
  assign rd_fire_stale = rd_fire && rd_pend_q && rd_stale_q;
  assign rd_fire_live = rd_fire && !rd_fire_stale;
  assign rsp_drop = vrf_rd_rsp_valid_i && drop_q != '0;
  assign rsp_take = vrf_rd_rsp_valid_i && drop_q == '0;

  // RESULTS
  logic res_live;
  logic res_done;
  logic res_store_write;
  logic res_retry;
  logic res_fault;
  logic res_trim;
  logic cw_free;

  assign cw_free = !cw_valid_q || csb_wr_ready_i;
  assign res_live = res_valid_i && res_acc_i.epoch == epoch_q && state_q != ST_IDLE && !stopped_q;
  assign res_done = res_live && res_i.outcome == VOUT_DONE && (!res_acc_i.is_store || cw_free);
  assign res_store_write = res_done && res_acc_i.is_store;
  assign res_retry = res_live && (res_i.outcome == VOUT_RETRY ||
      (res_i.outcome == VOUT_DONE && res_acc_i.is_store && !cw_free));
  assign res_fault = res_live && res_i.outcome == VOUT_FAULT;
  assign res_trim = desc_ff_q && res_acc_i.elem != '0;
  assign rewind_o = res_retry || res_fault;

  // Bytes of one access, and the load bytes placed at their row buffer bytes
  xword_t store_word;
  logic [7:0] store_bytes;
  logic [VLEN-1:0] load_placed;
  logic [VLENB-1:0] load_be;

  assign load_placed = VLEN'(res_i.data) << (8 * 32'(res_acc_i.vbyte));
  assign load_be = VLENB'(store_bytes) << res_acc_i.vbyte;

  // Store bytes rotated onto their lanes within the word

  always_comb begin
    for (int lane = 0; lane < XLEN / 8; lane++) begin
      logic [2:0] source;
      source = 3'(lane) - res_i.pa[2:0];
      store_word[8*lane+:8] = res_acc_i.st_data[8*source+:8];
    end
    store_bytes = (8'd1 << size_bytes(res_acc_i.size)) - 8'd1;
  end

  // NEXT ACCESS
  logic gen_free;
  logic gen_go;
  logic last_field;

  assign gen_free = !acc_valid_q || acc_take_i;
  assign gen_go = state_q == ST_ELEM && !wait_q && !stopped_q && gen_free && !res_retry && !res_fault;
  assign last_field = field_q == nf_q;

  va_t field_offset;

  assign field_offset = va_t'(field_q) << dlog_q;

  always_comb begin
    acc_d          = acc_q;
    acc_d.is_store = store_q;
    acc_d.epoch    = epoch_q;
    // One three-input add for indexed forms, not two in a row
    acc_d.va       = indexed_q ? base_q + index_value + field_offset : elem_va_q + field_offset;
    acc_d.size     = lcr_size_e'(dlog_q);
    acc_d.sq_tail  = sq_tail_q;
    acc_d.elem     = elem_q;
    acc_d.field    = field_q;
    acc_d.elem_va  = cur_elem_va;
    acc_d.vbyte    = elem_vbyte;
    acc_d.st_data  = xword_t'(buf_q[field_q] >> (8 * 32'(elem_vbyte)));
    acc_d.grp      = '0;
  end

  // CONTROL
  always_comb begin
    state_d        = state_q;
    row_d          = row_q;
    elem_d         = elem_q;
    field_d        = field_q;
    elem_va_d      = elem_va_q;
    epoch_d        = epoch_q;
    prep_d         = prep_q;
    prep_rest_d    = prep_rest_q;
    prep_step_d    = prep_step_q;
    wr_field_d     = wr_field_q;
    wait_d         = wait_q;
    timer_d        = timer_q;
    stopped_d      = stopped_q;
    stop_fault_d   = stop_fault_q;
    stop_elem_d    = stop_elem_q;
    stop_field_d   = stop_field_q;
    stop_cause_d   = stop_cause_q;
    stop_tval_d    = stop_tval_q;
    buf_d          = buf_q;
    mask_d         = mask_q;
    index_d        = index_q;
    index_reg_d    = index_reg_q;
    index_valid_d  = index_valid_q;
    rd_req_d       = rd_req_q + read_cnt_t'(rd_fire_live);
    rd_rsp_d       = rd_rsp_q + read_cnt_t'(rsp_take);
    outstanding_d  = outstanding_q + read_cnt_t'(rd_fire) - read_cnt_t'(vrf_rd_rsp_valid_i);
    drop_d         = drop_q - read_cnt_t'(rsp_drop) + read_cnt_t'(rd_fire_stale);
    rd_pend_d      = vrf_rd_valid_o && !vrf_rd_ready_i;
    rd_stale_d     = rd_pend_q && rd_stale_q;
    acc_valid_d    = acc_valid_q && !acc_take_i;
    inflight_d     = inflight_q + INFLIGHT_W'(acc_valid_q && acc_take_i) - INFLIGHT_W'(res_valid_i);
    cw_valid_d     = cw_valid_q && !csb_wr_ready_i;
    cw_line_d      = cw_line_q;
    cw_mask_d      = cw_mask_q;
    cw_word_d      = cw_word_q;
    done_o         = 1'b0;
    vrf_wr_valid_o = 1'b0;

    // read responses
    if (rsp_take) begin
      case (state_q)
        ST_MASK: mask_d = vrf_rd_rsp_data_i;
        ST_INDEX: begin
          index_d       = vrf_rd_rsp_data_i;
          index_reg_d   = index_asked_q;
          index_valid_d = 1'b1;
        end
        ST_READ: buf_d[rd_rsp_q[FIELD_W-1:0]] = vrf_rd_rsp_data_i;
        ST_REPAIR: begin
          for (int b = 0; b < VLENB; b++) begin
            if (b >= 32'(VBYTE_W'(stop_elem_q << dlog_q)) &&
                b < 32'(VBYTE_W'(stop_elem_q << dlog_q)) + (32'd1 << dlog_q)) begin
              buf_d[rd_rsp_q[FIELD_W-1:0]][8*b+:8] = vrf_rd_rsp_data_i[8*b+:8];
            end
          end
        end
        default: ;
      endcase
    end

    // outcomes
    if (res_done && !res_acc_i.is_store) begin
      for (int b = 0; b < VLENB; b++) begin
        if (load_be[b]) begin
          buf_d[res_acc_i.field][8*b+:8] = load_placed[8*b+:8];
        end
      end
    end
    if (res_store_write) begin
      cw_valid_d = 1'b1;
      cw_line_d  = res_i.pa[PA_W-1:LINE_OFF_W];
      cw_mask_d  = LINE_BYTES'(store_bytes) << res_i.pa[LINE_OFF_W-1:0];
      cw_word_d  = store_word;
    end
    if (res_retry) begin
      elem_d      = res_acc_i.elem;
      field_d     = res_acc_i.field;
      elem_va_d   = res_acc_i.elem_va;
      epoch_d     = epoch_q + 1'b1;
      acc_valid_d = 1'b0;
      wait_d      = res_i.wake == VWAKE_EVENT && res_i.outcome == VOUT_RETRY;
      timer_d     = '1;
      if (state_q == ST_DRAIN) begin
        state_d = ST_ELEM;
      end
    end
    if (res_fault) begin
      stopped_d    = 1'b1;
      stop_fault_d = 1'b1;
      stop_elem_d  = res_acc_i.elem;
      stop_field_d = res_acc_i.field;
      stop_cause_d = res_i.cause;
      stop_tval_d  = res_acc_i.va;
      epoch_d      = epoch_q + 1'b1;
      acc_valid_d  = 1'b0;
      wait_d       = 1'b0;
      drop_d       = outstanding_d;
      rd_stale_d   = 1'b1;
      rd_req_d     = '0;
      rd_rsp_d     = '0;
      wr_field_d   = '0;
      if (store_q) begin
        state_d = ST_FINISH;
      end else if (res_acc_i.field != '0) begin
        state_d = ST_REPAIR;
      end else begin
        state_d = ST_WRITE;
      end
    end

    // waiting for a wake
    if (wait_q && !res_retry) begin
      timer_d = timer_q - 1'b1;
      if (wake_i || timer_q == '0) begin
        wait_d = 1'b0;
      end
    end

    // next access
    if (gen_go) begin
      if (!elem_in_row) begin
        state_d = ST_DRAIN;
      end else if (!elem_active) begin
        elem_d    = elem_q + 1'b1;
        elem_va_d = elem_va_q + step_q;
      end else if (indexed_q && (!index_valid_q || index_reg_q != index_need)) begin
        state_d  = ST_INDEX;
        rd_req_d = '0;
        rd_rsp_d = '0;
      end else begin
        acc_valid_d = 1'b1;
        field_d     = last_field ? '0 : field_q + 1'b1;
        if (last_field) begin
          elem_d    = elem_q + 1'b1;
          elem_va_d = elem_va_q + step_q;
        end
      end
    end

    // states
    case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          state_d       = poison_i && is_store_i ? ST_FINISH : desc_i.vm ? ST_PREP : ST_MASK;
          row_d         = start_row_i;
          elem_d        = desc_i.vstart;
          field_d       = '0;
          elem_va_d     = base_i;
          prep_d        = '0;
          prep_rest_d   = desc_i.vstart;
          prep_step_d   = step_d;
          wait_d        = 1'b0;
          stopped_d     = poison_i;
          stop_fault_d  = 1'b0;
          stop_elem_d   = '0;
          stop_field_d  = '0;
          stop_cause_d  = CAUSE_NONE;
          stop_tval_d   = '0;
          index_valid_d = 1'b0;
          rd_req_d      = '0;
          rd_rsp_d      = '0;
          wr_field_d    = '0;
        end
      end
      ST_MASK: begin
        if (rd_rsp_q == rd_need) begin
          state_d = ST_PREP;
        end
      end
      ST_PREP: begin
        // base + vstart x step by shift and add, one bit a cycle, the shifted step held in a register
        if (!indexed_q && prep_rest_q[0]) begin
          elem_va_d = elem_va_q + prep_step_q;
        end
        prep_d      = prep_q + 1'b1;
        prep_rest_d = prep_rest_q >> 1;
        prep_step_d = prep_step_q << 1;
        if (32'(prep_q) == VL_W - 1 || prep_rest_q == '0) begin
          state_d  = ST_READ;
          rd_req_d = '0;
          rd_rsp_d = '0;
        end
      end
      ST_READ: begin
        if (rd_rsp_q == rd_need) begin
          state_d = stopped_q ? ST_WRITE : ST_ELEM;
          wr_field_d = '0;
        end
      end
      ST_INDEX: begin
        if (rd_rsp_q == rd_need && !res_fault) begin
          state_d = ST_ELEM;
        end
      end
      ST_DRAIN: begin
        if (!acc_valid_q && inflight_q == '0 && !res_retry && !wait_q) begin
          if (!store_q) begin
            state_d    = ST_WRITE;
            wr_field_d = '0;
          end else if (32'(row_q) + 1 < 32'(rows)) begin
            state_d  = ST_READ;
            row_d    = row_q + 1'b1;
            rd_req_d = '0;
            rd_rsp_d = '0;
          end else begin
            state_d = ST_FINISH;
          end
        end
      end
      ST_REPAIR: begin
        if (rd_rsp_q == rd_need) begin
          state_d    = ST_WRITE;
          wr_field_d = '0;
        end
      end
      ST_WRITE: begin
        vrf_wr_valid_o = 1'b1;
        wr_field_d     = wr_field_q + 1'b1;
        if (wr_field_q == nf_q) begin
          if (32'(row_q) + 1 < 32'(rows)) begin
            state_d  = ST_READ;
            row_d    = row_q + 1'b1;
            rd_req_d = '0;
            rd_rsp_d = '0;
          end else begin
            state_d = ST_FINISH;
          end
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
      acc_valid_d = 1'b0;
      wait_d      = 1'b0;
      drop_d      = outstanding_d;
      rd_stale_d  = 1'b1;
    end
  end

  assign vrf_wr_o.vreg = vd_q + (vreg_t'(wr_field_q) << rlog_q) + vreg_t'(row_q);
  assign vrf_wr_o.be   = '1;
  assign vrf_wr_o.data = buf_q[wr_field_q];

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      row_q         <= '0;
      elem_q        <= '0;
      field_q       <= '0;
      epoch_q       <= '0;
      prep_q        <= '0;
      prep_rest_q   <= '0;
      wr_field_q    <= '0;
      wait_q        <= 1'b0;
      timer_q       <= '0;
      stopped_q     <= 1'b0;
      stop_fault_q  <= 1'b0;
      stop_elem_q   <= '0;
      stop_field_q  <= '0;
      stop_cause_q  <= CAUSE_NONE;
      index_valid_q <= 1'b0;
      rd_req_q      <= '0;
      rd_rsp_q      <= '0;
      outstanding_q <= '0;
      drop_q        <= '0;
      rd_pend_q     <= 1'b0;
      rd_stale_q    <= 1'b0;
      acc_valid_q   <= 1'b0;
      inflight_q    <= '0;
      cw_valid_q    <= 1'b0;
    end else begin
      state_q       <= state_d;
      row_q         <= row_d;
      elem_q        <= elem_d;
      field_q       <= field_d;
      epoch_q       <= epoch_d;
      prep_q        <= prep_d;
      prep_rest_q   <= prep_rest_d;
      wr_field_q    <= wr_field_d;
      wait_q        <= wait_d;
      timer_q       <= timer_d;
      stopped_q     <= stopped_d;
      stop_fault_q  <= stop_fault_d;
      stop_elem_q   <= stop_elem_d;
      stop_field_q  <= stop_field_d;
      stop_cause_q  <= stop_cause_d;
      index_valid_q <= index_valid_d;
      rd_req_q      <= rd_req_d;
      rd_rsp_q      <= rd_rsp_d;
      outstanding_q <= outstanding_d;
      drop_q        <= drop_d;
      rd_pend_q     <= rd_pend_d;
      rd_stale_q    <= rd_stale_d;
      acc_valid_q   <= acc_valid_d;
      inflight_q    <= inflight_d;
      cw_valid_q    <= cw_valid_d;
    end
  end

  // Operation fields, buffers and payloads
  always_ff @(posedge clk_i) begin
    if (state_q == ST_IDLE && start_i) begin
      store_q <= is_store_i;
      indexed_q <= desc_i.mode inside {VMODE_IDX_UNORD, VMODE_IDX_ORD};
      dlog_q <= dlog_d;
      ilog_q <= desc_i.eew;
      nf_q <= nf_d;
      rlog_q <= rlog_d;
      evl_q <= evl_d;
      vm_q <= desc_i.vm || desc_i.mode inside {VMODE_WHOLE, VMODE_MASK};
      desc_ff_q <= desc_i.ff && desc_i.mode == VMODE_UNIT && !is_store_i;
      vd_q <= desc_i.vd;
      vd_old_q <= desc_i.vd_old;
      vs2_q <= desc_i.vs2;
      vmask_q <= desc_i.vmask;
      base_q <= base_i;
      step_q <= step_d;
      sq_tail_q <= sq_tail_i;
    end
    elem_va_q   <= elem_va_d;
    prep_step_q <= prep_step_d;
    stop_tval_q <= stop_tval_d;
    buf_q       <= buf_d;
    mask_q      <= mask_d;
    index_q     <= index_d;
    index_reg_q <= index_reg_d;
    if (gen_go) begin
      acc_q <= acc_d;
    end
    if (rd_fire_live) begin
      index_asked_q <= rd_reg;
    end
    rd_pend_reg_q <= vrf_rd_o.vreg;
    if (gen_go) begin
      index_want_q <= index_need;
    end
    cw_line_q <= cw_line_d;
    cw_mask_q <= cw_mask_d;
    cw_word_q <= cw_word_d;
  end

  // OUTPUTS
  assign busy_o         = state_q != ST_IDLE;
  assign acc_valid_o    = acc_valid_q;
  assign acc_o          = acc_q;
  assign epoch_o        = epoch_q;
  assign csb_wr_valid_o = cw_valid_q;
  assign csb_wr_line_o  = cw_line_q;
  assign csb_wr_mask_o  = cw_mask_q;
  assign csb_wr_word_o  = cw_word_q;
  assign done_fault_o   = stop_fault_q;
  assign done_elem_o    = stop_elem_q;
  assign done_cause_o   = stop_cause_q;
  assign done_tval_o    = stop_tval_q;

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^{res_acc_i.sq_tail, res_acc_i.grp};
`endif

  `LCR_ASSERT_KNOWN(a_state_known, state_q)
  `LCR_ASSERT_KNOWN(a_outputs_known, {acc_valid_o, vrf_rd_valid_o, vrf_wr_valid_o, csb_wr_valid_o,
                                      done_o})
  `LCR_ASSERT_HANDSHAKE(a_vrf_rd, vrf_rd_valid_o, vrf_rd_ready_i, vrf_rd_o)
  `LCR_ASSERT_HANDSHAKE(a_csb_wr, csb_wr_valid_o, csb_wr_ready_i, {csb_wr_line_o, csb_wr_mask_o,
                                                                   csb_wr_word_o})
  `LCR_ASSERT(a_no_response_unasked, vrf_rd_rsp_valid_i |-> outstanding_q != '0)
  `LCR_ASSERT(a_inflight_bound, inflight_q <= INFLIGHT_W'(4))
  `LCR_ASSERT(a_result_in_flight, res_valid_i |-> inflight_q != '0)
  `LCR_ASSERT(a_start_when_idle, start_i |-> state_q == ST_IDLE)
  `LCR_ASSERT(a_group_fits, state_q != ST_IDLE |-> 32'(fields) * 32'(rows) <= 8)
  `LCR_ASSERT(a_store_mask, csb_wr_valid_o |-> csb_wr_mask_o != '0)

  `LCR_COVER(c_rewind, res_retry)
  `LCR_COVER(c_fault, res_fault && !res_trim)
  `LCR_COVER(c_trim, res_fault && res_trim)
  `LCR_COVER(c_repair, state_q == ST_REPAIR && rsp_take)
  `LCR_COVER(c_abort_busy, abort_i && state_q != ST_IDLE)
  `LCR_COVER(c_drop, rsp_drop)

endmodule
