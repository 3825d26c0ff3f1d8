// STORE FAULT RECORDS
// Stores of every fault kind, split halves and uncached puts among clean stores, so that the fault record of
// each SQ entry is written by faulting and clean passes in turn. Each store's cause and tval come from the
// interface specification as the test states them, and the reference model must agree.
localparam longint unsigned STF_PAGE_VA = DATA_VA + 12 * 4096;  // lines with PMP entries 1 and 2
localparam longint unsigned STF_HIGH_LINE = STF_PAGE_VA + 64 * 20;  // the next line is denied to stores
localparam longint unsigned STF_LOW_LINE = STF_PAGE_VA + 64 * 40;  // denied to stores
localparam longint unsigned STF_CLEAN_LINE = STF_PAGE_VA + 64 * 30;
localparam longint unsigned STF_WALK_VA = 64'h4700_0000;  // page pairs for DTLB misses
localparam longint unsigned STF_WALK_PA = DATA_PA + 'h8_0000;
localparam int STF_WALK_PAIRS = 8;
localparam longint unsigned STF_IO_DENIED = IO_VA + 'h400;  // 16 words whose puts the L2 denies
localparam int STF_HOLD = 1_000_000;  // issue delay that keeps an op back until the test releases it

typedef enum int {
  STF_CLEAN,
  STF_CLEAN_LINE_CROSS,
  STF_CLEAN_PAGE_CROSS,
  STF_CLEAN_IO,
  STF_HIGH_PMP,
  STF_LOW_PMP,
  STF_HIGH_UNMAPPED,
  STF_HIGH_READ_ONLY,
  STF_HIGH_NO_PMA,
  STF_HIGH_IO,
  STF_LOW_UNMAPPED,
  STF_LOW_IO,
  STF_BOTH_HALVES,
  STF_UNMAPPED,
  STF_READ_ONLY,
  STF_NO_PMA,
  STF_WALK_ACCESS,
  STF_WALK_PAGE,
  STF_IO_MISALIGNED,
  STF_IO_DENIED_PUT,
  STF_DTLB_CASE  // page-crossing stores of the DTLB cases, never drawn at random
} stf_kind_e;

localparam int STF_KINDS = STF_DTLB_CASE + 1;
localparam int STF_FIRST_FAULT = STF_HIGH_PMP;

typedef struct {
  stf_kind_e kind;
  bit fault;
  lcr_cause_e cause;
  longint unsigned tval;
  bit skipped;  // taken out of the program by a test flush
} stf_expect_t;

stf_expect_t stf_expect[int];  // by program position
bit stf_watch = 0;
bit stf_reported[int unsigned];  // ROB dispatches whose head report was checked
int unsigned stf_reports;
int unsigned stf_done_checked;
int unsigned stf_poison_done;  // st_done of a store with a poisoned base
int stf_last_writer[SQ_DEPTH];  // program position of the last store address pass in each SQ entry
int unsigned stf_clean_after_fault[SQ_DEPTH];
int unsigned stf_fault_after_clean[SQ_DEPTH];
int unsigned stf_walks[longint unsigned];  // walk requests by VPN
bit stf_flush_prev = 0;

function automatic string stf_kind_name(stf_kind_e kind);
  string name = kind.name();
  return name;
endfunction

function automatic bit stf_is_store(int seq);
  return seq >= 0 && seq < program_ops.size() && program_ops[seq].kind == K_STORE;
endfunction

