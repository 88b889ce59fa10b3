============================================
Kiang-ME Motion Estimation Engine: Test Plan
============================================

.. sectnum::

Approach
========

The block is verified at two levels. The hardest units have testbenches of
their own, each with an independent model of the unit written from the design
document. The top-level testbench drives ``kme_top`` through its ports only and
compares every record and trailer with the C reference model, which is written
from the interface document alone. Bound checkers in ``rtl/sva`` run in every
test. Every test is self-checking, runs on a fixed seed, and has a cycle
watchdog. ``make test`` runs the model's self-test, every unit test and every
top-level test.

Independent checks at the top level confirm, without the model's search, that
each reported SAD equals a direct computation at the reported vector, that each
vector lies inside the window, that no small-diamond neighbor inside the window
costs less unless the cap flag is set, that there is exactly one record per
searched block and reference in record order, and that every accepted job ends
with exactly one trailer. The memory model returns bursts out of order with
interleaved beats and random latency, injects SLVERR on request, and fails the
test on any read outside the legal area of a picture.

Unit Tests
==========

The unit tests are listed below.

================  ===========================================================
Unit              Cases
================  ===========================================================
Register block    Reset values, masks, AW and W in either order, backpressure,
                  W1C against events, same-cycle read and write, every submit
                  rule, overflow, interrupt, reset in mid-transaction
Job control       Done, queue, abort with jobs queued, error and flush, submit
                  during a drain, abort in the completion cycle, abort with
                  error, abort while idle, held aborts and errors followed by
                  submits with the stream stalled, CTU walk order and flags
Fetch engine      Sizes 64x64 to 4096 wide, partial CTUs, windows 8 to 64,
                  read limits 1 to 32, two references, 8 and 10 bits with
                  non-zero upper container bits, co-located reads, field
                  writes under AW and W backpressure, backpressure, SLVERR on
                  each stream and on field reads and writes, stop with field
                  traffic, stripe rate at 3840x256 with latency 100 to 300
Window memory     Random reads at every alignment against a ring model, word
                  and row wrap, band changes, hazard checker live test, RAM
                  wrapper shapes
Current buffer    Slot fills and reads against a model, reads held behind
                  queued writes, slot flags
SAD array         Random tiles and masks, quadrants, bubbles, 16 tiles of 1023
                  against 0 (4,190,208)
Reuse registers   Random loads, shifts and selects against a model array
Search            Random landscapes, flat picture, caps 1 to 32, window edges,
                  partial CTUs, early exit, stop, reset, two references, array
                  use, spatial and co-located predictors with a stand-in
                  predictor unit that checks the dependency order, 1928 wide
Dispatch          Exact pick of the earliest ready search against a model of
                  the dependency rule every cycle, flat and spatial jobs, stop
Predictors        Answers, pmv, field beats, line buffer across CTU rows and
                  the left column at widths 64 to 4096, heights not multiples
                  of 64, one and two references, every block size, stop and
                  reset in mid-traffic
Results           Random completion order, backpressure, half allocation,
                  trailers of every status, drop after a gap, a whole CTU
                  streamed back to back while finishes aim at the bank under
                  read
================  ===========================================================

Top-Level Tests
===============

The top-level scenarios are listed below. Each is one row of the top-level
test list.

=========================  ==================================================
Scenario                   Purpose
=========================  ==================================================
cif (three generators)     Bit-exact 352x288, two frame pairs each
hd (three generators)      Bit-exact 1280x720, one frame pair each
wide                       1928-wide pictures at RX 64 and a gradient past the
                           right edge
flat                       Every cost ties, the zero vector wins
window                     RX and RY at 8, 64/32 and 13/9 with edge flags
cap                        Caps 1 and 32
queue                      Jobs with different parameters queued two deep
reject                     Each submit rule, CFG_ERR and OVERFLOW, with every
                           block size accepted
abort                      Abort in mid-frame, near completion, with a job
                           queued, and a submit during the drain
slverr                     SLVERR on a reference and on a current burst, then a
                           clean job
stream                     Stream ready 10 percent of the time
reset                      Reset in mid-traffic with accesses in the first
                           cycle after it
