// VECTOR STORES BEHIND THE STORE BUFFER
// Older scalar stores to lines out of the L1 fill the store buffer, and each of their drains waits for a slow
// ACQ_M grant. A vector store behind them meets a full or nearly full buffer at its start and at its windows.
// The ROB model checks traps and vstart against the reference model, and each test ends with final memory.
localparam int SLOW_WRITE_GRANT = 200;  // cycles from ACQ_M to its last grant beat

function automatic void slow_scalar_stores(int count);
  for (int k = 0; k < count; k++)
  void'(store(fresh_line() + 8 * urange(0, 7), 8, {$urandom, $urandom}, urange(0, 2), 0));
endfunction

function automatic ref_vop big_group_store(longint unsigned area, int span_limit);
  int eew = urange(0, 3);
  int emul = urange(2, 3);
  int regs = 1 << emul;
  longint unsigned base = area + (1 << eew) * urange(0, (span_limit - regs * VLENB) >> eew);
  return unit_store(eew, emul, vlmax_of(eew, emul), base, data_group(regs), chance(70), 0, 0);
endfunction

function automatic void report_vector_store(string name, ref_vop op);
  if (grant_cycle_of_seq.exists(op.seq) && op_done_cycle_of_seq.exists(op.seq))
    $display(
        "%s: %s granted at cycle %0d, done %0d cycles later",
        name,
        op.vtext(),
        grant_cycle_of_seq[op.seq],
        op_done_cycle_of_seq[op.seq] - grant_cycle_of_seq[op.seq]
    );
  check(op.committed || op.trapped, $sformatf(
        "%s: %s neither committed nor trapped", name, op.vtext()));
endfunction

// Cycles of a round with the store at the ROB head and the store buffer full, before and after its grant
typedef struct {
  int unsigned at_head;
  int unsigned granted;
} full_head_t;

task automatic count_full_head(ref_vop op, ref bit stop, inout full_head_t counts);
  while (!stop) begin
    @(negedge clk);
`ifndef LCR_GATES
    if (rst_n && &u_dut.u_perf_probe.csb_valid && u_rob.rob[u_rob.head] != null &&
        u_rob.rob[u_rob.head].op == op && !op.committed) begin
      counts.at_head++;
      if (grant_cycle_of_seq.exists(op.seq)) counts.granted++;
    end
`endif
  end
endtask

function automatic void slow_write_link();
  commit_width_pct = 100;
  acq_ready_pct = 100;
  u_l2.grant_latency_m = SLOW_WRITE_GRANT;
endfunction

