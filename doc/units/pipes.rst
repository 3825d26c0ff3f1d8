Load and store-address pipes
----------------------------

The two load pipes are identical instances of ``lcr_ldpipe``, and the store-address pipe is ``lcr_stpipe``. Every
stage ends in a register and no stage ever stalls, so a load that enters L0 in cycle t writes back or cancels at the
end of cycle t+3, and a dependent can issue in t+4. The SECDED status of the data RAM read takes no part in that
writeback. L3 registers it, and L4 in cycle t+4 acts on the registered status alone. L4 voids a writeback that used
a word in error and reports the outcome of the pass to the load queue, the fault tracker and the error log.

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
     - L3 and L4 of a load pipe (byte merge, extension, outcome, split buffer, the L3/L4 register and the results
       of the pass)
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
     - byte merge, extension, outcome, writeback or cancel, decode status of the RAM words registered
   * - L4
     - late cancel of a writeback that used a word in error, LQ result, fault record, error event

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
error it meets is corrected and scrubbed like any other, but its outcome is the access fault of row 8.

The forwarding request goes to the SQ and the CSB for each translated load. The CSB's response is registered at the
L2/L3 edge with the checks so far. The SQ registers its own response at the end of L2 (``units/sq_csb.rst``), and
L3 reads the mask, poison, replay and ``wait_idx`` of the search from that register on ``sq_fwd_rsp_i``. The
forwarded bytes arrive beside them on ``sq_fwd_data_i``, because the SQ reads them from the picked entry in that
cycle. The pipe keeps no copy of the SQ's response.

In L3 the result bytes are merged as follows: the cache bytes, then the CSB bytes over them, then the SQ bytes over
those. A load that the SQ and CSB cover completely completes without the cache, even when the cache missed or the
tag port was busy. The merged bytes are sign or zero extended by size and ``zero_ext``.

L3 decides the outcome from the L2/L3 register, the SQ's response register, the uncached response and the cache's
miss outcome, but not from the decode status of the data RAM words (``ce``, ``ue``, ``syndrome`` and ``error_word``
of ``dc_ld_data_i``). A pass that takes any byte from the data RAM, which is a granted hit that the correction
buffer does not serve, therefore writes back on trust. The status goes into the L3/L4 register together with the L3
verdict, the LQ and ROB indices, the VA, the PA, the data sources and whether the pass used RAM words. Every other
outcome of L3 is final.

Late stage
~~~~~~~~~~

L4 acts on the L3/L4 register only:

- A pass that wrote back on trust with ``poison`` clear, and whose registered status shows ``ce`` or ``ue``, ends
  as a replay with ``RP_ECC``. ``ld_late_cancel`` names its ROB index in this cycle. The low half of a split load
  in the same case ends with ``RP_ECC`` in place of ``RP_SPLIT``, and needs no late cancel because it did not
  write back.
- Every other pass keeps its L3 verdict.
- ``ld_result`` carries the outcome, reason, wake tag, cause and poison to the LQ and ``lcr_replay``, with the data
  sources and the SQ store found. A fault writes its record (``lq_idx``, cause, tval = VA of the pass) to
  ``lcr_fault``.
- A pass that read a word in error from the RAM reports its error event (source 0, syndrome and PA of the first
  used word with a nonzero syndrome).

The pipe and the vector lane beside it share one error log port. A lane access reports in its V3, which is the
cycle of the L4 of a scalar load that took the L0 slot just before it, so the two reports could meet. The top
therefore registers the lane's event once more before the merge. Each report then comes four cycles after the L0
slot of its pass, and since a slot holds either a load or a lane access, the two never meet on the port. An
assertion checks this. The lane's events reach the log one cycle later than before, and the log keeps its five
ports.

``ld_wakeup`` is raised in L1 for each load in L1, whatever its later outcome. It comes from registered state
only and is not held back by a flush in the same cycle, since all consumers of the wakeup are younger than the
load and die in the same flush. In L3 each load that is still live gives exactly one of ``ld_wb`` and
``ld_cancel``. In L4 it gives ``ld_result``, and at most one late cancel, which only follows a writeback with
``poison`` clear.

A replay that is ready at once now enters L0 six cycles after its pass did, one cycle later than when the result
came in L3, because ``lcr_replay`` registers the L4 result before the search. An ``RP_ECC`` replay keeps five,
because ``lcr_replay`` picks it from the L4 result directly. The core pays for a late cancel with the reissue of
the operations it issued on the voided value in cycle w+1, and the load's final writeback comes five cycles after
the voided one.

Outcome
~~~~~~~

