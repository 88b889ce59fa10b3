# Kiang-ME motion estimation engine

Kiang-ME is an integer motion-estimation engine for HEVC- and AV1-class video
encoders. It walks a picture in 64x64 CTUs, loads the current CTU and a sliding
window of each reference picture into on-chip SRAM, and runs a predictive
diamond search for every block. One 16x16 SAD array evaluates one candidate per
cycle, shared by four interleaved search contexts. Results leave as
128-bit records on an AXI4-Stream port. The RTL is Verilog-2005 for one
333 MHz clock on ASAP7. This is release 1.1 of the integer engine (register
`VERSION` reads 0x00000101), whose records carry the predicted vector of each
search.

Its first companion block, the fractional refinement engine (`kme_frac_top`),
takes those records and refines each vector to quarter-sample precision with
HEVC's luma interpolation, and measures the bi-prediction of the two refined
vectors. It is described in its own section below.

The second companion block, the lookahead engine (`kme_la_top`), halves each
picture, searches it against earlier lowres pictures with the integer engine's
search and writes a cost map and a summary per picture for rate control. Its
units, top level and top-level testbench are built and pass their tests, and
its coverage, proofs and layout follow (see its section below).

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
  predictor dependency, with points granted oldest first and neighborhood
  reads taking turns with points on each window port, with 20x20 neighborhood reuse registers per context,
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

## Lookahead engine

The lookahead engine reads each full-resolution picture, reduces every 2x2
group on arrival into a lowres CTU slot, writes the lowres picture back, and
searches every lowres 8x8 block against zero, one or two earlier lowres
pictures with the integer engine's search (no co-located predictor). An intra
unit estimates each block's DC, horizontal, vertical and planar cost, a
results unit completes one 16-byte cost-map entry per block with the best
choice, and a writer owns the AXI4 write channels for the lowres rows, the
map rows and a 32-byte summary per picture. It reuses the integer engine's
job control, fetch engine (with a reducing current path and no field path),
windows, current buffer (three consumers), search and predictor unit (no
co-located path). `VERSION` reads 0x00000001, release 0.1.

```
  AXI4-Lite                                    AXI4 read
      |                                            ^
+-----v-------+  jobs  +--------------+  CTUs  +---v----------+ lowres +--------------+
| kme_la_regs |------->| kme_job_ctrl |------->| kme_fetch    |------->| kme_cur_buf  |
| RESULT, irq |<-------| queue, walk, |        | 2:1 reduce,  |  CTUs  | 4 slots,     |
+-----^-------+ events | abort, drain |        | bands        |        | 3 consumers  |
      |                +--------------+        +---+----------+        +--+----+----+-+
      | summary                           stripes  |                tiles |    |    |
      |                                   +--------v-----+    tiles  +----v--+ |    |
      |                                   | kme_window x2|---------->| search| |    |
      |                                   +--------------+           | pred  | |    |
      |                                                              +---+---+ |    |
      |   +----------------+ intra costs +----------------+ results      |     |    |
      |   | kme_la_intra   |------------>| kme_la_results |<-------------+     |    |
      |   | 4 modes, SADs  |             | entries, best, |                    |    |
      |   +-------^--------+             | sums, map rows |                    |    |
      |           |                      +---+--------+---+                    |    |
      +-----------|--------------------------+        | map beats              |    |
                  |                          +--------v--------+      tiles    |    |
                  |                          | kme_la_write    |<--------------+    |
                  |                          | rows, map,      |---> AXI4 write     |
                  |                          | summary         |                    |
                  |                          +-----------------+                    |
                  +-----------------------------------------------------------------+
                                               tiles
```

- Full-resolution W 128 to 4096 in steps of 8 and H 128 to 2304, 8 and 10
  bits, lowres WL = 8 x ceil(W/16) by HL = ceil(H/2) with edge replication,
  current rows read in aligned bursts of at most 128 bytes and reduced in any
  arrival order.
