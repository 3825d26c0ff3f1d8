// Unit testbench of the load queue with its replay controller, and the fault tracker.
module tb_lcr_lq;
  import lcr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_CYCLES = 60_000;
  localparam int unsigned STALL_LIMIT = 3_000;  // cycles without a commit or flush while work is pending
  localparam int unsigned ROB_WINDOW = 240;
  localparam int unsigned SRC_W = 3;
  localparam int unsigned COMMIT_CNT_W = $clog2(COMMIT_LQ_W + 1);
  localparam int unsigned STAGES = 5;  // L0 to L4, the result in L4
  localparam int unsigned HOT_LINES = 6;
  localparam logic [LINE_ADDR_W-1:0] LINE_BASE = LINE_ADDR_W'(56'h00_0000_8001_2340 >> LINE_OFF_W);
  localparam int unsigned WAKE_POOL = 8;  // SQ indices used as wake tags
  localparam int unsigned MSHR_POOL = 4;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // LOAD QUEUE PORTS
  lcr_disp_t        [  DISPATCH_W-1:0]            disp;
  logic                                           disp_fire;
  sq_idx_t          [  DISPATCH_W-1:0]            sq_tail_at_slot;
  lq_idx_t          [  DISPATCH_W-1:0]            lq_alloc_idx;
  logic             [  DISPATCH_W-1:0]            lq_alloc_valid;
  logic             [    LQ_CNT_W-1:0]            lq_free;
  logic             [    LD_PIPES-1:0]            issue_valid;
  lq_idx_t          [    LD_PIPES-1:0]            issue_lq_idx;
  lq_idx_t          [    LD_PIPES-1:0]            rd_idx;
  rob_idx_t         [    LD_PIPES-1:0]            rd_rob_idx;
  lcr_op_e          [    LD_PIPES-1:0]            rd_op;
  lcr_size_e        [    LD_PIPES-1:0]            rd_size;
  logic             [    LD_PIPES-1:0]            rd_zero_ext;
  sq_idx_t          [    LD_PIPES-1:0]            rd_sq_tail;
  va_t              [    LD_PIPES-1:0]            rd_va;
  pa_t              [    LD_PIPES-1:0]            rd_pa;
  logic             [    LD_PIPES-1:0]            rd_pa_valid;
  logic             [    LD_PIPES-1:0]            pa_wr_valid;
  lq_idx_t          [    LD_PIPES-1:0]            pa_wr_lq_idx;
  va_t              [    LD_PIPES-1:0]            pa_wr_va;
  pa_t              [    LD_PIPES-1:0]            pa_wr_pa;
  logic             [    LD_PIPES-1:0]            pa_wr_ok;
  lcr_ld_result_t   [    LD_PIPES-1:0]            ld_result;
  logic             [    LD_PIPES-1:0][SRC_W-1:0] ld_result_src;
  lcr_wake_t                                      wake;
  lcr_replay_pick_t [    LD_PIPES-1:0]            replay_pick;
  logic                                           probe_mark_valid;
  logic             [ LINE_ADDR_W-1:0]            probe_mark_line;
  rob_idx_t                                       rob_head;
  logic             [COMMIT_CNT_W-1:0]            commit_lq_cnt;
  logic                                           flush_valid;
  rob_idx_t                                       flush_rob_idx;
  logic             [    LQ_DEPTH-1:0]            kill;
  logic                                           head_valid;
  lq_idx_t                                        head_idx;
  rob_idx_t                                       head_rob_idx;
  logic                                           head_done;
  logic                                           head_faulted;
  logic             [    LQ_DEPTH-1:0]            entry_issued;
  logic             [    LQ_DEPTH-1:0]            entry_done;
  logic             [    LQ_DEPTH-1:0]            entry_poisoned;
  logic             [    LQ_DEPTH-1:0][SRC_W-1:0] entry_src;
  logic             [    LQ_DEPTH-1:0]            entry_mark;

  // FAULT TRACKER PORTS
  logic             [  DISPATCH_W-1:0]            sq_alloc_valid;
  sq_idx_t          [  DISPATCH_W-1:0]            sq_alloc_idx;
  logic             [    SQ_DEPTH-1:0]            sq_kill;
  xword_t           [    LD_PIPES-1:0]            ld_tval;
  logic                                           st_fault_valid;
  sq_idx_t                                        st_fault_sq_idx;
  lcr_cause_e                                     st_fault_cause;
  xword_t                                         st_fault_tval;
  logic                                           sq_head_valid;
  sq_idx_t                                        sq_head_idx;
  rob_idx_t                                       sq_head_rob;
  logic                                           sq_head_addr_done;
  logic                                           vec_fault_valid;
  rob_idx_t                                       vec_fault_rob;
  lcr_cause_e                                     vec_fault_cause;
  xword_t                                         vec_fault_tval;
  logic             [        VL_W-1:0]            vec_fault_vstart;
  logic                                           head_fault_valid;
  lcr_head_fault_t                                head_fault;

  lcr_lq dut_lq (
      .clk_i(clk),
      .rst_ni(rst_n),
      .disp_i(disp),
      .disp_fire_i(disp_fire),
      .sq_tail_at_slot_i(sq_tail_at_slot),
      .lq_alloc_idx_o(lq_alloc_idx),
      .lq_alloc_valid_o(lq_alloc_valid),
      .lq_free_o(lq_free),
      .issue_valid_i(issue_valid),
      .issue_lq_idx_i(issue_lq_idx),
      .rd_idx_i(rd_idx),
      .rd_replay_idx_i(rd_idx),
      .rd_rob_idx_o(rd_rob_idx),
      .rd_op_o(rd_op),
      .rd_size_o(rd_size),
      .rd_zero_ext_o(rd_zero_ext),
      .rd_sq_tail_o(rd_sq_tail),
      .rd_va_o(rd_va),
      .rd_pa_o(rd_pa),
      .rd_pa_valid_o(rd_pa_valid),
      .rd_split_high_o(),
      .pa_wr_valid_i(pa_wr_valid),
      .pa_wr_lq_idx_i(pa_wr_lq_idx),
      .pa_wr_va_i(pa_wr_va),
      .pa_wr_pa_i(pa_wr_pa),
      .pa_wr_ok_i(pa_wr_ok),
      .ld_result_i(ld_result),
      .ld_result_src_i(ld_result_src),
      .ld_result_fwd_idx_i('0),
      .l2_valid_i('0),
      .l2_lq_idx_i('0),
      .l3_load_i('0),
      .l3_done_i('0),
      .l3_fault_i('0),
      .l4_load_i('0),
      .ord_st_search_i('0),
      .ord_vec_search_i('0),
      .lr_check_valid_i(1'b0),
      .lr_check_line_i('0),
      .ordrep_valid_o(),
      .ordrep_rob_idx_o(),
      .vec_l2_valid_i('0),
      .vec_l2_lq_idx_i('0),
      .vec_l3_read_i('0),
      .vec_l3_line_i('0),
      .wake_i(wake),
      .replay_pick_o(replay_pick),
      .probe_mark_valid_i(probe_mark_valid),
      .probe_mark_line_i(probe_mark_line),
      .evict_mark_valid_i(1'b0),
      .evict_mark_line_i('0),
      .rob_head_i(rob_head),
      .commit_lq_cnt_i(commit_lq_cnt),
      .flush_valid_i(flush_valid),
      .flush_rob_idx_i(flush_rob_idx),
      .kill_o(kill),
      .head_valid_o(head_valid),
      .head_idx_o(head_idx),
      .head_rob_idx_o(head_rob_idx),
      .head_done_o(head_done),
      .head_faulted_o(head_faulted),
      .entry_issued_o(entry_issued),
      .entry_done_o(entry_done),
      .entry_poisoned_o(entry_poisoned),
      .entry_src_o(entry_src),
      .entry_mark_o(entry_mark)
  );

  lcr_fault dut_fault (
      .clk_i(clk),
      .rst_ni(rst_n),
      .lq_alloc_valid_i(lq_alloc_valid),
      .lq_alloc_idx_i(lq_alloc_idx),
      .sq_alloc_valid_i(sq_alloc_valid),
      .sq_alloc_idx_i(sq_alloc_idx),
      .lq_kill_i(kill),
      .sq_kill_i(sq_kill),
      .flush_valid_i(flush_valid),
      .flush_rob_idx_i(flush_rob_idx),
      .ld_result_i(ld_result),
      .ld_tval_i(ld_tval),
      .st_fault_valid_i(st_fault_valid),
      .st_fault_sq_idx_i(st_fault_sq_idx),
      .st_fault_cause_i(st_fault_cause),
      .st_fault_tval_i(st_fault_tval),
      .st_denied_valid_i(1'b0),
      .st_denied_sq_idx_i('0),
      .rob_head_i(rob_head),
      .lq_head_valid_i(head_valid),
      .lq_head_idx_i(head_idx),
      .lq_head_rob_idx_i(head_rob_idx),
      .lq_head_done_i(head_done),
      .lq_head_faulted_i(head_faulted),
      .sq_head_uncommitted_valid_i(sq_head_valid),
      .sq_head_uncommitted_idx_i(sq_head_idx),
      .sq_head_uncommitted_rob_idx_i(sq_head_rob),
      .sq_head_uncommitted_addr_done_i(sq_head_addr_done),
      .sq_head_cause_o(),
      .amo_fault_valid_i(1'b0),
      .amo_fault_rob_idx_i('0),
      .amo_fault_cause_i(CAUSE_NONE),
      .vec_fault_valid_i(vec_fault_valid),
      .vec_fault_rob_idx_i(vec_fault_rob),
      .vec_fault_cause_i(vec_fault_cause),
      .vec_fault_tval_i(vec_fault_tval),
      .vec_fault_vstart_i(vec_fault_vstart),
      .head_fault_valid_o(head_fault_valid),
      .head_fault_o(head_fault)
  );

  // REFERENCE MODEL OF THE LOAD QUEUE
  typedef struct {
    logic        valid;
    rob_idx_t    rob;
    lcr_op_e     op;
    lcr_size_e   size;
    logic        zero_ext;
    sq_idx_t     sq_tail;
    logic        va_known;
    va_t         va;
    pa_t         pa;
    logic        pa_valid;
    logic        issued;
    logic        inflight;
    logic        waiting;
    logic        ready;
    lcr_replay_e reason;
    logic [5:0]  tag;
    int          pipe;
    logic        done;
    logic        poisoned;
    logic        faulted;
    logic [2:0]  src;
    logic        mark;
  } lq_entry_t;

  lq_entry_t        lq           [LQ_DEPTH];
  int               lq_head;
  int               lq_tail;
  int               lq_count;
  lcr_replay_pick_t pick_q       [LD_PIPES];
  lcr_wake_t        wake_hist    [       4];  // events of cycles t-1 to t-4
  lcr_cause_e       lq_cause     [LQ_DEPTH];
  xword_t           lq_tval      [LQ_DEPTH];
  lcr_cause_e       sq_cause     [SQ_DEPTH];
  xword_t           sq_tval      [SQ_DEPTH];
  logic             report_valid;
  lcr_head_fault_t  report;

  // ROB, SQ AND PIPE MODELS OF THE TESTBENCH
  typedef enum {
    K_LOAD,
    K_VLOAD,
    K_STORE,
    K_OTHER
  } kind_e;

  typedef struct {
    rob_idx_t rob;
    kind_e    kind;
    int       lq_idx;
    int       sq_idx;
    int       ready_cycle;
    int       head_since;
  } instr_t;

  typedef struct {
    logic     valid;
    rob_idx_t rob;
    int       addr_cycle;
    logic     addr_done;
    logic     faulted;
  } sq_entry_t;

  typedef struct {
    logic valid;
    int   lq_idx;
  } stage_t;

  typedef struct {
    logic            valid;
    lcr_ld_outcome_e outcome;
    lcr_replay_e     reason;
    logic [5:0]      tag;
  } forced_t;

  instr_t rob_q[$];
  rob_idx_t next_rob;
  sq_entry_t sq[SQ_DEPTH];
  int sq_head;
  int sq_tail;
  int sq_count;
  stage_t pipe_stage[LD_PIPES][STAGES];
  int cycle;
  int last_progress;

  // Stimulus controls
  int p_dispatch;
  int p_issue;
  int p_commit;
  int p_flush;
  int p_replay;
  int p_fault;
  int p_poison;
  int p_event;
  int p_probe;
  int p_junk;
  int p_vload;
  int p_store;
  logic dispatch_on;
  logic loads_only;
  int group_slots;  // dispatch slots in use
  int alloc_list[$];  // LQ entries allocated in this cycle, in slot order
  forced_t forced[int];  // outcome of the next L3 pass of an entry
  lcr_wake_t event_at[int];  // wake events of a given cycle

  // Counters
  int unsigned checks;
  int unsigned errors;
  int unsigned cov_wake[16];
  int unsigned cov_window[5];
  int unsigned cov_window_reason[16];
  int unsigned cov_ecc_pick;
  int unsigned cov_ecc_mark_kept;  // correctable-error pick of a marked entry
  int unsigned cov_search_mark_cleared;  // marked search pick that lost its slot to one
  int unsigned cov_head_wake;
  int unsigned cov_flush;
  int unsigned cov_flush_dispatch;
  int unsigned cov_flush_result;
  int unsigned cov_flush_fault_write;
  int unsigned cov_flush_pa;
  int unsigned cov_flush_issue;
  int unsigned cov_flush_pick;
  int unsigned cov_flush_ecc;
  int unsigned cov_flush_commit;
  int unsigned cov_flush_head;
  int unsigned cov_flush_wrap;
  int unsigned cov_flush_event;
  int unsigned cov_report_lq;
  int unsigned cov_report_sq;
  int unsigned cov_report_vec;
  int unsigned cov_report_dropped;
  int unsigned cov_full;
  int unsigned cov_commit[5];
  int unsigned cov_mark;
  int unsigned cov_mark_same_pa;
  int unsigned cov_mark_old_pa;
  int unsigned cov_oldest;
  int unsigned cov_junk_full;
  int unsigned cov_two_picks;
  int unsigned cov_reset;
  int unsigned loads_committed;

  // HELPERS
  function automatic int wrap_lq(int idx);
    return (idx % int'(LQ_DEPTH) + int'(LQ_DEPTH)) % int'(LQ_DEPTH);
  endfunction

  function automatic int wrap_sq(int idx);
    return (idx % int'(SQ_DEPTH) + int'(SQ_DEPTH)) % int'(SQ_DEPTH);
  endfunction

  function automatic logic chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 40) $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic rob_idx_t rob_head_now();
    return rob_q.size() > 0 ? rob_q[0].rob : next_rob;
  endfunction

  function automatic logic at_or_younger(rob_idx_t a, rob_idx_t ref_idx, rob_idx_t head);
    return rob_idx_t'(a - head) >= rob_idx_t'(ref_idx - head);
  endfunction

  function automatic lq_entry_t empty_entry();
    lq_entry_t e;
    e.valid = 1'b0;
    e.rob = '0;
    e.op = OP_LOAD;
    e.size = SIZE_B;
    e.zero_ext = 1'b0;
    e.sq_tail = '0;
    e.va_known = 1'b0;
    e.va = '0;
    e.pa = '0;
    e.pa_valid = 1'b0;
    e.issued = 1'b0;
    e.inflight = 1'b0;
    e.waiting = 1'b0;
    e.ready = 1'b0;
    e.reason = RP_NONE;
    e.tag = '0;
    e.pipe = 0;
    e.done = 1'b0;
    e.poisoned = 1'b0;
    e.faulted = 1'b0;
    e.src = '0;
    e.mark = 1'b0;
    return e;
  endfunction

  // Event of a reason in one cycle; the immediate reasons need none
  function automatic logic wake_match(lcr_replay_e reason, logic [5:0] tag, lcr_wake_t ev);
    case (reason)
      RP_TLB: return ev.walk_done.valid && ev.walk_done.id == tag[WALK_ID_W-1:0];
      RP_WALK_FULL: return ev.walk_done.valid;
      RP_MSHR_FULL: return ev.mshr_freed;
      RP_MSHR: return ev.fill_valid && ev.fill_mshr == tag[MISS_WAKE_W-1:0];
      RP_STORE:
      return (ev.sq_data_valid[0] && ev.sq_data_idx[0] == tag[SQ_IDX_W-1:0]) ||
          (ev.sq_data_valid[1] && ev.sq_data_idx[1] == tag[SQ_IDX_W-1:0]) ||
          (ev.sq_leave_valid && ev.sq_leave_idx == tag[SQ_IDX_W-1:0]);
      RP_FENCE: return ev.fence_done;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic immediate(lcr_replay_e reason);
    return reason inside {RP_ECC, RP_BANK, RP_TAG};
  endfunction

  // Oldest ready entry bound to a pipe, from registered state
  function automatic int search(int p);
    int found = -1;
    for (int k = 0; k < lq_count; k++) begin
      int i = wrap_lq(lq_head + k);
      if (lq[i].valid && lq[i].ready && !lq[i].inflight && lq[i].pipe == p) begin
        if (found >= 0) begin
          cov_oldest++;
          break;
        end
        found = i;
      end
    end
    return found;
  endfunction

  function automatic int rob_find(rob_idx_t rob);
    foreach (rob_q[i]) if (rob_q[i].rob == rob) return i;
    return -1;
  endfunction

  task automatic model_reset();
    foreach (lq[i]) lq[i] = empty_entry();
    lq_head  = 0;
    lq_tail  = 0;
    lq_count = 0;
    foreach (pick_q[p]) pick_q[p] = '0;
    foreach (wake_hist[i]) wake_hist[i] = '0;
    foreach (lq_cause[i]) lq_cause[i] = CAUSE_NONE;
    foreach (sq_cause[i]) sq_cause[i] = CAUSE_NONE;
    report_valid = 1'b0;
    report = '0;
    rob_q.delete();
    foreach (sq[i]) sq[i] = '{default: '0};
    sq_head  = 0;
    sq_tail  = 0;
    sq_count = 0;
    foreach (pipe_stage[p, s]) pipe_stage[p][s] = '{valid: 1'b0, lq_idx: 0};
    forced.delete();
    event_at.delete();
  endtask

  // DRIVE
  task automatic drive_idle();
    disp = '0;
    disp_fire = 1'b0;
    sq_tail_at_slot = '0;
    issue_valid = '0;
    issue_lq_idx = '0;
    rd_idx = '0;
    pa_wr_valid = '0;
    pa_wr_lq_idx = '0;
    pa_wr_va = '0;
    pa_wr_pa = '0;
    pa_wr_ok = '0;
    ld_result = '0;
    ld_result_src = '0;
    wake = '0;
    probe_mark_valid = 1'b0;
    probe_mark_line = '0;
    rob_head = '0;
    commit_lq_cnt = '0;
    flush_valid = 1'b0;
    flush_rob_idx = '0;
    sq_alloc_valid = '0;
    sq_alloc_idx = '0;
    sq_kill = '0;
    ld_tval = '0;
    st_fault_valid = 1'b0;
    st_fault_sq_idx = '0;
    st_fault_cause = CAUSE_NONE;
    st_fault_tval = '0;
    sq_head_valid = 1'b0;
    sq_head_idx = '0;
    sq_head_rob = '0;
    sq_head_addr_done = 1'b0;
    vec_fault_valid = 1'b0;
    vec_fault_rob = '0;
    vec_fault_cause = CAUSE_NONE;
    vec_fault_tval = '0;
    vec_fault_vstart = '0;
  endtask

  function automatic pa_t random_pa();
    logic [LINE_ADDR_W-1:0] line = LINE_BASE + LINE_ADDR_W'($urandom_range(HOT_LINES - 1));
    if (chance(10)) line = LINE_ADDR_W'({$urandom, $urandom});
    return {line, 6'($urandom)};
  endfunction

  // A wake id is a generation bit over a miss entry number
  function automatic miss_wake_t random_wake_id();
    return {1'($urandom), miss_idx_t'($urandom_range(MSHR_POOL - 1))};
  endfunction

  function automatic lcr_wake_t random_wake();
    lcr_wake_t ev;
    ev = lcr_wake_t'($urandom);
    ev.walk_done.valid = chance(p_event);
    ev.mshr_freed = chance(p_event / 2);
    ev.fill_valid = chance(p_event);
    if (chance(90)) ev.fill_mshr = random_wake_id();
    ev.sq_data_valid[0] = chance(p_event);
    ev.sq_data_valid[1] = chance(p_event / 2);
    ev.sq_data_idx[0] = sq_idx_t'($urandom_range(WAKE_POOL - 1));
    ev.sq_data_idx[1] = sq_idx_t'($urandom_range(WAKE_POOL - 1));
    ev.sq_leave_valid = chance(p_event);
    ev.sq_leave_idx = sq_idx_t'($urandom_range(WAKE_POOL - 1));
    ev.fence_done = chance(p_event / 3);
    return ev;
  endfunction

  function automatic logic [5:0] random_tag(lcr_replay_e reason);
    logic [5:0] tag = 6'($urandom);
    case (reason)
      RP_MSHR:  tag = 6'(random_wake_id());
      RP_STORE: tag = 6'($urandom_range(WAKE_POOL - 1));
      default:  ;
    endcase
    return tag;
  endfunction

  function automatic lcr_replay_e random_reason();
    lcr_replay_e reasons[] = '{
        RP_BANK,
        RP_TLB,
        RP_WALK_FULL,
        RP_MSHR_FULL,
        RP_MSHR,
        RP_STORE,
        RP_FENCE,
        RP_ECC,
        RP_HEAD,
        RP_TAG
    };
    return reasons[$urandom_range(reasons.size()-1)];
  endfunction

  function automatic lcr_cause_e random_load_cause();
    lcr_cause_e causes[] = '{CAUSE_LD_MISALIGNED, CAUSE_LD_ACCESS, CAUSE_LD_PAGE, CAUSE_HW_ERROR};
    return causes[$urandom_range(causes.size()-1)];
  endfunction

  function automatic lcr_cause_e random_store_cause();
    lcr_cause_e causes[] = '{CAUSE_ST_MISALIGNED, CAUSE_ST_ACCESS, CAUSE_ST_PAGE};
    return causes[$urandom_range(causes.size()-1)];
  endfunction

  // STIMULUS OF ONE CYCLE
  // Commits of this cycle, kept for the model update
  int commit_loads;
  int commit_instrs;

  task automatic gen_commit_and_flush();
    rob_idx_t head = rob_head_now();
    int loads = 0;
    int sqs = 0;
    int limit = chance(p_commit) ? $urandom_range(1, 8) : 0;
    commit_instrs = 0;
    foreach (rob_q[i]) begin
      instr_t in = rob_q[i];
      logic   ok;
      if (commit_instrs >= limit) break;
      case (in.kind)
        K_LOAD:  ok = loads < int'(COMMIT_LQ_W) && lq[in.lq_idx].done && !lq[in.lq_idx].poisoned;
        K_VLOAD: ok = 1'b0;
        K_STORE: ok = sqs < int'(COMMIT_SQ_W) && sq[in.sq_idx].addr_done && !sq[in.sq_idx].faulted;
        default: ok = in.ready_cycle <= cycle;
      endcase
      if (!ok) break;
      if (in.kind == K_LOAD) loads++;
      if (in.kind == K_STORE) sqs++;
      commit_instrs++;
    end
    commit_loads  = loads;
    commit_lq_cnt = COMMIT_CNT_W'(loads);

    // Trap at the head, or a flush from any later instruction
    flush_valid   = 1'b0;
    flush_rob_idx = rob_idx_t'($urandom);
    if (rob_q.size() > commit_instrs) begin
      instr_t first = rob_q[commit_instrs];
      logic stuck = commit_instrs == 0 && (first.kind == K_VLOAD ||
                    (first.kind == K_LOAD && lq[first.lq_idx].done && lq[first.lq_idx].poisoned &&
                     !lq[first.lq_idx].faulted)) && cycle - first.head_since > 3;
      if (commit_instrs == 0 && report_valid && report.rob_idx == head && chance(60)) begin
        flush_valid   = 1'b1;
        flush_rob_idx = head;
      end else if (stuck && chance(50)) begin
        flush_valid   = 1'b1;
        flush_rob_idx = head;
      end else if (chance(p_flush)) begin
        int pos = $urandom_range(commit_instrs, rob_q.size() - 1);
        flush_valid   = 1'b1;
        flush_rob_idx = rob_q[pos].rob;
      end
    end
    if (flush_valid && commit_instrs > 0) cov_flush_commit++;
  endtask

  task automatic gen_pipes();
    int chosen[LD_PIPES];
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      stage_t l4 = pipe_stage[p][STAGES-1];
      stage_t l1 = pipe_stage[p][1];
      chosen[p] = -1;

      // L4 result
      ld_result[p] = lcr_ld_result_t'({$urandom, $urandom});
      ld_result[p].valid = 1'b0;
      ld_result_src[p] = SRC_W'($urandom);
      ld_tval[p] = {$urandom, $urandom};
      if (l4.valid) begin
        lcr_ld_result_t r = ld_result[p];
        r.valid  = 1'b1;
        r.lq_idx = lq_idx_t'(l4.lq_idx);
        if (forced.exists(l4.lq_idx)) begin
          r.outcome  = forced[l4.lq_idx].outcome;
          r.reason   = forced[l4.lq_idx].reason;
          r.wake_tag = forced[l4.lq_idx].tag;
          forced.delete(l4.lq_idx);
        end else if (chance(p_replay)) begin
          r.outcome  = LD_REPLAY;
          r.reason   = random_reason();
          r.wake_tag = random_tag(r.reason);
        end else if (chance(p_fault)) r.outcome = LD_FAULT;
        else r.outcome = LD_DONE;
        if (r.outcome == LD_FAULT) r.cause = random_load_cause();
        if (r.outcome == LD_DONE) r.poison = chance(p_poison);
        ld_result[p] = r;
      end

      // L1 address write, the same VA on a replay
      pa_wr_valid[p] = l1.valid;
      pa_wr_lq_idx[p] = lq_idx_t'(l1.valid ? l1.lq_idx : $urandom_range(LQ_DEPTH - 1));
      pa_wr_va[p] = {$urandom, $urandom};
      if (l1.valid && lq[l1.lq_idx].va_known) pa_wr_va[p] = lq[l1.lq_idx].va;
      pa_wr_pa[p] = random_pa();
      pa_wr_ok[p] = chance(90);

      // A replay mostly translates again to the same PA
      if (l1.valid && lq[l1.lq_idx].pa_valid && chance(80)) begin
        pa_wr_pa[p] = lq[l1.lq_idx].pa;
        pa_wr_ok[p] = 1'b1;
      end

      // L0: the pick has priority over the issue port
      issue_valid[p]   = 1'b0;
      issue_lq_idx[p]  = lq_idx_t'($urandom_range(LQ_DEPTH - 1));
      pipe_stage[p][0] = '{valid: 1'b0, lq_idx: 0};
      if (pick_q[p].valid) pipe_stage[p][0] = '{valid: 1'b1, lq_idx: int'(pick_q[p].lq_idx)};
      else if (chance(p_issue)) begin
        int candidates[$];
        for (int k = 0; k < lq_count; k++) begin
          int i = wrap_lq(lq_head + k);
          if (lq[i].valid && lq[i].op == OP_LOAD && !lq[i].issued && (p == 0 || chosen[0] != i))
            candidates.push_back(i);
        end
        if (candidates.size() > 0) begin
          int pick = chance(50) ? candidates[0] : candidates[$urandom_range(candidates.size()-1)];
          chosen[p] = pick;
          issue_valid[p] = 1'b1;
          issue_lq_idx[p] = lq_idx_t'(pick);
          pipe_stage[p][0] = '{valid: 1'b1, lq_idx: pick};
        end
      end

      // Read port: the L0 entry, else any entry
      if (pipe_stage[p][0].valid) rd_idx[p] = lq_idx_t'(pipe_stage[p][0].lq_idx);
      else rd_idx[p] = lq_idx_t'($urandom_range(LQ_DEPTH - 1));
    end
  endtask

  // Dispatch group with ROB indices, gaps of other instructions between slots
  task automatic gen_dispatch();
    int lq_need = 0;
    int sq_need = 0;
    rob_idx_t rob = next_rob;
    int gaps = 0;
    for (int k = 0; k < int'(DISPATCH_W); k++)
      disp[k] = lcr_disp_t'({$urandom, $urandom, $urandom, $urandom});
    disp_fire = 1'b0;
    for (int k = 0; k < int'(DISPATCH_W); k++) begin
      disp[k].valid = k < group_slots && chance(80);
      if (loads_only) disp[k].op = OP_LOAD;
      else if (chance(p_store)) disp[k].op = OP_STORE;
      else if (chance(p_vload)) disp[k].op = OP_VLOAD;
      else disp[k].op = OP_LOAD;
      disp[k].size = lcr_size_e'($urandom_range(3));
    end

    // Junk offered without fire, which must not touch live entries
    if (!dispatch_on || rob_q.size() + 12 > ROB_WINDOW || !chance(p_dispatch)) begin
      if (!chance(p_junk)) disp = '0;
      else if (lq_count > int'(LQ_DEPTH) - 4) cov_junk_full++;
      for (int k = 0; k < int'(DISPATCH_W); k++) sq_tail_at_slot[k] = sq_idx_t'($urandom);
      return;
    end

    for (int k = 0; k < int'(DISPATCH_W); k++) begin
      if (!disp[k].valid) continue;
      if (!loads_only && chance(20)) begin
        int g = $urandom_range(1, 2);
        rob += rob_idx_t'(g);
        gaps += g;
      end
      disp[k].rob_idx = rob;
      rob++;
      if (disp[k].op inside {OP_LOAD, OP_VLOAD}) lq_need++;
      else sq_need++;
    end
    for (int k = 0; k < int'(DISPATCH_W); k++) begin
      int older_sq = 0;
      for (int j = 0; j < k; j++)
      if (disp[j].valid && !(disp[j].op inside {OP_LOAD, OP_VLOAD})) older_sq++;
      sq_tail_at_slot[k] = sq_idx_t'(wrap_sq(sq_tail + older_sq));
    end
    if (lq_need + sq_need > 0 && lq_need <= int'(LQ_DEPTH) - lq_count && sq_need <= int'(SQ_DEPTH) - sq_count)
      disp_fire = 1'b1;
  endtask

  task automatic gen_store_side();
    rob_idx_t head = rob_head_now();
    int n = 0;

    // SQ allocation indices of this group
    sq_alloc_valid = '0;
    foreach (sq_alloc_idx[k]) sq_alloc_idx[k] = sq_idx_t'(wrap_sq(sq_tail + k));
    if (disp_fire && !flush_valid) begin
      for (int k = 0; k < int'(DISPATCH_W); k++) begin
        if (disp[k].valid && !(disp[k].op inside {OP_LOAD, OP_VLOAD})) begin
          sq_alloc_valid[n] = 1'b1;
          n++;
        end
      end
    end

    // Killed stores
    sq_kill = '0;
    if (flush_valid) begin
      for (int k = 0; k < sq_count; k++) begin
        int i = wrap_sq(sq_head + k);
        if (at_or_younger(sq[i].rob, flush_rob_idx, head)) sq_kill[i] = 1'b1;
      end
    end

    // S2 of one store whose address is due, with or without a fault
    st_fault_valid  = 1'b0;
    st_fault_sq_idx = sq_idx_t'($urandom);
    st_fault_cause  = random_store_cause();
    st_fault_tval   = {$urandom, $urandom};
    for (int k = 0; k < sq_count; k++) begin
      int i = wrap_sq(sq_head + k);
      if (!sq[i].addr_done && sq[i].addr_cycle <= cycle) begin
        sq[i].addr_cycle = -1;  // taken in this cycle
        st_fault_sq_idx  = sq_idx_t'(i);
        st_fault_valid   = chance(p_fault * 2);
        if (st_fault_valid && sq_kill[i]) cov_flush_fault_write++;
        break;
      end
    end

    // Oldest uncommitted store
    sq_head_valid = sq_count > 0;
    sq_head_idx = sq_idx_t'(sq_head);
    sq_head_rob = sq[sq_head].rob;
    sq_head_addr_done = sq[sq_head].addr_done;
    if (sq_count == 0) begin
      sq_head_rob = rob_idx_t'($urandom);
      sq_head_addr_done = 1'($urandom);
    end

    // Vector fault at the head, sometimes for a vector load that is not at the head
    vec_fault_valid = 1'b0;
    vec_fault_rob = rob_idx_t'($urandom);
    vec_fault_cause = random_load_cause();
    vec_fault_tval = {$urandom, $urandom};
    vec_fault_vstart = VL_W'($urandom);
    foreach (rob_q[i]) begin
      if (rob_q[i].kind == K_VLOAD && chance(i == 0 ? 50 : 10)) begin
        vec_fault_valid = 1'b1;
        vec_fault_rob   = rob_q[i].rob;
        break;
      end
    end
  endtask

  task automatic gen_stimulus();
    rob_head = rob_head_now();
    gen_commit_and_flush();
    gen_pipes();
    gen_dispatch();
    gen_store_side();
    wake = event_at.exists(cycle) ? event_at[cycle] : random_wake();
    if (event_at.exists(cycle)) event_at.delete(cycle);
    probe_mark_valid = chance(p_probe);
    probe_mark_line = chance(85) ? LINE_BASE + LINE_ADDR_W'($urandom_range(HOT_LINES - 1)) :
        LINE_ADDR_W'({$urandom, $urandom});
  endtask

  // CHECKS
  task automatic check_comb();
    int n = 0;
    logic [DISPATCH_W-1:0] alloc_exp = '0;
    logic [LQ_DEPTH-1:0] kill_exp = '0;
    rob_idx_t head = rob_head;

    // Allocation strobes
    if (disp_fire && !flush_valid)
      for (int k = 0; k < int'(DISPATCH_W); k++)
        if (disp[k].valid && disp[k].op inside {OP_LOAD, OP_VLOAD}) alloc_exp[n++] = 1'b1;
    checks++;
    if (lq_alloc_valid !== alloc_exp)
      fail($sformatf("lq_alloc_valid_o %b, expected %b", lq_alloc_valid, alloc_exp));

    // Kill vector
    if (flush_valid)
      foreach (lq[i])
        if (lq[i].valid && at_or_younger(lq[i].rob, flush_rob_idx, head)) kill_exp[i] = 1'b1;
    checks++;
    if (kill !== kill_exp)
      fail($sformatf(
           "kill_o %h, expected %h (flush %0d head %0d)", kill, kill_exp, flush_rob_idx, head));

    // Read ports
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      lq_entry_t e = lq[rd_idx[p]];
      if (!e.valid) continue;
      checks++;
      if (rd_rob_idx[p] !== e.rob || rd_op[p] !== e.op || rd_size[p] !== e.size || rd_zero_ext[p] !== e.zero_ext ||
          rd_sq_tail[p] !== e.sq_tail || rd_pa_valid[p] !== e.pa_valid)
        fail($sformatf(
             "read port %0d entry %0d: rob %0d op %0d size %0d zext %b sq_tail %0d pa_valid %b, expected %0d %0d %0d %b %0d %b",
             p,
             rd_idx[p],
             rd_rob_idx[p],
             rd_op[p],
             rd_size[p],
             rd_zero_ext[p],
             rd_sq_tail[p],
             rd_pa_valid[p],
             e.rob,
             e.op,
             e.size,
             e.zero_ext,
             e.sq_tail,
             e.pa_valid
             ));
      if (e.va_known && rd_va[p] !== e.va)
        fail($sformatf("read port %0d entry %0d: va %h, expected %h", p, rd_idx[p], rd_va[p], e.va
             ));
      if (e.pa_valid && rd_pa[p] !== e.pa)
        fail($sformatf("read port %0d entry %0d: pa %h, expected %h", p, rd_idx[p], rd_pa[p], e.pa
             ));
    end
  endtask

  task automatic check_registered();
    checks++;
    for (int k = 0; k < int'(DISPATCH_W); k++) begin
      if (lq_alloc_idx[k] !== lq_idx_t'(wrap_lq(lq_tail + k)))
        fail($sformatf(
             "lq_alloc_idx_o[%0d] %0d, expected %0d", k, lq_alloc_idx[k], wrap_lq(lq_tail + k)));
    end
    if (lq_free !== LQ_CNT_W'(int'(LQ_DEPTH) - lq_count))
      fail($sformatf("lq_free_o %0d, expected %0d", lq_free, int'(LQ_DEPTH) - lq_count));

    for (int p = 0; p < int'(LD_PIPES); p++) begin
      checks++;
      if (replay_pick[p].valid !== pick_q[p].valid || (pick_q[p].valid && replay_pick[p].lq_idx !== pick_q[p].lq_idx))
        fail($sformatf(
             "replay_pick_o[%0d] %b/%0d, expected %b/%0d",
             p,
             replay_pick[p].valid,
             replay_pick[p].lq_idx,
             pick_q[p].valid,
             pick_q[p].lq_idx
             ));
    end

    checks++;
    if (head_valid !== (lq_count > 0))
      fail($sformatf("head_valid_o %b, expected %b", head_valid, lq_count > 0));
    else if (lq_count > 0) begin
      lq_entry_t e = lq[lq_head];
      if (head_idx !== lq_idx_t'(lq_head) || head_rob_idx !== e.rob || head_done !== e.done ||
          head_faulted !== e.faulted)
        fail($sformatf(
             "head %0d rob %0d done %b faulted %b, expected %0d %0d %b %b",
             head_idx,
             head_rob_idx,
             head_done,
             head_faulted,
             lq_head,
             e.rob,
             e.done,
             e.faulted
             ));
    end

    foreach (lq[i]) begin
      lq_entry_t e = lq[i];
      checks++;
      if (entry_issued[i] !== e.issued || entry_done[i] !== e.done || entry_poisoned[i] !== e.poisoned ||
          entry_mark[i] !== e.mark)
        fail($sformatf(
             "entry %0d (valid %b): issued %b done %b poisoned %b mark %b, expected %b %b %b %b",
             i,
             e.valid,
             entry_issued[i],
             entry_done[i],
             entry_poisoned[i],
             entry_mark[i],
             e.issued,
             e.done,
             e.poisoned,
             e.mark
             ));
      if (e.valid && e.done && !e.faulted && entry_src[i] !== e.src)
        fail($sformatf("entry %0d: src %b, expected %b", i, entry_src[i], e.src));
    end

    checks++;
    if (head_fault_valid !== report_valid)
      fail($sformatf(
           "head_fault_valid_o %b, expected %b (rob head %0d)",
           head_fault_valid,
           report_valid,
           rob_head
           ));
    else if (report_valid && head_fault !== report)
      fail($sformatf(
           "head_fault_o rob %0d cause %0d tval %h vstart %0d, expected %0d %0d %h %0d",
           head_fault.rob_idx,
           head_fault.cause,
           head_fault.tval,
           head_fault.vstart,
           report.rob_idx,
           report.cause,
           report.tval,
           report.vstart
           ));
  endtask

  // MODEL UPDATE AT THE EDGE
  task automatic model_update();
    int winner[LD_PIPES];
    logic [LQ_DEPTH-1:0] killed = '0;
    logic [SQ_DEPTH-1:0] sq_killed = sq_kill;
    logic rep_v = 1'b0;
    lcr_head_fault_t rep = '0;
    rob_idx_t head = rob_head;
    lcr_replay_pick_t next_pick[LD_PIPES];
    int oldest_killed = -1;
    logic [LQ_DEPTH-1:0] old_match;
    alloc_list.delete();

    // From registered state
    for (int p = 0; p < int'(LD_PIPES); p++) winner[p] = search(p);
    if (lq_count > 0 && lq[lq_head].valid && lq[lq_head].faulted && lq[lq_head].rob == head) begin
      rep_v = 1'b1;
      rep   = '{rob_idx: head, cause: lq_cause[lq_head], tval: lq_tval[lq_head], vstart: '0};
      cov_report_lq++;
    end else if (sq_head_valid && sq_head_addr_done && sq_cause[sq_head_idx] != CAUSE_NONE && sq_head_rob == head) begin
      rep_v = 1'b1;
      rep = '{
          rob_idx: head,
          cause: sq_cause[sq_head_idx],
          tval: sq_tval[sq_head_idx],
          vstart: '0
      };
      cov_report_sq++;
    end else if (vec_fault_valid && vec_fault_rob == head) begin
      rep_v = 1'b1;
      rep = '{
          rob_idx: head,
          cause: vec_fault_cause,
          tval: vec_fault_tval,
          vstart: vec_fault_vstart
      };
      cov_report_vec++;
    end
    if (flush_valid) begin
      for (int k = 0; k < lq_count; k++) begin
        int i = wrap_lq(lq_head + k);
        if (at_or_younger(lq[i].rob, flush_rob_idx, head)) begin
          killed[i] = 1'b1;
          if (oldest_killed < 0) oldest_killed = i;
        end
      end
    end

    // Probe compare on the registered PA; a PA written in this cycle is compared as well below
    foreach (lq[i])
      old_match[i] = probe_mark_valid && lq[i].valid && lq[i].pa_valid &&
          lq[i].pa[PA_W-1:LINE_OFF_W] == probe_mark_line;

    // Allocation
    if (disp_fire && !flush_valid) begin
      int n = 0;
      for (int k = 0; k < int'(DISPATCH_W); k++) begin
        if (disp[k].valid && disp[k].op inside {OP_LOAD, OP_VLOAD}) begin
          int i = wrap_lq(lq_tail + n);
          lq[i] = empty_entry();
          lq[i].valid = 1'b1;
          lq[i].rob = disp[k].rob_idx;
          lq[i].op = disp[k].op;
          lq[i].size = disp[k].size;
          lq[i].zero_ext = disp[k].zero_ext;
          lq[i].sq_tail = sq_tail_at_slot[k];
          lq_cause[i] = CAUSE_NONE;
          alloc_list.push_back(i);
          n++;
        end
      end
      lq_tail = wrap_lq(lq_tail + n);
      lq_count += n;
      if (lq_count == int'(LQ_DEPTH)) cov_full++;
    end else if (disp_fire) cov_flush_dispatch++;

    // New issue
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      if (issue_valid[p]) begin
        lq[issue_lq_idx[p]].issued = 1'b1;
        lq[issue_lq_idx[p]].inflight = 1'b1;
        lq[issue_lq_idx[p]].pipe = p;
        lq[issue_lq_idx[p]].mark = 1'b0;
        if (killed[issue_lq_idx[p]]) cov_flush_issue++;
      end
    end

    // Address write
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      if (pa_wr_valid[p]) begin
        int i = int'(pa_wr_lq_idx[p]);
        lq[i].va_known = 1'b1;
        lq[i].va = pa_wr_va[p];
        lq[i].pa = pa_wr_pa[p];
        lq[i].pa_valid = pa_wr_ok[p];
        if (killed[i]) cov_flush_pa++;
        if (probe_mark_valid && pa_wr_ok[p] && pa_wr_pa[p][PA_W-1:LINE_OFF_W] == probe_mark_line && !killed[i])
          cov_mark_same_pa++;
      end
    end

    // L4 results
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      lcr_ld_result_t r = ld_result[p];
      if (!r.valid) continue;
      if (killed[r.lq_idx]) cov_flush_result++;
      lq[r.lq_idx].inflight = 1'b0;
      case (r.outcome)
        LD_DONE: begin
          lq[r.lq_idx].done = 1'b1;
          lq[r.lq_idx].poisoned = r.poison;
          lq[r.lq_idx].src = ld_result_src[p];
        end
        LD_FAULT: begin
          lq[r.lq_idx].done = 1'b1;
          lq[r.lq_idx].faulted = 1'b1;
          lq[r.lq_idx].poisoned = 1'b1;
          lq_cause[r.lq_idx] = r.cause;
          lq_tval[r.lq_idx] = ld_tval[p];
          if (killed[r.lq_idx]) cov_flush_fault_write++;
        end
        default: begin
          logic hit = immediate(r.reason);
          if (!hit && r.reason != RP_HEAD) begin
            if (wake_match(r.reason, r.wake_tag, wake)) begin
              hit = 1'b1;
              cov_window[0]++;
            end else begin
              for (int h = 0; h < 4; h++) begin
                if (wake_match(r.reason, r.wake_tag, wake_hist[h])) begin
                  hit = 1'b1;
                  cov_window[h+1]++;
                  break;
                end
              end
            end
            if (hit) cov_window_reason[r.reason]++;
          end
          lq[r.lq_idx].reason = r.reason;
          lq[r.lq_idx].tag = r.wake_tag;
          lq[r.lq_idx].ready = hit;
          lq[r.lq_idx].waiting = !hit;
        end
      endcase
    end

    // Wake-up of entries that were already waiting; a result of this cycle has seen its events above, and an
    // RP_HEAD result compares rob_head_i from the next cycle on
    foreach (lq[i]) begin
      if (!lq[i].valid || !lq[i].waiting) continue;
      if ((ld_result[0].valid && ld_result[0].lq_idx == lq_idx_t'(i)) ||
          (ld_result[1].valid && ld_result[1].lq_idx == lq_idx_t'(i)))
        continue;
      if (lq[i].reason == RP_HEAD ? lq[i].rob == head : wake_match(
              lq[i].reason, lq[i].tag, wake
          )) begin
        lq[i].waiting = 1'b0;
        lq[i].ready   = 1'b1;
        cov_wake[lq[i].reason]++;
        if (lq[i].reason == RP_HEAD) cov_head_wake++;
        if (killed[i]) cov_flush_event++;
      end
    end

    // Replay pick, the correctable-error result first
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      lcr_ld_result_t r = ld_result[p];
      logic ecc_pick;
      next_pick[p] = '0;
      ecc_pick = r.valid && r.outcome == LD_REPLAY && r.reason == RP_ECC;
      if (ecc_pick) begin
        next_pick[p] = '{valid: 1'b1, lq_idx: r.lq_idx};
        cov_ecc_pick++;
        if (killed[r.lq_idx]) cov_flush_ecc++;
      end else if (winner[p] >= 0) begin
        next_pick[p] = '{valid: 1'b1, lq_idx: lq_idx_t'(winner[p])};
        if (killed[winner[p]]) cov_flush_pick++;
      end
      // The correctable-error pick keeps the load-load mark. The search pick clears its entry's mark
      // also when the correctable-error pick takes its slot.
      if (next_pick[p].valid) begin
        lq[next_pick[p].lq_idx].inflight = 1'b1;
        lq[next_pick[p].lq_idx].ready = 1'b0;
        if (!ecc_pick) lq[next_pick[p].lq_idx].mark = 1'b0;
        else if (lq[next_pick[p].lq_idx].mark && !killed[next_pick[p].lq_idx]) cov_ecc_mark_kept++;
      end
      if (ecc_pick && winner[p] >= 0) begin
        if (lq[winner[p]].mark) cov_search_mark_cleared++;
        lq[winner[p]].mark = 1'b0;
      end
    end
    if (next_pick[0].valid && next_pick[1].valid) cov_two_picks++;

    // Probe mark
    if (probe_mark_valid) begin
      foreach (lq[i]) begin
        if (lq[i].valid && (old_match[i] || (lq[i].pa_valid && lq[i].pa[PA_W-1:LINE_OFF_W] == probe_mark_line))) begin
          lq[i].mark = 1'b1;
          cov_mark++;
          if (old_match[i] && !(lq[i].pa_valid && lq[i].pa[PA_W-1:LINE_OFF_W] == probe_mark_line))
            cov_mark_old_pa++;
        end
      end
    end

    // Store-side records
    if (st_fault_valid) begin
      sq_cause[st_fault_sq_idx] = st_fault_cause;
      sq_tval[st_fault_sq_idx]  = st_fault_tval;
    end
    foreach (sq_alloc_valid[k]) if (sq_alloc_valid[k]) sq_cause[sq_alloc_idx[k]] = CAUSE_NONE;

    // Commit
    for (int k = 0; k < commit_loads; k++) begin
      lq[lq_head] = empty_entry();
      lq_head = wrap_lq(lq_head + 1);
      lq_count--;
      loads_committed++;
    end
    cov_commit[commit_loads]++;

    // Flush kill and rollback
    if (flush_valid) begin
      cov_flush++;
      if (flush_rob_idx < head) cov_flush_wrap++;
      if (flush_rob_idx == head) cov_flush_head++;
      foreach (killed[i]) begin
        if (killed[i]) begin
          lq[i] = empty_entry();
          lq_cause[i] = CAUSE_NONE;
        end
      end
      if (oldest_killed >= 0) begin
        lq_tail  = oldest_killed;
        lq_count = wrap_lq(lq_tail - lq_head);
      end
      foreach (sq_killed[i]) if (sq_killed[i]) sq_cause[i] = CAUSE_NONE;
      for (int p = 0; p < int'(LD_PIPES); p++)
      if (next_pick[p].valid && killed[next_pick[p].lq_idx]) next_pick[p] = '0;
    end
    for (int p = 0; p < int'(LD_PIPES); p++) pick_q[p] = next_pick[p];

    // Head report
    if (rep_v && flush_valid && flush_rob_idx == head) begin
      rep_v = 1'b0;
      cov_report_dropped++;
    end
    report_valid = rep_v;
    report = rep;

    // Event window
    wake_hist[3] = wake_hist[2];
    wake_hist[2] = wake_hist[1];
    wake_hist[1] = wake_hist[0];
    wake_hist[0] = wake;

    tb_update(killed);
  endtask

  // ROB, SQ and pipes follow the same cycle
  task automatic tb_update(logic [LQ_DEPTH-1:0] killed);
    rob_idx_t head = rob_head;

    // Commit
    for (int k = 0; k < commit_instrs; k++) begin
      instr_t in = rob_q.pop_front();
      if (in.kind == K_STORE) begin
        sq[sq_head].valid = 1'b0;
        sq_head = wrap_sq(sq_head + 1);
        sq_count--;
      end
    end
    if (commit_instrs > 0) last_progress = cycle;

    // Store S2
    if (int'(st_fault_sq_idx) < int'(SQ_DEPTH) && sq[st_fault_sq_idx].valid && sq[st_fault_sq_idx].addr_cycle == -1) begin
      sq[st_fault_sq_idx].addr_done = 1'b1;
      sq[st_fault_sq_idx].faulted   = st_fault_valid;
    end

    // Flush
    if (flush_valid) begin
      int keep = 0;
      last_progress = cycle;
      while (keep < rob_q.size() && !at_or_younger(rob_q[keep].rob, flush_rob_idx, head)) keep++;
      while (rob_q.size() > keep) void'(rob_q.pop_back());
      next_rob = flush_rob_idx;
      while (sq_count > 0 && sq_kill[wrap_sq(
          sq_tail-1
      )]) begin
        sq_tail = wrap_sq(sq_tail - 1);
        sq[sq_tail].valid = 1'b0;
        sq_count--;
      end
    end else if (disp_fire) begin
      // Dispatch, with the other instructions between slots
      for (int k = 0; k < int'(DISPATCH_W); k++) begin
        instr_t in;
        if (!disp[k].valid) continue;
        while (next_rob != disp[k].rob_idx) begin
          rob_q.push_back('{rob: next_rob, kind: K_OTHER, lq_idx: -1, sq_idx: -1,
                          ready_cycle: cycle + $urandom_range(0, 6), head_since: 0});
          next_rob++;
        end
        in = '{
            rob: next_rob,
            kind: K_OTHER,
            lq_idx: -1,
            sq_idx: -1,
            ready_cycle: 0,
            head_since: 0
        };
        if (disp[k].op inside {OP_LOAD, OP_VLOAD}) begin
          in.kind   = disp[k].op == OP_LOAD ? K_LOAD : K_VLOAD;
          in.lq_idx = alloc_list.pop_front();
        end else begin
          in.kind = K_STORE;
          in.sq_idx = sq_tail;
          sq[sq_tail] = '{
              valid: 1'b1,
              rob: next_rob,
              addr_cycle: cycle + $urandom_range(1, 12),
              addr_done: 1'b0,
              faulted: 1'b0
          };
          sq_tail = wrap_sq(sq_tail + 1);
          sq_count++;
        end
        rob_q.push_back(in);
        next_rob++;
      end
    end

    // Head age for traps of stuck heads
    if (rob_q.size() > 0 && rob_q[0].head_since <= 0) rob_q[0].head_since = cycle + 1;

    // Pipes advance, killed and finished ops leave
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      for (int s = STAGES - 1; s > 0; s--) pipe_stage[p][s] = pipe_stage[p][s-1];
      pipe_stage[p][0] = '{valid: 1'b0, lq_idx: 0};
      for (int s = 1; s < STAGES; s++)
      if (pipe_stage[p][s].valid && killed[pipe_stage[p][s].lq_idx]) pipe_stage[p][s].valid = 1'b0;
    end
  endtask

  task automatic trace();
    if (rob_q.size() > 0) begin
      instr_t in = rob_q[0];
      if (in.kind == K_LOAD || in.kind == K_VLOAD)
        $display(
            "  head kind %0d lq %0d: issued %b inflight %b waiting %b ready %b reason %0d done %b poisoned %b faulted %b",
            in.kind,
            in.lq_idx,
            lq[in.lq_idx].issued,
            lq[in.lq_idx].inflight,
            lq[in.lq_idx].waiting,
            lq[in.lq_idx].ready,
            lq[in.lq_idx].reason,
            lq[in.lq_idx].done,
            lq[in.lq_idx].poisoned,
            lq[in.lq_idx].faulted
        );
      else if (in.kind == K_STORE)
        $display(
            "  head store sq %0d addr_cycle %0d done %b faulted %b",
            in.sq_idx,
            sq[in.sq_idx].addr_cycle,
            sq[in.sq_idx].addr_done,
            sq[in.sq_idx].faulted
        );
      else $display("  head other ready %0d", in.ready_cycle);
    end
    $display(
        "cycle %0d: head %0d flush %b/%0d commit %0d | fire %b | issue %b/%0d,%0d | pa %b/%0d,%0d | res %b/%0d o%0d r%0d t%0d, %b/%0d o%0d r%0d t%0d | pick %b/%0d %b/%0d | wake %h | probe %b/%h | pa %h/%b %h/%b",
        cycle, rob_head, flush_valid, flush_rob_idx, commit_lq_cnt, disp_fire, issue_valid,
        issue_lq_idx[0], issue_lq_idx[1], pa_wr_valid, pa_wr_lq_idx[0], pa_wr_lq_idx[1],
        ld_result[0].valid, ld_result[0].lq_idx, ld_result[0].outcome, ld_result[0].reason,
        ld_result[0].wake_tag, ld_result[1].valid, ld_result[1].lq_idx, ld_result[1].outcome,
        ld_result[1].reason, ld_result[1].wake_tag, pick_q[0].valid, pick_q[0].lq_idx,
        pick_q[1].valid, pick_q[1].lq_idx, wake, probe_mark_valid, probe_mark_line, pa_wr_pa[0],
        pa_wr_ok[0], pa_wr_pa[1], pa_wr_ok[1]);
  endtask

  // ONE CYCLE
  task automatic step();
    gen_stimulus();
    if ($test$plusargs("trace")) trace();
    #1;
    check_comb();
    model_update();
    @(posedge clk);
    #1;
    cycle++;
    check_registered();
    if (rob_q.size() == 0 || lq_count == 0) last_progress = cycle;
    if (cycle - last_progress > STALL_LIMIT) begin
      fail($sformatf("no commit or flush for %0d cycles, ROB head %0d", STALL_LIMIT, rob_head_now()
           ));
      last_progress = cycle;
    end
  endtask

  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    check_registered();
  endtask

  task automatic run_until_empty(int limit);
    int end_cycle = cycle + limit;
    dispatch_on = 1'b0;
    while ((rob_q.size() > 0 || lq_count > 0) && cycle < end_cycle) step();
    checks++;
    if (rob_q.size() > 0 || lq_count > 0)
      fail($sformatf("queue did not drain: %0d in the LQ", lq_count));
    dispatch_on = 1'b1;
  endtask

  task automatic set_random_rates();
    p_dispatch = 70;
    p_issue = 70;
    p_commit = 85;
    p_flush = 2;
    p_replay = 30;
    p_fault = 4;
    p_poison = 3;
    p_event = 25;
    p_probe = 6;
    p_junk = 50;
    p_vload = 3;
    p_store = 25;
    loads_only = 1'b0;
    group_slots = DISPATCH_W;
  endtask

  // DIRECTED
  // One load, a forced replay reason, and its event at a fixed distance from the L3 cycle.
  // The pick must appear two cycles after the later of the result and the event.
  task automatic directed_wake(lcr_replay_e reason, int offset, int pipe_sel);
    int idx;
    int result_cycle;
    int expect_pick;
    lcr_wake_t ev = '0;
    logic [5:0] tag = reason == RP_STORE ? 6'd5 : 6'b101010;

    // One load alone in the queue
    wait_quiet();
    if ($test$plusargs("trace"))
      $display(
          "cycle %0d: directed wake, reason %0d, event at %0d, pipe %0d",
          cycle,
          reason,
          offset,
          pipe_sel
      );
    loads_only = 1'b1;
    group_slots = 1;
    p_dispatch = 100;
    p_issue = 0;
    while (lq_count == 0) step();
    dispatch_on = 1'b0;
    idx = lq_head;
    forced[idx] = '{valid: 1'b1, outcome: LD_REPLAY, reason: reason, tag: tag};

    // Event of the reason
    case (reason)
      RP_TLB: begin
        ev.walk_done.valid = 1'b1;
        ev.walk_done.id = tag[1:0];
      end
      RP_WALK_FULL: begin
        ev.walk_done.valid = 1'b1;
        ev.walk_done.id = 2'd3;
      end
      RP_MSHR_FULL: ev.mshr_freed = 1'b1;
      RP_MSHR: begin
        ev.fill_valid = 1'b1;
        ev.fill_mshr  = tag[MISS_WAKE_W-1:0];
      end
      RP_STORE: begin
        ev.sq_leave_valid = offset[0];
        ev.sq_leave_idx = tag;
        ev.sq_data_valid[1] = !offset[0];
        ev.sq_data_idx[1] = tag;
      end
      RP_FENCE: ev.fence_done = 1'b1;
      default: ;
    endcase
    if (offset == -5) begin
      event_at[cycle] = ev;
      step();
    end

    // Issue now: L0 in this cycle, the result in L4 four cycles later
    result_cycle = cycle + 4;
    if (offset > -5) event_at[result_cycle+offset] = ev;
    else event_at[result_cycle+3] = ev;
    step_issue_on(pipe_sel, idx);
    if (reason == RP_ECC) expect_pick = result_cycle + 1;
    else if (immediate(reason) || (offset >= -4 && offset <= 0)) expect_pick = result_cycle + 2;
    else if (offset == -5) expect_pick = result_cycle + 5;
    else expect_pick = result_cycle + offset + 2;

    // Run until the pick
    while (!(pick_q[pipe_sel].valid && pick_q[pipe_sel].lq_idx == lq_idx_t'(idx)) && cycle < result_cycle + 20)
      step();
    checks++;
    if (cycle != expect_pick)
      fail($sformatf(
           "reason %0d, event at L3 plus %0d: pick at cycle %0d, expected %0d",
           reason,
           offset,
           cycle,
           expect_pick
           ));
    forced[idx] = '{valid: 1'b1, outcome: LD_DONE, reason: RP_NONE, tag: 0};
    p_issue = 70;
    run_until_empty(100);
    group_slots = DISPATCH_W;
    loads_only  = 1'b0;
  endtask

  task automatic step_issue_on(int pipe_sel, int idx);
    // Issue onto one pipe only
    gen_stimulus();
    for (int p = 0; p < int'(LD_PIPES); p++) begin
      issue_valid[p] = 1'b0;
      if (!pick_q[p].valid) pipe_stage[p][0] = '{valid: 1'b0, lq_idx: 0};
    end
    if (pick_q[pipe_sel].valid) fail("directed issue met a replay pick");
    if (!pick_q[pipe_sel].valid) begin
      issue_valid[pipe_sel] = 1'b1;
      issue_lq_idx[pipe_sel] = lq_idx_t'(idx);
      pipe_stage[pipe_sel][0] = '{valid: 1'b1, lq_idx: idx};
      rd_idx[pipe_sel] = lq_idx_t'(idx);
    end
    #1;
    check_comb();
    model_update();
    @(posedge clk);
    #1;
    cycle++;
    check_registered();
  endtask

  task automatic wait_quiet();
    p_flush  = 0;
    p_replay = 0;
    p_fault  = 0;
    p_poison = 0;
    p_event  = 0;
    p_probe  = 0;
    p_vload  = 0;
    p_store  = 0;
    run_until_empty(400);
  endtask

  task automatic directed_wakes();
    lcr_replay_e reasons[] = '{RP_TLB, RP_WALK_FULL, RP_MSHR_FULL, RP_MSHR, RP_STORE, RP_FENCE};
    foreach (reasons[i]) begin
      for (int offset = -5; offset <= 3; offset++) begin
        directed_wake(reasons[i], offset, (i + offset + 8) % 2);
      end
    end
    directed_wake(RP_BANK, 0, 0);
    directed_wake(RP_TAG, 0, 1);
    directed_wake(RP_ECC, 0, 0);
    directed_wake(RP_ECC, 0, 1);
  endtask

  // Fill the queue to 72 with loads only, offer junk groups while full, then drain with commits of 0 to 4
  task automatic directed_full();
    wait_quiet();
    loads_only = 1'b1;
    p_issue = 0;
    p_dispatch = 100;
    p_commit = 0;
    p_junk = 100;
    dispatch_on = 1'b1;
    while (lq_count < int'(LQ_DEPTH) && cycle < 100_000) step();
    repeat (20) step();
    checks++;
    if (lq_free !== '0) fail("queue not full after 72 loads");
    p_issue = 100;
    repeat (60) step();
    p_commit = 100;
    run_until_empty(400);
    set_random_rates();
  endtask

  task automatic directed_sq_alloc_clear();
    // A record left in a free SQ entry must be cleared when the entry is allocated.
    int idx;
    wait_quiet();
    idx = sq_tail;
    dispatch_on = 1'b0;
    gen_stimulus();
    st_fault_valid  = 1'b1;
    st_fault_sq_idx = sq_idx_t'(idx);
    st_fault_cause  = CAUSE_ST_PAGE;
    #1;
    check_comb();
    model_update();
    @(posedge clk);
    #1;
    cycle++;
    check_registered();
    p_store = 100;
    p_dispatch = 100;
    loads_only = 1'b0;
    group_slots = 1;
    dispatch_on = 1'b1;
    while (sq_count == 0) step();
    checks++;
    if (sq[idx].valid !== 1'b1)
      fail("directed store did not take the SQ entry with the stale record");
    dispatch_on = 1'b0;
    run_until_empty(200);
    set_random_rates();
  endtask

  // MAIN
  initial begin
    checks = 0;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    next_rob = rob_idx_t'($urandom);
    dispatch_on = 1'b1;
    foreach (cov_wake[i]) cov_wake[i] = 0;
    foreach (cov_window[i]) cov_window[i] = 0;
    foreach (cov_window_reason[i]) cov_window_reason[i] = 0;
    foreach (cov_commit[i]) cov_commit[i] = 0;
    {cov_ecc_pick, cov_head_wake, cov_flush, cov_flush_dispatch, cov_flush_result, cov_flush_fault_write} = '0;
    {cov_flush_pa, cov_flush_issue, cov_flush_pick, cov_flush_ecc, cov_flush_commit, cov_flush_head} = '0;
    {cov_flush_wrap, cov_flush_event, cov_report_lq, cov_report_sq, cov_report_vec, cov_report_dropped} = '0;
    {cov_full, cov_mark, cov_mark_same_pa, cov_junk_full, cov_two_picks, cov_reset, loads_committed} = '0;
    {cov_mark_old_pa, cov_oldest, cov_ecc_mark_kept, cov_search_mark_cleared} = '0;
    set_random_rates();
    reset_dut(5);

    // Directed
    directed_wakes();
    if ($test$plusargs("trace")) $display("cycle %0d: directed full queue", cycle);
    directed_full();
    if ($test$plusargs("trace")) $display("cycle %0d: directed SQ record clear", cycle);
    directed_sq_alloc_clear();
    if ($test$plusargs("trace")) $display("cycle %0d: random", cycle);

    // Random, with two resets in mid-traffic
    set_random_rates();
    for (int phase = 0; phase < 6; phase++) begin
      automatic int end_cycle = cycle + RANDOM_CYCLES / 6;
      p_flush  = phase == 2 ? 8 : 2;
      p_replay = phase == 3 ? 60 : 30;
      p_event  = phase == 4 ? 8 : 25;
      p_issue  = phase == 5 ? 100 : 70;
      while (cycle < end_cycle) step();
      if (phase == 1 || phase == 4) begin
        reset_dut(3);
        cov_reset++;
      end
    end
    run_until_empty(5000);

    $display("loads committed %0d, cycles %0d", loads_committed, cycle);
    $display(
        "wake by event: tlb %0d walk-full %0d mshr-full %0d mshr %0d store %0d fence %0d head %0d",
        cov_wake[RP_TLB], cov_wake[RP_WALK_FULL], cov_wake[RP_MSHR_FULL], cov_wake[RP_MSHR],
        cov_wake[RP_STORE], cov_wake[RP_FENCE], cov_head_wake);
    $display(
        "ready at once by window: same %0d, t-1 %0d, t-2 %0d, t-3 %0d, t-4 %0d; ecc picks %0d, two picks %0d",
        cov_window[0], cov_window[1], cov_window[2], cov_window[3], cov_window[4], cov_ecc_pick,
        cov_two_picks);
    $display(
        "flush %0d: dispatch %0d result %0d fault-write %0d pa %0d issue %0d pick %0d ecc %0d event %0d",
        cov_flush, cov_flush_dispatch, cov_flush_result, cov_flush_fault_write, cov_flush_pa,
        cov_flush_issue, cov_flush_pick, cov_flush_ecc, cov_flush_event);
    $display(
        "flush with commit %0d, at head %0d, wrap %0d; reports lq %0d sq %0d vector %0d dropped %0d",
        cov_flush_commit, cov_flush_head, cov_flush_wrap, cov_report_lq, cov_report_sq,
        cov_report_vec, cov_report_dropped);
    $display(
        "full %0d, junk while full %0d, commits of 0..4: %0d %0d %0d %0d %0d, marks %0d same-cycle pa %0d",
        cov_full, cov_junk_full, cov_commit[0], cov_commit[1], cov_commit[2], cov_commit[3],
        cov_commit[4], cov_mark, cov_mark_same_pa);
    $display(
        "marks from the old PA %0d, picks among several ready %0d, marks kept by ecc picks %0d, cleared by a search pick behind one %0d",
        cov_mark_old_pa, cov_oldest, cov_ecc_mark_kept, cov_search_mark_cleared);

    // Every case of the test plan was reached
    foreach (cov_window[i])
    if (cov_window[i] == 0) fail($sformatf("window offset %0d never reached", i));
    foreach (cov_commit[i])
    if (cov_commit[i] == 0) fail($sformatf("commit of %0d never reached", i));
    if (cov_wake[RP_TLB] == 0 || cov_wake[RP_WALK_FULL] == 0 || cov_wake[RP_MSHR_FULL] == 0 ||
        cov_wake[RP_MSHR] == 0 || cov_wake[RP_STORE] == 0 || cov_wake[RP_FENCE] == 0 || cov_head_wake == 0 ||
        cov_ecc_pick == 0 || cov_two_picks == 0 || cov_flush_dispatch == 0 || cov_flush_result == 0 ||
        cov_flush_fault_write == 0 || cov_flush_pa == 0 || cov_flush_issue == 0 || cov_flush_pick == 0 ||
        cov_flush_ecc == 0 || cov_flush_commit == 0 || cov_flush_head == 0 || cov_flush_wrap == 0 ||
        cov_report_lq == 0 || cov_report_sq == 0 || cov_report_vec == 0 || cov_report_dropped == 0 ||
        cov_full == 0 || cov_junk_full == 0 || cov_mark == 0 || cov_mark_same_pa == 0 || cov_mark_old_pa == 0 ||
        cov_oldest == 0 || cov_reset == 0 || cov_ecc_mark_kept == 0)
      fail("a case of the test plan was never reached");

    $display("checks: %0d, errors: %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
