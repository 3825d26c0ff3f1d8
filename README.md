# Lancers-LSU

Lancers-LSU is the load-store unit of an out-of-order RV64GCV application core. It runs loads on two pipes and
store addresses on a third, holds every fault until the operation reaches the head of the ROB, carries a poison bit
with every speculative load result, and keeps a 32 KiB write-back L1 data cache coherent with a shared L2. It is
written in SystemVerilog for one 400 MHz clock on ASAP7.

```
              dispatch   issue (2 load, store address, store data, vector)  CSR, SFENCE.VMA
                 |             |                                               |
      +----------v-------------v-----------------------------------------------v---------+
      |  +--------+   +---------------------+   +----------+   +----------------------+  |
      |  |  LQ 72 |<->| load pipe 0  L0..L4 |<->|  DTLB    |<->| walker port          |--+--> walker
      |  | replay |   | load pipe 1  L0..L4 |   |  48 ent. |   +----------------------+  |
      |  | order  |   | store pipe   S0..S3 |   | PMP, PMA |   +----------------------+  |
      |  | faults |   +----^-----^-----^----+   +----------+   | vector sequencer     |<-+--> VRF
      |  +--------+        |     |     |                       +----------------------+  |
      |  +--------+  fwd   |     +-----+-- element accesses from the sequencer           |
      |  |  SQ 48 |--------+           |  tags, data   +-----------------------------+ |
      |  +---+----+                    +-------------->| L1 D-cache 32 KiB, 8 ways   | |
      |      | commit                                  | 4 banks x 4 sub-banks,      | |
      |  +---v----+   drain                            | SECDED, correction buffers, | |
      |  | CSB 16 |--------------------------------->  | control pipe, MSHRs, WBB    |-+--> L2 link
      |  +--------+   +------------------------+       +-------------^---------------+ |
      |               | atomics at the ROB head|---------------------+                 |
      |               +------------------------+                                       |
      |  error log (APB4) <------------------- array error events                     |--> APB, irq
      +--------------------------------------------------------------------------------+
                 |             |                    |
            writeback     completion            head fault, ordering replay
```

## Features

Built and tested at the top level:

- Two identical load pipes with a load-to-use of four cycles, an early wakeup, a cancel with the writeback in L3,
  a late stage L4 that reports the result, fault, poison and error event from the registered SECDED status and
  cancels a writeback that used a word in error, and within-line misaligned accesses in one pass.
- Line- and page-crossing loads and stores split into two halves that translate, check, forward and fault on their
  own. Split loads run at the ROB head, and a split store enters the store buffer as two line writes in order.
- Store-load ordering violations, found when a store address arrives after a younger overlapping load took its
  data, and load-load violations from probe and eviction marks, reported on `ordrep_*` for the oldest load.
  Vector load accesses take part as older loads and vector store accesses as stores, so younger loads run past
  vector operations.
- Store-address pipe and store-data port written separately in either order.
- 72-entry load queue with replay wake conditions and per-pipe oldest-first replay.
- 48-entry store queue with byte-accurate forwarding from the youngest older store, and a committed bit that keeps
  committed stores safe from flushes.
- 16-line committed store buffer with coalescing, barrier-ordered drain and every FENCE kind. Its drain lane
  writes up to two words a cycle, picked a cycle ahead from an eight-word window against a forecast of the RAMs
  that the loads will use.
- 48-entry DTLB for 4 KiB, 2 MiB and 1 GiB pages with Sv39 and Sv48, four walks, SFENCE.VMA, and PMP and PMA checks.
- 32 KiB 8-way L1 with three tag copies, sixteen data sub-banks on ASAP7 SRAM macros and SECDED on data and tags.
- Non-blocking miss path with 16 MSHRs and 20 miss entries, so that a miss that finds every MSHR busy waits with
  its acquire queued and takes the next MSHR in the cycle of its last grant beat, a write-back buffer, probes, MESI
  over the L2 link and the link reset.
- Uncached accesses to I/O regions at the ROB head, with the non-speculative handshake. A denied put traps as the
  store's access fault, and the poison of a store travels on the link.
