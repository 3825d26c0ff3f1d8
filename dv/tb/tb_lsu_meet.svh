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

// I/O STORE AND A YOUNGER FLUSH
// Port events of one I/O store by cycle, and how often each was seen
typedef struct {
  longint unsigned grant;
  longint unsigned put;
  longint unsigned answer;
  longint unsigned done;
  longint unsigned commit;
  longint unsigned flush;
  int requests;
  int puts;
  int dones;
} io_round_t;

localparam longint unsigned YOUNGER_STORE_PA = 64'h8070_0000;
localparam longint unsigned YOUNGER_LOAD_PA = 64'h8071_0000;

function automatic int rob_idx_of(ref_op op);
  for (int i = 0; i < 256; i++)
  if (u_rob.rob[i] != null && !u_rob.rob[i].killed && u_rob.rob[i].op == op) return i;
  return -1;
endfunction

// A repeated answer of the I/O store may report under the index of another SQ entry, so a completion that
// no waiting store can take is counted against it.
function automatic bit store_may_complete(rob_idx_t idx, bit fault);
  if (u_rob.rob[idx] == null) return 0;
  if (u_rob.rob[idx].killed) return 1;
  return u_rob.rob[idx].op.kind == K_STORE && !u_rob.rob[idx].st_done && u_rob.rob[idx].sta_issued &&
      (u_rob.rob[idx].std_issued || fault);
endfunction

// The L2 model draws the answer time of an uncached access at random. The sweep sets it, so that every
// flush offset meets the same answer cycle.
function automatic void time_put_answer(longint unsigned pa, longint unsigned due);
  foreach (u_l2.responses[i])
  if (u_l2.responses[i].op == GNT_PUTACK && u_l2.responses[i].line == pa)
    u_l2.responses[i].due = due;
endfunction

