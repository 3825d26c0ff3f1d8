// Vector register file model: reads answered in order, writes recorded.
module lsu_vrf
  import lcr_pkg::*;
  import lsu_tb_pkg::*;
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

  logic [VLEN-1:0] registers[1 << VREG_W];
  logic [VREG_W-1:0] pending[$];
  int unsigned reads;
  int unsigned writes;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      rd_ready_o <= 0;
      rd_rsp_valid_o <= 0;
      rd_rsp_data_o <= '0;
    end else begin
      // No vector operation is dispatched yet, so the ports must stay idle.
      check(!rd_valid_i && !wr_valid_i, "vector register file port active without vector ops");
      if (rd_valid_i && rd_ready_o) begin
        pending.push_back(rd_i.vreg);
        reads++;
      end
      if (wr_valid_i) begin
        for (int b = 0; b < VLENB; b++)
        if (wr_i.be[b]) registers[wr_i.vreg][8*b+:8] = wr_i.data[8*b+:8];
        writes++;
      end
      rd_ready_o <= chance(80);
      if (pending.size() > 0 && chance(70)) begin
        rd_rsp_valid_o <= 1;
        rd_rsp_data_o  <= registers[pending.pop_front()];
      end else begin
        rd_rsp_valid_o <= 0;
        rd_rsp_data_o  <= '0;
      end
    end
  end

  initial foreach (registers[i]) registers[i] = {8{32'($urandom)}};

endmodule
