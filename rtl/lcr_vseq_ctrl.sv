// Operation slots of the vector sequencer: dispatch, start rules, grant, completion and the fault record.
module lcr_vseq_ctrl
  import lcr_pkg::*;
  import lcr_vseq_pkg::*;
(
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
    input logic lq_head_valid_i,
    input lq_idx_t lq_head_idx_i,
    input logic [LQ_DEPTH-1:0] lq_entry_done_i,
    input logic sq_uncommitted_valid_i,
    input sq_idx_t sq_uncommitted_idx_i,
    input logic sq_addr_wr_valid_i,
    input sq_idx_t sq_addr_wr_idx_i,
    input logic sq_committed_i,  // from the SQ's flops
    input logic [$clog2(COMMIT_SQ_W+1)-1:0] commit_sq_cnt_i,  // registered SQ commits
    input logic fence_block_valid_i,  // a fence or aq op holds younger loads
    input rob_idx_t fence_block_rob_i,

    // NON-SPECULATIVE HANDSHAKE
    output logic nonspec_req_o,
    input  logic nonspec_gnt_i,

    // SLOTS
    output logic     [     VSLOTS-1:0] kill_o,
    output logic     [    VSLOT_W-1:0] head_o,
    output rob_idx_t                   head_rob_idx_o,
    output sq_idx_t                    head_sq_idx_o,
    output lq_idx_t  [     VSLOTS-1:0] slot_lq_idx_o,
    output logic     [(1<<VREG_W)-1:0] reg_pending_o,   // registers a load has still to write
    input  logic                       store_search_i,  // a store access searches the LQ

    // HEAD OPERATION
    output logic                      head_store_o,
    output logic         [VREG_W-1:0] head_vd_o,
    output xword_t                    head_base_o,
    output xword_t                    head_stride_o,
    output logic                      head_poison_o,
    output sq_idx_t                   head_sq_tail_o,
    output logic         [       3:0] head_rows_o,
    output lcr_vgrp_op_t              head_op_o,

    // ELEMENT SEQUENCER
    output logic                  gen_start_o,
    output logic       [     2:0] gen_row_o,
    output lcr_vdesc_t            gen_desc_o,   // the head descriptor with the resume vstart
    output logic                  gen_abort_o,
    input  logic                  gen_busy_i,
    input  logic                  gen_done_i,
    input  logic                  gen_fault_i,
    input  logic       [VL_W-1:0] gen_elem_i,
    input  lcr_cause_e            gen_cause_i,
    input  xword_t                gen_tval_i,

    // GROUP ENGINE
    output logic                       grp_start_o,
    output logic         [VSLOT_W-1:0] grp_slot_o,
    output logic         [ VREG_W-1:0] grp_vd_o,
    output xword_t                     grp_base_o,
    output logic         [        3:0] grp_rows_o,
    output sq_idx_t                    grp_sq_tail_o,
    output lcr_vgrp_op_t               grp_op_o,
    input  logic                       grp_can_start_i,
    input  logic         [VSLOT_W-1:0] grp_res_slot_i,
    output lcr_vgrp_op_t               grp_res_op_o,
    input  logic                       grp_busy_i,
    input  logic                       grp_wr_valid_i,
    input  logic                       grp_done_i,
    input  logic         [VSLOT_W-1:0] grp_done_slot_i,
    input  logic                       grp_rewind_i,
    input  logic         [VSLOT_W-1:0] grp_rewind_slot_i,
    input  logic                       grp_fallback_i,
    input  logic         [        2:0] grp_fallback_row_i,

    // GROUP STORE ENGINE
    output logic            gst_start_o,
    input  logic            gst_busy_i,
    input  logic            gst_done_i,
    input  logic            gst_fallback_i,
    input  logic [VL_W-1:0] gst_fallback_elem_i,

    // COMPLETION AND FAULT
    input  logic                    port_busy_i,      // the SQ sends a done this cycle
    output logic                    op_done_valid_o,
    output lcr_op_done_t            op_done_o,
    output logic                    fault_valid_o,
    output rob_idx_t                fault_rob_idx_o,
    output lcr_cause_e              fault_cause_o,
    output xword_t                  fault_tval_o,
    output logic         [VL_W-1:0] fault_vstart_o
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

  // The ranks select by AND-OR, because an index is read only over the ranks that each slot can reach
  // and the rest would be left x.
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
      slot_lq_idx[k] = '0;
      slot_sq_idx[k] = '0;
      for (int r = 0; r < DISPATCH_W; r++) begin
        slot_lq_idx[k] = slot_lq_idx[k] | (lq_rank == 3'(r) ? lq_alloc_idx_i[r] : '0);
        slot_sq_idx[k] = slot_sq_idx[k] | (sq_rank == 3'(r) ? sq_alloc_idx_i[r] : '0);
      end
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

  // The candidate is the oldest slot not started, since started slots are a prefix. It is kept one-hot in
  // cand_q (see CANDIDATE), and its fields are read by AND-OR over the slots.
  slot_vec_t cand_q, cand_d;
  slot_idx_t cand;
  lq_idx_t cand_lq;
  sq_idx_t cand_sq_tail;
  rob_idx_t cand_rob;
  logic cand_valid;
  logic cand_issued;
  logic cand_started;
  logic cand_killed;

  always_comb begin
    cand = '0;
    cand_lq = '0;
    cand_sq_tail = '0;
    cand_rob = '0;
    for (int s = 0; s < VSLOTS; s++) begin
      cand = cand | (cand_q[s] ? slot_idx_t'(s) : '0);
      cand_lq = cand_lq | (cand_q[s] ? lq_idx_q[s] : '0);
      cand_sq_tail = cand_sq_tail | (cand_q[s] ? sq_tail_q[s] : '0);
      cand_rob = cand_rob | (cand_q[s] ? rob_q[s] : '0);
    end
  end

  assign cand_valid   = |(cand_q & valid_q);
  assign cand_issued  = |(cand_q & issued_q);
  assign cand_started = |(cand_q & started_q);
  assign cand_killed  = |(cand_q & kill);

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
      cand_rob != fence_block_rob_i && rob_at_or_younger(
      cand_rob, fence_block_rob_i, rob_head_i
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
  slot_vec_t slot_group;
  logic cand_group;

  always_comb begin
    cand_desc = '0;
    cand_base = '0;
    for (int s = 0; s < VSLOTS; s++) begin
      cand_desc = cand_desc | (cand_q[s] ? desc_q[s] : '0);
      cand_base = cand_base | (cand_q[s] ? base_q[s] : '0);
    end
  end

  assign cand_rows = group_rows(
      cand_desc.mode, cand_desc.eew, cand_desc.sew, cand_desc.lmul, cand_desc.nf
  );
  assign cand_op = group_op(cand_desc);

  // Group forms per slot
  always_comb begin
    for (int s = 0; s < VSLOTS; s++) begin
      logic [1:0] dlog;
      dlog = desc_q[s].mode == VMODE_MASK ? 2'd0 : desc_q[s].eew;
      slot_group[s] = 1'b0;
      case (desc_q[s].mode)
        VMODE_UNIT: slot_group[s] = desc_q[s].nf == '0;
        VMODE_WHOLE, VMODE_MASK: slot_group[s] = 1'b1;
        default: ;
      endcase
      slot_group[s] = slot_group[s] && (base_q[s][2:0] & ((3'd1 << dlog) - 3'd1)) == '0 &&
          !poison_q[s] && !is_store_q[s] && !slow_q[s];
    end
  end

  assign cand_group = |(cand_q & slot_group);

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

  // No committed store or barrier left in the SQ, whatever the CSB holds
  assign store_ok = rob_q[head_q] == rob_head_i && !sq_committed_i && commit_sq_cnt_i == '0;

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
  logic gen_start;
  logic ready_to_start;
  logic nonspec_q;
  logic finished_q;  // done sent, waiting in the slot for the trap

  // The ROB grants once, so a grant is kept until the store starts.
  logic granted_q;
  logic granted;

  assign granted = granted_q || (nonspec_q && nonspec_gnt_i);
  logic gst_start;
  logic grp_start;
  logic grp_finish;

  // Element operations run alone as the oldest slot. Group loads follow each other.
  assign ready_to_start = head_valid && issued_q[head_q] && !started_q[head_q] && !gen_busy_i &&
      !grp_busy_i && !gst_busy_i && !head_killed && !(cand_group && !head_store);
  assign gen_start = ready_to_start && !head_gst &&
      (head_store ? (poison_q[head_q] || granted) : load_ok);
  assign gst_start = ready_to_start && head_gst && granted;
  assign grp_start = cand_valid && cand_issued && !cand_started && !cand_killed && cand_group &&
      (started_q & ~grp_q) == '0 && !gen_busy_i && !gst_busy_i && grp_can_start_i && load_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonspec_q <= 1'b0;
      granted_q <= 1'b0;
    end else begin
      nonspec_q <= ready_to_start && head_store && !poison_q[head_q] && store_ok && !granted &&
          !gen_start && !gst_start;
      // A group store that falls back keeps its grant for the element run.
      granted_q <= (granted && !gen_start && !gst_start && !head_killed) || gst_fallback_i;
    end
  end

  assign nonspec_req_o = nonspec_q;

  // COMPLETION
  logic pend_q;
  lcr_op_done_t pend_done_q;
  logic fault_q;
  lcr_cause_e fault_cause_q;
  xword_t fault_tval_q;
  logic [VL_W-1:0] fault_vstart_q;
  logic trim;
  logic send;
  logic search_q;  // a store search ran in the cycle before

  assign trim = gen_fault_i && head_desc.ff && head_desc.mode == VMODE_UNIT && !head_store &&
      gen_elem_i != '0;
  assign grp_finish = head_valid && grp_q[head_q] && grp_done_q[head_q] && !pend_q && !gen_done_i &&
      !head_killed;
  // The LQ reports the violators of a search in the next cycle, so the done waits for that cycle.
  assign send = pend_q && !port_busy_i && !head_killed && !search_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q     <= 1'b0;
      fault_q    <= 1'b0;
      finished_q <= 1'b0;
      search_q   <= 1'b0;
    end else begin
      search_q <= store_search_i;
      if (head_killed || (flush_valid_i && !head_valid)) begin
        pend_q     <= 1'b0;
        fault_q    <= 1'b0;
        finished_q <= 1'b0;
      end else if (gen_done_i || grp_finish || gst_done_i) begin
        pend_q     <= 1'b1;
        fault_q    <= gen_done_i && gen_fault_i && !trim;
        finished_q <= 1'b0;
      end else if (send) begin
        pend_q     <= 1'b0;
        finished_q <= fault_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_done_i || grp_finish || gst_done_i) begin
      pend_done_q         <= '0;
      pend_done_q.kind    <= DONE_VECTOR;
      pend_done_q.rob_idx <= rob_q[head_q];
      pend_done_q.poison  <= poison_q[head_q] || (gen_done_i && gen_fault_i && !trim);
      pend_done_q.fault   <= gen_done_i && gen_fault_i && !trim;
      pend_done_q.vl_trim <= gen_done_i && trim;
      pend_done_q.vl      <= gen_done_i && trim ? gen_elem_i : head_desc.vl;
      fault_cause_q       <= gen_cause_i;
      fault_tval_q        <= gen_tval_i;
      fault_vstart_q      <= gen_elem_i;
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

  // START BITS
  // The starts of this cycle are the latest signals here, so they are ORed in after the clears, none of
  // which depends on them.
  slot_vec_t head_onehot;
  slot_vec_t rewind_clear;
  slot_vec_t clear_after_start;
  logic head_start;
  logic head_start_kept;
  logic cand_start_kept;
  slot_vec_t started_drop;
  slot_vec_t started_new;

  assign head_onehot = slot_vec_t'(1) << head_q;

  // A window retry or fault takes the start back from every younger group load, and a fault
  // also from its own.
  always_comb begin
    for (int s = 0; s < VSLOTS; s++) begin
      rewind_clear[s] = grp_rewind_i && ((slot_idx_t'(s) - head_q) > (grp_rewind_slot_i - head_q) ||
          (grp_fallback_i && slot_idx_t'(s) == grp_rewind_slot_i));
    end
  end

  assign clear_after_start = rewind_clear | (pop ? head_onehot : '0);
  assign started_drop = kill | (gst_fallback_i ? head_onehot : '0) | clear_after_start;
  assign head_start = gen_start || gst_start;
  assign head_start_kept = head_start && !gst_fallback_i && (head_onehot & clear_after_start) == '0;
  assign cand_start_kept = grp_start && (cand_q & clear_after_start) == '0;
  assign started_new = (head_start_kept ? head_onehot : '0) | (cand_start_kept ? cand_q : '0);

  logic [VSLOT_W:0] survivors;

  always_comb begin
    survivors  = '0;
    valid_d    = valid_q & ~kill;
    issued_d   = issued_q | vop_match;
    started_d  = (started_q & ~started_drop) | started_new;
    grp_d      = grp_q & ~kill;
    slow_d     = slow_q;
    grp_done_d = grp_done_q & ~kill;
    head_d     = head_q;
    tail_d     = tail_q;
    count_d    = count_q;
    if (gst_fallback_i) begin
      slow_d[head_q] = 1'b1;
    end
    if (grp_start) begin
      grp_d = grp_d | cand_q;
    end
    if (grp_done_i) begin
      grp_done_d[grp_done_slot_i] = 1'b1;
    end
    if (grp_finish) begin
      grp_done_d[head_q] = 1'b0;
    end
    grp_d = grp_d & ~rewind_clear;
    if (grp_fallback_i) begin
      slow_d[grp_rewind_slot_i] = 1'b1;
    end
    if (pop) begin
      valid_d[head_q]    = 1'b0;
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

  // CANDIDATE
  // The candidate is kept one-hot and moved by the same events as head_q and the started bits, so that the
  // start checks read it from a flop rather than from a count of the started bits. Without a start it is
  // the first slot after the started bits that stay, which are a prefix from the new head, and a start
  // moves it one slot further. Dispatch is left out because it clears started bits only in free slots.
  slot_vec_t started_kept;
  slot_vec_t started_before;  // started bit of the slot before
  slot_vec_t head_next_onehot;
  slot_vec_t cand_kept;

  assign started_kept = started_q & ~started_drop;
  assign started_before = {started_kept[VSLOTS-2:0], started_kept[VSLOTS-1]};
  assign head_next_onehot = pop ? {head_onehot[VSLOTS-2:0], head_onehot[VSLOTS-1]} : head_onehot;
  assign cand_kept = &started_kept ? head_next_onehot :
      ~started_kept & (head_next_onehot | started_before);

  assign cand_d = head_start_kept || cand_start_kept ?
      {cand_kept[VSLOTS-2:0], cand_kept[VSLOTS-1]} : cand_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= slot_vec_t'(1);
    end else begin
      cand_q <= cand_d;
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
    if (grp_fallback_i) begin
      resume_row_q[grp_rewind_slot_i] <= grp_fallback_row_i;
    end
    if (gst_fallback_i) begin
      resume_elem_q[head_q] <= gst_fallback_elem_i;
    end
    for (int s = 0; s < VSLOTS; s++) begin
      if (vop_match[s]) begin
        base_q[s]   <= vop_issue_i.base;
        stride_q[s] <= vop_issue_i.stride;
        poison_q[s] <= vop_issue_i.poison;
      end
    end
  end

  // RESUME AFTER A FALLBACK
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

  // Group writes counted per slot, for the registers still pending
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      if (grp_wr_valid_i) begin
        written_q[grp_done_slot_i] <= written_q[grp_done_slot_i] + 1'b1;
      end
      for (int s = 0; s < VSLOTS; s++) begin
        if (grp_start && cand_q[s]) begin
          written_q[s] <= '0;
        end
      end
      for (int k = 0; k < DISPATCH_W; k++) begin
        if (disp_take && slot_vec[k]) begin
          written_q[tail_q+slot_idx_t'(slot_rank[k])] <= '0;
        end
      end
    end
  end

  // OUTPUTS
  assign kill_o = kill;
  assign head_o = head_q;
  assign head_rob_idx_o = rob_q[head_q];
  assign head_sq_idx_o = sq_idx_q[head_q];
  assign slot_lq_idx_o = lq_idx_q;
  assign reg_pending_o = reg_pending_q;

  assign head_store_o = head_store;
  assign head_vd_o = head_desc.vd;
  assign head_base_o = head_base;
  assign head_stride_o = stride_q[head_q];
  assign head_poison_o = poison_q[head_q];
  assign head_sq_tail_o = head_sq_tail;
  assign head_rows_o = head_rows;
  assign head_op_o = head_op;

  assign gen_start_o = gen_start;
  assign gen_row_o = gen_row;
  assign gen_desc_o = gen_desc;
  assign gen_abort_o = head_killed && gen_busy_i;

  assign grp_start_o = grp_start;
  assign grp_slot_o = cand;
  assign grp_vd_o = cand_desc.vd;
  assign grp_base_o = cand_base;
  assign grp_rows_o = cand_rows;
  assign grp_sq_tail_o = cand_sq_tail;
  assign grp_op_o = cand_op;
  assign grp_res_op_o = group_op(desc_q[grp_res_slot_i]);

  assign gst_start_o = gst_start;

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^{vop_match_any};
`endif

  `LCR_ASSERT(a_count_matches, count_q == (VSLOT_W + 1)'($countones(valid_q)))
  `LCR_ASSERT(a_no_overflow, disp_take |-> 32'(count_q) + 32'(vec_count) <= VSLOTS)
  `LCR_ASSERT(a_one_grant, nonspec_req_o |-> !(head_store && slow_q[head_q]))
  `LCR_ASSERT(a_store_engine_done,
              gst_done_i || gst_fallback_i |-> head_valid && head_store && started_q[head_q])
  `LCR_ASSERT(a_started_prefix, (started_q & ~valid_q) == '0)
  `LCR_ASSERT(a_started_from_head,
              (started_q & ~head_onehot & ~{started_q[VSLOTS-2:0], started_q[VSLOTS-1]}) == '0)
  `LCR_ASSERT(a_one_start, !(head_start_kept && cand_start_kept))
  `LCR_ASSERT(a_cand_onehot, $onehot(cand_q))
  `LCR_ASSERT(a_cand_matches, cand == head_q + slot_idx_t'($countones(started_q)))
  `LCR_ASSERT(a_group_after_group, grp_start |-> (started_q & ~grp_q) == '0)
  `LCR_ASSERT(a_issue_matches, vop_issue_valid_i && vop_issue_ready_o && !flush_valid_i |-> $onehot
                               (vop_match))
  `LCR_ASSERT(a_start_in_order, gen_start |-> head_valid && !started_q[head_q])
  `LCR_ASSERT(a_done_has_op, gen_done_i |-> head_valid && started_q[head_q])
  `LCR_ASSERT(a_group_done_started, grp_done_i |-> grp_q[grp_done_slot_i])
  `LCR_ASSERT(a_grant_asked,
              gen_start && head_store && !poison_q[head_q] |-> nonspec_q || granted_q)
  `LCR_ASSERT(a_grant_for_head, granted_q |-> head_valid && head_store && !started_q[head_q])
  `LCR_ASSERT(a_search_by_store, store_search_i |-> head_valid && head_store && started_q[head_q])
  `LCR_ASSERT_KNOWN(a_outputs_known, {op_done_valid_o, fault_valid_o, nonspec_req_o})

  `LCR_COVER(c_two_slots, count_q >= 2)
  `LCR_COVER(c_full, count_q == (VSLOT_W + 1)'(VSLOTS))
  `LCR_COVER(c_store_start, gen_start && head_store)
  `LCR_COVER(c_load_waits_older, ready_to_start && !head_store && !load_ok)
  `LCR_COVER(c_done_waits_port, pend_q && port_busy_i)
  `LCR_COVER(c_done_waits_search, pend_q && search_q)
  `LCR_COVER(c_flush_running, head_killed && gen_busy_i)
  `LCR_COVER(c_group_start_behind, grp_start && cand != head_q)
  `LCR_COVER(c_group_fallback_start, gen_start && slow_q[head_q])
  `LCR_COVER(c_group_store_start, gst_start)
  `LCR_COVER(c_group_store_fallback_start, gen_start && head_store && slow_q[head_q])
  `LCR_COVER(c_fault_report, fault_valid_o && rob_q[head_q] == rob_head_i)

endmodule