- Search of every lowres block against each reference, RX 8 to 64, RY 8 to 32,
  cap, early exit, spatial predictors and the vector-cost table, bit-exact
  with the integer engine's model on the lowres pictures.
- Intra estimate with HEVC's 8x8 formulas, availability and substitution at
  every CTU and picture edge, one block row of all four modes a cycle.
- Cost map with the best choice (reference 0, reference 1, intra on ties),
  40-bit sums and the intra-best count in the summary and in `RESULT`.
- Writes in INCR bursts inside 4 KB pages, W beats sent once AWVALID is raised
  without waiting for AWREADY, a write limit,
  the summary after every earlier response, errors and abort with a full
  drain, and a two-deep job queue with shadowed registers.

The specification is in doc/la_interface.rst, the unit design in
doc/la_design.rst and the test plan in doc/la_test_plan.rst, with the register
header sw/kme_la_regs.h. Its C reference model (dv/la_model) runs its
self-test in `make test`, and the top-level testbench (dv/la_tb) compares
every written byte with it. `make test-la` runs the block's unit and
top-level rows alone.

## Building and testing

The test command, which continuous integration runs:

```
make check
```

It runs `make lint` (Verilator -Wall and slang on each shipped file list),
`make test` (the three reference models' self-tests, the unit testbenches, the
top-level tests of the three engines and the system tests in the simulator), `make
test-verilator` (the integer engine's top-level testbench built by Verilator,
with one scenario), `make coverage` (line and branch coverage of the integer
engine's shipped RTL and the functional cover points, with its top-level list
and every unit list but the search one built and run in Verilator), `make
coverage-frac` (line and branch coverage of the refinement engine's own RTL
and its functional cover points, from its unit lists and chosen rows of its
top-level and system lists, built and run in Verilator), `make elab` (the
elaboration check of synthesis on each shipped list, which refuses latches, loops, and
undriven or multiply driven nets), `make formal` (the SymbiYosys proofs of
dv/formal with their planted faults) and `make mutants` (the simulated rows of
the mutant table of dv/mutants). `make test-frac` runs the refinement engine's
unit, top-level and system rows alone, and `make test-la` the lookahead
engine's unit and top-level rows.

These targets run outside continuous integration, because each takes too long
for every landing:

| Target | What it runs |
|---|---|
| `make test-long` | One 4096x2304 job per block size |
| `make coverage-full` | `make coverage` with the search unit list as well |
| `make mutants-proofs` | The mutant rows proved equivalent by eqy, by a proof from reset or by a proof from a start shared by both copies |
| `make synth` | Synthesis of the whole design at the slow corner, with the ten worst paths |
| `make synth-frac` | The same for kme_frac_top |
| `make synth-la` | The same for kme_la_top |
| `make synth-la-intra` | Synthesis of the lookahead intra estimate alone, with register-to-register paths timed |
| `make study` | The search quality study of the integer engine on the quality sequences (dv/model/study) |
| `make pnr` | Synthesis, then placement and routing of the whole kme_top in the OpenROAD flow, and a summary of its reports |
| `make pnr-frac` | The same for the whole kme_frac_top, with the same settings and constraints |
| `make equiv` | The equivalence check of the synthesized netlist against the RTL, by units, and of a routed netlist (`ROUTED=`) against the synthesized one |
| `make equiv-frac` | The same for kme_frac_top |
| `make netsim` | Two top-level scenarios on a gate-level netlist (`NETLIST=`, the synthesized one by default) from unknown values, with X checks |
| `make netsim-frac` | Two refinement scenarios on a gate-level netlist of kme_frac_top, in the same way |

The commands of the simulation, synthesis, layout and equivalence tools are
kept in tools/, whose README gives their versions and the tool of each step.
The layout settings and constraints are in syn/. ffmpeg makes the test inputs
(Debian package ffmpeg).

## Measured results

