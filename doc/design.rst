======================================
Kiang-ME Motion Estimation Engine: Design
======================================

.. sectnum::

This document describes the units inside ``kme_top`` and the contracts between
them. What is seen at the block's ports is specified in the interface
document. Widths, fields and offsets are named in ``rtl/include/kme_defs.vh``.

Units
=====

The block is built from the units listed below.

================  =====================================  ==========================================
Unit              Modules                                Function
================  =====================================  ==========================================
Job control       kme_regs, kme_job_ctrl, kme_ctu_walk   Registers, submit check, job queue, frame
                                                         start, abort, error, trailers, interrupt
Fetch engine      kme_fetch                              AXI4 reads of stripes and current CTUs,
                                                         edge replication
Window memory     kme_window (one per reference),        Reference rings with the column guard,
                  kme_cur_buf, kme_ram_sp                current CTU slots, RAM wrapper
Reuse registers   kme_reuse (one per context)            20x20 neighborhood of each context
SAD array         kme_sad_array                          256 differences, tree, accumulation, cost
Search            kme_search and its submodules          CTU tracking, dispatch, four contexts,
                                                         issue, visited filter, cap
Results           kme_results                            Record store, ordering, stream, trailers
================  =====================================  ==========================================

Conventions
===========

Coordinates
-----------

Inside the block x and y are extended coordinates, the picture coordinate plus
64 (``KME_COORD_OFS``). Every sample that any window can hold then has a
non-negative index. A word is 16 samples of one row starting at an extended x
that is a multiple of 16, and its index is x >> 4. A stripe is four words
starting at a multiple of 64. Ring row r holds extended row y with
y mod 128 = r, and ring word w holds word index i with i mod 16 = w.

Tiles and pairs
---------------

A tile bus (``KME_TILE_BITS``) holds 16x16 samples of 10 bits. Sample (i, j),
row i and column j, is at bits ``10*(16*i+j) +: 10``. A mask bus holds bit
``16*i+j`` for sample (i, j). A pair bus (``KME_PAIR_BITS``) holds two words of
16 containers of 16 bits. Bits 255:0 are the lower word and bits 511:256 the
upper, and container j of a word is at bits ``16*j +: 16``. At 8 bits a
container holds the zero-extended sample.

Handshakes
----------

Every ``*_valid`` and ``*_ready`` pair transfers in a cycle where both are high.
A valid, once raised, is held with its payload stable until the transfer.
Response buses (``rs_*``, ``out_*``) have no ready and arrive a fixed number of
cycles after the request transfer. ``job_clear`` is a one-cycle pulse at frame
start that returns every unit's per-job state to its reset value.

Job Control
===========

``kme_regs`` holds the register file and decides each submit. A submit that
passes the check while ``queue_level`` is below 2 pulses ``job_push`` with the
packed job entry (``KME_J_*`` fields). ``kme_job_ctrl`` holds the two queued
entries and the running one, and drives ``job_active``. It instantiates the
CTU walk for the search controller. ``job_stop`` rises when an abort or an error
is accepted and stays high until the next ``job_clear``.

A job is done when ``search_done`` and ``fetch_idle`` are both high. Job
control then hands a trailer command with status done to the results unit and
waits for ``trl_sent``. After an abort or error it waits for ``fetch_idle``
and ``search_idle``, hands over the running job's trailer and then one flushed
trailer for each job that was queued at the acceptance, each after the
previous ``trl_sent``. If a job is queued, ``job_clear`` is pulsed two
cycles after the last ``trl_sent``, or two cycles after a push into an empty
queue of an idle engine. ``search_done`` and ``fetch_idle`` are ignored in the
``job_clear`` cycle, because they still describe the previous job then.
Register writes of SUBMIT and ABORT reach job control one cycle after the
write is accepted, and every event to the register block is registered.

``kme_ctu_walk`` emits one descriptor per CTU in raster order after
``start``, with the CTU's column and row indices and the first, last-in-row and
last-of-picture flags. The picture has ceil(W/64) by ceil(H/64) CTUs.
``stop`` ends the walk.

Fetch Engine
============

``kme_fetch`` owns the AXI4 read channels. It runs two walks of its own over the
job's CTUs, one for current CTUs and one for reference bands, and arbitrates
their requests on AR. Each read in flight has its own ID, and the ID indexes a
descriptor of its destination, so R beats of different bursts can arrive in any
order. The number of reads in flight never exceeds ``prm_rd_limit``.

Reference bands
---------------

