Load and store-address pipes
----------------------------

The two load pipes are identical instances of ``lcr_ldpipe``, and the store-address pipe is ``lcr_stpipe``. Every
stage ends in a register and no stage ever stalls, so a load that enters L0 in cycle t writes back or cancels at the
end of cycle t+3, and a dependent can issue in t+4.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``lcr_issue``
     - L0 source select of one load pipe and its issue ready
   * - ``lcr_agu``
     - base plus sign-extended offset, byte mask, misalignment and line crossing
   * - ``lcr_ldpipe``
     - stage registers, L1 and L2 of one load pipe, with ``lcr_pmp`` and ``lcr_pma`` inside
   * - ``lcr_ldpipe_front``
     - L0 of a load pipe (source select, address, split halves, tag read), with ``lcr_issue`` and ``lcr_agu``
       inside
   * - ``lcr_ldpipe_result``
     - L3 of a load pipe (byte merge, extension, outcome, split buffer and the results of the pass)
   * - ``lcr_ldpipe_pkg``
     - stage records and the outcome helpers that the three share
   * - ``lcr_stpipe``
     - S0 to S3 of the store-address pipe, with ``lcr_agu``, ``lcr_pmp`` and ``lcr_pma`` inside

Load pipe
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - L0
     - source select, LQ read by ``lq_idx``, address add (new issue) or LQ VA (replay), split half, tag read
       request on VA[11:6]
   * - L1
     - DTLB lookup, LQ address write, early wakeup, fence check
   * - L2
     - PMP and PMA check, cache request, SQ and CSB forwarding search, verdict of the checks that need no
       response
   * - L3
     - byte merge, extension, outcome, writeback or cancel, LQ result, fault write

The replay pick of the pipe, registered by ``lcr_replay`` one cycle earlier, always takes L0. New issue is accepted
only in a cycle without a pick, so ``ld_issue_ready_o`` is low whenever ``replay_pick_i.valid`` is high, and also
in reset and the first cycle after it. The issue port does not require valid to be held while ready is low,
because the scheduler may offer another load in the next cycle.

The issue port carries only ``lq_idx``, base, offset and base poison. Both sources therefore read the LQ entry in
L0 for its ROB index, size, zero extension and SQ tail. A replay also takes the VA recorded by its first pass, and
when that pass translated without a fault it takes the PA as well and leaves the DTLB port idle. Otherwise the
DTLB is looked up in L1 with ``ACC_LOAD``. The LQ reads these address fields, and whether the high half of a split
load is next, by the registered replay pick alone, so that the issue port's late ``lq_idx`` never reaches the VA
and tag set selects.

Every live load that accesses memory writes its LQ entry at the end of L1 (``lq_addr_wr``): VA, PA and whether the
PA is valid (DTLB hit without fault, or a reused PA). The VA is needed by later replays of the entry.

In L2 the PA from the L1/L2 register goes through ``lcr_pmp`` (``ACC_LOAD``) and ``lcr_pma``. The cache request is
valid for a translated load that passed the PMA check and is not in an I/O region. PMP does not gate it, because
the PMP compares and the sub-bank arbitration behind the request do not fit in one cycle. Instead the pipe
registers whether PMP denied a load that made a request and drives it to the cache in L3 (``dc_deny_o``), where it
stops the miss allocation of that load and its hit from ending a post-grant probe hold. So no miss is ever
requested for a denied or uncached address. A denied load may still read the tags and a sub-bank, and a correctable
error it meets is corrected and scrubbed like any other, but its outcome is the access fault of row 8. The
forwarding request goes to the SQ and the CSB for each translated load. The responses of both are registered at the
L2/L3 edge with the checks so far. The SQ's forwarded bytes arrive in L3 on ``sq_fwd_data_i``, because the SQ reads
them from the picked entry in that cycle.

In L3 the result bytes are merged as follows: the cache bytes, then the CSB bytes over them, then the SQ bytes over
those. A load that the SQ and CSB cover completely completes without the cache, even when the cache missed or the
tag port was busy. The merged bytes are sign or zero extended by size and ``zero_ext``.

