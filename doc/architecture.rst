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
  (``units/vseq.rst``). A vector store starts only with the CSB empty, so a stream of vector stores is bounded by
  the drain of 16 B a cycle and the wait at the ROB head, not by the window rate. There is no store throughput
  target.
- Correctable error. L3 registers the decode status, and L4 voids the writeback, replays the load and has the
  buffer correct the word. The second pass takes the word from the buffer in its L3, 5 cycles later than the first,
  against the limit of 6.
- Timing. A 64-bit add takes about 1.3 ns in L0. L1 holds a 48-entry CAM beside a RAM read, L2 the compares and a
  48-entry youngest-older select, L3 a RAM read with alignment and merge, whose SECDED status goes only into a
  register. Any path over 2.5 ns at the slow corner is split in RTL.
