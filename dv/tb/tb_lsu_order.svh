// ORDERING, SPLIT AND REPLAY TESTS
localparam longint unsigned SPLIT_VA = 64'h4400_0000;  // two pages whose frames are far apart
localparam longint unsigned SPLIT_PA_LOW = DATA_PA + 'h4_0000;
localparam longint unsigned SPLIT_PA_HIGH = DATA_PA + 'h7_3000;
localparam longint unsigned EDGE_VA = 64'h4500_0000;  // a mapped page ahead of a faulting one

// REPLAY REASONS
// The L3 result of each pipe names the reason of every replay, so a directed test can show that
// its replay really happened.
int unsigned replays[lcr_replay_e];

`ifndef LCR_GATES
always @(posedge clk) begin
  if (rst_n) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      if (u_dut.ld_result[p].valid && u_dut.ld_result[p].outcome == LD_REPLAY) begin
        automatic lcr_replay_e reason = u_dut.ld_result[p].reason;
        replays[reason] = replays.exists(reason) ? replays[reason] + 1 : 1;
      end
    end
  end
end
`endif

function automatic int unsigned replay_count(lcr_replay_e reason);
  return replays.exists(reason) ? replays[reason] : 0;
endfunction

// FIRST WRITEBACKS
// Value and cycle of the first writeback of each program op, before any flush refetches it
typedef struct {
  longint unsigned edge_at;
  longint unsigned data;
  bit poison;
} first_wb_t;

first_wb_t first_wb[int];

always @(posedge clk) begin
  if (rst_n) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_wb_valid[p] && u_rob.rob[ld_wb[p].rob_idx] != null) begin
        automatic ref_op op = u_rob.rob[ld_wb[p].rob_idx].op;
        if (!u_rob.rob[ld_wb[p].rob_idx].wrong_path && op.seq >= 0 && !first_wb.exists(op.seq))
          first_wb[op.seq] = '{cycle, ld_wb[p].data, ld_wb[p].poison};
      end
    end
  end
end

// Cycle in which a program op first issued on a load pipe, 0 while it has not
function automatic longint unsigned issue_edge_of(ref_op op);
  for (int i = 0; i < 256; i++)
  if (u_rob.rob[i] != null && u_rob.rob[i].op == op && !u_rob.rob[i].killed &&
      u_rob.rob[i].ld_issued)
    return u_rob.rob[i].issue_edge;
  return 0;
endfunction

// STORE-LOAD ORDER
// A store whose address issues late, followed by loads of its bytes that issue at once. Shared
// lines take stores only in their even words.
function automatic void alias_group(longint unsigned hot[$]);
  longint unsigned line_va = hot[urange(0, hot.size()-1)];
  bit shared = shared_lines.exists(pa_of(line_va) >> 6);
  int bytes = 1 << urange(0, 3);
  int offset = bytes * urange(0, 64 / bytes - 1);
  int loads = urange(1, 3);
  if (shared) offset = 16 * urange(0, 3) + bytes * urange(0, 8 / bytes - 1);
  void'(store(line_va + offset, bytes, {$urandom, $urandom}, urange(6, 30), 0));
  for (int n = 0; n < loads; n++) begin
    int load_bytes = 1 << urange(0, 3);
    int load_offset = (offset + urange(0, bytes - 1)) & ~(load_bytes - 1);
    void'(load(
        line_va + load_offset, load_bytes, chance(20) && load_bytes < 8, urange(1, 4), urange(0, 1)
    ));
  end
endfunction

// Random traffic where loads issue ahead of older store addresses that alias them.
task automatic test_order_random(int count);
  // verilator no_inline_task
  longint unsigned hot[$];
  map_sv39();
  share_lines(6);
  hold_loads_for_stores = 0;
  mispredict_pct = 8;
  flush_real_pct = 1;
  probe_pct = 3;
  grant_jitter = 16;
  for (int i = 0; i < 10; i++) hot.push_back(lines[i*7%lines.size()]);
  for (int n = 0; n < count; n++) begin
    if (chance(40)) alias_group(hot);
    else random_ops(1);
  end
  wait_idle("running aliasing traffic");
  mispredict_pct = 0;
  flush_real_pct = 0;
  $display("ordering: %0d replays reported, %0d answered by a flush", u_rob.ordreps,
           u_rob.ordrep_flushes);
  expect_reached("store-load violations flushed", 0, u_rob.ordrep_flushes);
  drain_and_compare();
endtask

// LOAD-LOAD ORDER
// Pairs of loads of one shared word where the younger issues first. Returns the number of pairs
// whose younger load read first and saw a different value, which is the reordering that the
// load-load check must undo.
function automatic int count_exposed(ref_op older_loads[$], ref_op younger_loads[$]);
  int exposed = 0;
  foreach (older_loads[i]) begin
    int o = older_loads[i].seq;
    int y = younger_loads[i].seq;
    if (first_wb.exists(
            o
        ) && first_wb.exists(
            y
        ) && first_wb[y].edge_at < first_wb[o].edge_at && first_wb[y].data != first_wb[o].data)
      exposed++;
  end
  return exposed;
