// Registered decode of the PMP entries for the access checks.
module lcr_pmp_cfg
  import lcr_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  lcr_csr_t     csr_i,
    output lcr_pmp_cfg_t cfg_o
);

  `include "lcr_assert.svh"

  typedef logic [PMP_ADDR_W-1:0] pmp_addr_t;

  // Prefix AND from bit 0, in log depth: bit k is set when bits k..0 all are.
  function automatic pmp_addr_t trailing_ones(pmp_addr_t addr);
    pmp_addr_t ones;
    ones = addr;
    for (int unsigned shift = 1; shift < PMP_ADDR_W; shift <<= 1) begin
      ones &= (ones << shift) | ((pmp_addr_t'(1) << shift) - pmp_addr_t'(1));
    end
    return ones;
  endfunction

  // DECODE
  logic         machine;
  lcr_pmp_cfg_t cfg_d;
  lcr_pmp_cfg_t cfg_q;

  assign machine = data_priv(csr_i) == PRIV_M;

  always_comb begin
    cfg_d = '0;
    cfg_d.unmatched_ok = machine;
    for (int unsigned entry = 0; entry < PMP_NUM; entry++) begin
      lcr_pmp_mode_e mode;
      logic [7:0] config_bits;
      logic bypass;  // M-mode obeys only locked entries

      config_bits = csr_i.pmpcfg[entry];
      mode = lcr_pmp_mode_e'(config_bits[PMPCFG_A_LO+:2]);
      bypass = machine && !config_bits[PMPCFG_L];

      cfg_d.tor[entry] = mode == PMP_TOR;
      cfg_d.natural[entry] = mode == PMP_NA4 || mode == PMP_NAPOT;
      cfg_d.na4[entry] = mode == PMP_NA4;
      cfg_d.ordered[entry] = entry == 0 || csr_i.pmpaddr[entry-1] < csr_i.pmpaddr[entry];
      cfg_d.addr[entry] = csr_i.pmpaddr[entry];
      cfg_d.care[entry] = (mode == PMP_NAPOT) ?
          ~((trailing_ones(csr_i.pmpaddr[entry]) << 1) | pmp_addr_t'(1)) : '1;
      cfg_d.load_ok[entry] = bypass || config_bits[PMPCFG_R];
      cfg_d.store_ok[entry] = bypass || config_bits[PMPCFG_W];
      cfg_d.amo_ok[entry] = bypass || (config_bits[PMPCFG_R] && config_bits[PMPCFG_W]);
    end
  end

  // CSR state changes only while no memory operation is in flight, and checks run two or more
  // cycles after the issue, so the extra cycle of this register is never seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_d;
    end
  end

  assign cfg_o = cfg_q;

  // ASSERTIONS
  `LCR_ASSERT_KNOWN(a_cfg_known, cfg_q)
  // The check's own invariants hold only for a decode of real CSR state, never for the random
  // contents before reset, so they are checked here under the reset.
  `LCR_ASSERT(a_mode_onehot, (cfg_q.tor & cfg_q.natural) == '0)
  `LCR_ASSERT(a_na4_natural, (cfg_q.na4 & ~cfg_q.natural) == '0)

endmodule
