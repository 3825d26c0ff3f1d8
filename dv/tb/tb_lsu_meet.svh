// TESTS OF REQUESTS THAT MEET IN ONE CYCLE
// Uncached messages on the acquire channel, counted for the grant and flush test
longint unsigned uncached_gets;
longint unsigned uncached_puts;

always @(posedge clk)
  if (rst_n && acq_valid && acq_ready) begin
    if (acq.op == ACQ_GET) uncached_gets++;
    if (acq.op == ACQ_PUT) uncached_puts++;
  end

// A non-speculative grant in the cycle of a flush that kills the granted op, as when the ROB takes an
// interrupt in that cycle. The ROB model does so at half of its grants. The grant is void, so every atomic,
// uncached access and vector store runs once, after its refetch. Each uncached access sends exactly one
// message, and the atomics and the final memory match the reference model.
task automatic test_grant_flush(int rounds);
  // verilator no_inline_task
  int io_loads = 0;
  int io_stores = 0;
  longint unsigned gets_before;
  longint unsigned puts_before;
  map_vec();
  u_rob.grant_flush_pct = 50;
  u_rob.nonspec_delay_max = 3;
  gets_before = uncached_gets;
  puts_before = uncached_puts;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned va = DATA_VA + 4096 * (round % 4) + 'h200 + 8 * urange(0, 7);
    longint unsigned io_va = IO_VA + 'h300 + 8 * (round % 16);
    longint unsigned vec_va = VEC_VA + 'h100 * (round % 16);
    lcr_amo_e func = lcr_amo_e'(urange(0, 8));
    int bytes = chance(50) ? 8 : 4;
    case (round % 5)
      0: void'(amo(func, va, bytes, {$urandom, $urandom}, chance(30), chance(30)));
      1: begin
        void'(lr(va, 8));
        void'(sc(va, 8, {$urandom, $urandom}));
      end
      2: begin
        void'(load(io_va, 8));
        io_loads++;
      end
      3: begin
        void'(store(io_va, 8, {$urandom, $urandom}));
        io_stores++;
      end
      default: void'(vop(1, VMODE_UNIT, 0, 0, 32, vec_va, 8, 0, 1, 0, 0, 0, 0, 0, 1, 0));
    endcase
    if (chance(30)) random_ops(2);
  end
  wait_idle("non-speculative ops flushed at their grant");
  u_rob.grant_flush_pct = 0;
  $display(
      "grants with a flush: %0d AMO, %0d LR, %0d SC, %0d uncached load, %0d uncached store, %0d vector store",
      u_rob.grants_flushed[K_AMO], u_rob.grants_flushed[K_LR], u_rob.grants_flushed[K_SC],
      u_rob.grants_flushed[K_LOAD], u_rob.grants_flushed[K_STORE], u_rob.grants_flushed[K_VSTORE]);
  expect_reached("grant and flush of an AMO", 0, u_rob.grants_flushed[K_AMO]);
  expect_reached("grant and flush of an LR", 0, u_rob.grants_flushed[K_LR]);
  expect_reached("grant and flush of an SC", 0, u_rob.grants_flushed[K_SC]);
  expect_reached("grant and flush of an uncached load", 0, u_rob.grants_flushed[K_LOAD]);
  expect_reached("grant and flush of an uncached store", 0, u_rob.grants_flushed[K_STORE]);
  expect_reached("grant and flush of a vector store", 0, u_rob.grants_flushed[K_VSTORE]);
  check(uncached_gets - gets_before == io_loads, $sformatf(
        "%0d uncached gets for %0d uncached loads", uncached_gets - gets_before, io_loads));
  check(uncached_puts - puts_before == io_stores, $sformatf(
        "%0d uncached puts for %0d uncached stores", uncached_puts - puts_before, io_stores));
  vec_report();
  drain_and_compare();
endtask
