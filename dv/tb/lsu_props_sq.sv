// Leave-order, commit and fence properties of the store queue, bound into the testbench.
module lsu_props_sq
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

  // SHARED CHECKER
  lcr_sq_props u_props (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .flush_valid_i              (flush_valid_i),
      .flush_rob_idx_i            (flush_rob_idx_i),
      .rob_head_i                 (rob_head_i),
      .disp_i                     (disp_i),
      .sq_kill_o                  (sq_kill_o),
      .disp_fire_i                (disp_fire_i),
      .sq_alloc_valid_o           (sq_alloc_valid_o),
      .sq_alloc_idx_o             (sq_alloc_idx_o),
      .sq_free_o                  (sq_free_o),
      .commit_sq_cnt_i            (commit_sq_cnt_i),
      .sq_head_uncommitted_valid_o(sq_head_uncommitted_valid_o),
      .wake_sq_leave_valid_o      (wake_sq_leave_valid_o),
      .wake_sq_leave_idx_o        (wake_sq_leave_idx_o),
      .io_st_valid_o              (io_st_valid_o),
      .io_st_ready_i              (io_st_ready_i),
      .atomic_valid_o             (atomic_valid_o),
      .atomic_done_i              (atomic_done_i),
      .op_done_valid_o            (op_done_valid_o),
      .op_done_o                  (op_done_o),
      .csb_empty_i                (csb_empty_i)
  );

  // LEAVE ORDER
  p_leave_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_sq_leave_valid_o |-> wake_sq_leave_idx_o == u_props.head_q && u_props.committed_q != '0);

  p_kill_uncommitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |sq_kill_o |-> u_props.killed <= u_props.uncommitted_q - COUNT_W'(commit_sq_cnt_i));

  // FENCES
  // The drain check is the cycle before op_done, because the fence's done is registered.
  p_fence_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_props.done_drain_fence |-> $past(
      csb_empty_i && (u_props.committed_now & u_props.store_q) == '0
  ));

  // REPORT
  int unsigned drain_fences_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drain_fences_q <= 0;
    else if (u_props.done_drain_fence) drain_fences_q <= drain_fences_q + 1;
  end

  final $display("[%m] %0d fences done after older stores drained", drain_fences_q);

endmodule

bind lcr_sq lsu_props_sq u_lsu_props_sq (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .flush_valid_i              (flush_valid_i),
    .flush_rob_idx_i            (flush_rob_idx_i),
    .rob_head_i                 (rob_head_i),
    .disp_i                     (disp_i),
    .sq_kill_o                  (sq_kill_o),
    .disp_fire_i                (disp_fire_i),
    .sq_alloc_valid_o           (sq_alloc_valid_o),
    .sq_alloc_idx_o             (sq_alloc_idx_o),
    .sq_free_o                  (sq_free_o),
    .commit_sq_cnt_i            (commit_sq_cnt_i),
    .sq_head_uncommitted_valid_o(sq_head_uncommitted_valid_o),
    .wake_sq_leave_valid_o      (wake_sq_leave_valid_o),
    .wake_sq_leave_idx_o        (wake_sq_leave_idx_o),
    .io_st_valid_o              (io_st_valid_o),
    .io_st_ready_i              (io_st_ready_i),
    .atomic_valid_o             (atomic_valid_o),
    .atomic_done_i              (atomic_done_i),
    .op_done_valid_o            (op_done_valid_o),
    .op_done_o                  (op_done_o),
    .csb_empty_i                (csb_empty_i)
);
