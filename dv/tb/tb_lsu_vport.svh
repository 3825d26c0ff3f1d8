// REGISTER FILE READ PORT UNDER VARIED TIMING
// Group loads with masks, tails and vstart, element loads and stores of every form, and group stores run back
// to back while the register file model changes its ready and answer timing from phase to phase. Loads chain
// on one destination, so vd_old and store data are the groups of older loads in flight, and some loads write
// v0 under later masked ops. Ops fault in mid-stream, and the ROB flushes vector ops while reads are out. The
// ROB model compares every group, vl, trap and vstart with the reference model.
localparam int VPORT_ROUNDS = 3;  // rounds of each phase
localparam int VPORT_OPS = 40;
localparam int VPORT_FLUSH_GAP = 30;

typedef struct {
  string name;
  int ready_pct;
  int stretch;
  int delay_min;  // -1 for the random answer rate
  int delay_max;
  int rsp_pct;
} vport_phase_t;

bit vport_watch = 0;
bit vport_flushing = 0;
int vport_flush_pct = 10;
longint unsigned vport_taken[$];  // handshake cycle of each read not yet answered
int unsigned vport_delays[4];  // answers 0, 1 to 3, 4 to 20 and more cycles after the next one
int unsigned vport_held_run;
int unsigned vport_long_holds;  // a read refused for 30 cycles in a row
int unsigned vport_flush_out;  // directed flushes with reads taken and unanswered
int unsigned vport_flush_held;  // with a read offered and refused
int unsigned vport_flush_asked;
longint unsigned vport_request_cycle;
int vport_last_vd = 8;

// ANSWER TIMING AND DIRECTED FLUSHES
always @(negedge clk) begin
  if (rst_n && vport_watch) begin
    if (vrf_rd_rsp_valid) begin
      if (vport_taken.size() == 0) fail("register file answer without a read out");
      else begin
        automatic longint unsigned delay = cycle - vport_taken.pop_front() - 1;
        vport_delays[(delay==0)?0 : (delay<=3)?1 : (delay<=20)?2 : 3]++;
      end
    end
    if (vrf_rd_valid && vrf_rd_ready) vport_taken.push_back(cycle);
    if (vrf_rd_valid && !vrf_rd_ready) begin
      vport_held_run++;
      if (vport_held_run == 30) vport_long_holds++;
    end else vport_held_run = 0;
  end

  // A vector op younger than the oldest vector op in flight, picked while register reads are out or held,
  // is flushed with all younger ops, at most once in VPORT_FLUSH_GAP cycles so that the oldest op always
  // completes. A request the ROB did not take within a few cycles is withdrawn.
  if (rst_n && vport_flushing) begin
    if (flush_request && cycle > vport_request_cycle + 3) flush_request = 0;
    else if (!flush_request && cycle > vport_request_cycle + VPORT_FLUSH_GAP &&
             (vport_taken.size() > 0 || (vrf_rd_valid && !vrf_rd_ready)) && chance(
            vport_flush_pct
        )) begin
      automatic int candidates[$];
      automatic bit older_seen = 0;
      for (rob_idx_t i = u_rob.head; i != u_rob.tail; i++) begin
        if (u_rob.rob[i] == null || u_rob.rob[i].killed || u_rob.rob[i].wrong_path ||
            u_rob.rob[i].vec == null)
          continue;
        if (older_seen && !u_rob.rob[i].nonspec_granted) candidates.push_back(u_rob.rob[i].op.seq);
        older_seen = 1;
      end
      if (candidates.size() > 0) begin
        flush_request_seq = candidates[urange(0, candidates.size()-1)];
        flush_request = 1;
        vport_request_cycle = cycle;
        vport_flush_asked++;
        if (vport_taken.size() > 0) vport_flush_out++;
        if (vrf_rd_valid && !vrf_rd_ready) vport_flush_held++;
      end
    end
  end
end

