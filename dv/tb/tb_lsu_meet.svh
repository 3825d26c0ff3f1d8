// TESTS OF REQUESTS THAT MEET IN ONE CYCLE
// Uncached messages on the acquire channel, counted for the grant and flush test
longint unsigned uncached_gets;
longint unsigned uncached_puts;

always @(posedge clk)
  if (rst_n && acq_valid && acq_ready) begin
    if (acq.op == ACQ_GET) uncached_gets++;
    if (acq.op == ACQ_PUT) uncached_puts++;
  end

// A non-speculative grant in the cycle of a flush that kills the granted op, as when the ROB takes an
// interrupt in that cycle. The ROB model does so at half of its grants. The grant is void, so every atomic,
// uncached access and vector store runs once, after its refetch. Each uncached access sends exactly one
// message, and the atomics and the final memory match the reference model.
task automatic test_grant_flush(int rounds);
  // verilator no_inline_task
  int io_loads = 0;
  int io_stores = 0;
  longint unsigned gets_before;
  longint unsigned puts_before;
  map_vec();
  u_rob.grant_flush_pct = 50;
  u_rob.nonspec_delay_max = 3;
  gets_before = uncached_gets;
  puts_before = uncached_puts;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned va = DATA_VA + 4096 * (round % 4) + 'h200 + 8 * urange(0, 7);
    longint unsigned io_va = IO_VA + 'h300 + 8 * (round % 16);
    longint unsigned vec_va = VEC_VA + 'h100 * (round % 16);
    lcr_amo_e func = lcr_amo_e'(urange(0, 8));
    int bytes = chance(50) ? 8 : 4;
    case (round % 5)
      0: void'(amo(func, va, bytes, {$urandom, $urandom}, chance(30), chance(30)));
      1: begin
        void'(lr(va, 8));
        void'(sc(va, 8, {$urandom, $urandom}));
      end
      2: begin
        void'(load(io_va, 8));
        io_loads++;
      end
      3: begin
        void'(store(io_va, 8, {$urandom, $urandom}));
        io_stores++;
      end
      default: void'(vop(1, VMODE_UNIT, 0, 0, 32, vec_va, 8, 0, 1, 0, 0, 0, 0, 0, 1, 0));
    endcase
    if (chance(30)) random_ops(2);
  end
  wait_idle("non-speculative ops flushed at their grant");
  u_rob.grant_flush_pct = 0;
  $display(
      "grants with a flush: %0d AMO, %0d LR, %0d SC, %0d uncached load, %0d uncached store, %0d vector store",
      u_rob.grants_flushed[K_AMO], u_rob.grants_flushed[K_LR], u_rob.grants_flushed[K_SC],
      u_rob.grants_flushed[K_LOAD], u_rob.grants_flushed[K_STORE], u_rob.grants_flushed[K_VSTORE]);
  expect_reached("grant and flush of an AMO", 0, u_rob.grants_flushed[K_AMO]);
  expect_reached("grant and flush of an LR", 0, u_rob.grants_flushed[K_LR]);
  expect_reached("grant and flush of an SC", 0, u_rob.grants_flushed[K_SC]);
  expect_reached("grant and flush of an uncached load", 0, u_rob.grants_flushed[K_LOAD]);
  expect_reached("grant and flush of an uncached store", 0, u_rob.grants_flushed[K_STORE]);
  expect_reached("grant and flush of a vector store", 0, u_rob.grants_flushed[K_VSTORE]);
  check(uncached_gets - gets_before == io_loads, $sformatf(
        "%0d uncached gets for %0d uncached loads", uncached_gets - gets_before, io_loads));
  check(uncached_puts - puts_before == io_stores, $sformatf(
        "%0d uncached puts for %0d uncached stores", uncached_puts - puts_before, io_stores));
  vec_report();
  drain_and_compare();
endtask

// HELPERS
function automatic int seq_of_lq(lq_idx_t idx);
  for (int i = 0; i < 256; i++)
  if (u_rob.rob[i] != null && !u_rob.rob[i].killed && u_rob.rob[i].is_lq && u_rob.rob[i].lq_idx == idx &&
      u_rob.rob[i].op != null)
    return u_rob.rob[i].op.seq;
  return -1;
