# Kiang-ME motion estimation engine

Kiang-ME is an integer motion-estimation engine for HEVC- and AV1-class video
encoders. It walks a picture in 64x64 CTUs, loads the current CTU and a sliding
window of each reference picture into on-chip SRAM, and runs a predictive
diamond search for every block. One 16x16 SAD array evaluates one candidate per
cycle, shared by four search contexts in round-robin order. Results leave as
128-bit records on an AXI4-Stream port. The RTL is Verilog-2005 for one
333 MHz clock on ASAP7. This is release 1.1 of the integer engine (register
`VERSION` reads 0x00000101), whose records carry the predicted vector of each
search.

Its first companion block, the fractional refinement engine (`kme_frac_top`),
takes those records and refines each vector to quarter-sample precision with
HEVC's luma interpolation, and measures the bi-prediction of the two refined
vectors. It is described in its own section below.

## Block diagram

```
             AXI4-Lite
                 |
          +------v------+      job       +-----------------+
          |  kme_regs   |--------------->|  kme_job_ctrl   |
          | (registers, |  queue, abort  | (queue, walk,   |
          |  submit)    |<---------------|  abort, error,  |----------------+
          +------+------+     events     |  irq)           |    trailers    |
                 |irq                    +--------+--------+                |
                 v                                | CTUs                    |
  AXI4     +-----------+  pairs  +------------+   |        +-------------+  |
  256-bit  | kme_fetch |-------->| kme_window |   +------->| kme_search  |  |
 <-------->| 32 reads, |  guard  | x2 (ring,  |   tiles    | dispatch by |  |
  manager  | stripes,  |<------->|  guard)    |----------->| dependency, |  |
           | edges,    |         +------------+            | 4 contexts, |  |
           | 8/10-bit, |  rows   +-------------+   tiles   | kme_reuse,  |  |
           | field     |-------->| kme_cur_buf |---------->| SAD array   |  |
           | reads and |         | (4 slots)   |           +--+-------+--+  |
           | writes    |         +-------------+              |       |     |
           |           |                         queries,     |       |     |
           |           | co-located  +----------+  finished   |       |     |
           |           |------------>| kme_pred |<------------+       |     |
           |           |<------------| vectors, |    finished searches|     |
           |           | field beats | line buf |             +-------v-----v-+
           +-----------+             +----------+             |  kme_results  |
                                                              | banked store, |
                                                              | records and   |
                                                              | trailers      |
                                                              +-------+-------+
                                                                      |
                                                                      v
                                                                 AXI4-Stream
```

## Features

- AXI4-Lite registers with a two-deep job queue, parameters captured at
  submit, abort and error scoped to the jobs queued when they are accepted,
  error status and one level interrupt.
- AXI4 256-bit manager with up to 32 reads in flight, one ID per read,
  out-of-order completion, edge replication on chip, the 8-bit and 10-bit
  sample layouts, co-located field reads and field write-back with every
  response counted before a job is done.
- Reference rings of 256 columns by 128 rows in fakeram7_64x256 banks, with a
  column guard that keeps reads on resident words, for one or two references.
- Four search contexts sharing one pipelined 16x16 SAD array, dispatched by
  predictor dependency, with 20x20 neighborhood reuse registers per context,
  the zero, left, above, above-right and co-located predictors, the vector
  cost against the median predicted vector, a visited filter, the iteration
  cap, early exit and the edge flag.
- Blocks of 8x8 (quadrant SADs of the aligned tile), 16x16, 32x32 and 64x64
  (tiles streamed from the window and the current CTU buffer, 22-bit
  accumulation).
- Records in CTU raster, block raster and reference order under stream
  backpressure from a banked store on RAM macros, and one trailer per accepted
  job.

The specification is in doc/interface.rst, the unit design in doc/design.rst,
the design review in doc/design_review.rst and the test plan in
doc/test_plan.rst. The register header for software is sw/kme_regs.h.

## Fractional refinement engine

