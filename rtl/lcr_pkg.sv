// Shared widths, enums and structs of the load-store unit.
package lcr_pkg;

  // SIZES
  localparam int unsigned XLEN = 64;
  localparam int unsigned VA_W = 64;
  localparam int unsigned PA_W = 56;
  localparam int unsigned ROB_IDX_W = 8;
  localparam int unsigned DISPATCH_W = 4;
  localparam int unsigned COMMIT_LQ_W = 4;
  localparam int unsigned COMMIT_SQ_W = 2;
  localparam int unsigned LD_PIPES = 2;
  localparam int unsigned TLB_PORTS = 3;  // two load pipes, store-address pipe

`ifdef LCR_SMALL
  // Small configuration of the proofs and the reduced layout
  localparam int unsigned LQ_DEPTH = 8;
  localparam int unsigned SQ_DEPTH = 4;
  localparam int unsigned CSB_DEPTH = 2;
  localparam int unsigned MSHR_NUM = 2;
  localparam int unsigned MISS_ENTRIES = 3;  // MSHRs plus entries waiting for one
  localparam int unsigned DTLB_ENTRIES = 4;
`else
  localparam int unsigned LQ_DEPTH = 72;
  localparam int unsigned SQ_DEPTH = 48;
  localparam int unsigned CSB_DEPTH = 16;
  localparam int unsigned MSHR_NUM = 16;
  localparam int unsigned MISS_ENTRIES = 20;  // MSHRs plus entries waiting for one
  localparam int unsigned DTLB_ENTRIES = 48;
