========================================================
Kiang-ME Fractional Refinement Engine: Interface
========================================================

.. sectnum::

The fractional refinement engine (``kme_frac_top``) refines the integer
motion vectors of Kiang-ME to quarter-sample precision and measures the
bi-prediction of the two refined vectors. It takes the integer engine's
record stream on an AXI4-Stream input, reads the current picture and the
reference pictures through a read-only AXI4 manager, and sends one record per
block and reference and, with two references, one bi-prediction record per
block on its own AXI4-Stream output. Costs are 8x8 Hadamard SATD plus a vector
cost. This document specifies what is seen at the ports and registers. The
reference model and the tests are written from it alone. Where it refers to
the integer engine, it means the Kiang-ME Motion Estimation Engine: Interface
document, release 1.1.

Ports
=====

The block has one clock and one reset. Every port is synchronous to ``clk``.
The ports of ``kme_frac_top`` are listed below.

============================  ====== ======  ==============================================
Port                          Dir    Width   Use
============================  ====== ======  ==============================================
``clk``                       in     1       Clock, 333 MHz
``rst_n``                     in     1       Synchronous reset, active low
``s_axil_*``                  \-     \-      AXI4-Lite subordinate, the same signals and
                                             widths as the integer engine (address 12,
                                             data 32)
``m_axi_ar*``                 out    \-      AXI4 read address: id 5, addr 40, len 8,
                                             size 3, burst 2, lock, cache 4, prot 3,
                                             qos 4, valid; ready in
``m_axi_r*``                  in     \-      AXI4 read data: id 5, data 256, resp 2,
                                             last, valid; ready out
``s_axis_tvalid/tready``      in/out 1       Input stream handshake
``s_axis_tdata``              in     128     Integer engine record or trailer beat
``s_axis_tlast``              in     1       Set on the integer engine's trailer beats
``m_axis_tvalid/tready``      out/in 1       Output stream handshake
``m_axis_tdata``              out    128     Record or trailer beat
``m_axis_tlast``              out    1       Set on the trailer beat of each job
``irq``                       out    1       Level interrupt, active high
============================  ====== ======  ==============================================

The manager has no write channels. Its reads follow the integer engine's
rules: INCR bursts of 32-byte beats that never cross a 4 KB boundary,
``arcache`` 0011, ``arprot`` 000, ``arlock`` and ``arqos`` 0, one ID per read
in flight, completion in any order, at most the job's read limit in flight,
and R beats accepted within a bounded number of cycles whatever the state of
either stream port. The picture layouts, the edge replication of reference
samples and the read traffic are those of the integer engine.

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``, and one sampled low edge is
a complete reset. While it is low every valid and ready output is low, so no
port offers or accepts a transfer. Reset returns every register to its reset
value, empties the job queue and the input FIFO, abandons the running job
without a trailer and forgets every read in flight. A transfer can be offered
and accepted in the first cycle after ``rst_n`` rises.

The interconnect port that the manager is attached to must be reset together
with the engine, as AXI requires of all agents on one bus, and must forget the
engine's reads in flight. Otherwise a read in flight at the reset returns
under an ID that the next job reuses. A memory that serves other managers
through other ports keeps running. The output stream sink must be reset with
the engine too.

The input stream is the exception. Its source, the integer engine, may be
reset alone, so the input never requires ``s_axis_tvalid`` to stay high until
a handshake. A beat that is withdrawn without a handshake has no effect. A
beat counts only in a cycle where ``s_axis_tvalid`` and ``s_axis_tready`` are
both high.

Registers
=========

The register port behaves as the integer engine's: address bits 1:0 are
ignored, a write changes the bytes whose strobe is set, the write address and
data can arrive in either order, every response is OKAY, unmapped addresses
read as zero and ignore writes, and a read and a write accepted in one cycle
are ordered read first. A write of 1 to clear a bit of ``IRQ_STATUS`` that
is accepted no later than the cycle in which an event sets the bit leaves it
set, and one accepted later clears it.

The register map is listed below. Addresses are byte offsets.

