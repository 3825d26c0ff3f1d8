// TAG REPAIR ON FILL
// Line L sits in way w of set S, clean or dirty. Two bits of L's tag are flipped in the control copy alone, so
// the way decodes in both load copies and every repair must keep it. While both load pipes stream hits of
// other sets, a miss fills a new line into S. Afterwards both load copies must still hold L's tag as it was,
// L must be found by loads of both pipes, no uncorrected event may be logged, and a dirty L must reach memory.
localparam int REPAIR_STREAM = 300;  // hits per pipe around the fill

function automatic bit set_is_busy(int set, longint unsigned hot[$]);
  foreach (hot[i]) if (set_of(line_pa(hot[i])) == set) return 1;
  return 0;
endfunction

task automatic tag_fill_round(string name, bit dirty, int set, longint unsigned hot[$],
                              output bit reached);
  longint unsigned l_va = fresh_in_set(set);
  longint unsigned n_va = fresh_in_set(set);
  longint unsigned l_line = line_pa(l_va);
  int way;
  int new_way;
  logic [TAG_ROW_W-1:0] rows_before[TAG_COPIES];
  logic [TAG_ROW_W-1:0] rows_after[TAG_COPIES];
  log_state_t log;
  reached = 0;

  own_line(l_va, dirty);
  find_way(l_line, way);
  clear_log();
  for (int c = 0; c < TAG_COPIES; c++) read_tag_row(c, l_line, rows_before[c]);
  flip_tag(CONTROL_COPY, l_line, way, urange(0, TAG_W / 2 - 1), urange(TAG_W / 2, TAG_W - 1));

  // Both load copies busy with other sets while the new line's fill writes S
  for (int n = 0; n < REPAIR_STREAM; n++) begin
    // Pipe 0 reads banks 0 and 1 and pipe 1 banks 2 and 3, so the stream never replays on a conflict.
    for (int p = 0; p < LD_PIPES; p++)
    void'(pinned_load(
        hot[urange(0, hot.size()-1)] + 16 * p + 32 * urange(0, 1) + 8 * urange(0, 1), 8, p, 0
    ));
    if (n == 20) void'(load(n_va + 8 * urange(0, 7), 8, 0, 0, 0));
  end
  wait_idle(name);

  find_way(line_pa(n_va), new_way);
  if (new_way == way || new_way < 0) begin
    $display("%s: the new line took way %0d of L, round not counted", name, new_way);
    return;
  end
  reached = 1;
  for (int c = 0; c < TAG_COPIES; c++) read_tag_row(c, l_line, rows_after[c]);
  for (int c = 0; c < CONTROL_COPY; c++)
    check(rows_after[c][TAG_CW_W*way+:TAG_CW_W] == rows_before[c][TAG_CW_W*way+:TAG_CW_W],
          $sformatf(
          "%s: way %0d of set %0d in load copy %0d holds %h after the fill, %h before it (control copy %h)",
          name,
          way,
          set,
          c,
          rows_after[c][TAG_CW_W*way+:TAG_CW_W],
          rows_before[c][TAG_CW_W*way+:TAG_CW_W],
          rows_after[CONTROL_COPY][TAG_CW_W*way+:TAG_CW_W]
          ));

  // L is still there for either pipe, and nothing was lost
  for (int k = 0; k < 4; k++) void'(pinned_load(l_va + 8 * urange(0, 7), 8, k % LD_PIPES, 0));
  wait_idle(name);
  repeat (ECC_SETTLE) @(posedge clk);
  read_log(log);
  check(log.ue_count == 0, $sformatf("%s: %0d uncorrected events", name, log.ue_count));
  $display(
      "%s: L in way %0d of set %0d, new line in way %0d, control copy's way %s after the fill, %0d corrected events",
      name, way, set, new_way,
      rows_after[CONTROL_COPY][TAG_CW_W*way+:TAG_CW_W] == rows_before[CONTROL_COPY][TAG_CW_W*way+:TAG_CW_W] ? "repaired" : "still bad",
      log.ce_count);
  if (dirty) begin
    void'(fence(4'b0011, 4'b0011));
    wait_idle(name);
    probe_line(l_line, PRB_TO_I);
    check(!(ue_lines.exists(l_line) && ue_lines[l_line]), $sformatf(
          "%s: the L2 got dirty line %h back as corrupt", name, l_line << 6));
    for (int b = 0; b < 64; b++)
    check(l2_mem.read((l_line << 6) + b) == ref_memory.read((l_line << 6) + b), $sformatf(
          "%s: byte %0d of dirty line %h is %h in memory, expected %h",
          name,
          b,
          l_line << 6,
          l2_mem.read(
              (l_line << 6) + b
          ),
          ref_memory.read(
              (l_line << 6) + b
          )
          ));
  end
