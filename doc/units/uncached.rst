Uncached accesses
=================

Loads and stores to a PMA I/O region never touch the cache. ``lcr_uncached`` sends each of them to the L2 as one
``ACQ_GET`` or ``ACQ_PUT`` with source ``MSHR_NUM`` (``SOURCE_UNCACHED``) on the acquire channel and waits for its
one-beat response. It handles one access at a time, and only at the ROB head, because a device access cannot be
undone and must not pass older stores. Loads reach the unit through the load pipes. Stores reach it from the SQ
head after commit, on the ``io_st`` port that would otherwise take them into the CSB.

Loads
-----

An I/O load that passes every check in L2 replays with ``RP_HEAD``, as before. ``lcr_replay`` wakes it when its ROB
index equals the head. We then run it through the pipe again, and the pass decides what to do in L2:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Condition in L2
     - Outcome in L3
   * - the unit holds the response for this LQ entry and ROB index
     - completion. The response is merged as SQ bytes that cover the load, then extended as usual. ``ld_wb``
       and ``LD_DONE``, or a fault with ``CAUSE_LD_ACCESS`` and tval = VA when the response was denied.
       ``io_release_o`` frees the unit.
   * - the load is the ROB head and ``take_ok_o`` is high
     - replay ``RP_HEAD`` and ``io_take_valid_o``. The unit registers the load.
   * - otherwise
     - replay ``RP_HEAD``

``take_ok_o`` is high when the unit is idle and older stores have drained (no committed SQ entry, the CSB empty
and the drain lane idle). The load is the head, so no store can commit behind it, and once the condition holds it
holds until the access ends. The load therefore never overtakes a committed store to the same device.

After the take, the unit raises ``nonspec_req_o`` with the load's ROB index and waits for ``nonspec_gnt_i``. Only
then does it send the get. The load keeps replaying with ``RP_HEAD`` while the access is in flight, one pass every
six cycles on its own pipe. This costs a few issue slots of one pipe while the ROB is stalled at the head
anyway, and it needs no new replay reason or wake event. The completing pass is an ordinary pass with its wakeup
in L1, so the wakeup and writeback pairing of the load writeback port holds.

The completion bytes enter the L3 merge on the SQ side, from flops of the unit, so the cache RAM path into the
merge gets no extra mux.

Stores
------

The SQ offers an I/O store on ``io_st`` when it is the ROB head, before it commits, and only while no committed
store is left and the CSB is empty. The unit registers the ROB index, address, size, data and poison, and raises
the non-speculative request like a load. After the grant it sends the put, with ``corrupt`` set when the store data
is poisoned. When ``GNT_PUTACK`` arrives, the unit holds ``io_st_ready_o`` and ``io_st_denied_o`` until the SQ
takes the answer (``io_st_ack_i``). The SQ then reports the store done, with a fault when the put was denied, and
the ROB either commits it or traps at the head with an access fault. Fences, SFENCE.VMA and later I/O loads are
younger than the store, so they wait for it anyway.

States
------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - State
     - Action and exit
   * - ``STATE_IDLE``
     - a take from either pipe, or else ``io_st_valid_i``, goes to ``STATE_REQUEST``. Loads go first, although the
       two never meet. The SQ still offers a store in the cycle of the flush that kills it, so a store does not
       start under a flush from ``rob_head_i``, the index of every offered store.
   * - ``STATE_REQUEST``
     - ``nonspec_req_o`` high. A flush that kills the op, or a store offer that drops, goes back to idle, and wins
       over a grant in the same cycle. The grant goes to ``STATE_LOAD_ACQUIRE`` or ``STATE_STORE_ACQUIRE``.
   * - ``STATE_LOAD_ACQUIRE``
     - ``ACQ_GET`` with the byte address and size, until accepted
   * - ``STATE_LOAD_WAIT``
     - ``GNT_DATA`` is registered with ``denied``
   * - ``STATE_LOAD_DONE``
     - ``load_done_o`` high until the completing pass releases the unit
   * - ``STATE_STORE_ACQUIRE``
     - ``ACQ_PUT`` with the byte address, size, store-relative data and ``corrupt``, until accepted
   * - ``STATE_STORE_WAIT``
     - ``GNT_PUTACK`` is registered with ``denied``
   * - ``STATE_STORE_DONE``
     - ``io_st_ready_o`` high until ``io_st_ack_i``, then back to idle