- LR/SC and AMOs (.W and .D, with aq and rl) performed in the L1 at the ROB head behind the non-speculative
  handshake, with the line held in M from read to write, one reservation and a 64-cycle hold after LR.
- Faults deferred to the ROB head, poison on every unusable result.
- Correction of single-bit data errors for loads within 6 extra cycles through a correction buffer of three entries a pipe and
  the `RP_ECC` replay, correction of vector accesses in the pass that reads the word, data scrubs, correction on
  store merges and on probe and eviction reads, tag row repair from the three tag copies.
- Error log with corrected and uncorrected counts over APB4, fed by loads, store merges, probe and eviction reads
  and tag repairs.
- RVV 1.0 vector loads and stores for VLEN 256 (unit-stride, strided, indexed ordered and unordered, segments,
  whole-register, mask and fault-only-first) through a sequencer that feeds element accesses into free load pipe
  slots, fills every byte it does not load from `vd_old`, traps at the first faulting active element with its
  `vstart`, trims `vl` for fault-only-first, and runs stores at the ROB head through the CSB.
- Group loads (unit-stride loads of one field, whole-register and mask loads with an element-aligned base, masked
  or not, with any `vstart` and tail) stream 32-byte windows from the four banks, split over both pipes at a line
  crossing, with two operation contexts and a 32-byte carry register that realigns offset bases. Window halves
  without an active byte are not issued, and the engine reads `vmask` and the `vd_old` rows it needs ahead of its
  windows.
- Group stores (vector stores of the same forms) write aligned 32-byte windows into the CSB over a 32-byte write
  port, up to one window a cycle, from a ring of eight windows assembled from the store data rows read ahead. A
  window that faults hands the store to the element sequencer from its first element. Vector stores start behind
  older CSB entries and wait at any window for as long as the CSB is full.

The known issues below list every missing feature.

See `doc/` for the specification (`interface.rst`), the microarchitecture (`architecture.rst` and `units/`), the
coherence protocol (`coherence.rst`), the test plan (`verification.rst`) and the design review
(`design_review.rst`). The register header is `sw/lcr_errlog_regs.h`. Everything that names the team's synthesis,
layout, simulation and equivalence tools is in `tools/`, whose README gives their versions.

## Build and test

```
make ci        # lint, elab, formal, test and coverage side by side, then mutants: the CI test command
make lint      # Verilator -Wall and slang on both shipped builds, at full size and at LCR_SMALL
make test      # unit and top-level tests on the simulator and under Verilator
make elab      # synthesis front end: no latch, loop, undriven or multiply driven net
make mutants   # planted one-line faults of the units whose tests pass
make formal    # SymbiYosys proofs under formal/ (make ci runs make formal-ci, which leaves out FORMAL_SLOW)
make coverage  # make test, then line and branch coverage of the RTL and the test plan's cover points from its
               # Verilator runs (make coverage-report alone reads the runs of the last make test)
make model     # Murphi protocol models (outside CI)
make synth     # full-size synthesis at the ASAP7 slow corner (outside CI)
make pnr       # after make synth: layout of the whole block at the reduced sizes of LCR_SMALL, its checks, the
               # equivalence of its routed netlist, then make gates (outside CI)
make pnr PNR_TOP=lcr_errlog   # the same for one unit at full size
make pnr-units # the error log, PMP checker, DTLB, SQ and LQ at full size, one after the other (outside CI)
make gates     # the netlist of make synth runs a top-level test and the resets from x (outside CI)
```

`make test` first builds the Spike streams (`make spike-streams`), which needs the RISC-V cross compiler
(`riscv64-unknown-elf-gcc`), the device tree compiler (`dtc`) and Spike. Debian does not package Spike, so we take
the PyPI package `spike==0.0.5.dev20`, whose executable writes commit logs with `--log-commits`. A missing tool
fails the step. `.ci/run` installs what the checks need and runs `make ci`. How `make ci` orders its steps and
builds its Verilator models is described in `doc/verification.rst` (Continuous integration).

