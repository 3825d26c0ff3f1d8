Atomics
=======

``lcr_amo`` runs LR, SC and the AMOs at the ROB head, one at a time. It keeps the reservation and the AMO ALU, and
it reaches the cache through ``lcr_dc_amo``, a small port of the data cache that borrows the drain lane's control
pipe check and its data RAM slots. The borrowing is safe because an atomic starts only once older stores have
drained, and no store can commit behind it, so the drain lane is idle for the whole operation.

Sequence
--------

The SQ shows its oldest uncommitted entry to the unit: operation, AMO function, size, ``aq``, physical address,
operand with its poison, and whether the address and operand have arrived. The unit works through these states:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Work
   * - ``IDLE``
     - wait until the SQ entry is an atomic at the ROB head with its address (and operand) in and older stores
       drained. A recorded address fault goes to ``FAULT``. A poisoned base or operand goes to ``FAULT`` with
       cause 19. Otherwise ``REQ``.
   * - ``REQ``
     - raise ``nonspec_req_o`` until ``nonspec_gnt_i``. A flush of the entry returns to ``IDLE``. An SC without
       a matching reservation then clears it and goes to ``DONE`` with result 1, with no cache access.
   * - ``CACHE``
     - the cache port checks the line, acquires M on a miss, reads the word, and for AMO and SC writes it
   * - ``FAULT``
     - write the cause into the fault tracker's atomic port (not for address faults, which the store-address pipe
       recorded), then report ``op_done`` with ``fault``
   * - ``DONE``
     - report ``op_done``, mark the SQ entry done so that loads held by ``aq`` go, and wait for the commit

Cache port
----------

``lcr_dc_amo`` sits inside ``lcr_dc``. It issues its tag check on the drain's check input of the control pipe and
takes the result two cycles later. A miss has already requested the MSHR for M through the control pipe's miss
output, as a drain miss does, so the port only waits for a miss-path event (fill, MSHR freed, retry, probe done)
or at most 32 cycles and checks again. After a hit it pins the line, which joins the drain's pins in victim choice
and in the probe hold, and issues the read on the drain read slot. The word arrives the cycle after the grant,
is decoded in the next and combined in the one after, and the encoded word goes out on the drain write slot.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Work
   * - C0 to C2
     - tag check in the control pipe, E turns into M, miss to the MSHR
   * - R0
     - read request on the drain read slot, line pinned from here
   * - R1
     - word out of the RAM, registered
   * - R2
     - SECDED decode, old value registered
   * - R3
     - AMO ALU on the old value and the operand, new word registered
   * - W0
     - encode and write request on the drain write slot, pin dropped after the grant

An LR ends at R2 and keeps its pin for ``LR_HOLD_CYCLES`` (64) more cycles. An SC skips the read. It is decided at
W0: the write goes out only if the reservation is still valid, and otherwise the pin drops with no write.

Reservation
-----------

The reservation is a valid bit, the line address, the offset and the size. Line marks from the cache (probes that
downgrade or remove a line, and evictions) clear it when their line matches. A granted SC clears it in its last
cycle, as does an SC whose check finds the line gone. The LR hold is a counter that the cache port reads as a pin.

Holds
-----

The AMO hold runs from R0 to W0. Both slots are drain slots, which win over loads after one refused cycle and
yield only to fill beats and control pipe line reads, so the hold is short. The LR hold is a fixed 64 cycles. A
probe for a pinned line raises the drain's urgent flag, which applies to the atomic's slots too.
