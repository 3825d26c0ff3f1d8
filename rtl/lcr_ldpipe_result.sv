// L3 and L4 of one load pipe: byte merge, extension, outcome, and the results of the pass.
module lcr_ldpipe_result
  import lcr_pkg::*;
  import lcr_ldpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   l3_valid_i,  // the stage holds a load
    input logic   l3_live_i,   // and no flush kills it
    input l3_op_t l3_i,

    // FLUSH
    input logic     flush_valid_i,
    input rob_idx_t flush_rob_idx_i,
    input rob_idx_t rob_head_i,

    // DATA SOURCES
    input lcr_dc_ld_data_t dc_ld_data_i,
    input logic            dc_ld_marked_i,  // served with an uncorrectable mark
    input logic            dc_mshr_wait_i,
    input miss_wake_t      dc_mshr_id_i,
    input logic            dc_mshr_busy_i,
    // The SQ and the CSB register their answers, so they are read here as they arrive.
    /* verilator lint_off UNUSEDSIGNAL */
    input lcr_fwd_rsp_t    sq_fwd_rsp_i,
    input lcr_fwd_rsp_t    csb_fwd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input xword_t          sq_fwd_data_i,
    input xword_t          io_data_i,
    input logic            io_denied_i,

    // SPLIT BUFFER
    output va_t split_va_o,

    // UNCACHED TAKE AND RELEASE
    output logic      io_take_valid_o,
    output lq_idx_t   io_take_lq_idx_o,
    output rob_idx_t  io_take_rob_idx_o,
    output pa_t       io_take_pa_o,
    output lcr_size_e io_take_size_o,
    output logic      io_release_o,

    // L3 RESULTS
    output logic          ld_cancel_valid_o,
    output rob_idx_t      ld_cancel_rob_idx_o,
    output logic          ld_wb_valid_o,
    output lcr_ld_wb_t    ld_wb_o,
    output logic          l3_done_o,            // writes back or ends a split low half
    output logic          l3_fault_o,
    output lcr_ord_load_t l4_load_o,            // load with an address in L4, from flops

    // L4 RESULTS
    output logic                 ld_late_cancel_valid_o,
    output rob_idx_t             ld_late_cancel_rob_idx_o,
    output lcr_ld_result_t       ld_result_o,
    output logic           [2:0] ld_result_src_o,
    output sq_idx_t              ld_result_fwd_idx_o,
    output lcr_err_event_t       err_event_o,               // array error on the bytes used
    output logic                 fault_wr_valid_o,
    output lq_idx_t              fault_wr_lq_idx_o,
    output lcr_cause_e           fault_wr_cause_o,
    output xword_t               fault_wr_tval_o
);

  `include "lcr_assert.svh"

  // MERGE
  fwd_bytes_t sq_view;
  byte_mask_t sq_bytes;
  byte_mask_t csb_bytes;
  byte_mask_t cache_bytes;
  logic       need_cache;
  xword_t     merged;
  xword_t     value;
  xword_t     extended;
  logic       fwd_poison;
  verdict_t   pass_verdict;
  verdict_t   l3_verdict;

  // The uncached response enters as SQ bytes that cover the load, which keeps it off the RAM path.
  always_comb begin
    sq_view.mask   = sq_fwd_rsp_i.mask;
    sq_view.data   = sq_fwd_data_i;
    sq_view.poison = sq_fwd_rsp_i.poison;
    if (l3_i.uncached) begin
      sq_view.mask   = '1;
      sq_view.data   = io_denied_i ? '0 : io_data_i;
      sq_view.poison = 1'b0;
    end
  end

  assign sq_bytes = sq_view.mask & l3_i.op.byte_mask;
  assign csb_bytes = csb_fwd_rsp_i.mask & ~sq_view.mask & l3_i.op.byte_mask;
  assign cache_bytes = l3_i.op.byte_mask & ~(sq_view.mask | csb_fwd_rsp_i.mask);
  assign need_cache = |cache_bytes;
  assign fwd_poison = (|sq_bytes && sq_view.poison) || (|csb_bytes && csb_fwd_rsp_i.poison);

  // Cache bytes, CSB bytes over them, SQ bytes over those
  always_comb begin
    for (int unsigned index = 0; index < LOAD_BYTES; index++) begin
      if (sq_view.mask[index]) begin
        merged[8*index+:8] = sq_view.data[8*index+:8];
      end else if (csb_fwd_rsp_i.mask[index]) begin
        merged[8*index+:8] = csb_fwd_rsp_i.data[8*index+:8];
      end else begin
        merged[8*index+:8] = dc_ld_data_i.data[8*index+:8];
      end
    end
  end

  // Sign or zero extension
  // The L3 fields are not reset, so the size is decoded only while the stage holds a load. The valid
  // bit joins the flops on the select side and not the data.
  always_comb begin
    extended = value;
    if (l3_valid_i) begin
      unique case (l3_i.op.size)
        SIZE_B: extended = {{(XLEN - 8) {!l3_i.op.zero_ext && value[7]}}, value[7:0]};
        SIZE_H: extended = {{(XLEN - 16) {!l3_i.op.zero_ext && value[15]}}, value[15:0]};
        SIZE_W: extended = {{(XLEN - 32) {!l3_i.op.zero_ext && value[31]}}, value[31:0]};
        SIZE_D: extended = value;
      endcase
    end
  end

  // OUTCOME
  // The RAM's decode status takes no part here. L4 voids a writeback that used a word in error. A
  // tag error replays while the cache repairs the row.
  always_comb begin
    pass_verdict = verdict(LD_DONE, RP_NONE, '0, CAUSE_NONE);
    pass_verdict.poison = fwd_poison;
    if (l3_i.early.decided) begin
      pass_verdict = l3_i.early;
    end else if (l3_i.uncached) begin
      if (io_denied_i) begin
        pass_verdict = verdict(LD_FAULT, RP_NONE, '0, CAUSE_LD_ACCESS);
      end
    end else if (sq_fwd_rsp_i.replay) begin
      pass_verdict = verdict(LD_REPLAY, RP_STORE, wake_tag_t'(sq_fwd_rsp_i.wait_idx), CAUSE_NONE);
    end else if (need_cache) begin
      if (l3_i.tag_busy) begin
        pass_verdict = verdict(LD_REPLAY, RP_TAG, '0, CAUSE_NONE);
      end else if (l3_i.tag_error) begin
        pass_verdict = verdict(LD_REPLAY, RP_TAG, '0, CAUSE_NONE);
      end else if (!l3_i.hit && dc_mshr_busy_i) begin
        pass_verdict = verdict(LD_REPLAY, RP_TAG, '0, CAUSE_NONE);
      end else if (!l3_i.hit && dc_mshr_wait_i) begin
        pass_verdict = verdict(LD_REPLAY, RP_MSHR, wake_tag_t'(dc_mshr_id_i), CAUSE_NONE);
      end else if (!l3_i.hit) begin
        pass_verdict = verdict(LD_REPLAY, RP_MSHR_FULL, '0, CAUSE_NONE);
      end else if (!l3_i.granted) begin
        pass_verdict = verdict(LD_REPLAY, RP_BANK, '0, CAUSE_NONE);
      end else if (dc_ld_marked_i) begin
        pass_verdict = verdict(LD_FAULT, RP_NONE, '0, CAUSE_HW_ERROR);
      end
    end

    // Poisoned store bytes are taken like an uncorrectable word, so a poisoned value never commits
    // without its exception.
    if (!l3_i.early.decided && pass_verdict.outcome == LD_DONE && fwd_poison) begin
      pass_verdict = verdict(LD_FAULT, RP_NONE, '0, CAUSE_HW_ERROR);
    end
  end

  // SPLIT LOADS
  // The low half parks its bytes in the pipe's split buffer and replays at once for the high half,
  // which runs on the same pipe and merges them. Only the ROB head splits, so one buffer a pipe is
  // enough. A poisoned half has already faulted, so the buffer holds clean bytes only.
  xword_t split_data_q;
  va_t split_va_q;
  logic split_low_done;
  xword_t low_shifted;
  xword_t high_shifted;
  logic [3:0] low_count;

  assign split_low_done = l3_i.op.split && !l3_i.op.split_high && !l3_i.early.decided &&
      pass_verdict.outcome == LD_DONE;

  always_ff @(posedge clk_i) begin
    if (l3_live_i && split_low_done) begin
      split_data_q <= merged;
      split_va_q   <= next_line_va(l3_i.op.va[VA_W-1:LINE_OFF_W]);
    end
  end

  assign split_va_o = split_va_q;

  assign low_shifted = split_data_q >> {l3_i.load_offset[1:0], 3'b000};
  assign high_shifted = merged << {low_count, 3'b000};
  assign low_count = 4'd8 - 4'(l3_i.load_offset);

  always_comb begin
    value = merged;
    if (l3_i.op.split_high) begin
      for (int unsigned index = 0; index < LOAD_BYTES; index++) begin
        value[8*index+:8] = (4'(index) < low_count) ? low_shifted[8*index+:8] : high_shifted[8*index+:8];
      end
    end
  end

  always_comb begin
    l3_verdict = pass_verdict;
    if (split_low_done) begin
      l3_verdict = verdict(LD_REPLAY, RP_SPLIT, '0, CAUSE_NONE);
    end
  end

  // UNCACHED TAKE AND RELEASE
  assign io_take_valid_o = l3_live_i && l3_i.io_start;
  assign io_take_lq_idx_o = l3_i.op.lq_idx;
  assign io_take_rob_idx_o = l3_i.op.rob_idx;
  assign io_take_pa_o = l3_i.op.pa;
  assign io_take_size_o = l3_i.op.size;
  assign io_release_o = l3_live_i && l3_i.uncached;

  // L3 RESULTS
  logic ram_read;

  assign ld_cancel_valid_o = l3_live_i && l3_verdict.outcome == LD_REPLAY;
  assign ld_cancel_rob_idx_o = l3_i.op.rob_idx;

  // Ops settled before L3 read no data, so their value is forced to zero.
  assign ld_wb_valid_o = l3_live_i && l3_verdict.outcome != LD_REPLAY;
  assign ld_wb_o.rob_idx = l3_i.op.rob_idx;
  assign ld_wb_o.lq_idx = l3_i.op.lq_idx;
  assign ld_wb_o.data = l3_i.early.decided ? '0 : extended;
  assign ld_wb_o.poison = l3_verdict.poison;
  assign ld_wb_o.fault = l3_verdict.outcome == LD_FAULT;

  assign l3_done_o = ld_wb_valid_o || (l3_live_i && split_low_done);
  assign l3_fault_o = l3_verdict.outcome == LD_FAULT;

  // A pass served by the buffer takes no RAM word, and its status is clear.
  assign ram_read = !l3_i.early.decided && !l3_i.uncached && !sq_fwd_rsp_i.replay && need_cache &&
      !l3_i.tag_busy && l3_i.hit && l3_i.granted && !dc_ld_marked_i;

  // L3/L4 REGISTER
  logic   l4_valid_q;
  l4_op_t l4_q;
  l4_op_t l4_d;

  always_comb begin
    l4_d.lq_idx     = l3_i.op.lq_idx;
    l4_d.rob_idx    = l3_i.op.rob_idx;
    l4_d.va         = l3_i.op.va;
    l4_d.pa         = l3_i.op.pa;
    l4_d.size       = l3_i.op.size;
    l4_d.early      = l3_i.early.decided;
    l4_d.verdict    = l3_verdict;
    l4_d.src        = {|csb_bytes, |sq_bytes && !l3_i.uncached, need_cache};
    l4_d.fwd_idx    = sq_fwd_rsp_i.wait_idx;
    l4_d.ram_read   = ram_read;
    l4_d.ce         = dc_ld_data_i.ce;
    l4_d.ue         = dc_ld_data_i.ue;
    l4_d.syndrome   = dc_ld_data_i.syndrome;
    l4_d.error_word = dc_ld_data_i.error_word;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l4_valid_q <= 1'b0;
    end else begin
      l4_valid_q <= l3_live_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l3_valid_i) begin
      l4_q <= l4_d;
    end
  end

  // L4
  // A writeback on trust that used a word in error is voided, and the pass replays with RP_ECC, as
  // does a split low half in that case. The buffer holds the words or the mark for the next pass.
  logic     l4_live;
  logic     l4_error;
  logic     l4_late;
  verdict_t l4_verdict;

  assign l4_live = l4_valid_q && !killed(l4_q.rob_idx, flush_valid_i, flush_rob_idx_i, rob_head_i);
  assign l4_error = l4_q.ram_read && (l4_q.ce || l4_q.ue);
  assign l4_late = l4_error && (l4_q.verdict.outcome == LD_DONE ||
      (l4_q.verdict.outcome == LD_REPLAY && l4_q.verdict.reason == RP_SPLIT));

  always_comb begin
    l4_verdict = l4_q.verdict;
    if (l4_late) begin
      l4_verdict = verdict(LD_REPLAY, RP_ECC, '0, CAUSE_NONE);
    end
  end

  assign ld_late_cancel_valid_o   = l4_live && l4_late && l4_q.verdict.outcome == LD_DONE;
  assign ld_late_cancel_rob_idx_o = l4_q.rob_idx;

  always_comb begin
    ld_result_o          = '0;
    ld_result_o.valid    = l4_live;
    ld_result_o.lq_idx   = l4_q.lq_idx;
    ld_result_o.outcome  = l4_verdict.outcome;
    ld_result_o.reason   = l4_verdict.reason;
    ld_result_o.wake_tag = l4_verdict.wake_tag;
    ld_result_o.cause    = l4_verdict.cause;
    ld_result_o.poison   = l4_verdict.poison;
  end

  // A pass decided before the cache has no data to check.
  assign l4_load_o.valid     = l4_valid_q && !l4_q.early;
  assign l4_load_o.lq_idx    = l4_q.lq_idx;
  assign l4_load_o.rob_idx   = l4_q.rob_idx;
  assign l4_load_o.pa        = l4_q.pa;
  assign l4_load_o.size      = l4_q.size;

  assign ld_result_src_o     = l4_q.src;
  assign ld_result_fwd_idx_o = l4_q.fwd_idx;

  assign fault_wr_valid_o    = l4_live && l4_verdict.outcome == LD_FAULT;
  assign fault_wr_lq_idx_o   = l4_q.lq_idx;
  assign fault_wr_cause_o    = l4_verdict.cause;
  assign fault_wr_tval_o     = l4_q.va;

  // Error event
  always_comb begin
    err_event_o = '0;
    err_event_o.valid = l4_live && l4_error;
    err_event_o.uncorrectable = l4_q.ue;
    err_event_o.source = ERR_SRC_LOAD;
    err_event_o.syndrome = l4_q.syndrome;
    // The log records the 8-byte word in error, the second one of a load that spans two.
    err_event_o.paddr = {
      l4_q.pa[PA_W-1:LINE_OFF_W], l4_q.pa[LINE_OFF_W-1:3] + 3'(l4_q.error_word), 3'b000
    };
  end

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^{l3_verdict.decided, l4_verdict.decided};
`endif

  `LCR_ASSERT(a_wb_or_cancel, !(ld_wb_valid_o && ld_cancel_valid_o))
  `LCR_ASSERT(a_replay_reason, ld_cancel_valid_o |-> l3_verdict.reason != RP_NONE)
  `LCR_ASSERT(a_dc_miss_kind, l3_valid_i |-> !(dc_mshr_wait_i && dc_mshr_busy_i))
  `LCR_ASSERT(a_fault_cause, fault_wr_valid_o |-> fault_wr_cause_o != CAUSE_NONE)

  // L4 follows the writeback or cancel of the cycle before
  `LCR_ASSERT(a_result_follows, ld_result_o.valid |-> $past(ld_wb_valid_o || ld_cancel_valid_o))
  `LCR_ASSERT(a_fault_was_wb, fault_wr_valid_o |-> $past
                              (ld_wb_valid_o && ld_wb_o.fault && ld_wb_o.poison))
  `LCR_ASSERT(a_late_cancel_clean, ld_late_cancel_valid_o |-> $past
                                   (ld_wb_valid_o && !ld_wb_o.poison && !ld_wb_o.fault) && $past
                                   (ld_wb_o.rob_idx) == ld_late_cancel_rob_idx_o)
  `LCR_ASSERT(a_late_cancel_ecc,
              ld_late_cancel_valid_o |-> ld_result_o.valid && ld_result_o.reason == RP_ECC)

  `LCR_COVER(c_late_cancel_ce, ld_late_cancel_valid_o && l4_q.ce)
  `LCR_COVER(c_late_cancel_ue, ld_late_cancel_valid_o && l4_q.ue)
  `LCR_COVER(c_split_low_ecc, ld_result_o.valid && l4_late && !ld_late_cancel_valid_o)
  `LCR_COVER(c_served_marked, ld_wb_valid_o && dc_ld_marked_i)
  `LCR_COVER(c_replay_tag_error, ld_cancel_valid_o && l3_verdict.reason == RP_TAG && l3_i.tag_error)

  // Uncached loads
  `LCR_ASSERT(a_take_replays, io_take_valid_o |-> ld_cancel_valid_o && l3_verdict.reason == RP_HEAD)
  `LCR_ASSERT(a_release_writes_back, io_release_o |-> ld_wb_valid_o && !need_cache)

  `LCR_COVER(c_poisoned_base,
             ld_wb_valid_o && l3_i.early.decided && ld_wb_o.poison && !ld_wb_o.fault)
  `LCR_COVER(c_split_low, ld_cancel_valid_o && l3_verdict.reason == RP_SPLIT)
  `LCR_COVER(c_split_done, ld_wb_valid_o && l3_i.op.split_high && !ld_wb_o.fault)
  `LCR_COVER(c_split_high_fault, ld_wb_valid_o && ld_wb_o.fault && l3_i.op.split_high)
  `LCR_COVER(c_page_fault, fault_wr_valid_o && fault_wr_cause_o == CAUSE_LD_PAGE)
  `LCR_COVER(c_access_fault, fault_wr_valid_o && fault_wr_cause_o == CAUSE_LD_ACCESS)
  `LCR_COVER(c_full_forward, ld_wb_valid_o && !need_cache && |sq_bytes)
  `LCR_COVER(c_three_sources, ld_wb_valid_o && need_cache && |sq_bytes && |csb_bytes)
  `LCR_COVER(c_replay_tlb, ld_cancel_valid_o && l3_verdict.reason == RP_TLB)
  `LCR_COVER(c_replay_store, ld_cancel_valid_o && l3_verdict.reason == RP_STORE)
  `LCR_COVER(c_replay_bank, ld_cancel_valid_o && l3_verdict.reason == RP_BANK)
  `LCR_COVER(c_replay_fence, ld_cancel_valid_o && l3_verdict.reason == RP_FENCE)
  `LCR_COVER(c_replay_head, ld_cancel_valid_o && l3_verdict.reason == RP_HEAD)
  `LCR_COVER(c_uncached_take, io_take_valid_o)
  `LCR_COVER(c_uncached_done, io_release_o && !ld_wb_o.fault)
  `LCR_COVER(c_uncached_denied, io_release_o && ld_wb_o.fault)

endmodule
