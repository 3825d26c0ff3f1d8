// DIRECTED TESTS OF REVIEW CASES AND COVER POINTS
// Each test counts the cycles in which its triggering condition held and fails when there were none. Every
// variable below starts from a stated value, because Verilator runs start them at random.

// SFENCE.VMA WITH FOUR WALKS OPEN
int unsigned sfence_full_walks = 0;
logic [VPN_W-1:0] vpn_of_walk[WALKS] = '{default: '0};
longint unsigned walk_start[WALKS] = '{default: 0};
longint unsigned last_sfence_done = 0;
logic [VPN_W-1:0] remapped_vpn = '1;
int unsigned stale_remap_answers = 0;  // walks of the remapped page answered after a fence done

always @(negedge clk) begin
  if (rst_n) begin
    if (sfence_valid && walks_open == WALKS) sfence_full_walks++;
    if (sfence_done) last_sfence_done = cycle;
    if (walk_req_valid && walk_req_ready) begin
      vpn_of_walk[walk_req.id] = walk_req.vpn;
      walk_start[walk_req.id]  = cycle;
    end
    if (walk_rsp_valid && vpn_of_walk[walk_rsp.id] == remapped_vpn &&
        walk_start[walk_rsp.id] < last_sfence_done)
      stale_remap_answers++;
  end
end

// A PTE store whose data comes late holds SFENCE.VMA back from the head while younger loads of cold pages
// open all four walks, which the walker answers only long after the fence. Every one of them is stale then.
// The PTE store remaps one page. In even rounds the page is in the DTLB before the fence, and a younger load
// uses the old entry. In odd rounds it is not, and its walk, which may read the old PTE, is one of the four.
// Every load is refetched when the fence commits and must translate through the new PTE, so a stale walk
// that was installed would give the old page's bytes.
task automatic test_sfence_walks(int rounds);
  // verilator no_inline_task
  int unsigned start_count = sfence_full_walks;
  int unsigned stale_start = stale_remap_answers;
  map_sv39();
  commit_width_pct = 100;
  walk_latency_min = 300;
  walk_latency_max = 400;
  for (int round = 0; round < rounds; round++) begin
    bit cold = round % 2 == 1;
    longint unsigned target_va = FAULT_VA + 'h1_0000 + 'h1000 * round;
    longint unsigned walk_va = FAULT_VA + 'h4_0000 + 'h4000 * round;
    longint unsigned pte_va = PTE_VA + 64 * (2 + round);
    longint unsigned pte_pa = PTE_PA + 64 * (2 + round);
    longint unsigned new_pa = DATA_PA + 'h5_0000 + 'h1000 * round;
    ref_op pte_store;

    // Old mapping, in the DTLB in even rounds, and four pages that no access has used
    pages.map(target_va, 0, DATA_PA + 'h4_0000 + 'h1000 * round, RWAD, pte_pa);
    for (int b = 0; b < 8; b++) begin
      l2_mem.write(pte_pa + b, 8'(pages.leaves[pages.key(0, target_va[47:12])].pte >> (8 * b)));
      ref_memory.write(pte_pa + b, l2_mem.read(pte_pa + b));
    end
    for (int p = 0; p < 4; p++)
    pages.map(walk_va + 'h1000 * p, 0, DATA_PA + 'h6_0000 + 'h1000 * (4 * round + p), RWAD);
    remapped_vpn = VPN_W'(target_va >> 12);
    void'(load(pte_va, 8, 0, 0, 0));
    if (!cold) void'(load(target_va + 8, 8, 0, 0, 0));
    wait_idle("old mapping");

    // Fence behind the PTE store, walks behind the fence
    pte_store = store(pte_va, 8, ((new_pa >> 12) << PTE_PPN_LO) | RWAD, 1, 0);
    pte_store.data_delay = 60;
    case (round % 3)
      0: void'(sfence_vma(1, 1, 0, 0));
      1: void'(sfence_vma(0, 1, target_va, 0));
      default: void'(sfence_vma(1, 0, 0, csr.asid));
    endcase
    void'(load(target_va + 16, 8, 0, 1, 0));
    for (int p = 0; p < 4; p++) void'(load(walk_va + 'h1000 * p + 8 * p, 8, 0, 1, 0));
    wait_idle("walks across SFENCE.VMA");
  end
  walk_latency_min = 0;
  walk_latency_max = 40;
  expect_reached("SFENCE.VMA with four walks open", start_count, sfence_full_walks);
  expect_reached("walk of the remapped page answered after the fence", stale_start,
                 stale_remap_answers);
  drain_and_compare();
endtask

// APB RESET UNDER LOAD TRAFFIC
int unsigned apb_reset_writebacks = 0;

always @(negedge clk) begin
  if (rst_n && !presetn && ld_wb_valid != 0) apb_reset_writebacks++;
end

// Each round first logs one corrected event from a load of a word with a flipped bit. Then presetn_i falls
// while loads write back. The LSU must run on, so every load value is checked by the model. The register port
// must answer a read in the first cycle after the reset, with the counts cleared.
task automatic test_apb_reset_traffic(int rounds);
  // verilator no_inline_task
  int unsigned start_count = apb_reset_writebacks;
  map_sv39();
  for (int round = 0; round < rounds; round++) begin
    bit seen = 0;
    longint unsigned va;
    int way;
    int word = urange(0, 7);
    cached_line(0, va, way);
    flip_word(pa_of(va) + 8 * word, way, urange(0, 63));
    void'(load(va + 8 * word, 8, 0, 0, 0));
    wait_idle("a load of a word with a flipped bit");
    repeat (ECC_SETTLE) @(posedge clk);
    u_apb.read_expect(REG_CE_COUNT, 1, 0);
    probe_pct = 2;
    random_ops(400, 85, 0);
    repeat (urange(20, 120)) @(posedge clk);
    for (int n = 0; n < 2000 && !seen; n++) begin
      @(negedge clk);
      seen = ld_wb_valid != 0;
    end
    check(seen, $sformatf("round %0d: no load wrote back before the APB reset", round));
    @(posedge clk);
    pulse_apb_reset(urange(4, 24));
    u_apb.read_expect(REG_ID, ID_VALUE, 0);
    u_apb.read_expect(REG_CE_COUNT, 0, 0);
    u_apb.read_expect(REG_UE_COUNT, 0, 0);
    wait_idle("loads across the APB reset");
    probe_pct = 0;
  end
  expect_reached("load writebacks while presetn_i is low", start_count, apb_reset_writebacks);
  drain_and_compare();
