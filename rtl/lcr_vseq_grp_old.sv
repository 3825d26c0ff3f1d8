// Register reader of the group engine, with its old-row queue and the merge of old bytes into a row.
module lcr_vseq_grp_old
  import lcr_pkg::*;
  import lcr_vseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CONTEXT THAT THE READER SERVES
    input  logic               target_valid_i,
    input  logic [VSLOT_W-1:0] target_slot_i,
    input  logic               target_mask_ok_i,
    input  logic [ VREG_W-1:0] target_vmask_i,
    input  logic [ VREG_W-1:0] target_vd_old_i,
    input  logic [        3:0] target_row_i,      // next row of the context
    input  logic [  VLENB-1:0] target_act_i,      // active bytes of that row
    output logic               row_step_o,        // the register's row is read or needs none
    output logic               reader_valid_o,
    output logic [VSLOT_W-1:0] reader_slot_o,
    input  logic               flush_i,           // the engine rewinds
    input  logic [ VSLOTS-1:0] dead_slots_i,

    // VRF READ, while the element sequencer leaves the port alone
    input logic rd_allow_i,
    input logic [(1<<VREG_W)-1:0] reg_pending_i,  // registers an older load has still to write
    output logic vrf_rd_valid_o,
    input logic vrf_rd_ready_i,
    output lcr_vrf_rd_req_t vrf_rd_o,
    input logic vrf_rd_rsp_valid_i,
    input logic [VLEN-1:0] vrf_rd_rsp_data_i,

    // MASK ANSWER
    output logic              mask_use_o,  // the answer is the mask, still wanted
    output logic [VREG_W-1:0] mask_reg_o,

    // ROW MERGE
    input  logic [VSLOT_W-1:0] merge_slot_i,
    input  logic [        2:0] merge_row_i,
    input  logic [   VLEN-1:0] merge_data_i,
    input  logic               merge_take_i,  // the row is written, its entry and older ones go
    output logic               old_found_o,
    output logic               old_ready_o,   // found with its data
    output logic [   VLEN-1:0] merged_o,

    output logic busy_o
);

  `include "lcr_assert.svh"

  localparam int unsigned OLD_DEPTH = 8;
  localparam int unsigned OLD_W = 3;

  typedef logic [OLD_W:0] old_ptr_t;  // with a wrap bit

  // OLD ROWS
  // Rows of vd_old that a row write needs, read ahead in row order
  logic [OLD_DEPTH-1:0] old_dead_q, old_dead_d;
  logic [OLD_DEPTH-1:0] old_arrived_q, old_arrived_d;
  logic [OLD_DEPTH-1:0][VSLOT_W-1:0] old_slot_q;
  logic [OLD_DEPTH-1:0][2:0] old_row_q;
  logic [OLD_DEPTH-1:0][VLENB-1:0] old_act_q;
  logic [OLD_DEPTH-1:0][VLEN-1:0] old_data_q;
  old_ptr_t old_head_q, old_head_d;
  old_ptr_t old_tail_q, old_tail_d;
  old_ptr_t old_arrive_q, old_arrive_d;
  logic [OLD_DEPTH-1:0] old_valid;
  old_ptr_t old_count;

  assign old_count = old_tail_q - old_head_q;

  always_comb begin
    for (int e = 0; e < OLD_DEPTH; e++) begin
      old_valid[e] = OLD_W'(e) - old_head_q[OLD_W-1:0] < OLD_W'(old_count) ||
          old_count == old_ptr_t'(OLD_DEPTH);
    end
  end

  // Inactive bytes come from the row's old entry, and every entry up to it is freed.
  logic [OLD_W-1:0] old_match;
  logic old_found;
  logic [VLEN-1:0] merged;

  always_comb begin
    old_found = 1'b0;
    old_match = '0;
    for (int e = 0; e < OLD_DEPTH; e++) begin
      if (old_valid[e] && !old_dead_q[e] && old_slot_q[e] == merge_slot_i &&
          old_row_q[e] == merge_row_i) begin
        old_found = 1'b1;
        old_match = OLD_W'(e);
      end
    end
    merged = merge_data_i;
    for (int b = 0; b < VLENB; b++) begin
      if (!old_act_q[old_match][b]) begin
        merged[8*b+:8] = old_data_q[old_match][8*b+:8];
      end
    end
  end

  assign old_found_o = old_found;
  assign old_ready_o = old_found && old_arrived_q[old_match];
  assign merged_o = merged;

  // REGISTER READER
  // The port is driven by the request register, with a second register behind it. A request is asked for
  // whenever the second one is empty, so that the port's ready only moves the two and stays off the reader.
  // The issue context's rows go first, then the next context's.
  logic rd_valid_q;
  logic [VREG_W-1:0] rd_reg_q;
  logic rd_next_valid_q;
  logic [VREG_W-1:0] rd_next_reg_q;
  logic rd_move;
  logic rd_ask;
  logic [VREG_W-1:0] rd_ask_reg;
  logic rd_free;
  logic mask_pend_q, mask_pend_d;
  logic [VREG_W-1:0] mask_reg_q;
  old_ptr_t mask_before_q, mask_before_d;  // row answers still due ahead of the mask
  logic [VSLOT_W-1:0] mask_slot_q;
  logic mask_dead_q, mask_dead_d;  // the asking operation was killed or lost its start
  logic rsp_mask;
  logic rsp_row;

  assign rd_move  = !rd_valid_q || vrf_rd_ready_i;
  assign rd_free  = !rd_next_valid_q && rd_allow_i;
  assign rsp_mask = vrf_rd_rsp_valid_i && mask_pend_q && mask_before_q == '0;
  assign rsp_row  = vrf_rd_rsp_valid_i && !rsp_mask;

  logic ask_mask;
  logic ask_row;
  logic pass_row;

  // READER REGISTER
  // R0 writes the next row here, and R1 reads it or passes it from these flops alone, so the old-row queue
  // is written from flops.
  logic reader_valid_q, reader_valid_d;
  logic [VSLOT_W-1:0] reader_slot_q;
  logic [2:0] reader_row_q;
  logic [VLENB-1:0] reader_act_q;
  logic [VREG_W-1:0] reader_reg_q;
  logic reader_leave;
  logic reader_load;

  assign pass_row = reader_valid_q && reader_act_q == '1;
  assign ask_row = reader_valid_q && !pass_row && rd_free && old_count != old_ptr_t'(OLD_DEPTH) &&
      !reg_pending_i[reader_reg_q];
  assign reader_leave = pass_row || ask_row;
  assign reader_load = target_valid_i && target_mask_ok_i && (!reader_valid_q || reader_leave) &&
      !flush_i && !dead_slots_i[target_slot_i];

  // A mask read waits behind a row that R1 reads in the same cycle.
  assign ask_mask = target_valid_i && !target_mask_ok_i && !mask_pend_q && rd_free && !ask_row &&
      !reg_pending_i[target_vmask_i];

  always_comb begin
    reader_valid_d = reader_valid_q && !reader_leave;
    if (flush_i || dead_slots_i[reader_slot_q]) begin
      reader_valid_d = 1'b0;
    end
    if (reader_load) begin
      reader_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reader_valid_q <= 1'b0;
    end else begin
      reader_valid_q <= reader_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reader_load) begin
      reader_slot_q <= target_slot_i;
      reader_row_q  <= target_row_i[2:0];
      reader_act_q  <= target_act_i;
      reader_reg_q  <= target_vd_old_i + VREG_W'(target_row_i);
    end
  end

  assign row_step_o = reader_leave;
  assign reader_valid_o = reader_valid_q;
  assign reader_slot_o = reader_slot_q;

  assign rd_ask = ask_mask || ask_row;
  assign rd_ask_reg = ask_mask ? target_vmask_i : reader_reg_q;

  // REQUEST REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q      <= 1'b0;
      rd_next_valid_q <= 1'b0;
    end else begin
      rd_valid_q      <= rd_move ? rd_next_valid_q || rd_ask : 1'b1;
      rd_next_valid_q <= !rd_move && (rd_next_valid_q || rd_ask);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_move) begin
      rd_reg_q <= rd_next_valid_q ? rd_next_reg_q : rd_ask_reg;
    end
    if (!rd_move && !rd_next_valid_q) begin
      rd_next_reg_q <= rd_ask_reg;
    end
    if (ask_mask) begin
      mask_reg_q  <= target_vmask_i;
      mask_slot_q <= target_slot_i;
    end
  end

  assign vrf_rd_valid_o = rd_valid_q;
  assign vrf_rd_o.vreg  = rd_reg_q;

  assign mask_use_o     = rsp_mask && !mask_dead_q;
  assign mask_reg_o     = mask_reg_q;

  // QUEUE
  logic [OLD_W-1:0] match_distance;

  assign match_distance = old_match - old_head_q[OLD_W-1:0];

  always_comb begin
    old_dead_d    = old_dead_q;
    old_arrived_d = old_arrived_q;
    old_head_d    = old_head_q;
    old_tail_d    = old_tail_q;
    old_arrive_d  = old_arrive_q;
    mask_pend_d   = mask_pend_q;
    mask_before_d = mask_before_q;
    mask_dead_d   = mask_dead_q || (mask_pend_q && dead_slots_i[mask_slot_q]);

    for (int e = 0; e < OLD_DEPTH; e++) begin
      if (old_valid[e] && dead_slots_i[old_slot_q[e]]) begin
        old_dead_d[e] = 1'b1;
      end
    end

    if (rsp_row) begin
      old_arrived_d[old_arrive_q[OLD_W-1:0]] = 1'b1;
      old_arrive_d = old_arrive_q + 1'b1;
      if (mask_pend_q) begin
        mask_before_d = mask_before_q - 1'b1;
      end
    end
    if (rsp_mask) begin
      mask_pend_d = 1'b0;
      mask_dead_d = 1'b0;
    end

    // A row write frees its entry and the dead ones ahead of it. Dead entries at the head go once answered.
    if (merge_take_i) begin
      old_head_d = old_head_q + old_ptr_t'(match_distance) + 1'b1;
    end else if (old_count != '0 && old_dead_q[old_head_q[OLD_W-1:0]] &&
                 old_arrived_q[old_head_q[OLD_W-1:0]]) begin
      old_head_d = old_head_q + 1'b1;
    end

    if (ask_row) begin
      old_dead_d[old_tail_q[OLD_W-1:0]] = dead_slots_i[reader_slot_q];
      old_arrived_d[old_tail_q[OLD_W-1:0]] = 1'b0;
      old_tail_d = old_tail_q + 1'b1;
    end
    if (ask_mask) begin
      mask_pend_d   = 1'b1;
      mask_before_d = old_tail_q - old_arrive_d;
      mask_dead_d   = dead_slots_i[target_slot_i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (ask_row) begin
      old_slot_q[old_tail_q[OLD_W-1:0]] <= reader_slot_q;
      old_row_q[old_tail_q[OLD_W-1:0]]  <= reader_row_q;
      old_act_q[old_tail_q[OLD_W-1:0]]  <= reader_act_q;
    end
    if (rsp_row) begin
      old_data_q[old_arrive_q[OLD_W-1:0]] <= vrf_rd_rsp_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_dead_q    <= '0;
      old_arrived_q <= '0;
      old_head_q    <= '0;
      old_tail_q    <= '0;
      old_arrive_q  <= '0;
      mask_pend_q   <= 1'b0;
      mask_before_q <= '0;
      mask_dead_q   <= 1'b0;
    end else begin
      old_dead_q    <= old_dead_d;
      old_arrived_q <= old_arrived_d;
      old_head_q    <= old_head_d;
      old_tail_q    <= old_tail_d;
      old_arrive_q  <= old_arrive_d;
      mask_pend_q   <= mask_pend_d;
      mask_before_q <= mask_before_d;
      mask_dead_q   <= mask_dead_d;
    end
  end

  assign busy_o = rd_valid_q || rd_next_valid_q || reader_valid_q || mask_pend_q || old_count != '0;

  // ASSERTIONS
  `LCR_ASSERT(a_merge_has_old, merge_take_i |-> old_ready_o)
  `LCR_ASSERT(a_old_bounded, old_count <= old_ptr_t'(OLD_DEPTH))
  `LCR_ASSERT(a_old_answers_asked, rsp_row |-> old_arrive_q != old_tail_q)
  `LCR_ASSERT(a_reader_alone, rd_valid_q || rd_next_valid_q |-> rd_allow_i)
  `LCR_ASSERT(a_next_behind_port, rd_next_valid_q |-> rd_valid_q)
  `LCR_ASSERT_HANDSHAKE(a_vrf_rd, vrf_rd_valid_o, vrf_rd_ready_i, vrf_rd_o)

  `LCR_ASSERT(a_reader_alone_request, !(ask_mask && ask_row))
  `LCR_COVER(c_merge, merge_take_i)
  `LCR_COVER(c_reader_waits, reader_valid_q && !reader_leave)
  `LCR_COVER(c_reader_flushed, reader_valid_q && flush_i)
  `LCR_COVER(c_mask_read, rsp_mask)

endmodule
