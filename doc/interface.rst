Interface specification
=======================

This note specifies what is seen at the ports of ``lcr_lsu`` and its APB registers. It is written so that the
reference model and the testbench can be built from it alone. Types and widths are those of ``rtl/lcr_pkg.sv``.

The block is built at full size or, with ``LCR_SMALL`` defined, at the reduced sizes below. Every other size is
the same in both builds.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Size
     - Full
     - ``LCR_SMALL``
   * - LQ entries (``LQ_DEPTH``)
     - 72
     - 8
   * - SQ entries (``SQ_DEPTH``)
     - 48
     - 4
   * - CSB entries (``CSB_DEPTH``)
     - 16
     - 2
   * - MSHRs (``MSHR_NUM``)
     - 16
     - 2
   * - DTLB entries (``DTLB_ENTRIES``)
     - 48
     - 4

Clock and resets
----------------

The block has one clock, ``clk_i``, with a 2.5 ns period. Every input is sampled on its rising edge, and every
output changes on that edge, with one exception. While every MSHR is busy, the LSU offers an acquire on the MSHR
whose last grant beat is accepted in the same cycle (see L2 coherent link), so ``acq_valid_o`` and the ``source`` of
``acq_o`` follow ``gnt_valid_i`` and ``gnt_i`` within the cycle. The L2 must not make ``gnt_valid_i`` or ``gnt_i`` depend on
``acq_valid_o`` or ``acq_o`` in the same cycle, or the two sides close a combinational loop.

There are two reset domains on that clock. Both resets are active low and asynchronous, and their deassertion is
synchronized to ``clk_i`` outside the block.

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - Reset
     - Resets
     - While asserted
   * - ``rst_ni``
     - queues, pipes, DTLB, CSB, cache state (all lines become Invalid), MSHRs, link state
     - every ready output of the LSU ports is low and every valid output is low. The APB port and the error log
       keep working.
   * - ``presetn_i``
     - APB port, error log registers, error interrupt
     - ``pready_o`` and ``err_irq_o`` are low and no event is logged. The LSU runs on.

No port accepts a transfer while the logic behind it is in reset. Ready outputs are registered, so the first cycle
in which a port can accept a transfer is the cycle after the first rising edge at which ``rst_ni`` is high. A
transfer offered in the first cycle after reset is held by the sender until ready, as on any valid/ready port.

An LSU reset drops every operation in flight and every dirty line. After ``rst_ni`` rises, the LSU raises
``link_reset_req_o`` and keeps every L2 link channel idle (no valid, no ready) until it samples
``link_reset_ack_i`` high. It then drops the request. The L2 must, before it acknowledges, discard every message in
flight from or to this port, every partial beat and every ownership record it holds for this port. Loads that miss
in this window replay, so a miss in the first cycle after the acknowledge is served normally.

The walker and the VRF read port have no reset handshake. They must be reset with ``rst_ni``, or drop every request
of the LSU when it falls, so that no walk response or VRF answer comes while ``rst_ni`` is low or for a request made
before it fell. The LSU reuses walk IDs after a reset and VRF answers carry no tag, so a late walk response could
install its PTE under the VPN of a new walk, and a late VRF answer could be taken for the first read after the reset.

The error log keeps its contents through an LSU reset. Its inputs come from flops in the ``rst_ni`` domain, which
are cleared asynchronously, so the log samples ``rst_ni`` through a two-flop synchronizer of its own domain and
stages each event for two cycles before it touches a count or a record. An event whose staging window sees the
synchronized ``rst_ni`` low is dropped. Events in the last two cycles before an LSU reset can therefore be lost, but
a count or record is never partly updated.

Operation classes and queue entries
-----------------------------------

Every memory operation is dispatched once in program order and receives exactly one queue entry.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - ``op``
     - Entry
     - Notes
   * - ``OP_LOAD``, ``OP_VLOAD``
     - LQ
     - issued on a load pipe port (vector loads through ``vop_issue``)
   * - ``OP_STORE``
     - SQ
     - address on ``sta_issue``, data on ``std_issue``
   * - ``OP_LR``, ``OP_SC``, ``OP_AMO``
     - SQ
     - address on ``sta_issue``, source operand (SC, AMO) on ``std_issue``, result on ``op_done``, see Atomics
   * - ``OP_FENCE``
     - SQ
     - FENCE (``fence_pred``, ``fence_succ``, the instruction's fields with bit 3 I, bit 2 O, bit 1 R and bit 0
       W), FENCE.TSO (``fence_tso``) and FENCE.I (``fence_i``); not issued
   * - ``OP_VSTORE``
     - SQ
     - scalar operands through ``vop_issue``, data from the VRF read port

SFENCE.VMA is not dispatched. The ROB sends it on the SFENCE port when the instruction is at its head.

Dispatch
--------

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``disp_i[3:0]``
     - in
     - up to four operations, slot 0 oldest. Each slot has its own ``valid``.
   * - ``disp_ready_o``
     - out
     - registered. High when at least four LQ entries, four SQ entries and four vector operation slots are free
       and the LSU is out of reset. The LSU has eight vector operation slots, one per vector operation from
       dispatch to its ``op_done`` (or to the flush of a faulted one).
   * - ``disp_lq_idx_o[3:0]``
     - out
     - registered. The k-th LQ operation of the group, counted in slot order, takes ``disp_lq_idx_o[k]``.
   * - ``disp_sq_idx_o[3:0]``
     - out
     - registered. The same for SQ operations.
   * - ``lq_free_o``, ``sq_free_o``
     - out
     - registered free entry counts.

A group is accepted in a cycle where ``disp_ready_o`` is high and some slot is valid. Valid slots need not be
contiguous. A dispatch in a cycle where ``flush_valid_i`` is high is ignored, and the ROB dispatches it again later
if it still wants it. ``disp_ready_o`` is low in the cycle after a flush. Entry indices wrap at ``LQ_DEPTH`` (LQ)
and ``SQ_DEPTH`` (SQ). Each load records the SQ tail at its slot, which bounds its older stores. An accepted group
enters the queues one cycle after its dispatch, and the indices and free counts shown in that cycle already count
it.

Issue
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``ld_issue_valid_i[p]``, ``ld_issue_ready_o[p]``, ``ld_issue_i[p]``
     - in/out
     - load pipe p. LQ index, base register value, 12-bit immediate, poison of the base.
   * - ``sta_issue_*``
     - in/out
     - store-address pipe. SQ index, base, immediate, poison of the base.
   * - ``std_issue_*``
     - in/out
     - store data. SQ index, 64-bit data (the low bytes are used), poison. Ready is high whenever the LSU is out
       of reset.
   * - ``vop_issue_*``
     - in/out
     - scalar operands of a vector operation (base, stride, poison) by LQ or SQ index. Ready is high whenever the
       LSU is out of reset.

An operation is issued once on its port, two or more cycles after the cycle in which it was dispatched. Either load port can take any load. ``ld_issue_ready_o[p]`` is low in a
cycle where a replay or a vector access takes pipe p, so issue can be refused for any number of cycles while replays run. Store address
and store data may arrive in either order and in any cycles after dispatch. The address is ``base + sext(imm)``. An
issue in a flush cycle for an operation that the flush kills is dropped. Issuing an operation that is not dispatched
or already killed is a protocol error and is checked by an assertion.

A load whose base is poisoned does not access memory. It writes back with ``poison`` set and no fault. A store whose
base is poisoned completes with its address unknown to forwarding, and its data poison travels with the store. Its
``st_done`` has ``fault`` set, but no fault is recorded or reported at the head for it. It never commits, because
the load that poisoned its base traps first.

Load writeback
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``ld_wakeup_valid_o[p]``, ``ld_wakeup_rob_idx_o[p]``
     - out
     - L1 of pipe p. The load may write back two cycles later.
   * - ``ld_cancel_valid_o[p]``, ``ld_cancel_rob_idx_o[p]``
     - out
     - L3. The load woken two cycles earlier will not write back in this pass.
   * - ``ld_wb_valid_o[p]``, ``ld_wb_o[p]``
     - out
     - L3. ROB index, LQ index, 64-bit extended value, ``poison``, ``fault``.
   * - ``ld_late_cancel_valid_o[p]``, ``ld_late_cancel_rob_idx_o[p]``
     - out
     - L4. The writeback of the last cycle on pipe p, of this ROB index, used a word with a memory error and is
       void.

Every wakeup is followed two cycles later by exactly one writeback or cancel of the same ROB index on the same pipe,
unless a flush kills the load in between, in which case neither appears. A load issued in cycle t writes back at the
earliest in cycle t+3, so a dependent operation can issue in cycle t+4 (load-to-use of four cycles).

A writeback in cycle w with ``poison`` clear may be followed in cycle w+1 by a late cancel of the same ROB index on
the same pipe. The pipe sends it when the writeback used a cache word with a correctable or uncorrectable error,
which it learns only after the writeback. That writeback is then void. Its value must not be kept, and an operation
that was issued on it must not complete with it, including one issued in cycle w+1. The load writes back again
later, after a new wakeup. A writeback with ``poison`` or ``fault`` set is never cancelled. A writeback that no late
cancel follows in cycle w+1 is final, and each load that is not killed has exactly one final writeback. The ROB
must not commit a load before cycle w+2, where w is the cycle of its final writeback.

The fault of a load is recorded in the cycle after its final writeback, so the head fault report for a load that
wrote back with ``fault`` in cycle w comes at the earliest in cycle w+3.

