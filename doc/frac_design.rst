======================================================
Kiang-ME Fractional Refinement Engine: Design
======================================================

.. sectnum::

This document describes the units inside ``kme_frac_top`` and the contracts
between them. What is seen at the block's ports is specified in the
fractional refinement engine's interface document. Widths, fields and
offsets are named in ``rtl/include/kme_frac_defs.vh``, which includes the
integer engine's ``kme_defs.vh``.

Units
=====

The block is built from the units listed below. The fetch engine, the windows
and the current CTU buffer are the integer engine's modules, and job control
is the integer engine's ``kme_job_ctrl`` with the refinement engine's job
layout given by parameters.

================  ==========================================  ==========================================
Unit              Modules                                     Function
================  ==========================================  ==========================================
Job control       kme_frac_regs, kme_job_ctrl, kme_ctu_walk   Registers, submit check, job queue, frame
                                                              start, abort, error, trailers, interrupt
Record input      kme_frac_input                              Tag rule, checks, input FIFO, blocks
Fetch engine      kme_fetch (FIELD = 0)                       Reference stripes and current CTUs, read
                                                              only
Window memory     kme_window (two), kme_cur_buf, kme_ram_sp   Reference rings with the column guard,
                                                              current CTU slots
Sequencer         kme_frac_seq                                CTUs, blocks, candidates, skip rule,
                                                              region reads, releases, record order
Lanes             kme_frac_lane (two), kme_frac_interp,       Interpolation, SATD, accumulation, vector
                  kme_frac_satd                               cost, best point
Bi-prediction     kme_frac_bi                                 Bi samples, SATD and cost
Results           kme_frac_results                            Output FIFO, record beats, trailers
================  ==========================================  ==========================================

Conventions
===========

The integer engine's conventions hold: extended coordinates (picture
coordinate plus 64), tile buses of 16x16 samples of 10 bits with sample (i, j)
at bits ``10*(16*i+j) +: 10``, valid and ready handshakes, and ``job_clear``
as a one-cycle pulse at frame start. An 8x8 bus holds sample (i, j) at index
8*i + j: ``10*(8*i+j) +: 10`` for samples (``KME_FRAC_PIX_BITS``) and
``17*(8*i+j) +: 17`` for intermediate predictions (``KME_FRAC_INT_BITS``, two's
complement). Offsets d = (dx, dy) are 3-bit two's complement values in
quarter samples relative to 4v, the integer vector of the block's record.

Sequencer
=========

CTUs
----

The sequencer takes CTU descriptors from job control's walk. CTU number k of
the job uses current slot k mod 4. A CTU is open when its slot is full and,
for every used reference, the guard shows band = CTU row and
mid > (64*col + 127 + RX) >> 4, the integer engine's rule. The blocks of the
CTU are then taken from the record input in record order, and their number
follows from the picture size and block size. After the last read of the
CTU's last block has transferred, the sequencer pulses ``cb_release`` for the
slot, ``gd_release`` with word (64*(col+1) + 64 - RX) >> 4 on each used window
when the next CTU is in the same row, and ``row_release`` when the CTU is the
last of its row. ``done`` rises after the last CTU of the walk is released and
the records of its last block are pushed, and stays high until ``job_clear``.
Under ``job_stop`` no CTU is taken and no block is started, a block under
refinement finishes and pushes its records, and ``idle`` rises once no block
is under refinement and no result is awaited.

Slots
-----

A block of size N at (bx, by) is refined as 8x8 tiles. The tiles are those
whose top-left sample lies inside the picture, in raster order, and their
number T is ceil(min(N, W - bx) / 8) times ceil(min(N, H - by) / 8). Each
issue slot is one (candidate, tile) pair and goes to both lanes in lockstep.
A slot issues a window read on each used reference and one read of the
current CTU buffer in the same cycle, only when all of those ports are ready.
The slot's descriptor (``ln_*``) leaves the sequencer ``KME_FRAC_RD_LAT`` (3)
cycles later, in the cycle that the window and current tiles reach the lanes.

