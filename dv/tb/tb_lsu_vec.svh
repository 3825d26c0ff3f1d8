// VECTOR TESTS
// Vector data lives in its own 128 KiB region. Fault cases use page pairs: the first page is mapped and the
// second is not until the trap handler maps it.
localparam longint unsigned VEC_VA = 64'h4400_0000;
localparam longint unsigned VEC_PA = 64'h8090_0000;
localparam int VEC_PAGES = 32;
localparam longint unsigned PAIR_VA = 64'h4480_0000;
localparam longint unsigned PAIR_PA = 64'h8200_0000;
localparam int PAIRS = 128;

int unsigned next_pair;

// SETUP
function automatic void map_vec();
  map_sv39();
  for (int i = 0; i < VEC_PAGES; i++) pages.map(VEC_VA + i * 4096, 0, VEC_PA + i * 4096, RWAD);
  for (int k = 0; k < PAIRS; k++) pages.map(PAIR_VA + k * 8192, 0, PAIR_PA + k * 8192, RWAD);
  vmodel = new(model);
  foreach (vmodel.vregs[a])
  for (int b = 0; b < VLENB; b++) vmodel.vregs[a][b] = vreg_byte(u_rob.cmap[a], b);
endfunction

// The next unused page pair: VA of the unmapped page
function automatic longint unsigned fault_page();
  longint unsigned va = PAIR_VA + next_pair * 8192 + 4096;
  check(next_pair < PAIRS, "out of fault page pairs");
  next_pair++;
  return va;
endfunction

function automatic void add_fix(ref_vop op, longint unsigned page_va);
  op.fix_va.push_back(page_va);
  op.fix_pa.push_back(PAIR_PA + (page_va - PAIR_VA));
endfunction

// Writes an architectural register while the ROB is empty, as a vector ALU op would.
task automatic vpoke(int arch, logic [VLEN-1:0] value);
  wait_idle("writing a vector register");
  check(u_rob.vmap[arch] == u_rob.cmap[arch], "rename map differs from the committed map at idle");
  vregs[u_rob.cmap[arch]] = value;
  for (int b = 0; b < VLENB; b++) vmodel.vregs[arch][b] = value[8*b+:8];
endtask

