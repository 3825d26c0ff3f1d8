// VECTOR RENAME
// Architectural registers map to contiguous physical groups. A vector load gets a new destination group at
// dispatch, and its old group is freed when it commits or traps, because a trap keeps the new mapping.
class rob_vinfo;
  ref_vop op;
  int new_group = -1;  // loads
  int old_group = -1;  // vd_old of a load, data group of a store
  int regs;
  int prev_map[$];
  int index_group;
  int mask_reg;
  bit issued;
  bit done;
  bit done_fault;
  bit done_trim;
  bit done_poison;
  int done_vl;
  bit keep;  // trapped: its mapping stays
endclass

int vmap[32];  // speculative mapping
int cmap[32];  // committed mapping
bit vbusy[VREGS];
longint unsigned vfree_edge[VREGS];
rob_entry vop_offer;
logic [VLEN-1:0] vec_values[int][$];  // committed destination groups by program_ops position
int vec_done_vls[int];  // vl reported by op_done, by program_ops position
longint unsigned vrename_stalls;
longint unsigned vcompactions;

function automatic bit vec_kind(ref_kind_e kind);
  return kind == K_VLOAD || kind == K_VSTORE;
endfunction

function automatic void vec_reset();
  foreach (vmap[a]) vmap[a] = cmap[a];
  foreach (vbusy[p]) begin
    vbusy[p] = 0;
    vfree_edge[p] = 0;
    if (vreg_live[p]) vreg_closed_edge[p] = cycle;
    vreg_live[p] = 0;
  end
  foreach (cmap[a]) vbusy[cmap[a]] = 1;
  vop_offer = null;
endfunction

// Identity mapping at time 0
initial begin
  foreach (cmap[a]) cmap[a] = a;
  foreach (vreg_closed_edge[p]) vreg_closed_edge[p] = 0;
  vec_reset();
end

function automatic bit vreg_free(int p);
  return !vbusy[p] && vfree_edge[p] <= cycle;
endfunction

// First free run of n registers, aligned runs first
function automatic int find_run(int n);
  int align = 1;
  while (align < n) align *= 2;
  for (int pass = 0; pass < 2; pass++) begin
    for (int start = 0; start + n <= VREGS; start += (pass == 0) ? align : 1) begin
      bit ok = 1;
      for (int k = 0; k < n && ok; k++) ok = vreg_free(start + k);
      if (ok) return start;
    end
  end
  return -1;
endfunction

function automatic bit contiguous(int arch, int n);
  for (int k = 1; k < n; k++) if (vmap[arch+k] != vmap[arch] + k) return 0;
  return 1;
endfunction

// Registers may be moved only with an empty ROB and no killed group in quarantine, so no op in flight and no
// late write touches them.
function automatic bit may_move();
  if (live_count() != 0) return 0;
  foreach (vfree_edge[p]) if (vfree_edge[p] > cycle) return 0;
  return 1;
endfunction

// Moves every architectural register to the physical register of its own number, as register moves would,
// when the free registers are too scattered for a new group.
function automatic void compact();
  logic [VLEN-1:0] values[32];
  foreach (values[a]) values[a] = vregs[vmap[a]];
  foreach (vbusy[p]) vbusy[p] = p < 32;
  foreach (values[a]) begin
    vregs[a] = values[a];
    vmap[a]  = a;
    cmap[a]  = a;
  end
  vcompactions++;
endfunction

// Rename moves a scattered group into a contiguous one, as a register move would.
function automatic bit gather(int arch, int n);
  int run;
  if (contiguous(arch, n)) return 1;
  if (!may_move()) return 0;
  run = find_run(n);
  if (run < 0) begin
    compact();
    return 1;
  end
  for (int k = 0; k < n; k++) begin
    int old = vmap[arch+k];
    vregs[run+k] = vregs[old];
    vbusy[run+k] = 1;
    vbusy[old] = 0;
    vfree_edge[old] = cycle + 1;
    vmap[arch+k] = run + k;
    cmap[arch+k] = run + k;
  end
  return 1;
