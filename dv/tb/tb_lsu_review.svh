// TESTS OF THE LATER DESIGN REVIEW
localparam longint unsigned ALIAS_VA = 64'h4600_0000;  // second mapping of one vector page

// Port events of single program ops, recorded for the ordering checks below
longint unsigned st_done_cycle_of_seq[int];
longint unsigned op_done_cycle_of_seq[int];
longint unsigned vop_issue_cycle_of_seq[int];
longint unsigned first_issue_cycle_of_seq[int];

always @(negedge clk) begin
  if (rst_n) begin
    for (int s = 0; s < 2; s++) begin
      if (st_done_valid[s]) begin
        automatic int seq = seq_of_rob(st_done[s].rob_idx);
        if (seq >= 0 && !st_done_cycle_of_seq.exists(seq)) st_done_cycle_of_seq[seq] = cycle;
      end
    end
    if (op_done_valid) begin
      automatic int seq = seq_of_rob(op_done.rob_idx);
      if (seq >= 0) op_done_cycle_of_seq[seq] = cycle;
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_issue_valid[p] && ld_issue_ready[p] && u_rob.ld_offer[p] != null &&
          u_rob.ld_offer[p].op != null && !first_issue_cycle_of_seq.exists(
              u_rob.ld_offer[p].op.seq
          ))
        first_issue_cycle_of_seq[u_rob.ld_offer[p].op.seq] = cycle;
    end
    if (vop_issue_valid && vop_issue_ready && u_rob.vop_offer != null &&
        u_rob.vop_offer.op != null && !vop_issue_cycle_of_seq.exists(
            u_rob.vop_offer.op.seq
        ))
      vop_issue_cycle_of_seq[u_rob.vop_offer.op.seq] = cycle;
  end
end

// Probe answers by line: op, had and the corrupt flag of each beat
typedef struct {
  bit seen;
  lcr_pack_op_e op;
  lcr_mesi_e had;
  bit [1:0] corrupt;
} answer_t;

answer_t answer_of_line[longint unsigned];

// Beat 1 of a PACK_DATA always follows its beat 0, so it completes the record that beat 0 opened.
always @(posedge clk) begin
  if (rst_n && pack_valid && pack_ready) begin
    automatic longint unsigned line = longint'(pack.line);
    automatic answer_t answer;
    if (!pack.beat || !answer_of_line.exists(line)) answer = '{1, pack.op, pack.had, 2'b00};
    else answer = answer_of_line[line];
    answer.corrupt[pack.beat] = pack.corrupt;
    answer_of_line[line] = answer;
  end
end

// Cycle of the next probe handshake of a line, 0 when none comes within 400 cycles
task automatic probe_handshake(input longint unsigned line, output longint unsigned handshake);
  // verilator no_inline_task
  handshake = 0;
  for (int n = 0; n < 400 && handshake == 0; n++) begin
    @(posedge clk);
    if (prb_valid && prb_ready && prb.line == line) handshake = cycle;
  end
endtask

// Another hart writes every byte of a shared word once the probe of its line is answered.
task automatic other_word_write(longint unsigned pa);
  // verilator no_inline_task
  while (probe_pending(pa >> 6)) @(posedge clk);
  for (int b = 0; b < 8; b++) begin
    byte unsigned value = l2_mem.read(pa + b) ^ 8'h5a ^ 8'(b);
    model.other_write(pa + b, value);
    l2_mem.write(pa + b, value);
  end
endtask

// R3-1
// An LR of a shared word waits at the head behind a store whose data is late. A younger load of the
// word reads it first, then another hart takes the line and writes the word, and the LR reads the new
// value. The younger load must not commit the older value, so the LR's read has to take part in the
// load-load check.
task automatic test_lr_load_order(int rounds);
  // verilator no_inline_task
  int exposed = 0;
  map_sv39();
  share_lines(12);
  issue_gap_pct = 0;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned va = shared_word_va(round % 12);
    longint unsigned pa = pa_of(va);
    longint unsigned blocker_va = (va & ~64'h3f) ^ 64'h800;
    int offset = round % 16;
    ref_op blocker;
    ref_op lr_op;
    ref_op younger;
    void'(load(va - 8, 8, 0, 0, 0));  // the line is held before the LR
    wait_idle("bringing the line in");
    blocker = store(blocker_va, 8, {$urandom, $urandom}, 1, 0);
    blocker.data_delay = 120;
    lr_op = lr(va, 8, 0, 0, 1);
    younger = load(va, 8, 0, 1, 0);
    fork
      begin
        while (!first_wb.exists(younger.seq)) @(posedge clk);
        repeat (offset) @(posedge clk);
        probe_queue.push_back('{pa >> 6, PRB_TO_I, 0});
        other_word_write(pa);
      end
      wait_idle("LR and a younger load of its word");
    join
    if (first_wb.exists(
            younger.seq
        ) && result_of_op(
            lr_op
        ) != -1 && first_wb[younger.seq].data != longint'(result_of_op(
            lr_op
        )))
      exposed++;
  end
  $display(
      "R3-1: %0d of %0d younger loads read before the other hart's write, %0d ordering replays",
      exposed, rounds, u_rob.ordreps);
  expect_reached("younger load read ahead of the LR across a write", 0, exposed);
  drain_and_compare();