The first row that matches decides. Rows 1 to 9 are decided in L2 and registered, and rows 10 to 17 and 20 to 22
in L3. Rows 18 and 19 are decided in L4 from the registered decode status, and they replace an L3 outcome of done
(row 22) or of a split low half (row 21). Rows 11 to 19 apply only when some byte of the load comes from the cache.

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
     - served by the correction buffer with an uncorrectable mark
     - fault ``CAUSE_HW_ERROR``
   * - 18
     - data ``ue`` (L4)
     - replay ``RP_ECC``. The buffer keeps an uncorrectable mark for the next pass.
   * - 19
     - data ``ce`` (L4)
     - replay ``RP_ECC``. The buffer keeps the corrected words for the next pass.
   * - 20
     - a used SQ or CSB byte came from poisoned store data
     - fault ``CAUSE_HW_ERROR``
   * - 21
     - low half of a split load, otherwise
     - replay ``RP_SPLIT``, bytes kept in the split buffer
   * - 22
     - otherwise
     - done

Row 20 is known in L3 and therefore takes effect before rows 18 and 19. A load that takes a poisoned SQ or CSB byte
faults in L3 with the hardware error cause, and when it also read a word in error its event is still logged in L4.

Each outcome drives the outputs as follows:

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Outcome
     - L3
     - L4
   * - done
     - ``ld_wb`` with the data, ``poison`` set only by row 1
     - ``ld_result`` ``LD_DONE``
   * - done, then row 18 or 19
     - ``ld_wb`` with the bytes as read
     - ``ld_late_cancel`` with the ROB index. ``ld_result`` ``LD_REPLAY`` with ``RP_ECC``.
   * - fault
     - ``ld_wb`` with data zero, ``poison`` and ``fault`` set
     - ``ld_result`` ``LD_FAULT`` with the cause. Fault record of ``lq_idx``, cause and tval.
   * - replay
     - ``ld_cancel`` with the ROB index
     - ``ld_result`` ``LD_REPLAY`` with reason and wake tag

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

The low half ends with ``RP_SPLIT``, which is ready at once, and leaves its bytes in the pipe's split buffer in L3.
When L4 finds an error in a word of the low half, the half ends with ``RP_ECC`` instead and runs again, and that
pass writes the buffer again. The high half is issued only after an ``RP_SPLIT`` result, so it never merges the
bytes of a pass that had an error. The LQ sets split_high and the entry's replays stay on the same pipe, so the
high half finds the buffer there. It merges the low bytes (shifted by VA[1:0]) below its own and writes back. A
fault in either half writes back at once with tval = the VA of the pass, which is the load's VA for the low half
and the line boundary for the high half. Because only the ROB head splits, one buffer a pipe is enough, and no
split load can break store-load or load-load order.

Every split pass translates, because the halves can lie in different pages, and writes the LQ with the load's own
VA and the PA of the half. The ordering checks see the PA of the last pass.

Correction buffer
~~~~~~~~~~~~~~~~~

Each load pipe keeps three entries in ``lcr_dc_cbuf`` for the words of loads that read a word in error, and the
entries follow the registered status. The buffer's L3/L4 register takes the raw words and the place (line, way,
first word, word count) of every granted RAM read of its pipe, with their status, whatever that status is. No
decoder output therefore reaches a register enable. In L4 a pass with a correctable word and no uncorrectable one
has its words corrected and written into an entry, and its first corrected word goes to the scrub queue. A pass
with an uncorrectable word writes an entry as a mark without words, and that word is never scrubbed.

The second pass is served in its L2 when its line, first word and word count equal an entry's and its tag compare
hits that entry's way, or when it is the ``RP_ECC`` replay of the load itself. Three flops a pipe follow a live
``RP_ECC`` result of L4 into the L0 slot it takes and down to L2, and mark that pass for the cache, which serves it
when the entry names its LQ index, also when its tags are busy or in error or a probe or an eviction took the line
after the first pass (Correction buffer and scrubs in the cache note). The response then reports a granted
hit, and in L3 the words come from the buffer's output register. A pass served with an uncorrectable mark faults
with ``CAUSE_HW_ERROR`` in its L3, from the registered serve. It writes back with ``poison`` and ``fault`` set and
no value, and L4 writes its fault record. A served pass reads no RAM word and logs no event.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - First pass
     - Buffer and second pass
   * - t
     - L3. Bytes written back on trust. Words and status registered.
     -
   * - t+1
     - L4. ``ld_late_cancel``, ``RP_ECC`` result, error event.
     - Words corrected and written into an entry. ``lcr_replay`` registers the pick.
   * - t+2
     -
     - Held. Second pass in L0.
   * - t+3
     -
     - Held. L1.
   * - t+4
     -
     - Held. L2, served, and the held words move to the output register.
   * - t+5
     -
     - L3. The words come from the buffer, and the load writes back for good.

