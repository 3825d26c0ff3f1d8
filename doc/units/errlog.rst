Error log
=========

The error log (``lcr_errlog``) counts the corrected and uncorrected ECC events of the cache and keeps a record of
the first event of each kind. Software reads and clears it through an APB4 completer with zero wait states. The
log runs on ``clk_i`` and is reset by ``presetn_i`` alone. It keeps its contents through an LSU reset, and
``rst_ni`` enters it only as data, through a two-flop synchronizer (``lcr_sync``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Function
   * - ``clk_i``
     - in
     - core clock
   * - ``rst_ni``
     - in
     - LSU reset, sampled through ``lcr_sync`` and never used as a reset here
   * - ``presetn_i``
     - in
     - asynchronous reset of the log and the APB port
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - APB4 request, 12-bit address and 32-bit data
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - APB4 response, all three straight from flops
   * - ``err_irq_o``
     - out
     - error interrupt, from a flop
   * - ``event_i[5]``
     - in
     - ``lcr_err_event_t`` from load pipe 0, load pipe 1, the drain lane, the line reads and the tag repair, in
       that order. The port of a load pipe also carries the events of the vector lane beside it.

Event path
----------

Every event port can carry one event a cycle, and the log takes all five. An event passes three registers before
it touches a count or a record.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - 1
     - the five ports are registered as they arrive
   * - 2
     - the events are held for a second cycle
   * - 3
     - the number of corrected and of uncorrected events is counted (0 to 5 each), and one event of each kind is
       picked for the first-error record
   * - update
     - counts, records and ``STATUS`` are written at the end of the stage 3 cycle

We number rising edges. An event sampled at edge n updates the registers at edge n+3. A read whose setup phase is
sampled at edge n+3 or later returns it, and ``err_irq_o`` changes at edge n+3 as well.

A count adds the number of events of its kind in the cycle and saturates at 0xFFFFFFFF. The pick takes the lowest
source number among the events of its kind, and the lowest port among events of equal source. A record is written
only while its ``STATUS`` valid bit is clear, and is held unchanged while the bit is set. Every uncorrected event
that is counted sets ``STATUS.irq``, whether or not it is recorded. ``err_irq_o`` is a flop loaded with the next
``STATUS.irq`` and ``CTRL.irq_en``, so it equals their AND in every cycle without a cycle of delay.

APB completer
-------------

The completer decodes ``paddr_i`` in the setup phase and registers the response, so ``prdata_o`` and ``pslverr_o``
are flops and no path runs from an APB input to an APB output. The read data is taken from the next-state values
of the registers, and it therefore equals the registers as they stand in the access phase. ``pready_o`` is low in
reset and high from the first rising edge at which ``presetn_i`` is high, so every access phase completes in one
cycle. A write takes effect at the edge that ends its access phase, with the decode and the error verdict
registered in its setup phase, because the address, ``pwrite_i`` and ``pprot_i`` are stable from setup to access.
The read data is muxed by the word index (``paddr_i[5:2]``) beside the decode, and the error clears it.

The response is an error (``pslverr_o``) for any of the following, and such an access changes nothing:

- ``pprot_i[0]`` is clear
- ``paddr_i`` is not one of the eleven register offsets (unaligned addresses included)
- a write to ``ID``, ``CE_INFO``, ``CE_ADDR_LO``, ``CE_ADDR_HI``, ``UE_INFO``, ``UE_ADDR_LO`` or ``UE_ADDR_HI``.

The following rules complete the register description of the interface specification:

- ``prdata_o`` is zero outside access phases, in an error response and in every write response. Unused bits read
  as zero.
- ``pprot_i[1]`` and ``pprot_i[2]`` are ignored.
- A write to ``CTRL`` or ``STATUS`` acts only when ``pstrb_i[0]`` is set, because byte 0 holds all their fields.
- Any write to ``CE_COUNT`` or ``UE_COUNT`` clears it, whatever its data and strobes.
- A record keeps its old contents after its valid bit is cleared, until the next event of its kind replaces them.
  After ``presetn_i`` every record reads as zero.

A write and an event
--------------------

A write and the update of an event can fall on the same edge. The write then acts first and the event after it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Same edge
     - Outcome
   * - write to ``CE_COUNT`` or ``UE_COUNT``, and events of that kind
     - the count restarts from zero and holds the number of those events
   * - ``STATUS`` clears a record valid bit, and an event of that kind
     - the record takes the new event and the valid bit stays set
   * - ``STATUS`` clears ``irq``, and an uncorrected event
     - ``irq`` stays set
   * - ``CTRL`` write, and an uncorrected event
     - ``err_irq_o`` follows the new ``irq_en``

Resets
------

``presetn_i`` clears the counts, the records, ``STATUS``, the staged events and the response flops, and sets
``CTRL.irq_en``. While it is low ``pready_o`` and ``err_irq_o`` are low and no event is logged. The synchronizer
also resets low, so the log treats the LSU as in reset until it has seen ``rst_ni`` high.

The event flops in the units are cleared asynchronously by ``rst_ni``. An event sampled close to that edge can be
torn, with its valid bit set and part of its address already cleared. To avoid logging it, every staged event is
dropped when the synchronized ``rst_ni`` is low in any of its three stage cycles. Two stage cycles cover the
synchronizer itself, and the third covers the extra cycle that the first synchronizer flop can take when it goes
metastable. In terms of edges, an event sampled at edge n is dropped when ``rst_ni`` is low at edge n-1, n or n+1.
Every edge up to and including the last one at which ``presetn_i`` is low counts as low.

If ``rst_ni`` falls between edges k and k+1, the events sampled at edges k and k+1 are lost. These are the
events of the last full cycle before the reset and of the cycle in which it falls. In silicon the synchronizer can
see the fall one edge late, which keeps the event of edge k and still drops the one of edge k+1. A count or a record
is never partly updated, because the events of one cycle are dropped or kept as a whole. If edge r is the first at
which ``rst_ni`` is high again, events are logged from edge r+1 on, which is the first edge at which the LSU can
present one.

After ``presetn_i`` rises, the first access can have its setup phase at the first rising edge at which
``presetn_i`` is high. Events sampled at that edge are dropped, and events sampled at the next edge are logged.

Timing
------

The counts add at most 5 to a 32-bit value, and a write clears by a multiplexer after the adder, so the APB inputs
stay off the carry chain. The longest path in unit synthesis runs from the synchronizer through the adder and the
read multiplexer into ``prdata_o``, with about 400 ps of slack at the slow corner.
In the layout of the whole block every APB input reaches the completer behind hold buffers, and a write decoded
again in its access phase missed setup there, so it uses the decode registered in its setup phase.

Assertions
----------

- APB protocol: ``penable_i`` only with ``psel_i`` and only after a setup phase, a setup phase always followed by
  an access phase, address, control and write data stable from setup to access, ``pready_o`` high in every access
  phase.
- Read data in an access phase equals the register as it stands.
- A count never decreases unless it is written, a record and its valid bit are unchanged while the valid bit is set
  and not cleared, and a counted uncorrected event sets ``STATUS.irq``.
- ``err_irq_o`` equals ``STATUS.irq`` and ``CTRL.irq_en``, and every valid event has a defined source.

Cover points mark several events in one cycle, a saturated count that sees an event, a count write, a record clear
and an ``irq`` clear that meet an event, an event dropped by the reset rule and an error response.