======  ===============  ======  ===========  =========================================
Offset  Name             Access  Reset        Contents
======  ===============  ======  ===========  =========================================
0x000   ID               RO      0x4B465231   Block identifier
0x004   VERSION          RO      0x00000100   Bits 15:8 major, 7:0 minor release
0x008   CTRL             WO      \-           Bit 0 SUBMIT, bit 1 ABORT, write 1 to act
0x00C   STATUS           RO      0            Bit 0 BUSY, bits 2:1 QUEUE, bit 3 DRAINING
0x010   IRQ_STATUS       W1C     0            Bit 0 DONE, 1 ERROR, 2 ABORTED,
                                              3 CFG_ERR, 4 OVERFLOW, 5 FLUSHED
0x014   IRQ_ENABLE       RW      0            Same bits as IRQ_STATUS
0x018   ERR_ADDR_LO      RO      0            Failing address, bits 31:0
0x01C   ERR_ADDR_HI      RO      0            Failing address, bits 39:32 in 7:0
0x020   ERR_INFO         RO      0            Bits 2:0 source, 5:4 response,
                                              11:8 input check code, 31:16 TAG
0x024   LAST_JOB         RO      0            Bits 15:0 tag, 17:16 status,
                                              bit 31 valid, of the last ended job
0x028   DROPPED          RO      0            Input beats dropped for their tag by
                                              the running or last job
0x040   CUR_BASE_LO      RW      0            Current picture base, bits 31:0
0x044   CUR_BASE_HI      RW      0            Bits 39:32 in 7:0
0x048   REF0_BASE_LO     RW      0            Reference 0 base
0x04C   REF0_BASE_HI     RW      0
0x050   REF1_BASE_LO     RW      0            Reference 1 base
0x054   REF1_BASE_HI     RW      0
0x068   PIC_PITCH        RW      0            Bits 15:0, bytes between picture rows
0x070   PIC_SIZE         RW      0            Bits 12:0 width, 27:16 height
0x074   MODE             RW      0x00000001   Bits 1:0 BLOCK, 2 TWO_REF, 3 TEN_BIT
0x078   RANGE            RW      0x00002040   Bits 6:0 RX, 13:8 RY
0x080   IN_TAG           RW      0            Bits 15:0, tag of the input records
0x084   TAG              RW      0            Bits 15:0, tag of the output records
0x088   AXI_CFG          RW      0x00000020   Bits 5:0 read limit
0x100   COST[0..31]      RW      0            COST[i] bits 15:0 hold Tq[2i],
 ..                                           bits 31:16 hold Tq[2i+1]
0x17C
======  ===============  ======  ===========  =========================================

Unused bits read as zero and ignore writes. BLOCK codes 0, 1, 2 and 3 select
8x8, 16x16, 32x32 and 64x64 blocks. Error sources are 0 reference 0,
1 reference 1, 2 current picture and 5 input. ``VERSION`` reads 0x00000100,
release 1.0 of the block and of this map.

Status and interrupt
--------------------

``STATUS`` has the meaning that it has in the integer engine.
``STATUS.DRAINING`` is also set while a job stops on a flushed input trailer.
``IRQ_STATUS`` bits are sticky and are set by these events:

========  =====================================================================
Bit       Set when
========  =====================================================================
DONE      A job's done trailer is accepted by the stream sink
ERROR     A failed job's trailer is accepted by the stream sink
ABORTED   The drain that an abort started is over and its trailers are sent
CFG_ERR   A submit fails the parameter check
OVERFLOW  A submit finds the queue full
FLUSHED   A trailer with status flushed is accepted by the stream sink
========  =====================================================================

``DONE``, ``ERROR``, ``ABORTED`` and ``FLUSHED`` are set in the cycle after the
handshake of the trailer that sets them. ``ABORTED`` from an abort that finds
no job to stop or flush is set two cycles after that ``CTRL`` write is
accepted.

