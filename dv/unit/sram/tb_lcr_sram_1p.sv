// Unit testbench of the single-port RAM wrapper.
module tb_lcr_sram_1p;

  localparam int unsigned WATCHDOG_CYCLES = 20_000;
  localparam int unsigned SHAPES = 4;

  logic        clk;
  logic        done        [SHAPES];
  int unsigned checks      [SHAPES];
  int unsigned errors      [SHAPES];
  int unsigned cycles;
  int unsigned checks_sum;
  int unsigned errors_sum;
  logic        all_checked;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // SHAPES
  // Data sub-bank, tag row, a shape that needs depth tiling, and a flop array
  sram_shape_bench #(
      .DEPTH(256),
      .WIDTH(72)
  ) u_data (
      .clk_i   (clk),
      .done_o  (done[0]),
      .checks_o(checks[0]),
      .errors_o(errors[0])
  );

  sram_shape_bench #(
      .DEPTH(64),
      .WIDTH(408)
  ) u_tag (
      .clk_i   (clk),
      .done_o  (done[1]),
      .checks_o(checks[1]),
      .errors_o(errors[1])
  );

  sram_shape_bench #(
      .DEPTH(512),
      .WIDTH(40)
  ) u_deep (
      .clk_i   (clk),
      .done_o  (done[2]),
      .checks_o(checks[2]),
      .errors_o(errors[2])
  );

  sram_shape_bench #(
      .DEPTH(16),
      .WIDTH(32)
  ) u_small (
      .clk_i   (clk),
      .done_o  (done[3]),
      .checks_o(checks[3]),
      .errors_o(errors[3])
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
    wait (done[0] && done[1] && done[2] && done[3]);
    checks_sum  = 0;
    errors_sum  = 0;
    all_checked = 1'b1;
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      checks_sum += checks[shape];
      errors_sum += errors[shape];
      all_checked &= checks[shape] > 0;
    end
    $display("checks: %0d %0d %0d %0d", checks[0], checks[1], checks[2], checks[3]);
    if (errors_sum == 0 && all_checked) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors in %0d checks", errors_sum, checks_sum);
    end
    $finish;
  end

endmodule
