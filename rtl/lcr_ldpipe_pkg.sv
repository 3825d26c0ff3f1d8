// Stage records and outcome helpers shared by the parts of a load pipe.
package lcr_ldpipe_pkg;
  import lcr_pkg::*;

  localparam int unsigned LOAD_BYTES = XLEN / 8;
  localparam int unsigned WAKE_TAG_W = 6;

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

  // Fields that every stage carries
  typedef struct packed {
    lq_idx_t    lq_idx;
    rob_idx_t   rob_idx;
    lcr_size_e  size;
    logic       zero_ext;
    va_t        va;
    pa_t        pa;
    byte_mask_t byte_mask;
    logic       split;       // one half of a split load
    logic       split_high;  // the high half
  } ld_op_t;

  typedef struct packed {
    ld_op_t    op;
    sq_idx_t   sq_tail;
    logic      pa_valid;
    logic      misaligned;
    logic      line_cross;   // crosses a line and waits to be split at the ROB head
    va_t       load_va;      // VA of the load, where op.va is that of the half
    lcr_size_e access_size;  // size of the access this pass makes
    logic      poison;
  } l1_op_t;

  typedef struct packed {
    ld_op_t     op;
    logic       misaligned;
    logic       line_cross;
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
    ld_op_t     op;
    logic [2:0] load_offset;
    verdict_t   early;
    logic       tag_busy;
    logic       tag_error;
    logic       hit;
    logic       granted;
    logic       io_start;     // hand the load to the uncached unit
    logic       uncached;     // completing pass, data from the uncached unit
  } l3_op_t;

  // What L4 needs of a pass
  typedef struct packed {
    lq_idx_t               lq_idx;
    rob_idx_t              rob_idx;
    va_t                   va;
    pa_t                   pa;
    lcr_size_e             size;
    logic                  early;       // decided before the cache
    verdict_t              verdict;     // of L3
    logic [2:0]            src;         // data sources {CSB, SQ, cache}
    sq_idx_t               fwd_idx;
    logic                  ram_read;    // took bytes from a granted RAM read
    logic                  ce;
    logic                  ue;
    logic [WORD_ECC_W-1:0] syndrome;
    logic                  error_word;
  } l4_op_t;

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

endpackage
