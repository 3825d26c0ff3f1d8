Vector memory sequencer
=======================

``lcr_vseq`` runs RVV 1.0 loads and stores for VLEN 256. It keeps the descriptors of the vector operations in
flight and feeds their accesses into free slots of the two load pipes. Group loads (unit-stride, whole-register and mask loads
with an aligned base, see ``interface.rst``) stream 32-byte windows through a group engine with two operation contexts.
Group stores of the same forms write 32-byte windows into the CSB through a group store engine. Every other operation
runs through the element sequencer, which issues up to two element accesses a cycle, one into each lane. Loaded bytes are assembled into whole registers
before they are written to the VRF, so every destination register is written once. The operation-level rules (active elements, fault causes, the fill from ``vd_old``, when an
operation may run) are in ``interface.rst``. This note covers how we meet them.

The unit is split into these modules:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Job
   * - ``lcr_vseq``
     - the unit's ports, the VRF read and write ports shared by the engines, the CSB write port and the store
       ordering search
   * - ``lcr_vseq_ctrl``
     - operation slots, start conditions, the non-speculative request, ``op_done`` and the fault record
   * - ``lcr_vseq_access``
     - load pipe slots of the engines, the two lanes, their outcome register and the load ordering taps
   * - ``lcr_vseq_gen``
     - element sequencer: states, access queue, outcomes, rewind, row write order and CSB write register
   * - ``lcr_vseq_gen_elem``
     - the element sequencer's next two positions and the addresses of their accesses
   * - ``lcr_vseq_gen_vrf``
     - the element sequencer's VRF reads, its mask, index and row buffers and its row write data
   * - ``lcr_vseq_grp``
     - group engine: issue and next contexts, windows, rewind, carry register and row writes
   * - ``lcr_vseq_grp_old``
     - the group engine's register reader, its old-row queue and the merge of old bytes into a row
   * - ``lcr_vseq_gst``
     - group store engine: row reads, window ring, window issue, rewind, CSB write register and fallback
   * - ``lcr_vseq_lane``
     - one per load pipe. Carries an access through V1 to V3 beside the pipe's own L1 to L3 and returns its
       outcome.
   * - ``lcr_vseq_pkg``
     - access and outcome structs shared by the others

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

Slots start in program order, and ``started`` bits form a prefix from the oldest slot. The first slot without the
bit is the candidate. We keep it in a one-hot register that follows the head and the ``started`` bits, so the start
checks read the candidate's fields without first counting the started slots. An element operation starts only as
the oldest slot, with the group engine and the group store engine idle. The group
engine is idle only with no context, no window in flight, no row write due and no VRF read of its own held,
unanswered or queued (old rows and mask), because the top hands every VRF answer to the element sequencer while
that sequencer has reads out. A group load
starts as the candidate when every older slot runs in the group engine and the engine's next context is free, so
several group loads can be in flight behind each other. A load starts when all of the following hold:

- its ``vop_issue`` has arrived;
- every LQ entry from the LQ head up to its own is done or is a vector load (older vector loads have finished,
  since they ran first);
- every SQ entry from the oldest uncommitted one up to its SQ tail either has its address or carries none (fences,
  vector stores);
- no SQ entry in that range is an LR;
- no older fence holds younger loads, which the SQ's fence block tells.

The LQ and SQ ranges are taken from the candidate's own LQ index and SQ tail. We keep our own bit per SQ entry for
"needs an address" (store, LR, SC, AMO) and for "is an LR", set at dispatch, and for "address written", set by the
store-address pipe's S2 write. The low half of a line-crossing store that does not fault does not count, so such a
store is known only once its high half is written. An LR reads only at the ROB head, so the vector load waits until it has committed
rather than read a line that the LR then sees changed. Both are flops, so the start check is a range mask and an AND
over 48 and 72 bits.

A store starts when it is the ROB head, no committed entry is left in the SQ and no SQ entry commits in that cycle.
Entries in the CSB do not hold it back, whatever their lines. It then raises the non-speculative request and runs
from the grant. The ROB grants once, so the grant is kept in a flop until the store starts. A grant that comes in the
cycle of a flush of the store is dropped at the top and never reaches the sequencer. A group store (see Group
stores) raises the request in the same way and starts from the grant in the group store engine, with the element
sequencer and the group engine idle. It reads nothing and issues nothing before the grant. A group store that falls
back sets the grant flop again as it hands over, so its element run starts without a second request. No store
raises the request twice.

Two inputs give the SQ condition. ``sq_committed_i`` is set while the SQ head entry is committed and comes from the
SQ's flops. ``commit_sq_cnt_i`` is the top's registered count of SQ commits. The count is needed because the
registered ROB head names the vector store in the same cycle in which the count of the last older store arrives,
one cycle before the SQ marks that store. A W,W barrier waiting in the SQ is a committed entry, so it enters the CSB
before the vector store's first write. Both inputs only feed the request flop. Once the store is the ROB head with
no committed entry, nothing older is left to commit and nothing younger commits before its ``op_done``, so the SQ
offers no move until then and the sequencer has the CSB write port to itself.

Older entries in the CSB are left to the CSB. A vector write is handled there as a scalar store of its bytes: it
coalesces into the open entry of its line or takes a new entry that waits for the older entries of the line and for
every fenced one, so the later bytes of an address reach the cache last. This is what DR-02 asks for, and the SQ
condition above keeps every older store ahead of the vector store in the CSB.

Younger loads
-------------

Loads younger than a vector operation are not held. They issue, forward from older scalar stores and write back
while the operation runs, and the LQ's ordering checks find the few that read too early. Each engine therefore
feeds one of the two checks.

A vector load starts only after every older load has written back and every older store address is known, so it
can never be the younger load of a violation, nor read a byte that an older store writes later. It can only be
the older load of a load-load violation: a younger load reads line X, a probe takes X, and the vector load then
reads X with the new data. Its LQ entry is never done and has no PA, so the checks treat it as an older load that
has not completed. Every vector load access that reads the cache therefore acts as a completing older load of its
own line. We keep the LQ index of each access's operation in two flops per lane, taken at V0 from the head slot
(element accesses) or from the window's slot (group loads). In V2 the index goes to ``lcr_ord`` beside the pipe's
L2 index, where it selects the younger entries, and in V3 the access's line and its read flag follow. A window that
crosses a line checks each half on its own pipe. A read that is then dropped (the other half of its window fails,
an older access rewinds, the access waits on an older store or faults on an uncorrectable word) still counts, which can only report a load
that did not need it. An access whose epoch is stale does not count. A window of a killed group load can still
count up to its V3, two cycles after the flush, but every entry it could name was killed by the same flush, and a
load allocated since then has no PA yet.

