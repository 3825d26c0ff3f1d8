Coherence protocol and control pipe
===================================

The L1 data cache keeps its lines coherent with the shared L2 by MESI over
three channel pairs: acquire (ACQ_S, ACQ_M) with grant (GNT_S, GNT_E, GNT_M)
and grant-ack (GACK), probe (PRB_TO_S, PRB_TO_I) with probe-ack (PACK,
PACK_DATA), and release (REL, REL_DATA) with release-ack (RACK). The L2 is
inclusive and keeps a directory entry per port. Grants always carry the line
in two 32-byte beats and a ``sink`` tag that the GACK returns.

We checked the protocol and the L1 control pipe with two Murphi models before
the miss-path RTL was written. This note gives the rules they settled. Each
rule below is one the RTL must implement, and each counterexample is a
directed test for the miss path.

Channel ordering
----------------

Each of the seven channels is a point-to-point valid/ready link, so it is
FIFO within a port. The beats of one grant, release or probe-ack are
back-to-back on their channel, which the L1 and L2 need only to count beats.
There is no order between channels. The L2 also sends the second beat of a
grant in the cycle after the first is accepted, which the L1 needs for the
bound of its post-grant hold, not for the protocol.

The protocol itself needs no order at all beyond beat order. Per port and per
line, a channel never holds more than one message: one acquire per MSHR, one
probe per L2 transaction, one release per victim, and the answers to each.
The message model asserts this on every send and checks the protocol with the
channels unordered across lines. The L2 may therefore serve lines in any
order, and the testbench L2 model may reorder grants freely.

Message sequences
-----------------

A load miss sends ACQ_S. The L2 grants E when no other port holds the line
and S otherwise. A store drain, AMO or LR miss sends ACQ_M, also from S, and
the grant is always GNT_M with data. E becomes M on a write without a
message.

For ACQ_S the L2 sends PRB_TO_S to the owner only. For ACQ_M it sends
PRB_TO_I to every other holder. The L2 grants once every probe-ack is in and
holds the line busy until the requester's GACK.

A probe is answered from the state the line has when the probe enters the
control pipe. PACK reports that state (I, S or E). PACK_DATA carries the
line when it was M. A probe that finds an ACQ_M outstanding from S answers S
and leaves the MSHR waiting for a GNT_M with data. A probe that finds the
line absent answers I. In a set that lost an M line to tag errors it
answers PACK_DATA with I and corrupt beats instead, and a lost line can
be acquired again by a port the L2 still lists as its holder, as the
interface specification gives under Memory errors.

Victims are released when the miss that evicts them is allocated: REL_DATA
for M, REL for E and S. The write-back buffer keeps the address until RACK.

Rules
-----

The three race rules of the architecture hold, and the models needed more.

Link rules:

- The L2 sends no probe for a line to a port until it has that port's GACK
  for the line (rule 1).
- The L1 holds a probe for a line that has a release outstanding until the
  RACK. After the RACK it answers PACK reporting I (rule 2).
- The L2 takes a release at any time, also while it waits for probe-acks,
  and answers RACK (rule 3).
- A release can overtake an earlier probe-ack of the same line from the same
  port, because the two travel on different channels (case M1). When the L2
  takes a release from a port whose probe-ack is still due, it sets that
  port's directory entry to I and notes it. The probe-ack that follows then
  only delivers its data, if any, and leaves the entry at I.
- The L1 sends no acquire for a line in its write-back buffer until the RACK.
  A miss to such a line replays.
- The L1 may send an acquire for a line as soon as it has answered a probe
  for it, so the acquire can reach the L2 ahead of that probe-ack. The L2
  serves one transaction per line at a time and takes the acquire only once
  the probe-ack is in, as the message model does by taking an acquire only
  for a line that is not busy.
- The L1 sends GACK when the fill queue writes the tag, not at the last beat.
  Until then the line is not visible to the control pipe, and rule 1 must
  cover that window.
- The L2 keeps GACK and PACK ready at all times. Neither may wait on any
  other channel.
- The L2 may send a probe whenever its directory and rule 1 allow it, since a
  held probe costs the L1 nothing but the probe channel.