// A vector store right behind 20 scalar stores that fill the buffer, as a group store or element by element
task automatic test_vec_store_full_csb(int rounds);
  // verilator no_inline_task
  full_head_t full = '{0, 0};
  map_vec();
  start_store_monitors();
  slow_write_link();
  for (int round = 0; round < rounds; round++) begin
    string name = $sformatf("full store buffer, round %0d", round);
    longint unsigned area = VEC_VA + 8192 * (round % (VEC_PAGES / 2));
    int first = program_ops.size();
    ref_vop op;
    ref_op loads[$];
    randomize_vregs();
    first = program_ops.size();
    slow_scalar_stores(20);
    if (round % 2 == 0) op = big_group_store(area, 8192);
    else begin
      int eew = urange(0, 3);
      op = vop(
          1,
          VMODE_STRIDED,
          eew,
          0,
          vlmax_of(
              eew, 0
          ) < 8 ? vlmax_of(
              eew, 0
          ) : 8,
          area + 8 * urange(
              0, 64
          ),
          8,
          0,
          1,
          0,
          72
      );
    end
    younger_loads(op, 0, 4, 1, 300, loads);
    held_loads(op, 0, 2, loads);
    csb_window_open();
    begin
      bit stop = 0;
      fork
        count_full_head(op, stop, full);
        begin
          run_store_batch(first, name);
          stop = 1;
        end
      join
    end
    csb_window_close();
    report_vector_store(name, op);
  end
  $display(
      "full store buffer: %0d cycles with the vector store at the ROB head and the buffer full, %0d of them after its grant",
      full.at_head, full.granted);
  expect_reached("cycles with a vector store at the ROB head behind a full store buffer", 0,
                 full.at_head);
  u_l2.grant_latency_m = -1;
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// Scalar stores to bytes that a later vector store overwrites, on lines out of the L1, so they are still in the
// store buffer when the vector store could start. A younger scalar store then writes some of the same bytes
// again. Memory must end with the bytes in program order.
task automatic test_vec_store_over_scalar(int rounds);
  // verilator no_inline_task
  map_vec();
  start_store_monitors();
  slow_write_link();
  for (int round = 0; round < rounds; round++) begin
    string name = $sformatf("vector store over scalar stores, round %0d", round);
    longint unsigned area = VEC_VA + 4096 * (round % VEC_PAGES);
    int first;
    ref_vop op;
    ref_op loads[$];
    longint unsigned span;
    randomize_vregs();
    first = program_ops.size();
    op = big_group_store(area, 4096);
    void'(program_ops.pop_back());
    span = store_span(op);
    for (int k = 0; k < 6; k++) begin
      int bytes = 1 << urange(0, 3);
      void'(store(
          (op.base + urange(
              0, span - 1
          )) & ~longint'(bytes - 1),
          bytes,
          {
            $urandom, $urandom
          },
          urange(
              0, 2
          ),
          0
      ));
    end
    slow_scalar_stores(round % 2 ? 12 : 2);
    void'(push(op, 0));
    for (int k = 0; k < 2; k++) begin
      int bytes = 1 << urange(0, 3);
      void'(store(
          (op.base + urange(
              0, span - 1
          )) & ~longint'(bytes - 1),
          bytes,
          {
            $urandom, $urandom
          },
          urange(
              0, 4
          ),
          0
      ));
    end
    held_loads(op, 0, 4, loads);
    run_store_batch(first, name);
    report_vector_store(name, op);
  end
  u_l2.grant_latency_m = -1;
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// Windows refused for many cycles: 24 older scalar stores keep the buffer full for hundreds of cycles while a
// store of eight registers waits to write its windows.
task automatic test_vec_store_refused(int rounds);
  // verilator no_inline_task
  map_vec();
  start_store_monitors();
  slow_write_link();
  for (int round = 0; round < rounds; round++) begin
    string name = $sformatf("refused windows, round %0d", round);
    longint unsigned area = VEC_VA + 8192 * (round % (VEC_PAGES / 2));
    int first;
    ref_vop op;
    ref_op loads[$];
    randomize_vregs();
    first = program_ops.size();
    slow_scalar_stores(24);
    op = unit_store(3, 3, vlmax_of(3, 3), area + 8 * urange(0, 64), data_group(8), 1, 0, 0);
    younger_loads(op, 0, 4, 1, 400, loads);
    held_loads(op, 0, 2, loads);
    csb_window_open();
    run_store_batch(first, name);
    csb_window_close();
    report_vector_store(name, op);
  end
  u_l2.grant_latency_m = -1;
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// The same refused windows, with a flush of younger ops while the store runs in even rounds, and a store whose
// later window faults in an unmapped page in odd rounds. The faulting store is restarted from its vstart
// once the page is mapped, and must leave the bytes of an unfaulted run.
task automatic test_vec_store_refused_flush(int rounds);
  // verilator no_inline_task
  int unsigned flushed = 0;
  map_vec();
  start_store_monitors();
  slow_write_link();
  for (int round = 0; round < rounds; round++) begin
    string name = $sformatf(
        "refused windows with a %s, round %0d", round % 2 ? "fault" : "flush", round
    );
    int first;
    ref_vop op;
    ref_op loads[$];
    randomize_vregs();
    first = program_ops.size();
    slow_scalar_stores(24);
    if (round % 2 == 0) begin
      longint unsigned area = VEC_VA + 8192 * (round % (VEC_PAGES / 2));
      op = unit_store(3, 3, vlmax_of(3, 3), area + 8 * urange(0, 64), data_group(8), 1, 0, 0);
      younger_loads(op, 0, 6, 1, 400, loads);
      fork
        begin
          while (!grant_cycle_of_seq.exists(op.seq) && !op.committed) @(posedge clk);
          repeat (urange(1, 12)) @(posedge clk);
          if (!op.committed && !u_rob.committed.exists(loads[0].seq)) begin
            flush_request_seq = loads[0].seq;
            flush_request = 1;
            flushed++;
          end
        end
        run_store_batch(first, name);
      join
      if (flush_request) begin
        flush_request = 0;
        flushed--;
      end
    end else begin
      longint unsigned page = fault_page();
      int target = urange(4, 31);
      ref_vresult expected;
      ref_vop again;
      op = unit_store(3, 3, vlmax_of(3, 3), page - 8 * target, data_group(8), 1, 0, 0);
      expected = vmodel.execute(op);
      check(expected.fault && expected.vstart == target, $sformatf(
            "%s: the model expects a fault at %0d, got %b at %0d",
            name,
            target,
            expected.fault,
            expected.vstart
            ));
      add_fix(op, page);
      void'(sfence_vma(1, 1, 0, 0));
      again = op.vcopy();
      again.vstart = expected.vstart;
      again.gap = 0;
      void'(push(again));
      op.restart = again;
      run_store_batch(first, name);
      check(op.trapped && op.trap_vstart == target, $sformatf(
            "%s: %s trapped %b at vstart %0d, expected %0d",
            name,
            op.vtext(),
            op.trapped,
            op.trap_vstart,
            target
            ));
      check(again.committed, $sformatf("%s: the restart did not commit", name));
    end
    report_vector_store(name, op);
  end
  u_l2.grant_latency_m = -1;
  expect_reached("younger ops flushed while a vector store ran", 0, flushed);
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// A FAULT THAT ARRIVES WHILE WINDOWS ARE REFUSED
// A store of 32 doublewords behind 24 slow scalar stores, as a group store in even rounds and a strided store in odd
// ones, crosses into a page for which the walker answers with a page fault. Its earlier windows or elements wait
// for room in the full store buffer while the walk of the later page is answered. The store must trap at the first
// element of that page with every earlier element written. A fence drains them, another hart then overwrites some
// of their bytes, and the store is restarted from its vstart. Memory must keep the other hart's bytes, which shows
// that no earlier element was written a second time.
localparam int REFUSED_FAULT_OTHER_BYTES = 12;  // bytes of earlier elements that another hart writes

