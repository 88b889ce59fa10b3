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
pass of the current block, while that pass drains. Every slot is issued even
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
later one replaces it only on a strictly lower cost. At the slot with
``ln_round_end`` each lane pulses ``dec_valid`` with its best candidate,
offset, SATD, cost and vector cost, after the update of that slot. The two
lanes report in the same cycle. The best point carries over from round 1 to
round 2 and is reset by the first slot of the next block's center.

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
and pulses ``trl_sent``.

Record Input
============

``kme_frac_input`` opens at ``job_clear`` and closes under ``job_stop``, after
a failure and after a trailer. While open, ``s_axis_tready`` is high when the
FIFO has room for one more record. It walks the expected sequence of records
and checks each beat with the job's tag. Records that pass go into a FIFO of
``KME_FRAC_IN_DEPTH`` entries on a ``kme_ram_sp`` macro, and the unit gathers
the records of one block into its block output register (``blk_*``),
reference 1 in the upper half, which is zero with one reference.
``in_done`` is set when the done trailer passes its checks and stays set until
``job_clear``. ``in_err_valid`` pulses once with the code and beat index of the
first failure, and ``in_err_code`` holds the code until ``job_clear``.
``in_flush`` pulses for a flushed trailer.

Job Control
===========

``kme_job_ctrl`` is instantiated with ``JOB_W``, ``TAG_LSB``, ``WIDTH_LSB``
and ``HEIGHT_LSB`` set from the ``KME_FJ_*`` layout. Its ``end_flush`` input
ends the running job with status flushed, as an abort would stop it, without
flushing the queue. The top level forms ``search_done`` from the sequencer's
``done`` and the input's ``in_done``, and offers an input failure on the
error inputs with source ``KME_SRC_INPUT`` in cycles without a read error.