- The L1 answers every probe within a bound, counted from the probe or from
  the release-ack that it waits for (interface specification, Probe answer
  time).

Control pipe rules:

- Priority is fill tag write, probe, AMO write, ops waking on a held line,
  scrub, AMO/LR/SC tag check, drain tag check. Waking ops rank ahead of
  scrub and AMO/SC, unlike the order in the architecture (case P3). A probe
  that was free to enter but lost the control pipe to another op goes first
  in the next open cycle, so fills cannot hold it back without limit.
- A probe is held while its line has a release outstanding, a pinned drain,
  an AMO between read and write, an LR hold-off running, or a post-grant
  hold. A held probe stays at the head of the probe channel and blocks it.
  This cannot deadlock, because every hold ends without any probe being
  answered.
- From the drain's tag check to its data write the line is pinned. The way
  is kept out of victim choice, and the write takes its sub-bank from loads
  while a probe for the line waits.
- After a grant, the fill records which ops missed on the line. The line is
  held, and its way is kept out of victim choice, until each of them has used
  it once (the load's replay, the drain's tag check, the AMO or LR tag check),
  was flushed or went to wait for another fill. A tag repair that loses the
  held way ends the hold. The hold counter runs only while a probe for the
  line waits. It must cover every control-pipe slot that can come first: the
  other MSHRs' fills, an AMO read and write, and the drain tag check. The
  model has 2 MSHRs and needs 5 cycles (case P1). By the same count the design
  with 16 MSHRs needs at least 19. In the RTL a waiting load's data RAM pass
  can also lose to fill beats, each time at the cost of a replay loop, and the
  bound is 128 cycles (``units/dcache.rst``, Post-grant hold).
- While a probe waits on a held line, no new miss allocates an MSHR, so no
  further fill can enter ahead of the waiting ops (case P2). A miss entry
  that waits for an MSHR sends no acquire during that time either. The same
  holds while a probe waits on a pinned line, so that only the grants already
  due can take the data RAMs from the pinned writes.
- While a probe waits for a line, no new drain tag check, AMO, LR or SC
  starts on that line, except an op that missed on it and has not used it.
  This keeps every hold from being renewed under a waiting probe.
- LR sets the reservation and a hold-off of a fixed number of cycles (2 in
  the model). A probe of the line after the hold-off clears the reservation.
  An eviction of the line clears it too.

Link reset rules:

- After an LSU reset the L1 raises the link-reset request and sends and
  takes nothing until the acknowledge.
- While the request is asserted, the L2 takes no message from the port and
  sends none to it. At the acknowledge it drops every message in flight in
  both directions and any partial beat, clears the port from every directory
  entry, stops waiting for the port's probe-acks, and ends the port's own
  acquire. If probes for that acquire are out, the L2 collects their acks
  and grants nothing.
- Dirty data in the L1, in a REL_DATA or in a PACK_DATA is lost with the
  reset. The models accept this, and the L2 copy becomes the latest value.

Models
------

Both models are in ``model/`` and run with ``make model``. Generated C and
binaries go to the build folder given by ``MODEL_BUILD``.

The message model (``coherence.m``) has two L1 ports, the L2 home with its
directory, one line and two data values. Each L1 line is a state machine
with the transient states IS, IM, SM (ACQ_M from S) and RL (release out),
plus flags for the pinned drain, the post-grant hold, the reservation and the
LR hold-off. The L1 ops are load, drain, AMO and LR/SC, and each may miss.
Any message that a state does not expect is an error. It also runs with
three L1 ports.

The pipeline model (``ctrl_pipe.m``) is one L1 cycle by cycle: a set of two
ways, 2 MSHRs, a one-entry fill queue, a one-entry write-back buffer, the
reservation, the post-grant hold per way, one load, one CSB entry draining
and one AMO or LR at the ROB head. The grant beats are written in the cycle
they arrive, the fill queue writes the tag in the same cycle, and the drain
writes its data at the earliest a cycle after its tag check. The L2 and the
other hart are an environment that grants, probes under rule 1, takes
releases, and writes the line while this L1 does not hold it. A load that
misses can be flushed while it waits. With two lines the set never evicts,
so the model runs a second time with one way, where every miss to the other
line evicts.