Outcome
~~~~~~~

The first row that matches decides. Rows 1 to 9 are decided in L2 and registered. Rows 11 to 18 apply only when
some byte of the load comes from the cache.

.. list-table::
   :header-rows: 1
   :widths: 5 47 48

   * - Row
     - Condition
     - Outcome
   * - 1
     - base poisoned
     - done, poisoned, no fault. No tag read, lookup or request is made.
   * - 2
     - access crosses a line and the load is not the ROB head
     - replay ``RP_HEAD``, no translation
   * - 3
     - younger than ``fence_block_rob_i`` while ``fence_block_valid_i`` (checked in L1)
     - replay ``RP_FENCE``
   * - 4
     - DTLB ``retry``
     - replay ``RP_BANK``, ready at once
   * - 5
     - DTLB ``walk_full``
     - replay ``RP_WALK_FULL``
   * - 6
     - DTLB ``miss``
     - replay ``RP_TLB``, wake tag = walk id
   * - 7
     - DTLB page fault
     - fault ``CAUSE_LD_PAGE``
   * - 8
     - DTLB access fault, PMP fault, no PMA region, region not readable, or a misaligned access to an I/O region
     - fault ``CAUSE_LD_ACCESS``
   * - 9
     - I/O region
     - replay ``RP_HEAD``. At the head the load is handed to ``lcr_uncached``, and the pass that finds its
       response completes with it.
   * - 10
     - SQ ``replay``
     - replay ``RP_STORE``, wake tag = ``wait_idx``
   * - 11
     - ``tag_busy``
     - replay ``RP_TAG``
   * - 12
     - ``tag_ce`` or ``tag_ue``
     - replay ``RP_TAG``. The cache repairs the row.
   * - 13
     - miss, and the cache reports ``busy`` in L3
     - replay ``RP_TAG``
   * - 14
     - miss, and the cache reports ``mshr_wait`` in L3
     - replay ``RP_MSHR``, wake tag = ``mshr_id`` (the wake id of the miss entry)
   * - 15
     - any other miss
     - replay ``RP_MSHR_FULL``
   * - 16
     - hit without ``granted``
     - replay ``RP_BANK``
   * - 17
     - data ``ue``
     - fault ``CAUSE_HW_ERROR``
   * - 18
     - data ``ce``
     - replay ``RP_ECC``. The cache keeps the corrected words for the next pass.
   * - 19
     - a used SQ or CSB byte came from poisoned store data
     - fault ``CAUSE_HW_ERROR``
   * - 20
     - low half of a split load, otherwise
     - replay ``RP_SPLIT``, bytes kept in the split buffer
   * - 21
     - otherwise
     - done

Each outcome drives the outputs of L3 as follows:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Outcome
     - Outputs
   * - done
     - ``ld_wb`` with the data, poison set only by row 1. ``ld_result`` ``LD_DONE``.
   * - fault
     - ``ld_wb`` with data zero, poison and fault set. ``ld_result`` ``LD_FAULT`` with the cause. Fault write of
       ``lq_idx``, cause and tval = VA.
   * - replay
     - ``ld_cancel`` with the ROB index. ``ld_result`` ``LD_REPLAY`` with reason and wake tag. No writeback.

Split loads
~~~~~~~~~~~

A load whose bytes cross a line is split only while it is the ROB head, which L0 tells from the LQ read. Its
earlier passes make no access and replay with ``RP_HEAD``. At the head each half is read as the aligned word or
doubleword that holds it, so that PMP sees no 4-byte grain the half does not touch:

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Half
     - Access
     - VA of the pass
   * - low
     - word at line offset 60 when the load starts there or later, else doubleword at 56
     - the load's VA (same page, the PA offset is rounded down in L1)
   * - high
     - word at offset 0 when at most four bytes spill over, else doubleword
     - the load's line plus one, computed by the low half in L3 and kept in the split buffer, so the increment
       stays out of L0