## Measured results

Each figure names the make target that measured it. Targets are the customer's figures.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Loads a cycle, 20,000 cycles of random hit traffic | 1.92 (1.93 under Verilator) | at least 1.8 | `make test` (`top_throughput`, both simulators) |
| Stores a cycle, same run, sizes 1, 2, 4 and 8 bytes | 0.96 (0.96 under Verilator) | at least 0.9 | `make test` (`top_throughput`, both simulators) |
| Lost load slots of 40,000, same run | 1,550: 1,223 sub-bank conflict, 177 LQ full, 130 SQ full, 20 drain priority | | `make test` (`top_throughput`, simulator) |
| Cycles with a sub-bank conflict, same run | 6.2% | 1/16 budgeted | `make test` (`top_throughput`, simulator) |
| CSB occupancy, same run | 14.6 of 16 entries, full 3.3% of cycles | | `make test` (`top_throughput`, simulator) |
| Refill, streaming misses, L2 at 40 cycles | 24.88 B a cycle (25.20 under Verilator), 16.9 with dirty victims (16.7 under Verilator) | at least 25 without dirty victims (missed on the simulator) | `make test` (`top_refill`, both simulators) |
| Extra cycles of a load with a correctable error, issue to final writeback | 5 on every word position and on either pipe, with the other pipe idle, busy or with an error of its own, and for every load whose pass reads a word in error in back-to-back bursts on one pipe, flipped or stuck, at six seeds | at most 6 | `make test` (`top_ecc`, `top_ecc_same_pipe`, both simulators) |
| Unit-stride vector load bytes a cycle, hits, EEW 8 to 64, LMUL 1 to 8, vl = VLMAX | 25.7 (25.8 under Verilator) | at least 24 | `make test` (`top_vec_throughput`, both simulators) |
| Strided vector load elements a cycle while the op issues, hits, EEW 8, vl = 256 | 2.00 (1.79 from `vop_issue` to `op_done`) | at least 1.8 | `make test` (`top_vec_elem_rate`, simulator) |
| Indexed vector load elements a cycle while the op issues, hits, index EEW 16, vl = 128 | 2.00 (1.60 from `vop_issue` to `op_done`) | at least 1.8 | `make test` (`top_vec_elem_rate`, simulator) |
| The same unit-stride mix masked, with a tail, or with `vstart` above 0, bytes of destination groups a cycle | 24.2, 23.9 under Verilator (bytes from `vstart` to `vl` 18.1, active bytes 13.5) | at least 24 (missed under Verilator) | `make test` (`top_vec_partial_throughput`, both simulators) |
| Unit-stride vector store bytes a cycle, hits in M, EEW 8 to 64, LMUL 1 to 8, vl = VLMAX, from the first store's non-speculative grant to the last store's `op_done` | 5.00 (6.34 for the same stores each alone on an empty store buffer, from its grant to its `op_done`, 25.9 from its first window to its last at one window a cycle, and 6.0 cycles from one store's `op_done` to the next grant) | none set | `make test` (`top_vec_store_throughput`, simulator) |
| Worst setup slack at the ASAP7 slow corner, 2.5 ns, ideal clock, before the layout's repair | 123.6 ps, no endpoint below it (701,860 cells, 117,750 um2, synthesis aimed at 80% of the period) | 0 or more | `make synth` |
| Netlist of `make synth`: random load and store test with misses and probes, and resets from x of `rst_ni` and `presetn_i` | passes: 212,538 checks, every control output known from the first falling edge after the resets fall | | `make gates` |
| Line and branch coverage of the RTL, Verilator runs of every test | lines 99.3%, branches 97.7% | 90% each | `make coverage` |
| Test plan cover points hit, same runs | 51 of 51 | every one | `make coverage` |
| `make ci` on a clean clone through `.ci/run`, 8 cores shared with an equivalence run | 377 s: lint, elab, proofs, tests and coverage side by side 335 s, then mutants 42 s, for 171 tests on both simulators and 37 mutants (35 killed, 2 waived) | about ten minutes | `make ci` |
| Top-level Verilator model build, coverage counters on, under the load of other jobs | front end 28 s, C++ 520 CPU-s in 202 files, longest file 10 s | | `make test` (its build commands, run alone) |
| Verilator run time of the 92 top-level tests, coverage counters on against off, same load | 549 against 396 CPU-s (+38%) | | `make test` (its run commands, run alone) |
| Formal proofs at `LCR_SMALL` | 13 of 13 tasks pass, the longest in 34 s: miss path by k-induction (depth 3) and covers (16), control pipe ownership by k-induction (2) and covers (6), SQ forwarding search by k-induction (2) and covers (4), store buffer order (bounded, depth 14, twice), drain bound of 30 cycles (40) and covers (40), store queue (7) and covers (12), error log port at full size (24) | | `make formal` |
| Protocol models | 4 runs pass, largest 1,038,616 states in 54 s | | `make model` |

### Layout

`make pnr` lays out the whole block from one config (`syn/config.mk`) and one SDC (`syn/lcr_lsu.sdc`), with its
SRAM macros placed, at 2.5 ns with separate minimum and maximum delays on every port (inputs and outputs 30% of
the period at most, 2% and 0 at least). The router must leave every net routed with no DRC violation and no
negative setup, hold, recovery or removal slack at the slow (WC) and fast (BC) corner, and the routed netlist must
be proved equal to the RTL with no x of the RTL taken as don't-care.

The resets `rst_ni` and `presetn_i` have the same port delays as the other inputs. Synthesis and placement leave
their release untimed, because their trees stay unbuffered until placement. From clock tree synthesis on
(`syn/reset_timing.tcl`) the release is timed, so clock tree synthesis, timing repair and routing see recovery and
removal at both corners, and the corner check reports them. Only the path from `rst_ni` into the first flop of the
error log's reset synchronizer stays false, because that flop samples the reset as data. Hold is repaired with a
margin of 8 ps.

The clock reaches the registers of the routed block 468 to 551 ps after the port at the slow corner and 262 to 346
ps at the fast corner, while an input may change 50 ps after the edge. Hold repair therefore puts up to 0.3 ns of
buffers at the fast corner on a short input path, and they take about three times as long at the slow corner. The inputs therefore drive registers or logic, and rarely both. The VRF
answers of the element sequencer and the group store engine and the error log's APB decode are registered for
this reason. The skew of the clock tree is bounded to 60 ps (see `tools/README.rst`), because a tree that spent
skew on timing gave some input registers late clocks, and the hold buffers in front of them missed setup.

`make pnr` lays out the block at the reduced sizes of `LCR_SMALL`, which the requirements allow past 40,000
cells. They keep every unit, the cache and its macros whole, and shrink the LQ, SQ, CSB, MSHRs and DTLB, so that
the paths between units are timed in place. `make pnr-units` lays out the error log, the PMP checker, the DTLB,
the SQ and the LQ alone at full size with the block's port delays, the last three because the reduced block
shrinks them, and the full-size paths of the whole block are timed by `make synth`. At 40% core utilization the
rows between the macros were too short to carry the power grid, so the reduced block takes 30%. Slacks are in
picoseconds, and cells leave out fill and tap cells. Every run below is of the present RTL and settings, with the
router on 8 cores for the block and 3 for the units.

| Run | Cells | Cell area (um2) | Die area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | Recovery WC, BC | Removal WC, BC | Router DRC | Equivalence | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| Whole block, `LCR_SMALL` | 472,004 | 80,867 | 234,488 | 41.4 | 38.4 | 555.2 | 7.1 | 240.9, 1036.8 | 279.0, 100.3 | 0 | proved, no x as don't-care, but no copy with one cell changed refused (three without an answer) | `make pnr` |
| `lcr_errlog` | 5,211 | 727 | 1,815 | 861.4 | 22.6 | 1430.4 | 8.1 | 1479.0, 1600.5 | 40.9, 27.8 | 0 | proved, changed copy refused | `make pnr-units` |
| `lcr_pmp` | 6,108 | 628 | 9,602 | 136.1 | 180.5 | 550.1 | 102.4 | no reset | no reset | 0 | proved, changed copy refused | `make pnr-units` |
| `lcr_dtlb` | 43,610 | 5,735 | 13,985 | 84.2 | 53.3 | 518.1 | 15.4 | 1268.9, 1503.4 | 159.3, 70.6 | 0 | proved, changed copy refused | `make pnr-units` |
| `lcr_sq` | 106,728 | 13,986 | 32,333 | 137.5 | 49.9 | 570.9 | 12.1 | 1198.7, 1470.3 | 144.3, 66.3 | 0 | proved, changed copy refused | `make pnr-units` |
| `lcr_lq` | 176,679 | 22,034 | 48,119 | 140.4 | 44.9 | 559.7 | 9.1 | 617.8, 1193.3 | 227.7, 107.2 | 0 | proved, changed copy refused | `make pnr-units` |

The full-size block (`make pnr PNR_SMALL=`) was laid out once on the present RTL and settings, with the router on
8 cores, and misses: 903,601 cells, 136,930 um2 of cells on a die of 300,517 um2, every net routed with no DRC
violation, hold, recovery and removal met at both corners (worst hold 1.7 ps at BC) and setup met at BC, but setup
at WC misses by 118.0 ps. Its failing paths run from the VRF answer inputs through the group engine's mask answer
into its active-byte registers (-118.0), from the load issue port through the address add into L1 (-39.6), from
the APB address into the error log's read data (-22.3), and from the ordering report and the write-back buffer to
their outputs (-20.0 and -14.4). Its equivalence check was stopped unfinished, and its netlist was not simulated.

## Known issues

- `make pnr` fails on the present RTL, although the reduced block meets every layout check, its routed netlist is
  proved equal to the RTL and `make gates` passes. After the proof, the check that the equivalence checker refuses
  a copy of the netlist with one AND2 cell turned into an OR2 got no answer on each of the three copies it tries
  (about 40 minutes each, no relation found between the registers), and only a refusal passes. On an earlier RTL
  the first copy was refused. A fourth copy run by hand, with the middle one of the netlist's 13,714 AND2 cells
  changed, also ended without an answer, so a changed cell that the checker can decide has not been found.
- With dirty victims the refill stream reaches 16.9 B a cycle (18.2 before the waiting miss entries). It has no
  target, and the cause of the loss has not been looked into.
- Under Verilator, masked, tail and `vstart` group loads write 23.9 B of destination a cycle against the target of
  24 (`top_vec_partial_throughput`, 24.2 on the simulator), listed in `dv/known_failing.list`.
- A fill or a store's drain write to a word that a load read with a correctable error, between the load's two
  passes, drops the corrected word. The second pass then reads the array again and pays another replay when the
  bit is stuck, or a refill when a probe takes the line meanwhile. A monitor outside the suite measured 10 and
  17 extra cycles on a few loads of the random test with errors at seeds 1 to 40, against the limit of 6 (R14-3 in
  `doc/design_review.rst`). No test bounds the extra cycles of loads in random traffic.
- A set that lost a dirty line to tag errors in all three copies stays marked until the next LSU reset, and every
  line filled into it meanwhile is stored as uncorrectable, also lines that were never dirty here. Every probe of
  a line absent from it is answered with corrupt data and logs an uncorrected event, also for lines the L2 lists
  as shared, whose data the L2 then ignores. The cache cannot name the lost line, so it cannot narrow this down.
- No test holds two stuck bits in the control copy of a dirty way, the case of R11-3 in `doc/design_review.rst`,
  and nothing checks that beat 1 of a grant follows beat 0 in the next cycle (R11-5), because `top_r10_3` leaves
  gaps between the beats on purpose.
- The refill stream misses its target on the simulator: 24.88 B a cycle against 25 (`make test`, `top_refill`,
  listed in `dv/known_failing.list`), while the same test under Verilator measures 25.20. Loads now commit no earlier than the second cycle after their final writeback, as
  the late cancel of L4 requires, and the stream measured 25.19 with the late stage and a testbench that
  committed a cycle earlier, so the loss comes from the later commit.
- The reference model of the testbench takes an eviction of a reserved line when its release reaches the L2
  model, while the RTL clears the reservation at the eviction mark a few cycles earlier, which the specification
  allows. An eviction in those cycles before an SC's grant would fail `top_amo_random`'s check of the SC's result
  although the RTL is right. No seed in the suite does so since a new hold takes a free tracker entry.
- A split load waits until it is the ROB head, so line-crossing loads run one at a time, and a crossing load that a
  younger instruction depends on stalls it until then.
- The load-load check works on whole lines, so two loads of different bytes of one line can be replayed without
  need after a probe.
- The design reviews R3 (ordering, split, atomics, correction), R5 (vector group engine) and R8 (its masks, tails
  and `vstart`) in `doc/design_review.rst` were made after the RTL of the changes they covered. R4 (two-slot
  drain) and R6 (miss entries that wait for an MSHR) were made before it, and R7 (vector operations in the
  ordering checks) while it was written.
- Only group loads stream 32-byte windows with two operation contexts. Segment loads, loads whose base is not a
  multiple of the element size, strided and indexed loads run through the element sequencer at up to two element
  accesses a cycle, one per load pipe, with one operation context, so each such op pays its mask and first row
  reads at its start and its last outcomes and row write at its end. Group stores write up to one 32-byte window
  a cycle, and every other vector store (strided, indexed, segment, or with a base that is not a multiple of the
  element size) one element access a cycle. Vector stores run one at a time from their grant at the ROB head, so
  a stream of them reaches 5.00 B a cycle, under a third of the drain's bound of 16 (`make test`,
  `top_vec_store_throughput`). A group load that meets a fault or an uncorrectable error runs again element by
  element from its first unwritten register, and a group store from the first element of its failing window.
