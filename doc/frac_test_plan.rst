================================================
Kiang-ME Fractional Refinement Engine: Test Plan
================================================

.. sectnum::

Approach
========

The refinement engine is verified against one transaction-level C reference
model (``dv/frac_model``), written from the interface document alone by
verifiers who did not read the RTL. The model takes the pictures, the job
parameters and the input beats that the design took, and returns every output
beat. Its self-test checks each arithmetic step against a second computation
written inside the test: the filter taps written out as sums, the Hadamard
transform as the matrix product H d H, its own walk, search and skip rule.

The hardest units have benches of their own with an independent C computation
over DPI. The top-level bench compares every output beat with the model and
recomputes each record with the model's direct functions, so a record is
checked by two computations. The system bench connects the integer engine's
stream to the refinement engine and compares the refined records with the two
models in series. Every bench runs with its bound checkers, and every row is a
fixed seed in a test list. ``make test`` runs all of them, and ``make
test-frac`` runs this block's rows alone.

Unit Tests
==========

The unit benches are listed below. Each list holds several seeds.

====================  ===============================  ================================================
List                  Bench                            Checks
====================  ===============================  ================================================
unit_frac_regs        dv/unit/frac_regs                Every register, reset values, strobes, W1C and
                                                       an event in one cycle, read and write in one
                                                       cycle, every submit rule on both sides of its
                                                       limit, queue full, error capture for a read and
                                                       for INPUT with its code, the register header
unit_frac_input       dv/unit/frac_input               Random record streams for random sizes, blocks
                                                       and references against an independent walk, TVALID
                                                       gaps and block backpressure up to 128 records,
                                                       every check code with its beat index, the lowest
                                                       code, every trailer status, other tags before,
                                                       inside and after a job, TVALID withdrawn,
                                                       job_stop and job_clear in mid-stream, and
                                                       (unit_frac_input_edges) the next job's first
                                                       record offered in exactly the job_clear cycle
                                                       with the input open and closed, and in the
                                                       first cycle after reset, which must stay on the
                                                       stream and then be taken by the new job
unit_frac_seq         dv/unit/frac_seq                 Slot sequence against an independent computation
                                                       (candidates, skips, clamped origins, selects,
                                                       bases, row masks, tile counts, FEDGE, record
                                                       order, releases), stub windows and lanes with
                                                       random readiness and latency, vectors at the
                                                       window limits, job_stop in mid-block, the slot
                                                       rate with every port ready
unit_frac_results     dv/unit/frac_results             Record and bi beats, backpressure, trailers of
                                                       every status with counts, a trailer offered while
                                                       records are queued, trl_sent against the stream
                                                       handshake in every cycle, and
                                                       (frac_results_reset) reset in the cycle that the
                                                       stream first takes a waiting trailer
unit_frac_interp      dv/unit/frac_interp              Every phase pair and legal select at 8 and 10 bits,
                                                       flat regions, the bright and dark lines at every
                                                       position and phase, back-to-back tiles
unit_frac_satd        dv/unit/frac_satd                Random tiles, every row mask, the maximum tile
                                                       (S = 523,776, value 130,944)
unit_frac_lane        dv/unit/frac_lane                Whole blocks of 1, 4, 16 and 64 tiles through all
                                                       rounds, bubbles at any candidate and at a round
                                                       end, a flat tile where every cost ties, the
                                                       maximum cost 8,511,486
unit_frac_bi          dv/unit/frac_bi                  Intermediates over their full ranges, the bright
                                                       and dark lines, the bi maximum cost 8,642,556
====================  ===============================  ================================================

Top-Level Tests
===============

The top-level bench (``dv/frac_tb``) reuses the integer engine's memory model
(random latency, out-of-order interleaved read IDs, SLVERR, guard regions) and
register driver, and adds an input source with TVALID gaps and withdrawn beats
and an output sink with random backpressure. Its scenarios are listed below
(``dv/tests/frac_top.list``).

==================  ==========================================================
Scenario            Checks
==================  ==========================================================
exact               Integer-model records on 352x288 and 1280x720 frames, every
                    block size, one and two references, 8 and 10 bits, and a
                    1928-wide picture (frac_wide)
random              Random sizes (heights that are not a multiple of 8), block
                    sizes, depths, windows, read limits and cost tables, random
                    vectors and predicted vectors anywhere in the window, with
                    fast and slow memories and heavy backpressure
limits              Vectors and predicted vectors at plus and minus RX and RY
flat                Every cost ties, so every vector is 4v with SATD 0
white               Every sample 1023 with 64x64 blocks
peak                The 64x64 block at 10 bits whose fractional candidates are
                    all skipped, SATD 8,380,416, costs 8,511,486 and 8,642,556