endfunction

// Renames op for the group being built. Nothing is allocated until the group is taken.
function automatic rob_vinfo vec_prepare(ref_vop op);
  rob_vinfo info = new();
  info.op   = op;
  info.regs = op.group_regs();
  if (op.vd + info.regs > 32 || (op.indexed() && op.vs2 + op.index_regs() > 32)) begin
    fail($sformatf("%s names registers past v31", op.vtext()));
    return null;
  end
  if (!gather(op.vd, info.regs)) return null;
  if (op.indexed() && !gather(op.vs2, op.index_regs())) return null;
  info.old_group = vmap[op.vd];
  info.index_group = op.indexed() ? vmap[op.vs2] : 0;
  info.mask_reg = vmap[0];
  if (!op.is_store()) begin
    info.new_group = find_run(info.regs);
    if (info.new_group < 0 && may_move()) begin
      compact();
      return vec_prepare(op);
    end
    if (info.new_group < 0) return null;
  end
  return info;
endfunction

function automatic lcr_disp_t vec_disp_fields(rob_entry entry, rob_idx_t idx);
  lcr_disp_t disp = '0;
  ref_vop op = entry.vec.op;
  disp.valid = 1;
  disp.rob_idx = idx;
  disp.op = op.is_store() ? OP_VSTORE : OP_VLOAD;
  disp.size = lcr_size_e'(op.indexed() ? op.sew : op.eew);
  disp.vec.mode = op.mode;
  disp.vec.eew = 2'(op.eew);
  disp.vec.sew = 2'(op.sew);
  disp.vec.lmul = 3'(op.lmul);
  disp.vec.nf = 3'(op.nf);
  disp.vec.vm = op.vm;
  disp.vec.ff = op.ff;
  disp.vec.vl = VL_W'(op.vl);
  disp.vec.vstart = VL_W'(op.vstart);
  disp.vec.vd = VREG_W'(op.is_store() ? entry.vec.old_group : entry.vec.new_group);
  disp.vec.vd_old = VREG_W'(entry.vec.old_group);
  disp.vec.vs2 = VREG_W'(entry.vec.index_group);
  disp.vec.vmask = VREG_W'(entry.vec.mask_reg);
  return disp;
endfunction

function automatic void vec_accept(rob_entry entry);
  rob_vinfo info = entry.vec;
  if (info.op.is_store()) return;
  for (int k = 0; k < info.regs; k++) begin
    int p = info.new_group + k;
    check(vreg_free(p), $sformatf("rename gave busy register %0d", p));
    info.prev_map.push_back(vmap[info.op.vd+k]);
    vmap[info.op.vd+k] = p;
    vbusy[p] = 1;
    vreg_live[p] = 1;
    vreg_writes[p] = 0;
  end
endfunction

// Youngest first, so every mapping returns to what the oldest killed op found
function automatic void vec_kill(rob_entry killed[$]);
  for (int i = killed.size() - 1; i >= 0; i--) begin
    rob_vinfo info = killed[i].vec;
    if (info != null && !info.keep) vec_kills++;
    if (info == null || info.op.is_store() || info.keep) continue;
    for (int k = 0; k < info.regs; k++) begin
      int p = info.new_group + k;
      vmap[info.op.vd+k] = info.prev_map[k];
      vbusy[p] = 0;
      vreg_live[p] = 0;
      vreg_closed_edge[p] = cycle;
      // Quarantine, so a late write of the killed op cannot land on a new owner
      vfree_edge[p] = cycle + 4;
    end
  end
  if (vop_offer != null && vop_offer.killed) vop_offer = null;
endfunction

// The old group goes back to the free list and the new one becomes architectural.
function automatic void vec_retire_mapping(rob_vinfo info);
  if (info.op.is_store()) return;
  for (int k = 0; k < info.regs; k++) begin
    int old = info.prev_map[k];
    int p = info.new_group + k;
    cmap[info.op.vd+k] = p;
    vbusy[old] = 0;
    vfree_edge[old] = cycle + 1;
    vreg_live[p] = 0;
    vreg_closed_edge[p] = cycle - 2;
  end
