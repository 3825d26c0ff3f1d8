// Proof harness of the store queue with its properties.
module lcr_sq_top
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_valid_i,
    input rob_idx_t flush_rob_idx_i,
    input rob_idx_t rob_head_i,
    input lcr_disp_t [DISPATCH_W-1:0] disp_i,
    input logic disp_fire_i,
    input sq_idx_t info_idx_i,
    input logic addr_wr_valid_i,
    input sq_idx_t addr_wr_idx_i,
    input pa_t addr_wr_pa_i,
    input lcr_size_e addr_wr_size_i,
    input logic addr_wr_fault_i,
    input logic addr_wr_io_i,
    input logic addr_wr_split_i,
    input logic addr_wr_high_i,
    input logic std_issue_valid_i,
    input lcr_std_issue_t std_issue_i,
    input logic [$clog2(COMMIT_SQ_W+1)-1:0] commit_sq_cnt_i,
    input logic atomic_done_i,
    input lcr_fwd_req_t [LD_PIPES-1:0] fwd_req_i,
    input logic [LD_PIPES-1:0][LINE_BYTES-1:0] fwd_grp_mask_i,
    input logic csb_empty_i,
    input logic csb_wr_ready_i,
    input logic io_st_ready_i,
    input logic io_st_denied_i
);

  logic [SQ_DEPTH-1:0] sq_kill;
  logic [DISPATCH_W-1:0] sq_alloc_valid;
  sq_idx_t [DISPATCH_W-1:0] sq_alloc_idx;
  sq_idx_t [DISPATCH_W-1:0] sq_tail_at_slot;
  logic [SQ_CNT_W-1:0] sq_free;
  lcr_op_e info_op;
  lcr_size_e info_size;
  rob_idx_t info_rob_idx;
  lcr_amo_e info_amo;
  logic info_aq;
  logic info_rl;
  logic std_issue_ready;
  logic [1:0] st_done_valid;
  lcr_st_done_t [1:0] st_done;
  logic sq_head_uncommitted_valid;
  sq_idx_t sq_head_uncommitted_idx;
  rob_idx_t sq_head_uncommitted_rob_idx;
  logic sq_head_uncommitted_addr_done;
  logic atomic_valid;
  lcr_op_e atomic_op;
  lcr_amo_e atomic_amo;
  lcr_size_e atomic_size;
  pa_t atomic_pa;
  logic atomic_fault;
  logic atomic_data_valid;
  xword_t atomic_data;
  logic atomic_poison;
  lcr_fwd_rsp_t [LD_PIPES-1:0] fwd_rsp;
  logic op_done_valid;
  lcr_op_done_t op_done;
  logic fence_block_valid;
  rob_idx_t fence_block_rob;
  logic stores_drained;
  logic wake_sq_data_valid;
  sq_idx_t wake_sq_data_idx;
  logic wake_sq_leave_valid;
  sq_idx_t wake_sq_leave_idx;
  logic wake_fence_done;
  logic csb_wr_valid;
  logic csb_wr_barrier;
  logic [LINE_ADDR_W-1:0] csb_wr_line;
  logic [LINE_BYTES-1:0] csb_wr_mask;
  csb_word_t csb_wr_word;
  logic csb_wr_poison;
  logic csb_wr_after;
  logic io_st_valid;
  logic io_st_ack;
  rob_idx_t io_st_rob_idx;
  logic io_denied_valid;
  sq_idx_t io_denied_idx;
  pa_t io_st_pa;
  lcr_size_e io_st_size;
  xword_t io_st_data;
  logic io_st_poison;

  lcr_sq u_sq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_valid_i(flush_valid_i),
      .flush_rob_idx_i(flush_rob_idx_i),
      .rob_head_i(rob_head_i),
      .sq_kill_o(sq_kill),
      .disp_i(disp_i),
      .disp_fire_i(disp_fire_i),
      .sq_alloc_valid_o(sq_alloc_valid),
      .sq_alloc_idx_o(sq_alloc_idx),
      .sq_tail_at_slot_o(sq_tail_at_slot),
      .sq_free_o(sq_free),
      .info_idx_i(info_idx_i),
      .info_op_o(info_op),
      .info_size_o(info_size),
      .info_rob_idx_o(info_rob_idx),
      .info_amo_o(info_amo),
      .info_aq_o(info_aq),
      .info_rl_o(info_rl),
      .addr_wr_valid_i(addr_wr_valid_i),
      .addr_wr_idx_i(addr_wr_idx_i),
      .addr_wr_pa_i(addr_wr_pa_i),
      .addr_wr_size_i(addr_wr_size_i),
      .addr_wr_fault_i(addr_wr_fault_i),
      .addr_wr_io_i(addr_wr_io_i),
      .addr_wr_split_i(addr_wr_split_i),
      .addr_wr_high_i(addr_wr_high_i),
      .std_issue_valid_i(std_issue_valid_i),
      .std_issue_ready_o(std_issue_ready),
      .std_issue_i(std_issue_i),
      .st_done_valid_o(st_done_valid),
      .st_done_o(st_done),
      .commit_sq_cnt_i(commit_sq_cnt_i),
      .sq_head_uncommitted_valid_o(sq_head_uncommitted_valid),
      .sq_head_uncommitted_idx_o(sq_head_uncommitted_idx),
      .sq_head_uncommitted_rob_idx_o(sq_head_uncommitted_rob_idx),
      .sq_head_uncommitted_addr_done_o(sq_head_uncommitted_addr_done),
      .atomic_valid_o(atomic_valid),
      .atomic_op_o(atomic_op),
      .atomic_amo_o(atomic_amo),
      .atomic_size_o(atomic_size),
      .atomic_pa_o(atomic_pa),
      .atomic_fault_o(atomic_fault),
      .atomic_data_valid_o(atomic_data_valid),
      .atomic_data_o(atomic_data),
      .atomic_poison_o(atomic_poison),
      .atomic_done_i(atomic_done_i),
      .fwd_req_i(fwd_req_i),
      .fwd_rsp_o(fwd_rsp),
      .fwd_data_o(),
      .fwd_grp_mask_i(fwd_grp_mask_i),
      .fwd_grp_overlap_o(),
      .op_done_valid_o(op_done_valid),
      .op_done_o(op_done),
      .fence_block_valid_o(fence_block_valid),
      .fence_block_rob_o(fence_block_rob),
      .stores_drained_o(stores_drained),
      .wake_sq_data_valid_o(wake_sq_data_valid),
      .wake_sq_data_idx_o(wake_sq_data_idx),
      .wake_sq_leave_valid_o(wake_sq_leave_valid),
      .wake_sq_leave_idx_o(wake_sq_leave_idx),
      .wake_fence_done_o(wake_fence_done),
      .csb_empty_i(csb_empty_i),
      .csb_wr_valid_o(csb_wr_valid),
      .csb_wr_ready_i(csb_wr_ready_i),
      .csb_wr_barrier_o(csb_wr_barrier),
      .csb_wr_line_o(csb_wr_line),
      .csb_wr_mask_o(csb_wr_mask),
      .csb_wr_word_o(csb_wr_word),
      .csb_wr_poison_o(csb_wr_poison),
      .csb_wr_after_o(csb_wr_after),
      .io_st_valid_o(io_st_valid),
      .io_st_ready_i(io_st_ready_i),
      .io_st_denied_i(io_st_denied_i),
      .io_st_ack_o(io_st_ack),
      .io_st_rob_idx_o(io_st_rob_idx),
      .io_denied_valid_o(io_denied_valid),
      .io_denied_idx_o(io_denied_idx),
      .io_st_pa_o(io_st_pa),
      .io_st_size_o(io_st_size),
      .io_st_data_o(io_st_data),
      .io_st_poison_o(io_st_poison)
  );

  lcr_sq_props u_sq_props (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_valid_i(flush_valid_i),
      .flush_rob_idx_i(flush_rob_idx_i),
      .rob_head_i(rob_head_i),
      .disp_i(disp_i),
      .sq_kill_o(sq_kill),
      .disp_fire_i(disp_fire_i),
      .sq_alloc_valid_o(sq_alloc_valid),
      .sq_alloc_idx_o(sq_alloc_idx),
      .sq_free_o(sq_free),
      .commit_sq_cnt_i(commit_sq_cnt_i),
      .sq_head_uncommitted_valid_o(sq_head_uncommitted_valid),
      .wake_sq_leave_valid_o(wake_sq_leave_valid),
      .wake_sq_leave_idx_o(wake_sq_leave_idx),
      .io_st_valid_o(io_st_valid),
      .io_st_ready_i(io_st_ready_i),
      .atomic_valid_o(atomic_valid),
      .atomic_done_i(atomic_done_i),
      .op_done_valid_o(op_done_valid),
      .op_done_o(op_done),
      .csb_empty_i(csb_empty_i)
  );

endmodule