function automatic void vport_apply(vport_phase_t phase);
  if (vrf_pinned) return;
  vrf_ready_pct = phase.ready_pct;
  vrf_ready_stretch = phase.stretch;
  vrf_rsp_delay_min = phase.delay_min;
  vrf_rsp_delay_max = phase.delay_max;
  vrf_rsp_pct = phase.rsp_pct;
endfunction

// OPS
// The destination of the last op, when the new group fits there, so the op reads the group an older load
// writes as its vd_old or store data.
function automatic void vport_chain(ref_vop op);
  if (chance(50) && vport_last_vd % op.field_regs() == 0 && vport_last_vd + op.group_regs() <= 24)
    op.vd = vport_last_vd;
  vport_last_vd = op.vd;
endfunction

// Masked, tail and vstart shapes of a unit-stride group op
function automatic void vport_shape(ref_vop op);
  case (urange(
      0, 3
  ))
    0: op.vm = 0;
    1: if (op.vl > 1) op.vl = urange(1, op.vl - 1);
    2: if (op.vl > 1) op.vstart = urange(1, op.vl - 1);
    default: begin
      op.vm = 0;
      if (op.vl > 2) op.vl = urange(2, op.vl - 1);
      op.vstart = urange(0, op.vl - 1);
    end
  endcase
endfunction

function automatic longint unsigned vport_fault_base(ref_vop op);
  return PAIR_VA + 8192 * urange(PAIRS - 8, PAIRS - 1) + 4096 - op.data_bytes() * urange(0, 7);
endfunction

// A unit-stride group op whose element k is the first of an unmapped page, restarted from vstart once the
// handler has mapped the page
function automatic void vport_restart(bit is_store);
  int eew = urange(0, 3);
  int emul = urange(0, 3);
  int regs = 1 << emul;
  int vl = vlmax_of(eew, emul);
  int element = urange(1, vl - 1);
  longint unsigned page = fault_page();
  ref_vop op = vop(
      is_store,
      VMODE_UNIT,
      eew,
      emul,
      vl,
      page - element * (1 << eew),
      pick_group(
          regs, regs, 8, 24
      ),
      0,
      1,
      0,
      0,
      0,
      0,
      0,
      1,
      0
  );
  ref_vop again;
  add_fix(op, page);
  void'(sfence_vma(1, 1, 0, 0));
  again = op.vcopy();
  again.vstart = element;
  again.gap = 0;
  void'(push(again));
  op.restart = again;
endfunction

