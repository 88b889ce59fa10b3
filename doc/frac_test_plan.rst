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
                                                       stream and then be taken by the new job.
                                                       TREADY must equal the model's room rule, except
                                                       that it may drop for up to 4 cycles in a row
                                                       while the memory is read, a burst of 100 into an
                                                       empty FIFO must take at most 101 cycles, and a
                                                       held block must reach the block register within
                                                       4 cycles of its last record's beat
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
ties                Pictures constant down each column and a flat cost table,
                    so the candidates of one column offset tie in every round
                    and the earlier one must win
white               Every sample 1023 with 64x64 blocks
peak                The 64x64 block at 10 bits whose fractional candidates are
                    all skipped, SATD 8,380,416, costs 8,511,486 and 8,642,556
codes               Each input check code 1 to 11 with ERR_INFO, ERR_ADDR, the
                    error trailer and the flushed trailers of two queued jobs
tags                Beats of other tags before, inside and after a job, DROPPED,
                    and in frac_tags_edges one beat of each kind (record,
                    trailer, other type) right before and right after the
                    job's trailer
trailers            Integer trailers with status error, aborted and flushed
slverr              An AXI error in mid-stripe on each source
abort               Abort in mid-job with two jobs queued, records a prefix
reset               Reset in mid-traffic, accesses in the first cycle after it
reset_phases        A one-cycle reset in each phase of a job (reads issued and
                    no record sent, refining, input trailer taken with records
                    still to send, draining after an abort, trailer stalled on
                    the output), with none, one or two jobs queued, then a
                    clean job that drops the rest of the lost jobs' beats
withdraw            A beat withdrawn without a handshake has no effect, with the
                    input FIFO full, and in withdraw_states while no job runs
                    and while the input is closed after the job's trailer
queue, submit       Queue full and every submit rule
random_init         The engine started from a random two-state image
hold                One 64x64 job while the sink holds ``m_axis_tready`` low
                    for its first 6,000 cycles (frac_sink_hold_6000), or the
                    memory holds every R beat for its first 270,000 cycles
                    (frac_mem_hold_open), with no wait limit asserted
errlat              A read error whose R handshake falls in a planned cycle t,
                    with every other R beat held, against a record with the
                    wrong BLOCK at t (read error captured, code 0), a flushed
                    input trailer at t (status error, queued job flushed), an
                    abort accepted at t+1 (status error, abort held), a submit
                    accepted at t (the job runs after the drain) or no event
                    (frac_errlat_ready)
perf, quality       The targets of the Measured Figures section
==================  ==========================================================

In every row the bench checks that ``s_axis_tready`` is low from the second
cycle after a failed R handshake until the stream takes the running job's
trailer.

The bench also checks in every cycle after reset that the decision fields of
both lanes are known, lane 1 in jobs with one reference included, and counts
the cycles in which the sequencer would take a block while none is offered
and records lie in the input FIFO's memory. The rows
frac_perf_b8_input_wait (records back to back) and frac_burst_b8_input_wait
(bursts of 128 beats after pauses of 3,000 cycles) print that count with
the cycles per CTU at 8x8 with two references and fail on any waiting cycle.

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

The drain phase of reset_phases runs as its own row, frac_reset_drain. It
first failed in the first cycle after its one-cycle reset, where job control's
bound checker (assertion ``a_stop_fall``) saw ``job_stop`` fall without
``job_clear``. The fall comes from the reset, which the interface allows in any
cycle, and the checker's reset guard was read after the clock edge had updated
it. Every bound checker now takes its guard in two stages, and the row passes.
frac_reset_drain_long holds the same reset low for four cycles.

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

