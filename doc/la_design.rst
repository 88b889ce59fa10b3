=============================================
Kiang-ME Lookahead Engine: Design
=============================================

.. sectnum::

This document describes the units inside ``kme_la_top`` and the contracts
between them. What is seen at the block's ports is specified in the Kiang-ME
Lookahead Engine: Interface document. Every unit and the top level are
built, and this document is release 0.2 of the design. Widths and fields are named in
``rtl/include/kme_la_defs.vh``, which includes the integer engine's
``kme_defs.vh``.

Units
=====

The block is built from the units listed below. Every unit but the intra
estimate, the results unit, the writer and the register file is a module of
the integer engine, reused with parameters.

================  ============================================  ==========================================
Unit              Modules                                       Function
================  ============================================  ==========================================
Job control       kme_la_regs, kme_job_ctrl, kme_ctu_walk       Registers, submit check, lowres size,
                                                                job queue, frame start, abort, error,
                                                                interrupt, walk over the lowres picture
Fetch engine      kme_fetch (FIELD = 0, REDUCE = 1)             Current regions reduced 2:1 on arrival,
                                                                lowres reference stripes, read channels
Window memory     kme_window (two), kme_cur_buf (CONSUMERS =    Lowres reference rings with the column
                  3), kme_ram_sp                                guard, lowres current CTU slots
Search            kme_search, kme_pred (COLOC = 0)              8x8 predictive diamond search on the
                                                                lowres pictures
Intra estimate    kme_la_intra                                  Neighbors, four predictions, SADs, mode
Results           kme_la_results                                Entries, best choice, sums, map rows
Writer            kme_la_write                                  Write channels, lowres rows, map rows,
                                                                summary, responses
================  ============================================  ==========================================

Job control walks the lowres picture in 64x64 CTUs. For each CTU the fetch
engine reads the 128x128 full-resolution region, reduces it into a current
slot, and loads the reference stripes into the windows. The search unit, the
intra estimate and the writer each read the slot. The search and the intra
estimate deliver their results to the results unit, which completes each
block's entry and hands map rows to the writer. The writer also writes the
lowres CTU from the slot, and writes the summary once the walk is over and
every earlier write has its response.

Changes to Reused Units
=======================

Each reused unit takes the changes below behind a parameter or an input that
the integer and refinement engines tie to their present behavior. Their tests,
proofs and mutant rows must then run unchanged.

==============  ==================================================================  ======================
Unit            Change                                                              Default
==============  ==================================================================  ======================
kme_fetch       REDUCE = 1 makes the current path read the full-resolution region   REDUCE = 0
                of a lowres CTU as rows in 128-byte-aligned bursts of at most 128
                bytes, replicate samples outside the picture, and add each 2x2
                group on arrival. A partial-sum buffer keeps the first row of each
                row pair until the second lands, in either order, and a read is
                issued only when its partial-sum entry and slot row are reserved.
                The current path takes its own pitch and full-resolution size,
                the band reader the reference pitch and the lowres size
kme_fetch       The band reader takes a job with no reference: it fetches no        ``prm_refs`` of 1 or 2
                stripe, restarts no guard and reports itself idle
kme_cur_buf     CONSUMERS names the readers of a slot. A slot is freed only when    CONSUMERS = 1
                every consumer has released it, and the read port grants the
                consumers in round-robin order, so a waiting consumer is granted
                within CONSUMERS - 1 grants of the others
kme_search      A job with no reference takes each CTU, claims its results half,    ``prm_refs`` of 1 or 2
                dispatches nothing, and releases its claim on the current slot at
                once. The block size is fixed at 8x8
kme_pred        COLOC = 0 removes the co-located path: the field read and write     COLOC = 1
                ports, the field line and the field writer
kme_job_ctrl    No change. Its parameters place the tag and the lowres width and    \-
                height in the lookahead job word
==============  ==================================================================  ======================

Reducing current path
---------------------

With ``REDUCE`` = 1 the current path of ``kme_fetch`` is built from
``kme_fetch_lowcur`` and ``kme_fetch_reduce``. For each lowres CTU at (x0, y0)
the walk reads, for each lowres row y, the full-resolution rows 2y and
min(2y + 1, H - 1), so the last pair of an odd H reads row H - 1 twice. Each
row is read from 2 x0 up to the 32-byte word that holds column
min(2 x0 + 127, W - 1), as one burst at 8 bits and as up to two 128-byte
bursts at 10 bits. Bursts start on 128-byte boundaries, because the base, the
pitch and the region's byte offset are multiples of 128, so no burst crosses
a 4 KB page. The read data path fills the columns past W - 1 in the last beat
with sample W - 1, as it does for stripes.

