=============================================
Kiang-ME Lookahead Engine: Interface
=============================================

.. sectnum::

The lookahead engine (``kme_la_top``) prepares the statistics that rate
control needs before a picture is coded. For each job it halves the current
picture in both directions, writes the half-resolution (lowres) picture back to
memory, searches every lowres 8x8 block against zero, one or two earlier
lowres pictures with the integer engine's search, estimates each block's intra
cost, and writes one cost-map entry per block and one summary per picture.
Software programs a job through the register port, and the engine reads and
writes memory through its AXI4 manager. It has no stream port. This document
specifies what is seen at the ports, the registers and in memory. The
reference model and the tests are written from it alone. Where it refers to
the integer engine, it means the Kiang-ME Motion Estimation Engine: Interface
document, release 1.1.

Ports
=====

The block has one clock and one reset. Every port is synchronous to ``clk``.
The ports of ``kme_la_top`` are listed below.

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
``m_axi_aw*``                 out    \-      AXI4 write address, as the read address
``m_axi_w*``                  out    \-      AXI4 write data: data 256, strb 32, last,
                                             valid; ready in
``m_axi_b*``                  in     \-      AXI4 write response: id 5, resp 2, valid;
                                             ready out
``irq``                       out    1       Level interrupt, active high
============================  ====== ======  ==============================================

AXI4 manager
------------

Every read and write is an INCR burst of 32-byte beats (``arsize`` and
``awsize`` 5) that never crosses a 4 KB boundary. ``arcache`` and ``awcache``
are 0011, ``arprot`` and ``awprot`` are 000, and ``arlock``, ``awlock``,
``arqos`` and ``awqos`` are 0. Each read in flight has an ID of its own, so
read bursts can complete in any order and their beats can interleave. Every
write uses ``awid`` 0, so write responses return in issue order. The number
of reads in flight never exceeds the job's read limit, and the number of
write bursts whose address has been sent and whose response has not been
accepted never exceeds the job's write limit (register ``AXI_CFG``). R beats
and B responses are accepted within a bounded number of cycles whatever the
state of the write channels. A response other than OKAY fails the job, as
the Errors section describes.

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``, and one sampled low edge is
a complete reset. While it is low every valid and ready output of the block
is low, so no port offers or accepts a transfer. A transfer can be offered
and accepted in the first cycle after ``rst_n`` rises. A reset in mid-job has
the effects listed below at each port.

==========  ====================================================================
Port        Effect of a reset in mid-job
==========  ====================================================================
``s_axil``  A register access whose response has not been accepted is
            abandoned without a response. Every register returns to its reset
            value, the job queue is emptied and ``LAST_JOB`` is not written
``m_axi``   Every read in flight and every write awaiting its response is
            forgotten, and a write burst whose W beats are not all sent is left
            incomplete. The interconnect port must be reset together with the
            engine, as AXI requires of all agents on one bus, and must forget
            those transactions. Otherwise a response in flight returns under an
            ID that the next job reuses
``irq``     Low from the first reset cycle, because ``IRQ_STATUS`` and
            ``IRQ_ENABLE`` are cleared
==========  ====================================================================

The running job is abandoned without a summary. The bytes that it would
write (the Write sets section) can hold any value after the reset, because a
burst may have been cut short. No byte outside them is written.

Registers
=========

The register port behaves as the integer engine's: address bits 1:0 are
ignored, a write changes the bytes whose strobe is set, the write address and
data can arrive in either order, every response is OKAY, unmapped addresses
read as zero and ignore writes, and a read and a write accepted in one cycle
are ordered read first.

Register map
------------

The registers are listed below. Addresses are byte offsets. A register at an
offset that the integer engine also uses has the same meaning, except that
``MODE`` has no BLOCK, TWO_REF, COLOC or FIELD_WR field and gives the number
of references in REFS. The references are lowres pictures.

======  ===============  ======  ===========  =========================================
Offset  Name             Access  Reset        Contents
======  ===============  ======  ===========  =========================================
0x000   ID               RO      0x4B4C4131   Block identifier
0x004   VERSION          RO      0x00000001   Bits 15:8 major, 7:0 minor release
0x008   CTRL             WO      \-           Bit 0 SUBMIT, bit 1 ABORT, write 1 to act
0x00C   STATUS           RO      0            Bit 0 BUSY, bits 2:1 QUEUE, bit 3 DRAINING
0x010   IRQ_STATUS       W1C     0            Bit 0 DONE, 1 ERROR, 2 ABORTED,
                                              3 CFG_ERR, 4 OVERFLOW
