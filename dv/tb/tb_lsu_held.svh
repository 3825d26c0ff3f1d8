// HELD-LINE CASES
// Loads of a fresh line X miss and wait for its fill, and another hart's probe to I of X is queued at X's last
// grant beat, so the L2 sends it after the grant-ack and it waits on the post-grant hold. Lines of X's sub-bank
// in other sets miss beside X, so their grant beats fall into the probe's wait. Each round runs to idle, and
// the ROB model checks every committed value against the reference model.
localparam int FLUSHED_HOLD_ANSWER = 32;  // handshake to answer once no waiting load is left
localparam int HELD_ROUND_TAIL = 2000;  // cycles after idle to wait for X's grant and probe answer

typedef struct {
  longint unsigned granted;
  longint unsigned probe_taken;
  longint unsigned probe_answered;
  longint unsigned last_read;  // last writeback of a waiting load
  int acquires;
  int watched_passes;  // passes of watched loads inside the wait, after their first cancel there
  int watched_cancels;  // cancels of watched loads inside the wait
} held_round_t;

// X's sub-bank, other sets: one line per set, and count loads spread over the first cycles
function automatic void subbank_misses(int set, int word, bit crowded, int count);
  int subbank = set % SUBBANKS;
  int made = 0;
  for (int k = 0; made < count; k++) begin
    int other_set = subbank + SUBBANKS * (k % (SETS / SUBBANKS));
    longint unsigned other;
    if (other_set == set) continue;
    other = fresh_in_set(other_set);
    void'(load(other + 8 * urange(0, 7), 8, 0, 1 + made / 4, 0));
    if (crowded) void'(load(other + 8 * word, 8, 0, 1 + made / 4, 0));
    made++;
  end
endfunction

