====================================
Felsite-SCL interface specification
====================================

Felsite-SCL decodes and encodes the polar-coded control channels of 5G NR.
Firmware writes job descriptors into rings in memory and writes a doorbell
register. The block fetches each descriptor over its AXI4 master, decodes the
job from soft bits that the demapper has streamed into an occasion buffer, and
writes a 64-byte record into the completion ring. Every decode that is
admitted finishes on a cycle that firmware can compute before it submits the
job. Encode jobs produce rate-matched coded bits on a stream to the modulator.

This specification covers everything seen at the ports and registers. The
decoding arithmetic that fixes payload, status and metric bit for bit, and the
node schedule that fixes the decode time, are given in the Felsite-SCL
architecture document. Section numbers such as 38.212 5.3.1 refer to the 3GPP
NR specifications TS 38.211 and TS 38.212.


Top level
=========

The top module is ``fsl_top``. It has one clock and one synchronous reset.
Both builds have the same ports and differ only in their parameters.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 18 12 12 58

   * - Parameter
     - UE build
     - gNB build
     - Meaning
   * - ``ENGINES``
     - 2
     - 1
     - Number of decoder engines.
   * - ``DEC_N_MAX``
     - 512
     - 1024
     - Largest mother code length N that the engines decode.
   * - ``DEC_UPLINK``
     - 0
     - 1
     - Uplink control decoding (parity-check bits and coded-bit
       deinterleaving) is present.
   * - ``LIST_SIZE``
     - 8
     - 8
     - List size L of the decoder.
   * - ``CYCLE_W``
     - 32
     - 32
     - Width of the cycle counter, 16 to 32. Values below 32 are for tests
       only.

The encoder is the same in both builds and encodes every mode up to N = 1024.


``CYCLE_W`` narrows the cycle counter, the held and kept strobe cycles, every
free-time and decision stamp, the deadline tick + ``BUDGET`` and all compares on them to
that many bits, so that a test can reach idle gaps of 2^(CYCLE_W - 1) cycles.
``CYCLE``, ``STROBE_CYCLE``, ``PREDICTED`` and ``OBSERVED`` are then
zero-extended to 32 bits, budgets must stay below 2^(CYCLE_W - 2), and
``slot_time`` compares keep 32 bits.

The deadline compare takes done minus tick in serial order on ``CYCLE_W``
bits, so it holds while that difference stays below 2^(CYCLE_W - 1). Jobs
decided C_SCH cycles apart on one tick with no strobe between them reach
that after about 2^(CYCLE_W - 6) decisions (1,024 at ``CYCLE_W`` = 16,
2^26 in the shipped block), and the outcome of a job decided past that point
is not specified.

Cycles
------

A cycle is one period of ``clk``, from one rising edge to the next. Every rule
of this specification places events on cycles in the same way:

* An input, a handshake or a condition on cycle c is its value during cycle c,
  which the rising edge at the end of cycle c samples.
* A register, flag, index, count or credit that is set, cleared, written,
  advanced, returned or released on cycle c changes at the rising edge at the
  end of cycle c, and so does anything that takes effect on cycle c. It keeps
  its old value throughout cycle c and has its new value from cycle c + 1.
* The state on cycle c, or at the start of cycle c, is the state during
  cycle c. It includes the changes of every earlier cycle and none of
  cycle c.
* A register read returns the state on its read cycle (see AXI4-Lite slave),
  so it shows a change made on cycle c when its read cycle is c + 1 or later.
* An output port that is high, low or presented on cycle c has that value
  during cycle c. A port driven from a register shows a change made on
  cycle c from cycle c + 1.
* A span from cycle c or through cycle c includes cycle c.

For example, a register write performed on write cycle w changes the register
at the end of cycle w, so a read whose read cycle is w returns the old value
and a read whose read cycle is w + 1 returns the new one. The rules in which a
decision or a record sees a strobe on its own cycle say so with the words
"counting a strobe on that cycle".


Ports
=====

.. list-table:: Clock, reset, timer and interrupt
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 480 MHz. Every port is synchronous to it.
   * - ``rst``
     - in
     - 1
     - Synchronous reset, active high, registered at the block's edge
       (see Reset).
   * - ``slot_time``
     - in
     - 32
     - Slot-time count from the radio timer, sampled only on cycles where
       ``symbol_strobe`` is high.
   * - ``symbol_strobe``
     - in
     - 1
     - One strobe for every cycle on which it is high. The timer pulses it
       for one cycle per OFDM symbol. Successive strobes must carry
       increasing ``slot_time`` values in serial order. After a value that
       repeats or steps back, every rule still holds except those for a
       late job (see Late jobs). The cycle on which the block takes a
       strobe is given under Cycle counter and strobes.
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level. Driven from a register.

.. list-table:: AXI4-Lite slave ``s_axil`` (registers)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axil_awaddr``
     - in
     - 12
     - Write byte address. Bits [1:0] are ignored.
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - Write address handshake.
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data.
   * - ``s_axil_wstrb``
     - in
     - 4
     - Write strobes. Only all four set is a legal write.
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - Write data handshake.
   * - ``s_axil_bresp``
     - out
     - 2
     - Write response, OKAY (0) or SLVERR (2).
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - Write response handshake.
   * - ``s_axil_araddr``
     - in
     - 12
     - Read byte address. Bits [1:0] are ignored.
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - Read address handshake.
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data.
   * - ``s_axil_rresp``
     - out
     - 2
     - Read response, OKAY (0) or SLVERR (2).
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - Read data handshake.

.. list-table:: AXI4-Stream slave ``s_axis_llr`` (soft bits from the demapper)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axis_llr_tdata``
     - in
     - 96
     - Sixteen 6-bit LLRs. Lane i (0 to 15) is in bits [6i+5:6i].
   * - ``s_axis_llr_tuser``
     - in
     - 16
     - Occasion sequence number, read on the first beat of an occasion
       and ignored on the others.
   * - ``s_axis_llr_tlast``
     - in
     - 1
     - Marks the last beat of an occasion.
   * - ``s_axis_llr_tvalid``, ``s_axis_llr_tready``
     - in, out
     - 1
     - Beat handshake.

.. list-table:: AXI4 master ``m_axi`` (descriptors, payloads and records)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axi_araddr``
     - out
     - 64
     - Read byte address.
   * - ``m_axi_arid``
     - out
     - 4
     - Read ID, always 0.
   * - ``m_axi_arlen``
     - out
     - 8
     - Beats minus one.
   * - ``m_axi_arsize``
     - out
     - 3
     - Always 4 (16-byte beats).
   * - ``m_axi_arburst``
     - out
     - 2
     - Always 1 (INCR).
   * - ``m_axi_arcache``
     - out
     - 4
     - Always 4'b0011 (normal, non-cacheable, bufferable).
   * - ``m_axi_arprot``
     - out
     - 3
     - Always 0.
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - Read address handshake.
   * - ``m_axi_rdata``
     - in
     - 128
     - Read data.
   * - ``m_axi_rid``
     - in
     - 4
     - Ignored.
   * - ``m_axi_rresp``
     - in
     - 2
     - Any value other than OKAY is an error.
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of a burst.
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - Read data handshake.
   * - ``m_axi_awaddr``
     - out
     - 64
     - Write byte address.
   * - ``m_axi_awid``
     - out
     - 4
     - Write ID, always 0.
   * - ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``,
       ``m_axi_awcache``, ``m_axi_awprot``
     - out
     - 8, 3, 2, 4, 3
     - As on the read channel.
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - Write address handshake.
   * - ``m_axi_wdata``
     - out
     - 128
     - Write data.
   * - ``m_axi_wstrb``
     - out
     - 16
     - Always all ones.
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a burst.
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - Write data handshake.
   * - ``m_axi_bid``
     - in
     - 4
     - Ignored.
   * - ``m_axi_bresp``
     - in
     - 2
     - Any value other than OKAY is an error.
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - Write response handshake.

.. list-table:: AXI4-Stream master ``m_axis_enc`` (coded bits to the modulator)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axis_enc_tdata``
     - out
     - 64
     - Coded bits. Bit i of beat b is coded bit 64b + i of the job.
   * - ``m_axis_enc_tuser``
     - out
     - 16
     - Tag of the job, on every beat.
   * - ``m_axis_enc_tlast``
     - out
     - 1
     - Marks the last beat of a job.
   * - ``m_axis_enc_tvalid``, ``m_axis_enc_tready``
     - out, in
     - 1
     - Beat handshake.

AXI4-Lite slave
---------------

The slave takes the write address, the write data and the read address
into holding registers of one entry each, and writes and reads proceed
independently. ``s_axil_awready`` is high while the address holding register
is empty, ``s_axil_wready`` while the data holding register is empty, and
``s_axil_arready`` while the read address holding register is empty. No
ready depends on a valid or on the other channel, so address and data are
accepted separately and in either order.

A write is performed on its write cycle, the first cycle on which both of its
holding registers are full and no write response is waiting (``s_axil_bvalid``
is low). It takes effect at the end of that cycle, both holding registers are
empty from the next cycle, and ``s_axil_bvalid`` is high from the next cycle.
A read is performed on its read cycle, the first cycle after its address
handshake on which no read response is waiting (``s_axil_rvalid`` is low).
Read data is the register's value on the read cycle and is returned with
``s_axil_rvalid`` on the next cycle, when the holding register is empty again.
Reads have no side effects.

With ``s_axil_bready`` and ``s_axil_rready`` high, the write cycle is the
cycle after the later of the two write handshakes, and the read cycle is the
cycle after the read handshake. ``s_axil_bvalid`` is then high from the second
cycle after the later write handshake and ``s_axil_rvalid`` from the second
cycle after the read handshake, and each channel can take a new write or read
every second cycle.
Every rule of this specification that counts from a register write or read
counts from its write cycle or read cycle.

A write whose ``s_axil_wstrb`` is not 4'b1111, and any access to an offset
that the register map does not list, gets SLVERR. Such a write changes
nothing, and such a read returns zero. A write to a read-only register, and a
read of the write-only register, get OKAY and do nothing or return zero.

AXI4 master
-----------

Every transaction uses ID 0, INCR bursts of 16-byte beats and the fixed cache
and protection values in the port table, so the interconnect returns read data
and write responses in issue order. Data is little-endian: byte j of a block
is in beat j/16, bits [8(j mod 16)+7 : 8(j mod 16)]. Each transaction is
aligned to its own size and never crosses a 4 KB boundary.

