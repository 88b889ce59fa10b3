=============================================
Kiang-ME Lookahead Engine: Test Plan
=============================================

.. sectnum::

Approach
========

The lookahead engine is verified against a C reference model
(``dv/la_model``), written from the Kiang-ME Lookahead Engine: Interface
document alone. The model takes the full-resolution picture, the lowres
references and the job parameters, and returns the lowres picture, every
cost-map entry and the summary. Its search runs the integer engine's model
(``dv/model``) on the lowres pictures, so the search is bit-exact with the
integer engine's rules by construction. Only the model, its self-test
and the unit benches of the register unit, the results unit and the writer
exist so far, with the top-level testbench. Every top-level row passes on the
design in make test-la, and the other benches below are planned.

Model Self-Test
===============

``make model-test`` builds the self-test with ``-O2`` and runs it. It
computes every expected value inside the test, in a different way from the
model, and compares 118 values or groups of values, all of which pass. The
checks are listed below.

==================  ===========================================================
Group               Checks
==================  ===========================================================
Submit rules        Each size, reference, window and cap rule on both sides of
                    its limit, and the register header's lowres size macros
Layouts             One entry and one summary against byte images written out in
                    the test, and every entry and summary of every job decoded
                    with the register header's fields
Reduction           Every lowres sample of four sizes at 8 and 10 bits against
                    the formula with clamped reads, and the columns 964 to 967
                    of a 1928-wide picture against column 1927 alone
Intra cases         All four SADs of twelve chosen blocks against HEVC's
                    reference sample process over 33 samples with availability
                    by coding order: each picture edge, the block with no
                    neighbor (512 at 10 bits), the below-left of a CTU's bottom
                    block row and the above-right of its right block column,
                    each shown to change a SAD when the rule is dropped, the
                    line buffer and left column cases and a partial block row.
                    Then all four SADs of every block of a 256x261 picture
Intra modes         Pictures on which DC (a flat tie), horizontal, vertical and
                    planar each win on every interior block
Best choice         Flat pictures where all three tie (reference 0 wins),
                    reference 1 ties intra (reference 1 wins), both references
                    cost more, and a nonzero T[0] makes intra win
Search              Every entry's cost against the SAD at its vector from the
                    test's own lowres pictures plus the vector cost with the
                    predicted vector from the map's neighbors, vectors inside
                    the window, a motion of (6, -4) found on every interior
                    block, EDGE set by a motion of 12 against RX 8, CAP and
                    EARLY with a cap of 2 and an early threshold
Jobs                No reference, one and two references, spatial predictors
                    off, a 1928x131 picture, the minimum 128x128 picture, every
                    sample at 1023, and a 4096x2304 job at 10 bits with every
                    table entry at 65,535 whose reference sums pass 2^32
Flat interface      Every lowres sample, entry word, summary word and intra SAD
                    of the DPI functions against the struct interface, and a
                    reference of the wrong size refused
==================  ===========================================================

Unit Tests
==========

The planned unit benches are listed below. The reused units keep their own
lists, which run unchanged with the default parameters.

====================  =========================================================
List                  Checks
====================  =========================================================
unit_la_regs          Every register and reset value, strobes, W1C against an
                      event in one cycle, every submit rule on both sides of its
                      limit (the summary address at each offset 0x010 to 0x01F
                      within 32 bytes), the lowres size in the job word
unit_la_fetch_reduce  The reducing current path against an independent
                      reduction, with random read latency, out-of-order bursts
                      and interleaved beats, widths 1928, 3840 and 4096, odd
                      heights, 10-bit rows that meet a 4 KB boundary, a read
                      error in mid-CTU, and a job with no reference
unit_cur_buf_share    Three consumers with random request patterns, the grant
                      bound, a slot freed only after its last release
unit_la_intra         Every block against an independent computation, on
                      random, patterned, flat, two-level and all-maximum
                      pictures at 8 and 10 bits: the one-CTU picture, right
                      edges with WL not a multiple of 64, bottoms with HL not
                      a multiple of 8 or 64, both availability exceptions
                      (counted), random grant, half and result delays,
                      job_stop and reset at random points, each followed by a
                      whole job, a random start state, and the cycles per
                      interior CTU
unit_la_results       Search and intra results in any order and timing, the
                      search's back to back and never held, random writer
                      readiness, 0, 1 and 2 references, WL not a multiple of
                      64 and HL not a multiple of 8, ties between all three
                      costs, every beat, entry and the summary against an
                      independent computation, no CTU allocated while two are
                      held, the summary held until job_clear, job_stop with
                      an offer waiting and a reset in mid-job