function automatic logic [VLEN-1:0] random_vreg();
  return {8{32'($urandom)}};
endfunction

// PROGRAM BUILDING
function automatic int log2_of(int code);
  return (code >= 4) ? code - 8 : code;
endfunction

function automatic int code_of(int log2);
  return (log2 < 0) ? log2 + 8 : log2;
endfunction

// Unit-stride and strided ops name their data EMUL here. A random SEW is picked and LMUL follows, keeping
// LMUL within 1/8 to 8 and at least SEW/64.
function automatic void set_vtype(ref_vop op, int emul);
  int sews[$];
  for (int sew = 0; sew < 4; sew++) begin
    int lmul_log2 = log2_of(emul) - op.eew + sew;
    if (lmul_log2 <= 3 && lmul_log2 >= -3 && lmul_log2 >= sew - 3) sews.push_back(sew);
  end
  if (sews.size() == 0) begin
    fail($sformatf("no vtype gives EMUL code %0d at EEW %0d", emul, 8 << op.eew));
    return;
  end
  op.sew  = sews[$urandom%sews.size()];
  op.lmul = code_of(log2_of(emul) - op.eew + op.sew);
endfunction

// For unit-stride and strided modes lmul is the data EMUL code, for indexed modes it is LMUL with sew.
function automatic ref_vop vop(bit is_store, lcr_vmode_e mode, int eew, int lmul, int vl,
                               longint unsigned base, int vd, int nf = 0, bit vm = 1,
                               int vstart = 0, longint unsigned stride = 0, int sew = 0,
                               int vs2 = 0, bit ff = 0, int delay = -1, int gap = -1);
  ref_vop op = new();
  op.kind = is_store ? K_VSTORE : K_VLOAD;
  op.mode = mode;
  op.eew = eew;
  op.sew = sew;
  op.lmul = lmul;
  op.nf = nf;
  op.vm = vm;
  op.ff = ff;
  op.vl = vl;
  op.vstart = vstart;
  op.vd = vd;
  op.vs2 = vs2;
  op.stride = stride;
  op.base = base;
  case (mode)
    VMODE_UNIT, VMODE_STRIDED: set_vtype(op, lmul);
    VMODE_MASK: begin
      op.sew  = 0;
      op.lmul = 3;
    end
    VMODE_WHOLE: begin
      op.sew  = eew;
      op.lmul = 0;
    end
    default: ;
  endcase
  op.issue_delay = delay;
  void'(push(op, gap));
  return op;
endfunction

// Legal EMUL codes for a width: at least one element in a register group
function automatic int random_lmul(int eew);
  int codes[$];
  int all  [7] = '{5, 6, 7, 0, 1, 2, 3};
  foreach (all[i]) begin
    int log2 = (all[i] >= 4) ? all[i] - 8 : all[i];
    if (log2 < eew - 3) continue;  // EMUL at least EEW / ELEN
    codes.push_back(all[i]);
  end
  return codes[$urandom%codes.size()];
endfunction

function automatic int regs_of(int lmul);
  return (lmul >= 4 || lmul == 0) ? 1 : 1 << lmul;
endfunction

function automatic int vlmax_of(int eew, int lmul);
  int log2 = (lmul >= 4) ? lmul - 8 : lmul;
  return (log2 >= 0) ? (VLENB << log2) >> eew : (VLENB >> -log2) >> eew;
endfunction

// A register group base aligned to its EMUL, inside [low, high)
function automatic int pick_group(int field_regs, int total, int low, int high);
  int choices[$];
  for (int r = low; r + total <= high; r += field_regs) choices.push_back(r);
  if (choices.size() == 0) return low;
  return choices[$urandom%choices.size()];
endfunction

// Element-aligned address with room for span bytes inside the vector region
function automatic longint unsigned vec_addr(int align, int span);
  longint unsigned room = VEC_PAGES * 4096 - span;
  return VEC_VA + (longint'(urange(0, room / align)) * align);
endfunction

// Index values of width 8 << eew, each a multiple of align and at most limit
function automatic logic [VLEN-1:0] index_reg(int eew, int align, longint unsigned limit, int first,
                                              ref longint unsigned values[$]);
  logic [VLEN-1:0] value = '0;
  int w = 1 << eew;
  for (int i = 0; i < VLENB / w; i++) begin
    longint unsigned index = values.size() > first + i ? values[first+i] : longint'(urange(
        0, limit / align
    )) * align;
    for (int b = 0; b < w; b++) value[8*(i*w+b)+:8] = index[8*b+:8];
  end
  return value;
endfunction

// Writes an index group of regs registers from values, padding with random in-range values.
task automatic poke_indices(int vs2, int regs, int eew, int align, longint unsigned limit,
                            longint unsigned values[$]);
  int per_reg = VLENB >> eew;
  for (int r = 0; r < regs; r++) vpoke(vs2 + r, index_reg(eew, align, limit, r * per_reg, values));
endtask

// Index EMUL = index EEW / SEW * LMUL within 1/8 to 8, with at least one index in a register
function automatic bit index_legal(int lmul, int eew, int sew);
  int log2 = ((lmul >= 4) ? lmul - 8 : lmul) + eew - sew;
  return log2 <= 3 && log2 >= eew - 3;
endfunction

// RANDOM VECTOR OPS
// A random op of the given mode inside the vector region. Indexed ops use the index group at vs2, whose
// values the caller has written below index_limit.
function automatic ref_vop random_vop(lcr_vmode_e mode, bit is_store, int index_vs2 = 24,
                                      int index_eew = 0, longint unsigned index_limit = 255,
                                      bit segment = 0);
  int eew = urange(0, 3);
  int sew = urange(0, 3);
  int lmul;
  int nf = 0;
  int w;
  int regs;
  int max;
  int vl;
  int vd;
  int span;
  longint unsigned stride = 0;
  longint unsigned base;
  bit vm = chance(60);
  case (mode)
    VMODE_WHOLE: begin
      nf   = (1 << urange(0, 3)) - 1;
      lmul = 0;
      if (is_store) eew = 0;
      vm = 1;
      vd = pick_group(nf + 1, nf + 1, 8, index_vs2);
      w = 1 << eew;
      base = vec_addr(w, (nf + 1) * VLENB);
      return vop(
          is_store,
          mode,
          eew,
          0,
          0,
          base,
          vd,
          nf,
          1,
          chance(
              20
          ) ? urange(
              0, (nf + 1) * VLENB / w - 1) : 0
      );
    end
    VMODE_MASK: begin
      vl   = urange(1, VLEN);
      base = vec_addr(1, VLENB);
      vd   = urange(8, index_vs2 - 1);
      return vop(
          is_store, mode, 0, 0, vl, base, vd, 0, 1, chance(20) ? urange(0, (vl + 7) / 8 - 1) : 0
      );
    end
    default: ;
  endcase

  if (mode == VMODE_IDX_ORD || mode == VMODE_IDX_UNORD) begin
    // Index EMUL = index EEW / SEW * LMUL must stay within 1/8 to 8.
    eew = index_eew;
    // A segment op needs at least two fields of at most eight registers in all.
    do begin
      sew  = urange(0, 3);
      lmul = random_lmul(sew);
    end while (!index_legal(
        lmul, eew, sew
    ) || (segment && regs_of(
        lmul
    ) > 4));
    w = 1 << sew;
  end else begin
    do lmul = random_lmul(eew); while (segment && regs_of(lmul) > 4);
    w = 1 << eew;
  end
  regs = regs_of(lmul);
  if (segment) nf = urange(1, 8 / regs - 1);
  if (segment && nf > 7) nf = 7;
  max = vlmax_of((mode == VMODE_IDX_ORD || mode == VMODE_IDX_UNORD) ? sew : eew, lmul);
  vl  = chance(40) ? max : urange(1, max);
  vd  = pick_group(regs, regs * (nf + 1), 8, index_vs2);
  case (mode)
    VMODE_STRIDED: begin
      case (urange(
          0, 3
      ))
        0: stride = 0;
        1: stride = -longint'(w * (nf + 1) * urange(1, 8));
        default: stride = w * (nf + 1) * urange(1, 16);
      endcase
      if (chance(20)) stride = w * urange(0, 3);  // segments may overlap
      span = (longint'(stride) < 0 ? -longint'(stride) : stride) * vl + w * (nf + 1);
      base = vec_addr(w, span);
      if (longint'(stride) < 0) base += -longint'(stride) * (vl - 1);
    end
    VMODE_IDX_ORD, VMODE_IDX_UNORD: begin
      base = vec_addr(w, index_limit + w * (nf + 1));
    end
    default: base = vec_addr(w, vl * w * (nf + 1));
  endcase
  return vop(
      is_store,
      mode,
      eew,
      lmul,
      vl,
      base,
      vd,
      nf,
      vm,
      chance(
          25
      ) ? urange(
          0, vl - 1
      ) : 0,
      stride,
      sew,
      index_vs2
  );
endfunction

// Random mask in v0 and random register contents elsewhere
task automatic randomize_vregs();
  for (int a = 0; a < 32; a++) vpoke(a, random_vreg());
endtask

// Every op of the program must have ended as expected by now.
function automatic void check_vec_ops_ended();
  int open = 0;
  foreach (program_ops[i]) begin
    ref_vop op;
    if (!$cast(op, program_ops[i])) continue;
    if (!op.committed && !op.trapped) open++;
  end
  check(open == 0, $sformatf("%0d vector ops neither committed nor trapped", open));
endfunction

function automatic void vec_report();
  $display(
      "vector: %0d loads, %0d stores, %0d traps, %0d trims, %0d killed, %0d poisoned, %0d reads, %0d writes",
      vec_loads_committed, vec_stores_committed, vec_traps, vec_trims, vec_kills, vec_poisoned,
      vrf_reads, vrf_writes);
  check(vec_loads_committed + vec_stores_committed > 0, "no vector op committed");
endfunction

// CLASS TESTS
task automatic vec_class_rounds(lcr_vmode_e mode, int rounds, bit segment = 0);
  for (int round = 0; round < rounds; round++) begin
    int index_eew = urange(0, 3);
    longint unsigned limit = (index_eew == 0) ? 248 : 8192;
    randomize_vregs();
    if (mode == VMODE_IDX_ORD || mode == VMODE_IDX_UNORD) begin
      longint unsigned none[$];
      poke_indices(24, 8, index_eew, 8, limit, none);
    end
    for (int n = 0; n < 12; n++) begin
      void'(random_vop(mode, chance(40), 24, index_eew, limit, segment));
      if (chance(30)) void'(load(lines[urange(0, lines.size()-1)] + 8 * urange(0, 7), 8));
    end
    wait_idle($sformatf("vector round %0d", round));
  end
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// Unit-stride loads and stores for every EEW and EMUL, masked and unmasked, with vstart.
task automatic test_vec_unit();
  // verilator no_inline_task
  map_vec();
  // Directed: each EEW at each legal EMUL, vl = VLMAX, misaligned to the group
  randomize_vregs();
  for (int eew = 0; eew < 4; eew++)
    for (int code = 0; code < 8; code++) begin
      int log2 = (code >= 4) ? code - 8 : code;
      if (code == 4 || log2 < eew - 3) continue;
      void'(vop(
          0,
          VMODE_UNIT,
          eew,
          code,
          vlmax_of(
              eew, code
          ),
          VEC_VA + 4096 + 8 * eew + (1 << eew) * urange(
              0, 7
          ),
          pick_group(
              regs_of(code), regs_of(code), 8, 32)
      ));
      void'(vop(
          1,
          VMODE_UNIT,
          eew,
          code,
          vlmax_of(
              eew, code
          ),
          VEC_VA + 8192 + 512 * eew + (1 << eew) * urange(
              0, 7
          ),
          pick_group(
              regs_of(code), regs_of(code), 8, 32)
      ));
    end
  wait_idle("directed unit-stride");
  vec_class_rounds(VMODE_UNIT, 8);
