============================================
Kiang-ME Motion Estimation Engine: Interface
============================================

.. sectnum::

Kiang-ME finds an integer motion vector for every block of a picture against one
or two reference pictures held in memory. Software programs a job through the
register port, the engine reads the pictures through its AXI4 manager, and one
result record per block and reference leaves on the AXI4-Stream port. This
document specifies what is seen at the ports and registers. The reference model
and the tests are written from it alone.

Ports
=====

The block has one clock and one reset. Every port is synchronous to ``clk``.
The ports of ``kme_top`` are listed below.

============================  ====== ======  ==============================================
Port                          Dir    Width   Use
============================  ====== ======  ==============================================
``clk``                       in     1       Clock, 333 MHz
``rst_n``                     in     1       Synchronous reset, active low
``s_axil_awvalid/awready``    in/out 1       AXI4-Lite write address handshake
``s_axil_awaddr``             in     12      Write address
``s_axil_awprot``             in     3       Ignored
``s_axil_wvalid/wready``      in/out 1       Write data handshake
``s_axil_wdata``              in     32      Write data
``s_axil_wstrb``              in     4       Byte strobes
``s_axil_bvalid/bready``      out/in 1       Write response handshake
``s_axil_bresp``              out    2       Always OKAY
``s_axil_arvalid/arready``    in/out 1       Read address handshake
``s_axil_araddr``             in     12      Read address
``s_axil_arprot``             in     3       Ignored
``s_axil_rvalid/rready``      out/in 1       Read data handshake
``s_axil_rdata``              out    32      Read data
``s_axil_rresp``              out    2       Always OKAY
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
``m_axis_tvalid/tready``      out/in 1       Result stream handshake
``m_axis_tdata``              out    128     Record or trailer beat
``m_axis_tlast``              out    1       Set on the trailer beat of each job
``irq``                       out    1       Level interrupt, active high
============================  ====== ======  ==============================================

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``, and one sampled low edge is
a complete reset. While it is low, every
valid and ready output of the block is low, so no port offers or accepts a
transfer. Reset returns every register to its reset value, empties the job
queue, abandons the running job without a trailer, and forgets every
outstanding AXI transaction. The memory shares this reset, as AXI requires of
all agents on one bus. The stream sink need not share it. A reset withdraws
``m_axis_tvalid`` without a handshake, so a sink that is not reset with the
engine must tolerate a beat withdrawn that way, as the record input of the
fractional refinement engine does. A transfer can be offered and accepted in
the first cycle after ``rst_n`` rises.

AXI4 manager
------------

Every read and write is an INCR burst of 32-byte beats (``arsize`` and
``awsize`` 5) that never crosses a 4 KB boundary. ``arcache`` and ``awcache``
are 0011, ``arprot`` and ``awprot`` are 000, ``arlock``, ``awlock``,
``arqos`` and ``awqos`` are 0. Each read in flight has an ID of its own, so
read bursts can complete in any order and their beats can interleave. The
number of reads in flight never exceeds the job's read limit (register
``AXI_CFG``). R beats and B responses are accepted within a bounded number of
cycles whatever the state of the stream port. A response other than OKAY fails
the job, as section 7 describes.

Registers
=========

The register port is an AXI4-Lite subordinate with 32-bit data. Address bits
1:0 are ignored. A write changes the bytes whose strobe is set. The write
address and data can arrive in either order or together. A write is accepted
in the cycle of the later of its AW and W handshakes. Each response is held
until it is accepted. Reads of unmapped addresses return zero, writes to
them are ignored, and both get OKAY. The response is always OKAY.

A read and a write that are accepted in the same cycle are ordered read first:
the read returns the value from before the write.

The register map is listed below. Addresses are byte offsets.

