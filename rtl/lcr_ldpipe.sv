// One load pipe, from source select in L0 to writeback in L3 and the late stage L4.
module lcr_ldpipe
  import lcr_pkg::*;
  import lcr_ldpipe_pkg::*;
#(
    parameter lcr_pma_region_t [PMA_NUM-1:0] PMA_REGIONS = PMA_REGIONS_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // ISSUE
    input  lcr_replay_pick_t replay_pick_i,
    input  logic             ld_issue_valid_i,
    output logic             ld_issue_ready_o,
    input  lcr_ld_issue_t    ld_issue_i,

    // LQ READ, L0
    output lq_idx_t   lq_rd_idx_o,
    input  rob_idx_t  lq_rd_rob_idx_i,
    input  lcr_size_e lq_rd_size_i,
    input  logic      lq_rd_zero_ext_i,
    input  sq_idx_t   lq_rd_sq_tail_i,
    input  va_t       lq_rd_va_i,
    input  pa_t       lq_rd_pa_i,
    input  logic      lq_rd_pa_valid_i,
    input  logic      lq_rd_split_high_i,

    // LQ ADDRESS WRITE, L1
    output logic    lq_addr_wr_valid_o,
    output lq_idx_t lq_addr_wr_idx_o,
    output va_t     lq_addr_wr_va_o,
    output pa_t     lq_addr_wr_pa_o,
    output logic    lq_addr_wr_pa_valid_o, // translated without fault

    // DTLB, L1
    output lcr_tlb_req_t tlb_req_o,
    input  lcr_tlb_rsp_t tlb_rsp_i,

    // CHECKS, L2
    input lcr_pmp_cfg_t pmp_cfg_i,

    // CACHE
    output lcr_dc_tag_req_t dc_tag_req_o,    // L0
    output lcr_dc_ld_req_t  dc_ld_req_o,     // L2
    /* verilator lint_off UNUSEDSIGNAL */
    // The miss outcome fields stay zero here, because the outcome comes in L3.
    input  lcr_dc_ld_rsp_t  dc_ld_rsp_i,     // L2
    /* verilator lint_on UNUSEDSIGNAL */
    input  lcr_dc_ld_data_t dc_ld_data_i,    // L3
    input  logic            dc_ld_marked_i,  // L3, served with an uncorrectable mark
    input  logic            dc_mshr_wait_i,  // L3 miss outcome
    input  miss_wake_t      dc_mshr_id_i,
    input  logic            dc_mshr_busy_i,
    output logic            dc_deny_o,       // L3, the cache request of L2 failed PMP
    output logic            dc_ecc_pass_o,   // L2, the pass is the RP_ECC replay of its load

    // FORWARDING, L2
    output lcr_fwd_req_t fwd_req_o,
    output pa_t          csb_fwd_paddr_o,  // own copy of the address for the CSB
    input  lcr_fwd_rsp_t sq_fwd_rsp_i,     // L3, registered answer of the search made in L2
    input  xword_t       sq_fwd_data_i,    // L3, the SQ bytes of the search made in L2
    input  lcr_fwd_rsp_t csb_fwd_rsp_i,    // L3, registered as sq_fwd_rsp_i

    // FENCE AND FLUSH
    input logic     fence_block_valid_i,
    input rob_idx_t fence_block_rob_i,
    input logic     flush_valid_i,
    input rob_idx_t flush_rob_idx_i,
    input rob_idx_t rob_head_i,

    // UNCACHED LOADS
    input  logic      io_take_ok_i,       // L2
    input  logic      io_done_i,          // L2
    input  lq_idx_t   io_lq_idx_i,
    input  rob_idx_t  io_rob_idx_i,
    input  xword_t    io_data_i,          // L3
    input  logic      io_denied_i,        // L3
    output logic      io_take_valid_o,    // L3
    output lq_idx_t   io_take_lq_idx_o,
    output rob_idx_t  io_take_rob_idx_o,
    output pa_t       io_take_pa_o,
    output lcr_size_e io_take_size_o,
    output logic      io_release_o,       // L3

    // ORDERING TAPS
    output logic          l2_valid_o,   // load in L2
    output lq_idx_t       l2_lq_idx_o,
    output lcr_ord_load_t l3_load_o,    // load with an address in L3, from flops
    output logic          l3_done_o,    // the pass writes back or ends a split low half
    output logic          l3_fault_o,
    output lcr_ord_load_t l4_load_o,    // the same in L4

    // RESULT, L4
    output lcr_ld_result_t       ld_result_o,
    output logic           [2:0] ld_result_src_o,
    output sq_idx_t              ld_result_fwd_idx_o,
    output lcr_err_event_t       err_event_o,          // array error on the bytes used
    output logic                 fault_wr_valid_o,
    output lq_idx_t              fault_wr_lq_idx_o,
    output lcr_cause_e           fault_wr_cause_o,
    output xword_t               fault_wr_tval_o,

    // WRITEBACK
    output logic       ld_wakeup_valid_o,        // L1
    output rob_idx_t   ld_wakeup_rob_idx_o,
    output logic       ld_cancel_valid_o,        // L3
    output rob_idx_t   ld_cancel_rob_idx_o,
    output logic       ld_wb_valid_o,            // L3
    output lcr_ld_wb_t ld_wb_o,
    output logic       ld_late_cancel_valid_o,   // L4
    output rob_idx_t   ld_late_cancel_rob_idx_o
);

  `include "lcr_assert.svh"

  // L0
  logic   l0_valid;
  logic   l0_kill;
  l1_op_t l1_d;
  va_t    split_va;

  lcr_ldpipe_front u_front (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .replay_pick_i     (replay_pick_i),
      .ld_issue_valid_i  (ld_issue_valid_i),
      .ld_issue_ready_o  (ld_issue_ready_o),
      .ld_issue_i        (ld_issue_i),
      .lq_rd_idx_o       (lq_rd_idx_o),
      .lq_rd_rob_idx_i   (lq_rd_rob_idx_i),
      .lq_rd_size_i      (lq_rd_size_i),
      .lq_rd_zero_ext_i  (lq_rd_zero_ext_i),
      .lq_rd_sq_tail_i   (lq_rd_sq_tail_i),
      .lq_rd_va_i        (lq_rd_va_i),
      .lq_rd_pa_i        (lq_rd_pa_i),
      .lq_rd_pa_valid_i  (lq_rd_pa_valid_i),
      .lq_rd_split_high_i(lq_rd_split_high_i),
      .rob_head_i        (rob_head_i),
      .split_va_i        (split_va),
      .dc_tag_req_o      (dc_tag_req_o),
      .l0_valid_o        (l0_valid),
      .l1_op_o           (l1_d)
  );

  assign l0_kill = killed(lq_rd_rob_idx_i, flush_valid_i, flush_rob_idx_i, rob_head_i);

  // L0/L1 REGISTER
  logic   l1_valid_q;
  l1_op_t l1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= l0_valid && !l0_kill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l0_valid) begin
      l1_q <= l1_d;
    end
  end

  // L1 TRANSLATION
  logic l1_kill;
  logic l1_access;
  logic l1_translated;
  pa_t  l1_pa;
  logic l1_fence;

  assign l1_kill   = killed(l1_q.op.rob_idx, flush_valid_i, flush_rob_idx_i, rob_head_i);
  assign l1_access = l1_valid_q && !l1_q.poison && !l1_q.line_cross;

  // A replay whose first pass translated reuses that PA and leaves the DTLB port idle. Split halves
  // always translate, because the two halves may lie in different pages.
  pa_t l1_access_pa;

  assign tlb_req_o.valid = l1_access && !l1_q.pa_valid;
  assign tlb_req_o.vaddr = l1_q.op.va;
  assign tlb_req_o.acc = ACC_LOAD;

  assign l1_translated = l1_q.pa_valid ||
      (tlb_rsp_i.hit && !tlb_rsp_i.page_fault && !tlb_rsp_i.access_fault);
  assign l1_pa = l1_q.pa_valid ? l1_q.op.pa : tlb_rsp_i.paddr;
  assign l1_access_pa = (l1_q.op.split && !l1_q.op.split_high) ? {l1_pa[PA_W-1:2], 2'b00} : l1_pa;

  // LQ address write
  // A crossing load that waits for the head records its VA too, because its split replays start from it.
  assign lq_addr_wr_valid_o = (l1_access || (l1_valid_q && !l1_q.poison && l1_q.line_cross)) && !l1_kill;
  assign lq_addr_wr_idx_o = l1_q.op.lq_idx;
  assign lq_addr_wr_va_o = l1_q.load_va;
  assign lq_addr_wr_pa_o = l1_pa;
  assign lq_addr_wr_pa_valid_o = l1_access && l1_translated;

  // Early wakeup
  // Every consumer of the wakeup is younger than the load, so a flush that kills the load kills them too.
  assign ld_wakeup_valid_o = l1_valid_q;
  assign ld_wakeup_rob_idx_o = l1_q.op.rob_idx;

  // Fence block
  assign l1_fence = fence_block_valid_i && l1_q.op.rob_idx != fence_block_rob_i && rob_at_or_younger(
      l1_q.op.rob_idx, fence_block_rob_i, rob_head_i
  );

  // L1/L2 REGISTER
  logic   l2_valid_q;
  l2_op_t l2_q;
  l2_op_t l2_d;

  always_comb begin
    l2_d.op            = l1_q.op;
    l2_d.op.pa         = l1_access_pa;
    l2_d.misaligned    = l1_q.misaligned;
    l2_d.line_cross    = l1_q.line_cross;
    l2_d.load_offset   = l1_q.load_va[2:0];
    l2_d.access_size   = l1_q.access_size;
    l2_d.poison        = l1_q.poison;
    l2_d.fence         = l1_fence;
    l2_d.tlb_hit       = l1_q.pa_valid || tlb_rsp_i.hit;
    l2_d.tlb_miss      = !l1_q.pa_valid && tlb_rsp_i.miss;
    l2_d.tlb_retry     = !l1_q.pa_valid && tlb_rsp_i.retry;
    l2_d.tlb_walk_full = !l1_q.pa_valid && tlb_rsp_i.walk_full;
    l2_d.walk_id       = tlb_rsp_i.walk_id;
    l2_d.page_fault    = !l1_q.pa_valid && tlb_rsp_i.page_fault;
    l2_d.access_fault  = !l1_q.pa_valid && tlb_rsp_i.access_fault;
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_valid_q <= 1'b0;
    end else begin
      l2_valid_q <= l1_valid_q && !l1_kill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l1_valid_q) begin
      l2_q <= l2_d;
    end
  end

  // Copies of the PA for the cache, the SQ search and the CSB search. Each PA bit fans out to some
  // hundred compares in the SQ alone, so every consumer gets its own register, and keep stops synthesis from merging them.
  // The copies and the request fields are zero while L2 is empty, so the top merges them with a vector
  // lane's requests by an OR.
  (* keep *) pa_t l2_cache_pa_q;
  (* keep *) pa_t l2_fwd_pa_q;
  (* keep *) pa_t l2_csb_pa_q;
  lcr_size_e l2_req_size_q;
  lq_idx_t l2_req_lq_idx_q;
  sq_idx_t l2_req_sq_tail_q;
  logic [LINE_BYTES-1:0] l2_req_line_mask_q;

  always_ff @(posedge clk_i) begin
    l2_cache_pa_q <= l1_valid_q ? l2_d.op.pa : '0;
    l2_fwd_pa_q <= l1_valid_q ? l2_d.op.pa : '0;
    l2_csb_pa_q <= l1_valid_q ? l2_d.op.pa : '0;
    l2_req_size_q <= l1_valid_q ? l2_d.access_size : SIZE_B;
    l2_req_lq_idx_q <= l1_valid_q ? l2_d.op.lq_idx : '0;
    l2_req_sq_tail_q <= l1_valid_q ? l1_q.sq_tail : '0;
    l2_req_line_mask_q <= l1_valid_q ? access_line_mask(
        l2_d.op.pa[LINE_OFF_W-1:0], l2_d.access_size
    ) : '0;
  end

  // L2 CHECKS
  logic          l2_kill;
  logic          l2_access;
  logic          pmp_fault;
  lcr_pma_attr_t pma_attr;
  logic          pma_denied;
  logic          io_access;
  logic          io_response;
  logic          io_start;
  verdict_t      l2_early;

  assign l2_kill = killed(l2_q.op.rob_idx, flush_valid_i, flush_rob_idx_i, rob_head_i);
  assign l2_access = l2_valid_q && !l2_q.poison && !l2_q.line_cross && !l2_q.fence &&
      l2_q.tlb_hit && !l2_q.page_fault && !l2_q.access_fault;

  lcr_pmp u_pmp (
      .paddr_i(l2_q.op.pa),
      .size_i (l2_q.access_size),
      .acc_i  (ACC_LOAD),
      .cfg_i  (pmp_cfg_i),
      .fault_o(pmp_fault)
  );

  lcr_pma #(
      .PMA_REGIONS(PMA_REGIONS)
  ) u_pma (
      .paddr_i(l2_q.op.pa),
      .attr_o (pma_attr)
  );

  // I/O regions take no misaligned access.
  assign pma_denied = !pma_attr.hit || !pma_attr.readable || (pma_attr.io && l2_q.misaligned);

  // UNCACHED LOADS
  // An I/O load is handed to the uncached unit in L3 when it is the ROB head and the unit is free. It
  // replays with RP_HEAD until the unit holds its response, and the pass that finds it completes.
  assign io_access = l2_access && pma_attr.io && !pma_denied && !pmp_fault;
  assign io_response = io_done_i && io_lq_idx_i == l2_q.op.lq_idx && io_rob_idx_i == l2_q.op.rob_idx;
  assign io_start = io_access && !io_response && io_take_ok_i && l2_q.op.rob_idx == rob_head_i;

  // CACHE AND FORWARDING REQUESTS
  // PMP does not gate the cache request, because its compares and the sub-bank arbitration
  // behind the request do not fit in one cycle. The registered PMP result stops the miss
  // allocation in L3 instead, so no miss is ever sent for a denied address.
  logic dc_req_q;
  logic pmp_deny_q;

  assign dc_ld_req_o.valid = l2_access && !pma_denied && !pma_attr.io;
  assign dc_ld_req_o.paddr = l2_cache_pa_q;
  assign dc_ld_req_o.size = l2_req_size_q;

  assign fwd_req_o.valid = l2_access;
  assign fwd_req_o.lq_idx = l2_req_lq_idx_q;
  assign fwd_req_o.paddr = l2_fwd_pa_q;
  assign fwd_req_o.size = l2_req_size_q;
  assign fwd_req_o.sq_tail = l2_req_sq_tail_q;
  assign fwd_req_o.line_mask = l2_req_line_mask_q;
  assign csb_fwd_paddr_o = l2_csb_pa_q;

  // Verdict before the cache
  always_comb begin
    l2_early = '0;
    if (l2_q.poison) begin
      l2_early = verdict(LD_DONE, RP_NONE, '0, CAUSE_NONE);
      l2_early.poison = 1'b1;
    end else if (l2_q.line_cross) begin
      l2_early = verdict(LD_REPLAY, RP_HEAD, '0, CAUSE_NONE);
    end else if (l2_q.fence) begin
      l2_early = verdict(LD_REPLAY, RP_FENCE, '0, CAUSE_NONE);
    end else if (l2_q.tlb_retry) begin
      l2_early = verdict(LD_REPLAY, RP_BANK, '0, CAUSE_NONE);
    end else if (l2_q.tlb_walk_full) begin
      l2_early = verdict(LD_REPLAY, RP_WALK_FULL, '0, CAUSE_NONE);
    end else if (l2_q.tlb_miss) begin
      l2_early = verdict(LD_REPLAY, RP_TLB, wake_tag_t'(l2_q.walk_id), CAUSE_NONE);
    end else if (l2_q.page_fault) begin
      l2_early = verdict(LD_FAULT, RP_NONE, '0, CAUSE_LD_PAGE);
    end else if (l2_q.access_fault || pmp_fault || pma_denied) begin
      l2_early = verdict(LD_FAULT, RP_NONE, '0, CAUSE_LD_ACCESS);
    end else if (pma_attr.io && !io_response) begin
      l2_early = verdict(LD_REPLAY, RP_HEAD, '0, CAUSE_NONE);
    end
  end

  // L2/L3 REGISTER
  logic   l3_valid_q;
  l3_op_t l3_q;
  l3_op_t l3_d;

  always_comb begin
    l3_d.op          = l2_q.op;
    l3_d.load_offset = l2_q.load_offset;
    l3_d.early       = l2_early;
    l3_d.tag_busy    = dc_ld_rsp_i.tag_busy;
    l3_d.tag_error   = dc_ld_rsp_i.tag_ce || dc_ld_rsp_i.tag_ue;
    l3_d.hit         = dc_ld_rsp_i.hit;
    l3_d.granted     = dc_ld_rsp_i.granted;
    l3_d.io_start    = io_start;
    l3_d.uncached    = io_access && io_response;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_valid_q <= 1'b0;
      dc_req_q   <= 1'b0;
      pmp_deny_q <= 1'b0;
    end else begin
      l3_valid_q <= l2_valid_q && !l2_kill;
      dc_req_q   <= dc_ld_req_o.valid;
      pmp_deny_q <= dc_ld_req_o.valid && pmp_fault;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l2_valid_q) begin
      l3_q <= l3_d;
    end
  end

  // L3
  logic l3_kill;
  logic l3_live;

  assign l3_kill = killed(l3_q.op.rob_idx, flush_valid_i, flush_rob_idx_i, rob_head_i);
  assign l3_live = l3_valid_q && !l3_kill;

  // L3 DENY
  // A load that the SQ and CSB cover completely never waits for a fill, so its miss is denied too.
  // The answers come from the queues' registers, so the compare runs in L3 in front of the cache.
  logic fwd_covers;

  assign fwd_covers = !sq_fwd_rsp_i.replay &&
      ((sq_fwd_rsp_i.mask | csb_fwd_rsp_i.mask) & l3_q.op.byte_mask) == l3_q.op.byte_mask;
  assign dc_deny_o = pmp_deny_q || (dc_req_q && fwd_covers);

  lcr_ldpipe_result u_result (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .l3_valid_i              (l3_valid_q),
      .l3_live_i               (l3_live),
      .l3_i                    (l3_q),
      .flush_valid_i           (flush_valid_i),
      .flush_rob_idx_i         (flush_rob_idx_i),
      .rob_head_i              (rob_head_i),
      .dc_ld_data_i            (dc_ld_data_i),
      .dc_ld_marked_i          (dc_ld_marked_i),
      .dc_mshr_wait_i          (dc_mshr_wait_i),
      .dc_mshr_id_i            (dc_mshr_id_i),
      .dc_mshr_busy_i          (dc_mshr_busy_i),
      .sq_fwd_rsp_i            (sq_fwd_rsp_i),
      .csb_fwd_rsp_i           (csb_fwd_rsp_i),
      .sq_fwd_data_i           (sq_fwd_data_i),
      .io_data_i               (io_data_i),
      .io_denied_i             (io_denied_i),
      .split_va_o              (split_va),
      .io_take_valid_o         (io_take_valid_o),
      .io_take_lq_idx_o        (io_take_lq_idx_o),
      .io_take_rob_idx_o       (io_take_rob_idx_o),
      .io_take_pa_o            (io_take_pa_o),
      .io_take_size_o          (io_take_size_o),
      .io_release_o            (io_release_o),
      .ld_cancel_valid_o       (ld_cancel_valid_o),
      .ld_cancel_rob_idx_o     (ld_cancel_rob_idx_o),
      .ld_wb_valid_o           (ld_wb_valid_o),
      .ld_wb_o                 (ld_wb_o),
      .l3_done_o               (l3_done_o),
      .l3_fault_o              (l3_fault_o),
      .l4_load_o               (l4_load_o),
      .ld_late_cancel_valid_o  (ld_late_cancel_valid_o),
      .ld_late_cancel_rob_idx_o(ld_late_cancel_rob_idx_o),
      .ld_result_o             (ld_result_o),
      .ld_result_src_o         (ld_result_src_o),
      .ld_result_fwd_idx_o     (ld_result_fwd_idx_o),
      .err_event_o             (err_event_o),
      .fault_wr_valid_o        (fault_wr_valid_o),
      .fault_wr_lq_idx_o       (fault_wr_lq_idx_o),
      .fault_wr_cause_o        (fault_wr_cause_o),
      .fault_wr_tval_o         (fault_wr_tval_o)
  );

  // CORRECTION REPLAY
  // The pick that follows an RP_ECC result of this pipe is that load's own pass, because the result
  // takes the next slot ahead of every other source.
  logic ecc_result_q;
  logic ecc_l1_q;
  logic ecc_l2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_result_q <= 1'b0;
      ecc_l1_q     <= 1'b0;
      ecc_l2_q     <= 1'b0;
    end else begin
      ecc_result_q <= ld_result_o.valid && ld_result_o.outcome == LD_REPLAY && ld_result_o.reason == RP_ECC;
      ecc_l1_q <= l0_valid && !l0_kill && replay_pick_i.valid && ecc_result_q;
      ecc_l2_q <= l1_valid_q && !l1_kill && ecc_l1_q;
    end
  end

  assign dc_ecc_pass_o = l2_valid_q && ecc_l2_q;

  `LCR_ASSERT(a_ecc_pass_own, dc_ecc_pass_o |-> l2_q.op.lq_idx == $past(ld_result_o.lq_idx, 3))

  // ORDERING TAPS
  assign l2_valid_o        = l2_valid_q;
  assign l2_lq_idx_o       = l2_q.op.lq_idx;
  // A pass decided before the cache has no data to check.
  assign l3_load_o.valid   = l3_valid_q && !l3_q.early.decided;
  assign l3_load_o.lq_idx  = l3_q.op.lq_idx;
  assign l3_load_o.rob_idx = l3_q.op.rob_idx;
  assign l3_load_o.pa      = l3_q.op.pa;
  assign l3_load_o.size    = l3_q.op.size;

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^{dc_ld_rsp_i.way, pma_attr.atomic, pma_attr.writable};
`endif

  `LCR_ASSERT_KNOWN(a_tlb_rsp_known, tlb_req_o.valid ? {tlb_rsp_i.hit, tlb_rsp_i.miss} : '0)
  `LCR_ASSERT_KNOWN(a_dc_rsp_known, dc_ld_req_o.valid ? {dc_ld_rsp_i.hit, dc_ld_rsp_i.granted} : '0)
  `LCR_ASSERT_KNOWN(a_sq_rsp_known, l3_valid_q ? {sq_fwd_rsp_i.mask, sq_fwd_rsp_i.replay} : '0)
  `LCR_ASSERT_KNOWN(a_csb_rsp_known, l3_valid_q ? csb_fwd_rsp_i.mask : '0)
  `LCR_ASSERT_KNOWN(a_wb_known, ld_wb_valid_o ? ld_wb_o : '0)
  `LCR_ASSERT_KNOWN(a_outputs_known, {ld_wb_valid_o, ld_cancel_valid_o, ld_wakeup_valid_o,
                                      lq_addr_wr_valid_o, fault_wr_valid_o, ld_result_o.valid,
                                      ld_late_cancel_valid_o})

  // Issue at t, writeback or cancel at the end of t+3
  `LCR_ASSERT(
      a_load_to_use,
      l0_valid && !l0_kill ##1 !l1_kill ##1 !l2_kill ##1 !l3_kill |-> (ld_wb_valid_o || ld_cancel_valid_o) && l3_q.op.lq_idx == $past
      (lq_rd_idx_o, 3))
  `LCR_ASSERT(a_result_age, l3_live |-> $past(l0_valid, 3) && ld_wb_o.rob_idx == $past
                            (lq_rd_rob_idx_i, 3))
  `LCR_ASSERT(a_woken_first, l3_live |-> $past(ld_wakeup_valid_o, 2) && $past
                             (ld_wakeup_rob_idx_o, 2) == ld_cancel_rob_idx_o)
  `LCR_ASSERT(a_result_in_l4, ld_result_o.valid |-> $past(l3_live) && ld_result_o.lq_idx == $past
                              (l3_q.op.lq_idx))

  `LCR_ASSERT(a_cache_after_checks, dc_ld_req_o.valid |-> fwd_req_o.valid)
  `LCR_ASSERT(a_pa_copies, l2_valid_q |-> l2_cache_pa_q == l2_q.op.pa && l2_fwd_pa_q == l2_q.op.pa)
  `LCR_ASSERT(a_denied_faults, pmp_deny_q && l3_live |-> ld_wb_valid_o && ld_wb_o.fault)

  // Partner contracts
  `LCR_ASSERT(
      a_tlb_answer,
      tlb_req_o.valid |-> tlb_rsp_i.hit != (tlb_rsp_i.miss || tlb_rsp_i.retry || tlb_rsp_i.walk_full))
  `LCR_ASSERT(a_dc_grant_hit, dc_ld_req_o.valid && dc_ld_rsp_i.granted |-> dc_ld_rsp_i.hit)
  `LCR_ASSERT(a_dc_hit_state, dc_ld_req_o.valid && dc_ld_rsp_i.hit |-> dc_ld_rsp_i.state != MESI_I)
  `LCR_ASSERT(
      a_sq_fwd_whole,
      l3_valid_q && !sq_fwd_rsp_i.replay && |sq_fwd_rsp_i.mask |-> (sq_fwd_rsp_i.mask & l3_q.op.byte_mask) == l3_q.op.byte_mask)
  `LCR_ASSERT(a_csb_no_replay, !csb_fwd_rsp_i.replay)

  `LCR_COVER(
      c_split_waits_for_head,
      ld_cancel_valid_o && l3_q.early.decided && l3_q.early.reason == RP_HEAD && l3_q.op.rob_idx != rob_head_i)
  `LCR_COVER(c_io_spin,
             ld_cancel_valid_o && l3_q.early.reason == RP_HEAD && l3_q.op.rob_idx == rob_head_i)
  `LCR_COVER(c_flush_l2, l2_valid_q && l2_kill)
  `LCR_COVER(c_flush_l3, l3_valid_q && l3_kill)

endmodule
