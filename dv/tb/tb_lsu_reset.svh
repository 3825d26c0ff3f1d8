// LSU RESET WITH WALKS AND REGISTER READS OUT
// The walker and register file models drop their requests with rst_ni, so the LSU must wait for no
// dropped answer after the reset.
localparam longint unsigned REMAP_PA = DATA_PA + 'h5_0000;  // frames for pages remapped in a reset
localparam int RESET_WAIT_MAX = 4000;  // cycles to wait for the state a reset should meet

typedef struct {
  int walks;  // walks accepted and not answered
  bit walk_offered;  // a walk request offered and not taken in the cycle of the fall
  bit [WALKS-1:0] walk_busy;
  logic [VPN_W-1:0] walk_vpn[WALKS];
  int reads;  // register reads accepted and not answered
  bit read_offered;  // a register read offered and not taken in the cycle of the fall
} reset_state_t;

// Called one time unit after a rising edge, so the state taken is that of the fall
task automatic reset_now(int length, output reset_state_t state);
  state.walks = u_walker.walks.size();
  state.walk_offered = walk_req_valid && !walk_req_ready;
  state.walk_busy = '0;
  foreach (u_walker.walks[i]) begin
    state.walk_busy[u_walker.walks[i].id] = 1;
    state.walk_vpn[u_walker.walks[i].id]  = u_walker.walks[i].vpn;
  end
  state.reads = u_vrf.pending.size();
  state.read_offered = vrf_rd_valid && !vrf_rd_ready;
  #($urandom % 7);
  rst_n = 0;
  ref_memory.copy_from(l2_mem);
  repeat (length) @(posedge clk);
  #1 rst_n = 1;
endtask

// Walk requests after a reset, against the walks that it dropped
reset_state_t dropped;
bit walk_watch = 0;
int unsigned walks_same_vpn;  // a VPN whose walk was dropped is walked again
int unsigned walks_reused_id;  // an ID that a dropped walk held names another VPN

always @(negedge clk) begin
  if (rst_n && walk_watch && walk_req_valid && walk_req_ready) begin
    for (int id = 0; id < WALKS; id++) begin
      if (dropped.walk_busy[id] && dropped.walk_vpn[id] == walk_req.vpn) begin
        walks_same_vpn++;
        dropped.walk_busy[id] = 0;
      end
    end
    if (dropped.walk_busy[walk_req.id] && dropped.walk_vpn[walk_req.id] != walk_req.vpn)
      walks_reused_id++;
  end
end

task automatic test_reset_walk(int rounds);
  // verilator no_inline_task
  int fell_with[WALKS+1];
  int offered = 0;
  int remapped = 0;
  map_sv39();
  late_answers = $test$plusargs("late_answers");
  walk_latency_min = 60;
  walk_latency_max = 240;
  foreach (fell_with[n]) fell_with[n] = 0;
  walk_watch = 1;
  for (int round = 0; round < rounds; round++) begin
    reset_state_t state;
    bit want_offer = round % 8 == 6;
    int want = want_offer ? 1 : 1 + round % WALKS;
    bit first = 1;
    // The DTLB holds every page after the traffic of the last round
    void'(sfence_vma(1, 1, 0, 0));
    random_ops(60, 55, 0);
    for (int n = 0; n < RESET_WAIT_MAX; n++) begin
      @(posedge clk);
      #1;
      if (u_walker.walks.size() >= want && (!want_offer || (walk_req_valid && !walk_req_ready)))
        break;
    end
    reset_now(urange(1, 10), state);
    dropped = state;
    fell_with[state.walks]++;
    if (state.walk_offered) offered++;

    // A translation kept across the reset would read the old frame
    if (round % 2 == 1) begin
      for (int id = 0; id < WALKS; id++) begin
        longint unsigned va = longint'(state.walk_vpn[id]) << 12;
        if (!state.walk_busy[id] || va < DATA_VA || va >= DATA_VA + 16 * 4096) continue;
        pages.map(va, 0, REMAP_PA + 4096 * remapped, RWAD);
        remapped++;
        break;
      end
    end

    // Pages of the dropped walks, from the first cycle after the reset
    for (int id = 0; id < WALKS; id++) begin
      longint unsigned va = longint'(state.walk_vpn[id]) << 12;
      if (!state.walk_busy[id]) continue;
      void'(load(va + 8 * urange(0, 511), 8, 0, first ? 0 : urange(0, 4), 0));
      void'(store(va + 8 * urange(0, 511), 8, {$urandom, $urandom}, urange(0, 4), 0));
      first = 0;
    end
    if (first) void'(load(lines[urange(0, lines.size()-1)], 8, 0, 0, 0));
    random_ops(100, 55, 0);
    wait_idle($sformatf("after reset %0d", round));
  end
  walk_watch = 0;

  $display(
      "reset walk: resets with 1 to 4 walks out %0d, %0d, %0d and %0d, with a request refused %0d",
      fell_with[1], fell_with[2], fell_with[3], fell_with[WALKS], offered);
  $display("reset walk: pages remapped %0d", remapped);
  $display("reset walk: walks of a dropped VPN %0d, of another VPN under a dropped walk's ID %0d",
           walks_same_vpn, walks_reused_id);
  for (int n = 1; n <= WALKS; n++)
    check(fell_with[n] > 0, $sformatf("rst_ni never fell with %0d walks out", n));
  check(offered > 0, "rst_ni never fell while the walker refused a walk request");
  check(remapped > 0, "no page of a dropped walk was remapped in a reset");
  check(walks_same_vpn > 0, "no dropped VPN was walked again after a reset");
  check(walks_reused_id > 0, "no walk after a reset took the ID of a dropped walk for another VPN");
  walk_latency_min = 0;
  walk_latency_max = 40;
  drain_and_compare();