random_init                Start from a random two-state image
limit                      Read limits 1 and 16
irq                        Interrupt enable, rise on DONE and W1C
random                     Random jobs with fast, random and slow memory
tiny                       64x64 to 80x72 pictures at RX 64 and RY 32
long                       64x2304 and 4096x64 pictures with the widest pitch
edge_mv                    Best vectors at plus and minus RX in the first and
                           last CTU of a row
short_band                 Heights just past a multiple of 64 at RY 32
cost_table                 Zero, saturated, rising, falling and irregular
                           tables at caps 1, 2 and 32
storm                      Forty random jobs with random latency, read limit
                           and stream pauses, also from a random start
abort_sweep                Aborts at 54 delays, with queued and later jobs
abort_stall                Aborts while the stream is paused
slverr_place               SLVERR on the first, last and middle bursts of each
                           stream
reset_sweep                Resets of 1 to 8 cycles at many points of a job
queue_edge                 Submits around the release of a full queue
abort_submit               ABORT and SUBMIT in one write, strobes and
                           unaligned addresses
abort_held                 Aborts held behind a done trailer or a drain, and
                           an error, each followed by a submit that must run
pred_cif, pred_hd          Two references, spatial and co-located predictors
                           and the vector cost on each generator at 8 and
                           10 bits, with the output field of one job read in
                           place by the next at 352x288
coloc                      Every combination of two references, spatial and
                           co-located, with unused field bases misaligned
pred_outside               Co-located vectors just outside the window and at
                           the 16-bit extremes, with edge flags
flat_pred                  Flat pictures with every predictor on, every cost
                           ties and the zero vector wins
sad_max                    Every sample 1023 against 0 with non-zero upper
                           container bits
slverr_field               SLVERR on field reads and writes with the error
                           source and address
field_inplace              200x136, 1928x128 and 72x200 with the smallest
                           field pitch, fields chained in place
early                      EARLY that never, sometimes and always stops
accept_modes               Settings the submit check must accept
random_full                Random jobs over every parameter with fast, random
                           and slow memory
two_ref variants           The wide, window, cap, queue, tiny, edge_mv,
                           short_band, cost_table, abort_stall, random, storm
                           and slverr scenarios with two references
throughput                 3840x256, two references, RX 64, RY 32, CAP 16,
                           latency 100 to 300, stream always ready, on each
                           generator at 8 and 10 bits, measuring cycles per CTU
                           over CTU rows 1 and 2 and read bytes against the
                           ideal
quality                    Five frames each of a testsrc2 pan and a mandelbrot
                           pan (352x288 crops of a 480x400 source moving 4 and 3
                           samples a frame) and a mandelbrot zoom, RX 32, RY 16,
                           CAP 16, spatial and co-located on, comparing the
                           mean best cost with the exhaustive search
sweep                      Random parameter sets on fixed seeds at widths 64
                           to 400 and heights 64 to 300, every block size,
                           window, cap, read limit, bit depth, reference
                           count, predictor switch and early-exit threshold
shadow                     Every parameter register and the cost table
                           rewritten while one job runs and another waits,
                           each job checked with its own parameters
largest                    One 4096x2304 job on synthetic pictures, run by
                           ``make test-long``
=========================  ==================================================

The ideal read traffic counts, for each reference and CTU row, the band rows
64r - RY to 64r + 63 + RY clamped to the picture once, plus the current picture
and each co-located beat once, in whole 32-byte beats.

Block Sizes
===========

Every top-level scenario takes the block size of its jobs from the ``+block``
plusarg (0 to 3 for 8x8 to 64x64, 16x16 when it is absent). The record
checks, the expected block walk and the predicted vector of the cost check
follow the job's block size. When a job is prepared, the model's own records
go through the same independent checks as the design's records, so the model
and the testbench are compared at each block size before any run.

The scenarios below run at 8x8, 32x32 and 64x64 in the rows named
``top_b8_``, ``top_b32_`` and ``top_b64_``. Their 16x16 rows are the ones
listed in the Top-Level Tests section.

=========================  ==================================================
Scenario                   Purpose
=========================  ==================================================
pred_cif                   Bit-exact 352x288 with two references, predictors
                           and the vector cost, three rows per size that
                           cover each generator and both bit depths
pred_hd                    Bit-exact 1280x720, one row per size
wide                       1928-wide pictures, with two references at 32x32
pred_outside               Co-located predictors outside the window
flat, flat_pred            Every cost ties and the zero vector wins, without
                           and with predictors
