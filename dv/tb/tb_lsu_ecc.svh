// ECC TESTS
// Array errors are made in the simulation model of the RAM wrapper, through the test access that
// the interface specification gives (u_ram_access).
localparam int TAG_COPIES = 3;
localparam int CONTROL_COPY = 2;
localparam int ECC_SETTLE = 12;  // event to register update, with margin
localparam int ECC_EXTRA_LIMIT = 6;
localparam int HIT_LATENCY = 3;  // issue to writeback of a hit without an error
// A pass that ends in cycle w logs its event in w+1, and the log counts it at the third edge after it samples
// the event, so CE_COUNT reads show it from cycle w+5.
localparam int PASS_TO_COUNT = 5;

// Link beats of probe answers and releases, by line: the corrupt flag of each beat.
bit link_beat_corrupt[longint unsigned][2];
bit link_beat_seen[longint unsigned][2];

// WORD AND ROW HELPERS
function automatic int set_of(longint unsigned line);
  return int'(line % SETS);
endfunction

function automatic int data_ram_of(longint unsigned pa);
  return BANKS * int'(pa[4:3]) + int'(pa[7:6]);
endfunction

function automatic int data_row_of(longint unsigned pa, int way);
  return (int'(pa[11:8]) << 4) | (way << 1) | int'(pa[5]);
endfunction

function automatic logic [WORD_CW_W-1:0] clean_code(logic [63:0] data);
  return {ecc_encode(data), data};
endfunction

// Syndrome of a word with the given code bits flipped (64 and up are check bits)
function automatic logic [7:0] word_syndrome(int first, int second = -1);
  logic [7:0] syndrome = (first < 64) ? hsiao_column(first) : 8'(1 << (first - 64));
  if (second >= 0) syndrome ^= (second < 64) ? hsiao_column(second) : 8'(1 << (second - 64));
  return syndrome;
endfunction

// The way of a line, from its tag in the control copy
task automatic find_way(input longint unsigned line, output int way);
  logic [TAG_ROW_W-1:0] row;
  u_ram_access.read_tag(CONTROL_COPY, set_of(line), row);
  way = -1;
  for (int w = 0; w < WAYS; w++) if (row[TAG_CW_W*w+:TAG_W] == TAG_W'(line >> 6)) way = w;
  check(way >= 0, $sformatf("line %h is not in the tag array", line << 6));
endtask

task automatic flip_word(input longint unsigned pa, input int way, input int first,
                         input int second = -1);
  logic [TAG_ROW_W-1:0] mask = '0;
  mask[first] = 1;
  if (second >= 0) mask[second] = 1;
  u_ram_access.flip_data(data_ram_of(pa), data_row_of(pa, way), mask);
endtask

task automatic read_word(input longint unsigned pa, input int way,
                         output logic [WORD_CW_W-1:0] code);
  logic [TAG_ROW_W-1:0] word;
  u_ram_access.read_data(data_ram_of(pa), data_row_of(pa, way), word);
  code = word[WORD_CW_W-1:0];
endtask

task automatic flip_tag(input int copy, input longint unsigned line, input int way, input int first,
                        input int second = -1);
  logic [TAG_ROW_W-1:0] mask = '0;
  mask[TAG_CW_W*way+first] = 1;
  if (second >= 0) mask[TAG_CW_W*way+second] = 1;
  u_ram_access.flip_tag(copy, set_of(line), mask);
endtask

task automatic read_tag_row(input int copy, input longint unsigned line,
                            output logic [TAG_ROW_W-1:0] row);
  u_ram_access.read_tag(copy, set_of(line), row);
endtask

// Check bits sit above the 44 tag bits, so a flipped check bit j gives syndrome bit j.
function automatic logic [6:0] tag_check_syndrome(int first, int second = -1);
  logic [6:0] syndrome = 7'(1 << (first - TAG_W));
  if (second >= 0) syndrome ^= 7'(1 << (second - TAG_W));
  return syndrome;
endfunction

// ERROR LOG
typedef struct {
  logic [31:0] status;
  logic [31:0] ce_count;
  logic [31:0] ue_count;
  logic [31:0] ce_info;
  logic [31:0] ce_lo;
  logic [31:0] ce_hi;
  logic [31:0] ue_info;
  logic [31:0] ue_lo;
  logic [31:0] ue_hi;
} log_state_t;

task automatic read_log(output log_state_t log);
  logic error;
  logic [APB_ADDR_W-1:0] addresses[9] = '{
      REG_STATUS,
      REG_CE_COUNT,
      REG_UE_COUNT,
      REG_CE_INFO,
      REG_CE_ADDR_LO,
      REG_CE_ADDR_HI,
      REG_UE_INFO,
      REG_UE_ADDR_LO,
      REG_UE_ADDR_HI
  };
  logic [31:0] values[9];
  for (int i = 0; i < 9; i++) begin
    u_apb.transfer(0, addresses[i], '0, 3'b001, values[i], error);
    check(!error, $sformatf("error log read of %h gave an error response", addresses[i]));
  end
  log = '{
      values[0],
      values[1],
      values[2],
      values[3],
      values[4],
      values[5],
      values[6],
      values[7],
      values[8]
  };
endtask