endfunction

function automatic int sq_idx_of(ref_op op);
  for (int i = 0; i < 256; i++)
  if (u_rob.rob[i] != null && !u_rob.rob[i].killed && u_rob.rob[i].is_sq && u_rob.rob[i].op == op)
    return int'(u_rob.rob[i].sq_idx);
  return -1;
endfunction

// SPLIT STORE AT A FULL CSB
// Moves and the leave wake of one split store, its refused high half, and the first store wait of each load
// that names it
int split_sq_idx = -1;
longint unsigned split_low_move_cycle;
longint unsigned split_leave_cycle;
int unsigned split_high_refused;
longint unsigned split_wait_cycle[int];
longint unsigned pass_after_leave_cycle[int];
longint unsigned last_wb_cycle[int];

always @(posedge clk) begin
`ifndef LCR_GATES
  if (rst_n && split_sq_idx >= 0) begin
    if (u_dut.sq_csb_wr_valid && int'(u_dut.u_sq.head_q) == split_sq_idx) begin
      if (!u_dut.sq_csb_wr_after && u_dut.csb_wr_ready && split_low_move_cycle == 0)
        split_low_move_cycle = cycle;
      if (u_dut.sq_csb_wr_after && !u_dut.csb_wr_ready) split_high_refused++;
    end
    if (u_dut.wake.sq_leave_valid && int'(u_dut.wake.sq_leave_idx) == split_sq_idx &&
        split_leave_cycle == 0)
      split_leave_cycle = cycle;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (u_dut.ld_result[p].valid) begin
        automatic lcr_ld_result_t result = u_dut.ld_result[p];
        automatic int seq = seq_of_lq(result.lq_idx);
        automatic bit waits = result.outcome == LD_REPLAY && result.reason == RP_STORE;
        waits = waits && int'(result.wake_tag) == split_sq_idx;
        if (seq >= 0 && waits && !split_wait_cycle.exists(seq)) split_wait_cycle[seq] = cycle;
        if (seq >= 0 && split_leave_cycle != 0 && !pass_after_leave_cycle.exists(seq))
          pass_after_leave_cycle[seq] = cycle;
      end
    end
  end
`endif
  if (rst_n)
    for (int p = 0; p < LD_PIPES; p++)
    if (ld_wb_valid[p] && u_rob.rob[ld_wb[p].rob_idx] != null &&
        u_rob.rob[ld_wb[p].rob_idx].op != null && !u_rob.rob[ld_wb[p].rob_idx].wrong_path)
      last_wb_cycle[u_rob.rob[ld_wb[p].rob_idx].op.seq] = cycle;
end

