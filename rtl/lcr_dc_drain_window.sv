// Word window of the store drain lane, with its pick, RAM slots and merge.
module lcr_dc_drain_window
  import lcr_pkg::*;
#(
    parameter  int unsigned SLOTS      = 16,
    parameter  int unsigned WINDOW     = 8,
    localparam int unsigned SLOT_W     = $clog2(SLOTS),
    localparam int unsigned WORD_W     = $clog2(WORDS_PER_LINE),
    localparam int unsigned WORD_BYTES = XLEN / 8,
    localparam int unsigned RAMS       = BANKS * SUBBANKS
) (
    input logic clk_i,
    input logic rst_ni,

    // W0 WORD FEED
    input  logic                      push_i,
    output logic                      push_ready_o,    // a free window entry
    input  logic     [    SLOT_W-1:0] push_slot_i,
    input  csb_idx_t                  push_csb_idx_i,
    input  logic     [     SET_W-1:0] push_set_i,
    input  logic     [     WAY_W-1:0] push_way_i,
    input  logic     [    WORD_W-1:0] push_word_i,
    input  logic                      push_last_i,     // last word of its entry
    input  logic                      push_poison_i,
    input  logic     [WORD_BYTES-1:0] push_mask_i,
    input  xword_t                    push_data_i,

    // LAST WRITE OF AN ENTRY
    output logic                  done_o,
    output logic     [SLOT_W-1:0] done_slot_o,
    output csb_idx_t              done_csb_idx_o,

    // DATA ARRAY, slot A writes, slot B reads or writes
    input logic [RAMS-1:0] load_next_i,  // RAMs the loads request in the next cycle
    input logic urgent_i,  // a probe waits on a pinned line
    output logic forced_o,  // an access may take a load's RAM
    output logic wr_valid_o,
    output logic [SET_W-1:0] wr_set_o,
    output logic [WAY_W-1:0] wr_way_o,
    output logic [WORD_W-1:0] wr_word_o,
    output logic [WORD_CW_W-1:0] wr_data_o,
    input logic wr_gnt_i,
    output logic rd_valid_o,
    output logic [SET_W-1:0] rd_set_o,
    output logic [WAY_W-1:0] rd_way_o,
    output logic [WORD_W-1:0] rd_word_o,
    input logic rd_gnt_i,
    input logic [WORD_CW_W-1:0] rd_data_i,
    output logic wr2_valid_o,
    output logic [SET_W-1:0] wr2_set_o,
    output logic [WAY_W-1:0] wr2_way_o,
    output logic [WORD_W-1:0] wr2_word_o,
    output logic [WORD_CW_W-1:0] wr2_data_o,
    input logic wr2_gnt_i,
    output logic [SLOT_W-1:0] merge_slot_o,  // W1, entry of the merged word
    input logic [LINE_ADDR_W-1:0] merge_line_i,
    output lcr_err_event_t err_event_o  // W1, old word of a partial store
);

  `include "lcr_assert.svh"

  localparam int unsigned WIN_W = $clog2(WINDOW);
  localparam int unsigned COUNT_W = $clog2(WINDOW + 1);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned SUB_W = $clog2(SUBBANKS);
  localparam int unsigned RAM_W = $clog2(RAMS);

  typedef logic [WIN_W-1:0] win_idx_t;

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

  // One word of the window. Until it is ready, data holds the new bytes in its low half.
  typedef struct packed {
    word_tag_t             tag;
    logic                  ready;
    logic                  poison;
    logic [WORD_BYTES-1:0] mask;
    logic [WORD_CW_W-1:0]  data;
  } win_entry_t;

  // A picked access, driven onto the RAMs in the next cycle
  typedef struct packed {
    logic                 valid;
    logic                 write;
    logic                 forced;
    win_idx_t             index;
    word_tag_t            tag;
    logic [WORD_CW_W-1:0] data;
  } pick_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bank and sub-bank bits name the RAM.
  function automatic logic [RAM_W-1:0] ram_of(word_addr_t addr);
    return {addr.word[BANK_W-1:0], addr.set[SUB_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Index of a window word after the removals of this cycle below it
  function automatic win_idx_t shifted(win_idx_t index, logic [WINDOW-1:0] leaving);
    win_idx_t below;
    below = '0;
    for (int older = 0; older < WINDOW; older++) begin
      if (older < int'(index) && leaving[older]) begin
        below = below + win_idx_t'(1);
      end
    end
    return index - below;
  endfunction

  // Index of a one-hot window word
  function automatic win_idx_t encoded(logic [WINDOW-1:0] onehot);
    win_idx_t index;
    index = '0;
    for (int word = 0; word < WINDOW; word++) begin
      index = index | ({WIN_W{onehot[word]}} & win_idx_t'(word));
    end
    return index;
  endfunction

  // A one-hot window word after the removals of this cycle below it. Where each position lands
  // depends on the removals alone, so the late one-hot only passes an AND-OR.
  function automatic logic [WINDOW-1:0] compacted(logic [WINDOW-1:0] onehot,
                                                  logic [WINDOW-1:0] leaving);
    logic [WINDOW-1:0] result;
    result = '0;
    for (int word = 0; word < WINDOW; word++) begin
      if (onehot[word]) begin
        result[shifted(win_idx_t'(word), leaving)] = 1'b1;
      end
    end
    return result;
  endfunction

  // WORD WINDOW, entry 0 oldest
  logic [WINDOW-1:0] win_valid_q;
  logic [WINDOW-1:0] win_busy_q;  // picked, on the RAMs or in W1
  logic [WINDOW-1:0] win_passed_q;  // passed over for a load once
  win_entry_t win_q[WINDOW];
  logic [COUNT_W-1:0] win_count_q;

  logic [WINDOW-1:0] win_valid_d;
  logic [WINDOW-1:0] win_busy_d;
  logic [WINDOW-1:0] win_passed_d;
  win_entry_t win_d[WINDOW];
  logic [COUNT_W-1:0] win_count_d;

  // PICK
  logic [WINDOW-1:0][RAM_W-1:0] win_ram;
  logic [WINDOW-1:0] older_line;
  logic [WINDOW-1:0] older_word;
  logic [WINDOW-1:0] free_of_loads;
  logic [WINDOW-1:0] can_read;
  logic [WINDOW-1:0] can_write;
  logic [WINDOW-1:0] load_at;  // the word's RAM is in the load forecast
  logic [WINDOW-1:0][WINDOW-1:0] same_ram;
  logic [WINDOW-1:0] write_first;
  logic [WINDOW-1:0] write_second;
  logic [WINDOW-1:0] read_first;
  logic write_valid;
  logic read_valid;
  logic read_older_clash;
  logic read_younger_clash;
  logic second_fits;
  logic b_read;
  logic b_write;
  logic [WINDOW-1:0] pick_a_oh;
  logic [WINDOW-1:0] pick_b_oh;
  logic head_passed;
  pick_t pick_a_d;
  pick_t pick_b_d;
  pick_t pick_a_q;
  pick_t pick_b_q;

  // ISSUE AND MERGE
  logic a_fire;
  logic b_write_fire;
  logic b_read_fire;
  logic [WINDOW-1:0] gone_q;  // written in the last cycle, leaves at this edge
  logic [WINDOW-1:0] gone_d;
  logic [1:0] refused_q;  // slot A and B accesses refused in the last cycle
  win_idx_t [1:0] refused_index_q;
  logic [COUNT_W-1:0] win_kept;
  logic w1_valid_q;
  win_idx_t w1_index_q;
  word_addr_t w1_addr_q;  // assertions only
  win_entry_t w1_entry;
  xword_t old_data;
  logic old_double_error;
  xword_t merged;
  logic [WORD_ECC_W-1:0] merged_check;
  logic w1_bad;

  // W0 ENTRY
  // A full word is encoded here and enters ready to write. A partial word keeps its new bytes in
  // the low half of its data until the merge.
  logic [WORD_ECC_W-1:0] push_check;
  win_entry_t push_entry;

  lcr_ecc_enc #(
      .DATA_W(XLEN)
  ) u_full_enc (
      .data_i (push_data_i),
      .check_o(push_check)
  );

  always_comb begin
    push_entry = '0;
    push_entry.tag.slot = push_slot_i;
    push_entry.tag.csb_idx = push_csb_idx_i;
    push_entry.tag.addr.set = push_set_i;
    push_entry.tag.addr.way = push_way_i;
    push_entry.tag.addr.word = push_word_i;
    push_entry.tag.last = push_last_i;
    push_entry.ready = push_mask_i == '1;
    push_entry.poison = push_poison_i;
    push_entry.mask = push_mask_i;
    push_entry.data = {
      push_check ^ (push_poison_i ? lcr_ecc_pkg::ECC72_POISON_CHECK : '0), push_data_i
    };
  end

  assign push_ready_o = 32'(win_count_q) < WINDOW;

  // PICK
  // Up to two accesses for the next cycle, oldest first, from the window flops and the load
  // forecast. No access passes an older word of its address, and the last word of an entry
  // passes no older word of its line, so it is written after all the others.
  always_comb begin
    for (int index = 0; index < WINDOW; index++) begin
      win_ram[index] = ram_of(win_q[index].tag.addr);
      older_line[index] = 1'b0;
      older_word[index] = 1'b0;
      for (int older = 0; older < index; older++) begin
        if (win_valid_q[older] && win_q[older].tag.addr.set == win_q[index].tag.addr.set &&
            win_q[older].tag.addr.way == win_q[index].tag.addr.way) begin
          older_line[index] = 1'b1;
          if (win_q[older].tag.addr.word == win_q[index].tag.addr.word) begin
            older_word[index] = 1'b1;
          end
        end
      end
      load_at[index] = load_next_i[win_ram[index]];
      free_of_loads[index] = !load_at[index] || urgent_i || win_passed_q[index];
      can_read[index] = win_valid_q[index] && !win_busy_q[index] && !win_q[index].ready &&
          !older_word[index] && free_of_loads[index];
      can_write[index] = win_valid_q[index] && !win_busy_q[index] && win_q[index].ready &&
          !older_word[index] && !(win_q[index].tag.last && older_line[index]) &&
          free_of_loads[index];
    end
  end

  // Slot A takes the oldest write and slot B the oldest read, chosen side by side. When both are
  // on one RAM, the younger of the two waits. Without a read, slot B takes the second oldest write
  // if it is on another RAM and the two are not both last words. Every choice is one-hot and each
  // pair of words is compared from flops, so no index is encoded, counted or decoded before the
  // slot registers.
  always_comb begin
    for (int index = 0; index < WINDOW; index++) begin
      logic writes_below;
      logic two_writes_below;
      logic reads_below;
      writes_below = 1'b0;
      two_writes_below = 1'b0;
      reads_below = 1'b0;
      for (int older = 0; older < index; older++) begin
        writes_below = writes_below | can_write[older];
        reads_below  = reads_below | can_read[older];
        for (int oldest = 0; oldest < older; oldest++) begin
          two_writes_below = two_writes_below | (can_write[oldest] & can_write[older]);
        end
      end
      write_first[index]  = can_write[index] && !writes_below;
      write_second[index] = can_write[index] && writes_below && !two_writes_below;
      read_first[index]   = can_read[index] && !reads_below;
      for (int other = 0; other < WINDOW; other++) begin
        same_ram[index][other] = win_ram[index] == win_ram[other];
      end
    end
  end

  assign write_valid = |can_write;
  assign read_valid  = |can_read;

  always_comb begin
    read_older_clash   = 1'b0;
    read_younger_clash = 1'b0;
    second_fits        = 1'b0;
    for (int write = 0; write < WINDOW; write++) begin
      for (int other = 0; other < WINDOW; other++) begin
        if (other < write) begin
          read_older_clash = read_older_clash |
              (write_first[write] & read_first[other] & same_ram[write][other]);
        end else if (other > write) begin
          read_younger_clash = read_younger_clash |
              (write_first[write] & read_first[other] & same_ram[write][other]);
          second_fits = second_fits | (write_first[write] & write_second[other] &
              !same_ram[write][other] & !(win_q[write].tag.last & win_q[other].tag.last));
        end
      end
    end
  end

  assign b_read = read_valid && !read_younger_clash;
  assign b_write = !read_valid && second_fits;
  assign pick_a_oh = write_first;
  assign pick_b_oh = ({WINDOW{b_read}} & read_first) | ({WINDOW{b_write}} & write_second);

  // The head is passed over when the forecast alone kept it from the pick.
  assign head_passed = win_valid_q[0] && !win_busy_q[0] && !free_of_loads[0];

  always_comb begin
    pick_a_d        = '0;
    pick_b_d        = '0;
    pick_a_d.valid  = write_valid && !read_older_clash;
    pick_a_d.index  = encoded(pick_a_oh);
    pick_a_d.write  = 1'b1;
    pick_a_d.forced = |(pick_a_oh & load_at);
    pick_b_d.valid  = b_read || b_write;
    pick_b_d.write  = b_write;
    pick_b_d.index  = encoded(pick_b_oh);
    pick_b_d.forced = |(pick_b_oh & load_at);
    for (int index = 0; index < WINDOW; index++) begin
      if (pick_a_oh[index]) begin
        pick_a_d.tag  = pick_a_d.tag | win_q[index].tag;
        pick_a_d.data = pick_a_d.data | win_q[index].data;
      end
      if (pick_b_oh[index]) begin
        pick_b_d.tag = pick_b_d.tag | win_q[index].tag;
      end
      if (b_write && write_second[index]) begin
        pick_b_d.data = pick_b_d.data | win_q[index].data;
      end
    end
  end

  // ISSUE
  // The slot registers drive the RAMs. Only the control pipe's fills, line reads and scrubs can
  // refuse them, and a refused word goes back to the window.
  assign wr_valid_o = pick_a_q.valid;
  assign wr_set_o = pick_a_q.tag.addr.set;
  assign wr_way_o = pick_a_q.tag.addr.way;
  assign wr_word_o = pick_a_q.tag.addr.word;
  assign wr_data_o = pick_a_q.data;

  assign rd_valid_o = pick_b_q.valid && !pick_b_q.write;
  assign rd_set_o = pick_b_q.tag.addr.set;
  assign rd_way_o = pick_b_q.tag.addr.way;
  assign rd_word_o = pick_b_q.tag.addr.word;

  assign wr2_valid_o = pick_b_q.valid && pick_b_q.write;
  assign wr2_set_o = pick_b_q.tag.addr.set;
  assign wr2_way_o = pick_b_q.tag.addr.way;
  assign wr2_word_o = pick_b_q.tag.addr.word;
  assign wr2_data_o = pick_b_q.data;

  assign forced_o = pick_a_q.valid && pick_a_q.forced || pick_b_q.valid && pick_b_q.forced;

  assign a_fire = wr_valid_o && wr_gnt_i;
  assign b_write_fire = wr2_valid_o && wr2_gnt_i;
  assign b_read_fire = rd_valid_o && rd_gnt_i;

  // A written word leaves the window at the next edge and a refused one is freed for the pick one
  // cycle later, so the late grants reach only a few flops and not the window moves.
  always_comb begin
    gone_d = '0;
    if (a_fire) begin
      gone_d[shifted(pick_a_q.index, gone_q)] = 1'b1;
    end
    if (b_write_fire) begin
      gone_d[shifted(pick_b_q.index, gone_q)] = 1'b1;
    end
  end

  always_comb begin
    done_o = 1'b0;
    done_slot_o = pick_a_q.tag.slot;
    done_csb_idx_o = pick_a_q.tag.csb_idx;
    if (a_fire && pick_a_q.tag.last) begin
      done_o = 1'b1;
    end else if (b_write_fire && pick_b_q.tag.last) begin
      done_o = 1'b1;
      done_slot_o = pick_b_q.tag.slot;
      done_csb_idx_o = pick_b_q.tag.csb_idx;
    end
  end

  // W1 MERGE
  /* verilator lint_off UNUSEDSIGNAL */
  // The merge rewrites the check bits, so the corrected old ones go unused.
  logic [WORD_ECC_W-1:0] old_check;
  logic old_single_error;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_ECC_W-1:0] old_syndrome;

  assign w1_entry = win_q[w1_index_q];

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
      merged[byte_index*8+:8] = w1_entry.mask[byte_index] ?
          w1_entry.data[byte_index*8+:8] : old_data[byte_index*8+:8];
    end
  end

  lcr_ecc_enc #(
      .DATA_W(XLEN)
  ) u_enc (
      .data_i (merged),
      .check_o(merged_check)
  );

  // Poisoned store data and an uncorrectable old word both leave the word uncorrectable.
  assign w1_bad = w1_entry.poison || old_double_error;

  // Error event of the old word
  always_comb begin
    err_event_o = '0;
    err_event_o.valid = w1_valid_q && old_syndrome != '0;
    err_event_o.uncorrectable = old_double_error;
    err_event_o.source = ERR_SRC_DRAIN;
    err_event_o.syndrome = old_syndrome;
    err_event_o.paddr = {merge_line_i, w1_entry.tag.addr.word, 3'b000};
  end

  assign merge_slot_o = w1_entry.tag.slot;

  // WINDOW UPDATE
  // State changes land on the current entries first. Then the written words leave, the younger
  // ones move up, and the word fed by W0 enters behind them.
  always_comb begin
    logic [WINDOW-1:0] busy;
    logic [WINDOW-1:0] passed;
    win_entry_t entries[WINDOW];

    busy   = win_busy_q;
    passed = win_passed_q;
    for (int index = 0; index < WINDOW; index++) begin
      entries[index] = win_q[index];
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (refused_q[slot]) begin
        busy[refused_index_q[slot]] = 1'b0;
      end
    end
    if (w1_valid_q) begin
      busy[w1_index_q] = 1'b0;
      entries[w1_index_q].ready = 1'b1;
      entries[w1_index_q].data = {
        merged_check ^ (w1_bad ? lcr_ecc_pkg::ECC72_POISON_CHECK : '0), merged
      };
    end
    busy = busy | ({WINDOW{pick_a_d.valid}} & pick_a_oh) | pick_b_oh;
    if (head_passed) begin
      passed[0] = 1'b1;
    end

    win_valid_d  = '0;
    win_busy_d   = '0;
    win_passed_d = '0;
    for (int index = 0; index < WINDOW; index++) begin
      win_d[index] = win_q[index];
    end
    for (int index = 0; index < WINDOW; index++) begin
      if (win_valid_q[index] && !gone_q[index]) begin
        win_valid_d[shifted(win_idx_t'(index), gone_q)] = 1'b1;
        win_busy_d[shifted(win_idx_t'(index), gone_q)] = busy[index];
        win_passed_d[shifted(win_idx_t'(index), gone_q)] = passed[index];
        win_d[shifted(win_idx_t'(index), gone_q)] = entries[index];
      end
    end
    if (push_i) begin
      win_valid_d[win_kept[WIN_W-1:0]] = 1'b1;
      win_busy_d[win_kept[WIN_W-1:0]] = 1'b0;
      win_passed_d[win_kept[WIN_W-1:0]] = 1'b0;
      win_d[win_kept[WIN_W-1:0]] = push_entry;
    end
  end

  assign win_kept = win_count_q - COUNT_W'($countones(gone_q));
  assign win_count_d = win_kept + COUNT_W'(push_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q     <= '0;
      win_busy_q      <= '0;
      win_passed_q    <= '0;
      win_count_q     <= '0;
      pick_a_q        <= '0;
      pick_b_q        <= '0;
      w1_valid_q      <= 1'b0;
      w1_index_q      <= '0;
      w1_addr_q       <= '0;
      gone_q          <= '0;
      refused_q       <= '0;
      refused_index_q <= '0;
    end else begin
      win_valid_q <= win_valid_d;
      win_busy_q <= win_busy_d;
      win_passed_q <= win_passed_d;
      win_count_q <= win_count_d;
      pick_a_q <= pick_a_d;
      pick_a_q.index <= encoded(compacted(pick_a_oh, gone_q));
      pick_b_q <= pick_b_d;
      pick_b_q.index <= encoded(compacted(pick_b_oh, gone_q));
      w1_valid_q <= b_read_fire;
      w1_index_q <= shifted(pick_b_q.index, gone_q);
      gone_q <= gone_d;
      refused_q <= {pick_b_q.valid && !b_write_fire && !b_read_fire, pick_a_q.valid && !a_fire};
      refused_index_q <= {shifted(pick_b_q.index, gone_q), shifted(pick_a_q.index, gone_q)};
      w1_addr_q <= pick_b_q.tag.addr;
    end
  end

  // Word payloads left unreset, the valid bits guard them
  always_ff @(posedge clk_i) begin
    for (int index = 0; index < WINDOW; index++) begin
      win_q[index] <= win_d[index];
    end
  end

  // ASSERTIONS
  `LCR_ASSERT_KNOWN(a_ram_valid_known, {wr_valid_o, rd_valid_o, wr2_valid_o})
  `LCR_ASSERT(a_window_count, 32'(win_count_q) == $countones(win_valid_q))
  `LCR_ASSERT(a_window_packed, (win_valid_q & (win_valid_q + WINDOW'(1))) == '0)
  `LCR_ASSERT(a_busy_valid, (win_busy_q & ~win_valid_q) == '0)
  `LCR_ASSERT(a_gone_busy, (gone_q & ~(win_valid_q & win_busy_q)) == '0)
  `LCR_ASSERT(
      a_pick_a_write,
      pick_a_q.valid |-> win_valid_q[pick_a_q.index] && win_busy_q[pick_a_q.index] && win_q[pick_a_q.index].ready && !older_word[pick_a_q.index] && !(pick_a_q.tag.last && older_line[pick_a_q.index]))
  `LCR_ASSERT(a_pick_b_busy,
              pick_b_q.valid |-> win_valid_q[pick_b_q.index] && win_busy_q[pick_b_q.index])
  `LCR_ASSERT(a_pick_b_read,
              rd_valid_o |-> !win_q[pick_b_q.index].ready && !older_word[pick_b_q.index])
  `LCR_ASSERT(
      a_pick_b_write,
      wr2_valid_o |-> win_q[pick_b_q.index].ready && !older_word[pick_b_q.index] && !(pick_b_q.tag.last && older_line[pick_b_q.index]))
  `LCR_ASSERT(a_picks_differ,
              pick_a_q.valid && pick_b_q.valid |-> pick_a_q.index != pick_b_q.index && ram_of(
              pick_a_q.tag.addr) != ram_of(pick_b_q.tag.addr))
  `LCR_ASSERT(a_one_done, !(a_fire && pick_a_q.tag.last && b_write_fire && pick_b_q.tag.last))
  `LCR_ASSERT(
      a_merge_target,
      w1_valid_q |-> win_valid_q[w1_index_q] && win_busy_q[w1_index_q] && !w1_entry.ready && w1_entry.tag.addr == w1_addr_q)
  `LCR_ASSERT(a_pick_a_is_write, pick_a_q.valid |-> pick_a_q.write)
  `LCR_COVER(c_partial_merge, w1_valid_q && !w1_entry.poison)
  `LCR_COVER(c_poison, w1_valid_q && w1_bad)
  `LCR_COVER(c_read_blocked_by_word, win_valid_q[1] && !win_q[1].ready && older_word[1])
  `LCR_COVER(
      c_last_waits_for_line,
      win_valid_q[1] && win_q[1].ready && win_q[1].tag.last && older_line[1] && !older_word[1])
  `LCR_COVER(
      c_same_line_writes,
      a_fire && b_write_fire && pick_a_q.tag.addr.set == pick_b_q.tag.addr.set && pick_a_q.tag.addr.way == pick_b_q.tag.addr.way)
  `LCR_COVER(c_read_and_write, b_read_fire && a_fire)
  `LCR_COVER(c_two_writes, a_fire && b_write_fire)
  `LCR_COVER(c_write_passes, a_fire && pick_a_q.index != '0)
  `LCR_COVER(c_passed_over, head_passed)
  `LCR_COVER(c_forced_access, forced_o)
  `LCR_COVER(c_refused, wr_valid_o && !wr_gnt_i)
  `LCR_COVER(c_window_full, 32'(win_count_q) == WINDOW)

endmodule
