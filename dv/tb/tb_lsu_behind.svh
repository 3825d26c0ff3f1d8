// FLUSHES BEHIND A GRANTED HEAD
// Counts of flushes behind the head by its kind: while it asks for its grant, from the grant (or from the
// start of a fence) to its completion, and in the cycle of its commit
function automatic void report_behind_grant(string what, ref_kind_e kind);
  longint unsigned asking = u_rob.flushes_before_grant[kind];
  longint unsigned granted = u_rob.flushes_before_done[kind];
  longint unsigned at_commit = u_rob.flushes_at_commit[kind];
  $display(
      "flushes behind %s: %0d while it asks, %0d before its completion, %0d in the cycle of its commit",
      what, asking, granted, at_commit);
  if (kind != K_FENCE) expect_reached($sformatf("flush behind %s that asks", what), 0, asking);
  expect_reached($sformatf("flush behind %s before its completion", what), 0, granted);
  expect_reached($sformatf("flush behind %s in the cycle of its commit", what), 0, at_commit);
endfunction

function automatic void report_grant_flushes();
  $display(
      "flushes behind a granted head: %0d wrong paths resolved, %0d grants in the cycle of a flush",
      u_rob.resolves_behind_grant, u_rob.grants_in_flush);
  expect_reached("wrong path resolved behind a granted head", 0, u_rob.resolves_behind_grant);
  expect_reached("grant in the cycle of a younger flush", 0, u_rob.grants_in_flush);
endfunction

// Random loads, stores and fences among AMOs, LR/SC pairs and uncached loads and stores, some of them denied,
// with probes, wrong paths, random flushes and interrupts. The ROB model also flushes from a random younger op
// while the head holds its grant or waits as a fence, lets wrong paths resolve over a granted head and may
// grant in the cycle of such a flush. The head must run once and commit or trap. Old values, SC results,
// uncached load values and traps come from the reference model. Each uncached access sends exactly one
// message, and final memory matches the model.
task automatic test_flush_behind_grant(int rounds);
  // verilator no_inline_task
  longint unsigned words[$];
  longint unsigned shared_words[$];
  int io_loads = 0;
  int io_stores = 0;
  longint unsigned gets_before;
  longint unsigned puts_before;
  map_sv39();
  share_lines(6);
  foreach (lines[i]) begin
    if (!shared_lines.exists(pa_of(lines[i]) >> 6))
      for (int w = 0; w < 8; w++) words.push_back(lines[i] + 8 * w);
    else for (int w = 1; w < 8; w += 2) shared_words.push_back(lines[i] + 8 * w);
  end
  // One device word in eight refuses its access.
  for (int w = 0; w < 64; w += 8)
    for (int b = 0; b < 8; b++) model.io_denied[IO_PA+'h600+8*w+b] = 1;
  gets_before = uncached_gets;
  puts_before = uncached_puts;
  mispredict_pct = 8;
  flush_real_pct = 1;
  probe_pct = 3;
  grant_jitter = 16;
  u_rob.interrupt_pct = 2;
  u_rob.flush_behind_grant_pct = 20;

  for (int n = 0; n < rounds; n++) begin
    longint unsigned va = words[urange(0, words.size()-1)];
    int bytes = chance(50) ? 8 : 4;
    int io_bytes = 1 << urange(0, 3);
    int io_offset = 8 * urange(0, 63) + io_bytes * urange(0, 8 / io_bytes - 1);
    longint unsigned io_va = IO_VA + 'h600 + io_offset;
    if (chance(50)) va = shared_words[urange(0, shared_words.size()-1)];
    if (bytes == 4) va += 4 * urange(0, 1);
    random_ops(urange(1, 4));
    case (urange(
        0, 8
    ))
      0, 1:
      void'(amo(lcr_amo_e'(urange(0, 8)), va, bytes, {$urandom, $urandom}, chance(30), chance(30)));
      2: void'(lr(va, bytes, chance(30)));
      3: void'(sc(va, bytes, {$urandom, $urandom}, 0, chance(30)));
      4: begin
        void'(lr(va, bytes, chance(30)));
        void'(sc(va, bytes, {$urandom, $urandom}, 0, chance(30)));
      end
      5, 6: begin
        void'(load(io_va, io_bytes, chance(20) && io_bytes < 8));
        io_loads++;
      end
      7: begin
        void'(store(io_va, io_bytes, {$urandom, $urandom}));
        io_stores++;
      end
      default: void'(fence(4'b0011, 4'b0011));
    endcase
  end
  wait_idle("random traffic with flushes behind granted heads");
  mispredict_pct = 0;
  flush_real_pct = 0;
  u_rob.interrupt_pct = 0;
  u_rob.flush_behind_grant_pct = 0;

  $display(
      "atomics: %0d committed, %0d SCs failed, %0d traps, %0d interrupts before and %0d after a grant",
      u_rob.atomics_committed, u_rob.sc_failures, u_rob.traps, u_rob.interrupts_before_grant,
      u_rob.interrupts_after_grant);
  check(u_rob.atomics_committed > rounds / 4, $sformatf(
        "%0d atomics committed in %0d rounds", u_rob.atomics_committed, rounds));
  check(uncached_gets - gets_before == io_loads, $sformatf(
        "%0d uncached gets for %0d uncached loads", uncached_gets - gets_before, io_loads));
  check(uncached_puts - puts_before == io_stores, $sformatf(
        "%0d uncached puts for %0d uncached stores", uncached_puts - puts_before, io_stores));
  report_behind_grant("an AMO", K_AMO);
  report_behind_grant("an LR", K_LR);
  report_behind_grant("an SC", K_SC);
  report_behind_grant("an uncached load", K_LOAD);
  report_behind_grant("an uncached store", K_STORE);
  report_behind_grant("a fence", K_FENCE);
  report_grant_flushes();
  drain_and_compare();
