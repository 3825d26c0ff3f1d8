// Write-back buffer of the data cache, with the line reads of evictions and probes.
module lcr_dc_wbb
  import lcr_pkg::*;
#(
    parameter int unsigned SLOTS = 16,
    parameter int unsigned BUFFERS = WBB_NUM,
    parameter int unsigned LOOKUPS = 4,
    parameter int unsigned EARLY = 3  // lookups whose line is known a cycle ahead
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    // EVICTIONS, two allocation slots
    output logic      [1:0]                  evict_slot_ok_o,
    output logic      [1:0]                  evict_buf_ok_o,
    input  logic      [1:0]                  evict_valid_i,
    input  logic      [1:0][LINE_ADDR_W-1:0] evict_line_i,
    input  lcr_mesi_e [1:0]                  evict_had_i,
    input  logic      [1:0][      WAY_W-1:0] evict_way_i,
    input  miss_idx_t [1:0]                  evict_mshr_i,
    input  logic      [1:0][      EARLY-1:0] evict_next_i,        // evicted line is a next line
    output logic                             victim_read_done_o,
    output miss_idx_t                        victim_read_mshr_o,

    // LINES WAITING FOR RELEASE-ACK
    input  logic [LOOKUPS-1:0][LINE_ADDR_W-1:0] lookup_line_i,
    input  logic [  EARLY-1:0][LINE_ADDR_W-1:0] next_line_i,    // early lookups of the next cycle
    output logic [LOOKUPS-1:0]                  lookup_hit_o,

    // PROBE READ
    input  logic                                      probe_read_valid_i,
    input  logic                                      probe_read_lost_i,   // answer of a lost set
    input  logic [         SET_W-1:0]                 probe_read_set_i,
    input  logic [         WAY_W-1:0]                 probe_read_way_i,
    input  logic [   LINE_ADDR_W-1:0]                 probe_line_i,        // held until the answer
    output logic                                      probe_read_done_o,
    output logic [BEATS_PER_LINE-1:0][    BEAT_W-1:0] probe_data_o,
    output logic [BEATS_PER_LINE-1:0][BEAT_ECC_W-1:0] probe_ecc_o,
    output logic [BEATS_PER_LINE-1:0]                 probe_corrupt_o,
    output logic                                      busy_valid_o,        // way read for a probe
    output logic [         SET_W-1:0]                 busy_set_o,
    output logic [         WAY_W-1:0]                 busy_way_o,

    // LINE READ
    output logic                                      line_rd_valid_o,
    output logic           [SET_W-1:0]                line_rd_set_o,
    output logic           [WAY_W-1:0]                line_rd_way_o,
    output logic                                      line_rd_half_o,
    input  logic                                      line_rd_gnt_i,
    input  logic           [BANKS-1:0][WORD_CW_W-1:0] line_rd_data_i,
    output lcr_err_event_t                            err_event_o,      // one half of a line read

    // RELEASE AND RELEASE-ACK
    output logic      rel_valid_o,
    input  logic      rel_ready_i,
    output lcr_rel_t  rel_o,
    input  logic      rack_valid_i,
    output logic      rack_ready_o,
    input  lcr_rack_t rack_i,

    // EVICTION MARKS
    output logic                   mark_valid_o,
    output logic [LINE_ADDR_W-1:0] mark_line_o,
    input  logic                   mark_ready_i,
    output logic                   slot_free_o
);

  `include "lcr_assert.svh"

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BUF_W = $clog2(BUFFERS);
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned BUF_CNT_W = $clog2(BUFFERS + 1);

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    lcr_mesi_e              had;
    logic [BUF_W-1:0]       buffer;
    logic [WAY_W-1:0]       way;
    miss_idx_t              mshr;
    logic                   read_done;  // data complete in the buffer
    logic                   marked;     // load queue told
    logic                   sent;       // release accepted, waiting for release-ack
  } slot_t;

  typedef logic [BEATS_PER_LINE-1:0][BEAT_W-1:0] line_data_t;
  typedef logic [BEATS_PER_LINE-1:0][BEAT_ECC_W-1:0] line_ecc_t;

  logic [SLOTS-1:0] valid_q;
  slot_t slot_q[SLOTS];
  logic [BUFFERS-1:0] buf_busy_q;
  line_data_t buf_data_q[BUFFERS];
  line_ecc_t buf_ecc_q[BUFFERS];
  logic [BEATS_PER_LINE-1:0] buf_corrupt_q[BUFFERS];
  line_data_t probe_data_q;
  line_ecc_t probe_ecc_q;
  logic [BEATS_PER_LINE-1:0] probe_corrupt_q;

  // FREE PICKS
  // Slot 0 of an allocation takes the lowest free entry and slot 1 the highest.
  logic [1:0][SLOT_W-1:0] slot_pick;
  logic [1:0][BUF_W-1:0] buf_pick;

  always_comb begin
    slot_pick = '0;
    buf_pick  = '0;
    for (int index = SLOTS - 1; index >= 0; index--) begin
      if (!valid_q[index]) slot_pick[0] = SLOT_W'(index);
    end
    for (int index = 0; index < SLOTS; index++) begin
      if (!valid_q[index]) slot_pick[1] = SLOT_W'(index);
    end
    for (int index = BUFFERS - 1; index >= 0; index--) begin
      if (!buf_busy_q[index]) buf_pick[0] = BUF_W'(index);
    end
    for (int index = 0; index < BUFFERS; index++) begin
      if (!buf_busy_q[index]) buf_pick[1] = BUF_W'(index);
    end
  end

  assign evict_slot_ok_o[0] = valid_q != '1;
  assign evict_slot_ok_o[1] = (~valid_q & ~(SLOTS'(1) << slot_pick[0])) != '0;
  assign evict_buf_ok_o[0]  = buf_busy_q != '1;
  assign evict_buf_ok_o[1]  = (~buf_busy_q & ~(BUFFERS'(1) << buf_pick[0])) != '0;

  // LOOKUP
  // The early lookups compare the slot lines a cycle ahead, and a slot written in between takes
  // the compare of its evicted line instead. This keeps the full line compare out of the
  // allocation stage.
  logic [EARLY-1:0][SLOTS-1:0] slot_same_q;
  logic [1:0][EARLY-1:0] evict_same_q;
  logic [1:0] evict_write_q;
  logic [1:0][SLOT_W-1:0] evict_slot_q;
  logic [LOOKUPS-1:0][SLOTS-1:0] slot_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_same_q   <= '0;
      evict_same_q  <= '0;
      evict_write_q <= '0;
      evict_slot_q  <= '0;
    end else begin
      for (int port = 0; port < EARLY; port++) begin
        for (int index = 0; index < SLOTS; index++) begin
          slot_same_q[port][index] <= slot_q[index].line == next_line_i[port];
        end
      end
      evict_same_q  <= evict_next_i;
      evict_write_q <= evict_valid_i;
      evict_slot_q  <= slot_pick;
    end
  end

  for (genvar port = 0; port < EARLY; port++) begin : g_early
    always_comb begin
      for (int index = 0; index < SLOTS; index++) begin
        slot_match[port][index] = slot_same_q[port][index];
        for (int slot = 0; slot < 2; slot++) begin
          if (evict_write_q[slot] && evict_slot_q[slot] == SLOT_W'(index)) begin
            slot_match[port][index] = evict_same_q[slot][port];
          end
        end
      end
    end
  end

  for (genvar port = EARLY; port < LOOKUPS; port++) begin : g_late
    always_comb begin
      for (int index = 0; index < SLOTS; index++) begin
        slot_match[port][index] = slot_q[index].line == lookup_line_i[port];
      end
    end
  end

  for (genvar port = 0; port < LOOKUPS; port++) begin : g_lookup
    assign lookup_hit_o[port] = (slot_match[port] & valid_q) != '0;
  end

  // READ QUEUE
  // Dirty victims wait here in allocation order for the line read.
  logic [SLOT_W-1:0] read_fifo_q[BUFFERS];
  logic [BUF_W-1:0] read_head_q;
  logic [BUF_W-1:0] read_tail_q;
  logic [BUF_CNT_W-1:0] read_count_q;
  logic [1:0] read_push;
  logic read_pop;

  for (genvar slot = 0; slot < 2; slot++) begin : g_read_push
    assign read_push[slot] = evict_valid_i[slot] && evict_had_i[slot] == MESI_M;
  end

  // LINE READ ENGINE
  // One line at a time, half 0 then half 1, four banks a cycle. A probe read goes first.
  typedef enum logic [1:0] {
    READ_IDLE,
    READ_PROBE,
    READ_EVICT
  } read_kind_e;

  read_kind_e read_kind_q;
  logic read_half_q;
  logic [SET_W-1:0] read_set_q;
  logic [WAY_W-1:0] read_way_q;
  logic [SLOT_W-1:0] read_slot_q;
  logic probe_pending_q;
  logic probe_lost_q;
  logic read_lost_q;
  logic read_step;
  logic [SET_W-1:0] probe_set_q;
  logic [WAY_W-1:0] probe_way_q;
  logic [SLOT_W-1:0] read_head_slot;

  logic return_valid_q;
  read_kind_e return_kind_q;
  logic return_half_q;
  logic return_lost_q;
  logic [SLOT_W-1:0] return_slot_q;

  // A lost-set answer takes the engine for its two halves but reads no RAM.
  assign read_head_slot = read_fifo_q[read_head_q];
  assign line_rd_valid_o = read_kind_q != READ_IDLE && !read_lost_q;
  assign read_step = read_kind_q != READ_IDLE && (read_lost_q || line_rd_gnt_i);
  assign line_rd_set_o = read_set_q;
  assign line_rd_way_o = read_way_q;
  assign line_rd_half_o = read_half_q;
  assign read_pop = read_kind_q == READ_IDLE && !probe_pending_q && read_count_q != '0;

  assign victim_read_done_o = line_rd_gnt_i && read_kind_q == READ_EVICT && read_half_q;
  assign victim_read_mshr_o = slot_q[read_slot_q].mshr;

  assign busy_valid_o = (probe_pending_q && !probe_lost_q) ||
      (read_kind_q == READ_PROBE && !read_lost_q) ||
      (return_valid_q && return_kind_q == READ_PROBE && !return_lost_q);
  assign busy_set_o = probe_pending_q ? probe_set_q : read_set_q;
  assign busy_way_o = probe_pending_q ? probe_way_q : read_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_kind_q     <= READ_IDLE;
      read_half_q     <= 1'b0;
      read_set_q      <= '0;
      read_way_q      <= '0;
      read_slot_q     <= '0;
      probe_pending_q <= 1'b0;
      probe_lost_q    <= 1'b0;
      read_lost_q     <= 1'b0;
      probe_set_q     <= '0;
      probe_way_q     <= '0;
      read_head_q     <= '0;
      read_tail_q     <= '0;
      read_count_q    <= '0;
      for (int index = 0; index < BUFFERS; index++) begin
        read_fifo_q[index] <= '0;
      end
    end else begin
      if (probe_read_valid_i) begin
        probe_pending_q <= 1'b1;
        probe_lost_q    <= probe_read_lost_i;
        probe_set_q     <= probe_read_set_i;
        probe_way_q     <= probe_read_way_i;
      end

      if (read_step) begin
        read_half_q <= !read_half_q;
        if (read_half_q) begin
          read_kind_q <= READ_IDLE;
          read_lost_q <= 1'b0;
        end
      end
      if (read_kind_q == READ_IDLE && probe_pending_q) begin
        read_kind_q     <= READ_PROBE;
        read_lost_q     <= probe_lost_q;
        read_half_q     <= 1'b0;
        read_set_q      <= probe_set_q;
        read_way_q      <= probe_way_q;
        probe_pending_q <= 1'b0;
      end
      if (read_pop) begin
        read_kind_q <= READ_EVICT;
        read_half_q <= 1'b0;
        read_set_q  <= slot_q[read_head_slot].line[SET_W-1:0];
        read_way_q  <= slot_q[read_head_slot].way;
        read_slot_q <= read_head_slot;
      end

      if (read_push[0]) begin
        read_fifo_q[read_tail_q] <= slot_pick[0];
      end
      if (read_push[1]) begin
        read_fifo_q[read_tail_q+BUF_W'(read_push[0])] <= slot_pick[1];
      end
      read_tail_q <= read_tail_q + BUF_W'(read_push[0]) + BUF_W'(read_push[1]);
      read_head_q <= read_head_q + BUF_W'(read_pop);
      read_count_q <= read_count_q + BUF_CNT_W'(read_push[0]) + BUF_CNT_W'(read_push[1]) -
          BUF_CNT_W'(read_pop);
    end
  end

  // READ RETURN
  // Words are corrected on the way into the buffer. An uncorrectable word keeps its bits and
  // marks its beat corrupt.
  logic [BANKS-1:0][XLEN-1:0] return_data;
  logic [BANKS-1:0][WORD_ECC_W-1:0] return_check;
  logic [BANKS-1:0] return_double;
  logic [BANKS-1:0][WORD_ECC_W-1:0] return_syndrome;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_return
    /* verilator lint_off UNUSEDSIGNAL */
    // The syndrome says whether the word is in error, so the single-error flag goes unused.
    logic single_error;
    /* verilator lint_on UNUSEDSIGNAL */

    lcr_ecc_dec #(
        .DATA_W(XLEN)
    ) u_dec (
        .data_i        (line_rd_data_i[bank][XLEN-1:0]),
        .check_i       (line_rd_data_i[bank][WORD_CW_W-1:XLEN]),
        .syndrome_o    (return_syndrome[bank]),
        .data_o        (return_data[bank]),
        .check_o       (return_check[bank]),
        .single_error_o(single_error),
        .double_error_o(return_double[bank])
    );
  end

  // ERROR EVENT
  // One event a half, from the lowest word in error. A lost-set answer logs one event for the line.
  always_comb begin
    logic [LINE_ADDR_W-1:0] line;
    line = return_kind_q == READ_PROBE ? probe_line_i : slot_q[return_slot_q].line;
    err_event_o = '0;
    err_event_o.source = ERR_SRC_PROBE_EVICT;
    if (return_lost_q) begin
      err_event_o.valid = return_valid_q && !return_half_q;
      err_event_o.uncorrectable = 1'b1;
      err_event_o.paddr = {line, LINE_OFF_W'(0)};
    end else begin
      err_event_o.uncorrectable = |return_double;
      for (int bank = BANKS - 1; bank >= 0; bank--) begin
        if (return_syndrome[bank] != '0) begin
          err_event_o.valid = return_valid_q;
          err_event_o.syndrome = return_syndrome[bank];
          err_event_o.paddr = {line, return_half_q, 2'(bank), 3'b000};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= 1'b0;
      return_kind_q  <= READ_IDLE;
      return_half_q  <= 1'b0;
      return_lost_q  <= 1'b0;
      return_slot_q  <= '0;
    end else begin
      return_valid_q <= read_step;
      return_kind_q  <= read_kind_q;
      return_half_q  <= read_half_q;
      return_lost_q  <= read_lost_q;
      return_slot_q  <= read_slot_q;
    end
  end

  assign probe_read_done_o = return_valid_q && return_kind_q == READ_PROBE && return_half_q;

  // Line data left unreset, the slot and probe state guard it
  always_ff @(posedge clk_i) begin
    if (return_valid_q) begin
      if (return_kind_q == READ_PROBE && return_lost_q) begin
        probe_data_q[return_half_q] <= '0;
        probe_ecc_q[return_half_q] <= '0;
        probe_corrupt_q[return_half_q] <= 1'b1;
      end else if (return_kind_q == READ_PROBE) begin
        probe_data_q[return_half_q] <= return_data;
        probe_ecc_q[return_half_q] <= return_check;
        probe_corrupt_q[return_half_q] <= |return_double;
      end else begin
        buf_data_q[slot_q[return_slot_q].buffer][return_half_q] <= return_data;
        buf_ecc_q[slot_q[return_slot_q].buffer][return_half_q] <= return_check;
        buf_corrupt_q[slot_q[return_slot_q].buffer][return_half_q] <= |return_double;
      end
    end
  end

  assign probe_data_o = probe_data_q;
  assign probe_ecc_o = probe_ecc_q;
  assign probe_corrupt_o = probe_corrupt_q;

  // RELEASE CHANNEL
  // Releases leave in allocation order, each once the load queue has its mark and, for a dirty
  // line, once its data is in. The buffer is free when the last beat is accepted.
  logic [SLOT_W-1:0] rel_fifo_q[SLOTS];
  logic [SLOT_W-1:0] rel_head_q;
  logic [SLOT_W-1:0] rel_tail_q;
  logic [SLOT_CNT_W-1:0] rel_count_q;
  logic rel_beat_q;
  logic [SLOT_W-1:0] rel_slot;
  logic rel_dirty;
  logic rel_fire;
  logic rel_last;
  logic rack_fire;
  logic [SLOTS-1:0] rack_match;

  assign rel_slot = rel_fifo_q[rel_head_q];
  assign rel_dirty = slot_q[rel_slot].had == MESI_M;
  assign rel_valid_o = link_up_i && rel_count_q != '0 && slot_q[rel_slot].marked &&
      (!rel_dirty || slot_q[rel_slot].read_done);
  assign rel_fire = rel_valid_o && rel_ready_i;
  assign rel_last = rel_fire && (!rel_dirty || rel_beat_q);

  always_comb begin
    rel_o = '0;
    rel_o.op = rel_dirty ? REL_DATA : REL;
    rel_o.had = slot_q[rel_slot].had;
    rel_o.line = slot_q[rel_slot].line;
    if (rel_dirty) begin
      rel_o.beat = rel_beat_q;
      rel_o.data = buf_data_q[slot_q[rel_slot].buffer][rel_beat_q];
      rel_o.ecc = buf_ecc_q[slot_q[rel_slot].buffer][rel_beat_q];
      rel_o.corrupt = buf_corrupt_q[slot_q[rel_slot].buffer][rel_beat_q];
    end
  end

  assign rack_ready_o = link_up_i;
  assign rack_fire = rack_valid_i && rack_ready_o;

  for (genvar index = 0; index < SLOTS; index++) begin : g_rack
    assign rack_match[index] = valid_q[index] && slot_q[index].sent && slot_q[index].line == rack_i.line;
  end

  assign slot_free_o = rack_fire;

  // MARKS
  logic [SLOT_W-1:0] mark_slot;

  always_comb begin
    mark_valid_o = 1'b0;
    mark_slot = '0;
    for (int index = SLOTS - 1; index >= 0; index--) begin
      if (valid_q[index] && !slot_q[index].marked) begin
        mark_valid_o = 1'b1;
        mark_slot = SLOT_W'(index);
      end
    end
  end

  assign mark_line_o = slot_q[mark_slot].line;

  // SLOT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      buf_busy_q <= '0;
      rel_head_q <= '0;
      rel_tail_q <= '0;
      rel_count_q <= '0;
      rel_beat_q <= 1'b0;
      for (int index = 0; index < SLOTS; index++) begin
        slot_q[index] <= '0;
        rel_fifo_q[index] <= '0;
      end
    end else begin
      if (return_valid_q && return_kind_q == READ_EVICT && return_half_q) begin
        slot_q[return_slot_q].read_done <= 1'b1;
      end

      if (mark_valid_o && mark_ready_i) begin
        slot_q[mark_slot].marked <= 1'b1;
      end

      if (rel_fire) begin
        rel_beat_q <= !rel_last;
      end
      if (rel_last) begin
        slot_q[rel_slot].sent <= 1'b1;
        if (rel_dirty) begin
          buf_busy_q[slot_q[rel_slot].buffer] <= 1'b0;
        end
      end

      if (rack_fire) begin
        valid_q <= valid_q & ~rack_match;
      end

      for (int slot = 0; slot < 2; slot++) begin
        if (evict_valid_i[slot]) begin
          valid_q[slot_pick[slot]] <= 1'b1;
          slot_q[slot_pick[slot]].line <= evict_line_i[slot];
          slot_q[slot_pick[slot]].had <= evict_had_i[slot];
          slot_q[slot_pick[slot]].buffer <= buf_pick[slot];
          slot_q[slot_pick[slot]].way <= evict_way_i[slot];
          slot_q[slot_pick[slot]].mshr <= evict_mshr_i[slot];
          slot_q[slot_pick[slot]].read_done <= 1'b0;
          slot_q[slot_pick[slot]].marked <= 1'b0;
          slot_q[slot_pick[slot]].sent <= 1'b0;
          if (evict_had_i[slot] == MESI_M) begin
            buf_busy_q[buf_pick[slot]] <= 1'b1;
          end
        end
      end

      if (evict_valid_i[0]) begin
        rel_fifo_q[rel_tail_q] <= slot_pick[0];
      end
      if (evict_valid_i[1]) begin
        rel_fifo_q[rel_tail_q+SLOT_W'(evict_valid_i[0])] <= slot_pick[1];
      end
      rel_tail_q <= rel_tail_q + SLOT_W'(evict_valid_i[0]) + SLOT_W'(evict_valid_i[1]);
      rel_head_q <= rel_head_q + SLOT_W'(rel_last);
      rel_count_q <= rel_count_q + SLOT_CNT_W'(evict_valid_i[0]) + SLOT_CNT_W'(evict_valid_i[1]) -
          SLOT_CNT_W'(rel_last);
    end
  end

  // ASSERTIONS
  `LCR_ASSERT_HANDSHAKE(a_rel, rel_valid_o, rel_ready_i, rel_o)
  `LCR_ASSERT_KNOWN(a_known, {rel_valid_o, rack_ready_o, line_rd_valid_o, mark_valid_o})
  `LCR_ASSERT(a_idle_in_link_reset, !link_up_i |-> !rel_valid_o && !rack_ready_o)
  `LCR_ASSERT(a_rack_matches_one, rack_fire |-> $onehot(rack_match))
  `LCR_ASSERT(a_evict_has_slot, evict_valid_i[0] |-> evict_slot_ok_o[0])
  `LCR_ASSERT(a_evict_has_slot_1, evict_valid_i[1] |-> evict_slot_ok_o[1])
  `LCR_ASSERT(a_evict_has_buffer,
              evict_valid_i[0] && evict_had_i[0] == MESI_M |-> evict_buf_ok_o[0])
  `LCR_ASSERT(a_evict_has_buffer_1,
              evict_valid_i[1] && evict_had_i[1] == MESI_M |-> evict_buf_ok_o[1])
  `LCR_ASSERT(a_evict_lines_differ, evict_valid_i == 2'b11 |-> evict_line_i[0] != evict_line_i[1])
  `LCR_ASSERT(a_read_no_overflow,
              32'(read_count_q) + 32'(read_push[0]) + 32'(read_push[1]) <= BUFFERS)
  `LCR_ASSERT(a_probe_read_single, probe_read_valid_i |-> !busy_valid_o && !probe_pending_q)
  `LCR_ASSERT(a_lost_is_probe, read_lost_q |-> read_kind_q == READ_PROBE)
  `LCR_ASSERT(a_lost_reads_nothing, read_lost_q |-> !line_rd_valid_o)
  `LCR_ASSERT(a_rel_count, 32'(rel_count_q) <= SLOTS)
  for (genvar port = 0; port < EARLY; port++) begin : g_early_check
    for (genvar index = 0; index < SLOTS; index++) begin : g_slot
      `LCR_ASSERT(
          a_early_lookup,
          valid_q[index] |-> slot_match[port][index] == (slot_q[index].line == lookup_line_i[port]))
    end
  end
  for (genvar a = 0; a < SLOTS; a++) begin : g_unique
    `LCR_ASSERT(a_new_line_absent,
                valid_q[a] && evict_valid_i[0] |-> slot_q[a].line != evict_line_i[0])
    for (genvar b = a + 1; b < SLOTS; b++) begin : g_pair
      `LCR_ASSERT(a_one_slot_per_line,
                  valid_q[a] && valid_q[b] |-> slot_q[a].line != slot_q[b].line)
    end
  end
  `LCR_COVER(c_dirty_release, rel_fire && rel_dirty && rel_beat_q)
  `LCR_COVER(c_clean_release, rel_fire && !rel_dirty)
  `LCR_COVER(c_release_waits_for_data,
             rel_count_q != '0 && rel_dirty && !slot_q[rel_slot].read_done)
  `LCR_COVER(c_corrupt_out, rel_fire && rel_o.corrupt)
  `LCR_COVER(c_probe_before_evict,
             read_kind_q == READ_IDLE && probe_pending_q && read_count_q != '0)
  `LCR_COVER(c_buffers_full, buf_busy_q == '1)
  `LCR_COVER(c_lost_answer_behind_evict,
             probe_pending_q && probe_lost_q && read_kind_q == READ_EVICT)
  `LCR_COVER(c_two_evictions, evict_valid_i == 2'b11)

endmodule
