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
              AXI4-Lite                                       AXI4-Stream
                 |                                                 ^
          +------v------+      job       +-----------------+       |
          |  kme_regs   |--------------->|  kme_job_ctrl   |--+    |
          | (registers, |   queue, abort | (queue, walk,   |  |    |
          |  submit)    |<---------------|  trailers, irq) |  |    |
          +------+------+     events     +--------+--------+  |    |
                 |irq                             | CTUs      |    |
                 v                                v           |    |
  AXI4     +-----------+  pairs  +------------+  tiles  +-----+----+------+
  256-bit  | kme_fetch |-------->| kme_window |-------->|   kme_search    |
 <-------->| (32 reads,|  guard  | x2 (ring,  |         | 4 contexts,     |
  manager  |  stripes, |<------->|  guard)    |         | kme_reuse x4,   |
           |  edges)   |         +------------+         | kme_sad_array   |
           |           |  rows   +-------------+ tiles  |                 |
           |           |-------->| kme_cur_buf |------->|                 |
           +-----------+         | (4 slots)   |        +--------+--------+
                                 +-------------+                 | results
                                                          +------v------+
                                                          | kme_results |
                                                          +-------------+
```

## Features

- AXI4-Lite registers with a two-deep job queue, parameters captured at
  submit, abort, error status and one level interrupt.
- AXI4 256-bit manager with up to 32 reads in flight, one ID per read,
  out-of-order completion, and edge replication on chip.
- Reference rings of 256 columns by 128 rows in fakeram7_64x256 banks, with a
  column guard that keeps reads on resident words.
- Four search contexts sharing one pipelined 16x16 SAD array, with 20x20
  neighborhood reuse registers per context, a visited filter, the iteration
  cap, the edge flag and the vector cost.
- Records in CTU raster, block raster and reference order under stream
  backpressure, and one trailer per accepted job.

The specification is in doc/interface.rst, the unit design in doc/design.rst
and the design review in doc/design_review.rst. The register header for
software is sw/kme_regs.h.

## Building and testing

The test command, which continuous integration runs:

```
make check
```

It runs `make lint` (Verilator -Wall and slang on the shipped file list),
`make test` (the reference model's self-test, the unit testbenches and the
top-level tests in the simulator) and `make elab` (the elaboration check of
synthesis, which refuses latches, loops, and undriven or multiply driven nets).
`make synth` synthesizes the whole design at the slow corner. The commands of
the simulation and synthesis tools are kept in tools/, whose README gives
their versions. ffmpeg makes the test inputs (Debian package ffmpeg).

## Measured results

The figures below were measured in this tree. Each names the make target that
produced it. The throughput and traffic targets of the requirements are set for
two references and 10-bit samples at 3840 wide, which are not built yet, so the
figures for one reference at 8 bits are given for information only.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Cycles per CTU, 1280x720, one reference, 8 bits, window 64/32, cap 16, latency 100 to 300 | 2,720 (two references, 10 bits, 3840 wide) | 1,247 to 1,373 | make test (top_hd_*) |
| Cycles per CTU, 352x288, same settings | | 1,343 to 1,410 | make test (top_cif_*) |
| AXI read traffic against one fetch per sample per CTU row | 1.15 | 1.033 at 1280 wide, 1.119 at 352 wide | make test (top_hd_*, top_cif_*) |
| Stripe data rate at 200 cycles of latency, 32 reads in flight, 8 bits | 20 bytes per cycle (10-bit layout) | 5.9 bytes per cycle of stripes, 9.6 of all reads | make test (fetch_rate) |
| SAD array use, four contexts, no backpressure | | 69 % | make test (search_util) |
| Setup slack at 333 MHz, slow corner, layout estimate | 0 ps or more | +32 ps | make synth |
| Setup slack of the netlist before any buffering | | -1,437 ps | make synth |
| Cells, registers, area | | 543,755 cells, 88,299 registers, 197,671 um2 | make synth |
| Mutants killed | 30 drawn, at most 2 waived | 28 of 28 run, 2 waived | make mutants |
| Tests | | 43 unit and 40 top-level tests pass, model self-test 41 checks | make test |

## Known issues

The known issues are listed below, each with its reason.

- Not built yet, and rejected by the submit check: 8x8, 32x32 and 64x64
  blocks, two references in the fetch-to-search path at the top level (the
  fetch engine and search controller carry both, the submit check refuses
  TWO_REF), 10-bit samples, the spatial and co-located predictors, the field
  write-back, and early exit at the top level (built and tested in the search
  unit).
- The throughput target (2,720 cycles per CTU) and the traffic target (1.15)
  are not measured under their stated conditions, because those need two
  references and 10-bit samples.
- The fetch engine's stripe rate at 8 bits is 5.9 bytes per cycle against the
  20 of the fetch specification. A 64-byte burst, which is one 8-bit stripe row,
  bounds 32 reads at 200 cycles of latency to 10.2 bytes per cycle, and current
  CTU reads share the IDs. The 20 bytes per cycle apply to the 128-byte bursts
  of the 10-bit layout, which is not built.
- Timing is met only by the synthesis estimate of the layout, with 32 ps to
  spare. Place and route (make pnr) is not built yet, so no routed slack, hold
  check or equivalence proof exists.
- The results store is 22.5 kbit of flip-flops, and the four reuse register
  arrays take about 26,500 um2. Both are candidates for area work.
- slang reports nine unused-port warnings (the write channels of the field
  write-back, the captured field parameters, and two search inputs kept for
  other block sizes). Verilator waives the same cases in rtl/lint/waivers.vlt.
- Line and branch coverage, formal proofs and make pnr are not in the flow yet.
- Mutants 8 and 18 survived and are waived because no test can see them: one
  selects a destination code that never occurs, the other changes word bits
  that the windows ignore while their valid is low.
- An abort that is held behind a drain or a pending done trailer flushes every
  job queued when it acts, including jobs submitted after the abort was
  written. The interface specification states this.
- The register port takes at most one write and one read every two cycles.
