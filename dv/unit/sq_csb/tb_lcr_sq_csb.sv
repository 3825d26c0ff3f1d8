// Unit testbench of the store queue and the committed store buffer.
module tb_lcr_sq_csb;
  import lcr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned STALL_LIMIT = 3_000;  // cycles without progress while work is pending
  localparam int unsigned ROB_WINDOW = 160;
  localparam pa_t MEM_BASE = 56'h00_0000_8000_0000;
  localparam int unsigned HOT_LINES = 6;
  localparam int unsigned WIDE_LINES = 40;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STORE QUEUE PORTS
  logic                                       flush_valid;
  rob_idx_t                                   flush_rob_idx;
  rob_idx_t                                   rob_head;
  logic           [             SQ_DEPTH-1:0] sq_kill;
  lcr_disp_t      [           DISPATCH_W-1:0] disp;
  logic                                       disp_fire;
  logic           [           DISPATCH_W-1:0] sq_alloc_valid;
  sq_idx_t        [           DISPATCH_W-1:0] sq_alloc_idx;
  sq_idx_t        [           DISPATCH_W-1:0] sq_tail_at_slot;
  logic           [             SQ_CNT_W-1:0] sq_free;
  sq_idx_t                                    info_idx;
  lcr_op_e                                    info_op;
  lcr_size_e                                  info_size;
  rob_idx_t                                   info_rob_idx;
  lcr_amo_e                                   info_amo;
  logic                                       info_aq;
  logic                                       info_rl;
  logic                                       addr_wr_valid;
  sq_idx_t                                    addr_wr_idx;
  pa_t                                        addr_wr_pa;
  lcr_size_e                                  addr_wr_size;
  logic                                       addr_wr_fault;
  logic                                       addr_wr_io;
  logic                                       std_valid;
  logic                                       std_ready;
  lcr_std_issue_t                             std_issue;
  logic           [                      1:0] st_done_valid;
  lcr_st_done_t   [                      1:0] st_done;
  logic           [$clog2(COMMIT_SQ_W+1)-1:0] commit_sq_cnt;
  logic                                       head_unc_valid;
  sq_idx_t                                    head_unc_idx;
  rob_idx_t                                   head_unc_rob;
  logic                                       head_unc_addr_done;
  lcr_fwd_req_t   [             LD_PIPES-1:0] fwd_req;
  lcr_fwd_rsp_t   [             LD_PIPES-1:0] sq_fwd_rsp;
  xword_t         [             LD_PIPES-1:0] sq_fwd_data;
  lcr_fwd_rsp_t   [             LD_PIPES-1:0] csb_fwd_rsp;
  logic                                       op_done_valid;
  lcr_op_done_t                               op_done;
  logic                                       fence_block_valid;
  rob_idx_t                                   fence_block_rob;
  logic                                       stores_drained;
  logic                                       wake_data_valid;
  sq_idx_t                                    wake_data_idx;
  logic                                       wake_leave_valid;
  sq_idx_t                                    wake_leave_idx;
  logic                                       wake_fence_done;
  logic                                       io_st_valid;
  pa_t                                        io_st_pa;
  lcr_size_e                                  io_st_size;
  xword_t                                     io_st_data;
  logic                                       io_st_poison;

  // SQ TO CSB MOVE
  logic                                       csb_empty;
  logic                                       move_valid;
  logic                                       move_ready;
  logic                                       move_barrier;
  logic           [          LINE_ADDR_W-1:0] move_line;
  logic           [           LINE_BYTES-1:0] move_mask;
  csb_word_t                                  move_word;
  logic                                       move_poison;
  logic                                       move_after;

  // DRAIN
  logic                                       drain_valid;
  logic                                       drain_ready;
  lcr_drain_req_t                             drain_req;
  lcr_drain_rsp_t                             drain_rsp;
  logic                                       retry;

  // DEVICES UNDER TEST
  lcr_sq u_sq (
      .clk_i                          (clk),
      .rst_ni                         (rst_n),
      .flush_valid_i                  (flush_valid),
      .flush_rob_idx_i                (flush_rob_idx),
      .rob_head_i                     (rob_head),
      .sq_kill_o                      (sq_kill),
      .disp_i                         (disp),
      .disp_fire_i                    (disp_fire),
      .sq_alloc_valid_o               (sq_alloc_valid),
      .sq_alloc_idx_o                 (sq_alloc_idx),
      .sq_tail_at_slot_o              (sq_tail_at_slot),
      .sq_free_o                      (sq_free),
      .info_idx_i                     (info_idx),
      .info_op_o                      (info_op),
      .info_size_o                    (info_size),
      .info_rob_idx_o                 (info_rob_idx),
      .info_amo_o                     (info_amo),
      .info_aq_o                      (info_aq),
      .info_rl_o                      (info_rl),
      .addr_wr_valid_i                (addr_wr_valid),
      .addr_wr_idx_i                  (addr_wr_idx),
      .addr_wr_pa_i                   (addr_wr_pa),
      .addr_wr_size_i                 (addr_wr_size),
      .addr_wr_fault_i                (addr_wr_fault),
      .addr_wr_io_i                   (addr_wr_io),
      .addr_wr_split_i                (1'b0),
      .addr_wr_high_i                 (1'b0),
      .std_issue_valid_i              (std_valid),
      .std_issue_ready_o              (std_ready),
      .std_issue_i                    (std_issue),
      .st_done_valid_o                (st_done_valid),
      .st_done_o                      (st_done),
      .commit_sq_cnt_i                (commit_sq_cnt),
      .sq_head_uncommitted_valid_o    (head_unc_valid),
      .sq_head_uncommitted_idx_o      (head_unc_idx),
      .sq_head_uncommitted_rob_idx_o  (head_unc_rob),
      .sq_head_uncommitted_addr_done_o(head_unc_addr_done),
      .atomic_valid_o                 (),
      .atomic_op_o                    (),
      .atomic_amo_o                   (),
      .atomic_size_o                  (),
      .atomic_pa_o                    (),
      .atomic_fault_o                 (),
      .atomic_data_valid_o            (),
      .atomic_data_o                  (),
      .atomic_poison_o                (),
      .atomic_done_i                  (1'b0),
      .fwd_req_i                      (fwd_req),
      .fwd_rsp_o                      (sq_fwd_rsp),
      .fwd_data_o                     (sq_fwd_data),
      .fwd_grp_mask_i                 ('0),
      .fwd_grp_overlap_o              (),
      .op_done_valid_o                (op_done_valid),
      .op_done_o                      (op_done),
      .fence_block_valid_o            (fence_block_valid),
      .fence_block_rob_o              (fence_block_rob),
      .stores_drained_o               (stores_drained),
      .wake_sq_data_valid_o           (wake_data_valid),
      .wake_sq_data_idx_o             (wake_data_idx),
      .wake_sq_leave_valid_o          (wake_leave_valid),
      .wake_sq_leave_idx_o            (wake_leave_idx),
      .wake_fence_done_o              (wake_fence_done),
      .csb_empty_i                    (csb_empty),
      .csb_wr_valid_o                 (move_valid),
      .csb_wr_ready_i                 (move_ready),
      .csb_wr_barrier_o               (move_barrier),
      .csb_wr_line_o                  (move_line),
      .csb_wr_mask_o                  (move_mask),
      .csb_wr_word_o                  (move_word),
      .csb_wr_poison_o                (move_poison),
      .csb_wr_after_o                 (move_after),
      .io_st_valid_o                  (io_st_valid),
      .io_st_ready_i                  (1'b0),
      .io_st_denied_i                 (1'b0),
      .io_st_ack_o                    (),
      .io_st_rob_idx_o                (),
      .io_denied_valid_o              (),
      .io_denied_idx_o                (),
      .io_st_pa_o                     (io_st_pa),
      .io_st_size_o                   (io_st_size),
      .io_st_data_o                   (io_st_data),
      .io_st_poison_o                 (io_st_poison)
  );

  lcr_csb u_csb (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .wr_valid_i       (move_valid),
      .wr_ready_o       (move_ready),
      .wr_barrier_i     (move_barrier),
      .wr_line_i        (move_line),
      .wr_mask_i        (move_mask),
      .wr_word_i        (move_word),
      .wr_poison_i      (move_poison),
      .wr_after_i       (move_after),
      .fwd_req_i        (fwd_req),
      .fwd_rsp_o        (csb_fwd_rsp),
      .fwd_grp_mask_i   ('0),
      .fwd_grp_overlap_o(),
      .drain_valid_o    (drain_valid),
      .drain_ready_i    (drain_ready),
      .drain_o          (drain_req),
      .drain_rsp_i      (drain_rsp),
      .retry_i          (retry),
      .csb_empty_o      (csb_empty)
  );

  // REFERENCE MODEL STATE
  typedef struct {
    logic        valid;
    lcr_op_e     op;
    rob_idx_t    rob;
    int unsigned seq;
    lcr_size_e   size;
    lcr_amo_e    amo;
    logic        aq;
    logic        rl;
    logic [3:0]  pred;
    logic [3:0]  succ;
    logic        tso;
    logic        fence_i;
    logic        committed;
    int          commit_cycle;
    logic        addr_valid;
    int          addr_cycle;
    pa_t         pa;
    logic        fault;
    logic        data_valid;
    int          data_cycle;
    xword_t      data;
    logic        poison;
    logic        reported;
    logic        op_done_seen;
    int          op_done_cycle;
    int          head_since;     // first cycle at the ROB head, -1 before
    int          ready_since;    // first cycle at the head with its ordering held
    int          disp_cycle;
  } sq_entry_t;

  typedef struct {
    logic                    barrier;
    logic [LINE_ADDR_W-1:0]  line;
    logic [LINE_BYTES-1:0]   mask;
    logic [LINE_BYTES*8-1:0] data;
    logic [LINE_BYTES-1:0]   byte_poison;
    logic                    any_poison;            // some merged store had poisoned data
    int unsigned             byte_seq[LINE_BYTES];
    logic                    offered;
    logic                    started;               // offered to the drain at least once
    logic                    inflight;
    logic                    parked;
    int                      csb_idx;
    int                      write_cycle;
  } csb_entry_t;

  typedef struct {
    rob_idx_t    rob;
    logic        is_load;
    int          sq_idx;
    int unsigned seq;
    pa_t         pa;
    lcr_size_e   size;
    sq_idx_t     sq_tail;
    int          ready_cycle;
    int          disp_cycle;
  } rob_op_t;

  typedef struct {
    lcr_op_e    op;
    pa_t        pa;
    lcr_size_e  size;
    xword_t     data;
    logic       poison;
    logic       fault;
    int         addr_delay;
    int         data_delay;
    int         life;        // loads and atomics: cycles before they may commit
    logic [3:0] pred;
    logic [3:0] succ;
    logic       tso;
    logic       fence_i;
  } op_desc_t;

  typedef struct {
    int          sq_idx;
    int unsigned seq;
    int          due;
  } issue_t;

  sq_entry_t                           sq_model                [SQ_DEPTH];
  int                                  sq_head_m;
  int                                  sq_tail_m;
  int                                  sq_count_m;
  csb_entry_t                          csb_q                   [       $];
  rob_op_t                             rob_q                   [       $];
  op_desc_t                            script_q                [       $];
  issue_t                              addr_pend               [       $];
  issue_t                              data_pend               [       $];
  rob_idx_t                            next_rob;
  int unsigned                         next_seq;
  int                                  cycle;

  logic              [            7:0] mem_value               [    pa_t];
  int unsigned                         mem_seq                 [    pa_t];
  logic              [            7:0] gold_value              [    pa_t];
  int unsigned                         gold_seq                [    pa_t];

  // Expected store-done and wake events
  int                                  wake_data_due           [SQ_DEPTH];
  int                                  wake_leave_due          [SQ_DEPTH];
  int                                  wake_data_seen          [SQ_DEPTH];
  int                                  wake_leave_seen         [SQ_DEPTH];

  // Cache side of the drain
  logic                                cache_busy;
  int                                  cache_rsp_cycle;
  int                                  cache_rsp_idx;
  lcr_drain_status_e                   cache_rsp_status;
  logic                                line_owned              [logic      [LINE_ADDR_W-1:0]];
  logic                                line_fresh              [logic      [LINE_ADDR_W-1:0]];
  int                                  retry_at                [       $];
  int                                  stall_until;

  // Knobs
  int                                  p_load;
  int                                  p_fence;
  int                                  p_atomic;
  int                                  p_misaligned;
  int                                  p_fault;
  int                                  p_poison;
  int                                  p_flush;
  int                                  p_probe;
  int                                  p_ready;
  int                                  commit_rate;
  int                                  wide_rate;
  int                                  random_ops;
  int                                  random_left;
  logic                                dispatch_on;
  logic                                stall_phases;

  // Observed this cycle
  logic                                obs_move;
  int                                  obs_drain_new;
  logic              [LINE_ADDR_W-1:0] obs_drain_line;
  logic                                prev_drain_hold;
  lcr_drain_req_t                      prev_drain_req;
  logic              [ DISPATCH_W-1:0] disp_slot_used;
  int                                  flush_commit_count;

  // Counters
  int unsigned                         checks;
  int unsigned                         errors;
  int unsigned                         cov_fwd_full;
  int unsigned                         cov_fwd_partial;
  int unsigned                         cov_fwd_nodata;
  int unsigned                         cov_fwd_none;
  int unsigned                         cov_fwd_poison;
  int unsigned                         cov_fwd_younger_ignored;
  int unsigned                         cov_csb_multi;
  int unsigned                         cov_coalesce;
  int unsigned                         cov_new_barrier;
  int unsigned                         cov_new_started;
  int unsigned                         cov_need_m;
  int unsigned                         cov_pass_parked;
  int unsigned                         cov_pass_line;
  int unsigned                         cov_out_of_age;
  int unsigned                         cov_merge_poison;
  int unsigned                         cov_flush;
  int unsigned                         cov_flush_committed;
  int unsigned                         cov_flush_wrap;
  int unsigned                         cov_trap;
  int unsigned                         cov_fence_wait;
  int unsigned                         cov_fence_i;
  int unsigned                         cov_tso;
  int unsigned                         cov_barrier_move;
  int unsigned                         cov_commit2;
  int unsigned                         cov_addr_first;
  int unsigned                         cov_data_first;
  int unsigned                         cov_same_cycle;
  int unsigned                         cov_csb_full;
  int unsigned                         stores_committed;
  int unsigned                         stores_drained_bytes;
  int                                  last_progress;

  // HELPERS
  function automatic int nbytes(lcr_size_e size);
    return 1 << size;
  endfunction

  function automatic logic is_store(sq_entry_t e);
    return e.op == OP_STORE;
  endfunction

  function automatic logic is_barrier_fence(sq_entry_t e);
    return e.op == OP_FENCE && (e.tso || (e.pred[FENCE_W_BIT] && e.succ[FENCE_W_BIT]));
  endfunction

  function automatic logic is_drain_fence(sq_entry_t e);
    return e.op == OP_FENCE && (e.fence_i || (!e.tso && e.pred[FENCE_W_BIT] && e.succ[FENCE_R_BIT]));
  endfunction

  // An atomic with aq holds younger loads too. This bench gives no atomic done, so it holds them until commit.
  function automatic logic is_block_fence(sq_entry_t e);
    return (e.op == OP_FENCE && (e.tso || e.succ[FENCE_R_BIT])) ||
        (e.op inside {OP_LR, OP_SC, OP_AMO} && e.aq);
  endfunction

  // The block output is registered, so an aq atomic committed in the last cycle may still show.
  function automatic logic atomic_just_committed(rob_idx_t rob);
    for (int i = 0; i < int'(SQ_DEPTH); i++) begin
      if (sq_model[i].committed && sq_model[i].rob == rob && sq_model[i].op inside {OP_LR, OP_SC, OP_AMO} &&
          sq_model[i].aq && sq_model[i].commit_cycle >= cycle - 1)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int wrap_sq(int idx);
    int depth = int'(SQ_DEPTH);
    return (idx % depth + depth) % depth;
  endfunction

  function automatic logic older(rob_idx_t a, rob_idx_t b, rob_idx_t head);
    return rob_idx_t'(a - head) < rob_idx_t'(b - head);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic logic chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic rob_idx_t head_now();
    return rob_q.size() > 0 ? rob_q[0].rob : next_rob;
  endfunction

  function automatic int csb_data_count();
    int n = 0;
    foreach (csb_q[i]) if (!csb_q[i].barrier) n++;
    return n;
  endfunction

  function automatic int committed_store_count();
    int n = 0;
    for (int k = 0; k < sq_count_m; k++) begin
      int i = wrap_sq(sq_head_m + k);
      if (sq_model[i].committed && is_store(sq_model[i])) n++;
    end
    return n;
  endfunction

  function automatic logic model_drained();
    return committed_store_count() == 0 && csb_data_count() == 0;
  endfunction

  // Oldest pending CSB entry of a line
  function automatic int csb_find_line(logic [LINE_ADDR_W-1:0] line);
    foreach (csb_q[i]) if (!csb_q[i].barrier && csb_q[i].line == line) return i;
    return -1;
  endfunction

  // An entry may start draining: no barrier ahead of it, no older entry of its line, not parked or in flight
  function automatic logic csb_eligible(int pos);
    if (csb_q[pos].barrier || csb_q[pos].parked || csb_q[pos].inflight || csb_q[pos].offered)
      return 1'b0;
    for (int i = 0; i < pos; i++) begin
      if (csb_q[i].barrier) return 1'b0;
      if (csb_q[i].line == csb_q[pos].line) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic csb_any_parked();
    foreach (csb_q[i]) if (csb_q[i].parked) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int rob_find(rob_idx_t rob);
    foreach (rob_q[i]) if (rob_q[i].rob == rob) return i;
    return -1;
  endfunction

  function automatic int sq_find_rob(rob_idx_t rob);
    for (int k = 0; k < sq_count_m; k++) begin
      int i = wrap_sq(sq_head_m + k);
      if (!sq_model[i].committed && sq_model[i].rob == rob) return i;
    end
    return -1;
  endfunction

  // Drop leading barriers, which order nothing once every older entry has drained
  task automatic csb_prune();
    while (csb_q.size() > 0 && csb_q[0].barrier) csb_q.pop_front();
  endtask

  // ADDRESSES
  function automatic pa_t pick_addr(lcr_size_e size, logic misaligned_ok);
    int line;
    int offset;
    int n = nbytes(size);
    line = chance(wide_rate) ? rand_range(0, WIDE_LINES - 1) : rand_range(0, HOT_LINES - 1);
    if (misaligned_ok && n > 1 && chance(p_misaligned)) offset = rand_range(0, LINE_BYTES - n);
    else offset = rand_range(0, LINE_BYTES / n - 1) * n;
    return MEM_BASE + pa_t'(line * LINE_BYTES + offset);
  endfunction

  function automatic op_desc_t random_desc();
    op_desc_t d;
    int kind = $urandom_range(99);
    d = '{
        op: OP_LOAD,
        pa: '0,
        size: SIZE_B,
        data: '0,
        poison: 1'b0,
        fault: 1'b0,
        addr_delay: 0,
        data_delay: 0,
        life: 0,
        pred: '0,
        succ: '0,
        tso: 1'b0,
        fence_i: 1'b0
    };
    d.size = lcr_size_e'($urandom_range(3));
    d.pa = pick_addr(d.size, 1'b1);
    d.data = {$urandom, $urandom};
    d.addr_delay = chance(20) ? rand_range(10, 40) : rand_range(1, 8);
    d.data_delay = chance(20) ? rand_range(10, 40) : rand_range(1, 8);
    d.life = rand_range(4, 50);
    if (kind < p_load) begin
      d.op = OP_LOAD;
    end else if (kind < p_load + p_fence) begin
      d.op = OP_FENCE;
      case ($urandom_range(
          7
      ))
        0: begin
          d.pred = 4'b0011;
          d.succ = 4'b0011;
        end
        1: begin
          d.pred = 4'b0001;
          d.succ = 4'b0001;
        end
        2: begin
          d.pred = 4'b0001;
          d.succ = 4'b0010;
        end
        3: begin
          d.pred = 4'b0010;
          d.succ = 4'b0011;
        end
        4: begin
          d.pred = 4'b0011;
          d.succ = 4'b0011;
          d.tso  = 1'b1;
        end
        5: d.fence_i = 1'b1;
        6: begin
          d.pred = 4'b1100;
          d.succ = 4'b1100;
        end
        default: begin
          d.pred = 4'b0010;
          d.succ = 4'b0010;
        end
      endcase
    end else if (kind < p_load + p_fence + p_atomic) begin
      d.op = lcr_op_e'(rand_range(int'(OP_LR), int'(OP_AMO)));
    end else begin
      d.op = OP_STORE;
      d.poison = chance(p_poison);
      d.fault = chance(p_fault);
    end
    return d;
  endfunction

  function automatic op_desc_t make_store(pa_t pa, lcr_size_e size, int addr_delay, int data_delay);
    op_desc_t d = random_desc();
    d.op = OP_STORE;
    d.pa = pa;
    d.size = size;
    d.poison = 1'b0;
    d.fault = 1'b0;
    d.addr_delay = addr_delay;
    d.data_delay = data_delay;
    return d;
  endfunction

  function automatic op_desc_t make_load(pa_t pa, lcr_size_e size, int life);
    op_desc_t d = random_desc();
    d.op   = OP_LOAD;
    d.pa   = pa;
    d.size = size;
    d.life = life;
    return d;
  endfunction

  function automatic op_desc_t make_fence(logic [3:0] pred, logic [3:0] succ, logic tso,
                                          logic fence_i);
    op_desc_t d = random_desc();
    d.op = OP_FENCE;
    d.pred = pred;
    d.succ = succ;
    d.tso = tso;
    d.fence_i = fence_i;
    return d;
  endfunction

  // EXPECTED FORWARDING
  task automatic expect_sq_fwd(lcr_fwd_req_t req, output lcr_fwd_rsp_t rsp, output int kind);
    int n_older;
    int n = nbytes(req.size);
    rsp = '0;
    kind = 0;
    n_older = wrap_sq(int'(req.sq_tail) - sq_head_m);
    if (n_older > sq_count_m) n_older = sq_count_m;
    for (int k = n_older - 1; k >= 0; k--) begin
      int i = wrap_sq(sq_head_m + k);
      sq_entry_t e = sq_model[i];
      pa_t lo, hi;
      if (!e.valid || !is_store(e) || !e.addr_valid || e.fault) continue;
      lo = e.pa;
      hi = e.pa + pa_t'(nbytes(e.size));
      if (req.paddr + pa_t'(n) <= lo || hi <= req.paddr) continue;
      if (lo <= req.paddr && req.paddr + pa_t'(n) <= hi && e.data_valid) begin
        for (int b = 0; b < n; b++) begin
          int src = int'(req.paddr - lo) + b;
          rsp.mask[b] = 1'b1;
          rsp.data[8*b+:8] = e.data[8*src+:8];
        end
        rsp.poison = e.poison;
        kind = e.poison ? 4 : 1;
      end else begin
        rsp.replay = 1'b1;
        rsp.wait_idx = sq_idx_t'(i);
        kind = e.data_valid ? 2 : 3;
      end
      return;
    end
  endtask

  // poison_must: a forwarded byte came from poisoned data. poison_may: a supplying entry merged poisoned data.
  task automatic expect_csb_fwd(lcr_fwd_req_t req, output lcr_fwd_rsp_t rsp,
                                output logic poison_must, output logic poison_may,
                                output int sources);
    int n = nbytes(req.size);
    int first_source;
    rsp = '0;
    poison_must = 1'b0;
    poison_may = 1'b0;
    sources = 0;
    first_source = -1;
    for (int b = 0; b < n; b++) begin
      pa_t a = req.paddr + pa_t'(b);
      logic [LINE_ADDR_W-1:0] line = a[PA_W-1:LINE_OFF_W];
      int off = int'(a[LINE_OFF_W-1:0]);
      for (int i = csb_q.size() - 1; i >= 0; i--) begin
        if (csb_q[i].barrier || csb_q[i].line != line || !csb_q[i].mask[off]) continue;
        rsp.mask[b] = 1'b1;
        rsp.data[8*b+:8] = csb_q[i].data[8*off+:8];
        poison_must |= csb_q[i].byte_poison[off];
        poison_may |= csb_q[i].any_poison;
        if (first_source != i) begin
          if (first_source >= 0) sources = 2;
          else sources = 1;
          first_source = i;
        end
        break;
      end
    end
  endtask

  // MODEL UPDATES
  task automatic csb_insert_store(int idx);
    sq_entry_t e = sq_model[idx];
    logic [LINE_ADDR_W-1:0] line = e.pa[PA_W-1:LINE_OFF_W];
    int target = -1;
    int off = int'(e.pa[LINE_OFF_W-1:0]);
    for (int i = csb_q.size() - 1; i >= 0; i--) begin
      if (csb_q[i].barrier) begin
        if (csb_find_line(line) >= 0 && csb_find_line(line) < i) cov_new_barrier++;
        break;
      end
      if (csb_q[i].line == line) begin
        if (csb_q[i].started) cov_new_started++;
        else target = i;
        if (target >= 0 && csb_q[i].any_poison != e.poison) cov_merge_poison++;
        break;
      end
    end
    if (target < 0) begin
      csb_entry_t c;
      c.barrier = 1'b0;
      c.line = line;
      c.mask = '0;
      c.data = '0;
      c.byte_poison = '0;
      c.any_poison = 1'b0;
      foreach (c.byte_seq[b]) c.byte_seq[b] = 0;
      c.offered  = 1'b0;
      c.started  = 1'b0;
      c.inflight = 1'b0;
      c.parked   = 1'b0;
      c.csb_idx  = -1;
      if (csb_data_count() >= CSB_DEPTH) fail("CSB took a new entry while 16 entries were held");
      csb_q.push_back(c);
      target = csb_q.size() - 1;
    end else begin
      cov_coalesce++;
    end
    for (int b = 0; b < nbytes(e.size); b++) begin
      csb_q[target].mask[off+b] = 1'b1;
      csb_q[target].data[8*(off+b)+:8] = e.data[8*b+:8];
      csb_q[target].byte_poison[off+b] = e.poison;
      csb_q[target].byte_seq[off+b] = e.seq;
    end
    csb_q[target].any_poison |= e.poison;
    csb_q[target].write_cycle = cycle;
  endtask

  task automatic sq_pop_head();
    sq_model[sq_head_m].valid = 1'b0;
    sq_head_m = wrap_sq(sq_head_m + 1);
    sq_count_m--;
  endtask

  // RESET OF THE MODEL
  task automatic model_reset();
    foreach (sq_model[i]) sq_model[i].valid = 1'b0;
    sq_head_m  = 0;
    sq_tail_m  = 0;
    sq_count_m = 0;
    csb_q.delete();
    rob_q.delete();
    addr_pend.delete();
    data_pend.delete();
    next_rob = '0;
    foreach (wake_data_due[i]) wake_data_due[i] = -1;
    foreach (wake_leave_due[i]) wake_leave_due[i] = -1;
    foreach (wake_data_seen[i]) wake_data_seen[i] = -1;
    foreach (wake_leave_seen[i]) wake_leave_seen[i] = -1;
    cache_busy = 1'b0;
    retry_at.delete();
    prev_drain_hold = 1'b0;
    parked_last = 1'b0;
  endtask

  // INPUT DRIVE
  logic                      drv_flush;
  rob_idx_t                  drv_flush_idx;
  int                        drv_commit_ops;  // ROB ops committed this cycle
  int                        drv_commit_sq;
  logic                      drv_trap;
  int                        drv_addr_pick;
  int                        drv_data_pick;
  int                        drv_fwd_load                                    [  LD_PIPES];
  op_desc_t                  drv_group                                       [DISPATCH_W];
  logic     [DISPATCH_W-1:0] drv_group_valid;

  task automatic drive_idle();
    flush_valid = 1'b0;
    flush_rob_idx = '0;
    rob_head = '0;
    disp = '0;
    disp_fire = 1'b0;
    info_idx = '0;
    addr_wr_valid = 1'b0;
    addr_wr_idx = '0;
    addr_wr_pa = '0;
    addr_wr_size = SIZE_B;
    addr_wr_fault = 1'b0;
    addr_wr_io = 1'b0;
    std_valid = 1'b0;
    std_issue = '0;
    commit_sq_cnt = '0;
    fwd_req = '0;
    drain_ready = 1'b0;
    drain_rsp = '0;
    retry = 1'b0;
  endtask

  task automatic drive_cache();
    drain_rsp = '0;
    retry = 1'b0;
    if (cache_busy && cache_rsp_cycle == cycle) begin
      drain_rsp.valid   = 1'b1;
      drain_rsp.csb_idx = csb_idx_t'(cache_rsp_idx);
      drain_rsp.status  = cache_rsp_status;
    end
    if (retry_at.size() > 0 && retry_at[0] <= cycle && !drain_rsp.valid) begin
      retry = 1'b1;
      void'(retry_at.pop_front());
    end
    if (stall_phases && cycle >= stall_until + 400 && chance(1))
      stall_until = cycle + rand_range(100, 400);
    drain_ready = !cache_busy && cycle >= stall_until && chance(p_ready);
  endtask

  task automatic drive_rob();
    int loads = 0;
    int sq_ops = 0;
    int i = 0;
    rob_head = head_now();
    drv_commit_ops = 0;
    drv_commit_sq = 0;
    drv_trap = 1'b0;
    drv_flush = 1'b0;
    drv_flush_idx = '0;
    flush_commit_count = 0;

    // Commit in order
    if (chance(commit_rate)) begin
      while (i < rob_q.size()) begin
        rob_op_t op = rob_q[i];
        logic atomic = !op.is_load && sq_model[op.sq_idx].op inside {OP_LR, OP_SC, OP_AMO};
        if (op.is_load || atomic) begin
          if (op.ready_cycle > cycle) break;
          if (atomic && sq_model[op.sq_idx].op != OP_LR && !sq_model[op.sq_idx].data_valid) break;
          if (op.is_load && loads == COMMIT_LQ_W) break;
          if (!op.is_load) begin
            if (sq_ops == COMMIT_SQ_W) break;
            sq_ops++;
          end else begin
            loads++;
          end
        end else begin
          sq_entry_t e = sq_model[op.sq_idx];
          if (sq_ops == COMMIT_SQ_W) break;
          if (e.op == OP_STORE) begin
            if (!e.reported) break;
            if (e.fault) begin
              drv_trap = 1'b1;
              break;
            end
          end else if (!e.op_done_seen) begin
            break;
          end
          sq_ops++;
        end
        i++;
        if (chance(10)) break;
      end
    end
    drv_commit_ops = i;
    drv_commit_sq  = sq_ops;
    if (sq_ops == 2) cov_commit2++;

    // Trap at the head, or a mispredict from a random younger op
    if (drv_trap) begin
      drv_flush = 1'b1;
      drv_flush_idx = rob_q[i].rob;
      cov_trap++;
    end else if (rob_q.size() > i && chance(p_flush)) begin
      int j = rand_range(i, rob_q.size() - 1);
      drv_flush = 1'b1;
      drv_flush_idx = rob_q[j].rob;
      if (j > i && rob_q[j-1].rob != rob_idx_t'(rob_q[j].rob - 1) && chance(50))
        drv_flush_idx = rob_q[j].rob - 1;
    end
    flush_valid   = drv_flush;
    flush_rob_idx = drv_flush_idx;
    commit_sq_cnt = drv_commit_sq[$bits(commit_sq_cnt)-1:0];
  endtask

  task automatic drive_dispatch();
    int n_sq = 0;
    int occupancy = int'(rob_idx_t'(next_rob - head_now()));
    rob_idx_t rob = next_rob;
    disp = '0;
    disp_fire = 1'b0;
    drv_group_valid = '0;

    if (!dispatch_on || sq_count_m > SQ_DEPTH - DISPATCH_W || occupancy > ROB_WINDOW || !chance(
            60
        )) begin
      // A group offered in a flush cycle must be ignored
      if (drv_flush && chance(30)) begin
        disp_fire = 1'b1;
        for (int k = 0; k < DISPATCH_W; k++) begin
          disp[k].valid = 1'b1;
          disp[k].op = OP_STORE;
          disp[k].rob_idx = drv_flush_idx + rob_idx_t'(k);
        end
      end
      return;
    end

    for (int k = 0; k < DISPATCH_W; k++) begin
      if (chance(8)) continue;
      if (script_q.size() > 0) begin
        drv_group[k] = script_q.pop_front();
      end else if (random_left > 0) begin
        drv_group[k] = random_desc();
        random_left--;
      end else begin
        break;
      end
      drv_group_valid[k] = 1'b1;
      if (chance(15)) rob = rob + rob_idx_t'(rand_range(1, 3));
      disp[k].valid = 1'b1;
      disp[k].op = drv_group[k].op;
      disp[k].rob_idx = rob;
      disp[k].size = drv_group[k].size;
      disp[k].amo = lcr_amo_e'($urandom_range(8));
      disp[k].aq = chance(20);
      disp[k].rl = chance(20);
      disp[k].fence_pred = drv_group[k].pred;
      disp[k].fence_succ = drv_group[k].succ;
      disp[k].fence_tso = drv_group[k].tso;
      disp[k].fence_i = drv_group[k].fence_i;
      rob = rob + 1'b1;
    end
    if (drv_group_valid != '0) disp_fire = 1'b1;

    // A flush cycle ignores the group, which is offered again later
    if (drv_flush && disp_fire) begin
      for (int k = DISPATCH_W - 1; k >= 0; k--)
      if (drv_group_valid[k]) script_q.push_front(drv_group[k]);
      drv_group_valid = '0;
    end
  endtask

  task automatic drive_issue();
    addr_wr_valid = 1'b0;
    std_valid = 1'b0;
    drv_addr_pick = -1;
    drv_data_pick = -1;

    // Address write, oldest due first with random picks
    foreach (addr_pend[k]) begin
      int i = addr_pend[k].sq_idx;
      if (addr_pend[k].due > cycle) continue;
      if (!sq_model[i].valid || sq_model[i].seq != addr_pend[k].seq) continue;
      if (drv_addr_pick >= 0 && chance(50)) continue;
      drv_addr_pick = k;
    end
    if (drv_addr_pick >= 0) begin
      int i = addr_pend[drv_addr_pick].sq_idx;
      addr_wr_valid = 1'b1;
      addr_wr_idx = sq_idx_t'(i);
      addr_wr_pa = sq_model[i].pa;
      addr_wr_size = sq_model[i].size;
      addr_wr_fault = sq_model[i].fault;
      addr_wr_io = 1'b0;
    end

    foreach (data_pend[k]) begin
      int i = data_pend[k].sq_idx;
      if (data_pend[k].due > cycle) continue;
      if (!sq_model[i].valid || sq_model[i].seq != data_pend[k].seq) continue;
      if (drv_data_pick >= 0 && chance(50)) continue;
      drv_data_pick = k;
    end
    if (drv_data_pick >= 0) begin
      int i = data_pend[drv_data_pick].sq_idx;
      std_valid = 1'b1;
      std_issue.sq_idx = sq_idx_t'(i);
      std_issue.data = sq_model[i].data;
      std_issue.poison = sq_model[i].poison;
    end
  endtask

  task automatic drive_search();
    fwd_req = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      drv_fwd_load[p] = -1;
      if (rob_q.size() == 0 || !chance(80)) continue;
      for (int tries = 0; tries < 4; tries++) begin
        int j = rand_range(0, rob_q.size() - 1);
        if (rob_q[j].is_load && rob_q[j].disp_cycle < cycle) begin
          drv_fwd_load[p] = j;
          break;
        end
      end
      if (drv_fwd_load[p] < 0) continue;
      fwd_req[p].valid = 1'b1;
      fwd_req[p].lq_idx = lq_idx_t'(rob_q[drv_fwd_load[p]].seq % LQ_DEPTH);
      fwd_req[p].paddr = rob_q[drv_fwd_load[p]].pa;
      fwd_req[p].size = rob_q[drv_fwd_load[p]].size;
      fwd_req[p].sq_tail = rob_q[drv_fwd_load[p]].sq_tail;
      fwd_req[p].line_mask =
          access_line_mask(rob_q[drv_fwd_load[p]].pa[LINE_OFF_W-1:0], rob_q[drv_fwd_load[p]].size);
    end
    if (sq_count_m > 0) info_idx = sq_idx_t'(wrap_sq(sq_head_m + rand_range(0, sq_count_m - 1)));
  endtask

  // OUTPUT CHECKS
  task automatic check_alloc();
    int n_sq = 0;
    int model_free = SQ_DEPTH - sq_count_m;
    int leavers = 0;

    // Free count; committed fences and atomics at the head may leave without a CSB write
    for (int k = 0; k < sq_count_m; k++) begin
      int i = wrap_sq(sq_head_m + k);
      if (!sq_model[i].committed || is_store(sq_model[i]) || is_barrier_fence(sq_model[i])) break;
      leavers++;
    end
    checks++;
    if (int'(sq_free) < model_free || int'(sq_free) > model_free + leavers)
      fail($sformatf("sq_free_o %0d, model %0d (+%0d leaving)", sq_free, model_free, leavers));
    else for (int k = 0; k < int'(sq_free) - model_free; k++) sq_pop_head();

    for (int k = 0; k < DISPATCH_W; k++) begin
      checks++;
      if (sq_alloc_idx[k] != sq_idx_t'(wrap_sq(sq_tail_m + k)))
        fail($sformatf(
             "sq_alloc_idx_o[%0d] %0d, expected %0d", k, sq_alloc_idx[k], wrap_sq(sq_tail_m + k)));
    end

    for (int k = 0; k < DISPATCH_W; k++) begin
      logic expect_valid;
      if (disp_fire && !flush_valid && disp[k].valid) begin
        checks++;
        if (sq_tail_at_slot[k] != sq_idx_t'(wrap_sq(sq_tail_m + n_sq)))
          fail($sformatf(
               "sq_tail_at_slot_o[%0d] %0d, expected %0d",
               k,
               sq_tail_at_slot[k],
               wrap_sq(
                   sq_tail_m + n_sq
               )
               ));
        if (disp[k].op != OP_LOAD && disp[k].op != OP_VLOAD) n_sq++;
      end
    end
    for (int k = 0; k < DISPATCH_W; k++) begin
      checks++;
      if (sq_alloc_valid[k] != (disp_fire && !flush_valid && k < n_sq))
        fail($sformatf(
             "sq_alloc_valid_o[%0d] %0b with %0d SQ ops, flush %0b",
             k,
             sq_alloc_valid[k],
             n_sq,
             flush_valid
             ));
    end
  endtask

  task automatic check_static();
    int i = int'(info_idx);
    if (sq_count_m == 0 || !sq_model[i].valid) return;
    checks++;
    if (info_op != sq_model[i].op || info_size != sq_model[i].size || info_rob_idx != sq_model[i].rob)
      fail($sformatf(
           "static info of entry %0d: op %0d size %0d rob %0d, expected %0d %0d %0d",
           i,
           info_op,
           info_size,
           info_rob_idx,
           sq_model[i].op,
           sq_model[i].size,
           sq_model[i].rob
           ));
  endtask

  task automatic check_kill();
    logic [SQ_DEPTH-1:0] expect_kill = '0;
    if (flush_valid) begin
      for (int k = 0; k < sq_count_m; k++) begin
        int i = wrap_sq(sq_head_m + k);
        if (!sq_model[i].committed && rob_at_or_younger(sq_model[i].rob, flush_rob_idx, rob_head))
          expect_kill[i] = 1'b1;
      end
    end
    checks++;
    if (sq_kill != expect_kill) fail($sformatf("sq_kill_o %h, expected %h", sq_kill, expect_kill));
  endtask

  task automatic check_st_done();
    for (int p = 0; p < 2; p++) begin
      int i;
      if (!st_done_valid[p]) continue;
      checks++;
      i = sq_find_rob(st_done[p].rob_idx);
      if (i < 0 || !is_store(sq_model[i])) begin
        fail($sformatf("st_done port %0d for ROB %0d, which is no live store", p, st_done[p].rob_idx
             ));
        continue;
      end
      if (sq_model[i].reported) fail($sformatf("store ROB %0d reported twice", st_done[p].rob_idx));
      if (!sq_model[i].addr_valid || !sq_model[i].data_valid || cycle <= sq_model[i].addr_cycle)
        fail($sformatf("store ROB %0d reported before its address and data", st_done[p].rob_idx));
      if (st_done[p].fault != sq_model[i].fault)
        fail($sformatf(
             "store ROB %0d reported fault %0b, expected %0b",
             st_done[p].rob_idx,
             st_done[p].fault,
             sq_model[i].fault
             ));
      if (sq_model[i].data_cycle <= sq_model[i].addr_cycle && (p != 0 || cycle != sq_model[i].addr_cycle + 1))
        fail($sformatf(
             "store ROB %0d with data first reported on port %0d at +%0d, expected port 0 at +1",
             st_done[p].rob_idx,
             p,
             cycle - sq_model[i].addr_cycle
             ));
      sq_model[i].reported = 1'b1;
    end

    // Every store with address and data reports within two cycles
    for (int k = 0; k < sq_count_m; k++) begin
      int i = wrap_sq(sq_head_m + k);
      sq_entry_t e = sq_model[i];
      int due;
      if (!is_store(e) || e.reported || !e.addr_valid || !e.data_valid) continue;
      due = (e.addr_cycle + 1 > e.data_cycle ? e.addr_cycle + 1 : e.data_cycle) + 1;
      if (cycle > due) begin
        fail($sformatf("store ROB %0d not reported by cycle %0d", e.rob, due));
        sq_model[i].reported = 1'b1;
      end
    end
  endtask

  task automatic check_op_done();
    // Fence at the head waits for its ordering, once per fence
    for (int k = 0; k < sq_count_m; k++) begin
      int i = wrap_sq(sq_head_m + k);
      if (sq_model[i].committed || sq_model[i].op != OP_FENCE || sq_model[i].op_done_seen) continue;
      if (sq_model[i].rob == rob_head) begin
        if (sq_model[i].head_since < 0) sq_model[i].head_since = cycle;
        if (is_drain_fence(sq_model[i]) && !model_drained()) sq_model[i].ready_since = -1;
        else if (sq_model[i].ready_since < 0) sq_model[i].ready_since = cycle;
      end
    end

    if (op_done_valid) begin
      int i = sq_find_rob(op_done.rob_idx);
      checks++;
      if (op_done.kind != DONE_FENCE) begin
        fail($sformatf("op_done kind %0d from the SQ", op_done.kind));
      end else if (i < 0 || sq_model[i].op != OP_FENCE) begin
        fail($sformatf("fence done for ROB %0d, which is no live fence", op_done.rob_idx));
      end else begin
        if (sq_model[i].op_done_seen) fail($sformatf("fence ROB %0d done twice", op_done.rob_idx));
        if (sq_model[i].head_since < 0 || sq_model[i].head_since > cycle)
          fail($sformatf("fence ROB %0d done before it reached the ROB head", op_done.rob_idx));
        if (is_drain_fence(sq_model[i]) && !model_drained())
          fail($sformatf(
               "fence ROB %0d done with %0d committed stores in the SQ and %0d in the CSB",
               op_done.rob_idx,
               committed_store_count(),
               csb_data_count()
               ));
        if (op_done.fault) fail($sformatf("fence ROB %0d done with fault", op_done.rob_idx));
        if (is_drain_fence(sq_model[i]) && sq_model[i].head_since < cycle - 1) cov_fence_wait++;
        if (sq_model[i].fence_i) cov_fence_i++;
        if (sq_model[i].tso) cov_tso++;
        sq_model[i].op_done_seen  = 1'b1;
        sq_model[i].op_done_cycle = cycle;
      end
    end

    // A fence whose ordering holds at the head completes within a few cycles
    for (int k = 0; k < sq_count_m; k++) begin
      int i = wrap_sq(sq_head_m + k);
      sq_entry_t e = sq_model[i];
      if (e.committed || e.op != OP_FENCE || e.op_done_seen || e.head_since < 0) continue;
      if (e.rob != rob_head || e.ready_since < 0) continue;
      if (cycle > e.ready_since + 4) begin
        fail($sformatf("fence ROB %0d at the head since cycle %0d is not done", e.rob, e.head_since
             ));
        sq_model[i].op_done_seen  = 1'b1;
        sq_model[i].op_done_cycle = cycle;
      end
    end
  endtask

  task automatic check_head();
    int first = -1;
    for (int k = 0; k < sq_count_m; k++) begin
      int i = wrap_sq(sq_head_m + k);
      if (!sq_model[i].committed) begin
        first = i;
        break;
      end
    end
    checks++;
    if (head_unc_valid != (first >= 0)) begin
      fail($sformatf("sq_head_uncommitted_valid_o %0b, expected %0b", head_unc_valid, first >= 0));
    end else if (first >= 0) begin
      if (head_unc_idx != sq_idx_t'(first) || head_unc_rob != sq_model[first].rob)
        fail($sformatf(
             "oldest uncommitted entry %0d ROB %0d, expected %0d ROB %0d",
             head_unc_idx,
             head_unc_rob,
             first,
             sq_model[first].rob
             ));
      if (is_store(sq_model[first])) begin
        if (head_unc_addr_done && !sq_model[first].addr_valid)
          fail("oldest uncommitted store shows addr_done before its address write");
        if (!head_unc_addr_done && sq_model[first].addr_valid && cycle > sq_model[first].addr_cycle + 2)
          fail("oldest uncommitted store without addr_done two cycles after its address write");
      end
    end
  endtask

  // Both queues answer a search one cycle later, in the load's L3, from their own registers. The
  // expected answer is taken from the model in the search cycle and compared in the next one.
  logic [LD_PIPES-1:0] answer_pending = '0;
  lcr_fwd_req_t [LD_PIPES-1:0] pending_req;
  lcr_fwd_rsp_t [LD_PIPES-1:0] pending_sq;
  lcr_fwd_rsp_t [LD_PIPES-1:0] pending_csb;
  logic [LD_PIPES-1:0] pending_poison_must;
  logic [LD_PIPES-1:0] pending_poison_may;

  task automatic check_answers();
    for (int p = 0; p < LD_PIPES; p++) begin
      lcr_fwd_req_t req;
      lcr_fwd_rsp_t exp_sq;
      lcr_fwd_rsp_t exp_csb;
      if (!answer_pending[p]) continue;
      answer_pending[p] = 1'b0;
      req = pending_req[p];
      exp_sq = pending_sq[p];
      exp_csb = pending_csb[p];
      checks++;
      if (sq_fwd_rsp[p].mask != exp_sq.mask || sq_fwd_rsp[p].replay != exp_sq.replay ||
          (exp_sq.replay && sq_fwd_rsp[p].wait_idx != exp_sq.wait_idx) ||
          (exp_sq.mask != 0 && (sq_fwd_rsp[p].poison != exp_sq.poison)))
        fail($sformatf(
             "SQ search pipe %0d pa %h size %0d tail %0d: mask %h replay %0b wait %0d poison %0b, expected mask %h replay %0b wait %0d poison %0b",
             p,
             req.paddr,
             nbytes(
                 req.size
             ),
             req.sq_tail,
             sq_fwd_rsp[p].mask,
             sq_fwd_rsp[p].replay,
             sq_fwd_rsp[p].wait_idx,
             sq_fwd_rsp[p].poison,
             exp_sq.mask,
             exp_sq.replay,
             exp_sq.wait_idx,
             exp_sq.poison
             ));
      for (int b = 0; b < 8; b++)
      if (exp_sq.mask[b] && sq_fwd_data[p][8*b+:8] !== exp_sq.data[8*b+:8])
        fail($sformatf(
             "SQ search pipe %0d byte %0d in L3: %h, expected %h",
             p,
             b,
             sq_fwd_data[p][8*b+:8],
             exp_sq.data[8*b+:8]
             ));

      checks++;
      if (csb_fwd_rsp[p].mask != exp_csb.mask || csb_fwd_rsp[p].replay)
        fail($sformatf(
             "CSB search pipe %0d pa %h size %0d: mask %h replay %0b, expected mask %h",
             p,
             req.paddr,
             nbytes(
                 req.size
             ),
             csb_fwd_rsp[p].mask,
             csb_fwd_rsp[p].replay,
             exp_csb.mask
             ));
      for (int b = 0; b < 8; b++)
      if (exp_csb.mask[b] && csb_fwd_rsp[p].data[8*b+:8] !== exp_csb.data[8*b+:8])
        fail($sformatf(
             "CSB search pipe %0d pa %h byte %0d: %h, expected %h",
             p,
             req.paddr,
             b,
             csb_fwd_rsp[p].data[8*b+:8],
             exp_csb.data[8*b+:8]
             ));
      if (exp_csb.mask != 0 && ((pending_poison_must[p] && !csb_fwd_rsp[p].poison) ||
                                (!pending_poison_may[p] && csb_fwd_rsp[p].poison)))
        fail($sformatf(
             "CSB search pipe %0d poison %0b, expected %0b",
             p,
             csb_fwd_rsp[p].poison,
             pending_poison_must[p]
             ));
    end
  endtask

  task automatic check_search();
    check_answers();
    for (int p = 0; p < LD_PIPES; p++) begin
      lcr_fwd_rsp_t exp_sq;
      lcr_fwd_rsp_t exp_csb;
      int kind;
      int sources;
      logic poison_must;
      logic poison_may;
      int j = drv_fwd_load[p];
      if (j < 0) continue;
      if (flush_valid && rob_at_or_younger(rob_q[j].rob, flush_rob_idx, rob_head)) continue;
      expect_sq_fwd(fwd_req[p], exp_sq, kind);
      if (trace && kind != 0)
        for (int k = 0; k < sq_count_m; k++) begin
          int i = wrap_sq(sq_head_m + k);
          $display("    sq[%0d] op%0d rob%0d c%0b a%0b pa %h/%0d f%0b d%0b", i, sq_model[i].op,
                   sq_model[i].rob, sq_model[i].committed, sq_model[i].addr_valid, sq_model[i].pa,
                   nbytes(sq_model[i].size), sq_model[i].fault, sq_model[i].data_valid);
        end
      case (kind)
        0: cov_fwd_none++;
        1: cov_fwd_full++;
        2: cov_fwd_partial++;
        3: cov_fwd_nodata++;
        default: cov_fwd_poison++;
      endcase

      // Younger stores past the load's tail that overlap it
      if (kind == 0) begin
        for (int k = wrap_sq(int'(fwd_req[p].sq_tail) - sq_head_m); k < sq_count_m; k++) begin
          sq_entry_t e = sq_model[wrap_sq(sq_head_m+k)];
          if (is_store(e) && e.addr_valid && e.pa[PA_W-1:3] == fwd_req[p].paddr[PA_W-1:3]) begin
            cov_fwd_younger_ignored++;
            break;
          end
        end
      end

      expect_csb_fwd(fwd_req[p], exp_csb, poison_must, poison_may, sources);
      if (sources > 1) cov_csb_multi++;

      answer_pending[p] = 1'b1;
      pending_req[p] = fwd_req[p];
      pending_sq[p] = exp_sq;
      pending_csb[p] = exp_csb;
      pending_poison_must[p] = poison_must;
      pending_poison_may[p] = poison_may;
    end
  endtask

  task automatic check_fences();
    int   oldest = -1;
    logic drained_now = model_drained();

    // Oldest fence holding younger loads
    for (int k = 0; k < sq_count_m; k++) begin
      int i = wrap_sq(sq_head_m + k);
      if (sq_model[i].committed || !is_block_fence(sq_model[i])) continue;
      if (sq_model[i].op_done_seen) continue;
      // A younger load reaches L1 two cycles after dispatch at the earliest
      if (sq_model[i].disp_cycle > cycle - 2) continue;
      oldest = i;
      break;
    end
    if (oldest >= 0) begin
      checks++;
      if (!fence_block_valid) begin
        fail($sformatf("fence ROB %0d pending but fence_block_valid_o low", sq_model[oldest].rob));
      end else if (fence_block_rob != sq_model[oldest].rob) begin
        int i = sq_find_rob(fence_block_rob);
        logic just_done = i >= 0 && sq_model[i].op_done_seen && sq_model[i].op_done_cycle >= cycle - 1 &&
            is_block_fence(
            sq_model[i]
        );
        // A committed atomic is behind the head, so it is not compared by age.
        if (!atomic_just_committed(
                fence_block_rob
            ) && (!just_done || older(
                sq_model[oldest].rob, fence_block_rob, rob_head
            )))
          fail($sformatf(
               "fence_block_rob_o %0d, expected %0d", fence_block_rob, sq_model[oldest].rob));
      end
    end

    checks++;
    if (stores_drained && !drained_now)
      fail($sformatf(
           "stores_drained_o high with %0d committed stores in the SQ and %0d CSB entries",
           committed_store_count(),
           csb_data_count()
           ));
  endtask

  int drained_since;
  int empty_since;
  task automatic check_drained_liveness();
    if (model_drained() && commit_sq_cnt == 0) begin
      if (drained_since < 0) drained_since = cycle;
    end else begin
      drained_since = -1;
    end
    if (drained_since >= 0 && cycle > drained_since + 3 && !stores_drained && committed_store_count() == 0) begin
      logic committed_other = 1'b0;
      for (int k = 0; k < sq_count_m; k++)
      if (sq_model[wrap_sq(sq_head_m+k)].committed) committed_other = 1'b1;
      checks++;
      if (!committed_other) fail("stores_drained_o low although nothing is left to drain");
    end

    checks++;
    if (csb_data_count() > 0 && csb_empty)
      fail($sformatf("csb_empty_o high with %0d entries", csb_data_count()));
    if (csb_data_count() == 0) begin
      if (empty_since < 0) empty_since = cycle;
    end else begin
      empty_since = -1;
    end
    if (empty_since >= 0 && cycle > empty_since + 3 && !csb_empty) begin
      checks++;
      fail("csb_empty_o low although the CSB holds no store");
      empty_since = cycle;
    end
  endtask

  task automatic check_move();
    obs_move = 1'b0;
    checks++;
    if (io_st_valid) fail("uncached store request without an uncached store");
    if (!move_valid || !move_ready) return;
    obs_move = 1'b1;
    // Committed fences and atomics ahead of the moved entry have left
    while (sq_count_m > 0 && sq_model[sq_head_m].committed && !is_store(
        sq_model[sq_head_m]
    ) && !is_barrier_fence(
        sq_model[sq_head_m]
    ))
      sq_pop_head();
    if (sq_count_m == 0 || !sq_model[sq_head_m].committed) begin
      fail("SQ move with no committed entry at the head");
      obs_move = 1'b0;
      return;
    end
    begin
      sq_entry_t e = sq_model[sq_head_m];
      checks++;
      if (move_barrier) begin
        if (!is_barrier_fence(e)) fail($sformatf("barrier moved for ROB %0d op %0d", e.rob, e.op));
        else cov_barrier_move++;
      end else if (!is_store(e)) begin
        fail($sformatf("store moved for ROB %0d op %0d", e.rob, e.op));
      end else begin
        logic [LINE_BYTES-1:0] exp_mask = '0;
        int off = int'(e.pa[LINE_OFF_W-1:0]);
        for (int b = 0; b < nbytes(e.size); b++) exp_mask[off+b] = 1'b1;
        if (move_line != e.pa[PA_W-1:LINE_OFF_W] || move_mask != exp_mask || move_poison != e.poison)
          fail($sformatf(
               "move of ROB %0d: line %h mask %h poison %0b, expected %h %h %0b",
               e.rob,
               move_line,
               move_mask,
               move_poison,
               e.pa[PA_W-1:LINE_OFF_W],
               exp_mask,
               e.poison
               ));
        for (int b = 0; b < nbytes(e.size); b++)
        if (move_word[8*((off+b)%CSB_WR_BYTES)+:8] !== e.data[8*b+:8])
          fail($sformatf(
               "move of ROB %0d byte %0d: %h, expected %h",
               e.rob,
               b,
               move_word[8*((off+b)%CSB_WR_BYTES)+:8],
               e.data[8*b+:8]
               ));
      end
    end
  endtask

  task automatic check_wakes();
    if (wake_data_valid) begin
      wake_data_due[wake_data_idx]  = -1;
      wake_data_seen[wake_data_idx] = cycle;
    end
    if (wake_leave_valid) begin
      wake_leave_due[wake_leave_idx]  = -1;
      wake_leave_seen[wake_leave_idx] = cycle;
    end
    foreach (wake_data_due[i]) begin
      if (wake_data_due[i] >= 0 && cycle > wake_data_due[i]) begin
        fail($sformatf("no data wake for SQ entry %0d", i));
        wake_data_due[i] = -1;
      end
      if (wake_leave_due[i] >= 0 && cycle > wake_leave_due[i]) begin
        fail($sformatf("no leave wake for SQ entry %0d", i));
        wake_leave_due[i] = -1;
      end
    end
  endtask

  task automatic check_drain();
    obs_drain_new = -1;

    // Valid and payload held until ready
    if (prev_drain_hold) begin
      checks++;
      if (!drain_valid || drain_req !== prev_drain_req)
        fail("drain request dropped or changed before ready");
    end
    prev_drain_hold = drain_valid && !drain_ready;
    prev_drain_req  = drain_req;
    if (!drain_valid) return;

    begin
      int pos = csb_find_line(drain_req.line);
      checks++;
      if (pos < 0) begin
        fail($sformatf("drain of line %h, which holds no CSB entry", drain_req.line));
        return;
      end
      if (csb_q[pos].inflight) begin
        fail($sformatf("drain of line %h while its entry is still in flight", drain_req.line));
        return;
      end
      if (csb_q[pos].parked)
        fail($sformatf("drain of line %h parked by NEED_M before a retry", drain_req.line));
      if (!csb_q[pos].offered) begin
        int oldest = -1;
        for (int i = 0; i < pos; i++)
        if (csb_q[i].barrier) fail($sformatf("drain of line %h passes a barrier", drain_req.line));
        // The pick may skip an entry written in the two cycles before the offer
        foreach (csb_q[i]) begin
          logic blocked = csb_q[i].barrier || csb_q[i].inflight || csb_q[i].parked ||
              csb_q[i].write_cycle >= cycle - 2;
          for (int o = 0; o < i; o++)
          if (!csb_q[o].barrier && csb_q[o].line == csb_q[i].line) blocked = 1'b1;
          if (!blocked) begin
            oldest = i;
            break;
          end
        end
        // Passing across lines is allowed, so an out-of-age pick is only counted
        if (!csb_any_parked() && !parked_last && oldest >= 0 && oldest != pos) cov_out_of_age++;
        if (pos != 0 && csb_any_parked()) cov_pass_parked++;
        if (pos != 0) cov_pass_line++;
        csb_q[pos].offered = 1'b1;
        csb_q[pos].started = 1'b1;
      end else if (csb_q[pos].csb_idx != int'(drain_req.csb_idx)) begin
        fail($sformatf(
             "drain of line %h under index %0d, offered before as %0d",
             drain_req.line,
             drain_req.csb_idx,
             csb_q[pos].csb_idx
             ));
      end
      csb_q[pos].csb_idx = int'(drain_req.csb_idx);

      if (drain_req.mask != csb_q[pos].mask)
        fail(
            $sformatf(
            "drain of line %h mask %h, expected %h", drain_req.line, drain_req.mask, csb_q[pos].mask
            ));
      for (int b = 0; b < LINE_BYTES; b++)
      if (csb_q[pos].mask[b] && drain_req.data[8*b+:8] !== csb_q[pos].data[8*b+:8])
        fail($sformatf(
             "drain of line %h byte %0d: %h, expected %h",
             drain_req.line,
             b,
             drain_req.data[8*b+:8],
             csb_q[pos].data[8*b+:8]
             ));
      if ((csb_q[pos].byte_poison != 0 && !drain_req.poison) || (!csb_q[pos].any_poison && drain_req.poison))
        fail($sformatf(
             "drain of line %h poison %0b, expected %0b",
             drain_req.line,
             drain_req.poison,
             csb_q[pos].byte_poison != 0
             ));
      if (drain_ready) begin
        obs_drain_new  = pos;
        obs_drain_line = drain_req.line;
      end
    end
  endtask

  // Some eligible entry waits while the cache is ready and nothing is offered
  int   drain_idle;
  logic parked_last;  // some entry was parked in the previous cycle
  int   move_idle;
  task automatic check_progress();
    logic eligible = 1'b0;
    logic room;
    foreach (csb_q[i]) if (csb_eligible(i)) eligible = 1'b1;
    if (eligible && drain_ready && !drain_valid) drain_idle++;
    else if (!eligible || drain_valid) drain_idle = 0;
    if (drain_idle > 4) begin
      fail("the CSB offers nothing while an entry may drain");
      drain_idle = 0;
    end

    room = csb_q.size() < CSB_DEPTH - 2;
    begin
      int first = -1;
      for (int k = 0; k < sq_count_m; k++) begin
        int i = wrap_sq(sq_head_m + k);
        if (sq_model[i].committed && !is_store(sq_model[i]) && !is_barrier_fence(sq_model[i]))
          continue;
        first = i;
        break;
      end
      if (first >= 0 && sq_model[first].committed && room && !move_valid) move_idle++;
      else move_idle = 0;
      if (move_idle > 6) begin
        fail($sformatf(
             "committed SQ entry ROB %0d does not move with room in the CSB", sq_model[first].rob));
        move_idle = 0;
      end
    end
    if (move_valid && !move_ready && csb_q.size() < CSB_DEPTH - 4) begin
      checks++;
      fail($sformatf("CSB refuses a write with %0d entries", csb_q.size()));
    end
    if (move_valid && !move_ready) cov_csb_full++;
  endtask

  // MODEL UPDATE AT THE CLOCK EDGE
  task automatic update_model();
    rob_idx_t head = rob_head;

    // Drain responses
    if (drain_rsp.valid) begin
      int pos = -1;
      foreach (csb_q[i])
      if (csb_q[i].inflight && csb_q[i].csb_idx == int'(drain_rsp.csb_idx)) pos = i;
      cache_busy = 1'b0;
      if (pos < 0) begin
        fail("drain response for no entry in flight");
      end else if (drain_rsp.status == DRAIN_DONE) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          pa_t a = {csb_q[pos].line, 6'(b)};
          if (!csb_q[pos].mask[b]) continue;
          checks++;
          if (mem_seq.exists(a) && mem_seq[a] >= csb_q[pos].byte_seq[b])
            fail($sformatf(
                 "byte %h written by store %0d after store %0d",
                 a,
                 csb_q[pos].byte_seq[b],
                 mem_seq[a]
                 ));
          mem_value[a] = csb_q[pos].data[8*b+:8];
          mem_seq[a]   = csb_q[pos].byte_seq[b];
          stores_drained_bytes++;
        end
        csb_q.delete(pos);
        csb_prune();
        last_progress = cycle;
      end else begin
        csb_q[pos].inflight = 1'b0;
        csb_q[pos].parked   = 1'b1;
        cov_need_m++;
      end
    end
    parked_last = csb_any_parked();
    if (retry) foreach (csb_q[i]) csb_q[i].parked = 1'b0;

    // Drain accept, with NEED_M for a line not held or probed away
    if (obs_drain_new >= 0) obs_drain_new = csb_find_line(obs_drain_line);
    if (obs_drain_new >= 0) begin
      logic [LINE_ADDR_W-1:0] line = csb_q[obs_drain_new].line;
      logic owned;
      csb_q[obs_drain_new].inflight = 1'b1;
      csb_q[obs_drain_new].offered  = 1'b0;
      if (!line_owned.exists(line)) line_owned[line] = chance(85);
      owned = line_owned[line];
      if (owned && !(line_fresh.exists(line) && line_fresh[line]) && chance(p_probe)) owned = 1'b0;
      if (line_fresh.exists(line)) line_fresh[line] = 1'b0;
      cache_busy = 1'b1;
      cache_rsp_idx = csb_q[obs_drain_new].csb_idx;
      cache_rsp_cycle = cycle + rand_range(1, 6);
      cache_rsp_status = owned ? DRAIN_DONE : DRAIN_NEED_M;
      if (!owned) begin
        line_owned[line] = 1'b1;
        line_fresh[line] = 1'b1;
        retry_at.push_back(cache_rsp_cycle + rand_range(5, 60));
        retry_at.sort();
      end
    end

    // SQ to CSB move
    if (obs_move) begin
      sq_entry_t e = sq_model[sq_head_m];
      wake_leave_due[sq_head_m] = is_store(e) && wake_leave_seen[sq_head_m] != cycle ? cycle + 1 :
          -1;
      if (move_barrier) begin
        csb_entry_t c;
        c.barrier = 1'b1;
        c.line = '0;
        c.mask = '0;
        c.data = '0;
        c.byte_poison = '0;
        c.any_poison = 1'b0;
        foreach (c.byte_seq[b]) c.byte_seq[b] = 0;
        c.offered  = 1'b0;
        c.started  = 1'b0;
        c.inflight = 1'b0;
        c.parked   = 1'b0;
        c.csb_idx  = -1;
        csb_q.push_back(c);
        csb_prune();
      end else if (is_store(e)) begin
        csb_insert_store(sq_head_m);
      end
      sq_pop_head();
      last_progress = cycle;
    end

    // Commit, oldest first
    for (int n = 0; n < drv_commit_ops; n++) begin
      rob_op_t op = rob_q.pop_front();
      if (op.is_load) continue;
      sq_model[op.sq_idx].committed = 1'b1;
      sq_model[op.sq_idx].commit_cycle = cycle;
      if (is_store(sq_model[op.sq_idx])) begin
        sq_entry_t e = sq_model[op.sq_idx];
        for (int b = 0; b < nbytes(e.size); b++) begin
          gold_value[e.pa+pa_t'(b)] = e.data[8*b+:8];
          gold_seq[e.pa+pa_t'(b)]   = e.seq;
        end
        stores_committed++;
      end
      last_progress = cycle;
    end

    // Flush of every uncommitted op at or younger than the index
    if (flush_valid) begin
      logic committed_look_younger = 1'b0;
      int   killed = 0;
      cov_flush++;
      for (int k = 0; k < sq_count_m; k++) begin
        int i = wrap_sq(sq_head_m + k);
        if (sq_model[i].committed && rob_at_or_younger(sq_model[i].rob, flush_rob_idx, head))
          committed_look_younger = 1'b1;
      end
      if (committed_look_younger) cov_flush_committed++;
      if (flush_rob_idx < head) cov_flush_wrap++;
      while (sq_count_m > 0) begin
        int i = wrap_sq(sq_tail_m - 1);
        if (sq_model[i].committed || !rob_at_or_younger(sq_model[i].rob, flush_rob_idx, head))
          break;
        sq_model[i].valid = 1'b0;
        wake_data_due[i] = -1;
        sq_tail_m = i;
        sq_count_m--;
        killed++;
      end
      while (rob_q.size() > 0 && rob_at_or_younger(
          rob_q[rob_q.size()-1].rob, flush_rob_idx, head
      ))
      void'(rob_q.pop_back());
      next_rob = flush_rob_idx;
    end

    // Dispatch
    if (disp_fire && !flush_valid) begin
      for (int k = 0; k < DISPATCH_W; k++) begin
        rob_op_t op;
        if (!drv_group_valid[k]) continue;
        op.rob = disp[k].rob_idx;
        op.seq = next_seq++;
        op.pa = drv_group[k].pa;
        op.size = drv_group[k].size;
        op.sq_tail = sq_idx_t'(sq_tail_m);
        op.ready_cycle = cycle + drv_group[k].life;
        op.disp_cycle = cycle;
        op.is_load = disp[k].op == OP_LOAD;
        op.sq_idx = -1;
        if (!op.is_load) begin
          sq_entry_t e;
          issue_t issue;
          e.valid = 1'b1;
          e.op = disp[k].op;
          e.rob = disp[k].rob_idx;
          e.seq = op.seq;
          e.size = disp[k].size;
          e.amo = disp[k].amo;
          e.aq = disp[k].aq;
          e.rl = disp[k].rl;
          e.pred = disp[k].fence_pred;
          e.succ = disp[k].fence_succ;
          e.tso = disp[k].fence_tso;
          e.fence_i = disp[k].fence_i;
          e.committed = 1'b0;
          e.commit_cycle = -1;
          e.addr_valid = 1'b0;
          e.addr_cycle = -1;
          e.pa = drv_group[k].pa;
          e.fault = drv_group[k].fault;
          e.data_valid = 1'b0;
          e.data_cycle = -1;
          e.data = drv_group[k].data;
          e.poison = drv_group[k].poison;
          e.reported = 1'b0;
          e.op_done_seen = 1'b0;
          e.op_done_cycle = -1;
          e.head_since = -1;
          e.ready_since = -1;
          e.disp_cycle = cycle;
          sq_model[sq_tail_m] = e;
          op.sq_idx = sq_tail_m;
          issue.sq_idx = sq_tail_m;
          issue.seq = op.seq;
          issue.due = cycle + drv_group[k].addr_delay;
          if (e.op == OP_STORE) addr_pend.push_back(issue);
          issue.due = cycle + drv_group[k].data_delay;
          if (e.op inside {OP_STORE, OP_SC, OP_AMO}) data_pend.push_back(issue);
          sq_tail_m = wrap_sq(sq_tail_m + 1);
          sq_count_m++;
        end
        rob_q.push_back(op);
        next_rob = disp[k].rob_idx + 1'b1;
      end
    end

    // Address and data writes to entries that survived the flush
    if (drv_addr_pick >= 0) begin
      issue_t it = addr_pend[drv_addr_pick];
      addr_pend.delete(drv_addr_pick);
      if (sq_model[it.sq_idx].valid && sq_model[it.sq_idx].seq == it.seq) begin
        sq_model[it.sq_idx].addr_valid = 1'b1;
        sq_model[it.sq_idx].addr_cycle = cycle;
        if (sq_model[it.sq_idx].data_valid) cov_data_first++;
      end
    end
    if (drv_data_pick >= 0) begin
      issue_t it = data_pend[drv_data_pick];
      data_pend.delete(drv_data_pick);
      if (sq_model[it.sq_idx].valid && sq_model[it.sq_idx].seq == it.seq) begin
        sq_model[it.sq_idx].data_valid = 1'b1;
        sq_model[it.sq_idx].data_cycle = cycle;
        if (is_store(sq_model[it.sq_idx])) begin
          if (wake_data_seen[it.sq_idx] != cycle) wake_data_due[it.sq_idx] = cycle + 1;
          if (!sq_model[it.sq_idx].addr_valid) cov_addr_first++;
          else if (sq_model[it.sq_idx].addr_cycle == cycle) cov_same_cycle++;
        end
      end
    end
    // Drop issues of killed entries
    for (int k = addr_pend.size() - 1; k >= 0; k--)
      if (!sq_model[addr_pend[k].sq_idx].valid || sq_model[addr_pend[k].sq_idx].seq != addr_pend[k].seq)
        addr_pend.delete(k);
    for (int k = data_pend.size() - 1; k >= 0; k--)
      if (!sq_model[data_pend[k].sq_idx].valid || sq_model[data_pend[k].sq_idx].seq != data_pend[k].seq)
        data_pend.delete(k);
  endtask

  // TRACE
  logic trace;
  task automatic trace_cycle();
    string line = $sformatf(
        "%0d head %0d sq %0d/%0d/%0d csb %0d",
        cycle,
        rob_head,
        sq_head_m,
        sq_tail_m,
        sq_count_m,
        csb_q.size()
    );
    if (commit_sq_cnt != 0 || drv_commit_ops != 0)
      line = {line, $sformatf(" commit %0d(%0d sq)", drv_commit_ops, commit_sq_cnt)};
    if (flush_valid) line = {line, $sformatf(" FLUSH %0d", flush_rob_idx)};
    if (disp_fire)
      for (int k = 0; k < DISPATCH_W; k++)
        if (disp[k].valid)
          line = {line, $sformatf(" disp[%0d] op%0d rob%0d", k, disp[k].op, disp[k].rob_idx)};
    if (addr_wr_valid)
      line = {
        line,
        $sformatf(" addr[%0d]=%h/%0d f%0b", addr_wr_idx, addr_wr_pa, addr_wr_size, addr_wr_fault)
      };
    if (std_valid) line = {line, $sformatf(" data[%0d]=%h", std_issue.sq_idx, std_issue.data)};
    for (int p = 0; p < 2; p++)
      if (st_done_valid[p])
        line = {
          line, $sformatf(" st_done%0d rob%0d f%0b", p, st_done[p].rob_idx, st_done[p].fault)
        };
    if (op_done_valid) line = {line, $sformatf(" op_done rob%0d", op_done.rob_idx)};
    if (move_valid)
      line = {
        line,
        $sformatf(
            " move%s b%0b line %h mask %h word %h",
            move_ready ? "" : "(wait)",
            move_barrier,
            move_line,
            move_mask,
            move_word
        )
      };
    if (drain_valid)
      line = {
        line,
        $sformatf(
            " drain%s idx%0d line %h mask %h",
            drain_ready ? "" : "(wait)",
            drain_req.csb_idx,
            drain_req.line,
            drain_req.mask
        )
      };
    if (drain_rsp.valid)
      line = {line, $sformatf(" rsp idx%0d st%0d", drain_rsp.csb_idx, drain_rsp.status)};
    if (retry) line = {line, " retry"};
    line = {line, $sformatf(" drained %0b empty %0b", stores_drained, csb_empty)};
    $display("%s", line);
    foreach (csb_q[i])
      $display(
          "    csb[%0d] b%0b line %h mask %h off%0b st%0b if%0b pk%0b idx%0d",
          i,
          csb_q[i].barrier,
          csb_q[i].line,
          csb_q[i].mask,
          csb_q[i].offered,
          csb_q[i].started,
          csb_q[i].inflight,
          csb_q[i].parked,
          csb_q[i].csb_idx
      );
  endtask

  // ONE CYCLE
  task automatic step();
    drive_cache();
    drive_rob();
    drive_dispatch();
    drive_issue();
    drive_search();
    @(negedge clk);
    check_alloc();
    check_static();
    check_kill();
    check_st_done();
    check_op_done();
    check_head();
    check_search();
    check_fences();
    check_drained_liveness();
    check_move();
    check_wakes();
    check_drain();
    check_progress();
    if (trace) trace_cycle();
    @(posedge clk);
    update_model();
    cycle++;
    #1;
    if (cycle - last_progress > STALL_LIMIT && (rob_q.size() > 0 || sq_count_m > 0 || csb_q.size() > 0)) begin
      fail("no progress");
      last_progress = cycle;
    end
  endtask

  function automatic logic quiet();
    return rob_q.size() == 0 && sq_count_m == 0 && csb_q.size() == 0 && script_q.size() == 0 && !cache_busy;
  endfunction

  task automatic run_until_quiet(int limit);
    int start = cycle;
    while (!quiet() && cycle - start < limit) step();
    if (!quiet()) fail($sformatf("not quiet after %0d cycles", limit));
    // A few idle cycles let registered outputs settle
    repeat (4) step();
  endtask

  // DIRECTED CASES
  task automatic directed_forwarding();
    pa_t x = MEM_BASE + 56'h100;
    pa_t y = MEM_BASE + 56'h188;
    op_desc_t d;
    $display("directed: forwarding");
    // Full cover with late data, partial overlap on the youngest store, no overlap
    script_q.push_back(make_store(x, SIZE_D, 1, 25));
    script_q.push_back(make_store(x + 8, SIZE_W, 1, 2));
    script_q.push_back(make_load(x, SIZE_D, 60));
    script_q.push_back(make_load(x + 2, SIZE_H, 60));
    script_q.push_back(make_load(x + 4, SIZE_D, 60));
    script_q.push_back(make_load(x + 64, SIZE_W, 60));
    // Poisoned store data forwarded
    d = make_store(y, SIZE_W, 1, 1);
    d.poison = 1'b1;
    script_q.push_back(d);
    script_q.push_back(make_load(y, SIZE_H, 40));
    // A load ahead of a store to its bytes ignores it
    script_q.push_back(make_load(y + 8, SIZE_D, 40));
    script_q.push_back(make_store(y + 8, SIZE_D, 1, 1));
    // Misaligned store inside a line, loads across its word boundary
    script_q.push_back(make_store(x + 8'h2d, SIZE_D, 1, 1));
    script_q.push_back(make_load(x + 8'h2e, SIZE_W, 40));
    script_q.push_back(make_load(x + 8'h2c, SIZE_H, 40));
    // Faulting store: ignored by loads, traps at the head
    d = make_store(x + 8'h40, SIZE_D, 1, 1);
    d.fault = 1'b1;
    script_q.push_back(d);
    script_q.push_back(make_load(x + 8'h40, SIZE_D, 40));
    run_until_quiet(4000);
  endtask

  task automatic directed_csb();
    pa_t x = MEM_BASE + 56'h400;
    pa_t z = MEM_BASE + 56'h800;
    $display("directed: coalescing, barriers and CSB forwarding");
    stall_until = cycle + 150;
    script_q.push_back(make_store(x, SIZE_D, 1, 1));
    script_q.push_back(make_store(x + 8, SIZE_D, 1, 1));
    script_q.push_back(make_store(x + 4, SIZE_W, 1, 1));
    script_q.push_back(make_fence(4'b0001, 4'b0001, 1'b0, 1'b0));
    script_q.push_back(make_store(x + 2, SIZE_H, 1, 1));
    script_q.push_back(make_store(z, SIZE_D, 1, 1));
    script_q.push_back(make_store(x + 6, SIZE_H, 1, 1));
    script_q.push_back(make_load(x, SIZE_D, 120));
    script_q.push_back(make_load(x + 4, SIZE_D, 120));
    script_q.push_back(make_load(z + 2, SIZE_W, 120));
    run_until_quiet(4000);
  endtask

  task automatic directed_need_m();
    pa_t x = MEM_BASE + 56'h1000;
    $display("directed: NEED_M parks one entry");
    for (int l = 0; l < 6; l++)
      line_owned[x[PA_W-1:LINE_OFF_W]+LINE_ADDR_W'(l)] = l == 0 ? 1'b0 : 1'b1;
    for (int l = 0; l < 6; l++) script_q.push_back(make_store(x + pa_t'(l * 64), SIZE_D, 1, 1));
    script_q.push_back(make_store(x + 8, SIZE_W, 1, 1));
    run_until_quiet(4000);
  endtask

  task automatic directed_fences();
    pa_t x = MEM_BASE + 56'h2000;
    $display("directed: fences");
    stall_until = cycle + 60;
    script_q.push_back(make_store(x, SIZE_D, 1, 1));
    script_q.push_back(make_fence(4'b0011, 4'b0011, 1'b0, 1'b0));
    script_q.push_back(make_load(x, SIZE_D, 10));
    script_q.push_back(make_store(x + 64, SIZE_D, 1, 1));
    script_q.push_back(make_fence(4'b0000, 4'b0000, 1'b0, 1'b1));
    script_q.push_back(make_store(x + 128, SIZE_D, 1, 1));
    script_q.push_back(make_fence(4'b0011, 4'b0011, 1'b1, 1'b0));
    script_q.push_back(make_load(x + 128, SIZE_D, 10));
    script_q.push_back(make_store(x + 128, SIZE_W, 1, 1));
    script_q.push_back(make_fence(4'b0010, 4'b0010, 1'b0, 1'b0));
    script_q.push_back(make_fence(4'b0001, 4'b0010, 1'b0, 1'b0));
    run_until_quiet(4000);
  endtask

  // Committed stores wait in the SQ behind a full CSB while traps flush, across ROB index wrap
  task automatic directed_committed_flush();
    $display("directed: flush with committed stores behind a full CSB");
    next_rob = 8'd230;
    stall_until = cycle + 300;
    for (int l = 0; l < 24; l++)
      script_q.push_back(make_store(MEM_BASE + 56'h4000 + pa_t'(l * 64), SIZE_D, 1, 1));
    for (int l = 0; l < 6; l++) begin
      op_desc_t d = make_store(MEM_BASE + 56'h4000 + pa_t'(l * 72), SIZE_W, 1, 1);
      d.fault = l == 2;
      script_q.push_back(d);
      script_q.push_back(make_load(MEM_BASE + 56'h4000 + pa_t'(l * 64), SIZE_D, 5));
    end
    run_until_quiet(6000);
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    checks = 0;
    errors = 0;
    cycle = 0;
    next_seq = 1;
    stall_until = 0;
    drained_since = -1;
    empty_since = -1;
    drain_idle = 0;
    move_idle = 0;
    last_progress = 0;
    if (!$value$plusargs("ops=%d", random_ops)) random_ops = 6000;
    trace = $test$plusargs("trace");
    p_load = 45;
    p_fence = 6;
    p_atomic = 3;
    p_misaligned = 15;
    p_fault = 3;
    p_poison = 5;
    p_flush = 1;
    p_probe = 5;
    p_ready = 70;
    commit_rate = 85;
    wide_rate = 40;
    random_left = 0;
    dispatch_on = 1'b1;
    stall_phases = 1'b0;
    {cov_fwd_full, cov_fwd_partial, cov_fwd_nodata, cov_fwd_none, cov_fwd_poison, cov_fwd_younger_ignored} = '0;
    {cov_csb_multi, cov_coalesce, cov_new_barrier, cov_new_started, cov_need_m, cov_pass_parked} = '0;
    cov_out_of_age = 0;
    cov_merge_poison = 0;
    {cov_pass_line, cov_flush, cov_flush_committed, cov_flush_wrap, cov_trap, cov_fence_wait} = '0;
    {cov_fence_i, cov_tso, cov_barrier_move, cov_commit2, cov_addr_first, cov_data_first} = '0;
    {cov_same_cycle, cov_csb_full, stores_committed, stores_drained_bytes} = '0;
    model_reset();

    rst_n = 1'b0;
    drive_idle();
    repeat (5) @(posedge clk);
    #1;
    rst_n   = 1'b1;

    // Directed
    p_flush = 0;
    p_probe = 0;
    p_ready = 100;
    directed_forwarding();
    directed_csb();
    directed_need_m();
    directed_fences();
    directed_committed_flush();

    // Random
    $display("random: %0d ops", random_ops);
    p_flush = 1;
    p_probe = 5;
    p_ready = 70;
    stall_phases = 1'b1;
    random_left = random_ops;
    while (random_left > 0) step();
    stall_phases = 1'b0;
    stall_until  = 0;
    run_until_quiet(20000);

    // Memory image
    foreach (gold_value[a]) begin
      checks++;
      if (!mem_value.exists(a))
        fail($sformatf("byte %h never written, expected %h", a, gold_value[a]));
      else if (mem_value[a] !== gold_value[a] || mem_seq[a] != gold_seq[a])
        fail($sformatf(
             "byte %h is %h from store %0d, expected %h from store %0d",
             a,
             mem_value[a],
             mem_seq[a],
             gold_value[a],
             gold_seq[a]
             ));
    end
    foreach (mem_value[a])
    if (!gold_value.exists(a)) fail($sformatf("byte %h written by no committed store", a));

    $display("stores committed %0d, bytes drained %0d, cycles %0d", stores_committed,
             stores_drained_bytes, cycle);
    $display(
        "forwarding: full %0d partial %0d no-data %0d none %0d poison %0d younger-ignored %0d csb-multi %0d",
        cov_fwd_full, cov_fwd_partial, cov_fwd_nodata, cov_fwd_none, cov_fwd_poison,
        cov_fwd_younger_ignored, cov_csb_multi);
    $display(
        "csb: coalesced %0d new-after-barrier %0d new-after-start %0d need-m %0d pass-parked %0d pass-line %0d out-of-age %0d refused %0d",
        cov_coalesce, cov_new_barrier, cov_new_started, cov_need_m, cov_pass_parked, cov_pass_line,
        cov_out_of_age, cov_csb_full);
    $display(
        "flush %0d committed-look-younger %0d wrap %0d trap %0d; fence wait %0d fence.i %0d tso %0d barriers %0d",
        cov_flush, cov_flush_committed, cov_flush_wrap, cov_trap, cov_fence_wait, cov_fence_i,
        cov_tso, cov_barrier_move);
    $display("csb: poisoned and clean stores merged %0d", cov_merge_poison);
    $display("commit 2 %0d; data after address %0d, address after data %0d, same cycle %0d",
             cov_commit2, cov_addr_first, cov_data_first, cov_same_cycle);

    // Every case of the test plan was reached
    if (cov_fwd_full == 0 || cov_fwd_partial == 0 || cov_fwd_nodata == 0 || cov_fwd_none == 0 ||
        cov_fwd_poison == 0 || cov_fwd_younger_ignored == 0 || cov_csb_multi == 0 || cov_coalesce == 0 ||
        cov_new_barrier == 0 || cov_new_started == 0 || cov_need_m == 0 || cov_pass_parked == 0 ||
        cov_flush_committed == 0 || cov_flush_wrap == 0 || cov_trap == 0 || cov_fence_wait == 0 ||
        cov_fence_i == 0 || cov_tso == 0 || cov_barrier_move == 0 || cov_commit2 == 0 ||
        cov_addr_first == 0 || cov_data_first == 0 || cov_same_cycle == 0 || cov_csb_full == 0)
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