endtask

// Random vector loads and stores of every mode among scalar loads, stores and fences, with the same flushes.
// Some vector ops run into an unmapped page and trap. The reference model checks destination groups, traps
// and final memory.
task automatic test_vec_flush_behind_grant(int rounds);
  // verilator no_inline_task
  lcr_vmode_e modes[6] = '{
      VMODE_UNIT,
      VMODE_STRIDED,
      VMODE_IDX_ORD,
      VMODE_IDX_UNORD,
      VMODE_WHOLE,
      VMODE_MASK
  };
  map_vec();
  vrf_ready_pct = 50;
  vrf_rsp_pct   = 40;
  for (int round = 0; round < rounds; round++) begin
    int index_eew = urange(0, 3);
    longint unsigned limit = (index_eew == 0) ? 248 : 8192;
    longint unsigned none[$];
    randomize_vregs();
    poke_indices(24, 8, index_eew, 8, limit, none);
    mispredict_pct = 6;
    flush_real_pct = 1;
    probe_pct = 2;
    u_rob.flush_behind_grant_pct = 20;
    for (int n = 0; n < 60; n++) begin
      if (chance(45)) begin
        lcr_vmode_e mode = modes[urange(0, 5)];
        ref_vop op = random_vop(mode, chance(60), 24, index_eew, limit, chance(20));
        if (chance(8) && mode != VMODE_IDX_ORD && mode != VMODE_IDX_UNORD)
          op.base = PAIR_VA + 8192 * urange(
              PAIRS - 8, PAIRS - 1
          ) + 4096 - op.data_bytes() * urange(
              0, 3
          );
      end else random_ops(1, 55, 10);
    end
    wait_idle($sformatf("vector round %0d with flushes behind granted heads", round));
    mispredict_pct = 0;
    flush_real_pct = 0;
    probe_pct = 0;
    u_rob.flush_behind_grant_pct = 0;
  end
  check_vec_ops_ended();
  vec_report();
  report_behind_grant("a vector store", K_VSTORE);
  report_grant_flushes();
  drain_and_compare();
endtask
