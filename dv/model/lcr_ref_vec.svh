// VECTOR OPERATIONS
// Register numbers in a vector op are architectural. The ROB model renames them at dispatch.
class ref_vop extends ref_op;
  lcr_vmode_e mode = VMODE_UNIT;
  int eew = 0;  // memory element width 8 << eew, index width of indexed ops
  int sew = 0;  // vtype.vsew
  int lmul = 0;  // vtype.vlmul
  int nf = 0;  // fields minus one, or registers minus one of a whole-register op
  bit vm = 1;
  bit ff;
  int vl;
  int vstart;
  int vd;  // destination, or store data
  int vs2;  // index group
  longint unsigned stride;

  // Trap handler: pages mapped when this op traps, so the restart can complete
  longint unsigned fix_va[$];
  longint unsigned fix_pa[$];

  // Final destination bytes or store bytes of an unfaulted run, set at a trap and checked when the
  // restarted op commits
  ref_vop restart;
  bit have_unfaulted;
  byte unsigned unfaulted_dest[];
  int unfaulted_shared[$];  // destination bytes of the unfaulted run that other harts write
  byte unsigned unfaulted_mem[longint unsigned];

  // Outcome seen at the ROB, for tests
  bit committed;
  bit trapped;
  int trap_vstart;
  int done_vl;

  function bit is_store();
    return kind == K_VSTORE;
  endfunction

  function ref_vop vcopy();
    ref_vop other = new();
    other.seq = seq;
    other.kind = kind;
    other.base = base;
    other.gap = gap;
    other.issue_delay = issue_delay;
    other.base_poison = base_poison;
    other.mode = mode;
    other.eew = eew;
    other.sew = sew;
    other.lmul = lmul;
    other.nf = nf;
    other.vm = vm;
    other.ff = ff;
    other.vl = vl;
    other.vstart = vstart;
    other.vd = vd;
    other.vs2 = vs2;
    other.stride = stride;
    return other;
  endfunction

  function string vtext();
    string mode_name;
    case (mode)
      VMODE_UNIT: mode_name = ff ? "unit-ff" : "unit";
      VMODE_STRIDED: mode_name = "strided";
      VMODE_IDX_UNORD: mode_name = "idx-unord";
      VMODE_IDX_ORD: mode_name = "idx-ord";
      VMODE_WHOLE: mode_name = "whole";
      default: mode_name = "mask";
    endcase
    return $sformatf(
        "#%0d v%s %s eew%0d sew%0d lmul%0d nf%0d vm%0d vl%0d vstart%0d vd%0d vs2%0d base=%h stride=%h",
        seq,
        is_store() ? "store" : "load",
        mode_name,
        8 << eew,
        8 << sew,
        lmul,
        nf + 1,
        vm,
        vl,
        vstart,
        vd,
        vs2,
        base,
        stride
    );
  endfunction

  // SHAPE
  function int lmul_log2();
    return (lmul >= 4) ? lmul - 8 : lmul;
  endfunction

  // Data EMUL: LMUL for indexed ops, EEW / SEW x LMUL otherwise
  function int emul_log2();
    return indexed() ? lmul_log2() : eew - sew + lmul_log2();
  endfunction

  function bit indexed();
    return mode == VMODE_IDX_UNORD || mode == VMODE_IDX_ORD;
  endfunction

  function int data_bytes();
    if (mode == VMODE_MASK) return 1;
    return 1 << (indexed() ? sew : eew);
  endfunction

  function int index_bytes();
    return 1 << eew;
  endfunction

  function int fields();
    return (mode == VMODE_WHOLE || mode == VMODE_MASK) ? 1 : nf + 1;
  endfunction

  function int field_regs();
    if (mode == VMODE_WHOLE) return nf + 1;
    if (mode == VMODE_MASK) return 1;
    return (emul_log2() <= 0) ? 1 : 1 << emul_log2();
  endfunction

  function int group_regs();
    return fields() * field_regs();
  endfunction

  function int index_regs();
    int log2 = eew - sew + lmul_log2();
    return (log2 <= 0) ? 1 : 1 << log2;
  endfunction

  // Elements the op processes
  function int evl();
    if (mode == VMODE_WHOLE) return (nf + 1) * VLENB / data_bytes();
    if (mode == VMODE_MASK) return (vl + 7) / 8;
    return vl;
  endfunction

  function bit masked();
    return !vm && mode != VMODE_WHOLE && mode != VMODE_MASK;
  endfunction
endclass

// Expected outcome of a vector op
class ref_vresult;
  bit fault;
  lcr_cause_e cause;
  longint unsigned tval;
  int vstart;
  bit trimmed;
  int vl;
  byte unsigned dest[];  // destination group after the op
  bit loaded[];  // destination bytes that came from memory
  // Loaded destination bytes whose memory bytes other harts write, in access order, with their PAs. Each
  // access observes them in the write order of its bytes as a scalar load does.
  int shared_offset[$];
  longint unsigned shared_pa[$];
  longint unsigned store_pa[$];
  byte unsigned store_data[$];
  int elements;  // active elements accessed
endclass

