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
the row says so. The rows after the plan's findings come from later
verification work on the built design.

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
       Mutant rows 35 (CTU readiness against the guard's mid and the last word
       the CTU uses) and 93 (zero samples of an unused word) are killed. The
       ring_hazard proof shows that a bank read of a used word finds the word
       and band it was granted for. The cg_ctu right and corner bins and the
       cg_window cp_rx.max bin are hit.
   * - Sixteen reads in flight of 4-beat bursts give about 10 bytes per cycle,
       so a CTU of two 10-bit references takes about 4,100 cycles.
     - High
     - Up to 32 reads in flight, lowered by the read limit register. The
       256-column ring is kept.
     - The fetch unit test prints the stripe rate at 32 reads and 200 cycles of
       latency. The full throughput target needs two references and 10-bit
       samples, which are not built yet.
       Both are now built, and the cg_job bins of two references at 10 bits are
       hit at every block size. Mutant row 43 (the read limit and free ID
       check) is killed.
   * - With one ID per stream, reads wait behind older reads of the same ID, and
       the effective latency rises to about 256 cycles.
     - High
     - Every read in flight has its own ID, which indexes its destination, so
       bursts complete in any order and their beats can interleave.
     - Every fetch unit test and top-level test runs a memory model that
       completes IDs out of order and interleaves their beats.
       Mutant rows 27 (an ID returned to the free list) and 33 (the destination
       of a beat taken from its ID) are killed.
   * - A one-CTU results store lets CTU k+1 overwrite CTU k's entries before the
       field write has read them.
     - High
     - The store holds two CTUs, and a half is freed only after its records
       are sent.
     - Results unit test (allocation blocks while both halves are held) and
       the store assertions. The field write that reads the store is not built
       yet.
       Mutant rows 28 (the first half of a job) and 39 (the CTU handshake that
       takes a free half) are killed. The cg_stall bins are hit.
   * - Field reads and writes of partial CTUs fall outside the field (1280x720
       has 45 unit rows, the last CTU row covers 48).
     - High
     - Only units whose top-left sample lies inside the picture are read or
       written, with WSTRB masking past the right edge.
     - The fetch unit test with field reads and writes at partial widths, and
       the top-level pred_hd (1280x720) and field_inplace (1928x128, 200x136,
       72x200 at the smallest field pitch) scenarios, whose memory model fails
       on any access outside a field's rows.
       The cg_ctu right, bottom and corner bins and the cg_slverr field_read
       and field_write bins are hit. No mutant row lies on the lines that clip
       the units.
   * - A large early-exit threshold ends searches after the predictor round
       with only the early flag, breaking the small-diamond invariant.
     - Medium
     - A search that stops before convergence sets the cap flag, and the early
       flag gives the reason.
     - Search unit test with early-exit thresholds and the invariant check, and
       the top-level early scenario with thresholds that never, sometimes and
       always stop.
       The cg_flags bins of the cap and early flags are hit at every block
       size.
   * - Job A fails, the queue is flushed, and queued job B never sends a
       trailer. An abort in A's completion cycle had no outcome.
     - Medium
     - Every accepted job ends with exactly one trailer, flushed jobs included.
       An abort in the completion cycle leaves the job done and flushes the
       queued jobs.
     - Job control unit test and the top-level abort and SLVERR scenarios with
       a job queued.
       Mutant rows 63 (the trailer command cleared when it is taken) and 64 (the
       queue level) are killed. Every cg_stop and cg_queue bin is hit.
   * - Abort with reads in flight and an immediate submit let the old job's
       late bursts land in the new job's ring.
     - Medium
     - Abort takes the error drain. Nothing new is issued, every transaction
       completes, returned data is dropped, and the trailer follows the drain.
     - Top-level abort scenario followed by a bit-exact job, and the fetch unit
       test with job_stop in mid-job.
       Mutant rows 57 (the error halt cleared at job_clear) and 60 (no slot
       fill after a halt) are killed. The cg_stop bins of an abort in each
       phase are hit.
   * - A checker reading "raster order" as picture raster fails on every
       picture with blocks smaller than 64x64.
     - Low
     - The order is CTU raster, then block raster inside the CTU, then
       reference, and the interface specification gives the reason.
     - The record-order check of every top-level test.
       The cg_flags block bins show records of every block size sent under
       this check.
   * - Four contexts in 4-point small rounds keep the array busy only about 55
       percent of the time, so the 8x8 estimate rises to about 6,100 cycles per
       CTU.
     - Low
     - The budget uses 6,100 cycles, inside the 10,880 target.
     - The search unit test prints the array use. The 8x8 measurement needs
       8x8 blocks, which are not built yet.
       8x8 blocks are now built and the rows top_throughput_b8_* measure the
       cycles per CTU against the target. The search_contexts proof shows that
       each search is taken by exactly one of the four contexts and reported
       within 3 cycles of its end. The search_bound proof bounds a search at
       66 + 78 x CAP cycles from dispatch for 8x8 and 16x16 blocks and
       351 + 534 x CAP for 32x32 and 64x64 blocks, counting the cycles in
       which every read port is ready.
   * - At 1928 wide the last CTU's window reaches column 2047, past the W+63 the
       plan gave the ring.
     - Medium
     - The ring covers x up to the last CTU's x0 + 63 + RX and y up to the last
       row's y0 + 63 + RY, filled by replication.
     - Fetch unit test at 1928x128 and the top-level 1928-wide runs at RX 64.
       Mutant rows 21 (the column of each stripe, which marks the replicated
       right stripe) and 26 (the band count of the job) are killed. The
       cg_window cp_rx.max bin and the cg_ctu right and corner bins are hit.
   * - A submit made while an aborted or failed job drains could run, be
       flushed or wait forever, depending on when the flush happens.
     - Medium
     - An abort or error flushes only the jobs queued when it is accepted.
       Later submits stay queued, and the first starts once the last flushed
       trailer is sent.
     - Job control unit test and the top-level abort, abort_sweep and
       abort_held scenarios, which submit during and after an abort drain.
       Mutant row 64 (the queue level that sets the flush count) is killed.
       Every cg_queue and cg_stop bin is hit.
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
       Mutant rows 40 (the bank of a finish), 71 (a buffered finish written
       back) and 72 (a finish that meets a read is buffered) are killed. Row 49
       (the bank that starts the alternation) is waived with its reason in the
       mutant table. The cg_stall bins are hit.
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
       Mutant row 64 (the queue level that the held abort counts from) is
       killed. The cg_queue bins are hit.
   * - The window test of a candidate in the search context was split by the
       formatter into one ``$signed(`` call per line and no longer read as a
       comparison.
     - Low
     - Every such comparison is a named wire whose formatted line reads as
       written. No other RTL file had the pattern.
     - Lint and the search unit tests, which run the same comparisons.
       The cg_flags bins of the edge flag, which these comparisons set, are hit
       at every block size.
   * - The README said that the throughput and traffic targets are set for
       10-bit samples. The requirements name no bit depth, so the targets hold
       at 8 and at 10 bits.
     - Low
     - The README states both, and the throughput tests run at both depths.
     - Top-level throughput scenarios at 8 and 10 bits on each generator.
       The cg_job bins of both bit depths are hit at every block size and
       reference count.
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
       Mutant rows 13 (the window read register), 46 (the registered operand
       stage) and 56 (the buffer banks enabled from the registered read) are
       killed, and row 91 (the tag of the window read register) is proved
       equivalent from reset. Row 78 (the stream mode decoded at job_clear)
       survives, as a later row of this table describes. The search_bound
       proof assumes these latencies (tiles 3 cycles after their read, results
       10 cycles after issue) and proves the completion bound with them. Both
       netlist scenarios of make netsim pass on the synthesized netlist, and
       the equivalence check proves that netlist equal to the RTL.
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
       Mutant rows 43 (the read limit and free ID check behind the issue flag)
       and 58 (the AR register freed when its read is taken) are killed. The
       netsim_abort_restart scenario of make netsim passes on the synthesized
       netlist, and the equivalence check proves that netlist equal to the
       RTL.
   * - The window relies on a restart finding every claimed stripe landed
       and the landing FIFO empty, so that no write entry of the old band
       still waits. The guard command table of the design document states
       only that a restart comes with no claim, no land and no land held back.
       The fetch engine meets the full rule, because it restarts only when no
       stripe slot is busy.
     - Low
     - The design document still gives only the shorter rule. The full rule
       is checked by ``a_restart_landed`` of ``kme_window_sva`` in every test
       and assumed by the ring hazard proof.
     - ``a_restart_landed`` in every test, and the ring_hazard proof, whose
       assumption ``m_restart_alone`` holds the rule. Mutant row 11 (the busy
       flag of a claimed stripe, which the restart waits on) is killed.
   * - The job_clear case of the window unit test landed a stripe with only
       half of its words written, which ``a_land_filled`` rejected.
     - Low
     - A testbench fault. The case now writes the whole stripe before its
       land.
     - The window unit test with ``a_land_filled``.
   * - The point issue's round robin skipped a context whose window port was
       not ready and moved its pointer past it, and window points had strict
       priority over neighborhood reads on the same port. With early exit
       ending most searches after their predictor round, three contexts
       could keep a port busy with predictor points while the fourth
       context's read waited. The completion bound was proved only with each
       read assumed granted within 12 cycles, and three Verilator runs of the
       coverage list waited longer.
     - Medium (a latency bound that the design did not keep, no wrong
       result)
     - Points are granted oldest first, and a point that cannot go keeps its
       place. A point that takes a port while a read of that reference waits
       hands the port's next ready cycle to the reads. Every request now has
       a stated wait (design document, section Arbitration), and the
       completion bound covers every block size with no grant assumed
       (section Completion bound).
     - The search_bound proof, with the ports' ready free. The grant checkers
       of ``kme_search_issue_sva`` and ``a_search_bound`` for every request
       and search of every test. The top-level row top_starve_load, which
       waits up to 12 port-ready cycles for a read and fails ``a_load_wait``
       on a copy of the earlier rule, and passes with the present one.
       The throughput rows stay within their targets (README, Measured
       results).
   * - Mutant row 59 fails an assertion in every cycle, and its log grew past
       4 GB in make mutants. The runner ran out of memory, was stopped, and
       the row was counted as killed.
     - Medium (a false kill)
     - Mutant simulations stop at their 100th error, and a mutant whose test
       leaves no log is not counted as killed.
     - The full re-run of the mutant table by make mutants, in which row 59 is
       killed by the assertion itself.
   * - Mutant row 78 (reset value of the search unit's stream mode register)
       survives every test, because job_clear reloads the register before
       every job.
     - Low
     - None, as no test can observe it. A proof from reset over the search
       unit with the SAD array and reuse registers cut did not hold, because
       it compares operands that those blocks read only with their valid, and
       proofs from a start shared by both copies did not finish. The row is
       waived in the mutant table with that reason.
     - None, as the row is waived and make mutants skips it.
   * - The testsrc2 pan (top_quality_pan, make test) reaches 1.148 against the
       quality target of 1.05.
     - Missed target
     - None, listed as a known issue. A testbench check independent of the
       model shows that every co-located answer equals the field entry read
       back from memory. With the co-located predictor off from frame 2 the
       figure is 1.247, and with the spatial predictors off 1.230 (make test,
       top_quality_pan_coloc_off and top_quality_pan_spatial_off). The excess
       lies in the blocks that hold testsrc2's own animation, where the
       diamond search stops in local minima. Three pmv rules and the pmv as
       an extra predictor were tried in the model and none improved the
       figure, so the rule is unchanged. The crop moves (4, 2) and (4, 4) in
       turn, because ffmpeg rounds the row offset of a 4:2:0 source to even.
     - top_quality_pan, top_quality_pan_coloc_off and
       top_quality_pan_spatial_off, all listed as known, and the co-located
       answer check in every test with COLOC set.
   * - The abort tests never set the field write, and read errors never came
       while records were stalled, so two stop phases (abort while writing the
       field, error while draining records) were never reached.
     - Medium
     - The new scenario stop_phase (top_stop_phase, top_stop_phase_two_ref)
       aborts while a field write is open and injects SLVERR while records
       wait on a stalled stream, with one and two references.
     - The cg_stop bins, all hit, among them the cross bins abort in the
       write phase and error in the drain phase.
   * - The outside-the-window bins of the spatial predictors cannot be
       reached, because a spatial predictor is the final vector of a neighbor
       of the same job, which its own search kept inside the same window.
     - Low
     - None. The three bins are waived in the cover report with that reason.
     - The cover report, which lists the waived bins with their reason.
   * - One proof of the flat synthesized netlist against the RTL had no answer
       when it was stopped after 38 minutes (make equiv).
     - Medium
     - make equiv proves ten units and the top against their RTL modules in
       a synthesis that keeps them in place, then the flat netlist against
       that netlist.
     - make equiv, in which every unit, the top and the flat netlist are
       proved.
   * - The netlist runs cover only jobs of 16x16 blocks with one reference, no
       predictors and no field. 16,056 flops without a reset stay unknown at
       the trailer of netsim_cif_noise (make netsim), in the second reference
       window, the field path, the predictor storage, the second job queue
       entry and the write buffers of the results store.
     - Low
     - None. These registers are listed in ``dv/netsim/x_allowed.txt``, and
       every flop of a register with a reset is checked known.
     - make netsim.
   * - The routed layout of the whole engine misses hold at the fast corner.
       The first layout failed 24 endpoints by up to 5.3 ps
       (u_search.u_issue.s4_cur_reg), with a clock tree skew of 248 ps.
     - Medium
     - A hold margin of 20 ps from global routing on. One endpoint still
       fails by 0.6 ps (u_cur_buf.fifo_row_reg[4][0]). A hold repair after
       routing was not tried, and the miss is a listed known issue.
     - make pnr, which prints the hold slack of the fast corner and fails on
       it.
   * - The halt arm of the field writer's sum state (kme_fetch_field) was
       reached by no test, because a stop must arrive in the one cycle after
       a field beat is taken.
     - Low
     - The unit row fetch_stop_field_sum stops the fetch engine in that
       cycle.
     - make coverage, in which every line and branch point of the shipped
       RTL is hit or excluded with its reason.

Fractional Refinement Engine
============================

The plan of the fractional refinement engine was reviewed against the
requirements by a reviewer who had no part in it. The five findings are listed
below with the fix now in the design and the tests that cover them. The rows
after them come from building and verifying the block.

.. list-table:: Review findings of the refinement engine
   :header-rows: 1
   :widths: 24 8 34 34

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Job boundaries found by TLAST cannot recover from a reset of either
       block alone: after a refinement reset the discard through the next
       TLAST swallows a whole later integer job, and an integer reset in
       mid-job leaves no TLAST at all.
     - High
     - Beats are matched to jobs by tag. TREADY is low while no job runs, a
       running job takes only beats with its input tag and drops and counts
       the others, and software gives consecutive integer jobs different
       tags.
     - frac_tags (beats of other tags before, inside and after a job),
       frac_reset, frac_codes_a and frac_codes_b (each followed by a job that
       drops the leftover beats), sys_reset_int and sys_reset_frac (each
       engine reset alone in mid-job, then a new pair of jobs bit-exact),
       sys_tags, and the frac_input_fifo proof (TREADY low outside a running
       job).
   * - Flushed integer trailers make healthy refinement jobs fail: after an
       integer abort with a job queued, the next refinement job takes the
       queued job's flushed trailer as its first beat.
     - Medium
     - The tag rule drops that trailer unless a job with its tag runs, and a
       flushed trailer with the running job's tag ends the job as flushed
       without flushing the queue (job control's ``end_flush``).
     - frac_trailers (the queued job still runs to done), sys_int_abort and
       sys_int_abort_slow_mem (an integer abort with a job queued), and
       sys_int_error, each followed by a new pair of jobs, and the flushed-end
       case of unit_job_ctrl, unit_job_ctrl_s5 and unit_job_ctrl_s9.
   * - A reset of the refinement engine alone cannot forget reads in flight on
       a shared memory, so a late burst lands as the next job's data.
     - Medium
     - The interface document requires the engine's interconnect port to be
       reset with it. The input tolerates a TVALID withdrawn by an upstream
       reset, and the integer engine's interface states that its stream sink
       need not share its reset.
     - sys_reset_frac and sys_reset_int (reads in flight on both ports at the
       reset, each port reset with its engine, and in sys_reset_int a beat
       withdrawn by the reset), frac_withdraw (a beat withdrawn without a
       handshake under the input's checker).
   * - Fourteen-bit intermediate predictions overflow: the bright line
       [0,0,0,255,255,0,0,0] gives 20,400 at a half-sample position and the
       dark line gives -4,080.
     - Medium
     - Intermediate predictions are 17-bit signed, and the interface document
       states their ranges at 8 and 10 bits.
     - unit_frac_interp_s1, unit_frac_interp_s2 and unit_frac_interp_s3
       (both lines at every position and phase, 8 and 10 bits, uni),
       unit_frac_bi_lines (both lines at 8 and 10 bits, bi, clipped high and
       low), and the model self-test of make model-test (the bright-line bi
       sample 319 clipped to 255).
   * - Costs need 24 bits: a 64x64 block at 10 bits with every fractional
       candidate skipped reaches a SATD of 8,380,416, a uni cost of 8,511,486
       and a bi cost of 8,642,556.
     - Medium
     - Cost adders, comparators and record fields are 24 bits.
     - frac_peak (this case, the design against values written in the bench
       rather than taken from the model), unit_frac_lane_max (uni cost
       8,511,486), unit_frac_bi_max (bi cost 8,642,556), and the model
       self-test of make model-test.
   * - The plan gave no way for job control to end a running job as flushed
       while keeping the queue.
     - Medium
     - ``kme_job_ctrl`` gains ``end_flush``, below abort and error and above
       completion in priority. The integer engine connects it to zero.
     - unit_job_ctrl, unit_job_ctrl_s5 and unit_job_ctrl_s9 (flushed ends
       alone, with an abort, an error, completion and an abort during the
       drain), frac_trailers.
   * - The unclamped region origin of a tile can lie four columns left of
       extended x 0 (a vector of -64 at block x 0 with RX 64), which an
       unsigned origin wrapped.
     - High
     - The origin is carried with a sign bit before the clamp.
     - frac_seq_rate, frac_limits, and the frac_window proof.
   * - After a stopped job left the input FIFO full, TREADY rose one cycle
       late after the next frame start.
     - Low
     - The occupancy clears in the ``job_clear`` cycle.
     - unit_frac_input, unit_frac_input_s5, unit_frac_input_s9,
       unit_frac_input_s31 and unit_frac_input_s77 (the FIFO filled to 128
       records across a frame start).
   * - The integer engine's results unit forces a zero count on every flushed
       trailer, which would be wrong for a running refinement job ended by a
       flushed input trailer.
     - Low
     - The refinement engine's results unit clears its count when each
       trailer is accepted, so the running job's trailer carries its own
       count and queued jobs' flushed trailers carry zero.
     - frac_trailers, frac_results_s1, frac_results_s2 and
       frac_results_s3.
   * - Software that waits for the integer engine to become idle after a
       failure of either engine hangs, because the integer engine's remaining
       beats wait at the refinement input while no refinement job runs.
     - Medium
     - The interface document tells software to submit the next refinement
       job without waiting for the integer engine.
     - sys_int_abort, sys_frac_abort and sys_reset_frac, which follow that
       rule.
   * - The results unit's ``trl_sent`` was not gated by reset, so a trailer
       on offer with TREADY high in the first reset cycle pulsed it while the
       stream took nothing.
     - Low
     - ``trl_sent`` is gated by ``rst_n``, as ``m_axis_tvalid`` is.
     - frac_results_reset (reset in the cycle that the stream first takes a
       waiting trailer, which fails on the ungated design), and every
       frac_results row, which checks ``trl_sent`` against the stream
       handshake in every cycle.
   * - The input's TREADY was not gated by ``job_clear``, so with the input
       still open at a frame start a beat offered in the ``job_clear`` cycle
       was taken and then dropped by the clear. Job control closes the input
       before every frame start, so the system never reached it.
     - Low
     - TREADY is low in the ``job_clear`` cycle, so that beat stays on the
       stream and the new job takes it in the next cycle. TREADY was already
       low in the first cycle after reset.
     - unit_frac_input_edges (the next job's first record offered in exactly
       the ``job_clear`` cycle with the input open and closed, and in the
       first cycle after reset, which fails on the ungated design), and
       sys_reset_frac_offer (an integer beat on offer through the first cycle
       after a refinement reset and the next ``job_clear``, none taken there,
       then a bit-exact pair).
   * - Lane 1's decision fields were unknown in a job with one reference,
       because its best point was never loaded, so an unknown value could
       reach the sequencer's held record fields.
     - Low
     - The best point registers of each lane are reset. No record changes,
       because every decision that the sequencer uses follows a load.
     - Every frac_top row checks both lanes' decision fields for unknown
       values in every cycle after reset, among them the one-reference rows
       frac_exact_hd_b64_one_10 and frac_exact_cif_b16_one_10. The latter was
       run on the design without the reset and fails there.
   * - The input FIFO's memory is read only in cycles without a write, so in
       an input burst longer than the prefetch stage the sequencer can wait
       for a block whose records are in the memory.
     - Low
     - Changed. The memory is now read ahead of writes whenever the
       prefetch stage has room, and a two-entry write stage holds the beats
       taken meanwhile. A held block reaches the block register within 3
       cycles, which a proof shows, and the sequencer never waits on the
       input, with records back to back or in bursts.
     - frac_perf_b8_input_wait (2,986 cycles per CTU against 10,880, no
       waiting cycle), frac_burst_b8_input_wait (bursts of 128 beats after
       pauses of 3,000 cycles, 3,213 cycles per CTU, no waiting cycle),
       sys_exact_hd_b8_two_8 (no waiting cycle) and the frac_input_wait
       proof.

Lookahead Engine
================

The plan of the lookahead engine was reviewed against the requirements and the
integer engine's plan by a reviewer who had no part in it. The five findings
are listed below with the fix now in the interface or design document and the
test that covers each. The top-level rows named below are in the top-level
test list, and each passes on the design in make test-la. The unit benches marked planned are not written. The last row comes from
writing the interface document.

.. list-table:: Review findings of the lookahead engine
   :header-rows: 1
   :widths: 24 8 34 34

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The intra estimate runs ahead of the search, so the intra results of a
       third CTU find both results halves taken. With no reference no half is
       allocated, no CTU ends and the current slot is never released. The
       current buffer frees a slot while the intra estimate or the writer
       still reads it.
     - High
     - Halves are allocated in walk order, and the search dispatch and the
       intra estimate of a CTU both wait for its half. With no reference the
       search unit takes each CTU, claims its half, dispatches nothing and
       releases its slot claim at once. The current buffer frees a slot only
       after every named consumer, and arbitrates its read port with a bound.
     - la_review_results_halves (a job with no reference, one with one and
       one with two, nine lowres CTUs each, under write backpressure, byte by
       byte), and the results unit's rows unit_la_results_*.
   * - W beats sent ahead of their AW are left behind when a drain stops the
       AW, and the next job's bursts take them.
     - Medium
     - A burst's W beats are sent only once its AWVALID is raised, never
       earlier, and a drain completes every burst whose AWVALID was raised,
       its address handshake included. The W beats do not wait for AWREADY,
       because AXI4 lets a subordinate wait for WVALID before it asserts
       AWREADY.
     - la_review_drain_abort, la_review_drain_read_error and
       la_review_drain_write_error (write limit 1 with W backpressure, then a
       new job byte by byte), la_aw_after_w_abort, la_aw_after_w_read_error
       and la_aw_after_w_write_error (the same with two references against a
       subordinate that asserts AWREADY only with WVALID high), and the
       writer's rows la_write_stop_aw_wait, la_write_slverr_aw_wait,
       la_write_aw_after_w_stop and la_write_aw_after_w_slverr.
   * - A summary at an address that is not a multiple of 32 loses bytes to the
       strobes or crosses a 4 KB page, and a 10-bit current row of 256 bytes
       read as one burst crosses a page.
     - Medium
     - Submit rejects a summary address that is not a multiple of 32.
       Current rows are read in 128-byte-aligned bursts of at most 128 bytes.
     - unit_la_regs and la_submit (each misaligned summary address), and
       la_review_rows_4k_10 (10-bit rows that start 128 bytes short of a
       4 KB page, under the memory model's check).
   * - The search budget used the integer engine's measured 8x8 figure alone.
     - Low
     - The budget gives the measured and the planned figure, 3,500 to 6,300
       cycles per lowres CTU against 10,880.
     - la_perf_8 and la_perf_10.
   * - An availability rule that kept every neighbor in the block's CTU row
       left the line buffer unused and predicted 512 for every top block row.
     - Low
     - Only the below-left sample of a CTU's bottom block row and the
       above-right sample of its right block column below the top row are
       unavailable, and the top block row reads the line buffer.
     - The model self-test of make model-test (twelve intra cases, each
       exception shown to change a SAD), and la_review_intra_edges (every
       block of 264x200 pictures against the model and a direct
       computation), and the intra estimate's rows unit_la_intra_edges_*.
   * - A write error on the summary would arrive after job control had ended
       the job as done, which its error path does not take.
     - Medium
     - The summary's OKAY response is the job's completion, so a summary
       error takes job control's error path, and an abort before that
       response ends the job as aborted.
     - la_slverr_write_summary and la_abort_summary.