// Fifteen committed stores to lines outside the L1 wait in the CSB for 300-cycle grants, so a line-crossing
// store that commits behind them, once the last of them has its late data, puts its low half into the last free entry, and its high half waits at the
// SQ head until a drain frees one. Younger loads read the high half's bytes in full and overlap each half in
// part. The full one forwards from the SQ. The partial ones wait on the store's entry while its low half
// moves, and the one leave wake, which comes after the high half's move, must wake them at once. Load values
// and final memory are checked against the reference model.
task automatic test_split_csb_full(int rounds);
  // verilator no_inline_task
  int unsigned refused_rounds = 0;
  int unsigned waited_across = 0;
  map_sv39();
  grant_latency = 300;
  commit_width_pct = 100;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned low_va = fresh_line();
    longint unsigned high_va = fresh_line();
    int low_bytes = urange(1, 7);
    int covered_bytes = (8 - low_bytes >= 4) ? 4 : (8 - low_bytes >= 2) ? 2 : 1;
    ref_op last;
    ref_op split;
    ref_op partial[2];
    void'(load(low_va - 4096, 8, 0, 0, 0));  // the page is translated before the stores
    wait_idle("translating the page");
    for (int s = 0; s < 15; s++)
    last = store(fresh_line() + 8 * (s % 8), 8, {$urandom, $urandom}, 1, 0);
    last.data_delay = 80;  // the loads search the split store before it commits
    split = store(high_va - low_bytes, 8, {$urandom, $urandom}, 1, 0);
    void'(load(high_va, covered_bytes, 0, 12, 0));
    partial[0] = load(high_va, 8, 0, 12, 0);
    partial[1] = load(low_va + 56, 8, 0, 12, 0);
    split_sq_idx = -1;
    split_low_move_cycle = 0;
    split_leave_cycle = 0;
    split_high_refused = 0;
    split_wait_cycle.delete();
    pass_after_leave_cycle.delete();
    fork
      begin
        while (sq_idx_of(split) < 0) @(posedge clk);
        split_sq_idx = sq_idx_of(split);
      end
      wait_idle("a split store behind a full CSB");
    join
    if (split_high_refused > 0) refused_rounds++;
    check(split_low_move_cycle != 0 && split_leave_cycle > split_low_move_cycle, $sformatf(
          "round %0d: split store moves not seen (low half %0d, leave %0d)",
          round,
          split_low_move_cycle,
          split_leave_cycle
          ));
    foreach (partial[k]) begin
      automatic int seq = partial[k].seq;
      automatic string name = partial[k].text();
      automatic bit late = last_wb_cycle.exists(seq) && last_wb_cycle[seq] > split_leave_cycle;
      automatic bit prompt = pass_after_leave_cycle.exists(seq);
      prompt = prompt && pass_after_leave_cycle[seq] - split_leave_cycle <= 20;
      check(late, $sformatf("round %0d: %s wrote back before the store left the SQ", round, name));
      if (split_wait_cycle.exists(seq) && split_wait_cycle[seq] < split_low_move_cycle) begin
        waited_across++;
        check(prompt, $sformatf(
              "round %0d: %s made no pass within 20 cycles of the wake", round, name));
      end
    end
    split_sq_idx = -1;
  end
  grant_latency = 40;
  $display(
      "split store at a full CSB: high half refused in %0d of %0d rounds, %0d loads waited across",
      refused_rounds, rounds, waited_across);
  expect_reached("high half refused by a full CSB", 0, refused_rounds);
  expect_reached("load waiting on a split store across its low half's move", 0, waited_across);
  drain_and_compare();
endtask

// LR HOLD HANDOFF
// Cycles in which an atomic's tag check result ends the LR hold of its own line while a probe of that line
// waits in the L1. In the next cycle the atomic must pin the line, and in neither cycle may the probe be
// offered to the control pipe.
int unsigned handoffs_with_probe;
int unsigned handoff_gaps;
int handoff_seqs[$];
bit handoff_next;
logic [LINE_ADDR_W-1:0] handoff_line;

`ifndef LCR_GATES
always @(posedge clk) begin
  if (!rst_n) handoff_next = 0;
  else begin
    if (handoff_next) begin
      handoff_next = 0;
      if (!(u_dut.u_dc.u_amo.pin_valid_o[0] && u_dut.u_dc.u_amo.pin_line_o[0] == handoff_line) ||
          u_dut.u_dc.u_link.ctrl_valid_o)
        handoff_gaps++;
    end
    if (u_dut.u_dc.u_amo.hold_q != 0 && u_dut.u_dc.u_amo.pending_q[1] && u_dut.u_dc.u_amo.result_hit_i &&
        u_dut.u_dc.u_amo.op_q.line == u_dut.u_dc.u_amo.hold_line_q && u_dut.u_dc.probe_wait &&
        u_dut.u_dc.probe_line == u_dut.u_dc.u_amo.hold_line_q) begin
      handoffs_with_probe++;
      if (u_dut.u_dc.u_link.ctrl_valid_o) handoff_gaps++;
      handoff_next = 1;
      handoff_line = u_dut.u_dc.u_amo.hold_line_q;
      handoff_seqs.push_back(seq_of_rob(u_dut.u_amo.rob_q));
    end
  end
end
`endif

// Probe answers by line, and cycles in which a probe keeps an atomic's tag check back
longint unsigned pack_cycle[longint unsigned];
int unsigned atomic_checks_blocked;