A load issued in cycle t-3 therefore writes back for good in t+5, 5 cycles later than without the error, against
the limit of 6. An entry is held for three cycles (t+2 to t+4), because the second pass reaches L2 three cycles
after the capture. A pass of the pipe that matches an entry in its L2 at t+2 or t+3 is served too and reads the
same corrected words. Fill beats and writes of either drain slot clear an entry from the L3 read on. A flush does
not clear the buffer, and the scrub of a word corrected for a killed load still happens.

A pipe can capture in every cycle, so the passes in L3 at t+1 and t+2 can capture before the second pass of the
load in L3 at t is served. Three entries keep all three loads' words. A pipe writes at most one entry a cycle and
each is held for three cycles, so at most two entries stay held past the cycle of a capture, and the capture always
finds an entry that is empty or in the last cycle of its hold. A capture whose line, first word and word count
equal a held entry's rewrites that entry instead, which keeps the places of the held entries distinct. The serve
select therefore has at most one entry for a pass, and it is taken from the place compare alone, without the late
tag compare. A newer capture on the pipe leaves the words of an older load in place until its second pass.

The buffer costs 1058 flops a pipe: 65 for the L3 place and LQ index, 211 for the L3/L4 register (two raw code
words, place, LQ index, read flag and status), 212 for each of the three entries (two words, place, LQ index, mark,
valid and a 2-bit age) and 146 for the output register. In ``make synth`` of the whole block the unit keeps
2473 flops for both pipes and the scrub queue.

A stuck bit is logged once for each load that meets it. The first pass reads the RAM and logs one event in its
L4, and the second pass is served from the buffer and logs nothing. The event of a pass is dropped when a flush
kills the load in L4 or earlier, as its late cancel, result and fault record are. A load whose entry a write drops before its second pass reads the RAM
again, and when the bit is stuck that pass logs a second event.

Load queue
~~~~~~~~~~

The LQ and ``lcr_replay`` receive the result of a pass in L4, one cycle later than before. This changes three of
their rules (``units/lq.rst``):

- ``lcr_replay`` checks a replay result against the wake events of one more past cycle, because a pass may have
  looked up its resource four cycles before it reports.
- The store-load check must see a load in L3 in the cycle of the store's S2, before the LQ entry holds its result.
  The pipe drives ``l3_load_o`` (``lcr_ord_load_t``: valid, LQ and ROB index, PA and size) from its L2/L3
  register for every pass that was not decided before the cache, and the check compares it by its own address,
  whatever its outcome.
- The load-load check of an older load is gated by the L3 outcome, ``l3_done_o`` without ``l3_fault_o``, in place
  of the L3 result. ``l3_done_o`` is set for a pass that writes back or ends the low half of a split load.

A pass that L4 turns into an ``RP_ECC`` replay has then counted for both checks, which costs at most the refetch of
a younger load. The store-load check covers a load that has taken its data as follows:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Load in the store's S2 cycle
     - Taken by
   * - L2
     - the L2 tap, whatever the outcome
   * - L3
     - ``l3_load_o``, whatever the outcome
   * - L4
     - the LQ entry, which ``ld_result_o`` marks done at the end of that cycle, and the sources of the result
   * - later
     - the LQ entry

For L4 and later the check compares the store with the entry's PA and size, which the pass wrote in L1. The pipe
also drives ``l4_load_o`` with the fields of its L4 pass, and assertions in the ordering check use both ports to
check that the entry of a load in L3 or L4 is still in flight with the same ROB index, size and 8-byte word of the
PA. The PA[2:0] of a split half can differ, because the half reads the aligned word or doubleword that holds its
bytes.

Flush
~~~~~

An op is killed when ``flush_valid_i`` is high and ``rob_at_or_younger(rob_idx, flush_rob_idx_i, rob_head_i)``. It
leaves the pipe in the stage where it is killed. A load killed in L1 makes no LQ address write, a load killed in any
stage up to L3 gives no writeback or cancel, and a load killed in any stage up to L4 gives no late cancel, LQ
result, fault record or error event. The tag read, the DTLB lookup and the cache and forwarding requests of a load
killed in that cycle are still sent, to keep the flush compare off those paths. Their answers are dropped, and a
DTLB miss of a killed load may still start a walk.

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
     - none, poison flag set, no lookup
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

