// One load pipe, from source select in L0 to writeback in L3.
module lcr_ldpipe
  import lcr_pkg::*;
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
    input  logic            dc_mshr_wait_i,  // L3 miss outcome
    input  miss_wake_t      dc_mshr_id_i,
    input  logic            dc_mshr_busy_i,
    output logic            dc_deny_o,       // L3, the cache request of L2 failed PMP

    // FORWARDING, L2
    output lcr_fwd_req_t fwd_req_o,
    output pa_t          csb_fwd_paddr_o,  // own copy of the address for the CSB
    input  lcr_fwd_rsp_t sq_fwd_rsp_i,
    input  xword_t       sq_fwd_data_i,    // L3, the SQ bytes of the search made in L2
    input  lcr_fwd_rsp_t csb_fwd_rsp_i,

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

    // RESULT, L3
    output lcr_ld_result_t       ld_result_o,
    output logic           [2:0] ld_result_src_o,      // data sources {CSB, SQ, cache}
    output sq_idx_t              ld_result_fwd_idx_o,  // youngest older store of the SQ search
    output logic                 l2_valid_o,           // load in L2, for the ordering check
    output lq_idx_t              l2_lq_idx_o,
    output lcr_err_event_t       err_event_o,          // L3 array error on the bytes used
    output logic                 fault_wr_valid_o,
    output lq_idx_t              fault_wr_lq_idx_o,
    output lcr_cause_e           fault_wr_cause_o,
    output xword_t               fault_wr_tval_o,

    // WRITEBACK
    output logic       ld_wakeup_valid_o,    // L1
    output rob_idx_t   ld_wakeup_rob_idx_o,
    output logic       ld_cancel_valid_o,    // L3
    output rob_idx_t   ld_cancel_rob_idx_o,
    output logic       ld_wb_valid_o,        // L3
    output lcr_ld_wb_t ld_wb_o
);

  `include "lcr_assert.svh"

  localparam int unsigned LOAD_BYTES = XLEN / 8;
  localparam int unsigned WAKE_TAG_W = 6;
  localparam int unsigned BANK_W = $clog2(BANKS);

  typedef logic [LOAD_BYTES-1:0] byte_mask_t;
  typedef logic [WAKE_TAG_W-1:0] wake_tag_t;

  // Result of one pass, or of the checks made before the cache answers
  typedef struct packed {
    logic            decided;
    lcr_ld_outcome_e outcome;
    lcr_replay_e     reason;
    wake_tag_t       wake_tag;
    lcr_cause_e      cause;
    logic            poison;
  } verdict_t;

  typedef struct packed {
    lq_idx_t    lq_idx;
    rob_idx_t   rob_idx;
    lcr_size_e  size;
    logic       zero_ext;
    sq_idx_t    sq_tail;
    va_t        va;
    pa_t        pa;
    logic       pa_valid;
    byte_mask_t byte_mask;
    logic       misaligned;
    logic       line_cross;   // crosses a line and waits to be split at the ROB head
    logic       split;        // one half of a split load
    logic       split_high;   // the high half
    va_t        load_va;      // VA of the load, where va is that of the half
    lcr_size_e  access_size;  // size of the access this pass makes
    logic       poison;
  } l1_op_t;

  typedef struct packed {
    lq_idx_t    lq_idx;
    rob_idx_t   rob_idx;
    lcr_size_e  size;
    logic       zero_ext;
    va_t        va;
    pa_t        pa;
    byte_mask_t byte_mask;
    logic       misaligned;
    logic       line_cross;
    logic       split;
    logic       split_high;
    logic [2:0] load_offset;    // VA[2:0] of the load
    lcr_size_e  access_size;
    logic       poison;
    logic       fence;
    logic       tlb_hit;
    logic       tlb_miss;
    logic       tlb_retry;
    logic       tlb_walk_full;
    walk_id_t   walk_id;
    logic       page_fault;
    logic       access_fault;
  } l2_op_t;

  typedef struct packed {
    byte_mask_t mask;
    xword_t     data;
    logic       poison;
  } fwd_bytes_t;

  typedef struct packed {
    lq_idx_t    lq_idx;
    rob_idx_t   rob_idx;
    lcr_size_e  size;
    logic       zero_ext;
    va_t        va;
    pa_t        pa;
    byte_mask_t byte_mask;
    logic       split;
    logic       split_high;
    logic [2:0] load_offset;
    verdict_t   early;
    byte_mask_t sq_mask;
    logic       sq_poison;
    logic       sq_replay;
    sq_idx_t    sq_wait_idx;
    fwd_bytes_t csb;
    logic       tag_busy;
    logic       tag_error;
    logic       hit;
    logic       granted;
    logic       io_start;     // hand the load to the uncached unit
    logic       uncached;     // completing pass, data from the uncached unit
  } l3_op_t;

  function automatic logic killed(rob_idx_t rob_idx, logic flush_valid, rob_idx_t flush_rob_idx,
                                  rob_idx_t head);
    return flush_valid && rob_at_or_younger(rob_idx, flush_rob_idx, head);
  endfunction

  function automatic verdict_t verdict(lcr_ld_outcome_e outcome, lcr_replay_e reason,
                                       wake_tag_t wake_tag, lcr_cause_e cause);
    verdict_t result;
    result.decided = 1'b1;
    result.outcome = outcome;
    result.reason = reason;
    result.wake_tag = wake_tag;
    result.cause = cause;
    result.poison = outcome == LD_FAULT;
    return result;
  endfunction

  // L0 SOURCE
  logic              l0_valid;
  logic              l0_replay;
  lq_idx_t           l0_lq_idx;
  xword_t            l0_base;
  logic       [11:0] l0_imm;
  logic              l0_base_poison;
  va_t               l0_va;
  byte_mask_t        l0_byte_mask;
  logic              l0_misaligned;
  logic              l0_line_cross;
  logic              l0_kill;

  lcr_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .replay_pick_i   (replay_pick_i),
      .ld_issue_valid_i(ld_issue_valid_i),
      .ld_issue_ready_o(ld_issue_ready_o),
      .ld_issue_i      (ld_issue_i),
      .l0_valid_o      (l0_valid),
      .l0_replay_o     (l0_replay),
      .l0_lq_idx_o     (l0_lq_idx),
      .l0_base_o       (l0_base),
      .l0_imm_o        (l0_imm),
      .l0_base_poison_o(l0_base_poison)
  );

  assign lq_rd_idx_o = l0_lq_idx;

  // Replays take the VA recorded by their first pass.
  lcr_agu u_agu (
      .base_i      (l0_base),
      .imm_i       (l0_imm),
      .use_va_i    (l0_replay),
      .va_i        (lq_rd_va_i),
      .size_i      (lq_rd_size_i),
      .va_o        (l0_va),
      .byte_mask_o (l0_byte_mask),
      .misaligned_o(l0_misaligned),
      .line_cross_o(l0_line_cross)
  );

  assign l0_kill = killed(lq_rd_rob_idx_i, flush_valid_i, flush_rob_idx_i, rob_head_i);

  // SPLIT HALVES
  // A line-crossing load reads its two halves in two passes, low half first. Each half is read as
  // the aligned word or doubleword that holds it, chosen so that PMP sees no byte of another 4-byte
  // grain. The low half keeps the load's page, so only its PA offset changes in L1. The high half
  // comes only from a replay on the same pipe, and takes the next line's VA that the low half left
  // in the split buffer, which keeps the line increment out of L0.
  xword_t                      split_data_q;  // split buffer, written by the low half in L3
  va_t                         split_va_q;
  logic                        l0_split_high;
  logic       [  LINE_OFF_W:0] l0_replay_end;  // last byte of the LQ VA, counted from the line
  logic                        l0_replay_cross;
  logic       [LINE_OFF_W-1:0] l0_offset;
  logic       [  LINE_OFF_W:0] l0_end;  // one past the last byte, counted from the line
  lcr_size_e                   l0_access_size;
  byte_mask_t                  l0_access_mask;
  logic       [     SET_W-1:0] l0_set;

  logic                        l0_split;

  // The LQ reads the address fields of a replay by the registered pick alone, and the high half is
  // told from them, so that neither the issue port's LQ index nor its address add reaches the VA and
  // set selects. Only a crossing load at the ROB head ever has its high half pending.
  assign l0_split = l0_line_cross && lq_rd_rob_idx_i == rob_head_i;
  assign l0_replay_end = {1'b0, lq_rd_va_i[LINE_OFF_W-1:0]} +
      (LINE_OFF_W + 1)'((1 << lq_rd_size_i) - 1);
  assign l0_replay_cross = l0_replay_end[LINE_OFF_W];
  assign l0_split_high = l0_replay && lq_rd_split_high_i;
  assign l0_offset = l0_va[LINE_OFF_W-1:0];
  assign l0_end = {1'b0, l0_offset} + (LINE_OFF_W + 1)'(1 << lq_rd_size_i);

  always_comb begin
    l0_access_size = lq_rd_size_i;
    l0_access_mask = l0_byte_mask;
    if (l0_split) begin
      if (l0_split_high) begin
        l0_access_size = (l0_end <= (LINE_OFF_W + 1)'(LINE_BYTES + 4)) ? SIZE_W : SIZE_D;
      end else begin
        l0_access_size = l0_offset[2] ? SIZE_W : SIZE_D;
      end
      l0_access_mask = (l0_access_size == SIZE_W) ? 8'h0f : 8'hff;
    end
  end

  assign l0_set = l0_split_high ? split_va_q[LINE_OFF_W+:SET_W] : l0_va[LINE_OFF_W+:SET_W];

  // Banks of the access for the drain's forecast. A split half reads one aligned word or doubleword, of bank 0
  // for the high half. Whether the access spills into the next bank is decided last, because it waits for
  // the LQ read of the size and for the split, which compares the LQ's ROB index with the head.
  logic [BANK_W-1:0] l0_first_bank;
  logic              l0_spill;
  logic [ BANKS-1:0] l0_banks;

  always_comb begin
    case (lq_rd_size_i)
      SIZE_B:  l0_spill = 1'b0;
      SIZE_H:  l0_spill = l0_offset[2:0] == 3'd7;
      SIZE_W:  l0_spill = l0_offset[2:0] > 3'd4;
      default: l0_spill = l0_offset[2:0] != 3'd0;
    endcase
  end

  assign l0_first_bank = l0_split_high ? '0 : l0_offset[3+:BANK_W];
  assign l0_banks = (BANKS'(1) << l0_first_bank) |
      ({BANKS{l0_spill && !l0_split && !l0_split_high}} & (BANKS'(1) << (l0_first_bank + BANK_W'(1))));

  // The tag read is not held back by a flush in the same cycle, to keep the flush compare off the RAM enable.
  // A crossing load that waits for the ROB head reads the tags too, so that the LQ read stays off the enable.
  assign dc_tag_req_o.valid = l0_valid && !l0_base_poison;
  assign dc_tag_req_o.set = l0_set;
  assign dc_tag_req_o.banks = l0_banks;

  // L0/L1 REGISTER
  logic   l1_valid_q;
  l1_op_t l1_q;
  l1_op_t l1_d;

  always_comb begin
    l1_d.lq_idx      = l0_lq_idx;
    l1_d.rob_idx     = lq_rd_rob_idx_i;
    l1_d.size        = lq_rd_size_i;
    l1_d.zero_ext    = lq_rd_zero_ext_i;
    l1_d.sq_tail     = lq_rd_sq_tail_i;
    l1_d.va          = l0_split_high ? split_va_q : l0_va;
    l1_d.pa          = lq_rd_pa_i;
    l1_d.pa_valid    = l0_replay && lq_rd_pa_valid_i && !l0_replay_cross;
    l1_d.byte_mask   = l0_access_mask;
    l1_d.misaligned  = l0_misaligned;
    l1_d.line_cross  = l0_line_cross && !l0_split;
    l1_d.split       = l0_split;
    l1_d.split_high  = l0_split_high;
    l1_d.load_va     = l0_va;
    l1_d.access_size = l0_access_size;
    l1_d.poison      = l0_base_poison;
  end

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

  assign l1_kill   = killed(l1_q.rob_idx, flush_valid_i, flush_rob_idx_i, rob_head_i);
  assign l1_access = l1_valid_q && !l1_q.poison && !l1_q.line_cross;

  // A replay whose first pass translated reuses that PA and leaves the DTLB port idle. Split halves
  // always translate, because the two halves may lie in different pages.
  pa_t l1_access_pa;

  assign tlb_req_o.valid = l1_access && !l1_q.pa_valid;
  assign tlb_req_o.vaddr = l1_q.va;
  assign tlb_req_o.acc = ACC_LOAD;

  assign l1_translated = l1_q.pa_valid ||
      (tlb_rsp_i.hit && !tlb_rsp_i.page_fault && !tlb_rsp_i.access_fault);
  assign l1_pa = l1_q.pa_valid ? l1_q.pa : tlb_rsp_i.paddr;
  assign l1_access_pa = (l1_q.split && !l1_q.split_high) ? {l1_pa[PA_W-1:2], 2'b00} : l1_pa;

  // LQ address write
  // A crossing load that waits for the head records its VA too, because its split replays start from it.
  assign lq_addr_wr_valid_o = (l1_access || (l1_valid_q && !l1_q.poison && l1_q.line_cross)) && !l1_kill;
  assign lq_addr_wr_idx_o = l1_q.lq_idx;
  assign lq_addr_wr_va_o = l1_q.load_va;
  assign lq_addr_wr_pa_o = l1_pa;
  assign lq_addr_wr_pa_valid_o = l1_access && l1_translated;

  // Early wakeup
  // Every consumer of the wakeup is younger than the load, so a flush that kills the load kills them too.
  assign ld_wakeup_valid_o = l1_valid_q;
  assign ld_wakeup_rob_idx_o = l1_q.rob_idx;

  // Fence block
  assign l1_fence = fence_block_valid_i && l1_q.rob_idx != fence_block_rob_i && rob_at_or_younger(
      l1_q.rob_idx, fence_block_rob_i, rob_head_i
  );

  // L1/L2 REGISTER
  logic   l2_valid_q;
  l2_op_t l2_q;
  l2_op_t l2_d;

  always_comb begin
    l2_d.lq_idx        = l1_q.lq_idx;
    l2_d.rob_idx       = l1_q.rob_idx;
    l2_d.size          = l1_q.size;
    l2_d.zero_ext      = l1_q.zero_ext;
    l2_d.va            = l1_q.va;
    l2_d.pa            = l1_access_pa;
    l2_d.byte_mask     = l1_q.byte_mask;
    l2_d.misaligned    = l1_q.misaligned;
    l2_d.line_cross    = l1_q.line_cross;
    l2_d.split         = l1_q.split;
    l2_d.split_high    = l1_q.split_high;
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
    l2_cache_pa_q <= l1_valid_q ? l2_d.pa : '0;
    l2_fwd_pa_q <= l1_valid_q ? l2_d.pa : '0;
    l2_csb_pa_q <= l1_valid_q ? l2_d.pa : '0;
    l2_req_size_q <= l1_valid_q ? l2_d.access_size : SIZE_B;
    l2_req_lq_idx_q <= l1_valid_q ? l2_d.lq_idx : '0;
    l2_req_sq_tail_q <= l1_valid_q ? l1_q.sq_tail : '0;
    l2_req_line_mask_q <= l1_valid_q ? access_line_mask(
        l2_d.pa[LINE_OFF_W-1:0], l2_d.access_size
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

  assign l2_kill = killed(l2_q.rob_idx, flush_valid_i, flush_rob_idx_i, rob_head_i);
  assign l2_access = l2_valid_q && !l2_q.poison && !l2_q.line_cross && !l2_q.fence &&
      l2_q.tlb_hit && !l2_q.page_fault && !l2_q.access_fault;

  lcr_pmp u_pmp (
      .paddr_i(l2_q.pa),
      .size_i (l2_q.access_size),
      .acc_i  (ACC_LOAD),
      .cfg_i  (pmp_cfg_i),
      .fault_o(pmp_fault)
  );

  lcr_pma #(
      .PMA_REGIONS(PMA_REGIONS)
  ) u_pma (
      .paddr_i(l2_q.pa),
      .attr_o (pma_attr)
  );

  // I/O regions take no misaligned access.
  assign pma_denied = !pma_attr.hit || !pma_attr.readable || (pma_attr.io && l2_q.misaligned);

  // UNCACHED LOADS
  // An I/O load is handed to the uncached unit in L3 when it is the ROB head and the unit is free. It
  // replays with RP_HEAD until the unit holds its response, and the pass that finds it completes.
  assign io_access = l2_access && pma_attr.io && !pma_denied && !pmp_fault;
  assign io_response = io_done_i && io_lq_idx_i == l2_q.lq_idx && io_rob_idx_i == l2_q.rob_idx;
  assign io_start = io_access && !io_response && io_take_ok_i && l2_q.rob_idx == rob_head_i;

  // CACHE AND FORWARDING REQUESTS
  // PMP does not gate the cache request, because its compares and the sub-bank arbitration
  // behind the request do not fit in one cycle. The registered PMP result stops the miss
  // allocation in L3 instead, so no miss is ever sent for a denied address. A load that the SQ
  // and CSB cover completely is denied as well, because it never waits for a fill.
  logic dc_deny_q;
  logic fwd_covers;
  logic pmp_deny_q;

  assign fwd_covers = !sq_fwd_rsp_i.replay &&
      ((sq_fwd_rsp_i.mask | csb_fwd_rsp_i.mask) & l2_q.byte_mask) == l2_q.byte_mask;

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
    l3_d.lq_idx      = l2_q.lq_idx;
    l3_d.rob_idx     = l2_q.rob_idx;
    l3_d.size        = l2_q.size;
    l3_d.zero_ext    = l2_q.zero_ext;
    l3_d.va          = l2_q.va;
    l3_d.pa          = l2_q.pa;
    l3_d.byte_mask   = l2_q.byte_mask;
    l3_d.split       = l2_q.split;
    l3_d.split_high  = l2_q.split_high;
    l3_d.load_offset = l2_q.load_offset;
    l3_d.early       = l2_early;
    l3_d.sq_mask     = sq_fwd_rsp_i.mask;
    l3_d.sq_poison   = sq_fwd_rsp_i.poison;
    l3_d.sq_replay   = sq_fwd_rsp_i.replay;
    l3_d.sq_wait_idx = sq_fwd_rsp_i.wait_idx;
    l3_d.csb.mask    = csb_fwd_rsp_i.mask;
    l3_d.csb.data    = csb_fwd_rsp_i.data;
    l3_d.csb.poison  = csb_fwd_rsp_i.poison;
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
      dc_deny_q  <= 1'b0;
      pmp_deny_q <= 1'b0;
    end else begin
      l3_valid_q <= l2_valid_q && !l2_kill;
      dc_deny_q  <= dc_ld_req_o.valid && (pmp_fault || fwd_covers);
      pmp_deny_q <= dc_ld_req_o.valid && pmp_fault;
    end
  end

  assign dc_deny_o = dc_deny_q;

  always_ff @(posedge clk_i) begin
    if (l2_valid_q) begin
      l3_q <= l3_d;
    end
  end

  // L3 MERGE
  logic       l3_kill;
  logic       l3_live;
  fwd_bytes_t sq_view;
  byte_mask_t sq_bytes;
  byte_mask_t csb_bytes;
  byte_mask_t cache_bytes;
  logic       need_cache;
  xword_t     merged;
  xword_t     value;
  xword_t     extended;
  logic       fwd_poison;
  verdict_t   pass_verdict;
  verdict_t   l3_verdict;

  assign l3_kill = killed(l3_q.rob_idx, flush_valid_i, flush_rob_idx_i, rob_head_i);
  assign l3_live = l3_valid_q && !l3_kill;

  // The uncached response enters as SQ bytes that cover the load, which keeps it off the RAM path.
  always_comb begin
    sq_view.mask   = l3_q.sq_mask;
    sq_view.data   = sq_fwd_data_i;
    sq_view.poison = l3_q.sq_poison;
    if (l3_q.uncached) begin
      sq_view.mask   = '1;
      sq_view.data   = io_denied_i ? '0 : io_data_i;
      sq_view.poison = 1'b0;
    end
  end

  assign sq_bytes = sq_view.mask & l3_q.byte_mask;
  assign csb_bytes = l3_q.csb.mask & ~sq_view.mask & l3_q.byte_mask;
  assign cache_bytes = l3_q.byte_mask & ~(sq_view.mask | l3_q.csb.mask);
  assign need_cache = |cache_bytes;
  assign fwd_poison = (|sq_bytes && sq_view.poison) || (|csb_bytes && l3_q.csb.poison);

  // Cache bytes, CSB bytes over them, SQ bytes over those
  always_comb begin
    for (int unsigned index = 0; index < LOAD_BYTES; index++) begin
      if (sq_view.mask[index]) begin
        merged[8*index+:8] = sq_view.data[8*index+:8];
      end else if (l3_q.csb.mask[index]) begin
        merged[8*index+:8] = l3_q.csb.data[8*index+:8];
      end else begin
        merged[8*index+:8] = dc_ld_data_i.data[8*index+:8];
      end
    end
  end

  // Sign or zero extension
  // The L3 fields are not reset, so the size is decoded only while the stage holds a load. The valid
  // bit joins the flops on the select side and not the data.
  always_comb begin
    extended = value;
    if (l3_valid_q) begin
      unique case (l3_q.size)
        SIZE_B: extended = {{(XLEN - 8) {!l3_q.zero_ext && value[7]}}, value[7:0]};
        SIZE_H: extended = {{(XLEN - 16) {!l3_q.zero_ext && value[15]}}, value[15:0]};
        SIZE_W: extended = {{(XLEN - 32) {!l3_q.zero_ext && value[31]}}, value[31:0]};
        SIZE_D: extended = value;
      endcase
    end
  end

  // L3 OUTCOME
  // A correctable data error replays at once. The cache keeps the corrected words for that pass,
  // so a stuck bit cannot hold the load. A tag error replays while the cache repairs the row.
  always_comb begin
    pass_verdict = verdict(LD_DONE, RP_NONE, '0, CAUSE_NONE);
    pass_verdict.poison = fwd_poison;
    if (l3_q.early.decided) begin
      pass_verdict = l3_q.early;
    end else if (l3_q.uncached) begin
      if (io_denied_i) begin
        pass_verdict = verdict(LD_FAULT, RP_NONE, '0, CAUSE_LD_ACCESS);
      end
    end else if (l3_q.sq_replay) begin
      pass_verdict = verdict(LD_REPLAY, RP_STORE, wake_tag_t'(l3_q.sq_wait_idx), CAUSE_NONE);
    end else if (need_cache) begin
      if (l3_q.tag_busy) begin
        pass_verdict = verdict(LD_REPLAY, RP_TAG, '0, CAUSE_NONE);
      end else if (l3_q.tag_error) begin
        pass_verdict = verdict(LD_REPLAY, RP_TAG, '0, CAUSE_NONE);
      end else if (!l3_q.hit && dc_mshr_busy_i) begin
        pass_verdict = verdict(LD_REPLAY, RP_TAG, '0, CAUSE_NONE);
      end else if (!l3_q.hit && dc_mshr_wait_i) begin
        pass_verdict = verdict(LD_REPLAY, RP_MSHR, wake_tag_t'(dc_mshr_id_i), CAUSE_NONE);
      end else if (!l3_q.hit) begin
        pass_verdict = verdict(LD_REPLAY, RP_MSHR_FULL, '0, CAUSE_NONE);
      end else if (!l3_q.granted) begin
        pass_verdict = verdict(LD_REPLAY, RP_BANK, '0, CAUSE_NONE);
      end else if (dc_ld_data_i.ue) begin
        pass_verdict = verdict(LD_FAULT, RP_NONE, '0, CAUSE_HW_ERROR);
      end else if (dc_ld_data_i.ce) begin
        pass_verdict = verdict(LD_REPLAY, RP_ECC, '0, CAUSE_NONE);
      end
    end

    // Poisoned store bytes are taken like an uncorrectable word, so a poisoned value never commits
    // without its exception.
    if (!l3_q.early.decided && pass_verdict.outcome == LD_DONE && fwd_poison) begin
      pass_verdict = verdict(LD_FAULT, RP_NONE, '0, CAUSE_HW_ERROR);
    end
  end

  // SPLIT LOADS
  // The low half parks its bytes in the pipe's split buffer and replays at once for the high half,
  // which runs on the same pipe and merges them. Only the ROB head splits, so one buffer a pipe is
  // enough. A poisoned half has already faulted, so the buffer holds clean bytes only.
  logic split_low_done;
  xword_t low_shifted;
  xword_t high_shifted;
  logic [3:0] low_count;

  assign split_low_done = l3_q.split && !l3_q.split_high && !l3_q.early.decided &&
      pass_verdict.outcome == LD_DONE;

  always_ff @(posedge clk_i) begin
    if (l3_live && split_low_done) begin
      split_data_q <= merged;
      split_va_q   <= next_line_va(l3_q.va[VA_W-1:LINE_OFF_W]);
    end
  end

  assign low_shifted = split_data_q >> {l3_q.load_offset[1:0], 3'b000};
  assign high_shifted = merged << {low_count, 3'b000};
  assign low_count = 4'd8 - 4'(l3_q.load_offset);

  always_comb begin
    value = merged;
    if (l3_q.split_high) begin
      for (int unsigned index = 0; index < LOAD_BYTES; index++) begin
        value[8*index+:8] = (4'(index) < low_count) ? low_shifted[8*index+:8] : high_shifted[8*index+:8];
      end
    end
  end

  always_comb begin
    l3_verdict = pass_verdict;
    if (split_low_done) begin
      l3_verdict = verdict(LD_REPLAY, RP_SPLIT, '0, CAUSE_NONE);
    end
  end

  // RESULTS
  always_comb begin
    ld_result_o          = '0;
    ld_result_o.valid    = l3_live;
    ld_result_o.lq_idx   = l3_q.lq_idx;
    ld_result_o.outcome  = l3_verdict.outcome;
    ld_result_o.reason   = l3_verdict.reason;
    ld_result_o.wake_tag = l3_verdict.wake_tag;
    ld_result_o.cause    = l3_verdict.cause;
    ld_result_o.poison   = l3_verdict.poison;
  end

  assign ld_result_src_o = {|csb_bytes, |sq_bytes && !l3_q.uncached, need_cache};
  assign ld_result_fwd_idx_o = l3_q.sq_wait_idx;

  // ORDERING TAP
  assign l2_valid_o = l2_valid_q;
  assign l2_lq_idx_o = l2_q.lq_idx;

  // ERROR EVENT
  always_comb begin
    err_event_o = '0;
    err_event_o.valid         = l3_live && !l3_q.early.decided && !l3_q.sq_replay && need_cache &&
        !l3_q.tag_busy && l3_q.hit && l3_q.granted && (dc_ld_data_i.ce || dc_ld_data_i.ue);
    err_event_o.uncorrectable = dc_ld_data_i.ue;
    err_event_o.source = ERR_SRC_LOAD;
    err_event_o.syndrome = dc_ld_data_i.syndrome;
    // The log records the 8-byte word in error, the second one of a load that spans two.
    err_event_o.paddr = {
      l3_q.pa[PA_W-1:LINE_OFF_W], l3_q.pa[LINE_OFF_W-1:3] + 3'(dc_ld_data_i.error_word), 3'b000
    };
  end

  // UNCACHED TAKE AND RELEASE
  assign io_take_valid_o = l3_live && l3_q.io_start;
  assign io_take_lq_idx_o = l3_q.lq_idx;
  assign io_take_rob_idx_o = l3_q.rob_idx;
  assign io_take_pa_o = l3_q.pa;
  assign io_take_size_o = l3_q.size;
  assign io_release_o = l3_live && l3_q.uncached;

  assign fault_wr_valid_o = l3_live && l3_verdict.outcome == LD_FAULT;
  assign fault_wr_lq_idx_o = l3_q.lq_idx;
  assign fault_wr_cause_o = l3_verdict.cause;
  assign fault_wr_tval_o = l3_q.va;

  assign ld_cancel_valid_o = l3_live && l3_verdict.outcome == LD_REPLAY;
  assign ld_cancel_rob_idx_o = l3_q.rob_idx;

  // Ops settled before L3 read no data, so their value is forced to zero.
  assign ld_wb_valid_o = l3_live && l3_verdict.outcome != LD_REPLAY;
  assign ld_wb_o.rob_idx = l3_q.rob_idx;
  assign ld_wb_o.lq_idx = l3_q.lq_idx;
  assign ld_wb_o.data = l3_q.early.decided ? '0 : extended;
  assign ld_wb_o.poison = l3_verdict.poison;
  assign ld_wb_o.fault = l3_verdict.outcome == LD_FAULT;

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^{dc_ld_rsp_i.way, csb_fwd_rsp_i.wait_idx, sq_fwd_rsp_i.data,
                           pma_attr.atomic, pma_attr.writable, l3_verdict.decided};
`endif

  `LCR_ASSERT_KNOWN(a_l0_valid_known, l0_valid)
  `LCR_ASSERT_KNOWN(a_lq_read_known, l0_valid ? {lq_rd_rob_idx_i, lq_rd_size_i} : '0)
  `LCR_ASSERT_KNOWN(a_lq_va_known, l0_valid && l0_replay ? lq_rd_va_i : '0)
  `LCR_ASSERT_KNOWN(a_tlb_rsp_known, tlb_req_o.valid ? {tlb_rsp_i.hit, tlb_rsp_i.miss} : '0)
  `LCR_ASSERT_KNOWN(a_dc_rsp_known, dc_ld_req_o.valid ? {dc_ld_rsp_i.hit, dc_ld_rsp_i.granted} : '0)
  `LCR_ASSERT_KNOWN(a_sq_rsp_known, fwd_req_o.valid ? {sq_fwd_rsp_i.mask, sq_fwd_rsp_i.replay} : '0)
  `LCR_ASSERT_KNOWN(a_csb_rsp_known, fwd_req_o.valid ? csb_fwd_rsp_i.mask : '0)
  `LCR_ASSERT_KNOWN(a_wb_known, ld_wb_valid_o ? ld_wb_o : '0)
  `LCR_ASSERT_KNOWN(a_outputs_known, {ld_wb_valid_o, ld_cancel_valid_o, ld_wakeup_valid_o,
                                      lq_addr_wr_valid_o, fault_wr_valid_o, ld_result_o.valid})

  // Issue at t, writeback or cancel at the end of t+3
  `LCR_ASSERT(
      a_load_to_use,
      l0_valid && !l0_kill ##1 !l1_kill ##1 !l2_kill ##1 !l3_kill |-> (ld_wb_valid_o || ld_cancel_valid_o) && ld_result_o.lq_idx == $past
      (l0_lq_idx, 3))
  `LCR_ASSERT(a_result_age, ld_result_o.valid |-> $past(l0_valid, 3) && ld_wb_o.rob_idx == $past
                            (lq_rd_rob_idx_i, 3))
  `LCR_ASSERT(a_woken_first, ld_result_o.valid |-> $past(ld_wakeup_valid_o, 2) && $past
                             (ld_wakeup_rob_idx_o, 2) == ld_cancel_rob_idx_o)

  `LCR_ASSERT(a_result_matches, ld_result_o.valid == (ld_wb_valid_o || ld_cancel_valid_o))
  `LCR_ASSERT(a_wb_or_cancel, !(ld_wb_valid_o && ld_cancel_valid_o))
  `LCR_ASSERT(a_fault_is_wb, fault_wr_valid_o |-> ld_wb_valid_o && ld_wb_o.fault && ld_wb_o.poison)
  `LCR_ASSERT(a_fault_cause, fault_wr_valid_o |-> fault_wr_cause_o != CAUSE_NONE)
  `LCR_ASSERT(a_replay_reason, ld_cancel_valid_o |-> ld_result_o.reason != RP_NONE)
  `LCR_ASSERT(a_cache_after_checks, dc_ld_req_o.valid |-> fwd_req_o.valid)
  `LCR_ASSERT(a_high_half_at_head,
              l0_split_high |-> l0_replay_cross && lq_rd_rob_idx_i == rob_head_i && l0_split)
  `LCR_ASSERT(a_pa_copies, l2_valid_q |-> l2_cache_pa_q == l2_q.pa && l2_fwd_pa_q == l2_q.pa)
  `LCR_ASSERT(a_denied_faults, pmp_deny_q && l3_live |-> fault_wr_valid_o)

  // Partner contracts
  `LCR_ASSERT(
      a_tlb_answer,
      tlb_req_o.valid |-> tlb_rsp_i.hit != (tlb_rsp_i.miss || tlb_rsp_i.retry || tlb_rsp_i.walk_full))
  `LCR_ASSERT(a_dc_grant_hit, dc_ld_req_o.valid && dc_ld_rsp_i.granted |-> dc_ld_rsp_i.hit)
  `LCR_ASSERT(a_dc_hit_state, dc_ld_req_o.valid && dc_ld_rsp_i.hit |-> dc_ld_rsp_i.state != MESI_I)
  `LCR_ASSERT(a_dc_miss_kind, l3_valid_q |-> !(dc_mshr_wait_i && dc_mshr_busy_i))
  `LCR_ASSERT(
      a_sq_fwd_whole,
      fwd_req_o.valid && !sq_fwd_rsp_i.replay && |sq_fwd_rsp_i.mask |-> (sq_fwd_rsp_i.mask & l2_q.byte_mask) == l2_q.byte_mask)
  `LCR_ASSERT(a_csb_no_replay, fwd_req_o.valid |-> !csb_fwd_rsp_i.replay)

  `LCR_COVER(c_replay_ecc, ld_cancel_valid_o && ld_result_o.reason == RP_ECC)
  `LCR_COVER(c_replay_tag_error,
             ld_cancel_valid_o && ld_result_o.reason == RP_TAG && l3_q.tag_error)

  // Uncached loads
  `LCR_ASSERT(a_take_replays,
              io_take_valid_o |-> ld_cancel_valid_o && ld_result_o.reason == RP_HEAD)
  `LCR_ASSERT(a_release_writes_back, io_release_o |-> ld_wb_valid_o && !need_cache)

  `LCR_COVER(c_replay_pass, l0_valid && l0_replay)
  `LCR_COVER(c_poisoned_base,
             ld_wb_valid_o && l3_q.early.decided && ld_wb_o.poison && !ld_wb_o.fault)
  `LCR_COVER(c_split_low, ld_cancel_valid_o && ld_result_o.reason == RP_SPLIT)
  `LCR_COVER(c_split_done, ld_wb_valid_o && l3_q.split_high && !ld_wb_o.fault)
  `LCR_COVER(c_split_high_fault, fault_wr_valid_o && l3_q.split_high)
  `LCR_COVER(
      c_split_waits_for_head,
      ld_cancel_valid_o && l3_q.early.decided && ld_result_o.reason == RP_HEAD && l3_q.rob_idx != rob_head_i)
  `LCR_COVER(c_page_fault, fault_wr_valid_o && fault_wr_cause_o == CAUSE_LD_PAGE)
  `LCR_COVER(c_access_fault, fault_wr_valid_o && fault_wr_cause_o == CAUSE_LD_ACCESS)
  `LCR_COVER(c_full_forward, ld_wb_valid_o && !need_cache && |sq_bytes)
  `LCR_COVER(c_three_sources, ld_wb_valid_o && need_cache && |sq_bytes && |csb_bytes)
  `LCR_COVER(c_replay_tlb, ld_cancel_valid_o && ld_result_o.reason == RP_TLB)
  `LCR_COVER(c_replay_store, ld_cancel_valid_o && ld_result_o.reason == RP_STORE)
  `LCR_COVER(c_replay_bank, ld_cancel_valid_o && ld_result_o.reason == RP_BANK)
  `LCR_COVER(c_replay_fence, ld_cancel_valid_o && ld_result_o.reason == RP_FENCE)
  `LCR_COVER(c_replay_head, ld_cancel_valid_o && ld_result_o.reason == RP_HEAD)
  `LCR_COVER(c_uncached_take, io_take_valid_o)
  `LCR_COVER(c_uncached_done, io_release_o && !ld_wb_o.fault)
  `LCR_COVER(c_uncached_denied, io_release_o && ld_wb_o.fault)
  `LCR_COVER(c_io_spin,
             ld_cancel_valid_o && ld_result_o.reason == RP_HEAD && l3_q.rob_idx == rob_head_i)
  `LCR_COVER(c_flush_l2, l2_valid_q && l2_kill)
  `LCR_COVER(c_flush_l3, l3_valid_q && l3_kill)

endmodule
