// Unit testbench of the (72,64) and (51,44) SECDED codecs.
module tb_lcr_ecc;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic        clk;
  logic        done_data;
  logic        done_tag;
  int unsigned checks_data;
  int unsigned checks_tag;
  int unsigned errors_data;
  int unsigned errors_tag;
  int unsigned cycles;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // BENCHES
  ecc_code_bench #(
      .DATA_W(64)
  ) u_data (
      .clk_i   (clk),
      .done_o  (done_data),
      .checks_o(checks_data),
      .errors_o(errors_data)
  );

  ecc_code_bench #(
      .DATA_W(44)
  ) u_tag (
      .clk_i   (clk),
      .done_o  (done_tag),
      .checks_o(checks_tag),
      .errors_o(errors_tag)
  );

  // WATCHDOG
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog expired after %0d cycles", WATCHDOG_CYCLES);
      end
    end
  end

  // VERDICT
  initial begin
    wait (done_data && done_tag);
    $display("checks: %0d on (72,64), %0d on (51,44)", checks_data, checks_tag);
    if (errors_data + errors_tag == 0 && checks_data > 0 && checks_tag > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors_data + errors_tag);
    end
    $finish;
  end

endmodule