The I/O flag is set for a store to an I/O region without a fault. Every pass that ends in S2, which is every pass
but a DTLB miss that goes round again and a killed one, makes a fault write (``sq_idx``, cause, tval = VA), with
``CAUSE_NONE`` where no row matches. The entry's cause is already
``CAUSE_NONE`` then, because the high half of a split store runs only after a low half without a fault, so only
the VA changes, and an I/O store keeps its VA in the tracker in case its put is denied at the head. The checks
reach the records as data and never as write enables, because the enables of 48 tval records were the end of
the longest path of ``make synth`` through the PMP check. A poisoned base can only come from an older load that traps, so
the store never commits, and the poison flag tells the SQ to treat the address as unknown for good.

Rates
~~~~~

- Load-to-use on a hit stays four cycles on either pipe. Nothing in L0 to L3 waits for the decode status, and a
  store address in the same cycle or a vector operation in flight changes nothing for a load.
- A correctable error costs 5 extra cycles (see Correction buffer), against the limit of 6.
- The RAM arbitration, the drain and the forecast stay as they are, and so does the slot that each pass takes. A
  replay reports one cycle later, which lengthens its loop by a cycle without taking another slot. A load can also
  keep its LQ entry one cycle longer, because the ROB commits it one cycle later. The load rate of 1.92 a cycle
  (``make test``, ``top_throughput``) leaves room for that against the target of 1.8.

Timing
~~~~~~

An earlier ``make synth`` of the block missed 2.5 ns at the slow corner. One of its failing paths ran from a data RAM's read
port through the SECDED flags, the L3 outcome and the fault write into the tval records of ``lcr_fault`` (-192 ps
on 141 endpoints). With the status registered at the end of L3, that path ends in the L3/L4 register, and the fault
write of L4 starts from flops. No failing path of that run starts at the tag RAMs, so the load tag copies are left
to the cache as they are (``units/dcache.rst``). The other failing paths start in the vector group engine.

We synthesized the load pipe alone after the split (``make pnr-synth PNR_TOP=lcr_ldpipe``), at 2.5 ns with 750 ps
of input and output delay on every port. It meets with 71 ps, and its worst endpoints are ``dc_tag_req_o`` and
``ld_wb_o``. The paths that came close in earlier runs of both pipes alone are these:

- L0, the issue port through the address add into the L0/L1 register. The offset is added to the low 12 bits
  only, and the upper 52 bits are base, base + 1 or base - 1, picked by the low carry and the offset sign. Each
  level of the increment and decrement prefixes is kept, because synthesis otherwise folds the prefix into a chain
  whenever the path shows some slack. The store pipe's S0 add starts from the issue register.
- L0, the issue port's ``lq_idx`` through the LQ read into the VA and tag set selects. The high half of a split
  load is told from the LQ VA and size alone, not from the add, and its VA comes from the split buffer. An
  increment of the LQ VA in L0 synthesized into a ripple chain across the VA.
- L0, the issue port through the LQ read of the size and the split decision into the drain's load forecast. The
  tag read carries the banks of the access, and the spill into a second bank is decided last.
- L2, PMP on the registered PA. The CSR side of every compare comes from ``lcr_pmp_cfg``, and PMP stays off the
  cache request valid, so the cache's RAM arbitration starts after the PMA check only.
- L2, the PA bits fan out to the tag compares, the SQ and CSB searches and the checks. The L1/L2 register keeps
  separate copies of the PA for the cache request, the SQ search and the CSB search, marked to be kept apart. The
  copies and the other request fields are zero while L2 is empty, so the top merges them with a vector lane's
  requests by an OR rather than a select on the lane's stage valid. The byte mask of the access within its line
  is built in L1 from the page offset and the access size and registered with the search request
  (``line_mask``), so the searches need no shifter.
- S2, CSR inputs through PMP and PMA to the cause and I/O flag of the SQ address write, met with 1 ps by the layout
  estimate. Inside the block the SQ registers that write, so the real budget is larger than in this run.
- L2, the SQ's youngest-older select, which now ends in the SQ's response register. The SQ's data mux and byte
  shift run in L3 beside the RAM read.
- L3, the data RAM read and align in the cache, then the merge and extension here. ``ld_wb_o`` leaves the block
  combinationally at the end of L3, and no part of the L3 outcome waits for the SECDED flags.

Timing exceptions
^^^^^^^^^^^^^^^^^

