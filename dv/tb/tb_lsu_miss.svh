// MISS-PATH TESTS
localparam longint unsigned FRESH_VA = BIG_VA + 'h2_0000;
localparam longint unsigned SET_VA = BIG_VA + 'h10_0000;

int unsigned fresh_count;
int unsigned set_fresh_count[SETS];

// LINE HELPERS
// The index-th line of a set, first in the sixteen data pages, then in the 2 MiB page.
function automatic longint unsigned set_line(int set, int index);
  if (index < 16) return DATA_VA + index * 4096 + set * 64;
  return BIG_VA + (index - 16) * 4096 + set * 64;
endfunction

// A line that no earlier part of the test has touched
function automatic longint unsigned fresh_line();
  return FRESH_VA + 64 * fresh_count++;
endfunction

function automatic longint unsigned fresh_in_set(int set);
  return SET_VA + 4096 * set_fresh_count[set]++ + 64 * set;
endfunction

function automatic longint unsigned line_pa(longint unsigned va);
  return pa_of(va) >> 6;
endfunction

function automatic longint unsigned read_l2(longint unsigned pa, int bytes);
  longint unsigned value = 0;
  for (int b = 0; b < bytes; b++) value[8*b+:8] = l2_mem.read(pa + b);
  return value;
endfunction

function automatic bit awaiting_gack(longint unsigned line);
  foreach (u_l2.awaiting_ack[sink]) if (u_l2.awaiting_ack[sink].line == line) return 1;
  return 0;
endfunction

// 0: acquire taken, 1: second grant beat on the link, 2: grant done and its ack not yet back
function automatic bit grant_point_reached(int point, longint unsigned line);
  case (point)
    0: return acquire_open.exists(line);
    1: return u_l2.response_active && u_l2.current.line == line && u_l2.current_beat == 1;
    default: return awaiting_gack(line);
  endcase
endfunction

function automatic int acquires_of(longint unsigned line);
  return u_l2.acquires_of.exists(line) ? u_l2.acquires_of[line] : 0;
endfunction

// ACQ_M per line, counted from the link
int write_acquires[longint unsigned];

always @(posedge clk) begin
  if (rst_n && u_l2.link_up && acq_valid && acq_ready && acq.op == ACQ_M)
    write_acquires[acq.addr>>6] = write_acquires.exists(
      acq.addr >> 6
    ) ? write_acquires[acq.addr>>6] + 1 : 1;
end

function automatic int write_acquires_of(longint unsigned line);
  return write_acquires.exists(line) ? write_acquires[line] : 0;
endfunction

// The post-grant hold promises that the op that missed uses the line before a probe takes it.
// For a drain that missed, a second ACQ_M shows the line left before its write. A load that
// misses on the line after the drain has written it acquires it again with ACQ_S, which the
// protocol allows.
function automatic void check_acquired_once(longint unsigned line, string name, string user);
  int count = write_acquires_of(line);
  check(count == 1, $sformatf(
        "%s: line %h acquired for writing %0d times, so it left before %s used it",
        name,
        line << 6,
        count,
        user
        ));
endfunction

// Brings a line in: E for a load, M for a store followed by a full fence.
task automatic own_line(longint unsigned va, bit dirty);
  if (dirty) begin
    void'(store(va, 8, {$urandom, $urandom}, 0, 0));
    void'(fence(4'b0011, 4'b0011));
  end else void'(load(va, 8, 0, 0, 0));
  wait_idle("bringing a line in");
endtask

// Misses on the other lines of a set until every way has been replaced.
function automatic void evict_set(int set, int first, int count);
  for (int i = 0; i < count; i++) void'(load(set_line(set, first + i), 8, 0, 0, 0));
endfunction

function automatic void quiet_link();
  pack_delay = 0;
  rack_delay_min = 1;
  rack_delay_max = 12;
  acq_ready_pct = 85;
  rel_ready_pct = 85;
  probe_on_grant_pct = 0;
  link_ack_delay = -1;
