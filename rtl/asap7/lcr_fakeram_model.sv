// Behavioural core of the ASAP7 fakeram simulation models.
module lcr_fakeram_model #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "lcr_assert.svh"

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // ARRAY AND READ REGISTER
  // The read register changes only on a read, and the RAM wrapper relies on it holding.
  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  // ASSERTIONS
  `LCR_ASSERT_KNOWN(a_ce_known, ce_i, clk_i, 1'b1)
  `LCR_ASSERT(a_control_known, ce_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
