// Binds the store buffer's properties into every instance.
bind lcr_csb lcr_csb_props u_csb_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .wr_valid_i   (wr_valid_i),
    .wr_ready_o   (wr_ready_o),
    .wr_barrier_i (wr_barrier_i),
    .wr_line_i    (wr_line_i),
    .wr_mask_i    (wr_mask_i),
    .wr_word_i    (wr_word_i),
    .wr_after_i   (wr_after_i),
    .drain_valid_o(drain_valid_o),
    .drain_ready_i(drain_ready_i),
    .drain_o      (drain_o),
    .drain_rsp_i  (drain_rsp_i),
    .retry_i      (retry_i),
    .csb_empty_o  (csb_empty_o),
    .any_line_i   ('0),
    .any_byte_i   ('0)
);