endtask

// Strided, stride 0 and negative strides included
task automatic test_vec_strided();
  // verilator no_inline_task
  map_vec();
  randomize_vregs();
  void'(vop(0, VMODE_STRIDED, 3, 0, 4, VEC_VA + 'h800, 8, 0, 1, 0, 0));
  void'(vop(0, VMODE_STRIDED, 2, 0, 8, VEC_VA + 'h2000, 9, 0, 1, 0, -64'sd12));
  void'(vop(1, VMODE_STRIDED, 0, 0, 32, VEC_VA + 'h3000, 10, 0, 1, 0, 2048));
  void'(vop(1, VMODE_STRIDED, 1, 1, 32, VEC_VA + 'h5000, 12, 0, 0, 3, -64'sd66));
  wait_idle("directed strided");
  vec_class_rounds(VMODE_STRIDED, 8);
endtask

// Indexed ordered and unordered with index EEW 8 to 64
task automatic test_vec_indexed();
  // verilator no_inline_task
  map_vec();
  for (int round = 0; round < 4; round++) begin
    vec_class_rounds(VMODE_IDX_ORD, 1);
    vec_class_rounds(VMODE_IDX_UNORD, 1);
  end
endtask

// Segment forms of unit-stride, strided and indexed, nf 2 to 8
task automatic test_vec_segment();
  // verilator no_inline_task
  map_vec();
  vec_class_rounds(VMODE_UNIT, 4, 1);
  vec_class_rounds(VMODE_STRIDED, 4, 1);
  vec_class_rounds(VMODE_IDX_ORD, 2, 1);
  vec_class_rounds(VMODE_IDX_UNORD, 2, 1);
endtask

// Whole-register loads and stores of 1, 2, 4 and 8 registers, and mask loads and stores
task automatic test_vec_whole_mask();
  // verilator no_inline_task
  map_vec();
  vec_class_rounds(VMODE_WHOLE, 4);
  vec_class_rounds(VMODE_MASK, 4);
endtask