.. list-table:: Transactions on ``m_axi``
   :header-rows: 1
   :widths: 25 12 20 43

   * - Transaction
     - Bytes (beats)
     - Address
     - Use
   * - Decode descriptor read
     - 64 (4)
     - ring base + 64 x slot
     - One descriptor of the decode submission ring.
   * - Encode descriptor read
     - 32 (2)
     - ring base + 64 x slot
     - Bytes 0x00 to 0x1F of one descriptor of the encode submission ring.
   * - Payload read
     - 32 (2)
     - descriptor ``PAYLOAD`` field, 32-byte aligned
     - Payload of an encode job.
   * - Record write
     - 64 (4)
     - completion base + 64 x slot
     - One record.

At most eight read bursts and four write bursts are outstanding.
``m_axi_rready`` and ``m_axi_bready`` are high on every cycle except the
cycles on which ``rst`` is high or the block is in reset (see Reset), so the
block never stalls read data or write responses. Read data
(``m_axi_rvalid``, ``m_axi_rdata`` and ``m_axi_rresp``) and write responses
(``m_axi_bvalid`` and ``m_axi_bresp``) pass through one register at the
block's edge, so the block acts on a read beat or a write response on the
cycle after its handshake. The rules of this specification name the
handshake cycle and count from it.

A read is issued into a read address buffer of two entries, whose first entry
is the address presented on ``m_axi_araddr`` with ``m_axi_arvalid`` high. A
read issued on cycle t is presented from cycle t + 1 when on cycle t no
address was presented or the presented address was accepted. Otherwise it
waits behind the presented address and is presented from the cycle after that
address's handshake. The buffer holds the reads issued and not yet accepted.
A payload read is issued only on a cycle that begins with fewer than two reads
in the buffer, so while ``m_axi_arready`` is high a read can be issued on every
cycle and each is presented on the cycle after its issue. A descriptor read is
issued only on a cycle that begins with the buffer empty, so it is presented
from the cycle after its issue, and only a payload read ever waits behind
another address. Descriptor reads are issued at most once every three cycles,
so their addresses are first presented at least three cycles apart. When a
payload read and a descriptor read are both ready on one cycle, the payload
read is issued first. Payload reads need no spacing. The order in which the
two submission rings get their descriptor reads is free.

Every read counts toward the eight outstanding reads of the block from the
cycle after its issue. A descriptor read counts through its retire cycle, the
second cycle after the handshake of its last beat, and a payload read through
the cycle after the handshake of its last beat. A read is issued only on a
cycle that begins with fewer than eight reads outstanding, which also keeps
eight or fewer outstanding at the port, and read data is never stalled.

A record write address is first presented at least three cycles after the
previous one. The W beats of a burst follow the order of the write addresses,
and ``m_axi_wvalid`` for a burst is first high no earlier than the cycle after
its address handshake. The four beats of a burst are presented on consecutive
cycles while ``m_axi_wready`` stays high.

LLR stream
----------

An occasion is the sequence of beats from the first beat after reset, or after
a beat with ``s_axis_llr_tlast`` high, up to and including the next beat with
``s_axis_llr_tlast`` high. Beat b carries LLRs 16b to 16b + 15 of the
occasion, so an occasion of B beats has 16B LLRs. An LLR is a 6-bit two's
complement value, and a positive value means that bit 0 is the more likely.
The sequence number on the first beat names the occasion in decode
descriptors. The rules for storing, dropping and releasing occasions are given
under Occasion buffers.

The block registers every accepted beat at its edge and takes it on the
cycle after its handshake. That later cycle is the beat's cycle in every rule
about occasions: the judgement of a first beat, the release of a buffer that
an occasion is still arriving into, the input status at load start, and the
registers ``OCC_STATUS``, ``OCC_SEQ``, ``OCC_DROPS`` and ``LLR_OVERFLOW``.
The state of the occasion buffers changes at the end of the beat's cycle.

``s_axis_llr_tready`` depends only on registers and ``rst``, never on the
stream's inputs in the same cycle. It is low on every cycle on which ``rst``
is high and on every cycle the block is in reset, cycles a to b + 1 when
``rst`` is high on cycles a to b, so no beat is accepted on those cycles. On
the first cycle after reset both buffers are free and it is high. Between
occasions it is high while an occasion buffer is free. Once the first beat of
an occasion has been accepted it stays high through the cycle on which that
occasion's last beat is accepted, whether the occasion is stored or discarded.
A first beat that is also the last beat of its occasion is judged on the cycle
after its handshake, while the stream is already between occasions, and may
take a buffer then. On that cycle ``s_axis_llr_tready`` is therefore high only
when both buffers are free.

Encoder stream
--------------

Each encode job that is not refused streams ceil(E/64) beats in encode-ring
order, with ``m_axis_enc_tlast`` on its last beat and the job's ``TAG`` on
``m_axis_enc_tuser``. Coded bit j is bit j of the rate-matched
output of 38.212 5.4.1 (after coded-bit interleaving for UCI). Bits of the last
beat beyond E are zero. Back-pressure on this stream stalls only the encoder.

The stream leaves the block through an output register slice of two beats, so
``m_axis_enc_tready`` reaches only the slice's registers and the stream runs
at one beat per cycle while it is high. The slice adds no cycle to an
unstalled stream. While the stream is stalled the encoder can place one more
beat in the slice. ``m_axis_enc_tvalid`` is low on every cycle on which
``rst`` is high and on every cycle the block is in reset, so no beat is
accepted on those cycles, and the beats held in the slice are discarded.


Register map
============

Registers are 32 bits wide at the byte offsets below. Bits not listed read as
zero and ignore writes. Access types are RW (read and write), RO (read only),
W1C (write one to clear) and WO (write only, reads return zero).

.. list-table:: Registers
   :header-rows: 1
   :widths: 10 18 8 16 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4653_0100
     - Identifier 0x4653 in [31:16], major version in [15:8], minor version
       in [7:0].
   * - 0x004
     - ``BUILD``
     - RO
     - UE 0x0008_0902, gNB 0x0108_0A01
     - Build parameters.
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - Ring enables.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - Ring and timer state.
   * - 0x010
     - ``ERROR``
     - W1C
     - 0
     - Sticky errors.
   * - 0x014
     - ``IRQ_STATUS``
     - RO
     - 0
     - Interrupt causes.
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt cause enables.
   * - 0x01C
     - ``IRQ_COUNT``
     - RW
     - 1
     - Coalescing count threshold in [15:0]. Zero disables the count
       condition.
   * - 0x020
     - ``IRQ_TIMEOUT``
     - RW
     - 0
     - Coalescing timeout in symbol strobes in [15:0]. Zero disables the
       timeout.
   * - 0x024
     - ``CREDITS``
     - RO
     - 0x1040_1040
     - Free queue entries and result credits.
   * - 0x028
     - ``CPL_FREE``
     - RO
     - 0
     - Completion slots that can still be reserved, in [15:0]. Zero while
       the completion ring is disabled. It is computed from the indices and
       reservations as they stand on the cycle before the read cycle, so a
       read shows a change of either made on cycle c from read cycle c + 2.
       It reads zero rather than wrapping when the size of an idle
       completion ring is lowered below the slots still reserved.
   * - 0x040
     - ``DEC_BASE_LO``
     - RW
     - 0
     - Decode ring base address [31:6]. Bits [5:0] read as zero.
   * - 0x044
     - ``DEC_BASE_HI``
     - RW
     - 0
     - Decode ring base address [63:32].
   * - 0x048
     - ``DEC_SIZE``
     - RW
     - 0
     - Decode ring size as log2 of its entries, in [3:0].
   * - 0x04C
     - ``DEC_PROD``
     - RW
     - 0
     - Decode ring producer index in [15:0]. A write is the doorbell.
   * - 0x050
     - ``DEC_CONS``
     - RW
     - 0
     - Decode ring consumer index in [15:0].
   * - 0x060 to 0x070
     - ``ENC_BASE_LO`` to ``ENC_CONS``
     - as above
     - 0
     - Encode ring, laid out as the decode ring.
   * - 0x080 to 0x090
     - ``CPL_BASE_LO`` to ``CPL_CONS``
     - as above
     - 0
     - Completion ring, laid out as the decode ring.
   * - 0x0A0
     - ``OCC_RELEASE``
     - WO
     - none
     - Writing q in [15:0] releases every occasion up to q.
   * - 0x0A4
     - ``OCC_WATERMARK``
     - RO
     - 0
     - Release watermark in [15:0], valid flag in [31].
   * - 0x0A8
     - ``OCC_DROPS``
     - RO
     - 0
     - Number of dropped occasions, modulo 2^32.
   * - 0x0AC
     - ``OCC_STATUS``
     - RO
     - 0
     - Occasion buffer states.
   * - 0x0B0
     - ``OCC_SEQ``
     - RO
     - 0
     - Sequence number held in buffer 0 in [15:0] and in buffer 1 in
       [31:16]. Each field keeps the last sequence number stored in its
       buffer and is not cleared on release.
   * - 0x0C0
     - ``SLOT_TIME``
     - RO
     - 0
     - ``slot_time`` of the latest strobe.
   * - 0x0C4
     - ``STROBE_CYCLE``
     - RO
     - 0
     - Counter value on the cycle of the latest strobe.
   * - 0x0C8
     - ``CYCLE``
     - RO
     - 0
     - Cycle counter on the read cycle.

.. list-table:: ``BUILD`` fields
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Value
   * - [7:0]
     - ``ENGINES``
     - ``ENGINES``
   * - [15:8]
     - ``N_LOG_MAX``
     - log2 of ``DEC_N_MAX``
   * - [23:16]
     - ``LIST_SIZE``
     - ``LIST_SIZE``
   * - [24]
     - ``UPLINK``
     - ``DEC_UPLINK``

.. list-table:: ``CTRL`` fields
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Description
   * - [0]
     - ``DEC_EN``
     - Decode ring enable.
   * - [1]
     - ``ENC_EN``
     - Encode ring enable.
   * - [2]
     - ``CPL_EN``
     - Completion ring enable.

.. list-table:: ``STATUS`` fields
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Description
   * - [0]
     - ``DEC_HALTED``
     - The decode ring halted on a descriptor read error. Set on the cycle
       on which the error takes effect (see Halt on a read error), and
       cleared on the write cycle of a ``CTRL`` write with ``DEC_EN`` = 0.
   * - [1]
     - ``ENC_HALTED``
     - As ``DEC_HALTED``, for the encode ring.
   * - [2]
     - ``DEC_BUSY``
     - A decode-ring descriptor read is outstanding, from the first cycle
       on which its address is presented through the second cycle after
       the handshake of its last beat.
   * - [3]
     - ``ENC_BUSY``
     - As ``DEC_BUSY``, for the encode ring.
   * - [4]
     - ``CPL_BUSY``
     - A completion slot is reserved, through the cycle after the handshake
       of the write response of its record (see Changing the completion
       ring).
   * - [5]
     - ``STROBE_SEEN``
     - A strobe has been taken since reset.