One partial-sum entry covers one burst of a row pair. The walk takes a free
entry before it issues the pair's two reads, and the entry is freed when its
last lowres word has been handed on, so every beat of the pair has its place
when it arrives. The two reads carry the entry and their row half in the
descriptor. The reduction runs as listed below.

=====  ==================================================================
Stage  Work
=====  ==================================================================
0      The beat is taken and its horizontal pair sums formed (16 at 8 bits,
       8 at 10 bits). At 10 bits an even beat is kept in the hold memory
       until the odd beat of the same read joins it, except the last beat
       of a read, whose upper half lies past the picture
1      The 16 pair sums of one lowres word meet the entry's flag for that
       word. The first row to arrive writes its sums to the partial-sum
       memory and sets the flag, the second reads the stored sums and
       clears it
2      Each lowres sample is (first + second + 2) >> 2, and the word joins
       a four-word queue to the current buffer with ``cb_wr_en`` = 01
=====  ==================================================================

The sum is exact, so the result does not depend on which row of a pair
arrives first or on how beats of different bursts interleave. Every beat in
stages 1 and 2 holds a place in the queue, and a beat is taken only when a
place is free, so an R beat waits at most four cycles of ``cb_wr_ready``. The
walk counts the entries of each slot and pulses ``cb_fill_done`` once the
last word of the last entry has been taken by the current buffer. The
partial-sum memory holds 16 entries of four words of 16 sums of 11 bits, in
one 64-word by 256-bit RAM, and the hold memory 32 halves of 88 bits in
flops.

Job control's ports are connected as listed below.

=====================  ====================================================================
Port                   Connection
=====================  ====================================================================
``fetch_idle``         Fetch engine idle and no write awaiting its response
``fetch_err_*``        The first non-OKAY read or write response, the read first when both
                       come in one cycle
``search_idle``        Search unit, predictor unit, intra estimate and results unit idle
``search_done``        The summary's OKAY response accepted
``trl_ready``          Tied high, because the block has no stream
``trl_sent``           ``trl_valid``, so each job's end is recorded in the next cycle
=====================  ====================================================================

An abort before the summary's response therefore ends the job as aborted, and
an abort in the cycle of that response is held by job control's own rule.

``kme_la_top`` connects the units by the ports of the Unit Ports section. The
fetch engine takes a slot as full while any consumer holds it, so its
``cb_slot_full`` is the OR of the three groups of the current buffer's
``slot_full``. FIELD = 0 and COLOC = 0 remove the field paths of the fetch
engine and the predictor unit, so the fetch engine's field parameters and
write channel inputs are tied low and its write channel outputs are left
open. The co-located rows and field beats still run between the two units as
in the integer engine, and both ends hold them low. The search unit's own
``done`` is not used, because the summary is written only after every entry.

New Units
=========

Register file
-------------

``kme_la_regs`` holds the register map of the interface document, checks a
submit, and pushes the job word. The lowres width (W + 15) >> 4 << 3 and height
(H + 1) >> 1 are formed at submit and carried in the job word for the walk,
the band reader, the intra estimate and the writer. ``RESULT`` is loaded from
the results unit's sums when job control signals a done end.

The unit is built from the three modules listed below. ``kme_la_regs`` keeps
the structure of ``kme_frac_regs`` wherever the two registers mean the same.

=====================  ========================================================
Module                 Contents
=====================  ========================================================
kme_la_regs            AXI4-Lite port, ``CTRL``, ``STATUS``, ``IRQ_STATUS``,
                       ``IRQ_ENABLE``, error capture, ``LAST_JOB``, ``RESULT``
                       and the interrupt
kme_la_regs_param      Parameter registers and cost table, their read values
                       and the job word
kme_la_regs_check      Submit check and lowres size, from the parameter
                       registers as they stand
=====================  ========================================================

A write is accepted only once the previous response has been taken, so one
write is in flight. A submit that passes the check with room in the queue
pushes the job word in the next cycle, and no parameter can change in
between. ``RESULT`` takes the ``ev_summary`` input in the cycle that
``ev_done`` is high. That cycle comes before the next job's ``job_clear``, so
the results unit must hold the summary until ``job_clear``.

The job word is laid out as listed below, with the names of
``rtl/include/kme_la_defs.vh`` (prefix ``KME_LJ_``). Every field is the
register field as written, except the lowres size. The tag is named
``JOB_TAG`` because ``KME_LJ_TAG`` already names the tag field of
``LAST_JOB``.

