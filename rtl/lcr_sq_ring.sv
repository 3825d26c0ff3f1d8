// Store queue allocation, commit marking, flush rollback and the tail and commit pointers.
module lcr_sq_ring
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // FLUSH AND ROB HEAD
    input  logic                    flush_valid_i,
    input  rob_idx_t                flush_rob_idx_i,
    input  rob_idx_t                rob_head_i,
    output logic     [SQ_DEPTH-1:0] kill_o,

    // DISPATCH
    input lcr_disp_t [DISPATCH_W-1:0] disp_i,
    input logic disp_fire_i,
    output logic [DISPATCH_W-1:0] alloc_valid_o,  // k-th entry allocated this cycle
    output sq_idx_t [DISPATCH_W-1:0] alloc_idx_o,
    output sq_idx_t [DISPATCH_W-1:0] tail_at_slot_o,
    output logic [SQ_CNT_W-1:0] free_o,
    output logic [DISPATCH_W-1:0][SQ_DEPTH-1:0] slot_entry_o,  // entry that each SQ slot names
    output logic [SQ_DEPTH-1:0] named_o,  // entries named by any slot
    output logic [SQ_DEPTH-1:0] alloc_o,  // entries allocated this cycle

    // ENTRY STATE
    input logic     [SQ_DEPTH-1:0] valid_i,
    input logic     [SQ_DEPTH-1:0] committed_i,
    input rob_idx_t [SQ_DEPTH-1:0] rob_i,

    // COMMIT
    input  logic    [$clog2(COMMIT_SQ_W+1)-1:0] commit_sq_cnt_i,
    output logic    [             SQ_DEPTH-1:0] commit_now_o,
    output sq_idx_t                             commit_o,         // oldest uncommitted entry

    // HEAD
    input logic    head_leave_i,
    input sq_idx_t new_head_i     // head after this cycle's leave
);

  `include "lcr_assert.svh"

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;

  // Index plus a small count, modulo the depth
  function automatic sq_idx_t idx_add(sq_idx_t idx, logic [2:0] count);
    logic [SQ_IDX_W:0] sum;
    sum = {1'b0, idx} + (SQ_IDX_W + 1)'(count);
    return (sum >= (SQ_IDX_W + 1)'(SQ_DEPTH)) ? SQ_IDX_W'(sum - (SQ_IDX_W + 1)'(SQ_DEPTH)) :
        SQ_IDX_W'(sum);
  endfunction

  // Entries from b up to a
  function automatic logic [SQ_CNT_W-1:0] idx_distance(sq_idx_t a, sq_idx_t b);
    return (a >= b) ? SQ_CNT_W'(a - b) : SQ_CNT_W'(SQ_DEPTH - 32'(b) + 32'(a));
  endfunction

  function automatic sq_idx_t encode(entry_vec_t onehot);
    sq_idx_t idx;
    idx = '0;
    for (int e = 0; e < SQ_DEPTH; e++) begin
      idx = idx | ({SQ_IDX_W{onehot[e]}} & SQ_IDX_W'(e));
    end
    return idx;
  endfunction

  // POINTERS
  sq_idx_t tail_q, tail_d;
  sq_idx_t commit_q, commit_d;
  sq_idx_t commit_next_q;
  logic [SQ_CNT_W-1:0] count_q, count_d;
  logic [SQ_CNT_W-1:0] free_q;
  sq_idx_t [DISPATCH_W-1:0] alloc_idx_q;

  // DISPATCH SLOTS
  logic [DISPATCH_W-1:0] slot_sq;
  logic [DISPATCH_W-1:0][DISPATCH_W-1:0] slot_rank;  // one-hot count of the SQ slots before each slot
  logic [2:0] alloc_count;
  logic disp_take;

  // The rank selects by AND-OR rather than by index, because the reference for the equivalence check
  // reads an index into the allocation registers only over the values that it can reach and leaves the
  // rest x.
  always_comb begin
    alloc_count = '0;
    for (int k = 0; k < DISPATCH_W; k++) begin
      slot_sq[k] = disp_i[k].valid && disp_i[k].op != OP_LOAD && disp_i[k].op != OP_VLOAD;
      tail_at_slot_o[k] = '0;
      for (int r = 0; r < DISPATCH_W; r++) begin
        slot_rank[k][r]   = alloc_count == 3'(r);
        tail_at_slot_o[k] = tail_at_slot_o[k] | (slot_rank[k][r] ? alloc_idx_q[r] : '0);
      end
      alloc_count = alloc_count + 3'(slot_sq[k]);
    end
  end

  assign disp_take = disp_fire_i && !flush_valid_i;

  always_comb begin
    for (int k = 0; k < DISPATCH_W; k++) begin
      alloc_valid_o[k] = disp_take && 3'(k) < alloc_count;
    end
  end

  // The entries at tail+r are decoded from the registered indices, and each SQ slot takes the decoded
  // entry of its rank, so no index compare waits for the slot kinds.
  logic [DISPATCH_W-1:0][SQ_DEPTH-1:0] rank_entry;

  always_comb begin
    for (int r = 0; r < DISPATCH_W; r++) begin
      for (int e = 0; e < SQ_DEPTH; e++) begin
        rank_entry[r][e] = alloc_idx_q[r] == SQ_IDX_W'(e);
      end
    end
    named_o = '0;
    for (int k = 0; k < DISPATCH_W; k++) begin
      slot_entry_o[k] = '0;
      for (int r = 0; r < DISPATCH_W; r++) begin
        slot_entry_o[k] = slot_entry_o[k] | (slot_sq[k] && slot_rank[k][r] ? rank_entry[r] : '0);
      end
      named_o = named_o | slot_entry_o[k];
    end
    alloc_o = disp_take ? named_o : '0;
  end

  // COMMIT MARKING
  always_comb begin
    commit_now_o = '0;
    if (commit_sq_cnt_i != '0) begin
      commit_now_o[commit_q] = 1'b1;
    end
    if (commit_sq_cnt_i == 2'd2) begin
      commit_now_o[commit_next_q] = 1'b1;
    end
  end

  // FLUSH
  // Committed entries keep their old ROB indices, which the ROB may already reuse, so they are never compared.
  entry_vec_t kill;
  entry_vec_t kill_start;

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      kill[e] = flush_valid_i && valid_i[e] && !committed_i[e] && !commit_now_o[e] &&
          rob_at_or_younger(rob_i[e], flush_rob_idx_i, rob_head_i);
    end
    for (int e = 0; e < SQ_DEPTH; e++) begin
      kill_start[e] = kill[e] && !kill[(e+SQ_DEPTH-1)%SQ_DEPTH];
    end
  end

  assign kill_o = kill;

  // Killed entries are the young end of the uncommitted run, so the new tail is where that run starts.
  sq_idx_t rollback_tail;

  assign rollback_tail = |kill_start ? encode(kill_start) : commit_q;

  // POINTERS AND COUNT
  always_comb begin
    commit_d = idx_add(commit_q, 3'(commit_sq_cnt_i));
    tail_d   = tail_q;
    count_d  = count_q - SQ_CNT_W'(head_leave_i);
    if (flush_valid_i) begin
      if (|kill) begin
        tail_d  = rollback_tail;
        count_d = idx_distance(rollback_tail, new_head_i);
      end
    end else if (disp_take) begin
      tail_d  = idx_add(tail_q, alloc_count);
      count_d = count_d + SQ_CNT_W'(alloc_count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q        <= '0;
      commit_q      <= '0;
      commit_next_q <= SQ_IDX_W'(1);
      count_q       <= '0;
      free_q        <= SQ_CNT_W'(SQ_DEPTH);
      for (int k = 0; k < DISPATCH_W; k++) begin
        alloc_idx_q[k] <= SQ_IDX_W'(k);
      end
    end else begin
      tail_q        <= tail_d;
      commit_q      <= commit_d;
      commit_next_q <= idx_add(commit_d, 3'd1);
      count_q       <= count_d;
      free_q        <= SQ_CNT_W'(SQ_DEPTH) - count_d;
      for (int k = 0; k < DISPATCH_W; k++) begin
        alloc_idx_q[k] <= idx_add(tail_d, 3'(k));
      end
    end
  end

  assign alloc_idx_o = alloc_idx_q;
  assign free_o      = free_q;
  assign commit_o    = commit_q;

  // ASSERTIONS
  `LCR_ASSERT(SqPointersInRange, 32'(tail_q) < SQ_DEPTH && 32'(commit_q) < SQ_DEPTH)
  `LCR_ASSERT(SqNoOverflow, disp_take |-> 32'(alloc_count) <= 32'(free_q))
  `LCR_ASSERT(SqCountMatches, count_q == SQ_CNT_W'($countones(valid_i)))
  `LCR_ASSERT(SqCommitFirst, commit_sq_cnt_i != '0 |-> valid_i[commit_q] && !committed_i[commit_q])
  `LCR_ASSERT(SqCommitSecond,
              commit_sq_cnt_i == 2'd2 |-> valid_i[commit_next_q] && !committed_i[commit_next_q])
  `LCR_ASSERT(SqCommitCount, commit_sq_cnt_i <= 2'd2)

  `LCR_COVER(SqRollbackToCommit, flush_valid_i && |kill && !(|kill_start))
  `LCR_COVER(SqCommitTwo, commit_sq_cnt_i == 2'd2)
  `LCR_COVER(SqFull, count_q == SQ_CNT_W'(SQ_DEPTH))

endmodule
