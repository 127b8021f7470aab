Valetudinary-RX interface
=========================

The block has one clock, one synchronous reset, an AXI4-Stream sample input, an
AXI4-Stream output for packet data, an APB4 register port and one interrupt.
The top is ``vrx_top`` with parameters NUM_CHANNELS (1 to 8, default 8) and
MAX_SF (8 to 12, default 12). A third parameter, INDEX_START (default 0), sets the
index of the first sample after an enable. It exists so that tests can start a
channel just below the index wrap, and a product build leaves it at 0.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - 600 MHz clock
   * - rst_n
     - in
     - 1
     - synchronous reset, active low
   * - s_axis_tvalid
     - in
     - 1
     - sample valid
   * - s_axis_tready
     - out
     - 1
     - sample accepted
   * - s_axis_tdata
     - in
     - 48
     - I in [23:0], Q in [47:24], two's complement
   * - s_axis_tuser
     - in
     - 3
     - channel number
   * - m_axis_tvalid
     - out
     - 1
     - output beat valid
   * - m_axis_tready
     - in
     - 1
     - output beat accepted
   * - m_axis_tdata
     - out
     - 64
     - burst payload, see below
   * - m_axis_tkeep
     - out
     - 8
     - valid bytes; all ones except in the last beat of an LLR burst
   * - m_axis_tlast
     - out
     - 1
     - last beat of a burst
   * - m_axis_tid
     - out
     - 3
     - channel number
   * - m_axis_tuser
     - out
     - 2
     - burst type: 0 metadata, 1 LLR, 2 equalized symbols, 3 end status
   * - s_apb_psel, s_apb_penable, s_apb_pwrite
     - in
     - 1
     - APB4 control
   * - s_apb_paddr
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - s_apb_pwdata
     - in
     - 32
     - write data
   * - s_apb_pstrb
     - in
     - 4
     - write strobes, honoured per byte
   * - s_apb_pprot
     - in
     - 3
     - ignored
   * - s_apb_prdata
     - out
     - 32
     - read data
   * - s_apb_pready
     - out
     - 1
     - always high in the access phase, low in reset
   * - s_apb_pslverr
     - out
     - 1
     - error response for an unmapped address
   * - irq
     - out
     - 1
     - level interrupt, active high

Sample input
------------

The input accepts at most one sample every 8 cycles. ``s_axis_tready`` is low in
reset and in the cycles when the ingest is busy with the previous sample. A
sample whose channel is disabled, or whose channel number is NUM_CHANNELS or
higher, is accepted and dropped, and counted (CH_DROPPED or DROPPED_ABSENT).
Samples of one channel must arrive in time order, and channels may interleave
freely.

Output stream
-------------

The output carries bursts. A burst is never interleaved with another burst, and
bursts of different channels interleave in any order. Within one channel,
bursts leave in the order metadata, LLR (or equalized symbols) for each payload
symbol in order, end status. ``m_axis_tvalid`` stays high until the beat is
accepted, and the beat does not change while it waits.

Control bursts (metadata and end status) and data bursts (LLR or equalized
symbols) come from different units and are merged into the output FIFO whole,
in the order in which they leave m_axis. When bursts of both kinds wait, they
take turns: after a control burst a waiting data burst goes next, and after a
data burst a waiting control burst goes next. A burst that waits to start is
therefore passed by at most one burst of the other kind, counting the one in
progress, so a data burst waits behind at most four control beats and a
control burst behind at most one data burst. The first time both kinds wait
after reset, the control burst goes first. The turns are taken where bursts
enter the output FIFO, so at m_axis a burst also waits behind every beat
already in that FIFO (up to 256).

Metadata burst (TUSER 0), four beats:

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 63:0
     - TIMESTAMP, counter value in the cycle the captured sample was accepted
   * - 1
     - 31:0
     - OFFSET, signed, header start minus captured sample index, Q23.8 samples
   * - 1
     - 63:32
     - SEQUENCE, count of good headers on this channel since it was enabled,
       before this one
   * - 2
     - 19:0
     - F, frequency offset, signed, Q11.8 CSS bins
   * - 2
     - 39:20
     - T, timing offset against the grid of the windows that detected the
       packet (the search grid, or after a capture the dropped packet's
       aligned grid), signed, Q11.8 samples
   * - 2
     - 63:40
     - zero
   * - 3
     - 15:0
     - RSSI, signed Q8.8 dB relative to one ring LSB squared
   * - 3
     - 31:16
     - SNR, signed Q8.8 dB
   * - 3
     - 57:32
     - HEADER bits 25:0 (fields and CRC)
   * - 3
     - 61:58
     - SF in effect, after an out-of-range value is taken as the nearest legal
       one
   * - 3
     - 63:62
     - BW code in effect, after an out-of-range value is taken as the nearest
       legal one

