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
costs less unless the cap flag is set, that the PMV fields equal the median of
the neighbors' vectors among the records already received, that there is
exactly one record per searched block and reference in record order, and that
every accepted job ends with exactly one trailer. In every job with COLOC set,
the testbench probes the predictor unit and compares the co-located vector of
each search with the entry of unit (bx >> 4, by >> 4) read back from memory at
the field address of the interface, as the memory held it when the design read
the beat, and with the value the model used. The memory model returns bursts out of order with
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
                  submits with the stream stalled, CTU walk order and flags,
                  flushed end alone and in one cycle with an abort, an error
                  or completion, abort and error during the flushed drain
Fetch engine      Sizes 64x64 to 4096 wide, partial CTUs, windows 8 to 64,
                  read limits 1 to 32, two references, 8 and 10 bits with
                  non-zero upper container bits, co-located reads, field
                  writes under AW and W backpressure, backpressure, SLVERR on
                  each stream and on field reads and writes, reported one
                  cycle after the response, stop with field traffic, stripe
                  rate at 3840x256 with latency 100 to 300,
                  one and two references and SLVERR without the field path
                  (``FIELD`` = 0, file list ``files_no_field.f``)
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
                  predictor unit that checks the dependency order, pmv of
                  every finished search, 1928 wide
Visited filter    Hit every cycle against a list model, one-edge push delay,
                  oldest point dropped from a full list, pushes held through
                  clear and one-cycle resets
Dispatch          Exact pick of the earliest ready search against a model of
                  the dependency rule every cycle, flat and spatial jobs, stop
Predictors        Answers, pmv, field beats, line buffer across CTU rows and
                  the left column at widths 64 to 4096, heights not multiples
                  of 64, one and two references, every block size, stop and
                  reset in mid-traffic, one-cycle reset on the edge of a query
                  transfer with the query still offered
Results           Random completion order, backpressure, half allocation,
                  trailers of every status, drop after a gap, a whole CTU
                  streamed back to back while finishes aim at the bank under
                  read, pmv carried into every record beat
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
abort_restart              Abort after 60 records of a 352x288 job, then a
                           128x96 job from the idle engine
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
starve                     352x288 noise shifted by (5, 3), 8x8 blocks, one
                           reference, spatial and co-located predictors, a
                           random co-located field and EARLY at the 75th
                           percentile cost, so that neighborhood reads wait
                           among dense predictor rounds on one window port
                           (row top_starve_load)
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
                           pan (352x288 crops of a 480x400 source) and a
                           mandelbrot zoom, RX 32, RY 16, CAP 16, spatial on
                           and co-located on from frame 2, comparing the mean
                           best cost with the exhaustive search, and listing
                           the twenty searches that miss it the most
quality coloc_off,         The testsrc2 pan with the co-located or the spatial
quality spatial_off        predictors off from frame 2, on the seed and cost
                           tables of the pan row, so each frame compares
                           with it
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
stop_abort                 A failed read, or a failed field write, of a job
                           with one queued and an abort accepted from one
                           cycle before to two cycles after it. The failure
                           is held back in memory and released so that each
                           cycle is met exactly.
stop_submit                A submit accepted one cycle before, in and one
                           cycle after the cycle of a failed read, and a
                           submit with an abort in one CTRL write
stop_read_write            A failed field read and a failed field write in
                           one cycle and one cycle apart
largest                    One 4096x2304 job on synthetic pictures, run by
                           ``make test-long``
=========================  ==================================================

The ideal read traffic counts, for each reference and CTU row, the band rows
64r - RY to 64r + 63 + RY clamped to the picture once, plus the current picture
and each co-located beat once, in whole 32-byte beats.

The crop of the mandelbrot pan moves 4 samples right and 3 rows down a frame,
so its true vector is (4, 3) in every frame. The testsrc2 source is 4:2:0,
and the crop rounds its row offset down to an even number, so the testsrc2 pan
alternates between (4, 2) and (4, 4) and the co-located vector is 2 rows off
in every frame. About a fifth of the testsrc2 blocks also hold the source's
own animation (the frame counter, a moving gradient band, small moving squares
and noise tiles), which does not move with the pan.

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

