L1 data cache
-------------

The cache holds 32 KiB in 8 ways of 64 sets with 64-byte lines. It is indexed with VA[11:6], which equals PA[11:6],
and tagged with PA[55:12]. It is write-back and write-allocate, with 16 MSHRs, and it talks to the L2 over the
coherent link of the interface specification. Twelve modules make it up:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``lcr_dc``
     - top of the cache, load responses, victim masks, probe hold inputs, marks and wake events
   * - ``lcr_dc_tag``
     - three tag copies, the L2 way compare of both load pipes, MESI state and pseudo-LRU flops, three victim ports
   * - ``lcr_dc_data``
     - sixteen data RAMs, per-RAM arbitration, fill writes, line reads, L3 read align and SECDED check of loads
   * - ``lcr_dc_ctrl``
     - control pipe: fill tag writes, probes and the drain's tag checks
   * - ``lcr_dc_drain``
     - drain lane from the committed store buffer: slots, tag checks, word feed, responses and pins
   * - ``lcr_dc_drain_window``
     - the drain's word window, its pick, the two RAM slots and the merge of partial words
   * - ``lcr_dc_mshr``
     - miss entries, allocation, acquire queue and MSHRs
   * - ``lcr_dc_fill``
     - grant beats, fill data writes, fill queue, grant-ack and the wake of waiting loads
   * - ``lcr_dc_hold``
     - post-grant hold tracker and the held ways it keeps from victim choice
   * - ``lcr_dc_wbb``
     - write-back buffer, line reads of evictions and probes, release channel and eviction marks
   * - ``lcr_dc_link``
     - link reset, the probe register with its hold rules and the probe-ack channel
   * - ``lcr_dc_cbuf``
     - correction buffers of both load pipes, the data scrub queue and the tag repair request

Arrays
~~~~~~

Each way stores PA[55:12] (44 bits) with 7 check bits of the (51,44) code, and a set row of 408 bits holds way
``w`` at bits ``51*w`` and up, tag in the low 44 bits. There are three copies of the 64 x 408 tag RAM, one for each
load pipe and one for the control pipe. A tag write goes to all three in one cycle.

MESI state (two bits a way) and a 7-bit tree pseudo-LRU a set are flops. The LRU of a set is touched by every load
hit, one cycle after the hit so that it stays off the compare path, and by every fill tag write. Tree node 0 is the root, nodes 1 and 2 split the
halves and nodes 3 to 6 the pairs of ways. A node bit names the child that holds the next victim, and a touch points
every node on the way's path away from it.

Data sits in four banks on PA[4:3], and each bank has four sub-banks on set[1:0]. Each of the sixteen RAMs is one
256 x 72 ``lcr_sram_1p`` word of 64 data and 8 check bits (check bits on top), addressed by the row
{set[5:2], way, PA[5]}. A line therefore lies in the four RAMs of its sub-bank, two words in each.

Load pipes
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Cache work
   * - L0
     - tag RAM read of the set in the pipe's own copy, unless the control pipe writes tags in this cycle
   * - L1
     - every way of the RAM output decoded, corrected tags and error flags registered for L2
   * - L2
     - way compare of the corrected tags, tag check, state read, RAM arbitration and RAM address, response
       ``lcr_dc_ld_rsp_t``
   * - L3
     - RAM output of one or two words, SECDED check, bytes aligned to the load, ``lcr_dc_ld_data_t``, miss
       allocation and its outcome

A load hits when a way in a state other than I holds its tag. The compare uses the tags that L1 decoded and
registered, and the error flags registered beside them are checked for every valid way: any error reports
``tag_ce`` or ``tag_ue`` and keeps the load from using the hit. Invalid ways are not checked because their RAM
contents are never reset.

A load that finds the tag port taken in L0 reports ``ld_tag_busy_o`` in L2 and replays with RP_TAG. So does a load
that is in L1 while the set it read is written, because it would compare an old row against the new state. A pass
of a line that a probe waits on under its post-grant hold is the exception, as described there.

A load that misses is handed to the MSHRs in the next cycle, and the outcome is reported in L3, as described under
Miss path.

A load within a line that crosses a word boundary reads two adjacent banks in one pass. Bank 3 is followed by bank 0
with PA[5] set in the row. L3 returns eight bytes starting at the load's address, taken from the two words
concatenated, and the pipe extends them by size. The data is not corrected on this path. ``ce`` and ``ue`` are
computed from the words the load actually uses, ``ue`` taking precedence, and ``syndrome`` is that of the first used
word with a nonzero syndrome. A load served by the correction buffer takes its words from there instead of the RAM
outputs, and they are always clean.

L2 path
~~~~~~~

The long path in L2 runs from the registered tag row through the 44-bit compares, the way encode and the RAM row to
the RAM address pins. We kept it short as follows:

- The tag row is decoded in L1 and registered, so the compare starts from flops and no decoder sits in L2.
- Every grant is decided from request flops alone. A live load (valid and not tag busy) requests its RAMs whether
  or not it will hit, and two loads share a RAM when their line addresses and PA[5] of the access are equal.
- A pass of a held line is found by comparing its line address with the probe register, beside the compare of the
  two pipes' lines, so the priority it gets adds no level in front of the grants.
- The source select of each RAM address mux is therefore early. The three way bits enter at the last mux level,
  through one AND-OR that merges the ways of a shared read.
- The tag check does not gate the RAM request. It only clears ``hit`` and ``granted`` in the response.
- Data correction is not on the L3 path, because a load with a correctable error replays. Each of the sixteen
  RAM outputs has its own SECDED decoder, and a load's syndromes and error flags are picked from them by a one-hot
  word select registered in L2, so the check runs beside the word select rather than behind it. The correction
  buffer's words have decoders of their own and enter after the pick through one 2:1 mux.

The cost is that a load that misses still holds its RAMs for one cycle, so the drain can lose a slot to it.

RAM arbitration
~~~~~~~~~~~~~~~

Each RAM serves one access a cycle. Requests are ranked as follows:

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Rank
     - Source
     - Rule
   * - 1
     - fill beat
     - writes one word in each bank of the line's sub-bank, row half given by the beat
   * - 2
     - line read of a probe or eviction
     - reads one word in each bank of the sub-bank, and waits for a cycle in which no fill and no load of a
       held set uses that sub-bank (see Post-grant hold)
   * - 3
     - data scrub write
     - writes one word, and waits for a cycle in which no fill, line read or load of a held set uses that RAM.
       For up to 15 cycles it also waits while a load in L2 may request the RAM (the load forecast, one cycle
       later), and then takes it. A load that lost its read of a stuck word to the scrub of that word would
       otherwise replay with RP_BANK and then with RP_ECC, up to 21 cycles in all. The write waits in its own
       register outside the control pipe, and no scrub enters C0 while it waits.
   * - 4
     - drain slots
     - the two accesses that the drain picked in the previous cycle (see Drain lane). The pick keeps them off the
       RAMs that loads will request, except for a word passed over once and while a probe waits on a pinned line,
       so a drain access only takes a RAM from a load in those two cases. A pass of a held line refuses it.
   * - 5
     - loads
     - two loads of the same word share the read. Otherwise a pass of a held line wins over a load of another
       line, and between two loads of the same kind one pipe wins and the winner alternates after each conflict.
       A misaligned load is granted only if it wins both its RAMs.

A load that loses its RAM replays with RP_BANK, unless the correction buffer serves it. A drain access that a rank
above it takes is refused, and its word is picked again later. A granted write of either drain slot drops the
scrubs and clears the correction buffer words that it reaches, as a fill beat does.

The drain picks against the load forecast (``load_next``), a flop per RAM that is set when a load pipe made a tag
read in the previous cycle whose access may use that RAM. The tag read carries the set and the banks that its
access may use. A load names one bank, or two when it spills into the next word, and the pipe decides the spill
last because it waits for the LQ read of the size. A vector lane's tag read names all four banks of its sub-bank,
because the lane may read a window over them. The forecast covers every load pipe op that will be in L2 in the next cycle, whether or not its
request turns out valid, because the request valid comes late through the PMA check. A load therefore loses its RAM to the drain only when the drain word was passed over or a probe waits on a pinned line.

Control pipe
~~~~~~~~~~~~

The control pipe has three stages, plus C3 for a drain miss, and takes one op a cycle:

- C0 selects the op and reads the control copy of the tags. The priority is the waiting probe's own tag repair,
  the repair asked for by loads and drain checks, fill tag write, probe, data scrub, then the drain's tag check.
  A probe which lost C0 to a repair or a fill in a cycle in which it was free to enter sets a flag and goes first
  at the next open cycle, behind its own repair only. The flag steers the other ops from a flop, so that cycle is
  lost when the probe is no longer free. C0 is idle while C2 writes a tag row, because the copy has a single port.
  A tag repair reads all three copies, so no load of another set reads tags in its C0 cycle. A fill reads the
  control copy alone, unless it repairs first (see Tag repair).
- C1 decodes all eight ways of the RAM output and compares the corrected tags with the op's line. When C2 writes
  the same set in this cycle, the new row is taken instead of the RAM output, so two fills of one set keep each
  other's way. A way with an uncorrectable tag never matches. For a fill, C1 also decides whether it must pass
  again after a repair (see Tag repair).
- C2 takes the state of its set, and the line is present in the matching way unless that way is I. The state is
  read from the flops in C1 and registered, with the state writes of the C1 cycle to that set merged in, so C2
  sees the same state as a read of the flops in C2 would.
- C3 holds a drain miss with its victim for the allocation stage. It takes no port and stalls nothing.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Op
     - Work in C2
   * - fill
     - writes the control copy's row, corrected, with the new way's tag and check bits to all three copies, writes
       the granted state, touches the LRU, and signals the fill queue. No load reads tags in that cycle. A fill
       that must pass again writes nothing (see Tag repair).
   * - probe
     - answers from the present state. PRB_TO_I writes I and PRB_TO_S writes S over E or M. The state before the
       probe goes to the probe register. A probe whose line entered the write-back buffer while it was in C1 is
       cancelled and waits again.
   * - drain check
     - a hit in E or M is a drain hit and E is written as M. Otherwise the line goes to the MSHRs as a drain miss,
       with its way when it is present in S.
   * - data scrub
     - hands the corrected word to the scrub write of the data RAMs when its way is not I. The write is dropped if
       a fill beat or a write of either drain slot reaches the word before it is granted.
   * - tag repair
     - writes the repaired row to all three copies, sets a lost way to I, and reports the tag event

A drain check does not enter C0 while a probe waits for the same line, unless the line is in post-grant hold for a
drain that missed on it. Atomics take the drain's check input (see ``amo.rst``), so the waking-op rank of the
coherence rules covers them through the drain's rank. No data scrub enters C0 while a probe waits on a pinned
line.

Correction buffer and scrubs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each load pipe has three correction buffer entries in ``lcr_dc_cbuf``. An entry holds up to two corrected words of
one line (the words of one load), with their set, way, word index and line address.

#. L3. A pass whose used RAM words hold a correctable error and no uncorrectable one registers those words and their
   place in the L4 register. The pipe reports the load as a replay with ``RP_ECC``, which ``lcr_replay`` puts into
   the next L0 slot of the same pipe.
#. L4. Both words are decoded and corrected, and an entry is written. It is held for the next three cycles, which
   cover the L2 of the second pass. The first word that had an error is pushed into the scrub queue.
#. Second pass, L2. A load of the pipe whose line, first word and word count equal an entry's is served by the
   buffer when its tag compare hits that entry's way, or when the pass is the ``RP_ECC`` replay of the load that
   read the entry's words (see below). Any other pass with busy or erroneous tags replays with ``RP_TAG``. The
   response then reports a granted hit whatever the tags and RAMs say, and no miss is taken. In L3 its words come
   from the entry.

An entry serves only the passes up to that of its load's replay, so a value can never be returned long after the
line has left the cache. The ``RP_ECC`` replay is served even when a probe or an eviction has taken the line since
the first pass read it, and when its tags are busy or in error, because it would otherwise miss or replay far past
the limit. It returns the bytes that the first pass read, which is safe because the LQ keeps that load's probe or
eviction mark across the ``RP_ECC`` pick (LQ note, Probe marks), so the load-load check orders it as a read made
before the probe. The pipe marks the pass in L2 from the live ``RP_ECC`` result of its L4, which takes the next L0
slot ahead of every other source, and each entry keeps the LQ index of the load that read its words, which the
marked pass must carry. Any other pass must hit, because it may have been issued after the probe and then carries
no mark. A second pass that misses the entries reads the RAM, finds the error again and replays
once more. A capture takes the entry that holds the same words if there is one, and otherwise an entry that is
empty or in the last cycle of its hold. Three entries always leave one, because a pipe captures at most once a
cycle, so the captures of the two loads behind a load never replace its words (see Correction buffer under Load and
store-address pipes).

A fill beat or a write of either drain slot to a word of an entry, from the L3 read on, clears the entry, and the
pass then reads the RAM as usual. A scrub write leaves it, because it writes the same word. Fill beats are compared
in their own cycle. Drain writes, whose grant arrives late in the cycle, are compared one cycle later from a
registered copy, in L4 and in the three hold cycles. A drain write in the cycle in which an entry serves a pass is
therefore not seen, and needs not be: the CSB frees a drained entry only at the edge after its last write, so that
pass finds the written bytes in its CSB search and merges them over the buffer's. The atomics' writes share the
drain's port, and come only from the ROB head, whose SQ entry makes every younger load of the word replay.

The scrub queue has four entries and takes one corrected word of each pipe in a cycle, pipe 0 first. When both
words of a load had an error, the first is pushed in L4 and the second waits in a register of its pipe. It is
pushed in the first later cycle in which the pipe has no word in L4, which keeps the decoders off the push select.
The second word of a newer load on the pipe replaces it. A word that finds the queue full, and a waiting word that
is replaced, are not scrubbed, and a later read corrects them again. The oldest entry enters the control pipe as a
data scrub. Entries are dropped by a fill beat or a write of either drain slot to their word, in the waiting register, in the queue,
in the control pipe and while the write waits for its RAM. The queue and the waiting registers compare their words
with registered copies of the writes, one cycle late, because the drain's write grant arrives late in its cycle. A
word is therefore pushed even when a write reaches it in the cycle of its push, and is dropped in the next. A drain
write in the L3 read cycle is not seen by the capture, and its registered copy is gone from the queue's compare by
the time the word arrives, so the push compares it. The word is then pushed dead and leaves at once, and a second
word is not kept. A head
that enters the control pipe in the cycle after a write to it is still caught, because the check that hands the
word to the scrub write compares the writes of that cycle and of the one before, and by then the queue has dropped
the entry.

Tag repair
~~~~~~~~~~

A load whose set shows a tag error in its copy (``tag_ce`` or ``tag_ue``) replays with ``RP_TAG`` and asks for a
repair of the set. One request is held, and a request for another set while one is held is dropped, because its
load asks again on its next pass. The repair enters C0 ahead of every other op and reads the set in all three
copies. In C1 each way is decoded in every copy, and the repaired codeword of the way is the first of these: a copy
without error, then a copy with a correctable error, corrected, in the order control, pipe 0, pipe 1. A way with
no such copy is lost. In C2 the repaired row is written to all three copies and the lowest lost way that is not I
is written I. A second lost way is found by the next load of the set. A lost way that is in post-grant hold ends
its hold in the same cycle (see Post-grant hold).

A fill reads the control copy alone. Its row passes the same repair logic with that copy as the only source. A
correctable way is therefore written corrected, and a bad way of a load copy is overwritten with the control copy's
clean one. The fill reports no event and drops no way.

A way that holds a line and is uncorrectable in the control copy must never reach the load copies, because the
next repair would then find it bad in all three and lose it. A fill that finds such a way, other than its own,
therefore writes nothing and passes again as a repair of its set that carries the fill:

#. C1 checks each way against the state of the set, read from the flops in C1 with every state write of that cycle
   merged in, as for the C2 state read. A way that a fill in C2 makes valid arrives through the bypass with a fresh
   codeword and cannot be bad.
#. The fill's C2 writes no tag, state or LRU and raises no fill event. A fill that entered C0 behind it is dropped
   in its C1 in the same way, and no fill enters C0 in that cycle.
#. In that C2 the fill queue moves its issue pointer back to the oldest fill whose tag is not written, which is
   this one, and marks that entry.
#. A marked entry enters C0 at the fill's rank as a repair of its set. It reads all three copies, and C1 merges the
   fill's way into the repaired row. Its C2 writes that row to all three copies, reports the tag event, and writes
   the fill's state and LRU and raises the fill event, as a fill does. The entry then loses its mark.
#. When the repaired row still holds a lost way other than the fill's own, the marked pass instead writes the lowest
   such way I, as any repair does, and passes again with its mark kept.

The decision is made in C1 and registered with the C2 tag write and bypass flags, and the tag write enable stays a
flop. A fill that finds no bad way never reads a load copy and never waits, and the fill rate does not change. A fill
that finds one pays one more pass through the control pipe (about four cycles), and one more for every further lost
way, because a repair drops one lost way at a time. Because the repair carries the fill, the fill needs no later
lookup of the control copy, and a way with stuck bits in that copy cannot send it round again.

We worked through these cases:

- A tag repair racing a fill. A repair of the set in C2 while the fill is in C1 hands the fill its row through the
  bypass and its state write through the merge. A way that it repaired or dropped then causes no pass. A repair that a
  load asked for while a marked fill waits goes first, because repairs rank above fills, and the marked pass then
  repairs the same row again. A repair in C0 while a fill that passes again is in C1 reads the RAMs, because that
  fill writes nothing.
- A stuck pair under a dirty way. Way 3 holds line A in M, two bits of its control copy are stuck, and the load copies
  are clean. Every fill into the set finds way 3 bad and passes once. Its marked pass takes way 3 from a load copy
  and writes the fill in the same C2, whatever enters C0 around it, so no fill waits for a probe or another repair.
- Both load copies busy for many cycles. The fill no longer needs them. Its repair takes all three copies for one C0
  cycle like any repair, and loads of other sets that read tags in that cycle replay with ``RP_TAG``. The delay does
  not depend on how busy the pipes are.
- A dirty and a clean way. Way 3 holds line A in M, its control copy has two bits flipped and both load copies are
  clean. A fill of line B into way 5 finds way 3 bad in C1 and passes again. The repair takes way 3 from load copy 0,
  writes the row to all three copies and reports a corrected tag event, and the fill then writes B. A stays in M with
  its data. Before this rule the fill wrote the bad codeword to all three copies whenever both load copies were busy,
  and the next repair dropped A and marked the set lost. When all three copies of way 3 are bad, the repair drops it
  either way: an M way marks the set lost as below, and an E or S way is written I without a mark and is fetched again
  at its next miss.

The control pipe asks for a repair as well. A probe or drain check that finds its line in no way while a valid way
of the control copy is uncorrectable may be looking for that way, so it does not act on the miss: the probe goes
back to waiting (as if cancelled) and the drain check answers NEED_M without taking a miss. The drain check's
request goes into the register of the loads' requests. The probe's request is held in the probe register and
ranks above that register, so loads that keep asking for repairs of other sets cannot hold it back. The repair then
takes C0 ahead of both, and its tag write pulses ``retry_o``.

When the lost way was in M, the set is marked in a 64-bit lost-set register, which only ``rst_ni`` clears. Every
grant beat written into a marked set is stored with ``ECC72_POISON_CHECK``, as a corrupt beat would be. A probe
that finds its line in no way of a marked set answers with corrupt data (see Probes). A second 64-bit register
marks every set that lost a way in any state, also cleared only by ``rst_ni``. A probe that finds its line in no
way of such a set marks the line for the load queue, since loads of a lost line were never marked.

Drain lane
~~~~~~~~~~

The drain accepts a ``lcr_drain_req_t`` on a valid/ready handshake and latches it whole into one of sixteen slots.
Slots are used in order as a ring, and the oldest slot is freed in the cycle of its response, so it can take a new
entry from the next cycle. A one-word partial entry stays about ten cycles from accept to its write, so the ring
needs more than ten slots to carry one entry a cycle with room for words that wait on loads. We took sixteen, a
power of two, so that no slot pointer can name an entry outside the ring.

Each slot passes two steps in arrival order, and each of its words then passes the word window:

#. Tag check. The oldest unsent slot is offered to the control pipe, one a cycle.
#. W0 word feed. The oldest checked slot that hit moves one word a cycle into the word window, lowest word first,
   while the window has a free entry. A full word (all eight mask bytes) is encoded on the way and enters ready to
   write. A partial word enters with its bytes and mask and needs a read.

The word window holds eight words in arrival order. Each cycle the pick chooses up to two accesses for the next
cycle from the window, into two slot registers:

- Slot A writes a ready word.
- Slot B reads a partial word, or writes a second ready word when no read is picked.

A word may be picked when no access to it is picked or in flight, when its RAM is not in the load forecast
(``load_next``, see RAM arbitration) and when the following hold:

- a read, when no older word in the window has the same set, way and word, so a partial word always merges over the
  bytes of an older entry;
- a write, when no older word in the window has the same set, way and word, and for the last word of an entry, when
  no older word of the same line (set and way) is in the window. The words of one entry can then be written back
  to back in any order, but the last one only after all the others have been granted, and the entries of one line
  finish in order. A refused write stays in the window and keeps every younger write of its word behind it.

Slot A takes the oldest write that may be picked and slot B the oldest read, chosen side by side so that neither
select waits for the other. When the two are on one RAM, the younger of them waits. When no read may be picked,
slot B takes the second oldest write, if it is on another RAM than slot A's and the two are not both last words
of their entries, because the response port takes one DONE a cycle. Words of different lines may pass each other.

A word at the window head that the forecast alone kept from a pick is passed over. In the next cycle the pick
ignores the forecast for that word, and the drain access takes the RAM from a load. While a probe waits on a pinned
line (``drain_urgent``), the pick ignores the forecast for every word. Without these two rules a word could wait
behind loads without bound, and a pinned word could hold a probe.

The slot registers drive the RAMs in the cycle after the pick. Only a fill beat, a line read, a data scrub or a pass
of a held line can refuse them. The grants come late in the cycle, so they only set flops: a written word leaves
the window at the next edge, and a refused word is freed for the pick one cycle later. Until then both stay in the window, busy, and
still hold back younger words of their address or line. A granted read returns the old word in the next cycle
(W1), when it is decoded and corrected, the new bytes are merged over it, and the word is encoded back into its
window entry, ready to write. The slot registers and W1 keep the window index of their word, and every cycle each
index is lowered by the number of words that leave below it, so it follows the word as the window moves up. State
changes of a cycle (a freed refusal, a merge, a new pick) are made on the entries before they move.

Because both picks are registered, the RAM address and write data of the drain come from flops, except that the
RAM address select waits for the held-line compare in L2 (see Timing notes). The pick itself starts from the window
flops and the forecast flops, and ends in the slot registers.

A full line of partial words streams at one word a cycle when loads leave the RAMs free, with the read of one word
and the write of an earlier one in the same cycle. Its last word waits until the write before it has been granted,
which costs one cycle an entry. An entry of eight partial words therefore has its last write in its fifteenth
cycle, counted from its first word entering the window, when nothing keeps its words from their RAMs. One-word
entries of different lines stream at up to one read and one write a cycle, or two writes of full words.

A word is written with check bits that always decode as uncorrectable (the ``ECC72_POISON_CHECK`` pattern) when the
entry is poisoned, or when the word is partial and the old word is uncorrectable. A correctable old word is corrected
by the merge.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Status
     - When
   * - DONE
     - in the cycle of the entry's last write, or from W0 for a hit entry with an empty mask
   * - NEED_M
     - from W0, when the tag check found the line absent or in S, or when an older entry of the same line still in
       the drain got NEED_M

The last write owns the response port. A response from W0 waits for a cycle without one. Responses of one line
are in slot order. Entries of different lines can answer in any order, because a NEED_M can overtake the writes of
an older entry and a word can pass a queued word of another line.

The same-line rule keeps stores to one line in order. Because the miss path can bring a line to M between two tag
checks, a younger entry could otherwise write before an older one that was refused.

The store buffer parks a NEED_M entry until ``retry_o``. The cache pulses ``retry_o`` one cycle after any event
that can let a refused miss succeed (see Events). An event between an entry's tag check and its NEED_M would be
lost, so the drain remembers events per slot and asks for one more retry with such a response.

Entries meeting on one word or line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Two entries of one line can follow each other through the drain. A partial word is not read while an older word
  of the same address is in the window, so it always merges over the older entry's bytes.
- A line is pinned from its tag check result until its entry is answered. Probes to a pinned line wait, and a
  pinned way is removed from the victim choice.
- When a load and a drain write meet on one RAM in one cycle, the write wins and the load replays, unless the load
  is a pass of a held line under a waiting probe, which refuses the write. A load that reads
  a word before the write returns the old bytes, and the store buffer covers them because it frees the entry only
  after DONE.

Victim choice
~~~~~~~~~~~~~

There are three victim ports, one for the set of each load pipe in L2 and one for the set of the control pipe's C2.
The victim is registered with the miss and used in the allocation stage one cycle later.
Each names a way outside its block mask. An allowed way in state I is taken first (the lowest one). Otherwise the
LRU tree is walked, and at each node the walk turns to the other child when the preferred subtree holds no allowed
way. A port is invalid when every way is blocked. A way is blocked when it is:

- reserved by a miss entry (also one that waits for an MSHR) or by a fill whose tag is not yet written;
- in post-grant hold;
- pinned by the drain;
- matched by the op in C2 (so an eviction never meets a probe or drain check on one way);
- being read for a probe;
- the victim or upgrade way of a miss in the allocation stage in the same set.

The three walks are independent. When pipe 1 or the drain chose the same way of the same set as pipe 0 in one
cycle, the allocation stage refuses the second one.

Miss path
~~~~~~~~~

The miss path has 20 miss entries of one line each and 16 MSHRs. A miss entry records the line, whether it
acquires M, the way it fills, whether its victim's data is still being read, whether its first beat is in, and
whether a load or the drain waits for it. An MSHR is one of the 16 ``source`` values of the link, and it belongs to
the entry whose acquire is outstanding under it. An entry therefore takes an MSHR when its acquire leaves and gives
it back with its last grant beat. Up to four entries can wait for an MSHR in the acquire queue, with their way
reserved and their victim already evicted. We keep one entry per line, and a line in the fill queue counts as in
flight until its tag is written.

Allocation
^^^^^^^^^^

Misses are found in the load pipes' L2 and in the drain's tag check in C2. A load that hits in no way, is not tag
busy and has no tag error is a miss. Each miss is registered with its line and victim and decided one cycle later,
in the allocation stage (L3 for a load, C3 for the drain). The fill queue lookup is made there from the
registered line. The line compares against the miss entries, the release slots and the other misses of the stage
are made in L2 and C2 instead, and only their one-hot results are registered. An entry or release slot written in
the allocation cycle in between takes the compare of the miss that wrote it, so a second miss to a line in the
cycle after the first one still finds the new entry and joins it. Each miss has one outcome:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - line in a miss entry (with or without an MSHR), or in the fill queue before its tag write
     - load joins, ``mshr_wait`` with that entry's wake id. A drain joins an M acquire and is refused by an S one.
   * - line allocated in this cycle by another source
     - joins that allocation
   * - line in the fill queue with its tag written since the compare
     - load replays at once (``busy``), the drain does not allocate
   * - line waiting for its release-ack
     - refused
   * - link in reset, or a probe waits on a line in post-grant hold or on a pinned line
     - refused, joins included
   * - no free miss entry, no allowed victim, or no write-back slot or buffer for the victim
     - refused
   * - victim way blocked since it was chosen, or taken by pipe 0 in this cycle
     - load replays at once (``busy``), the drain does not allocate
   * - otherwise
     - allocated, ``mshr_wait`` with the new entry's wake id

A miss is allocated whether or not an MSHR is free. Every MSHR busy only means that its acquire waits in the
queue.

The allocation stage checks the registered victim again against the blocks of its own cycle: the reserved and
held ways, the pins, the way read for a probe, and every way whose tag the op in C2 matched (only for a victim
that was not in I). The state and tag of the victim cannot change in between, because every way that a state
write or tag write of the compare cycle touches was blocked when the victim was chosen.

A refused load reports ``mshr_full``. A load that loses its slot or its victim reports ``busy`` and replays with
RP_TAG. The drain gets NEED_M on any miss and waits for ``retry_o``.

Two entries can be allocated a cycle. Slot 0 belongs to pipe 0 and takes the lowest free entry. Slot 1 takes the
highest free entry and belongs to the drain when the drain allocates, otherwise to pipe 1. A pipe 1 miss that needs
slot 1 in a cycle in which the drain takes it reports ``busy`` and replays at once (RP_TAG). The drain needs two
free entries to allocate, so pipe 0 never loses one to it.

A load acquires S and a drain acquires M. A drain miss on a line present in S upgrades in place: the entry takes
the line's own way, nothing is evicted, and loads keep hitting the S copy until the probe or the grant changes it.
The upgrade is refused while that way is reserved or held.

The victim is evicted at allocation, also when the entry has to wait for an MSHR. Its state is written I in that
cycle, the way stays reserved by the entry, and a write-back slot takes the line: REL for an E or S victim,
REL_DATA for an M victim, which also takes a data buffer and queues a line read. The victim's tag is selected in
the allocation stage by the registered victim way, out of the load pipe's L2 row registered with the miss (a load
with any tag error does not allocate, so the raw tag is right) or out of the corrected C2 row.

Wake ids
^^^^^^^^

A load that is told to wait gets the wake id of its entry in ``ld_mshr_id_o``, and ``fill_mshr_o`` carries the
same id when the entry's fill has written its tag. The wake id is the entry number (5 bits) under a generation bit
that the entry flips when it frees. A fill event of the entry's previous miss therefore never wakes a load of
the next one, although the two can come a few cycles apart (the fill event follows the last beat by about four
cycles, and the entry can be allocated again from the cycle after that beat). Without the generation bit such a
load would replay before its own fill and join again, which costs a pipe slot and counts the load twice for the
post-grant hold.

The generation bit does not cover an entry that is allocated twice more before the fill event of its first use,
which needs two full misses inside the fill queue's wait. A load woken that way replays early and joins again. It
is never lost, because a fill event is never missed.

Acquire, grant and fill
^^^^^^^^^^^^^^^^^^^^^^^

The allocation pushes the entry number into the acquire queue, which has a place for every entry. From the next
cycle the queue head is offered on ``acq_o`` whenever an MSHR is free, with the lowest free MSHR as ``source``.
When every MSHR is busy, the head is offered in the cycle in which a last grant beat is accepted, on that beat's
MSHR, as the interface specification allows. An offer that is not accepted keeps its MSHR until it is, so the
message is stable on the channel although MSHRs can free meanwhile. The acquire takes the MSHR when it is accepted, and a 16-entry table records which entry each MSHR
serves. ``addr`` is the line address with zero offset, ``size`` is ``SIZE_D`` and ``data`` is zero. The queue is in
allocation order, so entries that wait for an MSHR get them in the order they were allocated.

A grant beat names its MSHR in ``source``, and the table gives its entry. Grant beats are accepted into one
register (G1) and written from it in the next cycle, straight into the four banks of the line's sub-bank. Check
bits are stored as received. A beat with ``corrupt`` set is stored with ``ECC72_POISON_CHECK`` added to its check
bits, so every word of it decodes as uncorrectable. A first beat whose entry still reads its dirty victim waits in
G1 and holds ``gnt_ready_o`` low until that read has taken its second half. The last beat never waits, because the
first one did. An entry waits for an MSHR for at least a cycle, so its victim read has normally finished before
its first beat could arrive.

The entry and its MSHR are freed when the last beat is accepted. The beat pushes a four-entry fill queue with the
line, way, granted state, ``sink`` and wake id. Each fill queue entry takes the control pipe once, in order, to
write its tag row and state. One cycle after that C2, ``fill_valid_o`` and ``fill_mshr_o`` wake the loads that wait
for the entry, and the grant-ack with the entry's ``sink`` is offered from the cycle after C2. The fill queue entry
leaves with its grant-ack. ``gnt_ready_o`` is low when the fill queue has no room.

MSHR lifetime
^^^^^^^^^^^^^

With 16 MSHRs of 64 bytes and the L2 at 40 cycles from acquire accepted to last beat, an MSHR that is busy exactly
those 40 cycles gives 16 x 64 / 40 = 25.6 bytes a cycle. A stream of misses keeps entries waiting in the acquire
queue. When a last beat of MSHR s is accepted in cycle F, the head's acquire is offered on s in the same cycle F
and, with the channel ready, accepted in F. The MSHR is therefore idle for no cycle between two misses, and its life
is the 40 cycles of the L2. Offering the acquire only in F+1, from flops alone, gives 41 cycles and at most
16 x 64 / 41 = 24.98 bytes a cycle, below the target before any loss at the start and end of a stream. The fill queue, the tag write and the wake take no MSHR time. A dirty victim does not add to it
either, because its line read is queued at allocation and done long before the first beat.

The queue keeps the link busy only while it holds an entry at each last beat. It is refilled by the misses of new
loads and of refused loads. A refused load waits for ``mshr_freed_o`` and comes back through L0 to L3 about seven
cycles after the event that woke it, and the event of a grant goes out one cycle after its first beat, because
the entry frees with the last beat right behind it. At 25.6 bytes a cycle an MSHR frees every 2.5 cycles on
average, so four waiting entries cover that loop.

A miss that finds an MSHR free and the queue empty is allocated in L3 and offered in the next cycle, two cycles
after its tag compare found it. The acquire is not sent from the allocation stage itself, because that would put
the entry lookups in front of the link outputs.

Entries that wait for an MSHR
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

An entry in the acquire queue is a miss like any other, only its acquire has not left yet:

- Its line is absent from the cache, so a probe for it answers I at once, as it would with the acquire
  outstanding. A probe for its victim finds the victim in its release slot and waits for the release-ack. An
  upgrade entry keeps its S way, and a probe of that line answers S and writes I or S as usual. The ACQ_M then
  finds the L2 with the port in I or S, which it takes in either case.
- Loads join it and are told to wait with its wake id. A flush never cancels an entry, so an entry whose loads
  were all flushed still sends its acquire and writes the line.
- Its victim was chosen against the drain's pins and rechecked at allocation, and its way is reserved for every
  victim port from allocation on, so the pin rules (DR-03) hold as before. A drain check of its line finds the line
  absent or in S and joins or is refused as a drain miss. The drain's two RAM slots (DR-10) are not touched.
- A dirty victim's line read is queued at allocation and corrects its words on the way out, as for any eviction.
  Fill beats are checked and stored when they arrive, so ECC and the lost-set rule see no difference.
- While a probe waits on a held or pinned line, no new entry is allocated and no new acquire is offered, so a
  queued entry waits for the probe to be answered (see Post-grant hold and Probes).
- ``rst_ni`` clears the queue with the entries. After it, queued acquires wait for the end of the link reset like
  every other message.

Post-grant hold
^^^^^^^^^^^^^^^

When a fill whose entry had a waiting load or drain writes its tag, the line enters a 24-entry hold tracker, and
probes to it wait. The tracker has a place for each of the 20 miss entries and the four fill queue entries. The
hold ends when both of its parts have ended, or after 128 cycles (``HOLD_CYCLES``) counted only while a probe for
the line waits. A held way is never a victim. A tag repair that loses the held way writes it I, and the hold ends
in that cycle, so the line can be fetched again into any way and a later probe of it does not wait.

The held line is the line in the probe register while that probe waits on a post-grant hold whose load part has
not ended, and the held set is its set. Holds without a waiting probe give no priority. The passes of the held
line go first. The held-line flag and the held way are registered one cycle after the wait begins, and each pipe's
L2 line is compared with the probe register:

- The pass hits in the held way whatever its tag copy shows, as long as the state of that way is not I, so a fill
  tag write, a tag error in its copy or a write of its set while it is in L1 does not replay it. Such a pass asks
  for no tag repair. The way stays in place under the hold, because it is never a victim, the only probe that
  could take the line is the one that waits, and a repair that loses it ends the hold.
- It wins its RAMs over a load of another line and over the drain and the atomic, whose accesses are refused and
  made again later. Two passes of the held line take turns as other loads do. The two pipes share one pointer for
  every RAM, which turns after each cycle with a conflict, also one that a held pass wins over a load of another
  line. A pass over two RAMs therefore loses to the other pipe on every RAM on which they conflict in that cycle,
  or on none, and a waiting load is not promised to win every second conflict with another held pass.
- Line reads and scrubs wait on every RAM of the held set's sub-bank while a load of the held set is in L2. This is
  decided from flops that follow the L0 tag reads, so it applies from the third cycle of the wait. Loads of other
  lines of the set hold them back as well, and so do tag reads whose L2 request turns out invalid.

The flag is taken from the tracker without the holds that end or are replaced in the current cycle. It therefore
clears in the cycle after the hold ends, together with the tracker entry, which is the earliest cycle in which the
probe can enter C0. No held-line pass is made in the probe's C0, C1 or C2, so every pass picked after the probe's
state write is an ordinary one, and an assertion checks that the flag is set only while the probe waits on a hold.

Without these rules, fill tag writes and loads of other lines woken by their own fills took the waiting loads'
passes long after the last fill beat (``top_hold_subbank``).

The bound must outlast every pass that a waiting load can lose. Whatever takes a pass, the load comes back to L2
five cycles later through the replay loop. While a probe waits on a held line, no entry is allocated and no new
acquire is offered (an offer already on the channel stays), so at most the 16 MSHRs outstanding when the wait
began, and the one held offer, can fill during it. Only their grant beats still take a held line's pass. The L2
must offer the second beat of a grant in the cycle after the first is accepted (interface specification, L2
coherent link), so the two beats are written in consecutive cycles and take at most one pass of a load, unless
the first beat waits in G1 for its victim's line read. That needs an M victim whose read has not finished, and the
four line buffers allow four such grants. The last waiting load can therefore lose these passes:

.. list-table::
   :header-rows: 1
   :widths: 80 20

   * - Cause
     - Passes
   * - grant beats of 17 fills, four of them split by a victim read
     - 21
   * - any request in the first cycles of the wait, before the priority applies
     - 1
   * - the other waiting load of its bank, when the two take turns
     - 1
   * - a correctable error, after which the correction buffer serves the next pass
     - 1

The first pass comes within five cycles of the start of the wait, because the waiting loads are woken before the
grant-ack. That gives 5 + 24 x 5 = 125 cycles, and we took 128. Each further waiting load of the same bank adds one
pass. The count assumes that a load that lost its pass is the oldest load ready to replay on its pipe, as the
waiting loads of a fill normally are. An older replay on the same pipe delays it by one cycle, which is not counted.
Loads refused for an MSHR during the wait are not woken until it ends (see Marks and events), so they do not
become such older replays.
The drain part needs control pipe slots instead, and the coherence note counts those (at least 19 cycles for 16
MSHRs).

- Load part. Each entry counts the load misses that were told to wait for it (its allocation and every join, up to
  two a cycle), and the fill queue keeps counting joins until the tag write. The hold takes that count, and the
  joins of the tag write's own cycle one cycle later, and each
  load pass that reads the line's data (a granted hit on the held set and way in L2, also one served by the
  correction buffer) takes one off it, so two pipes in one cycle take two and a pass over two RAMs takes one. The
  load part ends at zero, or earlier under a waiting probe once no load waits for the line any more (see Waiting
  loads). A hit that lost its RAM does not count, because that load replays and has not used the line.
- Drain part. It ends with a drain tag check hit on the line.

While a probe waits on a held line, no miss is taken at all (no allocation and no join), and no drain check of that
line starts unless the drain is the op the hold waits for.

Note that the cache cannot tell a waiting load from another load of the same line, so a load that reads the line
ahead of a waiting one also takes one off the count. It is told to wait only once per fill, because a stale fill
event no longer wakes it (see Wake ids), except in the double reuse case described there. A waiting load that is
flushed never reads the line and stays in the count, and only the waiter table ends its hold early.

A new hold takes the lowest free tracker entry. Only when all 24 entries are in use does it replace the oldest one
by age, which then ends early, and an assertion checks that no live hold is replaced while an entry is free. Before
this rule, a new hold took the next entry in turn and could replace a drain's hold with most entries free. A probe
then took the line before the drain wrote it, and the drain acquired it again (``top_probe_on_grant``).

The ages of live holds step together and a new hold starts at 0, so the oldest hold is the one written first. The
tracker keeps a write-order matrix (one bit per pair of entries, updated by every new hold) and takes the entry
written before all others, which needs no compare of ages. An assertion checks that the matrix orders every two
live holds as their ages do.

The tracker also asserts that no miss allocates a line that has a live hold, so no hold outlives the way it names.

A hold whose ops were all flushed sees no hit, and without a probe its counter never runs. Every hold therefore also
ends 256 cycles after its fill (``HOLD_AGE``), so that its way returns to victim choice. The way of an upgrade
(a drain miss on a line in S) is checked against miss entries, unwritten fills and the holds of other lines only. A hold on
the upgrade's own line does not block it, because the upgrade keeps the line in its way. Before this rule, a drain
that had to upgrade a line held for flushed loads retried for as long as the hold lasted, and with no probe for the
line that was forever (``top_random_fast_1`` under the Verilator seed hung at its final fence).

Waiting loads
^^^^^^^^^^^^^

The count never learns that a waiting load was flushed or has gone to wait for another line. Without more, a probe of
a line whose waiting loads were all flushed waits the whole bound and blocks the probe channel. The hold tracker
therefore also keeps a waiter table, with two places for each load queue entry, each holding the wake id of a fill
that the entry's load waits for. The cache gets the load queue entry of every pass with its L2 request
(``ld_lq_idx_i``, for a vector access the entry of its operation) and the entries that a flush kills (``lq_kill_i``).

- A pass that is told to wait in L3 writes its wake id and bit 6 of its line address into a place of its entry: the
  place that holds the same bit, else a free place, else the older place. The second place serves the two halves of
  a split load, whose lines always differ in that bit, and the two lanes of a vector operation. When both pipes
  write one entry in a cycle (the two halves of a vector window that crosses a line), pipe 0 takes the place that
  the rule gives and pipe 1 takes the other, which an assertion checks.
- A place is cleared when a pass of its entry with the same line bit leaves the cache in L3, either as a granted
  hit or denied (``ld_deny_i``), because such a pass never waits for that fill again. Places are also cleared when
  their entry is killed, and when a miss entry is allocated under a wake id, generation included, which clears
  every place still naming that id. A place naming the entry's previous generation, whose fill may still be
  queued, is kept.
- The load pipe denies a load that the store queue and the CSB cover completely, from the registered forwarding
  result, so such a load neither allocates nor joins a miss and writes no place, and a later pass of a load that
  waited and is now forwarded clears its place.
- A replaced place counts as a load that has left, because that load no longer waits for the fill.
- The kill mask is registered on entry and applied in the next cycle, and a write of that cycle to a killed entry is
  dropped. A wait reported in the cycle of its flush or in the cycle after is therefore never kept. Otherwise a write
  wins over a clear of the same cycle, and the load that allocates a miss entry keeps its place.

While the probe register waits on a hold whose load part has not ended, the hold's wake id is registered, every place
is compared with it in the next cycle, and the result is registered again. When no place names the id, the load part
ends in the following cycle, as if its count had reached zero. No load is told to wait while a probe waits on a held
line. The table can only lose places during the wait, and the two cycles of delay lose nothing. Holds without a
waiting probe still end by their count or by ``HOLD_AGE``, because only a waiting probe pays for a hold that lasts.
One compare against the probed hold is enough.

The table has 72 entries, each with two places of a valid bit, a 6-bit wake id and a line address bit, and one bit
that names the older place. The compare takes 144 ids against one registered id into one flop. Every entry works
out from its own places which place a wait of each pipe would take, so a wait is written on the compare of its load
queue entry alone and the entry is never read out of the table first.

We worked through these cases:

- A flush in the cycle of a grant. The last beat of a line with two waiting loads is accepted in cycle t, and a flush
  in t kills both. Their places clear in t+1. The fill still completes, writes its tag and makes a hold with a count
  of two. A probe can come only after the grant-ack. It waits on the hold, the compare of its second wait cycle finds
  no place, and it enters C0 in its fourth wait cycle instead of after 128.
- A load replaced in the tracker. A split load at the ROB head has its low half waiting for line A and its high half
  for line B, one place each. A tag repair drops A's way before the low half reads it, which ends A's hold, and the
  low half misses again and waits for the new fill in the place of its old wait, since A's line bit is the same. B's
  place stays. A vector operation whose two lanes wait on lines with the same bit, or whose accesses wait on three
  lines at once, replaces a wait that is still live, and that line's hold may then end under a probe before the
  access reads it. The access misses again, which costs time but never data. A hold that the full hold tracker
  replaces ends early as before, and the places naming it clear when its wake id is allocated again. A hold still
  live under an id that is allocated again loses its places in the same way.
- A store and a forwarded load. A store to absent line X waits in the CSB while the drain's ACQ_M is out, and a
  younger load of the same bytes is covered by the CSB. Its pass is denied, so it takes no place and adds nothing
  to the count, and a probe of X after the grant-ack waits only for the drain part. Had it been told to wait before
  the store data arrived, its forwarded pass clears its place, and the probe's compare finds none.
- A probe that arrives before the last load leaves. Of two waiting loads, one reads the line, which takes the count to
  one and clears its place, and then the probe arrives and waits. If the other load reads the line, the count reaches
  zero and the hold ends as before. If it is flushed in cycle f instead, its place clears in f+1, the compare in f+2
  finds none, the hold ends at the end of f+3, and the probe enters C0 in f+4.

Write-back buffer
^^^^^^^^^^^^^^^^^

The write-back buffer has 16 release slots and four line buffers. A slot holds the line and the victim's state from
allocation to release-ack. A line buffer holds M data from the line read until the last REL_DATA beat is accepted.
Sixteen slots let a stream of misses evict while the release-acks of earlier evictions are still on their way. A
miss whose victim finds no free slot is refused.

Releases leave in allocation order. A release leaves once the load queue has the eviction's mark and, for REL_DATA,
once both halves of the line are in the buffer. Line reads correct each word on the way into the buffer, and a
half with an uncorrectable word is sent with ``corrupt`` set. ``rack_ready_o`` is high whenever the link is up. A
release-ack frees the slot whose release was accepted for that line.

A probe to a line in a release slot waits for the release-ack and then answers PACK with ``had`` I. A miss to such
a line is refused.

Line reads
^^^^^^^^^^

One engine reads a line in two cycles (half 0, then half 1). A pending probe read goes first, then the dirty
victims in allocation order. The words come back the cycle after each grant. The way being read for a probe is
kept out of victim choice until its data is in.

Probes
^^^^^^

One probe is handled at a time. ``prb_ready_o`` is high when the link is up and the probe register is empty. The
probe waits in the register while any of these holds for its line:

- a release is outstanding (until release-ack);
- the drain has the line pinned, or a drain check of it is in C1 or C2;
- the line is in post-grant hold.

While it waits on a pinned line, the drain's picks ignore the load forecast from the next cycle. A held probe stays
at the head of the probe channel.

A probe that finds the line in M answers PACK_DATA with two beats, beat 0 first, once the line read is in. Every
other probe answers one PACK beat, except the lost-set answer below. ``had`` is the state found in C2 (I when the
line is absent, also while its miss entry waits for an MSHR or its ACQ_S or ACQ_M is outstanding). A probe to a
line with an upgrade in a miss entry answers S, and the entry keeps its way.

A probe whose C2 finds no way holding its line, while the lost-set bit of its set is set, may be looking for the
lost M line. It answers PACK_DATA with ``had`` I and both beats corrupt, with zero data and check bits. The probe
register notes in C2 that the answer is lost and asks the line read engine for a read as for an M line. The engine
takes the request in its usual order but makes no RAM access. It spends one cycle on each half, writes zero words
marked corrupt into the probe buffer, and raises one uncorrected line read event for half 0, with syndrome 0 and
the line address. The answer therefore shares the line read's event port without a conflict, and its event comes
before the first beat. A probe that saw its line in a release slot while it waited was released, not lost, and
answers PACK with ``had`` I as before. The lost-set answer marks the loads of its line (see Marks and events).

The probe's state write in C2 is what answers it, and the probe-ack message follows later. A miss that sees the
new state can therefore send its acquire for the same line before that probe-ack leaves (an ACQ_M from S after
PRB_TO_S, for example), and an acquire sent after a release-ack can precede the PACK of a probe that waited for that
release. The two go on different channels, so this matches the message model, where the L2 takes no acquire for a
line until the transaction that sent the probe has ended.

Answer bound
^^^^^^^^^^^^

Every reason for the probe register to wait ends within a bound, and the interface specification gives the bound
from a probe's handshake to its first probe-ack beat (637 cycles). The rules above left four ways for other
traffic to push a probe back without limit, which these rules close:

- A probe that was free to enter C0 but lost it to a repair or a fill goes first at the next open C0 cycle. Fills
  at the full grant rate could otherwise take every open cycle.
- While a probe waits on a pinned line (a drain pin, or an atomic's pin with the LR hold), no miss is taken and no new
  acquire is offered, as for a held line. Only the grants already due (17 at most) and the dirty victims already
  queued for their line read (4 at most) can then take a RAM from a pinned access.
- While a probe waits on a pinned line, no data scrub enters C0. Only the scrubs already past C0 (3 at most) can then
  take a RAM from a pinned access.
- While the probe's line read waits in the line read engine, a line read that a fill beat refused lowers
  ``gnt_ready_o`` in the next cycle. Each half is then granted within three cycles.

The parts of the bound come from the design as follows:

- The post-grant hold lasts at most ``HOLD_CYCLES`` of the probe's own wait.
- Once the hold has ended, the drain finishes the entries that pin the line. With the load forecast ignored, an entry
  of eight partial words takes 15 cycles from its first word to its last write (Drain lane), and the next entry starts
  within two more. The 16 slots take at most 16 x 17 = 272 cycles. No new check of the line starts meanwhile. A
  refused drain access is picked again three cycles after its refusal, and the second and third rules leave 34 grant
  beats, 8 line read cycles and 3 scrub writes that can refuse one, 45 x 3 = 135 cycles in all.
- An atomic starts only with the drain lane empty. Its pin, the LR hold of 64 cycles and a following SC included,
  needs fewer cycles than the drain's 272 and meets the same refusals.
- A probe that finds its line absent beside a valid way that is uncorrectable in the control copy goes back to waiting
  and asks for a repair from its own register, which enters C0 first. The repair takes C0 within three cycles, the
  probe follows within five more behind its tag write and one op of higher rank, and a round takes at most 10
  cycles. Each repair clears or drops one way, and the eight ways cost at most 80 cycles.
- After its last wait the probe is in C2 within 5 cycles: one op ahead of it in C0, two cycles of tag writes, then
  C1 and C2.
- The line read of an M line waits for at most one victim line already in the engine and takes 16 cycles to the
  first beat at most.

A probe of a line in a release slot waits for the release-ack, which only the L2 can give. The interface therefore
counts its bound from the release-ack. The link reset drops a probe in flight.

Marks and events
^^^^^^^^^^^^^^^^

``line_mark_valid_o`` and ``line_mark_o`` carry one line a cycle to the load queue for the load-load check, on two
ports: port 0 for probe marks and port 1 for eviction marks. A probe that removes or downgrades a present line marks
it in its C2, ahead of its probe-ack, and so does a probe that finds its line absent in a set that lost a way to tag
errors, unless it waited for its line's release-ack. An eviction is marked from its release slot in a later cycle,
before its release leaves. Probe marks go first, so port 1 is valid only in a cycle without a probe mark. Each line
has its own port because the probe's mark valid comes late from the C2 state read, and selecting the line with it
would put that read in front of the load queue's compares.

Any of these events pulses ``mshr_freed_o`` and ``retry_o`` one cycle later: a first grant beat accepted, a miss
entry freed, a fill tag written, a
release slot freed, a probe answered, a post-grant hold ended, a drain entry done, a drain miss that lost its way in
C3 or met its line's tag write, and the end of the link reset.
The events are more than strictly needed, and a load or drain that retries too early is refused again.

While a probe waits on a line in post-grant hold, no miss is taken, so ``mshr_freed_o`` stays low and the events
of that time are dropped for loads. It pulses one cycle after the wait on the hold has ended. Without this rule,
loads refused under the wait came back after every drain entry done and filled the replay loop of their pipe ahead
of the held line's waiting loads. ``retry_o`` is not held back. A wait on a pinned line stops misses as well but
leaves ``mshr_freed_o`` as it is, so loads refused then come back on the usual events and may be refused again.

Link reset
^^^^^^^^^^

``link_reset_req_o`` rises in the first cycle after ``rst_ni`` and stays high until ``link_reset_ack_i`` is sampled
high. Until the cycle after that, every L2 channel is idle (no valid, no ready) and every miss reports
``mshr_full``. The end of the link reset is an event, so those loads replay.

A grant or probe that the L2 had offered when ``rst_ni`` fell can stay valid into the link reset and is then
withdrawn without ready, since the L2 drops it at the latest at the acknowledge. The hold checks on the grant and
probe inputs therefore apply only while the link is up.

Timing notes
^^^^^^^^^^^^

We expect these paths to be the tightest:

- the victim walks in L2 and C2, from the state and LRU flops of the set through the block masks into the
  allocation stage registers. The C2 walk also starts from the state read of the op's own way.
- the allocation stage, from the registered misses and match vectors and the fill queue lookup into the entries,
  the eviction state writes and the write-back slots, and through ``ld_mshr_wait_o`` and ``ld_mshr_busy_o`` into
  the load pipe's L3 outcome and the load queue. The full line compares of the 20 miss entries and 16 release
  slots were on this path before and failed at 2.5 ns, so they moved into L2 and C2, where they run from the
  physical address and the C2 line beside the victim walk.
- the grant input, from ``gnt_i.source`` through the MSHR table and the entry's set and way into G1.
- the MSHR reuse, from ``gnt_valid_i``, ``gnt_i.beat`` and ``gnt_i.source`` through two mux levels to
  ``acq_valid_o`` and ``acq_o.source``, in the time that the input and output delays of the link leave.
- the C1 compare, which starts from the tag RAM output (or the C2 row) and ends in C2 flops. A fill's new way is
  merged into its row in C1, so the row that C2 writes, which C1 and the repair take over as their bypass, comes
  from flops. The C2 tag write and the C1 bypass select (a C2 tag write of the set that C1 reads) are decided from
  C1 and C0 a cycle early and registered, with one copy of the select for C1 and one for the repair, because the
  select drives some 1,200 row bits.
- the C0 tag read set, from the probe register through the probe's hold checks into the address pins of the tag
  RAMs. The set of every other op is chosen first and the probe takes the read last. The load copies read only
  for a repair, so their address is one select among the C2 write set, the repair set and the pipe's own set,
  steered from flops, and never waits for the probe.
- the address pins of the load copies. An earlier RTL missed 2.5 ns by 256 ps there in ``make synth``, on a path from
  the vector group engine's issue register through a lane's window and the compare that let a fill share a load's tag
  read. ``make synth`` of the present RTL leaves no endpoint with less than 123.6 ps. The compare goes with the fill's reads of the load copies. Every RAM input must come from flops through at
  most one select among registered sources, and the pipe's own set is still L0 logic: the window choice of a lane and
  the address add of a scalar load. The vector sequencer can register a lane's tag read a cycle earlier, which adds a
  cycle to each access but keeps their rate. A scalar load cannot without a fifth cycle of load-to-use. Its L0 set
  stays the one input of the tag RAMs that is not a flop.
- the L1 decode of the load copies, from the RAM output through eight tag decoders into the L2 row flops, which
  keeps the RAM data out of everything but its decoders. The way found in L2 still enters the data RAM address in
  the same cycle, as the four-cycle load-to-use needs.
- the fill's decision to pass again, from the control copy through the repair decoders and a reduce over the valid
  ways into the C2 tag write, bypass and pass-again flags. It runs beside the repair's row select, which ends in
  the same stage.
- the waiter compare, 144 six-bit compares against a registered wake id into one flop.
- the L3 error flags of a load, from the RAM outputs through their decoders and the word pick into the load
  pipe's outcome and the load queue.
- the RAM grants in L2. The line compare of a held-line pass with the probe register sits beside the compare of
  the two pipes' lines, and the drain's grants now wait for it as the load grants do, so the drain's RAM address
  select is no longer decided from flops alone.
- the drain's pick, which starts from the window and forecast flops, runs through the eligibility masks and two
  oldest-first selects over eight entries side by side, and ends in the slot registers. The RAM side of the drain
  starts from those registers.
- the correction buffer's serve decision in L2, three 50-bit line compares (one for each entry) beside the fill write of
  the same cycle, which enter the response and the miss registers. The word select of the serve uses the line
  compares alone and leaves out the tag compare. The drain writes are compared a cycle late, as described
  under Correction buffer, to keep the drain's write grant off this path.

Reset
~~~~~

Reset sets every state to I and clears the LRU, the drain slots, the word window, the load forecast, the control
pipe, the miss entries and their generation bits, the MSHR busy flags and table, the held acquire offer, the acquire
and fill queues with their pass-again marks, the hold tracker, the waiter table, the held-line flags, the probe's C0
priority flag and repair request, the grant pause, the write-back buffer and the probe register. RAM contents are
not reset, and a way's state guards its tag and data. ``drain_req_ready_o`` is low in reset and in the first cycle
after it.
The link stays idle until the link reset ends.

Ports
~~~~~

Every output is driven from flops or combinationally from flops and the inputs named in its row, within the cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning and timing
   * - ``ld_tag_req_i[2]``
     - in
     - L0 tag read (valid, set, and the banks the access may read, for the load forecast)
   * - ``ld_req_i[2]``
     - in
     - L2 request (valid, PA, size). The set must equal the one requested in L0.
   * - ``ld_lq_idx_i[2]``
     - in
     - L2, load queue entry of the request, for a vector access the entry of its operation
   * - ``lq_kill_i``
     - in
     - load queue entries that a flush kills in this cycle, registered on entry
   * - ``ld_rsp_o[2]``
     - out
     - L2 response, combinational from ``ld_req_i``. ``granted`` implies ``hit``. ``mshr_wait``, ``mshr_id`` and
       ``mshr_full`` are zero.
   * - ``ld_tag_busy_o[2]``
     - out
     - L2, replay with RP_TAG (tags not readable). Equals ``ld_rsp_o.tag_busy``.
   * - ``ld_mshr_wait_o[2]``, ``ld_mshr_id_o[2]``
     - out
     - L3, the miss of the previous cycle waits for the fill of the miss entry with that wake id
   * - ``ld_mshr_busy_o[2]``
     - out
     - L3, the miss lost its allocation slot or victim, replay with RP_TAG. A miss with neither this nor
       ``ld_mshr_wait_o`` is refused (RP_MSHR_FULL).
   * - ``ld_deny_i[2]``
     - in
     - L3, the request of the previous cycle was denied (PMP, the store queue and the CSB cover every byte, or for
       a vector lane also PMA or a stale epoch). Its miss allocates nothing, its hit does not count for a post-grant
       hold, and it clears its entry's waiter place (see Waiting loads).
   * - ``ld_data_o[2]``
     - out
     - L3 data of a load granted in the previous cycle
   * - ``err_event_o[3]``
     - out
     - drain, line read and tag events for ports 2 to 4 of the error log
   * - ``drain_req_valid_i``, ``drain_req_ready_o``, ``drain_req_i``
     - in/out
     - drain request handshake, ready from flops
   * - ``drain_rsp_o``
     - out
     - one response a cycle, from flops and the RAM grants
   * - ``drain_busy_o``
     - out
     - some drain slot is in use
   * - ``retry_o``
     - out
     - registered pulse, parked NEED_M entries retry
   * - ``fill_valid_o``, ``fill_mshr_o``
     - out
     - registered, the fill with that wake id has written its tag (RP_MSHR wake)
   * - ``mshr_freed_o``
     - out
     - registered, a refused miss may now succeed (RP_MSHR_FULL wake)
   * - ``line_mark_valid_o[2]``, ``line_mark_o[2]``
     - out
     - probe mark (port 0) and eviction mark (port 1), never both, lines from flops, valids from flops and the C2
       state
   * - ``acq_valid_o``, ``acq_ready_i``, ``acq_o``
     - out/in
     - acquire, from flops, and from ``gnt_valid_i`` and ``gnt_i`` when every MSHR is busy (MSHR reuse at a last
       beat)
   * - ``gnt_valid_i``, ``gnt_ready_o``, ``gnt_i``
     - in/out
     - grant beats, ready from flops
   * - ``gack_valid_o``, ``gack_ready_i``, ``gack_o``
     - out/in
     - grant-ack, from flops
   * - ``prb_valid_i``, ``prb_ready_o``, ``prb_i``
     - in/out
     - probe, ready from flops
   * - ``pack_valid_o``, ``pack_ready_i``, ``pack_o``
     - out/in
     - probe-ack, from flops
   * - ``rel_valid_o``, ``rel_ready_i``, ``rel_o``
     - out/in
     - release, from flops
   * - ``rack_valid_i``, ``rack_ready_o``, ``rack_i``
     - in/out
     - release-ack, ready from flops
   * - ``link_reset_req_o``, ``link_reset_ack_i``
     - out/in
     - link reset, request from flops

Error events
~~~~~~~~~~~~

The cache drives three of the five event ports of the error log, each from flops or from decoders fed by flops:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Port
     - Event
   * - 2, drain
     - W1 of a partial word whose old word has an error, with the syndrome and the word's address, or the decode
       cycle of an atomic's read with an error. The drain lane is idle while an atomic runs, so the two never meet.
   * - 3, line read
     - the cycle after a line read grant, when a word of the half has an error. The lowest word in error gives the
       syndrome and address. A lost-set probe answer raises one uncorrected event with syndrome 0 for its half 0.
   * - 4, tag
     - C2 of a tag repair that found an error

Ports 0 and 1 come from the load pipes.

Not built yet
~~~~~~~~~~~~~

- Line reads correct words for probes and releases but do not write them back.
- The RTL does not have these parts of this note yet: the L1 decode of the load copies, the miss and scrub stalls
  under a probe waiting on a pinned line and the grant pause for a probe's line read. Until then the answer bound
  rests on the drain entries, scrubs and victim line reads that a run happens to meet, and the L2 model checks it
  on every probe.