always @(posedge clk) begin
  if (rst_n) begin
    if (pack_valid && pack_ready) pack_cycle[longint'(pack.line)] = cycle;
`ifndef LCR_GATES
    if (u_dut.u_dc.u_amo.state_q == 4'd1 && u_dut.u_dc.check_blocked) atomic_checks_blocked++;
`endif
  end
end

// An LR and an SC of one word of a line held in M, with a probe to I of the line. In even rounds the probe
// arrives 0 to 7 cycles after the LR's op_done and the SC's grant comes 0 to 80 cycles after its request, so
// the SC's tag check falls anywhere in the 64-cycle hold or after it. In odd rounds the probe arrives 0 to 7
// cycles after the SC's grant, around the cycle in which its check ends the hold. An SC whose check ends the
// hold while the probe waits must keep the line from the hold into its own pin and succeed, and the probe then
// takes the SC's data. An SC granted after the hold ran out fails, which the reference model expects. Every
// eighth round has an AMOADD of the word in place of the SC, with the probe waiting from the LR's op_done. The
// probe keeps the AMO's check back, so the AMO must finish after the probe's answer.
task automatic test_lr_hold_handoff(int rounds);
  // verilator no_inline_task
  int unsigned start_handoffs = handoffs_with_probe;
  int unsigned failed = 0;
  int unsigned amo_rounds_blocked = 0;
  map_sv39();
  for (int round = 0; round < rounds; round++) begin
    longint unsigned va = DATA_VA + 4096 * (round % 8) + 64 * (round % 32) + 8 * urange(0, 7);
    longint unsigned line = pa_of(va) >> 6;
    bit use_amo = round % 8 == 7;
    bit early = round % 2 == 0 || use_amo;
    int offset = use_amo ? 0 : (round / 2) % 8;
    int unsigned blocked_before = atomic_checks_blocked;
    int handoffs_before = handoff_seqs.size();
    ref_op lr_op;
    ref_op sc_op;
    void'(store(va, 8, {$urandom, $urandom}, 0, 0));
    void'(fence(4'b0011, 4'b0011));
    wait_idle("the line in M");
    u_rob.nonspec_delay_max = (early && !use_amo) ? 80 : 6;
    lr_op = lr(va, 8, 0, 0, 0);
    if (use_amo) sc_op = amo(AMO_ADD, va, 8, 1, 0, 0, 0);
    else sc_op = sc(va, 8, {$urandom, $urandom}, 0, 0, 0);
    fork
      begin
        if (early) begin
          while (!op_done_cycle_of_seq.exists(lr_op.seq)) @(posedge clk);
        end else begin
          bit granted = 0;
          while (!granted) begin
            @(posedge clk);
            granted = nonspec_req && nonspec_gnt && seq_of_rob(nonspec_rob_idx) == sc_op.seq;
          end
        end
        repeat (offset) @(posedge clk);
        probe_queue.push_back('{line, PRB_TO_I, 0});
      end
      wait_idle("an LR and an SC with a probe of their line");
    join
    if (use_amo) begin
      bit after;
      check(atomic_checks_blocked > blocked_before, $sformatf(
            "round %0d: the waiting probe did not keep the AMO's check back", round));
      after = pack_cycle.exists(line) && op_done_cycle_of_seq.exists(sc_op.seq);
      after = after && op_done_cycle_of_seq[sc_op.seq] > pack_cycle[line];
      check(after, $sformatf(
            "round %0d: %s done before the waiting probe's answer", round, sc_op.text()));
      if (atomic_checks_blocked > blocked_before) amo_rounds_blocked++;
      continue;
    end
    if (result_of_op(sc_op) != 0) failed++;
    for (int k = handoffs_before; k < handoff_seqs.size(); k++)
    if (handoff_seqs[k] == sc_op.seq) expect_sc(sc_op, 0, "SC whose check ended the LR hold");
  end
  u_rob.nonspec_delay_max = 6;
  $display("LR hold handoff: %0d SCs ended the hold with the probe waiting, %0d SCs failed",
           handoffs_with_probe - start_handoffs, failed);
  expect_reached("SC check ending the LR hold, probe waiting", start_handoffs, handoffs_with_probe);
  expect_reached("AMO check kept back by a probe waiting for the LR hold", 0, amo_rounds_blocked);
  check(handoff_gaps == 0, $sformatf("%0d handoffs left the line unheld", handoff_gaps));
  drain_and_compare();
endtask
