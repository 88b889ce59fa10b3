=========================================
Kiang-ME Motion Estimation Engine: Design
=========================================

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
Fetch engine      kme_fetch                              AXI4 reads of stripes, current CTUs and
                                                         co-located rows, field writes, edge
                                                         replication
Window memory     kme_window (one per reference),        Reference rings with the column guard,
                  kme_cur_buf, kme_ram_sp                current CTU slots, RAM wrapper
Reuse registers   kme_reuse (one per context)            20x20 neighborhood of each context
SAD array         kme_sad_array                          256 differences, tree, accumulation, cost
Search            kme_search and its submodules          CTU tracking, dispatch, four contexts,
                                                         issue, visited filter, cap
Predictors        kme_pred                               In-CTU vectors, left column, line
                                                         buffer, co-located buffer, field beats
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
packed job entry (``KME_J_*`` fields). The check applies every rule of the
interface document's Submit check section.

``kme_job_ctrl`` holds the two queued entries and the running one, and drives
``job_active``. It instantiates the CTU walk for the search controller.
``job_stop`` rises when an abort, an error or a flushed end is accepted and
stays high until the next ``job_clear``. Register writes of SUBMIT and ABORT
reach job control one cycle after the write is accepted, and every event to
the register block is registered.

Completion and drain
--------------------

A job is done when ``search_done`` and ``fetch_idle`` are both high. The top
level ANDs the predictor unit's ``idle`` into ``fetch_idle``, so the field
writes of the last CTU are complete before the job ends. Job control then hands
a trailer command with status done to the results unit and waits for
``trl_sent``. After an abort or error it waits for ``fetch_idle`` and
``search_idle``, hands over the running job's trailer and then one flushed
trailer for each job that the abort or error owns, each after the previous
``trl_sent``. If a job is queued, ``job_clear`` is pulsed two cycles after the
last ``trl_sent``, or two cycles after a push into an empty queue of an idle
engine. ``search_done`` and ``fetch_idle`` are ignored in the ``job_clear``
cycle, because they still describe the previous job then.

The layout of the job entry is set by the parameters below, so that another
engine can use the queue with an entry of its own. Job control reads only the
tag, width and height from the entry.

==============  ======================  =====================================
Parameter       Default                 Use
==============  ======================  =====================================
``JOB_W``       ``KME_JOB_W``           Entry width of the queue and
                                        ``job_active``
``TAG_LSB``     ``KME_J_TAG_LSB``       Lowest bit of the 16-bit tag
``WIDTH_LSB``   ``KME_J_WIDTH_LSB``     Lowest bit of the picture width
``HEIGHT_LSB``  ``KME_J_HEIGHT_LSB``    Lowest bit of the picture height
==============  ======================  =====================================

Flushed end
-----------

``end_flush`` is a one-cycle request that ends the running job with status
flushed. ``kme_top`` ties it low, and the fractional refinement engine drives
it. The job stops as on an abort: ``job_stop`` rises, the drain waits for
``fetch_idle`` and ``search_idle`` with STATUS.DRAINING set, and the job's
trailer is then handed over with status flushed. No queued job is flushed, and
no DONE, ERROR or ABORTED event is raised, although ``ev_job_end`` reports the
trailer as it does every other one. The next queued job starts after
``trl_sent`` as after a done trailer.

In the running state the requests of one cycle are taken in the order abort,
error, ``end_flush``. An ``end_flush`` in the cycle that the job completes is
dropped and the job ends done, as an abort in that cycle leaves the done
trailer in place. ``end_flush`` is ignored in every other state. An abort
accepted during the flushed drain is held as during an error drain, and its
scope is the whole queue level because this drain owns no queued job.

Abort scope
-----------

An abort or error owns the jobs queued in the cycle that it is accepted, and
flushes them from the head of the queue. A push in the same cycle is not
counted, because the queue level is taken before it. Jobs pushed later stay
queued, and the first of them starts once the flushed trailers are sent. The
registers that hold the scope are listed below.

===================  =====  ==================================================
Register             Bits   Contents
===================  =====  ==================================================
``flush_left_reg``   2      Jobs still to flush for the running abort or error
``abort_pend_reg``   1      An abort is held
``abort_scope_reg``  2      Jobs the held abort owns, behind those of
                            ``flush_left_reg``
===================  =====  ==================================================

An abort accepted while a job runs, and every error, load the queue level into
``flush_left_reg`` at once. An error is never held, because every transaction
of a job completes before the job can end.

An abort accepted while a done trailer waits, or during the drain of an
earlier abort or error, is held. Its scope is the queue level less
``flush_left_reg``, because the jobs at the head still belong to the drain
under way. The held abort acts when the trailers pending at its acceptance are
sent, as an abort while no job runs, and flushes ``abort_scope_reg`` jobs.
A held abort that owns no job sets ABORTED in the cycle that the last of those
trailers ends, so a job submitted after it starts two cycles after that
``trl_sent``, as after any other trailer. An abort in the completion cycle of
the running job is held in the same way with the queue level as its scope.

A second abort held before the first one acts takes the larger scope, and the
two act as one with a single ABORTED event. ``STATUS.BUSY`` and
``STATUS.DRAINING`` stay set while an abort is held.

CTU walk
--------

``kme_ctu_walk`` emits one descriptor per CTU in raster order after
``start``, with the CTU's column and row indices and the first, last-in-row and
last-of-picture flags. The picture has ceil(W/64) by ceil(H/64) CTUs.
``stop`` ends the walk.

Fetch Engine
============

``kme_fetch`` owns the AXI4 manager port. It runs two walks of its own over
the job's CTUs, one for current CTUs with their co-located field rows and one
for reference bands, and arbitrates their reads round robin on AR. Each read
in flight has its own ID, and the ID indexes a descriptor of its destination,
so R beats of different bursts can arrive in any order. The number of reads in
flight never exceeds ``prm_rd_limit``. Field write-back uses AW, W and B and
shares nothing with the read side, so a read never waits behind a write.

The modules of the unit are listed below.

===================  ==========================================================
Module               Function
===================  ==========================================================
kme_fetch_span       RY times the reference pitch, count of row releases
kme_fetch_cur_path   Current path, copied (kme_fetch_cur) or reduced
kme_fetch_cur        Current CTU walk, co-located reads, slot fills
kme_fetch_lowcur     Lowres CTU walk, full-resolution row reads, slot fills
kme_fetch_reduce     2:1 reduction of current rows on arrival
kme_fetch_band       Band walk of one reference, stripe claims and lands
kme_fetch_read       Read address issue and read data landing
kme_fetch_ar         Arbitration, free ID list, descriptor table, read limit
kme_fetch_rd         R beats to write entries, edge fill, 10-bit masking
kme_fetch_field      Field beats to AW and W, response count
===================  ==========================================================