The refinement engine reuses the integer engine's fetch engine (with its field
path removed by a parameter), reference windows, current CTU buffer and job
control. A sequencer walks the blocks of each CTU in record order and issues
one (candidate, 8x8 tile) slot per cycle to two refinement lanes in lockstep,
one per reference. Each lane reads a 16x16 region of its window, interpolates
the 8x8 prediction at any of the 16 phases, measures its Hadamard SATD against
the current tile, accumulates it over the block's tiles, adds the vector cost
and keeps the best point. Release 1.0 of the block (`VERSION` 0x00000100).

```
  AXI4-Lite              AXI4-Stream in (integer records)
      |                               |
+-----v---------+   jobs    +---------v--------+
| kme_frac_regs |---------->| kme_frac_input   |
| kme_job_ctrl  |<----------| tag rule, checks,|
| queue, walk,  |  errors,  | 128-record FIFO  |
| abort, irq    |  flushed  +---------+--------+
+--+---------+--+                     | blocks
   | CTUs    | trailers     +---------v----------+  reads   +--------------+
   +---------|------------->| kme_frac_seq       |--------->| kme_window x2|
             |              | rounds, skip rule, |          | kme_cur_buf  |
             |              | one slot a cycle   |          +--+--------^--+
             |              +--+--------------^--+             | tiles  | stripes,
             |                 | slots        | decisions      |        | CTUs
             |              +--v--------------+--+             |     +--+----------+
             |              | kme_frac_lane x2   |<------------+     | kme_fetch   |<--> AXI4
             |              | interpolation,     |                   | read only   |   manager
             |              | SATD, cost, best   |                   +-------------+
             |              +--+-----------------+
             |                 | final pass
             |              +--v-----------------+
             |              | kme_frac_bi        |  records pass through the sequencer
             |              +--------------------+
             |              +--------------------+
             +------------->| kme_frac_results   |---> AXI4-Stream out
                            +--------------------+
```

- Integer records in on an AXI4-Stream port, matched to jobs by tag, checked
  against the expected walk (eleven check codes), with trailers of every
  status, a 128-record FIFO on a RAM macro and a count of dropped beats.
- Quarter-sample refinement of every block and reference: the integer
  center, the eight half-sample points and the eight quarter-sample points
  around the best of them, skipped outside the CTU's integer window with a
  flag, with HEVC's 8-tap filters at 8 and 10 bits and 17-bit intermediate
  predictions.
- 8x8 Hadamard SATD plus a quarter-sample vector cost table, 24-bit costs,
  and the bi-prediction SATD and cost of the two refined vectors.
- Blocks of 8x8 to 64x64, one or two references, partial edge CTUs, abort,
  read errors, input failures and a flushed end, one trailer per job.

The specification is in doc/frac_interface.rst, the unit design in
doc/frac_design.rst and the test plan in doc/frac_test_plan.rst. The register
header is sw/kme_frac_regs.h.

## Building and testing

The test command, which continuous integration runs:

```
make check
```

It runs `make lint` (Verilator -Wall and slang on each shipped file list),
`make test` (both reference models' self-tests, the unit testbenches, the
top-level tests of both engines and the system tests in the simulator), `make
test-verilator` (the integer engine's top-level testbench built by Verilator,
with one scenario), `make coverage` (line and branch coverage of the integer
engine's shipped RTL and the functional cover points, with its top-level list
and every unit list but the search one built and run in Verilator), `make
coverage-frac` (line and branch coverage of the refinement engine's own RTL
from its unit lists, built and run in Verilator), `make elab` (the
elaboration check of synthesis on both tops, which refuses latches, loops, and
undriven or multiply driven nets), `make formal` (the SymbiYosys proofs of
dv/formal with their planted faults) and `make mutants` (the simulated rows of
the mutant table of dv/mutants). `make test-frac` runs the refinement engine's
unit, top-level and system rows alone.

These targets run outside continuous integration, because each takes too long
for every landing:

