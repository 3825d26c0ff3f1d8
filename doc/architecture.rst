Microarchitecture
=================

Lancers-LSU takes memory operations from rename in program order, runs them out of order on two load pipes and one
store-address pipe, and holds every fault until the operation is the ROB head. Rename, the ROB, the vector register
file, the page-table walker and the L2 are neighbours outside the block. The ports are specified in
``interface.rst``. This note describes how the block meets them, unit by unit.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Job
   * - ``lcr_pkg``
     - widths, enums and structs shared by every unit, PMA table
   * - ``lcr_issue``, ``lcr_agu``
     - L0 source select (replay before new issue), address add, misalignment detection
   * - ``lcr_ldpipe``, ``lcr_ldpipe_front``, ``lcr_ldpipe_result``, ``lcr_stpipe``
     - the load pipes L0 to L4 and the store-address pipe S0 to S3
   * - ``lcr_dtlb``, ``lcr_pmp_cfg``, ``lcr_pmp``, ``lcr_pma``
     - 48-entry DTLB with four walks and SFENCE.VMA, registered PMP decode, PMP and PMA checks
   * - ``lcr_lq``, ``lcr_replay``, ``lcr_fault``
     - load queue, replay wake and selection, cause and tval per entry and the head report
   * - ``lcr_sq``, ``lcr_csb``
     - store queue with forwarding and commit, committed store buffer with coalescing, drain order and fences
   * - ``lcr_dc_*``
     - tag copies, data banks, MESI state, control pipe, drain lane, MSHRs, write-back buffer, probes, link
       reset
   * - ``lcr_uncached``
     - I/O loads at the ROB head and committed I/O stores as uncached get and put messages
   * - ``lcr_amo``, ``lcr_dc_amo``
     - LR, SC and AMOs at the ROB head, reservation and AMO ALU, and their port into the cache on the drain lane's
       check and RAM slots
   * - ``lcr_vseq``, ``lcr_vseq_ctrl``, ``lcr_vseq_gen``, ``lcr_vseq_grp``, ``lcr_vseq_gst``, ``lcr_vseq_access``,
       ``lcr_vseq_lane``
     - vector operation slots and start rules, the element sequence with its VRF reads and register rows, the
       group engine for 32-byte windows with two operation contexts, the group store engine that writes 32-byte
       windows into the CSB, and one access lane beside each load pipe
   * - ``lcr_errlog``, ``lcr_sync``
     - error counts and first-error records over APB4, with the LSU reset synchronized into its domain
   * - ``lcr_sram_1p``, ``lcr_ecc_enc``, ``lcr_ecc_dec``
     - RAM wrapper with ASAP7 macro mapping, SECDED (72,64) and (51,44)

Load pipe
---------

Both load pipes are identical. A load writes back or cancels at the end of L3, four cycles after issue, and L4 acts
on the SECDED status that L3 registered.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - L0
     - source select (a replay pick registered in the previous cycle beats new issue), 64-bit address add, tag RAM
       read request on VA[11:6]
   * - L1
     - DTLB lookup beside the tag RAM read, early wakeup, PA written into the LQ entry
   * - L2
     - PMP and PMA check, way compare, SQ and CSB forwarding search, sub-bank grant
   * - L3
     - data RAM read, byte align, merge of forwarded bytes with the SQ's verdict read from its register, extension,
       writeback or cancel, SECDED status registered
   * - L4
     - late cancel of a writeback that used a word in error, result to the LQ, fault record, error event

A replay skips the add and takes its address from the LQ. The store-address pipe runs S0 (add), S1 (DTLB), S2
(PMP, PMA and SQ address write) and S3.

Unit notes
----------

Each unit has its own note, which gives its structure, tables, priorities, the outcome where requests meet on one
of its resources, its reset and what is not built yet:

- ``units/pipes.rst``: issue select, address generation, load pipes and store-address pipe
- ``units/dtlb.rst``: DTLB, walks, SFENCE.VMA, PMP and PMA
- ``units/lq.rst``: load queue, replay controller and fault tracker
- ``units/sq_csb.rst``: store queue, forwarding, fences and the committed store buffer
- ``units/dcache.rst``: the L1 data cache, hit path, control pipe, drain lane and miss path
- ``units/uncached.rst``: uncached accesses
- ``units/amo.rst``: atomics
- ``units/vseq.rst``: the vector memory sequencer
- ``units/errlog.rst``: the error log

The coherence protocol and the rules its model check settled are in ``coherence.rst``.

The top registers the ROB head, the commit counts, the flush, the CSR state and each accepted dispatch group before
any unit sees them. Every unit therefore acts on the ROB one cycle late, consistently, and the age compares, queue
pointer updates and PMP checks start from flops. The PMP entries are decoded into a second register one cycle
later, which no operation can see, because the CSR state changes only with no memory operation in flight.