The parameter ``REDUCE`` (default 0) selects the reducing current path of the
lookahead engine, with ``kme_fetch_lowcur`` and ``kme_fetch_reduce`` in place
of ``kme_fetch_cur``. It is described in the Kiang-ME Lookahead Engine: Design
document. The inputs ``prm_cur_width``, ``prm_cur_height``, ``prm_ref_pitch``
and ``prm_no_ref`` that it brings are tied to ``prm_width``, ``prm_height``,
``prm_pitch`` and 0 in this engine.

Layouts
-------

A beat holds 32 samples in the 8-bit layout and 16 containers in the 10-bit
layout. A stripe row segment is therefore two beats (64 bytes) or four beats
(128 bytes), and a current CTU row is read the same way. The landing path
keeps bits 9:0 of each container and writes zero to bits 15:10. The write
entries are built as follows.

===========  ===================================  ===================================
Destination  8-bit beat k                         10-bit beat k
===========  ===================================  ===================================
Window       Word 2k of the stripe, both words    Word k, ``wr_word`` = stripe word
                                                  + 2(k >> 1), one word enabled
Current      Tile columns 2k and 2k+1, the upper  Tile column k, lower word only
             one only when it holds a picture
             column
===========  ===================================  ===================================

Edge replication is the same at both depths. Every beat of a read except the
last is wholly inside the picture. In the last beat the columns from the
descriptor's limit onward take the edge sample (column W-1, or column 0 for
stripe 0). When the last beat leaves words of the stripe unwritten, the rest
of its pair is filled with the edge sample in the same entry, and a second
pass over the beat writes the other pair. A stripe outside the picture is one
single-beat read followed by that second pass.

Reference bands
---------------

The band of CTU row r covers picture rows 64r - RY to 64r + 63 + RY. Its
stripes run from stripe 0 (extended x 0 to 63) to the stripe holding word
(64*(C-1) + 127 + RX) >> 4, where C is the number of CTU columns. At the start
of band r the walk waits until ``row_release`` has pulsed r times in the job
(never for band 0), then pulses ``gd_restart`` with band r and word 0 on each
used window. It then claims stripes in order with ``gd_claim``, one stripe
only while hi - lo <= 12, issues one read per source row of the stripe, and
pulses ``gd_land`` when the stripe's last write has been accepted and every
earlier stripe has landed.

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

Current CTUs and co-located rows
--------------------------------

CTU number k of the job goes to slot k mod 4 of the current CTU buffer, once
``cb_slot_full`` shows that slot empty. When ``prm_coloc`` is set the walk
first reads the CTU's unit rows inside the picture, one single-beat read each
at FRD_BASE + (4*row + urow) * FIELD_PITCH + 32*col, and each beat leaves on
``cl_wr_*`` with the slot and unit row. It then reads rows y0 to
min(y0+63, H-1), each as the beats holding columns x0 to min(x0+63, W-1). Rows
and columns outside the picture are not written. Every read of the slot,
co-located or not, is counted, and ``cb_fill_done`` pulses with the slot once
the last of them has landed, so the predictors hold a CTU's co-located entries
before any of its searches can start.

The field row address advances by 4 * FIELD_PITCH with each CTU row, as the
picture address advances by 64 * PIC_PITCH, so no multiplier is needed on the
read side.

Field write-back
----------------

``kme_fetch_field`` takes one ``fw_*`` beat at a time from the predictors.
It forms FWR_BASE + (4*row + urow) * FIELD_PITCH + 32*col in three cycles
(the unit row is split into 2-bit digits that select 0, 1, 2 or 3 times the
pitch), then raises AW and W together. Every write is a single beat with
``AWID`` 0, ``WLAST`` set and ``WSTRB`` taken from the beat. Because all
writes share one ID, responses return in issue order, and the addresses of up
to four writes waiting for B are kept in a FIFO. A new AW is raised only while
that FIFO has room. Field beats are at most four per CTU, so the rate of one
beat per five cycles is far above what the predictors offer.

When ``prm_field_wr`` is clear, beats are taken and dropped.

The parameter ``FIELD`` of ``kme_fetch`` (default 1) keeps the field path.
With ``FIELD`` = 0, as in the fractional refinement engine, a generate leaves
out ``kme_fetch_field`` and ``kme_fetch_cur`` drops its co-located reads. The
write channel outputs, ``fw_ready`` and ``cl_wr_*`` are then constant zero,
the field parameters, ``fw_*`` and the AW, W and B inputs are unused, and
``idle`` and ``err_*`` depend on the read side alone.

Read issue
----------

``kme_fetch_ar`` takes one request per cycle from the three requesters and
hands it to the AR port through two registers, the AR register that drives
the port and a skid register behind it. A request is granted in a cycle when
a requester is valid, the registered issue flag is set, the skid register is
empty and the unit is not halted. The grant goes to the AR register when that
register is empty or ``m_axi_arready`` is high, and to the skid register
otherwise. A skid entry moves to the AR register as soon as the port accepts
the AR in front of it, and no request is granted in that cycle. At most one
AR therefore waits behind the port, and with ``m_axi_arready`` high a read
leaves every cycle.

Every granted read takes an ID from the free list, writes its descriptor and
counts as in flight from the grant, whichever register it sits in. The issue
flag is registered from the next-cycle count of reads in flight and of free
IDs, taken both with and without the grant of the current cycle, so a read
that completes in cycle t can be replaced by a grant in cycle t + 1 as
before. The flag is clear in the cycle after ``job_clear``.

Each requester keeps the address of its next read in a register one read
ahead of the request (``step_addr_reg``), so a grant only selects between
registers and no adder lies behind it. The band walker fills it in a cycle of
its own (``ST_STRIPE2``) before the first read of each stripe. The current
CTU walker fills it in ``ST_PREP`` before the first read of each CTU, and
also keeps the address of the CTU's first sample row and the row after it, so
the step from the last co-located read to the sample rows is a select as
well. Each stripe and each current CTU costs one more cycle than before.
``halt`` is the only input that is not registered at the grant, so a stop or
error blocks a grant in the cycle that it rises.

Errors and stop
---------------

The first response other than OKAY in a job, on R or on B, pulses
``err_valid`` once with its address, source and response. For a read the
address is the burst's start address and the source follows the destination
(``KME_SRC_REF0``, ``KME_SRC_REF1``, ``KME_SRC_CUR`` or
``KME_SRC_FIELD_RD``). For a write it is the failing write's AWADDR with
source ``KME_SRC_FIELD_WR``. A read and a write failing in the same cycle
report the read.

