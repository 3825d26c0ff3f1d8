Verification
============

The top-level testbench drives ``lcr_lsu`` at its ports from bus-functional models of its neighbors and checks
every committed result against a transaction-level reference model. Both were written from the interface
specification and ``lcr_pkg`` alone. Where the two disagree with the RTL, the specification decides.

Testbench
---------

``tb_lsu`` (``dv/tb``) is one module-based testbench. A test is selected with ``+test=NAME`` and runs on a fixed
seed. Each test builds a program of memory operations for this hart, lets the models run it through the LSU, and
ends with a drain and a memory compare. It prints ``TEST PASSED`` with its check count only if no check failed and
at least one ran, and ``TEST FAILED`` otherwise. Every failed check calls ``$error``. Only the first 40 are printed.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Model
     - What it does and checks
   * - ``lsu_rob``
     - ROB and rename. Dispatches up to four ops a cycle in program order, with random empty slots and random
       non-memory instructions between them that take ROB indices. Issues operands out of order after a random
       operand delay of at least two cycles from dispatch, holds each offer until ready, and idles ports at
       random. Commits up to four loads and two SQ operations a cycle in order, traps on the head fault report by
       flushing from the head and continuing with the next instruction, injects wrong-path operations and
       flushes them, flushes real operations at random and dispatches them again, answers ordering replays with
       a flush from the oldest named load 1 to 4 cycles later unless a test sets the delay (never committing that
       load, and never trapping on it while the replay is pending), grants non-speculative requests and sends
       SFENCE.VMA at the head. When it commits SFENCE.VMA or FENCE.I it flushes from the next ROB index in the
       same cycle and dispatches the younger ops again. No group is taken in the cycle after a flush, and
       ``disp_ready_o`` must be low then. It predicts every LQ and SQ index and checks the wakeup, cancel and
       writeback protocol, the store and operation completions and the head fault report.
       Grants come 0 to 6 cycles after the request unless a test widens this. Atomics are dispatched with
       ``amo``, ``aq`` and ``rl``, issue their address with ``imm`` zero and their operand on the store-data
       port. A store or SC can take its data from an older load or atomic (its result plus a constant), and an
       op can be guarded by an older atomic's result as if behind a branch, so it is flushed and skipped when
       that result is not zero. Interrupts can be injected while an atomic waits at the head: before its grant
       the ROB flushes it and dispatches it again, and after its grant it waits for the commit and flushes the
       younger ops. A test can also have the ROB flush the op that it grants in the grant cycle, as an interrupt
       taken in that cycle would. Random flushes and wrong paths otherwise wait while the head holds a grant, but
       a test can turn on flushes behind the head (``flush_behind_grant_pct``). While the head asks for its grant,
       holds it or is a fence, the ROB then flushes from a random younger op, also in the cycle in which the head
       commits, lets a wrong path resolve over a granted head and may grant in the cycle of a younger flush.
       Vector operations are described below.
   * - ``lsu_walker``
     - Walker. Accepts up to four walks with distinct IDs, reads the leaf from the shared page map after a random
       delay and answers later, in any order. A leaf can carry an injected page or access fault, and a leaf whose
       PTE lives in memory is read through the L2 model, which first probes the line to S if this L1 holds it in E
       or M.
   * - ``lsu_l2``
     - L2 with an inclusive directory of this port. Grants ``ACQ_S`` with ``GNT_E`` when no other hart holds the
       line, grants after a configurable latency (40 cycles from the acquire to the last beat by default, with an
       optional spread that reorders fills across lines), takes grant-acks and releases, sends release-acks,
       serves uncached gets and puts, and probes this L1 for other harts. After a probe to I the other hart may
       write the line. Fill beats can carry injected single-bit errors, double-bit errors or the corrupt flag. It
       runs the link-reset handshake and drops every message and record of the port before acknowledging. Tests
       can delay release-acks, hold back releases, delay its handling of probe answers so that a release
       overtakes them, and queue a probe to I at the last beat of every grant (probe-on-grant mode). It counts
       acquires per line. The atomics tests run other harts' AMOs and compare-and-swaps on its memory: the line
       is first probed to I, and the change is made in one step before any grant of the line starts, so the L2
       orders it ahead of an acquire that this L1 sent after its probe answer.
   * - ``lsu_vrf``
     - Vector register file of 64 physical registers. Takes read requests with a random ready (80% of cycles,
       50% in ``top_vec_random``) and answers them in request order after random delays, with the register as it
       is at the answer. A test can instead answer each read a set number of cycles, or a random number within a
       range, after the cycle that follows its handshake (0 answers in the next cycle), and hold ready at each
       drawn value for a stretch of cycles. The plusargs ``+vrf_ready_pct``, ``+vrf_rsp_pct``,
       ``+vrf_ready_stretch``, ``+vrf_rsp_delay`` and ``+vrf_rsp_delay_max`` set these knobs for a whole run. By
       default they are off and every earlier test draws the same random values as before. Applies byte-enabled writes half a cycle early, so the ROB model sees a write of the
       cycle in which the op reports done. A write to a register that is not in the new destination group of a
       live vector load is an error, except in the two cycles after the flush that killed its owner. So is a
       write whose byte enables are not all set, and a destination register written other than exactly once.
   * - ``lsu_apb``
     - APB4 requester. Checks that ``pready_o`` and ``err_irq_o`` are low in ``presetn_i`` reset and that no
       interrupt rises without an injected uncorrectable error. Single transfers leave one idle cycle after the
       one before, and a burst runs its transfers with no idle cycle between them, each with its own ``pstrb_i``
       and ``pprot_i``.
   * - ``lsu_hs_check``
     - One per channel that the LSU drives (acquire, grant-ack, probe answer, release, walk request, register
       read). Valid must be held with a stable payload until ready, and must be low in reset. A link reset
       excuses a dropped link message.

Vector operations
~~~~~~~~~~~~~~~~~

The ROB model renames vector registers as a core would. Each of the 32 architectural registers maps to one of the
64 physical ones, and a group always maps to contiguous registers. A vector load gets a new destination group at
dispatch from the free registers, with aligned runs tried first, and sends the old mapping as ``vd_old``. The old
group is freed when the load commits or traps, because a trap keeps the new mapping. A flush restores the old
mapping, youngest op first, and holds a killed group out of the free list for four cycles, so that a late write of
the killed op cannot land on a new owner. When the old mapping of a group is scattered, rename waits for an empty
ROB and moves the group into contiguous registers, as a register move would. When no free run is long enough for a
new group, it waits for an empty ROB and moves every architectural register to the physical register of its own
number. Tests write registers (masks, indices,
store data) only with the ROB empty, so every source written outside the LSU holds its final value when the op
issues. Sources written by older vector loads are not waited for, since the LSU runs vector operations in order.

Scalar operands go out on ``vop_issue`` after a random delay, out of order like other issues, with random idle
cycles (20% by default). A vector store's non-speculative request is granted like an uncached one, and the ROB
model then never flushes it. Only flushes behind the head (see ``lsu_rob``) let a wrong path resolve over it.
``op_done`` must carry ``DONE_VECTOR`` once per op, with the descriptor's ``vl`` unless it trims, with poison on
a fault, and with poison and no fault for a poisoned base. A head fault report for a vector op must follow its faulting ``op_done``. Tests can let the ROB
model take a head fault up to ``trap_delay_max`` cycles late. At commit the new destination group in the VRF model must equal the reference model's group byte for byte, the
trimmed ``vl`` must match for fault-only-first loads, and poison must be clear. At a trap the cause, tval and vstart
must match, the destination group must hold the partial result, the model takes the partial result, and the
handler maps the pages the test names. For a test restart the model also computes the unfaulted run from the state
before the faulting op, and the restarted op must leave that destination group, or those memory bytes, when it
commits. Each vector test prints its vector commits, traps, trims, killed ops and register accesses on a
``vector:`` line, and ``+vec_trace=N`` prints the vector ports, commits and flushes from cycle N on.

Besides the models, the testbench checks in every cycle that all ready and valid outputs are low in reset, that the
control outputs are known out of reset and that the store-data ready is high from the second cycle after reset. The
L2 model checks that every link channel stays idle from the end of ``rst_ni`` until the acknowledge and that the
request is raised within 16 cycles.

Under Verilator no function or task is inlined (``-fno-inline-funcs``). Inlined, the test tasks of ``tb_lsu``
and the model tasks they call grew into single C++ functions of up to 38 MB, which took five times as long in the
front end and over three minutes each to compile. Out of line, every task is a function of its own and no generated
file exceeds 2 MB. Verilator reports a task that touches variables of its module as IMPURE, and the build turns that
warning off. The ``// verilator no_inline_task`` comments on the test tasks date from before and change nothing
now. The tasks that force the grant channel (``test_errlog``, ``test_split`` and ``test_split_corner``) build and
pass out of line as well.

RTL functions are kept out of line too. Verilator then cannot see through one function in ``lcr_dc_mshr`` and
evaluates the MSHR allocation logic again until it settles (an UNOPTFLAT warning in the build log). This costs run
time, and a loop that does not settle stops the run with an error.

Note that a seed does not send the same traffic under every Verilator build. The out-of-line build and the
coverage counters each change the random values that a seed draws, also with every variable started at zero (we
have not traced why). ``top_random`` meets 374 flushes inlined without counters, 359 out of line without counters,
and 404 out of line with them. Every test gave the same verdict in each build that ran it: all pass but
``top_refill``, which fails as listed (the out-of-line build without counters ran the 92 top-level tests only).

Reference model
---------------

``lcr_ref_pkg`` (``dv/model``) executes the program in program order. The ROB model calls it for each operation as
it commits or traps, so the model sees exactly the stores that committed before. It holds:

- memory as a sparse byte map, where a byte never written holds a fixed hash of its address, which the L2 model
  uses as well,
- the page map (leaf PTE and level by VA page) that the walker model answers from, with leaves whose PTE is read
  from memory,
- translation and the fault rules of the specification (canonical VA, V, R, W, MXR, U with SUM, A, D,
  misaligned superpage, walker faults), then PMP with the lowest matching entry covering every byte and PMA from
  ``PMA_REGIONS_DEFAULT``.

For each load it returns the extended value and for each fault the cause and tval. Page faults rank above access
faults, which rank above misaligned device accesses.

The vector part (``dv/model/lcr_ref_vec.svh``) holds the 32 architectural vector registers and executes a vector op
as the interface specification defines it: element and field addresses for every mode, active elements from
``vstart``, ``evl`` and the mask, the checks of each access in their order (misaligned element, translation, PMP
and PMA, I/O region), and the stop element. For a load it returns the whole destination group, with loaded bytes
below the stop and the old group's bytes everywhere else. For a store it returns the bytes written in program order,
including the fields of the stop element ahead of the faulting one. A fault-only-first load that stops above
element 0 returns the trimmed ``vl`` instead of a fault.

Atomics follow the interface specification's fault table: a poisoned base, then misalignment, then page faults
(SC and AMO need R and W), then access faults (PMP, no region, I/O or no ``atomic``), then a poisoned operand. LR
takes the load causes. The AMO functions are computed from the A extension, in 32 bits for .W with signed
compares for MIN and MAX, and every result is sign-extended from a word. The model keeps one reservation (address
and size of the last committed LR), and every SC clears it.

An access whose bytes span two lines is split as the interface specification states: each half is translated and
checked on its own, the low half's fault wins, and tval is the first byte of the faulting half. A half in a device
region is an access fault.

The model also keeps the bytes last written by a committed store with poisoned data, and the PA bytes of device
accesses that the L2 model denies.

Bytes that other harts write have a write log in coherence order, which starts with the initial value. Each write
carries the cycle in which it became visible, which is the L2 model's cycle for another hart and the commit for
this hart. Scalar loads, LRs, AMOs and every loaded byte of a vector load observe these bytes in program order,
and the accesses of one vector load in element and field order. Each observer must read a write of the log that is
no older than the last one observed. An LR or AMO must also read a write that the byte held at some cycle from its
non-speculative grant to its ``op_done``. So the write it read is visible by the ``op_done``, and the next one is
not visible before the grant. When a value occurs twice in that window, the earlier write is taken, which is the
lenient choice for later observers.

This hart's writes enter the log as follows:

- A store enters at the end at its commit. Tests give stores no shared bytes, apart from the lock of
  ``top_amo_spinlock``.
- An AMO enters directly after the write it read, because the line is held from the read to the write. Writes of
  other harts logged since then stay behind it.
- A successful SC enters after every write visible before its grant. No write of another hart may lie between
  the write that its LR read and that point, because such a write takes the line and clears the reservation.

Memory keeps the last write of each log for the final compare.

Checks at commit
~~~~~~~~~~~~~~~~

- A committed load returns the model's value in every byte, extended as its size and ``zero_ext`` ask, with poison
  clear. A committed store or load must not be one that the model faults.
- A trap must be one that the model raises, with the same cause and tval. A hardware error is also accepted for a
  load of a line that had an injected uncorrectable error, or of bytes that a committed store wrote with poisoned
  data, with tval set to the access address, or to the line boundary when only the high half of a split load holds
  such bytes.
- A load must not commit over bytes that a committed store wrote with poisoned data.
- An ordering replay must name a live load that has issued. A store-load report needs an older store to one of
  the load's lines whose ``st_done`` came three or more cycles after the load first issued, or has not come yet,
  or an older SC or AMO to one of its lines whose address has issued. A load-load report needs the writeback of an
  older load of one of its lines in the same cycle or the cycle before, an older LR of one of its lines that has its grant, or an
  older split load of one of its lines that has issued and not yet written back, because each half reports when it
  completes. Lines are compared by VA and by PA as the model translates them at the report. After a committed
  store to a PTE that a Spike stream names, and until the next SFENCE.VMA commits, the LSU may still translate with
  the old mapping, so two lines with the same offset in a page also count as meeting.
- A load with a poisoned base must write back with poison and no fault. A faulting writeback must carry poison.
- A late cancel must name the ROB index of a writeback on the same pipe in the cycle before, with ``poison`` and
  ``fault`` clear. It voids that writeback, and the load must write back again. The ROB model commits a load no
  earlier than two cycles after its final writeback, and its dependent store data waits as long.
- An LR or AMO returns the model's old value, sign-extended, and the AMO's new value goes into the model. Bytes
  that other harts write are checked against their write log instead. An atomic reports once on ``op_done`` at
  the head, after its operands and, unless it faulted, after older stores have drained (the fence drain check). A faulted atomic reports poison and zero data, and one that faults at issue never raises
  ``nonspec_req_o``. A non-faulting atomic needs a grant first.
- An SC must fail when the model's reservation does not match, or when the line left this L1 (a probe answer or a
  release) after the LR's ``op_done`` and before the SC's grant. It must succeed when the reservation matches, the
  L1 has taken no probe of the line and the line has not left since the LR's grant. Otherwise both results are
  accepted and the model follows the result. A successful SC of bytes that other harts write must also meet the
  write log.
- No load younger than an atomic with ``aq`` writes back before that atomic's ``op_done``, unless its base is
  poisoned.

Invariants
~~~~~~~~~~

The three invariants of the requirements are checked as far as a single-hart stream allows.

- Load values. Bytes that only this hart writes must match the model exactly, which is the youngest older
  same-hart store or memory. Other harts write the odd 8-byte words of shared lines and the counters and locks of
  the atomics tests, which this hart writes only with atomics (and the lock of ``top_amo_spinlock`` with a
  store). For those bytes the model's write log decides, and a load, an atomic or a vector load must return a
  value from it that is no older than the one that an earlier observer of that byte committed.
- Poison and faults. No load commits with poison or with its fault flag set. A faulting operation must trap at the
  head and the head fault report must name the head.
- Stores. Final memory equals the model's, which holds each committed store once in program order. An extra,
  missing or reordered write to an address changes a final byte.

Final memory
~~~~~~~~~~~~

A test ends with a ``FENCE rw,rw``. Once it commits, no store is left in the SQ or the CSB. The L2 model then
probes every line that the directory says this L1 holds to I, which brings every dirty line back, and every byte
that the model or the L2 model has touched is compared. Lines that came back marked corrupt are left out.

Ordering checks
~~~~~~~~~~~~~~~

- Loads issue ahead of older store addresses, aliased or not, so store-load violations occur in every random run and
  are answered by flushes. ``+load_hold`` makes the ROB model hold a load until every older store that overlaps
  it has issued its address, which no listed test uses.
- When a fence with predecessor W, FENCE.TSO, FENCE.I or SFENCE.VMA completes, every line written by an older
  committed store must be held by this L1 in E or M with no acquire open, or have left the L1 since that store
  committed. A store that still waits in the SQ or the CSB shows up as a missing ``ACQ_M``.
- Fences and SFENCE.VMA must complete with their operation at the ROB head.

Decisions where the specification is silent
-------------------------------------------

- The head fault report and the wakeup, non-speculative and fence completions are registered, so a report naming
  the head of the previous cycle is accepted.
- A writeback or cancel without a wakeup on the same pipe two cycles earlier is an error, since the scheduler
  relies on the wakeup. A wakeup whose load was flushed before its writeback needs neither.
- A report for a killed operation that comes too late to be ignored can land on a re-dispatched operation with
  the same ROB index. Any report for an operation in its own dispatch cycle is therefore an error.
- Poisoned operands come only from operations younger than a faulting load, as in a real core, so they are flushed
  by its trap and dispatched again without poison.
- Uncached responses (``GNT_DATA``, ``GNT_PUTACK``) take no grant-ack. The two beats of a grant, probe answer or
  release are not interleaved with another message on the same channel.
- The L2 model follows the link rules of the coherence note. It keeps grant-ack and probe answer ready, accepts a
  release that overtakes the probe answer of its line and then takes that answer for its data only, and flags an
  acquire for a line whose release-ack it has not sent. It sends no probe for a line with an acquire open from
  this L1, so a probe meeting an upgrade from S is not generated, and it applies another hart's write to a line
  only while no acquire for it is open.
- An acquire for a line whose probe answer from this L1 is still due is taken and held, and the L2 model serves
  it once the answer is in, after any other-hart write that the probe allows.
- A probe answer must follow the release-ack when the probe was sent while the release of its line waited for
  that ack, or when a release overtook the probe and the answer reports I (rule 2).
