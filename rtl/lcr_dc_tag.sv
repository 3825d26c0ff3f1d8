// Tag copies, line state and pseudo-LRU of the data cache.
module lcr_dc_tag
  import lcr_pkg::*;
#(
    parameter int unsigned VICTIM_PORTS = 3,
    parameter int unsigned STATE_PORTS  = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // LOAD PIPES
    input lcr_dc_tag_req_t [LD_PIPES-1:0] ld_tag_req_i,  // L0
    input lcr_dc_ld_req_t [LD_PIPES-1:0] ld_req_i,  // L2
    output logic [LD_PIPES-1:0] ld_busy_o,
    output logic [LD_PIPES-1:0] ld_hit_o,
    output logic [LD_PIPES-1:0][WAY_W-1:0] ld_way_o,
    output lcr_mesi_e [LD_PIPES-1:0] ld_state_o,
    output logic [LD_PIPES-1:0][WAYS-1:0] ld_way_valid_o,  // ways of the L2 set not in I
    output logic [LD_PIPES-1:0] ld_tag_ce_o,
    output logic [LD_PIPES-1:0] ld_tag_ue_o,
    output logic [LD_PIPES-1:0][WAYS-1:0][TAG_W-1:0] ld_row_tag_o,  // L2 row without check bits
    output logic [LD_PIPES-1:0][SET_W-1:0] l3_set_o,
    output logic [LD_PIPES-1:0][WAY_W-1:0] l3_way_o,

    // CONTROL PIPE
    input logic ctrl_rd_valid_i,
    input logic repair_rd_i,  // every copy reads copy_rd_set_i
    input logic [SET_W-1:0] copy_rd_set_i,  // ctrl_rd_set_i of a repair, without the probe
    output logic [LD_PIPES-1:0] ld_copy_valid_o,  // C1, ld_copy_row_o holds the control op's set
    output logic [LD_PIPES-1:0][TAG_ROW_W-1:0] ld_copy_row_o,  // RAM outputs
    input logic [SET_W-1:0] ctrl_rd_set_i,
    output logic [TAG_ROW_W-1:0] ctrl_row_o,
    input logic [SET_W-1:0] ctrl_state_set_i,  // C1, the set whose state ctrl_state_o gives in C2
    output lcr_mesi_e [WAYS-1:0] ctrl_c1_state_o,  // C1, that state with this cycle's writes
    output lcr_mesi_e [WAYS-1:0] ctrl_state_o,
    input logic tag_wr_valid_i,
    input logic [SET_W-1:0] tag_wr_set_i,
    input logic [TAG_ROW_W-1:0] tag_wr_row_i,
    input logic [STATE_PORTS-1:0] state_wr_valid_i,
    input logic [STATE_PORTS-1:0][SET_W-1:0] state_wr_set_i,
    input logic [STATE_PORTS-1:0][WAY_W-1:0] state_wr_way_i,
    input lcr_mesi_e [STATE_PORTS-1:0] state_wr_state_i,
    input logic lru_touch_valid_i,
    input logic [SET_W-1:0] lru_touch_set_i,
    input logic [WAY_W-1:0] lru_touch_way_i,

    // VICTIM CHOICE
    input  logic      [VICTIM_PORTS-1:0][SET_W-1:0] victim_set_i,
    input  logic      [VICTIM_PORTS-1:0][ WAYS-1:0] victim_block_i,
    output logic      [VICTIM_PORTS-1:0]            victim_valid_o,
    output logic      [VICTIM_PORTS-1:0][WAY_W-1:0] victim_way_o,
    output lcr_mesi_e [VICTIM_PORTS-1:0]            victim_state_o
);

  `include "lcr_assert.svh"

  localparam int unsigned COPIES = LD_PIPES + 1;
  localparam int unsigned CTRL_COPY = LD_PIPES;
  localparam int unsigned LRU_W = WAYS - 1;

  typedef logic [LRU_W-1:0] lru_t;

  // Point every node on the way's path away from it.
  function automatic lru_t lru_touch(lru_t lru, logic [WAY_W-1:0] way);
    lru_t next;
    next = lru;
    next[0] = !way[2];
    next[1+way[2]] = !way[1];
    next[3+way[2:1]] = !way[0];
    return next;
  endfunction

  logic [COPIES-1:0] ram_req;
  logic [COPIES-1:0][SET_W-1:0] ram_addr;
  logic [COPIES-1:0][TAG_ROW_W-1:0] ram_rdata;

  lcr_mesi_e [WAYS-1:0] state_q[SETS];
  lru_t lru_q[SETS];

  logic [LD_PIPES-1:0] l1_read_q;
  logic [LD_PIPES-1:0] copy_take;  // the control op reads this load copy
  logic [LD_PIPES-1:0] copy_valid_q;
  logic [LD_PIPES-1:0] copy_block;
  logic [LD_PIPES-1:0] l1_blocked_q;
  logic [LD_PIPES-1:0][SET_W-1:0] l1_set_q;
  logic [LD_PIPES-1:0][TAG_ROW_W-1:0] l2_row_q;
  logic [LD_PIPES-1:0][SET_W-1:0] l2_set_q;
  logic [LD_PIPES-1:0] l2_busy_q;
  logic [LD_PIPES-1:0] l2_read_q;

  logic [LD_PIPES-1:0] l3_hit_q;
  logic [LD_PIPES-1:0][SET_W-1:0] l3_set_q;
  logic [LD_PIPES-1:0][WAY_W-1:0] l3_way_q;

  // TAG RAMS
  // A tag write goes to all three copies at once, so no load reads tags in that cycle.
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_load_port
    // A load of the same set shares the read, and a repair blocks any other load in L0.
    assign copy_take[pipe] = repair_rd_i;
    assign copy_block[pipe] = repair_rd_i && ld_tag_req_i[pipe].set != copy_rd_set_i;
    assign ram_req[pipe] = tag_wr_valid_i || copy_take[pipe] || ld_tag_req_i[pipe].valid;
    assign ram_addr[pipe] = tag_wr_valid_i ? tag_wr_set_i :
        copy_take[pipe] ? copy_rd_set_i : ld_tag_req_i[pipe].set;
    assign ld_copy_row_o[pipe] = ram_rdata[pipe];
    assign ld_copy_valid_o[pipe] = copy_valid_q[pipe];
  end

  assign ram_req[CTRL_COPY]  = tag_wr_valid_i || ctrl_rd_valid_i;
  assign ram_addr[CTRL_COPY] = tag_wr_valid_i ? tag_wr_set_i : ctrl_rd_set_i;
  assign ctrl_row_o          = ram_rdata[CTRL_COPY];

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    lcr_sram_1p #(
        .DEPTH(SETS),
        .WIDTH(TAG_ROW_W)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[copy]),
        .we_i   (tag_wr_valid_i),
        .addr_i (ram_addr[copy]),
        .wdata_i(tag_wr_row_i),
        .rdata_o(ram_rdata[copy])
    );
  end

  // LOAD PIPELINE
  // A load in L1 during a tag write to its set holds the old row but will see the new state in L2,
  // so it is reported busy as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_read_q    <= '0;
      copy_valid_q <= '0;
      l1_blocked_q <= '0;
      l1_set_q     <= '0;
      l2_set_q     <= '0;
      l2_busy_q    <= '0;
      l2_read_q    <= '0;
    end else begin
      for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
        l1_read_q[pipe] <= ld_tag_req_i[pipe].valid && !tag_wr_valid_i && !copy_block[pipe];
        copy_valid_q[pipe] <= copy_take[pipe];
        l1_blocked_q[pipe] <= ld_tag_req_i[pipe].valid && (tag_wr_valid_i || copy_block[pipe]);
        l1_set_q[pipe] <= ld_tag_req_i[pipe].set;
        l2_set_q[pipe] <= l1_set_q[pipe];
        l2_read_q[pipe] <= l1_read_q[pipe];
        l2_busy_q[pipe]    <= l1_blocked_q[pipe] ||
            (l1_read_q[pipe] && tag_wr_valid_i && tag_wr_set_i == l1_set_q[pipe]);
      end
    end
  end

  // Row flops left unreset, l2_read_q guards them
  always_ff @(posedge clk_i) begin
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      if (l1_read_q[pipe]) begin
        l2_row_q[pipe] <= ram_rdata[pipe];
      end
    end
  end

  // L2 COMPARE
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_compare
    logic [WAYS-1:0] way_valid;
    logic [WAYS-1:0] match;
    logic [WAYS-1:0] single_error;
    logic [WAYS-1:0] double_error;
    logic [WAY_W-1:0] way;
    logic live;

    for (genvar way_index = 0; way_index < WAYS; way_index++) begin : g_way
      logic [TAG_CW_W-1:0] codeword;

      /* verilator lint_off UNUSEDSIGNAL */
      // Loads compare raw tags and use only the decoder's error flags.
      logic [TAG_ECC_W-1:0] syndrome;
      logic [TAG_W-1:0] corrected_tag;
      logic [TAG_ECC_W-1:0] corrected_check;
      /* verilator lint_on UNUSEDSIGNAL */

      assign codeword = l2_row_q[pipe][way_index*TAG_CW_W+:TAG_CW_W];
      assign ld_row_tag_o[pipe][way_index] = codeword[TAG_W-1:0];
      assign way_valid[way_index] = state_q[l2_set_q[pipe]][way_index] != MESI_I;
      assign match[way_index] = way_valid[way_index] &&
          codeword[TAG_W-1:0] == ld_req_i[pipe].paddr[PA_W-1:PA_W-TAG_W];

      lcr_ecc_dec #(
          .DATA_W(TAG_W)
      ) u_dec (
          .data_i        (codeword[TAG_W-1:0]),
          .check_i       (codeword[TAG_CW_W-1:TAG_W]),
          .syndrome_o    (syndrome),
          .data_o        (corrected_tag),
          .check_o       (corrected_check),
          .single_error_o(single_error[way_index]),
          .double_error_o(double_error[way_index])
      );
    end

    always_comb begin
      way = '0;
      for (int way_index = 0; way_index < WAYS; way_index++) begin
        if (match[way_index]) begin
          way |= WAY_W'(way_index);
        end
      end
    end

    assign live = ld_req_i[pipe].valid && !l2_busy_q[pipe];
    assign ld_busy_o[pipe] = ld_req_i[pipe].valid && l2_busy_q[pipe];
    assign ld_way_o[pipe] = way;
    assign ld_tag_ce_o[pipe] = live && |(way_valid & single_error);
    assign ld_tag_ue_o[pipe] = live && |(way_valid & double_error);
    assign ld_hit_o[pipe] = live && |match && !ld_tag_ce_o[pipe] && !ld_tag_ue_o[pipe];
    assign ld_state_o[pipe] = ld_hit_o[pipe] ? state_q[l2_set_q[pipe]][way] : MESI_I;
    assign ld_way_valid_o[pipe] = way_valid;

    `LCR_ASSERT_ONEHOT0(a_match_onehot,
                        live && !ld_tag_ce_o[pipe] && !ld_tag_ue_o[pipe] ? match : '0)
  end

  // STATE AND LRU
  // The control pipe's state read is taken in C1 and registered, with the state writes of that cycle to its
  // set merged in, so that C2 starts from flops rather than from a 64-set read behind the C2 set.
  lcr_mesi_e [WAYS-1:0] ctrl_state_q;
  lcr_mesi_e [WAYS-1:0] ctrl_state_d;

  always_comb begin
    ctrl_state_d = state_q[ctrl_state_set_i];
    for (int port = 0; port < STATE_PORTS; port++) begin
      if (state_wr_valid_i[port] && state_wr_set_i[port] == ctrl_state_set_i) begin
        ctrl_state_d[state_wr_way_i[port]] = state_wr_state_i[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_state_q <= {WAYS{MESI_I}};
    end else begin
      ctrl_state_q <= ctrl_state_d;
    end
  end

  assign ctrl_state_o = ctrl_state_q;
  assign ctrl_c1_state_o = ctrl_state_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_hit_q <= '0;
      l3_set_q <= '0;
      l3_way_q <= '0;
    end else begin
      l3_hit_q <= ld_hit_o;
      l3_set_q <= l2_set_q;
      l3_way_q <= ld_way_o;
    end
  end

  assign l3_set_o = l3_set_q;
  assign l3_way_o = l3_way_q;

  // LRU is updated in L3 from registered hits to keep it off the compare path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < SETS; set++) begin
        state_q[set] <= {WAYS{MESI_I}};
        lru_q[set]   <= '0;
      end
    end else begin
      for (int port = 0; port < STATE_PORTS; port++) begin
        if (state_wr_valid_i[port]) begin
          state_q[state_wr_set_i[port]][state_wr_way_i[port]] <= state_wr_state_i[port];
        end
      end
      for (int set = 0; set < SETS; set++) begin
        lru_t lru;
        lru = lru_q[set];
        for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
          if (l3_hit_q[pipe] && l3_set_q[pipe] == SET_W'(set)) begin
            lru = lru_touch(lru, l3_way_q[pipe]);
          end
        end
        if (lru_touch_valid_i && lru_touch_set_i == SET_W'(set)) begin
          lru = lru_touch(lru, lru_touch_way_i);
        end
        lru_q[set] <= lru;
      end
    end
  end

  // VICTIM CHOICE
  // An allowed invalid way is taken first, otherwise the tree is walked and steered away from
  // a half or quarter that holds no allowed way.
  for (genvar port = 0; port < VICTIM_PORTS; port++) begin : g_victim
    always_comb begin
      logic [WAYS-1:0] allowed;
      logic [WAYS-1:0] allowed_invalid;
      lru_t lru;
      logic half;
      logic quarter;
      logic leaf;

      allowed = ~victim_block_i[port];
      lru = lru_q[victim_set_i[port]];
      for (int way_index = 0; way_index < WAYS; way_index++) begin
        allowed_invalid[way_index] = allowed[way_index] &&
            state_q[victim_set_i[port]][way_index] == MESI_I;
      end

      half = lru[0];
      if (allowed[{half, 2'b00}+:4] == '0) begin
        half = !half;
      end
      quarter = lru[1+half];
      if (allowed[{half, quarter, 1'b0}+:2] == '0) begin
        quarter = !quarter;
      end
      leaf = lru[3+{half, quarter}];
      if (!allowed[{half, quarter, leaf}]) begin
        leaf = !leaf;
      end

      victim_way_o[port] = {half, quarter, leaf};
      for (int way_index = WAYS - 1; way_index >= 0; way_index--) begin
        if (allowed_invalid[way_index]) begin
          victim_way_o[port] = WAY_W'(way_index);
        end
      end
      victim_valid_o[port] = |allowed;
      victim_state_o[port] = state_q[victim_set_i[port]][victim_way_o[port]];
    end

    `LCR_ASSERT(a_victim_allowed,
                victim_valid_o[port] && !$isunknown(
                    victim_set_i[port]
                ) |-> !victim_block_i[port][victim_way_o[port]])
  end

  // ASSERTIONS
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_checks
    `LCR_ASSERT(a_l2_after_l0, ld_req_i[pipe].valid |-> l2_read_q[pipe] || l2_busy_q[pipe])
    `LCR_ASSERT(a_l2_set,
                ld_req_i[pipe].valid |-> ld_req_i[pipe].paddr[LINE_OFF_W+:SET_W] == l2_set_q[pipe])
    `LCR_ASSERT_KNOWN(a_hit_known, ld_hit_o[pipe])
    `LCR_COVER(c_busy, ld_busy_o[pipe])
    `LCR_COVER(c_hit, ld_hit_o[pipe])
    `LCR_COVER(c_tag_error, ld_tag_ce_o[pipe] || ld_tag_ue_o[pipe])
  end
  `LCR_ASSERT(a_ctrl_read_no_write, !(ctrl_rd_valid_i && tag_wr_valid_i))
`ifndef LCR_SYNTHESIS
  logic [SET_W-1:0] ctrl_state_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_state_set_q <= '0;
    end else begin
      ctrl_state_set_q <= ctrl_state_set_i;
    end
  end

  `LCR_ASSERT(a_ctrl_state_registered, ctrl_state_o == state_q[ctrl_state_set_q])
`endif
  `LCR_ASSERT(a_copy_read_set, repair_rd_i |-> ctrl_rd_valid_i && copy_rd_set_i == ctrl_rd_set_i)
  for (genvar a = 0; a < STATE_PORTS; a++) begin : g_state_checks
    for (genvar b = a + 1; b < STATE_PORTS; b++) begin : g_pair
      `LCR_ASSERT(a_state_writes_differ,
                  state_wr_valid_i[a] && state_wr_valid_i[b] |->
                  {state_wr_set_i[a], state_wr_way_i[a]} != {state_wr_set_i[b], state_wr_way_i[b]})
    end
  end
  `LCR_COVER(c_same_set_hits, l3_hit_q == '1 && l3_set_q[0] == l3_set_q[1])

endmodule