.. list-table:: ``ERROR`` fields (sticky, W1C)
   :header-rows: 1
   :widths: 15 22 63

   * - Bits
     - Field
     - Set when
   * - [0]
     - ``DEC_FETCH``
     - A decode-ring descriptor read returns a response other than OKAY on
       any beat. The decode ring halts. Set on the cycle on which the error
       takes effect (see Halt on a read error).
   * - [1]
     - ``ENC_FETCH``
     - As ``DEC_FETCH``, for the encode ring.
   * - [2]
     - ``RECORD_WRITE``
     - A record write gets a response other than OKAY. The bit is set at
       the end of the cycle after the response's handshake.
   * - [3]
     - ``DOORBELL``
     - A producer index write to an enabled submission ring, or a consumer
       index write to the enabled completion ring, falls outside the legal
       range. The write is ignored. Set on the write cycle.
   * - [4]
     - ``LLR_OVERFLOW``
     - A stored occasion is longer than an occasion buffer. Set on the
       second cycle after the handshake h of the beat that does not fit,
       which is the cycle after that beat's cycle (see LLR stream), so a
       read shows the bit from read cycle h + 3.
   * - [5]
     - ``TIMING``
     - An engine's completion misses its predicted cycle, as given under
       Latency.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE`` fields
   :header-rows: 1
   :widths: 15 22 63

   * - Bits
     - Field
     - Description
   * - [0]
     - ``CPL``
     - The coalescing condition holds.
   * - [1]
     - ``ERR``
     - ``ERROR`` is not zero.

.. list-table:: ``CREDITS`` fields
   :header-rows: 1
   :widths: 15 22 63

   * - Bits
     - Field
     - Description
   * - [7:0]
     - ``DEC_QUEUE``
     - Free entries of the decode job queue.
   * - [15:8]
     - ``ENC_QUEUE``
     - Free entries of the encode job queue.
   * - [23:16]
     - ``DEC_RESULT``
     - Free result credits of the decode ring.
   * - [31:24]
     - ``ENC_RESULT``
     - Free result credits of the encode ring.

.. list-table:: ``OCC_STATUS`` fields, buffer b at bits [4b+2:4b]
   :header-rows: 1
   :widths: 15 22 63

   * - Bits
     - Field
     - Description
   * - [4b]
     - ``HELD``
     - The buffer holds an occasion, complete or arriving.
   * - [4b+1]
     - ``COMPLETE``
     - Its last beat has been taken (see LLR stream).
   * - [4b+2]
     - ``BAD``
     - It overflowed.


Rings
=====

There are three rings in memory, each an array of 64-byte entries at a
64-byte-aligned base. The decode and encode submission rings carry
descriptors from firmware to the block, and the completion ring carries records
from the block to firmware. A ring of size field S has 2^S entries, and S may
be 0 to 15.

Indices are 16-bit counters that wrap at 2^16. Index i names slot
i mod 2^S. With producer index P and consumer index C, the ring holds
(P - C) mod 2^16 entries. It is empty when that count is zero and full when it
equals 2^S. Firmware owns the producer index of a submission ring and the
consumer index of the completion ring. The block owns the other two.

Normal operation
----------------

After reset every ring is disabled. Firmware programs each ring's base and
size, sets ``CPL_EN`` and then ``DEC_EN`` and ``ENC_EN``. To submit, it writes
descriptors into the slots from the producer index on and then writes the new
producer index (the doorbell). The block reads descriptors in ring order. It
advances the consumer index past a descriptor on the second cycle after the
handshake of the last beat of its read. A read of the consumer index shows the
advance from the next cycle, and firmware may then overwrite that slot.

Before each descriptor read the block reserves three things: an entry of that
ring's job queue, one of that ring's result credits, and one completion slot.
A descriptor read is issued only when all three are available, the ring is
enabled and not halted, fewer than eight reads are outstanding and the read
address buffer is empty (see AXI4 master). An entry
of the job queue is returned when the job leaves the queue. A result credit is
returned on the cycle after the handshake of the write response of the job's
record. A decode job refused ``LATE`` that reserved time (see Late jobs) also
keeps its credit through the end of its reservation's wait, cycle
max(load_start, d_k + D_ADM) of its reserved load start, and the credit is
returned on the later of that cycle and the cycle after the write response's
handshake. A completion slot is returned when firmware moves the completion
consumer index past it. The credits of a failed or discarded descriptor read
are returned as given under Halt on a read error.

.. list-table:: Queue and credit sizes
   :header-rows: 1
   :widths: 40 20 40

   * - Resource
     - Entries
     - Shared by
   * - Decode job queue
     - 64
     - decode ring
   * - Encode job queue
     - 16
     - encode ring
   * - Decode result credits
     - 64
     - decode ring
   * - Encode result credits
     - 16
     - encode ring
   * - Completion slots
     - 2^S of the completion ring
     - both rings

A completion ring of at least 128 entries lets both rings hold all their
credits at once, so that neither waits for completion slots.

Records are written into the completion ring in the order they are produced,
at consecutive slots from the completion producer index. The block advances
the completion producer index past a record on the cycle after the handshake
of its write response, whatever the response. A completion slot is assigned
when the record is produced, not at reservation, so the ring order is the
production order.

Doorbells and index writes
--------------------------

While a ring is enabled, a write of value D to the producer index of a
submission ring is legal when (P - C) mod 2^16 <= (D - C) mod 2^16 <= 2^S,
with P and C as they stand at the start of the write cycle. A write of D to
the completion consumer index is legal when
(D - C) mod 2^16 <= (P - C) mod 2^16. An illegal write is ignored and sets
``DOORBELL``. Writes to the index that the block owns are
ignored while the ring is enabled.

While a ring is disabled and its ``BUSY`` bit (``STATUS``) is clear, both of
its index registers and its base and size registers take any written value.
While it is disabled but busy, index writes are ignored. Base and size writes
are ignored while the ring is enabled or busy. Disabling and re-enabling a
ring keeps its indices. The bit is judged on the write cycle. A submission
ring's last outstanding read keeps it busy through the second cycle after the
handshake of its last beat, the cycle on which the read advances the consumer
index or returns its credits. An index write whose write cycle is that cycle
is ignored, and one whose write cycle is the next cycle takes its value.

Changing the completion ring
----------------------------

Firmware changes the completion ring's base and size only while the ring is
idle, that is with ``CPL_EN`` clear and ``CPL_BUSY`` clear. A base or size
write at any other time is ignored, as given above, and answered OKAY.

``CPL_BUSY`` is set while any completion slot is reserved. A slot counts from
the cycle after its reservation through the cycle after the handshake of the
write response of the record that uses it, or through the cycle on which a
failed or discarded descriptor read returns it. ``CPL_BUSY`` is therefore set
while a fetched job waits for its tick or runs, while its record passes
through the block to the writer, and while the record's write is outstanding.
A slot is reserved only while ``CPL_EN`` is set, so once ``CPL_EN`` is clear,
``CPL_BUSY`` can fall but not rise.

To move or resize the completion ring, firmware clears ``DEC_EN`` and
``ENC_EN``, polls ``STATUS`` until ``CPL_BUSY`` reads clear, consumes the
records in the ring, clears ``CPL_EN``, writes the new base and size, and sets
``CPL_EN`` and then the submission enables again. The indices are kept, so the
next record is written to slot P mod 2^S of the new ring. If ``CPL_EN`` is
cleared while ``CPL_BUSY`` is set, the records produced meanwhile are held in
the result queue until ``CPL_EN`` is set again, and ``CPL_BUSY`` stays set for
them. Free slots are counted from the indices and the current size, so a ring
left holding more records than its new size has no free slot until firmware
consumes enough of them.

Halt on a read error
--------------------

A descriptor read that returns an error on any beat halts its ring. The error
takes effect on the second cycle after the handshake of the read's last beat.
On that cycle the ring's ``*_FETCH`` bit of ``ERROR`` and ``*_HALTED`` bit of
``STATUS`` are set and the failed read's credits are returned. The ring issues
no read from that cycle on, and its consumer index stays at the failed
descriptor. Every later read of that ring that was issued before that cycle is
discarded on the second cycle after the handshake of its own last beat,
whatever its response, and its credits are returned on that cycle. Those
descriptors are read again on restart. Jobs fetched before the error run
normally.

``*_HALTED`` is cleared on the write cycle of a ``CTRL`` write whose enable
bit for that ring is 0, not by the enable being low. Firmware clears the
ring's enable, repairs the ring, and sets the enable again to resume at the
consumer index.

Clearing ``DEC_EN`` or ``ENC_EN`` stops new descriptor reads. Reads already
issued complete, and their jobs run. Clearing ``CPL_EN`` holds produced
records in the result queue until the ring is enabled again. Engines keep
running meanwhile, since their records have reserved space.


Decode descriptor
=================

A decode descriptor is 64 bytes, read as sixteen little-endian 32-bit words.
Bytes 0x2C to 0x3F are ignored by the block. Reserved bits are ignored and
should be written as zero.