| Target | What it runs |
|---|---|
| `make test-long` | One 4096x2304 job per block size |
| `make coverage-full` | `make coverage` with the search unit list as well |
| `make mutants-proofs` | The mutant rows proved equivalent by eqy or by a proof from reset |
| `make synth` | Synthesis of the whole design at the slow corner, with the ten worst paths |
| `make synth-frac` | The same for kme_frac_top |
| `make study` | The search quality study of the integer engine on the quality sequences (dv/model/study) |
| `make pnr` | Synthesis, then placement and routing of the whole kme_top in the OpenROAD flow, and a summary of its reports |
| `make equiv` | The equivalence check of the synthesized netlist against the RTL, by units, and of a routed netlist (`ROUTED=`) against the synthesized one |
| `make netsim` | Two top-level scenarios on a gate-level netlist (`NETLIST=`, the synthesized one by default) from unknown values, with X checks |

The commands of the simulation, synthesis, layout and equivalence tools are
kept in tools/, whose README gives their versions and the tool of each step.
The layout settings and constraints are in syn/. ffmpeg makes the test inputs
(Debian package ffmpeg).

## Measured results

The figures below were measured in this tree. Each names the make target that
produced it. The layout, equivalence, netlist and synthesis figures of the
integer engine (make pnr, make equiv, make netsim, make synth) were measured on
release 1.0 and have not been run again since the release 1.1 change to its
record path, job control and fetch engine. The throughput conditions are those
of the requirements: 3840x256,
two references, RX 64, RY 32, CAP 16, spatial and co-located predictors on,
read latency uniform from 100 to 300 cycles and the stream always ready,
averaged over CTU rows 1 and 2. The targets hold at 8 and at 10 bits.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Cycles per CTU, 16x16, 8 bits, testsrc2, mandelbrot, noise | 2,720 | 2,153, 2,148, 2,159 | make test (top_throughput_*_8) |
| Cycles per CTU, 16x16, 10 bits, same generators | 2,720 | 2,212, 2,209, 2,212 | make test (top_throughput_*_10) |
| Cycles per CTU, 8x8, 8 bits, same generators | 10,880 | 2,782, 2,761, 3,399 | make test (top_throughput_b8_*_8) |
| Cycles per CTU, 8x8, 10 bits, same generators | 10,880 | 2,811, 2,862, 3,407 | make test (top_throughput_b8_*_10) |
| AXI read traffic against one fetch per sample per CTU row, 3840x256 | 1.15 | 1.013 at 8 bits, 1.006 at 10 bits | make test (top_throughput_*) |
| Cycles per CTU, 1280x720, two references, predictors, 8 and 10 bits | | 2,133 to 2,272 | make test (top_pred_hd_*) |
| Cycles per CTU, 4096x2304, one job per block size | | 2,201 to 4,267 | make test-long |
| Mean best cost against exhaustive search, mandelbrot pan, mandelbrot zoom | 1.05 | 1.030, 1.015 | make test (top_quality_pan_mandelbrot, top_quality_zoom) |
| Mean best cost against exhaustive search, testsrc2 pan | 1.05 | 1.148 (missed, see known issues) | make test (top_quality_pan) |
| The same pan, co-located predictor off from frame 2 | 1.05 | 1.247 (missed) | make test (top_quality_pan_coloc_off) |
| The same pan, spatial predictors off from frame 2 | 1.05 | 1.230 (missed) | make test (top_quality_pan_spatial_off) |
| Fetch read rate at 3840x256, latency 100 to 300, 32 reads in flight | | 9.8 bytes per cycle at 8 bits, 19.0 at 10 bits | make test (fetch_rate_8bit, fetch_rate_10bit) |
| Loop from issue to best-cost update | 12 cycles | 11 cycles | make test (search checker) |
| SAD array use, four contexts, 16x16 and 8x8 | | 63 %, 67 % | make test (search_util, search_b8_util) |
| Search completion bound, 8x8 and 16x16, read ports always ready | | 46 + 98 x CAP cycles from dispatch to report, proved | make formal (search_bound) |
| Line coverage of the shipped RTL, two exclusions | 90 % | 100.0 % (388 of 388 points) | make coverage |
| Branch coverage of the shipped RTL, two exclusions | 90 % | 99.9 % (883 of 884 points, see known issues) | make coverage |
| Functional cover points of the top-level list | every bin hit or waived | 102 bins, 99 hit, 3 waived with reasons | make coverage |
| Formal proofs: ring hazard rule, no search context lost or duplicated, search completion bound | proved | all three proved by k-induction at full size, each planted fault found | make formal |
| Mutant table of the integer engine, rows 1 to 96 | at most 2 waived, no survivor | 74 killed, 7 proved equivalent, 2 waived, 12 retired, 1 survivor (row 78, see known issues) | make mutants, make mutants-proofs |
| Setup slack at 333 MHz, slow corner, routed | 0 ps or more | +294 ps, TNS 0 | make pnr |
| Hold slack at the fast corner, routed | 0 ps or more | -0.6 ps on one endpoint (missed, see known issues) | make pnr |
| Router DRC violations, unrouted nets | 0 | 0, 0 | make pnr |
| Layout | | 580 x 580 um die, 86 macros, 771,436 cells (without fill, decap and tap), 88,748 registers, 0.481 utilization outside the macros | make pnr |
| Setup slack of the synthesized netlist, layout estimate and before buffering | | +101 ps, -22 ps | make synth |
| Cells, registers, area of the synthesized netlist | | 538,958 cells, 88,796 registers, 199,420 um2 | make synth |
| Equivalence with the RTL: 11 units, the flat synthesized netlist, the routed netlist | proved | all proved, 7 minutes with the routed netlist | make equiv (ROUTED=) |
| Gate-level runs from unknown values: one 352x288 job, an abort and a new job | pass | 2 of 2 pass on the synthesized and on the routed netlist, 41,255 and 15,265 cycles | make netsim (NETLIST=) |
| Tests of the integer engine | | 190 unit and 137 top-level tests pass, three top-level tests are listed known issues, model self-test 67 checks | make test |
| Wall time of the continuous integration run, 8 cores, clean clone | 30 minutes | 32 min 38 s (make coverage 705 s, make coverage-frac 271 s) | .ci/run |