Both check:

- ownership: at most one E or M copy and no S beside it, and the L1 and the
  L2 directory agree;
- data: every readable copy, every load and every grant holds the last
  written value, and the L2 holds it whenever no copy is dirty;
- order: coherence order per line follows from every readable copy holding
  the last write, and the beats of a grant arrive in order;
- progress: from every state all ops can complete (Murphi liveness), no
  state is stuck, and a granted line is never lost before the op that
  missed on it has used it. In the pipeline model, a post-grant hold that
  ends before the waiting ops have used the line is an error.

Each model allows one LSU reset, so that a reset cannot hide a deadlock in
the liveness check.

Cover points
------------

Every cover point must be hit or the run fails.

=========================================  ==================================
Case                                       Cover points
=========================================  ==================================
Release racing a probe                     probe held by release, release
                                           taken while its probe-ack is due,
                                           probe waits for release-ack
Probe between grant and grant-ack          acquire waits for another cache's
                                           grant-ack, probe deferred until
                                           grant-ack
Probe of a pinned drain (DR-03)            probe held by pinned drain, probe
                                           waits for pinned drain write,
                                           pinned way skipped as victim
Post-grant hold (DR-05)                    probe held after grant
Probe of a reserved LR line                probe of reserved line, probe
                                           clears reservation after hold-off,
                                           probe of reserved line in hold-off
Link reset with traffic (DR-08)            link reset with messages both ways
Upgrade from S                             probe meets upgrade
AMO                                        AMO holds probe
=========================================  ==================================

Under rule 1 no probe can reach an L1 between its grant and its GACK, so the
models cover the L2 holding back the probe in that window. The case where
the probe does arrive is M2.

Each protocol rule that the models depend on is a constant in the model. The
make target also clears each one in turn and requires the failure listed in
the counterexamples below.

Results
-------

Measured with ``make model`` on two threads. The runs that clear a rule stop
at the first failure and take under a minute each, except the three-line run
for P2, which takes about 3.5 minutes. The whole target takes about 7
minutes.

===================  ==========================  =========  ========
Run                  Size                        States     Time
===================  ==========================  =========  ========
coherence            2 ports, 1 line             8,120      1 s
coherence_3          3 ports, 1 line             56,922     5 s
ctrl_pipe            2 ways, 2 lines, 2 MSHRs    1,038,616  54 s
ctrl_pipe_evict      1 way, 2 lines, 2 MSHRs     248,667    10 s
===================  ==========================  =========  ========

What the models leave out
-------------------------

The message model has one line. Lines do not interact in it, because every
channel holds at most one message per line and carries no order across
lines. Capacity limits, where lines do interact, are in the pipeline model.
It leaves out GET and PUT (uncached accesses hold no coherent state), L2
evictions and back-probes, lines lost to tag errors and the corrupt probe
answer of a lost set, and the beats of REL_DATA and PACK_DATA, which are
one message each. Its holds end at any time rather than after a count.

The pipeline model leaves out:

- a set with more lines than ways. Two ways with three lines did not finish
  within the five-minute limit, so the set is split into the two-way run
  without evictions and the one-way run with them. A victim choice that
  skips a pinned or held way and takes the other way, with a dirty victim,
  is therefore not checked;
- scrubs, which rank below waking ops and so cannot delay a hold;
- SC, which takes the same path as an AMO on a reserved line, and the SC
  failure path;
- more than one load, CSB entry or atomic op, flushes other than of a
  waiting load, ECC errors and the replay arbiter, which can delay a load's
  replay;
- miss entries that wait for a free MSHR. They send no acquire while a
  probe waits on a held line, so they add no fill ahead of the waiting op
  beyond the one offer that may already be on the channel;
- the write-back buffer beyond one entry, and the GACK and PACK channels
  (the L2 takes both in the cycle they are sent);
- fairness. Murphi liveness shows that all ops can complete from every
  state, not that they must. A probe starved by holds renewed on its line is
  excluded by the rule that no new op starts on a line a probe waits for,
  and not by a check;
