// Deferred fault records of the load and store queues, reported at the ROB head.
module lcr_fault
  import lcr_pkg::*;
(
    input logic clk_i,
    // The assertions read the reset in disable iff, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // ALLOCATION
    input logic    [DISPATCH_W-1:0] lq_alloc_valid_i,
    input lq_idx_t [DISPATCH_W-1:0] lq_alloc_idx_i,
    input logic    [DISPATCH_W-1:0] sq_alloc_valid_i,
    input sq_idx_t [DISPATCH_W-1:0] sq_alloc_idx_i,

    // FLUSH
    input logic     [LQ_DEPTH-1:0] lq_kill_i,
    input logic     [SQ_DEPTH-1:0] sq_kill_i,       // committed stores never set
    input logic                    flush_valid_i,
    input rob_idx_t                flush_rob_idx_i,

    // LOAD FAULTS (L3)
    input lcr_ld_result_t [LD_PIPES-1:0] ld_result_i,
    input xword_t         [LD_PIPES-1:0] ld_tval_i,

    // STORE FAULTS (S2)
    input logic st_fault_valid_i,
    input sq_idx_t st_fault_sq_idx_i,
    input lcr_cause_e st_fault_cause_i,
    input xword_t st_fault_tval_i,
    input logic st_denied_valid_i,  // denied uncached put, an access fault with the recorded tval
    input sq_idx_t st_denied_sq_idx_i,

    // HEAD CANDIDATES
    input rob_idx_t rob_head_i,
    input logic     lq_head_valid_i,
    input lq_idx_t  lq_head_idx_i,
    input rob_idx_t lq_head_rob_idx_i,
    input logic     lq_head_done_i,
    input logic     lq_head_faulted_i,
    input logic     sq_head_uncommitted_valid_i,
    input sq_idx_t  sq_head_uncommitted_idx_i,
    input rob_idx_t sq_head_uncommitted_rob_idx_i,
    input logic     sq_head_uncommitted_addr_done_i,

    // ATOMIC AT THE HEAD, its own faults with tval zero
    output lcr_cause_e sq_head_cause_o,
    input  logic       amo_fault_valid_i,
    input  rob_idx_t   amo_fault_rob_idx_i,
    input  lcr_cause_e amo_fault_cause_i,

    // VECTOR FAULT
    input logic                  vec_fault_valid_i,
    input rob_idx_t              vec_fault_rob_idx_i,
    input lcr_cause_e            vec_fault_cause_i,
    input xword_t                vec_fault_tval_i,
    input logic       [VL_W-1:0] vec_fault_vstart_i,

    // HEAD REPORT
    output logic            head_fault_valid_o,
    output lcr_head_fault_t head_fault_o
);

  `include "lcr_assert.svh"

  localparam int unsigned LQ_SLOTS = 1 << LQ_IDX_W;
  localparam int unsigned SQ_SLOTS = 1 << SQ_IDX_W;

  // RECORDS
  // A record holds a fault exactly when its cause is not CAUSE_NONE. The tval beside an empty
  // cause is stale and is never read.
  lcr_cause_e [LQ_DEPTH-1:0] lq_cause_q;
  lcr_cause_e [LQ_DEPTH-1:0] lq_cause_d;
  xword_t     [LQ_DEPTH-1:0] lq_tval_q;
  xword_t     [LQ_DEPTH-1:0] lq_tval_d;
  lcr_cause_e [SQ_DEPTH-1:0] sq_cause_q;
  lcr_cause_e [SQ_DEPTH-1:0] sq_cause_d;
  xword_t     [SQ_DEPTH-1:0] sq_tval_q;
  xword_t     [SQ_DEPTH-1:0] sq_tval_d;

  logic       [LD_PIPES-1:0] ld_fault_write;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ld_fault_write[p] = ld_result_i[p].valid && ld_result_i[p].outcome == LD_FAULT;
    end
  end

  // Allocations clear their records one cycle late, which keeps dispatch off the record flops. A
  // write in that cycle goes after the clear, although at the top an operation issues two cycles after
  // its dispatch at the earliest.
  logic    [DISPATCH_W-1:0] lq_alloc_valid_q;
  lq_idx_t [DISPATCH_W-1:0] lq_alloc_idx_q;
  logic    [DISPATCH_W-1:0] sq_alloc_valid_q;
  sq_idx_t [DISPATCH_W-1:0] sq_alloc_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_alloc_valid_q <= '0;
      sq_alloc_valid_q <= '0;
    end else begin
      lq_alloc_valid_q <= lq_alloc_valid_i;
      sq_alloc_valid_q <= sq_alloc_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lq_alloc_idx_q <= lq_alloc_idx_i;
    sq_alloc_idx_q <= sq_alloc_idx_i;
  end

  // The flush clears after the writes, so a write in the flush cycle to a killed entry is lost.
  always_comb begin
    lq_cause_d = lq_cause_q;
    lq_tval_d  = lq_tval_q;
    sq_cause_d = sq_cause_q;
    sq_tval_d  = sq_tval_q;

    // allocation, one cycle late
    for (int k = 0; k < DISPATCH_W; k++) begin
      if (lq_alloc_valid_q[k]) begin
        lq_cause_d[lq_alloc_idx_q[k]] = CAUSE_NONE;
      end
      if (sq_alloc_valid_q[k]) begin
        sq_cause_d[sq_alloc_idx_q[k]] = CAUSE_NONE;
      end
    end

    // writes
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_fault_write[p]) begin
        lq_cause_d[ld_result_i[p].lq_idx] = ld_result_i[p].cause;
        lq_tval_d[ld_result_i[p].lq_idx]  = ld_tval_i[p];
      end
    end
    if (st_fault_valid_i) begin
      sq_cause_d[st_fault_sq_idx_i] = st_fault_cause_i;
      sq_tval_d[st_fault_sq_idx_i]  = st_fault_tval_i;
    end
    if (st_denied_valid_i) begin
      sq_cause_d[st_denied_sq_idx_i] = CAUSE_ST_ACCESS;
    end

    // flush
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (lq_kill_i[i]) begin
        lq_cause_d[i] = CAUSE_NONE;
      end
    end
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (sq_kill_i[i]) begin
        sq_cause_d[i] = CAUSE_NONE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_cause_q <= {LQ_DEPTH{CAUSE_NONE}};
      sq_cause_q <= {SQ_DEPTH{CAUSE_NONE}};
    end else begin
      lq_cause_q <= lq_cause_d;
      sq_cause_q <= sq_cause_d;
    end
  end

  always_ff @(posedge clk_i) begin
    lq_tval_q <= lq_tval_d;
    sq_tval_q <= sq_tval_d;
  end

  // READ VIEWS
  // Records read by index are padded with zero entries to a power of two, so an index past the last
  // entry reads as no fault in simulation and in the netlist alike.
  logic [LQ_SLOTS-1:0][$bits(lcr_cause_e)-1:0] lq_cause_view;
  xword_t [LQ_SLOTS-1:0] lq_tval_view;
  logic [SQ_SLOTS-1:0][$bits(lcr_cause_e)-1:0] sq_cause_view;
  xword_t [SQ_SLOTS-1:0] sq_tval_view;
  lcr_cause_e lq_head_cause;
  lcr_cause_e sq_head_cause;

  assign lq_cause_view = $bits(lq_cause_view)'(lq_cause_q);
  assign lq_tval_view  = $bits(lq_tval_view)'(lq_tval_q);
  assign sq_cause_view = $bits(sq_cause_view)'(sq_cause_q);
  assign sq_tval_view  = $bits(sq_tval_view)'(sq_tval_q);
  assign lq_head_cause = lcr_cause_e'(lq_cause_view[lq_head_idx_i]);
  assign sq_head_cause = lcr_cause_e'(sq_cause_view[sq_head_uncommitted_idx_i]);

  // HEAD REPORT
  logic            lq_at_head;
  logic            sq_at_head;
  logic            vec_at_head;
  logic            amo_at_head;
  logic            head_killed;
  logic            report_valid_d;
  lcr_head_fault_t report_d;
  logic            report_valid_q;
  lcr_head_fault_t report_q;

  assign lq_at_head = lq_head_valid_i && lq_head_faulted_i && lq_head_rob_idx_i == rob_head_i;
  assign sq_at_head = sq_head_uncommitted_valid_i && sq_head_uncommitted_addr_done_i &&
      sq_head_cause != CAUSE_NONE &&
      sq_head_uncommitted_rob_idx_i == rob_head_i;
  assign vec_at_head = vec_fault_valid_i && vec_fault_rob_idx_i == rob_head_i;
  assign amo_at_head = amo_fault_valid_i && amo_fault_rob_idx_i == rob_head_i;
  assign sq_head_cause_o = sq_head_cause;

  // A flush from the head itself drops the report computed in its cycle.
  assign head_killed = flush_valid_i && rob_at_or_younger(rob_head_i, flush_rob_idx_i, rob_head_i);

  always_comb begin
    report_valid_d   = (lq_at_head || sq_at_head || vec_at_head || amo_at_head) && !head_killed;
    report_d         = '0;
    report_d.rob_idx = rob_head_i;
    if (lq_at_head) begin
      report_d.cause = lq_head_cause;
      report_d.tval  = lq_tval_view[lq_head_idx_i];
    end else if (sq_at_head) begin
      report_d.cause = sq_head_cause;
      report_d.tval  = sq_tval_view[sq_head_uncommitted_idx_i];
    end else if (vec_at_head) begin
      report_d.cause  = vec_fault_cause_i;
      report_d.tval   = vec_fault_tval_i;
      report_d.vstart = vec_fault_vstart_i;
    end else if (amo_at_head) begin
      report_d.cause = amo_fault_cause_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
      report_q       <= '0;
    end else begin
      report_valid_q <= report_valid_d;
      report_q       <= report_d;
    end
  end

  assign head_fault_valid_o = report_valid_q;
  assign head_fault_o       = report_q;

  // ASSERTIONS
  `LCR_ASSERT_ONEHOT0(one_source_at_head, {lq_at_head, sq_at_head, vec_at_head})
  `LCR_ASSERT(lq_head_has_record, !lq_at_head || lq_head_cause != CAUSE_NONE)
  `LCR_ASSERT(lq_head_fault_is_done, !lq_at_head || lq_head_done_i)
  `LCR_ASSERT(writes_differ,
              !(st_fault_valid_i && st_denied_valid_i) || st_fault_sq_idx_i != st_denied_sq_idx_i)
  `LCR_ASSERT(vector_fault_has_cause, !vec_fault_valid_i || vec_fault_cause_i != CAUSE_NONE)
  `LCR_ASSERT(atomic_fault_has_cause, !amo_fault_valid_i || amo_fault_cause_i != CAUSE_NONE)
  `LCR_ASSERT_KNOWN(report_valid_known, head_fault_valid_o)
  `LCR_ASSERT_KNOWN(report_known, !head_fault_valid_o || !$isunknown(head_fault_o))

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_assert_load
    `LCR_ASSERT(load_fault_has_cause, !ld_fault_write[p] || ld_result_i[p].cause != CAUSE_NONE)
    for (genvar k = 0; k < DISPATCH_W; k++) begin : g_slot
      `LCR_ASSERT(
          load_write_not_allocated,
          !(ld_fault_write[p] && lq_alloc_valid_i[k]) || ld_result_i[p].lq_idx != lq_alloc_idx_i[k])
    end
    `LCR_COVER(load_fault_killed, ld_fault_write[p] && lq_kill_i[ld_result_i[p].lq_idx])
  end

  for (genvar k = 0; k < DISPATCH_W; k++) begin : g_assert_store
    `LCR_ASSERT(
        store_write_not_allocated,
        !(st_fault_valid_i && sq_alloc_valid_i[k]) || st_fault_sq_idx_i != sq_alloc_idx_i[k])
  end

  `LCR_ASSERT(
      load_writes_differ,
      !(ld_fault_write[0] && ld_fault_write[1]) || ld_result_i[0].lq_idx != ld_result_i[1].lq_idx)

  `LCR_COVER(report_load, report_valid_d && lq_at_head)
  `LCR_COVER(report_store, report_valid_d && sq_at_head)
  `LCR_COVER(report_vector, report_valid_d && vec_at_head)
  `LCR_COVER(report_dropped_by_flush, (lq_at_head || sq_at_head) && head_killed)
  `LCR_COVER(store_fault_killed, st_fault_valid_i && sq_kill_i[st_fault_sq_idx_i])
  `LCR_COVER(two_load_faults, ld_fault_write[0] && ld_fault_write[1])

endmodule