A vector store runs at the ROB head, so every live load is younger than it, and loads that ran before it may hold
bytes that it overwrites. Each access of the store (an element field, or a window of a group store with its active
bytes) searches the LQ in the cycle after the CSB accepts it, with the store's ROB index and SQ index and the
access's line and byte mask, on the second ordering search port of the LQ (the first serves S2 of the
store-address pipe). The top of the unit loads a search register with the line and mask of every write that the CSB
accepts and drives the search from it. The search therefore starts from flops, and the CSB's ready never reaches
the LQ in the cycle it is given. The CSB takes one write a cycle, on a port that the SQ move shares, so one search
register and one search port serve every store access.

The search follows the scalar rule, one cycle after the bytes arrive:

- A load in L2 in the accept cycle has not seen the bytes. It is in L3 in the search cycle and counts if that pass
  completes.
- A load in L1 in the accept cycle finds the bytes in the CSB, but it is in L2 in the search cycle and counts all
  the same. It is refetched without need. This costs at most the overlapping loads of one cycle per write.
- A load in L0 or earlier in the accept cycle is not a violator.

The LQ reports the oldest violator in the cycle after the search. The completion register is not sent in the
cycle after a search, so ``op_done`` always comes after that report. An engine ends in the cycle after its last
write is accepted, and ``op_done`` follows three cycles after that accept at the earliest.

The other cases around a running vector operation need nothing new:

- A fault-only-first load that trims ``vl`` reads nothing from its stop element on, so those elements check
  nothing. Younger loads keep their results.
- A vector load that traps sends its fault after its ``op_done``, and the trap flushes every younger load, whatever
  it read.
- A flush kills a slot in any state, as described under Flush and reset. A vector store is never flushed once
  granted, and before the grant it has written and searched nothing.
- A younger load that forwards from an older scalar store while a vector load runs takes the store's bytes as
  usual. The vector load waits on such a store only when the store is also older than the vector load.
- LR, SC, AMOs and I/O loads run at the ROB head, so one that is younger than a vector operation runs after its
  ``op_done``. An older LR or I/O load keeps a vector load from starting (older LR, older load not written back),
  and an older SC or AMO counts as an older store. An ``aq`` atomic or a fence with successor R holds younger vector
  and scalar loads alike through the SQ's fence block.
- Vector accesses to I/O regions fault, so a vector operation never reads or writes a device.

Group engine
------------

The engine holds two contexts. The issue context works out one window a cycle and writes it into the window
register (stage VR), from which the window enters L0 in the next cycle (V0, see Requests into L0). The next context
holds the decoded following group load, which moves into the issue context in the cycle its predecessor writes its
last window. The next operation's first window is therefore written while the last window of the current one
enters L0, and follows it in the next cycle. While the issue context is empty, the window logic reads the next
context instead, so the first window of a load that starts into an idle engine is written in the cycle in which
the load moves.

Each context holds the operation's active byte range, ``lo`` = ``vstart x dbytes`` and ``hi`` =
``evl x dbytes``, and its mask register when ``vm`` = 0. Destination byte d of row r (d = 32r + b) is active when
``lo <= d < hi`` and the mask bit of element ``d / dbytes`` is set. Rows past the group and row -1 have no active
byte. We call this the row's active mask, 32 bits.

A window is four 8-byte words from a word-aligned address A. The first window starts at the base rounded down to 8
bytes, and each later one 32 bytes further. Only words up to the one that holds the last byte are read, so the last
window of a base that is not a multiple of 8 reads one word. A window that stays in its line goes down pipe 0, or
pipe 1 when a replay holds pipe 0, and reads its words from the four banks of one sub-bank in one pass. A window
that crosses a line is split: pipe 0 takes the words in the first line and pipe 1 those in the second, in the same
cycle, so the window needs both pipes free. Each half is translated, checked against PMP and PMA word by word, and
searched in the SQ and the CSB with the mask of its active bytes, which the window carries as ``act``. Any overlap
makes the window retry. A half whose words hold no active byte is not issued, so a split window with one such half
takes one pipe, as a window within one line does. The active masks of rows w and w - 1 are kept in flops beside the
issue context and stepped with each window written. The halves, the pipes that they need and the line address of
the high half are worked out from these flops and the context in VR and written with the window. A rewind costs one
cycle to work the masks out again. A mask answer for the issue context loads the two masks from the answer itself,
so it costs none. A window with no active byte at all is a ghost. It is written
like any window, takes no pipe in V0 and passes from there through a four-stage shift register of the engine, so
its outcome (done, no data) arrives in issue order with the others. Ghosts keep the row writes of wholly inactive
rows on the normal path.

Outcomes come back in issue order and are registered once after V3, so the engine acts on them four cycles after
the window entered L0. A window that must retry rewinds the issue context to itself from the context copy that it
carries, empties the window register, bumps the epoch so that every later window is dropped, and clears the start
of every younger group load, which starts again from its first window. It then waits for its wake as an element
access does.

With ``o`` = base mod 8, window w holds the memory bytes of destination bytes 32w - o to 32w - o + 31. Each window
is rotated right by ``o`` bytes. With ``o`` = 0 the rotated window is register w. Otherwise register w - 1 takes its
bytes 0 to 31 - o from the carry register, which holds the previous rotated window, and the rest from the new one,
and window 0 only fills the carry. Each register is written once, in the cycle after its last window returns, so
the engine writes at most one register a cycle. Inactive bytes of the row are taken from ``vd_old`` (see below),
so a window's words outside the active bytes are dropped. The engine marks the slot done with its last register write, and
``op_done`` follows in a later cycle.

Register reads
~~~~~~~~~~~~~~

The engine reads the VRF while the element sequencer is idle and has no read of its own outstanding. The top
counts the element sequencer's reads in flight and passes every answer to it while that count is above zero, so
the answers of the two never mix. A reader walks the rows of the issue context and then those of the next
context, one a cycle. For an operation with ``vm`` = 0 it first reads ``vmask`` into the context's mask
register. A row whose active mask is all ones needs no read. Every other row allocates an entry in an
eight-entry old-row queue, with its slot, row and active mask, and reads ``vd_old + r`` into it. Responses fill
the entries in request order. One mask read is in flight at a time, and its answer is recognized by the count of
row reads asked for before it.

