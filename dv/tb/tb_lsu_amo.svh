// PROBES TAKEN BY THE L1
always @(posedge clk)
  if (rst_n && prb_valid && prb_ready)
    u_rob.probe_taken_edge[longint'(prb.line)] = cycle;

// ATOMICS COVER POINTS
cover_atomic_done :
cover property (@(posedge clk) disable iff (!rst_n)
    op_done_valid && op_done.kind == DONE_ATOMIC && !op_done.fault);
cover_atomic_fault :
cover property (@(posedge clk) disable iff (!rst_n)
    op_done_valid && op_done.kind == DONE_ATOMIC && op_done.fault);
cover_flush_at_request :
cover property (@(posedge clk) disable iff (!rst_n) nonspec_req && flush_valid && !nonspec_gnt);
cover_probe_at_request :
cover property (@(posedge clk) disable iff (!rst_n) nonspec_req && prb_valid && prb_ready);

// ATOMIC PROGRAM STEPS
// Atomics take their address from rs1 alone, so imm is zero.
function automatic ref_op atomic_op(ref_kind_e kind, lcr_amo_e amo, longint unsigned va, int bytes,
                                    longint unsigned data, bit aq = 0, bit rl = 0, int delay = -1,
                                    int gap = -1);
  ref_op op = new();
  op.kind = kind;
  op.amo = amo;
  op.size = lcr_size_e'($clog2(bytes));
  op.base = va;
  op.imm = 0;
  op.data = data;
  op.aq = aq;
  op.rl = rl;
  op.issue_delay = delay;
  return push(op, gap);
endfunction

function automatic ref_op amo(lcr_amo_e func, longint unsigned va, int bytes, longint unsigned data,
                              bit aq = 0, bit rl = 0, int delay = -1);
  return atomic_op(K_AMO, func, va, bytes, data, aq, rl, delay);
endfunction

function automatic ref_op lr(longint unsigned va, int bytes, bit aq = 0, bit rl = 0,
                             int delay = -1);
  return atomic_op(K_LR, AMO_SWAP, va, bytes, 0, aq, rl, delay);
endfunction

function automatic ref_op sc(longint unsigned va, int bytes, longint unsigned data, bit aq = 0,
                             bit rl = 0, int delay = -1);
  return atomic_op(K_SC, AMO_SWAP, va, bytes, data, aq, rl, delay);
endfunction

// Result of a committed atomic, or -1 when it trapped or was skipped
function automatic longint result_of_op(ref_op op);
  if (!u_rob.atomic_values.exists(op.seq)) return -1;
  return longint'(u_rob.atomic_values[op.seq]);
endfunction

function automatic void expect_sc(ref_op op, longint expected, string what);
  check(result_of_op(op) == expected, $sformatf(
        "%s: %s returned %0d, expected %0d", what, op.text(), result_of_op(op), expected));
endfunction

// OTHER HARTS
// Another hart's access through the L2: a line held in E or M is probed first, and a line that this L1
// is still acquiring is read from the L2, which orders the access ahead of that grant.
task automatic other_read(longint unsigned pa, int bytes, output longint unsigned value);
  longint unsigned line = pa >> 6;
  if (dir_state(line) inside {MESI_E, MESI_M} && !acquire_open.exists(line))
    probe_line(line, PRB_TO_S);
  value = 0;
  for (int b = 0; b < bytes; b++) value[8*b+:8] = l2_mem.read(pa + b);
endtask

// Read-modify-write by another hart: the line is taken from this L1 and changed in one step before any
// grant of it starts, so the L2 serializes it against this hart's accesses.
// An acquire that this L1 sent right after its probe answer may be open, but its grant data is read only
// when the grant starts, so the change is ordered ahead of that grant.
task automatic take_line(longint unsigned line);
  forever begin
    probe_line(line, PRB_TO_I);
    if (dir_state(
            line
        ) == MESI_I && !u_l2.probe_sent.exists(
            line
        ) && !(u_l2.response_active && u_l2.current.line == line))
      break;
  end
endtask

task automatic other_rmw(longint unsigned pa, int bytes, lcr_amo_e func, longint unsigned operand,
                         bit logged, output longint unsigned old);
  longint unsigned value;
  take_line(pa >> 6);
  old = 0;
  for (int b = 0; b < bytes; b++) old[8*b+:8] = l2_mem.read(pa + b);
  value = model.amo_compute(func, lcr_size_e'($clog2(bytes)), old, operand);
  for (int b = 0; b < bytes; b++) begin
    if (logged && value[8*b+:8] != old[8*b+:8]) model.other_write(pa + b, value[8*b+:8]);
    l2_mem.write(pa + b, value[8*b+:8]);
  end
endtask

// Compare-and-swap by another hart, as its own LR/SC pair would do it
task automatic other_cas(longint unsigned pa, longint unsigned expected, longint unsigned value,
                         output longint unsigned old);
  take_line(pa >> 6);
  for (int b = 0; b < 8; b++) old[8*b+:8] = l2_mem.read(pa + b);
  if (old != expected) return;
  for (int b = 0; b < 8; b++) begin
    if (value[8*b+:8] != old[8*b+:8]) model.other_write(pa + b, value[8*b+:8]);
    l2_mem.write(pa + b, value[8*b+:8]);
  end
endtask

// Each AMO function and width over signed and unsigned extremes, with the word read back.
task automatic test_amo_alu();
  // verilator no_inline_task
  longint unsigned doubles[8] = '{
      64'h0,
      64'h1,
      64'hffff_ffff_ffff_ffff,
      64'h8000_0000_0000_0000,
      64'h7fff_ffff_ffff_ffff,
      64'h0000_0000_8000_0000,
      64'h0000_0000_ffff_ffff,
      64'h1234_5678_9abc_def0
  };
  longint unsigned words[6] = '{
      64'h0,
      64'h1,
      64'hffff_ffff,
      64'h8000_0000,
      64'h7fff_ffff,
      64'h0000_8000
  };
  int slot = 0;
  map_sv39();
  commit_width_pct = 100;
  for (int f = 0; f <= int'(AMO_MAXU); f++) begin
    lcr_amo_e func = lcr_amo_e'(f);
    foreach (doubles[i])
    foreach (doubles[j]) begin
      longint unsigned va = DATA_VA + 4096 * (slot % 8) + 'h100 + 8 * (slot / 8 % 16);
      void'(store(va, 8, doubles[i]));
      void'(amo(func, va, 8, doubles[j], chance(30), chance(30)));
      void'(load(va, 8, 0, -1, 0));
      slot++;
    end
    // Words in either half of a doubleword, with junk above rs2's low 32 bits
    foreach (words[i])
    foreach (words[j]) begin
      longint unsigned va = DATA_VA + 4096 * (slot % 8) + 'h100 + 8 * (slot / 8 % 16);
      int half = urange(0, 1);
      void'(store(va, 8, {$urandom, $urandom}));
      void'(store(va + 4 * half, 4, words[i]));
      void'(amo(func, va + 4 * half, 4, {$urandom, words[j][31:0]}, chance(30), chance(30)));
      void'(load(va, 8, 0, -1, 0));
      void'(load(va + 4 * half, 4, 1, -1, 0));
      slot++;
    end
    wait_idle($sformatf("running %s", func.name()));
  end
  check(u_rob.atomics_committed == 9 * (64 + 36), $sformatf(
        "%0d AMOs committed, expected %0d", u_rob.atomics_committed, 9 * (64 + 36)));
  drain_and_compare();
endtask

// LR and SC outcomes from the reservation rules, a probe and an eviction of the reserved line, and the
// LR hold against a probe.
task automatic test_amo_lrsc();
  // verilator no_inline_task
  longint unsigned x = DATA_VA + 'h1100;
  longint unsigned y = DATA_VA + 'h2140;
  longint unsigned x_line;
  ref_op ops[$];
  ref_op first;
  longint unsigned lr_done;
  longint unsigned answer_edge;
  map_sv39();
  commit_width_pct = 100;
  x_line = pa_of(x) >> 6;

  // Success, then failures without a reservation or with a different address or size. Every SC clears the
  // reservation, and stores of this hart keep it.
  ops.push_back(lr(x, 8));
  ops.push_back(sc(x, 8, 64'h1111_2222_3333_4444));
  ops.push_back(sc(x, 8, 64'h5555));
  ops.push_back(lr(x + 8, 4));
  ops.push_back(sc(x + 8, 4, 64'hffff_ffff_8765_4321));
  ops.push_back(lr(x, 8));
  ops.push_back(sc(x + 8, 8, 64'h6666));  // other address
  ops.push_back(sc(x, 8, 64'h7777));
  ops.push_back(lr(x, 8));
  ops.push_back(sc(x, 4, 64'h8888));  // other size
  ops.push_back(sc(x, 8, 64'h9999));
  ops.push_back(lr(x, 8));
  void'(store(x + 16, 8, 64'h1234));
  void'(store(x, 8, 64'h4321));
  ops.push_back(sc(x, 8, 64'haaaa));
  ops.push_back(lr(x, 8));
  ops.push_back(lr(y, 8));  // replaces it
  ops.push_back(sc(x, 8, 64'hbbbb));
  ops.push_back(lr(x, 4));
  ops.push_back(lr(y, 8));
  ops.push_back(sc(y, 8, 64'hcccc));
  void'(load(x, 8, 0, -1, 0));
  void'(load(y, 8, 0, -1, 0));
  wait_idle("LR and SC");
  expect_sc(ops[1], 0, "LR then SC");
  expect_sc(ops[2], 1, "SC after SC");
  expect_sc(ops[4], 0, "LR.W then SC.W");
  expect_sc(ops[6], 1, "SC to another address");
  expect_sc(ops[7], 1, "SC after an SC to another address");
  expect_sc(ops[9], 1, "SC of another size");
  expect_sc(ops[10], 1, "SC after an SC of another size");
  expect_sc(ops[12], 0, "SC after own stores");
  expect_sc(ops[15], 1, "SC after a later LR elsewhere");
  expect_sc(ops[18], 0, "SC to the later of two LRs");

  // Probes to I and to S after the hold clear the reservation
  for (int round = 0; round < 4; round++) begin
    first = lr(x, 8);
    wait_idle("LR before a probe");
    repeat (80) @(posedge clk);
    probe_line(x_line, (round % 2) ? PRB_TO_S : PRB_TO_I);
    check(line_left_edge.exists(x_line) && line_left_edge[x_line] > u_rob.reservation_done_edge,
          "probe of the reserved line left no trace");
    first = sc(x, 8, {$urandom, $urandom});
    void'(load(x, 8, 0, -1, 0));
    wait_idle("SC after a probe");
    expect_sc(first, 1, "SC after a probe");
  end

  // A probe sent as the LR is done waits out the hold, then clears the reservation.
  for (int round = 0; round < 3; round++) begin
    first = lr(x, 8);
    @(posedge clk iff (op_done_valid && op_done.kind == DONE_ATOMIC));
    lr_done = cycle;
    probe_line(x_line, PRB_TO_I);
    answer_edge = line_left_edge[x_line];
    check(answer_edge >= lr_done + 56 && answer_edge <= lr_done + 64 + 40, $sformatf(
          "probe during the LR hold answered %0d cycles after the LR, expected the 64-cycle hold",
          answer_edge - lr_done
          ));
    wait_idle("LR hold");
    first = sc(x, 8, {$urandom, $urandom});
    wait_idle("SC after the hold");
    expect_sc(first, 1, "SC after a probe that waited for the hold");
  end

  // A constrained loop: the SC follows the LR while a probe waits, and must succeed.
  for (int round = 0; round < 4; round++) begin
    ref_op pair_sc;
    first   = lr(x, 8, 0, 0, 1);
    pair_sc = sc(x, 8, {$urandom, $urandom}, 0, 0, 1);
    fork
      begin
        @(posedge clk iff (op_done_valid && op_done.kind == DONE_ATOMIC));
        probe_line(x_line, PRB_TO_I);
      end
      wait_idle("LR and SC under a probe");
    join
    expect_sc(pair_sc, 0, "SC right after its LR with a probe waiting");
  end

  // An eviction of the reserved line clears it
  for (int round = 0; round < 2; round++) begin
    first = lr(x, 8);
    wait_idle("LR before an eviction");
    lr_done = cycle;
    for (int page = 0; page < 16; page++)
    if (DATA_VA + 4096 * page + 'h100 != x) void'(load(DATA_VA + 4096 * page + 'h100, 8));
    for (int k = 0; k < 8; k++) void'(load(BIG_VA + 4096 * k + 'h100, 8));
    wait_idle("evicting");
    check(line_left_edge.exists(x_line) && line_left_edge[x_line] > lr_done,
          "the reserved line was not evicted");
    first = sc(x, 8, {$urandom, $urandom});
    wait_idle("SC after an eviction");
    expect_sc(first, 1, "SC after an eviction");
  end

  // An LSU reset clears it, and an SC in the first cycles after the link comes back fails.
  first = lr(x, 8);
  wait_idle("LR before a reset");
  pulse_lsu_reset(urange(2, 8));
  model.reservation_valid = 0;
  first = sc(x, 8, {$urandom, $urandom}, 0, 0, 0);
  wait_idle("SC after a reset");
  expect_sc(first, 1, "SC after an LSU reset");
  drain_and_compare();
endtask

// Atomics among random traffic with probes, wrong paths, flushes and interrupts. Half of the atomics use
// the odd words of shared lines, which other harts write on their probes, so the reference model decides
// from the write order which old values and SC results are allowed. The rest are exact.
task automatic test_amo_random();
  // verilator no_inline_task
  longint unsigned words[$];
  longint unsigned shared_words[$];
  map_sv39();
  share_lines(6);
  foreach (lines[i]) begin
    if (!shared_lines.exists(pa_of(lines[i]) >> 6))
      for (int w = 0; w < 8; w++) words.push_back(lines[i] + 8 * w);
    else for (int w = 1; w < 8; w += 2) shared_words.push_back(lines[i] + 8 * w);
  end
  mispredict_pct = 8;
  flush_real_pct = 1;
  probe_pct = 3;
  grant_jitter = 16;
  u_rob.interrupt_pct = 5;
  for (int n = 0; n < 600; n++) begin
    longint unsigned va = words[urange(0, words.size()-1)];
    int bytes = chance(50) ? 8 : 4;
    if (chance(50)) va = shared_words[urange(0, shared_words.size()-1)];
    if (bytes == 4) va += 4 * urange(0, 1);
    random_ops(urange(1, 4));
    case (urange(
        0, 4
    ))
      0, 1:
      void'(amo(lcr_amo_e'(urange(0, 8)), va, bytes, {$urandom, $urandom}, chance(30), chance(30)));
      2: void'(lr(va, bytes, chance(30)));
      3: void'(sc(va, bytes, {$urandom, $urandom}, 0, chance(30)));
      default: begin
        // A constrained LR/SC pair
        void'(lr(va, bytes, chance(30)));
        void'(sc(va, bytes, {$urandom, $urandom}, 0, chance(30)));
      end
    endcase
  end
  wait_idle("random traffic with atomics");
  mispredict_pct = 0;
  flush_real_pct = 0;
  u_rob.interrupt_pct = 0;
  $display("atomics: %0d committed, %0d SCs failed, %0d interrupts before and %0d after a grant",
           u_rob.atomics_committed, u_rob.sc_failures, u_rob.interrupts_before_grant,
           u_rob.interrupts_after_grant);
  $display(
      "atomics: %0d LRs and AMOs of words that other harts write, %0d of them read another hart's write, %0d SCs of such words succeeded",
      u_rob.shared_atomics, u_rob.atomics_after_other, u_rob.shared_sc_successes);
  check(u_rob.atomics_committed > 500, "fewer than 500 atomics committed");
  expect_reached("LRs and AMOs that read another hart's write", 0, u_rob.atomics_after_other);
  expect_reached("SCs that wrote a word that other harts write", 0, u_rob.shared_sc_successes);
  drain_and_compare();
endtask

// Atomics that fault: each row of the fault table, with no memory change and no reservation change.
task automatic test_amo_faults();
  // verilator no_inline_task
  longint unsigned ue_va = DATA_VA + 'h3200;
  longint unsigned x = DATA_VA + 'h4100;
  ref_op faulting[$];
  ref_op op;
  ref_op pair_sc;
  map_sv39();
  mispredict_pct = 10;
  ue_lines[pa_of(ue_va)>>6] = 1;
  u_apb.irq_allowed = 1;
  for (int round = 0; round < 2; round++) begin
    faulting.push_back(amo(AMO_ADD, x + 2, 4, 1));  // misaligned
    faulting.push_back(amo(AMO_SWAP, x + 4, 8, 1));
    faulting.push_back(lr(x + 4, 8));
    faulting.push_back(sc(x + 1, 4, 1));
    faulting.push_back(amo(AMO_OR, IO_VA + 'h40, 8, 1));  // I/O region
    faulting.push_back(lr(IO_VA + 'h40, 4));
    faulting.push_back(amo(AMO_AND, FAULT_VA + 'h1008, 8, 0));  // read-only page
    faulting.push_back(sc(FAULT_VA + 'h1010, 8, 0));
    faulting.push_back(lr(FAULT_VA + 'h3008, 8));  // A clear
    faulting.push_back(amo(AMO_MAX, FAULT_VA + 'h4008, 4, 0));  // D clear
    faulting.push_back(amo(AMO_MIN, FAULT_VA + 'h2008, 8, 0));  // user page
    faulting.push_back(amo(AMO_XOR, FAULT_VA + 'h5008, 8, 0));  // walker access fault
    faulting.push_back(lr(FAULT_VA + 'h5010, 8));
    faulting.push_back(amo(AMO_ADD, FAULT_VA + 'h6008, 8, 0));  // no PMA region
    faulting.push_back(amo(AMO_MAXU, FAULT_VA + 'h7008, 8, 0));  // PMP denies
    faulting.push_back(lr(FAULT_VA + 'h7010, 4));
    faulting.push_back(lr(FAULT_VA + 'h0008, 8));  // not mapped
    faulting.push_back(amo(AMO_MINU, FAULT_VA + 'h8008, 8, 0));  // walker page fault
    // Poisoned base and operand. Poison is sent on the first dispatch only, and any older trap dispatches
    // the op again, so each one runs alone.
    wait_idle("running faulting atomics");
    for (int k = 0; k < 3; k++) begin
      op = (k == 2) ? sc(x + 24, 8, 5) : amo(k ? AMO_SWAP : AMO_ADD, x + 8 + 8 * k, 8, 5);
      if (k == 0) op.base_poison = 1;
      else op.data_poison = 1;
      faulting.push_back(op);
      wait_idle("running a poisoned atomic");
    end
    // Uncorrectable line
    faulting.push_back(amo(AMO_ADD, ue_va, 8, 1));
    faulting.push_back(lr(ue_va + 8, 8));
    // A read-only page still allows LR, and a faulting SC leaves the reservation.
    void'(lr(FAULT_VA + 'h1018, 8));
    void'(lr(x + 32, 8));
    faulting.push_back(sc(x + 33, 8, 1));
    faulting.push_back(sc(FAULT_VA + 'h1000, 8, 1));
    pair_sc = sc(x + 32, 8, 64'h4242);
    void'(load(x, 8, 0, -1, 0));
    void'(load(x + 8, 8, 0, -1, 0));
    void'(load(x + 16, 8, 0, -1, 0));
    wait_idle("running faulting atomics");
    expect_sc(pair_sc, 0, "SC after faulting SCs");
  end
  mispredict_pct = 0;
  foreach (faulting[i])
    check(result_of_op(faulting[i]) == -1, $sformatf("%s did not trap", faulting[i].text()));
  check(u_rob.atomic_traps == faulting.size(), $sformatf(
        "%0d atomics trapped, expected %0d", u_rob.atomic_traps, faulting.size()));
  drain_and_compare();
endtask

// aq holds younger loads, and every atomic waits for older stores and barriers (R2-1). Another hart
// watches the flag and reads x when it sees the new flag.
task automatic test_amo_order();
  // verilator no_inline_task
  localparam int ROUNDS = 6;
  map_sv39();
  commit_width_pct = 100;

  // Younger loads behind aq, checked at every writeback
  for (int round = 0; round < 20; round++) begin
    longint unsigned va = DATA_VA + 4096 * (round % 4) + 'h180;
    case (round % 3)
      0: void'(amo(AMO_SWAP, va, 8, round, 1, 0));
      1: void'(lr(va, 8, 1, 0));
      default: void'(amo(AMO_ADD, va, 4, round, 1, 1));
    endcase
    for (int k = 0; k < 6; k++) void'(load(lines[urange(0, lines.size()-1)] + 8 * k, 8, 0, 1, 0));
    void'(load(va, 8, 0, 1, 0));
  end
  wait_idle("aq");

  // Release patterns: fence rw,w then a relaxed AMO, fence rw,w then an SC, an AMO with rl, and fence rw,w
  // then an uncached store. x starts outside the L1 and its grant is slow, the flag line is held in M.
  for (int kind = 0; kind < 4; kind++) begin
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned x_va = DATA_VA + 4096 * (8 + kind * 2 + round / 4) + 'h900 + 64 * (round % 4);
      longint unsigned flag_va = (kind == 3) ? IO_VA + 'h80 + 8 * round : DATA_VA + 4096 * 12 + 'h40;
      longint unsigned x_pa = pa_of(x_va);
      longint unsigned flag_pa = pa_of(flag_va);
      longint unsigned x_new = {$urandom, $urandom};
      longint unsigned flag_new = 64'h100 + 16 * kind + round;
      bit flag_seen = 0;
      bit done = 0;
      ref_op flag_write;
      if (kind != 3) begin
        void'(store(flag_va + 8, 8, {$urandom, $urandom}));
        void'(fence(4'b0011, 4'b0011));
        if (kind == 1) void'(lr(flag_va, 8));
      end
      wait_idle("release warm-up");
      grant_latency = 200;
      void'(store(x_va, 8, x_new, 1, 0));
      if (kind != 2) void'(fence(4'b0011, 4'b0001));
      case (kind)
        0: flag_write = amo(AMO_SWAP, flag_va, 8, flag_new, 0, 0, 1);
        1: flag_write = sc(flag_va, 8, flag_new, 0, 0, 1);
        2: flag_write = amo(AMO_SWAP, flag_va, 8, flag_new, 0, 1, 1);
        default: flag_write = store(flag_va, 8, flag_new, 1, 0);
      endcase
      fork
        // x must be visible to the other hart once the atomic has written the flag, which is before its
        // op_done. Reading x does not touch the flag line, so an SC keeps its reservation.
        if (kind != 3) begin
          longint unsigned x_seen;
          @(posedge clk iff (op_done_valid && op_done.kind == DONE_ATOMIC));
          if (!op_done.fault && !(kind == 1 && op_done.data != 0)) begin
            other_read(x_pa, 8, x_seen);
            check(x_seen == x_new, $sformatf(
                  "release kind %0d round %0d: x read at the atomic's op_done is old %h",
                  kind,
                  round,
                  x_seen
                  ));
          end
        end
        begin
          // The SC's reservation must survive, so the other hart reads only after it is done.
          // Reads go on for a while after the program is done, because an uncached store is sent only
          // after its commit, once older stores have left the store buffer.
          longint unsigned done_edge = 0;
          forever begin
            longint unsigned seen;
            longint unsigned x_seen;
            bit last;
            repeat (urange(4, 24)) @(posedge clk);
            if (done && done_edge == 0) done_edge = cycle;
            last = done && cycle > done_edge + 2000;
            if (!last && kind == 1 && !u_rob.atomic_values.exists(flag_write.seq)) continue;
            other_read(flag_pa, 8, seen);
            if (seen == flag_new) begin
              other_read(x_pa, 8, x_seen);
              check(x_seen == x_new, $sformatf(
                    "release kind %0d round %0d: another hart saw the new flag and old x %h",
                    kind,
                    round,
                    x_seen
                    ));
              flag_seen = 1;
              break;
            end
            if (last) break;
          end
        end
        begin
          wait_idle("release");
          done = 1;
        end
      join
      grant_latency = 40;
      check(flag_seen || (kind == 1 && result_of_op(flag_write) == 1), $sformatf(
            "release kind %0d round %0d: the new flag was never seen", kind, round));
    end
  end
  drain_and_compare();
endtask

// R2-2: interrupts while an atomic waits at the head, before and after its grant.
task automatic test_amo_interrupt();
  // verilator no_inline_task
  map_sv39();
  u_rob.interrupt_pct = 25;
  u_rob.nonspec_delay_max = 12;
  mispredict_pct = 4;
  for (int n = 0; n < 300; n++) begin
    longint unsigned va = DATA_VA + 4096 * urange(0, 3) + 'h300 + 8 * urange(0, 7);
    int bytes = chance(50) ? 8 : 4;
    if (bytes == 4) va += 4 * urange(0, 1);
    case (urange(
        0, 5
    ))
      0, 1:
      void'(amo(lcr_amo_e'(urange(0, 8)), va, bytes, {$urandom, $urandom}, chance(30), chance(30)));
      2: begin
        void'(lr(va, bytes, chance(30)));
        void'(sc(va, bytes, {$urandom, $urandom}, 0, chance(30)));
      end
      3: void'(store(va, bytes, {$urandom, $urandom}));
      default: void'(load(va, bytes, 0, -1));
    endcase
    if (chance(20)) random_ops(2);
  end
  wait_idle("atomics under interrupts");
  mispredict_pct = 0;
  u_rob.interrupt_pct = 0;
  $display("interrupts: %0d before the grant, %0d after it; %0d SCs failed of %0d atomics",
           u_rob.interrupts_before_grant, u_rob.interrupts_after_grant, u_rob.sc_failures,
           u_rob.atomics_committed);
  check(u_rob.interrupts_before_grant > 0, "no interrupt came before a grant");
  check(u_rob.interrupts_after_grant > 0, "no interrupt came after a grant");
  drain_and_compare();
endtask

// A shared counter: every increment of this hart and of the other harts returns a distinct old value,
// they form one unbroken chain, and the final value counts them all.
task automatic check_chain(longint unsigned olds[$], longint unsigned initial_value,
                           longint unsigned increment, longint unsigned mask, string what);
  olds.sort() with ((item - initial_value) & mask);
  foreach (olds[k])
    check(((olds[k] - initial_value) & mask) == ((k * increment) & mask), $sformatf(
          "%s: increment %0d of %0d saw %h, expected %h",
          what,
          k,
          olds.size(),
          olds[k] & mask,
          (initial_value + k * increment) & mask
          ));
endtask

task automatic test_amo_counter();
  // verilator no_inline_task
  localparam int THIS_HART = 60;
  localparam int OTHER_HARTS = 60;
  longint unsigned counter_va = DATA_VA + 4096 * 5 + 'h1c0;
  longint unsigned counter_pa;
  longint unsigned initial_d;
  longint unsigned initial_w;
  longint unsigned olds_d[$];
  longint unsigned olds_w[$];
  ref_op adds_d[$];
  ref_op adds_w[$];
  longint unsigned final_d;
  longint unsigned final_w;
  map_sv39();
  counter_pa = pa_of(counter_va);
  u_rob.racy_words[counter_pa>>3] = 1;
  u_rob.racy_words[(counter_pa+8)>>3] = 1;
  for (int b = 0; b < 8; b++) begin
    initial_d[8*b+:8] = l2_mem.read(counter_pa + b);
    initial_w[8*b+:8] = l2_mem.read(counter_pa + 8 + b);
  end
  for (int n = 0; n < THIS_HART; n++) begin
    adds_d.push_back(amo(AMO_ADD, counter_va, 8, 1, chance(30), chance(30)));
    adds_w.push_back(amo(AMO_ADD, counter_va + 8, 4, 3, chance(30), chance(30)));
    random_ops(urange(0, 4));
  end
  fork
    for (int n = 0; n < OTHER_HARTS; n++) begin
      longint unsigned old;
      repeat (urange(0, 12)) @(posedge clk);
      other_rmw(counter_pa, 8, AMO_ADD, 1, 0, old);
      olds_d.push_back(old);
      other_rmw(counter_pa + 8, 4, AMO_ADD, 3, 0, old);
      olds_w.push_back(old);
    end
    wait_idle("shared counter");
  join
  wait_idle("shared counter");
  foreach (adds_d[i]) begin
    check(result_of_op(adds_d[i]) != -1, $sformatf("%s did not commit", adds_d[i].text()));
    olds_d.push_back(u_rob.atomic_values[adds_d[i].seq]);
  end
  foreach (adds_w[i]) begin
    check(result_of_op(adds_w[i]) != -1, $sformatf("%s did not commit", adds_w[i].text()));
    check(
        u_rob.atomic_values[adds_w[i].seq] ==
                {{32{u_rob.atomic_values[adds_w[i].seq][31]}}, u_rob.atomic_values[adds_w[i].seq][31:0]},
        "AMOADD.W result not sign-extended");
    olds_w.push_back(u_rob.atomic_values[adds_w[i].seq]);
  end
  check_chain(olds_d, initial_d, 1, '1, "AMOADD.D counter");
  check_chain(olds_w, initial_w, 3, 64'hffff_ffff, "AMOADD.W counter");
  final_d = initial_d + THIS_HART + OTHER_HARTS;
  final_w = {initial_w[63:32], 32'(initial_w[31:0] + 3 * (THIS_HART + OTHER_HARTS))};
  for (int b = 0; b < 8; b++) begin
    ref_memory.write(counter_pa + b, final_d[8*b+:8]);
    ref_memory.write(counter_pa + 8 + b, final_w[8*b+:8]);
  end
  drain_and_compare();
endtask

// A spin lock taken with LR.aq and SC.aq against another hart, with a counter updated under the lock
// by plain loads and stores. A lost update shows a broken lock. Each acquisition has a cycle watchdog.
task automatic test_amo_spinlock();
  // verilator no_inline_task
  localparam int THIS_HART = 12;
  localparam int OTHER_HARTS = 12;
  localparam int ACQUIRE_CYCLES = 40_000;
  longint unsigned lock_va = DATA_VA + 4096 * 6 + 'h240;
  longint unsigned count_va = DATA_VA + 4096 * 7 + 'h280;
  longint unsigned lock_pa;
  longint unsigned count_pa;
  longint unsigned count_initial;
  bit other_holds = 0;
  int attempts = 0;
  int other_done = 0;
  map_sv39();
  commit_width_pct = 100;
  lock_pa = pa_of(lock_va);
  count_pa = pa_of(count_va);
  for (int b = 0; b < 8; b++) begin
    l2_mem.write(lock_pa + b, 0);
    ref_memory.write(lock_pa + b, 0);
    model.share(lock_pa + b);
    count_initial[8*b+:8] = l2_mem.read(count_pa + b);
  end
  fork
    // The other hart
    while (other_done < OTHER_HARTS) begin
      longint unsigned old;
      repeat (urange(0, 4)) @(posedge clk);
      other_cas(lock_pa, 0, 2, old);
      if (old != 0) continue;
      other_holds = 1;
      repeat (urange(0, 50)) @(posedge clk);
      other_rmw(count_pa, 8, AMO_ADD, 1, 0, old);
      for (int b = 0; b < 8; b++) ref_memory.write(count_pa + b, l2_mem.read(count_pa + b));
      repeat (urange(0, 20)) @(posedge clk);
      other_holds = 0;
      other_cas(lock_pa, 2, 0, old);
      check(old == 2, "the other hart's lock changed under it");
      other_done++;
    end
    // This hart
    for (int n = 0; n < THIS_HART; n++) begin
      longint unsigned start = cycle;
      ref_op load_count;
      forever begin
        ref_op take = lr(lock_va, 8, 1, 0, 1);
        ref_op store_lock = sc(lock_va, 8, 1, 1, 0, 1);
        u_rob.guard_of[store_lock.seq] = take.seq;
        attempts++;
        wait_idle("taking the lock");
        if (!u_rob.guard_failed.exists(store_lock.seq) && result_of_op(store_lock) == 0) break;
        if (cycle - start > ACQUIRE_CYCLES) begin
          fail($sformatf("lock not taken in %0d cycles (%0d attempts)", ACQUIRE_CYCLES, attempts));
          finish();
        end
        repeat (urange(0, 30)) @(posedge clk);
      end
      check(!other_holds, "lock taken while the other hart holds it");
      load_count = load(count_va, 8, 0, 1, 0);
      begin
        ref_op update = store(count_va, 8, 0, 1, 0);
        update.data_src = load_count.seq;
        update.data_add = 1;
      end
      if (n % 2 == 0) begin
        void'(fence(4'b0011, 4'b0001));
        void'(store(lock_va, 8, 0, 1, 0));
      end else void'(amo(AMO_SWAP, lock_va, 8, 0, 0, 1, 1));
      wait_idle("critical section");
    end
  join
  $display("spin lock: %0d attempts for %0d acquisitions", attempts, THIS_HART);
  begin
    longint unsigned expected = count_initial + THIS_HART + OTHER_HARTS;
    longint unsigned count_final;
    other_read(count_pa, 8, count_final);
    check(count_final == expected, $sformatf(
          "lock-protected counter ended at %h, expected %h", count_final, expected));
  end
  drain_and_compare();
endtask

// An SC at the head loses its reservation to a probe while a younger load is flushed for an ordering
// violation. The SC's result and a refetched load of its bytes must agree, and the SC reports once.
task automatic test_amo_sc_ordrep();
  // verilator no_inline_task
  longint unsigned x = DATA_VA + 4096 * 9 + 'h3c0;
  longint unsigned y = DATA_VA + 4096 * 10 + 'h3c0;
  int close = 0;
  map_sv39();
  hold_loads_for_stores = 0;
  issue_gap_pct = 0;
  commit_width_pct = 100;
  for (int round = 0; round < 40; round++) begin
    ref_op take;
    ref_op put;
    longint unsigned probe_edge = 0;
    longint unsigned ordrep_edge = 0;
    take = lr(x, 8);
    wait_idle("LR");
    repeat (70) @(posedge clk);  // past the LR hold
    put = sc(x, 8, {$urandom, $urandom}, 0, 0, 1);
    void'(store(y, 8, {$urandom, $urandom}, 8 + round % 12, 0));
    void'(load(y, 8, 0, 1, 0));
    void'(load(x, 8, 0, 30, 0));
    fork
      begin
        repeat (4 + round % 16) @(posedge clk);
        probe_edge = cycle;
        probe_line(pa_of(x) >> 6, PRB_TO_I);
      end
      begin
        @(posedge clk iff ordrep_valid);
        ordrep_edge = cycle;
      end
    join_none
    wait_idle("SC with an ordering flush");
    repeat (20) @(posedge clk);
    disable fork;
    if (ordrep_edge != 0 && probe_edge != 0 && ordrep_edge + 8 >= probe_edge &&
          ordrep_edge <= probe_edge + 8)
      close++;
  end
  hold_loads_for_stores = 1;
  check(close > 0, "no ordering flush came near a probe of the SC's line");
  drain_and_compare();
endtask

// ATOMIC FAULT FLUSHED AT THE HEAD
typedef enum int {
  AMO_FAULT_BASE_POISON,
  AMO_FAULT_DATA_POISON,
  AMO_FAULT_MISALIGNED,
  AMO_FAULT_PAGE,
  AMO_FAULT_ACCESS
} amo_fault_e;

typedef struct {
  int first_idx;
  int refetch_idx;
  bit operands_in;  // address and operand issued by the flush
  longint unsigned first_done;  // op_done before the flush
  longint unsigned flush;
  int dones;  // op_done of the refetched atomic
  bit done_fault;
} amo_head_round_t;

localparam int AMO_HEAD_FLUSH_LAST = 8;  // cycles after the commit that makes the atomic the head

function automatic string amo_fault_text(amo_fault_e fault);
  case (fault)
    AMO_FAULT_BASE_POISON: return "a poisoned base";
    AMO_FAULT_DATA_POISON: return "a poisoned operand";
    AMO_FAULT_MISALIGNED: return "a misaligned address";
    AMO_FAULT_PAGE: return "a page fault";
    default: return "an access fault";
  endcase
endfunction

// Killed entries stay in the ROB model until their index is dispatched again.
function automatic bit atomic_issued(int idx, ref_op op, bit live);
  if (u_rob.rob[idx] == null || u_rob.rob[idx].op != op || (live && u_rob.rob[idx].killed))
    return 0;
  return u_rob.rob[idx].sta_issued && (op.kind == K_LR || u_rob.rob[idx].std_issued);
endfunction

task automatic watch_amo_head_flush(string name, ref_op op, ref bit stop,
                                    output amo_head_round_t seen);
  int idx = -1;
  seen = '{-1, -1, 0, 0, 0, 0, 0};
  while (!stop) begin
    @(negedge clk);
    if (!rst_n) continue;
    if (idx < 0) begin
      idx = rob_idx_of(op);
      seen.first_idx = idx;
    end
    if (idx < 0) continue;
    if (seen.flush == 0 && flush_valid && flush_rob_idx == rob_idx_t'(idx)) begin
      seen.flush = cycle;
      seen.operands_in = atomic_issued(idx, op, 0);
    end
    if (seen.flush != 0 && seen.refetch_idx < 0) seen.refetch_idx = rob_idx_of(op);
    if (!(op_done_valid && op_done.rob_idx == rob_idx_t'(idx))) continue;
    if (seen.flush == 0) begin
      if (seen.first_done == 0) seen.first_done = cycle;
    end else if (cycle >= seen.flush + 2) begin
      if (atomic_issued(idx, op, 1)) begin
        seen.dones++;
        seen.done_fault = op_done.fault;
      end else
        fail($sformatf(
             "%s: op_done of kind %0d with fault %b for ROB %0d in cycle %0d, %0d cycles after the flush that killed it, before the refetched atomic issued",
             name,
             op_done.kind,
             op_done.fault,
             idx,
             cycle,
             cycle - seen.flush
             ));
    end
  end
endtask

// A poisoned base ranks above the address faults, and a poisoned operand below them.
function automatic int atomic_cause(ref_op op);
  ref_result_t expected = model.evaluate(op);
  lcr_cause_e  cause = CAUSE_NONE;
  if (op.base_poison) cause = CAUSE_HW_ERROR;
  else if (expected.fault) cause = expected.cause;
  else if (op.data_poison && op.kind != K_LR) cause = CAUSE_HW_ERROR;
  return int'(cause);
endfunction

// An LR, SC or AMO whose fault is known before it can start waits behind an older load that issues 80 cycles
// late, so it reaches the head with its address and operand issued. The ROB flushes it 0 to 8 cycles after the
// commit that makes it the head, as an interrupt, and dispatches it again under the same index. From the second
// cycle after the flush no op_done may name that index until the refetched atomic has issued. The refetched
// atomic must report once with its fault and trap with the model's cause. The ROB keeps the poison of a refetched
// atomic, as a core that reads the same poisoned register again would.
task automatic test_amo_fault_head_flush();
  // verilator no_inline_task
  longint unsigned x = DATA_VA + 4096 * 11 + 'h2c0;
  ref_kind_e kinds[3] = '{K_AMO, K_SC, K_LR};
  int rounds = 0;
  int unsigned before_done = 0;
  int unsigned after_done = 0;
  map_sv39();
  gap_max = 0;
  disp_slot_pct = 100;
  u_rob.keep_poison = 1;
  void'(load(x, 8, 0, -1, 0));
  wait_idle("warming the atomics' line");
  foreach (kinds[k]) begin
    for (int f = 0; f <= int'(AMO_FAULT_ACCESS); f++) begin
      amo_fault_e fault = amo_fault_e'(f);
      if (kinds[k] == K_LR && fault == AMO_FAULT_DATA_POISON) continue;
      for (int delay = 0; delay <= AMO_HEAD_FLUSH_LAST; delay++) begin
        longint unsigned offset = 8 * longint'(rounds % 8);
        longint unsigned va = x + offset;
        int bytes = 8;
        lcr_amo_e func = lcr_amo_e'(urange(0, 8));
        bit aq = chance(30);
        bit rl = chance(30);
        string fault_text = amo_fault_text(fault);
        ref_op op;
        amo_head_round_t seen;
        bit stop = 0;
        string name;
        string done_text = "no op_done before it";
        longint unsigned flushes_before = u_rob.head_flushes;
        longint unsigned traps_before = u_rob.traps;
        int cause;
        int trapped_cause = -1;
        case (fault)
          AMO_FAULT_MISALIGNED: begin
            va += 4;
            if (kinds[k] == K_SC) begin
              va += 1;
              bytes = 4;
            end
          end
          AMO_FAULT_PAGE: va = FAULT_VA + 'h8 + offset;
          AMO_FAULT_ACCESS: va = IO_VA + 'h40 + offset;
          default: ;
        endcase

        // The older load holds the head while the atomic issues.
        void'(load(lines[rounds%lines.size()], 8, 0, 80, 0));
        op = atomic_op(kinds[k], func, va, bytes, {$urandom, $urandom}, aq, rl, 1, 0);
        op.base_poison = fault == AMO_FAULT_BASE_POISON;
        op.data_poison = fault == AMO_FAULT_DATA_POISON;
        void'(load(lines[(rounds+5)%lines.size()], 8, 0, -1, 0));
        cause = atomic_cause(op);
        name = $sformatf(
            "%s with %s, flushed %0d cycles after the commit that makes it the head",
            op.text(),
            fault_text,
            delay
        );
        u_rob.head_flush_op = op;
        u_rob.head_flush_delay = delay;
        u_rob.head_flush_wait = -1;
        fork
          watch_amo_head_flush(name, op, stop, seen);
          begin
            wait_idle(name);
            stop = 1;
          end
        join
        u_rob.head_flush_op = null;
        rounds++;

        // Flush, refetch and trap
        if (u_rob.trap_cause.exists(op.seq)) trapped_cause = u_rob.trap_cause[op.seq];
        check(cause != int'(CAUSE_NONE), $sformatf("%s: the model finds no fault", name));
        check(u_rob.head_flushes == flushes_before + 1 && seen.flush != 0, $sformatf(
              "%s: the atomic was not flushed", name));
        check(seen.operands_in, $sformatf("%s: flushed before its operands issued", name));
        check(seen.refetch_idx == seen.first_idx, $sformatf(
              "%s: dispatched again as ROB %0d, first as ROB %0d",
              name,
              seen.refetch_idx,
              seen.first_idx
              ));
        check(seen.dones == 1 && seen.done_fault, $sformatf(
              "%s: %0d op_done of the refetched atomic with fault %b, expected one with fault",
              name,
              seen.dones,
              seen.done_fault
              ));
        check(u_rob.traps == traps_before + 1 && trapped_cause == cause && result_of_op(op) == -1,
              $sformatf(
              "%s: %0d traps, cause %0d, expected one trap with cause %0d",
              name,
              u_rob.traps - traps_before,
              trapped_cause,
              cause
              ));
        if (seen.first_done == 0 || seen.flush < seen.first_done) before_done++;
        else after_done++;
        if (seen.first_done != 0) done_text = $sformatf("op_done in cycle %0d", seen.first_done);
        $display("case %s: flush in cycle %0d, %s", name, seen.flush, done_text);
      end
    end
  end
  u_rob.keep_poison = 0;
  gap_max = 1;
  disp_slot_pct = 80;
  $display(
      "atomic fault flushed at the head: %0d rounds, %0d flushed before its op_done, %0d after it",
      rounds, before_done, after_done);
  expect_reached("faulting atomic flushed before its op_done", 0, before_done);
  expect_reached("faulting atomic flushed after its op_done", 0, after_done);
  drain_and_compare();
endtask
