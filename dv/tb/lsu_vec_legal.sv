// Every vector descriptor that the ROB model dispatches names a legal RVV instruction for VLEN 256.
module lsu_vec_legal
  import lcr_pkg::*;
  import lsu_tb_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input lcr_disp_t [DISPATCH_W-1:0] disp_i,
    input logic                       disp_ready_i
);

  localparam int ELEN_LOG2 = 6;

  int unsigned checked = 0;

  function automatic int log2_of(logic [2:0] code);
    return (code >= 4) ? int'(code) - 8 : int'(code);
  endfunction

  function automatic int regs_of(int log2);
    return (log2 > 0) ? 1 << log2 : 1;
  endfunction

  // Empty when legal, else the first rule broken
  function automatic string broken_rule(lcr_vdesc_t vec, bit is_store);
    int lmul_log2 = log2_of(vec.lmul);
    int emul_log2 = lmul_log2 + int'(vec.eew) - int'(vec.sew);
    int vlmax_log2 = $clog2(VLEN) + lmul_log2 - (3 + int'(vec.sew));
    bit indexed = vec.mode == VMODE_IDX_UNORD || vec.mode == VMODE_IDX_ORD;
    if (vec.mode > VMODE_MASK) return "unknown mode";
    if (vec.ff && (is_store || vec.mode != VMODE_UNIT))
      return "fault-only-first outside unit-stride loads";
    if (vec.mode == VMODE_WHOLE) begin
      if (!(vec.nf inside {0, 1, 3, 7})) return "whole-register count not 1, 2, 4 or 8";
      if (!vec.vm) return "masked whole-register access";
      return "";
    end
    if (vec.lmul == 3'd4) return "reserved vlmul";
    if (lmul_log2 < int'(vec.sew) + 3 - ELEN_LOG2) return "SEW above LMUL x ELEN";
    if (vec.vl > (1 << vlmax_log2))
      return $sformatf("vl %0d above VLMAX %0d", vec.vl, 1 << vlmax_log2);
    if (vec.mode == VMODE_MASK) return vec.vm ? "" : "masked mask access";
    if (emul_log2 < -3 || emul_log2 > 3) return $sformatf("EMUL 2^%0d outside 1/8 to 8", emul_log2);
    if ((int'(vec.nf) + 1) * regs_of(indexed ? lmul_log2 : emul_log2) > 8)
      return "fields times registers above 8";
    return "";
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && disp_ready_i) begin
      for (int slot = 0; slot < DISPATCH_W; slot++) begin
        if (disp_i[slot].valid && disp_i[slot].op inside {OP_VLOAD, OP_VSTORE}) begin
          automatic string rule = broken_rule(disp_i[slot].vec, disp_i[slot].op == OP_VSTORE);
          checked++;
          check(rule == "", $sformatf(
                "illegal vector descriptor dispatched at ROB %0d: %s (mode %0d eew %0d sew %0d vlmul %0d nf %0d vl %0d)",
                disp_i[slot].rob_idx,
                rule,
                disp_i[slot].vec.mode,
                disp_i[slot].vec.eew,
                disp_i[slot].vec.sew,
                disp_i[slot].vec.lmul,
                disp_i[slot].vec.nf,
                disp_i[slot].vec.vl
                ));
        end
      end
    end
  end

  final $display("[%m] %0d vector descriptors checked at dispatch", checked);

endmodule
