// ECC error counts and first-error records behind an APB4 completer.
module lcr_errlog
  import lcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,    // LSU reset, only sampled through a synchronizer
    // The assertions read the reset in disable iff, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic presetn_i,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 COMPLETER
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,
    output logic                    err_irq_o,

    // EVENTS
    input lcr_err_event_t [ERR_PORTS-1:0] event_i  // load pipe 0, load pipe 1, drain, control pipe
);

  `include "lcr_assert.svh"

  localparam int unsigned COUNT_W = APB_DATA_W;
  localparam int unsigned INC_W = $clog2(ERR_PORTS + 1);
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4C43_5201;
  localparam int unsigned PROT_PRIVILEGED = 0;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] OFFSET_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] OFFSET_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] OFFSET_CE_COUNT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] OFFSET_UE_COUNT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] OFFSET_CE_INFO = 12'h014;
  localparam logic [APB_ADDR_W-1:0] OFFSET_CE_ADDR_LO = 12'h018;
  localparam logic [APB_ADDR_W-1:0] OFFSET_CE_ADDR_HI = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] OFFSET_UE_INFO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] OFFSET_UE_ADDR_LO = 12'h024;
  localparam logic [APB_ADDR_W-1:0] OFFSET_UE_ADDR_HI = 12'h028;

  // Field positions
  localparam int unsigned CTRL_IRQ_EN = 0;
  localparam int unsigned STATUS_CE_VALID = 0;
  localparam int unsigned STATUS_UE_VALID = 1;
  localparam int unsigned STATUS_IRQ = 2;

  typedef enum logic [3:0] {
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_CE_COUNT,
    REG_UE_COUNT,
    REG_CE_INFO,
    REG_CE_ADDR_LO,
    REG_CE_ADDR_HI,
    REG_UE_INFO,
    REG_UE_ADDR_LO,
    REG_UE_ADDR_HI,
    REG_NONE
  } reg_e;

  typedef struct packed {
    lcr_err_src_e          source;
    logic [WORD_ECC_W-1:0] syndrome;
    pa_t                   paddr;
  } record_t;

  typedef struct packed {
    logic    uncorrectable;
    record_t record;
  } staged_t;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic reg_e decode(logic [APB_ADDR_W-1:0] addr);
    case (addr)
      OFFSET_ID:         return REG_ID;
      OFFSET_CTRL:       return REG_CTRL;
      OFFSET_STATUS:     return REG_STATUS;
      OFFSET_CE_COUNT:   return REG_CE_COUNT;
      OFFSET_UE_COUNT:   return REG_UE_COUNT;
      OFFSET_CE_INFO:    return REG_CE_INFO;
      OFFSET_CE_ADDR_LO: return REG_CE_ADDR_LO;
      OFFSET_CE_ADDR_HI: return REG_CE_ADDR_HI;
      OFFSET_UE_INFO:    return REG_UE_INFO;
      OFFSET_UE_ADDR_LO: return REG_UE_ADDR_LO;
      OFFSET_UE_ADDR_HI: return REG_UE_ADDR_HI;
      default:           return REG_NONE;
    endcase
  endfunction

  function automatic logic writable(reg_e sel);
    return sel inside {REG_CTRL, REG_STATUS, REG_CE_COUNT, REG_UE_COUNT};
  endfunction

  function automatic logic [APB_DATA_W-1:0] info_word(lcr_err_src_e source,
                                                      logic [WORD_ECC_W-1:0] syndrome);
    return APB_DATA_W'({source, syndrome});
  endfunction

  function automatic count_t add_saturating(count_t count, logic [INC_W-1:0] inc);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(inc);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // LSU RESET SYNCHRONIZER
  // High once rst_ni has been seen high at two edges. It starts low after presetn_i, so the
  // LSU counts as in reset until proven otherwise.
  logic lsu_alive;

  lcr_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_lsu_reset_sync (
      .clk_i (clk_i),
      .rst_ni(presetn_i),
      .d_i   (rst_ni),
      .q_o   (lsu_alive)
  );

  // EVENT STAGING
  // The event flops upstream are cleared asynchronously by rst_ni, so an event sampled near its
  // assertion can be torn. Every event is registered and held two more cycles, and is dropped if
  // lsu_alive is low in any of those three cycles, which covers the synchronizer's latency.
  logic    [ERR_PORTS-1:0] stage1_valid_q;
  staged_t [ERR_PORTS-1:0] stage1_q;
  logic    [ERR_PORTS-1:0] stage2_valid_q;
  staged_t [ERR_PORTS-1:0] stage2_q;

  always_ff @(posedge clk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      stage1_valid_q <= '0;
      stage2_valid_q <= '0;
    end else begin
      for (int p = 0; p < ERR_PORTS; p++) begin
        stage1_valid_q[p] <= event_i[p].valid;
      end
      stage2_valid_q <= stage1_valid_q & {ERR_PORTS{lsu_alive}};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < ERR_PORTS; p++) begin
      if (event_i[p].valid) begin
        stage1_q[p].uncorrectable <= event_i[p].uncorrectable;
        stage1_q[p].record <= '{
            source: event_i[p].source,
            syndrome: event_i[p].syndrome,
            paddr: event_i[p].paddr
        };
      end
      if (stage1_valid_q[p]) begin
        stage2_q[p] <= stage1_q[p];
      end
    end
  end

  // COUNT AND PICK
  // The first record takes the lowest source number, and the lower port among equal sources.
  logic    [    INC_W-1:0] ce_inc;
  logic    [    INC_W-1:0] ue_inc;
  logic                    ce_pick_valid;
  logic                    ue_pick_valid;
  record_t                 ce_pick;
  record_t                 ue_pick;
  logic    [ERR_PORTS-1:0] stage2_live;

  assign stage2_live = stage2_valid_q & {ERR_PORTS{lsu_alive}};

  always_comb begin
    ce_inc = '0;
    ue_inc = '0;
    ce_pick_valid = 1'b0;
    ue_pick_valid = 1'b0;
    ce_pick = stage2_q[0].record;
    ue_pick = stage2_q[0].record;
    for (int p = 0; p < ERR_PORTS; p++) begin
      if (stage2_live[p] && stage2_q[p].uncorrectable) begin
        ue_inc = ue_inc + 1'b1;
        if (!ue_pick_valid || stage2_q[p].record.source < ue_pick.source) begin
          ue_pick_valid = 1'b1;
          ue_pick = stage2_q[p].record;
        end
      end
      if (stage2_live[p] && !stage2_q[p].uncorrectable) begin
        ce_inc = ce_inc + 1'b1;
        if (!ce_pick_valid || stage2_q[p].record.source < ce_pick.source) begin
          ce_pick_valid = 1'b1;
          ce_pick = stage2_q[p].record;
        end
      end
    end
  end

  // Stage 3
  logic    [INC_W-1:0] stage3_ce_inc_q;
  logic    [INC_W-1:0] stage3_ue_inc_q;
  logic                stage3_ce_valid_q;
  logic                stage3_ue_valid_q;
  record_t             stage3_ce_q;
  record_t             stage3_ue_q;

  always_ff @(posedge clk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      stage3_ce_inc_q   <= '0;
      stage3_ue_inc_q   <= '0;
      stage3_ce_valid_q <= 1'b0;
      stage3_ue_valid_q <= 1'b0;
    end else begin
      stage3_ce_inc_q   <= ce_inc;
      stage3_ue_inc_q   <= ue_inc;
      stage3_ce_valid_q <= ce_pick_valid;
      stage3_ue_valid_q <= ue_pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ce_pick_valid) begin
      stage3_ce_q <= ce_pick;
    end
    if (ue_pick_valid) begin
      stage3_ue_q <= ue_pick;
    end
  end

  // Final reset check
  logic [INC_W-1:0] ce_add;
  logic [INC_W-1:0] ue_add;
  logic             ce_new;
  logic             ue_new;

  assign ce_add = lsu_alive ? stage3_ce_inc_q : '0;
  assign ue_add = lsu_alive ? stage3_ue_inc_q : '0;
  assign ce_new = lsu_alive && stage3_ce_valid_q;
  assign ue_new = lsu_alive && stage3_ue_valid_q;

  // APB DECODE
  logic setup;
  logic access;
  reg_e select;
  reg_e select_q;  // decoded in the setup phase
  logic privileged;
  logic error;
  logic error_q;
  logic write;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign select = decode(paddr_i);
  assign privileged = pprot_i[PROT_PRIVILEGED];
  assign error = !privileged || select == REG_NONE || (pwrite_i && !writable(select));
  assign write = access && pwrite_i && !error_q;

  // The access phase uses the decode of its setup phase, as the address is stable across the two. Decoded
  // again in the access phase, the address reached the registers too late behind the port's hold repair.
  always_ff @(posedge clk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      select_q <= REG_NONE;
      error_q  <= 1'b1;
    end else begin
      select_q <= select;
      error_q  <= error;
    end
  end

  // Byte 0 holds every CTRL and STATUS field. A count is cleared by any write, whatever its
  // data and strobes.
  logic ctrl_write;
  logic status_write;
  logic ce_count_write;
  logic ue_count_write;
  logic [2:0] status_clear;

  assign ctrl_write = write && select_q == REG_CTRL && pstrb_i[0];
  assign status_write = write && select_q == REG_STATUS && pstrb_i[0];
  assign ce_count_write = write && select_q == REG_CE_COUNT;
  assign ue_count_write = write && select_q == REG_UE_COUNT;
  assign status_clear = status_write ? pwdata_i[2:0] : '0;

  // REGISTERS
  typedef struct packed {
    logic    irq_en;
    logic    ce_valid;
    logic    ue_valid;
    logic    irq;
    count_t  ce_count;
    count_t  ue_count;
    record_t ce_record;
    record_t ue_record;
  } regs_t;

  localparam regs_t REGS_RESET = '{
      irq_en: 1'b1,
      ce_valid: 1'b0,
      ue_valid: 1'b0,
      irq: 1'b0,
      ce_count: '0,
      ue_count: '0,
      ce_record: '0,
      ue_record: '0
  };

  function automatic logic [APB_DATA_W-1:0] read_word(reg_e sel, regs_t regs);
    case (sel)
      REG_ID:         return ID_VALUE;
      REG_CTRL:       return APB_DATA_W'(regs.irq_en);
      REG_STATUS:     return APB_DATA_W'({regs.irq, regs.ue_valid, regs.ce_valid});
      REG_CE_COUNT:   return regs.ce_count;
      REG_UE_COUNT:   return regs.ue_count;
      REG_CE_INFO:    return info_word(regs.ce_record.source, regs.ce_record.syndrome);
      REG_CE_ADDR_LO: return regs.ce_record.paddr[APB_DATA_W-1:0];
      REG_CE_ADDR_HI: return APB_DATA_W'(regs.ce_record.paddr[PA_W-1:APB_DATA_W]);
      REG_UE_INFO:    return info_word(regs.ue_record.source, regs.ue_record.syndrome);
      REG_UE_ADDR_LO: return regs.ue_record.paddr[APB_DATA_W-1:0];
      REG_UE_ADDR_HI: return APB_DATA_W'(regs.ue_record.paddr[PA_W-1:APB_DATA_W]);
      default:        return '0;
    endcase
  endfunction

  regs_t regs_q;
  regs_t regs_d;
  logic  ce_take;
  logic  ue_take;

  // A write and an event in one cycle: the write acts first and the event after it, so a
  // cleared count restarts at this cycle's events and a freed record takes this cycle's event.
  always_comb begin
    regs_d = regs_q;

    if (ctrl_write) begin
      regs_d.irq_en = pwdata_i[CTRL_IRQ_EN];
    end

    ce_take = ce_new && (!regs_q.ce_valid || status_clear[STATUS_CE_VALID]);
    ue_take = ue_new && (!regs_q.ue_valid || status_clear[STATUS_UE_VALID]);
    regs_d.ce_valid = ce_take || (regs_q.ce_valid && !status_clear[STATUS_CE_VALID]);
    regs_d.ue_valid = ue_take || (regs_q.ue_valid && !status_clear[STATUS_UE_VALID]);
    if (ce_take) begin
      regs_d.ce_record = stage3_ce_q;
    end
    if (ue_take) begin
      regs_d.ue_record = stage3_ue_q;
    end

    regs_d.irq = ue_new || (regs_q.irq && !status_clear[STATUS_IRQ]);

    // The clear selects after the adder to keep the APB inputs off the carry chain.
    regs_d.ce_count = ce_count_write ? COUNT_W'(ce_add) : add_saturating(regs_q.ce_count, ce_add);
    regs_d.ue_count = ue_count_write ? COUNT_W'(ue_add) : add_saturating(regs_q.ue_count, ue_add);
  end

  always_ff @(posedge clk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      regs_q <= REGS_RESET;
    end else begin
      regs_q <= regs_d;
    end
  end

  // Read data is taken from the next-state values in the setup phase and registered, so the
  // access phase returns the registers as they stand in that cycle and prdata_o is a flop. A setup
  // cycle carries no write, so the read takes the next state of the events alone, which keeps the
  // address decode off the write path.
  regs_t regs_events;
  logic [APB_DATA_W-1:0] read_value;

  always_comb begin
    regs_events = regs_q;
    regs_events.ce_valid = ce_new || regs_q.ce_valid;
    regs_events.ue_valid = ue_new || regs_q.ue_valid;
    if (ce_new && !regs_q.ce_valid) begin
      regs_events.ce_record = stage3_ce_q;
    end
    if (ue_new && !regs_q.ue_valid) begin
      regs_events.ue_record = stage3_ue_q;
    end
    regs_events.irq = ue_new || regs_q.irq;
    regs_events.ce_count = add_saturating(regs_q.ce_count, ce_add);
    regs_events.ue_count = add_saturating(regs_q.ue_count, ue_add);
  end

  // The word index alone steers the read mux, and the decode's error clears the result beside it.
  assign read_value = read_word(reg_e'(paddr_i[5:2]), regs_events);

  // RESPONSE
  logic                  ready_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic                  pslverr_q;
  logic                  err_irq_q;

  always_ff @(posedge clk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      ready_q   <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
      err_irq_q <= 1'b0;
    end else begin
      ready_q   <= 1'b1;
      prdata_q  <= setup && !pwrite_i && !error ? read_value : '0;
      pslverr_q <= setup && error;
      err_irq_q <= regs_d.irq && regs_d.irq_en;
    end
  end

  assign pready_o  = ready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;
  assign err_irq_o = err_irq_q;

  // ASSERTIONS
  // APB protocol
  `LCR_ASSERT_KNOWN(a_apb_known, {psel_i, penable_i}, clk_i, presetn_i)
  `LCR_ASSERT(a_apb_enable_with_select, penable_i |-> psel_i, clk_i, presetn_i)
  `LCR_ASSERT(a_apb_access_after_setup, access |-> $past(setup), clk_i, presetn_i)
  `LCR_ASSERT(a_apb_setup_then_access, $past(setup) |-> access, clk_i, presetn_i)
  `LCR_ASSERT(a_apb_control_stable, access |-> $stable({paddr_i, pwrite_i, pprot_i}), clk_i,
              presetn_i)
  `LCR_ASSERT(a_apb_wdata_stable, access && pwrite_i |-> $stable({pwdata_i, pstrb_i}), clk_i,
              presetn_i)
  `LCR_ASSERT(a_apb_control_known, psel_i |-> !$isunknown({paddr_i, pwrite_i, pprot_i}), clk_i,
              presetn_i)
  `LCR_ASSERT(a_apb_ready, access |-> pready_o, clk_i, presetn_i)
  `LCR_ASSERT(a_read_index, psel_i && select != REG_NONE |-> reg_e'(paddr_i[5:2]) == select, clk_i,
              presetn_i)

  // Events
  for (genvar p = 0; p < ERR_PORTS; p++) begin : g_event_check
    `LCR_ASSERT_KNOWN(a_event_valid_known, event_i[p].valid, clk_i, presetn_i)
    `LCR_ASSERT(a_event_source_known, event_i[p].valid |-> event_i[p].source <= ERR_SRC_TAG, clk_i,
                presetn_i)
  end

