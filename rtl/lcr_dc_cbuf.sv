// Correction buffers of the load pipes, the data scrub queue and the tag repair request.
module lcr_dc_cbuf
  import lcr_pkg::*;
#(
    parameter  int unsigned SCRUB_DEPTH = 4,
    localparam int unsigned WORD_W      = $clog2(WORDS_PER_LINE)
) (
    input logic clk_i,
    input logic rst_ni,

    // LOADS, L2
    input  lcr_dc_ld_req_t [LD_PIPES-1:0]            ld_req_i,
    input  logic           [LD_PIPES-1:0]            ld_hit_i,
    input  logic           [LD_PIPES-1:0][WAY_W-1:0] ld_way_i,
    input  logic           [LD_PIPES-1:0]            ld_tag_busy_i,
    input  logic           [LD_PIPES-1:0]            ld_tag_error_i,
    input  logic           [LD_PIPES-1:0]            ld_granted_i,
    input  logic           [LD_PIPES-1:0]            ld_ecc_pass_i,   // RP_ECC replay of the load
    input  lq_idx_t        [LD_PIPES-1:0]            ld_lq_idx_i,
    output logic           [LD_PIPES-1:0]            ld_serve_o,      // buffer answers this pass

    // LOADS, L3
    input  logic [LD_PIPES-1:0][1:0][WORD_CW_W-1:0] ld_word_i,        // RAM words of the pass
    input  logic [LD_PIPES-1:0]                     ld_ce_i,
    input  logic [LD_PIPES-1:0]                     ld_ue_i,
    output logic [LD_PIPES-1:0]                     ld_buf_valid_o,
    output logic [LD_PIPES-1:0]                     ld_buf_marked_o,
    output logic [LD_PIPES-1:0][1:0][WORD_CW_W-1:0] ld_buf_word_o,

    // ARRAY WRITES
    input logic                         fill_wr_valid_i,
    input logic [SET_W-1:0]             fill_wr_set_i,
    input logic [WAY_W-1:0]             fill_wr_way_i,
    input logic                         fill_wr_beat_i,
    input logic [      1:0]             drain_wr_valid_i,  // granted, both drain slots
    input logic [      1:0][ SET_W-1:0] drain_wr_set_i,
    input logic [      1:0][ WAY_W-1:0] drain_wr_way_i,
    input logic [      1:0][WORD_W-1:0] drain_wr_word_i,

    // DATA SCRUB THROUGH THE CONTROL PIPE
    output logic             scrub_valid_o,
    input  logic             scrub_ready_i,
    output logic [SET_W-1:0] scrub_set_o,
    output logic [WAY_W-1:0] scrub_way_o,
    input  logic             scrub_done_i,    // C2
    input  logic             scrub_present_i, // the way is not I

    // DATA SCRUB WRITE
    output logic                 scrub_wr_valid_o,
    output logic [    SET_W-1:0] scrub_wr_set_o,
    output logic [    WAY_W-1:0] scrub_wr_way_o,
    output logic [   WORD_W-1:0] scrub_wr_word_o,
    output logic [WORD_CW_W-1:0] scrub_wr_data_o,
    input  logic                 scrub_wr_gnt_i,

    // TAG REPAIR REQUEST
    input  logic             ctrl_repair_valid_i,  // from C2, ahead of the loads
    input  logic [SET_W-1:0] ctrl_repair_set_i,
    output logic             repair_valid_o,
    output logic [SET_W-1:0] repair_set_o,
    input  logic             repair_ready_i
);

  `include "lcr_assert.svh"

  localparam int unsigned BYTE_OFF_W = 3;
  localparam int unsigned SCRUB_PTR_W = $clog2(SCRUB_DEPTH);
  localparam int unsigned HOLD_ENTRIES = 3;

  typedef struct packed {
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [WORD_W-1:0] word;
  } place_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [WAY_W-1:0]       way;
    logic [WORD_W-1:0]      word;  // first word
    logic                   two;   // a second word follows
  } access_t;

  typedef struct packed {
    logic                 live;
    place_t               place;
    logic [WORD_CW_W-1:0] data;
  } scrub_t;

  // Array writes of one cycle
  typedef struct packed {
    logic                   fill_valid;
    logic [SET_W-1:0]       fill_set;
    logic [WAY_W-1:0]       fill_way;
    logic                   fill_beat;
    logic [1:0]             drain_valid;
    logic [1:0][SET_W-1:0]  drain_set;
    logic [1:0][WAY_W-1:0]  drain_way;
    logic [1:0][WORD_W-1:0] drain_word;
  } writes_t;

  function automatic logic two_words(logic [BYTE_OFF_W-1:0] offset, lcr_size_e size);
    case (size)
      SIZE_B:  return 1'b0;
      SIZE_H:  return offset == 3'd7;
      SIZE_W:  return offset > 3'd4;
      default: return offset != 3'd0;
    endcase
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // The word count is the caller's business.
  function automatic place_t place_of(access_t access, logic second);
    place_t result;
    result.set  = access.line[SET_W-1:0];
    result.way  = access.way;
    result.word = access.word + WORD_W'(second);
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A fill beat or a drain write reaches this word.
  function automatic logic written(place_t place, writes_t writes);
    logic hit;
    hit = writes.fill_valid && writes.fill_set == place.set && writes.fill_way == place.way &&
        writes.fill_beat == place.word[WORD_W-1];
    for (int slot = 0; slot < 2; slot++) begin
      hit |= writes.drain_valid[slot] && writes.drain_set[slot] == place.set &&
          writes.drain_way[slot] == place.way && writes.drain_word[slot] == place.word;
    end
    return hit;
  endfunction

  function automatic logic hit_word(access_t access, writes_t writes);
    return written(place_of(access, 1'b0), writes) ||
        (access.two && written(place_of(access, 1'b1), writes));
  endfunction

  // REGISTERED WRITES
  // Copies of the array writes of the last cycle, for the checks that cannot wait for the drain's late
  // write grant.
  logic                         last_fill_valid_q;
  logic [SET_W-1:0]             last_fill_set_q;
  logic [WAY_W-1:0]             last_fill_way_q;
  logic                         last_fill_beat_q;
  logic [      1:0]             last_drain_valid_q;
  logic [      1:0][ SET_W-1:0] last_drain_set_q;
  logic [      1:0][ WAY_W-1:0] last_drain_way_q;
  logic [      1:0][WORD_W-1:0] last_drain_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_fill_valid_q  <= 1'b0;
      last_drain_valid_q <= '0;
    end else begin
      last_fill_valid_q  <= fill_wr_valid_i;
      last_drain_valid_q <= drain_wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    last_fill_set_q   <= fill_wr_set_i;
    last_fill_way_q   <= fill_wr_way_i;
    last_fill_beat_q  <= fill_wr_beat_i;
    last_drain_set_q  <= drain_wr_set_i;
    last_drain_way_q  <= drain_wr_way_i;
    last_drain_word_q <= drain_wr_word_i;
  end

  // Write views
  writes_t now_writes;
  writes_t last_writes;
  writes_t fill_now_writes;
  writes_t drain_last_writes;

  assign now_writes = '{
          fill_valid: fill_wr_valid_i,
          fill_set: fill_wr_set_i,
          fill_way: fill_wr_way_i,
          fill_beat: fill_wr_beat_i,
          drain_valid: drain_wr_valid_i,
          drain_set: drain_wr_set_i,
          drain_way: drain_wr_way_i,
          drain_word: drain_wr_word_i
      };
  assign last_writes = '{
          fill_valid: last_fill_valid_q,
          fill_set: last_fill_set_q,
          fill_way: last_fill_way_q,
          fill_beat: last_fill_beat_q,
          drain_valid: last_drain_valid_q,
          drain_set: last_drain_set_q,
          drain_way: last_drain_way_q,
          drain_word: last_drain_word_q
      };

  always_comb begin
    fill_now_writes = now_writes;
    fill_now_writes.drain_valid = '0;
    drain_last_writes = last_writes;
    drain_last_writes.fill_valid = 1'b0;
  end

  // PER PIPE
  // The pass that reads the RAM in L3 (cycle t) has its raw words and status registered for L4
  // (t+1), whatever the status is, so no decoder output reaches an enable. In L4 a correctable read
  // is corrected into an entry, and an uncorrectable one leaves a mark without words. The entry is
  // held at t+2 to t+4, and the second pass, in L0 at t+2, is served in its L2 at t+4 and takes the
  // words in L3. A write to either word on the way drops them.
  //
  // A pipe can capture in every cycle, so the captures of t+2 and t+3 must not take the entry of
  // t+1 before its second pass. Three entries cover that, and a capture always finds one whose hold
  // ends in the current cycle. A capture of words that an entry already holds takes that entry,
  // which keeps at most one valid entry for each place, so the serve select is one-hot.
  logic [LD_PIPES-1:0] l3_read_q;
  access_t [LD_PIPES-1:0] l3_access_q;
  lq_idx_t [LD_PIPES-1:0] l3_lq_idx_q;
  lq_idx_t [LD_PIPES-1:0] l4_lq_idx_q;
  lq_idx_t [LD_PIPES-1:0][HOLD_ENTRIES-1:0] hold_lq_idx_q;  // the load that read the words
  logic [LD_PIPES-1:0] l4_read_q;
  logic [LD_PIPES-1:0] l4_ce_q;
  logic [LD_PIPES-1:0] l4_ue_q;
  access_t [LD_PIPES-1:0] l4_access_q;
  logic [LD_PIPES-1:0][1:0][WORD_CW_W-1:0] l4_word_q;
  logic [LD_PIPES-1:0][HOLD_ENTRIES-1:0] hold_valid_q;
  logic [LD_PIPES-1:0][HOLD_ENTRIES-1:0] hold_marked_q;
  logic [LD_PIPES-1:0][HOLD_ENTRIES-1:0][1:0] hold_age_q;  // 2 in the last cycle of the hold
  access_t [LD_PIPES-1:0][HOLD_ENTRIES-1:0] hold_access_q;
  logic [LD_PIPES-1:0][HOLD_ENTRIES-1:0][1:0][WORD_CW_W-1:0] hold_word_q;
  logic [LD_PIPES-1:0] out_valid_q;
  logic [LD_PIPES-1:0] out_marked_q;
  logic [LD_PIPES-1:0][1:0][WORD_CW_W-1:0] out_word_q;

  logic [LD_PIPES-1:0][1:0][WORD_CW_W-1:0] corrected;
  logic [LD_PIPES-1:0][1:0] corrected_error;
  logic [LD_PIPES-1:0] capture;  // correctable words into an entry
  logic [LD_PIPES-1:0] mark;  // uncorrectable mark into an entry
  logic [LD_PIPES-1:0] l4_keep;
  logic [LD_PIPES-1:0][HOLD_ENTRIES-1:0] hold_keep;
  logic [LD_PIPES-1:0][HOLD_ENTRIES-1:0] hold_place;  // holds the words of the L2 pass
  logic [LD_PIPES-1:0][HOLD_ENTRIES-1:0] hold_serve;
  logic [LD_PIPES-1:0][HOLD_ENTRIES-1:0] hold_same;  // holds the words in L4
  logic [LD_PIPES-1:0][HOLD_ENTRIES-1:0] hold_free;  // no hold next cycle
  logic [LD_PIPES-1:0][HOLD_ENTRIES-1:0] hold_write;
  logic [LD_PIPES-1:0] serve_marked;
  logic [LD_PIPES-1:0][1:0][WORD_CW_W-1:0] serve_word;

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_pipe
    access_t l2_access;

    assign l2_access.line = ld_req_i[pipe].paddr[PA_W-1:LINE_OFF_W];
    assign l2_access.way  = ld_way_i[pipe];
    assign l2_access.word = ld_req_i[pipe].paddr[BYTE_OFF_W+:WORD_W];
    assign l2_access.two  = two_words(ld_req_i[pipe].paddr[BYTE_OFF_W-1:0], ld_req_i[pipe].size);

    // Serve
    // The way must still hold the line, unless the pass is the RP_ECC replay of the load that read
    // the words. Busy or erroneous tags, and a line that a probe or an eviction took after the
    // capture, would otherwise replay that load past the limit, and the load queue keeps its probe
    // mark across that replay. Any other load must find the line, because it may have been issued
    // after the probe and carry no mark.
    //
    // Drain writes are seen one cycle late, so L4 and the three hold cycles check the writes of t
    // to t+3. A drain write in the serving cycle itself is left out, because that pass takes the
    // written bytes from the CSB, which frees the entry only after its write, and an atomic's write
    // comes from the ROB head, whose SQ entry replays every younger load of the word.
    for (genvar entry = 0; entry < HOLD_ENTRIES; entry++) begin : g_entry
      assign hold_keep[pipe][entry] = hold_valid_q[pipe][entry] && !hit_word(
          hold_access_q[pipe][entry], fill_now_writes
      ) && !hit_word(
          hold_access_q[pipe][entry], drain_last_writes
      );

      assign hold_place[pipe][entry] = hold_valid_q[pipe][entry] &&
          hold_access_q[pipe][entry].line == l2_access.line &&
          hold_access_q[pipe][entry].word == l2_access.word &&
          hold_access_q[pipe][entry].two == l2_access.two;

      assign hold_serve[pipe][entry] = ld_req_i[pipe].valid && hold_place[pipe][entry] &&
          hold_keep[pipe][entry] &&
          ((ld_hit_i[pipe] && ld_way_i[pipe] == hold_access_q[pipe][entry].way) ||
           (ld_ecc_pass_i[pipe] && hold_lq_idx_q[pipe][entry] == ld_lq_idx_i[pipe]));

      assign hold_same[pipe][entry] = hold_valid_q[pipe][entry] &&
          hold_access_q[pipe][entry].line == l4_access_q[pipe].line &&
          hold_access_q[pipe][entry].word == l4_access_q[pipe].word &&
          hold_access_q[pipe][entry].two == l4_access_q[pipe].two;

      assign hold_free[pipe][entry] = !hold_valid_q[pipe][entry] || hold_age_q[pipe][entry] == 2'd2;
    end

    assign ld_serve_o[pipe] = |hold_serve[pipe];

    // The place select leaves out the tag compare, which comes late in L2.
    always_comb begin
      serve_marked[pipe] = 1'b0;
      serve_word[pipe]   = '0;
      for (int entry = 0; entry < HOLD_ENTRIES; entry++) begin
        serve_marked[pipe] |= hold_place[pipe][entry] && hold_marked_q[pipe][entry];
        serve_word[pipe] |= {2 * WORD_CW_W{hold_place[pipe][entry]}} & hold_word_q[pipe][entry];
      end
    end

    // Capture
    assign capture[pipe] = l4_read_q[pipe] && l4_ce_q[pipe] && !l4_ue_q[pipe];
    assign mark[pipe] = l4_read_q[pipe] && l4_ue_q[pipe];

    assign l4_keep[pipe] = (capture[pipe] || mark[pipe]) && !hit_word(
        l4_access_q[pipe], fill_now_writes
    ) && !hit_word(
        l4_access_q[pipe], drain_last_writes
    );

    // Entry pick
    always_comb begin
      hold_write[pipe] = '0;
      if (hold_same[pipe] != '0) begin
        hold_write[pipe] = hold_same[pipe];
      end else begin
        for (int entry = HOLD_ENTRIES - 1; entry >= 0; entry--) begin
          if (hold_free[pipe][entry]) begin
            hold_write[pipe] = HOLD_ENTRIES'(1) << entry;
          end
        end
      end
      if (!l4_keep[pipe]) begin
        hold_write[pipe] = '0;
      end
    end

    // Correct
    for (genvar half = 0; half < 2; half++) begin : g_word
      logic [WORD_ECC_W-1:0] syndrome;
      logic double_error;

      lcr_ecc_dec #(
          .DATA_W(XLEN)
      ) u_dec (
          .data_i        (l4_word_q[pipe][half][XLEN-1:0]),
          .check_i       (l4_word_q[pipe][half][WORD_CW_W-1:XLEN]),
          .syndrome_o    (syndrome),
          .data_o        (corrected[pipe][half][XLEN-1:0]),
          .check_o       (corrected[pipe][half][WORD_CW_W-1:XLEN]),
          .single_error_o(corrected_error[pipe][half]),
          .double_error_o(double_error)
      );

`ifndef LCR_SYNTHESIS
      logic unused_syndrome;
      assign unused_syndrome = ^{syndrome, double_error};
