// Vector memory sequencer: operation slots, start conditions, completion and the access lanes.
module lcr_vseq
  import lcr_pkg::*;
  import lcr_vseq_pkg::*;
#(
    parameter lcr_pma_region_t [PMA_NUM-1:0] PMA_REGIONS = PMA_REGIONS_DEFAULT
) (
    input logic clk_i,
    // The assertions read the reset in disable iff, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // DISPATCH
    input  lcr_disp_t [DISPATCH_W-1:0] disp_i,
    input  logic                       disp_fire_i,
    input  lq_idx_t   [DISPATCH_W-1:0] lq_alloc_idx_i,
    input  sq_idx_t   [DISPATCH_W-1:0] sq_alloc_idx_i,
    input  sq_idx_t   [DISPATCH_W-1:0] sq_tail_at_slot_i,
    output logic                       disp_ready_o,       // four slots free

    // FLUSH AND HEAD
    input logic     flush_valid_i,
    input rob_idx_t flush_rob_idx_i,
    input rob_idx_t rob_head_i,

    // OPERANDS
    input  logic           vop_issue_valid_i,
    output logic           vop_issue_ready_o,
    input  lcr_vop_issue_t vop_issue_i,

    // START CONDITIONS
    input logic                    lq_head_valid_i,
    input lq_idx_t                 lq_head_idx_i,
    input logic     [LQ_DEPTH-1:0] lq_entry_done_i,
    input logic                    sq_uncommitted_valid_i,
    input sq_idx_t                 sq_uncommitted_idx_i,
    input logic                    sq_addr_wr_valid_i,
    input sq_idx_t                 sq_addr_wr_idx_i,
    input logic                    stores_drained_i,
    input logic                    fence_block_valid_i,     // a fence or aq op holds younger loads
    input rob_idx_t                fence_block_rob_i,

    // NON-SPECULATIVE HANDSHAKE
    output logic     nonspec_req_o,
    output rob_idx_t nonspec_rob_idx_o,
    input  logic     nonspec_gnt_i,

    // LOAD PIPE SLOTS
    input  logic [LD_PIPES-1:0] pipe_busy_i,  // a replay pick holds L0
    output logic [LD_PIPES-1:0] pipe_take_o,

    // LANES
    output lcr_dc_tag_req_t [LD_PIPES-1:0] dc_tag_req_o,
    output lcr_tlb_req_t [LD_PIPES-1:0] tlb_req_o,
    input lcr_tlb_rsp_t [LD_PIPES-1:0] tlb_rsp_i,
    input lcr_pmp_cfg_t pmp_cfg_i,
    output lcr_dc_ld_req_t [LD_PIPES-1:0] dc_ld_req_o,
    output logic [LD_PIPES-1:0] dc_deny_o,
    input lcr_dc_ld_rsp_t [LD_PIPES-1:0] dc_ld_rsp_i,
    input lcr_dc_ld_data_t [LD_PIPES-1:0] dc_ld_data_i,
    output lcr_dc_grp_req_t [LD_PIPES-1:0] dc_grp_req_o,
    input lcr_dc_grp_data_t [LD_PIPES-1:0] dc_grp_data_i,
    input logic [LD_PIPES-1:0] dc_mshr_wait_i,
    input logic [LD_PIPES-1:0] dc_mshr_busy_i,
    output lcr_fwd_req_t [LD_PIPES-1:0] fwd_req_o,
    output pa_t [LD_PIPES-1:0] csb_fwd_paddr_o,
    input lcr_fwd_rsp_t [LD_PIPES-1:0] sq_fwd_rsp_i,
    input lcr_fwd_rsp_t [LD_PIPES-1:0] csb_fwd_rsp_i,
    output logic [LD_PIPES-1:0][LINE_BYTES-1:0] fwd_grp_mask_o,
    input logic [LD_PIPES-1:0] sq_grp_overlap_i,
    input logic [LD_PIPES-1:0] csb_grp_overlap_i,
    output lcr_err_event_t [LD_PIPES-1:0] err_event_o,
    output logic [LD_PIPES-1:0] v1_busy_o,
    output logic [LD_PIPES-1:0] v2_busy_o,
    input logic wake_i,  // walk, fill, MSHR or SQ leave event

    // VRF
    output logic                       vrf_rd_valid_o,
    input  logic                       vrf_rd_ready_i,
    output lcr_vrf_rd_req_t            vrf_rd_o,
    input  logic                       vrf_rd_rsp_valid_i,
    input  logic            [VLEN-1:0] vrf_rd_rsp_data_i,
    output logic                       vrf_wr_valid_o,
    output lcr_vrf_wr_t                vrf_wr_o,

    // CSB WRITE
    output logic                        csb_wr_valid_o,
    input  logic                        csb_wr_ready_i,
    output logic      [LINE_ADDR_W-1:0] csb_wr_line_o,
    output logic      [ LINE_BYTES-1:0] csb_wr_mask_o,
    output csb_word_t                   csb_wr_word_o,

    // COMPLETION AND FAULT
    input  logic                    port_busy_i,      // the SQ sends a done this cycle
    output logic                    op_done_valid_o,
    output lcr_op_done_t            op_done_o,
    output logic                    fault_valid_o,
    output rob_idx_t                fault_rob_idx_o,
    output lcr_cause_e              fault_cause_o,
    output xword_t                  fault_tval_o,
    output logic         [VL_W-1:0] fault_vstart_o,

    // ORDERING CHECKS
    output logic [LD_PIPES-1:0] ord_l2_valid_o,  // vector load access in V2
    output lq_idx_t [LD_PIPES-1:0] ord_l2_lq_idx_o,
    output logic [LD_PIPES-1:0] ord_l3_read_o,  // it read the cache in V3
    output logic [LD_PIPES-1:0][LINE_ADDR_W-1:0] ord_l3_line_o,
    output lcr_ord_search_t ord_search_o  // store access into the CSB
);

  `include "lcr_assert.svh"

  typedef logic [VSLOT_W-1:0] slot_idx_t;
  typedef logic [VSLOTS-1:0] slot_vec_t;

  // SLOTS
  slot_vec_t valid_q, valid_d;
  slot_vec_t issued_q, issued_d;
  slot_vec_t started_q, started_d;
  slot_vec_t is_store_q;
  rob_idx_t [VSLOTS-1:0] rob_q;
  lq_idx_t [VSLOTS-1:0] lq_idx_q;
  sq_idx_t [VSLOTS-1:0] sq_idx_q;
  sq_idx_t [VSLOTS-1:0] sq_tail_q;
  lcr_vdesc_t [VSLOTS-1:0] desc_q;
  xword_t [VSLOTS-1:0] base_q;
  xword_t [VSLOTS-1:0] stride_q;
  slot_vec_t poison_q;
  slot_vec_t grp_q, grp_d;  // started in the group engine
  slot_vec_t slow_q, slow_d;  // runs again element by element after a window fault
  slot_vec_t grp_done_q, grp_done_d;  // every register written by the group engine
  logic [VSLOTS-1:0][2:0] resume_row_q;
  logic [VSLOTS-1:0][VL_W-1:0] resume_elem_q;  // group store hand-over

  slot_idx_t head_q, head_d;
  slot_idx_t tail_q, tail_d;
  logic [VSLOT_W:0] count_q, count_d;

  // DISPATCH
  logic disp_take;
  logic [DISPATCH_W-1:0] slot_vec;
  logic [DISPATCH_W-1:0][2:0] slot_rank;
  logic [DISPATCH_W-1:0] slot_lq;
  lq_idx_t [DISPATCH_W-1:0] slot_lq_idx;
  sq_idx_t [DISPATCH_W-1:0] slot_sq_idx;
  logic [2:0] vec_count;
  logic [2:0] pending;

  assign disp_take = disp_fire_i && !flush_valid_i;

  always_comb begin
    logic [2:0] lq_rank;
    logic [2:0] sq_rank;
    lq_rank   = '0;
    sq_rank   = '0;
    vec_count = '0;
    for (int k = 0; k < DISPATCH_W; k++) begin
      slot_vec[k] = disp_i[k].valid && disp_i[k].op inside {OP_VLOAD, OP_VSTORE};
      slot_lq[k] = disp_i[k].valid && disp_i[k].op inside {OP_LOAD, OP_VLOAD};
      slot_rank[k] = vec_count;
      slot_lq_idx[k] = lq_alloc_idx_i[lq_rank[1:0]];
      slot_sq_idx[k] = sq_alloc_idx_i[sq_rank[1:0]];
      vec_count = vec_count + 3'(slot_vec[k]);
      if (disp_i[k].valid) begin
        if (slot_lq[k]) begin
          lq_rank = lq_rank + 1'b1;
        end else begin
          sq_rank = sq_rank + 1'b1;
        end
      end
    end
  end

  // Groups registered but not yet allocated count against the free slots.
  assign pending = disp_fire_i ? vec_count : '0;
  assign disp_ready_o = VSLOTS - 32'(count_q) - 32'(pending) >= DISPATCH_W;

  // OLDER STORE ADDRESSES AND LOADS
  logic [SQ_DEPTH-1:0] sq_needs_q;
  logic [SQ_DEPTH-1:0] sq_known_q;
  logic [SQ_DEPTH-1:0] sq_lr_q;  // an LR reads at the ROB head, so younger vector loads wait for it
  logic [LQ_DEPTH-1:0] lq_vec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_needs_q <= '0;
      sq_known_q <= '0;
      sq_lr_q    <= '0;
      lq_vec_q   <= '0;
    end else begin
      if (sq_addr_wr_valid_i) begin
        sq_known_q[sq_addr_wr_idx_i] <= 1'b1;
      end
      for (int k = 0; k < DISPATCH_W; k++) begin
        if (disp_take && disp_i[k].valid) begin
          if (slot_lq[k]) begin
            lq_vec_q[slot_lq_idx[k]] <= disp_i[k].op == OP_VLOAD;
          end else begin
            sq_needs_q[slot_sq_idx[k]] <= disp_i[k].op inside {OP_STORE, OP_LR, OP_SC, OP_AMO};
            sq_lr_q[slot_sq_idx[k]]    <= disp_i[k].op == OP_LR;
            sq_known_q[slot_sq_idx[k]] <= 1'b0;
          end
        end
      end
    end
  end

  // FLUSH
  slot_vec_t kill;
  logic head_killed;

  always_comb begin
    for (int s = 0; s < VSLOTS; s++) begin
      kill[s] = flush_valid_i && valid_q[s] &&
          rob_at_or_younger(rob_q[s], flush_rob_idx_i, rob_head_i);
    end
  end

  assign head_killed = kill[head_q];

  // HEAD OPERATION
  logic head_valid;
  logic head_store;
  lcr_vdesc_t head_desc;
  logic load_ok;
  logic store_ok;
  logic [LQ_DEPTH-1:0] lq_older;
  logic [SQ_DEPTH-1:0] sq_older;
  sq_idx_t head_sq_tail;

  assign head_valid = valid_q[head_q];
  assign head_store = is_store_q[head_q];
  assign head_desc = desc_q[head_q];
  assign head_sq_tail = sq_tail_q[head_q];

  // The candidate is the oldest slot not started, since started slots are a prefix.
  slot_idx_t cand;
  lq_idx_t   cand_lq;
  sq_idx_t   cand_sq_tail;

  assign cand = head_q + slot_idx_t'($countones(started_q));
  assign cand_lq = lq_idx_q[cand];
  assign cand_sq_tail = sq_tail_q[cand];

  always_comb begin
    for (int e = 0; e < LQ_DEPTH; e++) begin
      lq_older[e] = lq_head_idx_i <= cand_lq ?
          (LQ_IDX_W'(e) >= lq_head_idx_i && LQ_IDX_W'(e) < cand_lq) :
          (LQ_IDX_W'(e) >= lq_head_idx_i || LQ_IDX_W'(e) < cand_lq);
    end
    for (int e = 0; e < SQ_DEPTH; e++) begin
      sq_older[e] = sq_uncommitted_valid_i && (sq_uncommitted_idx_i <= cand_sq_tail ?
          (SQ_IDX_W'(e) >= sq_uncommitted_idx_i && SQ_IDX_W'(e) < cand_sq_tail) :
          (SQ_IDX_W'(e) >= sq_uncommitted_idx_i || SQ_IDX_W'(e) < cand_sq_tail));
    end
  end

  assign load_ok = lq_head_valid_i && (lq_older & ~lq_entry_done_i & ~lq_vec_q) == '0 &&
      (sq_older & sq_needs_q & ~sq_known_q) == '0 && (sq_older & sq_lr_q) == '0 && !(fence_block_valid_i &&
      rob_q[cand] != fence_block_rob_i && rob_at_or_younger(
      rob_q[cand], fence_block_rob_i, rob_head_i
  ));

  // GROUP LOADS
  // Unit-stride loads of one field, whole-register and mask loads with an aligned base. Masks, vstart
  // and a tail only make the engine read vmask and vd_old.
  function automatic logic signed [3:0] lmul_log_of(logic [2:0] lmul);
    return lmul[2] ? $signed({1'b1, lmul}) : $signed({1'b0, lmul});
  endfunction

  function automatic logic [3:0] group_rows(lcr_vmode_e mode, logic [1:0] eew, logic [1:0] sew,
                                            logic [2:0] lmul, logic [2:0] nf);
    logic signed [3:0] emul_log;
    emul_log = $signed({2'b00, eew}) - $signed({2'b00, sew}) + lmul_log_of(lmul);
    case (mode)
      VMODE_WHOLE: return 4'(nf) + 4'd1;
      VMODE_MASK: return 4'd1;
      default: return emul_log > 0 ? 4'd1 << emul_log[1:0] : 4'd1;
    endcase
  endfunction

  // The decode takes the whole descriptor and leaves out vd, vs2 and ff.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lcr_vgrp_op_t group_op(lcr_vdesc_t desc);
    lcr_vgrp_op_t op;
    logic [3:0] rows;
    rows = group_rows(desc.mode, desc.eew, desc.sew, desc.lmul, desc.nf);
    op.vm = desc.vm || desc.mode != VMODE_UNIT;
    op.vmask = desc.vmask;
    op.vd_old = desc.vd_old;
    op.dlog = desc.mode == VMODE_MASK ? 2'd0 : desc.eew;
    op.lo = GBYTE_W'(desc.vstart) << op.dlog;
    case (desc.mode)
      VMODE_WHOLE: op.hi = GBYTE_W'({rows, 5'd0});
      VMODE_MASK: op.hi = (GBYTE_W'(desc.vl) + GBYTE_W'(7)) >> 3;
      default: op.hi = GBYTE_W'(desc.vl) << op.dlog;
    endcase
    return op;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Registers written by a vector load: fields times registers per field
  function automatic logic [3:0] dest_regs(lcr_vmode_e mode, logic [1:0] eew, logic [1:0] sew,
                                           logic [2:0] lmul, logic [2:0] nf);
    logic signed [3:0] lmul_log;
    logic signed [3:0] emul_log;
    lmul_log = lmul_log_of(lmul);
    emul_log = $signed({2'b00, eew}) - $signed({2'b00, sew}) + lmul_log;
    case (mode)
      VMODE_WHOLE: return 4'(nf) + 4'd1;
      VMODE_MASK: return 4'd1;
      VMODE_IDX_UNORD, VMODE_IDX_ORD:
      return (4'(nf) + 4'd1) << (lmul_log > 0 ? lmul_log[1:0] : 2'd0);
      default: return (4'(nf) + 4'd1) << (emul_log > 0 ? emul_log[1:0] : 2'd0);
    endcase
  endfunction

  lcr_vdesc_t cand_desc;
  xword_t cand_base;
  logic [3:0] cand_rows;
  lcr_vgrp_op_t cand_op;
  logic cand_group;

  assign cand_desc = desc_q[cand];
  assign cand_base = base_q[cand];
  assign cand_rows = group_rows(
      cand_desc.mode, cand_desc.eew, cand_desc.sew, cand_desc.lmul, cand_desc.nf
  );
  assign cand_op = group_op(cand_desc);

  always_comb begin
    cand_group = 1'b0;
    case (cand_desc.mode)
      VMODE_UNIT: cand_group = cand_desc.nf == '0;
      VMODE_WHOLE, VMODE_MASK: cand_group = 1'b1;
      default: ;
    endcase
    cand_group = cand_group && (cand_base[2:0] & ((3'd1 << cand_op.dlog) - 3'd1)) == '0 &&
        !poison_q[cand] && !is_store_q[cand] && !slow_q[cand];
  end

  // Registers that a load in a slot has still to write. A group load writes its registers in order,
  // so its count of writes marks the rest. The group engine reads vmask and vd_old only once they are
  // clear here, since it may read them before an older group load has sent its done.
  logic [VSLOTS-1:0][3:0] written_q;
  logic [(1<<VREG_W)-1:0] reg_pending;
  logic [(1<<VREG_W)-1:0] reg_pending_q;

  always_comb begin
    reg_pending = '0;
    for (int s = 0; s < VSLOTS; s++) begin
      logic [VREG_W:0] first;
      logic [VREG_W:0] last;
      first = {1'b0, desc_q[s].vd} + (VREG_W + 1)'(written_q[s]);
      last = {1'b0, desc_q[s].vd} + (VREG_W + 1)
          '(dest_regs(desc_q[s].mode, desc_q[s].eew, desc_q[s].sew, desc_q[s].lmul, desc_q[s].nf));
      for (int r = 0; r < (1 << VREG_W); r++) begin
        if (valid_q[s] && !is_store_q[s] && (VREG_W + 1)'(r) >= first && (VREG_W + 1)'(r) < last) begin
          reg_pending[r] = 1'b1;
        end
      end
    end
  end

  // A cycle late, which only makes the engine wait a cycle longer, because a register a slot writes is
  // never read by an older slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_pending_q <= '1;
    end else begin
      reg_pending_q <= reg_pending;
    end
  end

  assign store_ok = rob_q[head_q] == rob_head_i && stores_drained_i;

  // GROUP STORES
  // Vector stores of the group load forms with an aligned base run as windows at the ROB head.
  lcr_vgrp_op_t head_op;
  xword_t head_base;
  logic [3:0] head_rows;
  logic head_gst;

  assign head_op = group_op(head_desc);
  assign head_base = base_q[head_q];
  assign head_rows = group_rows(
      head_desc.mode, head_desc.eew, head_desc.sew, head_desc.lmul, head_desc.nf
  );

  always_comb begin
    head_gst = 1'b0;
    case (head_desc.mode)
      VMODE_UNIT: head_gst = head_desc.nf == '0;
      VMODE_WHOLE, VMODE_MASK: head_gst = 1'b1;
      default: ;
    endcase
    head_gst = head_gst && head_store && !poison_q[head_q] && !slow_q[head_q] &&
        (head_base[2:0] & ((3'd1 << head_op.dlog) - 3'd1)) == '0;
  end

  // Start
  logic gen_busy;
  logic gen_start;
  logic gen_done;
  logic gen_fault;
  logic [VL_W-1:0] gen_elem;
  lcr_cause_e gen_cause;
  xword_t gen_tval;
  logic ready_to_start;
  logic nonspec_q;
  logic finished_q;  // done sent, waiting in the slot for the trap

  // The ROB grants once, so a grant is kept until the store starts.
  logic granted_q;
  logic granted;

  assign granted = granted_q || (nonspec_q && nonspec_gnt_i);
  logic grp_busy;
  logic gst_busy;
  logic gst_start;
  logic gst_done;
  logic gst_fallback;
  logic [VL_W-1:0] gst_fallback_elem;
  logic grp_can_start;
  logic grp_start;
  logic grp_finish;
  logic grp_rewind;
  slot_idx_t grp_rewind_slot;
  logic grp_fallback;
  logic [2:0] grp_fallback_row;
  logic grp_done;
  slot_idx_t grp_done_slot;
  slot_idx_t grp_res_slot;

  // Element operations run alone as the oldest slot. Group loads follow each other.
  assign ready_to_start = head_valid && issued_q[head_q] && !started_q[head_q] && !gen_busy &&
      !grp_busy && !gst_busy && !head_killed && !(cand_group && !head_store);
  assign gen_start = ready_to_start && !head_gst &&
      (head_store ? (poison_q[head_q] || granted) : load_ok);
  assign gst_start = ready_to_start && head_gst && granted;
  assign grp_start = valid_q[cand] && issued_q[cand] && !started_q[cand] && !kill[cand] && cand_group &&
      (started_q & ~grp_q) == '0 && !gen_busy && !gst_busy && grp_can_start && load_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonspec_q <= 1'b0;
      granted_q <= 1'b0;
    end else begin
      nonspec_q <= ready_to_start && head_store && !poison_q[head_q] && store_ok && !granted &&
          !gen_start && !gst_start;
      // A group store that falls back keeps its grant for the element run.
      granted_q <= (granted && !gen_start && !gst_start && !head_killed) || gst_fallback;
    end
  end

  assign nonspec_req_o = nonspec_q;
  assign nonspec_rob_idx_o = rob_q[head_q];

  // COMPLETION
  logic pend_q;
  lcr_op_done_t pend_done_q;
  logic fault_q;
  lcr_cause_e fault_cause_q;
  xword_t fault_tval_q;
  logic [VL_W-1:0] fault_vstart_q;
  logic trim;
  logic send;

  assign trim = gen_fault && head_desc.ff && head_desc.mode == VMODE_UNIT && !head_store &&
      gen_elem != '0;
  assign grp_finish = head_valid && grp_q[head_q] && grp_done_q[head_q] && !pend_q && !gen_done &&
      !head_killed;
  assign send = pend_q && !port_busy_i && !head_killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q     <= 1'b0;
      fault_q    <= 1'b0;
      finished_q <= 1'b0;
    end else begin
      if (head_killed || (flush_valid_i && !head_valid)) begin
        pend_q     <= 1'b0;
        fault_q    <= 1'b0;
        finished_q <= 1'b0;
      end else if (gen_done || grp_finish || gst_done) begin
        pend_q     <= 1'b1;
        fault_q    <= gen_done && gen_fault && !trim;
        finished_q <= 1'b0;
      end else if (send) begin
        pend_q     <= 1'b0;
        finished_q <= fault_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_done || grp_finish || gst_done) begin
      pend_done_q         <= '0;
      pend_done_q.kind    <= DONE_VECTOR;
      pend_done_q.rob_idx <= rob_q[head_q];
      pend_done_q.poison  <= poison_q[head_q] || (gen_done && gen_fault && !trim);
      pend_done_q.fault   <= gen_done && gen_fault && !trim;
      pend_done_q.vl_trim <= gen_done && trim;
      pend_done_q.vl      <= gen_done && trim ? gen_elem : head_desc.vl;
      fault_cause_q       <= gen_cause;
      fault_tval_q        <= gen_tval;
      fault_vstart_q      <= gen_elem;
    end
  end

  assign op_done_valid_o = send;
  assign op_done_o = pend_done_q;

  // The head report follows the done.
  assign fault_valid_o = finished_q && fault_q && head_valid;
  assign fault_rob_idx_o = rob_q[head_q];
  assign fault_cause_o = fault_cause_q;
  assign fault_tval_o = fault_tval_q;
  assign fault_vstart_o = fault_vstart_q;

  // SLOT CONTROL
  logic vop_match_any;
  slot_vec_t vop_match;
  logic pop;

  logic active_q;

  assign pop = send && !fault_q;
  assign vop_issue_ready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < VSLOTS; s++) begin
      vop_match[s] = vop_issue_valid_i && vop_issue_ready_o && valid_q[s] && !issued_q[s] &&
          is_store_q[s] == vop_issue_i.is_store &&
          (vop_issue_i.is_store ? sq_idx_q[s] == vop_issue_i.sq_idx : lq_idx_q[s] == vop_issue_i.lq_idx);
    end
  end

  assign vop_match_any = |vop_match;

  logic [VSLOT_W:0] survivors;

  always_comb begin
    survivors  = '0;
    valid_d    = valid_q & ~kill;
    issued_d   = issued_q | vop_match;
    started_d  = started_q & ~kill;
    grp_d      = grp_q & ~kill;
    slow_d     = slow_q;
    grp_done_d = grp_done_q & ~kill;
    head_d     = head_q;
    tail_d     = tail_q;
    count_d    = count_q;
    if (gen_start || gst_start) begin
      started_d[head_q] = 1'b1;
    end
    if (gst_fallback) begin
      started_d[head_q] = 1'b0;
      slow_d[head_q]    = 1'b1;
    end
    if (grp_start) begin
      started_d[cand] = 1'b1;
      grp_d[cand]     = 1'b1;
    end
    if (grp_done) begin
      grp_done_d[grp_done_slot] = 1'b1;
    end
    if (grp_finish) begin
      grp_done_d[head_q] = 1'b0;
    end

    // A window retry or fault takes the start back from every younger group load, and a fault
    // also from its own.
    if (grp_rewind) begin
      for (int s = 0; s < VSLOTS; s++) begin
        if ((slot_idx_t'(s) - head_q) > (grp_rewind_slot - head_q) ||
            (grp_fallback && slot_idx_t'(s) == grp_rewind_slot)) begin
          started_d[s] = 1'b0;
          grp_d[s]     = 1'b0;
        end
      end
    end
    if (grp_fallback) begin
      slow_d[grp_rewind_slot] = 1'b1;
    end
    if (pop) begin
      valid_d[head_q]    = 1'b0;
      started_d[head_q]  = 1'b0;
      grp_d[head_q]      = 1'b0;
      grp_done_d[head_q] = 1'b0;
      head_d             = head_q + 1'b1;
      count_d            = count_q - 1'b1;
    end
    if (flush_valid_i) begin
      for (int s = 0; s < VSLOTS; s++) begin
        survivors = survivors + (VSLOT_W + 1)'(valid_d[s]);
      end
      tail_d  = head_d + slot_idx_t'(survivors);
      count_d = survivors;
    end else if (disp_take) begin
      for (int k = 0; k < DISPATCH_W; k++) begin
        if (slot_vec[k]) begin
          valid_d[tail_q+slot_idx_t'(slot_rank[k])]    = 1'b1;
          issued_d[tail_q+slot_idx_t'(slot_rank[k])]   = 1'b0;
          started_d[tail_q+slot_idx_t'(slot_rank[k])]  = 1'b0;
          grp_d[tail_q+slot_idx_t'(slot_rank[k])]      = 1'b0;
          slow_d[tail_q+slot_idx_t'(slot_rank[k])]     = 1'b0;
          grp_done_d[tail_q+slot_idx_t'(slot_rank[k])] = 1'b0;
        end
      end
      tail_d  = tail_q + slot_idx_t'(vec_count);
      count_d = count_d + (VSLOT_W + 1)'(vec_count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      issued_q   <= '0;
      started_q  <= '0;
      grp_q      <= '0;
      slow_q     <= '0;
      grp_done_q <= '0;
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
    end else begin
      valid_q    <= valid_d;
      issued_q   <= issued_d;
      started_q  <= started_d;
      grp_q      <= grp_d;
      slow_q     <= slow_d;
      grp_done_q <= grp_done_d;
      head_q     <= head_d;
      tail_q     <= tail_d;
      count_q    <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < DISPATCH_W; k++) begin
      if (disp_take && slot_vec[k]) begin
        is_store_q[tail_q+slot_idx_t'(slot_rank[k])] <= disp_i[k].op == OP_VSTORE;
        rob_q[tail_q+slot_idx_t'(slot_rank[k])]      <= disp_i[k].rob_idx;
        lq_idx_q[tail_q+slot_idx_t'(slot_rank[k])]   <= slot_lq_idx[k];
        sq_idx_q[tail_q+slot_idx_t'(slot_rank[k])]   <= slot_sq_idx[k];
        sq_tail_q[tail_q+slot_idx_t'(slot_rank[k])]  <= sq_tail_at_slot_i[k];
        desc_q[tail_q+slot_idx_t'(slot_rank[k])]     <= disp_i[k].vec;
      end
    end
    if (grp_fallback) begin
      resume_row_q[grp_rewind_slot] <= grp_fallback_row;
    end
    if (gst_fallback) begin
      resume_elem_q[head_q] <= gst_fallback_elem;
    end
    for (int s = 0; s < VSLOTS; s++) begin
      if (vop_match[s]) begin
        base_q[s]   <= vop_issue_i.base;
        stride_q[s] <= vop_issue_i.stride;
        poison_q[s] <= vop_issue_i.poison;
      end
    end
  end

  // SEQUENCE
  logic [LD_PIPES-1:0] gst_take;
  lcr_vacc_t gst_acc;
  epoch_t gst_epoch;
  logic gst_csb_wr_valid;
  logic [LINE_ADDR_W-1:0] gst_csb_wr_line;
  logic [LINE_BYTES-1:0] gst_csb_wr_mask;
  csb_word_t gst_csb_wr_word;
  logic gen_csb_wr_valid;
  logic [LINE_ADDR_W-1:0] gen_csb_wr_line;
  logic [LINE_BYTES-1:0] gen_csb_wr_mask;
  xword_t gen_csb_wr_word;
  lcr_vacc_t [LD_PIPES-1:0] acc;
  logic [LD_PIPES-1:0] acc_valid;
  logic [LD_PIPES-1:0] acc_take;
  lcr_vacc_t [LD_PIPES-1:0] gen_acc;
  epoch_t epoch;
  epoch_t grp_epoch;
  logic [LD_PIPES-1:0] gen_take;
  logic [LD_PIPES-1:0] grp_take;
  lcr_vacc_t [LD_PIPES-1:0] grp_acc;
  logic [LD_PIPES-1:0] lane_valid;
  logic [LD_PIPES-1:0] lane_read;
  logic [LD_PIPES-1:0] lane_grp;
  lcr_vacc_t [LD_PIPES-1:0] lane_acc;
  lcr_vres_t [LD_PIPES-1:0] lane_res;
  logic [LD_PIPES-1:0][3:0][XLEN-1:0] lane_grp_data;
  lcr_err_event_t [LD_PIPES-1:0] lane_err_event;
  logic gen_wr_valid;
  lcr_vrf_wr_t gen_wr;
  logic grp_wr_valid;
  lcr_vrf_wr_t grp_wr;

  // The older access of a pair goes down pipe 0 and the younger down pipe 1. A single access takes pipe 0, or
  // pipe 1 when pipe 0 is held.
  assign acc_take[0] = acc_valid[0] && pipe_busy_i != '1;
  assign acc_take[1] = acc_valid[0] && acc_valid[1] && pipe_busy_i == '0;
  assign gen_take[0] = acc_valid[0] && !pipe_busy_i[0];
  assign gen_take[1] = acc_take[1] || (acc_valid[0] && pipe_busy_i[0] && !pipe_busy_i[1]);
  assign gen_acc[0]  = acc[0];
  assign gen_acc[1]  = pipe_busy_i[0] ? acc[0] : acc[1];
  assign pipe_take_o = gen_take | grp_take | gst_take;

  // Outcomes are registered once more before the engines act on them, which keeps the RAM read,
  // the error check and the verdict out of the rewind and row paths.
  logic [LD_PIPES-1:0] out_valid_q;
  lcr_vacc_t [LD_PIPES-1:0] out_acc_q;
  lcr_vres_t [LD_PIPES-1:0] out_res_q;
  logic [LD_PIPES-1:0][3:0][XLEN-1:0] out_grp_data_q;
  logic [LD_PIPES-1:0] out_grp;
  logic [LD_PIPES-1:0] out_gst;  // window of a group store
  logic gen_rewind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= lane_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      if (lane_valid[pipe]) begin
        out_acc_q[pipe]      <= lane_acc[pipe];
        out_res_q[pipe]      <= lane_res[pipe];
        out_grp_data_q[pipe] <= lane_grp_data[pipe];
      end
    end
  end

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_lane_grp
    assign lane_grp[pipe] = lane_acc[pipe].grp.valid;
    assign out_grp[pipe]  = out_acc_q[pipe].grp.valid;
    assign out_gst[pipe]  = out_acc_q[pipe].grp.valid && out_acc_q[pipe].is_store;

    // An access behind a rewind is dropped, and its pass again raises the error event. So is a
    // window half whose other half does not complete, unless it stops the load on an uncorrectable
    // word itself, because such a window is not read again, and the younger element access of a pair
    // whose older one in lane 0 does not complete.
    logic other_half_fails;
    logic older_fails;

    assign other_half_fails = lane_valid[1-pipe] && lane_grp[1-pipe] &&
        lane_res[1-pipe].outcome != VOUT_DONE;
    assign older_fails = pipe == 1 && lane_valid[0] && !lane_grp[0] && lane_res[0].outcome != VOUT_DONE;

    always_comb begin
      err_event_o[pipe] = lane_err_event[pipe];
      err_event_o[pipe].valid = lane_err_event[pipe].valid && !gen_rewind &&
          !(lane_grp[pipe] && (grp_rewind || (other_half_fails &&
          !lane_err_event[pipe].uncorrectable))) && !(!lane_grp[pipe] && older_fails);
    end
  end

  // A group load that fell back resumes at its first register not yet written, or at its own vstart
  // when that is later.
  lcr_vdesc_t gen_desc;
  logic [2:0] gen_row;

  always_comb begin
    logic [VL_W-1:0] row_elem;
    gen_desc = head_desc;
    gen_row  = '0;
    row_elem = '0;
    if (slow_q[head_q] && head_store) begin
      // A group store resumes at the first element of its failing window, which is mid-row.
      row_elem = resume_elem_q[head_q];
      gen_row  = 3'(({3'd0, row_elem} << head_op.dlog) >> 5);
      if (row_elem > head_desc.vstart) begin
        gen_desc.vstart = row_elem;
      end
    end else if (slow_q[head_q]) begin
      gen_row  = resume_row_q[head_q];
      row_elem = VL_W'({gen_row, 5'd0} >> (head_desc.mode == VMODE_MASK ? 2'd0 : head_desc.eew));
      if (row_elem > head_desc.vstart) begin
        gen_desc.vstart = row_elem;
      end
    end
  end

  // VRF READ PORT
  // The group engine reads only while the element sequencer is idle and has no answer due, so the
  // answers of the two never interleave.
  logic gen_rd_valid;
  lcr_vrf_rd_req_t gen_rd;
  logic grp_rd_valid;
  lcr_vrf_rd_req_t grp_rd;
  logic [4:0] gen_rd_due_q;
  logic gen_rsp_valid;
  logic grp_rsp_valid;
  logic grp_rd_allow;

  logic gst_rd_valid;
  lcr_vrf_rd_req_t gst_rd;
  logic gst_rd_due;
  logic gst_rsp_valid;

  // The group engine and the group store engine never hold reads at the same time.
  assign vrf_rd_valid_o = gen_rd_valid || grp_rd_valid || gst_rd_valid;
  assign vrf_rd_o = grp_rd_valid ? grp_rd : gst_rd_valid ? gst_rd : gen_rd;
  assign gen_rsp_valid = vrf_rd_rsp_valid_i && gen_rd_due_q != '0;
  assign gst_rsp_valid = vrf_rd_rsp_valid_i && gen_rd_due_q == '0 && gst_rd_due;
  assign grp_rsp_valid = vrf_rd_rsp_valid_i && gen_rd_due_q == '0 && !gst_rd_due;
  assign grp_rd_allow = !gen_busy && !gen_rd_valid && gen_rd_due_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_rd_due_q <= '0;
    end else begin
      gen_rd_due_q <= gen_rd_due_q + 5'(gen_rd_valid && vrf_rd_ready_i) - 5'(gen_rsp_valid);
    end
  end

  lcr_vseq_gen u_gen (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (gen_start),
      .start_row_i       (gen_row),
      .desc_i            (gen_desc),
      .is_store_i        (head_store),
      .base_i            (base_q[head_q]),
      .stride_i          (stride_q[head_q]),
      .poison_i          (poison_q[head_q]),
      .sq_tail_i         (head_sq_tail),
      .abort_i           (head_killed && gen_busy),
      .busy_o            (gen_busy),
      .vrf_rd_valid_o    (gen_rd_valid),
      .vrf_rd_ready_i    (vrf_rd_ready_i),
      .vrf_rd_o          (gen_rd),
      .vrf_rd_rsp_valid_i(gen_rsp_valid),
      .vrf_rd_rsp_data_i (vrf_rd_rsp_data_i),
      .vrf_wr_valid_o    (gen_wr_valid),
      .vrf_wr_o          (gen_wr),
      .acc_valid_o       (acc_valid),
      .acc_o             (acc),
      .acc_take_i        (acc_take),
      .epoch_o           (epoch),
      .res_valid_i       (out_valid_q & ~out_grp),
      .res_acc_i         (out_acc_q),
      .res_i             (out_res_q),
      .rewind_o          (gen_rewind),
      .wake_i            (wake_i),
      .csb_wr_valid_o    (gen_csb_wr_valid),
      .csb_wr_ready_i    (csb_wr_ready_i),
      .csb_wr_line_o     (gen_csb_wr_line),
      .csb_wr_mask_o     (gen_csb_wr_mask),
      .csb_wr_word_o     (gen_csb_wr_word),
      .done_o            (gen_done),
      .done_fault_o      (gen_fault),
      .done_elem_o       (gen_elem),
      .done_cause_o      (gen_cause),
      .done_tval_o       (gen_tval)
  );

  lcr_vseq_grp u_grp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (grp_start),
      .start_slot_i      (cand),
      .start_vd_i        (cand_desc.vd),
      .start_base_i      (cand_base),
      .start_rows_i      (cand_rows),
      .start_sq_tail_i   (cand_sq_tail),
      .start_op_i        (cand_op),
      .can_start_o       (grp_can_start),
      .head_i            (head_q),
      .kill_i            (kill),
      .pipe_busy_i       (pipe_busy_i),
      .take_o            (grp_take),
      .acc_o             (grp_acc),
      .epoch_o           (grp_epoch),
      .res_valid_i       (out_valid_q & ~out_gst),
      .res_acc_i         (out_acc_q),
      .res_i             (out_res_q),
      .res_data_i        (out_grp_data_q),
      .res_slot_o        (grp_res_slot),
      .res_op_i          (group_op(desc_q[grp_res_slot])),
      .wake_i            (wake_i),
      .rd_allow_i        (grp_rd_allow),
      .reg_pending_i     (reg_pending_q),
      .vrf_rd_valid_o    (grp_rd_valid),
      .vrf_rd_ready_i    (vrf_rd_ready_i),
      .vrf_rd_o          (grp_rd),
      .vrf_rd_rsp_valid_i(grp_rsp_valid),
      .vrf_rd_rsp_data_i (vrf_rd_rsp_data_i),
      .vrf_wr_valid_o    (grp_wr_valid),
      .vrf_wr_o          (grp_wr),
      .done_o            (grp_done),
      .done_slot_o       (grp_done_slot),
      .rewind_o          (grp_rewind),
      .rewind_slot_o     (grp_rewind_slot),
      .fallback_o        (grp_fallback),
      .fallback_row_o    (grp_fallback_row),
      .busy_o            (grp_busy)
  );

  lcr_vseq_gst u_gst (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (gst_start),
      .start_slot_i      (head_q),
      .start_vd_i        (head_desc.vd),
      .start_base_i      (head_base),
      .start_rows_i      (head_rows),
      .start_op_i        (head_op),
      .kill_i            (kill),
      .busy_o            (gst_busy),
      .pipe_busy_i       (pipe_busy_i),
      .take_o            (gst_take),
      .acc_o             (gst_acc),
      .epoch_o           (gst_epoch),
      .res_valid_i       (out_valid_q & out_gst),
      .res_acc_i         (out_acc_q),
      .res_i             (out_res_q),
      .wake_i            (wake_i),
      .rd_allow_i        (grp_rd_allow),
      .vrf_rd_valid_o    (gst_rd_valid),
      .vrf_rd_ready_i    (vrf_rd_ready_i),
      .vrf_rd_o          (gst_rd),
      .rd_due_o          (gst_rd_due),
      .vrf_rd_rsp_valid_i(gst_rsp_valid),
      .vrf_rd_rsp_data_i (vrf_rd_rsp_data_i),
      .csb_wr_valid_o    (gst_csb_wr_valid),
      .csb_wr_ready_i    (csb_wr_ready_i),
      .csb_wr_line_o     (gst_csb_wr_line),
      .csb_wr_mask_o     (gst_csb_wr_mask),
      .csb_wr_word_o     (gst_csb_wr_word),
      .done_o            (gst_done),
      .fallback_o        (gst_fallback),
      .fallback_elem_o   (gst_fallback_elem)
  );

  assign vrf_wr_valid_o = gen_wr_valid || grp_wr_valid;
  assign vrf_wr_o = grp_wr_valid ? grp_wr : gen_wr;

  // Group writes counted per slot, for the registers still pending
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      if (grp_wr_valid) begin
        written_q[grp_done_slot] <= written_q[grp_done_slot] + 1'b1;
      end
      if (grp_start) begin
        written_q[cand] <= '0;
      end
      for (int k = 0; k < DISPATCH_W; k++) begin
        if (disp_take && slot_vec[k]) begin
          written_q[tail_q+slot_idx_t'(slot_rank[k])] <= '0;
        end
      end
    end
  end

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_lane
    lcr_vseq_lane #(
        .PMA_REGIONS(PMA_REGIONS)
    ) u_lane (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(pipe_take_o[pipe]),
        .in_i(gst_take[pipe] ? gst_acc : grp_take[pipe] ? grp_acc[pipe] : gen_acc[pipe]),
        .epoch_i(epoch),
        .grp_epoch_i(gst_busy ? gst_epoch : grp_epoch),
        .dc_tag_req_o(dc_tag_req_o[pipe]),
        .tlb_req_o(tlb_req_o[pipe]),
        .tlb_rsp_i(tlb_rsp_i[pipe]),
        .pmp_cfg_i(pmp_cfg_i),
        .dc_ld_req_o(dc_ld_req_o[pipe]),
        .dc_deny_o(dc_deny_o[pipe]),
        .dc_ld_rsp_i(dc_ld_rsp_i[pipe]),
        .dc_ld_data_i(dc_ld_data_i[pipe]),
        .dc_grp_req_o(dc_grp_req_o[pipe]),
        .dc_grp_data_i(dc_grp_data_i[pipe]),
        .dc_mshr_wait_i(dc_mshr_wait_i[pipe]),
        .dc_mshr_busy_i(dc_mshr_busy_i[pipe]),
        .fwd_req_o(fwd_req_o[pipe]),
        .csb_fwd_paddr_o(csb_fwd_paddr_o[pipe]),
        .sq_fwd_rsp_i(sq_fwd_rsp_i[pipe]),
        .csb_fwd_rsp_i(csb_fwd_rsp_i[pipe]),
        .fwd_grp_mask_o(fwd_grp_mask_o[pipe]),
        .sq_grp_overlap_i(sq_grp_overlap_i[pipe]),
        .csb_grp_overlap_i(csb_grp_overlap_i[pipe]),
        .v1_busy_o(v1_busy_o[pipe]),
        .v2_busy_o(v2_busy_o[pipe]),
        .out_valid_o(lane_valid[pipe]),
        .out_read_o(lane_read[pipe]),
        .out_acc_o(lane_acc[pipe]),
        .out_res_o(lane_res[pipe]),
        .out_grp_data_o(lane_grp_data[pipe]),
        .err_event_o(lane_err_event[pipe])
    );
  end

  // CSB WRITE
  // One engine runs a store at a time, so at most one of the write registers is full.
  assign csb_wr_valid_o = gen_csb_wr_valid || gst_csb_wr_valid;
  assign csb_wr_line_o = gst_csb_wr_valid ? gst_csb_wr_line : gen_csb_wr_line;
  assign csb_wr_mask_o = gst_csb_wr_valid ? gst_csb_wr_mask : gen_csb_wr_mask;
  assign csb_wr_word_o = gst_csb_wr_valid ? gst_csb_wr_word :
      {(CSB_WR_BYTES / (XLEN / 8)) {gen_csb_wr_word}};

  // ORDERING TAPS
  // Each lane's load access carries the LQ index of its operation to V2, where the load-load check
  // takes it in place of the pipe's L2 index. Its line and read flag follow in V3 from the lane's flops.
  logic [LD_PIPES-1:0] tap_v1_q;
  logic [LD_PIPES-1:0] tap_v2_q;
  lq_idx_t [LD_PIPES-1:0] tap_v1_lq_q;
  lq_idx_t [LD_PIPES-1:0] tap_v2_lq_q;
  logic [LD_PIPES-1:0] tap_load;

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_tap
    assign tap_load[pipe] = pipe_take_o[pipe] && (grp_take[pipe] || (!gst_take[pipe] &&
        !gen_acc[pipe].is_store));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_v1_q <= '0;
      tap_v2_q <= '0;
    end else begin
      tap_v1_q <= tap_load;
      tap_v2_q <= tap_v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      tap_v1_lq_q[pipe] <= grp_take[pipe] ? lq_idx_q[grp_acc[pipe].grp.slot] : lq_idx_q[head_q];
    end
    tap_v2_lq_q <= tap_v1_lq_q;
  end

  assign ord_l2_valid_o  = tap_v2_q;
  assign ord_l2_lq_idx_o = tap_v2_lq_q;
  assign ord_l3_read_o   = lane_read;

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_tap_line
    assign ord_l3_line_o[pipe] = lane_res[pipe].pa[PA_W-1:LINE_OFF_W];
  end

  // A store access searches the LQ in the cycle the CSB takes its bytes. The store is the head slot
  // until its done, which follows the last write.
  always_comb begin
    ord_search_o         = '0;
    ord_search_o.valid   = csb_wr_valid_o && csb_wr_ready_i;
    ord_search_o.rob_idx = rob_q[head_q];
    ord_search_o.sq_idx  = sq_idx_q[head_q];
    ord_search_o.line    = csb_wr_line_o;
    ord_search_o.mask    = csb_wr_mask_o;
  end

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^{vop_match_any, cand_desc};
`endif

  `LCR_ASSERT(a_count_matches, count_q == (VSLOT_W + 1)'($countones(valid_q)))
  `LCR_ASSERT(a_no_overflow, disp_take |-> 32'(count_q) + 32'(vec_count) <= VSLOTS)
  `LCR_ASSERT(
      a_pair_in_order,
      lane_valid == '1 && lane_grp == '0 |-> lane_acc[0].elem < lane_acc[1].elem || (lane_acc[0].elem == lane_acc[1].elem && lane_acc[0].field < lane_acc[1].field))
  `LCR_ASSERT(a_take_matches, $countones(gen_take) == $countones(acc_take))
  `LCR_ASSERT(a_one_engine, !(acc_valid != '0 && grp_take != '0) && !(gen_wr_valid && grp_wr_valid))
  `LCR_ASSERT(a_one_reader, $countones({gen_rd_valid, grp_rd_valid, gst_rd_valid}) <= 1)
  `LCR_ASSERT(a_store_engine_alone,
              gst_busy |-> !gen_busy && !grp_busy && grp_take == '0 && gen_take == '0)
  `LCR_ASSERT(a_one_store_writer, !(gen_csb_wr_valid && gst_csb_wr_valid))
  `LCR_ASSERT(a_one_grant, nonspec_req_o |-> !(head_store && slow_q[head_q]))
  `LCR_ASSERT(a_store_engine_done,
              gst_done || gst_fallback |-> head_valid && head_store && started_q[head_q])
  `LCR_ASSERT(a_started_prefix, (started_q & ~valid_q) == '0)
  `LCR_ASSERT(a_group_after_group, grp_start |-> (started_q & ~grp_q) == '0)
  `LCR_ASSERT(a_issue_matches, vop_issue_valid_i && vop_issue_ready_o && !flush_valid_i |-> $onehot
                               (vop_match))
  `LCR_ASSERT(a_start_in_order, gen_start |-> head_valid && !started_q[head_q])
  `LCR_ASSERT(a_done_has_op, gen_done |-> head_valid && started_q[head_q])
  `LCR_ASSERT(a_group_done_started, grp_done |-> grp_q[grp_done_slot])
  `LCR_ASSERT(a_grant_asked,
              gen_start && head_store && !poison_q[head_q] |-> nonspec_q || granted_q)
  `LCR_ASSERT(a_grant_for_head, granted_q |-> head_valid && head_store && !started_q[head_q])
  `LCR_ASSERT_KNOWN(a_outputs_known, {op_done_valid_o, fault_valid_o, nonspec_req_o, pipe_take_o,
                                      vrf_wr_valid_o, vrf_rd_valid_o, csb_wr_valid_o,
                                      ord_l2_valid_o, ord_l3_read_o, ord_search_o.valid})
  `LCR_ASSERT(a_search_by_store,
              ord_search_o.valid |-> head_valid && head_store && started_q[head_q])
  `LCR_ASSERT(a_read_follows_tap, (ord_l3_read_o & ~$past(tap_v2_q)) == '0)
  `LCR_ASSERT(a_tap_lane_valid, (tap_v2_q & ~v2_busy_o) == '0)

  `LCR_COVER(c_two_slots, count_q >= 2)
  `LCR_COVER(c_full, count_q == (VSLOT_W + 1)'(VSLOTS))
  `LCR_COVER(c_store_start, gen_start && head_store)
  `LCR_COVER(c_load_waits_older, ready_to_start && !head_store && !load_ok)
  `LCR_COVER(c_done_waits_port, pend_q && port_busy_i)
  `LCR_COVER(c_flush_running, head_killed && gen_busy)
  `LCR_COVER(c_group_start_behind, grp_start && cand != head_q)
  `LCR_COVER(c_group_fallback_start, gen_start && slow_q[head_q])
  `LCR_COVER(c_group_store_start, gst_start)
  `LCR_COVER(c_group_store_fallback_start, gen_start && head_store && slow_q[head_q])
  `LCR_COVER(c_fault_report, fault_valid_o && rob_q[head_q] == rob_head_i)
  `LCR_COVER(c_store_search, ord_search_o.valid)
  `LCR_COVER(c_group_read_tap, |(lane_read & lane_grp))
  `LCR_COVER(c_element_read_tap, |(lane_read & ~lane_grp))

endmodule