Formal Proofs
=============

Each folder in ``dv/formal`` holds one SymbiYosys file, the wrapper that it
proves and ``fault.txt``. ``make formal`` runs ``dv/formal/run_formal.py``,
which runs every task of every folder, up to ``JOBS`` at a time, and then
proves each folder again on a copy of ``rtl`` with the planted fault of its
``fault.txt`` applied. A fault file names the file, the old text and the new
text, and the old text must occur exactly once. The runner prints one line per
task and one per planted fault. It exits with an error unless every prove task
is proved, every cover task reaches all of its cover statements and every
planted fault gives a counterexample. A missing tool, a crash, an undecided
proof and a task that runs over 600 s count as failures. ``make check`` runs
``make formal``.

The Yosys front end takes only immediate assertions and a clocked ``assert
property`` of one expression, so each property is written in that form in the
wrapper. The same rule is written again as concurrent properties in the bound
checker ``kme_window_sva``, which runs in the simulator in every test that
contains a window.

Ring Hazard Proof
-----------------

The wrapper ``fv_ring_hazard`` in ``dv/formal/ring_hazard`` instantiates the
shipped ``kme_window`` with its guard, landing FIFO, bank control, banks
(``kme_ram_sp``) and aligner, and drives every input freely under the
assumptions of the next section. The rule of the Window Memory chapter, section
Column guard, of the design document is proved as the properties below. Word
ranges are compared as distances from their base modulo 512, as in the bound
checker.

========================  ================================================  ========================
Wrapper property          Statement                                         Checker property
========================  ================================================  ========================
a_guard_span              hi - lo never exceeds 16                          a_guard_span
a_guard_order             lo <= mid <= hi                                   a_guard_order
a_land_room               At most four lands wait in the guard              a_land_room
a_ram_low, a_ram_high     Every bank write goes to a word in [mid, hi)      a_ram_low, a_ram_high
a_bank_low, a_bank_high   A bank read of a used word finds, as the last     a_bank_low, a_bank_high
                          bank write of its ring column, the word and band
                          that the read was granted for
========================  ================================================  ========================

The bank read property states that no read sees a column not yet written or
already recycled. The wrapper follows one ring column, which the solver picks
freely in the first cycle and then holds, so the proof covers all 16. For that
column it keeps the word and band of the last bank write and the word of the
last accepted write entry. A read fails the property when the last bank write
of its column holds another word (w - 16 not yet overwritten, or w + 16
already written) or a word of another band. A write to any row counts as a
write of the column. The data of each row and the bank addressing are checked
by the window unit test against its ring model, not by the proof.

The window does not hold a read back. The read rule at the transfer is
therefore the search controller's contract and is assumed, and the proof shows
that a read granted on a resident word still finds that word in the banks one
cycle later, after a release in the transfer cycle and any write that follows
it.

Assumptions
~~~~~~~~~~~

The assumptions are the contracts that the fetch engine and the search
controller keep at the window's ports, as the Fetch Engine and Window Memory
chapters of the design document give them. L is the end of the stripes whose
land has been pulsed since the last restart, which the wrapper counts from the
commands. The assumptions are listed below.

===========================  ======================================================  =================
Assumption                   Contract                                                Kept by
===========================  ======================================================  =================
Reset                        ``rst_n`` is low in the first cycle and free            Reset logic
                             afterwards. ``job_clear`` is free in every cycle.
m_restart_alone              A restart comes with no claim and no land, after        Fetch engine
                             every claimed stripe has had its land (L = hi) and
                             with no land held back (mid = hi).
m_claim_room                 A claim comes only while hi - lo <= 12.                 Fetch engine
m_land_claimed               A land is for a claimed stripe (L + 4 <= hi).           Fetch engine
m_land_filled                A land comes in or after the cycle in which the last    Fetch engine
                             write of its stripe was accepted. For the followed
                             column, the last accepted write of the column holds
                             the stripe's word.
m_write_fields               A write entry has an even word, a row count of at       Fetch engine
                             least 1 and at least one word enabled.
m_write_low, m_write_high    Every word of a write entry lies in [L, hi), a          Fetch engine
                             claimed stripe that has not had its land.
