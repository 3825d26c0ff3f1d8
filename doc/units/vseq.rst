Vector memory sequencer
=======================

``lcr_vseq`` runs RVV 1.0 loads and stores for VLEN 256. It keeps the descriptors of the vector operations in
flight, picks the oldest, and turns it into element accesses that it feeds into free slots of the two load pipes.
Loaded bytes are assembled into whole registers before they are written to the VRF, so every destination register
is written once. The operation-level rules (active elements, fault causes, the fill from ``vd_old``, when an
operation may run) are in ``interface.rst``. This note covers how we meet them.

The unit is split into four modules:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Job
   * - ``lcr_vseq``
     - operation slots, start conditions, younger-load hold, ``op_done`` and the fault record
   * - ``lcr_vseq_gen``
     - per-operation sequence: register rows, VRF reads, element and address generation, rewind, VRF writes
   * - ``lcr_vseq_lane``
     - one per load pipe. Carries an access through V1 to V3 beside the pipe's own L1 to L3 and returns its
       outcome.
   * - ``lcr_vseq_pkg``
     - access and outcome structs shared by the three

Operation slots
---------------

Eight slots hold the descriptors in program order, as a circular queue. A dispatch group allocates one slot per
vector operation in the cycle it enters the LQ and SQ, with the LQ or SQ index and, for loads, the SQ tail of its
dispatch slot. ``vop_issue`` writes base, stride and poison into the slot with the matching LQ or SQ index.
``disp_ready_o`` requires four free slots, counting a group that is being allocated.

A flush kills every slot at or younger than the flush index. Slots are in program order, so the survivors are a
prefix and the tail moves to the first killed slot. A slot is freed in the cycle its ``op_done`` is sent, except
that a faulted operation keeps its slot, and its fault record, until the trap flushes it.

Start conditions
----------------

Only the oldest slot runs. A load starts when all of the following hold:

- its ``vop_issue`` has arrived;
- every LQ entry from the LQ head up to its own is done or is a vector load (older vector loads have finished,
  since they ran first);
- every SQ entry from the oldest uncommitted one up to its SQ tail either has its address or carries none (fences,
  vector stores);
- no SQ entry in that range is an LR;
- no older fence holds younger loads, which the SQ's fence block tells.

We keep our own bit per SQ entry for "needs an address" (store, LR, SC, AMO) and for "is an LR", set at dispatch,
and for "address written", set by the store-address pipe's S2 write. An LR reads only at the ROB head, so the
vector load waits until it has committed rather than read a line that the LR then sees changed. Both are flops, so the start check is a range mask and an AND
over 48 and 72 bits.

A store starts when it is the ROB head and the SQ reports its stores drained. It then raises the non-speculative
request and runs from the grant. The ROB grants once, so the grant is kept in a flop until the store starts.
Requiring the CSB to be empty as well as the SQ is stronger than DR-02 needs, and costs only a few cycles at the
head.

The oldest slot that has not sent its ``op_done`` is offered as a load block in the same form as the SQ's fence
block. A faulted slot has sent it, so the slot behind it blocks instead. The top passes the older of the two
blocks to the load pipes, so every younger scalar load replays with ``RP_FENCE`` until the operation's
``op_done``. A one-cycle wake pulse goes out whenever the block moves or drops. The block's ROB index is taken
from the dispatch slot when the blocking slot is allocated in the same cycle, because a load already in L1 compares
against it in the next cycle. This keeps vector
accesses out of the store-load and load-load searches: no younger load can have executed before a vector access,
and a vector load runs only after every older store address is known. The low half of a line-crossing store that
does not fault does not count, so such a store is known only once its high half is written.

Sequence of one operation
-------------------------