// FAULT CASES
// An op of the mode whose element `target` is the first in the unmapped page of a fresh pair
function automatic ref_vop faulting_vop(lcr_vmode_e mode, bit is_store, int target, bit segment,
                                        bit vm, ref longint unsigned indices[$],
                                        output longint unsigned page, output int element);
  int eew = urange(0, 3);
  int nf = segment ? urange(1, 3) : 0;
  int lmul = 0;  // one register a field
  int w = 1 << eew;
  int vl;
  int evl;
  longint unsigned base;
  longint unsigned stride = 0;
  ref_vop op;
  page = fault_page();
  case (mode)
    VMODE_WHOLE: begin
      nf = (1 << urange(0, 3)) - 1;
      if (is_store) eew = 0;
      w   = 1 << eew;
      evl = (nf + 1) * VLENB / w;
      if (target > evl - 1) target = evl - 1;
      op = vop(is_store, mode, eew, 0, 0, page - target * w, 8, nf, 1, 0, 0, 0, 0, 0, 1);
      element = target;
    end
    VMODE_MASK: begin
      vl = 8 * (target + 1) + urange(0, 7);
      if (vl > VLEN) vl = VLEN;
      op = vop(is_store, mode, 0, 0, vl, page - target, 9, 0, 1, 0, 0, 0, 0, 0, 1);
      element = target;
    end
    VMODE_STRIDED: begin
      vl = target + 1 + urange(0, 4);
      if (vl > VLENB / w) vl = VLENB / w;
      if (target > vl - 1) target = vl - 1;
      stride = w * (nf + 1) * urange(1, 4);
      op = vop(is_store, mode, eew, lmul, vl, page - target * stride, 8, nf, vm, 0, stride, 0, 0, 0,
               1);
      element = target;
    end
    VMODE_IDX_ORD, VMODE_IDX_UNORD: begin
      int index_eew = urange(1, 3);  // offsets up to 4 KiB
      int sew = eew;
      vl = target + 1 + urange(0, 4);
      if (vl > VLENB / w) vl = VLENB / w;
      if (target > vl - 1) target = vl - 1;
      // Index EMUL stays at or below 8 registers because LMUL is 1.
      indices.delete();
      for (int i = 0; i < VLENB; i++) begin
        if (i < target) indices.push_back(w * urange(0, (2048 - w * (nf + 1)) / w));
        else if (i == target) indices.push_back(2048 + w * urange(0, 8));
        else indices.push_back(w * urange(0, (4096 - w * (nf + 1)) / w));
      end
      op = vop(is_store, mode, index_eew, lmul, vl, page - 2048, 8, nf, vm, 0, 0, sew, 24, 0, 1);
      element = target;
    end
    default: begin
      vl = target + 1 + urange(0, 4);
      if (vl > VLENB / w) vl = VLENB / w;
      if (target > vl - 1) target = vl - 1;
      op = vop(
          is_store,
          VMODE_UNIT,
          eew,
          lmul,
          vl,
          page - target * w * (nf + 1),
          8,
          nf,
          vm,
          0,
          0,
          0,
          0,
          0,
          1
      );
      element = target;
    end
  endcase
  return op;
endfunction

// Fault at element target, then the handler maps the page, SFENCE.VMA, and the op restarts from vstart.
task automatic fault_and_restart(lcr_vmode_e mode, bit is_store, int target, bit segment);
  longint unsigned indices[$];
  longint unsigned page;
  ref_vop op;
  ref_vop again;
  int element;
  bit vm = chance(50);
  logic [VLEN-1:0] mask = random_vreg();
  randomize_vregs();
  // The op is taken back out of the program until its mask and indices are written, and the faulting element
  // must be active.
  op = faulting_vop(mode, is_store, target, segment, vm, indices, page, element);
  void'(program_ops.pop_back());
  mask[element] = 1;
  vpoke(0, mask);
  if (op.indexed()) poke_indices(24, op.index_regs(), op.eew, 1, 0, indices);
  void'(push(op));
  add_fix(op, page);
  void'(sfence_vma(1, 1, 0, 0));
  again = op.vcopy();
  again.vstart = element;
  again.gap = 0;
  void'(push(again));
  op.restart = again;
  wait_idle($sformatf("fault at element %0d and restart", target));
  check(op.trapped && op.trap_vstart == again.vstart, $sformatf(
        "%s: expected a trap at element %0d, trapped %b at %0d",
        op.vtext(),
        again.vstart,
        op.trapped,
        op.trap_vstart
        ));
  check(again.committed, $sformatf("%s: the restart did not commit", again.vtext()));
endtask