The slots of a block are issued in three rounds, tile-major inside each
candidate: for each candidate in order, its T tiles in raster order.

1. Center and half round: candidates 0 to 8, 9T slots.
2. Quarter round: candidates 9 to 16 around each lane's own half-round best,
   8T slots. It starts when both lanes' decisions of round 1 are known.
3. Final pass, only with two references: candidate 17 at each lane's best
   point, T slots. It starts when the decisions of round 2 are known.

The center and half round of the next block can issue right after the final
pass of the current block, while that pass drains. Its quarter round waits
until the block before it has pushed all of its records, so the output order
holds whatever the bi unit's latency, and ``bi_vcost`` never changes before
the bi unit has used it. Every slot is issued even
when a lane skips its candidate, so the two lanes stay in lockstep and the
round ends are seen by both. A lane that skips gets ``ln_eval`` clear. With
one reference, lane 1 gets ``ln_eval`` clear in every slot and its outputs are
ignored.

The fields of a slot are listed below. Fields named per lane carry lane 0 in
the low half and lane 1 in the high half.

================  =========  ==================================================
Field             Per lane   Meaning
================  =========  ==================================================
``ln_slot``       no         A slot is present in this cycle
``ln_first``      no         First tile of the candidate
``ln_last``       no         Last tile of the candidate
``ln_round_end``  no         Last slot of a round: the lane reports its best
``ln_final``      no         Slot of the final pass
``ln_cand``       no         Candidate number, 0 to 17
``ln_quad``       no         Quadrant of the 8x8 tile in its aligned 16x16
                             current tile: bit 0 from x, bit 1 from y
``ln_row_mask``   no         Bit i set when tile row i lies inside the picture
``ln_eval``       yes        The lane evaluates this slot
``ln_dx/dy``      yes        Candidate offset d
``ln_sel_x/y``    yes        Column and row of the region that holds the
                             integer anchor of the tile's sample (0, 0)
``ln_base_x/y``   yes        4(v - pmv) of the lane's record, for the vector
                             cost
================  =========  ==================================================

Region reads
------------

For the tile at (tx, ty) of a block with integer vector v, the candidates of
all rounds read reference columns tx + vx - 4 to tx + vx + 11 and rows
ty + vy - 4 to ty + vy + 11, a 16x16 region. The region's origin is clamped
into the CTU's integer window, x into [x0 - RX, x0 + 48 + RX] and y into
[y0 - RY, y0 + 48 + RY], so that the read never touches a word or ring row
outside the window. Every sample that the clamp drops belongs only to
candidates that the skip rule removes. The read uses word origin >> 4 and,
when origin mod 16 is not zero, the word after it.

For candidate d the integer anchor of tile sample (0, 0) is
(tx + vx + (dx >> 2), ty + vy + (dy >> 2)), and ``ln_sel_x`` and ``ln_sel_y``
give its position in the region, 0 to 8. A fractional phase reads columns
sel - 3 to sel + 11 of the region and an integer phase reads sel to sel + 7,
so a slot that is evaluated never needs a sample outside the region.

Decisions
---------

Each lane accumulates the tile SATDs of a candidate from ``ln_first`` to
``ln_last``, adds the vector cost at the last tile and compares. The first
evaluated candidate of a block (always the center) sets the best point, and a
later one replaces it only on a strictly lower cost. Only the last slots of
rounds 1 and 2 carry ``ln_round_end``. At such a slot each lane pulses
``dec_valid`` with its best candidate, offset, SATD, cost and vector cost,
after the update of that slot. The two lanes report in the same cycle. The
best point carries over from round 1 to round 2 and is reset by the first
slot of the next block's center. The final pass is framed by ``ln_final`` and
``ln_last`` and gives no decision.

The decision latency, from the issue of a round's last slot to
``dec_valid``, is planned at 20 cycles or fewer. It is the sum of
``KME_FRAC_RD_LAT``, the lane's input register, ``KME_FRAC_INTERP_LAT``,
``KME_FRAC_SATD_LAT`` and the accumulation, cost and compare stages.