``make formal`` runs seven proofs of this block beside the integer engine's
with SymbiYosys and bitwuzla (yices for the bound proof's covers). Each is
proved by k-induction at full size, each has a cover task that must reach its
main event, and each has a planted fault (its folder's ``fault.txt``), applied
to a copy of the RTL, that its proof must find. An induction that fails, a
cover that is not reached and a fault that is missed all fail the target.
Every property is written again as a concurrent assertion in a checker beside
the proof (``<proof>_sva.sv``), which the benches named below bind. The bound
proof's property and its assumptions are asserted by the bound checker,
``rtl/sva/kme_frac_bound_sva.sv``. The input proof's checker stays out of the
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
frac_input_wait   kme_frac_input     While every record of the next block is held and     unit_frac_input,
                                     the block register is empty, it stays empty for at   frac_top, sys_top
                                     most 3 cycles in a row, whatever the input stream
                                     and the sequencer do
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
frac_bound        kme_frac_seq,      Every block leaves within the completion bound of    frac_top, sys_top
                  kme_frac_results   the design document, counted from its offer at the
                                     intake in cycles without a stall, with one and with
                                     two references
================  =================  ===================================================  ===================

Together the first four follow a record from the input FIFO to the output
stream: the input proof up to the block register, the sequencer proof from
the block register to the record pushes, the pair proof for the bi record's
tiles and the results proof from the pushes to the stream. The bound proof
gives the time of the same path from the block register on.

The depth of each proof, its planted fault and the time of each task in ``make
formal`` (JOBS=2, on a machine shared with other runs) are listed below, those
of frac_seq_records from a run of its folder alone after its fault was
replaced, those of the two input proofs from a whole run of 8 min 8 s on the
present record input, and those of frac_bound from a whole run of 7 min 12 s.
The bound proof has a state, a bound and a cover task for each reference
count, listed in that order, and its fault runs on the state tasks only. Times
vary with the load of the machine. The proof depth is that of the base case, from
reset, and the induction length is the number of steps that the induction
needed. The cover depth is the bound of the cover search.

================  =====  =========  =====  ==========================================  ========================
Proof             Depth  Induction  Cover  Planted fault (found by)                    Time: proof, cover,
                                                                                       fault
================  =====  =========  =====  ==========================================  ========================
frac_input_fifo   12     3          16     A record bypasses the RAM while an older     25 s, 10 s, 28 s
                                           one is still read from it (a_counts)
frac_input_wait   20     6          20     Reads wait for cycles without a write        8 s, 6 s, 9 s
                                           (a_latency)
frac_seq_records  32     4          40     The block under issue takes its position     56 s, 170 s, 5 s
                                           from the input port, not from the staged
                                           block (a_issue_block)
frac_bi_pair      14     11         24     The final pass's last flag leaves the lane   41 s, 7 s, 10 s
                                           one stage ahead of its tile (a_fin_frame)
frac_records      6      2          30     A record leaves the FIFO while the beat      14 s, 9 s, 4 s
                                           ahead still waits (a_held_level)
frac_window       5      3          32     A CTU opens while the guard's mid still      26 s, 155 s, 5 s
                                           equals its last word (a_open_intake)
frac_bound        10, 2  4, 2       70,    Slots are generated only into an empty      Two references: 14 s,
                                    56     slot register, so they issue every second   13 s, 126 s, 5 s, one
                                           cycle (a_issue_count, a_slot)               reference: 22 s, 34 s,
                                                                                       92 s, 8 s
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
- The bound proof replaces the lanes and the bi unit by their latency
  contract and leaves every stall, the CTU walk, the guards and the trailer
  command free, with no limit on any stall. Its assumptions are listed with
  the proof in the design document, each with the checker that asserts it.
  Each reference count has a state task, which proves the invariants that
  place every block and every record, and a bound task, which assumes those
  invariants and proves the budgets. The planted fault is therefore run on the
  state tasks only (the ``tasks`` line of ``fault.txt``), because a bound
  task under a fault that breaks the invariants it assumes proves nothing. The
  covers run with the output and read ports always ready, which shortens their
  search.

Completion Bound
================

The completion bound of the design document is proved by ``frac_bound`` and
checked in every run of the top-level and system benches by
``rtl/sva/kme_frac_bound_sva.sv``, with its three environment limits and the
contracts that the proof assumes. The checker's log line gives the blocks
checked and the least slack. In the top-level and system rows of ``make
test-frac`` the checkers saw 83,752 and 26,337 blocks, with a least slack of
0 cycles in both. The least slack falls on a block that finds the engine
empty, whose latency A the proof's cover shows to be exact.

Mutants
=======

Rows 97 to 126 of the mutant table are this block's, drawn once with shuf
across its units, 15 in control logic and 15 in the datapath. They join
``make mutants`` with the units' own tests. Rows 103 and 122 change reset
values of the record input that frame start reloads before the input opens,
so no test can see them, and ``make mutants-proofs`` proves each equivalent
instead from a start state shared by both copies (dv/mutants/README.rst,
section Tests and Proofs).

Functional Cover Points
=======================

Covergroups in ``dv/frac_tb/kme_frac_tb_cover.sv`` are instantiated in the
top-level bench. They sample the scoreboard's jobs when each trailer is
accepted, the handshakes of the input and output streams, and a few ports of
the record input and sequencer instances (``job_clear``, ``job_stop``,
``prm_in_tag``, ``prm_two_ref``, ``blk_valid``, ``blk_ready``,
``in_err_valid``, ``in_err_code``, ``ln_slot``, ``ln_round_end``, ``ln_cand``,
``dec_valid``, ``rec_valid``). The search facts of each uni record (the
winning candidate, the ties kept by an earlier candidate and the directions
that the window rule blocks) come from the scoreboard's own search with the
model's direct functions, never from the design. A direction is blocked when
the half-sample step along one axis with that sign fails the window rule,
because the rule has one margin for each sign and axis. The covergroups use
plain coverpoints and crosses only.

The covergroups and the events that sample them are listed below.

================  =========================================  ==========================
Covergroup        Sampled                                    Bins
================  =========================================  ==========================
cg_frac_phase     Each uni record, at the job's trailer      Reference x quarter phase
                                                             of x x quarter phase of y
cg_frac_skip      Each uni record, once per blocked          Reference x no direction
                  direction with FEDGE set, or once with     with FEDGE clear, left,
                  none blocked and FEDGE clear               right, up or down with
                                                             FEDGE set
cg_frac_corner    Each uni record with FEDGE set and two     Left and up, right and up,
                  adjacent directions blocked                left and down, right and
                                                             down
cg_frac_clamp     Each uni record, once per window edge      Reference x left, right,
                  that clamps the region of a tile           top, bottom
cg_frac_uni       Each uni record                            Reference x winning round:
                                                             center, half, quarter
cg_frac_bi        Each bi record                             Bi cost below the lower
                                                             uni cost, equal to it, up
                                                             to the higher, above it
cg_frac_tie       Each uni record, once per kind of tie      Kept center against a half
                  with the winner                            or quarter candidate, kept
                                                             half against a half or
                                                             quarter candidate, kept
                                                             quarter against a quarter
                                                             candidate
cg_frac_wait      Each round 1 decision of a block after     Ready, waiting
                  the first of its job
cg_frac_trailer   Each trailer accepted                      Done, error by a read,
                                                             error by an input check,
                                                             aborted, flushed by the
                                                             input, flushed in the queue
cg_frac_code      Each ``in_err_valid`` pulse                Check codes 1 to 11
cg_frac_tags      Each beat of another tag taken by a job    Before the job's first
                                                             record, among its records,
                                                             after its last record x
                                                             record, trailer, other type
cg_frac_after     Each beat of a tag of no accepted job      Waiting
                  that waits after a job's trailer
cg_frac_pressure  Each output beat accepted                  Cycles stalled 0, 1, 2 to
                                                             15, 16 or more x input
                                                             FIFO with room or full
cg_frac_reset     Each reset while a job runs                Phase, jobs queued 0 to 2,
                                                             reads in flight or none
cg_frac_withdraw  Each beat withdrawn without a handshake    Input full, input closed,
                                                             no job running
================  =========================================  ==========================

A region is clamped at an edge when the origin of some tile of the block
(tile x + vx - 4, tile y + vy - 4) lies outside the window range of the region
origin, from x0 - RX to x0 + 48 + RX and from y0 - RY to y0 + 48 + RY. The
input FIFO is full when the records with the job's tag that the input took,
less those handed to the sequencer on ``blk_valid`` and ``blk_ready``, reach
128 in the stall or in the cycle of the beat. A round 1 decision is waiting
when fewer records have left the sequencer on ``rec_valid`` than the blocks
decided in round 2 before it owe. The phase of a reset is that of the cycle
before the first reset cycle, taken by the first rule below that holds.

==========  ===============================================================
Phase       Rule
==========  ===============================================================
trailer     The trailer is offered on the output stream
drain       ``job_stop`` is high
input_done  The job's input trailer was taken
start       No record of the job has been sent
refine      Any other case
==========  ===============================================================

The simulator prints no covergroup report, so the cover module also counts
every sample under the bin's full name, in the form that the report reads
from Verilator's coverage file (cross bins joined by ``_x_``), and prints one
``COVER`` line per bin at the end of each run.
``dv/coverage/cover_report.py`` sums these lines over the logs with
``--logs``, or reads Verilator's coverage file with ``--source
kme_frac_tb_cover.sv``, and fails when a bin is neither hit nor waived in
``dv/coverage/cover_waivers.txt``.

.. code-block:: sh

   python3 dv/coverage/cover_report.py --logs BUILD/logs/frac_*.log

The two paths were compared once, outside any make target. A Verilator build
of the bench with ``--coverage-user`` ran every row of the list but
frac_random_init, whose random start needs the simulator's own option. The
coverage files of its passing rows give the same 158 bins hit and the one
waived bin, and in nine rows compared bin by bin the counts of the coverage
file equal the ``COVER`` lines of the same run.

One bin is waived. The quarter round of a block waits until the block before
it has pushed every record, but the next block's round 1 takes 9 slots a tile
and its decision 12 cycles more, which is longer than the bi unit needs after
the final pass. In every run of the list, measured once with a count that the
bench does not keep, each bi record was pushed at least 6 cycles before that
decision, so ``cg_frac_wait.cp_state.waiting`` is not reached. The system bench carries no cover points, because every bin is
reached by the top-level bench, whose input source also stands for the
integer engine's withdrawn beats and tags.

The hits below were read by the report script from the ``COVER`` lines of
the simulator's logs of every passing row of ``dv/tests/frac_top.list``, each
run once on its seed (make test-frac). Record bins
count uni or bi records, tie bins count ties with the winner, trailer bins
count trailers, code bins count input failures and pressure bins count output
beats. The bins and their hits are listed below.

================  =======================================  ==========  =======
Covergroup        Bin                                            Hits  State
================  =======================================  ==========  =======
cg_frac_after     cp_position.waiting                               9  hit
cg_frac_bi        cp_outcome.above                              72607  hit
cg_frac_bi        cp_outcome.below                               5031  hit
cg_frac_bi        cp_outcome.between                             3957  hit
cg_frac_bi        cp_outcome.equal                                117  hit
cg_frac_clamp     cp_edge.bottom                                  325  hit
cg_frac_clamp     cp_edge.left                                    284  hit
cg_frac_clamp     cp_edge.right                                   295  hit
cg_frac_clamp     cp_edge.top                                     334  hit
cg_frac_clamp     cp_lane.ref0                                    786  hit
cg_frac_clamp     cp_lane.ref1                                    452  hit
cg_frac_clamp     x_lane_edge.ref0_x_bottom                       180  hit
cg_frac_clamp     x_lane_edge.ref0_x_left                         206  hit
cg_frac_clamp     x_lane_edge.ref0_x_right                        198  hit
cg_frac_clamp     x_lane_edge.ref0_x_top                          202  hit
cg_frac_clamp     x_lane_edge.ref1_x_bottom                       145  hit
cg_frac_clamp     x_lane_edge.ref1_x_left                          78  hit
cg_frac_clamp     x_lane_edge.ref1_x_right                         97  hit
cg_frac_clamp     x_lane_edge.ref1_x_top                          132  hit
cg_frac_code      cp_code.aborted                                   2  hit
cg_frac_code      cp_code.block                                     1  hit
cg_frac_code      cp_code.count                                     1  hit
cg_frac_code      cp_code.early                                     1  hit
cg_frac_code      cp_code.error                                     2  hit
cg_frac_code      cp_code.extra                                     1  hit
cg_frac_code      cp_code.format                                    1  hit
cg_frac_code      cp_code.pmv                                       1  hit
cg_frac_code      cp_code.position                                  1  hit
cg_frac_code      cp_code.ref_sel                                   1  hit
cg_frac_code      cp_code.vector                                    1  hit
cg_frac_corner    cp_corner.left_down                              78  hit
cg_frac_corner    cp_corner.left_up                                79  hit
cg_frac_corner    cp_corner.right_down                             78  hit
cg_frac_corner    cp_corner.right_up                               79  hit
cg_frac_phase     cp_fx.h0                                     148251  hit
cg_frac_phase     cp_fx.h1                                       4511  hit
cg_frac_phase     cp_fx.h2                                       7880  hit
cg_frac_phase     cp_fx.h3                                       4656  hit
cg_frac_phase     cp_fy.v0                                     150047  hit
cg_frac_phase     cp_fy.v1                                       4138  hit
cg_frac_phase     cp_fy.v2                                       7471  hit
cg_frac_phase     cp_fy.v3                                       3642  hit
cg_frac_phase     cp_lane.ref0                                  83586  hit
cg_frac_phase     cp_lane.ref1                                  81712  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h0_x_v0                   73392  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h0_x_v1                     257  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h0_x_v2                     511  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h0_x_v3                     240  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h1_x_v0                     400  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h1_x_v1                     820  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h1_x_v2                     636  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h1_x_v3                     660  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h2_x_v0                     776  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h2_x_v1                     552  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h2_x_v2                    2325  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h2_x_v3                     523  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h3_x_v0                     731  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h3_x_v1                     654  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h3_x_v2                     568  hit
cg_frac_phase     x_lane_fx_fy.ref0_x_h3_x_v3                     541  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h0_x_v0                   73147  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h0_x_v1                     185  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h0_x_v2                     379  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h0_x_v3                     140  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h1_x_v0                     431  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h1_x_v1                     533  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h1_x_v2                     558  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h1_x_v3                     473  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h2_x_v0                     727  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h2_x_v1                     468  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h2_x_v2                    1961  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h2_x_v3                     548  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h3_x_v0                     443  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h3_x_v1                     669  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h3_x_v2                     533  hit
cg_frac_phase     x_lane_fx_fy.ref1_x_h3_x_v3                     517  hit
cg_frac_pressure  cp_cycles.long_run                              100  hit
cg_frac_pressure  cp_cycles.none                               237603  hit
cg_frac_pressure  cp_cycles.one                                  7255  hit
cg_frac_pressure  cp_cycles.short_run                            2708  hit
cg_frac_pressure  cp_input.full                                191069  hit
cg_frac_pressure  cp_input.room                                 56597  hit
cg_frac_pressure  x_cycles_input.long_run_x_full                   43  hit
cg_frac_pressure  x_cycles_input.long_run_x_room                   57  hit
cg_frac_pressure  x_cycles_input.none_x_full                   183584  hit
cg_frac_pressure  x_cycles_input.none_x_room                    54019  hit
cg_frac_pressure  x_cycles_input.one_x_full                      5475  hit
cg_frac_pressure  x_cycles_input.one_x_room                      1780  hit
cg_frac_pressure  x_cycles_input.short_run_x_full                1967  hit
cg_frac_pressure  x_cycles_input.short_run_x_room                 741  hit
cg_frac_reset     cp_phase.drain                                    2  hit
cg_frac_reset     cp_phase.input_done                               1  hit
cg_frac_reset     cp_phase.refine                                   2  hit
cg_frac_reset     cp_phase.start                                    1  hit
cg_frac_reset     cp_phase.trailer                                  1  hit
cg_frac_reset     cp_queued.none                                    2  hit
cg_frac_reset     cp_queued.one                                     2  hit
cg_frac_reset     cp_queued.two                                     3  hit
cg_frac_reset     cp_reads.idle                                     1  hit
cg_frac_reset     cp_reads.in_flight                                6  hit
cg_frac_skip      cp_lane.ref0                                  84399  hit
cg_frac_skip      cp_lane.ref1                                  82148  hit
cg_frac_skip      cp_state.down_set                               635  hit
cg_frac_skip      cp_state.left_set                               561  hit
cg_frac_skip      cp_state.none_clear                          164142  hit
cg_frac_skip      cp_state.right_set                              567  hit
cg_frac_skip      cp_state.up_set                                 642  hit
cg_frac_skip      x_lane_state.ref0_x_down_set                    368  hit
cg_frac_skip      x_lane_state.ref0_x_left_set                    395  hit
cg_frac_skip      x_lane_state.ref0_x_none_clear                82869  hit
cg_frac_skip      x_lane_state.ref0_x_right_set                   395  hit
cg_frac_skip      x_lane_state.ref0_x_up_set                      372  hit
cg_frac_skip      x_lane_state.ref1_x_down_set                    267  hit
cg_frac_skip      x_lane_state.ref1_x_left_set                    166  hit
cg_frac_skip      x_lane_state.ref1_x_none_clear                81273  hit
cg_frac_skip      x_lane_state.ref1_x_right_set                   172  hit
cg_frac_skip      x_lane_state.ref1_x_up_set                      270  hit
cg_frac_tags      cp_kind.other                                    13  hit
cg_frac_tags      cp_kind.record                                 5092  hit
cg_frac_tags      cp_kind.trailer                                  73  hit
cg_frac_tags      cp_position.after_records                         3  hit
cg_frac_tags      cp_position.leading                            5143  hit
cg_frac_tags      cp_position.middle                               32  hit
cg_frac_tags      x_position_kind.after_records_x_other             1  hit
cg_frac_tags      x_position_kind.after_records_x_record            1  hit
cg_frac_tags      x_position_kind.after_records_x_trailer           1  hit
cg_frac_tags      x_position_kind.leading_x_other                   7  hit
cg_frac_tags      x_position_kind.leading_x_record               5073  hit
cg_frac_tags      x_position_kind.leading_x_trailer                63  hit
cg_frac_tags      x_position_kind.middle_x_other                    5  hit
cg_frac_tags      x_position_kind.middle_x_record                  18  hit
cg_frac_tags      x_position_kind.middle_x_trailer                  9  hit
cg_frac_tie       cp_kind.center_half                            1341  hit
cg_frac_tie       cp_kind.center_quarter                         1937  hit
cg_frac_tie       cp_kind.half_half                               899  hit
cg_frac_tie       cp_kind.half_quarter                           1561  hit
cg_frac_tie       cp_kind.quarter_quarter                        1764  hit
cg_frac_trailer   cp_status.aborted                                 1  hit
cg_frac_trailer   cp_status.done                                   75  hit
cg_frac_trailer   cp_status.error_input                            13  hit
cg_frac_trailer   cp_status.error_read                              3  hit
cg_frac_trailer   cp_status.flushed_input                           1  hit
cg_frac_trailer   cp_status.flushed_queued                         29  hit
cg_frac_uni       cp_lane.ref0                                  83586  hit
cg_frac_uni       cp_lane.ref1                                  81712  hit
cg_frac_uni       cp_round.center                              146539  hit
cg_frac_uni       cp_round.half                                  6679  hit
cg_frac_uni       cp_round.quarter                              12080  hit
cg_frac_uni       x_lane_round.ref0_x_center                    73392  hit
cg_frac_uni       x_lane_round.ref0_x_half                       3612  hit
cg_frac_uni       x_lane_round.ref0_x_quarter                    6582  hit
cg_frac_uni       x_lane_round.ref1_x_center                    73147  hit
cg_frac_uni       x_lane_round.ref1_x_half                       3067  hit
cg_frac_uni       x_lane_round.ref1_x_quarter                    5498  hit
cg_frac_wait      cp_state.ready                                83681  hit
cg_frac_wait      cp_state.waiting                                  0  waived
cg_frac_withdraw  cp_state.closed                                   1  hit
cg_frac_withdraw  cp_state.full                                     2  hit
cg_frac_withdraw  cp_state.idle                                    12  hit
================  =======================================  ==========  =======

Coverage
========

``make coverage-frac`` measures line and branch coverage of this block's own
RTL files (``rtl/kme_frac_*.v``) and reads the bins of its top-level cover
points. The eight unit benches, the top-level bench and the system bench are
built by Verilator with ``--coverage-line``, ``--coverage-user`` and
``--assert``. Every unit row and the top-level and system rows named in the
Makefile (``FRAC_COVERAGE_ROWS``, ``SYS_COVERAGE_ROWS``) run with their seeds
and plusargs, and their coverage files are merged. Points are counted and
folded as in the integer engine's test plan (section Coverage), and a row
passes under the same rule as in ``make test``. The target is 90 % of the
line points and 90 % of the branch points of these files.

The configuration file ``dv/coverage/frac_coverage.vlt`` keeps the points to
this block's files. The shared units (fetch engine, windows, current CTU
buffer, job control) and the whole integer engine of the system bench carry
no points, because ``make coverage`` measures them and their points would
only lengthen the two large builds.

The top-level and system rows that run under coverage are listed below.
They were chosen from Verilator runs of 28 top-level rows and six system
rows, each measured on its own, and from the bins that each top-level row
reaches in the simulator. Between them the chosen top-level rows reach every
line and branch point that those 28 rows reach, which is every point but one
branch (``kme_frac_regs.v`` line 97), and the unit rows reach that branch.
The system rows add no point, but they run the block beside the integer
engine.

======================  ===================================================
Row                     Reason
======================  ===================================================
frac_reset              Most points of the block, with a reset in
                        mid-traffic
frac_codes_a            Input check codes 1 to 6
frac_codes_b            Input check codes 7 to 11, the only row that
                        reaches two branch points of ``kme_frac_input.v``
frac_tags_edges         Beats of other tags after a job's last record
frac_slverr_cur         A read error. Only the three slverr rows reach three
                        branch points of ``kme_frac_top.v``
frac_backpressure       Output ready in 10 % of cycles
frac_random_a           Six random jobs. Only the random rows reach one
                        branch point of ``kme_frac_seq_geom.v``
frac_abort              The aborted trailer
frac_trailers           The input's flushed trailer
frac_withdraw           A beat withdrawn with the input full
frac_withdraw_states    A beat withdrawn with the input closed
frac_flat               A bi cost equal to the lower uni cost
sys_reset_frac          The refinement engine reset alone while the integer
                        engine runs
sys_int_abort           The integer engine aborted with a job queued
======================  ===================================================

The exact, perf and quality rows take minutes each in Verilator and are left
out. Of them, the two 1280x720 exact rows, the two 8x8 perf rows and the
three quality rows were measured and reach no point that the rows above
miss. The 352x288 exact rows, frac_wide and the 16x16 perf rows were not run
in Verilator. frac_reset_phases and frac_reset_drain_long are left out,
because both end in a segmentation fault of Verilator 5.052's coroutine
runtime (a ``free()`` when ``reset_in_phase`` returns) although they pass in
the simulator. The seven bins of ``cg_frac_reset`` that only these rows reach
are waived for this run in ``dv/coverage/cover_waivers.txt`` with that
reason, and ``make test`` reaches them.

The bin report (``dv/coverage/cover_report.py --source
kme_frac_tb_cover.sv``) reads the covergroups from the merged file, and every
bin must be hit or waived with its reason. The report runs when the
top-level bench's file list names that file, and otherwise the run says that
no bin is counted.

Only the code that runs every cycle is compiled with ``-O1``. The cold code
(constructors and the coverage set-up functions) is compiled with ``-O0``,
because the set-up function holds one call per point, over 10,000 in a
refinement lane, and gcc took many minutes on it at ``-O1`` but seconds at
``-O0``. The record input's unit bench is compiled with ``-O0`` throughout,
because one function that holds its inlined tasks took 11 minutes at
``-O1`` and 19 s of processor time at ``-O0``. The large benches are built
one at a time with every job, while the unit benches build and run on the
other jobs.

The figures measured by ``make coverage-frac`` are listed below. No point is
excluded (``dv/coverage/frac_exclusions.txt`` is empty).

==========================  ==========  ========  ==========  ========
File                             Lines    Line %    Branches  Branch %
==========================  ==========  ========  ==========  ========
kme_frac_bi.v                      6/6     100.0       26/26     100.0
kme_frac_hadamard8.v               0/0         -         6/6     100.0
kme_frac_input.v                 40/40     100.0       68/68     100.0
kme_frac_interp.v                  6/6     100.0       54/54     100.0
kme_frac_interp_fir.v              2/2     100.0       16/16     100.0
kme_frac_lane.v                  16/16     100.0       46/46     100.0
kme_frac_regs.v                  48/48     100.0       36/36     100.0
kme_frac_results.v                 9/9     100.0       18/18     100.0
kme_frac_satd.v                    6/6     100.0       12/12     100.0
kme_frac_seq.v                   17/17     100.0       58/58     100.0
kme_frac_seq_geom.v                6/6     100.0         6/6     100.0
kme_frac_seq_issue.v             37/37     100.0       62/62     100.0
kme_frac_top.v                     0/0         -         6/6     100.0
Total                          193/193     100.0     414/414     100.0
==========================  ==========  ========  ==========  ========

Of the 159 bins, 151 are hit and 8 are waived. An earlier run with two jobs,
before the record input's read-first FIFO, took 3,629 s of wall time on the shared eight-core machine at a load average of
25 to 50, so its times are upper bounds. Its builds took 6,186 s and its 56
rows 604 s, summed over benches and rows. The build times of the large
benches are listed below. A run with eight jobs was not made, because the
machine was never idle.

==============  =========  =========  ===================================
Bench           Verilator  Compiler   Note
==============  =========  =========  ===================================
tb_frac_top     96 s       359 s      Over 20 minutes before the change
tb_system       206 s      1,245 s    Both engines, integer points off
tb_frac_input   \-         \-         1,315 s at ``-O1``, 64.5 s at ``-O0``
                                      in a separate run
==============  =========  =========  ===================================

The figures of the table of files and the bins come from a whole run of
``make coverage-frac`` with two jobs on the present RTL, which took 7 minutes
because it reused the benches built by a run 16 minutes before (tb_frac_top
in 326 s and tb_system in 699 s, beside a layout run). That earlier run failed
only unit_frac_input_s9, whose bench kept counting a block's wait across a
frame start, and the bench was corrected before the second run.

Netlist Tests
=============

The netlist runs and the equivalence check of this block run outside
continuous integration, by ``make netsim-frac`` and ``make equiv-frac``. They
take the netlist of ``make synth-frac`` unless ``NETLIST`` or ``ROUTED`` names
another.

Netlist Simulation
------------------

``make netsim-frac`` runs the top-level bench (``dv/frac_tb``) on a gate-level
netlist in the same way as the integer engine's netlist runs (Test Plan,
section Netlist Tests): kit cell models without timing, the project's RAM
macro models, four states from unknown values and no random start. Records and
trailers are checked against the model as in the RTL runs, and the bound
checkers of ``rtl/sva`` and ``dv/formal`` do not run. The scenarios are listed
below.