The reader takes each row in two stages, so that the old-row queue is written from flops:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - R0
     - pick the context (issue first) and its next row, work out the row's active mask and ``vd_old + r``, and
       write them with the slot into the reader register
   * - R1
     - from the reader register alone: pass a row whose mask is all ones, or allocate its entry and ask for its
       read once the second request register is free, the queue has room and the register is not pending. The
       context's count of rows seen steps here.

The port is driven by a request register with a second one behind it. A request goes to the port register when
that is free or taken in the cycle, and to the second register otherwise, so the port's ready only moves the two
and never reaches R1 or the mask read. R1 and the mask read never ask in the same cycle, and requests leave in the
order in which they were asked for, so the count of rows asked before a mask read is the count of row answers
that come before its answer.

R0 writes the register when it is empty or when its row leaves R1 in the same cycle. It keeps the order of the
reader, the rows of the issue context and then those of the next context, and counts the row in the register as
seen, so the reader still passes one row a cycle. The mask read is decided from the contexts without the
register, and a context that waits for its mask has no row in R0 or R1. A kill of the register's slot, a rewind of
the engine and a fallback empty the register.

Two bypasses keep the stages from delaying windows:

- R0 takes the first row of a context in the cycle in which the context's mask answer arrives, and works out its
  active mask from the answer.
- A window can be written in the cycle in which the row that it completes leaves R1, because the row's entry
  exists from the next cycle on.

After a rewind the first row spends a cycle in R0, while the issue context works out its active masks again.

The reader may run ahead of an older group load that writes the register it wants, because ``vd_old`` of one load
is often the destination of the load before it. The top therefore keeps a count of the registers each slot has
written (a group load writes them in order) and gives the engine a registered vector of the registers that a
load in a slot has still to write. The reader waits on a register marked there. A load never reads a register
that it or a younger load writes, so the vector may cover every slot and may lag by a cycle.

A mask answer serves every context whose operation has that mask register, and a group load that starts while an
operation with the same mask register holds its mask takes a copy. A physical register cannot be renamed away
and written again while an operation that reads it is in flight, so the value is the same. Loads under one
``v0`` therefore read it once. A group load that starts in the cycle of a mask answer takes the answer when it is
for its own mask register, and otherwise reads its mask later, because the next context's mask register is then
loaded with the answer. A flush does free registers, so the answer to a read whose operation is killed,
or loses its start, before the answer arrives is dropped, and a context that still needs the mask reads it
again.

A window that completes a row with an entry (row w, or row w - 1 for an offset base) is written into the window
register once the entry exists. When the window's outcome arrives and the entry has no data yet, the window retries
at once like a bank conflict, so the row write never waits. The row write takes active bytes from the window and
the rest from the entry, and frees every entry up to it. A retry or fault that takes the start from younger group
loads marks their entries dead, as does a flush for killed slots and a fallback for the slot's own entries. Dead
entries still take their responses and are freed at the head. A retry that rewinds to a slot that is no longer in
the issue context reads its mask again. So does a rewind in the cycle in which the issue context writes its last
window or its mask answer arrives, because the issue context's mask register is loaded without regard to the
rewind. Otherwise the outcome register would steer those 256 flops.

Errors in windows
~~~~~~~~~~~~~~~~~

A window half that reads a correctable word takes it corrected from the cache's decoder in the same pass and logs
one corrected event for its lowest used correctable word (a word with an active byte), unless the other half of its window fails or an older window
rewinds the engine in that cycle, since the window is then read again. A tag error retries the window after the
tag repair, as any retry does.

Only words with an active byte count as used. An uncorrectable error in another word is ignored.

A window that comes back with a fault or an uncorrectable error (cause irrelevant) stops the engine. The epoch is
bumped, every younger group load loses its start, and the operation is marked to run again in the element
sequencer from the first destination register that the engine has not written (register w for ``o`` = 0,
register w - 1 otherwise). The element sequencer then starts at that register's first element and finds the
stop element, its cause and the trimmed ``vl`` as it would from the start. Its ``vstart`` is that element or the
operation's own ``vstart``, whichever is later. A window half with an uncorrectable used word raises an
uncorrected event for its lowest used word in error, also when its other half fails, because the window is not
read again. The element access that reads the word again raises a second one.

A flush clears the contexts of killed slots. Windows of a killed slot still in a lane are dropped at V3 because
their slot is no longer live in the engine. An outcome of a killed slot that is in the outcome register in the
flush cycle or later is dropped as well, because the engine checks the kill of that cycle beside the slot's live
bit. A register write follows its outcome by one cycle, so the last write of a killed group load falls in the
flush cycle at the latest, as the flush rule allows.

Group stores
------------

A group store writes its store data group into the CSB in 32-byte windows aligned in memory, up to one window a
cycle.
With ``o`` = base mod 32, window w covers the addresses from ``base - o + 32w``, and window byte j is byte
``32w + j - o`` of the data group. Window w therefore takes its bytes from rows w - 1 and w, rotated by ``o``, and
the group has ``R`` windows when ``o`` = 0 and ``R + 1`` otherwise. The active bytes of a window are found as for a
group load, from ``lo`` = ``vstart x dbytes``, ``hi`` = ``evl x dbytes`` and the mask, and form its CSB byte mask.

The engine has one context and works in three steps:

- Read. ``vmask`` is read first when ``vm`` = 0, then rows 0 to R - 1 of ``vd``, one request a cycle. A store has
  at most eight rows, so the window of every row finds its ring entry free.
- Assemble. Each row answer makes one window from the row and the row before it, with its active mask, and writes
  it into ring entry ``w mod 8``. With ``o`` > 0 the last window is made from the last row alone, in a later cycle
  in which its own ring entry is free.
- Issue. The oldest window not yet issued leaves once it is in the ring. A window with no active byte is passed
  over without a pipe. Any other window takes pipe 0, or pipe 1 when a replay holds pipe 0. The active mask and
  the lane access of the next window are built a cycle ahead and kept in flops, so the pipe choice and the access
  start from flops.
- Write. Done windows go into the CSB write register in window order (see Writes and backpressure).