- A vector store granted behind a full CSB holds interrupts until its last access is accepted, for at most nine
  line drains (group store) or 256 (element store), as the vector note states (R13-7 in
  `doc/design_review.rst`). No test injects an interrupt while a vector store waits.
- The group stores were reviewed from the documents before their RTL was merged (R9 in `doc/design_review.rst`).
  `top_vec_store_group` and `top_vec_store_backpressure` aim at them, `vseq_gst_unit` runs the engine alone
  (written by its designer), and the other vector tests run every unit-stride, whole-register and mask store with
  an element-aligned base through the group store engine, fallbacks included.
- Masked, tail and `vstart` loads are measured in bytes of destination groups a cycle, not in loaded bytes. Every
  register of a destination group must be written whole through the one VRF write port, so such a load takes at
  least one cycle a register, and its loaded bytes a cycle can reach 24 only when at least three quarters of its
  group is active. The 24 of the requirements is applied to the bytes written, which the write port bounds at 32.
  In `top_vec_partial_throughput` the VRF answers every read in the next cycle.
- The group engine's handling of masks, tails and `vstart` (old-row queue, shared mask register, ghost windows,
  retry on a late old row) was reviewed from the documents after its RTL (R8 in `doc/design_review.rst`). R8-1, a
  mask answer of a load killed by a flush that served a new load, is fixed in the RTL, and R8-2 and R8-3 were gaps
  in the documents.