endfunction

// The ROB may take a head fault any number of cycles after it is reported.
int trap_wait = -1;

function automatic bit trap_wait_done();
  if (trap_delay_max == 0) return 1;
  if (trap_wait < 0) trap_wait = urange(0, trap_delay_max);
  if (trap_wait > 0) begin
    trap_wait--;
    return 0;
  end
  trap_wait = -1;
  return 1;
endfunction

// ISSUE
// Sources written by older vector loads need no wait, because the LSU runs vector ops in order. Sources
// written outside the LSU are written only with the ROB empty.
function automatic rob_entry vec_pick();
  rob_entry candidates[$];
  for (rob_idx_t i = head; i != tail; i++) begin
    rob_entry entry = rob[i];
    if (entry == null || entry.killed || entry.vec == null || entry.vec.issued) continue;
    if (entry.ready_edge > cycle) continue;
    candidates.push_back(entry);
    if (candidates.size() >= 4) break;
  end
  if (candidates.size() == 0) return null;
  return candidates[$urandom%candidates.size()];
endfunction

function automatic lcr_vop_issue_t vec_issue_fields(rob_entry entry);
  lcr_vop_issue_t issue = '0;
  issue.is_store = entry.vec.op.is_store();
  if (entry.vec.op.is_store()) issue.sq_idx = entry.sq_idx;
  else issue.lq_idx = entry.lq_idx;
  issue.base   = entry.vec.op.base;
  issue.stride = entry.vec.op.stride;
  issue.poison = entry.poison_base;
  return issue;
endfunction

// ORDERING REPORTS
// Element address from the op's own physical sources, which no younger op can overwrite while it lives
function automatic longint unsigned vec_element_va(rob_vinfo info, int i, int f);
  ref_vop op = info.op;
  int w = op.data_bytes();
  case (op.mode)
    VMODE_STRIDED: return op.base + longint'(i) * op.stride + f * w;
    VMODE_IDX_UNORD, VMODE_IDX_ORD: begin
      int ib = op.index_bytes();
      int first = i * ib;
      longint unsigned index = 0;
      for (int b = 0; b < ib; b++)
      index[8*b+:8] = vreg_byte(info.index_group + (first + b) / VLENB, (first + b) % VLENB);
      return op.base + index + f * w;
    end
    default: return op.base + (longint'(i) * op.fields() + f) * w;
  endcase
endfunction

// Whether an active element of a vector op lies in a line of a load. Lines are compared by their place in the
// page, which holds under any remapping, so the test can only accept too much.
function automatic bit vec_meets_load(rob_vinfo info, ref_op load);
  ref_vop op = info.op;
  longint unsigned low = load.va() >> 6 & 63;
  longint unsigned high = (load.va() + load.bytes() - 1) >> 6 & 63;
  for (int i = op.vstart; i < op.evl(); i++) begin
    if (op.masked() && !vregs[info.mask_reg][i]) continue;
    for (int f = 0; f < op.fields(); f++) begin
      longint unsigned line = vec_element_va(info, i, f) >> 6 & 63;
      if (line == low || line == high) return 1;
    end
  end
  return 0;
endfunction

// DONE
function automatic void vec_done(rob_entry entry, lcr_op_done_t done);
  rob_vinfo info = entry.vec;
  if (info == null || done.kind != DONE_VECTOR) begin
    fail($sformatf("op done of kind %0d for %s", done.kind, entry.op.text()));
    return;
  end
  check(info.issued, $sformatf("%s done before its operands issued", info.op.vtext()));
  check(!info.done, $sformatf("second done for %s", info.op.vtext()));
  if (entry.poison_base) begin
    check(done.poison && !done.fault, $sformatf(
          "%s with a poisoned base done with poison %b fault %b, expected 1 0",
          info.op.vtext(),
          done.poison,
          done.fault
          ));
    vec_poisoned++;
  end else if (!done.fault && !done.vl_trim)
    check(int'(done.vl) == info.op.vl, $sformatf(
          "%s done with vl %0d, expected the descriptor's", info.op.vtext(), done.vl));
  if (done.fault) check(done.poison, $sformatf("%s faulted without poison", info.op.vtext()));
  info.done = 1;
  info.done_fault = done.fault;
  info.done_trim = done.vl_trim;
  info.done_vl = int'(done.vl);
  info.done_poison = done.poison;
  entry.op_done = 1;
  entry.op_fault = done.fault;
