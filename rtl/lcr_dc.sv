// L1 data cache with the load pipes' hit path, the miss path and the coherent link to the L2.
module lcr_dc
  import lcr_pkg::*;
#(
    parameter int unsigned DRAIN_SLOTS = 16
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macros sample the reset in their disable clause, which is not a flop.
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // LOAD PIPES
    input lcr_dc_tag_req_t [LD_PIPES-1:0] ld_tag_req_i,  // L0
    input lcr_dc_ld_req_t [LD_PIPES-1:0] ld_req_i,  // L2
    input lcr_dc_grp_req_t [LD_PIPES-1:0] ld_grp_i,  // L2, vector window half
    input lq_idx_t [LD_PIPES-1:0] ld_lq_idx_i,  // L2, for a vector access its op's
    output lcr_dc_ld_rsp_t [LD_PIPES-1:0] ld_rsp_o,  // L2, without the miss outcome
    output logic [LD_PIPES-1:0] ld_tag_busy_o,  // L2, replay with RP_TAG
    output lcr_dc_ld_data_t [LD_PIPES-1:0] ld_data_o,  // L3
    output logic [LD_PIPES-1:0] ld_marked_o,  // L3, served with an uncorrectable mark
    output lcr_dc_grp_data_t [LD_PIPES-1:0] ld_grp_data_o,  // L3
    output logic [LD_PIPES-1:0] ld_mshr_wait_o,  // L3, miss waits for ld_mshr_id_o
    output miss_wake_t [LD_PIPES-1:0] ld_mshr_id_o,
    output logic [LD_PIPES-1:0] ld_mshr_busy_o,  // L3, replay with RP_TAG
    input logic [LD_PIPES-1:0] ld_deny_i,  // L3, the request of L2 failed PMP
    input logic [LD_PIPES-1:0] ld_ecc_pass_i,  // L2, RP_ECC replay of the load
    input logic [LQ_DEPTH-1:0] lq_kill_i,  // entries a flush kills

    // ERROR EVENTS, drain, line read and tag repair
    output lcr_err_event_t [2:0] err_event_o,

    // STORE DRAIN
    input  logic           drain_req_valid_i,
    output logic           drain_req_ready_o,
    input  lcr_drain_req_t drain_req_i,
    output lcr_drain_rsp_t drain_rsp_o,
    output logic           drain_busy_o,
    output logic           retry_o,            // parked NEED_M entries try again

    // ATOMIC AT THE ROB HEAD
    input  logic         amo_req_valid_i,
    input  lcr_amo_req_t amo_req_i,
    output logic         amo_old_valid_o,
    output xword_t       amo_old_data_o,
    output logic         amo_old_ue_o,
    input  logic         amo_new_valid_i,
    input  logic         amo_new_skip_i,
    input  xword_t       amo_new_data_i,
    output logic         amo_done_o,
    output logic         amo_lost_o,

    // WAKE AND LOAD-LOAD MARK
    output logic fill_valid_o,
    output miss_wake_t fill_mshr_o,
    output logic mshr_freed_o,
    output logic [1:0] line_mark_valid_o,  // probe mark, eviction mark, never both
    output logic [1:0][LINE_ADDR_W-1:0] line_mark_o,

    // L2 LINK
    output logic      acq_valid_o,
    input  logic      acq_ready_i,
    output lcr_acq_t  acq_o,
    input  logic      gnt_valid_i,
    output logic      gnt_ready_o,
    input  lcr_gnt_t  gnt_i,
    output logic      gack_valid_o,
    input  logic      gack_ready_i,
    output lcr_gack_t gack_o,
    input  logic      prb_valid_i,
    output logic      prb_ready_o,
    input  lcr_prb_t  prb_i,
    output logic      pack_valid_o,
    input  logic      pack_ready_i,
    output lcr_pack_t pack_o,
    output logic      rel_valid_o,
    input  logic      rel_ready_i,
    output lcr_rel_t  rel_o,
    input  logic      rack_valid_i,
    output logic      rack_ready_o,
    input  lcr_rack_t rack_i,
    output logic      link_reset_req_o,
    input  logic      link_reset_ack_i,

    // UNCACHED ACCESS
    input  logic        io_acq_valid_i,
    output logic        io_acq_ready_o,
    input  lcr_acq_t    io_acq_i,
    output logic        io_gnt_valid_o,  // source 16 response taken
    output lcr_gnt_op_e io_gnt_op_o,
    output xword_t      io_gnt_data_o,
    output logic        io_gnt_denied_o
);

  `include "lcr_assert.svh"

  localparam int unsigned SLOT_W = $clog2(DRAIN_SLOTS);
  localparam int unsigned WORD_W = $clog2(WORDS_PER_LINE);
  localparam int unsigned VICTIM_PORTS = LD_PIPES + 1;
  localparam int unsigned CTRL_PORT = LD_PIPES;
  localparam int unsigned STATE_PORTS = 3;  // control pipe, two evictions
  localparam int unsigned LOOKUPS = LD_PIPES + 2;  // load pipes, drain miss, probe
  localparam int unsigned PROBE_LOOKUP = LD_PIPES + 1;

  // Tag side, as the tag copies see it and with passes of the held line served from the hold
  logic [LD_PIPES-1:0] copy_hit;
  logic [LD_PIPES-1:0][WAY_W-1:0] copy_way;
  lcr_mesi_e [LD_PIPES-1:0] copy_state;
  logic [LD_PIPES-1:0] copy_ce;
  logic [LD_PIPES-1:0] copy_ue;
  logic [LD_PIPES-1:0] copy_busy;
  logic [LD_PIPES-1:0][WAYS-1:0] copy_way_valid;
  logic [LD_PIPES-1:0] tag_hit;
  logic [LD_PIPES-1:0][WAY_W-1:0] tag_way;
  lcr_mesi_e [LD_PIPES-1:0] tag_state;
  logic [LD_PIPES-1:0] tag_ce;
  logic [LD_PIPES-1:0] tag_ue;
  logic [LD_PIPES-1:0] tag_busy;
  logic [LD_PIPES-1:0] data_valid;
  logic [LD_PIPES-1:0] granted;
  pa_t [LD_PIPES-1:0] ld_paddr;
  lcr_size_e [LD_PIPES-1:0] ld_size;
  logic [LD_PIPES-1:0][WAYS-1:0][TAG_W-1:0] ld_row_tag;
  logic [LD_PIPES-1:0] l3_used_q;  // the pass in L3 read its line's data
  lq_idx_t [LD_PIPES-1:0] l3_lq_q;
  logic [LD_PIPES-1:0][SET_W-1:0] l3_set;
  logic [LD_PIPES-1:0][WAY_W-1:0] l3_way;

  // Correction buffers and scrubs
  logic [LD_PIPES-1:0] serve;
  logic [LD_PIPES-1:0][1:0][WORD_CW_W-1:0] ld_word;
  logic [LD_PIPES-1:0] buf_valid;
  logic [LD_PIPES-1:0] buf_marked;
  logic [LD_PIPES-1:0][1:0][WORD_CW_W-1:0] buf_word;
  logic scrub_valid;
  logic scrub_ready;
  logic [SET_W-1:0] scrub_set;
  logic [WAY_W-1:0] scrub_way;
  logic scrub_done;
  logic scrub_present;
  logic scrub_wr_valid;
  logic [SET_W-1:0] scrub_wr_set;
  logic [WAY_W-1:0] scrub_wr_way;
  logic [WORD_W-1:0] scrub_wr_word;
  logic [WORD_CW_W-1:0] scrub_wr_data;
  logic scrub_wr_gnt;
  logic repair_valid;
  logic repair_ready;
  logic [SET_W-1:0] repair_set;
  logic repair_rd;
  logic [LD_PIPES-1:0] ld_copy_valid;
  logic repair_bypass;
  logic [LD_PIPES-1:0][TAG_ROW_W-1:0] ld_copy_row;
  logic [LD_PIPES:0][TAG_ROW_W-1:0] repair_rows;
  logic [TAG_ROW_W-1:0] repair_row;
  logic [WAYS-1:0] repair_error;
  logic [WAYS-1:0] repair_lost;
  logic [WAYS-1:0][TAG_ECC_W-1:0] repair_syndrome;
  logic [WAYS-1:0][TAG_W-1:0] repair_tag;
  logic lost_dirty;
  logic lost_any;
  logic [SETS-1:0] loss_set_q;  // a way that held a line was lost
  logic tag_bad;
  logic probe_tag_bad;
  logic [SETS-1:0] lost_set_q;
  logic [BANKS-1:0][WORD_CW_W-1:0] fill_wr_data_raw;
  logic fill_corrupt_q;  // the beat in G1 came with corrupt

  // Victims
  logic [VICTIM_PORTS-1:0][SET_W-1:0] victim_set;
  logic [VICTIM_PORTS-1:0][WAYS-1:0] victim_block;
  logic [VICTIM_PORTS-1:0][WAYS-1:0] reserved;
  logic [WAYS-1:0] upgrade_reserved;
  logic [VICTIM_PORTS-1:0] victim_valid;
  logic [VICTIM_PORTS-1:0][WAY_W-1:0] victim_way;
  lcr_mesi_e [VICTIM_PORTS-1:0] victim_state;

  // Control pipe
  logic ctrl_rd_valid;
  logic [SET_W-1:0] ctrl_rd_set;
  logic [SET_W-1:0] copy_rd_set;
  logic [TAG_ROW_W-1:0] ctrl_row;
  logic [SET_W-1:0] ctrl_state_set;
  lcr_mesi_e [WAYS-1:0] ctrl_state;
  lcr_mesi_e [WAYS-1:0] ctrl_c1_state;
  logic fill_repair;
  logic fill_pass;
  logic probe_repair_valid;
  logic probe_repair_ready;
  logic [SET_W-1:0] probe_repair_set;
  logic tag_wr_valid;
  logic [SET_W-1:0] tag_wr_set;
  logic [TAG_ROW_W-1:0] tag_wr_row;
  logic [STATE_PORTS-1:0] state_wr_valid;
  logic [STATE_PORTS-1:0][SET_W-1:0] state_wr_set;
  logic [STATE_PORTS-1:0][WAY_W-1:0] state_wr_way;
  lcr_mesi_e [STATE_PORTS-1:0] state_wr_state;
  logic lru_touch_valid;
  logic [SET_W-1:0] lru_touch_set;
  logic [WAY_W-1:0] lru_touch_way;
  logic miss_valid;
  logic [LINE_ADDR_W-1:0] miss_line;
  logic miss_shared;
  logic [WAY_W-1:0] miss_way;
  logic [WAYS-1:0][TAG_W-1:0] c2_tag;
  logic c2_valid;
  logic [SET_W-1:0] c2_set;
  logic [WAYS-1:0] c2_match;
  logic [WAYS-1:0] c2_tag_match;
  logic [1:0] check_busy;
  logic [1:0][LINE_ADDR_W-1:0] check_busy_line;

  // Drain lane, in front of the atomic port
  logic lane_check_valid;
  logic lane_check_ready;
  logic [SLOT_W-1:0] lane_check_slot;
  logic [LINE_ADDR_W-1:0] lane_check_line;
  logic lane_result_valid;
  logic lane_rd_valid;
  logic [SET_W-1:0] lane_rd_set;
  logic [WAY_W-1:0] lane_rd_way;
  logic [WORD_W-1:0] lane_rd_word;
  logic lane_rd_gnt;
  logic lane_wr_valid;
  logic [SET_W-1:0] lane_wr_set;
  logic [WAY_W-1:0] lane_wr_way;
  logic [WORD_W-1:0] lane_wr_word;
  logic [WORD_CW_W-1:0] lane_wr_data;
  logic lane_wr_gnt;
  logic amo_check_exempt;
  logic [1:0] amo_pin_valid;
  logic [1:0][LINE_ADDR_W-1:0] amo_pin_line;
  logic [1:0][WAY_W-1:0] amo_pin_way;
  lcr_err_event_t drain_event;
  lcr_err_event_t amo_event;

  logic check_valid;
  logic check_ready;
  logic check_blocked;
  logic [SLOT_W-1:0] check_slot;
  logic [LINE_ADDR_W-1:0] check_line;
  logic result_valid;
  logic [SLOT_W-1:0] result_slot;
  logic result_hit;
  logic [WAY_W-1:0] result_way;
  logic [DRAIN_SLOTS-1:0] pin_valid;
  logic [DRAIN_SLOTS-1:0][LINE_ADDR_W-1:0] pin_line;
  logic [DRAIN_SLOTS-1:0][WAY_W-1:0] pin_way;
  logic drain_rd_valid;
  logic [SET_W-1:0] drain_rd_set;
  logic [WAY_W-1:0] drain_rd_way;
  logic [WORD_W-1:0] drain_rd_word;
  logic drain_rd_gnt;
  logic [WORD_CW_W-1:0] drain_rd_data;
  logic drain_wr_valid;
  logic [SET_W-1:0] drain_wr_set;
  logic [WAY_W-1:0] drain_wr_way;
  logic [WORD_W-1:0] drain_wr_word;
  logic [WORD_CW_W-1:0] drain_wr_data;
  logic drain_wr_gnt;
  logic drain_wr2_valid;
  logic [SET_W-1:0] drain_wr2_set;
  logic [WAY_W-1:0] drain_wr2_way;
  logic [WORD_W-1:0] drain_wr2_word;
  logic [WORD_CW_W-1:0] drain_wr2_data;
  logic drain_wr2_gnt;
  logic drain_forced;
  logic drain_may_take;  // a drain or atomic access may take a load's RAM
  logic drain_recheck;
  logic [BANKS*SUBBANKS-1:0] load_next;

  // Miss path
  logic link_up;
  logic mshr_acq_valid;
  logic mshr_acq_ready;
  lcr_acq_t mshr_acq;
  logic mshr_gnt_valid;
  logic [LD_PIPES-1:0] ld_miss;
  logic [LD_PIPES-1:0] ld_alloc;
  logic [LD_PIPES-1:0] load_hit;
  logic [LD_PIPES-1:0] ld_wait;
  miss_wake_t [LD_PIPES-1:0] ld_mshr;
  logic [LD_PIPES-1:0] ld_full;
  logic [LD_PIPES-1:0] ld_slot_busy;

  // Allocation stage, L3 for the load pipes and C3 for the control pipe
  logic [VICTIM_PORTS-1:0] cand_valid_q;
  logic [VICTIM_PORTS-1:0][LINE_ADDR_W-1:0] cand_line_d;
  logic [VICTIM_PORTS-1:0][LINE_ADDR_W-1:0] cand_line_q;
  logic [VICTIM_PORTS-1:0] cand_victim_valid_q;
  logic [VICTIM_PORTS-1:0][WAY_W-1:0] cand_victim_way_q;
  lcr_mesi_e [VICTIM_PORTS-1:0] cand_victim_state_q;
  logic [LD_PIPES-1:0][WAYS-1:0][TAG_W-1:0] cand_ld_row_q;  // raw L2 tags
  logic [WAYS-1:0][TAG_W-1:0] cand_row_q;  // corrected C2 tags
  logic [VICTIM_PORTS-1:0][TAG_W-1:0] cand_victim_tag;
  logic cand_shared_q;
  logic [WAY_W-1:0] cand_way_q;
  logic cand_way_free_q;
  logic upgrade_way_free;
  logic [1:0][WAYS-1:0] evict_block;
  logic [VICTIM_PORTS-1:0][WAY_W-1:0] cand_taken_way;
  logic [VICTIM_PORTS-1:0][WAYS-1:0] alloc_block;
  logic [1:0] evict_slot_ok;
  logic [1:0] evict_buf_ok;
  logic [1:0] evict_valid;
  logic [1:0][LINE_ADDR_W-1:0] evict_line;
  lcr_mesi_e [1:0] evict_had;
  logic [1:0][WAY_W-1:0] evict_way;
  miss_idx_t [1:0] evict_mshr;
  logic [1:0][VICTIM_PORTS-1:0] evict_next;
  logic victim_read_done;
  miss_idx_t victim_read_mshr;
  logic [LOOKUPS-1:0][LINE_ADDR_W-1:0] lookup_line;
  logic [LOOKUPS-1:0] release_hit;
  logic fill_wr_valid;
  logic [SET_W-1:0] fill_wr_set;
  logic [WAY_W-1:0] fill_wr_way;
  logic fill_wr_beat;
  logic [BANKS-1:0][WORD_CW_W-1:0] fill_wr_data;
  logic fill_valid;
  logic fill_ready;
  logic [LINE_ADDR_W-1:0] fill_line;
  logic [WAY_W-1:0] fill_way;
  lcr_mesi_e fill_state;
  logic fill_done;
  logic [SET_W-1:0] fill_done_set;
  logic [WAY_W-1:0] fill_done_way;
  logic probe_held;
  logic probe_held_drain;
  logic probe_held_loads;
  logic [WAY_W-1:0] probe_held_way;
  logic hold_urgent_q;  // a probe waits on a held line that loads have not read
  logic [WAY_W-1:0] hold_way_q;
  logic [LD_PIPES-1:0] held_line;
  logic [LD_PIPES-1:0] held_pass;
  logic way_drop;
  logic [LD_PIPES-1:0] held_l3_q;
  logic [LD_PIPES-1:0][WAY_W-1:0] held_way_l3_q;
  logic [LD_PIPES-1:0][WAY_W-1:0] load_hit_way;
  logic hold_end;
  logic mshr_free;
  logic miss_retry;
  logic line_rd_valid;
  logic [SET_W-1:0] line_rd_set;
  logic [WAY_W-1:0] line_rd_way;
  logic line_rd_half;
  logic line_rd_gnt;
  logic [BANKS-1:0][WORD_CW_W-1:0] line_rd_data;
  logic busy_valid;
  logic [SET_W-1:0] busy_set;
  logic [WAY_W-1:0] busy_way;
  logic slot_free;
  logic wbb_mark_valid;
  logic [LINE_ADDR_W-1:0] wbb_mark_line;

  // Probes
  logic probe_wait;
  logic [LINE_ADDR_W-1:0] probe_line;
  logic probe_pinned;
  logic probe_check_busy;
  logic drain_urgent;
  logic probe_ctrl_valid;
  logic probe_ctrl_ready;
  lcr_prb_op_e probe_ctrl_op;
  logic probe_cancel;
  logic probe_ctrl_done;
  lcr_mesi_e probe_had;
  logic [SET_W-1:0] probe_set;
  logic [WAY_W-1:0] probe_way;
  logic probe_read_valid;
  logic probe_read_lost;
  logic probe_set_lost;
  logic probe_set_loss;
  logic [SET_W-1:0] probe_read_set;
  logic [WAY_W-1:0] probe_read_way;
  logic probe_read_done;
  logic [BEATS_PER_LINE-1:0][BEAT_W-1:0] probe_data;
  logic [BEATS_PER_LINE-1:0][BEAT_ECC_W-1:0] probe_ecc;
  logic [BEATS_PER_LINE-1:0] probe_corrupt;
  logic probe_mark_valid;
  logic [LINE_ADDR_W-1:0] probe_mark_line;
  logic probe_done;

  // Events
  logic link_up_q;
  logic resource_event;
  logic miss_closed;
  logic miss_closed_q;
  logic load_event;
  logic event_q;
  logic retry_q;

  // TAGS
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_victim_set
    assign victim_set[pipe] = ld_req_i[pipe].paddr[LINE_OFF_W+:SET_W];
  end
  assign victim_set[CTRL_PORT] = c2_set;

  lcr_dc_tag #(
      .VICTIM_PORTS(VICTIM_PORTS),
      .STATE_PORTS (STATE_PORTS)
  ) u_tag (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ld_tag_req_i     (ld_tag_req_i),
      .ld_req_i         (ld_req_i),
      .ld_busy_o        (copy_busy),
      .ld_hit_o         (copy_hit),
      .ld_way_o         (copy_way),
      .ld_state_o       (copy_state),
      .ld_way_valid_o   (copy_way_valid),
      .ld_tag_ce_o      (copy_ce),
      .ld_tag_ue_o      (copy_ue),
      .ld_row_tag_o     (ld_row_tag),
      .l3_set_o         (l3_set),
      .l3_way_o         (l3_way),
      .ctrl_rd_valid_i  (ctrl_rd_valid),
      .repair_rd_i      (repair_rd),
      .copy_rd_set_i    (copy_rd_set),
      .ld_copy_valid_o  (ld_copy_valid),
      .ld_copy_row_o    (ld_copy_row),
      .ctrl_rd_set_i    (ctrl_rd_set),
      .ctrl_row_o       (ctrl_row),
      .ctrl_state_set_i (ctrl_state_set),
      .ctrl_state_o     (ctrl_state),
      .ctrl_c1_state_o  (ctrl_c1_state),
      .tag_wr_valid_i   (tag_wr_valid),
      .tag_wr_set_i     (tag_wr_set),
      .tag_wr_row_i     (tag_wr_row),
      .state_wr_valid_i (state_wr_valid),
      .state_wr_set_i   (state_wr_set),
      .state_wr_way_i   (state_wr_way),
      .state_wr_state_i (state_wr_state),
      .lru_touch_valid_i(lru_touch_valid),
      .lru_touch_set_i  (lru_touch_set),
      .lru_touch_way_i  (lru_touch_way),
      .victim_set_i     (victim_set),
      .victim_block_i   (victim_block),
      .victim_valid_o   (victim_valid),
      .victim_way_o     (victim_way),
      .victim_state_o   (victim_state)
  );

  // VICTIM MASKS
  // Beside the reserved and held ways, a victim is never a pinned way, the way the control pipe
  // works on in C2, the way a probe reads or a way taken by the misses in the allocation stage.
  // The three walks run side by side, and the allocation stage drops a second victim equal to
  // that of pipe 0.
  always_comb begin
    for (int port = 0; port < VICTIM_PORTS; port++) begin
      victim_block[port] = reserved[port];
      for (int slot = 0; slot < DRAIN_SLOTS; slot++) begin
        if (pin_valid[slot] && pin_line[slot][SET_W-1:0] == victim_set[port]) begin
          victim_block[port][pin_way[slot]] = 1'b1;
        end
      end
      for (int pin = 0; pin < 2; pin++) begin
        if (amo_pin_valid[pin] && amo_pin_line[pin][SET_W-1:0] == victim_set[port]) begin
          victim_block[port][amo_pin_way[pin]] = 1'b1;
        end
      end
      if (c2_valid && c2_set == victim_set[port]) begin
        victim_block[port] = victim_block[port] | c2_match;
      end
      if (busy_valid && busy_set == victim_set[port]) begin
        victim_block[port][busy_way] = 1'b1;
      end
      for (int cand = 0; cand < VICTIM_PORTS; cand++) begin
        if (cand_valid_q[cand] && cand_line_q[cand][SET_W-1:0] == victim_set[port]) begin
          victim_block[port][cand_taken_way[cand]] = 1'b1;
        end
      end
    end
  end

  // ALLOCATION STAGE
  // Misses are decided one cycle after the tag compare, from the registered line and victim. The
  // victim masks held every way that the misses of this stage take, so only the op that is in C2
  // now can meet the victim. It blocks every way whose tag it matched, whatever the state, which
  // keeps the state read off this path. A victim in I needs no such block, and skipping it keeps
  // the unwritten tags out of the decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
    end else begin
      cand_valid_q <= {miss_valid, ld_miss};
    end
  end

  assign cand_line_d = {miss_line, ld_paddr[1][PA_W-1:LINE_OFF_W], ld_paddr[0][PA_W-1:LINE_OFF_W]};

  // Candidate payload left unreset, cand_valid_q guards it
  always_ff @(posedge clk_i) begin
    for (int port = 0; port < VICTIM_PORTS; port++) begin
      cand_victim_valid_q[port] <= victim_valid[port];
      cand_victim_way_q[port]   <= victim_way[port];
      cand_victim_state_q[port] <= victim_state[port];
    end
    cand_ld_row_q <= ld_row_tag;
    cand_row_q <= c2_tag;
    cand_line_q <= cand_line_d;
    cand_shared_q <= miss_shared;
    cand_way_q <= miss_way;
    cand_way_free_q <= upgrade_way_free;
  end

  // The way of an upgrade is checked in C2 against the reservations and against the misses in the
  // allocation stage, which are the only ones that can reserve it before C3.
  always_comb begin
    upgrade_way_free = !upgrade_reserved[miss_way];
    for (int cand = 0; cand < VICTIM_PORTS; cand++) begin
      if (cand_valid_q[cand] && cand_line_q[cand][SET_W-1:0] == c2_set &&
          cand_taken_way[cand] == miss_way) begin
        upgrade_way_free = 1'b0;
      end
    end
  end

  // The load pipes register their whole L2 rows and select the victim's tag here, as the control pipe
  // does, so the tag mux is not behind the victim walk.
  always_comb begin
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      cand_victim_tag[pipe] = cand_ld_row_q[pipe][cand_victim_way_q[pipe]];
    end
    cand_victim_tag[CTRL_PORT] = cand_row_q[cand_victim_way_q[CTRL_PORT]];
  end

  always_comb begin
    for (int port = 0; port < VICTIM_PORTS; port++) begin
      cand_taken_way[port] = cand_victim_way_q[port];
    end
    if (cand_shared_q) begin
      cand_taken_way[CTRL_PORT] = cand_way_q;
    end
  end

  always_comb begin
    for (int port = 0; port < VICTIM_PORTS; port++) begin
      alloc_block[port] = '0;
      if (c2_valid && c2_set == cand_line_q[port][SET_W-1:0] &&
          cand_victim_state_q[port] != MESI_I) begin
        alloc_block[port] = c2_tag_match;
      end
    end
  end

  // A pin or a probe read of this cycle comes from a C2 op of the last one, whose way the victim
  // masks held, so the allocation stage does not look at them again.
  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      evict_block[slot] = '0;
      for (int drain_slot = 0; drain_slot < DRAIN_SLOTS; drain_slot++) begin
        if (pin_valid[drain_slot] &&
            pin_line[drain_slot][SET_W-1:0] == evict_line[slot][SET_W-1:0]) begin
          evict_block[slot][pin_way[drain_slot]] = 1'b1;
        end
      end
      for (int pin = 0; pin < 2; pin++) begin
        if (amo_pin_valid[pin] && amo_pin_line[pin][SET_W-1:0] == evict_line[slot][SET_W-1:0]) begin
          evict_block[slot][amo_pin_way[pin]] = 1'b1;
        end
      end
      if (busy_valid && busy_set == evict_line[slot][SET_W-1:0]) begin
        evict_block[slot][busy_way] = 1'b1;
      end
    end
  end

  // HELD LINE
  // While a probe waits on a held line that some waiting load has not read, a pass of that line
  // hits in the held way whatever its tag copy shows, and wins its RAMs over loads of other lines,
  // the drain, line reads and scrubs. Fill tag writes and loads woken by other fills would
  // otherwise take its passes, each at the cost of a whole replay loop. The way cannot change
  // under the hold, since it is never a victim and the only probe that could take it waits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_urgent_q <= 1'b0;
      hold_way_q    <= '0;
      held_l3_q     <= '0;
      held_way_l3_q <= '0;
    end else begin
      hold_urgent_q <= probe_wait && probe_held_loads;
      hold_way_q    <= probe_held_way;
      held_l3_q     <= held_pass;
      for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
        held_way_l3_q[pipe] <= hold_way_q;
      end
    end
  end

  // A tag repair that loses the held way ends its hold in the tracker, so the flag drops a cycle
  // later. The state check covers that cycle, and any other way of leaving the held way in I.
  assign way_drop = state_wr_valid[0] && state_wr_state[0] == MESI_I;

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_held
    assign held_line[pipe] = hold_urgent_q && ld_req_i[pipe].valid &&
        ld_req_i[pipe].paddr[PA_W-1:LINE_OFF_W] == probe_line;
    assign held_pass[pipe] = held_line[pipe] && copy_way_valid[pipe][hold_way_q];
    assign tag_hit[pipe] = copy_hit[pipe] || held_pass[pipe];
    assign tag_way[pipe] = held_pass[pipe] ? hold_way_q : copy_way[pipe];
    assign tag_state[pipe] = held_pass[pipe] && !copy_hit[pipe] ? MESI_S : copy_state[pipe];
    assign tag_busy[pipe] = copy_busy[pipe] && !held_pass[pipe];
    assign tag_ce[pipe] = copy_ce[pipe] && !held_pass[pipe];
    assign tag_ue[pipe] = copy_ue[pipe] && !held_pass[pipe];
    assign load_hit_way[pipe] = held_l3_q[pipe] ? held_way_l3_q[pipe] : l3_way[pipe];
  end

  // The flag is on only while the probe register waits on the hold, never in its C0 to C2.
  `LCR_ASSERT(a_held_flag_while_probe_waits, hold_urgent_q |-> probe_wait && probe_held)
  `LCR_ASSERT(a_loads_woken_after_held_wait, miss_closed_q && !miss_closed |=> mshr_freed_o)
  `LCR_COVER(c_load_event_held_back, resource_event && miss_closed)

  // DATA
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_pipe
    assign data_valid[pipe] = ld_req_i[pipe].valid && !tag_busy[pipe];
    assign ld_paddr[pipe] = ld_req_i[pipe].paddr;
    assign ld_size[pipe] = ld_req_i[pipe].size;
    assign ld_miss[pipe] = data_valid[pipe] && !tag_hit[pipe] && !tag_ce[pipe] && !tag_ue[pipe] &&
        !serve[pipe];
  end

  lcr_dc_data u_data (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ld_valid_i       (data_valid),
      .ld_paddr_i       (ld_paddr),
      .ld_size_i        (ld_size),
      .ld_way_i         (tag_way),
      .ld_granted_o     (granted),
      .ld_grp_i         (ld_grp_i),
      .ld_held_i        (held_pass),
      .ld_tag_req_i     (ld_tag_req_i),
      .hold_urgent_i    (hold_urgent_q),
      .hold_set_i       (probe_line[SET_W-1:0]),
      .ld_data_o        (ld_data_o),
      .ld_grp_data_o    (ld_grp_data_o),
      .ld_word_o        (ld_word),
      .ld_buf_valid_i   (buf_valid),
      .ld_buf_marked_i  (buf_marked),
      .ld_marked_o      (ld_marked_o),
      .ld_buf_word_i    (buf_word),
      .scrub_wr_valid_i (scrub_wr_valid),
      .scrub_wr_set_i   (scrub_wr_set),
      .scrub_wr_way_i   (scrub_wr_way),
      .scrub_wr_word_i  (scrub_wr_word),
      .scrub_wr_data_i  (scrub_wr_data),
      .scrub_wr_gnt_o   (scrub_wr_gnt),
      .fill_valid_i     (fill_wr_valid),
      .fill_set_i       (fill_wr_set),
      .fill_way_i       (fill_wr_way),
      .fill_beat_i      (fill_wr_beat),
      .fill_data_i      (fill_wr_data),
      .line_rd_valid_i  (line_rd_valid),
      .line_rd_set_i    (line_rd_set),
      .line_rd_way_i    (line_rd_way),
      .line_rd_half_i   (line_rd_half),
      .line_rd_gnt_o    (line_rd_gnt),
      .line_rd_data_o   (line_rd_data),
      .drain_forced_i   (drain_may_take),
      .drain_rd_valid_i (drain_rd_valid),
      .drain_rd_set_i   (drain_rd_set),
      .drain_rd_way_i   (drain_rd_way),
      .drain_rd_word_i  (drain_rd_word),
      .drain_rd_gnt_o   (drain_rd_gnt),
      .drain_rd_data_o  (drain_rd_data),
      .drain_wr_valid_i (drain_wr_valid),
      .drain_wr_set_i   (drain_wr_set),
      .drain_wr_way_i   (drain_wr_way),
      .drain_wr_word_i  (drain_wr_word),
      .drain_wr_data_i  (drain_wr_data),
      .drain_wr_gnt_o   (drain_wr_gnt),
      .drain_wr2_valid_i(drain_wr2_valid),
      .drain_wr2_set_i  (drain_wr2_set),
      .drain_wr2_way_i  (drain_wr2_way),
      .drain_wr2_word_i (drain_wr2_word),
      .drain_wr2_data_i (drain_wr2_data),
      .drain_wr2_gnt_o  (drain_wr2_gnt),
      .load_next_o      (load_next)
  );

  // The atomic's accesses go ahead of loads like forced drain accesses.
  assign drain_may_take = drain_forced || (drain_rd_valid && !lane_rd_valid) ||
      (drain_wr_valid && !lane_wr_valid);

  // CORRECTION BUFFERS AND SCRUBS
  lcr_dc_cbuf u_cbuf (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ld_req_i           (ld_req_i),
      .ld_hit_i           (tag_hit),
      .ld_way_i           (tag_way),
      .ld_tag_busy_i      (tag_busy),
      .ld_tag_error_i     (tag_ce | tag_ue),
      .ld_granted_i       (granted),
      .ld_ecc_pass_i      (ld_ecc_pass_i),
      .ld_lq_idx_i        (ld_lq_idx_i),
      .ld_serve_o         (serve),
      .ld_word_i          (ld_word),
      .ld_ce_i            ({ld_data_o[1].ce, ld_data_o[0].ce}),
      .ld_ue_i            ({ld_data_o[1].ue, ld_data_o[0].ue}),
      .ld_buf_valid_o     (buf_valid),
      .ld_buf_marked_o    (buf_marked),
      .ld_buf_word_o      (buf_word),
      .fill_wr_valid_i    (fill_wr_valid),
      .fill_wr_set_i      (fill_wr_set),
      .fill_wr_way_i      (fill_wr_way),
      .fill_wr_beat_i     (fill_wr_beat),
      .drain_wr_valid_i   ({drain_wr2_gnt, drain_wr_gnt}),
      .drain_wr_set_i     ({drain_wr2_set, drain_wr_set}),
      .drain_wr_way_i     ({drain_wr2_way, drain_wr_way}),
      .drain_wr_word_i    ({drain_wr2_word, drain_wr_word}),
      .scrub_valid_o      (scrub_valid),
      .scrub_ready_i      (scrub_ready),
      .scrub_set_o        (scrub_set),
      .scrub_way_o        (scrub_way),
      .scrub_done_i       (scrub_done),
      .scrub_present_i    (scrub_present),
      .scrub_wr_valid_o   (scrub_wr_valid),
      .scrub_wr_set_o     (scrub_wr_set),
      .scrub_wr_way_o     (scrub_wr_way),
      .scrub_wr_word_o    (scrub_wr_word),
      .scrub_wr_data_o    (scrub_wr_data),
      .scrub_wr_gnt_i     (scrub_wr_gnt),
      .ctrl_repair_valid_i(tag_bad && !probe_tag_bad),
      .ctrl_repair_set_i  (c2_set),
      .repair_valid_o     (repair_valid),
      .repair_set_o       (repair_set),
      .repair_ready_i     (repair_ready)
  );

  // TAG REPAIR
  // A repair that meets a row written in C2 of the same cycle takes that row for all three copies,
  // since every copy read the old one.
  assign repair_rows = repair_bypass ? {(LD_PIPES + 1) {tag_wr_row}} : {ctrl_row, ld_copy_row};

  lcr_dc_repair u_repair (
      .row_i     (repair_rows),
      .valid_i   ({1'b1, repair_bypass ? {LD_PIPES{1'b1}} : ld_copy_valid}),
      .row_o     (repair_row),
      .error_o   (repair_error),
      .lost_o    (repair_lost),
      .syndrome_o(repair_syndrome),
      .tag_o     (repair_tag)
  );

  // LOST SETS
  // A set that lost an M line without its address stores every later grant as uncorrectable, and
  // answers probes of absent lines with corrupt data, because any of them may be that line.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_set_q <= '0;
    end else if (lost_dirty) begin
      lost_set_q[c2_set] <= 1'b1;
    end
  end

  // A probe of an absent line in a set that lost any way marks the line's loads, because the lost
  // way may have held it and nothing else tells the load queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_set_q <= '0;
    end else if (lost_any) begin
      loss_set_q[c2_set] <= 1'b1;
    end
  end

  // G1 holds one beat at a time, so the flag of the last accepted beat is the one being written.
  // A corrupt beat already carries the pattern, and a second one would cancel it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_corrupt_q <= 1'b0;
    end else if (mshr_gnt_valid && gnt_ready_o) begin
      fill_corrupt_q <= gnt_i.corrupt;
    end
  end

  always_comb begin
    fill_wr_data = fill_wr_data_raw;
    if (lost_set_q[fill_wr_set] && !fill_corrupt_q) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        fill_wr_data[bank][WORD_CW_W-1:XLEN] ^= lcr_ecc_pkg::ECC72_POISON_CHECK;
      end
    end
  end

  // LOAD RESPONSE
  // The miss outcome follows in L3. A miss that loses its allocation slot or its victim there
  // replays as tag busy, which is ready again at once.
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_rsp
    assign ld_tag_busy_o[pipe]  = tag_busy[pipe] && !serve[pipe];
    assign ld_mshr_wait_o[pipe] = ld_wait[pipe];
    assign ld_mshr_id_o[pipe]   = ld_mshr[pipe];
    assign ld_mshr_busy_o[pipe] = ld_slot_busy[pipe];

    always_comb begin
      ld_rsp_o[pipe] = '0;
      ld_rsp_o[pipe].hit = tag_hit[pipe];
      ld_rsp_o[pipe].way = tag_way[pipe];
      ld_rsp_o[pipe].state = tag_state[pipe];
      ld_rsp_o[pipe].tag_ce = tag_ce[pipe];
      ld_rsp_o[pipe].tag_ue = tag_ue[pipe];
      ld_rsp_o[pipe].granted = tag_hit[pipe] && granted[pipe];
      ld_rsp_o[pipe].tag_busy = ld_tag_busy_o[pipe];
      // A pass served by the correction buffer is a granted hit whatever the tags and RAMs say.
      if (serve[pipe]) begin
        ld_rsp_o[pipe].hit = 1'b1;
        ld_rsp_o[pipe].state = MESI_S;
        ld_rsp_o[pipe].tag_ce = 1'b0;
        ld_rsp_o[pipe].tag_ue = 1'b0;
        ld_rsp_o[pipe].granted = 1'b1;
        ld_rsp_o[pipe].tag_busy = 1'b0;
      end
    end
  end

  // A waiting load has used its line once its pass is a granted hit, not at a hit that lost its RAM.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_used_q <= '0;
      l3_lq_q   <= '0;
    end else begin
      for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
        l3_used_q[pipe] <= ld_rsp_o[pipe].granted;
      end
      l3_lq_q <= ld_lq_idx_i;
    end
  end

  // CONTROL PIPE
  // A drain check does not start on a line that a probe waits for, unless the drain is the op
  // that missed on that line and the probe waits for it.
  assign check_blocked = probe_wait && probe_line == check_line && !probe_held_drain && !amo_check_exempt;

  lcr_dc_ctrl #(
      .SLOT_W(SLOT_W)
  ) u_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .fill_valid_i        (fill_valid),
      .fill_ready_o        (fill_ready),
      .fill_line_i         (fill_line),
      .fill_way_i          (fill_way),
      .fill_state_i        (fill_state),
      .fill_repair_i       (fill_repair),
      .fill_done_o         (fill_done),
      .fill_pass_o         (fill_pass),
      .fill_done_set_o     (fill_done_set),
      .fill_done_way_o     (fill_done_way),
      .probe_valid_i       (probe_ctrl_valid),
      .probe_ready_o       (probe_ctrl_ready),
      .probe_line_i        (probe_line),
      .probe_op_i          (probe_ctrl_op),
      .probe_cancel_i      (probe_cancel),
      .probe_done_o        (probe_ctrl_done),
      .probe_had_o         (probe_had),
      .probe_set_o         (probe_set),
      .probe_way_o         (probe_way),
      .probe_repair_valid_i(probe_repair_valid),
      .probe_repair_ready_o(probe_repair_ready),
      .probe_repair_set_i  (probe_repair_set),
      .repair_valid_i      (repair_valid),
      .repair_ready_o      (repair_ready),
      .repair_set_i        (repair_set),
      .repair_rd_o         (repair_rd),
      .copy_rd_set_o       (copy_rd_set),
      .repair_bypass_o     (repair_bypass),
      .repair_row_i        (repair_row),
      .repair_error_i      (repair_error),
      .repair_lost_i       (repair_lost),
      .repair_syndrome_i   (repair_syndrome),
      .repair_tag_i        (repair_tag),
      .lost_dirty_o        (lost_dirty),
      .lost_any_o          (lost_any),
      .tag_bad_o           (tag_bad),
      .probe_tag_bad_o     (probe_tag_bad),
      .tag_event_o         (err_event_o[2]),
      .scrub_valid_i       (scrub_valid),
      .scrub_ready_o       (scrub_ready),
      .scrub_set_i         (scrub_set),
      .scrub_way_i         (scrub_way),
      .scrub_done_o        (scrub_done),
      .scrub_present_o     (scrub_present),
      .check_valid_i       (check_valid && !check_blocked),
      .check_ready_o       (check_ready),
      .check_slot_i        (check_slot),
      .check_line_i        (check_line),
      .result_valid_o      (result_valid),
      .result_slot_o       (result_slot),
      .result_hit_o        (result_hit),
      .result_way_o        (result_way),
      .miss_valid_o        (miss_valid),
      .miss_line_o         (miss_line),
      .miss_shared_o       (miss_shared),
      .miss_way_o          (miss_way),
      .c2_tag_o            (c2_tag),
      .c2_valid_o          (c2_valid),
      .c2_set_o            (c2_set),
      .c2_match_o          (c2_match),
      .c2_tag_match_o      (c2_tag_match),
      .check_busy_o        (check_busy),
      .check_busy_line_o   (check_busy_line),
      .tag_rd_valid_o      (ctrl_rd_valid),
      .tag_rd_set_o        (ctrl_rd_set),
      .tag_row_i           (ctrl_row),
      .state_set_o         (ctrl_state_set),
      .c1_state_i          (ctrl_c1_state),
      .state_i             (ctrl_state),
      .state_wr_valid_o    (state_wr_valid[0]),
      .state_wr_set_o      (state_wr_set[0]),
      .state_wr_way_o      (state_wr_way[0]),
      .state_wr_state_o    (state_wr_state[0]),
      .tag_wr_valid_o      (tag_wr_valid),
      .tag_wr_set_o        (tag_wr_set),
      .tag_wr_row_o        (tag_wr_row)
  );

  assign lru_touch_valid = fill_done;
  assign lru_touch_set   = fill_done_set;
  assign lru_touch_way   = fill_done_way;

  // Evictions invalidate their victims at allocation.
  for (genvar slot = 0; slot < 2; slot++) begin : g_evict_state
    assign state_wr_valid[slot+1] = evict_valid[slot];
    assign state_wr_set[slot+1]   = evict_line[slot][SET_W-1:0];
    assign state_wr_way[slot+1]   = evict_way[slot];
    assign state_wr_state[slot+1] = MESI_I;
  end

  // DRAIN LANE
  lcr_dc_drain #(
      .SLOTS(DRAIN_SLOTS)
  ) u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (drain_req_valid_i),
      .req_ready_o     (drain_req_ready_o),
      .req_i           (drain_req_i),
      .rsp_o           (drain_rsp_o),
      .busy_o          (drain_busy_o),
      .resource_event_i(resource_event),
      .recheck_o       (drain_recheck),
      .pin_valid_o     (pin_valid),
      .pin_line_o      (pin_line),
      .pin_way_o       (pin_way),
      .check_valid_o   (lane_check_valid),
      .check_ready_i   (lane_check_ready),
      .check_slot_o    (lane_check_slot),
      .check_line_o    (lane_check_line),
      .result_valid_i  (lane_result_valid),
      .result_slot_i   (result_slot),
      .result_hit_i    (result_hit),
      .result_way_i    (result_way),
      .rd_valid_o      (lane_rd_valid),
      .rd_set_o        (lane_rd_set),
      .rd_way_o        (lane_rd_way),
      .rd_word_o       (lane_rd_word),
      .rd_gnt_i        (lane_rd_gnt),
      .rd_data_i       (drain_rd_data),
      .wr_valid_o      (lane_wr_valid),
      .wr_set_o        (lane_wr_set),
      .wr_way_o        (lane_wr_way),
      .wr_word_o       (lane_wr_word),
      .wr_data_o       (lane_wr_data),
      .wr_gnt_i        (lane_wr_gnt),
      .load_next_i     (load_next),
      .urgent_i        (drain_urgent),
      .forced_o        (drain_forced),
      .wr2_valid_o     (drain_wr2_valid),
      .wr2_set_o       (drain_wr2_set),
      .wr2_way_o       (drain_wr2_way),
      .wr2_word_o      (drain_wr2_word),
      .wr2_data_o      (drain_wr2_data),
      .wr2_gnt_i       (drain_wr2_gnt),
      .err_event_o     (drain_event)
  );

  // ATOMIC PORT
  // The atomic borrows the drain lane's check and RAM slots, which are idle while it runs.
  lcr_dc_amo #(
      .SLOT_W(SLOT_W)
  ) u_amo (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (amo_req_valid_i),
      .req_i              (amo_req_i),
      .old_valid_o        (amo_old_valid_o),
      .old_data_o         (amo_old_data_o),
      .old_ue_o           (amo_old_ue_o),
      .new_valid_i        (amo_new_valid_i),
      .new_skip_i         (amo_new_skip_i),
      .new_data_i         (amo_new_data_i),
      .done_o             (amo_done_o),
      .lost_o             (amo_lost_o),
      .retry_i            (retry_q),
      .drain_busy_i       (drain_busy_o),
      .lane_check_valid_i (lane_check_valid),
      .lane_check_ready_o (lane_check_ready),
      .lane_check_slot_i  (lane_check_slot),
      .lane_check_line_i  (lane_check_line),
      .lane_result_valid_o(lane_result_valid),
      .lane_rd_valid_i    (lane_rd_valid),
      .lane_rd_set_i      (lane_rd_set),
      .lane_rd_way_i      (lane_rd_way),
      .lane_rd_word_i     (lane_rd_word),
      .lane_rd_gnt_o      (lane_rd_gnt),
      .lane_wr_valid_i    (lane_wr_valid),
      .lane_wr_set_i      (lane_wr_set),
      .lane_wr_way_i      (lane_wr_way),
      .lane_wr_word_i     (lane_wr_word),
      .lane_wr_data_i     (lane_wr_data),
      .lane_wr_gnt_o      (lane_wr_gnt),
      .check_valid_o      (check_valid),
      .check_ready_i      (check_ready && !check_blocked),
      .check_slot_o       (check_slot),
      .check_line_o       (check_line),
      .check_exempt_o     (amo_check_exempt),
      .result_valid_i     (result_valid),
      .result_hit_i       (result_hit),
      .result_way_i       (result_way),
      .rd_valid_o         (drain_rd_valid),
      .rd_set_o           (drain_rd_set),
      .rd_way_o           (drain_rd_way),
      .rd_word_o          (drain_rd_word),
      .rd_gnt_i           (drain_rd_gnt),
      .rd_data_i          (drain_rd_data),
      .wr_valid_o         (drain_wr_valid),
      .wr_set_o           (drain_wr_set),
      .wr_way_o           (drain_wr_way),
      .wr_word_o          (drain_wr_word),
      .wr_data_o          (drain_wr_data),
      .wr_gnt_i           (drain_wr_gnt),
      .pin_valid_o        (amo_pin_valid),
      .pin_line_o         (amo_pin_line),
      .pin_way_o          (amo_pin_way),
      .err_event_o        (amo_event)
  );

  // The drain lane is idle while an atomic runs, so their read events share the drain's port.
  assign err_event_o[0] = amo_event.valid ? amo_event : drain_event;

  // MSHRS
  // A load that PMP denies reads the tags and data like any other, but never allocates.
  assign ld_alloc = cand_valid_q[LD_PIPES-1:0] & ~ld_deny_i;
  assign load_hit = l3_used_q & ~ld_deny_i;

  lcr_dc_mshr u_mshr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_up_i         (link_up),
      .ld_miss_i         (ld_alloc),
      .ld_line_i         (cand_line_q[LD_PIPES-1:0]),
      .next_line_i       (cand_line_d),
      .ld_wait_o         (ld_wait),
      .ld_mshr_o         (ld_mshr),
      .ld_full_o         (ld_full),
      .ld_busy_o         (ld_slot_busy),
      .miss_valid_i      (cand_valid_q[CTRL_PORT]),
      .miss_line_i       (cand_line_q[CTRL_PORT]),
      .miss_shared_i     (cand_shared_q),
      .miss_way_i        (cand_way_q),
      .miss_way_free_i   (cand_way_free_q),
      .query_set_i       (victim_set),
      .reserved_o        (reserved),
      .upgrade_line_i    (miss_line),
      .upgrade_reserved_o(upgrade_reserved),
      .alloc_block_i     (alloc_block),
      .victim_valid_i    (cand_victim_valid_q),
      .victim_way_i      (cand_victim_way_q),
      .victim_state_i    (cand_victim_state_q),
      .victim_tag_i      (cand_victim_tag),
      .release_hit_i     (release_hit[VICTIM_PORTS-1:0]),
      .evict_slot_ok_i   (evict_slot_ok),
      .evict_buf_ok_i    (evict_buf_ok),
      .evict_valid_o     (evict_valid),
      .evict_line_o      (evict_line),
      .evict_had_o       (evict_had),
      .evict_way_o       (evict_way),
      .evict_mshr_o      (evict_mshr),
      .evict_next_o      (evict_next),
      .victim_read_done_i(victim_read_done),
      .victim_read_mshr_i(victim_read_mshr),
      .acq_valid_o       (mshr_acq_valid),
      .acq_ready_i       (mshr_acq_ready),
      .acq_o             (mshr_acq),
      .gnt_valid_i       (mshr_gnt_valid),
      .gnt_ready_o       (gnt_ready_o),
      .gnt_i             (gnt_i),
      .gack_valid_o      (gack_valid_o),
      .gack_ready_i      (gack_ready_i),
      .gack_o            (gack_o),
      .fill_wr_valid_o   (fill_wr_valid),
      .fill_wr_set_o     (fill_wr_set),
      .fill_wr_way_o     (fill_wr_way),
      .fill_wr_beat_o    (fill_wr_beat),
      .fill_wr_data_o    (fill_wr_data_raw),
      .fill_valid_o      (fill_valid),
      .fill_ready_i      (fill_ready),
      .fill_line_o       (fill_line),
      .fill_way_o        (fill_way),
      .fill_state_o      (fill_state),
      .fill_repair_o     (fill_repair),
      .fill_done_i       (fill_done),
      .fill_pass_i       (fill_pass),
      .load_hit_i        (load_hit),
      .load_hit_set_i    (l3_set),
      .load_hit_way_i    (load_hit_way),
      .drain_hit_i       (result_valid && result_hit),
      .drain_hit_set_i   (c2_set),
      .drain_hit_way_i   (result_way),
      .way_drop_i        (way_drop),
      .way_drop_set_i    (state_wr_set[0]),
      .way_drop_way_i    (state_wr_way[0]),
      .load_leave_i      (l3_used_q | ld_deny_i),
      .load_lq_i         (l3_lq_q),
      .lq_kill_i         (lq_kill_i),
      .probe_wait_i      (probe_wait),
      .probe_line_i      (probe_line),
      .probe_held_o      (probe_held),
      .probe_held_drain_o(probe_held_drain),
      .probe_held_loads_o(probe_held_loads),
      .probe_held_way_o  (probe_held_way),
      .hold_end_o        (hold_end),
      .mshr_free_o       (mshr_free),
      .miss_retry_o      (miss_retry),
      .fill_event_o      (fill_valid_o),
      .fill_event_mshr_o (fill_mshr_o)
  );

  // UNCACHED ACQUIRE AND RESPONSE
  // The uncached access holds the ROB head, so it goes first, except over an MSHR acquire that
  // already waits on the channel. Responses with source 16 never reach the MSHRs.
  logic io_win;
  logic acq_mshr_hold_q;

  assign io_win = link_up && io_acq_valid_i && !acq_mshr_hold_q;
  assign acq_valid_o = io_win || mshr_acq_valid;
  assign acq_o = io_win ? io_acq_i : mshr_acq;
  assign mshr_acq_ready = acq_ready_i && !io_win;
  assign io_acq_ready_o = acq_ready_i && io_win;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_mshr_hold_q <= 1'b0;
    end else begin
      acq_mshr_hold_q <= mshr_acq_valid && !io_win && !acq_ready_i;
    end
  end

  assign mshr_gnt_valid = gnt_valid_i && gnt_i.source != SOURCE_UNCACHED;
  assign io_gnt_valid_o = gnt_valid_i && gnt_ready_o && gnt_i.source == SOURCE_UNCACHED;
  assign io_gnt_op_o = gnt_i.op;
  assign io_gnt_data_o = gnt_i.data[XLEN-1:0];
  assign io_gnt_denied_o = gnt_i.denied;

  // WRITE-BACK BUFFER
  assign lookup_line = {probe_line, cand_line_q};

  lcr_dc_wbb #(
      .LOOKUPS(LOOKUPS),
      .EARLY  (VICTIM_PORTS)
  ) u_wbb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_up_i         (link_up),
      .evict_slot_ok_o   (evict_slot_ok),
      .evict_buf_ok_o    (evict_buf_ok),
      .evict_valid_i     (evict_valid),
      .evict_line_i      (evict_line),
      .evict_had_i       (evict_had),
      .evict_way_i       (evict_way),
      .evict_mshr_i      (evict_mshr),
      .evict_next_i      (evict_next),
      .victim_read_done_o(victim_read_done),
      .victim_read_mshr_o(victim_read_mshr),
      .lookup_line_i     (lookup_line),
      .next_line_i       (cand_line_d),
      .lookup_hit_o      (release_hit),
      .probe_read_valid_i(probe_read_valid),
      .probe_read_lost_i (probe_read_lost),
      .probe_read_set_i  (probe_read_set),
      .probe_read_way_i  (probe_read_way),
      .probe_line_i      (probe_line),
      .probe_read_done_o (probe_read_done),
      .probe_data_o      (probe_data),
      .probe_ecc_o       (probe_ecc),
      .probe_corrupt_o   (probe_corrupt),
      .busy_valid_o      (busy_valid),
      .busy_set_o        (busy_set),
      .busy_way_o        (busy_way),
      .line_rd_valid_o   (line_rd_valid),
      .line_rd_set_o     (line_rd_set),
      .line_rd_way_o     (line_rd_way),
      .line_rd_half_o    (line_rd_half),
      .line_rd_gnt_i     (line_rd_gnt),
      .line_rd_data_i    (line_rd_data),
      .err_event_o       (err_event_o[1]),
      .rel_valid_o       (rel_valid_o),
      .rel_ready_i       (rel_ready_i),
      .rel_o             (rel_o),
      .rack_valid_i      (rack_valid_i),
      .rack_ready_o      (rack_ready_o),
      .rack_i            (rack_i),
      .mark_valid_o      (wbb_mark_valid),
      .mark_line_o       (wbb_mark_line),
      .mark_ready_i      (!probe_mark_valid),
      .slot_free_o       (slot_free)
  );

  // PROBES AND LINK RESET
  assign probe_set_lost = lost_set_q[probe_line[SET_W-1:0]];
  assign probe_set_loss = loss_set_q[probe_line[SET_W-1:0]];

  always_comb begin
    probe_pinned = 1'b0;
    for (int slot = 0; slot < DRAIN_SLOTS; slot++) begin
      if (pin_valid[slot] && pin_line[slot] == probe_line) begin
        probe_pinned = 1'b1;
      end
    end
    for (int pin = 0; pin < 2; pin++) begin
      if (amo_pin_valid[pin] && amo_pin_line[pin] == probe_line) begin
        probe_pinned = 1'b1;
      end
    end
    probe_check_busy = 1'b0;
    for (int stage = 0; stage < 2; stage++) begin
      if (check_busy[stage] && check_busy_line[stage] == probe_line) begin
        probe_check_busy = 1'b1;
      end
    end
  end

  lcr_dc_link u_link (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_reset_req_o(link_reset_req_o),
      .link_reset_ack_i(link_reset_ack_i),
      .link_up_o       (link_up),
      .prb_valid_i     (prb_valid_i),
      .prb_ready_o     (prb_ready_o),
      .prb_i           (prb_i),
      .release_hit_i   (release_hit[PROBE_LOOKUP] || probe_tag_bad),
      .release_wait_i  (release_hit[PROBE_LOOKUP]),
      .lost_set_i      (probe_set_lost),
      .loss_set_i      (probe_set_loss),
      .pinned_i        (probe_pinned),
      .held_i          (probe_held),
      .check_busy_i    (probe_check_busy),
      .probe_wait_o    (probe_wait),
      .probe_line_o    (probe_line),
      .drain_urgent_o  (drain_urgent),
      .ctrl_valid_o    (probe_ctrl_valid),
      .ctrl_ready_i    (probe_ctrl_ready),
      .ctrl_op_o       (probe_ctrl_op),
      .ctrl_cancel_o   (probe_cancel),
      .ctrl_done_i     (probe_ctrl_done),
      .ctrl_had_i      (probe_had),
      .ctrl_set_i      (probe_set),
      .ctrl_way_i      (probe_way),
      .ctrl_tag_bad_i  (probe_tag_bad),
      .repair_valid_o  (probe_repair_valid),
      .repair_ready_i  (probe_repair_ready),
      .repair_set_o    (probe_repair_set),
      .read_valid_o    (probe_read_valid),
      .read_lost_o     (probe_read_lost),
      .read_set_o      (probe_read_set),
      .read_way_o      (probe_read_way),
      .read_done_i     (probe_read_done),
      .read_data_i     (probe_data),
      .read_ecc_i      (probe_ecc),
      .read_corrupt_i  (probe_corrupt),
      .pack_valid_o    (pack_valid_o),
      .pack_ready_i    (pack_ready_i),
      .pack_o          (pack_o),
      .mark_valid_o    (probe_mark_valid),
      .mark_line_o     (probe_mark_line),
      .probe_done_o    (probe_done)
  );

  // LOAD-LOAD MARKS
  // Probe marks go first. Eviction marks wait in the write-back buffer, whose releases leave
  // only after their mark. The two lines leave on ports of their own, because the probe's mark
  // valid comes late from the C2 state read and must not select the line in front of the load
  // queue's compares.
  assign line_mark_valid_o = {wbb_mark_valid && !probe_mark_valid, probe_mark_valid};
  assign line_mark_o = {wbb_mark_line, probe_mark_line};

  // EVENTS
  // Anything that can let a refused miss succeed wakes every load waiting for a free MSHR and
  // retries the parked drain entries, one cycle later.
  // A tag write without a fill is a repair, after which a drain check that met a bad tag may hit.
  assign resource_event = mshr_free || miss_retry || fill_done || slot_free || probe_done || hold_end ||
      (tag_wr_valid && !fill_done) ||
      (drain_rsp_o.valid && drain_rsp_o.status == DRAIN_DONE) || (link_up && !link_up_q);

  // No miss is taken while a probe waits on a held line, so the loads refused for an MSHR sleep
  // through that wait and are woken when it ends. Woken at every drain done, they would fill the
  // replay loop ahead of the held line's waiting loads.
  assign miss_closed = probe_wait && probe_held;
  assign load_event = (resource_event && !miss_closed) || (miss_closed_q && !miss_closed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q     <= 1'b0;
      miss_closed_q <= 1'b0;
      event_q       <= 1'b0;
      retry_q       <= 1'b0;
    end else begin
      link_up_q     <= link_up;
      miss_closed_q <= miss_closed;
      event_q       <= load_event;
      retry_q       <= resource_event || drain_recheck;
    end
  end

  assign mshr_freed_o = event_q;
  assign retry_o = retry_q;

  // ASSERTIONS
  `LCR_ASSERT(a_amo_event_alone, !(amo_event.valid && drain_event.valid))
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_checks
    `LCR_ASSERT_KNOWN(a_rsp_known, {
                      ld_rsp_o[pipe].hit,
                      ld_rsp_o[pipe].granted,
                      ld_tag_busy_o[pipe],
                      ld_rsp_o[pipe].mshr_wait,
                      ld_rsp_o[pipe].mshr_full
                      })
    `LCR_ASSERT(a_busy_no_hit,
                ld_tag_busy_o[pipe] |-> !ld_rsp_o[pipe].hit && !ld_rsp_o[pipe].granted)
    `LCR_ASSERT(a_hit_state, ld_rsp_o[pipe].hit |-> ld_rsp_o[pipe].state != MESI_I)
    `LCR_ASSERT(a_miss_outcome,
                ld_alloc[pipe] |-> $onehot({ld_wait[pipe], ld_full[pipe], ld_slot_busy[pipe]}))
    `LCR_ASSERT(a_outcome_for_miss, !ld_alloc[pipe] |-> !ld_wait[pipe] && !ld_slot_busy[pipe])
    `LCR_ASSERT(a_no_miss_in_link_reset, !link_up && ld_alloc[pipe] |-> ld_full[pipe])
    `LCR_COVER(c_hit_granted, ld_rsp_o[pipe].granted)
    // The hold's way is where the tag copies find the held line, whenever they can tell.
    `LCR_ASSERT(
        a_held_way_matches_copy,
        held_pass[pipe] && copy_hit[pipe] && !copy_busy[pipe] |-> copy_way[pipe] == hold_way_q)
    `LCR_COVER(c_held_pass_tags_busy, held_pass[pipe] && copy_busy[pipe] && granted[pipe])
    `LCR_ASSERT(a_held_way_valid, held_line[pipe] |-> copy_way_valid[pipe][hold_way_q])
    `LCR_COVER(c_hit_not_granted, ld_rsp_o[pipe].hit && !ld_rsp_o[pipe].granted)
    `LCR_COVER(c_miss_in_link_reset, !link_up && ld_miss[pipe])
`ifndef LCR_SYNTHESIS
    logic [TAG_W-1:0] l2_victim_tag_q;

    always_ff @(posedge clk_i) begin
      l2_victim_tag_q <= ld_row_tag[pipe][victim_way[pipe]];
    end
`endif
    `LCR_ASSERT(a_victim_tag_of_l2_row,
                cand_valid_q[pipe] && cand_victim_state_q[pipe] != MESI_I |->
                cand_victim_tag[pipe] == l2_victim_tag_q)
  end
  `LCR_ASSERT(
      a_no_state_write_on_evicted_way,
      state_wr_valid[0] |-> !(evict_valid[0] && state_wr_set[0] == state_wr_set[1] && state_wr_way[0] == state_wr_way[1]))
  `LCR_ASSERT(a_mark_before_pack, pack_valid_o |-> !probe_mark_valid)
  `LCR_ASSERT(a_evict_way_free_0, evict_valid[0] |-> !evict_block[0][evict_way[0]])
  `LCR_ASSERT(a_evict_way_free_1, evict_valid[1] |-> !evict_block[1][evict_way[1]])
  `LCR_ASSERT(a_uncached_source, io_acq_valid_i |-> io_acq_i.source == SOURCE_UNCACHED)
  `LCR_ASSERT(
      a_uncached_response,
      link_up && gnt_valid_i && gnt_i.source == SOURCE_UNCACHED |-> gnt_i.op inside {GNT_DATA, GNT_PUTACK})
  `LCR_COVER(c_acquires_meet, io_acq_valid_i && mshr_acq_valid)
  `LCR_COVER(c_drain_pins_victim_set, victim_block[0] != reserved[0] && pin_valid != '0)
  `LCR_COVER(c_load_beside_drain, (ld_rsp_o[0].granted || ld_rsp_o[1].granted) && drain_wr_gnt)
  `LCR_COVER(c_drain_blocked_by_probe, check_valid && check_blocked)
  `LCR_COVER(c_drain_recheck, drain_recheck)
  `LCR_COVER(c_marks_meet, probe_mark_valid && wbb_mark_valid)

endmodule