typedef struct {
  int unsigned faults_while_full;  // page fault answers for the store while it ran with the buffer full
  int unsigned faults;
  int unsigned head_before_request;  // cycles at the ROB head before its first request, with a full buffer
} refused_fault_t;

task automatic watch_refused_fault(ref_vop op, longint unsigned page, ref bit stop,
                                   inout refused_fault_t seen);
  logic [VPN_W-1:0] vpn_of_walk[WALKS];
  bit requested = 0;
  while (!stop) begin
    @(negedge clk);
    if (!rst_n) continue;
    if (walk_req_valid && walk_req_ready) vpn_of_walk[walk_req.id] = walk_req.vpn;
    if (u_rob.rob[u_rob.head] != null && u_rob.rob[u_rob.head].op == op) begin
      requested |= nonspec_req && nonspec_rob_idx == u_rob.head;
`ifndef LCR_GATES
      if (!requested && &u_dut.u_perf_probe.csb_valid) seen.head_before_request++;
`endif
    end
    if (walk_rsp_valid && walk_rsp.page_fault && longint'(vpn_of_walk[walk_rsp.id]) == (page >> 12)) begin
      bit running = grant_cycle_of_seq.exists(op.seq) && !op_done_cycle_of_seq.exists(op.seq);
      seen.faults++;
`ifndef LCR_GATES
      if (running && &u_dut.u_perf_probe.csb_valid) seen.faults_while_full++;
`endif
    end
  end
endtask

task automatic test_vec_store_refused_fault(int rounds);
  // verilator no_inline_task
  refused_fault_t seen = '{0, 0, 0};
  map_vec();
  start_store_monitors();
  slow_write_link();
  for (int round = 0; round < rounds; round++) begin
    bit group = round % 2 == 0;
    string name = $sformatf(
        "%s store faulting behind refused windows, round %0d", group ? "group" : "strided", round
    );
    longint unsigned page = fault_page();
    int target = urange(4, 31);
    longint unsigned stride = group ? 8 : 8 * urange(2, 3);
    int first;
    ref_vop op;
    ref_vop again;
    ref_vresult expected;
    ref_op loads[$];
    longint unsigned other_pa[$];
    byte unsigned other_value[$];
    bit other_line[longint unsigned];
    bit other_byte[longint unsigned];
    bit stop = 0;

    // The page of the faulting elements is mapped, and the walker reports a page fault for it until the handler
    // maps it again.
    pages.map(page, 0, PAIR_PA + (page - PAIR_VA), RWAD);
    pages.inject(page, 0, 1, 0);

    randomize_vregs();
    first = program_ops.size();
    slow_scalar_stores(CSB_DEPTH - round / 2 % 2);
    if (group) op = unit_store(3, 3, vlmax_of(3, 3), page - 8 * target, data_group(8), 1, 0, 0);
    else
      op = vop(
          1,
          VMODE_STRIDED,
          3,
          3,
          vlmax_of(
              3, 3
          ),
          page - stride * target,
          data_group(
              8
          ),
          0,
          1,
          0,
          stride,
          0,
          0,
          0,
          -1,
          0
      );
    expected = vmodel.execute(op);
    check(expected.fault && expected.cause == CAUSE_ST_PAGE && expected.vstart == target, $sformatf(
          "%s: the model expects cause %0d at %0d, not a page fault at %0d",
          name,
          expected.cause,
          expected.vstart,
          target
          ));
    add_fix(op, page);
    younger_loads(op, page, 4, 1, 400, loads);
    void'(fence(4'b0011, 4'b0011));
    fork
      watch_refused_fault(op, page, stop, seen);
      begin
        run_store_batch(first, name);
        stop = 1;
      end
    join
    check(op.trapped && op.trap_vstart == target, $sformatf(
          "%s: %s trapped %b at vstart %0d, expected %0d",
          name,
          op.vtext(),
          op.trapped,
          op.trap_vstart,
          target
          ));
    report_vector_store(name, op);

    // Another hart writes bytes of earlier elements, taking their lines from this L1 first.
    for (int n = 0; n < REFUSED_FAULT_OTHER_BYTES && expected.store_pa.size() > 0; n++) begin
      longint unsigned pa = expected.store_pa[urange(0, expected.store_pa.size()-1)];
      if (other_byte.exists(pa)) continue;
      other_byte[pa] = 1;
      if (!other_line.exists(pa >> 6)) begin
        other_line[pa>>6] = 1;
        probe_line(pa >> 6, PRB_TO_I);
      end
      other_pa.push_back(pa);
      other_value.push_back(l2_mem.read(pa) ^ 8'(8'ha5 + n));
      model.other_write(pa, other_value[$]);
      l2_mem.write(pa, other_value[$]);
    end

    // Restart from vstart
    first = program_ops.size();
    void'(sfence_vma(1, 1, 0, 0));
    again = op.vcopy();
    again.vstart = target;
    again.gap = 0;
    void'(push(again));
    void'(fence(4'b0011, 4'b0011));
    run_store_batch(first, {name, ", restart"});
    check(again.committed, $sformatf("%s: the restart did not commit", name));
    foreach (other_line[line]) probe_line(line, PRB_TO_I);
    foreach (other_pa[n])
    check(l2_mem.read(other_pa[n]) == other_value[n] && ref_memory.read(other_pa[n]
          ) == other_value[n], $sformatf(
          "%s: byte %h of an element below vstart holds %h after the restart, the other hart wrote %h",
          name,
          other_pa[n],
          l2_mem.read(
              other_pa[n]
          ),
          other_value[n]
          ));
  end
  u_l2.grant_latency_m = -1;
  $display(
      "refused windows with a fault: %0d page fault answers for the stores, %0d of them with the buffer full",
      seen.faults, seen.faults_while_full);
  $display(
      "refused windows with a fault: %0d cycles with a store at the ROB head before its first request and a full buffer",
      seen.head_before_request);
  expect_reached(
      "page faults of a later element answered while the store ran against a full store buffer", 0,
      seen.faults_while_full);
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask
