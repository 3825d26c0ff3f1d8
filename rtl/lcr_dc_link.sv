// Link reset and probe handling of the data cache.
module lcr_dc_link
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LINK RESET
    output logic link_reset_req_o,
    input  logic link_reset_ack_i,
    output logic link_up_o,

    // PROBE CHANNEL
    input  logic     prb_valid_i,
    output logic     prb_ready_o,
    input  lcr_prb_t prb_i,

    // HOLD RULES, for the waiting probe's line
    input logic release_hit_i,   // release not yet acknowledged, or a bad tag under repair
    input logic release_wait_i,  // release of the probe's own line not yet acknowledged
    input logic lost_set_i,      // the probe's set lost an M way to tag errors
    input logic loss_set_i,      // the probe's set lost a way in any state to tag errors
    input logic pinned_i,        // drain between tag check and last write
    input logic held_i,          // post-grant hold
    input logic check_busy_i,    // drain tag check in C1 or C2

    output logic                   probe_wait_o,
    output logic [LINE_ADDR_W-1:0] probe_line_o,
    output logic                   drain_urgent_o, // registered, pinned writes go ahead of loads

    // CONTROL PIPE
    output logic                    ctrl_valid_o,
    input  logic                    ctrl_ready_i,
    output lcr_prb_op_e             ctrl_op_o,
    output logic                    ctrl_cancel_o,
    input  logic                    ctrl_done_i,
    input  lcr_mesi_e               ctrl_had_i,
    input  logic        [SET_W-1:0] ctrl_set_i,
    input  logic        [WAY_W-1:0] ctrl_way_i,
    input  logic                    ctrl_tag_bad_i,  // C2, back to waiting behind a repair
    output logic                    repair_valid_o,
    input  logic                    repair_ready_i,
    output logic        [SET_W-1:0] repair_set_o,

    // DATA OF AN M LINE
    output logic                                      read_valid_o,
    output logic                                      read_lost_o,    // no RAM read, corrupt beats
    output logic [         SET_W-1:0]                 read_set_o,
    output logic [         WAY_W-1:0]                 read_way_o,
    input  logic                                      read_done_i,
    input  logic [BEATS_PER_LINE-1:0][    BEAT_W-1:0] read_data_i,
    input  logic [BEATS_PER_LINE-1:0][BEAT_ECC_W-1:0] read_ecc_i,
    input  logic [BEATS_PER_LINE-1:0]                 read_corrupt_i,

    // PROBE-ACK CHANNEL
    output logic      pack_valid_o,
    input  logic      pack_ready_i,
    output lcr_pack_t pack_o,

    // EVENTS
    output logic                   mark_valid_o,
    output logic [LINE_ADDR_W-1:0] mark_line_o,
    output logic                   probe_done_o
);

  `include "lcr_assert.svh"

  localparam int unsigned PIPE_DEPTH = 2;  // C0 to C2

  typedef enum logic [2:0] {
    PROBE_IDLE,
    PROBE_WAIT,
    PROBE_PIPE,
    PROBE_READ,
    PROBE_SEND
  } probe_state_e;

  // LINK RESET
  // The request rises in the first cycle after reset and every channel stays idle until the
  // acknowledge is sampled.
  logic started_q;
  logic up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      up_q      <= 1'b0;
    end else begin
      started_q <= 1'b1;
      if (started_q && !up_q && link_reset_ack_i) begin
        up_q <= 1'b1;
      end
    end
  end

  assign link_reset_req_o = started_q && !up_q;
  assign link_up_o = up_q;

  // PROBE REGISTER
  // One probe at a time, from acceptance to its last probe-ack beat.
  probe_state_e state_q;
  lcr_prb_t probe_q;
  lcr_mesi_e had_q;
  logic [1:0] stage_q;
  logic beat_q;
  logic held;
  logic urgent_q;
  logic answer;
  logic lost_answer;
  logic data_needed;
  logic released_q;  // the probe waited for its line's release-ack
  logic lost_q;
  logic with_data;
  logic pack_fire;
  logic pack_last;
  logic repair_q;

  assign prb_ready_o = up_q && state_q == PROBE_IDLE;
  assign held = release_hit_i || pinned_i || held_i || check_busy_i;

  assign probe_wait_o = state_q == PROBE_WAIT;
  assign probe_line_o = probe_q.line;

  assign ctrl_valid_o = state_q == PROBE_WAIT && !held;
  assign ctrl_op_o = probe_q.op;

  // A line evicted while its probe was in C1 is in the write-back buffer by C2, and the probe
  // returns to waiting for its release-ack.
  assign ctrl_cancel_o = release_hit_i;

  assign answer = state_q == PROBE_PIPE && stage_q == 2'(PIPE_DEPTH) && !release_hit_i;

  // An absent line in a set that lost an M way may be that way's line, so the answer carries
  // corrupt data. A line that waited for its own release-ack was released, not lost.
  assign lost_answer = answer && ctrl_had_i == MESI_I && lost_set_i && !released_q;
  assign data_needed = ctrl_had_i == MESI_M || lost_answer;

  assign read_valid_o = answer && data_needed;
  assign read_lost_o = lost_answer;
  assign read_set_o = ctrl_set_i;
  assign read_way_o = ctrl_way_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= PROBE_IDLE;
      probe_q    <= '0;
      had_q      <= MESI_I;
      stage_q    <= '0;
      beat_q     <= 1'b0;
      urgent_q   <= 1'b0;
      released_q <= 1'b0;
      lost_q     <= 1'b0;
      repair_q   <= 1'b0;
    end else begin
      urgent_q <= state_q == PROBE_WAIT && pinned_i;
      if (ctrl_tag_bad_i) begin
        repair_q <= 1'b1;
      end else if (repair_ready_i) begin
        repair_q <= 1'b0;
      end
      if (state_q inside {PROBE_WAIT, PROBE_PIPE} && release_wait_i) begin
        released_q <= 1'b1;
      end
      case (state_q)
        PROBE_IDLE: begin
          if (prb_valid_i && prb_ready_o) begin
            state_q    <= PROBE_WAIT;
            probe_q    <= prb_i;
            released_q <= 1'b0;
          end
        end
        PROBE_WAIT: begin
          if (ctrl_valid_o && ctrl_ready_i) begin
            state_q <= PROBE_PIPE;
          end
        end
        PROBE_PIPE: begin
          if (stage_q != 2'(PIPE_DEPTH)) begin
            stage_q <= stage_q + 2'd1;
          end else if (!answer) begin
            state_q <= PROBE_WAIT;
          end else begin
            had_q   <= ctrl_had_i;
            lost_q  <= lost_answer;
            state_q <= data_needed ? PROBE_READ : PROBE_SEND;
          end
        end
        PROBE_READ: begin
          if (read_done_i) begin
            state_q <= PROBE_SEND;
          end
        end
        PROBE_SEND: begin
          if (pack_fire) begin
            beat_q <= 1'b1;
            if (pack_last) begin
              state_q <= PROBE_IDLE;
            end
          end
        end
        default: state_q <= PROBE_IDLE;
      endcase
      // Set apart from the state arms, which are exclusive and would leave an x default
      if (ctrl_valid_o && ctrl_ready_i) begin
        stage_q <= 2'd1;
      end
      if (answer) begin
        beat_q <= 1'b0;
      end
    end
  end

  assign drain_urgent_o = urgent_q;

  // TAG REPAIR
  // A probe that found a valid way uncorrectable in the control copy asks for a repair of its set
  // from its own register, which ranks above the loads' request, so no load repair can keep it
  // waiting.
  assign repair_valid_o = repair_q;
  assign repair_set_o = probe_q.line[SET_W-1:0];

  // PROBE-ACK
  assign pack_valid_o = up_q && state_q == PROBE_SEND;
  assign pack_fire = pack_valid_o && pack_ready_i;
  assign with_data = had_q == MESI_M || lost_q;
  assign pack_last = pack_fire && (!with_data || beat_q);
  assign probe_done_o = pack_last;

  always_comb begin
    pack_o = '0;
    pack_o.op = with_data ? PACK_DATA : PACK;
    pack_o.had = had_q;
    pack_o.line = probe_q.line;
    if (with_data) begin
      pack_o.beat = beat_q;
      pack_o.data = read_data_i[beat_q];
      pack_o.ecc = read_ecc_i[beat_q];
      pack_o.corrupt = read_corrupt_i[beat_q];
    end
  end

  // LOAD-LOAD MARK
  // A probe that removes or downgrades the line marks its loads in the cycle of the state write.
  // An absent line of a set that lost a way may have been that way's line, which left unmarked.
  assign mark_valid_o = answer && (ctrl_had_i == MESI_I ? loss_set_i && !released_q :
      (probe_q.op == PRB_TO_I || ctrl_had_i != MESI_S));
  assign mark_line_o = probe_q.line;

  // ASSERTIONS
  `LCR_ASSERT_HANDSHAKE(a_pack, pack_valid_o, pack_ready_i, pack_o)
  // A probe in flight across an LSU reset is dropped by the L2 without ready.
  `LCR_ASSERT_HANDSHAKE(a_prb_in, prb_valid_i && up_q, prb_ready_o, prb_i)
  `LCR_ASSERT_KNOWN(a_known, {link_reset_req_o, prb_ready_o, pack_valid_o, ctrl_valid_o})
  `LCR_ASSERT(a_idle_in_link_reset, !up_q |-> !prb_ready_o && !pack_valid_o && !ctrl_valid_o)
  `LCR_ASSERT(a_done_when_expected, ctrl_done_i |-> answer)
  `LCR_ASSERT(a_answer_has_done, answer |-> ctrl_done_i)
  `LCR_ASSERT(a_answered_once, answer |=> state_q inside {PROBE_READ, PROBE_SEND})
  `LCR_ASSERT(a_no_answer_while_held, answer |-> !pinned_i && !held_i)
  `LCR_ASSERT(a_ack_state, pack_fire |-> pack_o.had != MESI_M || pack_o.op == PACK_DATA)
  `LCR_ASSERT(a_lost_ack, pack_fire && lost_q |-> pack_o.had == MESI_I && pack_o.corrupt)
  `LCR_ASSERT(a_lost_state, lost_q |-> had_q == MESI_I)
  `LCR_COVER(c_probe_held_by_release, state_q == PROBE_WAIT && release_hit_i)
  `LCR_COVER(c_probe_held_by_pin, state_q == PROBE_WAIT && pinned_i)
  `LCR_COVER(c_probe_held_after_grant, state_q == PROBE_WAIT && held_i)
  `LCR_COVER(c_probe_held_by_check, state_q == PROBE_WAIT && check_busy_i)
  `LCR_COVER(c_probe_bounced, state_q == PROBE_PIPE && stage_q == 2'(PIPE_DEPTH) && release_hit_i)
  `LCR_COVER(c_probe_data, pack_last && had_q == MESI_M)
  `LCR_COVER(c_probe_absent, pack_last && had_q == MESI_I && !lost_q)
  `LCR_COVER(c_probe_lost, pack_last && lost_q)
  `LCR_COVER(c_probe_marks_absent, mark_valid_o && ctrl_had_i == MESI_I && !lost_set_i)
  `LCR_ASSERT(a_lost_is_loss, lost_set_i |-> loss_set_i)
  `LCR_COVER(c_probe_released_in_lost_set,
             answer && ctrl_had_i == MESI_I && lost_set_i && released_q)
  `LCR_COVER(c_link_reset_wait, link_reset_req_o && !link_reset_ack_i)
  `LCR_ASSERT(a_repair_while_waiting, repair_valid_o |-> state_q == PROBE_WAIT)
  `LCR_COVER(c_probe_repair, repair_valid_o && repair_ready_i)

endmodule