// Queues the probe of X at its last grant beat and records the round at the ports until idle.
task automatic run_held_round(input string name, input longint unsigned line,
                              input ref_op waiting[$], input ref_op watched[$],
                              output held_round_t result);
  longint unsigned last_cancel[int];
  bit idle = 0;
  int after_idle = 0;
  result = '{0, 0, 0, 0, 0, 0, 0};
  // The ROB can be idle before X's fill arrives, because the fill of a flushed miss still completes.
  fork
    begin
      while (!idle || (result.probe_answered == 0 && after_idle < HELD_ROUND_TAIL)) begin
        if (idle) after_idle++;
        @(negedge clk);
        if (result.granted == 0 && u_l2.response_active && u_l2.current.line == line &&
            u_l2.current_beat == 1 && gnt_valid && gnt_ready) begin
          result.granted = cycle;
          probe_queue.push_back('{line, PRB_TO_I, 0});
        end
        if (result.probe_taken == 0 && prb_valid && prb_ready && longint'(prb.line) == line)
          result.probe_taken = cycle;
        if (result.probe_taken != 0 && result.probe_answered == 0 && pack_valid && pack_ready &&
            longint'(pack.line) == line)
          result.probe_answered = cycle;
        for (int p = 0; p < LD_PIPES; p++) begin
          automatic int wb_seq = ld_wb_valid[p] ? seq_of_rob(ld_wb[p].rob_idx) : -1;
          automatic int wake_seq = ld_wakeup_valid[p] ? seq_of_rob(ld_wakeup_rob_idx[p]) : -1;
          automatic int cancel_seq = ld_cancel_valid[p] ? seq_of_rob(ld_cancel_rob_idx[p]) : -1;
          automatic bit in_wait = result.probe_taken != 0 && result.probe_answered == 0;
          foreach (waiting[k])
          if (wb_seq >= 0 && wb_seq == waiting[k].seq && cycle > result.last_read)
            result.last_read = cycle;
          foreach (watched[k]) begin
            if (!in_wait) continue;
            if (cancel_seq >= 0 && cancel_seq == watched[k].seq) begin
              result.watched_cancels++;
              if (!last_cancel.exists(cancel_seq)) last_cancel[cancel_seq] = cycle;
            end
            if (wake_seq >= 0 && wake_seq == watched[k].seq && last_cancel.exists(wake_seq))
              result.watched_passes++;
          end
        end
      end
    end
    begin
      wait_idle(name);
      idle = 1;
    end
  join
  result.acquires = acquires_of(line);
  check(result.granted != 0, $sformatf("%s: the grant of X was not seen", name));
  check(result.probe_answered != 0, $sformatf("%s: the probe of X was not answered", name));
  foreach (waiting[k])
    check(u_rob.load_values.exists(waiting[k].seq), $sformatf(
          "%s: waiting load %0d did not commit", name, k));
  $display(
      "%s: X granted %0d, probe taken %0d, answered %0d (waited %0d), waiting loads done %0d, X acquired %0d times",
      name, result.granted, result.probe_taken, result.probe_answered,
      int'(result.probe_answered - result.probe_taken), result.last_read, result.acquires);
endtask

// The probe must wait for the waiting loads: they read X before its answer and X is acquired once.
function automatic void expect_loads_first(string name, held_round_t result);
  check(result.acquires == 1 && result.last_read != 0 && result.last_read < result.probe_answered,
        $sformatf(
        "%s: X acquired %0d times, waiting loads done at cycle %0d, probe answered at %0d",
        name,
        result.acquires,
        result.last_read,
        result.probe_answered
        ));
endfunction

function automatic void held_link();
  commit_width_pct = 100;
  grant_latency = 40;
  grant_jitter = 0;
  acq_ready_pct = 100;
  probe_pct = 0;
  probe_on_grant_pct = 0;
endfunction

// R10-2: OLDER LOADS REFUSED DURING THE WAIT
// Older loads of fresh lines of other sets, on the waiting loads' pipe, issue only once the probe waits, so
// no miss is taken for them. Refused for an MSHR, they must sleep until the wait ends and so never take a
// replay slot from the waiting loads, which must then read X before the probe takes it.
task automatic test_r10_2(int rounds);
  // verilator no_inline_task
  int unsigned reached = 0;
  int watched_passes = 0;
  map_sv39();
  held_link();
  for (int round = 0; round < rounds; round++) begin
    string name = $sformatf("R10-2 round %0d", round);
    int set = urange(0, SETS - 1);
    int word = urange(0, 3);
    longint unsigned x = fresh_in_set(set);
    ref_op waiting[$];
    ref_op older[$];
    held_round_t result;
    for (int k = 0; k < 6; k++) begin
      int other_set = (set + 1 + 2 * k) % SETS;
      older.push_back(pinned_load(fresh_in_set(other_set) + 8 * urange(0, 7), 8, 0, 50 + 4 * k));
    end
    waiting.push_back(pinned_load(x + 8 * word, 8, 0, 0));
    waiting.push_back(pinned_load(x + 8 * (word + 4), 8, 0, 1));
    subbank_misses(set, word, round % 2 == 1, 15);
    run_held_round(name, line_pa(x), waiting, older, result);
    expect_loads_first(name, result);
    watched_passes += result.watched_passes;
    if (result.watched_cancels > 0) reached++;
  end
  $display("R10-2: %0d passes of refused older loads inside the waits, after their first refusal",
           watched_passes);
  expect_reached("older loads refused while a probe waited on a held line", 0, reached);
  drain_and_compare();
endtask

// R10-3: AN L2 THAT IDLES BETWEEN GRANT BEATS
// The row sets +grant_beat_gap, so every grant's two beats are apart. The count of the hold takes them as
// consecutive, so the hold may end before the waiting loads have read X, and X is then fetched again. Either
// way every load commits the model's value, the probe is answered within its bound and memory ends right.
task automatic test_r10_3(int rounds);
  // verilator no_inline_task
  int unsigned loads_first = 0;
  map_sv39();
  held_link();
  check(u_l2.grant_beat_gap > 0, "R10-3 runs without a gap between grant beats");
  for (int round = 0; round < rounds; round++) begin
    string name = $sformatf("R10-3 round %0d", round);
    int set = urange(0, SETS - 1);
    int word = urange(0, 3);
    longint unsigned x = fresh_in_set(set);
    ref_op waiting[$];
    ref_op none[$];
    held_round_t result;
    waiting.push_back(load(x + 8 * word, 8, 0, 0, 0));
    waiting.push_back(load(x + 8 * (word + 4), 8, 0, 1, 0));
    subbank_misses(set, word, round % 2 == 1, 15);
    run_held_round(name, line_pa(x), waiting, none, result);
    if (result.acquires == 1 && result.last_read < result.probe_answered) loads_first++;
  end
  $display("R10-3: waiting loads read X before the probe in %0d of %0d rounds, gap %0d cycles",
           loads_first, rounds, u_l2.grant_beat_gap);
  drain_and_compare();
endtask

// R10-4: PASSES THAT THE HOLD'S COUNT LEAVES OUT
// Each round has one of three waiting sets on X: three loads on one bank, a load over two banks beside one
// on a single bank, or two loads on one pipe that each read a word with a single-bit error from the fill.
task automatic test_r10_4(int rounds);
  // verilator no_inline_task
  int unsigned loads_first[3] = '{0, 0, 0};
  string kinds[3] = '{
      "three loads on one bank",
      "a load over two banks",
      "two corrected words on one pipe"
  };
  map_sv39();
  held_link();
  for (int round = 0; round < rounds; round++) begin
    int kind = round % 3;
    string name = $sformatf("R10-4 round %0d (%s)", round, kinds[kind]);
    int set = urange(0, SETS - 1);
    int word = urange(0, 2);
    longint unsigned x = fresh_in_set(set);
    ref_op waiting[$];
    ref_op none[$];
    held_round_t result;
    case (kind)
      0: begin
        waiting.push_back(pinned_load(x + 8 * word, 8, 0, 0));
        waiting.push_back(pinned_load(x + 8 * (word + 4), 4, 1, 1));
        waiting.push_back(pinned_load(x + 8 * (word + 4) + 4, 4, 0, 2));
      end
      1: begin
        waiting.push_back(pinned_load(x + 8 * word + 4, 8, 0, 0));
        waiting.push_back(pinned_load(x + 8 * (word + 4), 8, 1, 1));
      end
      default: begin
        u_l2.single_error_words[line_pa(x)] = 8'(1 << word) | 8'(1 << (word + 4));
        waiting.push_back(pinned_load(x + 8 * word, 8, 0, 0));
        waiting.push_back(pinned_load(x + 8 * (word + 4), 8, 0, 1));
      end
    endcase
    subbank_misses(set, word, 1, 15);
    run_held_round(name, line_pa(x), waiting, none, result);
    if (result.acquires == 1 && result.last_read < result.probe_answered) loads_first[kind]++;
  end
  for (int kind = 0; kind < 3; kind++)
    $display(
        "R10-4 %s: waiting loads read X before the probe in %0d of %0d rounds",
        kinds[kind],
        loads_first[kind],
        (rounds + 2 - kind) / 3
    );
  drain_and_compare();
endtask

// A PROBE OF A LINE WHOSE WAITING LOADS WERE FLUSHED
// Two loads of X miss and are flushed while X's acquire is out. Loads of a kept line take their places, so
// no load of X is left. The hold has nobody to wait for, so the probe must be answered promptly.
task automatic test_probe_flushed_hold(int rounds);
  // verilator no_inline_task
  int worst = 0;
  map_sv39();
  held_link();
  for (int round = 0; round < rounds; round++) begin
    string name = $sformatf("flushed hold round %0d", round);
    int set = urange(0, SETS - 1);
    longint unsigned x = fresh_in_set(set);
    longint unsigned kept = fresh_in_set((set + 1) % SETS);
    longint unsigned line = line_pa(x);
    int acquires;
    ref_op first;
    ref_op none[$];
    held_round_t result;
    own_line(kept, 0);
    acquires = acquires_of(line);
    first = pinned_load(x + 8 * urange(0, 3), 8, 0, 0);
    void'(pinned_load(x + 8 * urange(4, 7), 8, 1, 0));
    while (acquires_of(line) == acquires) @(posedge clk);
    stop_dispatch = 1;
    flush_request_seq = first.seq;
    flush_request = 1;
    while (flush_request) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      ref_op stand_in = load(kept + 8 * k, 8, 0, 0, 0);
      void'(program_ops.pop_back());
      stand_in.seq = first.seq + k;
      stand_in.gap = 0;
      program_ops[first.seq+k] = stand_in;
    end
    repeat (6) @(posedge clk);
    stop_dispatch = 0;
    run_held_round(name, line, none, none, result);
    if (result.probe_answered > result.probe_taken) begin
      int waited = int'(result.probe_answered - result.probe_taken);
      if (waited > worst) worst = waited;
      check(waited <= FLUSHED_HOLD_ANSWER, $sformatf(
            "%s: probe of X answered %0d cycles after its handshake with no waiting load left, limit %0d",
            name,
            waited,
            FLUSHED_HOLD_ANSWER
            ));
    end
  end
  $display("PERF flushed_hold_probe_answer %0d cycles (worst of %0d rounds) limit %0d", worst,
           rounds, FLUSHED_HOLD_ANSWER);
  drain_and_compare();
endtask

// A PROBE OF A LINE WHOSE LOADS WERE SERVED BY THE STORE BUFFER
// A store S to an absent line X commits and waits in the store buffer while the drain's ACQ_M for X is out. Younger
// loads of S's bytes issue meanwhile and are covered by S, or take S's bytes and read the rest of their word from
// the cache. In the fourth kind the load issues before S's data, so it may be told to wait for X before it is
// forwarded. Another hart's probe of X follows the grant-ack of X's first grant. A load that S covers does not
// wait for X, so the probe must not sit out the whole post-grant hold, and it must be answered within the bound
// of 637 cycles.
localparam int FORWARDED_WRITE_GRANT = 150;  // ACQ_M to last grant beat
localparam int FORWARDED_ANSWER_LIMIT = 128;  // HOLD_CYCLES, handshake to answer

typedef enum int {
  FORWARD_ONE,  // one load that S covers
  FORWARD_BOTH_PIPES,  // a covered load on each pipe
  FORWARD_PART,  // a load of S's four bytes and four bytes of the cache
  FORWARD_LATE_DATA  // a covered load that issues before S's data
} forwarded_kind_e;

task automatic forwarded_round(string name, forwarded_kind_e kind, output int waited,
                               output bit reached);
  longint unsigned x = fresh_line();
  longint unsigned line = line_pa(x);
  int word = urange(0, WORDS_PER_LINE - 1);
  int store_bytes = (kind == FORWARD_PART) ? 4 : 8;
  int store_offset = 8 * word + ((kind == FORWARD_PART) ? 4 * urange(0, 1) : 0);
  ref_op loads[$];
  ref_op none[$];
  held_round_t result;
  longint unsigned acquired = 0;
  longint unsigned data_issued = 0;
  longint unsigned issued[$];
  bit stop = 0;
  ref_op store_op = store(x + store_offset, store_bytes, {$urandom, $urandom}, 0, 0);

  case (kind)
    FORWARD_ONE:
    loads.push_back(load(x + store_offset + 4 * urange(0, 1), 4, 0, urange(30, 60), 0));
    FORWARD_BOTH_PIPES: begin
      loads.push_back(pinned_load(x + store_offset, 8, 0, urange(30, 60)));
      loads.push_back(pinned_load(x + store_offset + 2 * urange(0, 3), 2, 1, urange(30, 60)));
    end
    FORWARD_PART: loads.push_back(load(x + 8 * word, 8, 0, urange(30, 60), 0));
    default: begin
      store_op.data_delay = 60;
      loads.push_back(load(x + store_offset + 4 * urange(0, 1), 4, 0, urange(1, 4), 0));
    end
  endcase

  fork
    begin
      run_held_round(name, line, loads, none, result);
      stop = 1;
    end
    while (!stop) begin
      @(negedge clk);
      if (!rst_n) continue;
      if (acquired == 0 && acq_valid && acq_ready && acq.op == ACQ_M && longint'(acq.addr >> 6) == line)
        acquired = cycle;
      if (data_issued == 0 && std_issue_valid && std_issue_ready && u_rob.std_offer != null &&
          u_rob.std_offer.op == store_op)
        data_issued = cycle;
      for (int p = 0; p < LD_PIPES; p++)
      foreach (loads[k])
      if (ld_issue_valid[p] && ld_issue_ready[p] && u_rob.ld_offer[p] != null &&
              u_rob.ld_offer[p].op == loads[k])
        issued.push_back(cycle);
    end
  join

  // Case of the kind reached
  reached = 0;
  foreach (issued[i])
    if (kind == FORWARD_LATE_DATA) reached |= data_issued != 0 && issued[i] < data_issued;
    else reached |= acquired != 0 && issued[i] > acquired && issued[i] < result.granted;
  waited = (result.probe_answered > result.probe_taken) ? int'(result.probe_answered - result.probe_taken) : -1;
  check(waited >= 0 && waited <= FORWARDED_ANSWER_LIMIT, $sformatf(
        "%s: probe of X answered %0d cycles after its handshake, limit %0d (ACQ_M at %0d, grant %0d)",
        name,
        waited,
        FORWARDED_ANSWER_LIMIT,
        acquired,
        result.granted
        ));
endtask

task automatic test_probe_forwarded_waiter(int rounds);
  // verilator no_inline_task
  int worst = 0;
  int unsigned reached[4] = '{0, 0, 0, 0};
  string kinds[4] = '{
      "one covered load",
      "a covered load on each pipe",
      "a load of S and the cache",
      "a load ahead of S's data"
  };
  map_sv39();
  held_link();
  u_l2.grant_latency_m = FORWARDED_WRITE_GRANT;
  for (int round = 0; round < rounds; round++) begin
    forwarded_kind_e kind = forwarded_kind_e'(round % 4);
    int waited;
    bit case_reached;
    forwarded_round($sformatf("forwarded waiter round %0d (%s)", round, kinds[kind]), kind, waited,
                    case_reached);
    if (waited > worst) worst = waited;
    if (case_reached) reached[kind]++;
  end
  u_l2.grant_latency_m = -1;
  $display("PERF forwarded_waiter_probe_answer %0d cycles (worst of %0d rounds) limit %0d", worst,
           rounds, FORWARDED_ANSWER_LIMIT);
  foreach (reached[kind])
    expect_reached($sformatf("forwarded waiter, %s", kinds[kind]), 0, reached[kind]);
  drain_and_compare();
endtask