``poison`` is set when the value must not be used: the load faulted or had a poisoned base. A load that finds an
uncorrectable error, or takes any byte from poisoned store data in the SQ or the CSB, faults with hardware error
(cause 19, tval = VA), so a poisoned value never commits without its exception. ``fault`` is set when a fault is recorded for the load. It is delivered
only at the ROB head through the head fault report. A value with ``poison`` clear is the architecturally correct
result of the load.

Loads return little-endian data. LB, LH and LW sign-extend, and LBU, LHU and LWU (``zero_ext``) zero-extend.

Store and operation completion
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``st_done_valid_o[1:0]``, ``st_done_o[1:0]``
     - out
     - a store's address has been translated and checked and its data is present. ROB index and ``fault``.
   * - ``op_done_valid_o``, ``op_done_o``
     - out
     - LR, SC and AMO results, fence done, vector operation done with ``vl_trim`` and the trimmed ``vl``.

Each store is reported exactly once unless it is killed. The ROB commits a store only after that report and a load
only from the second cycle after its final writeback (see Load writeback), and commits a fence, atomic or vector
operation only after its ``op_done``.

Commit and head
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``rob_head_i``
     - in
     - ROB index of the oldest uncommitted instruction before the commits of the same cycle, every cycle.
   * - ``commit_lq_cnt_i``
     - in
     - 0 to 4 LQ operations commit this cycle, oldest first.
   * - ``commit_sq_cnt_i``
     - in
     - 0 to 2 SQ operations commit this cycle, oldest first.
   * - ``head_fault_valid_o``, ``head_fault_o``
     - out
     - registered. The operation at ``rob_head_i`` has a recorded fault: ROB index, cause, tval, vstart.
   * - ``nonspec_req_o``, ``nonspec_rob_idx_o``, ``nonspec_gnt_i``
     - out/in
     - the head operation asks to make its first irreversible access.

Ages are taken relative to ``rob_head_i``. ROB index a is older than b when ``a - head < b - head`` in 8-bit
arithmetic.

A fault is reported only for the operation at the ROB head. The ROB then traps by flushing from the head's index. A
fault of a store or an atomic found at address issue is recorded in that pass, so the head fault report can come
before the store's ``st_done`` or the atomic's ``op_done``, which then carries ``fault``. Causes are the RISC-V
exception codes: load and store address-misaligned (4, 6), access fault (5, 7), page fault (13, 15) and hardware
error (19) for an uncorrectable data error. tval is the faulting virtual address, which for a vector operation is the
address of the faulting access, with ``vstart`` its element index.

An AMO, an SC, an LR, an uncached access and a vector store change memory or a device when they execute, so they
must never be flushed afterwards. Before its first such access the operation raises ``nonspec_req_o`` with its ROB index while it
is the ROB head. The ROB answers with ``nonspec_gnt_i`` in any later cycle. Once it has granted, the ROB must not
flush that operation, for an interrupt or any other reason, until it commits it or traps on its fault. A done
operation without a fault therefore commits before any interrupt is taken. A flush after the report but before the
commit would run the operation a second time (an SC would then fail and its LR/SC loop repeat its update). The LSU
keeps the request up until the grant, and drops it if a flush kills the operation first. A grant in the same cycle
as a flush that kills the requesting operation is void. The LSU then drops the request as for a flush before the
grant, so nothing reaches the cache, the link or the reservation, and the operation runs once after its refetch
with a grant of its own.

Flush
-----

The LSU registers ``rob_head_i``, the commit counts and the flush before it acts on them, so it applies each of
them one cycle after the ROB drives it. Outputs for an operation that a flush in cycle t kills (a wakeup,
writeback, cancel, late cancel, store or operation done, head fault or non-speculative request) can still appear
in cycles t and t+1 and never from cycle t+2 on. The ROB ignores those.

``flush_valid_i`` with ``flush_rob_idx_i`` kills every operation at or younger than that index that is not yet
committed. LQ and SQ tails roll back, pipe stages are killed and the vector sequencer stops. A write in the
flush cycle to a killed entry (a fault write, a writeback, a replay wake or an MSHR fill) changes nothing for it. An
MSHR always completes its fill, even when every waiting load was killed. Committed SQ entries are never killed,
because their ROB indices may already be reused. Commit and flush may come in one cycle: the commit applies first,
and the flush index must be younger than every operation committed in that cycle. Entries freed by a commit are
counted free one cycle later.

Ordering replay
---------------

``ordrep_valid_o`` with ``ordrep_rob_idx_o`` asks the ROB to flush from a load and refetch it, because it broke
store-load or load-load order. At most one load is named a cycle. The ROB answers by a flush from that index in a
later cycle, and it must not commit the named load in the cycle of the report or later. When it has several
reports pending it flushes from the oldest live one. A report for a load that a flush has already killed is
ignored, as are reports in cycles t and t+1 of a flush in cycle t that kills the load.

A load named by a report can also be the subject of a head fault report, because a load that faulted on an
uncorrectable word that an older store covers is a store-load violator. The ROB must then refetch the load by the
flush of the report and must not trap on it. The report always comes first, because it comes no later than the
store's ``st_done`` and the load reaches the ROB head only after the store commits. A refetch of a real fault
faults again.

The report is never later than the cycle in which the load could first commit. A store-load report comes no later
than the store's ``st_done``, and a load-load report comes no later than the cycle after the older load's
writeback, or after the completion of one half of an older split load, or, for an older LR, before the LR's
``op_done``. For an older vector operation either report comes before its ``op_done``.

Store-load order
~~~~~~~~~~~~~~~~

A load takes its bytes from the youngest older store that wrote them, so it goes wrong when an older store's address
becomes known only after the load has taken its data. The check runs in the cycle in which a store's address is
written (S2 of the store-address pipe), or in the cycle after the CSB accepts the bytes of a vector store access
(see Vector stores below). In that cycle the
store's bytes are compared with every live load that is younger in ROB order. A load is a violator when all of the
following hold:

- the store is a store, SC or AMO with a valid address and no fault (a poisoned base or a faulting store is not
  checked, because it never commits),
- at least one byte of the load (of either half of a split load) has the same physical address as a byte of the
  store,
- the load has taken its data, which means that in that cycle it had completed (with or without a fault), or it
  was in L3 of a load pipe with a translated address, or it was in L2 of a load pipe. A load in L3 counts whatever
  that pass turns out to be, so a pass that replays can be reported too. A load that faulted
  on an uncorrectable cache word under the store's bytes is refetched and forwards, and a refetch of any other
  fault faults again. The event of the first read stays in the error log,
- the data came from a source older than the store. The cache and the CSB are always older. An SQ forward counts
  when the forwarding store is older than the checked store, and does not count when it is younger, because that
  store covers every byte of the load. A load in L2 in the store's cycle counts whatever its source and whatever
  its pass turns out to be, because its search result is not known in time.

The oldest violator is reported in the next cycle (S3). A store that misses the DTLB writes its address, and is
checked, only in the pass that translates it. A load in L1 or earlier in that cycle searches the SQ afterwards and
sees the store, so it is not a violator.

In terms of the ports, a load whose first ``ld_issue`` was accepted in cycle u can only be reported for an older
overlapping store whose ``st_done`` comes in cycle u+3 or later, or for an older vector store. A store that misses
the DTLB writes its address late, and its ``st_done`` is late with it. A load that commits is never
left with a value that an older store of this hart should have replaced.

Two searches in one cycle (the store pipe and a vector store access), or several violators of one search, give one
report for the oldest violator. The younger ones are killed by the flush that follows. A violation and a flush in
the same cycle are both acted on. A flush that kills the oldest violator kills every younger one too, and a report
that still appears for it is ignored as above. A store in S2 that the flush kills is still checked, which is
harmless because every violator is younger and is killed as well.

Load-load order
~~~~~~~~~~~~~~~

Two loads of one address must not see the stores of other harts out of order. Every probe (``PRB_TO_S`` or
``PRB_TO_I``) that finds the line present, and every eviction, marks each live load whose physical address lies in
that line, loads in L1 to L3 included. A probe that finds its line absent in a set that has lost a way to tag
errors (see Memory errors) marks the loads of its line as well, unless it waited for the release-ack of its line,
because the lost way may have held that line. The mark is cleared when the load starts a new pass, with one
exception. The second pass of a load whose first pass read a word in error (see Memory errors) keeps the mark,
because that pass can return the corrected bytes of the first pass, which were read before the probe.

When a load completes (writes back without a fault) in cycle t, every younger live load that a probe or eviction
marked before cycle t, and that lies in the same 64-byte line and has completed or is in flight in a pipe is a
violator, and the oldest one is reported no later than cycle t+1. A writeback that a late cancel then voids counts
as a completion. The granularity is the line, so two loads of different bytes of one line can be replayed
without need. A marked load that waits for a replay is not a violator, because it reads again.

Either half of a split load takes part with its own line. A half completes when it has taken its data without a
fault, so a younger load of that half's line can be reported before the split load writes back. A load with a
poisoned base has no address and takes no part in either check.

