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
exist so far. The other benches and rows below are planned and have not run.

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
unit_fetch_reduce     The reducing current path against an independent
                      reduction, with random read latency, out-of-order bursts
                      and interleaved beats, widths 1928, 3840 and 4096, odd
                      heights, 10-bit rows that meet a 4 KB boundary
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
unit_la_write         Built, 26 rows, all pass (below)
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
flags a W beat that has no address yet, a burst that crosses 4 KB, any byte
outside the write sets, a byte written twice and a new address after a stop
or an error. Expected bytes are computed in the bench from the slot contents
and map beats that it supplies, with the formulas of the interface document,
and a job that ends done must have written every byte of its sets. After a
stop or an error each written byte must hold its final value, and the error
report must name the failing burst's address, kind and response. The bound
checker ``kme_la_write_sva`` adds the stable payloads, the fixed AW fields,
the write limit, W after AW, wlast, the write sets by strobe, the summary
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
la_write_rate_8, _10      1920x128 with every channel ready, write rate
========================  =====================================================

Top-Level Tests
===============

The top-level bench runs chains of jobs in which each job's lowres output is a
later job's reference, on the integer engine's memory model with random read
and write latency and SLVERR on either. It compares every written byte with
the model. The memory model flags a write outside the job's write sets, a byte
written twice, a burst that crosses a 4 KB boundary, a W beat before its AW,
and a read outside the pictures. Each entry is also checked by independent
computations: the SAD at its vector from the lowres pictures, the intra cost
as the minimum of four directly computed predictions, and one entry per
block. The planned scenarios are listed below.

====================  =========================================================
Scenario              Checks
====================  =========================================================
chain                 Chains of four jobs with 0, 1 and 2 references at 8 and 10
                      bits, 352x288, 1280x720 and 1928x1080
wide                  W 1928, whose WL is rounded up from 964
odd                   An odd height, so the last lowres row is replicated
tiny                  The minimum 128x128 picture
flat                  A flat picture where every cost ties
white                 Every sample at 1023
slverr_write          A write error on a lowres row, a map row and the summary
slverr_read           A read error in mid-stripe of a reference and of the
                      current picture
abort_summary         An abort with the summary outstanding, and one in the
                      cycle of its response
reset                 Reset in mid-traffic, with an access in the first cycle
                      after it
perf                  Cycles per lowres CTU and read traffic at 3840x512 against
                      the targets, at 8 and 10 bits
====================  =========================================================

Review Findings
===============

One test is planned for each finding of the lookahead engine's design review,
as listed below.

=======================================  ============================================
Finding                                  Test
=======================================  ============================================
Intra results and jobs with no           A job with no reference and one with two
reference outside the results halves     references, each of at least six CTUs, under
                                         write backpressure, entry by entry
W beats ahead of their AW left behind    Write limit 1 with W backpressure, and a
by a drain                               read error, a write error and an abort each
                                         while an AW waits, then a new job byte exact
Misaligned summary and 10-bit current    Each misaligned summary address at submit,
rows across 4 KB                         and 10-bit jobs whose rows meet a 4 KB
                                         boundary under the memory model's check
Search budget                            The perf rows at 8 and 10 bits
Intra line buffer left unused            The intra cases at each CTU and picture edge
                                         against the model and a direct computation
=======================================  ============================================