endtask

// R3-5
// A probe to I of a shared line meets the younger of two loads of one word around its first pass,
// which finds a correctable error in that word. The probe's handshake is swept from 11 cycles before
// the younger load's issue to 8 after, so that its mark lands before the correction replay is picked.
// After the first pass has read its tags, one check bit of another valid way of the set is flipped in
// the tag copy of the load's pipe, so the second pass cannot tell from its tags whether the line is
// still present and is served by the correction buffer. The older load issues later and misses, so
// it reads the other hart's write. The younger load's correction replay must keep its probe mark.
function automatic longint unsigned dispatch_edge_of(ref_op op);
  for (int i = 0; i < 256; i++)
  if (u_rob.rob[i] != null && u_rob.rob[i].op == op && !u_rob.rob[i].killed)
    return u_rob.rob[i].dispatch_edge;
  return 0;
endfunction

task automatic test_ecc_mark(int rounds);
  // verilator no_inline_task
  localparam int YOUNGER_DELAY = 24;
  int unsigned ecc_start = replay_count(RP_ECC);
  int unsigned near_issue = 0;
  ref_op older_loads[$];
  ref_op younger_loads[$];
  int exposed;
  map_sv39();
  share_lines(12);
  issue_gap_pct = 0;
  commit_width_pct = 100;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned va = shared_word_va(round % 12);
    longint unsigned pa = pa_of(va);
    longint unsigned line = pa >> 6;
    int lead = round % 20;
    int way;
    ref_op older_load;
    ref_op younger_load;
    longint unsigned dispatched;
    longint unsigned issued;
    longint unsigned handshake;
    int unsigned ecc_before;
    int unsigned ordreps_before;
    int pipe = (round / 20) % 2;
    longint unsigned other_va = fresh_in_set(set_of(line));
    int other_way;
    void'(load(va - 8, 8, 0, 0, 0));
    void'(load(other_va, 8, 0, 0, 0));
    wait_idle("bringing the line and another line of its set in");
    find_way(line_pa(other_va), other_way);
    ecc_before = replay_count(RP_ECC);
    ordreps_before = u_rob.ordreps;
    find_way(line, way);
    flip_word(pa, way, urange(0, WORD_CW_W - 1));
    older_load   = load(va, 8, 0, YOUNGER_DELAY + 60);
    younger_load = pinned_load(va, 8, pipe, YOUNGER_DELAY);
    older_loads.push_back(older_load);
    younger_loads.push_back(younger_load);
    fork
      begin
        dispatched = 0;
        for (int n = 0; n < 400 && dispatched == 0; n++) begin
          @(posedge clk);
          dispatched = dispatch_edge_of(younger_load);
        end
        while (cycle < dispatched + YOUNGER_DELAY - 12 + lead) @(posedge clk);
        probe_queue.push_back('{line, PRB_TO_I, 0});
        probe_handshake(line, handshake);
        other_word_write(pa);
      end
      begin
        for (int n = 0; n < 400 && !first_issue_cycle_of_seq.exists(younger_load.seq); n++)
        @(negedge clk);
        flip_tag(pipe, line_pa(other_va), other_way, TAG_W + 3);
      end
      wait_idle("probe against a load pair with a correctable word");
    join
    issued = first_issue_cycle_of_seq.exists(younger_load.seq) ?
        first_issue_cycle_of_seq[younger_load.seq] : 0;
    $display(
        "R3-5 round %0d: probe handshake %0d cycles after the younger load's issue, %0d correction replays, %0d ordering replays",
        round, longint'(handshake) - longint'(issued), replay_count(RP_ECC) - ecc_before,
        u_rob.ordreps - ordreps_before);
    if (issued != 0 && handshake + 8 >= issued && handshake <= issued + 7 && replay_count(
            RP_ECC
        ) > ecc_before)
      near_issue++;
  end
  exposed = count_exposed(older_loads, younger_loads);
  $display(
      "R3-5: %0d correction replays, %0d of them with a probe from 8 cycles before to 7 after the issue, %0d pairs exposed",
      replay_count(RP_ECC) - ecc_start, near_issue, exposed);
  expect_reached("probes around the issue of a load that took a correction replay", 0, near_issue);
  expect_reached("load pairs reordered across the probe", 0, exposed);
  drain_and_compare();
endtask

// R3-6
// A dirty line is lost in all three tag copies, found first by a load of another line of its set or
// by the probe itself. The probe for the lost line must not be answered as if the line were absent,
// since the L2 would then give another hart its stale copy. It must be answered with PACK_DATA, had
// I and two corrupt beats, so that the L2 keeps the line poisoned. A lost line that a load of this
// hart acquires again before any probe is granted corrupt and traps.
task automatic test_lost_probe();
  // verilator no_inline_task
  map_sv39();
  commit_width_pct = 100;
  issue_gap_pct = 0;
  u_apb.irq_allowed = 1;
  for (int round = 0; round < 2; round++) begin
    longint unsigned va;
    longint unsigned line;
    longint unsigned kept_va;
    int way;
    answer_t answer;
    cached_line(1, va, way);
    line = line_pa(va);
    kept_va = fresh_in_set(set_of(line));
    own_line(kept_va, 0);
    check(dir_state(line) == MESI_M, $sformatf("line %h is not held in M before the loss", line << 6
          ));
    for (int c = 0; c < TAG_COPIES; c++) flip_tag(c, line, way, TAG_W + 1 + round, TAG_W + 5);
    if (round == 0) begin
      watching_loads = 1;
      watched_fault_seen = 0;
      void'(pinned_load(kept_va + 8, 8, 0, 1));
      wait_idle("a load of the set finds the lost way");
      watching_loads = 0;
      check(!watched_fault_seen, "the load of a line that stayed in the lost set trapped");
    end
    answer_of_line.delete(line);
    probe_line(line, PRB_TO_I);
    answer = answer_of_line.exists(line) ? answer_of_line[line] : '{0, PACK, MESI_I, 2'b00};
    check(answer.seen, $sformatf("round %0d: no probe answer for the lost line", round));
    check(answer.op == PACK_DATA && answer.had == MESI_I && answer.corrupt == 2'b11, $sformatf(
          "round %0d: the probe of the lost dirty line %h was answered with %s had %0d corrupt %b, expected PACK_DATA had I with both beats corrupt",
          round,
          line << 6,
          answer.op == PACK_DATA ? "PACK_DATA" : "PACK",
          answer.had,
          answer.corrupt
          ));
    check(ue_lines.exists(line) && ue_lines[line], $sformatf(
          "round %0d: the L2 does not keep the lost line %h poisoned", round, line << 6));
    ue_lines[line] = 1;  // its data is gone, so the final compare leaves it out
    // The set stays marked until an LSU reset.
    pulse_lsu_reset(4);
    wait_link_up();
  end
  // The lost line is acquired again by a load of its own before any probe. The L2 lists this port as
  // owner, so it grants the line corrupt, and the load traps with hardware error.
  begin
    longint unsigned va;
    longint unsigned line;
    longint unsigned kept_va;
    int way;
    int unsigned reacquires_start = u_l2.lost_reacquires;
    cached_line(1, va, way);
    line = line_pa(va);
    kept_va = fresh_in_set(set_of(line));
    own_line(kept_va, 0);
    for (int c = 0; c < TAG_COPIES; c++) flip_tag(c, line, way, TAG_W, TAG_W + 6);
    lost_lines[line] = 1;
    void'(pinned_load(kept_va + 8, 8, 1, 1));
    wait_idle("a load of the set finds the lost way");
    watching_loads = 1;
    watched_fault_seen = 0;
    void'(pinned_load(va + 24, 8, 0, 1));
    wait_idle("a load of the lost line");
    watching_loads = 0;
    check(u_l2.lost_reacquires == reacquires_start + 1, $sformatf(
          "the lost line %h was not acquired again from its owner entry", line << 6));
    check(watched_fault_seen && watched_fault.cause == CAUSE_HW_ERROR,
          "the load of the lost dirty line did not trap with hardware error");
    ue_lines[line] = 1;
    pulse_lsu_reset(4);
    wait_link_up();
  end
  drain_and_compare();