- The review of the vector group engine (R5 rows of `doc/design_review.rst`) was made after its RTL. The wording
  faults R5-1, R5-2 and R5-6 are fixed in the documents, R5-4 (correctable and tag errors in vector accesses) and
  R5-3 (an uncorrectable word read by a window and then probed away logged nothing) in the RTL, and R5-5 (tail
  loads at 1 B a cycle) by the group engine's masks, tails and `vstart`.
- A tag error in a vector access retries after the repair (`top_vec_group_tag`). Only the first word of a window
  half is scrubbed, so a correctable error in words 1 to 3 of a window half is corrected and logged again at every
  group load that reads it.
- Loads younger than a vector operation run ahead of it. One that reads bytes before an older vector store writes
  them is refetched by an ordering flush, because no predictor holds such loads back, so code that writes with
  vector stores and reads the bytes back at once with scalar loads pays one flush a load (`top_vec_store_order`).
- The review of vector operations in the ordering checks (R7 in `doc/design_review.rst`) was made from the
  documents while the RTL was written, and found no fault.
- A clean byte beside a poisoned store byte in the same 8-byte word reads clean from the store buffer, but faults
  with hardware error once the word has drained, because the cache keeps poison per word.
- The load part of the post-grant hold counts the loads told to wait for the line and ends after as many passes
  have read it, or once no waiting load names the line (`top_probe_flushed_hold`). The interface bounds a probe's
  answer at 637 cycles from its handshake, and the L2 model checks the bound on every probe. The review of the
  held-line priority (R10 in `doc/design_review.rst`) found cases that the count misses, and two are not fixed:
  - The count takes the two beats of a grant as consecutive, which the interface does not ask of the L2. An L2
    that idles between them can take 34 passes instead of 21 (R10-3, `top_r10_3`).
  - A third waiting load on one bank, a misaligned waiting load over two banks and a second correctable word on
    the same pipe each cost a pass that is not counted (R10-4, `top_r10_4`). The correction buffer now keeps
    three entries a pipe, and whether the last case still costs a pass has not been measured since.

  In these cases, and for a waiting load whose hold was replaced in the full tracker, the hold ends first and the
  line is fetched again, so progress and data hold. A load is told to wait twice for one fill only when its miss
  entry is allocated twice more before the first fill event, which needs two whole misses within the fill queue's
  wait.
