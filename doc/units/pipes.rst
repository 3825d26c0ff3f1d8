Load and store-address pipes
----------------------------

The two load pipes are identical instances of ``lcr_ldpipe``, and the store-address pipe is ``lcr_stpipe``. Every
stage ends in a register and no stage ever stalls. A load that enters L0 in cycle t writes back or cancels at the
end of cycle t+3, so a dependent can issue in t+4. L4 in cycle t+4 acts only on what L3 registered. It cancels a
writeback of t+3 that used a word in error, and it reports the outcome of the pass to the load queue, the fault
tracker and the error log.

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
     - source select, address add, split decision, tag RAM read on VA[11:6], DTLB request, RAM forecast of the
       access
   * - L1
     - DTLB lookup, tag compare and data RAM grant in the cache, LQ address write, early wakeup, fence check, SQ and
       CSB search requests registered
   * - L2
     - data RAM read, PMP and PMA check, SQ and CSB search, cache response from its registered compare, verdict of
       the checks that need no data
   * - L3
     - RAM words aligned and decoded, decode status registered, byte merge, extension, writeback or cancel from
       registered state
   * - L4
     - late cancel of a writeback that used a word in error, result to the LQ and ``lcr_replay``, fault record,
       error event

Three rules set these stages:

- RAM read data passes the SECDED decode into a register before it decides anything. The data bytes still reach
  the writeback in L3, but whether that writeback stands, and the replay reason, fault record, poison and error
  event that an error brings, are taken from the registered decode status in L4.
- Every input of a data RAM macro comes straight from a register. The cache therefore decides the access of each
  RAM in the cycle before, which is L1 of the loads that read it.
- No combinational path runs through the pipe from an input port to an output port, except the two paths below.
  Each interface between the pipe and another unit is registered on one side (see Interfaces). A flush clears
  only the valid bit of the next stage, and the outputs of a stage come from its register as it is.

The two exceptions carry the address and the data of a load, which must cross the pipe in the cycle they arrive
to keep the load-to-use of four cycles:

- L0 address. The issue operands, or the VA of a replay, pass the source select and the address add into the tag
  RAM index, the DTLB request register and the RAM forecast register of the cache. This path stays in L0 only
  while ``make synth`` shows at least 250 ps (10% of the period) of setup slack at every such endpoint at the
  slow corner.
- L3 data. The aligned RAM words, the SQ bytes and an uncached response pass the byte merge and the extension into
  ``ld_wb_o.data``. The merge selects come from the L2/L3 register, and the data bytes select nothing.

L0
^^

The replay pick of the pipe, registered by ``lcr_replay`` one cycle earlier, always takes L0. The LQ reads the
picked entry by its own pick register and gives its ROB index, size, zero extension, VA, PA, whether that PA is
valid and whether the high half of a split load is next, all from flops. A new issue carries its ROB index, size
and zero extension on the issue port, and nothing in L0 waits for an LQ read of the issue's index. The LQ reads the
SQ tail of either source in L0 and gives it from a register in L1.