The low half ends with ``RP_SPLIT``, which is ready at once, and leaves its bytes in the pipe's split buffer. The
LQ sets split_high and the entry's replays stay on the same pipe, so the high half finds the buffer there. It merges
the low bytes (shifted by VA[1:0]) below its own and writes back. A fault in either half writes back at once with
tval = the VA of the pass, which is the load's VA for the low half and the line boundary for the high half. Because
only the ROB head splits, one buffer a pipe is enough, and no split load can break store-load or load-load order.

Every split pass translates, because the halves can lie in different pages, and writes the LQ with the load's own
VA and the PA of the half. The ordering checks see the PA of the last pass.

``err_event_o`` reports a load pass on error log port p when a row from 12 on is reached with a data ``ce`` or
``ue``, that is, when the pass read words with an error from the RAM. A pass served by the correction buffer reads
clean words and reports nothing.

``ld_wakeup`` is raised in L1 for each load in L1, whatever its later outcome. It comes from registered state
only and is not held back by a flush in the same cycle, since all consumers of the wakeup are younger than the
load and die in the same flush. In L3 each load that is still live gives exactly one of ``ld_wb`` and
``ld_cancel``, and ``ld_result.valid`` is high in the same cycle.

Flush
~~~~~

An op is killed when ``flush_valid_i`` is high and ``rob_at_or_younger(rob_idx, flush_rob_idx_i, rob_head_i)``. It
leaves the pipe in the stage where it is killed. A load killed in L1 makes no LQ address write, and a load killed
in any stage up to L3 gives no writeback, cancel, LQ result or fault write. The tag read, the DTLB lookup and the
cache and forwarding requests of a load killed in that cycle are still sent, to keep the flush compare off those
paths. Their answers are dropped, and a DTLB miss of a killed load may still start a walk.

Store-address pipe
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - S0
     - issue register, SQ read of ROB index, op and size by ``sq_idx``, address add
   * - S1
     - DTLB port 2: ``ACC_LOAD`` for LR, ``ACC_AMO`` for SC and AMO, ``ACC_STORE`` for stores
   * - S2
     - PMP and PMA check, SQ address write, fault write, ordering search
   * - S3
     - stage register (``s3_valid_o``, SQ and ROB index)

The issue port feeds a register, so the S0 address add starts from flops. A store in that register waits while S0
is blocked, and ``sta_issue_ready_o`` is low then, from registered state only.

A store that misses the DTLB (``miss``, ``retry`` or ``walk_full``) is not written in S2. It goes back into S1 in
the next cycle and looks up again. S0 is blocked in each cycle in which S2 holds such a store, so the slot it takes
in S1 is free. Stores behind a miss wait for the walk, while loads run on.

A store whose bytes cross a line (not an atomic) goes round twice. The low half passes S1 and S2 with the store's
own VA, and PMP checks the word or doubleword that holds it, as for split loads. When it has no fault it goes back
into S1 as the high half, with the VA of the next line, and S0 is blocked for that cycle. Each half writes the SQ
(``sq_addr_wr_split_o`` on the low half, ``sq_addr_wr_high_o`` on the high half) and makes its own ordering search.
A fault of the low half ends the store, and a fault of the high half has tval = the line boundary.

In S2 every store, SC or AMO with a good address drives ``ord_search_o`` with its ROB and SQ indices, its line and
the 64-bit mask of its bytes in that line. The load queue checks it against younger loads and reports the oldest
violator one cycle later.

The SQ address write carries VA, PA, size, the cause (``CAUSE_NONE`` when the address is good), the I/O flag and a
poison flag. LR faults with the load causes and the other ops with the store causes. The first row that matches
gives the cause:

.. list-table::
   :header-rows: 1
   :widths: 5 55 40

   * - Row
     - Condition
     - Cause
   * - 1
     - base poisoned
     - none, poison flag set, no lookup and no fault write
   * - 2
     - an LR, SC or AMO is misaligned at all
     - address misaligned
   * - 3
     - DTLB page fault
     - page fault
   * - 4
     - DTLB access fault, PMP fault, no PMA region, missing read or write permission for the access kind, atomic
       to a region without ``atomic`` or to an I/O region, misaligned access to an I/O region
     - access fault