- The review of the held-line priority (R10) was made from the documents after its RTL. `make synth` of the
  final RTL shows no failing path through the held-line compare or the way state check in front of the drain's
  RAM address select (R10-9).
- Synthesis of each queue alone (`make pnr-synth`), with the block's port delays on its ports, estimates 371 ps of
  slack at 2.5 ns for `lcr_sq`, whose worst path runs from the flush input to `io_st_ack_o`, 451 ps for `lcr_lq`,
  whose worst path runs from `rd_replay_idx_i` to `rd_pa_o`, and 501 ps for `lcr_csb`, from its offer index to
  `drain_o`. These are the estimates of the layout that synthesis reports beside its ideal-clock slack (254.8, 260.2
  and 165.2 ps). The SQ's forwarding search ends in its answer register, and the LQ's ordering report starts from
  its registered hit vectors.
- Paths between units that cross a unit in one cycle remain outside the queues, as the table of
  `doc/architecture.rst` (Registered interfaces) marks them: the cache's L2 answer to the pipes and lanes and its
  acquire, the load pipe's address write, L3 result and fault write, the store pipe's writes in S2, the vector
  sequencer's done port, pipe take and dispatch ready, and the fault tracker's cause for the atomics unit. The
  registered forms of the DTLB, the uncached unit and the atomics unit are specified there and not built, because
  the DTLB's form needs five lookup copies and an entry bus of about 5,100 bits, which we have not taken on.
