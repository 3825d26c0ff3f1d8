Atomics
=======

``lcr_amo`` runs LR, SC and the AMOs at the ROB head, one at a time. It keeps the reservation and the AMO ALU, and
it reaches the cache through ``lcr_dc_amo``, a small port of the data cache that borrows the drain lane's control
pipe check and its data RAM slots. The borrowing is safe because an atomic starts only once older stores have
drained, and no store can commit behind it, so the drain lane is idle for the whole operation.

Sequence
--------

The SQ shows its oldest uncommitted entry to the unit: operation, AMO function, size, physical address, operand
with its poison, fault bit, and whether the address and operand have arrived. The ``aq`` hold of younger loads
stays in the SQ. The unit works through these states:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Work
   * - ``IDLE``
     - wait until the SQ entry is an atomic at the ROB head, not yet done, with its address in. An entry with a
       recorded address fault goes to ``DONE`` at once, since the fault tracker already reports it. A poisoned
       base or operand goes to ``FAULT``. Otherwise, once the operand is in and older stores have drained,
       ``REQ``.
   * - ``REQ``
     - raise ``nonspec_req_o`` until ``nonspec_gnt_i``. A flush of the entry returns to ``IDLE``, and a grant in
       the port cycle of that flush is dropped at the top. An SC without a matching reservation then clears it
       and goes to ``DONE`` with result 1, with no cache access.
   * - ``CACHE``
     - the cache port checks the line, acquires M on a miss, reads the word, and for AMO and SC writes it
   * - ``FAULT``
     - record cause 19 for the fault tracker's atomic port, kept until a flush removes the atomic. Also entered
       from ``CACHE`` when the word was uncorrectable. A flush of the atomic in this cycle returns to ``IDLE``
       without ``op_done``.
   * - ``DONE``
     - report ``op_done`` (with ``fault`` and ``poison`` after a fault), and mark the SQ entry done, so that loads
       held by ``aq`` go and the entry is not started again before it commits

Cache port
----------

``lcr_dc_amo`` sits inside ``lcr_dc``. It issues its tag check on the drain's check input of the control pipe and
takes the result two cycles later, while the drain lane sees neither. A miss has already requested the MSHR for M
through the control pipe's miss output, as a drain miss does, so the port only waits for a miss-path event (fill,
MSHR freed, retry, probe done) or at most 32 cycles and checks again. The post-grant hold counts the atomic as the
drain that missed, so its repeated check is let through ahead of a waiting probe. After a hit the port pins the
line. The pin joins the drain's pins in victim choice and in the probe hold, and it raises the drain's urgent flag
when a probe waits. The word is read on the drain's slot B and written on its slot A, in place of the drain's picks,
so like them it yields only to fill beats, line reads and scrubs.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Work
   * - ``CHECK``, ``RESULT``
     - tag check in C0 to C2, E turns into M, miss to the MSHR. An SC whose line is not in E or M goes to
       ``LOST``.
   * - ``PARK``
     - wait for a miss-path event or 32 cycles, then ``CHECK``
   * - ``READ``
     - read request on the drain's slot B until granted, line pinned from here
   * - ``DATA``
     - word out of the RAM, registered
   * - ``DECODE``
     - SECDED decode, old value and uncorrectable flag registered. A word in error raises an error-log event
       (source 1) on the drain's event port, which is free because the drain lane is idle.
   * - ``HELD``
     - old value to ``lcr_amo``, two cycles. In the first the unit registers the extended operands, their sum and
       both compares, and a skip. The double-word sum is registered as its lower word with the carry out and its
       upper word for either carry. In the second it picks the upper word by that carry, picks the result (AMO
       ALU, SC operand) and merges it into the old word, and the port encodes it and registers it.
   * - ``WRITE``
     - write request on the drain's slot A until granted. The pin drops with the grant.
   * - ``LOST``
     - the SC ends as failed. This takes a cycle of its own, so that the end of every atomic reaches
       ``lcr_amo`` from a flop and not from the tag compare.

With no waits the pin lasts 6 cycles, from ``READ`` to ``WRITE``. Every atomic reads its word, so that a 4-byte
SC can be merged and re-encoded, and an uncorrectable word is found before anything is written. An LR skips the
write at ``HELD`` and keeps the line pinned for ``LR_HOLD_CYCLES`` (64) more cycles. An SC decides at ``HELD``: the
write goes out only if the reservation is still valid and matches.

Reservation
-----------

In the cycle after an LR has read a clean word, the unit raises ``lr_check_valid_o`` with the LR's line, and the
LQ runs the load-load check of that line (``units/lq.rst``).

The reservation is a valid bit, the line address, the offset and the size. Line marks from the cache (probes that
downgrade or remove a line, and evictions) clear it when their line matches. A granted SC clears it in its last
cycle, as does an SC whose check finds the line gone. The LR hold is a counter that the cache port reads as a pin.

Holds
-----

The AMO hold runs from ``READ`` to ``WRITE``. Both slots are drain slots, which win over loads after one refused
cycle and yield only to fill beats and control pipe line reads, so the hold is short. The LR hold is a counter of 64
cycles in ``lcr_dc_amo``. It ends early at the result of the next atomic's tag check, which pins the line itself if
it hit. The handoff leaves no cycle for a probe of the line. The hold still counts as a pin in the cycle of the
result, the check holds probes of its line from the drain's check stages C1 and C2, and the atomic's own pin starts
in the next cycle with ``READ``. A probe waiting on a held line blocks new tag checks of that line, except the SC's
check while its LR's hold runs, so that the SC of a constrained loop is not locked out by the probe its own hold
delays.

Interfaces
----------

``lcr_amo`` reads the oldest uncommitted SQ entry (``atomic_*`` outputs of ``lcr_sq``) and marks it done with
``atomic_done_i``. That sets the entry's done bit, which releases the load hold of an ``aq`` atomic as it does for
fences, and wakes loads replaying with ``RP_FENCE``. The fault tracker takes the unit's own faults (cause 19 for a
poisoned base or operand and an uncorrectable word) on its atomic port and shows the unit the recorded cause of
the entry, so an address fault is only reported, not recorded again. ``op_done`` and the non-speculative request
are shared with the fence logic of the SQ and with ``lcr_uncached``, and an assertion checks that two of them are
never active together.