From then on, and whenever ``job_stop`` is high, no AR or AW is raised, R
beats and B responses are accepted and dropped, ``fw_ready`` is high and field
beats are dropped, and no stripe lands and no slot fills. An AR, AW or W
already raised stays until its transfer, as AXI requires. A read held in the
AR skid register has not been raised, so it is dropped and leaves the count
of reads in flight. Its ID stays out of the free list until ``job_clear``
rebuilds the list. ``idle`` is high when no read is in flight, nothing is
waiting to be written to a window or slot, no field beat is held and no write
waits for its response. This also happens in the middle of a job, so job
control combines it with ``search_done``. A failed response that arrives
after ``job_stop`` can still pulse ``err_valid``, and job control ignores it.

A restart must never meet a land that the window still holds back. This
follows from the order of events: ``row_release`` for a row comes only after
the row's last CTU was dispatched, which needed the band's last stripe to be
resident.

Read rate
---------

The fetch unit test measures the read rate at 3840x256 with two references,
RX 64, RY 32, 32 reads in flight, uniform latency of 100 to 300 cycles,
windows and slots always ready and an instant search (make test, rows
fetch_rate_8bit and fetch_rate_10bit). The results are listed below.

=========  =================  ==============  ===============  ===============
Layout     Stripe bytes per   All bytes per   Bound of 32      Cycles per CTU
           cycle              cycle           reads in flight
=========  =================  ==============  ===============  ===============
8-bit      7.67               9.82            10.14            1901
10-bit     14.80              18.99           20.28            1954
=========  =================  ==============  ===============  ===============

On average 31.6 of the 32 IDs are in use at both depths, so the rate is set by
the read size and the latency. A smaller stripe figure in a one-reference job
reflects the share taken by current CTU reads, which come from the same ID
pool. When destinations accept only part of the time, R beats wait in the
single landing register, so a blocked window holds back beats for the other
destinations. With every destination ready 60 % of the time the 10-bit rate
falls to 17.2 bytes per cycle.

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
landing FIFO.

Reads
-----

A read of origin (``rd_x``, ``rd_y``) returns the tile whose sample (i, j) is
ring sample (rd_x + j, rd_y + i) on ``rs_tile``, with ``rs_tag``, exactly
``KME_WIN_RD_LAT`` (3) cycles after the request transfer. It uses word
rd_x >> 4 when ``rd_use[0]`` is set and word (rd_x >> 4) + 1 when ``rd_use[1]``
is set. The requester sets ``rd_use[1]`` only when rd_x mod 16 is not zero.
Samples of unused words are zero. A neighborhood read of a context whose
center sits at -RX in the leftmost block column can start two samples left of
extended x 0. ``rd_x`` then wraps modulo 8192, only the upper word is used, and
the guard compares word indices modulo 512.

The read pipeline has three stages. A transferred request is registered at the
window input, and the banks are addressed from that register in the next
cycle. The bank data is aligned and registered in the cycle after. The choice
between a read and a write of the banks is therefore made from registers: a
registered read takes the banks, and otherwise the head of the landing FIFO is
written when the FIFO is not empty. ``rd_ready`` is high while the FIFO holds
at most half its depth, so a FIFO over half full gets a write cycle within one
cycle.

A read reaches the banks one cycle after the guard check at its transfer.
This is safe because a word that is released in the transfer cycle can be
written again only after a claim and a landing write, and such a write reaches
the banks two cycles after the transfer at the earliest.

Column guard
------------

The guard keeps a band number and the word indices lo <= mid <= hi with
hi - lo <= 16. Words in [lo, mid) are resident. Words in [mid, hi) are being
filled.

The commands are listed below.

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
``job_clear`` still return their tiles. The hazard rule, checked by assertions
in ``kme_window_sva`` at the read transfer and at the bank write, is: a read
uses only words in [lo, mid), a write goes only to words in [mid, hi), and
hi - lo never exceeds 16.

Current CTU buffer
------------------

``kme_cur_buf`` holds four slots of 64x64 containers in 16 banks, one per row
mod 16. Row y and tile column c of slot s are at bank y mod 16, address
{s, y >> 4, c}. A write entry holds slot, row, the tile column ``wr_tcol`` of
the lower word and ``wr_en``. The upper word goes to tile column
``wr_tcol`` + 1. A read returns the tile (``rd_trow``, ``rd_tcol``) of a slot
``KME_CB_RD_LAT`` (3) cycles after the request transfer. Like the window, the
buffer registers a transferred request at its input and addresses the banks
from that register, so a registered read takes the banks and a write goes in
every other cycle that has one. A read is not accepted while writes to its
slot are waiting. ``slot_full[s]`` rises the cycle after ``fill_done`` for
slot s and falls the cycle after ``release_valid`` for it.

SAD Array
=========

``kme_sad_array`` takes one tile pair per cycle and never stalls. It computes
the 256 masked absolute differences, the sixteen 4x4 sums, the four 8x8
quadrant sums and the tile sum. ``in_first`` starts a candidate's accumulation
and ``in_last`` ends it. Tiles of one candidate may have bubbles between them
and never interleave with another candidate. For a single-tile candidate
``in_first`` and ``in_last`` are both set. With ``in_quad_en`` the candidate's
SAD is quadrant ``in_quad`` (0 top-left, 1 top-right, 2 bottom-left,
3 bottom-right) of its single tile. ``out_valid`` pulses ``KME_SAD_LAT`` (6)
cycles after each ``in_last`` tile with that tile's ``in_tag``, the SAD and
the cost, which is the SAD plus the ``in_vcost`` given with the last tile.

Every input of the array comes from a register in the issue stage, so the
first stage holds only the 10-bit subtract, the absolute value and the mask.
The stages are listed below.

=====  =================================================  ===============
Stage  Function                                           Widest adder
=====  =================================================  ===============
1      Masked absolute differences                        10 bits
2      Row sums of four inside each 4x4 group             12 bits
3      4x4 group sums                                     14 bits
4      8x8 quadrant sums                                  16 bits
5      Tile sum and quadrant select                       18 bits
6      Accumulation and cost                              23 bits
=====  =================================================  ===============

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

Structure
---------

``kme_search`` holds the block mode registers and connects the modules of the
search controller, which are listed below. It instantiates the contexts and
their reuse registers four times, and every other module once.

=====================  =========================================================
Module                 Function
=====================  =========================================================
kme_search_ctu         CTUs in search, their offers to the results and predictor
                       units, the open rule, retire and releases
kme_search_dispatch    Sent and finished vectors, dependencies and the pick
                       register
kme_search_query       Reservation of the lowest free context, the query
                       register, answer routing and the predictor mask
kme_search_cur         Round-robin current tile reads of the contexts and the
                       read port's select by block size
kme_search_ctx         One search, with kme_search_ctx_pred,
                       kme_search_ctx_geom and kme_search_visited
kme_reuse              20x20 neighborhood of one context
kme_search_issue       Point issue, neighborhood reads, tile streams, operand
                       select and the vector cost (kme_search_vcost)