=============  ===========  ==================================================
Field          Bits         Contents
=============  ===========  ==================================================
CUR_BASE       39:0         ``CUR_BASE``
REF0_BASE      79:40        ``REF0_BASE``
REF1_BASE      119:80       ``REF1_BASE``
OUT_BASE       159:120      ``OUT_BASE``
MAP_BASE       199:160      ``MAP_BASE``
SUM_ADDR       239:200      ``SUM_ADDR``
PIC_PITCH      255:240      ``PIC_PITCH``
REF_PITCH      271:256      ``REF_PITCH``
OUT_PITCH      287:272      ``OUT_PITCH``
MAP_PITCH      303:288      ``MAP_PITCH``
WIDTH          316:304      W
HEIGHT         328:317      H
LOW_WIDTH      341:329      WL, formed at submit
LOW_HEIGHT     353:342      HL, formed at submit
TEN_BIT        354          ``MODE.TEN_BIT``
SPATIAL        355          ``MODE.SPATIAL``
REFS           357:356      ``MODE.REFS``
RX             364:358      ``RANGE.RX``
RY             370:365      ``RANGE.RY``
CAP            376:371      ``SEARCH.CAP``
EARLY          399:377      ``EARLY``
JOB_TAG        415:400      ``TAG``
RD_LIMIT       421:416      ``AXI_CFG`` read limit
WR_LIMIT       427:422      ``AXI_CFG`` write limit
COST           1451:428     ``COST[0..31]``, T[k] in bits 16k+15:16k
=============  ===========  ==================================================

The word is 1,452 bits wide (``KME_LJOB_W``). Job control takes it with
``JOB_W`` = ``KME_LJOB_W``, ``TAG_LSB`` = ``KME_LJ_JOB_TAG_LSB`` (400),
``WIDTH_LSB`` = ``KME_LJ_LOW_WIDTH_LSB`` (329) and ``HEIGHT_LSB`` =
``KME_LJ_LOW_HEIGHT_LSB`` (342), so its walk covers the lowres picture.

Two points that the interface document leaves open are settled as follows.
``MODE.REFS`` is stored as written, so a value of 3 reads back as 3 and fails
the check. ``RESULT`` takes the whole 256-bit summary from the results unit,
tag, status, REFS and VALID fields included, so the register unit forms none
of its fields itself.

Intra estimate
--------------

``kme_la_intra`` walks the lowres picture with its own ``kme_ctu_walk``. It
starts a CTU once the walk holds it, the results unit offers its half and its
slot is full, and takes the half in that cycle. It reads the slot one tile
row (16 lowres rows, four tiles) at a time into registers and issues the
blocks of the tile row in raster order, one block row of eight samples a
cycle. The lower block row of a tile row takes its below-left samples from
the first row of the next tile row, so each tile-row load but the CTU's last
also reads the four tiles of the next tile row and keeps columns 7 and 15 of
their first row. A whole CTU therefore takes 28 tile reads. The slot is
released in the cycle after the last tile of the CTU's last tile row has
returned.

The 18 neighbors of each block come from the stores listed below, with the
availability and substitution rules of the interface document.

===============  ==========================================  =====================================
Store            Contents                                    Size
===============  ==========================================  =====================================
Tile row         The four tiles of the tile row under issue  4 x 256 samples in flops
Above row        The bottom row of the tile row above, or    65 samples in flops
                 the line buffer from x0 to x0 + 64 for the
                 CTU's top tile row
Left column      The right column of the previous CTU of     64 samples in flops
                 the row, replaced by the CTU's own column
                 one tile row at a time once used
Next row         Columns 7 and 15 of each tile's first row   8 samples in flops
                 in the next tile row
Line buffer      The bottom row of the CTU row above         256 words of 8 samples, three
                                                             ``kme_ram_sp`` of 256 x 32 bits
                                                             (fakeram7_256x32)
===============  ==========================================  =====================================

A CTU below the first CTU row reads nine line-buffer words before its first
tile row, and a CTU with a CTU row below it writes its bottom row as eight
words after its last tile row. The buffer holds WL samples rather than WL + 8,
because the above-right sample at x = WL is never available.

Each block row passes an issue register and seven stages: substitution, the DC
sum and the planar terms, the four predictions, 32 absolute differences, the
row sums, the block SADs, and the choice of the lowest SAD with the lower code
on a tie. Planar multiplies only by 1 to 8, as shifted adds. A block is issued
only when one of the four entries of the result FIFO is free for it, counting
the blocks in the pipeline, so the pipeline never stalls and ``ir_ready``
holds back only the issue of the next block.

Under ``job_stop`` the unit takes no new CTU and starts no new block. It
finishes the tile reads it has made and the blocks it has issued, drops every
result and keeps ``ir_valid`` low. ``idle`` is high when no CTU is in
progress, no block is in the pipeline and the FIFO is empty. ``job_clear``
returns the unit to its reset state and restarts its walk.

With no stall from outside, an interior CTU takes 574.6 cycles (make test,
row ``unit_la_intra_rate``): 512 block-row cycles, four tile-row loads and
the line-buffer reads and writes. Synthesis of the unit alone at the slow
corner (make synth-la-intra) estimates 811 ps of slack at 3.0 ns between
registers, with 49,317 cells of which 13,483 are registers. Its ports have no
delays set in that run.

