// VECTOR STORE TESTS
// Unit-stride stores of one field, whole-register stores and mask stores with an element-aligned base are
// group stores. These tests aim at them, and every other vector store runs element by element beside them.

// PORT EVENTS
// Cycle of the non-speculative grant of each program op, and the first writeback of each load
longint unsigned grant_cycle_of_seq[int];
first_wb_t first_wb_negedge[int];
bit second_request[int];
longint unsigned store_lane_cycles[$];  // cycles in which a vector access holds a load pipe's issue slot

// Store buffer occupancy from the perf probe, printed when a window closes. It is a report and checks nothing.
task automatic csb_window_open();
`ifndef LCR_GATES
  u_dut.u_perf_probe.cycles = 0;
  u_dut.u_perf_probe.conflict_cycles = 0;
  u_dut.u_perf_probe.csb_sum = 0;
  u_dut.u_perf_probe.csb_full = 0;
  u_dut.u_perf_probe.drains = 0;
  u_dut.u_perf_probe.counting = 1;
`else
  fail("the perf probe is not in the netlist");
`endif
endtask

task automatic csb_window_close();
`ifndef LCR_GATES
  u_dut.u_perf_probe.counting = 0;
`endif
  @(posedge clk);
  @(posedge clk);
endtask

// SHAPES
function automatic ref_vop unit_store(int eew, int emul, int vl, longint unsigned base, int vd,
                                      bit vm = 1, int vstart = 0, int delay = -1);
  return vop(1, VMODE_UNIT, eew, emul, vl, base, vd, 0, vm, vstart, 0, 0, 0, 0, delay, 0);
endfunction

function automatic ref_vop whole_store(int regs, longint unsigned base, int vd, int vstart = 0);
  return vop(1, VMODE_WHOLE, 0, 0, 0, base, vd, regs - 1, 1, vstart, 0, 0, 0, 0, -1, 0);
endfunction

function automatic ref_vop mask_store(int vl, longint unsigned base, int vd, int vstart = 0);
  return vop(1, VMODE_MASK, 0, 0, vl, base, vd, 0, 1, vstart, 0, 0, 0, 0, -1, 0);
endfunction

// Memory bytes from the base up to the end of the last element
function automatic longint unsigned store_span(ref_vop op);
  return longint'(op.evl()) * op.data_bytes() * op.fields();
endfunction

// A data group of regs registers aligned to its size, clear of v0
function automatic int data_group(int regs);
  return pick_group(regs, regs, 8, 32);
endfunction

// A vector region address at the given offset from a 32-byte boundary, with room for span bytes
function automatic longint unsigned window_addr(int offset, longint unsigned span);
  longint unsigned room = VEC_PAGES * 4096 - span - 32;
  return VEC_VA + 32 * longint'(urange(0, room / 32)) + offset;
endfunction

// YOUNGER LOADS
// Scalar loads of bytes in the span of a store, below limit when limit is not zero. A short delay lets them
// read before the store writes, and a long one after it is done.
function automatic void younger_loads(ref_vop op, longint unsigned limit, int count, int delay_min,
                                      int delay_max, ref ref_op loads[$]);
  longint unsigned first = op.base;
  longint unsigned span = store_span(op);
  if (limit != 0 && first + span > limit) span = limit - first;
  if (span == 0) return;
  for (int k = 0; k < count; k++) begin
    int bytes = 1 << urange(0, 3);
    longint unsigned va = (first + longint'(urange(0, span - 1))) & ~longint'(bytes - 1);
    loads.push_back(load(va, bytes, 0, urange(delay_min, delay_max), 0));
  end
endfunction

// Loads held by the ROB model until the op_done of a store, by program position, with the store's position.
// They are picked in that cycle or one of the next two, so they search right behind the store's last write.
localparam int HELD_DELAY = 1_000_000;
int release_at_done[int];

// The monitors are processes of these tests alone, so the other tests keep their random streams. They record
// grants and first writebacks, and release the loads held for a store's op_done.
task automatic start_store_monitors();
  fork
    forever begin
      @(negedge clk);
      if (rst_n) begin
        // A grant counts only beside a request, since the LSU holds its request until the grant. The latest
        // grant of each op counts, because a grant in the cycle of a flush of its op is void and the op asks
        // again once it is dispatched again.
        if (nonspec_gnt && nonspec_req) begin
          automatic int seq = seq_of_rob(nonspec_rob_idx);
          if (seq >= 0) grant_cycle_of_seq[seq] = cycle;
        end
        // The ROB grants once, also for a group store that falls back to element accesses.
        if (nonspec_req && u_rob.rob[nonspec_rob_idx] != null) begin
          automatic int seq = seq_of_rob(nonspec_rob_idx);
          automatic bit granted = seq >= 0 && grant_cycle_of_seq.exists(seq);
          if (granted && cycle > grant_cycle_of_seq[seq] + 1 &&
              u_rob.rob[nonspec_rob_idx].dispatch_edge < grant_cycle_of_seq[seq] &&
              !second_request.exists(
                  seq
              )) begin
            second_request[seq] = 1;
            fail($sformatf(
                 "non-speculative request of op #%0d in cycle %0d, granted in cycle %0d",
                 seq,
                 cycle,
                 grant_cycle_of_seq[seq]
                 ));
          end
        end
        if (ld_issue_ready != '1) store_lane_cycles.push_back(cycle);
        for (int p = 0; p < LD_PIPES; p++) begin
          if (ld_wb_valid[p]) begin
            automatic int seq = seq_of_rob(ld_wb[p].rob_idx);
            if (seq >= 0 && !first_wb_negedge.exists(seq))
              first_wb_negedge[seq] = '{cycle, ld_wb[p].data, ld_wb[p].poison};
          end
        end
        if (release_at_done.size() > 0)
          for (rob_idx_t i = u_rob.head; i != u_rob.tail; i++) begin
            if (u_rob.rob[i] == null || u_rob.rob[i].killed || u_rob.rob[i].op == null) continue;
            if (!release_at_done.exists(u_rob.rob[i].op.seq)) continue;
            if (!op_done_cycle_of_seq.exists(release_at_done[u_rob.rob[i].op.seq])) continue;
            if (u_rob.rob[i].ready_edge > cycle + 2) u_rob.rob[i].ready_edge = cycle + urange(0, 2);
          end
      end
    end
  join_none
endtask

function automatic void held_loads(ref_vop op, longint unsigned limit, int count,
                                   ref ref_op loads[$]);
  int first = loads.size();
  younger_loads(op, limit, count, HELD_DELAY, HELD_DELAY, loads);
  for (int k = first; k < loads.size(); k++) release_at_done[loads[k].seq] = op.seq;
endfunction

int unsigned reads_after_done;
int unsigned reads_before_done;
int unsigned reads_replaced;

// A load whose first issue comes in or after the cycle of the store's op_done searches the store buffer
// after every write of the store, because op_done follows them. Its first value must therefore be the one
// it commits, which the reference model checks. A load that read before op_done and returned other bytes
// first was caught by an ordering flush.
function automatic void check_reads_after_done(ref_vop store_op, ref ref_op loads[$]);
  if (!op_done_cycle_of_seq.exists(store_op.seq)) begin
    fail($sformatf("%s sent no op_done", store_op.vtext()));
    return;
  end
  foreach (loads[k]) begin
    int seq = loads[k].seq;
    if (!first_issue_cycle_of_seq.exists(
            seq
        ) || !first_wb_negedge.exists(
            seq
        ) || !last_wb_data_of_seq.exists(
            seq
        ) || first_wb_negedge[seq].poison)
      continue;
    if (first_issue_cycle_of_seq[seq] < op_done_cycle_of_seq[store_op.seq]) begin
      reads_before_done++;
      if (first_wb_negedge[seq].data != last_wb_data_of_seq[seq]) reads_replaced++;
      continue;
    end
    reads_after_done++;
    check(first_wb_negedge[seq].data == last_wb_data_of_seq[seq], $sformatf(
          "load #%0d issued in cycle %0d, after op_done of %s in cycle %0d, first returned %h and committed %h",
          seq,
          first_issue_cycle_of_seq[seq],
          store_op.vtext(),
          op_done_cycle_of_seq[store_op.seq],
          first_wb_negedge[seq].data,
          last_wb_data_of_seq[seq]
          ));
  end
endfunction

// Runs the ops built since first, then checks each store against the loads that follow it.
task automatic run_store_batch(int first, string what);
  ref_vop stores[$];
  ref_op loads_after[int][$];
  int current = -1;
  wait_idle(what);
  for (int i = first; i < program_ops.size(); i++) begin
    ref_vop op;
    if ($cast(op, program_ops[i]) && op.is_store()) begin
      stores.push_back(op);
      current = op.seq;
      loads_after[current] = {};
    end else if (current >= 0 && program_ops[i].kind == K_LOAD)
      loads_after[current].push_back(program_ops[i]);
  end
  foreach (stores[s]) begin
    ref_op loads[$] = loads_after[stores[s].seq];
    check(stores[s].committed || stores[s].trapped, $sformatf(
          "%s: %s neither committed nor trapped", what, stores[s].vtext()));
    check_reads_after_done(stores[s], loads);
  end
endtask

// THROUGHPUT
// Unit-stride stores of the plan's mix into lines held in M, back to back at the ROB head. The stream figure
// runs from the first store's non-speculative grant to the last store's op_done. The figure alone puts a
// FENCE rw,rw ahead of each store, so every store starts with an empty store buffer and no drain of an
// earlier store can hold it, and counts each store from its grant to its op_done. A store of at most eight
// registers covers at most five lines, which the 16 lines of the store buffer hold. Both parts run the same
// stores.
localparam int DRAIN_BYTES_PER_CYCLE = 16;

function automatic ref_vop throughput_store(longint unsigned region);
  int eew = urange(0, 3);
  int emul = urange(0, 3);
  int regs = 1 << emul;
  int w = 1 << eew;
  longint unsigned base = VEC_VA + w * longint'(urange(0, (region - regs * VLENB) / w));
  return unit_store(eew, emul, vlmax_of(eew, emul), base, data_group(regs), 1, 0, -1);
endfunction

task automatic test_vec_store_throughput();
  // verilator no_inline_task
  localparam longint unsigned REGION = 16 * 1024;
  localparam int STREAM_OPS = 400;
  localparam int ALONE_OPS = 400;
  ref_vop stream[$];
  ref_vop alone[$];
  longint unsigned stream_bytes = 0;
  longint unsigned alone_bytes = 0;
  longint unsigned alone_cycles = 0;
  longint unsigned gap_cycles = 0;
  longint unsigned lane_slots = 0;
  longint unsigned lane_span = 0;
  longint unsigned lane_bytes = 0;
  longint unsigned first_grant;
  longint unsigned last_done;
  int held_in_m = 0;
  int measured = 0;
  real stream_rate;
  real alone_rate;
  longint unsigned stream_cycles;
  longint unsigned stream_csb_full;
  longint unsigned stream_drains;
  real stream_span;
  int mix_seed = 1;
  map_vec();
  start_store_monitors();
  // The mix is drawn from a seed of its own, so that processes added to the testbench do not change the figure.
  void'($value$plusargs("mix_seed=%d", mix_seed));
  void'($urandom(mix_seed));
  randomize_vregs();
  group_pace();
  vrf_rsp_pct = 100;
  u_rob.nonspec_delay_max = 0;

  // Store lines in M
  for (longint unsigned offset = 0; offset < REGION; offset += 64)
    void'(store(VEC_VA + offset, 8, {$urandom, $urandom}, 0, 0));
  void'(fence(4'b0011, 4'b0011));
  wait_idle("bringing the store lines in for writing");
  for (longint unsigned offset = 0; offset < REGION; offset += 64)
    held_in_m += dir_state(pa_of(VEC_VA + offset) >> 6) == MESI_M;
  check(held_in_m == REGION / 64, $sformatf(
        "%0d of %0d store lines held in M before the stream", held_in_m, REGION / 64));

  // Stream
  for (int n = 0; n < STREAM_OPS; n++) stream.push_back(throughput_store(REGION));
  csb_window_open();
  wait_idle("streaming vector stores");
`ifndef LCR_GATES
  stream_cycles   = u_dut.u_perf_probe.cycles;
  stream_csb_full = u_dut.u_perf_probe.csb_full;
  stream_drains   = u_dut.u_perf_probe.drains;