kme_sad_array          SAD and cost of one candidate per cycle
kme_search_finish      Round-robin pick of finished searches, the report
                       registers and the block row and column for dispatch
=====================  =========================================================

The round-robin pick and the one-hot encode are functions shared by
``kme_search_query``, ``kme_search_cur`` and ``kme_search_finish``. They are
kept in ``rtl/include/kme_search_rr_pick.vh`` and
``rtl/include/kme_search_encode.vh``, which are included inside each module
body and so carry no include guard.

CTUs in search
--------------

The search controller takes CTU descriptors from job control and keeps at most
two CTUs in search. CTU number k is held in entry k mod 2, which is also its
results half and its predictor half, and it uses current slot k mod 4. Each
CTU is offered to the results unit (``res_ctu`` with its record count) and to
the predictor unit (``pctu``) in walk order. Both offers are made only while
``job_stop`` is low, and an offer once made is held until it transfers.

A CTU is open for dispatch when the results unit and the predictor unit have
accepted it, its slot is full, and for every used reference the guard shows
band = CTU row and mid > (64*col + 127 + RX) >> 4. Once open, a CTU stays
open, because mid only grows within a band and the band moves on only after
the row is released.

For a block size N the blocks of CTU (col, row) are at x0 = 64*col + N*bj and
y0 = 64*row + N*bi for bi, bj in 0 to 64/N - 1, and a block is searched when
both are inside the picture. The searched blocks form a rectangle of nc by nr
blocks (at most 8 by 8), and block (bi, bj) with reference ref has record
index (bi*nc + bj)*nref + ref. A CTU therefore holds up to 128 searches in
8x8 mode, 32 in 16x16 mode, 8 in 32x32 mode and 2 in 64x64 mode. Every block
size needs the same window columns, so the open rule does not depend on it.

Dispatch by dependency
----------------------

``kme_search_dispatch`` keeps two 128-bit vectors per half, sent and finished,
indexed by the position {bi, bj, ref} with 3-bit block row and column. Larger
blocks use the low rows and columns of the same grid. Position order is record
order once the positions outside the picture and those of an unused reference
are left out. A search counts as finished from the cycle after its report on
``res_done``, which is the bus that the predictor unit records vectors from.

A search is ready when its CTU is open, it has not been sent, and, when
SPATIAL is set, the searches that give its spatial predictors for the same
reference have finished. The earliest ready search is handed out, the older
CTU first and then by record order, so a search can go ahead of an earlier one
that still waits. The dependencies follow the availability rule of
the Predictors section of the interface document, and an unavailable
neighbor is no dependency. They are listed below.

==================  ==========================================================
Neighbor            Dependency of search (bi, bj, ref)
==================  ==========================================================
Left                (bi, bj-1, ref) of the same CTU when bj > 0. For bj = 0,
                    (bi, 64/N - 1, ref) of the other half while it holds the
                    previous CTU of the same row (``ctu_chain``).
Above               (bi-1, bj, ref) of the same CTU when bi > 0.
Above-right         (bi-1, bj+1, ref) of the same CTU when bi > 0 and block
                    bj+1 lies inside the picture, which also keeps it inside
                    the CTU.
==================  ==========================================================

A neighbor in the CTU row above is never a dependency, because the band of a
row is fetched only after the row above was released, and the release of a
CTU follows all its reports. In 64x64 mode the only dependency is therefore
the left block in the previous CTU. The earliest unfinished search depends
only on earlier searches, which have finished, so it is always ready and
dispatch cannot deadlock. With SPATIAL clear there are no dependencies.

The pick is registered in two stages. The ready vector of both halves (256
positions, older CTU first) is registered with one any-bit per group of eight.
While the pick register is empty, a two-level priority encoder over the 32
groups and the eight positions of the chosen group loads it. The record index
and block position are formed from the pick register. A position held in the
pick register is masked as pending in the ready vector, so the one-cycle-old
vector never offers a search twice, and the register loads only while empty.
At most one search leaves every two cycles, and a search becomes ready three
cycles after the report of its last dependency. The offer is cut under
``job_stop`` and in the ``job_clear`` cycle, because a pick of a dropped CTU
stays in the register until ``job_clear``.

A pick transfers when a context is free and the query register is free or
transferring. The lowest free context is reserved, starts reading its current
tile in 8x8 and 16x16 modes, and the query (``pq``) is registered. Stream
backpressure stalls dispatch through the results allocation and never drops a
record.

Predictor query
---------------

The query register holds the half, slot, block position and reference until
``pq_ready``. The answer (``pa``) arrives ``KME_PRED_LAT`` cycles after the
transfer and is routed to the reserved context by the context number, which
travels along a shift register of the same length. The avail bits of the
answer are masked with SPATIAL and COLOC. A search is queried only after its
dependencies were reported at least one cycle earlier, which is the timing
that the predictor unit needs to return their vectors.

Retire and release
------------------

When the oldest CTU has sent every search and every one has finished, a
retire with ``prt_drop`` clear is offered to the predictor unit. The slot and
guard releases follow its transfer by one cycle: ``cb_release_valid`` for the
slot, ``gd_release`` with word (64*(col+1) + 64 - RX) >> 4 on each used window
when the next CTU is in the same row, and ``row_release`` when the CTU was the
last of its row. The next band therefore starts only after the predictor unit
holds the bottom vectors of the row. ``done`` is set in the cycle after the
retire of the last CTU transfers and stays set until ``job_clear``.

Under ``job_stop`` no CTU is taken, no offer starts and no search is
dispatched, and searches in flight finish. An oldest CTU with searches never
sent is dropped once its sent searches have finished and no offer of it is
pending. It gets a retire with ``prt_drop`` set when the predictor unit had
accepted it, and is dropped without a retire otherwise. A dropped CTU causes
no release. ``idle`` is high when no CTU is held, no context is busy and no
report is pending.

The ports to the predictor unit are listed below.

===============  ===  =====  ====================================================
Port             Dir  Width  Use
===============  ===  =====  ====================================================
``pctu_valid``   out  1      CTU entry, in walk order
``pctu_ready``   in   1      Low while the half holds a CTU not yet retired
``pctu_half``    out  1      Half k mod 2
``pctu_col``     out  6      CTU column
``pctu_row``     out  6      CTU row
``pctu_slot``    out  2      Current slot k mod 4
``pq_valid``     out  1      Query of one dispatched search
``pq_ready``     in   1      Query accepted
``pq_half``      out  1      Half of the search's CTU
``pq_slot``      out  2      Slot of the search's CTU
``pq_block_x``   out  12     Block x in picture samples
``pq_block_y``   out  12     Block y in picture samples
``pq_ref``       out  1      Reference
``pa_valid``     in   1      Answer, ``KME_PRED_LAT`` cycles after the query
``pa_avail``     in   4      Left, above, above-right and co-located available
``pa_left_*``    in   8/7    Left vector x and y
``pa_above_*``   in   8/7    Above vector x and y
``pa_aright_*``  in   8/7    Above-right vector x and y
``pa_coloc_*``   in   16/16  Co-located vector x and y
``pa_pmv_*``     in   8/7    Predicted vector x and y
``prt_valid``    out  1      Retire of the oldest CTU
``prt_ready``    in   1      Retire accepted
``prt_half``     out  1      Half of the retired CTU
``prt_drop``     out  1      The CTU was dropped under ``job_stop``
===============  ===  =====  ====================================================