task automatic test_vec_faults();
  // verilator no_inline_task
  lcr_vmode_e modes[6] = '{
      VMODE_UNIT,
      VMODE_STRIDED,
      VMODE_IDX_ORD,
      VMODE_IDX_UNORD,
      VMODE_WHOLE,
      VMODE_MASK
  };
  map_vec();
  foreach (modes[m])
    for (int is_store = 0; is_store < 2; is_store++)
      for (int segment = 0; segment < 2; segment++) begin
        if (segment && (modes[m] == VMODE_WHOLE || modes[m] == VMODE_MASK)) continue;
        // Element 0, a middle element and the last element
        fault_and_restart(modes[m], is_store, 0, segment);
        fault_and_restart(modes[m], is_store, urange(2, 5), segment);
        fault_and_restart(modes[m], is_store, 31, segment);
      end

  // Misaligned elements and the I/O region trap at the first active element, with no restart.
  for (int is_store = 0; is_store < 2; is_store++) begin
    ref_vop op;
    randomize_vregs();
    op = vop(is_store, VMODE_UNIT, 2, 0, 8, vec_addr(4, 64) + 2, 8, 0, 1, 3);
    op = vop(is_store, VMODE_STRIDED, 3, 0, 4, IO_VA + 64, 9, 0, 1, 1, 8);
    op = vop(is_store, VMODE_STRIDED, 1, 0, 16, VEC_VA + 'h400, 10, 0, 1, 0, 3);
    wait_idle("misaligned and I/O vector accesses");
  end

  // Vector ops whose base comes from a faulting load. A load must be done with poison and write its group
  // from vd_old, and a store must write nothing, before the older load's trap flushes them.
  trap_delay_max = 60;
  for (int k = 0; k < 6; k++) begin
    ref_vop op;
    randomize_vregs();
    void'(load(fault_page() + 8, 8, 0, 1, 0));
    op = vop(k % 3 == 2, VMODE_UNIT, urange(0, 3), 0, 4, vec_addr(8, 64), 8, 0, 1, 0, 0, 0, 0, 0, 1,
             0);
    op.base_poison = 1;
    wait_idle("vector op with a poisoned base");
  end
  trap_delay_max = 0;
  check(vec_poisoned > 0, "no vector op with a poisoned base was done before its flush");
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// FAULT-ONLY-FIRST
task automatic test_vec_ff();
  // verilator no_inline_task
  map_vec();
  for (int round = 0; round < 6; round++) begin
    int eew = urange(0, 3);
    int w = 1 << eew;
    int vl = VLENB / w;
    longint unsigned page = fault_page();
    ref_vop op;
    randomize_vregs();
    // No fault, then faults at element 0 (trap), at a middle element and at the last (trim)
    void'(vop(0, VMODE_UNIT, eew, 0, vl, vec_addr(w, VLENB), 8, 0, chance(50), 0, 0, 0, 0, 1));
    op = vop(0, VMODE_UNIT, eew, 0, vl, page, 9, 0, 1, 0, 0, 0, 0, 1);
    void'(vop(0, VMODE_UNIT, eew, 0, vl, page - w * urange(1, vl - 2), 10, 0, 1, 0, 0, 0, 0, 1));
    void'(vop(0, VMODE_UNIT, eew, 0, vl, page - w * (vl - 1), 11, 0, chance(50), 0, 0, 0, 0, 1));
    wait_idle("fault-only-first");
    check(op.trapped && op.trap_vstart == 0, $sformatf("%s did not trap at element 0", op.vtext()));
    // Element 0 masked off, so the fault at element 1 trims
    begin
      logic [VLEN-1:0] mask = random_vreg();
      mask[0] = 0;
      mask[1] = 1;
      vpoke(0, mask);
    end
    void'(vop(0, VMODE_UNIT, eew, 0, vl, page - w, 12, 0, 0, 0, 0, 0, 0, 1));
    wait_idle("fault-only-first, masked element 0");
  end
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// CORNER CASES
task automatic test_vec_corner();
  // verilator no_inline_task
  int forwards_before_trap = 0;
  map_vec();
  // The ROB waits up to 60 cycles before it takes a head fault, so a load held behind the faulted vector op
  // can write back in between.
  trap_delay_max = 60;
  for (int round = 0; round < 4; round++) begin
    int eew = urange(0, 3);
    int w = 1 << eew;
    int vl = VLENB / w;
    int masked_off = urange(
        1, (vl - 2 < 3) ? vl - 2 : 3
    );  // elements in the faulting page, masked off
    longint unsigned page = fault_page();
    logic [VLEN-1:0] mask = random_vreg();
    ref_vop op;
    ref_vop fwd_load;
    ref_vop ff_op;
    bit saw_forward = 0;
    randomize_vregs();
    for (int i = vl - masked_off; i < vl; i++) mask[i] = 0;
    vpoke(0, mask);

    // A nonzero vstart and a masked-off faulting element: completes with no trap
    op = vop(
        0,
        VMODE_UNIT,
        eew,
        0,
        vl,
        page - w * (vl - masked_off),
        8,
        0,
        0,
        urange(
            1, vl - masked_off - 1)
    );
    wait_idle("masked-off faulting element");
    check(op.committed && !op.trapped, $sformatf("%s did not complete without a trap", op.vtext()));

    // Fault-only-first at element 0 while a younger load forwards from a younger store in the SQ. The
    // LSU holds the load until the vector op is done, so its writeback, if any, falls between that done and
    // the trap's flush, and must carry the store's data.
    begin
      longint unsigned x = lines[urange(0, lines.size()-1)] + 8 * urange(0, 7);
      ref_op fwd;
      ref_op younger_store;
      ff_op = vop(0, VMODE_UNIT, eew, 0, vl, fault_page(), 9, 0, 1, 0, 0, 0, 0, 1, 30, 0);
      younger_store = store(x, 8, {$urandom, $urandom}, 1, 0);
      fwd = load(x, 8, 0, 6, 0);
      fork
        begin
          while (!ff_op.trapped) begin
            @(posedge clk);
            for (int p = 0; p < LD_PIPES; p++)
            if (ld_wb_valid[p] && u_rob.rob[ld_wb[p].rob_idx] != null &&
                u_rob.rob[ld_wb[p].rob_idx].op == fwd && !ld_wb[p].poison) begin
              saw_forward = 1;
              check(ld_wb[p].data == younger_store.data, $sformatf(
                    "younger load wrote back %h ahead of the trap, the store in the SQ holds %h",
                    ld_wb[p].data,
                    younger_store.data
                    ));
            end
          end
        end
        wait_idle("fault-only-first at element 0 with a forwarding load");
      join
      check(ff_op.trapped && ff_op.trap_vstart == 0, $sformatf(
            "%s did not trap at element 0", ff_op.vtext()));
      forwards_before_trap += saw_forward;
    end
  end
  $display("corner: the younger load wrote back before the trap in %0d of 4 rounds",
           forwards_before_trap);
  check(forwards_before_trap > 0,
        "the younger load never wrote back before the trap, so the case was not reached");
  trap_delay_max = 0;

  // A committed byte store waits in the SQ behind a full CSB while a vector store over the same byte reaches
  // the head. Final memory must hold the vector store's byte.
  grant_latency = 300;
  commit_width_pct = 100;
  for (int round = 0; round < 3; round++) begin
    longint unsigned target = VEC_VA + 'h1_0000 + 4096 * round + 8 * urange(0, 3);
    randomize_vregs();
    for (int s = 0; s < 20; s++)
    void'(store(
        DATA_VA + 4096 * (s % 16) + 64 * (20 + round * 20 + s), 8, {$urandom, $urandom}, 1, 0
    ));
    void'(store(target + urange(0, 31), 1, $urandom, 1, 0));
    void'(vop(1, VMODE_UNIT, 0, 0, 32, target, 8, 0, 1, 0, 0, 0, 0, 0, 1, 0));
    wait_idle("vector store behind a committed byte store");
  end
  grant_latency = 40;
  check_vec_ops_ended();
  vec_report();
  drain_and_compare();