Final pass and bi-prediction
----------------------------

In the final pass each lane evaluates its best point once more for every
tile. The lane sends the intermediate prediction of the tile, the current
8x8 tile and the row mask on ``fin_*``, with ``fin_first`` and ``fin_last``
from the slot. The bi unit forms the bi samples, their SATD and the
accumulated block SATD, and at the last tile adds ``bi_vcost``, the sum of the
two lanes' best vector costs, which the sequencer holds from the decision of
round 2 until the next block's decision of round 2.

Records and room
----------------

The sequencer pushes the records of a block on ``rec_*`` in output order: the
uni record of each reference once both decisions of round 2 are known, and
the bi record when the bi unit reports. A block starts only when the results
unit has room for all of its records. The sequencer keeps a count of free
output entries, takes a block's records from it when the block starts, and
adds one for each ``rec_free`` pulse, which the results unit gives as a record
leaves on the stream. The count starts at ``KME_FRAC_OUT_DEPTH``. The results
unit accepts a trailer command once its FIFO is empty, sends the trailer beat
and pulses ``trl_sent`` when the stream takes it. ``trl_sent`` is low in reset.

Record Input
============

``kme_frac_input`` opens at ``job_clear`` and closes under ``job_stop``, after
a failure and after a trailer. While open, ``s_axis_tready`` is high when the
FIFO has room for one more record and its write stage is not full. It walks
the expected sequence of records and checks each beat with the job's tag.
Records that pass go into a FIFO of ``KME_FRAC_IN_DEPTH`` entries on a
``kme_ram_sp`` macro, and the unit gathers the records of one block into its
block output register (``blk_*``), reference 1 in the upper half, which is
zero with one reference. ``in_done`` is set when the done trailer passes its
checks and stays set until ``job_clear``. ``in_err_valid`` pulses once with
the code and beat index of the first failure, and ``in_err_code`` holds the
code until ``job_clear``. ``in_flush`` pulses for a flushed trailer.

Job Control
===========

``kme_job_ctrl`` is instantiated with ``JOB_W``, ``TAG_LSB``, ``WIDTH_LSB``
and ``HEIGHT_LSB`` set from the ``KME_FJ_*`` layout. Its ``end_flush`` input
ends the running job with status flushed, as an abort would stop it, without
flushing the queue. The top level forms ``search_done`` from the sequencer's
``done`` and the input's ``in_done``, and offers an input failure on the
error inputs with source ``KME_SRC_INPUT`` in cycles without a read error.

Sequencer Structure
===================

The sequencer is built of three modules. ``kme_frac_seq`` takes CTUs from the
walk, opens them by the integer engine's rule and takes their blocks into a
staging register once the output room covers the block's records. The
geometry of the staged block (skip margins, window bounds, tile counts, mask of
the last tile row and the vector cost base) is formed by ``kme_frac_seq_geom``
and loaded into ``kme_frac_seq_issue`` in the cycle that the previous block's
last slot is generated, so blocks follow each other without a bubble. The CTU
register frees as soon as the CTU's last block is taken, so the next CTU can
open while that block still issues.

