Centralia-BDM interface
=======================

The block takes one complex sample stream at a nominal 76.8 ksps, finds burst carriers in it, and sends every burst it demodulates as one record of header words and 4-bit soft values. It has one clock and one reset, one AXI4-Stream input, one AXI4-Stream output, an APB4 register port and a level interrupt. This note gives everything that is seen at those ports. Numeric behaviour inside the block is in ``architecture.rst``.

Ports
-----

All ports are synchronous to ``clk_i`` (64 MHz).

=====================  =====  =====  ====================================================
Port                   Dir    Width  Use
=====================  =====  =====  ====================================================
``clk_i``              in     1      clock, 64 MHz
``rst_ni``             in     1      asynchronous reset, active low
``s_axis_tvalid_i``    in     1      sample valid
``s_axis_tready_o``    out    1      sample accepted
``s_axis_tdata_i``     in     32     one complex sample
``m_axis_tvalid_o``    out    1      record word valid
``m_axis_tready_i``    in     1      record word accepted
``m_axis_tdata_o``     out    32     record word
``m_axis_tlast_o``     out    1      last word of a record
``psel_i``             in     1      APB select
``penable_i``          in     1      APB enable
``pwrite_i``           in     1      APB write
``paddr_i``            in     12     APB byte address
``pwdata_i``           in     32     APB write data
``pstrb_i``            in     4      APB write strobes
``pprot_i``            in     3      APB protection (ignored)
``pready_o``           out    1      APB ready
``prdata_o``           out    32     APB read data
``pslverr_o``          out    1      APB error
``irq_o``              out    1      level interrupt
=====================  =====  =====  ====================================================

Both streams follow the AXI4-Stream rules. A transfer happens in a cycle where ``tvalid`` and ``tready`` are both high. Once the block asserts ``m_axis_tvalid_o`` it holds it, with ``m_axis_tdata_o`` and ``m_axis_tlast_o`` stable, until the word is accepted. The block never waits for ``m_axis_tready_i`` before asserting ``m_axis_tvalid_o``.

Sample input
------------

==========  ====================================================
Bits        Field
==========  ====================================================
[11:0]      I, two's complement
[15:12]     ignored
[27:16]     Q, two's complement
[31:28]     ignored
==========  ====================================================

Outside reset ``s_axis_tready_o`` is high in every cycle, so one sample can be accepted per cycle. Every accepted sample gets the next value of a 64-bit sample count, which starts at zero after reset. Timestamps and all sample positions in this document are values of that count.

The input is not buffered beyond the sample ring. A source that sends faster than the guaranteed rates below gets every sample accepted, but the functions listed may then miss their deadlines in the ways described.

Guaranteed input rates
~~~~~~~~~~~~~~~~~~~~~~

The nominal rate leaves 833.3 cycles per sample. The block never assumes an exact cadence. The minimum spacing at which each function is guaranteed is:

=============================================================================  =================
Function                                                                       Cycles per sample
=============================================================================  =================
ring write, no sample lost                                                     1
band scanner and allocator, no late frame, up to 4 demodulating contexts       64
band scanner and allocator, no late frame, up to 32 demodulating contexts      416
demodulation of up to 4 demodulating contexts, no overrun                      64
demodulation of up to 32 demodulating contexts, no overrun                     416
=============================================================================  =================

A demodulating context is a busy context that has not finished its burst. A finished context that waits for its record to leave is not checked for overrun and needs no share of the pipeline. Above the scanner rate for the number of demodulating contexts a frame can be late. The scanner then drops its history, counts the event in ``CNT_SCAN_LATE``, sets ``IRQ_STATUS[3]`` and learns its floor again (see ``architecture.rst``). Above the demodulation rate a context can be aborted with status OVERRUN.

Record output
-------------

A record is 8 header words followed by the packed soft values. ``m_axis_tlast_o`` is high on the last word, which is header word 7 when the record holds no soft values.