m_release_range              A release word lies in [lo, mid].                       Search controller
m_read_low, m_read_high      A read transfer uses only words in [lo, mid).           Search controller
===========================  ======================================================  =================

The simulator checks these contracts in every test through ``a_restart_alone``,
``a_restart_landed``, ``a_claim_room``, ``a_land_claimed``, ``a_land_filled``,
``a_write_fields``, ``a_accept_open_low``, ``a_accept_open_high``,
``a_release_range``, ``a_read_low`` and ``a_read_high`` of ``kme_window_sva``.
There ``a_land_filled`` checks every word of the landing stripe, not only the
followed column. Commands in the cycle of ``job_clear`` and of a restart are
left free except as stated, because the guard ignores them.

Engine, Depth and Sizes
~~~~~~~~~~~~~~~~~~~~~~~

The proof uses SymbiYosys in prove mode with the smtbmc engine and Bitwuzla, at
depth 6. The base case checks every property in the first 6 cycles from
reset (steps 0 to 5). The induction succeeds with the properties assumed in
steps 4 and 5 and checked in step 6, an induction length of 2, so the proof is
unbounded. The induction needs the invariants below, which are proved as
assertions of the same run.

* The FIFO level is at most 8 and the write pointer equals the read pointer
  plus the level.
* L = mid + 4 x (pending lands), and lo <= mid <= L <= hi.
* The entries that each pending land waits for number at most the FIFO level
  and do not decrease from the oldest land to the newest.
* Every held entry has an even word and at least one word enabled, and its
  words lie in [mid + 4n, hi), where n is the number of pending lands that
  were pulsed before the entry was accepted.
* A held entry of the followed column holds the last word accepted for the
  column. That word is held in the FIFO or is the last bank write of the
  column, in the current band.
* A word of the followed column in [mid, L) is the last word accepted for the
  column, and a word in [lo, mid) is its last bank write, in the current band.

The window has no size parameter. The ring of 16 words by 128 rows, the FIFO
depth of 8, the four pending lands, the 9-bit word index and the 6-bit band
are local parameters and shared defines, so the proof runs at the full size.
No property reads the bank data, so Yosys drops the bank storage, the aligner
and the write data from the proof model as unused logic. The guard, the
landing FIFO with its word, enable and count fields, and the read request
registers remain at full width.

A cover task of the same file shows that the assumptions leave the relevant
traffic possible. From reset, within 14 cycles, it reaches a bank read of the
followed column (step 7), a read of that column after the ring has reused it
with a later word in the same band (step 12), two lands held back while writes
wait (step 5) and a full landing FIFO (step 11).

Planted Fault
~~~~~~~~~~~~~

The planted fault is a deliberate test bug, applied by the runner to a copy of
``rtl`` and never to the product. It is described below.

===========================  ===================================================
Item                         Value
===========================  ===================================================
Fault                        A land takes effect while the last FIFO entry
                             ahead of it still waits
Change                       ``land_left_reg[0] <= 1`` for ``land_left_reg[0]
                             == 0`` in ``land_done`` of ``kme_window_guard``
Found by                     ``a_ram_high`` and the FIFO entry invariant, at
                             step 5 of the base case
===========================  ===================================================

Run Time
~~~~~~~~

The times of one run of ``make formal JOBS=2`` on an 8-core machine shared
with other work are listed below. They vary with the load, and the prove task
took up to 107 s in other runs.

==============================  ==========  ==========
Run                             Result      Wall time
==============================  ==========  ==========
ring_hazard, prove task         proved      64 s
ring_hazard, cover task         reached     67 s
ring_hazard, planted fault      found       7 s
Whole ``make formal``                       72 s
==============================  ==========  ==========

Search Proofs
-------------

The two proofs of the search controller are listed below. Their planted
faults are deliberate test bugs, applied to a copy of the RTL only.

