// Load-store unit top level.
module lcr_lsu
  import lcr_pkg::*;
#(
    parameter lcr_pma_region_t [PMA_NUM-1:0] PMA_REGIONS = PMA_REGIONS_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // DISPATCH
    input  lcr_disp_t [DISPATCH_W-1:0] disp_i,
    output logic                       disp_ready_o,
    output lq_idx_t   [DISPATCH_W-1:0] disp_lq_idx_o,
    output sq_idx_t   [DISPATCH_W-1:0] disp_sq_idx_o,
    output logic      [  LQ_CNT_W-1:0] lq_free_o,
    output logic      [  SQ_CNT_W-1:0] sq_free_o,

    // ISSUE
    input  logic           [LD_PIPES-1:0] ld_issue_valid_i,
    output logic           [LD_PIPES-1:0] ld_issue_ready_o,
    input  lcr_ld_issue_t  [LD_PIPES-1:0] ld_issue_i,
    input  logic                          sta_issue_valid_i,
    output logic                          sta_issue_ready_o,
    input  lcr_sta_issue_t                sta_issue_i,
    input  logic                          std_issue_valid_i,
    output logic                          std_issue_ready_o,
    input  lcr_std_issue_t                std_issue_i,
    input  logic                          vop_issue_valid_i,
    output logic                          vop_issue_ready_o,
    input  lcr_vop_issue_t                vop_issue_i,

    // LOAD WRITEBACK
    output logic       [LD_PIPES-1:0] ld_wakeup_valid_o,
    output rob_idx_t   [LD_PIPES-1:0] ld_wakeup_rob_idx_o,
    output logic       [LD_PIPES-1:0] ld_cancel_valid_o,
    output rob_idx_t   [LD_PIPES-1:0] ld_cancel_rob_idx_o,
    output logic       [LD_PIPES-1:0] ld_wb_valid_o,
    output lcr_ld_wb_t [LD_PIPES-1:0] ld_wb_o,
    output logic       [LD_PIPES-1:0] ld_late_cancel_valid_o,
    output rob_idx_t   [LD_PIPES-1:0] ld_late_cancel_rob_idx_o,

    // STORE AND OP COMPLETION
    output logic         [1:0] st_done_valid_o,
    output lcr_st_done_t [1:0] st_done_o,
    output logic               op_done_valid_o,
    output lcr_op_done_t       op_done_o,

    // COMMIT AND HEAD
    input  rob_idx_t                                    rob_head_i,
    input  logic            [$clog2(COMMIT_LQ_W+1)-1:0] commit_lq_cnt_i,
    input  logic            [$clog2(COMMIT_SQ_W+1)-1:0] commit_sq_cnt_i,
    output logic                                        head_fault_valid_o,
    output lcr_head_fault_t                             head_fault_o,
    output logic                                        nonspec_req_o,
    output rob_idx_t                                    nonspec_rob_idx_o,
    input  logic                                        nonspec_gnt_i,

    // FLUSH AND ORDERING REPLAY
    input  logic     flush_valid_i,
    input  rob_idx_t flush_rob_idx_i,
    output logic     ordrep_valid_o,
    output rob_idx_t ordrep_rob_idx_o,

    // CSR STATE AND SFENCE.VMA
    input  lcr_csr_t    csr_i,
    input  logic        sfence_valid_i,
    input  lcr_sfence_t sfence_i,
    output logic        sfence_done_o,

    // WALKER
    output logic          walk_req_valid_o,
    input  logic          walk_req_ready_i,
    output lcr_walk_req_t walk_req_o,
    input  logic          walk_rsp_valid_i,
    input  lcr_walk_rsp_t walk_rsp_i,

    // VECTOR REGISTER FILE
    output logic                       vrf_rd_valid_o,
    input  logic                       vrf_rd_ready_i,
    output lcr_vrf_rd_req_t            vrf_rd_o,
    input  logic                       vrf_rd_rsp_valid_i,
    input  logic            [VLEN-1:0] vrf_rd_rsp_data_i,
    output logic                       vrf_wr_valid_o,
    output lcr_vrf_wr_t                vrf_wr_o,

    // L2 LINK
    output logic      acq_valid_o,
    input  logic      acq_ready_i,
    output lcr_acq_t  acq_o,
    input  logic      gnt_valid_i,
    output logic      gnt_ready_o,
    input  lcr_gnt_t  gnt_i,
    output logic      gack_valid_o,
    input  logic      gack_ready_i,
    output lcr_gack_t gack_o,
    input  logic      prb_valid_i,
    output logic      prb_ready_o,
    input  lcr_prb_t  prb_i,
    output logic      pack_valid_o,
    input  logic      pack_ready_i,
    output lcr_pack_t pack_o,
    output logic      rel_valid_o,
    input  logic      rel_ready_i,
    output lcr_rel_t  rel_o,
    input  logic      rack_valid_i,
    output logic      rack_ready_o,
    input  lcr_rack_t rack_i,
    output logic      link_reset_req_o,
    input  logic      link_reset_ack_i,

    // APB4 ERROR LOG
    input  logic                    presetn_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,
    output logic                    err_irq_o
);

  `include "lcr_assert.svh"

  // RESET AND DISPATCH
  logic active_q;
  logic disp_any;
  logic disp_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_comb begin
    disp_any = 1'b0;
    for (int unsigned slot = 0; slot < DISPATCH_W; slot++) begin
      disp_any |= disp_i[slot].valid;
    end
  end

  // CSR state changes only while no memory operation is in flight, so a registered copy serves every unit
  // and keeps the PMP and translation checks off the input ports.
  lcr_csr_t csr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_q <= '0;
    end else begin
      csr_q <= csr_i;
    end
  end

  // The PMP entries are decoded one cycle later, off the access paths.
  lcr_pmp_cfg_t pmp_cfg;

  lcr_pmp_cfg u_pmp_cfg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .csr_i (csr_q),
      .cfg_o (pmp_cfg)
  );

  // ROB SIDE
  // Head, commit and flush are registered before any unit sees them, so the age compares and the queue
  // pointer updates start from flops. The LSU acts on them one cycle after the ROB, and refuses dispatch in
  // that cycle so that no new entry meets the flush it has not yet applied.
  rob_idx_t rob_head_q;
  logic [$clog2(COMMIT_LQ_W+1)-1:0] commit_lq_cnt_q;
  logic [$clog2(COMMIT_SQ_W+1)-1:0] commit_sq_cnt_q;
  logic flush_valid_q;
  rob_idx_t flush_rob_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_head_q      <= '0;
      commit_lq_cnt_q <= '0;
      commit_sq_cnt_q <= '0;
      flush_valid_q   <= 1'b0;
      flush_rob_idx_q <= '0;
    end else begin
      rob_head_q      <= rob_head_i;
      commit_lq_cnt_q <= commit_lq_cnt_i;
      commit_sq_cnt_q <= commit_sq_cnt_i;
      flush_valid_q   <= flush_valid_i;
      flush_rob_idx_q <= flush_rob_idx_i;
    end
  end

  // NON-SPECULATIVE GRANT
  // A grant in the cycle of a flush that kills the requesting op is dropped here, because the units apply
  // that flush only a cycle later. The requesting op is the ROB head, so only a flush at its own index
  // kills it.
  logic nonspec_gnt;

  assign nonspec_gnt = nonspec_gnt_i && !(flush_valid_i && flush_rob_idx_i == nonspec_rob_idx_o);

  logic vec_disp_ready;

  assign disp_ready_o = active_q && !flush_valid_q && lq_free_o >= LQ_CNT_W'(DISPATCH_W)
      && sq_free_o >= SQ_CNT_W'(DISPATCH_W) && vec_disp_ready;
  assign disp_fire = disp_ready_o && disp_any && !flush_valid_i;

  // DISPATCH REGISTER
  // An accepted group is registered and enters the queues one cycle later, so the slot decode and the
  // entry writes start from flops. The indices and free counts shown to rename already count the
  // registered group.
  lcr_disp_t [DISPATCH_W-1:0] disp_q;
  logic disp_fire_q;
  logic [2:0] lq_pending_q;
  logic [2:0] sq_pending_q;
  logic [2:0] lq_pending_d;
  logic [2:0] sq_pending_d;
  lq_idx_t [DISPATCH_W-1:0] lq_alloc_idx;
  sq_idx_t [DISPATCH_W-1:0] sq_alloc_idx;
  logic [LQ_CNT_W-1:0] lq_free;
  logic [SQ_CNT_W-1:0] sq_free;

  always_comb begin
    lq_pending_d = '0;
    sq_pending_d = '0;
    for (int unsigned slot = 0; slot < DISPATCH_W; slot++) begin
      if (disp_i[slot].valid) begin
        if (disp_i[slot].op inside {OP_LOAD, OP_VLOAD}) begin
          lq_pending_d = lq_pending_d + 3'd1;
        end else begin
          sq_pending_d = sq_pending_d + 3'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_fire_q  <= 1'b0;
      lq_pending_q <= '0;
      sq_pending_q <= '0;
    end else begin
      disp_fire_q  <= disp_fire;
      lq_pending_q <= disp_fire ? lq_pending_d : '0;
      sq_pending_q <= disp_fire ? sq_pending_d : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    disp_q <= disp_i;
  end

  assign lq_free_o = lq_free - LQ_CNT_W'(lq_pending_q);
  assign sq_free_o = sq_free - SQ_CNT_W'(sq_pending_q);

  always_comb begin
    for (int unsigned slot = 0; slot < DISPATCH_W; slot++) begin
      logic [LQ_IDX_W:0] lq_next;
      logic [SQ_IDX_W:0] sq_next;
      lq_next = {1'b0, lq_alloc_idx[0]} + (LQ_IDX_W + 1)'(lq_pending_q) + (LQ_IDX_W + 1)'(slot);
      sq_next = {1'b0, sq_alloc_idx[0]} + (SQ_IDX_W + 1)'(sq_pending_q) + (SQ_IDX_W + 1)'(slot);
      disp_lq_idx_o[slot] = lq_next >= (LQ_IDX_W + 1)'(LQ_DEPTH) ?
          lq_idx_t'(lq_next - (LQ_IDX_W + 1)'(LQ_DEPTH)) : lq_idx_t'(lq_next);
      disp_sq_idx_o[slot] = sq_next >= (SQ_IDX_W + 1)'(SQ_DEPTH) ?
          sq_idx_t'(sq_next - (SQ_IDX_W + 1)'(SQ_DEPTH)) : sq_idx_t'(sq_next);
    end
  end

  // Shared nets
  lcr_wake_t wake;
  lcr_replay_pick_t [LD_PIPES-1:0] replay_pick;
  sq_idx_t [DISPATCH_W-1:0] sq_tail_at_slot;
  logic [DISPATCH_W-1:0] lq_alloc_valid;
  logic [DISPATCH_W-1:0] sq_alloc_valid;
  logic [LQ_DEPTH-1:0] lq_kill;
  logic [SQ_DEPTH-1:0] sq_kill;
  logic fence_block_valid;
  rob_idx_t fence_block_rob;
  logic stores_drained;
  logic sq_committed;
  lcr_walk_done_t walk_done;
  lcr_tlb_req_t [TLB_PORTS-1:0] tlb_req;
  lcr_tlb_rsp_t [TLB_PORTS-1:0] tlb_rsp;

  // Load pipe nets
  logic [LD_PIPES-1:0] vec_take;
  logic [LD_PIPES-1:0] vec_v1_busy;
  logic [LD_PIPES-1:0] vec_v2_busy;
  logic [LD_PIPES-1:0] pipe_issue_ready;
  lcr_dc_tag_req_t [LD_PIPES-1:0] pipe_tag_req;
  lcr_dc_tag_req_t [LD_PIPES-1:0] vec_tag_req;
  lcr_tlb_req_t [LD_PIPES-1:0] pipe_tlb_req;
  lcr_tlb_req_t [LD_PIPES-1:0] vec_tlb_req;
  lcr_dc_ld_req_t [LD_PIPES-1:0] pipe_ld_req;
  lcr_dc_ld_req_t [LD_PIPES-1:0] vec_ld_req;
  lcr_fwd_req_t [LD_PIPES-1:0] pipe_fwd_req;
  lcr_fwd_req_t [LD_PIPES-1:0] vec_fwd_req;
  pa_t [LD_PIPES-1:0] pipe_csb_fwd_paddr;
  pa_t [LD_PIPES-1:0] vec_csb_fwd_paddr;
  lcr_fwd_req_t [LD_PIPES-1:0] csb_fwd_req;
  lcr_err_event_t [LD_PIPES-1:0] pipe_err_event;
  lcr_err_event_t [LD_PIPES-1:0] vec_err_event;
  lcr_dc_grp_req_t [LD_PIPES-1:0] vec_grp_req;
  lcr_dc_grp_req_t [LD_PIPES-1:0] dc_grp_req;
  lcr_dc_grp_data_t [LD_PIPES-1:0] dc_grp_data;
  logic [LD_PIPES-1:0][LINE_BYTES-1:0] vec_fwd_grp_mask;
  logic [LD_PIPES-1:0][LINE_BYTES-1:0] fwd_grp_mask;
  logic [LD_PIPES-1:0] sq_grp_overlap;
  logic [LD_PIPES-1:0] csb_grp_overlap;
  logic [LQ_DEPTH-1:0] lq_entry_done;
  lq_idx_t [LD_PIPES-1:0] lq_rd_idx;
  rob_idx_t [LD_PIPES-1:0] lq_rd_rob_idx;
  lcr_size_e [LD_PIPES-1:0] lq_rd_size;
  logic [LD_PIPES-1:0] lq_rd_zero_ext;
  sq_idx_t [LD_PIPES-1:0] lq_rd_sq_tail;
  va_t [LD_PIPES-1:0] lq_rd_va;
  pa_t [LD_PIPES-1:0] lq_rd_pa;
  logic [LD_PIPES-1:0] lq_rd_pa_valid;
  logic [LD_PIPES-1:0] lq_rd_split_high;
  logic [LD_PIPES-1:0] lq_addr_wr_valid;
  lq_idx_t [LD_PIPES-1:0] lq_addr_wr_idx;
  va_t [LD_PIPES-1:0] lq_addr_wr_va;
  pa_t [LD_PIPES-1:0] lq_addr_wr_pa;
  logic [LD_PIPES-1:0] lq_addr_wr_pa_valid;
  lcr_dc_tag_req_t [LD_PIPES-1:0] dc_tag_req;
  lcr_dc_ld_req_t [LD_PIPES-1:0] dc_ld_req;
  lcr_dc_ld_rsp_t [LD_PIPES-1:0] dc_ld_rsp;
  logic [LD_PIPES-1:0] dc_tag_busy;
  lcr_dc_ld_rsp_t [LD_PIPES-1:0] dc_ld_rsp_busy;
  logic [LD_PIPES-1:0] dc_mshr_wait;
  miss_wake_t [LD_PIPES-1:0] dc_mshr_id;
  logic [LD_PIPES-1:0] dc_mshr_busy;
  logic [LD_PIPES-1:0] dc_deny;
  logic [LD_PIPES-1:0] pipe_dc_deny;
  logic [LD_PIPES-1:0] dc_ecc_pass;
  logic [LD_PIPES-1:0] vec_dc_deny;
  lcr_dc_ld_data_t [LD_PIPES-1:0] dc_ld_data;
  logic [LD_PIPES-1:0] dc_ld_marked;
  lcr_fwd_req_t [LD_PIPES-1:0] fwd_req;
  lcr_fwd_rsp_t [LD_PIPES-1:0] sq_fwd_rsp;
  xword_t [LD_PIPES-1:0] sq_fwd_data;
  lcr_fwd_rsp_t [LD_PIPES-1:0] csb_fwd_rsp;
  lcr_ld_result_t [LD_PIPES-1:0] ld_result;
  logic [LD_PIPES-1:0][2:0] ld_result_src;
  sq_idx_t [LD_PIPES-1:0] ld_result_fwd_idx;
  logic [LD_PIPES-1:0] ld_l2_valid;
  lq_idx_t [LD_PIPES-1:0] ld_l2_lq_idx;
  lcr_ord_load_t [LD_PIPES-1:0] ld_l3_load;
  logic [LD_PIPES-1:0] ld_l3_done;
  logic [LD_PIPES-1:0] ld_l3_fault;
  lcr_ord_load_t [LD_PIPES-1:0] ld_l4_load;
  lcr_ord_search_t st_ord_search;
  logic [LD_PIPES-1:0] ld_fault_valid;
  lq_idx_t [LD_PIPES-1:0] ld_fault_lq_idx;
  lcr_cause_e [LD_PIPES-1:0] ld_fault_cause;
  xword_t [LD_PIPES-1:0] ld_fault_tval;
  logic [LD_PIPES-1:0] lq_issue_valid;
  lcr_err_event_t [ERR_PORTS-1:0] err_event;

  // Store pipe nets
  sq_idx_t sq_info_idx;
  lcr_op_e sq_info_op;
  lcr_size_e sq_info_size;
  rob_idx_t sq_info_rob_idx;
  logic sq_addr_wr_valid;
  sq_idx_t sq_addr_wr_idx;
  pa_t sq_addr_wr_pa;
  lcr_size_e sq_addr_wr_size;
  lcr_cause_e sq_addr_wr_cause;
  logic sq_addr_wr_io;
  logic sq_addr_wr_poison;
  logic sq_addr_wr_split;
  logic sq_addr_wr_valid_whole;  // the write that completes a store's address
  logic sq_addr_wr_high;
  logic csb_wr_after;
  logic st_fault_valid;
  sq_idx_t st_fault_sq_idx;
  lcr_cause_e st_fault_cause;
  xword_t st_fault_tval;

  // Store side nets
  logic sq_head_uncommitted_valid;
  sq_idx_t sq_head_uncommitted_idx;
  rob_idx_t sq_head_uncommitted_rob_idx;
  logic sq_head_uncommitted_addr_done;
  logic csb_wr_valid;
  logic csb_wr_ready;
  logic csb_wr_barrier;
  logic [LINE_ADDR_W-1:0] csb_wr_line;
  logic [LINE_BYTES-1:0] csb_wr_mask;
  csb_word_t csb_wr_word;
  logic csb_wr_poison;
  logic csb_empty;
  logic drain_valid;
  logic drain_ready;
  lcr_drain_req_t drain_req;
  lcr_drain_rsp_t drain_rsp;
  logic drain_busy;
  logic lq_head_valid;
  lq_idx_t lq_head_idx;
  rob_idx_t lq_head_rob_idx;
  logic lq_head_done;
  logic lq_head_faulted;
  logic dc_retry;
  logic [1:0] line_mark_valid;
  logic [1:0][LINE_ADDR_W-1:0] line_mark;
  logic lr_check_valid;
  logic [LINE_ADDR_W-1:0] lr_check_line;

  // Atomic nets
  logic atomic_valid;
  lcr_op_e atomic_op;
  lcr_amo_e atomic_amo;
  lcr_size_e atomic_size;
  pa_t atomic_pa;
  logic atomic_fault;
  logic atomic_data_valid;
  xword_t atomic_data;
  logic atomic_poison;
  logic atomic_done;
  lcr_cause_e sq_head_cause;
  logic amo_req_valid;
  lcr_amo_req_t amo_req;
  logic amo_old_valid;
  xword_t amo_old_data;
  logic amo_old_ue;
  logic amo_new_valid;
  logic amo_new_skip;
  xword_t amo_new_data;
  logic amo_done;
  logic amo_lost;
  logic amo_fault_valid;
  rob_idx_t amo_fault_rob_idx;
  lcr_cause_e amo_fault_cause;
  logic amo_nonspec_req;
  rob_idx_t amo_nonspec_rob_idx;
  logic io_nonspec_req;
  rob_idx_t io_nonspec_rob_idx;
  logic sq_op_done_valid;
  lcr_op_done_t sq_op_done;
  logic amo_op_done_valid;
  lcr_op_done_t amo_op_done;

  // Uncached nets
  logic io_take_ok;
  logic io_done;
  lq_idx_t io_lq_idx;
  rob_idx_t io_rob_idx;
  xword_t io_data;
  logic io_denied;
  logic [LD_PIPES-1:0] io_take_valid;
  lq_idx_t [LD_PIPES-1:0] io_take_lq_idx;
  rob_idx_t [LD_PIPES-1:0] io_take_rob_idx;
  pa_t [LD_PIPES-1:0] io_take_pa;
  lcr_size_e [LD_PIPES-1:0] io_take_size;
  logic [LD_PIPES-1:0] io_release;
  logic io_st_valid;
  logic io_st_ready;
  pa_t io_st_pa;
  lcr_size_e io_st_size;
  xword_t io_st_data;
  logic io_st_poison;
  logic io_st_denied;
  logic io_st_ack;
  rob_idx_t io_st_rob_idx;
  logic io_denied_valid;
  sq_idx_t io_denied_idx;
  logic io_acq_valid;
  logic io_acq_ready;
  lcr_acq_t io_acq;
  logic io_gnt_valid;
  lcr_gnt_op_e io_gnt_op;
  xword_t io_gnt_data;
  logic io_gnt_denied;

  // Vector sequencer nets
  logic vec_op_done_valid;
  lcr_op_done_t vec_op_done;
  logic sq_wake_fence;
  logic [LD_PIPES-1:0] vec_ord_l2_valid;
  lq_idx_t [LD_PIPES-1:0] vec_ord_l2_lq_idx;
  logic [LD_PIPES-1:0] vec_ord_l3_read;
  logic [LD_PIPES-1:0][LINE_ADDR_W-1:0] vec_ord_l3_line;
  lcr_ord_search_t vec_ord_search;
  logic sq_csb_wr_valid;
  logic sq_csb_wr_barrier;
  logic [LINE_ADDR_W-1:0] sq_csb_wr_line;
  logic [LINE_BYTES-1:0] sq_csb_wr_mask;
  csb_word_t sq_csb_wr_word;
  logic sq_csb_wr_poison;
  logic sq_csb_wr_after;
  logic vec_csb_wr_valid;
  logic [LINE_ADDR_W-1:0] vec_csb_wr_line;
  logic [LINE_BYTES-1:0] vec_csb_wr_mask;
  csb_word_t vec_csb_wr_word;
  logic vec_nonspec_req;
  rob_idx_t vec_nonspec_rob_idx;
  logic vec_fault_valid;
  rob_idx_t vec_fault_rob_idx;
  lcr_cause_e vec_fault_cause;
  xword_t vec_fault_tval;
  logic [VL_W-1:0] vec_fault_vstart;
  logic vec_wake;
  logic [LD_PIPES-1:0] replay_busy;

  // LOAD QUEUE
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_lq_issue
    assign lq_issue_valid[pipe] = ld_issue_valid_i[pipe] && ld_issue_ready_o[pipe];
  end

  // A vector access takes L0 of a pipe that no replay holds, and new issue waits.
  assign ld_issue_ready_o = pipe_issue_ready & ~vec_take;

  lcr_lq u_lq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .disp_i             (disp_q),
      .disp_fire_i        (disp_fire_q),
      .sq_tail_at_slot_i  (sq_tail_at_slot),
      .lq_alloc_idx_o     (lq_alloc_idx),
      .lq_alloc_valid_o   (lq_alloc_valid),
      .lq_free_o          (lq_free),
      .issue_valid_i      (lq_issue_valid),
      .issue_lq_idx_i     ({ld_issue_i[1].lq_idx, ld_issue_i[0].lq_idx}),
      .rd_idx_i           (lq_rd_idx),
      .rd_replay_idx_i    ({replay_pick[1].lq_idx, replay_pick[0].lq_idx}),
      .rd_rob_idx_o       (lq_rd_rob_idx),
      .rd_op_o            (),
      .rd_size_o          (lq_rd_size),
      .rd_zero_ext_o      (lq_rd_zero_ext),
      .rd_sq_tail_o       (lq_rd_sq_tail),
      .rd_va_o            (lq_rd_va),
      .rd_pa_o            (lq_rd_pa),
      .rd_pa_valid_o      (lq_rd_pa_valid),
      .rd_split_high_o    (lq_rd_split_high),
      .pa_wr_valid_i      (lq_addr_wr_valid),
      .pa_wr_lq_idx_i     (lq_addr_wr_idx),
      .pa_wr_va_i         (lq_addr_wr_va),
      .pa_wr_pa_i         (lq_addr_wr_pa),
      .pa_wr_ok_i         (lq_addr_wr_pa_valid),
      .ld_result_i        (ld_result),
      .ld_result_src_i    (ld_result_src),
      .ld_result_fwd_idx_i(ld_result_fwd_idx),
      .l2_valid_i         (ld_l2_valid),
      .l2_lq_idx_i        (ld_l2_lq_idx),
      .l3_load_i          (ld_l3_load),
      .l3_done_i          (ld_l3_done),
      .l3_fault_i         (ld_l3_fault),
      .l4_load_i          (ld_l4_load),
      .ord_st_search_i    (st_ord_search),
      .ord_vec_search_i   (vec_ord_search),
      .lr_check_valid_i   (lr_check_valid),
      .lr_check_line_i    (lr_check_line),
      .ordrep_valid_o     (ordrep_valid_o),
      .ordrep_rob_idx_o   (ordrep_rob_idx_o),
      .vec_l2_valid_i     (vec_ord_l2_valid),
      .vec_l2_lq_idx_i    (vec_ord_l2_lq_idx),
      .vec_l3_read_i      (vec_ord_l3_read),
      .vec_l3_line_i      (vec_ord_l3_line),
      .wake_i             (wake),
      .replay_pick_o      (replay_pick),
      .probe_mark_valid_i (line_mark_valid[0]),
      .probe_mark_line_i  (line_mark[0]),
      .evict_mark_valid_i (line_mark_valid[1]),
      .evict_mark_line_i  (line_mark[1]),
      .rob_head_i         (rob_head_q),
      .commit_lq_cnt_i    (commit_lq_cnt_q),
      .flush_valid_i      (flush_valid_q),
      .flush_rob_idx_i    (flush_rob_idx_q),
      .kill_o             (lq_kill),
      .head_valid_o       (lq_head_valid),
      .head_idx_o         (lq_head_idx),
      .head_rob_idx_o     (lq_head_rob_idx),
      .head_done_o        (lq_head_done),
      .head_faulted_o     (lq_head_faulted),
      .entry_issued_o     (),
      .entry_done_o       (lq_entry_done),
      .entry_poisoned_o   (),
      .entry_src_o        (),
      .entry_mark_o       ()
  );

  // LOAD PIPES
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_ldpipe
    always_comb begin
      dc_ld_rsp_busy[pipe] = dc_ld_rsp[pipe];
      dc_ld_rsp_busy[pipe].tag_busy = dc_tag_busy[pipe];
    end

    lcr_ldpipe #(
        .PMA_REGIONS(PMA_REGIONS)
    ) u_ldpipe (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_ni),
        .replay_pick_i           (replay_pick[pipe]),
        .ld_issue_valid_i        (ld_issue_valid_i[pipe] && !vec_take[pipe]),
        .ld_issue_ready_o        (pipe_issue_ready[pipe]),
        .ld_issue_i              (ld_issue_i[pipe]),
        .lq_rd_idx_o             (lq_rd_idx[pipe]),
        .lq_rd_rob_idx_i         (lq_rd_rob_idx[pipe]),
        .lq_rd_size_i            (lq_rd_size[pipe]),
        .lq_rd_zero_ext_i        (lq_rd_zero_ext[pipe]),
        .lq_rd_sq_tail_i         (lq_rd_sq_tail[pipe]),
        .lq_rd_va_i              (lq_rd_va[pipe]),
        .lq_rd_pa_i              (lq_rd_pa[pipe]),
        .lq_rd_pa_valid_i        (lq_rd_pa_valid[pipe]),
        .lq_rd_split_high_i      (lq_rd_split_high[pipe]),
        .lq_addr_wr_valid_o      (lq_addr_wr_valid[pipe]),
        .lq_addr_wr_idx_o        (lq_addr_wr_idx[pipe]),
        .lq_addr_wr_va_o         (lq_addr_wr_va[pipe]),
        .lq_addr_wr_pa_o         (lq_addr_wr_pa[pipe]),
        .lq_addr_wr_pa_valid_o   (lq_addr_wr_pa_valid[pipe]),
        .tlb_req_o               (pipe_tlb_req[pipe]),
        .tlb_rsp_i               (tlb_rsp[pipe]),
        .pmp_cfg_i               (pmp_cfg),
        .dc_tag_req_o            (pipe_tag_req[pipe]),
        .dc_ld_req_o             (pipe_ld_req[pipe]),
        .dc_ld_rsp_i             (dc_ld_rsp_busy[pipe]),
        .dc_ld_data_i            (dc_ld_data[pipe]),
        .dc_ld_marked_i          (dc_ld_marked[pipe]),
        .dc_mshr_wait_i          (dc_mshr_wait[pipe]),
        .dc_mshr_id_i            (dc_mshr_id[pipe]),
        .dc_mshr_busy_i          (dc_mshr_busy[pipe]),
        .dc_deny_o               (pipe_dc_deny[pipe]),
        .dc_ecc_pass_o           (dc_ecc_pass[pipe]),
        .fwd_req_o               (pipe_fwd_req[pipe]),
        .csb_fwd_paddr_o         (pipe_csb_fwd_paddr[pipe]),
        .sq_fwd_rsp_i            (sq_fwd_rsp[pipe]),
        .sq_fwd_data_i           (sq_fwd_data[pipe]),
        .csb_fwd_rsp_i           (csb_fwd_rsp[pipe]),
        .fence_block_valid_i     (fence_block_valid),
        .fence_block_rob_i       (fence_block_rob),
        .flush_valid_i           (flush_valid_q),
        .flush_rob_idx_i         (flush_rob_idx_q),
        .rob_head_i              (rob_head_q),
        .io_take_ok_i            (io_take_ok),
        .io_done_i               (io_done),
        .io_lq_idx_i             (io_lq_idx),
        .io_rob_idx_i            (io_rob_idx),
        .io_data_i               (io_data),
        .io_denied_i             (io_denied),
        .io_take_valid_o         (io_take_valid[pipe]),
        .io_take_lq_idx_o        (io_take_lq_idx[pipe]),
        .io_take_rob_idx_o       (io_take_rob_idx[pipe]),
        .io_take_pa_o            (io_take_pa[pipe]),
        .io_take_size_o          (io_take_size[pipe]),
        .io_release_o            (io_release[pipe]),
        .ld_result_o             (ld_result[pipe]),
        .ld_result_src_o         (ld_result_src[pipe]),
        .ld_result_fwd_idx_o     (ld_result_fwd_idx[pipe]),
        .l2_valid_o              (ld_l2_valid[pipe]),
        .l2_lq_idx_o             (ld_l2_lq_idx[pipe]),
        .l3_load_o               (ld_l3_load[pipe]),
        .l3_done_o               (ld_l3_done[pipe]),
        .l3_fault_o              (ld_l3_fault[pipe]),
        .l4_load_o               (ld_l4_load[pipe]),
        .err_event_o             (pipe_err_event[pipe]),
        .fault_wr_valid_o        (ld_fault_valid[pipe]),
        .fault_wr_lq_idx_o       (ld_fault_lq_idx[pipe]),
        .fault_wr_cause_o        (ld_fault_cause[pipe]),
        .fault_wr_tval_o         (ld_fault_tval[pipe]),
        .ld_wakeup_valid_o       (ld_wakeup_valid_o[pipe]),
        .ld_wakeup_rob_idx_o     (ld_wakeup_rob_idx_o[pipe]),
        .ld_cancel_valid_o       (ld_cancel_valid_o[pipe]),
        .ld_cancel_rob_idx_o     (ld_cancel_rob_idx_o[pipe]),
        .ld_wb_valid_o           (ld_wb_valid_o[pipe]),
        .ld_wb_o                 (ld_wb_o[pipe]),
        .ld_late_cancel_valid_o  (ld_late_cancel_valid_o[pipe]),
        .ld_late_cancel_rob_idx_o(ld_late_cancel_rob_idx_o[pipe])
    );
  end

  // Pipe resources taken by vector accesses in the stages their L0 slot left empty
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_vec_mux
    assign dc_tag_req[pipe] = vec_tag_req[pipe].valid ? vec_tag_req[pipe] : pipe_tag_req[pipe];
    assign tlb_req[pipe] = vec_v1_busy[pipe] ? vec_tlb_req[pipe] : pipe_tlb_req[pipe];
    // The L2 requests of the pipe and of the lane are zero while their stage is empty, so an OR merges them.
    assign dc_ld_req[pipe] = vec_ld_req[pipe] | pipe_ld_req[pipe];
    assign fwd_req[pipe] = vec_fwd_req[pipe] | pipe_fwd_req[pipe];
    always_comb begin
      csb_fwd_req[pipe] = fwd_req[pipe];
      csb_fwd_req[pipe].paddr = vec_csb_fwd_paddr[pipe] | pipe_csb_fwd_paddr[pipe];
    end
    assign dc_grp_req[pipe] = vec_grp_req[pipe];
    assign dc_deny[pipe] = pipe_dc_deny[pipe] || vec_dc_deny[pipe];
    assign fwd_grp_mask[pipe] = vec_fwd_grp_mask[pipe];
  end

  // LOAD ERROR EVENTS
  // The sequencer registers its lane events (V4), and the pipes send theirs from L4, so the two reports of a
  // pipe come from the same slot of its L0, which holds one access, and share one log port.
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_err_merge
    assign err_event[pipe] = vec_err_event[pipe].valid ? vec_err_event[pipe] : pipe_err_event[pipe];

    `LCR_ASSERT(a_one_load_event, !(vec_err_event[pipe].valid && pipe_err_event[pipe].valid))
    `LCR_COVER(c_lane_event, vec_err_event[pipe].valid)
  end

  // STORE-ADDRESS PIPE
  lcr_stpipe #(
      .PMA_REGIONS(PMA_REGIONS)
  ) u_stpipe (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sta_issue_valid_i  (sta_issue_valid_i),
      .sta_issue_ready_o  (sta_issue_ready_o),
      .sta_issue_i        (sta_issue_i),
      .sq_rd_idx_o        (sq_info_idx),
      .sq_rd_rob_idx_i    (sq_info_rob_idx),
      .sq_rd_op_i         (sq_info_op),
      .sq_rd_size_i       (sq_info_size),
      .tlb_req_o          (tlb_req[LD_PIPES]),
      .tlb_rsp_i          (tlb_rsp[LD_PIPES]),
      .pmp_cfg_i          (pmp_cfg),
      .sq_addr_wr_valid_o (sq_addr_wr_valid),
      .sq_addr_wr_idx_o   (sq_addr_wr_idx),
      .sq_addr_wr_va_o    (),
      .sq_addr_wr_pa_o    (sq_addr_wr_pa),
      .sq_addr_wr_size_o  (sq_addr_wr_size),
      .sq_addr_wr_cause_o (sq_addr_wr_cause),
      .sq_addr_wr_io_o    (sq_addr_wr_io),
      .sq_addr_wr_poison_o(sq_addr_wr_poison),
      .sq_addr_wr_split_o (sq_addr_wr_split),
      .sq_addr_wr_high_o  (sq_addr_wr_high),
      .fault_wr_valid_o   (st_fault_valid),
      .fault_wr_sq_idx_o  (st_fault_sq_idx),
      .fault_wr_cause_o   (st_fault_cause),
      .fault_wr_tval_o    (st_fault_tval),
      .ord_search_o       (st_ord_search),
      .s3_valid_o         (),
      .s3_sq_idx_o        (),
      .s3_rob_idx_o       (),
      .flush_valid_i      (flush_valid_q),
      .flush_rob_idx_i    (flush_rob_idx_q),
      .rob_head_i         (rob_head_q)
  );

  // DTLB
  lcr_dtlb u_dtlb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .csr_i           (csr_q),
      .req_i           (tlb_req),
      .rsp_o           (tlb_rsp),
      .walk_req_valid_o(walk_req_valid_o),
      .walk_req_ready_i(walk_req_ready_i),
      .walk_req_o      (walk_req_o),
      .walk_rsp_valid_i(walk_rsp_valid_i),
      .walk_rsp_i      (walk_rsp_i),
      .walk_done_o     (walk_done),
      .sfence_valid_i  (sfence_valid_i),
      .sfence_i        (sfence_i),
      .stores_drained_i(stores_drained),
      .sfence_done_o   (sfence_done_o)
  );

  // STORE QUEUE
  // A poisoned base leaves the store's address unknown, and a faulted store never forwards.
  lcr_sq u_sq (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .flush_valid_i                  (flush_valid_q),
      .flush_rob_idx_i                (flush_rob_idx_q),
      .rob_head_i                     (rob_head_q),
      .sq_kill_o                      (sq_kill),
      .disp_i                         (disp_q),
      .disp_fire_i                    (disp_fire_q),
      .sq_alloc_valid_o               (sq_alloc_valid),
      .sq_alloc_idx_o                 (sq_alloc_idx),
      .sq_tail_at_slot_o              (sq_tail_at_slot),
      .sq_free_o                      (sq_free),
      .info_idx_i                     (sq_info_idx),
      .info_op_o                      (sq_info_op),
      .info_size_o                    (sq_info_size),
      .info_rob_idx_o                 (sq_info_rob_idx),
      .info_amo_o                     (),
      .info_aq_o                      (),
      .info_rl_o                      (),
      .addr_wr_valid_i                (sq_addr_wr_valid),
      .addr_wr_idx_i                  (sq_addr_wr_idx),
      .addr_wr_pa_i                   (sq_addr_wr_pa),
      .addr_wr_size_i                 (sq_addr_wr_size),
      .addr_wr_fault_i                (sq_addr_wr_cause != CAUSE_NONE || sq_addr_wr_poison),
      .addr_wr_io_i                   (sq_addr_wr_io),
      .addr_wr_split_i                (sq_addr_wr_split),
      .addr_wr_high_i                 (sq_addr_wr_high),
      .std_issue_valid_i              (std_issue_valid_i),
      .std_issue_ready_o              (std_issue_ready_o),
      .std_issue_i                    (std_issue_i),
      .st_done_valid_o                (st_done_valid_o),
      .st_done_o                      (st_done_o),
      .commit_sq_cnt_i                (commit_sq_cnt_q),
      .sq_head_uncommitted_valid_o    (sq_head_uncommitted_valid),
      .sq_head_uncommitted_idx_o      (sq_head_uncommitted_idx),
      .sq_head_uncommitted_rob_idx_o  (sq_head_uncommitted_rob_idx),
      .sq_head_uncommitted_addr_done_o(sq_head_uncommitted_addr_done),
      .atomic_valid_o                 (atomic_valid),
      .atomic_op_o                    (atomic_op),
      .atomic_amo_o                   (atomic_amo),
      .atomic_size_o                  (atomic_size),
      .atomic_pa_o                    (atomic_pa),
      .atomic_fault_o                 (atomic_fault),
      .atomic_data_valid_o            (atomic_data_valid),
      .atomic_data_o                  (atomic_data),
      .atomic_poison_o                (atomic_poison),
      .atomic_done_i                  (atomic_done),
      .fwd_req_i                      (fwd_req),
      .fwd_rsp_o                      (sq_fwd_rsp),
      .fwd_data_o                     (sq_fwd_data),
      .fwd_grp_mask_i                 (fwd_grp_mask),
      .fwd_grp_overlap_o              (sq_grp_overlap),
      .op_done_valid_o                (sq_op_done_valid),
      .op_done_o                      (sq_op_done),
      .fence_block_valid_o            (fence_block_valid),
      .fence_block_rob_o              (fence_block_rob),
      .stores_drained_o               (stores_drained),
      .sq_committed_o                 (sq_committed),
      .wake_sq_data_valid_o           (wake.sq_data_valid[0]),
      .wake_sq_data_idx_o             (wake.sq_data_idx[0]),
      .wake_sq_leave_valid_o          (wake.sq_leave_valid),
      .wake_sq_leave_idx_o            (wake.sq_leave_idx),
      .wake_fence_done_o              (sq_wake_fence),
      .csb_empty_i                    (csb_empty && !drain_busy),
      .csb_wr_valid_o                 (sq_csb_wr_valid),
      .csb_wr_ready_i                 (csb_wr_ready),
      .csb_wr_barrier_o               (sq_csb_wr_barrier),
      .csb_wr_line_o                  (sq_csb_wr_line),
      .csb_wr_mask_o                  (sq_csb_wr_mask),
      .csb_wr_word_o                  (sq_csb_wr_word),
      .csb_wr_poison_o                (sq_csb_wr_poison),
      .csb_wr_after_o                 (sq_csb_wr_after),
      .io_st_valid_o                  (io_st_valid),
      .io_st_ready_i                  (io_st_ready),
      .io_st_pa_o                     (io_st_pa),
      .io_st_size_o                   (io_st_size),
      .io_st_data_o                   (io_st_data),
      .io_st_poison_o                 (io_st_poison),
      .io_st_denied_i                 (io_st_denied),
      .io_st_ack_o                    (io_st_ack),
      .io_st_rob_idx_o                (io_st_rob_idx),
      .io_denied_valid_o              (io_denied_valid),
      .io_denied_idx_o                (io_denied_idx)
  );

  // The low half of a line-crossing store that does not fault leaves the high half to come, so only the
  // other writes complete a store's address for the vector start rule.
  assign sq_addr_wr_valid_whole = sq_addr_wr_valid &&
      !(sq_addr_wr_split && sq_addr_wr_cause == CAUSE_NONE && !sq_addr_wr_poison);

  // VECTOR SEQUENCER
  // The SQ holds no committed store while a vector store writes the CSB, so the CSB write port is merged
  // without arbitration.
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_replay_busy
    assign replay_busy[pipe] = replay_pick[pipe].valid;
  end

  assign vec_wake = walk_done.valid || wake.fill_valid || wake.mshr_freed || wake.sq_leave_valid;

  lcr_vseq #(
      .PMA_REGIONS(PMA_REGIONS)
  ) u_vseq (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .disp_i                (disp_q),
      .disp_fire_i           (disp_fire_q),
      .lq_alloc_idx_i        (lq_alloc_idx),
      .sq_alloc_idx_i        (sq_alloc_idx),
      .sq_tail_at_slot_i     (sq_tail_at_slot),
      .disp_ready_o          (vec_disp_ready),
      .flush_valid_i         (flush_valid_q),
      .flush_rob_idx_i       (flush_rob_idx_q),
      .rob_head_i            (rob_head_q),
      .vop_issue_valid_i     (vop_issue_valid_i),
      .vop_issue_ready_o     (vop_issue_ready_o),
      .vop_issue_i           (vop_issue_i),
      .lq_head_valid_i       (lq_head_valid),
      .lq_head_idx_i         (lq_head_idx),
      .lq_entry_done_i       (lq_entry_done),
      .sq_uncommitted_valid_i(sq_head_uncommitted_valid),
      .sq_uncommitted_idx_i  (sq_head_uncommitted_idx),
      .sq_addr_wr_valid_i    (sq_addr_wr_valid_whole),
      .sq_addr_wr_idx_i      (sq_addr_wr_idx),
      .sq_committed_i        (sq_committed),
      .commit_sq_cnt_i       (commit_sq_cnt_q),
      .fence_block_valid_i   (fence_block_valid),
      .fence_block_rob_i     (fence_block_rob),
      .nonspec_req_o         (vec_nonspec_req),
      .nonspec_rob_idx_o     (vec_nonspec_rob_idx),
      .nonspec_gnt_i         (nonspec_gnt),
      .pipe_busy_i           (replay_busy),
      .pipe_take_o           (vec_take),
      .dc_tag_req_o          (vec_tag_req),
      .tlb_req_o             (vec_tlb_req),
      .tlb_rsp_i             (tlb_rsp[LD_PIPES-1:0]),
      .pmp_cfg_i             (pmp_cfg),
      .dc_ld_req_o           (vec_ld_req),
      .dc_deny_o             (vec_dc_deny),
      .dc_ld_rsp_i           (dc_ld_rsp_busy),
      .dc_ld_data_i          (dc_ld_data),
      .dc_grp_req_o          (vec_grp_req),
      .dc_grp_data_i         (dc_grp_data),
      .dc_mshr_wait_i        (dc_mshr_wait),
      .dc_mshr_busy_i        (dc_mshr_busy),
      .fwd_req_o             (vec_fwd_req),
      .csb_fwd_paddr_o       (vec_csb_fwd_paddr),
      .sq_fwd_rsp_i          (sq_fwd_rsp),
      .csb_fwd_rsp_i         (csb_fwd_rsp),
      .fwd_grp_mask_o        (vec_fwd_grp_mask),
      .sq_grp_overlap_i      (sq_grp_overlap),
      .csb_grp_overlap_i     (csb_grp_overlap),
      .err_event_o           (vec_err_event),
      .v1_busy_o             (vec_v1_busy),
      .v2_busy_o             (vec_v2_busy),
      .wake_i                (vec_wake),
      .vrf_rd_valid_o        (vrf_rd_valid_o),
      .vrf_rd_ready_i        (vrf_rd_ready_i),
      .vrf_rd_o              (vrf_rd_o),
      .vrf_rd_rsp_valid_i    (vrf_rd_rsp_valid_i),
      .vrf_rd_rsp_data_i     (vrf_rd_rsp_data_i),
      .vrf_wr_valid_o        (vrf_wr_valid_o),
      .vrf_wr_o              (vrf_wr_o),
      .csb_wr_valid_o        (vec_csb_wr_valid),
      .csb_wr_ready_i        (csb_wr_ready),
      .csb_wr_line_o         (vec_csb_wr_line),
      .csb_wr_mask_o         (vec_csb_wr_mask),
      .csb_wr_word_o         (vec_csb_wr_word),
      .port_busy_i           (sq_op_done_valid || amo_op_done_valid),
      .op_done_valid_o       (vec_op_done_valid),
      .op_done_o             (vec_op_done),
      .fault_valid_o         (vec_fault_valid),
      .fault_rob_idx_o       (vec_fault_rob_idx),
      .fault_cause_o         (vec_fault_cause),
      .fault_tval_o          (vec_fault_tval),
      .fault_vstart_o        (vec_fault_vstart),
      .ord_l2_valid_o        (vec_ord_l2_valid),
      .ord_l2_lq_idx_o       (vec_ord_l2_lq_idx),
      .ord_l3_read_o         (vec_ord_l3_read),
      .ord_l3_line_o         (vec_ord_l3_line),
      .ord_search_o          (vec_ord_search)
  );


  assign csb_wr_valid = sq_csb_wr_valid || vec_csb_wr_valid;
  assign csb_wr_barrier = sq_csb_wr_valid && sq_csb_wr_barrier;
  assign csb_wr_line = sq_csb_wr_valid ? sq_csb_wr_line : vec_csb_wr_line;
  assign csb_wr_mask = sq_csb_wr_valid ? sq_csb_wr_mask : vec_csb_wr_mask;
  assign csb_wr_word = sq_csb_wr_valid ? sq_csb_wr_word : vec_csb_wr_word;
  assign csb_wr_poison = sq_csb_wr_valid && sq_csb_wr_poison;
  assign csb_wr_after = sq_csb_wr_valid && sq_csb_wr_after;

  assign wake.fence_done = sq_wake_fence;

  // COMMITTED STORE BUFFER
  lcr_csb u_csb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (csb_wr_valid),
      .wr_ready_o       (csb_wr_ready),
      .wr_barrier_i     (csb_wr_barrier),
      .wr_line_i        (csb_wr_line),
      .wr_mask_i        (csb_wr_mask),
      .wr_word_i        (csb_wr_word),
      .wr_poison_i      (csb_wr_poison),
      .wr_after_i       (csb_wr_after),
      .fwd_req_i        (csb_fwd_req),
      .fwd_rsp_o        (csb_fwd_rsp),
      .fwd_grp_mask_i   (fwd_grp_mask),
      .fwd_grp_overlap_o(csb_grp_overlap),
      .drain_valid_o    (drain_valid),
      .drain_ready_i    (drain_ready),
      .drain_o          (drain_req),
      .drain_rsp_i      (drain_rsp),
      .retry_i          (dc_retry),
      .csb_empty_o      (csb_empty)
  );

  // L1 DATA CACHE
  lq_idx_t [LD_PIPES-1:0] dc_lq_idx;

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_dc_lq_idx
    assign dc_lq_idx[pipe] = vec_ord_l2_valid[pipe] ? vec_ord_l2_lq_idx[pipe] : ld_l2_lq_idx[pipe];
  end

  lcr_dc u_dc (
      .err_event_o      (err_event[ERR_PORTS-1:LD_PIPES]),
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ld_tag_req_i     (dc_tag_req),
      .ld_req_i         (dc_ld_req),
      .ld_grp_i         (dc_grp_req),
      .ld_rsp_o         (dc_ld_rsp),
      .ld_tag_busy_o    (dc_tag_busy),
      .ld_data_o        (dc_ld_data),
      .ld_marked_o      (dc_ld_marked),
      .ld_grp_data_o    (dc_grp_data),
      .ld_mshr_wait_o   (dc_mshr_wait),
      .ld_mshr_id_o     (dc_mshr_id),
      .ld_mshr_busy_o   (dc_mshr_busy),
      .ld_deny_i        (dc_deny),
      .ld_ecc_pass_i    (dc_ecc_pass),
      .ld_lq_idx_i      (dc_lq_idx),
      .lq_kill_i        (lq_kill),
      .drain_req_valid_i(drain_valid),
      .drain_req_ready_o(drain_ready),
      .drain_req_i      (drain_req),
      .drain_rsp_o      (drain_rsp),
      .drain_busy_o     (drain_busy),
      .retry_o          (dc_retry),
      .amo_req_valid_i  (amo_req_valid),
      .amo_req_i        (amo_req),
      .amo_old_valid_o  (amo_old_valid),
      .amo_old_data_o   (amo_old_data),
      .amo_old_ue_o     (amo_old_ue),
      .amo_new_valid_i  (amo_new_valid),
      .amo_new_skip_i   (amo_new_skip),
      .amo_new_data_i   (amo_new_data),
      .amo_done_o       (amo_done),
      .amo_lost_o       (amo_lost),
      .fill_valid_o     (wake.fill_valid),
      .fill_mshr_o      (wake.fill_mshr),
      .mshr_freed_o     (wake.mshr_freed),
      .line_mark_valid_o(line_mark_valid),
      .line_mark_o      (line_mark),
      .acq_valid_o      (acq_valid_o),
      .acq_ready_i      (acq_ready_i),
      .acq_o            (acq_o),
      .gnt_valid_i      (gnt_valid_i),
      .gnt_ready_o      (gnt_ready_o),
      .gnt_i            (gnt_i),
      .gack_valid_o     (gack_valid_o),
      .gack_ready_i     (gack_ready_i),
      .gack_o           (gack_o),
      .prb_valid_i      (prb_valid_i),
      .prb_ready_o      (prb_ready_o),
      .prb_i            (prb_i),
      .pack_valid_o     (pack_valid_o),
      .pack_ready_i     (pack_ready_i),
      .pack_o           (pack_o),
      .rel_valid_o      (rel_valid_o),
      .rel_ready_i      (rel_ready_i),
      .rel_o            (rel_o),
      .rack_valid_i     (rack_valid_i),
      .rack_ready_o     (rack_ready_o),
      .rack_i           (rack_i),
      .link_reset_req_o (link_reset_req_o),
      .link_reset_ack_i (link_reset_ack_i),
      .io_acq_valid_i   (io_acq_valid),
      .io_acq_ready_o   (io_acq_ready),
      .io_acq_i         (io_acq),
      .io_gnt_valid_o   (io_gnt_valid),
      .io_gnt_op_o      (io_gnt_op),
      .io_gnt_data_o    (io_gnt_data),
      .io_gnt_denied_o  (io_gnt_denied)
  );

  // UNCACHED ACCESS
  lcr_uncached u_uncached (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_valid_i    (flush_valid_q),
      .flush_rob_idx_i  (flush_rob_idx_q),
      .rob_head_i       (rob_head_q),
      .take_ok_o        (io_take_ok),
      .take_valid_i     (io_take_valid),
      .take_lq_idx_i    (io_take_lq_idx),
      .take_rob_idx_i   (io_take_rob_idx),
      .take_pa_i        (io_take_pa),
      .take_size_i      (io_take_size),
      .load_done_o      (io_done),
      .load_lq_idx_o    (io_lq_idx),
      .load_rob_idx_o   (io_rob_idx),
      .load_data_o      (io_data),
      .load_denied_o    (io_denied),
      .release_i        (io_release),
      .stores_drained_i (stores_drained),
      .nonspec_req_o    (io_nonspec_req),
      .nonspec_rob_idx_o(io_nonspec_rob_idx),
      .nonspec_gnt_i    (nonspec_gnt),
      .io_st_valid_i    (io_st_valid),
      .io_st_ready_o    (io_st_ready),
      .io_st_denied_o   (io_st_denied),
      .io_st_ack_i      (io_st_ack),
      .io_st_rob_idx_i  (io_st_rob_idx),
      .io_st_pa_i       (io_st_pa),
      .io_st_size_i     (io_st_size),
      .io_st_data_i     (io_st_data),
      .io_st_poison_i   (io_st_poison),
      .csb_idle_i       (csb_empty && !drain_busy),
      .acq_valid_o      (io_acq_valid),
      .acq_ready_i      (io_acq_ready),
      .acq_o            (io_acq),
      .gnt_valid_i      (io_gnt_valid),
      .gnt_op_i         (io_gnt_op),
      .gnt_data_i       (io_gnt_data),
      .gnt_denied_i     (io_gnt_denied)
  );

  // ATOMICS
  lcr_amo u_amo (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rob_head_i         (rob_head_q),
      .flush_valid_i      (flush_valid_q),
      .flush_rob_idx_i    (flush_rob_idx_q),
      .nonspec_req_o      (amo_nonspec_req),
      .nonspec_rob_idx_o  (amo_nonspec_rob_idx),
      .nonspec_gnt_i      (nonspec_gnt),
      .atomic_valid_i     (atomic_valid),
      .atomic_rob_idx_i   (sq_head_uncommitted_rob_idx),
      .atomic_addr_valid_i(sq_head_uncommitted_addr_done),
      .atomic_op_i        (atomic_op),
      .atomic_amo_i       (atomic_amo),
      .atomic_size_i      (atomic_size),
      .atomic_pa_i        (atomic_pa),
      .atomic_fault_i     (atomic_fault),
      .atomic_cause_i     (sq_head_cause),
      .atomic_data_valid_i(atomic_data_valid),
      .atomic_data_i      (atomic_data),
      .atomic_poison_i    (atomic_poison),
      .atomic_done_o      (atomic_done),
      .stores_drained_i   (stores_drained),
      .dc_req_valid_o     (amo_req_valid),
      .dc_req_o           (amo_req),
      .dc_old_valid_i     (amo_old_valid),
      .dc_old_data_i      (amo_old_data),
      .dc_old_ue_i        (amo_old_ue),
      .dc_new_valid_o     (amo_new_valid),
      .dc_new_skip_o      (amo_new_skip),
      .dc_new_data_o      (amo_new_data),
      .dc_done_i          (amo_done),
      .dc_lost_i          (amo_lost),
      .line_mark_valid_i  (line_mark_valid),
      .line_mark_i        (line_mark),
      .lr_check_valid_o   (lr_check_valid),
      .lr_check_line_o    (lr_check_line),
      .op_done_valid_o    (amo_op_done_valid),
      .op_done_o          (amo_op_done),
      .fault_valid_o      (amo_fault_valid),
      .fault_rob_idx_o    (amo_fault_rob_idx),
      .fault_cause_o      (amo_fault_cause)
  );

  // Fences and atomics finish only as the ROB head, so their completions never meet, and a vector op
  // waits for a cycle without either. Only one head operation asks to go non-speculative at a time.
  assign op_done_valid_o = sq_op_done_valid || amo_op_done_valid || vec_op_done_valid;
  assign op_done_o = amo_op_done_valid ? amo_op_done : sq_op_done_valid ? sq_op_done : vec_op_done;
  assign nonspec_req_o = io_nonspec_req || amo_nonspec_req || vec_nonspec_req;
  assign nonspec_rob_idx_o = amo_nonspec_req ? amo_nonspec_rob_idx :
      vec_nonspec_req ? vec_nonspec_rob_idx : io_nonspec_rob_idx;

  // FAULT TRACKER
  lcr_ld_result_t [LD_PIPES-1:0] fault_result;

  // The tracker takes the fault records from the load results, which carry the cause.
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_fault_result
    always_comb begin
      fault_result[pipe] = ld_result[pipe];
      fault_result[pipe].valid = ld_fault_valid[pipe];
      fault_result[pipe].lq_idx = ld_fault_lq_idx[pipe];
      fault_result[pipe].cause = ld_fault_cause[pipe];
    end
  end

  lcr_fault u_fault (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .lq_alloc_valid_i               (lq_alloc_valid),
      .lq_alloc_idx_i                 (lq_alloc_idx),
      .sq_alloc_valid_i               (sq_alloc_valid),
      .sq_alloc_idx_i                 (sq_alloc_idx),
      .lq_kill_i                      (lq_kill),
      .sq_kill_i                      (sq_kill),
      .flush_valid_i                  (flush_valid_q),
      .flush_rob_idx_i                (flush_rob_idx_q),
      .ld_result_i                    (fault_result),
      .ld_tval_i                      (ld_fault_tval),
      .st_fault_valid_i               (st_fault_valid),
      .st_fault_sq_idx_i              (st_fault_sq_idx),
      .st_fault_cause_i               (st_fault_cause),
      .st_fault_tval_i                (st_fault_tval),
      .st_denied_valid_i              (io_denied_valid),
      .st_denied_sq_idx_i             (io_denied_idx),
      .rob_head_i                     (rob_head_q),
      .lq_head_valid_i                (lq_head_valid),
      .lq_head_idx_i                  (lq_head_idx),
      .lq_head_rob_idx_i              (lq_head_rob_idx),
      .lq_head_done_i                 (lq_head_done),
      .lq_head_faulted_i              (lq_head_faulted),
      .sq_head_uncommitted_valid_i    (sq_head_uncommitted_valid),
      .sq_head_uncommitted_idx_i      (sq_head_uncommitted_idx),
      .sq_head_uncommitted_rob_idx_i  (sq_head_uncommitted_rob_idx),
      .sq_head_uncommitted_addr_done_i(sq_head_uncommitted_addr_done),
      .sq_head_cause_o                (sq_head_cause),
      .amo_fault_valid_i              (amo_fault_valid),
      .amo_fault_rob_idx_i            (amo_fault_rob_idx),
      .amo_fault_cause_i              (amo_fault_cause),
      .vec_fault_valid_i              (vec_fault_valid),
      .vec_fault_rob_idx_i            (vec_fault_rob_idx),
      .vec_fault_cause_i              (vec_fault_cause),
      .vec_fault_tval_i               (vec_fault_tval),
      .vec_fault_vstart_i             (vec_fault_vstart),
      .head_fault_valid_o             (head_fault_valid_o),
      .head_fault_o                   (head_fault_o)
  );

  // ERROR LOG

  lcr_errlog u_errlog (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .presetn_i(presetn_i),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .pready_o (pready_o),
      .prdata_o (prdata_o),
      .pslverr_o(pslverr_o),
      .err_irq_o(err_irq_o),
      .event_i  (err_event)
  );

  // WAKE EVENTS
  assign wake.walk_done = walk_done;
  assign wake.sq_data_valid[1] = 1'b0;
  assign wake.sq_data_idx[1] = '0;

  // ASSERTIONS
  `LCR_ASSERT(a_no_dispatch_in_reset, disp_fire |-> active_q)
  `LCR_ASSERT(a_one_op_done, $onehot0({sq_op_done_valid, amo_op_done_valid, vec_op_done_valid}))
  `LCR_COVER(c_grant_meets_flush, nonspec_req_o && nonspec_gnt_i && !nonspec_gnt)
  `LCR_ASSERT(a_one_nonspec_req, $onehot0({io_nonspec_req, amo_nonspec_req, vec_nonspec_req}))
  `LCR_ASSERT(a_one_csb_writer, !(sq_csb_wr_valid && vec_csb_wr_valid))
  // The load-load check looks the completing load up while it is in L2.
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_l3_after_l2
    `LCR_ASSERT(a_l3_after_l2,
                ld_l3_load[pipe].valid |-> $past(
                    ld_l2_valid[pipe]
                ) && ld_l3_load[pipe].lq_idx == $past(
                    ld_l2_lq_idx[pipe]
                ))
  end
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_assert_vec
    `LCR_ASSERT(a_vec_tag_alone, !(vec_tag_req[pipe].valid && pipe_tag_req[pipe].valid))
    `LCR_ASSERT(a_vec_tlb_alone, !(vec_v1_busy[pipe] && pipe_tlb_req[pipe].valid))
    `LCR_ASSERT(a_vec_ld_alone, !(vec_ld_req[pipe].valid && pipe_ld_req[pipe].valid))
    `LCR_ASSERT(a_vec_fwd_alone, !(vec_fwd_req[pipe].valid && pipe_fwd_req[pipe].valid))
    // The lane's V1 takes the slot of the pipe's L1, which keeps the pipe's L2 requests zero under the lane's.
    `LCR_ASSERT(a_vec_l1_alone, !(vec_v1_busy[pipe] && ld_wakeup_valid_o[pipe]))
    `LCR_ASSERT(a_search_line_mask,
                fwd_req[pipe].valid |-> fwd_req[pipe].line_mask == access_line_mask(
                    fwd_req[pipe].paddr[LINE_OFF_W-1:0], fwd_req[pipe].size
                ))
    `LCR_ASSERT(a_csb_address_copy,
                fwd_req[pipe].valid |-> csb_fwd_req[pipe].paddr == fwd_req[pipe].paddr)
    `LCR_ASSERT(a_vec_requests_alone,
                vec_v2_busy[pipe] |-> pipe_ld_req[pipe] == '0 && pipe_fwd_req[pipe] == '0)
  end
  `LCR_ASSERT_KNOWN(a_ready_known, {disp_ready_o, ld_issue_ready_o, sta_issue_ready_o,
                                    std_issue_ready_o})
  `LCR_ASSERT_KNOWN(a_valid_known, {ld_wb_valid_o, ld_cancel_valid_o, ld_wakeup_valid_o,
                                    ld_late_cancel_valid_o, st_done_valid_o, op_done_valid_o,
                                    head_fault_valid_o, walk_req_valid_o, sfence_done_o})

endmodule