endtask

// RANDOM MIX
task automatic test_vec_random();
  // verilator no_inline_task
  lcr_vmode_e modes[6] = '{
      VMODE_UNIT,
      VMODE_STRIDED,
      VMODE_IDX_ORD,
      VMODE_IDX_UNORD,
      VMODE_WHOLE,
      VMODE_MASK
  };
  map_vec();
  vrf_ready_pct = 50;
  vrf_rsp_pct   = 40;
  for (int round = 0; round < 12; round++) begin
    int index_eew = urange(0, 3);
    longint unsigned limit = (index_eew == 0) ? 248 : 8192;
    longint unsigned none[$];
    randomize_vregs();
    poke_indices(24, 8, index_eew, 8, limit, none);
    mispredict_pct = 6;
    flush_real_pct = 1;
    probe_pct = 2;
    for (int n = 0; n < 60; n++) begin
      if (chance(45)) begin
        lcr_vmode_e mode = modes[urange(0, 5)];
        ref_vop op = random_vop(mode, chance(40), 24, index_eew, limit, chance(20));
        // Some ops run into an unmapped page and trap.
        if (chance(8) && mode != VMODE_IDX_ORD && mode != VMODE_IDX_UNORD)
          op.base = PAIR_VA + 8192 * urange(
              PAIRS - 8, PAIRS - 1
          ) + 4096 - op.data_bytes() * urange(
              0, 3
          );
      end else random_ops(1);
    end
    if (round == 4 || round == 9) begin
      // LSU reset with vector ops in flight
      repeat (urange(20, 200)) @(posedge clk);
      probe_pct = 0;
      pulse_lsu_reset(urange(2, 10));
    end
    wait_idle($sformatf("random vector round %0d", round));
    mispredict_pct = 0;
    flush_real_pct = 0;
    probe_pct = 0;
  end
  vec_report();
  drain_and_compare();
endtask

// THROUGHPUT
// Unit-stride loads that hit, EEW 8 to 64, LMUL 1 to 8, vl = VLMAX, random element-aligned bases. Each LMUL
// has its own destination registers, so every old group stays contiguous.
task automatic test_vec_throughput();
  // verilator no_inline_task
  localparam int WINDOW = 8000;
  localparam longint unsigned REGION = 16 * 1024;
  int dest_l1 = 0;
  int dest_l2 = 0;
  int dest_l4 = 0;
  longint unsigned bytes_before;
  longint unsigned cycles_before;
  real bytes_per_cycle;
  map_vec();
  vrf_ready_pct = 100;
  issue_gap_pct = 0;
  vop_gap_pct = 0;
  issue_delay_max = 2;
  gap_max = 0;
  disp_slot_pct = 100;
  commit_width_pct = 100;
  for (longint unsigned offset = 0; offset < REGION; offset += 64)
    void'(load(VEC_VA + offset, 8, 0, 0, 0));
  wait_idle("warming up");
  for (int n = 0; n < 4000; n++) begin
    int eew = urange(0, 3);
    int lmul = urange(0, 3);
    int regs = 1 << lmul;
    int vd;
    ref_vop op;
    case (lmul)
      0: vd = 28 + (dest_l1++ % 4);
      1: vd = 24 + 2 * (dest_l2++ % 2);
      2: vd = 16 + 4 * (dest_l4++ % 2);
      default: vd = 8;
    endcase
    op = vop(
        0,
        VMODE_UNIT,
        eew,
        lmul,
        vlmax_of(
            eew, lmul
        ),
        VEC_VA + (1 << eew) * urange(
            0, (REGION - regs * VLENB) >> eew
        ),
        vd,
        0,
        1,
        0,
        0,
        0,
        0,
        0,
        -1,
        0
    );
  end
  repeat (1000) @(posedge clk);
  bytes_before  = vec_load_bytes;
  cycles_before = cycle;
  repeat (WINDOW) @(posedge clk);
  bytes_per_cycle = real'(vec_load_bytes - bytes_before) / real'(cycle - cycles_before);
  stop_dispatch   = 1;
  $display("PERF vector_load_bytes_per_cycle %0.2f target 24 %s (rename stalls %0d, moves %0d)",
           bytes_per_cycle, bytes_per_cycle >= 24.0 ? "met" : "missed", u_rob.vrename_stalls,
           u_rob.vcompactions);
  check(bytes_per_cycle >= 24.0, $sformatf(
        "unit-stride vector loads stream %0.2f B a cycle, target 24", bytes_per_cycle));
  wait_idle("stopping");
  vec_report();
  drain_and_compare();
endtask