endtask

task automatic test_reset_vrf(int rounds);
  // verilator no_inline_task
  lcr_vmode_e modes[5] = '{VMODE_UNIT, VMODE_STRIDED, VMODE_IDX_UNORD, VMODE_WHOLE, VMODE_MASK};
  int fell_reading = 0;
  int fell_reading_more = 0;
  int offered = 0;
  int with_walks = 0;
  int after_ops = 0;
  int after_done = 0;
  map_vec();
  late_answers = $test$plusargs("late_answers");
  for (int round = 0; round < rounds; round++) begin
    reset_state_t state;
    bit want_offer = round % 4 == 3;
    int want = want_offer ? 0 : 1 + round % 3;
    longint unsigned none[$];
    int first_seq;
    int reads_before;
    ref_vop op;

    randomize_vregs();
    poke_indices(24, 8, 0, 8, 248, none);
    // Reads pile up until the reset
    vrf_rsp_pct   = 2;
    vrf_ready_pct = want_offer ? 30 : 90;
    for (int n = 0; n < 6; n++) begin
      void'(random_vop(modes[urange(0, 4)], chance(30), 24, 0, 248));
      void'(load(lines[urange(0, lines.size()-1)] + 8 * urange(0, 7), 8));
    end
    for (int n = 0; n < RESET_WAIT_MAX; n++) begin
      @(posedge clk);
      #1;
      if (u_vrf.pending.size() >= want && (!want_offer || (vrf_rd_valid && !vrf_rd_ready))) break;
    end
    reset_now(urange(1, 10), state);
    if (state.reads > 0) fell_reading++;
    if (state.reads > 1) fell_reading_more++;
    if (state.read_offered) offered++;
    if (state.reads > 0 && state.walks > 0) with_walks++;
    vrf_rsp_pct = 70;
    vrf_ready_pct = 80;

    // From the first cycle after the reset
    first_seq = program_ops.size();
    reads_before = vrf_reads;
    void'(vop(0, VMODE_UNIT, 0, 1, 64, vec_addr(1, 64), 8, 0, 0, urange(0, 8), 0, 0, 0, 0, 0, 0));
    for (int n = 0; n < 5; n++) begin
      void'(random_vop(modes[urange(0, 4)], chance(30), 24, 0, 248));
      void'(load(lines[urange(0, lines.size()-1)] + 8 * urange(0, 7), 8));
    end
    wait_idle($sformatf("after reset %0d", round));
    check(vrf_reads > reads_before, $sformatf("no register read after reset %0d", round));
    for (int i = first_seq; i < program_ops.size(); i++) begin
      if (!$cast(op, program_ops[i])) continue;
      after_ops++;
      if (op.committed) after_done++;
      else fail($sformatf("%s after reset %0d did not commit", op.vtext(), round));
    end
  end

  $display(
      "reset vrf: resets with reads out %0d, more than one %0d, one refused %0d, walks out %0d",
      fell_reading, fell_reading_more, offered, with_walks);
  $display("reset vrf: %0d of %0d vector ops after the resets committed", after_done, after_ops);
  check(fell_reading >= rounds / 2, $sformatf(
        "rst_ni fell with register reads out in %0d of %0d rounds", fell_reading, rounds));
  check(fell_reading_more > 0, "rst_ni never fell with more than one register read out");
  check(offered > 0, "rst_ni never fell while the register file refused a read");
  vec_report();
  drain_and_compare();
endtask
