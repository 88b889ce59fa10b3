=============================================
Kiang-ME Lookahead Engine: Design
=============================================

.. sectnum::

This document describes the units inside ``kme_la_top`` and the contracts
between them. What is seen at the block's ports is specified in the Kiang-ME
Lookahead Engine: Interface document. The block is not built yet, and this
document is release 0.1 of its design. Widths and fields will be named in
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

Job control's ports are connected as listed below.

=====================  ====================================================================
Port                   Connection
=====================  ====================================================================
``fetch_idle``         Fetch engine idle and no write awaiting its response
``fetch_err_*``        The first non-OKAY read or write response, the read first when both
                       come in one cycle
``search_idle``        Search unit, intra estimate and results unit idle
``search_done``        The summary's OKAY response accepted
``trl_ready``          Tied high, because the block has no stream
``trl_sent``           ``trl_valid``, so each job's end is recorded in the next cycle
=====================  ====================================================================

An abort before the summary's response therefore ends the job as aborted, and
an abort in the cycle of that response is held by job control's own rule.

New Units
=========

Register file
-------------

``kme_la_regs`` holds the register map of the interface document, checks a
submit, and pushes the job word. The lowres width (W + 15) >> 4 << 3 and height
(H + 1) >> 1 are formed at submit and carried in the job word for the walk,
the band reader, the intra estimate and the writer. ``RESULT`` is loaded from
the results unit's sums when job control signals a done end.

Intra estimate
--------------

``kme_la_intra`` starts a CTU only once the results unit has given it a
results half. It reads the slot one tile row (16 lowres rows) at a time and
takes the blocks in raster order. For each block it forms the 18 neighbors
with the availability and substitution rules of the interface document, from
three sources: the slot, the right column of the previous CTU of the row (64
samples in registers), and a line buffer holding the bottom row of the CTU row
above (WL + 8 samples of 10 bits on ``kme_ram_sp``). It computes the four
predictions of one block row per cycle and accumulates the four SADs, about
600 cycles per CTU. It reports the intra cost and mode of each block with the
block's index, and releases the slot after the CTU's last block.

Results
-------

``kme_la_results`` holds two CTUs of entries, one per half. Halves are
allocated to CTUs in walk order, and both the search unit's dispatch and the
intra estimate of a CTU wait for its half. The unit takes search results and
intra results in any order, completes each entry, and forms the best choice
with the tie order of the interface document. Once every entry of a CTU is
complete it hands the CTU's map rows to the writer in block-row order, adds
the entries into the 40-bit sums, and frees the half when the writer has taken
the last row and the predictor unit no longer needs the CTU's vectors.

Writer
------

``kme_la_write`` owns the AW, W and B channels and uses ``awid`` 0. It takes
three kinds of write: lowres rows read from the slot once the slot is full,
map rows from the results unit, and the summary. It sends a burst's first W
beat only after that burst's AW handshake, keeps W beats in AW order, and
holds the number of bursts awaiting a response to the write limit. The lowres
rows and the map rows may interleave. The summary is sent after every read of
the job has completed and every earlier write has its response, and its OKAY
response is the job's completion. On ``job_stop`` it issues no new AW, sends
the W beats of every burst whose AW was sent, and reports idle once every
response is in. It releases the slot after the CTU's last lowres row has been
read.

Memories
========

The block's RAMs are listed below. Every one sits behind ``kme_ram_sp``.

====================  ====================================  ===============================
Memory                Size                                  Macros
====================  ====================================  ===============================
Reference windows     2 x 256 columns x 128 rows            2 x 32 fakeram7_64x256
Current CTU slots     4 x 64 x 64 samples                   16 fakeram7_64x256
Intra line buffer     2,056 samples x 10 bits               to be chosen in the build
Results store         2 halves x 64 entries                 to be chosen in the build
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
the intra estimate about 600 cycles in parallel with the search. These are
estimates, and no figure has been measured.