unit_la_write         Built, 31 rows, all pass (below)
====================  =========================================================

Writer Unit Bench
=================

The writer's bench (``dv/unit/la_write``) models the current buffer, the
results unit and memory. The buffer model fills slot k mod 4 with CTU k,
frees it only once the writer and the two other consumers have released it
(the others after a random delay of up to ``other_max`` cycles), and flags a
read of an empty or released slot. Tiles return in order 3 to 5 cycles after
a random grant. The results model offers each CTU's map rows in walk order
after its slot has been filled, with random gaps, then the summary, and
raises ``rd_idle`` at a random time after the last fill. Every sample and map
beat is drawn from a hash of the job, the CTU and the position.

The memory model varies AW, W and B readiness and the response latency, and
flags a W beat of a burst whose ``AWVALID`` has not been raised, a burst that crosses 4 KB, any byte
outside the write sets, a byte written twice and a new address after a stop
or an error. Expected bytes are computed in the bench from the slot contents
and map beats that it supplies, with the formulas of the interface document,
and a job that ends done must have written every byte of its sets. After a
stop or an error each written byte must hold its final value, and a job
with failed responses must give exactly one error report, which names the
address, kind and response of the first burst that the model failed. The bound
checker ``kme_la_write_sva`` adds the stable payloads, the fixed AW fields,
the write limit counted from ``AWVALID``, W only after ``AWVALID``, wlast, the write sets by strobe, the summary
after every response, done after the summary's OKAY response, one error per
job and the FIFO depths. The rows are listed below. Every row with a stop or
an error runs a second job that must end done and byte exact.

========================  =====================================================
Row                       Case
========================  =====================================================
la_write_basic_8, _10     200x70, random readiness, two jobs
la_write_random_8, _10    Wide response latency (1 to 300), write limits 32
                          and 5, slow AW and W
la_write_narrow_8, _10    WL 232 and 104, so the last CTU is 40 samples wide
                          and its last beat is short
la_write_min_64           The smallest lowres picture, three jobs
la_write_4kb_10           10-bit rows with a pitch of 4,224 bytes, so rows
                          start at every 128-byte offset of a page
la_write_4kb_wide_10      WL 968 at a base of 0xF80, rows meeting 4 KB
la_write_limit1_wbp       Write limit 1 with W ready 20 % of cycles
la_write_slot_late        30 CTUs whose slots the other consumers release up to
                          3,000 cycles after the writer
la_write_slverr_*         SLVERR on a lowres row, a map row and the summary,
                          and on a lowres row with limit 2 while an AW waits
la_write_slverr_onward    SLVERR on the sixth map burst and every later burst
                          at limit 8, so several failed responses of the job
                          arrive in the drain
la_write_stop_aw_wait*    job_stop while an AW is held waiting, limit 1 with W
                          backpressure, and limit 4
la_write_stop_summary     job_stop after the summary's address, before its
                          response
la_write_stop_random      job_stop at cycle 1,700 of a 10-bit job
la_write_reset_8, _10     Reset of one to three cycles in mid-job with bursts
                          awaiting responses, and the next job started in the
                          first cycle after it
la_write_mix_s31 to _s33  Mixed sizes, depths, limits (3, 7, 16), gaps and
                          latencies, two or three jobs each
la_write_aw_after_w_*     ``awready`` only in cycles with ``wvalid`` high: a
                          job at 8 and at 10 bits, a stop and a write error
                          while an AW waits
la_write_rate_8, _10      1920x128 with every channel ready, write rate
========================  =====================================================

Top-Level Tests
===============

Testbench
---------

The top-level testbench (``dv/la_tb``, top ``tb_la_top``) drives the register
port through the integer engine's AXI4-Lite driver, with every offset, field
and code taken by name from the register header ``sw/kme_la_regs.h``. A
memory model serves the AXI4 manager port. Each job's expectation comes from
the model over DPI when the job is submitted, and the job's pictures, the
earlier contents of its write sets (random bytes) and, for a reference that
no earlier job of the row wrote, the model's lowres picture are placed in
memory then. Picture rows carry random bytes past their last sample, and the
unused bits of 10-bit containers are random in every picture that the bench
writes. Lowres pictures share one pitch in each row, because ``REF_PITCH``
serves both references.

The memory model behaves as listed below.

==================  ==========================================================
Channel             Behavior
==================  ==========================================================
AR, R               Latency drawn per burst (``+lat_min``, ``+lat_max``), beats
                    of all due bursts interleaved at random across IDs, random
                    ``arready`` and ``rvalid``