``lcr_vseq_gen`` walks the destination (or store data) group one register row at a time. Row k holds register
``vd + f x R + k`` of every field f, which is exactly the set of elements ``k x 32 / dbytes`` up to
``(k + 1) x 32 / dbytes - 1``. Segment fields of one element therefore always fall in the same row.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Work
   * - ``MASK``
     - read ``vmask`` once when ``vm`` = 0
   * - ``READ``
     - read row k of every field into its row buffer: ``vd_old`` for loads, ``vd`` for stores
   * - ``ELEM``
     - issue the accesses of the row, one a cycle, reading an index register whenever the element needs another
   * - ``DRAIN``
     - wait until every access of the row has its outcome
   * - ``WRITE``
     - loads write the row buffers to ``vd + f x R + k``, one field a cycle
   * - ``REPAIR``
     - after a fault at field f > 0 of a load, re-read ``vd_old`` for fields 0 to f - 1 and restore the stop
       element's bytes
   * - ``DONE``
     - send ``op_done`` when the SQ's fence done leaves the port free

After a stop, the remaining rows of a load still pass through ``READ`` and ``WRITE``, so the whole group is
written. The row buffers are eight 32-byte registers, one per field. They take the place of the 32-byte carry
register of the plan: a unit-stride access that straddles two registers lands in one buffer byte by byte, and each
register is still written once.

Elements are generated in order with a running address. Strided and unit-stride forms add the element step
(``stride``, or ``NF x dbytes``) once per element and ``dbytes`` once per field, so there is no multiply. Indexed
forms add the zero-extended index to the base. Elements below ``vstart`` and masked-off elements are skipped at one
element a cycle without an access.

Every access carries its element, field, element address, row buffer byte and an epoch. Outcomes come back from V3
in issue order. When an access must retry, the generator rewinds to it and bumps the epoch, so accesses behind it
are dropped at V3 without effect, and the generator waits for the wake condition before issuing again. A store
writes the CSB at V3 from its access, so a rewound store access has not written anything, and each element reaches
the CSB once.

Lanes
-----

A lane takes the L0 slot of its pipe only when no replay pick holds it, and the pipe's ``ld_issue_ready_o`` is
held low in that cycle. The pipe then has a bubble that travels down with the access, and the top selects the
lane's requests into the tag read (V0), the DTLB port (V1), the PMP and PMA check, the cache load request and the
SQ and CSB search (V2), and the error event (V3).

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - V0
     - misalignment check, tag read request
   * - V1
     - DTLB lookup with ``ACC_LOAD`` or ``ACC_STORE``
   * - V2
     - PMP and PMA check, cache load request and SQ and CSB search (loads)
   * - V3
     - outcome: done with data, retry with its wake, or fault with its cause

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Retry cause
     - Wake
   * - sub-bank conflict, tag busy, TLB allocation lost
     - next cycle
   * - TLB miss or walks full
     - any walk done
   * - miss, MSHR wait or MSHRs full
     - any fill or MSHR freed
   * - overlap with an SQ or CSB store
     - an SQ entry leaves, or 16 cycles
   * - CSB not ready (stores)
     - next cycle

Any wake, or 16 cycles with none, restarts the generator, so a missed event costs time and never hangs it.

Faults
------

The first access that comes back with a fault stops the operation. The sequencer records the cause, the access VA
as tval and the element as vstart. A fault-only-first load with the stop above element 0 records nothing and
completes with the trimmed ``vl``. The record is offered to ``lcr_fault`` on its vector port, which reports it
when the operation is the ROB head. A flush that kills the slot clears it.

Flush and reset
---------------

A flush that kills the running operation returns the generator to idle and bumps the epoch, so results still in
the lanes are dropped. A VRF read request that has been offered is held until it is taken, as the port requires,
even when its state is abandoned. Every read taken but not yet answered at the abort, and every held request taken
later, is counted, and that many responses are discarded. Every control register
is reset by ``rst_ni``. The row buffers, the mask and index buffers and the access payloads are data and are not
reset.

Not built yet
-------------

- One operation context and one access of one element field a cycle. Unit-stride groups of 32 bytes over the
  four banks, the line-crossing window over both pipes, two accesses a cycle and the second context are not built,
  so unit-stride loads stream at about one element a cycle and miss the 24-byte target (DR-11 is not met).
- Correctable errors in words read by vector accesses are taken as hardware errors.
- Younger loads are held until the vector operation's ``op_done``, also when they would take every byte from the
  SQ. A younger load can therefore forward while a fault-only-first load faults at element 0 (a corner case of
  the requirements) only between that ``op_done`` and the trap.
- Vector stores do not drive the LQ's store-load search. The hold of younger loads makes it unnecessary.