endtask

// R4-11: A DRAIN WRITE IN THE L3 CYCLE OF A CORRECTED LOAD
// Writes of the data RAMs, seen at the ports of the RAM wrapper instances that the interface specification
// names for test access, and the L3 outcome of each load pass that found a correctable error.
longint unsigned ram_write_cycles[int][$];  // by 256 * RAM + row
longint unsigned ecc_l3_cycle = 0;  // first L3 result with a correctable-error replay
bit ram_watch = 0;

`ifndef LCR_GATES
for (genvar r = 0; r < BANKS * SUBBANKS; r++) begin : g_ram_watch
  always @(negedge clk) begin
    if (rst_n && ram_watch && u_dut.u_dc.u_data.g_ram[r].u_ram.req_i &&
        u_dut.u_dc.u_data.g_ram[r].u_ram.we_i)
      ram_write_cycles[256*r+int'(u_dut.u_dc.u_data.g_ram[r].u_ram.addr_i)].push_back(cycle);
  end
end

always @(negedge clk) begin
  if (rst_n) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      if (u_dut.ld_result[p].valid && u_dut.ld_result[p].outcome == LD_REPLAY &&
          u_dut.ld_result[p].reason == RP_ECC)
        if (ecc_l3_cycle == 0) ecc_l3_cycle = cycle;
    end
  end
end
`endif

// A word of a dirty line holds one flipped bit. A store to the word commits, and a younger load of the word
// is issued a swept number of cycles later, so that the drain's write of the word falls before, in and after
// the L3 cycle of the load's first pass. Even rounds store the low half of the word and load the high half,
// whose value comes from the cache. Odd rounds store and load the whole word, whose value must be the
// store's. The scrub of the corrected old word must never land over the store, which the final memory shows.
task automatic test_drain_l3_ce(int rounds);
  // verilator no_inline_task
  int unsigned offsets[int];
  int unsigned in_l3 = 0;
  map_sv39();
  commit_width_pct = 100;
  issue_gap_pct = 0;
  ram_watch = 1;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned va;
    longint unsigned word_pa;
    int way;
    int word = round % 8;
    bit partial = round % 2 == 0;
    int delay = 1 + (round / 2) % 20;
    int key;
    ref_op loaded;
    cached_line(1, va, way);
    word_pa = pa_of(va) + 8 * word;
    key = 256 * data_ram_of(word_pa) + data_row_of(word_pa, way);
    ram_write_cycles.delete(key);
    ecc_l3_cycle = 0;
    flip_word(word_pa, way, urange(0, WORD_CW_W - 1));
    void'(store(va + 8 * word, partial ? 4 : 8, {$urandom, $urandom}, 1, 0));
    if (partial) loaded = pinned_load(va + 8 * word + 4, 4, round % 4 / 2, delay);
    else loaded = pinned_load(va + 8 * word, 8, round % 4 / 2, delay);
    wait_idle("a drain write near the L3 cycle of a corrected load");
    if (ecc_l3_cycle != 0 && ram_write_cycles.exists(key)) begin
      longint unsigned writes[$] = ram_write_cycles[key];
      foreach (writes[i]) begin
        int offset = int'(writes[i]) - int'(ecc_l3_cycle);
        if (offset < -4 || offset > 4) continue;
        offsets[offset] = offsets.exists(offset) ? offsets[offset] + 1 : 1;
        if (offset == 0) in_l3++;
      end
    end

    // The word read back after the scrub has had its chance
    repeat (ECC_SETTLE) @(posedge clk);
    void'(load(va + 8 * word, 8, 0, 1, 0));
    wait_idle("reading the word back");
  end
  foreach (offsets[offset])
    $display(
        "RAM writes of the word %0d cycles from the L3 of its correctable-error pass: %0d",
        offset,
        offsets[offset]
    );
  ram_watch = 0;
  expect_reached("drain writes in the L3 cycle of a load with a correctable error", 0, in_l3);
  drain_and_compare();
endtask

// R6-1: GRANTS OF ONE SUB-BANK UNDER A HELD PROBE
// Lines of MSHRs, from the acquire channel, so that grant beats can be told apart by line.
longint unsigned line_of_source[1 << SOURCE_W] = '{default: 0};
int unsigned subbank_beats = 0;  // grant beats of other lines of the watched sub-bank
longint unsigned watch_line = 0;
bit watch_on = 0;
longint unsigned acquire_cycles[$];
bit subbank_watch = 0;
longint unsigned fill_beat_cycles[$];  // grant beats of other lines of the watched sub-bank

always @(negedge clk) begin
  if (rst_n) begin
    // An MSHR may be named by a new acquire in the cycle of its last grant beat, so beats go first.
    if (gnt_valid && gnt_ready && gnt.op inside {GNT_S, GNT_E, GNT_M}) begin
      automatic longint unsigned line = line_of_source[gnt.source];
      if (line != watch_line && line % SUBBANKS == watch_line % SUBBANKS) begin
        if (watch_on) subbank_beats++;
        if (subbank_watch) fill_beat_cycles.push_back(cycle);
      end
    end
    if (acq_valid && acq_ready && acq.op inside {ACQ_S, ACQ_M}) begin
      line_of_source[acq.source] = longint'(acq.addr) >> 6;
      if (watch_on) acquire_cycles.push_back(cycle);
    end
  end