endtask

task automatic test_fill_tag_repair(int rounds);
  // verilator no_inline_task
  longint unsigned hot[$];
  int unsigned reached[2] = '{0, 0};
  map_sv39();
  commit_width_pct = 100;
  issue_gap_pct = 0;
  issue_delay_max = 0;
  disp_slot_pct = 100;
  gap_max = 0;
  grant_jitter = 0;
  // The stream stalls once the LQ fills behind the miss, so the fill must come within about 30 cycles.
  grant_latency = 10;
  probe_pct = 0;
  u_apb.irq_allowed = 1;
  for (int i = 0; i < 24; i++) hot.push_back(lines[i]);
  foreach (hot[i]) void'(load(hot[i], 8, 0, 0, 0));
  wait_idle("warming up");
  for (int round = 0; round < rounds; round++) begin
    bit dirty = round % 2;
    bit counted;
    int set;
    do set = urange(0, SETS - 1); while (set_is_busy(set, hot));
    tag_fill_round($sformatf("round %0d (%s)", round, dirty ? "dirty" : "clean"), dirty, set, hot,
                   counted);
    reached[dirty] += counted;
  end
  expect_reached("fills into a set whose control copy holds a bad way of a clean line", 0,
                 reached[0]);
  expect_reached("fills into a set whose control copy holds a bad way of a dirty line", 0,
                 reached[1]);
  drain_and_compare();
endtask

// A PROBE WHOSE OWN SET NEEDS A REPAIR
// Line A is dirty in set S, and two bits of its tag are flipped in the control copy alone. Meanwhile both load pipes
// stream hits of lines in many other sets, and before each load one bit of that line's tag is flipped in the pipe's
// own copy, so the loads keep asking for repairs of other sets. Another hart's probe of A must find A through the
// repair of S and be answered within the bound of 637 cycles, with A's data.
localparam int REPAIR_OTHER_SETS = 32;  // sets 32 to 63 take the stream, A lives below
localparam int REPAIR_PROBE_BOUND = 637;
localparam int REPAIR_PROBE_TIMEOUT = 4000;

task automatic repair_storm(longint unsigned other_va[$], int other_way[$], ref bit stop);
  while (!stop) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      int k = urange(0, other_va.size() - 1);
      flip_tag(p, line_pa(other_va[k]), other_way[k], urange(0, TAG_CW_W - 1));
      void'(pinned_load(other_va[k] + 8 * urange(0, WORDS_PER_LINE - 1), 8, p, 0));
    end
  end
endtask