Contexts
--------

Each of the four contexts runs one search as the interface document's search
order fixes it. After dispatch a context reads its current tile from the
current CTU buffer and waits for its predictor answer, and it starts the
predictor round once both have arrived. In 32x32 and 64x64 modes no tile is
read at dispatch, and the round starts with the answer.

The answer is registered with three derived values per predictor: the vector
cut to the vector width, a keep bit and an outside bit. A predictor is kept
when it is available, is not zero and differs from every earlier predictor of
the round, all compared as 16-bit vectors with unavailable ones taken as zero.
It is outside when \|px\| > RX or \|py\| > RY on its full width. The round
scans zero and the four predictors in order. A predictor that is not kept is
passed over without a flag, a kept one outside the window sets the edge flag,
and the rest are evaluated. A kept predictor inside the window fits the
vector width, so the cut is exact. The best point starts at zero, which is
always evaluated first. Predictor points read their reference tile from the
window, and the large diamond then starts around the best point.

The context keeps the pmv of its search and hands it to the results unit with
the finished search (``res_done_pmv_*``). The vector-cost indices of a point
are min(\|px - pmvx\|, 63) and min(\|py - pmvy\|, 63), computed when the point
is scanned and carried to the cost table lookup with the point.

An 8x8 block is searched in the aligned 16x16 tile that holds it. The current
tile, the candidate tile origin (tile origin plus the vector), the window
words and the neighborhood are those of a 16x16 block at the tile origin, and
the block's SAD is quadrant ((by >> 3) & 1)*2 + ((bx >> 3) & 1) of the tile,
taken with the SAD array's ``in_quad_en``. The tile never leaves the CTU, so
the window that the CTU opened with covers it.

For the diamond rounds the context loads the 20x20 neighborhood of the center
into its reuse registers with four window reads at offsets (0 or 4, 0 or 4)
from the center's origin minus (2, 2), and after a move it shifts the array
and refills at most three of those tiles. Window reads are clipped to the
window's words with ``rd_use``. In 32x32 and 64x64 modes the reuse registers
are not used, and every point, predictor or diamond, is read from the window
as a tile stream (see Tile streams). The reference register of a context is
reset, because it selects which window's responses the context sees.

The context is split into three modules. ``kme_search_ctx`` holds the state
machine, the scan, the best point and the neighborhood loads.
``kme_search_ctx_pred`` registers the predictor answer and gives the round
point for the scan index and for the index of a returned result.
``kme_search_ctx_geom`` derives the tile origin, the window words, the last
tile column and row and their sample masks from the block position.

Block mode
----------

``kme_search`` loads the job's block size into registers with ``job_clear``
and decodes it there into a stream bit (32x32 and 64x64) and a quadrant bit
(8x8). The contexts, the issue stage and the current CTU buffer port take the
block size from these registers, never from the job entry, because the job
entry bits fan out to the whole operand select.

Issue
-----

In 8x8 and 16x16 modes the issue stage takes, each cycle, the oldest point
among the contexts whose operand source is free (see Arbitration). The
operands reach the SAD array four cycles after issue, whichever source they
come from. The stages are listed below.

=====  ===============================================================
Cycle  Step
=====  ===============================================================
0      Issue. The window read transfers, and the context latches the
       reuse select.
1      The window addresses its banks from the registered read, and
       the sample mask is formed.
2      The window aligns the bank data, and the reuse registers see
       the select.
3      The window tile, the current CTU buffer tile and the reuse tile
       arrive. The operands are selected into registers, and the cost
       table is read.
4      The SAD array's difference stage.
=====  ===============================================================

The result of a point returns from the SAD array 10 cycles after issue, and
the context's best cost is updated in the next cycle, so the loop from issue to
the best-cost update is 11 cycles. The bound for this loop is 12 cycles.

Bits 1:0 of every read and SAD tag name the context. Window tags also carry a
neighborhood-read flag and the tile position in bits 4:2, and SAD tags carry
the point number of the round in bits 4:2.

Results are written to the results unit as each search finishes, in any
order, with the record index and the half of its CTU. Two contexts that finish
in one cycle are reported one after the other.

Every tile carries a sample mask. Only the last tile column and row of a
block can reach past the picture, so the context keeps the thermometer masks
of that column and row (from W - x and H - y of the tile origin) and the issue
stage applies them to the last tiles and a full mask to the others. In 8x8
mode the mask of the aligned tile also covers the block's quadrant.

Arbitration
-----------

Each window port is shared by the predictor points and the neighborhood reads
of the contexts on its reference. A read or a point is granted only in a
cycle in which its port is ready, so every grant transfers at once. The
rules below keep every request's wait bounded whatever the other contexts do.

Points are granted oldest first. An order register holds, for every pair of
contexts, which of the two has waited longer. A context becomes the youngest
when its point is granted and in every cycle in which it has no point, and
contexts that become the youngest together are ordered by number. A point
that cannot go, because its port is not ready or its port's turn belongs to
the reads, keeps its place, and younger points of other sources issue past
it.

Each port has a turn flag (``load_turn_reg``). The flag is set when a point
takes the port while a neighborhood read of that reference waits, and it is
cleared when a read is granted. While it is set, no window-sourced point of
that reference is granted, so a waiting read gets the port at its next ready
cycle. Neighborhood reads of one port are granted in round-robin order, and
the pointer moves past each granted context.

In 32x32 and 64x64 modes the stream owner is chosen in round-robin order over
the contexts with a point, whatever the ports' readiness, and the pointer
moves past each chosen owner (see Tile streams).

The bounds that these rules give are listed below. A wait counts only the
cycles in which the request's ports are ready, however many other cycles
pass.

=========================  ============  ==============================================
Request                    Wait, cycles  Reason
=========================  ============  ==============================================
Neighborhood read          7             At most three reads ahead in round-robin
                                         order, and at most one point before each read
                                         and before this one
Window point, 8x8, 16x16   7             At most three older points, and at most one
                                         turn of the reads before each and before
                                         this one
Reuse point, 8x8, 16x16    3             At most three older points. No port is
                                         needed, so every cycle counts.
Stream point, 32x32,       64            The rest of the current stream, two more
64x64                                    streams and its own 16 tiles, or the owner
                                         choice and three more streams
Current tile read          3             At most three reads ahead in round-robin
                                         order