The ring holds eight windows, from the oldest window that has not yet gone into the write register up to the
newest one assembled. Every window of a store keeps its own entry from assembly to its write, except that the ninth
window of an offset base shares entry 0 and is assembled only once window 0 has gone into the write register. Rows
are therefore read without waiting for ring space. Reading all rows at once covers the four cycles from issue to
outcome, a VRF answer a few cycles late and a CSB that refuses writes.

A window enters its lane as one access of ``SIZE_D`` at its first word with an active byte, with the words that
hold active bytes in ``words`` and the window bytes in ``act``. The lane translates it with ``ACC_STORE`` in V1 and
checks PMP and PMA as a store on each of those words in V2. It makes no tag read, no cache request and no SQ or
CSB search, and comes back in V3 as done, retry or fault. Windows use the lanes' epoch input for window halves,
which carries the store engine's epoch while it runs, because the two engines never run together.

Outcomes come back in issue order through the outcome register. A done window writes its line (PA[55:6]) and its
half (PA[5]) into its ring entry and is then ready to write. A window that retries rewinds the issue to itself and
bumps the epoch, so every later window is dropped and issued again. Windows before it that are done stay ready and
are written. A retry with an event wake waits for a wake or 16 cycles, as an element access does.

A window that faults stops the issue. Every older window is done, since outcomes are in order, but some of them may
still wait in the ring or in the write register. The engine goes on writing them, and hands the store back once the
lanes are empty, every window before the failing one has been accepted by the CSB and its row reads are answered.
The slot is marked to run in the element sequencer from the first element of the failing window,
``max(0, 32w - o) / dbytes``, or from ``vstart`` when that is later, and loses its start. The element sequencer
then starts as for any store, from the row of that element, and finds the stop element, cause and ``tval``. Its
first write follows the last window into the CSB, because the hand-over waits for that window's accept. No byte is
written twice, because the failing window and the ones after it wrote nothing.

The engine ends with a done in the cycle after its last window was accepted, once every window has been passed or
written and the lanes are empty. ``op_done`` follows as described under Younger loads, after the LQ's report of the
last window.

The engine is idle only with no context, no window in a lane or in the ring, an empty write register, and no VRF
read held or unanswered. The top passes a VRF answer to the group store engine while it has reads unanswered and
the element sequencer has none. Its reads start after the grant, and the element sequencer starts only once the
engine is idle, so their answers never mix. The engine runs a store only after its grant, and a granted store is
never flushed, so the engine has no kill path. An assertion checks that its slot is not killed.

Writes and backpressure
~~~~~~~~~~~~~~~~~~~~~~~

The engine has one CSB write register, which takes one window a cycle in window order. It loads the oldest window
that is ready to write when it is empty or the CSB accepts it in that cycle. The window comes from the outcome
register when its outcome arrives in that cycle, and from its ring entry otherwise, so the register is loaded from
flops through one select. The register holds the line, the active bytes shifted to their half of the line as the
64-bit mask, and the 32 bytes of the window. The window then leaves the ring. A window without an active byte is
passed over by the writer as it is by the issue, in the cycle it would have been loaded. The register is offered to
the CSB from the next cycle, and the top loads the search register from it in the cycle the CSB accepts it.

The CSB refuses a write while all 16 of its entries are valid, for any number of cycles. A refused window stays in
the write register with its payload unchanged, and the windows behind it go on: they are issued, translated and
checked, and their done outcomes wait in the ring. A store has at most nine windows, so all of them can be done and
waiting. A refusal causes no retry and no second pass, so a long one takes no load pipe slots and no DTLB lookups.
The CSB frees an entry without help from the store, because none of its entries waits for anything outside the CSB
and the cache.

The ring and the write register keep windows in order from outcome to CSB, so the windows of a store enter the CSB
in address order whatever the refusals, as the interface requires.

A window that faults while an older window is refused loses nothing. The engine stops issuing and records the
failing window, and the writer goes on taking the done windows before it from the ring as the CSB accepts them.
The hand-over waits until the write pointer has reached the failing window and the write register is empty, so
the element run starts at the first element that no accepted window holds.

Interrupt latency
~~~~~~~~~~~~~~~~~

The ROB takes no interrupt from the grant of a vector store until its ``op_done``, so a refusal after the grant
delays an interrupt by its length. Flushes of younger operations are not delayed, because they kill younger slots
and loads in their own cycle and leave the store alone. The wait is bounded as follows:

- After the grant, only the store writes the CSB. A write waits only while all 16 entries are valid, and is
  accepted in the cycle after the edge at which ``DRAIN_DONE`` frees one.
- Each access takes at most one entry. A group store has at most nine windows, so it waits for at most nine
  entries to be freed. An element store writes at most 256 element fields and waits for at most 256.
- The time to free an entry is the drain of one line: a few cycles when the line is held in M, and otherwise the
  L2's answer to the ``ACQ_M`` of its miss. No entry waits for anything outside the CSB and the cache.

The bound is therefore nine line drains for a group store, on top of its time without refusals. An element store
could already wait for a drain at each element before stores started behind older entries, and the older entries
add at most 16 drains to it. We do not hold the request while the CSB is full. That would save one drain of the
bound, but the store would then also wait for it before its row reads and translations, which overlap the drain
as it is.

Stores and the CSB
------------------