// ELEMENT RATE
// Strided and indexed loads that hit, each alone, with no two consecutive elements on one bank. The rate of an
// op is its elements over the cycles from its first element access to its last, which are the cycles in which a
// vector access holds a load pipe's issue ready low, since nothing else runs. The time from vop_issue to op_done
// is printed beside it.
longint unsigned rate_first;
longint unsigned rate_last;
longint unsigned rate_takes;
longint unsigned rate_issue_edge;
longint unsigned rate_done_edge;

// Runs one op alone and adds its element count and cycles to the totals.
task automatic rate_run(ref_vop op, string what, ref longint unsigned elements,
                        ref longint unsigned cycles, ref real worst, ref real whole_worst);
  real rate;
  real whole;
  rate_first = 0;
  rate_last  = 0;
  rate_takes = 0;
  // The monitor is a process of this test alone, so the other tests keep their random streams.
  fork
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (ld_issue_ready != '1) begin
          if (rate_first == 0) rate_first = cycle;
          rate_last = cycle;
          rate_takes += $countones(~ld_issue_ready);
        end
        if (vop_issue_valid && vop_issue_ready) rate_issue_edge = cycle;
        if (op_done_valid && op_done.kind == DONE_VECTOR) rate_done_edge = cycle;
      end
    end
  join_none
  wait_idle(what);
  disable fork;
  check(op.committed, $sformatf("%s did not commit", what));
  check(rate_first != 0, $sformatf("%s made no element access", what));
  rate  = real'(op.vl) / real'(rate_last - rate_first + 1);
  whole = real'(op.vl) / real'(rate_done_edge - rate_issue_edge);
  $display(
      "rate %s: %0d elements, %0d accesses in %0d cycles, %0.2f a cycle, %0.2f from vop_issue to op_done",
      what, op.vl, rate_takes, rate_last - rate_first + 1, rate, whole);
  elements += op.vl;
  cycles += rate_last - rate_first + 1;
  if (rate < worst) worst = rate;
  if (whole < whole_worst) whole_worst = whole;
endtask

task automatic test_vec_elem_rate();
  // verilator no_inline_task
  localparam int STRIDED_OPS = 6;
  localparam int INDEXED_OPS = 6;
  localparam int INDEXED_VL = 128;
  longint unsigned strided_elements = 0;
  longint unsigned strided_cycles = 0;
  longint unsigned indexed_elements = 0;
  longint unsigned indexed_cycles = 0;
  real strided_worst = 1.0e9;
  real indexed_worst = 1.0e9;
  real whole_worst = 1.0e9;
  real strided_rate;
  real indexed_rate;
  map_vec();
  vrf_ready_pct = 100;
  vrf_rsp_pct = 100;
  issue_gap_pct = 0;
  vop_gap_pct = 0;
  issue_delay_max = 2;
  gap_max = 0;
  disp_slot_pct = 100;
  commit_width_pct = 100;
  randomize_vregs();

  // Strided: EEW 8, EMUL 8, vl 256. Strides of 72, 88 and 104 bytes give every element a line of its own and
  // put consecutive elements on banks an odd number apart. All ops share their first line, so the lines of all
  // of them fit in the cache together and none evicts another's.
  for (int n = 0; n < STRIDED_OPS; n++) begin
    longint unsigned stride = 72 + 16 * (n % 3);
    longint unsigned base = VEC_VA + urange(0, 7);
    ref_vop op;
    for (int i = 0; i < 256; i++) void'(load(base + i * stride, 1, 0, 0, 0));
    wait_idle("warming the strided lines");
    op = vop(0, VMODE_STRIDED, 0, 3, 256, base, 8, 0, 1, 0, stride);
    rate_run(op, $sformatf("strided %0d stride %0d", n, stride), strided_elements, strided_cycles,
             strided_worst, whole_worst);
  end

  // Indexed: index EEW 16, SEW 8, LMUL 4, vl 128. Element i reads a line of its own, at bank i mod 4, in 128
  // lines that every op shares in a random order.
  for (int n = 0; n < INDEXED_OPS; n++) begin
    longint unsigned values[$];
    int lines[$];
    longint unsigned base = VEC_VA + 64 * 1024;
    ref_vop op;
    for (int i = 0; i < INDEXED_VL; i++) lines.push_back(i);
    lines.shuffle();
    foreach (lines[i]) values.push_back(64 * lines[i] + 8 * (i % 4) + urange(0, 7));
    poke_indices(24, 8, 1, 1, 65535, values);
    foreach (values[i]) void'(load(base + values[i], 1, 0, 0, 0));
    wait_idle("warming the indexed lines");
    op = vop(0, n % 2 ? VMODE_IDX_ORD : VMODE_IDX_UNORD, 1, 2, INDEXED_VL, base, 8, 0, 1, 0, 0, 0,
             24);
    rate_run(op, $sformatf("indexed %0d %s", n, n % 2 ? "ordered" : "unordered"), indexed_elements,
             indexed_cycles, indexed_worst, whole_worst);
  end

  strided_rate = real'(strided_elements) / real'(strided_cycles);
  indexed_rate = real'(indexed_elements) / real'(indexed_cycles);
  $display("PERF vector_strided_elements_per_cycle %0.2f (worst op %0.2f) target 1.8 %s",
           strided_rate, strided_worst, strided_rate >= 1.8 ? "met" : "missed");
  $display("PERF vector_indexed_elements_per_cycle %0.2f (worst op %0.2f) target 1.8 %s",
           indexed_rate, indexed_worst, indexed_rate >= 1.8 ? "met" : "missed");
  $display("rate from vop_issue to op_done, worst op %0.2f", whole_worst);
  check(strided_rate >= 1.8, $sformatf(
        "strided loads run %0.2f elements a cycle, target 1.8", strided_rate));
  check(indexed_rate >= 1.8, $sformatf(
        "indexed loads run %0.2f elements a cycle, target 1.8", indexed_rate));
  vec_report();
  drain_and_compare();
endtask

// THROUGHPUT WITH MASKS, TAILS AND VSTART
// The mix above in runs of 16 loads that are masked, have a tail, are masked with a tail, or start above
// vstart 0. Every register of a destination group is written whole through the one write port, so a
// load takes at least one cycle a register whatever its active bytes. The figure is therefore the bytes
// of destination groups a cycle against the 24 of the requirements. The bytes of the elements from
// vstart to vl and the bytes of active elements are printed beside it. The VRF answers every read in the
// next cycle.
task automatic test_vec_partial_throughput();
  // verilator no_inline_task
  localparam int WINDOW = 8000;
  localparam longint unsigned REGION = 16 * 1024;
  int dest_l1 = 0;
  int dest_l2 = 0;
  int dest_l4 = 0;
  longint unsigned group_before;
  longint unsigned span_before;
  longint unsigned active_before;
  longint unsigned cycles_before;
  real group_per_cycle;
  real span_per_cycle;
  real active_per_cycle;
  map_vec();
  randomize_vregs();
  vrf_ready_pct = 100;
  vrf_rsp_pct = 100;
  issue_gap_pct = 0;
  vop_gap_pct = 0;
  issue_delay_max = 2;
  gap_max = 0;
  disp_slot_pct = 100;
  commit_width_pct = 100;
  for (longint unsigned offset = 0; offset < REGION; offset += 64)
    void'(load(VEC_VA + offset, 8, 0, 0, 0));
  wait_idle("warming up");
  for (int n = 0; n < 4000; n++) begin
    int eew = urange(0, 3);
    int lmul = urange(0, 3);
    int regs = 1 << lmul;
    int max = vlmax_of(eew, lmul);
    int shape = (n / 16) % 4;
    int vl = shape == 1 || shape == 2 ? urange(max / 2, max - 1) : max;
    int vstart = shape == 3 ? urange(1, max - 1) : 0;
    bit vm = shape == 1 || shape == 3;
    int vd;
    case (lmul)
      0: vd = 28 + (dest_l1++ % 4);
      1: vd = 24 + 2 * (dest_l2++ % 2);
      2: vd = 16 + 4 * (dest_l4++ % 2);
      default: vd = 8;
    endcase
    if (vl == 0) vl = 1;
    void'(vop(
        0,
        VMODE_UNIT,
        eew,
        lmul,
        vl,
        VEC_VA + (1 << eew) * urange(
            0, (REGION - regs * VLENB) >> eew
        ),
        vd,
        0,
        vm,
        vstart,
        0,
        0,
        0,
        0,
        -1,
        0
    ));
  end
  repeat (1000) @(posedge clk);
  group_before  = vec_group_bytes;
  span_before   = vec_span_bytes;
  active_before = vec_load_bytes;
  cycles_before = cycle;
  repeat (WINDOW) @(posedge clk);
  group_per_cycle = real'(vec_group_bytes - group_before) / real'(cycle - cycles_before);
  span_per_cycle = real'(vec_span_bytes - span_before) / real'(cycle - cycles_before);
  active_per_cycle = real'(vec_load_bytes - active_before) / real'(cycle - cycles_before);
  stop_dispatch = 1;
  $display(
      "PERF vector_partial_group_bytes_per_cycle %0.2f target 24 %s (vstart to vl %0.2f, active %0.2f, rename stalls %0d)",
      group_per_cycle, group_per_cycle >= 24.0 ? "met" : "missed", span_per_cycle,
      active_per_cycle, u_rob.vrename_stalls);
  check(group_per_cycle >= 24.0, $sformatf(
        "masked, tail and vstart unit-stride loads write %0.2f B of destination a cycle, target 24",
        group_per_cycle
        ));
  wait_idle("stopping");
  vec_report();
  drain_and_compare();