Report                     3             At most three reports ahead in round-robin
                                         order
=========================  ============  ==============================================

The wait of a window point and of a neighborhood read counts the cycles in
which its own port is ready, that of a stream point the cycles in which both
window ports and the current CTU buffer are ready, and that of a current tile
read the cycles in which the buffer is ready. ``kme_search_issue_sva`` asserts
the first four bounds in every test, and the search_bound proof proves them in
the cycles in which every read port is ready.

Tile streams
------------

A point of a 32x32 or 64x64 block is a stream of 4 or 16 tiles. Tile (ti, tj)
pairs the window read at the point origin plus (16*tj, 16*ti) with the
current tile (trow + ti, tcol + tj) of the CTU's slot. Both reads transfer in
the issue cycle, and both return three cycles later (``KME_WIN_RD_LAT`` and
``KME_CB_RD_LAT``). Tiles that lie wholly outside the picture are skipped, so
the stream runs over the tile columns and rows up to the last one inside the
picture, in raster order. The window read uses the lower word, and the upper
word when x mod 16 is not zero. A point inside the window only touches words
that the CTU's open rule made resident.

One context owns the stream until the last tile of its point has been
issued, and no other point is issued meanwhile, so tiles of two points never
meet in the accumulator. The owner is chosen in round-robin order one cycle
ahead, or in the cycle of the previous point's last tile, because the current
CTU buffer's ``rd_ready`` depends on the slot that the read names. A tile
issues when the owner's window port and the buffer are both ready, and a cycle
without them is a bubble. The SAD array gets ``in_first`` with the first tile
and ``in_last`` with the last, and the vector cost travels with every tile and
is taken with the last. The point's grant, which the context counts as one
issued point, comes with the last tile. The current CTU buffer port follows
the job's block size. Contexts read their tile at dispatch in 8x8 and 16x16
modes, and the issue stage streams in 32x32 and 64x64 modes. The stream's
window reads are formed from registers and reach the window ports through the
last select, so the read path of single-tile points is the same as before.

The SAD of a 64x64 block accumulates at most 4096 differences of 1023, which
is 4,190,208 and fits the 22-bit accumulator. A stream point takes as many
array cycles as it has tiles.

Rate
----

The search unit test measures the SAD array use with four contexts, with the
loop of 11 cycles from issue to best-cost update (make test, rows search_util,
search_b8_util, search_b8_rate and search_b8_pred_wide, search_b32_pred_wide
and search_b64_pred_wide). The results are listed below. The first three cases have every stand-in always ready, and in
the 1928-wide cases the stand-ins are ready 70 to 90 % of the time.

=======================================================  ======  ==========  ==============
Case                                                     Block   Array busy  Cycles per CTU
=======================================================  ======  ==========  ==============
256x128, one reference, RX 32, RY 16, CAP 32             16x16   63 %        \-
256x128, one reference, RX 32, RY 16, CAP 32             8x8     68 %        \-
3840x64, two references, RX 64, RY 32, CAP 16, SPATIAL   8x8     72 %        4,935
1928x72, two references, RX 64, RY 32, CAP 16, SPATIAL   8x8     65 %        \-
and COLOC
1928x72, as above                                        32x32   71 %        \-
1928x72, as above                                        64x64   76 %        \-
=======================================================  ======  ==========  ==============

The 3840x64 case is one CTU row of the 8x8 throughput case without memory
latency. The top level measures the full case.

Completion bound
----------------

A context reports its search within the bound listed below, counted from its
dispatch and over the cycles in which both window ports, the current CTU
buffer and the predictor query port are ready. Cycles in which any of them is
not ready are not counted, however many there are. Every block size is
covered.

==============  =================  =======================
Block size      Bound, cycles      At CAP 16, CAP 32
==============  =================  =======================
8x8, 16x16      66 + 78 * CAP      1,314, 2,562
32x32, 64x64    351 + 534 * CAP    8,895, 17,439
==============  =================  =======================

The bound rests on the contracts of the units around the search controller,
which are listed below. Each is asserted in every simulation run by the
checker named with it, so a run that breaks one fails.

==================================================  ==========================
Contract                                            Checker
==================================================  ==========================
Each window tile returns ``KME_WIN_RD_LAT`` (3)     ``a_win0_return``,
cycles after its read transfers, with its tag       ``a_win1_return``
Each current CTU buffer tile returns                ``a_cb_return``
``KME_CB_RD_LAT`` (3) cycles after its read, with
its tag
The predictor answer returns ``KME_PRED_LAT`` (2)   ``a_answer_return``,
cycles after the query transfers                    ``a_answer_requested``
A SAD result returns 10 cycles after the grant of   ``a_result_returns``
its point, with the point's context
``job_clear`` comes only while the controller is    ``a_clear_when_idle``,
idle, and CAP holds while a context is busy         ``a_cap_held``
==================================================  ==========================

The checkers are in ``kme_search_sva``, which binds to every ``kme_search``
and so runs in the unit, top-level and system benches. The same module asserts
the bound for every search of every test (``a_search_bound``).

A search passes through the phases listed below. Each limit counts the
cycles that the phase can last, so the limits add up to the bound. W is the
wait of the round's points from the Arbitration section: 7 for the window
points of the predictor round, 3 for the reuse points of the diamond rounds
and 64 for every point of a tile stream.

=====================  ==========  ==============================================
Phase                  Cycles      Reason
=====================  ==========  ==============================================
Current tile and       8           The tile read waits for at most three other
answer                             contexts, goes out a cycle later and returns 3
                                   cycles after that. The answer returns 2 cycles
                                   after the query, which leaves in the first
                                   cycle. Tile streams read no tile here.
Neighborhood read      8           Up to four per diamond round of 8x8 and 16x16
                                   blocks, each granted within 7 cycles
Last tile and first    3           The last neighborhood tile returns 3 cycles
point                              after its grant, and the first point is
                                   scanned in that cycle.
Each further point     W + 1       The previous point waits at most W cycles and
                                   the next is scanned in the cycle of its grant.
Drain                  W + 11      The last point waits at most W cycles, its
                                   result returns 10 cycles after its grant and
                                   the round ends in that cycle.
Decision               1
Report                 4           Finished contexts are reported one per cycle
                                   in round-robin order.
=====================  ==========  ==============================================

The predictor round has no neighborhood reads and five points. In 8x8 and
16x16 modes it takes at most 3 + 4 * 8 + 18 + 1 = 54 cycles, and a large
diamond round at most 4 * 8 + 3 + 7 * 4 + 14 + 1 = 78. In 32x32 and 64x64
modes the rounds take at most 3 + 4 * 65 + 75 + 1 = 339 and
3 + 7 * 65 + 75 + 1 = 534 cycles. At most CAP diamond rounds follow the
predictor round, which gives 8 + 54 + 4 + 78 * CAP and
8 + 339 + 4 + 534 * CAP. Points that are passed over, skipped or found in the
visited filter only shorten a round. The 32x32 bound takes 16 tiles a point,
as the 64x64 one does, although a 32x32 point has at most four.