// Architectural vector registers and the vector execution of the reference model
class ref_vmodel;
  ref_model scalar;
  byte unsigned vregs[32][VLENB];
  bit misaligned_traps = 1;  // a misaligned element raises address-misaligned
  bit ue_words[longint unsigned];  // PA >> 3 of array words with an uncorrectable error

  function new(ref_model scalar);
    this.scalar = scalar;
  endfunction

  function ref_vmodel clone();
    ref_vmodel other = new(scalar);
    other.vregs = vregs;
    other.misaligned_traps = misaligned_traps;
    other.ue_words = ue_words;
    return other;
  endfunction

  function byte unsigned group_byte(int reg_base, int offset);
    return vregs[(reg_base+offset/VLENB)%32][offset%VLENB];
  endfunction

  function bit mask_bit(int i);
    return vregs[0][i/8][i%8];
  endfunction

  function longint unsigned index_value(ref_vop op, int i);
    longint unsigned value = 0;
    for (int b = 0; b < op.index_bytes(); b++)
    value[8*b+:8] = group_byte(op.vs2, i * op.index_bytes() + b);
    return value;
  endfunction

  function longint unsigned element_va(ref_vop op, int i, int f);
    int w = op.data_bytes();
    case (op.mode)
      VMODE_STRIDED: return op.base + longint'(i) * op.stride + f * w;
      VMODE_IDX_UNORD, VMODE_IDX_ORD: return op.base + index_value(op, i) + f * w;
      VMODE_UNIT: return op.base + (i * op.fields() + f) * w;
      default: return op.base + i * w;
    endcase
  endfunction

  // One element access: cause, and the PA of each byte
  function lcr_cause_e check_element(longint unsigned va, int bytes, bit store,
                                     ref longint unsigned pa[8]);
    lcr_acc_e acc = store ? ACC_STORE : ACC_LOAD;
    lcr_cause_e access_fault = store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
    lcr_cause_e cause;
    lcr_pma_region_t region;
    if (misaligned_traps && (va & (bytes - 1)) != 0)
      return store ? CAUSE_ST_MISALIGNED : CAUSE_LD_MISALIGNED;
    for (int b = 0; b < bytes; b++) begin
      longint unsigned byte_pa;
      cause = scalar.translate(va + b, acc, byte_pa);
      if (cause != CAUSE_NONE) return cause;
      pa[b] = byte_pa;
    end
    for (int b = 0; b < bytes; b++) begin
      if (!scalar.pmp_allows(pa[b], 1, acc, data_priv(scalar.csr))) return access_fault;
      if (!scalar.pma_lookup(pa[b], region)) return access_fault;
      if (store ? !region.writable : !region.readable) return access_fault;
      if (region.io) return access_fault;
    end
    if (!store)
      for (int b = 0; b < bytes; b++) if (ue_words.exists(pa[b] >> 3)) return CAUSE_HW_ERROR;
    return CAUSE_NONE;
  endfunction

  // Executes op on the current state without changing it.
  function ref_vresult execute(ref_vop op);
    ref_vresult result = new();
    int w = op.data_bytes();
    int field_bytes = op.field_regs() * VLENB;
    int last = op.evl();
    result.fault = 0;
    result.cause = CAUSE_NONE;
    result.trimmed = 0;
    result.vl = op.vl;
    result.vstart = 0;
    result.elements = 0;
    result.dest = new[op.group_regs() * VLENB];
    result.loaded = new[op.group_regs() * VLENB];
    foreach (result.dest[k]) begin
      result.dest[k]   = group_byte(op.vd, k);
      result.loaded[k] = 0;
    end

    for (int i = op.vstart; i < last; i++) begin
      longint unsigned pa[8];
      byte unsigned data[8];
      bit stop = 0;
      int good_fields = 0;
      if (op.masked() && !mask_bit(i)) continue;
      for (int f = 0; f < op.fields() && !stop; f++) begin
        longint unsigned va = element_va(op, i, f);
        lcr_cause_e cause = check_element(va, w, op.is_store(), pa);
        if (cause == CAUSE_NONE) good_fields++;
        else begin
          // Fault-only-first traps only at element 0 and otherwise trims vl.
          if (op.ff && i > 0) begin
            result.trimmed = 1;
            result.vl = i;
          end else begin
            result.fault  = 1;
            result.cause  = cause;
            result.tval   = va;
            result.vstart = i;
          end
          stop = 1;
        end
      end
      // A store writes the fields of the stop element ahead of the faulting one. A load takes every field of
      // the stop element from vd_old.
      if (stop && !op.is_store()) break;
      for (int f = 0; f < (stop ? good_fields : op.fields()); f++) begin
        longint unsigned va = element_va(op, i, f);
        void'(check_element(va, w, op.is_store(), pa));
        for (int b = 0; b < w; b++) begin
          int offset = f * field_bytes + i * w + b;
          if (op.is_store()) begin
            result.store_pa.push_back(pa[b]);
            result.store_data.push_back(group_byte(op.vd, offset));
          end else begin
            result.dest[offset]   = scalar.mem.read(pa[b]);
            result.loaded[offset] = 1;
            if (scalar.shared.exists(pa[b])) begin
              result.shared_offset.push_back(offset);
              result.shared_pa.push_back(pa[b]);
            end
          end
        end
      end
      if (stop) break;
      result.elements++;
    end
    return result;
  endfunction

  // Applies an outcome in program order: the destination group and the stores
  function void apply(ref_vop op, ref_vresult result);
    if (op.is_store()) begin
      foreach (result.store_pa[k]) scalar.mem.write(result.store_pa[k], result.store_data[k]);
    end else begin
      foreach (result.dest[k]) vregs[(op.vd+k/VLENB)%32][k%VLENB] = result.dest[k];
    end
  endfunction
endclass
