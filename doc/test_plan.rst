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
                  error, abort while idle, CTU walk order and flags
Fetch engine      Sizes 64x64 to 4096 wide, partial CTUs, windows 8 to 64,
                  read limits 1 to 32, two references, backpressure, SLVERR on
                  each stream, stop, stripe rate at 200 cycles of latency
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
                  use
Results           Random completion order, backpressure, half allocation,
                  trailers of every status, drop after a gap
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
reject                     Each submit rule, CFG_ERR and OVERFLOW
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
abort_held                 Aborts held behind a done trailer or a drain
=========================  ==================================================

Cases Not Built Yet
===================

The cases below belong to features that the submit check still rejects. They
join the lists when the features land.

* Field reads and writes of partial CTUs (1280x720, 1928 wide) with guard
  regions around both fields, and a field read and written in place.
* Early exit at the top level with the small-diamond invariant.
* The 8x8 throughput measurement and the 16x16 throughput and traffic
  measurement with two references and 10-bit samples at 3840 wide.
* All samples at 1023 with 64x64 blocks.
* Spatial and co-located predictors, including predictors outside the window.
