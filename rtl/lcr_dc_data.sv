// Data banks of the cache with sub-bank arbitration and load read align.
module lcr_dc_data
  import lcr_pkg::*;
#(
    localparam int unsigned WORD_W = $clog2(WORDS_PER_LINE)
) (
    input logic clk_i,
    input logic rst_ni,

    // LOADS, L2
    input  logic            [LD_PIPES-1:0]            ld_valid_i,    // live and tags readable
    input  pa_t             [LD_PIPES-1:0]            ld_paddr_i,
    input  lcr_size_e       [LD_PIPES-1:0]            ld_size_i,
    input  logic            [LD_PIPES-1:0][WAY_W-1:0] ld_way_i,
    output logic            [LD_PIPES-1:0]            ld_granted_o,
    input  lcr_dc_grp_req_t [LD_PIPES-1:0]            ld_grp_i,      // vector window half
    input  logic            [LD_PIPES-1:0]            ld_held_i,     // pass of the held line

    // LOADS, L0 tag reads, for the forecast of their L2 RAMs
    input lcr_dc_tag_req_t [LD_PIPES-1:0] ld_tag_req_i,

    // HELD LINE, a probe waits on it for loads that have not read it
    input logic             hold_urgent_i,
    input logic [SET_W-1:0] hold_set_i,

    // LOADS, L3
    output lcr_dc_ld_data_t [LD_PIPES-1:0] ld_data_o,
    output logic [LD_PIPES-1:0][1:0][WORD_CW_W-1:0] ld_word_o,  // RAM words read
    input logic [LD_PIPES-1:0] ld_buf_valid_i,  // words from the buffer
    input logic [LD_PIPES-1:0] ld_buf_marked_i,  // uncorrectable mark, no words
    output logic [LD_PIPES-1:0] ld_marked_o,  // served with the mark
    input logic [LD_PIPES-1:0][1:0][WORD_CW_W-1:0] ld_buf_word_i,
    output lcr_dc_grp_data_t [LD_PIPES-1:0] ld_grp_data_o,

    // FILL WRITE, one word per bank
    input logic                            fill_valid_i,
    input logic [SET_W-1:0]                fill_set_i,
    input logic [WAY_W-1:0]                fill_way_i,
    input logic                            fill_beat_i,
    input logic [BANKS-1:0][WORD_CW_W-1:0] fill_data_i,

    // LINE READ FOR PROBES AND EVICTIONS, one word per bank
    input  logic                            line_rd_valid_i,
    input  logic [SET_W-1:0]                line_rd_set_i,
    input  logic [WAY_W-1:0]                line_rd_way_i,
    input  logic                            line_rd_half_i,
    output logic                            line_rd_gnt_o,
    output logic [BANKS-1:0][WORD_CW_W-1:0] line_rd_data_o,   // cycle after the grant

    // SCRUB WRITE
    input  logic                 scrub_wr_valid_i,
    input  logic [    SET_W-1:0] scrub_wr_set_i,
    input  logic [    WAY_W-1:0] scrub_wr_way_i,
    input  logic [   WORD_W-1:0] scrub_wr_word_i,
    input  logic [WORD_CW_W-1:0] scrub_wr_data_i,
    output logic                 scrub_wr_gnt_o,

    // DRAIN, slot A writes, slot B reads or writes
    input logic drain_forced_i,  // the drain may take a load's RAM
    input logic drain_rd_valid_i,
    input logic [SET_W-1:0] drain_rd_set_i,
    input logic [WAY_W-1:0] drain_rd_way_i,
    input logic [WORD_W-1:0] drain_rd_word_i,
    output logic drain_rd_gnt_o,
    output logic [WORD_CW_W-1:0] drain_rd_data_o,  // cycle after the grant
    input logic drain_wr_valid_i,
    input logic [SET_W-1:0] drain_wr_set_i,
    input logic [WAY_W-1:0] drain_wr_way_i,
    input logic [WORD_W-1:0] drain_wr_word_i,
    input logic [WORD_CW_W-1:0] drain_wr_data_i,
    output logic drain_wr_gnt_o,
    input logic drain_wr2_valid_i,
    input logic [SET_W-1:0] drain_wr2_set_i,
    input logic [WAY_W-1:0] drain_wr2_way_i,
    input logic [WORD_W-1:0] drain_wr2_word_i,
    input logic [WORD_CW_W-1:0] drain_wr2_data_i,
    output logic drain_wr2_gnt_o,
    output logic [BANKS*SUBBANKS-1:0] load_next_o  // RAMs the loads request in the next cycle
);

  `include "lcr_assert.svh"

  localparam int unsigned RAMS = BANKS * SUBBANKS;
  localparam int unsigned RAM_W = $clog2(RAMS);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned SUB_W = $clog2(SUBBANKS);
  localparam int unsigned BYTE_OFF_W = 3;
  localparam int unsigned SET_HIGH_W = SET_W - SUB_W;
  localparam int unsigned SCRUB_WAIT_MAX = 15;  // cycles a scrub write yields to loads
  localparam int unsigned SCRUB_WAIT_W = $clog2(SCRUB_WAIT_MAX + 1);

  typedef logic [DATA_ROW_W-1:0] row_t;

  function automatic row_t make_row(logic [SET_HIGH_W-1:0] set_high, logic [WAY_W-1:0] way,
                                    logic half);
    return {set_high, way, half};
  endfunction

  logic [RAMS-1:0] ram_req;
  logic [RAMS-1:0] ram_we;
  row_t [RAMS-1:0] ram_addr;
  logic [RAMS-1:0][WORD_CW_W-1:0] ram_rdata;

  logic [LD_PIPES-1:0][BANK_W-1:0] first_bank;
  logic [LD_PIPES-1:0][BANK_W-1:0] second_bank;
  logic [LD_PIPES-1:0] second_half;
  logic [LD_PIPES-1:0] two_words;
  logic [LD_PIPES-1:0][SUB_W-1:0] sub;
  logic [LD_PIPES-1:0][RAMS-1:0] use_ram;
  logic [LD_PIPES-1:0][RAMS-1:0] may_use_ram;
  logic [LD_PIPES-1:0][RAMS-1:0] use_half;
  logic [LD_PIPES-1:0][RAMS-1:0] lose;
  logic [LD_PIPES-1:0][RAMS-1:0] ld_read;
  logic same_line;
  logic [RAMS-1:0] share;
  logic [RAMS-1:0] conflict;
  logic loser;
  logic [RAMS-1:0] held_use;
  logic held_next_q;  // a load of the held set is in L1
  logic held_now_q;  // and now in L2
  logic [RAMS-1:0] held_yield;

  logic [RAMS-1:0] drain_rd_req;
  logic [RAMS-1:0] drain_wr_req;
  logic [RAMS-1:0] drain_wr2_req;
  logic [RAMS-1:0] drain_rd_gnt;
  logic [RAMS-1:0] drain_wr_gnt;
  logic [RAMS-1:0] drain_wr2_gnt;
  logic [RAMS-1:0] load_next_d;
  logic [RAMS-1:0] load_next_q;
  logic [RAMS-1:0] load_now_q;  // RAMs the loads in L2 may request
  logic [SCRUB_WAIT_W-1:0] scrub_wait_q;  // cycles the scrub write has yielded to loads
  logic scrub_yield;
  logic [RAMS-1:0] drain_take;
  logic [RAMS-1:0] fill_take;
  logic [RAMS-1:0] line_rd_take;
  logic [RAMS-1:0] scrub_take;
  logic [RAMS-1:0] ctrl_take;
  logic [SUB_W-1:0] line_rd_sub_q;

  logic load_first_q;
  logic [RAM_W-1:0] drain_rd_ram_q;

  logic [LD_PIPES-1:0] l3_valid_q;
  logic [LD_PIPES-1:0][BANK_W-1:0] l3_bank_q;
  logic [LD_PIPES-1:0][SUB_W-1:0] l3_sub_q;
  logic [LD_PIPES-1:0][BYTE_OFF_W-1:0] l3_offset_q;
  logic [LD_PIPES-1:0] l3_two_q;
  logic [LD_PIPES-1:0] l3_grp_q;
  logic [LD_PIPES-1:0][BANKS-1:0] l3_grp_banks_q;

  // LOAD ACCESSES
  // A load within one line but across a word boundary reads the next bank as well. Bank 3 wraps
  // to bank 0 in the upper half of the line.
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_access
    logic [BYTE_OFF_W-1:0] offset;

    assign offset = ld_paddr_i[pipe][BYTE_OFF_W-1:0];
    assign first_bank[pipe] = ld_paddr_i[pipe][BYTE_OFF_W+:BANK_W];
    assign second_bank[pipe] = first_bank[pipe] + BANK_W'(1);
    assign second_half[pipe] = ld_paddr_i[pipe][BYTE_OFF_W+BANK_W] || first_bank[pipe] == '1;
    assign sub[pipe] = ld_paddr_i[pipe][LINE_OFF_W+:SUB_W];

    always_comb begin
      case (ld_size_i[pipe])
        SIZE_B:  two_words[pipe] = 1'b0;
        SIZE_H:  two_words[pipe] = offset == 3'd7;
        SIZE_W:  two_words[pipe] = offset > 3'd4;
        default: two_words[pipe] = offset != 3'd0;
      endcase
    end

    for (genvar ram = 0; ram < RAMS; ram++) begin : g_use
      localparam logic [BANK_W-1:0] BANK = BANK_W'(ram / SUBBANKS);
      localparam logic [SUB_W-1:0] SUB = SUB_W'(ram % SUBBANKS);
      logic first;
      logic second;

      assign first = first_bank[pipe] == BANK;
      assign second = two_words[pipe] && second_bank[pipe] == BANK;
      assign may_use_ram[pipe][ram] = sub[pipe] == SUB &&
          (ld_grp_i[pipe].valid ? ld_grp_i[pipe].banks[BANK] : first || second);
      assign use_ram[pipe][ram] = ld_valid_i[pipe] && may_use_ram[pipe][ram];
      assign use_half[pipe][ram] = ld_grp_i[pipe].valid ? ld_grp_i[pipe].half[BANK] :
          first ? ld_paddr_i[pipe][BYTE_OFF_W+BANK_W] : second_half[pipe];
    end
  end

  // ARBITRATION
  // Every grant is decided from the request flops alone. Requests are made on a live load whether
  // or not it hits, so the late hit way enters only the row address.
  assign same_line = ld_paddr_i[0][PA_W-1:LINE_OFF_W] == ld_paddr_i[1][PA_W-1:LINE_OFF_W];
  assign share = {RAMS{same_line}} & ~(use_half[0] ^ use_half[1]);
  assign conflict = use_ram[0] & use_ram[1] & ~share;
  assign held_use = ({RAMS{ld_held_i[0]}} & use_ram[0]) | ({RAMS{ld_held_i[1]}} & use_ram[1]);

  // A pass of the held line wins over a load of another line. Two of them alternate as usual.
  always_comb begin
    case (ld_held_i)
      2'b01:   loser = 1'b1;
      2'b10:   loser = 1'b0;
      default: loser = !load_first_q;
    endcase
  end

  // HELD SET FORECAST
  // Line reads and scrubs stay off the held line's sub-bank while a load of its set is in L2. The
  // forecast follows the L0 tag reads, so the decision comes from flops. Loads of other lines of
  // the set make them wait as well, which the hold bound limits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_next_q <= 1'b0;
      held_now_q  <= 1'b0;
    end else begin
      held_next_q <= hold_urgent_i &&
          (ld_tag_req_i[0].valid && ld_tag_req_i[0].set == hold_set_i ||
           ld_tag_req_i[1].valid && ld_tag_req_i[1].set == hold_set_i);
      held_now_q <= held_next_q;
    end
  end

  for (genvar ram = 0; ram < RAMS; ram++) begin : g_yield
    assign held_yield[ram] = held_now_q && SUB_W'(ram % SUBBANKS) == hold_set_i[SUB_W-1:0];
  end

  // A fill beat takes the four RAMs of its sub-bank, and a line read waits for a cycle in which
  // no fill and no load of the held set uses that sub-bank.
  assign line_rd_gnt_o = line_rd_valid_i &&
      !(fill_valid_i && fill_set_i[SUB_W-1:0] == line_rd_set_i[SUB_W-1:0]) &&
      !(held_now_q && hold_set_i[SUB_W-1:0] == line_rd_set_i[SUB_W-1:0]);

  for (genvar ram = 0; ram < RAMS; ram++) begin : g_arb
    localparam logic [RAM_W-1:0] RAM = RAM_W'(ram);
    localparam logic [SUB_W-1:0] SUB = SUB_W'(ram % SUBBANKS);

    assign fill_take[ram] = fill_valid_i && fill_set_i[SUB_W-1:0] == SUB;
    assign line_rd_take[ram] = line_rd_gnt_o && line_rd_set_i[SUB_W-1:0] == SUB;
    // A scrub write waits while the forecast names its RAM, because a load of a stuck word that
    // lost its read to the scrub of that word would pay a replay before its own correction. It
    // yields for a bounded time, so loads that use the RAM in every cycle cannot hold off the next
    // scrubs for good.
    assign scrub_take[ram] = scrub_wr_valid_i &&
        {scrub_wr_word_i[BANK_W-1:0], scrub_wr_set_i[SUB_W-1:0]} == RAM && !fill_take[ram] &&
        !line_rd_take[ram] && !held_yield[ram] && !(scrub_yield && load_now_q[ram]);
    assign ctrl_take[ram] = fill_take[ram] || line_rd_take[ram] || scrub_take[ram];

    assign drain_rd_req[ram] = drain_rd_valid_i &&
        {drain_rd_word_i[BANK_W-1:0], drain_rd_set_i[SUB_W-1:0]} == RAM;
    assign drain_wr_req[ram] = drain_wr_valid_i &&
        {drain_wr_word_i[BANK_W-1:0], drain_wr_set_i[SUB_W-1:0]} == RAM;
    assign drain_wr2_req[ram] = drain_wr2_valid_i &&
        {drain_wr2_word_i[BANK_W-1:0], drain_wr2_set_i[SUB_W-1:0]} == RAM;

    // The drain picked its slots against the load forecast a cycle ago, so only the control pipe
    // and a pass of the held line refuse them here.
    assign drain_wr_gnt[ram] = drain_wr_req[ram] && !ctrl_take[ram] && !held_use[ram];
    assign drain_wr2_gnt[ram] = drain_wr2_req[ram] && !ctrl_take[ram] && !held_use[ram];
    assign drain_rd_gnt[ram] = drain_rd_req[ram] && !ctrl_take[ram] && !held_use[ram];
    assign drain_take[ram] = drain_wr_gnt[ram] || drain_wr2_gnt[ram] || drain_rd_gnt[ram];

    for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_pipe
      assign lose[pipe][ram] = use_ram[pipe][ram] &&
          (ctrl_take[ram] || drain_take[ram] || (conflict[ram] && loser == 1'(pipe)));
      assign ld_read[pipe][ram] = use_ram[pipe][ram] && !lose[pipe][ram];
    end
  end

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_grant
    assign ld_granted_o[pipe] = ld_valid_i[pipe] && lose[pipe] == '0;
  end

  assign drain_rd_gnt_o  = |drain_rd_gnt;
  assign drain_wr_gnt_o  = |drain_wr_gnt;
  assign drain_wr2_gnt_o = |drain_wr2_gnt;
  assign scrub_wr_gnt_o  = |scrub_take;

  // The pipe that lost a conflict goes first next time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_first_q <= 1'b0;
    end else if (conflict != '0) begin
      load_first_q <= !load_first_q;
    end
  end

  // LOAD FORECAST
  // Each L0 tag read names the RAMs its access may use in L2, two cycles later. The forecast is
  // registered at the end of L0, so the drain picks against it from flops in L1. A second copy a
  // cycle later covers the loads in L2 for the scrub write.
  always_comb begin
    load_next_d = '0;
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (ld_tag_req_i[pipe].valid && ld_tag_req_i[pipe].banks[bank]) begin
          load_next_d[{BANK_W'(bank), ld_tag_req_i[pipe].set[SUB_W-1:0]}] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_next_q <= '0;
      load_now_q  <= '0;
    end else begin
      load_next_q <= load_next_d;
      load_now_q  <= load_next_q;
    end
  end

  assign load_next_o = load_next_q;

  // SCRUB WAIT
  assign scrub_yield = scrub_wait_q != SCRUB_WAIT_W'(SCRUB_WAIT_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_wait_q <= '0;
    end else if (!scrub_wr_valid_i || scrub_wr_gnt_o) begin
      scrub_wait_q <= '0;
    end else if (scrub_yield) begin
      scrub_wait_q <= scrub_wait_q + SCRUB_WAIT_W'(1);
    end
  end

  // DATA RAMS
  // Source selects come from the grants. The hit way of a load passes only the last mux level.
  for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram
    logic [WAY_W-1:0] load_way;
    row_t load_row;

    // A shared read ORs both ways, since a pipe whose tag copy has a flipped bit has no match
    // and its way is zero.
    assign load_way = ({WAY_W{ld_read[0][ram]}} & ld_way_i[0]) | ({WAY_W{ld_read[1][ram]}} & ld_way_i[1]);
    assign load_row = ld_read[0][ram] ? make_row(
        ld_paddr_i[0][LINE_OFF_W+SUB_W+:SET_HIGH_W], load_way, use_half[0][ram]
    ) : make_row(
        ld_paddr_i[1][LINE_OFF_W+SUB_W+:SET_HIGH_W], load_way, use_half[1][ram]
    );

    assign ram_req[ram] = ctrl_take[ram] || drain_take[ram] || |{ld_read[0][ram], ld_read[1][ram]};
    assign ram_we[ram] = fill_take[ram] || scrub_take[ram] || drain_wr_gnt[ram] || drain_wr2_gnt[ram];

    always_comb begin
      if (fill_take[ram]) begin
        ram_addr[ram] = make_row(fill_set_i[SET_W-1:SUB_W], fill_way_i, fill_beat_i);
      end else if (scrub_take[ram]) begin
        ram_addr[ram] =
            make_row(scrub_wr_set_i[SET_W-1:SUB_W], scrub_wr_way_i, scrub_wr_word_i[WORD_W-1]);
      end else if (line_rd_take[ram]) begin
        ram_addr[ram] = make_row(line_rd_set_i[SET_W-1:SUB_W], line_rd_way_i, line_rd_half_i);
      end else if (drain_wr_gnt[ram]) begin
        ram_addr[ram] =
            make_row(drain_wr_set_i[SET_W-1:SUB_W], drain_wr_way_i, drain_wr_word_i[WORD_W-1]);
      end else if (drain_wr2_gnt[ram]) begin
        ram_addr[ram] =
            make_row(drain_wr2_set_i[SET_W-1:SUB_W], drain_wr2_way_i, drain_wr2_word_i[WORD_W-1]);
      end else if (drain_rd_gnt[ram]) begin
        ram_addr[ram] =
            make_row(drain_rd_set_i[SET_W-1:SUB_W], drain_rd_way_i, drain_rd_word_i[WORD_W-1]);
      end else begin
        ram_addr[ram] = load_row;
      end
    end

    lcr_sram_1p #(
        .DEPTH(DATA_ROWS),
        .WIDTH(WORD_CW_W)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(ram_req[ram]),
        .we_i(ram_we[ram]),
        .addr_i(ram_addr[ram]),
        .wdata_i(fill_take[ram] ? fill_data_i[ram/SUBBANKS] :
                 scrub_take[ram] ? scrub_wr_data_i :
                 drain_wr2_gnt[ram] ? drain_wr2_data_i : drain_wr_data_i),
        .rdata_o(ram_rdata[ram])
    );
  end

  // DRAIN READ RETURN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_rd_ram_q <= '0;
    end else if (drain_rd_gnt_o) begin
      drain_rd_ram_q <= {drain_rd_word_i[BANK_W-1:0], drain_rd_set_i[SUB_W-1:0]};
    end
  end

  assign drain_rd_data_o = ram_rdata[drain_rd_ram_q];

  // LINE READ RETURN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_rd_sub_q <= '0;
    end else if (line_rd_gnt_o) begin
      line_rd_sub_q <= line_rd_set_i[SUB_W-1:0];
    end
  end

  // Selected by AND-OR, because the reference for the equivalence check reads an index with a constant
  // bank over that bank's subbanks only and leaves the rest x.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      line_rd_data_o[bank] = '0;
      for (int subbank = 0; subbank < SUBBANKS; subbank++) begin
        line_rd_data_o[bank] |= line_rd_sub_q == SUB_W'(subbank) ? ram_rdata[bank*SUBBANKS+subbank] : '0;
      end
    end
  end

  // L3 ALIGN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_valid_q  <= '0;
      l3_bank_q   <= '0;
      l3_sub_q    <= '0;
      l3_offset_q <= '0;
      l3_two_q    <= '0;
      l3_grp_q    <= '0;
      l3_grp_banks_q <= '0;
    end else begin
      l3_valid_q <= ld_granted_o;
      for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
        l3_bank_q[pipe]   <= first_bank[pipe];
        l3_sub_q[pipe]    <= sub[pipe];
        l3_offset_q[pipe] <= ld_paddr_i[pipe][BYTE_OFF_W-1:0];
        l3_two_q[pipe]    <= two_words[pipe] && !ld_grp_i[pipe].valid;
        l3_grp_q[pipe]    <= ld_granted_o[pipe] && ld_grp_i[pipe].valid;
        l3_grp_banks_q[pipe] <= ld_grp_i[pipe].banks;
      end
    end
  end

  // RAM WORD CHECK
  // Every RAM output has its own decoder, so the error flags of a load start at the RAM and only a
  // few bits pass the word select. The select itself is one-hot per word position and registered
  // in L2, which keeps it beside the decode rather than in front of it.
  logic [RAMS-1:0][WORD_ECC_W-1:0] ram_syndrome;
  logic [RAMS-1:0][XLEN-1:0] ram_corrected;
  logic [RAMS-1:0] ram_single;
  logic [RAMS-1:0] ram_double;

  for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram_check
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WORD_ECC_W-1:0] corrected_check;
    /* verilator lint_on UNUSEDSIGNAL */

    lcr_ecc_dec #(
        .DATA_W(XLEN)
    ) u_dec (
        .data_i        (ram_rdata[ram][XLEN-1:0]),
        .check_i       (ram_rdata[ram][WORD_CW_W-1:XLEN]),
        .syndrome_o    (ram_syndrome[ram]),
        .data_o        (ram_corrected[ram]),
        .check_o       (corrected_check),
        .single_error_o(ram_single[ram]),
        .double_error_o(ram_double[ram])
    );
  end

  // Word position k of a pass reads the RAM of bank first + k in its sub-bank.
  logic [LD_PIPES-1:0][BANKS-1:0][RAMS-1:0] l3_select_d;
  logic [LD_PIPES-1:0][BANKS-1:0][RAMS-1:0] l3_select_q;

  always_comb begin
    l3_select_d = '0;
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      for (int k = 0; k < BANKS; k++) begin
        l3_select_d[pipe][k][{first_bank[pipe]+BANK_W'(k), sub[pipe]}] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
        for (int k = 0; k < BANKS; k++) begin
          l3_select_q[pipe][k] <= RAMS'(1) << (k * SUBBANKS);
        end
      end
    end else begin
      l3_select_q <= l3_select_d;
    end
  end

  // The load gets the raw bytes. A correctable error replays it, and the second pass takes the
  // corrected words from the buffer in place of the RAM outputs. Buffer words carry no error, and
  // a mark reads as uncorrectable for a lane access. Window words are corrected here, because a
  // vector retry comes back too late for the buffer.
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_l3
    logic [1:0][WORD_CW_W-1:0] word;
    logic [1:0][WORD_ECC_W-1:0] syndrome;
    logic [1:0][XLEN-1:0] corrected;
    logic [1:0] single_error;
    logic [1:0] double_error;
    logic [1:0] used;
    logic [BANKS-1:0][WORD_ECC_W-1:0] select_syndrome;
    logic [BANKS-1:0][XLEN-1:0] select_corrected;
    logic [BANKS-1:0] select_single;
    logic [BANKS-1:0] select_double;

    assign ld_word_o[pipe][0] = ram_rdata[{l3_bank_q[pipe], l3_sub_q[pipe]}];
    assign ld_word_o[pipe][1] = ram_rdata[{l3_bank_q[pipe]+BANK_W'(1), l3_sub_q[pipe]}];
    assign word = ld_buf_valid_i[pipe] ? ld_buf_word_i[pipe] : ld_word_o[pipe];
    assign used = {2{l3_valid_q[pipe] && !ld_buf_valid_i[pipe]}} & {l3_two_q[pipe], 1'b1};
    assign ld_marked_o[pipe] = ld_buf_valid_i[pipe] && ld_buf_marked_i[pipe];

    always_comb begin
      select_syndrome  = '0;
      select_corrected = '0;
      select_single    = '0;
      select_double    = '0;
      for (int k = 0; k < BANKS; k++) begin
        for (int ram = 0; ram < RAMS; ram++) begin
          select_syndrome[k] |= {WORD_ECC_W{l3_select_q[pipe][k][ram]}} & ram_syndrome[ram];
          select_corrected[k] |= {XLEN{l3_select_q[pipe][k][ram]}} & ram_corrected[ram];
          select_single[k] |= l3_select_q[pipe][k][ram] & ram_single[ram];
          select_double[k] |= l3_select_q[pipe][k][ram] & ram_double[ram];
        end
      end
    end

    assign syndrome = select_syndrome[1:0];
    assign corrected = select_corrected[1:0];
    assign single_error = select_single[1:0];
    assign double_error = select_double[1:0];

    always_comb begin
      ld_data_o[pipe].data = XLEN'({word[1][XLEN-9:0], word[0][XLEN-1:0]} >> {l3_offset_q[pipe], 3'b000});
      ld_data_o[pipe].ue = |(used & double_error) || ld_marked_o[pipe];
      ld_data_o[pipe].ce = |(used & single_error) && !ld_data_o[pipe].ue;
      ld_data_o[pipe].syndrome = '0;
      ld_data_o[pipe].error_word = 1'b0;
      if (used[0] && syndrome[0] != '0) begin
        ld_data_o[pipe].syndrome = syndrome[0];
      end else if (used[1]) begin
        ld_data_o[pipe].syndrome   = syndrome[1];
        ld_data_o[pipe].error_word = 1'b1;
      end
    end

    // Window words from the bank of the first word on. The first two share the load's words.
    logic [BANKS-1:0][XLEN-1:0] grp_data;
    logic [BANKS-1:0][WORD_ECC_W-1:0] grp_syndrome;
    logic [BANKS-1:0] grp_single;
    logic [BANKS-1:0] grp_double;
    logic [BANKS-1:0] grp_used;

    for (genvar k = 0; k < BANKS; k++) begin : g_grp_word
      assign grp_used[k] = l3_grp_q[pipe] && l3_grp_banks_q[pipe][l3_bank_q[pipe]+BANK_W'(k)];

      if (k < 2) begin : g_shared
        assign grp_data[k]     = corrected[k];
        assign grp_syndrome[k] = syndrome[k];
        assign grp_single[k]   = single_error[k];
        assign grp_double[k]   = double_error[k];
      end else begin : g_own
        assign grp_data[k]     = select_corrected[k];
        assign grp_syndrome[k] = select_syndrome[k];
        assign grp_single[k]   = select_single[k];
        assign grp_double[k]   = select_double[k];
      end
    end

    always_comb begin
      ld_grp_data_o[pipe].data = grp_data;
      ld_grp_data_o[pipe].syndrome = grp_syndrome;
      ld_grp_data_o[pipe].ue = grp_used & grp_double;
      ld_grp_data_o[pipe].ce = grp_used & grp_single & ~grp_double;
    end

    for (genvar k = 0; k < BANKS; k++) begin : g_select_check
      `LCR_ASSERT(
          a_select_matches_index,
          l3_select_q[pipe][k] == RAMS'(1) << {l3_bank_q[pipe] + BANK_W'(k), l3_sub_q[pipe]})
    end
    `LCR_ASSERT(a_grp_first_bank,
                ld_valid_i[pipe] && ld_grp_i[pipe].valid |-> ld_grp_i[pipe].banks[first_bank[pipe]])
    `LCR_ASSERT(a_grp_no_buffer, l3_grp_q[pipe] |-> !ld_buf_valid_i[pipe])
    `LCR_COVER(c_grp_read, l3_grp_q[pipe] && l3_grp_banks_q[pipe] == '1)
    `LCR_COVER(c_ce, ld_data_o[pipe].ce)
    `LCR_ASSERT(a_within_line,
                ld_valid_i[pipe] && two_words[pipe] |-> !(ld_paddr_i[pipe][BYTE_OFF_W+BANK_W] && first_bank[pipe] == '1))
    `LCR_COVER(c_two_words, ld_granted_o[pipe] && two_words[pipe])
    `LCR_COVER(c_wrap, ld_granted_o[pipe] && two_words[pipe] && first_bank[pipe] == '1)
    `LCR_COVER(c_lost, ld_valid_i[pipe] && !ld_granted_o[pipe])
    `LCR_COVER(c_ue, ld_data_o[pipe].ue)
  end

  // ASSERTIONS
  `LCR_ASSERT_ONEHOT0(a_drain_rd_onehot, drain_rd_req)
  `LCR_ASSERT_ONEHOT0(a_drain_wr_onehot, drain_wr_req)
  `LCR_ASSERT_ONEHOT0(a_drain_wr2_onehot, drain_wr2_req)
  `LCR_ASSERT(
      a_drain_slots_apart,
      ((drain_rd_req & drain_wr_req) | (drain_rd_req & drain_wr2_req) | (drain_wr_req & drain_wr2_req)) == '0)
  for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram_checks
    `LCR_ASSERT(a_one_source, $onehot0(
                {
                  fill_take[ram],
                  line_rd_take[ram],
                  scrub_take[ram],
                  drain_wr_gnt[ram],
                  drain_wr2_gnt[ram],
                  drain_rd_gnt[ram],
                  ld_read[0][ram] || ld_read[1][ram]
                }
                ))
    `LCR_ASSERT(a_shared_row, ld_read[0][ram] && ld_read[1][ram] |-> share[ram])
  end
  `LCR_COVER(c_shared_read, ld_granted_o == '1 && (ld_read[0] & ld_read[1]) != '0)
  `LCR_COVER(c_load_conflict, conflict != '0)
  `LCR_COVER(c_drain_both_slots, drain_rd_gnt_o && drain_wr_gnt_o)
  `LCR_COVER(c_drain_two_writes, drain_wr_gnt_o && drain_wr2_gnt_o)
  `LCR_COVER(c_drain_forced, drain_forced_i && (drain_take & (use_ram[0] | use_ram[1])) != '0)
  // The forecast covers every load that requests a RAM, so only a forced drain access meets one.
  `LCR_ASSERT(a_forecast_covers_loads,
              !drain_forced_i |-> (drain_take & (use_ram[0] | use_ram[1])) == '0)
  `LCR_COVER(c_fill_beats_load, (fill_take & (use_ram[0] | use_ram[1])) != '0)
  `LCR_COVER(c_line_read_beats_load, (line_rd_take & (use_ram[0] | use_ram[1])) != '0)
  `LCR_COVER(c_line_read_waits, line_rd_valid_i && !line_rd_gnt_o)
  `LCR_COVER(c_held_pass_wins, conflict != '0 && ld_held_i != '0 && ld_held_i != '1)
  `LCR_COVER(c_held_pass_refuses_drain,
             (held_use & (drain_rd_req | drain_wr_req | drain_wr2_req) & ~ctrl_take) != '0)
  `LCR_COVER(c_line_read_yields,
             line_rd_valid_i && held_now_q && hold_set_i[SUB_W-1:0] == line_rd_set_i[SUB_W-1:0])
  // A pass of the held line loses a RAM only to the control pipe or to a pass of the same line.
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_held_checks
    `LCR_ASSERT(a_held_pass_loses_to_ctrl_only,
                ld_held_i[pipe] && !ld_held_i[1-pipe] |-> (use_ram[pipe] & ~ld_read[pipe] & ~ctrl_take) == '0)
  end

endmodule
