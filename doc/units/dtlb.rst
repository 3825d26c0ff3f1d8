Data TLB and physical checks
============================

The data TLB (``lcr_dtlb``) translates the virtual addresses of both load pipes and the
store-address pipe. It holds 48 fully associative entries in flops and answers three lookups a
cycle, combinationally from the registered requests of L1 and S1. Misses are handed to the walk
tracker (``lcr_dtlb_walk``), which keeps up to four page-table walks in flight. The physical
checks (``lcr_pmp`` and ``lcr_pma``) are combinational and are instantiated by each pipe in L2
and S2 on the translated address. ``lcr_pmp`` reads the entries decoded by ``lcr_pmp_cfg``.

Entries
-------

An entry holds one page of 4 KiB, 2 MiB or 1 GiB. Its valid bit is reset and the rest of the
record is written only at a fill, so it has no reset.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Contents
   * - ``vpn``
     - VA[47:12] of the access that walked
   * - ``level``
     - 4 KiB, 2 MiB or 1 GiB
   * - ``piece``
     - the entry was cut from an Sv48 512 GiB leaf
   * - ``asid``, ``global_page``
     - address space of the walk and the PTE G bit
   * - ``ppn``
     - PA[55:12] of the page, with the bits below the page size zero
   * - ``user``
     - PTE U bit
   * - ``read_ok``
     - R and A
   * - ``exec_read_ok``
     - (R or X) and A, used by loads when MXR is set
   * - ``write_ok``
     - W, D and A, used by stores and AMOs
   * - ``page_fault``, ``access_fault``
     - the walk failed and the entry carries only the fault

We keep A and D folded into the three permission bits, since the walker does not update PTEs and
a clear A, or a clear D on a store, is a page fault like a missing permission.

Lookup
------

A lookup compares VA[47:12] with every entry at the entry's page size and requires a valid entry
whose ``asid`` equals satp.ASID or which is global. The permission of every entry is worked out
in parallel with the compare and selected by the same one-hot hit vector. The physical page is
the selected ``ppn`` with the VA bits below the page size filled in.

Translation is on when satp.MODE is Sv39 or Sv48 and the effective privilege of the access
(``data_priv``, which applies MPRV and MPP) is not M. The response is the first matching row
below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Response
   * - request not valid
     - all fields zero
   * - translation off
     - ``hit``, ``paddr`` = VA[55:0], ``access_fault`` when VA[63:56] is not zero
   * - VA not canonical
     - ``hit``, ``page_fault``
   * - entry hit, failed-walk entry
     - ``hit`` with the entry's ``page_fault`` or ``access_fault``
   * - entry hit, permission denied
     - ``hit``, ``page_fault``
   * - entry hit, permitted
     - ``hit``, ``paddr``
   * - no entry hit
     - ``miss``, with ``walk_id``, ``retry`` or ``walk_full`` as described under Walks

A VA is canonical when VA[63:38] are all equal under Sv39 and VA[63:47] are all equal under
Sv48. The pipe turns ``page_fault`` and ``access_fault`` into the load or store cause by the
access kind. AMOs report as stores.

.. list-table:: Permission of a hit entry
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Access is allowed when
   * - effective privilege U
     - ``user`` is set
   * - effective privilege S
     - ``user`` is clear, or SUM is set
   * - load
     - ``read_ok``, or ``exec_read_ok`` when MXR is set
   * - store or AMO
     - ``write_ok``

Walks
-----

A translated, canonical lookup that hits no entry needs a walk. The tracker has four slots, one
per walk ID, and resolves each missing port in the same cycle:

- If a slot that is busy and not stale holds the same VPN and ASID, the port merges into it and
  gets its ``walk_id``.
- Otherwise, if all four slots are busy (stale ones included), the port gets ``walk_full`` and
  waits for any ``walk_done``.
- Otherwise one port a cycle allocates the lowest free slot. The ports take turns in
  round-robin order, starting after the port that allocated last. A port with the same VPN as
  the allocating port shares the new ``walk_id``. Every other port gets ``retry`` and looks up
  again at once.

``miss`` is set in all three cases, and ``walk_id`` is meaningful only when ``retry`` and
``walk_full`` are both clear. Two slots never hold the same VPN and ASID unless one of them is
stale.

An allocated slot is queued for the walker in allocation order. The queue presents
``walk_req_valid_o`` from a register and holds the request stable until ``walk_req_ready_i``.
Responses may return in any order, but at most one a cycle and never in the cycle in which the
walker accepts that request. ``walk_rsp_i`` has no ready. A response for a walk that is not in
flight is an error of the walker.