LLR burst (TUSER 1), one per payload symbol: ``ceil(D b / 8)`` beats, byte j of
beat i is the signed LLR number ``8 i + j`` of the symbol. Unused bytes of the last
beat are zero and their TKEEP bits are clear.

Equalized-symbol burst (TUSER 2), one per payload symbol in capture mode
(CH_CONFIG.EQ_CAPTURE), instead of the LLR burst: ``D/2`` beats, each with two
data subcarriers in order, ``{Im z1, Re z1, Im z0, Re z0}`` as signed Q3.12
(4,096 is 1.0), rounded half away from zero and clamped to plus or minus 32,767.
A subcarrier with ``H = 0`` gives ``z = 0``. For verification a component matches
when it is within ``16 + |expected|/128`` of the model's value.

End-status burst (TUSER 3), one beat: bits [7:0] STATUS, [18:8] the number of
payload symbols sent, [31:19] zero, [63:32] the SEQUENCE of the packet's
metadata. A disable whose retiring job was the last payload symbol ends the
packet with OK.

.. list-table::
   :header-rows: 1

   * - STATUS
     - Meaning
   * - 0
     - OK, every symbol sent
   * - 1
     - OVERFLOW, a window was overwritten before its load ended
   * - 2
     - OUTPUT_OVERRUN, no room in the LLR FIFO before the deadline
   * - 3
     - reserved, never sent: a capture drops the packet before its metadata, so
       the packet gets no end status
   * - 4
     - DISABLED, the channel was disabled

The arrival time of the header start in clock cycles is
``TIMESTAMP + OFFSET / 256 x 600 MHz / B``.

Registers
---------

All registers are 32 bits wide. Global registers sit at 0x000 to 0x0FF and the
registers of channel c at ``0x400 + 0x80 c``. Any other address, or a channel
register of a channel at or above NUM_CHANNELS, is unmapped: the access gets
PSLVERR, reads return zero and writes have no effect. Fields not listed read as
zero and ignore writes. RW is read-write, RO read-only (writes ignored), W1C
clears the bits written as one, and WC means that a write sets the counter to
the written value.

Global registers:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x56525801
     - block identification and version
   * - 0x004
     - BUILD
     - RO
     - parameters
     - [3:0] NUM_CHANNELS, [7:4] MAX_SF
   * - 0x008
     - TICK_CYCLES
     - RW
     - 1200
     - [15:0] clock cycles per base tick (values below 16 act as 16)
   * - 0x010
     - IRQ_RAW
     - W1C
     - 0
     - bit 4c+0 header accepted, 4c+1 packet ended, 4c+2 error (sync failure,
       header error), 4c+3 overflow, for channel c
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - same layout
   * - 0x018
     - IRQ_STATUS
     - RO
     - 0
     - IRQ_RAW and IRQ_ENABLE; irq is registered and follows any set bit one
       cycle later. Bits of channels at or above NUM_CHANNELS read as zero in
       all three registers and ignore writes
   * - 0x020
     - TIMESTAMP_LO
     - RO
     - 0
     - counter bits [31:0]; a read also copies bits [63:32] to TIMESTAMP_HI.
       The counter is zero in the first cycle after reset and counts every
       cycle
   * - 0x024
     - TIMESTAMP_HI
     - RO
     - 0
     - bits [63:32] as copied by the last TIMESTAMP_LO read
   * - 0x028
     - TIMESTAMP_LOAD_LO
     - RW
     - 0
     - low half for a load
   * - 0x02C
     - TIMESTAMP_LOAD_HI
     - RW
     - 0
     - a write loads the counter with ``{written value, TIMESTAMP_LOAD_LO}``
   * - 0x030
     - FFT_BUSY
     - WC
     - 0
     - cycles in which the FFT engine was owned by a job
   * - 0x034
     - FFT_CYCLES
     - WC
     - 0
     - every clock cycle, counted alongside FFT_BUSY
   * - 0x040
     - DROPPED_ABSENT
     - WC
     - 0
     - samples for channels at or above NUM_CHANNELS