- The walker is in the LSU's reset domain and drops walks in flight when ``rst_ni`` is asserted.
- The register file model is in the same reset domain and drops the reads it has taken when ``rst_ni`` is
  asserted.
- The specification gives no cycle for the ``op_done`` of a fence that waits for older stores, and does not call
  the non-speculative request or an atomic's ``op_done`` registered. These are checked only to come after the
  cycle in which ``rob_head_i`` first names their op.
- A probe of a line in E or M by another hart's read in the atomics tests goes to S, while a line that this L1 is
  still acquiring is read from the L2 memory, because the L2 orders that read ahead of the grant.
- ``top_amo_faults`` lets a poisoned base or operand reach the head on an atomic that runs alone, so that the
  fault row of the specification is exercised. Elsewhere poison comes only behind a faulting load.
- An aq atomic's ``op_done`` and a younger load's writeback in one cycle count as an error, since the load must
  write back after the report.
- Check bytes on the link use the Hsiao (72,64) code of the data RAMs. Data bits 0 to 55 take the weight-3
  columns in lexicographic order of their bit positions and bits 56 to 63 the weight-5 columns 1f, 2f, 4f, 8f,
  f1, f2, f4 and f8. The testbench has its own encoder.
- The columns of the (51,44) tag code are not specified. Tag tests predict the syndrome only for flipped check
  bits, where check bit j gives syndrome bit j, and check count, source and address for flipped tag bits.
- When a way is lost in all three tag copies, ``top_ecc`` removes the line from the L2 model's directory, and a
  dirty line's bytes leave the final memory compare. ``top_lost_probe`` keeps the line listed and probes it. The
  L2 model takes a ``PACK_DATA`` with ``had`` I and two corrupt beats as the answer of a lost set, poisons the
  line when it lists this port as E or M, and otherwise ignores the data. For a clean line that a test has lost
  it also takes ``PACK`` with ``had`` I. It accepts an acquire of a line that it
  lists this port as holding only for lines a test has lost, and poisons the line first when it lists the port as
  owner.
- For the ECC tests the ROB model can keep a load to one pipe, issue it a set number of cycles after the address
  issue of each older overlapping store, and flush from a chosen operation. For the ordering tests it can also
  hold a store's address until a set number of cycles after a younger load's first issue.
- The specification gives no bound from a probe's handshake to its answer yet. The L2 model times every probe in
  every test from its handshake to the first beat of its answer, restarting at the release-ack when the probe
  waits for one, and fails the test past 256 cycles (the parameter ``PROBE_ANSWER_BOUND``, or
  ``+probe_answer_bound=N``). Each run prints its longest answer. In the simulator runs of every row of
  ``dv/tests.list`` the longest was 138 cycles (``top_random``), just over the 128 cycles of the post-grant hold.
- An APB address that is not the offset of a register, unaligned ones included, is taken as unmapped.
- The event of a load pass that read a word in error is seen by the first access phase four cycles after the
  pass's late cancel: the event occurs in the cycle after the writeback and is logged three edges after it is
  sampled. ``err_irq_o`` is compared with the registers of the same cycle.
- ``top_store_faults`` lets a store with a poisoned base reach the ROB head, as ``top_amo_faults`` does for
  atomics, because only there does the absent head fault report show. The ROB then flushes it, and its refetch
  without poison must commit.