.. list-table::
   :header-rows: 1
   :widths: 12 22 12 10 14 30 20 16

   * - Proof
     - Property
     - Form and engine
     - Depth
     - Sizes
     - Assumptions
     - Cut
     - Planted fault
   * - search_contexts
     - Every search that dispatch hands over is taken by exactly one free
       context. A context is busy exactly from its hand-over to its report
       grant, holds the search it took, and its report carries that search.
       Each report reaches the results unit and dispatch once, the open
       count equals the busy contexts plus the pending report, and a
       finished context is reported within 3 cycles.
     - Clocked assertions on shadow state in the wrapper (a busy shadow, a
       search shadow per context, a count of hand-overs minus reports).
       k-induction with yices.
     - Induction depth 8. The base case reaches the planted fault at step 7.
     - Full size: four contexts, dispatch and CTU tracking as shipped, every
       block size, every parameter value free.
     - Reset in the first cycle. ``job_clear`` only while the controller is
       idle, as ``a_clear_when_idle`` checks in every test. Every other input
       is free in every cycle.
     - ``kme_sad_array`` is a black box with free outputs. A result returns
       exactly 6 cycles after the last tile of its point (10 after issue) with
       that tile's tag. The reuse registers feed only the array and drop out.
     - ``ctx_dispatch`` takes every free context instead of the lowest one.
   * - search_bound
     - A context reports its search within 66 + 78 * CAP cycles of its
       dispatch for 8x8 and 16x16 blocks and 351 + 534 * CAP for 32x32 and
       64x64 blocks, counting the cycles in which every read port is ready
       (design document, section Completion bound). Each phase stays within
       its limit, each neighborhood read and window point is granted within
       7 such cycles, each reuse point within 3, each stream point within 64,
       each current tile read and report within 3, and the diamond rounds
       never exceed CAP.
     - Clocked assertions on a per-context age, the phase limits passed so
       far and the age of the current phase, with helper invariants on the
       work in flight, the age order of the points, the turn of each port,
       the stream owner and its tile counters. k-induction with bitwuzla.
     - Induction depth 4. The base case reaches the planted fault at step 3.
     - Full size: four contexts and full widths, every block size, CAP 0 to
       63, which contains the accepted range 1 to 32.
     - As above, plus: CAP constant while a context is busy, window and buffer
       tiles returned 3 cycles after their read with its tag, and the answer
       2 cycles after its query. The read ports' ready inputs are free in
       every cycle.
     - As above, plus dispatch, CTU tracking, ``kme_search_ctx_pred`` and
       ``kme_search_visited`` are black boxes with free outputs, so every
       order of hand-overs, every predictor set and every visited-filter
       answer is covered. ``kme_search_ctx_geom`` is kept, because the tile
       count of a stream point must hold while it streams.
     - Contexts that become the youngest in the same cycle all count as
       older than each other, so the age order breaks and two points can be
       granted together.

No grant is assumed by the bound proof, and every assumption that it keeps is
asserted in every test by the checkers that the design document's Completion
bound section names. The simulator checks the bound (``a_search_bound``) for
every search of every test, and the grant bounds (``a_load_wait``,
``a_window_point_wait``, ``a_reuse_point_wait``, ``a_stream_point_wait``) for
every request. The 32x32 bound takes 16 tiles a point, as the 64x64 bound
does.

The earlier arbitration gave window points strict priority over neighborhood
reads and passed over a context whose port was not ready. On a copy of that
rule outside the repository, with the present checkers, top_starve_load waits
up to 12 port-ready cycles for a neighborhood read and fails
``a_load_wait`` 24 times, and top_b8_field_inplace fails it 89 times. Both
pass with the present rule.

Netlist Tests
=============

The netlist runs and the equivalence check run outside continuous
integration, by ``make netsim`` and ``make equiv``.

Netlist Simulation
------------------

``make netsim`` runs the top-level testbench on a gate-level netlist, that of
``make synth`` unless ``NETLIST`` names another, such as the routed netlist.
The netlist runs with the kit's cell models without timing and with the
project's RAM macro models, in four states from unknown values with no random
start. Records and trailers are checked against the model as in the RTL runs.
Both scenarios run jobs of MODE 0x01, so neither reads or writes the field. The
bound checkers of ``rtl/sva`` do not run, because they read
signals inside the units. The scenarios are listed below.

=====================  ===================================================
Scenario               Purpose
=====================  ===================================================
netsim_cif_noise       One bit-exact 352x288 noise job (cif, ``+pairs=1``,
                       seed 13)