Every input of an SRAM macro is to come from flops through at most one select among registered sources. Three
inputs that a load pipe drives do not meet this rule, and we leave them as they are. Each of them would need its
decision a cycle earlier, which a load can only have with a fifth cycle of load-to-use.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - RAM input
     - Path
     - ``make synth`` of the present RTL
   * - tag RAM address and read enable of the pipe's copy
     - L0, the issue operands or the replay VA through the source select and the address add (VA[11:6]) into the
       tag read request
     - meets, not among the endpoints with less than 123.6 ps (an earlier RTL missed by 256 ps at these
       pins, on a path from the vector group engine)
   * - data RAM row address
     - L2, the registered tag row through the way compare and encode into the last level of the row mux
     - meets, not among the failing endpoints
   * - data RAM enable and address select
     - L2, the pipe's request valid, which holds the PMA check of the registered PA, and the line compare of a
       shared read into the grants
     - meets, not among the failing endpoints

Each exception stands only while ``make synth`` of the final RTL shows its endpoints meeting 2.5 ns at the slow
corner.

Reset
~~~~~

The valid bit of every stage is reset, and the payload registers are not, because their valid bit guards them.
Both issue readies are low in reset and in the first cycle after it. The valid bit of L4 is reset like the others,
and the correction buffers start empty.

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
   * - ``dc_tag_req_o``
     - out
     - L0
     - tag read request, for every pass without a poisoned base, with the offset in the line and the size of the
       access, from which the cache forecasts the RAMs that the load will request in L2. A crossing load that waits
       for the ROB head reads the tags too and makes no cache request, which keeps the LQ read off the RAM enable.
   * - ``lq_addr_wr_valid_o``, ``_idx_o``, ``_va_o``, ``_pa_o``, ``_pa_valid_o``
     - out
     - L1
     - LQ address write, taken at the end of L1
   * - ``tlb_req_o``, ``tlb_rsp_i``
     - out/in
     - L1
     - DTLB lookup, answer combinational in the same cycle
   * - ``fence_block_valid_i``, ``fence_block_rob_i``
     - in
     - L1
     - oldest fence that holds younger loads
   * - ``ld_wakeup_valid_o``, ``ld_wakeup_rob_idx_o``
     - out
     - L1
     - early wakeup, registered state only
   * - ``pmp_cfg_i``
     - in
     - L2
     - decoded PMP entries
   * - ``dc_ld_req_o``, ``dc_ld_rsp_i``
     - out/in
     - L2
     - cache request and response, combinational
   * - ``fwd_req_o``, ``csb_fwd_rsp_i``
     - out/in
     - L2
     - forwarding search, one request to the SQ and the CSB, and the CSB's answer
   * - ``l2_valid_o``, ``l2_lq_idx_o``
     - out
     - L2
     - load in L2, for the store-load check
   * - ``sq_fwd_rsp_i``, ``sq_fwd_data_i``
     - in
     - L3
     - the SQ's answer to the search made in L2, from its response register, and the forwarded bytes
   * - ``dc_ld_data_i``
     - in
     - L3
     - cache data of the load granted in L2, and its decode status, which L3 only registers
   * - ``dc_mshr_wait_i``, ``dc_mshr_id_i``, ``dc_mshr_busy_i``
     - in
     - L3
     - miss outcome
   * - ``dc_deny_o``
     - out
     - L3
     - the cache request made in L2 failed PMP, so the cache allocates no MSHR for it
   * - ``ld_cancel_valid_o``, ``ld_cancel_rob_idx_o``, ``ld_wb_valid_o``, ``ld_wb_o``
     - out
     - L3
     - cancel or writeback
   * - ``l3_load_o``, ``l3_done_o``, ``l3_fault_o``
     - out
     - L3
     - load in L3 with its LQ and ROB index, PA and size, whether the pass writes back or ends a split low half,
       and whether it faults, for the ordering checks
   * - ``l4_load_o``
     - out
     - L4
     - load in L4, with the same fields as ``l3_load_o``
   * - ``ld_late_cancel_valid_o``, ``ld_late_cancel_rob_idx_o``
     - out
     - L4
     - the writeback of the last cycle used a word in error and is void
   * - ``ld_result_o``, ``ld_result_src_o``, ``ld_result_fwd_idx_o``
     - out
     - L4
     - outcome to the LQ and ``lcr_replay``, data sources and the SQ store found
   * - ``fault_wr_valid_o``, ``_lq_idx_o``, ``_cause_o``, ``_tval_o``
     - out
     - L4
     - fault record to ``lcr_fault``
   * - ``err_event_o``
     - out
     - L4
     - array error of the pass, to the pipe's own error log port
   * - ``flush_valid_i``, ``flush_rob_idx_i``, ``rob_head_i``
     - in
     - all
     - flush and age reference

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