A flush is applied only in ``STATE_REQUEST`` and to the start of a store. After the grant the ROB may not flush the op, and an assertion checks
that it does not. The flush reaches the unit a cycle after the ROB drives it, so the top drops a grant that comes in
the same port cycle as a flush of the requesting op, and the unit never sees it. Every output comes from the state
and payload flops, except ``take_ok_o``, which also depends on the store-side drained flag.

Acquire channel and responses
-----------------------------

The MSHRs and the unit share the acquire channel inside ``lcr_dc``. The unit has fixed priority because it holds
the ROB head, with one exception: an MSHR acquire that was offered and not accepted keeps the channel until it is
taken, so the payload on the port never changes under valid. The unit has at most one message in flight and waits
for its response in between, so the MSHRs are never starved. The unit is not selected while the link is down after
a reset.

Responses with source ``MSHR_NUM`` are taken from the grant channel with the MSHRs' ``gnt_ready_o`` and go only to
the unit. The MSHRs never see them, and no such response is written into the cache.

Reset and link reset
--------------------

``rst_ni`` returns the unit to idle and drops any access in flight. The link reset that follows makes the L2 drop
the message and its response, and the load or store it belonged to was dropped by the same reset.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``flush_valid_i``, ``flush_rob_idx_i``, ``rob_head_i``
     - in
     - flush and age reference, registered at the top
   * - ``take_ok_o``
     - out
     - idle and older stores drained, read by both pipes in L2
   * - ``take_valid_i[2]``, ``take_lq_idx_i``, ``take_rob_idx_i``, ``take_pa_i``, ``take_size_i``
     - in
     - L3 of the pass that hands over the head load, at most one pipe a cycle
   * - ``load_done_o``, ``load_lq_idx_o``, ``load_rob_idx_o``
     - out
     - the response for this load is held, read by both pipes in L2
   * - ``load_data_o``, ``load_denied_o``
     - out
     - response bytes, load-relative, and the denied flag, read in L3
   * - ``release_i[2]``
     - in
     - L3 of the completing pass
   * - ``stores_drained_i``
     - in
     - no committed SQ entry, CSB empty and drain idle
   * - ``nonspec_req_o``, ``nonspec_rob_idx_o``, ``nonspec_gnt_i``
     - out/in
     - the top's non-speculative handshake
   * - ``io_st_valid_i``, ``io_st_rob_idx_i``, ``io_st_pa_i``, ``io_st_size_i``, ``io_st_data_i``,
       ``io_st_poison_i``
     - in
     - I/O store at the ROB head, not yet committed
   * - ``io_st_ready_o``, ``io_st_denied_o``, ``io_st_ack_i``
     - out/in
     - put answered and denied, held until the SQ takes it
   * - ``csb_idle_i``
     - in
     - CSB empty and drain idle, for an assertion only
   * - ``acq_valid_o``, ``acq_ready_i``, ``acq_o``
     - out/in
     - get or put towards the acquire channel merge in ``lcr_dc``
   * - ``gnt_valid_i``, ``gnt_op_i``, ``gnt_data_i``, ``gnt_denied_i``
     - in
     - response with source ``MSHR_NUM`` accepted on the grant channel this cycle

Checks
------

Assertions cover the acquire handshake, the non-speculative request held with a stable ROB index until the grant
or a flush, no flush after the grant, at most one take a cycle and only at the head and in idle, responses only
while one is awaited and of the right kind, release only in ``STATE_LOAD_DONE``, a naturally aligned address, and
the SQ holding its store until ready. Cover points record a granted request, a flush before the grant, a flush and
grant in one cycle, a denied get, a denied put, a store flushed before its grant, an answer that waits for the SQ, a
stalled acquire, gets, puts and a poisoned put. In ``lcr_ldpipe`` the take
always comes with an ``RP_HEAD`` cancel and the release with a writeback, and ``lcr_dc`` checks the source of the
unit's acquires and the kind of every response with source ``MSHR_NUM``.