netsim_abort_restart   Abort in mid-job, then a new job (abort_restart,
                       seed 316)
=====================  ===================================================

The checks for unknown values are listed below. A scenario fails at the first
check that finds one.

- From the first rising edge with ``rst_n`` low, every valid, ready and
  ``irq`` output is known at each falling edge, and so is the payload of
  every valid (write data in the strobed bytes only).
- From the same edge, the chip enable of each RAM macro is known, and so are
  its write enable and address while it is enabled. The macro models take an
  unknown enable as low and would hide it.
- At the first read burst after reset, when the first job has started, every
  flop of a register with a reset is known.
- At every trailer, when a job has ended, every flop is known except
  those of ``dv/netsim/x_allowed.txt``. The list holds only registers without a
  reset that jobs of MODE 0x01 never load: the second reference window and its
  band reader, the field path, the predictor storage, the second entry of the
  job queue and the write buffer slots of the results store. A flop of a
  register with a reset is never let off.

Each scan reads all 88,907 flops of the synthesized netlist and prints the
unknown ones by register. A run without the scan at the first read burst or
without one at a trailer fails.

Each check was seen to fail a run in which an unknown value was forced by a
file added to the run by hand: on ``m_axi_rready``, on the chip enable of a
current buffer macro and on one flop of ``u_regs.irq_enable_reg``. A flop that
was forced on the read address path was caught at the port first. The scan at
the trailers failed on 1,352 flops of ``u_job_ctrl.slot1_reg`` before that
register was listed.

The figures measured by ``make netsim`` on the netlist of ``make synth`` and
on the routed netlist of ``make pnr``, with the two scenarios run in parallel,
are listed below. Wall times include the build and depend on the load of the
shared machine, which was heavy during these runs.

=====================  ======  ===========  ===========  ================  ======
Scenario               Cycles  Synthesized  Routed       Unknown flops at  Result
                               wall time    wall time    the trailers
=====================  ======  ===========  ===========  ================  ======
netsim_cif_noise       41,587  439 s        224 s        16,086            Pass
netsim_abort_restart   15,086  235 s        113 s        16,296, 14,944    Pass
=====================  ======  ===========  ===========  ================  ======

Every unknown flop at the trailers was of a listed register without a reset,
on both netlists. The cycle counts equal those of the same rows in the RTL
runs.

Equivalence Check
-----------------

``make equiv`` proves the netlist of ``make synth`` equal to the RTL, and a
routed netlist when ``ROUTED`` names one. One proof of the flat netlist against
the RTL had no answer when it was stopped after 38 minutes. A second synthesis
therefore keeps ten units in place with the ports of the text. Each unit is
proved against its RTL module with the units below it and the RAM macros as
boxes, and the flat netlist is proved against the netlist by units. The RAM
macros are compared at their pins. Only a proof passes. The steps and the
settings of the jobs are given in the Tool Set-up document, section
Equivalence Check.

The figures measured by ``make equiv`` on the same netlist (units two at a
time with one thread each, on a heavily loaded machine), and by its routed
step on the netlist of ``make pnr``, are listed below. The compared points were
not read from these runs.

=====================  =========  ========
Step                   Wall time  Result
=====================  =========  ========
Synthesis by units     162 s      Done
kme_reuse              446 s      Proved
kme_pred               371 s      Proved
kme_search             215 s      Proved
kme_window             54 s       Proved
kme_cur_buf            40 s       Proved
kme_results            38 s       Proved
kme_sad_array          31 s       Proved
kme_fetch              31 s       Proved
kme_job_ctrl           15 s       Proved
kme_regs               15 s       Proved
kme_top                6 s        Proved
Flat netlist           192 s      Proved
Routed netlist         62 s       Proved
=====================  =========  ========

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

After the change to the search unit's grant order the random rows of the
Verilator build no longer drew a 64x64 job with one reference at 10 bits, so
the directed row top_b64_cif_noise_10 (two 352x288 noise jobs of that kind)
holds bin ``cg_job.x_block_refs_depth.b64_x_one_x_ten``. The table below was
taken before that change.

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

Coverage
========

