// Physical memory protection check of one data access.
module lcr_pmp
  import lcr_pkg::*;
(
    input  pa_t          paddr_i,
    input  lcr_size_e    size_i,
    input  lcr_acc_e     acc_i,
    input  lcr_pmp_cfg_t cfg_i,
    output logic         fault_o
);

  `include "lcr_assert.svh"

  localparam int unsigned WORD_OFF_W = 2;  // pmpaddr counts 4-byte words
  localparam int unsigned LINE_WORD_W = LINE_OFF_W - WORD_OFF_W;
  localparam int unsigned LINE_NUM_W = PMP_ADDR_W - LINE_WORD_W;
  localparam int unsigned SIZE_MASK_W = 3;

  typedef logic [LINE_NUM_W-1:0] line_num_t;
  typedef logic [LINE_WORD_W-1:0] line_word_t;
  typedef logic [PMP_NUM-1:0] entries_t;

  // Magnitude compare as a tree of (less, equal) pairs, since a plain less-than
  // synthesizes into a ripple chain as long as the line number.
  function automatic logic [1:0] compare_lines(line_num_t left, line_num_t right);
    localparam int unsigned TREE_W = 1 << $clog2(LINE_NUM_W);
    logic [TREE_W-1:0] less;
    logic [TREE_W-1:0] equal;
    less  = ~TREE_W'(left) & TREE_W'(right);
    equal = ~(TREE_W'(left) ^ TREE_W'(right));
    for (int unsigned step = 1; step < TREE_W; step <<= 1) begin
      for (int unsigned low = 0; low + step < TREE_W; low += 2 * step) begin
        less[low]  = less[low+step] || (equal[low+step] && less[low]);
        equal[low] = equal[low+step] && equal[low];
      end
    end
    return {less[0], equal[0]};
  endfunction

  // Bits below each position, in log depth
  function automatic entries_t lower_any(entries_t bits);
    entries_t below;
    below = bits << 1;
    for (int unsigned shift = 1; shift < PMP_NUM; shift <<= 1) begin
      below |= below << shift;
    end
    return below;
  endfunction

  // ACCESS BOUNDS
  // Accesses stay inside one line, so both ends share the line number and differ only in the
  // word inside it.
  logic       [SIZE_MASK_W-1:0] size_mask;
  logic       [ LINE_OFF_W-1:0] last_offset;  // byte offset of the last byte
  line_num_t                    line;
  line_word_t                   first_word;
  line_word_t                   last_word;
  logic                         unused_offset;

  assign size_mask = SIZE_MASK_W'((1 << size_i) - 1);
  assign last_offset = paddr_i[LINE_OFF_W-1:0] + LINE_OFF_W'(size_mask);
  assign line = paddr_i[PA_W-1:LINE_OFF_W];
  assign first_word = paddr_i[LINE_OFF_W-1:WORD_OFF_W];
  assign last_word = last_offset[LINE_OFF_W-1:WORD_OFF_W];
  assign unused_offset = ^last_offset[WORD_OFF_W-1:0];

  // BOUNDARY COMPARES
  entries_t line_equal;
  entries_t first_below;  // first word lies below pmpaddr
  entries_t last_below;  // last word lies below pmpaddr

  for (genvar entry = 0; entry < PMP_NUM; entry++) begin : g_boundary
    line_word_t addr_word;
    logic [1:0] line_order;  // {less, equal}

    assign addr_word = cfg_i.addr[entry][LINE_WORD_W-1:0];
    assign line_order = compare_lines(line, cfg_i.addr[entry][PMP_ADDR_W-1:LINE_WORD_W]);
    assign line_equal[entry] = line_order[0];
    assign first_below[entry] = line_order[1] || (line_order[0] && first_word < addr_word);
    assign last_below[entry] = line_order[1] || (line_order[0] && last_word < addr_word);
  end

  // ENTRY MATCH
  entries_t match_any;
  entries_t match_all;

  for (genvar entry = 0; entry < PMP_NUM; entry++) begin : g_match
    line_word_t addr_word;
    line_word_t care_word;
    logic       line_in;
    logic       first_in;
    logic       last_in;
    logic       middle_in;
    logic       tor_any;
    logic       tor_all;
    logic       lower_first_below;
    logic       lower_last_below;

    assign addr_word = cfg_i.addr[entry][LINE_WORD_W-1:0];
    assign care_word = cfg_i.care[entry][LINE_WORD_W-1:0];

    // Top of range, with entry 0 starting at address 0
    if (entry == 0) begin : g_bottom
      assign lower_first_below = 1'b0;
      assign lower_last_below  = 1'b0;
    end else begin : g_upper
      assign lower_first_below = first_below[entry-1];
      assign lower_last_below  = last_below[entry-1];
    end

    assign tor_all = !lower_first_below && last_below[entry];
    assign tor_any = cfg_i.ordered[entry] && first_below[entry] && !lower_last_below;

    // Naturally aligned region
    assign line_in = ((line ^ cfg_i.addr[entry][PMP_ADDR_W-1:LINE_WORD_W]) &
                      cfg_i.care[entry][PMP_ADDR_W-1:LINE_WORD_W]) == '0;
    assign first_in = line_in && ((first_word ^ addr_word) & care_word) == '0;
    assign last_in = line_in && ((last_word ^ addr_word) & care_word) == '0;

    // A misaligned doubleword can cover a 4-byte region with neither of its end words.
    assign middle_in = cfg_i.na4[entry] && line_equal[entry] && first_word < addr_word &&
        addr_word < last_word;

    assign match_any[entry] = (cfg_i.tor[entry] && tor_any) ||
        (cfg_i.natural[entry] && (first_in || last_in || middle_in));
    assign match_all[entry] = (cfg_i.tor[entry] && tor_all) ||
        (cfg_i.natural[entry] && first_in && last_in);
  end

  // PRIORITY
  // The lowest matching entry decides, picked as a one-hot mask rather than by a chain of muxes.
  entries_t lowest_match;
  entries_t access_ok;
  logic     found;
  logic     covered;
  logic     permitted;

  assign lowest_match = match_any & ~lower_any(match_any);
  assign found = |match_any;
  assign covered = |(lowest_match & match_all);

  always_comb begin
    case (acc_i)
      ACC_STORE: access_ok = cfg_i.store_ok;
      ACC_AMO:   access_ok = cfg_i.amo_ok;
      default:   access_ok = cfg_i.load_ok;
    endcase
  end

  assign permitted = |(lowest_match & access_ok);

  // A partial match fails in every mode.
  assign fault_o   = found ? !(covered && permitted) : !cfg_i.unmatched_ok;

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  always_comb begin
    if (!$isunknown({paddr_i, size_i, acc_i, cfg_i})) begin
      `LCR_ASSERT_I(a_fault_known, !$isunknown(fault_o))
      `LCR_ASSERT_I(a_lowest_match_onehot, $onehot0(lowest_match))
    end
  end
`endif

endmodule
