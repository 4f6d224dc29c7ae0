Monywa-FBS interface specification
==================================

Monywa-FBS is a readout and feedback sequencer. It runs a program from its own memory and sends
the schedule stream of Monywa-PCC beat for beat. It turns the readout chain's integrated I/Q value
of each measured qubit into a state bit with a calibrated linear discriminator, and it branches
on those bits, so that a circuit can act on a mid-circuit measurement (active reset, feed-forward,
repeat-until-success). One result record per measurement is streamed to the host. This document
specifies everything that is seen at the ports and registers.

Qubits 0 to 31 are the qubits driven by XY channels 0 to 31 of Monywa-PCC. How readout channels
multiplex qubits is the readout chain's business, and the sequencer sees only per-qubit results.

Clock and reset
---------------

The block has one clock, ``clk``, the 450 MHz clock of Monywa-PCC. One cycle is the schedule's
time step, and every input is sampled and every output changes on the rising edge of ``clk``.

``rst_n`` is active low and asserted asynchronously. Its release is synchronized inside the
block, and the internal reset ends on the second rising edge of ``clk`` after ``rst_n`` rises.
While the internal reset is asserted ``m_axis_evt_tvalid``, ``m_axis_res_tvalid``, ``pready``
and ``irq`` are low, results on ``ro_*`` are ignored, and every register, slot, queue, counter
and the result FIFO return to their reset state. The program memory and the calibration table
keep their contents only in the sense that nothing clears them: the program memory is not reset,
and the calibration table, masks and patterns reset to zero. After reset the sequencer is idle.

``pready`` is still low in the first cycle after the internal reset ends and rises in the next.
An APB transfer started in reset therefore completes in the second cycle after the internal reset
ends.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``pstrb``
     - in
     - 4
     - APB write byte strobes
   * - ``pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - APB error
   * - ``m_axis_evt_tvalid``
     - out
     - 1
     - event beat valid
   * - ``m_axis_evt_tready``
     - in
     - 1
     - event beat ready
   * - ``m_axis_evt_tdata``
     - out
     - 64
     - one event in Monywa-PCC's schedule format
   * - ``m_axis_evt_tlast``
     - out
     - 1
     - last beat of a layer
   * - ``ro_valid``
     - in
     - 1
     - a readout result is present, at most one a cycle, no back-pressure
   * - ``ro_qubit``
     - in
     - 5
     - qubit of the result
   * - ``ro_i``, ``ro_q``
     - in
     - 16
     - integrated I and Q, two's complement
   * - ``m_axis_res_tvalid``
     - out
     - 1
     - result record valid
   * - ``m_axis_res_tready``
     - in
     - 1
     - result record ready
   * - ``m_axis_res_tdata``
     - out
     - 64
     - one result record
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high

Both streams follow AXI4-Stream. A beat is transferred in a cycle in which its ``tvalid`` and
``tready`` are both high. Once ``tvalid`` is high, the beat holds until it is transferred.

Program
-------

The program memory holds 2,048 words of 65 bits. Bits 63:0 are the payload and bit 64 is LAST.
Bits 63:62 give the kind of the payload.

.. list-table::
   :header-rows: 1

   * - kind
     - word
     - sent as
   * - 0
     - pulse
     - the payload, ``tlast`` = LAST
   * - 1
     - layer header
     - the payload, ``tlast`` = LAST
   * - 2
     - shot header
     - the payload with bits 15:0 replaced by the shot number, ``tlast`` = LAST
   * - 3
     - control word
     - never sent

Words 0 to 2 are stream words. Their fields and rules are Monywa-PCC's, and the sequencer sends
them without checking them. The shot number is 0 after START and counts the shot headers sent
since START, modulo 2^16, so the first shot header of a run carries 0.

The program runs from START_PC. Words execute in address order except where a control word
transfers control. Running past word 2,047 is a program error.

Control words
~~~~~~~~~~~~~

A control word has kind 3 in bits 63:62 and an opcode in bits 61:58. Every field sits at a fixed
place, and a word uses only the fields that the table lists for its opcode and, for BRANCH, its
mode. Every other bit, LAST included, must be 0.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - used by
   * - opcode
     - 61:58
     - every word
   * - mode
     - 57:56
     - BRANCH: 0 BIT, 1 PARITY, 2 MATCH (3 is reserved)
   * - value v
     - 55
     - BRANCH in modes BIT and PARITY
   * - counter c
     - 53:52
     - SETCNT, LOOP
   * - mask m
     - 50:48
     - BRANCH in modes PARITY and MATCH
   * - slot s
     - 45:40
     - MEASURE, BRANCH in mode BIT
   * - qubit q
     - 36:32
     - MEASURE
   * - count n
     - 23:0
     - SETCNT
   * - target
     - 10:0
     - BRANCH, JUMP, CALL, LOOP

.. list-table::
   :header-rows: 1

   * - opcode
     - word
     - action
   * - 1
     - MEASURE q, s
     - expect one result of qubit q into slot s (see Measurements)
   * - 2
     - BRANCH mode, target
     - wait until every slot it reads is known, then jump to target if the condition holds
   * - 3
     - JUMP target
     - jump
   * - 4
     - CALL target
     - push the address of the next word and jump
   * - 5
     - RET
     - pop an address and jump to it
   * - 6
     - SETCNT c, n
     - load loop counter c with n
   * - 7
     - LOOP c, target
     - if counter c is not zero, decrement it and jump, otherwise go on
   * - 8
     - WAIT
     - wait until no measurement is pending
   * - 9
     - HALT
     - wait until no measurement is pending, then stop and set DONE

Opcodes 0 and 10 to 15 are reserved. The return stack holds four addresses, and the four loop
counters are 24 bits wide. SETCNT c, n followed by a body ending in LOOP c back to the body
runs the body n + 1 times.

A BRANCH reads a set of slots and a condition:

.. list-table::
   :header-rows: 1

   * - mode
     - slots read
     - jumps when
   * - BIT
     - slot s
     - the value of slot s equals v
   * - PARITY
     - the slots set in MASK[m]
     - the XOR of their values equals v
   * - MATCH
     - the slots set in MASK[m]
     - the values under MASK[m] equal PATTERN[m] under MASK[m]

With an empty mask a PARITY reads as 0 and a MATCH holds.

Shots and layers
~~~~~~~~~~~~~~~~

A shot header waits until no measurement is pending before it is sent. This barrier puts every
pending measurement in the current shot, so a record carries the shot number of its own shot.

The sequencer tracks the open layer in program order. A layer header without LAST opens it, and
the next stream word with LAST closes it. The layer counts as closed when that word issues, even
while the beat still waits in the output register. A measurement issued while a layer is open
belongs to that layer. A layer header without LAST that issues while a layer is open leaves
that layer open, with its measurements.

Whenever the sequencer stops inside an open layer (STOP, a program error, the recovery path or a
HALT), it sends one cancel beat: kind 3 with every other payload bit 0
(``tdata`` = 0xC000000000000000) and ``tlast`` set. Monywa-PCC takes the beat as a format error,
discards the open layer, aborts its shot and drops beats up to the next shot header, so a
half-sent layer never plays. Code at START_PC and RECOVER_PC must therefore begin a new shot
with a shot header before its first layer. The cancel retires every measurement of the open
layer as cancelled (see Retirement). When no layer is open, no cancel beat is sent.

Measurements
------------

Sixty-four slots each hold a state (empty, pending, known or lost) and a value bit. Every slot is
empty after reset and after START. A known slot holds the discriminated state, and a lost slot
reads as lost until it is measured again.

A measurement is pending from the cycle its MEASURE issues through the cycle in which its record
is written. While pending it holds its slot, one place in its qubit's queue (four deep) and one
entry of the result FIFO (128 entries). The FIFO entry is held until the record has been
transferred on the result stream. MEASURE q, s waits while slot s is pending, while qubit q has
four pending measurements or while all 128 FIFO entries are held. The program puts MEASURE
before the LAST word of the layer that holds the readout pulse, so the expectation exists before
the result can return.

Landing
~~~~~~~

A result on ``ro_*`` in cycle c lands in cycle c + 3. It is matched against the measurements
whose MEASURE issued in cycle c + 1 or earlier, and lands in the oldest pending measurement of
its qubit. The slot becomes known with the discriminated state, and a result record is written.
A result for a qubit with no such measurement is unexpected: it is dropped, the UNEXPECTED
counter increments and the UNEXPECTED interrupt bit sets.

Timeout and loss
~~~~~~~~~~~~~~~~

The sequencer keeps a play horizon H, a lower bound on the cycles until every layer sent so far
has ended, because Monywa-PCC plays layers in order and at best back to back. H is 0 after
reset and is never cleared by START, STOP or a recovery. In every cycle H decreases by 1 unless
it is 0, and a layer header that issues in that cycle adds its length (bits 15:0). H saturates at
2^24 - 1.

When the LAST word that closes a layer issues in cycle t, each measurement of that layer gets the
earliest end e = t + 1 + H(t + 1), where H(t + 1) already holds the update of cycle t. A
measurement issued outside a layer gets e when it issues by the same rule. A measurement whose
layer is still open has no earliest end and never times out.

A measurement becomes the head of its qubit in the first cycle in which no older measurement of
its qubit is still queued. A cancelled measurement, however, leaves its queue when it is retired,
so one whose record is still owed does not hold back the head. The head's deadline is
D = max(e, b) + TIMEOUT, where b is the cycle in which it became the head. It expires in every
cycle X >= D in which it is still pending. In each cycle in which no result lands and no
cancelled record is owed, the expired head measurement of the lowest-numbered qubit is lost: its
slot becomes lost, a record with the lost flag is written, the LOST counter increments and the
LOST interrupt bit sets. A loss therefore may wait behind results and cancelled records, and at
most one record is written per cycle.

When a result lands on a measurement in the cycle in which that measurement would be lost, the
result wins and no loss occurs. TIMEOUT = 0 turns loss detection off. Deadlines compare modulo
2^32, so max(e, b) - b plus TIMEOUT must stay below 2^31 cycles.

TIMEOUT must cover the longest delay that Monywa-PCC can add after a layer's earliest end plus
the readout chain's latency. That delay adds up over every layer queued ahead of the readout
layer (up to eight descriptors), each of which can take DEFER_MAX + 1 evaluations COOLDOWN apart,
its wake lead and an underrun. A result later than that is not recognized as late: it lands in the next pending
measurement of its qubit, which can belong to a later shot, or it counts as unexpected.

Loss covers the cases in which Monywa-PCC never plays a readout pulse, such as a layer aborted for
its budget, a trip or a flush. The sequencer does not see those aborts and learns of them only by
the timeout.

Retirement
~~~~~~~~~~

A cancel beat that issues in cycle t retires the measurements of the open layer that are still
pending at the end of cycle t + 1. A result that lands in cycle t + 1 or earlier still lands on
them. The retired measurements leave their qubits' queues at once (they are always the
youngest), their slots become lost, and they catch no later result. Each is owed a record with
the lost and cancelled flags. In cycle t + 2 no cancelled record and no loss is written, and from
cycle t + 3 the owed records are written one a cycle in ascending slot order, in cycles in which
no result lands. Each measurement stays pending until its own record is written.

ABANDON retires every pending measurement in the same way, within four cycles of the write, and
its records follow with the same cycle of delay. A result that lands before the retirement still
lands.

Records
~~~~~~~

Exactly one record is written for every measurement, and records leave on the result stream in
the order they were written. A record holds:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 63
     - LOST: the measurement was lost or cancelled
   * - 62
     - CANCELLED: the measurement was cancelled
   * - 61
     - STATE: the discriminated state
   * - 60:56
     - qubit
   * - 55:50
     - slot
   * - 49:48
     - zero
   * - 47:32
     - shot number of the measurement
   * - 31:16
     - I
   * - 15:0
     - Q

Lost and cancelled records carry STATE, I and Q as zero. The shot number of a measurement is the
one its shot header carried, and 0 for a measurement issued before the first shot header after
START.

Discriminator
-------------

For a result of qubit q, P = W_I[q] x I + W_Q[q] x Q, with I, Q, W_I and W_Q signed 16-bit values.
The state is 1 when P > THRESHOLD[q] (a signed 32-bit value), compared exactly at full width, and
0 otherwise. The calibration in force when the result is on ``ro_*`` applies, and it can change
only while the sequencer is idle.

Branches and recovery
---------------------

A BRANCH is decided from the slots it reads, in this order:

1. a slot pending from the open layer: program error (cause 3),
2. any slot pending: the branch waits,
3. any slot empty: program error (cause 2),
4. any slot lost: the recovery path,
5. otherwise the condition decides between the target and the next word.

The recovery path cancels an open layer, sets the LOST interrupt bit, empties the return stack
and continues at RECOVER_PC. Loop counters and the shot number are kept.

Run control
-----------

The sequencer is running from START until it stops, and stopped otherwise. It is idle when it is
stopped and no measurement is pending.

- START takes effect once the sequencer is idle. A START written while idle takes effect in the
  cycle after the write's access phase. A START written while stopped with measurements pending
  is held (STATUS.START_PENDING) and takes effect in the first idle cycle. A START written
  while running is ignored. START empties every slot, clears the shot number, the loop counters,
  the return stack, STATUS.ERROR and STATUS.DONE, and runs from START_PC.
- STOP written while running cancels an open layer, stops execution and leaves pending
  measurements to resolve. STOP also clears a held START. When START and STOP are written
  together, STOP wins and the START is ignored.
- ABANDON written while stopped retires every pending measurement as cancelled. It is ignored
  while running. ABANDON and START written together retire first and then hold the START until
  idle.
- HALT waits until no measurement is pending, then cancels an open layer, stops, sets STATUS.DONE
  and the DONE interrupt bit. A HALT that waits stops in the cycle after the last record is
  written.

A word that is waiting when STOP arrives does not execute. Beats already issued still leave on the
stream after the sequencer has stopped. The sequencer counts as stopped once STOP has taken
effect, even while its cancel beat still waits for room in the output register, and the first
beat of a START taken then follows the cancel beat.

After a trip of Monywa-PCC its queued layers are held until software clears the trip, so results
of measurements behind them do not come. Software recovers in this order: STOP the sequencer,
FLUSH Monywa-PCC, ABANDON the pending measurements, clear the trip, START. A readout that was
playing when the trip came may still return results, and the readout chain decides whether a cut
readout returns one. ABANDON must therefore wait for the readout chain's latency after the trip,
because a result that comes after ABANDON lands in a measurement of the next run.

Program errors
~~~~~~~~~~~~~~

A program error stops the sequencer, cancels an open layer, records the word's address in
ERROR_PC and the cause in ERROR_CAUSE, sets STATUS.ERROR and the ERROR interrupt bit. The word
that fails does not execute.

.. list-table::
   :header-rows: 1

   * - cause
     - name
     - case
   * - 1
     - RESERVED
     - a reserved opcode or branch mode, or a control word with a nonzero bit outside its fields
       (LAST included)
   * - 2
     - EMPTY_SLOT
     - a BRANCH reads an empty slot
   * - 3
     - OPEN_WAIT
     - a wait that only a measurement of the open layer could end: MEASURE on a slot pending from
       the open layer, MEASURE on a qubit whose four pending measurements are all from the open
       layer, a BRANCH reading a slot pending from the open layer, and WAIT, HALT or a shot header
       while a measurement of the open layer is pending
   * - 4
     - STACK_OVERFLOW
     - CALL with four addresses on the return stack
   * - 5
     - STACK_UNDERFLOW
     - RET with an empty return stack
   * - 6
     - PC_OVERRUN
     - execution goes on past word 2,047 (ERROR_PC reads 0x800)

Throughput and latency
----------------------

A word issues when the sequencer executes it. A stream word that issues in cycle t is valid on
``m_axis_evt_*`` from cycle t + 1 when the output register is free. The output register has a
skid buffer of one beat, so a word can issue while ``m_axis_evt_tready`` is low and the register
is occupied, and the sequencer waits while both hold a beat.

- Stream words of straight-line code issue one a cycle while ``m_axis_evt_tready`` is high.
- A control word that does not wait takes one cycle.
- A taken JUMP, CALL, RET or LOOP leaves at most two idle cycles between the beat before it and
  the first beat at its target, when the words on both sides are stream words and
  ``m_axis_evt_tready`` is high.
- Feedback: from the cycle a result is on ``ro_*`` to the cycle the first word of the branch's
  chosen path is valid on ``m_axis_evt_*`` takes at most 8 cycles, when that result is the last
  one the branch waits for, the chosen path starts with a stream word and ``m_axis_evt_tready``
  is high. The design takes 5 cycles:

  .. list-table::
     :header-rows: 1

     * - cycle
       - step
     * - c
       - result on ``ro_*``
     * - c + 1
       - input register with the calibration of the qubit
     * - c + 2
       - the two products
     * - c + 3
       - sum and sign in the discriminator's output register, landing in the slot
     * - c + 4
       - slot registers updated, condition evaluated and the chosen word loaded into the output
         register
     * - c + 5
       - the chosen word valid on ``m_axis_evt_*``

- One result a cycle is taken with no loss.
- A host that stops reading records stalls the program at its next MEASURE once all 128 FIFO
  entries are held, and a stream that stops taking beats stalls it at its next stream word. No
  record or beat is ever dropped.

Registers
---------

The APB4 slave has zero wait states from the second cycle after the internal reset ends, except
that a read of PROG_DATA0 waits for the program memory, with one to four wait states. Addresses are
byte addresses of 32-bit registers. An access to an address that is not in the map completes with
``pslverr`` high, reads zero and writes nothing. Writes to read-only registers are ignored without
error. ``pstrb`` selects the bytes that a write changes, and ``pprot`` is ignored. Bits not named
read zero. A read returns the value that the register holds in the read's setup cycle.

Configuration registers (C in the table) can be written only while the sequencer is idle. A
configuration write is taken from the first cycle in which STATUS.IDLE reads 1 and refused before
it, and it is refused as well in the cycle in which a START takes effect. The setup cycle of the
transfer decides, and a refused write completes with ``pslverr`` high and changes nothing. Any
access to PROG_DATA0 to PROG_DATA2 while the sequencer is not idle also completes with ``pslverr``
high, and a refused read returns zero.

.. list-table::
   :header-rows: 1
   :widths: 14 20 8 6 12 40

   * - address
     - name
     - access
     - C
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     -
     - 0x4D464253
     -
   * - 0x004
     - VERSION
     - RO
     -
     - 0x00010000
     - 15:0 MINOR, 31:16 MAJOR
   * - 0x008
     - CTRL
     - WO
     -
     -
     - 0 START, 1 STOP, 2 ABANDON (write 1, read 0)
   * - 0x00C
     - STATUS
     - RO
     -
     - 0x1
     - 0 IDLE, 1 RUNNING, 2 WAITING, 3 ERROR, 4 DONE, 5 START_PENDING, 14:8 pending measurements
   * - 0x010
     - START_PC
     - RW
     - C
     - 0
     - 10:0
   * - 0x014
     - RECOVER_PC
     - RW
     - C
     - 0
     - 10:0
   * - 0x018
     - TIMEOUT
     - RW
     - C
     - 0
     - 29:0 cycles, 0 turns loss detection off
   * - 0x01C
     - IRQ_STATUS
     - W1C
     -
     - 0
     - 0 DONE, 1 LOST, 2 UNEXPECTED, 3 ERROR
   * - 0x020
     - IRQ_ENABLE
     - RW
     -
     - 0
     - same bits as IRQ_STATUS
   * - 0x024
     - ERROR_PC
     - RO
     -
     - 0
     - 11:0 address of the failing word
   * - 0x028
     - ERROR_CAUSE
     - RO
     -
     - 0
     - 2:0 cause of the last program error
   * - 0x030
     - PROG_ADDR
     - RW
     - C
     - 0
     - 10:0 word address of the program window
   * - 0x034
     - PROG_DATA0
     - RW
     - C
     - 0
     - word bits 31:0
   * - 0x038
     - PROG_DATA1
     - RW
     - C
     - 0
     - word bits 63:32
   * - 0x03C
     - PROG_DATA2
     - RW
     - C
     - 0
     - 0 LAST (word bit 64)
   * - 0x040
     - SHOTS
     - RW
     -
     - 0
     - counter of shot headers issued
   * - 0x044
     - RECORDS
     - RW
     -
     - 0
     - counter of records written
   * - 0x048
     - LOST
     - RW
     -
     - 0
     - counter of measurements lost by timeout
   * - 0x04C
     - CANCELLED
     - RW
     -
     - 0
     - counter of measurements cancelled
   * - 0x050
     - UNEXPECTED
     - RW
     -
     - 0
     - counter of unexpected results
   * - 0x054
     - BRANCH_WAIT
     - RW
     -
     - 0
     - counter of cycles in which a BRANCH waits for a pending slot
   * - 0x058
     - STREAM_STALL
     - RW
     -
     - 0
     - counter of cycles with ``m_axis_evt_tvalid`` high and ``m_axis_evt_tready`` low
   * - 0x100 + 8m
     - MASK_LO[m]
     - RW
     - C
     - 0
     - mask m bits 31:0, m = 0 to 7
   * - 0x104 + 8m
     - MASK_HI[m]
     - RW
     - C
     - 0
     - mask m bits 63:32
   * - 0x140 + 8m
     - PATTERN_LO[m]
     - RW
     - C
     - 0
     - pattern m bits 31:0
   * - 0x144 + 8m
     - PATTERN_HI[m]
     - RW
     - C
     - 0
     - pattern m bits 63:32
   * - 0x200 + 8q
     - CAL_WEIGHT[q]
     - RW
     - C
     - 0
     - 15:0 W_I, 31:16 W_Q of qubit q, q = 0 to 31
   * - 0x204 + 8q
     - CAL_THRESHOLD[q]
     - RW
     - C
     - 0
     - THRESHOLD of qubit q

