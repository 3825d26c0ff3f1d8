// FENCE DONE AND THE HEAD CONVENTION
// rob_head_i is the head before the commits of its cycle, so an op behind commits of cycle c
// arrives at the head in c+1. Outputs that act on the head are timed from that arrival.
localparam int FENCE_DONE_DELAY = 2;  // arrival to op_done of a fence done at once
localparam int REPORT_DELAY_MIN = 2;  // a registered report from the registered head
localparam int WAITING_WRITE_GRANT = 150;  // keeps committed stores in the store buffer

typedef struct {
  lcr_op_e op;
  int seq;  // program position, -1 for a wrong-path op
  bit [3:0] pred;
  bit [3:0] succ;
  bit tso;
  bit fence_i;
  lq_idx_t lq_idx;
  longint unsigned dispatch;
  longint unsigned issue;  // first load issue
  longint unsigned arrival;  // first cycle after dispatch in which rob_head_i names it
  int commits_before;  // LQ and SQ commits of the cycle before the arrival
  int head_step;  // distance the head moved into the arrival
  int undrained;  // older committed store lines not yet drained at the arrival
  int buffered;  // store buffer entries in use at the arrival
  longint unsigned done;  // op_done, or first request or report
  longint unsigned killed;  // cycle of the flush that killed it
} head_op_t;

head_op_t head_ops[int];  // by ROB index, from dispatch until the index is taken again
head_op_t head_ops_before[int];  // by program position, once its index was taken again
bit head_watch = 0;
rob_idx_t watch_prev_head;
int watch_prev_commits;

// Counters by name, printed at the end of a test
int unsigned head_counts[string];

function automatic void head_count(string name);
  head_counts[name] = head_counts.exists(name) ? head_counts[name] + 1 : 1;
endfunction

function automatic int unsigned head_count_of(string name);
  return head_counts.exists(name) ? head_counts[name] : 0;
endfunction

typedef struct {
  bit [3:0] pred;
  bit [3:0] succ;
  bit tso;
  bit fence_i;
} fence_kind_t;

function automatic fence_kind_t kind_of(head_op_t op);
  return '{op.pred, op.succ, op.tso, op.fence_i};
endfunction

function automatic bit fence_at_once(fence_kind_t kind);
  return !((kind.pred[FENCE_W_BIT] && kind.succ[FENCE_R_BIT] && !kind.tso) || kind.fence_i);
endfunction

function automatic bit fence_holds_loads(fence_kind_t kind);
  return kind.succ[FENCE_R_BIT] || kind.tso;
endfunction

function automatic string fence_name(bit [3:0] pred, bit [3:0] succ, bit tso, bit fence_i);
  string bits = "iorw";
  string p = "";
  string s = "";
  if (fence_i) return "fence.i";
  if (tso) return "fence.tso";
  for (int b = 3; b >= 0; b--) begin
    if (pred[b]) p = {p, bits.substr(3 - b, 3 - b)};
    if (succ[b]) s = {s, bits.substr(3 - b, 3 - b)};
  end
  return $sformatf("fence %s,%s", (p == "") ? "0" : p, (s == "") ? "0" : s);
endfunction

function automatic bit younger_at(int a, int b, rob_idx_t head);
  return rob_idx_t'(a - head) > rob_idx_t'(b - head);
endfunction

// Committed store lines not yet drained, by the rule of the ROB model's drain check
function automatic int undrained_lines();
  int count = 0;
  foreach (u_rob.pending_lines[line]) begin
    bit owned = dir_state(line) inside {MESI_E, MESI_M} && !acquire_open.exists(line);
    bit left = line_left_edge.exists(line) && line_left_edge[line] > u_rob.pending_lines[line];
    if (!owned && !left) count++;
  end
  return count;
endfunction

function automatic int store_buffer_entries();
`ifndef LCR_GATES
  return $countones(u_dut.u_perf_probe.csb_valid);
`else
  return 0;