function automatic void vport_op(int index_eew, longint unsigned limit);
  int pick = urange(0, 99);
  ref_vop op = null;
  if (pick < 16) begin
    op = random_vop(VMODE_UNIT, 0, 24, index_eew, limit);
    vport_shape(op);
  end else if (pick < 23) op = random_vop(VMODE_WHOLE, 0, 24, index_eew, limit);
  else if (pick < 29) op = random_vop(VMODE_MASK, 0, 24, index_eew, limit);
  else if (pick < 36) op = random_vop(VMODE_STRIDED, 0, 24, index_eew, limit, chance(30));
  else if (pick < 44)
    op = random_vop(
        chance(50) ? VMODE_IDX_ORD : VMODE_IDX_UNORD, 0, 24, index_eew, limit, chance(20)
    );
  else if (pick < 49) op = random_vop(VMODE_UNIT, 0, 24, index_eew, limit, 1);
  else if (pick < 58) begin
    lcr_vmode_e modes[3] = '{VMODE_UNIT, VMODE_WHOLE, VMODE_MASK};
    op = random_vop(modes[urange(0, 2)], 1, 24, index_eew, limit);
    if (op.mode == VMODE_UNIT) vport_shape(op);
  end else if (pick < 67) begin
    lcr_vmode_e modes[4] = '{VMODE_STRIDED, VMODE_IDX_ORD, VMODE_IDX_UNORD, VMODE_UNIT};
    lcr_vmode_e mode = modes[urange(0, 3)];
    op = random_vop(mode, 1, 24, index_eew, limit, mode == VMODE_UNIT || chance(25));
  end else if (pick < 71) begin
    // v0 written by a group load, under the masked ops that follow
    if (chance(50)) op = vop(0, VMODE_MASK, 0, 0, urange(1, VLEN), vec_addr(1, VLENB), 0);
    else op = vop(0, VMODE_UNIT, 0, 0, VLENB, vec_addr(1, VLENB), 0);
    return;
  end else if (pick < 75) begin
    // Fault-only-first into a page that is never mapped, trimmed unless element 0 faults
    int eew = urange(0, 3);
    int emul = urange(0, 2);
    int vl = vlmax_of(eew, emul);
    op = vop(
        0,
        VMODE_UNIT,
        eew,
        emul,
        vl,
        vec_addr(
            1 << eew, VLENB
        ),
        pick_group(
            1 << emul, 1 << emul, 8, 24
        ),
        0,
        chance(
            50
        ),
        0,
        0,
        0,
        0,
        1
    );
    op.base = vport_fault_base(op);
  end else if (pick < 80) begin
    lcr_vmode_e modes[4] = '{VMODE_UNIT, VMODE_STRIDED, VMODE_WHOLE, VMODE_MASK};
    op = random_vop(modes[urange(0, 3)], chance(40), 24, index_eew, limit);
    if (op.mode == VMODE_UNIT && !op.is_store()) vport_shape(op);
    op.base = vport_fault_base(op);
  end else if (pick < 83) begin
    vport_restart(chance(40));
    return;
  end else begin
    random_ops(1);
    return;
  end
  vport_chain(op);
endfunction

// Ops of the plan that committed or trapped, by class
function automatic void vport_classes();
  int unsigned group_masked = 0;
  int unsigned group_tail = 0;
  int unsigned group_vstart = 0;
  int unsigned whole = 0;
  int unsigned mask = 0;
  int unsigned strided = 0;
  int unsigned indexed = 0;
  int unsigned segment = 0;
  int unsigned group_stores = 0;
  int unsigned element_stores = 0;
  int unsigned traps = 0;
  int unsigned restarts = 0;
  foreach (program_ops[i]) begin
    ref_vop op;
    int emul;
    int vlmax;
    bit group;
    if (!$cast(op, program_ops[i])) continue;
    if (op.trapped) traps++;
    if (!op.committed) continue;
    if (op.have_unfaulted) restarts++;
    emul = op.emul_log2();
    vlmax = ((emul >= 0) ? (VLENB << emul) : (VLENB >> -emul)) >> op.eew;
    group = op.base % op.data_bytes() == 0 && ((op.mode == VMODE_UNIT && op.nf == 0) ||
                                                op.mode inside {VMODE_WHOLE, VMODE_MASK});
    if (op.is_store()) begin
      if (group) group_stores++;
      else element_stores++;
      continue;
    end
    case (op.mode)
      VMODE_UNIT:
      if (op.nf > 0) segment++;
      else begin
        if (op.masked()) group_masked++;
        if (op.vl < vlmax) group_tail++;
        if (op.vstart > 0) group_vstart++;
      end
      VMODE_WHOLE: whole++;
      VMODE_MASK:  mask++;
      VMODE_STRIDED: begin
        if (op.nf > 0) segment++;
        else strided++;
      end
      default: begin
        if (op.nf > 0) segment++;
        else indexed++;
      end
    endcase
  end
  $display(
      "vrf port: group loads masked %0d, tail %0d, vstart %0d; whole %0d, mask %0d; strided %0d, indexed %0d, segment %0d; stores group %0d, element %0d; traps %0d, restarts %0d",
      group_masked, group_tail, group_vstart, whole, mask, strided, indexed, segment, group_stores,
      element_stores, traps, restarts);
  check(group_masked >= 20 && group_tail >= 20 && group_vstart >= 20, $sformatf(
        "group loads committed: %0d masked, %0d with a tail, %0d with vstart",
        group_masked,
        group_tail,
        group_vstart
        ));
  check(whole >= 10 && mask >= 10, $sformatf(
        "whole-register loads %0d and mask loads %0d committed", whole, mask));
  check(strided >= 10 && indexed >= 10 && segment >= 10, $sformatf(
        "element loads committed: %0d strided, %0d indexed, %0d segment", strided, indexed, segment
        ));
  check(group_stores >= 20 && element_stores >= 20, $sformatf(
        "stores committed: %0d group, %0d element", group_stores, element_stores));
  check(traps >= 20 && restarts >= 5, $sformatf(
        "%0d vector traps and %0d restarts committed", traps, restarts));