- The L2 model can leave idle cycles between the two beats of every grant (``+grant_beat_gap=N``), which the
  interface allows, answer ``ACQ_M`` alone after its own latency (``grant_latency_m``) so that store drains wait
  while loads are served, and put a single-bit error into chosen words of a line's next fill.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``top_smoke``
     - M-mode without translation. Stores, loads fully covered by them, loads from memory and uncached accesses to
       the device region. Values, final memory.
   * - ``top_forward``
     - Sv39. Loads fully covered by an older store, partly overlapping ones, a store whose data arrives 60 cycles
       after its address, and loads over bytes of a committed store in the CSB with a younger store in the SQ.
   * - ``top_fence``
     - Every fence kind (rw,rw, w,w, r,r, FENCE.TSO, FENCE.I, w,r and r,w), first alone and then behind two
       stores that commit in one cycle just before the fence reaches the head. Drain check at completion. Then
       twelve store-buffering rounds against another hart: this hart runs ``sd x; fence rw,rw; ld y`` while the
       other hart writes y and then reads x through probes, started at a random delay. Both reading the old values
       is an error.
   * - ``top_flush_committed``
     - 22 stores to different lines behind a 300-cycle grant latency, so the CSB is full and committed stores wait
       in the SQ, then a faulting load whose trap flushes the younger ops. Six rounds with long gaps, so the ROB
       index wraps. Random flushes of real ops run at the same time. Final memory.
   * - ``top_sfence``
     - A store whose data is late holds SFENCE.VMA while six younger loads to pages missing from the DTLB start
       walks with latencies up to 160 cycles. Then a store of a new PTE, an address fence and loads that must use
       the new page. Then in Sv48 a 512 GiB leaf is used through two 1 GiB pieces, its PTE store clears A, an
       address fence names one piece, and loads of both pieces must take page faults. The younger loads issue
       before each fence is done, are flushed when it commits and must then use the new PTE.
   * - ``top_faults``
     - Every fault of the translation table: unmapped, read-only store, user page, A clear, D clear, walker access
       and page fault, no PMA region, PMP denial, misaligned superpage, non-canonical VA, misaligned device load,
       line- and page-crossing accesses. Loads with poisoned bases behind a faulting load. A younger faulting load
       that issues long before an older one, so its fault must wait for the head. Wrong-path ops at 15% per group,
       copied from the faulting ones, which must leave no trace. M-mode accesses with no PMA region and with a
       locked PMP entry. No operation here needs the cache.
   * - ``top_reset``
     - Random traffic with probes, then ``rst_ni`` alone, asserted between edges while a grant, a probe or a release
       is in flight. The model takes the L2 memory as the new truth, since dirty lines are lost. After the first
       and third resets a load is offered in the first cycle after reset, and after the second a miss is offered
       in the first cycle after the link-reset acknowledge. Then ``presetn_i`` alone twice in mid-traffic, with
       the LSU checks running on.
   * - ``top_reset_apb``
     - Register reads of ``ID`` and ``CTRL`` before and in the first cycle after ``presetn_i``, and after
       ``rst_ni``. It fails until the error log is built.
   * - ``top_random``, ``top_random_2``, ``top_random_3``
     - Sv39, 3,000 random loads (55%), stores and fences of sizes 1, 2, 4 and 8, also misaligned within a line, on
       72 lines in 4 KiB and 2 MiB pages with six lines shared with other harts. Wrong paths at 8% per group, random
       flushes, issue gaps of 20%, probes at 3% per cycle and fills reordered by up to 16 cycles. Every FENCE.I
       flushes the ops behind it at its commit. These run with ``+fill_errors=0``.
   * - ``top_random_ecc_*``
     - The same traffic with correctable fill errors injected at 3% per beat. ``+fill_errors=N`` sets the error
       rate to N% of fill beats for any test.
   * - ``top_random_init``, ``top_random_*_init``
     - Every random test again, started from random state. Under Verilator the build uses ``--x-initial unique``
       and every run gets ``+verilator+rand+reset+2``, so every test starts from random flops. ``+random_init``
       also gives the simulator a random two-state start of the LSU and drives random values on every input in
       reset, valids included, which the LSU must ignore.
   * - ``top_throughput``
     - 256 lines are loaded once, then loads from half of them and stores of random sizes to the other half run
       with no issue gaps and full dispatch. Over 20,000 cycles it reports loads and stores committed per cycle
       and fails below 1.8 and 0.9. It also reports where every lost load slot went (see below).
   * - ``top_coh_cases``
     - The counterexamples of the coherence note that the port can show, one directed sequence each, with a final
       memory compare. M1: a probe to S of an M line whose answer the L2 model delays while the line is evicted.
       M2: probes queued during an acquire, between grant beats and before the grant-ack. M3: a probe sent while a
       release waits 40 to 60 cycles for its ack. M4: a dirty release held on its channel until the probe is out.
       M5: probe-on-grant over lines used by one op each. P1 and P2: a drain and a load sharing an MSHR with other
       misses and, in P2, new misses while the probe waits. P4: a probe of a pinned drain. M6: an LSU reset with
       an acquire waiting on the channel or its grant due, then a miss to that line. Each case fails if its event
       never happened. A second ``ACQ_M`` of a store line means the post-grant hold ended before the drain used
       it. A load that misses after the drain has written the line acquires it again with ``ACQ_S``, which the
       protocol allows. With grants faster than 40 cycles the P1 and P2 cases keep the drain's ``ACQ_M`` on the
       channel for the rest of 40 cycles, so the load still joins its MSHR. M6 counts a reset that meets an
       acquire on the channel or before its grant-ack.
   * - ``top_drain_probe``
     - DR-03. A store to a line in a full set, while loads to three lines of the same sub-bank and bank keep its
       drain write waiting. In 48 rounds a probe to I of the line arrives 0 to 16 cycles after the store commits,
       eight misses in the set walk the victim choice, or both. Load values, final memory.
   * - ``top_probe_on_grant``
     - DR-05. Probe-on-grant mode over 200 lines used by one op each, where a second ``ACQ_M`` of a store line is
       an error, then four stores and four loads per line and random traffic, where only progress is checked.
   * - ``top_link_reset``
     - DR-08. Random traffic with probes, then ``rst_ni`` with a grant between its beats, a release between its
       beats, a probe out with a release-ack due, and a grant, a probe and a release out together. After each
       reset 24 loads to new lines issue one a cycle across the link-reset window with short walks, so misses meet
       the first cycle after the acknowledge. Load values, final memory. ``top_reset`` also offers a miss right
       after the acknowledge.
   * - ``top_refill``
     - DR-13. 1,024 loads to new lines with the L2 at 40 cycles and no backpressure, then every way made dirty
       and 512 more, so each miss evicts a dirty line. Reports ``PERF refill_bytes_per_cycle`` from the first
       acquire to the last grant beat, and fails below 25 B a cycle without dirty victims. The figure with dirty
       victims is reported only.
   * - ``top_litmus``
     - DR-01. Store buffering as in ``top_fence`` (16 rounds). Message passing with this hart writing
       ``sd x; sd z; fence w,w; sd flag`` or the same with FENCE.TSO, where the other hart polls flag and then x
       through probes to S and must never see the new flag with the old x. The x line starts outside the L1 and
       the flag line inside it. Message passing with the other hart writing x and then flag while this hart runs
       ``ld flag; fence r,r; ld x``, where a new flag with an old x is an error. RVWMO forbids both outcomes
       through the fence rule of preserved program order.
   * - ``top_amo_alu``
     - Every AMO function in .W and .D over 0, 1, -1 and the signed and unsigned extremes of each width, both
       halves of a doubleword for .W with random bits above rs2's low word, random ``aq`` and ``rl``. Each AMO is
       followed by loads of the word and the doubleword. Old values, final memory, 900 AMOs committed.
   * - ``top_amo_lrsc``
     - LR and SC success, SC without a reservation, with another address or size and the SC after it (every SC
       clears the reservation), after own stores (kept), after a later LR elsewhere and to the later of two LRs. SC
       after a probe to I or S that comes after the LR hold. A probe sent at the LR's ``op_done`` must be answered 56
       to 104 cycles later (the 64-cycle hold) and the SC after it fails. An LR and SC back to back with that probe
       waiting must succeed. SC after 23 loads to the set have evicted the line. SC after an LSU reset. Each SC result
       is checked directly as well.
   * - ``top_amo_faults``
     - Each row of the atomic fault table for LR, SC and AMO: misaligned, I/O region, read-only, A and D clear,
       user page, walker faults, no PMA region, PMP, unmapped, poisoned base and operand and an uncorrectable line
       (cause 19, tval zero). Faulting SCs leave the reservation, so a later SC succeeds. Wrong paths at 10%.
       Every listed atomic must trap.
   * - ``top_amo_order``
     - Loads behind ``aq`` AMOs and LRs. Then the R2-1 release sequence as a litmus test, six rounds each:
       ``sd x; fence rw,w`` then a relaxed AMOSWAP or an SC of the flag, ``sd x; amoswap.rl flag``, and ``sd x;
       fence rw,w`` then an uncached store of the flag. x starts outside the L1 with 200-cycle grants, and the
       flag line is in M. Another hart polls the flag and, once it is new, must read the new x. It also reads x
       at the atomic's ``op_done``, which comes after the flag write.
   * - ``top_amo_interrupt``
     - R2-2. 300 random atomics, LR/SC pairs, loads and stores with interrupts at 25% a cycle while an atomic
       waits at the head and grants after 0 to 12 cycles, plus wrong paths. Fails unless interrupts came both
       before and after a grant. Every atomic must run exactly once, which the old values and final memory show.
   * - ``top_amo_counter``
     - A shared counter in .D (+1) and one in .W (+3), 60 AMOADDs of each from this hart and 60 increments of
       each from another hart. All old values, this hart's and the other hart's, must form one unbroken chain
       from the initial value, and the final values count every increment.
   * - ``top_amo_spinlock``
     - A spin lock taken 12 times with ``lr.aq``/``sc.aq`` (the SC guarded by the LR result) against another hart
       that takes it 12 times by compare-and-swap, released by ``fence rw,w; sd`` or ``amoswap.rl``. A counter
       updated under the lock by plain load and store on both sides must count all 24, and this hart must never
       take the lock while the other holds it. Each acquisition has a 40,000-cycle watchdog.
   * - ``top_amo_random``
     - 600 atomic items among the random traffic of ``top_random`` (probes, wrong paths, flushes of real ops,
       reordered fills), with interrupts at 5% a cycle while an atomic waits at the head. An item is an AMO of
       any function, a lone LR, a lone SC or an LR/SC pair of one word. Half of the items use the odd words of
       shared lines, which other harts write after their probes, and the model's write log decides their old
       values and SC results. Fails unless some LR or AMO read another hart's write and some SC of such a word
       succeeded.
   * - ``top_amo_sc_ordrep``
     - The corner case of the requirements: an SC at the head whose line is probed while a younger load of
       another address is flushed for an ordering violation, in 40 rounds of timing. The SC's result and a
       refetched load of its bytes are checked by the model. The test fails unless an ordering replay came within
       8 cycles of the probe in some round.
   * - ``top_amo_fault_head_flush``
     - An LR, SC or AMO with a poisoned base, a poisoned operand, a misaligned address, a page fault or an
       access fault reaches the head with its address and operand issued, and the ROB flushes it 0 to 8 cycles
       after the commit that makes it the head, as an interrupt, before it takes the head fault. The ROB
       dispatches it again under the same index and with the same poison. From two cycles after the flush no
       ``op_done`` may name that index until the atomic has issued again, and the refetched atomic must report
       once with ``fault`` and trap with the model's cause. 126 rounds. Fails unless some flush came before the
       atomic's first ``op_done`` and some after it.
   * - ``top_order_random``
     - The random traffic with loads issued ahead of older store addresses. Four in ten items are a store whose
       address issues 6 to 30 cycles after dispatch, on ten hot lines, followed by one to three loads of its bytes
       that issue at once. Values at commit, final memory, and at least one violation answered by a flush.
   * - ``top_load_load``
     - 400 pairs of loads of one word of a line that other harts write, the younger issued first and the older 20
       to 80 cycles after dispatch, among random traffic. Probes to I with other-hart writes go to those lines
       only. The load-load invariant is checked at each commit. The test counts the pairs whose younger load read
       first and saw a different value, and fails if there is none.
   * - ``top_ll_probe``
     - DR-04. 48 rounds of a held line and a pair of loads of one shared word. A probe to I with other-hart writes
       is queued 0 to 7 cycles after the younger load issues, so its handshake falls in L1, L2 or L3 of that load.
       The older load issues 60 cycles later and misses. Each stage must be hit, and the reordering must occur.
   * - ``top_split``
     - Line- and page-crossing loads and stores of 2, 4 and 8 bytes, one page pair with its frames far apart. Page
       pairs where the low half is unmapped, the high half is unmapped, read-only, denied by PMP, in the device
       region or in no PMA region, the low half is in the device region, or both halves fault. A store crossing a
       line with loads of each half, of both, of one byte of each and partial overlaps of either half. A crossing
       load with a double-bit error or a corrupt beat in the word of either half (trap), and one whose high half
       or low half forwards poisoned store data (trap). Twelve crossing stores whose high half another hart polls
       through probes to S, which must find the low half written once it sees the high half.
   * - ``top_split_corner``
     - The corner case of the requirements, as the interface specification settles it. Line X is filled with a
       double-bit error in word 7 and line Y is probed away. ``sd`` at X+60 with a younger ``ld`` of the same bytes
       must forward both halves, commit unpoisoned, acquire nothing and log no error. A ``lw`` at X+58 must trap.
       After a fence, a load of word 7 of X must trap and a load of Y must return the high half of the store.
   * - ``top_replay_bank``, ``top_replay_mshr``, ``top_replay_tlb``, ``top_replay_store``
     - One replay cause each, counted from the reason of the L3 result: pairs of loads to two rows of one sub-bank
       issued in one cycle, 24 misses against a 200-cycle grant latency, ten loads to pages out of the DTLB after
       SFENCE.VMA (DTLB miss and walk-full), and loads partly covered by stores or covered by a store whose data
       comes 40 cycles after its address. Each fails if its replay never happened. Values and final memory.
   * - ``top_flush_fill``
     - The corner case of a mispredict flush meeting a faulting load's fault write and an MSHR fill. In M-mode, a
       missing load M and a younger load F of an address without a PMA region. F is released 0 to 11 cycles after
       M's grant starts, and the ROB flushes from M when it samples F's wakeup, so the flush applies in F's L3.
       The cover point below must fire. M's line must be acquired once and F must trap after its refetch.
   * - ``top_store_poison``
     - A store with poisoned data and clean stores beside it, in one word and the next, wait in the CSB behind a
       300-cycle grant while loads read the clean bytes and a never-written byte of the same word. The loads must
       be clean, loads of the poisoned bytes must trap with hardware error, and the line must come back to the L2
       marked corrupt.
   * - ``top_io_store``
     - Uncached stores and loads at the ROB head where the L2 model denies some puts and gets. A denied put must
       trap with a store access fault and tval at its address, a denied get with a load access fault. The put of a
       store with poisoned data must carry ``corrupt``, and the other puts must not.
   * - ``top_io_store_younger_flush``
     - An I/O store at the head with younger cacheable stores and a younger load behind it. After the store's
       grant the ROB flushes from the load, one cycle later in each round, from the put's acceptance to one cycle
       past the store's commit, at two answer latencies. The ROB model grants any request that comes, so a repeated
       request would reach the link. The store must ask once, put once and report one ``st_done``, and no
       ``st_done`` may come for a store that does not wait for one.
   * - ``top_io_store_head_flush``
     - An I/O load or store commits and an I/O store B with its address and data issued becomes the head. The ROB
       flushes B 0 to 8 cycles later, as an interrupt, and dispatches it again under the same index. From two
       cycles after the flush no request may name B's index until the refetched B has issued, which then asks,
       puts and reports ``st_done`` once.
   * - ``top_load_event_flush``
     - A load of a word with a correctable or an uncorrectable error on each pipe, killed by a flush from two
       cycles before to three cycles after the cycle w of its writeback or cancel. With the flush at w or earlier
       the counts, ``STATUS`` and ``err_irq_o`` must stay clear. A later flush must leave one event of the right
       kind with its record.
   * - ``top_errlog_back_to_back``
     - APB bursts of 4 to 40 transfers with no idle cycle between them: reads of every register, writes of
       ``CTRL``, ``STATUS`` and both counts with random data and ``pstrb_i``, a write followed at once by a read of
       the same register, and unprivileged, unmapped and read-only accesses between good ones. Meanwhile 360
       batches of random loads, stores and fences carry loads of six words with stuck bits in their own RAMs and
       sets (four correctable, two uncorrectable), some on both pipes in one cycle, with random flushes. A model
       of the register map takes each late cancel of such a load as one event of the word's kind, with the
       flush rule of Error events, and predicts every ``prdata_o`` and ``pslverr_o``, ``prdata_o`` zero outside
       access phases and ``err_irq_o`` in every cycle. Fails unless there were 3,000 back-to-back transfers, every
       register was read 20 times and each writable one written 20 times and read right after its write 10
       times, 50 errors of each kind, 20 ``CTRL`` and ``STATUS`` writes with and without ``pstrb_i[0]``, 100
       corrected and 40 uncorrected events, two events on one edge and 100 reads that differ from the last read
       of their register.
   * - ``top_store_faults``
     - Head fault reports of stores, with each cause and tval written in the test from the interface
       specification and compared with the reference model. Kinds: line-crossing stores whose high half (tval
       the line boundary) or low half (tval the VA) a one-line PMP entry denies, page-crossing stores whose high
       half is unmapped, read-only, in no PMA region or in the device region, whose low half is unmapped or in
       the device region, and whose halves both fault with different causes, plain page, access and walker
       faults, a misaligned device store, an uncached store whose put is denied at the head, and clean stores of
       each shape. Page-crossing stores after SFENCE.VMA with one page warmed, so the DTLB misses on the low
       half, the high half or both, whose walk of either half may fault (checked by the walks on the port). A
       store with poisoned data commits and a load of its bytes traps with cause 19. A store with a poisoned
       base behind a faulting load, and one at the head, must report ``st_done`` with ``fault`` and no head
       report, and its refetch commits in the same SQ entry. 900 random stores, 40% faulting, some with late
       addresses, so each entry's record is written by clean and faulting passes in turn. Then the ROB flushes
       a held store 1 to 5 cycles after its address handshake, and the refetched store, or in skip rounds a
       store of the other kind, takes its SQ entry. Every head report must name a store that faults, with its
       cause and tval, and every ``st_done`` must carry the store's fault. Fails unless each kind reached its
       outcome 10 times, all 48 SQ entries saw a clean pass after a faulting one and the reverse, each DTLB case
       4 times, 300 head reports, the poisoned base at the head in every round, and every flush offset 4 times
       for clean and for faulting stores.
   * - ``top_vec_event_flush``
     - A vector load reads a word with one flipped bit in its first or second access and is flushed 1 to 5 cycles
       after its first access takes a load pipe (``ld_issue_ready_o`` low). The word lies in the first window of a
       group load of EEW 64 and four registers, in the low or high half of such a window split over a line, or in
       element 0 or 1 of a strided load with one element a line. With the flush at w or earlier (the third cycle
       after the take) the counts and ``STATUS`` must stay clear, and a later flush must leave one corrected event
       with its syndrome and address. The killed load is not dispatched again. A word of the second access counts
       from the same take, so those rounds require both pipes to be taken in that cycle.

   * - ``top_lr_load_order``
     - R3-1. An LR of a shared word waits at the head behind a store whose data comes 120 cycles late, while a
       younger load of the word hits. 0 to 15 cycles after that load's writeback another hart takes the line and
       writes the word, so the LR reads the new value. The younger load must not commit the old one, which the
       load-load invariant checks. A load-load report is also accepted from an older LR of the load's line
       between the LR's grant and its ``op_done``. Fails unless some younger load read before the write.
   * - ``top_ecc_mark``
     - R3-5. 40 rounds of a pair of loads of a shared word whose younger load issues first, on either pipe, and
       reads a word with one flipped bit. Once its first pass has read its tags, one check bit of another valid
       way of the set is flipped in that pipe's tag copy, so the second pass cannot use its tags. A probe to I
       with another hart's write of the word is swept from 11 cycles before the younger load's issue to 8 after,
       and the older load issues 60 cycles later and misses. The load-load invariant is checked, and the test
       fails unless some correction replay met a probe in that window and some pair was reordered.
   * - ``top_ecc_busy_after_probe``
     - R14-2. A load X reads a word with one flipped bit, and a younger load X2 of the word issues on the same pipe
       3 or 4 cycles later, so its L2 falls in the three cycles that the correction buffer holds the word. X2's tags
       cannot tell whether the line is present, because a check bit of another valid way was flipped in the pipe's
       tag copy after X read its tags, or because a fill of another line of the set writes the tag row while X2 is
       in L0 or L1, which the testbench finds by reading the row every cycle. A probe to I with another hart's write
       of the word is swept from 2 cycles before X's issue to 1 or 2 after, and an older load M issues 60 cycles
       after X and misses. X2 must commit the value that M read, which the load-load invariant checks as well. A
       round counts when X's writeback is voided by a late cancel and the probe's answer comes no later than the
       cycle after X2's issue, so the probe did not mark X2. 36 rounds. Fails unless rounds counted on both pipes,
       with a tag error at both spacings and with a fill. A buffer that serves every pass whose tags are busy or in
       error gives X2 the bytes read before the probe, which fails every round that counts.
   * - ``top_ecc_killed_replay``
     - R14-1. A load X reads a word with one flipped bit and is flushed from one cycle before to two cycles after
       its writeback in cycle w. A flush in w kills X in L4 before its correction replay is picked, and one in w+1
       kills the replay in its L0 slot. An older load N of the word issues on the same pipe from w to w+2, after a
       probe to I with another hart's write swept around X's issue, and the oldest load M issues 60 cycles after X
       and misses. A round counts when the flush came in w or w+1, no wakeup of the replay followed, N's L2 fell in
       the buffer's hold, the probe's answer came no later than the cycle after N's issue and M read the new value.
       N must then commit it too. Where N cannot have read the word in error, the corrected event of X's first pass
       must be logged exactly when the flush came after w. 96 rounds. Fails unless some round on each pipe had N in
       the slot after X's L4. N's tags show the miss, so a buffer that serves every pass with busy or erroneous tags
       passes too. The test guards the rule that only the live correction replay of the load that read the words is
       served without a hit.
   * - ``top_lost_probe``
     - R3-6. A dirty line is lost in all three tag copies, found by a load of another line of its set or by the
       probe itself. The probe of the lost line must be answered with ``PACK_DATA``, ``had`` I and two corrupt
       beats of zero data, and the L2 model must then hold the line poisoned. Then a lost dirty line is loaded
       again before any probe, and its acquire must be granted corrupt and the load must trap with hardware error.
       An LSU reset clears the lost set between the rounds.
   * - ``top_lost_mark``
     - 12 rounds of a pair of loads of a shared word whose younger load reads a clean line first. Its way is then
       lost in all three tag copies through a load of another line of the set, and another hart probes the now
       absent line and writes the word. The older load misses later. The probe must mark the younger load, which
       the load-load invariant checks, and the test fails unless some pair was reordered. The L2 model takes the
       answer ``had`` I for such a line.
   * - ``top_vec_lr``
     - R3-1, vector part. An LR of a shared word waits at the head behind a store whose data comes 120 cycles late,
       and a younger unit-stride vector load covers the word. 20 to 27 cycles after the vector load's issue another
       hart takes the line and writes the word, so the LR reads the new value. The vector load must report after
       the LR and return the new value. Fails unless some vector load was issued 50 or more cycles before the LR
       was done.
   * - ``top_vec_store_start``
     - R3-4. A store to a page out of the DTLB, or a page-crossing store whose high page is out of it, with walks
       of at least 150 cycles, then a unit-stride vector load of the store's bytes through a second mapping of the
       high page that the DTLB holds. The vector load must report after the store's ``st_done`` and return the
       store's bytes. Fails unless the vector load was issued 100 or more cycles before that ``st_done``.
   * - ``top_drain_ecc``
     - 32 rounds of a word with one flipped bit read by a load, which queues its scrub and fills the correction
       buffer, while a full-word store of another line and a store to that word commit together 1 to 16 cycles
       later, so that both drain slots can write in one cycle over a word whose scrub waits. Then 32 pairs of a
       full word of one line and a partial word of another committing together, half of them with hits on the
       other pipe. Values at commit, the word read back, final memory, and at least one correction replay.
   * - ``top_vec_flush_retry``
     - A unit-stride load meets a DTLB miss or a cache miss at its first access, so the sequencer rewinds while
       later accesses are in the lanes. The ROB flushes the load 0 to 11 cycles after its first access and
       dispatches it again, which must commit with the right group. The load is a group load, so this is the
       group engine's rewind.
   * - ``top_vec_epoch``
     - The element sequencer's rewind. A masked strided load, which runs element by element, meets a DTLB miss,
       or a DTLB and cache miss, at its first access, and the ROB flushes it 0 to 15 cycles after that access
       with the next load behind it, or flushes only the next load. Then fault-only-first loads stop at element 1
       to 31 of an invalid page with a strided load starting behind them. Then a strided load whose element 0
       misses and whose elements 1 to 7 read uncorrectable words of a cached line is flushed 0 to 15 cycles after
       its first access and runs again to its trap at element 1. An element access behind a rewind logs no event,
       so each round must leave exactly one uncorrected event in the log. Catches m38.
   * - ``top_vec_store_order``
     - 24 unit-stride vector stores of EEW 8 to 64 wait at the head behind a scalar store whose data comes 80
       cycles late, while a younger load of the store's last element (in odd rounds also of four bytes past it)
       reads first. In every third round the load reads the bytes of a scalar store older than the vector store.
       The refetched load must commit the vector store's bytes, which the reference model checks, and an ordering
       replay must come for every load that wrote back before the vector store's ``op_done``. Fails unless some
       loads returned other bytes first, and some of them behind the older scalar store.
   * - ``top_vec_load_pass``
     - 24 unit-stride vector loads wait for an older store address that comes 100 cycles late, and a younger load
       issues behind each. It must write back before the vector load's ``op_done`` in every round, and a
       ``PERF vector_load_pass`` line gives the mean cycles from its issue to its writeback. In odd rounds the
       younger load reads a shared word of the vector load's line, and another hart then takes the line and
       writes the word before the vector load reads it. The reference model counts the vector load as an
       observer of the word, so the younger load must commit the other hart's value. Fails unless some younger
       load read the old value first.
   * - ``top_vec_load_pass_planted``
     - The same run with a planted testbench fault (``+ignore_ordrep``). The ROB model drops every ordering
       replay, so each younger load that read the old value commits it. Failures of the write-order check are
       counted instead of failing the test, which fails unless one was caught. A run of it with vector loads
       taken out of the order check caught nothing and failed.
   * - ``top_sfence_walks``
     - Four rounds of SFENCE.VMA (all, by address, by ASID) held at the head by a PTE store whose data comes 60
       cycles late, while younger loads of pages missing from the DTLB open all four walks. Walks take 300 to 400
       cycles, so every walk is stale at the fence. The PTE store remaps one page. In even rounds a younger load
       uses its old DTLB entry, and in odd rounds its walk, which may read the old PTE, is one of the four. All of
       them are refetched when the fence commits and must use the new PTE. Values at commit, final memory. Fails
       unless ``sfence_valid_i`` rose with four walks open (``sfence_with_four_walks``) and a walk of the
       remapped page was answered after a fence.
   * - ``top_apb_reset_traffic``
     - Four rounds. A load of a word with one flipped bit puts a corrected event into the log (``CE_COUNT`` must
       read 1), then random load-heavy traffic with probes runs, in which ``presetn_i`` falls for 4 to 24 cycles
       once loads write back. The APB model reads ``ID``, ``CE_COUNT`` and ``UE_COUNT`` from the first cycle after
       the reset, and both counts must read 0. Values at commit, final memory. Fails unless a load wrote back
       while ``presetn_i`` was low (``apb_reset_in_traffic``).
   * - ``top_drain_l3_ce``
     - Review case R4-11. 80 rounds of a word with one flipped bit in a dirty line, a store to it (even rounds the
       low half, odd rounds the whole word) and a younger load of the word (the high half, or the whole word)
       issued 1 to 20 cycles later. In the half-word rounds the drain's write of the word falls before, in and
       after the L3 cycle of the load's pass that finds the error (in that cycle at delays 16 and 17). The
       whole-word rounds check the forwarded value. The test watches the write ports of the data RAMs at the
       instances that the interface specification names for test access, and the L3 result of each pass. Values
       at commit, the word read back after the scrub, final memory. Fails unless a RAM write of the word fell in
       the L3 cycle of that pass.
   * - ``top_hold_subbank``
     - Review case R6-1. 24 rounds in which two loads miss on words of one bank of line X, then the 15 other MSHRs
       and the four spare miss entries miss on lines of X's sub-bank in other sets, with a 40-cycle grant latency.
       X is granted first, the L2 model probes it to I after the grant-ack, and the other grants follow back to
       back. In the last 12 rounds each other line also has a second load on the bank of X's words. The waiting
       loads must read X before the probe's answer, X must be acquired once (the unit note counts the hold's
       bound to outlast every pass taken from a waiting load), no acquire may leave while the probe waits on
       the hold, and the loads commit the model's values. A ``PERF hold_read_cycle`` line gives the latest cycle
       of the probe's wait in which the loads read X. Fails unless in some round the 30 beats of the other MSHRs'
       grants passed while the probe waited.
   * - ``top_hold_lost_way``
     - Review case R10-1. Eight rounds in which load A misses on line X and is flushed while its acquire is out,
       so X's hold keeps a count that no load takes off. After the fill, two check bits of X's tag are flipped in
       all three copies, and a load of another line of the set has the set repaired, which loses X's way. A store
       to X fetches X again and writes it, the L2 model probes X to I, and four loads of the stored word follow
       the probe's handshake on both pipes. The loads must commit the model's value, one uncorrected tag event is
       logged a round, and final memory is compared. Fails unless in some round the stored word was seen in the
       cache and the loads issued within 240 cycles of X's first fill and 112 cycles of the probe's handshake,
       while a hold left on the lost way would still be live. On the RTL before the fix the loads return X's old
       word.
   * - ``top_r10_2``
     - Review case R10-2. Twelve rounds in which two loads of line X on pipe 0 wait for its fill, 15 lines of X's
       sub-bank in other sets miss beside them (with a second load on X's bank in odd rounds), and the L2 model
       probes X to I after its grant-ack. Six older loads of fresh lines, also on pipe 0, issue only once the
       probe waits, so they are refused for an MSHR. The waiting loads must read X before the probe's answer and X
       must be acquired once. The passes of the refused loads inside the wait are counted. Fails unless some
       older load was refused in a wait.
   * - ``top_r10_3``
     - Review case R10-3, with ``+grant_beat_gap=6``. Twelve rounds of the same line X and sub-bank misses, two
       waiting loads on either pipe. The count of the hold takes the beats as consecutive, so the hold may end
       first and X may be fetched again, which the interface allows after the bound. Every load must commit the
       model's value and every probe must be answered within the L2 model's bound. The rounds in which the loads
       read X first are counted.
   * - ``top_r10_4``
     - Review case R10-4, in rounds of three kinds under the same probe of X: three waiting loads on one bank
       (one 8-byte and two 4-byte loads), a misaligned 8-byte load over two banks beside a load on one bank, and
       two loads on one pipe that each read a word with a single-bit error from the fill. Progress, values and
       final memory as in ``top_r10_3``, with the rounds in which the loads read X first counted by kind. In the
       third kind the hold ends before the corrected passes on the present RTL, and X is fetched again.
   * - ``top_probe_flushed_hold``
     - Review case R10-5. Six rounds in which two loads of line X miss and are flushed while X's acquire is out,
       and loads of another line take their places. X's fill still completes, and the L2 model probes X after
       its grant-ack. With no waiting load left the probe must be answered within 32 cycles of its handshake.
   * - ``top_fill_tag_repair``
     - Eight rounds, clean and dirty in turn. Line L sits in way w of a set, and two bits of its tag are flipped
       in the control copy alone. Both load pipes then stream hits of other sets at two loads a cycle, on banks
       that never conflict, and a miss in the middle of the stream fills a new line into the set 10 cycles after
       its acquire, so that the fill's tag write falls inside the stream. Both load copies must still hold L's
       tag as before the fill, loads of L on both pipes must commit the model's values, no uncorrected event may
       be logged, and a dirty L must reach memory through a probe, not marked corrupt. Fails unless the new
       line went into another way in some clean and some dirty round.
   * - ``top_load_to_use``
     - Hits on 16 warm lines, pinned to each pipe in turn: alone, then beside a stream of store addresses with
       every port busy, then younger than group loads, strided loads and group stores in flight. Every pass
       that writes back without a cancel must take 3 cycles from its issue handshake and 2 from its wakeup. The
       passes are grouped by pipe and by what ran in the issue cycle (nothing, a store address, a vector
       operation), each group needs at least 16, and ``PERF load_to_use`` lines give each group's count and
       range. Cancelled passes are only counted.
   * - ``top_late_order``
     - Review case R12-1. An older 8-byte store and a load of the same bytes on a cached line, with the store's
       address issued in the cycle of the load's issue or one to four cycles after it, on each pipe, in two
       rounds. The store's S2 then finds the load in L3, in L4 or done in the LQ, after the load has read the old
       bytes. Every such case must raise an ordering replay and the load must commit the model's value, and final
       memory is compared. Fails unless cases with the load in L3, in L4 and done were seen on both pipes. With
       the L3 term taken out of the store-load check, the load in L3 commits the old bytes.
   * - ``top_store_load_late``
     - Hits on each pipe, each followed by an older store to the same bytes whose address is issued from 0 to 3
       cycles after the load's writeback. An ordering report naming the load must come no later than the
       store's ``st_done``, and the committed value and final memory must match the model. With the ROB model
       told to drop ordering reports (``+ignore_ordrep``) the test fails on committed values.
   * - ``top_ecc_same_pipe``
     - Sixteen rounds, on pipe 0 and pipe 1 in turn, each with a cached line holding one or two words in error (a
       flipped bit, a stuck bit, two flipped words, or two stuck words in different RAMs), then seven back-to-back
       hit loads on one pipe of the words in error and of clean words of the same line. ``CE_COUNT`` is read every
       second cycle while the loads run. A pass has read a word in error when a late cancel voids its writeback,
       or when it is a cancel of a load of such a word and ``CE_COUNT`` rises for it five cycles after the pass.
       Every load with such a pass must write back finally within 9 cycles of its issue (3 plus the 6 extra
       allowed). ``CE_COUNT`` must rise by exactly one for each such pass, in the window where its event is due,
       and by nothing for any other pass. Each word in error must be read in error at least once, no uncorrected
       event may be logged, and every load must write back on its own pipe and commit the model's value. Six
       seeds (``top_ecc_same_pipe`` and ``_2`` to ``_6``).
   * - ``top_probe_forwarded_waiter``
     - Review case R11-1. A load of bytes of a store that waits in the CSB for its line's ``ACQ_M`` joins that
       miss, and a probe of the line follows the grant-ack. The probe must be answered before the whole hold of
       128 cycles has passed, and values and final memory must match the model.
   * - ``top_probe_repair_bound``
     - Review case R11-2. Loads ask for tag repairs of many other sets while a probe's own set needs a repair.
       The probe must be answered within the bound of ``doc/interface.rst``, and values must match the model.
   * - ``top_vec_mask_flush``
     - Review case R8-1. Group load X writes ``v0`` (physical P) and masked group load A under it reads P, with the
       read held by ``vrf_rd_ready`` low in even rounds and taken but not answered in odd ones. A store with late
       data keeps X from committing, and the ROB flushes X and A. The test puts group load E of ``v0`` and masked
       group load D under ``v0`` in their place, and rename gives E the register P again. E's line misses, and A's
       read is answered after D has issued and before E writes P, with X's mask in P. D must commit the model's
       group, which uses E's mask, the complement of X's. Fails unless some round saw every step of the case.
   * - ``top_vec_mask_ecc``
     - Review case R8-3. 16 masked group loads of bytes (``vl`` = 32) read a window in which one word, whose eight
       elements ``v0`` masks off, holds one flipped bit (even rounds) or two (odd rounds), and the next word is
       wholly active. The load must commit the model's group with no trap, and the log must count no event.
       Fails unless the load ran as one window (the pipes held for at most three cycles, where an element run
       would need four or more).
   * - ``top_split_csb_full``
     - R3-8 and R3-9. In 8 rounds, fifteen stores to lines outside the L1 commit and wait in the CSB for 300-cycle
       grants, the last of them with data 80 cycles late, and a line-crossing store behind them puts its low half
       into the last free entry. A load of the high half's first bytes forwards from the SQ, and loads that overlap
       each half in part wait on the store. Fails unless the high half was refused by the full CSB, unless some
       partial load was waiting when the low half moved, when a partial load writes back before the store left
       the SQ, or when a waiting load makes no pass within 20 cycles of the leave wake. Load values and final
       memory against the reference model.
   * - ``top_lr_hold_handoff``
     - R3-11. 64 rounds of an LR and an SC of one word of a line in M, with a probe to I of the line. In even
       rounds the probe comes 0 to 7 cycles after the LR's ``op_done`` and the SC's grant 0 to 80 cycles after its
       request, and in odd rounds the probe comes 0 to 7 cycles after the SC's grant. A monitor finds each cycle in
       which the SC's check result ends the hold while the probe waits, and checks that the line is pinned in the
       next cycle and the probe offered to the control pipe in neither. Such an SC must return 0, and the other
       SC results are checked by the reference model. Every eighth round has an AMOADD in place of the SC with the
       probe waiting from the LR's ``op_done``, and the probe must keep the AMO's check back and be answered before
       the AMO's ``op_done``. Fails unless the handoff came with a probe waiting.
   * - ``top_grant_flush``
     - R3-10. 200 rounds of AMOs, LR/SC pairs, uncached loads and stores and unit-stride vector stores, with the
       ROB flushing the granted op in the cycle of its grant at half of the grants. The grant is void, so each op
       runs once after its refetch. Fails unless the case came for each of the six kinds, or when the uncached
       gets and puts on the link are not one per uncached load and store. Old values, SC results and final
       memory against the reference model.
   * - ``top_drain_refused``
     - Review case R4-1. 16 rounds in which a line X in M takes three generations of eight partial stores (1, 2 or
       4 bytes) to its first four words, split by W,W barriers so that each generation fills its own CSB entry.
       Sixteen misses on other lines of X's sub-bank follow in program order and issue 4 to 64 cycles late with a
       12-cycle grant latency, so their fill beats, which rank above the drain, meet the drain of X. The four
       words are read back and final memory is compared. Refused drain writes are not seen at the ports, so the
       test fails unless fill beats of X's sub-bank fell between the first and the last RAM write of X's words.
   * - ``top_vec_pmp_word``
     - Review case R5-6. A PMP NA4 entry with no access denies the low half of word W, and ``vle32.v`` with
       ``vl`` = 8 starts at W + 4, whose first window reads W. It must commit the model's group without a fault.
       The same load from W and from W - 4 must trap with a load access fault at element 0 and element 1. Twelve
       rounds, four of each. Whether the window falls back to elements is not checked, since either is allowed.
   * - ``top_vec_fallback_reads``
     - Review case R8-2. 16 masked group loads of four registers (EEW 8 to 64) meet a word with two flipped bits
       and active elements in their first window, while the VRF model answers a read in 15% of cycles, so the
       reads of the old rows are still out when the load falls back to the element sequencer. The load must trap
       with hardware error at the word's first element and leave the model's partial group, and the same load
       started past the word must commit the model's group. Fails unless register reads were out when a window
       read the word.
   * - ``top_fence_done``
     - Twelve fence kinds (rw,rw, w,r, w,rw, iorw,iorw, FENCE.I, w,w, rw,w, FENCE.TSO, r,r, r,rw, r,w and o,i),
       each twice in four cases: alone on an empty ROB with the store buffer drained, reached by the commits of
       four older loads and two older stores in the cycle before, behind three committed stores that wait in
       the store buffer for 150-cycle ``ACQ_M`` grants, and behind 20 such stores, so that the store buffer is
       full and committed stores also wait in the SQ. In the last two cases a slow older load keeps the fence
       from the head until the stores have entered the store buffer, whose valid bits the test reads at the
       fence's arrival. Younger loads issue at once. A monitor takes the fence's arrival t, the first cycle after
       its dispatch in which ``rob_head_i`` names it. A fence done at once must send ``op_done`` in t+2, and one
       that waits for older stores no earlier than t+1 and only after the drain check of the ROB model holds. No
       load younger than a fence with successor R or FENCE.TSO may write back before the cycle after its
       ``op_done``. Fails unless every kind met every case, and every kind with successor R and FENCE.TSO had a
       younger load issued three or more cycles before its ``op_done``. Final memory.
   * - ``top_head_commit``
     - Ops that act at the head (FENCE w,w, r,r, rw,rw and FENCE.TSO, an AMO, an LR and its SC, an I/O load and
       store, a load and a store that fault) behind older loads and stores that commit together, from four
       loads and two stores in one cycle down to none, with up to two NOPs before the op. ``rob_head_i`` then
       moves onto the op in the cycle after those commits. The monitor of ``top_fence_done`` times each op from
       its arrival t: a fence done at once in t+2, a non-speculative request and an atomic's ``op_done`` no
       earlier than t+1, and a head fault report no earlier than t+2, because the report is registered from the
       registered head. A request must name the ``rob_head_i`` of its own cycle, and a report that of its cycle
       or the cycle before. Values, traps and SC results against the reference model. Fails unless each op
       arrived after commits, after four loads and two stores in one cycle (the SC, which follows its LR, aside)
       and over NOPs behind commits.
   * - ``top_reset_walk``
     - 16 rounds of SFENCE.VMA and random loads and stores with walks of 60 to 240 cycles, in which ``rst_ni``
       falls between edges with one to four walks out, or while the walker refuses a walk request. The walker
       model drops its walks with the reset. Loads and stores of the dropped walks' pages are offered from the
       first cycle after the reset, in odd rounds after one of those pages was mapped to a new frame during the
       reset, and random traffic follows. Values at commit and final memory. Fails unless the reset fell with
       each number of walks out and with a refused request, a dropped VPN was walked again, and a walk after a
       reset took the ID of a dropped walk for another VPN. With ``+late_answers`` the walker and register file
       models keep their requests through the reset and answer them after it, and the run fails on load values.
   * - ``top_reset_vrf``
     - 16 rounds of unit-stride, strided, indexed, whole-register and mask loads and stores among scalar loads,
       with the register file answering in 2% of cycles, in which ``rst_ni`` falls with one to three register
       reads taken and unanswered, or while the register file refuses a read. The register file model drops its
       reads with the reset. A masked load, which reads ``vmask`` and ``vd_old``, is dispatched in the first cycle
       after the reset, and five more vector ops follow at the usual answer rate. Each must commit with the
       reference model's group, and final memory is compared. Fails unless half of the resets fell with reads
       out, one with more than one, and one with a refused read. With ``+late_answers`` the run fails with no
       commit for 20,000 cycles, and assertions of the LSU's walk port fire.
   * - ``top_flush_behind_grant``, ``top_flush_behind_grant_2``
     - 400 rounds of one to four ops of the random traffic of ``top_random`` and then an AMO (two rounds in
       nine), an LR, an SC, an LR/SC pair, an uncached load of 1 to 8 bytes (two in nine), an uncached store or a
       FENCE rw,rw. Half of the atomics use words that other harts write, and one device word in eight denies its
       access, so that access traps after its grant. Probes, wrong paths, random flushes and interrupts at 2% a
       cycle while an atomic waits at the head run as in ``top_amo_random``, and the ROB flushes behind the head
       at 20% a cycle. Old values, SC results, uncached load values and traps against the reference model, and
       final memory. Fails when the uncached gets and puts on the link are not one per uncached load and store,
       and unless a younger flush came for every kind (AMO, LR, SC, uncached load and store) while it asked for
       its grant, between its grant and its completion and in the cycle of its commit, for a fence before its
       ``op_done`` and in the cycle of its commit, and unless a wrong path resolved over a granted head and a
       grant came in the cycle of a younger flush.

Vector tests
~~~~~~~~~~~~

Vector data lives in a 128 KiB region of its own, which the L2 model never probes. Fault cases use page pairs
whose second page is unmapped until the trap handler maps it. Destination groups are v8 to v23, and v24 to v31 hold
indices. Register contents, masks and indices are random in every round.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``top_vec_unit``
     - Unit-stride loads and stores for every EEW at every legal EMUL with ``vl`` = VLMAX and bases that straddle
       registers (DR-12), then eight rounds of random ones, masked and unmasked, with random ``vl`` and
       ``vstart``, and scalar loads between them. Destination groups, final memory.
   * - ``top_vec_strided``
     - Strides of 0, negative, small, large and smaller than the element, so elements overlap, in directed and
       random ops.
   * - ``top_vec_indexed``
     - Ordered and unordered indexed loads and stores with index EEW 8 to 64 and data SEW 8 to 64, at every legal
       index EMUL.
   * - ``top_vec_segment``
     - Segment forms of unit-stride, strided and indexed ops with 2 to 8 fields.
   * - ``top_vec_whole_mask``
     - Whole-register loads and stores of 1, 2, 4 and 8 registers, and ``vlm.v`` and ``vsm.v``, with ``vstart``.
   * - ``top_vec_ff``
     - Fault-only-first loads with no fault, a fault at element 0 (trap), a fault at a middle and at the last
       element (trimmed ``vl``), and element 0 masked off with a fault at element 1 (trimmed to 1).
   * - ``top_vec_faults``
     - R2-3. For every mode, load and store, with and without segments, a page fault at element 0, at a middle
       element and at the last element, masked or not. The handler maps the page, SFENCE.VMA follows, and the op
       restarts with ``vstart`` at the stop element, renamed again with the trapped op's group as ``vd_old``. The
       trap must come at that element, and the restart must commit and equal the unfaulted run. Then a misaligned
       element and a vector access to the I/O region, each loaded and stored, which must trap. Then vector ops
       whose base is poisoned behind a faulting scalar load, with the trap taken up to 60 cycles late: a load must
       be done with poison and no fault before the flush, at least once, and a store must write nothing.
   * - ``top_vec_corner``
     - The two vector corner cases of the requirements: a masked unit-stride load with nonzero ``vstart`` whose
       last elements lie in an unmapped page and are masked off must complete without a trap, and a
       fault-only-first load faulting at element 0 followed by a younger store and a load of its bytes must trap,
       after which the store and load run again and commit. The ROB model takes this trap up to 60 cycles after
       the head report. The load must write back ahead of the trap in at least one of four rounds, with the
       store's data. Then DR-02: a byte store that has committed waits in the SQ behind a full CSB (300-cycle
       grants) while a vector store over the same byte reaches the head. Final memory.
   * - ``top_vec_random``, ``top_vec_random_2``
     - Twelve rounds of 60 ops, 45% vector ops of every mode (segments at 20%, 8% into an unmapped page) and the
       rest scalar loads, stores and fences, with wrong paths, random flushes, probes, VRF read backpressure and
       two LSU resets with vector ops in flight.
   * - ``top_vec_throughput``
     - DR-11 and DR-12. 256 lines brought into the L1, then 4,000 unit-stride loads of EEW 8 to 64, EMUL 1 to 8,
       ``vl`` = VLMAX and random element-aligned bases, with full dispatch and no issue gaps. Each EMUL has its own
       destination registers. Over 8,000 cycles it reports the loaded bytes of committed ops per cycle on a
       ``PERF`` line and fails below 24.
   * - ``top_vec_elem_rate``
     - Element sequencer rate. Six strided loads (EEW 8, EMUL 8, ``vl`` = 256, strides of 72, 88 and 104 bytes)
       and six indexed loads (index EEW 16, SEW 8, LMUL 4, ``vl`` = 128, ordered and unordered), each alone after
       its lines were brought into the L1. Every element has a line of its own, and consecutive elements lie on
       different banks. The rate of an op is its elements over the cycles from its first element access to its
       last, which are the cycles in which a vector access holds a load pipe's issue ready low. Each class
       reports its rate on a ``PERF`` line and fails below 1.8 elements a cycle. The rate from ``vop_issue`` to
       ``op_done`` is printed beside it and not checked.
   * - ``top_vec_partial_throughput``
     - R5-5. The mix of ``top_vec_throughput`` in runs of 16 loads that are masked, have a tail of up to half of VLMAX, are both, or
       start at a random ``vstart``, with a random mask in ``v0`` and a VRF that answers every read in the next
       cycle. Over 8,000 cycles it reports the bytes of destination groups of committed ops per cycle on a
       ``PERF`` line, with the bytes from ``vstart`` to ``vl`` and the active bytes beside it, and fails below 24.
   * - ``top_vec_store_throughput``
     - Unit-stride stores into 256 lines brought into the L1 in M, the plan's mix (EEW 8 to 64, EMUL 1 to 8,
       ``vl`` = VLMAX, random element-aligned bases), 400 back to back at the ROB head with the non-speculative
       grant in the cycle of the request. The ``PERF vector_store_bytes_per_cycle`` line gives the stored bytes
       over the cycles from the first store's grant to the last store's ``op_done``, with the mean cycles from one
       store's ``op_done`` to the next store's grant beside it. Then the same 400 stores each behind a
       ``FENCE rw,rw``, so each starts with an empty CSB, which holds all five lines a store can touch.
       ``PERF vector_store_bytes_per_cycle_alone`` gives their bytes over the sum of their cycles from grant to
       ``op_done``, and ``PERF vector_store_issue_bytes_per_cycle`` their bytes over the cycles from each store's
       first access to its last, which are the cycles in which a vector access holds a load pipe's issue ready
       low. The requirements set no vector store target. The stream is also given as a share of the drain's
       bound of two 8-byte words a cycle (``PERF vector_store_drain_share``), with what bounds it: the shares of
       cycles from each grant to its ``op_done`` and from each ``op_done`` to the next grant, the share in which the
       store buffer was full, and the drain's lines a cycle. The only check on the figures is that the stream stays within the
       drain's bound. The mix is drawn from a seed of its own (``+mix_seed``, 1 by default), so processes that
       other tests add to the testbench leave it unchanged. The store buffer's occupancy in each part comes from
       the perf probe. Final memory.
   * - ``top_vec_store_group``
     - Group stores (unit-stride with one field, whole-register and mask stores with an element-aligned base)
       compared with the vector model. Every element-aligned offset from a 32-byte boundary for each EEW, with
       random EMUL, ``vl``, ``vm`` and ``vstart``. Masks that are random, sparse (one element in 16) and all zero.
       Stores of eight registers at 0, 8, 16 and 24 bytes past a 32-byte boundary with no active byte (zero
       mask, ``vstart`` >= ``vl``) or with active bytes only in the last window. Stores of eight registers at 8, 16
       and 24 bytes past a boundary, each behind SFENCE.VMA with walks of 12 to 60 cycles, so the first window
       waits for its walk while the later rows are read (R9-1).
       ``vstart`` above 0, ``vstart`` = ``vl`` - 1 and ``vstart`` >= ``vl``, with ``vl`` of 1, 3, 7, 13, 29,
       37, 61, 97, 131 or 251 cut to VLMAX. EEW 64 at 8, 16 and 24 bytes past a 32-byte boundary. Whole-register
       stores of 1 to 8 registers and ``vsm.v`` at any byte offset. Eight rounds of eight back-to-back stores over
       one 512-byte area with group loads of it between them, the last four rounds with wrong paths and flushes.
       16 stores that run into an unmapped page, masked or not, two of them with every element in that page
       masked off so that they complete: the trap must come at the model's stop element
       with its ``tval``, the even rounds restart from the reported ``vstart`` and must leave the bytes of an
       unfaulted run, and the odd rounds read the bytes below the page after the trap. 12 stores across a PMP
       region of 4 to 24 bytes (a TOR entry, 4-byte aligned) inside a page must trap with a store access fault,
       and loads of the bytes past the region must find them unwritten. In every third round the elements that
       touch the region are masked off and the store must complete. Most stores have younger loads of their
       bytes that issue 1 to 6 cycles after dispatch, and some have loads that the ROB model holds until the
       store's ``op_done`` and then issues within two cycles. A load first issued in or after the cycle of the
       ``op_done`` must return the committed value at its first writeback, because ``op_done`` follows every
       write of the store into the CSB. A non-speculative request for an op more than one cycle after its grant
       is an error, so a store that falls back to element accesses must not ask again (R9-4). Fails unless some
       early load was refetched with other bytes and some held load was checked. ``top_vec_store_group_init``
       runs the same test from a random start state of the LSU.
   * - ``top_vec_store_backpressure``
     - Twelve rounds of six group stores of four or eight registers (unmasked, whole-register, and masked with a
       tail and ``vstart``) behind 20 scalar stores to lines out of the L1, all with grants 120 to 300 cycles after
       the acquire and the acquire channel ready in 40% of cycles. By round: the store lines are out of the L1,
       are shared with another hart (read in S first), sit behind an acquire channel closed for 200 to 600
       cycles, or are probed to S or I every 10 to 40 cycles while the stores wait to drain. Odd rounds take VRF
       reads in 30% of cycles and answer in 15%. Memory, completion and the loads held until ``op_done`` are
       checked as in ``top_vec_store_group``. The store buffer's occupancy and full share in each round come from
       the perf probe and are not checked. Vector stores start behind older CSB entries, so a vector store can
       meet the scalar stores' entries parked for M as well as its own. Fails unless
       some held load and some probe of a store line were reached.
   * - ``top_vec_store_full_csb``
     - Eight rounds of a vector store behind 20 scalar stores to lines out of the L1, whose ``ACQ_M`` grants
       come 200 cycles after the acquire, so the store buffer is full when the vector store reaches the head.
       Even rounds use a group store of four or eight registers, odd rounds a strided store of up to eight
       elements, within VLMAX. Younger loads of its bytes, some held until its ``op_done``. Values, traps and
       final memory. Fails unless some cycles had the vector store at the ROB head and the buffer full.
   * - ``top_vec_store_over_scalar``
     - Twelve rounds in which six scalar stores write bytes inside a group store's span on lines out of the L1,
       then 2 or 12 more scalar stores to other such lines, then the group store, then two scalar stores of
       bytes in its span again. With slow ``ACQ_M`` grants the older stores are still in the store buffer when
       the vector store could start. Final memory must hold the bytes in program order, and held loads check
       the values after its ``op_done``.
   * - ``top_vec_store_refused``
     - Six rounds of an eight-register group store (32 elements of 8 bytes) behind 24 scalar stores that keep
       the store buffer full for hundreds of cycles with slow ``ACQ_M`` grants. Values, completion and final
       memory, with the buffer's full share from the perf probe.
   * - ``top_vec_store_refused_flush``
     - The same stores. Even rounds flush from a younger load 1 to 12 cycles after the vector store's
       non-speculative grant, which must not touch the store. Odd rounds place the store so that element 4 to 31
       is the first in an unmapped page: it must trap there with the model's ``vstart``, and its restart must
       leave the bytes of an unfaulted run. Fails unless some flush was made.
   * - ``top_vec_store_refused_fault``
     - 15 or 16 older scalar stores whose write grants take 200 cycles fill the store buffer, and a group or
       strided store of 32 elements follows, whose element 4 to 31 is the first of a page that the walker faults.
       The store must trap there with the model's ``vstart``, every earlier element must reach memory exactly
       once, and the restart must leave the bytes of an unfaulted run. Fails unless the fault arrived while a
       window of the store was refused by a full buffer.
   * - ``top_vec_split_low_half``
     - 16 group loads, each with a window split over a line boundary whose only active bytes lie below it, in a
       cold line, while 40 younger scalar loads that miss keep pipe 0 busy with replays, so the window's retry
       leaves on pipe 1 alone. Masked unit-stride loads with EEW 8 to 64, unmasked loads whose ``vl`` ends at the
       boundary, ``vlm.v`` and one-register whole-register loads in turn. The destination groups must match the
       model, and the run fails unless a vector access left on pipe 1 beside a pipe 0 replay. Two seeds.
   * - ``top_vec_vrf_port``, ``top_vec_vrf_port_2``, ``top_vec_vrf_next``, ``top_vec_vrf_slow``
     - Register file read port timing. Six phases of three rounds of 40 ops with no gaps: group loads (masked,
       with a tail, with ``vstart``, whole-register and mask loads), strided, indexed and segment loads, group and
       element stores, loads of ``v0`` under the masked ops behind them, fault-only-first loads and ops that run
       into an unmapped page, and unit-stride loads and stores that trap in mid-group and restart from their
       ``vstart``. Half of the ops take the destination of the op before, so ``vd_old`` and store data are groups
       that older loads are still writing. The phases hold ready in stretches of up to 200 cycles or 3, answer 0
       to 40 cycles late, 3, 17 or 0 cycles late, or at a rate of 10% a cycle. While reads are out or held, the
       ROB flushes a vector op younger than the oldest one in flight, at most once in 30 cycles. Groups, ``vl``,
       traps, ``vstart`` and restarts against the reference model, and final memory. Fails unless 20 masked,
       20 tail and 20 ``vstart`` group loads, 10 of each other load class, 20 group and 20 element stores,
       20 traps and 5 restarts committed, 20 directed flushes came with reads out and 5 with a read held, each
       answer delay class had 50 answers and 10 reads were refused for 30 cycles in a row. ``top_vec_vrf_next``
       pins the register file at ready always and answers in the next cycle, and ``top_vec_vrf_slow`` at 25
       cycles with ready in stretches of up to 150 cycles, and both skip the checks of the timing classes.
   * - ``top_vec_group``
     - Group loads aimed at the group engine, in the vector region's own pages. Page crossings: six unit-stride
       loads with EEW 8 to 32, EMUL 1 to 8 and bases 3 to 61 bytes below an unmapped page, none a multiple of 8,
       trap at the page's first element and restart from ``vstart``, and the same six as fault-only-first loads
       trim ``vl`` to that element. Retries: 16 pairs of back-to-back group loads whose first one (EEW 8, EMUL 8,
       base offsets 0, 8, 5 and 27) meets a cold line or an older store in its last window, with ``op_done`` in
       program order, and fails unless some first load waited for its line. Flush: 24 pairs in which the ROB
       flushes the second load 0 to 11 cycles after the first one's first window, and fails unless some flush
       came before the first one's ``op_done``. Splits: whole-register loads of eight registers and ``vlm.v`` with
       ``vl`` = 256 at bases that are 8-aligned but not 32-aligned, which must take both pipes in one cycle at
       least once per line crossing (4 and 1). Errors: a double-bit error in a word of the third window traps
       with cause 19 at that word's first element and logs two uncorrected events, the window's and the element
       access's, the first with its syndrome and address. R5-3: a double-bit error in the last word of a group
       load's only window in a clean line, which the L2 model probes to I as soon as the element sequencer reads
       its first register. The load must commit, and the window's uncorrected event must be the only one.
       Atomics (R5-1): eight relaxed AMOs or SCs of a word wait 200 cycles for their grant ahead of a group load
       of the word, which must return the atomic's result, and the test fails unless some load reached memory
       before its atomic was done. Every group is compared with the vector model, which takes words marked uncorrectable as cause 19, and
       every register is written once.
   * - ``top_vec_group_ce``
     - A single-bit error in a word of the third window of a group load. The load must commit with the corrected
       data and log one corrected event with its syndrome and address.
   * - ``top_vec_group_tag``
     - A check bit of a vector load's tag flipped in the copies of both load pipes, under two group loads and
       two strided loads with the element size as stride, which run element by element. Each load must commit without a trap
       or a new fetch, the way must be repaired in all three copies, and one corrected tag event must be logged
       with its syndrome and line address.
   * - ``top_vec_element_ce``
     - A data bit flipped in a word of a strided load with the element size as stride, which runs element by
       element, at EEW
       8 to 64 and bases off the word boundary. The load must commit with the corrected bytes, leave no
       uncorrected event and one to eight corrected ones (every element access of the word may meet the error
       until the scrub), the first with the word's syndrome and address.
   * - ``top_ecc``
     - DR-09, R2-4. Directed array errors, made through the RAM model's test access (``lsu_ram_access``): a
       single-bit error in each of the eight word positions and in loads that use only part of two words, errors
       in both words of a load followed by loads of each word alone (both words scrubbed, one event), the
       correction latency on each pipe with the other pipe idle, busy with hits on other RAMs, or meeting its own
       error in the same cycle, a stuck bit under six loads, double-bit errors on loads with both pipes in one
       cycle, a flush sent one cycle later each round from the issue, so one round kills the load in its replay
       cycle, single-bit errors in each tag copy, double-bit errors in one, two and three copies of a clean and a
       dirty line, R2-4 with a flushed load of another line of the set, partial and whole-word stores over
       correctable and uncorrectable words, a load of bytes that an older store covers over an uncorrectable word
       issued 0 to 6 cycles after the store's address on each pipe (the loads that read the word must be named by
       an ordering replay, which the ROB model answers only after the head fault report, and both outcomes must
       occur on each pipe), an AMO and an LR of a correctable word, and probes and evictions of
       dirty lines with either error. It checks values, traps, repaired rows and scrubbed words in the arrays,
       corrupt flags and data of each link beat, and the error log's counts and records against the interface
       specification. A load with a correctable error must write back at most 6 cycles later than the same load
       without it, counted from issue to writeback. ``+ecc_only=GROUP`` runs one group of cases.
   * - ``top_vec_flush_behind_grant``, ``top_vec_flush_behind_grant_2``
     - Eight rounds of 60 ops as in ``top_vec_random``, with stores at 60% of the vector ops, fences at 10% of
       the scalar ops and no LSU reset, and with the flushes behind the head of ``top_flush_behind_grant``.
       Destination groups, traps and final memory against the reference model. Fails unless a younger flush came
       while a vector store asked for its grant, between its grant and its ``op_done`` and in the cycle of its
       commit, and unless a wrong path resolved over a granted head and a grant came in the cycle of a younger
       flush.

