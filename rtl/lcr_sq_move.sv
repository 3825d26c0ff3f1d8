// Store queue head pointer and the move of committed entries into the committed store buffer.
module lcr_sq_move
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ENTRY STATE
    input logic   [SQ_DEPTH-1:0]                  valid_i,
    input logic   [SQ_DEPTH-1:0]                  committed_i,
    input logic   [SQ_DEPTH-1:0]                  commit_now_i,
    input logic   [SQ_DEPTH-1:0]                  is_store_i,
    input logic   [SQ_DEPTH-1:0]                  io_i,
    input logic   [SQ_DEPTH-1:0]                  barrier_i,
    input logic   [SQ_DEPTH-1:0]                  high_valid_i,
    input logic   [SQ_DEPTH-1:0][LINE_ADDR_W-1:0] line_i,
    input logic   [SQ_DEPTH-1:0][ LINE_BYTES-1:0] mask_i,
    input logic   [SQ_DEPTH-1:0][            2:0] rotate_i,      // PA[2:0] of the store
    input logic   [SQ_DEPTH-1:0][LINE_ADDR_W-1:0] high_line_i,
    input logic   [SQ_DEPTH-1:0][     XLEN/8-1:0] high_mask_i,
    input xword_t [SQ_DEPTH-1:0]                  data_i,
    input logic   [SQ_DEPTH-1:0]                  poison_i,

    // FIELD WRITES OF THIS CYCLE
    input logic                      addr_wr_low_i,
    input logic                      addr_wr_high_i,
    input sq_idx_t                   addr_wr_idx_i,
    input logic    [LINE_ADDR_W-1:0] addr_wr_line_i,
    input logic    [            2:0] addr_wr_rotate_i,
    input logic    [ LINE_BYTES-1:0] addr_wr_mask_i,
    input logic    [     XLEN/8-1:0] addr_wr_high_mask_i,
    input logic                      data_wr_i,
    input sq_idx_t                   data_wr_idx_i,
    input xword_t                    data_wr_data_i,
    input logic                      data_wr_poison_i,

    // HEAD
    output sq_idx_t                head_o,
    output sq_idx_t                new_head_o,    // head after this cycle's leave
    output logic                   head_leave_o,
    output logic                   head_ready_o,  // committed entry at the head
    output logic    [SQ_DEPTH-1:0] above_head_o,  // entries at or above the head, registered

    // MOVE INTO THE CSB
    output logic                        csb_wr_valid_o,
    input  logic                        csb_wr_ready_i,
    output logic                        csb_wr_barrier_o,
    output logic      [LINE_ADDR_W-1:0] csb_wr_line_o,
    output logic      [ LINE_BYTES-1:0] csb_wr_mask_o,
    output csb_word_t                   csb_wr_word_o,
    output logic                        csb_wr_poison_o,
    output logic                        csb_wr_after_o,

    // LEAVE WAKE
    output logic    wake_sq_leave_valid_o,
    output sq_idx_t wake_sq_leave_idx_o
);

  `include "lcr_assert.svh"

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;

  // Index plus a small count, modulo the depth
  function automatic sq_idx_t idx_add(sq_idx_t idx, logic [2:0] count);
    logic [SQ_IDX_W:0] sum;
    sum = {1'b0, idx} + (SQ_IDX_W + 1)'(count);
    return (sum >= (SQ_IDX_W + 1)'(SQ_DEPTH)) ? SQ_IDX_W'(sum - (SQ_IDX_W + 1)'(SQ_DEPTH)) :
        SQ_IDX_W'(sum);
  endfunction

  // READ VIEW
  // Entries read by index are padded with zero slots to a power of two, so an index past the last entry
  // reads zero in simulation and in the netlist alike.
  localparam int unsigned SQ_SLOTS = 1 << SQ_IDX_W;

  typedef struct packed {
    logic ready;
    logic is_store;
    logic io;
    logic barrier;
    logic high_valid;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_BYTES-1:0] mask;
    logic [2:0] rotate;
    logic [LINE_ADDR_W-1:0] high_line;
    logic [XLEN/8-1:0] high_mask;
    xword_t data;
    logic poison;
  } head_view_t;

  head_view_t [SQ_SLOTS-1:0] view;

  always_comb begin
    for (int e = SQ_DEPTH; e < SQ_SLOTS; e++) begin
      view[e] = '0;
    end
    for (int e = 0; e < SQ_DEPTH; e++) begin
      view[e].ready      = valid_i[e] && (committed_i[e] || commit_now_i[e]);
      view[e].is_store   = is_store_i[e];
      view[e].io         = io_i[e];
      view[e].barrier    = barrier_i[e];
      view[e].high_valid = high_valid_i[e];
      view[e].line       = line_i[e];
      view[e].mask       = mask_i[e];
      view[e].rotate     = rotate_i[e];
      view[e].high_line  = high_line_i[e];
      view[e].high_mask  = high_mask_i[e];
      view[e].data       = data_i[e];
      view[e].poison     = poison_i[e];
    end
  end

  // HEAD POINTER
  sq_idx_t head_q, head_d;
  sq_idx_t head_next_q;  // head + 1
  entry_vec_t above_head_q, above_head_d;
  logic head_leave;

  // HEAD COPY
  // The move reads the head entry's readiness, line, bytes and data from copies loaded a cycle ahead, so the
  // CSB's line compare and entry pick start at flops instead of behind the 48-entry read.
  logic head_ready_q, head_ready_d;
  logic [LINE_ADDR_W-1:0] head_line_q, head_line_d;
  logic [LINE_ADDR_W-1:0] head_high_line_q, head_high_line_d;
  logic [LINE_BYTES-1:0] head_mask_q, head_mask_d;
  logic [XLEN/8-1:0] head_high_mask_q, head_high_mask_d;
  xword_t head_data_q, head_data_d;
  logic [2:0] head_rotate_q, head_rotate_d;
  logic head_poison_q, head_poison_d;

  logic head_stay_addr_low;
  logic head_stay_addr_high;
  logic head_stay_data;
  logic head_next_addr_low;
  logic head_next_addr_high;
  logic head_next_data;

  assign head_stay_addr_low  = addr_wr_low_i && addr_wr_idx_i == head_q;
  assign head_stay_addr_high = addr_wr_high_i && addr_wr_idx_i == head_q;
  assign head_stay_data      = data_wr_i && data_wr_idx_i == head_q;
  assign head_next_addr_low  = addr_wr_low_i && addr_wr_idx_i == head_next_q;
  assign head_next_addr_high = addr_wr_high_i && addr_wr_idx_i == head_next_q;
  assign head_next_data      = data_wr_i && data_wr_idx_i == head_next_q;

  // Stay: the copies with this cycle's writes to the head entry. Leave: the next entry with its writes.
  always_comb begin
    if (head_leave) begin
      head_ready_d     = view[head_next_q].ready;
      head_line_d      = view[head_next_q].line;
      head_mask_d      = view[head_next_q].mask;
      head_rotate_d    = view[head_next_q].rotate;
      head_high_line_d = view[head_next_q].high_line;
      head_high_mask_d = view[head_next_q].high_mask;
      head_data_d      = view[head_next_q].data;
      head_poison_d    = view[head_next_q].poison;
    end else begin
      head_ready_d     = view[head_q].ready;
      head_line_d      = head_line_q;
      head_mask_d      = head_mask_q;
      head_rotate_d    = head_rotate_q;
      head_high_line_d = head_high_line_q;
      head_high_mask_d = head_high_mask_q;
      head_data_d      = head_data_q;
      head_poison_d    = head_poison_q;
    end

    if (head_leave ? head_next_addr_low : head_stay_addr_low) begin
      head_line_d   = addr_wr_line_i;
      head_mask_d   = addr_wr_mask_i;
      head_rotate_d = addr_wr_rotate_i;
    end
    if (head_leave ? head_next_addr_high : head_stay_addr_high) begin
      head_high_line_d = addr_wr_line_i;
      head_high_mask_d = addr_wr_high_mask_i;
    end
    if (head_leave ? head_next_data : head_stay_data) begin
      head_data_d   = data_wr_data_i;
      head_poison_d = data_wr_poison_i;
    end
  end

  // The searches take the head as a mask, so that the head pointer does not fan out into 48 compares on
  // their path. A leaving head clears its own bit, and the step from the last entry sets every bit.
  always_comb begin
    head_d = head_leave ? idx_add(head_q, 3'd1) : head_q;
    above_head_d = above_head_q;
    if (head_leave) begin
      above_head_d = head_q == SQ_IDX_W'(SQ_DEPTH - 1) ? '1 : above_head_q & ~(entry_vec_t'(1) << head_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      head_next_q  <= SQ_IDX_W'(1);
      head_ready_q <= 1'b0;
      above_head_q <= '1;
    end else begin
      head_q       <= head_d;
      head_next_q  <= idx_add(head_d, 3'd1);
      head_ready_q <= head_ready_d;
      above_head_q <= above_head_d;
    end
  end

  always_ff @(posedge clk_i) begin
    head_line_q      <= head_line_d;
    head_mask_q      <= head_mask_d;
    head_rotate_q    <= head_rotate_d;
    head_high_line_q <= head_high_line_d;
    head_high_mask_q <= head_high_mask_d;
    head_data_q      <= head_data_d;
    head_poison_q    <= head_poison_d;
  end

  // KIND COPIES
  // The head entry's kind bits are copied the same way. They are set at dispatch and by the address
  // writes, which all come before the entry commits, so a copy read from the entry a cycle ahead is
  // exact whenever the head is ready, and every use is gated by that. The I/O bit is written for
  // stores only and is read only for them.
  logic head_store_q;
  logic head_io_q;
  logic head_barrier_q;
  logic head_split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_store_q   <= 1'b0;
      head_io_q      <= 1'b0;
      head_barrier_q <= 1'b0;
      head_split_q   <= 1'b0;
    end else begin
      head_store_q   <= head_leave ? view[head_next_q].is_store : view[head_q].is_store;
      head_io_q      <= head_leave ? view[head_next_q].io : view[head_q].io;
      head_barrier_q <= head_leave ? view[head_next_q].barrier : view[head_q].barrier;
      head_split_q   <= head_leave ? view[head_next_q].high_valid : view[head_q].high_valid;
    end
  end

  // MOVE
  logic   high_moved_q;  // the head entry's low half has entered the CSB
  logic   high_moved_d;
  logic   head_high;  // the high half of the head entry is moving
  xword_t head_word;

  assign head_high = head_split_q && high_moved_q;

  // Rotate the store bytes onto their lanes within an 8-byte word, so the CSB can place them by mask alone.
  always_comb begin
    for (int lane = 0; lane < XLEN / 8; lane++) begin
      logic [2:0] source;
      source = 3'(lane) - head_rotate_q;
      head_word[8*lane+:8] = head_data_q[8*source+:8];
    end
  end

  assign csb_wr_valid_o = head_ready_q && ((head_store_q && !head_io_q) || head_barrier_q);
  assign csb_wr_barrier_o = head_barrier_q;
  assign csb_wr_line_o = head_high ? head_high_line_q : head_line_q;
  assign csb_wr_mask_o    = !head_store_q ? '0 :
      (head_high ? LINE_BYTES'(head_high_mask_q) : head_mask_q);
  assign csb_wr_word_o = {(CSB_WR_BYTES / (XLEN / 8)) {head_word}};
  assign csb_wr_poison_o = head_poison_q;
  assign csb_wr_after_o = head_high;

  always_comb begin
    head_leave = 1'b0;
    if (head_ready_q) begin
      if (csb_wr_valid_o) begin
        head_leave = csb_wr_ready_i && (!head_split_q || head_high);
      end else begin
        head_leave = 1'b1;
      end
    end
  end

  assign high_moved_d = head_leave ? 1'b0 :
      (high_moved_q || (head_split_q && csb_wr_valid_o && csb_wr_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_moved_q <= 1'b0;
    end else begin
      high_moved_q <= high_moved_d;
    end
  end

  assign head_o       = head_q;
  assign new_head_o   = head_d;
  assign head_leave_o = head_leave;
  assign head_ready_o = head_ready_q;
  assign above_head_o = above_head_q;

  // LEAVE WAKE
  logic leave_wake_q;
  sq_idx_t leave_wake_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leave_wake_q <= 1'b0;
    end else begin
      leave_wake_q <= head_leave;
    end
  end

  always_ff @(posedge clk_i) begin
    leave_wake_idx_q <= head_q;
  end

  assign wake_sq_leave_valid_o = leave_wake_q;
  assign wake_sq_leave_idx_o   = leave_wake_idx_q;

  // ASSERTIONS
  `LCR_ASSERT(SqHeadInRange, 32'(head_q) < SQ_DEPTH)
  `LCR_ASSERT(SqHeadReadyCopy, head_ready_q == (valid_i[head_q] && committed_i[head_q]))
  `LCR_ASSERT(SqHeadNextCopy, head_next_q == idx_add(head_q, 3'd1))
  `LCR_ASSERT(
      SqHeadKindCopy,
      head_ready_q |-> head_store_q == is_store_i[head_q] && head_barrier_q == barrier_i[head_q] && head_split_q == high_valid_i[head_q] && (!head_store_q || head_io_q == io_i[head_q]))
`ifndef LCR_SYNTHESIS
  logic head_copy_low_ok;
  logic head_copy_high_ok;

  assign head_copy_low_ok = head_line_q == line_i[head_q] && head_mask_q == mask_i[head_q] &&
      head_rotate_q == rotate_i[head_q] && head_data_q == data_i[head_q] &&
      head_poison_q == poison_i[head_q];
  assign head_copy_high_ok = head_high_line_q == high_line_i[head_q] &&
      head_high_mask_q == high_mask_i[head_q];

  `LCR_ASSERT(SqHeadCopy, head_ready_q && is_store_i[head_q] |-> head_copy_low_ok)
  `LCR_ASSERT(SqHeadHighCopy,
              head_ready_q && is_store_i[head_q] && high_valid_i[head_q] |-> head_copy_high_ok)
`endif
  `LCR_COVER(SqSplitMove, head_ready_q && head_high && csb_wr_valid_o && csb_wr_ready_i)
  `LCR_ASSERT_HANDSHAKE(SqCsbWr, csb_wr_valid_o, csb_wr_ready_i, {csb_wr_barrier_o, csb_wr_line_o,
                                                                  csb_wr_mask_o, csb_wr_word_o,
                                                                  csb_wr_poison_o})
  `LCR_COVER(SqBarrierMove, head_leave && head_barrier_q)

endmodule
