// Uncached stores, fences and atomics at the oldest uncommitted store queue entry, and the load block.
module lcr_sq_commit
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input rob_idx_t                             rob_head_i,
    input logic     [$clog2(COMMIT_SQ_W+1)-1:0] commit_sq_cnt_i,
    input logic                                 data_wr_i,        // store-data write this cycle
    input logic                                 has_committed_i,  // committed entry at the SQ head
    input logic                                 csb_empty_i,

    // OLDEST UNCOMMITTED ENTRY
    input  sq_idx_t                     commit_i,
    input  logic                        valid_i,
    input  logic                        committed_i,
    input  logic                        kill_i,
    input  lcr_op_e                     op_i,
    input  lcr_amo_e                    amo_i,
    input  lcr_size_e                   size_i,
    input  rob_idx_t                    rob_i,
    input  logic                        is_store_i,
    input  logic                        io_i,
    input  logic                        drain_wait_i,
    input  logic                        fence_done_i,
    input  logic                        addr_valid_i,
    input  logic                        fault_i,
    input  logic      [LINE_ADDR_W-1:0] line_i,
    input  logic      [ LINE_OFF_W-1:0] offset_i,
    input  logic                        data_valid_i,
    input  xword_t                      data_i,
    input  logic                        poison_i,
    output logic                        fence_finish_o,

    // LOAD BLOCK
    input logic     [SQ_DEPTH-1:0] entry_valid_i,
    input logic     [SQ_DEPTH-1:0] entry_committed_i,
    input logic     [SQ_DEPTH-1:0] entry_load_block_i,  // fence or atomic that holds younger loads
    input logic     [SQ_DEPTH-1:0] entry_fence_done_i,
    input rob_idx_t [SQ_DEPTH-1:0] entry_rob_i,

    // ATOMIC
    output logic      atomic_valid_o,
    output lcr_op_e   atomic_op_o,
    output lcr_amo_e  atomic_amo_o,
    output lcr_size_e atomic_size_o,
    output pa_t       atomic_pa_o,
    output logic      atomic_fault_o,
    output logic      atomic_data_valid_o,
    output xword_t    atomic_data_o,
    output logic      atomic_poison_o,
    input  logic      atomic_done_i,

    // FENCES
    output logic         op_done_valid_o,
    output lcr_op_done_t op_done_o,
    output logic         fence_block_valid_o,
    output rob_idx_t     fence_block_rob_o,
    output logic         stores_drained_o,
    output logic         wake_fence_done_o,

    // UNCACHED STORE
    output logic      io_st_valid_o,
    input  logic      io_st_ready_i,
    input  logic      io_st_denied_i,
    output logic      io_take_o,
    output logic      io_denied_valid_o,
    output sq_idx_t   io_denied_idx_o,
    output pa_t       io_st_pa_o,
    output lcr_size_e io_st_size_o,
    output xword_t    io_st_data_o,
    output logic      io_st_poison_o,
    output rob_idx_t  io_st_rob_idx_o
);

  `include "lcr_assert.svh"

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;

  localparam int unsigned SQ_SLOTS = 1 << SQ_IDX_W;

  function automatic sq_idx_t encode(entry_vec_t onehot);
    sq_idx_t idx;
    idx = '0;
    for (int e = 0; e < SQ_DEPTH; e++) begin
      idx = idx | ({SQ_IDX_W{onehot[e]}} & SQ_IDX_W'(e));
    end
    return idx;
  endfunction

  // Oldest (lowest index) set bit, as a one-hot vector
  function automatic entry_vec_t lowest(entry_vec_t bits);
    entry_vec_t below;
    below = bits;
    for (int step = 1; step < SQ_DEPTH; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~(below << 1);
  endfunction

  // UNCACHED STORE
  // An uncached store is performed at the ROB head before it commits, once every older store has left
  // the SQ and the CSB, so that a denied put can trap. The answer takes st_done port 1 in a cycle
  // without a data write.
  logic io_sent_q;  // the store at the commit pointer has been answered
  logic io_take;

  assign io_st_valid_o = valid_i && !committed_i && is_store_i && io_i && addr_valid_i && data_valid_i &&
      !fault_i && rob_i == rob_head_i && !has_committed_i && csb_empty_i && !io_sent_q;
  assign io_st_pa_o = {line_i, offset_i};
  assign io_st_size_o = size_i;
  assign io_st_data_o = data_i;
  assign io_st_poison_o = poison_i;
  assign io_st_rob_idx_o = rob_i;
  assign io_take = io_st_ready_i && !data_wr_i;
  assign io_take_o = io_take;
  assign io_denied_valid_o = io_take && io_st_denied_i;
  assign io_denied_idx_o = commit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_sent_q <= 1'b0;
    end else if (commit_sq_cnt_i != '0 || kill_i) begin
      io_sent_q <= 1'b0;
    end else if (io_take) begin
      io_sent_q <= 1'b1;
    end
  end

  // FENCE AT THE ROB HEAD
  // Committed entries sit between the head and the commit pointer, so the SQ has one only if the head entry is.
  logic fence_at_head;
  logic fence_finish;

  assign fence_at_head = valid_i && !committed_i && op_i == OP_FENCE && !fence_done_i && rob_i == rob_head_i;
  assign fence_finish = fence_at_head && !kill_i && (!drain_wait_i || (!has_committed_i && csb_empty_i));
  assign fence_finish_o = fence_finish;

  // ATOMIC AT THE ROB HEAD
  assign atomic_valid_o = valid_i && !committed_i && op_i inside {OP_LR, OP_SC, OP_AMO} && !fence_done_i;
  assign atomic_op_o = op_i;
  assign atomic_amo_o = amo_i;
  assign atomic_size_o = size_i;
  assign atomic_pa_o = {line_i, offset_i};
  assign atomic_fault_o = fault_i;
  assign atomic_data_valid_o = data_valid_i;
  assign atomic_data_o = data_i;
  assign atomic_poison_o = poison_i;

  // FENCE COMPLETION AND LOAD BLOCK
  // The block is registered, so the fence-done wake is delayed to the cycle in which the block drops.
  entry_vec_t block_fence;
  entry_vec_t block_pick;
  entry_vec_t from_commit;
  rob_idx_t [SQ_SLOTS-1:0] rob_view;
  logic op_st_done_valid_q;
  rob_idx_t op_done_rob_q;
  logic atomic_done_q;
  logic wake_fence_q;
  logic block_valid_q;
  rob_idx_t block_rob_q;

  assign rob_view = $bits(rob_view)'(entry_rob_i);

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      block_fence[e] = entry_valid_i[e] && !entry_committed_i[e] && entry_load_block_i[e] &&
          !entry_fence_done_i[e];
      from_commit[e] = SQ_IDX_W'(e) >= commit_i;
    end
    block_pick = |(block_fence & from_commit) ? lowest(block_fence & from_commit) :
        lowest(block_fence & ~from_commit);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_st_done_valid_q <= 1'b0;
      atomic_done_q      <= 1'b0;
      wake_fence_q       <= 1'b0;
      block_valid_q      <= 1'b0;
    end else begin
      op_st_done_valid_q <= fence_finish;
      atomic_done_q      <= atomic_done_i;
      wake_fence_q       <= op_st_done_valid_q || atomic_done_q;
      block_valid_q      <= |block_fence;
    end
  end

  always_ff @(posedge clk_i) begin
    op_done_rob_q <= rob_i;
    block_rob_q   <= rob_view[encode(block_pick)];
  end

  always_comb begin
    op_done_o         = '0;
    op_done_o.kind    = DONE_FENCE;
    op_done_o.rob_idx = op_done_rob_q;
  end

  assign op_done_valid_o     = op_st_done_valid_q;
  assign fence_block_valid_o = block_valid_q;
  assign fence_block_rob_o   = block_rob_q;
  assign wake_fence_done_o   = wake_fence_q;
  assign stores_drained_o    = !has_committed_i && csb_empty_i && commit_sq_cnt_i == '0;

  // ASSERTIONS
  `LCR_COVER(SqFenceWaitsDrain, fence_at_head && drain_wait_i && !fence_finish)
  `LCR_ASSERT(SqAtomicDoneAtHead, atomic_done_i |-> atomic_valid_o)
  `LCR_COVER(SqAtomicHoldsLoads, block_valid_q && op_i inside {OP_LR, OP_SC, OP_AMO})

endmodule