.. list-table:: Decode descriptor fields
   :header-rows: 1
   :widths: 10 10 20 60

   * - Byte
     - Bits
     - Field
     - Description
   * - 0x00
     - [7:0]
     - ``OPCODE``
     - 0x01 for decode.
   * - 0x00
     - [9:8]
     - ``MODE``
     - 0 DCI, 1 BCH, 2 UCI. Value 3 is refused.
   * - 0x00
     - [10]
     - ``LAST_OF_OCCASION``
     - The job is the last one that reads its occasion.
   * - 0x00
     - [11]
     - ``DESCRAMBLE``
     - Descramble the job's LLRs with the sequence seeded by ``C_INIT``.
   * - 0x00
     - [12]
     - ``PDCCH``
     - The LLR range is a PDCCH candidate given by the fields at 0x18 and
       0x1C. When clear, it is ``E`` LLRs from ``LLR_OFFSET``.
   * - 0x00
     - [31:16]
     - ``TAG``
     - Copied into the record.
   * - 0x04
     - [7:0]
     - ``A``
     - Payload bits.
   * - 0x04
     - [21:8]
     - ``E``
     - Rate-matched length in bits.
   * - 0x08
     - [31:0]
     - ``START``
     - Start time, a ``slot_time`` value.
   * - 0x0C
     - [29:0]
     - ``BUDGET``
     - Deadline budget in cycles from the start tick.
   * - 0x10
     - [15:0]
     - ``OCCASION``
     - Sequence number of the occasion that holds the job's LLRs.
   * - 0x10
     - [18:16]
     - ``RNTI_COUNT``
     - Number of listed RNTIs, 1 to 4 (DCI only).
   * - 0x14
     - [13:0]
     - ``LLR_OFFSET``
     - First LLR of the job, or of the CORESET when ``PDCCH`` is set.
   * - 0x18
     - [7:0]
     - ``FIRST_CCE``
     - First CCE of the candidate.
   * - 0x18
     - [15:8]
     - ``CORESET_CCES``
     - CORESET size in CCEs.
   * - 0x18
     - [18:16]
     - ``AL_LOG2``
     - log2 of the aggregation level, 0 to 4.
   * - 0x18
     - [21:20]
     - ``DURATION``
     - CORESET duration in symbols, 1 to 3.
   * - 0x18
     - [22]
     - ``INTERLEAVED``
     - Interleaved CCE-to-REG mapping.
   * - 0x18
     - [25:24]
     - ``BUNDLE``
     - REG bundle size L: 0 for 2, 1 for 3, 2 for 6. Interleaved only.
   * - 0x18
     - [27:26]
     - ``IL_SIZE``
     - Interleaver size R: 0 for 2, 1 for 3, 2 for 6. Interleaved only.
   * - 0x1C
     - [8:0]
     - ``SHIFT``
     - Shift index n_shift, 0 to 274. Interleaved only.
   * - 0x20
     - [30:0]
     - ``C_INIT``
     - Descrambling seed c_init.
   * - 0x24
     - [15:0], [31:16]
     - ``RNTI0``, ``RNTI1``
     - Listed RNTIs 0 and 1.
   * - 0x28
     - [15:0], [31:16]
     - ``RNTI2``, ``RNTI3``
     - Listed RNTIs 2 and 3.

Code limits
-----------

The code of a job follows from its mode, ``A`` and ``E`` as in 38.212 5.3.1,
with the CRC of 38.212 5.1 and, for UCI, the parity-check bits of 38.212
5.3.1.2. K is A plus the CRC length.

.. list-table:: Legal codes
   :header-rows: 1
   :widths: 10 16 34 10 30

   * - Mode
     - A
     - CRC
     - n_max
     - Notes
   * - DCI
     - 12 to 140
     - 24 bits (CRC24C) with 24 leading ones, the last 16 masked by the RNTI
     - 9
     - Input interleaving, no coded-bit interleaving.
   * - BCH
     - 32
     - 24 bits (CRC24C)
     - 9
     - Input interleaving, no coded-bit interleaving.
   * - UCI
     - 12 to 19
     - 6 bits (CRC6) and 3 parity-check bits
     - 10
     - No input interleaving, coded-bit interleaving. E is at least K + 3.
   * - UCI
     - 20 to 189
     - 11 bits (CRC11)
     - 10
     - No input interleaving, coded-bit interleaving.

For every mode K is at most 200, E lies in [K, 8192], and the construction
must leave at least K plus the number of parity-check bits positions unfrozen
after rate-matching pre-freezing.

Checks
------

A decode descriptor is refused ``BAD_DESCRIPTOR`` when any of these holds:

* ``OPCODE`` is not 0x01, or ``MODE`` is 3.
* The code is not one of the legal codes above.
* The mode is DCI and ``RNTI_COUNT`` is 0 or above 4.
* ``PDCCH`` is clear and ``LLR_OFFSET`` + E exceeds the size of an occasion
  buffer.
* ``PDCCH`` is set and the mode is not DCI, ``AL_LOG2`` exceeds 4,
  ``DURATION`` is 0, ``CORESET_CCES`` is 0, ``FIRST_CCE`` plus the
  aggregation level exceeds ``CORESET_CCES``, E differs from 108 times the
  aggregation level, or ``LLR_OFFSET`` + 108 x ``CORESET_CCES`` exceeds the
  size of an occasion buffer.
* ``PDCCH`` and ``INTERLEAVED`` are set and ``BUNDLE`` or ``IL_SIZE`` is 3,
  L is not allowed for the duration (2 or 6 for one or two symbols, 3 or 6
  for three), 6 x ``CORESET_CCES`` is not a multiple of L x R, or ``SHIFT``
  exceeds 274.

A descriptor that passes is refused ``UNSUPPORTED`` when its mode is UCI and
``DEC_UPLINK`` is 0, or when its N exceeds ``DEC_N_MAX``.

LLR range
---------

When ``PDCCH`` is clear, LLR i of the job (i = 0 to E - 1) is LLR
``LLR_OFFSET`` + i of the occasion.

When ``PDCCH`` is set, the occasion holds the CORESET's soft bits from LLR
``LLR_OFFSET`` on, REG by REG in the CORESET's REG numbering of 38.211
7.3.2.2, which is time first. With D = ``DURATION``, REG n is symbol n mod D
of resource block n div D (both counted from 0 within the CORESET), and its 18
LLRs (9 data resource elements in increasing frequency, two LLRs each) are at
``LLR_OFFSET`` + 18n + m, m = 0 to 17. The demapper removes the DM-RS resource
elements. For the non-interleaved mapping each CCE is therefore 108
consecutive LLRs.

The candidate's REGs follow 38.211 7.3.2.2. With N_REG = 6 x
``CORESET_CCES``, bundle i is REGs iL to iL + L - 1, where L is 6 for the
non-interleaved mapping. CCE j is bundles f(6j/L + t) for t = 0 to 6/L - 1,
with f(x) = x for the non-interleaved mapping and, for the interleaved one,
f(x) = (r C + c + n_shift) mod (N_REG / L) where x = c R + r, 0 <= r < R and
C = N_REG / (L R). The candidate is CCEs ``FIRST_CCE`` to
``FIRST_CCE`` + 2^AL_LOG2 - 1.

Because L is a multiple of D, each bundle covers whole resource blocks in
every symbol, and the candidate covers one set of resource blocks in every
symbol. The job's E LLRs are that set's REGs read in the order of 38.211
7.3.2.5, frequency first and then symbol: for l = 0 to D - 1, for each of the
candidate's resource blocks b in increasing order, the 18 LLRs of REG
b D + l. For a one-symbol non-interleaved CORESET this is the contiguous range
from ``LLR_OFFSET`` + 108 x ``FIRST_CCE``.

Descrambling
------------

When ``DESCRAMBLE`` is set, LLR i of the job, counted in the order above, is
negated when c(i) = 1, where c is the Gold sequence of 38.211 5.2.1 seeded
with ``C_INIT``. Index 0 is the job's first LLR, so overlapping candidates are
each descrambled from their own start as in 38.211 7.3.2.3. The negation is
exact, so an input of -32 becomes +32. When ``DESCRAMBLE`` is clear, the LLRs
are used as they are.


Encode descriptor
=================

An encode descriptor is 64 bytes, of which bytes 0x00 to 0x1F are read. Bytes
0x1C to 0x3F are ignored.

.. list-table:: Encode descriptor fields
   :header-rows: 1
   :widths: 10 10 20 60

   * - Byte
     - Bits
     - Field
     - Description
   * - 0x00
     - [7:0]
     - ``OPCODE``
     - 0x02 for encode.
   * - 0x00
     - [9:8]
     - ``MODE``
     - 0 DCI, 1 BCH, 2 UCI. Value 3 is refused.
   * - 0x00
     - [31:16]
     - ``TAG``
     - Copied into the record and onto ``m_axis_enc_tuser``.
   * - 0x04
     - [7:0]
     - ``A``
     - Payload bits.
   * - 0x04
     - [21:8]
     - ``E``
     - Rate-matched length in bits.
   * - 0x08
     - [31:0]
     - ``START``
     - Start time, a ``slot_time`` value.
   * - 0x0C
     - [29:0]
     - ``LATEST_START``
     - Latest start in cycles from the start tick.
   * - 0x10
     - [31:0]
     - ``PAYLOAD_LO``
     - Payload address [31:0]. Bits [4:0] must be zero.
   * - 0x14
     - [31:0]
     - ``PAYLOAD_HI``
     - Payload address [63:32].
   * - 0x18
     - [15:0]
     - ``RNTI``
     - RNTI that masks the CRC (DCI only).

The payload is read as 32 bytes, and payload bit a_j is bit j mod 8 of byte
j/8. Bits beyond A are ignored. The limits are the legal codes of the decode
descriptor, with N up to 1024 in both builds. An encode descriptor is refused
``BAD_DESCRIPTOR`` when ``OPCODE`` is not 0x02, ``MODE`` is 3, the code is not
legal, or ``PAYLOAD_LO`` bits [4:0] are not zero.


Records
=======

A record is 64 bytes. Bytes that no field covers are written as zero.

.. list-table:: Record fields
   :header-rows: 1
   :widths: 10 10 20 60

   * - Byte
     - Bits
     - Field
     - Description
   * - 0x00
     - [3:0]
     - ``STATUS``
     - Status code.
   * - 0x00
     - [4]
     - ``KIND``
     - 0 for the decode ring, 1 for the encode ring.
   * - 0x00
     - [5]
     - ``CRC_OK``
     - The winning payload passed the CRC recheck.
   * - 0x00
     - [7:6]
     - ``RNTI_INDEX``
     - Index of the listed RNTI that matched.
   * - 0x00
     - [9:8]
     - ``ENGINE``
     - Engine index.
   * - 0x00
     - [31:16]
     - ``TAG``
     - Descriptor tag.
   * - 0x04
     - [11:0]
     - ``METRIC``
     - Winning path metric.
   * - 0x08
     - [31:0]
     - ``TICK_SLOT``
     - The descriptor's ``START``, the ``slot_time`` of the start tick.
   * - 0x0C
     - [31:0]
     - ``PREDICTED``
     - Predicted completion in cycles from the tick.
   * - 0x10
     - [31:0]
     - ``OBSERVED``
     - Observed completion in cycles from the tick.
   * - 0x14
     - [31:0]
     - ``DONE_SLOT``
     - ``slot_time`` of the latest strobe on the cycle the record is
       produced, counting a strobe on that cycle. For ``DONE`` the cycle
       is the one on which the last beat is accepted, the cycle before the
       record is produced. Zero when no strobe has been taken since reset.
   * - 0x18
     - [31:0]
     - ``START_OFFSET``
     - Encode only. Observed start in cycles from the tick.
   * - 0x20 to 0x37
     - 192 bits
     - ``PAYLOAD``
     - Payload bit a_j in bit j mod 8 of byte 0x20 + j/8. Zero beyond A.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 7 20 10 63

   * - Code
     - Name
     - Ring
     - Meaning
   * - 0
     - ``FOUND``
     - decode
     - A path passed the CRC and matched a listed RNTI (DCI).
   * - 1
     - ``NOT_FOUND``
     - decode
     - No path passed. The job still completed on its predicted cycle.
   * - 2
     - ``DEADLINE``
     - decode
     - Refused because its completion would pass its budget.
   * - 3
     - ``LATE``
     - both
     - Refused because it was not ready in time or its start time had
       passed (decode), or it could not start by its latest start (encode).
   * - 4
     - ``BAD_DESCRIPTOR``
     - both
     - Refused by the descriptor checks.
   * - 5
     - ``UNSUPPORTED``
     - decode
     - Refused because this build lacks the feature.
   * - 6
     - ``INPUT_MISSING``
     - decode
     - Cancelled at load start because its occasion was absent, released or
       incomplete.
   * - 7
     - ``INPUT_ERROR``
     - decode
     - Cancelled at load start because its occasion overflowed or is
       shorter than the LLRs the job reads.
   * - 8
     - ``DONE``
     - encode
     - All coded bits were streamed.
   * - 9
     - ``BUS_ERROR``
     - encode
     - The payload read returned an error. No bit was streamed.

