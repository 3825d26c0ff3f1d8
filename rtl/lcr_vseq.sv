// Vector memory sequencer: the operation slots, the three engines and the access lanes, wired together.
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

  // OPERATION SLOTS
  logic [VSLOTS-1:0] kill;
  slot_idx_t head;
  rob_idx_t head_rob_idx;
  sq_idx_t head_sq_idx;
  lq_idx_t [VSLOTS-1:0] slot_lq_idx;
  logic [(1<<VREG_W)-1:0] reg_pending;
  logic store_search;
  logic head_store;
  logic [VREG_W-1:0] head_vd;
  xword_t head_base;
  xword_t head_stride;
  logic head_poison;
  sq_idx_t head_sq_tail;
  logic [3:0] head_rows;
  lcr_vgrp_op_t head_op;

  logic gen_start;
  logic [2:0] gen_row;
  lcr_vdesc_t gen_desc;
  logic gen_abort;
  logic gen_busy;
  logic gen_done;
  logic gen_fault;
  logic [VL_W-1:0] gen_elem;
  lcr_cause_e gen_cause;
  xword_t gen_tval;

  logic grp_start;
  slot_idx_t grp_slot;
  logic [VREG_W-1:0] grp_vd;
  xword_t grp_base;
  logic [3:0] grp_rows;
  sq_idx_t grp_sq_tail;
  lcr_vgrp_op_t grp_op;
  logic grp_can_start;
  slot_idx_t grp_res_slot;
  lcr_vgrp_op_t grp_res_op;
  logic grp_busy;
  logic grp_done;
  slot_idx_t grp_done_slot;
  logic grp_rewind;
  slot_idx_t grp_rewind_slot;
  logic grp_fallback;
  logic [2:0] grp_fallback_row;
  logic [VSLOTS-1:0] grp_live;

  logic gst_start;
  logic gst_busy;
  logic gst_done;
  logic gst_fallback;
  logic [VL_W-1:0] gst_fallback_elem;

  // ENGINE SIGNALS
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
  logic acc_alone;
  logic [LD_PIPES-1:0] acc_take;
  epoch_t epoch;
  epoch_t grp_epoch;
  logic [LD_PIPES-1:0] grp_take;
  lcr_vacc_t [LD_PIPES-1:0] grp_acc;
  logic gen_wr_valid;
  lcr_vrf_wr_t gen_wr;
  logic grp_wr_valid;
  lcr_vrf_wr_t grp_wr;
  logic gen_rewind;

  lcr_err_event_t [LD_PIPES-1:0] lane_err_event;
  logic [LD_PIPES-1:0] out_valid;
  lcr_vacc_t [LD_PIPES-1:0] out_acc;
  lcr_vres_t [LD_PIPES-1:0] out_res;
  logic [LD_PIPES-1:0][3:0][XLEN-1:0] out_grp_data;
  logic [LD_PIPES-1:0] out_grp;
  logic [LD_PIPES-1:0] out_gst;

  lcr_vseq_ctrl u_ctrl (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .disp_i                (disp_i),
      .disp_fire_i           (disp_fire_i),
      .lq_alloc_idx_i        (lq_alloc_idx_i),
      .sq_alloc_idx_i        (sq_alloc_idx_i),
      .sq_tail_at_slot_i     (sq_tail_at_slot_i),
      .disp_ready_o          (disp_ready_o),
      .flush_valid_i         (flush_valid_i),
      .flush_rob_idx_i       (flush_rob_idx_i),
      .rob_head_i            (rob_head_i),
      .vop_issue_valid_i     (vop_issue_valid_i),
      .vop_issue_ready_o     (vop_issue_ready_o),
      .vop_issue_i           (vop_issue_i),
      .lq_head_valid_i       (lq_head_valid_i),
      .lq_head_idx_i         (lq_head_idx_i),
      .lq_entry_done_i       (lq_entry_done_i),
      .sq_uncommitted_valid_i(sq_uncommitted_valid_i),
      .sq_uncommitted_idx_i  (sq_uncommitted_idx_i),
      .sq_addr_wr_valid_i    (sq_addr_wr_valid_i),
      .sq_addr_wr_idx_i      (sq_addr_wr_idx_i),
      .sq_committed_i        (sq_committed_i),
      .commit_sq_cnt_i       (commit_sq_cnt_i),
      .fence_block_valid_i   (fence_block_valid_i),
      .fence_block_rob_i     (fence_block_rob_i),
      .nonspec_req_o         (nonspec_req_o),
      .nonspec_gnt_i         (nonspec_gnt_i),
      .kill_o                (kill),
      .head_o                (head),
      .head_rob_idx_o        (head_rob_idx),
      .head_sq_idx_o         (head_sq_idx),
      .slot_lq_idx_o         (slot_lq_idx),
      .reg_pending_o         (reg_pending),
      .store_search_i        (store_search),
      .head_store_o          (head_store),
      .head_vd_o             (head_vd),
      .head_base_o           (head_base),
      .head_stride_o         (head_stride),
      .head_poison_o         (head_poison),
      .head_sq_tail_o        (head_sq_tail),
      .head_rows_o           (head_rows),
      .head_op_o             (head_op),
      .gen_start_o           (gen_start),
      .gen_row_o             (gen_row),
      .gen_desc_o            (gen_desc),
      .gen_abort_o           (gen_abort),
      .gen_busy_i            (gen_busy),
      .gen_done_i            (gen_done),
      .gen_fault_i           (gen_fault),
      .gen_elem_i            (gen_elem),
      .gen_cause_i           (gen_cause),
      .gen_tval_i            (gen_tval),
      .grp_start_o           (grp_start),
      .grp_slot_o            (grp_slot),
      .grp_vd_o              (grp_vd),
      .grp_base_o            (grp_base),
      .grp_rows_o            (grp_rows),
      .grp_sq_tail_o         (grp_sq_tail),
      .grp_op_o              (grp_op),
      .grp_can_start_i       (grp_can_start),
      .grp_res_slot_i        (grp_res_slot),
      .grp_res_op_o          (grp_res_op),
      .grp_busy_i            (grp_busy),
      .grp_wr_valid_i        (grp_wr_valid),
      .grp_done_i            (grp_done),
      .grp_done_slot_i       (grp_done_slot),
      .grp_rewind_i          (grp_rewind),
      .grp_rewind_slot_i     (grp_rewind_slot),
      .grp_fallback_i        (grp_fallback),
      .grp_fallback_row_i    (grp_fallback_row),
      .gst_start_o           (gst_start),
      .gst_busy_i            (gst_busy),
      .gst_done_i            (gst_done),
      .gst_fallback_i        (gst_fallback),
      .gst_fallback_elem_i   (gst_fallback_elem),
      .port_busy_i           (port_busy_i),
      .op_done_valid_o       (op_done_valid_o),
      .op_done_o             (op_done_o),
      .fault_valid_o         (fault_valid_o),
      .fault_rob_idx_o       (fault_rob_idx_o),
      .fault_cause_o         (fault_cause_o),
      .fault_tval_o          (fault_tval_o),
      .fault_vstart_o        (fault_vstart_o)
  );

  assign nonspec_rob_idx_o = head_rob_idx;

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

  // Answers to the element sequencer and the group store engine are registered at the port, so that the
  // port's hold repair stays off their answer logic. The group engine takes its answers at the port into its
  // old-row queue and mask register, as that cycle sets the throughput of masked and tail group loads.
  logic rsp_valid_q;
  logic [VLEN-1:0] rsp_data_q;
  logic rsp_to_grp;

  assign rsp_to_grp = gen_rd_due_q == '0 && !gst_rd_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= vrf_rd_rsp_valid_i && !rsp_to_grp;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_data_q <= vrf_rd_rsp_data_i;
  end

  // The group engine and the group store engine never hold reads at the same time.
  assign vrf_rd_valid_o = gen_rd_valid || grp_rd_valid || gst_rd_valid;
  assign vrf_rd_o = grp_rd_valid ? grp_rd : gst_rd_valid ? gst_rd : gen_rd;
  assign gen_rsp_valid = rsp_valid_q && gen_rd_due_q != '0;
  assign gst_rsp_valid = rsp_valid_q && gen_rd_due_q == '0;
  assign grp_rsp_valid = vrf_rd_rsp_valid_i && rsp_to_grp;
  assign grp_rd_allow = !gen_busy && !gen_rd_valid && gen_rd_due_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_rd_due_q <= '0;
    end else begin
      gen_rd_due_q <= gen_rd_due_q + 5'(gen_rd_valid && vrf_rd_ready_i) - 5'(gen_rsp_valid);
    end
  end

  // ENGINES
  lcr_vseq_gen u_gen (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (gen_start),
      .start_row_i       (gen_row),
      .desc_i            (gen_desc),
      .is_store_i        (head_store),
      .base_i            (head_base),
      .stride_i          (head_stride),
      .poison_i          (head_poison),
      .sq_tail_i         (head_sq_tail),
      .abort_i           (gen_abort),
      .busy_o            (gen_busy),
      .vrf_rd_valid_o    (gen_rd_valid),
      .vrf_rd_ready_i    (vrf_rd_ready_i),
      .vrf_rd_o          (gen_rd),
      .vrf_rd_rsp_valid_i(gen_rsp_valid),
      .vrf_rd_rsp_data_i (rsp_data_q),
      .vrf_wr_valid_o    (gen_wr_valid),
      .vrf_wr_o          (gen_wr),
      .acc_valid_o       (acc_valid),
      .acc_alone_o       (acc_alone),
      .acc_o             (acc),
      .acc_take_i        (acc_take),
      .epoch_o           (epoch),
      .res_valid_i       (out_valid & ~out_grp),
      .res_acc_i         (out_acc),
      .res_i             (out_res),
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
      .start_slot_i      (grp_slot),
      .start_vd_i        (grp_vd),
      .start_base_i      (grp_base),
      .start_rows_i      (grp_rows),
      .start_sq_tail_i   (grp_sq_tail),
      .start_op_i        (grp_op),
      .can_start_o       (grp_can_start),
      .head_i            (head),
      .kill_i            (kill),
      .pipe_busy_i       (pipe_busy_i),
      .take_o            (grp_take),
      .acc_o             (grp_acc),
      .epoch_o           (grp_epoch),
      .res_valid_i       (out_valid & ~out_gst),
      .res_acc_i         (out_acc),
      .res_i             (out_res),
      .res_data_i        (out_grp_data),
      .res_slot_o        (grp_res_slot),
      .res_op_i          (grp_res_op),
      .wake_i            (wake_i),
      .rd_allow_i        (grp_rd_allow),
      .reg_pending_i     (reg_pending),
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
      .live_o            (grp_live),
      .busy_o            (grp_busy)
  );

  lcr_vseq_gst u_gst (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (gst_start),
      .start_slot_i      (head),
      .start_vd_i        (head_vd),
      .start_base_i      (head_base),
      .start_rows_i      (head_rows),
      .start_op_i        (head_op),
      .kill_i            (kill),
      .busy_o            (gst_busy),
      .pipe_busy_i       (pipe_busy_i),
      .take_o            (gst_take),
      .acc_o             (gst_acc),
      .epoch_o           (gst_epoch),
      .res_valid_i       (out_valid & out_gst),
      .res_acc_i         (out_acc),
      .res_i             (out_res),
      .wake_i            (wake_i),
      .rd_allow_i        (grp_rd_allow),
      .vrf_rd_valid_o    (gst_rd_valid),
      .vrf_rd_ready_i    (vrf_rd_ready_i),
      .vrf_rd_o          (gst_rd),
      .rd_due_o          (gst_rd_due),
      .vrf_rd_rsp_valid_i(gst_rsp_valid),
      .vrf_rd_rsp_data_i (rsp_data_q),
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

  // ACCESS LANES
  lcr_vseq_access #(
      .PMA_REGIONS(PMA_REGIONS)
  ) u_access (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .acc_valid_i      (acc_valid),
      .acc_alone_i      (acc_alone),
      .acc_i            (acc),
      .acc_take_o       (acc_take),
      .epoch_i          (epoch),
      .gen_rewind_i     (gen_rewind),
      .grp_take_i       (grp_take),
      .grp_acc_i        (grp_acc),
      .grp_epoch_i      (grp_epoch),
      .grp_rewind_i     (grp_rewind),
      .gst_take_i       (gst_take),
      .gst_acc_i        (gst_acc),
      .gst_epoch_i      (gst_epoch),
      .gst_busy_i       (gst_busy),
      .head_i           (head),
      .slot_lq_idx_i    (slot_lq_idx),
      .pipe_busy_i      (pipe_busy_i),
      .pipe_take_o      (pipe_take_o),
      .dc_tag_req_o     (dc_tag_req_o),
      .tlb_req_o        (tlb_req_o),
      .tlb_rsp_i        (tlb_rsp_i),
      .pmp_cfg_i        (pmp_cfg_i),
      .dc_ld_req_o      (dc_ld_req_o),
      .dc_deny_o        (dc_deny_o),
      .dc_ld_rsp_i      (dc_ld_rsp_i),
      .dc_ld_data_i     (dc_ld_data_i),
      .dc_grp_req_o     (dc_grp_req_o),
      .dc_grp_data_i    (dc_grp_data_i),
      .dc_mshr_wait_i   (dc_mshr_wait_i),
      .dc_mshr_busy_i   (dc_mshr_busy_i),
      .fwd_req_o        (fwd_req_o),
      .csb_fwd_paddr_o  (csb_fwd_paddr_o),
      .sq_fwd_rsp_i     (sq_fwd_rsp_i),
      .csb_fwd_rsp_i    (csb_fwd_rsp_i),
      .fwd_grp_mask_o   (fwd_grp_mask_o),
      .sq_grp_overlap_i (sq_grp_overlap_i),
      .csb_grp_overlap_i(csb_grp_overlap_i),
      .err_event_o      (lane_err_event),
      .v1_busy_o        (v1_busy_o),
      .v2_busy_o        (v2_busy_o),
      .out_valid_o      (out_valid),
      .out_acc_o        (out_acc),
      .out_res_o        (out_res),
      .out_grp_data_o   (out_grp_data),
      .out_grp_o        (out_grp),
      .out_gst_o        (out_gst),
      .ord_l2_valid_o   (ord_l2_valid_o),
      .ord_l2_lq_idx_o  (ord_l2_lq_idx_o),
      .ord_l3_read_o    (ord_l3_read_o),
      .ord_l3_line_o    (ord_l3_line_o)
  );

  // CSB WRITE
  // One engine runs a store at a time, so at most one of the write registers is full.
  assign csb_wr_valid_o = gen_csb_wr_valid || gst_csb_wr_valid;
  assign csb_wr_line_o = gst_csb_wr_valid ? gst_csb_wr_line : gen_csb_wr_line;
  assign csb_wr_mask_o = gst_csb_wr_valid ? gst_csb_wr_mask : gen_csb_wr_mask;
  assign csb_wr_word_o = gst_csb_wr_valid ? gst_csb_wr_word :
      {(CSB_WR_BYTES / (XLEN / 8)) {gen_csb_wr_word}};

  // STORE ORDERING SEARCH
  // A store access searches the LQ in the cycle after the CSB takes its bytes, from a register, so the
  // CSB's ready never reaches the LQ. The store is the head slot until its done, which waits for the
  // cycle after the last search.
  logic search_valid_q;
  logic [LINE_ADDR_W-1:0] search_line_q;
  logic [LINE_BYTES-1:0] search_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_valid_q <= 1'b0;
    end else begin
      search_valid_q <= csb_wr_valid_o && csb_wr_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (csb_wr_valid_o && csb_wr_ready_i) begin
      search_line_q <= csb_wr_line_o;
      search_mask_q <= csb_wr_mask_o;
    end
  end

  assign store_search = search_valid_q;

  always_comb begin
    ord_search_o         = '0;
    ord_search_o.valid   = search_valid_q;
    ord_search_o.rob_idx = head_rob_idx;
    ord_search_o.sq_idx  = head_sq_idx;
    ord_search_o.line    = search_line_q;
    ord_search_o.mask    = search_mask_q;
  end

  // ERROR EVENTS
  // Registered, so no input of the unit reaches the error log in the cycle it arrives. The top
  // registers the pipes' own events in the same way, because both share a log port per pipe.
  // An access whose operation a flush has killed by now logs nothing, as a load killed by L4 logs
  // nothing. A window goes by the live bit of its slot. An element access goes by the head slot and
  // by its epoch, which moves on when a kill in its V3 cycle aborts the run.
  lcr_err_event_t [LD_PIPES-1:0] err_event_q;
  logic [LD_PIPES-1:0] event_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_event_q <= '0;
    end else begin
      err_event_q <= lane_err_event;
    end
  end

  always_comb begin
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      slot_idx_t slot;
      slot = out_grp[pipe] ? out_acc[pipe].grp.slot : head;
      event_live[pipe] = !kill[slot] && (out_grp[pipe] ? grp_live[slot] : out_acc[pipe].epoch == epoch);
      err_event_o[pipe] = err_event_q[pipe];
      err_event_o[pipe].valid = err_event_q[pipe].valid && event_live[pipe];
    end
  end

  // ASSERTIONS
  `LCR_ASSERT(a_one_engine, !(acc_valid != '0 && grp_take != '0) && !(gen_wr_valid && grp_wr_valid))
  `LCR_ASSERT(a_one_reader, $countones({gen_rd_valid, grp_rd_valid, gst_rd_valid}) <= 1)
  `LCR_ASSERT(a_answer_has_owner, rsp_valid_q |-> gen_rd_due_q != '0 || gst_rd_due)
  `LCR_ASSERT(a_group_answer_asked, grp_rsp_valid |-> grp_busy)
  `LCR_ASSERT(a_store_engine_alone, gst_busy |-> !gen_busy && !grp_busy && grp_take == '0)
  `LCR_ASSERT(a_one_store_writer, !(gen_csb_wr_valid && gst_csb_wr_valid))
  `LCR_ASSERT_KNOWN(a_outputs_known, {vrf_wr_valid_o, vrf_rd_valid_o, csb_wr_valid_o,
                                      ord_search_o.valid})

  `LCR_COVER(c_store_search, ord_search_o.valid)
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_event_cover
    `LCR_COVER(c_event_of_killed_access, err_event_q[pipe].valid && !event_live[pipe])
  end
  `LCR_COVER(c_store_granted_full_csb, nonspec_req_o && nonspec_gnt_i && !csb_wr_ready_i)

endmodule