Predictors
==========

``kme_pred`` keeps the final vectors that later searches take as spatial
predictors, holds the co-located field entries of the CTUs in flight, computes
the pmv and writes the output field. It answers one query per cycle, exactly
``KME_PRED_LAT`` (2) cycles after the query transfer. ``kme_pred_retire``
runs the retire of a CTU: the line-buffer write and the field beats.

Port groups
-----------

The port groups of ``kme_pred`` are listed below. Every vector is two's
complement.

=========  ===========  =============================================================
Group      Handshake    Use
=========  ===========  =============================================================
``ctu_*``  valid/ready  CTU k enters half k mod 2 and uses current slot k mod 4
``q_*``    valid/ready  Predictor query of one dispatched search
``a_*``    pulse        Answer: avail bits, left, above, above-right, co-located, pmv
``f_*``    pulse        Finished search, the bus the search drives into the results
``rt_*``   valid/ready  Retire of a CTU, finished (``rt_drop`` 0) or dropped
``cl_*``   pulse        Co-located unit row from the fetch engine, always accepted
``fw_*``   valid/ready  Field beat to the fetch engine, one per unit row
=========  ===========  =============================================================

``ctu_ready`` is low while the half still holds an earlier CTU. ``q_ready`` is
low only in the cycles in which a retire writes the line buffer, which are at
most four in a row. ``idle`` is high when no retire is in progress and no field
beat is held. It falls in the cycle after a retire transfer, so ``done`` of the
search must be registered after that transfer.

Storage
-------

Vectors are kept on the 8x8 grid of the CTU. A block of any size is kept in
the grid cell of its top-left sample, at index {half, reference, by[5:3],
bx[5:3]}. Inside the CTU the neighbors of a block are one grid step of N / 8
cells away, and the step of a 64x64 block is 0 in three bits, so all its
neighbors come from the left column, the other half or the line buffer. The
stores are listed below.

==============  ==========================================  =========  =====================================
Store           Size                                        Built of   Written by
==============  ==========================================  =========  =====================================
In-CTU vectors  2 halves x 2 refs x 64 cells x 15 bits      Flops      Every finish
Left column     2 refs x 8 grid rows x 15 bits              Flops      Finish of a block whose right edge is
                                                                       a CTU edge inside the picture
Line buffer     2 banks x 256 entries x 32 bits             Macros     Retire, bottom block row of the CTU
Co-located      4 slots x 4 unit rows x 4 units x 64 bits   Flops      ``cl_wr_*``
==============  ==========================================  =========  =====================================

The line buffer holds one entry per block column at the job's block size, which
is 512 columns for 8x8 blocks in a picture 4096 wide. Block column c = bx / N
is in bank c mod 2 at address c / 2, so the above and above-right entries of a
query are in different banks and are read in one cycle. Its entry layout is
listed below. The y fields are sign-extended to a byte and the pad bit is not
read back.

=====  ===============
Bits   Field
=====  ===============
7:0    Reference 0 x
15:8   Reference 0 y
23:16  Reference 1 x
31:24  Reference 1 y
=====  ===============

Queries
-------

In the transfer cycle the availability bits are formed from the rules of the
interface document's Predictors section, the flop stores are read and the line
buffer read is issued. In the next cycle the line data are selected, every
unavailable predictor is set to zero and the component-wise median is taken.
The answer is registered after that. The source of each spatial predictor is
listed below.

====================  ===================================  ============================================
Predictor             Block position                       Source
====================  ===================================  ============================================
Left                  bx mod 64 not 0                      In-CTU vectors of the query's half
Left                  bx mod 64 = 0, bx > 0                Left column
Above, above-right    by mod 64 not 0                      In-CTU vectors of the query's half
Above, above-right    by mod 64 = 0, that CTU still held   In-CTU vectors of the other half, bottom row
Above, above-right    by mod 64 = 0, otherwise             Line buffer, columns c and c + 1
====================  ===================================  ============================================

The CTU above is still held only when the picture is one or two CTUs wide.
Then the above block, or the above-right block of a CTU's top-right block, can
lie in the previous CTU, which may not have retired yet. The other half is the
source when it is held and its column and row are those of the neighbor's CTU.

Retire
------

A retire with ``rt_drop`` 0 first writes the bottom block row of the CTU to
the line buffer, two block columns per cycle in both banks. The banks have no
write mask, so each entry is written whole with both references. The row data
are registered one cycle before the RAM write, and ``q_ready`` is low while
the RAM is written. Cycle 1 is the one after the retire transfer. The write
cycles per block size are listed below.

=====  ======================  ============  ======================
Block  Block columns per CTU   Write cycles  ``q_ready`` low in
=====  ======================  ============  ======================
8x8    8                       4             Cycles 2 to 5
16x16  4                       2             Cycles 2 and 3
32x32  2                       1             Cycle 2
64x64  1                       1             Cycle 2
=====  ======================  ============  ======================

A 64x64 block column writes only the bank of its own column. Entries of blocks
outside the picture are written as well, because no query reads them.

When ``prm_field_wr`` is set, one beat per unit row inside the picture then
follows in unit-row order. Unit u of the beat has its 8 strobe bytes set when
64 * col + 16u < W. Its data are the field entry of the interface document,
with reference 1 zero for a one-reference job and zero data for a unit without
strobes. Each unit takes the vector of the block that holds its top-left
sample. That is the unit's top-left 8x8 block in 8x8 mode, the unit itself in
16x16 mode and the enclosing block in 32x32 and 64x64 modes. The half is freed
in the cycle that the last beat is taken, or after the line-buffer write when
there are no beats. Under ``job_stop`` no new beat is loaded, a beat already
offered is held until it is taken, and the half is then freed. A retire with
``rt_drop`` 1 frees the half in the next cycle. ``job_clear`` returns every
control register to its reset value. The stores are not cleared, because every
entry is written in a job before it is read.

Ordering
--------

The stores are safe only with the order of events that the dependency
dispatch gives, and each case is listed here.

* A finish reported in cycle t is written at the end of t, and a query
  accepted in t + 1 reads the flops, so it sees the vector. The search
  dispatches a query only after every search that gives one of its spatial
  predictors has been reported.
* A left-column entry of grid row i is written by the right block of row i of
  CTU k and read by the first block of row i of CTU k + 1. The next write of
  the entry comes from the right block of row i of CTU k + 1, which depends
  through its left predictors on that CTU's first block of row i, so that
  query has been accepted earlier.
* The last CTU of a row does not write the left column. It can finish after
  the first CTU of the next row, which runs beside it and does not depend on
  it, has written its own right column.