The band of CTU row r covers picture rows 64r - RY to 64r + 63 + RY. Its
stripes run from stripe 0 (extended x 0 to 63) to the stripe holding word
(64*(C-1) + 127 + RX) >> 4, where C is the number of CTU columns. At the start
of band r the fetch engine waits until ``row_release`` has pulsed r times in
the job (never for band 0), then pulses ``gd_restart`` with band r and word 0
on each used window. It then claims stripes in order with ``gd_claim``, one
stripe only while hi - lo <= 12, writes every row of the stripe, and pulses
``gd_land`` when the stripe's last write has been accepted and every earlier
stripe has landed.

Within a stripe each band row y is written from source row clamp(y, 0, H-1).
The band rows that map to one source row form one write entry with a repeat
count, so row 0 and the rows above it are one entry, and so are row H-1 and
the rows below it. Each source row is read once per stripe. For the columns:

* stripe 0 lies wholly left of the picture, so the beat holding column 0 is
  read and sample 0 fills every word;
* a stripe wholly right of column W-1 reads the beat holding column W-1 and
  fills every word with sample W-1;
* any other stripe reads the beats that hold columns up to W-1, and columns
  past W-1 are filled with sample W-1.

Current CTUs
------------

CTU number k of the job goes to slot k mod 4 of the current CTU buffer, once
``cb_slot_full`` shows that slot empty. Rows y0 to min(y0+63, H-1) are read,
each as the beats holding columns x0 to min(x0+63, W-1). Rows and columns
outside the picture are not written. ``cb_fill_done`` pulses with the slot after
the slot's last write has been accepted.

Errors and stop
---------------

On the first R beat with a response other than OKAY, ``err_valid`` pulses once
with the burst's start address, its source and the response. From then on, and
whenever ``job_stop`` is high, no AR is issued, R beats are accepted and
dropped, and no stripe lands and no slot fills. ``idle`` is high when no read
is in flight and nothing is waiting to be written, which also happens in the
middle of a job, so job control combines it with ``search_done``. A failed
response that arrives after ``job_stop`` can still pulse ``err_valid``, and job
control ignores it.

A restart must never meet a land that the window still holds back. This
follows from the order of events: ``row_release`` for a row comes only after
the row's last CTU was dispatched, which needed the band's last stripe to be
resident.

Window Memory
=============

Ring and banks
--------------

Each ``kme_window`` holds a ring of 128 rows by 16 words. It is built from 32
single-port banks of 64 words of 256 bits (``kme_ram_sp``), one bank per ring
row mod 16 and word parity. Ring row r and ring word w are at bank
(r mod 16, w mod 2), address {r >> 4, w >> 1}.

Writes
------

A write entry holds ``wr_row``, ``wr_count`` (1 or more), ``wr_word`` (an even
word index), ``wr_en`` and a pair. It writes ring rows wr_row to
wr_row + wr_count - 1 (mod 128), the lower word of the pair to word ``wr_word``
when ``wr_en[0]`` is set and the upper word to ``wr_word`` + 1 when
``wr_en[1]`` is set. One ring row is written per write cycle. Entries wait in a
landing FIFO. A read is served in every cycle that has one, unless the FIFO
holds more than half its depth, in which case a write is done and
``rd_ready`` is low.

Reads
-----

A read of origin (``rd_x``, ``rd_y``) returns the tile whose sample (i, j) is
ring sample (rd_x + j, rd_y + i) on ``rs_tile``, with ``rs_tag``, exactly
``KME_WIN_RD_LAT`` cycles after the request transfer. It uses word rd_x >> 4
when ``rd_use[0]`` is set and word (rd_x >> 4) + 1 when ``rd_use[1]`` is set.
The requester sets ``rd_use[1]`` only when rd_x mod 16 is not zero. Samples of
unused words are zero. A neighborhood read of a context whose center sits at
-RX in the leftmost block column can start two samples left of extended x 0.
``rd_x`` then wraps modulo 8192, only the upper word is used, and the guard
compares word indices modulo 512.

Column guard
------------

The guard keeps a band number and the word indices lo <= mid <= hi with
hi - lo <= 16. Words in [lo, mid) are resident. Words in [mid, hi) are being
filled.

==============  ===========================================================
Command         Effect
==============  ===========================================================
gd_restart      band, lo, mid and hi are set to the given band and word
gd_claim        hi increases by 4
gd_land         mid increases by 4, once every write accepted before or in
                the same cycle has been written to the RAM
gd_release      lo is set to the given word, which is at least lo and at
                most mid
job_clear       band 0, lo, mid and hi 0
==============  ===========================================================

A restart never comes with a claim, a land or a land still held back, and
``job_clear`` also empties the landing FIFO. Reads accepted before
``job_clear`` still return their tiles. The hazard rule, checked by assertions in ``kme_window_sva``, is: a read uses
only words in [lo, mid), a write goes only to words in [mid, hi), and
hi - lo never exceeds 16.

Current CTU buffer
------------------