.. list-table:: Field values by status
   :header-rows: 1
   :widths: 22 26 26 26

   * - Status
     - ``ENGINE``, ``PREDICTED``, ``OBSERVED``
     - ``METRIC``, ``RNTI_INDEX``, ``CRC_OK``, ``PAYLOAD``
     - Produced on the cycle
   * - ``FOUND``
     - engine, done - tick, observed - tick
     - winner's values, ``CRC_OK`` = 1
     - done
   * - ``NOT_FOUND``, ``INPUT_MISSING``, ``INPUT_ERROR``
     - engine, done - tick, observed - tick
     - 0
     - done
   * - ``DEADLINE``
     - chosen engine, its done - tick, 0
     - 0
     - d_k + D_ADM
   * - ``LATE``, ``BAD_DESCRIPTOR``, ``UNSUPPORTED`` (decode)
     - 0, 0, 0
     - 0
     - d_k + D_ADM
   * - ``DONE``
     - 0, 0, last beat - tick
     - 0
     - the cycle after the last beat is accepted
   * - ``BUS_ERROR``
     - 0, 0, 0
     - 0
     - the cycle after the handshake of the last beat of the failed
       payload read
   * - ``LATE``, ``BAD_DESCRIPTOR`` (encode)
     - 0, 0, 0
     - 0
     - see Encode timing

``START_OFFSET`` is the observed start minus the tick for ``DONE`` and
``BUS_ERROR``, and zero otherwise. ``TAG`` and ``TICK_SLOT`` copy the
descriptor in every record, even a refused one.

When records are produced on the same cycle, they enter the completion ring in
this order: the decode refusal, then engine results by engine index, then the
encoder's records (a refusal, a ``BUS_ERROR``, a ``DONE``). They are passed to
the record writer one per cycle, so a record can be written some cycles later
than one produced alone.
``DONE_SLOT`` is still taken on the cycle its field names. Per engine, results
leave in admission order, which is decode-ring order, and none is lost or
duplicated.

Encode records keep encode-ring order except where a job's record is known
before an earlier job's. For encode jobs j before k in ring order, the record
of j enters the completion ring before the record of k, with two exceptions.
A ``LATE`` or ``BAD_DESCRIPTOR`` record of k can come before the ``DONE`` or
``BUS_ERROR`` record of j, because a refusal is produced when k leaves the
head while j may still be reading its payload or streaming. A ``BUS_ERROR``
record of k can come before the ``DONE`` record of j, because it is produced
when k's payload read ends. ``DONE`` records are therefore in encode-ring
order, which is the encoder's issue order. Firmware matches encode records to
jobs by ``KIND`` and ``TAG``, so the ``TAG`` of an encode job must differ
from that of every other encode job that firmware has submitted and whose
record it has not yet read. The decode results of an engine keep issue order,
and the encoder's ``DONE`` records do too. A ``BUS_ERROR`` record is a result
of a started encode job that can pass an earlier job's ``DONE``.

CRC bits and the result
-----------------------

The decoder keeps a list of L = ``LIST_SIZE`` paths. A path that decides an
unmasked CRC bit against the CRC is marked failed and keeps its slot, its
metric and its place in every later selection. Its slot is never refilled
from a surviving path, and a failed path is never the result. Refilling
would make each checked CRC bit one more list decision, so the list would
keep only paths that agree with the CRC bits seen so far and the final check
would rarely reject a wrong path. Kept this way, every CRC bit still
protects against false alarms, and only the final choice among up to L
paths, log2 L bits, and for DCI the match against R listed RNTIs, log2 R
bits, are spent on it. The 16 RNTI-masked bits of a DCI CRC are checked only
at the end, against the listed RNTIs. Parity-check bits decide bits during
decoding and detect nothing.

``FOUND`` names the path of smallest metric, the lower slot on a tie, among
the paths that are not failed and, for DCI, whose masked bits match a listed
RNTI (the lowest matching index is reported). For pure noise at the input,
the probability of ``FOUND`` is about 2^-d, with d the CRC bits left for
detection.

.. list-table:: CRC bits left for detection, d, at L = 8
   :header-rows: 1
   :widths: 22 16 22 40

   * - Code
     - CRC bits
     - Checked during decoding
     - d
   * - DCI, R listed RNTIs
     - 24
     - 8
     - 24 - 3 - log2 R, so 21 for one RNTI and 19 for four
   * - BCH
     - 24
     - 24
     - 21
   * - UCI, A >= 20 (CRC11)
     - 11
     - 11
     - 8
   * - UCI, A <= 19 (CRC6 and 3 PC bits)
     - 6
     - 6
     - 3


Time and admission
==================

Cycle counter and strobes
-------------------------

The block keeps a free-running 32-bit cycle counter. It is zero on the first
cycle after reset and counts every cycle. All cycle values below are counter
values, taken modulo 2^32 and compared in serial order.

``symbol_strobe`` and ``slot_time`` pass through one register at the block's
edge, so the block takes a strobe on the cycle after the one on which
``symbol_strobe`` is high. That later cycle is the strobe's cycle everywhere
in this specification. It is the counter value held for the strobe, the tick
of a job whose ``START`` the strobe carries, and the cycle meant by every rule
that counts a strobe on its own cycle. A strobe is ignored when the block is
in reset on the strobe's cycle, that is when ``rst`` is high on the cycle of
``symbol_strobe``.

The block holds the cycle and ``slot_time`` of the latest strobe
(``STROBE_CYCLE``, ``SLOT_TIME``), with a flag that one has been taken since
reset (``STROBE_SEEN``). These change at the end of the strobe's cycle. A
read returns the latest strobe whose cycle is before its read cycle.

A job's start tick, tick_k for the k-th decode job, is the cycle of the
strobe whose ``slot_time`` equals the job's ``START``.
``slot_time`` and ``START`` values are compared in serial order modulo 2^32.
A ``slot_time`` s is at or past ``START`` when (s - START) mod 2^32 is at
most 2^31, and ``START`` is behind s when that difference is 1 to 2^31 - 1.
Because the latest strobe is held, a job that reaches the head of its queue
after its strobe still knows its tick. Jobs must be submitted in start-time
order within each ring, because a queue never lets a later job pass an
earlier one.

Decisions
---------

Decode jobs leave the decode job queue in ring order, one decision per pop,
whether the job is admitted or refused. Decisions are at least C_ADM cycles
apart. The outcome of job k, decided on its decision cycle d_k, applies from
cycle d_k + D_ADM, which is the job's earliest load start and the cycle on
which a refusal record is produced. The job leaves the queue, and its
``DEC_QUEUE`` entry is returned, on cycle d_k + 1.

.. list-table:: Admission constants
   :header-rows: 1
   :widths: 20 15 65

   * - Name
     - Value
     - Meaning
   * - C_ADM
     - 4
     - Minimum spacing of decisions in cycles.
   * - C_SCH
     - 32
     - Spacing of the scheduled decision cycles of successive jobs. It is
       larger than C_ADM so that a delay drains (see Late jobs). It is at
       most the shortest T_rr of a legal job, 45 cycles for a DCI job with
       A = 12 and E = 36 that is not a PDCCH candidate. A job that follows
       an admitted job on the schedule term is then decided at least D_ADM
       cycles before the rate-recovery unit is free, so in a run of admitted
       jobs every load start is the same as with scheduled cycles C_ADM
       apart.
   * - D_ADM
     - 4
     - Delay in cycles from a decision to the earliest load start, and to
       the production of a refusal record.
   * - N_STROBE
     - 4
     - Number of latest strobes kept for the reservation of a late job.

Every decode job has a scheduled decision cycle s_k that follows from the
strobes, the descriptors and the ring order alone. Let c_k be s_(k-1) + C_SCH,
or the first cycle after reset when there is no s_(k-1). If the latest strobe on
cycle c_k, counting a strobe on that cycle, has a ``slot_time`` at or past the
job's ``START``, a_k is the cycle of that strobe. Otherwise a_k is the first
cycle after c_k with a strobe whose ``slot_time`` is at or past ``START``.
Then

.. code-block:: text

   s_k = max(a_k, s_(k-1) + C_SCH)

over every job in ring order, whatever the outcome of job k - 1. For a job
that fails the descriptor checks the term a_k is absent, so it never waits
for a strobe. The term s_(k-1) + C_SCH is absent for the first job after
reset and when s_(k-1) is absent. A max with no terms is absent, which
happens only to a job that fails its checks when every job before it since
reset failed them too. After a job refused ``LATE`` whose strobes were no
longer kept (see Late jobs), d_(k-1) + C_SCH takes the place of
s_(k-1) + C_SCH, in c_k as well as in s_k. A term s_(k-1) + C_SCH that lies
more than 2^(CYCLE_W - 2) cycles before r_k counts as absent, and so does the
term left by a job refused ``LATE`` whose s_(k-1) lay more than
2^(CYCLE_W - 2) cycles before d_(k-1). For a job on schedule or one that
fails its checks this changes no decision, because such a term is before
r_k either way.

