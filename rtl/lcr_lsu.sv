// Load-store unit top level.
module lcr_lsu
  import lcr_pkg::*;
#(
    parameter lcr_pma_region_t [PMA_NUM-1:0] PMA_REGIONS = PMA_REGIONS_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // DISPATCH
    input  lcr_disp_t [DISPATCH_W-1:0] disp_i,
    output logic                       disp_ready_o,
    output lq_idx_t   [DISPATCH_W-1:0] disp_lq_idx_o,
    output sq_idx_t   [DISPATCH_W-1:0] disp_sq_idx_o,
    output logic      [  LQ_CNT_W-1:0] lq_free_o,
    output logic      [  SQ_CNT_W-1:0] sq_free_o,

    // ISSUE
    input  logic           [LD_PIPES-1:0] ld_issue_valid_i,
    output logic           [LD_PIPES-1:0] ld_issue_ready_o,
    input  lcr_ld_issue_t  [LD_PIPES-1:0] ld_issue_i,
    input  logic                          sta_issue_valid_i,
    output logic                          sta_issue_ready_o,
    input  lcr_sta_issue_t                sta_issue_i,
    input  logic                          std_issue_valid_i,
    output logic                          std_issue_ready_o,
    input  lcr_std_issue_t                std_issue_i,
    input  logic                          vop_issue_valid_i,
    output logic                          vop_issue_ready_o,
    input  lcr_vop_issue_t                vop_issue_i,

    // LOAD WRITEBACK
    output logic       [LD_PIPES-1:0] ld_wakeup_valid_o,
    output rob_idx_t   [LD_PIPES-1:0] ld_wakeup_rob_idx_o,
    output logic       [LD_PIPES-1:0] ld_cancel_valid_o,
    output rob_idx_t   [LD_PIPES-1:0] ld_cancel_rob_idx_o,
    output logic       [LD_PIPES-1:0] ld_wb_valid_o,
    output lcr_ld_wb_t [LD_PIPES-1:0] ld_wb_o,

    // STORE AND OP COMPLETION
    output logic         [1:0] st_done_valid_o,
    output lcr_st_done_t [1:0] st_done_o,
    output logic               op_done_valid_o,
    output lcr_op_done_t       op_done_o,

    // COMMIT AND HEAD
    input  rob_idx_t                                    rob_head_i,
    input  logic            [$clog2(COMMIT_LQ_W+1)-1:0] commit_lq_cnt_i,
    input  logic            [$clog2(COMMIT_SQ_W+1)-1:0] commit_sq_cnt_i,
    output logic                                        head_fault_valid_o,
    output lcr_head_fault_t                             head_fault_o,
    output logic                                        nonspec_req_o,
    output rob_idx_t                                    nonspec_rob_idx_o,
    input  logic                                        nonspec_gnt_i,

    // FLUSH AND ORDERING REPLAY
    input  logic     flush_valid_i,
    input  rob_idx_t flush_rob_idx_i,
    output logic     ordrep_valid_o,
    output rob_idx_t ordrep_rob_idx_o,

    // CSR STATE AND SFENCE.VMA
    input  lcr_csr_t    csr_i,
    input  logic        sfence_valid_i,
    input  lcr_sfence_t sfence_i,
    output logic        sfence_done_o,

    // WALKER
    output logic          walk_req_valid_o,
    input  logic          walk_req_ready_i,
    output lcr_walk_req_t walk_req_o,
    input  logic          walk_rsp_valid_i,
    input  lcr_walk_rsp_t walk_rsp_i,

    // VECTOR REGISTER FILE
    output logic                       vrf_rd_valid_o,
    input  logic                       vrf_rd_ready_i,
    output lcr_vrf_rd_req_t            vrf_rd_o,
    input  logic                       vrf_rd_rsp_valid_i,
    input  logic            [VLEN-1:0] vrf_rd_rsp_data_i,
    output logic                       vrf_wr_valid_o,
    output lcr_vrf_wr_t                vrf_wr_o,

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

    // APB4 ERROR LOG
    input  logic                    presetn_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,
    output logic                    err_irq_o
);

  `include "lcr_assert.svh"

endmodule