``kme_cur_buf`` holds four slots of 64x64 containers in 16 banks, one per row mod
16. Row y and tile column c of slot s are at bank y mod 16, address
{s, y >> 4, c}. A write entry holds slot, row, the tile column ``wr_tcol`` of
the lower word and ``wr_en``. The upper word goes to tile column
``wr_tcol`` + 1. A read returns the tile (``rd_trow``, ``rd_tcol``) of a slot
``KME_CB_RD_LAT`` cycles after the request transfer. A read is not accepted
while writes to its slot are waiting. ``slot_full[s]`` rises the cycle after
``fill_done`` for slot s and falls the cycle after ``release_valid`` for it.

SAD Array
=========

``kme_sad_array`` takes one tile pair per cycle and never stalls. It computes the
256 masked absolute differences, the sixteen 4x4 sums, the four 8x8 quadrant
sums and the tile sum. ``in_first`` starts a candidate's accumulation and
``in_last`` ends it. Tiles of one candidate may have bubbles between them and
never interleave with another candidate. For a single-tile candidate
``in_first`` and ``in_last`` are both set. With ``in_quad_en`` the candidate's
SAD is quadrant ``in_quad`` (0 top-left, 1 top-right, 2 bottom-left,
3 bottom-right) of its single tile. ``out_valid`` pulses ``KME_SAD_LAT``
cycles after each ``in_last`` tile with that tile's ``in_tag``, the SAD and
the cost, which is the SAD plus the ``in_vcost`` given with the last tile.

Reuse Registers
===============

``kme_reuse`` holds a 20x20 array N of samples. ``load_valid`` writes
N[4*qy + i][4*qx + j] = tile(i, j) for the whole tile. ``shift_valid`` moves
the array so that N'[r][c] = N[r + dy][c + dx] for every r and c where the
source exists, and leaves the rest unchanged. When both come in one cycle the
shift is applied first. ``out_tile`` is registered: in the cycle after
``sel_x`` and ``sel_y`` are given, sample (i, j) of ``out_tile`` is
N[sel_y + i][sel_x + j] as it was when they were given.

Search
======

CTUs and dispatch
-----------------

The search controller takes CTU descriptors from job control and keeps at most
two CTUs in search. CTU number k uses results half k mod 2 and current slot
k mod 4. Before any search of a CTU is dispatched, it has been allocated a
results half (``res_ctu`` transfer with the CTU's record count), its slot is
full, and for every used reference the guard shows band = CTU row and
mid > (64*col + 127 + RX) >> 4. Searches are dispatched in record order, each
to a free context.

In 16x16 mode the blocks of CTU (col, row) are at x0 = 64*col + 16*bj and
y0 = 64*row + 16*bi for bi, bj in 0 to 3, and a block is searched when both
are inside the picture. The searched blocks form a rectangle of nc by nr
blocks, and block (bi, bj) with reference ref has record index
(bi*nc + bj)*nref + ref.

When the oldest CTU in search has finished every search, its slot is released
with ``cb_release_valid``. If the next CTU is in the same row, each used
window gets ``gd_release`` with word (64*(col+1) + 64 - RX) >> 4. If the CTU
was the last of its row, ``row_release`` pulses once. ``done`` is set once the
last CTU of the picture has finished and stays set until ``job_clear``.
``idle`` is high when no search is in flight. With ``job_stop`` high no new
CTU is taken and no new search is dispatched, and searches in flight finish.

Contexts and issue
------------------

Each of the four contexts runs one search as the interface document's search
order fixes it. A context first reads its current tile from the current CTU
buffer. Predictor points read their reference tile from the window. For the
diamond rounds the context loads the 20x20 neighborhood of the center into
its reuse registers with four window reads at offsets (0 or 4, 0 or 4) from
the center's origin minus (2, 2), and after a move it shifts the array and
refills at most three of those tiles. Window reads are clipped to the
window's words with ``rd_use``.

Each cycle the issue stage takes the next context in round-robin order that
has a point ready and whose operand source is free. The operands reach the SAD
array two cycles after issue, whichever source they come from. The loop from
issue to the context's best-cost update is at most 12 cycles. The vector cost
is looked up in the cost table during the two operand cycles.

Bits 1:0 of every read and SAD tag name the context. Window tags also carry a
neighborhood-read flag and the tile position in bits 4:2.

Results are written to the results unit as each search finishes, in any
order, with the record index and the half of its CTU. Two contexts that finish
in one cycle are reported one after the other.

Results
=======

``kme_results`` allocates halves in order, stores each finished search at
{half, index}, and sends records in record order as the stream accepts them.
A half is freed after its last record is sent. A trailer command is accepted
when no record of the job is waiting to be sent in order. The unit then drops
any stored records that follow a gap, sends the trailer with the job's record
count (zero for a flushed job), and pulses ``trl_sent`` when it is accepted.