Let r_k be the first cycle on which job k is at the head of the queue with its
checks and latency figure done, and which is at least d_(k-1) + C_ADM. The
job is decided on d_k = max(r_k, s_k), or on r_k when s_k is absent. The job
is on schedule when r_k <= s_k and late when r_k > s_k. The outcome is given
by the first row that applies:

.. list-table:: Decision of job k
   :header-rows: 1
   :widths: 55 20 25

   * - Case
     - d_k
     - Outcome
   * - Checks failed
     - max(r_k, s_k)
     - ``BAD_DESCRIPTOR`` or ``UNSUPPORTED``
   * - r_k > s_k
     - r_k
     - ``LATE``
   * - On schedule, and the latest strobe on cycle s_k, counting a strobe on
       that cycle, carries a ``slot_time`` other than ``START``
     - s_k
     - ``LATE``
   * - Otherwise
     - s_k
     - admitted or ``DEADLINE``

In the last row the latest strobe on s_k carries ``START``, and its cycle is
the job's tick, tick_k = a_k. The third row covers a ``START`` that no strobe
carries, and a later strobe that comes after a_k and no later than s_k.
Cycles in this section are compared as true times, so a strobe or stamp from
before an idle gap of 2^31 cycles or more is earlier, never later. The
definition of a_k
follows the latest strobe only, so a ``slot_time`` that repeats or steps back
changes the outcome of the jobs that wait for it exactly as the latest strobe
register shows.

The decision cycle of every job is therefore fixed by the strobes, the
descriptors and the ring order, and memory timing can only turn an admission
or a ``DEADLINE`` refusal into a ``LATE`` refusal. A job refused ``LATE``
because it was late still reserves the engine and load time that it would
have had on s_k, and every other refusal reserves nothing, whether the job
was on schedule or not (see Latency and Late jobs). The load start, engine
and completion of a job that is on schedule are then fixed by the strobes,
the descriptors and the ring order alone, whatever happened to the jobs ahead
of it. Firmware that submits a job early enough for it to be on schedule, by
the doorbell-to-head times below, gets exactly the completion it computed
for that job, even when jobs ahead of it came late. The exceptions are
listed under Late jobs, and all of them need a job ahead that came after
N_STROBE - 1 further strobes or more than 2^(CYCLE_W - 2) cycles after its
tick.

The time from a doorbell to r_k depends on memory latency and on the
scheduler's construction cache, which keeps the figures of eight
configurations keyed by mode, A and E. A descriptor enters the decode job
queue on the third cycle after the handshake of the fourth beat of its read.
The scheduler then computes the figures of the queued jobs in order, in 4
cycles for a cache hit or a descriptor that fails a check other than the
legality of its code, in T_cons + 5 cycles for a miss, and in 14 cycles for a
miss whose code is illegal or whose N exceeds ``DEC_N_MAX``. An interleaved
PDCCH candidate of B = 6 x 2^AL_LOG2 / L bundles of L REGs that passes those
other checks takes 15 + B cycles in place of 4 or 14, and T_cons + 6 in place
of T_cons + 5, because its LLR extent depends on its highest bundle index.
The cache is empty after reset. Each miss takes the next of the eight slots in
round-robin order, also when the job is then refused ``BAD_DESCRIPTOR`` or
``UNSUPPORTED``, and a hit changes nothing. A job is at the head of the queue
with its figure 3 cycles after the later of its own figure and the previous
job's decision.

For example, let ``symbol_strobe`` be high on cycle 1000 with ``slot_time``
7, and let a decode job with ``START`` 7 pass its checks and have r_k and c_k
at or before 1001. The strobe's cycle is 1001, so a_k = s_k = d_k = 1001. The
job leaves the queue on 1002, its tick is 1001, its earliest load start is
1005, and its record counts ``PREDICTED`` and ``OBSERVED`` from 1001.
``STROBE_CYCLE`` reads 1001 and ``SLOT_TIME`` 7 for a read whose read cycle
is 1002. An encode job with ``START`` 7 that passes its checks and has a
``LATEST_START`` of 2 or more, waiting at the head with a free payload slot
and an empty read address buffer, issues its payload read on 1002 and starts
on 1003, with ``START_OFFSET`` 2. Its payload read address is presented from
1003.

Latency
-------

Each engine e has a shadow channel buffer, which is loaded while the engine
decodes the previous job, and one rate-recovery unit serves all engines. For
a job in the last row of the decision table the scheduler computes, for every
engine e:

.. code-block:: text

   load_start = max(d_k + D_ADM, rr_free, shadow_free[e])
   load_end   = load_start + T_load
   dec_start  = max(load_end, engine_free[e])
   done       = dec_start + T_core + T_out

It chooses the engine with the smallest done, the lower index on a tie. The
job is refused ``DEADLINE`` when done - tick_k exceeds ``BUDGET``. A done
exactly at the budget is admitted. On admission the scheduler sets
rr_free = load_start + T_rr, shadow_free[e] = dec_start and
engine_free[e] = done for the chosen engine. A job refused ``DEADLINE``, by
its checks or under the third row of the decision table changes none of
them. A late job can set them as described under Late jobs.

The formulas hold in true time. To keep them exact across idle gaps of any
length, every one of these free-times, the previous decision time
d_(k-1) + C_ADM and the schedule term s_(k-1) + C_SCH is held as a busy flag
and a stamp. The flag is set when a stamp is written that is later than the
cycle on which it is written, and cleared at the end of the cycle on which
the counter equals the stamp. A value whose flag
is clear is earlier than the current cycle and takes no part in a max, so an
old stamp never looks like a future time, even after a gap past 2^31 cycles.
All flags are clear after reset. The reservation of a late job is the one
computation that also uses values whose flag is clear (see Late jobs).

The engine hands the job's result to the result queue on cycle done, whatever
the data, including when every path fails its CRC. On every cycle x the
block checks each engine against one job, the oldest job of that engine whose
decode start cycle is before x and whose done has not come before x. A done of
the engine on cycle x is that job's done, and its record is produced on x. The
block sets ``TIMING`` on cycle x + 2, so that a read shows it from read cycle
x + 3, for every cycle x on which one of these holds for an engine:

* x is the predicted cycle of the job checked, and no done comes on x.
* A done comes on x, and x is not the predicted cycle of the job checked.
* A done comes on x while there is no job to check. It produces no record.

For a done that comes late, ``TIMING`` is therefore set for both its
predicted cycle and its own. For one that comes early it is set only for the
done's own cycle, because its job is no longer checked on its predicted cycle.

A job cancelled at load start keeps its committed times. Rate recovery does
not run for it, but its engine still loads and decodes whatever its shadow
channel buffer holds, and on cycle done the result is replaced by the
cancellation status. The record carries the engine, ``PREDICTED`` equal to
``OBSERVED``, and zero ``METRIC``, ``RNTI_INDEX``, ``CRC_OK`` and
``PAYLOAD``. Every later prediction therefore holds. A stalled record write
delays the record in memory but never the decode.

Late jobs
---------

The schedule advances by C_SCH for every job while decisions need only
C_ADM, so a delay drains. Let job k be decided x cycles after its s_k, and let
every job j behind it be at the head of the queue with its checks and latency
figure done by d_(j-1) + C_ADM, so that r_j = d_(j-1) + C_ADM. The figures
are computed in queue order (see Decisions), so this holds when each job
behind was queued in time and its figure was done by then. A job whose
figure takes more than 4 cycles (see Decisions) can get it after
d_(j-1) + C_ADM, and then the bound below does not apply to it. While the
jobs between are late, job k + i has
r_(k+i) = s_k + x + i C_ADM and s_(k+i) >= s_k + i C_SCH, so it is late only
when x > i (C_SCH - C_ADM). At most ceil(x / (C_SCH - C_ADM)) - 1 jobs behind
job k are therefore late, and the first of them that is on schedule is
decided on its own s_k again. With C_SCH - C_ADM = 28, a job that is 20 cycles
late makes no other job late, and a job that is 100 cycles late makes the
next three late by 72, 44 and 16 cycles. A strobe that moves some s_(k+i)
later only shortens the run.

A job that fails its checks has s_k = s_(k-1) + C_SCH, so it takes a place
in the schedule like any other job. It is decided on max(r_k, s_k), its
outcome is its check status and never ``LATE``, and it reserves nothing.
When its descriptor comes late, so that r_k > s_k, it passes the delay on to
the jobs behind it exactly as a late decode does, and the bound above counts
it as job k or as one of the jobs behind job k.

A job refused ``LATE`` under the row r_k > s_k reserves the load,
shadow-buffer and engine time that it would have reserved had it been ready
on s_k. The scheduler applies the last two rows of the decision table on s_k.
When the latest strobe on s_k, counting a strobe on that cycle, carries
``START``, its cycle is the job's tick, and the formulas of Latency are
evaluated with d_k = s_k, that tick and the free-times left by the jobs
ahead. When done - tick_k is within ``BUDGET``, rr_free, shadow_free[e] and
engine_free[e] of the chosen engine are set as for an admission. Nothing is
reserved when the latest strobe on s_k carries another ``slot_time`` or when
done - tick_k exceeds ``BUDGET``. The outcome is ``LATE`` in every case, so
a job that is late and would have been refused ``DEADLINE`` on s_k is
refused ``LATE`` and reserves nothing. The record is that of any ``LATE``
refusal, produced on d_k + D_ADM, and does not show whether time was
reserved. A job that reserved time keeps its decode result credit at least
through its reserved load start (see Rings, Normal operation), so at most 64
decode jobs are admitted or hold reservations at once.

The reservation starts nothing. Rate recovery does not run for the job, no
engine loads or decodes it, and the reserved time idles, so no result, done or
``TIMING`` error comes from it. The job still holds its occasion as if it had
loaded in its reserved time (see Release), so the input status of a later job
does not depend on when the job was decided. Its load start can fall before
d_k + D_ADM, the cycle on which its refusal record is produced, and some of
the reserved free-times can then be over already. A reserved free-time earlier
than d_k + D_ADM sets no busy flag. It takes no part in the decisions of the
jobs on schedule behind it, which all come later, but it does take part in the
reservation of a later late job whose s_k lies before it. A reservation
therefore compares every free-time with s_k + D_ADM and with the others as a
true time, whether its flag is set or not.