The refinement engine's figures are listed below. Its throughput rows use the
integer engine's conditions above, with the integer model's records fed at
full rate and the output always ready. Its quality rows compare the mean
refined cost of every uni record with the mean best cost of an exhaustive
search of the 49 quarter-sample points within 3/4 of the same integer vector,
with the same skip rule, over two frame pairs of each 352x288 sequence with
16x16 blocks, two references, RX 64 and RY 32.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Cycles per CTU, 16x16, two references, 8 bits, 10 bits | 2,720 | 2,139, 2,271 | make test (frac_perf_b16_8, frac_perf_b16_10) |
| Cycles per CTU, 8x8, two references, 8 bits, 10 bits | 10,880 | 2,986, 3,106 | make test (frac_perf_b8_8, frac_perf_b8_10) |
| AXI read traffic against one fetch per sample per CTU row, 3840x256 | 1.15 | 1.013 at 8 bits, 1.007 at 10 bits | make test (frac_perf_*) |
| Mean refined cost against the exhaustive search, testsrc2 pan, mandelbrot pan, zoom | 1.02 | 1.0016, 1.0033, 1.0028 | make test (frac_quality_*) |
| Decision latency, issue of a round's last slot to the decision | 20 cycles | 12 cycles | make test (lane checker, unit_frac_lane) |
| Slot rate while a round issues, every port ready | 1 a cycle | 1.000 (54,336 slots in 54,336 cycles) | make test (frac_seq_rate) |
| Line and branch coverage of the refinement engine's own RTL | 90 % | 100.0 % (188 of 188 lines, 396 of 396 branches), no exclusion | make coverage-frac |
| Formal proofs: record order, window reads and releases, input FIFO | proved | all three proved by k-induction at full size, each planted fault found | make formal (frac_records, frac_window, frac_input_fifo) |
| Mutant rows 97 to 126, drawn across the refinement engine's units | at most 2 waived, no survivor | 28 killed, 2 survivors (rows 103 and 122, see known issues) | make mutants |
| Setup slack of the synthesized netlist, layout estimate and before buffering | | +37 ps, +156 ps | make synth-frac |
| Cells, registers, area of the synthesized netlist | | 543,378 cells, 62,226 registers, 195,808 um2 | make synth-frac |
| Tests | | 39 unit, 35 top-level and 14 system tests pass, model self-test 137 checks | make test |

