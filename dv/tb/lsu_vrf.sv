// Vector register file model: reads answered in order after random delays, byte-enabled writes.
module lsu_vrf
  import lcr_pkg::*;
  import lsu_tb_pkg::*;
  import lsu_vec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                       rd_valid_i,
    output logic                       rd_ready_o,
    input  lcr_vrf_rd_req_t            rd_i,
    output logic                       rd_rsp_valid_o,
    output logic            [VLEN-1:0] rd_rsp_data_o,
    input  logic                       wr_valid_i,
    input  lcr_vrf_wr_t                wr_i
);

  logic [VREG_W-1:0] pending[$];
  longint unsigned pending_due[$];  // edge of each answer when a delay is set
  longint unsigned edges = 0;
  int ready_left = 0;  // cycles that ready keeps its value in stretches
  bit ready_value = 0;
  bit reset_seen = 0;  // outputs of the LSU mean nothing before its first reset

  always @(negedge rst_ni) reset_seen = 1;

  function automatic bit next_ready();
    if (vrf_ready_stretch <= 0) return chance(vrf_ready_pct);
    if (ready_left == 0) begin
      ready_value = chance(vrf_ready_pct);
      ready_left  = chance(50) ? urange(1, 4) : urange(1, vrf_ready_stretch);
    end
    ready_left--;
    return ready_value;
  endfunction

  // Due edges belong to the youngest reads, so reads taken before a delay was set are due at once.
  function automatic bit answer_now();
    if (pending.size() == 0) return 0;
    if (vrf_rsp_delay_min < 0) return chance(vrf_rsp_pct);
    return pending_due.size() < pending.size() || pending_due[0] <= edges;
  endfunction

  // READ PORT
  // Answers leave in request order with the register as it is at the answer.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (!late_answers) begin
        pending.delete();
        pending_due.delete();
      end
      ready_left = 0;
      rd_ready_o <= 0;
      rd_rsp_valid_o <= 0;
      rd_rsp_data_o <= '0;
    end else begin
      edges++;
      if (rd_valid_i && rd_ready_o) begin
        check(!$isunknown(rd_i.vreg), "register read of an unknown register");
        pending.push_back(rd_i.vreg);
        if (vrf_rsp_delay_min >= 0)
          pending_due.push_back(edges + urange(vrf_rsp_delay_min, vrf_rsp_delay_max));
        vrf_reads++;
      end
      rd_ready_o <= next_ready();
      if (answer_now()) begin
        rd_rsp_valid_o <= 1;
        rd_rsp_data_o  <= vregs[pending.pop_front()];
        if (pending_due.size() > pending.size()) void'(pending_due.pop_front());
      end else begin
        rd_rsp_valid_o <= 0;
        rd_rsp_data_o  <= {8{32'($urandom)}};
      end
    end
  end

  // WRITE PORT
  // Writes are applied half a cycle early, so the ROB model sees a write of the cycle in which the op reports
  // done.
  always @(negedge clk_i) begin
    if (reset_seen && rst_ni && wr_valid_i) begin
      automatic longint unsigned at_edge = cycle + 1;
      vrf_writes++;
      if ($isunknown(wr_i.vreg) || $isunknown(wr_i.be)) fail("register write with unknown fields");
      else if (!vreg_write_allowed(wr_i.vreg, at_edge))
        fail($sformatf(
             "register write to v%0d, which no live vector load owns (last closed at cycle %0d)",
             wr_i.vreg,
             vreg_closed_edge[wr_i.vreg]
             ));
      else begin
        check(wr_i.be == '1, $sformatf(
              "register write to v%0d with byte enables %h", wr_i.vreg, wr_i.be));
        if (vreg_live[wr_i.vreg]) vreg_writes[wr_i.vreg]++;
        for (int b = 0; b < VLENB; b++)
        if (wr_i.be[b]) vregs[wr_i.vreg][8*b+:8] = wr_i.data[8*b+:8];
        checks++;
      end
    end
  end

  initial foreach (vregs[i]) vregs[i] = {8{32'($urandom)}};

  // KNOBS
  // Each plusarg pins its knob for the tests that sweep the register file's timing. The block comes last, so
  // the processes above keep their random seeds.
  initial begin
    if ($value$plusargs("vrf_ready_pct=%d", vrf_ready_pct)) vrf_pinned = 1;
    if ($value$plusargs("vrf_rsp_pct=%d", vrf_rsp_pct)) vrf_pinned = 1;
    if ($value$plusargs("vrf_ready_stretch=%d", vrf_ready_stretch)) vrf_pinned = 1;
    if ($value$plusargs("vrf_rsp_delay=%d", vrf_rsp_delay_min)) begin
      vrf_rsp_delay_max = vrf_rsp_delay_min;
      vrf_pinned = 1;
    end
    if ($value$plusargs("vrf_rsp_delay_max=%d", vrf_rsp_delay_max)) begin
      if (vrf_rsp_delay_min < 0) vrf_rsp_delay_min = 0;
      vrf_pinned = 1;
    end
  end

endmodule