slverr                     SLVERR in mid-stripe on reference 0 (8x8), the
                           current picture (32x32) and reference 1 (64x64)
field_inplace              Field read and written in place, partial CTUs
sad_max                    Every sample 1023 against 0, where each whole
                           64x64 block reaches SAD 4,190,208
early                      Early exit that never, sometimes and always stops
throughput (8x8)           3840x256 with two references, RX 64, RY 32, CAP
                           16 and memory latency of 100 to 300 cycles, on
                           each generator at 8 and 10 bits. Cycles per CTU
                           over CTU rows 1 and 2 must not exceed 10,880.
=========================  ==================================================

The sweep rows pick the block size of each job from the ``+blocks`` plusarg
(``0123`` for every size). ``top_sweep_16`` keeps to 16x16 blocks. The
shadow rows take the block sizes of their three jobs from the same plusarg.

Long Tests
==========

The rows of ``dv/tests/long.list`` run outside ``make test`` by ``make
test-long``. Each runs one 4096x2304 job with two references, spatial and
co-located predictors and the field write, with reference 0 the current
noise picture moved by (3, -2) and reference 1 a gradient. The records and
the output field are checked bit-exact against the model.

The figures measured by ``make test-long`` with the five rows run in parallel
are listed below.

===================  =====  ====  ==============  =========
Row                  Block  Bits  Cycles per CTU  Wall time
===================  =====  ====  ==============  =========
long_largest_b8_10   8x8    10    4,266.7         216 s
long_largest_b16_8   16x16  8     2,257.6         104 s
long_largest_b16_10  16x16  10    2,332.5         114 s
long_largest_b32_8   32x32  8     2,201.4         97 s
long_largest_b64_10  64x64  10    2,321.6         103 s
===================  =====  ====  ==============  =========

Coverage
========

Line and branch coverage of the shipped RTL is measured by ``make coverage``.
The shipped RTL is every file of ``rtl/kme.f``, so the bound checkers, the
macro models and the testbenches carry no points. The top-level testbench and
each unit testbench are built once by Verilator with ``--coverage-line``.
Every row of ``dv/tests/top.list`` and of the unit lists, except the search
unit list, then runs on its bench with the row's seed and plusargs, and the
coverage files are merged. A
row passes under the same rule as in ``make test``. A known row runs and its
coverage counts, but its failure does not fail the target.

Verilator 5.052 writes two types of point under ``--coverage-line``, and the
figures count them as listed below.

==============  ==========================================================
Figure          Verilator points counted
==============  ==========================================================
Line            Type ``line``: each block of statements, which is the body
                of an always block, a case item or an ``else if`` arm
Branch          Type ``branch``: the taken and the not-taken arm of each
                ``if``, and both results of each conditional operator
==============  ==========================================================

A figure is the number of points hit divided by the number of points, after
the excluded points are removed from both. A point is hit when any run of any
bench reaches it at least once. The instances of a module and the benches
that hold it are folded together, so each point counts once per source
position. Note that a line point is a block rather than a source line, and
that code in a generate branch that no bench elaborates has no point. The
flop array of ``kme_ram_sp`` has points only because its unit bench builds
that branch, since every RAM of the engine maps to a macro. ``kme_top`` has
no point at all, because it holds only instances and continuous assignments
without a conditional operator. The target is 90 % of the line points and
90 % of the branch points over the whole shipped RTL. Verilator also offers expression, FSM and toggle
coverage (``--coverage-expr``, ``--coverage-fsm``, ``--coverage-toggle``),
which are not measured.

The two ``random_init`` rows differ from the simulator. Verilator randomizes
every variable of the model that has no initial value
(``+verilator+rand+reset+2``), not the design alone.

The figures measured by ``make coverage`` are listed below. Every figure is
taken after the exclusions.

