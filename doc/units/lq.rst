Load queue, replay and fault tracking
-------------------------------------

The load queue ``lcr_lq`` holds one entry for every load and vector load from dispatch to commit. It contains the
replay controller ``lcr_replay``, which wakes waiting entries and picks the replays of both load pipes. The fault
tracker ``lcr_fault`` sits beside it and keeps the cause and tval of every LQ and SQ entry until the faulting
operation reaches the ROB head.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``lcr_lq``
     - 72 entries in a ring, allocation, read ports for L0, address and result writes, commit, flush and tail
       rollback, probe marks
   * - ``lcr_replay``
     - wake conditions, the event window, the oldest-ready search of each pipe and the pick registers
   * - ``lcr_ord``
     - store-load and load-load ordering checks and the ``ordrep`` report
   * - ``lcr_fault``
     - cause and tval of 72 LQ and 48 SQ entries, the registered head report

Entries
~~~~~~~

The queue is a ring of 72 entries with a head (oldest) and a tail (next free). Entries are allocated at the tail in
program order and freed from the head at commit, so the position counted from the head is the age. Every entry
holds the following state. Control bits are reset and are cleared whenever an entry is freed or allocated. The
payload is left unreset and is read only under the valid bit.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - allocated and neither committed nor killed
   * - rob_idx, op, size, zero_ext
     - 8, 4, 2, 1
     - written at allocation from the dispatch slot
   * - sq_tail
     - 6
     - SQ index that the first SQ operation at or after the load's slot receives, which bounds its older stores
   * - va, pa, pa_valid
     - 64, 56, 1
     - written at the end of L1, pa_valid set when the access was translated
   * - issued
     - 1
     - the load has been issued once from the issue port
   * - inflight
     - 1
     - the load is in a pipe (issued or picked) and has not yet given its L3 result
   * - waiting, ready
     - 1, 1
     - a replay reason is recorded and its wake condition has not been seen, or has been seen
   * - reason, tag
     - 4, 6
     - replay reason (``lcr_replay_e``) and wake tag of the last replay
   * - pipe
     - 1
     - the pipe that ran the load last, and the pipe its replays use
   * - done, poisoned, faulted
     - 1, 1, 1
     - L3 completed the load, with poison, with a fault
   * - src
     - 3
     - sources of the data at completion: bit 0 cache, bit 1 SQ, bit 2 CSB
   * - fwd_idx
     - 6
     - youngest older SQ store found by the last completing pass, the forwarding store when src is SQ alone
   * - mark
     - 1
     - load-load mark, set by a probe or eviction of the entry's line
   * - split_high
     - 1
     - the low half of a split load is done, and the next pass reads the high half

Allocation
~~~~~~~~~~

In a cycle with ``disp_fire_i`` and no flush, every valid dispatch slot that holds ``OP_LOAD`` or ``OP_VLOAD``
takes an entry. The k-th such slot, counted from slot 0, takes ``lq_alloc_idx_o[k]``. ``lq_alloc_idx_o`` holds
tail, tail+1, tail+2 and tail+3 modulo 72 and ``lq_free_o`` the number of free entries, both registered. The top
must not fire more allocations than ``lq_free_o``. A dispatch offered in a flush cycle is ignored.

The entry records the SQ index that the first SQ operation at or after its slot receives. The queue works it out
itself. When r slots before the load's slot hold neither ``OP_LOAD`` nor ``OP_VLOAD``, the index is
``sq_alloc_idx_i[r]``, the SQ's registered allocation index of rank r. The count and the pick run beside the
load's own rank, from the dispatch register and the SQ's registers, and end in the entry's payload register.

The allocations reach the fault tracker one cycle later, from registers. In the cycle after an allocation,
``lq_alloc_valid_o[k]`` is set for the k-th entry allocated in the cycle before and ``lq_alloc_entry_o[k]`` names
it. The tracker clears the record in that cycle, as before, and needs no register of its own on these inputs.

Pipe interface
~~~~~~~~~~~~~~

A load first enters a pipe from the issue port. The pipe reports the accepted issue on ``issue_valid_i[p]`` in L0,
which sets issued and inflight, binds the entry to pipe p and clears its mark. At the end of L1 the pipe writes the
VA and, if translated, the PA (``pa_wr_*``). From the next cycle the PA is visible to ordering searches.

