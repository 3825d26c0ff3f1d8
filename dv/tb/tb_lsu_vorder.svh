// VECTOR OPERATIONS AND YOUNGER LOADS
// Loads younger than a vector operation are not held. These tests make them read before the vector
// operation and check that the ordering replay brings them the right bytes.

// Data of the last writeback of each program op, which is the committed one once the op has committed
longint unsigned last_wb_data_of_seq[int];

always @(posedge clk) begin
  if (rst_n) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_wb_valid[p] && u_rob.rob[ld_wb[p].rob_idx] != null &&
          !u_rob.rob[ld_wb[p].rob_idx].wrong_path && !u_rob.rob[ld_wb[p].rob_idx].killed &&
          u_rob.rob[ld_wb[p].rob_idx].op.seq >= 0)
        last_wb_data_of_seq[u_rob.rob[ld_wb[p].rob_idx].op.seq] = ld_wb[p].data;
    end
  end
end

// A younger load of bytes that an older vector store writes reads them while the store waits at the
// head behind a scalar store whose data is late. Some rounds let the load forward from a committed
// scalar store older than the vector store. The vector store's write must report the load, and the
// refetched load must commit the vector store's bytes, which the reference model checks.
task automatic test_vec_store_order(int rounds);
  // verilator no_inline_task
  int unsigned early_reads = 0;
  int unsigned replayed = 0;
  int unsigned behind_scalar = 0;
  int ordreps_before;
  map_vec();
  for (int round = 0; round < rounds; round++) begin
    int eew = round % 4;
    int w = 1 << eew;
    int vl = 32 >> eew;
    // The load covers the last element, and in odd rounds also runs past the store's bytes, in the
    // same line.
    longint unsigned target = VEC_VA + 'h8000 + 4096 * (round % 8) + 64 * (round % 16) +
        ((round % 2 == 1) ? 0 : 32);
    int bytes = 8;
    longint unsigned load_va = target + 32 - ((round % 2 == 1) ? 4 : 8);
    bit via_sq = round % 3 == 2;
    ref_op blocker;
    ref_op younger;
    ref_vop vstore;
    randomize_vregs();
    void'(load(target, 8, 0, 0, 0));
    void'(load(load_va, 8, 0, 0, 0));
    wait_idle("bringing the vector store's line in");
    ordreps_before = u_rob.ordreps;
    if (via_sq) void'(store(load_va, 8, {$urandom, $urandom}, 1, 0));
    blocker = store(DATA_VA + 64 * (round % 32), 8, {$urandom, $urandom}, 1, 0);
    blocker.data_delay = 80;
    vstore = vop(1, VMODE_UNIT, eew, 0, vl, target, 8, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    younger = load(load_va, bytes, 0, 1, 0);
    wait_idle("a younger load of an older vector store's bytes");
    check(vstore.committed, $sformatf("round %0d: %s did not commit", round, vstore.vtext()));
    if (first_wb.exists(younger.seq) && op_done_cycle_of_seq.exists(vstore.seq)) begin
      if (first_wb[younger.seq].edge_at < op_done_cycle_of_seq[vstore.seq]) early_reads++;
      if (first_wb[younger.seq].data != last_wb_data_of_seq[younger.seq]) replayed++;
      if (via_sq && first_wb[younger.seq].edge_at < op_done_cycle_of_seq[vstore.seq])
        behind_scalar++;
      check(
          u_rob.ordreps > ordreps_before ||
                first_wb[younger.seq].edge_at > op_done_cycle_of_seq[vstore.seq],
          $sformatf(
          "round %0d: the younger load wrote back in cycle %0d, before %s was done in %0d, and no ordering replay came",
          round,
          first_wb[younger.seq].edge_at,
          vstore.vtext(),
          op_done_cycle_of_seq[vstore.seq]
          ));
    end else
      fail($sformatf("round %0d: the younger load or the vector store never reported", round));
  end
  $display(
      "vector store order: %0d of %0d younger loads read before the vector store was done, %0d returned other bytes first, %0d read behind an older scalar store",
      early_reads, rounds, replayed, behind_scalar);
  expect_reached("younger loads that read before the vector store and were replayed", 0, replayed);
  expect_reached("younger loads that read an older scalar store's bytes before the vector store", 0,
                 behind_scalar);
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// A vector load waits for an older store address that comes late, and a younger load of another line
// must write back before the vector load is done. In half the rounds the younger load reads a shared
// word of the vector load's line, then another hart takes the line and writes the word, and the vector
// load reads the new value once it starts. The reference model's order check then holds the younger
// load to the new value too.
task automatic test_vec_load_pass(int rounds);
  // verilator no_inline_task
  int unsigned passed = 0;
  int unsigned exposed = 0;
  longint unsigned wait_sum = 0;
  int unsigned waits = 0;
  map_vec();
  share_lines(12);
  issue_gap_pct = 0;
  for (int round = 0; round < rounds; round++) begin
    bit shared = round % 2 == 1;
    longint unsigned va = shared_word_va(round % 12);
    longint unsigned pa = pa_of(va);
    longint unsigned other_va = (va & ~64'h3f) ^ 64'h400;
    longint unsigned load_va = shared ? va : other_va;
    ref_op blocker;
    ref_op younger;
    ref_vop vload;
    void'(load(va - 8, 8, 0, 0, 0));
    void'(load(other_va, 8, 0, 0, 0));
    wait_idle("bringing the lines in");
    blocker = store((va & ~64'h3f) ^ 64'h800, 8, {$urandom, $urandom}, 100, 0);
    vload   = vop(0, VMODE_UNIT, 0, 0, 16, va - 8 * (round % 2), 8, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    younger = load(load_va, 8, 0, 1, 0);
    fork
      begin
        if (shared) begin
          while (!first_wb.exists(younger.seq)) @(posedge clk);
          repeat (round % 8) @(posedge clk);
          probe_queue.push_back('{pa >> 6, PRB_TO_I, 0});
          other_word_write(pa);
        end
      end
      wait_idle("a younger load past a vector load");
    join
    check(vload.committed, $sformatf("round %0d: %s did not commit", round, vload.vtext()));
    if (first_wb.exists(
            younger.seq
        ) && op_done_cycle_of_seq.exists(
            vload.seq
        ) && first_issue_cycle_of_seq.exists(
            younger.seq
        )) begin
      if (first_wb[younger.seq].edge_at < op_done_cycle_of_seq[vload.seq]) passed++;
      wait_sum += first_wb[younger.seq].edge_at - first_issue_cycle_of_seq[younger.seq];
      waits++;
      if (shared) begin
        longint unsigned written = 0;
        for (int b = 0; b < 8; b++) written[8*b+:8] = l2_mem.read(pa + b);
        if (first_wb[younger.seq].data != written) exposed++;
      end
    end else
      fail($sformatf("round %0d: the younger load or the vector load never reported", round));
  end
  $display(
      "PERF vector_load_pass %0d of %0d younger loads wrote back before the older vector load was done, %0.1f cycles from issue to first writeback",
      passed, rounds, waits == 0 ? 0.0 : real'(wait_sum) / real'(waits));
  check(passed == rounds, $sformatf(
        "only %0d of %0d younger loads wrote back before the older vector load was done",
        passed,
        rounds
        ));
  expect_reached("younger loads that read a word before the other hart wrote it", 0, exposed);
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask
