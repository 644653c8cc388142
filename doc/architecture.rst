========================
Felsite-SCL architecture
========================

Felsite-SCL is built around successive-cancellation list decoder engines that
run a node schedule in lockstep for all paths of the list. A scheduler places
every decode on an engine at admission and fixes its load, decode start and
completion cycles from closed-form durations, so the engine always finishes
on the committed cycle. A shared job path fetches descriptors, holds the
demapper's soft bits per monitoring occasion, recovers the mother-code LLRs
and writes results. A polar encoder with rate matching shares the rings and
the memory port.

What is seen at the ports and registers, including the admission arithmetic
and the instruction costs, is specified in the Felsite-SCL interface
specification. This document describes how the block is built and gives the
decoding arithmetic that fixes payload, status and metric bit for bit.



Builds
======

One RTL serves both builds, selected by the top-level parameters of the
interface specification. There is one clock and one synchronous reset. Every
decoder unit is parameterized down to N = 32, and the engine alone down to
N = 8 for directed tests. ``LIST_SIZE`` can be 2, 4 or 8, and the formal
proofs run at 2 and 4. Downlink polar codes never exceed n = 9, so the UE
build's engines stop at N = 512.


Dataflow
========

.. code-block:: text

    s_axil --> fsl_regs --------------------------------------------> irq
                 | ring indices, credits
    m_axi <--> fsl_dma --> descriptors --> fsl_sched (job queue, fsl_construct)
                 ^  ^                          | load and decode start pulses
                 |  +-- payload -- fsl_enc --> m_axis_enc
                 |                 (own fsl_construct)
                 +-- result queue <-- fsl_dec x ENGINES <-- fsl_ratercv
                                      (fsl_construct, fsl_pe,       ^
                                       fsl_psum, fsl_path,          |
                                       fsl_crc, sequencer)     fsl_llr_buf
                                                                    ^
    slot_time, symbol_strobe --> timer registers               s_axis_llr
                                   --> fsl_sched, fsl_enc, fsl_regs

Firmware writes descriptors into a submission ring and writes its doorbell in
fsl_regs. fsl_dma fetches descriptors in ring order with several reads
outstanding. It reserves the job-queue entry, the result credit and the
completion slot before it issues each read, so read data is always accepted
at once and a job never waits for result space. Each ring has its own queue
and credits, so neither ring can block the other. A result credit comes back
with the write response of the job's record, except that a decode job refused
``LATE`` that reserved time keeps it until its reservation has also left the
scheduler's load-start list (see Late reservation).

fsl_sched checks each decode descriptor and obtains T_cons, T_core and T_out
from its own fsl_construct instance, behind an eight-entry cache keyed by
mode, A and E, so that the candidates of a blind search, which share their
configuration, cost one construction. T_rr and T_crc are closed forms that
the scheduler evaluates itself. At the job's decision cycle the
scheduler admits or refuses it, picks the engine and fixes the load start,
decode start and completion cycles.

At load start fsl_ratercv reads the job's LLRs from fsl_llr_buf, descrambles
them, recovers the N channel LLRs and writes them into the engine's shadow
channel buffer. At the same time the engine's fsl_construct writes the node
schedule and leaf map into the shadow schedule store, and fsl_crc builds the
job's CRC table. At decode start the engine swaps shadow and active stores and
runs the schedule. On the completion cycle it hands status, payload and metric
to fsl_sched, which merges the records of one cycle in the specified order,
the encoder's three record sources last, and passes them to the result queue
one per cycle through a sixteen-entry buffer. fsl_dma writes each record and
keeps two in its write path, one waiting for or past its address handshake
while the one before it passes its beats to the write data buffer.

The buffer has no back-pressure, so its depth (parameter ``DEPTH`` of
fsl_sched_record, 16 in both builds) is a bound that the scheduler relies on:
sixteen entries hold the encoder's records of jobs already past its queue head
finishing together with a run of refusals. ``DEPTH`` can be any power of two
from the bank count (four banks up to four sources, eight up to eight) upwards.
A smaller depth is legal only where the sources never leave more than
``DEPTH`` records waiting, which the scheduler does not guarantee, so it serves
only the record merge's reduced layout run and no build.

Encode jobs queue in fsl_enc, start at their tick, fetch their payload through
fsl_dma and stream coded bits on ``m_axis_enc``.


Units
=====

.. list-table:: Units
   :header-rows: 1
   :widths: 16 64 20

   * - Unit
     - Function
     - Instances
   * - fsl_regs
     - AXI4-Lite slave, registers, ring bases, sizes and indices, doorbell
       checks, credits, interrupt coalescing, sticky errors.
     - 1
   * - fsl_dma
     - AXI4 master, descriptor fetch, encoder payload fetch, result queue and
       record writes.
     - 1
   * - fsl_llr_buf
     - LLR stream slave, two occasion buffers, sequence numbers, release
       watermark and drops, one read port of 16 LLRs.
     - 1
   * - fsl_sched
     - Decode job queue, start-tick gating, decision cadence, latency and
       engine choice, deadline refusal, load and decode start pulses,
       timestamps, completion check.
     - 1
   * - fsl_construct
     - N, frozen set from the 1,024-entry reliability ROM, rate-matching
       pre-freezing, PC and CRC leaf positions, input interleaver, node
       schedule, latency figure.
     - 1 + ``ENGINES``, and one in fsl_enc
   * - fsl_ratercv
     - Descrambling, coded-bit deinterleaving (uplink), bit de-selection with
       repetition combining, puncturing and shortening, sub-block
       deinterleaving, 16 LLRs per cycle.
     - 1, shared
   * - fsl_dec
     - Engine: sequencer, channel and schedule stores, and the four units
       below.
     - ``ENGINES``
   * - fsl_pe
     - Wiring only. One fsl_pe_cross (stage pointer rows, bank selects,
       lazy-copy read crossbar, node pointers and lane mask, split penalties,
       metric deltas, split and update output registers), and per path one
       fsl_pe_path (64 min-sum processing elements, operand and stage
       registers, stage bank) and one fsl_pe_node (node registers, node
       reductions).
     - per engine
   * - fsl_psum
     - Left and right partial sums per path, the pointer table of the left
       partial sums, combine, node codewords.
     - per engine
   * - fsl_path
     - Path metrics, candidates, two-stage 2L-to-L selection, slot
       assignment (each slot's parent and branch), normalization. It holds
       no pointer table. fsl_pe, fsl_psum and fsl_crc copy their own pointer
       rows from the parents that it gives.
     - per engine
   * - fsl_crc
     - Per-path CRC and PC state, failed flags, decision store and its word
       pointers, CRC table and its row ROM, inverse table, RNTI match, winner
       choice, payload and CRC recheck.
     - per engine
   * - fsl_enc
     - Encode job queue, CRC with RNTI mask, input interleaver, PC bits,
       polar transform at 64 bits per cycle, rate matching, coded-bit
       interleaving, stream out.
     - 1

Shared pieces are the include file of definitions (``rtl/fsl_defs.vh``), the
RAM wrappers ``fsl_ram_sp``, ``fsl_ram_1r1w`` and ``fsl_ram_sp_packed``, which
map arrays over 4,096 bits to macros and keep smaller ones in flops, a FIFO,
and one bound SystemVerilog checker per unit. ``fsl_ram_sp_packed`` is a
single-port RAM of narrow words that places several words in each word of a
``fakeregfile_128x64``, for stores whose narrow single-port macros the power
grid would not reach (see the layout section of the results manual).


Reset and register slave
========================

Reset
-----

fsl_top registers ``rst`` in one flop per unit instance: fsl_regs, fsl_dma,
fsl_llr_buf, fsl_enc, fsl_sched, fsl_ratercv, and one for each decoder
engine, shared by its fsl_dec and fsl_construct. Every copy loads the port
on every cycle, so the copies carry the same value, and each unit takes its
copy as its ``rst``. The port drives only these flops and the clear of the
timer input registers, and each unit's reset tree starts from a flop with a
whole cycle to spread.

Each unit resets synchronously and forces its readies and valid outputs low
from its own ``rst``, which is the registered copy, so the block is in reset
one cycle after the port. On the first cycle of ``rst`` the units still run,
so fsl_top masks each valid and ready port with the port's ``rst``, one gate
deep. A handshake that a unit sees on that cycle but the port does not
changes the unit's state at the end of the cycle, and the unit's reset clears
that change at the end of the next cycle.

``irq`` is neither a valid nor a ready, so fsl_top does not mask it. It is the
output of a register in fsl_regs that the unit's reset clears. On the first
cycle of ``rst`` and on the next it therefore still follows its causes a cycle
late, and it is low from the cycle after the unit's first cycle in reset.

The timer input registers of fsl_top are cleared by the port itself. A
strobe on the port is loaded into them at the end of its cycle, and the units
see it on the next cycle, the strobe's cycle. That cycle is in reset exactly
when ``rst`` was high with the strobe, and then the port's clear drops it.
Cleared by a registered copy, they would instead drop a strobe that arrives
on the first cycle with ``rst`` low after a reset, whose strobe's cycle is
the first cycle after reset.

Register slave
--------------

fsl_regs takes each AXI4-Lite request channel into a holding register of one
entry. The write address register keeps the word address, the write data
register keeps the data and one flag that all four strobes were set, and the
read address register keeps the word address. Each has a full flag, cleared
in reset, and each ready is the inverse of its full flag, gated by reset.
So ``s_axil_awvalid``, ``s_axil_wvalid`` and ``s_axil_arvalid`` drive only
their full flags, and the address, data and strobe ports drive only the
holding registers.

.. list-table:: Register slave cycles
   :header-rows: 1
   :widths: 25 75

   * - Cycle
     - Condition and action
   * - Write cycle
     - Both write holding registers are full, no write response is waiting
       and the unit is not in reset. The decode, the doorbell and index
       checks, the register and ring updates, ``OCC_RELEASE`` and the
       timer clear of a ``CPL_CONS`` write all act from the holding
       registers, the response register loads, and both holding registers
       empty.
   * - Read cycle
     - The read address register is full, no read response is waiting and
       the unit is not in reset. The read multiplexer selects from the held address into the read
       data register, and the holding register empties.

``s_axil_bready`` and ``s_axil_rready`` only clear their response
registers, and a write or read cycle waits for a cycle on which the response
register is already empty, so neither ready reaches the register map. A
write and its response take two cycles, and so does a read, so with the
response readies high each channel takes a new request every second cycle.


Memories
========

.. list-table:: Memories
   :header-rows: 1
   :widths: 24 14 30 32

   * - Store
     - Unit
     - Size
     - Access
   * - Occasion buffers
     - fsl_llr_buf
     - 2 x 16,384 x 6 bits
     - The stream writes one while fsl_ratercv reads the other.
   * - Decode job queue
     - fsl_sched
     - 64 parsed jobs
     - FIFO.
   * - Result queue
     - fsl_dma
     - 128 records (80 can be occupied, one per result credit)
     - FIFO, payload inline. Record bytes 0x1C to 0x1F and 0x38 to 0x3F,
       which are always zero, are not stored.
   * - Channel LLRs
     - fsl_dec
     - 2 x N x 8 bits per engine
     - The shadow half is written by fsl_ratercv, the active half read by
       fsl_pe.
   * - Stage LLRs of 128 or more
     - fsl_pe_path
     - One ``fsl_ram_sp`` per path of N/64 - 2 words of 512 bits for
       ``DEC_N_MAX`` = N >= 256, none below
     - Single port. At N = 1,024 a path's 7,168 bits map to twelve 32 x 46
       macros. At N = 512 (3,072 bits) and N = 256 (1,024 bits) they are
       below the wrapper's threshold and are kept in flops.
   * - Stage LLRs of 64 or fewer
     - fsl_pe_path
     - 127 x 8 bits per path
     - Registers.
   * - Left partial sums
     - fsl_psum
     - N - 1 bits per path, one register of 2^s bits for each stage s < n
     - Registers, read through the pointer table of fsl_psum.
   * - Right partial sums
     - fsl_psum
     - N/2 bits per path
     - Registers. Written by a right child's last instruction and read by
       the C that follows it.
   * - Schedule
     - fsl_dec
     - 2 x 384 x 32 bits (``SCH_DEPTH``)
     - Written at load, read during the decode. Words 0 and 1 are also kept
       in registers, which serve the reads of decode start.
   * - Leaf map
     - fsl_dec
     - 2 x N/8 words of eight 11-bit entries
     - Written at load, read during the decode.
   * - CRC table
     - fsl_crc
     - 2 x 32 words of eight 24-bit rows, one 1R1W RAM
     - Built at load a word at a time into the shadow side, read by the
       ordinal counter one word ahead during the decode.
   * - Inverse table
     - fsl_crc
     - 2 x 164 x 8 bits in eight banks
     - Registers. Built at load (DCI and BCH), read at read-out.
   * - Decision store
     - fsl_crc
     - L rows of 200 bits in 12 words of 16 and one of 8, and 13 word
       pointers of 3 bits per slot
     - Registers.
   * - CRC row ROM
     - fsl_crc
     - 164 x 24 bits, eight rows a word
     - Constant, read by the table build.
   * - Combining store
     - fsl_ratercv
     - N x 8 bits
     - 16 LLRs per cycle.
   * - Leaf-map cache
     - fsl_enc_front
     - 8 slots x 16 rows x 576 bits, nine 128 x 64 register files
     - One row written per eight construction words, one row read per cycle.
   * - Transform buffers
     - fsl_enc_front
     - 2 x 16 x 64 bits
     - Registers, every word of a buffer updated in one cycle.
   * - Coded-bit deinterleaving store
     - fsl_ratercv
     - 16 banks x 1,024 x 7 bits (gNB only), one 128 x 64 register file
       a bank
     - Single port, one beat of up to 16 cells per cycle.

The schedule and leaf-map writes pass through a register before the stores,
so that no engine input drives a macro pin. Each write lands one cycle late
in the shadow bank of its own cycle. The last write may come on the cycle
before decode start and land on it, so the sequencer's read of word 1 at
decode start is served from the register copy instead of the RAM.

``SCH_DEPTH`` is 384 because the longest schedule of any legal configuration,
found by a sweep of the model over every mode, A and E, is 370 words with END
(DCI at N = 512, A = 135 and 140, E = 353). The inverse table and the
decision store of fsl_crc are registers with their own bank logic, so neither
is inferred as a memory. A scan beat writes up to eight inverse entries at
scattered addresses, and selection reads and writes the current word of all
eight decision rows in one cycle, which one RAM port cannot serve.


Scheduler and timing
====================

The admission arithmetic of the interface specification is a chain of
wrap-safe maxima, adds, a compare and an engine choice through the free-time
registers. It takes about 5.9 ns, so it cannot close in one 2.083 ns cycle.
The scheduler therefore takes at most one decision per C_ADM cycles and
pipelines each decision over the D_ADM cycles between the decision cycle and
the earliest load start. T_load, T_core + T_out and the sum of all three are
computed when the job enters the queue, so the decision itself only adds and
compares.

Each free-time, the previous decision time and the schedule term is a busy
flag and a 32-bit stamp. The busy flag is cleared by an equality compare with
the cycle counter at the end of the cycle on which they are equal. Every
admitted completion lies within its budget of its tick, so a stamp whose flag
is set is less than 2^30 cycles ahead of the counter and wrap-safe compares
on it are exact. A stamp whose busy flag is clear is never compared in a
decision on schedule.

A job at the head is decided on the first cycle on which the previous
decision stamp is clear or equal to the counter, the schedule term
c = s_(k-1) + C_SCH is clear or equal to the counter, and, unless the job
failed its checks, the latest strobe counting one on that cycle is at or past
its ``START``. That cycle is max(r_k, s_k), because from c on the latest
strobe reaches ``START`` exactly from a_k. The term needs a stamp of its own,
because a late job leaves a term up to C_SCH - 1 cycles past its decision.
The job is on schedule when c is busy on its decision cycle, or when it
passed its checks and the strobe held before that cycle had not reached its
``START``.

A decision on schedule writes c = d_k + C_SCH on d_k. A job that failed its
checks writes c + C_SCH on d_k when c is held (see Late reservation) and
leaves c as it is when c is not held, so that a term absent since reset
stays absent. A late job writes s_k + C_SCH on d_k + 1, or d_k + C_SCH when
its strobes were no longer kept. Every write sets the busy flag only when the
value is later than the cycle of the write.

Load start and decode start are pulses that the scheduler raises when the
counter equals the committed stamps. The engine asserts its done on exactly
T_core + T_out cycles after decode start, because every instruction has a
fixed cost and the read-out has a fixed length. The scheduler compares the
engine's done with the committed completion and flags ``TIMING`` on a
mismatch. Each engine's tracker in fsl_sched keeps its jobs from load start
to done and compares the done, or its absence, with the oldest job that has
started decoding. The tracker registers the mismatch, and fsl_sched registers
the OR over the engines before fsl_regs sets the bit.

For a job cancelled at load start the scheduler does not start fsl_ratercv,
because the job's occasion may already be released and refilled. The engine's
load start, decode start and done still come, and the engine
decodes whatever its shadow channel buffer holds, so later commitments hold.
Its result is replaced by the cancellation status. A buffer that no load has
written since power-up can hold -128, which a load never writes, so the
channel buffer clamps its read data to -127 to +127 and every LLR of the
engine stays in the range of a load.

The decode start cycle D is an initialization cycle, at whose end the stores
swap. Instruction 0 starts on D + 1, each instruction takes exactly its cost,
read-out starts on D + T_core and done is on D + T_core + T_out. Read-out
samples the live and failed flags and the CRC states on its first cycle, the
metrics on the second, and the winner's decision row on the third. The root of
every legal code is split, so its schedule ends with C(n), which updates no
metric, and the metrics are already final on the first cycle.

fsl_ratercv and the engine's fsl_construct write only the shadow side of the
channel, schedule and leaf-map stores, and every write of a load falls before
its decode start. No store write may fall on a decode start cycle. The stores
are not read on D, because words 0 and 1 of the schedule come from register
copies. A schedule or leaf-map write made on D, however, is registered with
the side of its own cycle, which becomes active at the end of D, and lands on
D + 1, when the sequencer reads that side and the write would take the port.
The channel store is written without a register and is not read on D, so it
does not need the rule, although the engine's checker asserts it for all
three stores (``a_no_write_on_start``). The CRC table keeps the rule because
its RAM is read on D (see Decoding by ordinal). A load start may fall on the
decode start cycle, since the new shadow side is the old active one and its
writes begin a cycle later. fsl_construct takes a new start on its own done
cycle, so one load can follow another after exactly T_cons cycles.

Timer inputs
------------

fsl_top registers ``symbol_strobe`` and ``slot_time`` before any unit sees
them, with one copy of the strobe and the slot for fsl_sched, one for fsl_enc
and one copy of the strobe for the coalescing timer in fsl_regs. The strobe
registers are cleared in reset, and the slot registers load on every cycle.
Each unit takes the registered pair as its timer input, so the strobe's cycle
of the interface specification is the cycle on which a unit sees it, and no
unit logic changes with the register.

The held strobe is kept in fsl_sched_timer, inside fsl_sched, from fsl_sched's
registered strobe and slot. It holds the cycle and ``slot_time`` of the latest
strobe and the flag that one has been taken, which fsl_regs returns as
``STROBE_CYCLE``, ``SLOT_TIME`` and ``STROBE_SEEN``, and the N_STROBE kept
strobes. The entering strobe that fsl_sched_late compares comes from the same
pair. fsl_enc combines the held strobe with its own registered copy, which
carries the same values, so no unit sees the ``slot_time`` port beside a
registered strobe. The start test, the ``LATE`` row of the decision table, the
tick of a decision, the compare bits of fsl_sched_late, the held strobe, its
registers and the strobe history, the encoder's tick and ``LATE`` tests,
``DONE_SLOT`` and the coalescing timer all start from these flops.

The register keeps the logic behind both ports to one flop. Taken straight
from the ports, the strobe and ``slot_time`` would pass a 32-bit serial
compare and a decision before reaching the job queue's pop and, through the
encoder's ``LATE`` test and refusal record, the record merge of fsl_sched.
Keeping the port cycle as the strobe's cycle instead would need every
decision that counts the strobe to be taken speculatively and confirmed a
cycle later, with its pop, schedule term and refusal record put back on the
cycles that the specification gives them.

Memory port registers
---------------------

Every input of ``m_axi`` drives flops of fsl_dma only. The block never stalls
read data or write responses, so the R and B channels take a plain register
stage: ``m_axi_rvalid`` and ``m_axi_bvalid`` into valid flops cleared in
reset, ``m_axi_rresp`` and ``m_axi_bresp`` into error flops, and
``m_axi_rdata`` into a data register loaded on every cycle, so that the valid
port has no load beyond its own flop. ``m_axi_rid``, ``m_axi_rlast`` and
``m_axi_bid`` have no load. The fetch logic, fsl_enc's payload slots, the
record writer's response count and, through it, the credits and the
completion producer index of fsl_regs take each beat and response from these
registers, on the cycle after its handshake. No unit logic behind them
changes, so every cycle that the interface specification counts from a read
beat or a write response is one cycle later than before the register. The
fetch logic counts a descriptor read among the eight outstanding until it
retires and a payload read until its last beat leaves the read data register,
so the two kinds free their place on the second and on the first cycle after
the handshake of the last beat.

The edge registers and both buffers clear on the unit's reset, which is
``rst`` registered once in fsl_top, and the valid outputs of fsl_dma are low
while that reset is high. fsl_top forces every valid and ready port low while
``rst`` is high as well, so no beat or response is accepted on a cycle on
which either reset is high, and a beat accepted before reset only reaches
state that the reset clears.

The AR and W channels each have a two-entry output buffer (fsl_dma_slice),
written on the push side and read at its head, which drives the channel. Its
ready to the logic behind it is decoded from the two entry flags alone (the
buffer begins the cycle with fewer than two entries), so ``m_axi_arready`` and
``m_axi_wready`` load only the buffer's read pointer and entry flags. An
entry pushed on cycle t is presented from t + 1 when the buffer was empty or
its head was accepted on t, which is the cycle on which a single address
register would present it, so while the ready stays high the ports show the
cycles of an unbuffered channel. When
the ready is low the buffer takes one more entry behind its head, which keeps
the full rate: payload reads issued on consecutive cycles, and the four beats
of a record, go out on consecutive cycles while the ready is high.

A read enters the AR buffer on its issue cycle, with the reservation of its
queue entry, credit and completion slot and, for a payload read, the encode
job's leaving the head. The encode start stays the cycle after the issue, so
that ``LATEST_START`` and ``START_OFFSET`` are decided when the job leaves the
head. A descriptor read is issued only into an empty buffer, so it is
presented on the cycle after its issue and never takes the second entry. Only
a payload read can then wait behind an address that has not been accepted,
and the buffer's contents, and with them every payload issue, follow from the
address handshakes and from issue cycles that the ports show.

The record writer pushes the first beat of a record into the W buffer on its
hand-over cycle, from the address-stage record, and the three others on the
next cycles from the data-stage record, each while the buffer has room. It
hands over the next record once the last beat of the previous one has been
pushed, not accepted, and the next record's address handshake is done, so its
first beat is presented no earlier than the cycle after that handshake. The
AW channel keeps its single address register, because ``m_axi_awready``
already loads only its valid and handshake flops, and record addresses start
at most once every three cycles.

Late reservation
----------------

A late job is decided on r_k, after its s_k, so the scheduler finds s_k and
the tick among the strobes it has kept, and evaluates the admission pipeline
with s_k + D_ADM in place of d_k + D_ADM. The timer keeps the strobes, and
fsl_sched_late keeps the compare bits and the schedule term and picks the
deciding strobe. The state below serves only this.

.. list-table:: Scheduler state for late jobs
   :header-rows: 1
   :widths: 25 75

   * - State
     - Use
   * - Strobe history
     - The N_STROBE = 4 latest strobes, newest first, each with its cycle,
       its cycle + D_ADM, its ``slot_time``, a valid bit and a held bit. A
       strobe enters at the end of its own cycle and shifts the others down,
       so the history seen by a decision on cycle t holds the strobes before
       t and never one on t.
   * - Reach and exact bits
     - Per entry, ``slot_time`` at or past the head job's ``START``, and
       ``slot_time`` equal to it. All entries are compared on the cycle the
       head job's fields arrive from the queue, and a strobe that enters
       later is compared as it enters.
   * - After bits
     - Per entry, cycle later than c. They are compared again on every
       cycle from the registered entries and c, and the bit of a strobe that
       enters is the inverse of c's busy flag. The bits are read with c's
       held flag: a c that is not held counts as absent, so every entry is
       after it.
   * - Held flags
     - Every free-time stamp, c and every history entry has a second flag,
       cleared at the end of the cycle on which the counter equals the
       value + 2^(CYCLE_W - 2), a two-bit add on the top bits.

A held value lies less than 2^(CYCLE_W - 2) cycles behind the counter, or
ahead of it, so two held values are compared exactly as true times. A value
whose held flag is clear is earlier than every held value. The compare of an
entry with c therefore gives after = 1 when c is not held, after = 0 when
the entry is not held and c is, and the wrap-safe compare of the two values
otherwise. c is written at least three cycles before the next decision, so
the after bits are settled when it reads them.

Because ``slot_time`` increases from strobe to strobe, reach and after are
each set on a run of the newest entries. With m the number of entries after
c and j + 1 the number that reach ``START``, the entry that decides is
i = min(m, j). A late job always has reach set on entry 0, because its held
strobe reached ``START`` before r_k. The deciding entry is the latest strobe
on c when i = m, and then s_k = c. Otherwise it is the first strobe after c
at or past ``START``, and s_k is its cycle. In both cases i is the number of
strobes after s_k and before r_k. Its cycle is the tick when its
``slot_time`` equals ``START``. The job's strobes are no longer kept when
i >= N_STROBE - 1, and its tick is too old when the deciding entry is not
held. Per entry, the select is reach and, when the entry is after c, the
next entry's reach clear, or when it is not, the previous entry after c. The
select and the mux of c + D_ADM or the entry's cycle + D_ADM fit in the
decision cycle ahead of the existing stage 0 adds. No cycle is added to the
decision or to D_ADM.

In stage 0 a late job takes that base, uses the held flags where a job on
schedule uses the busy flags, and takes the deciding entry as its tick. The
three later stages are shared. In stage 3 a late job within budget writes
the free-time stamps of its engine as an admission does and sets their held
flags, but sets a busy flag only on a stamp later than the commit cycle
d_k + 3. Every reserved value is at least s_k + D_ADM, and s_k is held on
d_k, so the value is still held at the commit. The commit stays at the end
of d_k + 3, so the next decision, at d_k + C_ADM or later, sees it.

The written c is held when the late job's s_k is held on d_k, or when its
strobes were no longer kept. Its busy flag is set only when it is held and
later than d_k + 1.

The reservation also enters the load-start list, in load-start order with
the admitted jobs, marked as a reservation. Its entry leaves the list on its
load start, or on the cycle it reaches the head when that load start has
passed, and starts neither rate recovery, an engine nor a tracker. It only
keeps its occasion counted as needed through its reserved load_start + T_rr,
as an admitted job's load does, so the release of the occasion does not
depend on when the job was decided. A reservation's load start is at least
the rate-recovery free-time that every entry ahead of it set, so the list
stays in load-start order.

The list has 64 entries and its push takes no ready. It cannot overflow,
because every entry holds one of the 64 decode result credits. An admitted
job's record is answered after its load start, and a reservation keeps its
job's credit until it leaves. Decisions are at least C_ADM cycles apart, so a
reservation whose load start has passed is at the head on d_k + D_ADM and
leaves on that cycle. A reservation therefore leaves on
max(load_start, d_k + D_ADM), the cycle that the interface specification
gives for the credit.

The scheduler marks the ``LATE`` record of a job that reserved time. The mark
is kept in the record's merge buffer entry and leaves with the record as a
side signal, so the record image does not show it. The scheduler also gives
fsl_regs a pulse when a reservation leaves the list. The reservations leave
in decision order, and their records are produced, written and answered in
the same order, so the k-th answered marked record and the k-th leave are one
job's. fsl_regs keeps the mark of every decode record between the scheduler
and its write response in a 64 x 1 FIFO (the credits bound these records to
64). A response whose record is not marked returns its credit at once. A
marked response adds one to a count of answered reservations, a leave adds
one to a count of leaves, and a credit is returned on every cycle on which
both counts, each with the event of that cycle added, are non-zero. The
credit therefore comes back on the cycle of the later event, and at most one
such credit is returned per cycle.
An ordinary response, a held credit and a discarded read can return decode
credits on one cycle, and the count takes all three. As for every return,
``CREDITS`` shows the credit from the next cycle.

Load durations
--------------

The three load durations run in parallel in different units, and T_load is
the largest of them. Their closed forms are given in the interface
specification, Durations. The table shows where the cycles go, counting the
load start as cycle 0.

.. list-table:: Load durations
   :header-rows: 1
   :widths: 12 18 70

   * - Term
     - Unit
     - Cycles
   * - T_rr
     - fsl_ratercv
     - An interleaved candidate first spends S = 64 cycles ordering its REG
       bundles, and the rest is counted after them. LLR reads run on cycles
       2 to R + 1, the combining-store writes end by cycle R + 7, and the
       sub-block deinterleaving walk reads the combining store on cycles
       R + 8 to R + 7 + max(32, N/16). The last channel buffer write is on
       cycle T_rr - 1, and the unit takes the next job on cycle T_rr. None of
       this depends on the data, K or descrambling. A UCI job spends R =
       2W + 5 cycles in the coded-bit deinterleaver, as given under Rate
       recovery, and its de-selection then ends as for any other job.
   * - T_cons
     - fsl_construct
     - Leaf-map words are written on cycles 148 to 147 + N/8, one a cycle,
       and schedule words on cycles 151 + N/8 to 150 + N/8 + L_sch, with END
       last. Done follows the END write, and the unit reports T_cons on its
       ``t_cons`` output. A configuration that is not legal is done after 9
       cycles with nothing written.
   * - T_crc
     - fsl_crc
     - The row LFSR steps on cycles 1 to A + 24 and the ROM scan of DCI and
       BCH on cycles 1 to 21, as given under CRC, parity check and failed
       flags. The table is complete, and ``crc_ready`` high, from cycle
       A + 26 in every mode, RAW included. It stays high until the next load
       start.


Fixed-point arithmetic
======================

Channel LLRs arrive in the 6-bit format of the interface specification. Rate
recovery turns them into 8-bit channel LLRs, and every LLR inside the engine is
8-bit two's complement saturated symmetrically to [-127, +127].

.. list-table:: Arithmetic
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - Definition
   * - f(a, b)
     - sign(a) sign(b) min(\|a\|, \|b\|), where sign(0) counts as positive.
   * - g(a, b, u)
     - sat(b + a) when u = 0, sat(b - a) when u = 1, with sat saturating to
       [-127, +127]. Here a = alpha[i] is from the upper half of the node and
       b = alpha[i + half] from the lower half.
   * - h(x)
     - Hard decision, 1 when x < 0, otherwise 0.
   * - Penalty
     - Exact sum of LLR magnitudes, 14 bits.
   * - Metric update
     - pm' = min(pm + delta, 4095), with delta exact.
   * - Normalization
     - After every metric update (R0, PC and the first step of SPC) and
       after every split, the smallest metric of the live slots is
       subtracted from every live slot, even when no metric changed. Dead
       slots hold 0.

Path metrics are unsigned 12-bit values that saturate at 4095 rather than
wrap. Ties are broken by index everywhere: the lower candidate index in
selection, the lower slot and then the lower RNTI index at read-out, and the
lowest LLR index for the least reliable bit of a single parity check node.


Code construction
=================

fsl_construct follows 38.212 5.3.1. It selects N with n_max of 9 for DCI and
BCH and 10 for UCI, takes the K + n_PC most reliable positions from the
reliability sequence after rate-matching pre-freezing, places the UCI
parity-check bits of 38.212 5.3.1.2, and applies the input interleaver of
38.212 5.3.1.1 for DCI and BCH. The result is a leaf map of N entries, one per
u index. Its ``legal`` output refuses exactly the configurations outside the
interface specification's legal codes, and those whose N exceeds
``DEC_N_MAX``. The scheduler's instance is sized by the build's ``DEC_N_MAX``
like the engines' but reports every legal code of up to 1,024 bits as legal.
A code longer than ``DEC_N_MAX`` is not built there: it is done after 9
cycles with its N and K, and the scheduler refuses it ``UNSUPPORTED``.

Of the three parity-check bits, two take the least reliable of the K + 3
unfrozen positions. The third does too, unless E - K + 3 exceeds 192. It then
takes the position of lowest row weight among the K most reliable positions,
the most reliable of them on a tie.

The CRC encoder's output is
c = (a_0, ..., a_(A-1), p_0, ..., p_(L_crc - 1)), with L_crc parity bits. For
DCI the 24 leading ones of 38.212 7.3.2 enter the CRC computation but not c.
For DCI and BCH the information leaves, in increasing u index, carry
c'_k = c[Pi(k)]. For UCI they carry c_k in order, skipping the PC positions.

.. list-table:: Leaf map entry, 11 bits
   :header-rows: 1
   :widths: 18 10 72

   * - Type
     - Code
     - Meaning and ``cidx`` [7:0]
   * - FROZEN
     - 0
     - u = 0. ``cidx`` is 0.
   * - PAYLOAD
     - 1
     - Payload bit a_cidx, cidx < A.
   * - CRC
     - 2
     - Unmasked CRC bit, cidx = A + k for parity bit k.
   * - CRC_MASKED
     - 3
     - RNTI-masked CRC bit (DCI, the last 16 parity bits), cidx = A + k.
   * - PC
     - 4
     - Parity-check bit. ``cidx`` is 0.

The type is in bits [10:8] and ``cidx`` in bits [7:0]. Every CRC bit follows
in decoding order all payload bits that it depends on. A construction that
breaks this is an error of the construction, never a legal code.

For engine tests without the job path there is a RAW mode with no CRC. Every
information leaf is PAYLOAD with ``cidx`` equal to its ordinal among the
information leaves, and there is no PC bit. RAW is never a job mode, and its
results carry at most 192 information bits. A RAW code at N <= 64 whose
leaves are all FROZEN, all PAYLOAD, FROZEN but the last, or PAYLOAD but the
first makes its root a node (N = 8 with frozen set {0} gives SPC(3) END). The
engine does not refuse such a code. Its root node reduces whatever the node
registers hold from an earlier F or G, which are not this job's LLRs, so its
decisions, metric and payload are undefined, although the decode still ends
on its committed cycle. ``a_no_root_node`` of the fsl_pe checker fails on it,
and the case generator refuses such a case (see Node schedule).

The worked example of "Architectures of Polar Decoders" (N = 8, frozen set
{0, 1, 2, 4}) is decoded in RAW mode. Its channel LLRs are multiplied by 8,
rounded half away from zero and saturated to [-32, 31], which gives 11, -2, 7,
0, 28, -22, -3 and -13. Its schedule is F(3) REP(2) G(3) SPC(2) C(3) END, with
T_core = 33 and T_out = 7, and it decodes u6 = u7 = 1.


Node schedule
=============

The decoder walks the code tree as a list of instructions, the node
schedule, built by the recursive decomposition that the interface
specification gives under Node schedule. fsl_construct emits it from the leaf
map. Special nodes are capped at 64 leaves, so their LLRs always sit in
registers, and a CRC or PC leaf is never merged into a special node.

.. list-table:: Instruction word, 32 bits
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Contents
   * - [3:0]
     - op
     - F 0, G 1, C 2, R0 3, REP 4, R1 5, SPC 6, LEAF 7, PC 8, END 15.
   * - [7:4]
     - stage
     - s.
   * - [17:8]
     - leaf
     - First leaf b of the node. For F, G and C, the node being split or
       combined.
   * - [20:18]
     - type
     - Leaf type for LEAF and PC, otherwise 0.
   * - [28:21]
     - cidx
     - ``cidx`` for LEAF, otherwise 0.
   * - [31:29]
     - zero
     - Always 0.

END is op 15 with every other field 0. The cost of each instruction, and so
T_core, is given in the interface specification. Its parts come from the
datapath. An F or G whose source is the channel buffer reads both halves in
one cycle per beat. A source stage held in single-port RAM takes three
cycles per beat, one to read each half and one to write. A split takes four
cycles, and the fold of a special node handles eight leaves per cycle.

Reads of the stage LLRs are pipelined so that no read sees the stage decode or
the pointer rows in the same cycle. An F or G whose source is in registers
loads its operands on its first step, and the bank and stage selects of that
read are registered on the last step of the instruction before. The schedule
fixes them. After F(s) or G(s) the next reader is F(s - 1), which reads the
stage s - 1 LLRs that F(s) or G(s) has just written to the slot's own bank.
Its select names the slot's own bank directly and not through the pointer rows
of fsl_pe, because F(s) and G(s) set ``ptr[l][s-1] = l`` at the edge that ends
their last step. After any other instruction at stage s the next reader is
G(s + 1), which reads stage s + 1 through the pointer rows of fsl_pe. C and
the nodes change those rows only through selections, and no node has a
selection on its last step, so the rows read on that step are the ones of
G's first step. The writes that C and the nodes make on their last step go to
the pointer table of fsl_psum, which G reads on its own load steps (see Write
timing). An operand from the single-port banks is loaded from the second step
on, with the selects of the running instruction. fsl_pe_cross registers the
bank selects of every path and each fsl_pe_path its own stage selects, both from
the same instruction. The bound checkers of fsl_pe and fsl_pe_path assert
that the registered selects equal those of the running stage and pointer rows
on every read.

Each path's stage bank has its own chip enable, write enable and address
registers, and each path of fsl_pe has its own copy of the six F and G
strobes (``fg_load_reg``, ``fg_load_upper``, ``fg_load_lower``,
``fg_compute``, ``fg_use_chan`` and ``fg_done``). The sequencer decodes their
next values from the instruction, step and code length of the next cycle and
registers one copy per path, so every access and every load, compute and
pointer write falls on the cycle that a decode of the running instruction
would give. No register drives more than the twelve macros of one bank at
N = 1,024, or the operand, stage, node and result registers of one path. The
node lane mask, which the paths share, is loaded by the ``fg_compute`` of
path 0. Yosys merges flops with equal inputs (``opt_merge``), so the copies
carry the ``keep`` attribute, as the stage RAM control registers do.
``fg_done`` is predicted from the running instruction alone. An F or G lasts
at least two cycles, and its last step is never its first. The sequencer's
bound checker asserts in every engine case that each path's controls and
strobes equal that decode, and the sequencer proofs (``fsl_dec_seq`` and
``fsl_lazy``) assert the same for the strobes over every legal schedule.

A node instruction reads no stage bank. Each slot's node registers take the
64 PE results of every F or G that writes stage 6 or below, and nothing else
loads them. A node always follows the F or G that wrote its LLRs, so its
registers hold exactly the slot's own stage-s LLRs, and the node's first step
reduces them through balanced trees of adders and minimum selectors. There is
no direct load from the channel buffer that bypasses the PEs. At n <= 7 the
channel LLRs reach the node registers only as the stage n - 1 results of F(n)
or G(n). A node at the root would therefore find no LLRs of its job. The root
is never a node in a legal code. A node above stage 6 does not exist, and at
n <= 6 every legal code has at least six CRC leaves (CRC6, CRC11 or CRC24),
so only the split rule applies to the root and the first instruction of every
legal job is F(n), which reads the channel buffer. ``make sweep`` checks this
over every legal configuration, the case generator refuses any other
schedule, and ``a_no_root_node`` of the fsl_pe checker asserts that no node
instruction runs at stage n. A RAW code with a root node is not refused by
the engine, and its outcome is undefined (see Code construction).

The PEs compute all 64 lanes of every F and G, but only the first 2^(s-1)
results of an F(s) or G(s) at s <= 7 are LLRs of stage s - 1. Those lanes are
written to the stage registers, and the node registers keep a lane mask with
exactly those lanes set (all 64 at s >= 7). The first-level reductions of a
node read the mask, and a masked lane adds 0 to the negative and positive
sums and to the parity, and enters the minimum as 511, above every magnitude,
so the minimum position always names a lane of the node. For example, REP(2)
after F(3) reduces lanes 0 to 3 only.

Write timing
------------

Steps are counted from 0 on an instruction's first cycle. A write "at step k"
takes effect at the clock edge that ends step k, so an instruction reads it
from step k + 1 on, and the next instruction sees every write made on the
last step of the one before. An F or G at stage s has B = beats(s) beats, and
a node with a split list has its splits j = 0, 1, and so on. The penalties of
a split are formed on step c, fsl_path gets them on c + 1, and the selection
is valid on c + 3, at whose end every slot's state is updated from its
parent.

.. list-table:: Register and RAM writes per instruction
   :header-rows: 1
   :widths: 24 76

   * - Instruction
     - Writes and the step at which they take effect
   * - F(s), G(s), source in registers (s <= 6 and s < n)
     - Operands and, for G, the partial-sum bits loaded at step 0. Stage
       s - 1 registers, node registers and lane mask at step 1. Pointer
       entry ``ptr[l][s-1] = l`` at step 1, the last step.
   * - F(n), G(n), source in the channel buffer
     - Channel word b is read on step b and, for G, the partial-sum bits of
       beat b loaded at step b. Beat b is computed on step b + 1. At n <= 7
       (B = 1) the stage n - 1 registers, node registers and lane mask are
       written at step 1. At n >= 8 the result of beat b is registered at
       step b + 1 and written to RAM word b of stage n - 1 on step b + 2.
       The pointer entry is written at step B + 1, the last step.
   * - F(s), G(s), source in the stage RAM (7 <= s < n)
     - Upper word of beat b read on step 3b, lower word on step 3b + 1,
       operands loaded at steps 3b + 1 and 3b + 2, partial-sum bits for G at
       step 3b + 2, and beat b computed on step 3b + 3. At s = 7 the stage 6
       registers, node registers and lane mask are written at step 3. At
       s >= 8 the result of beat b is registered at step 3b + 3 and written
       to the RAM on step 3b + 5, or on step 3B + 1 for the last beat. The
       pointer entry is written at step 3B + 1, the last step.
   * - C(s)
     - At step 0, the last step, when s < n, the combined partial sums of
       stage s: into the slot's own left register of stage s and
       ``ptr[l][s] = l`` in the pointer table of fsl_psum for a left child,
       and into the slot's right register (see Memories) for a right child.
       C(n) writes nothing.
   * - R0(s)
     - Node registers and first-level reductions at step 0, with the node
       pointers reset to each slot's own index and x = 0. m, \|alpha_m\|
       and the parity at step 1. Metric update formed on step 1. The node's
       codeword is stored as partial sums at step 2, as for C.
   * - LEAF
     - Node registers at step 0, split formed on step 0, selection at step
       3, codeword stored at step 4.
   * - PC
     - Node registers at step 0, x = u at step 1 with the metric update
       formed on step 1, codeword stored at step 2.
   * - REP(s)
     - Node registers at step 0, split formed on step 1 from the reduced
       sums, selection at step 4, u computed at step 6, fold beats after
       it, codeword stored at the last step.
   * - R1(s)
     - Node registers at step 0, x = h at step 2, split j formed on step 4j
       (split 0 from the node's input LLRs on step 0) with its selection at
       step 4j + 3, u computed at step 4 x 2^s + 1, codeword stored at the
       last step.
   * - SPC(s)
     - Node registers at step 0, m, \|alpha_m\| and the parity at step 1,
       metric update formed on step 1, x = h with x_m flipped on odd parity
       at step 2, split j formed on step 4j + 3 with its selection at step
       4j + 6, u computed at step 4 x 2^s - 1, codeword stored at the last
       step.

So a two-cycle F(s - 1) after a two-cycle F(s) loads, on its step 0, the
stage s - 1 registers that F(s) wrote at its step 1, and G(s + 1) after a
one-cycle C(s) loads, on its step 0, the partial sums and pointer entry
that C(s) wrote at its step 0. Both are one edge apart and read the new
values. No selection falls inside an F, G or C, so the pointer rows change
during them only by the entry that an F or G writes on its last step and, for
C, the fsl_psum entry written on its single step.

G's partial-sum operand is the left child's codeword of stage s - 1, read
through the pointer table of fsl_psum and not through the stage selects of
fsl_pe. G(s) always follows the left child's last instruction (its C or its
node), which at its last step stores that codeword into every slot's own
left register of stage s - 1 and points ``ptr[l][s-1]`` at the slot itself.
So after any lazy copy inside the left subtree, G reads each slot's own
register, written one edge before its first step. The bits of beat b are
taken on the load step given above and registered for the compute of the
next step. The pointer table matters to C(s), which combines those left bits
with the right child's codeword after the right subtree's selections, each
of which copies the table from the parent. When the source is the channel
buffer, G(n) takes its LLRs from the channel word that all slots share, with
no slot select, and its partial-sum bits through ``ptr[l][n-1]`` as above.
The bank and stage selects registered for G(n) are not used.

Stage RAM port schedule
-----------------------

Each path has its own stage RAM, one single-port ``fsl_ram_sp`` wrapper,
and the engine makes at most one access a cycle. The wrapper maps to a column
of twelve macros only at N = 1,024 and is kept in flops at N = 256 and 512
(see Memories), with the same port timing. Stage s >= 7 of the RAM starts at
word 2^(s-6) - 2 and holds its upper halves in words 0 to B - 1 and its lower
halves in words B to 2B - 1 of that range, B = beats(s). The table shows the
last beat of F(8) followed by F(7) at N >= 512, where F(8) has B = 2 and
cost 8 and F(7) has B = 1 and cost 5. Every path's RAM gets the same
address, and each path reads through its own bank select.

.. list-table:: Port use, last beat of F(8) and then F(7)
   :header-rows: 1
   :widths: 16 16 30 38

   * - Instruction
     - Step
     - RAM access
     - Datapath
   * - F(8)
     - 3
     - Read word 3 (stage 8, upper half of beat 1)
     - Compute beat 0
   * - F(8)
     - 4
     - Read word 5 (stage 8, lower half of beat 1)
     - Load upper operand
   * - F(8)
     - 5
     - Write word 0 (stage 7, beat 0)
     - Load lower operand
   * - F(8)
     - 6
     - None
     - Compute beat 1
   * - F(8)
     - 7
     - Write word 1 (stage 7, beat 1)
     - Pointer entry of stage 7 written
   * - F(7)
     - 0
     - Read word 0 (stage 7, upper half)
     -
   * - F(7)
     - 1
     - Read word 1 (stage 7, lower half), written two cycles before
     - Load upper operand
   * - F(7)
     - 2
     - None
     - Load lower operand
   * - F(7)
     - 3
     - None
     - Compute, stage 6 and node registers written
   * - F(7)
     - 4
     - None
     -

The port is therefore never asked for two accesses in one cycle. Steps 0 to
2 of F(8) read words 2 and 4 for beat 0 and leave the port idle on step 2.


Node semantics
==============

Every instruction acts on every live slot at once. For a node, alpha is the
slot's 2^s node LLRs and x its node codeword.

.. list-table:: Node semantics
   :header-rows: 1
   :widths: 12 88

   * - Node
     - Semantics
   * - F(s), G(s), C(s)
     - F(s) forms the left child's LLRs from stage s with f. G(s) forms the
       right child's LLRs with g, using the left child's partial sums. C(s)
       forms beta_s = (beta_left xor beta_right, beta_right).
   * - R0(s)
     - Metric update by the sum of \|alpha_i\| over alpha_i < 0. No split,
       and x = 0.
   * - LEAF
     - One split with pen[b] = \|alpha\| when b differs from h(alpha), else 0.
       u = b.
   * - PC
     - No split. u = z[t mod 5] for leaf index t, and the metric grows by
       \|alpha\| when u differs from h(alpha).
   * - REP(s)
     - One split with pen[0] the sum of \|alpha_i\| over alpha_i < 0 and
       pen[1] the sum of \|alpha_i\| over alpha_i > 0. Every bit of x is b.
   * - R1(s)
     - x starts at h(alpha). Splits run for j = 0 to 2^s - 1 in index order,
       with pen[b] = \|alpha_j\| when b differs from h_j, else 0, and set
       x_j = b.
   * - SPC(s)
     - With h = h(alpha), p the XOR of h, and m the index of the smallest
       \|alpha_i\| (the lowest index on a tie), a metric update comes first.
       When p = 1 the metric grows by \|alpha_m\| and x_m = 1 - h_m, and
       otherwise x = h. Then 2^s - 1 splits run over the positions j other
       than m in increasing order, with pen[b] = 0 when b = h_j, and
       otherwise \|alpha_j\| + \|alpha_m\| when x_m = h_m and
       \|alpha_j\| - \|alpha_m\| when it does not. Choosing b other than h_j
       sets x_j = b and toggles x_m.

The SPC penalty is never negative, because alpha_m has the smallest
magnitude. The position m depends on the slot's own LLRs, so the split
sequence of an SPC node differs between slots.


List decisions
==============

A split gives two candidates for each live slot l, with index 2l + b. The
branch b is the decided bit: u for a leaf, x_j for an R1 or SPC split, the
repeated value for REP. A candidate's metric is min(pm[l] + pen[l][b], 4095).
Candidates of dead slots are invalid.

Selection keeps the min(L, number of valid) candidates that are smallest in
the order of (metric, candidate index), so the lower index wins a tie and an
invalid candidate always loses. Survivors are then placed in slots. When
candidate 2l survives it stays in slot l, and otherwise candidate 2l + 1
stays in slot l if it survives. When both survive, the b = 1 child needs a
free slot. Free slots are those whose parent had no survivor, which includes
the dead slots. The extra children, in increasing candidate index, take the
free slots in increasing slot index. Metrics are then normalized.

A child copies its parent's whole state. Small state is copied directly. The
stage LLR banks, partial sums and node LLRs are copied lazily through pointer
tables. ``ptr[l][s]`` names the bank that holds slot l's stage-s LLRs. An
instruction at stage s reads bank ``ptr[l][s]`` through the crossbar, writes
stage s - 1 of slot l's own bank and sets ``ptr[l][s-1] = l``, and a clone
copies its parent's pointer row. No bank's stage s - 1 is read while an
instruction at stage s runs, which is the property that the formal proof of
lazy-copy safety checks.

Partial sums are held in fsl_psum in two ways. A left child's codeword of
stage s goes into the slot's own left register of stage s, with
``ptr[l][s] = l`` in the pointer table of fsl_psum, and a selection copies
the parent's row of that table, as for the stage banks. A right child's
codeword goes into the slot's single right register of N/2 bits, which has no
pointer and is not copied. It is written by the right child's last
instruction and read by the C of its parent on the next cycle, with no
selection in between. When that parent is itself a right child, its C writes
the combined codeword back into the same register for the next C, so a run of
right children combines upward in a cascade through one register. Every
slot stores on the same step into its own registers, and a left register of
stage s is rewritten only after the C(s + 1) that read it, so a store never
replaces a value that another slot still reads.

A split is issued to fsl_path in cycle c, its selection is valid in cycle
c + 2, every slot's state is updated at the end of that cycle, and the next
split can be issued in cycle c + 4 (see Write timing for the steps of each
node).

Inside an R1 or SPC node a selection copies only part of a slot's node
state. The node codeword x is copied, so the slot that takes a copy gets its
parent's x with the decided bit at position j set to the branch, and for SPC
with x_m toggled when the branch differs from h_j. The flag that tells
whether x_m still equals h_m is copied in the same way. The node registers
(the magnitudes and hard decisions of alpha, m, \|alpha_m\| and the
parity) are not copied. They stay in the slot that loaded them, and each slot
has a node pointer, reset to its own index at the node's first step and
copied from the parent on every selection, that names the slot whose node
registers its penalties read. Every slot's magnitude and hard-decision
registers shift down one lane on each selection of the node, so lane 0 holds
position j of split j, and lane 1 position j + 1 for an SPC split past m.
The split's m is read through the parent's node pointer when its penalties
are formed and registered with them, and the x update at selection takes m
from the parent's registered split. A copy into a slot that held another
live path therefore needs no move of node data. The cases
``dec_dci_a40_al2_r1_copy_l8`` and ``_l2`` and ``dec_dci_a40_al2_spc_copy_l8``
and ``_l2`` make one parent keep both children at the first split of an R1
or SPC node with the list full, and the generator refuses them if they lose
that event. A metric-only update issued in cycle c has stable
metrics from cycle c + 2.

At decode start slot 0 is live with metric 0, failed flag clear and the
initial CRC state, and every other slot is dead.


CRC, parity check and failed flags
==================================

Each slot holds a linear state {crc[L_crc], z[5]}, a failed flag and a
decision row of its decided information bits in leaf order. The initial crc
is the CRC register contribution of the 24 leading ones followed by A zeros
for DCI, and 0 otherwise. z starts at 0.

Each information leaf has a row. A PAYLOAD leaf j at u index t has the crc
part x^(A - 1 - j + L_crc) mod g(x), the contribution of a_j alone to the
parity bits, and the z part e[t mod 5]. A CRC or CRC_MASKED leaf for parity
bit k has the crc part e_k and the z part e[t mod 5]. FROZEN and PC leaves
have no row. A decided information bit of value 1 XORs its row into the state
in every mode, although only a code with PC leaves reads z, so the state is
the same in any order of decisions.

After a slot decides an unmasked CRC bit k, its failed flag is ORed with
crc[k]. A failed slot stays live, keeps its slot and metric, and competes in
every later selection. Its children inherit the flag. Failed slots are left
out of the final choice. Refilling a failed slot from a surviving path would
turn each CRC bit into one more pruning decision, so the list would only keep
paths that agree with the CRC bits seen so far, and the final CRC would
accept a wrong path far more often. Keeping the failed path preserves the
CRC's error detection. The 16 RNTI-masked bits of a DCI CRC are never
checked during decoding, because one candidate is searched for several RNTIs
at once. If every slot fails, decoding still runs to the committed cycle and
ends ``NOT_FOUND``.

A PC leaf at u index t takes u = z[t mod 5] from the slot's own state, so
the branch that breaks the parity is never a candidate. It makes no split and
no state update, as in 38.212 5.3.1.2, where only non-PC information bits
update the register.

A LEAF split applies its row and decided bit to each new slot at selection.
A special node other than R0 applies its bits once, at its end. There every
slot has its node codeword x, computes u = x G with G = F^(kron s) and
F = [[1, 0], [1, 1]], and folds the u of each PAYLOAD leaf of the node into
its state and decision row, eight leaves per cycle. No check reads the state
before the node ends, since no CRC or PC leaf sits inside a special node. The
fold is what makes SPC nodes work. A split that flips x_j in an SPC node also
toggles x_m, where m differs per slot, and one codeword bit changes many u
bits. A single row per split, broadcast to all slots, cannot express that,
and folding from u at the node's end needs no codeword-domain transform of
the rows and no per-split row broadcast.

Ordinals
--------

The ordinal of an information leaf (PAYLOAD, CRC or CRC_MASKED) is its rank
among the job's information leaves in increasing u index, so a job has
ordinals 0 to K - 1. The node schedule visits leaves in increasing u index,
so every decision consumes the next ordinals. An ordinal counter, cleared at
decode start, steps by one at each LEAF split of an information leaf and by
the number p of PAYLOAD lanes at each fold beat. A split's ordinal k is
latched on its issue cycle, with its row, and selection uses that k for the
bit it writes and for the word split of the decision store. The CRC table
holds the row of ordinal k at entry k, and the decision row holds the
decided bit of ordinal k at bit k. No table entry is looked up by ``cidx``
during the decode.

For UCI and RAW the ordinal of a leaf equals its ``cidx``. For DCI and BCH
the leaf of ordinal k carries c[Pi(k)], where Pi takes, in increasing m, the
entries m of the 164-entry pattern Pi_max of 38.212 5.3.1.1 whose value is at
least T = 164 - K, and subtracts T from them. Both modes have K = A + 24, so
the row of the leaf that comes from entry m has the crc part
x^(163 - Pi_max(m)) mod g(x) of CRC24C, whatever K is. This formula gives e_k
for a CRC leaf too. The rows are therefore constants of m, held in a CRC row
ROM of 164 entries next to the interleaver pattern, eight entries a word.

Both tables are split into eight banks by k mod 8. Bank b holds the entries
b, b + 8, b + 16 and so on, so the eight entries from any k onward sit in
eight different banks, bank b at address floor(k/8) when b >= k mod 8 and
floor(k/8) + 1 otherwise. That window is the only way the decode reads the
table.

Table build
-----------

Counting the load start as cycle 0, the build has two parts that run side by
side.

.. list-table:: CRC table build
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Cycles
   * - Row LFSR, every mode
     - Rows j = A - 1 down to 0 on cycles 1 to A, one per cycle, as
       x^(A - 1 - j + L_crc) mod g(x). For UCI and RAW each is written at
       ordinal j. Cycles A + 1 to A + 24 sum the DCI initial crc, and
       ``crc_ready`` rises on cycle A + 26 in every mode. With a CRC length
       of 0, as in RAW, every row is 0.
   * - ROM scan, DCI and BCH
     - Beat t = 0 to 20 on cycle 1 + t reads ROM word t, the entries
       m = 8t to 8t + 7 with their pattern values. The entries whose value
       is at least T take the next ordinals in lane order, and their rows are
       written into the window at the build's own counter, up to eight in
       one cycle. The same beat writes the inverse table. The scan ends on
       cycle 21, which is before A + 26 for every A.

A CRC or CRC_MASKED split takes its row e_k, and with it the parity bit k
that its check reads, from ``cidx`` - A of the leaf map in every mode, never
from the table. The UCI table therefore holds no CRC rows, and its entries A
to K - 1 are never read. T_crc = A + 26 is unchanged.

Only legal codes reach an engine, because the scheduler refuses every other
descriptor before it picks an engine. So a 24-bit CRC comes with K <= 164
and every job has K <= 200, which the checker of fsl_crc asserts at load
start.

The inverse table serves the read-out of DCI and BCH. Its entry P, for
P = T to 163, holds the ordinal of the leaf that carries c index P - T. The
pattern entry with value P is m = Pi_max^-1(P), so entry P is written on
scan beat floor(m/8) from lane m mod 8 with that lane's ordinal, when
P >= T. Both the beat and the lane are constants of P, so no entry needs a
write multiplexer. Entries below T are never written or read.

Both tables are double-buffered. The row table keeps both sides in one 1R1W
RAM, the side being the top address bit, and a word holds the rows of banks 0
to 7 at one address. The build writes the shadow side and decode start swaps
the sides, so every decode start must have a build of its own, and no build
write may fall on the decode start cycle. The RAM takes whole words, so the
rows gather in a fill register. The LFSR completes word w with row 8w, the
scan writes a word when its window crosses into the next one, and the scan's
last partial word is written on cycle 22. The build also keeps a copy of
word 0. The inverse table is a pair of registers, and decode start copies the
shadow one to the active one.

Decoding by ordinal
-------------------

A LEAF split of a PAYLOAD leaf reads the row at the counter, which is bank
k mod 8 at address floor(k/8), on its issue cycle and holds it until
selection. A fold beat with PAYLOAD lanes i, each with q_i PAYLOAD lanes
below it, gives lane i the ordinal k + q_i. It reads the window at k. Bank b
holds ordinal k + ((b - k) mod 8), is valid when (b - k) mod 8 < p, and takes
the u of the lane with q_i = (b - k) mod 8. In each slot, a valid bank whose
u is 1 XORs its row into the crc, and every valid bank writes its u into the
decision row. The z part is formed per lane from the leaf index as before.

The window at k takes banks b >= k mod 8 from word floor(k/8) and the rest
from word floor(k/8) + 1. The first is held in a register, and the second is
the RAM's read data, because the RAM is read on every cycle from decode start
to read-out at the word after the counter's next value. When the counter
moves into the next word, the register takes the RAM's word. On the decode
start cycle the RAM reads word 1 of the side that is about to become active,
and the register takes word 0 from the build's copy. A decision thus sees its
window on its issue cycle.

Decision store
--------------

A decision row has 200 bits in 13 words, 12 of 16 bits and a last one of 8.
Bit k of a path is in word floor(k/16). Each slot owns a physical row and a pointer per word, and
``dptr[l][w]`` names the row that holds word w of slot l's path. Every live
slot owns the words from the counter's word onward, so ``dptr[l][w] = l``
for w >= floor(k/16). Decisions write only the deciding slot's own row, at
the counter's ordinals, so they never touch a word that another path still
reads.

At selection each new slot l with parent p sets ``dptr[l][w]`` to
``dptr[p][w]`` for w < floor(k/16) and to l for the rest, where k is the
split's latched ordinal, and copies the
current word of row p into its own row, with bit k set to its branch when
the split is a LEAF of an information leaf. The current word of row p is
p's own, since p owns it. Words below the counter's word are complete and no
row rewrites them, because the counter never goes back. Words above it hold
stale bits that are rewritten before the read-out, since every ordinal below
K is decided once on every path. At decode start every ``dptr[l][w]`` is l.

The copy is lazy because it is smaller. A whole-row copy takes a one-bit
eight-way multiplexer for each of the 200 bits of each slot, 1,600 in all.
The lazy copy takes 440, for the 13 three-bit pointers and the 16-bit current
word of each slot, and eight 13-way multiplexers of 16 bits that pick each
row's current word. It adds 312 pointer flops to the same 1,600 data flops.

Read-out
========

After END, the crc part of each slot's state is its residual. For DCI,
residual bits 8 to 23 are compared with each listed RNTI, with the RNTI's most
significant bit at bit 8, and a slot passes when any of the first
``RNTI_COUNT`` RNTIs matches. Bits 0 to 7 are not checked again, since each
was checked when it was decided and no later decision changes it. For BCH and
UCI a slot passes when the residual is zero.

The winner is the live, non-failed, passing slot with the smallest metric, the
lower slot on a tie, and its lowest matching RNTI index. The result is
``FOUND`` with payload a_0 to a_(A-1), its normalized metric and the RNTI
index (0 for BCH and UCI). With no winner the result is ``NOT_FOUND`` with
payload, metric and RNTI index 0. fsl_crc rechecks the winner's payload and
CRC with a plain LFSR in c order. A recheck that disagrees with the slot's
validity is a design error and is asserted. In RAW mode the winner is the
live slot with the smallest metric (the lower slot on a tie), and the result
is ``FOUND`` with the information bits in ordinal order.

The winner's bits are put into c order on the way out. With readout_start on
cycle 0 and B = ceil(K/8), the read-out runs as follows.

.. list-table:: Read-out cycles
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Step
   * - 0
     - Live and failed flags and CRC states are sampled, and eligibility
       and RNTI matches are registered.
   * - 1
     - Metrics are sampled and the winner is chosen.
   * - 2
     - The winner's decision row is gathered through its word pointers into
       one 200-bit register in ordinal order, and the recheck LFSR is set.
   * - 2 + t, t < B
     - The ordinals of c indices 8t to 8t + 7 are registered. For UCI and
       RAW they are the c indices. For DCI and BCH they are inverse-table
       entries T + 8t to T + 8t + 7, a window of eight banks as for the CRC
       table.
   * - 3 + t, t < B
     - Beat t takes the eight bits at those ordinals, steps the LFSR over
       the first min(8, K - 8t) of them and writes those below A into
       payload bits 8t to 8t + 7.
   * - B + 3
     - The final remainder is compared with the choice.
   * - B + 5
     - Status, payload, metric and RNTI index are registered, so that they
       are valid on cycle B + 6 = T_out.

These are the cycles of T_out = 6 + ceil(K/8) without change, and the
ordinal lookup of beat t overlaps beat t - 1.


Rate recovery and the LLR buffer
================================

fsl_llr_buf stores an occasion in buffer 0 when both buffers are free and
otherwise in the free one, and keeps it until the release watermark passes it
and no job still has to load from it. fsl_sched answers the second
question every cycle, by a parallel compare of the held sequence numbers and
the registered one of an arriving first beat with the occasions of its
admitted jobs and reservations that have not finished loading. The buffer is banked so that one read port delivers 16 LLRs from any
LLR offset per cycle, two cycles after the request, and candidates that
overlap read the same stored LLRs.

The stream port feeds an edge register and nothing else. The data, the
sequence number and the last flag are loaded on every cycle, and a valid bit
records whether that cycle was a handshake, so the data inputs drive only
flops and ``s_axis_llr_tvalid`` drives the valid bit and the port's occasion
flag.
The beat is handled on the next cycle, the beat's cycle of the interface
specification. A first beat is judged then: its registered sequence number
goes to the duplicate and watermark tests and to fsl_sched's compare, and the
drop counter and the buffer state (``HELD``, ``COMPLETE``, ``BAD``, the length
and the sequence number) change at the end of that cycle. The handling side
keeps its own occasion flag, which follows the port's flag one cycle later.

The port's occasion flag is set at the end of a cycle on which the port is
inside an occasion, and cleared otherwise. A handshake without
``s_axis_llr_tlast`` sets it, one with ``s_axis_llr_tlast`` clears it, and a
cycle without a handshake keeps it, so a gap in ``s_axis_llr_tvalid`` inside
an occasion leaves the ready high.

``s_axis_llr_tready`` is decoded from registers only: the port's occasion
flag, the free buffers and the edge register. It is high inside an occasion,
and otherwise when the free buffers outnumber the first beats that are
accepted and not yet judged. Such a beat is in the edge register, and while
the port is between occasions it is a one-beat occasion, so the ready then
needs two free buffers. Without the guard a one-beat occasion followed at
once by another first beat could leave the second one without a buffer when
the first is stored.

Each stored beat is then registered again with its bank enable and word
address and is written into its bank on the cycle after its beat's cycle, two
cycles after its handshake, so the macros' write pins are driven from flops.

The late write matters only to a read of the same buffer, where it would
either return the old word or take the single-port bank from the read. A
buffer is read only while it is complete, so the one beat that can still be
in the write stage is its last. A load start sees the occasion complete no
earlier than the cycle after the last beat's cycle, which is the cycle on
which that beat is written, and fsl_ratercv issues its first read two or more
cycles after load start. A buffer that is released and stored again can meet
the old occasion's last write, but that write lands no later than the
handshake of the new first beat, two cycles before the new beat is written.
The bound checker asserts that a read never meets a write in the stage to the
same buffer (``a_read_write_apart``).

fsl_llr_buf's ``rst`` is the block's registered reset, high on the cycles the
block is in reset. It clears the edge register's valid bit, the port's
occasion flag and the write stage's enables, and a beat in the edge register
is not handled on a reset cycle. fsl_top holds ``s_axis_llr_tready`` low
while the port's ``rst`` is high, so the edge register takes no handshake on
the cycle before the block enters reset. A beat accepted two cycles before is
handled outside reset and written on the first reset cycle into a buffer that
the reset empties. There is no ready register to clear: on the first cycle
after reset both buffers are free, the flags are clear and the ready is high.

PDCCH scrambling restarts at each candidate's first bit, so one CCE is
scrambled differently in overlapping candidates of different aggregation
levels, and the demapper cannot remove it. The buffer therefore holds
scrambled LLRs and fsl_ratercv descrambles per job. The Gold sequence's x2
register is advanced past Nc = 1600 by a fixed GF(2) matrix, so the first
output is ready in one step.

fsl_ratercv runs 16 LLRs wide. For a PDCCH candidate it reads the candidate's
REGs in frequency-then-symbol order, which for interleaved or multi-symbol
CORESETs is not CCE order. For those it reads every REG as 16 and 2 LLRs, 12
cycles per CCE, and for a one-symbol non-interleaved CORESET it reads one
contiguous run. For an interleaved candidate it first orders the candidate's REG
bundles (x div R and the shift modulo the bundle count by restoring division,
then one bundle a cycle inserted in increasing bundle index). It descrambles,
de-selects the bits of 38.212 5.4.1.2 into an N-sized combining buffer, and
sub-block deinterleaves (38.212 5.4.1.1) into the engine's shadow channel
buffer. UCI jobs are also coded-bit deinterleaved (38.212 5.4.1.3) through
a banked store between descrambling and de-selection.

.. list-table:: De-selection into the combining buffer
   :header-rows: 1
   :widths: 20 80

   * - Rate matching
     - Combining
   * - Repetition (E > N)
     - e_k adds into y_(k mod N) in increasing k, saturating to
       [-127, +127] after every addition.
   * - Puncturing
     - y_0 to y_(N-E-1) are 0, and y_(N-E+k) = e_k.
   * - Shortening
     - y_k = e_k, and y_E to y_(N-1) are +127.
   * - None (E = N)
     - y_k = e_k.

Coded-bit deinterleaving
------------------------

The coded-bit interleaver of a UCI job writes e_0 to e_(E-1) row by row into
a triangle of T rows, where T is the smallest integer with T(T + 1)/2 >= E
and row r has columns 0 to T - 1 - r, and transmits it column by column. The
last T(T + 1)/2 - E cells in row order are empty and are skipped. The
deinterleaver, present only when ``DEC_UPLINK`` is 1, writes the received
LLRs into a triangle store column by column and reads them back row by row.

The deinterleaver is fsl_ratercv_triangle, and fsl_ratercv_rows finds T and W
for it and for the scheduler. The store has 16 single-port banks of 1,024
words. Cell (r, c) is in bank
(r + c) mod 16 at word r x 8 + c / 16 (integer division). A beat holds up to
16 cells of one column, rows 16j to 16j + 15, or of one row, columns 16j to
16j + 15, and never straddles a row or column. No skew of the cells over 16
banks is conflict-free for beats that straddle one, but a beat that does not
puts its cells in 16 different banks. A column beat of column c rotates its
lanes by c mod 16 into bank order, and bank b takes row
16j + ((b - c) mod 16). A row beat of row r uses word r x 8 + j in every bank
and is rotated by r mod 16 back into lane order. Cells are 7 bits because
descrambling negates -32 to +32. The address needs no multiplier, at the
cost of leaving about half of each bank unused.

Each bank is one ``fakeregfile_128x64`` behind ``fsl_ram_sp_packed``, with
words 8w to 8w + 7 of the bank in macro word w, 56 of its 64 bits. A write
reaches one cell through the write mask, and a read takes the whole macro
word and picks the cell with the registered low three address bits. The bank
therefore behaves as a single-port RAM of 1,024 cells, which returns the old
cell on a write, with the read on the next cycle as before.

Each walk of the triangle, by columns or by rows, takes one beat a cycle,
W = sum over r = 0 to T - 1 of ceil((T - r)/16) cycles, which is 576 at
E = 8,192. The scheduler evaluates it as (q + 1)(8q + s) with T = 16q + s
and 0 <= s < 16, and finds T by comparing E with the 128 triangle sizes.
Neither walk depends on E beyond T, since empty cells take their place in
the beats.

Counting the load start as cycle 0, the unit finds T, the number of empty
cells and the rows and columns that they shorten on cycles 1 to 3. The write
walk runs on cycles 4 to W + 3. Each of its beats reads the beat's cells,
which are consecutive in the job's LLR order, from the occasion buffer in
one read, so the occasion reads are paced by the walk and overlap it.
Descrambling takes the beat's bits from a 32-bit window of the Gold
sequence, and the beat is written into the store three cycles after its
read, the last on cycle W + 6. The read walk runs on cycles W + 7 to 2W + 6
and overlaps de-selection. Its beats go through the same packer as REG
reads, which closes the gaps at row ends, and e_k then enters the combining
buffer as in any other job. Everything after the read walk keeps the timing
of the Load durations table with R = 2W + 5. The two walks never overlap
each other, the sub-block deinterleaving walk or another job, because the
store has one port and the unit takes one job at a time.


Encoder
=======

fsl_enc is a pipeline, so consecutive jobs overlap. Its stages are payload
fetch, CRC attachment with the RNTI mask (and the 24 leading ones for DCI),
input interleaving, PC bits, the polar transform at 64 bits per cycle (G_64
within a word, then the stages across words), rate matching with bit
selection and, for UCI, the triangular coded-bit interleaver. Back-pressure on
``m_axis_enc`` stalls only the encoder.

Encoder front
-------------

fsl_enc_front takes a job with its payload and gives the codeword x of the
job's mother code as ceil(N/64) words of 64 bits, x_i in bit i mod 64 of word
i div 64, in job order. For N = 32 the single word has bits 63 to 32 zero. It
has its own fsl_construct, built for N up to 1024, and keeps the leaf maps it
writes in a cache, so that a run of jobs of one configuration is constructed
once.

.. list-table:: Encoder front stages
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Function
   * - Job register
     - Registers the job on accept.
   * - Parity
     - Aligns the message, forms the CRC parity bits and applies the RNTI mask.
   * - c vector
     - Places the parity bits after the payload.
   * - Admit
     - Looks the configuration up in the cache, starts a construction on a
       miss and pushes the job into a two-entry queue.
   * - Row read
     - Reads one cache row of 64 leaves per cycle for the job at the head of
       the queue.
   * - Leaf select
     - Maps each leaf to its bit of c.
   * - PC
     - Fills the parity-check leaves.
   * - G_64
     - Transforms the row.
   * - Accumulate
     - Applies the stages across words into one of two transform buffers.
   * - Output
     - Emits the buffer's words, one register stage with the cw handshake.

The CRC is a fixed GF(2) matrix applied to an aligned message. The payload is
reversed and shifted right by 192 - A, so that a_(A-1-i) sits at message
position i, and for DCI 24 ones sit at positions A to A + 23. Parity bit p_k
is the XOR of the positions i whose D^(i+L) mod g(D) has a one at D^(L-1-k).
A constant function evaluates these columns at elaboration for CRC6, CRC11
and CRC24C. The RNTI is XORed onto p_8 to p_23, its most significant bit on
p_8, and c is the payload with p_0 to p_(L-1) placed from bit A on. The whole
payload of up to 192 bits is handled in one cycle.

The cache has eight slots, each keyed by mode, A and E. A slot holds the leaf
map of one code as 16 rows of 64 leaves in nine 128 x 64 register files, so a
whole row is read in one cycle. A leaf is kept in 9 bits: an information flag
and ``cidx``, with ``cidx`` 1 for a PC leaf and 0 for a frozen one. The
input interleaver is already in the leaf map, since ``cidx`` names the bit of
c that an information leaf carries. fsl_construct writes eight leaves per
cycle, so seven of its words wait in a staging register and the row is
written with the eighth, or with the fourth for N = 32.

fsl_enc_cache contains two instances: fsl_construct and fsl_enc_cache_store,
which holds the slot keys, ready flags and user counts, the lookup and victim
choice, the staging register and the nine register files. fsl_construct's
start, busy, n_log, k and leaf-map write ports are wired straight to the
store, so the store can be laid out without the construction unit.

A job that matches a slot's key at the admit stage is a hit, even when that
slot is still being built. On a miss the job takes a slot that no queued job
uses (an empty one first, then in round-robin order) and starts
fsl_construct, which can start when it is idle or on its done cycle. A slot
is ready when the last leaf-map word of its code is written. That is before
the construction is done, because the encoder does not use the node schedule.
Each slot counts the jobs that use it from admit to their last row read, and
only a slot with no user is replaced. The admit stage waits when the job
misses and fsl_construct is busy or every slot is in use.

A PC leaf at u index t takes the XOR of the information bits at the earlier
indices congruent to t modulo 5. This is the five-bit cyclic register of
38.212 5.3.1.2 unrolled over a row. Within the row each PC leaf takes a fixed
XOR of the earlier leaves of its class, and across rows a carry of five
parities, cleared on a job's first row, is rotated by 64 mod 5 = 4 positions
per row. Leaves 32 to 63 of an N = 32 code are zeroed before the PC stage.

After G_64 within each word, word w of x is the XOR of the words w' of y
whose index has every bit of w set. Each transform buffer holds 16 words and
accumulates this as the rows arrive in order. Row w' loads word w' and is
XORed into every word whose index is a proper subset of w'. After a job's
last row the buffer holds x. Jobs alternate between the two buffers, and the
output emits them in job order. A job may fill a buffer whose previous job is
still being emitted. Its row w' is read only after word w' of the previous
job has been emitted, and its last row only after the previous job has been
emitted entirely. A row writes no word above its own index, so no word is
overwritten before it is emitted. Back-pressure on ``cw_ready`` therefore
stops only the output, and the rows behind it stop when they reach a word that
has not been emitted.

A reset drops every job in the front and empties the cache. ``job_ready`` is
low while ``rst`` is high, and a job can be taken on the first cycle after it.

The cycle figures below take the accept cycle as cycle 0, with M = max(1,
N/64), a front that holds no other job, fsl_construct idle and ``cw_ready``
held high. T_cons is
the construction time of the decode latency table, 151 + N/8 + L_sch. They
are measured by ``make test-enc-front``.

.. list-table:: Encoder front cycle figures
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Cycles
   * - First word, cache hit
     - M + 9
   * - First word, cache miss
     - M + N/8 + 156
   * - Accept-to-accept, one configuration back to back (hit)
     - M when M >= 5. Otherwise M and 5 alternately, so that accepts j and
       j + 2 are max(2M, M + 5) apart.
   * - Accept-to-accept, every job a new configuration (miss)
     - T_cons of the job ahead

Words leave back to back while jobs of one configuration follow each other
and M >= 5. A miss holds the jobs behind it until its slot is ready, whatever
their configuration.


Encoder job path
----------------

fsl_enc parses and checks each encode descriptor as it arrives and queues it
with its check result in a 16-entry FIFO, whose entries are the ring's queue
credits. The job at the head waits for its tick in a head register. It
compares the latest strobe, including one on the current cycle, with
``START``, refuses the job when ``START`` is behind, and otherwise holds the
strobe's cycle as the tick and counts the cycles since it. A job whose count
has passed ``LATEST_START`` is refused. A job whose count is below it asks
fsl_dma for its payload read while one of four payload slots is free, and
leaves the head when the read is issued. Each slot keeps a job's fields, its
start offset and its 192 payload bits, so every payload beat has a place when
it arrives and read data is never held. Payload beats fill the slots in issue
order, because every read uses ID 0.

Slots pass their jobs to fsl_enc_front in order, the payload masked to A bits.
A slot whose read returned an error produces ``BUS_ERROR`` on its last beat and
is dropped when it reaches the front of the slots. A slot is marked full at
the end of the cycle on which its second beat leaves the read data register,
and its job can pass or be dropped from the next cycle. The count of slots in
use falls at the end of the cycle on which the job passes or is dropped, and
the head asks for a payload read only from that registered count, so a slot
is never emptied and taken again on one cycle. At most eight jobs are between
the front end's input and their ``DONE`` record. Two FIFOs of that depth
carry each job's E, mode and tag to fsl_enc_back and its tag, start, tick and
start offset to the ``DONE`` record. The head refusal, the read error and the
registered last beat are three record sources, so records of one cycle need no
arbitration.

fsl_dma keeps the kind of every read in flight (decode descriptor, encode
descriptor or payload) in its issue-order queue and counts four beats for a
decode descriptor and two for an encode descriptor or a payload, since an
encode descriptor has no field past byte 0x1B. Payload beats go to fsl_enc
from the read data register, a cycle after their handshake. A payload read
is issued whenever the read address buffer begins the cycle with fewer than
two entries and fewer than eight reads are outstanding, without the
three-cycle spacing of descriptor reads, and blocks a descriptor read on the
same cycle. A descriptor read waits for an empty buffer (see Memory port
registers).
An encode job thus moves four beats on the read data channel, which bounds a
run whose descriptors are read while it streams to one job every four
cycles. Records are
registered in fsl_dma before the result queue, so that no input drives the
queue's register-file macro directly.

Encoder back end
----------------

fsl_enc_back takes the codeword words into a 1,024-bit fill register. When a
job's last word arrives and the stream stage is free, or later when the stream
stage frees, the whole codeword moves to the stream register through the
sub-block interleaver of 38.212 5.4.1.1, a fixed permutation per N. The fill
register then takes the next job at once, so a job's codeword enters while
the previous one streams. A 32-bit codeword is written twice into the low
word, so that N = 32 needs no special case below.

Bit selection reads the circular buffer y from an offset, N - E for
puncturing and 0 otherwise, so coded bit k is y_((k + offset) mod N). Because
N is a multiple of 64 from N = 64 on, beat b is two consecutive words of y
shifted right by the offset modulo 64, a rotate that is fixed per job. The
words advance by one per beat, modulo N/64, which gives repetition. Bits of
the last beat beyond E are cleared.

For UCI the triangular coded-bit interleaver of 38.212 5.4.1.3 is not stored.
Cell (r, c) of the triangle holds coded bit k = R_r + c, where R_r is the
first index of row r, so it is y_((R_r + offset + c) mod N). A setup pass
writes (R_r + offset) mod N for every row, one row per cycle, and finds the
row and column of coded bit E - 1. The walk then reads the triangle column by
column in segments of 16 rows that never straddle a column, each lane
selecting its bit of y directly, and an 80-bit packer turns the segments into
64-bit beats. A UCI job takes T cycles of setup and one cycle per segment.

Each beat goes into a two-entry output slice, two beat registers written and
read in turn by a write and a read pointer. The pointers count 0, 1, 3, 2, so
each bit only loads from the other or holds, and the difference of their
positions is the number of beats held. The back end may write while fewer than two are held,
which depends only on registers, and the ports show the entry under the read
pointer. ``m_axis_enc_tready`` therefore loads only the read pointer and the
last-beat register, and never the back end's stall logic. An unstalled stream
passes through with one beat held and a beat a cycle, so the slice adds no
cycle to it. Back-pressure stops only the back end, once the slice is full,
and the fill register and the front end stop behind it. The handshake of a beat with ``m_axis_enc_tlast``
is registered, and that register produces the ``DONE`` record and retires the
job from the encoder's count on the next cycle. The record's ``OBSERVED`` is
the counter minus one minus the tick, which is the counter plus the tick's
complement. fsl_sched takes the record's ``DONE_SLOT`` from the held strobe's
slot rather than from the latest strobe, because on the cycle after the
handshake the held slot counts a strobe on the handshake cycle and not one on
its own. Reset, the registered one of the block, empties the slice and
clears the last-beat register, and ``m_axis_enc_tvalid`` and the last-beat
pulse are low while it is high.

fsl_enc_back is split along this pipeline into five modules. The split adds
no register, so every cycle figure of the back end is that of the single
module.

.. list-table:: Encoder back end modules
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - fsl_enc_back_fill
     - Fill register, the job fields that wait with it, the transfer decision
       and the sub-block interleaver.
   * - fsl_enc_back_select
     - Stream register y, the bit-selection offset and mask, and the word
       pointers and rotate of the word-aligned beats.
   * - fsl_enc_back_uci
     - Triangle setup and walk, the row start table, and the 80-bit packer.
   * - fsl_enc_back_uci_read
     - The 16 lanes that read their cells of y and the segment register.
   * - fsl_enc_back_stream
     - Stream busy flag, beat counter, job tag, the output slice and the
       registered last beat.


Reference model
===============

One Python fixed-point transaction model, written from the specification,
gives payload, status, metric and every cycle figure, and generates the test
vectors. py3gpp is the named outside reference but covers only part of the
chain. Its polar encoder and decoder fix N = 2^n_max and have no PC bits, its
decoder is plain SC whatever the list size, and its rate matching and
recovery handle repetition only. The model is checked against py3gpp bit for
bit where py3gpp applies (CRC with mask, input interleaver, sub-block
interleaver, repetition rate matching, and encoding when N = 2^n_max), and
follows 38.212 directly elsewhere.

Later work, outside this design, covers list sizes 16 and 32, fast list
decoding of rate-1 and single parity check nodes, early termination,
concurrent search of several CORESETs and soft-output decoding.