Results
-------

``kme_la_results`` holds two CTUs of entries, one per half. It runs its own
walk over WL by HL and allocates the halves in turn from half 0 at
``job_clear``, one to each CTU in walk order, as soon as a half is free. The
search unit takes each allocated half at its ``ctu`` handshake and the intra
estimate at its ``ia`` handshake, both in walk order, so the k-th handshake on
each port is CTU k and neither unit can deliver a result that has no place. At
allocation the half is set to await one intra result and REFS search results
for each block of the CTU.

Results arrive in any order. A search result is registered and written in the
next cycle into its reference's RAM at entry {``done_half``, (y & 63) >> 3,
(x & 63) >> 3}, from ``done_block_x`` and ``done_block_y``. Its cost is cut to
the 20 bits of the entry field, because it is at most 196,542, and its
vertical vector is sign-extended to 8 bits. An intra result is written at
{``ir_half``, ``ir_index``}. A CTU is complete when both units have taken its
half and every awaited result has been written.

Each field group has a single-port RAM of its own, and a search write
therefore never meets an intra write. The entry store is listed below.

==================  ==============  ======================================
Store               Size            Implementation
==================  ==============  ======================================
Reference 0 fields  128 x 39 bits   ``kme_ram_sp`` on one fakeram7_128x64
Reference 1 fields  128 x 39 bits   ``kme_ram_sp`` on one fakeram7_128x64
Intra fields        128 x 18 bits   ``kme_ram_sp`` flop array (2,304 bits)
==================  ==============  ======================================

A search write owns its RAM in its cycle, because ``done_valid`` has no
backpressure, and a map read waits in any cycle with a search write. A map
read wins over an intra write, which then waits in its input register with
``ir_ready`` low.

Complete CTUs are read in walk order, one entry a cycle in block-row order
over the CTU's columns and rows. In the cycle after the read the entry is
formed. A reference that the job lacks gets cost 0xFFFFF with zero flags and
vector, and the best choice is the lowest cost in the order reference 0,
reference 1, intra. In the next cycle the entry enters its map beat and the
sums. Two entries make a beat, and a row with an odd number of entries ends
with a lone entry in the lower half. Beats wait in a FIFO of two, and the
first read of each beat reserves its place there. A stalled writer therefore
holds the reads, the reads hold the halves and the halves hold the
allocations, and no entry is dropped. A half is freed when the CTU's last
beat is taken.

The sums are 40 bits for the intra, reference 0, reference 1 and best costs,
and 24 bits for the count of blocks and the count of intra-best blocks. The
reference sums take only the references that the job has. The blocks are
counted as their entries leave, which gives (WL / 8) x ceil(HL / 8) for a
whole job. ``sum_valid`` rises in the cycle after the last CTU's last beat is
taken, and it and ``sum_data`` hold until ``job_clear``. The tag and REFS are
captured at ``job_clear``, so the summary keeps them after job control has
loaded the next job's word.

On ``job_stop`` the unit allocates no half and reads no entry. It still takes
every result, and it takes a CTU offer that the search still holds without
giving it a half, because the search drains only once its offers are
accepted. A half offered to the intra estimate before the stop stays offered.
``idle`` is then high once no result waits in an input register and no read
is in flight. The halves, a partial beat and the beat FIFO are dropped at
``job_clear``. Outside a stop, ``idle`` is high when no half is held and the
walk is over.

The results unit takes no part in the predictor unit's retire. The search unit
retires its predictor halves itself on ``prt_*``, as in the integer engine,
and that protocol is unchanged. A results half is freed by the writer's side
alone.

Writer
------

``kme_la_write`` owns the AW, W and B channels and uses ``awid`` 0. It takes
three kinds of write: lowres rows read from the slot once the slot is full,
map rows from the results unit, and the summary. It sends a burst's W beats
once that burst's ``AWVALID`` is raised, without waiting for ``AWREADY``,
keeps W beats in AW order, and holds the number of bursts awaiting a response
to the write limit. The lowres
rows and the map rows may interleave. The summary is sent after every read of
the job has completed and every earlier write has its response, and its OKAY
response is the job's completion. On ``job_stop`` it raises no new AW, completes
every burst whose ``AWVALID`` was raised, and reports idle once every
response is in. It releases the slot after the CTU's last lowres row has been
read. The unit is built and passes its unit rows (``unit_la_write``).

The writer is built from the three modules listed below.

=================  ===========================================================
Module             Contents
=================  ===========================================================
kme_la_write       Burst choice, the AW register, the ring of bursts in
                   flight, the W buffer, responses, error capture and done
kme_la_write_low   Its own CTU walk, slot wait and release, tile reads, the
                   lowres beat FIFO and the row addresses
