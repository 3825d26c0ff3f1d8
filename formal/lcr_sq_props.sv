// Leave-order, commit and flush properties of the store queue.
module lcr_sq_props
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                     flush_valid_i,
    input rob_idx_t                                 flush_rob_idx_i,
    input rob_idx_t                                 rob_head_i,
    input lcr_disp_t    [           DISPATCH_W-1:0] disp_i,
    input logic         [             SQ_DEPTH-1:0] sq_kill_o,
    input logic                                     disp_fire_i,
    input logic         [           DISPATCH_W-1:0] sq_alloc_valid_o,
    input sq_idx_t      [           DISPATCH_W-1:0] sq_alloc_idx_o,
    input logic         [             SQ_CNT_W-1:0] sq_free_o,
    input logic         [$clog2(COMMIT_SQ_W+1)-1:0] commit_sq_cnt_i,
    input logic                                     sq_head_uncommitted_valid_o,
    input logic                                     wake_sq_leave_valid_o,
    input sq_idx_t                                  wake_sq_leave_idx_o,
    input logic                                     io_st_valid_o,
    input logic                                     io_st_ready_i,
    input logic                                     atomic_valid_o,
    input logic                                     atomic_done_i,
    input logic                                     op_done_valid_o,
    input lcr_op_done_t                             op_done_o,
    input logic                                     csb_empty_i
);

  localparam int unsigned COUNT_W = SQ_IDX_W + 1;

  typedef logic [COUNT_W-1:0] count_t;

  // ENTRY COUNTS
  // Leaves are seen one cycle late on the wake port, so the committed count lags by a cycle.
  count_t  allocated;
  count_t  killed;
  count_t  uncommitted_q;
  count_t  committed_q;
  sq_idx_t head_q;

  always_comb begin
    allocated = '0;
    for (int k = 0; k < DISPATCH_W; k++) allocated += count_t'(sq_alloc_valid_o[k]);
    killed = '0;
    for (int e = 0; e < SQ_DEPTH; e++) killed += count_t'(sq_kill_o[e]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncommitted_q <= '0;
      committed_q   <= '0;
      head_q        <= '0;
    end else begin
      uncommitted_q <= uncommitted_q + allocated - killed - count_t'(commit_sq_cnt_i);
      committed_q   <= committed_q + count_t'(commit_sq_cnt_i) - count_t'(wake_sq_leave_valid_o);
      if (wake_sq_leave_valid_o) begin
        head_q <= head_q == sq_idx_t'(SQ_DEPTH - 1) ? '0 : head_q + 1'b1;
      end
    end
  end

  // ENTRY SHADOW
  // Each entry keeps its ROB index, whether it writes memory, and whether it is a fence that waits for older
  // stores to drain. Allocation k takes the k-th dispatch slot that is neither a load nor a vector load.
  typedef logic [SQ_DEPTH-1:0] entry_vec_t;

  lcr_disp_t  [DISPATCH_W-1:0] ranked_disp;
  entry_vec_t                  live_q;
  entry_vec_t                  store_q;
  entry_vec_t                  drain_fence_q;
  entry_vec_t                  committed_entry_q;
  rob_idx_t   [  SQ_DEPTH-1:0] rob_q;
  sq_idx_t                     commit_ptr_q;
  entry_vec_t                  leave_now;
  entry_vec_t                  committed_now;

  always_comb begin
    int unsigned rank;
    rank        = 0;
    ranked_disp = '0;
    for (int k = 0; k < DISPATCH_W; k++) begin
      if (disp_i[k].valid && disp_i[k].op != OP_LOAD && disp_i[k].op != OP_VLOAD) begin
        ranked_disp[rank[1:0]] = disp_i[k];
        rank = rank + 1;
      end
    end
    leave_now = '0;
    if (wake_sq_leave_valid_o) leave_now[wake_sq_leave_idx_o] = 1'b1;
    committed_now = committed_entry_q & ~leave_now;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q            <= '0;
      store_q           <= '0;
      drain_fence_q     <= '0;
      committed_entry_q <= '0;
      rob_q             <= '0;
      commit_ptr_q      <= '0;
    end else begin
      live_q            <= live_q & ~sq_kill_o & ~leave_now;
      committed_entry_q <= committed_now;
      for (int c = 0; c < COMMIT_SQ_W; c++) begin
        if (c < int'(commit_sq_cnt_i)) begin
          committed_entry_q[sq_idx_t'((int'(commit_ptr_q)+c)%SQ_DEPTH)] <= 1'b1;
        end
      end
      commit_ptr_q <= sq_idx_t'((int'(commit_ptr_q) + int'(commit_sq_cnt_i)) % SQ_DEPTH);
      for (int k = 0; k < DISPATCH_W; k++) begin
        if (sq_alloc_valid_o[k]) begin
          live_q[sq_alloc_idx_o[k]] <= 1'b1;
          rob_q[sq_alloc_idx_o[k]] <= ranked_disp[k].rob_idx;
          store_q[sq_alloc_idx_o[k]] <= ranked_disp[k].op != OP_FENCE;
          drain_fence_q[sq_alloc_idx_o[k]] <= ranked_disp[k].op == OP_FENCE && (ranked_disp[k].fence_i ||
              (!ranked_disp[k].fence_tso && ranked_disp[k].fence_pred[FENCE_W_BIT] &&
               ranked_disp[k].fence_succ[FENCE_R_BIT]));
        end
      end
    end
  end

  // OLDER STORES DRAINED
  // The fence is done one cycle after its check, so the check is taken from the cycle before op_done.
  logic drained_q;
  logic done_drain_fence;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drained_q <= 1'b0;
    else drained_q <= csb_empty_i && (committed_now & store_q) == '0;
  end

  always_comb begin
    done_drain_fence = 1'b0;
    for (int e = 0; e < SQ_DEPTH; e++) begin
      done_drain_fence = done_drain_fence || (op_done_valid_o && op_done_o.kind == DONE_FENCE && live_q[e] &&
          drain_fence_q[e] && rob_q[e] == op_done_o.rob_idx);
    end
  end

  // ROB AND NEIGHBOURS
  // The ROB commits only live stores, and dispatch keeps to the rule of four free entries.