// HEAD REPORTS, STORE COMPLETIONS AND ADDRESS PASSES
always @(negedge clk) begin
  if (rst_n && stf_watch) begin
    // A report may still name an op that a flush of this or the last cycle killed.
    if (head_fault_valid && !flush_valid && !stf_flush_prev) begin
      automatic rob_idx_t idx = head_fault.rob_idx;
      if (u_rob.rob[idx] == null)
        fail($sformatf("head fault report for ROB %0d, which holds no operation", idx));
      else if (!u_rob.rob[idx].wrong_path && stf_is_store(
              u_rob.rob[idx].op.seq
          ) && !stf_reported.exists(
              u_rob.rob[idx].inst
          )) begin
        automatic int seq = u_rob.rob[idx].op.seq;
        stf_reported[u_rob.rob[idx].inst] = 1;
        stf_reports++;
        if (u_rob.rob[idx].poison_base)
          fail($sformatf(
               "head fault report cause %0d tval %h for %s, whose base is poisoned",
               head_fault.cause,
               head_fault.tval,
               program_ops[seq].text()
               ));
        else if (!stf_expect.exists(seq) || !stf_expect[seq].fault)
          fail($sformatf(
               "head fault report cause %0d tval %h for %s, which must not fault",
               head_fault.cause,
               head_fault.tval,
               program_ops[seq].text()
               ));
        else
          check(
              head_fault.cause == stf_expect[seq].cause && head_fault.tval == stf_expect[seq].tval,
              $sformatf(
              "%s (%s): head fault report cause %0d tval %h, expected %0d %h",
              program_ops[seq].text(),
              stf_kind_name(
                  stf_expect[seq].kind
              ),
              head_fault.cause,
              head_fault.tval,
              stf_expect[seq].cause,
              stf_expect[seq].tval
              ));
      end
    end
    stf_flush_prev = flush_valid;

    for (int port = 0; port < 2; port++) begin
      if (st_done_valid[port] && u_rob.rob[st_done[port].rob_idx] != null &&
          !u_rob.rob[st_done[port].rob_idx].killed && !u_rob.rob[st_done[port].rob_idx].wrong_path) begin
        automatic int seq = u_rob.rob[st_done[port].rob_idx].op.seq;
        automatic bit poisoned = u_rob.rob[st_done[port].rob_idx].poison_base;
        if (poisoned) stf_poison_done++;
        if (stf_expect.exists(seq)) begin
          stf_done_checked++;
          check(st_done[port].fault == (stf_expect[seq].fault || poisoned), $sformatf(
                "%s (%s%s): st_done with fault %b",
                program_ops[seq].text(),
                stf_kind_name(
                    stf_expect[seq].kind
                ),
                poisoned ? ", poisoned base" : "",
                st_done[port].fault
                ));
        end
      end
    end

    // Which kind of store wrote each entry's record last
    if (sta_issue_valid && sta_issue_ready && u_rob.sta_offer != null &&
        !u_rob.sta_offer.wrong_path && stf_expect.exists(
            u_rob.sta_offer.op.seq
        )) begin
      automatic int entry = int'(sta_issue.sq_idx);
      automatic int seq = u_rob.sta_offer.op.seq;
      automatic int last = stf_last_writer[entry];
      if (last >= 0 && stf_expect.exists(last)) begin
        if (stf_expect[last].fault && !stf_expect[seq].fault) stf_clean_after_fault[entry]++;
        if (!stf_expect[last].fault && stf_expect[seq].fault) stf_fault_after_clean[entry]++;
      end
      stf_last_writer[entry] = seq;
    end
    if (walk_req_valid && walk_req_ready)
      stf_walks[walk_req.vpn] = stf_walks.exists(walk_req.vpn) ? stf_walks[walk_req.vpn] + 1 : 1;
  end
end

function automatic int unsigned stf_walks_of(longint unsigned va);
  longint unsigned vpn = va[47:12];
  return stf_walks.exists(vpn) ? stf_walks[vpn] : 0;
endfunction