kme_la_write_map   The map beat FIFO of one row and the row's address
=================  ===========================================================

A lowres row of a CTU spans the four tiles of one tile row. The writer reads
each tile that the row covers once for every row and keeps the 16 samples of
that row, so a row of n samples takes ceil(n / 16) reads and a whole CTU 256.
At 10 bits one read gives one beat of 16 containers with bits 15:10 clear,
and at 8 bits two reads give one beat. Staging a tile row in a RAM (one
fakeram7_64x256 holds 16 rows of 64 samples) would take 16 reads per CTU, but
the port has room without it. The search reads one current tile per search,
128 per CTU with two references, and the intra estimate 16, so the port
grants about 400 reads in the 3,500 to 6,300 cycles that a CTU is expected to
take. The round-robin grant holds a waiting search read to two grants of the
others, so the writer's read streams cost the search at most two cycles a
read, and the writer has no RAM.

The reads of a row are issued only when the lowres beat FIFO (8 beats) has
room for the whole row, and the row's burst can be chosen only once its last
tile has landed. The map unit likewise takes a whole map row of up to four
beats before its burst can be chosen, and takes the next row once the FIFO
is empty. Every burst whose address is sent therefore holds all its beats
inside the writer, so the W channel never waits on the current buffer or the
results unit, and a stop always finishes the bursts that it has sent. Each
tile read carries the tag fields ``KME_LA_WT_*``: the row inside the tile,
the half of an 8-bit beat, and flags for the row's end, a short last tile of
8 samples and the CTU's end. A short tile is strobed for 16 bytes at 10 bits
and 8 bytes at 8 bits, so no column at or right of WL is written. Rows at or
below HL are never read.

The writer releases slot k mod 4 when the last tile of CTU k returns. A slot
stays full until every consumer has released it, so after its own release the
writer does not take the slot again until it has seen it empty. Without that
guard a writer running ahead of the search would read CTU k a second time as
CTU k + 4.

A map row's address, ``MAP_BASE`` + (8 x row + brow) x ``MAP_PITCH`` + 128 x
col, is formed from a 9 by 16 bit product and a sum in two stages after the
row's last beat is taken. Under a stop the writer takes map beats and drops
them, so the results unit can drain.

One burst is presented at a time from the AW register, at most every other
cycle, and lowres and map bursts alternate when both wait. From the cycle
that its ``AWVALID`` is raised to its response each burst holds an entry of
a 32-entry ring with its kind, length and address, written by the same
choice that loads the AW register. The W channel reads the ring between its
two ends, so a burst's first beat is loaded in the cycle after its
``AWVALID`` rises at the earliest, whether or not ``AWREADY`` has come.
Beats leave through a two-entry buffer, so ``wready`` reaches no source, and
``awready`` reaches only the AW valid register. A burst is chosen only while
the ring holds fewer entries than the write limit, which the submit check
keeps at 1 to 32. The ring thus counts the presented burst as well as those
sent and awaiting a response, and since only one burst is presented at a
time, the bursts sent and awaiting a response never exceed the limit. ``bready`` is high out of reset. The summary is
chosen once ``sum_valid`` and ``rd_idle`` are high, every lowres row and the
job's last map row (the last CTU, block row ((HL - 1) >> 3) mod 8) have been
sent, and the ring is empty. ``done`` rises in the cycle after its OKAY
response and holds until ``job_clear``.

The first non-OKAY response pulses ``err_valid`` in the next cycle with the
burst's address, the source of its kind and the response. It stops the writer
as ``job_stop`` does from the cycle after the response is accepted, so a
burst can still be chosen in the response's own cycle and in no later one.
Later non-OKAY responses of the job are accepted and not reported. A stopped
writer chooses no new burst and issues no new tile read. An AW already
presented stays until it is accepted, as AXI requires, and its W beats are
sent, so the drain completes every burst whose ``AWVALID`` was raised. The
write rates measured in the unit bench, with every channel ready, a response
latency of 100 cycles and a write limit of 32, are listed below.

=========  ====================  ===============  ==================================
Samples    Beats per cycle       Cycles per CTU   Make target (test)
=========  ====================  ===============  ==================================
8 bits     0.598                 267              make test (la_write_rate_8)
10 bits    0.634                 454              make test (la_write_rate_10)
=========  ====================  ===============  ==================================

Unit Ports
==========

The ports below are the contracts between the units. Every unit has ``clk``,
``rst_n``, ``job_clear`` and ``job_stop`` with the integer engine's meaning,
and an ``idle`` output. Widths name the macros of ``kme_defs.vh`` and
``kme_la_defs.vh`` without their ``KME_`` prefix. CTU k of a job, counted in
walk order from 0, is held in current slot k mod 4, because the fetch engine
fills the slots in turn from slot 0 at frame start. Each unit that needs CTU
positions runs its own ``kme_ctu_walk`` over WL by HL, so no walk is shared.
A tile read returns 16 rows of 16 samples of 10 bits, row-major, sample (r,
c) at bits 10(16r + c) + 9 to 10(16r + c).