codes               Each input check code 1 to 11 with ERR_INFO, ERR_ADDR, the
                    error trailer and the flushed trailers of two queued jobs
tags                Beats of other tags before, inside and after a job, DROPPED
trailers            Integer trailers with status error, aborted and flushed
slverr              An AXI error in mid-stripe on each source
abort               Abort in mid-job with two jobs queued, records a prefix
reset               Reset in mid-traffic, accesses in the first cycle after it
withdraw            A beat withdrawn without a handshake has no effect
queue, submit       Queue full and every submit rule
random_init         The engine started from a random two-state image
perf, quality       The targets of the Measured Figures section
==================  ==========================================================

The bench also checks in every cycle after reset that the decision fields of
both lanes are known, lane 1 in jobs with one reference included, and counts
the cycles in which the sequencer would take a block while none is offered
and records lie in the input FIFO's memory. The rows
frac_perf_b8_input_wait (records back to back) and frac_burst_b8_input_wait
(bursts of 128 beats after pauses of 3,000 cycles) print that count with
the cycles per CTU at 8x8 with two references and fail on any waiting cycle.
The burst row is a listed known issue, because the sequencer then waits for
33 cycles in the job.

Every record is compared with the model field by field, and independently
its SATD is recomputed at the reported vector, its cost from the SATD and the
vector cost, its vector lies within 3 quarter samples of 4v and is not skipped
by the window rule, the whole candidate order (center, half round, quarter
round around the half-round best) is recomputed so that the reported point
must be the first strict minimum, and FEDGE must equal "some candidate was
skipped". There is exactly one uni record per block and reference and one bi
record per block with two references, in input order, and the trailer count
equals the records sent. After an abort or error the records are checked as a
prefix of the model's.

System Tests
============

The system bench (``dv/sys_tb``, ``dv/tests/sys_top.list``) connects
``kme_top``'s result stream to ``kme_frac_top``'s input. Each engine has its
own reset, register port, interrupt and memory port over one picture memory.
The scenarios are bit-exact pairs of jobs at 352x288 and 1280x720, 8 and 10
bits, 8x8, 16x16 and 64x64 blocks, and the cases of the interface document's
section on resets and failures of either block: each engine reset alone with
reads in flight and then a new pair of jobs (sys_reset_int, sys_reset_frac),
the integer engine aborted with a job queued (sys_int_abort,
sys_int_abort_slow_mem), an integer read error (sys_int_error), beats of
another tag (sys_tags) and the refinement engine aborted while the integer
engine sends (sys_frac_abort). Every system row counts the integer beats on
offer at the refinement input in a ``job_clear`` cycle and in the first cycle
after its reset, and fails if one is taken there, and prints the sequencer's
input waiting cycles. sys_reset_frac_offer resets the refinement engine while
an integer beat is on offer, so that beat waits through the first cycle after
the reset and the next ``job_clear``.

Formal Proofs
=============