`endif
  localparam int unsigned LQ_IDX_W = $clog2(LQ_DEPTH);
  localparam int unsigned LQ_CNT_W = $clog2(LQ_DEPTH + 1);  // free count 0..LQ_DEPTH
  localparam int unsigned SQ_IDX_W = $clog2(SQ_DEPTH);
  localparam int unsigned SQ_CNT_W = $clog2(SQ_DEPTH + 1);  // free count 0..SQ_DEPTH
  localparam int unsigned CSB_IDX_W = $clog2(CSB_DEPTH);
  localparam int unsigned MSHR_IDX_W = $clog2(MSHR_NUM);
  localparam int unsigned MISS_IDX_W = $clog2(MISS_ENTRIES);
  localparam int unsigned MISS_WAKE_W = MISS_IDX_W + 1;  // generation bit over the entry
  localparam int unsigned WBB_NUM = 4;

  // Cache geometry
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFF_W = 6;
  localparam int unsigned LINE_ADDR_W = PA_W - LINE_OFF_W;  // 50
  localparam int unsigned CSB_WR_BYTES = 32;  // one aligned half line a write
  localparam int unsigned SETS = 64;
  localparam int unsigned SET_W = 6;
  localparam int unsigned WAYS = 8;
  localparam int unsigned WAY_W = 3;
  localparam int unsigned TAG_W = PA_W - 12;  // PA[55:12]
  localparam int unsigned TAG_ECC_W = 7;
  localparam int unsigned TAG_CW_W = TAG_W + TAG_ECC_W;  // 51
  localparam int unsigned TAG_ROW_W = WAYS * TAG_CW_W;  // 408
  localparam int unsigned WORD_ECC_W = 8;
  localparam int unsigned WORD_CW_W = XLEN + WORD_ECC_W;  // 72
  localparam int unsigned BANKS = 4;  // PA[4:3]
  localparam int unsigned SUBBANKS = 4;  // set[1:0]
  localparam int unsigned DATA_ROWS = 256;  // {set[5:2], way, PA[5]}
  localparam int unsigned DATA_ROW_W = 8;
  localparam int unsigned WORDS_PER_LINE = LINE_BYTES / 8;

  // Translation and protection
  localparam int unsigned VPN_W = 36;  // VA[47:12]
  localparam int unsigned PPN_W = 44;  // PA[55:12]
  localparam int unsigned ASID_W = 16;
  localparam int unsigned WALKS = 4;
  localparam int unsigned WALK_ID_W = 2;
  localparam int unsigned PMP_NUM = 16;
  localparam int unsigned PMP_ADDR_W = 54;  // pmpaddr holds PA[55:2]

  // Vector
  localparam int unsigned VLEN = 256;
  localparam int unsigned VLENB = VLEN / 8;
  localparam int unsigned VREG_W = 6;  // physical vector registers
  localparam int unsigned VL_W = 9;  // 0..256 elements

  // L2 link
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEAT_ECC_W = 32;  // one (72,64) check byte a word
  localparam int unsigned BEATS_PER_LINE = 2;
  localparam int unsigned SOURCE_W = $clog2(MSHR_NUM + 1);  // one a MSHR, then the uncached slot
  localparam int unsigned SINK_W = 6;
  localparam logic [SOURCE_W-1:0] SOURCE_UNCACHED = SOURCE_W'(MSHR_NUM);

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Common index types
  typedef logic [ROB_IDX_W-1:0] rob_idx_t;
  typedef logic [LQ_IDX_W-1:0] lq_idx_t;
  typedef logic [SQ_IDX_W-1:0] sq_idx_t;
  typedef logic [CSB_IDX_W-1:0] csb_idx_t;
  typedef logic [MSHR_IDX_W-1:0] mshr_idx_t;
  typedef logic [MISS_IDX_W-1:0] miss_idx_t;
  typedef logic [MISS_WAKE_W-1:0] miss_wake_t;
  typedef logic [WALK_ID_W-1:0] walk_id_t;
  typedef logic [PA_W-1:0] pa_t;
  typedef logic [VA_W-1:0] va_t;
  typedef logic [XLEN-1:0] xword_t;
  typedef logic [8*CSB_WR_BYTES-1:0] csb_word_t;  // byte k for every line byte k mod 32

  // Age order relative to the ROB head: a is at or younger than ref. An index below the head has
  // wrapped, so it is younger than any that has not. Three compares side by side replace the two
  // subtracts and the compare of (a - head) >= (ref_idx - head).
  function automatic logic rob_at_or_younger(rob_idx_t a, rob_idx_t ref_idx, rob_idx_t head);
    logic a_wrapped;
    logic ref_wrapped;
    a_wrapped   = a < head;
    ref_wrapped = ref_idx < head;
    return a_wrapped == ref_wrapped ? a >= ref_idx : a_wrapped;
  endfunction

  // First byte of the next line. The carry is found by a log-depth prefix AND, because a plain
  // increment synthesizes into a ripple chain across the whole VA.
  function automatic va_t next_line_va(logic [VA_W-1:LINE_OFF_W] line);
    logic [VA_W-1:LINE_OFF_W] ones;
    ones = line;
    for (int unsigned shift = 1; shift < VA_W - LINE_OFF_W; shift <<= 1) begin
      ones &= (ones << shift) | (((VA_W - LINE_OFF_W)'(1) << shift) - (VA_W - LINE_OFF_W)'(1));
    end
    return {line ^ {ones[VA_W-2:LINE_OFF_W], 1'b1}, LINE_OFF_W'(0)};
  endfunction

  // OPERATIONS
  typedef enum logic [3:0] {
    OP_LOAD   = 4'd0,
    OP_STORE  = 4'd1,
    OP_LR     = 4'd2,
    OP_SC     = 4'd3,
    OP_AMO    = 4'd4,
    OP_FENCE  = 4'd5,  // FENCE, FENCE.TSO and FENCE.I
    OP_VLOAD  = 4'd6,
    OP_VSTORE = 4'd7
  } lcr_op_e;

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } lcr_size_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } lcr_amo_e;

  // Fence sets, bit order {I, O, R, W}
  localparam int unsigned FENCE_I_BIT = 3;
  localparam int unsigned FENCE_O_BIT = 2;
  localparam int unsigned FENCE_R_BIT = 1;
  localparam int unsigned FENCE_W_BIT = 0;

  // Exception codes of mcause
  typedef enum logic [4:0] {
    CAUSE_NONE          = 5'd0,   // no fault; code 0 is never raised by the LSU
    CAUSE_LD_MISALIGNED = 5'd4,
    CAUSE_LD_ACCESS     = 5'd5,
    CAUSE_ST_MISALIGNED = 5'd6,
    CAUSE_ST_ACCESS     = 5'd7,
    CAUSE_LD_PAGE       = 5'd13,
    CAUSE_ST_PAGE       = 5'd15,
    CAUSE_HW_ERROR      = 5'd19
  } lcr_cause_e;

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } lcr_priv_e;

  typedef enum logic [3:0] {
    SATP_BARE = 4'd0,
    SATP_SV39 = 4'd8,
    SATP_SV48 = 4'd9
  } lcr_satp_mode_e;

  typedef enum logic [1:0] {
    ACC_LOAD  = 2'd0,
    ACC_STORE = 2'd1,
    ACC_AMO   = 2'd2   // needs read and write permission, reports as store
  } lcr_acc_e;

  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } lcr_mesi_e;

  // VECTOR DESCRIPTOR
  typedef enum logic [2:0] {
    VMODE_UNIT      = 3'd0,
    VMODE_STRIDED   = 3'd1,
    VMODE_IDX_UNORD = 3'd2,
    VMODE_IDX_ORD   = 3'd3,
    VMODE_WHOLE     = 3'd4,
    VMODE_MASK      = 3'd5
  } lcr_vmode_e;

  // Register groups are allocated contiguously by rename, so a group is named by its first register.
  typedef struct packed {
    lcr_vmode_e        mode;
    logic [1:0]        eew;     // memory element width 8 << eew; index width for indexed ops
    logic [1:0]        sew;     // data element width of indexed ops
    logic [2:0]        lmul;    // vtype.vlmul encoding
    logic [2:0]        nf;      // fields minus one
    logic              vm;      // unmasked
    logic              ff;      // fault-only-first
    logic [VL_W-1:0]   vl;
    logic [VL_W-1:0]   vstart;
    logic [VREG_W-1:0] vd;      // new destination group, or store data group
    logic [VREG_W-1:0] vd_old;  // previous mapping of the destination, source of undisturbed bytes
    logic [VREG_W-1:0] vs2;     // index group
    logic [VREG_W-1:0] vmask;   // physical register holding v0
  } lcr_vdesc_t;

  // DISPATCH
  typedef struct packed {
    logic       valid;
    lcr_op_e    op;
    rob_idx_t   rob_idx;
    lcr_size_e  size;
    logic       zero_ext;    // LBU, LHU, LWU
    lcr_amo_e   amo;
    logic       aq;
    logic       rl;
    logic [3:0] fence_pred;
    logic [3:0] fence_succ;
    logic       fence_tso;
    logic       fence_i;
    lcr_vdesc_t vec;
  } lcr_disp_t;

  // ISSUE
  typedef struct packed {
    lq_idx_t     lq_idx;
    xword_t      base;
    logic [11:0] imm;
    logic        base_poison;
  } lcr_ld_issue_t;

  typedef struct packed {
    sq_idx_t     sq_idx;
    xword_t      base;
    logic [11:0] imm;
    logic        base_poison;
  } lcr_sta_issue_t;

  typedef struct packed {
    sq_idx_t sq_idx;
    xword_t  data;
    logic    poison;
  } lcr_std_issue_t;

  // Scalar operands of a vector op (base, stride)
  typedef struct packed {
    logic    is_store;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    xword_t  base;
    xword_t  stride;
    logic    poison;
  } lcr_vop_issue_t;

  // WRITEBACK AND COMPLETION
  typedef struct packed {
    rob_idx_t rob_idx;
    lq_idx_t  lq_idx;
    xword_t   data;
    logic     poison;
    logic     fault;    // a fault is recorded and will be reported at the ROB head
  } lcr_ld_wb_t;

  typedef struct packed {
    rob_idx_t rob_idx;
    logic     fault;
  } lcr_st_done_t;

  typedef enum logic [1:0] {
    DONE_ATOMIC = 2'd0,  // LR, SC, AMO result
    DONE_FENCE  = 2'd1,
    DONE_VECTOR = 2'd2
  } lcr_done_kind_e;

  typedef struct packed {
    lcr_done_kind_e  kind;
    rob_idx_t        rob_idx;
    xword_t          data;
    logic            poison;
    logic            fault;
    logic            vl_trim;  // fault-only-first trimmed vl
    logic [VL_W-1:0] vl;
  } lcr_op_done_t;

  typedef struct packed {
    rob_idx_t        rob_idx;
    lcr_cause_e      cause;
    xword_t          tval;
    logic [VL_W-1:0] vstart;
  } lcr_head_fault_t;

  // CSR STATE
  typedef struct packed {
    lcr_priv_e                          priv;
    logic                               mprv;
    lcr_priv_e                          mpp;
    logic                               sum;
    logic                               mxr;
    lcr_satp_mode_e                     satp_mode;
    logic [ASID_W-1:0]                  asid;
    logic [PMP_NUM-1:0][7:0]            pmpcfg;
    logic [PMP_NUM-1:0][PMP_ADDR_W-1:0] pmpaddr;
  } lcr_csr_t;

  // Effective privilege of a data access
  // Only the privilege fields of the CSR state are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lcr_priv_e data_priv(lcr_csr_t csr);
    return (csr.mprv && csr.priv == PRIV_M) ? csr.mpp : csr.priv;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // pmpcfg fields
  localparam int unsigned PMPCFG_R = 0;
  localparam int unsigned PMPCFG_W = 1;
  localparam int unsigned PMPCFG_X = 2;
  localparam int unsigned PMPCFG_A_LO = 3;
  localparam int unsigned PMPCFG_L = 7;
  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } lcr_pmp_mode_e;

  // PMP entries decoded from the CSR state, one cycle after it
  typedef struct packed {
    logic [PMP_NUM-1:0]                 tor;
    logic [PMP_NUM-1:0]                 natural;       // NA4 or NAPOT
    logic [PMP_NUM-1:0]                 na4;
    logic [PMP_NUM-1:0]                 ordered;       // TOR range above the entry below
    logic [PMP_NUM-1:0][PMP_ADDR_W-1:0] addr;
    logic [PMP_NUM-1:0][PMP_ADDR_W-1:0] care;          // bits a natural region compares
    logic [PMP_NUM-1:0]                 load_ok;       // lock and M-mode applied
    logic [PMP_NUM-1:0]                 store_ok;
    logic [PMP_NUM-1:0]                 amo_ok;
    logic                               unmatched_ok;
  } lcr_pmp_cfg_t;

  typedef struct packed {
    logic              rs1_zero;
    logic              rs2_zero;
    va_t               vaddr;
    logic [ASID_W-1:0] asid;
  } lcr_sfence_t;

  // WALKER
  typedef struct packed {
    walk_id_t         id;
    logic [VPN_W-1:0] vpn;
  } lcr_walk_req_t;

  typedef enum logic [1:0] {
    LEVEL_4K   = 2'd0,
    LEVEL_2M   = 2'd1,
    LEVEL_1G   = 2'd2,
    LEVEL_512G = 2'd3
  } lcr_level_e;

  typedef struct packed {
    walk_id_t   id;
    xword_t     pte;
    lcr_level_e level;
    logic       page_fault;
    logic       access_fault;
  } lcr_walk_rsp_t;

  // PTE bits
  localparam int unsigned PTE_V = 0;
  localparam int unsigned PTE_R = 1;
  localparam int unsigned PTE_W = 2;
  localparam int unsigned PTE_X = 3;
  localparam int unsigned PTE_U = 4;
  localparam int unsigned PTE_G = 5;
  localparam int unsigned PTE_A = 6;
  localparam int unsigned PTE_D = 7;
  localparam int unsigned PTE_PPN_LO = 10;

  // VRF
  typedef struct packed {logic [VREG_W-1:0] vreg;} lcr_vrf_rd_req_t;

  typedef struct packed {
    logic [VREG_W-1:0] vreg;
    logic [VLENB-1:0]  be;
    logic [VLEN-1:0]   data;
  } lcr_vrf_wr_t;

  // L2 LINK
  typedef enum logic [1:0] {
    ACQ_S   = 2'd0,  // read, L2 may grant E
    ACQ_M   = 2'd1,
    ACQ_GET = 2'd2,  // uncached read
    ACQ_PUT = 2'd3   // uncached write
  } lcr_acq_op_e;

  // Line address for ACQ_S and ACQ_M, byte address for GET and PUT
  typedef struct packed {
    lcr_acq_op_e         op;
    logic [SOURCE_W-1:0] source;
    pa_t                 addr;
    lcr_size_e           size;
    xword_t              data;     // PUT data, byte i at data[8*i+:8] counted from addr
    logic                corrupt;  // PUT data is poisoned
  } lcr_acq_t;

  typedef enum logic [2:0] {
    GNT_S      = 3'd0,
    GNT_E      = 3'd1,
    GNT_M      = 3'd2,
    GNT_DATA   = 3'd3,  // GET response, one beat, value in data[63:0]
    GNT_PUTACK = 3'd4
  } lcr_gnt_op_e;

  typedef struct packed {
    lcr_gnt_op_e           op;
    logic [SOURCE_W-1:0]   source;
    logic [SINK_W-1:0]     sink;
    logic                  beat;     // 0: line bytes 0..31, 1: bytes 32..63
    logic [BEAT_W-1:0]     data;
    logic [BEAT_ECC_W-1:0] ecc;      // check byte of word i at ecc[8*i+:8]
    logic                  corrupt;
    logic                  denied;   // access error, uncached only
  } lcr_gnt_t;

  typedef struct packed {logic [SINK_W-1:0] sink;} lcr_gack_t;

  typedef enum logic [0:0] {
    PRB_TO_S = 1'b0,
    PRB_TO_I = 1'b1
  } lcr_prb_op_e;

  typedef struct packed {
    lcr_prb_op_e            op;
    logic [LINE_ADDR_W-1:0] line;
  } lcr_prb_t;

  typedef enum logic [0:0] {
    PACK      = 1'b0,
    PACK_DATA = 1'b1   // line was M, two beats follow in this message
  } lcr_pack_op_e;

  typedef struct packed {
    lcr_pack_op_e           op;
    lcr_mesi_e              had;      // state before the probe, MESI_I when not present
    logic [LINE_ADDR_W-1:0] line;
    logic                   beat;
    logic [BEAT_W-1:0]      data;
    logic [BEAT_ECC_W-1:0]  ecc;
    logic                   corrupt;
  } lcr_pack_t;

  typedef enum logic [0:0] {
    REL      = 1'b0,  // E or S victim
    REL_DATA = 1'b1   // M victim, two beats
  } lcr_rel_op_e;

  typedef struct packed {
    lcr_rel_op_e            op;
    lcr_mesi_e              had;
    logic [LINE_ADDR_W-1:0] line;
    logic                   beat;
    logic [BEAT_W-1:0]      data;
    logic [BEAT_ECC_W-1:0]  ecc;
    logic                   corrupt;
  } lcr_rel_t;

  typedef struct packed {logic [LINE_ADDR_W-1:0] line;} lcr_rack_t;

  // PHYSICAL MEMORY ATTRIBUTES
  typedef struct packed {
    pa_t  base;
    pa_t  mask;      // region is base | (any bits of mask), mask is 2^n - 1
    logic io;        // non-cacheable, executes at the ROB head, no misaligned access
    logic atomic;    // AMO and LR/SC allowed
    logic readable;
    logic writable;
  } lcr_pma_region_t;

  localparam int unsigned PMA_NUM = 3;
  localparam lcr_pma_region_t [PMA_NUM-1:0] PMA_REGIONS_DEFAULT = '{
      // main memory, 2 GiB at 0x8000_0000
      '{
          base: 56'h00_0000_8000_0000,
          mask: 56'h00_0000_7fff_ffff,
          io: 1'b0,
          atomic: 1'b1,
          readable: 1'b1,
          writable: 1'b1
      },
      // main memory, 64 GiB at 0x10_0000_0000
      '{
          base: 56'h00_0010_0000_0000,
          mask: 56'h00_000f_ffff_ffff,
          io: 1'b0,
          atomic: 1'b1,
          readable: 1'b1,
          writable: 1'b1
      },
      // device space, 256 MiB at 0x1000_0000
      '{
          base: 56'h00_0000_1000_0000,
          mask: 56'h00_0000_0fff_ffff,
          io: 1'b1,
          atomic: 1'b0,
          readable: 1'b1,
          writable: 1'b1
      }
  };

  typedef struct packed {
    logic hit;       // some region matched
    logic io;
    logic atomic;
    logic readable;
    logic writable;
  } lcr_pma_attr_t;

  // INTERNAL: TRANSLATION
  typedef struct packed {
    logic     valid;
    va_t      vaddr;
    lcr_acc_e acc;
  } lcr_tlb_req_t;

  // hit: paddr and faults are valid; miss: replay until walk_id returns, or any walk if walk_full
  typedef struct packed {
    logic     hit;
    logic     miss;
    logic     retry;         // lost a same-cycle walk allocation, replay at once
    logic     walk_full;
    walk_id_t walk_id;
    pa_t      paddr;
    logic     page_fault;
    logic     access_fault;
  } lcr_tlb_rsp_t;

  typedef struct packed {
    logic     valid;
    walk_id_t id;
  } lcr_walk_done_t;

  // INTERNAL: REPLAY
  typedef enum logic [3:0] {
    RP_NONE      = 4'd0,
    RP_BANK      = 4'd1,   // sub-bank conflict, ready at once
    RP_TLB       = 4'd2,   // walk id
    RP_WALK_FULL = 4'd3,   // any walk done
    RP_MSHR_FULL = 4'd4,   // any MSHR freed, also set fully reserved
    RP_MSHR      = 4'd5,   // secondary miss, MSHR id
    RP_STORE     = 4'd6,   // partial overlap or missing data, SQ index
    RP_FENCE     = 4'd7,   // younger than a fence or aq op, fence done
    RP_ECC       = 4'd8,   // correctable error, ready at once with top priority
    RP_HEAD      = 4'd9,   // uncached, waits for the ROB head
    RP_TAG       = 4'd10,  // tag busy (control pipe write), ready at once
    RP_SPLIT     = 4'd11   // low half of a split load done, high half next, ready at once
  } lcr_replay_e;

  // Wake events seen by the replay controller
  typedef struct packed {
    lcr_walk_done_t walk_done;
    logic           mshr_freed;
    logic           fill_valid;
    miss_wake_t     fill_mshr;       // wake id
    logic [1:0]     sq_data_valid;   // store-data port, atomics
    sq_idx_t [1:0]  sq_data_idx;
    logic           sq_leave_valid;  // SQ entry moved to the CSB
    sq_idx_t        sq_leave_idx;
    logic           fence_done;
  } lcr_wake_t;

  // L3 outcome of one pass of a load
  typedef enum logic [1:0] {
    LD_DONE   = 2'd0,
    LD_REPLAY = 2'd1,
    LD_FAULT  = 2'd2
  } lcr_ld_outcome_e;

  typedef struct packed {
    logic            valid;
    lq_idx_t         lq_idx;
    lcr_ld_outcome_e outcome;
    lcr_replay_e     reason;
    logic [5:0]      wake_tag;  // walk id, MSHR id or SQ index by reason
    lcr_cause_e      cause;
    logic            poison;
  } lcr_ld_result_t;

  // Replay pick, registered one cycle ahead of the L0 slot it takes
  typedef struct packed {
    logic    valid;
    lq_idx_t lq_idx;
  } lcr_replay_pick_t;

  // INTERNAL: ORDERING SEARCH
  // One line of a store whose address is written this cycle, checked against younger loads.
  typedef struct packed {
    logic                   valid;
    rob_idx_t               rob_idx;
    sq_idx_t                sq_idx;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_BYTES-1:0]  mask;     // store bytes within the line
  } lcr_ord_search_t;

  // INTERNAL: FORWARDING SEARCH (L2)
  typedef struct packed {
    logic                  valid;
    lq_idx_t               lq_idx;
    pa_t                   paddr;
    lcr_size_e             size;
    sq_idx_t               sq_tail;    // SQ tail recorded at dispatch, bounds the older stores
    logic [LINE_BYTES-1:0] line_mask;  // bytes of the access within its line, built a stage early
  } lcr_fwd_req_t;

  // Bytes of an access within its line. Bytes past the line end are dropped.
  function automatic logic [LINE_BYTES-1:0] access_line_mask(logic [LINE_OFF_W-1:0] offset,
                                                             lcr_size_e size);
    logic [7:0] size_mask;
    case (size)
      SIZE_B:  size_mask = 8'h01;
      SIZE_H:  size_mask = 8'h03;
      SIZE_W:  size_mask = 8'h0f;
      default: size_mask = 8'hff;
    endcase
    return LINE_BYTES'(size_mask) << offset;
  endfunction

  // Bytes are load-relative: byte i is memory byte paddr + i.
  typedef struct packed {
    logic [7:0] mask;
    xword_t     data;
    logic       poison;
    logic       replay;    // SQ only: overlap that cannot be forwarded
    sq_idx_t    wait_idx;  // SQ only: youngest older store found, to wait for or forwarding
  } lcr_fwd_rsp_t;

  // INTERNAL: CACHE LOAD PORT
  typedef struct packed {
    logic             valid;
    logic [SET_W-1:0] set;
    logic [BANKS-1:0] banks;  // banks the access may read in L2, for the drain's load forecast
  } lcr_dc_tag_req_t;

  typedef struct packed {
    logic      valid;  // L2: op still live and needs data
    pa_t       paddr;
    lcr_size_e size;
  } lcr_dc_ld_req_t;

  typedef struct packed {
    logic             hit;
    logic [WAY_W-1:0] way;
    lcr_mesi_e        state;
    logic             tag_ce;     // correctable tag error, replay
    logic             tag_ue;     // uncorrectable tag error
    logic             granted;    // sub-bank granted, data follows in L3
    logic             mshr_wait;  // miss, wait for fill of mshr_id
    miss_wake_t       mshr_id;    // wake id of the miss entry
    logic             mshr_full;  // miss, no MSHR or set fully reserved
    logic             tag_busy;   // control pipe writes the tag row, replay
  } lcr_dc_ld_rsp_t;

  // L3: load-relative bytes read from the array with their error status
  typedef struct packed {
    xword_t                data;
    logic                  ce;
    logic                  ue;
    logic [WORD_ECC_W-1:0] syndrome;
    logic                  error_word;  // the syndrome is the second word's
  } lcr_dc_ld_data_t;

  // Vector window half: up to four consecutive words of one line, from the request's word on
  typedef struct packed {
    logic             valid;
    logic [BANKS-1:0] banks;  // banks read
    logic [BANKS-1:0] half;   // line half of each bank's word
  } lcr_dc_grp_req_t;

  typedef struct packed {
    logic [BANKS-1:0][XLEN-1:0]       data;      // word k at [k], corrected
    logic [BANKS-1:0]                 ce;
    logic [BANKS-1:0]                 ue;
    logic [BANKS-1:0][WORD_ECC_W-1:0] syndrome;
  } lcr_dc_grp_data_t;

  // INTERNAL: CSB DRAIN
  typedef struct packed {
    csb_idx_t                  csb_idx;
    logic [LINE_ADDR_W-1:0]    line;
    logic [LINE_BYTES-1:0]     mask;
    logic [LINE_BYTES*8-1:0]   data;
    logic [WORDS_PER_LINE-1:0] poison;   // word holds a byte written with poisoned data
  } lcr_drain_req_t;

  typedef enum logic [1:0] {
    DRAIN_DONE   = 2'd0,  // last array write performed this cycle
    DRAIN_NEED_M = 2'd1   // line not in E or M, retry after the miss path owns it
  } lcr_drain_status_e;

  typedef struct packed {
    logic              valid;
    csb_idx_t          csb_idx;
    lcr_drain_status_e status;
  } lcr_drain_rsp_t;

  // INTERNAL: ATOMICS
  localparam int unsigned LR_HOLD_CYCLES = 64;  // probe hold on the line after an LR

  // One atomic at the ROB head, from its tag check to its word write
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [2:0]             word;  // PA[5:3]
    logic                   lr;    // keep the line held after the read
    logic                   sc;    // end at once if the line is not in E or M
  } lcr_amo_req_t;

  // INTERNAL: ERROR EVENTS
  typedef enum logic [3:0] {
    ERR_SRC_LOAD        = 4'd0,
    ERR_SRC_DRAIN       = 4'd1,
    ERR_SRC_PROBE_EVICT = 4'd2,
    ERR_SRC_TAG         = 4'd3
  } lcr_err_src_e;

  // Event ports in priority order: load pipe 0, load pipe 1, drain, line reads, tag repair
  localparam int unsigned ERR_PORTS = 5;

  typedef struct packed {
    logic                  valid;
    logic                  uncorrectable;
    lcr_err_src_e          source;
    logic [WORD_ECC_W-1:0] syndrome;
    pa_t                   paddr;
  } lcr_err_event_t;

endpackage
