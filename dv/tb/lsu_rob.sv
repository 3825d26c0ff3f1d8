// ROB and rename model: dispatch, out-of-order issue, commit, traps and flushes.
module lsu_rob
  import lcr_pkg::*;
  import lcr_ref_pkg::*;
  import lsu_tb_pkg::*;
  import lsu_vec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output lcr_disp_t [DISPATCH_W-1:0] disp_o,
    input  logic                       disp_ready_i,
    input  lq_idx_t   [DISPATCH_W-1:0] disp_lq_idx_i,
    input  sq_idx_t   [DISPATCH_W-1:0] disp_sq_idx_i,
    input  logic      [  LQ_CNT_W-1:0] lq_free_i,
    input  logic      [  SQ_CNT_W-1:0] sq_free_i,

    output logic           [LD_PIPES-1:0] ld_valid_o,
    input  logic           [LD_PIPES-1:0] ld_ready_i,
    output lcr_ld_issue_t  [LD_PIPES-1:0] ld_o,
    output logic                          sta_valid_o,
    input  logic                          sta_ready_i,
    output lcr_sta_issue_t                sta_o,
    output logic                          std_valid_o,
    input  logic                          std_ready_i,
    output lcr_std_issue_t                std_o,
    output logic                          vop_valid_o,
    input  logic                          vop_ready_i,
    output lcr_vop_issue_t                vop_o,

    input logic       [LD_PIPES-1:0] wakeup_valid_i,
    input rob_idx_t   [LD_PIPES-1:0] wakeup_rob_idx_i,
    input logic       [LD_PIPES-1:0] cancel_valid_i,
    input rob_idx_t   [LD_PIPES-1:0] cancel_rob_idx_i,
    input logic       [LD_PIPES-1:0] wb_valid_i,
    input lcr_ld_wb_t [LD_PIPES-1:0] wb_i,
    input logic       [LD_PIPES-1:0] late_cancel_valid_i,
    input rob_idx_t   [LD_PIPES-1:0] late_cancel_rob_idx_i,

    input logic         [1:0] st_done_valid_i,
    input lcr_st_done_t [1:0] st_done_i,
    input logic               op_done_valid_i,
    input lcr_op_done_t       op_done_i,

    output rob_idx_t              rob_head_o,
    output logic            [2:0] commit_lq_cnt_o,
    output logic            [1:0] commit_sq_cnt_o,
    input  logic                  head_fault_valid_i,
    input  lcr_head_fault_t       head_fault_i,
    input  logic                  nonspec_req_i,
    input  rob_idx_t              nonspec_rob_idx_i,
    output logic                  nonspec_gnt_o,

    output logic     flush_valid_o,
    output rob_idx_t flush_rob_idx_o,
    input  logic     ordrep_valid_i,
    input  rob_idx_t ordrep_rob_idx_i,

    output logic        sfence_valid_o,
    output lcr_sfence_t sfence_o,
    input  logic        sfence_done_i,

    output logic idle_o
);

  localparam int ROB_LIMIT = 224;  // live entries, kept below 256 so ages stay unambiguous

  // ENTRIES
  typedef class rob_vinfo;
  class rob_entry;
    int unsigned inst;
    ref_op op;
    bit wrong_path;
    bit killed;
    longint unsigned kill_edge;
    longint unsigned dispatch_edge;
    bit is_lq;
    bit is_sq;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    bit poison_base;
    bit poison_data;
    longint unsigned ready_edge;
    bit ld_issued;
    bit sta_issued;
    bit std_issued;
    longint unsigned issue_edge;
    longint unsigned sta_issue_edge;
    longint unsigned st_done_edge;
    bit wb_done;
    longint unsigned wb_edge;  // last writeback, voided or not
    bit wb_fault;
    bit wb_poison;
    longint unsigned wb_data;
    bit st_done;
    bit st_fault;
    bit op_done;
    bit op_fault;
    bit nonspec_granted;
    bit nonspec_asked;
    longint unsigned grant_edge;
    longint unsigned done_edge;
    longint unsigned op_data;
    bit op_poison;
    longint unsigned left_at_grant;  // last edge the reserved line left the L1, seen at the grant
    longint unsigned left_at_done;
    bit interrupt_waiting;
    rob_vinfo vec;
  endclass

  typedef struct {
    longint unsigned edge_at;
    rob_idx_t rob_idx;
    int unsigned inst;
  } wake_t;

  rob_entry rob[256];
  rob_idx_t head;
  rob_idx_t tail;
  rob_idx_t prev_head;
  int next_seq;
  int unsigned inst_counter;
  int dispatch_count[int];
  wake_t wake_queue[LD_PIPES][$];
  rob_idx_t last_wb_rob_idx[LD_PIPES];  // writeback of the cycle before, for the late cancel
  bit last_wb_clean[LD_PIPES];
  longint unsigned last_wb_edge[LD_PIPES];

  // LQ and SQ index prediction
  int lq_tail;
  int sq_tail;
  int lq_live;

  // Wrong path and flush state
  bit on_wrong_path;
  rob_idx_t wrong_path_start;
  longint unsigned wrong_path_resolve;
  int ordrep_pending;
  longint unsigned load_not_before[int];  // first pick cycle of a timed load, by position
  rob_idx_t ordrep_idx;
  longint unsigned ordrep_edge;

  // Directed flush for tests: once the wakeup of one op is sampled, flush from another
  ref_op hook_wakeup_op;
  ref_op hook_flush_op;
  bit hook_fire;
  longint unsigned hook_flushes;

  // Directed interrupt for tests: flush an op a set number of cycles after it becomes the head, without
  // granting it or trapping on its fault meanwhile
  ref_op head_flush_op;
  int head_flush_delay;
  int head_flush_wait;
  longint unsigned head_flushes;
  bit keep_poison = 0;  // an op dispatched again carries the poison of its first dispatch

  // Offered dispatch group, held until accepted
  bit group_valid;
  lcr_disp_t [DISPATCH_W-1:0] group_disp;
  rob_entry group_entries[$];
  rob_idx_t group_tail;
  int group_next_seq;
  bit group_wrong_path;

  // Offered issue, held until accepted or killed
  rob_entry ld_offer[LD_PIPES];
  rob_entry sta_offer;
  rob_entry std_offer;

  bit [1:0] flush_history;  // flushes driven at the last two edges, newest in bit 0

  // SFENCE.VMA and non-speculative grant
  bit sfence_sent;
  int nonspec_wait;
  bit grant_stale = 0;  // also grant a request that names no ungranted head, once per raised request
  bit request_answered;  // granted, and the request not yet seen low since
  longint unsigned stale_grants;

  // Mispredict flushes of younger ops while the head asks for its grant or holds it, or waits as a fence.
  // The knob also lets a wrong path resolve over a granted head and a grant go out in the cycle of a younger
  // flush. Its draws are made only above zero, so other tests keep their streams.
  int flush_behind_grant_pct = 0;  // chance per cycle
  longint unsigned flushes_behind_grant[K_VSTORE+1];  // by the head's kind
  longint unsigned flushes_before_grant[K_VSTORE+1];  // of those, while the head asks
  longint unsigned flushes_before_done[K_VSTORE+1];  // after the grant and before the head's completion
  longint unsigned flushes_at_commit[K_VSTORE+1];  // and in the cycle of its commit
  longint unsigned resolves_behind_grant;
  longint unsigned grants_in_flush;

  // Statistics
  longint unsigned loads_committed;
  longint unsigned stores_committed;
  longint unsigned cancels;
  longint unsigned late_cancels;
  longint unsigned wakeups;
  longint unsigned traps;
  longint unsigned flushes;
  longint unsigned ordreps;
  longint unsigned ordrep_flushes;
  longint unsigned last_commit_edge;
  longint unsigned load_values[int];  // committed load values by program_ops position
  bit committed[int];  // program_ops positions that committed
  bit pte_words[longint unsigned];  // PTE doublewords by PA/8 whose stores remap a page
  bit remapped;  // such a store committed after the last SFENCE.VMA
  int trap_cause[int];  // trap cause and tval by program_ops position
  longint unsigned trap_tval[int];

  // Committed store lines awaiting their drain, with the edge of the last store
  longint unsigned pending_lines[longint unsigned];

  `include "lsu_rob_vec.svh"

  function automatic bit is_lq_kind(ref_kind_e kind);
    return kind == K_LOAD || kind == K_VLOAD;
  endfunction

  function automatic bit is_sq_kind(ref_kind_e kind);
    return kind inside {K_STORE, K_FENCE, K_LR, K_SC, K_AMO, K_VSTORE};
  endfunction

  function automatic int live_count();
    return int'(rob_idx_t'(tail - head));
  endfunction

  function automatic bit older(rob_idx_t a, rob_idx_t b);
    return rob_idx_t'(a - head) < rob_idx_t'(b - head);
  endfunction

  // An event may name a live entry, or one killed by a flush of the last two edges, because the LSU applies a
  // flush one cycle after it is driven.
  // Returns 1 for live, 0 for just killed, and flags every other case.
  function automatic int entry_state(rob_idx_t idx, string what);
    rob_entry entry = rob[idx];
    if (entry == null) begin
      fail($sformatf("%s for ROB index %0d, which holds no operation", what, idx));
      return -1;
    end
    if (entry.killed) begin
      if (entry.kill_edge + 2 >= cycle) return 0;
      fail($sformatf("%s for ROB index %0d, killed at cycle %0d", what, idx, entry.kill_edge));
      return -1;
    end
    // A re-dispatched op can take the index of a killed one two cycles after the flush, so a late event
    // for the killed op lands here.
    if (entry.dispatch_edge == cycle) begin
      fail($sformatf("%s for ROB index %0d in the cycle of its dispatch", what, idx));
      return -1;
    end
    return 1;
  endfunction

  // FLUSH
  function automatic void kill_from(rob_idx_t idx);
    int oldest_lq = -1;
    int oldest_sq = -1;
    int oldest_seq = -1;
    rob_entry killed_entries[$];
    for (rob_idx_t i = idx; i != tail; i++) begin
      rob_entry entry = rob[i];
      if (entry == null || entry.killed) continue;
      killed_entries.push_back(entry);
      entry.killed = 1;
      entry.kill_edge = cycle;
      if (entry.is_lq) begin
        lq_live--;
        if (oldest_lq < 0) oldest_lq = entry.lq_idx;
      end
      if (entry.is_sq && oldest_sq < 0) oldest_sq = entry.sq_idx;
      if (!entry.wrong_path && entry.op.kind != K_NOP && oldest_seq < 0) oldest_seq = entry.op.seq;
    end
    if (oldest_lq >= 0) lq_tail = oldest_lq;
    if (oldest_sq >= 0) sq_tail = oldest_sq;
    if (oldest_seq >= 0) next_seq = oldest_seq;
    vec_kill(killed_entries);
    tail = idx;
    for (int p = 0; p < LD_PIPES; p++)
    if (ld_offer[p] != null && ld_offer[p].killed) ld_offer[p] = null;
    if (sta_offer != null && sta_offer.killed) sta_offer = null;
    if (std_offer != null && std_offer.killed) std_offer = null;
    if (on_wrong_path && !older(wrong_path_start, idx)) on_wrong_path = 0;
    group_valid = 0;
    // A flush of younger ops leaves an ordering replay of an older load pending.
    if (ordrep_pending && !older(ordrep_idx, idx)) ordrep_pending = 0;
    flushes++;
  endfunction

  // ISSUE CANDIDATES
  function automatic bit overlaps(ref_op a, ref_op b);
    longint unsigned a_lo = a.va();
    longint unsigned b_lo = b.va();
    return a_lo < b_lo + b.bytes() && b_lo < a_lo + a.bytes();
  endfunction

  // A store-load report names a load whose first issue came at least three cycles before the
  // completion of an older store to one of its lines. A load-load report comes with the writeback of
  // an older load of one of its lines.
  function automatic bit lines_meet(ref_op a, ref_op b);
    longint unsigned a_first = a.va() >> 6;
    longint unsigned a_last = (a.va() + a.bytes() - 1) >> 6;
    longint unsigned b_first = b.va() >> 6;
    longint unsigned b_last = (b.va() + b.bytes() - 1) >> 6;
    return (a_first <= b_last && b_first <= a_last) || pa_lines_meet(a, b);
  endfunction

  // Two VAs can name one physical line, so the lines are also compared as the model translates them.
  function automatic bit pa_lines_meet(ref_op a, ref_op b);
    ref_result_t a_result = model.evaluate(a);
    ref_result_t b_result = model.evaluate(b);
    longint unsigned a_lines[2];
    longint unsigned b_lines[2];
    if (a_result.fault || b_result.fault) return 0;
    a_lines[0] = a_result.pa >> 6;
    a_lines[1] = (a_result.split_at != 0) ? a_result.pa_high >> 6 : a_lines[0];
    b_lines[0] = b_result.pa >> 6;
    b_lines[1] = (b_result.split_at != 0) ? b_result.pa_high >> 6 : b_lines[0];
    foreach (a_lines[i]) foreach (b_lines[j]) if (a_lines[i] == b_lines[j]) return 1;
    return 0;
  endfunction

  // Until SFENCE.VMA commits after a PTE store, the LSU may still translate with the old mapping, so
  // two ops then count as meeting when their lines have the same offset in a page.
  function automatic bit ops_meet(ref_op a, ref_op b);
    return lines_meet(a, b) || (remapped && ((a.va() ^ b.va()) & 64'hfc0) == 0);
  endfunction

  function automatic bit ordrep_explained(rob_idx_t idx);
    for (rob_idx_t i = head; i != idx; i++) begin
      rob_entry entry = rob[i];
      // A vector load reports from its accesses and a granted vector store from its CSB writes, each
      // before its op_done, and only for a load of a line that one of its active elements reaches.
      if (entry != null && !entry.killed && entry.vec != null && entry.vec.issued && !entry.vec.done &&
          (!entry.is_sq || entry.nonspec_granted) && vec_meets_load(
              entry.vec, rob[idx].op
          ))
        return 1;
      if (entry == null || entry.killed || !ops_meet(entry.op, rob[idx].op)) continue;
      if (entry.op.kind == K_STORE && entry.sta_issued &&
          (!entry.st_done || entry.st_done_edge >= rob[idx].issue_edge + 3))
        return 1;
      // An SC or AMO completes on op_done instead, so any one whose address issued is accepted.
      if (entry.op.kind inside {K_SC, K_AMO} && entry.sta_issued) return 1;
      // An LR's read runs the load-load check of its line, between its grant and its op_done.
      if (entry.op.kind == K_LR && entry.nonspec_granted &&
          (!entry.op_done || entry.done_edge == cycle))
        return 1;
      for (int p = 0; p < LD_PIPES; p++)
      if (entry.op.kind == K_LOAD && wb_valid_i[p] && wb_i[p].rob_idx == i) return 1;
      // The load-load report may come in the cycle after the older load's writeback.
      if (entry.op.kind == K_LOAD && entry.ld_issued && entry.wb_edge != 0 && entry.wb_edge + 1 == cycle)
        return 1;
      // Each half of an older split load reports when it completes, before the load writes back.
      if (entry.op.kind == K_LOAD && entry.ld_issued && !entry.wb_done &&
          (entry.op.va() & 64'h3f) + entry.op.bytes() > 64)
        return 1;
    end
    return 0;
  endfunction

  // A timed load waits its gap after the address issue of each older overlapping store. The wait is
  // kept with the load, because the store can commit before the load is picked.
  function automatic void timed_loads_after(rob_entry store_entry);
    bit younger = 0;
    for (rob_idx_t i = head; i != tail; i++) begin
      rob_entry entry = rob[i];
      if (entry == store_entry) younger = 1;
      if (!younger || entry == null || entry.killed || entry.op.kind != K_LOAD) continue;
      if (!load_gap_of.exists(entry.op.seq) || !overlaps(store_entry.op, entry.op)) continue;
      // A load picked in one cycle issues in the next.
      if (!load_not_before.exists(
              entry.op.seq
          ) || load_not_before[entry.op.seq] < cycle + load_gap_of[entry.op.seq] - 1)
        load_not_before[entry.op.seq] = cycle + load_gap_of[entry.op.seq] - 1;
    end
  endfunction

  // A load timed at gap 0 is offered in the cycle in which its store's address is offered.
  function automatic rob_entry pick_with_store(int port, rob_entry store_entry);
    bit younger = 0;
    for (rob_idx_t i = head; i != tail; i++) begin
      rob_entry entry = rob[i];
      if (entry == store_entry) younger = 1;
      if (!younger || entry == null || entry.killed || entry.op.kind != K_LOAD || entry.ld_issued)
        continue;
      if (entry == ld_offer[0] || entry == ld_offer[1] || entry.ready_edge > cycle) continue;
      if (!load_gap_of.exists(entry.op.seq) || load_gap_of[entry.op.seq] != 0) continue;
      if (load_pipe_of.exists(entry.op.seq) && load_pipe_of[entry.op.seq] != port) continue;
      if (overlaps(store_entry.op, entry.op)) return entry;
    end
    return null;
  endfunction

  function automatic bit load_may_issue(rob_idx_t idx);
    bit timed = load_gap_of.exists(rob[idx].op.seq);
    if (!hold_loads_for_stores && !timed) return 1;
    for (rob_idx_t i = head; i != idx; i++) begin
      rob_entry entry = rob[i];
      if (entry == null || entry.killed || !(entry.op.kind inside {K_STORE, K_SC, K_AMO})) continue;
      if (!overlaps(entry.op, rob[idx].op)) continue;
      if (!entry.sta_issued) return 0;
    end
    if (timed && load_not_before.exists(
            rob[idx].op.seq
        ) && cycle < load_not_before[rob[idx].op.seq])
      return 0;
    return 1;
  endfunction

  // A store held for a younger load issues its address a set number of cycles after that load's first
  // issue, so the load is further down its pipe when the store's ordering search comes.
  function automatic bit store_may_issue(rob_entry store_entry);
    int load_seq = store_after_load_of[store_entry.op.seq];
    int gap = store_gap_of.exists(store_entry.op.seq) ? store_gap_of[store_entry.op.seq] : 0;
    for (rob_idx_t i = head; i != tail; i++) begin
      rob_entry entry = rob[i];
      if (entry == null || entry.killed || entry.op.seq != load_seq) continue;
      return entry.ld_issued && cycle >= entry.issue_edge + gap;
    end
    // The load has left the ROB or is being dispatched again after a flush.
    return committed.exists(load_seq);
  endfunction

  function automatic rob_entry pick(int port);
    rob_entry candidates[$];
    for (rob_idx_t i = head; i != tail; i++) begin
      rob_entry entry = rob[i];
      if (entry == null || entry.killed || entry.ready_edge > cycle) continue;
      case (port)
        0, 1: begin
          if (entry.op.kind != K_LOAD || entry.ld_issued) continue;
          if (entry == ld_offer[0] || entry == ld_offer[1]) continue;
          if (load_pipe_of.exists(entry.op.seq) && load_pipe_of[entry.op.seq] != port) continue;
          if (!load_may_issue(i)) continue;
        end
        2: begin
          if (!(entry.op.kind inside {K_STORE, K_LR, K_SC, K_AMO}) || entry.sta_issued) continue;
          if (store_after_load_of.exists(entry.op.seq) && !store_may_issue(entry)) continue;
        end
        default:
        if (!(entry.op.kind inside {K_STORE, K_SC, K_AMO}) || entry.std_issued || !data_ready(
                entry
            ) || entry.ready_edge + entry.op.data_delay > cycle)
          continue;
      endcase
      candidates.push_back(entry);
      if (candidates.size() >= 8) break;
    end
    if (candidates.size() == 0) return null;
    return candidates[$urandom%candidates.size()];
  endfunction

  // WRONG-PATH OPERATIONS
  function automatic ref_op wrong_path_op();
    ref_op op;
    int pick_seq;
    if (program_ops.size() == 0) return null;
    pick_seq = urange(0, program_ops.size() - 1);
    op = program_ops[pick_seq].copy();
    op.seq = -1;
    if (op.kind != K_LOAD && op.kind != K_STORE) op.kind = K_LOAD;
    if (chance(40)) op.kind = (op.kind == K_LOAD) ? K_STORE : K_LOAD;
    op.data = {$urandom, $urandom};
    op.gap = 0;
    op.issue_delay = -1;
    return op;
  endfunction

  // DISPATCH GROUP
  function automatic lcr_disp_t disp_fields(rob_entry entry, rob_idx_t idx);
    lcr_disp_t disp = '0;
    if (entry.vec != null) return vec_disp_fields(entry, idx);
    disp.valid = 1;
    disp.rob_idx = idx;
    disp.size = entry.op.size;
    disp.zero_ext = entry.op.zero_ext;
    case (entry.op.kind)
      K_LOAD:  disp.op = OP_LOAD;
      K_STORE: disp.op = OP_STORE;
      K_LR, K_SC, K_AMO: begin
        disp.op  = (entry.op.kind == K_LR) ? OP_LR : (entry.op.kind == K_SC) ? OP_SC : OP_AMO;
        disp.amo = entry.op.amo;
        disp.aq  = entry.op.aq;
        disp.rl  = entry.op.rl;
      end
      default: begin
        disp.op = OP_FENCE;
        disp.fence_pred = entry.op.pred;
        disp.fence_succ = entry.op.succ;
        disp.fence_tso = entry.op.tso;
        disp.fence_i = entry.op.fence_i;
      end
    endcase
    return disp;
  endfunction

  function automatic rob_entry new_entry(ref_op op, bit wrong_path);
    rob_entry entry = new();
    entry.op = op;
    entry.wrong_path = wrong_path;
    entry.is_lq = is_lq_kind(op.kind);
    entry.is_sq = is_sq_kind(op.kind);
    if (!wrong_path) begin
      int count = dispatch_count.exists(op.seq) ? dispatch_count[op.seq] : 0;
      entry.poison_base = op.base_poison && (count == 0 || keep_poison);
      entry.poison_data = op.data_poison && (count == 0 || keep_poison);
    end else begin
      entry.poison_base = chance(5);
      entry.poison_data = chance(5);
    end
    return entry;
  endfunction

  // Builds the next group from the program_ops or the wrong path, NOPs and SFENCE.VMA included.
  function automatic void build_group();
    int slot = 0;
    rob_idx_t idx = tail;
    int seq = next_seq;
    bit wrong = on_wrong_path;
    group_entries.delete();
    group_disp  = '0;
    group_valid = 0;
    if (!wrong && mispredict_pct > 0 && seq < program_ops.size() && chance(mispredict_pct))
      wrong = 1;
    while (slot < DISPATCH_W) begin
      ref_op op;
      rob_entry entry;
      rob_vinfo vinfo = null;
      if (!chance(disp_slot_pct)) begin
        slot++;
        continue;
      end
      if (stop_dispatch) op = null;
      else if (wrong) op = wrong_path_op();
      else if (seq < program_ops.size()) op = program_ops[seq];
      else op = null;
      if (op == null) break;
      if (live_count() + group_entries.size() + op.gap + 2 > ROB_LIMIT) break;
      // One vector op closes the group, so its rename sees no other allocation.
      if (vec_kind(op.kind)) begin
        ref_vop vop;
        void'($cast(vop, op));
        vinfo = vec_prepare(vop);
        if (vinfo == null) begin
          vrename_stalls++;
          break;
        end
      end
      for (int g = 0; g < op.gap; g++) begin
        ref_op nop = new();
        group_entries.push_back(new_entry(nop, wrong));
        idx++;
      end
      entry = new_entry(op, wrong);
      if (vinfo != null) entry.vec = vinfo;
      group_entries.push_back(entry);
      if (op.kind == K_SFENCE) begin
        // SFENCE.VMA takes a ROB index but no dispatch slot, and closes the group.
        idx++;
        seq++;
        break;
      end
      group_disp[slot] = disp_fields(entry, idx);
      idx++;
      if (!wrong) seq++;
      slot++;
      if (entry.vec != null) break;
    end
    if (group_entries.size() == 0) return;
    group_valid = 1;
    group_tail = idx;
    group_next_seq = seq;
    group_wrong_path = wrong;
  endfunction

  function automatic void accept_group();
    rob_idx_t idx = tail;
    int lq_k = 0;
    int sq_k = 0;
    int slot = 0;
    if (group_wrong_path && !on_wrong_path) begin
      on_wrong_path = 1;
      wrong_path_start = tail;
      wrong_path_resolve = cycle + urange(4, 60);
    end
    foreach (group_entries[i]) begin
      rob_entry entry = group_entries[i];
      entry.inst = ++inst_counter;
      entry.dispatch_edge = cycle;
      // An offer is driven in the cycle after its pick, so one edge after acceptance is issue in dispatch + 2.
      entry.ready_edge = cycle + ((entry.op.issue_delay >= 1) ? entry.op.issue_delay :
                                  (entry.op.issue_delay == 0) ? 1 : urange(1, issue_delay_max));
      if (entry.op.kind inside {K_LOAD, K_STORE, K_FENCE, K_LR, K_SC, K_AMO, K_VLOAD, K_VSTORE}) begin
        while (!group_disp[slot].valid) slot++;
        check(group_disp[slot].rob_idx == idx, "dispatch slot bookkeeping");
        slot++;
      end
      if (entry.is_lq) begin
        check(disp_lq_idx_i[lq_k] == lq_idx_t'(lq_tail), $sformatf(
              "LQ index %0d for ROB %0d, expected %0d", disp_lq_idx_i[lq_k], idx, lq_tail));
        entry.lq_idx = lq_tail;
        lq_tail = (lq_tail + 1) % LQ_DEPTH;
        lq_live++;
        lq_k++;
      end
      if (entry.is_sq) begin
        check(disp_sq_idx_i[sq_k] == sq_idx_t'(sq_tail), $sformatf(
              "SQ index %0d for ROB %0d, expected %0d", disp_sq_idx_i[sq_k], idx, sq_tail));
        entry.sq_idx = sq_tail;
        sq_tail = (sq_tail + 1) % SQ_DEPTH;
        sq_k++;
      end
      if (!entry.wrong_path && entry.op.kind != K_NOP) begin
        dispatch_count[entry.op.seq] = dispatch_count.exists(entry.op.seq) ?
            dispatch_count[entry.op.seq] + 1 : 1;
      end
      if (entry.vec != null) vec_accept(entry);
      rob[idx] = entry;
      idx++;
    end
    check(lq_live <= LQ_DEPTH, $sformatf("dispatch accepted with %0d live LQ entries", lq_live));
    tail = group_tail;
    if (!group_wrong_path) next_seq = group_next_seq;
    group_valid = 0;
  endfunction

  // COMMIT CHECKS
  function automatic bit poisoned_bytes(ref_result_t expected, int bytes, bit high);
    int first = high ? expected.split_at : 0;
    int last = (expected.split_at == 0 || high) ? bytes : expected.split_at;
    for (int b = first; b < last; b++) if (model.poisoned.exists(byte_pa(expected, b))) return 1;
    return 0;
  endfunction

  function automatic void check_load(rob_entry entry);
    ref_result_t expected = model.evaluate(entry.op);
    int bytes = entry.op.bytes();
    longint unsigned raw = entry.wb_data;
    string why;
    bit any_poisoned = 0;
    if (expected.fault) begin
      fail($sformatf(
           "%s committed, expected trap cause %0d tval %h",
           entry.op.text(),
           expected.cause,
           expected.tval
           ));
      return;
    end
    // Bytes that a committed store wrote with poisoned data can only be read with an exception.
    for (int b = 0; b < bytes; b++) any_poisoned |= model.poisoned.exists(byte_pa(expected, b));
    check(!any_poisoned, $sformatf("%s committed over poisoned store bytes", entry.op.text()));
    check(!entry.wb_poison, $sformatf("%s committed with poison", entry.op.text()));
    for (int b = 0; b < bytes; b++) begin
      if (expected.shared_mask[b]) begin
        order_check(model.check_shared(byte_pa(expected, b), raw[8*b+:8], why), $sformatf(
                    "%s: %s", entry.op.text(), why));
      end else begin
        check(raw[8*b+:8] == expected.value[8*b+:8], $sformatf(
              "%s returned %h, expected %h", entry.op.text(), entry.wb_data, expected.value));
      end
    end
    check(entry.wb_data == model.extend(raw, entry.op.size, entry.op.zero_ext), $sformatf(
          "%s returned %h, not extended", entry.op.text(), entry.wb_data));
  endfunction

  function automatic void commit_store(rob_entry entry);
    ref_result_t expected = model.evaluate(entry.op);
    if (expected.fault) begin
      fail($sformatf(
           "%s committed, expected trap cause %0d tval %h",
           entry.op.text(),
           expected.cause,
           expected.tval
           ));
      return;
    end
    checks++;
    model.apply(entry.op, expected, entry.poison_data);
    if (!expected.io) pending_lines[expected.pa>>6] = cycle;
    if (pte_words.exists(expected.pa >> 3)) remapped = 1;
  endfunction

  // Older committed stores must have left the SQ and the CSB when a W-to-R fence, FENCE.I or SFENCE.VMA
  // completes.
  // A line counts as drained once this L1 owns it in E or M with no acquire open, or once
  // it left the L1 after the last store to it committed.
  function automatic void check_drained(string what);
    if (!check_drain) begin
      pending_lines.delete();
      return;
    end
    foreach (pending_lines[line]) begin
      bit owned = dir_state(line) inside {MESI_E, MESI_M} && !acquire_open.exists(line);
      bit left = line_left_edge.exists(line) && line_left_edge[line] > pending_lines[line];
      check(owned || left, $sformatf(
            "%s done while a store to line %h may still wait", what, line << 6));
    end
    pending_lines.delete();
  endfunction

  `include "lsu_rob_amo.svh"

  // SAMPLE
  function automatic void sample_dispatch_and_issue();
    bit after_flush = flush_history[1];
    if (after_flush) check(!disp_ready_i, "dispatch ready in the cycle after a flush");

    // Killed ops may still report in this cycle, so no group may take their ROB indices yet.
    // A group of SFENCE.VMA and NOPs alone has no valid slot and needs no ready.
    if (group_valid && !flush_valid_o && !after_flush) begin
      bit any_slot = 0;
      for (int k = 0; k < DISPATCH_W; k++) any_slot |= disp_o[k].valid;
      if (disp_ready_i || !any_slot) accept_group();
    end

    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_valid_o[p] && ld_ready_i[p] && ld_offer[p] != null) begin
        ld_offer[p].ld_issued = 1;
        ld_offer[p].issue_edge = cycle;
        ld_offer[p] = null;
      end
    end
    if (sta_valid_o && sta_ready_i && sta_offer != null) begin
      sta_offer.sta_issued = 1;
      sta_offer.sta_issue_edge = cycle;
      timed_loads_after(sta_offer);
      sta_offer = null;
    end
    if (std_valid_o && std_ready_i && std_offer != null) begin
      std_offer.std_issued = 1;
      std_offer = null;
    end
    if (vop_valid_o && vop_ready_i && vop_offer != null) begin
      vop_offer.vec.issued = 1;
      vop_offer.issue_edge = cycle;
      vop_offer = null;
    end
  endfunction

  function automatic void sample_writeback();
    for (int p = 0; p < LD_PIPES; p++) begin
      wake_t expected;
      bit have_expected = 0;
      if (wake_queue[p].size() > 0 && wake_queue[p][0].edge_at + 2 < cycle) begin
        expected = wake_queue[p].pop_front();
        if (rob[expected.rob_idx] != null && rob[expected.rob_idx].inst == expected.inst &&
            !rob[expected.rob_idx].killed)
          fail($sformatf(
               "pipe %0d: wakeup of ROB %0d at cycle %0d got no writeback or cancel",
               p,
               expected.rob_idx,
               expected.edge_at
               ));
      end
      if (wake_queue[p].size() > 0 && wake_queue[p][0].edge_at + 2 == cycle) begin
        expected = wake_queue[p].pop_front();
        have_expected = 1;
      end
      check(!(wb_valid_i[p] && cancel_valid_i[p]), $sformatf(
            "pipe %0d: writeback and cancel in one cycle", p));

      // Late cancel of the writeback of the cycle before
      if (late_cancel_valid_i[p]) begin
        rob_idx_t idx = late_cancel_rob_idx_i[p];
        late_cancels++;
        if (!(last_wb_edge[p] + 1 == cycle && last_wb_rob_idx[p] == idx && last_wb_clean[p]))
          fail($sformatf(
               "pipe %0d: late cancel of ROB %0d without a clean writeback of it in the cycle before",
               p,
               idx
               ));
        else if (entry_state(idx, $sformatf("pipe %0d late cancel", p)) == 1) begin
          rob_entry entry = rob[idx];
          entry.wb_done   = 0;
          entry.wb_data   = 0;
          entry.wb_poison = 0;
          entry.wb_fault  = 0;
        end
      end

      if (cancel_valid_i[p]) begin
        cancels++;
        if (!have_expected)
          fail($sformatf("pipe %0d: cancel of ROB %0d without a wakeup", p, cancel_rob_idx_i[p]));
        else
          check(cancel_rob_idx_i[p] == expected.rob_idx, $sformatf(
                "pipe %0d: cancel of ROB %0d, wakeup two cycles earlier was ROB %0d",
                p,
                cancel_rob_idx_i[p],
                expected.rob_idx
                ));
        have_expected = 0;
      end

      if (wb_valid_i[p]) begin
        rob_idx_t idx = wb_i[p].rob_idx;
        int state = entry_state(idx, $sformatf("pipe %0d writeback", p));
        if (!have_expected)
          fail($sformatf("pipe %0d: writeback of ROB %0d without a wakeup", p, idx));
        else
          check(idx == expected.rob_idx, $sformatf(
                "pipe %0d: writeback of ROB %0d, wakeup two cycles earlier was ROB %0d",
                p,
                idx,
                expected.rob_idx
                ));
        have_expected = 0;
        last_wb_edge[p] = cycle;
        last_wb_rob_idx[p] = idx;
        last_wb_clean[p] = !wb_i[p].poison && !wb_i[p].fault;
        if (state == 1) begin
          rob_entry entry = rob[idx];
          if (entry.op.kind != K_LOAD) fail($sformatf("writeback of ROB %0d, not a load", idx));
          else begin
            check(entry.ld_issued && cycle >= entry.issue_edge + 3, $sformatf(
                  "writeback of ROB %0d earlier than three cycles after issue", idx));
            check(!entry.wb_done, $sformatf("second writeback of %s", entry.op.text()));
            check(wb_i[p].lq_idx == entry.lq_idx, $sformatf(
                  "writeback of ROB %0d names LQ %0d, dispatched to %0d",
                  idx,
                  wb_i[p].lq_idx,
                  entry.lq_idx
                  ));
            check(!wb_i[p].fault || wb_i[p].poison, $sformatf(
                  "faulting writeback of ROB %0d without poison", idx));
            if (entry.poison_base)
              check(wb_i[p].poison && !wb_i[p].fault, $sformatf(
                    "load with a poisoned base, ROB %0d: poison %b fault %b, expected 1 0",
                    idx,
                    wb_i[p].poison,
                    wb_i[p].fault
                    ));
            check_load_after_acquire(idx, wb_i[p]);
            entry.wb_done   = 1;
            entry.wb_edge   = cycle;
            entry.wb_data   = wb_i[p].data;
            entry.wb_poison = wb_i[p].poison;
            entry.wb_fault  = wb_i[p].fault;
          end
        end
      end

      if (have_expected && rob[expected.rob_idx] != null &&
          rob[expected.rob_idx].inst == expected.inst && !rob[expected.rob_idx].killed)
        fail($sformatf(
             "pipe %0d: wakeup of ROB %0d two cycles ago, no writeback or cancel",
             p,
             expected.rob_idx
             ));

      if (wakeup_valid_i[p]) begin
        rob_idx_t idx = wakeup_rob_idx_i[p];
        int state = entry_state(idx, $sformatf("pipe %0d wakeup", p));
        wakeups++;
        if (state >= 0) begin
          wake_queue[p].push_back('{cycle, idx, rob[idx].inst});
          if (state == 1 && hook_wakeup_op != null && rob[idx].op == hook_wakeup_op) begin
            hook_fire = 1;
            hook_wakeup_op = null;
          end
          if (state == 1)
            check(rob[idx].op.kind == K_LOAD && rob[idx].ld_issued, $sformatf(
                  "wakeup of ROB %0d, not an issued load", idx));
        end
      end
    end
  endfunction

  function automatic void sample_completion();
    for (int port = 0; port < 2; port++) begin
      if (st_done_valid_i[port]) begin
        rob_idx_t idx = st_done_i[port].rob_idx;
        int state = entry_state(idx, "store done");
        if (state == 1) begin
          rob_entry entry = rob[idx];
          if (entry.op.kind != K_STORE) fail($sformatf("store done for ROB %0d, not a store", idx));
          else begin
            check(!entry.st_done, $sformatf("second store done for %s", entry.op.text()));
            check(entry.sta_issued && (entry.std_issued || st_done_i[port].fault), $sformatf(
                  "store done for %s before its address and data issued", entry.op.text()));
            entry.st_done = 1;
            entry.st_done_edge = cycle;
            entry.st_fault = st_done_i[port].fault;
          end
        end
      end
    end
    if (op_done_valid_i) begin
      rob_idx_t idx = op_done_i.rob_idx;
      int state = entry_state(idx, "op done");
      if (state == 1 && rob[idx].vec != null) vec_done(rob[idx], op_done_i);
      else if (state == 1) begin
        rob_entry entry = rob[idx];
        if (entry.op.is_atomic() && op_done_i.kind == DONE_ATOMIC) atomic_done(entry, idx);
        else if (entry.op.kind != K_FENCE || op_done_i.kind != DONE_FENCE)
          fail($sformatf("op done of kind %0d for %s", op_done_i.kind, entry.op.text()));
        else begin
          check(!entry.op_done, $sformatf("second fence done for %s", entry.op.text()));
          check(idx == head || idx == prev_head, $sformatf(
                "fence done for ROB %0d away from the head %0d", idx, head));
          // Only a W-to-R fence and FENCE.I wait for the drain. W,W and FENCE.TSO leave a barrier in the CSB.
          if ((entry.op.pred[FENCE_W_BIT] && entry.op.succ[FENCE_R_BIT] && !entry.op.tso) ||
              entry.op.fence_i)
            check_drained(entry.op.text());
          entry.op_done  = 1;
          entry.op_fault = op_done_i.fault;
        end
      end
    end
    if (sfence_done_i) begin
      check(sfence_sent, "SFENCE.VMA done without a request");
      if (sfence_sent) begin
        check_drained("SFENCE.VMA");
        rob[head].op_done = 1;
        sfence_sent = 0;
      end
    end
    if (ordrep_valid_i && !ignore_ordrep) begin
      int state = entry_state(ordrep_rob_idx_i, "ordering replay");
      ordreps++;
      if (state == 1) begin
        check(rob[ordrep_rob_idx_i].op.kind == K_LOAD && rob[ordrep_rob_idx_i].ld_issued, $sformatf(
              "ordering replay of ROB %0d, not an issued load", ordrep_rob_idx_i));
        check(ordrep_explained(ordrep_rob_idx_i), $sformatf(
              "ordering replay of %s, issued at cycle %0d, with no older store address or load writeback of its lines that explains it",
              rob[ordrep_rob_idx_i].op.text(),
              rob[ordrep_rob_idx_i].issue_edge
              ));
      end
      if (state == 1 && (!ordrep_pending || older(ordrep_rob_idx_i, ordrep_idx))) begin
        ordrep_pending = 1;
        ordrep_idx = ordrep_rob_idx_i;
        ordrep_edge = cycle + urange(ordrep_delay_min, ordrep_delay_max);
      end
    end
    if (nonspec_req_i) begin
      check(nonspec_rob_idx_i == head || nonspec_rob_idx_i == prev_head, $sformatf(
            "non-speculative request for ROB %0d away from the head %0d", nonspec_rob_idx_i, head));
      if (rob[nonspec_rob_idx_i] != null && entry_state(
              nonspec_rob_idx_i, "non-speculative request"
          ) == 1)
        rob[nonspec_rob_idx_i].nonspec_asked = 1;
    end
  endfunction

  // Head that runs at the head: asking for its grant or holding it, or a fence
  function automatic bit head_runs();
    rob_entry entry = rob[head];
    if (live_count() == 0 || entry == null || entry.killed || entry.wrong_path) return 0;
    return entry.nonspec_asked || entry.nonspec_granted || entry.op.kind == K_FENCE;
  endfunction

  function automatic bit head_completed();
    rob_entry entry = rob[head];
    case (entry.op.kind)
      K_LOAD:  return entry.wb_done;
      K_STORE: return entry.st_done;
      default: return entry.op_done;
    endcase
  endfunction

  // DECIDE
  // Commits from the head, then picks at most one flush younger than the committed ops.
  function automatic void decide(output int lq_count, output int sq_count, output bit flush,
                                 output rob_idx_t flush_idx);
    rob_idx_t idx = head;
    bit trap = 0;
    bit refetch = 0;
    bit running = flush_behind_grant_pct > 0 && head_runs();
    bit running_done = running && head_completed();
    bit running_asks = running && rob[head].nonspec_asked && !rob[head].nonspec_granted;
    ref_kind_e running_kind = running ? rob[head].op.kind : K_NOP;
    lq_count = 0;
    sq_count = 0;
    flush = 0;
    flush_idx = 0;

    // Trap at the head, after a random wait where a test asks for one. A head load named by an ordering
    // replay is refetched instead, because its fault may come from a word that an older store covers. A
    // directed interrupt of the head is taken ahead of its fault.
    if (live_count() > 0 && rob[head] != null && !rob[head].killed && !rob[head].wrong_path &&
        !(ordrep_pending && ordrep_idx == head) &&
        !(head_flush_op != null && rob[head].op == head_flush_op) &&
        (rob[head].wb_fault || rob[head].st_fault || rob[head].op_fault) && head_fault_valid_i &&
        head_fault_i.rob_idx == head && trap_wait_done()) begin
      rob_entry entry = rob[head];
      ref_result_t expected = expected_of(entry);
      // A load faults with hardware error on an uncorrectable word or on poisoned store bytes, with
      // tval at the first byte of the half that found it.
      bit low_ue = ue_lines.exists(
          expected.pa >> 6
      ) || poisoned_bytes(
          expected, entry.op.bytes(), 0
      );
      bit high_ue = expected.split_at != 0 && (ue_lines.exists(
          expected.pa_high >> 6
      ) || poisoned_bytes(
          expected, entry.op.bytes(), 1
      ));
      longint unsigned boundary = entry.op.va() + expected.split_at;
      if (entry.vec != null) vec_trap(entry);
      else if (!expected.fault && head_fault_i.cause == CAUSE_HW_ERROR && (low_ue || high_ue))
        check(
            entry.op.is_atomic() ? head_fault_i.tval == 0 :
                ((low_ue && head_fault_i.tval == entry.op.va()) ||
                 (high_ue && head_fault_i.tval == boundary)),
            $sformatf(
            "%s trapped on an uncorrectable error with tval %h", entry.op.text(), head_fault_i.tval
            ));
      else if (!expected.fault)
        fail($sformatf(
             "%s trapped with cause %0d, expected no fault", entry.op.text(), head_fault_i.cause));
      else begin
        check(head_fault_i.cause == expected.cause, $sformatf(
              "%s trapped with cause %0d, expected %0d",
              entry.op.text(),
              head_fault_i.cause,
              expected.cause
              ));
        check(head_fault_i.tval == expected.tval, $sformatf(
              "%s trapped with tval %h, expected %h",
              entry.op.text(),
              head_fault_i.tval,
              expected.tval
              ));
      end
      if (entry.op.is_atomic()) atomic_trapped(entry, expected);
      trap_cause[entry.op.seq] = head_fault_i.cause;
      trap_tval[entry.op.seq]  = head_fault_i.tval;
      traps++;
      kill_from(head);
      next_seq = entry.op.seq + 1;
      last_commit_edge = cycle;
      flush = 1;
      flush_idx = head;
      return;
    end
    if (head_fault_valid_i) begin
      check(head_fault_i.rob_idx == head || head_fault_i.rob_idx == prev_head, $sformatf(
            "fault reported for ROB %0d, head is %0d", head_fault_i.rob_idx, head));
      if (rob[head_fault_i.rob_idx] != null && entry_state(
              head_fault_i.rob_idx, "head fault report"
          ) == 1)
        vec_check_report(rob[head_fault_i.rob_idx]);
    end

    // Wrong path reaching the head, or its branch resolving
    if (live_count() > 0 && rob[head] != null && !rob[head].killed && rob[head].wrong_path) begin
      kill_from(head);
      flush = 1;
      flush_idx = head;
      return;
    end
    if (on_wrong_path && live_count() > 0 && cycle >= wrong_path_resolve) begin
      bit granted = rob[head] != null && rob[head].nonspec_granted;
      if (!granted || flush_behind_grant_pct > 0) begin
        if (granted) resolves_behind_grant++;
        kill_from(wrong_path_start);
        flush = 1;
        flush_idx = wrong_path_start;
        return;
      end
    end

    if (interrupt_at_head(flush_idx)) begin
      flush = 1;
      return;
    end

    // In-order commit
    while (idx != tail) begin
      rob_entry entry = rob[idx];
      bit take = 0;
      if (entry == null || entry.killed || entry.wrong_path) break;
      // A load named by an ordering replay is refetched, never committed.
      if (ordrep_pending && idx == ordrep_idx) break;
      case (entry.op.kind)
        K_NOP: take = 1;
        // A writeback in cycle w can still be voided by a late cancel in w+1, which is sampled one step
        // later. The commit count goes out a cycle after the step, in w+2 at the earliest.
        K_LOAD:
        take = entry.wb_done && cycle >= entry.wb_edge + 1 && !entry.wb_fault &&
            lq_count < COMMIT_LQ_W;
        K_STORE: take = entry.st_done && !entry.st_fault && sq_count < COMMIT_SQ_W;
        K_FENCE, K_LR, K_SC, K_AMO:
        take = entry.op_done && !entry.op_fault && sq_count < COMMIT_SQ_W;
        K_SFENCE: take = entry.op_done;
        K_VLOAD: take = entry.op_done && !entry.op_fault && lq_count < COMMIT_LQ_W;
        K_VSTORE: take = entry.op_done && !entry.op_fault && sq_count < COMMIT_SQ_W;
        default: take = 0;
      endcase
      if (!take) break;
      if (entry.op.kind != K_NOP && !chance(commit_width_pct) && idx != head) break;
      case (entry.op.kind)
        K_LOAD: begin
          check_load(entry);
          load_values[entry.op.seq] = entry.wb_data;
          lq_count++;
          lq_live--;
          loads_committed++;
        end
        K_STORE: begin
          resolve_data(entry);
          commit_store(entry);
          sq_count++;
          stores_committed++;
        end
        K_FENCE: sq_count++;
        K_VLOAD: begin
          vec_commit(entry);
          lq_count++;
          lq_live--;
        end
        K_VSTORE: begin
          vec_commit(entry);
          sq_count++;
        end
        K_LR, K_SC, K_AMO: begin
          check_atomic(entry);
          sq_count++;
        end
        default: ;
      endcase
      if (entry.op.kind != K_NOP) last_commit_edge = cycle;
      if (entry.op.seq >= 0) committed[entry.op.seq] = 1;
      if (entry.op.kind == K_SFENCE) remapped = 0;
      refetch = entry.op.kind == K_SFENCE || (entry.op.kind == K_FENCE && entry.op.fence_i) ||
          entry.interrupt_waiting;
      rob[idx] = null;
      idx++;
      if (refetch) break;
    end
    head = idx;

    // Younger ops may have translated or fetched before SFENCE.VMA or FENCE.I took effect.
    if (refetch) begin
      kill_from(head);
      flush = 1;
      flush_idx = head;
      return;
    end

    // Directed interrupt at the head
    if (head_flush_op != null && live_count() > 0 && rob[head] != null && !rob[head].killed &&
        rob[head].op == head_flush_op) begin
      if (head_flush_wait < 0) head_flush_wait = head_flush_delay;
      if (head_flush_wait == 0) begin
        head_flush_op   = null;
        head_flush_wait = -1;
        head_flushes++;
        kill_from(head);
        flush = 1;
        flush_idx = head;
        return;
      end
      head_flush_wait--;
    end

    // A flush that a test asks for, then ordering replay and random flushes of real ops
    if (flush_request) begin
      for (rob_idx_t i = head; i != tail; i++) begin
        if (rob[i] == null || rob[i].killed || rob[i].wrong_path || rob[i].op.seq != flush_request_seq)
          continue;
        flush_request = 0;
        kill_from(i);
        flush = 1;
        flush_idx = i;
        return;
      end
    end
    if (ordrep_pending && cycle >= ordrep_edge) begin
      ordrep_pending = 0;
      if (rob[ordrep_idx] != null && !rob[ordrep_idx].killed &&
          rob_idx_t'(ordrep_idx - head) < rob_idx_t'(tail - head)) begin
        kill_from(ordrep_idx);
        ordrep_flushes++;
        flush = 1;
        flush_idx = ordrep_idx;
        return;
      end
    end
    if (hook_fire) begin
      hook_fire = 0;
      for (rob_idx_t i = head; i != tail; i++) begin
        if (rob[i] != null && !rob[i].killed && rob[i].op == hook_flush_op) begin
          kill_from(i);
          hook_flushes++;
          flush = 1;
          flush_idx = i;
          return;
        end
      end
    end
    // The head that ran may have committed in this cycle, and then the flush may start at the new head.
    if (running && live_count() > (head == prev_head) && chance(flush_behind_grant_pct)) begin
      rob_idx_t first = head + rob_idx_t'(head == prev_head);
      rob_idx_t target = first + rob_idx_t'(urange(0, int'(rob_idx_t'(tail - first)) - 1));
      if (rob[target] != null && !rob[target].killed) begin
        flushes_behind_grant[running_kind]++;
        if (running_asks) flushes_before_grant[running_kind]++;
        else if (!running_done) flushes_before_done[running_kind]++;
        if (head != prev_head) flushes_at_commit[running_kind]++;
        kill_from(target);
        flush = 1;
        flush_idx = target;
        return;
      end
    end
    if (flush_real_pct > 0 && live_count() > 1 && chance(flush_real_pct)) begin
      rob_idx_t target = head + rob_idx_t'(urange(0, live_count() - 1));
      if (rob[target] != null && !rob[target].killed && !(rob[head] != null &&
                                                          rob[head].nonspec_granted)) begin
        kill_from(target);
        flush = 1;
        flush_idx = target;
      end
    end
  endfunction

  task automatic step();
    int lq_count;
    int sq_count;
    bit flush;
    rob_idx_t flush_idx;
    lcr_disp_t [DISPATCH_W-1:0] disp_drive;
    bit sfence_pulse = 0;
    bit grant = 0;

    sample_dispatch_and_issue();
    sample_writeback();
    sample_completion();
    prev_head = head;
    decide(lq_count, sq_count, flush, flush_idx);

    // SFENCE.VMA at the head
    if (!flush && head == prev_head && live_count() > 0 && rob[head] != null && !rob[head].killed &&
        rob[head].op.kind == K_SFENCE && !rob[head].op_done && !sfence_sent) begin
      sfence_pulse = 1;
      sfence_sent  = 1;
    end

    // Non-speculative grant, also in the cycle of a flush of younger ops where the knob allows it
    if (nonspec_req_i && rob[head] != null && nonspec_rob_idx_i == head &&
        (!flush || (flush_behind_grant_pct > 0 && !rob[head].killed)) &&
        !rob[head].nonspec_granted && rob[head].op != head_flush_op) begin
      if (nonspec_wait < 0) nonspec_wait = urange(0, nonspec_delay_max);
      if (nonspec_wait == 0) begin
        grant = 1;
        if (flush) grants_in_flush++;
        rob[head].nonspec_granted = 1;
        nonspec_granted_now(rob[head]);
        nonspec_wait = -1;
      end else nonspec_wait--;
    end else if (grant_stale && nonspec_req_i && !flush && !request_answered) begin
      // A ROB that grants whatever asks lets a repeated access of a done op reach the link, where a test
      // counts it.
      grant = 1;
      stale_grants++;
    end
    if (grant) request_answered = 1;
    else if (!nonspec_req_i) request_answered = 0;

    // An interrupt taken in the grant cycle flushes the op that is being granted. The LSU must void the grant,
    // and the op runs after its refetch with a grant of its own.
    if (grant && grant_flush_pct > 0 && chance(grant_flush_pct)) begin
      grants_flushed[rob[head].op.kind]++;
      kill_from(head);
      flush = 1;
      flush_idx = head;
    end

    // Dispatch: a group offered in a flush cycle is ignored, so sometimes offer one there.
    disp_drive = '0;
    if (flush) begin
      if (chance(30)) begin
        build_group();
        disp_drive  = group_disp;
        group_valid = 0;
      end
    end else begin
      if (!group_valid) build_group();
      if (group_valid) disp_drive = group_disp;
    end

    // Issue
    for (int p = 0; p < LD_PIPES; p++)
      if (ld_offer[p] == null && !chance(issue_gap_pct)) ld_offer[p] = pick(p);
    if (sta_offer == null && !chance(issue_gap_pct)) sta_offer = pick(2);
    if (sta_offer != null)
      for (int p = 0; p < LD_PIPES; p++)
        if (ld_offer[p] == null) ld_offer[p] = pick_with_store(p, sta_offer);
    if (std_offer == null && !chance(issue_gap_pct)) std_offer = pick(3);
    if (vop_offer == null && !chance(vop_gap_pct)) vop_offer = vec_pick();
    vop_valid_o <= vop_offer != null;
    vop_o <= (vop_offer == null) ? '0 : vec_issue_fields(vop_offer);
    for (int p = 0; p < LD_PIPES; p++) begin
      lcr_ld_issue_t issue = '0;
      if (ld_offer[p] != null) begin
        issue.lq_idx = ld_offer[p].lq_idx;
        issue.base = ld_offer[p].op.base;
        issue.imm = ld_offer[p].op.imm;
        issue.base_poison = ld_offer[p].poison_base;
      end
      ld_valid_o[p] <= ld_offer[p] != null;
      ld_o[p] <= issue;
    end
    sta_valid_o <= sta_offer != null;
    sta_o <= (sta_offer == null) ? '0 : '{
        sq_idx: sta_offer.sq_idx,
        base: sta_offer.op.base,
        imm: sta_offer.op.imm,
        base_poison: sta_offer.poison_base
    };
    std_valid_o <= std_offer != null;
    std_o <= (std_offer == null) ? '0 : '{
        sq_idx: std_offer.sq_idx,
        data: std_data(std_offer),
        poison: std_offer.poison_data
    };

    disp_o <= disp_drive;
    rob_head_o <= prev_head;
    commit_lq_cnt_o <= 3'(lq_count);
    commit_sq_cnt_o <= 2'(sq_count);
    flush_valid_o <= flush;
    flush_rob_idx_o <= flush_idx;
    flush_history = {flush_history[0], flush};
    nonspec_gnt_o <= grant;
    sfence_valid_o <= sfence_pulse;
    sfence_o <= sfence_pulse ? rob[head].op.sfence : '0;
    idle_o <= live_count() == 0 && (next_seq >= program_ops.size() || stop_dispatch) && !group_valid;
  endtask

  // State of the head entry, for stall reports
  function automatic string head_text();
    rob_entry entry = rob[head];
    if (live_count() == 0) return "ROB empty";
    if (entry == null) return $sformatf("ROB %0d empty", head);
    return $sformatf(
        "ROB %0d %s%s: issued ld %b sta %b std %b, writeback %b fault %b, store done %b, op done %b",
        head,
        entry.wrong_path ? "wrong-path " : "",
        (entry.vec != null) ? {entry.vec.op.vtext(), entry.vec.issued ? " vop issued" : " vop not issued"} :
            entry.op.text(),
        entry.ld_issued,
        entry.sta_issued,
        entry.std_issued,
        entry.wb_done,
        entry.wb_fault,
        entry.st_done,
        entry.op_done
    );
  endfunction

  // CLOCKED MODEL
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (rob[i]) rob[i] = null;
      head = 0;
      tail = 0;
      prev_head = 0;
      next_seq = program_ops.size();
      lq_tail = 0;
      sq_tail = 0;
      lq_live = 0;
      on_wrong_path = 0;
      ordrep_pending = 0;
      hook_fire = 0;
      group_valid = 0;
      for (int p = 0; p < LD_PIPES; p++) begin
        ld_offer[p] = null;
        wake_queue[p].delete();
      end
      sta_offer = null;
      std_offer = null;
      sfence_sent = 0;
      flush_history = '0;
      nonspec_wait = -1;
      request_answered = 0;
      head_flush_wait = -1;
      pending_lines.delete();
      disp_o <= random_init ? {$urandom, $urandom, $urandom, $urandom, $urandom} : '0;
      ld_valid_o <= random_init ? 2'($urandom) : '0;
      ld_o <= random_init ? {$urandom, $urandom, $urandom} : '0;
      sta_valid_o <= random_init ? 1'($urandom) : '0;
      sta_o <= '0;
      std_valid_o <= random_init ? 1'($urandom) : '0;
      std_o <= '0;
      vec_reset();
      vop_valid_o <= random_init ? 1'($urandom) : '0;
      vop_o <= '0;
      rob_head_o <= random_init ? rob_idx_t'($urandom) : '0;
      commit_lq_cnt_o <= '0;
      commit_sq_cnt_o <= '0;
      nonspec_gnt_o <= random_init ? 1'($urandom) : '0;
      flush_valid_o <= random_init ? 1'($urandom) : '0;
      flush_rob_idx_o <= '0;
      sfence_valid_o <= '0;
      sfence_o <= '0;
      idle_o <= 0;
    end else step();
  end

endmodule