The response is registered, and in the next cycle (the fill cycle) it is installed and its slot
is freed. ``walk_done_o`` for that ID is asserted two cycles after the fill cycle. A load that
merged into the walk in its L1 cycle, up to and including the fill cycle, records the walk ID in
L3, so the pulse never comes before the record. It can come in the same cycle as the record, and
the replay controller must treat that as a wake. From the cycle after the fill cycle, a lookup
sees the new entry.

Fills
-----

A fill checks the leaf before writing it. The entry becomes a failed-walk entry with a page fault
when any of these hold:

- the walker reported a page fault
- V is clear, or both R and X are clear, or W is set without R
- any of PTE[63:54] is set (Svnapot and Svpbmt are not supported)
- the level is 512 GiB under Sv39
- a superpage has a nonzero PPN below its size (a misaligned superpage).

An access fault from the walker wins over all of these and gives a failed-walk entry with an
access fault. A failed-walk entry is a non-global 4 KiB entry for the walk's VPN and ASID. It is
removed at the end of the first cycle in which any port hits it, so the access that waited on the
walk sees the fault once, and a later access walks again. If another access to that page hits the
entry first, or a later fill replaces it, the waiting access misses and walks again.

An Sv48 512 GiB leaf is stored as the 1 GiB piece that holds the VA that walked, with
PPN[26:18] taken from VA[38:30] and ``piece`` set. Other accesses to the same leaf walk and
install further pieces.

Every valid entry that overlaps the new page, at the larger of the two page sizes and in an
address space that can hit both (same ASID, or either one global), is removed in the fill cycle.
A lookup therefore never hits two entries, even when the page tables changed without a fence.

The new entry goes to the lowest invalid entry. When every entry is valid, it replaces the lowest
failed-walk entry, and only when there is none the entry named by a rotating pointer, which then
advances. A failed-walk entry serves one lookup, and we do not let it push a translation out.

SFENCE.VMA
----------

``sfence_valid_i`` latches ``sfence_i``. The invalidation waits until ``stores_drained_i`` is
high, so a PTE written by an older store is in the cache before any later walk starts. In the
first cycle in which the fence is pending and the stores are drained, the matching entries are
cleared and every walk in flight is marked stale. ``sfence_done_o`` is a one-cycle pulse in the
next cycle. A second fence must not arrive before the first is done.

The fence acts only on entries and walks. A lookup made before the invalidation cycle keeps its
result, so an access that follows the SFENCE.VMA in program order but translated before the
invalidation is not corrected by the TLB.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - rs1, rs2
     - Entries removed
   * - both zero
     - all
   * - rs1 zero
     - non-global entries with ``asid`` equal to the fence ASID
   * - rs2 zero
     - entries whose page holds the fence address, global ones included
   * - neither zero
     - non-global entries with that ASID whose page holds the fence address

A 512 GiB piece matches an address fence on VA[47:39] alone, so every piece of that leaf goes.
A stale walk is still sent if it was queued, and its response is not installed. Its
``walk_done`` still fires so that its waiters look up again, and a lookup never merges into it.
A response in the invalidation cycle itself is treated as stale. Walks allocated in the
invalidation cycle or later are not stale.

Meetings in one cycle
---------------------

- Lookups and a fill in the same cycle see the entries before the fill.
- A lookup in the fill cycle of its VPN misses and merges into the walk being filled.
- A fill that lands on an entry which a lookup consumes in the same cycle leaves the new entry
  valid.
- Two ports that hit the same failed-walk entry in one cycle both get the fault.
- A fill in the invalidation cycle of a fence is dropped as stale.
- Lookups in the invalidation cycle see the entries and walks as they were before the fence. In
  the next cycle, the one of ``sfence_done_o``, the removed entries miss, and a miss on the VPN
  of a stale walk is resolved as if that walk did not exist.

Reset
-----

``rst_ni`` clears every entry, every walk slot, the walker request queue, the fence state and the
``walk_done`` pipeline. ``walk_req_valid_o``, ``walk_done_o`` and ``sfence_done_o`` are low
during reset and a walk response is ignored. The walker must drop walks in flight across an
LSU reset, because their IDs are reused. The TLB has no flush input, since no walk belongs to a
single instruction and a finished walk is useful to younger accesses.

PMP
---

``lcr_pmp_cfg`` decodes the 16 entries of the registered CSR state into ``lcr_pmp_cfg_t`` one cycle
later: the mode of each entry, whether a TOR range lies above the entry beneath it, the address
bits that a NAPOT region compares, and the permission for each access kind with the lock and
M-mode already applied. The CSR state changes only while no memory operation is in flight, and
the first check of an operation comes at least two cycles after its issue, so the extra cycle is
never seen. One decoded copy serves both load pipes, the store-address pipe and the vector lanes.