``make formal`` runs five proofs of this block beside the integer engine's
with SymbiYosys and bitwuzla. Each is proved by k-induction at full size, each
has a cover task that must reach its main event, and each has a planted fault
(its folder's ``fault.txt``), applied to a copy of the RTL, that its proof
must find. An induction that fails, a cover that is not reached and a fault
that is missed all fail the target. Every property is written again as a
concurrent assertion in a checker beside the proof (``<proof>_sva.sv``), which
the benches named below bind. The input proof's checker stays out of the
top-level bench, because there a stopped job's block can still wait in the
block register in the ``job_clear`` cycle, in which the next job's parameters
already apply.

The proofs and their properties are listed below.

================  =================  ===================================================  ===================
Proof             Unit               Property                                             Checker runs in
================  =================  ===================================================  ===================
frac_input_fifo   kme_frac_input     Records that pass their checks reach the block       unit_frac_input
                                     register in order, none lost or duplicated, at
                                     most 128 held, TREADY low outside a running job
frac_seq_records  kme_frac_seq       Each block taken gives, in order, the uni record of  unit_frac_seq,
                                     reference 0, that of reference 1 and the bi record   frac_top, sys_top
                                     (the last two with two references only), each with
                                     the block's position and flags, a uni record with
                                     4v plus its lane's quarter decision, none lost or
                                     duplicated, and the sequencer is idle only once
                                     every block taken has pushed its records
frac_bi_pair      kme_frac_lane x2,  Both lanes hand over the final tile of the same      frac_top, sys_top
                  kme_frac_bi        slot in the same cycle, IL + 1 cycles after the
                                     slot, with the slot's frame flags and row mask, and
                                     the bi unit gives one result per final pass, summed
                                     over exactly the pass's tiles, with the vector cost
                                     taken at its last tile
frac_records      kme_frac_results   Records leave in push order, none lost or            unit_frac_results,
                                     duplicated, under any backpressure, the trailer      frac_top, sys_top
                                     only after every record
frac_window       kme_frac_seq       Every window read lies in its CTU's words and rows   unit_frac_seq,
                                     and uses only its words, only after the CTU is       frac_top, sys_top
                                     open, and releases follow the CTU's last read
================  =================  ===================================================  ===================

Together the first four follow a record from the input FIFO to the output
stream: the input proof up to the block register, the sequencer proof from
the block register to the record pushes, the pair proof for the bi record's
tiles and the results proof from the pushes to the stream.

The depth of each proof, its planted fault and the time of each task in ``make
formal`` (JOBS=2, on a machine shared with other runs) are listed below, those
of frac_seq_records from a run of its folder alone after its fault was
replaced. The whole target took 11 min 8 s with the integer engine's proofs
and the earlier fault of frac_seq_records, which alone took 269 s. Times vary
with the load of the machine. The proof depth is that of the base case, from
reset, and the induction length is the number of steps that the induction
needed. The cover depth is the bound of the cover search.

================  =====  =========  =====  ==========================================  ========================
Proof             Depth  Induction  Cover  Planted fault (found by)                    Time: proof, cover,
                                                                                       fault
================  =====  =========  =====  ==========================================  ========================
frac_input_fifo   12     3          16     A record bypasses the RAM while an older     24 s, 9 s, 22 s
                                           one is still read from it (a_counts)
frac_seq_records  32     4          40     The block under issue takes its position     56 s, 170 s, 5 s
                                           from the input port, not from the staged
                                           block (a_issue_block)
frac_bi_pair      14     11         24     The final pass's last flag leaves the lane   41 s, 7 s, 10 s
                                           one stage ahead of its tile (a_fin_frame)
frac_records      6      2          30     A record leaves the FIFO while the beat      14 s, 9 s, 4 s
                                           ahead still waits (a_held_level)
frac_window       5      3          32     A CTU opens while the guard's mid still      26 s, 155 s, 5 s
                                           equals its last word (a_open_intake)
================  =====  =========  =====  ==========================================  ========================

The proofs rest on the abstractions and assumptions below. Each assumption is
asserted in every run of the benches that bind its checker.

- The window and sequencer record proofs leave the tile grid of every block
  free (the geometry's last tile column and row are cut points), so a block
  of one tile can close a CTU within the cover depth. Every grid that the
  geometry forms is one of the free values, so both proofs hold for the
  sequencer as it is. The first CTU otherwise needs at least 1,088 slots, and
  the window proof's cover reached no release. Its covers now reach a release
  with both guard releases (step 30), a row release (step 27) and a read of
  the next CTU after a release (step 28).
- The sequencer record proof takes the decisions as free inputs. It assumes
  that the bi unit reports once for each final pass, after the pass's last
  slot reaches the lanes, which the pair proof shows, and that
  ``job_clear`` comes only while the sequencer is idle, which job control
  keeps. ``frac_seq_records_sva.sv`` asserts both in every run.
- The pair proof replaces the interpolator and the SATD unit with stand-ins
  (``frac_bi_pair_interp.sv`` and ``frac_bi_pair_satd.sv``) that keep the
  units' valid pipelines and latencies, which the units' own checkers assert
  in every run. The stand-in interpolator passes a slot number carried in the
  region, and the stand-in SATD unit gives 1 for each tile. The proof assumes
  that a final slot without ``ln_first`` comes only inside a final pass, which
  ``kme_frac_bi_sva.sv`` asserts at the bi unit's input.

Completion Bound
================

The completion bound of the design document is checked in every run of the
top-level and system benches by ``rtl/sva/kme_frac_bound_sva.sv``, with its
three environment limits. No proof covers the bound, and the periods and
latencies behind it are derived from the RTL's stages in the design document.
The checker's log line gives the blocks checked and the least slack. In the
top-level and system rows of ``make test-frac`` the checkers saw 82,256 and
26,333 blocks, with a least slack of 2 and 1 cycles. In frac_codes_a the least
slack fell on the first block of a job, which finds the engine empty and whose
latency A counts every stage of its path.

Mutants
=======

Rows 97 to 126 of the mutant table are this block's, drawn once with shuf
across its units, 15 in control logic and 15 in the datapath. They join
``make mutants`` with the units' own tests.

Coverage
========

``make coverage-frac`` builds the unit benches of this block in Verilator and
measures line and branch coverage of its own RTL files (``rtl/kme_frac_*.v``).
The shared units keep their figures from ``make coverage``.