A vector load counts as an older load of every line that it reads. When one of its accesses (one field of one
element, or the part of a group load's window that lies in one line) reads the cache in cycle t, every younger live
load that a probe or eviction marked before cycle t, and that lies in that line and has completed or is in flight
in a pipe, is a violator, and the oldest one is reported no later than cycle t+1. An access that reads the cache
and is then retried, waits on an older store or faults on an uncorrectable word counts too. A vector load is never a violator itself, because it reads
only after every older load has written back and no older LR is left.

An LR counts as an older load of its line. It reads its word at the ROB head after its non-speculative grant, and in
the cycle after that read every live load that a probe or eviction marked before then, and that lies in the LR's
line and has completed or is in flight in a pipe, is a violator. The oldest one is reported in the next cycle, no
later than the LR's ``op_done``. The line is held from the LR's tag check to the end of its hold, so no probe of it
falls between the read and the check. An LR that reads an uncorrectable word checks nothing, because it traps.

Vector stores
~~~~~~~~~~~~~

A vector store writes its bytes into the CSB one access at a time. An access is one field of one element, or one
window of a group store (see Group stores), and each access lies in one line. In the cycle after the CSB accepts an
access, its bytes are checked by the store-load rule above, with the vector store as the store. It runs at the ROB
head, so every live load is younger. A load that took the bytes from the CSB counts as having an older source even
when the vector store itself wrote them there, because a later access of the same store may write the same bytes
again. As for any store, a load in L2 in the check cycle counts, also one whose search has already found the bytes.
The CSB may refuse an access for any number of cycles while it is full, and the access is checked only after it has
been accepted. The last report of a vector store comes before its ``op_done``.

Fences
------

A fence is done (``op_done`` with ``DONE_FENCE``) only while it is the ROB head, and then as follows. "Older stores
drained" means that no older store is left in the SQ or the CSB and the drain lane is idle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fence
     - Done when
   * - predecessor W and successor R (not TSO), FENCE.I
     - older stores drained
   * - predecessor W and successor W, FENCE.TSO
     - at once. A barrier enters the CSB behind every older store, and no younger store drains past it.
   * - any other
     - at once

A fence that is done at once sends its ``op_done`` in cycle t+2, where t is the first cycle after its dispatch in
which ``rob_head_i`` names it. A fence with successor R, and FENCE.TSO, holds every younger load until it is done,
so such a load writes back only after the fence's ``op_done``.

CSR state and SFENCE.VMA
------------------------

``csr_i`` carries the privilege mode, MPRV and MPP, SUM, MXR, the satp mode and ASID, and the 16 ``pmpcfg`` and
``pmpaddr`` values. It may change only when no memory operation is in flight, as the core serializes CSR writes. The LSU registers
it, so a change applies to operations issued two or more cycles after it.
Data accesses use ``data_priv``: MPP when MPRV is set in M-mode, the current privilege otherwise.

``sfence_valid_i`` pulses for one cycle with ``sfence_i`` when SFENCE.VMA is at the ROB head. Loads and stores
younger than the fence may already have translated with the old entries, so the ROB flushes everything younger
than SFENCE.VMA when it commits it, as it does for FENCE.I. ``rs1_zero`` and
``rs2_zero`` select a fence by address, by ASID, by both or of everything. An ASID fence keeps global entries. The
LSU waits until no older store remains in the SQ or the CSB, invalidates the matching DTLB entries, marks every walk
in flight stale, and pulses ``sfence_done_o``. A second SFENCE.VMA is not sent before the first is done.

An address fence removes every DTLB entry whose page holds the address. An entry made from an Sv48 512 GiB leaf is
matched on VA[47:39] alone, so every 1 GiB piece of that leaf goes.

Translation and checks
----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Result
   * - effective privilege M, or satp mode Bare
     - no translation, PA = VA[55:0]
   * - the same with VA[63:56] not zero
     - access fault
   * - Sv39 with VA[63:38] not all equal, or Sv48 with VA[63:47] not all equal
     - page fault
   * - walker reports page fault, or leaf invalid
     - page fault
   * - walker reports access fault
     - access fault
   * - R clear (loads; MXR lets X stand for R), W clear (stores, AMOs)
     - page fault
   * - U clear in U-mode, U set in S-mode without SUM
     - page fault
   * - A clear, or D clear on a store or AMO
     - page fault (the walker does not update PTEs)
   * - superpage leaf with nonzero low PPN bits
     - page fault
   * - PMP denies any byte of the access (R for loads and LR, W for stores, R and W for SC and AMOs)
     - access fault
   * - no PMA region, or region not readable (loads and LR), writable (stores) or both (SC and AMOs)
     - access fault
   * - AMO, LR or SC to a region without atomics, or misaligned
     - access fault, address-misaligned
   * - misaligned access to an I/O region
     - access fault

Page faults take priority over access faults, which take priority over misalignment of an I/O access. Load faults
use codes 5 and 13, stores and AMOs codes 7 and 15.

The PMA table is the parameter ``PMA_REGIONS``, an array of ``PMA_NUM`` regions of type ``lcr_pma_region_t`` with
the fields ``base``, ``mask`` (the region size minus one), ``io``, ``atomic``, ``readable`` and ``writable``. Each
region must be an aligned power of two of at least one line, which elaboration checks, and a PA lies in it when
``PA & ~mask`` equals ``base``. The lowest-numbered matching region decides. The default, ``PMA_REGIONS_DEFAULT``, has three regions:

.. list-table::
   :header-rows: 1
   :widths: 10 25 15 50

   * - Region
     - Base
     - Size
     - Fields set
   * - 0
     - 0x1000_0000
     - 256 MiB
     - ``io``, ``readable``, ``writable``
   * - 1
     - 0x10_0000_0000
     - 64 GiB
     - ``atomic``, ``readable``, ``writable``
   * - 2
     - 0x8000_0000
     - 2 GiB
     - ``atomic``, ``readable``, ``writable``

Misaligned accesses
-------------------

A scalar load or store whose bytes lie in one 64-byte line is performed in one piece, aligned or not. One whose
bytes span two lines (page-crossing accesses included) is split into two halves:

- the low half holds the bytes from the VA up to the end of its line,
- the high half holds the rest, starting at the next line boundary, whose VA is the low VA rounded up to 64.

Each half translates, checks PMP and PMA on its own bytes, searches the SQ and the CSB, reads the cache, replays and
faults on its own. A split load runs its halves only while it is the ROB head, low half first. Its passes before then
replay, with no translation and no fault. The halves of a page-crossing access can therefore see different pages,
permissions and regions. An LR, SC or AMO that is misaligned faults with address-misaligned (cause 4 for LR, 6
otherwise, tval = VA) and is never split. A split access with either half in an I/O region faults with an access
fault in that half.

A split load writes back once, when its low half faults or when its high half completes or faults. Its value merges
the low half's bytes (the low end of the value) with the high half's. A half that takes poisoned store bytes faults
like any load.

A fault is recorded for the split access when either half faults, and the low half is checked first, so its fault
is the one taken when both would fault. The cause is that half's cause, and tval is the VA of that half's first
byte: the original VA for the low half and the line boundary for the high half. This is the address of the
faulting portion that the privileged specification allows.

A split store reports ``st_done`` once, after both halves have written their addresses and its data is present,
with ``fault`` set when either half faulted. Each half is a store of its own for forwarding, for the ordering check
and in the CSB:

- a younger load forwards from a half that covers every byte the load (or the load's half) reads in that line,
  and a partial overlap with a half replays as for any store,
- each half is checked against younger loads when its address is written,
- after commit the low half enters the CSB first and the high half in a later move, and the high half's line is
  written to the cache only after the low half's line has been written.

The store leaves the SQ with its high half. When the low half takes the last free CSB entry, the high half waits
in the SQ until an older entry has drained, which always happens because nothing in the CSB waits for the SQ. Until
then the store is still a committed store in the SQ. Loads forward from either half as above, a partial overlap
with either half replays until the store has left the SQ, and fences, atomics and vector stores count it as an
older store.

Corner case
~~~~~~~~~~~

A misaligned store S of 8 bytes at line X offset 60 covers X bytes 60 to 63 and line Y bytes 0 to 3. Line X holds a
double-bit error in its word 7 (bytes 56 to 63), and line Y has been probed away. A younger load of the same 8 bytes
is split like the store, and each of its halves is covered by the matching half of S, which forwards it whether S
is in the SQ or in the CSB. The load returns the bytes of S with poison and fault clear, reads neither line, makes
no miss and logs no error. A load that also needs cache bytes of word 7 of X (LW at X offset 58, say) waits while S
is in the SQ, because the overlap is partial, and then faults with hardware error (cause 19, tval = its VA) when it
reads the word. When S drains, its high half acquires Y again and writes it. Its low half is a partial write into
an uncorrectable word, so the word stays uncorrectable, and every later load of word 7 of X faults with hardware
error, the bytes of S included.

Walker
------

A DTLB miss sends ``walk_req_o`` with an ID (0 to 3) and VA[47:12] on a valid/ready handshake. At most four walks
are outstanding, with distinct IDs. The walker answers once per request with ``walk_rsp_valid_i``, in any order, with
the leaf PTE, its level (0 for 4 KiB to 3 for 512 GiB), a page fault flag or an access fault flag. The response is
always accepted. The walker reads page tables through the L2, so it sees every store that has left the CSB.

Vector memory operations
------------------------

A vector load or store is dispatched once with its descriptor in ``disp_i[k].vec`` and takes one LQ entry (loads)
or one SQ entry (stores). Its scalar operands arrive once on ``vop_issue`` by LQ or SQ index, two or more cycles
after dispatch. ``vop_issue_ready_o`` is registered and high whenever the LSU is out of reset. The LSU reads the
vector sources (mask, indices, store data and the old destination) on the VRF read port, writes the new destination
on the VRF write port, and reports the operation once on ``op_done`` with ``DONE_VECTOR``. Vector operations
start in program order and send their ``op_done`` in program order. A group load (below) can start while older
group loads are still in flight.

Descriptor
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Field
     - Meaning
   * - ``mode``
     - ``VMODE_UNIT`` (unit-stride with its segment and fault-only-first forms), ``VMODE_STRIDED``,
       ``VMODE_IDX_UNORD``, ``VMODE_IDX_ORD``, ``VMODE_WHOLE`` (whole-register), ``VMODE_MASK`` (``vlm.v``,
       ``vsm.v``)
   * - ``eew``
     - 8 << ``eew`` bits. The index width for indexed operations, the data width otherwise. Ignored for
       ``VMODE_MASK``, which uses 8.
   * - ``sew``, ``lmul``
     - ``vtype.vsew`` and ``vtype.vlmul`` as encoded in ``vtype``
   * - ``nf``
     - fields minus one (0 to 7). For ``VMODE_WHOLE`` the number of registers minus one (0, 1, 3 or 7).
   * - ``vm``
     - 1 for unmasked. ``VMODE_WHOLE`` and ``VMODE_MASK`` are always unmasked.
   * - ``ff``
     - fault-only-first, only for ``VMODE_UNIT`` loads
   * - ``vl``, ``vstart``
     - ``vl`` and ``vstart`` of the instruction. For ``VMODE_MASK`` ``vstart`` counts bytes. ``VMODE_WHOLE``
       ignores ``vl``.
   * - ``vd``
     - first register of the new destination group (loads) or of the store data group (stores)
   * - ``vd_old``
     - first register of the previous mapping of the destination group (loads)
   * - ``vs2``
     - first register of the index group (indexed operations)
   * - ``vmask``
     - physical register that holds ``v0`` (``vm`` = 0)

Register groups are contiguous physical registers, so a group is named by its first register. The descriptor
names a legal instruction. The LSU derives the following, with byte widths written ``dbytes`` and ``ibytes``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Quantity
     - Value
   * - data width ``dbytes``
     - ``1 << sew`` for indexed operations, 1 for ``VMODE_MASK``, ``1 << eew`` otherwise
   * - index width ``ibytes``
     - ``1 << eew`` (indexed operations)
   * - fields ``NF``
     - ``nf + 1``, and 1 for ``VMODE_WHOLE`` and ``VMODE_MASK``
   * - registers per field ``R``
     - LMUL for indexed operations, ``nf + 1`` for ``VMODE_WHOLE``, 1 for ``VMODE_MASK``, and
       EEW/SEW x LMUL otherwise, rounded up to 1 when it is a fraction
   * - element count ``evl``
     - ``ceil(vl / 8)`` for ``VMODE_MASK``, ``R x 32 / dbytes`` for ``VMODE_WHOLE``, ``vl`` otherwise
   * - data byte of element i, field f
     - register ``vd + f x R + floor(i x dbytes / 32)``, byte ``(i x dbytes) mod 32`` and the next
       ``dbytes - 1`` bytes
   * - index of element i
     - the ``ibytes``-byte element at register ``vs2 + floor(i x ibytes / 32)``, byte ``(i x ibytes) mod 32``,
       taken as an unsigned number
   * - address of element i, field f
     - unit-stride, whole-register and mask: ``base + (i x NF + f) x dbytes``. Strided:
       ``base + i x stride + f x dbytes`` with ``stride`` signed. Indexed: ``base + index_i + f x dbytes``.
       All modulo 2^64.

Element i is active when ``vstart <= i < evl`` and either ``vm`` is set or bit i of register ``vmask`` is set.
Every field of an active element is accessed, as one access of ``dbytes`` bytes, in element order and field order
within an element, until the operation stops. Inactive elements are never accessed and never fault. An access
takes its data no earlier than the access before it, and two accesses can take it in the same cycle, from the
same state of memory. Ordered indexed operations follow the same rule as unordered ones, which meets the element
order of ordered ones on main memory, since I/O regions are refused.

Per access the LSU checks, in this order, and the first check that fails stops the operation at that element:

.. list-table::
   :header-rows: 1
   :widths: 55 22 23

   * - Condition
     - Load cause
     - Store cause
   * - address not a multiple of ``dbytes``
     - 4
     - 6
   * - page fault from translation, as for scalar accesses
     - 13
     - 15
   * - access fault from translation, PMP denies, no PMA region, region not readable (load) or not writable (store)
     - 5
     - 7
   * - PMA region with ``io`` set. Vector accesses to I/O regions are not supported.
     - 5
     - 7
   * - uncorrectable data error in the word read
     - 19
     -

A correctable error is corrected and does not stop the operation, and a tag error makes the access wait for the
tag repair (see Memory errors). The element at which the operation stops is the
stop element, and its index is the stop index.

Load results
~~~~~~~~~~~~

A vector load writes every register of its destination group, ``vd`` to ``vd + NF x R - 1``, exactly once, with
``be`` all ones. Register ``vd + k`` takes, byte by byte, the loaded value for each byte of an active element
below the stop index, and the same byte of ``vd_old + k`` for every other byte: elements below ``vstart``,
masked-off elements, tail elements and bytes past ``evl``, and every field of the stop element and of the elements
after it. Tail and masked-off elements are therefore undisturbed under every ``vta`` and ``vma``, which both
policies allow. The group is written in this way when the load completes and when it stops at a fault, so the ROB
keeps the new mapping when the load traps, and the restarted load finds the elements before ``vstart`` in its
``vd_old``. A poisoned base, ``vstart >= evl`` and ``evl`` = 0 load nothing and write the whole group from
``vd_old``.

Store results
~~~~~~~~~~~~~

A vector store writes each accessed field to memory, in element order and field order. When two accesses of one
store write the same byte, the later one wins, for ordered and unordered indexed stores alike. A store that stops
has written every element below the stop index and the fields of the stop element that come before the faulting
one, and nothing after. A store with a poisoned base writes nothing.

Completion, faults and restart
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - ``op_done`` and head report
   * - no stop
     - ``poison`` 0, ``fault`` 0, ``vl_trim`` 0, ``vl`` = the descriptor's ``vl``
   * - poisoned base
     - ``poison`` 1, ``fault`` 0, no head report
   * - stop at element i, fault-only-first load with i > 0
     - ``poison`` 0, ``fault`` 0, ``vl_trim`` 1, ``vl`` = i. No fault is recorded.
   * - any other stop at element i
     - ``poison`` 1, ``fault`` 1. While the operation is the ROB head, ``head_fault_o`` reports its cause,
       ``tval`` = the address of the faulting access and ``vstart`` = i.

``op_done`` follows every VRF write of a load and every memory write of a store, in a later cycle. The head report
of a vector operation appears only after its ``op_done``. The ROB traps by flushing from the operation, and a
restart with ``vstart`` = i and the new mapping as ``vd_old`` leaves the VRF and memory as an unfaulted run would.
A vector ``op_done`` never shares a cycle with the ``op_done`` of a fence or an atomic. The vector one waits.

When vector operations run
~~~~~~~~~~~~~~~~~~~~~~~~~~

A vector load accesses memory only after it has been issued on ``vop_issue``, every older vector operation has sent
its ``op_done`` or is a group load that has started, every older load has written back, every older store, SC and AMO has its whole address written
(both halves of a line-crossing store, or a low half that faulted), which is seen at the ports as its ``st_done`` or
its fault, no older LR is left uncommitted, and no older fence or atomic holds younger loads (as it holds a scalar load). Each access waits while an older store, SC or AMO in the SQ, or a store in the CSB, overlaps its bytes. An SC
or an AMO counts until it has written or failed, as it does for the store-load search of scalar loads. There is
no forwarding into vector loads.

A vector store executes when it is the ROB head, every older vector operation has sent its ``op_done`` and no
committed store or W,W barrier is left in the SQ. Older stores still in the CSB do not hold it. It raises
``nonspec_req_o`` as an uncached access does, and makes its first memory write only after ``nonspec_gnt_i``. Its
bytes reach memory after those of every older store to the same byte, and after every store that an older W,W
barrier orders before it.

A load younger than a vector operation is not held by it. It may forward from older scalar stores and write back
before the vector operation's ``op_done``. The ordering replay names a younger load that took bytes a vector store
then writes (store-load order) and one that read a line before a probe that an older vector load's access came
after (load-load order). A trap or a flush of the vector operation kills the younger loads as any flush does.
A vector operation reads a VRF register only after every older vector load whose destination group holds that
register has written it, and reads its sources after its ``vop_issue``. An element operation starts only
when every older vector operation has sent its ``op_done``. A group load may read its registers and write its
destination group before an older group load has sent its ``op_done``. The accesses of vector loads take their data in program
order, so two vector loads of one address never see the stores of other harts out of order. The ROB issues it only once every source written outside the LSU holds
its final value.

Group loads
~~~~~~~~~~~

A vector load runs as a group load when its base is not poisoned and is a multiple of ``dbytes``, and it is of
the unit-stride form with ``nf`` = 0 (fault-only-first included), of ``VMODE_WHOLE`` or of ``VMODE_MASK``. Masks,
``vstart`` and ``vl`` do not matter. A group load reads memory in windows of four aligned 8-byte words that
cover the ``R x 32`` bytes from its base, which are the memory bytes of its whole destination group. The part of a window that
lies in one line (a window half) is read only when it holds a byte of an active element. A half without one is not
translated, checked or searched, so inactive elements never fault and never wait. A half that is read searches the
SQ and the CSB with the bytes of its active elements only. Its other words lie in the same line, so in the same
page and PMA region. PMP has a 4-byte grain, so a PMP entry can deny bytes of such a word that the load does not
use. PMP is therefore decided on the load's own bytes, and a window whose words fail a word-wide check runs element
by element, which costs time only. The bytes read outside the active elements are dropped.

A group load reads ``vmask`` before its first window when ``vm`` = 0, and it reads register ``vd_old + k`` when
register ``vd + k`` has a byte that it does not load. A group load whose loaded bytes cover its whole destination
group reads no register.

Every other vector load runs one element at a time.

When a window of a group load meets a fault or an uncorrectable error, the load drops the window and every later
one, and runs again one element at a time from the first element of the first destination register that it has
not written, or from ``vstart`` when that is later. The outcome at the ports (the stop element, its cause and ``tval``, the trimmed ``vl``, and each
destination register written exactly once) is the same as for a load run one element at a time from the start.

Group stores
~~~~~~~~~~~~

A vector store runs as a group store under the same rule as a group load: its base is not poisoned and is a
multiple of ``dbytes``, and it is of the unit-stride form with ``nf`` = 0, of ``VMODE_WHOLE`` or of
``VMODE_MASK``, with any mask, ``vstart`` and ``vl``. A group store writes memory in windows of 32 aligned bytes.
Window w covers the bytes from the base rounded down to a multiple of 32, plus 32w, so a window never crosses a
line, and the windows together cover the ``R x 32`` bytes of the store data group. With an element-aligned base no
element has bytes in two windows. The bytes of active elements in a window are its active bytes, and they are the
only bytes it writes. A window without an active byte is not translated, checked or written, so inactive elements
never fault.

Each window is translated as a store and checked against PMP and PMA on every 8-byte word that holds an active byte.
A window that passes writes its active bytes into the CSB as one access, so the CSB and the store-load check see it
as one store of those bytes. Windows are written in address order. Vector stores run at the ROB head, so every live
load is younger and the order among their own accesses is not visible to loads of this hart.

A group store reads ``vmask`` when ``vm`` = 0, and every register of its store data group.

When a window meets a fault, or a word-wide PMP or PMA check that fails, the store writes no byte of that window or
of any later one. It then runs again one element at a time from the first element of that window, or from
``vstart`` when that is later. Every byte of an active element at or above ``vstart`` and below that point has
then been written exactly once, and no other byte. The outcome at the ports (the stop element, its cause and
``tval``, and the bytes written) is the same as for a store run one element at a time from the start. PMP has a
4-byte grain, so a word that a PMP entry denies in part costs time only.

Every other vector store runs one element at a time.

Flush
~~~~~

A flush kills a vector operation in any state, and from the cycle after the flush is applied there is no VRF
write, memory write, ``op_done`` or fault report for it. Registers of its new destination group written before the
flush belong to the mapping that the flush discards. A vector store cannot be flushed after its non-speculative
grant, as for uncached accesses.

Vector register file
~~~~~~~~~~~~~~~~~~~~

``vrf_rd_*`` is a valid/ready request for one 256-bit register, answered in request order by
``vrf_rd_rsp_valid_i`` with the register's contents at the time of the answer. The LSU holds the request and its
register number stable until ready. ``vrf_wr_*`` writes one register with a 32-bit byte enable and has no flow
control. Which sources are read, how often and in which order is free.

L2 coherent link
----------------

The link has three channels, each a valid/ready handshake per direction. Beats carry 256 bits with one check byte
per 64-bit word and a corrupt flag. A line is two beats, beat 0 first.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Message
     - Dir
     - Meaning
   * - ``ACQ_S``, ``ACQ_M``
     - L1 to L2
     - acquire a line for reading or for writing. ``source`` is the MSHR.
   * - ``ACQ_GET``, ``ACQ_PUT``
     - L1 to L2
     - uncached read or write of up to 8 bytes at a byte address. ``source`` is ``MSHR_NUM``.
   * - ``GNT_S``, ``GNT_E``, ``GNT_M``
     - L2 to L1
     - grant with the line data, two beats, with a ``sink`` tag.
   * - ``GNT_DATA``, ``GNT_PUTACK``
     - L2 to L1
     - uncached response, one beat. ``denied`` reports an access error.
   * - grant-ack
     - L1 to L2
     - returns the ``sink`` of a grant after its last beat is written.
   * - ``PRB_TO_S``, ``PRB_TO_I``
     - L2 to L1
     - downgrade or remove a line.
   * - ``PACK``, ``PACK_DATA``
     - L1 to L2
     - probe answer. ``had`` is the state before the probe. ``PACK`` is one beat with ``beat`` 0. ``PACK_DATA``
       is beat 0 then beat 1. It carries the line when it was M, and two corrupt beats with ``had`` I for a line
       that may have been lost (see Memory errors).
   * - ``REL``, ``REL_DATA``
     - L1 to L2
     - release of an evicted line. ``REL`` is one beat with ``beat`` 0. ``REL_DATA`` carries an M line, beat 0
       then beat 1.
   * - release-ack
     - L2 to L1
     - the L2 has taken the release.
   * - link reset
     - both
     - ``link_reset_req_o`` and ``link_reset_ack_i`` as under Clock and resets.

At most one acquire is outstanding per ``source`` from 0 to ``MSHR_NUM`` - 1. A source is free again from the cycle
in which the last beat of its grant is accepted, so an acquire accepted in that same cycle may name it, and the L2
must take it. The LSU uses this to keep each MSHR busy for no more than the L2's latency from acquire to last beat.

The L2 offers beat 1 of a grant in the cycle after beat 0 is accepted. The LSU relies on this to bound how long a
filled line stays held for the loads that wait for it (L1 data cache, Post-grant hold).

The ordering and race rules of the protocol are settled by the model check in ``doc/coherence.rst``. Check bits
arrive with the fill data and are stored as received. A beat with ``corrupt`` set is stored with a check pattern
that always decodes as uncorrectable. Probe and release data are corrected on the way out, or sent with ``corrupt``.

Probe answer time
~~~~~~~~~~~~~~~~~

The LSU offers the first beat of a probe's answer at most 637 cycles after the probe's handshake. When the LSU sends a
release of the probed line before it answers, the probe waits for the release-ack (rule 2 of the coherence protocol),
and the 637 cycles count from that release-ack instead. The L2 model checks this on every probe. The bound holds
while the L2 keeps the probe-ack channel ready, as it must, and while no bit of a tag RAM is stuck. A probe in flight
when ``rst_ni`` falls is dropped by the link reset and has no answer.

A probe that waits only because loads of this hart wait for its line (the post-grant hold) is answered sooner once
none of them waits any more. When the last such load is flushed in cycle t (the cycle in which the ROB drives
``flush_valid_i``), the first beat of the answer is offered by cycle t + 25, or 24 cycles after the probe's
handshake when that is later, as long as no pin, release or drain tag check of the line holds the probe meanwhile.

The bound is the sum of the longest waits that the design allows a probe, in the order in which they can follow
each other (L1 data cache, Answer bound):

.. list-table::
   :header-rows: 1
   :widths: 80 20

   * - Wait
     - Cycles
   * - from the handshake to the probe's first cycle in the probe register
     - 1
   * - post-grant hold of the line, counted in cycles of this probe's wait (``HOLD_CYCLES``)
     - 128
   * - drain entries that pin the line when the hold ends: 16 entries of eight partial words, 17 cycles each
     - 272
   * - drain accesses refused meanwhile by the 34 beats of the 17 grants still due, 8 line read cycles of dirty
       victims already queued and 3 scrub writes, 3 cycles each
     - 135
   * - tag repairs that the probe's own lookups ask for, 10 cycles for each of the 8 ways of its set
     - 80
   * - control pipe entry after the last wait, with one operation and two tag writes ahead of it, then the lookup
     - 5
   * - line read of an M line behind one victim line read, to the first beat
     - 16
   * - total
     - 637

The figures are those of the full size. At ``LCR_SMALL`` the drain has fewer entries and fewer grants are due,
and the same bound holds.

An atomic that holds the line, the 64 cycles of an LR hold and a following SC included, ends within the 272 cycles
of the drain entries, and it starts only when the drain lane is empty, so it never adds to them.

Uncached accesses
-----------------

Loads and stores to a PMA region with ``io`` set never use the cache. The LSU performs them one at a time, each as
one message on the acquire channel with ``MSHR_NUM`` as ``source`` and the byte address and size of the access.
``ACQ_PUT`` carries the store bytes from ``data[7:0]`` up. At most one uncached message is outstanding, and its
response is a single beat: ``GNT_DATA`` with the bytes from ``data[7:0]`` up, or ``GNT_PUTACK``. A response with
``MSHR_NUM`` as ``source`` never changes the cache and takes no grant-ack.

An I/O load is performed only when it is the ROB head and no older store is left in the SQ or the CSB. The LSU then
raises ``nonspec_req_o`` and sends ``ACQ_GET`` only after ``nonspec_gnt_i``. A flush that kills the load before the
grant drops the request, and no message is sent. The load writes back on a load pipe like any other, with its wakeup
two cycles earlier. A ``denied`` response makes it an access fault (cause 5, tval = VA) that writes back with
``poison`` and ``fault`` set.

An I/O store is performed at the ROB head, before it commits, like an I/O load. Its address and data are written
as for any store, but it reports ``st_done`` only when its put has been answered. When it is the ROB head, its data
is present and no older store is left in the SQ or the CSB, it raises ``nonspec_req_o`` and sends ``ACQ_PUT`` after
``nonspec_gnt_i``. ``ACQ_PUT`` carries ``corrupt`` set when the store data is poisoned, and the L2 keeps the written
bytes poisoned. ``GNT_PUTACK`` gives ``st_done``, with ``fault`` set when ``denied`` was set. A denied put is then
an access fault (cause 7, tval = VA) reported at the head, and the store traps instead of committing. A store that
commits leaves the SQ at once. Until its put is answered the store counts as an older store for fences,
SFENCE.VMA and later I/O loads.

Atomics
-------

LR, SC and the AMOs (``AMO_SWAP``, ``AMO_ADD``, ``AMO_XOR``, ``AMO_AND``, ``AMO_OR``, ``AMO_MIN``, ``AMO_MAX``,
``AMO_MINU``, ``AMO_MAXU``) are performed in the L1 on a line held in M, one at a time and only at the ROB head.
Each takes one SQ entry. ``size`` is ``SIZE_W`` or ``SIZE_D``, and ``amo``, ``aq`` and ``rl`` come with the dispatch.

Issue and result
~~~~~~~~~~~~~~~~

The address is issued on ``sta_issue`` like a store address, with ``imm`` zero. SC and the AMOs take their source
operand (rs2) on ``std_issue``, in either order with the address. LR takes no ``std_issue``. An atomic never reports
on ``st_done``. It reports exactly once on ``op_done`` with ``DONE_ATOMIC`` unless it is killed, and the ROB commits
it only after that report.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - ``op_done.data`` with ``poison`` and ``fault`` clear
   * - LR.W, LR.D
     - the memory value, LR.W sign-extended from 32 bits
   * - AMO*.W, AMO*.D
     - the old memory value, .W sign-extended from 32 bits (also for ``AMO_MINU`` and ``AMO_MAXU``)
   * - SC.W, SC.D
     - 0 when the store was performed, 1 when it was not

An AMO writes ``f(old, rs2)`` over the accessed bytes, with .W operating on the low 32 bits of rs2 and signed
compares for ``AMO_MIN`` and ``AMO_MAX``. A faulted atomic reports ``op_done`` with ``fault`` and ``poison`` set
and ``data`` zero, and its cause is delivered on the head fault report.

Execution order
~~~~~~~~~~~~~~~

An atomic starts when all of the following hold, and they keep holding until it ends, because nothing can commit
behind it:

- it is the ROB head (``rob_head_i`` equals its index, as registered by the LSU);
- its address has been issued, and for SC and AMO its operand too;
- no older store and no older W,W barrier is left in the SQ or the CSB, and the drain lane is idle ("older stores
  drained" as for fences). This applies to every atomic, so a relaxed AMO or SC behind ``FENCE RW,W`` never
  passes the barrier, and ``rl`` needs nothing further since every older load has committed.

An atomic with a fault found at address issue, a poisoned base or a poisoned operand touches nothing. It reports
``op_done`` with ``fault`` once it is the head with its address and operand in, without waiting for older stores,
and the head fault report shows its cause while it is the head. Any other atomic raises
``nonspec_req_o`` with its ROB index and holds it until ``nonspec_gnt_i``, and only after the grant does it make
its first cache access or change the reservation. This includes an SC without a matching reservation, because
every SC clears the reservation. A flush that kills the atomic before the grant drops the request
and leaves no state, since nothing was sent to the cache. Once granted it always finishes and reports.

``aq`` holds every younger load until the atomic's ``op_done``, as a fence with successor R does, so such a load
writes back only after that report. This applies to ``lr.aq`` as to ``sc.aq`` and the AMOs. A load with a poisoned
base reads no memory and writes back at once, also behind a fence or an ``aq`` atomic. Without ``aq`` younger loads
run as usual, except that a load overlapping the bytes of an older SC or AMO whose address is known is not forwarded
from it and waits until the atomic has left the SQ after its commit. An LR without ``aq`` holds no load, and its
read takes part in the load-load check of the ordering replay instead. SC and AMO addresses take part in the
store-load check of the ordering replay as store addresses do. Younger stores commit after the atomic and so reach
memory after it.

Cache access and holds
~~~~~~~~~~~~~~~~~~~~~~

After the grant, the atomic checks its line in the control pipe, with write permission needed (E or M, E turning into
M). A line in S or absent is acquired with ``ACQ_M``, and the check is repeated after the grant. A granted atomic
whose line is taken by a probe during its wait simply acquires it again. From its successful check the line is
held, as the drain's pinned lines are: probes to the line wait, and its way is not chosen as a victim.

- AMO: the word is read, corrected if it has a single-bit error, combined and written back in one pass. The hold
  ends with the write. It normally lasts 6 cycles. The read and the write each lose to loads for at most one cycle
  and otherwise yield only to fill beats and line reads of the control pipe on the same sub-bank, and to loads of
  a line whose probe waits on its post-grant hold. Such loads have priority for at most the 128 cycles of that
  probe's wait (``HOLD_CYCLES``), so an AMO hold lasts at most those 128 cycles plus the fill beats and line reads
  of its sub-bank.
- LR: the word is read and the reservation is set. The hold then lasts ``LR_HOLD_CYCLES`` = 64 cycles after the
  read, so that a constrained LR/SC loop reaches its SC before another hart's probe can take the line. It ends
  early at the tag check of the next atomic of this hart (normally the SC) or at an LSU reset. An atomic of the
  same line holds the line itself from the cycle after its check, so no probe passes between the two holds. A
  probe that waits for the hold keeps the checks of other atomics of the line back, but not the SC's, so an SC
  that reaches its check within the hold succeeds and the probe waits until its write.
- SC: with a valid matching reservation, the line is checked as above and the word written. A failing SC makes no
  cache access.

Reservation
~~~~~~~~~~~

The LSU keeps one reservation: a valid bit, the physical address and the size of the last LR. It is set by an LR
when it reads its word, replacing any earlier one. An SC succeeds when, at the point of its write, the reservation
is valid and its address and size equal the SC's. Then it writes and returns 0. Otherwise it writes nothing and
returns 1.

The reservation is cleared by:

- every SC that was granted, whether it succeeds or fails;
- a probe that downgrades or removes the line, and an eviction of the line;
- an SC whose tag check finds the line no longer in E or M (it fails);
- an LSU reset.

Stores of this hart, flushes and traps do not clear it. An SC that faults at address issue is never
granted and leaves the reservation as it was.

Faults
~~~~~~

Every fault is recorded when it is found and delivered only at the ROB head. No faulted atomic changes memory or
the reservation.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Condition (in priority order)
     - Cause, LR
     - Cause, SC and AMO
   * - poisoned base
     - 19
     - 19
   * - address not a multiple of the size
     - 4
     - 6
   * - page fault (as for loads and stores; SC and AMO need R and W)
     - 13
     - 15
   * - access fault, PMP, or a PMA region that is absent, I/O or without ``atomic``
     - 5
     - 7
   * - poisoned operand (``std_issue`` poison)
     - 19
     - 19
   * - uncorrectable error in the accessed word, found after the grant
     - 19
     - 19

tval is the VA for the misaligned, page and access rows and zero for the three rows of cause 19. A fault at address
issue and a poisoned operand are known before the atomic can start, so they raise no ``nonspec_req_o``. An uncorrectable
error is found after the grant: the atomic writes nothing, an LR sets no reservation, and an SC clears it.

SC and an ordering flush
~~~~~~~~~~~~~~~~~~~~~~~~

A probe takes the line in the L1 when it writes the line's state in the control pipe, which is a few cycles before
its ``PACK`` reaches the L2. An SC granted after that point fails, even if its ``op_done`` comes before the
``PACK``.

An SC at the ROB head may lose its reservation (a probe of its line) in the cycle in which a younger load is
flushed for an ordering violation. The flush is from the younger load's index, so it never kills the SC. The SC's
result is decided by the reservation alone at the point of its write: if the mark came first, the SC returns 1 and
writes nothing, otherwise it writes and returns 0, and the probe waits for the write. Either way the SC reports
exactly once, and a refetched load of the SC's bytes returns them exactly when the SC returned 0.

Memory errors
-------------

Every 8-byte data word in the cache carries 8 SECDED check bits and every tag 7. A word or tag with one bit in
error is correctable, one with two is uncorrectable. Check bits arrive with the fill data and are stored as
received, and a fill beat with ``corrupt`` set is stored so that every word of it is uncorrectable.

Loads
~~~~~

A load that reads a correctable word from the cache still returns the correct value, with ``poison`` and ``fault``
clear. Its final writeback comes at most 6 cycles later than the same load's writeback would without the error. We
count from the cycle in which ``ld_issue_ready_o[p]`` and ``ld_issue_valid_i[p]`` are both high to the cycle of
its final ``ld_wb_valid_o[p]``, which is 3 cycles for a hit without an error. The design takes 5 extra cycles (8 in
all) whatever the other pipe does, because the corrected word is held in a buffer of the load's own pipe and its
second pass takes it from there with the highest replay priority and needs no data RAM, and no hit either when a
probe or an eviction took the line in between. So a stuck bit, which shows the same error on every read, never
stops a load from completing. A fill or a store's drain write to one of the load's words between its two passes is
the exception: the buffer drops the words, and the second pass reads the array and returns the newer bytes like
any other load, which can take longer. The first pass writes back the bytes as read, and
the late cancel of the next cycle voids that writeback.

A load that reads an uncorrectable word traps at the ROB head with cause 19 (hardware error) and tval = VA. Its
first pass writes back the bytes as read and is voided by a late cancel in the next cycle, as above, and its second
pass writes back with ``poison`` and ``fault`` set and no value, 5 cycles after the first. Only words whose bytes
the load uses count. A byte taken from the SQ or the CSB hides the cache byte under it, and a load that the SQ and
CSB cover completely sees no error.

After a load has seen a correctable word, the cache writes the corrected word back into the array (a scrub) once
the control pipe and the word's RAM are free. The scrub is dropped when a store or a fill writes the word first, so it never undoes a
newer write. When a load uses two words in error, both are scrubbed, the second one or more cycles after the
first. The scrub queue holds four words, and a word that finds it full is corrected again at its next read
instead, as is the second word of a load when the same pipe corrects two words of another load before that
second word has entered the queue. A second read of a word after its scrub sees no error unless the bit is stuck.
A scrub is not an event and is invisible at the ports.

A flush that kills a load with a correctable or uncorrectable error, also in the cycle of its second pass, leaves no
state for it. The scrub of a corrected word still happens.

Vector accesses
~~~~~~~~~~~~~~~

Vector loads follow the rules of scalar loads, with these differences:

- A correctable word is corrected in the pass that reads it, and the element or window takes the corrected bytes
  without a second pass, so a stuck bit never stops a vector load. The pass logs one corrected event (source 0)
  with the word's syndrome and PA. A window half with more than one correctable word logs the lowest one.
- The word of an element access and the first word of a window half are scrubbed as for a scalar load. The
  other words of a window half are not scrubbed, so they are corrected and logged again at each read until a
  scalar load scrubs them or a store or a fill rewrites them.
- A tag error in the set makes the access retry, and the cache repairs the row as for a scalar load. The tag error
  never traps.
- A window half uses the words that hold a byte of an active element. Errors in its other words are ignored.
- An uncorrectable word makes the load stop at its first active element that uses the word, with cause 19 and
  tval = that element's address. The window half that reads it logs one uncorrected event, with the syndrome and
  PA of its lowest used word in error. The load then runs again element by element, and the element access that
  reads the word logs a second uncorrected event, because it is a second pass. When the line has been probed away
  or evicted in between, the element access finds clean data and the load completes with the window's event alone.
- A window half that is dropped, because an older window retries or faults, or because its other half retries or
  faults while it has no uncorrectable word, logs nothing. Its next pass reads the word again and logs it.
- The bytes of a vector store are written through the CSB, so errors in the old words are handled as for scalar
  stores.

Stores, probes and evictions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A store that writes a whole 8-byte word replaces it with a clean word and reads nothing, so it sees no error.
- A store that writes part of a word reads the old word first. A correctable old word is corrected before the new
  bytes are merged. An uncorrectable old word stays uncorrectable after the merge, so a later load of any byte of
  it, the new bytes included, traps with cause 19.
- ``PACK_DATA`` and ``REL_DATA`` beats carry corrected data with fresh check bits. A beat that holds an
  uncorrectable word is sent with ``corrupt`` set. The other beat of the line is unaffected.

Tags
~~~~

A load compares its tag in its own pipe's copy of the tag row. When any valid way of the set has a tag error in that
copy, the load does not use the row and replays. A load of the held line (see Where requests meet) is the exception.
It reads the held way while that way is valid, ignores tag errors in its copy and asks for no repair. The cache then
repairs the row through the control pipe: it reads the set in all three copies, takes each way from a copy where it
decodes without error, or corrected from a copy where it is correctable, and writes the repaired row to all three
copies. The replay then finds the line as it was. A tag error therefore costs a load one or more extra passes of 4
cycles and never a trap, and a row whose ways each decode in at least one copy is always repaired, uncorrectable
errors in one or two copies included. Only ways that hold a line (state other than I) are repaired and checked. The
bits of an invalid way are left as any copy held them.

Only a way that is uncorrectable in all three copies is lost. Its state is set to I, and its line cannot be
named, because its address is that tag. When the lost way was in M, its data is gone, and the L2 still records
this port as the owner. The cache then marks the set as lost. The mark is one bit a set, set by the tag repair that
loses an M way and cleared only by ``rst_ni``, after which the link reset has dropped every ownership of this port.
A lost way in E or S loses no data, and the set is not marked as lost. A lost line is never released. Any lost
way that held a line, M included, also sets a second bit of its set, which ``rst_ni`` alone clears as well. A
probe that finds its line absent in a set with that bit marks the line's loads for the load-load check (see
Load-load order), because the loss itself marks nothing.

A lost set has two effects:

- Every line filled into it afterwards is stored as uncorrectable, so a later load of any line of that set that
  misses in the cache traps with cause 19 (hardware error) and never returns the stale copy of the L2. Lines of
  the set that stayed in the cache are unaffected. A store to such a line merges over uncorrectable words as above.
- A probe that finds its line absent in a lost set answers with data marked corrupt, so the L2 learns that its
  copy is stale instead of granting it to another hart.

The second rule applies to ``PRB_TO_S`` and ``PRB_TO_I`` alike when the set is marked at the time the probe looks
up its line and finds no way holding it, which would otherwise answer ``had`` I. A probe that waited for the
release-ack of its own line is excluded and answers ``PACK`` with ``had`` I as usual, because that line was released
and not lost. Any other absent line of the set can be the lost one, so every such probe gets the same answer. The
answer is ``PACK_DATA`` with ``had`` I, beat 0 and then beat 1, each with ``corrupt`` set and zero ``data`` and
``ecc``. Like every probe of an absent line in a set that lost a way, it marks the loads of its line.

The L2 must act on this answer by its own directory entry for the port. When the entry names this port the owner
(E or M), the L2 keeps the line poisoned, as for a corrupt release beat, so that every later grant of the line
carries ``corrupt``. When the entry is S, or I because a release of the line was taken during the probe, its copy
is current and it ignores the data. The entry of this port becomes I in every case.

A lost line can also be acquired again before any probe asks for it, when a load or store of this hart misses on
it. The L2 must therefore accept ``ACQ_S`` for a line it lists this port as holding in S, E or M, and ``ACQ_M``
for one it lists in E or M, which only a loss can cause. When the entry names this port the owner (E or M), the L2
first keeps the line poisoned as above, so that the grant and every later grant of the line carry ``corrupt``.
From a sharer's entry its copy is current and it grants as usual.

Error events
~~~~~~~~~~~~

Each event below is logged with its source, syndrome and the physical address of the 8-byte word (data) or of the
line (tags, address bits 5:0 zero) in the APB error log. An event is corrected or uncorrected as given.

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Source
     - Event
     - Logged
   * - 0
     - load pass that reads a word in error from the array
     - one event per pass, uncorrected when a used word is uncorrectable. Syndrome and address of the first used
       word with a nonzero syndrome. A pass that replays before its data read (on a partial overlap with the SQ,
       a busy or erroneous tag, a miss or a sub-bank lost to another access) reads no word and logs nothing. A
       second pass served from the correction buffer logs nothing either, so a load with a correctable error logs
       exactly one corrected event, and a stuck bit logs one for each load that meets it.
       The event occurs in the cycle after the pass's writeback or cancel in cycle w, and is dropped when a flush
       that kills the load comes in cycle w or earlier. A vector access has no writeback of its own, so its w is
       the third cycle after the one in which it takes the load pipe (``ld_issue_ready_o`` low for it), and the
       same rule applies to the flush that kills its operation.
   * - 1
     - read of a partial store, and the read of an AMO, LR or SC
     - one event per word read with an error, uncorrected when it is uncorrectable. An atomic reads its one word
       once after its grant, so it logs at most one event.
   * - 2
     - probe or eviction line read, and a probe answered for a lost set
     - one event per half line (one beat) holding a word in error, uncorrected when any word of it is
       uncorrectable. Syndrome and address of the lowest word in error of that half. A probe answered with
       corrupt beats for a lost set reads nothing and logs one uncorrected event, with syndrome 0 and the address
       of the probed line. The event occurs before the first beat of the answer is offered.
   * - 3
     - tag row repair
     - one event per repair of a set. Corrected when every way was repaired, uncorrected when a way was lost.
       The syndrome (bits 6:0) is that of the lowest way in error, in the first copy in the order pipe 0, pipe 1,
       control pipe. The address is the repaired tag of that way and the set, or the set alone when it was lost.

A scrub, the repair write of a tag row and a load pass that sees a tag error are not events. A load with a tag error
can cause several repairs of its set when errors keep appearing, and each logs an event.

An event reaches the registers three cycles after it occurs (see below). Up to seven events can occur in one cycle
(two load passes, two vector accesses, a store or atomic read, a line read half and a tag repair), and all of them
are counted.

APB error log
-------------

The APB4 port is a completer with zero wait states. Every register is 32 bits. Accesses with ``pprot_i[0]`` clear
(unprivileged), to an unmapped address or writes to a read-only register complete with ``pslverr_o`` and change
nothing.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Register
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4C435201
   * - 0x004
     - ``CTRL``
     - RW
     - bit 0 interrupt enable, reset 1
   * - 0x008
     - ``STATUS``
     - RW1C
     - bit 0 corrected record valid, bit 1 uncorrected record valid, bit 2 interrupt pending. Writing 1 clears the
       bit, and clearing a record bit frees that record for the next event.
   * - 0x00C
     - ``CE_COUNT``
     - RW
     - corrected events, saturating at 0xFFFFFFFF. Any write clears it.
   * - 0x010
     - ``UE_COUNT``
     - RW
     - uncorrected events, saturating. Any write clears it.
   * - 0x014
     - ``CE_INFO``
     - RO
     - bits 7:0 syndrome, bits 11:8 source of the first corrected event
   * - 0x018, 0x01C
     - ``CE_ADDR_LO``, ``CE_ADDR_HI``
     - RO
     - physical address of the 8-byte word of the first corrected event, bits 31:0 and 55:32
   * - 0x020
     - ``UE_INFO``
     - RO
     - syndrome and source of the first uncorrected event
   * - 0x024, 0x028
     - ``UE_ADDR_LO``, ``UE_ADDR_HI``
     - RO
     - physical address of the 8-byte word of the first uncorrected event

A write and an event on the same edge are ordered write first. A count write leaves the count equal to the events
of that edge. Clearing a record bit while a new event of that kind arrives stores the new event and leaves the bit
set, and clearing ``STATUS.bit2`` while an uncorrected event arrives leaves it set. A write to ``CTRL`` or
``STATUS`` acts only when ``pstrb_i[0]`` is set, and any write to a count clears it. Reads return the registers as
they stand in the access phase. ``prdata_o`` is zero on an error response, on a write and outside access phases,
and unused bits read as zero. A record keeps its old contents after its valid bit is cleared, until the next event
replaces it, and reads zero after ``presetn_i``. An event is logged three edges after it is sampled.

Sources are 0 load data, 1 drain or atomic read, 2 probe or eviction read, 3 tag, as under Error events. ``err_irq_o`` is
high while ``STATUS.bit2`` and ``CTRL.bit0`` are set. An uncorrected event sets ``STATUS.bit2``, also when the
record is already taken. Several events in one cycle are counted in full, each count growing by the number of its
kind. When the record of a kind is free, it takes the event of that kind with the lowest source number, and pipe 0
before pipe 1 within source 0. Events of one cycle that are not recorded are still counted. The register header ``sw/lcr_errlog_regs.h`` gives these offsets and fields.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - two loads in one cycle on one sub-bank, same row
     - they share the read and both proceed
   * - two loads on one sub-bank, different rows
     - one proceeds and the other replays. Which one is free.
   * - load and drain on one sub-bank
     - the load wins, except for a drain word that has already waited once for a load and for a pinned drain
       access while a probe waits for its line. A load of the held line (a line whose probe waits on its
       post-grant hold while some load told to wait for its fill has not read it) wins in every case, also over
       an atomic's access.
   * - fill, probe or eviction and a load on one sub-bank
     - the control pipe wins and the load replays. A line read waits instead while a load of the held line's set
       is on the sub-bank.
   * - scrub and a load on one RAM
     - the load wins and the scrub waits, for up to 15 cycles
   * - control pipe tag write and a load tag read
     - the load replays, unless it reads the held line, which it reads as usual
   * - scrub and a store or fill to the same word
     - the store or fill wins and the scrub is dropped, whichever came first
   * - second pass of a load with a correctable error and a store or fill to the same word before that pass
     - the pass reads the array again and returns the newer data. A store that is still in the CSB forwards as usual.
   * - tag repair of a set and a load of that set
     - a load that reads the tag row in the cycle of the repair write, or holds the old row, replays. A load of
       the held line reads its held way instead. A repair that loses the held way ends the hold, and the line is
       then fetched again like any absent line.
   * - correctable errors on both pipes in one cycle
     - each pipe keeps its own buffer, and both loads complete within the same bound
   * - a writeback on a pipe and the late cancel of that pipe's writeback of the cycle before
     - both appear in the cycle, each with its own ROB index
   * - load and older stores to overlapping bytes in the SQ
     - the youngest older overlapping store decides: it forwards when it covers every load byte and has data,
       otherwise the load replays until its data arrives or it leaves the SQ. A split store leaves the SQ with its
       high half.
   * - the high half of a split store and a CSB whose last free entry its low half took
     - the high half waits in the SQ until an older CSB entry drains, and the store forwards and orders as a
       committed store in the SQ meanwhile
   * - load and bytes in the SQ and the CSB
     - SQ bytes over CSB bytes over cache bytes
   * - store address and store data of one entry in one cycle
     - both are written and the store is reported once
   * - committed store and the CSB entry of its line
     - the store coalesces unless a barrier is younger than the entry or its drain has started, in which case a new
       entry opens
   * - dispatch and flush in one cycle
     - the dispatch is ignored
   * - flush and a writeback, fault write, wake or fill for a killed op in one cycle
     - the killed op is left with no state. A fill still completes for the cache.
   * - commit and flush in one cycle
     - commit first. Committed stores survive.
   * - SFENCE.VMA and a walk response in one cycle
     - the response is stale. It wakes its waiters and installs nothing.
   * - probe and a drain holding its line pinned
     - the probe waits until the last pinned write
   * - probe and a line with a release outstanding
     - the probe waits for the release-ack
   * - probe after a grant of the same line
     - the probe waits until the drain that missed has checked the line and every load told to wait for it has read
       it, been flushed or gone to wait for another fill, or for at most 128 cycles of its own wait
   * - probe of a line absent from a set that lost an M line to tag errors
     - the probe answers ``PACK_DATA`` with ``had`` I and both beats corrupt, unless it waited for the release-ack
       of its line
   * - a probe that marks a younger load in a pass that reads a correctable word, then an older load of the line
       completes
     - the younger load keeps its mark through its second pass and is reported on ``ordrep``
   * - secondary miss to a line with an MSHR
     - the load joins that MSHR and replays after its fill
   * - AMO, SC or uncached store after a W,W fence barrier in the CSB
     - it waits until no older barrier remains in the SQ or the CSB
   * - probe and a line an AMO or SC holds between its tag check and its write
     - the probe waits until the write
   * - probe and the line of an LR within its hold
     - the probe waits until the hold ends, then clears the reservation
   * - probe waiting for an LR's hold and the next atomic of the same line
     - an SC checks the line within the hold, writes it and succeeds, and the probe waits until the write. Another
       atomic waits until the probe has been answered.
   * - probe or eviction of the reserved line and an SC
     - the SC fails if the probe or eviction came before its write, otherwise the probe waits for the write
   * - a flush and an atomic waiting for ``nonspec_gnt_i``
     - the request drops, nothing reaches the cache and the reservation is unchanged
   * - ``nonspec_gnt_i`` and a flush that kills the requesting operation in one cycle
     - the grant is void and the flush is acted on, as for a flush before the grant
   * - an uncached message and an MSHR acquire in one cycle
     - the uncached message goes first, unless the MSHR acquire was offered in the previous cycle and not accepted
   * - a flush and an I/O load waiting for ``nonspec_gnt_i``
     - the request drops and no message is sent
   * - a vector access and an older store to overlapping bytes in the SQ or the CSB
     - the access waits until the store has left the CSB. Nothing is forwarded.
   * - a vector store at the ROB head and a committed scalar store or W,W barrier in the SQ
     - the vector store waits until the scalar store or barrier has left the SQ. It does not wait for the CSB.
   * - a vector store access and bytes of an older store to the same address still in the CSB
     - the vector store's bytes replace the older ones for every later load and in memory
   * - a vector store access and a full CSB
     - the access waits until the CSB has a free entry, for any number of cycles. Younger loads run on meanwhile.
   * - a vector operation and a younger scalar load
     - the load is not held. It may write back before the vector operation's ``op_done``.
   * - a vector store access entering the CSB and a younger load that has taken its data, overlapping
     - the load is reported on ``ordrep`` as under Store-load order
   * - a probe or eviction and a younger load of its line that has taken its data, then an access of an older
       vector load reads the line
     - the younger load is reported on ``ordrep`` as under Load-load order
   * - a vector ``op_done`` and a fence's or an atomic's ``op_done`` in one cycle
     - the fence's or the atomic's goes first
   * - a flush and a vector store waiting for ``nonspec_gnt_i``
     - the request drops and the store writes nothing
   * - a store address and a younger load that has taken its data, overlapping
     - the load is reported on ``ordrep`` as under Ordering replay
   * - a store address and a younger load in L1 or earlier
     - the load sees the store in its SQ search
   * - a probe or eviction and a younger load of its line that has taken its data, then an older load of the line
       completes or an older LR of the line reads its word
     - the younger load is reported on ``ordrep``
   * - two ordering violations in one cycle
     - the oldest violator is reported
   * - an ordering violation and a flush in one cycle
     - both act. A violator killed by the flush is not reported.
   * - a load of bytes from a CSB entry that also holds poisoned bytes
     - only bytes written with poisoned data are poisoned. A load of clean bytes is clean, and a load of a poisoned
       byte faults with hardware error.

Test access
-----------

The testbench injects array errors through the simulation model of the RAM wrapper, which is present in every build
without ``LCR_ASAP7``. No port of the block is involved, and synthesis sees none of it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Array
     - Instance below ``lcr_lsu`` and row
   * - data RAM of bank b (PA[4:3]) and sub-bank s (set[1:0])
     - ``u_dc.u_data.g_ram[4*b+s].u_ram``, row {set[5:2], way, PA[5]}, 72 bits with the check byte in 71:64
   * - tag copy of load pipe 0, load pipe 1, control pipe
     - ``u_dc.u_tag.g_copy[0]``, ``[1]``, ``[2]``, then ``.u_ram``, row = set, way w at bits ``51*w`` and up, with
       the check bits in the top 7 of the 51

Each RAM model holds its words in ``g_flops.mem_q[row]``, which a test may change at any time. A stuck bit is made
with the model's variables ``stuck_valid``, ``stuck_row``, ``stuck_mask`` and ``stuck_value``: while ``stuck_valid``
is set, every read of ``stuck_row`` returns the bits of ``stuck_mask`` from ``stuck_value``, whatever was written.