The issue holds one slot register. Its reads leave in the cycle that every
used port is ready, which gives one slot per cycle while a round issues
(54,336 slots in 54,336 cycles in the unit test's rate row). The descriptor
follows through a delay of ``KME_FRAC_RD_LAT`` stages, and the region select
is formed in its first stage from the clamp's move and the candidate offset.
The unclamped origin can lie four columns left of extended x 0 (a vector of
-64 at block x 0), so it is carried with a sign bit.

The skip rule reduces to four flags per block and reference. A candidate
passes when each offset component is zero or the flag of its sign is set. The
negative flag needs 4 columns of margin on the left and 3 on the right of the
block at the integer vector, and the positive flag the reverse. Rows follow in
the same way.

Records are pushed from the round 2 decision, reference 1 one cycle after
reference 0, and the bi record from the bi result. A tail register holds the
last block after its final slot until its records are pushed. The record count
of the results unit is cleared when each trailer is accepted, so the running
job's trailer carries its own count and the flushed trailers of queued jobs
carry 0.

Interpolation
=============

``kme_frac_interp`` takes one 16x16 region per cycle and gives the 8x8
intermediate prediction P and the uni samples U three cycles later
(``KME_FRAC_INTERP_LAT``). Each filter holds two sets of coefficients, phase 1
and phase 2. Phase 3 is phase 1 applied to the mirrored samples, so the region
is flipped in that dimension at the input and the filtered tile is flipped
back after the filter of that dimension. The integer phase is a third mode of
the same filter, in which every tap but tap 3 is forced to zero. The sum is
then 64 times the centre sample, and the shift by shift1 after the horizontal
filter gives the sample shifted left by shift3, because 6 - shift3 = shift1.
Every case therefore goes through one horizontal pass to A and one vertical
pass to P.

Each filter forms 15 shift-add rows and a constant row. A negative row is the
inverted value, and its +1 is collected in the constant row. A tree of 4:2
compressors reduces the 16 rows to a carry-save pair, and one adder adds the
pair. U is taken from the same pair with 2^(5+shift3) added in one more 3:2
layer, because ((x >> 6) + 2^(s-1)) >> s equals (x + 2^(5+s)) >> (6+s), so P
and U need one adder each and the two adders work in parallel.

The stages are listed below.

=====  ====================================================  ===========
Stage  Contents                                              Register
=====  ====================================================  ===========
1      Region flip, row and column alignment                 2,250 bits
2      120 horizontal filters, shift1, column flip-back      1,920 bits
3      64 vertical filters, P, rounding, clamp, row flip     1,728 bits
=====  ====================================================  ===========

Window rows and columns 3 to 10 take any shift from 0 to 15 through a
logarithmic shifter with zero fill, which the integer phase needs. The other
rows and columns serve fractional phases only, so a 2-way select on bit 0 of
the shift is enough. A select outside its range gives some sample of the
region or zero, and never an unknown value. Full adders of the filter trees
are about two fifths of the unit's area, the alignment and flip selects about
a quarter, and registers a tenth.

SATD
====

``kme_frac_satd`` gives (S + 2) >> 2 of one tile four cycles after its input
(``KME_FRAC_SATD_LAT``). The transform is two passes of an 8-point fast
Walsh-Hadamard butterfly in natural order (``kme_frac_hadamard8``), which
matches H[k][l] = (-1)^popcount(k & l). Magnitudes of at most 65,472 are
summed by a 4:2 compressor tree in 19 bits, and the rounding +2 enters as a
3:2 layer ahead of the final 19-bit add.

=====  ========================================================  ==========
Stage  Contents                                                  Register
=====  ========================================================  ==========
1      Masked differences, row butterflies (12 to 14 bits)       896 bits
2      Column butterflies (15 to 17 bits)                        1,088 bits
3      Absolute values, 64 rows to 16                            304 bits
4      16 rows to 2, rounding, final add                         17 bits
=====  ========================================================  ==========

Record Input Structure
======================

The input decodes each beat in the cycle it is taken. A beat whose TAG differs
from ``IN_TAG`` is counted in ``dropped`` and discarded. A beat with the job's
tag is checked against the next expected record, held as registers of the
expected block position and reference, the CTU column and row and a done
flag. The walk steps by the block size inside the CTU row, then to the next
block row of the CTU, then to the next CTU, then to the next CTU row, and a
block is expected only when its top-left sample lies inside the picture. Every
step is a 13-bit addition and comparison on registered values.

``s_axis_tready`` is a register, gated by ``job_stop``, ``job_clear`` and the
reset. It is low in the ``job_clear`` cycle, because the clear would drop a
beat taken then, so a beat offered in that cycle stays on the stream and the
new job takes it in the next cycle. It is set in the cycle after ``job_clear``
and cleared in the cycle after a failing beat or a trailer with the job's tag.
It is also cleared when the occupancy, which counts every record taken and not
yet handed to the sequencer, reaches ``KME_FRAC_IN_DEPTH``, and while both
entries of the write stage are full. It never depends on the TVALID or TDATA
of its own cycle, so a withdrawn beat has no effect. The beat index of a
failure equals the number of records taken, because every earlier beat with
the job's tag passed.

A passing record is packed into a 50-bit entry (block position in 8-sample
units, vectors, predictors and flags) and enters a write stage of two entries
in the cycle after it is taken. The FIFO memory is a 128x64 ``kme_ram_sp``
that serves one access a cycle, and reads have priority. The memory is read
in every cycle in which it holds a record and the two-entry prefetch stage of
flops has room for one more, a read in flight included. Writes take the other
cycles, and an entry that finds the memory empty with no read in flight goes
straight from the write stage to the prefetch stage. A beat taken in a cycle
in which the memory is read waits in the second entry of the write stage,
and ready drops in the next cycle while both entries are full. The input
therefore loses at most one beat for each record read, and takes beats at one
per cycle while the memory is empty. The occupancy limit still applies to
every record from its take until the sequencer takes its block, so the
integer engine sees a FIFO of ``KME_FRAC_IN_DEPTH`` records.

The block register loads one record per cycle from the prefetch stage,
reference 0 into the low halves and reference 1 into the high halves, and
raises ``blk_valid`` once every reference of the block is present. While the
block register is empty and every record of the next block has been taken,
``blk_valid`` rises within 3 cycles, whatever the input stream does. This is
the input's share of the completion bound, proved by frac_input_wait
(``make formal``) and asserted in the unit, top-level and system benches. With
records back to back at 8x8 and two references, and with bursts of 128 beats
into an empty FIFO after pauses of 3,000 cycles, the sequencer never waits on
the input (make test-frac, rows frac_perf_b8_input_wait and
frac_burst_b8_input_wait).
``job_clear`` empties the write stage, the memory pointers, the prefetch
stage, the block register and the occupancy.

Lanes
=====

Each lane takes its slot descriptor together with the 16x16 region of its
window and the 16x16 current tile. The 8x8 current tile of ``ln_quad`` is
selected in front of the input register, so the lane registers 640 current
bits instead of 2,560. The interpolator runs for every slot that is evaluated
or final. The current tile and the row mask are delayed by
``KME_FRAC_INTERP_LAT`` registers to meet its output, and the uni prediction
then goes to the lane's own ``kme_frac_satd``. Slots that are neither
evaluated nor final still travel through the control pipeline, because a
round end must reach the decision even when the skip rule removed its
candidate.

The vector cost is formed while the tile is interpolated. The stage after the
input register adds d to the vector base, takes the magnitude and clips it to
63 for x and y, and the next stage reads both table entries and adds them.
The cost accumulator is loaded with this vector cost at the first tile of a
candidate, so the cost of a candidate is complete with its last tile SATD and
the compare with the best point shares the accumulation cycle, which holds one
24-bit add and one 24-bit compare. The sequencer holds d and the vector base
steady over the tiles of a candidate, and the lane's checker asserts it.

The lane's stages are listed below. Cycle 0 is the cycle in which a slot is at
the lane's ports, IL is ``KME_FRAC_INTERP_LAT`` (3) and SL is
``KME_FRAC_SATD_LAT`` (4).

================  ==========================================  ==========================
Cycle             Work                                        Registered
================  ==========================================  ==========================
0                 Quadrant select                             Slot, region, current tile
1                 base + d, magnitude, clip to 63             Table indices
2                 Table reads and add                         Vector cost
1 to IL           Interpolation                               Current tile, row mask
IL+1 to IL+SL     SATD                                        Control, vector cost
IL+SL+1           Accumulation, cost and compare              Best point, dec_valid
================  ==========================================  ==========================

``dec_valid`` follows a round-end slot at the lane by IL + SL + 2 = 9 cycles,
so the decision latency from the issue of a slot is 3 + 9 = 12 cycles, inside
the planned 20. ``fin_*`` follow a final slot by IL + 1 cycles. The first slot
of candidate 0 outside the final pass opens a block and clears the best point.
Final-pass slots bypass the lane's SATD and never change the best point. When
no candidate of a block is evaluated, as in lane 1 with one reference, the
decision fields hold their last value and the sequencer ignores them. The
best point registers are reset, so these fields are never unknown.

Bi-prediction
=============

The bi unit takes the final-pass outputs of both lanes in one cycle. For each
sample it adds P0, P1 and 2^(14-BD) as a 19-bit signed sum, shifts it
arithmetically by 15 - BD and clips it to the range of BD bits. The bi samples
are registered with the current tile and row mask of lane 0, and the unit's
own ``kme_frac_satd`` measures the tile. The accumulation stage adds each tile
SATD to the block sum and, at the last tile, the bi vector cost sampled with
that tile. The result follows the last tile by ``KME_FRAC_SATD_LAT`` + 2
cycles. No state outlives a block, so frame start needs no action in this
unit.

Completion Bound
================

Every block leaves within a bound counted from the first cycle in which the
sequencer's intake offers it (``blk_valid`` with the block in the block
register) to the cycle in which the stream takes its last record beat.
Records leave in block order, so the bound of a block includes the blocks
offered before it that have not yet left. The wait of a block's records in the
record input, from the write of its last record into the input FIFO to the
block register, is bounded with the record input, and the whole bound of a
block is the sum of that bound and the one below.

