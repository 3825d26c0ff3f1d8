// Store-address pipe, from address add in S0 to the stage register S3.
module lcr_stpipe
  import lcr_pkg::*;
#(
    parameter lcr_pma_region_t [PMA_NUM-1:0] PMA_REGIONS = PMA_REGIONS_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // ISSUE
    input  logic           sta_issue_valid_i,
    output logic           sta_issue_ready_o,
    input  lcr_sta_issue_t sta_issue_i,

    // SQ READ, S0
    output sq_idx_t   sq_rd_idx_o,
    input  rob_idx_t  sq_rd_rob_idx_i,
    input  lcr_op_e   sq_rd_op_i,
    input  lcr_size_e sq_rd_size_i,

    // DTLB, S1
    output lcr_tlb_req_t tlb_req_o,
    input  lcr_tlb_rsp_t tlb_rsp_i,

    // CHECKS, S2
    input lcr_pmp_cfg_t pmp_cfg_i,

    // SQ ADDRESS WRITE, S2
    output logic       sq_addr_wr_valid_o,
    output sq_idx_t    sq_addr_wr_idx_o,
    output va_t        sq_addr_wr_va_o,
    output pa_t        sq_addr_wr_pa_o,
    output lcr_size_e  sq_addr_wr_size_o,
    output lcr_cause_e sq_addr_wr_cause_o,   // CAUSE_NONE when the address is good
    output logic       sq_addr_wr_io_o,
    output logic       sq_addr_wr_poison_o,  // base was poisoned, address unknown for good
    output logic       sq_addr_wr_split_o,   // low half of a line-crossing store
    output logic       sq_addr_wr_high_o,    // high half of a line-crossing store

    // FAULT WRITE, S2
    output logic       fault_wr_valid_o,
    output sq_idx_t    fault_wr_sq_idx_o,
    output lcr_cause_e fault_wr_cause_o,
    output xword_t     fault_wr_tval_o,

    // ORDERING SEARCH, S2
    output lcr_ord_search_t ord_search_o,

    // S3
    output logic     s3_valid_o,
    output sq_idx_t  s3_sq_idx_o,
    output rob_idx_t s3_rob_idx_o,

    // FLUSH
    input logic     flush_valid_i,
    input rob_idx_t flush_rob_idx_i,
    input rob_idx_t rob_head_i
);

  `include "lcr_assert.svh"

  typedef struct packed {
    sq_idx_t               sq_idx;
    rob_idx_t              rob_idx;
    logic                  lr;          // faults as a load
    logic                  atomic;      // LR, SC or AMO
    lcr_size_e             size;
    va_t                   va;
    logic                  misaligned;
    logic                  bad_align;   // any misaligned atomic
    logic                  line_cross;  // split store, low half first
    logic                  split_high;  // this pass is the high half
    logic [LINE_OFF_W-1:0] offset;      // line offset of the store's first byte
    logic                  poison;
  } s1_op_t;

  typedef struct packed {
    s1_op_t op;
    logic   tlb_wait;  // miss, lost allocation or walks full: look up again
    pa_t    pa;
    logic   page_fault;
    logic   access_fault;
  } s2_op_t;

  typedef struct packed {
    sq_idx_t  sq_idx;
    rob_idx_t rob_idx;
  } s3_op_t;

  function automatic logic killed(rob_idx_t rob_idx, logic flush_valid, rob_idx_t flush_rob_idx,
                                  rob_idx_t head);
    return flush_valid && rob_at_or_younger(rob_idx, flush_rob_idx, head);
  endfunction

  function automatic lcr_cause_e fault_kind(logic lr, lcr_cause_e load_cause,
                                            lcr_cause_e store_cause);
    return lr ? load_cause : store_cause;
  endfunction

  logic   running_q;
  logic   s1_valid_q;
  s1_op_t s1_q;
  logic   s2_valid_q;
  s2_op_t s2_q;
  logic   s3_valid_q;
  s3_op_t s3_q;

  // S0 ISSUE
  // A store that missed the DTLB goes round S1 and S2 again, and new issue waits meanwhile.
  logic   s0_fire;
  logic   s0_kill;
  va_t    s0_va;
  logic [7:0] s0_byte_mask;
  logic   s0_misaligned;
  logic   s0_line_cross;
  logic   s0_atomic;
  s1_op_t s0_op;
  logic   recirculate;
  logic   split_next;
  s1_op_t high_op;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ISSUE REGISTER
  // The issue port feeds a register, so the address add starts from flops. A store held there while
  // S0 is blocked is dropped if a flush kills it.
  logic           issue_valid_q;
  lcr_sta_issue_t issue_q;
  logic           s0_blocked;
  logic           issue_take;

  assign s0_blocked = s2_valid_q && (s2_q.tlb_wait || (s2_q.op.line_cross && !s2_q.op.split_high));
  assign sta_issue_ready_o = running_q && !(issue_valid_q && s0_blocked);
  assign issue_take = sta_issue_valid_i && sta_issue_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else if (issue_take) begin
      issue_valid_q <= 1'b1;
    end else if (!s0_blocked || s0_kill) begin
      issue_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_take) begin
      issue_q <= sta_issue_i;
    end
  end

  assign s0_fire = issue_valid_q && !s0_blocked;

  assign sq_rd_idx_o = issue_q.sq_idx;

  lcr_agu u_agu (
      .base_i      (issue_q.base),
      .imm_i       (issue_q.imm),
      .use_va_i    (1'b0),
      .va_i        ('0),
      .size_i      (sq_rd_size_i),
      .va_o        (s0_va),
      .byte_mask_o (s0_byte_mask),
      .misaligned_o(s0_misaligned),
      .line_cross_o(s0_line_cross)
  );

  assign s0_kill   = killed(sq_rd_rob_idx_i, flush_valid_i, flush_rob_idx_i, rob_head_i);
  assign s0_atomic = sq_rd_op_i inside {OP_LR, OP_SC, OP_AMO};

  always_comb begin
    s0_op.sq_idx     = issue_q.sq_idx;
    s0_op.rob_idx    = sq_rd_rob_idx_i;
    s0_op.lr         = sq_rd_op_i == OP_LR;
    s0_op.atomic     = s0_atomic;
    s0_op.size       = sq_rd_size_i;
    s0_op.va         = s0_va;
    s0_op.misaligned = s0_misaligned;
    s0_op.bad_align  = s0_atomic && s0_misaligned;
    s0_op.line_cross = s0_line_cross && !s0_atomic;
    s0_op.split_high = 1'b0;
    s0_op.offset     = s0_va[LINE_OFF_W-1:0];
    s0_op.poison     = issue_q.base_poison;
  end

  // S0/S1 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= recirculate || split_next || (s0_fire && !s0_kill);
    end
  end

  always_ff @(posedge clk_i) begin
    if (recirculate || split_next || s0_fire) begin
      s1_q <= recirculate ? s2_q.op : (split_next ? high_op : s0_op);
    end
  end

  // S1 TRANSLATION
  logic   s1_kill;
  s2_op_t s2_d;

  assign s1_kill = killed(s1_q.rob_idx, flush_valid_i, flush_rob_idx_i, rob_head_i);

  assign tlb_req_o.valid = s1_valid_q && !s1_q.poison && !s1_q.bad_align;
  assign tlb_req_o.vaddr = s1_q.va;
  assign tlb_req_o.acc = s1_q.lr ? ACC_LOAD : (s1_q.atomic ? ACC_AMO : ACC_STORE);

  always_comb begin
    s2_d.op           = s1_q;
    s2_d.tlb_wait     = tlb_req_o.valid && !tlb_rsp_i.hit;
    s2_d.pa           = tlb_rsp_i.paddr;
    s2_d.page_fault   = tlb_req_o.valid && tlb_rsp_i.hit && tlb_rsp_i.page_fault;
    s2_d.access_fault = tlb_req_o.valid && tlb_rsp_i.hit && tlb_rsp_i.access_fault;
  end

  // S1/S2 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !s1_kill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q <= s2_d;
    end
  end

  // S2 CHECKS
  logic          s2_kill;
  logic          s2_done;
  logic          pmp_fault;
  lcr_acc_e      s2_acc;
  lcr_pma_attr_t pma_attr;
  logic          pma_denied;
  lcr_cause_e    s2_cause;

  assign s2_kill = killed(s2_q.op.rob_idx, flush_valid_i, flush_rob_idx_i, rob_head_i);
  assign s2_done = s2_valid_q && !s2_kill && !s2_q.tlb_wait;
  assign recirculate = s2_valid_q && !s2_kill && s2_q.tlb_wait;

  assign s2_acc = s2_q.op.lr ? ACC_LOAD : (s2_q.op.atomic ? ACC_AMO : ACC_STORE);

  // SPLIT HALVES
  // A line-crossing store goes round S1 and S2 twice, low half first. PMP checks the aligned word or
  // doubleword that holds each half, which covers no 4-byte grain outside it. The high half goes
  // round only when the low half has no fault.
  logic [LINE_OFF_W:0] s2_end;  // one past the last byte, counted from the low half's line
  pa_t s2_check_pa;
  lcr_size_e s2_check_size;

  assign s2_end = {1'b0, s2_q.op.offset} + (LINE_OFF_W + 1)'(1 << s2_q.op.size);

  always_comb begin
    s2_check_pa   = s2_q.pa;
    s2_check_size = s2_q.op.size;
    if (s2_q.op.line_cross && s2_q.op.split_high) begin
      s2_check_size = (s2_end <= (LINE_OFF_W + 1)'(LINE_BYTES + 4)) ? SIZE_W : SIZE_D;
    end else if (s2_q.op.line_cross) begin
      s2_check_pa   = {s2_q.pa[PA_W-1:2], 2'b00};
      s2_check_size = s2_q.op.offset[2] ? SIZE_W : SIZE_D;
    end
  end

  always_comb begin
    high_op            = s2_q.op;
    high_op.split_high = 1'b1;
    high_op.va         = next_line_va(s2_q.op.va[VA_W-1:LINE_OFF_W]);
  end

  lcr_pmp u_pmp (
      .paddr_i(s2_check_pa),
      .size_i (s2_check_size),
      .acc_i  (s2_acc),
      .cfg_i  (pmp_cfg_i),
      .fault_o(pmp_fault)
  );

  lcr_pma #(
      .PMA_REGIONS(PMA_REGIONS)
  ) u_pma (
      .paddr_i(s2_q.pa),
      .attr_o (pma_attr)
  );

  // Atomics and misaligned accesses are refused by I/O regions.
  always_comb begin
    pma_denied = !pma_attr.hit || (pma_attr.io && s2_q.op.misaligned);
    case (s2_acc)
      ACC_LOAD:  pma_denied = pma_denied || !pma_attr.readable;
      ACC_STORE: pma_denied = pma_denied || !pma_attr.writable;
      default:   pma_denied = pma_denied || !pma_attr.readable || !pma_attr.writable;
    endcase
    if (s2_q.op.atomic && (!pma_attr.atomic || pma_attr.io)) begin
      pma_denied = 1'b1;
    end
  end

  always_comb begin
    s2_cause = CAUSE_NONE;
    if (s2_q.op.poison) begin
      s2_cause = CAUSE_NONE;
    end else if (s2_q.op.bad_align) begin
      s2_cause = fault_kind(s2_q.op.lr, CAUSE_LD_MISALIGNED, CAUSE_ST_MISALIGNED);
    end else if (s2_q.page_fault) begin
      s2_cause = fault_kind(s2_q.op.lr, CAUSE_LD_PAGE, CAUSE_ST_PAGE);
    end else if (s2_q.access_fault || pmp_fault || pma_denied) begin
      s2_cause = fault_kind(s2_q.op.lr, CAUSE_LD_ACCESS, CAUSE_ST_ACCESS);
    end
  end

  // SQ address write
  assign sq_addr_wr_valid_o = s2_done;
  assign sq_addr_wr_idx_o = s2_q.op.sq_idx;
  assign sq_addr_wr_va_o = s2_q.op.va;
  assign sq_addr_wr_pa_o = s2_q.pa;
  assign sq_addr_wr_size_o = s2_q.op.size;
  assign sq_addr_wr_cause_o = s2_cause;
  assign sq_addr_wr_io_o = !s2_q.op.poison && s2_cause == CAUSE_NONE && pma_attr.io;
  assign sq_addr_wr_poison_o = s2_q.op.poison;
  assign sq_addr_wr_split_o = s2_q.op.line_cross && !s2_q.op.split_high;
  assign sq_addr_wr_high_o = s2_q.op.split_high;

  assign split_next = s2_done && s2_q.op.line_cross && !s2_q.op.split_high && !s2_q.op.poison &&
      s2_cause == CAUSE_NONE;

  // Fault write
  // Every finished pass writes its cause, none included, and its VA, so the checks reach the records as data
  // and stay off their write enables. An uncached store needs its VA in case its put is denied at the head.
  assign fault_wr_valid_o = s2_done;
  assign fault_wr_sq_idx_o = s2_q.op.sq_idx;
  assign fault_wr_cause_o = s2_cause;
  assign fault_wr_tval_o = s2_q.op.va;

  // Ordering search
  // Every store, SC or AMO with a good address is checked against younger loads, each half of a
  // split store in its own pass.
  logic [2*LINE_BYTES-1:0] s2_store_bytes;
  logic [2*LINE_BYTES-1:0] s2_spread;
  logic [  LINE_BYTES-1:0] s2_line_mask;

  assign s2_store_bytes = ((2 * LINE_BYTES)'(1) << (1 << s2_q.op.size)) - (2 * LINE_BYTES)'(1);
  assign s2_spread = s2_store_bytes << s2_q.op.offset;
  assign s2_line_mask = s2_q.op.split_high ? s2_spread[2*LINE_BYTES-1:LINE_BYTES] :
      s2_spread[LINE_BYTES-1:0];

  always_comb begin
    ord_search_o = '0;
    ord_search_o.valid = s2_done && !s2_q.op.poison && !s2_q.op.lr && s2_cause == CAUSE_NONE;
    ord_search_o.rob_idx = s2_q.op.rob_idx;
    ord_search_o.sq_idx = s2_q.op.sq_idx;
    ord_search_o.line = s2_q.pa[PA_W-1:LINE_OFF_W];
    ord_search_o.mask = s2_line_mask;
  end

  // S2/S3 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_done) begin
      s3_q.sq_idx  <= s2_q.op.sq_idx;
      s3_q.rob_idx <= s2_q.op.rob_idx;
    end
  end

  // S3
  assign s3_valid_o = s3_valid_q && !killed(
      s3_q.rob_idx, flush_valid_i, flush_rob_idx_i, rob_head_i
  );
  assign s3_sq_idx_o = s3_q.sq_idx;
  assign s3_rob_idx_o = s3_q.rob_idx;

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^{s0_byte_mask, tlb_rsp_i.miss, tlb_rsp_i.retry, tlb_rsp_i.walk_full, tlb_rsp_i.walk_id};
`endif

  `LCR_ASSERT_KNOWN(a_issue_valid_known, sta_issue_valid_i)
  `LCR_ASSERT_KNOWN(a_issue_known,
                    s0_fire ? {issue_q, sq_rd_rob_idx_i, sq_rd_op_i, sq_rd_size_i} : '0)
  `LCR_ASSERT_KNOWN(a_outputs_known, {sq_addr_wr_valid_o, fault_wr_valid_o, s3_valid_o,
                                      tlb_req_o.valid})
  `LCR_ASSERT_KNOWN(
      a_write_known,
      sq_addr_wr_valid_o ? {sq_addr_wr_idx_o, sq_addr_wr_cause_o, sq_addr_wr_io_o} : '0)

  `LCR_ASSERT(a_issue_op, s0_fire |-> sq_rd_op_i inside {OP_STORE, OP_LR, OP_SC, OP_AMO})
  `LCR_ASSERT(a_hold_while_waiting, recirculate |-> !s0_fire)
  `LCR_ASSERT(
      a_tlb_answer,
      tlb_req_o.valid |-> tlb_rsp_i.hit != (tlb_rsp_i.miss || tlb_rsp_i.retry || tlb_rsp_i.walk_full))
  `LCR_ASSERT(a_fault_with_write, fault_wr_valid_o |-> sq_addr_wr_valid_o)
  `LCR_ASSERT(a_poison_no_fault,
              fault_wr_valid_o && sq_addr_wr_poison_o |-> fault_wr_cause_o == CAUSE_NONE)
  `LCR_ASSERT(a_s3_follows, s3_valid_o |-> $past(sq_addr_wr_valid_o) && $past(sq_addr_wr_idx_o)
                            == s3_sq_idx_o)
  `LCR_ASSERT(a_two_stages, sq_addr_wr_valid_o |-> $past(s1_valid_q))

  `LCR_COVER(c_tlb_wait, recirculate)
  `LCR_COVER(c_wait_with_issue, recirculate && sta_issue_valid_i)
  `LCR_COVER(c_store_fault, fault_wr_valid_o && fault_wr_cause_o != CAUSE_NONE)
  `LCR_COVER(c_store_io, sq_addr_wr_valid_o && sq_addr_wr_io_o)
  `LCR_COVER(
      c_atomic_misaligned,
      fault_wr_valid_o && s2_q.op.atomic && s2_q.op.bad_align && fault_wr_cause_o != CAUSE_NONE)
  `LCR_COVER(c_flush_s2, s2_valid_q && s2_kill)

endmodule
