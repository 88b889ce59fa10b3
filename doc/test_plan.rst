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
stop_phase                 Aborts while a field write is open and SLVERR
                           while records wait on a stalled stream, with one
                           and two references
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

Functional Cover Points
=======================

Covergroups in ``dv/tb/kme_tb_cover.sv`` watch the top-level testbench from
beside the design. They sample the job descriptions of the scoreboard when each
trailer is accepted, the writes to ``CTRL`` on the register port, the error
responses of the memory model and the handshakes of the stream sink. The
predictor states of each record come from the reference model, which reports
for every search whether each predictor was evaluated, unavailable, left out
as zero or a repeat, or skipped outside the window. An unavailable predictor
counts as unavailable whatever its value, and a repeat is not checked against
the window. The covergroups use plain coverpoints and crosses only, and their
counts are read from the coverage file that the Verilator build of the
testbench writes, since that build does not report them through
``get_coverage()``.

The covergroups and the events that sample them are listed below.

==========  ===========================================  ========================
Covergroup  Sampled                                      Bins
==========  ===========================================  ========================
cg_job      Each done job                                Block size x references
                                                         x bit depth
cg_flags    Each record sent, at the job's trailer       Cap, edge and early
                                                         flags x block size
cg_pred     Each record sent, at the job's trailer       Left, above, above-right
                                                         and co-located, each
                                                         evaluated, unavailable,
                                                         outside the window or
                                                         zero or a repeat
cg_pmv      Each record sent of a job with SPATIAL set   Spatial neighbors
                                                         available, 0 to 3
cg_queue    Each ``CTRL`` write with SUBMIT              Jobs waiting, 0 to 2
cg_stop     Each abort or error that stops a job         Abort or error x phase
cg_slverr   First non-OKAY response of each job          Reference 0, reference
                                                         1, current picture,
                                                         field read, field write
cg_stall    Each stream beat accepted                    Cycles stalled 0, 1, 2
                                                         to 15, 16 or more
cg_ctu      Each done job, once per kind it contains     Full, right edge, bottom
                                                         edge, corner
cg_window   Each done job                                RX 8, 9 to 63 and 64,
                                                         RY 8, 9 to 31 and 32
cg_cap      Each done job                                CAP 1, 2 to 31 and 32
==========  ===========================================  ========================

The queue depth is the number of accepted jobs behind the running one in the
scoreboard when the ``CTRL`` write completes on the register port, not
counting the job that the submit adds. A depth of 2 is a submit that
overflows.

The phase of a stop is taken in the cycle that the ``CTRL`` write with ABORT
completes, or that the first non-OKAY R or B response of the running job is
accepted. The first rule below that holds gives the phase.

======  ====================================================================
Phase   Rule
======  ====================================================================
write   A field write of the job is open between its AW or W and its B
        response, or the failing response is a B response
drain   A record is offered on the stream and ``m_axis_tready`` is low
fetch   No record of the job has been sent
search  Any other case
======  ====================================================================

Only the first stop of a job counts. An abort of a job that has sent every
record is part of its completion and takes no bin, and so does an abort while
no job runs.

``dv/coverage/cover_report.py`` reads one or more coverage files, or their
merge, and lists every bin of these covergroups with its hits. It exits
non-zero when a bin is neither hit nor named with its reason in
``dv/coverage/cover_waivers.txt``, when a waiver names no bin, or when a file
cannot be read in full. It takes the merged coverage file of the top-level
list as its argument.

.. code-block:: sh

   python3 dv/coverage/cover_report.py MERGED_TOP.dat

The three outside bins of the spatial predictors are waived, because a spatial predictor is the final vector of a
neighboring block of the same job, which the search keeps inside the same
window. ``cover_waivers.txt`` gives the reason of each waiver on its own line.

The hits below were read by the report script from the merged coverage file of
the top-level list. Each row ran once on its seed and plusargs in the
Verilator build that ``make test-verilator`` makes, with ``--coverage-user``
added, and the files were merged by ``verilator_coverage --write``. No make
target ran this measurement. ``top_quality_pan``, a listed known issue, stops
on its quality check before it writes a coverage file, so its samples are
missing. The record bins count records, the job, window, CAP and CTU bins
count done jobs, and the stall bins count stream beats.

The bins and their hits are listed below.

