// Atomics at the ROB head: sequencing, LR/SC reservation and the AMO ALU.
module lcr_amo
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ROB SIDE
    input  rob_idx_t rob_head_i,
    input  logic     flush_valid_i,
    input  rob_idx_t flush_rob_idx_i,
    output logic     nonspec_req_o,
    output rob_idx_t nonspec_rob_idx_o,
    input  logic     nonspec_gnt_i,

    // OLDEST UNCOMMITTED SQ ENTRY
    input  logic       atomic_valid_i,
    input  rob_idx_t   atomic_rob_idx_i,
    input  logic       atomic_addr_valid_i,
    input  lcr_op_e    atomic_op_i,
    input  lcr_amo_e   atomic_amo_i,
    input  lcr_size_e  atomic_size_i,
    input  pa_t        atomic_pa_i,
    input  logic       atomic_fault_i,       // address fault or poisoned base
    input  lcr_cause_e atomic_cause_i,       // recorded address fault, none for a poisoned base
    input  logic       atomic_data_valid_i,
    input  xword_t     atomic_data_i,
    input  logic       atomic_poison_i,
    output logic       atomic_done_o,
    input  logic       stores_drained_i,

    // CACHE PORT
    output logic                                dc_req_valid_o,
    output lcr_amo_req_t                        dc_req_o,
    input  logic                                dc_old_valid_i,
    input  xword_t                              dc_old_data_i,
    input  logic                                dc_old_ue_i,
    output logic                                dc_new_valid_o,
    output logic                                dc_new_skip_o,
    output xword_t                              dc_new_data_o,
    input  logic                                dc_done_i,
    input  logic                                dc_lost_i,
    input  logic         [1:0]                  line_mark_valid_i,  // probe mark, eviction mark
    input  logic         [1:0][LINE_ADDR_W-1:0] line_mark_i,

    // LOAD-LOAD CHECK OF AN LR READ
    output logic                   lr_check_valid_o,
    output logic [LINE_ADDR_W-1:0] lr_check_line_o,

    // COMPLETION AND FAULT
    output logic         op_done_valid_o,
    output lcr_op_done_t op_done_o,
    output logic         fault_valid_o,
    output rob_idx_t     fault_rob_idx_o,
    output lcr_cause_e   fault_cause_o
);

  `include "lcr_assert.svh"

  typedef enum logic [2:0] {
    SEQ_IDLE  = 3'd0,
    SEQ_REQ   = 3'd1,
    SEQ_CACHE = 3'd2,
    SEQ_FAULT = 3'd3,
    SEQ_DONE  = 3'd4
  } seq_state_e;

  seq_state_e state_q, state_d;

  // Operation registers, taken when the sequence starts
  lcr_op_e op_q;
  lcr_amo_e amo_q;
  logic word_q;  // .W
  pa_t pa_q;
  xword_t src_q;
  rob_idx_t rob_q;

  // Result registers
  xword_t result_q;
  logic fault_q;
  logic computed_q;  // first ALU cycle done, the new word follows from flops
  logic skip_q;
  logic ue_q;

  // First ALU cycle
  xword_t old_ext_q;  // old value extended as the compare and the min and max see it
  xword_t src_ext_q;
  logic [1:0][31:0] sum_upper_q;  // upper word of the double sum, without and with a carry in
  logic sum_carry_q;  // carry out of the lower word
  logic [31:0] sum_low_q;
  logic [31:0] sum_high_q;
  logic [2:0] less_signed_q;  // double, low word, high word
  logic [2:0] less_unsigned_q;

  // Reservation
  logic res_valid_q;
  pa_t res_pa_q;
  logic res_word_q;
  logic res_mark;
  logic res_match;

  // Fault record of the head atomic
  logic fault_rec_q;
  rob_idx_t fault_rob_q;

  // START CONDITIONS
  logic at_head;
  logic killed;
  logic operand_in;
  logic start;
  logic take;

  assign at_head = atomic_valid_i && atomic_rob_idx_i == rob_head_i && atomic_addr_valid_i;
  assign killed = flush_valid_i && rob_at_or_younger(atomic_rob_idx_i, flush_rob_idx_i, rob_head_i);
  assign operand_in = atomic_op_i == OP_LR || atomic_data_valid_i;
  assign take = state_q == SEQ_IDLE && at_head && !killed && operand_in;
  assign start = take && !atomic_fault_i && !(atomic_op_i != OP_LR && atomic_poison_i) && stores_drained_i;

  // RESERVATION MATCH
  // A mark of the reserved line in this cycle already counts.
  assign res_mark = (line_mark_valid_i[0] && line_mark_i[0] == res_pa_q[PA_W-1:LINE_OFF_W]) ||
      (line_mark_valid_i[1] && line_mark_i[1] == res_pa_q[PA_W-1:LINE_OFF_W]);
  assign res_match = res_valid_q && !res_mark && res_pa_q == pa_q && res_word_q == word_q;

  // SEQUENCE
  logic granted;
  logic finish;
  logic taken_killed;  // a flush kills the atomic taken

  assign granted = state_q == SEQ_REQ && nonspec_gnt_i;
  assign finish = state_q == SEQ_CACHE && dc_done_i;
  assign taken_killed = flush_valid_i && rob_at_or_younger(rob_q, flush_rob_idx_i, rob_head_i);

  always_comb begin
    state_d = state_q;
    case (state_q)
      SEQ_IDLE: begin
        if (take && atomic_fault_i) begin
          state_d = atomic_cause_i != CAUSE_NONE ? SEQ_DONE : SEQ_FAULT;
        end else if (take && atomic_op_i != OP_LR && atomic_poison_i) begin
          state_d = SEQ_FAULT;
        end else if (start) begin
          state_d = SEQ_REQ;
        end
      end
      SEQ_REQ: begin
        if (taken_killed) begin
          state_d = SEQ_IDLE;
        end else if (granted) begin
          state_d = (op_q == OP_SC && !res_match) ? SEQ_DONE : SEQ_CACHE;
        end
      end
      SEQ_CACHE: begin
        if (finish) begin
          state_d = (ue_q && !dc_lost_i) ? SEQ_FAULT : SEQ_DONE;
        end
      end
      // A fault found at the take waits here a cycle, and a flush of that cycle drops its done.
      SEQ_FAULT: state_d = taken_killed ? SEQ_IDLE : SEQ_DONE;
      SEQ_DONE:  state_d = SEQ_IDLE;
      default:   state_d = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      op_q   <= atomic_op_i;
      amo_q  <= atomic_amo_i;
      word_q <= atomic_size_i == SIZE_W;
      pa_q   <= atomic_pa_i;
      src_q  <= atomic_data_i;
      rob_q  <= atomic_rob_idx_i;
    end
  end

  // AMO ALU
  // The ALU takes two cycles. The first adds and compares into flops, and the second picks the result
  // and merges it into the old word, which the cache port holds, ahead of the port's own encode. So
  // the hold keeps its length. The double word and both word halves are added and compared side by
  // side into flops of their own, so that synthesis cannot share one adder behind an operand mux.
  // The double word is registered as its lower word with the carry out, and its upper word for
  // either carry in, so that the second cycle picks by the carry. One carry chain over 64 bits
  // filled the first cycle.
  logic   [31:0] old_half;
  xword_t        old_signed;
  xword_t        src_signed;

  always_comb begin
    old_half   = pa_q[2] ? dc_old_data_i[63:32] : dc_old_data_i[31:0];
    old_signed = word_q ? {{32{old_half[31]}}, old_half} : dc_old_data_i;
    src_signed = word_q ? {{32{src_q[31]}}, src_q[31:0]} : src_q;
  end

  logic   sum_pick_high;
  xword_t sum;
  logic   less_signed;
  logic   less_unsigned;

  always_comb begin
    sum_pick_high = word_q && pa_q[2];
    sum = !word_q ? {sum_upper_q[sum_carry_q], sum_low_q} :
        {32'b0, sum_pick_high ? sum_high_q : sum_low_q};
    less_signed = !word_q ? less_signed_q[0] : pa_q[2] ? less_signed_q[2] : less_signed_q[1];
    less_unsigned = !word_q ? less_unsigned_q[0] : pa_q[2] ? less_unsigned_q[2] : less_unsigned_q[1];
  end

  xword_t old_zero;
  xword_t src_zero;
  xword_t alu;
  xword_t merged;

  always_comb begin
    old_zero = word_q ? {32'b0, old_ext_q[31:0]} : old_ext_q;
    src_zero = word_q ? {32'b0, src_ext_q[31:0]} : src_ext_q;
    case (amo_q)
      AMO_ADD:  alu = sum;
      AMO_XOR:  alu = old_ext_q ^ src_ext_q;
      AMO_AND:  alu = old_ext_q & src_ext_q;
      AMO_OR:   alu = old_ext_q | src_ext_q;
      AMO_MIN:  alu = less_signed ? old_ext_q : src_ext_q;
      AMO_MAX:  alu = less_signed ? src_ext_q : old_ext_q;
      AMO_MINU: alu = less_unsigned ? old_zero : src_zero;
      AMO_MAXU: alu = less_unsigned ? src_zero : old_zero;
      default:  alu = src_ext_q;  // swap
    endcase
    if (op_q == OP_SC) begin
      alu = src_ext_q;
    end
    merged = alu;
    if (word_q) begin
      merged = pa_q[2] ? {alu[31:0], dc_old_data_i[31:0]} : {dc_old_data_i[63:32], alu[31:0]};
    end
  end

  logic [32:0] sum_lower;  // carry out and lower word
  logic [1:0][31:0] sum_upper;

  always_comb begin
    sum_lower = {1'b0, dc_old_data_i[31:0]} + {1'b0, src_q[31:0]};
    sum_upper[0] = dc_old_data_i[63:32] + src_q[63:32];
    // The carry in is a set bit below both words, so that one adder takes it.
    sum_upper[1] = 32'(({dc_old_data_i[63:32], 1'b1} + {src_q[63:32], 1'b1}) >> 1);
  end

  logic first_alu_cycle;

  assign first_alu_cycle = state_q == SEQ_CACHE && dc_old_valid_i && !computed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      computed_q <= 1'b0;
    end else if (state_q != SEQ_CACHE) begin
      computed_q <= 1'b0;
    end else if (dc_old_valid_i) begin
      computed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_alu_cycle) begin
      old_ext_q          <= old_signed;
      src_ext_q          <= src_signed;
      sum_upper_q        <= sum_upper;
      sum_carry_q        <= sum_lower[32];
      sum_low_q          <= sum_lower[31:0];
      sum_high_q         <= dc_old_data_i[63:32] + src_q[31:0];
      less_signed_q[0]   <= $signed(dc_old_data_i) < $signed(src_q);
      less_signed_q[1]   <= $signed(dc_old_data_i[31:0]) < $signed(src_q[31:0]);
      less_signed_q[2]   <= $signed(dc_old_data_i[63:32]) < $signed(src_q[31:0]);
      less_unsigned_q[0] <= dc_old_data_i < src_q;
      less_unsigned_q[1] <= dc_old_data_i[31:0] < src_q[31:0];
      less_unsigned_q[2] <= dc_old_data_i[63:32] < src_q[31:0];
    end
  end

  // The two arms are exclusive, so one enable keeps the register free of an unselected x.
  always_ff @(posedge clk_i) begin
    if (first_alu_cycle || granted) begin
      ue_q <= first_alu_cycle && dc_old_ue_i;
    end
    if (first_alu_cycle) begin
      skip_q <= dc_old_ue_i || op_q == OP_LR || (op_q == OP_SC && !res_match);
      if (op_q == OP_SC) begin
        result_q <= {63'b0, !res_match || dc_old_ue_i};
      end else begin
        result_q <= old_signed;
      end
    end else if (granted) begin
      result_q <= XLEN'(1);  // an SC that fails at once
    end else if (finish && dc_lost_i) begin
      result_q <= XLEN'(1);
    end
  end

  assign dc_req_valid_o = state_q == SEQ_CACHE;
  assign dc_req_o.line = pa_q[PA_W-1:LINE_OFF_W];
  assign dc_req_o.word = pa_q[LINE_OFF_W-1:3];
  assign dc_req_o.lr = op_q == OP_LR;
  assign dc_req_o.sc = op_q == OP_SC;
  assign dc_new_valid_o = state_q == SEQ_CACHE && computed_q;
  assign dc_new_skip_o = skip_q;
  assign dc_new_data_o = merged;

  // LR LOAD-LOAD CHECK
  // Raised the cycle after an LR has read a clean word. Its line is held until the LR ends, so no
  // probe of it comes between the read and the check.
  logic lr_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lr_check_q <= 1'b0;
    end else begin
      lr_check_q <= first_alu_cycle && op_q == OP_LR && !dc_old_ue_i;
    end
  end

  assign lr_check_valid_o = lr_check_q;
  assign lr_check_line_o  = pa_q[PA_W-1:LINE_OFF_W];

  // RESERVATION
  // Every granted SC clears it, an LR that read cleanly sets it, and probes and evictions of the line
  // clear it through their marks.
  logic sc_end;
  logic lr_set;

  assign sc_end = op_q == OP_SC && (finish || (granted && !res_match));
  // An LR skips its write, so it ends in the cycle after its first ALU cycle, while the port still
  // holds the old word. Taking that from flops keeps the write grant off the reservation.
  assign lr_set = op_q == OP_LR && state_q == SEQ_CACHE && computed_q && dc_old_valid_i && !ue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else if (lr_set) begin
      res_valid_q <= 1'b1;
    end else if (sc_end || res_mark) begin
      res_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lr_set) begin
      res_pa_q   <= pa_q;
      res_word_q <= word_q;
    end
  end

  // NON-SPECULATIVE REQUEST
  assign nonspec_req_o = state_q == SEQ_REQ;
  assign nonspec_rob_idx_o = rob_q;

  // FAULT RECORD
  // Kept until a flush removes the atomic, so the head report stays up while the ROB traps.
  logic fault_start;

  assign fault_start = state_d == SEQ_FAULT && state_q != SEQ_FAULT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_rec_q <= 1'b0;
    end else if (fault_start) begin
      fault_rec_q <= 1'b1;
    end else if (flush_valid_i && rob_at_or_younger(fault_rob_q, flush_rob_idx_i, rob_head_i)) begin
      fault_rec_q <= 1'b0;
    end
  end

  // The ROB index follows the sequence while no record is kept, so the late start of a fault does not
  // enable eight flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_rob_q <= '0;
    end else if (!fault_rec_q) begin
      fault_rob_q <= state_q == SEQ_IDLE ? atomic_rob_idx_i : rob_q;
    end
  end

  assign fault_valid_o   = fault_rec_q;
  assign fault_rob_idx_o = fault_rob_q;
  assign fault_cause_o   = CAUSE_HW_ERROR;

  // COMPLETION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else if (state_q inside {SEQ_IDLE, SEQ_REQ, SEQ_CACHE}) begin
      fault_q <= state_d == SEQ_FAULT || (state_q == SEQ_IDLE && state_d == SEQ_DONE);
    end
  end

  assign op_done_valid_o = state_q == SEQ_DONE;
  always_comb begin
    op_done_o         = '0;
    op_done_o.kind    = DONE_ATOMIC;
    op_done_o.rob_idx = rob_q;
    op_done_o.data    = fault_q ? '0 : result_q;
    op_done_o.poison  = fault_q;
    op_done_o.fault   = fault_q;
  end

  assign atomic_done_o = state_q == SEQ_DONE && atomic_valid_i && atomic_rob_idx_i == rob_q;

  // ASSERTIONS
  `LCR_ASSERT(a_nonspec_stable, nonspec_req_o && !nonspec_gnt_i && !flush_valid_i |=> nonspec_req_o)
  `LCR_ASSERT(a_no_flush_after_grant, state_q == SEQ_CACHE |-> !(flush_valid_i && rob_at_or_younger(
                                      rob_q, flush_rob_idx_i, rob_head_i)))
  `LCR_ASSERT(a_cache_at_head, state_q == SEQ_CACHE |-> rob_q == rob_head_i)
  `LCR_ASSERT(a_no_done_after_kill, state_q != SEQ_IDLE && taken_killed |=> !op_done_valid_o)
  `LCR_ASSERT(a_drained_while_running, state_q inside {SEQ_REQ, SEQ_CACHE} |-> stores_drained_i)
  `LCR_ASSERT(a_lost_only_sc, dc_done_i && dc_lost_i |-> op_q == OP_SC)
  `LCR_ASSERT(a_done_in_cache, dc_done_i |-> state_q == SEQ_CACHE)
  `LCR_ASSERT_KNOWN(a_outputs_known, {nonspec_req_o, dc_req_valid_o, op_done_valid_o,
                                      fault_valid_o, atomic_done_o})
  `LCR_ASSERT(a_lr_set_at_end, lr_set == (op_q == OP_LR && finish && !ue_q))
  `LCR_ASSERT(a_one_fault_record, fault_start |-> !fault_rec_q)
  `LCR_ASSERT(a_old_held, computed_q && dc_old_valid_i |-> $stable(dc_old_data_i))
  `LCR_ASSERT(a_lr_check_at_head,
              lr_check_valid_o |-> state_q == SEQ_CACHE && op_q == OP_LR && rob_q == rob_head_i)
  `LCR_COVER(c_sc_success, finish && op_q == OP_SC && !skip_q)
  `LCR_COVER(c_sc_fail_at_grant, granted && op_q == OP_SC && !res_match)
  `LCR_COVER(c_sc_lost, finish && dc_lost_i)
  `LCR_COVER(c_mark_clears, res_valid_q && res_mark)
  `LCR_COVER(c_flush_before_grant, state_q == SEQ_REQ && state_d == SEQ_IDLE)
  `LCR_COVER(c_amo_fault_poison, state_q == SEQ_IDLE && state_d == SEQ_FAULT)
  `LCR_COVER(c_amo_ue, state_q == SEQ_CACHE && state_d == SEQ_FAULT)

endmodule