`endif
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        l3_read_q[pipe]    <= 1'b0;
        l4_read_q[pipe]    <= 1'b0;
        hold_valid_q[pipe] <= '0;
        hold_age_q[pipe]   <= '0;
        out_valid_q[pipe]  <= 1'b0;
      end else begin
        l3_read_q[pipe] <= ld_req_i[pipe].valid && ld_granted_i[pipe] && ld_hit_i[pipe] &&
            !ld_serve_o[pipe];
        l4_read_q[pipe] <= l3_read_q[pipe] && !hit_word(l3_access_q[pipe], fill_now_writes);
        for (int entry = 0; entry < HOLD_ENTRIES; entry++) begin
          hold_valid_q[pipe][entry] <= hold_write[pipe][entry] ||
              (hold_keep[pipe][entry] && hold_age_q[pipe][entry] != 2'd2);
          if (hold_write[pipe][entry]) begin
            hold_age_q[pipe][entry] <= '0;
          end else if (hold_valid_q[pipe][entry]) begin
            hold_age_q[pipe][entry] <= hold_age_q[pipe][entry] + 2'd1;
          end
        end
        out_valid_q[pipe] <= ld_serve_o[pipe];
      end
    end

    // Payload left unreset, the valid bits guard it
    always_ff @(posedge clk_i) begin
      l3_access_q[pipe] <= l2_access;
      l3_lq_idx_q[pipe] <= ld_lq_idx_i[pipe];
      if (l3_read_q[pipe]) begin
        l4_access_q[pipe] <= l3_access_q[pipe];
        l4_lq_idx_q[pipe] <= l3_lq_idx_q[pipe];
        l4_word_q[pipe]   <= ld_word_i[pipe];
        l4_ce_q[pipe]     <= ld_ce_i[pipe];
        l4_ue_q[pipe]     <= ld_ue_i[pipe];
      end
      for (int entry = 0; entry < HOLD_ENTRIES; entry++) begin
        if (hold_write[pipe][entry]) begin
          hold_access_q[pipe][entry] <= l4_access_q[pipe];
          hold_lq_idx_q[pipe][entry] <= l4_lq_idx_q[pipe];
          hold_word_q[pipe][entry]   <= corrected[pipe];
          hold_marked_q[pipe][entry] <= mark[pipe];
        end
      end
      if (ld_serve_o[pipe]) begin
        out_word_q[pipe]   <= serve_word[pipe];
        out_marked_q[pipe] <= serve_marked[pipe];
      end
    end

    assign ld_buf_valid_o[pipe]  = out_valid_q[pipe];
    assign ld_buf_marked_o[pipe] = out_marked_q[pipe];
    assign ld_buf_word_o[pipe]   = out_word_q[pipe];

    `LCR_ASSERT(a_capture_granted, l4_read_q[pipe] |-> $past(ld_granted_i[pipe], 2))
    `LCR_ASSERT(a_place_once, ld_req_i[pipe].valid |-> $onehot0(hold_place[pipe]))
    `LCR_ASSERT(a_entry_found, l4_keep[pipe] |-> hold_write[pipe] != '0)
    `LCR_ASSERT_ONEHOT0(a_write_once, hold_write[pipe])
    `LCR_COVER(c_capture, capture[pipe])
    `LCR_COVER(c_mark, mark[pipe])
    `LCR_COVER(c_serve, ld_serve_o[pipe])
    `LCR_COVER(c_serve_marked, ld_serve_o[pipe] && serve_marked[pipe])
    `LCR_COVER(c_serve_tag_busy, ld_serve_o[pipe] && ld_tag_busy_i[pipe])
    `LCR_COVER(c_serve_tag_error, ld_serve_o[pipe] && ld_tag_error_i[pipe])
    `LCR_COVER(c_serve_line_gone,
               ld_serve_o[pipe] && !ld_hit_i[pipe] && !ld_tag_busy_i[pipe] && !ld_tag_error_i[pipe])
    `LCR_ASSERT(a_serve_own_or_hit, ld_serve_o[pipe] |-> ld_ecc_pass_i[pipe] || ld_hit_i[pipe])
    `LCR_COVER(c_serve_lost_ram, ld_serve_o[pipe] && !ld_granted_i[pipe])
    `LCR_COVER(c_dropped_by_write, (capture[pipe] || mark[pipe]) && !l4_keep[pipe])
    `LCR_COVER(c_replaced, (hold_write[pipe] & hold_same[pipe]) != '0)
    `LCR_COVER(c_two_held, l4_keep[pipe] && hold_same[pipe] == '0 && $countones(
               hold_valid_q[pipe] & ~hold_free[pipe]) == 2)
    for (genvar entry = 0; entry < HOLD_ENTRIES; entry++) begin : g_entry_check
      `LCR_ASSERT(a_hold_three, hold_valid_q[pipe][entry] |-> hold_age_q[pipe][entry] <= 2'd2)
      `LCR_COVER(c_serve_last_hold, hold_serve[pipe][entry] && hold_age_q[pipe][entry] == 2'd2)
    end
  end

  // SCRUB QUEUE
  // Each pipe pushes its first corrected word, pipe 0 ahead of pipe 1. The queue drops a word one
  // cycle after a write reaches it, from the registered writes, because the drain's write grant comes
  // late. A word is pushed dead when a drain write reached it in its capture cycle, because the
  // capture leaves drain writes out and the queue would see that write a cycle before the push.
  // The head's last check before its scrub write also looks at the writes of this cycle and the
  // last, so no write can slip between them.

  scrub_t [SCRUB_DEPTH-1:0] queue_q;
  logic [SCRUB_DEPTH-1:0] queue_used_q;
  logic [SCRUB_PTR_W-1:0] head_q;
  logic [SCRUB_PTR_W-1:0] tail_q;
  logic in_flight_q;  // the head is in the control pipe
  scrub_t write_q;
  logic write_valid_q;

  scrub_t [LD_PIPES-1:0] push_entry;
  logic [LD_PIPES-1:0] push;
  logic [LD_PIPES-1:0][SCRUB_PTR_W-1:0] push_slot;
  logic [LD_PIPES-1:0] push_fits;
  logic pop;
  logic issue;
  scrub_t head;
  logic head_live;

  // SECOND WORDS
  // When both words of a load were corrected, the second waits here and is pushed in a later cycle
  // with nothing in its pipe's L4. That select comes from a flop, so the decoders stay off it. A
  // newer second word replaces it, and a write to it drops it. As in the queue, the push looks only
  // at the writes of the cycle before, and a write in the push cycle drops the queued word next.
  scrub_t [LD_PIPES-1:0] second_q;
  logic [LD_PIPES-1:0] second_valid_q;
  logic [LD_PIPES-1:0] second_new;
  logic [LD_PIPES-1:0] second_push;
  logic [LD_PIPES-1:0] second_old;  // no write reached it before this cycle
  logic [LD_PIPES-1:0] second_live;

  always_comb begin
    push = '0;
    push_entry = '0;
    second_push = '0;
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      second_new[pipe] = capture[pipe] && l4_access_q[pipe].two && (&corrected_error[pipe]) &&
          !written(place_of(l4_access_q[pipe], 1'b1), last_writes);
      second_old[pipe] = second_valid_q[pipe] && !written(second_q[pipe].place, last_writes);
      second_live[pipe] = second_old[pipe] && !written(second_q[pipe].place, now_writes);
      for (int half = 1; half >= 0; half--) begin
        if (capture[pipe] && corrected_error[pipe][half] &&
            (half == 0 || l4_access_q[pipe].two)) begin
          push[pipe] = 1'b1;
          push_entry[pipe].place = place_of(l4_access_q[pipe], 1'(half));
          push_entry[pipe].live = !written(push_entry[pipe].place, last_writes);
          push_entry[pipe].data = corrected[pipe][half];
        end
      end
      if (!capture[pipe] && second_old[pipe]) begin
        push[pipe] = 1'b1;
        second_push[pipe] = 1'b1;
        push_entry[pipe] = second_q[pipe];
      end
    end
    push_slot[0] = tail_q;
    push_slot[1] = tail_q + SCRUB_PTR_W'(push[0]);
    push_fits[0] = push[0] && !queue_used_q[push_slot[0]];
    push_fits[1] = push[1] && !queue_used_q[push_slot[1]] && (!push[0] || push_fits[0]);
  end

  assign head = queue_q[head_q];
  assign head_live = head.live && !written(
      head.place, now_writes
  ) && !written(
      head.place, last_writes
  );

  // The head waits in the queue while it passes the control pipe. A dead head leaves at once.
  assign scrub_valid_o = queue_used_q[head_q] && head.live && !in_flight_q && !write_valid_q;
  assign scrub_set_o = head.place.set;
  assign scrub_way_o = head.place.way;
  assign issue = scrub_valid_o && scrub_ready_i;
  assign pop = queue_used_q[head_q] && ((in_flight_q && scrub_done_i) || (!in_flight_q && !head.live));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_used_q   <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      in_flight_q    <= 1'b0;
      write_valid_q  <= 1'b0;
      second_valid_q <= '0;
    end else begin
      for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
        if (push_fits[pipe]) begin
          queue_used_q[push_slot[pipe]] <= 1'b1;
        end
        if (second_new[pipe]) begin
          second_valid_q[pipe] <= 1'b1;
        end else if (!second_live[pipe] || (second_push[pipe] && push_fits[pipe])) begin
          second_valid_q[pipe] <= 1'b0;
        end
      end
      tail_q <= tail_q + SCRUB_PTR_W'(push_fits[0]) + SCRUB_PTR_W'(push_fits[1]);
      if (pop) begin
        queue_used_q[head_q] <= 1'b0;
        head_q <= head_q + SCRUB_PTR_W'(1);
      end
      if (issue) begin
        in_flight_q <= 1'b1;
      end else if (scrub_done_i) begin
        in_flight_q <= 1'b0;
      end
      if (in_flight_q && scrub_done_i && head_live && scrub_present_i) begin
        write_valid_q <= 1'b1;
      end else if (write_valid_q && (scrub_wr_gnt_i || !write_q.live)) begin
        write_valid_q <= 1'b0;
      end
    end
  end

  // Entries are left unreset, queue_used_q guards them. Every write drops the words it reaches.
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < SCRUB_DEPTH; entry++) begin
      if (written(queue_q[entry].place, last_writes)) begin
        queue_q[entry].live <= 1'b0;
      end
    end
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      if (push_fits[pipe]) begin
        queue_q[push_slot[pipe]] <= push_entry[pipe];
      end
      if (second_new[pipe]) begin
        second_q[pipe].live  <= 1'b1;
        second_q[pipe].place <= place_of(l4_access_q[pipe], 1'b1);
        second_q[pipe].data  <= corrected[pipe][1];
      end
    end
    if (in_flight_q && scrub_done_i) begin
      write_q <= head;
      write_q.live <= head_live;
    end else if (write_valid_q && written(write_q.place, now_writes)) begin
      write_q.live <= 1'b0;
    end
  end

  assign scrub_wr_valid_o = write_valid_q && write_q.live;
  assign scrub_wr_set_o   = write_q.place.set;
  assign scrub_wr_way_o   = write_q.place.way;
  assign scrub_wr_word_o  = write_q.place.word;
  assign scrub_wr_data_o  = write_q.data;

  // TAG REPAIR REQUEST
  // One set is held until the control pipe takes it. Another set asked for meanwhile is dropped,
  // because its load, probe or drain check asks again on its next pass.
  logic repair_valid_q;
  logic [SET_W-1:0] repair_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_valid_q <= 1'b0;
      repair_set_q   <= '0;
    end else if (!repair_valid_q || repair_ready_i) begin
      repair_valid_q <= 1'b0;
      for (int pipe = LD_PIPES - 1; pipe >= 0; pipe--) begin
        if (ld_req_i[pipe].valid && ld_tag_error_i[pipe] && !ld_tag_busy_i[pipe]) begin
          repair_valid_q <= 1'b1;
          repair_set_q   <= ld_req_i[pipe].paddr[LINE_OFF_W+:SET_W];
        end
      end
      if (ctrl_repair_valid_i) begin
        repair_valid_q <= 1'b1;
        repair_set_q   <= ctrl_repair_set_i;
      end
    end
  end

  assign repair_valid_o = repair_valid_q;
  assign repair_set_o   = repair_set_q;

  // ASSERTIONS
  `LCR_ASSERT(a_issue_done, in_flight_q |-> !scrub_valid_o)
  `LCR_ASSERT(
      a_write_no_fill,
      scrub_wr_valid_o |-> !(fill_wr_valid_i && fill_wr_set_i == write_q.place.set && fill_wr_way_i == write_q.place.way && fill_wr_beat_i == write_q.place.word[WORD_W-1]) || !scrub_wr_gnt_i)
  `LCR_ASSERT_KNOWN(a_scrub_valid_known, {scrub_valid_o, scrub_wr_valid_o, repair_valid_o})
  `LCR_COVER(c_scrub_push, push != '0)
  `LCR_COVER(c_scrub_two, push_fits == '1)
  `LCR_COVER(c_scrub_full, push != push_fits)
  `LCR_COVER(c_scrub_dropped, write_valid_q && !write_q.live)
  `LCR_COVER(c_scrub_written, scrub_wr_valid_o && scrub_wr_gnt_i)
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_second_cover
    `LCR_COVER(c_second_word_pushed, second_push[pipe] && push_fits[pipe])
    `LCR_COVER(c_second_word_replaced, second_new[pipe] && second_live[pipe] && !second_push[pipe])
  end
  `LCR_COVER(c_repair, repair_valid_o && repair_ready_i)

endmodule