A vector store can meet older entries of any line in the CSB and a CSB that refuses its writes. The cases that
this brings are worked out below. They hold for element stores and group stores alike unless the row says
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - vector store behind a full CSB
     - The store starts once the SQ holds no committed entry, and its first write is refused. A group store goes on
       issuing and collects done windows in its ring. The element sequencer keeps its write register full and
       retries the next element outcome that finds it full in the next cycle, as for any element store. When
       ``DRAIN_DONE`` frees an entry, ``wr_ready_o`` rises in the next cycle and the held write is accepted.
   * - vector store over bytes of an older scalar store still in the CSB
     - The write coalesces into the scalar store's entry if that entry is its line's tail, not fenced and not
       started, and its bytes replace the older ones. Otherwise it takes a new entry that waits for every valid
       entry of its line, so the cache receives the older bytes first. A vector write is clean and clears the
       poison bits of the bytes it writes. A load that searches the CSB from the next cycle on takes the vector
       store's bytes, because the search picks the youngest entry for each byte.
   * - window refused for many cycles
     - The write register holds. Later windows wait in the ring and the issue stops once every window has been
       issued. There is no time-out. The store stays the ROB head and cannot be flushed. Younger loads run on,
       and one that reads the refused window's bytes takes the older value and is reported by the search after
       the accept.
   * - flush during a refused window
     - A granted store is never flushed. A flush of younger operations (a mispredict, or the ordering replay of a
       load that this store's own search reported) kills younger slots and loads and leaves the engine, its ring
       and its write register alone. A report for a load that the flush killed is ignored, as for any store. A
       flush before the grant drops the request, and nothing has been read or written.
   * - fault of a later window during a refused window
     - The engine stops issuing, writes the done windows before the failing one as the CSB takes them, and hands
       the store to the element sequencer only after the last of them has been accepted. The refused window
       itself cannot fault, because only done windows are written.
   * - W,W fence or FENCE.TSO between stores
     - The barrier enters the CSB through the SQ move after the older store's commit and marks every valid entry
       fenced. The vector store starts only once the barrier has left the SQ, so its writes neither coalesce into
       nor drain before the older entries.
   * - fence with predecessor W and successor R, FENCE.I or SFENCE.VMA between stores
     - The fence completes only once the CSB is empty, so a vector store after it starts with an empty CSB. A vector
       store before it finishes its writes before its ``op_done``, and the fence then waits for them to drain.
   * - AMO, SC, LR or uncached access after a vector store
     - It runs at the ROB head after the store's ``op_done`` and finds the store's bytes in the CSB as it would
       find a scalar store's.
   * - element store (strided, indexed, segment, or a base that is not a multiple of the element size)
     - Same start rule, and at most one write a cycle through the element write register. Unlike a window, an
       element outcome that finds the register still full retries, so an element store behind a full CSB takes a
       load pipe slot every few cycles until the CSB accepts.
   * - fallback of a faulting window
     - The element run starts from the failing window's first element without a second request, and its first
       write follows the last window's accept. It may meet a full CSB like any element store.
   * - store-load search of each window
     - In the cycle after the accept, from the search register (see Younger loads). Every window and every element
       write is searched once, in write order.
   * - younger load forwarding from the CSB
     - A scalar load takes, per byte, the youngest CSB entry, an older scalar store's or the vector store's,
       under SQ bytes of younger scalar stores. A load that read before the vector store's write is found by the
       write's search. A younger vector load starts only after the store's ``op_done`` and waits, without forwarding,
       until every CSB entry that overlaps its bytes has drained, older scalar entries included.

Timing of the store path
------------------------

The group store engine reaches no RAM. A store window never raises the tag request, and each lane takes the set
of its tag request from the accesses of the group engine and the element sequencer alone, so the store engine's
access does not reach the tag RAM's address pins even structurally. The lane input is chosen by the store engine's
busy flop rather than by its take, because the store engine runs alone. The take depends on ``pipe_busy_i`` and
therefore steers no select of the access. The access itself is worked out from the address and active mask of the
next window, both flops. The element sequencer and the group engine, whose accesses do read the tags, keep their
present path. The CSB reaches no RAM: its entries are flops, and the drain lane takes each offer into its own slot
registers.

The following paths crossed a unit of ours from an input port to an output port without a register. We found them
by reading the RTL, and no timing run was made of this change.

.. list-table::
   :header-rows: 1
   :widths: 14 30 20 36

   * - Unit
     - From
     - To
     - Change
   * - ``lcr_vseq``
     - ``csb_wr_ready_i``
     - ``ord_search_o``
     - removed by the search register (see Younger loads)
   * - ``lcr_vseq``
     - ``dc_ld_data_i``, ``dc_grp_data_i``, ``dc_mshr_busy_i``, ``csb_wr_ready_i``, ``flush_valid_i``,
       ``flush_rob_idx_i``, ``rob_head_i``
     - ``err_event_o``
     - removed. The lane events are registered before ``err_event_o``, after the drop of an event whose outcome
       rewinds an engine. The top registers the load pipes' own events as well, because a pipe and its lane share
       one port of the error log and would otherwise meet in one cycle.
   * - ``lcr_csb``
     - ``wr_barrier_i``
     - ``wr_ready_o``
     - removed. The ready comes from the valid flops alone, and barriers wait while the CSB is full.
   * - ``lcr_csb``
     - ``fwd_req_i``, ``fwd_grp_mask_i``
     - ``fwd_rsp_o``, ``fwd_grp_overlap_o``
     - not built yet. The CSB is to register the search result, and the pipes and lanes then read it in L3 and V3
       (see the CSB note, Search).
   * - ``lcr_vseq``
     - ``flush_valid_i``, ``flush_rob_idx_i``, ``rob_head_i``, ``port_busy_i``
     - ``op_done_valid_o``
     - remains. The top would have to order the done ports and drop a done of a killed operation.
   * - ``lcr_vseq``
     - ``pipe_busy_i``
     - ``pipe_take_o``, ``dc_tag_req_o``
     - remains for the element sequencer and the group engine. All engines take a pipe in the cycle the replay
       controller leaves it free, and a take decided a cycle ahead needs a new rule between the replay controller,
       issue and the sequencer.
   * - ``lcr_vseq``
     - ``disp_i``, ``disp_fire_i``
     - ``disp_ready_o``
     - remains. The count of free slots includes the group being registered at the top.

Streams of vector stores
------------------------

A stream of vector stores is bounded by the time of each store at the ROB head, because stores run one at a time
from their grant. Each store takes the request handshake, the start, its row reads, four cycles in the lanes, its
writes at up to one window a cycle and the completion, and then its commit and the registered ROB head before the
next store can ask for its grant. The drain writes at most two words, 16 B, a cycle, so no stream can stay above 16
B a cycle once the CSB is full. A single store writes its windows at up to 32 B a cycle into free entries.

We measured the mix of ``top_vec_store_throughput`` on the simulator (``make test``). The figures are these:

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Figure
     - Stores behind older entries
     - Stores on an empty CSB only
   * - stream, from the first grant to the last ``op_done``
     - 5.00 B a cycle
     - 3.00 B a cycle
   * - each store alone, from its grant to its ``op_done``
     - 6.34 B a cycle
     - 7.11 B a cycle
   * - mean cycles from one store's ``op_done`` to the next store's grant
     - 6.0
     - 23.7

The stream reaches a third of the drain's 16 B a cycle. The CSB is never full in it and holds 2.9 entries on
average, so the time at the ROB head bounds it. The six cycles between stores are the commit, the registered ROB head, the SQ leave of
the store's own entry and the request flop. A store alone is slower than before because its ``op_done`` now waits a
cycle for the LQ's report of its last search. Reading rows and translating windows before the grant would shorten
each store. We leave it out, because a store can be flushed until its grant and the engine has no kill path.

Element sequence of one operation
---------------------------------

``lcr_vseq_gen`` walks the destination (or store data) group one register row at a time. Row k holds register
``vd + f x R + k`` of every field f, which is exactly the set of elements ``k x 32 / dbytes`` up to
``(k + 1) x 32 / dbytes - 1``. Segment fields of one element therefore always fall in the same row.

The row buffers are eight 32-byte registers. With one row (R = 1) buffer f holds field f. With more rows there are
at most four fields, because ``NF x R`` is at most 8, so the buffers form two halves of four and row k uses half
``k mod 2``. The halves let two rows be in flight at once, and the sequencer runs as a row pipeline:

- Read. Row k is read into its half (``vd_old`` for loads, ``vd`` for stores) once row k - 2 has been written.
- Issue. Elements of row k are issued once row k has been read.
- Write. A load writes row k to ``vd + f x R + k``, one field a cycle, once the issue has passed the row and every
  access of the row has its outcome. A store only frees the half.

A long operation therefore issues without a gap at row boundaries. The buffers take the place of the 32-byte carry
register of the plan: a unit-stride access that straddles two registers lands in one buffer byte by byte, and each
register is still written once.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Work
   * - ``MASK``
     - read ``vmask`` once when ``vm`` = 0
   * - ``PREP``
     - address of the first element, ``base + vstart x step`` by shift and add, one ``vstart`` bit a cycle. Row
       reads start here.
   * - ``RUN``
     - row reads, element accesses and row writes as above, until every row has been written
   * - ``FINISH``
     - wait until the CSB write register is empty, then end the operation

The start and the operation's operands are taken into registers a cycle before they are decoded, because the start
decision in ``lcr_vseq_ctrl`` is a long path. Every address add of the sequencer (the element steps, the ``vstart``
steps and the access addresses) is a log-depth prefix adder (``lcr_prefix_add``) whose levels are kept through
synthesis, because the plain operator missed the clock there (see Timing under Lanes).

VRF reads
~~~~~~~~~

Requests come from a register, so the read port is driven by flops and a request is held until it is taken. Each
request taken pushes a tag into an eight-entry queue (mask, row field, index register or repair field), and each
response pops the tag that says where its data goes. Requests are made only while the queue has room. In priority
order they are the mask, the repair reads, the index register that the next element needs, the row reads and the
index register after it. A flush or a store fault marks every queued tag and the held request dead, so their
responses are dropped.

The top takes the answers of the element sequencer and the group store engine into a register at the port
(``rsp_valid_q`` and ``rsp_data_q``) and hands them on in the next cycle. Their answer logic (the index buffers,
the row buffers and the store ring, which rotate and merge the data) then starts at a flop, and the hold repair of
the answer inputs at the fast corner lies in front of that register instead of in front of the logic. The group
engine takes its answers at the port, because the mask answer of a masked load enters R0 in its own cycle and so
sets the rate of masked group loads. Its row answers go straight into the old-row queue.

Wherever these notes speak of the cycle of an answer to the element sequencer or the group store engine, they
mean the cycle in which the engine takes it. Their counts of reads out step in that cycle, so a read is counted
until its answer reaches the engine, and an answer at the port goes to the group engine only while neither of
them has one due. An answer registered in the cycle of a flush or store fault is still handed on, and the marking
of that cycle covers it, as it covered an answer at the port before. The data is kept as the VRF gave it. That
equals a VRF one cycle slower, because no register is written while a read of it is out (group loads wait on
``reg_pending``, and element operations and stores start after every older vector operation is done). The extra
cycle lengthens each element operation and group store by one cycle for each read that it waits for at its
start.

Indices are held in two index buffers, one for even and one for odd index registers. When the next element uses
register n, register n + 1 is read ahead into the other buffer, so the element pair of a cycle finds its indices
in the buffers even where it crosses a register. The buffers are checked by register number, so a rewind to an
element whose register has been replaced reads it again.

Element pairs
~~~~~~~~~~~~~

Each cycle the sequencer looks at the next two positions in sequence order. A position is one field of an active
element, or a whole inactive (masked-off) element. An inactive element costs no access and no lane, so up to two
of them are skipped a cycle. The second position is taken in the same cycle as the first when its row has been
read, its index is in a buffer and the access queue has room. The queue holds two accesses. Stores use one entry,
because the CSB takes one write a cycle, so element stores run at one element access a cycle.

Strided and unit-stride forms keep the address of field 0 of the current element and add ``step`` (``stride``, or
``NF x dbytes``) or twice ``step`` to it, and ``dbytes`` times the field to an access, so there is no multiply.
Indexed forms add the zero-extended index and the field offset to the base in one three-input add per access,
a carry-save step in front of one carry chain. The index is read from both index buffers at the element's byte
offset, and the parity of its register picks one of the two values last, so that the add of ``vs2`` that gives the
parity steers 64 bits rather than a 256-bit buffer. The byte and parity of the next element and of the one after
it are worked out from the next element number and registered, so the buffer muxes are steered from flops.
Elements below ``vstart`` are not visited.

The access queue is the sequencer's request register (see Requests into L0). Accesses are worked out and written
into it in VR and enter L0 from it in V0. The older access of a pair goes down pipe 0 and the younger down pipe 1.
A single access goes down pipe 0, or pipe 1 when a replay pick holds pipe 0. When only pipe 1 is held the older
access of a pair goes alone, and when pipe 0 is held the pair waits, because pipe 1's register holds the younger
access. Two accesses whose words lie on one sub-bank in different rows (equal address bits 7, 6, 4 and 3, and
different bits from 5 up) are not paired: the older goes alone and the younger waits for the next cycle. This
conflict is decided in VR from the two addresses and kept in a flop beside the pair. A conflict in the cache
would retry the older access of the pair, the cache gives the next conflict to the pipe that lost, and a stale
access still in flight can take that turn, so the same pair could lose forever. Both lanes take the same number
of cycles, so two outcomes in one cycle always come from one pair, lane 0 the older.

Every access carries its element, field, row, element address, row buffer byte and an epoch. Outcomes are taken in
issue order, the older of a pair first. When an access must retry, the generator rewinds to it and bumps the
epoch, so every access behind it, the younger of its pair included, is dropped without effect, and the generator
waits for the wake condition before issuing again. An older access that completes beside a younger one that
retries or faults keeps its result. A store writes the CSB at V3 from its access, so a rewound store access has
not written anything, and each element reaches the CSB once.

The accesses of an operation take their data in element order, two of them possibly in the same cycle, in which
they read the same cache state. Ordered and unordered indexed forms therefore run alike on cacheable memory. An
access never reads memory before an older access of the same operation, and a younger one that read in the same
cycle is dropped when the older one retries. Vector accesses to I/O regions fault, so no device sees the element
order.

Faults and stops
~~~~~~~~~~~~~~~~

An access that faults stops the operation. No access is issued after it, and its row and the rows after it are
still read and written, so the whole group is written. A load that stops at field f > 0 reads ``vd_old`` of fields
0 to f - 1 of the stop row again and restores the stop element's bytes before that row is written, because every
field of the stop element takes ``vd_old``. A store that stops ends at once.

Lanes
-----

A lane carries either an element access or one half of a window. It takes the L0 slot of its pipe from the
request registers of the engine that runs (see Requests into L0), only when no replay pick holds it, and the
pipe's ``ld_issue_ready_o`` is held low in that cycle. The pipe then has a bubble that travels down with the
access, and the top selects the lane's requests into the tag read (V0), the DTLB port (V1), the PMP and PMA check,
the cache load request and the SQ and CSB search (V2), and the error event (V3). The DTLB port is selected by the
lane's stage valid, not by the request valid, so the epoch check stays out of the DTLB's address path. The V2
requests are not selected at all. The lane and the pipe each drive their cache request, SQ search and CSB search
from registers that are loaded every cycle and hold zero while the stage is empty, and the top merges the two by
an OR. The cache request, the SQ search and the CSB search each have their own copy of the translated address.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - VR
     - the engine writes the access or window into its request register, with its misalignment
   * - V0
     - tag read request from the request register
   * - V1
     - DTLB lookup with ``ACC_LOAD`` or ``ACC_STORE``
   * - V2
     - PMP and PMA check, cache load request and SQ and CSB search (loads). A store window is checked on each
       word with an active byte and makes no request.
   * - V3
     - outcome: done with data, retry with its wake, or fault with its cause

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Retry cause
     - Wake
   * - sub-bank conflict, tag busy, tag error, TLB allocation lost
     - next cycle
   * - TLB miss or walks full
     - any walk done
   * - miss, MSHR wait or MSHRs full
     - any fill or MSHR freed
   * - overlap with an SQ or CSB store
     - an SQ entry leaves, or 16 cycles
   * - CSB write register full (element stores)
     - next cycle

Any wake, or 16 cycles with none, restarts the generator, so a missed event costs time and never hangs it.

The cache load request of V2 is decided at the end of V1 from the DTLB answer alone, so the cache's RAM
arbitration starts from a flop. It does not wait for the PMP and PMA verdict or for the epoch check of V2. A
request that fails one of them still reads the tags and data, and the lane marks it denied to the cache in V3, so
it never allocates an MSHR. Its outcome is the access fault, or nothing for a stale access. The SQ and CSB search
has no side effects and does not wait for the verdict either. The SQ and the CSB register their answers (the
replay flag, the byte mask and the window overlap flag) at the V2/V3 edge, so the lane reads them from the
queues' flops in V3 and does not register them a second time. Both are reduced to one overlap flag in V3.

An element access that reads a correctable word flips the bit that the word's syndrome names in V3 and completes,
because a retry would meet a stuck bit again. Only an uncorrectable word faults.

Both engines take the lane outcomes from a register after V3, so the RAM read, the error check and the verdict stay
out of their rewind and row paths. An element access in V3 behind an outcome that rewinds the element sequencer
raises no error event, because it is dropped and its next pass raises it. For the same reason the younger access of
a pair raises none when the older one in lane 0 does not complete. The registered event of an access is also
dropped when a flush has killed its operation by then, a window by the live bit and kill of its slot and an element
access by the head slot's kill and the epoch, as a load killed by L4 logs nothing.

Requests into L0
~~~~~~~~~~~~~~~~

Every tag RAM input that a lane drives (the read valid, the set and the banks) comes from a flop through one
select, the L0 select of its pipe, and flops steer that select. The engines therefore work out their accesses a
cycle ahead, in VR, and keep them in request registers. In V0 a request enters L0 when no replay pick holds its
pipe. ``lcr_replay`` registers the pick a cycle earlier, so the take, ``ld_issue_ready_o``, the L0 select and the
engine's own next state start from flops.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Stage
     - Group engine
     - Element sequencer
   * - VR
     - window of the issue context: its words, halves and active bytes, the line address of a high half and the
       pipes that it needs, written into the window register when that is empty or taken in this cycle
     - next two positions, their addresses, misalignment and pair conflict, written into the access queue behind
       the entries that stay
   * - V0
     - window register offered to L0, a ghost leaves it without a pipe
     - access queue offered to L0
   * - V1 to V3
     - lanes
     - lanes
   * - after V3
     - outcome register, then rewind or row write
     - outcome register, then rewind or row buffer write

Each engine keeps one request per pipe. Pipe 0's request is the older access, the low half of a window with
active bytes in both halves, or the one half of any other window. Pipe 1's request is the younger access of a
pair or the high half of a window with active bytes in both halves, and otherwise a copy of pipe 0's request, so
that a request that fits either pipe can go down pipe 1 without a select on its data. A register holds zero while
it is empty. Its valid is reset by ``rst_ni``, and its payload is written in every cycle, with zero while it is
empty, so the payload is zero from the first clock edge in reset on. Only one engine runs at a time, so the lane's
V0 input is the OR of the two load engines' registers for its pipe. The group store engine's access takes its
place while that engine is busy, selected by the busy flop. The group engine is not idle (see Start conditions)
while its window register or its reader register holds a row or window. Flags written with the request say which
pipes it needs:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Request
     - Taken in V0
   * - element access alone, window with one half to read (within one line, or split with one half inactive)
     - down pipe 0 when no replay pick holds it, else down pipe 1 when that is free
   * - split window with active bytes in both halves
     - down both pipes when neither is held
   * - element pair
     - both accesses when neither pipe is held and the pair does not conflict, else the older access alone down
       pipe 0 when that is free
   * - ghost window
     - at once, without a pipe

A request that is not taken stays in its register and is offered again in the next cycle. An engine writes a new
request only into a register that is empty or taken in the same cycle, and the element sequencer moves the younger
access of a pair into pipe 0's register when the older one leaves alone. Other events meet the registered request
as follows:

- Retry or fault. The outcome that rewinds an engine empties its request registers in the cycle in which it
  rewinds the engine and bumps the epoch. A request taken in that cycle carries the old epoch and is dropped in V1,
  before its DTLB lookup. The first request after the rewind is written in the next cycle at the earliest.
- Flush. A flush empties the requests of killed slots, the window register when its slot is killed and the access
  queue when the running operation is. A request taken in the flush cycle itself enters L0 like an access already
  in a lane, and is dropped in V1 (element access, whose epoch the abort bumped) or in V3 (window of a killed slot,
  by the live check).
- Replay. A replay pick takes its pipe's L0 in its cycle, and a request that needs that pipe waits in its
  register.
- Second context. The next context moves into the issue context in the cycle in which the issue context's last
  window is written, so group loads follow each other without a gap. A last window that a replay holds back keeps
  the next operation's first window behind it.

These are the cycles that the registered requests cost:

.. list-table::
   :header-rows: 1
   :widths: 65 35

   * - Event
     - Cost
   * - a stream of windows, or of element pairs, with no replay pick
     - none, one window or two accesses a cycle
   * - a group load that starts into an idle group engine
     - none, its first window is written from the next context
   * - a rewind of the group engine
     - one cycle, since the window is written after the active masks are worked out again
   * - a rewind of the element sequencer
     - none, since its accesses were already queued a cycle ahead
   * - a replay pick on pipe 0 alone while an element pair waits
     - one cycle for that pair
   * - the first old row of a context after a rewind (R0)
     - none beyond the rewind's own cycle

The throughput tests run their operations back to back on hits without scalar loads, so these costs fall only on
the rare starts into an idle engine, rewinds and mask answers. ``top_vec_throughput``,
``top_vec_partial_throughput`` and ``top_vec_elem_rate`` measure whether the window rate, the 24 B a cycle and the
element rates still hold.

Timing
~~~~~~

``make synth`` of the RTL before the registered requests missed 2.5 ns at the slow corner by 256 ps. Its failing
endpoints in this unit were these:

.. list-table::
   :header-rows: 1
   :widths: 46 10 44

   * - Path
     - Slack (ps)
     - With the registered requests
   * - group engine issue context, through the window's halves, the pipe choice and the lane input select, into the
       address pins of pipe 0's tag RAM copy (pipe 1's copy -142.6)
     - -256.1
     - gone, the set comes from the window register through the L0 select
   * - group engine issue context, through the reader's choice of context and the row's active mask, into the
       old-row queue (active masks -105.0, rows and slots -81.4, arrival flags -79.2)
     - -105.0
     - gone, R1 writes the queue from the reader register
   * - lane's V2 line mask register, through the SQ search, into its V3 overlap flag
     - -27.3
     - the answers are registered before they are reduced
   * - slot start in ``lcr_vseq`` into the group engine's next context
     - -3.6
     - the next context and its mask register are loaded whenever the context is free, and the start sets
       the valid bit alone