endfunction

function automatic longint unsigned shared_word_va(int index);
  longint unsigned line_va = lines[index*3%lines.size()];
  return line_va + 8 * (2 * urange(0, 3) + 1);
endfunction

// Random traffic on lines that other harts write, with each shared word read twice out of order.
task automatic test_load_load(int rounds);
  // verilator no_inline_task
  ref_op older_loads[$];
  ref_op younger_loads[$];
  int exposed;
  map_sv39();
  share_lines(12);
  // Probes go to the shared lines only, so that the pairs meet other harts' writes often.
  probe_lines.delete();
  foreach (shared_lines[line]) probe_lines.push_back(line);
  probe_pct = 8;
  other_write_pct = 100;
  mispredict_pct = 5;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned va = shared_word_va(urange(0, 11));
    int bytes = 1 << urange(0, 3);
    va += bytes * urange(0, 8 / bytes - 1);
    older_loads.push_back(load(va, bytes, 0, urange(20, 80)));
    younger_loads.push_back(load(va, bytes, 0, 1, 0));
    random_ops(urange(0, 3));
  end
  wait_idle("running load pairs");
  mispredict_pct = 0;
  exposed = count_exposed(older_loads, younger_loads);
  $display("load-load: %0d of %0d pairs read out of order across a write, %0d ordering replays",
           exposed, rounds, u_rob.ordreps);
  expect_reached("load pairs reordered across another hart's write", 0, exposed);
  drain_and_compare();
endtask

// DR-04: a probe to I whose handshake falls in L1, L2 or L3 of the younger of two loads of one
// word, swept over offsets from the younger load's issue. The older load issues after the probe
// and misses.
int unsigned probe_stage_hits[4];