A block of T tiles holds the issue for a period P, and a block that finds the
engine empty needs a latency A from the cycle it is offered to its last beat.
Both are listed below in cycles.

==========  ==========  ==========
References  Period P    Latency A
==========  ==========  ==========
1           17T + 14    17T + 31
2           18T + 27    18T + 46
==========  ==========  ==========

The period holds one slot per cycle for 17 slots a tile (18 with the final
pass), 14 idle cycles from the last slot of round 1 to the first slot of round
2 (the read latency of 3, the lane's 9, the decision register and the change
of round) and, with two references, 13 idle cycles before the final pass. The
next block's round 1 issues right behind the last slot, and its round 2 never
waits for the tail block, whose records are pushed 15 cycles after its last
slot while its round 1 and decision take at least 23. The latency adds 3
cycles from the offer to the first slot (the staging and issue registers), the
decision or the bi result after the last slot, and 2 cycles through the
results unit. A 64x64 block with two references has T = 64, P = 1,179 and
A = 1,198.

The bound of a block is A of the block plus P of every block offered before it
that has not left, counted in cycles without a stall. A stall is a cycle that
the environment holds up, and the stalls are listed below with the limit that
the checker asserts for each.

===========  ========================================================  =================
Stall        Condition                                                 Asserted limit
===========  ========================================================  =================
Output       ``m_axis_tvalid`` is high and ``m_axis_tready`` low       None
Read grant   A slot waits for a window or current buffer port          4,096 in a row
CTU open     A block waits at the intake and no CTU is open            None
Output room  A block waits at the intake for output room               None
===========  ========================================================  =================