* The retire of CTU (c, r) writes only the columns of CTU column c. Their
  old row r - 1 entries are read by the top row of CTU (c, r), which has
  finished, and by the above-right of the top-right block of CTU (c - 1, r).
  That query precedes the finish of the top-left block of CTU (c, r), which
  takes it as its left predictor.
* The top row of CTU k = (c, r + 1) reads the entries that CTUs (c, r) and
  (c + 1, r) wrote. In a picture at least three CTUs wide both are k - 2 or
  earlier, and their halves were freed, after the line-buffer write, before
  CTU k was accepted. In narrower pictures the other-half path above applies.
* A line-buffer write takes both banks for its cycles and ``q_ready`` is low.
  Queries of the top row are the only reads.
* The co-located rows of CTU k are written before its slot is full. The slot
  is filled again only after its release, which follows the last search of
  the CTU, so every query of CTU k reads its own rows.
* CTU k enters half k mod 2 only after CTU k - 2 is freed, so a held CTU's
  vectors are never overwritten while a query or the retire can read them.

With SPATIAL clear no spatial predictor is read, and the stores are written
only for the field beats.

Block sizes
-----------

The indexing of all four block sizes is covered by the unit test, which runs
8x8 jobs at widths from 64 to 4096 and mixes the sizes from one job to the
next.

Results
=======

``kme_results`` allocates halves in order, stores each finished search at
{half, index}, and sends records in record order as the stream accepts them.
A half is freed after its last record is sent. A trailer command is accepted
when no record of the job is waiting to be sent in order and no finish is
buffered. The unit then drops any stored records that follow a gap, sends the
trailer with the job's record count (zero for a flushed job), and pulses
``trl_sent`` when it is accepted.

Record store
------------

``kme_results_store`` holds 256 records of 103 bits in two banks. Since
release 1.1 a record holds the pmv of its search (15 bits) for the PMV fields
of the beat, and it still fits the two macros of each bank. The parts of the
store are listed below.

===============  ==============================  =============================
Part             Size                            Built from
===============  ==============================  =============================
Bank 0, bank 1   128 rows of 103 bits each       Two 128x64 macros per bank
                                                 through ``kme_ram_sp``, the
                                                 top 25 bits written as zero
Write buffers    Two finishes per bank           Flops
Valid bits       One per record address          Flops in ``kme_results``
===============  ==============================  =============================

Records of one job alternate between the banks in send order. The first record
of CTU k takes the bank parity p(k), with p(0) = 0 and
p(k+1) = p(k) xor (nrec(k) mod 2). Record i of a half whose parity is p sits
in bank (i mod 2) xor p, row {half, i >> 1}. The parity of each half is set at
its allocation and returns to 0 with the pointers at a trailer or
``job_clear``. Two reads issued in consecutive cycles therefore never use the
same bank.

A finish goes straight to its bank when that bank is not read in the cycle
and its buffer is empty. Otherwise it joins the bank's buffer. A bank that is
not read in a cycle writes the oldest finish of its buffer. Because a bank is
read at most every other cycle, a buffered finish reaches its bank within
three cycles. A read gives way only when its bank's buffer is full and a finish
for the same bank arrives in that cycle, which keeps the buffer from
overflowing. Four finishes in consecutive cycles aimed at the bank under read
fill a buffer to two and refuse no read.

The valid bit of a record is set when the record reaches its bank, not when
its search finishes, so a record is read only after it is in the store. The
bit is cleared when the read is issued.

Read pipeline
-------------

The read pipeline holds one read in flight, a skid beat and the output beat.
The next record in order is read when its valid bit is set and at most one of
those three places stays taken after the cycle's stream transfer. Read data
goes to the output beat when that is free or taken in the cycle, and otherwise
to the skid beat. The output beat loads from the skid beat first. With
``m_axis_tready`` high a record leaves in every cycle. When the stream is ready
and idle, a record that finishes in cycle t is offered by cycle t+4.

``idle`` is high when no half is held, no valid bit is set, both write
buffers are empty and the read pipeline and output beat are empty.


Layout
======

``make pnr`` lays out ``kme_top`` whole in the OpenROAD flow, from the netlist
of ``make synth``, with the settings of ``syn/config.mk`` and the constraints
of ``syn/kme.sdc`` and ``syn/kme_reset.sdc``. Setup is timed at the slow
corner (WC) and hold at the fast corner (BC), and every port has its own
minimum and maximum delay. Every input but the clock is driven by a BUFx2 cell
of the library and every output drives 2 fF. The clock uncertainty is 50 ps
for setup and 20 ps for hold.

The floorplan and the repair settings are listed below.

============================  ==============================================================
Setting                       Value
============================  ==============================================================
Die                           620 x 620 um, core 5 um inside each edge
Macros                        80 fakeram7_64x256, 4 fakeram7_128x64 and 2 fakeram7_256x32,
                              126,600 um2, 4 um halo
Placement density             0.55
Hold margin before routing    20 ps, after clock tree synthesis and after global routing
Hold margin after routing     5 ps, on extracted wires
============================  ==============================================================

Hold at the fast corner sets the amount of repair. The registers behind the
input ports see the whole insertion delay of the clock tree against an input
delay of 60 ps, so the register port's address registers start about 550 ps
short. Hold repair after clock tree synthesis added 33,198 buffers for 7,479
ends that missed the margin, and the repair after global routing added 1,594
more for 1,562 ends. On the refinement engine's 580 um die the same repair
left global routing about 21,000 tracks over capacity in a channel between
window macros and the top edge, and the flow stopped there. The larger die
and halos remove that channel. Global routing on the 620 um die ended with
1,697 tracks above capacity on 1,670 gcell edges, which detailed routing
cleared.

The figures of the routed layout are listed below. Each was measured by
``make pnr`` and is printed by ``syn/layout_summary.py``. The router's rule
violations are counted by a check of the final database, after the repair on
the routed wires has routed its changes.

============================================  ==============  ============================
Figure                                        Target          Measured
============================================  ==============  ============================
Setup slack, slow corner, routed              0 ps or more    +326.8 ps, TNS 0
Hold slack, fast corner, routed               0 ps or more    +17.6 ps, TNS 0
Setup slack at the fast, hold at the slow     0 ps or more    +1125.9 ps, +41.4 ps
Router DRC violations, unrouted nets          0               0, 0
Cells (without fill, decap, tap), registers                   659,041, 88,856
Cell area, utilization outside the macros                     85,322 um2, 0.348
Stage time, peak memory                                       67.8 minutes, 10.1 GB
============================================  ==============  ============================

The five worst setup paths end at the register port's write data registers,
behind the ``s_axil_wdata`` inputs. The five worst hold paths end in the
search issue stage's current tile pipeline. The stage time was taken on four
threads of a machine shared with other runs.
