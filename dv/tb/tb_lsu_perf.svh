// LOAD SLOT ACCOUNTING
// Every cycle of the measured window offers one new-load slot per pipe. A slot is useful when its
// pass writes back. Otherwise it is lost, either to a pass that is cancelled in L3 or to a cycle in
// which no pass entered the pipe. The causes are read at the ports: the wakeup names the load in
// L1, so the loads of both pipes in L2 are known, and two of them on one RAM in different rows are
// a sub-bank conflict. The perf probe splits the remaining cancels by replay reason.
typedef struct {
  bit valid;
  longint unsigned pa;
  int bytes;
} slot_load_t;

typedef struct {
  longint unsigned slots;
  longint unsigned writebacks;
  longint unsigned new_issues;
  longint unsigned replay_passes;
  longint unsigned cancels;
  longint unsigned conflict_cancels;
  longint unsigned idle_operand_delay;
  longint unsigned idle_not_picked;
  longint unsigned idle_lq_full;
  longint unsigned idle_sq_full;
  longint unsigned idle_not_dispatched;
} slot_counts_t;

localparam int DISPATCH_REFUSAL_WINDOW = 3;  // dispatch to first issue, plus one
localparam int PASSES_AT_EDGES = 4 * LD_PIPES;  // L0 to L3 at each end of the window

bit slots_counting;
slot_counts_t slot_counts;
slot_load_t load_in_l1[LD_PIPES];
slot_load_t load_in_l2[LD_PIPES];
bit conflict_in_l2[LD_PIPES];
longint unsigned lq_refused_edge;
longint unsigned sq_refused_edge;

function automatic slot_load_t woken_load(rob_idx_t idx);
  slot_load_t load;
  load.valid = 0;
  if (u_rob.rob[idx] == null || u_rob.rob[idx].op == null) return load;
  load.valid = 1;
  load.pa = pa_of(u_rob.rob[idx].op.va());
  load.bytes = u_rob.rob[idx].op.bytes();
  return load;
endfunction

// RAM of a word: bank PA[4:3] and sub-bank set[1:0]. Row: set[5:2], way and PA[5], so two
// words share a row exactly when they share the line and PA[5].
function automatic bit loads_conflict(slot_load_t a, slot_load_t b);
  for (longint unsigned wa = a.pa >> 3; wa <= (a.pa + a.bytes - 1) >> 3; wa++)
  for (longint unsigned wb = b.pa >> 3; wb <= (b.pa + b.bytes - 1) >> 3; wb++) begin
    bit same_ram = wa[1:0] == wb[1:0] && wa[4:3] == wb[4:3];
    bit same_row = (wa >> 2) == (wb >> 2);
    if (same_ram && !same_row) return 1;
  end
  return 0;
endfunction

// An idle slot is charged to the issue model when a ready load was not offered, to the LQ or SQ
// when dispatch was refused for want of entries in the last few cycles, since that also delays
// the loads behind it, and to the issue model's operand delay or empty window otherwise.
function automatic void count_idle_slot(int pipe);
  bit waiting = 0;
  bit ready = 0;
  for (rob_idx_t i = u_rob.head; i != u_rob.tail; i++) begin
    if (u_rob.rob[i] == null || u_rob.rob[i].killed || u_rob.rob[i].op.kind != K_LOAD) continue;
    if (u_rob.rob[i].ld_issued || u_rob.rob[i] == u_rob.ld_offer[0] ||
        u_rob.rob[i] == u_rob.ld_offer[1])
      continue;
    if (u_rob.rob[i].ready_edge < cycle && u_rob.rob[i].dispatch_edge < cycle) ready = 1;
    else waiting = 1;
  end
  if (ready) slot_counts.idle_not_picked++;
  else if (cycle - lq_refused_edge <= DISPATCH_REFUSAL_WINDOW) slot_counts.idle_lq_full++;
  else if (cycle - sq_refused_edge <= DISPATCH_REFUSAL_WINDOW) slot_counts.idle_sq_full++;
  else if (waiting) slot_counts.idle_operand_delay++;
  else slot_counts.idle_not_dispatched++;
endfunction