Channel registers, at ``0x400 + 0x80 c``:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - CH_CONFIG
     - RW
     - 0x000220C0
     - [0] ENABLE, [7:4] SF (7 to 12), [9:8] BW (0 500 kHz, 1 250 kHz,
       2 125 kHz), [10] EQ_CAPTURE, [13:12] DET_LOG2K (1 or 2), [18:16] CAP_K.
       The fields read back as written.
   * - 0x04
     - CH_SYNC_WORD
     - RW
     - 0x00200010
     - [11:0] S1, [27:16] S2, in bins modulo N, each more than six bins
       from 0 and from the other (specification, Sync word). A shift closer to 0
       is taken as written, and because the preamble test comes first, a
       sync-word window whose leading bin lies within three bins of r counts as
       preamble. Shifts within six bins of each other are taken as written too,
       and a preamble window can then pass as the second sync-word chirp.
   * - 0x08
     - CH_THRESHOLD
     - RW
     - 0x004000A0
     - [11:0] PAR_THR, Q8.4, read when the peak unit starts on each window
       and acting from then on; [27:16] CAP_THR, Q8.4, values below 96 (6.0,
       which includes the reset value) act as 96 and read back as written
   * - 0x0C
     - CH_NCO_FREQ
     - RW
     - 0
     - [31:0] signed phase step per sample, 2^-32 turn
   * - 0x10
     - CH_GAIN
     - RW
     - 0x000C0100
     - [15:0] GAIN, Q8.8; [20:16] LLR_SHIFT, a mode field
   * - 0x14
     - CH_STATUS
     - RO, W1C on [4]
     - 0
     - [2:0] STATE (0 IDLE, 1 SEARCH, 2 ALIGN, 3 SYNC, 4 DOWN, 5 HEADER,
       6 TRAINING, 7 PAYLOAD), [3] PENDING, [4] OVERFLOW, [15:8] last end STATUS
   * - 0x18
     - CH_HEADER
     - RO
     - 0
     - [25:0] header bits of the last good header
   * - 0x1C
     - CH_FREQ
     - RO
     - 0
     - F of the last good header, Q11.8, sign-extended
   * - 0x20
     - CH_TIME
     - RO
     - 0
     - T of the last good header, Q11.8, sign-extended
   * - 0x24
     - CH_LEVEL
     - RO
     - 0
     - [15:0] RSSI, [31:16] SNR of the last good header
   * - 0x40
     - CH_DETECT
     - WC
     - 0
     - preambles detected
   * - 0x44
     - CH_SYNC_FAIL
     - WC
     - 0
     - sync word failures
   * - 0x48
     - CH_HEADER_ERROR
     - WC
     - 0
     - headers failing CRC or field checks
   * - 0x4C
     - CH_PACKET
     - WC
     - 0
     - good headers
   * - 0x50
     - CH_CAPTURE
     - WC
     - 0
     - packets dropped for a stronger preamble
   * - 0x54
     - CH_ABORT_OVERFLOW
     - WC
     - 0
     - packets ended with OVERFLOW
   * - 0x58
     - CH_ABORT_OVERRUN
     - WC
     - 0
     - packets ended with OUTPUT_OVERRUN
   * - 0x5C
     - CH_SEARCH_SKIP
     - WC
     - 0
     - search windows lost because they were about to be overwritten before
       their load ended; a search job cancelled by a disable is not counted
   * - 0x60
     - CH_DROPPED
     - WC
     - 0
     - samples accepted while the channel was inactive, including those
       between the disabling write and the deactivation. Every accepted
       sample of a channel below NUM_CHANNELS is either written to its ring
       or counted here. A sample accepted before the disabling write may
       still be written.
   * - 0x64
     - CH_SATURATED
     - WC
     - 0
     - samples with a clamped component
   * - 0x68
     - CH_PACKET_END
     - WC
     - 0
     - end-status bursts sent

Requests that meet
------------------

The cycle of an APB read or write is its access phase: a read returns the
value in that cycle, and a write acts at its end.

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - A counter is written in the cycle it counts an event
     - the counter takes the written value plus one
   * - A counter is read in the cycle it counts an event
     - the read returns the value before the event
   * - IRQ_RAW is written to clear a bit in the cycle a new event of the same
       bit arrives
     - the bit stays set
   * - CH_STATUS.OVERFLOW cleared in the cycle of a new overflow
     - the bit stays set
   * - TIMESTAMP_LOAD_HI written
     - the counter takes the loaded value in the next cycle and counts on from
       there; a TIMESTAMP_LO read in the same access sequence sees either
       consistently
   * - Ring write and FFT ring read in the same cycle
     - the write goes first, and the read waits a cycle
   * - Two channels' jobs ready with equal deadlines
     - the lower channel number is dispatched first
   * - ENABLE cleared and set again before the old job retires
     - the enable is held pending (PENDING set) and takes effect when the old job
       has retired
   * - Mode fields written while the channel is enabled (SF, BW, the sync
       word, DET_LOG2K, EQ_CAPTURE and LLR_SHIFT, sampled when the channel
       becomes active)
     - no effect until the next enable
   * - PAR_THR written while the peak unit works on a window of the channel
     - PAR_THR is read when the peak unit starts on each window, and acts
       from the next window on