`ifdef FORMAL
  logic reset_seen_q = 1'b0;
  always_ff @(posedge clk_i) reset_seen_q <= 1'b1;
  m_reset_first :
  assume property (@(posedge clk_i) rst_ni == reset_seen_q);

  // ROB indices are given out in dispatch order from the head, which stays where reset left it, and a flush
  // names an index between the head and the next one to be given out.
  rob_idx_t rob_base_q;
  rob_idx_t rob_tail_q;
  rob_idx_t dispatched;

  always_comb begin
    dispatched = '0;
    for (int k = 0; k < DISPATCH_W; k++) dispatched += rob_idx_t'(disp_i[k].valid);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rob_base_q <= rob_head_i;
      rob_tail_q <= rob_head_i;
    end else if (flush_valid_i) begin
      rob_tail_q <= flush_rob_idx_i;
    end else if (disp_fire_i) begin
      rob_tail_q <= rob_tail_q + dispatched;
    end
  end

  m_rob_head :
  assume property (@(posedge clk_i) !reset_seen_q || rob_head_i == rob_base_q);
  m_flush_window :
  assume property (@(posedge clk_i)
      !flush_valid_i || rob_idx_t'(flush_rob_idx_i - rob_base_q) <= rob_idx_t'(rob_tail_q - rob_base_q));
  for (genvar k = 0; k < DISPATCH_W; k++) begin : g_slot
    m_dispatch_order :
    assume property (@(posedge clk_i) disp_i[k].rob_idx == rob_tail_q + rob_idx_t'(k));
    if (k > 0) begin : g_after
      m_dispatch_packed :
      assume property (@(posedge clk_i) !disp_i[k].valid || disp_i[k-1].valid);
    end
  end

  m_commit_live :
  assume property (@(posedge clk_i)
      count_t'(commit_sq_cnt_i) <= uncommitted_q && commit_sq_cnt_i <= COMMIT_SQ_W);
  m_dispatch_free :
  assume property (@(posedge clk_i) !disp_fire_i || sq_free_o >= SQ_CNT_W'(DISPATCH_W));
  m_io_answer :
  assume property (@(posedge clk_i) !io_st_ready_i || io_st_valid_o);
  m_atomic_done :
  assume property (@(posedge clk_i) !atomic_done_i || atomic_valid_o);
`else
  a_commit_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_t'(commit_sq_cnt_i) <= uncommitted_q && commit_sq_cnt_i <= COMMIT_SQ_W);
`endif

  // PROPERTIES
  // Entries leave in ring order from index 0 after reset.
  a_leave_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !wake_sq_leave_valid_o || wake_sq_leave_idx_o == head_q);

  // Only committed entries leave.
  a_leave_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wake_sq_leave_valid_o || committed_q != '0);

  // A flush kills uncommitted entries only, and never one committed in its own cycle.
  a_kill_uncommitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      killed <= uncommitted_q - count_t'(commit_sq_cnt_i));

  // A commit finds a live uncommitted entry.
  a_commit_sees_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_sq_cnt_i == '0 || sq_head_uncommitted_valid_o);

  // Nothing is allocated in a flush cycle, and the ranks of one cycle take consecutive entries.
  a_no_alloc_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_valid_i || sq_alloc_valid_o == '0);

  for (genvar k = 1; k < DISPATCH_W; k++) begin : g_rank
    a_alloc_consecutive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !sq_alloc_valid_o[k] || (sq_alloc_valid_o[k-1] && sq_alloc_idx_o[k] ==
        (sq_alloc_idx_o[k-1] == sq_idx_t'(SQ_DEPTH - 1) ? '0 : sq_alloc_idx_o[k-1] + 1'b1)));
  end

  // The live entries never exceed the ring, with one over because a leave is counted a cycle late.
  a_live_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      uncommitted_q + committed_q <= count_t'(SQ_DEPTH + 1));

  // A fence that waits for older stores completes only once none is left in the queue or the buffer.
  a_fence_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_drain_fence || drained_q);

  // COVERS
  // The queue full, and full again after its leave pointer wrapped past the last entry
  logic full;
  logic wrapped_q;

  assign full = sq_free_o == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wrapped_q <= 1'b0;
    else if (wake_sq_leave_valid_o && wake_sq_leave_idx_o == sq_idx_t'(SQ_DEPTH - 1))
      wrapped_q <= 1'b1;
  end

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full);
  c_wrapped_then_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full && wrapped_q);
  c_drain_fence_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_drain_fence);

`ifndef FORMAL
  // REPORT
  int unsigned leaves_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) leaves_q <= 0;
    else if (wake_sq_leave_valid_o) leaves_q <= leaves_q + 1;
  end

  final $display("[%m] %0d entries left in order since the last reset", leaves_q);
`endif

endmodule
