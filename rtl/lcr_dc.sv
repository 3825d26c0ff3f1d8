// L1 data cache with the load hit path, the control pipe and the store drain lane.
module lcr_dc
  import lcr_pkg::*;
#(
    parameter int unsigned DRAIN_SLOTS = 8
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macros sample the reset in their disable clause, which is not a flop.
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // LOAD PIPES
    input  lcr_dc_tag_req_t [LD_PIPES-1:0] ld_tag_req_i,   // L0
    input  lcr_dc_ld_req_t  [LD_PIPES-1:0] ld_req_i,       // L2
    output lcr_dc_ld_rsp_t  [LD_PIPES-1:0] ld_rsp_o,       // L2
    output logic            [LD_PIPES-1:0] ld_tag_busy_o,  // L2, replay with RP_TAG
    output lcr_dc_ld_data_t [LD_PIPES-1:0] ld_data_o,      // L3

    // STORE DRAIN
    input  logic           drain_req_valid_i,
    output logic           drain_req_ready_o,
    input  lcr_drain_req_t drain_req_i,
    output lcr_drain_rsp_t drain_rsp_o,
    output logic           drain_busy_o,

    // PROBES AND MISSES
    input logic probe_wait_i,  // a probe waits on a pinned line
    output logic [DRAIN_SLOTS-1:0] pin_valid_o,
    output logic [DRAIN_SLOTS-1:0][LINE_ADDR_W-1:0] pin_line_o,
    input logic [SET_W-1:0] victim_set_i,
    input logic [WAYS-1:0] victim_reserved_i,
    output logic victim_valid_o,
    output logic [WAY_W-1:0] victim_way_o
);

  `include "lcr_assert.svh"

  localparam int unsigned SLOT_W = $clog2(DRAIN_SLOTS);
  localparam int unsigned WORD_W = $clog2(WORDS_PER_LINE);

  // Tag side
  logic [LD_PIPES-1:0] tag_hit;
  logic [LD_PIPES-1:0][WAY_W-1:0] tag_way;
  lcr_mesi_e [LD_PIPES-1:0] tag_state;
  logic [LD_PIPES-1:0] tag_ce;
  logic [LD_PIPES-1:0] tag_ue;
  logic [LD_PIPES-1:0] data_valid;
  logic [LD_PIPES-1:0] granted;
  pa_t [LD_PIPES-1:0] ld_paddr;
  lcr_size_e [LD_PIPES-1:0] ld_size;
  logic [WAYS-1:0] victim_block;

  // Control pipe
  logic ctrl_rd_valid;
  logic [SET_W-1:0] ctrl_rd_set;
  logic [TAG_ROW_W-1:0] ctrl_row;
  logic [SET_W-1:0] ctrl_state_set;
  lcr_mesi_e [WAYS-1:0] ctrl_state;
  logic tag_wr_valid;
  logic [SET_W-1:0] tag_wr_set;
  logic [TAG_ROW_W-1:0] tag_wr_row;
  logic state_wr_valid;
  logic [SET_W-1:0] state_wr_set;
  logic [WAY_W-1:0] state_wr_way;
  lcr_mesi_e state_wr_state;

  // Drain
  logic check_valid;
  logic check_ready;
  logic [SLOT_W-1:0] check_slot;
  logic [LINE_ADDR_W-1:0] check_line;
  logic result_valid;
  logic [SLOT_W-1:0] result_slot;
  logic result_hit;
  logic [WAY_W-1:0] result_way;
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

  // TAGS
  lcr_dc_tag u_tag (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ld_tag_req_i    (ld_tag_req_i),
      .ld_req_i        (ld_req_i),
      .ld_busy_o       (ld_tag_busy_o),
      .ld_hit_o        (tag_hit),
      .ld_way_o        (tag_way),
      .ld_state_o      (tag_state),
      .ld_tag_ce_o     (tag_ce),
      .ld_tag_ue_o     (tag_ue),
      .ctrl_rd_valid_i (ctrl_rd_valid),
      .ctrl_rd_set_i   (ctrl_rd_set),
      .ctrl_row_o      (ctrl_row),
      .ctrl_state_set_i(ctrl_state_set),
      .ctrl_state_o    (ctrl_state),
      .tag_wr_valid_i  (tag_wr_valid),
      .tag_wr_set_i    (tag_wr_set),
      .tag_wr_row_i    (tag_wr_row),
      .state_wr_valid_i(state_wr_valid),
      .state_wr_set_i  (state_wr_set),
      .state_wr_way_i  (state_wr_way),
      .state_wr_state_i(state_wr_state),
      .victim_set_i    (victim_set_i),
      .victim_block_i  (victim_block),
      .victim_valid_o  (victim_valid_o),
      .victim_way_o    (victim_way_o)
  );

  // A pinned way of the victim set is never chosen.
  always_comb begin
    victim_block = victim_reserved_i;
    for (int slot = 0; slot < DRAIN_SLOTS; slot++) begin
      if (pin_valid_o[slot] && pin_line_o[slot][SET_W-1:0] == victim_set_i) begin
        victim_block[pin_way[slot]] = 1'b1;
      end
    end
  end

  // DATA
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_pipe
    assign data_valid[pipe] = ld_req_i[pipe].valid && !ld_tag_busy_o[pipe];
    assign ld_paddr[pipe] = ld_req_i[pipe].paddr;
    assign ld_size[pipe] = ld_req_i[pipe].size;
  end

  lcr_dc_data u_data (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ld_valid_i      (data_valid),
      .ld_paddr_i      (ld_paddr),
      .ld_size_i       (ld_size),
      .ld_way_i        (tag_way),
      .ld_granted_o    (granted),
      .ld_data_o       (ld_data_o),
      .drain_urgent_i  (probe_wait_i),
      .drain_rd_valid_i(drain_rd_valid),
      .drain_rd_set_i  (drain_rd_set),
      .drain_rd_way_i  (drain_rd_way),
      .drain_rd_word_i (drain_rd_word),
      .drain_rd_gnt_o  (drain_rd_gnt),
      .drain_rd_data_o (drain_rd_data),
      .drain_wr_valid_i(drain_wr_valid),
      .drain_wr_set_i  (drain_wr_set),
      .drain_wr_way_i  (drain_wr_way),
      .drain_wr_word_i (drain_wr_word),
      .drain_wr_data_i (drain_wr_data),
      .drain_wr_gnt_o  (drain_wr_gnt)
  );

  // LOAD RESPONSE
  // Without the miss path a miss reports mshr_full, and no fill will ever wake it.
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_rsp
    always_comb begin
      ld_rsp_o[pipe] = '0;
      ld_rsp_o[pipe].hit = tag_hit[pipe];
      ld_rsp_o[pipe].way = tag_way[pipe];
      ld_rsp_o[pipe].state = tag_state[pipe];
      ld_rsp_o[pipe].tag_ce = tag_ce[pipe];
      ld_rsp_o[pipe].tag_ue = tag_ue[pipe];
      ld_rsp_o[pipe].granted = tag_hit[pipe] && granted[pipe];
      ld_rsp_o[pipe].mshr_full = data_valid[pipe] && !tag_hit[pipe] && !tag_ce[pipe] && !tag_ue[pipe];
    end
  end

  // CONTROL PIPE
  lcr_dc_ctrl #(
      .SLOT_W(SLOT_W)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .check_valid_i   (check_valid),
      .check_ready_o   (check_ready),
      .check_slot_i    (check_slot),
      .check_line_i    (check_line),
      .result_valid_o  (result_valid),
      .result_slot_o   (result_slot),
      .result_hit_o    (result_hit),
      .result_way_o    (result_way),
      .tag_rd_valid_o  (ctrl_rd_valid),
      .tag_rd_set_o    (ctrl_rd_set),
      .tag_row_i       (ctrl_row),
      .state_set_o     (ctrl_state_set),
      .state_i         (ctrl_state),
      .state_wr_valid_o(state_wr_valid),
      .state_wr_set_o  (state_wr_set),
      .state_wr_way_o  (state_wr_way),
      .state_wr_state_o(state_wr_state),
      .tag_wr_valid_o  (tag_wr_valid),
      .tag_wr_set_o    (tag_wr_set),
      .tag_wr_row_o    (tag_wr_row)
  );

  // DRAIN LANE
  lcr_dc_drain #(
      .SLOTS(DRAIN_SLOTS)
  ) u_drain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (drain_req_valid_i),
      .req_ready_o   (drain_req_ready_o),
      .req_i         (drain_req_i),
      .rsp_o         (drain_rsp_o),
      .busy_o        (drain_busy_o),
      .pin_valid_o   (pin_valid_o),
      .pin_line_o    (pin_line_o),
      .pin_way_o     (pin_way),
      .check_valid_o (check_valid),
      .check_ready_i (check_ready),
      .check_slot_o  (check_slot),
      .check_line_o  (check_line),
      .result_valid_i(result_valid),
      .result_slot_i (result_slot),
      .result_hit_i  (result_hit),
      .result_way_i  (result_way),
      .rd_valid_o    (drain_rd_valid),
      .rd_set_o      (drain_rd_set),
      .rd_way_o      (drain_rd_way),
      .rd_word_o     (drain_rd_word),
      .rd_gnt_i      (drain_rd_gnt),
      .rd_data_i     (drain_rd_data),
      .wr_valid_o    (drain_wr_valid),
      .wr_set_o      (drain_wr_set),
      .wr_way_o      (drain_wr_way),
      .wr_word_o     (drain_wr_word),
      .wr_data_o     (drain_wr_data),
      .wr_gnt_i      (drain_wr_gnt)
  );

  // ASSERTIONS
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_checks
    `LCR_ASSERT_KNOWN(a_rsp_known, {ld_rsp_o[pipe].hit, ld_rsp_o[pipe].granted, ld_tag_busy_o[pipe]
                      })
    `LCR_ASSERT(a_busy_no_hit,
                ld_tag_busy_o[pipe] |-> !ld_rsp_o[pipe].hit && !ld_rsp_o[pipe].granted)
    `LCR_ASSERT(a_hit_state, ld_rsp_o[pipe].hit |-> ld_rsp_o[pipe].state != MESI_I)
    `LCR_COVER(c_hit_granted, ld_rsp_o[pipe].granted)
    `LCR_COVER(c_hit_not_granted, ld_rsp_o[pipe].hit && !ld_rsp_o[pipe].granted)
  end
  `LCR_COVER(c_drain_pins_victim_set, victim_block != victim_reserved_i)
  `LCR_COVER(c_load_beside_drain, (ld_rsp_o[0].granted || ld_rsp_o[1].granted) && drain_wr_gnt)

endmodule