============  ========  ==========================================================
Word          Bits      Field
============  ========  ==========================================================
0             [31:24]   sync, 0xCB
0             [23:20]   status: 0 OK, 1 LOST, 2 NO_UW, 3 OVERRUN
0             [19:18]   mode: 0 BPSK, 1 QPSK, 2 OQPSK
0             [17]      rate: 0 for 2,400 baud, 1 for 4,800 baud
0             [16:15]   segment index
0             [14:13]   zero
0             [12:8]    context index
0             [7:0]     header length in words, 8
1             [12:0]    data symbols in the record, 0 to 2,048
1             [15:13]   zero
1             [23:16]   pilot slip, 1 when the burst ended at a pilot block found at another rotation, else 0
1             [25:24]   rotation R fixed at UW lock (multiples of 90 degrees)
1             [31:26]   zero
2             [31:0]    timestamp, bits 31:0
3             [31:0]    timestamp, bits 63:32
4             [7:0]     timestamp fraction, 1/256 sample
4             [31:8]    zero
5             [31:0]    frequency, DDS word (two's complement, 2^32 per 76.8 kHz)
6             [15:0]    Es/N0, two's complement, 1/16 dB
6             [31:16]   zero
7             [19:0]    catch-up samples
7             [31:20]   zero
8 and on      [31:0]    soft values, eight per word, first value in [3:0]
============  ========  ==========================================================

The timestamp is the sample count, with fraction, at which the centre of the first unique-word symbol passed the input. It is zero when the record has no UW lock. A burst that ends as OVERRUN while a UW candidate waits for the next symbol beat has no UW lock. The frequency is the DDS word in use at the end of the burst, that is the scanner's coarse estimate plus the data-aided correction. Es/N0 is zero without UW lock and in builds without the estimator. Catch-up samples is the number of samples written between the allocation of the context and the first moment its backlog fell below one job, and 0 for a burst that never got there. It is always below 2^20. It depends on the cycle timing of the whole block, so a testbench checks it against a bound, not against a model value.

Soft values are 4-bit two's complement. The quantizer has no zero level: a value v stands for v + 1/2 in steps of a quarter of the nominal amplitude, so the range is -8 to +7 and the sign bit is the hard decision. BPSK gives one value per data symbol. QPSK and OQPSK give two per data symbol, I first. Values are packed in order and the last word is padded with zero nibbles. Pilot symbols are not sent. A value of 0 or more stands for bit 0 (symbol +1) and a negative value for bit 1, after the rotation of the burst. A record with status NO_UW, or OVERRUN before UW lock, holds no soft values. A LOST record from a failed pilot check holds the data symbols before that pilot block. A LOST record from the slip watch holds the data symbols written before the beat on which the watch tripped.

The UW is searched in the symbols of index below ``UW_LIMIT``. A burst with no UW candidate by then ends as NO_UW at symbol ``UW_LIMIT``. A candidate that waits for the next symbol beat when the limit is reached can still be replaced once, and the UW is then taken by symbol ``UW_LIMIT + 1`` at the latest (see ``architecture.rst``, "UW search").

The pilot check (see ``architecture.rst``, Payload and pilots) vouches for the pilot blocks of an OK record, each of which was found on grid, in the alignment and at the rotation fixed at lock. It does not vouch for every data symbol. The check cannot see:

- a slip late in a block, which still passes at r = 0 (at the default thresholds a BPSK slip of 180 degrees after pilot symbol 11 or later, or a QPSK slip of 90 degrees after pilot symbol 8 or later);
- a slip after the last pilot block, because nothing after it is checked, and a payload of 256 symbols or less has no pilot block at all.

The slip watch (see ``architecture.rst``, Slip watch) ends a burst as LOST when its timing moves more than 3/8 symbol from where it was at lock or at the last passed check, also where no pilot block follows. It cannot see a carrier slip without a timing slide, an OQPSK lock in the wrong pairing, or a jump of the received signal by half a symbol, so an OK record without a pilot block after its last data symbol can still hold a wrong stretch of data. A carrier that stops after the last pilot block, or anywhere in a payload of 256 data symbols or fewer, leaves the loops without a signal. The timing then wanders and the watch ends the burst as LOST only once tau has moved past its bound, a few hundred symbols after the stop at low Eb/N0 and later at high Eb/N0, so such a burst usually ends as OK with soft values of noise after the stop. A burst that the watch ends within a pilot block is not checked at that block, so its slip field is 0 and ``CNT_SLIP`` does not count a turned block in it.

In a LOST record the data symbols after the last passed check, or after the lock, are not verified either.

Records leave whole and one at a time. Their order is the order in which the bursts finished, which is free with respect to their detection order and their contexts. A testbench matches records by timestamp and frequency.

Registers
---------

The APB port has zero wait states outside reset. ``pready_o`` is high in the access phase of every transfer. Addresses are byte addresses of 32-bit words, and the two low address bits are ignored. Reads of reserved bits return zero.

============  ==================  ======  ============  ===============================================
Address       Name                Access  Reset         Fields
============  ==================  ======  ============  ===============================================
0x000         ``ID``              RO      0xCBD0_0100   block identifier and version
0x004         ``BUILD``           RO      build         [0] QPSK and OQPSK present, [1] Es/N0 present, [15:8] contexts, [31:16] ring depth / 256
0x008         ``CTRL``            RW      0             [0] scanner enable, [1] allocation enable
0x00C         ``STATUS``          RO      0x1           [0] pipeline idle, [1] record pending, [2] scanner enabled and learning
0x010         ``IRQ_STATUS``      W1C     0             [0] drop, [1] overrun record, [2] record sent, [3] late frame
0x014         ``IRQ_MASK``        RW      0             same bits as ``IRQ_STATUS``
0x018         ``BUSY``            RO      0             one bit per context owned by a burst
0x01C         ``LIVE``            RO      0             one bit per busy context that has reached the live edge
0x020         ``SCAN_CFG``        RW      0x1004_3050   [7:0] alpha, [15:8] beta (unsigned Q4.4), [19:16] floor shift, [31:24] learning frames
0x024         ``SCAN_FREEZE``     RW      48            [7:0] frames a floor may stay frozen
0x028         ``MERGE``           RW      384           [9:0] merge radius, 1/256 bin
0x02C         ``GUARD``           RW      256           [12:0] lookback guard, samples
0x030         ``UW``              RW      0x1ACF_FC1D   unique word, bit 31 sent first
0x034         ``PILOT``           RW      0x396C        [15:0] pilot pattern, bit 15 sent first
0x038         ``SYNC_THR``        RW      0x0018_3050   [7:0] UW threshold, [15:8] pilot threshold, [23:16] loss threshold
0x03C         ``UW_LIMIT``        RW      288           [11:0] UW search limit, symbols from the context start
0x040         ``CAR_ACQ_4800``    RW      0x0201_0322   [15:0] Kp, [31:16] Ki, carrier loop in acquisition
0x044         ``CAR_TRK_4800``    RW      0x003B_0112   carrier loop in tracking, same fields
0x048         ``TIM_4800``        RW      0x03DA_0302   timing loop, same fields
0x04C         ``CAR_ACQ_2400``    RW      0x0201_0322   as for 4,800 baud
0x050         ``CAR_TRK_2400``    RW      0x00E7_021E   as for 4,800 baud
0x054         ``TIM_2400``        RW      0x03DA_0302   as for 4,800 baud
0x080 + 16n   ``SEG_LOW[n]``      RW      0             [15:0] low edge, two's complement, 1/256 bin (shadow)
0x084 + 16n   ``SEG_HIGH[n]``     RW      0             [15:0] high edge (shadow)
0x088 + 16n   ``SEG_CFG[n]``      RW      0x0800_0000   [0] enable, [2:1] mode, [3] rate (1 for 4,800), [27:16] payload length (shadow)
0x0C0         ``SEG_COMMIT``      WO      n/a           write with bit 0 set copies every shadow entry to the active table
0x0FC         ``CNT_CLEAR``       WO      n/a           write with bit 0 set clears every counter
0x100         ``CNT_PEAKS``       RO      0             peaks reported by the scanner
0x104         ``CNT_DETECT``      RO      0             detections (confirmed new tones)
0x108         ``CNT_MERGE``       RO      0             peaks merged into a table entry
0x10C         ``CNT_OOB``         RO      0             peaks outside every enabled segment
0x110         ``CNT_DROP``        RO      0             detections with no free context
0x114         ``CNT_REC_OK``      RO      0             records with status OK
0x118         ``CNT_REC_LOST``    RO      0             records with status LOST
0x11C         ``CNT_REC_NOUW``    RO      0             records with status NO_UW
0x120         ``CNT_REC_OVR``     RO      0             records with status OVERRUN
0x124         ``CNT_SLIP``        RO      0             records with the pilot slip field set
0x128         ``CNT_IGNORED``     RO      0             new tones seen while allocation is disabled, and tones confirmed while it is disabled or out of band
0x12C         ``CNT_EXPIRED``     RO      0             pending tones that aged out unconfirmed
0x130         ``CNT_TONE_FULL``   RO      0             new tones with the tone table full
0x134         ``CNT_SCAN_LATE``   RO      0             late frames
0x138         ``CNT_FRAMES``      RO      0             frames processed by the scanner
0x13C         ``WORST_CATCHUP``   RO      0             largest catch-up samples of any record
============  ==================  ======  ============  ===============================================

In the segment table n runs from 0 to 3. Segment reads return the shadow copy, and ``SEG_LOW`` and ``SEG_HIGH`` read back with bits 31:16 equal to bit 15, so a value read can be written back. ``SEG_CFG`` holds a payload length of 2,048 as 0x800.

``STATUS[0]`` is high when no context is between its allocation and its release. The allocator then offers no init token, the scheduler holds no busy context and no token in flight, and the record unit holds no finish and sends no record. A context no longer counts from the cycle after its record's last word is accepted, while ``BUSY`` keeps its bit until the allocator applies the release at the next frame marker. The releases and allocations of one marker reach ``BUSY`` one at a time. ``STATUS[1]`` is high while a finish waits in the record queue or a record is being sent. ``STATUS[2]`` is set from the first tick that takes the scanner enable and clear from the start of the last learning frame. A late frame sets it again, and a tick that takes the enable clear clears it. A read returns the bits as they stand in the cycle of its access phase.

Every counter is 32 bits wide and saturates at 0xFFFF_FFFF. The record counters, ``CNT_SLIP``, ``WORST_CATCHUP`` and the record and overrun interrupt bits count a record when its last word is accepted, so ``CNT_SLIP`` equals the number of records sent with the pilot slip field set. ``CNT_CLEAR`` clears all of them and ``WORST_CATCHUP`` together. A counter event in the same cycle as the clear is lost.

Write timing
~~~~~~~~~~~~

The scanner and the allocator work frame by frame. The tick of frame f is the cycle that accepts sample 128 f + 255. Everything they use for frame f is taken from the registers as they stand at that tick: ``CTRL``, ``SCAN_CFG``, ``SCAN_FREEZE``, ``MERGE``, ``GUARD``, the active segment table and every per-burst setting. A write whose access phase ends in the tick cycle is not seen by that frame. At the guaranteed input rates ``BUSY`` and the allocator counters show the outcome of frame f by the tick of frame f + 2.

- Every per-burst setting is copied into the context at allocation: the segment's mode, rate and payload length, ``UW``, ``PILOT``, ``SYNC_THR``, ``UW_LIMIT`` and the loop gains of the burst's rate. A later write never changes a burst in flight.
- Segment words go to a shadow copy. A write to ``SEG_COMMIT`` copies all four shadow entries to the active table at once. Detections use the active table of their frame's tick.
- ``GUARD`` enters the start estimate when a tone is first seen.
- Clearing allocation enable lets busy contexts finish. New tones seen while it is clear, and pending tones confirmed while it is clear, are ignored for as long as they are seen and are never allocated later. Once sighted C times within 24 frames they screen like confirmed tones (see "Bursts near a confirmed burst"). Clearing scanner enable stops frame processing from the next tick. Setting it again restarts the learning period.

PSLVERR
~~~~~~~

A transfer ends with ``pslverr_o`` high, and a write then changes nothing, in these cases:

- an address not in the table above, read or write;
- a write to a read-only register;
- a read of a write-only register;
- a write with ``pstrb_i`` other than 0xF;
- a ``PILOT`` value that breaks the balance rule: it must hold exactly eight ones, no run of more than three equal bits and no stretch of more than four alternating bits;
- a ``SEG_CFG`` payload length of zero or above 2,048, or a mode of 3;
- ``SEG_LOW`` or ``SEG_HIGH`` with bits 31:16 other than the sign extension of bit 15.

In a build without QPSK a ``SEG_CFG`` write with mode 1 or 2 is accepted and the mode field reads back as BPSK.

Interrupt
~~~~~~~~~

``irq_o`` is the OR of ``IRQ_STATUS & IRQ_MASK``. Each status bit is set by its event and cleared by writing 1 to it. An event in the same cycle as the clear keeps the bit set.

Reset
-----

``rst_ni`` is asserted asynchronously and released synchronously, two clock edges after it rises. While the block is in reset:

- ``s_axis_tready_o``, ``m_axis_tvalid_o`` and ``pready_o`` are low, so no port accepts a transfer;
- ``irq_o`` and ``pslverr_o`` are low.

Reset clears the sample count, every context, the scanner history and floor, the tone table, every counter, the registers to their reset values and any record in progress. A record cut by reset is lost and is not counted. RAM contents are not cleared. Every unit clears the context state it needs when it receives the context's init token, so no result depends on what a RAM held before.

In the first cycle after reset every port is ready. A sample offered in that cycle is accepted as sample 0. An APB transfer whose setup phase is in that cycle completes normally and sees reset values. ``m_axis_tvalid_o`` stays low until the first record.

Where requests meet
-------------------

==========================================  ====================================================================================
Resource                                    Outcome
==========================================  ====================================================================================
ring RAM port                               the write wins. Reads wait. Scanner and job fetch alternate when both are waiting.
ring read of an unwritten sample            never issued. The scanner and the job fetch ask only for written samples.
job fetch of an overwritten sample          the job is void. Its outputs are dropped and the burst ends with OVERRUN.
record output                               one record at a time, in the order the bursts finished
two finishes for one context                the first to reach the record unit wins. The second is dropped. One record results.
register write and frame snapshot           a write ending in the tick cycle of frame f is seen from frame f + 1
segment commit and detection                detections of frame f use the table active at its tick
release and peak                            a release stamped at sample count c is applied before the peaks of frame f if c < 128 f + 256, otherwise before those of frame f + 1
counter clear and event                     the event is lost
counter or ``IRQ_STATUS`` read and event    the read returns the value before the event. The next read includes it.
interrupt clear and event                   the bit stays set
==========================================  ====================================================================================

The release rule makes the choice of context a function of the sample stream and the times records are sent. A context is released in the cycle its record's last word is accepted, and that cycle's sample count (the number of samples written before it) is its stamp. Frame f covers samples 128 f to 128 f + 255.

Bursts in adjacent bins
~~~~~~~~~~~~~~~~~~~~~~~

Two bursts of equal Eb/N0 whose carriers lie one or two scanner bins apart and that start together meet on one scanner bin. The outcomes are:

- In every case detections equal records plus drops, and no burst is dropped.
- 300 Hz apart: exactly one record. Its status and frequency are not specified, because it holds whichever carrier the demodulator locks to, or neither.
- 600 Hz apart, both carriers bin-centred with the exact spacing and a carrier phase difference D from 150 to 210 degrees at every frame start: two records with status OK, each within 150 Hz of its own carrier.
- Every other case: zero to two records, each with a frequency within 150 Hz of a carrier or of the midpoint between them.

This is a limit of the scanner's resolution. At 300 Hz one burst is always lost. At 600 Hz both bursts are lost at most phases when bin-centred and at every phase midway between bins. No counter records these losses.

Bursts near a confirmed burst
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tone sighted C times within 24 frames of its first sighting (confirmed, or ignored while allocation is disabled) screens peaks until the end frame of the burst that its segment describes, or of the longest burst when it has left every segment (``architecture.rst``, Allocator). A screened peak lies within 11/16 of the confirmed burst's symbol rate of its tone (3,300 Hz at 4,800 baud, 1,650 Hz at 2,400) and has a four-frame sum below a quarter of the confirmed tone's strongest one. It counts in ``CNT_PEAKS`` alone. The outcomes are:

- A burst's own preamble lines and data spectrum give no detection while it is screened, whether the burst has a context, was dropped or was ignored, and whatever its record.
- A burst that starts within that reach with less than about a quarter of the confirmed burst's carrier power is not detected while it is screened, and no counter records the loss.
- A burst within the merge radius of a tone that is still seen merges into that tone's entry and is not detected.
- With more than 48 screens due at once, a later confirmation loads none.
- A burst at the confirmed burst's carrier power or above, on its preamble line, gets exactly one detection and one record. While the two bursts overlap, the status and payload of both records are not specified.
