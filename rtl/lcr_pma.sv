// Physical memory attributes of an address from a fixed region table.
module lcr_pma
  import lcr_pkg::*;
#(
    parameter lcr_pma_region_t [PMA_NUM-1:0] PMA_REGIONS = PMA_REGIONS_DEFAULT
) (
    input  pa_t           paddr_i,
    output lcr_pma_attr_t attr_o
);

  `include "lcr_assert.svh"

  localparam pa_t LINE_MASK = pa_t'(LINE_BYTES) - pa_t'(1);

  // TABLE CHECKS
  // Regions cover whole lines, so the line of an access decides for all of its bytes.
  for (genvar region = 0; region < PMA_NUM; region++) begin : g_table
    if ((PMA_REGIONS[region].mask & LINE_MASK) != LINE_MASK ||
        (PMA_REGIONS[region].mask & (PMA_REGIONS[region].mask + pa_t'(1))) != '0 ||
        (PMA_REGIONS[region].base & PMA_REGIONS[region].mask) != '0) begin : g_bad
      $error("PMA region %0d is not an aligned power of two of at least one line", region);
    end
  end

  // MATCH
  logic [PMA_NUM-1:0] region_hit;

  for (genvar region = 0; region < PMA_NUM; region++) begin : g_match
    assign region_hit[region] = (paddr_i & ~PMA_REGIONS[region].mask) == PMA_REGIONS[region].base;
  end

  // The lowest-numbered region wins where regions overlap.
  always_comb begin
    attr_o = '0;
    for (int region = PMA_NUM - 1; region >= 0; region--) begin
      if (region_hit[region]) begin
        attr_o.hit      = 1'b1;
        attr_o.io       = PMA_REGIONS[region].io;
        attr_o.atomic   = PMA_REGIONS[region].atomic;
        attr_o.readable = PMA_REGIONS[region].readable;
        attr_o.writable = PMA_REGIONS[region].writable;
      end
    end
  end

  // ASSERTIONS
`ifndef LCR_SYNTHESIS
  always_comb begin
    if (!$isunknown(paddr_i)) begin
      `LCR_ASSERT_I(a_attr_known, !$isunknown(attr_o))
    end
  end
`endif

endmodule