==========  ====================================  ==========  =======
Covergroup  Bin                                         Hits  State
==========  ====================================  ==========  =======
cg_cap      cp_cap.min                                    28  hit
cg_cap      cp_cap.mid                                   661  hit
cg_cap      cp_cap.max                                   125  hit
cg_ctu      cp_kind.full                                 814  hit
cg_ctu      cp_kind.right                                649  hit
cg_ctu      cp_kind.bottom                               579  hit
cg_ctu      cp_kind.corner                               523  hit
cg_flags    cp_block.b8                               297616  hit
cg_flags    cp_block.b16                              207913  hit
cg_flags    cp_block.b32                                8288  hit
cg_flags    cp_block.b64                                2283  hit
cg_flags    cp_cap.set                                 26206  hit
cg_flags    cp_edge.set                                58301  hit
cg_flags    cp_early.set                               12830  hit
cg_flags    x_cap_block.b16_x_set                      18352  hit
cg_flags    x_cap_block.b32_x_set                        938  hit
cg_flags    x_cap_block.b64_x_set                        261  hit
cg_flags    x_cap_block.b8_x_set                        6655  hit
cg_flags    x_edge_block.b16_x_set                     29848  hit
cg_flags    x_edge_block.b32_x_set                      1634  hit
cg_flags    x_edge_block.b64_x_set                       429  hit
cg_flags    x_edge_block.b8_x_set                      26390  hit
cg_flags    x_early_block.b16_x_set                     5715  hit
cg_flags    x_early_block.b32_x_set                      558  hit
cg_flags    x_early_block.b64_x_set                      231  hit
cg_flags    x_early_block.b8_x_set                      6326  hit
cg_job      cp_block.b8                                   50  hit
cg_job      cp_block.b16                                 671  hit
cg_job      cp_block.b32                                  48  hit
cg_job      cp_block.b64                                  45  hit
cg_job      cp_refs.one                                  514  hit
cg_job      cp_refs.two                                  300  hit
cg_job      cp_depth.eight                               721  hit
cg_job      cp_depth.ten                                  93  hit
cg_job      x_block_refs_depth.b16_x_one_x_eight         456  hit
cg_job      x_block_refs_depth.b16_x_one_x_ten            15  hit
cg_job      x_block_refs_depth.b16_x_two_x_eight         170  hit
cg_job      x_block_refs_depth.b16_x_two_x_ten            30  hit
cg_job      x_block_refs_depth.b32_x_one_x_eight           7  hit
cg_job      x_block_refs_depth.b32_x_one_x_ten             6  hit
cg_job      x_block_refs_depth.b32_x_two_x_eight          21  hit
cg_job      x_block_refs_depth.b32_x_two_x_ten            14  hit
cg_job      x_block_refs_depth.b64_x_one_x_eight          12  hit
cg_job      x_block_refs_depth.b64_x_one_x_ten             2  hit
cg_job      x_block_refs_depth.b64_x_two_x_eight          19  hit
cg_job      x_block_refs_depth.b64_x_two_x_ten            12  hit
cg_job      x_block_refs_depth.b8_x_one_x_eight           13  hit
cg_job      x_block_refs_depth.b8_x_one_x_ten              3  hit
cg_job      x_block_refs_depth.b8_x_two_x_eight           23  hit
cg_job      x_block_refs_depth.b8_x_two_x_ten             11  hit
cg_pmv      cp_neighbors.none                            367  hit
cg_pmv      cp_neighbors.one                           16343  hit
cg_pmv      cp_neighbors.two                           61546  hit
cg_pmv      cp_neighbors.three                        330663  hit
cg_pred     cp_left.used                              327811  hit
cg_pred     cp_left.unavailable                       112316  hit
cg_pred     cp_left.outside                                0  waived
cg_pred     cp_left.repeat_zero                        75973  hit
cg_pred     cp_above.used                             208550  hit
cg_pred     cp_above.unavailable                      123891  hit
cg_pred     cp_above.outside                               0  waived
cg_pred     cp_above.repeat_zero                      183659  hit
cg_pred     cp_above_right.used                       157989  hit
cg_pred     cp_above_right.unavailable                180669  hit
cg_pred     cp_above_right.outside                         0  waived
cg_pred     cp_above_right.repeat_zero                177442  hit
cg_pred     cp_coloc.used                             355673  hit
cg_pred     cp_coloc.unavailable                      111346  hit
cg_pred     cp_coloc.outside                           29471  hit
cg_pred     cp_coloc.repeat_zero                       19610  hit
cg_queue    cp_depth.empty                               683  hit
cg_queue    cp_depth.one                                 389  hit
cg_queue    cp_depth.full                                 24  hit
cg_slverr   cp_source.ref0                                13  hit
cg_slverr   cp_source.ref1                                 4  hit
cg_slverr   cp_source.cur                                 10  hit
cg_slverr   cp_source.field_read                           2  hit
cg_slverr   cp_source.field_write                          3  hit
cg_stall    cp_cycles.none                            433533  hit
cg_stall    cp_cycles.one                              52271  hit
cg_stall    cp_cycles.short_run                        29138  hit
cg_stall    cp_cycles.long_run                          2371  hit
cg_stop     cp_kind.abort                                 93  hit
cg_stop     cp_kind.error                                 25  hit
cg_stop     cp_phase.fetch                                54  hit
cg_stop     cp_phase.search                               39  hit
cg_stop     cp_phase.drain                                17  hit
cg_stop     cp_phase.write                                 8  hit
cg_stop     x_kind_phase.abort_x_drain                    14  hit
cg_stop     x_kind_phase.abort_x_fetch                    44  hit
cg_stop     x_kind_phase.abort_x_search                   29  hit
cg_stop     x_kind_phase.abort_x_write                     6  hit
cg_stop     x_kind_phase.error_x_drain                     3  hit
cg_stop     x_kind_phase.error_x_fetch                    10  hit
cg_stop     x_kind_phase.error_x_search                   10  hit
cg_stop     x_kind_phase.error_x_write                     2  hit
cg_window   cp_rx.min                                     25  hit
cg_window   cp_rx.mid                                    335  hit
cg_window   cp_rx.max                                    454  hit
cg_window   cp_ry.min                                     47  hit
cg_window   cp_ry.mid                                    288  hit
cg_window   cp_ry.max                                    479  hit
==========  ====================================  ==========  =======