AW, W, B            Random ``awready`` and ``wready``, each response after a
                    random delay and shown with random ``bvalid``, in order.
                    With ``+aw_after_w``, ``awready`` only in cycles with
                    ``wvalid`` high, or once every W beat of the waiting
                    burst has been taken
Held errors         The failing R beat, alone or with a failing B response,
                    held and then released in one cycle at a quiet R channel
SLVERR              On the nth read burst of one source (current picture,
                    reference 0 or 1) at a chosen beat, optionally only a burst
                    accepted while an AW waits, or on the nth write burst of one
                    set (lowres, map, summary)
==================  ==========================================================

The memory model fails a row at the first breach of the rules below.

==================  ==========================================================
Rule                Check
==================  ==========================================================
Reads               Inside the current picture or a reference of a job not yet
                    ended, up to the 32-byte word of each row's last sample,
                    INCR of 32-byte beats, fixed cache, prot, lock and qos, no
                    ID reused in flight, no more in flight than the read limit,
                    current rows in 128-byte aligned bursts of at most 128 bytes
Writes              Inside the write sets, ``awid`` 0, each burst at the start
                    and of the length that the burst rules give, ``wstrb``
                    exactly the set's bytes, ``wlast`` on the last beat, no
                    byte written twice, no more open than the write limit
4 KB                No read or write burst crosses a 4 KB boundary
W before AWVALID    A W beat of a burst whose ``AWVALID`` has not been
                    raised, or past the length of the waiting burst
After a read error  No new AR or AW of the failing job later than two cycles
                    after the failing R handshake
Summary             Its address sent with no read in flight and no earlier
                    write open, and the job done at its OKAY response with
                    nothing open
Order               No job moves memory before the job ahead of it has ended
Handshakes          Payload stable while valid and not ready, R and B taken
                    within 2,000 cycles, no unknown valid or ready
Reset               Every valid and ready output low from the second reset
                    cycle, and ``irq`` low
==================  ==========================================================

When a job is done, the scoreboard compares every byte of its lowres, map and
summary sets with the model, checks that exactly the bytes of the sets were
written, and then checks the written memory against computations of its own,
listed below. A job that ends in error or abort is checked against the
memory rules of the interface: each lowres and map byte holds its earlier or
its final value except the bytes of the failing write, and the summary bytes
are unchanged unless the summary's address was sent. After a summary write
error the lowres and map sets must be complete.

==================  ==========================================================
Check               Computation
==================  ==========================================================
Reduction           Each lowres sample against the rounded mean of its four
                    clamped input samples
Search              Each entry's cost against the SAD at its vector, with
                    clamped reference samples, plus the vector cost of the
                    median of the left, above and above-right entries' vectors,
                    and each vector inside RX and RY. A reference that the job
                    lacks reads 0xFFFFF with a zero vector and flags
Intra               The four SADs of each block from the neighbor and
                    substitution rules, the least as the cost and the lowest
                    code on a tie as the mode
Best choice         Best code and cost from the entry's own costs
Summary             Each sum, the block count and the intra block count as
                    sums over the written entries, with tag, refs and VALID
Registers           ``LAST_JOB``, ``IRQ_STATUS``, ``STATUS`` and the eight
                    ``RESULT`` words after the last job of each chain, and
                    ``ERR_ADDR`` and ``ERR_INFO`` after each error
==================  ==========================================================

Rows
----

The rows of ``dv/tests/la_top.list`` are listed below. ``make test`` and
``make test-la`` run them. A chain of n jobs gives job i min(i, 2)
references, the lowres outputs of jobs i - 1 and i - 2, and its third job
runs with SPATIAL clear. Chains of clip frames pan by two columns and one row
a frame.

=============================  ==================================================
Row                            Scenario
=============================  ==================================================
la_chain_cif_8                 Four jobs, 352x288 testsrc2, 8 bits
la_chain_cif_10                Four jobs, 352x288 mandelbrot, 10 bits
la_chain_hd_8                  Three jobs, 1280x720 testsrc2
la_chain_noise_random          Four jobs of noise with random RX, RY, CAP, early
                               threshold, SPATIAL and read and write limits
la_chain_smooth_random_10      The same with smooth moving noise at 10 bits
la_chain_slow_memory           Read latency 200 to 900 cycles, ``rvalid`` 40 %
                               and ``arready`` 30 %
la_wide_10                     W 1928, whose WL 968 is rounded up from 964
la_odd                         352x261, an odd height with a partial block row
la_tiny                        The minimum 128x128 picture
la_flat                        A flat picture where every cost ties
la_white                       Every sample at 1023
la_slverr_write_lowres         A write error on a lowres row, then a job that
                               reads the first job's output
