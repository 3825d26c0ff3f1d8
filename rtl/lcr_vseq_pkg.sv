// Access and outcome types shared by the vector sequencer modules.
package lcr_vseq_pkg;
  import lcr_pkg::*;

  localparam int unsigned VSLOTS = 8;
  localparam int unsigned VSLOT_W = 3;
  localparam int unsigned EPOCH_W = 3;
  localparam int unsigned FIELDS = 8;
  localparam int unsigned FIELD_W = 3;
  localparam int unsigned VBYTE_W = 5;  // byte within a register

  localparam int unsigned GWORDS_W = 6;  // words of a group load, up to 33
  localparam int unsigned GWIN_W = 4;  // windows of a group load, up to 9

  typedef logic [EPOCH_W-1:0] epoch_t;

  // Window half of a group load, with the issue context to rewind to
  typedef struct packed {
    logic                valid;
    logic [3:0]          words;   // words of this half from va on
    logic [1:0]          pos;     // window word of the first of them
    logic                split;   // the window is split over both lanes
    logic [VSLOT_W-1:0]  slot;
    logic [VREG_W-1:0]   vd;
    logic [2:0]          rot;     // base mod 8
    logic [GWORDS_W-1:0] left;    // words from this window to the end of the operation
    logic [GWIN_W-1:0]   win;
    va_t                 win_va;
    logic [31:0]         act;     // window bytes of active elements
    logic                merge;   // the row this window completes takes bytes from vd_old
  } lcr_vgrp_t;

  // GROUP LOADS WITH INACTIVE BYTES
  localparam int unsigned GBYTE_W = 12;  // byte offset into a destination group

  // What a group load needs to find its active bytes and fill the rest
  typedef struct packed {
    logic               vm;
    logic [VREG_W-1:0]  vmask;
    logic [VREG_W-1:0]  vd_old;
    logic [1:0]         dlog;
    logic [GBYTE_W-1:0] lo;      // first active byte, vstart x dbytes
    logic [GBYTE_W-1:0] hi;      // end of the active bytes, evl x dbytes
  } lcr_vgrp_op_t;

  // One element field, from the generator into a lane
  typedef struct packed {
    logic               is_store;
    epoch_t             epoch;
    va_t                va;
    lcr_size_e          size;
    sq_idx_t            sq_tail;
    logic [VL_W-1:0]    elem;
    logic [FIELD_W-1:0] field;
    logic [2:0]         row;       // destination register row
    va_t                elem_va;   // address of field 0, for a rewind
    logic [VBYTE_W-1:0] vbyte;     // first byte in the row buffer
    xword_t             st_data;   // store bytes from lane 0 up
    lcr_vgrp_t          grp;
  } lcr_vacc_t;

  typedef enum logic [1:0] {
    VOUT_DONE  = 2'd0,
    VOUT_RETRY = 2'd1,
    VOUT_FAULT = 2'd2
  } lcr_vout_e;

  typedef enum logic [1:0] {
    VWAKE_NOW   = 2'd0,  // next cycle
    VWAKE_EVENT = 2'd1   // a walk, fill or MSHR event
  } lcr_vwake_e;

  typedef struct packed {
    lcr_vout_e  outcome;
    lcr_vwake_e wake;
    lcr_cause_e cause;
    pa_t        pa;
    xword_t     data;     // load bytes from lane 0 up
  } lcr_vres_t;

  function automatic logic [7:0] size_bytes(lcr_size_e size);
    return 8'd1 << size;
  endfunction

endpackage
