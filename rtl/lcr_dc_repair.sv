// Tag row repair from the three tag copies, one way at a time side by side.
module lcr_dc_repair
  import lcr_pkg::*;
#(
    localparam int unsigned COPIES = LD_PIPES + 1
) (
    input logic [COPIES-1:0][TAG_ROW_W-1:0] row_i,  // load pipe copies, then the control copy
    input logic [COPIES-1:0] valid_i,  // copies that were read
    output logic [TAG_ROW_W-1:0] row_o,
    output logic [WAYS-1:0] error_o,  // some copy of the way is in error
    output logic [WAYS-1:0] lost_o,  // no copy decodes
    output logic [WAYS-1:0][TAG_ECC_W-1:0] syndrome_o,  // of the first copy in error
    output logic [WAYS-1:0][TAG_W-1:0] tag_o
);

  `include "lcr_assert.svh"

  localparam int unsigned CTRL_COPY = LD_PIPES;

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic [COPIES-1:0][TAG_CW_W-1:0] fixed;
    logic [COPIES-1:0][TAG_ECC_W-1:0] syndrome;
    logic [COPIES-1:0] single_error;
    logic [COPIES-1:0] double_error;
    logic [COPIES-1:0] clean;
    logic [COPIES-1:0] usable;

    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      logic [TAG_CW_W-1:0] codeword;

      assign codeword = row_i[copy][way*TAG_CW_W+:TAG_CW_W];

      lcr_ecc_dec #(
          .DATA_W(TAG_W)
      ) u_dec (
          .data_i        (codeword[TAG_W-1:0]),
          .check_i       (codeword[TAG_CW_W-1:TAG_W]),
          .syndrome_o    (syndrome[copy]),
          .data_o        (fixed[copy][TAG_W-1:0]),
          .check_o       (fixed[copy][TAG_CW_W-1:TAG_W]),
          .single_error_o(single_error[copy]),
          .double_error_o(double_error[copy])
      );

      assign clean[copy]  = valid_i[copy] && syndrome[copy] == '0;
      assign usable[copy] = valid_i[copy] && single_error[copy];
    end

    // Clean copies first, the control copy ahead of the load copies, then corrected ones.
    always_comb begin
      logic found;
      found = 1'b0;
      row_o[way*TAG_CW_W+:TAG_CW_W] = row_i[CTRL_COPY][way*TAG_CW_W+:TAG_CW_W];
      for (int pass = 0; pass < 2; pass++) begin
        for (int step = 0; step < COPIES; step++) begin
          int copy;
          copy = (step == 0) ? CTRL_COPY : step - 1;
          if (!found && (pass == 0 ? clean[copy] : usable[copy])) begin
            found = 1'b1;
            row_o[way*TAG_CW_W+:TAG_CW_W] = fixed[copy];
          end
        end
      end
      lost_o[way] = !found;
    end

    always_comb begin
      syndrome_o[way] = '0;
      for (int copy = COPIES - 1; copy >= 0; copy--) begin
        if (valid_i[copy] && !clean[copy]) begin
          syndrome_o[way] = syndrome[copy];
        end
      end
    end

    assign error_o[way] = (valid_i & ~clean) != '0;
    assign tag_o[way]   = row_o[way*TAG_CW_W+:TAG_W];

`ifndef LCR_SYNTHESIS
    always_comb begin
      if (!$isunknown(double_error)) begin
        `LCR_ASSERT_I(a_lost_all_bad, !lost_o[way] || &(double_error | ~valid_i))
      end
    end
`endif
  end

endmodule