====================  ====================================================
Scenario              Job
====================  ====================================================
netsim_frac_one_ref   One bit-exact 352x288 noise job, 16x16 blocks, one
                      reference, 8 bits (exact, seed 481)
netsim_frac_two_ref   One bit-exact 352x288 testsrc2 job, 32x32 blocks, two
                      references, 8 bits (exact, seed 482)
====================  ====================================================

In the one-reference job lane 1 evaluates no candidate (Design document,
section Lanes), and no output may carry an unknown value from it. The checks
are those of the integer engine on this block's ports. From the first rising
edge with ``rst_n`` low every valid and ready output (``s_axis_tready`` among
them) and ``irq`` is known at each falling edge, and so is the payload of
every valid. The chip enable of each RAM macro is known, and so are its write
enable and address while it is enabled. Every flop of a register with a reset
is known at the first read burst, and every flop is known at each trailer
except those of ``dv/netsim/x_allowed_frac.txt`` and, in the one-reference
scenario, ``dv/netsim/x_allowed_frac_one.txt``. Both lists hold only registers
without a reset. The first lets off the second entry of the job queue, which
a single job never writes. The second lets off the second reference's band
reader, window FIFO and lane data path, the bi-prediction unit and the
sequencer's bi record.

Each check was seen to fail a run of the one-reference scenario in which an
unknown value was forced 20 cycles after reset by a file added to the run by
hand: on ``s_axis_tready`` (the port check), on the chip enable of the input
FIFO's macro (the macro check) and on one flop of ``u_regs.irq_enable_reg``
(the scan at the first read burst), each on the netlist of the figures below
and on that of the RTL before its last changes. The scan at the trailer
failed on 24,534 flops of the earlier netlist before the one-reference list
was written.