la_slverr_write_map            The same on a map row
la_slverr_write_summary        The same on the summary
la_slverr_read_cur             A read error on the 150th current picture burst
la_slverr_read_ref0            A read error in mid-stripe of reference 0
la_slverr_read_ref1            The same of reference 1, at 10 bits
la_abort_summary               An abort with the summary's response held, then
                               a job, an abort once it is done and another job
la_abort_flush                 An abort with one job queued, which is flushed,
                               and a submit during the drain that runs after it
la_reset                       Reset in mid-traffic with a job queued, a read
                               and a write of the register port in the first
                               cycle after it, reset values, then two jobs
la_queue                       Three jobs submitted back to back, a fourth that
                               overflows, and every parameter register written
                               while they run and wait
la_submit                      Each of the 31 misaligned summary addresses, REFS
                               3 and a width that is not a multiple of 8 refused,
                               then a job
la_aw_after_w_tiny_8,          ``awready`` only in cycles with ``wvalid`` high,
la_aw_after_w_chain_10         on one 128x128 job and on three 10-bit jobs
la_aw_after_w_abort, _read_    The stop rows of the review findings with two
error, _write_error            references against that subordinate
la_error_pair                  SLVERR on a read beat and DECERR on a write
                               response in one cycle, the read captured
la_abort_after_read_error      An abort accepted in the cycle after a failing R
                               handshake, held, with the job ending in error
la_submit_at_read_error        A submit accepted in the cycle of a failing R
                               handshake, which runs after the drain
la_review_*                    The review findings (section Review Findings)
la_perf_8, la_perf_10          The throughput rows (section Throughput)
=============================  ==================================================

Throughput
----------

The throughput rows run one 3840x512 job (lowres 1920x256, four lowres CTU
rows of 30 CTUs) with two references, RX 64, RY 32 and CAP 16, on frame 2 of
the testsrc2 clip, with the model's lowres pictures of frames 1 and 0 as
references. The memory has the integer engine's throughput conditions: read
latency uniform from 100 to 300 cycles, ``arready`` 80 % and ``rvalid``
85 %, and on the write side ``awready`` and ``wready`` 80 %, ``bvalid`` 85 %
and response delays up to 60 cycles. The figures are printed as ``FIGURE``
lines and checked against the targets below.

=====================  ===================================================  ========
Figure                 Measure                                              Target
=====================  ===================================================  ========
Cycles per lowres CTU  Cycles from the last write of lowres CTU row 0 to    10,880
                       the last write of row 2, over the 60 CTUs of rows
                       1 and 2
Read traffic           Read bytes of the job over the ideal: the current    1.15
                       picture once and, per lowres CTU row, each
                       reference row from 64r - RY to 64r + 63 + RY inside
                       the picture, rows in whole 32-byte beats
Write traffic          Strobed bytes written against the write sets, each   equal
                       byte once
=====================  ===================================================  ========

make test-la measured 2,861 cycles per lowres CTU at 8 bits and 3,667 at 10
bits, read traffic of 1.016 and 1.008, and write traffic equal to the write
sets at both depths (la_perf_8, la_perf_10).

Review Findings
===============

One test covers each finding of the lookahead engine's design review, as
listed below.

=======================================  ============================================
Finding                                  Test
=======================================  ============================================
Intra results and jobs with no           la_review_results_halves: a job with no
reference outside the results halves     reference, one with one and one with two,
                                         each of nine lowres CTUs, under write
                                         backpressure (``awready`` 15 %, ``wready``
                                         20 %, ``bvalid`` 30 %), byte by byte
W beats ahead of their AW left behind    la_review_drain_abort, la_review_drain_read_error
by a drain                               and la_review_drain_write_error: write limit
                                         1 with ``wready`` 25 % and ``awready``
                                         30 %, an abort and a read error each while
                                         an AW waits (held for 400 cycles), and a
                                         write error, then a new job byte by byte
Misaligned summary and 10-bit current    la_submit (each misaligned summary address)
rows across 4 KB                         and la_review_rows_4k_10: 1928-wide 10-bit
                                         jobs whose current rows start 128 bytes
                                         short of a 4 KB page, with a pitch of 3,968
                                         bytes, under the memory model's check
Search budget                            la_perf_8 and la_perf_10
Intra line buffer left unused            la_review_intra_edges: 264x200 pictures
                                         (lowres 136x100, partial CTUs and a partial
                                         block row), every block's intra cost
                                         against the model and a direct computation
=======================================  ============================================

With a write limit of 1 an AW cannot wait while an earlier write awaits its
response, so the write error of la_review_drain_write_error falls on a burst
whose response is awaited, not while an AW waits.