Line and branch coverage of the shipped RTL is measured by ``make coverage``.
The shipped RTL is every file of ``rtl/kme.f``, so the bound checkers, the
macro models and the testbenches carry no points. The top-level testbench and
each unit testbench are built once by Verilator with ``--coverage-line`` and
``--coverage-user``.
Every row of ``dv/tests/top.list`` and of the unit lists, except the search
unit list, then runs on its bench with the row's seed and plusargs, and the
coverage files are merged. The bin report of the functional cover points
(``dv/coverage/cover_report.py``) then runs on the merged file, and its
failure fails the target. A row passes under the same rule as in ``make test``. A known row runs and its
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
taken after the exclusions. They were measured before the row
``fetch_stop_field_addr`` was added, when the halt arm of the field writer's
address state (``rtl/kme_fetch_field.v`` line 184) was the one point that no
row reached. ``make coverage`` has not been run again since. The row of
kme_search.v was measured before the context reservation, the current tile
reads and the finished searches moved into kme_search_query.v,
kme_search_cur.v and kme_search_finish.v, so it also counts their lines.

==========================  ==========  ========  ==========  ========
File                             Lines    Line %    Branches  Branch %
==========================  ==========  ========  ==========  ========
kme_ctu_walk.v                     4/4     100.0         8/8     100.0
kme_cur_buf.v                    12/12     100.0       34/34     100.0
kme_fetch.v                        6/6     100.0       16/16     100.0
kme_fetch_ar.v                   13/13     100.0       34/34     100.0
kme_fetch_band.v                 20/20     100.0       58/58     100.0
kme_fetch_cur.v                  14/14     100.0       44/44     100.0
kme_fetch_field.v                14/14     100.0       23/24      95.8
kme_fetch_rd.v                   12/12     100.0       40/40     100.0
kme_job_ctrl.v                   16/16     100.0       56/56     100.0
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
Total                          388/388     100.0     883/884      99.9
==========================  ==========  ========  ==========  ========

Points that no run reaches are either reached by a new row or listed in
``dv/coverage/exclusions.txt`` by file, line, point and reason. Excluded
points are removed from the figures, and the run fails on an exclusion that
matches no point. A random start can take a default arm once before the first
reset, so an excluded point that is hit is shown in the exclusion summary but
does not fail the run. The same effect counts the default arm of the job
control state (``rtl/kme_job_ctrl.v`` line 365) as hit, because only
``top_storm_random_init`` reaches it. The exclusions are listed below.

====================  ====  ===================================================
File                  Line  Reason
====================  ====  ===================================================
kme_fetch_cur.v       353   Default arm of the state case. All eight encodings
                            of the three-bit state are named states.
kme_fetch_band.v      435   Default arm of the state case. Encodings 14 and 15
                            are never assigned and the state is reset.
====================  ====  ===================================================

The halt arm of the sum state of the field writer (``rtl/kme_fetch_field.v``
line 179) was reached by no row, because a stop must arrive in the one cycle
after a field beat is taken. The unit row ``fetch_stop_field_sum`` repeats
``fetch_stop_fields`` with the stop at cycle 292, which reaches it. Since
release 1.1 that stop no longer reaches the halt arm of the address state
(line 184), and the row ``fetch_stop_field_addr`` puts the stop one cycle
later, at cycle 293, which does. A coverage run of the fetch unit list alone
(``run_coverage.py`` with ``dv/tests/unit_fetch.list``) hits all 24 branch
points of ``kme_fetch_field.v``.

``make coverage``, which continuous integration runs, leaves out the search
unit list, and ``make coverage-full`` runs every list. The other lists reach
every point without it, as the table shows. The search bench is compiled
unoptimized because Verilator inlines each call of its module tasks into one
function, which gcc did not finish optimizing in ten minutes of processor
time. Unoptimized, the 89 search rows took 3 to 238 s of processor time
each and 2,775 s in all, against 2,636 s for the 134 top-level rows that
report their time. Every search row passes in Verilator, and the figures
with the search list added are the same.

In every other bench only the code that runs each cycle is compiled with
``-O1``. The cold code (constructors and the coverage set-up
function, which holds one call per point) is compiled with ``-O0``, because
gcc spends minutes on that function at ``-O1`` in the larger benches.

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