endtask

// R3-4
// A store whose address is not yet written, or a page-crossing store of which only the low half is
// written, is older than a vector load of the same bytes through a second mapping of the store's
// high page. The store's high page is out of the DTLB and its walk takes at least 150 cycles. The
// vector load must wait for the store's whole address, then for the store to leave the CSB, and must
// return the store's bytes.
task automatic test_vec_store_start(int rounds);
  // verilator no_inline_task
  int unsigned long_windows = 0;
  map_vec();
  for (int round = 0; round < rounds; round++) begin
    int page = 2 + 2 * (round % 12);
    longint unsigned high_va = VEC_VA + page * 4096;
    bit crossing = round % 2 == 0;
    int bytes = 8;
    longint unsigned store_va = crossing ? high_va - urange(
        1, bytes - 1
    ) : high_va + 8 * urange(
        0, 3
    );
    ref_op st;
    ref_vop vload;
    pages.map(ALIAS_VA + page * 4096, 0, VEC_PA + page * 4096, RWAD);
    void'(sfence_vma(1, 1, 0, 0));
    wait_idle("clearing the DTLB");
    // The low page, the alias and the target line are translated and cached, the high page is not.
    void'(load(high_va - 64, 8, 0, 0, 0));
    void'(load(ALIAS_VA + page * 4096 + 32, 8, 0, 0, 0));
    wait_idle("bringing the alias in");
    walk_latency_min = 150;
    walk_latency_max = 320;
    st = store(store_va, bytes, {$urandom, $urandom}, 1, 0);
    vload = vop(0, VMODE_UNIT, 0, 0, VLENB, ALIAS_VA + page * 4096, 8, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    wait_idle("a vector load behind a store with a slow walk");
    walk_latency_min = 0;
    walk_latency_max = 40;
    check(vload.committed, $sformatf("round %0d: %s did not commit", round, vload.vtext()));
    if (st_done_cycle_of_seq.exists(st.seq) && op_done_cycle_of_seq.exists(vload.seq)) begin
      check(op_done_cycle_of_seq[vload.seq] > st_done_cycle_of_seq[st.seq], $sformatf(
            "round %0d: %s done in cycle %0d, before the older store's st_done in %0d",
            round,
            vload.vtext(),
            op_done_cycle_of_seq[vload.seq],
            st_done_cycle_of_seq[st.seq]
            ));
      if (vop_issue_cycle_of_seq.exists(
              vload.seq
          ) && st_done_cycle_of_seq[st.seq] > vop_issue_cycle_of_seq[vload.seq] + 100)
        long_windows++;
    end else fail($sformatf("round %0d: the store or the vector load never reported", round));
  end
  expect_reached("vector loads issued 100 cycles or more before the older store's st_done", 0,
                 long_windows);
  drain_and_compare();
endtask

// VECTOR RETRY AND FLUSH
// A unit-stride load meets a DTLB miss or a cache miss at its first access, so the sequencer rewinds
// while later accesses are still in the lanes. The ROB flushes the load at every offset from that
// first access and dispatches it again. The refetched load must leave the right group, and no access
// of the killed run may land in it.
task automatic test_vec_flush_retry(int rounds);
  // verilator no_inline_task
  int unsigned flushed = 0;
  map_vec();
  for (int round = 0; round < rounds; round++) begin
    bit tlb_miss = round % 2 == 0;
    int offset = (round / 2) % 12;
    int eew = round % 4 == 1 ? 1 : 0;
    longint unsigned base = VEC_VA + 4096 * (round % VEC_PAGES) + 256 * ((round / VEC_PAGES) % 16) + 8;
    int flushes_before = u_rob.flushes;
    longint unsigned first_access;
    ref_vop vload;
    randomize_vregs();
    if (tlb_miss) void'(sfence_vma(1, 1, 0, 0));
    wait_idle("before a vector load that retries");
    vload = vop(0, VMODE_UNIT, eew, 0, VLENB >> eew, base, 8 + 2 * (round % 4), 0, 1, 0, 0, 0, 0, 0,
                1, 0);
    fork
      begin
        while (!vop_issue_cycle_of_seq.exists(vload.seq)) @(posedge clk);
        first_access = 0;
        for (int n = 0; n < 400 && first_access == 0; n++) begin
          @(negedge clk);
          if (ld_issue_ready != '1) first_access = cycle;
        end
        while (cycle < first_access + offset) @(posedge clk);
        if (!vload.committed) begin
          flush_request_seq = vload.seq;
          flush_request = 1;
        end
      end
      wait_idle("a vector load flushed around its retry");
    join
    if (flush_request) flush_request = 0;
    else if (u_rob.flushes > flushes_before) flushed++;
    vop_issue_cycle_of_seq.delete(vload.seq);
    check(vload.committed, $sformatf("round %0d: %s did not commit", round, vload.vtext()));
  end
  expect_reached("vector loads flushed after their first access", 0, flushed);
  drain_and_compare();
endtask

// DRAIN SLOTS AGAINST SCRUBS AND THE WORD WINDOW
// A word with one flipped bit is read by a load, which queues its scrub and fills its pipe's
// correction buffer. Stores to that word and to another line commit together 0 to 15 cycles later,
// so that both drain slots can write in one cycle, one of them over the word whose scrub waits. The
// scrub must never undo the store. Then pairs of a full word of one line and a partial word of another
// commit together, with and without loads on the same RAMs, so that a read and a write are picked in
// one cycle while older words leave the window. Values at commit and final memory.
task automatic test_drain_ecc(int rounds);
  // verilator no_inline_task
  int unsigned ecc_start = replay_count(RP_ECC);
  map_sv39();
  commit_width_pct = 100;
  issue_gap_pct = 0;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned va;
    longint unsigned other_va;
    int way;
    int word = round % 8;
    int bytes = (round % 3 == 0) ? 8 : 1 << urange(0, 2);
    int offset = bytes * urange(0, 8 / bytes - 1);
    cached_line(round % 2, va, way);
    other_va = fresh_line();
    own_line(other_va, 1);
    flip_word(pa_of(va) + 8 * word, way, urange(0, WORD_CW_W - 1));
    void'(pinned_load(va + 8 * word, 8, round % 2, 1));
    void'(store(other_va + 8 * ((word + 3) % 8), 8, {$urandom, $urandom}, 1 + round % 16, 0));
    void'(store(va + 8 * word + offset, bytes, {$urandom, $urandom}, 1 + round % 16, 0));
    void'(load(va + 8 * word, 8, 0, 30 + round % 8, 0));
    wait_idle("stores over a word with a scrub queued");
    void'(load(va + 8 * word, 8, 0, 1, 0));
    void'(fence(4'b0011, 4'b0011));
    wait_idle("reading the word back");
  end
  for (int round = 0; round < rounds; round++) begin
    longint unsigned x = lines[urange(0, lines.size()-1)];
    longint unsigned y = lines[urange(0, lines.size()-1)];
    int bytes = 1 << urange(0, 2);
    int word = urange(0, 7);
    if (y == x) y = lines[(urange(0, lines.size()-1)+1)%lines.size()];
    if (round % 2 == 1) busy_stream(round % 4 / 2, y, y + 8 * word, 12);
    void'(store(x + 8 * urange(0, 7), 8, {$urandom, $urandom}, 1, 0));
    void'(store(
        y + 8 * word + bytes * urange(0, 8 / bytes - 1), bytes, {$urandom, $urandom}, 1, 0
    ));
    void'(load(y + 8 * word, 8, 0, 20, 0));
    wait_idle("a full and a partial word of two lines");
  end
  expect_reached("correction replays of the word under the stores", ecc_start, replay_count(RP_ECC
                 ));
  drain_and_compare();
