Store queue and committed store buffer
======================================

Every memory op that is not a load holds a store queue (SQ) entry from dispatch until it leaves at the SQ head
after commit. Stores then move into the committed store buffer (CSB), which gathers them into 64-byte line entries
and drains them to the cache. Fences are completed by the SQ when they reach the ROB head, and the W,W part of a
fence travels through the SQ into the CSB as a barrier. Both load pipes search the SQ and the CSB in L2.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``lcr_sq``
     - 48 entries, allocation, address and data writes, store completion, commit, flush, fences, move to the CSB
   * - ``lcr_sq_fwd``
     - forwarding search of one load pipe, two instances
   * - ``lcr_csb``
     - 16 line entries, coalescing, barriers, drain order and the drain handshake
   * - ``lcr_csb_search``
     - CSB search of one load pipe, two instances

Store queue
-----------

The SQ is a ring of 48 entries with three pointers. The head is the oldest entry, the commit pointer is the oldest
uncommitted entry, and the tail is the next free entry. Entries from the head up to the commit pointer are
committed. Entries from the commit pointer up to the tail are live and in ROB order.

.. list-table:: SQ entry
   :header-rows: 1
   :widths: 22 18 60

   * - Field
     - Written
     - Contents
   * - ``valid``, ``committed``
     - dispatch, commit
     - reset flops
   * - ``op``, ``size``, ``rob``, ``amo``, ``aq``, ``rl``
     - dispatch
     - static fields, readable by S0
   * - fence class
     - dispatch
     - barrier (pred W and succ W, or TSO), drain wait (pred W and succ R without TSO, or FENCE.I), load block
       (succ R, or TSO)
   * - ``addr_valid``, ``line``, ``offset``, ``mask``, ``fault``, ``io``
     - S2
     - PA[55:6], PA[5:0], the 64-bit byte mask of the store within its line, fault flag, I/O region
   * - ``split_wait``, ``high_valid``, ``high_line``, ``high_mask``
     - S2, high half
     - a split store's low half is written and its high half not yet, the high half is written, its line and
       its bytes at offsets 0 to 7 of that line
   * - ``data_valid``, ``data``, ``poison``
     - store-data port
     - store-relative bytes (byte 0 at ``data[7:0]``)
   * - ``fence_done``
     - ROB head
     - the fence has been reported done

The byte mask is computed once at the address write, so the search only ANDs and compares. Static fields and
addresses have no reset because the valid bits guard them.

Dispatch
~~~~~~~~

Every valid slot whose op is not ``OP_LOAD`` or ``OP_VLOAD`` takes an entry, in slot order. The k-th SQ op of the
group gets ``sq_alloc_idx_o[k]``, which is a register holding tail + k modulo 48. ``sq_free_o`` is registered.

The SQ does not drive the index that the first SQ op at or after a slot would get. The LQ and the vector sequencer
work it out from ``sq_alloc_idx_o`` and the slot kinds of the dispatch group that they receive anyway, so that the
dispatch register does not reach them through the SQ. The allocations reach the fault tracker one cycle
later: in the cycle after an allocation, ``sq_alloc_valid_o[k]`` is set for the k-th entry allocated in the cycle
before and ``sq_alloc_entry_o[k]`` names it, both from registers.

A dispatch in a flush cycle is ignored. The top must not dispatch more SQ ops than ``sq_free_o``, and with the
ready rule of four free entries a load is never dispatched into a full SQ. We rely on that, because a recorded tail
equal to the head then always means that no store is older than the load.

The static fields of a dispatched op are written into the free entry its slot names whether or not the group is
taken, so acceptance and the flush reach only the state bits. A free entry's fields are not read.

The store-address pipe reads the ROB index, op and size of its store in S0. The SQ drives these fields of every
entry straight from the entry registers (``entry_rob_o``, ``entry_op_o``, ``entry_size_o``), and the pipe selects
the entry by the ``sq_idx`` in its issue register, so the 48 to 1 select sits in S0 beside the logic that uses it.

