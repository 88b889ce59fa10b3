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
     - The fetch unit test with field reads and writes at partial widths, and
       the top-level pred_hd (1280x720) and field_inplace (1928x128, 200x136,
       72x200 at the smallest field pitch) scenarios, whose memory model fails
       on any access outside a field's rows.
   * - A large early-exit threshold ends searches after the predictor round
       with only the early flag, breaking the small-diamond invariant.
     - Medium
     - A search that stops before convergence sets the cap flag, and the early
       flag gives the reason.
     - Search unit test with early-exit thresholds and the invariant check, and
       the top-level early scenario with thresholds that never, sometimes and
       always stop.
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
   * - The results store held 256 records of 88 bits in flops, 22.5 kbit with
       a 256-to-1 read mux, far over the 4,096 bits allowed for a flop array.
       A single-port macro cannot take a finish and a record read in one
       cycle, so moving the store to macros alone would stall the stream.
     - High
     - The store is two banks of 128 rows, each two 128x64 macros through
       ``kme_ram_sp``. Records alternate between the banks in send order, so
       consecutive reads never use one bank. A two-entry write buffer per bank
       takes a finish that meets a read of its bank, and a record is sent only
       after it has reached its bank.
     - Results unit test, whose full-rate job streams a whole CTU back to back
       while finishes arrive in bursts of four, half of them aimed at the bank
       under read, and which fails on any stream bubble behind a finished
       record. The store assertions check buffer overflow, finish order,
       bank contents and a bounded wait for every buffered finish.
   * - Job A is done and its trailer waits on a stalled stream. Software
       writes ABORT and then submits job C. The held abort acted when A's
       trailer was sent and flushed C, although C was submitted after the
       abort.
     - Medium
     - An abort or error owns the jobs queued in the cycle that it is
       accepted. A held abort keeps its own count, the queue level less the
       jobs of the drain under way, and flushes only those. Later jobs stay
       queued and the first starts once the flushed trailers are sent.
     - Job control unit test: a stalled done trailer then abort and submit,
       with and without a queued job, an abort held during a drain and during
       a stalled drain trailer then submit, and an error then submit. Its
       random runs check that every job queued at an abort or error is flushed
       and every later job starts. The job control assertions bound the held
       scope by the queue.
   * - The window test of a candidate in the search context was split by the
       formatter into one ``$signed(`` call per line and no longer read as a
       comparison.
     - Low
     - Every such comparison is a named wire whose formatted line reads as
       written. No other RTL file had the pattern.
     - Lint and the search unit tests, which run the same comparisons.
   * - The README said that the throughput and traffic targets are set for
       10-bit samples. The requirements name no bit depth, so the targets hold
       at 8 and at 10 bits.
     - Low
     - The README states both, and the throughput tests run at both depths.
     - Top-level throughput scenarios at 8 and 10 bits on each generator.
   * - Synthesis at 3.0 ns showed the issue grant of a context, through the
       round-robin pick, the stream and neighborhood selects and the window's
       row and word address logic, reaching the 32 window macro address pins
       in one cycle (34 cells, -2,171 ps before buffering). The job entry's
       block bits and the operand select fed the SAD difference stage
       directly (23 cells, fanout 254).
     - High
     - The window and the current CTU buffer register each accepted read at
       their input and address the banks from that register, so the
       read/write choice is a registered decision and both read latencies are
       3 cycles. The issue stage registers the selected operands before the
       SAD array, the reuse select moves one cycle later to stay aligned, and
       the block mode is decoded into registers at job_clear. The loop from
       issue to the best-cost update grows from 9 to 11 cycles, inside the
       12-cycle bound.
     - Synthesis summary. Window, current CTU buffer, SAD and search unit
       tests with their latency constants taken from the shared defines, the
       search checker's issue-to-result and operand-latency assertions, and
       the top-level CIF and throughput tests, which stay bit-exact.
   * - Synthesis at 3.0 ns left 11 ps of estimated slack, and all ten worst
       paths ran from the stop register and from ``m_axi_arready`` through
       the read limit and free ID checks, the AR grant and each requester's
       grant into its 40-bit next-address adder (44 cells, fanout 55, -370 ps
       from ``m_axi_arready`` before buffering).
     - High
     - The AR unit grants from registered state alone, a registered issue
       flag for the read limit and free IDs and an empty skid register
       behind the AR register, with halt as the last gate. Each requester
       keeps its next read address one read ahead in a register, so a grant
       only selects between registers. A halt drops a read held in the skid
       register. The read rate is unchanged.
     - Synthesis summary. Fetch unit tests, with four rows that stop or fail
       a job while slow AR acceptance and short latency keep the skid
       register in use, the AR checker's grant, issue flag and skid
       assertions, the requesters' next-address assertions, the rate rows,
       and the top-level CIF, throughput and SLVERR tests.