The scheduler keeps the N_STROBE latest strobes, and cannot find the s_k and
the tick of a job that comes too long after them. No time is reserved when
N_STROBE - 1 or more strobes fall on cycles after s_k and before r_k. A
strobe on cycle r_k itself is not counted, and neither is a strobe on s_k.
The scheduler then does not know s_k either, and the next job's schedule
term is d_k + C_SCH in place of s_k + C_SCH, so the jobs behind it can have
other outcomes and completions than if the job had been on schedule. This is
the first exception to the independence of the jobs on schedule. With one
strobe per OFDM symbol, this needs r_k - s_k of more than two symbol periods.
A symbol period is 34,250 to 34,500 cycles at 15 kHz subcarrier spacing and
480 MHz, the longest of any numerology, so the case needs at least 68,500
cycles there, and about 4,300 cycles at 240 kHz.

No time is reserved either when r_k - tick_k exceeds 2^(CYCLE_W - 2) cycles,
so a tick on cycle r_k - 2^(CYCLE_W - 2) still allows a reservation.
``BUDGET`` is below that, so every time that the job would have reserved has
ended before r_k. That time can still lie after the s_k of a later late job,
whose reservation then starts earlier than it would behind the reservation
that was not made, and a job on schedule behind both can complete earlier
than the strobes, descriptors and ring order alone give. This is the second
exception. It needs a job decided more than 2^(CYCLE_W - 2) cycles after its
tick (2^30 cycles in the shipped block) with fewer than N_STROBE - 1 strobes
in between. The absent schedule terms of Decisions are the third exception.
A late job whose s_k is more than 2^(CYCLE_W - 2) cycles before r_k leaves no
term, and one whose term had counted as absent takes the first strobe since
reset at or past its ``START`` as a_k, so it finds its strobes no longer kept
more often than in true time. Both need the same gap.

Finding s_k after the fact relies on strobes carrying increasing
``slot_time`` values, as the port requires. Where they do not, the outcome
of a late job, the time it reserves and the schedule term it leaves to the
next job are not specified.

Durations
---------

.. list-table:: Durations of a decode job
   :header-rows: 1
   :widths: 15 85

   * - Term
     - Definition
   * - T_load
     - max(T_rr, T_cons, T_crc).
   * - T_rr
     - Rate recovery, S + R + max(32, N/16) + 10. R is 12 times the
       aggregation level for a PDCCH candidate whose ``DURATION`` is 2 or 3
       or whose ``INTERLEAVED`` is set, 2W + 5 for a UCI job, and
       ceil(E/16) otherwise. S is 64 for a PDCCH candidate with
       ``INTERLEAVED`` set, and 0 otherwise. For a UCI job, T is the
       smallest integer with T(T + 1)/2 >= E, and W is the sum over
       r = 0 to T - 1 of ceil((T - r)/16), which is 576 at E = 8,192. The
       last channel LLRs are written on cycle load_start + T_rr - 1.
   * - T_cons
     - Construction of the node schedule and leaf map,
       151 + N/8 + L_sch, where L_sch is the length of the job's node
       schedule in words, END included.
   * - T_crc
     - CRC table build, A + 26.
   * - T_core
     - 1 + the sum of the costs below over the job's node schedule (see
       Node schedule below).
   * - T_out
     - 6 + ceil(K / 8). Winner read-out, payload extraction and CRC
       recheck.

.. list-table:: Instruction costs in cycles, n = log2 N
   :header-rows: 1
   :widths: 40 60

   * - Instruction
     - Cost
   * - F(s), G(s) with s = n
     - 2 + beats(s)
   * - F(s), G(s) with 7 <= s < n
     - 2 + 3 beats(s)
   * - F(s), G(s) with s <= 6 and s < n
     - 2
   * - C(s)
     - 1
   * - R0(s)
     - 3
   * - PC
     - 3
   * - LEAF
     - 5
   * - REP(s)
     - 6 + fold(s)
   * - R1(s)
     - 1 + 4 x 2^s + fold(s)
   * - SPC(s)
     - 3 + 4 x (2^s - 1) + fold(s)
   * - END
     - 0

Here beats(s) = max(1, 2^(s-1) / 64) and fold(s) = 1 + ceil(2^s / 8).

Node schedule
-------------

The node schedule is a list of instructions given by one recursive
decomposition of the code tree. Each u index of the job's code (0 to N - 1)
is a leaf of one type. It is PAYLOAD when it carries a payload bit, CRC when
it carries a CRC parity bit that is not masked by the RNTI, CRC_MASKED when
it carries one of the 16 RNTI-masked parity bits of a DCI job, PC when it
carries a parity-check bit, and FROZEN otherwise. A node at stage s covers
leaves [b, b + 2^s). The root is stage n at b = 0, and the list ends with
END. The rules are checked in this order:

#. When s <= 6 and every leaf is FROZEN, the node is R0(s).
#. When s = 0, a PAYLOAD, CRC or CRC_MASKED leaf is LEAF, and a PC leaf is PC.
#. When s <= 6 and the node holds no CRC, CRC_MASKED or PC leaf, the node is
   R1(s) when every leaf is PAYLOAD, REP(s) when only the last leaf is
   PAYLOAD and the rest are FROZEN, and SPC(s) when s >= 2, only the first
   leaf is FROZEN and the rest are PAYLOAD.
#. Otherwise the node emits F(s), the left child's decomposition at b, G(s),
   the right child's decomposition at b + 2^(s-1), and C(s).

Under this order a two-leaf node of FROZEN then PAYLOAD is REP(1), and a
single frozen leaf is R0(0). Every legal code has CRC leaves, so its root is
split and its schedule starts with F(n).

Encode timing
-------------

Encode jobs are taken in encode-ring order, each after the one ahead of it. A
descriptor enters the encode job queue on the third cycle after the handshake
of the second beat of its read. Let h_k be the first cycle on which job k is
at the head of the queue. That is the cycle after the job ahead of it left the
head, or the second cycle after job k entered an empty queue. Job k leaves the
queue, and its ``ENC_QUEUE`` entry is returned, on cycle h_k - 1. It leaves
the head on the cycle of its refusal or of its payload read issue, one cycle
before its start.

The tick of the job is seen on the first cycle c at or after h_k on which the
latest strobe, counting a strobe on that cycle, carries ``START``. An encode
job starts on the first cycle at or after its tick on which the encoder can
take it. It issues its payload read (see AXI4 master) on the cycle before its
start, which is the cycle on which it leaves the head. The earliest start is
c + 2, and a later one follows when on the cycle before it all four payload
slots of the encoder are taken, eight reads are outstanding, or the read
address buffer holds two reads. A job that waits at the head for its tick,
with a free slot, fewer than eight reads outstanding and fewer than two reads
in the read address buffer, therefore starts on tick + 2, and its ``START_OFFSET`` is 2. ``START_OFFSET`` counts
from the tick to the start.
An encode job counts toward the encoder's limit from its start through the
cycle on which its ``DONE`` or ``BUS_ERROR`` record is produced, so a job
whose record is produced on cycle x no longer counts from x + 1. On the
cycle a job starts at most eleven other jobs count, which makes twelve with
it: four in the payload slots and eight between the encoder's front end and
their ``DONE`` record. A start can also wait while fewer jobs count, as
given below for the payload slots.

A payload slot is taken from the start. Let h be the handshake cycle of the
second beat of the job's payload read. The job leaves its slot on the cycle on
which the encoder's front end takes it, which is h + 2 at the earliest and
later than the cycle on which the job ahead of it left its own slot. A job
whose payload read returned an error does not enter the front end. It leaves
its slot on the first cycle from h + 2 on that is later than the cycle on
which the job ahead left. The slot is free from the cycle after the job
leaves it, so from h + 3 at the earliest.

The start s is the first cycle from c + 2 on such that, on cycle s - 1, a
payload slot is free, fewer than eight reads are outstanding (see AXI4 master)
and the read address buffer holds fewer than two reads. The buffer's reads at the start of cycle s - 1 are
those issued before s - 1 and not accepted before s - 1. A descriptor read is
issued on the cycle before its address is first presented, and a payload read
on the cycle before the start of its job, so the issue cycles of earlier jobs'
payload reads come from their own starts. The payload read's address is
presented from s when no address was presented on s - 1 or the one presented
was accepted on s - 1, and otherwise from the cycle after the handshake of
that address, with no other address between them. While ``m_axi_arready`` is
high the start is the first cycle on which the payload read's address is
presented.

Slots are freed in start order. A job that waits at the head while all four
slots are taken therefore waits for the slot of the oldest job in them. With
h taken from that job, the waiting job issues its payload read on h + 3 at
the earliest, and its start and the first cycle on which its address is
presented on ``m_axi_araddr`` are h + 4 at the earliest. Only these earliest
cycles are specified, because the cycle on which the front end takes a job is
not seen at the ports.

.. list-table:: Refusals of an encode job
   :header-rows: 1
   :widths: 50 20 30

   * - Case
     - Status
     - Record produced on
   * - The descriptor fails its checks.
     - ``BAD_DESCRIPTOR``
     - h_k
   * - ``START`` is behind the ``slot_time`` of the latest strobe on a cycle
       from h_k on, counting a strobe on that cycle, before the tick is
       seen.
     - ``LATE``
     - that cycle
   * - The job cannot start by tick + ``LATEST_START``.
     - ``LATE``
     - max(tick + ``LATEST_START`` + 1, h_k + 1)

A job that can start on cycle tick + ``LATEST_START`` still starts. A job
refused ``LATE`` has no payload read and no beat, and ``LATEST_START`` below 2
always refuses it. The ``DONE`` record is produced on the cycle after the
last beat is accepted, and its ``OBSERVED`` counts from the tick to the
cycle on which the last beat is accepted. The encoder has no latency
commitment beyond these rules.

Jobs of one configuration submitted back to back stream at an interval with a
closed form.
With W = ceil(N/64) and B = ceil(E/64) for DCI and BCH, the first beats of jobs
k and k + 2 are at most 2I cycles apart, where

.. code-block:: text

   2I = max(2W, W + 5, 2B, 2R)

For UCI, B is replaced by the coded-bit interleaver's cost T + S + 2. T is the
side of its triangle, the smallest T with T(T + 1)/2 >= E, and
S is the sum over its columns c = 0 to T - 1 of ceil(L_c / 16), where L_c is
the number of coded bits in column c. R = 4 is the number of read data beats
of one job on ``m_axi``, two for its descriptor and two for its payload, so
the term 2R is the read data channel's limit in a run whose descriptors are
read while it streams. The term W + 5 applies to codewords of up to four
words, which the encoder's front end takes at turns of W and 5 cycles. When
the read data channel carries only the payloads of a run, because its
descriptors were read before its tick, the first beats follow at the
encoder's own pace, exactly max(2W, W + 5, 2B) cycles for jobs k and k + 2.