task automatic test_ll_probe(int rounds);
  // verilator no_inline_task
  ref_op older_loads[$];
  ref_op younger_loads[$];
  int exposed;
  map_sv39();
  share_lines(12);
  issue_gap_pct = 0;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned va = shared_word_va(round % 12);
    longint unsigned line = pa_of(va) >> 6;
    int offset = round % 8;
    ref_op older_load;
    ref_op younger_load;
    longint unsigned issued;
    longint unsigned handshake = 0;
    void'(load(va - 8, 8, 0, 0, 0));  // the line is held before the pair runs
    wait_idle("bringing the line in");
    older_load   = load(va, 8, 0, 60);
    younger_load = load(va, 8, 0, 1, 0);
    older_loads.push_back(older_load);
    younger_loads.push_back(younger_load);
    fork
      begin
        issued = 0;
        for (int n = 0; n < 400 && issued == 0; n++) begin
          @(posedge clk);
          issued = issue_edge_of(younger_load);
        end
        while (cycle < issued + offset) @(posedge clk);
        probe_queue.push_back('{line, PRB_TO_I, 8});
        for (int n = 0; n < 400 && handshake == 0; n++) begin
          @(posedge clk);
          if (prb_valid && prb_ready && prb.line == line) handshake = cycle;
        end
        if (issued != 0 && handshake > issued && handshake - issued <= 3)
          probe_stage_hits[handshake-issued]++;
      end
      wait_idle("probe against a load pair");
    join
  end
  exposed = count_exposed(older_loads, younger_loads);
  $display("DR-04: probes in L1 %0d, L2 %0d, L3 %0d of the younger load; %0d pairs exposed",
           probe_stage_hits[1], probe_stage_hits[2], probe_stage_hits[3], exposed);
  for (int stage = 1; stage <= 3; stage++)
    expect_reached($sformatf("probe in L%0d of the younger load", stage), 0,
                   probe_stage_hits[stage]);
  expect_reached("load pairs reordered across the probe", 0, exposed);
  drain_and_compare();
endtask

// REPLAY CAUSES
// Each case makes its replay happen, shown by the reason counts of the L3 results, and the
// values of the loads and the final memory are checked as everywhere.
task automatic replay_bank(int rounds);
  int unsigned start_count = replay_count(RP_BANK);
  // Sets 0 and 4 share sub-bank 0 and differ in their row. Equal offsets share the bank.
  issue_gap_pct = 0;
  disp_slot_pct = 100;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned a = set_line(4 * (round % 4), round % 16);
    longint unsigned b = set_line(4 * (round % 4) + 16, (round + 5) % 16);
    int offset = 8 * (round % 8);
    void'(load(a, 8, 0, 0, 0));
    void'(load(b, 8, 0, 0, 0));
    wait_idle("bringing two lines in");
    void'(store(b + offset, 8, {$urandom, $urandom}, 1, 0));
    for (int n = 0; n < 4; n++) begin
      void'(load(a + offset, 8, 0, 6, 0));
      void'(load(b + offset, 8, 0, 6, 0));
    end
    wait_idle("loads on one sub-bank");
  end
  issue_gap_pct = 20;
  disp_slot_pct = 80;
  expect_reached("sub-bank conflict replays", start_count, replay_count(RP_BANK));
endtask

task automatic replay_mshr_full(int rounds);
  int unsigned start_count = replay_count(RP_MSHR_FULL);
  grant_latency = 200;
  for (int round = 0; round < rounds; round++) begin
    for (int n = 0; n < 24; n++) void'(load(fresh_line() + 8 * (n % 8), 8, 0, 0, 0));
    wait_idle("24 misses");
  end
  grant_latency = 40;
  expect_reached("full MSHR replays", start_count, replay_count(RP_MSHR_FULL));
endtask

task automatic replay_tlb(int rounds);
  int unsigned tlb_start = replay_count(RP_TLB);
  int unsigned full_start = replay_count(RP_WALK_FULL);
  walk_latency_max = 80;
  for (int round = 0; round < rounds; round++) begin
    void'(sfence_vma(1, 1, 0, 0));
    for (int page = 0; page < 10; page++)
    void'(load(DATA_VA + 4096 * ((page + round) % 16) + 64 * urange(0, 63), 8, 0, 1, 0));
    wait_idle("loads to pages out of the DTLB");
  end
  walk_latency_max = 40;
  expect_reached("DTLB miss replays", tlb_start, replay_count(RP_TLB));
  expect_reached("walk-full replays", full_start, replay_count(RP_WALK_FULL));
endtask

// A load that a store covers in part, and one that a store covers whose data comes late
task automatic replay_partial_forward(int rounds);
  int unsigned start_count = replay_count(RP_STORE);
  for (int round = 0; round < rounds; round++) begin
    longint unsigned base = lines[round%lines.size()] + 8 * (round % 6);
    ref_op late = store(base + 8, 4, {$urandom, $urandom}, 1, 0);
    late.data_delay = 40;
    void'(store(base + 2, 2, {$urandom, $urandom}, 1, 0));
    void'(load(base, 8, 0, 8, 0));  // partial cover
    void'(load(base + 8, 4, 0, 8, 0));  // data missing
    void'(load(base + 6, 4, 1, 8, 0));  // partial cover of the late store
    wait_idle("partial forwarding");
  end
  expect_reached("partial forward replays", start_count, replay_count(RP_STORE));
endtask

task automatic test_replay(string which);
  // verilator no_inline_task
  map_sv39();
  case (which)
    "bank":  replay_bank(24);
    "mshr":  replay_mshr_full(4);
    "tlb":   replay_tlb(6);
    "store": replay_partial_forward(16);
    default: fail($sformatf("unknown replay case %s", which));
  endcase
  drain_and_compare();
endtask

// MISALIGNED SPLIT
// Two pages whose frames lie apart, and page pairs where one half of a crossing access faults
function automatic void map_split_pages();
  pages.map(SPLIT_VA, 0, SPLIT_PA_LOW, RWAD);
  pages.map(SPLIT_VA + 'h1000, 0, SPLIT_PA_HIGH, RWAD);
  // Pairs of pages 2k and 2k+1 at EDGE_VA, crossed by accesses at the end of page 2k
  pages.map(EDGE_VA + 'h1000, 0, DATA_PA + 'h5_1000, RWAD);  // low half unmapped
  pages.map(EDGE_VA + 'h2000, 0, DATA_PA + 'h5_2000, RWAD);  // high half unmapped
  pages.map(EDGE_VA + 'h4000, 0, DATA_PA + 'h5_4000, RWAD);
  pages.map(EDGE_VA + 'h5000, 0, DATA_PA + 'h5_5000, 8'h43);  // high half read-only
  pages.map(EDGE_VA + 'h6000, 0, DATA_PA + 'h5_6000, RWAD);
  pages.map(EDGE_VA + 'h7000, 0, PMP_PA, RWAD);  // high half denied by PMP
  pages.map(EDGE_VA + 'h8000, 0, DATA_PA + 'h5_8000, RWAD);
  pages.map(EDGE_VA + 'h9000, 0, IO_PA + 'h1000, RWAD);  // high half in the device region
  pages.map(EDGE_VA + 'ha000, 0, DATA_PA + 'h5_a000, RWAD);
  pages.map(EDGE_VA + 'hb000, 0, 64'h0, RWAD);  // high half in no PMA region
  pages.map(EDGE_VA + 'hc000, 0, IO_PA + 'h2000, RWAD);  // low half in the device region
  pages.map(EDGE_VA + 'hd000, 0, DATA_PA + 'h5_d000, RWAD);
  pages.map(EDGE_VA + 'he000, 0, PMP_PA + 'h1000, RWAD);  // low denied by PMP, high unmapped
endfunction

// Line-crossing offset of an access of the given size, so that the low half holds 1 to bytes-1
function automatic int crossing_offset(int bytes);
  return 64 - urange(1, bytes - 1);
endfunction

function automatic void split_values(int rounds);
  for (int round = 0; round < rounds; round++) begin
    bit page = round % 3 == 2;
    int bytes = 2 << urange(0, 2);
    longint unsigned line_va = page ? SPLIT_VA + 'hfc0 : lines[urange(0, lines.size()-1)];
    longint unsigned va;
    if (!page && shared_lines.exists(pa_of(line_va) >> 6)) line_va = DATA_VA + 'h3000 + 64 * round;
    if (!page && ((line_va + 64) & 'hfff) == 0) line_va -= 64;
    va = line_va + crossing_offset(bytes);
    void'(load(va, bytes, chance(30)));
    void'(store(va, bytes, {$urandom, $urandom}));
    void'(load(va, bytes, chance(30), 4));
    begin
      int other = 2 << urange(0, 2);
      void'(load(line_va + crossing_offset(other), other, chance(30), 4));
    end
  end
endfunction

function automatic void split_faults();
  int sizes[3] = '{2, 4, 8};
  foreach (sizes[i]) begin
    int bytes = sizes[i];
    for (int p = 0; p < 16; p += 2) begin
      longint unsigned va = EDGE_VA + 'h1000 * (p + 1) - urange(1, bytes - 1);
      void'(load(va, bytes));
      void'(store(va, bytes, {$urandom, $urandom}));
    end
  end
endfunction

// A crossing store forwards from each half to loads of its bytes, and a load that needs more
// than one half holds waits.
function automatic void split_forwarding(int rounds);
  for (int round = 0; round < rounds; round++) begin
    longint unsigned boundary = DATA_VA + 'h5000 + 64 * (round + 1);
    ref_op late = store(boundary - 4, 8, {$urandom, $urandom}, 1, 0);
    late.data_delay = (round % 2) ? 30 : 0;
    void'(load(boundary - 4, 4, 0, 6, 0));  // low half only
    void'(load(boundary, 4, 1, 6, 0));  // high half only
    void'(load(boundary - 4, 8, 0, 6, 0));  // both halves
    void'(load(boundary - 1, 2, 0, 6, 0));  // one byte of each
    void'(load(boundary - 8, 8, 0, 6, 0));  // partly covered by the low half
    void'(load(boundary + 2, 4, 0, 6, 0));  // partly covered by the high half
  end
endfunction

// A crossing load with an uncorrectable word in one half, or forwarding poisoned store data into
// one half. Returns the number of such loads that committed instead of trapping or poisoning.
task automatic split_poison(int rounds);
  start_fill_faults();
  for (int round = 0; round < rounds; round++) begin
    longint unsigned low = fresh_line();
    longint unsigned high = fresh_line();
    bit in_high = round % 2;
    fill_fault_t fault;
    ref_op op;
    fault.line = line_pa(in_high ? high : low);
    fault.beat = !in_high;
    fault.word = in_high ? 0 : 3;
    fault.first = urange(0, 71);
    fault.second = (fault.first + urange(1, 71)) % 72;
    fault.corrupt = round % 4 == 3;
    fill_faults.push_back(fault);
    ue_lines[fault.line] = 0;
    op = load(low + 60, 8, 0, 1, 0);
    wait_idle("crossing load over an uncorrectable word");
    check(!u_rob.load_values.exists(op.seq), $sformatf(
          "%s committed over an uncorrectable word in its %s half",
          op.text(),
          in_high ? "high" : "low"
          ));
  end
  stop_fill_faults();

  // Poisoned store data in one half, clean cache bytes in the other
  for (int round = 0; round < rounds; round++) begin
    longint unsigned low = fresh_line();
    longint unsigned high = fresh_line();
    bit in_high = round % 2;
    ref_op poisoned = store(in_high ? high : low + 60, 4, {$urandom, $urandom}, 1, 0);
    ref_op op;
    poisoned.data_poison = 1;
    op = load(low + 62, 4, 0, 6, 0);
    wait_idle("crossing load over poisoned store data");
    check(!u_rob.load_values.exists(op.seq), $sformatf(
          "%s took poisoned store data into its %s half and committed",
          op.text(),
          in_high ? "high" : "low"
          ));
  end
endtask

int unsigned split_order_seen;

// The halves of a crossing store drain in order: once another hart sees the high half in line Y,
// it must also see the low half in line X.
task automatic split_drain_order(int rounds);
  for (int round = 0; round < rounds; round++) begin
    longint unsigned x = fresh_line();
    longint unsigned y = fresh_line();
    longint unsigned x_pa = line_pa(x) << 6;
    longint unsigned y_pa = line_pa(y) << 6;
    longint unsigned data = {$urandom, $urandom};
    bit seen_high = 0;
    if (round % 2) void'(load(x + 8, 8, 0, 0, 0));  // X already held in half the rounds
    void'(store(x + 60, 8, data, 1, 0));
    fork
      begin
        for (int n = 0; n < 60 && !seen_high; n++) begin
          probe_line(y_pa >> 6, PRB_TO_S);
          seen_high = read_l2(y_pa, 4) == data[63:32];
          repeat (urange(0, 6)) @(posedge clk);
        end
        if (seen_high) begin
          probe_line(x_pa >> 6, PRB_TO_S);
          check(
              read_l2(x_pa + 60, 4) == data[31:0], $sformatf(
              "split drain: the high half of the store at %h is visible before its low half", x + 60
              ));
          split_order_seen++;
        end
      end
      wait_idle("split drain order");
    join
    void'(fence(4'b0011, 4'b0011));
    wait_idle("split drain order fence");
  end
endtask

task automatic test_split();
  map_sv39();
  u_apb.irq_allowed = 1;
  map_split_pages();
  split_values(60);
  wait_idle("crossing loads and stores");
  split_faults();
  wait_idle("crossing accesses with a faulting half");
  split_forwarding(16);
  wait_idle("forwarding from crossing stores");
  split_poison(8);
  split_drain_order(12);
  expect_reached("split store halves seen by another hart", 0, split_order_seen);
  drain_and_compare();
endtask

// UE_COUNT of the error log
task automatic read_ue_count(output longint unsigned value);
  logic [APB_DATA_W-1:0] data;
  logic error;
  u_apb.transfer(0, REG_UE_COUNT, '0, 3'b001, data, error);
  check(!error, "UE_COUNT read gave an error response");
  value = data;
endtask

// The corner case of a misaligned store S forwarded across lines X and Y, with a double-bit error
// in word 7 of X and Y probed away.
task automatic test_split_corner(int rounds);
  map_sv39();
  u_apb.irq_allowed = 1;
  start_fill_faults();
  for (int round = 0; round < rounds; round++) begin
    longint unsigned x = fresh_line();
    longint unsigned y = fresh_line();
    longint unsigned x_line = line_pa(x);
    longint unsigned y_line = line_pa(y);
    fill_fault_t fault;
    ref_op s;
    ref_op covered;
    ref_op partial;
    ref_op word_after;
    ref_op y_after;
    int y_acquires;
    longint unsigned ue_before;
    longint unsigned ue_after;

    // X with the error in word 7, Y held and then probed away
    fault.line = x_line;
    fault.beat = 1;
    fault.word = 3;
    fault.first = urange(0, 71);
    fault.second = (fault.first + urange(1, 71)) % 72;
    fault.corrupt = 0;
    fill_faults.push_back(fault);
    ue_lines[x_line] = 0;
    void'(load(x, 8, 0, 0, 0));
    void'(load(y + 8, 8, 0, 0, 0));
    wait_idle("bringing X and Y in");
    probe_line(y_line, PRB_TO_I);
    y_acquires = acquires_of(y_line);

    // The covered load forwards both halves from S and logs no error
    read_ue_count(ue_before);
    s = store(x + 60, 8, {$urandom, $urandom}, 1, 0);
    covered = load(x + 60, 8, 0, 4, 0);
    fork
      begin
        while (!first_wb.exists(covered.seq)) @(posedge clk);
        check(acquires_of(y_line) == y_acquires, $sformatf(
              "corner case: the load covered by S acquired Y (%0d acquires before, %0d after)",
              y_acquires,
              acquires_of(
                  y_line
              )
              ));
        check(!first_wb[covered.seq].poison, "corner case: the load covered by S is poisoned");
      end
      wait_idle("corner case loads");
    join
    check(u_rob.load_values.exists(covered.seq), $sformatf(
          "corner case: %s trapped instead of forwarding from S", covered.text()));
    repeat (LOG_SETTLE) @(posedge clk);
    read_ue_count(ue_after);
    // The drain's read-modify-write read of word 7 for S's low half logs one uncorrected event (drain
    // source), and the covered load, which forwards, must add none.
    check(ue_after == ue_before + 1, $sformatf(
          "corner case: %0d uncorrected errors logged while S drained and the covered load forwarded, expected 1",
          ue_after - ue_before
          ));

    // A load that also needs cache bytes of word 7 waits for S and then faults
    s = store(x + 60, 8, {$urandom, $urandom}, 1, 0);
    partial = load(x + 58, 4, 0, 4, 0);
    wait_idle("corner case partial load");
    check(!u_rob.load_values.exists(partial.seq), $sformatf(
          "corner case: %s committed instead of faulting on word 7 of X", partial.text()));

    // After S drains, Y holds its high half and word 7 of X stays uncorrectable
    void'(fence(4'b0011, 4'b0011));
    word_after = load(x + 56, 8, 0, 1, 0);
    y_after = load(y, 4, 0, 1, 0);
    wait_idle("corner case after the drain");
    check(!u_rob.load_values.exists(word_after.seq), $sformatf(
          "corner case: %s committed after S drained into the uncorrectable word", word_after.text()
          ));
    check(u_rob.load_values.exists(y_after.seq), $sformatf(
          "corner case: %s did not commit", y_after.text()));
  end
  stop_fill_faults();
  drain_and_compare();
endtask

// FLUSH, FAULT WRITE AND FILL IN ONE CYCLE
// A mispredict flush from a missing load M kills M and a younger load F whose pass faults. F is
// released so that it reaches L3, where its fault would be written, in a range of cycles around
// M's fill, and the flush is timed on F's wakeup so that the LSU applies it in that L3 cycle.
ref_op aligned_fault_op;
rob_idx_t aligned_fault_rob;
bit [2:0] fault_wakeup_history;  // F woken up in the last cycles, newest in bit 0
bit [1:0] flush_history_seen;
int unsigned aligned_events;

always @(posedge clk) begin
  automatic bit woken = 0;
  for (int p = 0; p < LD_PIPES; p++)
  woken |= aligned_fault_op != null && ld_wakeup_valid[p] && ld_wakeup_rob_idx[p] ==
      aligned_fault_rob;
  if (rst_n && lsu_order_tap_pkg::fill_now && lsu_order_tap_pkg::flush_now &&
      flush_history_seen[0] && fault_wakeup_history[1])
    aligned_events++;
  fault_wakeup_history = {fault_wakeup_history[1:0], woken};
  flush_history_seen   = {flush_history_seen[0], flush_valid};
end

// The cycle of a flush driven by the ROB, a fill at the load queue and L3 of the killed load F
flush_meets_fill_and_fault :
cover property (@(posedge clk) disable iff (!rst_n)
    lsu_order_tap_pkg::fill_now && lsu_order_tap_pkg::flush_now && $past(
    flush_valid
) && $past(
    fault_wakeup_history[0]
));

task automatic test_flush_fill(int rounds);
  // verilator no_inline_task
  set_csr(default_csr(PRIV_M, SATP_BARE));
  issue_gap_pct = 0;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned m_pa = 64'h8030_0000 + 64 * round;
    ref_op m_load = load(m_pa + 8, 8, 0, 0, 0);
    ref_op f_load = load(64'h40 + 8 * (round % 4), 8, 0, 100_000, 0);  // no PMA region
    int offset = round % 12;
    aligned_fault_op = f_load;
    u_rob.hook_wakeup_op = f_load;
    u_rob.hook_flush_op = m_load;
    fork
      begin
        // Release F once M's grant is on the link
        for (int n = 0; n < 2000; n++) begin
          @(posedge clk);
          if (u_l2.response_active && u_l2.current.line == (m_pa >> 6)) break;
        end
        repeat (offset) @(posedge clk);
        for (int i = 0; i < 256; i++) begin
          if (u_rob.rob[i] != null && u_rob.rob[i].op == f_load && !u_rob.rob[i].killed) begin
            aligned_fault_rob = i;
            u_rob.rob[i].ready_edge = cycle;
          end
        end
        f_load.issue_delay = 1;
      end
      wait_idle("flush against a fill and a fault");
    join
    aligned_fault_op = null;
    u_rob.hook_wakeup_op = null;
    check(acquires_of(m_pa >> 6) == 1, $sformatf(
          "flush and fill: line %h acquired %0d times, so the killed fill was lost",
          m_pa,
          acquires_of(
              m_pa >> 6
          )
          ));
    check(!u_rob.load_values.exists(f_load.seq), $sformatf(
          "flush and fill: %s committed instead of trapping", f_load.text()));
  end
  $display("flush and fill: %0d directed flushes, %0d cycles with the flush, F in L3 and a fill",
           u_rob.hook_flushes, aligned_events);
  expect_reached("flush, fault write and fill in one cycle", 0, aligned_events);
  drain_and_compare();
endtask

// STORE SIDE
// A store with poisoned data and clean stores beside it wait in one CSB entry while loads read
// the clean bytes. The poisoned bytes end up in an uncorrectable word.
task automatic test_store_poison(int rounds);
  // verilator no_inline_task
  longint unsigned poisoned_lines[$];
  ref_op poisoned_loads[$];
  map_sv39();
  u_apb.irq_allowed = 1;
  grant_latency = 300;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned line_va = fresh_line();
    int word = 8 * urange(0, 6);
    longint unsigned committed = u_rob.stores_committed + 3;
    ref_op poisoned = store(line_va + word, 2, {$urandom, $urandom}, 1, 0);
    poisoned.data_poison = 1;
    ue_lines[line_pa(line_va)] = 0;
    void'(store(line_va + word + 4, 4, {$urandom, $urandom}, 1, 0));
    void'(store(line_va + word + 8, 8, {$urandom, $urandom}, 1, 0));
    // The loads follow once the stores have committed, so they find them in the CSB.
    for (int n = 0; n < 400 && u_rob.stores_committed < committed; n++) @(posedge clk);
    void'(load(line_va + word + 4, 4, 0, 1, 0));  // clean, same word
    void'(load(line_va + word + 8, 8, 0, 1, 0));  // clean, next word
    void'(load(line_va + word + 2, 2, 0, 1, 0));  // never written, same word
    poisoned_loads.push_back(load(line_va + word, 2, 0, 1, 0));  // poisoned
    poisoned_loads.push_back(load(line_va + word, 8, 0, 1, 0));  // poisoned in part
    poisoned_lines.push_back(line_pa(line_va));
    // A trap refetches younger ops without the poison, so each round ends before the next starts.
    wait_idle("loads beside poisoned store bytes");
  end
  grant_latency = 40;
  drain_and_compare();
  foreach (poisoned_loads[i])
    check(!u_rob.load_values.exists(poisoned_loads[i].seq), $sformatf(
          "%s read poisoned store bytes and committed", poisoned_loads[i].text()));
  foreach (poisoned_lines[i])
    check(ue_lines.exists(poisoned_lines[i]) && ue_lines[poisoned_lines[i]] == 1, $sformatf(
          "line %h came back without its poisoned bytes marked corrupt", poisoned_lines[i] << 6));
endtask

// Uncached stores at the head: a denied put traps with a store access fault, a denied get with a
// load access fault, the others complete, and a put of poisoned data is marked corrupt on the link.
task automatic test_io_store(int rounds);
  // verilator no_inline_task
  set_csr(default_csr(PRIV_M, SATP_BARE));
  for (int round = 0; round < rounds; round++) begin
    longint unsigned pa = IO_PA + 'h100 + 64 * round;
    ref_op poisoned;
    for (int b = 0; b < 8; b++) model.io_denied[pa+8+b] = 1;
    for (int b = 0; b < 8; b++) model.io_denied[pa+24+b] = 1;
    void'(store(pa, 8, {$urandom, $urandom}));
    poisoned = store(pa + 32, 4, {$urandom, $urandom});
    poisoned.data_poison = 1;
    void'(store(pa + 8, 1 << (round % 4), {$urandom, $urandom}));  // denied
    void'(load(pa, 8));
    void'(store(pa + 16, 4, {$urandom, $urandom}));
    void'(load(pa + 24, 4));  // denied
    void'(load(pa + 16, 4, 1));
    // A trap refetches younger ops without the poison, so each round ends before the next starts.
    wait_idle("uncached accesses");
    check(u_l2.put_corrupt.exists(pa) && !u_l2.put_corrupt[pa], $sformatf(
          "uncached put of clean data at %h missing or marked corrupt", pa));
    check(u_l2.put_corrupt.exists(pa + 32) && u_l2.put_corrupt[pa+32], $sformatf(
          "uncached put of poisoned data at %h missing or not marked corrupt", pa + 32));
  end
  check(u_rob.traps == 2 * rounds, $sformatf("%0d traps, expected %0d", u_rob.traps, 2 * rounds));
  drain_and_compare();
endtask

// STORE ADDRESS AROUND A LOAD'S WRITEBACK
// A store S whose address is held back, then a younger hit load L of some of S's bytes on a chosen pipe. Once L
// issues, S is released at an offset from L's issue, so S's address handshake lands from a few cycles before
// L's writeback to a few after it. From three cycles before the writeback on, L has taken its data when S is
// written, so an ordering report naming L must follow, no later than S's st_done. The ROB model checks L's
// committed value.
localparam int LATE_FIRST = -3;  // store handshake minus load writeback, first offset that must report
localparam int LATE_LAST = 3;
localparam int LATE_HOLD = 1_000_000;  // issue delay that keeps S back until the load issues

typedef struct {
  longint unsigned load_issue;
  longint unsigned load_wb;
  longint unsigned store_issue;
  longint unsigned store_done;
  longint unsigned report;
} late_round_t;

// Port events of one round, sampled between edges, until the ROB is idle
task automatic watch_late_round(ref_op store_op, ref_op load_op, int pipe, int release_offset,
                                ref bit stop, output late_round_t seen);
  seen = '{0, 0, 0, 0, 0};
  while (!stop) begin
    @(negedge clk);
    if (!rst_n) continue;
    if (seen.load_issue == 0 && ld_issue_valid[pipe] && ld_issue_ready[pipe] &&
        u_rob.ld_offer[pipe] != null && u_rob.ld_offer[pipe].op == load_op) begin
      seen.load_issue = cycle;
      for (int i = 0; i < 256; i++)
      if (u_rob.rob[i] != null && u_rob.rob[i].op == store_op && !u_rob.rob[i].killed)
        u_rob.rob[i].ready_edge = cycle + release_offset;
    end
    for (int p = 0; p < LD_PIPES; p++)
    if (seen.load_wb == 0 && ld_wb_valid[p] && seq_of_rob(ld_wb[p].rob_idx) == load_op.seq)
      seen.load_wb = cycle;
    if (seen.store_issue == 0 && sta_issue_valid && sta_issue_ready && u_rob.sta_offer != null &&
        u_rob.sta_offer.op == store_op)
      seen.store_issue = cycle;
    for (int s = 0; s < 2; s++)
    if (seen.store_done == 0 && st_done_valid[s] && seq_of_rob(st_done[s].rob_idx) == store_op.seq)
      seen.store_done = cycle;
    if (seen.report == 0 && seen.store_issue != 0 && ordrep_valid && seq_of_rob(
            ordrep_rob_idx
        ) == load_op.seq)
      seen.report = cycle;
  end
endtask

task automatic test_store_load_late(int rounds);
  // verilator no_inline_task
  int unsigned reported[LD_PIPES][int];
  int unsigned missed[LD_PIPES][int];
  longint unsigned hot[$];
  map_sv39();
  commit_width_pct = 100;
  issue_gap_pct = 0;
  disp_slot_pct = 100;
  gap_max = 0;
  for (int i = 0; i < 16; i++) hot.push_back(lines[i]);
  foreach (hot[i]) void'(load(hot[i], 8, 0, 0, 0));
  wait_idle("warming up");

  for (int round = 0; round < rounds; round++) begin
    int pipe = round % LD_PIPES;
    int release_offset = int'(urange(0, 8));
    longint unsigned line_va = hot[round%hot.size()];
    int store_bytes = 1 << urange(0, 3);
    int store_offset = store_bytes * urange(0, 64 / store_bytes - 1);
    int load_bytes = 1 << urange(0, 3);
    int load_offset = (store_offset + urange(0, store_bytes - 1)) & ~(load_bytes - 1);
    string name = $sformatf("late store address, round %0d pipe %0d", round, pipe);
    ref_op store_op = store(
        line_va + store_offset, store_bytes, {$urandom, $urandom}, LATE_HOLD, 0
    );
    ref_op load_op = pinned_load(line_va + load_offset, load_bytes, pipe, 1);
    late_round_t seen;
    int offset;
    bit stop = 0;
    load_op.gap = 0;

    fork
      watch_late_round(store_op, load_op, pipe, release_offset, stop, seen);
      begin
        wait_idle(name);
        stop = 1;
      end
    join

    check(seen.load_issue != 0 && seen.store_issue != 0, $sformatf(
          "%s: load issued at %0d, store address at %0d", name, seen.load_issue, seen.store_issue));
    if (seen.load_wb == 0 || seen.store_issue == 0) continue;
    offset = int'(longint'(seen.store_issue) - longint'(seen.load_wb));
    if (offset < LATE_FIRST || offset > LATE_LAST) continue;
    if (seen.report != 0) begin
      reported[pipe][offset] = reported[pipe].exists(offset) ? reported[pipe][offset] + 1 : 1;
      check(seen.store_done != 0 && seen.report <= seen.store_done, $sformatf(
            "%s: ordering report at cycle %0d, after the store's st_done at %0d",
            name,
            seen.report,
            seen.store_done
            ));
    end else begin
      missed[pipe][offset] = missed[pipe].exists(offset) ? missed[pipe][offset] + 1 : 1;
      fail($sformatf(
           "%s: store address at cycle %0d, %0d cycles after the load's writeback, and no ordering report named %s",
           name,
           seen.store_issue,
           offset,
           load_op.text()
           ));
    end
  end

  for (int pipe = 0; pipe < LD_PIPES; pipe++)
    for (int offset = LATE_FIRST; offset <= LATE_LAST; offset++) begin
      int unsigned hits = reported[pipe].exists(offset) ? reported[pipe][offset] : 0;
      int unsigned misses = missed[pipe].exists(offset) ? missed[pipe][offset] : 0;
      $display("late store address, pipe %0d, offset %0d: %0d reported, %0d missed", pipe, offset,
               hits, misses);
      if (offset >= 0)
        expect_reached($sformatf(
                       "store address %0d cycles after a writeback on pipe %0d", offset, pipe), 0,
                       hits + misses);
    end
  drain_and_compare();
endtask