==========================  ==========  ========  ==========  ========
File                             Lines    Line %    Branches  Branch %
==========================  ==========  ========  ==========  ========
kme_ctu_walk.v                     4/4     100.0         8/8     100.0
kme_cur_buf.v                    12/12     100.0       34/34     100.0
kme_fetch.v                        6/6     100.0       16/16     100.0
kme_fetch_ar.v                   13/13     100.0       34/34     100.0
kme_fetch_band.v                 20/20     100.0       58/58     100.0
kme_fetch_cur.v                  14/14     100.0       44/44     100.0
kme_fetch_field.v                14/14     100.0       24/24     100.0
kme_fetch_rd.v                   12/12     100.0       40/40     100.0
kme_job_ctrl.v                   15/15     100.0       54/54     100.0
kme_pred.v                       13/13     100.0       54/54     100.0
kme_pred_retire.v                17/17     100.0       34/34     100.0
kme_ram_sp.v                       1/1     100.0         4/4     100.0
kme_regs.v                       57/57     100.0       36/36     100.0
kme_results.v                    16/16     100.0       44/44     100.0
kme_results_store.v                5/5     100.0       14/14     100.0
kme_reuse.v                      10/10     100.0       10/10     100.0
kme_sad_array.v                  15/15     100.0       30/30     100.0
kme_search.v                     20/20     100.0       42/42     100.0
kme_search_ctu.v                 20/20     100.0       28/28     100.0
kme_search_ctx.v                 34/34     100.0       82/82     100.0
kme_search_ctx_geom.v              6/6     100.0       10/10     100.0
kme_search_ctx_pred.v              4/4     100.0       14/14     100.0
kme_search_dispatch.v            20/20     100.0       22/22     100.0
kme_search_issue.v               15/15     100.0       70/70     100.0
kme_search_vcost.v                 1/1     100.0         0/0         -
kme_search_visited.v               8/8     100.0         6/6     100.0
kme_top.v                          0/0         -         0/0         -
kme_window.v                       7/7     100.0       28/28     100.0
kme_window_align.v                 0/0         -       22/22     100.0
kme_window_guard.v                 8/8     100.0       20/20     100.0
Total                          387/387     100.0     882/882     100.0
==========================  ==========  ========  ==========  ========

Points that no run reaches are either reached by a new row or listed in
``dv/coverage/exclusions.txt`` by file, line, point and reason. Excluded
points are removed from the figures, and the run fails on an exclusion that
matches no point. A random start can take a default arm once before the first
reset, so an excluded point that is hit is shown in the exclusion summary but
does not fail the run. The same effect counts the default arm of the job
control state (``rtl/kme_job_ctrl.v`` line 344) as hit, because only
``top_storm_random_init`` reaches it. The exclusions are listed below.

====================  ====  ===================================================
File                  Line  Reason
====================  ====  ===================================================
kme_fetch_cur.v       329   Default arm of the state case. All eight encodings
                            of the three-bit state are named states.
kme_fetch_band.v      435   Default arm of the state case. Encodings 14 and 15
                            are never assigned and the state is reset.
====================  ====  ===================================================

The halt arm of the sum state of the field writer (``rtl/kme_fetch_field.v``
line 179) was reached by no row, because a stop must arrive in the one cycle
after a field beat is taken. The unit row ``fetch_stop_field_sum`` repeats
``fetch_stop_fields`` with the stop at cycle 292, which reaches it.

``make coverage``, which continuous integration runs, leaves out the search
unit list, and ``make coverage-full`` runs every list. The other lists reach
every point without it, as the table shows. The search bench is compiled
unoptimized because Verilator inlines each call of its module tasks into one
function, which gcc did not finish optimizing in ten minutes of processor
time. Unoptimized, the 89 search rows took 3 to 238 s of processor time
each and 2,775 s in all, against 2,636 s for the 134 top-level rows that
report their time. Every search row passes in Verilator, and the figures
with the search list added are the same.

``make coverage`` with eight jobs, started from an empty build folder, ran
its 229 rows in 1,776 s of wall time and 4,051 s of processor time, of which
the runs took 2,665 s and the builds of the twelve benches most of the rest.
Other work, two jobs of the search rows among it, kept the load average of
the eight-core machine between 15 and 30 during the run, so the wall time is
an upper bound. ``make coverage-full``
was not run as a whole. Its search rows were run on their own, with two
jobs, on the same loaded machine.

The two simulators draw different ``$urandom`` streams from the same seed,
so the randomized choices of a top-level row, such as the cost table of the
quality rows, differ between them. ``top_quality_pan`` fails in both, at
1.148 of the exhaustive search in the simulator and 1.146 in Verilator, and
``top_quality_pan_mandelbrot`` gives 1.030 and 1.028.
