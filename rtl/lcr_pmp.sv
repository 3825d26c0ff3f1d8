// Physical memory protection check of one data access.
module lcr_pmp
  import lcr_pkg::*;
(
    input  pa_t       paddr_i,
    input  lcr_size_e size_i,
    input  lcr_acc_e  acc_i,
    input  lcr_csr_t  csr_i,
    output logic      fault_o
);

  `include "lcr_assert.svh"

  localparam int unsigned WORD_OFF_W = 2;  // pmpaddr counts 4-byte words
  localparam int unsigned LINE_WORD_W = LINE_OFF_W - WORD_OFF_W;
  localparam int unsigned LINE_NUM_W = PMP_ADDR_W - LINE_WORD_W;
  localparam int unsigned SIZE_MASK_W = 3;

  typedef logic [PMP_ADDR_W-1:0] pmp_addr_t;
  typedef logic [LINE_NUM_W-1:0] line_num_t;
  typedef logic [LINE_WORD_W-1:0] line_word_t;

  // Prefix AND from bit 0, in log depth: bit k is set when bits k..0 all are.
  function automatic pmp_addr_t trailing_ones(pmp_addr_t addr);
    pmp_addr_t ones;
    ones = addr;
    for (int unsigned shift = 1; shift < PMP_ADDR_W; shift <<= 1) begin
      ones &= (ones << shift) | ((pmp_addr_t'(1) << shift) - pmp_addr_t'(1));
    end
    return ones;
  endfunction

  // ACCESS BOUNDS
  // Accesses stay inside one line, so both ends share the line number and differ only in the
  // word inside it.
  logic       [SIZE_MASK_W-1:0] size_mask;
  logic       [ LINE_OFF_W-1:0] last_offset;  // byte offset of the last byte
  line_num_t                    line;
  line_word_t                   first_word;
  line_word_t                   last_word;
  logic                         machine;
  logic                         unused_csr;
  logic                         unused_offset;

  assign size_mask = SIZE_MASK_W'((1 << size_i) - 1);
  assign last_offset = paddr_i[LINE_OFF_W-1:0] + LINE_OFF_W'(size_mask);
  assign line = paddr_i[PA_W-1:LINE_OFF_W];
  assign first_word = paddr_i[LINE_OFF_W-1:WORD_OFF_W];
  assign last_word = last_offset[LINE_OFF_W-1:WORD_OFF_W];
  assign unused_offset = ^last_offset[WORD_OFF_W-1:0];

  assign machine = data_priv(csr_i) == PRIV_M;
  assign unused_csr = ^{csr_i.sum, csr_i.mxr, csr_i.satp_mode, csr_i.asid};

  // BOUNDARY COMPARES
  logic [PMP_NUM-1:0] line_equal;
  logic [PMP_NUM-1:0] first_below;  // first word lies below pmpaddr
  logic [PMP_NUM-1:0] last_below;  // last word lies below pmpaddr

  for (genvar entry = 0; entry < PMP_NUM; entry++) begin : g_boundary
    line_num_t  addr_line;
    line_word_t addr_word;
    logic       line_less;

    assign addr_line = csr_i.pmpaddr[entry][PMP_ADDR_W-1:LINE_WORD_W];
    assign addr_word = csr_i.pmpaddr[entry][LINE_WORD_W-1:0];
    assign line_less = line < addr_line;
    assign line_equal[entry] = line == addr_line;
    assign first_below[entry] = line_less || (line_equal[entry] && first_word < addr_word);
    assign last_below[entry] = line_less || (line_equal[entry] && last_word < addr_word);
  end

  // ENTRY MATCH
  logic [PMP_NUM-1:0] match_any;
  logic [PMP_NUM-1:0] match_all;

  for (genvar entry = 0; entry < PMP_NUM; entry++) begin : g_match
    lcr_pmp_mode_e mode;
    pmp_addr_t     addr;
    pmp_addr_t     ignore;
    logic          line_in;
    logic          first_in;
    logic          last_in;
    logic          middle_in;
    logic          tor_any;
    logic          tor_all;
    logic          lower_first_below;
    logic          lower_last_below;
    logic          ordered;

    assign mode = lcr_pmp_mode_e'(csr_i.pmpcfg[entry][PMPCFG_A_LO+:2]);
    assign addr = csr_i.pmpaddr[entry];

    // Top of range, with entry 0 starting at address 0
    if (entry == 0) begin : g_bottom
      assign lower_first_below = 1'b0;
      assign lower_last_below = 1'b0;
      assign ordered = 1'b1;
    end else begin : g_upper
      assign lower_first_below = first_below[entry-1];
      assign lower_last_below = last_below[entry-1];
      assign ordered = csr_i.pmpaddr[entry-1] < addr;
    end

    assign tor_all = !lower_first_below && last_below[entry];
    assign tor_any = ordered && first_below[entry] && !lower_last_below;

    // Naturally aligned region
    assign ignore = (mode == PMP_NAPOT) ? (trailing_ones(addr) << 1) | pmp_addr_t'(1) : '0;
    assign line_in = ((line ^ addr[PMP_ADDR_W-1:LINE_WORD_W]) & ~ignore[PMP_ADDR_W-1:LINE_WORD_W]) == '0;
    assign first_in = line_in &&
        ((first_word ^ addr[LINE_WORD_W-1:0]) & ~ignore[LINE_WORD_W-1:0]) == '0;
    assign last_in = line_in &&
        ((last_word ^ addr[LINE_WORD_W-1:0]) & ~ignore[LINE_WORD_W-1:0]) == '0;

    // A misaligned doubleword can cover a 4-byte region with neither of its end words.
    assign middle_in = mode == PMP_NA4 && line_equal[entry] &&
        first_word < addr[LINE_WORD_W-1:0] && addr[LINE_WORD_W-1:0] < last_word;

    always_comb begin
      case (mode)
        PMP_TOR: begin
          match_any[entry] = tor_any;
          match_all[entry] = tor_all;
        end
        PMP_NA4, PMP_NAPOT: begin
          match_any[entry] = first_in || last_in || middle_in;
          match_all[entry] = first_in && last_in;
        end
        default: begin
          match_any[entry] = 1'b0;
          match_all[entry] = 1'b0;
        end
      endcase
    end
  end

  // PRIORITY
  logic       found;
  logic       covered;
  logic [7:0] config_bits;
  logic       permitted;

  always_comb begin
    found       = 1'b0;
    covered     = 1'b0;
    config_bits = '0;
    for (int entry = PMP_NUM - 1; entry >= 0; entry--) begin
      if (match_any[entry]) begin
        found       = 1'b1;
        covered     = match_all[entry];
        config_bits = csr_i.pmpcfg[entry];
      end
    end
  end

  always_comb begin
    case (acc_i)
      ACC_STORE: permitted = config_bits[PMPCFG_W];
      ACC_AMO:   permitted = config_bits[PMPCFG_R] && config_bits[PMPCFG_W];
      default:   permitted = config_bits[PMPCFG_R];
    endcase
  end

  // A partial match fails in every mode. M-mode obeys only locked entries and passes when
  // nothing matches.
  assign fault_o = found ?
      (!covered || ((!machine || config_bits[PMPCFG_L]) && !permitted)) : !machine;

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  always_comb begin
    if (!$isunknown({paddr_i, size_i, acc_i, csr_i})) begin
      `LCR_ASSERT_I(a_fault_known, !$isunknown(fault_o))
      `LCR_ASSERT_I(a_all_implies_any, (match_all & ~match_any) == '0)
    end
  end
`endif

endmodule
