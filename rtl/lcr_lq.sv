// Load queue with replay state, commit and flush.
module lcr_lq
  import lcr_pkg::*;
#(
    localparam int unsigned WAKE_TAG_W = 6,  // width of lcr_ld_result_t.wake_tag
    localparam int unsigned PIPE_W = $clog2(LD_PIPES),
    localparam int unsigned SRC_W = 3,  // data source bits {CSB, SQ, cache}
    localparam int unsigned COMMIT_CNT_W = $clog2(COMMIT_LQ_W + 1)
) (
    input logic clk_i,
    // The assertions read the reset in disable iff, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // DISPATCH
    input  lcr_disp_t [DISPATCH_W-1:0] disp_i,
    input  logic                       disp_fire_i,
    input  sq_idx_t   [DISPATCH_W-1:0] sq_tail_at_slot_i,
    output lq_idx_t   [DISPATCH_W-1:0] lq_alloc_idx_o,
    output logic      [DISPATCH_W-1:0] lq_alloc_valid_o,   // k-th entry allocated this cycle
    output logic      [  LQ_CNT_W-1:0] lq_free_o,

    // NEW ISSUE (L0)
    input logic    [LD_PIPES-1:0] issue_valid_i,
    input lq_idx_t [LD_PIPES-1:0] issue_lq_idx_i,

    // READ PORTS (L0)
    // The address fields serve replays only, and are read by the registered replay pick alone.
    input  lq_idx_t   [LD_PIPES-1:0] rd_idx_i,
    input  lq_idx_t   [LD_PIPES-1:0] rd_replay_idx_i,
    output rob_idx_t  [LD_PIPES-1:0] rd_rob_idx_o,
    output lcr_op_e   [LD_PIPES-1:0] rd_op_o,
    output lcr_size_e [LD_PIPES-1:0] rd_size_o,
    output logic      [LD_PIPES-1:0] rd_zero_ext_o,
    output sq_idx_t   [LD_PIPES-1:0] rd_sq_tail_o,
    output va_t       [LD_PIPES-1:0] rd_va_o,
    output pa_t       [LD_PIPES-1:0] rd_pa_o,
    output logic      [LD_PIPES-1:0] rd_pa_valid_o,
    output logic      [LD_PIPES-1:0] rd_split_high_o,  // next pass is the high half of a split load

    // ADDRESS WRITE (end of L1)
    input logic    [LD_PIPES-1:0] pa_wr_valid_i,
    input lq_idx_t [LD_PIPES-1:0] pa_wr_lq_idx_i,
    input va_t     [LD_PIPES-1:0] pa_wr_va_i,
    input pa_t     [LD_PIPES-1:0] pa_wr_pa_i,
    input logic    [LD_PIPES-1:0] pa_wr_ok_i,      // translated

    // RESULTS (L3)
    input lcr_ld_result_t [LD_PIPES-1:0] ld_result_i,
    input logic [LD_PIPES-1:0][SRC_W-1:0] ld_result_src_i,
    input sq_idx_t [LD_PIPES-1:0] ld_result_fwd_idx_i,  // youngest older store found

    // ORDERING CHECKS
    input  logic            [   LD_PIPES-1:0] l2_valid_i,
    input  lq_idx_t         [   LD_PIPES-1:0] l2_lq_idx_i,
    input  lcr_ord_search_t                   ord_st_search_i,   // store-address pipe, S2
    input  lcr_ord_search_t                   ord_vec_search_i,  // vector store accesses
    input  logic                              lr_check_valid_i,  // LR read its word, from flops
    input  logic            [LINE_ADDR_W-1:0] lr_check_line_i,
    output logic                              ordrep_valid_o,
    output rob_idx_t                          ordrep_rob_idx_o,

    // VECTOR LOAD ACCESSES
    input logic    [LD_PIPES-1:0]                  vec_l2_valid_i,
    input lq_idx_t [LD_PIPES-1:0]                  vec_l2_lq_idx_i,
    input logic    [LD_PIPES-1:0]                  vec_l3_read_i,
    input logic    [LD_PIPES-1:0][LINE_ADDR_W-1:0] vec_l3_line_i,

    // REPLAY
    input  lcr_wake_t                       wake_i,
    output lcr_replay_pick_t [LD_PIPES-1:0] replay_pick_o,

    // PROBE MARK
    input logic                   probe_mark_valid_i,
    input logic [LINE_ADDR_W-1:0] probe_mark_line_i,
    input logic                   evict_mark_valid_i,  // never with a probe mark
    input logic [LINE_ADDR_W-1:0] evict_mark_line_i,

    // COMMIT AND FLUSH
    input  rob_idx_t                    rob_head_i,
    input  logic     [COMMIT_CNT_W-1:0] commit_lq_cnt_i,
    input  logic                        flush_valid_i,
    input  rob_idx_t                    flush_rob_idx_i,
    output logic     [    LQ_DEPTH-1:0] kill_o,

    // HEAD ENTRY
    output logic     head_valid_o,
    output lq_idx_t  head_idx_o,
    output rob_idx_t head_rob_idx_o,
    output logic     head_done_o,
    output logic     head_faulted_o,

    // ENTRY STATUS
    output logic [LQ_DEPTH-1:0]            entry_issued_o,
    output logic [LQ_DEPTH-1:0]            entry_done_o,
    output logic [LQ_DEPTH-1:0]            entry_poisoned_o,
    output logic [LQ_DEPTH-1:0][SRC_W-1:0] entry_src_o,
    output logic [LQ_DEPTH-1:0]            entry_mark_o
);

  `include "lcr_assert.svh"

  localparam int unsigned LQ_SLOTS = 1 << LQ_IDX_W;

  // CONTROL STATE
  logic [LQ_DEPTH-1:0] valid_q;
  logic [LQ_DEPTH-1:0] valid_d;
  logic [LQ_DEPTH-1:0] issued_q;
  logic [LQ_DEPTH-1:0] issued_d;
  logic [LQ_DEPTH-1:0] inflight_q;  // picked or issued, no L3 result yet
  logic [LQ_DEPTH-1:0] inflight_d;
  logic [LQ_DEPTH-1:0] waiting_q;  // replay reason recorded, wake not yet seen
  logic [LQ_DEPTH-1:0] waiting_d;
  logic [LQ_DEPTH-1:0] ready_q;
  logic [LQ_DEPTH-1:0] ready_d;
  logic [LQ_DEPTH-1:0] done_q;
  logic [LQ_DEPTH-1:0] done_d;
  logic [LQ_DEPTH-1:0] pa_valid_q;
  logic [LQ_DEPTH-1:0] pa_valid_d;
  logic [LQ_DEPTH-1:0] poisoned_q;
  logic [LQ_DEPTH-1:0] poisoned_d;
  logic [LQ_DEPTH-1:0] faulted_q;
  logic [LQ_DEPTH-1:0] faulted_d;
  logic [LQ_DEPTH-1:0] mark_q;  // load-load mark from probes and evictions
  logic [LQ_DEPTH-1:0] high_half_q;  // low half of a split load done
  logic [LQ_DEPTH-1:0] high_half_d;
  logic [LQ_DEPTH-1:0] mark_d;
  logic [LQ_DEPTH-1:0][PIPE_W-1:0] pipe_q;  // last pipe used
  logic [LQ_DEPTH-1:0][PIPE_W-1:0] pipe_d;
  lcr_replay_e [LQ_DEPTH-1:0] reason_q;
  lcr_replay_e [LQ_DEPTH-1:0] reason_d;
  logic [LQ_DEPTH-1:0][WAKE_TAG_W-1:0] tag_q;
  logic [LQ_DEPTH-1:0][WAKE_TAG_W-1:0] tag_d;
  logic [LQ_DEPTH-1:0][SRC_W-1:0] src_q;
  logic [LQ_DEPTH-1:0][SRC_W-1:0] src_d;

  // ENTRY PAYLOAD
  rob_idx_t [LQ_DEPTH-1:0] rob_idx_q;
  rob_idx_t [LQ_DEPTH-1:0] rob_idx_d;
  lcr_op_e [LQ_DEPTH-1:0] op_q;
  lcr_op_e [LQ_DEPTH-1:0] op_d;
  lcr_size_e [LQ_DEPTH-1:0] size_q;
  lcr_size_e [LQ_DEPTH-1:0] size_d;
  logic [LQ_DEPTH-1:0] zero_ext_q;
  logic [LQ_DEPTH-1:0] zero_ext_d;
  sq_idx_t [LQ_DEPTH-1:0] sq_tail_q;
  sq_idx_t [LQ_DEPTH-1:0] sq_tail_d;
  va_t [LQ_DEPTH-1:0] va_q;
  va_t [LQ_DEPTH-1:0] va_d;
  pa_t [LQ_DEPTH-1:0] pa_q;
  pa_t [LQ_DEPTH-1:0] pa_d;
  sq_idx_t [LQ_DEPTH-1:0] fwd_idx_q;
  sq_idx_t [LQ_DEPTH-1:0] fwd_idx_d;

  // RING
  lq_idx_t head_q;
  logic [LQ_DEPTH-1:0] from_head_q;
  rob_idx_t head_rob_q;
  logic [DISPATCH_W-1:0][LQ_DEPTH-1:0] slot_entry;
  logic [LQ_DEPTH-1:0] alloc_mask;
  logic [LQ_DEPTH-1:0] commit_clear;
  logic [LQ_DEPTH-1:0] kill;

  lcr_lq_ring u_ring (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .disp_i         (disp_i),
      .disp_fire_i    (disp_fire_i),
      .alloc_idx_o    (lq_alloc_idx_o),
      .alloc_valid_o  (lq_alloc_valid_o),
      .free_o         (lq_free_o),
      .slot_entry_o   (slot_entry),
      .alloc_o        (alloc_mask),
      .valid_i        (valid_q),
      .rob_idx_i      (rob_idx_q),
      .rob_head_i     (rob_head_i),
      .commit_lq_cnt_i(commit_lq_cnt_i),
      .flush_valid_i  (flush_valid_i),
      .flush_rob_idx_i(flush_rob_idx_i),
      .kill_o         (kill),
      .commit_clear_o (commit_clear),
      .head_o         (head_q),
      .from_head_o    (from_head_q),
      .head_rob_idx_o (head_rob_q)
  );

  assign kill_o = kill;

  // READ VIEWS
  // Arrays read by index are padded with zero entries to a power of two, so an index past the last
  // entry reads zero in simulation and in the netlist alike.
  rob_idx_t [LQ_SLOTS-1:0] rob_idx_view;
  logic [LQ_SLOTS-1:0][$bits(lcr_op_e)-1:0] op_view;
  logic [LQ_SLOTS-1:0][$bits(lcr_size_e)-1:0] size_view;
  logic [LQ_SLOTS-1:0] zero_ext_view;
  sq_idx_t [LQ_SLOTS-1:0] sq_tail_view;
  va_t [LQ_SLOTS-1:0] va_view;
  pa_t [LQ_SLOTS-1:0] pa_view;
  logic [LQ_SLOTS-1:0] pa_valid_view;
  logic [LQ_SLOTS-1:0] valid_view;
  logic [LQ_SLOTS-1:0] done_view;
  logic [LQ_SLOTS-1:0] faulted_view;
  logic [LQ_SLOTS-1:0] high_half_view;

  assign rob_idx_view   = $bits(rob_idx_view)'(rob_idx_q);
  assign op_view        = $bits(op_view)'(op_q);
  assign size_view      = $bits(size_view)'(size_q);
  assign zero_ext_view  = $bits(zero_ext_view)'(zero_ext_q);
  assign sq_tail_view   = $bits(sq_tail_view)'(sq_tail_q);
  assign va_view        = $bits(va_view)'(va_q);
  assign pa_view        = $bits(pa_view)'(pa_q);
  assign pa_valid_view  = $bits(pa_valid_view)'(pa_valid_q);
  assign valid_view     = $bits(valid_view)'(valid_q);
  assign done_view      = $bits(done_view)'(done_q);
  assign faulted_view   = $bits(faulted_view)'(faulted_q);
  assign high_half_view = $bits(high_half_view)'(high_half_q);

  // REPLAY CONTROLLER
  logic [LQ_DEPTH-1:0] wake;
  logic [LQ_DEPTH-1:0] late_ready;
  logic [LQ_DEPTH-1:0] late_wait;
  logic [LD_PIPES-1:0] take_valid;
  lq_idx_t [LD_PIPES-1:0] take_idx;
  logic [LD_PIPES-1:0] take_ecc;
  logic [LD_PIPES-1:0] search_valid;
  lq_idx_t [LD_PIPES-1:0] search_idx;

  lcr_replay u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .head_i        (head_q),
      .valid_i       (valid_q),
      .waiting_i     (waiting_q),
      .ready_i       (ready_q),
      .reason_i      (reason_q),
      .tag_i         (tag_q),
      .rob_idx_i     (rob_idx_q),
      .pipe_i        (pipe_q),
      .kill_i        (kill),
      .wake_i        (wake_i),
      .rob_head_i    (rob_head_i),
      .result_i      (ld_result_i),
      .wake_o        (wake),
      .late_ready_o  (late_ready),
      .late_wait_o   (late_wait),
      .take_valid_o  (take_valid),
      .take_idx_o    (take_idx),
      .take_ecc_o    (take_ecc),
      .search_valid_o(search_valid),
      .search_idx_o  (search_idx),
      .replay_pick_o (replay_pick_o)
  );

  // COMMIT AND FLUSH CLEAR
  logic [LQ_DEPTH-1:0] entry_stays;

  assign entry_stays = valid_q & ~commit_clear & ~kill;

  // ENTRY UPDATE
  // Later steps override earlier ones on the same entry. Commit and kill are applied last, so a
  // write in the flush cycle to a killed entry is lost, and a freed entry keeps no status bits.
  always_comb begin
    valid_d     = entry_stays | alloc_mask;
    issued_d    = issued_q;
    inflight_d  = inflight_q;
    waiting_d   = waiting_q;
    ready_d     = ready_q;
    done_d      = done_q;
    pa_valid_d  = pa_valid_q;
    poisoned_d  = poisoned_q;
    faulted_d   = faulted_q;
    mark_d      = mark_q;
    high_half_d = high_half_q;
    pipe_d      = pipe_q;
    reason_d    = reason_q;
    tag_d       = tag_q;
    src_d       = src_q;
    rob_idx_d   = rob_idx_q;
    op_d        = op_q;
    size_d      = size_q;
    zero_ext_d  = zero_ext_q;
    sq_tail_d   = sq_tail_q;
    va_d        = va_q;
    pa_d        = pa_q;
    fwd_idx_d   = fwd_idx_q;

    // allocation
    for (int i = 0; i < LQ_DEPTH; i++) begin
      for (int s = 0; s < DISPATCH_W; s++) begin
        if (slot_entry[s][i] && !valid_q[i]) begin
          rob_idx_d[i]  = disp_i[s].rob_idx;
          op_d[i]       = disp_i[s].op;
          size_d[i]     = disp_i[s].size;
          zero_ext_d[i] = disp_i[s].zero_ext;
          sq_tail_d[i]  = sq_tail_at_slot_i[s];
        end
      end
    end

    // new issue
    for (int p = 0; p < LD_PIPES; p++) begin
      if (issue_valid_i[p]) begin
        issued_d[issue_lq_idx_i[p]]   = 1'b1;
        inflight_d[issue_lq_idx_i[p]] = 1'b1;
        mark_d[issue_lq_idx_i[p]]     = 1'b0;
        pipe_d[issue_lq_idx_i[p]]     = PIPE_W'(p);
      end
    end

    // address write
    for (int p = 0; p < LD_PIPES; p++) begin
      if (pa_wr_valid_i[p]) begin
        va_d[pa_wr_lq_idx_i[p]]       = pa_wr_va_i[p];
        pa_d[pa_wr_lq_idx_i[p]]       = pa_wr_pa_i[p];
        pa_valid_d[pa_wr_lq_idx_i[p]] = pa_wr_ok_i[p];
      end
    end

    // L3 results
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_result_i[p].valid) begin
        inflight_d[ld_result_i[p].lq_idx] = 1'b0;
        case (ld_result_i[p].outcome)
          LD_DONE: begin
            done_d[ld_result_i[p].lq_idx]     = 1'b1;
            poisoned_d[ld_result_i[p].lq_idx] = ld_result_i[p].poison;
            src_d[ld_result_i[p].lq_idx]      = ld_result_src_i[p];
            fwd_idx_d[ld_result_i[p].lq_idx]  = ld_result_fwd_idx_i[p];
          end
          LD_FAULT: begin
            done_d[ld_result_i[p].lq_idx]     = 1'b1;
            faulted_d[ld_result_i[p].lq_idx]  = 1'b1;
            poisoned_d[ld_result_i[p].lq_idx] = 1'b1;
          end
          LD_REPLAY: begin
            if (ld_result_i[p].reason == RP_SPLIT) begin
              high_half_d[ld_result_i[p].lq_idx] = 1'b1;
            end
            reason_d[ld_result_i[p].lq_idx] = ld_result_i[p].reason;
            tag_d[ld_result_i[p].lq_idx]    = ld_result_i[p].wake_tag;
          end
          default: ;
        endcase
      end
    end

    // replay results of the last cycle
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (late_ready[i]) begin
        ready_d[i] = 1'b1;
      end
      if (late_wait[i]) begin
        waiting_d[i] = 1'b1;
      end
    end

    // wake-up
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (wake[i]) begin
        waiting_d[i] = 1'b0;
        ready_d[i]   = 1'b1;
      end
    end

    // replay picks, which execute again
    // The correctable-error result decides the pick late in the cycle, so each entry takes its search
    // pick and its own result side by side and that decision selects at the end. A correctable-error
    // pass can be served from the correction buffer with bytes read before a probe, so its pick keeps
    // the mark. The search pick clears the mark even when the correctable-error result takes its slot,
    // which keeps the late decision off the marks. That load has not taken data and stays ready, so
    // no check reads the mark before it runs again and is cleared anyway.
    for (int p = 0; p < LD_PIPES; p++) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        logic search_hit;
        logic result_hit;
        search_hit = search_valid[p] && search_idx[p] == lq_idx_t'(i);
        result_hit = ld_result_i[p].valid && ld_result_i[p].lq_idx == lq_idx_t'(i);
        if (take_ecc[p] ? result_hit : search_hit) begin
          inflight_d[i] = 1'b1;
          ready_d[i]    = 1'b0;
          waiting_d[i]  = 1'b0;
        end
        if (search_hit) begin
          mark_d[i] = 1'b0;
        end
      end
    end

    // Probe and eviction marks beat the clear of a load that starts again in the same cycle. An address
    // written this cycle is compared as well, because the array does not hold it yet. Both lines are
    // compared and the valids come last, because the probe's valid is late.
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (valid_q[i] && pa_valid_q[i] &&
          ((probe_mark_valid_i && pa_q[i][PA_W-1:LINE_OFF_W] == probe_mark_line_i) ||
           (evict_mark_valid_i && pa_q[i][PA_W-1:LINE_OFF_W] == evict_mark_line_i))) begin
        mark_d[i] = 1'b1;
      end
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      if (pa_wr_valid_i[p] && pa_wr_ok_i[p] &&
          ((probe_mark_valid_i && pa_wr_pa_i[p][PA_W-1:LINE_OFF_W] == probe_mark_line_i) ||
           (evict_mark_valid_i && pa_wr_pa_i[p][PA_W-1:LINE_OFF_W] == evict_mark_line_i))) begin
        mark_d[pa_wr_lq_idx_i[p]] = 1'b1;
      end
    end

    // Entries that commit, are killed or are free start clean. The test leaves out this cycle's
    // allocation, which only takes free entries, to keep dispatch off this path.
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (!entry_stays[i]) begin
        issued_d[i]    = 1'b0;
        inflight_d[i]  = 1'b0;
        waiting_d[i]   = 1'b0;
        ready_d[i]     = 1'b0;
        done_d[i]      = 1'b0;
        pa_valid_d[i]  = 1'b0;
        poisoned_d[i]  = 1'b0;
        faulted_d[i]   = 1'b0;
        mark_d[i]      = 1'b0;
        high_half_d[i] = 1'b0;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      issued_q    <= '0;
      inflight_q  <= '0;
      waiting_q   <= '0;
      ready_q     <= '0;
      done_q      <= '0;
      pa_valid_q  <= '0;
      poisoned_q  <= '0;
      faulted_q   <= '0;
      mark_q      <= '0;
      high_half_q <= '0;
      pipe_q      <= '0;
      reason_q    <= {LQ_DEPTH{RP_NONE}};
      tag_q       <= '0;
      src_q       <= '0;
    end else begin
      valid_q     <= valid_d;
      issued_q    <= issued_d;
      inflight_q  <= inflight_d;
      waiting_q   <= waiting_d;
      ready_q     <= ready_d;
      done_q      <= done_d;
      pa_valid_q  <= pa_valid_d;
      poisoned_q  <= poisoned_d;
      faulted_q   <= faulted_d;
      mark_q      <= mark_d;
      high_half_q <= high_half_d;
      pipe_q      <= pipe_d;
      reason_q    <= reason_d;
      tag_q       <= tag_d;
      src_q       <= src_d;
    end
  end

  // Payload is read only under a valid bit.
  always_ff @(posedge clk_i) begin
    rob_idx_q  <= rob_idx_d;
    op_q       <= op_d;
    size_q     <= size_d;
    zero_ext_q <= zero_ext_d;
    sq_tail_q  <= sq_tail_d;
    va_q       <= va_d;
    pa_q       <= pa_d;
    fwd_idx_q  <= fwd_idx_d;
  end

  // ORDERING CHECKS
  lcr_ord u_ord (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .head_i             (head_q),
      .from_head_i        (from_head_q),
      .rob_head_i         (rob_head_i),
      .valid_i            (valid_q),
      .pa_valid_i         (pa_valid_q),
      .done_i             (done_q),
      .faulted_i          (faulted_q),
      .inflight_i         (inflight_q),
      .mark_i             (mark_q),
      .src_i              (src_q),
      .pa_i               (pa_q),
      .size_i             (size_q),
      .rob_idx_i          (rob_idx_q),
      .sq_tail_i          (sq_tail_q),
      .fwd_idx_i          (fwd_idx_q),
      .l2_valid_i         (l2_valid_i),
      .l2_lq_idx_i        (l2_lq_idx_i),
      .ld_result_i        (ld_result_i),
      .ld_result_src_i    (ld_result_src_i),
      .ld_result_fwd_idx_i(ld_result_fwd_idx_i),
      .vec_l2_valid_i     (vec_l2_valid_i),
      .vec_l2_lq_idx_i    (vec_l2_lq_idx_i),
      .vec_l3_read_i      (vec_l3_read_i),
      .vec_l3_line_i      (vec_l3_line_i),
      .search_i           ({ord_vec_search_i, ord_st_search_i}),
      .lr_check_valid_i   (lr_check_valid_i),
      .lr_check_line_i    (lr_check_line_i),
      .ordrep_valid_o     (ordrep_valid_o),
      .ordrep_rob_idx_o   (ordrep_rob_idx_o)
  );

  // OUTPUTS

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      rd_rob_idx_o[p]    = rob_idx_view[rd_idx_i[p]];
      rd_op_o[p]         = lcr_op_e'(op_view[rd_idx_i[p]]);
      rd_size_o[p]       = lcr_size_e'(size_view[rd_idx_i[p]]);
      rd_zero_ext_o[p]   = zero_ext_view[rd_idx_i[p]];
      rd_sq_tail_o[p]    = sq_tail_view[rd_idx_i[p]];
      rd_va_o[p]         = va_view[rd_replay_idx_i[p]];
      rd_pa_o[p]         = pa_view[rd_replay_idx_i[p]];
      rd_pa_valid_o[p]   = pa_valid_view[rd_replay_idx_i[p]];
      rd_split_high_o[p] = high_half_view[rd_replay_idx_i[p]];
    end
  end

  assign head_valid_o     = valid_view[head_q];
  assign head_idx_o       = head_q;
  assign head_rob_idx_o   = head_rob_q;
  assign head_done_o      = done_view[head_q];
  assign head_faulted_o   = faulted_view[head_q];

  assign entry_issued_o   = issued_q;
  assign entry_done_o     = done_q;
  assign entry_poisoned_o = poisoned_q;
  assign entry_src_o      = src_q;
  assign entry_mark_o     = mark_q;

  // ASSERTIONS
  `LCR_ASSERT(ready_is_idle, (ready_q & (inflight_q | waiting_q | done_q | ~valid_q)) == '0)
  `LCR_ASSERT(inflight_is_live, (inflight_q & (done_q | ~valid_q)) == '0)
  `LCR_ASSERT(waiting_is_live, (waiting_q & (inflight_q | done_q | ~valid_q)) == '0)
`ifndef LCR_SYNTHESIS
  logic [LQ_DEPTH-1:0] scalar_unfinished;  // scalar load without a clean result

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      scalar_unfinished[i] = op_q[i] == OP_LOAD && !(done_q[i] && !poisoned_q[i]);
    end
  end

  `LCR_ASSERT(commit_scalar_done, (commit_clear & scalar_unfinished) == '0)
`endif

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_assert_pipe
    `LCR_ASSERT(issue_first_pass,
                !issue_valid_i[p] || kill[issue_lq_idx_i[p]] ||
                (valid_q[issue_lq_idx_i[p]] && !issued_q[issue_lq_idx_i[p]]))
    `LCR_ASSERT(pa_write_in_flight,
                !pa_wr_valid_i[p] || kill[pa_wr_lq_idx_i[p]] || inflight_q[pa_wr_lq_idx_i[p]])
    `LCR_ASSERT(
        result_in_flight,
        !ld_result_i[p].valid || kill[ld_result_i[p].lq_idx] || inflight_q[ld_result_i[p].lq_idx])
    `LCR_ASSERT(replay_has_reason,
                !(ld_result_i[p].valid && ld_result_i[p].outcome == LD_REPLAY) ||
                ld_result_i[p].reason != RP_NONE)
    `LCR_ASSERT(take_is_ready,
                !take_valid[p] || ready_q[take_idx[p]] || late_ready[take_idx[p]] ||
                (ld_result_i[p].valid && ld_result_i[p].lq_idx == take_idx[p]))
    `LCR_COVER(result_to_killed_entry, ld_result_i[p].valid && kill[ld_result_i[p].lq_idx])
  end

  `LCR_ASSERT(
      results_differ,
      !(ld_result_i[0].valid && ld_result_i[1].valid) || ld_result_i[0].lq_idx != ld_result_i[1].lq_idx)
  `LCR_ASSERT(issues_differ,
              !(issue_valid_i[0] && issue_valid_i[1]) || issue_lq_idx_i[0] != issue_lq_idx_i[1])

  `LCR_COVER(mark_in_flight, probe_mark_valid_i && |(inflight_q & ~mark_q & mark_d))
  `LCR_ASSERT(a_one_mark, !(probe_mark_valid_i && evict_mark_valid_i))

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_cover_ecc_mark
    `LCR_COVER(mark_kept_by_ecc_pick, take_ecc[p] && mark_q[take_idx[p]])
  end

endmodule