endfunction

// TEST
task automatic test_vec_vrf_port();
  // verilator no_inline_task
  vport_phase_t phases[6] = '{
      '{"ready in long stretches, answers 0 to 40 cycles late", 40, 200, 0, 40, 70},
      '{"ready in short stretches, answers 3 cycles late", 60, 3, 3, 3, 70},
      '{"answers in the next cycle", 100, 0, 0, 0, 70},
      '{"ready in long stretches, answers 17 cycles late", 50, 80, 17, 17, 70},
      '{"answers at a low rate", 30, 0, -1, -1, 10},
      '{"ready dropped in long stretches, answers in the next cycle", 70, 120, 0, 0, 70}
  };
  map_vec();
  vport_watch = 1;
  if (vrf_pinned)
    $display(
        "vrf port: register file pinned by plusargs: ready %0d%%, stretch %0d, delay %0d to %0d",
        vrf_ready_pct,
        vrf_ready_stretch,
        vrf_rsp_delay_min,
        vrf_rsp_delay_max
    );
  foreach (phases[p]) begin
    int unsigned reads_before = vrf_reads;
    int unsigned traps_before = vec_traps;
    string pinned = "";
    for (int round = 0; round < VPORT_ROUNDS; round++) begin
      int index_eew = urange(0, 3);
      longint unsigned limit = (index_eew == 0) ? 248 : 8192;
      longint unsigned none[$];
      vport_apply(phases[p]);
      randomize_vregs();
      poke_indices(24, 8, index_eew, 8, limit, none);
      gap_max = 0;
      issue_delay_max = 4;
      vop_gap_pct = 5;
      vport_flushing = 1;
      for (int n = 0; n < VPORT_OPS; n++) vport_op(index_eew, limit);
      wait_idle($sformatf("%s, round %0d", phases[p].name, round));
      vport_flushing = 0;
      flush_request  = 0;
    end
    if (vrf_pinned) pinned = " (register file pinned)";
    $display("vrf port: phase %s%s, %0d reads, %0d vector traps", phases[p].name, pinned,
             vrf_reads - reads_before, vec_traps - traps_before);
  end
  vport_watch = 0;

  $display(
      "vrf port: answers 0 cycles late %0d, 1 to 3 %0d, 4 to 20 %0d, more %0d; reads held 30 cycles %0d",
      vport_delays[0], vport_delays[1], vport_delays[2], vport_delays[3], vport_long_holds);
  $display(
      "vrf port: %0d directed flushes, %0d with reads out, %0d with a read held; %0d vector ops killed",
      vport_flush_asked, vport_flush_out, vport_flush_held, vec_kills);
  check(vport_flush_out >= 20, $sformatf("only %0d directed flushes with reads out", vport_flush_out
        ));
  if (!vrf_pinned) begin
    check(vport_flush_held >= 5, $sformatf(
          "only %0d directed flushes with a read held", vport_flush_held));
    foreach (vport_delays[i])
    check(vport_delays[i] >= 50, $sformatf("only %0d answers in delay class %0d", vport_delays[i], i
          ));
    check(vport_long_holds >= 10, $sformatf("only %0d reads refused for 30 cycles", vport_long_holds
          ));
  end
  vport_classes();
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask
