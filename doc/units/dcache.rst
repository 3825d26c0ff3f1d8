L1 data cache
-------------

The cache holds 32 KiB in 8 ways of 64 sets with 64-byte lines. It is indexed with VA[11:6], which equals PA[11:6],
and tagged with PA[55:12]. Five modules make up the hit path built so far:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``lcr_dc``
     - top of the cache, load responses, victim mask
   * - ``lcr_dc_tag``
     - three tag copies, the L2 way compare of both load pipes, MESI state and pseudo-LRU flops, victim choice
   * - ``lcr_dc_data``
     - sixteen data RAMs, per-RAM arbitration, L3 read align and SECDED check of loads
   * - ``lcr_dc_ctrl``
     - control pipe (today the drain's tag check)
   * - ``lcr_dc_drain``
     - drain lane from the committed store buffer to the data RAMs

Arrays
~~~~~~

Each way stores PA[55:12] (44 bits) with 7 check bits of the (51,44) code, and a set row of 408 bits holds way
``w`` at bits ``51*w`` and up, tag in the low 44 bits. There are three copies of the 64 x 408 tag RAM, one for each
load pipe and one for the control pipe. A tag write goes to all three in one cycle.

MESI state (two bits a way) and a 7-bit tree pseudo-LRU a set are flops. The LRU of a set is touched by every load
hit, one cycle after the hit so that it stays off the compare path. Tree node 0 is the root, nodes 1 and 2 split the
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
     - RAM output registered for L2
   * - L2
     - way compare, tag check, state read, RAM arbitration and RAM address, response ``lcr_dc_ld_rsp_t``
   * - L3
     - RAM output of one or two words, SECDED check, bytes aligned to the load, ``lcr_dc_ld_data_t``

A load hits when a way in a state other than I holds its tag. The compare uses the raw stored tags. The syndrome of
every valid way of the set is checked beside it, and any nonzero one reports ``tag_ce`` or ``tag_ue`` and keeps the
load from using the hit. Invalid ways are not checked because their RAM contents are never reset.

A load that finds the tag port taken in L0 reports ``ld_tag_busy_o`` in L2 and replays with RP_TAG. So does a load
that is in L1 while the set it read is written, because it would compare an old row against the new state.

Without the miss path a miss reports ``mshr_full``, and nothing wakes such a load yet.

A load within a line that crosses a word boundary reads two adjacent banks in one pass. Bank 3 is followed by bank 0
with PA[5] set in the row. L3 returns eight bytes starting at the load's address, taken from the two words
concatenated, and the pipe extends them by size. The data is not corrected. ``ce`` and ``ue`` are computed from
the words the load actually uses, ``ue`` taking precedence, and ``syndrome`` is that of the first used word with a
nonzero syndrome.

L2 path
~~~~~~~

The long path in L2 runs from the registered tag row through the 44-bit compares, the way encode and the RAM row to
the RAM address pins. We kept it short as follows:

- The tag row is registered at the end of L1, so the compare starts from flops.
- Every grant is decided from request flops alone. A live load (valid and not tag busy) requests its RAMs whether
  or not it will hit, and two loads share a RAM when their line addresses and PA[5] of the access are equal.
- The source select of each RAM address mux is therefore early. The three way bits enter at the last mux level,
  through one AND-OR that merges the ways of a shared read.
- The tag check does not gate the RAM request. It only clears ``hit`` and ``granted`` in the response.
- Data correction is not on the L3 path, because a load with a correctable error replays.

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
     - drain, while ``probe_wait_i``
     - both drain slots go ahead of loads, because a partial word cannot be written before it is read
   * - 2
     - loads
     - two loads of the same word share the read. Otherwise one pipe wins and the winner alternates after each
       conflict. A misaligned load is granted only if it wins both its RAMs.
   * - 3
     - drain write slot
     - takes a RAM that no live load requests
   * - 4
     - drain read slot
     - as the write slot, and never on the RAM the write slot uses in the same cycle

Fills, probe and eviction reads and scrubs will rank above loads when the miss path is added. They are not built.

Control pipe
~~~~~~~~~~~~

The control pipe has three stages and takes one op a cycle:

- C0 selects the op and reads the control copy of the tags. A tag write in the same cycle holds C0 because the copy
  has a single port.
- C1 registers the RAM output.
- C2 decodes all eight ways, compares the corrected tags with the op's line and reads the state flops. A way with
  an uncorrectable tag never matches.

The only op today is the drain's tag check. A hit in E or M is a drain hit, and E is written as M at the end of C2.
The result (slot, hit, way) goes back to the drain in C2. The op priority for C0 will be fill, probe, scrub, AMO and
SC, then the drain. No op writes tags yet, so the tag write port is driven low.

Drain lane
~~~~~~~~~~

The drain accepts a ``lcr_drain_req_t`` on a valid/ready handshake and latches it whole into one of eight slots.
Slots are used in order as a ring. Eight slots cover the latency of about seven cycles from accept to the last
write of a one-word entry at one entry a cycle.

Each slot passes three steps in arrival order:

#. Tag check. The oldest unsent slot is offered to the control pipe, one a cycle.
#. W0 word select. The oldest checked slot issues one word a cycle, lowest word first. A full word (all eight mask
   bytes) goes straight on. A partial word first takes the read slot, and it waits until the read is granted.