// SETUP
// Two lines of one data page are denied to stores by NAPOT entries of one line, and page pairs for the DTLB
// cases have their high or low page answered by the walker with a fault.
function automatic void stf_map();
  lcr_csr_t value;
  map_sv39();
  map_split_pages();
  value = model.csr;
  value.pmpaddr[1] = (pa_of(STF_HIGH_LINE + 64) >> 2) | 'h7;
  value.pmpcfg[1] = 8'h19;  // NAPOT, R only
  value.pmpaddr[2] = (pa_of(STF_LOW_LINE) >> 2) | 'h7;
  value.pmpcfg[2] = 8'h19;
  set_csr(value);
  for (int k = 0; k < STF_WALK_PAIRS; k++) begin
    longint unsigned low = STF_WALK_VA + 8192 * k;
    pages.map(low, 0, STF_WALK_PA + 8192 * k, RWAD);
    pages.map(low + 4096, 0, STF_WALK_PA + 8192 * k + 4096, RWAD);
  end
  // Pair 1: high page walks to a page fault, 2: high to an access fault, 3: low to a page fault,
  // 4: low to an access fault. Pairs 0 and 5 are clean, and both halves of pairs 6 and 7 fault.
  pages.inject(STF_WALK_VA + 8192 * 1 + 4096, 0, 1, 0);
  pages.inject(STF_WALK_VA + 8192 * 2 + 4096, 0, 0, 1);
  pages.inject(STF_WALK_VA + 8192 * 3, 0, 1, 0);
  pages.inject(STF_WALK_VA + 8192 * 4, 0, 0, 1);
  pages.map(STF_WALK_VA + 8192 * 6, 0, 64'h0, RWAD);
  pages.unmap(STF_WALK_VA + 8192 * 6 + 4096, 0);
  pages.map(STF_WALK_VA + 8192 * 7, 0, STF_WALK_PA + 8192 * 7, 8'h43);
  pages.map(STF_WALK_VA + 8192 * 7 + 4096, 0, 64'h0, RWAD);
  for (int b = 0; b < 16 * 8; b++) model.io_denied[pa_of(STF_IO_DENIED)+b] = 1;
  foreach (stf_last_writer[i]) stf_last_writer[i] = -1;
endfunction

// Offset into the line end for an access of bytes whose low half holds 1 to bytes - 1
function automatic longint unsigned stf_cross(longint unsigned line_end, int bytes);
  return line_end - urange(1, bytes - 1);
endfunction

// A store of the kind, with its cause and tval as the specification gives them
function automatic ref_op stf_store(stf_kind_e kind, int delay = -1, int gap = -1);
  int bytes = 1 << urange(0, 3);
  longint unsigned va;
  longint unsigned tval;
  lcr_cause_e cause = CAUSE_NONE;
  ref_op op;
  ref_result_t model_result;
  if (kind inside {STF_CLEAN_LINE_CROSS, STF_CLEAN_PAGE_CROSS, STF_HIGH_PMP, STF_LOW_PMP,
                   STF_HIGH_UNMAPPED, STF_HIGH_READ_ONLY, STF_HIGH_NO_PMA, STF_HIGH_IO, STF_LOW_UNMAPPED,
                   STF_LOW_IO, STF_BOTH_HALVES})
    bytes = 2 << urange(0, 2);
  case (kind)
    STF_CLEAN: va = STF_PAGE_VA + 64 * urange(0, 15) + bytes * urange(0, 64 / bytes - 1);
    STF_CLEAN_LINE_CROSS: va = stf_cross(STF_CLEAN_LINE + 64, bytes);
    STF_CLEAN_PAGE_CROSS: va = stf_cross(SPLIT_VA + 'h1000, bytes);
    STF_CLEAN_IO: va = IO_VA + 'h500 + 8 * urange(0, 15) + bytes * urange(0, 8 / bytes - 1);
    STF_HIGH_PMP: begin
      va = stf_cross(STF_HIGH_LINE + 64, bytes);
      cause = CAUSE_ST_ACCESS;
    end
    STF_LOW_PMP: begin
      va = stf_cross(STF_LOW_LINE + 64, bytes);
      cause = CAUSE_ST_ACCESS;
    end
    STF_HIGH_UNMAPPED: begin
      va = stf_cross(EDGE_VA + 'h3000, bytes);
      cause = CAUSE_ST_PAGE;
    end
    STF_HIGH_READ_ONLY: begin
      va = stf_cross(EDGE_VA + 'h5000, bytes);
      cause = CAUSE_ST_PAGE;
    end
    STF_HIGH_NO_PMA: begin
      va = stf_cross(EDGE_VA + 'hb000, bytes);
      cause = CAUSE_ST_ACCESS;
    end
    STF_HIGH_IO: begin
      va = stf_cross(EDGE_VA + 'h9000, bytes);
      cause = CAUSE_ST_ACCESS;
    end
    STF_LOW_UNMAPPED: begin
      va = stf_cross(EDGE_VA + 'h1000, bytes);
      cause = CAUSE_ST_PAGE;
    end
    STF_LOW_IO: begin
      va = stf_cross(EDGE_VA + 'hd000, bytes);
      cause = CAUSE_ST_ACCESS;
    end
    STF_BOTH_HALVES: begin
      // Pair 6 has its low page in no PMA region and its high page unmapped, pair 7 a read-only low page
      // and a high page in no PMA region. The low half's cause wins.
      bit read_only_low = chance(50);
      va = stf_cross(STF_WALK_VA + 8192 * (read_only_low ? 7 : 6) + 4096, bytes);
      cause = read_only_low ? CAUSE_ST_PAGE : CAUSE_ST_ACCESS;
    end
    STF_UNMAPPED: begin
      va = FAULT_VA + bytes * urange(0, 4096 / bytes - 1);
      cause = CAUSE_ST_PAGE;
    end
    STF_READ_ONLY: begin
      va = FAULT_VA + 'h1000 + bytes * urange(0, 4096 / bytes - 1);
      cause = CAUSE_ST_PAGE;
    end
    STF_NO_PMA: begin
      va = FAULT_VA + 'h6000 + bytes * urange(0, 4096 / bytes - 1);
      cause = CAUSE_ST_ACCESS;
    end
    STF_WALK_ACCESS: begin
      va = FAULT_VA + 'h5000 + bytes * urange(0, 4096 / bytes - 1);
      cause = CAUSE_ST_ACCESS;
    end
    STF_WALK_PAGE: begin
      va = FAULT_VA + 'h8000 + bytes * urange(0, 4096 / bytes - 1);
      cause = CAUSE_ST_PAGE;
    end
    STF_IO_MISALIGNED: begin
      // An odd byte address inside one line of the device page
      bytes = 2 << urange(0, 2);
      va = IO_VA + 'h300 + 64 * urange(0, 3) + 8 * urange(0, 6) + 1 + 2 * urange(0, 2);
      cause = CAUSE_ST_ACCESS;
    end
    STF_IO_DENIED_PUT: begin
      va = STF_IO_DENIED + 8 * urange(0, 15) + bytes * urange(0, 8 / bytes - 1);
      cause = CAUSE_ST_ACCESS;
    end
    default: fail($sformatf("no store of kind %s", stf_kind_name(kind)));
  endcase
  // A half that faults names its first byte, so the high half gives the line boundary.
  tval = va;
  if (kind inside {STF_HIGH_PMP, STF_HIGH_UNMAPPED, STF_HIGH_READ_ONLY, STF_HIGH_NO_PMA, STF_HIGH_IO})
    tval = (va + 64) & ~longint'(63);
  op = store(va, bytes, {$urandom, $urandom}, delay, gap);
  stf_expect[op.seq] = '{kind, cause != CAUSE_NONE, cause, tval, 0};
  model_result = model.evaluate(op);
  check(
      model_result.fault == (cause != CAUSE_NONE) &&
            (!model_result.fault || (model_result.cause == cause && model_result.tval == tval)),
      $sformatf(
      "%s (%s): the test expects fault %b cause %0d tval %h, the model %b %0d %h",
      op.text(),
      stf_kind_name(
          kind
      ),
      cause != CAUSE_NONE,
      cause,
      tval,
      model_result.fault,
      model_result.cause,
      model_result.tval
      ));
  return op;
endfunction

function automatic stf_kind_e stf_clean_kind();
  return stf_kind_e'(urange(STF_CLEAN, STF_CLEAN_IO));
endfunction

function automatic stf_kind_e stf_fault_kind();
  return stf_kind_e'(urange(STF_FIRST_FAULT, STF_IO_DENIED_PUT));
endfunction

// Loads of the bytes of a clean cacheable store, so its data is checked before and after the drain
function automatic void stf_read_back(ref_op op);
  if (stf_expect[op.seq].fault || stf_expect[op.seq].kind == STF_CLEAN_IO) return;
  void'(load(op.va(), op.bytes(), 0, urange(1, 10)));
endfunction

// EVERY KIND AT THE HEAD
task automatic stf_each_kind(int rounds);
  for (int round = 0; round < rounds; round++) begin
    for (int kind = 0; kind <= STF_IO_DENIED_PUT; kind++) begin
      ref_op older = stf_store(stf_clean_kind(), urange(1, 8), 0);
      ref_op op = stf_store(stf_kind_e'(kind), urange(1, 20), 0);
      ref_op younger = stf_store(stf_clean_kind(), urange(1, 8), 0);
      stf_read_back(older);
      stf_read_back(op);
      stf_read_back(younger);
    end
    wait_idle($sformatf("every store fault kind, round %0d", round));
  end
endtask

// DTLB MISSES ON EITHER HALF
// SFENCE.VMA empties the DTLB, and a load warms one page of the pair or none, so the crossing store misses on
// the other half or on both.
int unsigned stf_miss_cases[3];  // by missing half: low, high, both

task automatic stf_dtlb_case(int pair, int missing);
  longint unsigned low = STF_WALK_VA + 8192 * pair;
  longint unsigned high = low + 4096;
  int bytes = 2 << urange(0, 2);
  longint unsigned va = stf_cross(high, bytes);
  int unsigned low_walks;
  int unsigned high_walks;
  lcr_cause_e cause = CAUSE_NONE;
  longint unsigned tval = va;
  ref_op op;
  ref_result_t model_result;
  void'(sfence_vma(1, 1, 0, 0));
  // A page whose walk faults is not kept, so it is not warmed.
  if (missing == 0 && pair != 1 && pair != 2) void'(load(high + 8 * urange(0, 7), 8, 0, 1, 0));
  if (missing == 1 && pair != 3 && pair != 4) void'(load(low + 8 * urange(0, 7), 8, 0, 1, 0));
  wait_idle("warming one page of a pair");
  low_walks  = stf_walks_of(low);
  high_walks = stf_walks_of(high);
  case (pair)
    1: begin
      cause = CAUSE_ST_PAGE;
      tval  = high;
    end
    2: begin
      cause = CAUSE_ST_ACCESS;
      tval  = high;
    end
    3: cause = CAUSE_ST_PAGE;
    4: cause = CAUSE_ST_ACCESS;
    default: ;
  endcase
  op = store(va, bytes, {$urandom, $urandom}, urange(1, 6), 0);
  stf_expect[op.seq] = '{STF_DTLB_CASE, cause != CAUSE_NONE, cause, tval, 0};
  model_result = model.evaluate(op);
  check(
      model_result.fault == (cause != CAUSE_NONE) &&
            (!model_result.fault || (model_result.cause == cause && model_result.tval == tval)),
      $sformatf(
      "%s on pair %0d: the test expects cause %0d tval %h, the model fault %b cause %0d tval %h",
      op.text(),
      pair,
      cause,
      tval,
      model_result.fault,
      model_result.cause,
      model_result.tval
      ));
  stf_read_back(op);
  void'(stf_store(stf_clean_kind(), urange(1, 6), 0));
  wait_idle($sformatf("page-crossing store on pair %0d missing %0d", pair, missing));
  // The half that had to miss was walked, and a faulting low half keeps the high half from walking.
  // The halves that had to miss were walked. A faulting low half keeps the high half from running.
  case (missing)
    0: if (stf_walks_of(low) > low_walks) stf_miss_cases[0]++;
    1: if (stf_walks_of(high) > high_walks) stf_miss_cases[1]++;
    default:
    if (stf_walks_of(
            low
        ) > low_walks && (stf_walks_of(
            high
        ) > high_walks || pair == 3 || pair == 4))
      stf_miss_cases[2]++;
  endcase
endtask

task automatic stf_dtlb_misses(int rounds);
  walk_latency_min = 10;
  walk_latency_max = 60;
  for (int round = 0; round < rounds; round++)
    for (int pair = 0; pair < 6; pair++)
      for (int missing = 0; missing < 3; missing++) stf_dtlb_case(pair, missing);
  walk_latency_min = 0;
  walk_latency_max = 40;
endtask

// POISON
// A store whose data is poisoned commits, and a load of its bytes traps with hardware error. A store whose base
// is poisoned reports st_done with fault and no head fault. The test lets one reach the head, where nothing
// may be reported for it, and then flushes it. Its refetch is clean and commits in the same SQ entry.
int unsigned stf_poison_heads;

task automatic stf_poison(int rounds);
  for (int round = 0; round < rounds; round++) begin
    int bytes = 1 << urange(0, 3);
    ref_op data_poisoned = store(
        STF_PAGE_VA + 64 * (16 + round) + bytes * urange(
            0, 64 / bytes - 1
        ),
        bytes,
        {
          $urandom, $urandom
        },
        1,
        0
    );
    ref_op reader;
    ref_op base_poisoned;
    longint unsigned done_at = 0;
    bit reported = 0;
    stf_expect[data_poisoned.seq] = '{STF_CLEAN, 0, CAUSE_NONE, data_poisoned.va(), 0};
    data_poisoned.data_poison = 1;
    ue_lines[pa_of(data_poisoned.va())>>6] = 0;
    reader = load(data_poisoned.va(), data_poisoned.bytes(), 0, 12, 0);
    wait_idle("a store with poisoned data and a load of its bytes");
    check(u_rob.committed.exists(data_poisoned.seq), $sformatf(
          "%s with poisoned data did not commit", data_poisoned.text()));
    check(u_rob.trap_cause.exists(reader.seq
          ) && u_rob.trap_cause[reader.seq] == CAUSE_HW_ERROR &&
              u_rob.trap_tval[reader.seq] == reader.va(),
          $sformatf(
          "%s of poisoned store bytes: trapped %b, expected cause %0d tval %h",
          reader.text(),
          u_rob.trap_cause.exists(
              reader.seq
          ),
          CAUSE_HW_ERROR,
          reader.va()
          ));

    // Behind a faulting load, as in a core, and then alone at the head
    void'(load(FAULT_VA + 8 * urange(0, 100), 8, 0, 1, 0));
    base_poisoned = stf_store(STF_CLEAN, 1, 0);
    base_poisoned.base_poison = 1;
    void'(stf_store(stf_clean_kind(), 1, 0));
    wait_idle("a store with a poisoned base behind a faulting load");
    base_poisoned = stf_store(round % 2 ? STF_CLEAN_LINE_CROSS : STF_CLEAN, 1, 0);
    base_poisoned.base_poison = 1;
    for (int n = 0; n < 2000 && done_at == 0; n++) begin
      @(negedge clk);
      for (int port = 0; port < 2; port++)
      if (st_done_valid[port] && seq_of_rob(st_done[port].rob_idx) == base_poisoned.seq)
        done_at = cycle;
    end
    check(done_at != 0, $sformatf(
          "%s with a poisoned base never reported st_done", base_poisoned.text()));
    for (int n = 0; n < 60; n++) begin
      @(negedge clk);
      if (head_fault_valid && seq_of_rob(head_fault.rob_idx) == base_poisoned.seq) reported = 1;
    end
    check(!reported, $sformatf(
          "%s with a poisoned base was reported at the head", base_poisoned.text()));
    if (u_rob.rob[u_rob.head] != null && u_rob.rob[u_rob.head].op == base_poisoned)
      stf_poison_heads++;
    flush_request_seq = base_poisoned.seq;
    flush_request = 1;
    wait_idle("a store with a poisoned base at the head, flushed");
    flush_request = 0;
    check(u_rob.committed.exists(base_poisoned.seq), $sformatf(
          "%s did not commit after its refetch without poison", base_poisoned.text()));
  end
endtask

// SQ ENTRIES REUSED
// Random clean and faulting stores, some with late addresses, so that every entry's record is written by both
// kinds in turn. Each fault traps and rolls the SQ tail back onto its entry.
task automatic stf_reuse(int stores);
  for (int n = 0; n < stores; n++) begin
    bit faulting = chance(40);
    ref_op op = stf_store(
        faulting ? stf_fault_kind() : stf_clean_kind(), chance(20) ? urange(10, 60) : -1
    );
    if (chance(40)) stf_read_back(op);
    if (chance(15)) void'(load(lines[urange(0, lines.size()-1)] + 8 * urange(0, 7), 8));
    if (n % 50 == 49) wait_idle($sformatf("reused SQ entries, store %0d", n));
  end
  wait_idle("reused SQ entries");
endtask

// FLUSH IN THE ADDRESS PASS
// Store S waits behind an older load B that the test holds, so S can neither commit nor trap. S is released
// alone, so its address handshake comes in the next cycle (h), and the ROB flushes from S in cycle h + offset.
// The refetched S, or in skip rounds the next store N of the other kind, takes S's SQ entry.
int unsigned stf_flush_hits[2][6];  // by fault and offset

task automatic stf_flush_case(stf_kind_e kind, int offset, bit skip);
  string name = $sformatf(
      "flush %0d cycles after the address handshake of a %s store%s",
      offset,
      stf_kind_name(
          kind
      ),
      skip ? ", skipped" : ""
  );
  ref_op blocker = load(lines[urange(0, lines.size()-1)] + 8 * urange(0, 7), 8, 0, STF_HOLD, 0);
  ref_op op = stf_store(kind, STF_HOLD, 0);
  bit faulting = stf_expect[op.seq].fault;
  ref_op next = stf_store(faulting ? stf_clean_kind() : STF_HIGH_PMP, STF_HOLD, 0);
  int entry = -1;
  int refetched_entry = -1;
  longint unsigned handshake = 0;
  longint unsigned planned = 0;
  longint unsigned flushed = 0;
  bit released = 0;

  // S in the ROB, then released, then the flush
  for (int n = 0; n < 400 && flushed == 0; n++) begin
    @(negedge clk);
    if (!released)
      for (int i = 0; i < 256; i++)
      if (u_rob.rob[i] != null && u_rob.rob[i].op == op && !u_rob.rob[i].killed) begin
        entry = u_rob.rob[i].sq_idx;
        u_rob.rob[i].ready_edge = cycle;
        released = 1;
      end
    if (released && handshake == 0 && sta_issue_valid && sta_issue_ready && u_rob.sta_offer != null &&
        u_rob.sta_offer.op == op) begin
      handshake = cycle;
      planned   = handshake + offset;
    end
    if (planned != 0 && flush_valid && seq_of_rob(flush_rob_idx) == op.seq) flushed = cycle;
    if (planned != 0 && cycle + 1 == planned) begin
      flush_request_seq = op.seq;
      flush_request = 1;
    end
  end
  flush_request = 0;
  check(
      flushed != 0 && flushed == planned, $sformatf(
      "%s: handshake in cycle %0d, flush in %0d, planned for %0d", name, handshake, flushed, planned
      ));
  if (flushed == planned && planned != 0) stf_flush_hits[faulting][offset]++;
  if (skip) begin
    if (u_rob.next_seq == op.seq) u_rob.next_seq = op.seq + 1;
    stf_expect[op.seq].skipped = 1;
  end
  op.issue_delay   = 1;
  next.issue_delay = 1;
  for (int n = 0; n < 400 && refetched_entry < 0; n++) begin
    @(negedge clk);
    for (int i = 0; i < 256; i++)
    if (u_rob.rob[i] != null && u_rob.rob[i].op == (skip ? next : op) && !u_rob.rob[i].killed)
      refetched_entry = u_rob.rob[i].sq_idx;
  end
  check(refetched_entry == entry, $sformatf(
        "%s: S held SQ entry %0d, its successor took %0d", name, entry, refetched_entry));
  for (int i = 0; i < 256; i++)
    if (u_rob.rob[i] != null && u_rob.rob[i].op == blocker && !u_rob.rob[i].killed)
      u_rob.rob[i].ready_edge = cycle;
  wait_idle(name);
endtask

task automatic stf_flush_sweep();
  stf_kind_e kinds[8] = '{
      STF_CLEAN,
      STF_CLEAN_LINE_CROSS,
      STF_CLEAN_IO,
      STF_HIGH_PMP,
      STF_LOW_PMP,
      STF_IO_MISALIGNED,
      STF_IO_DENIED_PUT,
      STF_HIGH_NO_PMA
  };
  issue_gap_pct = 0;
  // The pages of the swept stores in the DTLB
  void'(load(STF_PAGE_VA, 8, 0, 1, 0));
  void'(load(IO_VA + 'h500, 8, 0, 1, 0));
  void'(load(EDGE_VA + 'ha000, 8, 0, 1, 0));
  wait_idle("warming the pages of the flush sweep");
  foreach (kinds[k])
    for (int offset = 1; offset <= 5; offset++)
      for (int skip = 0; skip < 2; skip++) stf_flush_case(kinds[k], offset, skip != 0);
  issue_gap_pct = 20;
endtask

// TEST
task automatic test_store_faults();
  // verilator no_inline_task
  int unsigned both_ways = 0;
  int unsigned clean_after_fault = 0;
  int unsigned fault_after_clean = 0;
  int unsigned outcome[STF_KINDS][2];  // by kind: trapped or committed as expected
  stf_map();
  u_apb.irq_allowed = 1;
  stf_watch = 1;
  stf_each_kind(3);
  stf_dtlb_misses(2);
  stf_poison(4);
  stf_reuse(900);
  stf_flush_sweep();
  stf_watch = 0;

  // Every store trapped with its own cause and tval or committed, unless a flush took it out
  foreach (stf_expect[seq]) begin
    stf_expect_t expected = stf_expect[seq];
    bit trapped = u_rob.trap_cause.exists(seq);
    if (expected.skipped) continue;
    if (expected.fault) begin
      check(
          trapped && u_rob.trap_cause[seq] == expected.cause && u_rob.trap_tval[seq] == expected.tval,
          $sformatf(
          "%s (%s): trapped %b with cause %0d tval %h, expected cause %0d tval %h",
          program_ops[seq].text(),
          stf_kind_name(
              expected.kind
          ),
          trapped,
          trapped ? u_rob.trap_cause[seq] : 0,
          trapped ? u_rob.trap_tval[seq] : 0,
          expected.cause,
          expected.tval
          ));
      if (trapped) outcome[expected.kind][0]++;
    end else begin
      check(u_rob.committed.exists(seq) && !trapped, $sformatf(
            "%s (%s): committed %b trapped %b, expected a commit",
            program_ops[seq].text(),
            stf_kind_name(
                expected.kind
            ),
            u_rob.committed.exists(
                seq
            ),
            trapped
            ));
      if (u_rob.committed.exists(seq)) outcome[expected.kind][1]++;
    end
  end
  for (int kind = 0; kind < STF_KINDS; kind++) begin
    int unsigned seen = outcome[kind][0] + outcome[kind][1];
    $display("store faults: %s %0d as expected", stf_kind_name(stf_kind_e'(kind)), seen);
    check(seen >= 10, $sformatf(
          "store kind %s reached its outcome only %0d times", stf_kind_name(stf_kind_e'(kind)), seen
          ));
  end
  for (int i = 0; i < SQ_DEPTH; i++) begin
    clean_after_fault += stf_clean_after_fault[i];
    fault_after_clean += stf_fault_after_clean[i];
    if (stf_clean_after_fault[i] > 0 && stf_fault_after_clean[i] > 0) both_ways++;
  end
  $display(
      "store faults: %0d SQ entries written by a clean pass after a faulting one and the reverse, %0d and %0d passes",
      both_ways, clean_after_fault, fault_after_clean);
  $display(
      "store faults: %0d head reports checked, %0d st_done checked, %0d with a poisoned base, %0d at the head",
      stf_reports, stf_done_checked, stf_poison_done, stf_poison_heads);
  $display("store faults: DTLB misses reached on the low half %0d, high half %0d, both %0d",
           stf_miss_cases[0], stf_miss_cases[1], stf_miss_cases[2]);
  // Each kind is assigned as a string, because Verilator pads the shorter literal of a conditional with spaces.
  for (int faulting = 0; faulting < 2; faulting++)
    for (int offset = 1; offset <= 5; offset++) begin
      string kind = "clean";
      if (faulting) kind = "faulting";
      $display("store faults: flush at handshake + %0d of a %s store, %0d rounds", offset, kind,
               stf_flush_hits[faulting][offset]);
      check(stf_flush_hits[faulting][offset] >= 4, $sformatf(
            "flush at handshake + %0d of a %s store reached %0d times",
            offset,
            kind,
            stf_flush_hits[faulting][offset]
            ));
    end
  check(both_ways == SQ_DEPTH, $sformatf(
        "only %0d of %0d SQ entries saw a clean pass after a faulting one and the reverse",
        both_ways,
        SQ_DEPTH
        ));
  check(stf_reports >= 300, $sformatf("only %0d head fault reports of stores", stf_reports));
  check(stf_poison_heads == 4, $sformatf(
        "a store with a poisoned base stood at the head in %0d of 4 rounds", stf_poison_heads));
  foreach (stf_miss_cases[i])
    check(stf_miss_cases[i] >= 4, $sformatf(
          "DTLB miss case %0d reached %0d times", i, stf_miss_cases[i]));
  drain_and_compare();
endtask
