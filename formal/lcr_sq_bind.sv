// Binds the store queue's properties into every instance.
bind lcr_sq lcr_sq_props u_sq_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_valid_i(flush_valid_i),
    .flush_rob_idx_i(flush_rob_idx_i),
    .rob_head_i(rob_head_i),
    .disp_i(disp_i),
    .sq_kill_o(sq_kill_o),
    .disp_fire_i(disp_fire_i),
    .sq_alloc_valid_o(sq_alloc_valid_o),
    .sq_alloc_idx_o(sq_alloc_idx_o),
    .sq_free_o(sq_free_o),
    .commit_sq_cnt_i(commit_sq_cnt_i),
    .sq_head_uncommitted_valid_o(sq_head_uncommitted_valid_o),
    .wake_sq_leave_valid_o(wake_sq_leave_valid_o),
    .wake_sq_leave_idx_o(wake_sq_leave_idx_o),
    .io_st_valid_o(io_st_valid_o),
    .io_st_ready_i(io_st_ready_i),
    .atomic_valid_o(atomic_valid_o),
    .atomic_done_i(atomic_done_i)
);