#. W1 merge. The old word is decoded and corrected, the new bytes are merged over it, and the word is encoded and
   pushed into a four-entry write queue. The queue head writes when the write slot is granted.

The read data is valid in W1 only, so W1 never stalls. W0 issues a word only when the queue has room for it
counting the word in W1. A line of partial words streams at one word a cycle when loads leave the RAMs free, with
the read of one word and the write of an earlier word in the same cycle on different banks.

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

The last write owns the response port. A response from W0 waits for a cycle without one. Responses are therefore
in slot order except that a NEED_M can overtake the writes of an older entry of another line.

The same-line rule keeps stores to one line in order. Once the miss path can bring a line to M between two tag
checks, a younger entry could otherwise write before an older one that was refused.

Entries meeting on one word or line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Two entries of one line can follow each other through the drain. A partial word is not read while a write to the
  same word is in W1 or in the write queue, so it always merges over the older entry's bytes.
- A line is pinned from its tag check result until its entry is answered. ``pin_valid_o`` and ``pin_line_o`` tell
  the probe path which lines must wait, and a pinned way is removed from the victim choice.
- A load and a drain write never meet on one RAM in one cycle. A load that reads a word before the write returns
  the old bytes, and the store buffer covers them because it frees the entry only after DONE.

Victim choice
~~~~~~~~~~~~~

``victim_way_o`` names a way of ``victim_set_i`` outside ``victim_reserved_i`` and the pinned ways. An allowed way in
state I is taken first (the lowest one). Otherwise the LRU tree is walked, and at each node the walk turns to the
other child when the preferred subtree holds no allowed way. ``victim_valid_o`` is low when every way is blocked.

Reset
~~~~~

Reset sets every state to I and clears the LRU, the drain slots, the write queue and the control pipe. RAM contents
are not reset, and a way's state guards its tag and data. ``drain_req_ready_o`` is low in reset and in the first
cycle after it.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``ld_tag_req_i[2]``
     - in
     - L0 tag read (valid, set)
   * - ``ld_req_i[2]``
     - in
     - L2 request (valid, PA, size). The set must equal the one requested in L0.
   * - ``ld_rsp_o[2]``
     - out
     - L2 response, combinational. ``granted`` implies ``hit``. ``mshr_wait`` and ``mshr_id`` are zero.
   * - ``ld_tag_busy_o[2]``
     - out
     - L2, tags were not readable for this load, replay with RP_TAG
   * - ``ld_data_o[2]``
     - out
     - L3 data of a load granted in the previous cycle
   * - ``drain_req_valid_i``, ``drain_req_ready_o``, ``drain_req_i``
     - in/out
     - drain request handshake
   * - ``drain_rsp_o``
     - out
     - one response a cycle, the store buffer frees or parks the entry at the next edge
   * - ``drain_busy_o``
     - out
     - some drain slot is in use
   * - ``probe_wait_i``
     - in
     - a probe waits on a pinned line. Tied low until the probe path exists.
   * - ``pin_valid_o[8]``, ``pin_line_o[8]``
     - out
     - pinned lines, one per drain slot
   * - ``victim_set_i``, ``victim_reserved_i``
     - in
     - victim query of the miss path
   * - ``victim_valid_o``, ``victim_way_o``
     - out
     - victim answer, combinational

Not built yet
~~~~~~~~~~~~~

- Miss path: MSHRs, fills, the fill queue, the write-back buffer, probes, evictions and the L2 link. Loads that
  miss report ``mshr_full`` and are never woken, and a NEED_M entry is never retried by the cache.
- Tag writes, so the control pipe drives its tag write port low. Tests install lines through that port.
- Data and tag scrubs, and the correction buffer for loads. A correctable data error on a load fires the
  ``a_no_data_ce`` assertion. A correctable tag error is reported on ``tag_ce`` but nothing scrubs the row.
- AMO, LR and SC in the control pipe.
