// Control pipe of the data cache, one op a cycle through tag read, compare and state update.
module lcr_dc_ctrl
  import lcr_pkg::*;
#(
    parameter int unsigned SLOT_W = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // FILL TAG WRITE
    input logic fill_valid_i,
    output logic fill_ready_o,
    input logic [LINE_ADDR_W-1:0] fill_line_i,
    input logic [WAY_W-1:0] fill_way_i,
    input lcr_mesi_e fill_state_i,
    input logic fill_repair_i,  // marked, enters as a repair of its set
    output logic fill_done_o,  // C2, tag and state written
    output logic fill_pass_o,  // C2, the fill writes nothing and passes again
    output logic [SET_W-1:0] fill_done_set_o,
    output logic [WAY_W-1:0] fill_done_way_o,

    // PROBE
    input logic probe_valid_i,
    output logic probe_ready_o,
    input logic [LINE_ADDR_W-1:0] probe_line_i,
    input lcr_prb_op_e probe_op_i,
    input logic probe_cancel_i,  // C2, the line has gone to the write-back buffer
    output logic probe_done_o,  // C2
    output lcr_mesi_e probe_had_o,
    output logic [SET_W-1:0] probe_set_o,
    output logic [WAY_W-1:0] probe_way_o,

    // TAG REPAIR
    input logic probe_repair_valid_i,  // ahead of every other repair
    output logic probe_repair_ready_o,
    input logic [SET_W-1:0] probe_repair_set_i,
    input logic repair_valid_i,
    output logic repair_ready_o,
    input logic [SET_W-1:0] repair_set_i,
    output logic repair_rd_o,  // C0, all three copies read the set
    output logic [SET_W-1:0] copy_rd_set_o,  // C0, the set of a repair read
    output logic repair_bypass_o,  // C1, the row written in C2 replaces all three
    input logic [TAG_ROW_W-1:0] repair_row_i,  // C1, the repaired row
    input logic [WAYS-1:0] repair_error_i,
    input logic [WAYS-1:0] repair_lost_i,
    input logic [WAYS-1:0][TAG_ECC_W-1:0] repair_syndrome_i,
    input logic [WAYS-1:0][TAG_W-1:0] repair_tag_i,
    output logic lost_dirty_o,  // C2, an M way was lost
    output logic lost_any_o,  // C2, a way that held a line was lost
    output logic tag_bad_o,  // C2, a probe or drain check cannot trust its row
    output logic probe_tag_bad_o,
    output lcr_err_event_t tag_event_o,  // C2

    // DATA SCRUB
    input  logic             scrub_valid_i,
    output logic             scrub_ready_o,
    input  logic [SET_W-1:0] scrub_set_i,
    input  logic [WAY_W-1:0] scrub_way_i,
    output logic             scrub_done_o,    // C2
    output logic             scrub_present_o, // the way is not I

    // DRAIN TAG CHECK
    input  logic                   check_valid_i,
    output logic                   check_ready_o,
    input  logic [     SLOT_W-1:0] check_slot_i,
    input  logic [LINE_ADDR_W-1:0] check_line_i,
    output logic                   result_valid_o,
    output logic [     SLOT_W-1:0] result_slot_o,
    output logic                   result_hit_o,
    output logic [      WAY_W-1:0] result_way_o,

    // MISS OF A DRAIN CHECK, C2
    output logic                              miss_valid_o,
    output logic [LINE_ADDR_W-1:0]            miss_line_o,
    output logic                              miss_shared_o,  // line present in S, upgrade in place
    output logic [      WAY_W-1:0]            miss_way_o,
    output logic [       WAYS-1:0][TAG_W-1:0] c2_tag_o,       // corrected tags of the C2 row
    output logic                              c2_valid_o,
    output logic [      SET_W-1:0]            c2_set_o,
    output logic [       WAYS-1:0]            c2_match_o,
    output logic [       WAYS-1:0]            c2_tag_match_o, // from flops, any state

    // DRAIN CHECKS IN FLIGHT, probes to these lines wait
    output logic [1:0]                  check_busy_o,
    output logic [1:0][LINE_ADDR_W-1:0] check_busy_line_o,

    // TAGS AND STATE
    output logic                      tag_rd_valid_o,
    output logic      [    SET_W-1:0] tag_rd_set_o,
    input  logic      [TAG_ROW_W-1:0] tag_row_i,
    output logic      [    SET_W-1:0] state_set_o,       // C1
    input  lcr_mesi_e [     WAYS-1:0] c1_state_i,        // C1, state of the C1 set
    input  lcr_mesi_e [     WAYS-1:0] state_i,           // C2, state of the C2 set
    output logic                      state_wr_valid_o,
    output logic      [    SET_W-1:0] state_wr_set_o,
    output logic      [    WAY_W-1:0] state_wr_way_o,
    output lcr_mesi_e                 state_wr_state_o,
    output logic                      tag_wr_valid_o,
    output logic      [    SET_W-1:0] tag_wr_set_o,
    output logic      [TAG_ROW_W-1:0] tag_wr_row_o
);

  `include "lcr_assert.svh"

  typedef enum logic [2:0] {
    CTRL_DRAIN_CHECK = 3'd0,
    CTRL_FILL        = 3'd1,
    CTRL_PROBE       = 3'd2,
    CTRL_SCRUB       = 3'd3,
    CTRL_REPAIR      = 3'd4
  } ctrl_op_e;

  typedef struct packed {
    logic valid;
    ctrl_op_e op;
    logic [SLOT_W-1:0] slot;
    logic [LINE_ADDR_W-1:0] line;
    logic [WAY_W-1:0] way;  // fill way
    lcr_mesi_e state;  // fill state
    logic repair;  // fill that repairs its set first
    lcr_prb_op_e probe_op;
  } ctrl_stage_t;

  ctrl_stage_t c0;
  ctrl_stage_t c1_q;
  ctrl_stage_t c2_q;
  logic [TAG_ROW_W-1:0] c2_row_q;
  logic [WAYS-1:0] c2_match_q;
  logic [WAYS-1:0][TAG_W-1:0] c2_tag_q;

  logic [TAG_ROW_W-1:0] c1_row;
  logic [WAYS-1:0] c1_match;
  logic [WAYS-1:0][TAG_W-1:0] c1_tag;
  logic [SET_W-1:0] c1_set;
  logic [WAYS-1:0] c1_double;
  logic [WAYS-1:0] c2_double_q;
  logic [TAG_W-1:0] c1_line_tag;

  logic [SET_W-1:0] c2_set;
  logic [WAYS-1:0] present;
  logic [WAY_W-1:0] way;
  lcr_mesi_e way_state;
  logic hit;
  logic c2_fill;
  logic c2_probe;
  logic c2_check;
  logic probe_answer;
  lcr_mesi_e probe_next;

  // C0 SELECT
  // The control copy has one port, so C0 reads nothing while C2 writes the tag row of a fill.
  logic c0_open;
  logic c1_tag_write;
  logic c2_tag_write_q;
  (* keep *) logic c1_bypass_q;
  (* keep *) logic c1_repair_bypass_q;

  // A probe that was free to enter but lost C0 to a repair or fill goes first at the next open
  // cycle, so that fills at the full grant rate cannot keep it out. The flag steers the others from
  // a flop, and a cycle in which the probe is no longer free is lost.
  logic probe_first_q;
  logic c2_pass_q;  // fill in C2 passes again
  logic c1_pass;
  logic c1_drop;
  logic others_open;
  logic fill_open;

  assign c0_open = !c2_tag_write_q;
  assign others_open = c0_open && !probe_repair_valid_i && !probe_first_q;
  assign fill_open = others_open && !c2_pass_q;
  assign probe_repair_ready_o = c0_open;
  assign repair_ready_o = others_open;
  assign fill_ready_o = fill_open && !repair_valid_i;
  assign probe_ready_o = c0_open && !probe_repair_valid_i &&
      (probe_first_q || !repair_valid_i && !(fill_valid_i && !c2_pass_q));
  assign scrub_ready_o = others_open && !repair_valid_i && !(fill_valid_i && !c2_pass_q) &&
      !probe_valid_i;
  assign check_ready_o = others_open && !repair_valid_i && !(fill_valid_i && !c2_pass_q) &&
      !probe_valid_i && !scrub_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_first_q <= 1'b0;
    end else if (c0_open) begin
      probe_first_q <= probe_valid_i && !probe_ready_o && !probe_repair_valid_i;
    end
  end

  always_comb begin
    c0 = '0;
    if (probe_repair_valid_i && probe_repair_ready_o) begin
      c0.valid = 1'b1;
      c0.op    = CTRL_REPAIR;
      c0.line  = LINE_ADDR_W'(probe_repair_set_i);
    end else if (repair_valid_i && repair_ready_o) begin
      c0.valid = 1'b1;
      c0.op    = CTRL_REPAIR;
      c0.line  = LINE_ADDR_W'(repair_set_i);
    end else if (fill_valid_i && fill_ready_o) begin
      c0.valid  = 1'b1;
      c0.op     = CTRL_FILL;
      c0.line   = fill_line_i;
      c0.way    = fill_way_i;
      c0.state  = fill_state_i;
      c0.repair = fill_repair_i;
    end else if (probe_valid_i && probe_ready_o) begin
      c0.valid    = 1'b1;
      c0.op       = CTRL_PROBE;
      c0.line     = probe_line_i;
      c0.probe_op = probe_op_i;
    end else if (scrub_valid_i && scrub_ready_o) begin
      c0.valid = 1'b1;
      c0.op    = CTRL_SCRUB;
      c0.line  = LINE_ADDR_W'(scrub_set_i);
      c0.way   = scrub_way_i;
    end else if (check_valid_i && check_ready_o) begin
      c0.valid = 1'b1;
      c0.op    = CTRL_DRAIN_CHECK;
      c0.slot  = check_slot_i;
      c0.line  = check_line_i;
    end
  end

  // The probe's valid comes late from its hold checks, so the read set is chosen among the others first and
  // the probe takes it last. The load copies read only for a repair or a fill, whose set needs no probe.
  logic probe_take;
  logic [SET_W-1:0] other_rd_set;

  assign probe_take = probe_valid_i && probe_ready_o;
  assign copy_rd_set_o = probe_repair_valid_i ? probe_repair_set_i :
      repair_valid_i ? repair_set_i : fill_line_i[SET_W-1:0];
  assign other_rd_set = probe_repair_valid_i || repair_valid_i || fill_valid_i && !c2_pass_q ?
      copy_rd_set_o : scrub_valid_i ? scrub_set_i : check_line_i[SET_W-1:0];

  assign tag_rd_valid_o = c0.valid;
  assign tag_rd_set_o = probe_take ? probe_line_i[SET_W-1:0] : other_rd_set;
  // Only a repair, or a marked fill that repairs first, reads the load copies.
  assign repair_rd_o = probe_repair_valid_i && probe_repair_ready_o ||
      repair_valid_i && repair_ready_o || fill_valid_i && fill_repair_i && fill_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_q <= '0;
      c2_q <= '0;
    end else begin
      c1_q <= c0;
      c2_q <= c1_q;
    end
  end

  // C2 TAG WRITE AND C1 BYPASS
  // Both are decided a stage early and registered, because the write selects the port of the control copy
  // and the bypass selects some 1,200 row bits in front of the tag decoders. The bypass has one copy here
  // and one for the repair.
  assign c1_tag_write = c1_q.valid && (c1_q.op == CTRL_REPAIR ||
      c1_q.op == CTRL_FILL && !c1_drop && (c1_q.repair || !c1_pass));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_tag_write_q     <= 1'b0;
      c1_bypass_q        <= 1'b0;
      c1_repair_bypass_q <= 1'b0;
    end else begin
      c2_tag_write_q     <= c1_tag_write;
      c1_bypass_q        <= c1_tag_write && c1_q.line[SET_W-1:0] == c0.line[SET_W-1:0];
      c1_repair_bypass_q <= c1_tag_write && c1_q.line[SET_W-1:0] == c0.line[SET_W-1:0];
    end
  end

  // C1 COMPARE
  // The row written by a fill in C2 of this cycle is taken over the stale RAM output, so two fills
  // of one set never lose each other's way. The corrected tags are compared here and registered.
  // A way with an uncorrectable tag never matches.
  assign c1_set = c1_q.line[SET_W-1:0];
  assign c1_line_tag = c1_q.line[LINE_ADDR_W-1:SET_W];
  assign c1_row = c1_bypass_q ? tag_wr_row_o : tag_row_i;
  assign repair_bypass_o = c1_repair_bypass_q;

  for (genvar way_index = 0; way_index < WAYS; way_index++) begin : g_way
    logic [TAG_CW_W-1:0] codeword;
    logic double_error;

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the corrected tag and the uncorrectable flag matter until scrubs are built.
    logic [TAG_ECC_W-1:0] syndrome;
    logic [TAG_ECC_W-1:0] corrected_check;
    logic single_error;
    /* verilator lint_on UNUSEDSIGNAL */

    assign c1_double[way_index] = double_error;

    assign codeword = c1_row[way_index*TAG_CW_W+:TAG_CW_W];

    lcr_ecc_dec #(
        .DATA_W(TAG_W)
    ) u_dec (
        .data_i        (codeword[TAG_W-1:0]),
        .check_i       (codeword[TAG_CW_W-1:TAG_W]),
        .syndrome_o    (syndrome),
        .data_o        (c1_tag[way_index]),
        .check_o       (corrected_check),
        .single_error_o(single_error),
        .double_error_o(double_error)
    );

    assign c1_match[way_index] = !double_error && c1_tag[way_index] == c1_line_tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_match_q <= '0;
    end else begin
      c2_match_q <= c1_q.valid ? c1_match : '0;
    end
  end

  // FILL PASS
  // A fill must not copy a way that holds a line and is uncorrectable in the control copy to the
  // load copies, because the next repair would then lose it. Such a fill writes nothing and passes
  // again as a repair of its set that carries the fill. That pass writes the fill unless the
  // repair still finds another lost way, which it drops as any repair does. A fill behind a pass
  // is dropped in C1 to keep tag writes in queue order.
  logic [WAYS-1:0] c1_other_valid;  // ways holding a line, the fill's own excluded
  logic c2_drop_q;

  always_comb begin
    for (int way_index = 0; way_index < WAYS; way_index++) begin
      c1_other_valid[way_index] = c1_state_i[way_index] != MESI_I && WAY_W'(way_index) != c1_q.way;
    end
  end

  assign c1_drop = c1_q.valid && c1_q.op == CTRL_FILL && c2_pass_q;
  assign c1_pass = c1_q.valid && c1_q.op == CTRL_FILL && !c1_drop && (c1_q.repair ?
      (repair_lost_i & c1_other_valid) != '0 : (c1_double & c1_other_valid) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_pass_q <= 1'b0;
      c2_drop_q <= 1'b0;
    end else begin
      c2_pass_q <= c1_pass;
      c2_drop_q <= c1_drop;
    end
  end

  // Row and tags left unreset, c2_q.valid guards them. A repair carries its repaired row.
  logic c1_repair;
  logic [WAYS-1:0] c2_error_q;
  logic [WAYS-1:0] c2_lost_q;
  logic [WAYS-1:0][TAG_ECC_W-1:0] c2_syndrome_q;
  logic [WAYS-1:0][TAG_W-1:0] c2_repair_tag_q;

  assign c1_repair = c1_q.valid && (c1_q.op == CTRL_REPAIR || c1_q.op == CTRL_FILL);
  // A plain fill reads the control copy alone, which the repair logic then corrects.

  // C1 WRITE ROW
  // A fill's new way is merged into its row here rather than in C2, because the row that C2 writes is
  // also the bypass into C1 and the repair, and would otherwise put the merge and the tag encoder in
  // front of their decoders.
  logic [TAG_ROW_W-1:0] c1_write_row;
  logic [TAG_ECC_W-1:0] c1_fill_check;

  lcr_ecc_enc #(
      .DATA_W(TAG_W)
  ) u_enc (
      .data_i (c1_line_tag),
      .check_o(c1_fill_check)
  );

  always_comb begin
    c1_write_row = c1_repair ? repair_row_i : c1_row;
    if (c1_q.op == CTRL_FILL) begin
      c1_write_row[c1_q.way*TAG_CW_W+:TAG_CW_W] = {c1_fill_check, c1_line_tag};
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_q.valid) begin
      c2_row_q <= c1_write_row;
      c2_double_q <= c1_double;
      c2_tag_q <= c1_tag;
      c2_error_q <= repair_error_i;
      c2_lost_q <= repair_lost_i;
      c2_syndrome_q <= repair_syndrome_i;
      c2_repair_tag_q <= repair_tag_i;
    end
  end

  // C2 STATE
  // Invalid ways are never compared against their stale tags.
  assign c2_set = c2_q.line[SET_W-1:0];
  // The state of the C2 set is read in C1 and arrives registered.
  assign state_set_o = c1_set;

  for (genvar way_index = 0; way_index < WAYS; way_index++) begin : g_present
    assign present[way_index] = c2_match_q[way_index] && state_i[way_index] != MESI_I;
  end

  always_comb begin
    way = '0;
    for (int way_index = 0; way_index < WAYS; way_index++) begin
      if (present[way_index]) begin
        way |= WAY_W'(way_index);
      end
    end
  end

  assign way_state = present != '0 ? state_i[way] : MESI_I;
  assign hit = way_state == MESI_E || way_state == MESI_M;
  assign c2_fill = c2_q.valid && c2_q.op == CTRL_FILL && !c2_pass_q && !c2_drop_q;
  assign c2_probe = c2_q.valid && c2_q.op == CTRL_PROBE;
  assign c2_check = c2_q.valid && c2_q.op == CTRL_DRAIN_CHECK;

  // DATA SCRUB
  assign scrub_done_o = c2_q.valid && c2_q.op == CTRL_SCRUB;
  assign scrub_present_o = state_i[c2_q.way] != MESI_I;

  // PROBE
  assign probe_answer = c2_probe && !probe_cancel_i;
  assign probe_next = c2_q.probe_op == PRB_TO_I ? MESI_I : MESI_S;
  assign probe_done_o = probe_answer;
  assign probe_had_o = way_state;
  assign probe_set_o = c2_set;
  assign probe_way_o = way;

  // FILL ROW
  // Merged in C1, checked here in simulation
`ifndef LCR_SYNTHESIS
  logic [TAG_W-1:0] fill_tag;
  logic [TAG_ECC_W-1:0] fill_check;

  assign fill_tag = c2_q.line[LINE_ADDR_W-1:SET_W];

  lcr_ecc_enc #(
      .DATA_W(TAG_W)
  ) u_check_enc (
      .data_i (fill_tag),
      .check_o(fill_check)
  );

  `LCR_ASSERT(a_fill_row_merged,
              c2_fill |-> tag_wr_row_o[c2_q.way*TAG_CW_W+:TAG_CW_W] == {fill_check, fill_tag})
`endif

  assign tag_wr_row_o = c2_row_q;

  // REPAIR
  // Only ways that hold a line count, because the RAM contents of invalid ways are never reset.
  // One lost way a pass is written I, and the load that finds the next one asks again.
  logic c2_repair;
  logic [WAYS-1:0] repair_bad;
  logic [WAYS-1:0] repair_lost;
  logic repair_drop;
  logic [WAY_W-1:0] repair_drop_way;
  logic [WAY_W-1:0] repair_report_way;

  // A marked fill repairs as well, and its own way is left to the fill.
  logic c2_fill_repair;

  assign c2_fill_repair = c2_q.valid && c2_q.op == CTRL_FILL && c2_q.repair && !c2_drop_q;
  assign c2_repair = c2_q.valid && c2_q.op == CTRL_REPAIR || c2_fill_repair;

  always_comb begin
    for (int way_index = 0; way_index < WAYS; way_index++) begin
      repair_bad[way_index] = c2_error_q[way_index] && state_i[way_index] != MESI_I &&
          !(c2_fill_repair && WAY_W'(way_index) == c2_q.way);
      repair_lost[way_index] = c2_lost_q[way_index] && state_i[way_index] != MESI_I &&
          !(c2_fill_repair && WAY_W'(way_index) == c2_q.way);
    end
    repair_drop = repair_lost != '0;
    repair_drop_way = '0;
    repair_report_way = '0;
    for (int way_index = WAYS - 1; way_index >= 0; way_index--) begin
      if (repair_lost[way_index]) begin
        repair_drop_way = WAY_W'(way_index);
      end
      if (repair_bad[way_index]) begin
        repair_report_way = WAY_W'(way_index);
      end
    end
  end

  assign lost_dirty_o = c2_repair && repair_drop && state_i[repair_drop_way] == MESI_M;
  assign lost_any_o   = c2_repair && repair_drop;

  always_comb begin
    tag_event_o = '0;
    tag_event_o.valid = c2_repair && repair_bad != '0;
    tag_event_o.uncorrectable = repair_drop;
    tag_event_o.source = ERR_SRC_TAG;
    tag_event_o.syndrome = WORD_ECC_W'(c2_syndrome_q[repair_report_way]);
    tag_event_o.paddr = {
      repair_lost[repair_report_way] ? '0 : c2_repair_tag_q[repair_report_way],
      c2_set,
      LINE_OFF_W'(0)
    };
  end

  assign tag_wr_valid_o = c2_tag_write_q;
  assign tag_wr_set_o = c2_set;

  assign fill_done_o = c2_fill;
  assign fill_pass_o = c2_q.valid && c2_pass_q;
  assign fill_done_set_o = c2_set;
  assign fill_done_way_o = c2_q.way;

  // STATE UPDATE
  // E turns into M silently on the drain's tag check, before any data is written.
  always_comb begin
    state_wr_valid_o = 1'b0;
    state_wr_way_o   = way;
    state_wr_state_o = MESI_M;
    if (c2_fill) begin
      state_wr_valid_o = 1'b1;
      state_wr_way_o   = c2_q.way;
      state_wr_state_o = c2_q.state;
    end else if (c2_repair && !c2_drop_q) begin
      state_wr_valid_o = repair_drop;
      state_wr_way_o   = repair_drop_way;
      state_wr_state_o = MESI_I;
    end else if (probe_answer && present != '0 && way_state != probe_next) begin
      state_wr_valid_o = 1'b1;
      state_wr_state_o = probe_next;
    end else if (c2_check && hit && way_state == MESI_E) begin
      state_wr_valid_o = 1'b1;
    end
  end

  assign state_wr_set_o = c2_set;

  // DRAIN RESULT
  assign result_valid_o = c2_check;
  assign result_slot_o  = c2_q.slot;
  assign result_hit_o   = hit;
  assign result_way_o   = way;

  // A probe or drain check that does not find its line while a valid way of the control copy is
  // uncorrectable may be looking for that very way. The probe goes back to waiting, the drain
  // check answers NEED_M without a miss, and both come back after the repair of the set.
  logic c2_tag_bad;

  always_comb begin
    c2_tag_bad = 1'b0;
    for (int way_index = 0; way_index < WAYS; way_index++) begin
      if (c2_double_q[way_index] && state_i[way_index] != MESI_I) begin
        c2_tag_bad = 1'b1;
      end
    end
    c2_tag_bad = c2_tag_bad && present == '0;
  end

  assign tag_bad_o = (c2_probe || c2_check) && c2_tag_bad;
  assign probe_tag_bad_o = c2_probe && c2_tag_bad;

  assign miss_valid_o = c2_check && !hit && !c2_tag_bad;
  assign miss_line_o = c2_q.line;
  assign miss_shared_o = way_state == MESI_S;
  assign miss_way_o = way;
  assign c2_tag_o = c2_tag_q;
  assign c2_valid_o = c2_q.valid;
  assign c2_set_o = c2_set;
  // Only ways holding a line count, because an invalid way may hold any tag.
  assign c2_match_o = present;
  assign c2_tag_match_o = c2_match_q;

  assign check_busy_o = {
    c2_q.valid && c2_q.op == CTRL_DRAIN_CHECK, c1_q.valid && c1_q.op == CTRL_DRAIN_CHECK
  };
  assign check_busy_line_o = {c2_q.line, c1_q.line};

  // ASSERTIONS
  `LCR_ASSERT_KNOWN(a_c0_known, c0.valid)
  `LCR_ASSERT(a_present_onehot, c2_q.valid |-> $onehot0(present))
  `LCR_ASSERT(a_result_known, result_valid_o |-> !$isunknown({result_hit_o, result_way_o}))
  `LCR_ASSERT(a_read_not_on_write, !(tag_rd_valid_o && tag_wr_valid_o))
  `LCR_ASSERT(a_read_set, tag_rd_valid_o |-> tag_rd_set_o == c0.line[SET_W-1:0])
  `LCR_ASSERT(
      a_copy_read,
      repair_rd_o == (c0.valid && (c0.op == CTRL_REPAIR || c0.op == CTRL_FILL && c0.repair)))
  `LCR_ASSERT(a_copy_read_set, repair_rd_o |-> copy_rd_set_o == tag_rd_set_o)
  `LCR_ASSERT(a_tag_write_registered, tag_wr_valid_o == (c2_fill || c2_repair))
  `LCR_ASSERT(a_pass_writes_no_fill, fill_pass_o |-> !fill_done_o)
  `LCR_ASSERT(a_pass_lets_no_fill_in, c2_pass_q |-> !(c0.valid && c0.op == CTRL_FILL))
  `LCR_COVER(c_fill_pass, fill_pass_o && !c2_q.repair)
  `LCR_COVER(c_fill_repair_pass, fill_pass_o && c2_q.repair)
  `LCR_COVER(c_fill_repair_writes, c2_fill && c2_q.repair)
  `LCR_COVER(c_fill_dropped, c2_drop_q)
  `LCR_COVER(c_probe_first, probe_first_q && probe_take)
  `LCR_ASSERT(
      a_bypass_registered,
      c1_bypass_q == (tag_wr_valid_o && tag_wr_set_o == c1_set) && repair_bypass_o == c1_bypass_q)
  `LCR_ASSERT(a_fill_way_free, c2_fill |-> present == '0 || present == (WAYS'(1) << c2_q.way))
  `LCR_COVER(c_check_e, c2_check && hit && way_state == MESI_E)
  `LCR_COVER(c_check_m, c2_check && hit && way_state == MESI_M)
  `LCR_COVER(c_check_s, c2_check && way_state == MESI_S)
  `LCR_COVER(c_check_miss, c2_check && present == '0)
  `LCR_COVER(c_back_to_back, c1_q.valid && c2_q.valid)
  `LCR_COVER(c_fill_bypass, c1_q.valid && tag_wr_valid_o && tag_wr_set_o == c1_set)
  `LCR_COVER(c_probe_m, probe_answer && way_state == MESI_M)
  `LCR_COVER(c_probe_absent, probe_answer && way_state == MESI_I)
  `LCR_COVER(c_probe_cancel, c2_probe && probe_cancel_i)
  `LCR_COVER(c_repair_corrected, tag_event_o.valid && !tag_event_o.uncorrectable)
  `LCR_COVER(c_repair_lost, tag_event_o.valid && tag_event_o.uncorrectable)
  `LCR_COVER(c_repair_lost_dirty, lost_dirty_o)
  `LCR_COVER(c_probe_tag_bad, probe_tag_bad_o)
  `LCR_COVER(c_check_tag_bad, c2_check && c2_tag_bad)

endmodule