## Known issues

The known issues are listed below, each with its reason.

- The testsrc2 pan reaches 1.148 of the exhaustive mean best cost against the
  1.05 target (top_quality_pan, listed as known). The co-located path is not
  the cause: every co-located answer of the design equals the field entry
  read back from memory, and with the co-located predictor off from frame 2
  the figure is 1.247 (top_quality_pan_coloc_off, listed as known), with the
  spatial predictors off 1.230 (top_quality_pan_spatial_off, listed as
  known). On blocks whose content moves with the pan the search reaches the
  exhaustive cost. The excess lies in the fifth of the blocks that hold the
  source's own animation (the frame counter, a moving gradient band, small
  moving squares and noise tiles), where the predictors offer vectors that do
  not fit and the diamond search stops in local minima. Three rules for the
  predicted vector, and the predicted vector as an extra predictor, were
  tried in the model, and none improved the figure, so the rule is unchanged.
  A model study (make study, figures in dv/model/study/study_figures.txt)
  then measured the bound and two extensions. An oracle that adds each
  block's exhaustive vector to the predictor round reaches 1.000 on all three
  sequences, so the whole excess comes from the search stopping in local
  minima. 81 % of the pan's excess lies in the source's animation and 19 % in
  its noise tiles, 13 % of it in chance matches in noise. The co-located
  vectors of the right and lower units as extra predictors give 1.130, a
  second diamond start from the farthest good predictor gives 1.090, and both
  together 1.0715 within the budget of 15 more candidates a search (1.029 and
  1.009 on the other two sequences). No extension reaches 1.05, so the design
  is unchanged.
  The testsrc2 crop moves (4, 2) and (4, 4) in alternate frames, because the
  crop rounds the row offset to even on a 4:2:0 source. The mandelbrot pan and
  zoom meet the target.
- The routed layout misses hold at the fast corner by 0.6 ps on one endpoint
  (u_cur_buf.fifo_row_reg[4][0], from u_fetch.u_rd.out_row_reg[0]), so
  `make pnr` exits with an error. Setup, routing and DRC are met. The first
  layout missed hold by 5.3 ps on 24 endpoints, and a hold margin of 20 ps
  from global routing on gave the figure above. A hold repair after routing
  has not been tried.
- `make pnr` takes about 70 minutes of stage time and up to 11.3 GB, and runs
  outside continuous integration. A change to syn/config.mk or its hooks
  needs build/pnr removed before the next run.
- `make equiv` proves the flat netlist through a second synthesis that keeps
  ten units in place, because one proof of the flat netlist against the RTL
  had no answer after 38 minutes.
- The netlist runs cover only jobs of 16x16 blocks with one reference and no
  predictors or field, so the second reference, the predictors and the field
  do not run at gate level. Their 16,056 flops without a reset stay unknown
  and are listed in dv/netsim/x_allowed.txt. Every flop with a reset is
  checked known.
- The search completion bound is proved for 8x8 and 16x16 blocks only, with
  every read port ready in every cycle and each neighborhood read granted
  within 12 cycles, which is assumed. The design does not keep that grant in
  every case (three Verilator runs of the coverage list wait longer), so the
  bound does not cover every search. The point issue skips a context whose window port is not
  ready and moves its pointer past it, so a context's predictor point can
  wait longer than its share when the two window ports are ready at
  different times.
- The ring hazard proof follows ring columns, not rows, and assumes the
  fetch engine's and the search controller's contracts at the window's ports,
  which the bound checker checks in every test.