New issue is taken only in a cycle without a pick or a vector lane access. The top forms ``ld_issue_ready_o``
from registered state alone (the pipe's out-of-reset flop, the LQ's pick register and the lane's take). The issue
port does not require valid to be held while ready is low, because the scheduler may offer another load in the
next cycle.

The pipe then selects the source, adds the offset to the base, and finds whether the access crosses a line. A
replay takes the VA that its first pass recorded, and a crossing load is split only while it is the ROB head (see
Split loads). A replay whose first pass translated reuses that PA and leaves the DTLB port idle. The tag read request names the set (VA[11:6]), the banks that
the access will use and the row half of each, and the same VA goes to the DTLB, which registers it at the end of L0. The cache registers
the banks as the forecast of the RAMs that the load reads in L2. A crossing load that waits for the ROB head reads
the tags too, and a pass with a poisoned base makes no request.

L1
^^

The DTLB looks up the VA from its request register. The PA of the access is PA[55:12] of the DTLB answer, or of
the LQ's PA for a replay whose first pass translated without a fault, joined to the page offset of the VA. That
select comes from the L0/L1 register, and each unit that needs the PA makes it from the DTLB answer itself. The
answer does not pass through the pipe. The cache uses it for its tag compare, the SQ and the CSB for their search
registers, and the LQ for the address write. The pipe registers its own copy, with the DTLB flags, for L2.

The cache compares the pipe's tag row, read in L0, with the PA and registers the hit way and the decode flags of
the row at the end of L1. The compare uses the raw stored tags, as before. This is the one place where raw RAM
bits steer anything before their decode is registered. They only pick the data RAM row, and a pass whose
registered flags show a tag error throws that read away in L2. In the same cycle the cache decides the data RAM grants of L2 and registers the
address, data and enables of each RAM (see Cache read side).

The LQ entry takes its VA, and its PA when the pass translated without a fault, at the end of L1
(``lq_addr_wr``). Valid, index, VA and whether the pass looked up the DTLB come from the L0/L1 register, and the
PA and the fault flags from the DTLB answer. A crossing load that waits for the head records its VA too, because
its split replays start from it.

``ld_wakeup`` is raised in L1 for each load in L1, from the register, whatever its later outcome. It is not held
back by a flush in the same cycle, since every consumer of the wakeup is younger than the load and dies in the
same flush. The fence check (``fence_block``) and the DTLB answer are registered for L2.

The SQ and the CSB register the search request at the end of L1: LQ index, the SQ tail from the LQ, the PA's
line, the byte mask of the access within its line (``line_mask``) and a valid for a load that may search. They
search in L2 from these registers. A pass whose DTLB answer turns out to be a miss or a fault still searches, and
the pipe ignores the answer.

L2
^^

The registered PA goes through ``lcr_pmp`` (``ACC_LOAD``) and ``lcr_pma``, and the checks that need no data decide
rows 1 to 9 of the outcome table. The cache reads the granted RAMs from the registers written in L1 and answers
the load (``lcr_dc_ld_rsp_t``) from its registered compare and grant. The SQ and the CSB answer from their search
registers. The pipe takes these answers into the L2/L3 register.

The cache request of L2 tells the cache which loads may allocate a miss. It is valid for a translated load that
passed the PMA check and is not in an I/O region. PMP does not gate it, to keep the PMP compares off the cache's miss
path. The pipe registers whether PMP denied a load that made a request and drives it to the
cache in L3 (``dc_deny_o``), where it stops the miss allocation of that load and its hit from ending a post-grant
probe hold. So no miss is ever requested for a denied or uncached address. A denied load may still read the tags
and a sub-bank, and a correctable error it meets is corrected and scrubbed like any other, but its outcome is the
access fault of row 8.

An I/O load is handed to ``lcr_uncached`` in L3 when it is the ROB head and the unit is free
(``io_take_ok_i``). The pass that finds the unit's response (``io_done_i`` with ``io_denied_i``) in L2 completes
in L3. Both are registered in L2.

L3
^^

L3 decides the outcome from the L2/L3 register alone. The cache's aligned words (``dc_ld_data_i``), the SQ bytes
(``sq_fwd_data_i``) and the uncached data arrive in L3 and only pass the merge and the extension. The bytes are
merged as follows: the cache bytes, then the CSB bytes over them, then the SQ bytes over those. A load that the SQ
and CSB cover completely completes without the cache, even when the cache missed or the tag port was busy. The
merged bytes are sign or zero extended by size and ``zero_ext``.

A pass that takes any byte from the data RAM (a granted hit that the correction buffer does not serve) writes back
on trust in L3. Its writeback stands unless L4 finds an error in a word that it used. Every other outcome of L3 is
final. The cache's decode status of the pass (``ce``, ``ue``, ``syndrome``, ``error_word``) and its miss outcome
(``mshr_wait``, ``mshr_id``, ``mshr_busy``) are registered into L4 together with the L3 verdict, the LQ and ROB
indices, the VA and the PA.

L4
^^

L4 acts on the L3/L4 register only:

- A pass that wrote back on trust and whose status shows ``ce`` or ``ue`` ends as a replay with ``RP_ECC``.
  ``ld_late_cancel`` names its ROB index in this cycle. A low half of a split load in the same case ends with
  ``RP_ECC`` in place of ``RP_SPLIT``, and no late cancel is needed because it did not write back.
- Otherwise the L3 verdict stands. A miss takes its reason and wake tag from the registered miss outcome (rows 13
  to 15).
- ``ld_result`` carries the outcome, reason, wake tag, cause and poison to the LQ and ``lcr_replay``, with the data
  sources and the SQ store found. A fault writes its record (``lq_idx``, cause, tval = VA) to ``lcr_fault``. A pass
  that read a word in error from the RAM reports its error event (source 0, syndrome and PA of the first used word
  with a nonzero syndrome).

Interfaces
~~~~~~~~~~

Each interface of a load pipe is registered on one side. Where the pipe's side is named, the pipe drives the
output from a stage register, or takes the input into one.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Interface
     - Stage
     - Register
   * - issue port (core)
     - L0
     - pipe, L0/L1 register (L0 address exception)
   * - replay pick and the fields of its entry (LQ)
     - L0
     - LQ, its pick register and entry registers
   * - tag read request (cache)
     - L0
     - the tag RAM itself (L0 address exception)
   * - DTLB request
     - L0
     - DTLB, request register
   * - RAM forecast (cache)
     - L0
     - cache, forecast register (L0 address exception)
   * - SQ tail of the load (LQ)
     - L1
     - LQ, read register. It goes to the SQ's search register and not through the pipe.
   * - DTLB answer
     - L1
     - pipe (L1/L2 register), cache (tag compare into the way register), SQ and CSB (search registers), LQ
       (address write)
   * - replay PA and its select (to the cache, SQ, CSB and LQ)
     - L1
     - pipe, L0/L1 register
   * - LQ address write
     - L1
     - pipe for valid, index and VA, LQ for the entry
   * - early wakeup (core)
     - L1
     - pipe, L0/L1 register
   * - fence block (LQ)
     - L1
     - pipe, L1/L2 register
   * - search request (SQ, CSB)
     - L1
     - SQ and CSB, search registers
   * - cache response
     - L2
     - cache (compare and grant registers) and pipe (L2/L3 register)
   * - cache request for the miss path
     - L2
     - pipe, L1/L2 register and the PMA check on it
   * - search answers (SQ, CSB)
     - L2
     - SQ and CSB (search registers) and pipe (L2/L3 register)
   * - uncached response and free flag
     - L2
     - pipe, L2/L3 register
   * - ordering tap (LQ)
     - L2
     - pipe, L1/L2 register
   * - load data (cache words, SQ bytes, uncached data)
     - L3
     - none (L3 data exception)
   * - decode status and miss outcome (cache)
     - L3
     - pipe, L3/L4 register
   * - writeback and cancel (core), uncached take and release, PMP deny (cache)
     - L3
     - pipe, L2/L3 register
   * - late cancel (core), result (LQ, ``lcr_replay``), fault record (``lcr_fault``), error event
     - L4
     - pipe, L3/L4 register
   * - flush and ROB head
     - all
     - top, its flush and head registers

Cache read side
~~~~~~~~~~~~~~~

The data banks (``lcr_dc_data``) and the correction buffers (``lcr_dc_cbuf``) follow the load pipes' stages.

Each of the sixteen RAMs has a register for its address, write data, enable and write enable, which drives the
macro directly. The arbitration of a RAM cycle is made in the cycle before and ends in these registers. Every
requester therefore offers its access one cycle before the RAM cycle:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Requester
     - Offer
   * - load
     - its forecast, registered at the end of L0, gives the RAMs of its L2. The row takes the hit way that the tag
       compare gives at the end of L1, and set[5:2] and PA[5] from the VA.
   * - fill beat
     - offered in the cycle it arrives, and written one cycle later from a register that holds the beat
   * - line read of a probe or eviction
     - offered one cycle before its read. Its data returns two cycles after the offer.
   * - scrub write
     - offered from its write register
   * - drain slots
     - the drain picks its two accesses against the forecast in the same cycle, and the picks enter the
       arbitration at once instead of a register of their own

The ranks of the arbitration stay as they are (fill, line read, scrub, drain, loads, with a pass of the held line
ahead of other loads). Two loads share a read when their VA lines and VA[5] are equal. Their row takes the way of
the first pipe that hits, and a pipe whose way differs is not granted. The held line is found by comparing the L1
PA with the probe register beside the tag compare. The grant of each pipe is registered with the RAM registers
and reported in L2.

In L3 each RAM output goes through its own SECDED decoder, as before, and a one-hot word select registered in L2
picks the words, syndromes and error flags of each pipe. The status (``ce``, ``ue``, ``syndrome``,
``error_word``) leaves the cache combinationally, and every reader registers it before it acts. The load pipes
register it into L4. The vector lanes use the corrected window words as data, and register the status of a window
before it steers anything.

Correction buffer
^^^^^^^^^^^^^^^^^

The L3/L4 register of the buffer takes the raw words and the place (line, way, word, word count) of every
granted RAM read of its pipe, whatever their status. The decode therefore never reaches a register enable. In L4 the
buffer acts on the registered status. A pass with a correctable word and no uncorrectable one has its words
corrected and held. A pass with an uncorrectable word is held as a mark, without words. The second pass of the
load is matched in its L1 against the held line, word and word count and against the way of its tag compare. In
L2 it is served when both match, or when its registered tag flags show that the tags are busy or in error and
cannot tell.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - First pass
     - Buffer and second pass
   * - t
     - L3. Raw bytes written back on trust. Words and status registered.
     -
   * - t+1
     - L4. ``ld_late_cancel``, ``RP_ECC`` result, error event.
     - Words corrected from the L4 register. ``lcr_replay`` registers the pick.
   * - t+2
     -
     - Held. Second pass in L0.
   * - t+3
     -
     - Held. L1, matched.
   * - t+4
     -
     - L2, served. Held words moved to the output register. The response is a granted hit whatever the tags and
       RAMs say.
   * - t+5
     -
     - L3, the words come from the buffer.

A load issued in cycle t-3 therefore writes back for good in t+5, 5 cycles later than without the error, against
the limit of 6. A served pass with an uncorrectable mark faults with ``CAUSE_HW_ERROR`` in its L3, from the
registered serve. It writes back with ``poison`` and ``fault`` set and no value, and L4 writes its fault record
with tval = VA. A served pass reads no RAM word and logs no event.

The hold lasts three cycles (t+2 to t+4). A pass of the pipe that matches it in its L1 at t+2 or t+3 is served,
which takes in the second pass and at most one pass ahead of it, and both read the same corrected words. Fill
beats and writes of either drain slot clear it as before, compared in the cycle in which they write the RAM. A new
capture on the same pipe replaces it, and the load whose words it held then reads the RAM again on its second pass
and replays once more. The first corrected word goes to the scrub queue in t+1, and an uncorrectable word is never
scrubbed. A flush does not clear the buffer, and the scrub of a word corrected for a killed load still happens.

Fault tracker
~~~~~~~~~~~~~

``lcr_fault`` takes the load fault records of L4 and the store fault records of S2, both from pipe registers, and
writes them into its cause and tval records at the end of the cycle. A record written for an entry that the same
cycle's flush kills is lost, as before. The head report is registered.

The cause of the oldest uncommitted SQ entry (``sq_head_cause_o``), which the atomic sequencer reads, is read
from the records by the SQ's head index. Synthesized alone (``make pnr-synth PNR_TOP=lcr_fault``) this is the
tracker's worst path, from ``sq_head_uncommitted_idx_i`` to ``sq_head_cause_o``, with 3 ps left in the layout
estimate under the block's port delays. The tracker therefore registers that cause, and the atomic sequencer acts
on the fault of an atomic only from the second cycle in which its entry is the oldest uncommitted one.

Rates
~~~~~

- Load-to-use on a hit stays four cycles on either pipe. No stage waits for the store-address pipe or a vector
  lane, and a store address in the same cycle or a vector operation in flight changes nothing for a load.
- A correctable error costs 5 extra cycles (see Correction buffer) against the limit of 6.
- The RAM arbitration keeps its ranks and its rules for conflicts and shared reads, and the drain still picks
  against the loads' forecast. The load and store rates of the budgets therefore stand (``make test``,
  ``top_throughput``, measures 1.929 loads and 0.965 stores a cycle on the present RTL against 1.8 and 0.9). Every
  replay reports in L4, one cycle later than before, which lengthens its loop by a cycle and takes no extra slot.