endfunction

// CHECKS
function automatic void vec_check_report(rob_entry entry);
  if (entry.vec == null) return;
  check(entry.vec.done && entry.vec.done_fault, $sformatf(
        "head fault report for %s before a faulting op done", entry.vec.op.vtext()));
endfunction

function automatic void compare_group(ref_vop op, int group, ref_vresult expected, string what);
  int shown = 0;
  int wrong = 0;
  for (int r = 0; r < expected.dest.size() / VLENB; r++)
  check(vreg_writes[group+r] == 1, $sformatf(
        "%s %s: v%0d written %0d times, expected once",
        op.vtext(),
        what,
        group + r,
        vreg_writes[group+r]
        ));
  for (int k = 0; k < expected.dest.size(); k++) begin
    byte unsigned seen = vreg_byte(group + k / VLENB, k % VLENB);
    if (seen != expected.dest[k]) begin
      wrong++;
      if (shown < 4)
        fail_quiet($sformatf(
                   "%s %s: v%0d byte %0d holds %h, expected %h (%s)",
                   op.vtext(),
                   what,
                   group + k / VLENB,
                   k % VLENB,
                   seen,
                   expected.dest[k],
                   expected.loaded[k] ? "loaded" : "from vd_old"
                   ));
      shown++;
    end
  end
  checks++;
  if (wrong > 4) fail_quiet($sformatf("%s %s: %0d bytes wrong in all", op.vtext(), what, wrong));
endfunction

// Loaded bytes that other harts write are checked against their write order, access by access in
// program order, and the model takes the bytes seen.
function automatic void observe_shared(ref_vop op, int group, ref_vresult expected, string what);
  string why;
  foreach (expected.shared_offset[n]) begin
    int k = expected.shared_offset[n];
    byte unsigned seen = vreg_byte(group + k / VLENB, k % VLENB);
    order_check(model.check_shared(expected.shared_pa[n], seen, why), $sformatf(
                "%s %s: v%0d byte %0d: %s", op.vtext(), what, group + k / VLENB, k % VLENB, why));
    expected.dest[k] = seen;
  end
endfunction