// Clears both counts, both records and the pending interrupt.
task automatic clear_log();
  repeat (ECC_SETTLE) @(posedge clk);
  write_register("clearing the log", "CE_COUNT", REG_CE_COUNT, 0);
  write_register("clearing the log", "UE_COUNT", REG_UE_COUNT, 0);
  write_register("clearing the log", "STATUS", REG_STATUS, 32'h7);
endtask

task automatic expect_counts(string name, int ce, int ue, output log_state_t log);
  repeat (ECC_SETTLE) @(posedge clk);
  read_log(log);
  check(log.ce_count == ce && log.ue_count == ue, $sformatf(
        "%s: CE_COUNT %0d UE_COUNT %0d, expected %0d and %0d",
        name,
        log.ce_count,
        log.ue_count,
        ce,
        ue
        ));
endtask

function automatic void expect_record(string name, bit uncorrected, log_state_t log,
                                      lcr_err_src_e source, logic [7:0] syndrome,
                                      longint unsigned pa);
  logic [31:0] info = uncorrected ? log.ue_info : log.ce_info;
  logic [31:0] low = uncorrected ? log.ue_lo : log.ce_lo;
  logic [31:0] high = uncorrected ? log.ue_hi : log.ce_hi;
  logic [31:0] valid_bit = uncorrected ? 32'h2 : 32'h1;
  check((log.status & valid_bit) != 0, $sformatf(
        "%s: STATUS %h without the %s record", name, log.status, uncorrected ? "UE" : "CE"));
  check(info == {20'h0, 4'(source), syndrome} && low == pa[31:0] && high == 32'(pa[55:32]),
        $sformatf(
        "%s: %s record info %h address %h_%h, expected source %0d syndrome %h address %h",
        name,
        uncorrected ? "UE" : "CE",
        info,
        high,
        low,
        source,
        syndrome,
        pa
        ));
endfunction

// LOAD TIMING
// Issue and writeback cycles per program position, sampled between edges.
longint unsigned issue_cycle_of_seq[int];
longint unsigned first_issue_of_seq[int];
longint unsigned sta_cycle_of_seq[int];
longint unsigned issue_cycle_of_lq[LQ_DEPTH];
longint unsigned first_l3_of_seq[int];
int latency_of_seq[int];
int pipe_of_seq[int];
longint unsigned last_flush_cycle;
longint unsigned replay_cycles[LD_PIPES][$];

// Load passes of a same-pipe burst, by the cycle of their writeback or cancel, and the CE_COUNT reads taken
// meanwhile
typedef struct {
  longint unsigned cycle;
  int seq;
  int load;  // position in the burst, filled in after it
  bit writeback;
  bit voided;  // late cancel in the next cycle
  bit in_error;  // read a word in error
} burst_pass_t;

typedef struct {
  longint unsigned access;  // cycle of the access phase
  int count;
} count_sample_t;

bit burst_watch;
int burst_pipe;
burst_pass_t burst_passes[$];
bit count_polling;
bit count_poll_running;
count_sample_t count_samples[$];

function automatic int seq_of_rob(rob_idx_t idx);
  if (u_rob.rob[idx] == null || u_rob.rob[idx].op == null || u_rob.rob[idx].wrong_path) return -1;
  return u_rob.rob[idx].op.seq;
endfunction

always @(negedge clk) begin
  if (rst_n) begin
    if (flush_valid) last_flush_cycle = cycle;
    if (sta_issue_valid && sta_issue_ready && u_rob.sta_offer != null && u_rob.sta_offer.op != null &&
        !sta_cycle_of_seq.exists(
            u_rob.sta_offer.op.seq
        ))
      sta_cycle_of_seq[u_rob.sta_offer.op.seq] = cycle;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (!ld_issue_ready[p]) begin
        replay_cycles[p].push_back(cycle);
        if (replay_cycles[p].size() > 64) void'(replay_cycles[p].pop_front());
      end
      if (ld_issue_valid[p] && ld_issue_ready[p]) begin
        issue_cycle_of_lq[ld_issue[p].lq_idx] = cycle;
        if (u_rob.ld_offer[p] != null && u_rob.ld_offer[p].op != null) begin
          issue_cycle_of_seq[u_rob.ld_offer[p].op.seq] = cycle;
          if (!first_issue_of_seq.exists(u_rob.ld_offer[p].op.seq))
            first_issue_of_seq[u_rob.ld_offer[p].op.seq] = cycle;
        end
      end
      if (ld_cancel_valid[p]) begin
        automatic int seq = seq_of_rob(ld_cancel_rob_idx[p]);
        if (seq >= 0 && !first_l3_of_seq.exists(seq)) first_l3_of_seq[seq] = cycle;
      end
      if (ld_wb_valid[p]) begin
        automatic int seq = seq_of_rob(ld_wb[p].rob_idx);
        if (seq >= 0) begin
          latency_of_seq[seq] = int'(cycle - issue_cycle_of_lq[ld_wb[p].lq_idx]);
          pipe_of_seq[seq] = p;
          if (!first_l3_of_seq.exists(seq)) first_l3_of_seq[seq] = cycle;
        end
      end
    end
    if (burst_watch) watch_burst_passes();
  end

  // A child thread takes its seed from its parent, so the poll is started here and not by the test, whose
  // random draws would shift.
  if (count_polling && !count_poll_running) begin
    count_poll_running = 1;
    fork
      poll_count();
    join_none
  end
end

function automatic ref_op pinned_load(longint unsigned va, int bytes, int pipe, int delay);
  ref_op op = load(va, bytes, 0, delay, 0);
  load_pipe_of[op.seq] = pipe;
  return op;
endfunction

function automatic int latency_of(ref_op op);
  return latency_of_seq.exists(op.seq) ? latency_of_seq[op.seq] : -1;
endfunction

// Hit loads on the other pipe, on words of the same line in other banks than the target word,
// so that they never meet it on a RAM.
function automatic void busy_stream(int pipe, longint unsigned line_va, longint unsigned target_va,
                                    int count);
  int k = 0;
  for (int n = 0; k < count; n++) begin
    longint unsigned va = line_va + 8 * (n % WORDS_PER_LINE);
    if (va[4:3] == target_va[4:3]) continue;
    void'(pinned_load(va, 8, pipe, 0));
    k++;
  end
endfunction

// A fresh line brought in clean by a load, and its way
task automatic cached_line(input bit dirty, output longint unsigned va, output int way);
  va = fresh_line();
  own_line(va, dirty);
  find_way(line_pa(va), way);
endtask

// CORRECTABLE DATA ERRORS
// One word of a cached line gets one flipped bit, and a load of it is timed against the same
// load before the error. The other pipe is idle, carries a stream of hits, or loads a word with
// its own error in the same cycle.
typedef enum int {
  OTHER_IDLE,
  OTHER_BUSY,
  OTHER_SAME_ERROR
} other_pipe_e;

real worst_extra_cycles = 0;

task automatic ce_latency_case(string name, int pipe, other_pipe_e other, int word, int bit_index);
  longint unsigned va;
  longint unsigned other_va;
  longint unsigned pa;
  int way;
  ref_op clean_op;
  ref_op error_op;
  ref_op other_op;
  int clean;
  int with_error;
  log_state_t log;
  logic [WORD_CW_W-1:0] code;

  cached_line(0, va, way);
  pa = pa_of(va) + 8 * word;
  other_va = va + 8 * ((word + 1) % WORDS_PER_LINE);

  // Without the error
  if (other == OTHER_BUSY) busy_stream(1 - pipe, va, va + 8 * word, 8);
  clean_op = pinned_load(va + 8 * word, 8, pipe, 1);
  if (other == OTHER_BUSY) busy_stream(1 - pipe, va, va + 8 * word, 16);
  if (other == OTHER_SAME_ERROR) other_op = pinned_load(other_va, 8, 1 - pipe, 1);
  wait_idle(name);
  clean = latency_of(clean_op);

  // With the error
  clear_log();
  flip_word(pa, way, bit_index);
  if (other == OTHER_SAME_ERROR) flip_word(pa_of(other_va), way, (bit_index + 37) % WORD_CW_W);
  if (other == OTHER_BUSY) busy_stream(1 - pipe, va, va + 8 * word, 8);
  error_op = load(va + 8 * word, 8, 0, 1, 0);
  load_pipe_of[error_op.seq] = pipe;
  if (other == OTHER_BUSY) busy_stream(1 - pipe, va, va + 8 * word, 16);
  if (other == OTHER_SAME_ERROR) other_op = pinned_load(other_va, 8, 1 - pipe, 1);
  wait_idle(name);
  with_error = latency_of(error_op);

  check(clean == HIT_LATENCY, $sformatf(
        "%s: the load without an error took %0d cycles, expected %0d", name, clean, HIT_LATENCY));
  check(with_error >= 0 && with_error - clean <= ECC_EXTRA_LIMIT, $sformatf(
        "%s: the load with a correctable error took %0d cycles against %0d without, limit %0d extra",
        name,
        with_error,
        clean,
        ECC_EXTRA_LIMIT
        ));
  check(pipe_of_seq.exists(error_op.seq) && pipe_of_seq[error_op.seq] == pipe, $sformatf(
        "%s: the load wrote back on another pipe than it issued on", name));
  if (with_error - clean > worst_extra_cycles) worst_extra_cycles = with_error - clean;
  $display("PERF ecc_extra_cycles %0d (%s, pipe %0d, %0d cycles against %0d)", with_error - clean,
           name, pipe, with_error, clean);

  // One corrected event per load. With errors on both pipes in one cycle the record takes pipe 0.
  if (other == OTHER_SAME_ERROR) begin
    bit same_cycle = first_l3_of_seq.exists(
        error_op.seq
    ) && first_l3_of_seq.exists(
        other_op.seq
    ) && first_l3_of_seq[error_op.seq] == first_l3_of_seq[other_op.seq];
    bit mine_first = same_cycle ? pipe == 0 : first_l3_of_seq[error_op.seq] <
        first_l3_of_seq[other_op.seq];
    expect_counts(name, 2, 0, log);
    if (mine_first) expect_record(name, 0, log, ERR_SRC_LOAD, word_syndrome(bit_index), pa);
    else
      expect_record(name, 0, log, ERR_SRC_LOAD, word_syndrome((bit_index + 37) % WORD_CW_W), pa_of(
                    other_va));
    if (same_cycle) $display("case %s: both corrected events in one cycle", name);
  end else begin
    expect_counts(name, 1, 0, log);
    expect_record(name, 0, log, ERR_SRC_LOAD, word_syndrome(bit_index), pa);
  end

  // The scrub has written the corrected word back, so a second load logs nothing.
  read_word(pa, way, code);
  check(code == clean_code(read_l2(pa, 8)), $sformatf(
        "%s: the word at %h holds %h after the scrub, expected %h",
        name,
        pa,
        code,
        clean_code(
            read_l2(pa, 8)
        )
        ));
  void'(pinned_load(va + 8 * word, 8, pipe, 1));
  wait_idle(name);
  expect_counts({name, ", second load"}, (other == OTHER_SAME_ERROR) ? 2 : 1, 0, log);
endtask

// Every word position, on both pipes, with data and check bits, then loads that use only part of
// two words.
task automatic ce_word_positions();
  for (int word = 0; word < WORDS_PER_LINE; word++)
    ce_latency_case($sformatf("correctable error in word %0d", word), word % 2, OTHER_IDLE, word,
                    (word * 23 + 5) % WORD_CW_W);
  for (int word = 0; word < WORDS_PER_LINE - 1; word++) begin
    longint unsigned va;
    int way;
    log_state_t log;
    string name = $sformatf("load across words %0d and %0d", word, word + 1);
    cached_line(0, va, way);
    clear_log();
    flip_word(pa_of(va) + 8 * (word + 1), way, word * 9);
    void'(load(va + 8 * word, 4, 0, 1, 0));  // does not use the word in error
    wait_idle(name);
    expect_counts({name, ", first word only"}, 0, 0, log);
    void'(load(va + 8 * word + 4, 8, 0, 1, 0));
    wait_idle(name);
    expect_counts(name, 1, 0, log);
    expect_record(name, 0, log, ERR_SRC_LOAD, word_syndrome(word * 9), pa_of(va) + 8 * (word + 1));
  end
  for (int word = 0; word < WORDS_PER_LINE - 1; word += 3) ce_both_words_case(word, word % 2);
endtask

// A load that uses two words in error logs one event, and both words are scrubbed, so later loads of
// either word alone see no error.
task automatic ce_both_words_case(int word, int pipe);
  longint unsigned va;
  int way;
  log_state_t log;
  string name = $sformatf("errors in both words %0d and %0d, pipe %0d", word, word + 1, pipe);
  cached_line(0, va, way);
  clear_log();
  flip_word(pa_of(va) + 8 * word, way, 7 + word);
  flip_word(pa_of(va) + 8 * (word + 1), way, 50 + word);
  void'(pinned_load(va + 8 * word + 4, 8, pipe, 1));
  wait_idle(name);
  expect_counts(name, 1, 0, log);
  expect_record(name, 0, log, ERR_SRC_LOAD, word_syndrome(7 + word), pa_of(va) + 8 * word);
  void'(pinned_load(va + 8 * (word + 1), 8, 1 - pipe, 1));
  void'(pinned_load(va + 8 * word, 8, pipe, 1));
  wait_idle(name);
  expect_counts({name, ", both words read again"}, 1, 0, log);
endtask

task automatic ce_latency_cases();
  ce_latency_case("pipe 0, other pipe idle", 0, OTHER_IDLE, 2, 17);
  ce_latency_case("pipe 1, other pipe idle", 1, OTHER_IDLE, 5, 66);
  ce_latency_case("pipe 0, other pipe busy", 0, OTHER_BUSY, 3, 40);
  ce_latency_case("pipe 1, other pipe busy", 1, OTHER_BUSY, 6, 3);
  ce_latency_case("both pipes with errors", 0, OTHER_SAME_ERROR, 1, 60);
  ce_latency_case("both pipes with errors, pipe 1 timed", 1, OTHER_SAME_ERROR, 4, 70);
endtask

// STUCK BIT
// A bit that reads wrong on every read. Each load completes from the correction buffer and logs
// one corrected event.
task automatic stuck_bit_case();
  string name = "stuck bit";
  longint unsigned va;
  longint unsigned pa;
  int way;
  int bit_index = 29;
  logic [WORD_CW_W-1:0] code;
  log_state_t log;
  ref_op ops[$];
  cached_line(0, va, way);
  pa = pa_of(va) + 24;
  read_word(pa, way, code);
  clear_log();
  u_ram_access.stick_data(data_ram_of(pa), data_row_of(pa, way), TAG_ROW_W'(1) << bit_index,
                          ~TAG_ROW_W'(code));
  for (int n = 0; n < 6; n++) begin
    ops.push_back(pinned_load(va + 24, 8, n % 2, 1));
    wait_idle(name);
  end
  expect_counts(name, 6, 0, log);
  expect_record(name, 0, log, ERR_SRC_LOAD, word_syndrome(bit_index), pa);
  foreach (ops[i])
    check(latency_of(ops[i]) >= 0 && latency_of(ops[i]) - HIT_LATENCY <= ECC_EXTRA_LIMIT, $sformatf(
          "%s: load %0d took %0d cycles", name, i, latency_of(ops[i])));
  u_ram_access.release_data(data_ram_of(pa));
  void'(load(va + 24, 8, 0, 1, 0));
  wait_idle(name);
  expect_counts({name, " released"}, 6, 0, log);
endtask

// UNCORRECTABLE DATA ERRORS
// A load of a word with two flipped bits traps with a hardware error. With the log kept from the
// case before, the count grows, the held record stays, and the pending bit is set again.
task automatic ue_data_case(input int word, input int first, input int second, input bit keep_log,
                            input ue_record_t held, output ue_record_t record);
  string name = $sformatf(
      "uncorrectable error in word %0d%s", word, keep_log ? ", record held" : ""
  );
  longint unsigned va;
  longint unsigned pa;
  int way;
  log_state_t log;
  cached_line(0, va, way);
  pa = pa_of(va) + 8 * word;
  record = '{word_syndrome(first, second), pa};
  if (keep_log) write_register(name, "STATUS", REG_STATUS, STATUS_IRQ);
  else clear_log();
  flip_word(pa, way, first, second);
  ue_lines[line_pa(va)] = 0;
  watching_loads = 1;
  watched_fault_seen = 0;
  void'(load(va + 8 * word, 8, 0, 1, 0));
  wait_idle(name);
  watching_loads = 0;
  check(watched_fault_seen && watched_fault.cause == CAUSE_HW_ERROR, $sformatf(
        "%s: no hardware error at the head", name));
  expect_counts(name, 0, keep_log ? 2 : 1, log);
  if (keep_log) expect_record(name, 1, log, ERR_SRC_LOAD, held.syndrome, held.paddr);
  else expect_record(name, 1, log, ERR_SRC_LOAD, word_syndrome(first, second), pa);
  check((log.status & STATUS_IRQ) != 0 && err_irq, $sformatf(
        "%s: STATUS %h and interrupt %b, expected the pending bit and the interrupt",
        name,
        log.status,
        err_irq
        ));
endtask

// Bytes taken from the SQ or the CSB hide the cache bytes under them. The line is shared, so the
// store waits for its upgrade while the load forwards, and the grant then replaces the bad word.
// The load issues a set number of cycles after the store's address issue, on each pipe. Early
// enough, it reads the bad word before the address is written and must then be named by an
// ordering replay and refetched. The ROB answers that replay late, after the head fault report, so
// a trap taken on the named load shows up too.
task automatic forward_hides_case();
  bit hold;
  int delay_min;
  int delay_max;
  int replayed  [LD_PIPES];
  int forwarded [LD_PIPES];
  hold = hold_loads_for_stores;
  delay_min = ordrep_delay_min;
  delay_max = ordrep_delay_max;
  hold_loads_for_stores = 1;
  ordrep_delay_min = 6;
  ordrep_delay_max = 6;
  for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
    replayed[pipe]  = 0;
    forwarded[pipe] = 0;
    for (int gap = 0; gap <= 6; gap++) begin
      bit exact = 0;
      // Other traffic of the pipes can move the load's issue by a cycle, so a round that misses its
      // gap is run again. Every round is checked in full.
      for (int attempt = 0; attempt < 4 && !exact; attempt++) begin
        string name = $sformatf(
            "load covered by a store over an uncorrectable word, pipe %0d, gap %0d", pipe, gap
        );
        longint unsigned va;
        longint unsigned line;
        int way;
        log_state_t log;
        longint unsigned ordreps_before;
        ref_op store_op;
        ref_op load_op;
        va = fresh_line();
        line = line_pa(va);
        other_sharer[line] = 1;
        own_line(va, 0);
        find_way(line, way);
        clear_log();
        flip_word(pa_of(va) + 16, way, 33, 34);
        ordreps_before = u_rob.ordreps;
        store_op = store(va + 18, 2, 64'h5a5a, 0, 0);
        load_op = load(va + 18, 2, 0, 1, 0);
        load_pipe_of[load_op.seq] = pipe;
        load_gap_of[load_op.seq] = gap;
        void'(fence(4'b0011, 4'b0011));
        wait_idle(name);
        // The head fault report of a named load may come before the replay's flush, and only a trap
        // taken on it is wrong.
        check(!u_rob.trap_cause.exists(load_op.seq), $sformatf("%s: the load trapped", name));
        check(write_acquires_of(line) == 1, $sformatf(
              "%s: the store acquired the line for writing %0d times, expected once",
              name,
              write_acquires_of(
                  line
              )
              ));
        exact = sta_cycle_of_seq.exists(store_op.seq) && first_issue_of_seq.exists(load_op.seq) &&
            first_issue_of_seq[load_op.seq] == sta_cycle_of_seq[store_op.seq] + gap;
        if (u_rob.ordreps != ordreps_before) begin
          replayed[pipe]++;
          expect_counts(name, 0, 1, log);
        end else begin
          forwarded[pipe]++;
          expect_counts(name, 0, 0, log);
        end
        $display("case %s: issue %0d cycles after the store address, %s", name,
                 first_issue_of_seq[load_op.seq] - sta_cycle_of_seq[store_op.seq],
                 u_rob.ordreps != ordreps_before ? "named by an ordering replay" : "forwarded");
      end
      check(exact, $sformatf(
            "load covered by a store over an uncorrectable word, pipe %0d, gap %0d: no round issued the load exactly at the gap",
            pipe,
            gap
            ));
    end
    // The sweep must reach both sides of the window on each pipe.
    check(replayed[pipe] > 0 && forwarded[pipe] > 0, $sformatf(
          "store over an uncorrectable word, pipe %0d: %0d loads replayed and %0d forwarded, expected both",
          pipe,
          replayed[pipe],
          forwarded[pipe]
          ));
  end
  hold_loads_for_stores = hold;
  ordrep_delay_min = delay_min;
  ordrep_delay_max = delay_max;
endtask

// Errors on both pipes in one cycle: an uncorrectable one on pipe 0 and a correctable one on
// pipe 1 each take their own record and count.
task automatic mixed_same_cycle_case();
  string name = "uncorrectable on pipe 0, correctable on pipe 1";
  longint unsigned va;
  int way;
  log_state_t log;
  cached_line(0, va, way);
  clear_log();
  flip_word(pa_of(va), way, 3, 50);
  flip_word(pa_of(va) + 8, way, 70);
  ue_lines[line_pa(va)] = 0;
  // The correctable load is older, so the trap does not send it again.
  void'(pinned_load(va + 8, 8, 1, 1));
  void'(pinned_load(va, 8, 0, 1));
  wait_idle(name);
  expect_counts(name, 1, 1, log);
  expect_record(name, 1, log, ERR_SRC_LOAD, word_syndrome(3, 50), pa_of(va));
  expect_record(name, 0, log, ERR_SRC_LOAD, word_syndrome(70), pa_of(va) + 8);
endtask

// FLUSH AT THE REPLAY
// The load with a correctable error is flushed one cycle later each round, counted from its issue,
// so one round kills it in the cycle in which its second pass takes the pipe. The ROB model
// dispatches it again, and once its first pass has logged the error, the new pass must find the
// word scrubbed.
task automatic flush_at_replay_cases();
  int hits = 0;
  for (int offset = 0; offset < 7; offset++) begin
    string name = $sformatf("flush %0d cycles after the issue", offset);
    longint unsigned va;
    int way;
    ref_op op;
    log_state_t log;
    longint unsigned flushes = u_rob.flushes;
    longint unsigned cancel_cycle;
    longint unsigned applied;
    longint unsigned first_issue;
    bit hit = 0;
    cached_line(0, va, way);
    clear_log();
    flip_word(pa_of(va) + 32, way, 11);
    op = pinned_load(va + 32, 8, 0, 6);
    fork
      begin
        while (!issue_cycle_of_seq.exists(op.seq)) @(posedge clk);
        first_issue = issue_cycle_of_seq[op.seq];
        repeat (offset) @(posedge clk);
        flush_request_seq = op.seq;
        flush_request = 1;
      end
      wait_idle(name);
    join
    // A late flush can find the load committed already, which leaves nothing to test.
    if (flush_request) begin
      flush_request = 0;
      $display("case %s: the load committed before the flush", name);
      continue;
    end
    check(u_rob.flushes > flushes, $sformatf("%s: the flush was not sent", name));
    applied = last_flush_cycle + 1;
    cancel_cycle = first_l3_of_seq.exists(op.seq) ? first_l3_of_seq[op.seq] : 0;
    for (int i = 0; i < replay_cycles[0].size(); i++) hit |= replay_cycles[0][i] == applied;
    hits += hit;
    $display("case %s: issue %0d, first cancel %0d, flush in effect %0d%s", name, first_issue,
             cancel_cycle, applied, hit ? ", in the replay cycle" : "");
    // The event of the first pass stays unless the flush came in the cycle of its cancel or earlier.
    if (cancel_cycle != 0 && last_flush_cycle > cancel_cycle) expect_counts(name, 1, 0, log);
    issue_cycle_of_seq.delete(op.seq);
  end
  check(hits > 0, "flush at the replay: no flush took effect in the cycle of a replay");
endtask

// TAGS
// A tag error in the copy of the load's pipe replays the load and repairs the row from the other
// copies. Each copy must be clean afterwards, and one event is logged per repair.
task automatic tag_case(string name, int pipe, bit [TAG_COPIES-1:0] bad_copies, int first,
                        int second = -1, bit dirty = 0);
  longint unsigned va;
  longint unsigned line;
  int way;
  logic [TAG_ROW_W-1:0] original[TAG_COPIES];
  logic [TAG_ROW_W-1:0] after;
  log_state_t log;
  bit lost = &bad_copies && second >= 0;
  int acquires;
  longint unsigned kept_va;
  longint unsigned missed_va;
  cached_line(dirty, va, way);
  line = line_pa(va);
  kept_va = fresh_in_set(set_of(line));
  own_line(kept_va, 0);
  for (int c = 0; c < TAG_COPIES; c++) read_tag_row(c, line, original[c]);
  clear_log();
  for (int c = 0; c < TAG_COPIES; c++) if (bad_copies[c]) flip_tag(c, line, way, first, second);
  acquires = acquires_of(line);
  if (lost) begin
    // The L2 accepts that this port lost the line. A dirty line is gone, and every miss of its set
    // stores uncorrectable data until the next LSU reset.
    dir.delete(line);
    ue_lines[line] = dirty;
  end
  watching_loads = 1;
  watched_fault_seen = 0;
  void'(pinned_load(va + 16, 8, pipe, 1));
  wait_idle(name);
  watching_loads = 0;

  if (!lost) begin
    check(acquires_of(line) == acquires, $sformatf("%s: the line was fetched again", name));
    // Ways in I hold RAM contents that were never written, so only the way under test is compared.
    for (int c = 0; c < TAG_COPIES; c++) begin
      read_tag_row(c, line, after);
      check(after[TAG_CW_W*way+:TAG_CW_W] === original[c][TAG_CW_W*way+:TAG_CW_W], $sformatf(
            "%s: way %0d in copy %0d is not repaired", name, way, c));
    end
    expect_counts(name, 1, 0, log);
    if (first >= TAG_W)
      expect_record(name, 0, log, ERR_SRC_TAG, 8'(tag_check_syndrome(first, second)), line << 6);
  end else begin
    // A dirty line's later pass also reads the uncorrectable fill of the lost set, a load event.
    expect_counts(name, 0, dirty ? 2 : 1, log);
    if (first >= TAG_W)
      expect_record(name, 1, log, ERR_SRC_TAG, 8'(tag_check_syndrome(first, second)),
                    longint'(set_of(line)) << 6);
    if (dirty) begin
      check(watched_fault_seen && watched_fault.cause == CAUSE_HW_ERROR, $sformatf(
            "%s: the lost dirty line did not trap", name));
      // A line of the set that stayed in the cache is unaffected, and a miss into the set traps.
      missed_va = fresh_in_set(set_of(line));
      ue_lines[line_pa(missed_va)] = 0;
      watching_loads = 1;
      watched_fault_seen = 0;
      void'(load(kept_va + 8, 8, 0, 1, 0));
      wait_idle(name);
      check(!watched_fault_seen, $sformatf("%s: a line that stayed in the set trapped", name));
      void'(load(missed_va, 8, 0, 1, 0));
      wait_idle(name);
      watching_loads = 0;
      check(watched_fault_seen && watched_fault.cause == CAUSE_HW_ERROR, $sformatf(
            "%s: a miss into the lost set did not trap", name));
    end else
      check(acquires_of(line) == acquires + 1 && !watched_fault_seen, $sformatf(
            "%s: the lost clean line was not fetched again without a fault", name));
  end
endtask

task automatic tag_cases();
  // One bit in each copy, check bits and tag bits
  tag_case("tag check bit in the pipe 0 copy", 0, 3'b001, TAG_W + 2);
  tag_case("tag check bit in the pipe 1 copy", 1, 3'b010, TAG_W + 5);
  tag_case("tag bit in the pipe 0 copy", 0, 3'b001, 13);
  tag_case("tag bit in the pipe 1 copy", 1, 3'b010, 40);
  control_copy_case();
  control_copy_ue_case(0);
  control_copy_ue_case(1);
  // Two bits in one, two and three copies
  tag_case("two tag bits in the pipe 0 copy", 0, 3'b001, TAG_W + 1, TAG_W + 6);
  tag_case("two tag bits in the pipe 1 copy", 1, 3'b010, TAG_W, TAG_W + 3);
  tag_case("two tag bits in the pipe copies", 0, 3'b011, TAG_W + 1, TAG_W + 4);
  tag_case("two tag bits in the pipe 1 and control copies", 1, 3'b110, TAG_W + 2, TAG_W + 6);
  tag_case("two tag bits in all copies, clean line", 0, 3'b111, TAG_W + 1, TAG_W + 5);
  tag_case("two tag bits in all copies, dirty line", 1, 3'b111, TAG_W + 3, TAG_W + 4, 1);
  // The lost set stores every fill as uncorrectable until an LSU reset.
  pulse_lsu_reset(4);
  wait_link_up();
  dirty_line_wrong_path_case();
endtask

// A tag error in the control copy is corrected by the drain's tag check, which must hit. A later
// repair started by pipe 0 reports the syndrome of the pipe 0 copy, the first in order.
task automatic control_copy_case();
  string name = "tag check bit in the control copy";
  longint unsigned va;
  longint unsigned line;
  int way;
  int acquires;
  logic [TAG_ROW_W-1:0] original;
  logic [TAG_ROW_W-1:0] after;
  log_state_t log;
  cached_line(0, va, way);
  line = line_pa(va);
  read_tag_row(CONTROL_COPY, line, original);
  clear_log();
  flip_tag(CONTROL_COPY, line, way, TAG_W + 6);
  acquires = acquires_of(line);
  void'(store(va + 2, 2, 16'h1234, 1, 0));
  void'(fence(4'b0011, 4'b0011));
  wait_idle(name);
  check(acquires_of(line) == acquires, $sformatf("%s: the drain missed", name));
  flip_tag(0, line, way, TAG_W + 1);
  void'(pinned_load(va + 8, 8, 0, 1));
  wait_idle(name);
  read_tag_row(CONTROL_COPY, line, after);
  check(after[TAG_CW_W*way+:TAG_CW_W] === original[TAG_CW_W*way+:TAG_CW_W], $sformatf(
        "%s: the control copy is not repaired", name));
  expect_counts(name, 1, 0, log);
  expect_record(name, 0, log, ERR_SRC_TAG, 8'(tag_check_syndrome(TAG_W + 1)), line << 6);
endtask

// An uncorrectable way in the control copy alone. The drain check or the probe of that line must
// wait for the repair, and then find the line: the drain without an ACQ_M, the probe with its data.
task automatic control_copy_ue_case(bit by_probe);
  string name = by_probe ? "two tag bits in the control copy, probe" :
      "two tag bits in the control copy, drain check";
  longint unsigned va;
  longint unsigned line;
  int way;
  int acquires;
  log_state_t log;
  cached_line(1, va, way);
  line = line_pa(va);
  clear_log();
  flip_tag(CONTROL_COPY, line, way, TAG_W + 1, TAG_W + 3);
  acquires = write_acquires_of(line);
  if (by_probe) begin
    link_beat_seen.delete(line);
    probe_line(line, PRB_TO_I);
    check(link_beat_seen.exists(line) && link_beat_seen[line][0] && link_beat_seen[line][1],
          $sformatf("%s: the probe answer carried no data", name));
  end else begin
    void'(store(va + 12, 2, 64'h7e57, 1, 0));
    void'(fence(4'b0011, 4'b0011));
    wait_idle(name);
    check(write_acquires_of(line) == acquires, $sformatf(
          "%s: the drain acquired the line again", name));
  end
  expect_counts(name, 1, 0, log);
  expect_record(name, 0, log, ERR_SRC_TAG, 8'(tag_check_syndrome(TAG_W + 1, TAG_W + 3)), line << 6);
endtask

// R2-4: a dirty line with an uncorrectable tag in one copy, and a load of another line of the set
// on that copy's pipe that is flushed as a wrong path would be. The line must keep its data.
task automatic dirty_line_wrong_path_case();
  string name = "dirty line, tag error, flushed load of its set";
  longint unsigned va;
  longint unsigned line;
  longint unsigned other_va;
  int way;
  int acquires;
  ref_op op;
  log_state_t log;
  cached_line(1, va, way);
  line = line_pa(va);
  other_va = fresh_in_set(set_of(line));
  own_line(other_va, 0);
  clear_log();
  flip_tag(1, line, way, TAG_W + 2, TAG_W + 5);
  acquires = acquires_of(line);
  op = pinned_load(other_va + 8, 8, 1, 1);
  fork
    begin
      while (!issue_cycle_of_seq.exists(op.seq)) @(posedge clk);
      flush_request_seq = op.seq;
      flush_request = 1;
    end
    wait_idle(name);
  join
  void'(pinned_load(va, 8, 1, 1));
  void'(pinned_load(va, 8, 0, 1));
  wait_idle(name);
  check(acquires_of(line) == acquires, $sformatf("%s: the dirty line was fetched again", name));
  expect_counts(name, 1, 0, log);
endtask

// DRAIN, PROBE AND EVICTION READS
always @(negedge clk) begin
  if (rst_n && pack_valid && pack_ready && pack.op == PACK_DATA) begin
    link_beat_corrupt[longint'(pack.line)][pack.beat] = pack.corrupt;
    link_beat_seen[longint'(pack.line)][pack.beat] = 1;
  end
  if (rst_n && rel_valid && rel_ready && rel.op == REL_DATA) begin
    link_beat_corrupt[longint'(rel.line)][rel.beat] = rel.corrupt;
    link_beat_seen[longint'(rel.line)][rel.beat] = 1;
  end
end

// A partial store over a word with one or two flipped bits. A correctable word is corrected under
// the merge. An uncorrectable one stays so, and a load of the new bytes traps.
// An AMO or LR that reads a correctable word returns the corrected value and logs one corrected event of
// source 1 for the word.
task automatic atomic_read_case(bit lr_op);
  string name = lr_op ? "LR of a correctable word" : "AMO of a correctable word";
  longint unsigned va;
  longint unsigned pa;
  int way;
  log_state_t log;
  cached_line(1, va, way);
  pa = pa_of(va) + 16;
  clear_log();
  flip_word(pa, way, 30 + lr_op);
  if (lr_op) void'(lr(va + 16, 8));
  else void'(amo(AMO_ADD, va + 16, 8, 5));
  wait_idle(name);
  expect_counts(name, 1, 0, log);
  expect_record(name, 0, log, ERR_SRC_DRAIN, word_syndrome(30 + lr_op), pa);
endtask

task automatic drain_case(bit uncorrectable);
  string name = uncorrectable ? "partial store over an uncorrectable word" :
      "partial store over a correctable word";
  longint unsigned va;
  longint unsigned pa;
  int way;
  int second = uncorrectable ? 44 : -1;
  log_state_t log;
  logic [WORD_CW_W-1:0] code;
  cached_line(1, va, way);
  pa = pa_of(va) + 40;
  clear_log();
  flip_word(pa, way, 9, second);
  void'(store(va + 42, 2, 16'hbeef, 1, 0));
  void'(fence(4'b0011, 4'b0011));
  wait_idle(name);
  expect_counts(name, uncorrectable ? 0 : 1, uncorrectable ? 1 : 0, log);
  expect_record(name, uncorrectable, log, ERR_SRC_DRAIN, word_syndrome(9, second), pa);
  if (!uncorrectable) begin
    logic [63:0] merged;
    for (int b = 0; b < 8; b++) merged[8*b+:8] = ref_memory.read(pa + b);
    read_word(pa, way, code);
    check(code == clean_code(merged), $sformatf(
          "%s: the word holds %h, expected %h", name, code, clean_code(merged)));
  end else begin
    ue_lines[line_pa(va)] = 0;
    watching_loads = 1;
    watched_fault_seen = 0;
    void'(load(va + 42, 2, 0, 1, 0));
    wait_idle(name);
    watching_loads = 0;
    check(watched_fault_seen && watched_fault.cause == CAUSE_HW_ERROR, $sformatf(
          "%s: a load of the new bytes did not trap", name));
  end

  // A whole-word store reads nothing and leaves a clean word.
  clear_log();
  flip_word(pa - 8, way, 20, 21);
  void'(store(va + 32, 8, 64'h0123_4567_89ab_cdef, 1, 0));
  void'(fence(4'b0011, 4'b0011));
  wait_idle(name);
  void'(load(va + 32, 8, 0, 1, 0));
  wait_idle(name);
  expect_counts({name, ", whole word"}, 0, 0, log);
endtask

// A dirty line with errors leaves by a probe or an eviction. Correctable words arrive corrected,
// and a beat with an uncorrectable word arrives corrupt while the other beat does not.
task automatic line_read_case(bit eviction, bit uncorrectable);
  string name = $sformatf(
      "%s with %s word",
      eviction ? "eviction" : "probe",
      uncorrectable ? "an uncorrectable" : "a correctable"
  );
  longint unsigned va;
  longint unsigned line;
  longint unsigned pa;
  int way;
  int word = eviction ? 6 : 1;
  int second = uncorrectable ? 2 : -1;
  log_state_t log;
  va = fresh_in_set(eviction ? 40 : 41);
  own_line(va, 1);
  line = line_pa(va);
  find_way(line, way);
  pa = (line << 6) + 8 * word;
  clear_log();
  flip_word(pa, way, 67, second);
  link_beat_seen.delete(line);
  if (eviction) begin
    for (int n = 0; n < 12; n++) void'(load(fresh_in_set(set_of(line)), 8, 0, 0, 0));
    wait_idle(name);
  end else probe_line(line, PRB_TO_I);
  repeat (ECC_SETTLE) @(posedge clk);
  check(link_beat_seen.exists(line) && link_beat_seen[line][0] && link_beat_seen[line][1],
        $sformatf("%s: the line did not leave with data", name));
  if (link_beat_seen.exists(line)) begin
    check(link_beat_corrupt[line][word/4] == uncorrectable && !link_beat_corrupt[line][1-word/4],
          $sformatf(
          "%s: corrupt flags %b %b", name, link_beat_corrupt[line][0], link_beat_corrupt[line][1]));
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      if (uncorrectable && w / 4 == word / 4) continue;
      for (int b = 0; b < 8; b++)
      check(l2_mem.read((line << 6) + 8 * w + b) == ref_memory.read((line << 6) + 8 * w + b),
            $sformatf("%s: byte %0d of word %0d differs in the L2", name, b, w));
    end
  end
  expect_counts(name, uncorrectable ? 0 : 1, uncorrectable ? 1 : 0, log);
  expect_record(name, uncorrectable, log, ERR_SRC_PROBE_EVICT, word_syndrome(67, second), pa);
endtask

// Two correctable words in one half and one in the other: one event per half, and the record takes
// the lowest word of the first half.
task automatic line_read_halves_case();
  string name = "probe with errors in both halves";
  longint unsigned va;
  longint unsigned line;
  int way;
  log_state_t log;
  va = fresh_in_set(42);
  own_line(va, 1);
  line = line_pa(va);
  find_way(line, way);
  clear_log();
  flip_word((line << 6) + 24, way, 30);
  flip_word((line << 6) + 8, way, 31);
  flip_word((line << 6) + 48, way, 32);
  probe_line(line, PRB_TO_I);
  expect_counts(name, 2, 0, log);
  expect_record(name, 0, log, ERR_SRC_PROBE_EVICT, word_syndrome(31), (line << 6) + 8);
endtask

// TEST
// +ecc_only=GROUP runs one group of cases, for diagnosis.
function automatic bit ecc_group(string group);
  string only;
  if (!$value$plusargs("ecc_only=%s", only)) return 1;
  return only == group;
endfunction

task automatic test_ecc();
  // verilator no_inline_task
  ue_record_t first_ue;
  ue_record_t next_ue;
  map_sv39();
  commit_width_pct = 100;
  issue_gap_pct = 0;
  u_apb.irq_allowed = 1;
  if (ecc_group("words")) begin
    $display("case data word positions");
    ce_word_positions();
  end
  if (ecc_group("latency")) begin
    $display("case correction latency");
    ce_latency_cases();
  end
  if (ecc_group("stuck")) begin
    $display("case stuck bit");
    stuck_bit_case();
  end
  if (ecc_group("uncorrectable")) begin
    $display("case uncorrectable data");
    ue_data_case(0, 5, 6, 0, '{8'h0, 0}, first_ue);
    ue_data_case(7, 63, 71, 1, first_ue, next_ue);
    forward_hides_case();
    mixed_same_cycle_case();
  end
  if (ecc_group("flush")) begin
    $display("case flush at the replay");
    flush_at_replay_cases();
  end
  if (ecc_group("tags")) begin
    $display("case tags");
    tag_cases();
  end
  if (ecc_group("drain")) begin
    $display("case drain reads");
    drain_case(0);
    drain_case(1);
    atomic_read_case(0);
    atomic_read_case(1);
  end
  if (ecc_group("lines")) begin
    $display("case probe and eviction reads");
    line_read_case(0, 0);
    line_read_case(0, 1);
    line_read_case(1, 0);
    line_read_case(1, 1);
    line_read_halves_case();
  end
  $display("PERF ecc_extra_cycles_worst %0d limit %0d", int'(worst_extra_cycles), ECC_EXTRA_LIMIT);
  drain_and_compare();
endtask

// CORRECTABLE ERRORS AND BACK-TO-BACK LOADS ON ONE PIPE
// A burst of hit loads on one pipe, issued in consecutive cycles, reads one or two words with a single-bit error
// beside clean words of the same line. Every load with a pass that read a word in error must complete within the
// extra cycles of the specification, and each such pass logs one corrected event. A pass that reads a word in
// error shows at the ports as a writeback voided by a late cancel, or as a cancel whose event arrives in the log.
typedef enum int {
  BURST_FLIP,  // one flipped word
  BURST_STUCK,  // one stuck word
  BURST_FLIP_TWO,  // two flipped words
  BURST_STUCK_TWO  // two stuck words in different RAMs
} burst_kind_e;

// Passes of the burst pipe, and their late cancels
function automatic void watch_burst_passes();
  if (ld_late_cancel_valid[burst_pipe]) begin
    int seq = seq_of_rob(ld_late_cancel_rob_idx[burst_pipe]);
    foreach (burst_passes[i])
    if (burst_passes[i].writeback && burst_passes[i].cycle + 1 == cycle && burst_passes[i].seq == seq)
      burst_passes[i].voided = 1;
  end
  if (ld_wb_valid[burst_pipe])
    burst_passes.push_back('{cycle, seq_of_rob(ld_wb[burst_pipe].rob_idx), -1, 1, 0, 0});
  if (ld_cancel_valid[burst_pipe])
    burst_passes.push_back('{cycle, seq_of_rob(ld_cancel_rob_idx[burst_pipe]), -1, 0, 0, 0});
endfunction

// CE_COUNT is read every second cycle while a burst runs, so each rise of the count falls in a window of two
// pass cycles. A transfer starts between edges, and its access phase is the next cycle.
task automatic poll_count();
  logic [31:0] value;
  logic error;
  longint unsigned access;
  while (count_polling) begin
    access = cycle + 1;
    u_apb.transfer(0, REG_CE_COUNT, '0, 3'b001, value, error);
    check(!error, "CE_COUNT read while a burst runs gave an error response");
    count_samples.push_back('{access, int'(value)});
    @(negedge clk);
  end
  count_poll_running = 0;
endtask

// Each kind is assigned as a string, because Verilator pads the shorter literal of a conditional with spaces.
function automatic string pass_kind(burst_pass_t pass);
  string kind = "writeback";
  if (!pass.writeback) kind = "cancel";
  else if (pass.voided) kind = "voided writeback";
  return kind;
endfunction

function automatic string pass_in_list(burst_pass_t pass);
  string text = $sformatf("%0d %s", pass.cycle, pass_kind(pass));
  if (pass.in_error) text = {text, " in error"};
  return text;
endfunction

function automatic string pass_text(burst_pass_t pass);
  return $sformatf("%s of load %0d in cycle %0d", pass_kind(pass), pass.load, pass.cycle);
endfunction

// Marks the passes that read a word in error and checks that CE_COUNT rose by one for each. A voided writeback
// has read one. A cancel of a load of a word in error may have read one too, which only the count shows, so the
// rise left in a window after its voided writebacks goes to its cancels when it equals their number.
function automatic void mark_error_passes(string name, const ref bit error_load[$]);
  int unexplained = 0;
  if (count_samples.size() < 2) begin
    fail($sformatf("%s: only %0d CE_COUNT reads while the burst ran", name, count_samples.size()));
    return;
  end
  check(count_samples[0].count == 0, $sformatf(
        "%s: CE_COUNT %0d before the first load", name, count_samples[0].count));
  foreach (burst_passes[i]) begin
    longint unsigned due = burst_passes[i].cycle + PASS_TO_COUNT;
    if (burst_passes[i].load < 0) continue;
    check(due > count_samples[0].access && due <= count_samples[$].access, $sformatf(
          "%s: the %s fell outside the CE_COUNT reads", name, pass_text(burst_passes[i])));
    if (burst_passes[i].voided) begin
      burst_passes[i].in_error = 1;
      check(error_load[burst_passes[i].load], $sformatf(
            "%s: late cancel of load %0d, which reads a clean word", name, burst_passes[i].load));
    end
  end
  for (int s = 1; s < count_samples.size(); s++) begin
    int rise = count_samples[s].count - count_samples[s-1].count;
    int voided = 0;
    int cancels[$];
    string seen = "";
    foreach (burst_passes[i]) begin
      longint unsigned due = burst_passes[i].cycle + PASS_TO_COUNT;
      if (burst_passes[i].load < 0) continue;
      if (due <= count_samples[s-1].access || due > count_samples[s].access) continue;
      if (seen != "") seen = {seen, ", "};
      seen = {seen, pass_text(burst_passes[i])};
      if (burst_passes[i].voided) voided++;
      else if (!burst_passes[i].writeback && error_load[burst_passes[i].load]) cancels.push_back(i);
    end
    if (rise < voided || rise > voided + cancels.size()) begin
      fail($sformatf(
           "%s: CE_COUNT rose by %0d between cycles %0d and %0d, expected %0d%s for the passes due there (%s)",
           name,
           rise,
           count_samples[s-1].access,
           count_samples[s].access,
           voided,
           cancels.size() > 0 ? $sformatf(
               " to %0d", voided + cancels.size()
           ) : "",
           seen == "" ? "none" : seen
           ));
    end else if (rise == voided + cancels.size()) begin
      foreach (cancels[c]) burst_passes[cancels[c]].in_error = 1;
    end else if (rise > voided) begin
      unexplained += rise - voided;
      $display("%s: %0d events between cycles %0d and %0d left to the cancels of %s", name,
               rise - voided, count_samples[s-1].access, count_samples[s].access, seen);
    end
  end
  check(unexplained == 0, $sformatf(
        "%s: %0d corrected events could not be told to a cancelled pass", name, unexplained));
endfunction

task automatic ecc_burst_round(string name, int pipe, burst_kind_e kind, output int worst);
  longint unsigned va;
  int way;
  int words[3];
  int error_words[$];
  int order[$];
  ref_op ops[$];
  int load_of_seq[int];
  bit error_load[$];
  int error_passes = 0;
  bit stuck = kind inside {BURST_STUCK, BURST_STUCK_TWO};
  log_state_t log;
  worst = 0;

  cached_line(0, va, way);
  words[0] = urange(0, WORDS_PER_LINE - 1);
  words[1] = (words[0] + 1 + urange(0, 2)) % WORDS_PER_LINE;  // another bank
  words[2] = (words[0] + 4) % WORDS_PER_LINE;  // same bank, other row
  error_words.push_back(words[0]);
  if (kind inside {BURST_FLIP_TWO, BURST_STUCK_TWO}) error_words.push_back(words[1]);
  case (kind)
    BURST_FLIP: order = '{0, 0, 1, 0, 2, 1, 0};
    BURST_STUCK: order = '{0, 0, 1, 0, 2, 0, 2};
    default: order = '{0, 1, 0, 1, 2, 0, 1};
  endcase

  clear_log();
  foreach (error_words[i]) begin
    longint unsigned pa = pa_of(va) + 8 * error_words[i];
    int bit_index = urange(0, WORD_CW_W - 1);
    if (stuck) begin
      logic [WORD_CW_W-1:0] code;
      read_word(pa, way, code);
      u_ram_access.stick_data(data_ram_of(pa), data_row_of(pa, way), TAG_ROW_W'(1) << bit_index,
                              ~TAG_ROW_W'(code));
    end else flip_word(pa, way, bit_index);
  end

  // Burst under watch
  burst_passes.delete();
  count_samples.delete();
  burst_pipe = pipe;
  burst_watch = 1;
  count_polling = 1;
  foreach (order[k]) begin
    ref_op op = pinned_load(va + 8 * words[order[k]], 8, pipe, 1);
    op.gap = 0;
    ops.push_back(op);
    load_of_seq[op.seq] = k;
    error_load.push_back(0);
    foreach (error_words[i]) if (words[order[k]] == error_words[i]) error_load[k] = 1;
  end
  wait_idle(name);

  // The poll stops three edges before the log is read, by which time its last transfer has ended.
  repeat (ECC_SETTLE - 3) @(posedge clk);
  count_polling = 0;
  burst_watch   = 0;
  repeat (3) @(posedge clk);
  wait (!count_poll_running);
  read_log(log);
  check(log.ue_count == 0, $sformatf("%s: %0d uncorrected events", name, log.ue_count));
  if (count_samples.size() > 0)
    check(int'(log.ce_count) == count_samples[$].count, $sformatf(
          "%s: CE_COUNT %0d after the burst, %0d at the last read while it ran",
          name,
          log.ce_count,
          count_samples[$].count
          ));

  // One corrected event for each pass that read a word in error
  foreach (burst_passes[i]) begin
    if (load_of_seq.exists(burst_passes[i].seq))
      burst_passes[i].load = load_of_seq[burst_passes[i].seq];
    else fail($sformatf("%s: the %s is not of the burst", name, pass_text(burst_passes[i])));
  end
  mark_error_passes(name, error_load);
  foreach (burst_passes[i]) error_passes += burst_passes[i].in_error;
  check(int'(log.ce_count) == error_passes, $sformatf(
        "%s: CE_COUNT %0d, expected %0d, one for each pass that read a word in error",
        name,
        log.ce_count,
        error_passes
        ));

  // Every word in error is read from the array at least once.
  foreach (error_words[i]) begin
    bit read = 0;
    foreach (burst_passes[n])
    if (burst_passes[n].in_error && words[order[burst_passes[n].load]] == error_words[i]) read = 1;
    check(read, $sformatf("%s: no pass read word %0d in error", name, error_words[i]));
  end

  // Every load with a pass that read a word in error is bounded.
  foreach (ops[k]) begin
    int latency = latency_of(ops[k]);
    bit read_in_error = 0;
    string passes = "";
    foreach (burst_passes[n]) begin
      if (burst_passes[n].load != k) continue;
      read_in_error |= burst_passes[n].in_error;
      if (passes != "") passes = {passes, ", "};
      passes = {passes, pass_in_list(burst_passes[n])};
    end
    check(u_rob.load_values.exists(ops[k].seq), $sformatf("%s: load %0d did not commit", name, k));
    check(pipe_of_seq.exists(ops[k].seq) && pipe_of_seq[ops[k].seq] == pipe, $sformatf(
          "%s: load %0d wrote back on another pipe than it issued on", name, k));
    $display("%s: load %0d of word %0d issued at %0d, %0d cycles, passes %s", name, k,
             words[order[k]], first_issue_of_seq[ops[k].seq], latency, passes);
    if (!read_in_error) continue;
    if (latency > worst) worst = latency;
    check(latency >= 0 && latency - HIT_LATENCY <= ECC_EXTRA_LIMIT, $sformatf(
          "%s: load %0d of word %0d, issued in cycle %0d, read a word in error and took %0d cycles to its final writeback, limit %0d",
          name,
          k,
          words[order[k]],
          first_issue_of_seq[ops[k].seq],
          latency,
          HIT_LATENCY + ECC_EXTRA_LIMIT
          ));
  end

  if (stuck)
    foreach (error_words[i]) u_ram_access.release_data(data_ram_of(pa_of(va) + 8 * error_words[i]));
endtask

task automatic test_ecc_same_pipe(int rounds);
  // verilator no_inline_task
  int worst = 0;
  string kinds[4] = '{"one flipped word", "one stuck word", "two flipped words", "two stuck words"};
  map_sv39();
  commit_width_pct = 100;
  issue_gap_pct = 0;
  disp_slot_pct = 100;
  gap_max = 0;
  for (int round = 0; round < rounds; round++) begin
    int pipe = round % LD_PIPES;
    burst_kind_e kind = burst_kind_e'((round / LD_PIPES) % 4);
    int round_worst;
    ecc_burst_round($sformatf("same-pipe burst round %0d, pipe %0d, %s", round, pipe, kinds[kind]),
                    pipe, kind, round_worst);
    if (round_worst > worst) worst = round_worst;
  end
  $display("PERF ecc_same_pipe_cycles_worst %0d limit %0d", worst, HIT_LATENCY + ECC_EXTRA_LIMIT);
  drain_and_compare();
endtask

// CORRECTION BUFFER AFTER A PROBE
// A load X reads word W of line A with one flipped bit in cycle t (its L3), so the correction buffer of its pipe
// holds the corrected W from t+2 to t+4, and another hart takes A with a probe to I and writes W. A later pass of
// another load of W on that pipe whose L2 falls in the hold must not take the pre-probe bytes from the buffer.
localparam int BUFFER_DELAY = 24;  // dispatch to the first issue of X
localparam int OLDER_DELAY = 60;  // and of the older load M, which then misses

// Load, probe and flush events at the ports while a round runs, sampled between edges
typedef enum int {
  EVENT_ISSUE,
  EVENT_WAKEUP,
  EVENT_WRITEBACK,
  EVENT_CANCEL,
  EVENT_LATE_CANCEL,
  EVENT_PROBE,
  EVENT_ANSWER,
  EVENT_FLUSH
} port_event_e;

typedef struct {
  port_event_e kind;
  longint unsigned cycle;
  int pipe;
  int seq;  // program position of the load, or of the op a flush starts from
  longint unsigned value;  // writeback data, or the line of a probe or its answer
} port_event_t;

bit port_watch;
port_event_t port_events[$];

always @(negedge clk) begin
  if (rst_n && port_watch) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_issue_valid[p] && ld_issue_ready[p] && u_rob.ld_offer[p] != null &&
          u_rob.ld_offer[p].op != null)
        port_events.push_back('{EVENT_ISSUE, cycle, p, u_rob.ld_offer[p].op.seq, 0});
      if (ld_wakeup_valid[p])
        port_events.push_back('{EVENT_WAKEUP, cycle, p, seq_of_rob(ld_wakeup_rob_idx[p]), 0});
      if (ld_wb_valid[p])
        port_events.push_back('{EVENT_WRITEBACK, cycle, p, seq_of_rob(ld_wb[p].rob_idx),
                              ld_wb[p].data});
      if (ld_cancel_valid[p])
        port_events.push_back('{EVENT_CANCEL, cycle, p, seq_of_rob(ld_cancel_rob_idx[p]), 0});
      if (ld_late_cancel_valid[p])
        port_events.push_back('{EVENT_LATE_CANCEL, cycle, p, seq_of_rob(ld_late_cancel_rob_idx[p]),
                              0});
    end
    if (prb_valid && prb_ready)
      port_events.push_back('{EVENT_PROBE, cycle, 0, -1, longint'(prb.line)});
    if (pack_valid && pack_ready && !pack.beat)
      port_events.push_back('{EVENT_ANSWER, cycle, 0, -1, longint'(pack.line)});
    if (flush_valid) port_events.push_back('{EVENT_FLUSH, cycle, 0, seq_of_rob(flush_rob_idx), 0});
  end
end

// First cycle of an event of a load on a pipe, 0 when there is none
function automatic longint unsigned load_event_cycle(port_event_e kind, int seq, int pipe);
  foreach (port_events[i])
  if (port_events[i].kind == kind && port_events[i].seq == seq && port_events[i].pipe == pipe)
    return port_events[i].cycle;
  return 0;
endfunction

function automatic bit load_event_at(port_event_e kind, int seq, int pipe, longint unsigned at);
  foreach (port_events[i])
  if (port_events[i].kind == kind && port_events[i].seq == seq && port_events[i].pipe == pipe &&
      port_events[i].cycle == at)
    return 1;
  return 0;
endfunction

function automatic longint unsigned line_event_cycle(port_event_e kind, longint unsigned line);
  foreach (port_events[i])
  if (port_events[i].kind == kind && port_events[i].value == line) return port_events[i].cycle;
  return 0;
endfunction

function automatic longint unsigned flush_cycle_of(int seq);
  foreach (port_events[i])
  if (port_events[i].kind == EVENT_FLUSH && port_events[i].seq == seq) return port_events[i].cycle;
  return 0;
endfunction

function automatic bit committed_as(ref_op op, longint unsigned value);
  return u_rob.load_values.exists(op.seq) && u_rob.load_values[op.seq] == value;
endfunction

function automatic string committed_text(ref_op op);
  return u_rob.load_values.exists(op.seq) ? $sformatf("%h", u_rob.load_values[op.seq]) : "nothing";
endfunction

// The probe is queued so that its handshake comes near X's issue, counted from X's dispatch.
task automatic probe_near_issue(ref_op first_load, longint unsigned pa, int delay, int lead);
  // verilator no_inline_task
  longint unsigned dispatched = 0;
  for (int n = 0; n < 400 && dispatched == 0; n++) begin
    @(posedge clk);
    dispatched = dispatch_edge_of(first_load);
  end
  while (cycle < dispatched + delay - 3 + lead) @(posedge clk);
  probe_queue.push_back('{pa >> 6, PRB_TO_I, 0});
  other_word_write(pa);
endtask

// R14-2
// X2, a younger load of W on X's pipe, issues 3 or 4 cycles after X, so its L2 falls in the hold, and its tags
// cannot tell whether A is present. In the first rounds one check bit of another valid way of the set is flipped
// in the pipe's tag copy once X has read its tags. In the others a miss of another line of the set is aimed so that
// its fill writes the tag row while X2 is in L0 or L1, and the testbench finds the write by reading the row every
// cycle.
// The probe is swept around X's issue. M, older than X2, issues 60 cycles after X and misses, so it reads the other
// hart's value, and X2 must then return it too. A round hits when X's first pass is voided by a late cancel, X2's
// tags are busy or in error and the probe's answer comes no later than the cycle after X2's issue. The probe marks
// its loads in the cycle before its answer at the latest, and a load is marked only from its L1 on, so the line
// was gone when X2 reached L2 and the probe did not mark it.
localparam int FILL_DELAY = 64;  // dispatch to the first issue of X when a fill makes the tags busy
localparam int FILL_TO_TAG = 47;  // first issue of a miss to its fill's tag write, with the L2 at its fixed latency

// Cycle in which the fill of a line writes its tag into a load pipe's copy, found from the row of the next cycle
task automatic watch_tag_write(input int copy, input longint unsigned line, input int cycles,
                               output longint unsigned written);
  // verilator no_inline_task
  logic [TAG_ROW_W-1:0] row;
  written = 0;
  for (int n = 0; n < cycles && written == 0; n++) begin
    read_tag_row(copy, line, row);
    for (int w = 0; w < WAYS; w++)
    if (row[TAG_CW_W*w+:TAG_W] == TAG_W'(line >> 6)) written = cycle - 1;
  end
endtask

task automatic busy_after_probe_round(input int round, input int pipe, input int spacing,
                                      input int lead, input bit by_fill, input int fill_offset,
                                      output bit hit);
  // verilator no_inline_task
  string name = $sformatf("round %0d, pipe %0d, tag error", round, pipe);
  string busy_text = "tag flip";
  string verdict = "";
  longint unsigned va = shared_word_va(round % 12);
  longint unsigned pa = pa_of(va);
  longint unsigned line = pa >> 6;
  longint unsigned other_va = fresh_in_set(set_of(line));
  int delay = by_fill ? FILL_DELAY : BUFFER_DELAY;
  int way;
  int other_way;
  longint unsigned old_value;
  longint unsigned new_value;
  longint unsigned busy = 0;  // cycle of the tag flip or of the fill's tag write
  longint unsigned first_issue;
  longint unsigned younger_issue;
  longint unsigned probed;
  longint unsigned answered;
  bit voided;
  bit in_hold;
  bit tags_busy;
  bit older_new;
  ref_op first_load;
  ref_op older_load;
  ref_op younger_load;

  if (by_fill) begin
    name = $sformatf("round %0d, pipe %0d, fill", round, pipe);
    busy_text = "tag write";
  end
  void'(load(va - 8, 8, 0, 0, 0));
  if (!by_fill) void'(load(other_va, 8, 0, 0, 0));
  wait_idle("bringing the line in");
  find_way(line, way);
  if (!by_fill) find_way(line_pa(other_va), other_way);
  flip_word(pa, way, urange(0, WORD_CW_W - 1));
  old_value = read_l2(pa, 8);

  // Round under watch
  port_events.delete();
  port_watch = 1;
  if (by_fill)
    void'(pinned_load(other_va, 8, 1 - pipe, delay + spacing - FILL_TO_TAG + fill_offset));
  first_load   = pinned_load(va, 8, pipe, delay);
  older_load   = load(va, 8, 0, delay + OLDER_DELAY, 0);
  younger_load = pinned_load(va, 8, pipe, delay + spacing);
  fork
    probe_near_issue(first_load, pa, delay, lead);
    if (by_fill) watch_tag_write(pipe, line_pa(other_va), 400, busy);
    else begin
      for (int n = 0; n < 400 && !first_issue_of_seq.exists(first_load.seq); n++) @(negedge clk);
      @(negedge clk);
      flip_tag(pipe, line_pa(other_va), other_way, TAG_W + 3);
      busy = cycle;
    end
    wait_idle("a load with a correctable word and a younger load of the word after a probe");
  join
  port_watch = 0;
  new_value = read_l2(pa, 8);

  // Timing
  first_issue = load_event_cycle(EVENT_ISSUE, first_load.seq, pipe);
  younger_issue = load_event_cycle(EVENT_ISSUE, younger_load.seq, pipe);
  probed = line_event_cycle(EVENT_PROBE, line);
  answered = line_event_cycle(EVENT_ANSWER, line);
  voided = first_issue != 0 &&
      load_event_at(EVENT_WRITEBACK, first_load.seq, pipe, first_issue + HIT_LATENCY) &&
      load_event_at(EVENT_LATE_CANCEL, first_load.seq, pipe, first_issue + HIT_LATENCY + 1);
  in_hold = first_issue != 0 && younger_issue >= first_issue + 3 && younger_issue <= first_issue + 4;
  // A flip lands before the next edge. A tag write in a load's L0 or L1 makes its tags busy.
  if (by_fill) tags_busy = busy != 0 && busy >= younger_issue && busy <= younger_issue + 1;
  else tags_busy = busy > first_issue && busy <= younger_issue;
  older_new = committed_as(older_load, new_value);
  hit = voided && in_hold && tags_busy && answered != 0 && answered <= younger_issue + 1 && older_new;
  if (hit) verdict = ", hit";
  $display(
      "R14-2 %s: X issued %0d, X2 %0d cycles later, probe %0d and its answer %0d cycles after X, %s %0d, X voided %b, M %s, X2 %s, old %h new %h%s",
      name, first_issue, longint'(younger_issue) - longint'(first_issue),
      longint'(probed) - longint'(first_issue), longint'(answered) - longint'(first_issue),
      busy_text, longint'(busy) - longint'(first_issue), voided, committed_text(older_load),
      committed_text(younger_load), old_value, new_value, verdict);
  if (older_new)
    check(committed_as(younger_load, new_value), $sformatf(
          "R14-2 %s: X2 committed %s after the older load M read %h, with the probe of line %h answered in cycle %0d and X2 issued in cycle %0d",
          name,
          committed_text(
              younger_load
          ),
          new_value,
          line << 6,
          answered,
          younger_issue
          ));
endtask

task automatic test_ecc_busy_after_probe();
  // verilator no_inline_task
  int tag_hits  [LD_PIPES] [5];
  int fill_hits [LD_PIPES];
  int round = 0;
  map_sv39();
  share_lines(12);
  issue_gap_pct = 0;
  commit_width_pct = 100;
  disp_slot_pct = 100;
  gap_max = 0;
  acq_ready_pct = 100;
  foreach (tag_hits[p, s]) tag_hits[p][s] = 0;
  foreach (fill_hits[p]) fill_hits[p] = 0;

  // Tag errors, probe handshakes from 2 cycles before X's issue to 2 after
  for (int lead = 0; lead < 5; lead++)
    for (int spacing = 3; spacing <= 4; spacing++)
      for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
        bit hit;
        busy_after_probe_round(round++, pipe, spacing, lead, 0, 0, hit);
        tag_hits[pipe][spacing] += hit;
      end

  // Fills. The fill beats come in the cycles before the tag write and take the sub-bank from a load of the set,
  // so only a tag write in the cycle in which X2 is in L0, 3 cycles after X, leaves X its RAM read.
  for (int lead = 0; lead < 4; lead++)
    for (int fill_offset = 0; fill_offset < 2; fill_offset++)
      for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
        bit hit;
        busy_after_probe_round(round++, pipe, 3, lead, 1, fill_offset, hit);
        fill_hits[pipe] += hit;
      end

  $display(
      "R14-2: tag errors hit in %0d and %0d rounds on pipe 0 and %0d and %0d on pipe 1 with X2 3 and 4 cycles after X, fills in %0d and %0d on pipes 0 and 1",
      tag_hits[0][3], tag_hits[0][4], tag_hits[1][3], tag_hits[1][4], fill_hits[0], fill_hits[1]);
  for (int p = 0; p < LD_PIPES; p++) begin
    for (int spacing = 3; spacing <= 4; spacing++)
    check(tag_hits[p][spacing] > 0, $sformatf(
          "R14-2: no round with a tag error on pipe %0d and X2 %0d cycles after X met the hold after the probe",
          p,
          spacing
          ));
    check(fill_hits[p] > 0, $sformatf(
          "R14-2: no round with a fill on pipe %0d met the hold after the probe", p));
  end
  drain_and_compare();
endtask

// R14-1
// X, the youngest of three loads of W, issues first and reads W with one flipped bit. The ROB flushes from X one
// cycle before to two cycles after X's writeback in cycle w. The LSU applies a flush one cycle after the ROB
// drives it, so a flush driven in w kills X in L4 before its correction replay is picked, and one driven in w+1,
// the cycle of the late cancel, kills the replay in the L0 slot it took. N, older than X, issues on the same pipe
// from w to w+2, the last the slot after X's L4, after a probe to I swept around X's issue. M, the oldest, issues
// 60 cycles later and misses. A round hits when the flush came in w or w+1, no wakeup of the replay followed, N's
// L2 fell in the hold, the probe's answer came no later than the cycle after N's issue and M committed the new
// value. N must then commit it too. The first pass's corrected event stays in the log exactly when the flush came
// after w.
task automatic killed_replay_round(input int round, input int pipe, input int slot,
                                   input int flush_offset, input int lead, output bit hit,
                                   output bit next_slot);
  // verilator no_inline_task
  string name = $sformatf("round %0d, pipe %0d", round, pipe);
  string verdict = "";
  longint unsigned va = shared_word_va(round % 12);
  longint unsigned pa = pa_of(va);
  longint unsigned line = pa >> 6;
  int way;
  int bit_index = urange(0, WORD_CW_W - 1);
  longint unsigned old_value;
  longint unsigned new_value;
  longint unsigned first_issue;
  longint unsigned writeback;
  longint unsigned next_issue;
  longint unsigned flushed;
  longint unsigned answered;
  bit first_read;
  bit replayed;
  bit in_hold;
  bit older_new;
  log_state_t log;
  ref_op older_load;
  ref_op next_load;
  ref_op first_load;

  void'(load(va - 8, 8, 0, 0, 0));
  wait_idle("bringing the line in");
  find_way(line, way);
  clear_log();
  flip_word(pa, way, bit_index);
  old_value = read_l2(pa, 8);

  // Round under watch
  port_events.delete();
  port_watch = 1;
  older_load = load(va, 8, 0, BUFFER_DELAY + OLDER_DELAY, 0);
  next_load  = pinned_load(va, 8, pipe, BUFFER_DELAY + slot);
  first_load = pinned_load(va, 8, pipe, BUFFER_DELAY);
  fork
    probe_near_issue(first_load, pa, BUFFER_DELAY, lead);
    begin
      longint unsigned issued = 0;
      for (int n = 0; n < 400 && issued == 0; n++) begin
        @(negedge clk);
        if (first_issue_of_seq.exists(first_load.seq)) issued = first_issue_of_seq[first_load.seq];
      end
      // The ROB drives a flush in the cycle after the one in which it is asked for.
      while (issued != 0 && cycle + 1 < issued + flush_offset) @(negedge clk);
      if (issued != 0) begin
        flush_request_seq = first_load.seq;
        flush_request = 1;
      end
    end
    wait_idle("a load with a correctable word flushed around its late cancel");
  join
  port_watch = 0;
  new_value = read_l2(pa, 8);

  // Timing
  first_issue = load_event_cycle(EVENT_ISSUE, first_load.seq, pipe);
  writeback = first_issue + HIT_LATENCY;
  next_issue = load_event_cycle(EVENT_ISSUE, next_load.seq, pipe);
  flushed = flush_cycle_of(first_load.seq);
  answered = line_event_cycle(EVENT_ANSWER, line);
  first_read = first_issue != 0 && load_event_at(EVENT_WRITEBACK, first_load.seq, pipe, writeback);
  replayed = load_event_at(EVENT_WAKEUP, first_load.seq, pipe, writeback + 3);
  in_hold = first_issue != 0 && next_issue >= writeback && next_issue <= writeback + 2;
  older_new = committed_as(older_load, new_value);
  hit = first_read && flushed >= writeback && flushed <= writeback + 1 && !replayed && in_hold &&
      answered != 0 && answered <= next_issue + 1 && older_new;
  next_slot = hit && next_issue == writeback + 2;
  if (next_slot) verdict = ", hit in the next slot";
  else if (hit) verdict = ", hit";
  $display(
      "R14-1 %s: X issued %0d, flush %0d, N %0d and probe answer %0d cycles after X's writeback, X read %b, replay %b, M %s, N %s, old %h new %h%s",
      name, first_issue, longint'(flushed) - longint'(writeback),
      longint'(next_issue) - longint'(writeback), longint'(answered) - longint'(writeback),
      first_read, replayed, committed_text(older_load), committed_text(next_load), old_value,
      new_value, verdict);
  if (older_new)
    check(committed_as(next_load, new_value), $sformatf(
          "R14-1 %s: N committed %s after the older load M read %h, with the probe of line %h answered in cycle %0d and N issued in cycle %0d",
          name,
          committed_text(
              next_load
          ),
          new_value,
          line << 6,
          answered,
          next_issue
          ));

  // The event of the first pass, when no other pass can have read the word in error
  if (first_read && flushed != 0 && answered != 0 && answered <= next_issue + 1) begin
    int kept = (flushed > writeback) ? 1 : 0;
    expect_counts($sformatf(
                  "R14-1 %s, flush %0d cycles after the writeback",
                  name,
                  longint'(flushed) - longint'(writeback)
                  ), kept, 0, log);
    if (kept > 0) expect_record(name, 0, log, ERR_SRC_LOAD, word_syndrome(bit_index), pa);
  end
endtask

task automatic test_ecc_killed_replay(int rounds);
  // verilator no_inline_task
  int hits[LD_PIPES];
  int next_slots[LD_PIPES];
  map_sv39();
  share_lines(12);
  issue_gap_pct = 0;
  commit_width_pct = 100;
  disp_slot_pct = 100;
  gap_max = 0;
  foreach (hits[p]) begin
    hits[p] = 0;
    next_slots[p] = 0;
  end
  for (int round = 0; round < rounds; round++) begin
    int pipe = round % LD_PIPES;
    int slot = 3 + (round / LD_PIPES) % 3;
    int flush_offset = 2 + (round / (3 * LD_PIPES)) % 4;
    int lead = 1 + (round / (12 * LD_PIPES)) % 4;
    bit hit;
    bit next_slot;
    killed_replay_round(round, pipe, slot, flush_offset, lead, hit, next_slot);
    hits[pipe] += hit;
    next_slots[pipe] += next_slot;
  end
  $display("R14-1: %0d and %0d rounds hit on pipes 0 and 1, %0d and %0d with N in the next slot",
           hits[0], hits[1], next_slots[0], next_slots[1]);
  for (int p = 0; p < LD_PIPES; p++)
    check(next_slots[p] > 0, $sformatf(
          "R14-1: no round on pipe %0d had N in the slot after the L4 of the killed load", p));
  drain_and_compare();
endtask