endtask

// MARK OF A PROBE OF A LOST LINE
// The younger of two loads of a shared word reads it from a clean line, whose way is then lost in all
// three tag copies through a load of another line of the set. Another hart probes the line, which is
// absent now, and writes the word, and the older load misses and reads the new value. The probe must
// still mark the younger load, since the lost way held its line, so that the load is refetched.
task automatic test_lost_mark(int rounds);
  // verilator no_inline_task
  ref_op older_loads[$];
  ref_op younger_loads[$];
  int exposed;
  map_sv39();
  share_lines(12);
  commit_width_pct = 100;
  issue_gap_pct = 0;
  u_apb.irq_allowed = 1;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned va = shared_word_va(round % 12);
    longint unsigned pa = pa_of(va);
    longint unsigned line = pa >> 6;
    longint unsigned other_va = fresh_in_set(set_of(line));
    int way;
    ref_op older_load;
    ref_op younger_load;
    void'(load(va - 8, 8, 0, 0, 0));
    void'(load(other_va, 8, 0, 0, 0));
    wait_idle("bringing the line and another line of its set in");
    check(dir_state(line) inside {MESI_E, MESI_S}, $sformatf(
          "line %h is not held clean before the loss", line << 6));
    find_way(line, way);
    older_load   = load(va, 8, 0, 120);
    younger_load = pinned_load(va, 8, round % 2, 1);
    older_loads.push_back(older_load);
    younger_loads.push_back(younger_load);
    fork
      begin
        while (!first_wb.exists(younger_load.seq)) @(posedge clk);
        for (int c = 0; c < TAG_COPIES; c++) flip_tag(c, line, way, TAG_W + 1, TAG_W + 4);
        lost_lines[line] = 1;
        void'(pinned_load(other_va + 8, 8, round % 2, 1));
        repeat (20) @(posedge clk);
        probe_queue.push_back('{line, PRB_TO_I, 0});
        other_word_write(pa);
      end
      wait_idle("a probe of a line lost after a load read it");
    join
    lost_lines.delete(line);
    // The set keeps its mark of a lost way until an LSU reset.
    pulse_lsu_reset(4);
    wait_link_up();
  end
  exposed = count_exposed(older_loads, younger_loads);
  $display("lost mark: %0d of %0d pairs read across the write, %0d ordering replays", exposed,
           rounds, u_rob.ordreps);
  expect_reached("load pairs reordered across the probe of a lost line", 0, exposed);
  drain_and_compare();
endtask

// VECTOR LOAD BEHIND AN LR
// An LR of a shared word waits at the head behind a store whose data is late, and a younger
// unit-stride vector load covers the word. Once the vector load has been issued, another hart takes
// the line and writes the word, and the LR then reads the new value. The vector load must not start
// while the older LR is uncommitted, so it returns the new value too, which the commit compare checks.
task automatic test_vec_lr(int rounds);
  // verilator no_inline_task
  int unsigned early = 0;
  int unsigned waited = 0;
  map_vec();
  share_lines(12);
  issue_gap_pct = 0;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned va = shared_word_va(round % 12);
    longint unsigned pa = pa_of(va);
    longint unsigned blocker_va = (va & ~64'h3f) ^ 64'h800;
    ref_op blocker;
    ref_op lr_op;
    ref_vop vload;
    void'(load(va - 8, 8, 0, 0, 0));
    wait_idle("bringing the line in");
    blocker = store(blocker_va, 8, {$urandom, $urandom}, 1, 0);
    blocker.data_delay = 120;
    lr_op = lr(va, 8, 0, 0, 1);
    vload = vop(0, VMODE_UNIT, 0, 0, 16, va - 8 * (round % 2), 8, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    fork
      begin
        while (!vop_issue_cycle_of_seq.exists(vload.seq)) @(posedge clk);
        repeat (20 + round % 8) @(posedge clk);
        if (op_done_cycle_of_seq.exists(vload.seq)) early++;
        probe_queue.push_back('{pa >> 6, PRB_TO_I, 0});
        other_word_write(pa);
      end
      wait_idle("an LR and a younger vector load of its word");
    join
    check(vload.committed, $sformatf("round %0d: %s did not commit", round, vload.vtext()));
    if (op_done_cycle_of_seq.exists(vload.seq) && op_done_cycle_of_seq.exists(lr_op.seq)) begin
      if (vop_issue_cycle_of_seq[vload.seq] + 50 < op_done_cycle_of_seq[lr_op.seq]) waited++;
      check(op_done_cycle_of_seq[vload.seq] > op_done_cycle_of_seq[lr_op.seq], $sformatf(
            "round %0d: %s done in cycle %0d, before the older LR's done in %0d",
            round,
            vload.vtext(),
            op_done_cycle_of_seq[vload.seq],
            op_done_cycle_of_seq[lr_op.seq]
            ));
    end else fail($sformatf("round %0d: the LR or the vector load never reported", round));
  end
  $display("vector behind LR: %0d of %0d vector loads done before the other hart's write", early,
           rounds);
  expect_reached("vector loads issued 50 or more cycles before the older LR was done", 0, waited);
  drain_and_compare();
endtask

// EPOCH OF THE ELEMENT SEQUENCER AROUND A RETRY
// Strided loads run element by element, so these reach the element sequencer and never the group engine. An
// access that was in a lane at a rewind or a stop must stay dead whatever epoch steps follow. The rounds flush a
// load at every cycle offset after a first access that retries, stop fault-only-first loads with the next load
// right behind them, and read uncorrectable words behind a retry, where a revived access would log an event.
task automatic test_vec_epoch(int rounds);
  // verilator no_inline_task
  int unsigned flushed_old = 0;
  int unsigned flushed_young = 0;
  map_vec();
  issue_gap_pct = 0;
  vop_gap_pct = 0;
  vrf_ready_pct = 100;
  vrf_rsp_pct = 100;
  commit_width_pct = 100;
  for (int round = 0; round < rounds; round++) begin
    int offset = round % 16;
    bit kill_old = (round / 16) % 2 == 0;
    bit tlb_miss = (round / 32) % 2 == 0;
    int eew = round % 4;
    int vl = VLENB >> eew;
    longint unsigned page = VEC_VA + 4096 * (round % VEC_PAGES);
    longint unsigned base = page + 64 * ((round * 5) % 48);
    int flushes_before = u_rob.flushes;
    longint unsigned first_access;
    logic [VLEN-1:0] mask = '1;
    ref_vop older;
    ref_vop younger;
    randomize_vregs();
    mask[urange(0, vl-1)] = 0;
    vpoke(0, mask);
    // A DTLB miss on a page of the vector region, or a page never touched before, whose lines miss as well
    if (tlb_miss) void'(sfence_vma(1, 1, 0, 0));
    else base = fault_page() - 4096 + 64 * ((round * 5) % 48);
    wait_idle("before an element-run load that retries");
    older   = vop(0, VMODE_STRIDED, eew, 0, vl, base, 8, 0, 0, 0, 1 << eew, 0, 0, 0, 1, 0);
    younger = vop(0, VMODE_STRIDED, eew, 0, vl, base + 512, 16, 0, 0, 0, 1 << eew, 0, 0, 0, 1, 0);
    fork
      begin
        while (!vop_issue_cycle_of_seq.exists(older.seq)) @(posedge clk);
        first_access = 0;
        for (int n = 0; n < 400 && first_access == 0; n++) begin
          @(negedge clk);
          if (ld_issue_ready != '1) first_access = cycle;
        end
        while (cycle < first_access + offset) @(posedge clk);
        if (kill_old && !older.committed) begin
          flush_request_seq = older.seq;
          flush_request = 1;
        end else if (!kill_old && !younger.committed) begin
          flush_request_seq = younger.seq;
          flush_request = 1;
        end
      end
      wait_idle("element-run loads flushed around a retry");
    join
    if (flush_request) flush_request = 0;
    else if (u_rob.flushes > flushes_before) begin
      if (kill_old) flushed_old++;
      else flushed_young++;
    end
    vop_issue_cycle_of_seq.delete(older.seq);
    check(older.committed && younger.committed, $sformatf(
          "round %0d: %s or %s did not commit", round, older.vtext(), younger.vtext()));
  end
  expect_reached("retrying loads flushed with the next load behind them", 0, flushed_old);
  expect_reached("younger loads flushed while the older one retries", 0, flushed_young);

  // Element 0 misses in line P and retries, and elements 1 to 7 read uncorrectable words of the cached line Q
  // behind it. A flush at one offset kills the load, which then runs again and stops at element 1. Only
  // element passes that are live log an event, so the log must count exactly one uncorrected event, from the
  // pass that stops. An access that was dead at the rewind and came alive again would log one more.
  flushed_old = 0;
  u_apb.irq_allowed = 1;
  for (int round = 0; round < rounds; round++) begin
    int offset = round % 16;
    longint unsigned p_va = fresh_line();
    longint unsigned q_va = fresh_line();
    int way;
    int flushes_before = u_rob.flushes;
    longint unsigned first_access;
    log_state_t log;
    string name = $sformatf("uncorrectable words behind a retry, flush at offset %0d", offset);
    ref_vop op;
    check(q_va == p_va + 64, "the two fresh lines are not adjacent");
    randomize_vregs();
    vpoke(0, '1);
    own_line(q_va, 0);
    find_way(line_pa(q_va), way);
    for (int w = 0; w < 7; w++) begin
      longint unsigned pa = pa_of(q_va + 8 * w);
      int first_bit = urange(0, 71);
      flip_word(pa, way, first_bit, (first_bit + urange(1, 70)) % 72);
      ue_lines[pa>>6] = 0;
      vmodel.ue_words[pa>>3] = 1;
    end
    clear_log();
    op = vop(0, VMODE_STRIDED, 3, 1, 8, q_va - 8, 8, 0, 0, 0, 8, 0, 0, 0, 1, 0);
    fork
      begin
        while (!vop_issue_cycle_of_seq.exists(op.seq)) @(posedge clk);
        first_access = 0;
        for (int n = 0; n < 400 && first_access == 0; n++) begin
          @(negedge clk);
          if (ld_issue_ready != '1) first_access = cycle;
        end
        while (cycle < first_access + offset) @(posedge clk);
        if (!op.trapped) begin
          flush_request_seq = op.seq;
          flush_request = 1;
        end
      end
      wait_idle(name);
    join
    if (flush_request) flush_request = 0;
    else if (u_rob.flushes > flushes_before) flushed_old++;
    vop_issue_cycle_of_seq.delete(op.seq);
    check(op.trapped && op.trap_vstart == 1, $sformatf(
          "%s: %s trapped %b at %0d, expected a trap at element 1",
          name,
          op.vtext(),
          op.trapped,
          op.trap_vstart
          ));
    expect_counts(name, 0, 1, log);
  end
  expect_reached("loads over uncorrectable words flushed around a retry", 0, flushed_old);

  // A fault-only-first load stops at element k of an invalid page while the accesses behind k are still in
  // the lanes, and the next element-run load, issued long before, starts as soon as the first one is done.
  for (int round = 0; round < rounds; round++) begin
    int eew = round % 4;
    int vl = VLENB >> eew;
    int k = 1 + (round / 4) % (vl - 1);
    longint unsigned page = fault_page();
    logic [VLEN-1:0] mask = '1;
    ref_vop trimmed;
    ref_vop next;
    randomize_vregs();
    mask[urange(0, k-1)] = 0;
    mask[k] = 1;
    vpoke(0, mask);
    trimmed = vop(0, VMODE_UNIT, eew, 0, vl, page - k * (1 << eew), 8, 0, 0, 0, 0, 0, 0, 1, 1, 0);
    next = vop(
        0,
        VMODE_STRIDED,
        eew,
        0,
        vl,
        vec_addr(
            8, 512
        ),
        16,
        0,
        0,
        0,
        (round % 2) ? (1 << eew) : 0,
        0,
        0,
        0,
        1,
        0
    );
    wait_idle("a trimmed load with the next load behind it");
    check(trimmed.committed && trimmed.done_vl == k, $sformatf(
          "%s: expected vl trimmed to %0d, done with %0d", trimmed.vtext(), k, trimmed.done_vl));
    check(next.committed, $sformatf("%s did not commit", next.vtext()));
  end
  vec_report();
  drain_and_compare();
endtask

// STORE ADDRESS BEHIND A LOAD IN FLIGHT
// An older store to the same bytes issues its address in the cycle of the load's issue or a set number
// of cycles after it. The store's S2 comes three cycles after its issue, so its ordering search finds
// the load in L3, L4 or done in the LQ. In each place the load has taken the old bytes from the cache
// and must be named by an ordering replay. The ROB model then checks the committed value against the
// reference model.
task automatic test_late_order(int rounds);
  // verilator no_inline_task
  int seen[LD_PIPES][int];
  map_sv39();
  commit_width_pct = 100;
  issue_gap_pct = 0;
  hold_loads_for_stores = 0;
  for (int round = 0; round < rounds; round++) begin
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      for (int gap = -1; gap <= 3; gap++) begin
        string name;
        longint unsigned va;
        int way;
        longint unsigned ordreps_before;
        ref_op store_op;
        ref_op load_op;
        int lead;
        cached_line(0, va, way);
        ordreps_before = u_rob.ordreps;
        store_op = store(va + 8, 8, {$urandom, $urandom}, 0, 0);
        load_op = pinned_load(va + 8, 8, pipe, 0);
        if (gap < 0) begin
          load_gap_of[load_op.seq] = 0;
        end else begin
          store_after_load_of[store_op.seq] = load_op.seq;
          store_gap_of[store_op.seq] = gap;
        end
        wait_idle("store address behind a load");
        if (!sta_cycle_of_seq.exists(store_op.seq) || !first_issue_of_seq.exists(load_op.seq)) begin
          fail($sformatf("store address behind a load, pipe %0d, gap %0d: no issue seen", pipe, gap
               ));
          continue;
        end
        lead = int'(sta_cycle_of_seq[store_op.seq] - first_issue_of_seq[load_op.seq]);
        name = $sformatf("store address %0d cycles after the load, pipe %0d", lead, pipe);
        seen[pipe][lead] = 1;
        // At a lead of 0 or 1 cycles the load is in L3 or L4 in the store's S2, and later done.
        if (lead >= 0 && lead <= 4)
          check(u_rob.ordreps > ordreps_before, $sformatf("%s: no ordering replay", name));
        $display("case %s: %0d ordering replays", name, u_rob.ordreps - ordreps_before);
      end
    end
  end
  for (int pipe = 0; pipe < LD_PIPES; pipe++)
    for (int lead = 0; lead <= 2; lead++)
      check(seen[pipe].exists(lead), $sformatf(
            "store address behind a load, pipe %0d: no round with the store %0d cycles after the load",
            pipe,
            lead
            ));
  drain_and_compare();
endtask
