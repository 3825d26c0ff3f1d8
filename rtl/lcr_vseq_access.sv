// Access side of the vector sequencer: pipe slots, both lanes, their outcome register and ordering taps.
module lcr_vseq_access
  import lcr_pkg::*;
  import lcr_vseq_pkg::*;
#(
    parameter lcr_pma_region_t [PMA_NUM-1:0] PMA_REGIONS = PMA_REGIONS_DEFAULT
) (
    input logic clk_i,
    // The assertions read the reset in disable iff, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // ENGINE ACCESSES
    input  logic      [LD_PIPES-1:0] acc_valid_i,   // element pair, older first
    input  logic                     acc_alone_i,   // entry 1 is a copy of entry 0
    input  lcr_vacc_t [LD_PIPES-1:0] acc_i,
    output logic      [LD_PIPES-1:0] acc_take_o,
    input  epoch_t                   epoch_i,
    input  logic                     gen_rewind_i,
    input  logic      [LD_PIPES-1:0] grp_take_i,
    input  lcr_vacc_t [LD_PIPES-1:0] grp_acc_i,
    input  epoch_t                   grp_epoch_i,
    input  logic                     grp_rewind_i,
    input  logic      [LD_PIPES-1:0] gst_take_i,
    input  lcr_vacc_t                gst_acc_i,
    input  epoch_t                   gst_epoch_i,
    input  logic                     gst_busy_i,
    input  logic      [ VSLOT_W-1:0] head_i,
    input  lq_idx_t   [  VSLOTS-1:0] slot_lq_idx_i,

    // LOAD PIPE SLOTS
    input  logic [LD_PIPES-1:0] pipe_busy_i,  // a replay pick holds L0
    output logic [LD_PIPES-1:0] pipe_take_o,

    // LANES
    output lcr_dc_tag_req_t [LD_PIPES-1:0] dc_tag_req_o,
    output lcr_tlb_req_t [LD_PIPES-1:0] tlb_req_o,
    input lcr_tlb_rsp_t [LD_PIPES-1:0] tlb_rsp_i,
    input lcr_pmp_cfg_t pmp_cfg_i,
    output lcr_dc_ld_req_t [LD_PIPES-1:0] dc_ld_req_o,
    output logic [LD_PIPES-1:0] dc_deny_o,
    input lcr_dc_ld_rsp_t [LD_PIPES-1:0] dc_ld_rsp_i,
    input lcr_dc_ld_data_t [LD_PIPES-1:0] dc_ld_data_i,
    output lcr_dc_grp_req_t [LD_PIPES-1:0] dc_grp_req_o,
    input lcr_dc_grp_data_t [LD_PIPES-1:0] dc_grp_data_i,
    input logic [LD_PIPES-1:0] dc_mshr_wait_i,
    input logic [LD_PIPES-1:0] dc_mshr_busy_i,
    output lcr_fwd_req_t [LD_PIPES-1:0] fwd_req_o,
    output pa_t [LD_PIPES-1:0] csb_fwd_paddr_o,
    input lcr_fwd_rsp_t [LD_PIPES-1:0] sq_fwd_rsp_i,
    input lcr_fwd_rsp_t [LD_PIPES-1:0] csb_fwd_rsp_i,
    output logic [LD_PIPES-1:0][LINE_BYTES-1:0] fwd_grp_mask_o,
    input logic [LD_PIPES-1:0] sq_grp_overlap_i,
    input logic [LD_PIPES-1:0] csb_grp_overlap_i,
    output lcr_err_event_t [LD_PIPES-1:0] err_event_o,
    output logic [LD_PIPES-1:0] v1_busy_o,
    output logic [LD_PIPES-1:0] v2_busy_o,

    // OUTCOMES, registered after V3
    output logic [LD_PIPES-1:0] out_valid_o,
    output lcr_vacc_t [LD_PIPES-1:0] out_acc_o,
    output lcr_vres_t [LD_PIPES-1:0] out_res_o,
    output logic [LD_PIPES-1:0][3:0][XLEN-1:0] out_grp_data_o,
    output logic [LD_PIPES-1:0] out_grp_o,  // window half of a group load or store
    output logic [LD_PIPES-1:0] out_gst_o,  // window of a group store

    // ORDERING CHECKS
    output logic [LD_PIPES-1:0] ord_l2_valid_o,  // vector load access in V2
    output lq_idx_t [LD_PIPES-1:0] ord_l2_lq_idx_o,
    output logic [LD_PIPES-1:0] ord_l3_read_o,  // it read the cache in V3
    output logic [LD_PIPES-1:0][LINE_ADDR_W-1:0] ord_l3_line_o
);

  `include "lcr_assert.svh"

  logic [LD_PIPES-1:0] acc_take;
  lcr_vacc_t [LD_PIPES-1:0] gen_acc;
  logic [LD_PIPES-1:0] gen_take;
  logic [LD_PIPES-1:0] lane_valid;
  logic [LD_PIPES-1:0] lane_read;
  logic [LD_PIPES-1:0] lane_grp;
  lcr_vacc_t [LD_PIPES-1:0] lane_acc;
  lcr_vres_t [LD_PIPES-1:0] lane_res;
  logic [LD_PIPES-1:0][3:0][XLEN-1:0] lane_grp_data;
  lcr_err_event_t [LD_PIPES-1:0] lane_err_event;

  // PIPE SLOTS
  // The older access of a pair goes down pipe 0 and the younger down pipe 1. A single access takes pipe 0, or
  // pipe 1 when pipe 0 is held, from the copy that the element sequencer keeps in entry 1.
  assign acc_take[0] = acc_valid_i[0] && (!pipe_busy_i[0] || (acc_alone_i && !pipe_busy_i[1]));
  assign acc_take[1] = acc_valid_i[0] && acc_valid_i[1] && pipe_busy_i == '0;
  assign gen_take[0] = acc_valid_i[0] && !pipe_busy_i[0];
  assign gen_take[1] = acc_take[1] || (acc_valid_i[0] && acc_alone_i && pipe_busy_i[0] && !pipe_busy_i[1]);
  assign gen_acc = acc_i;
  assign acc_take_o = acc_take;
  assign pipe_take_o = gen_take | grp_take_i | gst_take_i;

  // OUTCOME REGISTER
  // Outcomes are registered once more before the engines act on them, which keeps the RAM read,
  // the error check and the verdict out of the rewind and row paths.
  logic [LD_PIPES-1:0] out_valid_q;
  lcr_vacc_t [LD_PIPES-1:0] out_acc_q;
  lcr_vres_t [LD_PIPES-1:0] out_res_q;
  logic [LD_PIPES-1:0][3:0][XLEN-1:0] out_grp_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= lane_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      if (lane_valid[pipe]) begin
        out_acc_q[pipe]      <= lane_acc[pipe];
        out_res_q[pipe]      <= lane_res[pipe];
        out_grp_data_q[pipe] <= lane_grp_data[pipe];
      end
    end
  end

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_lane_grp
    assign lane_grp[pipe]  = lane_acc[pipe].grp.valid;
    assign out_grp_o[pipe] = out_acc_q[pipe].grp.valid;
    assign out_gst_o[pipe] = out_acc_q[pipe].grp.valid && out_acc_q[pipe].is_store;

    // An access behind a rewind is dropped, and its pass again raises the error event. So is a
    // window half whose other half does not complete, unless it stops the load on an uncorrectable
    // word itself, because such a window is not read again, and the younger element access of a pair
    // whose older one in lane 0 does not complete.
    logic other_half_fails;
    logic older_fails;

    assign other_half_fails = lane_valid[1-pipe] && lane_grp[1-pipe] &&
        lane_res[1-pipe].outcome != VOUT_DONE;
    assign older_fails = pipe == 1 && lane_valid[0] && !lane_grp[0] && lane_res[0].outcome != VOUT_DONE;

    always_comb begin
      err_event_o[pipe] = lane_err_event[pipe];
      err_event_o[pipe].valid = lane_err_event[pipe].valid && !gen_rewind_i &&
          !(lane_grp[pipe] && (grp_rewind_i || (other_half_fails &&
          !lane_err_event[pipe].uncorrectable))) && !(!lane_grp[pipe] && older_fails);
    end
  end

  assign out_valid_o    = out_valid_q;
  assign out_acc_o      = out_acc_q;
  assign out_res_o      = out_res_q;
  assign out_grp_data_o = out_grp_data_q;

  // LANES
  // A store window never reads the tags, so the tag set is taken from the load engines' accesses alone.
  // Each engine's request register holds zero while empty and only one engine issues at a time, so the two
  // are merged by an OR. The store engine's lane input is chosen by its busy flop, so neither its access nor
  // its take reaches the tag RAM's address pins.
  lcr_vacc_t [LD_PIPES-1:0] load_acc;
  lcr_dc_tag_req_t [LD_PIPES-1:0] lane_tag_req;

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_tag
    assign load_acc[pipe] = grp_acc_i[pipe] | gen_acc[pipe];

    always_comb begin
      dc_tag_req_o[pipe]     = lane_tag_req[pipe];
      dc_tag_req_o[pipe].set = load_acc[pipe].va[LINE_OFF_W+:SET_W];
    end
  end

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_lane
    lcr_vseq_lane #(
        .PMA_REGIONS(PMA_REGIONS)
    ) u_lane (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(pipe_take_o[pipe]),
        .in_i(gst_busy_i ? gst_acc_i : load_acc[pipe]),
        .epoch_i(epoch_i),
        .grp_epoch_i(gst_busy_i ? gst_epoch_i : grp_epoch_i),
        .dc_tag_req_o(lane_tag_req[pipe]),
        .tlb_req_o(tlb_req_o[pipe]),
        .tlb_rsp_i(tlb_rsp_i[pipe]),
        .pmp_cfg_i(pmp_cfg_i),
        .dc_ld_req_o(dc_ld_req_o[pipe]),
        .dc_deny_o(dc_deny_o[pipe]),
        .dc_ld_rsp_i(dc_ld_rsp_i[pipe]),
        .dc_ld_data_i(dc_ld_data_i[pipe]),
        .dc_grp_req_o(dc_grp_req_o[pipe]),
        .dc_grp_data_i(dc_grp_data_i[pipe]),
        .dc_mshr_wait_i(dc_mshr_wait_i[pipe]),
        .dc_mshr_busy_i(dc_mshr_busy_i[pipe]),
        .fwd_req_o(fwd_req_o[pipe]),
        .csb_fwd_paddr_o(csb_fwd_paddr_o[pipe]),
        .sq_fwd_rsp_i(sq_fwd_rsp_i[pipe]),
        .csb_fwd_rsp_i(csb_fwd_rsp_i[pipe]),
        .fwd_grp_mask_o(fwd_grp_mask_o[pipe]),
        .sq_grp_overlap_i(sq_grp_overlap_i[pipe]),
        .csb_grp_overlap_i(csb_grp_overlap_i[pipe]),
        .v1_busy_o(v1_busy_o[pipe]),
        .v2_busy_o(v2_busy_o[pipe]),
        .out_valid_o(lane_valid[pipe]),
        .out_read_o(lane_read[pipe]),
        .out_acc_o(lane_acc[pipe]),
        .out_res_o(lane_res[pipe]),
        .out_grp_data_o(lane_grp_data[pipe]),
        .err_event_o(lane_err_event[pipe])
    );
  end

  // ORDERING TAPS
  // Each lane's load access carries the LQ index of its operation to V2, where the load-load check
  // takes it in place of the pipe's L2 index. Its line and read flag follow in V3 from the lane's flops.
  logic [LD_PIPES-1:0] tap_v1_q;
  logic [LD_PIPES-1:0] tap_v2_q;
  lq_idx_t [LD_PIPES-1:0] tap_v1_lq_q;
  lq_idx_t [LD_PIPES-1:0] tap_v2_lq_q;
  logic [LD_PIPES-1:0] tap_load;

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_tap
    assign tap_load[pipe] = pipe_take_o[pipe] && (grp_take_i[pipe] || (!gst_take_i[pipe] &&
        !gen_acc[pipe].is_store));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_v1_q <= '0;
      tap_v2_q <= '0;
    end else begin
      tap_v1_q <= tap_load;
      tap_v2_q <= tap_v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      tap_v1_lq_q[pipe] <= grp_take_i[pipe] ? slot_lq_idx_i[grp_acc_i[pipe].grp.slot] : slot_lq_idx_i[head_i];
    end
    tap_v2_lq_q <= tap_v1_lq_q;
  end

  assign ord_l2_valid_o  = tap_v2_q;
  assign ord_l2_lq_idx_o = tap_v2_lq_q;
  assign ord_l3_read_o   = lane_read;

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_tap_line
    assign ord_l3_line_o[pipe] = lane_res[pipe].pa[PA_W-1:LINE_OFF_W];
  end

  // ASSERTIONS
  `LCR_ASSERT(
      a_pair_in_order,
      lane_valid == '1 && lane_grp == '0 |-> lane_acc[0].elem < lane_acc[1].elem || (lane_acc[0].elem == lane_acc[1].elem && lane_acc[0].field < lane_acc[1].field))
  `LCR_ASSERT(a_take_matches, $countones(gen_take) == $countones(acc_take))
  `LCR_ASSERT(a_store_engine_alone, gst_busy_i |-> gen_take == '0 && grp_take_i == '0)
  `LCR_ASSERT(a_store_take_busy, gst_take_i != '0 |-> gst_busy_i)
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_tag_check
    `LCR_ASSERT(a_tag_set_from_loads,
                lane_tag_req[pipe].valid |-> lane_tag_req[pipe].set == dc_tag_req_o[pipe].set)
  end
  `LCR_ASSERT_KNOWN(a_outputs_known, {pipe_take_o, ord_l2_valid_o, ord_l3_read_o})
  `LCR_ASSERT(a_read_follows_tap, (ord_l3_read_o & ~$past(tap_v2_q)) == '0)
  `LCR_ASSERT(a_tap_lane_valid, (tap_v2_q & ~v2_busy_o) == '0)

  `LCR_COVER(c_group_read_tap, |(lane_read & lane_grp))
  `LCR_COVER(c_element_read_tap, |(lane_read & ~lane_grp))

endmodule
