// Throughput figures from inside the LSU for the throughput test, which the ports do not show.
module lsu_perf_probe
  import lcr_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic           [ LD_PIPES-1:0] ld_issue_valid_i,
    input logic           [ LD_PIPES-1:0] ld_issue_ready_o,
    input lcr_ld_result_t [ LD_PIPES-1:0] ld_result,
    input logic           [CSB_DEPTH-1:0] csb_valid,
    input logic                           drain_valid,
    input logic                           drain_ready
);

  // The window matches the throughput test: 200 cycles after its 90,000 operations are queued.
  localparam int unsigned WINDOW = 20_000;

  bit enabled;
  longint unsigned start = 0;
  longint unsigned cycles = 0;
  longint unsigned counted = 0;
  longint unsigned loads = 0;
  longint unsigned bank_replays = 0;
  longint unsigned conflict_cycles = 0;
  longint unsigned csb_sum = 0;
  longint unsigned csb_full = 0;
  longint unsigned drains = 0;

  initial enabled = $test$plusargs("perf_probe");

  always @(posedge clk_i) begin
    if (enabled && rst_ni) begin
      cycles++;
      if (start == 0 && lsu_tb_pkg::program_ops.size() > 90_000) start = cycles + 200;
      if (start != 0 && cycles >= start && counted < WINDOW) begin
        logic conflict;
        counted++;
        conflict = 1'b0;
        for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
          loads += ld_issue_valid_i[pipe] && ld_issue_ready_o[pipe];
          if (ld_result[pipe].valid && ld_result[pipe].outcome == LD_REPLAY &&
              ld_result[pipe].reason == RP_BANK) begin
            bank_replays++;
            conflict = 1'b1;
          end
        end
        conflict_cycles += conflict;
        csb_sum += $countones(csb_valid);
        csb_full += &csb_valid;
        drains += drain_valid && drain_ready;
        if (counted == WINDOW) begin
          $display("PERF subbank_conflict_cycles_share %.3f", real'(conflict_cycles) / WINDOW);
          $display("PERF bank_replays_per_load %.3f", real'(bank_replays) / real'(loads));
          $display("PERF csb_occupancy_mean %.2f of %0d", real'(csb_sum) / WINDOW, CSB_DEPTH);
          $display("PERF csb_full_share %.3f", real'(csb_full) / WINDOW);
          $display("PERF drain_lines_per_cycle %.3f", real'(drains) / WINDOW);
        end
      end
    end
  end

endmodule

bind lcr_lsu lsu_perf_probe u_perf_probe (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ld_issue_valid_i(ld_issue_valid_i),
    .ld_issue_ready_o(ld_issue_ready_o),
    .ld_result       (ld_result),
    .csb_valid       (u_csb.valid_q),
    .drain_valid     (drain_valid),
    .drain_ready     (drain_ready)
);
