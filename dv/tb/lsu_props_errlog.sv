// Binds the error log APB properties into the testbench.
bind lcr_errlog lcr_errlog_props u_errlog_props (
    .clk_i    (clk_i),
    .presetn_i(presetn_i),
    .psel_i   (psel_i),
    .penable_i(penable_i),
    .pwrite_i (pwrite_i),
    .paddr_i  (paddr_i),
    .pwdata_i (pwdata_i),
    .pstrb_i  (pstrb_i),
    .pprot_i  (pprot_i),
    .pready_o (pready_o),
    .prdata_o (prdata_o),
    .pslverr_o(pslverr_o)
);
