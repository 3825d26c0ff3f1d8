// APB4 requester model for the error log port.
module lsu_apb
  import lcr_pkg::*;
  import lsu_tb_pkg::*;
(
    input logic clk_i,
    input logic presetn_i,

    output logic                    psel_o,
    output logic                    penable_o,
    output logic                    pwrite_o,
    output logic [  APB_ADDR_W-1:0] paddr_o,
    output logic [  APB_DATA_W-1:0] pwdata_o,
    output logic [APB_DATA_W/8-1:0] pstrb_o,
    output logic [             2:0] pprot_o,
    input  logic                    pready_i,
    input  logic [  APB_DATA_W-1:0] prdata_i,
    input  logic                    pslverr_i,
    input  logic                    err_irq_i
);

  bit irq_allowed;  // set by tests that inject uncorrectable errors
  int unsigned transfers;
  int unsigned back_to_back;  // transfers whose setup phase followed an access phase at once
  time ended_at = -1;  // time of the last transfer's closing edge

  initial begin
    psel_o = 0;
    penable_o = 0;
    pwrite_o = 0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // IDLE CHECKS
  always @(posedge clk_i) begin
    if (!presetn_i) begin
      check(!pready_i && !err_irq_i, "APB port ready or interrupt raised in reset");
    end else if (!irq_allowed) begin
      check(!err_irq_i, "error interrupt without an injected uncorrectable error");
    end
  end

  // TRANSFERS
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, input logic [2:0] prot,
                          output logic [APB_DATA_W-1:0] rdata, output logic error);
    // A transfer that follows another at once starts one cycle later. Verilator keeps the first of two
    // non-blocking writes of one variable in a time step, so the closing psel_o <= 0 would win over the
    // next setup. Back-to-back transfers go through burst, which closes only after its last one.
    if (ended_at == $time) @(posedge clk_i);
    psel_o <= 1;
    penable_o <= 0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= wdata;
    pstrb_o <= write ? '1 : '0;
    pprot_o <= prot;
    @(posedge clk_i);
    penable_o <= 1;
    do @(posedge clk_i); while (!pready_i);
    rdata = prdata_i;
    error = pslverr_i;
    psel_o <= 0;
    penable_o <= 0;
    ended_at = $time;
    transfers++;
  endtask

  // Transfers with no idle cycle between them. The caller checks the responses at the port.
  task automatic burst(input apb_request_t requests[$]);
    if (requests.size() == 0) return;
    if (ended_at == $time) @(posedge clk_i);
    foreach (requests[i]) begin
      psel_o <= 1;
      penable_o <= 0;
      pwrite_o <= requests[i].write;
      paddr_o <= requests[i].addr;
      pwdata_o <= requests[i].wdata;
      pstrb_o <= requests[i].strb;
      pprot_o <= requests[i].prot;
      @(posedge clk_i);
      penable_o <= 1;
      do @(posedge clk_i); while (!pready_i);
      transfers++;
      if (i > 0) back_to_back++;
    end
    psel_o <= 0;
    penable_o <= 0;
    ended_at = $time;
  endtask

  task automatic read_expect(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                             input bit error_expected);
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    transfer(0, addr, '0, 3'b001, rdata, error);
    check(error == error_expected && (error || rdata == value), $sformatf(
          "APB read of %h: data %h error %b, expected %h error %b",
          addr,
          rdata,
          error,
          value,
          error_expected
          ));
  endtask

endmodule
