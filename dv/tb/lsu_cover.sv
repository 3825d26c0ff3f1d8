// Cover points of the test plan that are seen at the ports of the LSU.
module lsu_cover
  import lcr_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input lcr_disp_t       [DISPATCH_W-1:0] disp_i,
    input logic                             disp_ready_i,
    input logic            [  LD_PIPES-1:0] ld_issue_valid_i,
    input logic            [  LD_PIPES-1:0] ld_issue_ready_i,
    input logic            [  LD_PIPES-1:0] ld_wakeup_valid_i,
    input logic            [  LD_PIPES-1:0] ld_cancel_valid_i,
    input logic            [  LD_PIPES-1:0] ld_wb_valid_i,
    input lcr_ld_wb_t      [  LD_PIPES-1:0] ld_wb_i,
    input logic            [           1:0] st_done_valid_i,
    input logic                             op_done_valid_i,
    input lcr_op_done_t                     op_done_i,
    input logic            [           2:0] commit_lq_cnt_i,
    input logic            [           1:0] commit_sq_cnt_i,
    input logic                             head_fault_valid_i,
    input lcr_head_fault_t                  head_fault_i,
    input logic                             flush_valid_i,
    input logic                             ordrep_valid_i,
    input logic                             sfence_valid_i,
    input logic                             sfence_done_i,
    input logic                             walk_rsp_valid_i,
    input lcr_walk_rsp_t                    walk_rsp_i,
    input int unsigned                      walks_open_i,
    input logic                             acq_valid_i,
    input logic                             acq_ready_i,
    input lcr_acq_t                         acq_i,
    input logic                             gnt_valid_i,
    input logic                             gnt_ready_i,
    input lcr_gnt_t                         gnt_i,
    input logic                             prb_valid_i,
    input logic                             prb_ready_i,
    input logic                             pack_valid_i,
    input lcr_pack_t                        pack_i,
    input logic                             rel_valid_i,
    input lcr_rel_t                         rel_i,
    input logic                             rack_valid_i,
    input logic                             link_reset_req_i,
    input logic                             link_reset_ack_i,
    input logic                             presetn_i,
    input logic                             nonspec_req_i,
    input logic                             nonspec_gnt_i
);

  logic [DISPATCH_W-1:0] slots;
  always_comb for (int k = 0; k < DISPATCH_W; k++) slots[k] = disp_i[k].valid;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // DISPATCH, ISSUE AND WRITEBACK
  dispatch_four :
  cover property (disp_ready_i && slots == 4'b1111);
  dispatch_gaps :
  cover property (disp_ready_i && slots == 4'b0101);
  dispatch_stalled :
  cover property (!disp_ready_i && slots != 0);
  dispatch_in_flush :
  cover property (flush_valid_i && slots != 0);
  issue_refused :
  cover property (ld_issue_valid_i[0] && !ld_issue_ready_i[0]);
  two_writebacks :
  cover property (ld_wb_valid_i == 2'b11);
  cancel_seen :
  cover property (ld_cancel_valid_i != 0);
  wakeup_both_pipes :
  cover property (ld_wakeup_valid_i == 2'b11);
  poisoned_writeback :
  cover property (ld_wb_valid_i[0] && ld_wb_i[0].poison && !ld_wb_i[0].fault);
  faulting_writeback :
  cover property (ld_wb_valid_i[1] && ld_wb_i[1].fault);
  two_stores_done :
  cover property (st_done_valid_i == 2'b11);
  writeback_in_flush :
  cover property (flush_valid_i && ld_wb_valid_i != 0);

  // COMMIT, FAULTS AND FLUSHES
  commit_four_loads :
  cover property (commit_lq_cnt_i == 3'd4);
  commit_two_stores :
  cover property (commit_sq_cnt_i == 2'd2);
  commit_with_flush :
  cover property (flush_valid_i && (commit_lq_cnt_i != 0 || commit_sq_cnt_i != 0));
  fence_after_two_stores :
  cover property (commit_sq_cnt_i == 2'd2 ##[1:3] op_done_valid_i && op_done_i.kind == DONE_FENCE);
  fault_load_page :
  cover property (head_fault_valid_i && head_fault_i.cause == CAUSE_LD_PAGE);
  fault_store_page :
  cover property (head_fault_valid_i && head_fault_i.cause == CAUSE_ST_PAGE);
  fault_load_access :
  cover property (head_fault_valid_i && head_fault_i.cause == CAUSE_LD_ACCESS);
  fault_store_access :
  cover property (head_fault_valid_i && head_fault_i.cause == CAUSE_ST_ACCESS);
  fault_load_misaligned :
  cover property (head_fault_valid_i && head_fault_i.cause == CAUSE_LD_MISALIGNED);
  fault_store_misaligned :
  cover property (head_fault_valid_i && head_fault_i.cause == CAUSE_ST_MISALIGNED);
  fault_hardware_error :
  cover property (head_fault_valid_i && head_fault_i.cause == CAUSE_HW_ERROR);
  ordering_replay :
  cover property (ordrep_valid_i);
  nonspec_granted :
  cover property (nonspec_req_i && nonspec_gnt_i);

  // TRANSLATION
  sfence_with_four_walks :
  cover property (sfence_valid_i && walks_open_i == 4);
  walk_response_in_sfence :
  cover property (sfence_valid_i && walk_rsp_valid_i);
  sfence_completed :
  cover property (sfence_done_i);
  refetch_after_sfence :
  cover property (sfence_done_i ##1 flush_valid_i);
  walk_page_fault :
  cover property (walk_rsp_valid_i && walk_rsp_i.page_fault);
  walk_leaf_512g :
  cover property (walk_rsp_valid_i && walk_rsp_i.level == LEVEL_512G);

  // L2 LINK
  acquire_shared :
  cover property (acq_valid_i && acq_ready_i && acq_i.op == ACQ_S);
  acquire_modified :
  cover property (acq_valid_i && acq_ready_i && acq_i.op == ACQ_M);
  uncached_get :
  cover property (acq_valid_i && acq_ready_i && acq_i.op == ACQ_GET);
  uncached_put :
  cover property (acq_valid_i && acq_ready_i && acq_i.op == ACQ_PUT);
  grant_exclusive :
  cover property (gnt_valid_i && gnt_ready_i && gnt_i.op == GNT_E);
  grant_stalled :
  cover property (gnt_valid_i && !gnt_ready_i);
  grant_corrupt :
  cover property (gnt_valid_i && gnt_ready_i && gnt_i.corrupt);
  probe_taken :
  cover property (prb_valid_i && prb_ready_i);
  probe_dirty :
  cover property (pack_valid_i && pack_i.op == PACK_DATA);
  release_dirty :
  cover property (rel_valid_i && rel_i.op == REL_DATA);
  release_clean :
  cover property (rel_valid_i && rel_i.op == REL);
  release_ack :
  cover property (rack_valid_i);
  link_reset_done :
  cover property (link_reset_req_i && link_reset_ack_i);
  acquire_after_link_reset :
  cover property (link_reset_ack_i ##[1:20] acq_valid_i);

  // RESETS
  apb_reset_in_traffic :
  cover property (!presetn_i && ld_wb_valid_i != 0);

endmodule
