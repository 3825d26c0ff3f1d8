Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete cases through it
and reported the faults below, each with its failing case. A second review of the plan added the R2 rows. Each fix
is in the specification. The last column names the test or run that covers the case, or says that the feature is not
yet built.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - ``sd x; fence rw,rw; ld y`` on two harts. Two stores commit in one cycle but one moves to the CSB a cycle, so
       the fence sees an empty CSB while ``sd x`` waits in the SQ and both loads return 0.
     - data corruption
     - "older stores drained" covers committed SQ entries and the CSB. W,W barriers enter the CSB through the move.
     - ``top_fence`` (fences with two stores committing in the fence's cycle), ``top_litmus`` (message passing
       and store buffering against the L2 model's other hart), ``sq_csb_unit``
   * - DR-02
     - A vector store at the head writes the CSB before a committed ``sb`` to the same byte.
     - data corruption
     - A vector store starts only at the ROB head and once no committed store or barrier is left in the SQ. Its
       accesses then enter the CSB behind every older entry and coalesce and drain as scalar stores do, so the
       later bytes of an address win. A full CSB holds an access back for as long as it stays full.
     - ``top_vec_corner`` (a committed byte store held in the SQ behind a full CSB, then a vector store over the
       byte, final memory), ``top_vec_random``, ``top_vec_store_full_csb`` (a vector store behind a full CSB),
       ``top_vec_store_over_scalar`` (a vector store over bytes of an older scalar store still in the CSB),
       ``top_vec_store_refused`` (windows behind a CSB kept full for hundreds of cycles),
       ``top_vec_store_refused_flush`` (a flush of younger operations, or a fault of a later window, while the
       store waits), ``vseq_gst_unit`` (refusals of 1 to 200 cycles at any window)
   * - DR-03
     - A probe or eviction between the drain's tag check and its write loses the store.
     - data corruption
     - The line is pinned from the tag check to the last write. Probes wait, the way is out of victim choice, and
       pinned writes beat loads while a probe waits.
     - ``top_drain_probe``, Murphi control-pipe model (counterexample P4)
   * - DR-04
     - A probe to a line while a younger load of it is in L2 leaves that load unmarked.
     - data corruption
     - Probes and evictions mark every LQ entry with its PA in the line, in-flight loads included.
     - marks are set by every probe and eviction (``lq_unit``). The load-load check reads them and flushes from
       the younger load, at line granularity: ``top_load_load`` (other harts write lines this hart reads twice,
       load-load invariant checked on every commit) and ``top_ll_probe`` (a probe timed to L1, L2 and L3 of the
       younger load).
   * - DR-05
     - Two harts take a line from each other forever, because a probe outranks the drain right after the grant.
     - hang
     - After a grant, probes to the line are held for a bounded time until the op that missed has used it once.
     - ``top_probe_on_grant`` under a cycle watchdog, Murphi models (counterexamples M5, P5)
   * - DR-06
     - The ROB flushes from 11 while the committed store at 10 waits in the SQ. Measured from the head it looks
       younger and is killed.
     - data corruption
     - Committed bit per SQ entry. Flushes, tail rollback and age compares skip committed entries.
     - ``top_flush_committed`` (flush behind a full CSB, also after ROB index wrap), ``sq_csb_unit``
   * - DR-07
     - A PTE store waits in the CSB while SFENCE.VMA clears the DTLB, and the next walk reads the old PTE.
     - wrong trap
     - SFENCE.VMA completes only once older stores have drained. No merge into stale walks.
     - ``top_sfence`` (PTE store, fence, dependent loads, four walks in flight), ``dtlb_unit``
   * - DR-08
     - After an LSU reset, MSHR 3 is reused for another line and an old grant lands under the new tag.
     - data corruption, hang
     - Link reset handshake after ``rst_ni``. The L2 drops everything for this port.
     - ``top_reset``, ``top_link_reset``, Murphi message model (counterexample M6)
   * - DR-09
     - A stuck bit gives the same correctable error on every replay, and the load never completes.
     - hang, limit missed
     - Per-pipe correction buffer. The replay takes the corrected word from it.
     - ``top_ecc`` (stuck bit under a load, every word position, both pipes, other pipe busy, extra cycles against
       6), ``top_random_ecc_1``, ``top_random_ecc_2`` (correctable fill errors in random traffic)
   * - DR-10
     - The drain budgeted one RAM access a cycle sustains 0.57 stores a cycle with random sizes.
     - target missed
     - A window of eight queued words and two RAM slots a cycle, one that writes and one that reads or writes,
       picked a cycle ahead against the loads' forecast RAMs, with a pipelined merge lane. The first lane, with one
       read and one write slot fed one word a cycle, reached 0.88 stores a cycle.
     - ``top_throughput`` (store sizes 1, 2, 4 and 8 bytes)
   * - DR-11
     - One vector op at a time leaves gaps that drop unit-stride loads below 24 B a cycle.
     - target missed
     - Two op contexts in the group engine, so the next group load's first window leaves in the cycle after the
       last window of the current one. Loads that are not group loads still run one at a time.
     - ``top_vec_throughput`` (back-to-back group loads, bytes a cycle against 24)
   * - DR-12
     - Misaligned vector groups need two VRF writes.
     - target missed
     - Group loads rotate each window by the base offset and take the low bytes of a register from a 32-byte
       carry register. Element operations assemble a 32-byte row buffer per field. Either way every destination
       register is written once whatever the base.
     - ``top_vec_throughput`` (random element-aligned bases), ``top_vec_unit`` (groups that straddle registers,
       masks and ``vstart``), ``top_vec_segment``
   * - DR-13
     - 16 MSHRs at 43 cycles of life cannot cover 25 B a cycle.
     - target missed
     - Acquire at allocation, MSHR freed at the last beat, fill queue for the tag write.
     - ``top_refill`` (with and without dirty victims). The 25.6 B a cycle are missed and listed in the README.
   * - R2-1
     - ``sd x; fence rw,w; amoswap flag`` with x missing in L1. The AMO writes the flag while the barrier and the
       store wait in the CSB. An SC or an uncached store does the same.
     - data corruption
     - AMOs, SCs and uncached stores wait until no older barrier remains in the SQ or the CSB.
     - ``top_amo_order`` (``fence rw,w`` then a relaxed AMOSWAP, an SC or an uncached store of a flag, and
       ``amoswap.rl``, read through another hart), and the drain check at every atomic's ``op_done``
   * - R2-2
     - An interrupt flushes an AMO at the head after it wrote memory, so it runs twice.
     - data corruption
     - ``nonspec_req_o`` and ``nonspec_gnt_i``. Once granted, the ROB holds interrupts and flushes of that op.
     - ``top_amo_interrupt`` (interrupts before and after the grant of AMOs, LRs and SCs), uncached loads in
       ``top_smoke``
   * - R2-3
     - A vector load faults at element 5. With renamed destinations the trap restores the old mapping and elements
       0 to 4 are lost.
     - data corruption
     - Dispatch carries ``vd`` and ``vd_old``. Every byte not loaded is written from ``vd_old``, and the ROB keeps
       the new mapping at a vector load trap.
     - ``top_vec_faults`` (faults at element 0, a middle and the last element of every mode, restarted and
       compared with the unfaulted run), ``top_vec_ff``, ``top_vec_random``
   * - R2-4
     - A double-bit error in one tag copy makes a wrong-path load invalidate a dirty way. A later load returns stale
       data.
     - data corruption
     - Rewrite the row from another copy that decodes cleanly and replay. Invalidate only if all copies fail, and
       then store every later fill of a set that lost an M line as uncorrectable.
     - ``top_ecc`` (single-bit errors in each copy, double-bit errors in one, two and three copies, a lost clean
       and a lost dirty line)
   * - R2-5
     - SFENCE.VMA by address removes only the 1 GiB piece of a 512 GiB leaf that holds the address.
     - wrong translation
     - Entries from a 512 GiB leaf are flagged and matched on VA[47:39]. Every walk in flight is marked stale.
     - ``top_sfence`` (512 GiB leaf case), ``dtlb_unit``
   * - R2-6
     - ``rst_ni`` asserts while the error log samples an event, so a count is partly updated.
     - data corruption
     - The log synchronizes ``rst_ni`` in its own domain and stages events for two cycles, dropping those whose
       window sees the reset.
     - ``errlog_unit`` (``rst_ni`` pulses while events flow, no count or record partly updated)

Review of later changes
-----------------------

A third review covered the changes made after the first release plan: split loads at the ROB head, the store-load
and load-load checks, uncached stores at the head, atomics, the age limit of the post-grant hold and the upgrade
past its own line's hold, vector memory operations and the ECC correction path. It was made from the documents by
a reviewer who had no part in these changes, after their RTL was written rather than before. It found no fault in
the split or in the hold changes. Its cases are below, with the ones still open listed in the README's known
issues.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - ``lr.w`` of x, then a younger ``lw`` of x that hits early. A probe marks the ``lw``, another hart writes x,
       and the LR reads the new value. The LR never passes L3, so the load-load check never runs for it, and the
       ``lw`` commits the older value.
     - data corruption
     - The LR's read runs the load-load check of its line in the next cycle, and the oldest marked younger load of
       the line that has taken its data is reported before the LR's ``op_done``. A vector load starts only once no
       older LR is left uncommitted.
     - ``top_lr_load_order`` (the LR's check), ``top_vec_lr`` (a vector load behind the LR).
   * - R3-2
     - A younger load reads an uncorrectable word before an older store that covers its bytes writes its address.
       The load faults, is not counted as a violator because it faulted, and traps although its bytes come from
       the store.
     - wrong trap
     - Loads that completed with a fault are checked too. The refetch forwards, and a refetch of a real fault
       faults again.
     - ``top_ecc`` (load covered by a store over an uncorrectable word, with the load issued 0 to 6 cycles after
       the store's address on each pipe)
   * - R3-3
     - An SC reports ``op_done`` and the ROB takes an interrupt before committing it. The SC runs again and fails,
       and its LR/SC loop applies the update twice. An AMO, an I/O store or a vector store run twice the same way.
     - data corruption
     - The ROB must not flush a granted operation until it commits it or traps on its fault (interface.rst).
     - ``top_amo_interrupt`` (the ROB model holds an interrupt after the grant until the commit)
   * - R3-4
     - A vector load starts once an older store has been issued, or once a line-crossing store has written only
       its low half. It reads bytes of the high half's line that no ordering search later checks.
     - data corruption
     - A vector load starts only once every older store, SC and AMO has its whole address written. The low half
       of a crossing store that does not fault no longer counts.
     - ``top_vec_store_start`` (a store with a slow walk, and a page-crossing store with only its low half
       written, ahead of a vector load of its bytes through a second mapping), ``top_vec_random``, ``top_split``
   * - R3-5
     - A probe marks a younger load in L2. Its L3 finds a correctable word, the ``RP_ECC`` pick clears the mark, and
       the correction buffer serves the value read before the probe. An older load of the line then reads the new
       value and the younger one is not reported.
     - data corruption
     - The correctable-error pick keeps the load's mark. The rule is keyed on the pick's own reason, because the
       entry's recorded reason is still the previous one when the pick follows the L3 result at once.
     - ``lq_unit`` (marks kept by correctable-error picks, checked every cycle), ``top_ecc_mark`` (probe swept
       across the first pass of a load with a correctable word, and a tag error under its second pass)
   * - R3-6
     - A line in M is lost because all three tag copies fail. The L2 still records this port as its owner, the
       probe for it is answered with ``had`` I and no data, and another hart is granted the L2's stale copy.
     - data corruption, other harts
     - A probe that finds its line absent in a set marked as having lost an M way answers ``PACK_DATA`` with
       ``had`` I and both beats ``corrupt``, and logs one uncorrected event. The L2 poisons the line when it
       lists this port as owner.
     - ``top_lost_probe`` (a dirty line lost by a load of its set and by the probe itself, then probed)
   * - R3-7
     - The atomics section said younger loads are not checked against an atomic whose address comes later, while
       the ordering section checks SC and AMO addresses. Tests written from the first never issue the load that
       would check it.
     - test gap
     - The atomics section now points to the ordering rule.
     - ``top_amo_sc_ordrep``, ``top_order_random`` (loads issue ahead of older SC and AMO addresses)
   * - R3-8
     - A split store commits behind fifteen stores that wait in the CSB, so its low half takes the last free entry
       and its high half has none. The question was whether the high half can wait for an entry of its own, and
       what loads and fences see meanwhile.
     - none
     - None needed. The high half waits at the SQ head. Every CSB entry is older and none waits for the SQ, so the
       oldest drains and frees one. The store stays a committed SQ entry, so loads forward from either half and
       fences, atomics and vector stores wait for it (interface specification and store buffer note).
     - ``top_split_csb_full`` (the high half refused by a full CSB in every round, loads that forward from the
       high half and loads that overlap each half in part)
   * - R3-9
     - A load that overlaps the high half of a split store in part waits on the store's SQ entry. The question was
       whether a wake sent at the low half's move could reach the load before the high half had moved, and leave
       it asleep after that.
     - none
     - None needed. The entry leaves the SQ with its high half, and its one leave wake follows that move. A load
       that searches in the cycle of the move sees the entry, and the replay controller counts the wake against
       its result. The rule is stated in both documents.
     - ``top_split_csb_full`` (loads that waited on the store when its low half moved must pass within 20 cycles
       of the leave wake and return the store's bytes). It hangs when the leave wake of split stores is removed.
   * - R3-10
     - The ROB takes an interrupt at its head in the cycle in which it grants the atomic, uncached access or vector
       store there, and flushes that op in the same cycle. The LSU applies a flush a cycle after the ROB drives it
       but took the grant at once, so the op went on to the cache or the link and ran a second time after its
       refetch. An SC then failed after its own write, and an AMO or an uncached access would take effect twice.
     - data corruption
     - A grant in the cycle of a flush that kills the requesting op is void (interface specification). The top
       drops such a grant before the units see it.
     - ``top_grant_flush`` (half of the grants come with a flush of the granted op), which failed on the earlier
       RTL
   * - R3-11
     - An LR holds its line for 64 cycles and a probe of the line waits. The SC's tag check ends the hold, and the
       SC pins the line only from its read. The question was whether the probe can take the line in a cycle
       between the two, so that the SC of a constrained loop fails.
     - none
     - None needed. The hold counts in the cycle of the check result, the check holds probes of its line in C1 and
       C2, and the SC's pin starts in the next cycle, so the probe waits until the SC's write. The handoff is now
       stated in the interface specification and the atomics note.
     - ``top_lr_hold_handoff`` (the SC's check swept across the hold and the probe across the handoff, no cycle
       without a hold or pin on the line, and the SC succeeds, and an AMO in place of the SC waits for the probe).
       It fails when the pin starts a cycle later.

The review also left five questions that the documents did not settle. The one on ``lr.aq`` is answered in the
atomics section of the interface specification: ``aq`` holds younger loads for an LR as for the other atomics, and
an LR without ``aq`` holds none. The other four were settled later, after the RTL, and are the rows R3-8 to R3-11
above: the high half of a split store waiting for its own CSB entry, the split store's SQ-leave wake, a grant and a
flush of the same operation in one cycle, and a probe in the cycle between the end of the LR hold and the start of
the next atomic's pin. Only R3-10 was a fault.

Review of the two-slot drain, the MSHR wake and the counted hold
----------------------------------------------------------------

The second drain lane, the early MSHR wake and the counted load part of the post-grant hold were reviewed from the
documents, before their RTL, by a reviewer who had no part in them. Its cases are below.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1
     - A line of partial words drains. With writes ordered per line, word k is picked only once word k-1 has left
       the window, which streams one word every two cycles. Letting a same-line write go while the older one is
       only in flight instead lets a refused older write land after a younger write of the same word.
     - target missed, or data corruption
     - A write waits for older words of its own address, and the last word of an entry for every older word of
       its line. A refused word stays in the window ahead of younger writes of its word.
     - ``top_drain_refused`` (three generations of partial stores to four words of a line, split by W,W barriers,
       while fills of its sub-bank rank above the drain), ``top_throughput``, ``top_random``, ``top_drain_probe``
   * - R4-2
     - A partial word's read is granted beside a write of an older word, which leaves the window, so the merge
       one cycle later finds the word at another index.
     - data corruption
     - Every index held in the slot registers and W1 is lowered by the removals below it each cycle. An assertion
       checks the merge target's address.
     - assertion ``a_merge_target`` in every top-level run
   * - R4-3
     - A store drains on slot B over a word whose scrub is queued, or whose corrected copy sits in the correction
       buffer.
     - data corruption
     - Writes of both slots drop scrubs and clear buffer words.
     - ``top_ecc``, ``top_random_ecc_1``
   * - R4-4
     - Forcing the window head onto a forecast RAM after one blocked cycle takes load slots.
     - target missed
     - None. The measured cost is 11 load slots of 40,000.
     - ``top_throughput``
   * - R4-5
     - Acquire the cycle after allocation plus a refused miss's replay loop keeps the refill below 25 B a cycle.
     - target missed
     - Early wake at the first grant beat only. A pending-miss allocation is not built.
     - ``top_refill``, which fails
   * - R4-6
     - Slots are freed in order, so one slow entry stops new entries while younger ones are done.
     - target missed
     - None. Sixteen slots reach the store target.
     - ``top_throughput``
   * - R4-7
     - While a probe waits on a pin, every drain word ignores the forecast, for as long as an LR hold.
     - throughput
     - None, because it is bounded by the LR hold.
     - not covered
   * - R4-8
     - A vector lane's tag read without offset and size would leave its RAMs out of the forecast.
     - throughput
     - The lane's tag read carries the element's offset and size.
     - ``top_vec_random`` with ``a_forecast_covers_loads``
   * - R4-9
     - The pick is a serial chain of two selects with no timing estimate.
     - timing
     - Measured with ``make synth``.
     - ``make synth``
   * - R4-10
     - Open points of the hold count: two pipes in one cycle, a pass over two RAMs, a buffer-served pass, the
       bound seen by a probe when a waiting load was flushed.
     - clarity
     - Stated in the post-grant hold section and the interface's meet table.
     - ``top_probe_on_grant``, ``top_coh_cases``
   * - R4-11
     - A drain write reaches a word in the L3 cycle of a load that reads it with a correctable error. The capture
       leaves drain writes out, and the queue compares the write's registered copy in the cycle before the word is
       pushed, so the corrected old word is scrubbed back over the store a few cycles later. R4-3 missed this cycle.
     - data corruption
     - The push compares the registered writes as well. The word is pushed dead, and a second word is not kept.
     - ``top_drain_l3_ce`` (drain writes swept across the L3 cycle of a load with a correctable word),
       ``top_random_ecc_1``

Review of the vector group engine
---------------------------------

The group engine of the vector sequencer (32-byte windows, windows split over both pipes at a line crossing, two
operation contexts, the carry register, the fallback to the element sequencer and the relaxed start of group loads)
was reviewed from the documents by a reviewer who had no part in it. The review was made after its RTL was
written, not before, and read no RTL. We worked lost and doubled VRF writes, the fill from ``vd_old``, order
against older stores and atomics, faults and ``vstart``, flush and retry, ECC and the throughput claim through the
interface specification and the unit note. We found no fault in the window rotation, the carry register, the
one-write-per-register rule or the order of two group loads of one address, because every outcome of an older
group load returns before the first register write of a younger one. The cases below are open in the documents
or the design.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - ``amoadd.d`` (without ``aq``) to x has its address, then a younger group load of x starts. The start rule
       lists stores, SCs and AMOs, but the wait rule of vector accesses names only an older overlapping store, so
       a design built to it reads x before the AMO. Vector accesses stay out of the store-load search, and
       nothing replays the load. An SC that succeeds does the same.
     - data corruption
     - Fixed in the specification. The wait rule of vector accesses names SC and AMO entries of the SQ, which
       count until they have written or failed. The test finds that the design waits on them.
     - ``top_vec_group`` (a relaxed AMO or an SC of a word held 200 cycles before its grant, and a younger group
       load of the word that reaches memory before the atomic is done)
   * - R5-2
     - A flush in cycle t kills a group load whose window is in V3 in cycle t. The unit note drops killed windows
       at V3 only, and says nothing of an outcome already in the outcome register or of the register write due a
       cycle after it. If either goes ahead, the write can fall in t+2, where the flush rule allows no output, and
       it lands in a physical register that rename has freed.
     - data corruption
     - Fixed in the unit note. The engine checks the kill of the cycle beside the slot's live bit at the outcome
       register, so a killed slot's last register write falls in the flush cycle at the latest. The RTL already
       did so.
     - ``top_vec_group`` (the second of two group loads flushed 0 to 11 cycles after the first one's first window)
   * - R5-3
     - A window reads a word with an uncorrectable error in a clean line and logs nothing, as the unit note says.
       A probe to I takes the line before the element access reads the word again, so the refill is clean and the
       load completes with no event. The error event table asks for one event per load pass that reads a word in
       error.
     - lost error event
     - Fixed. A window half with an uncorrectable used word logs an uncorrected event, and the element access
       that reads the word again logs a second one.
     - ``top_vec_group`` (case r: the line is probed to I when the element sequencer starts again, and the
       window's event must be the only one)
   * - R5-4
     - A group load meets a single-bit error in a word of its third window. The specification corrects it and logs
       one corrected event. With a data bit flipped the load traps with cause 19 at the word's first element, and
       with a check bit flipped it commits but logs nothing.
     - wrong trap
     - Fixed. The cache corrects window words in the reading pass, element accesses correct their word from the
       syndrome, and a completed window half logs one corrected event. A tag error retries after the repair. The
       vector rule is stated under Memory errors in the interface specification.
     - ``top_vec_group_ce``
   * - R5-5
     - ``vle8.v`` with LMUL 8 and ``vl`` one below VLMAX is not a group load and runs one element a cycle, at
       1 B a cycle against the 24 of the requirements. The same holds for masked loads and ``vstart`` above 0.
       ``top_vec_throughput`` measures ``vl`` = VLMAX only, so it passes.
     - target missed
     - Fixed. Masked, tail and ``vstart`` loads run in the group engine, which reads ``vmask`` and the rows of
       ``vd_old`` that it needs ahead of its windows and skips window halves without an active byte.
     - ``top_vec_partial_throughput`` (bytes of destination groups a cycle against 24, see the README)
   * - R5-6
     - The interface specification says that the words a group load reads outside its bytes lie in the same
       region as its bytes. PMP has a 4-byte grain, so ``vle32.v`` at 4 past a word whose low half an NA4 entry
       denies reads denied bytes. A word-wide check makes the window fall back, which costs time only, and the
       bytes are dropped.
     - wrong statement
     - Fixed in the specification, which says page and PMA region, and that PMP is decided on the load's own
       bytes.
     - ``top_vec_pmp_word`` (``vle32.v`` at 4 past a word whose low half an NA4 entry denies, and traps from the
       denied bytes)

Review of vector operations in the ordering checks
--------------------------------------------------

Loads younger than a vector operation are no longer held until its ``op_done``. Vector load accesses take part in
the load-load check as older loads, and vector store accesses search the LQ as they enter the CSB. The change was
reviewed from the documents by a reviewer who had no part in it, while its RTL was being written, and the review
read no RTL. The reviewer worked through the store-load cases (a younger load reading from the cache, the CSB or a
scalar store older or younger than the vector store, and an indexed store writing one byte twice), the load-load
cases (a probe between a younger load's read and the vector load's read, with the younger load's data from the
correction buffer, a retried access, a window rewind and a group load falling back to the element sequencer),
two group loads around a scalar load, a fault-only-first load faulting at element 0 beside a forwarding load,
killed windows after a flush, and the report deadlines. No fault was found. The row below is a limit that the
documents did not state.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R7-1
     - An element sequencer that issues two vector store accesses a cycle and has the CSB take both would check
       only one of them, because the vector store has a single search port.
     - data corruption
     - Not a fault of the present design, whose CSB takes one write a cycle on a port that the SQ move shares.
       The unit note now says that every CSB write of a vector store comes with its search, so a second write
       port needs a second search.
     - ``top_vec_store_order`` (the search of each write), ``top_vec_random``

Review of the miss entries that wait for an MSHR
------------------------------------------------

A miss that finds every MSHR busy is kept in one of 20 miss entries with its way reserved and its victim evicted,
and its acquire waits in the acquire queue. Loads wait on a wake id that carries a generation bit. The change was
reviewed from the documents, before its RTL, by a reviewer who had no part in it and read no RTL. The reviewer
worked a probe of a waiting entry's line and of its victim, a waiting upgrade probed to I and then granted M, a miss
to a victim still in the write-back buffer, a flush of every waiting load, ``rst_ni`` with queued entries, stale fill
events against reused entries, and refused loads between a first beat and a delayed last beat, and found no fault in
them. The reviewer also noted that the testbench L2 gives the last beat 40 cycles after the acquire is accepted, so
an acquire sent only in the cycle after a last beat keeps an MSHR 41 cycles, at most 24.98 B a cycle. The first
measurement gave 24.66, and the design now reuses an MSHR in the cycle of its last beat, which the interface
specification allows.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R6-1
     - A load waits for line X, X is filled and held, and a probe for X waits. The other 15 MSHRs and the queued
       acquires are granted back to back for lines of X's sub-bank. Fill beats win the data RAMs, so the waiting
       load loses its pass for 38 cycles, the 32-cycle bound ends the hold first and X is fetched again. Queued
       acquires that leave under the hold also break rule P2 of the pipeline model.
     - progress
     - No new acquire is offered while a probe waits on a held line, so P2 holds. The hold tracker has 24 places,
       one for each miss entry and fill queue entry. A first count in data RAM cycles gave 48 cycles, but it left
       out the fills' tag writes, loads of other lines woken by their fills, the five-cycle replay loop and two
       waiting loads of one bank taking turns, and the hold still ended first. Now, while the probe waits, a pass
       of the held line hits in the held way whatever its tag copy shows and wins over other loads, the drain,
       line reads and scrubs, so only grant beats can take it. The bound is counted in replay loops (24 lost
       passes of five cycles) and set to 128 cycles.
     - ``top_hold_subbank`` (every other MSHR granted back to back on the waiting loads' sub-bank under the held
       probe, with and without loads of the other lines on the waiting loads' bank), ``top_probe_on_grant``,
       ``top_coh_cases``

Review of masked, tail and vstart group loads
---------------------------------------------

The group engine now runs masked, tail and ``vstart`` loads. It skips window halves without an active byte,
searches the SQ and the CSB with the active bytes only, reads ``vmask`` and the ``vd_old`` rows ahead into an
old-row queue, shares one mask read between loads under one ``v0``, and lets a group load read a register as soon
as the older load that writes it has written it. The change was reviewed from the documents, after its RTL was
written, by a reviewer who had no part in it and read no RTL. We worked masked-off elements on unmapped pages and
I/O regions, ``vstart`` inside a window and a register, a tail in the low half of a line-crossing window, a load
rewriting ``v0`` between two masked loads, a younger load whose ``vd_old`` is the older load's ``vd``, late old
rows, LMUL 8 with EEW 64 and ``vl`` 1, uncorrectable words with inactive bytes, fault-only-first trims and both
agnostic policies, and found no fault in them. The rows below are gaps in the documents that let a design built to
them fail.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R8-1
     - A group load A under mask P is killed by a flush while its mask read of P is held by ``vrf_rd_ready`` or
       not yet answered. Rename gives P to a new group load E, and a masked load D under P starts behind E. The
       answer of A's read, which holds the old P, serves D because it serves every context with that mask
       register, so D takes the wrong mask before E has written P.
     - data corruption
     - The answer to a mask read is dropped when its operation is killed or loses its start before the answer
       arrives, and a waiting context reads the mask again (RTL and unit note).
     - ``top_vec_mask_flush`` (the mask read held by ``vrf_rd_ready`` or unanswered across the flush)
   * - R8-2
     - A group load falls back to the element sequencer while the engine still has old-row reads and a younger
       load's mask read in flight. The element sequencer starts with both engines idle, and the top passes it
       every answer while its own reads are out, so the engine's older answers fill its row and mask buffers.
     - data corruption
     - The RTL already counts old-row reads, the held read and the mask read in the engine's busy signal, which
       the element sequencer's start requires. The unit note now says so.
     - ``top_vec_fallback_reads`` (an uncorrectable word in the first window of a masked group load while its
       old-row reads are out)
   * - R8-3
     - A masked load reads a window half whose only correctable word holds no active byte. The interface
       specification ignores errors in unused words, but the unit note logs the lowest correctable word of the
       half, so the error log counts one corrected event that the model does not expect.
     - wrong error log
     - The RTL logs the lowest used word. The unit note now says so.
     - ``top_vec_mask_ecc`` (one or two flipped bits in a word of a masked window whose elements are all
       masked off, no event logged)

Review of group stores
----------------------

Group stores write vector stores of the group load forms as aligned 32-byte windows into the CSB through a
group store engine, over a CSB write port widened to 32 bytes, and hand a store to the element sequencer when a
window faults. The change was reviewed from the documents before its RTL was merged, by a reviewer who had no part
in it and read no RTL. The store-load search of a window, poison, barriers and drain order, page crossing, the PMP
grain, masks, tails and ``vstart``, epochs at the hand-over and flushes were worked through without a fault. The
rows below are the faults and gaps that were found.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R9-1
     - ``vs8r.v`` at an offset of 16 bytes has 9 windows. Rows 0 to 7 fill the eight ring entries while window 0
       waits for a walk, and the last window, made from row 7 alone, is written over window 0's entry.
     - data corruption
     - The last window is made only in a cycle in which its own ring entry is free, as the RTL already did. The
       unit note now says so, and an assertion bounds the ring to eight windows.
     - ``top_vec_store_group`` (offset bases with EMUL 8 and whole-register stores behind DTLB misses),
       ``top_vec_unit``
   * - R9-2
     - The note did not say whether a window may load the write register in the cycle the CSB accepts it, nor
       when the done is given, so either one window in two rewinds or ``op_done`` could meet the last report.
     - rule broken
     - A done window always loads the register (see R9-3). The done comes in the cycle after the last accept and
       ``op_done`` one cycle later, after the LQ's report of that accept.
     - every vector store test
   * - R9-3
     - A group store starts with the CSB empty and writes at most 9 entries, so the retry on a full write
       register could never be reached.
     - test gap
     - The retry path is removed, and an assertion checks that the CSB accepts the register in the cycle after
       it is loaded.
     - assertion in every vector store test
   * - R9-4
     - After a fallback the element run raised the non-speculative request a second time, and the ROB grants
       once.
     - hang
     - The fallback sets the grant flop again, and an assertion checks that a store that fell back raises no
       request.
     - ``top_vec_store_group`` (second request check), ``top_vec_faults``, ``spike_vec_fault``
   * - R9-5
     - It was not said whether the element run after a fallback waits for the CSB to empty.
     - clarity
     - It does not wait, because it writes only bytes that no window wrote. The unit note says so.
     - ``top_vec_faults``
   * - R9-6
     - The note did not say when the group store engine reads the VRF or is idle, so dead answers of a killed or
       failed group store could reach the element sequencer.
     - data corruption
     - The engine reads only after the grant, and is idle only with its lanes, write register and reads drained.
       The top routes answers to it while it has reads unanswered. The unit note says so.
     - not tested (a granted store is never flushed)
   * - R9-7
     - The interface said that every byte of an element below the hand-over point had been written, which is
       false for masked-off elements and those below ``vstart``.
     - clarity
     - Reworded to active elements at or above ``vstart``.
     - no test (documents only)
   * - R9-8
     - No test is aimed at group stores, and the window rate names no make target.
     - test gap
     - Directed tests were added. The architecture note gives the window rate as a design figure with no target,
       and the README gives the measured one.
     - ``top_vec_store_group``, ``top_vec_store_backpressure``, ``top_vec_store_throughput``
   * - R9-9
     - A stream of vector stores is bounded by the CSB-empty start and the drain, not by one window a cycle.
     - clarity
     - The architecture note says so.
     - no test (documents only)
   * - R9-10
     - The design commit removed the "not built" line on unit-stride stores before the RTL landed, while the README
       still listed it.
     - clarity
     - The RTL has landed, and the README known issues are updated with it.
     - no test (documents only)
   * - R9-11
     - The CSB kept the entry written last back from the drain only for writes from the SQ, so the two windows of
       one line could take two entries.
     - clarity
     - The RTL holds it back for every write on the port. The unit note now says so.
     - no test (documents only)

Review of the held-line priority
--------------------------------

While a probe waits on a post-grant hold whose load part has not ended, passes of the held line hit in the held way
whatever their tag copy shows and win the data RAMs, and the hold bound is 128 cycles of the probe's wait. The
change was reviewed from the documents after its RTL had been written, by a reviewer who read no RTL. The reviewer
worked held passes beside fill tag writes, drain writes of the same word, split grant beats in the fill queue,
correction buffer serves, tracker replacement during the wait, reset and vector lanes, and found no fault in them.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R10-1
     - A hold whose waiting load was flushed outlives its way. A tag repair writes the held way I, the line is
       fetched again into another way by a store, and a probe of it then waits on the stale hold while a held pass
       reads the old way and returns the word from before the store.
     - data corruption
     - The hold ends when the control pipe writes its way I, and the held-line flag leaves out holds that end or
       are replaced in the cycle. A held pass also needs its way to be valid. Assertions check that no miss
       allocates a line with a live hold and that a held way is valid whenever a pass of its line is compared.
     - ``top_hold_lost_way`` (fails on the RTL before the fix with the old word returned)
   * - R10-2
     - Older loads refused with ``RP_MSHR_FULL`` while the probe waits are woken by every freed MSHR and drain
       done, and can keep a waiting load from its replay slot past the bound.
     - progress
     - While a probe waits on a held line, ``mshr_freed`` stays low, and it pulses once when that wait ends. An
       assertion checks the pulse. ``retry_o`` for the drain is unchanged.
     - not tested by a directed test (``top_hold_subbank``, ``top_probe_on_grant`` and ``top_replay_mshr`` pass)
   * - R10-3
     - The count takes the two beats of a grant as consecutive, which the interface does not require of the L2.
     - progress
     - A link rule now asks the L2 to offer beat 1 of a grant in the cycle after beat 0 is accepted, which the L2
       model already does, so the count holds as written. The LSU needs no change.
     - not tested (the L2 model does not check its own beat timing)
   * - R10-4
     - A third waiting load on one bank, a misaligned waiting load over two banks and a second correctable word on
       the same pipe cost passes that the count leaves out.
     - progress
     - Not fixed. Listed as a known issue. The unit note now states the alternation rule for held passes and for
       loads over two RAMs. The waiting loads of one bank are bounded only by the load queue, so no fixed count
       covers every case, and the hold then ends at its bound with the line fetched again.
     - not tested
   * - R10-5
     - A probe of a line whose waiting loads were all flushed waits the whole 128 cycles and blocks the probe
       channel, and the interface gives no bound from a probe's handshake to its answer.
     - test gap, progress
     - Designed, not yet in the RTL. A waiter table ends a probed hold once every waiting load has read the line,
       been flushed or gone to wait for another fill, and the interface states a bound of 637 cycles from a
       probe's handshake to its answer, which the L2 model is to check on every probe.
     - not tested
   * - R10-6
     - "Held set" was not defined, so a reader could take it as any set with a tracker entry, which would hold
       line reads back for up to 256 cycles.
     - clarity
     - The unit note defines the held line and set once, from the probe register during its wait, and says that
       scrubs wait on every RAM of the sub-bank and that invalid tag reads count. No assertion bounds the line
       read's wait.
     - no test (documents only)
   * - R10-7
     - The documents did not say when the held-line flag clears relative to the probe's C0 and state write.
     - clarity
     - The flag clears in the cycle after the hold ends, no later than the probe's C0, as the unit note now says.
       An assertion checks that the flag is set only while the probe register waits on a hold.
     - ``top_hold_subbank``, ``top_hold_lost_way`` (assertion)
   * - R10-8
     - The interface's meet table, tag rules and AMO hold disagreed with the unit note, and the drain lane text
       still said that the drain's RAM address comes from flops alone.
     - clarity
     - The interface names the held line with its load-part condition, gives the held pass's exception to the
       tag rules with no repair asked, and bounds the AMO hold by the 128 cycles of the held probe's wait. The
       drain lane text names the address select that waits for the compare.
     - no test (documents only)
   * - R10-9
     - The held-pass compare sits in front of the drain's RAM grants and address select, and no synthesis run
       has measured it.
     - test gap (timing)
     - Measured by ``make synth`` of the final RTL, in which no failing path runs through the compare or the way
       state check.
     - ``make synth``
   * - R10-10
     - No directed test reaches a tag error in the held set, drain and AMO accesses refused by held passes,
       flushed waiters, misaligned or third waiting loads, older refused replays or gaps between grant beats.
     - test gap
     - ``top_hold_lost_way`` covers the tag repair case. The other cases and a test of the counted worst case
       near 125 cycles are still missing.
     - ``top_hold_lost_way``

Review of the fill repair and the hold end
------------------------------------------

A fill that finds a valid way uncorrectable in the control copy passes again as a repair of its set, the hold
tracker keeps a waiter table that ends a probed hold once no load waits for the line, and the interface bounds a
probe's answer at 637 cycles. The change was reviewed from the documents before its RTL was written, by a reviewer
who had no part in it. The reviewer worked repairs racing fills, passing fills ahead of other fills, flushes in the
cycle of a grant, wake id reuse, split and vector waits, vector rewinds and the parts of the answer bound, and found
no fault in them beyond these rows.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R11-1
     - A load of the bytes of a store that waits in the CSB for its line's ACQ_M joins that miss and is told to
       wait, then completes from the CSB. Its place and its unit of the count stay, so a probe after the grant-ack
       waits the whole 128 cycles.
     - lost performance
     - The load pipe denies a load that the store queue and the CSB cover completely, from the registered
       forwarding result, so its miss neither allocates nor joins. A denied pass also clears its entry's place of
       the same line bit, which covers a load that waited before its store data came.
     - not tested by a directed test (``top_forward`` and ``top_random`` pass)
   * - R11-2
     - Loads that ask for repairs of 40 other sets refill the repair request register each time it empties, so a
       probe's request for its own set is dropped round after round, past the 10 cycles a round of the bound.
     - progress
     - The probe register holds the probe's own repair request, which ranks above the register of the loads'
       requests in C0.
     - not tested by a directed test (``top_fill_tag_repair`` and ``top_hold_lost_way`` pass)
   * - R11-3
     - Under two stuck bits in the control copy of a dirty way, the fill that follows its repair can take C0 too
       late for the bypass, find the way bad again and pass again, and with a probe at each marked repair it never
       writes. The fill queue then stops every grant.
     - hang
     - The marked pass is a repair that carries the fill. Its C2 writes the repaired row with the fill's way, state
       and LRU and raises the fill event, unless the row still holds another lost way, which it drops before
       passing again.
     - ``top_fill_tag_repair`` (without stuck bits). No test holds a stuck pair.
   * - R11-4
     - The two halves of a vector window that crosses a line can both be told to wait in one cycle for one load
       queue entry, and the place rule was written for one write.
     - clarity
     - Pipe 0 takes the place that the rule gives and pipe 1 takes the other. An assertion checks that the two
       writes land in different places.
     - the waiter table's assertion, in every top-level test
   * - R11-5
     - Nothing checks that beat 1 of a grant follows beat 0 in the next cycle, so an L2 model given gaps would
       stretch holds without a failing test.
     - test gap
     - Not fixed yet. An assertion at the grant input of the fill queue, that a beat-0 handshake is followed by
       beat 1 of the same source in the next cycle, would fail ``top_r10_3``, whose L2 model leaves gaps between
       the beats on purpose. It can land once that test turns the assertion off.
     - not tested

Review of the registered decode status
--------------------------------------

The data RAM's SECDED status is registered in L3, and a new stage L4 voids a writeback that used a word in error
with a late cancel and reports the result, fault record, replay reason and error event from the registered status.
A load still writes back in L3, and a correctable error costs 5 extra cycles. The plan was reviewed from the
documents before its RTL was finished. The rows below are the findings that the RTL of this change answers.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R12-1
     - With the LQ result written in L4, an older store whose S2 comes while an overlapping younger load is in L3
       with cache data finds the entry neither done nor in L2. The load is not reported and commits the old
       bytes. A load in L4 in that cycle is done in the LQ only by S3.
     - data corruption
     - The pipe drives ``l3_load_o`` with the LQ and ROB index, PA and size of its L3 pass, and the store-load
       check compares it by its own address, whatever its outcome. A load in L4 is done in the LQ by S3, and its
       sources come from ``ld_result``. ``l4_load_o`` gives the same fields in L4. Assertions check that the
       entry of a load in L3 or L4 is in flight with the same ROB index, size and PA word.
     - ``top_late_order`` (with the L3 term of the check taken out, the load in L3 commits the old bytes),
       ``top_order_random``
   * - R12-3
     - The plan did not say what the buffer's capture from registered words costs, nor what happens when a second
       correctable read of the same pipe comes within the hold. With one entry a pipe, back-to-back loads of two
       words in error on one pipe replace each other's words. In ``top_ecc_same_pipe`` the first load then took up
       to 13 cycles from its issue against 9, and two stuck words logged 8 corrected events for 6 loads.
     - target missed
     - Each pipe keeps three entries, because a pipe captures at most once a cycle and an entry is held for three.
       A capture takes the entry that holds the same words, or else one that is empty or in its last hold cycle,
       so the captures of the two loads behind a load leave its words until its second pass. The unit note gives
       1023 flops a pipe. Assertions check that a capture always finds an entry and that a pass matches at most
       one.
     - ``top_ecc_same_pipe`` at six seeds (one or two words in error, back-to-back loads on one pipe, every load
       whose pass reads a word in error within 9 cycles, one corrected event for each such pass), ``top_ecc``
       (both pipes with errors), ``top_r10_4`` (two corrections on one pipe)
   * - R12-4
     - A lane access reports in V3, the cycle of the L4 of a load that took the L0 slot just before it, so the
       plan gave the error log two more ports, seven in all, with wider counts and a wider record pick.
     - area
     - The lane's event is registered once more, so each report comes four cycles after the L0 slot of its pass
       and the two of a pipe never meet. They share one port, and the log keeps five. An assertion checks that
       the two are never valid together.
     - the assertion, in every top-level test, ``top_errlog``, ``top_vec_element_ce``, ``top_vec_group_ce``
   * - R12-5
     - The correction buffer held its words for two cycles, while the second pass now reaches L2 three cycles
       after the capture. The pass would miss the entry, read the RAM again and replay again, and a stuck bit
       would never let the load complete.
     - hang
     - The entry is held from t+2 to t+4 by a 2-bit age, and the second pass is served in its L2 at t+4. An
       assertion bounds the age, and a cover point marks a serve in the last cycle of the hold.
     - ``top_ecc`` (stuck bit, 5 extra cycles on every load), ``top_ecc_mark``
   * - R12-7
     - The plan did not give the cost of a replay now that every result comes in L4.
     - clarity
     - The unit note gives it. A replay that is ready at once enters L0 six cycles after its pass, one more than
       before, and an ``RP_ECC`` replay five. A late cancel costs the core the reissue of what it issued on the
       voided value in the cycle after the writeback.
     - ``top_throughput``, ``top_ecc``
   * - R12-8
     - The plan's flush rule dropped the error event of a pass killed in L4, while the interface logs it unless
       the flush comes by the writeback cycle, so a stuck word met by a load flushed in that cycle was lost. A
       lane event that met the pipe's event on a shared port would have been lost too.
     - lost event
     - The event is gated only by the flush up to L3, and the ports merge without loss (R12-4). A stuck word is
       logged once for each load that reads it. A load whose entry is dropped by a write or a newer capture
       before its second pass reads the word again and logs it again.
     - ``top_ecc`` (stuck bit, six loads and six events, and the flush at the replay), ``top_errlog``

The same review had two findings on the other registered interfaces:

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R12-2
     - The plan registered the SQ and CSB forwarding answers in the queues and again at the reading pipe's L2/L3
       edge, so L3 would have read the answer of the access before.
     - data corruption
     - The queues register their answers once, at the end of L2, and the pipes and lanes read them in L3 and V3
       without a register of their own.
     - ``sq_csb_unit`` (each answer checked one cycle after its search), ``top_forward``, ``top_random``
   * - R12-6
     - The registered DTLB of the plan needs five lookup copies, one for each load pipe, the store pipe and each
       vector lane, and an entry bus of about 5,100 bits.
     - area
     - None. The DTLB stays as it is, and its lookup answer still crosses the unit (README, known issues).
     - not applicable

Review of vector stores behind older CSB entries
------------------------------------------------

Vector stores now start once no committed store is left in the SQ, write into the CSB behind older entries and
wait at any access while the CSB is full. The review of this design reported the findings below on the store path.
The ring and writer of R13-1 replace two earlier fixes: a done window no longer always loads the write register
(R9-2), and the assertion that the CSB accepts every window in the cycle after it is loaded (R9-3) is gone.
``op_done`` now follows the LQ's report of the last search, two cycles after the engine's done.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R13-1
     - A group store window faults while an older done window waits in the write register that the CSB refuses.
       If done windows went straight into the write register, or the store were handed over once its lanes are
       empty, the waiting window would be overwritten or the element run would start past it, and its elements
       would never be written.
     - data corruption
     - Done windows wait in their ring entries until the writer takes them in window order. The hand-over waits
       until the writer has reached the failing window and the write register is empty. The element sequencer
       already waits for its write register before it ends a faulted store.
     - ``vseq_gst_unit`` (103 windows fault during a refusal, and it fails unless some do). At the top,
       ``top_vec_store_refused_flush`` faults a later window in odd rounds, but in its seed no fault met a
       refusal (same monitor as R13-7).
   * - R13-2
     - The CSB note has the CSB register its search result, and the vector note had the lane register the CSB's
       answers again at the V2/V3 edge. Built as written, a lane would reduce in V3 the CSB answer of the access
       before it and could read over bytes of an older store.
     - data corruption
     - The SQ and the CSB each register their answers at the end of V2, and the lane reads both from their flops
       in V3 without a register of its own.
     - ``top_vec_group`` (group loads that meet an older store) and ``sq_csb_unit``, which checks each answer one
       cycle after its search.
   * - R13-4
     - The group store engine's access reached the set of the tag RAM through the lane input select, which its
       take steered from ``pipe_busy_i``, although a store window never reads the tags.
     - timing
     - Each lane takes its tag set from the load engines' accesses alone, and the store engine's lane input is
       chosen by its busy flop. Assertions check that a store engine take comes only while it is busy and that no
       other engine takes a pipe then.
     - assertions in every vector test. No timing run was made.
   * - R13-5
     - ``err_event_o`` of the sequencer followed the cache data, the MSHR busy flag, the CSB ready, the flush and
       the ROB head in the same cycle.
     - timing
     - The sequencer registers its lane events, and the top registers the load pipes' events too, so a pipe and
       its lane never meet on one port of the error log. The paths that still cross the sequencer are listed in
       the vector note (Timing of the store path): the done port from the flush, the ROB head and the port busy
       flag, the take and tag request from ``pipe_busy_i``, and the dispatch ready.
     - ``top_errlog``, ``top_ecc``, ``top_vec_mask_ecc``, ``top_random_ecc_1`` and ``top_random_ecc_2``
   * - R13-6
     - The LQ note still gave the search of a vector store access in the cycle the CSB accepts it, a cycle earlier
       than the search register makes it.
     - clarity
     - The LQ note gives the search in the cycle after the accept and the report a cycle later, before
       ``op_done``, and says which loads in L2 and L3 count.
     - ``top_vec_store_order``, ``top_vec_load_pass``
   * - R13-7
     - A vector store granted behind a full CSB whose lines wait for slow ``ACQ_M`` answers holds every interrupt
       until its last access is accepted, and the notes gave no bound.
     - progress
     - The vector note states the bound (Interrupt latency). After the grant a group store waits for at most nine
       entries to drain and an element store for at most 256, each the drain of one line, because no CSB entry
       waits for anything outside the CSB and the cache. Flushes of younger operations are never held.
     - ``top_vec_store_over_scalar`` refuses windows for up to 220 cycles (counted once by a monitor bound into
       the engine, outside the suite), and ``top_vec_store_full_csb`` prints each store's cycles from grant to
       ``op_done``. No test injects an interrupt, or flushes younger operations, while a window is refused.

Review of the correction path for every load of a word in error
---------------------------------------------------------------

Later loads of a stuck word on one pipe took up to 21 cycles from issue, against 9, because a scrub write took
their RAM and a replay then read the error again. Loads whose line a fill or a probe took between the two passes
waited for a refill. The changed design lets a scrub write wait for the loads in L2, and serves the ``RP_ECC``
replay of a load from the correction buffer even when its tags miss. It was reviewed from the documents before
its RTL by a reviewer with no part in it, and the design was changed as the table says before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R14-1
     - A flush kills load X in L4, so its ``RP_ECC`` replay never runs. If the flag that marks the replay followed
       the result into the next L0 slot unchecked, load N of the same word, issued in that slot after a probe that
       took the line, would be served X's bytes on a tag miss and commit a value older than one an older load
       observes.
     - data corruption
     - The pipe marks only the slot of a live ``RP_ECC`` result, and each buffer entry keeps the LQ index of its
       load, which a pass served on a miss must carry. An assertion checks that a marked pass is the load of the
       result three cycles before.
     - ``top_ecc_killed_replay``, the assertion in every test
   * - R14-2
     - The buffer served any pass of the same words whose tags were busy or in error. Load X2, issued after a
       probe took the line and so not marked, reaches L2 while the buffer holds the words and a fill writes the
       set's tags. It is served the old bytes, and an older load that refills the line later sees the new value.
     - data corruption
     - Only the load's own ``RP_ECC`` replay is served without a hit. Any other pass with busy or erroneous tags
       replays with ``RP_TAG``.
     - ``top_ecc_busy_after_probe``
   * - R14-3
     - A store's drain write, or a fill, to a word of the entry between the two passes drops it, so the second pass
       reads the array, sees a stuck bit again and replays once more, or misses when a probe then takes the line.
     - limit missed
     - None in this change. Loading the drained word into the entry would keep the bound. The case is in the
       README's known issues with its measured figure.
     - not covered. The random test with errors reached it at a few of seeds 1 to 40 outside the suite (10 and 17
       extra cycles), and no test bounds the extra cycles of random loads
   * - R14-4
     - Loads that use one RAM in every cycle (a spin loop on a flag) hold a waiting scrub write for as long as they
       run. No scrub enters the control pipe meanwhile, so corrected words are lost from the queue, and a second
       upset of such a word turns it uncorrectable.
     - lost scrubs
     - A scrub write waits for the loads for at most 15 cycles and then takes the RAM. The notes state that no
       scrub enters C0 while a write waits.
     - ``top_ecc_same_pipe`` and its seeds (every load of a stuck word within the bound). No test holds a scrub
       write for the whole 15 cycles

Review of the timing changes at the VRF, APB and store fault ports
------------------------------------------------------------------

Three changes move logic off input ports and off wide write enables for the layout: the VRF answers of the
element sequencer and the group store engine are registered at the port and the group engine's reads leave
through two request registers, the error log's APB write uses the decode of the setup phase, and every store pass
that ends in S2 writes the fault record. They were reviewed from the documents after their RTL by a reviewer with
no part in them. The reviewed design also registered the group engine's mask answer, which was taken out again
before merge because it cost masked group loads their rate (V2). The reviewer found no fault in the APB change.

.. list-table::
   :header-rows: 1
   :widths: 7 35 11 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R15-1
     - An AMO with a poisoned operand at a nonzero VA now leaves that VA in its record from the S2 pass. If the
       atomic port's cause 19 were reported with the recorded tval, the head report would carry the VA, where
       the specification requires tval zero.
     - document gap
     - None in the RTL, which reports the atomic port's cause with tval zero. The port table of ``lcr_fault``
       now lists the atomic port and says so.
     - ``top_amo_faults`` (cause 19 with tval zero), ``spike_amo_fault``
   * - R15-2
     - A split store's high half misses the DTLB. If its recirculating pass wrote a record from the stale PA,
       the head would report an access fault before the walk returns.
     - document gap
     - None in the RTL, where a pass that goes round again writes nothing. The store pipe note names the passes
       that write.
     - ``top_store_faults`` (page-crossing stores with a DTLB miss on either half), ``top_split``
   * - R15-3
     - A row read asked for in one cycle and a mask read in the next leave the port in that order. Counted by
       reads taken at the port rather than reads asked for, the mask would be matched to the row's answer.
     - document gap
     - None in the RTL, which counts the rows asked for and never asks a row and a mask in one cycle. The note
       says so.
     - ``top_vec_random``, ``top_vec_partial_throughput``, ``top_vec_mask_flush`` (VRF ready and answer delays)
   * - R15-4
     - With the mask answer registered, every mask read of a group load costs a cycle more, and the masked, tail
       and ``vstart`` mix fell to 23.99 B a cycle on the simulator against the target of 24. The element
       sequencer and the group store engine also wait a cycle more for each read at their start.
     - limit missed
     - The group engine takes its answers at the port again (24.24 B a cycle). The cost of the other two engines
       is stated in the vector note (5.00 B a cycle for a stream of vector stores, against 5.22).
     - ``top_vec_partial_throughput``, ``top_vec_store_throughput``