The I/O flag is set for a store to an I/O region without a fault. A fault write (``sq_idx``, cause, tval = VA) is
made whenever the cause is not ``CAUSE_NONE``, and also for an I/O store with ``CAUSE_NONE``, so that the tracker
holds its VA if the put is denied at the head. A poisoned base can only come from an older load that traps, so
the store never commits, and the poison flag tells the SQ to treat the address as unknown for good.

Timing
~~~~~~

We synthesized both pipes alone at 2.5 ns with 750 ps of input and output delay on every port. The paths that
came close are these:

- L0, the issue port through the address add into the L0/L1 register. The offset is added to the low 12 bits
  only, and the upper 52 bits are base, base + 1 or base - 1, picked by the low carry and the offset sign. The
  store pipe's S0 add starts from the issue register.
- L0, the issue port's ``lq_idx`` through the LQ read into the VA and tag set selects. The high half of a split
  load is told from the LQ VA and size alone, not from the add, and its VA comes from the split buffer. An
  increment of the LQ VA in L0 synthesized into a ripple chain across the VA.
- L2, PMP on the registered PA. The CSR side of every compare comes from ``lcr_pmp_cfg``, and PMP stays off the
  cache request valid, so the cache's RAM arbitration starts after the PMA check only.
- L2, the PA bits fan out to the tag compares, the SQ and CSB searches and the checks. The L1/L2 register keeps
  separate copies of the PA for the cache request, the SQ search and the CSB search, marked to be kept apart. The
  copies and the other request fields are zero while L2 is empty, so the top merges them with a vector lane's
  requests by an OR rather than a select on the lane's stage valid. The byte mask of the access within its line
  is built in L1 from the page offset and the access size and registered with the search request
  (``line_mask``), so the searches need no shifter.
- L0, the issue port through the LQ read of the size and the split decision into the drain's load forecast. The
  tag read carries the banks of the access, and the spill into a second bank is decided last.
- L0, the upper 52 bits of the address add. Each level of the increment and decrement prefixes is kept, because
  synthesis otherwise folds the prefix into a chain whenever the path shows some slack.
- S2, CSR inputs through PMP and PMA to the cause and I/O flag of the SQ address write, met with 1 ps by the layout
  estimate. Inside the block the SQ registers that write, so the real budget is larger than in this run.
- L2, the SQ's youngest-older select into the L2/L3 register (inside ``lcr_sq``). The SQ's data mux and byte
  shift run in L3 beside the RAM read.
- L3, the data RAM read, SECDED check and align in the cache, then the merge and extension here. ``ld_wb_o``
  leaves the block combinationally at the end of L3.

Reset
~~~~~

The valid bit of every stage is reset, and the payload registers are not, because their valid bit guards them.
Both issue readies are low in reset and in the first cycle after it.