function automatic void vec_commit(rob_entry entry);
  rob_vinfo info = entry.vec;
  ref_vop op = info.op;
  ref_vresult expected = vmodel.execute(op);
  if (expected.fault) begin
    fail($sformatf(
         "%s committed, expected trap cause %0d tval %h vstart %0d",
         op.vtext(),
         expected.cause,
         expected.tval,
         expected.vstart
         ));
  end else begin
    check(!info.done_poison, $sformatf("%s committed with poison", op.vtext()));
    if (expected.trimmed)
      check(info.done_trim && info.done_vl == expected.vl, $sformatf(
            "%s done with vl_trim %b vl %0d, expected vl trimmed to %0d",
            op.vtext(),
            info.done_trim,
            info.done_vl,
            expected.vl
            ));
    else
      check(!info.done_trim, $sformatf(
            "%s done with vl trimmed to %0d, expected no trim", op.vtext(), info.done_vl));
    if (!op.is_store()) begin
      observe_shared(op, info.new_group, expected, "committed");
      compare_group(op, info.new_group, expected, "committed");
    end
    if (op.have_unfaulted && !op.is_store()) begin
      ref_vresult unfaulted = new();
      unfaulted.dest   = op.unfaulted_dest;
      unfaulted.loaded = new[op.unfaulted_dest.size()];
      // Shared bytes may have changed since the trap, and their order is checked above.
      foreach (op.unfaulted_shared[n]) begin
        int k = op.unfaulted_shared[n];
        unfaulted.dest[k] = vreg_byte(info.new_group + k / VLENB, k % VLENB);
      end
      compare_group(op, info.new_group, unfaulted, "restart against the unfaulted run");
    end
    vmodel.apply(op, expected);
    if (op.is_store()) begin
      // A vector store writes the CSB before it commits, so its lines count from its issue.
      foreach (expected.store_pa[k]) pending_lines[expected.store_pa[k]>>6] = entry.issue_edge;
      if (op.have_unfaulted)
        foreach (op.unfaulted_mem[pa])
        check(ref_memory.read(pa) == op.unfaulted_mem[pa], $sformatf(
              "%s: after the restart byte %h holds %h, the unfaulted run writes %h",
              op.vtext(),
              pa,
              ref_memory.read(
                  pa
              ),
              op.unfaulted_mem[pa]
              ));
    end
    op.done_vl = expected.trimmed ? expected.vl : op.vl;
  end
  op.committed = 1;
  vec_done_vls[op.seq] = info.done_trim ? info.done_vl : op.vl;
  if (!op.is_store()) begin
    vec_values[op.seq] = {};
    for (int r = 0; r < info.regs; r++) vec_values[op.seq].push_back(vregs[info.new_group+r]);
  end
  if (op.is_store()) vec_stores_committed++;
  else begin
    vec_loads_committed++;
    vec_load_bytes += expected.elements * op.fields() * op.data_bytes();
    if (op.vl > op.vstart) vec_span_bytes += (op.vl - op.vstart) * op.fields() * op.data_bytes();
    vec_group_bytes += op.group_regs() * VLENB;
  end
  if (expected.trimmed) vec_trims++;
  vec_retire_mapping(info);
endfunction

// Trap at the head: check the report, take the partial result, keep the new mapping and run the handler.
function automatic void vec_trap(rob_entry entry);
  rob_vinfo info = entry.vec;
  ref_vop op = info.op;
  ref_vresult expected = vmodel.execute(op);
  ref_vmodel prior = vmodel.clone();
  vec_traps++;
  if (!expected.fault) begin
    fail($sformatf(
         "%s trapped with cause %0d tval %h vstart %0d, expected no trap",
         op.vtext(),
         head_fault_i.cause,
         head_fault_i.tval,
         head_fault_i.vstart
         ));
  end else begin
    check(
        head_fault_i.cause == expected.cause && head_fault_i.tval == expected.tval &&
                int'(head_fault_i.vstart) == expected.vstart,
        $sformatf(
        "%s trapped with cause %0d tval %h vstart %0d, expected %0d %h %0d",
        op.vtext(),
        head_fault_i.cause,
        head_fault_i.tval,
        head_fault_i.vstart,
        expected.cause,
        expected.tval,
        expected.vstart
        ));
    if (!op.is_store()) begin
      observe_shared(op, info.new_group, expected, "at its trap");
      compare_group(op, info.new_group, expected, "at its trap");
    end
    vmodel.apply(op, expected);
    if (op.is_store())
      foreach (expected.store_pa[k]) pending_lines[expected.store_pa[k]>>6] = entry.issue_edge;
  end
  op.trapped = 1;
  op.trap_vstart = int'(head_fault_i.vstart);

  // Handler: map the pages, then record what an unfaulted run would have left
  foreach (op.fix_va[k]) pages.map(op.fix_va[k], 0, op.fix_pa[k], 8'hc7);
  if (op.restart != null) begin
    ref_vresult unfaulted = prior.execute(op);
    op.restart.have_unfaulted   = 1;
    op.restart.unfaulted_dest   = unfaulted.dest;
    op.restart.unfaulted_shared = unfaulted.shared_offset;
    foreach (unfaulted.store_pa[k])
    op.restart.unfaulted_mem[unfaulted.store_pa[k]] = unfaulted.store_data[k];
    check(!unfaulted.fault, $sformatf("%s still faults after its handler", op.vtext()));
  end

  info.keep = 1;
  vec_retire_mapping(info);
endfunction