Outcome
~~~~~~~

The first row that matches decides. Rows 1 to 9 are decided in L2 and registered. Rows 10 to 17 and 20 to 22 are
decided in L3 from the L2/L3 register. Rows 18 and 19 are decided in L4 from the registered decode status, and they
replace an L3 outcome of done (row 22) or of a split low half (row 21). Rows 11 to 19 apply only when some byte of
the load comes from the cache.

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
       response completes with it. A denied response faults with ``CAUSE_LD_ACCESS``.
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

Rows 13 to 15 are told apart in L4, but the L3 cancel of a miss comes from the registered hit alone. Row 20 comes
before rows 18 and 19 in effect, because a poisoned forward is known in L3. The load then faults in L3, its event
is still logged in L4 when it read a word in error, and its cause is the same hardware error.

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
     - ``ld_wb`` with the raw bytes
     - ``ld_late_cancel`` with the ROB index. ``ld_result`` ``LD_REPLAY`` with ``RP_ECC``.
   * - fault
     - ``ld_wb`` with data zero, ``poison`` and ``fault`` set
     - ``ld_result`` ``LD_FAULT`` with the cause. Fault record of ``lq_idx``, cause and tval = VA.
   * - replay
     - ``ld_cancel`` with the ROB index
     - ``ld_result`` ``LD_REPLAY`` with reason and wake tag