0x014   IRQ_ENABLE       RW      0            Same bits as IRQ_STATUS
0x018   ERR_ADDR_LO      RO      0            Failing address, bits 31:0
0x01C   ERR_ADDR_HI      RO      0            Failing address, bits 39:32 in 7:0
0x020   ERR_INFO         RO      0            Bits 2:0 source, 5:4 response,
                                              31:16 job tag
0x024   LAST_JOB         RO      0            Bits 15:0 tag, 17:16 status,
                                              bit 31 valid, of the last ended job
0x040   CUR_BASE_LO      RW      0            Current picture base, bits 31:0
0x044   CUR_BASE_HI      RW      0            Bits 39:32 in 7:0
0x048   REF0_BASE_LO     RW      0            Lowres reference 0 base
0x04C   REF0_BASE_HI     RW      0
0x050   REF1_BASE_LO     RW      0            Lowres reference 1 base
0x054   REF1_BASE_HI     RW      0
0x068   PIC_PITCH        RW      0            Bits 15:0, bytes between current rows
0x070   PIC_SIZE         RW      0            Bits 12:0 width W, 27:16 height H
0x074   MODE             RW      0            Bit 3 TEN_BIT, 4 SPATIAL,
                                              bits 9:8 REFS
0x078   RANGE            RW      0x00002040   Bits 6:0 RX, 13:8 RY, in lowres samples
0x07C   SEARCH           RW      0x00000010   Bits 5:0 CAP
0x080   EARLY            RW      0            Bits 22:0 early-exit threshold
0x084   TAG              RW      0            Bits 15:0 job tag
0x088   AXI_CFG          RW      0x00002020   Bits 5:0 read limit, 13:8 write limit
0x08C   REF_PITCH        RW      0            Bits 15:0, bytes between reference rows
0x090   OUT_BASE_LO      RW      0            Lowres output base
0x094   OUT_BASE_HI      RW      0
0x098   MAP_BASE_LO      RW      0            Cost-map base
0x09C   MAP_BASE_HI      RW      0
0x0A0   SUM_ADDR_LO      RW      0            Summary address
0x0A4   SUM_ADDR_HI      RW      0
0x0A8   OUT_PITCH        RW      0            Bits 15:0, bytes between output rows
0x0AC   MAP_PITCH        RW      0            Bits 15:0, bytes between map rows
0x100   COST[0..31]      RW      0            COST[i] bits 15:0 hold T[2i],
 ..                                           bits 31:16 hold T[2i+1]
0x17C
0x180   RESULT[0..7]     RO      0            RESULT[i] holds bits 32i+31:32i of the
 ..                                           summary of the last done job
0x19C
======  ===============  ======  ===========  =========================================

Unused bits read as zero and ignore writes. Every ``*_HI`` register holds
address bits 39:32 in its bits 7:0. REFS is the number of references, 0, 1 or
2. Error sources are 0 reference 0, 1 reference 1, 2 current picture,
3 lowres output, 4 cost map and 5 summary.

``VERSION`` reads 0x00000001, which is release 0.1 of the block and of this
map. Software that finds a major number other than 0 must not assume the map
above.

Status and interrupt
--------------------

``STATUS.BUSY`` is set while a job runs or drains. ``STATUS.QUEUE`` is the
number of accepted jobs waiting in the queue (0 to 2). ``STATUS.DRAINING`` is
set from the acceptance of an abort or error until the stopped job has ended
and the jobs that it flushes are recorded. ``IRQ_STATUS`` bits
are sticky and are set by the events below.

========  =====================================================================
Bit       Set when
========  =====================================================================
DONE      A job ends done
ERROR     A failed job ends, after its drain
ABORTED   The drain that an abort started is over and its flushed jobs are
          recorded
CFG_ERR   A submit fails the parameter check
OVERFLOW  A submit finds the queue full
========  =====================================================================

A write of 1 to clear a bit of ``IRQ_STATUS`` that is accepted no later than
the cycle in which an event sets the bit leaves it set, and one accepted later
clears it.