The bound holds for stalls of any length. The output sink may hold
``m_axis_tready`` low for as long as it likes, and a CTU opens only once the
fetch engine has loaded its current slot and window stripes, which takes as
long as the memory takes to answer. Neither wait is limited, so the checker
counts them and reports the longest of each run. The output room returns as
records leave, so its stalls end with those of the output. A read grant waits
only while the port's own write queue is more than half full, and that queue
drains in every cycle without a granted read, so its limit is a property of
the design. The record input reads its FIFO memory ahead of writes, so a block
whose records are all in the FIFO reaches the block register within 3 cycles
(see Record Input Structure), and an input transfer never holds it back.

The checker ``rtl/sva/kme_frac_bound_sva.sv`` is bound to ``kme_frac_top`` in
the top-level and system benches. It asserts the bound for every block, the
read grant limit and the contracts that the proof below assumes, so a run that
breaks an assumption fails. The bound is not checked while ``job_stop`` is
high, because the sequencer then takes no new block and the blocks left in the
FIFO never leave. The checker's log line gives the blocks checked, the least
slack, and the longest output and CTU open waits of the run.

Proof of the bound
------------------

``make formal`` proves the bound in ``dv/formal/frac_bound`` for one and for
two references. The proof takes ``kme_frac_seq`` and ``kme_frac_results`` as
they are and replaces the lanes and the bi unit by their latency contract. It
tracks every block from its offer with its tile count and its remaining budget,
which each cycle without a stall lowers by one, and asserts that the oldest
block's budget never falls below zero. The stalls are free inputs with no
limit, and so are the CTU walk, the guards, the read grants, the output ready
and the trailer command. Each reference count has two tasks:

* The state task proves by k-induction, with a base case of 10 steps and an
  induction of 4, the invariants that relate the sequencer's registers to the
  tracked blocks. They tie the issue block's phase, candidate and tile to its
  remaining count to the last slot, place each round end and final pass in
  the read and lane pipelines, and count the records in the results unit and
  the output room.
* The bound task assumes those invariants and proves by k-induction, with a
  base case and an induction of 2 steps, that the budget of every block
  covers its remaining time with no further stall, and hence the bound. The
  remaining time of a block follows from its place (intake, stage, issue, tail
  or output) and the records ahead of it.

The cover tasks reach, with a ready environment, a block that leaves with no
budget to spare, so the latency A is exact, and a block that leaves while
another follows it, at step 68 with two references and at step 52 with one. The planted fault generates slots only into
an empty slot register, so slots issue every second cycle, and the state tasks
find it. The bound tasks rest on the state tasks and are not run with the
fault.

The proof assumes what is listed below, and every assumption is asserted in
every run of the top-level and system benches.

================================================================  ==================================================
Assumption                                                        Asserted by
================================================================  ==================================================
Both lanes decide 9 cycles after a round's last slot reaches      ``kme_frac_bound_sva.sv`` (a_decision_latency)
them and at no other time
The bi unit reports 10 cycles after the final pass's last slot    ``kme_frac_bound_sva.sv`` (a_bi_latency)
reaches the lanes and at no other time
An offered block stays, unchanged, until it is taken              ``kme_frac_bound_sva.sv`` (a_block_held)
A block lies inside the picture on its block grid, and the width  ``kme_frac_bound_sva.sv`` (a_block_inside)
is a multiple of 8
The job parameters stay fixed from one frame start to the next    ``kme_frac_bound_sva.sv`` (a_job_held)
A frame start comes only while the sequencer is idle              ``frac_seq_records_sva.sv`` (a_clear_idle)
================================================================  ==================================================

The proof starts from reset, which clears the same registers of the
sequencer and the results unit as a frame start, and has no ``job_stop``,
under which the checker does not check the bound either. At a frame start the
lanes hold no round end and no final pass, because the sequencer is idle. The
tile count of a block is computed from its position and the picture size, and
the geometry unit's tile grid is proved equal to it.

Synthesis
=========

``make synth-frac`` synthesizes ``kme_frac_top`` at the slow corner of ASAP7
with the SRAM macros, against the 3.0 ns clock and the port delays of
``syn/kme.sdc``. The netlist has 547,789 cells, 62,279 registers and an area
of 196,074 um2, and it meets the clock by 112 ps by the layout estimate and
with no failing path before buffering. The two interpolators take most of the
cells. The ten worst paths of the estimate are listed below.

