// Proof harness of the error log with its APB properties.
module lcr_errlog_top
  import lcr_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              presetn_i,
    input logic                              psel_i,
    input logic                              penable_i,
    input logic                              pwrite_i,
    input logic           [  APB_ADDR_W-1:0] paddr_i,
    input logic           [  APB_DATA_W-1:0] pwdata_i,
    input logic           [APB_DATA_W/8-1:0] pstrb_i,
    input logic           [             2:0] pprot_i,
    input lcr_err_event_t [   ERR_PORTS-1:0] event_i
);

  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;
  logic                  err_irq;

  lcr_errlog u_errlog (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .presetn_i(presetn_i),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .pready_o (pready),
      .prdata_o (prdata),
      .pslverr_o(pslverr),
      .err_irq_o(err_irq),
      .event_i  (event_i)
  );

  lcr_errlog_props u_errlog_props (
      .clk_i    (clk_i),
      .presetn_i(presetn_i),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .pready_o (pready),
      .prdata_o (prdata),
      .pslverr_o(pslverr)
  );

endmodule
