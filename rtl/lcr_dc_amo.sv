// Cache port of the atomic at the ROB head, on the drain lane's control pipe check and RAM slots.
module lcr_dc_amo
  import lcr_pkg::*;
#(
    parameter  int unsigned SLOT_W = 3,
    localparam int unsigned WORD_W = $clog2(WORDS_PER_LINE)
) (
    input logic clk_i,
    input logic rst_ni,

    // ATOMIC
    input  logic         req_valid_i,  // held until done
    input  lcr_amo_req_t req_i,
    output logic         old_valid_o,  // line held, old word below, held until the new word
    output xword_t       old_data_o,
    output logic         old_ue_o,
    input  logic         new_valid_i,  // held until done
    input  logic         new_skip_i,
    input  xword_t       new_data_i,
    output logic         done_o,
    output logic         lost_o,       // with done, an SC found its line gone
    input  logic         retry_i,      // miss path event
    input  logic         drain_busy_i,

    // DRAIN LANE
    input  logic                   lane_check_valid_i,
    output logic                   lane_check_ready_o,
    input  logic [     SLOT_W-1:0] lane_check_slot_i,
    input  logic [LINE_ADDR_W-1:0] lane_check_line_i,
    output logic                   lane_result_valid_o,
    input  logic                   lane_rd_valid_i,
    input  logic [      SET_W-1:0] lane_rd_set_i,
    input  logic [      WAY_W-1:0] lane_rd_way_i,
    input  logic [     WORD_W-1:0] lane_rd_word_i,
    output logic                   lane_rd_gnt_o,
    input  logic                   lane_wr_valid_i,
    input  logic [      SET_W-1:0] lane_wr_set_i,
    input  logic [      WAY_W-1:0] lane_wr_way_i,
    input  logic [     WORD_W-1:0] lane_wr_word_i,
    input  logic [  WORD_CW_W-1:0] lane_wr_data_i,
    output logic                   lane_wr_gnt_o,

    // CONTROL PIPE
    output logic                   check_valid_o,
    input  logic                   check_ready_i,
    output logic [     SLOT_W-1:0] check_slot_o,
    output logic [LINE_ADDR_W-1:0] check_line_o,
    output logic                   check_exempt_o,  // SC on the line of its own LR hold
    input  logic                   result_valid_i,
    input  logic                   result_hit_i,
    input  logic [      WAY_W-1:0] result_way_i,

    // DATA ARRAY
    output logic                 rd_valid_o,
    output logic [    SET_W-1:0] rd_set_o,
    output logic [    WAY_W-1:0] rd_way_o,
    output logic [   WORD_W-1:0] rd_word_o,
    input  logic                 rd_gnt_i,
    input  logic [WORD_CW_W-1:0] rd_data_i,
    output logic                 wr_valid_o,
    output logic [    SET_W-1:0] wr_set_o,
    output logic [    WAY_W-1:0] wr_way_o,
    output logic [   WORD_W-1:0] wr_word_o,
    output logic [WORD_CW_W-1:0] wr_data_o,
    input  logic                 wr_gnt_i,

    // PINS, op and LR hold
    output logic [1:0]                  pin_valid_o,
    output logic [1:0][LINE_ADDR_W-1:0] pin_line_o,
    output logic [1:0][      WAY_W-1:0] pin_way_o,

    // ERROR EVENT, on the drain's port, which is idle while an atomic runs
    output lcr_err_event_t err_event_o
);

  `include "lcr_assert.svh"

  localparam int unsigned PARK_CYCLES = 32;
  localparam int unsigned PARK_W = $clog2(PARK_CYCLES);
  localparam int unsigned HOLD_W = $clog2(LR_HOLD_CYCLES + 1);

  typedef enum logic [3:0] {
    AMO_IDLE   = 4'd0,
    AMO_CHECK  = 4'd1,
    AMO_RESULT = 4'd2,
    AMO_PARK   = 4'd3,
    AMO_READ   = 4'd4,
    AMO_DATA   = 4'd5,
    AMO_DECODE = 4'd6,
    AMO_HELD   = 4'd7,
    AMO_WRITE  = 4'd8,
    AMO_LOST   = 4'd9
  } amo_state_e;

  amo_state_e state_q, state_d;
  lcr_amo_req_t op_q;
  logic [WAY_W-1:0] way_q;
  logic [1:0] pending_q;  // own check in C1, C2
  logic [PARK_W-1:0] park_q;
  logic [WORD_CW_W-1:0] word_q;
  xword_t old_q;
  logic ue_q;
  logic [WORD_CW_W-1:0] new_q;
  logic [HOLD_W-1:0] hold_q;
  logic [LINE_ADDR_W-1:0] hold_line_q;
  logic [WAY_W-1:0] hold_way_q;

  logic [WORD_ECC_W-1:0] old_check;
  logic [WORD_ECC_W-1:0] old_syndrome;
  logic old_single;
  logic old_double;
  xword_t old_data;
  logic [WORD_ECC_W-1:0] new_check;
  logic check_fire;
  logic result_mine;
  logic finish;
  logic hold_active;

  assign hold_active = hold_q != '0;

  // CONTROL PIPE CHECK
  // The drain lane is idle while an atomic runs, so its port is lent whole and its result is not shown.
  assign check_valid_o = state_q == AMO_CHECK ? 1'b1 : lane_check_valid_i;
  assign check_slot_o = state_q == AMO_CHECK ? '0 : lane_check_slot_i;
  assign check_line_o = state_q == AMO_CHECK ? op_q.line : lane_check_line_i;
  assign lane_check_ready_o = check_ready_i && state_q != AMO_CHECK;
  assign check_fire = state_q == AMO_CHECK && check_ready_i;
  assign check_exempt_o = state_q == AMO_CHECK && op_q.sc && hold_active && hold_line_q == op_q.line;

  assign result_mine = pending_q[1];
  assign lane_result_valid_o = result_valid_i && !result_mine;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= {pending_q[0], check_fire};
    end
  end

  // SEQUENCE
  always_comb begin
    state_d = state_q;
    finish  = 1'b0;
    case (state_q)
      AMO_IDLE: begin
        if (req_valid_i) begin
          state_d = AMO_CHECK;
        end
      end
      AMO_CHECK: begin
        if (check_ready_i) begin
          state_d = AMO_RESULT;
        end
      end
      AMO_RESULT: begin
        if (result_mine) begin
          if (result_hit_i) begin
            state_d = AMO_READ;
          end else if (op_q.sc) begin
            state_d = AMO_LOST;
          end else begin
            state_d = AMO_PARK;
          end
        end
      end
      AMO_PARK: begin
        if (retry_i || park_q == '0) begin
          state_d = AMO_CHECK;
        end
      end
      AMO_READ: begin
        if (rd_gnt_i) begin
          state_d = AMO_DATA;
        end
      end
      AMO_DATA: begin
        state_d = AMO_DECODE;
      end
      AMO_DECODE: begin
        state_d = AMO_HELD;
      end
      AMO_HELD: begin
        if (new_valid_i && new_skip_i) begin
          state_d = AMO_IDLE;
          finish  = 1'b1;
        end else if (new_valid_i) begin
          state_d = AMO_WRITE;
        end
      end
      AMO_WRITE: begin
        if (wr_gnt_i) begin
          state_d = AMO_IDLE;
          finish  = 1'b1;
        end
      end
      AMO_LOST: begin
        state_d = AMO_IDLE;
        finish  = 1'b1;
      end
      default: state_d = AMO_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AMO_IDLE;
      park_q  <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == AMO_RESULT || state_q == AMO_PARK) begin
        park_q <= state_q == AMO_RESULT ? PARK_W'(PARK_CYCLES - 1) : park_q - PARK_W'(1);
      end
    end
  end

  // Request, way and data registers, qualified by the state
  always_ff @(posedge clk_i) begin
    if (state_q == AMO_IDLE && req_valid_i) begin
      op_q <= req_i;
    end
    if (result_mine && result_hit_i) begin
      way_q <= result_way_i;
    end
    if (state_q == AMO_DATA) begin
      word_q <= rd_data_i;
    end
    if (state_q == AMO_DECODE) begin
      old_q <= old_data;
      ue_q  <= old_double;
    end
    if (state_q == AMO_HELD && new_valid_i) begin
      new_q <= {new_check, new_data_i};
    end
  end

  assign done_o = finish;
  assign lost_o = state_q == AMO_LOST;

  // READ AND DECODE
  // The RAM word is registered in DATA and decoded in DECODE, so the old value reaches the ALU from flops.

  lcr_ecc_dec #(
      .DATA_W(XLEN)
  ) u_dec (
      .data_i        (word_q[XLEN-1:0]),
      .check_i       (word_q[WORD_CW_W-1:XLEN]),
      .syndrome_o    (old_syndrome),
      .data_o        (old_data),
      .check_o       (old_check),
      .single_error_o(old_single),
      .double_error_o(old_double)
  );

  lcr_ecc_enc #(
      .DATA_W(XLEN)
  ) u_enc (
      .data_i (new_data_i),
      .check_o(new_check)
  );

  assign old_valid_o = state_q == AMO_HELD;
  assign old_data_o  = old_q;
  assign old_ue_o    = ue_q;

  // DATA ARRAY SLOTS
  assign rd_valid_o = state_q == AMO_READ || lane_rd_valid_i;
  assign rd_set_o = state_q == AMO_READ ? op_q.line[SET_W-1:0] : lane_rd_set_i;
  assign rd_way_o = state_q == AMO_READ ? way_q : lane_rd_way_i;
  assign rd_word_o = state_q == AMO_READ ? op_q.word : lane_rd_word_i;
  assign lane_rd_gnt_o = rd_gnt_i && state_q != AMO_READ;

  assign wr_valid_o = state_q == AMO_WRITE || lane_wr_valid_i;
  assign wr_set_o = state_q == AMO_WRITE ? op_q.line[SET_W-1:0] : lane_wr_set_i;
  assign wr_way_o = state_q == AMO_WRITE ? way_q : lane_wr_way_i;
  assign wr_word_o = state_q == AMO_WRITE ? op_q.word : lane_wr_word_i;
  assign wr_data_o = state_q == AMO_WRITE ? new_q : lane_wr_data_i;
  assign lane_wr_gnt_o = wr_gnt_i && state_q != AMO_WRITE;

  // LR HOLD
  // The hold starts as the LR ends and stops at the result of the next atomic's check, which then
  // holds the line itself if it hit. An LR always skips its write, so it ends in HELD, and its end is
  // taken from flops rather than from the write grant.
  logic lr_end;

  assign lr_end = state_q == AMO_HELD && new_valid_i && new_skip_i && op_q.lr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (lr_end) begin
      hold_q <= HOLD_W'(LR_HOLD_CYCLES);
    end else if (result_mine || hold_active) begin
      hold_q <= result_mine ? '0 : hold_q - HOLD_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (lr_end) begin
      hold_line_q <= op_q.line;
      hold_way_q  <= way_q;
    end
  end

  // PINS
  assign pin_valid_o[0] = state_q inside {AMO_READ, AMO_DATA, AMO_DECODE, AMO_HELD, AMO_WRITE};
  assign pin_line_o[0]  = op_q.line;
  assign pin_way_o[0]   = way_q;
  assign pin_valid_o[1] = hold_active;
  assign pin_line_o[1]  = hold_line_q;
  assign pin_way_o[1]   = hold_way_q;

  // ERROR EVENT
  always_comb begin
    err_event_o = '0;
    err_event_o.valid = state_q == AMO_DECODE && old_syndrome != '0;
    err_event_o.uncorrectable = old_double;
    err_event_o.source = ERR_SRC_DRAIN;
    err_event_o.syndrome = old_syndrome;
    err_event_o.paddr = {op_q.line, op_q.word, 3'b000};
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The corrected check and single-error flag are not needed, as the word is re-encoded.
  logic unused_ecc;
  assign unused_ecc = ^{old_check, old_single};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  `LCR_ASSERT(a_lane_idle, state_q != AMO_IDLE |-> !drain_busy_i)
  `LCR_COVER(c_amo_error_event, err_event_o.valid)
  `LCR_ASSERT(a_no_lane_check, state_q == AMO_CHECK |-> !lane_check_valid_i)
  `LCR_ASSERT(a_no_lane_read, state_q == AMO_READ |-> !lane_rd_valid_i)
  `LCR_ASSERT(a_no_lane_write, state_q == AMO_WRITE |-> !lane_wr_valid_i)
  `LCR_ASSERT(a_result_in_time, result_mine |-> result_valid_i)
  `LCR_ASSERT(a_req_held, state_q != AMO_IDLE |-> req_valid_i)
  `LCR_ASSERT(a_req_stable, state_q != AMO_IDLE |-> req_i == op_q)
  `LCR_ASSERT(a_new_only_held, new_valid_i |-> state_q inside {AMO_HELD, AMO_WRITE})
  `LCR_ASSERT(a_hold_bounded, hold_q <= HOLD_W'(LR_HOLD_CYCLES))
  `LCR_ASSERT_KNOWN(a_state_known, {state_q, pin_valid_o, done_o})
  `LCR_ASSERT(a_lr_ends_held, finish && op_q.lr |-> lr_end)
  `LCR_COVER(c_amo_park, state_q == AMO_PARK)
  `LCR_COVER(c_amo_sc_lost, lost_o)
  `LCR_COVER(c_amo_read_wait, state_q == AMO_READ && !rd_gnt_i)
  `LCR_COVER(c_amo_write_wait, state_q == AMO_WRITE && !wr_gnt_i)
  `LCR_COVER(c_amo_exempt, check_exempt_o)
  `LCR_COVER(c_amo_ue, old_valid_o && old_ue_o)

endmodule