=====  ======  ======  ===================================================  ===================================================
Slack  Cells   Fanout  Start                                                End
=====  ======  ======  ===================================================  ===================================================
112    38      228     g_lane[0].u_lane.u_interp.half_x_s1_reg              g_lane[0].u_lane.u_interp.inter_reg[127]
114    40      158     g_lane[0].u_lane.u_interp.half_x_s1_reg              g_lane[0].u_lane.u_interp.inter_reg[1759]
119    37      228     g_lane[0].u_lane.u_interp.half_x_s1_reg              g_lane[0].u_lane.u_interp.inter_reg[15]
121    32      319     g_lane[1].u_lane.u_interp.half_x_s1_reg              g_lane[1].u_lane.u_interp.inter_reg[1454]
827    12      61      u_fetch.u_rd.beat_id_reg[3]                          m_axi_rready
1305   2       1       u_regs.irq_reg                                       irq
1472   2       25      u_job_ctrl.clear_reg                                 s_axis_tready
1480   3       16      u_regs.w_held_reg                                    s_axil_wready
1680   13      26      s_axil_araddr[5]                                     u_regs.r_data_reg[1]
1690   13      26      s_axil_araddr[5]                                     u_regs.r_data_reg[5]
=====  ======  ======  ===================================================  ===================================================

Slack is in picoseconds. No path misses the clock, so none was pipelined
further. The four tight paths run from the horizontal filter's half-phase
register, whose fanout of 150 to 320 the layout would buffer, through the
horizontal filter into the intermediate rows. Replicating that register per
column group is the first step if the layout misses there.

Layout
======

``make pnr-frac`` lays out ``kme_frac_top`` whole in the OpenROAD flow, from
the netlist of ``make synth-frac``. It uses the settings of ``syn/config.mk``
and the constraints of ``syn/kme.sdc`` and ``syn/kme_reset.sdc``, which the
integer engine's ``make pnr`` uses too. The make variable ``KME_DESIGN``
selects the top level. Setup is timed at the slow corner (WC) and hold at the
fast corner (BC), and every port has its own minimum and maximum delay. Every
input but the clock is driven by a BUFx2 cell of the library and every output
drives 2 fF. The clock uncertainty is 50 ps for setup and 20 ps for hold.

The floorplan and the repair settings are listed below.

============================  ==============================================================
Setting                       Value
============================  ==============================================================
Die                           580 x 580 um, core 5 um inside each edge
Macros                        80 fakeram7_64x256 and 1 fakeram7_128x64, 124,800 um2, 2 um halo
Placement density             0.55
Hold margin before routing    20 ps, after clock tree synthesis and after global routing
Hold margin after routing     5 ps, on extracted wires
============================  ==============================================================

The macros take about 152,000 um2 with their halos and the cells about
71,000 um2 before buffering. Hold repair after clock tree synthesis added
13,232 buffers for 5,008 ends that missed the margin, and the repair after
global routing added 10,062 more for 1,357 ends.

The figures of the routed layout are listed below. Each was measured by
``make pnr-frac`` and is printed by ``syn/layout_summary.py``. The router's
rule violations are counted by a check of the final database, after the
repair on the routed wires has routed its changes.

============================================  ==============  ============================
Figure                                        Target          Measured
============================================  ==============  ============================
Setup slack, slow corner, routed              0 ps or more    +463.9 ps, TNS 0
Hold slack, fast corner, routed               0 ps or more    +17.5 ps, TNS 0
Setup slack at the fast, hold at the slow     0 ps or more    +1176.7 ps, +57.5 ps
Router DRC violations, unrouted nets          0               0, 0
Cells (without fill, decap, tap), registers                   629,441, 62,069
Cell area, utilization outside the macros                     80,976 um2, 0.405
Stage time, peak memory                                       55.9 minutes, 8.8 GB
============================================  ==============  ============================

The five worst setup paths end at the record input's ready register, the
register port's write data and the fetch engine's beat registers, all behind
input ports, and the interpolator's paths are not among them. The five worst
hold paths end at job control's parameter registers and the lanes' current
sample pipeline. Global routing ended with 952 tracks above capacity on 951
gcell edges, which detailed routing cleared. The stage time was taken on four
threads of a machine shared with other runs.
