// Valid held until ready with a stable payload, on a channel that the LSU drives.
module lsu_hs_check
  import lsu_tb_pkg::*;
#(
    parameter int unsigned WIDTH = 1,
    parameter string NAME = "channel"
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             enable_i,  // low while a link reset may drop the message
    input logic             valid_i,
    input logic             ready_i,
    input logic [WIDTH-1:0] payload_i
);

  logic                    waiting;
  logic        [WIDTH-1:0] held;
  int unsigned             transfers;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting <= 0;
    end else begin
      if (waiting && enable_i) begin
        check(valid_i, $sformatf("%s: valid dropped before ready", NAME));
        check(!valid_i || payload_i == held, $sformatf("%s: payload changed before ready", NAME));
      end
      if (valid_i && ready_i) transfers++;
      waiting <= valid_i && !ready_i && enable_i;
      held <= payload_i;
    end
  end

  // In reset no valid or ready may be raised by the LSU
  always @(posedge clk_i) begin
    if (!rst_ni) check(!valid_i, $sformatf("%s: valid in reset", NAME));
  end

endmodule
