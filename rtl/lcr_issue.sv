// L0 source select of one load pipe.
module lcr_issue
  import lcr_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  lcr_replay_pick_t        replay_pick_i,
    input  logic                    ld_issue_valid_i,
    output logic                    ld_issue_ready_o,
    input  lcr_ld_issue_t           ld_issue_i,
    output logic                    l0_valid_o,
    output logic                    l0_replay_o,
    output lq_idx_t                 l0_lq_idx_o,
    output xword_t                  l0_base_o,
    output logic             [11:0] l0_imm_o,
    output logic                    l0_base_poison_o
);

  `include "lcr_assert.svh"

  logic running_q;
  logic issue_fire;

  // OUT OF RESET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // SELECT
  assign ld_issue_ready_o = running_q && !replay_pick_i.valid;
  assign issue_fire       = ld_issue_valid_i && ld_issue_ready_o;

  assign l0_valid_o       = replay_pick_i.valid || issue_fire;
  assign l0_replay_o      = replay_pick_i.valid;
  assign l0_lq_idx_o      = replay_pick_i.valid ? replay_pick_i.lq_idx : ld_issue_i.lq_idx;
  assign l0_base_o        = ld_issue_i.base;
  assign l0_imm_o         = ld_issue_i.imm;
  assign l0_base_poison_o = !replay_pick_i.valid && ld_issue_i.base_poison;

  // ASSERTIONS
  `LCR_ASSERT_KNOWN(a_pick_known, replay_pick_i.valid)
  `LCR_ASSERT_KNOWN(a_issue_valid_known, ld_issue_valid_i)
  `LCR_ASSERT_KNOWN(a_issue_known, ld_issue_valid_i ? ld_issue_i : '0)
  `LCR_ASSERT(a_pick_blocks_issue, replay_pick_i.valid |-> !ld_issue_ready_o)
  `LCR_ASSERT(a_one_source, !(replay_pick_i.valid && issue_fire))

  `LCR_COVER(c_replay_beats_issue, replay_pick_i.valid && ld_issue_valid_i)
  `LCR_COVER(c_issue, issue_fire)
  `LCR_COVER(c_replay, replay_pick_i.valid)

endmodule