In L3 each load gives exactly one of ``ld_wb`` and ``ld_cancel``. In L4 it gives ``ld_result`` and at most one
late cancel, only after a writeback with ``poison`` clear.

Split loads
~~~~~~~~~~~

A load whose bytes cross a line is split only while it is the ROB head, which L0 tells from the ROB index of the
pass (on the issue port or from the LQ's pick read). Its earlier passes make no access and replay with ``RP_HEAD``.
At the head each half is read as the aligned word or doubleword that holds it, so that PMP sees no 4-byte grain the
half does not touch:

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
pass writes the buffer again. The high half is only issued after an ``RP_SPLIT`` result and never merges bytes of
a pass that had an error. The LQ sets split_high and the entry's replays stay on the same pipe, so the high half
finds the buffer there. It merges the low bytes (shifted by VA[1:0]) below its own and writes back. A fault in
either half writes back at once with tval = the VA of the pass, which is the load's VA for the low half and the line
boundary for the high half. Because only the ROB head splits, one buffer a pipe is enough, and no split load can
break store-load or load-load order.

Every split pass translates, because the halves can lie in different pages, and writes the LQ with the load's own
VA and the PA of the half. The ordering checks see the PA of the last pass.

Flush
~~~~~

An op is killed when ``flush_valid_i`` is high and ``rob_at_or_younger(rob_idx, flush_rob_idx_i, rob_head_i)``. The
kill clears the valid bit of the next stage only. The op leaves the pipe at the end of the stage where it is
killed, and the outputs of that stage still appear for it:

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - A load killed in this stage
   * - L0
     - does not enter L1. Its tag read, DTLB request and RAM forecast are still made.
   * - L1
     - does not enter L2. Its wakeup, its LQ address write and its data RAM grant are still made.
   * - L2
     - does not enter L3. Its cache and search requests are still made, and a DTLB miss of it may still start a
       walk.
   * - L3
     - does not enter L4 and gives no result, fault record, late cancel or error event. Its writeback or
       cancel, an uncached take or release and a split buffer write still appear.
   * - L4
     - its result, fault record, late cancel and error event still appear, and the event is logged.

Because the top registers the flush before the pipe sees it, these outputs fall in the two cycles in which the
interface allows outputs of a killed operation, and none comes later. The units that take them drop a write to an
entry killed in the same cycle (the LQ for the address write and the result, ``lcr_replay``, ``lcr_fault`` for the
fault record), and ``lcr_uncached`` drops a take whose ROB index the flush of that cycle kills.

Store-address pipe
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - S0
     - issue register, address add, DTLB request on port 2 (``ACC_LOAD`` for LR, ``ACC_AMO`` for SC and AMO,
       ``ACC_STORE`` for stores)
   * - S1
     - DTLB lookup, answer registered
   * - S2
     - PMP and PMA check on the registered PA, SQ address write, fault write, ordering search
   * - S3
     - stage register (``s3_valid_o``, SQ and ROB index)

The issue port feeds a register, so the S0 address add starts from flops. The port carries the ROB index, the
operation and the size of the store, and S0 reads nothing from the SQ. A store in that register waits while S0 is
blocked, and ``sta_issue_ready_o`` is low then, from registered state only. The DTLB registers the request at the
end of S0 and answers in S1.

A store that misses the DTLB (``miss``, ``retry`` or ``walk_full``) is not written in S2. It offers its request
again from the S1/S2 register, goes back into S1 in the next cycle and looks up again. S0 is blocked in each cycle
in which S2 holds such a store, so the slot it takes in S1 is free. Stores behind a miss wait for the walk, while
loads run on.

A store whose bytes cross a line (not an atomic) goes round twice. The low half passes S1 and S2 with the store's
own VA, and PMP checks the word or doubleword that holds it, as for split loads. When it has no fault it goes back
into S1 as the high half, with the VA of the next line offered to the DTLB from the S1/S2 register, and S0 is
blocked for that cycle. Each half writes the SQ (``sq_addr_wr_split_o`` on the low half, ``sq_addr_wr_high_o`` on
the high half) and makes its own ordering search. A fault of the low half ends the store, and a fault of the high
half has tval = the line boundary.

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

A store killed in S2 still makes its SQ address write, fault write and ordering search, because the outputs of S2
come from the S1/S2 register as they are. The SQ and the tracker drop the writes for an entry that the same
flush kills, and a violator of a killed store is younger than it and killed as well.

Timing
~~~~~~

The block misses 2.5 ns at the slow corner (``make synth``), and one of its failing paths runs from a data RAM's
read port through the SECDED flags, the L3 outcome and the fault write into the tval records of ``lcr_fault``
(-192 ps on 141 endpoints). The data banks synthesized alone (``make pnr-synth PNR_TOP=lcr_dc_data``) show the
first part of it, from a RAM output through the decoders and the word select to ``ld_data_o``, arriving at
1529 ps in the layout estimate. In the stages above that path ends in the L3/L4 register of the pipe, and the fault
write of L4 starts from flops. The other failing paths of that run start in the vector group engine.

We synthesized the load pipe alone after the split (``make pnr-synth PNR_TOP=lcr_ldpipe``), at 2.5 ns with 750 ps
of input and output delay on every port. It meets with 71 ps. Its worst paths are the two exceptions, from
``replay_pick_i`` through the source select into the forecast banks of ``dc_tag_req_o``, and from ``io_denied_i``
through the merge into ``ld_wb_o``. The second leaves the L3 data path once ``io_denied_i`` is taken in L2. The
paths that came close in earlier runs are these:

- L0, the issue port through the address add into the L0/L1 register. The offset is added to the low 12 bits
  only, and the upper 52 bits are base, base + 1 or base - 1, picked by the low carry and the offset sign. Each
  level of the increment and decrement prefixes is kept, because synthesis otherwise folds the prefix into a chain
  whenever the path shows some slack. The store pipe's S0 add starts from the issue register.
- L0, the replay's VA into the tag set select. The high half of a split load is told from the LQ VA and size alone,
  not from the add, and its VA comes from the split buffer. An increment of the LQ VA in L0 synthesized into a
  ripple chain across the VA.
- L0, the size and the split decision into the forecast banks. The spill into a second bank is decided last.
- L2, PMP on the registered PA. The CSR side of every compare comes from ``lcr_pmp_cfg``.
- L3, the RAM words through the align in the cache and the merge and extension here to ``ld_wb_o``, which leaves
  the block at the end of L3.

The stages move the long path of the cache from L2 to L1. It now runs from the DTLB's request register through the
lookup, the PPN select and the 44-bit tag compares to the hit way, and through the grant into the row registers of
the data RAMs. We budget 1.05 ns for the lookup, which its synthesis alone needed from request to answer (``make pnr
PNR_TOP=lcr_dtlb``), and 0.7 ns for the compares, the grant and the setup of the registers.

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
     - replay pick for this pipe, registered in the LQ, takes L0 when valid
   * - ``lq_rd_rob_idx_i``, ``lq_rd_size_i``, ``lq_rd_zero_ext_i``, ``lq_rd_va_i``, ``lq_rd_pa_i``,
       ``lq_rd_pa_valid_i``, ``lq_rd_split_high_i``
     - in
     - L0
     - fields of the entry of ``replay_pick_i``, read from LQ registers by the LQ's own pick register
   * - ``ld_issue_valid_i``, ``ld_issue_i``
     - in
     - L0
     - new issue of this pipe, with LQ index, base, offset, base poison, ROB index, size and ``zero_ext``
   * - ``running_o``
     - out
     - L0
     - out of reset, registered. The top forms ``ld_issue_ready_o`` from it.
   * - ``dc_tag_req_o``
     - out
     - L0
     - tag read request with the set, and the banks of the access for the cache's forecast register
   * - ``tlb_req_o``
     - out
     - L0
     - DTLB request, registered by the DTLB
   * - ``tlb_rsp_i``
     - in
     - L1
     - DTLB answer, registered by the pipe at the end of L1
   * - ``l1_pa_o``, ``l1_pa_reuse_o``
     - out
     - L1
     - registered LQ PA of a replay, and whether it replaces the DTLB answer, for the units that form the PA of
       the access
   * - ``lq_addr_wr_valid_o``, ``_idx_o``, ``_va_o``, ``_translate_o``
     - out
     - L1
     - LQ address write, taken at the end of L1 with the PA and flags of the DTLB answer when ``_translate_o`` is
       set
   * - ``fwd_req_o``
     - out
     - L1
     - search request to the SQ and the CSB (valid, LQ index, size, ``line_mask``), registered by them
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
     - cache request for the miss path, and the cache's response from its registers
   * - ``sq_fwd_rsp_i``, ``csb_fwd_rsp_i``
     - in
     - L2
     - search answers from the SQ's and the CSB's request registers
   * - ``io_take_ok_i``, ``io_done_i``, ``io_lq_idx_i``, ``io_rob_idx_i``, ``io_denied_i``
     - in
     - L2
     - uncached unit free, and its held response
   * - ``l2_valid_o``, ``l2_lq_idx_o``
     - out
     - L2
     - load in L2, for the store-load check
   * - ``dc_ld_data_i``
     - in
     - L3
     - aligned cache bytes of the load granted in L1, and the decode status, which L3 only registers
   * - ``dc_mshr_wait_i``, ``dc_mshr_id_i``, ``dc_mshr_busy_i``
     - in
     - L3
     - miss outcome, registered for L4
   * - ``sq_fwd_data_i``, ``io_data_i``
     - in
     - L3
     - the SQ bytes of the search made in L2, and the uncached data
   * - ``dc_deny_o``
     - out
     - L3
     - the cache request of L2 failed PMP, so the cache allocates no MSHR for it
   * - ``io_take_valid_o``, ``_lq_idx_o``, ``_rob_idx_o``, ``_pa_o``, ``_size_o``, ``io_release_o``
     - out
     - L3
     - hand an I/O load to the uncached unit, or release its response
   * - ``ld_cancel_valid_o``, ``ld_cancel_rob_idx_o``, ``ld_wb_valid_o``, ``ld_wb_o``
     - out
     - L3
     - cancel or writeback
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
     - array error of the pass, to the error log
   * - ``flush_valid_i``, ``flush_rob_idx_i``, ``rob_head_i``
     - in
     - all
     - flush and age reference, from the top's registers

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
     - store-address issue with SQ index, base, offset, base poison, ROB index, operation and size. Ready comes
       from registered state only.
   * - ``tlb_req_o``
     - out
     - S0
     - DTLB port 2, from the S0 add, or from the S1/S2 register for a store that looks up again
   * - ``tlb_rsp_i``
     - in
     - S1
     - DTLB answer, registered at the end of S1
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
     - store in S3
   * - ``flush_valid_i``, ``flush_rob_idx_i``, ``rob_head_i``
     - in
     - all
     - flush and age reference, from the top's registers