- the rules written after the last run: the probe's place ahead of fills
  once it has lost the control pipe, the miss stall while a probe waits on a
  pinned line, a fill that passes again after a tag repair, and holds that
  end when their waiting loads were flushed or wait for another fill. None of
  them adds a message or a state to the protocol.

Counterexamples
---------------

Cases M1 to M6 come from the message model and P1 to P5 from the pipeline
model. M1, P1, P2 and P3 were found in the protocol as first written and led
to the rules above. The others show why each rule is needed. L1a and L1b are
two ports and X, Y are lines.

M1. Release overtakes probe-ack
   L1a holds X in M. L1b sends ACQ_S. The L2 sends PRB_TO_S to L1a, which
   answers PACK_DATA and keeps S. L1a evicts X and sends REL. The L2 takes
   the REL first and records L1a as I, then takes the PACK_DATA from a port
   it no longer lists as owner. Fixed by the release-while-probe-ack rule.

M2. Probe overtakes grant (rule 1 removed)
   L1a and L1b both send ACQ_S for X. The L2 grants L1a GNT_E and does not
   wait for GACK. L1a takes the first beat. The L2 takes L1b's ACQ_S and
   sends PRB_TO_S to L1a, which sees it between the grant beats. Answered
   from I, it would leave L1a with E and the L2 with no owner.

M3. Probe answered during a release (rule 2 removed)
   L1a gets X in E, uses it and evicts it (REL). L1b sends ACQ_M and the L2
   sends PRB_TO_I to L1a, which answers PACK reporting I at once. The L2
   takes the PACK and then a release from a port it has as I. With REL_DATA
   the L2 would grant L1b the old value.

M4. Release refused while probing (rule 3 removed)
   L1a holds X in M after an LR and drain. L1b sends ACQ_S and the L2 sends
   PRB_TO_S to L1a. L1a evicts X (REL_DATA) and holds the probe for RACK.
   The L2 will not take the release while it waits for the probe-ack.
   Deadlock.

M5. Line taken before use (post-grant hold removed)
   L1a sends ACQ_M for a drain, L1b sends ACQ_S. L1a gets GNT_M and sends
   GACK. The L2 sends PRB_TO_S to L1a, which answers before the drain's tag
   check. Repeated on both sides this is the livelock of DR-05.

M6. Stale acquire after reset (link-reset drop removed)
   L1b sends ACQ_S for X. L1b is reset. Its next load miss sends ACQ_S for X
   while the first is still on the channel. Answered, the old acquire's grant
   would fill the new MSHR (DR-08).

P1. Post-grant hold too short
   With a hold of 4 cycles: a drain and an AMO to X miss and share an MSHR,
   and a load to Y misses. X is granted M and its tag written, and PRB_TO_I
   for X arrives. The AMO reads and writes X, the fill of Y takes the next
   slot, and the hold ends before the drain's tag check. A hold of 5 passes.

P2. New fill under the hold
   With no stall on new misses: a drain and an AMO to X miss and share an
   MSHR, and a load to Y misses. X is granted M and filled, and PRB_TO_I for
   X arrives. Y is filled and the load completes. A new load to Z misses and
   is granted and filled ahead of the drain, and the hold ends first. Fixed by
   stalling new misses while a probe waits on a held line. The case needs
   three lines, so its make run uses a three-line set, where the checker
   finds it after about 6.6 million states.

P3. Control pipe taken from the waking drain
   With the architecture's priority: a drain misses on X and is granted M.
   An AMO to Y reaches the head, and PRB_TO_I for X arrives after the fill.
   The AMO cannot allocate under the hold and replays in the control pipe
   every cycle, ahead of the drain, until the hold ends. Fixed by ranking waking
   ops above AMO/SC and scrub.

P4. Probe of a pinned drain (pin removed, DR-03)
   A load misses on X and gets GNT_E. The drain to X passes its tag check.
   PRB_TO_I for X arrives and is taken in the next cycle, before the drain's
   data write, which would land in an invalid way.

P5. LR line taken before use (post-grant hold removed)
   An LR misses on X and gets GNT_M. Right after the GACK, PRB_TO_I for X
   takes the line before the LR's tag check.