- Paths that still cross a queue in one cycle, each because the registered form described in the unit notes is
  not built yet:
  - `lcr_lq` reads an entry's static fields by the pipe's L0 index (`rd_idx_i`) and its VA, PA and split_high by
    the replay index (`rd_replay_idx_i`), because the entry field outputs and the read by the pick register are
    not built.
  - `lcr_lq` reports the allocations of the cycle (`lq_alloc_valid_o`) from the dispatch inputs and the kills
    (`kill_o`) from the flush inputs and `rob_head_i`, because the registered allocation report and kill vector
    are not built.
  - `lcr_sq` does the same with `sq_alloc_valid_o`, `sq_kill_o` and `sq_tail_at_slot_o`, because its registered
    allocation report and kill vector and the LQ's own SQ tail are not built.
  - `lcr_sq` answers the store pipe's S0 read (`info_idx_i` to `info_*`) in the same cycle, because the static
    fields of every entry are not driven to the pipe.
  - `lcr_sq` drives `stores_drained_o` from `csb_empty_i` and `commit_sq_cnt_i`, because the drained flag is not
    registered.
  - `lcr_sq` drives `io_st_ack_o` and `io_denied_valid_o` from the uncached answer and the flush, because the
    uncached answer is not taken into a register.
  - The load pipe compares the queues' registered answers with the load's bytes in L3 and sends the deny of a
    fully forwarded load to the cache in the same cycle (`dc_deny_o`), because the cache reads the deny in L3.