endfunction

// Reports a case whose stimulus did not produce its event, since then it checked nothing.
function automatic void expect_reached(string name, int unsigned start_count,
                                       int unsigned end_count);
  check(end_count > start_count, $sformatf("%s: the case was not reached", name));
  $display("case %s: %0d events", name, end_count - start_count);
endfunction

// COHERENCE COUNTEREXAMPLES
// M1: the L1 answers PRB_TO_S with data and then evicts the line. The L2 delays the answer, so
// the release is taken first and the answer only delivers its data.
task automatic case_release_overtakes_answer(int rounds);
  int unsigned start_count = u_l2.answers_overtaken;
  for (int round = 0; round < rounds; round++) begin
    int set = 8 + round;
    longint unsigned x = set_line(set, 0);
    own_line(x, 1);
    pack_delay = 60 + urange(0, 40);
    probe_queue.push_back('{line_pa(x), PRB_TO_S, 0});
    while (!u_l2.probe_sent.exists(line_pa(x))) @(posedge clk);
    evict_set(set, 1, 12);
    void'(load(x + 8, 8, 0, 0, 0));
    wait_idle("M1 eviction");
    quiet_link();
  end
  expect_reached("M1 release overtakes probe answer", start_count, u_l2.answers_overtaken);
endtask

// M2: a probe queued during the acquire, between the grant beats or before the grant-ack
// waits in the L2 for the grant-ack, and the L1 answers from the granted state.
task automatic case_probe_before_gack(int rounds);
  int unsigned start_count = u_l2.probes_after_gack;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned x = fresh_line();
    longint unsigned line = line_pa(x);
    int point = round % 3;
    void'(load(x, 8, 0, 0, 0));
    fork
      begin
        for (int n = 0; n < 2000; n++) begin
          @(posedge clk);
          if (grant_point_reached(point, line)) begin
            probe_queue.push_back('{line, (round % 2) ? PRB_TO_I : PRB_TO_S, 0});
            break;
          end
        end
      end
      wait_idle("M2 grant");
    join
    void'(load(x + 16, 8, 0, 0, 0));
    wait_idle("M2 reload");
  end
  expect_reached("M2 probe waits for grant-ack", start_count, u_l2.probes_after_gack);
endtask

// M3: a probe sent while the line's release waits for its ack. The L1 must hold it until the
// release-ack and then answer I, which the L2 model checks.
task automatic case_probe_during_release(int rounds);
  int unsigned start_count = u_l2.probes_in_release;
  for (int round = 0; round < rounds; round++) begin
    int set = 24 + round;
    longint unsigned x = set_line(set, 0);
    longint unsigned line = line_pa(x);
    own_line(x, round % 2);
    rack_delay_min = 40;
    rack_delay_max = 60;
    evict_set(set, 1, 12);
    fork
      begin
        for (int n = 0; n < 4000; n++) begin
          @(posedge clk);
          if (release_open.exists(line)) begin
            probe_queue.push_back('{line, (round % 4 < 2) ? PRB_TO_I : PRB_TO_S, 0});
            break;
          end
        end
      end
      wait_idle("M3 eviction");
    join
    quiet_link();
    void'(load(x + 24, 8, 0, 0, 0));
    wait_idle("M3 reload");
  end
  expect_reached("M3 probe during release", start_count, u_l2.probes_in_release);
endtask

// M4: the L1 evicts a dirty line and gets a probe for it before the release-ack. The L2 takes
// the release while it waits for the probe answer.
task automatic case_release_while_probing(int rounds);
  int unsigned start_count = u_l2.probes_held_by_release;
  for (int round = 0; round < rounds; round++) begin
    int set = 40 + round % 16;
    longint unsigned x = set_line(set, 0);
    longint unsigned line = line_pa(x);
    own_line(x, 1);
    rel_ready_pct  = 0;
    rack_delay_min = 4;
    rack_delay_max = 30;
    evict_set(set, 1 + 12 * (round / 16), 12);
    fork
      begin
        // Hold the release on its channel until the probe is out, then take it.
        for (int n = 0; n < 4000; n++) begin
          @(posedge clk);
          if (rel_valid && rel.line == line) begin
            probe_queue.push_back('{line, (round % 2) ? PRB_TO_I : PRB_TO_S, 0});
            break;
          end
        end
        for (int n = 0; n < 200 && !u_l2.probe_sent.exists(line); n++) @(posedge clk);
        repeat (urange(0, 8)) @(posedge clk);
        rel_ready_pct = 100;
      end
      wait_idle("M4 eviction");
    join
    quiet_link();
  end
  expect_reached("M4 release taken while probing", start_count, u_l2.probes_held_by_release);
endtask

// M5: every grant is followed by a probe to I, and each line is used by one op only. The
// hold must outlast the drain tag check, so a second ACQ_M shows a store line lost before its
// drain. A load replay can be delayed past the hold bound by other replays, which the
// interface allows, so load lines that are acquired again are only counted.
task automatic probe_every_grant(int count, string name);
  longint unsigned store_lines[$];
  longint unsigned load_lines[$];
  int reacquired = 0;
  int unsigned start_count = u_l2.probes_on_grant;
  probe_on_grant_pct = 100;
  for (int n = 0; n < count; n++) begin
    longint unsigned x = fresh_line();
    if (n % 2) begin
      store_lines.push_back(line_pa(x));
      void'(store(x + 8 * urange(0, 7), 8, {$urandom, $urandom}, urange(0, 4), 0));
    end else begin
      load_lines.push_back(line_pa(x));
      void'(load(x + 8 * urange(0, 7), 8, 0, urange(0, 4), 0));
    end
  end
  void'(fence(4'b0011, 4'b0011));
  wait_idle(name);
  probe_on_grant_pct = 0;
  foreach (store_lines[i]) check_acquired_once(store_lines[i], name, "the drain");
  foreach (load_lines[i]) if (acquires_of(load_lines[i]) > 1) reacquired++;
  $display("%s: %0d of %0d load lines acquired again after the hold", name, reacquired,
           load_lines.size());
  expect_reached(name, start_count, u_l2.probes_on_grant);
endtask

// M6: an LSU reset while an acquire waits on the channel or its grant is due, then a miss on
// the same line after the link-reset acknowledge. The grant counts as due from the acquire's
// acceptance to its grant-ack, which with a short grant latency is only a few cycles.
task automatic case_stale_acquire(int rounds);
  int unsigned reached = 0;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned x = fresh_line();
    longint unsigned line = line_pa(x);
    bit refused = round % 2 == 0;
    if (refused) acq_ready_pct = 0;
    void'(load(x, 8, 0, 0, 0));
    for (int n = 0; n < 2000; n++) begin
      @(posedge clk);
      if (refused && acq_valid && (acq.addr >> 6) == line) break;
      if (!refused && acquire_open.exists(line)) break;
    end
    if ((acq_valid && (acq.addr >> 6) == line) || acquire_open.exists(line)) reached++;
    pulse_lsu_reset(urange(2, 6));
    acq_ready_pct = 85;
    wait_link_up();
    void'(load(x, 8, 0, 0, 0));
    void'(load(x + 32, 8, 0, 0, 0));
    wait_idle("M6 after reset");
  end
  expect_reached("M6 acquire dropped at link reset", 0, reached);
endtask

// With a short grant latency the load would miss only after the drain's grant. The ACQ_M of
// the line is then kept on the channel for the rest of a 40-cycle miss, so the load joins it.
task automatic hold_short_acquire(longint unsigned line);
  if (grant_latency >= 40) return;
  for (int n = 0; n < 4000; n++) begin
    @(posedge clk);
    if (acq_valid && acq.op == ACQ_M && (acq.addr >> 6) == line) break;
    if (u_l2.first_acquire.exists(line) && u_l2.first_acquire[line] != ACQ_M) return;
  end
  acq_ready_pct = 0;
  repeat (40 - grant_latency) @(posedge clk);
  acq_ready_pct = 85;
endtask

// P1 and P2: a drain and a load miss on one line and share its MSHR while other lines miss.
// The probe sent after its grant must wait until the drain has used the line. In P2 new
// misses arrive while the probe waits.
task automatic case_hold_covers_waiters(int rounds, bit new_misses, string name);
  longint unsigned probed[$];
  int unsigned reached = 0;
  int unsigned shared = 0;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned x = fresh_line();
    longint unsigned line = line_pa(x);
    probed.push_back(line);
    void'(store(x, 8, {$urandom, $urandom}, 0, 0));
    void'(load(x + 8 * urange(1, 7), 8, 0, 24 + urange(0, 12), 0));
    for (int y = 0; y < 3; y++) void'(load(fresh_line(), 8, 0, urange(0, 10), 0));
    if (new_misses) for (int z = 0; z < 12; z++) void'(load(fresh_line(), 8, 0, 40 + z, 0));
    fork
      begin
        for (int n = 0; n < 4000; n++) begin
          @(posedge clk);
          if (u_l2.response_active && u_l2.current.line == line && u_l2.current_beat == 1) begin
            probe_queue.push_back('{line, PRB_TO_I, 0});
            break;
          end
        end
      end
      hold_short_acquire(line);
      wait_idle(name);
    join
    void'(fence(4'b0011, 4'b0011));
    wait_idle(name);
  end
  // A line whose load missed before the drain is not this case, since then the drain did not
  // miss on the grant.
  foreach (probed[i]) begin
    if (u_l2.first_acquire[probed[i]] != ACQ_M) continue;
    reached++;
    if (acquires_of(probed[i]) == 1) shared++;
    check_acquired_once(probed[i], name, "the drain");
  end
  $display("%s: the load used the drain's grant on %0d of %0d lines", name, shared, reached);
  expect_reached(name, 0, reached);
endtask

task automatic test_coh_cases();
  // verilator no_inline_task
  map_sv39();
  commit_width_pct = 100;
  $display("case M1");
  case_release_overtakes_answer(6);
  $display("case M2");
  case_probe_before_gack(9);
  $display("case M3");
  case_probe_during_release(8);
  $display("case M4");
  case_release_while_probing(24);
  $display("case M5");
  probe_every_grant(48, "M5 probe after every grant");
  $display("case P1");
  case_hold_covers_waiters(8, 0, "P1 hold covers every waiting op");
  $display("case P2");
  case_hold_covers_waiters(8, 1, "P2 no new fill under the hold");
  $display("case P4");
  drain_probe_rounds(8, 1, 0);
  $display("case M6");
  case_stale_acquire(4);
  drain_and_compare();
endtask

// PINNED DRAIN
// Loads that hit in sets of the same sub-bank and bank as the store keep the drain write
// waiting. A probe of the store line, a miss in its set, or both, arrive meanwhile.
task automatic drain_probe_rounds(int rounds, bit with_probe, bit with_victim);
  for (int round = 0; round < rounds; round++) begin
    int set = urange(0, SETS - 1);
    int word = urange(0, 7);
    longint unsigned x = set_line(set, 0);
    longint unsigned hot[$];
    longint unsigned victims[$];
    longint unsigned stored;
    int miss_at = urange(0, 24);

    // The store line first, so it is the oldest of a full set, and hot lines in the other
    // sets of its sub-bank
    own_line(x, chance(50));
    for (int i = 1; i < WAYS; i++) void'(load(set_line(set, i), 8, 0, 0, 0));
    for (int k = 1; k < 4; k++) hot.push_back(set_line(set ^ (k << 2), 1 + round % 8));
    foreach (hot[i]) void'(load(hot[i], 8, 0, 0, 0));
    wait_idle("filling the set");
    stored = stores_so_far();

    // A full set of misses walks the victim choice over every way while the drain is pinned.
    void'(store(x + 8 * word, 8, {$urandom, $urandom}, 0, 0));
    for (int n = 0; n < 160; n++) begin
      if (with_victim && n >= miss_at && n < miss_at + 3 * WAYS && (n - miss_at) % 3 == 0) begin
        victims.push_back(fresh_in_set(set));
        void'(load(victims[$] + 8 * urange(0, 7), 8, 0, 0, 0));
      end
      void'(load(hot[n%hot.size()] + 8 * word, 8, 0, 0, 0));
    end
    void'(load(x + 8 * word, 8, 0, 0, 0));
    foreach (victims[i]) void'(load(victims[i] + 8 * word, 8, 0, 0, 0));
    fork
      begin
        if (with_probe) begin
          while (stores_so_far() == stored) @(posedge clk);
          repeat (urange(0, 16)) @(posedge clk);
          probe_queue.push_back('{line_pa(x), PRB_TO_I, 0});
        end
      end
      wait_idle("pinned drain");
    join
  end
endtask

function automatic longint unsigned stores_so_far();
  return u_rob.stores_committed;
endfunction

task automatic test_drain_probe();
  // verilator no_inline_task
  map_sv39();
  issue_gap_pct = 0;
  issue_delay_max = 2;
  gap_max = 0;
  disp_slot_pct = 100;
  commit_width_pct = 100;
  drain_probe_rounds(16, 1, 0);
  drain_probe_rounds(16, 0, 1);
  drain_probe_rounds(16, 1, 1);
  drain_and_compare();
endtask

// PROBE ON GRANT
// Each line is used once first, so a second acquire shows a lost line. Then two ops per line
// contend as the two harts of the livelock do, where only progress is checked.
task automatic test_probe_on_grant();
  // verilator no_inline_task
  map_sv39();
  commit_width_pct = 100;
  probe_every_grant(200, "probe after every grant");
  probe_on_grant_pct = 100;
  for (int round = 0; round < 40; round++) begin
    longint unsigned x = fresh_line();
    for (int k = 0; k < 4; k++) begin
      void'(store(x + 8 * k, 8, {$urandom, $urandom}, urange(0, 6), 0));
      void'(load(x + 8 * ((k + 4) % 8), 8, 0, urange(0, 6), 0));
    end
  end
  random_ops(600);
  wait_idle("contended lines under probe on grant");
  probe_on_grant_pct = 0;
  drain_and_compare();
endtask

// LINK RESET
// Waits for the requested messages to be in flight, then pulses rst_ni between edges.
// Loads issued on every cycle from the reset on make a miss meet the first cycle after the
// acknowledge.
task automatic reset_when(string what, int kind);
  bit found = 0;
  random_ops(400);
  for (int n = 0; n < 20_000 && !found; n++) begin
    @(posedge clk);
    case (kind)
      0:
      found = u_l2.response_active && u_l2.current_beat == 1 &&
          !(u_l2.current.op inside {GNT_DATA, GNT_PUTACK});
      1: found = u_l2.rel_second;
      2: found = u_l2.pack_second || (u_l2.probe_sent.size() > 0 && u_l2.rack_due.size() > 0);
      default:
      found = u_l2.response_active && u_l2.probe_sent.size() > 0 &&
          (u_l2.rack_due.size() > 0 || u_l2.rack_offered || u_l2.rel_second);
    endcase
  end
  check(found, $sformatf("link reset with %s: never in flight", what));
  $display("link reset with %s at cycle %0d", what, cycle);
  probe_pct = 0;
  pulse_lsu_reset(urange(1, 10));

  // The DTLB is empty after the reset, so short walks let the loads miss before the acknowledge.
  walk_latency_max = 2;
  link_ack_delay   = urange(8, 20);
  for (int k = 0; k < 24; k++) void'(load(fresh_line() + 8 * (k % 8), 8, 0, k, 0));
  wait_link_up();
  link_ack_delay = -1;
  walk_latency_max = 40;
  probe_pct = 5;
  random_ops(200);
  wait_idle("after the link reset");
  $display("first acquire %0d cycles after the link-reset acknowledge",
           u_l2.first_acquire_edge - u_l2.link_up_edge);
endtask

task automatic test_link_reset();
  // verilator no_inline_task
  int unsigned start_count;
  map_sv39();
  share_lines(6);
  probe_pct = 5;
  mispredict_pct = 4;
  start_count = u_l2.messages_dropped;
  reset_when("a grant between its beats", 0);
  reset_when("a release between its beats", 1);
  reset_when("a probe and a release-ack", 2);
  reset_when("a grant, a probe and a release", 3);
  reset_when("a grant, a probe and a release", 3);
  expect_reached("messages dropped at link reset", start_count, u_l2.messages_dropped);
  mispredict_pct = 0;
  drain_and_compare();
endtask

// STREAMING REFILL
// Loads to consecutive new lines with the L2 at 40 cycles and no backpressure. The rate runs
// from the first acquire to the last grant beat.
task automatic refill_stream(int count, string victims, output real rate);
  longint unsigned start_grants = u_l2.grants;
  longint unsigned start_edge;
  longint unsigned first = fresh_line();
  for (int n = 1; n < count; n++) void'(fresh_line());
  for (int n = 0; n < count; n++) void'(load(first + 64 * n, 8, 0, 0, 0));
  while (u_l2.grants == start_grants && u_l2.responses.size() == 0) @(posedge clk);
  start_edge = cycle;
  wait_idle("streaming misses");
  rate = real'(64 * (u_l2.grants - start_grants)) / real'(u_l2.last_grant_edge - start_edge);
  $display("PERF refill_bytes_per_cycle %0.2f victims %s", rate, victims);
endtask

// The target holds without dirty victims. The run with them is reported only.
task automatic test_refill();
  // verilator no_inline_task
  localparam real TARGET = 25.0;
  longint unsigned dirty_first;
  real clean_rate;
  real dirty_rate;
  map_sv39();
  grant_latency = 40;
  grant_jitter = 0;
  acq_ready_pct = 100;
  rel_ready_pct = 100;
  issue_gap_pct = 0;
  issue_delay_max = 1;
  gap_max = 0;
  disp_slot_pct = 100;
  commit_width_pct = 100;
  refill_stream(1024, "clean", clean_rate);
  $display("PERF refill_bytes_per_cycle target %0.1f %s", TARGET,
           clean_rate >= TARGET ? "met" : "missed");
  check(clean_rate >= TARGET, $sformatf(
        "refill without dirty victims %0.2f B a cycle, target %0.1f", clean_rate, TARGET));

  // Every way dirty, then the stream evicts one dirty line a miss
  dirty_first = fresh_line();
  for (int n = 1; n < SETS * WAYS; n++) void'(fresh_line());
  for (int n = 0; n < SETS * WAYS; n++)
    void'(store(dirty_first + 64 * n + 8 * (n % 8), 8, {$urandom, $urandom}, 0, 0));
  void'(fence(4'b0011, 4'b0011));
  wait_idle("dirtying every way");
  refill_stream(SETS * WAYS, "dirty", dirty_rate);
  drain_and_compare();
endtask

// LITMUS
// Message passing with this hart writing: sd x; sd z; fence w,w (or FENCE.TSO); sd flag.
// The other hart reads flag and then x through probes, and must never see the new flag with
// the old x. The x line starts out of the L1 and the flag line in it, so a broken barrier
// lets the flag out first.
task automatic litmus_mp_writer(int rounds);
  for (int round = 0; round < rounds; round++) begin
    longint unsigned x_va = fresh_line();
    longint unsigned flag_va = fresh_line() + 8 * urange(0, 7);
    longint unsigned x_pa = pa_of(x_va);
    longint unsigned flag_pa = pa_of(flag_va);
    longint unsigned x_new = {$urandom, $urandom};
    longint unsigned flag_new = 64'hf1a9_0000_0000_0000 | round;
    bit tso = round % 2;
    bit seen = 0;
    own_line(flag_va, round % 4 >= 2);
    void'(store(x_va, 8, x_new, 1, 0));
    void'(store(x_va + 32, 8, {$urandom, $urandom}, 1, 0));
    void'(fence(4'b0001, 4'b0001, tso));
    void'(store(flag_va, 8, flag_new, 1, 0));
    fork
      begin
        for (int n = 0; n < 400 && !seen; n++) begin
          repeat (urange(0, 6)) @(posedge clk);
          probe_line(flag_pa >> 6, PRB_TO_S);
          if (read_l2(flag_pa, 8) == flag_new) begin
            seen = 1;
            probe_line(x_pa >> 6, PRB_TO_S);
            check(read_l2(x_pa, 8) == x_new, $sformatf(
                  "message passing round %0d (%s): flag seen without x",
                  round,
                  tso ? "FENCE.TSO" : "fence w,w"
                  ));
          end
        end
      end
      wait_idle("message passing, this hart writing");
    join
    check(seen, $sformatf("message passing round %0d: the flag never reached the other hart", round
          ));
  end
endtask

// Message passing with the other hart writing x and then flag, while this hart runs
// ld flag; fence r,r; ld x. A new flag with an old x is forbidden.
task automatic litmus_mp_reader(int rounds);
  for (int round = 0; round < rounds; round++) begin
    longint unsigned x_va = fresh_line() + 8;
    longint unsigned flag_va = fresh_line() + 24;
    longint unsigned x_pa = pa_of(x_va);
    longint unsigned flag_pa = pa_of(flag_va);
    longint unsigned x_new = {$urandom, $urandom};
    longint unsigned flag_new = 64'h5e7f_0000_0000_0000 | round;
    ref_op flag_load;
    ref_op x_load;
    for (int b = 0; b < 8; b++) begin
      model.share(x_pa + b);
      model.share(flag_pa + b);
    end
    void'(load(x_va, 8, 0, 0, 0));
    void'(load(flag_va, 8, 0, 0, 0));
    wait_idle("message passing warm-up");
    flag_load = load(flag_va, 8, 0, urange(0, 50), 0);
    void'(fence(4'b0010, 4'b0010));
    x_load = load(x_va, 8, 0, 0, 0);
    fork
      begin
        repeat (urange(0, 50)) @(posedge clk);
        probe_line(x_pa >> 6, PRB_TO_I);
        for (int b = 0; b < 8; b++) begin
          model.other_write(x_pa + b, x_new[8*b+:8]);
          l2_mem.write(x_pa + b, x_new[8*b+:8]);
        end
        probe_line(flag_pa >> 6, PRB_TO_I);
        for (int b = 0; b < 8; b++) begin
          model.other_write(flag_pa + b, flag_new[8*b+:8]);
          l2_mem.write(flag_pa + b, flag_new[8*b+:8]);
        end
      end
      wait_idle("message passing, this hart reading");
    join
    check(u_rob.load_values.exists(flag_load.seq) && u_rob.load_values.exists(x_load.seq),
          "message passing loads did not commit");
    if (u_rob.load_values.exists(flag_load.seq) && u_rob.load_values[flag_load.seq] == flag_new)
      check(u_rob.load_values[x_load.seq] == x_new, $sformatf(
            "message passing round %0d: ld flag saw the new flag, ld x the old x", round));
  end
endtask

task automatic test_litmus();
  // verilator no_inline_task
  map_sv39();
  share_lines(8);
  commit_width_pct = 100;
  litmus_store_buffering(16);
  litmus_mp_writer(16);
  litmus_mp_reader(16);
  drain_and_compare();
endtask