``irq`` is high while any bit of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` is set.
``ERR_ADDR`` and ``ERR_INFO`` capture the first non-OKAY response of a job and
keep it until the next job fails. For a read, ``ERR_ADDR`` holds the start
address of the failing burst, whichever of its beats carried the error. For a
write it holds the ``AWADDR`` of the failing burst. An error during an abort
drain is not captured.

``LAST_JOB`` is written when each job ends, with status 0 done, 1 error,
2 aborted or 3 flushed. Flushed jobs are recorded one after another in queue
order. ``RESULT`` is loaded with the job's summary when a job ends done, and
a job that ends in any other way leaves it unchanged.

Jobs
====

A job is one picture. Software writes the parameter registers and then writes
1 to ``CTRL.SUBMIT``. Submit checks the parameters, and if they pass and the
queue has room, it captures every parameter register, the cost table included,
into the two-deep job queue. Later register writes never change a captured or
running job.

Submit check
------------

A submit is rejected, sets ``CFG_ERR`` and is otherwise dropped when any rule
below fails. WL is the lowres width and B the bytes per sample (1, or 2 when
TEN_BIT is set).

* W is 128 to 4096 and a multiple of 8. H is 128 to 2304.
* REFS is 0, 1 or 2.
* RX is 8 to 64, RY is 8 to 32, CAP is 1 to 32. The read limit and the write
  limit are each 1 to 32.
* ``CUR_BASE`` and ``PIC_PITCH`` are multiples of 128, and ``PIC_PITCH`` is
  at least W x B.
* ``OUT_BASE`` and ``OUT_PITCH`` are multiples of 128, and ``OUT_PITCH`` is at
  least WL x B.
* ``MAP_BASE`` and ``MAP_PITCH`` are multiples of 128, and ``MAP_PITCH`` is at
  least 2 x WL, the bytes of one row of entries.
* ``SUM_ADDR`` is a multiple of 32.
* When REFS is 1 or 2, ``REF0_BASE`` and ``REF_PITCH`` are multiples of 128
  and ``REF_PITCH`` is at least WL x B. When REFS is 2, ``REF1_BASE`` is a
  multiple of 128.

A submit that passes the check when two jobs are already queued is dropped
and sets ``OVERFLOW``. The queue level is taken at the start of the cycle, so a
submit in the cycle that a job starts from a full queue still overflows.

Frame start and completion
--------------------------

When no job is running and the queue holds a job, the frame starts and the
head of the queue becomes the running job. A running job is done in the cycle
that its summary's OKAY response is accepted. It ends as done, error or
aborted, and then the next queued job starts. Every accepted job ends exactly
once and is recorded in ``LAST_JOB``.

``DONE`` is set, and ``LAST_JOB`` and ``RESULT`` are written, three cycles
after the summary's response is accepted. A write of 1 to clear ``DONE`` that
is accepted up to three cycles after the response therefore leaves it set. The
next frame also starts three cycles after the response, so a submit accepted
up to three cycles after it still finds the queue level before the start.

Abort
-----

Writing 1 to ``CTRL.ABORT`` while a job runs stops it. The engine issues no
new read or write. An AR or AW can still be presented in the two cycles after
the abort or error is accepted, and none later. The engine sends the W beats
of every write burst whose address it has sent, waits for every read and
write response of the job and for the searches and intra estimates under way,
and then ends the running job as aborted. The ports do not show that cycle,
and a submit accepted before it still finds the jobs to be flushed in the
queue. The engine then records one flushed job for each job that was queued
when the abort was accepted, in queue order, and sets ``ABORTED``.
Jobs submitted after the abort was accepted stay queued, and the first of
them starts without another submit once the flushed jobs are recorded. An
abort while no job runs flushes the queued jobs in the same way and sets
``ABORTED``.

An abort accepted during the drain of an earlier abort or error is held. So is
an abort accepted in the cycle that the running job's summary response is
accepted, or later, because that job is then done. The running job ends as it
would have without the abort, and the held abort then acts as an abort while
no job runs. It flushes only the jobs that were queued when it was
accepted and are still queued. A write of 1 to both ``CTRL.ABORT`` and
``CTRL.SUBMIT`` acts as the abort followed by the submit, and the submit sees
the queue level from before the abort.

An abort that is accepted after the summary's address was sent and before its
response stops the job as aborted, although the summary burst is completed as
every other burst of the drain.

Errors
------

A response other than OKAY on any read or write fails the running job. Data
of a failing read is never used. Handling then follows the abort, with the
running job ending as error and ``ERROR`` set instead of ``ABORTED``. The jobs
flushed are those queued in the cycle that the error is accepted, and jobs
submitted later stay queued. A job whose submit is accepted in that cycle
stays queued, as with an abort. The failing address and source go to
``ERR_ADDR`` and ``ERR_INFO``, and a later error in the same job is not
captured. A failed job never writes its summary, except a job whose summary
write itself fails.

Pictures
========

Layouts
-------

Pictures are luma planes, with the integer engine's layouts. In the 8-bit
layout sample (x, y) is the byte at base + y x pitch + x. In the 10-bit layout
it is the little-endian 16-bit container at base + y x pitch + 2x whose bits
9:0 hold the sample. Bits 15:10 of a container that the engine reads are
masked to zero, and the engine writes them as zero.

The current picture is W by H samples at ``CUR_BASE`` with ``PIC_PITCH``. Each
reference is a lowres picture of WL by HL samples with ``REF_PITCH``, at
``REF0_BASE`` or ``REF1_BASE``. The job's lowres picture is written at
``OUT_BASE`` with ``OUT_PITCH``. Every picture of a job uses the bit depth of
TEN_BIT. Current picture rows are read in bursts of at most 128 bytes that
start on a 128-byte boundary. A job reads no reference that it does not have.
A read never touches a byte at or past base + rows x pitch, nor a byte of a
row at or past the 32-byte aligned end of the word that holds the row's last
sample.

Lowres picture
--------------

The lowres picture has WL columns and HL rows:

  WL = 8 x ceil(W / 16),  HL = ceil(H / 2)

With F the current picture and its coordinates clamped into it,
F(x, y) = cur[clamp(y, 0, H-1)][clamp(x, 0, W-1)], lowres sample (x, y) for
0 <= x < WL and 0 <= y < HL is

  low(x, y) = (F(2x, 2y) + F(2x+1, 2y) + F(2x, 2y+1) + F(2x+1, 2y+1) + 2) >> 2

The columns that round WL up to a multiple of 8, and the last row when H is
odd, are therefore given by the same edge replication as the integer engine's
reference samples. As an example, W 1928 gives WL 968, whose columns 964 to
967 are made from column 1927 alone. The lowres picture is the job's current
picture for the search and the intra estimate.

Search
======

Each lowres 8x8 block is searched against each reference of the job with the
integer engine's rules of its Search section (CTUs and blocks, reference
samples and SAD, window, vector cost, predictors and search order), applied
to the lowres pictures. In those rules W and H are WL and HL, the current
picture is the job's lowres picture, the references are the lowres references,
the block size is 8, and TWO_REF is set when REFS is 2. There is no
co-located predictor, so the predictor round is zero, left, above and
above-right, the last three only when SPATIAL is set. RX, RY, CAP, EARLY and
the cost table T are the job's. The window of RX 64 and RY 32 lowres samples
covers plus or minus 128 by 64 samples of the current picture. The result of
each search is the vector, its cost and the CAP, EDGE and EARLY flags. It
never depends on timing.

The picture is walked in 64x64 lowres CTUs in raster order, each of which is
128x128 samples of the current picture. Blocks are taken in raster order
inside each CTU. Because WL is a multiple of 8 every block column is whole,
and a block row is partial only when HL is not a multiple of 8.

Intra Estimate
==============

Every block also gets an intra cost from four predictions made from the
lowres picture's own samples. Let the block's top-left sample be (bx, by),
with i the row and j the column of a block sample.

Neighbors
---------

The prediction uses 18 neighbor samples, listed below in the order of the
substitution rule.

==========  ======================  ==================================
Name        Lowres position         Available when
==========  ======================  ==================================
BL          (bx - 1, by + 8)        bx > 0, by + 8 < HL, and by + 8 is
                                    not a multiple of 64
L[7..0]     (bx - 1, by + i)        bx > 0 and by + i < HL
A[0..7]     (bx + j, by - 1)        by > 0
AR          (bx + 8, by - 1)        by > 0, bx + 8 < WL, and not both
                                    bx + 8 a multiple of 64 and by not
                                    a multiple of 64
==========  ======================  ==================================

A neighbor is thus available when it lies inside the lowres picture, with
two exceptions. The below-left sample of a block in its CTU's bottom block
row lies in the next CTU row, and the above-right sample of a block in its
CTU's right block column, below the CTU's top block row, lies in the next CTU
of the row. Both are unavailable. The above and above-right samples of a CTU's
top block row, and the left and below-left samples of its left block column,
are available inside the picture.

Unavailable neighbors are substituted in the order BL, L[7], L[6] down to
L[0], A[0] up to A[7], AR, which is HEVC's order without the corner sample:

1. When no neighbor is available, every neighbor is half the sample range,
   128 at 8 bits and 512 at 10 bits.
2. Otherwise, when BL is unavailable, it takes the value of the first
   available neighbor in the order.
3. Then each unavailable neighbor after BL, in the order, takes the value of
   the one before it.

Predictions
-----------

The four modes and their codes are listed below, with the HEVC formulas for
an 8x8 block and no smoothing of the neighbors and no boundary filter.

====  ==========  ===============================================================
Code  Mode        Prediction P(i, j)
====  ==========  ===============================================================
0     DC          (A[0] + ... + A[7] + L[0] + ... + L[7] + 8) >> 4
1     Horizontal  L[i]
2     Vertical    A[j]
3     Planar      ((7 - j) L[i] + (j + 1) AR + (7 - i) A[j] + (i + 1) BL + 8) >> 4
====  ==========  ===============================================================

The SAD of a mode is the sum of \|low(bx + j, by + i) - P(i, j)\| over the block
samples with by + i < HL. The intra cost is the lowest SAD of the four, and on
equal SAD the mode with the lower code wins. The intra cost is at most 65,472
at 10 bits.

Cost Map and Summary
====================

Best choice
-----------

Each block has a best choice among the references of the job and intra, by
the lowest cost, where a reference's cost is its search cost and intra's is
the intra cost. On equal cost the order reference 0, reference 1, intra
decides. The best choice codes are 0 reference 0, 1 reference 1 and 2 intra.
A job with no reference always chooses intra.

Cost-map entry
--------------

The map holds one 16-byte entry per block. The entry of the block in block
column c and block row r, whose top-left lowres sample is (8c, 8r), is at
``MAP_BASE`` + r x ``MAP_PITCH`` + 16c. A job has WL / 8 block columns and
ceil(HL / 8) block rows. The entry's fields are listed below, as bits of the
little-endian 128-bit value whose byte 0 is at the entry's address. Unlisted
bits are zero.

=======  ===========  ==========================================================
Bits     Field        Contents
=======  ===========  ==========================================================
19:0     REF0_COST    Search cost against reference 0
20       REF0_CAP     CAP flag of that search
21       REF0_EDGE    EDGE flag of that search
22       REF0_EARLY   EARLY flag of that search
31:24    REF0_MV_X    Vector x against reference 0, two's complement
51:32    REF1_COST    Search cost against reference 1
52       REF1_CAP     CAP flag of that search
53       REF1_EDGE    EDGE flag of that search
54       REF1_EARLY   EARLY flag of that search
63:56    REF0_MV_Y    Vector y against reference 0, two's complement
83:64    INTRA_COST   Intra cost
85:84    INTRA_MODE   Code of the mode that gave the intra cost
95:88    REF1_MV_X    Vector x against reference 1, two's complement
115:96   BEST_COST    Cost of the best choice
117:116  BEST         Best choice code
127:120  REF1_MV_Y    Vector y against reference 1, two's complement
=======  ===========  ==========================================================

A search cost is at most 65,472 + 2 x 65,535 = 196,542. For a reference that
the job does not have, the cost field is 0xFFFFF (all ones) and the flags and
vector of that reference are zero.

Summary
-------

The summary is one 32-byte value at ``SUM_ADDR``. Its fields are listed below,
as bits of the little-endian 256-bit value whose byte 0 is at ``SUM_ADDR``.
Unlisted bits are zero.

=======  ============  ==========================================================
Bits     Field         Contents
=======  ============  ==========================================================
39:0     INTRA_SUM     Sum of INTRA_COST over the job's blocks
55:40    TAG           Job tag
57:56    STATUS        0, done
59:58    REFS          Number of references of the job
63       VALID         1
103:64   REF0_SUM      Sum of REF0_COST, or 0 when the job has no reference
127:104  BLOCKS        Number of blocks, (WL / 8) x ceil(HL / 8)
167:128  REF1_SUM      Sum of REF1_COST, or 0 when the job has fewer than two
191:168  INTRA_BLOCKS  Number of blocks whose best choice is intra
231:192  BEST_SUM      Sum of BEST_COST
=======  ============  ==========================================================

The sums are 40 bits wide and never wrap, because a job has at most 36,864
blocks (256 by 144), whose costs sum to less than 2^33. The same 256 bits are
readable in ``RESULT[0..7]`` once the job is done.

Writes
======

Write sets
----------

A job writes exactly the bytes listed below, each once, and no other byte.

==========  ==========================================  ===============================
Set         Bytes                                       For
==========  ==========================================  ===============================
Lowres      ``OUT_BASE`` + y x ``OUT_PITCH`` + 0 to     Every row y < HL
            WL x B - 1
Map         ``MAP_BASE`` + r x ``MAP_PITCH`` + 0 to     Every block row r < ceil(HL / 8)
            2 x WL - 1
Summary     ``SUM_ADDR`` + 0 to 31                      A job that is done
==========  ==========================================  ===============================

Bursts
------

Each write is one INCR burst inside a 4 KB page, with ``wstrb`` set exactly
for the bytes of the set that it writes. A lowres CTU at lowres (x0, y0) is
written as one burst per row y, y0 <= y < min(y0 + 64, HL), which covers its
min(64, WL - x0) samples (64 bytes at 8 bits, 128 at 10 bits, less at the
right edge). Its map entries are written as one burst per block row, covering
min(8, (WL - x0) / 8) entries of 16 bytes. The summary is one single-beat
burst with every strobe set. Every burst starts on a 32-byte boundary, so only
the last beat of a burst at the right picture edge has clear strobes.

Order
-----

A burst's first W beat is sent only after its AW handshake, and W beats
follow AW order. The order of the lowres and map bursts among themselves is
not specified. The summary's address is sent only after every read of the
job has completed and every earlier write of the job has its response, and
the job is done when the summary's response is accepted. Every write of a job
therefore has its response before the next job starts.

Ordering and Contention
=======================

Outcomes
--------

The outcome wherever two events meet is listed below. The cases that the
integer engine's interface lists for its registers, queue, submit and abort
apply unchanged, with a job's end in place of its trailer.

==============================================  ====================================================
Case                                            Outcome
==============================================  ====================================================
Abort and read error in one cycle               Abort wins, status aborted, error not captured
Abort and write error in one cycle              Abort wins, status aborted, error not captured
Read error and write error in one cycle         Status error, the read error is captured
Abort, read error and write error in one cycle  Abort wins, status aborted, error not captured
Summary response and an abort in one cycle      The abort is held, the job ends done, and the
                                                abort then flushes the jobs queued at it
Summary response and another error              Cannot occur, because the summary is sent after
                                                every read and every earlier write has its response
Abort with the summary outstanding              Status aborted, the summary burst completes
Summary write error                             Status error, source 5, ``ERR_ADDR`` is ``SUM_ADDR``
Read or write error during a drain              Ignored, the status stays
Abort during a drain                            Held until the drain ends, then flushes the jobs
                                                queued at it
Submit during a drain                           Stays queued and starts after the drain
Submit in the cycle of an error response        Stays queued, and starts after the drain
Write backpressure                              The search and the intra estimate stall, and no
                                                entry is lost
==============================================  ====================================================

Memory after each end
---------------------

What software may rely on in memory after each end of a job is listed below.
No end writes a byte outside the job's write sets, and every write of the job
has its response before the job's end is recorded.

=====================  ===============================================================
End                    Memory
=====================  ===============================================================
Done                   Every byte of the lowres, map and summary sets holds the value
                       of this document
Error                  No summary, unless the summary write itself failed, in which
                       case the lowres and map sets are complete and the summary bytes
                       are unspecified. Otherwise each byte of the lowres and map sets
                       holds its earlier value or its final value, except the bytes of
                       the failing write, which are unspecified
Aborted                Each byte of the lowres and map sets holds its earlier value
                       or its final value. The summary is written only when its
                       address was sent before the abort, and software must not
                       rely on it either way
Flushed                Nothing written
Reset in mid-job       No summary, the bytes of the lowres and map sets are unspecified
=====================  ===============================================================

Software Rules
==============

The engine cannot check the rules below, and a job that breaks one is outside
this specification.

* A job's lowres output, map and summary do not overlap each other, its
  references or its current picture.
* A reference is a lowres picture that an earlier job wrote and that ended
  done, with the same W, H and TEN_BIT, and ``REF_PITCH`` is that job's
  ``OUT_PITCH``. A job queued behind the job that writes its reference reads
  complete data, because a job ends only after every write has its response,
  and a failure of the writing job flushes the jobs queued behind it.
* Memory that a running job reads or writes is not changed by other agents
  until the job ends.