// Sampled between edges, where the models have made their choices for the cycle.
always @(negedge clk) begin
  if (rst_n) begin
    if (u_rob.group_valid && !disp_ready) begin
      if (lq_free < DISPATCH_W) lq_refused_edge = cycle;
      if (sq_free < DISPATCH_W) sq_refused_edge = cycle;
    end
    if (slots_counting) begin
      for (int p = 0; p < LD_PIPES; p++) begin
        slot_counts.slots++;
        if (!ld_issue_ready[p]) slot_counts.replay_passes++;
        else if (ld_issue_valid[p]) slot_counts.new_issues++;
        else count_idle_slot(p);
        if (ld_wb_valid[p]) slot_counts.writebacks++;
        if (ld_cancel_valid[p]) begin
          slot_counts.cancels++;
          if (conflict_in_l2[p]) slot_counts.conflict_cancels++;
        end
      end
    end
    for (int p = 0; p < LD_PIPES; p++) load_in_l2[p] = load_in_l1[p];
    for (int p = 0; p < LD_PIPES; p++)
    conflict_in_l2[p] = load_in_l2[p].valid && load_in_l2[1-p].valid &&
        loads_conflict(load_in_l2[p], load_in_l2[1-p]);
    for (int p = 0; p < LD_PIPES; p++)
    load_in_l1[p] = ld_wakeup_valid[p] ? woken_load(ld_wakeup_rob_idx[p]) : '{0, 0, 0};
  end else begin
    for (int p = 0; p < LD_PIPES; p++) begin
      load_in_l1[p].valid = 0;
      load_in_l2[p].valid = 0;
      conflict_in_l2[p]   = 0;
    end
  end
end

task automatic start_slot_count();
  slot_counts = '{default: 0};
  slots_counting = 1;
`ifndef LCR_GATES
  u_dut.u_perf_probe.counting = 1;
`else
  fail("the perf probe is not in the netlist");
`endif
endtask

// Prints where every lost load slot went. Cancels that the ports do not explain as a conflict
// of the two load pipes are split by the replay reason that the perf probe saw: a sub-bank
// replay without a conflicting load lost its RAM to the drain.
task automatic report_load_slots();
  longint unsigned bank_replays;
  longint unsigned drain_cancels;
  longint unsigned other_cancels;
  longint unsigned idle;
  longint unsigned lost;
  slots_counting = 0;
`ifndef LCR_GATES
  u_dut.u_perf_probe.counting = 0;
  bank_replays = u_dut.u_perf_probe.replays_by_reason[RP_BANK];
`else
  bank_replays = 0;
`endif
  drain_cancels = (bank_replays > slot_counts.conflict_cancels) ?
      bank_replays - slot_counts.conflict_cancels : 0;
  other_cancels = (slot_counts.cancels > slot_counts.conflict_cancels + drain_cancels) ?
      slot_counts.cancels - slot_counts.conflict_cancels - drain_cancels : 0;
  idle = slot_counts.idle_operand_delay + slot_counts.idle_not_picked + slot_counts.idle_lq_full +
      slot_counts.idle_sq_full + slot_counts.idle_not_dispatched;
  lost = slot_counts.cancels + idle;
  $display("PERF load_slots %0d (writebacks %0d, new issues %0d, replay passes %0d)",
           slot_counts.slots, slot_counts.writebacks, slot_counts.new_issues,
           slot_counts.replay_passes);
  $display("PERF lost_load_slots %0d", lost);
  $display("PERF lost_subbank_conflict %0d", slot_counts.conflict_cancels);
  $display("PERF lost_drain_priority %0d", drain_cancels);
  $display("PERF lost_replay_other %0d", other_cancels);
  $display("PERF lost_lq_full %0d", slot_counts.idle_lq_full);
  $display("PERF lost_sq_full %0d", slot_counts.idle_sq_full);
  $display(
      "PERF lost_issue_model %0d (operand delay %0d, ready load not offered %0d, none dispatched %0d)",
      slot_counts.idle_operand_delay + slot_counts.idle_not_picked + slot_counts.idle_not_dispatched,
      slot_counts.idle_operand_delay, slot_counts.idle_not_picked, slot_counts.idle_not_dispatched);
`ifndef LCR_GATES
  for (int reason = 0; reason < 16; reason++) begin
    lcr_replay_e named = lcr_replay_e'(reason);
    if (u_dut.u_perf_probe.replays_by_reason[reason] > 0)
      $display(
          "PERF replays_with_reason %s %0d",
          named.name(),
          u_dut.u_perf_probe.replays_by_reason[reason]
      );
  end
`endif
  // Every pass ends in a writeback or a cancel, apart from those in the pipe at the window edges.
  check(
      slot_counts.new_issues + slot_counts.replay_passes <=
            slot_counts.writebacks + slot_counts.cancels + PASSES_AT_EDGES &&
            slot_counts.writebacks + slot_counts.cancels <=
            slot_counts.new_issues + slot_counts.replay_passes + PASSES_AT_EDGES,
      $sformatf(
      "load slots: %0d passes entered the pipes, %0d ended in a writeback or cancel",
      slot_counts.new_issues + slot_counts.replay_passes,
      slot_counts.writebacks + slot_counts.cancels
      ));
endtask
