// Throughput figures from inside the LSU that the ports do not show, for the load slot report.
// It observes internal signals, is read only by the throughput test and checks nothing.
module lsu_perf_probe
  import lcr_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input lcr_ld_result_t [ LD_PIPES-1:0] ld_result,
    input logic           [CSB_DEPTH-1:0] csb_valid,
    input logic                           drain_valid,
    input logic                           drain_ready
);

  // The testbench sets the flag for its measured window.
  bit              counting = 0;
  longint unsigned cycles = 0;
  longint unsigned replays = 0;
  longint unsigned replays_by_reason   [16];
  longint unsigned conflict_cycles = 0;
  longint unsigned csb_sum = 0;
  longint unsigned csb_full = 0;
  longint unsigned drains = 0;
  bit              was_counting = 0;

  initial foreach (replays_by_reason[reason]) replays_by_reason[reason] = 0;

  always @(posedge clk_i) begin
    if (counting && rst_ni) begin
      logic conflict;
      cycles++;
      conflict = 1'b0;
      for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
        if (ld_result[pipe].valid && ld_result[pipe].outcome == LD_REPLAY) begin
          replays++;
          replays_by_reason[ld_result[pipe].reason]++;
          conflict |= ld_result[pipe].reason == RP_BANK;
        end
      end
      conflict_cycles += conflict;
      csb_sum += $countones(csb_valid);
      csb_full += &csb_valid;
      drains += drain_valid && drain_ready;
    end
    if (was_counting && !counting && cycles > 0) begin
      $display("PERF subbank_replay_cycles_share %.3f", real'(conflict_cycles) / cycles);
      $display("PERF csb_occupancy_mean %.2f of %0d", real'(csb_sum) / cycles, CSB_DEPTH);
      $display("PERF csb_full_share %.3f", real'(csb_full) / cycles);
      $display("PERF drain_lines_per_cycle %.3f", real'(drains) / cycles);
    end
    was_counting = counting;
  end

endmodule

`ifndef LCR_GATES
bind lcr_lsu lsu_perf_probe u_perf_probe (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ld_result  (ld_result),
    .csb_valid  (u_csb.valid_q),
    .drain_valid(drain_valid),
    .drain_ready(drain_ready)
);
`endif