The queue answers no index that arrives in the same cycle. The pipe reads an entry in L0 in two ways:

- Static fields. The queue drives the ROB index, size, zero extension and SQ tail of every entry straight from the
  entry registers (``entry_rob_idx_o``, ``entry_size_o``, ``entry_zero_ext_o``, ``entry_sq_tail_o``), and each
  pipe selects the entry of its L0 pass itself, by its replay pick or by the issue port's ``lq_idx``, so the 72 to
  1 select sits in the pipe's L0 beside the logic that uses it.
- Address fields of a replay. VA, PA, whether the PA is valid and split_high are read inside the queue by the pick
  register of the pipe, the only index that a replay reads them by, and leave on ``rd_va_o``, ``rd_pa_o``,
  ``rd_pa_valid_o`` and ``rd_split_high_o``. They arrive in L0 as before.

L4 ends every pass with one ``lcr_ld_result_t`` per pipe, which clears inflight:

- ``LD_DONE`` sets done, records poison, the data sources from ``ld_result_src_i`` and the SQ index from
  ``ld_result_fwd_idx_i``.
- ``LD_FAULT`` sets done, faulted and poisoned. The cause and the tval (``ld_tval_i``) go to the fault tracker.
- ``LD_REPLAY`` records the reason and wake tag and makes the entry waiting, or ready at once as described below.
  ``RP_SPLIT`` also sets split_high.

Replay
~~~~~~

Each reason has one wake condition. Walk and SQ indices are taken from the low bits of the wake tag. An
``RP_MSHR`` tag is the whole 6-bit wake id of the cache's miss entry, a generation bit over the entry number.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Reason
     - Ready when
   * - ``RP_ECC``
     - at once, and it takes the next slot of its pipe ahead of every other replay
   * - ``RP_BANK``, ``RP_TAG``, ``RP_SPLIT``
     - at once
   * - ``RP_TLB``
     - ``walk_done`` with the same walk ID
   * - ``RP_WALK_FULL``
     - any ``walk_done``
   * - ``RP_MSHR_FULL``
     - ``mshr_freed``
   * - ``RP_MSHR``
     - ``fill_valid`` with the same wake id (``fill_mshr``)
   * - ``RP_STORE``
     - a store-data write (either ``sq_data`` slot) or ``sq_leave`` of the same SQ index
   * - ``RP_FENCE``
     - ``fence_done``
   * - ``RP_HEAD``
     - the entry's ROB index equals ``rob_head_i``

A waiting entry becomes ready at the edge after a cycle in which its event occurs, or, for ``RP_HEAD``, in which
``rob_head_i`` matches. The events are pulses, and a pass may have looked up its resource up to four cycles
before it reports in L4. We therefore keep the events of the last four cycles. A replay result whose event occurred
in its own cycle or in any of the four before it is ready at once. This can replay a load once more than needed,
but a wake is never lost. ``RP_HEAD`` is not checked against this window because its condition is a level.

The outcome of a pass is known late in L4, so ``lcr_replay`` registers each replay result (other than
``RP_ECC``) and writes waiting or ready into the entry in the next cycle. The window check is made in that next
cycle too, against a history that keeps one cycle more, so the late reason and tag only enter a register. A result
that is ready at once is also offered to that cycle's search directly, which keeps its pick at t+2. A result that waits becomes
ready at the next edge when its event, or the head condition, holds in that cycle, exactly as a waiting entry
would. Observed from outside the queue, the timing is the same as writing the entry in the result's cycle.

Selection
~~~~~~~~~

Each cycle, every pipe picks the oldest ready entry bound to it, and the pick is registered as
``replay_pick_o[p]`` for the L0 slot of the next cycle, where it has priority over the issue port. The picked entry
becomes inflight at once, so it is not picked again. A correctable-error result skips the search. The result in
cycle t of pipe p with ``RP_ECC`` is itself registered as that pipe's pick, so the load is in L0 at t+1 and in L3
at t+4, which is 5 cycles later than the writeback it replaced. Any other ready-at-once result gives a pick in L0 at
t+2 at the earliest. A waiting entry whose event occurs in cycle t is in L0 at t+2 at the earliest.

