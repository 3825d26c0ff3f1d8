// Uncached loads and stores to PMA I/O regions, one at a time, at the ROB head.
module lcr_uncached
  import lcr_pkg::*;
(
    input logic clk_i,
    // The assertions read the reset in disable iff, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // FLUSH AND HEAD
    input logic     flush_valid_i,
    input rob_idx_t flush_rob_idx_i,
    input rob_idx_t rob_head_i,

    // LOADS FROM THE PIPES
    output logic                     take_ok_o,        // L2: idle, older stores drained
    input  logic      [LD_PIPES-1:0] take_valid_i,     // L3
    input  lq_idx_t   [LD_PIPES-1:0] take_lq_idx_i,
    input  rob_idx_t  [LD_PIPES-1:0] take_rob_idx_i,
    input  pa_t       [LD_PIPES-1:0] take_pa_i,
    input  lcr_size_e [LD_PIPES-1:0] take_size_i,
    output logic                     load_done_o,      // response held for the load below
    output lq_idx_t                  load_lq_idx_o,
    output rob_idx_t                 load_rob_idx_o,
    output xword_t                   load_data_o,      // load-relative bytes
    output logic                     load_denied_o,
    input  logic      [LD_PIPES-1:0] release_i,        // L3 of the completing pass
    input  logic                     stores_drained_i,

    // NON-SPECULATIVE REQUEST
    output logic     nonspec_req_o,
    output rob_idx_t nonspec_rob_idx_o,
    input  logic     nonspec_gnt_i,

    // UNCACHED STORE AT THE ROB HEAD
    input  logic      io_st_valid_i,
    output logic      io_st_ready_o,    // put answered, held until io_st_ack_i
    output logic      io_st_denied_o,
    input  logic      io_st_ack_i,
    input  rob_idx_t  io_st_rob_idx_i,
    input  pa_t       io_st_pa_i,
    input  lcr_size_e io_st_size_i,
    input  xword_t    io_st_data_i,
    input  logic      io_st_poison_i,
    input  logic      csb_idle_i,       // CSB empty and drain idle

    // ACQUIRE AND RESPONSE
    output logic        acq_valid_o,
    input  logic        acq_ready_i,
    output lcr_acq_t    acq_o,
    input  logic        gnt_valid_i,  // source 16 response taken this cycle
    input  lcr_gnt_op_e gnt_op_i,
    input  xword_t      gnt_data_i,
    input  logic        gnt_denied_i
);

  `include "lcr_assert.svh"

  localparam int unsigned PIPE_W = $clog2(LD_PIPES);

  typedef enum logic [2:0] {
    STATE_IDLE          = 3'd0,
    STATE_REQUEST       = 3'd1,  // nonspec_req_o up, waiting for the grant
    STATE_LOAD_ACQUIRE  = 3'd2,
    STATE_LOAD_WAIT     = 3'd3,
    STATE_LOAD_DONE     = 3'd4,  // response held until the completing pass
    STATE_STORE_ACQUIRE = 3'd5,
    STATE_STORE_WAIT    = 3'd6,
    STATE_STORE_DONE    = 3'd7   // io_st_ready_o until the SQ takes the answer
  } state_e;

  logic store_request_q;  // the request in STATE_REQUEST is for a store

  state_e state_q;
  state_e state_d;
  lq_idx_t lq_idx_q;
  rob_idx_t rob_idx_q;
  pa_t pa_q;
  lcr_size_e size_q;
  xword_t data_q;  // put data, then get response
  logic denied_q;
  logic poison_q;

  // LOAD TAKE
  logic take_any;
  logic [PIPE_W-1:0] take_pipe;
  logic load_kill;
  logic store_kill;
  logic store_start;

  always_comb begin
    take_any  = |take_valid_i;
    take_pipe = '0;
    for (int pipe = LD_PIPES - 1; pipe >= 0; pipe--) begin
      if (take_valid_i[pipe]) begin
        take_pipe = PIPE_W'(pipe);
      end
    end
  end

  // A flush drops the held load only before its grant, because the ROB may not flush it afterwards.
  assign load_kill   = flush_valid_i && rob_at_or_younger(rob_idx_q, flush_rob_idx_i, rob_head_i);
  // The SQ still offers a store in the cycle of the flush that kills it, so that flush blocks the start. The
  // store offered is the ROB head, which only a flush from the head kills, so the compare takes no SQ read.
  assign store_kill  = flush_valid_i && flush_rob_idx_i == rob_head_i;
  assign store_start = state_q == STATE_IDLE && !take_any && io_st_valid_i && !store_kill;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    case (state_q)
      STATE_IDLE: begin
        if (take_any || store_start) begin
          state_d = STATE_REQUEST;
        end
      end
      STATE_REQUEST: begin
        if (load_kill || (store_request_q && !io_st_valid_i)) begin
          state_d = STATE_IDLE;
        end else if (nonspec_gnt_i) begin
          state_d = store_request_q ? STATE_STORE_ACQUIRE : STATE_LOAD_ACQUIRE;
        end
      end
      STATE_LOAD_ACQUIRE: begin
        if (acq_ready_i) begin
          state_d = STATE_LOAD_WAIT;
        end
      end
      STATE_LOAD_WAIT: begin
        if (gnt_valid_i) begin
          state_d = STATE_LOAD_DONE;
        end
      end
      STATE_LOAD_DONE: begin
        if (|release_i) begin
          state_d = STATE_IDLE;
        end
      end
      STATE_STORE_ACQUIRE: begin
        if (acq_ready_i) begin
          state_d = STATE_STORE_WAIT;
        end
      end
      STATE_STORE_WAIT: begin
        if (gnt_valid_i) begin
          state_d = STATE_STORE_DONE;
        end
      end
      STATE_STORE_DONE: begin
        if (io_st_ack_i) begin
          state_d = STATE_IDLE;
        end
      end
      default: state_d = STATE_IDLE;
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= STATE_IDLE;
      store_request_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == STATE_IDLE) begin
        store_request_q <= store_start;
      end
    end
  end

  // Payload left unreset, the state guards it
  // The starts and grants are exclusive, so each register takes one enable and a two-way select, which
  // leaves no x default for synthesis to fill.
  logic take_start;
  logic load_grant;

  assign take_start = state_q == STATE_IDLE && take_any;
  assign load_grant = state_q == STATE_LOAD_WAIT && gnt_valid_i;

  always_ff @(posedge clk_i) begin
    if (take_start) begin
      lq_idx_q <= take_lq_idx_i[take_pipe];
    end
    if (take_start || store_start) begin
      rob_idx_q <= take_start ? take_rob_idx_i[take_pipe] : io_st_rob_idx_i;
      pa_q      <= take_start ? take_pa_i[take_pipe] : io_st_pa_i;
      size_q    <= take_start ? take_size_i[take_pipe] : io_st_size_i;
    end
    if (store_start) begin
      poison_q <= io_st_poison_i;
    end
    if (take_start || store_start || load_grant) begin
      data_q <= load_grant ? gnt_data_i : (store_start ? io_st_data_i : '0);
    end
    if ((state_q == STATE_STORE_WAIT || state_q == STATE_LOAD_WAIT) && gnt_valid_i) begin
      denied_q <= gnt_denied_i;
    end
  end

  // OUTPUTS
  assign take_ok_o = state_q == STATE_IDLE && stores_drained_i;

  assign load_done_o = state_q == STATE_LOAD_DONE;
  assign load_lq_idx_o = lq_idx_q;
  assign load_rob_idx_o = rob_idx_q;
  assign load_data_o = data_q;
  assign load_denied_o = denied_q;

  assign nonspec_req_o = state_q == STATE_REQUEST;
  assign nonspec_rob_idx_o = rob_idx_q;

  assign io_st_ready_o = state_q == STATE_STORE_DONE;
  assign io_st_denied_o = denied_q;

  assign acq_valid_o = state_q == STATE_LOAD_ACQUIRE || state_q == STATE_STORE_ACQUIRE;

  always_comb begin
    acq_o         = '0;
    acq_o.op      = state_q == STATE_STORE_ACQUIRE ? ACQ_PUT : ACQ_GET;
    acq_o.source  = SOURCE_UNCACHED;
    acq_o.addr    = pa_q;
    acq_o.size    = size_q;
    acq_o.data    = state_q == STATE_STORE_ACQUIRE ? data_q : '0;
    acq_o.corrupt = state_q == STATE_STORE_ACQUIRE && poison_q;
  end

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  logic waiting_response;
  logic load_granted;
  logic [PA_W-1:0] size_mask;

  assign waiting_response = state_q == STATE_LOAD_WAIT || state_q == STATE_STORE_WAIT;
  assign load_granted = state_q inside {STATE_LOAD_ACQUIRE, STATE_LOAD_WAIT, STATE_LOAD_DONE,
                                        STATE_STORE_ACQUIRE, STATE_STORE_WAIT};
  assign size_mask = PA_W'((1 << acq_o.size) - 1);
`endif

  `LCR_ASSERT_KNOWN(a_state_known, state_q)
  `LCR_ASSERT_KNOWN(a_outputs_known, {take_ok_o, load_done_o, nonspec_req_o, io_st_ready_o,
                                      acq_valid_o})
  `LCR_ASSERT_KNOWN(a_take_known, take_valid_i)
  `LCR_ASSERT_KNOWN(a_acq_known, acq_valid_o ? acq_o : '0)
  `LCR_ASSERT_ONEHOT0(a_one_take, take_valid_i)
  `LCR_ASSERT(a_take_when_idle, take_any |-> state_q == STATE_IDLE)
  `LCR_ASSERT(a_take_at_head, take_any |-> take_rob_idx_i[take_pipe] == rob_head_i)
  `LCR_ASSERT(a_take_without_store, take_any |-> !io_st_valid_i)
  `LCR_ASSERT(a_take_live, take_any |-> !(flush_valid_i && rob_at_or_younger(
                           take_rob_idx_i[take_pipe], flush_rob_idx_i, rob_head_i)))
  `LCR_ASSERT(a_store_at_head, io_st_valid_i |-> io_st_rob_idx_i == rob_head_i)
  `LCR_ASSERT(a_access_aligned, acq_valid_o |-> (acq_o.addr & size_mask) == '0)

  // Non-speculative handshake
  `LCR_ASSERT(a_nonspec_held,
              nonspec_req_o && !nonspec_gnt_i && !load_kill |=> nonspec_req_o && $stable
              (nonspec_rob_idx_o))
  `LCR_ASSERT(a_no_flush_after_grant, load_granted |-> !load_kill)
  `LCR_ASSERT(
      a_no_request_after_kill,
      (nonspec_req_o && load_kill) || (state_q == STATE_IDLE && io_st_valid_i && store_kill) |=> !nonspec_req_o)

  // Acquire and response
  `LCR_ASSERT_HANDSHAKE(a_acq, acq_valid_o, acq_ready_i, acq_o)
  `LCR_ASSERT(a_response_expected, gnt_valid_i |-> waiting_response)
  `LCR_ASSERT(a_get_response, gnt_valid_i && state_q == STATE_LOAD_WAIT |-> gnt_op_i == GNT_DATA)
  `LCR_ASSERT(a_put_response, gnt_valid_i && state_q == STATE_STORE_WAIT |-> gnt_op_i == GNT_PUTACK)
  `LCR_ASSERT(a_release_when_done, |release_i |-> state_q == STATE_LOAD_DONE)

  // Store side: the SQ offers only after every older store has left the CSB, and holds the
  // store at its head until this unit answers.
  `LCR_ASSERT(a_put_after_drain, io_st_valid_i |-> csb_idle_i)
  `LCR_ASSERT(
      a_store_held,
      state_q inside {STATE_STORE_ACQUIRE, STATE_STORE_WAIT, STATE_STORE_DONE} |-> io_st_valid_i && io_st_pa_i == pa_q)

  `LCR_COVER(c_load_granted, nonspec_req_o && nonspec_gnt_i)
  `LCR_COVER(c_load_flushed, nonspec_req_o && load_kill)
  `LCR_COVER(c_flush_meets_grant, nonspec_req_o && load_kill && nonspec_gnt_i)
  `LCR_COVER(c_get_denied, gnt_valid_i && state_q == STATE_LOAD_WAIT && gnt_denied_i)
  `LCR_COVER(c_acquire_stalled, acq_valid_o && !acq_ready_i)
  `LCR_COVER(c_put, acq_valid_o && acq_ready_i && acq_o.op == ACQ_PUT)
  `LCR_COVER(c_get, acq_valid_o && acq_ready_i && acq_o.op == ACQ_GET)
  `LCR_COVER(c_poisoned_put, acq_valid_o && acq_ready_i && acq_o.corrupt)
  `LCR_COVER(c_put_denied, gnt_valid_i && state_q == STATE_STORE_WAIT && gnt_denied_i)
  `LCR_COVER(c_store_flushed, nonspec_req_o && store_request_q && load_kill)
  `LCR_COVER(c_store_start_flushed,
             state_q == STATE_IDLE && !take_any && io_st_valid_i && store_kill)
  `LCR_COVER(c_answer_waits, io_st_ready_o && !io_st_ack_i)

endmodule