The figures measured by ``make netsim-frac`` on the netlist of ``make
synth-frac`` (544,830 cells, 62,234 flops) and on the routed netlist of
``make pnr-frac`` (62,069 flops), with the two scenarios run in parallel, are
listed below. Cycles are counted by the flop checker from the
start of the run. Wall times include the build and were taken on a heavily
loaded shared machine.

====================  ======  ===========  ===========  ===============  ======
Scenario              Cycles  Synthesized  Routed       Unknown flops    Result
                              wall time    wall time    at the trailer
====================  ======  ===========  ===========  ===============  ======
netsim_frac_one_ref   54,111  386 s        537 s        24,396           Pass
netsim_frac_two_ref   72,335  237 s        381 s        1,240            Pass
====================  ======  ===========  ===========  ===============  ======

Every unknown flop at the trailers was of a listed register without a reset,
on the netlist of ``make synth-frac`` and on the routed netlist of ``make
pnr-frac``. The jobs themselves took 53,672 and 71,874 cycles, as in RTL runs
of the same plusargs and seeds.

Equivalence Check
-----------------

``make equiv-frac`` proves the netlist of ``make synth-frac`` equal to the RTL
in the steps of the integer engine's check, with ten units kept in place.
Each unit is proved against its RTL module with the parameters that
kme_frac_top gives it, and the flat netlist is then proved against the
netlist by units. The settings of the jobs are given in the Tool Set-up
document, section Equivalence Check. The kme_frac_top unit is proved with the
unknown values of its reference as don't care, because the top leaves the
fetch engine's field inputs open and synthesis ties them low. Its reference
holds no other unknown value.

The figures measured by one run of ``make equiv-frac`` with ``ROUTED`` naming
the routed netlist of ``make pnr-frac`` (units two at a time with one thread
each, on a machine shared with other runs) are listed below. The compared
points were not read from this run.

=====================  =========  ===========
Step                   Wall time  Result
=====================  =========  ===========
Synthesis by units     63 s       Done
kme_frac_lane          61 s       Proved
kme_window             13 s       Proved
kme_cur_buf            13 s       Proved
kme_fetch              11 s       Proved
kme_frac_bi            9 s        Proved
kme_frac_seq           8 s        Proved
kme_frac_regs          5 s        Proved
kme_job_ctrl           5 s        Proved
kme_frac_results       3 s        Proved
kme_frac_input         2 s        Proved
kme_frac_top           2 s        Proved
Flat netlist           3,098 s    No answer
Routed netlist         122 s      Proved
=====================  =========  ===========

The flat netlist step ended with its budget spent. 2,932 registers of the flat
netlist are copies with no partner in the netlist by units, and the search for
a relation between the registers found none. The same step had no answer with
the reset named (2,400 s) or with the registers paired by name (1,200 s). The
present RTL gives a netlist identical to the one laid out.