- Mutant row 78 (the reset value of the search unit's stream mode register)
  survives. make mutants reports it as a listed known issue without failing.
  job_clear reloads the register before every job, so no test sees it, and a
  proof from reset over the search unit with the SAD array and reuse
  registers cut did not hold, because it compares operands that those blocks
  read only with their valid. Rows 51 and 91 are proved from a reset cycle with
  SymbiYosys rather than eqy, because eqy starts from an arbitrary state. The
  proved rows run in make mutants-proofs, outside continuous integration,
  because row 91 alone takes about 12 minutes. kme_ram_sp has no live row and
  kme_search_vcost one, because the fixed operator list has no further line in
  either file.
- The run of make coverage after the release 1.1 change misses one branch
  point of the shipped RTL, the halt arm of the field writer's address state
  (kme_fetch_field.v line 184). The unit row fetch_stop_field_sum stops the
  fetch engine in the sum state one cycle earlier, and no row now stops it in
  the address state. Line and branch coverage stay above the 90 % target.
- The continuous integration run takes 32 min 38 s on eight cores, above the
  half-hour aim, because the refinement engine adds its tests, its coverage
  run (271 s), three proofs and thirty mutant rows.
- Mutant rows 103 and 122 (reset values of the record input's walk-done flag
  and CTU row, both loaded at frame start before the input opens) survive,
  and make mutants reports them as listed known issues. A proof from reset
  cannot hold while the input FIFO's macro gives free read data to each copy,
  and a proof with the macro read alike by both copies did not finish in 25
  minutes.
- The three "outside the window" bins of the spatial predictors are waived,
  because a spatial predictor is a neighbor's final vector of the same job,
  which its own search kept inside the same window.
- `make coverage` leaves out the search unit list, which `make coverage-full`
  runs. The other lists reach every point, and Verilator compiles the search
  bench unoptimized. The simulator and Verilator draw different random
  streams, so the randomized settings of top-level rows differ between them
  (the testsrc2 pan gives 1.146 in Verilator).
- The four reuse register arrays take more than half of the gates by the
  rough count that synthesis prints, and are the first candidate for area
  work.
- slang reports three warnings (unused ports kept for the block's
  interfaces and the results unit's idle, read by its checker). Verilator waives the same
  cases in rtl/lint/waivers.vlt.
- The register port takes at most one write and one read every two cycles.
- The integer engine's layout, equivalence check and netlist runs were not
  run again after the release 1.1 change, which carries the predicted vector
  through the search and results units, gives job control its flushed end and
  lets a parameter remove the fetch engine's field path. Their figures above
  are those of release 1.0.
- The refinement engine has been synthesized (make synth-frac) but not laid
  out, and its netlist has not been checked for equivalence or simulated. Its
  tightest paths (+37 ps by the layout estimate) run from the interpolator's
  phase decode registers (fanout about 190) through the vertical filters.
- The refinement engine has no functional cover points yet. Its line and
  branch coverage comes from its unit benches, because the top-level bench
  takes over 20 minutes to compile in Verilator.
- The frac_window proof reaches no guard release within its cover depth,
  because the first CTU needs at least 1,088 slots, so the release path is
  shown by the proof and the simulation checks only.
- slang reports seven warnings on kme_frac_top: the sequencer's unused
  ``ctu_row_first`` and ``dec_cand`` ports and five nets read only by the
  top's bound checker. Verilator waives them in rtl/lint/waivers.vlt.
- Weaknesses seen by reasoning, none reachable under the design's contracts:
  the results unit's ``trl_sent`` is not gated by reset, the input's TREADY
  is not gated by ``job_clear`` (job control never starts a job with a beat
  on offer to a stopped input), and lane 1's decision fields are undefined in
  a one-reference job, where the sequencer ignores them. In an input burst
  longer than the input's prefetch stage the next blocks wait for an idle
  input cycle, at most about 128 cycles once when the FIFO fills.
- The system bench gives each engine its own memory object, holding a copy
  of the same pictures, rather than one memory with two ports, because the
  memory model keeps each port's reads in flight and reset in the object.
- kme_fetch.v (675 lines) and kme_search.v (865 lines) are past the house
  split guide of about 600 lines.