Current buffer consumers
------------------------

With CONSUMERS = N the read and release ports of ``kme_cur_buf`` become the
vectors listed below, consumer k in bits k, 2k + 1 to 2k or the k-th tag. With
N = 1 they are the ports of today. The lookahead engine numbers its consumers
0 search, 1 intra estimate and 2 writer (``KME_LA_CB_*``).

=================  ===  ===============  ==============================================
Port               Dir  Width            Use
=================  ===  ===============  ==============================================
``release_valid``  in   N                Consumer k has finished with ``release_slot``
``release_slot``   in   2N               Slot of each release
``slot_full``      out  4N               Slot s full and not yet released by consumer k,
                                         bit 4k + s
``rd_valid``       in   N                Tile read request of each consumer
``rd_ready``       out  N                Request granted
``rd_slot``        in   2N               Slot of each request
``rd_trow``        in   2N               Tile row of each request
``rd_tcol``        in   2N               Tile column of each request
``rd_tag``         in   N x TAG_W        Tag of each request, returned with its tile
``rs_valid``       out  N                One-hot, the consumer whose tile returns
``rs_tag``         out  TAG_W            Tag of the returning tile
``rs_tile``        out  TILE_BITS        The tile
=================  ===  ===============  ==============================================

A fill sets slot s for every consumer, and a release clears it for the
releasing consumer alone. The slot is free, and the fetch engine may fill it
again, once the OR of the N groups of ``slot_full`` is low for it. Each
consumer waits for its own group, so it never takes a slot that it has
released for the next CTU held in that slot. Each consumer releases CTU k of
the job from slot k mod 4, in walk order, and only a slot that it holds.

The read port grants one request a cycle. Requests are ranked in round-robin
order from a pointer that moves past each granted consumer, and a request is
ready only when no request ranked ahead of it is held. A consumer's
``rd_valid`` must not depend on its ``rd_ready``. The write side holds the
port while its FIFO is more than half full, as in the integer engine, so the
bound is counted in port cycles, the cycles in which the FIFO is at most half
full. Consumers read only slots that they hold, which have no queued write,
so every port cycle with a request grants one. A held request is therefore
granted within N - 1 grants of the other consumers, at its N-th port cycle
at the latest, which is the third for the lookahead engine. ``kme_cur_buf_sva``
asserts both counts for every consumer (``a_grant_bound``) and the walk order
of the releases (``a_release_order``).

Search, predictor and fetch changes
-----------------------------------

``kme_search`` gains the input ``prm_no_ref``, high for a job with no
reference, which the other engines tie low. With it high the search unit
still takes every CTU of the walk into one of its two entries and offers it
to the results unit, with ``res_ctu_nrec`` zero. The CTU never enters the
predictor unit or the dispatcher. CTUs leave in walk order. A CTU's slot is
released (``cb_release_valid``) two cycles after the later of its allocation
handshake and the first cycle in which its slot reads full, or in the cycle
after the release of the CTU ahead of it if that comes later. A CTU that ends
a row also gives its ``row_release``, and no guard release is ever given, so
the windows stay idle. ``done`` rises with the release of the last CTU, and
``idle`` is high once both entries are empty. Under ``job_stop`` a CTU whose
half or slot is missing leaves without a release.

``kme_pred`` gains the parameter ``COLOC``. With ``COLOC`` = 0 its co-located
and field ports stay in place but are not read, the co-located predictor is
never available and reads as zero, its field outputs are low, and the
co-located store and the field writer are removed by generate.

``kme_fetch`` gains the parameter ``REDUCE`` and the
inputs listed below, which the other engines tie to the values given.

===================  ===============  ============================================  =================
Port                 Width            Use with REDUCE = 1                           Tie with REDUCE = 0
===================  ===============  ============================================  =================
``prm_cur_width``    WIDTH_W          W of the current picture                      ``prm_width``
``prm_cur_height``   HEIGHT_W         H of the current picture                      ``prm_height``
``prm_ref_pitch``    16               Pitch of the lowres references                ``prm_pitch``
``prm_no_ref``       1                The job has no reference                      0
===================  ===============  ============================================  =================

With REDUCE = 1, ``prm_width`` and ``prm_height`` are WL and HL, which the walk
and the band reader use, and ``prm_pitch`` is the current picture's pitch.
FIELD is 0 in the lookahead engine, so the fetch engine's write channels are
not used and the writer owns them.

Intra estimate
--------------

``kme_la_intra`` has the ports listed below besides the common ones.