``irq`` is high while any bit of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` is set.
``ERR_ADDR`` and ``ERR_INFO`` capture the first failure of a job and keep it
until the next job fails. For a read error they hold the start address of the
failing burst, its source and its response, with code 0. For an input failure
the source is 5, the response 0, the code names the check of the Checks section, and
``ERR_ADDR`` holds the number of beats with the job's input tag that the job
took before the failing beat. ``LAST_JOB`` is written when each trailer is
accepted. ``DROPPED`` is cleared at each frame start and counts every beat
that the running job takes and drops because its tag differs from
``IN_TAG``. It wraps at 2^32.

Jobs
====

A job is one picture. Software writes the parameter registers and then writes
1 to ``CTRL.SUBMIT``. Submit checks the parameters, and if they pass and the
queue has room, it captures every parameter register, the cost table
included, into the two-deep job queue. Later register writes never change a
captured or running job. A submit that fails the check sets ``CFG_ERR`` and is
dropped, and one that passes with two jobs queued sets ``OVERFLOW`` and is
dropped. The queue level is taken at the start of the cycle.

The submit check has these rules:

* Width is 64 to 4096 and a multiple of 8. Height is 64 to 2304.
* RX is 8 to 64, RY is 8 to 32, the read limit is 1 to 32.
* ``CUR_BASE``, ``REF0_BASE``, ``REF1_BASE`` (when TWO_REF is set) and
  ``PIC_PITCH`` are multiples of 128. ``PIC_PITCH`` is at least the width
  times the bytes per sample (1, or 2 when TEN_BIT is set).

The parameters of a refinement job must equal those of the integer engine job
whose records it refines (bases, pitch, size, BLOCK, TWO_REF, TEN_BIT, RX and
RY), and ``IN_TAG`` must equal that job's ``TAG``. Most mismatches fail the
input checks, but the bases and the pitch are not checked.

Frame start, completion and the queue
--------------------------------------

Frame start, the queue, abort and read errors behave exactly as in the
integer engine. When no job runs and the queue holds one, the frame starts
and the head of the queue becomes the running job. A job is done when every
record of the Records section has been sent and the input has taken the job's trailer
with status done and passed its checks. The done trailer then follows the
records. Every accepted job ends with exactly one trailer.

Abort stops the running job. The engine starts no new block, lets the blocks
under refinement finish and sends their records, completes every outstanding
read and discards its data, and then sends the running job's trailer with
status aborted and one flushed trailer for each job queued when the abort was
accepted. A read error does the same with status error. An input failure of
the Checks section is handled as a read error, with source 5. After an abort or an
error, the records sent are a prefix of the complete job's sequence.

A flushed input trailer ends the running job as flushed. The job stops as it
does on an abort, its trailer has status flushed, and the queued jobs are not
flushed. The next queued job starts after that trailer as after a done one.

Record Input
============

Input beats
-----------

The input takes the integer engine's beats. A record (TYPE 1) carries the
fields of the integer engine's record layout. The fields used are listed
below.

=======  ========  ========================================================
Bits     Field     Use
=======  ========  ========================================================
1:0      TYPE      1 record, 2 trailer
2        REF       Reference of the record
4:3      BLOCK     Block size code
5        CAP       Copied to the output record
6        EDGE      Copied to the output record
7        EARLY     Copied to the output record
9:8      STATUS    Trailer status: 0 done, 1 error, 2 aborted, 3 flushed
14:8     PMV_Y     Record: predicted vector y, two's complement
31:16    TAG       Job tag
43:32    BLOCK_X   Block x in samples
55:44    BLOCK_Y   Block y in samples
63:56    MV_X      Integer vector x, two's complement
71:64    MV_Y      Integer vector y, two's complement
63:32    COUNT     Trailer: number of records of the job
127:120  PMV_X     Record: predicted vector x, two's complement
=======  ========  ========================================================

The other fields (SAD and COST) are ignored. ``s_axis_tlast`` is set on
trailers only.

Tag rule
--------

``s_axis_tready`` is low while no job runs, while the running job is
stopping, and from the cycle after the running job takes its input trailer
until the cycle after the next frame start. Records that arrive early
therefore wait in the integer engine, and a beat on offer at a frame start is
taken by the new job. While a job runs and its input is open, it takes beats as its
input FIFO has room. A beat whose TAG differs from the job's ``IN_TAG`` is
taken, dropped and counted in ``DROPPED``. A beat with the job's tag is
checked. The remains of an abandoned integer job are thereby never refined by
a later job, provided that software gives consecutive integer engine jobs
different tags. That is a rule for software, and the engine cannot check it.

``s_axis_tready`` can still be high in the cycle after an abort or read error
is accepted. A beat taken then is counted in ``DROPPED`` if its tag differs,
and has no other effect.

Checks
------

The beats with the job's tag must form the integer engine's sequence for the
job: one record per searched block and reference in record order (CTU raster,
block raster inside the CTU, reference 0 before reference 1), then one
trailer. A block is searched when its top-left sample lies inside the picture.
Each beat is checked against the next expected one. The first check that fails
gives the code below, and the job fails with source 5 (INPUT). When a beat
fails several checks, the lowest code is reported.

====  ========  ================================================================
Code  Name      Beat with the job's tag that fails
====  ========  ================================================================
1     FORMAT    TYPE is neither 1 nor 2, or ``s_axis_tlast`` is set on a record
                or clear on a trailer
2     EXTRA     A record that arrives after every expected record was taken
3     BLOCK     A record whose BLOCK differs from the job's
4     POS       A record whose BLOCK_X or BLOCK_Y differs from the next
                expected block
5     REF       A record whose REF differs from the next expected reference
6     VECTOR    A record with \|MV_X\| > RX or \|MV_Y\| > RY
7     PMV       A record with \|PMV_X\| > RX or \|PMV_Y\| > RY
8     EARLY     A trailer with status done before every expected record was
                taken
9     COUNT     A trailer with status done whose COUNT differs from the number
                of records taken
10    ERROR     A trailer with status error
11    ABORTED   A trailer with status aborted
====  ========  ================================================================

A trailer with status flushed that passes the FORMAT check ends the job as
flushed, as the Jobs section describes, whatever was taken before it. After a failure, and
after any trailer, the input takes no more beats for the job.

Input FIFO
----------

Records that pass their checks wait in an input FIFO of 128 records, which is
one CTU of 8x8 blocks with two references. A block is refined once its records
for every reference are in the FIFO. The FIFO is emptied at frame start, and
nothing else is kept from one job to the next, so the tag rule alone decides
what a job takes.

Refinement
==========

CTUs, blocks and windows
------------------------

Blocks are refined in record order. The block of size N at (bx, by) lies in
the CTU whose top-left sample is (x0, y0) = (64 floor(bx/64), 64 floor(by/64)).
The integer window of that CTU is the rectangle of reference sample positions
[x0 - RX, x0 + 63 + RX] by [y0 - RY, y0 + 63 + RY]. Reference samples outside
the picture take the value of the nearest picture sample, clamped in x and y
separately, as in the integer engine:

  R(x, y) = ref[clamp(y, 0, H-1)][clamp(x, 0, W-1)]

Vectors are in quarter samples. The integer vector v of a record becomes
4v, and a candidate is q = 4v + d, where d is the candidate's offset.

Candidates and order
--------------------

For each block and reference the candidates are evaluated in this fixed
order.

1. Center: d = (0, 0).
2. Half round: d = (-2,-2), (0,-2), (2,-2), (-2,0), (2,0), (-2,2), (0,2),
   (2,2), in that order.
3. Quarter round: d = h + e, where h is the best offset after the half round
   and e takes (-1,-1), (0,-1), (1,-1), (-1,0), (1,0), (-1,1), (0,1), (1,1),
   in that order.

The best point starts at the center and changes only when a later evaluated
candidate costs strictly less, so on equal cost the earlier one wins. The
result never depends on timing.

A candidate q is evaluated only if every integer reference sample that its
interpolation reads, for the whole N by N block, lies inside the integer
window. With qx = 4 ix + fx (fx in 0 to 3) the columns read are bx + ix to
bx + ix + N - 1 when fx is 0, and bx + ix - 3 to bx + ix + N + 3 otherwise.
Rows follow in the same way from qy, by and N. A candidate that fails is
skipped, and the record's FEDGE flag is set. The center always passes, because
the input checks keep v inside the window. The rule uses the full block even
where the block extends past the picture.

Prediction samples
------------------

Prediction follows HEVC luma sample interpolation and default weighted sample
prediction. With BD the bit depth (8, or 10 when TEN_BIT is set),
shift1 = BD - 8, shift3 = 14 - BD, and ``>>`` an arithmetic shift that rounds
toward minus infinity. The filter taps are listed below.

=====  ======================================
Phase  Taps fL[phase][0..7]
=====  ======================================
1      -1, 4, -10, 58, 17, -5, 1, 0
2      -1, 4, -11, 40, 40, -11, 4, -1
3      0, 1, -5, 17, 58, -10, 4, -1
=====  ======================================

For block sample (i, j), row i and column j, of candidate q, let
xI = bx + j + (qx >> 2), yI = by + i + (qy >> 2), fx = qx & 3 and fy = qy & 3.
The intermediate prediction P is:

* fx = 0 and fy = 0: P = R(xI, yI) << shift3;
* fx > 0 and fy = 0: P = (sum over k of fL[fx][k] R(xI + k - 3, yI)) >> shift1;
* fx = 0 and fy > 0: P = (sum over k of fL[fy][k] R(xI, yI + k - 3)) >> shift1;
* fx > 0 and fy > 0: with A(n) = (sum over k of fL[fx][k] R(xI + k - 3,
  yI + n - 3)) >> shift1 for n = 0 to 7, P = (sum over n of fL[fy][n] A(n))
  >> 6.

A(n) lies in [-6120, 22440] at 8 bits and [-6138, 22506] at 10 bits. P lies in
[-16830, 33150] at 8 bits and [-16880, 33247] at 10 bits, so it is carried as a
17-bit signed value. The uni-prediction sample is
U = clamp((P + 2^(13-BD)) >> (14 - BD), 0, 2^BD - 1). The bi-prediction sample
of two intermediate predictions P0 and P1 is
B = clamp((P0 + P1 + 2^(14-BD)) >> (15 - BD), 0, 2^BD - 1).

SATD and costs
--------------

The block is divided into 8x8 tiles. For a tile whose top-left sample lies
inside the picture, the difference d(i, j) is the current sample minus the
prediction sample where the current sample lies inside the picture, and 0
elsewhere. With H the 8x8 Hadamard matrix (H[k][l] = (-1) to the power of the
number of set bits of k AND l), S is the sum of the absolute values of
H d H, and the tile contributes (S + 2) >> 2. A tile whose top-left sample
lies outside the picture contributes 0. The SATD of a block is the sum over
its tiles. S of one tile is at most 523,776 at 10 bits, so a tile contributes
at most 130,944 and a 64x64 block at most 8,380,416, which fits 23 bits.

The vector cost of candidate q of a reference is
Tq[min(\|qx - 4 pmvx\|, 63)] + Tq[min(\|qy - 4 pmvy\|, 63)], where pmv is
the record's predicted vector (PMV_X, PMV_Y) and Tq is the job's table of 64
unsigned 16-bit entries. The cost of q is its SATD, from the uni-prediction
samples, plus its vector cost.

With two references, the bi-prediction of a block uses the best point of
each reference. Its SATD is computed from the bi-prediction samples B of the
two intermediate predictions, and its cost is that SATD plus the vector costs
of both best points. Uni and bi costs are at most 8,642,556 and fit 24 bits.

Records
=======

Every refined block produces one uni record per reference and, with two
references, one bi record. They leave in the order of the input records,
with each block's bi record after its reference 1 record. Each job ends with
one trailer beat with ``m_axis_tlast`` set. While ``m_axis_tvalid`` is high and
``m_axis_tready`` is low, ``tdata`` and ``tlast`` stay unchanged. Backpressure
stalls the refinement and never drops a record.

The uni record fields are listed below. Unlisted bits are zero.

=======  ========  ========================================================
Bits     Field     Contents
=======  ========  ========================================================
1:0      TYPE      1
2        REF       Reference index
4:3      BLOCK     Block size code
5        CAP       CAP of the input record
6        EDGE      EDGE of the input record
7        EARLY     EARLY of the input record
8        FEDGE     A candidate was skipped by the window rule
31:16    TAG       Output tag (``TAG``)
43:32    BLOCK_X   Block x in samples
55:44    BLOCK_Y   Block y in samples
65:56    MV_X      Refined vector x in quarter samples, two's complement
74:66    MV_Y      Refined vector y in quarter samples, two's complement
97:75    SATD      SATD at the refined vector
121:98   COST      Cost at the refined vector
=======  ========  ========================================================

The bi record fields are listed below. Unlisted bits are zero.

=======  ========  ========================================================
Bits     Field     Contents
=======  ========  ========================================================
1:0      TYPE      3
4:3      BLOCK     Block size code
31:16    TAG       Output tag
43:32    BLOCK_X   Block x in samples
55:44    BLOCK_Y   Block y in samples
97:75    SATD      Bi-prediction SATD
121:98   COST      Bi-prediction cost
=======  ========  ========================================================

The trailer has the integer engine's layout: TYPE 2 in bits 1:0, STATUS in
bits 9:8 (0 done, 1 error, 2 aborted, 3 flushed), the output tag in bits
31:16 and in bits 63:32 the number of records (uni and bi) sent for the job.

Ordering and Contention
=======================

The outcome wherever two requests meet on one register, queue or buffer is
listed below. The cases that the integer engine's interface lists for its
registers, queue, abort and read errors apply unchanged.

============================================================================  ===================================================
Case                                                                          Outcome
============================================================================  ===================================================
Abort and read error in one cycle                                             Abort wins, status aborted
Abort and input failure in one cycle                                          Abort wins, status aborted
Read error and input failure in one cycle                                     The read error is captured, status error
Abort and flushed input trailer in one cycle                                  Abort wins, status aborted, queue flushed
Read error and flushed input trailer in one cycle                             The read error wins, status error
Input failure or read error during a drain, or after a flushed input trailer  Ignored, the status stays
Abort in the completion cycle                                                 The job ends done, jobs queued at the abort
                                                                              are flushed
Submit during a drain                                                         Stays queued and starts after the drain
Input beat of another tag                                                     Taken, dropped and counted while a job runs
Input beat while no job runs                                                  Not taken, waits at the source
Output backpressure                                                           Refinement stalls; input fills to 128 records
                                                                              and then stalls the integer engine
============================================================================  ===================================================

Resets and Failures of Either Block
===================================

The two engines have their own resets, and each manager port is reset with
its engine. The outcomes below assume the tag rule, and none of them hangs
without software being able to recover by abort or reset. Note that the
integer engine's beats wait at the input while no refinement job runs, so an
integer job whose records or trailers are still to be sent stays busy until
the next refinement job takes or drops them. Software therefore submits the
next refinement job without waiting for the integer engine to become idle.

=========================================  ==================================================  =====================================
Event                                      Refinement engine                                   Software
=========================================  ==================================================  =====================================
Integer engine aborted, job A running,     The refinement job of A takes the prefix of A       Submit new pairs of jobs with new
B queued                                   and its aborted trailer and fails with code 11,     tags
                                           flushing its own queue. B's flushed trailer is
                                           dropped unless a job with tag B runs, which then
                                           ends flushed
Integer engine read error in job A         As above, with code 10                              As above
Integer engine reset alone in job A        The refinement job of A takes the prefix and        Abort the refinement job, then submit
                                           then waits, because no trailer comes. A beat        new pairs of jobs with new tags
                                           withdrawn by the reset has no effect
Refinement engine aborted or failed while  Its trailer is sent after the drain. The rest       Submit the next refinement job with
the integer engine keeps sending           of A waits at the input while no job runs and is    the tag of the next integer job
                                           dropped by the next job, whose tag differs
Refinement engine reset alone              The job is abandoned without a trailer. Reads in    Reset the refinement engine's
                                           flight are forgotten with the interconnect port     interconnect port with it, then as
                                           that is reset with it. The rest of A is dropped     above
                                           as above
=========================================  ==================================================  =====================================