Program window
~~~~~~~~~~~~~~

PROG_DATA0 to PROG_DATA2 hold one program word. A write of PROG_DATA2 writes the word formed by
PROG_DATA2 bit 0, PROG_DATA1 and PROG_DATA0 into the program memory at PROG_ADDR and then
increments PROG_ADDR. A read of PROG_DATA0 reads the word at PROG_ADDR from the program memory,
with wait states, returns its bits 31:0 and loads the whole word into PROG_DATA0 to PROG_DATA2. A
read of PROG_DATA2 then increments PROG_ADDR. PROG_ADDR wraps from 2,047 to 0. A program is
therefore loaded by writing PROG_ADDR once and then three data words per program word, and read
back by reading the three data words in order. The memory takes the word in the cycle after the
access phase of the PROG_DATA2 write, and a reset asserted in that cycle loses it.

Counters
~~~~~~~~

Counters are 32 bits and saturate at 2^32 - 1. A counter holds its event from the second cycle
after it. The event is the cycle in which a shot header issues (SHOTS), a record is written
(RECORDS, LOST, CANCELLED) or an unexpected result lands (UNEXPECTED), and each cycle that
BRANCH_WAIT or STREAM_STALL counts. A write of any value clears a counter, whatever its byte
strobes. An event in the cycle of the write's access phase or in the cycle before it is counted
after the clear, so the counter then reads 1.

Interrupts
~~~~~~~~~~

``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. A hardware event sets its
IRQ_STATUS bit, and writing 1 clears it. DONE sets when a HALT stops the sequencer, LOST on every
loss by timeout and on every entry to the recovery path, UNEXPECTED on every unexpected result and
ERROR on every program error. The bit is set from the second cycle after its event, and ``irq``
is high from that cycle when the bit is enabled. An event in the cycle of the clearing write's
access phase or in the cycle before it leaves the bit set.

STATUS
~~~~~~

IDLE is set when the sequencer is idle and RUNNING while it runs. WAITING is set while it runs
and the word to execute waits (for a measurement, the shot barrier, a free slot, queue place or
FIFO entry, or room in the output register). ERROR is set by a program error and DONE by a HALT,
and both clear at START. START_PENDING is set while a START is held. Bits 14:8 count the pending
measurements, 0 to 64.

STATUS shows each event from the cycle after it. The events are a START being held or taking
effect, the sequencer stopping, a word starting or ending a wait, a program error, a MEASURE
issuing and a record being written.

Resources that requests can meet on
-----------------------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a result landing and the expiry of the same measurement
     - the result lands, no loss
   * - a result landing, an owed cancelled record and a loss in one cycle
     - the result's record is written; the cancelled record and the loss wait
   * - several expired heads
     - the lowest-numbered qubit first, one a cycle
   * - a result landing on a measurement of the open layer up to the cycle after its cancel
       beat issues
     - the result lands and its record is a result record
   * - a result landing later for a qubit whose open-layer measurements were cancelled
     - the cancelled measurements catch nothing, so the result goes to an older pending
       measurement of its qubit or is unexpected
   * - a MEASURE and the record of the slot's previous measurement in one cycle
     - the MEASURE waits, because the slot is pending until that record is written
   * - a record written and the record transfer that frees a FIFO entry, against a MEASURE
     - the MEASURE sees the entry free in the cycle after the transfer
   * - START and STOP in one write
     - STOP wins, the START is ignored
   * - ABANDON and START in one write while stopped
     - ABANDON first, then START once idle
   * - a counter write and its increment
     - cleared, then incremented (reads 1)
   * - IRQ_STATUS write 1 and the bit's hardware set
     - the bit stays set
   * - APB access to the program window against execution
     - refused with ``pslverr`` unless idle, so the program never changes while it runs