- The layout of the full-size block (`make pnr PNR_SMALL=`) misses setup at the slow corner by 118.0 ps, on input
  paths that carry hold buffers and on two output paths (see Layout), so the full-size timing at 400 MHz rests on
  `make synth`, which times an ideal clock and wires by fan-out before any repair, and on the layouts of the
  reduced block and of the queues alone, which meet every check. The worst path ends behind the group engine's
  mask answer, which stays unregistered because a register there cost the masked group loads their target (R15-4
  in `doc/design_review.rst`).
- The miss path, ownership and forwarding proofs close by induction, and the others are bounded. The store buffer
  proofs run at the small configuration (`LCR_SMALL`) to depth 14 for store order and 40 for the drain bound, deep
  enough that their covers fill the buffer and reuse every entry. The store queue proof reaches only depth 7,
  because deeper runs take many minutes a step, and its cover first wraps the queue at step 9, so its wrapped states
  are checked in simulation only. The miss path proof covers one MSHR a line, the MSHR free at its last beat, one
  grant-ack a grant and no lost fill, but not the bounds from the last beat to the grant-ack and from a wait to the
  wake, which the testbench checks. Cache ownership is proved for the control pipe alone (E or M only from a fill, a
  drain hit only on a line in M), and that store data is written only into M is checked in simulation only. SQ
  forwarding is proved for the search alone and for loads within one line, without the forwarded data. A line in one
  way of its set, the ordering report and load progress have no property yet. The drain bound of the store buffer
  assumes a cache that answers within 2 cycles, which the real cache does not, so its testbench form checks nothing
  in the top tests.
- At the small configuration (`LCR_SMALL`) 132 of the 148 top-level tests pass on the simulator, and none hangs.
  Four throughput tests miss their targets there, and nine directed tests do not reach their case. One of them
  is `top_vec_mask_flush`, because dispatch needs four free SQ entries, which is the whole SQ at this size. At the
  same size `top_r10_2` fetches its line twice and `top_vec_store_over_scalar` sees one load replayed after a group
  store's `op_done`, with values that match the model in both, and `top_faults` fails on a limit of the ROB model,
  which gives a poisoned base to loads that dispatch only after their producer has trapped. Of the eight top-level
  tests added since, run the same way, the two reset tests pass and the other six match the model in every value
  but do not reach every case at these queue sizes. The notes on the small configuration in `doc/verification.rst`
  give each reason.
- The error log stays at 82% of its lines and 65% of its branches in `make coverage`, most of the gap from
  Verilator not counting `return` arms.
- The Spike programs cover scalar loads, stores, fences, SFENCE.VMA, atomics and vector loads and stores
  (`spike_vec`, `spike_vec_fault`). Vector ops under a tail- or mask-agnostic `vtype` are not compared, because
  the LSU leaves those elements undisturbed where Spike may write them.
- A misaligned atomic faults on Spike with an access fault and on the LSU with address-misaligned, as the
  specification says. Both are legal, and the stream conversion takes the LSU's cause. The Spike comparison keeps
  probes off the lines that an LR or SC names, because a probe there makes the SC fail where Spike's succeeds.
- A misaligned access that crosses a line inside one page and whose halves lie in two PMP regions faults on Spike
  but completes on the LSU, which checks each half on its own bytes as the specification says. Spike also writes
  the first page of a page-crossing store whose second page faults, where the LSU writes nothing. The Spike
  programs keep clear of both, and the stream conversion rejects a log with the second.
