// Store drain lane of the data cache, from buffer line entries to array word writes.
module lcr_dc_drain
  import lcr_pkg::*;
#(
    parameter  int unsigned SLOTS  = 8,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned WORD_W = $clog2(WORDS_PER_LINE)
) (
    input logic clk_i,
    input logic rst_ni,

    // STORE BUFFER
    input  logic           req_valid_i,
    output logic           req_ready_o,
    input  lcr_drain_req_t req_i,
    output lcr_drain_rsp_t rsp_o,
    output logic           busy_o,
    input  logic           resource_event_i,  // the miss path freed something
    output logic           recheck_o,         // NEED_M given after such an event

    // PINNED LINES
    output logic [SLOTS-1:0]                  pin_valid_o,
    output logic [SLOTS-1:0][LINE_ADDR_W-1:0] pin_line_o,
    output logic [SLOTS-1:0][      WAY_W-1:0] pin_way_o,

    // CONTROL PIPE
    output logic                   check_valid_o,
    input  logic                   check_ready_i,
    output logic [     SLOT_W-1:0] check_slot_o,
    output logic [LINE_ADDR_W-1:0] check_line_o,
    input  logic                   result_valid_i,
    input  logic [     SLOT_W-1:0] result_slot_i,
    input  logic                   result_hit_i,
    input  logic [      WAY_W-1:0] result_way_i,

    // DATA ARRAY
    output logic                                rd_valid_o,
    output logic           [         SET_W-1:0] rd_set_o,
    output logic           [         WAY_W-1:0] rd_way_o,
    output logic           [        WORD_W-1:0] rd_word_o,
    input  logic                                rd_gnt_i,
    input  logic           [     WORD_CW_W-1:0] rd_data_i,
    output logic                                wr_valid_o,
    output logic           [         SET_W-1:0] wr_set_o,
    output logic           [         WAY_W-1:0] wr_way_o,
    output logic           [        WORD_W-1:0] wr_word_o,
    output logic           [     WORD_CW_W-1:0] wr_data_o,
    input  logic                                wr_gnt_i,
    input  logic           [BANKS*SUBBANKS-1:0] load_hold_i,  // RAMs the L2 ops may request
    output lcr_err_event_t                      err_event_o   // W1, old word of a partial store
);

  `include "lcr_assert.svh"

  localparam int unsigned WORD_BYTES = XLEN / 8;
  localparam int unsigned QUEUE_DEPTH = 6;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned SUB_W = $clog2(SUBBANKS);

  typedef logic [WORDS_PER_LINE-1:0] word_set_t;

  typedef struct packed {
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [WORD_W-1:0] word;
  } word_addr_t;

  // Address and bookkeeping of one word on its way to the array
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    csb_idx_t          csb_idx;
    word_addr_t        addr;
    logic              last;
  } word_tag_t;

  logic active_q;

  // SLOT STATE
  logic [SLOTS-1:0] valid_q;
  logic [SLOTS-1:0] sent_q;  // tag check issued
  logic [SLOTS-1:0] checked_q;  // tag check result in
  logic [SLOTS-1:0] hit_q;
  logic [SLOTS-1:0] passed_q;  // every word issued or response given
  logic [SLOTS-1:0] finished_q;  // response given
  logic [SLOTS-1:0] forced_q;  // an older entry of the line was refused
  logic [SLOTS-1:0] event_q;  // miss path event since accept
  logic [SLOTS-1:0] dep_q[SLOTS];  // older slots of the same line
  word_set_t todo_q[SLOTS];
  logic [WAY_W-1:0] way_q[SLOTS];
  lcr_drain_req_t [SLOTS-1:0] entry_q;
  logic [SLOT_W-1:0] tail_q;
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W-1:0] check_q;
  logic [SLOT_W-1:0] word_q;

  logic accept;
  logic [SLOTS-1:0] dep_new;
  word_set_t todo_new;
  logic check_fire;
  logic [SLOTS-1:0] finish_now;  // response given this cycle
  logic retire;

  // W0 STAGE
  logic [SLOT_W-1:0] w0_slot;
  logic w0_active;
  logic w0_hit;
  logic w0_stream;
  logic w0_respond;
  logic w0_advance;
  logic w0_partial;
  logic w0_last;
  logic w0_room;
  logic w0_hazard;
  logic [SLOTS-1:0] need_m_now;
  word_set_t w0_todo;
  logic [WORD_W-1:0] w0_word;
  logic [WORD_BYTES-1:0] w0_mask;
  word_tag_t w0_tag;

  // W1 STAGE
  logic w1_valid_q;
  word_tag_t w1_tag_q;
  xword_t w1_data_q;
  logic [WORD_BYTES-1:0] w1_mask_q;
  logic w1_partial_q;
  logic w1_poison_q;
  xword_t old_data;
  logic old_double_error;
  xword_t merged;
  logic [WORD_ECC_W-1:0] merged_check;
  logic w1_bad;

  // WRITE QUEUE
  word_tag_t queue_tag_q[QUEUE_DEPTH];  // entry 0 oldest
  word_tag_t queue_tag_d[QUEUE_DEPTH];
  logic [WORD_CW_W-1:0] queue_data_q[QUEUE_DEPTH];
  logic [WORD_CW_W-1:0] queue_data_d[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_valid_q, queue_valid_d;  // packed from entry 0
  logic [COUNT_W-1:0] queue_count_q;
  logic [COUNT_W-1:0] queue_kept;
  logic [QUEUE_DEPTH-1:0] queue_line_first;  // no older queued word of the same line
  logic [QUEUE_DEPTH-1:0] queue_preferred;
  logic [QUEUE_DEPTH-1:0] queue_free;  // preferred and on a RAM no load requests
  logic w0_reads;
  logic [QUEUE_W-1:0] wr_sel;
  word_tag_t wr_tag;
  logic wr_fire;
  logic done_now;

  // ACCEPT
  // Ready stays low until the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign req_ready_o = active_q && !valid_q[tail_q];
  assign accept = req_valid_i && req_ready_o;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      dep_new[slot] = valid_q[slot] && !finished_q[slot] && !finish_now[slot] &&
          entry_q[slot].line == req_i.line;
    end
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      todo_new[word] = |req_i.mask[word*WORD_BYTES+:WORD_BYTES];
    end
  end

  // TAG CHECK
  assign check_valid_o = valid_q[check_q] && !sent_q[check_q];
  assign check_slot_o = check_q;
  assign check_line_o = entry_q[check_q].line;
  assign check_fire = check_valid_o && check_ready_i;

  // W0 WORD SELECT
  // Slots leave W0 in arrival order, one word a cycle, lowest word first. A partial word takes the
  // read slot here.
  assign w0_slot = word_q;
  assign w0_active = valid_q[w0_slot] && checked_q[w0_slot] && !passed_q[w0_slot];
  assign w0_hit = hit_q[w0_slot] && !forced_q[w0_slot];
  assign w0_todo = todo_q[w0_slot];
  assign w0_stream = w0_active && w0_hit && w0_todo != '0;

  always_comb begin
    w0_word = '0;
    for (int word = WORDS_PER_LINE - 1; word >= 0; word--) begin
      if (w0_todo[word]) begin
        w0_word = WORD_W'(word);
      end
    end
  end

  assign w0_mask = entry_q[w0_slot].mask[w0_word*WORD_BYTES+:WORD_BYTES];
  assign w0_partial = w0_mask != '1;
  assign w0_last = (w0_todo & ~(word_set_t'(1) << w0_word)) == '0;

  always_comb begin
    w0_tag           = '0;
    w0_tag.slot      = w0_slot;
    w0_tag.csb_idx   = entry_q[w0_slot].csb_idx;
    w0_tag.addr.set  = entry_q[w0_slot].line[SET_W-1:0];
    w0_tag.addr.way  = way_q[w0_slot];
    w0_tag.addr.word = w0_word;
    w0_tag.last      = w0_last;
  end

  // A partial word must not be read while an older write to the same word is still queued, which
  // happens when two entries of one line follow each other.
  always_comb begin
    w0_hazard = w1_valid_q && w1_tag_q.addr == w0_tag.addr;
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      if (queue_valid_q[index] && queue_tag_q[index].addr == w0_tag.addr) begin
        w0_hazard = 1'b1;
      end
    end
  end

  // W1 never stalls, because the read data is only there for one cycle, so W0 waits for room.
  assign w0_room = 32'(queue_count_q) + 32'(w1_valid_q) < QUEUE_DEPTH;

  assign rd_valid_o = w0_stream && w0_partial && w0_room && !w0_hazard;
  assign rd_set_o = w0_tag.addr.set;
  assign rd_way_o = w0_tag.addr.way;
  assign rd_word_o = w0_word;
  assign w0_advance = w0_stream && w0_room && (!w0_partial || rd_valid_o && rd_gnt_i);

  // A refused entry, or one with no bytes, answers from W0. The write queue owns the response port
  // first, so W0 waits for a cycle without a last write.
  assign w0_respond = w0_active && !w0_stream && !done_now;
  assign need_m_now = w0_respond && !w0_hit ? SLOTS'(1) << w0_slot : '0;

  // W1 MERGE
  /* verilator lint_off UNUSEDSIGNAL */
  // The merge rewrites the check bits, so the corrected old ones go unused.
  logic [WORD_ECC_W-1:0] old_check;
  logic old_single_error;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_ECC_W-1:0] old_syndrome;

  lcr_ecc_dec #(
      .DATA_W(XLEN)
  ) u_dec (
      .data_i        (rd_data_i[XLEN-1:0]),
      .check_i       (rd_data_i[WORD_CW_W-1:XLEN]),
      .syndrome_o    (old_syndrome),
      .data_o        (old_data),
      .check_o       (old_check),
      .single_error_o(old_single_error),
      .double_error_o(old_double_error)
  );

  always_comb begin
    for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
      merged[byte_index*8+:8] = w1_mask_q[byte_index] ? w1_data_q[byte_index*8+:8] : old_data[byte_index*8+:8];
    end
  end

  lcr_ecc_enc #(
      .DATA_W(XLEN)
  ) u_enc (
      .data_i (merged),
      .check_o(merged_check)
  );

  // Error event of the old word
  always_comb begin
    err_event_o = '0;
    err_event_o.valid = w1_valid_q && w1_partial_q && old_syndrome != '0;
    err_event_o.uncorrectable = old_double_error;
    err_event_o.source = ERR_SRC_DRAIN;
    err_event_o.syndrome = old_syndrome;
    err_event_o.paddr = {entry_q[w1_tag_q.slot].line, w1_tag_q.addr.word, 3'b000};
  end

  // Poisoned store data and an uncorrectable old word both leave the word uncorrectable.
  assign w1_bad   = w1_poison_q || (w1_partial_q && old_double_error);

  // WRITE SELECT
  // The oldest queued word that is neither on a RAM an L2 op may take nor on the RAM W0 wants to
  // read is written, so the write slot is seldom refused. Without such a word the loads are
  // ignored, and a refused write goes ahead of them in the next cycle. With every word on the
  // read's RAM the oldest one is written and the read waits. Words of one line keep their order,
  // which keeps the last word of a slot last and the responses of one line in order.
  assign w0_reads = w0_stream && w0_partial;

  always_comb begin
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      queue_line_first[index] = 1'b1;
      for (int older = 0; older < index; older++) begin
        if (queue_valid_q[older] && queue_tag_q[older].addr.set == queue_tag_q[index].addr.set &&
            queue_tag_q[older].addr.way == queue_tag_q[index].addr.way) begin
          queue_line_first[index] = 1'b0;
        end
      end
      queue_preferred[index] = queue_valid_q[index] && queue_line_first[index] &&
          !(w0_reads && queue_tag_q[index].addr.word[BANK_W-1:0] == w0_word[BANK_W-1:0] &&
            queue_tag_q[index].addr.set[SUB_W-1:0] == w0_tag.addr.set[SUB_W-1:0]);
      queue_free[index] = queue_preferred[index] && !load_hold_i[{
        queue_tag_q[index].addr.word[BANK_W-1:0], queue_tag_q[index].addr.set[SUB_W-1:0]
      }];
    end
    wr_sel = '0;
    for (int index = QUEUE_DEPTH - 1; index >= 0; index--) begin
      if (queue_preferred[index]) begin
        wr_sel = QUEUE_W'(index);
      end
    end
    if (queue_free != '0) begin
      for (int index = QUEUE_DEPTH - 1; index >= 0; index--) begin
        if (queue_free[index]) begin
          wr_sel = QUEUE_W'(index);
        end
      end
    end
  end

  // Views padded to a power of two keep the select inside its array.
  word_tag_t queue_tag_pad[2**QUEUE_W];
  logic [WORD_CW_W-1:0] queue_data_pad[2**QUEUE_W];

  always_comb begin
    for (int index = 0; index < 2 ** QUEUE_W; index++) begin
      queue_tag_pad[index]  = '0;
      queue_data_pad[index] = '0;
      if (index < QUEUE_DEPTH) begin
        queue_tag_pad[index]  = queue_tag_q[index];
        queue_data_pad[index] = queue_data_q[index];
      end
    end
  end

  assign wr_tag = queue_tag_pad[wr_sel];
  assign wr_valid_o = queue_valid_q[0];
  assign wr_set_o = wr_tag.addr.set;
  assign wr_way_o = wr_tag.addr.way;
  assign wr_word_o = wr_tag.addr.word;
  assign wr_data_o = queue_data_pad[wr_sel];
  assign wr_fire = wr_valid_o && wr_gnt_i;
  assign done_now = wr_fire && wr_tag.last;

  // RESPONSE
  always_comb begin
    rsp_o = '0;
    if (done_now) begin
      rsp_o.valid   = 1'b1;
      rsp_o.csb_idx = wr_tag.csb_idx;
      rsp_o.status  = DRAIN_DONE;
    end else if (w0_respond) begin
      rsp_o.valid   = 1'b1;
      rsp_o.csb_idx = entry_q[w0_slot].csb_idx;
      rsp_o.status  = w0_hit ? DRAIN_DONE : DRAIN_NEED_M;
    end
  end

  // The head slot retires in the cycle of its response, so the slot is free one cycle sooner.
  always_comb begin
    finish_now = '0;
    if (done_now) begin
      finish_now[wr_tag.slot] = 1'b1;
    end
    if (w0_respond) begin
      finish_now[w0_slot] = 1'b1;
    end
  end

  assign retire = valid_q[head_q] && (finished_q[head_q] || finish_now[head_q]);

  // SLOT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      sent_q     <= '0;
      checked_q  <= '0;
      hit_q      <= '0;
      passed_q   <= '0;
      finished_q <= '0;
      forced_q   <= '0;
      event_q    <= '0;
      tail_q     <= '0;
      head_q     <= '0;
      check_q    <= '0;
      word_q     <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        dep_q[slot]  <= '0;
        todo_q[slot] <= '0;
        way_q[slot]  <= '0;
      end
    end else begin
      if (resource_event_i) begin
        event_q <= event_q | valid_q;
      end

      if (check_fire) begin
        sent_q[check_q] <= 1'b1;
        check_q <= check_q + SLOT_W'(1);
      end

      if (result_valid_i) begin
        checked_q[result_slot_i] <= 1'b1;
        hit_q[result_slot_i]     <= result_hit_i;
        way_q[result_slot_i]     <= result_way_i;
      end

      if (w0_advance) begin
        todo_q[w0_slot][w0_word] <= 1'b0;
        if (w0_last) begin
          passed_q[w0_slot] <= 1'b1;
          word_q <= word_q + SLOT_W'(1);
        end
      end

      if (w0_respond) begin
        passed_q[w0_slot] <= 1'b1;
        finished_q[w0_slot] <= 1'b1;
        word_q <= word_q + SLOT_W'(1);
      end

      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((dep_q[slot] & need_m_now) != '0) begin
          forced_q[slot] <= 1'b1;
        end
      end

      if (done_now) begin
        finished_q[wr_tag.slot] <= 1'b1;
      end

      if (retire) begin
        valid_q[head_q] <= 1'b0;
        for (int slot = 0; slot < SLOTS; slot++) begin
          dep_q[slot][head_q] <= 1'b0;
        end
        head_q <= head_q + SLOT_W'(1);
      end

      if (accept) begin
        valid_q[tail_q]    <= 1'b1;
        sent_q[tail_q]     <= 1'b0;
        checked_q[tail_q]  <= 1'b0;
        hit_q[tail_q]      <= 1'b0;
        passed_q[tail_q]   <= 1'b0;
        finished_q[tail_q] <= 1'b0;
        forced_q[tail_q]   <= (dep_new & need_m_now) != '0;
        event_q[tail_q]    <= 1'b0;
        dep_q[tail_q]      <= dep_new;
        todo_q[tail_q]     <= todo_new;
        tail_q             <= tail_q + SLOT_W'(1);
      end
    end
  end

  // Entries left unreset, valid_q guards them
  always_ff @(posedge clk_i) begin
    if (accept) begin
      entry_q[tail_q] <= req_i;
    end
  end

  // QUEUE UPDATE
  // The written word leaves, the younger ones close the gap and W1 enters behind them.
  assign queue_kept = queue_count_q - COUNT_W'(wr_fire);

  always_comb begin
    for (int index = 0; index < QUEUE_DEPTH - 1; index++) begin
      if (wr_fire && index >= int'(wr_sel)) begin
        queue_valid_d[index] = queue_valid_q[index+1];
        queue_tag_d[index]   = queue_tag_q[index+1];
        queue_data_d[index]  = queue_data_q[index+1];
      end else begin
        queue_valid_d[index] = queue_valid_q[index];
        queue_tag_d[index]   = queue_tag_q[index];
        queue_data_d[index]  = queue_data_q[index];
      end
    end
    queue_valid_d[QUEUE_DEPTH-1] = queue_valid_q[QUEUE_DEPTH-1] && !wr_fire;
    queue_tag_d[QUEUE_DEPTH-1]   = queue_tag_q[QUEUE_DEPTH-1];
    queue_data_d[QUEUE_DEPTH-1]  = queue_data_q[QUEUE_DEPTH-1];
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      if (w1_valid_q && queue_kept == COUNT_W'(index)) begin
        queue_valid_d[index] = 1'b1;
        queue_tag_d[index] = w1_tag_q;
        queue_data_d[index] = {
          merged_check ^ (w1_bad ? lcr_ecc_pkg::ECC72_POISON_CHECK : '0), merged
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q    <= 1'b0;
      queue_valid_q <= '0;
      queue_count_q <= '0;
    end else begin
      w1_valid_q    <= w0_advance;
      queue_valid_q <= queue_valid_d;
      queue_count_q <= queue_kept + COUNT_W'(w1_valid_q);
    end
  end

  // Word payloads left unreset, the valid bits guard them
  always_ff @(posedge clk_i) begin
    if (w0_advance) begin
      w1_tag_q     <= w0_tag;
      w1_data_q    <= entry_q[w0_slot].data[w0_word*XLEN+:XLEN];
      w1_mask_q    <= w0_mask;
      w1_partial_q <= w0_partial;
      w1_poison_q  <= entry_q[w0_slot].poison[w0_word];
    end
    queue_tag_q  <= queue_tag_d;
    queue_data_q <= queue_data_d;
  end

  // PINS AND BUSY
  // A line is pinned from its tag check until its last write, so probes wait and its way is not
  // chosen as a victim.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_pin
    assign pin_valid_o[slot] = valid_q[slot] && checked_q[slot] && hit_q[slot] && !forced_q[slot] &&
        !finished_q[slot];
    assign pin_line_o[slot] = entry_q[slot].line;
    assign pin_way_o[slot] = way_q[slot];
  end

  assign busy_o = valid_q != '0;

  // The store buffer parks a NEED_M entry until the next retry. An event between the tag check
  // and the response would be lost, so the response asks for one more retry.
  assign recheck_o = need_m_now != '0 && (event_q[w0_slot] || resource_event_i);

  // ASSERTIONS
  `LCR_ASSERT_HANDSHAKE(a_req, req_valid_i, req_ready_o, req_i)
  `LCR_ASSERT_KNOWN(a_rsp_valid_known, rsp_o.valid)
  `LCR_ASSERT(a_no_ready_in_reset, !active_q |-> !req_ready_o)
  `LCR_ASSERT(
      a_result_expected,
      result_valid_i |-> valid_q[result_slot_i] && sent_q[result_slot_i] && !checked_q[result_slot_i])
  `LCR_ASSERT(a_queue_no_overflow, w1_valid_q |-> 32'(queue_count_q) < QUEUE_DEPTH)
  `LCR_ASSERT(a_queue_count, 32'(queue_count_q) == $countones(queue_valid_q))
  `LCR_ASSERT(a_queue_packed, (queue_valid_q & (queue_valid_q + QUEUE_DEPTH'(1))) == '0)
  `LCR_ASSERT(a_write_line_order, wr_valid_o |-> queue_valid_q[wr_sel] && queue_line_first[wr_sel])
  `LCR_ASSERT(a_rd_only_partial, rd_valid_o |-> w0_partial)
  `LCR_ASSERT(a_done_after_all_words,
              done_now |-> passed_q[wr_tag.slot] && todo_q[wr_tag.slot] == '0)
  `LCR_ASSERT(a_finish_once, done_now |-> !finished_q[wr_tag.slot])
  `LCR_ASSERT(a_write_pinned, wr_valid_o |-> valid_q[wr_tag.slot])
  `LCR_COVER(c_partial_merge, w1_valid_q && w1_partial_q)
  `LCR_COVER(c_full_word, w1_valid_q && !w1_partial_q)
  `LCR_COVER(c_poison, w1_valid_q && w1_bad)
  `LCR_COVER(c_need_m, rsp_o.valid && rsp_o.status == DRAIN_NEED_M)
  `LCR_COVER(c_forced, w0_respond && hit_q[w0_slot] && forced_q[w0_slot])
  `LCR_COVER(c_hazard, w0_stream && w0_partial && w0_hazard)
  `LCR_COVER(c_read_and_write, rd_valid_o && rd_gnt_i && wr_valid_o && wr_gnt_i)
  `LCR_COVER(c_write_passes, wr_fire && wr_sel != '0)
  `LCR_COVER(c_write_meets_read, wr_valid_o && w0_reads && queue_preferred == '0)
  `LCR_COVER(c_respond_waits, w0_active && !w0_stream && done_now)
  `LCR_COVER(c_full, valid_q == '1)
  `LCR_COVER(c_empty_mask, accept && req_i.mask == '0)
  `LCR_COVER(c_recheck, recheck_o)

endmodule
