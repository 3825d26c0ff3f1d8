// Transaction-level reference model of the load-store unit.
package lcr_ref_pkg;
  import lcr_pkg::*;

  // PROGRAM OPERATIONS
  typedef enum int {
    K_NOP,
    K_LOAD,
    K_STORE,
    K_FENCE,
    K_SFENCE,
    K_LR,
    K_SC,
    K_AMO,
    K_VLOAD,
    K_VSTORE
  } ref_kind_e;

  class ref_op;
    int seq = -1;  // program position, -1 for a wrong-path op
    ref_kind_e kind = K_NOP;
    lcr_size_e size = SIZE_D;
    bit zero_ext;
    longint unsigned base;
    bit [11:0] imm;
    longint unsigned data;
    bit base_poison;
    bit data_poison;
    bit [3:0] pred;
    bit [3:0] succ;
    bit tso;
    bit fence_i;
    lcr_sfence_t sfence;
    int gap;  // instructions without memory access ahead of this one
    int issue_delay = -1;  // cycles from dispatch to operands ready, -1 random
    lcr_amo_e amo;
    bit aq;
    bit rl;
    int data_src = -1;  // store data is this op's result plus data_add, -1 for data
    longint unsigned data_add;
    int data_delay = 0;  // further cycles until the store data is ready

    function longint unsigned va();
      return base + {{52{imm[11]}}, imm};
    endfunction

    function int bytes();
      return 1 << size;
    endfunction

    function ref_op copy();
      ref_op other = new();
      other.seq = seq;
      other.kind = kind;
      other.size = size;
      other.zero_ext = zero_ext;
      other.base = base;
      other.imm = imm;
      other.data = data;
      other.base_poison = base_poison;
      other.data_poison = data_poison;
      other.pred = pred;
      other.succ = succ;
      other.tso = tso;
      other.fence_i = fence_i;
      other.sfence = sfence;
      other.gap = gap;
      other.issue_delay = issue_delay;
      other.amo = amo;
      other.aq = aq;
      other.rl = rl;
      other.data_src = data_src;
      other.data_add = data_add;
      other.data_delay = data_delay;
      return other;
    endfunction

    function string text();
      case (kind)
        K_LOAD: return $sformatf("#%0d load%0d%s va=%h", seq, bytes(), zero_ext ? "u" : "", va());
        K_STORE: return $sformatf("#%0d store%0d va=%h data=%h", seq, bytes(), va(), data);
        K_FENCE:
        return $sformatf("#%0d fence pred=%b succ=%b tso=%b i=%b", seq, pred, succ, tso, fence_i);
        K_SFENCE:
        return $sformatf(
            "#%0d sfence.vma rs1_zero=%b rs2_zero=%b va=%h asid=%h",
            seq,
            sfence.rs1_zero,
            sfence.rs2_zero,
            sfence.vaddr,
            sfence.asid
        );
        K_LR: return $sformatf("#%0d lr%0d%s va=%h", seq, bytes(), ordering_text(), va());
        K_SC:
        return $sformatf("#%0d sc%0d%s va=%h data=%h", seq, bytes(), ordering_text(), va(), data);
        K_AMO:
        return $sformatf(
            "#%0d %s%0d%s va=%h data=%h", seq, amo.name(), bytes(), ordering_text(), va(), data
        );
        default: return $sformatf("#%0d nop", seq);
      endcase
    endfunction

    function string ordering_text();
      return {aq ? ".aq" : "", rl ? ".rl" : ""};
    endfunction

    function bit is_atomic();
      return kind inside {K_LR, K_SC, K_AMO};
    endfunction
  endclass

  // Value of a byte that was never written, shared by the L2 model and the reference model.
  function automatic byte unsigned initial_byte(longint unsigned pa);
    longint unsigned mixed = pa * 64'h9e37_79b9_7f4a_7c15;
    return mixed[63:56] ^ pa[7:0];
  endfunction

  // SPARSE BYTE MEMORY
  class ref_mem;
    byte unsigned bytes[longint unsigned];

    function byte unsigned read(longint unsigned pa);
      return bytes.exists(pa) ? bytes[pa] : initial_byte(pa);
    endfunction

    function void write(longint unsigned pa, byte unsigned value);
      bytes[pa] = value;
    endfunction

    function void copy_from(ref_mem other);
      bytes = other.bytes;
    endfunction
  endclass

  // PAGE MAP
  // A leaf is found by its level and the VPN bits above that level. A leaf with a PTE address
  // takes its PTE from memory, so a program store can change it.
  typedef struct {
    longint unsigned pte;
    longint unsigned pte_pa;
    bit walk_page_fault;
    bit walk_access_fault;
  } ref_leaf_t;

  class ref_pages;
    ref_leaf_t leaves[longint unsigned];

    function longint unsigned key(int level, longint unsigned vpn);
      return (longint'(level) << 40) | (vpn >> (9 * level));
    endfunction

    function void map(longint unsigned va, int level, longint unsigned pa, bit [7:0] flags,
                      longint unsigned pte_pa = 0);
      ref_leaf_t leaf;
      leaf.pte = ((pa >> 12) << PTE_PPN_LO) | flags;
      leaf.pte_pa = pte_pa;
      leaves[key(level, va[47:12])] = leaf;
    endfunction

    function void inject(longint unsigned va, int level, bit page_fault, bit access_fault);
      longint unsigned k = key(level, va[47:12]);
      leaves[k].walk_page_fault   = page_fault;
      leaves[k].walk_access_fault = access_fault;
    endfunction

    function void unmap(longint unsigned va, int level);
      leaves.delete(key(level, va[47:12]));
    endfunction

    // Walk as the walker model answers it: found, level and the leaf
    function bit lookup(longint unsigned vpn, lcr_satp_mode_e mode, output int level,
                        output ref_leaf_t leaf);
      int top = (mode == SATP_SV48) ? 3 : 2;
      for (int l = top; l >= 0; l--) begin
        if (leaves.exists(key(l, vpn))) begin
          level = l;
          leaf  = leaves[key(l, vpn)];
          return 1;
        end
      end
      level = 0;
      return 0;
    endfunction
  endclass

  // EXPECTED OUTCOME
  typedef struct {
    bit fault;
    lcr_cause_e cause;
    longint unsigned tval;
    longint unsigned pa;
    bit io;
    longint unsigned value;  // loads, extended
    bit [7:0] shared_mask;  // load bytes that other harts write, checked by write order
    int split_at;  // bytes in the first half of a line-crossing access, 0 when not split
    longint unsigned pa_high;  // PA of the second half
  } ref_result_t;

  // One write in the order of a byte that other harts write. The stamp is the cycle in which the write
  // became visible: the L2 model's cycle for another hart, the commit for this hart.
  typedef struct {
    byte unsigned value;
    longint unsigned stamp;
    bit own;
    int serial;
  } ref_write_t;

  function automatic longint unsigned byte_pa(ref_result_t result, int b);
    if (result.split_at == 0 || b < result.split_at) return result.pa + b;
    return result.pa_high + (b - result.split_at);
  endfunction

  class ref_model;
    ref_mem mem;
    ref_pages pages;
    lcr_csr_t csr;
    lcr_pma_region_t pma[PMA_NUM];
    bit poisoned[longint unsigned];  // bytes last written by a store with poisoned data
    bit io_denied[longint unsigned];  // device bytes whose uncached access the L2 denies

    // Bytes written by other harts keep a write log in coherence order, and loads of them are checked by
    // order. The testbench sets now every cycle.
    bit shared[longint unsigned];
    ref_write_t writes[longint unsigned][$];
    int last_seen[longint unsigned];
    longint unsigned now;
    int write_serial;

    function new(ref_mem mem, ref_pages pages);
      this.mem   = mem;
      this.pages = pages;
      for (int i = 0; i < PMA_NUM; i++) pma[i] = PMA_REGIONS_DEFAULT[i];
    endfunction

    // PMA AND PMP
    function bit pma_lookup(longint unsigned pa, output lcr_pma_region_t region);
      for (int i = 0; i < PMA_NUM; i++) begin
        if ((pa[55:0] & ~pma[i].mask) == pma[i].base) begin
          region = pma[i];
          return 1;
        end
      end
      return 0;
    endfunction

    function bit pmp_byte_match(int i, longint unsigned pa);
      logic [7:0] cfg = csr.pmpcfg[i];
      longint unsigned word = pa >> 2;
      longint unsigned addr = csr.pmpaddr[i];
      longint unsigned low = (i == 0) ? 0 : csr.pmpaddr[i-1];
      longint unsigned ones;
      case (lcr_pmp_mode_e'(cfg[PMPCFG_A_LO+:2]))
        PMP_TOR: return word >= low && word < addr;
        PMP_NA4: return word == addr;
        PMP_NAPOT: begin
          ones = 0;
          while (ones < PMP_ADDR_W && addr[ones]) ones++;
          return (word >> (ones + 1)) == (addr >> (ones + 1));
        end
        default: return 0;
      endcase
    endfunction

    // Lowest matching entry decides, and it must match every byte of the access.
    function bit pmp_allows(longint unsigned pa, int bytes, lcr_acc_e acc, lcr_priv_e priv);
      for (int i = 0; i < PMP_NUM; i++) begin
        int matched = 0;
        for (int b = 0; b < bytes; b++) if (pmp_byte_match(i, pa + b)) matched++;
        if (matched == 0) continue;
        if (matched != bytes) return 0;
        if (priv == PRIV_M && !csr.pmpcfg[i][PMPCFG_L]) return 1;
        if (acc == ACC_LOAD) return csr.pmpcfg[i][PMPCFG_R];
        if (acc == ACC_STORE) return csr.pmpcfg[i][PMPCFG_W];
        return csr.pmpcfg[i][PMPCFG_R] && csr.pmpcfg[i][PMPCFG_W];
      end
      return priv == PRIV_M;
    endfunction

    // TRANSLATION
    function lcr_cause_e translate(longint unsigned va, lcr_acc_e acc, output longint unsigned pa);
      lcr_priv_e priv = data_priv(csr);
      lcr_cause_e page_fault = (acc == ACC_LOAD) ? CAUSE_LD_PAGE : CAUSE_ST_PAGE;
      lcr_cause_e access_fault = (acc == ACC_LOAD) ? CAUSE_LD_ACCESS : CAUSE_ST_ACCESS;
      int level;
      ref_leaf_t leaf;
      longint unsigned pte;
      longint unsigned ppn;
      longint unsigned offset_mask;
      pa = va[55:0];
      if (priv == PRIV_M || csr.satp_mode == SATP_BARE) return CAUSE_NONE;
      if (csr.satp_mode == SATP_SV39 && va[63:38] != '0 && va[63:38] != '1) return page_fault;
      if (csr.satp_mode == SATP_SV48 && va[63:47] != '0 && va[63:47] != '1) return page_fault;
      if (!pages.lookup(va[47:12], csr.satp_mode, level, leaf)) return page_fault;
      if (leaf.walk_page_fault) return page_fault;
      if (leaf.walk_access_fault) return access_fault;
      pte = leaf.pte;
      if (leaf.pte_pa != 0) for (int b = 0; b < 8; b++) pte[8*b+:8] = mem.read(leaf.pte_pa + b);
      if (!pte[PTE_V] || (!pte[PTE_R] && pte[PTE_W]) || !(pte[PTE_R] || pte[PTE_X]))
        return page_fault;
      if (acc == ACC_LOAD && !(pte[PTE_R] || (csr.mxr && pte[PTE_X]))) return page_fault;
      if (acc != ACC_LOAD && !pte[PTE_W]) return page_fault;
      if (acc == ACC_AMO && !pte[PTE_R]) return page_fault;
      if (priv == PRIV_U && !pte[PTE_U]) return page_fault;
      if (priv == PRIV_S && pte[PTE_U] && !csr.sum) return page_fault;
      if (!pte[PTE_A] || (acc != ACC_LOAD && !pte[PTE_D])) return page_fault;
      ppn = pte[53:10];
      offset_mask = (64'd1 << (12 + 9 * level)) - 1;
      if (((ppn << 12) & offset_mask) != 0) return page_fault;
      pa = ((ppn << 12) & ~offset_mask) | (va & offset_mask);
      pa = pa[55:0];
      return CAUSE_NONE;
    endfunction

    // Translation, PMP and PMA of the bytes of one access or of one half of a split access
    function lcr_cause_e check_part(longint unsigned va, int bytes, lcr_acc_e acc,
                                    output longint unsigned pa, output bit io);
      lcr_cause_e access_fault = (acc == ACC_LOAD) ? CAUSE_LD_ACCESS : CAUSE_ST_ACCESS;
      lcr_pma_region_t region;
      lcr_pma_region_t region_last;
      lcr_cause_e cause = translate(va, acc, pa);
      io = 0;
      if (cause != CAUSE_NONE) return cause;
      if (!pmp_allows(
              pa, bytes, acc, data_priv(csr)
          ) || !pma_lookup(
              pa, region
          ) || !pma_lookup(
              pa + bytes - 1, region_last
          ) || region != region_last || (acc == ACC_LOAD && !region.readable) ||
              (acc == ACC_STORE && !region.writable))
        return access_fault;
      io = region.io;
      if (io && io_denied.exists(pa)) return access_fault;
      return CAUSE_NONE;
    endfunction

    // Outcome of a load or store executed now, without side effects
    function ref_result_t evaluate(ref_op op);
      ref_result_t result;
      lcr_acc_e acc = (op.kind == K_LOAD) ? ACC_LOAD : ACC_STORE;
      lcr_cause_e access_fault = (acc == ACC_LOAD) ? CAUSE_LD_ACCESS : CAUSE_ST_ACCESS;
      longint unsigned va = op.va();
      int bytes = op.bytes();
      lcr_cause_e cause;
      result.fault = 0;
      result.cause = CAUSE_NONE;
      result.pa = 0;
      result.io = 0;
      result.value = 0;
      result.shared_mask = 0;
      result.tval = va;
      result.split_at = 0;
      result.pa_high = 0;
      if (op.is_atomic()) return evaluate_atomic(op);
      if (op.kind != K_LOAD && op.kind != K_STORE) return result;

      if (va[5:0] + bytes > 64) begin
        // Two halves, each translated and checked alone. A half in an I/O region faults, and the
        // low half's fault wins.
        int low_bytes = 64 - va[5:0];
        bit io_high;
        result.split_at = low_bytes;
        cause = check_part(va, low_bytes, acc, result.pa, result.io);
        if (cause == CAUSE_NONE && result.io) cause = access_fault;
        if (cause == CAUSE_NONE) begin
          cause = check_part(va + low_bytes, bytes - low_bytes, acc, result.pa_high, io_high);
          if (cause == CAUSE_NONE && io_high) cause = access_fault;
          if (cause != CAUSE_NONE) result.tval = va + low_bytes;
        end
      end else begin
        cause = check_part(va, bytes, acc, result.pa, result.io);
        if (cause == CAUSE_NONE && result.io && (va & (bytes - 1)) != 0) cause = access_fault;
      end
      if (cause != CAUSE_NONE) begin
        result.fault = 1;
        result.cause = cause;
        return result;
      end

      if (op.kind == K_LOAD) begin
        longint unsigned raw = 0;
        for (int b = 0; b < bytes; b++) begin
          raw[8*b+:8] = mem.read(byte_pa(result, b));
          if (shared.exists(byte_pa(result, b))) result.shared_mask[b] = 1;
        end
        result.value = extend(raw, op.size, op.zero_ext);
      end
      return result;
    endfunction

    function longint unsigned extend(longint unsigned raw, lcr_size_e size, bit zero_ext);
      case (size)
        SIZE_B:  return zero_ext ? {56'd0, raw[7:0]} : {{56{raw[7]}}, raw[7:0]};
        SIZE_H:  return zero_ext ? {48'd0, raw[15:0]} : {{48{raw[15]}}, raw[15:0]};
        SIZE_W:  return zero_ext ? {32'd0, raw[31:0]} : {{32{raw[31]}}, raw[31:0]};
        default: return raw;
      endcase
    endfunction

    // Commit a store in program order. Bytes written with poisoned data stay poisoned until a
    // clean store writes them.
    function void apply(ref_op op, ref_result_t result, bit poison = 0);
      if (op.kind != K_STORE || result.fault) return;
      for (int b = 0; b < op.bytes(); b++) begin
        own_write(byte_pa(result, b), op.data[8*b+:8]);
        if (poison) poisoned[byte_pa(result, b)] = 1;
        else poisoned.delete(byte_pa(result, b));
      end
    endfunction

    // ATOMICS
    // LR sets the reservation and every SC clears it. Probes and evictions are not seen here, so the ROB model
    // decides whether the line left the L1 under the reservation.
    bit reservation_valid;
    longint unsigned reservation_pa;
    lcr_size_e reservation_size;
    int reservation_serial[8];  // write that the LR read, per shared byte
    int atomic_position[8];  // log position after which the checked atomic writes, per shared byte

    // Misalignment first, then translation, then PMP and PMA. LR takes the load causes.
    function ref_result_t evaluate_atomic(ref_op op);
      ref_result_t result;
      bit is_lr = op.kind == K_LR;
      lcr_acc_e acc = is_lr ? ACC_LOAD : ACC_AMO;
      lcr_cause_e access_fault = is_lr ? CAUSE_LD_ACCESS : CAUSE_ST_ACCESS;
      longint unsigned va = op.va();
      int bytes = op.bytes();
      lcr_pma_region_t region;
      lcr_cause_e cause;
      longint unsigned raw = 0;
      result.fault = 0;
      result.cause = CAUSE_NONE;
      result.tval = va;
      result.pa = 0;
      result.io = 0;
      result.value = 0;
      result.shared_mask = 0;

      if ((va & (bytes - 1)) != 0) begin
        result.fault = 1;
        result.cause = is_lr ? CAUSE_LD_MISALIGNED : CAUSE_ST_MISALIGNED;
        return result;
      end
      cause = translate(va, acc, result.pa);
      if (cause != CAUSE_NONE) begin
        result.fault = 1;
        result.cause = cause;
        return result;
      end
      if (!pmp_allows(
              result.pa, bytes, acc, data_priv(csr)
          ) || !pma_lookup(
              result.pa, region
          ) || region.io || !region.atomic || !region.readable ||
              (!is_lr && !region.writable)) begin
        result.fault = 1;
        result.cause = access_fault;
        return result;
      end

      for (int b = 0; b < bytes; b++) begin
        raw[8*b+:8] = mem.read(result.pa + b);
        if (shared.exists(result.pa + b)) result.shared_mask[b] = 1;
      end
      result.value = extend(raw, op.size, 0);
      return result;
    endfunction

    // New memory value of an AMO, in the low bytes of the op's width
    function longint unsigned amo_compute(lcr_amo_e amo, lcr_size_e size, longint unsigned old,
                                          longint unsigned src);
      bit word = size == SIZE_W;
      longint signed_old = word ? longint'({{32{old[31]}}, old[31:0]}) : longint'(old);
      longint signed_src = word ? longint'({{32{src[31]}}, src[31:0]}) : longint'(src);
      longint unsigned unsigned_old = word ? {32'd0, old[31:0]} : old;
      longint unsigned unsigned_src = word ? {32'd0, src[31:0]} : src;
      longint unsigned value;
      case (amo)
        AMO_SWAP: value = src;
        AMO_ADD:  value = old + src;
        AMO_XOR:  value = old ^ src;
        AMO_AND:  value = old & src;
        AMO_OR:   value = old | src;
        AMO_MIN:  value = (signed_old < signed_src) ? old : src;
        AMO_MAX:  value = (signed_old > signed_src) ? old : src;
        AMO_MINU: value = (unsigned_old < unsigned_src) ? old : src;
        default:  value = (unsigned_old > unsigned_src) ? old : src;
      endcase
      return word ? {32'd0, value[31:0]} : value;
    endfunction

    // The reservation of the last LR covers exactly its own address and size.
    function bit reservation_matches(ref_op op, ref_result_t result);
      return reservation_valid && reservation_pa == result.pa && reservation_size == op.size;
    endfunction

    // Commit an atomic in program order with the old value it read. A shared byte takes this hart's write
    // into its write order right after the write that the atomic read (check_atomic_read or
    // check_sc_write), because the line is held from the read to the write. Other harts' writes logged
    // since then stay after it.
    function void apply_atomic(ref_op op, ref_result_t result, longint unsigned old,
                               bit sc_success);
      longint unsigned value;
      case (op.kind)
        K_LR: begin
          reservation_valid = 1;
          reservation_pa = result.pa;
          reservation_size = op.size;
          for (int b = 0; b < op.bytes(); b++)
          if (shared.exists(result.pa + b))
            reservation_serial[b] = writes[result.pa+b][atomic_position[b]].serial;
          return;
        end
        K_SC: begin
          reservation_valid = 0;
          if (!sc_success) return;
          value = op.data;
        end
        default: value = amo_compute(op.amo, op.size, old, op.data);
      endcase
      for (int b = 0; b < op.bytes(); b++) begin
        longint unsigned pa = result.pa + b;
        if (shared.exists(pa)) own_write_after(pa, value[8*b+:8], atomic_position[b]);
        else mem.write(pa, value[8*b+:8]);
      end
    endfunction

    function void own_write(longint unsigned pa, byte unsigned value);
      if (shared.exists(pa)) own_write_after(pa, value, writes[pa].size() - 1);
      else mem.write(pa, value);
    endfunction

    // Memory keeps the last write of the order.
    function void own_write_after(longint unsigned pa, byte unsigned value, int position);
      writes[pa].insert(position + 1, new_write(value, 1));
      last_seen[pa] = position + 1;
      if (position + 1 == writes[pa].size() - 1) mem.write(pa, value);
    endfunction

    // OTHER HARTS
    function ref_write_t new_write(byte unsigned value, bit own);
      ref_write_t write;
      write.value = value;
      write.stamp = now;
      write.own = own;
      write.serial = write_serial;
      write_serial++;
      return write;
    endfunction

    // The initial value counts as written before the test.
    function void share(longint unsigned pa);
      ref_write_t write;
      if (shared.exists(pa)) return;
      shared[pa] = 1;
      write = new_write(mem.read(pa), 0);
      write.stamp = 0;
      writes[pa].push_back(write);
      last_seen[pa] = 0;
    endfunction

    function void other_write(longint unsigned pa, byte unsigned value);
      share(pa);
      writes[pa].push_back(new_write(value, 0));
      mem.write(pa, value);
    endfunction

    // A shared byte must hold a logged value no older than the last one a load observed.
    function bit check_shared(longint unsigned pa, byte unsigned value, output string why);
      for (int i = last_seen[pa]; i < writes[pa].size(); i++) begin
        if (writes[pa][i].value == value) begin
          last_seen[pa] = i;
          return 1;
        end
      end
      why = $sformatf(
          "byte %h read %h, not in its write order at or after position %0d of %0d",
          pa,
          value,
          last_seen[pa],
          writes[pa].size()
      );
      return 0;
    endfunction

    // An LR or AMO reads a shared byte at some cycle between its non-speculative grant and its op_done.
    // The write it read must be visible by op_done, the next write must not be visible before the grant,
    // and the read must be no older than the last one observed. The earliest such write is taken.
    function bit check_atomic_read(longint unsigned pa, byte unsigned value,
                                   longint unsigned grant_edge, longint unsigned done_edge,
                                   output int position, output string why);
      for (int i = last_seen[pa]; i < writes[pa].size(); i++) begin
        if (writes[pa][i].value != value || writes[pa][i].stamp > done_edge) continue;
        if (i + 1 < writes[pa].size() && writes[pa][i+1].stamp < grant_edge) continue;
        last_seen[pa] = i;
        position = i;
        return 1;
      end
      why = $sformatf(
          "byte %h read %h, which no write at or after position %0d of %0d held between cycles %0d and %0d",
          pa,
          value,
          last_seen[pa],
          writes[pa].size(),
          grant_edge,
          done_edge
      );
      position = writes[pa].size() - 1;
      last_seen[pa] = position;
      return 0;
    endfunction

    // A successful SC writes after every write visible before its grant. Another hart's write between the
    // one that the LR read and that point must have taken the line, and the reservation with it.
    function bit check_sc_write(ref_op op, ref_result_t result, longint unsigned grant_edge,
                                output string why);
      bit ok = 1;
      for (int b = 0; b < op.bytes(); b++) begin
        longint unsigned pa = result.pa + b;
        int from = last_seen.exists(pa) ? last_seen[pa] : 0;
        if (!shared.exists(pa)) continue;
        for (int i = 0; i < writes[pa].size(); i++)
        if (writes[pa][i].serial == reservation_serial[b]) from = i;
        atomic_position[b] = from;
        for (int i = from + 1; i < writes[pa].size(); i++) begin
          if (writes[pa][i].stamp >= grant_edge) continue;
          if (!writes[pa][i].own && ok) begin
            why = $sformatf(
                "byte %h: another hart wrote %h in cycle %0d, after the write that the LR read and before the grant in cycle %0d",
                pa,
                writes[pa][i].value,
                writes[pa][i].stamp,
                grant_edge
            );
            ok = 0;
          end
          atomic_position[b] = i;
        end
      end
      return ok;
    endfunction
  endclass

  `include "lcr_ref_vec.svh"

endpackage