end

// Two loads of line X miss first, on words of one bank, and every other MSHR and the four spare miss entries
// then miss on lines of X's sub-bank in other sets. X's grant comes first, and its probe to I is queued at its
// last beat, so the L2 sends it after the grant-ack. The other grants follow back to back, and their beats take
// the sub-bank ahead of the waiting loads' replays. In the second half of the rounds (crowded) each other line
// has a second load on the bank of X's words, which replays beside the waiting loads once its line is filled.
// The specification holds such a probe until the waiting loads have read the line, for at most 128 cycles of
// its own wait, and counts that bound to outlast every pass taken from a waiting load. The loads must
// therefore read X before the probe takes it, so X is acquired exactly once. They must commit the model's
// values, the probe must be answered, and while the probe waits on the hold no new acquire may leave.
localparam int HOLD_BOUND = 128;

task automatic test_hold_subbank(int rounds);
  // verilator no_inline_task
  int unsigned reached = 0;
  int unsigned hold_ended_first[2] = '{0, 0};
  int worst_wait = 0;
  int worst_read = 0;
  map_sv39();
  commit_width_pct = 100;
  grant_latency = 40;
  grant_jitter = 0;
  acq_ready_pct = 100;
  for (int round = 0; round < rounds; round++) begin
    bit crowded = round >= rounds / 2;
    int set = urange(0, SETS - 1);
    int subbank = set % SUBBANKS;
    longint unsigned x = fresh_in_set(set);
    longint unsigned line = line_pa(x);
    longint unsigned others[$];
    ref_op waiting[2];
    longint unsigned x_granted = 0;
    longint unsigned probe_offered = 0;
    longint unsigned probe_taken = 0;
    longint unsigned probe_answered = 0;
    longint unsigned loads_read = 0;
    longint unsigned wb_cycle[2] = '{0, 0};
    int acquired;
    int read_in_wait;
    int word;

    for (int k = 0; k < SETS / SUBBANKS; k++) begin
      int other_set = subbank + SUBBANKS * k;
      if (other_set != set) others.push_back(fresh_in_set(other_set));
    end
    for (int k = 0; k < 4; k++)
    others.push_back(fresh_in_set(subbank + SUBBANKS * ((set / SUBBANKS + 1 + 2 * k) % 16)));
    // The two words share a bank, so the loads also take turns on it.
    word = urange(0, 3);
    waiting[0] = load(x + 8 * word, 8, 0, 0, 0);
    waiting[1] = load(x + 8 * (word + 4), 8, 0, 1, 0);
    foreach (others[i]) begin
      void'(load(others[i] + 8 * urange(0, 7), 8, 0, 1 + i / 4, 0));
      if (crowded) void'(load(others[i] + 8 * word, 8, 0, 1 + i / 4, 0));
    end

    watch_line = line;
    watch_on = 0;
    subbank_beats = 0;
    acquire_cycles.delete();
    fork
      begin
        for (
            int n = 0;
            n < 4000 && (probe_answered == 0 || wb_cycle[0] == 0 || wb_cycle[1] == 0);
            n++
        ) begin
          @(negedge clk);
          if (x_granted == 0 && u_l2.response_active && u_l2.current.line == line &&
              u_l2.current_beat == 1 && gnt_valid && gnt_ready) begin
            x_granted = cycle;
            watch_on  = 1;
            probe_queue.push_back('{line, PRB_TO_I, 0});
          end
          if (probe_offered == 0 && prb_valid && longint'(prb.line) == line) probe_offered = cycle;
          if (probe_taken == 0 && prb_valid && prb_ready && longint'(prb.line) == line)
            probe_taken = cycle;
          for (int p = 0; p < LD_PIPES; p++) begin
            int seq = ld_wb_valid[p] ? seq_of_rob(ld_wb[p].rob_idx) : -1;
            for (int k = 0; k < 2; k++)
            if (seq >= 0 && seq == waiting[k].seq && wb_cycle[k] == 0) wb_cycle[k] = cycle;
          end
          if (pack_valid && pack_ready && longint'(pack.line) == line) begin
            probe_answered = cycle;
            watch_on = 0;
          end
        end
      end
      wait_idle("grants of one sub-bank under a held probe");
    join
    watch_on   = 0;
    acquired   = acquires_of(line);
    loads_read = (wb_cycle[0] > wb_cycle[1]) ? wb_cycle[0] : wb_cycle[1];
    check(x_granted != 0, $sformatf("round %0d: the grant of X was not seen", round));
    check(probe_answered != 0, $sformatf("round %0d: the probe of X was not answered", round));
    foreach (waiting[i])
    check(u_rob.load_values.exists(waiting[i].seq) && wb_cycle[i] != 0, $sformatf(
          "round %0d: waiting load %0d did not commit", round, i));
    // The unit note counts the bound to outlast every slot taken ahead of a waiting load, so the loads must
    // read X before the probe takes it, and X is acquired once.
    check(acquired == 1 && loads_read < probe_answered, $sformatf(
          "round %0d: line %h acquired %0d times, waiting loads done at cycle %0d, probe answered at %0d",
          round,
          line << 6,
          acquired,
          loads_read,
          probe_answered
          ));
    if (acquired != 1) hold_ended_first[crowded]++;
    // The pass reads the line in its L2 cycle, one before its writeback, and the probe waits from the cycle
    // after its handshake. Where the hold's own count starts is not seen at the ports, so the cycle is
    // reported, and the single acquire of X is the check that the hold lasted.
    read_in_wait = int'(loads_read) - 1 - int'(probe_taken);
    if (acquired == 1 && read_in_wait > worst_read) worst_read = read_in_wait;
    // An acquire decided before the probe arrived may still leave in the cycle after it.
    foreach (acquire_cycles[i])
    check(
        acquire_cycles[i] < probe_taken + 2 || acquire_cycles[i] + 2 > loads_read ||
              acquire_cycles[i] >= probe_taken + HOLD_BOUND,
        $sformatf(
        "round %0d: acquire at cycle %0d while the probe of X waited on its hold (%0d to %0d)",
        round,
        acquire_cycles[i],
        probe_taken,
        loads_read
        ));
    if (probe_offered != 0 && probe_answered != 0) begin
      int wait_cycles = int'(probe_answered - probe_offered);
      if (wait_cycles > worst_wait) worst_wait = wait_cycles;
      $display(
          "round %0d: probe of X waited %0d cycles while %0d grant beats of its sub-bank passed",
          round, wait_cycles, subbank_beats);
    end
    if (subbank_beats >= 2 * (MSHR_NUM - 1)) reached++;
  end
  quiet_link();
  $display(
      "PERF hold_read_cycle %0d (last read of X under the hold, in cycles of the probe's wait) bound %0d",
      worst_read, HOLD_BOUND);
  $display("longest probe wait %0d cycles", worst_wait);
  $display(
      "hold ended before the waiting loads read X: %0d of %0d rounds, %0d of %0d crowded rounds",
      hold_ended_first[0], rounds / 2, hold_ended_first[1], rounds - rounds / 2);
  expect_reached("every other MSHR granted on the held line's sub-bank under its probe", 0,
                 reached);
  drain_and_compare();
endtask

// A HOLD WHOSE WAY A TAG REPAIR LOSES
// Load A of X misses and is flushed while its acquire is out, so X's hold keeps a count that no load
// takes off. Two check bits of X's tag are flipped in all three copies, and a load of another line
// of the set has the set repaired, which writes X's way I. A store to X fetches X again and writes
// it, into another way if the old hold still blocks the lost one. A probe of X follows, and loads
// of the stored word are issued behind the probe's handshake. The model expects the stored value.
// A hold that outlived its way would keep the probe waiting and serve these loads the old word.
localparam int HOLD_AGE_CYCLES = 256;

task automatic test_hold_lost_way(int rounds);
  // verilator no_inline_task
  int unsigned reached = 0;
  map_sv39();
  commit_width_pct = 100;
  grant_jitter = 0;
  acq_ready_pct = 100;
  probe_pct = 0;
  probe_on_grant_pct = 0;
  u_apb.irq_allowed = 1;
  for (int round = 0; round < rounds; round++) begin
    string name = $sformatf("round %0d", round);
    int set = urange(0, SETS - 1);
    longint unsigned x = fresh_in_set(set);
    longint unsigned kept = fresh_in_set(set);
    longint unsigned line = line_pa(x);
    longint unsigned data = {$urandom, $urandom};
    longint unsigned filled = 0;
    longint unsigned probe_taken = 0;
    longint unsigned probe_answered = 0;
    longint unsigned first_read = 0;
    int acquires;
    int lost_way;
    int new_way = -1;
    logic [WORD_CW_W-1:0] code;
    logic [TAG_ROW_W-1:0] row;
    log_state_t log;
    ref_op a;
    ref_op stand_in;
    ref_op readers[$];

    grant_latency = 40;
    own_line(kept, 0);
    clear_log();
    acquires = acquires_of(line);

    // A misses on X and is flushed before its fill. A load of the kept line takes its place.
    a = pinned_load(x + 8 * urange(1, 7), 8, 0, 0);
    while (acquires_of(line) == acquires) @(posedge clk);
    stop_dispatch = 1;
    flush_request_seq = a.seq;
    flush_request = 1;
    while (flush_request) @(posedge clk);
    stand_in = load(kept + 8, 8, 0, 0, 0);
    void'(program_ops.pop_back());
    stand_in.seq = a.seq;
    stand_in.gap = 0;
    program_ops[a.seq] = stand_in;
    issue_cycle_of_seq.delete(a.seq);
    repeat (6) @(posedge clk);
    stop_dispatch = 0;

    // X's fill starts the hold
    for (int n = 0; n < 400 && filled == 0; n++) begin
      @(negedge clk);
      if (u_l2.response_active && u_l2.current.line == line && u_l2.current_beat == 1 && gnt_valid &&
          gnt_ready)
        filled = cycle;
    end
    check(filled != 0, $sformatf("%s: the grant of X was not seen", name));
    repeat (8) @(posedge clk);
    find_way(line, lost_way);

    // The repair loses X's way. The L2 is told that this port dropped the clean line.
    for (int c = 0; c < TAG_COPIES; c++) flip_tag(c, line, lost_way, TAG_W + 1, TAG_W + 5);
    dir.delete(line);
    ue_lines[line] = 0;
    void'(pinned_load(kept + 16, 8, 0, 0));
    wait_idle(name);

    // The store fetches X again and writes the new word
    grant_latency = 8;
    void'(store(x, 8, data, 0, 0));
    for (int n = 0; n < 600 && new_way < 0; n++) begin
      @(posedge clk);
      read_tag_row(CONTROL_COPY, line, row);
      for (int w = 0; w < WAYS; w++) begin
        if (row[TAG_CW_W*w+:TAG_W] == TAG_W'(line >> 6)) begin
          read_word(pa_of(x), w, code);
          if (code[63:0] == data) new_way = w;
        end
      end
    end
    check(new_way >= 0, $sformatf("%s: the stored word of X was not seen in the cache", name));

    // The probe of X, then loads of the stored word on both pipes
    probe_queue.push_back('{line, PRB_TO_I, 0});
    for (int n = 0; n < 400 && probe_taken == 0; n++) begin
      @(negedge clk);
      if (prb_valid && prb_ready && longint'(prb.line) == line) probe_taken = cycle;
    end
    check(probe_taken != 0, $sformatf("%s: the probe of X was not taken", name));
    for (int k = 0; k < 4; k++) readers.push_back(pinned_load(x, 8, k % 2, 0));
    fork
      for (int n = 0; n < 2000 && probe_answered == 0; n++) begin
        @(negedge clk);
        if (pack_valid && pack_ready && longint'(pack.line) == line) probe_answered = cycle;
      end
      wait_idle(name);
    join
    foreach (readers[k]) begin
      check(u_rob.load_values.exists(readers[k].seq), $sformatf(
            "%s: load %0d of the stored word did not commit", name, k));
      if (first_issue_of_seq.exists(
              readers[k].seq
          ) && (first_read == 0 || first_issue_of_seq[readers[k].seq] < first_read))
        first_read = first_issue_of_seq[readers[k].seq];
    end
    expect_counts(name, 0, 1, log);
    $display(
        "%s: X lost from way %0d at fill cycle %0d, written into way %0d, probe taken %0d, answered %0d, first load issued %0d",
        name, lost_way, filled, new_way, probe_taken, probe_answered, first_read);
    // A hold left on the lost way would still have been live when the loads issued, within its age
    // limit from the first fill and within the probe bound of the handshake.
    if (new_way >= 0 && first_read != 0 && first_read < filled + HOLD_AGE_CYCLES - 16 &&
        first_read < probe_taken + HOLD_BOUND - 16)
      reached++;
    grant_latency = 40;
  end
  quiet_link();
  expect_reached("stored word read behind a probe of a line whose held way was lost", 0, reached);
  drain_and_compare();
endtask

// R8-1: A MASK READ HELD ACROSS A FLUSH
int unsigned vrf_answers = 0;
int unsigned vrf_taken = 0;
longint unsigned last_vreg_write[VREGS] = '{default: 0};

always @(negedge clk) begin
  if (rst_n) begin
    if (vrf_rd_valid && vrf_rd_ready) vrf_taken++;
    if (vrf_rd_rsp_valid) vrf_answers++;
    if (vrf_wr_valid) last_vreg_write[vrf_wr.vreg] = cycle;
  end
end

// Physical destination and mask register given at rename to a live op, -1 before its dispatch
function automatic int new_group_of(ref_op op);
  for (int i = 0; i < 256; i++)
  if (u_rob.rob[i] != null && u_rob.rob[i].op == op && !u_rob.rob[i].killed && u_rob.rob[i].vec != null)
    return u_rob.rob[i].vec.new_group;
  return -1;
endfunction

function automatic int mask_reg_of(ref_op op);
  for (int i = 0; i < 256; i++)
  if (u_rob.rob[i] != null && u_rob.rob[i].op == op && !u_rob.rob[i].killed && u_rob.rob[i].vec != null)
    return u_rob.rob[i].vec.mask_reg;
  return -1;
endfunction

// Group load X writes v0, which rename maps to physical register P, and the masked group load A reads P as
// its mask once X has written it. A's mask read is held by vrf_rd_ready low (even rounds), or taken and not
// answered (odd rounds), when the ROB flushes X and A, which frees P. A store ahead of X, whose data comes
// late, keeps X from committing first. The flushed ops are replaced in the program by group load E, which
// writes v0 from a line that misses, so that rename gives it P again, and masked group load D under v0.
// Once D has issued and while E still waits for its line, the register file answers A's read with P as X
// left it. D must take the mask that E writes, which is the complement of X's, as the model says.
localparam int MASK_FLUSH_PAGE = 8;

task automatic test_vec_mask_flush(int rounds);
  // verilator no_inline_task
  int unsigned reached = 0;
  map_vec();
  group_pace();
  for (int round = 0; round < rounds; round++) begin
    bit by_ready = round % 2 == 0;
    longint unsigned page_va = VEC_VA + 4096 * (MASK_FLUSH_PAGE + round);
    longint unsigned x_va = page_va;
    longint unsigned a_va = page_va + 'h100;
    longint unsigned d_va = page_va + 'h200;
    longint unsigned e_va = page_va + 'h400;
    longint unsigned w_va = page_va + 'h600;
    logic [31:0] x_mask = $urandom;
    int mask_reg = -1;
    bit pending = 0;
    bit early_write = 0;
    int unsigned answers_before;
    longint unsigned flush_cycle = 0;
    longint unsigned answer_cycle = 0;
    int e_group;
    int d_mask;
    bit d_issued;
    ref_op w;
    ref_vop x;
    ref_vop a;
    ref_vop e;
    ref_vop d;
    string name = $sformatf(
        "mask read %s across a flush, round %0d", by_ready ? "held by ready" : "not answered", round
    );

    // X's line gives mask x_mask, E's line its complement
    randomize_vregs();
    for (int b = 0; b < VLENB; b++) begin
      byte unsigned x_byte = (b < 4) ? x_mask[8*b+:8] : 8'($urandom);
      byte unsigned e_byte = (b < 4) ? ~x_mask[8*b+:8] : 8'($urandom);
      l2_mem.write(pa_of(x_va) + b, x_byte);
      ref_memory.write(pa_of(x_va) + b, x_byte);
      l2_mem.write(pa_of(e_va) + b, e_byte);
      ref_memory.write(pa_of(e_va) + b, e_byte);
    end
    warm_lines(x_va, x_va + 63);
    warm_lines(a_va, a_va + 63);
    warm_lines(d_va, d_va + 63);
    warm_lines(w_va, w_va + 63);
    wait_idle("warming the lines of the mask loads");

    grant_latency = 150;
    if (by_ready) vrf_ready_pct = 0;
    else vrf_rsp_pct = 0;
    answers_before = vrf_answers;
    w = store(w_va, 8, {$urandom, $urandom}, 1, 0);
    w.data_delay = 500;
    x = vop(0, VMODE_UNIT, 0, 0, 32, x_va, 0, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    a = vop(0, VMODE_UNIT, 0, 0, 32, a_va, 4, 0, 0, 0, 0, 0, 0, 0, 1, 0);

    // A's mask read of P, held or unanswered
    for (int n = 0; n < 2000 && !pending; n++) begin
      @(negedge clk);
      if (mask_reg < 0) mask_reg = new_group_of(x);
      if (mask_reg >= 0 && vrf_rd_valid && int'(vrf_rd.vreg) == mask_reg &&
          (by_ready ? !vrf_rd_ready : vrf_rd_ready))
        pending = 1;
    end
    check(pending, $sformatf("%s: A never read its mask register", name));
    check(mask_reg_of(a) == mask_reg, $sformatf(
          "%s: A reads mask v%0d, X writes v%0d", name, mask_reg_of(a), mask_reg));
    repeat (urange(0, 3)) @(posedge clk);

    // Flush from X, with dispatch stopped until E and D stand in the program
    stop_dispatch = 1;
    flush_request_seq = x.seq;
    flush_request = 1;
    for (int n = 0; n < 100 && flush_request; n++) @(posedge clk);

    // With a four-entry SQ (LCR_SMALL) dispatch waits for the store to commit, and X commits before A issues.
    if (flush_request) begin
      fail($sformatf("%s: no flush from X within 100 cycles, X committed %b", name, x.committed));
      finish();
    end
    flush_cycle = cycle;
    @(negedge clk);
    if (by_ready) pending = vrf_rd_valid && !vrf_rd_ready && int'(vrf_rd.vreg) == mask_reg;
    else pending = vrf_answers == answers_before;
    check(!x.committed && !a.committed, $sformatf("%s: X or A committed before the flush", name));

    e = vop(0, VMODE_UNIT, 0, 0, 32, e_va, 0, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    d = vop(0, VMODE_UNIT, 0, 0, 32, d_va, 8, 0, 0, 0, 0, 0, 0, 0, 1, 0);
    void'(program_ops.pop_back());
    void'(program_ops.pop_back());
    e.seq = x.seq;
    d.seq = a.seq;
    e.gap = 0;
    d.gap = 0;
    program_ops[x.seq] = e;
    program_ops[a.seq] = d;
    vop_issue_cycle_of_seq.delete(x.seq);
    vop_issue_cycle_of_seq.delete(a.seq);
    // Killed registers stay out of rename for four cycles.
    repeat (6) @(posedge clk);
    stop_dispatch = 0;

    // Answer A's read once D has issued, unless E has written P by then
    for (int n = 0; n < 2000 && !vop_issue_cycle_of_seq.exists(d.seq); n++) @(posedge clk);
    repeat (4) @(posedge clk);
    early_write   = last_vreg_write[mask_reg] >= flush_cycle;
    vrf_ready_pct = 100;
    vrf_rsp_pct   = 100;
    for (int n = 0; n < 2000 && answer_cycle == 0; n++) begin
      @(negedge clk);
      if (vrf_answers != answers_before) answer_cycle = cycle;
    end
    early_write = early_write || last_vreg_write[mask_reg] >= flush_cycle;
    e_group = new_group_of(e);
    d_mask = mask_reg_of(d);
    d_issued = vop_issue_cycle_of_seq.exists(d.seq);
    $display(
        "%s: pending at the flush %b, E in v%0d, D under v%0d, D issued %b, E wrote P first %b",
        name, pending, e_group, d_mask, d_issued, early_write);
    if (pending && e_group == mask_reg && d_mask == mask_reg && d_issued && !early_write &&
        answer_cycle != 0)
      reached++;
    wait_idle(name);
    grant_latency = 40;
    check(e.committed && d.committed, $sformatf(
          "%s: committed %b and %b, expected both", name, e.committed, d.committed));
  end
  check_vec_ops_ended();
  vec_report();
  expect_reached("stale mask answer after a flush, before the new writer of its register", 0,
                 reached);
  drain_and_compare();
endtask

// R8-3: AN ERROR IN A WORD WITHOUT AN ACTIVE BYTE
// A masked group load of bytes reads a window whose only word in error holds no active element, because v0
// masks off its eight elements, while the next word is wholly active. One flipped bit (even rounds) or two
// (odd rounds) are ignored, since the word is not used: the load commits the model's group with no trap, and
// the log counts nothing. The load must run as one window, which holds the pipes for at most three cycles.
// Any later read of the word corrects or reports it as usual.
localparam int MASK_ECC_PAGE = 16;

bit lane_watch = 0;
int unsigned lane_cycles = 0;  // cycles in which a vector access holds a load pipe's L0 slot

always @(negedge clk) begin
  if (rst_n && lane_watch && ld_issue_ready != '1) lane_cycles++;
end

task automatic test_vec_mask_ecc(int rounds);
  // verilator no_inline_task
  map_vec();
  group_pace();
  u_apb.irq_allowed = 1;
  for (int round = 0; round < rounds; round++) begin
    bit uncorrectable = round % 2 == 1;
    longint unsigned base = VEC_VA + 4096 * (MASK_ECC_PAGE + round % 8) + 32 * (round / 8);
    int word = urange(0, 3);
    longint unsigned pa = pa_of(base + 8 * word);
    logic [31:0] mask = $urandom;
    int first_bit = urange(0, 71);
    int way;
    string name = $sformatf(
        "%s error in a word without an active byte, round %0d",
        uncorrectable ? "uncorrectable" : "correctable",
        round
    );
    log_state_t log;
    ref_vop op;
    mask[8*word+:8] = 8'h00;
    mask[8*((word+1)%4)+:8] = 8'hff;
    randomize_vregs();
    vpoke(0, {random_vreg() >> 32, mask});
    warm_lines(base, base + 31);
    wait_idle("warming the line of a masked group load");
    clear_log();
    find_way(pa >> 6, way);
    if (uncorrectable) begin
      flip_word(pa, way, first_bit, (first_bit + urange(1, 70)) % 72);
      ue_lines[pa>>6] = 0;
    end else flip_word(pa, way, first_bit);
    lane_cycles = 0;
    lane_watch = 1;
    op = vop(0, VMODE_UNIT, 0, 0, 32, base, 8, 0, 0, 0, 0, 0, 0, 0, 1, 0);
    wait_idle(name);
    lane_watch = 0;
    // An element run of the eight or more active elements would hold the pipes for four cycles or more.
    check(
        lane_cycles >= 1 && lane_cycles <= 3, $sformatf(
        "%s: vector accesses held the pipes for %0d cycles, expected one window", name, lane_cycles
        ));
    check(op.committed && !op.trapped, $sformatf(
          "%s: committed %b trapped %b at %0d, expected a commit",
          name,
          op.committed,
          op.trapped,
          op.trap_vstart
          ));
    expect_counts(name, 0, 0, log);
  end
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// R5-6: PMP DENIES BYTES OF A WINDOW'S WORD THAT THE LOAD DOES NOT USE
// A PMP NA4 entry denies the low half of word W. A vle32.v whose first element starts at W + 4 reads W in its
// first window but uses none of the denied bytes, so it must commit the model's group without a fault, as
// PMP is decided on the load's own bytes. Loads from W and from W - 4 must trap with a load access fault at
// element 0 and element 1.
localparam int PMP_WORD_PAGE = 24;

task automatic test_vec_pmp_word(int rounds);
  // verilator no_inline_task
  lcr_csr_t value;
  int unsigned committed = 0;
  map_vec();
  group_pace();
  for (int round = 0; round < rounds; round++) begin
    int shape = round % 3;
    longint unsigned word_va = VEC_VA + 4096 * (PMP_WORD_PAGE + round % 4) + 64 * (round / 4) + 8;
    longint unsigned base = (shape == 0) ? word_va + 4 : (shape == 1) ? word_va : word_va - 4;
    int stop = (shape == 1) ? 0 : 1;
    string name = $sformatf(
        "vle32.v at W%s, round %0d", shape == 0 ? " + 4" : shape == 1 ? "" : " - 4", round
    );
    ref_vop op;
    randomize_vregs();
    warm_lines(word_va - 8, word_va + 63);
    wait_idle("warming the lines of a vector load");
    value = model.csr;
    value.pmpaddr[1] = pa_of(word_va) >> 2;
    value.pmpcfg[1] = 8'h10;  // NA4, no access
    set_csr(value);
    repeat (4) @(posedge clk);
    op = vop(0, VMODE_UNIT, 2, 0, 8, base, 8, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    wait_idle(name);
    if (shape == 0) begin
      check(op.committed && !op.trapped, $sformatf(
            "%s: committed %b trapped %b at %0d, expected a commit",
            name,
            op.committed,
            op.trapped,
            op.trap_vstart
            ));
      if (op.committed) committed++;
    end else
      check(op.trapped && op.trap_vstart == stop, $sformatf(
            "%s: trapped %b at %0d, expected a trap at element %0d",
            name,
            op.trapped,
            op.trap_vstart,
            stop
            ));
    value = model.csr;
    value.pmpcfg[1] = 8'h00;
    set_csr(value);
    repeat (4) @(posedge clk);
  end
  expect_reached("vector loads over a word with denied bytes that they do not use", 0, committed);
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// R8-2: A FALLBACK WHILE REGISTER READS ARE OUT
// Reads of the word in error, seen at the RAM wrapper ports, in cycles in which register reads are out
bit ue_watch = 0;
int ue_ram = 0;
int ue_row = 0;
int unsigned reads_out_at_ue = 0;

// Only the first read of the word in a round counts, which is the window's.
`ifndef LCR_GATES
for (genvar r = 0; r < BANKS * SUBBANKS; r++) begin : g_ue_watch
  always @(negedge clk) begin
    if (rst_n && ue_watch && r == ue_ram && u_dut.u_dc.u_data.g_ram[r].u_ram.req_i &&
        !u_dut.u_dc.u_data.g_ram[r].u_ram.we_i && int'(u_dut.u_dc.u_data.g_ram[r].u_ram.addr_i) == ue_row)
    begin
      if (vrf_taken != vrf_answers) reads_out_at_ue++;
      ue_watch = 0;
    end
  end
end
`endif

// A masked group load of four registers meets an uncorrectable word with active elements in its first
// window, while the register file answers one read in seven cycles on average, so the reads of its old rows
// are still out. The load falls back to the element sequencer, which must not start before those answers
// are in, or they fill its own mask and row buffers. It must trap with hardware error at the word's first
// element and leave the model's partial group.
localparam int FALLBACK_PAGE = 28;

task automatic test_vec_fallback_reads(int rounds);
  // verilator no_inline_task
  int saved_rsp_pct = vrf_rsp_pct;
  int unsigned reached = 0;
  map_vec();
  group_pace();
  u_apb.irq_allowed = 1;
  for (int round = 0; round < rounds; round++) begin
    int eew = round % 4;
    longint unsigned base = VEC_VA + 4096 * (FALLBACK_PAGE + round % 4) + 256 * (round / 4);
    int word = urange(0, 3);
    longint unsigned pa = pa_of(base + 8 * word);
    int element = (8 * word) >> eew;
    int first_bit = urange(0, 71);
    int way;
    int unsigned reads_before = reads_out_at_ue;
    logic [VLEN-1:0] mask = random_vreg();
    string name = $sformatf("fallback with register reads out, round %0d", round);
    ref_vop op;
    ref_vop again;
    for (int e = element; e < element + (8 >> eew); e++) mask[e] = 1'b1;
    randomize_vregs();
    vpoke(0, mask);
    warm_lines(base, base + 127);
    wait_idle("warming the lines of a group load");
    find_way(pa >> 6, way);
    flip_word(pa, way, first_bit, (first_bit + urange(1, 70)) % 72);
    ue_lines[pa>>6] = 0;
    vmodel.ue_words[pa>>3] = 1;
    ue_ram = data_ram_of(pa);
    ue_row = data_row_of(pa, way);
    ue_watch = 1;
    vrf_rsp_pct = 15;
    op = vop(0, VMODE_UNIT, eew, 2, vlmax_of(eew, 2), base, 8, 0, 0, 0, 0, 0, 0, 0, 1, 0);
    wait_idle(name);
    ue_watch = 0;
    vrf_rsp_pct = saved_rsp_pct;
    check(op.trapped && op.trap_vstart == element, $sformatf(
          "%s: trapped %b at %0d, expected a trap at element %0d",
          name,
          op.trapped,
          op.trap_vstart,
          element
          ));
    if (reads_out_at_ue > reads_before) reached++;

    // The handler skips the bad word, and the load completes from the element after it.
    again = op.vcopy();
    again.vstart = element + (8 >> eew);
    again.gap = 0;
    void'(push(again));
    wait_idle("the group load restarted past the word");
    check(again.committed, $sformatf("%s: the restart did not commit", name));
  end
  expect_reached("uncorrectable word read while register reads were out", 0, reached);
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// R4-1: A LINE STREAM WHOSE WRITES ARE REFUSED
// Line X is in M. Three generations of partial stores to its first four words, split by W,W barriers so that
// each generation opens its own CSB entry and every word is written in each, commit while misses on other lines
// of X's sub-bank are granted with a short latency. Fill beats rank above the drain on the RAMs, so drain writes
// of X's words are refused and picked again, and a refused word must stay ahead of the younger writes of its
// word. The four words are read back, and final memory is compared. The refusals themselves are not seen at the
// ports, so the test fails unless fill beats of X's sub-bank fell between the first and the last RAM write of
// X's words in some round.
task automatic test_drain_refused(int rounds);
  // verilator no_inline_task
  int unsigned reached = 0;
  map_sv39();
  commit_width_pct = 100;
  issue_gap_pct = 0;
  grant_latency = 12;
  acq_ready_pct = 100;
  for (int round = 0; round < rounds; round++) begin
    int set = urange(0, SETS - 1);
    int subbank = set % SUBBANKS;
    longint unsigned x = fresh_in_set(set);
    int way;
    int keys[4];
    longint unsigned first_write = 0;
    longint unsigned last_write = 0;
    int beats_between = 0;
    own_line(x, 1);
    find_way(line_pa(x), way);
    for (int w = 0; w < 4; w++) begin
      keys[w] = 256 * data_ram_of(pa_of(x) + 8 * w) + data_row_of(pa_of(x) + 8 * w, way);
      ram_write_cycles.delete(keys[w]);
    end
    fill_beat_cycles.delete();
    watch_line = line_pa(x);
    subbank_watch = 1;
    ram_watch = 1;
    for (int g = 0; g < 3; g++) begin
      for (int k = 0; k < 8; k++) begin
        int bytes = 1 << urange(0, 2);
        longint unsigned va = x + 8 * (k % 4) + bytes * urange(0, 8 / bytes - 1);
        void'(store(va, bytes, {$urandom, $urandom}, 1, 0));
      end
      if (g < 2) void'(fence(4'b0001, 4'b0001));
    end

    // Misses behind the stores in program order, so that they do not hold up their commits, and issued late
    // enough for their fills to meet the drain
    for (int k = 0; k < 16; k++) begin
      int other_set = subbank + SUBBANKS * (k % (SETS / SUBBANKS));
      if (other_set == set) other_set = (other_set + SUBBANKS) % SETS;
      void'(load(fresh_in_set(other_set), 8, 0, 4 + 4 * k, 0));
    end
    void'(fence(4'b0011, 4'b0011));
    for (int w = 0; w < 4; w++) void'(load(x + 8 * w, 8, 0, 1, 0));
    wait_idle("a line stream with refused writes");
    subbank_watch = 0;
    ram_watch = 0;
    foreach (keys[w]) begin
      if (!ram_write_cycles.exists(keys[w])) continue;
      foreach (ram_write_cycles[keys[w]][i]) begin
        longint unsigned at = ram_write_cycles[keys[w]][i];
        if (first_write == 0 || at < first_write) first_write = at;
        if (at > last_write) last_write = at;
      end
    end
    foreach (fill_beat_cycles[i])
    if (fill_beat_cycles[i] > first_write && fill_beat_cycles[i] < last_write) beats_between++;
    if (beats_between > 0) reached++;
  end
  grant_latency = 40;
  quiet_link();
  $display("rounds with fill beats of the line's sub-bank between its drain writes: %0d of %0d",
           reached, rounds);
  expect_reached("fill beats of the sub-bank while the line drained", 0, reached);
  drain_and_compare();
endtask