Synthesized alone (``make pnr-synth PNR_TOP=lcr_vseq_grp``), the group engine takes 1.46 ns from its issue context
to the high half's address at its output, most of it in the add of the next line, which moves into VR with the
rest of the window. Its failing paths (-83.3 ps) start at the outcome inputs, which the unit's port delays give
30% of the period and which come from the outcome register inside the block.

With the registered requests, ``make synth`` of that RTL missed 2.5 ns at the slow corner by 71.3 ps (total negative slack
-2.87 ns over 109 endpoints), and no failing endpoint lies in this unit. The failing paths end in the AMO unit's
sum register, the write-back buffer's slots and the MSHR entries. Two further paths of the group engine failed in
intermediate runs and were fixed as follows:

- The outcome register reached the 256 flops of the issue context's mask register through the rewind (-237.9 ps).
  The register is now loaded without regard to the rewind, and a rewind that meets a move or a mask answer makes
  the context read its mask again.
- The slot start in ``lcr_vseq_ctrl`` reached the next context, its mask register and the start bookkeeping of
  ``lcr_vseq_ctrl`` (-250.5 ps once the first path was gone). The next context is now loaded whenever it is free,
  the start sets its valid bit alone, and the engine offers a free next context without waiting for the rewind.

The group engine also works out its active masks without the rewind, which only clears their valid flag, and the
element sequencer compares each pair that its access queue can form beside the queue's select, because the pair
conflict flop missed by 16.9 ps behind the select. The layout estimate of the same run misses by 133 ps, on a path
from the data RAM to the ordering replay port.