Cover points
------------

These are SVA cover properties in ``lsu_cover`` on the LSU ports.

- Dispatch: four slots, slots with gaps, a group held by ``disp_ready_o``, a group in a flush cycle.
- Issue and writeback: load issue refused, two writebacks in one cycle, a cancel, wakeups on both pipes, a poisoned
  writeback without fault, a faulting writeback, two store completions in one cycle, a writeback in a flush cycle.
- Commit: four loads, two stores, commit and flush in one cycle, a fence completing right after two stores commit.
- Faults: each of the seven causes at the head, an ordering replay, a non-speculative grant.
- Translation: SFENCE.VMA with four walks open, a walk response in the SFENCE.VMA cycle, SFENCE.VMA done and the
  flush after it, a walker page fault, a 512 GiB leaf.
- Link: ``ACQ_S``, ``ACQ_M``, uncached get and put, ``GNT_E``, a grant held by ready, a corrupt grant beat, a probe,
  ``PACK_DATA``, ``REL`` and ``REL_DATA``, a release-ack, the link-reset handshake and an acquire within 20 cycles
  of it.
- Resets: a writeback while ``presetn_i`` is low.
- Atomics (in ``tb_lsu_amo.svh``): an atomic done, an atomic faulted, a flush while a non-speculative request
  waits, and a probe taken while one waits.