==================  ===  ===============  ==================================================
Port                Dir  Width            Use
==================  ===  ===============  ==================================================
``prm_ten_bit``     in   1                Bit depth
``prm_low_width``   in   WIDTH_W          WL
``prm_low_height``  in   HEIGHT_W         HL
``ia_valid``        in   1                A results half is allocated to the next CTU
``ia_ready``        out  1                The intra estimate takes it
``ia_half``         in   1                The half
``cb_slot_full``    in   4                Consumer 1's group of ``slot_full``
``cb_rd_*``         \-   \-               Consumer 1 of the current buffer read port
``cb_rs_*``         \-   \-               Its returning tiles, ``cb_rs_valid`` its own bit
``cb_release_*``    out  \-               Consumer 1's release, after the CTU's last read
``ir_valid``        out  1                An intra result
``ir_ready``        in   1                The results unit takes it
``ir_half``         out  1                Half of the block's CTU
``ir_index``        out  BLOCK_IDX_W      Block index in the CTU, 8 x block row + column
``ir_cost``         out  INTRA_COST_W     Intra cost
``ir_mode``         out  INTRA_MODE_W     Mode code
==================  ===  ===============  ==================================================

Results
-------

``kme_la_results`` takes the search unit's ``res_ctu_*`` and ``res_done_*``
outputs on ports named as those of ``kme_results`` (``ctu_valid``,
``ctu_ready``, ``ctu_nrec``, ``done_*``), with the same rules: a CTU is
allocated a half at the ``ctu`` handshake, and a finished search is taken in
the cycle of ``done_valid`` without backpressure. ``ctu_ready`` is high only
when a half has been allocated to the next CTU, or while ``job_stop`` is high,
when an offer is taken without a half so that the search can drain. The search unit hands every CTU over, one with no
search included, so the k-th allocation is CTU k. The other ports are listed
below.

==================  ===  ===============  ==================================================
Port                Dir  Width            Use
==================  ===  ===============  ==================================================
``prm_refs``        in   2                Number of references
``prm_low_width``   in   WIDTH_W          WL
``prm_low_height``  in   HEIGHT_W         HL
``prm_tag``         in   16               Job tag for the summary
``ia_*``            out  \-               Halves to the intra estimate, in walk order
``ir_*``            in   \-               Intra results
``mw_valid``        out  1                A map beat of two entries
``mw_ready``        in   1                The writer takes it
``mw_col``          out  CTU_IDX_W        CTU column of the row
``mw_row``          out  CTU_IDX_W        CTU row of the row
``mw_brow``         out  3                Block row inside the CTU
``mw_beats``        out  3                Beats of this map row, 1 to 4
``mw_data``         out  AXI_DATA_W       Entries 2b and 2b + 1 of the row in beat b
``mw_strb``         out  AXI_STRB_W       Strobes, the upper half clear for a lone entry
``mw_last``         out  1                Last beat of the row
``sum_valid``       out  1                The summary is complete, held until job_clear
``sum_data``        out  LA_SUM_BITS      The summary, also taken by the register unit
==================  ===  ===============  ==================================================

Map rows leave in walk order of CTUs and block-row order inside each, once
every entry of the CTU is complete. A half is free again when the CTU's last
map beat has been taken.

Writer
------

``kme_la_write`` has the ports listed below besides the common ones and the
AXI4 write channels ``m_axi_aw*``, ``m_axi_w*`` and ``m_axi_b*``.

==================  ===  ===============  ==================================================
Port                Dir  Width            Use
==================  ===  ===============  ==================================================
``prm_ten_bit``     in   1                Bit depth
``prm_low_width``   in   WIDTH_W          WL
``prm_low_height``  in   HEIGHT_W         HL
``prm_out_base``    in   AXI_ADDR_W       ``OUT_BASE``
``prm_out_pitch``   in   16               ``OUT_PITCH``
``prm_map_base``    in   AXI_ADDR_W       ``MAP_BASE``
``prm_map_pitch``   in   16               ``MAP_PITCH``
``prm_sum_addr``    in   AXI_ADDR_W       ``SUM_ADDR``
``prm_wr_limit``    in   AXI_LIMIT_W      Write limit
``cb_*``            \-   \-               Consumer 2 of the current buffer, as the intra
                                          estimate's
``mw_*``            in   \-               Map beats from the results unit
``sum_valid``       in   1                Summary ready
``sum_data``        in   LA_SUM_BITS      Summary
``rd_idle``         in   1                The fetch engine has no read in flight and
                                          none left to issue
``err_valid``       out  1                First non-OKAY write response, as ``kme_fetch``
``err_addr``        out  AXI_ADDR_W       Address of the failing burst
``err_src``         out  SRC_W            ``KME_LA_SRC_LOWRES``, ``_MAP`` or ``_SUMMARY``
``err_resp``        out  2                The response
``done``            out  1                The summary's OKAY response was accepted
==================  ===  ===============  ==================================================

