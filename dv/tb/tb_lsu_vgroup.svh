// GROUP LOAD CASES
// Each case keeps to its own pages of the vector region, so that lines a case wants cold have not been
// touched by an earlier one.
localparam int GROUP_ATOMIC_PAGE = 0;
localparam int GROUP_MISS_PAGE = 4;
localparam int GROUP_FLUSH_PAGE = 12;
localparam int GROUP_SPLIT_PAGE = 20;
localparam int GROUP_ECC_PAGE = 28;
localparam int GROUP_TAG_PAGE = 30;

bit group_watch = 0;
int unsigned both_pipes_taken = 0;

// Cycles in which the vector lanes hold the L0 slots of both load pipes
always @(negedge clk) begin
  if (rst_n && group_watch && ld_issue_ready == '0) both_pipes_taken++;
end

// Back-to-back vector ops with no gaps from the ROB or the VRF
function automatic void group_pace();
  vrf_ready_pct = 100;
  issue_gap_pct = 0;
  vop_gap_pct = 0;
  issue_delay_max = 2;
  gap_max = 0;
  disp_slot_pct = 100;
  commit_width_pct = 100;
endfunction

function automatic void warm_lines(longint unsigned first, longint unsigned last);
  for (longint unsigned line = first >> 6; line <= last >> 6; line++)
  void'(load(line << 6, 8, 0, 0, 0));
endfunction

function automatic void check_done_order(ref_vop older, ref_vop younger, string what);
  check(op_done_cycle_of_seq.exists(older.seq) && op_done_cycle_of_seq.exists(younger.seq
        ) && op_done_cycle_of_seq[older.seq] < op_done_cycle_of_seq[younger.seq], $sformatf(
        "%s: op_done of %s and %s out of program order", what, older.vtext(), younger.vtext()));
endfunction

// G1 AND G2
// A group load whose base is not a multiple of 8 runs into an unmapped page. Without fault-only-first it
// traps at the first element of that page and restarts from vstart once the page is mapped. With it, vl is
// trimmed to that element.
task automatic group_page_cross(bit ff);
  // verilator no_inline_task
  int shapes[6][3] = '{'{0, 1, 21}, '{0, 0, 13}, '{1, 2, 38}, '{2, 1, 20}, '{0, 3, 3}, '{0, 1, 61}};
  foreach (shapes[s]) begin
    int eew = shapes[s][0];
    int emul = shapes[s][1];
    int back = shapes[s][2];
    int element = back >> eew;
    longint unsigned page = fault_page();
    ref_vop op;
    ref_vop again;
    randomize_vregs();
    op = vop(0, VMODE_UNIT, eew, emul, vlmax_of(eew, emul), page - back, 8, 0, 1, 0, 0, 0, 0, ff, 1,
             0);
    if (ff) begin
      wait_idle("fault-only-first group load into an unmapped page");
      check(op.committed && !op.trapped && op.done_vl == element, $sformatf(
            "%s: committed %b trapped %b vl %0d, expected vl trimmed to %0d",
            op.vtext(),
            op.committed,
            op.trapped,
            op.done_vl,
            element
            ));
    end else begin
      add_fix(op, page);
      void'(sfence_vma(1, 1, 0, 0));
      again = op.vcopy();
      again.vstart = element;
      again.gap = 0;
      void'(push(again));
      op.restart = again;
      wait_idle("group load into an unmapped page, and its restart");
      check(op.trapped && op.trap_vstart == element, $sformatf(
            "%s: expected a trap at element %0d, trapped %b at %0d",
            op.vtext(),
            element,
            op.trapped,
            op.trap_vstart
            ));
      check(again.committed, $sformatf("%s: the restart did not commit", again.vtext()));
    end
  end
endtask

// G3
// The first of two back-to-back group loads meets a cold line, or an older store over its last window,
// in its last windows, which leave just before the second load's first ones.
task automatic group_first_retries(int rounds);
  // verilator no_inline_task
  int offsets[4] = '{0, 8, 5, 27};
  int unsigned misses = 0;
  group_pace();
  for (int round = 0; round < rounds; round++) begin
    bit by_store = round % 2 == 1;
    longint unsigned page_va = VEC_VA + 4096 * (GROUP_MISS_PAGE + round % 8);
    longint unsigned first_base = page_va + 1024 * ((round / 8) % 2) + offsets[(round/2)%4];
    longint unsigned last_byte = first_base + 255;
    int second_eew = urange(0, 3);
    int second_emul = urange(0, 1);
    longint unsigned second_base = page_va + 2048 + 1024 * ((round / 8) % 2) + (1 << second_eew) * urange(
        0, 16
    );
    ref_vop first;
    ref_vop second;
    randomize_vregs();
    warm_lines(second_base, second_base + 64 * 2);
    if (by_store) warm_lines(first_base, last_byte);
    else if ((last_byte >> 6) > (first_base >> 6)) warm_lines(first_base, last_byte - 64);
    wait_idle("warming the lines of two group loads");
    if (by_store) void'(store((first_base + 232) & ~longint'(7), 8, {$urandom, $urandom}, 1, 0));
    first = vop(0, VMODE_UNIT, 0, 3, 256, first_base, 8, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    second = vop(
        0,
        VMODE_UNIT,
        second_eew,
        second_emul,
        vlmax_of(
            second_eew, second_emul
        ),
        second_base,
        24,
        0,
        1,
        0,
        0,
        0,
        0,
        0,
        1,
        0
    );
    wait_idle($sformatf("two group loads, the first one %s", by_store ? "behind a store" : "missing"
              ));
    check(first.committed && second.committed, $sformatf(
          "round %0d: committed %b and %b, expected both", round, first.committed, second.committed
          ));
    check_done_order(first, second, $sformatf("round %0d", round));
    if (!by_store && vop_issue_cycle_of_seq.exists(
            first.seq
        ) && op_done_cycle_of_seq[first.seq] > vop_issue_cycle_of_seq[first.seq] + 30)
      misses++;
    vop_issue_cycle_of_seq.delete(first.seq);
  end
  expect_reached("first group load waited for its cold line", 0, misses);
endtask

// G4
// A flush kills the second of two group loads at a sweep of cycles from the first one's first window. The
// first one must commit with its data, and the killed one writes no register two cycles after the flush.
task automatic group_flush_second(int rounds);
  // verilator no_inline_task
  int unsigned killed_early = 0;
  group_pace();
  for (int round = 0; round < rounds; round++) begin
    int offset = round % 12;
    longint unsigned page_va = VEC_VA + 4096 * (GROUP_FLUSH_PAGE + round % 8);
    longint unsigned first_base = page_va + 8 * urange(0, 64);
    int second_eew = urange(0, 3);
    longint unsigned second_base = page_va + 2048 + (1 << second_eew) * urange(0, 128);
    longint unsigned flush_cycle = 0;
    ref_vop first;
    ref_vop second;
    randomize_vregs();
    warm_lines(first_base, first_base + 255);
    warm_lines(second_base, second_base + 63);
    wait_idle("warming the lines of two group loads");
    first = vop(0, VMODE_UNIT, 0, 3, 256, first_base, 8, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    second = vop(
        0,
        VMODE_UNIT,
        second_eew,
        1,
        vlmax_of(
            second_eew, 1
        ),
        second_base,
        24,
        0,
        1,
        0,
        0,
        0,
        0,
        0,
        1,
        0
    );
    fork
      begin
        longint unsigned first_access = 0;
        while (!vop_issue_cycle_of_seq.exists(first.seq)) @(posedge clk);
        for (int n = 0; n < 400 && first_access == 0; n++) begin
          @(negedge clk);
          if (ld_issue_ready != '1) first_access = cycle;
        end
        while (cycle < first_access + offset) @(posedge clk);
        if (!second.committed) begin
          flush_request_seq = second.seq;
          flush_request = 1;
          while (flush_request && !second.committed) @(posedge clk);
          if (!flush_request) flush_cycle = cycle;
        end
      end
      wait_idle("a flush of the second of two group loads");
    join
    flush_request = 0;
    check(first.committed && second.committed, $sformatf(
          "round %0d: committed %b and %b, expected both", round, first.committed, second.committed
          ));
    if (flush_cycle != 0 && op_done_cycle_of_seq[first.seq] > flush_cycle) killed_early++;
    vop_issue_cycle_of_seq.delete(first.seq);
  end
  expect_reached("second group load killed before the first one's op_done", 0, killed_early);
endtask

// G6
// Whole-register loads of eight registers and vlm.v with vl = 256 at bases that are 8-aligned but not
// 32-aligned. Every line crossing falls inside a window, which takes both pipes in one cycle.
task automatic group_split_windows(int rounds);
  // verilator no_inline_task
  group_pace();
  for (int round = 0; round < rounds; round++) begin
    longint unsigned page_va = VEC_VA + 4096 * (GROUP_SPLIT_PAGE + round % 8);
    int eew = round % 4;
    longint unsigned whole_base = page_va + 512 * ((round / 8) % 4) + 64 * urange(
        0, 2
    ) + 8 * (1 + 4 * urange(
        0, 1
    ) + urange(
        0, 2
    ));
    longint unsigned mask_base = page_va + 3072 + 64 * urange(0, 8) + 40 + 8 * urange(0, 2);
    ref_vop whole;
    ref_vop mask;
    whole_base &= ~longint'((1 << eew) - 1);
    if (whole_base % 32 == 0) whole_base += 8;
    randomize_vregs();
    warm_lines(whole_base, whole_base + 255);
    warm_lines(mask_base, mask_base + 31);
    wait_idle("warming the lines of a whole-register and a mask load");
    both_pipes_taken = 0;
    group_watch = 1;
    whole = vop(0, VMODE_WHOLE, eew, 0, 0, whole_base, 8, 7, 1, 0, 0, 0, 0, 0, 1, 0);
    wait_idle("whole-register load of eight registers");
    group_watch = 0;
    check(whole.committed, $sformatf("%s did not commit", whole.vtext()));
    $display("%s: both pipes taken in %0d cycles", whole.vtext(), both_pipes_taken);
    check(both_pipes_taken >= 4, $sformatf(
          "%s: both pipes taken in %0d cycles, expected at least the 4 line crossings",
          whole.vtext(),
          both_pipes_taken
          ));
    both_pipes_taken = 0;
    group_watch = 1;
    mask = vop(0, VMODE_MASK, 0, 0, 256, mask_base, 16, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    wait_idle("vlm.v across a line");
    group_watch = 0;
    check(mask.committed, $sformatf("%s did not commit", mask.vtext()));
    check(both_pipes_taken >= 1, $sformatf(
          "%s: both pipes never taken in one cycle, expected a split window", mask.vtext()));
  end
endtask

// G5
// One word of the third window of a group load holds one flipped bit (corrected, no trap, one corrected
// event) or two (a trap with cause 19 at the word's first element, and two uncorrected events, one from
// the window and one from the element access that reads the word again).
task automatic group_window_error(bit uncorrectable, int rounds);
  // verilator no_inline_task
  group_pace();
  if (uncorrectable) u_apb.irq_allowed = 1;
  for (int round = 0; round < rounds; round++) begin
    int eew = urange(0, 3);
    int offset = (round % 2 == 0) ? 0 : (1 << eew) * urange(1, 7) & 7;
    longint unsigned base = VEC_VA + 4096 * (GROUP_ECC_PAGE + uncorrectable) + 1024 * round + 256 + offset;
    int word = urange(0, 3);
    longint unsigned word_va = ((base & ~longint'(7)) + 64 + 8 * word);
    longint unsigned pa = pa_of(word_va);
    int element = int'(((word_va > base) ? word_va - base : 0) >> eew);
    int first_bit = urange(0, 71);
    int second_bit = (first_bit + urange(1, 70)) % 72;
    int way;
    string name = $sformatf(
        "%s error in the third window, round %0d",
        uncorrectable ? "uncorrectable" : "correctable",
        round
    );
    log_state_t log;
    ref_vop op;
    randomize_vregs();
    warm_lines(base, base + 127);
    wait_idle("warming the lines of a group load");
    clear_log();
    find_way(pa >> 6, way);
    if (uncorrectable) begin
      flip_word(pa, way, first_bit, second_bit);
      ue_lines[pa>>6] = 0;
      vmodel.ue_words[pa>>3] = 1;
    end else flip_word(pa, way, first_bit);
    op = vop(0, VMODE_UNIT, eew, 2, vlmax_of(eew, 2), base, 8, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    wait_idle(name);
    if (uncorrectable) begin
      check(op.trapped && op.trap_vstart == element, $sformatf(
            "%s: trapped %b at %0d, expected a trap at element %0d",
            name,
            op.trapped,
            op.trap_vstart,
            element
            ));
      expect_counts(name, 0, 2, log);
      expect_record(name, 1, log, ERR_SRC_LOAD, word_syndrome(first_bit, second_bit), pa);
    end else begin
      check(op.committed && !op.trapped, $sformatf(
            "%s: committed %b trapped %b at %0d, expected a commit",
            name,
            op.committed,
            op.trapped,
            op.trap_vstart
            ));
      expect_counts(name, 1, 0, log);
      expect_record(name, 0, log, ERR_SRC_LOAD, word_syndrome(first_bit), pa);
    end
  end
endtask

// R5-3
// Two bits flipped in the last word of a group load's only window, in a clean line. The window stops the
// load, and a probe to I takes the line as soon as the element sequencer starts again, before its element
// accesses reach that word. They refill the line clean, so the load commits, and the window's own
// uncorrected event must be the only one.
task automatic group_window_ue_probed(int rounds);
  // verilator no_inline_task
  group_pace();
  u_apb.irq_allowed = 1;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned base = VEC_VA + 4096 * (GROUP_ECC_PAGE + 1) + 2048 + 64 * round;
    longint unsigned word_va = base + 24;
    longint unsigned pa = pa_of(word_va);
    int first_bit = urange(0, 71);
    int second_bit = (first_bit + urange(1, 70)) % 72;
    int way;
    bit probed = 0;
    string name = $sformatf("uncorrectable word under a window, probed away, round %0d", round);
    log_state_t log;
    ref_vop op;
    randomize_vregs();
    warm_lines(base, base + 63);
    wait_idle("warming the line of a group load");
    clear_log();
    find_way(pa >> 6, way);
    flip_word(pa, way, first_bit, second_bit);
    ue_lines[pa>>6] = 0;
    op = vop(0, VMODE_UNIT, 0, 0, vlmax_of(0, 0), base, 8, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    fork
      begin
        // The group load reads no register, so the first read is the element sequencer's.
        for (int n = 0; n < 400 && !probed; n++) begin
          @(negedge clk);
          if (vrf_rd_valid && vrf_rd_ready) begin
            probed = 1;
            probe_line(pa >> 6, PRB_TO_I);
          end
        end
      end
      wait_idle(name);
    join
    check(probed, $sformatf("%s: the element sequencer never read a register", name));
    check(op.committed && !op.trapped, $sformatf(
          "%s: committed %b trapped %b at %0d, expected a commit",
          name,
          op.committed,
          op.trapped,
          op.trap_vstart
          ));
    expect_counts(name, 0, 1, log);
    expect_record(name, 1, log, ERR_SRC_LOAD, word_syndrome(first_bit, second_bit), pa);
  end
endtask

// A data bit flipped in a word read by a strided load with the element size as its stride, which runs
// element by element.
// Every element access of the word may meet the error until the scrub, so one to eight corrected
// events are allowed, and the load must commit with the corrected bytes.
task automatic group_element_ce(int rounds);
  // verilator no_inline_task
  group_pace();
  for (int round = 0; round < rounds; round++) begin
    int eew = urange(0, 3);
    int offset = (1 << eew) * urange(0, 7) & 7;
    longint unsigned base = VEC_VA + 4096 * GROUP_TAG_PAGE + 1024 * round + 512 + offset;
    longint unsigned word_va = (base & ~longint'(7)) + 8 * urange(1, 6);
    longint unsigned pa = pa_of(word_va);
    int first_bit = urange(0, 63);
    int way;
    string name = $sformatf("correctable word under an element load, round %0d", round);
    log_state_t log;
    ref_vop op;
    randomize_vregs();
    warm_lines(base, base + 127);
    wait_idle("warming the lines of a vector load");
    clear_log();
    find_way(pa >> 6, way);
    flip_word(pa, way, first_bit);
    op = vop(0, VMODE_STRIDED, eew, 2, vlmax_of(eew, 2), base, 8, 0, 1, 0, 1 << eew, 0, 0, 0, 1, 0);
    wait_idle(name);
    check(op.committed && !op.trapped, $sformatf(
          "%s: committed %b trapped %b at %0d, expected a commit",
          name,
          op.committed,
          op.trapped,
          op.trap_vstart
          ));
    repeat (ECC_SETTLE) @(posedge clk);
    read_log(log);
    check(log.ce_count >= 1 && log.ce_count <= 8 && log.ue_count == 0, $sformatf(
          "%s: CE_COUNT %0d UE_COUNT %0d, expected 1 to 8 and 0", name, log.ce_count, log.ue_count
          ));
    expect_record(name, 0, log, ERR_SRC_LOAD, word_syndrome(first_bit), pa);
  end
endtask

// Tag errors
// One check bit of the tag of a vector load's line is flipped in the copies of both load pipes.
// The load must retry until the row is repaired from the control copy, commit without a trap or a new
// fetch, and leave one corrected tag event. Even rounds run as group loads, odd ones as strided loads with
// the element size as their stride, which run element by element.
task automatic group_tag_error(int rounds);
  // verilator no_inline_task
  group_pace();
  for (int round = 0; round < rounds; round++) begin
    int eew = urange(0, 3);
    int offset = (round % 2 == 0) ? 0 : (1 << eew) * urange(1, 7) & 7;
    longint unsigned base = VEC_VA + 4096 * GROUP_TAG_PAGE + 1024 * round + 256 + offset;
    longint unsigned line = pa_of(base + 32) >> 6;
    int first = TAG_W + urange(0, 6);
    int vl = vlmax_of(eew, 2);
    int way;
    int acquires;
    logic [TAG_ROW_W-1:0] original[TAG_COPIES];
    logic [TAG_ROW_W-1:0] after;
    string name = $sformatf(
        "tag error under a %s load, round %0d", round % 2 == 0 ? "group" : "element", round
    );
    log_state_t log;
    ref_vop op;
    randomize_vregs();
    warm_lines(base, base + 127);
    wait_idle("warming the lines of a vector load");
    find_way(line, way);
    for (int c = 0; c < TAG_COPIES; c++) read_tag_row(c, line, original[c]);
    clear_log();
    flip_tag(0, line, way, first);
    flip_tag(1, line, way, first);
    acquires = acquires_of(line);
    op = vop(
        0,
        round % 2 == 0 ? VMODE_UNIT : VMODE_STRIDED,
        eew,
        2,
        vl,
        base,
        8,
        0,
        1,
        0,
        round % 2 == 0 ? 0 : 1 << eew,
        0,
        0,
        0,
        1,
        0
    );
    wait_idle(name);
    check(op.committed && !op.trapped, $sformatf(
          "%s: committed %b trapped %b at %0d, expected a commit",
          name,
          op.committed,
          op.trapped,
          op.trap_vstart
          ));
    check(acquires_of(line) == acquires, $sformatf("%s: the line was fetched again", name));
    for (int c = 0; c < TAG_COPIES; c++) begin
      read_tag_row(c, line, after);
      check(after[TAG_CW_W*way+:TAG_CW_W] === original[c][TAG_CW_W*way+:TAG_CW_W], $sformatf(
            "%s: way %0d in copy %0d is not repaired", name, way, c));
    end
    expect_counts(name, 1, 0, log);
    expect_record(name, 0, log, ERR_SRC_TAG, 8'(tag_check_syndrome(first)), line << 6);
  end
endtask

// R5-1
// A relaxed AMO or a successful SC of a word waits for its grant at the head while a younger group load
// covers the word. The load must return the atomic's result.
task automatic group_behind_atomic(int rounds);
  // verilator no_inline_task
  int saved_latency = grant_latency;
  int unsigned early = 0;
  group_pace();
  grant_latency = 200;
  for (int round = 0; round < rounds; round++) begin
    bit by_sc = round % 2 == 1;
    longint unsigned line_va = VEC_VA + 4096 * (GROUP_ATOMIC_PAGE + round % 4) + 256 * (round / 4);
    longint unsigned word_va = line_va + 8 * urange(0, 3);
    int eew = urange(0, 3);
    longint unsigned base = line_va + (1 << eew) * urange(0, 8 >> eew);
    ref_op atomic;
    ref_vop vload;
    longint unsigned first_access = 0;
    randomize_vregs();
    warm_lines(line_va, line_va + 127);
    wait_idle("warming the line of an atomic");
    if (by_sc) begin
      void'(lr(word_va, 8));
      atomic = sc(word_va, 8, {$urandom, $urandom});
    end else atomic = amo(AMO_ADD, word_va, 8, {$urandom, $urandom});
    vload = vop(0, VMODE_UNIT, eew, 0, vlmax_of(eew, 0), base, 8, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    fork
      begin
        while (!vop_issue_cycle_of_seq.exists(vload.seq)) @(posedge clk);
        for (int n = 0; n < 400 && first_access == 0; n++) begin
          @(negedge clk);
          if (ld_issue_ready != '1) first_access = cycle;
        end
      end
      wait_idle($sformatf("group load behind %s", by_sc ? "an SC" : "an AMO"));
    join
    check(vload.committed, $sformatf("%s did not commit", vload.vtext()));
    if (by_sc)
      check(result_of_op(atomic) == 0, $sformatf("round %0d: the SC did not succeed", round));
    else
      check(u_rob.atomic_values.exists(atomic.seq), $sformatf(
            "round %0d: the AMO did not commit", round));
    if (first_access != 0 && op_done_cycle_of_seq.exists(
            atomic.seq
        ) && first_access < op_done_cycle_of_seq[atomic.seq])
      early++;
    vop_issue_cycle_of_seq.delete(vload.seq);
  end
  grant_latency = saved_latency;
  expect_reached("group load accessed memory before the older atomic was done", 0, early);
endtask

// Cases run in the order given by +group_cases (digits 1 to 6, u for the uncorrectable form of 5, a for
// the atomic ahead of a group load, r for an uncorrectable word probed away after its window).
task automatic test_vec_group();
  // verilator no_inline_task
  string cases = "12346uar";
  void'($value$plusargs("group_cases=%s", cases));
  map_vec();
  for (int c = 0; c < cases.len(); c++) begin
    case (cases[c])
      "1": group_page_cross(0);
      "2": group_page_cross(1);
      "3": group_first_retries(16);
      "4": group_flush_second(24);
      "5": group_window_error(0, 4);
      "6": group_split_windows(8);
      "u": group_window_error(1, 4);
      "t": group_tag_error(4);
      "e": group_element_ce(4);
      "r": group_window_ue_probed(4);
      "a": group_behind_atomic(8);
      default: fail($sformatf("unknown group case %s", cases.substr(c, c)));
    endcase
    $display("group case %s done at cycle %0d", cases.substr(c, c), cycle);
  end
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// SPLIT WINDOW WITH ITS LOW HALF ALONE
// A window that crosses line boundary L and holds active bytes below L only. The line below L is cold and every
// other line of the load is in the L1, so the window retries until that line arrives. Younger scalar loads are
// kept on pipe 0 and miss on another cold line, which they reach first. Their replays then hold pipe 0 for as
// many cycles as there are loads, and the window's fill arrives within them, so the window goes down pipe 1
// alone when it is issued again.
localparam int VOP_DELAY = 4;
localparam int SPLIT_HELPERS = 40;

bit split_watch = 0;
bit split_helper_seq[int];
bit both_pipes_held_q;
int unsigned lone_pipe1_windows = 0;

function automatic bit split_helper(rob_idx_t idx);
  return split_helper_seq.exists(seq_of_rob(idx));
endfunction

// Pipe 1 held by a vector access in a cycle in which pipe 0 starts a replay of a helper load
always @(negedge clk) begin
  if (rst_n && split_watch) begin
    if (both_pipes_held_q && ld_wakeup_valid[0] && split_helper(ld_wakeup_rob_idx[0]))
      lone_pipe1_windows++;
    both_pipes_held_q = ld_issue_ready == '0;
  end else both_pipes_held_q = 0;
end

// Mask in which the elements that start in [first, last) are active and those in [last, stop) are not
function automatic logic [VLEN-1:0] split_mask(int dbytes, int first, int last, int stop);
  logic [VLEN-1:0] mask = random_vreg();
  for (int i = 0; i * dbytes < stop; i++) mask[i] = i * dbytes >= first && i * dbytes < last;
  return mask;
endfunction

// Bytes below L, a multiple of dbytes, for which the window that holds byte L - 1 also crosses L
function automatic int split_below(int dbytes, int most);
  int below;
  do below = dbytes * urange(1, most / dbytes); while (((below + 7) & ~7) % 32 == 0);
  return below;
endfunction

task automatic split_low_half_round(int round);
  // Two pages a round, with L at the second page's start in half of the rounds
  longint unsigned page_va = VEC_VA + 4096 * (2 * round);
  longint unsigned boundary = (round % 8 < 4) ? page_va + 4096 : page_va + 64 * urange(8, 40);
  longint unsigned cold_line = boundary - 64;
  longint unsigned helper_line = page_va + 4096 + 2048;
  int form = round % 4;
  int vd = 8 + 8 * (round % 2);
  int eew = urange(0, 3);
  int dbytes = 1 << eew;
  int below;  // bytes of the load below L
  int emul;
  longint unsigned base;
  ref_vop op;
  string name;

  // The split window is the first or the second one. A whole-register load of one register ends below L, and
  // its last window holds one word below L.
  case (form)
    0, 1: below = split_below(dbytes, 56);
    2: begin
      eew = 0;
      dbytes = 1;
      below = split_below(1, 24);
    end
    default: begin
      eew = urange(0, 2);
      dbytes = 1 << eew;
      below = 36 + 8 * urange(0, 2);
    end
  endcase
  base = boundary - below;
  emul = (below > 32) ? urange(1, 3) : urange(0, 3);

  randomize_vregs();
  if (form == 0) vpoke(0, split_mask(dbytes, 0, below, below + 32 - ((below + 7) & ~7) % 32));
  warm_lines(boundary, boundary + 320);
  if ((base >> 6) < (cold_line >> 6)) warm_lines(base, cold_line - 64);

  // Both pages in the DTLB, so that no walk delays either miss
  warm_lines(page_va, page_va);
  warm_lines(page_va + 8128, page_va + 8128);
  wait_idle("warming every line of a group load but one");

  // The operands come a few cycles late, so that the helpers miss first
  case (form)
    0: op = vop(0, VMODE_UNIT, eew, 3, vlmax_of(eew, 3), base, vd, 0, 0, 0, 0, 0, 0, 0, VOP_DELAY);
    1: op = vop(0, VMODE_UNIT, eew, emul, below / dbytes, base, vd, 0, 1, 0, 0, 0, 0, 0, VOP_DELAY);
    2:
    op = vop(0, VMODE_MASK, 0, 0, 8 * below - urange(0, 7), base, vd, 0, 1, 0, 0, 0, 0, 0,
             VOP_DELAY);
    default: op = vop(0, VMODE_WHOLE, eew, 0, 0, base, vd, 0, 1, 0, 0, 0, 0, 0, VOP_DELAY);
  endcase
  for (int k = 0; k < SPLIT_HELPERS; k++) begin
    ref_op helper = pinned_load(helper_line + urange(0, 60), 1 << urange(0, 2), 0, 1);
    split_helper_seq[helper.seq] = 1;
  end
  name = $sformatf("round %0d, L %h: %s", round, boundary, op.vtext());
  wait_idle(name);
  check(op.committed && !op.trapped, $sformatf(
        "%s: committed %b trapped %b, expected a commit", name, op.committed, op.trapped));
endtask

// Fills take 100 cycles, so that every helper has missed before its line arrives.
task automatic test_vec_split_low_half(int rounds);
  // verilator no_inline_task
  check(rounds <= VEC_PAGES / 2, $sformatf("%0d rounds need more than the vector pages", rounds));
  map_vec();
  group_pace();
  grant_latency = 100;
  split_watch   = 1;
  for (int round = 0; round < rounds; round++) split_low_half_round(round);
  split_watch = 0;
  expect_reached("vector access on pipe 1 beside a pipe 0 replay", 0, lone_pipe1_windows);
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// ERROR EVENT OF A FLUSHED VECTOR LOAD
// A vector load reads a word with one flipped bit in its first access, and the ROB flushes it 1 to 5 cycles
// after that access takes a load pipe (ld_issue_ready_o low). The access's w is the third cycle after the take,
// so a flush up to w drops its event and a later one leaves exactly one corrected event with its record. The
// killed load is not dispatched again, so no later pass reads the word.
typedef enum int {
  VEVENT_GROUP,  // group load, first window in one line
  VEVENT_SPLIT_LOW,  // group load, first window split over a line, error in its low half
  VEVENT_SPLIT_HIGH,  // the same, error in its high half
  VEVENT_STRIDED,  // strided load, one element a line, error in element 0
  VEVENT_STRIDED_SECOND  // the same, error in element 1
} vec_event_form_e;

localparam int VEC_EVENT_PAGE = 16;
localparam int VEC_EVENT_W = 3;  // take of a load pipe to w
localparam int VEC_EVENT_FLUSH_LAST = 5;

function automatic string vec_event_text(vec_event_form_e form);
  case (form)
    VEVENT_GROUP: return "group load, word in its first window";
    VEVENT_SPLIT_LOW: return "group load, word in the low half of its split first window";
    VEVENT_SPLIT_HIGH: return "group load, word in the high half of its split first window";
    VEVENT_STRIDED: return "strided load, word of element 0";
    default: return "strided load, word of element 1";
  endcase
endfunction

task automatic vec_event_flush_round(vec_event_form_e form, int offset, int round,
                                     output bit [LD_PIPES-1:0] pipes);
  longint unsigned base = VEC_VA + 4096 * VEC_EVENT_PAGE + 512 * round;
  longint unsigned word_va;
  longint unsigned word_pa;
  int first_bit = urange(0, 71);
  int way;
  bit strided = form inside {VEVENT_STRIDED, VEVENT_STRIDED_SECOND};
  // The word of a later access counts from the same take only when both pipes are taken together.
  bit second = form inside {VEVENT_SPLIT_HIGH, VEVENT_STRIDED_SECOND};
  ref_vop op;
  longint unsigned take_at = 0;
  longint unsigned planned = 0;
  longint unsigned flush_at = 0;
  bit logged = offset > VEC_EVENT_W;
  string name;
  string outcome = "dropped";
  log_state_t log;
  pipes = '0;

  if (form inside {VEVENT_SPLIT_LOW, VEVENT_SPLIT_HIGH}) base += 48;
  case (form)
    VEVENT_SPLIT_HIGH: word_va = base + 16;
    VEVENT_STRIDED_SECOND: word_va = base + 64;
    default: word_va = base;
  endcase
  word_pa = pa_of(word_va);
  randomize_vregs();
  warm_lines(base, base + (strided ? 192 : 127));
  wait_idle("warming the lines of a vector load");
  clear_log();
  find_way(word_pa >> 6, way);
  flip_word(word_pa, way, first_bit);
  if (strided) op = vop(0, VMODE_STRIDED, 3, 0, 4, base, 8, 0, 1, 0, 64, 0, 0, 0, 1, 0);
  else op = vop(0, VMODE_UNIT, 3, 2, vlmax_of(3, 2), base, 8, 0, 1, 0, 0, 0, 0, 0, 1, 0);
  name = $sformatf("%s %h, flush %0d cycles after the take", vec_event_text(form), word_pa, offset);

  fork
    begin
      while (!vop_issue_cycle_of_seq.exists(op.seq)) @(negedge clk);
      for (int n = 0; n < 400 && take_at == 0; n++) begin
        if (ld_issue_ready != '1) begin
          take_at = cycle;
          pipes   = ~ld_issue_ready;
        end else @(negedge clk);
      end
      if (take_at != 0) begin
        planned = take_at + longint'(offset);
        while (cycle + 1 < planned) @(negedge clk);
        flush_request_seq = op.seq;
        flush_request = 1;
        @(negedge clk);
        if (flush_valid && seq_of_rob(flush_rob_idx) == op.seq) flush_at = cycle;
        if (u_rob.next_seq == op.seq) u_rob.next_seq = op.seq + 1;
      end
    end
    wait_idle(name);
  join
  flush_request = 0;
  vop_issue_cycle_of_seq.delete(op.seq);

  check(take_at != 0 && flush_at == planned, $sformatf(
        "%s: the flush came in cycle %0d, planned for %0d (take %0d)",
        name,
        flush_at,
        planned,
        take_at
        ));
  check(!second || pipes == '1, $sformatf(
        "%s: the first take held pipes %b, expected both for the second access", name, pipes));
  check(!op.committed && !op.trapped, $sformatf("%s: the load committed or trapped", name));
  expect_counts(name, int'(logged), 0, log);
  if (logged) expect_record(name, 0, log, ERR_SRC_LOAD, word_syndrome(first_bit), word_pa);
  else check(log.status == 0, $sformatf("%s: STATUS %h, expected no record", name, log.status));
  if (logged) outcome = "logged";
  $display("case %s: take in cycle %0d on pipes %b, flush in cycle %0d, event %s", name, take_at,
           pipes, flush_at, outcome);
endtask

task automatic test_vec_event_flush();
  // verilator no_inline_task
  int round = 0;
  int unsigned taken[LD_PIPES] = '{default: 0};
  map_vec();
  group_pace();
  for (int f = 0; f <= int'(VEVENT_STRIDED_SECOND); f++)
    for (int offset = 1; offset <= VEC_EVENT_FLUSH_LAST; offset++) begin
      bit [LD_PIPES-1:0] pipes;
      vec_event_flush_round(vec_event_form_e'(f), offset, round++, pipes);
      for (int p = 0; p < LD_PIPES; p++) taken[p] += pipes[p];
    end
  for (int p = 0; p < LD_PIPES; p++)
    expect_reached($sformatf("first take on pipe %0d", p), 0, taken[p]);
  drain_and_compare();
endtask