Load pipe ports
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 8 8 50

   * - Port
     - Dir
     - Stage
     - Meaning
   * - ``replay_pick_i``
     - in
     - L0
     - replay pick for this pipe, takes L0 when valid
   * - ``ld_issue_valid_i``, ``ld_issue_ready_o``, ``ld_issue_i``
     - in/out
     - L0
     - new issue of this pipe
   * - ``lq_rd_idx_o``
     - out
     - L0
     - LQ entry read, combinational from the pick or the issue port
   * - ``lq_rd_rob_idx_i``, ``lq_rd_size_i``, ``lq_rd_zero_ext_i``, ``lq_rd_sq_tail_i``
     - in
     - L0
     - fields of that entry, combinational
   * - ``lq_rd_va_i``, ``lq_rd_pa_i``, ``lq_rd_pa_valid_i``, ``lq_rd_split_high_i``
     - in
     - L0
     - fields of the entry of ``replay_pick_i``, combinational, used only on a replay
   * - ``lq_addr_wr_valid_o``, ``_idx_o``, ``_va_o``, ``_pa_o``, ``_pa_valid_o``
     - out
     - L1
     - LQ address write, taken at the end of L1
   * - ``tlb_req_o``, ``tlb_rsp_i``
     - out/in
     - L1
     - DTLB lookup, answer combinational in the same cycle
   * - ``pmp_cfg_i``
     - in
     - L2
     - decoded PMP entries
   * - ``dc_deny_o``
     - out
     - L3
     - the cache request made in L2 failed PMP, so the cache allocates no MSHR for it
   * - ``dc_tag_req_o``
     - out
     - L0
     - tag read request, for every pass without a poisoned base, with the offset in the line and the size of the
       access, from which the cache forecasts the RAMs that the load will request in L2. A crossing load that waits
       for the ROB head reads the tags too and makes no cache request, which keeps the LQ read off the RAM enable.
   * - ``dc_ld_req_o``, ``dc_ld_rsp_i``
     - out/in
     - L2
     - cache request and response, combinational
   * - ``dc_ld_data_i``
     - in
     - L3
     - cache data of the load granted in L2
   * - ``fwd_req_o``, ``sq_fwd_rsp_i``, ``csb_fwd_rsp_i``
     - out/in
     - L2
     - forwarding search, one request to the SQ and the CSB
   * - ``sq_fwd_data_i``
     - in
     - L3
     - the SQ bytes of the search made in L2
   * - ``fence_block_valid_i``, ``fence_block_rob_i``
     - in
     - L1
     - oldest fence that holds younger loads
   * - ``flush_valid_i``, ``flush_rob_idx_i``, ``rob_head_i``
     - in
     - all
     - flush and age reference
   * - ``ld_result_o``, ``ld_result_src_o``, ``ld_result_fwd_idx_o``
     - out
     - L3
     - outcome to the LQ and ``lcr_replay``, data sources and the SQ store found
   * - ``l2_valid_o``, ``l2_lq_idx_o``
     - out
     - L2
     - load in L2, for the store-load check
   * - ``fault_wr_valid_o``, ``_lq_idx_o``, ``_cause_o``, ``_tval_o``
     - out
     - L3
     - fault record to ``lcr_fault``
   * - ``ld_wakeup_valid_o``, ``ld_wakeup_rob_idx_o``
     - out
     - L1
     - early wakeup, registered state only
   * - ``ld_cancel_valid_o``, ``ld_cancel_rob_idx_o``, ``ld_wb_valid_o``, ``ld_wb_o``
     - out
     - L3
     - cancel or writeback

Store-address pipe ports
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 8 8 50

   * - Port
     - Dir
     - Stage
     - Meaning
   * - ``sta_issue_valid_i``, ``sta_issue_ready_o``, ``sta_issue_i``
     - in/out
     - S0
     - store-address issue. Ready comes from registered state only.
   * - ``sq_rd_idx_o``, ``sq_rd_rob_idx_i``, ``sq_rd_op_i``, ``sq_rd_size_i``
     - out/in
     - S0
     - SQ static fields, combinational
   * - ``tlb_req_o``, ``tlb_rsp_i``
     - out/in
     - S1
     - DTLB port 2
   * - ``pmp_cfg_i``
     - in
     - S2
     - decoded PMP entries
   * - ``sq_addr_wr_valid_o``, ``_idx_o``, ``_va_o``, ``_pa_o``, ``_size_o``, ``_cause_o``, ``_io_o``,
       ``_poison_o``, ``_split_o``, ``_high_o``
     - out
     - S2
     - SQ address write, taken at the end of S2
   * - ``fault_wr_valid_o``, ``_sq_idx_o``, ``_cause_o``, ``_tval_o``
     - out
     - S2
     - fault record to ``lcr_fault``
   * - ``ord_search_o``
     - out
     - S2
     - store line for the ordering check (``lcr_ord_search_t``)
   * - ``s3_valid_o``, ``s3_sq_idx_o``, ``s3_rob_idx_o``
     - out
     - S3
     - store in S3, not killed in this cycle
   * - ``flush_valid_i``, ``flush_rob_idx_i``, ``rob_head_i``
     - in
     - all
     - flush and age reference

Not built yet
~~~~~~~~~~~~~

- Vector element groups, which do not enter the load pipes yet.
