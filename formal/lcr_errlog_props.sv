// APB response and count properties of the error log.
module lcr_errlog_props
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic presetn_i,

    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [  APB_ADDR_W-1:0] paddr_i,
    input logic [  APB_DATA_W-1:0] pwdata_i,
    input logic [APB_DATA_W/8-1:0] pstrb_i,
    input logic [             2:0] pprot_i,
    input logic                    pready_o,
    input logic [  APB_DATA_W-1:0] prdata_o,
    input logic                    pslverr_o
);

  localparam logic [APB_ADDR_W-1:0] CE_COUNT_ADDR = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] UE_COUNT_ADDR = 12'h010;

  logic access;
  logic setup;

  assign setup  = psel_i && !penable_i;
  assign access = psel_i && penable_i;

  // APB REQUESTER
`ifdef FORMAL
  logic reset_seen_q = 1'b0;
  always_ff @(posedge clk_i) reset_seen_q <= 1'b1;
  m_reset_first :
  assume property (@(posedge clk_i) presetn_i == reset_seen_q);

  logic                    setup_q;
  logic                    write_q;
  logic [  APB_ADDR_W-1:0] addr_q;
  logic [  APB_DATA_W-1:0] wdata_q;
  logic [APB_DATA_W/8-1:0] strb_q;
  logic [             2:0] prot_q;

  always_ff @(posedge clk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      setup_q <= 1'b0;
      write_q <= 1'b0;
      addr_q  <= '0;
      wdata_q <= '0;
      strb_q  <= '0;
      prot_q  <= '0;
    end else begin
      setup_q <= setup;
      write_q <= pwrite_i;
      addr_q  <= paddr_i;
      wdata_q <= pwdata_i;
      strb_q  <= pstrb_i;
      prot_q  <= pprot_i;
    end
  end

  // A setup phase is followed by its access phase with the same request, and nothing is selected in reset.
  m_idle_in_reset :
  assume property (@(posedge clk_i) presetn_i || !psel_i);
  m_access_after_setup :
  assume property (@(posedge clk_i) !penable_i || (psel_i && setup_q));
  m_setup_then_access :
  assume property (@(posedge clk_i) !setup_q || !presetn_i || (access && pwrite_i == write_q &&
      paddr_i == addr_q && pwdata_i == wdata_q && pstrb_i == strb_q && pprot_i == prot_q));
`endif

  // LAST COUNT READ
  logic                  ce_read;
  logic                  ue_read;
  logic                  ce_write;
  logic                  ue_write;
  logic                  ce_seen_q;
  logic                  ue_seen_q;
  logic [APB_DATA_W-1:0] ce_last_q;
  logic [APB_DATA_W-1:0] ue_last_q;

  assign ce_read  = access && !pwrite_i && paddr_i == CE_COUNT_ADDR && pprot_i[0];
  assign ue_read  = access && !pwrite_i && paddr_i == UE_COUNT_ADDR && pprot_i[0];
  assign ce_write = access && pwrite_i && paddr_i == CE_COUNT_ADDR && pprot_i[0];
  assign ue_write = access && pwrite_i && paddr_i == UE_COUNT_ADDR && pprot_i[0];

  always_ff @(posedge clk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      ce_seen_q <= 1'b0;
      ue_seen_q <= 1'b0;
      ce_last_q <= '0;
      ue_last_q <= '0;
    end else begin
      if (ce_write) ce_seen_q <= 1'b0;
      else if (ce_read) ce_seen_q <= 1'b1;
      if (ue_write) ue_seen_q <= 1'b0;
      else if (ue_read) ue_seen_q <= 1'b1;
      if (ce_read) ce_last_q <= prdata_o;
      if (ue_read) ue_last_q <= prdata_o;
    end
  end

  // PROPERTIES
  a_ready_in_reset :
  assert property (@(posedge clk_i) presetn_i || !pready_o);

  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!presetn_i) !access || pready_o);

  a_prot_error :
  assert property (@(posedge clk_i) disable iff (!presetn_i) !(access && !pprot_i[0]) || pslverr_o);

  a_error_data_zero :
  assert property (@(posedge clk_i) disable iff (!presetn_i)
      !(access && (pslverr_o || pwrite_i)) || prdata_o == '0);

  a_count_read_ok :
  assert property (@(posedge clk_i) disable iff (!presetn_i) !(ce_read || ue_read) || !pslverr_o);

  // A count read again without a write in between is no smaller.
  a_ce_count_monotone :
  assert property (@(posedge clk_i) disable iff (!presetn_i)
      !(ce_read && ce_seen_q) || prdata_o >= ce_last_q);

  a_ue_count_monotone :
  assert property (@(posedge clk_i) disable iff (!presetn_i)
      !(ue_read && ue_seen_q) || prdata_o >= ue_last_q);

`ifndef FORMAL
  // REPORT
  int unsigned count_reads_q;

  always_ff @(posedge clk_i or negedge presetn_i) begin
    if (!presetn_i) count_reads_q <= 0;
    else if (ce_read || ue_read) count_reads_q <= count_reads_q + 1;
  end

  final $display("[%m] %0d count reads checked since the last reset", count_reads_q);
`endif

endmodule