======  ===============  ======  ===========  =========================================
Offset  Name             Access  Reset        Contents
======  ===============  ======  ===========  =========================================
0x000   ID               RO      0x4B4D4531   Block identifier
0x004   VERSION          RO      0x00000101   Bits 15:8 major, 7:0 minor release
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
0x048   REF0_BASE_LO     RW      0            Reference 0 base
0x04C   REF0_BASE_HI     RW      0
0x050   REF1_BASE_LO     RW      0            Reference 1 base
0x054   REF1_BASE_HI     RW      0
0x058   FRD_BASE_LO      RW      0            Co-located field base (read)
0x05C   FRD_BASE_HI      RW      0
0x060   FWR_BASE_LO      RW      0            Output field base (write)
0x064   FWR_BASE_HI      RW      0
0x068   PIC_PITCH        RW      0            Bits 15:0, bytes between picture rows
0x06C   FIELD_PITCH      RW      0            Bits 15:0, bytes between field rows
0x070   PIC_SIZE         RW      0            Bits 12:0 width, 27:16 height
0x074   MODE             RW      0x00000001   Bits 1:0 BLOCK, 2 TWO_REF, 3 TEN_BIT,
                                              4 SPATIAL, 5 COLOC, 6 FIELD_WR
0x078   RANGE            RW      0x00002040   Bits 6:0 RX, 13:8 RY
0x07C   SEARCH           RW      0x00000010   Bits 5:0 CAP
0x080   EARLY            RW      0            Bits 22:0 early-exit threshold
0x084   TAG              RW      0            Bits 15:0 job tag
0x088   AXI_CFG          RW      0x00000020   Bits 5:0 read limit
0x100   COST[0..31]      RW      0            COST[i] bits 15:0 hold T[2i],
 ..                                           bits 31:16 hold T[2i+1]
0x17C
======  ===============  ======  ===========  =========================================

Unused bits read as zero and ignore writes. BLOCK codes 0, 1, 2 and 3 select
8x8, 16x16, 32x32 and 64x64 blocks. Error sources are 0 reference 0,
1 reference 1, 2 current picture, 3 field read and 4 field write.

``VERSION`` reads 0x00000101 in this release, which is release 1.1 of the
block. Release 1.1 keeps the register map of release 1.0 and adds the
predicted vector to the record. Software that finds a major number other
than 1 must not assume the map above.

Status and interrupt
--------------------

``STATUS.BUSY`` is set while a job runs or drains. ``STATUS.QUEUE`` is the
number of accepted jobs waiting in the queue (0 to 2). ``STATUS.DRAINING`` is
set from the acceptance of an abort or error until the last trailer it caused
is sent. ``IRQ_STATUS`` bits are sticky and are set by these events:

========  =====================================================================
Bit       Set when
========  =====================================================================
DONE      A job's done trailer is accepted by the stream sink
ERROR     A failed job's trailer is accepted by the stream sink
ABORTED   The drain that an abort started is over and its trailers are sent
CFG_ERR   A submit fails the parameter check
OVERFLOW  A submit finds the queue full
========  =====================================================================

A write of 1 to clear a bit of ``IRQ_STATUS`` that is accepted no later than
the cycle in which an event sets the bit leaves it set, and one accepted later
clears it. ``DONE``, ``ERROR`` and ``ABORTED`` are set in the cycle after the
trailer handshake that sets them, so a write of 1 to clear one of them that is
accepted in the cycle of that handshake or the next leaves it set. ``ABORTED``
from an abort that finds no job to stop or flush is set two cycles after that
``CTRL`` write is accepted.