``lcr_pmp`` checks an access of ``size_i`` bytes from ``paddr_i`` against the decoded entries.
The access must lie in one 64-byte line, so both ends share PA[55:6] and the compares are split
into a line compare and a 4-bit word compare. The line compare is a tree of less and equal
pairs, and the lowest matching entry is picked as a one-hot mask, so that the check has log
depth in the address width and the entry count. The entries follow the privileged specification
with a 4-byte grain:

- OFF matches nothing. TOR covers [pmpaddr[i-1], pmpaddr[i]), from 0 for entry 0, and matches
  nothing when the bottom is not below the top. NA4 covers one word and NAPOT the aligned
  power-of-two region named by the trailing ones of pmpaddr.
- The lowest-numbered entry that covers any byte of the access decides. If it does not cover
  every byte, the access fails in every mode.
- Under effective privilege M, a matching entry is obeyed only when locked, and an access that
  matches nothing passes. Under S and U, an access that matches nothing fails.
- A load needs R, a store W, and an AMO both.

``fault_o`` is raised as an access fault of the access kind by the pipe.

PMA
---

``lcr_pma`` matches ``paddr_i`` against the ``PMA_REGIONS`` parameter. A region is
``base | any bits of mask``. The lowest-numbered matching region gives the attributes, and
``hit`` is clear when no region matches. Elaboration fails for a region that is not an aligned
power of two of at least one line, which is what lets the line of an access stand for all of its
bytes.

Ports
-----

.. list-table:: lcr_dtlb
   :header-rows: 1
   :widths: 25 10 20 45

   * - Port
     - Dir
     - Type
     - Use
   * - ``csr_i``
     - in
     - ``lcr_csr_t``
     - privilege, MPRV, MPP, SUM, MXR, satp mode and ASID
   * - ``req_i[3]``
     - in
     - ``lcr_tlb_req_t``
     - registered lookups of load pipe 0, load pipe 1, store-address pipe
   * - ``rsp_o[3]``
     - out
     - ``lcr_tlb_rsp_t``
     - combinational in the cycle of the request
   * - ``walk_req_valid_o``, ``walk_req_ready_i``, ``walk_req_o``
     - out, in, out
     - ``lcr_walk_req_t``
     - walk request, registered valid
   * - ``walk_rsp_valid_i``, ``walk_rsp_i``
     - in
     - ``lcr_walk_rsp_t``
     - leaf PTE, level and faults by ID, no ready
   * - ``walk_done_o``
     - out
     - ``lcr_walk_done_t``
     - registered, two cycles after the fill cycle
   * - ``sfence_valid_i``, ``sfence_i``
     - in
     - ``lcr_sfence_t``
     - one fence at a time
   * - ``stores_drained_i``
     - in
     - logic
     - no committed store in the SQ and the CSB empty
   * - ``sfence_done_o``
     - out
     - logic
     - registered pulse

.. list-table:: lcr_pmp
   :header-rows: 1
   :widths: 25 10 20 45

   * - Port
     - Dir
     - Type
     - Use
   * - ``paddr_i``
     - in
     - ``pa_t``
     - first byte of the access
   * - ``size_i``
     - in
     - ``lcr_size_e``
     - access size, within one line
   * - ``acc_i``
     - in
     - ``lcr_acc_e``
     - load, store or AMO
   * - ``cfg_i``
     - in
     - ``lcr_pmp_cfg_t``
     - decoded entries from ``lcr_pmp_cfg``
   * - ``fault_o``
     - out
     - logic
     - access denied

.. list-table:: lcr_pma
   :header-rows: 1
   :widths: 25 10 20 45

   * - Port
     - Dir
     - Type
     - Use
   * - ``PMA_REGIONS``
     - param
     - ``lcr_pma_region_t [PMA_NUM]``
     - region table
   * - ``paddr_i``
     - in
     - ``pa_t``
     - any byte of the access
   * - ``attr_o``
     - out
     - ``lcr_pma_attr_t``
     - attributes of the matching region

Timing
------

The L1 path runs from the registered VA through the 36-bit VPN and 16-bit ASID compares of 48
entries, the hit OR, the walk pick and the ``walk_id`` select into the pipe register. The VPN
compares against the four walk slots and between the ports run beside the CAM. The fill cycle
holds one more CAM compare (the overlap check) and the victim pick, from registers. In L2 the PMP
is the deeper of the two checks, with 16 line compares of 50 bits followed by a 16-way priority
select. The NAPOT masks, TOR order compares and permissions depend only on the CSRs and come from
the registers of ``lcr_pmp_cfg``. The load pipes keep the PMP result off the cache request, whose
sub-bank arbitration follows it in L2 (see the load pipes' note).