endtask

// TRACE
// +vec_trace=N prints the vector ports, commits and flushes from cycle N on.
longint unsigned vec_trace_from = 0;
bit vec_trace = $value$plusargs("vec_trace=%d", vec_trace_from);

always @(posedge clk) begin
  if (vec_trace && rst_n && cycle >= vec_trace_from) begin
    if (vop_issue_valid && vop_issue_ready) $display("[%0d] vop issue %p", cycle, vop_issue);
    if (nonspec_req)
      $display("[%0d] nonspec request %0d grant %b", cycle, nonspec_rob_idx, nonspec_gnt);
    if (vrf_rd_valid && vrf_rd_ready) $display("[%0d] register read v%0d", cycle, vrf_rd.vreg);
    if (vrf_wr_valid) $display("[%0d] register write v%0d", cycle, vrf_wr.vreg);
    if (op_done_valid) $display("[%0d] op done %p", cycle, op_done);
    if (head_fault_valid) $display("[%0d] head fault %p", cycle, head_fault);
    if (flush_valid) $display("[%0d] flush %0d", cycle, flush_rob_idx);
    if (commit_lq_cnt != 0 || commit_sq_cnt != 0)
      $display(
          "[%0d] commit %0d loads %0d stores at head %0d",
          cycle,
          commit_lq_cnt,
          commit_sq_cnt,
          rob_head
      );
    for (int k = 0; k < DISPATCH_W; k++)
    if (disp[k].valid && disp_ready)
      $display("[%0d] dispatch ROB %0d op %0d", cycle, disp[k].rob_idx, disp[k].op);
  end
end
