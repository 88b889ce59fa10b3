================================================
Kiang-ME Motion Estimation Engine: Design Review
================================================

.. sectnum::

Findings
========

The architecture plan was reviewed before design work by reviewers who had no
part in it, with only the requirements and the plan to work from. A second
reading of the plan later added one case. Each finding is listed below with the
failing case, its severity, the fix now in the design, and the test or run that
covers it. Where the covering test belongs to a feature that is not built yet,
the row says so.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 24 8 34 34

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An aligned read at +RX in the last CTU of a row (3840 wide, RX 64,
       origin 3888) also read the next word, which is never fetched, so the
       guard held the read and the row never finished.
     - High
     - A read uses word x/16 + 1 only when x mod 16 is not zero, and the guard
       checks only the words a read uses. Neighborhood loads are clipped to the
       window's words.
     - Window unit test (aligned reads at the last resident word), the window
       hazard assertions, and the top-level wide, tiny and edge_mv scenarios,
       which put best vectors at plus and minus RX in the first and last CTU of
       rows whose widths are and are not multiples of 64.
   * - Sixteen reads in flight of 4-beat bursts give about 10 bytes per cycle,
       so a CTU of two 10-bit references takes about 4,100 cycles.
     - High
     - Up to 32 reads in flight, lowered by the read limit register. The
       256-column ring is kept.
     - The fetch unit test prints the stripe rate at 32 reads and 200 cycles of
       latency. The full throughput target needs two references and 10-bit
       samples, which are not built yet.
   * - With one ID per stream, reads wait behind older reads of the same ID, and
       the effective latency rises to about 256 cycles.
     - High
     - Every read in flight has its own ID, which indexes its destination, so
       bursts complete in any order and their beats can interleave.
     - Every fetch unit test and top-level test runs a memory model that
       completes IDs out of order and interleaves their beats.
   * - A one-CTU results store lets CTU k+1 overwrite CTU k's entries before the
       field write has read them.
     - High
     - The store holds two CTUs, and a half is freed only after its records
       are sent.
     - Results unit test (allocation blocks while both halves are held) and
       the store assertions. The field write that reads the store is not built
       yet.
   * - Field reads and writes of partial CTUs fall outside the field (1280x720
       has 45 unit rows, the last CTU row covers 48).
     - High
     - Only units whose top-left sample lies inside the picture are read or
       written, with WSTRB masking past the right edge.
     - Not built yet. The rule is in the interface specification, and the test
       plan has 1280x720 and 1928-wide runs with guard regions around the
       field.
   * - A large early-exit threshold ends searches after the predictor round
       with only the early flag, breaking the small-diamond invariant.
     - Medium
     - A search that stops before convergence sets the cap flag, and the early
       flag gives the reason.
     - Search unit test with early-exit thresholds and the invariant check. The
       submit check rejects a non-zero threshold until the top-level tests
       cover it.
   * - Job A fails, the queue is flushed, and queued job B never sends a
       trailer. An abort in A's completion cycle had no outcome.
     - Medium
     - Every accepted job ends with exactly one trailer, flushed jobs included.
       An abort in the completion cycle leaves the job done and flushes the
       queued jobs.
     - Job control unit test and the top-level abort and SLVERR scenarios with
       a job queued.
   * - Abort with reads in flight and an immediate submit let the old job's
       late bursts land in the new job's ring.
     - Medium
     - Abort takes the error drain. Nothing new is issued, every transaction
       completes, returned data is dropped, and the trailer follows the drain.
     - Top-level abort scenario followed by a bit-exact job, and the fetch unit
       test with job_stop in mid-job.
   * - A checker reading "raster order" as picture raster fails on every
       picture with blocks smaller than 64x64.
     - Low
     - The order is CTU raster, then block raster inside the CTU, then
       reference, and the interface specification gives the reason.
     - The record-order check of every top-level test.
   * - Four contexts in 4-point small rounds keep the array busy only about 55
       percent of the time, so the 8x8 estimate rises to about 6,100 cycles per
       CTU.
     - Low
     - The budget uses 6,100 cycles, inside the 10,880 target.
     - The search unit test prints the array use. The 8x8 measurement needs
       8x8 blocks, which are not built yet.
   * - At 1928 wide the last CTU's window reaches column 2047, past the W+63 the
       plan gave the ring.
     - Medium
     - The ring covers x up to the last CTU's x0 + 63 + RX and y up to the last
       row's y0 + 63 + RY, filled by replication.
     - Fetch unit test at 1928x128 and the top-level 1928-wide runs at RX 64.
   * - A submit made while an aborted or failed job drains could run, be
       flushed or wait forever, depending on when the flush happens.
     - Medium
     - An abort or error flushes only the jobs queued when it is accepted.
       Later submits stay queued, and the first starts once the last flushed
       trailer is sent.
     - Job control unit test and the top-level abort, abort_sweep and
       abort_held scenarios, which submit during and after an abort drain.