The figures below were measured in this tree. Each names the make target that
produced it. The layout, equivalence and netlist figures of both engines
were measured on the present RTL. The throughput conditions are those of
the requirements: 3840x256, two references, RX 64, RY 32, CAP 16, spatial and
co-located predictors on, read latency uniform from 100 to 300 cycles and the
stream always ready, averaged over CTU rows 1 and 2. The targets hold at 8 and
at 10 bits.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Cycles per CTU, 16x16, 8 bits, testsrc2, mandelbrot, noise | 2,720 | 2,147, 2,159, 2,160 | make test (top_throughput_*_8) |
| Cycles per CTU, 16x16, 10 bits, same generators | 2,720 | 2,206, 2,208, 2,214 | make test (top_throughput_*_10) |
| Cycles per CTU, 8x8, 8 bits, same generators | 10,880 | 2,715, 2,702, 3,364 | make test (top_throughput_b8_*_8) |
| Cycles per CTU, 8x8, 10 bits, same generators | 10,880 | 2,743, 2,818, 3,377 | make test (top_throughput_b8_*_10) |
| AXI read traffic against one fetch per sample per CTU row, 3840x256 | 1.15 | 1.013 at 8 bits, 1.006 at 10 bits | make test (top_throughput_*) |
| Cycles per CTU, 1280x720, two references, predictors, 8 and 10 bits | | 2,128 to 2,266 | make test (top_pred_hd_*) |
| Cycles per CTU, 4096x2304, one job per block size | | 2,201 to 4,267 (release 1.1, before the arbitration change) | make test-long |
| Mean best cost against exhaustive search, mandelbrot pan, mandelbrot zoom | 1.05 | 1.030, 1.015 | make test (top_quality_pan_mandelbrot, top_quality_zoom) |
| Mean best cost against exhaustive search, testsrc2 pan | 1.05 | 1.148 (missed, see known issues) | make test (top_quality_pan) |
| The same pan, co-located predictor off from frame 2 | 1.05 | 1.247 (missed) | make test (top_quality_pan_coloc_off) |
| The same pan, spatial predictors off from frame 2 | 1.05 | 1.230 (missed) | make test (top_quality_pan_spatial_off) |
| Fetch read rate at 3840x256, latency 100 to 300, 32 reads in flight | | 9.8 bytes per cycle at 8 bits, 19.0 at 10 bits | make test (fetch_rate_8bit, fetch_rate_10bit) |
| Loop from issue to best-cost update | 12 cycles | 11 cycles | make test (search checker) |
| SAD array use, four contexts, 16x16 and 8x8 | | 63 %, 68 % | make test (search_util, search_b8_util) |
| Longest wait of a grant, in cycles with its ports ready: neighborhood read, window point, reuse point, stream point, current tile, report | | 7, 7, 3, 64, 3, 3 cycles, asserted in every run | make test (search issue checker) |
| Search completion bound, from dispatch to report, in cycles with every read port ready | | 66 + 78 x CAP for 8x8 and 16x16, 351 + 534 x CAP for 32x32 and 64x64, proved | make formal (search_bound) |
| Line coverage of the shipped RTL, two exclusions | 90 % | 100.0 % (403 of 403 points) | make coverage |
| Branch coverage of the shipped RTL, two exclusions | 90 % | 99.8 % (910 of 912 points, the two others reached by the search unit list in make coverage-full) | make coverage |
| Functional cover points of the top-level list | every bin hit or waived | 102 bins, 99 hit, 3 waived with reasons | make coverage |
| Formal proofs: ring hazard rule, no search context lost or duplicated, search completion bound | proved | all three proved by k-induction at full size, each planted fault found | make formal |
| Mutant table of the integer engine, rows 1 to 96 | at most 2 waived, no survivor | 74 killed, 7 proved equivalent, 2 waived (49, 78), 13 retired, no survivor | make mutants, make mutants-proofs |
| Setup slack at 333 MHz, slow corner, routed | 0 ps or more | +326.8 ps, TNS 0 | make pnr |
| Hold slack at the fast corner, routed | 0 ps or more | +17.6 ps, TNS 0 | make pnr |
| Setup slack at the fast corner, hold slack at the slow corner, routed | 0 ps or more | +1,125.9 ps, +41.4 ps | make pnr |
| Router DRC violations on the final routed database, unrouted nets | 0 | 0, 0 | make pnr |
| Layout, the whole block | | 620 x 620 um die, 86 macros, 659,041 cells (without fill, decap and tap), 88,856 registers, 0.348 utilization outside the macros, 67.8 minutes of stage time, 10.1 GB | make pnr |
| Setup slack of the synthesized netlist, layout estimate and before buffering | | +59 ps, 0 ps | make synth |
| Cells, registers, area of the synthesized netlist | | 538,768 cells, 88,904 registers, 199,430 um2 | make synth |
| Equivalence with the RTL: 11 units, the flat synthesized netlist, the routed netlist | proved | all proved: units and flat netlist in about 19 minutes on a shared machine, routed against flat 62 s | make equiv (ROUTED=) |
| Gate-level runs from unknown values on the synthesized and the routed netlist: one 352x288 job, an abort and a new job | pass | 2 of 2 pass on each, 41,587 and 15,086 cycles | make netsim (NETLIST=) |
| Tests of the integer engine | | 201 unit and 143 top-level tests pass, three top-level tests are listed known issues, model self-test 67 checks | make test |
| Wall time of the continuous integration run, clean clone, empty HOME | 30 minutes | 28 min 46 s on 8 idle cores; 59 min 4 s on 8 cores while two layouts, equivalence and gate-level runs shared the machine; 88 min 12 s on 2 cores of the tree before the lookahead units, with other work on the other cores | .ci/run |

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
| Cycles per CTU, 8x8, two references, records back to back, and cycles in which the sequencer waited on its input | 10,880 | 2,986, 0 cycles | make test (frac_perf_b8_input_wait) |
| The same with bursts of 128 records after pauses of 3,000 cycles | 10,880 | 3,213, 0 cycles | make test (frac_burst_b8_input_wait) |
| AXI read traffic against one fetch per sample per CTU row, 3840x256 | 1.15 | 1.013 at 8 bits, 1.007 at 10 bits | make test (frac_perf_*) |
| Mean refined cost against the exhaustive search, testsrc2 pan, mandelbrot pan, zoom | 1.02 | 1.0016, 1.0033, 1.0028 | make test (frac_quality_*) |
| Decision latency, issue of a round's last slot to the decision | 20 cycles | 12 cycles | make test (lane checker, unit_frac_lane) |
| Slot rate while a round issues, every port ready | 1 a cycle | 1.000 (54,336 slots in 54,336 cycles) | make test (frac_seq_rate) |
| Completion bound of each block from the sequencer's intake, stated in the design document | proved, and checked in every run | proved by k-induction for one and two references; least slack 0 cycles over 83,752 blocks (top level) and 26,337 blocks (system) | make formal (frac_bound), make test (frac bound checker) |
| Wait of a complete block in the record input before the sequencer's intake | | at most 3 cycles, proved | make formal (frac_input_wait) |
| Line and branch coverage of the refinement engine's own RTL, unit, top-level and system rows | 90 % | 100.0 % (193 of 193 lines, 414 of 414 branches), no exclusion | make coverage-frac |
| Functional cover points of the refinement top-level bench | every bin hit or waived | 159 bins, 151 hit and 8 waived with reasons in the Verilator run (158 hit and 1 waived in the simulator logs of make test-frac) | make coverage-frac |
| Formal proofs: input FIFO, input wait, record order from the sequencer, bi pairing of both lanes' final tiles, result records, window reads and releases, completion bound | proved | all seven proved by k-induction at full size, each cover reached (the window proof's at a CTU release), each planted fault found, the whole target with the integer engine's proofs in 7 to 8 minutes with two jobs | make formal |
| Mutant rows 97 to 126, drawn across the refinement engine's units | at most 2 waived, no survivor | 28 killed, 2 proved equivalent (103, 122), no survivor, none waived | make mutants, make mutants-proofs |
| Setup slack at 333 MHz, slow corner, routed | 0 ps or more | +463.9 ps, TNS 0 | make pnr-frac |
| Hold slack at the fast corner, routed | 0 ps or more | +17.5 ps, TNS 0 | make pnr-frac |
| Setup slack at the fast corner, hold slack at the slow corner, routed | 0 ps or more | +1,176.7 ps, +57.5 ps | make pnr-frac |
| Router DRC violations on the final routed database, unrouted nets | 0 | 0, 0 | make pnr-frac |
| Layout, the whole block | | 580 x 580 um die, 81 macros, 629,441 cells, 62,069 registers, 0.405 utilization outside the macros, 55.9 minutes of stage time, 8.8 GB | make pnr-frac |
| Setup slack of the synthesized netlist, layout estimate and before buffering | | +6 ps, -387 ps (the window's macro address nets, which buffering mends) | make synth-frac |
| Cells, registers, area of the synthesized netlist | | 544,830 cells, 62,234 registers, 195,894 um2 | make synth-frac |
| Equivalence with the RTL: 11 units, the flat synthesized netlist, the routed netlist | proved | 11 units proved (73 s) and the routed netlist proved equal to the flat one (122 s); the flat netlist against the netlist synthesized by units had no answer (missed, see known issues) | make equiv-frac (ROUTED=) |
| Gate-level runs from unknown values on the synthesized and the routed netlist: one reference at 16x16, two references at 32x32 | pass | 2 of 2 pass on each, 54,111 and 72,335 cycles | make netsim-frac (NETLIST=) |
| Tests | | 41 unit, 50 top-level and 15 system tests pass, model self-test 137 checks | make test |

The lookahead engine's figures are listed below. Its throughput rows take a
3840x512 picture (lowres 1920x256) with two references, RX 64, RY 32 and CAP
16, the integer engine's read latency of 100 to 300 cycles and ready rates,
and average over lowres CTU rows 1 and 2.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Cycles per lowres CTU, two references, 8 bits, 10 bits | 10,880 | 2,861, 3,667 | make test (la_perf_8, la_perf_10) |
| AXI read traffic against one read per current sample and per lowres reference sample per lowres CTU row | 1.15 | 1.016 at 8 bits, 1.008 at 10 bits | make test (la_perf_8, la_perf_10) |
| Bytes written against the lowres picture, map and summary | equal | 614,432 of 614,432 at 8 bits, 1,105,952 of 1,105,952 at 10 bits | make test (la_perf_8, la_perf_10) |
| Fetch engine alone, cycles per lowres CTU: current region at 8 and 10 bits, with two references' stripes at 10 bits | | 989, 1,981, 3,396 | make test (la_fetch_rate_*) |
| Intra estimate alone, cycles per interior lowres CTU | | 574.6 | make test (unit_la_intra_rate) |
| Writer alone with every channel ready, cycles per lowres CTU at 8 and 10 bits | | 267, 454 | make test (la_write_rate_8, la_write_rate_10) |
| Current buffer read grant with three consumers | stated bound | within two grants of the others, asserted in every run | make test (current buffer checker) |
| Setup slack of the synthesized netlist, layout estimate and before buffering | | +2 ps, 0 ps | make synth-la |
| Cells, registers, area of the synthesized netlist | | 604,272 cells, 107,409 registers, 211,625 um2 with 88 macros | make synth-la |
| Mutant rows 127 to 156, drawn across the intra estimate, results unit and writer | at most 2 waived, no survivor | 27 killed, 1 proved equivalent (155), 2 waived (145, 153), no survivor | make mutants, make mutants-proofs |
| Tests | | 81 unit rows (register unit 3, reducing fetch path 23, intra estimate 19, results 5, writer 31) and 38 top-level rows pass, model self-test 118 checks | make test |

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
- The integer engine is laid out on a 620 um die with 4 um macro halos,
  against the refinement engine's 580 um die and 2 um halos. On the 580 um die
  its global routing overflowed by about 21,000 tracks in a channel between
  window macros and the top edge, after the hold repair, and the flow stopped
  there. The constraints give hold a clock uncertainty of 20 ps against 50 ps
  for setup, because hold compares one clock edge with itself. With 50 ps on
  both, the earlier attempts left 60,000 to 81,000 ends short of hold after
  clock tree synthesis.
- The registers behind the input ports see the whole insertion delay of the
  clock tree against a minimum input delay of 60 ps, so hold repair pads the
  register port's inputs by about 550 ps, and the five worst setup paths of
  the integer layout end at the register port's write data.
- `make pnr` and `make pnr-frac` take 68 and 56 minutes of stage time and
  up to 10.1 GB, and run outside continuous integration. A change to
  syn/config.mk or its hooks needs the layout's build folder removed before
  the next run.
- `make equiv` proves the flat netlist through a second synthesis that keeps
  ten units in place, because one proof of the flat netlist against the RTL
  had no answer after 38 minutes. `make equiv-frac` does the same with eleven
  units of the refinement engine.
- `make equiv-frac` misses one step on the present netlist. The eleven units
  and the routed netlist against the flat synthesized netlist are proved, but
  the flat synthesized netlist against the netlist synthesized by units ended
  with no answer: 2,932 of its registers are copies with no partner in the
  other netlist, and the search ran out of its budget at 3,600 s, again at
  2,400 s with the reset named and at 1,200 s with registers paired by name.
  The flat netlist synthesized before the ports were given drivers and loads
  was proved by the same step. The present RTL gives a netlist identical to
  the one laid out, and both gate-level runs pass on it and on the routed
  netlist.
- The refinement engine's netlist runs cover single
  8-bit jobs only, with no 10-bit job, abort, read error or queued job at gate
  level.
- The integer engine's netlist runs cover only jobs of 16x16 blocks with one
  reference and no predictors or field, so the second reference, the
  predictors and the field do not run at gate level. Their 16,086 flops
  without a reset stay unknown and are listed in dv/netsim/x_allowed.txt.
  Every flop with a reset is checked known. The refinement engine's runs list
  their unknown flops without a reset in dv/netsim/x_allowed_frac*.txt.
- No wait of the search unit is bounded in absolute cycles: every grant bound
  and the completion bound count only cycles in which the request's read
  ports are ready, which the window and current buffer contracts leave open.
  The 32x32 and 64x64 bound assumes 16 tiles a point and is loose.
- The ring hazard proof follows ring columns, not rows, and assumes the
  fetch engine's and the search controller's contracts at the window's ports,
  which the bound checker checks in every test.
- Mutant row 78 (the reset value of the search unit's stream mode register)
  is waived. job_clear reloads the register before every job, so no test
  sees it, and proofs of the search unit from a start shared by both copies
  were stopped unfinished (the last after 36 minutes). Row 41, which had been
  proved equivalent, is retired because the fetch engine's failing-address
  register that it changed no longer exists. Rows 103 and 122 are proved from one start
  state shared by both copies, with the RAM macros' read data shared and their
  pins compared (dv/mutants/README.rst). The proved rows run in make
  mutants-proofs, outside continuous integration. kme_ram_sp has no live row
  and kme_search_vcost one, because the fixed operator list has no further
  line in either file.
- The refinement engine's completion bound is proved from the sequencer's
  intake, with the lanes and the bi unit replaced by their latency contract,
  which the bound checker asserts in every simulation run. The record input's
  wait of at most 3 cycles is proved on its own, and the whole bound is the
  sum of the two, which is argued in the design document but not proved as
  one property. The proof starts from reset without job_stop or job_clear, and
  that a frame start while idle clears the same state as reset is argued, not
  proved. The frac_window proof reaches its release cover by leaving each
  block's tile grid free, a sound over-approximation.
- The quarter round never waited on the previous block in any run, so its cover
  bin is waived and that wait rests on reasoning. Seven bins of resets in each
  job phase are waived in the Verilator run only, because frac_reset_phases and
  frac_reset_drain_long end in a fault of Verilator 5.052's coroutine runtime;
  both rows pass in the simulator, whose logs show those bins hit.
- The continuous integration run meets its half-hour aim only on eight idle
  cores. On the present tree it passed in 28 min 46 s on eight idle cores and
  in 59 min 4 s on eight cores while two layouts, equivalence checks and
  gate-level runs shared the machine. With two jobs on two cores,
  while other work ran on the other six, the tree before the lookahead units
  passed in 88 min 12 s, inside the 120-minute limit of a two-core machine.
  The present tree was not timed on two cores. Most of the time goes to the
  Verilator builds of the top-level benches for make coverage and make
  coverage-frac and to the top-level rows, which take about four times as
  long on two cores.
- The three "outside the window" bins of the spatial predictors are waived,
  because a spatial predictor is a neighbor's final vector of the same job,
  which its own search kept inside the same window.
- `make coverage` leaves out the search unit list, which `make coverage-full`
  runs. The other lists reach every point, and Verilator compiles the search
  bench unoptimized. The simulator and Verilator draw different random
  streams, so the randomized settings of top-level rows differ between them
  (the testsrc2 pan gives 1.146 in Verilator). After the arbitration change
  the random rows no longer reached one cover bin in Verilator, which
  top_b64_cif_noise_10 now reaches.
- The four reuse register arrays take more than half of the gates by the
  rough count that synthesis prints, and are the first candidate for area
  work.
- Every slang run of make lint fails on any warning that its list in
  rtl/lint does not waive by name with a reason: slang_waivers.txt (kme_top,
  three unused ports and nets kept for the block's interfaces and the results
  unit's checker), slang_frac_waivers.txt (kme_frac_top),
  slang_la_units_waivers.txt (the four lookahead units) and
  slang_la_waivers.txt (kme_la_top). Verilator's waivers are in
  rtl/lint/waivers.vlt.
- The register port takes at most one write and one read every two cycles.
- The system bench gives each engine its own memory object, holding a copy
  of the same pictures, rather than one memory with two ports, because the
  memory model keeps each port's reads in flight and reset in the object.
- Several files pass 600 lines in all while holding far fewer lines of logic:
  kme_search.v (684 lines, about 20 of logic beside its ports, nets and
  instances), the three top levels (kme_la_top.v 932 lines, almost all port
  connections), kme_la_intra.v (655 lines, about 270 of logic) and
  kme_la_results.v (688 lines, about 300 of logic). kme_fetch.v is 574 lines
  after its split.
- The lookahead engine has no coverage run, proofs, layout, equivalence check
  or netlist run yet: its lists are left out of make coverage, and its
  top-level testbench has no Verilator build and no row that starts from a
  random state. Its mutant rows run in make mutants.
- No lookahead test puts an abort in the very cycle of the summary's
  response, because the bench cannot place it from outside. Job control
  applies the outcome table's rule (done wins, the abort is held) in the cycle
  in which it sees both events, after the writer's done register and the
  register unit's write and abort registers, and which port cycles meet there
  is not tested.
- The lookahead intra estimate keeps the current tile row (10,240 bits) in
  flops, 13,483 registers in all, and reads the next tile row's four tiles a
  second time for its below-left samples. The results unit's map reads yield
  to every search write, a wait that is not bounded by a proof. An entry
  of the reducing current path holds both reads of a row pair until the later
  lands, so the current region alone keeps about 27 of 32 reads in flight.
- Two branch points of the search unit (kme_search_ctu.v, jobs with no
  reference) are reached only by the search unit list, which make coverage
  leaves out and make coverage-full runs.