``flush_meets_fill_and_fault`` in ``tb_lsu`` reads the flush and wake inputs of ``lcr_lq`` through a module bound
to it (``lsu_lq_tap``). It fires in a cycle where the LQ applies a flush, an MSHR fill wakes its loads, and the load
that the flush kills is in L3 (its wakeup two cycles earlier). ``top_flush_fill`` also counts these cycles.

Further top-level runs
----------------------

``top_errlog`` injects double-bit errors and corrupt beats into fills and reads the error log over APB: counts,
the held first record (syndrome from the testbench's own encoder, source, the address of the word in error), the
RW1C status and the interrupt. ``top_random_fast`` and ``top_random_fast_1`` rerun the random traffic with the L2
granting two cycles and one cycle after the acquire, and ``top_coh_fast`` the coherence cases with two. The random
runs with injected fill errors are ``top_random_ecc_1`` and ``top_random_ecc_2``.

The throughput test sorts the 40,000 load slots of its window. A slot is useful when its pass writes back. A
cancelled pass is charged to a sub-bank conflict when the other pipe had a load in L2 on the same RAM in another
row (known from the wakeups at the ports), to drain priority when it was a sub-bank replay without such a load, and
to other replays otherwise. A cycle with no pass is charged to the issue model when a ready load was not offered,
to a full LQ or SQ when dispatch was refused for want of entries in the last three cycles, and to the issue model's
operand delay or empty window otherwise. It binds a probe into the LSU (``dv/perf``) that reads internal signals
for this report only (replay reasons and store buffer occupancy) and checks nothing.

Spike comparison
----------------

Spike is the second source of expected values. We write single-hart programs in assembly
(``dv/tests/cases/spike_*.S``), build them with the RISC-V GCC, run them on Spike with a commit log, and turn each
log into a stream that ``tb_lsu`` replays through the LSU with ``+test=spike +stream=FILE``. The ROB model runs the
stream as it runs any program, out of order with wrong paths, random flushes of real ops, probes and reordered
fills, and the reference model checks every commit and trap as usual. The test compares each committed load value,
each atomic's result (old value or SC result), each vector op's ``vl`` and each vector load's whole destination
group, and each trap (cause and tval, and ``vstart`` for a vector op) with Spike's in program order, and stops at the first difference or at any other
failed check. After the final drain every line that the program touched must hold what Spike left in it. An op
that never commits or traps stops the run through the stall check, and the test also fails unless every op of the
stream was compared. A Spike difference without a reference-model error beside it means that the model and Spike
disagree, which the specification settles.

Programs
~~~~~~~~

Every program starts from ``dv/spike/crt.S`` and is linked by ``dv/spike/link.ld``, with the memory map and macros
of ``dv/spike/spike.h``. The start code sets the trap vector, clears the delegation registers and lets PMP entry 15
give S and U every address. The program then runs in M-mode. It writes page tables with M-mode stores, writes
``satp`` followed by ``SFENCE.VMA``, and enters S- or U-mode code with ``mret``. That code ends with ``ecall``, which
returns to the M-mode program. Every other data fault is skipped by the handler, which steps ``mepc`` by four
(the programs are assembled without compressed instructions), and any other trap ends the run with the cause as exit
code. The handler owns ``t5``, ``t6`` and ``s11``. A program passes by writing 1 to ``tohost``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Program
   * - ``spike_ldst``
     - Loads of every size, signed and unsigned, aligned, misaligned within a line, across lines and across pages.
       Stores of every size, aligned and misaligned, with loads that cover them whole, in part and around them.
       Each fence kind (``rw,rw``, ``w,w``, ``r,r``, ``w,r``, ``r,w``, ``rw,w``, ``r,rw``, ``w,rw``,
       ``iorw,iorw``, FENCE.TSO, FENCE.I) between a store and loads of its bytes and of another line. It runs in
       M-mode without translation, in S-mode on Sv39 4 KiB pages whose frames are apart and on a 2 MiB page, and
       in U-mode on the same pages made user pages.
   * - ``spike_sv39``
     - Sv39 with 1 GiB, 2 MiB and 4 KiB leaves. Load and store page faults from read-only, D clear, A clear,
       invalid, reserved (W without R) and misaligned superpage PTEs, user pages in S-mode, execute-only pages,
       non-canonical addresses, and crossing accesses whose high half faults. Access faults from leaves with no
       memory behind them. SUM and MXR in S-mode. PTE stores from S-mode followed by SFENCE.VMA for all, by
       address, by ASID and by both. U-mode on user pages with S pages faulting, also with SUM set. M-mode with
       MPRV, whose handler return leaves MPP at U.
   * - ``spike_sv48``
     - Sv48 with 4 KiB, 2 MiB, 1 GiB and 512 GiB leaves, faults from read-only, D clear, invalid and user pages, a
       misaligned and a read-only 512 GiB leaf, and addresses that are not canonical in Sv48. Access faults from a
       4 KiB and a 512 GiB leaf with no memory behind them. A PTE store that makes a page valid, and two 1 GiB
       pieces of one 512 GiB leaf that must both fault after its A bit is cleared and an address fence names one of
       them.
   * - ``spike_pmp``
     - NAPOT, TOR and NA4 entries that deny stores or every access, a region below a larger one and then above it,
       accesses that cross a region boundary at a page, and partial matches within a line, each run in M-, S- and
       U-mode. Then M-mode with MPRV and a locked entry that holds M-mode.
   * - ``spike_random``
     - About 2,000 loads of every size and sign, stores and fences drawn by the assembler from a fixed sequence,
       within 2 KiB on either side of a page boundary, first in M-mode and then in S-mode with the two pages on
       frames apart, so that ops alias, forward and cross lines and the page often.
   * - ``spike_dense``
     - The same kind of traffic, about 2,500 ops within 128 bytes on either side of the page boundary, in M-mode,
       in S-mode with SUM on user pages and in U-mode, so nearly every op overlaps an older one in flight.
   * - ``spike_dense_fault``
     - ``spike_dense`` with the page above the boundary read-only in S-mode and a supervisor page in U-mode, so
       about 700 stores and loads trap there, also as the high half of crossing loads, among the forwarding
       traffic. A store that would cross into that page becomes a load (see below).
   * - ``spike_offsets``, ``spike_offsets_2``
     - Loads of 2, 4 and 8 bytes at every byte offset of a line and of the last line before a page boundary, then
       stores at every offset, each followed by a load of its bytes and of the doublewords under it, in M-mode and
       in S-mode with the two pages on frames apart. ``spike_offsets_2`` runs it on another seed.
   * - ``spike_remap``, ``spike_remap_2``
     - S-mode PTE stores that move four pages among eight frames, some read-only or with A clear, each followed
       by SFENCE.VMA by address, by ASID, by both or for all, in 60 rounds of 12 random loads and stores over the
       four pages. Two pages can share a frame. ``spike_remap_2`` runs it on another seed.
   * - ``spike_amo``
     - Every AMO function in .W (on both words of a doubleword) and .D, over old values and operands at the signed
       and unsigned extremes, each followed by a load of the doubleword. LR/SC pairs that succeed, SCs without a
       reservation, SCs to another word of the LR's line and to the next line, the ``aq``, ``rl`` and ``aqrl`` forms,
       atomics between plain stores and loads of the same word and its neighbours, loads and a store to another line
       between an LR and its SC, atomics with ``rd`` zero, and eight rounds of an LR/SC increment loop. It runs in
       M-mode without translation.
   * - ``spike_amo_fault``
     - LR, SC and AMOs of both widths that are misaligned at every offset, in M-mode and in S-mode under Sv39. In
       S-mode every kind of atomic on a read-only page, an invalid page, a page with no memory behind it, pages with
       D or A clear and a user page, beside the same atomics on a good page.
   * - ``spike_random_init``
     - The ``spike_random`` stream from a random start state (``+random_init``).
   * - ``spike_sv39_2``
     - The ``spike_sv39`` stream on another seed, whose wrong paths meet a store to the same line through another
       VA.
   * - ``spike_vec``
     - About 400 vector loads and stores of every class (unit-stride, strided with zero, negative and overlapping
       strides, indexed ordered and unordered with index EEW 8 to 64 from tables of offsets, segments of two to
       five fields, whole-register, mask and fault-only-first) with random masks and now and then a ``vstart``
       written before the op, in blocks of ten under a random SEW, LMUL (1/8 to 8) and ``vl``. Scalar loads and
       stores of the same bytes are mixed in. It runs in M-mode and then in S-mode under Sv39 with the data pages
       on shuffled frames.
   * - ``spike_vec_fault``
     - The same vector traffic in S-mode under Sv39, in 32 blocks. Before each block one of the two pages beside
       the vector base and one or two more are made invalid, and each block starts with ops that cross into the
       invalid page at a random element (unit-stride, segment, masked, fault-only-first, and strided downwards
       with a negative stride). The program's own handler maps the faulting page from a shadow table, fences and
       returns to the same instruction, so the op restarts from ``vstart``, and a fault-only-first load that
       reaches the page past element 0 trims ``vl``. About 40 vector ops trap, most at an element above 0.
   * - ``spike_vec_fault_init``
     - The ``spike_vec_fault`` stream from a random start state (``+random_init``).

Flow
~~~~

``make test`` builds every stream into ``build/spike/`` before the runs start (``make spike-streams`` alone builds
them). A missing compiler, a missing Spike, a program that fails on Spike or a log line that the conversion cannot
read fails the make step. Spike runs with ``--isa=rv64gcv_zicclsm_zvl256b``, so that it performs misaligned
accesses as the LSU does instead of trapping and has the LSU's VLEN, and with memory at the two main memory regions
of ``PMA_REGIONS_DEFAULT``.

``dv/spike/log_to_stream.py`` reads the program's ELF image and the log (``-l --log-commits``). It follows the
registers, ``mstatus``, ``satp``, PMP and the privilege through the log, checks the privilege of every commit and
the address and data of every load and store against the registers, and rejects any line or memory instruction it
does not know (floating-point accesses among them). For an atomic it computes the old value and the new
memory value from its own copy of memory, and rejects the log unless Spike's read, write and ``rd`` agree. An SC
succeeded when Spike logs its write.

For vector ops the conversion also follows the 32 vector registers, ``vl``, ``vtype`` and ``vstart``. It runs each
vector load and store on its own copy of the registers and memory by the rules of the interface specification, and
rejects the log unless Spike's element addresses (and store data) are the ones it computed in the same order, and
every register that Spike logs for a load holds what it computed. A vector op that traps is logged by Spike as a
commit line followed by the exception. That line gives ``vstart`` at the stop element, and the conversion completes
the elements below it (for a store also the fields of the stop element ahead of the faulting one). A fault-only-first
load that trims logs its new ``vl``. Every vector register write of another instruction becomes a record, so the
testbench starts each vector op from Spike's registers. The stream holds, in this order:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Record
     - Meaning
   * - ``stream N``
     - Number of ops in the stream.
   * - ``reserved PA``
     - A line that a completed LR or SC reached on Spike. The testbench never probes it.
   * - ``image PA DATA``
     - Initial 64 bytes of a line that an access or a page walk touches, from the ELF image or zero. The L2 and
       reference memories take them.
   * - ``csr ...``
     - Privilege, MPRV, MPP, SUM, MXR, satp mode and ASID, ``pmpcfg0``, ``pmpcfg2`` and the 16 ``pmpaddr``, written
       before the next op whenever one of them changed. The testbench applies it once the ROB is idle.
   * - ``pages``, ``leaf VA LEVEL PTE_PA``
     - The page map, rebuilt once the ROB is idle whenever ``satp`` or a table changed. Every entry of a reachable
       table that does not point to a further table is a leaf whose PTE the walker and the model read from memory,
       so PTE stores take effect.
   * - ``op KIND VA SIZE UNSIGNED DATA CAUSE TVAL``
     - A load (``L``) with Spike's value, or a store (``S``) with its data, and Spike's trap cause and tval, or
       cause 0.
   * - ``atomic KIND FUNCTION VA SIZE AQ RL OPERAND RESULT CAUSE TVAL``
     - An ``LR``, ``SC`` or ``AMO`` with its ``lcr_amo_e`` function, ``aq`` and ``rl``, the rs2 operand, and the
       result that Spike wrote to ``rd`` (the old value, sign-extended for .W, or the SC result), with Spike's
       trap cause and tval, or cause 0.
   * - ``vop KIND MODE EEW SEW LMUL NF VM FF VL VSTART VD VS2 BASE STRIDE CAUSE TVAL STOP VL_OUT``
     - A vector load (``L``) or store (``S``) with its descriptor fields (``MODE`` an ``lcr_vmode_e`` name,
       register numbers architectural), Spike's trap cause, tval and ``vstart`` at the trap, or cause 0, and the
       ``vl`` that ``op_done`` must report.
   * - ``vdata REG DATA``
     - After a ``vop`` of a load that Spike completes, one line for each register of its destination group in
       order, with Spike's contents after the load.
   * - ``vreg REG DATA``
     - A vector register written by another instruction (all 32 as zero before the first vector instruction). The
       testbench writes it once the ROB is idle.
   * - ``fence PRED SUCC TSO I``, ``sfence RS1_ZERO RS2_ZERO VA ASID``
     - Fences and SFENCE.VMA in program order.
   * - ``final PA DATA``
     - The 64 bytes of each of those lines at the end of the Spike run.
   * - ``end``
     - End of the stream.

A new program is a file ``dv/tests/cases/spike_NAME.S`` with a ``main`` label and a line in ``dv/tests.list``
that names ``+stream=build/spike/spike_NAME.stream``. Vector programs draw their ops with the macros of
``dv/spike/vector_ops.h``.

Where Spike and the specification differ
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All of these are legal RISC-V behavior, and the programs keep clear of the first two.

- A misaligned access that crosses a line inside one page is checked by Spike against PMP as one access, while
  the LSU checks each line half on its own bytes. An access whose halves lie in two PMP regions faults on Spike and
  completes on the LSU.
- Spike writes the first page of a page-crossing store whose second page faults, while the LSU writes neither half
  of a faulting store. The conversion rejects a log where such a store changes a byte of its first page, so a
  program may only let it write back the bytes that are already there.
- Spike performs misaligned accesses only with Zicclsm in its ISA string. Without it, it raises address-misaligned
  where the LSU splits the access.
- A misaligned LR, SC or AMO raises an access fault on Spike (cause 5 for LR, 7 otherwise) before translation,
  where the LSU raises address-misaligned (4 or 6). The conversion writes the LSU's cause for a misaligned atomic
  whose Spike tval is its VA, so a program places misaligned atomics only where the aligned ones complete.
- Spike performs misaligned vector elements with Zicclsm, where the LSU raises address-misaligned. The conversion
  rejects a misaligned element.
- Spike leaves the loaded fields of the stop element of a segment load in the destination at a trap, where the LSU
  writes them from ``vd_old``. A restart loads them again, so the programs restart every trapped vector load.
- The LSU leaves tail and masked-off elements undisturbed under every policy, so the conversion rejects vector
  accesses under ``vta`` or ``vma`` set, where Spike may write them.
- A probe of the testbench's other harts between an LR and its SC makes the SC fail, which Spike never sees. The
  test keeps every line that an LR or SC reached on Spike out of its probe list. AMOs on other lines still meet
  probes.

Unit tests
----------

Each hard unit has its own testbench with its own reference model, written from the unit's note and the unit
contract, reading only the module's ports.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Scope
   * - ``sq_csb_unit``
     - SQ and CSB together: allocation, address and data in either order, store done once, every forwarding case
       with the answers of both queues checked one cycle after the search,
       commit and move order, flush with committed stores behind a full CSB and ROB index wrap, coalescing,
       barriers, NEED_M, fences, final memory in program order per address.
   * - ``dtlb_unit``
     - DTLB with a page-table and walker model: translation for every page size, permissions against the
       privileged spec, walks, merging, retry, SFENCE.VMA of every kind with stale walks, the 512 GiB case,
       capacity, and page-size overlap.
   * - ``lq_unit``
     - LQ, replay and fault tracker: allocation, read ports, every wake condition with its event before and after
       the pass, picks cycle by cycle, commit, flush with rollback, fault records and the head report.
   * - ``ord_unit``
     - Ordering checks of the LQ alone, directed: a load in L3 whose entry is in flight and not done under an
       older, a younger and a neighbouring store, completed loads by data source and forwarding store age, the
       oldest of three violators across the ring end, load-load after a completion in L3 with the result in L4,
       a replay and a kill of the younger load, and an LR read, each report checked in its cycle. Written by the queue's designer, with
       expected reports from the interface specification.
   * - ``pmp_unit``
     - PMP decode and check against a byte-wise model of the privileged spec: random entries of every mode
       clustered so that they overlap, meet and cross, TOR ranges that are empty or inverted, locked entries,
       every privilege with MPRV, accesses of every size on and beside the boundaries, for each access kind.
   * - ``errlog_unit``
     - Error log: register map, APB errors, saturation rules, first records, same-edge orders, both resets.
   * - ``vseq_gst_unit``
     - Group store engine alone, 600 stores with random EEW, rows, base offset, ``vl``, ``vstart`` and masks of
       every density, behind a VRF that answers one to four cycles late and takes 70% of requests, and lanes that
       return each window four cycles after issue, retried in up to 30% of passes, faulted at or above a random
       window address, with replays holding either pipe. Each store must end once, with a done or a hand-over at
       the first element of the first faulting window that has an active byte, and its CSB writes must hold
       exactly the active bytes below that point, each written once with its data byte. Written by the engine's
       designer, with expected bytes from the bench's own model of the windows.
   * - ``ecc_codec``, ``sram_1p``, ``sram_1p_asap7``
     - SECDED codecs and the RAM wrapper, behavioural and mapped to the ASAP7 macro models. These two benches
       were written by the wrappers' designer, with expected values from the testbench's own syndrome and array.

Formal
------

``make formal`` runs every task of every ``.sby`` file under ``formal/`` with SymbiYosys, four at a time, each
cut off after ``FORMAL_TIMEOUT`` seconds (600 by default). A task passes only when SymbiYosys reports PASS. A
failure, an error, a time-out or an undecided proof fails the target. The summary is written to
``build/formal/summary.txt``. ``make ci`` runs ``make formal-ci``, which leaves out the tasks named in
``FORMAL_SLOW`` in the Makefile because they do not fit into the half hour of CI.

Small configuration
~~~~~~~~~~~~~~~~~~~

Every proof except the error log's runs at the small configuration of ``rtl/lcr_pkg.sv``, which is selected by
defining ``LCR_SMALL``. Index and count widths, and the source width of the L2 link, are derived from the sizes below.
The set count stays at 64 because no proof of the cache arrays has been made. ``make lint`` runs Verilator and
slang on both builds at the small configuration too. Its waivers are in ``rtl/lint_waivers_small.vlt``, and
slang's useless-cast warning is off there because casts that widen at full size keep their width.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Size
     - Full
     - Small
   * - LQ entries (``LQ_DEPTH``)
     - 72
     - 8
   * - SQ entries (``SQ_DEPTH``)
     - 48
     - 4
   * - CSB entries (``CSB_DEPTH``)
     - 16
     - 2
   * - MSHRs (``MSHR_NUM``)
     - 16
     - 2
   * - Miss entries (``MISS_ENTRIES``)
     - 20
     - 3
   * - DTLB entries (``DTLB_ENTRIES``)
     - 48
     - 4

Note that every small depth is a power of two, so a ring pointer there wraps by itself, and a fault in the wrap
compare of a full-size ring (48 or 72 entries) is not seen by these proofs.

We ran every top-level test of ``dv/tests.list`` on the simulator at the small configuration, with
``+define+LCR_SMALL`` added to the row's command. 132 of 148 passed and none hung. The others fail for these
reasons:

- Four tests miss their throughput targets with the smaller queues (``top_throughput``, ``top_refill``,
  ``top_vec_partial_throughput``, ``top_vec_elem_rate``).
- Nine directed tests do not reach their case (``top_coh_cases``, ``top_coh_fast``, ``top_sfence_walks``,
  ``top_vec_store_order``, ``top_vec_load_pass``, ``top_vec_load_pass_planted``, ``top_vec_store_group``,
  ``top_vec_store_group_init``, ``top_vec_mask_flush``).
- ``top_faults`` gives the two loads that use a faulting load's result a poisoned base on their first dispatch,
  which stands for a result taken before the trap. With eight LQ entries they dispatch only after that load has
  trapped, so the poison no longer stands for anything. The LSU answers a poisoned base as specified, with poison
  and no fault, the ROB model commits the loads, and the reference model, which expects their page faults, fails
  the run. The ROB model's rule is a testbench limit, and the full-size run meets its case.
- ``top_r10_2`` sees line X acquired twice in six of its twelve rounds. The probe is answered 8 cycles after it is
  taken, before the two waiting loads read X, so they fetch it again. Values match the model.
- ``top_vec_store_over_scalar`` sees one load that issued 6 cycles after a group store's ``op_done`` return bytes
  other than those it committed, and one ordering replay refetched it. The replay can only come from the two
  scalar stores that the test places between the group store and its loads. They dispatch only once the group
  store has left the four-entry SQ, so their addresses can arrive after ``op_done``, which the check does not
  expect. Values and final memory match the model.

``top_fence_done``, ``top_head_commit``, ``top_reset_walk`` and ``top_reset_vrf`` were added later and run the
same way on their own. The two reset tests pass. The other two break no timing rule but do not reach every case
at these queue sizes. In ``top_fence_done`` nine fence kinds never reach the head with committed stores in the
SQ, o,i never right after commits, and r,r has no younger load issued three cycles before its ``op_done``. In
``top_head_commit`` the I/O load never follows four loads and two stores that commit in one cycle.

``top_flush_behind_grant`` and ``top_vec_flush_behind_grant`` were run the same way at both seeds. Every value,
trap and final memory matched the reference model, but neither reaches every case, because dispatch needs four
free SQ entries and so few ops get behind a head that holds an SQ entry. No flush came behind a vector store or in
the commit cycle of an AMO, an LR or an uncached store, and at most one wrong path resolved over a granted head.

``top_vec_mask_flush`` cannot set up its case because dispatch needs four free SQ entries, which is the whole SQ
at this size. Dispatch therefore waits for the store with late data to commit, X commits before A dispatches,
and the test has no X left to flush. The test now fails at that point. Before, it waited for the flush until the
watchdog expired, with A's mask read held by the register file. The design was idle in that wait and not
stuck. The group store engine no longer asserts that the CSB has room, because vector stores now wait at any
window while it is full, and no assertion fired in these runs.

Checkers
~~~~~~~~

Each proof has a harness (``formal/lcr_<unit>_top.sv``) that instantiates the unit with a checker
(``formal/lcr_<unit>_props.sv``). The checker holds the shadow state and the assertions in the form the proof
front end takes, a clocked assertion of one expression. ``dv/tb/lsu_props_<unit>.sv`` binds the same checker into
every instance of the unit in the top-level testbench and adds each property again as concurrent SVA with
implications, sequences and ``$past``, so every top-level test runs both forms. The bounds that the two share are
in ``formal/lcr_props_pkg.sv``. The checkers read unit ports only, except that the miss path checker is told
whether an entry waits in the acquire queue, and the testbench forms read the checker's own registers.

Store buffer
~~~~~~~~~~~~

The store buffer checker follows one byte of one line through ``lcr_csb``. Every write of that byte carries its
write number as data, so a drained byte names the write it came from. The harness restricts lines to four values,
because the buffer only compares lines, and fixes the byte per task (byte 5 in ``order_low``, byte 58 in
``order_high``, one in each half of the 32-byte write word), because every byte lane is the same logic and a free
byte kept the data of all 64 lanes in the model. In simulation the checker follows the first byte written after
reset and recovers the write number from the values written.

The cache side is assumed to answer only entries it accepted and has not answered, with ``DRAIN_DONE`` or
``DRAIN_NEED_M``, and the high half of a split store follows a store at once. The progress task also assumes that
the cache accepts an offer within 1 cycle, answers within 2 cycles of accepting, sends ``retry_i`` within 2 cycles
of a ``DRAIN_NEED_M``, and answers ``DRAIN_DONE`` to an entry it has parked once.

.. list-table::
   :header-rows: 1
   :widths: 16 10 8 50 16

   * - Task
     - Mode
     - Depth
     - Properties and covers
     - Time
   * - ``order_low``, ``order_high``
     - BMC
     - 14
     - ``a_drain_in_order`` (a drained version of the byte is newer than the last one drained and no newer than
       the last one written), ``a_drain_not_lost`` (an empty buffer has drained the last version written),
       ``a_offer_version_known``, ``a_offer_progress`` (an idle buffer offers within 2 cycles)
     - 17 s and 18 s
   * - ``progress``
     - BMC
     - 40
     - ``a_drain_progress``: the buffer is empty at most 30 cycles after the last write
     - 19 s
   * - ``cover``
     - cover
     - 40
     - ``c_full`` (step 4), ``c_reused_then_full`` (both entries drained and written again, full again, step 9),
       ``c_drain_bound`` (still holding data 29 cycles after the last write, step 33)
     - 38 s

The bound of 30 is tight. A cover of a buffer that still holds data 30 cycles after its last write was not
reached in 44 steps. Together ``a_drain_in_order`` and ``a_drain_not_lost`` say that every written version of
every byte reaches the cache exactly once and in program order, within the depth.

Store queue
~~~~~~~~~~~

The store queue checker counts live uncommitted and committed entries from the allocation, kill, commit and leave
ports, and keeps the ROB index, the kind and the commit state of each entry. In the proof the ROB side is
constrained: ROB indices are given out in dispatch order from a head that stays where reset left it, a flush
names an index between the head and the next index to be given out, the ROB commits at most two stores and never
more than are live and uncommitted, and dispatch waits for four free entries. The testbench checks the commit
rule as ``a_commit_live`` against its ROB.

.. list-table::
   :header-rows: 1
   :widths: 16 10 8 50 16

   * - Task
     - Mode
     - Depth
     - Properties and covers
     - Time
   * - ``bmc``
     - BMC
     - 7
     - ``a_leave_in_order`` (entries leave in ring order from index 0 after reset), ``a_leave_committed``,
       ``a_kill_uncommitted`` (a flush kills no entry committed before or in its own cycle),
       ``a_commit_sees_entry``, ``a_no_alloc_in_flush``, ``a_alloc_consecutive``, ``a_live_bounded`` (at most
       ``SQ_DEPTH`` live entries, one more while a leave is seen a cycle late), ``a_fence_after_drain`` (a fence
       that waits for older stores is done only if, in the cycle before its ``op_done``, no committed store was
       left in the SQ and ``csb_empty_i`` was high)
     - 31 s
   * - ``cover``
     - cover
     - 12
     - ``c_full`` (step 3), ``c_drain_fence_done`` (step 4), ``c_wrapped_then_full`` (full again after the leave
       pointer passed the last entry, step 9)
     - 26 s

The store queue proof does not reach its wrap. Step 7 of the BMC had not finished after more than three
minutes, and induction (ABC's PDR) timed out on every property, so the wrapped states of the queue are checked
only by the testbench forms in simulation.

Store queue forwarding
~~~~~~~~~~~~~~~~~~~~~~

The forwarding proof takes one ``lcr_sq_fwd`` at the small configuration (four entries) with every entry input
free, lines narrowed to four values and data left at zero. The harness assumes what the store queue guarantees:
``above_head_i`` marks the entries at or above ``head_i``, and the two halves of a split store lie in different
lines. Only loads that lie in one line are searched, with the line mask of their offset and size. The checker
computes its own answer: among the entries whose distance from the head around the ring is below that of the
load's ``sq_tail``, and that write a byte of the load in its line (either half), the one farthest from the head
is the youngest older store. It forwards when it holds every byte of the load and its data, which gives the
load's size mask and the store's poison, and otherwise the load replays. Both name that store in ``wait_idx``.
Without such a store the answer is empty.

.. list-table::
   :header-rows: 1
   :widths: 16 10 8 50 16

   * - Task
     - Mode
     - Depth
     - Properties and covers
     - Time
   * - ``prove``
     - k-induction
     - 2
     - ``a_fwd_youngest``: the registered answer in L3 equals the checker's answer to the search of the cycle
       before
     - 4 s
   * - ``cover``
     - cover
     - 4
     - ``c_forward_past_older`` (a forward with more than one older overlapping store), ``c_partial_replay``
       (a replay with more than one), ``c_wrapped_window`` (a forward while the older stores wrap past the last
       entry), all at step 3
     - 2 s

The forwarded data, the halves of split loads and the vector window compare are not part of the proof. In the
testbench ``dv/tb/lsu_props_fwd.sv`` binds the checker into both searches of ``lcr_sq`` and asserts the same rule
as ``p_fwd_youngest`` for every load that lies in one line, at full size, where the ring of 48 entries is not a
power of two.

Error log
~~~~~~~~~

The error log checker sees only the APB port, at full size. In the proof the requester keeps to APB: nothing is
selected while ``presetn_i`` is low, and every setup phase is followed by its access phase with the same request.
Events and ``rst_ni`` are free. It is a BMC of depth 24 with ``a_ready_in_reset``, ``a_ready_in_access``,
``a_prot_error``, ``a_count_read_ok``, ``a_error_data_zero`` and the two count checks ``a_ce_count_monotone`` and
``a_ue_count_monotone`` (a count read again with no write to it in between is no smaller). Induction with a depth
of 6 did not close on the count properties, because the last value read is not tied to the count register.

Miss path
~~~~~~~~~

The miss path proof takes ``lcr_dc_mshr`` with its fill queue (``lcr_dc_fill``) at the small configuration: three
miss entries, two MSHRs, a four-place acquire queue and a four-entry fill queue. The harness gives the loads, the
drain miss and the victim ports four lines, two in each of two sets, and ways 0 and 1. The post-grant hold
reaches these properties only through ``probe_held_o``, which the script cuts to a free input, so the proof holds
for any pattern of probe waits. The link stays up.

The L2 is a free stub constrained to the link rules. It grants only an MSHR that has an acquire outstanding,
beat 0 first and beat 1 in the cycle after beat 0 is accepted, holds an offer stable until it is taken, grants
M to ``ACQ_M`` and S or E to ``ACQ_S``, never sets ``denied``, and gives a sink (one of four) that is not waiting
for a grant-ack. ``acq_ready_i`` and ``gack_ready_i`` are free. The control pipe may accept a fill in any cycle
and later writes (``fill_done_i``) or passes (``fill_pass_i``) the oldest fill it accepted, a pass not in the
cycle of an accept. The write-back buffer reads only M victims that were evicted. The checker keeps its own
count of fills accepted and not yet written, and in simulation asserts as ``a_gnt_open`` that the testbench L2
keeps its part.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - ``a_one_mshr_per_line``
     - No acquire names a line that is outstanding under another MSHR or whose fill has not yet written its tag.
       The proof follows one free line. The checker counts the fills ahead of it, because fills write their
       tags in the order of their last beats.
   * - ``a_source_free``
     - An acquire takes an MSHR whose last grant beat has been accepted, at the latest in the same cycle.
   * - ``a_mshr_free_at_last_beat``
     - An MSHR frees in the cycle of its last beat. Whenever an entry waits in the acquire queue, an MSHR is free
       by the link's events (its last beat may be in this cycle) and no probe waits on a held line, an acquire
       is offered.
   * - ``a_gack_once``
     - Every grant-ack returns a sink whose last beat has been accepted and that has had no grant-ack since.
   * - ``a_tag_write_offered``, ``a_gack_offered``
     - A fill whose tag write is due is offered to the control pipe, and once the oldest fill is written its
       grant-ack is offered, both in the same cycle.
   * - ``a_wake_after_write``
     - A fill event follows every tag write by exactly one cycle and never comes otherwise.

The harness adds 39 invariant assertions that make these properties inductive. They tie the checker to the
unit's state (its MSHRs, the line of the tracked MSHR, the fill queue and the counts) and state the unit's own
rules: entries hold distinct lines, no entry holds the line of an unwritten fill, the two rings hold their entries
between head and tail with written fills first, sinks of queued fills are distinct, and every wake id that a load
waits on belongs to a live entry, to an unwritten fill or to the fill event of that cycle. The last one is the rule
that no fill is lost. Because the invariants read signals inside the unit, they are kept in the harness and have
no testbench form.

.. list-table::
   :header-rows: 1
   :widths: 16 10 8 50 16

   * - Task
     - Mode
     - Depth
     - Result
     - Time
   * - ``prove``
     - k-induction
     - 3
     - every property and invariant above proved for all depths
     - 41 s
   * - ``cover``
     - cover
     - 16
     - ``c_mshrs_busy`` (both MSHRs busy with an entry waiting, step 5), ``c_source_reused`` (an acquire on the
       MSHR of the last beat in its cycle, step 5), ``c_fill_full`` (four fills waiting for grant-acks, step 12),
       ``c_wrapped_fill_full`` (the fill queue full again after more than four acquires and last beats, so both
       rings wrapped, step 14)
     - 40 s

The bound on an MSHR is therefore zero cycles after its last beat. The bounds from the last beat to the grant-ack
and from a load's wait to its fill event are not proved, because they depend on the L2, the control pipe and the
write-back buffer. The proof shows that the unit itself adds no wait (the tag write and the grant-ack are offered
in the cycle they are due, and the wake follows the tag write by one cycle), and the testbench checks the whole
bounds in every top-level test.

Miss path in simulation
~~~~~~~~~~~~~~~~~~~~~~~

``dv/tb/lsu_props_mshr.sv`` binds the checker into ``lcr_dc_mshr`` of the top-level testbench, with the acquire
queue count as ``acq_waiting_i``, and adds the properties below. The first-line tracking of the checker follows
the line of the first acquire after reset there, so ``p_one_mshr_per_line`` checks every line instead.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - ``p_one_mshr_per_line``
     - No acquire names a line whose earlier acquire has not had its last grant beat or whose fill has not
       written its tag.
   * - ``p_source_free``
     - An acquire uses an MSHR source whose last grant is complete (the last beat may be in the same cycle).
   * - ``p_mshr_free_at_last_beat``
     - As ``a_mshr_free_at_last_beat``.
   * - ``p_grant_for_acquire``
     - Each beat of a grant arrives once, for an open acquire of its source.
   * - ``p_gack_once``, ``p_gack_bound``
     - Every grant gets one grant-ack, after its last beat and within 64 cycles of it.
   * - ``p_tag_write_offered``, ``p_gack_offered``
     - As ``a_tag_write_offered`` and ``a_gack_offered``.
   * - ``p_wake_after_write``, ``p_wake_only_after_write``
     - As ``a_wake_after_write``.
   * - ``p_fill_wakes``
     - Every wake id that a load is told to wait on sees its fill event within 1,000 cycles.

Line ownership
~~~~~~~~~~~~~~

Every change of a way's state to E or M is made by the control pipe, so the ownership proof takes ``lcr_dc_ctrl``
alone, with every input free (sixteen drain slots, as in the cache). ``state_i`` stands for the state of the C2
set, whatever the tag side holds.

.. list-table::
   :header-rows: 1
   :widths: 16 10 8 50 16

   * - Task
     - Mode
     - Depth
     - Properties and covers
     - Time
   * - ``prove``
     - k-induction
     - 2
     - ``a_state_write_c2_set`` (the pipe writes the state of its C2 set only), ``a_owner_from_fill`` (a state
       write that takes a way from I or S to E or M is the tag write of a fill of that set and way),
       ``a_hit_owned`` (a drain check reports a hit only on a way that is in M or is written M in the same
       cycle)
     - 4 s
   * - ``cover``
     - cover
     - 6
     - ``c_fill_raises``, ``c_hit_in_e`` (a hit on E, written M), ``c_probe_lowers`` (a probe takes M to S or
       I), all at step 4
     - 7 s

The proof does not reach the drain lane and the atomic port, which write the data after the hit, or the pins
that keep probes off a line between its hit and its write. Those are checked in simulation only, below.

Line ownership in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tb/lsu_props_ctrl.sv`` binds the control pipe checker into ``lcr_dc_ctrl`` and adds ``p_state_write_c2_set``,
``p_owner_from_fill`` and ``p_hit_owned``. ``dv/tb/lsu_props_own.sv`` is bound into ``lcr_dc`` and reads the way
state of ``lcr_dc_tag`` by name, so it checks the data writes against the state that the tag side actually holds.
It has no proof, because the rule spans the drain lane, the atomic port, the control pipe and the tag state, and
the set count stays at 64 at the small configuration.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - ``p_store_write_in_m``, ``p_store_write2_in_m``
     - Every granted write of either drain slot, which carry all store, drain and atomic data, goes to a way in
       M in that cycle.
   * - ``p_owner_from_grant``
     - A state write of the control pipe that takes a way from I or S to E or M is the tag write of a fill of
       that set and way. With the rule above, a line that a probe took to S or I is written again only after a
       new acquire has been granted.

The rule that a line sits in at most one way of its set, and that no load hits a line after a probe took it to
I, have no check of their own yet.

Coverage of the requested properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Property
     - Status
   * - No two MSHRs for one line, one grant and one grant-ack an acquire, no fill lost, grant-ack within a bound
       of the last beat
     - Proved by k-induction (miss path) at the small configuration: one MSHR a line until the tag write, an
       MSHR free in the cycle of its last beat, one grant-ack a grant, the tag write and grant-ack offered when
       due, and every waited-on wake id live until its fill event. The bounds from the last beat to the
       grant-ack and from a wait to the wake depend on the neighbours and are checked in simulation only
       (``lsu_props_mshr``).
   * - Store, drain and AMO data written only into a line in M, a line in one way of its set, no use of a line
       after a probe to S or I, releases with the latest data
     - Proved by k-induction for the control pipe (E or M only from a fill, a drain hit only on a way in M or
       written M). Data writes only into M, across the drain lane and the atomic port, in simulation only
       (``lsu_props_own``). A line in one way of its set, loads after a probe to I and releases are not
       checked.
   * - An ordering report for the oldest overlapping younger load within a bound, no report without one, probe
       marks on every loaded LQ entry of the line
     - Not checked
   * - Each CSB entry drains exactly once, bytes of one address in program order
     - Proved to depth 14 (store buffer), in simulation as ``p_drain_in_order``, ``p_drain_not_lost`` and
       ``p_answer_before_offer``
   * - A fence completes only after every older store has drained
     - Proved to depth 7 (store queue) for fences that wait for older stores, in simulation as
       ``p_fence_after_drain``
   * - The SQ forwards only from the youngest older overlapping store and replays on a partial overlap
     - Proved by k-induction for the search (``lcr_sq_fwd``) at the small configuration, for loads within one
       line, in simulation as ``p_fwd_youngest``. The data bytes and split loads are checked only by the
       reference model.
   * - A load in the LQ completes or is replayed within a bound
     - Not checked
   * - The CSB drains within a bound after its last commit
     - Proved to depth 40 with a bound of 30 cycles under the cache bounds above. The testbench form
       ``p_drain_progress`` applies only while the cache keeps those bounds, and in ``top_random`` (seed 11) it
       never did (an offer waited up to 12 cycles and answers more than 63), so in simulation this property is
       not checked in practice.

Planted faults
~~~~~~~~~~~~~~

Each fault was applied to a copy of ``rtl/`` and the named task run on it.

.. list-table::
   :header-rows: 1
   :widths: 40 20 25 15

   * - Fault
     - Task
     - Failing property
     - Step
   * - ``lcr_csb``: a new entry does not wait for older entries of its line (``same_line`` left out of
       ``wait_d``)
     - ``lcr_csb`` ``order_low``
     - ``a_drain_in_order``
     - 8
   * - ``lcr_csb``: a store coalesces into an entry that is already offered (``!started_q[e]`` left out of
       ``merge_hit``)
     - ``lcr_csb`` ``order_high``
     - ``a_drain_not_lost``
     - 6
   * - ``lcr_csb``: ``retry_i`` no longer releases parked entries
     - ``lcr_csb`` ``progress``
     - ``a_drain_progress``
     - 33
   * - ``lcr_sq``: a fence that waits for older stores completes with stores left in the CSB (``csb_empty_i``
       left out of ``fence_finish``)
     - ``lcr_sq`` ``bmc``
     - ``a_fence_after_drain``
     - 4
   * - ``lcr_dc_mshr``: no acquire is offered on the MSHR of a last beat when every MSHR is busy
       (``source_reuse`` tied low)
     - ``lcr_mshr`` ``prove``
     - ``a_mshr_free_at_last_beat``
     - 5
   * - ``lcr_dc_mshr``: a miss never joins a fill whose tag is not yet written (``fill_hit`` tied low)
     - ``lcr_mshr`` ``prove``
     - the invariant that no entry holds the line of an unwritten fill
     - 6
   * - ``lcr_dc_fill``: the fill event names the wrong wake id (``fill_event_mshr_o`` with its low bit flipped)
     - ``lcr_mshr`` ``prove``
     - the invariant that every waited-on wake id is live
     - 8
   * - ``lcr_dc_ctrl``: a drain check hits a line in S (``MESI_S`` added to ``hit``)
     - ``lcr_own`` ``prove``
     - ``a_hit_owned``
     - 4
   * - ``lcr_dc_ctrl``: the same, with the E to M write of the drain check also taken from S
       (``way_state != MESI_M`` in place of ``way_state == MESI_E``)
     - ``lcr_own`` ``prove``
     - ``a_owner_from_fill``
     - 4
   * - ``lcr_sq_fwd``: the youngest older store is picked by index alone, not from the part of the window below
       the tail first (``pick = highest(older)``)
     - ``lcr_fwd`` ``prove``
     - ``a_fwd_youngest``
     - 3
   * - ``lcr_sq_fwd``: a store that holds only part of the load forwards (``covered`` left out of
       ``pick_data_ok``)
     - ``lcr_fwd`` ``prove``
     - ``a_fwd_youngest``
     - 3

The miss path, ownership and forwarding faults were run with the ``prove`` task changed to a BMC (depth 12, 7 and
4), so that a failure comes with a trace from reset rather than from an arbitrary state.

The testbench forms were checked the same way, each fault on a copy of ``rtl/`` with the whole testbench:

- ``source_reuse`` tied low fails ``p_mshr_free_at_last_beat`` (and the checker's ``a_mshr_free_at_last_beat``)
  in ``top_refill`` (seed 45).
- ``fill_hit`` tied low fails ``p_one_mshr_per_line`` in ``top_random`` (seed 11), together with the L2 model's
  count of acquires per line and the unit's own ``a_mshr_not_in_fill``.
- A fill event that names the wrong wake id fails ``p_fill_wakes`` in ``top_random`` (seed 11) before the
  testbench watchdog sees the hang.
- ``lcr_dc_ctrl`` with a drain check that hits a line in S (``MESI_S`` added to ``hit``) fails ``p_hit_owned``
  and then ``p_store_write_in_m`` in ``top_random`` (seed 11).
- The same fault with the E to M write of the drain check also taken from S (``way_state != MESI_M`` in place of
  ``way_state == MESI_E``, two lines) fails ``p_owner_from_grant`` in ``top_random`` (seed 11).
- ``lcr_sq_fwd`` forwarding from a store that holds only part of the load (``covered`` left out of
  ``pick_data_ok``) fails ``p_fwd_youngest`` in ``top_forward`` (seed 2).

The faults of the earlier full-size runs (a ``DRAIN_NEED_M`` answer that frees the entry, a flush that kills
entries committed in its own cycle, a corrected count that holds only the last cycle) were not run again at the
small configuration.

Run time
~~~~~~~~

``make formal`` passed all thirteen tasks in 72 s, four at a time, on a machine whose load average was about 25 on
8 cores. The times in the tables above come from that run, and the error log took 16 s of it. An earlier run of
the first eleven tasks at a load average of about 37 took 205 s. In an earlier run
at a load average above 40, the two miss path tasks, then proved with yices and covered with bitwuzla to depth
20, were cut off at 600 s. They now use bitwuzla for the proof and yices for the covers, which took 134 s and 36 s
when run alone at that load. No task is slow enough for ``FORMAL_SLOW`` at present, so ``make formal-ci`` runs
them all.

The checkers added with the miss path and ownership proofs cost the top-level tests little. ``top_random``
(seed 11) took 44.8 CPU-s on the simulator with them, build included, against 44.1 CPU-s with the testbench
binds as they were before.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line faults drawn with ``scripts/mutants_draw.py``, five or six
per unit and about half in control logic, each with the test that must catch it. The atomics unit, built after
that draw, adds two rows (one control, one data) over ``lcr_amo`` and ``lcr_dc_amo``, and the vector sequencer adds
four (m35 to m38). m35 to m37 are killed by ``top_vec_random``.
m38 (an epoch step of minus one on the element sequencer's rewind) survives it and ``top_vec_flush_retry``, whose
load runs in the group engine. ``top_vec_epoch`` kills it: a rewind followed by a flush that kills the load one
cycle later returns the epoch to its value before the rewind, so an access that was behind the rewind comes alive
again in V3 and logs a second uncorrected event (flush at offset 3 in every round of seeds 143 and 146).
Two rows of the LQ (m16 and m18, in the flush age compare) left the table because the compare was rewritten
with wrap bits and their lines are gone. ``make mutants`` applies each enabled row to a copy of ``rtl/`` and runs
that test. A build failure or a wall-clock time-out is no kill. A row whose line has moved is found again by its
text, at the nearest copy. m31 (the MSHR's victim-read stall held after the read) had drifted in this way onto the
reset copy of its line, which survived as an equivalent mutant, so its line number now names the intended
statement again, and ``top_random_fast`` kills it through the cycle watchdog (the fill hangs). One survivor, m04,
is waived in ``dv/mutants/waivers.tsv`` with its reason. The others are killed.

The group store engine, built after those draws, adds three rows (m39 to m41, two control and one data) drawn from
its own file with ``scripts/mutants_draw.py --file rtl/lcr_vseq_gst.sv``. ``top_vec_random`` kills m39 (no row
read is ever requested, so the first group store hangs) and m40 (a window takes pipe 0 while a replay holds it,
which an assertion of the top catches). m41 steps the epoch down instead of up when a window faults. Every window
still in a lane then carries the faulting window's epoch, because outcomes come in issue order, so any other value
drops them alike. It survives as an equivalent mutant and is the second waiver.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL with Verilator. Every Verilator model of ``make
test`` is built with line coverage and SVA cover properties counted (``--coverage-line --coverage-user``), and
every Verilator run writes its data beside its log, so no model is built twice. ``make coverage`` runs ``make
test`` and then ``make coverage-report``, which merges the data of the passing runs with ``verilator_coverage``
and writes ``build/coverage/report.txt``. ``make ci`` runs both. Runs of tests in ``dv/known_failing.list`` may
fail under Verilator and their data is left out. Every other failed run, a passing run without data, a failed merge
and a file of ``rtl/lcr_lsu.f`` in no bench fail the target, as a check that cannot measure.

- A line counts when a block that contains it ran in any instance of its module.
- A branch is one arm of an ``if``, ``case`` or conditional operator, counted over every instance.
- Only files of ``rtl/lcr_lsu.f`` count. The testbench, the unit benches and the ASAP7 macro models do not.
- The target is 90% of lines and 90% of branches, each on its own, and every test plan cover point hit.

A missed target fails ``make coverage`` unless ``dv/known_failing.list`` has an entry named ``coverage`` that gives
the reason, in the same way as a known failing test. The report then ends with the figures and the words KNOWN
ISSUE, and the README lists the miss among its known issues.

Exclusions are kept in ``dv/coverage_exclusions.list``, one per line with its reason, and the report shows how
many points each one took out. Code under ```ifndef LCR_SYNTHESIS`` (assertions and cover properties) is
excluded, and so are the macro models in ``rtl/asap7``.

Verilator places no counter in a declaration or a continuous assignment, so a file made of those alone (such as
``lcr_ecc_enc`` and ``lcr_ecc_dec``) has no points, and the report says so. It also leaves a ``case`` arm at zero
when the arm is a ``return`` in a function, although the function runs (seen on a ten-line example). The register
decode and read functions of ``lcr_errlog`` are such code, so its figures are lower than what the tests reach. We
do not exclude these arms. Because functions are built out of line, a function that no code calls still has its
points, and they count as missed.

Cover properties are counted too. The test plan's cover points (every ``cover property`` under ``dv/tb``) must
each be hit at least once. The ``LCR_COVER`` points of the RTL are listed with the ones that were never hit, but do
not count toward the target.

The last ``make ci`` merged the Verilator runs of 171 of the 172 rows of the list (the known failure left out):
lines 5829/5872 (99.3%), branches 2256/2308 (97.7%), test plan cover points 51 of 51 and ``LCR_COVER`` points 338
of 353. The table below is an
older measurement, over 100 tests, kept for its split by bench.

================================  ===============  ================  =========================================
Bench                             Lines            Branches          RTL files
================================  ===============  ================  =========================================
``tb_lsu``                        4525/4559        1680/1718         all 43 files of ``rtl/lcr_lsu.f``
                                  (99.3%)          (97.8%)
``tb_lcr_lq``                     584/590 (99.0%)  138/144 (95.8%)   ``lcr_lq``, ``lcr_ord``, ``lcr_fault``,
                                                                     ``lcr_replay``
``tb_lcr_sq_csb``                 523/531 (98.5%)  131/139 (94.2%)   ``lcr_sq``, ``lcr_sq_fwd``, ``lcr_csb``,
                                                                     ``lcr_csb_search``
``tb_lcr_dtlb``                   196/203 (96.6%)  87/93 (93.5%)     ``lcr_dtlb``, ``lcr_dtlb_walk``
``tb_lcr_errlog``                 105/129 (81.4%)  45/70 (64.3%)     ``lcr_errlog``, ``lcr_sync``
``tb_lcr_pmp``                    54/60 (90.0%)    9/9 (100%)        ``lcr_pmp``, ``lcr_pmp_cfg``
``tb_lcr_sram_1p``, both lists    10/10 (100%)     6/6 (100%)        ``lcr_sram_1p``
``tb_lcr_ecc``                    0/2              none              ``lcr_ecc_pkg`` (the codec has no points)
All runs merged                   4528/4564        1682/1720         43 files
                                  (99.2%)          (97.8%)
================================  ===============  ================  =========================================

- Test plan cover points: 51 of 51 hit in the last ``make ci``. ``top_sfence_walks`` and ``top_apb_reset_traffic``
  reach the two that no test hit before, and each fails unless its point's condition held.
- ``LCR_COVER`` points of the RTL: 258 of 278 hit. Among those never hit are the scrub queue full and dropped in
  ``lcr_dc_cbuf``, the forced drain and its blocked read in ``lcr_dc_drain``, and the saturated corrected count in
  ``lcr_errlog``.
- The largest gaps in lines and branches are in ``lcr_errlog`` (98/122 lines and 43/68 branches, mostly the
  ``return`` arms above), ``lcr_dc_cbuf`` (135/141 and 43/49) and ``lcr_dc_link`` (60/61 and 31/33). The two line
  points of ``lcr_ecc_pkg`` are never hit. Every other file reaches 97% of its lines and of its branches.

Netlist checks
--------------

``make gates`` runs the netlist of the whole block that ``make synth`` writes (``build/synth/lcr_lsu.v``, or the
file named by ``GATE_NETLIST``) in the simulator, outside CI. The netlist is read with the ASAP7 standard cell
models of the platform, where they lie, and our own macro models of ``rtl/asap7``. The cells run without their
specify blocks, so with zero delay, and the simulator starts every flop and every macro row at x. The rows of
``dv/gate/tests.list`` run one after the other, and each must end without an error and print ``TEST PASSED``. A
missing netlist fails the target.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Run
     - Bench
     - Checks
   * - ``gate_random``
     - ``tb_lsu``, ``+test=random``, seed 11
     - The traffic of ``top_random`` (3,000 loads, stores and fences with misses, probes, wrong paths and
       flushes) against the reference model, the port checks of the testbench and the final memory, as on the RTL.
   * - ``gate_reset_x``
     - ``tb_lsu_reset_x``
     - Resets from the unknown start, with ``rst_ni`` released first.
   * - ``gate_reset_x_apb``
     - ``tb_lsu_reset_x``, ``+apb_first``
     - The same with ``presetn_i`` released first.

The random run builds the testbench with ``LCR_GATES``, which leaves out its reads of design internals: the RAM
access taps, the replay, split and atomics observers of the directed tests, the order tap and the perf probe. A
test that asks for the RAM access or the perf probe fails on the netlist. The RTL assertions are not in the
netlist, but those of the macro models run. The random draws of the testbench depend on the processes of the
whole design, so seed 11 sends other traffic to the netlist than to the RTL (1,604 loads and 1,287 stores
committed against 1,660 and 1,257).

Resets from x
~~~~~~~~~~~~~

``tb_lsu_reset_x`` (``dv/gate``) holds every valid input low and every payload input at x while its valid is low.
``rob_head_i``, the commit counts and ``csr_i`` are held at zero. Its L2 side acknowledges the link reset five
cycles after the request. Both resets fall one time step after the start, before the first clock edge. After 8
cycles one reset is released and 8 cycles later the other, then the block idles for 300 cycles. Then
``presetn_i`` alone is asserted for 8 cycles, then ``rst_ni`` alone, each followed by 300 idle cycles. After every
release of ``presetn_i`` the bench reads ``ID`` and ``CTRL`` and makes an unprivileged read, which must end with
``pslverr_o``.

The checked control outputs are every ``*_valid_o`` and every ``*_ready_o`` of the LSU ports (``disp_ready_o``
included), ``head_fault_valid_o``, ``nonspec_req_o``, ``ordrep_valid_o``, ``sfence_done_o``, ``link_reset_req_o``,
``pready_o``, ``pslverr_o`` and ``err_irq_o``. The rules are:

- Every checked output is known at every falling clock edge from the first one after both resets fall, in reset
  and after each release. The bound after a release is therefore zero cycles.
- While ``rst_ni`` is low every valid and ready output of the LSU ports is low, and while ``presetn_i`` is low
  ``pready_o`` and ``err_irq_o`` are low.
- ``link_reset_req_o`` rises within 16 cycles of the ``rst_ni`` release and falls after the acknowledge.
- Before the resets fall at least one checked output must be unknown, so a simulator that started the flops at
  zero fails the run.

A copy of the netlist whose ``pready_o`` flop had its clock, reset and set tied off failed ``gate_reset_x`` with
an unknown output in the first cycle. With only its reset and set tied off it failed with ``pready_o`` high in
``presetn_i`` reset.

Results
~~~~~~~

On the netlist of ``make synth`` of the present RTL (701,860 cells), with the layouts of single units loading the eight cores:

====================  ===================================================  =========
Run                   Result                                               Wall time
====================  ===================================================  =========
``gate_random``       passes, 212,538 checks, 1,848 grants and 280 probes  59 s
``gate_reset_x``      passes, 1,046 checks over 972 cycles                 1 s
``gate_reset_x_apb``  passes, 1,048 checks over 972 cycles                 1 s
====================  ===================================================  =========

Equivalence
~~~~~~~~~~~

``make pnr`` proves each routed netlist equal to the RTL of its top. Every x of the RTL reference must be matched
for each value that it can take, never taken as don't-care, so an x that the RTL leaves to synthesis fails the
proof. After each proof a copy of the netlist with one AND2 cell turned into an OR2 must be refused, with up to
three cells tried in turn, so the check is seen to find a one-cell fault in every run. On the routed
``lcr_errlog`` (``make pnr PNR_TOP=lcr_errlog``) the proof passed and the first changed copy was refused.
On the routed whole block at the reduced sizes of the present RTL (``make pnr``, 472,004 cells) the proof passed
with no x of the RTL taken as don't-care, in about 3.5 minutes on two threads. Each of the three changed copies
then ended after about 40 minutes with no answer (no relation found between the registers), so the check fails
and ``make pnr`` with it. On an earlier RTL at the same sizes the first changed copy was refused after 26 minutes.
The routed ``lcr_pmp``, ``lcr_dtlb``, ``lcr_sq`` and ``lcr_lq`` (``make pnr-units``) were proved equal, and each
first changed copy was refused.

Continuous integration
----------------------

``make ci`` runs lint, elab, the proofs and ``make coverage`` (and so ``make test``) side by side, and the mutants
after them. It prints the time of both parts.

- Inside ``make test`` the Verilator models build under one make that shares its jobs among all models, the
  top-level model first.
- Verilator's runtime library is compiled once, from an empty module built with the same options, and every
  model takes a copy of each runtime object whose compile command is the same as its own.
- A model of under 4 MB of C++ (most unit benches) compiles as one file without precompiled headers. With the
  shared runtime, the eight unit benches need about 300 CPU-seconds instead of 560.
- The simulator runs start at the same time at a lower priority (``nice``), so they take the cores that the
  single-threaded Verilator front end leaves idle and give them up to the C++ compiles.
- Each Verilator run starts as soon as its own model is built.
- Each simulator run, of the tests and of the mutants, is held to one core (``taskset``), the core of its job slot.
  The simulator's helper threads spin while they wait, so a free run among many took two to four times the CPU
  time of a held one, with the same log (``top_amo_random``: 116 against 36 CPU-seconds, and the seed 70 run of
  ``top_vec_random``: 127 against 33, with this machine loaded by other jobs).
- The mutants take their unmutated results from the simulator runs of ``make test`` instead of running them again.

No test, seed, plusarg or check was dropped for this. On a clean clone with eight idle cores, ``.ci/run`` took
586 seconds for ``make ci`` with 127 tests and 37 mutants: 473 for the side-by-side part and 113 for the
mutants.

Known failures
--------------

Tests that fail for a known reason are listed with it in ``dv/known_failing.list``. They run in every ``make
test`` and do not fail it. An entry may name one simulator (``sim`` or ``verilator``) after the test, and then covers
only that run, so a failure on the other simulator still fails the suite. The README's known issues say why.

Not yet covered
---------------

- The Spike programs do not compare vector operations under a tail- or mask-agnostic ``vtype``, and none of them
  has a fault-only-first load that traps at element 0 (``top_vec_ff`` has).
- Atomics are not in ``top_random`` or the reset tests. Wrong-path copies of atomics are issued as loads or
  stores.
- The drain check at a fence or at an atomic's ``op_done`` is necessary but not sufficient: a store to a line
  already in M may still wait in the CSB. The litmus rounds and final memory cover that case only in part. In the
  SC form of the R2-1 rounds the flag is polled only after the SC committed, because a probe of the flag line would
  clear the reservation.
- The litmus streams cover FENCE rw,rw, FENCE w,w, FENCE r,r and FENCE.TSO. AMO.rl and the release sequences of
  R2-1 are in ``top_amo_order``.
- Vector operations never meet injected data errors. They meet lines that other harts write only in
  ``top_vec_lr`` and ``top_vec_load_pass``.
- Bytes written by both this hart and other harts are not generated, because their order in L1 cannot be seen at
  the ports.
- A probe that meets an outstanding ``ACQ_M`` from S is not generated. Cases P3 and P5 and the LR half of M4 have
  no directed sequence. The LR hold is measured in ``top_amo_lrsc``.
- A load whose replay comes after the post-grant hold has ended acquires its line again. The interface allows
  this after the bound, so ``top_coh_cases`` and ``top_probe_on_grant`` only count such lines.
- ``top_ecc`` does not time a store or fill to a word between a correctable load's two passes or against its
  scrub, and meets at most two error events in one cycle (both load pipes), not the five that the log takes. So
  the correction buffer's one-cycle-late compare of drain writes, and the serving pass's use of the CSB for a drain
  write in its own L2 cycle, are not exercised by a directed case.
  ``top_drain_ecc`` sweeps stores against a queued scrub, but the ports do not show whether the scrub was still
  queued when the store was written. ``top_ecc`` sends no probe of a line lost in all three tag copies, because it
  takes the line out of the L2 model's directory. ``top_lost_probe`` and ``top_lost_mark`` send it, for a dirty
  and for a clean line.