Registered interfaces
---------------------

Each unit is laid out and timed alone with the block's port delays, 30% of the period on every input and output.
A path that enters a unit and leaves it again in the same cycle is left 40% of the period inside that unit, however
little logic it meets there, and in the block it runs through three units. We therefore keep every path between
units to one boundary. It starts in a register of one unit and ends in a register of the next, and no combinational
path crosses a unit from an input port to an output port. The top's registers of the ROB head, the commit counts,
the flush, the CSR state and the dispatch group count as a unit of their own. The PMP and PMA checkers are
combinational and sit inside L2 and S2 of the pipes that instantiate them, so they are not on an interface between
units, although ``lcr_pmp`` is also laid out alone.

The table lists the interfaces that each unit drives and where the register sits. "Driver" means that the signal
leaves the driving unit straight from a register, and "receiver" that it goes straight into a register of the
receiving unit. "Both" means logic on both sides, which then share the period. "Crosses" names the unit through
which a path runs from an input to the output in one cycle. The rows of ``lcr_dtlb``, ``lcr_uncached`` and
``lcr_amo`` give the design after the changes listed below, which are not built yet. The other rows were found in
the present RTL, by tracing every output bit of each unit back through its logic to registers or input ports and
every input of each unit at the top to the outputs that drive it. For ``lcr_lq`` and ``lcr_sq`` the trace agrees
with the paths that synthesis of the unit alone reports.