``idle`` of the writer is high when no burst is waiting for its address, its
data or its response and no tile read is in flight.

Memories
========

The block's RAMs are listed below. Every one sits behind ``kme_ram_sp``.

====================  ====================================  ===============================
Memory                Size                                  Macros
====================  ====================================  ===============================
Reference windows     2 x 256 columns x 128 rows            2 x 32 fakeram7_64x256
Current CTU slots     4 x 64 x 64 samples                   16 fakeram7_64x256
Partial sums          16 entries x 4 words x 176 bits       1 fakeram7_64x256
Reduction hold        32 halves x 88 bits                   flops
Intra line buffer     2,048 samples x 10 bits               3 fakeram7_256x32
Results store         2 halves x 64 entries                 2 fakeram7_128x64 and a flop
                                                            array of 2,304 bits
====================  ====================================  ===============================

Budget
======

The targets are those of the requirements, at most 10,880 cycles per lowres
CTU with two references, RX 64, RY 32 and a cap of 16, over the interior CTU
rows of a 3840x512 picture at 8 and 10 bits. The search should take between
about 3,400 cycles per CTU (the integer engine's measured 8x8 figure with two
references) and 6,100 cycles (its own planned estimate), so 3,500 to 6,300
cycles per CTU are expected. The current region (65,536 bytes at 10 bits with
the stripes) takes about 3,300 cycles at the integer engine's read rate, and
the intra estimate about 600 cycles in parallel with the search. The intra
estimate's unit bench measures 574.6 cycles (make test, row
``unit_la_intra_rate``). The fetch engine's unit bench measured the figures
below at 3840x512 with read latency uniform from 100 to 300 cycles, 32 reads
in flight and the search stand-in releasing slots and bands at once. The other
figures are estimates, and none has been measured.

============================================  =======================  ================================
Case                                          Cycles per lowres CTU    Make target (test)
============================================  =======================  ================================
Current region alone, 8 bits                  989                      make test (la_fetch_rate_8)
Current region alone, 10 bits                 1,981                    make test (la_fetch_rate_10)
Current region and two references, 10 bits    3,396                    make test (la_fetch_rate_two_ref_10)
============================================  =======================  ================================

The current region alone reaches 16.5 bytes per cycle with 26.9 reads in
flight on average, because an entry holds its two reads until the later of
them has landed. With the stripes the reads in flight average 30.5.

Synthesis
=========

``make synth-la`` synthesizes ``kme_la_top`` at the slow corner of ASAP7 with
the SRAM macros, against the 3.0 ns clock and the port delays of
``syn/kme.sdc``. The netlist has 604,272 cells, 107,409 registers and an area
of 211,625 um2, of which the 88 macros (81 fakeram7_64x256, 5 fakeram7_256x32
and 2 fakeram7_128x64) take 125,318 um2. It meets the clock by 2 ps by the
layout estimate, and by 0 ps before buffering. The ten worst paths of the
estimate are listed below.

=====  =====  ======  =================================  ===================================
Slack  Cells  Fanout  Start                              End
=====  =====  ======  =================================  ===================================
2      17     277     u_search.g_ctx[0].u_ctx.sel_x_reg  u_search.g_ctx[0].u_reuse.out_tile_reg[4]
4      17     277     u_search.g_ctx[0].u_ctx.sel_x_reg  u_search.g_ctx[0].u_reuse.out_tile_reg[15]
5      17     277     u_search.g_ctx[0].u_ctx.sel_x_reg  u_search.g_ctx[0].u_reuse.out_tile_reg[18]
5      41     206     u_job_ctrl.active_reg[354]         u_fetch.u_band0.req_addr_reg[39]
603    4      132     u_write.out_rd_reg                 m_axi_wstrb[8]
614    4      132     u_write.out_rd_reg                 m_axi_wstrb[16]
614    4      132     u_write.out_rd_reg                 m_axi_wstrb[24]
639    4      132     u_write.out_rd_reg                 m_axi_wdata[80]
1335   15     50      s_axil_araddr[2]                   u_regs.r_data_reg[0]
1370   14     50      s_axil_araddr[2]                   u_regs.r_data_reg[13]
=====  =====  ======  =================================  ===================================

Slack is in picoseconds. The first synthesis missed the clock by 130 ps
before buffering (total 302 ps over four ends) on the reducing current path,
where the walk's state decode selected between two 40-bit adds into the row
pair address of ``kme_fetch_lowcur``. Both sums are now registered a cycle
ahead of their use, and a CTU's first request waits one cycle in its slot
state for the CTU address, so no path misses the clock. The tightest paths are
the reuse registers' tile select of the search unit, which the integer engine
shares, and the job word's TEN_BIT, which drives about 200 loads, through the
band reader's reference address.