task automatic probe_repair_round(string name, longint unsigned other_va[$], int other_way[$],
                                  output int waited, output int tag_replays);
  int set = urange(0, SETS - REPAIR_OTHER_SETS - 1);
  longint unsigned a_va = fresh_in_set(set);
  longint unsigned a_line = line_pa(a_va);
  int way;
  logic [TAG_ROW_W-1:0] load_row;
  logic [TAG_ROW_W-1:0] control_row;
  longint unsigned taken = 0;
  longint unsigned answered = 0;
  int unsigned replays_at_handshake = 0;
  bit stop = 0;
  log_state_t log;

  own_line(a_va, 1);
  find_way(a_line, way);
  clear_log();
  flip_tag(CONTROL_COPY, a_line, way, urange(0, TAG_W / 2 - 1), urange(TAG_W / 2, TAG_CW_W - 1));

  fork
    repair_storm(other_va, other_way, stop);
    begin
      repeat (20) @(posedge clk);
      probe_queue.push_back('{a_line, PRB_TO_I, 0});
      for (int n = 0; n < REPAIR_PROBE_TIMEOUT && answered == 0; n++) begin
        @(negedge clk);
        if (taken == 0 && prb_valid && prb_ready && longint'(prb.line) == a_line) begin
          taken = cycle;
          replays_at_handshake = replay_count(RP_TAG);
        end
        if (taken != 0 && pack_valid && pack_ready && longint'(pack.line) == a_line)
          answered = cycle;
      end
      tag_replays = int'(replay_count(RP_TAG) - replays_at_handshake);
      stop = 1;
    end
  join
  wait_idle(name);

  waited = (answered != 0) ? int'(answered - taken) : -1;
  check(taken != 0 && answered != 0 && waited <= REPAIR_PROBE_BOUND, $sformatf(
        "%s: probe of A taken at %0d and answered at %0d, bound %0d",
        name,
        taken,
        answered,
        REPAIR_PROBE_BOUND
        ));
  read_tag_row(0, a_line, load_row);
  read_tag_row(CONTROL_COPY, a_line, control_row);
  check(control_row[TAG_CW_W*way+:TAG_CW_W] == load_row[TAG_CW_W*way+:TAG_CW_W], $sformatf(
        "%s: way %0d of set %0d holds %h in the control copy and %h in load copy 0 after the probe",
        name,
        way,
        set,
        control_row[TAG_CW_W*way+:TAG_CW_W],
        load_row[TAG_CW_W*way+:TAG_CW_W]
        ));
  repeat (ECC_SETTLE) @(posedge clk);
  read_log(log);
  check(log.ue_count == 0, $sformatf("%s: %0d uncorrected events", name, log.ue_count));
  $display(
      "%s: A in way %0d of set %0d, probe answered after %0d cycles, %0d tag replays of other sets meanwhile",
      name, way, set, waited, tag_replays);
endtask

task automatic test_probe_repair_bound(int rounds);
  // verilator no_inline_task
  longint unsigned other_va[$];
  int other_way[$];
  int worst = 0;
  int unsigned crowded = 0;
  map_sv39();
  commit_width_pct = 100;
  issue_gap_pct = 0;
  issue_delay_max = 0;
  disp_slot_pct = 100;
  gap_max = 0;
  grant_jitter = 0;
  grant_latency = 10;
  probe_pct = 0;
  u_apb.irq_allowed = 1;
  for (int set = SETS - REPAIR_OTHER_SETS; set < SETS; set++) other_va.push_back(fresh_in_set(set));
  foreach (other_va[k]) void'(load(other_va[k], 8, 0, 0, 0));
  wait_idle("warming up");
  foreach (other_va[k]) begin
    int way;
    find_way(line_pa(other_va[k]), way);
    other_way.push_back(way);
  end
  for (int round = 0; round < rounds; round++) begin
    int waited;
    int tag_replays;
    probe_repair_round($sformatf("probe repair round %0d", round), other_va, other_way, waited,
                       tag_replays);
    if (waited > worst) worst = waited;
    if (tag_replays > 0) crowded++;
  end
  $display("PERF probe_repair_answer %0d cycles (worst of %0d rounds) bound %0d", worst, rounds,
           REPAIR_PROBE_BOUND);
  expect_reached("probes of a set in need of repair while loads asked for repairs of other sets", 0,
                 crowded);
  drain_and_compare();
endtask