.. list-table::
   :header-rows: 1
   :widths: 14 14 44 28

   * - Driver
     - Receiver
     - Signals
     - Register
   * - top registers
     - every unit
     - ROB head, commit counts, flush, CSR state, dispatch group
     - driver
   * - ``lcr_pmp_cfg``
     - load pipes, store pipe, vector lanes
     - decoded PMP entries
     - driver
   * - ``lcr_lq``
     - load pipes
     - replay pick
     - driver
   * - ``lcr_lq``
     - load pipes
     - static fields read by the pipe's L0 index, VA, PA and split_high read by its replay index
     - crosses ``lcr_lq``
   * - ``lcr_lq``
     - fault tracker
     - allocations and kills of this cycle, head entry
     - crosses ``lcr_lq`` (head entry: driver, head valid, done and faulted: both)
   * - ``lcr_lq``
     - vector sequencer
     - head, allocation indices, done bits, replay pick
     - driver (head valid: both)
   * - ``lcr_lq``
     - ROB
     - ordering report from registered hit vectors
     - both
   * - ``lcr_sq``
     - load pipes, vector lanes
     - forwarding response and window overlap of the search of the cycle before
     - driver
   * - ``lcr_sq``
     - load pipes
     - forwarded bytes (L3), read by the registered pick
     - both
   * - ``lcr_sq``
     - load pipes, vector sequencer
     - fence block
     - driver
   * - ``lcr_sq``
     - store pipe
     - static fields read by the S0 index
     - crosses ``lcr_sq``
   * - ``lcr_sq``
     - LQ, vector sequencer
     - allocation indices, SQ tail of each dispatch slot, wake events, drained flag
     - driver (SQ tail of each slot, drained flag: crosses ``lcr_sq``)
   * - ``lcr_sq``
     - fault tracker
     - allocations and kills of this cycle, denied put, oldest uncommitted entry
     - crosses ``lcr_sq`` (oldest uncommitted entry: both)
   * - ``lcr_sq``
     - atomics unit
     - oldest uncommitted entry when it is an atomic, drained flag
     - both (drained flag: crosses ``lcr_sq``)
   * - ``lcr_sq``
     - CSB
     - move of the head entry, from the head copies
     - both
   * - ``lcr_sq``
     - uncached unit
     - store offer, answer acknowledge, drained flag
     - crosses ``lcr_sq`` (store offer: both)
   * - ``lcr_sq``
     - DTLB
     - drained flag
     - crosses ``lcr_sq``
   * - ``lcr_sq``
     - ROB
     - store done, fence done
     - driver
   * - ``lcr_dtlb``
     - load pipes, store pipe, vector lanes
     - entry state for the lookup in L1, S1 and V1, walk answer in L3
     - driver
   * - load pipes, store pipe, vector lanes
     - ``lcr_dtlb``
     - miss request of the L1 lookup, registered by the reader
     - driver
   * - ``lcr_dtlb``
     - LQ, vector sequencer
     - walk done
     - driver
   * - ``lcr_dtlb``
     - walker, ROB
     - walk request, SFENCE.VMA done
     - both (SFENCE.VMA done: driver)
   * - ``lcr_uncached``
     - load pipes
     - take allowed, load answer
     - driver (load done: both)
   * - ``lcr_uncached``
     - SQ
     - store answer, taken into a register by the SQ
     - receiver
   * - ``lcr_uncached``
     - cache, ROB
     - uncached acquire, non-speculative request
     - both (the acquire then crosses ``lcr_dc``)
   * - ``lcr_amo``
     - SQ
     - atomic done with its ROB index
     - driver
   * - ``lcr_amo``
     - LQ, fault tracker
     - LR check, atomic fault
     - driver
   * - ``lcr_amo``
     - cache
     - request, new word merged from the unit's own copy of the old word
     - both
   * - ``lcr_amo``
     - ROB
     - atomic ``op_done``, non-speculative request
     - both
   * - ``lcr_errlog``
     - APB, interrupt
     - read data, ready, error, interrupt
     - driver
   * - ``lcr_fault``
     - ROB
     - head fault report
     - driver
   * - ``lcr_fault``
     - atomics unit
     - cause of the oldest uncommitted SQ entry
     - crosses ``lcr_fault``
   * - load pipes
     - LQ
     - L2 index, address write (VA, PA), L4 result
     - driver (address write valid and PA: crosses the pipe, L4 result valid: crosses the pipe from the flush)
   * - load pipes
     - SQ, CSB
     - forwarding request in L2
     - both
   * - load pipes
     - LQ
     - loads in L3 and L4 for the ordering checks, L3 outcome
     - driver (L3 outcome: crosses the pipe)
   * - load pipes
     - fault tracker, error log, uncached unit
     - fault write and error event in L4, uncached take in L3
     - driver (fault write valid and take valid: crosses the pipe)
   * - load pipes
     - ROB
     - wakeup (L1), issue ready, writeback and cancel (L3), late cancel (L4)
     - driver (issue ready, writeback, cancel and late cancel valid: crosses the pipe)
   * - store pipe
     - SQ, fault tracker, LQ
     - address write, fault write and ordering search in S2
     - crosses the pipe (index and PA: driver)
   * - vector sequencer
     - LQ
     - ordering taps of V2 and V3, vector store search
     - driver (V3 read flag: both, store search: crosses the sequencer)
   * - vector sequencer
     - SQ, CSB
     - forwarding request and window bytes in V2
     - driver (request: both)
   * - vector sequencer
     - fault tracker, error log
     - vector fault, error event
     - driver (fault valid and ROB index: both, error event: crosses the sequencer into a register at the top)
   * - vector sequencer
     - load pipes, LQ, ROB
     - pipe take, dispatch ready, ``op_done``
     - crosses the sequencer
   * - vector sequencer
     - VRF
     - read and write requests
     - both
   * - ``lcr_csb``
     - load pipes, vector lanes
     - search response and window overlap of the search of the cycle before
     - driver
   * - ``lcr_csb``
     - SQ, vector sequencer
     - write ready, empty flag
     - driver (empty flag: both)
   * - ``lcr_csb``
     - cache
     - drain offer
     - driver (payload: both)
   * - ``lcr_dc``
     - load pipes, vector lanes
     - L2 response to the request of the same cycle, MSHR wait and busy in L3
     - crosses ``lcr_dc``
   * - ``lcr_dc``
     - load pipes, vector lanes
     - L3 data
     - both
   * - ``lcr_dc``
     - LQ, vector sequencer, atomics unit
     - fill and MSHR wakes, probe and eviction marks
     - driver (marks: both)
   * - ``lcr_dc``
     - CSB, SQ, uncached unit
     - drain ready, response and retry, drain busy
     - both (retry: driver, response: crosses ``lcr_dc``)
   * - ``lcr_dc``
     - error log
     - error events
     - both
   * - ``lcr_dc``
     - atomics unit
     - old word, its flags, end of the atomic
     - driver (flags: both, end: crosses ``lcr_dc``)
   * - ``lcr_dc``
     - uncached unit
     - uncached grant, acquire ready
     - crosses ``lcr_dc``
   * - ``lcr_dc``
     - L2
     - acquire, grant-ack, probe-ack, release, link reset, channel readies
     - both (grant-ack, release-ack ready: driver, acquire: crosses ``lcr_dc``)
   * - load pipes, vector lanes
     - ``lcr_dc``
     - tag read request in L0
     - crosses the pipe (from the issue port) and the sequencer
   * - load pipes, vector lanes
     - ``lcr_dc``
     - load request in L2, deny in L3
     - driver (the pipe's request: both, the pipe's deny of a fully forwarded load: crosses the pipe)

The queues register the SQ and CSB forwarding answers and the hit vectors of the ordering report, so those rows
no longer cross a unit. The queues' rows marked "crosses" become driver rows after these changes, which are not
built yet:

- ``lcr_lq`` drives the static fields of every entry and reads the replay address fields by its own pick register,
  registers its allocation report and kill vector, and works out each load's SQ tail from ``sq_alloc_idx_o``
  (``units/lq.rst``).
- ``lcr_sq`` drives the static fields of every entry for S0, registers its allocation report, kill vector, drained
  flag and uncached store offer, takes the uncached answer into a register, and checks the ROB index of an
  atomic's done itself (``units/sq_csb.rst``).

The changes behind the rows of the other planned units are these:
- ``lcr_dtlb`` drives its entries (tags, ASID, page size, PPN and permissions) from their registers, and each
  reader runs the lookup on them in L1 (S1, V1) beside the tag read, with the CSR state from the top's register.
  The PA still reaches the LQ at the end of L1, so the load-to-use and the ordering checks do not change. The reader
  registers a miss with its VPN, ASID and access, and the DTLB merges it or allocates a walk in L2, one port a cycle
  in turn as before, and answers ``walk_id``, ``walk_full`` or ``retry`` from a register in L3, where the reader
  decides rows 4 to 6 of its outcome. A registered miss whose page the DTLB has filled in the meantime is answered
  with ``retry``. A hit on a failed-walk entry is reported in the same registered request, and the DTLB removes the
  entry in L2, so a lookup in the cycle between also takes the fault, as two ports of one cycle do now. The lookup
  logic grows from three copies to five, one for each load pipe, the store pipe and each vector lane, and the
  entry bus is about 5,100 bits wide (48 entries of 107 bits).
- ``lcr_uncached`` registers ``take_ok_o``, so an uncached load at the ROB head starts one cycle later, and two
  with the SQ's registered drained flag.
- ``lcr_amo`` drives ``atomic_done_o`` from its state register with the atomic's ROB index, and merges the result
  into its own copy of the old word, registered in the first ``HELD`` cycle, instead of the cache's port. Neither
  adds a cycle.

The rows marked "crosses" in the other units remain, and each of those units needs the same kind of change.

Budgets
-------

We sized the block from the following figures. Each measured figure in the README names the make target that
produced it.

- Loads. Two pipes, and two random loads meet on one of sixteen sub-banks with probability 1/16, which leaves about
  1.94 loads a cycle before other traffic. The target is 1.8.
- Stores. The store-address pipe, the store-data port, the SQ-to-CSB move and the drain each take one store a cycle.
  With random sizes three quarters of the stores are partial words, which need a read and a write, so at 0.9 stores
  a cycle the drain needs 0.9 writes and about 0.68 reads a cycle. Two loads leave a given RAM free about 14 cycles
  in 16, so a single write slot that waits for its RAM, or a word feed that stalls on each refused read, caps stores
  near 0.88 a cycle, which the first lane measured. The drain therefore keeps a window of eight words and has two
  slots a cycle, one that writes and one that reads or writes, picked a cycle ahead against the loads' forecast RAMs
  so that the pick starts from flops and no word waits for one busy RAM while another word could go. The target is
  0.9 stores a cycle.
- Refill. 16 MSHRs x 64 B / 40 cycles = 25.6 B a cycle. That leaves under one cycle of MSHR life beyond the miss
  latency. A miss that finds every MSHR busy is therefore still allocated a miss entry (20 in all), with its way
  reserved and its victim evicted, and its acquire waits in the acquire queue. The acquire leaves in the cycle after
  a last beat frees an MSHR, so an MSHR in a stream of misses is busy only for the 40 cycles of the L2
  (``units/dcache.rst``, MSHR lifetime).
- Vector. 32 B a cycle at peak. For unit-stride loads with EEW 8 to 64, LMUL 1 to 8 and element-aligned bases about
  28 B a cycle is expected with no gap between operations. One gap cycle per operation drops it to about 23, which
  is why the sequencer's group engine has two operation contexts. The target is 24. Loads that are not group
  loads run up to two element accesses a cycle, one per load pipe. Group stores are built to write up to one
  32-byte window a cycle into the CSB within one operation, and other stores one element access a cycle
  (``units/vseq.rst``). A vector store starts behind older CSB entries, but vector stores run one at a time from
  their grant at the ROB head, so a stream of them is bounded by that time and, once the CSB fills, by the drain
  of 16 B a cycle, not by the window rate. There is no store throughput target.
- Correctable error. L3 registers the decode status, and L4 voids the writeback, replays the load and has the
  buffer correct the word. The second pass takes the word from the buffer in its L3, 5 cycles later than the first,
  against the limit of 6.
- Timing. A 64-bit add takes about 1.3 ns in L0. L1 holds a 48-entry CAM beside a RAM read, L2 the compares and a
  48-entry youngest-older select, L3 a RAM read with alignment and merge, whose SECDED status goes only into a
  register. Any path over 2.5 ns at the slow corner is split in RTL.