`ifndef LCR_SYNTHESIS
  logic [APB_DATA_W-1:0] read_now;
  logic                  ce_record_kept;
  logic                  ue_record_kept;

  assign read_now = read_word(select, regs_q);
  assign ce_record_kept = regs_q.ce_valid && !status_clear[STATUS_CE_VALID];
  assign ue_record_kept = regs_q.ue_valid && !status_clear[STATUS_UE_VALID];

  // Read data and interrupt
  `LCR_ASSERT(a_read_current, access && !pwrite_i && !pslverr_o |-> prdata_o == read_now, clk_i,
              presetn_i)
  `LCR_ASSERT(a_irq_output, err_irq_o == (regs_q.irq && regs_q.irq_en), clk_i, presetn_i)

  // Counts and records
  `LCR_ASSERT(a_ce_count_up, !ce_count_write |-> regs_d.ce_count >= regs_q.ce_count, clk_i,
              presetn_i)
  `LCR_ASSERT(a_ue_count_up, !ue_count_write |-> regs_d.ue_count >= regs_q.ue_count, clk_i,
              presetn_i)
  `LCR_ASSERT(a_ce_record_held,
              ce_record_kept |-> regs_d.ce_valid && regs_d.ce_record == regs_q.ce_record, clk_i,
              presetn_i)
  `LCR_ASSERT(a_ue_record_held,
              ue_record_kept |-> regs_d.ue_valid && regs_d.ue_record == regs_q.ue_record, clk_i,
              presetn_i)
  `LCR_ASSERT(a_ue_sets_irq, ue_add != '0 |-> regs_d.irq, clk_i, presetn_i)
`endif

  // COVER POINTS
  `LCR_COVER(c_events_same_cycle, 32'(ce_add) + 32'(ue_add) > 1, clk_i, presetn_i)
  `LCR_COVER(c_ce_saturated, regs_q.ce_count == '1 && ce_add != '0, clk_i, presetn_i)
  `LCR_COVER(c_count_clear_with_event, ce_count_write && ce_add != '0, clk_i, presetn_i)
  `LCR_COVER(c_record_clear_with_event, status_clear[STATUS_CE_VALID] && ce_take, clk_i, presetn_i)
  `LCR_COVER(c_irq_clear_with_event, status_clear[STATUS_IRQ] && ue_new, clk_i, presetn_i)
  `LCR_COVER(c_event_dropped, |stage1_valid_q && !lsu_alive, clk_i, presetn_i)
  `LCR_COVER(c_slverr, access && pslverr_o, clk_i, presetn_i)

endmodule