Address, data and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The address comes from S2 and the data from the store-data port, in either order or in the same cycle. The data
port is ready from the second cycle after reset on. A write in a flush cycle to an entry that the flush kills
changes nothing. Its fields are still written, which keeps the flush off the field enables, but its state bits
are not, and the entry is free from the next cycle.

A split store completes with its high half. Its low half write sets ``split_wait`` and reports nothing, unless it
faulted, in which case no high half follows. The high half write leaves ``line``, ``offset`` and ``mask`` alone,
records ``high_line`` and the bytes that the store's mask runs past the end of the low line, and ORs its fault into
``fault``.

Plain stores report on ``st_done`` exactly once, one cycle after the write that completes them:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Port
     - Reports
   * - 0
     - the cycle after the address write (S3), when the data was already present or arrived in the same cycle
   * - 1
     - the cycle after a data write to an entry whose address was written in an earlier cycle
   * - both
     - ``rob_idx`` of the store and ``fault`` as recorded from S2
   * - neither
     - fences, LR, SC, AMO and vector stores, and I/O stores, which report on port 1 when their put is answered

A done in the cycle of a flush that kills the store is still sent. The ROB ignores it.

Forwarding search
~~~~~~~~~~~~~~~~~

Each load pipe sends ``lcr_fwd_req_t`` in L2, and each vector lane in V2. The SQ searches in that cycle and
registers the response at the end of it, so ``lcr_fwd_rsp_t`` reaches the reader in L3 (V3), in the same cycle as
the forwarded bytes on ``fwd_data_o``. The stores older than the load are the entries from the head up to, but not
including, the load's recorded SQ tail. A candidate entry
is valid, has its address, has no fault and writes memory (store, SC or AMO), and either its line equals the
load's line and its mask shares a byte with the load, or its high half is written, ``high_line`` equals the load's
line and ``high_mask`` shares a byte with it. A store covers the load when the half that matched holds every load
byte. Because the store bytes are kept store-relative, the same shift of the load offset minus PA[2:0] aligns the
data of either half. A store whose address is unknown is passed, and the ordering check of the
store finds the load later.

The youngest candidate decides:

* It is a plain store with data present that covers every load byte: ``mask`` holds every load byte and
  ``poison`` is the store's poison. The store bytes, shifted by the load's offset into the store, follow in the
  next cycle (the load's L3) on ``fwd_data_o``, and the ``data`` field of the response stays zero.
* Anything else (partial cover, data missing, SC or AMO): ``replay`` = 1 and ``wait_idx`` names that entry. The
  load waits for a data write to it or for it to leave the SQ, both of which raise a wake event.
* No candidate: mask 0 and replay 0.

``wait_idx`` names the youngest candidate whenever there is one, also when it forwards. The LQ keeps it, because
the store-load ordering check must know whether a forwarding store is older than a store whose address arrives
later.

Data written in the search cycle is not seen. The wake of that write is registered, so it reaches the replay
controller in the same cycle as the load's L3 result.

The L2 path is the longest one in the unit. Per entry, the line compare (50 bits) and the mask AND run in
parallel from flops and the request register. The load's byte mask within its line is the request's
``line_mask``, which the pipe builds in L1 and registers, so no shifter stands in front of the AND. The window test uses two thermometer masks (index at or above the
head, index below the tail). The head mask is a register of the SQ, stepped when the head leaves, so the head
pointer does not fan out into 48 compares on the search path. The youngest candidate is found in two halves, because below the tail the entries are
younger than those above it when the window wraps, and each half is a log-depth prefix OR of 48 bits. A one-hot
AND-OR then picks poison, index and the byte shift, which each entry finds beside the search as the load's
PA[2:0] minus its own. The per-entry offset is only PA[2:0], because a covering store starts at most seven bytes
below the load. The pick of an entry that can forward (plain store, data present, every load byte covered) and its
shift are registered, and in the next cycle a 48-input AND-OR reads the entry's data and a shift of at most seven
bytes aligns it, beside the cache's RAM read and ECC in the pipe's L3. The entry still holds the same bytes then,
because store data is written once before the store can forward, and a new store in an entry that has left
sends its data two or more cycles after its dispatch. An assertion compares the L3 bytes with those of the search cycle. The request must
come straight from the reader's L1/L2 register. The compare, the window, the prefix OR and the one-hot picks then
run from the request port into the SQ's response register, which holds mask, poison, replay, ``wait_idx`` and the
vector window's overlap flag beside the data pick and shift. In the block's port budget that leaves the search 70%
of the period, where it had 40% while the response left the SQ combinationally.

The readers take the response in L3 as follows:

- Load pipes. L3 takes mask, poison, replay and ``wait_idx`` from the SQ's register in place of its own L2/L3
  copy of them. The byte merge, the SQ replay (``RP_STORE`` with ``wait_idx`` as the wake tag), the poison fault
  and ``ld_result_fwd_idx`` were already worked out in L3 from a register, so a hit still writes back at the end
  of L3 and the load-to-use stays at four cycles (issue in t, search in t+2, writeback in t+3).
- Cache deny. A load that the SQ and CSB answers cover completely must not allocate or join a miss. The pipe
  compares the two registered masks with the load's bytes in L3 and raises ``dc_deny_o`` in that cycle, which is
  the cycle in which the cache reads it. This compare runs from the queues' flops through the pipe into the
  cache, so that one signal still crosses the pipe.
- Forwarding. The search still sees the SQ as it is in the L2 cycle, and the bytes still come from the picked
  entry in L3, so a load forwards from exactly the stores it did before.
- Partial overlap. The replay is decided in L3 from the registered response. Data written in the search cycle is
  not seen, and its wake, which is registered, reaches the replay controller in the load's L3 cycle as before, so
  the replay window still catches it.
- Vector lanes. A lane takes the overlap in V3 from both registered answers (``fwd_grp_overlap_o`` for a window,
  replay or mask for an element). Its flag for the LQ's load-load check leaves the overlap out, so that flag
  still comes from the lane's flops.

A flush meets the search as follows. A load killed in L1 or earlier makes no search. A load killed in L2 still
sends its request, and the SQ registers a response that no L3 stage reads, because the pipe has dropped the load.
A load killed in L3 uses neither the response nor the bytes. A store killed in the search cycle can still be found,
but only by loads younger than it, which the same flush kills. The response register is reset and never cleared
by the flush, which keeps the flush off the search path.

The CSB search beside the SQ registers its answer in the same way (see Search below), and the pipe's L2/L3
register no longer holds a copy of either answer. The SQ and CSB bytes both come from registers in L3 and merge as
before.

Commit, move and leave
~~~~~~~~~~~~~~~~~~~~~~

``commit_sq_cnt_i`` (0 to 2) marks that many entries committed from the commit pointer on. A committed entry never
changes again except by leaving.

One committed entry a cycle leaves at the head:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Head entry
     - Leaves
   * - store, cacheable
     - into the CSB when ``csb_wr_ready_i`` (line, mask, data on byte lanes, poison)
   * - split store
     - in two moves, the low half, then the high half (``high_line``, ``high_mask``) with ``csb_wr_after_o``
   * - store, I/O region
     - at once, because its put was made before it committed
   * - barrier fence
     - into the CSB as a barrier
   * - other fence, LR, SC, AMO, vector store
     - at once

A split store stays in the SQ until its high half has moved, and the leave wake follows that move. When the low half
takes the last free CSB entry, the high half waits at the head for an entry of its own. This cannot deadlock, because
every CSB entry is older than the high half, and none of them waits for anything in the SQ, so the oldest one is
always eligible and is freed once its line is in M. While it waits the store is still the head entry, so the SQ search
forwards from either half, a load with a partial overlap replays on it, and ``has_committed`` keeps fences, atomics
and vector stores behind it. No wake is sent at the low half's move. A load that waits on the entry is woken once, by
the leave wake, and a load that searched the SQ in the cycle of the move saw the entry there, so the wake of the next
cycle falls in the replay controller's window for its result.

The CSB write port carries 32 bytes (``csb_wr_word_o``), and byte k of it belongs to every line byte i with
i mod 32 = k, so the CSB places bytes by the mask alone. The move rotates the store bytes onto their lanes within
an 8-byte word and repeats the word four times. The high half of a split store starts at a line boundary, which is
a multiple of 8, so both halves use the same rotated word.

The move is driven from registered copies of the head entry (ready, line, mask, high line and mask, data, poison,
the byte offset and the kind bits: store, I/O, barrier and split), not from a read of the 48 entries. Each cycle the copies are loaded from the entry after the
head when the head leaves, or kept, and a write to the entry they follow in the same cycle is taken into them as
well. The CSB's line compare and its entry choice therefore start at flops. The copies change no timing at the
ports, and assertions check them against the entry whenever the head is ready.

Uncached stores
~~~~~~~~~~~~~~~

An I/O store is performed before it commits. The offer on ``io_st_valid_o`` is registered. It is set in the cycle
after one in which the store is the oldest uncommitted entry, its ROB index equals ``rob_head_i``, its address and
data are present without a fault, no committed entry is left, the CSB is empty, the store is not killed and its
answer has not come. The uncached unit raises the non-speculative request, sends the put with the store's poison
as ``corrupt``, and holds the answer on ``io_st_ready_i`` and ``io_st_denied_i`` until ``io_st_ack_o``. The SQ
takes the answer into a register in the cycle it arrives, whatever else happens in that cycle, and raises
``io_st_ack_o`` from that register in the next cycle. It reports the answer on ``st_done`` port 1 with ``fault``
set when denied, in the first cycle from then on without a report of the data side on that port, and passes a
denial to the fault tracker in the same cycle from the same register (``io_denied_valid_o``). The tracker turns the
VA recorded in S2 into an access fault. The offer drops in the cycle after the answer arrives or a flush kills the
store, and the store is not offered again until it commits or dies. A flush that kills only younger entries
leaves the answered flag of the store set. Each of these steps adds one cycle to an I/O
store at the ROB head, and none of them is on a path of another kind of store. Each leaving entry raises
``wake_sq_leave`` one cycle later. The SQ entry is cleared at the same edge at which the CSB takes its bytes, so no
search can miss them.

Fences
~~~~~~

A fence completes when it is the oldest uncommitted entry, its ROB index equals ``rob_head_i`` and its ordering
holds:

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Fence
     - Done at the ROB head
     - Also
   * - pred W, succ R (not TSO), FENCE.I
     - when no committed entry is left in the SQ and the CSB is empty
     - barrier if also pred W, succ W
   * - pred W, succ W, or FENCE.TSO
     - at once
     - barrier through the move
   * - any other
     - at once
     -

Completion is registered, so ``op_done_valid_o`` (kind ``DONE_FENCE``) comes one cycle after the condition holds.
Note that a committed fence ahead in the SQ also counts as a committed entry.

An atomic is marked done by ``atomic_done_i``, which the atomics unit drives from its state register together with
the ROB index of the atomic (``atomic_done_rob_i``). The SQ marks its oldest uncommitted entry done when that entry
is an atomic with the same ROB index. The check sits where the entry is written, so that the atomics unit drives
the done from its register and no path runs from the SQ's outputs through that unit back into the SQ.

While a fence with succ R (or TSO) is live and not done, ``fence_block_valid_o`` and ``fence_block_rob_o`` name
the oldest such fence, and the pipes replay younger loads with ``RP_FENCE``. The outputs are registered from the
entry state, so they appear two cycles after the fence's dispatch (a younger load cannot reach L1 sooner) and
drop two cycles after completion. ``wake_fence_done_o`` is delayed to the same cycle as the drop, so a woken load
never meets the old block again.

``stores_drained_o`` is registered. It is set in the cycle after one in which the SQ holds no committed entry, the
CSB is empty and nothing commits. Every reader (SFENCE.VMA in the DTLB, uncached loads and atomics)
is an operation at the ROB head, and the LSU sees the commit of the last older SQ entry at least one cycle before it
sees that operation at the head, because both inputs are registered at the top. The flag is therefore already low
in the first cycle in which a reader can look at it, and it goes high one cycle later than before once the CSB has
drained.

Flush
~~~~~

An entry is killed by a flush when it is live, not committed, not committed in this cycle, and its ROB index is at
or younger than the flush index. Committed entries are never compared, because their ROB indices may already be
reused after a wrap. The killed entries are the young end of the live run, so the new tail is the first killed
entry (found as the one whose predecessor is not killed), or the commit pointer when all 48 entries are killed.
The free count is rebuilt from the new tail and the head. ``sq_kill_o`` gives the killed entries to the fault
tracker from a register, in the cycle after the flush.

Committed store buffer
----------------------

The CSB holds 16 entries of one 64-byte line each, with a byte mask and one poison bit. Entry state is in flops:

.. list-table:: CSB entry
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``valid``
     - holds bytes not yet written to the cache
   * - ``started``
     - has been offered to the cache, so it is closed to coalescing
   * - ``inflight``
     - accepted by the cache, waiting for the response
   * - ``parked``
     - answered ``DRAIN_NEED_M``, waits for ``retry_i``
   * - ``fenced``
     - a barrier arrived after this entry
   * - ``line_tail``
     - youngest entry of its line
   * - ``wait[16]``
     - entries that must be freed before this one may drain
   * - ``older[16]``
     - age matrix row, set at allocation

Writes
~~~~~~

The write port takes one write a cycle of up to 32 bytes within one line, placed by a 64-bit byte mask. Byte k of
``wr_word_i`` lands on every line byte i with i mod 32 = k that the mask selects. Scalar stores come from the SQ
move. Vector stores use the same port. A vector store starts only when no committed entry is left in the SQ and
nothing commits after it until its ``op_done``, so the two writers never meet. An element store writes one element
field, and a group store window writes up to 32 bytes of one aligned half of a line. Vector writes are clean, take
no barrier and never set ``wr_after_i``, and each is checked against younger loads by the vector sequencer in the
cycle after it is accepted.

A vector write may find older entries of any line in the CSB, from scalar stores, barriers and earlier vector
stores. It is handled exactly as a scalar store of the same bytes, by the rules below, so the CSB needs no state of
its own for vector stores.

A store coalesces into the entry of its line that is valid, ``line_tail``, not fenced and not started. Otherwise
it takes the lowest free entry, which becomes the ``line_tail`` of the line and records in ``wait`` every valid
entry of the same line and every fenced entry.

Each entry keeps a poison bit per byte. A store sets the bits of its bytes to its own poison, so a clean store over a
poisoned byte cleans it. The search returns poison only when a byte the load takes is poisoned, and the load then
faults with hardware error. The drain request carries one bit per 8-byte word, the OR of the word's byte bits,
because the cache keeps its check bits per word and writes such a word with an uncorrectable pattern. A clean byte
beside a poisoned one therefore reads clean from the CSB and faults once the line is in the cache. We chose bytes in
the CSB and words toward the cache because the cache cannot hold finer poison, and 1,024 flops keep a clean load
clean while the store waits.

The high half of a split store (``wr_after_i``) never coalesces. It takes a new entry that also waits for the entry
written last, which holds the low half, so the low line is written to the cache first.

A barrier takes no entry. It sets ``fenced`` on every valid entry, so later stores neither coalesce into them nor
drain before they are freed. A barrier into an empty CSB has no effect.

``wr_ready_o`` is low while all 16 entries are valid, for every write, a store that could coalesce and a barrier
included. It is the inverted AND of the valid flops, so no write input reaches it in the same cycle. A writer holds
its write with the same payload until it is accepted, which can take any number of cycles. The CSB always frees an
entry eventually, because no entry waits for anything outside the CSB and the cache.

Drain
~~~~~

An entry is eligible when it is valid, not offered, not in flight, not parked, and every entry in its ``wait`` set
has been freed. The oldest eligible entry is loaded into the offer register whenever the register is empty or the
cache accepts. The register holds ``drain_valid_o`` and the entry index, and ``drain_o`` is read from the entry,
so the payload stays stable until ``drain_ready_i``. An entry is marked started when it is picked.

The entry written last is kept back from the pick while a store is written in the same cycle, from the SQ move or
the vector sequencer. A run of stores to
one line therefore coalesces, and the entry drains in the first cycle without a store write. A full CSB writes
nothing, so this never holds the drain up. While a write is refused the entry written last can be picked, and the
refused write then opens a new entry of its line that waits for it. The two halves of a line written by a group
store behind a full CSB can therefore take two entries.

Several entries may be in flight. ``lcr_drain_rsp_t`` with ``DRAIN_DONE`` frees the entry at the next edge and
clears its bit in every ``wait`` set. ``DRAIN_NEED_M`` parks the entry until ``retry_i``, and younger entries of
other lines that do not wait for it drain meanwhile. A retry in the same cycle as the ``DRAIN_NEED_M`` wins.

The resulting order is:

* same line: age order, one entry at a time
* different lines, no barrier between them: free, oldest eligible first
* across a barrier: every entry older than the barrier is freed before a younger one is offered

Search
~~~~~~

For each of the 16 bytes of the load's word and the next word in the line, the search picks the youngest entry of
the line whose mask holds that byte, using the age matrix. The bytes are then aligned to the load
(``lcr_fwd_rsp_t`` byte i is memory byte PA + i) and masked to the load size. ``poison`` is set when a returned
byte came from an entry with its poison bit set. ``replay`` and ``wait_idx`` are always 0. The pipe merges SQ
bytes over CSB bytes over cache bytes.

The search runs in the load's L2 from the request register of the pipe or the vector lane, and the CSB registers
its result at the end of that cycle: the aligned bytes, their mask and poison, and for a window half of a vector
load the overlap bit of ``fwd_grp_overlap_o``. The pipe or lane reads the result in its L3 (V3) from these flops,
so no path runs through the CSB from its request to its response. A search whose request is not valid leaves a
zero result.

An entry is freed only at the edge after ``DRAIN_DONE``, which the cache sends in the cycle of its last array
write. A load that searched the CSB in an earlier cycle got the entry's bytes from the CSB, and a load that
searches later reads the cache after the write. The result register is loaded at the end of L2, so the
window cannot open.

Requests that meet
~~~~~~~~~~~~~~~~~~

* Flush with an address or data write to a killed entry: the write is dropped.
* Flush with commit: entries committed in this cycle survive.
* Flush with dispatch: the dispatch is ignored.
* Address and data write to one entry in one cycle: done on port 0 the next cycle.
* SQ move and CSB search in one cycle: the search sees the store in the SQ, and from the next cycle in the CSB.
* Coalescing write and pick of the same entry in one cycle: the write lands first, and the offer from the next
  cycle carries it.
* Vector write and a full CSB: refused. The sequencer holds the write until ``DRAIN_DONE`` frees an entry, and the
  write can be accepted in the first cycle after the edge that frees it.
* Vector write over bytes of an older entry of its line: it coalesces into that entry when the entry is the line's
  tail, not fenced and not started, and its bytes replace the older ones. Otherwise it takes a new entry that waits
  for every valid entry of the line, so the older bytes reach the cache first. The search returns the newer bytes
  from the cycle after the write.
* Vector write and a load search in one cycle: the search does not see the write. The load is in L3 when the
  sequencer's ordering search runs in the next cycle, which reports it if that pass completes, and a pass that does
  not complete reads again.
* DONE of one entry and allocation in the same cycle: the new entry does not wait for the entry being freed.

Reset
~~~~~

Valid, committed, address, data and done bits, the pointers, the allocation registers and every CSB state flop
reset to zero, with the free count at 48. So do the forwarding response registers, the allocation report, the kill
vector, the drained flag and the uncached offer and answer registers. ``std_issue_ready_o`` is low in reset and
rises one cycle after reset ends, and ``stores_drained_o`` rises in the same cycle. Nothing is offered to the cache
and no done is reported until ops arrive.

Not built
~~~~~~~~~

* LR, SC and AMO take an entry, can be searched as stores without forwardable data once S2 writes their address,
  and leave at commit. They do nothing else here. Their aq and rl ordering belongs to the atomics unit.
* Vector stores take an entry without an address and leave at commit. Their bytes reach the CSB from the vector
  sequencer, as described under Writes. The rule that a vector store starts only with no committed store in the SQ
  is kept by the sequencer's start condition, not here.
* The RTL does not yet register the allocation report, the kill vector, the drained flag or the uncached offer and
  answer, and it still reads the static fields for S0 by ``info_idx_i``, drives ``sq_tail_at_slot_o`` and leaves
  the ROB index check of an atomic's done to the atomics unit.

Ports of lcr_sq
---------------

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Description
   * - ``flush_valid_i``, ``flush_rob_idx_i``, ``rob_head_i``
     - in
     - flush and ROB head
   * - ``sq_kill_o[48]``
     - out
     - entries killed in the cycle before, registered
   * - ``disp_i[4]``, ``disp_fire_i``
     - in
     - dispatch group and its acceptance
   * - ``sq_alloc_idx_o[4]``
     - out
     - index of the k-th allocation of this cycle, registered
   * - ``sq_alloc_valid_o[4]``, ``sq_alloc_entry_o[4]``
     - out
     - k-th entry allocated in the cycle before, registered
   * - ``sq_free_o``
     - out
     - free entries, registered
   * - ``entry_rob_o``, ``entry_op_o``, ``entry_size_o`` [48]
     - out
     - static fields of every entry, from the entry registers, selected by the store-address pipe in S0
   * - ``addr_wr_valid_i``, ``addr_wr_idx_i``, ``addr_wr_pa_i``, ``addr_wr_size_i``, ``addr_wr_fault_i``,
       ``addr_wr_io_i``, ``addr_wr_split_i``, ``addr_wr_high_i``
     - in
     - S2 address write
   * - ``std_issue_valid_i``, ``std_issue_i``
     - in
     - store data (``lcr_std_issue_t``)
   * - ``std_issue_ready_o``
     - out
     - registered, high out of reset
   * - ``st_done_valid_o[2]``, ``st_done_o[2]``
     - out
     - store completion, registered
   * - ``commit_sq_cnt_i``
     - in
     - SQ ops committed this cycle, 0 to 2
   * - ``sq_head_uncommitted_valid_o``, ``sq_head_uncommitted_idx_o``, ``sq_head_uncommitted_rob_idx_o``,
       ``sq_head_uncommitted_addr_done_o``
     - out
     - oldest uncommitted entry for the fault tracker
   * - ``fwd_req_i[2]``
     - in
     - L2 search requests
   * - ``fwd_rsp_o[2]``
     - out
     - results of the search of the cycle before, registered (L3), data zero
   * - ``fwd_data_o[2]``
     - out
     - forwarded bytes of the search of the cycle before, load-relative (L3)
   * - ``fwd_grp_mask_i[2]``
     - in
     - bytes of a vector window, searched with the request (V2)
   * - ``fwd_grp_overlap_o[2]``
     - out
     - the window overlapped an older store, registered (V3)
   * - ``atomic_valid_o`` and the ``atomic_*`` fields
     - out
     - oldest uncommitted entry when it is an atomic not yet done (from registers)
   * - ``atomic_done_i``, ``atomic_done_rob_i``
     - in
     - the atomics unit has finished the atomic with that ROB index
   * - ``op_done_valid_o``, ``op_done_o``
     - out
     - fence done, registered
   * - ``fence_block_valid_o``, ``fence_block_rob_o``
     - out
     - oldest fence holding younger loads, registered
   * - ``stores_drained_o``
     - out
     - no committed entry, CSB empty and no commit in the cycle before, registered
   * - ``sq_committed_o``
     - out
     - the head entry is committed, from a flop (the vector store's start)
   * - ``wake_sq_data_valid_o``, ``wake_sq_data_idx_o``
     - out
     - data written, registered
   * - ``wake_sq_leave_valid_o``, ``wake_sq_leave_idx_o``
     - out
     - entry left the SQ, registered
   * - ``wake_fence_done_o``
     - out
     - fence block dropped, registered
   * - ``csb_empty_i``
     - in
     - from the CSB
   * - ``csb_wr_valid_o``, ``csb_wr_barrier_o``, ``csb_wr_line_o``, ``csb_wr_mask_o``, ``csb_wr_word_o``,
       ``csb_wr_poison_o``, ``csb_wr_after_o``
     - out
     - move into the CSB. ``csb_wr_word_o`` is 32 bytes, the rotated word four times.
   * - ``csb_wr_ready_i``
     - in
     - CSB accepts
   * - ``io_st_valid_o``, ``io_st_pa_o``, ``io_st_size_o``, ``io_st_data_o``, ``io_st_poison_o``,
       ``io_st_rob_idx_o``
     - out
     - uncached store at the ROB head, data store-relative
   * - ``io_st_ready_i``, ``io_st_denied_i``
     - in
     - its put is answered, and whether it was denied, held until ``io_st_ack_o``
   * - ``io_st_ack_o``
     - out
     - answer taken in the cycle before, registered
   * - ``io_denied_valid_o``, ``io_denied_idx_o``
     - out
     - denied put, to the fault tracker, registered

Ports of lcr_csb
----------------

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Description
   * - ``wr_valid_i``, ``wr_barrier_i``, ``wr_line_i``, ``wr_mask_i``, ``wr_word_i``, ``wr_poison_i``,
       ``wr_after_i``
     - in
     - write from the SQ move or the vector sequencer. ``wr_word_i`` is 32 bytes, byte k for every line byte
       k mod 32.
   * - ``wr_ready_o``
     - out
     - low while the CSB is full, for barriers as well. From the valid flops alone.
   * - ``fwd_req_i[2]``
     - in
     - L2 search requests
   * - ``fwd_rsp_o[2]``
     - out
     - load-relative bytes found by the search of the cycle before (L3), registered
   * - ``fwd_grp_mask_i[2]``
     - in
     - active bytes of a vector window half in its line, with the L2 request
   * - ``fwd_grp_overlap_o[2]``
     - out
     - a valid entry of the line holds one of those bytes, for the search of the cycle before (V3), registered
   * - ``drain_valid_o``, ``drain_o``
     - out
     - drain offer (``lcr_drain_req_t``), registered index
   * - ``drain_ready_i``
     - in
     - cache accepts the offer
   * - ``drain_rsp_i``
     - in
     - ``lcr_drain_rsp_t``
   * - ``retry_i``
     - in
     - clears every parked entry
   * - ``csb_empty_o``
     - out
     - no valid entry (combinational from flops)