``irq`` is high while any bit of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` is set.
``ERR_ADDR`` and ``ERR_INFO`` capture the first non-OKAY response of a job and
keep it until the next job fails. ``ERR_ADDR`` holds the start address of the
failing burst, whichever of its beats carried the error. An error during an
abort drain is not captured. ``LAST_JOB`` is written when each trailer is
accepted.

Jobs
====

A job is one picture. Software writes the parameter registers and then writes
1 to ``CTRL.SUBMIT``. Submit checks the parameters, and if they pass and the
queue has room, it captures every parameter register, the cost table included,
into the two-deep job queue. Later register writes never change a captured or
running job.

Submit check
------------

A submit is rejected, sets ``CFG_ERR`` and is otherwise dropped, when any rule
below fails.

* Width is 64 to 4096 and a multiple of 8. Height is 64 to 2304.
* RX is 8 to 64, RY is 8 to 32, CAP is 1 to 32, the read limit is 1 to 32.
* ``CUR_BASE``, ``REF0_BASE``, ``REF1_BASE`` (when TWO_REF is set) and
  ``PIC_PITCH`` are multiples of 128. ``PIC_PITCH`` is at least the width
  times the bytes per sample (1, or 2 when TEN_BIT is set).
* When COLOC or FIELD_WR is set, the field base it uses and ``FIELD_PITCH``
  are multiples of 32, and ``FIELD_PITCH`` is at least 8 times
  ceil(width / 16).

A submit that passes the check when two jobs are already queued is dropped
and sets ``OVERFLOW``. The queue level is taken at the start of the cycle, so a
submit in the cycle that a frame starts from a full queue still overflows.

Frame start and completion
--------------------------

When no job is running and the queue holds a job, the frame starts: the head
of the queue becomes the running job. A job ends as done, error or aborted,
and then the next queued job starts. The next frame starts in the cycle after
the previous job's last trailer is accepted. With two jobs queued, a submit
accepted in that cycle therefore overflows, and one accepted a cycle later is
queued. Every accepted job ends with exactly one trailer.

Abort
-----

Writing 1 to ``CTRL.ABORT`` while a job runs stops it. The engine completes
every outstanding AXI transaction and discards the data, lets searches already
started finish, and sends the records that are complete in record order
without gaps. It then sends the running job's
trailer with status aborted and one trailer with status flushed for each job
that was queued when the abort was accepted, in queue order, and sets
``ABORTED``. Jobs submitted after the abort was accepted stay queued, and the
first of them starts without another submit once those trailers are sent.
An abort while no job runs flushes the queued jobs in the same way and sets
``ABORTED``. An abort accepted during the drain of an earlier abort or error,
or while a completed job's trailer waits for the stream, is held. It acts once
those trailers are sent, as an abort while no job runs, and flushes only the
jobs that were queued when it was accepted and are still queued. A job
submitted after the abort stays queued and starts once the flushed trailers
are sent. A write of 1 to both ``CTRL.ABORT`` and
``CTRL.SUBMIT`` acts as the abort followed by the submit, and the submit sees
the queue level from before the abort. An abort in the cycle that the running job completes does not
change that job: its trailer is done, and the abort acts on the queued jobs
once that trailer is sent. A job completes once its last search has finished
and every response of the job has been accepted, which the ports do not show.
An abort accepted after the job's last AXI response and before its trailer can
therefore leave it done or aborted.

Error
-----

A response other than OKAY on any read or write fails the running job. Its
data is never used. Handling then follows the abort, with status error for the
running job and ``ERROR`` set instead of ``ABORTED``. The jobs flushed are
those queued in the cycle that the error is accepted, and jobs submitted later
stay queued. A job whose submit is accepted in that cycle stays queued, as with
an abort. An error is never held, because every transaction of a job
completes before the job can end. The failing address and source go to
``ERR_ADDR`` and ``ERR_INFO``. For a write the address is the ``AWADDR`` of
the failing write. A later error in the same job is not captured.

An AR or AW can still be presented in the two cycles after an abort or error is
accepted, and none later. No search starts after it. Field writes already
issued complete, so the output field can hold the entries of some of
the CTUs that finished before the stop. Which ones is not specified.

Picture and field layouts
=========================

Pictures are luma planes. In the 8-bit layout sample (x, y) is the byte at
base + y * pitch + x. In the 10-bit layout it is the little-endian 16-bit
container at base + y * pitch + 2x whose bits 9:0 hold the sample. Bits
15:10 are masked to zero, so whatever they hold has no effect. The current picture and the references share width,
height and pitch. A read never touches a byte at or past base + H * pitch,
nor a byte of a row at or past its 32-byte aligned end that holds column W-1.

The vector field holds one 64-bit entry per 16x16 unit, reference 0 x,
reference 0 y, reference 1 x and reference 1 y as signed 16-bit values from
the low bits up, in raster order of units, with ``FIELD_PITCH`` bytes between
unit rows. Unit (u, v) is at base + v * FIELD_PITCH + 8u. The four units of
one unit row of a CTU are one aligned 32-byte beat. In 8x8 mode a unit stores
the vector of its top-left 8x8 block. In 32x32 and 64x64 modes every unit of a
block stores the block's vector. A job with one reference writes zero for
reference 1.

When COLOC is set, each CTU's unit rows that lie inside the picture are read
from ``FRD_BASE`` as single-beat bursts before any search of the CTU starts.
Entries of units past the right edge are read with their beat and ignored.
When FIELD_WR is set, each CTU's unit rows that lie inside the picture are
written to ``FWR_BASE`` as single-beat bursts after every search of the CTU
has finished, with ``WSTRB`` clear for the units past the right edge. Writes
use ``AWID`` 0. A job is done only when every write has its response. The
field of a job is read before any of its CTUs is searched that uses it and
written after, so a field can be read and written in place.

Search
======

CTUs and blocks
---------------

The picture is walked in 64x64 CTUs in raster order, including partial CTUs at
the right and bottom edges. Inside a CTU, blocks of the job's size are taken in
raster order. A block is searched when its top-left sample lies inside the
picture. Blocks wholly outside produce nothing.

Reference samples and SAD
-------------------------

A reference sample outside the picture takes the value of the nearest picture
sample, clamped in x and y separately:

  R(x, y) = ref[clamp(y, 0, H-1)][clamp(x, 0, W-1)]

For a block of size N at (bx, by) and a vector p = (px, py), the SAD is the
sum over 0 <= i, j < N, with bx + j < W and by + i < H, of
\|cur[by+i][bx+j] - R(bx+j+px, by+i+py)\|. Samples of the block outside the
picture are left out. At 8 bits samples are 0 to 255, at 10 bits 0 to 1023.

Window
------

A vector p is inside the window when \|px\| <= RX and \|py\| <= RY. A point
outside the window is never evaluated.

Vector cost
-----------

The predicted vector (pmv) is the component-wise median of the left, above
and above-right predictors of section 5.5, with an unavailable one counted as
(0, 0). When SPATIAL is clear all three are unavailable, so pmv is (0, 0). The
cost of point p is

  cost(p) = SAD(p) + T[min(\|px - pmvx\|, 63)] + T[min(\|py - pmvy\|, 63)]

where T is the job's table of 64 unsigned 16-bit entries. The cost is 23 bits
and never saturates.

Predictors
----------

The candidates of the predictor round are, in this order: zero, left, above,
above-right and co-located. Left, above and above-right are the final vectors
of the neighboring blocks of the same size for the same reference, and are
used only when SPATIAL is set. For a block of size N at (bx, by) they are the
blocks at (bx - N, by), (bx, by - N) and (bx + N, by - N). A neighbor is
unavailable when it lies outside the picture or has not been searched earlier
in record order:

* left is unavailable when bx is 0;
* above is unavailable when by is 0;
* above-right is unavailable when by is 0, when bx + N is at least W, and when
  bx + N is a multiple of 64 while by is not, because that block belongs to
  the next CTU.

Co-located is the field entry, for the same reference, of the 16x16 unit
(bx >> 4, by >> 4) that contains the block's top-left sample, with its two
signed 16-bit components. It is used only when COLOC is set. An unavailable
predictor is left out without a flag. A predictor equal to zero or to an
earlier predictor of the round is left out too, so no point is evaluated twice
in the predictor round. A predictor outside the window is skipped and sets the
edge flag.

Search order
------------

Each search is one block against one reference. It runs in rounds, and the
order of evaluation is fixed.

1. Predictor round. The predictors are evaluated in the order above. A
   predictor outside the window is skipped and sets the edge flag. The best
   point starts at the first evaluated point, which is always zero.
2. Large diamond rounds around the center, which starts at the best point.
   The offsets (0,-2), (-1,-1), (1,-1), (-2,0), (2,0), (-1,1), (1,1) and (0,2)
   are evaluated in that order. If no point of the round beats the center, the
   search goes on with the small diamond around the same center. Otherwise the
   best point becomes the center and another large round follows.
3. Small diamond rounds. The offsets (0,-1), (-1,0), (1,0) and (0,1) are
   evaluated in that order. If no point beats the center, the search has
   converged and ends. Otherwise the best point becomes the center and another
   small round follows.

The best point changes only when a point costs strictly less, so on equal cost
the earlier point wins. A diamond point outside the window is skipped and sets
the edge flag. Every diamond round counts as one iteration. Before each diamond
round the count is compared with CAP: when it has reached CAP, the search ends
with the cap flag set. A point may be evaluated more than once during a
search, which never changes the result, because a repeated point cannot cost
strictly less than the best.

Early exit applies when EARLY is not zero. After any round that does not end
the search, if the best cost is below EARLY, the search ends with the cap and
early flags set. The cap flag therefore means that the search stopped before
convergence, and the early flag gives the reason.

The result of a search is the best point, its SAD and cost, and the flags. It
does not depend on timing, on memory latency or on how many searches run at
once.

Records
=======

Every searched block produces exactly one record per reference. Records leave
in raster order of CTUs, then raster order of blocks inside the CTU, then
reference 0 before reference 1. A mode decision that works CTU by CTU takes
them in that order, and picture raster order would need a CTU row of records
on chip. Each job ends with one trailer beat with ``m_axis_tlast`` set. After
an error or abort, the records sent are a prefix of the complete job's
sequence.

``m_axis_tdata`` holds one record or trailer per beat. While ``m_axis_tvalid``
is high and ``m_axis_tready`` is low, ``tdata`` and ``tlast`` stay unchanged.
The record fields are listed below. Unlisted bits are zero.

=======  ========  ========================================================
Bits     Field     Contents
=======  ========  ========================================================
1:0      TYPE      1 for a record
2        REF       Reference index
4:3      BLOCK     Block size code
5        CAP       The search stopped before convergence
6        EDGE      A point was skipped because it lay outside the window
7        EARLY     The search stopped on the early-exit threshold
14:8     PMV_Y     Predicted vector y of the search, two's complement
31:16    TAG       Job tag
43:32    BLOCK_X   Block x in samples
55:44    BLOCK_Y   Block y in samples
63:56    MV_X      Vector x, two's complement
71:64    MV_Y      Vector y, two's complement, bit 71 is the sign
93:72    SAD       SAD at the vector
118:96   COST      Cost at the vector
127:120  PMV_X     Predicted vector x of the search, two's complement
=======  ========  ========================================================

PMV_X and PMV_Y give the pmv that the search used for its vector cost, so
(0, 0) when SPATIAL is clear. Release 1.0 left these bits zero.

The trailer fields are listed below. Unlisted bits are zero.

=======  ========  ========================================================
Bits     Field     Contents
=======  ========  ========================================================
1:0      TYPE      2 for a trailer
9:8      STATUS    0 done, 1 error, 2 aborted, 3 flushed
31:16    TAG       Job tag
63:32    COUNT     Number of records sent for the job
=======  ========  ========================================================

Ordering and contention
=======================

The outcome wherever two requests meet on one register, queue or buffer is
listed below.

=============================================  ===================================================
Case                                           Outcome
=============================================  ===================================================
Read and write of one register in one cycle    The read returns the value before the write
Event and W1C of one IRQ bit                   A W1C accepted no later than the cycle in which
                                               the event sets the bit leaves it set
Submit with two jobs queued                    Dropped, OVERFLOW set
Submit in the frame-start cycle                Sees the queue level before the start
Submit that fails the check with a full queue  CFG_ERR only
Abort in the completion cycle of a job         The job ends done, jobs queued at the abort
                                               are flushed
Abort and error in one cycle                   Abort wins, status aborted
Read error and write error in one cycle        Status error, the read error is captured
Error during an abort drain                    Ignored, the status stays aborted
Abort during a drain or a pending trailer      Held until those trailers are sent, then
                                               flushes the jobs queued at the abort
Abort, error and completion in one cycle       Abort beats error, error beats completion
Submit during an abort or error drain          Stays queued and starts after the drain
Submit in the cycle of an error response       Stays queued, and starts after the drain
Submit after a held abort                      Stays queued and starts after the flushed
                                               trailers
Abort and submit in one CTRL write             Abort acts first, so the new job stays queued
Field read and write of one buffer             Reads of a CTU precede its searches and writes
                                               follow them, so a field updates in place
Stream backpressure                            Searches stall; no record is dropped
=============================================  ===================================================