The search over 72 entries must fit in one cycle. We split it at the head. One priority encoder finds the lowest
requesting position at or above the head, a second finds the lowest requesting position overall, and the first
wins when it finds anything. Each encoder works on nine groups of eight entries, first inside each group and then
across the groups. The flush is kept out of the search. The pick is dropped at the end when its entry is killed in
the same cycle, which loses nothing because every younger entry is then killed as well. A correctable-error result
for an entry killed in its cycle still takes the slot, which then stays empty.

Probe marks
~~~~~~~~~~~

``probe_mark_valid_i`` or ``evict_mark_valid_i`` with its line address marks every live entry whose PA is valid and
lies in that line. The cache never raises both in one cycle. A PA
written in the same cycle is compared too, so a load in L1 is marked as well as loads in L2, L3 and completed
loads. The mark is cleared when the load is issued or picked again, and a mark in the same cycle wins. The
correctable-error pick keeps the mark, because its pass can be served from the correction buffer with bytes read
before the probe. The rule is keyed on the pick itself (``take_ecc_o`` of ``lcr_replay``, the ``RP_ECC`` result
taking its pipe's slot in the same cycle) and not on the entry's recorded reason, which still holds the previous
replay's reason in that cycle. A search pick that loses its slot to such a pick clears the mark of its own entry
all the same, which keeps the late correctable-error decision off the 72 marks. That load stays ready and has no
data, so no check reads its mark before its next pass would clear it anyway. The cache drives this input for every probe that finds its line, for a probe that
finds its line absent in a set that lost a way to tag errors, and for every eviction. ``lcr_ord`` reads the marks.

Ordering checks
~~~~~~~~~~~~~~~

``lcr_ord`` reads the entry state and reports at most one load a cycle on ``ordrep_valid_o`` and
``ordrep_rob_idx_o``. The rules are those of the interface specification. The store-load check has two stages:

- S2 (cycle t). Each search (``ord_st_search_i`` from the store-address pipe, ``ord_vec_search_i`` from the vector
  sequencer's search register in the cycle after the CSB accepts a vector store element or window) is compared
  with every entry that is valid, translated, and done without a fault or in flight.
  The entry's bytes are its first word and the next one (``size`` from ``pa[2:0]``), so the test is two 8-bit ANDs
  against the search mask beside the 50-bit line compare and an 8-bit ROB age compare. The loads in L2 of each
  pipe (``l2_valid_i``, ``l2_lq_idx_i``) are marked in the same cycle. The load in L3 of each pipe
  (``l3_load_i``) is compared by its own PA, size and ROB index in the same way and marked by its LQ index, as
  described below. Whether each entry's source is older than the store is also found here. The cache and the CSB
  are always older. An SQ-only source is older when the
  forwarding store lies further back from the load's SQ tail than the checked store. A load in L4 at t writes its
  sources at the end of t, so its result's sources (``ld_result_src_i``, ``ld_result_fwd_idx_i``) are taken in
  place of the entry's, whatever its outcome. Hits, source ages, search valids and the L2 marks are registered.
- S3 (cycle t+1). A hit counts when its load was in L2 or L3 at t, whatever that pass turned out to be, or when it
  is now done and either faulted or had a source older than the store. The oldest-violator select therefore
  starts from flops.

A load has its data from L3 on, but its entry shows it done only after the pipe has written its result. We
therefore do not take the entry state as proof for a load in a pipe. The pipe presents every load that is in L3
with a translated address on ``l3_load_i`` (valid, LQ index, ROB index, PA and size), from its own L2/L3
register, and the check takes it whatever the entry says. This makes the following a contract of the port:

- In every cycle, each load that has taken its data and whose result has not been written into its LQ entry by
  the end of that cycle must appear on ``l3_load_i`` or on ``l2_valid_i``. A pass that was decided before the
  cache (TLB miss, page or access fault, fence, line cross, poisoned base) has no data and is left out.
- A store address written in any cycle then sees every younger load that already has data, either by that input
  or by the done state of its entry.
- The pipe writes the result in L4, so the load in L3 is the one that the port must carry. A load in L4 has its
  result written by the end of the cycle, and S3 finds it done in its entry, with the sources that S2 took from
  ``ld_result_i``.

The pipe also gives its L4 load on ``l4_load_i``. The check does not need it, and assertions use both ports to
check that the entry of a load in L3 or L4 is still in flight with the same ROB index, size and 8-byte word.

A load in L3 is counted even when the pass replays, which at most refetches it once more than needed.

A vector store search runs a cycle after the CSB took the bytes. A load in L3 at t was in L2 when they arrived, so
its CSB search did not see them. Its source is the cache or the CSB, which count as older, and it is reported if
that pass completes. A load in L2 at t found the bytes but is marked and reported all the same, at the cost of a
refetch.

The load-load check runs in L3 of the older load. Its line and translated bit are read from the queue while it is
in L2, by the L2 index of its pipe, and registered together with a mask of the entries that lie after it in the
ring. In L3 every marked entry of that line in the mask that is done or in flight hits. Entries allocated between
L2 and L3 lie past the tail, so the mask already counts them as younger. The pipe's L3 outcome gates the found
flag: a pass that completes the load without a fault (``l3_done_i`` and not ``l3_fault_i``, which includes the
``RP_SPLIT`` that ends a split load's low half), with a check that ``l3_load_i`` carries the index seen in L2.

A vector load takes part as the older load of each line that one of its accesses reads. Its LQ entry is never
done and has no PA, so it is never a violator itself. A lane that carries a vector load access in V2 of pipe p
(``vec_l2_valid_i``) gives the LQ index of its operation (``vec_l2_lq_idx_i``), which takes the place of the pipe's
L2 index in the younger mask. A scalar load never shares that stage with it, because the lane has taken the pipe's
L0 slot. In V3 the access's line (``vec_l3_line_i``) and its read flag (``vec_l3_read_i``) come from the lane's
flops, and every marked entry of the line in the mask that is done or in flight hits. The read flag counts whatever
the access's outcome, so an access that then faults on an uncorrectable word, or waits on an older store that the
SQ or CSB answers only in V3, still reports. That costs at most a refetch of the younger load, and a trap kills it
anyway.

An LR's read is checked the same way. ``lcr_amo`` raises ``lr_check_valid_i`` from a flop in the cycle after the LR
has read a clean word, with its line, and every marked entry of that line that is done or in flight hits. The LR is
the ROB head, so every live entry is younger.

The load-load and LR hits are registered before they are reported. At the end of L3 (of V3 for a vector access,
and of the cycle of ``lr_check_valid_i`` for an LR) each of the three hit vectors (load-load per pipe, LR) is
registered together with its valid: the L3 completion with the check that ``l3_load_i`` carries the index seen
in L2, the vector read flag, or the LR check. In the next cycle, called L4 below, a
registered vector counts when its valid is set, and only for entries that are still valid. The store-load vector
of S3 comes from registers as before.

The four hit vectors (store-load, load-load per pipe, LR) are ORed and go through one oldest-first search from the
LQ head, which picks the lowest set bit at or above the head, else the lowest, each in groups of eight and then
across the groups. The mask of entries at or above the head is a register, loaded from the next head, so the search
starts from flops. The search gives the pick as a one-hot vector, and the ROB index is read through it. Every input
of the select is a register of the queue, so ``ordrep_valid_o`` and ``ordrep_rob_idx_o`` depend on no input of the
same cycle.
The flush is kept out of the select. An older load killed in L2 or L3 gives no L3 result, so its hits do not count.
One killed in L4 has had its hits registered, but every violator is younger and dies with it. A violator killed in
the cycle of its report, or in the cycle before, is reported anyway, which the ROB ignores.

The report comes as follows:

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - Check
     - Report
   * - store-load, store address written in S2 in cycle t
     - cycle t+1 (S3) as before, so no later than the store's ``st_done``
   * - store-load, vector store access accepted by the CSB in cycle t - 1, searched in cycle t
     - cycle t+1, before the operation's ``op_done``, which leaves in cycle t+2 at the earliest
   * - load-load, older load in L3 in cycle t (writeback or the low half of a split load)
     - cycle t+1 (L4), one cycle later than before
   * - load-load, vector load access in V3 in cycle t
     - cycle t+1, before the operation's ``op_done``, which leaves two or more cycles after its last V3
   * - LR, ``lr_check_valid_i`` in cycle t
     - cycle t+1, no later than the LR's ``op_done``

Because the load-load report now comes one cycle after the older load's writeback, the younger load must not
commit in the cycle of that writeback. The interface specification therefore has to say that the ROB commits a
load at the earliest in the cycle after its writeback. A younger load commits no earlier than the older one, so the
report is then never later than the cycle in which the younger load could first commit.

Commit and flush
~~~~~~~~~~~~~~~~

``commit_lq_cnt_i`` (0 to 4) frees that many entries from the head. A committed scalar load must be done and not
poisoned.

A flush kills every live entry whose ROB index is at or younger than ``flush_rob_idx_i``, in the flush cycle. The
tail rolls back to the oldest killed entry, and the free count is recomputed from the entries that survive, less any
committed in the same cycle. Commit and flush can meet in one cycle, because the committed entries are older than
the flush. The kill vector is registered and reaches the fault tracker on ``kill_o`` in the cycle after the flush.

Requests that meet on one entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Updates of one cycle apply in the following order, and a later one overrides an earlier one on the same entry:

#. allocation
#. new issue
#. address write
#. L3 result
#. wake-up
#. replay pick
#. probe mark
#. commit
#. flush kill

As a result, an address write, result, wake, pick or mark in the flush cycle changes nothing for a killed entry,
and a pick of a killed entry is not registered. A pick registered in the cycle before a flush still appears on
``replay_pick_o``, and the pipe kills it in L0 like any other stage. Only the correctable-error pick can meet a
result on the same entry, and the pick wins, so the entry stays inflight.

Fault tracker
~~~~~~~~~~~~~

Each LQ and SQ entry has a record of a 5-bit cause and a 64-bit tval. A record holds a fault when its cause is not
``CAUSE_NONE``. It is written by a load ``LD_FAULT`` result (two ports, tval from ``ld_tval_i``) and by the store
pipe in S2 (``st_fault_*``, one port). It is cleared in the cycle after the flush that kills it (``lq_kill_i`` and
``sq_kill_i``) and in the cycle after its entry is allocated (``lq_alloc_*`` and ``sq_alloc_*``). The queues
register all four, so the tracker takes them straight into the record logic. A write in that cycle is applied after
the allocation clear. The flush clears come after the writes, so a fault write in the flush cycle to a killed entry
is gone one cycle later. No report reads the record in that cycle, because the head report needs a valid queue
entry, and a killed entry is free from the cycle after the flush. No pass writes a killed entry after the flush
cycle.

The head report is registered. In cycle t the tracker looks at three candidates:

- the LQ head entry, when it is valid and faulted and its ROB index equals ``rob_head_i``,
- the oldest uncommitted SQ entry named by ``sq_head_uncommitted_*``, when its address is done, its record holds a
  fault and its ROB index equals ``rob_head_i``,
- the vector fault port, when its ROB index equals ``rob_head_i``.

At most one of them can match. In cycle t+1 ``head_fault_valid_o`` is asserted with ``head_fault_o`` holding
``rob_head_i``, the cause and the tval, and vstart 0 for scalar entries. The report repeats every cycle while the
condition holds. A flush in cycle t whose index equals ``rob_head_i`` drops the report of cycle t+1. The vector port
takes the state of the sequencer's faulted context, which the sequencer drops itself on a flush. It is not driven
until the sequencer exists.

Reset
~~~~~

Reset empties the queue (head 0, ``lq_alloc_idx_o`` 0 to 3, ``lq_free_o`` 72), clears every control bit and pick
register, the event window, the registered hit vectors and their valids, the allocation report and the kill
vector, and sets every fault cause to ``CAUSE_NONE``. No report is valid in the first cycle after reset.

Timing
~~~~~~

Every output of ``lcr_lq`` comes from its registers, directly or through logic, and no input reaches an output in
the same cycle. Each path that enters the queue ends in one of its registers, and each path that leaves it starts
in one, so the port delays of the block leave the queue's own logic 70% of the period, and no path crosses the
queue on its way between two other units. The outputs that were combinational from an input now come as follows:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Output
     - Source
   * - ``entry_rob_idx_o``, ``entry_size_o``, ``entry_zero_ext_o``, ``entry_sq_tail_o``
     - entry registers, in place of the read by ``rd_idx_i``
   * - ``rd_va_o``, ``rd_pa_o``, ``rd_pa_valid_o``, ``rd_split_high_o``
     - entry registers read by the pick register, in place of ``rd_replay_idx_i``
   * - ``lq_alloc_valid_o``, ``lq_alloc_entry_o``
     - registered, one cycle after the allocation
   * - ``kill_o``
     - registered, one cycle after the flush
   * - ``ordrep_valid_o``, ``ordrep_rob_idx_o``
     - select over registered hit vectors (load-load and LR one cycle later)

The flush, commit and dispatch inputs arrive late in the cycle, so the logic behind them is kept short:

- Ages are measured from the ROB index of the head entry, which is held in its own register. Each entry compares
  its ROB index with that index and with ``flush_rob_idx_i`` side by side, and an index below the head entry's
  counts as wrapped, so no subtract waits in front of the flush compare. ROB age compares elsewhere take the same
  form against the registered ``rob_head_i``.
  The youngest entry is killed whenever any entry is, so its compare alone selects the rollback. Its index (the
  tail minus one) is kept in a register.
- For every possible start of the killed run, the new tail, its next three positions and the free count after this
  cycle's commits are computed from registered state and ``commit_lq_cnt_i``. The one-hot start selects them. The
  dispatch step selects among tail+0 to tail+7, which are also precomputed.
- The head is decoded once, and the entries at head+1 to head+4 are the decode rotated, for commit and for the next
  head's ROB index.
- The payload of a dispatched load is written into any free entry its slot names, whether or not the group is
  accepted, so acceptance and the flush reach only the valid bits.
- The rank of each load slot and the number of loads in the group are one-hot and built without an adder. The k-th
  entry from the tail is allocated when more than k loads are accepted, so the valid bits do not wait for the
  ranks. When the queue runs empty, the head's ROB index is taken from the lowest load slot, and the group decides
  only the last select of that register.
- The replay search reads only registered state. The flush is applied to the pick register alone, and the L3 result
  reaches it through the correctable-error mux.

Arrays read by index (72 LQ and 48 SQ entries) are padded with zero entries to 128 and 64, so an index past the end
reads zero in simulation and in the netlist alike.

Not built
~~~~~~~~~

- The RTL does not yet drive the static fields of every entry, read the replay address fields by the pick
  register, register the allocation report or the kill vector, or take ``sq_alloc_idx_i``. It still reads by
  ``rd_idx_i`` and ``rd_replay_idx_i`` and takes ``sq_tail_at_slot_i``.

Ports of lcr_lq
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``disp_i[4]``, ``disp_fire_i``
     - in
     - dispatch group and its acceptance
   * - ``sq_alloc_idx_i[4]``
     - in
     - the SQ's registered allocation indices, from which each load slot takes its SQ tail
   * - ``lq_alloc_idx_o[4]``
     - out
     - registered, tail to tail+3
   * - ``lq_alloc_valid_o[4]``, ``lq_alloc_entry_o[4]``
     - out
     - k-th entry allocated in the cycle before, registered
   * - ``lq_free_o``
     - out
     - registered free count, 0 to 72
   * - ``issue_valid_i[2]``, ``issue_lq_idx_i[2]``
     - in
     - first issue accepted in L0
   * - ``entry_rob_idx_o``, ``entry_size_o``, ``entry_zero_ext_o``, ``entry_sq_tail_o`` [72]
     - out
     - static fields of every entry, from the entry registers, selected by each pipe in L0
   * - ``rd_va_o``, ``rd_pa_o``, ``rd_pa_valid_o``, ``rd_split_high_o`` [2]
     - out
     - address fields of the entry in each pipe's replay pick register (L0), since only replays use them
   * - ``pa_wr_valid_i``, ``pa_wr_lq_idx_i``, ``pa_wr_va_i``, ``pa_wr_pa_i``, ``pa_wr_ok_i`` [2]
     - in
     - address write at the end of L1, ok when translated
   * - ``ld_result_i[2]``, ``ld_result_src_i[2]``, ``ld_result_fwd_idx_i[2]``
     - in
     - L3 result, the data sources and the SQ store found by a completed load
   * - ``l2_valid_i[2]``, ``l2_lq_idx_i[2]``
     - in
     - load in L2 of each pipe, for the store-load check
   * - ``l3_load_i[2]``
     - in
     - load with a translated address in L3 of each pipe (``lcr_ord_load_t``), from the pipe's flops
   * - ``ord_st_search_i``, ``ord_vec_search_i``
     - in
     - store lines to check (``lcr_ord_search_t``), from S2 and, a cycle after the CSB accepts them, from vector
       store elements and windows
   * - ``vec_l2_valid_i[2]``, ``vec_l2_lq_idx_i[2]``
     - in
     - vector load access in V2 of each pipe and the LQ index of its operation
   * - ``vec_l3_read_i[2]``, ``vec_l3_line_i[2]``
     - in
     - that access read the cache in V3, and its line, from flops
   * - ``lr_check_valid_i``, ``lr_check_line_i``
     - in
     - an LR has read its line, from flops
   * - ``ordrep_valid_o``, ``ordrep_rob_idx_o``
     - out
     - oldest violator, from registered hit vectors
   * - ``wake_i``
     - in
     - wake events (``lcr_wake_t``)
   * - ``replay_pick_o[2]``
     - out
     - registered replay pick per pipe
   * - ``probe_mark_valid_i``, ``probe_mark_line_i``
     - in
     - line of a probe to mark
   * - ``evict_mark_valid_i``, ``evict_mark_line_i``
     - in
     - line of an eviction to mark, never with a probe mark
   * - ``rob_head_i``, ``commit_lq_cnt_i``
     - in
     - ROB head index, loads committed in this cycle (0 to 4)
   * - ``flush_valid_i``, ``flush_rob_idx_i``
     - in
     - flush of every operation at or younger than the index
   * - ``kill_o[72]``
     - out
     - entries killed in the cycle before, registered
   * - ``head_valid_o``, ``head_idx_o``, ``head_rob_idx_o``, ``head_done_o``, ``head_faulted_o``
     - out
     - head entry, from registered state
   * - ``entry_issued_o``, ``entry_done_o``, ``entry_poisoned_o``, ``entry_src_o``, ``entry_mark_o`` [72]
     - out
     - entry status for the ordering checks

Ports of lcr_fault
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``lq_alloc_valid_i[4]``, ``lq_alloc_idx_i[4]``
     - in
     - LQ entries allocated in the cycle before, registered by the LQ
   * - ``sq_alloc_valid_i[4]``, ``sq_alloc_idx_i[4]``
     - in
     - SQ entries allocated in the cycle before, registered by the SQ
   * - ``lq_kill_i[72]``, ``sq_kill_i[48]``
     - in
     - entries killed in the cycle before, registered by the queues, committed SQ entries never set
   * - ``flush_valid_i``, ``flush_rob_idx_i``
     - in
     - flush, to drop a report of the head itself
   * - ``ld_result_i[2]``, ``ld_tval_i[2]``
     - in
     - L3 results, written on ``LD_FAULT``
   * - ``st_fault_valid_i``, ``st_fault_sq_idx_i``, ``st_fault_cause_i``, ``st_fault_tval_i``
     - in
     - record of every store pass that ends in S2, its cause (``CAUSE_NONE`` if it has none) and its VA
   * - ``st_denied_valid_i``, ``st_denied_sq_idx_i``
     - in
     - denied uncached put, sets ``CAUSE_ST_ACCESS`` and keeps the recorded tval
   * - ``sq_head_cause_o``
     - out
     - recorded cause of the oldest uncommitted SQ entry, for the atomics unit
   * - ``amo_fault_valid_i``, ``amo_fault_rob_idx_i``, ``amo_fault_cause_i``
     - in
     - fault of the atomic at the head (cause 19), reported with tval zero
   * - ``rob_head_i``
     - in
     - ROB head index
   * - ``lq_head_valid_i``, ``lq_head_idx_i``, ``lq_head_rob_idx_i``, ``lq_head_done_i``, ``lq_head_faulted_i``
     - in
     - LQ head entry
   * - ``sq_head_uncommitted_valid_i``, ``_idx_i``, ``_rob_idx_i``, ``_addr_done_i``
     - in
     - oldest uncommitted SQ entry
   * - ``vec_fault_valid_i``, ``vec_fault_rob_idx_i``, ``vec_fault_cause_i``, ``vec_fault_tval_i``,
       ``vec_fault_vstart_i``
     - in
     - fault of a vector operation
   * - ``head_fault_valid_o``, ``head_fault_o``
     - out
     - registered head report