The interval holds when the jobs' ticks have passed, ``m_axis_enc`` is not
stalled, no decode descriptor is read during the run, and each read returns
its first beat two cycles after its address. It also depends on how soon
memory answers record writes. With at most four writes outstanding, the
record writer keeps up with one record every I cycles only while each write
is answered within 4I - 1 cycles of its address handshake, because the block
takes each response on the cycle after its handshake. Each job also holds
one of the 16 encode result credits from the issue of its descriptor read
until the credit is returned on the cycle after the handshake of its record's
write response, and that span must be at most 16I cycles. The first job of
a run of a new configuration also waits for the construction of its code in
the front end, whose time the architecture document gives.


Occasion buffers
================

The block has two occasion buffers of 16,384 LLRs each. Sequence numbers are
16 bits and compared in serial order. Occasion q is at or below w when
(w - q) mod 2^16 < 2^15. At a distance of exactly 2^15 neither is at or below
the other.

Storing
-------

The first beat of an occasion is accepted only when a buffer is free, as
given under LLR stream, and is judged on its beat's cycle. On that cycle the
occasion q is dropped when a buffer already holds q, or when q is
at or below the release watermark and no job still has to load from
q. A dropped occasion's beats are accepted and discarded through its last
beat, ``OCC_DROPS`` counts it, and no buffer is used. Otherwise it is stored
in buffer 0 when both buffers are free, and in the free one otherwise.

A stored occasion overflows on its first beat that does not fit in its buffer.
It is marked bad on that beat's cycle and sets ``LLR_OVERFLOW`` on the next
cycle. Its remaining beats are accepted and discarded, and it keeps its buffer
until released. A dropped occasion, or one released while it arrives, is
discarded without setting ``LLR_OVERFLOW``, however long it is.

Release
-------

The release watermark has no value after reset, and no occasion is at or
below it. It moves to q, or stays where it is if it is already at or past q,
on two events. The first is the decision of a decode job whose
``LAST_OF_OCCASION`` is set and whose ``OCCASION`` is q, whatever the outcome
except ``BAD_DESCRIPTOR``, on cycle d_k + D_ADM. The second is a firmware
write of q to ``OCC_RELEASE``, on its write cycle. The watermark takes its
new value at the end of the event's cycle, and the release rule and the
judgement of a first beat use the new value from the next cycle.

An admitted job has to load from its occasion from cycle d_k + D_ADM through
cycle load_start + T_rr, or through its load-start cycle if it is cancelled
there. A job refused ``LATE`` that reserved time (see Late jobs) has to load
from its occasion from cycle d_k + D_ADM through its reserved
load_start + T_rr, or through d_k + D_ADM when that is later. A held occasion
at or below the watermark is released on the first cycle on which no job
still has to load from it, and its buffer is free from the next cycle. If the
occasion is still arriving, because the cycle of its last beat comes after
the release, its remaining beats are accepted and discarded, its ``HELD``,
``COMPLETE`` and ``BAD`` bits read 0 from the cycle after the release, and the
buffer is free from the cycle after its last beat's cycle. A released occasion
is not counted as a drop.

These rules keep an occasion that jobs still need even when it
arrives after the watermark has passed it. This happens when it was held back
behind two full buffers while its last job was decided.

Input status at load start
--------------------------

At load_start the job's occasion is checked. The job is cancelled
``INPUT_MISSING`` when no buffer holds its occasion, or the cycle of the
occasion's last beat is not before the load_start cycle, that is when the
last beat's handshake is later than load_start - 2. Otherwise it is cancelled
``INPUT_ERROR`` when the occasion is bad or the job's extent exceeds the
occasion's length. The extent is one past the highest LLR the job reads. It is
``LLR_OFFSET`` + E when ``PDCCH`` is clear, and
``LLR_OFFSET`` + 18 L (b_max + 1) for a PDCCH candidate, where b_max is the
highest bundle index among its REGs and L is 6 for the non-interleaved
mapping.


Interrupts
==========

Outside the cycles given under Reset, ``irq`` is high on the cycle after each
cycle on which some bit reads one in both ``IRQ_STATUS`` and ``IRQ_ENABLE``,
and low on the cycle after every other cycle. ``ERR`` follows the ``ERROR``
register, so errors are never coalesced.

``CPL`` is coalesced. Let pending be (``CPL_PROD`` - ``CPL_CONS``) mod 2^16.
A timer counts strobes while pending is not zero. It is cleared when pending
is zero and on the write cycle of every write to ``CPL_CONS`` with all four
write strobes, including an illegal one that is ignored and sets
``DOORBELL``. It stops at 2^16 - 1.
``CPL`` is set while ``IRQ_COUNT`` is not zero and pending is at least
``IRQ_COUNT``, or while ``IRQ_TIMEOUT`` is not zero and the timer is at least
``IRQ_TIMEOUT``. Firmware clears it by consuming records.


Reset
=====

The block has one clock domain and one reset, and the reset applies to the
whole block. ``rst`` passes through one register at the block's edge, so the
block is in reset on every cycle that follows a cycle on which ``rst`` is
high. When ``rst`` is high on cycles a to b, the block is in reset on
cycles a + 1 to b + 1, and the first cycle after reset is b + 2. Every rule of this
specification that names reset, a cycle in reset or the first cycle after
reset counts these cycles of the block, not the cycles of the port.

Reset clears every job, queue, credit, ring index, base and size, the register
slave's holding registers and responses, the occasion buffers and watermark,
the drop counter, the registered strobe, the held strobe, the kept strobes,
the cycle counter, all free-times, the schedule term and their busy and held
flags, the coalescing timer, ``ERROR``, and the interrupt registers to the
reset values of the register map. Every job in flight, decode or encode, is
abandoned without a record. After reset every ring is disabled until firmware
programs and enables it.

No port transfers anything from the first cycle on which ``rst`` is high
through the last cycle in reset, cycles a to b + 1. ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``s_axis_llr_tready``,
``m_axi_rready`` and ``m_axi_bready`` are low, and every valid output is low,
on each of these cycles. On cycle a they are held low by ``rst`` itself, which
is the only path from an input port to an output port, through one gate. The
block's logic sees ``rst`` only from cycle a + 1 and runs on cycle a, so it
can act on a transfer on cycle a that the masked port does not show. The
reset at the end of cycle a + 1 clears whatever such a transfer changed at the
end of cycle a, so no later transfer or register read shows it.

``irq`` is not masked by ``rst``. On cycles a and a + 1 it follows the rule of
Interrupts, from the state on cycles a - 1 and a, and it is low on cycles
a + 2 to b + 2, each of which follows a cycle in reset. A transfer on cycle a
that the masked ports do not show therefore never reaches ``irq``. From cycle
b + 3 on, ``irq`` follows the rule of Interrupts again. ``IRQ_ENABLE`` reads
zero until the end of the write cycle w of the first write after reset that
sets one of its bits, so ``irq`` stays low through cycle w + 1. The earliest
write cycle after reset is b + 3, so ``irq`` is low at least through cycle
b + 4. After power-up, ``irq`` is known from cycle a + 2 of the first reset.

A reset in mid-operation abandons outstanding AXI transactions, a partly
received occasion and a partly streamed encode job. The AXI peers (the
interconnect and memory on ``m_axi``, the register master, the demapper and the
modulator) must be reset with the block. Read data and write responses that
arrive while no transaction is outstanding are accepted and ignored.

A transfer presented on cycle b + 1, while the block is still in reset,
waits. A transfer presented then or on the first cycle after reset is
accepted, on the first cycle after reset or a later one, and sees
the reset state. A register read returns the reset value (or, for ``CYCLE``,
the counter on its read cycle). An LLR beat is the first beat of a new
occasion.


Concurrent requests
===================

Where two requests meet on one register, index or resource in the same cycle,
the outcome is as follows. A register write is on its write cycle and a
register read on its read cycle.

.. list-table:: Outcomes of concurrent requests
   :header-rows: 1
   :widths: 40 60

   * - Requests on one cycle
     - Outcome
   * - Register read and register write to the same offset
     - The read returns the value before the write.
   * - ``ERROR`` W1C write and a new error of the same bit
     - The bit stays set. The error wins.
   * - Doorbell write and an internal consumer index advance
     - The doorbell is checked against the consumer index at the start of
       the cycle, and both updates take effect.
   * - Completion consumer write and a completion producer advance
     - The write is checked against the producer index at the start of the
       cycle, and both take effect.
   * - Completion consumer write on a strobe's cycle
     - The coalescing timer is cleared, and the strobe is not counted.
   * - Records from several sources
     - Decode refusal, then engines by index, then the encoder's refusal,
       ``BUS_ERROR`` and ``DONE``.
   * - ``OCC_RELEASE`` write and a decision that moves the watermark
     - The watermark moves to the later of the two values.
   * - Watermark update and the cycle of the first beat of a new occasion
     - The occasion is judged against the watermark at the start of its
       beat's cycle, so an update on the beat's handshake cycle counts and
       one on the beat's cycle does not. If it is stored and the new
       watermark covers it, the release rule then applies to it.
   * - Admission of a job naming q, or a reservation by a late job naming
       q, and the release of q
     - The job counts, and q is kept.
   * - Load start of a job and the cycle of the last beat of its occasion
       (the cycle after the beat's handshake)
     - The occasion is incomplete, and the job ends ``INPUT_MISSING``.
   * - Payload read and descriptor read ready together
     - The payload read is issued first.
   * - Descriptor reads of both submission rings ready together
     - The order is free.
   * - Both submission rings reserving the last completion slot
     - The order is free. One of them waits.
   * - Ring enable cleared while its reads are outstanding
     - The reads complete and their jobs run.
   * - Reset and outstanding AXI transactions
     - The transactions are abandoned, and the peers are reset with the
       block.
   * - Two engines giving the same done
     - The lower engine index is chosen.
   * - A strobe's cycle and a job reaching the head of its queue
     - The strobe counts from its own cycle, so a job whose ``START`` equals
       its ``slot_time`` has that cycle as its tick.
   * - A strobe's cycle and a read of ``SLOT_TIME``, ``STROBE_CYCLE`` or
       ``STATUS``
     - The read does not see that strobe. It returns the latest strobe
       whose cycle is before its read cycle, and
       ``STROBE_SEEN`` as it was before that strobe.
   * - Doorbell write and a descriptor read error of the same ring
     - Both take effect. The ring halts with the new producer index.
   * - ``CTRL`` write clearing a ring's enable and a descriptor read error
       of that ring
     - The ring is disabled and ``*_HALTED`` is set. The error wins, and
       firmware clears the enable once more before it re-enables.
