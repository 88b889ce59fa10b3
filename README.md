# Kiang-ME motion estimation engine

Kiang-ME is an integer motion-estimation engine for HEVC- and AV1-class video
encoders. It walks a picture in 64x64 CTUs, loads the current CTU and a sliding
window of each reference picture into on-chip SRAM, and runs a predictive
diamond search for every block. One 16x16 SAD array evaluates one candidate per
cycle, shared by four search contexts in round-robin order. Results leave as
128-bit records on an AXI4-Stream port. The RTL is Verilog-2005 for one
333 MHz clock on ASAP7.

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

## Building and testing

The test command, which continuous integration runs:

```
make check
```

It runs `make lint` (Verilator -Wall and slang on the shipped file list),
`make test` (the reference model's self-test, the unit testbenches and the
top-level tests in the simulator), `make test-verilator` (the top-level
testbench built by Verilator, with one scenario), `make elab` (the
elaboration check of synthesis, which refuses latches, loops, and undriven or
multiply driven nets) and `make mutants` (the mutant table of dv/mutants).
`make test-long` runs one 4096x2304 job per block size, which takes too long
for every landing. `make synth` synthesizes the whole design at the slow
corner and lists the ten worst paths. The commands of the simulation and
synthesis tools are kept in tools/, whose README gives their versions. ffmpeg
makes the test inputs (Debian package ffmpeg).

## Measured results

The figures below were measured in this tree. Each names the make target that
produced it. The throughput conditions are those of the requirements: 3840x256,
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
| Fetch read rate at 3840x256, latency 100 to 300, 32 reads in flight | | 9.8 bytes per cycle at 8 bits, 19.0 at 10 bits | make test (fetch_rate_8bit, fetch_rate_10bit) |
| Loop from issue to best-cost update | 12 cycles | 11 cycles | make test (search checker) |
| SAD array use, four contexts, 16x16 and 8x8 | | 63 %, 67 % | make test (search_util, search_b8_util) |
| Setup slack at 333 MHz, slow corner, layout estimate | 0 ps or more | +101 ps, ten worst paths at 20 cells or fewer | make synth |
| Setup slack of the netlist before any buffering | | -22 ps | make synth |
| Cells, registers, area | | 538,958 cells, 88,796 registers, 199,420 um2 | make synth |
| Mutant table, 50 rows | at most 2 waived | 37 killed, 2 proved equivalent, 2 waived, 9 retired | make mutants |
| Tests | | 182 unit and 134 top-level tests pass, one top-level test is a listed known issue, model self-test 62 checks | make test |

## Known issues

The known issues are listed below, each with its reason.

- The testsrc2 pan sequence reaches 1.148 of the exhaustive mean best cost
  against the 1.05 target (top_quality_pan, listed as known). The records
  match the model, so the miss is the search itself. Blocks of the first
  block row and around the moving overlay of testsrc2 stop in local minima
  of the diamond search, and the left and co-located predictors carry the
  same wrong vectors to their neighbors and to the next frame. Two changes
  within the required search order were tried in the model: a cap of 32
  (1.149, so every search already converges) and steeper vector-cost tables
  (best 1.111). Without spatial predictors the figure is 1.464. The mandelbrot
  pan and zoom meet the target.
- Timing is met only by the synthesis estimate of the layout, with 101 ps to
  spare. The worst paths left are the window aligner's sample select (20
  cells, fanout 211). Place and route (make pnr) is not built, so no routed
  slack, hold check or equivalence proof exists.
- Line and branch coverage, the formal proofs and make pnr are not in the
  flow yet.
- The four reuse register arrays take more than half of the gates by the
  rough count that synthesis prints, and are the first candidate for area
  work.
- slang reports four warnings (unused ports kept for the block's interfaces
  and the results unit's idle, read by its checker). Verilator waives the same
  cases in rtl/lint/waivers.vlt.
- The register port takes at most one write and one read every two cycles.