`endif
  $display("store buffer in the stream:");
  csb_window_close();
  first_grant = 0;
  last_done   = 0;
  foreach (stream[n]) begin
    ref_vop op = stream[n];
    check(op.committed, $sformatf("%s did not commit", op.vtext()));
    if (!grant_cycle_of_seq.exists(op.seq) || !op_done_cycle_of_seq.exists(op.seq)) begin
      fail($sformatf("%s has no grant or no op_done", op.vtext()));
      continue;
    end
    if (first_grant == 0 || grant_cycle_of_seq[op.seq] < first_grant)
      first_grant = grant_cycle_of_seq[op.seq];
    if (op_done_cycle_of_seq[op.seq] > last_done) last_done = op_done_cycle_of_seq[op.seq];
    if (n > 0 && op_done_cycle_of_seq.exists(stream[n-1].seq))
      gap_cycles += grant_cycle_of_seq[op.seq] - op_done_cycle_of_seq[stream[n-1].seq];
    stream_bytes += longint'(op.vl) * op.data_bytes();
  end
  stream_rate = (last_done > first_grant) ? real'(stream_bytes) / real'(last_done - first_grant + 1) :
      0.0;

  // Each store alone behind a fence
  for (int n = 0; n < ALONE_OPS; n++) begin
    ref_vop op = stream[n%STREAM_OPS].vcopy();
    void'(fence(4'b0011, 4'b0011));
    alone.push_back(op);
    void'(push(op, 0));
  end
  store_lane_cycles.delete();
  csb_window_open();
  wait_idle("vector stores behind fences");
  $display("store buffer with each store alone:");
  csb_window_close();
  foreach (alone[n]) begin
    ref_vop op = alone[n];
    check(op.committed, $sformatf("%s did not commit", op.vtext()));
    if (!grant_cycle_of_seq.exists(op.seq) || !op_done_cycle_of_seq.exists(op.seq)) begin
      fail($sformatf("%s has no grant or no op_done", op.vtext()));
      continue;
    end
    alone_bytes += longint'(op.vl) * op.data_bytes();
    alone_cycles += op_done_cycle_of_seq[op.seq] - grant_cycle_of_seq[op.seq] + 1;
    measured++;
    // Lane slots of this store, the only vector op between its grant and its op_done
    begin
      longint unsigned lane_first = 0;
      longint unsigned lane_last = 0;
      foreach (store_lane_cycles[k]) begin
        if (store_lane_cycles[k] < grant_cycle_of_seq[op.seq] || store_lane_cycles[k] > op_done_cycle_of_seq[op.seq])
          continue;
        if (lane_first == 0) lane_first = store_lane_cycles[k];
        lane_last = store_lane_cycles[k];
        lane_slots++;
      end
      if (lane_first != 0) begin
        lane_span += lane_last - lane_first + 1;
        lane_bytes += longint'(op.vl) * op.data_bytes();
      end
    end
  end
  alone_rate = (alone_cycles > 0) ? real'(alone_bytes) / real'(alone_cycles) : 0.0;

  $display("PERF vector_store_bytes_per_cycle %0.2f (%0d B of %0d stores in %0d cycles, no target)",
           stream_rate, stream_bytes, stream.size(), last_done - first_grant + 1);
  $display(
      "PERF vector_store_bytes_per_cycle_alone %0.2f (%0d stores, each from its grant to its op_done behind a fence)",
      alone_rate, measured);
  $display(
      "PERF vector_store_issue_bytes_per_cycle %0.2f (%0.2f accesses a cycle, stores alone, from each store's first access to its last)",
      lane_span > 0 ? real'(lane_bytes) / real'(lane_span) : 0.0,
      lane_span > 0 ? real'(lane_slots) / real'(lane_span) : 0.0);
  $display("vector store stream: %0.1f cycles from one store's op_done to the next store's grant",
           real'(gap_cycles) / real'(stream.size() - 1));

  // The drain writes at most two 8-byte words a cycle, which bounds any store stream at 16 bytes a cycle.
  stream_span = real'(last_done - first_grant + 1);
  $display("PERF vector_store_drain_share %0.3f (%0.2f B a cycle of the drain's bound of %0d)",
           stream_rate / DRAIN_BYTES_PER_CYCLE, stream_rate, DRAIN_BYTES_PER_CYCLE);
  // Stores run one at a time from their grant, so the stream is bounded by the time at the ROB head unless the
  // store buffer fills.
  $display(
      "vector store stream bounded by: stores one at a time at the ROB head, %0.1f%% of cycles from grant to op_done and %0.1f%% from op_done to the next grant, store buffer full %0.1f%% of cycles, drain %0.3f lines a cycle",
      100.0 * (stream_span - real'(gap_cycles)) / stream_span,
      100.0 * real'(gap_cycles) / stream_span,
      stream_cycles > 0 ? 100.0 * real'(stream_csb_full) / real'(stream_cycles) : 0.0,
      stream_cycles > 0 ? real'(stream_drains) / real'(stream_cycles) : 0.0);
  check(stream_rate <= DRAIN_BYTES_PER_CYCLE, $sformatf(
        "%0.2f B a cycle of vector stores is above the drain's bound of %0d",
        stream_rate,
        DRAIN_BYTES_PER_CYCLE
        ));
  check(stream_bytes > 0 && last_done > first_grant, "no vector store bytes were measured");
  check(measured == ALONE_OPS, $sformatf(
        "%0d of %0d stores alone were measured", measured, ALONE_OPS));
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// GROUP STORE STRESS
// Every element-aligned offset from a 32-byte boundary, for each EEW, with random EMUL, vl, vm and vstart.
task automatic group_offsets();
  for (int eew = 0; eew < 4; eew++) begin
    int w = 1 << eew;
    int first = program_ops.size();
    randomize_vregs();
    for (int offset = 0; offset < 32; offset += w) begin
      int emul = urange(0, 3);
      int regs = 1 << emul;
      int max = vlmax_of(eew, emul);
      int vl = chance(50) ? max : urange(1, max);
      ref_vop op = unit_store(
          eew,
          emul,
          vl,
          window_addr(
              offset, regs * VLENB
          ),
          data_group(
              regs
          ),
          chance(
              70
          ),
          chance(
              25
          ) ? urange(
              0, vl - 1) : 0
      );
      ref_op loads[$];
      if (chance(50)) younger_loads(op, 0, 2, 1, 6, loads);
      else held_loads(op, 0, 2, loads);
    end
    run_store_batch(first, $sformatf("group stores at every offset, EEW %0d", 8 << eew));
  end
endtask

// Masks: random, sparse (one element in 16) and all zero, under vl = VLMAX and a tail.
task automatic group_masks();
  for (int shape = 0; shape < 3; shape++) begin
    logic [VLEN-1:0] mask = random_vreg();
    int first;
    randomize_vregs();
    if (shape == 1) for (int i = 0; i < VLEN; i++) mask[i] = urange(0, 15) == 0;
    if (shape == 2) mask = '0;
    vpoke(0, mask);
    first = program_ops.size();
    for (int n = 0; n < 12; n++) begin
      int eew = urange(0, 3);
      int emul = urange(0, 3);
      int regs = 1 << emul;
      int max = vlmax_of(eew, emul);
      ref_op loads[$];
      ref_vop op = unit_store(
          eew,
          emul,
          chance(
              50
          ) ? max : urange(
              1, max
          ),
          window_addr(
              (1 << eew) * urange(0, 31 >> eew), regs * VLENB
          ),
          data_group(
              regs
          ),
          0,
          chance(
              30
          ) ? urange(
              0, 7) : 0
      );
      younger_loads(op, 0, 2, 1, 120, loads);
      held_loads(op, 0, 1, loads);
    end
    run_store_batch(first, $sformatf("masked group stores, mask shape %0d", shape));
  end
endtask

// vstart above 0, and vl that is a multiple of nothing useful, up to vstart >= vl.
task automatic group_vstart_tails();
  int odd_vl[10] = '{1, 3, 7, 13, 29, 37, 61, 97, 131, 251};
  int first;
  randomize_vregs();
  first = program_ops.size();
  for (int n = 0; n < 24; n++) begin
    int eew = urange(0, 3);
    int emul = urange(0, 3);
    int regs = 1 << emul;
    int max = vlmax_of(eew, emul);
    int vl = odd_vl[urange(0, 9)];
    int vstart;
    ref_op loads[$];
    ref_vop op;
    if (vl > max) vl = max - (chance(50) ? 1 : 0);
    if (vl < 1) vl = 1;
    case (n % 4)
      0: vstart = 0;
      1: vstart = urange(0, vl - 1);
      2: vstart = vl - 1;
      default: vstart = urange(vl, max);
    endcase
    op = unit_store(
        eew,
        emul,
        vl,
        window_addr(
            (1 << eew) * urange(0, 31 >> eew), regs * VLENB
        ),
        data_group(
            regs
        ),
        chance(
            60
        ),
        vstart
    );
    younger_loads(op, 0, 2, 1, 80, loads);
    held_loads(op, 0, 1, loads);
  end
  run_store_batch(first, "group stores with vstart and tails");
endtask

// EEW 64 at 8, 16 and 24 bytes past a 32-byte boundary.
task automatic group_eew64_offsets();
  int first;
  randomize_vregs();
  first = program_ops.size();
  for (int n = 0; n < 24; n++) begin
    int emul = n % 4;
    int regs = 1 << emul;
    int max = vlmax_of(3, emul);
    ref_op loads[$];
    ref_vop op = unit_store(
        3,
        emul,
        chance(
            60
        ) ? max : urange(
            1, max
        ),
        window_addr(
            8 * (1 + n % 3), regs * VLENB
        ),
        data_group(
            regs
        ),
        chance(
            70
        ),
        chance(
            25
        ) ? urange(
            0, max - 1) : 0
    );
    younger_loads(op, 0, 2, 1, 60, loads);
    held_loads(op, 0, 1, loads);
  end
  run_store_batch(first, "EEW 64 group stores off a 32-byte boundary");
endtask

// Whole-register stores of 1, 2, 4 and 8 registers and mask stores, at any byte offset, with vstart.
task automatic group_whole_mask();
  int first;
  randomize_vregs();
  first = program_ops.size();
  for (int n = 0; n < 24; n++) begin
    ref_op  loads[$];
    ref_vop op;
    if (n % 2 == 0) begin
      int regs = 1 << ((n / 2) % 4);
      op = whole_store(
          regs,
          window_addr(
              urange(0, 31), regs * VLENB
          ),
          data_group(
              regs
          ),
          chance(
              30
          ) ? urange(
              1, regs * VLENB - 1) : 0
      );
    end else begin
      int vl = urange(1, VLEN);
      op = mask_store(
          vl,
          window_addr(
              urange(0, 31), VLENB
          ),
          urange(
              8, 31
          ),
          chance(
              30
          ) ? urange(
              0, (vl + 7) / 8 - 1) : 0
      );
    end
    younger_loads(op, 0, 2, 1, 60, loads);
    held_loads(op, 0, 1, loads);
  end
  run_store_batch(first, "whole-register and mask stores");
endtask

// Back-to-back group stores over one 512-byte area, so that later stores overwrite earlier ones, with group
// loads of the area between them and younger loads that read before the stores are done. The later rounds add
// wrong paths and flushes of ops that have not started.
task automatic group_back_to_back();
  for (int round = 0; round < 8; round++) begin
    longint unsigned area = window_addr(0, 1024);
    int first;
    randomize_vregs();
    first = program_ops.size();
    if (round >= 4) begin
      mispredict_pct = 10;
      flush_real_pct = 1;
    end
    for (int n = 0; n < 8; n++) begin
      int eew = urange(0, 3);
      int w = 1 << eew;
      int emul = urange(0, 2);
      int regs = 1 << emul;
      ref_op loads[$];
      ref_vop op;
      case (urange(
          0, 6
      ))
        0: op = whole_store(1 << urange(0, 3), area + urange(0, 255), data_group(8));
        1: op = mask_store(urange(1, VLEN), area + urange(0, 480), urange(8, 31));
        2: begin
          // A group load of the area, whose destination a later store may take as its data
          void'(vop(
              0,
              VMODE_UNIT,
              eew,
              emul,
              vlmax_of(
                  eew, emul
              ),
              area + w * urange(
                  0, 256 / w
              ),
              8,
              0,
              chance(
                  70
              ),
              0,
              0,
              0,
              0,
              0,
              -1,
              0
          ));
          op = unit_store(
              eew,
              emul,
              vlmax_of(
                  eew, emul
              ),
              area + w * urange(
                  0, 256 / w
              ),
              data_group(
                  regs
              ),
              chance(
                  80)
          );
        end
        default:
        op = unit_store(
            eew,
            emul,
            vlmax_of(
                eew, emul
            ),
            area + w * urange(
                0, 256 / w
            ),
            data_group(
                regs
            ),
            chance(
                80)
        );
      endcase
      if (n == 7) begin
        younger_loads(op, 0, 6, 1, 4, loads);
        held_loads(op, 0, 2, loads);
      end
    end
    run_store_batch(first, $sformatf("back-to-back group stores, round %0d", round));
    mispredict_pct = 0;
    flush_real_pct = 0;
  end
endtask

// Page crossing: the second page is unmapped, so the store traps at its first active element there with
// every earlier element written and nothing after. Even rounds restart from the reported vstart once the
// page is mapped, and the restart must leave the bytes of an unfaulted run. Odd rounds read the bytes before
// the page after the trap instead.
task automatic group_page_faults();
  for (int round = 0; round < 16; round++) begin
    int eew = round % 4;
    int w = 1 << eew;
    int emul = urange(0, 3);
    int max = vlmax_of(eew, emul);
    int target = urange(1, max - 1);
    longint unsigned page = fault_page();
    bit vm = round % 8 < 4;
    ref_vop op;
    ref_vresult expected;
    ref_op loads[$];
    int first;
    randomize_vregs();
    // Round 7 of each eight masks off every element in the page, so no window there is written or checked.
    if (round % 8 == 7) begin
      logic [VLEN-1:0] mask = random_vreg();
      for (int i = target; i < max; i++) mask[i] = 0;
      vpoke(0, mask);
    end
    first = program_ops.size();
    op = unit_store(
        eew,
        emul,
        max,
        page - target * w,
        data_group(
            1 << emul
        ),
        vm,
        chance(
            30
        ) ? urange(
            0, target - 1
        ) : 0,
        1
    );
    expected = vmodel.execute(op);
    if (round % 2 == 0 && expected.fault) begin
      ref_vop again;
      add_fix(op, page);
      void'(sfence_vma(1, 1, 0, 0));
      again = op.vcopy();
      again.vstart = expected.vstart;
      again.gap = 0;
      void'(push(again));
      op.restart = again;
    end else begin
      younger_loads(op, page, 4, 1, 40, loads);
      held_loads(op, page, 2, loads);
    end
    run_store_batch(first, $sformatf("group store into an unmapped page, round %0d", round));
    if (expected.fault) begin
      check(op.trapped && op.trap_vstart == expected.vstart, $sformatf(
            "%s: expected a trap at element %0d, trapped %b at %0d",
            op.vtext(),
            expected.vstart,
            op.trapped,
            op.trap_vstart
            ));
      if (op.restart != null)
        check(op.restart.committed, $sformatf("%s: the restart did not commit", op.vtext()));
    end else
      check(op.committed, $sformatf(
            "%s: every element in the page was masked off, yet it did not commit", op.vtext()));
  end
endtask

// A PMP region of 4 to 24 bytes inside a page denies stores, so a group store that runs across it traps at
// the first active element with a denied byte and writes nothing past it, also where the stores after the
// region are allowed again. With those elements masked off it completes and writes the rest.
task automatic group_pmp_boundary();
  lcr_csr_t saved = model.csr;
  for (int round = 0; round < 12; round++) begin
    lcr_csr_t value = saved;
    longint unsigned lo_va = window_addr(0, 2048) + 512 + 4 * urange(0, 15);
    longint unsigned hi_va = lo_va + 4 * urange(1, 6);
    int eew = round % 4;
    int w = 1 << eew;
    int emul = urange(0, 3);
    int max = vlmax_of(eew, emul);
    int target = urange(1, max - 1);
    longint unsigned base = (lo_va & ~longint'(w - 1)) - longint'(target) * w;
    logic [VLEN-1:0] mask = random_vreg();
    bit skip = round % 3 == 2;
    ref_vop op;
    ref_vresult expected;
    int first;
    value.pmpaddr[1] = pa_of(lo_va) >> 2;
    value.pmpaddr[2] = pa_of(hi_va) >> 2;
    value.pmpcfg[1]  = 8'h00;
    value.pmpcfg[2]  = 8'h08;  // TOR, no access
    wait_idle("changing PMP");
    set_csr(value);
    randomize_vregs();
    // In skip rounds every element with a byte in the region is masked off.
    // In the other rounds the element that holds the region's first byte is active.
    for (int i = 0; i < max; i++) begin
      longint unsigned low = base + i * w;
      if (skip && low < hi_va && low + w > lo_va) mask[i] = 0;
    end
    if (!skip) mask[target] = 1;
    vpoke(0, mask);
    first = program_ops.size();
    op = unit_store(eew, emul, max, base, data_group(1 << emul), !skip && round % 2 == 0, 0, 1);
    expected = vmodel.execute(op);
    // Loads below the region and past it, none inside
    for (int k = 0; k < 6; k++) begin
      int bytes = 1 << urange(0, 3);
      longint unsigned va = (k % 2 == 0) ? lo_va - 8 * urange(
          1, 8
      ) : (hi_va + 7 & ~64'h7) + 8 * urange(
          0, 8
      );
      void'(load(va & ~longint'(bytes - 1), bytes, 0, urange(1, 60), 0));
    end
    run_store_batch(first, $sformatf("group store across a PMP boundary, round %0d", round));
    if (expected.fault)
      check(op.trapped && op.trap_vstart == expected.vstart && expected.cause == CAUSE_ST_ACCESS,
            $sformatf(
            "%s: expected an access fault at element %0d, trapped %b at %0d",
            op.vtext(),
            expected.vstart,
            op.trapped,
            op.trap_vstart
            ));
    else check(op.committed, $sformatf("%s did not commit", op.vtext()));
    if (skip)
      check(!expected.fault, $sformatf("%s: the model faults with the region masked off", op.vtext()
            ));
    else
      check(expected.fault, $sformatf("%s: the model does not fault across the region", op.vtext()
            ));
  end
  wait_idle("restoring PMP");
  set_csr(saved);
endtask

// Stores of eight registers with no active byte at all, or with active bytes only in the last window, at
// 32-byte offsets that give nine windows. None may write a byte outside its active elements.
task automatic group_inactive();
  int offsets[4] = '{0, 8, 16, 24};
  int first;
  randomize_vregs();
  vpoke(0, '0);
  first = program_ops.size();
  foreach (offsets[k]) begin
    int eew = urange(0, 3);
    int max = vlmax_of(eew, 3);
    int w = 1 << eew;
    longint unsigned base = window_addr(offsets[k], 8 * VLENB);
    ref_op loads[$];
    ref_vop op;
    op = unit_store(eew, 3, urange(1, max), base, data_group(8), 0);
    younger_loads(op, 0, 2, 1, 8, loads);
    op = unit_store(
        eew,
        3,
        max / 2,
        window_addr(
            offsets[k], 8 * VLENB
        ),
        data_group(
            8
        ),
        1,
        urange(
            max / 2, max - 1)
    );
    younger_loads(op, 0, 2, 1, 8, loads);
    // Only the bytes of the last window are active.
    op = unit_store(
        eew,
        3,
        max,
        base,
        data_group(
            8
        ),
        1,
        (offsets[k] == 0 ? 7 * VLENB : 8 * VLENB - offsets[k]) / w
    );
    younger_loads(op, 0, 2, 1, 8, loads);
    op = whole_store(
        8,
        window_addr(
            offsets[k] + urange(0, 7), 8 * VLENB
        ),
        data_group(
            8
        ),
        8 * VLENB - urange(
            1, 8)
    );
    younger_loads(op, 0, 2, 1, 8, loads);
  end
  run_store_batch(first, "group stores without active bytes in their first windows");
endtask

// Stores of eight registers at 8, 16 and 24 bytes past a 32-byte boundary, each behind SFENCE.VMA with walks of
// 12 cycles or more, so the first window waits for its walk while the later rows are read.
task automatic group_dtlb_miss();
  int first;
  walk_latency_min = 12;
  walk_latency_max = 60;
  group_pace();
  vrf_rsp_pct = 100;
  randomize_vregs();
  first = program_ops.size();
  for (int n = 0; n < 12; n++) begin
    int offset = 8 * (1 + n % 3);
    int eew = urange(0, 3);
    ref_op loads[$];
    ref_vop op;
    void'(sfence_vma(1, 1, 0, 0));
    if (n % 2 == 0)
      op = unit_store(eew, 3, vlmax_of(eew, 3), window_addr(offset, 8 * VLENB), data_group(8), 1);
    else op = whole_store(8, window_addr(offset, 8 * VLENB), data_group(8));
    younger_loads(op, 0, 2, 1, 8, loads);
    held_loads(op, 0, 2, loads);
  end
  run_store_batch(first, "group stores whose pages miss the DTLB");
  walk_latency_min = 0;
  walk_latency_max = 40;
  vrf_ready_pct = 80;
  vrf_rsp_pct = 70;
  issue_gap_pct = 20;
  vop_gap_pct = 20;
  issue_delay_max = 12;
  gap_max = 1;
  disp_slot_pct = 80;
  commit_width_pct = 80;
endtask

task automatic test_vec_store_group();
  // verilator no_inline_task
  int ordreps_before;
  map_vec();
  start_store_monitors();
  ordreps_before = u_rob.ordreps;
  group_offsets();
  group_masks();
  group_inactive();
  group_dtlb_miss();
  group_vstart_tails();
  group_eew64_offsets();
  group_whole_mask();
  group_back_to_back();
  group_page_faults();
  group_pmp_boundary();
  $display(
      "vector store group: %0d younger loads read before the store's op_done (%0d returned other bytes first), %0d after it, %0d ordering replays",
      reads_before_done, reads_replaced, reads_after_done, u_rob.ordreps - ordreps_before);
  expect_reached("younger loads that read before a group store and were refetched", 0,
                 reads_replaced);
  expect_reached("younger loads that issued after a group store's op_done", 0, reads_after_done);
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// BACKPRESSURE
// Group stores into lines that the store buffer cannot drain at once: lines out of the L1 or shared with
// another hart, so each drain needs M, behind grants that come slowly or an acquire channel held closed, with
// probes of those lines while they wait. Older scalar stores to other lines that miss fill the store buffer
// ahead of the vector stores. Odd rounds delay the VRF read answers as well.
task automatic test_vec_store_backpressure();
  // verilator no_inline_task
  int probes_sent = 0;
  map_vec();
  start_store_monitors();
  for (int round = 0; round < 12; round++) begin
    longint unsigned area = VEC_VA + 8192 * round;
    longint unsigned store_lines[$];
    int kind = round % 4;
    int first;
    bit running;
    randomize_vregs();

    // Shared lines are read into S first.
    if (kind == 1) begin
      for (longint unsigned offset = 0; offset < 8192; offset += 64) begin
        other_sharer[pa_of(area+offset)>>6] = 1;
        void'(load(area + offset, 8, 0, 0, 0));
      end
      wait_idle("reading the store lines shared");
    end

    grant_latency = urange(120, 300);
    acq_ready_pct = kind == 2 ? 0 : 40;
    vrf_ready_pct = round % 2 ? 30 : 80;
    vrf_rsp_pct = round % 2 ? 15 : 70;

    first = program_ops.size();
    for (int s = 0; s < 20; s++)
    void'(store(
        BIG_VA + 'h4_0000 + 4096 * (s % 8) + 64 * (20 * round + s), 8, {$urandom, $urandom}, 1, 0
    ));
    for (int n = 0; n < 6; n++) begin
      int eew = urange(0, 3);
      int emul = urange(2, 3);
      int regs = 1 << emul;
      int max = vlmax_of(eew, emul);
      ref_op loads[$];
      ref_vop op;
      longint unsigned base = area + (1 << eew) * urange(0, (8192 - regs * VLENB) >> eew);
      case (n % 3)
        0: op = unit_store(eew, emul, max, base, data_group(regs), chance(60));
        1: op = whole_store(regs, area + urange(0, 8192 - regs * VLENB), data_group(regs));
        default:
        op = unit_store(eew, emul, urange(1, max), base, data_group(regs), 0, urange(0, 3));
      endcase
      for (
          longint unsigned line = op.base >> 6; line <= (op.base + store_span(op) - 1) >> 6; line++
      )
      store_lines.push_back(pa_of(line << 6) >> 6);
      younger_loads(op, 0, 3, 1, 400, loads);
      held_loads(op, 0, 3, loads);
    end

    running = 1;
    csb_window_open();
    fork
      begin
        // A closed acquire channel opens after a while.
        if (kind == 2) begin
          repeat (urange(200, 600)) @(posedge clk);
          acq_ready_pct = 40;
        end
      end
      begin
        // Probes of the store lines while the stores wait to drain
        if (kind == 3)
          while (running) begin
            longint unsigned line = store_lines[urange(0, store_lines.size()-1)];
            repeat (urange(10, 40)) @(posedge clk);
            if (!probe_pending(line)) begin
              probe_queue.push_back('{line, chance(50) ? PRB_TO_I : PRB_TO_S, 0});
              probes_sent++;
            end
          end
      end
      begin
        run_store_batch(first, $sformatf("group stores under backpressure, round %0d", round));
        running = 0;
      end
    join
    $display("store buffer in backpressure round %0d:", round);
    csb_window_close();
    grant_latency = 40;
    acq_ready_pct = 85;
    vrf_ready_pct = 80;
    vrf_rsp_pct   = 70;
  end
  $display(
      "vector store backpressure: %0d younger loads read before the store's op_done (%0d returned other bytes first), %0d after it, %0d probes of store lines",
      reads_before_done, reads_replaced, reads_after_done, probes_sent);
  expect_reached("younger loads that issued after a store's op_done under backpressure", 0,
                 reads_after_done);
  expect_reached("probes of store lines while they wait", 0, probes_sent);
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask
