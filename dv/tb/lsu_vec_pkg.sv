// Vector state shared by the ROB model, the register file model and the tests.
package lsu_vec_pkg;
  import lcr_pkg::*;
  import lcr_ref_pkg::*;
  import lsu_tb_pkg::*;

  localparam int unsigned VREGS = 1 << VREG_W;

  // PHYSICAL REGISTERS
  logic [VLEN-1:0] vregs[VREGS];
  bit vreg_live[VREGS];  // destination of a live vector load, which may write it
  longint unsigned vreg_closed_edge[VREGS];  // commit or kill of its last writer
  int vreg_writes[VREGS];  // writes since the register was given to its op

  // KNOBS
  int vrf_ready_pct = 80;  // chance per cycle that the read port takes a request
  int vrf_rsp_pct = 70;  // chance per cycle that the oldest read is answered
  // A delay of 0 or more replaces the answer rate: each read is answered 0 to N cycles after the cycle that
  // follows its handshake, in request order, so a delay of 0 answers every read in the next cycle.
  int vrf_rsp_delay_min = -1;
  int vrf_rsp_delay_max = -1;
  int vrf_ready_stretch = 0;  // above 0, ready keeps each drawn value for 1 to N cycles
  bit vrf_pinned = 0;  // a plusarg set the register file knobs, and tests that sweep them keep them
  int vop_gap_pct = 20;  // chance that the vector issue port idles in a cycle
  int trap_delay_max = 0;  // cycles the ROB may wait before it takes a head fault

  // REFERENCE MODEL AND STATISTICS
  ref_vmodel vmodel;
  longint unsigned vec_loads_committed;
  longint unsigned vec_stores_committed;
  longint unsigned vec_load_bytes;  // bytes of committed vector loads
  longint unsigned vec_span_bytes;  // bytes of their elements from vstart to vl, active or not
  longint unsigned vec_group_bytes;  // bytes of their destination groups
  longint unsigned vec_traps;
  longint unsigned vec_trims;
  longint unsigned vec_kills;  // vector ops killed by a flush other than their own trap
  longint unsigned vec_poisoned;  // ops with a poisoned base done with poison
  longint unsigned vrf_reads;
  longint unsigned vrf_writes;

  function automatic byte unsigned vreg_byte(int p, int b);
    return vregs[p][8*b+:8];
  endfunction

  // A write may land while its op lives and up to two edges after a kill, as for other outputs.
  function automatic bit vreg_write_allowed(int p, longint unsigned at_edge);
    return vreg_live[p] || at_edge <= vreg_closed_edge[p] + 2;
  endfunction

endpackage