`endif
endfunction

function automatic string head_op_text(int idx);
  head_op_t op = head_ops[idx];
  if (op.op == OP_FENCE)
    return $sformatf("ROB %0d %s", idx, fence_name(op.pred, op.succ, op.tso, op.fence_i));
  return $sformatf("ROB %0d %s", idx, op.op.name());
endfunction

function automatic bit head_op_live(int idx);
  return head_ops.exists(idx) && head_ops[idx].killed == 0;
endfunction

always @(negedge clk) begin
  if (!rst_n) head_ops.delete();
  else if (head_watch) begin
    automatic int lq_k = 0;

    // Flush, relative to the head of its cycle
    if (flush_valid)
      foreach (head_ops[idx])
      if (head_ops[idx].killed == 0 && !younger_at(flush_rob_idx, idx, rob_head))
        head_ops[idx].killed = cycle;

    // Arrival at the head
    if (head_op_live(
            rob_head
        ) && head_ops[rob_head].arrival == 0 && cycle > head_ops[rob_head].dispatch) begin
      head_ops[rob_head].arrival = cycle;
      head_ops[rob_head].commits_before = watch_prev_commits;
      head_ops[rob_head].head_step = int'(rob_idx_t'(rob_head - watch_prev_head));
      head_ops[rob_head].undrained = undrained_lines();
      head_ops[rob_head].buffered = store_buffer_entries();
    end

    // Fence and atomic done
    if (op_done_valid && head_op_live(op_done.rob_idx) && op_done.kind != DONE_VECTOR) begin
      automatic int idx = op_done.rob_idx;
      automatic head_op_t op = head_ops[idx];
      if (op.arrival == 0) fail($sformatf("%s done before rob_head_i named it", head_op_text(idx)));
      else if (op_done.kind == DONE_FENCE) begin
        automatic string name = fence_name(op.pred, op.succ, op.tso, op.fence_i);
        automatic int delay = int'(cycle - op.arrival);
        check(op.op == OP_FENCE, $sformatf("fence done for %s", head_op_text(idx)));
        if (fence_at_once(kind_of(op)))
          check(delay == FENCE_DONE_DELAY, $sformatf(
                "%s done %0d cycles after rob_head_i first named it in cycle %0d, expected %0d",
                head_op_text(
                    idx
                ),
                delay,
                op.arrival,
                FENCE_DONE_DELAY
                ));
        else
          check(delay >= 1, $sformatf(
                "%s done in cycle %0d, in which rob_head_i first named it", head_op_text(idx), cycle
                ));
        head_count($sformatf("%s done %0d after arrival", name, delay));
      end else
        check(cycle >= op.arrival + 1, $sformatf(
              "%s done in cycle %0d, in which rob_head_i first named it", head_op_text(idx), cycle
              ));
      head_ops[idx].done = cycle;
    end

    // Younger loads wait for a fence with successor R and for FENCE.TSO
    for (int p = 0; p < LD_PIPES; p++) begin
      if (!ld_wb_valid[p] || !head_op_live(ld_wb[p].rob_idx)) continue;
      foreach (head_ops[idx]) begin
        automatic head_op_t fence = head_ops[idx];
        if (fence.op != OP_FENCE || fence.killed != 0 || !fence_holds_loads(kind_of(fence)))
          continue;
        if (!younger_at(ld_wb[p].rob_idx, idx, rob_head)) continue;
        if (fence.done != 0 && fence.done < cycle) continue;
        fail($sformatf(
             "pipe %0d: load ROB %0d wrote back before the op_done of the older %s",
             p,
             ld_wb[p].rob_idx,
             head_op_text(
                 idx
             )
             ));
      end
    end

    // Non-speculative request and head fault report
    if (nonspec_req) begin
      check(nonspec_rob_idx == rob_head, $sformatf(
            "non-speculative request for ROB %0d while rob_head_i names %0d",
            nonspec_rob_idx,
            rob_head
            ));
      if (head_op_live(nonspec_rob_idx) && head_ops[nonspec_rob_idx].done == 0) begin
        automatic head_op_t op = head_ops[nonspec_rob_idx];
        check(op.arrival != 0 && cycle >= op.arrival + 1, $sformatf(
              "%s requested in cycle %0d, before the LSU registered it as the head",
              head_op_text(
                  nonspec_rob_idx
              ),
              cycle
              ));
        head_ops[nonspec_rob_idx].done = cycle;
        if (op.arrival != 0)
          head_count($sformatf("%s request %0d after arrival", op.op.name(), cycle - op.arrival));
      end
    end
    if (head_fault_valid) begin
      check(head_fault.rob_idx == rob_head || head_fault.rob_idx == watch_prev_head, $sformatf(
            "head fault report for ROB %0d while rob_head_i names %0d", head_fault.rob_idx, rob_head
            ));
      if (head_op_live(head_fault.rob_idx) && head_ops[head_fault.rob_idx].done == 0) begin
        automatic head_op_t op = head_ops[head_fault.rob_idx];
        check(op.arrival != 0 && cycle >= op.arrival + REPORT_DELAY_MIN, $sformatf(
              "head fault report for %s in cycle %0d, within two cycles of its arrival",
              head_op_text(
                  head_fault.rob_idx
              ),
              cycle
              ));
        head_ops[head_fault.rob_idx].done = cycle;
        if (op.arrival != 0)
          head_count($sformatf("%s fault report %0d after arrival", op.op.name(), cycle - op.arrival
                     ));
      end
    end

    // First issue of a load, found by its LQ index
    for (int p = 0; p < LD_PIPES; p++) begin
      if (!(ld_issue_valid[p] && ld_issue_ready[p])) continue;
      foreach (head_ops[idx])
      if (head_ops[idx].op == OP_LOAD && head_ops[idx].killed == 0 && head_ops[idx].issue == 0 &&
            head_ops[idx].lq_idx == ld_issue[p].lq_idx)
        head_ops[idx].issue = cycle;
    end

    // Dispatch, which a flush in the same cycle voids
    if (disp_ready && !flush_valid) begin
      for (int k = 0; k < DISPATCH_W; k++) begin
        automatic head_op_t op;
        if (!disp[k].valid) continue;
        op = '{
            op: disp[k].op,
            seq: seq_at_dispatch(disp[k].rob_idx),
            pred: disp[k].fence_pred,
            succ: disp[k].fence_succ,
            tso: disp[k].fence_tso,
            fence_i: disp[k].fence_i,
            lq_idx: '0,
            dispatch: cycle,
            issue: 0,
            arrival: 0,
            commits_before: 0,
            head_step: 0,
            undrained: 0,
            buffered: 0,
            done: 0,
            killed: 0
        };
        if (disp[k].op inside {OP_LOAD, OP_VLOAD}) op.lq_idx = disp_lq_idx[lq_k++];
        if (head_ops.exists(disp[k].rob_idx) && head_ops[disp[k].rob_idx].seq >= 0)
          head_ops_before[head_ops[disp[k].rob_idx].seq] = head_ops[disp[k].rob_idx];
        head_ops[disp[k].rob_idx] = op;
      end
    end

    watch_prev_head = rob_head;
    watch_prev_commits = int'(commit_lq_cnt) + int'(commit_sq_cnt);
  end
end

// Younger loads issued three or more cycles before the fence's op_done, which the hold kept back
function automatic int loads_held_by(int fence_idx);
  int count = 0;
  head_op_t fence = head_ops[fence_idx];
  foreach (head_ops[idx]) begin
    head_op_t load = head_ops[idx];
    bit younger = load.dispatch >= fence.dispatch && rob_idx_t'(idx - fence_idx) inside {[1 : 127]};
    if (load.op == OP_LOAD && younger && load.issue != 0 && load.issue + 3 <= fence.done) count++;
  end
  return count;
endfunction

// Program position of an op that the ROB model offers, whose group takes indices from its tail
function automatic int seq_at_dispatch(rob_idx_t idx);
  int at = int'(rob_idx_t'(idx - u_rob.tail));
  if (!u_rob.group_valid || at >= u_rob.group_entries.size()) return -1;
  if (u_rob.group_entries[at].wrong_path) return -1;
  return u_rob.group_entries[at].op.seq;
endfunction

// The last dispatch of a program op
function automatic bit watched(ref_op op, output head_op_t found, output int idx);
  longint unsigned at = 0;
  idx = -1;
  foreach (head_ops[i])
  if (head_ops[i].seq == op.seq && head_ops[i].dispatch >= at) begin
    found = head_ops[i];
    at = found.dispatch;
    idx = i;
  end
  if (idx >= 0) return 1;
  if (!head_ops_before.exists(op.seq)) return 0;
  found = head_ops_before[op.seq];
  return 1;
endfunction

function automatic void print_head_counts(string test);
  foreach (head_counts[name]) $display("%s: %s: %0d", test, name, head_counts[name]);
endfunction

// FENCE DONE
localparam int FENCE_KINDS = 12;

function automatic fence_kind_t fence_kind(int k);
  case (k)
    0: return '{4'b0011, 4'b0011, 0, 0};  // rw,rw
    1: return '{4'b0001, 4'b0010, 0, 0};  // w,r
    2: return '{4'b0001, 4'b0011, 0, 0};  // w,rw
    3: return '{4'b1111, 4'b1111, 0, 0};  // iorw,iorw
    4: return '{4'b0000, 4'b0000, 0, 1};  // fence.i
    5: return '{4'b0001, 4'b0001, 0, 0};  // w,w
    6: return '{4'b0011, 4'b0001, 0, 0};  // rw,w
    7: return '{4'b0011, 4'b0011, 1, 0};  // fence.tso
    8: return '{4'b0010, 4'b0010, 0, 0};  // r,r
    9: return '{4'b0010, 4'b0011, 0, 0};  // r,rw
    10: return '{4'b0010, 4'b0001, 0, 0};  // r,w
    default: return '{4'b0100, 4'b1000, 0, 0};  // o,i
  endcase
endfunction

typedef enum int {
  ALONE,
  BEHIND_COMMITS,
  STORES_WAITING,
  BUFFER_FULL
} fence_case_e;

// Loads and stores of lines that the warm-up brought in, stores to lines held in M
function automatic void warm_loads(longint unsigned hot[$], int count, int delay);
  for (int n = 0; n < count; n++)
  void'(load(hot[urange(0, hot.size()-1)] + 8 * urange(0, 7), 8, 0, delay, 0));
endfunction

function automatic void warm_stores(longint unsigned owned[$], int count);
  for (int n = 0; n < count; n++)
  void'(store(owned[urange(0, owned.size()-1)] + 8 * urange(0, 7), 8, {$urandom, $urandom}, 0, 0));
endfunction

task automatic fence_round(fence_kind_t kind, fence_case_e which, longint unsigned hot[$],
                           longint unsigned owned[$]);
  longint unsigned waiting[$];
  string name = fence_name(kind.pred, kind.succ, kind.tso, kind.fence_i);
  ref_op fence_op;
  int idx;
  head_op_t op;

  // Older ops
  case (which)
    ALONE: ;
    BEHIND_COMMITS: begin
      void'(load(hot[urange(0, hot.size()-1)], 8, 0, 24, 0));
      warm_loads(hot, 3, 1);
      warm_stores(owned, 2);
    end
    default: begin
      int count = (which == BUFFER_FULL) ? CSB_DEPTH + 4 : 3;
      for (int n = 0; n < count; n++) begin
        waiting.push_back(fresh_line());
        void'(store(waiting[$] + 8 * urange(0, 7), 8, {$urandom, $urandom}, urange(0, 2), 0));
      end
      // The stores commit and move into the store buffer while this load waits
      void'(load(hot[urange(0, hot.size()-1)], 8, 0, 40, 0));
    end
  endcase

  // The fence, then younger loads that issue at once and a younger store
  fence_op = fence(kind.pred, kind.succ, kind.tso, kind.fence_i);
  fence_op.gap = (which == ALONE) ? urange(0, 2) : 0;
  warm_loads(hot, 3, 0);
  if (waiting.size() > 0) void'(load(waiting[0], 8, 0, 0, 0));
  warm_stores(owned, 1);
  wait_idle($sformatf("%s, case %s", name, which.name()));

  if (!watched(fence_op, op, idx) || idx < 0) begin
    fail($sformatf("%s, case %s: the fence was not seen at dispatch", name, which.name()));
    return;
  end
  case (which)
    ALONE:
    if (op.commits_before == 0 && op.undrained == 0 && op.buffered == 0)
      head_count({name, " alone"});
    BEHIND_COMMITS: if (op.commits_before > 0) head_count({name, " behind commits"});
    STORES_WAITING:
    if (op.buffered > 0 && op.undrained > 0) head_count({name, " with stores waiting"});
    default:
    if (op.buffered == CSB_DEPTH && op.undrained > CSB_DEPTH)
      head_count({name, " with committed stores in the SQ"});
  endcase
  if (fence_holds_loads(kind) && loads_held_by(idx) > 0) head_count({name, " held younger loads"});
endtask

task automatic test_fence_done(int rounds);
  // verilator no_inline_task
  longint unsigned hot  [$];
  longint unsigned owned[$];
  map_sv39();
  commit_width_pct = 100;
  u_l2.grant_latency_m = WAITING_WRITE_GRANT;
  for (int i = 0; i < 8; i++) hot.push_back(lines[i]);
  for (int i = 8; i < 16; i++) owned.push_back(lines[i]);
  foreach (hot[i]) void'(load(hot[i], 8, 0, 0, 0));
  foreach (owned[i]) void'(store(owned[i], 8, {$urandom, $urandom}, 0, 0));
  void'(fence(4'b0011, 4'b0011));
  wait_idle("warming up");
  head_watch = 1;

  for (int round = 0; round < rounds; round++) begin
    for (int k = 0; k < FENCE_KINDS; k++) begin
      for (int which = ALONE; which <= BUFFER_FULL; which++) begin
        // The store buffer is empty before a fence alone
        if (which == ALONE) begin
          void'(fence(4'b0011, 4'b0011));
          wait_idle("draining");
          repeat (urange(0, 3)) @(posedge clk);
        end
        fence_round(fence_kind(k), fence_case_e'(which), hot, owned);
      end
    end
  end
  head_watch = 0;
  print_head_counts("fence done");

  for (int k = 0; k < FENCE_KINDS; k++) begin
    fence_kind_t kind = fence_kind(k);
    string name = fence_name(kind.pred, kind.succ, kind.tso, kind.fence_i);
    check(head_count_of({name, " alone"}) > 0, $sformatf("%s never reached the head alone", name));
    check(head_count_of({name, " behind commits"}) > 0, $sformatf(
          "%s never reached the head in the cycle after commits", name));
    check(head_count_of({name, " with stores waiting"}) > 0, $sformatf(
          "%s never reached the head with older stores in the store buffer", name));
    check(head_count_of({name, " with committed stores in the SQ"}) > 0, $sformatf(
          "%s never reached the head with committed stores waiting in the SQ", name));
    if (fence_holds_loads(kind))
      check(head_count_of({name, " held younger loads"}) > 0, $sformatf(
            "%s never had a younger load issued three cycles before its op_done", name));
  end
  u_l2.grant_latency_m = -1;
  drain_and_compare();
endtask

// HEAD MOVES WITH COMMITS
typedef enum int {
  AT_FENCE_WW,
  AT_FENCE_RR,
  AT_FENCE_TSO,
  AT_FENCE_RWRW,
  AT_AMO,
  AT_LR_SC,
  AT_IO_LOAD,
  AT_IO_STORE,
  AT_LOAD_FAULT,
  AT_STORE_FAULT
} head_target_e;

typedef struct {
  int loads;
  int stores;
  int nops;
} head_burst_t;

// Older loads and stores, and NOPs between them and the op at the head
localparam int HEAD_BURSTS = 7;

function automatic head_burst_t head_burst(int b);
  case (b)
    0: return '{4, 2, 0};
    1: return '{1, 0, 0};
    2: return '{0, 1, 0};
    3: return '{2, 1, 1};
    4: return '{3, 0, 2};
    5: return '{4, 2, 2};
    default: return '{0, 0, 0};
  endcase
endfunction

localparam string SC_AFTER_LR = "SC after its LR";

function automatic void count_arrival(string name, ref_op op);
  int idx;
  head_op_t at;
  if (!watched(op, at, idx)) begin
    fail($sformatf("%s: %s was not seen at dispatch", name, op.text()));
    return;
  end
  if (at.arrival == 0) begin
    fail($sformatf("%s: rob_head_i never named %s", name, op.text()));
    return;
  end
  if (at.commits_before > 0) head_count({name, " after commits"});
  if (at.commits_before == COMMIT_LQ_W + COMMIT_SQ_W)
    head_count({name, " after four loads and two stores"});
  if (at.commits_before > 0 && at.head_step > at.commits_before)
    head_count({name, " after commits and NOPs"});
endfunction

task automatic head_round(head_target_e target, head_burst_t burst, longint unsigned hot[$],
                          longint unsigned owned[$], int round);
  ref_op first;
  ref_op second = null;
  longint unsigned word = owned[urange(0, owned.size()-1)] + 8 * urange(0, 7);
  string name = target.name();

  // Older ops, all written back or done before the slow first load, so they commit in one cycle
  if (burst.loads > 0) void'(load(hot[urange(0, hot.size()-1)], 8, 0, 24, 0));
  warm_loads(hot, burst.loads - 1, 1);
  warm_stores(owned, burst.stores);

  case (target)
    AT_FENCE_WW: first = fence(4'b0001, 4'b0001);
    AT_FENCE_RR: first = fence(4'b0010, 4'b0010);
    AT_FENCE_TSO: first = fence(4'b0011, 4'b0011, 1);
    AT_FENCE_RWRW: first = fence(4'b0011, 4'b0011);
    AT_AMO: first = amo(AMO_ADD, word, 8, {$urandom, $urandom});
    AT_LR_SC: begin
      first  = lr(word, 8);
      second = sc(word, 8, {$urandom, $urandom});
    end
    AT_IO_LOAD: first = load(IO_VA + 8 * (round % 64), 8);
    AT_IO_STORE: first = store(IO_VA + 8 * (round % 64), 8, {$urandom, $urandom});
    AT_LOAD_FAULT: first = load(FAULT_VA + 64 * (round % 64), 8);  // not mapped
    default:
    first = store(FAULT_VA + 'h1000 + 8 * (round % 64), 8, {$urandom, $urandom});  // read-only
  endcase
  first.gap = burst.nops;
  if (second != null) second.gap = burst.nops;
  warm_loads(hot, 2, 0);
  wait_idle(
      $sformatf(
      "%s after %0d loads, %0d stores and %0d NOPs", name, burst.loads, burst.stores, burst.nops));

  count_arrival(name, first);
  if (second != null) count_arrival(SC_AFTER_LR, second);
endtask

task automatic test_head_commit(int rounds);
  // verilator no_inline_task
  longint unsigned hot[$];
  longint unsigned owned[$];
  string names[$];
  map_sv39();
  commit_width_pct = 100;
  for (int i = 0; i < 8; i++) hot.push_back(lines[i]);
  for (int i = 8; i < 16; i++) owned.push_back(lines[i]);
  foreach (hot[i]) void'(load(hot[i], 8, 0, 0, 0));
  foreach (owned[i]) void'(store(owned[i], 8, {$urandom, $urandom}, 0, 0));
  void'(fence(4'b0011, 4'b0011));
  wait_idle("warming up");
  head_watch = 1;

  for (int round = 0; round < rounds; round++)
    for (int t = AT_FENCE_WW; t <= AT_STORE_FAULT; t++)
      for (int b = 0; b < HEAD_BURSTS; b++)
        head_round(head_target_e'(t), head_burst(b), hot, owned, round * HEAD_BURSTS + b);
  head_watch = 0;
  print_head_counts("head commit");

  for (int t = AT_FENCE_WW; t <= AT_STORE_FAULT; t++) begin
    head_target_e target = head_target_e'(t);
    names.push_back(target.name());
  end
  names.push_back(SC_AFTER_LR);
  foreach (names[i]) begin
    check(head_count_of({names[i], " after commits"}) > 0, $sformatf(
          "%s never reached the head in the cycle after commits", names[i]));
    if (names[i] != SC_AFTER_LR)
      check(head_count_of({names[i], " after four loads and two stores"}) > 0, $sformatf(
            "%s never reached the head after four loads and two stores committed in one cycle",
            names[i]
            ));
    check(head_count_of({names[i], " after commits and NOPs"}) > 0, $sformatf(
          "%s never reached the head over NOPs behind commits", names[i]));
  end
  drain_and_compare();
endtask