// Samples between edges until stopped, and asks the ROB model for a flush from the younger op that is
// driven delay cycles after the store's grant. A repeated request, put or completion fails at once, since
// the LSU may hang after it.
task automatic watch_io_store(string name, ref_op store_op, ref_op younger_op, int delay,
                              int answer_latency, ref bit stop, output io_round_t seen);
  longint unsigned pa = store_op.va();
  int idx = -1;
  bit asking = 0;
  seen = '{0, 0, 0, 0, 0, 0, 0, 0, 0};
  while (!stop) begin
    @(negedge clk);
    if (!rst_n) continue;
    if (idx < 0) idx = rob_idx_of(store_op);
    if (idx >= 0) begin
      bit asks = nonspec_req && nonspec_rob_idx == rob_idx_t'(idx);
      if (asks && !asking) begin
        seen.requests++;
        if (seen.requests > 1)
          fail($sformatf("%s: request %0d in cycle %0d", name, seen.requests, cycle));
      end
      if (asks && nonspec_gnt && seen.grant == 0) seen.grant = cycle;
      asking = asks && !nonspec_gnt;
    end
    for (int s = 0; s < 2; s++) begin
      bit own;
      if (!st_done_valid[s]) continue;
      own = idx >= 0 && st_done[s].rob_idx == rob_idx_t'(idx);
      if (!own && store_may_complete(st_done[s].rob_idx, st_done[s].fault)) continue;
      seen.dones++;
      if (seen.done == 0) seen.done = cycle;
      if (seen.dones > 1)
        fail($sformatf(
             "%s: completion %0d in cycle %0d, under ROB %0d",
             name,
             seen.dones,
             cycle,
             st_done[s].rob_idx
             ));
    end
    if (acq_valid && acq_ready && acq.op == ACQ_PUT && longint'(acq.addr) == pa) begin
      seen.puts++;
      if (seen.put == 0) seen.put = cycle;
      if (seen.puts > 1) fail($sformatf("%s: put %0d in cycle %0d", name, seen.puts, cycle));
    end
    if (seen.put != 0 && cycle == seen.put + 1) time_put_answer(pa, seen.put + answer_latency);
    if (seen.answer == 0 && seen.put != 0 && gnt_valid && gnt_ready && gnt.op == GNT_PUTACK)
      seen.answer = cycle;
    if (seen.commit == 0 && u_rob.committed.exists(store_op.seq)) seen.commit = cycle;
    if (seen.flush == 0 && seen.grant != 0 && flush_valid) seen.flush = cycle;
    // The ROB model decides at the next edge and drives the flush in the cycle after it.
    if (seen.grant != 0 && cycle + 1 == seen.grant + delay) begin
      flush_request_seq = younger_op.seq;
      flush_request = 1;
    end
  end
endtask

// An I/O store S at the head with younger cacheable stores and a younger load L behind it, and a store and
// a load behind L. After S's grant the ROB flushes from L, which a mispredict allows, so the SQ tail rolls
// back past the store behind L. The flush comes in one cycle of a sweep from before the put's handshake to
// after S's commit, at two answer latencies of the L2. The ROB model grants any request that comes, so a
// second put of S would reach the link. S must ask once, put once and report st_done once, after its
// answer. The last younger store before L gets its data late, so L cannot commit before the flush.
task automatic test_io_store_younger_flush();
  // verilator no_inline_task
  int latencies[2] = '{4, 11};
  int most_younger = (SQ_DEPTH > 8) ? SQ_DEPTH - 6 : SQ_DEPTH - 3;
  int round = 0;
  int unsigned at_answer = 0;
  int unsigned at_done = 0;
  int unsigned at_commit = 0;
  set_csr(default_csr(PRIV_M, SATP_BARE));
  acq_ready_pct = 100;
  disp_slot_pct = 100;
  gap_max = 0;
  u_rob.grant_stale = 1;
  u_rob.nonspec_delay_max = 2;
  for (int w = 0; w < 16; w++) void'(load(YOUNGER_LOAD_PA + 8 * w, 8, 0, 1, 0));
  wait_idle("warming the younger loads' line");

  foreach (latencies[k]) begin
    bit offset_seen[int];
    longint unsigned span = 0;
    bit past_commit = 0;
    for (int delay = 1; delay <= 64; delay++) begin
      longint unsigned io_pa = IO_PA + 'h400 + 8 * (round % 64);
      int younger = 2 + 13 * (round % 4);
      string name = $sformatf(
          "I/O store at %h, answer latency %0d, younger flush %0d cycles after the grant",
          io_pa,
          latencies[k],
          delay
      );
      ref_op io_store;
      ref_op late_store;
      ref_op younger_load;
      io_round_t seen;
      bit stop = 0;
      if (younger > most_younger) younger = most_younger;
      io_store = store(io_pa, 8, {$urandom, $urandom}, 40, 0);
      for (int s = 0; s < younger - 1; s++)
      void'(store(YOUNGER_STORE_PA + 8 * s, 8, {$urandom, $urandom}, 1, 0));
      late_store = store(YOUNGER_STORE_PA + 'h180, 8, {$urandom, $urandom}, 1, 0);
      late_store.data_delay = 150;
      younger_load = load(YOUNGER_LOAD_PA + 8 * (round % 8), 8, 0, 1, 0);
      void'(store(YOUNGER_STORE_PA + 'h1c0 + 8 * (round % 8), 4, {$urandom, $urandom}, 1, 0));
      void'(load(YOUNGER_LOAD_PA + 'h40 + 8 * (round % 8), 8, 0, 1, 0));
      fork
        watch_io_store(name, io_store, younger_load, delay, latencies[k], stop, seen);
        begin
          wait_idle(name);
          stop = 1;
        end
      join
      check(!flush_request, $sformatf("%s: the younger flush was never driven", name));
      flush_request = 0;
      check(
          seen.grant != 0 && seen.put != 0 && seen.answer != 0 && seen.done != 0 &&
                seen.commit != 0 && seen.flush != 0,
          $sformatf(
          "%s: grant %0d, put %0d, answer %0d, st_done %0d, commit %0d, flush %0d",
          name,
          seen.grant,
          seen.put,
          seen.answer,
          seen.done,
          seen.commit,
          seen.flush
          ));
      check(seen.requests == 1, $sformatf(
            "%s: %0d non-speculative requests, expected one", name, seen.requests));
      check(seen.puts == 1, $sformatf("%s: %0d puts, expected one", name, seen.puts));
      check(
          seen.dones == 1, $sformatf(
          "%s: %0d completions of the store or of no waiting store, expected one", name, seen.dones
          ));
      check(seen.done > seen.answer, $sformatf(
            "%s: st_done in cycle %0d, before the put's answer in cycle %0d",
            name,
            seen.done,
            seen.answer
            ));
      round++;
      if (seen.put == 0 || seen.commit == 0 || seen.flush == 0) break;
      if (seen.flush >= seen.put && seen.flush <= seen.commit) offset_seen[seen.flush-seen.put] = 1;
      if (seen.flush == seen.answer) at_answer++;
      if (seen.flush == seen.done) at_done++;
      if (seen.flush == seen.commit) at_commit++;
      // A flush before the answer can delay st_done, so the span is taken from the round past the commit.
      if (seen.flush > seen.commit) begin
        span = seen.commit - seen.put;
        past_commit = 1;
        break;
      end
    end
    check(past_commit, $sformatf(
          "answer latency %0d: the sweep never reached the commit", latencies[k]));
    $display("I/O store, answer latency %0d: put to commit in %0d cycles, %0d flush offsets met",
             latencies[k], span, offset_seen.size());
    for (longint unsigned offset = 0; offset <= span; offset++)
    check(offset_seen.exists(offset), $sformatf(
          "answer latency %0d: no younger flush came %0d cycles after the put", latencies[k], offset
          ));
  end

  acq_ready_pct = 85;
  disp_slot_pct = 80;
  gap_max = 1;
  u_rob.grant_stale = 0;
  u_rob.nonspec_delay_max = 6;
  $display(
      "I/O store and younger flush: %0d rounds, %0d grants of requests that named no waiting op",
      round, u_rob.stale_grants);
  check(u_rob.stale_grants == 0, $sformatf(
        "%0d requests named no op that waited for a grant", u_rob.stale_grants));
  expect_reached("younger flush in the cycle of the put's answer", 0, at_answer);
  expect_reached("younger flush in the cycle of st_done", 0, at_done);
  expect_reached("younger flush in the cycle of the commit", 0, at_commit);
  drain_and_compare();