The element sequencer keeps its log-depth prefix adders (``lcr_prefix_add``), whose levels are kept through
synthesis, and the carry-save step of the indexed addresses, because the plain operator missed there. We
synthesized the sequencer alone (``make pnr-synth PNR_TOP=lcr_vseq_gen``) three ways and timed the paths between
its registers on each netlist:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Adds
     - Access queue slack (ps)
     - Element address slack (ps)
   * - prefix adders and carry-save step, as built
     - 281.3
     - 65.6
   * - operator for every add
     - 15.8
     - -1.4
   * - operator for the access addresses, prefix adders for the element steps
     - -4.1
     - 484.9

The pair conflict compare of VR takes its time from the access queue's margin. The group engine and the lanes use
the operator for their adds (the next window, the next line and the word addresses).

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
even when its state is abandoned. Its tag and every tag queued at the abort are marked dead, and their responses
are dropped. Every control register
is reset by ``rst_ni``. The row buffers, the mask and index buffers and the access payloads are data and are not
reset.

Not built yet
-------------

- The element sequencer has one operation context, so an element operation starts only after the one before it
  has ended, and costs its mask and first row reads at the start.
- The lanes still work out an access's misalignment in V0 from the request register, in front of the tag read
  valid, rather than taking it from a flop written in VR.