endtask

// I/O STORE FLUSHED AS IT BECOMES THE HEAD
typedef struct {
  int first_idx;
  int refetch_idx;
  longint unsigned flush;
  int late_requests;  // requests for the index after the flush, before the refetched store issued
  bit asked_before;  // the killed store's request was up by the flush cycle
  int requests;
  int puts;
  int dones;
} head_round_t;

localparam int HEAD_FLUSH_LAST = 8;  // cycles after the store becomes the head

task automatic watch_head_flush(string name, ref_op store_op, ref bit stop,
                                output head_round_t seen);
  longint unsigned pa = store_op.va();
  int idx = -1;
  bit asking = 0;
  seen = '{-1, -1, 0, 0, 0, 0, 0, 0};
  while (!stop) begin
    @(negedge clk);
    if (!rst_n) continue;
    if (acq_valid && acq_ready && acq.op == ACQ_PUT && longint'(acq.addr) == pa) seen.puts++;
    if (idx < 0) begin
      idx = rob_idx_of(store_op);
      seen.first_idx = idx;
    end
    if (idx < 0) continue;
    if (seen.flush == 0 && flush_valid && flush_rob_idx == rob_idx_t'(idx)) seen.flush = cycle;
    if (seen.flush != 0 && seen.refetch_idx < 0) seen.refetch_idx = rob_idx_of(store_op);
    begin
      bit asks = nonspec_req && nonspec_rob_idx == rob_idx_t'(idx);
      bit after = seen.flush != 0 && cycle >= seen.flush + 2;
      // The refetched store asks only once its own address and data have issued.
      bit issued = u_rob.rob[idx] != null && !u_rob.rob[idx].killed && u_rob.rob[idx].op == store_op &&
          u_rob.rob[idx].sta_issued && u_rob.rob[idx].std_issued;
      if (asks && (seen.flush == 0 || cycle <= seen.flush)) seen.asked_before = 1;
      // A late request fails at once, since the LSU may hang after it.
      if (asks && after && !issued) begin
        if (seen.late_requests == 0)
          fail($sformatf(
               "%s: nonspec_req_o named ROB %0d in cycle %0d, %0d cycles after the flush that killed it, before the refetched store issued",
               name,
               idx,
               cycle,
               cycle - seen.flush
               ));
        seen.late_requests++;
      end
      if (asks && after && issued && !asking) seen.requests++;
      asking = asks && !nonspec_gnt;
      if (after)
        for (int s = 0; s < 2; s++)
        if (st_done_valid[s] && st_done[s].rob_idx == rob_idx_t'(idx)) seen.dones++;
    end
  end
endtask

// An I/O load or store A at the head, then an I/O store B with its address and data issued. A completes and
// commits, and the ROB flushes from B, as an interrupt, 0 to 8 cycles after the commit that makes B the
// head, without granting B meanwhile. From the second cycle after the flush on, no request may name B's
// index until B, dispatched again under the same index, has issued its address and data. B must then ask
// once, put once and report once.
task automatic test_io_store_head_flush(int rounds);
  // verilator no_inline_task
  int unsigned flushed_waiting = 0;
  int unsigned flushed_early = 0;
  set_csr(default_csr(PRIV_M, SATP_BARE));
  disp_slot_pct = 100;
  gap_max = 0;
  u_rob.nonspec_delay_max = 2;
  for (int round = 0; round < rounds; round++) begin
    int delay = (round / 2) % (HEAD_FLUSH_LAST + 1);
    bit older_store = round % 2;
    longint unsigned older_pa = IO_PA + 'h800 + 16 * (round % 32);
    longint unsigned pa = older_pa + 8;
    string name = $sformatf(
        "I/O store at %h behind an I/O %s, flushed %0d cycles after the commit that makes it the head",
        pa,
        older_store ? "store" : "load",
        delay
    );
    ref_op io_store;
    head_round_t seen;
    longint unsigned flushes_before = u_rob.head_flushes;
    bit stop = 0;
    if (older_store) void'(store(older_pa, 8, {$urandom, $urandom}, 1, 0));
    else void'(load(older_pa, 8, 0, 1, 0));
    io_store = store(pa, 8, {$urandom, $urandom}, 1, 0);
    u_rob.head_flush_op = io_store;
    u_rob.head_flush_delay = delay;
    u_rob.head_flush_wait = -1;
    fork
      watch_head_flush(name, io_store, stop, seen);
      begin
        wait_idle(name);
        stop = 1;
      end
    join
    u_rob.head_flush_op = null;
    check(u_rob.head_flushes == flushes_before + 1 && seen.flush != 0, $sformatf(
          "%s: the store was not flushed", name));
    check(
        seen.refetch_idx == seen.first_idx, $sformatf(
        "%s: dispatched again as ROB %0d, first as ROB %0d", name, seen.refetch_idx, seen.first_idx
        ));
    check(seen.requests == 1, $sformatf(
          "%s: %0d requests of the refetched store, expected one", name, seen.requests));
    check(seen.puts == 1, $sformatf("%s: %0d puts, expected one", name, seen.puts));
    check(seen.dones == 1, $sformatf(
          "%s: %0d store completions after the flush, expected one", name, seen.dones));
    check(u_rob.committed.exists(io_store.seq), $sformatf("%s: the store did not commit", name));
    if (seen.asked_before) flushed_waiting++;
    else flushed_early++;
  end
  disp_slot_pct = 80;
  gap_max = 1;
  u_rob.nonspec_delay_max = 6;
  $display("I/O store flushed at the head: %0d rounds before its request, %0d while it waited",
           flushed_early, flushed_waiting);
  expect_reached("head I/O store flushed before its request", 0, flushed_early);
  expect_reached("head I/O store flushed while its request waited", 0, flushed_waiting);
  drain_and_compare();
endtask
