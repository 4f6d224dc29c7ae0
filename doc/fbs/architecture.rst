Monywa-FBS microarchitecture
============================

The sequencer is six units around one control unit. Fetch reads the program memory and keeps the
words that execution may need next. Exec decodes and executes them, keeps every count that decides
whether a word waits, and owns the event stream output. The discriminator turns readout results
into state bits, track matches them to pending measurements and writes the records, and result
holds the records in a FIFO until the host takes them. The register block holds configuration,
counters and interrupts. ``mpc_fbs_top`` holds the wiring and the reset synchronizer only.

.. code-block:: text

           APB                               m_axis_evt
            |                                    ^
      +-----+-----+  prog port  +-------+  head,  |
      |   regs    |------------>| fetch |  next,  |
      +-----+-----+             +---+---+  target |
            | start, stop,          |     +-------+------+
            | masks, patterns       +---->|     exec     |<---- res_pop
            +-------------------------->  |              |
                                          +--+-------^---+
                             meas, close,    |       | resolve, slot
                             cancel, abandon v       | known, lost, value
      ro_* ---> +------+  3 cycles    +------+-------+--+        +--------+
                | disc |------------->|      track      |------->| result |---> m_axis_res
                +------+              +-----------------+ record +--------+

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - prefix
     - holds
   * - ``mpc_fbs_regs``
     - ``reg_``
     - APB4 slave, CTRL, STATUS, START_PC, RECOVER_PC, TIMEOUT, program window, calibration
       table, masks and patterns, counters, interrupts, VERSION
   * - ``mpc_fbs_fetch``
     - ``fet_``
     - program memory (``mpc_ram_1p``, two 2048 x 39 macros), program counter, prefetch buffer,
       target word of a waiting control-flow word
   * - ``mpc_fbs_exec``
     - ``exe_``
     - decode and execute, loop counters, return stack, shot number, play horizon, open layer
       and its per-slot bits, slot-busy bits, qubit queue occupancy, free FIFO entries, branch
       condition, program errors, event stream output register and skid buffer
   * - ``mpc_fbs_disc``
     - ``dsc_``
     - discriminator pipeline
   * - ``mpc_fbs_track``
     - ``trk_``
     - slots, 32 qubit queues four deep, deadlines, owed cancelled records, record assembly
   * - ``mpc_fbs_result``
     - ``res_``
     - result FIFO in one 128 x 64 register file (``mpc_ram_1r1w``), result stream output

The reset synchronizer and the register-file wrapper are Monywa-PCC's cells in rtl/, and the
one-port wrapper of the program memory sits beside them for both blocks.

Unit interfaces
---------------

Every boundary is registered on at least one side. Signals that cross combinationally are named
below with the register that feeds them.

Fetch to exec
~~~~~~~~~~~~~

Fetch presents the next word in program order as the head (``fet_head_valid``,
``fet_head_word``, ``fet_head_pc``), the word after it (``fet_next_valid``, ``fet_next_word``)
and, when the head is a BRANCH, JUMP, CALL or LOOP, the first word at its target
(``fet_target_valid``, ``fet_target_word``). ``fet_head_pc`` is 12 bits wide, and a head with
pc 0x800 marks a run past the last word, whose word is meaningless. All of these come from
registers of fetch or from the output of the program memory.

Exec answers in the same cycle. ``exe_fetch_take`` says how many words it consumed from the head
in program order (1, or 2 when a BRANCH falls through and its successor issues with it). Fetch
ignores it in a cycle with a redirect. ``exe_fetch_redirect`` with ``exe_fetch_redirect_pc`` sends fetch to
a new address. With ``exe_fetch_redirect_hit`` exec also consumed ``fet_target_word`` in that
cycle, so fetch goes on at the target plus one. ``exe_fetch_run`` is low while the sequencer is stopped, and fetch then
issues no program reads, so the program port of the register block owns the memory. A START
redirects to START_PC in the cycle ``exe_fetch_run`` rises.

A redirect in cycle t without a hit must give exec the new head in cycle t + 2 at the latest
(program memory read in t + 1), which keeps a taken JUMP, CALL, RET or LOOP within two idle
stream cycles. From the third cycle in which a BRANCH waits at the head, fetch holds its
successor, its target and the word after each, so the branch resolves into either path in one
cycle and the path goes on without a gap. A branch that resolves earlier takes a redirect
without a hit.

Exec to track
~~~~~~~~~~~~~

Exec registers its commands, so track sees a command issued in cycle t in cycle t + 1:

- ``exe_meas_valid`` with ``exe_meas_qubit``, ``exe_meas_slot`` and ``exe_meas_open`` (the
  MEASURE issued inside an open layer). Track appends it at the end of t + 1, so results landing
  from t + 2 see it.
- ``exe_close_valid``: the LAST word closing the open layer issued. Track gives every measurement
  of the open layer the earliest end ``now + exe_horizon`` at t + 1.
- ``exe_cancel_valid``: the cancel beat issued. Track retires the open layer's measurements at
  the end of t + 1.
- ``exe_abandon_valid``: every pending measurement is retired at the end of t + 1.
- ``exe_start_valid``: START, every slot becomes empty.

``exe_horizon`` is the horizon register H, and ``exe_shot_id`` the current shot number, which
track writes into each record.

Track to exec
~~~~~~~~~~~~~

``trk_resolve_valid`` with ``trk_resolve_slot`` and ``trk_resolve_qubit`` marks the cycle in
which a measurement's record is written (a result, a loss or a cancelled record). It is formed in
that cycle from the discriminator's output register and track's own registers, and exec uses it
to clear the slot-busy bit and release the qubit queue place at the same clock edge at which
track updates ``trk_slot_known``, ``trk_slot_lost`` and ``trk_slot_value``. Exec reads those three
vectors from track's registers, and takes a slot as pending from its own busy bit. A result on
``ro_*`` in cycle c therefore clears busy at the end of c + 3, and a BRANCH decides in c + 4.

Result to exec
~~~~~~~~~~~~~~

``res_pop`` is high in the cycle a record is transferred on ``m_axis_res``. Exec counts free FIFO
entries: 128 after reset, less one for every MEASURE as it issues, plus one for every
``res_pop``.

Track to result
~~~~~~~~~~~~~~~

``trk_rec_valid`` and ``trk_rec_data`` are registered in track and follow ``trk_resolve_valid``
by one cycle. ``trk_rec_lost`` and ``trk_rec_cancelled`` qualify the same record for the
counters, and ``trk_unexpected`` is a registered pulse per unexpected result. Result never
refuses a record, because every record has its FIFO entry reserved.

Discriminator to track
~~~~~~~~~~~~~~~~~~~~~~

``dsc_valid``, ``dsc_qubit``, ``dsc_state``, ``dsc_i`` and ``dsc_q`` come from the
discriminator's output register, three cycles after the result was on ``ro_*``.

Registers to the units
~~~~~~~~~~~~~~~~~~~~~~

``reg_start_req``, ``reg_stop_req`` and ``reg_abandon_req`` are one-cycle pulses in the cycle
after a CTRL write completes. Exec holds a START until idle. The configuration values
(``reg_start_pc``, ``reg_recover_pc``, ``reg_timeout``, ``reg_mask``, ``reg_pattern`` and
``reg_cal``, with qubit q's ``{THRESHOLD, W_Q, W_I}`` in bits 64q + 63:64q) come from registers
and change only while idle. The program port (``reg_prog_valid``, ``reg_prog_write``,
``reg_prog_addr``, ``reg_prog_wdata``) makes one access per pulse, and a read answers with
``fet_prog_rvalid`` and ``fet_prog_rdata`` one to three cycles later.

Fetch
-----

Fetch keeps three buffer registers, with the memory output as a fourth entry, and one register
for a target word. Straight-line code runs at one word a cycle with a take of 1. The memory
address and enable come from fetch's own registers and from the program port, so no decision of
exec reaches the memory pins. A redirect without a hit therefore reads in the next cycle and
shows the new head two cycles after the redirect.

A control-flow word that has waited one cycle at the head, with the two words after it in hand,
has its target read and then the word after the target. Whichever way it goes, the path goes on
without a gap. Reading the target earlier would cost the straight-line prefetch one slot for
every jump. The head after word 2,047 carries pc 0x800 and a reserved control word, and no memory
read is made for it. While the sequencer is stopped, fetch makes no program read, and the program
port answers a read in two cycles.

Exec
----

Exec decides in one cycle what the head word does, from its own registers, the head, next and
target words, and track's slot vectors. The issue decision reads only the skid buffer, so
``m_axis_evt_tready`` only steers where a beat goes. Every count that the decision needs (busy
bits, queue occupancy, free entries, open-layer bits and counts, pending count) is updated in
the issuing cycle, and both outcomes of a MEASURE are counted ahead so that the late decision
only picks one.

The play horizon adds a header's length to the decremented horizon in one carry-save row and a
carry-select add. Each word that can issue has its own sum, and the decision only picks one, so
no adder sits behind the decision. A shot header adds to the shot number in the cycle after it
issues for the same reason.

On STOP, a program error or HALT, RUNNING drops at once, and the cancel beat goes out in the
first later cycle with room, together with the retirement command to track. The recovery path
stays RUNNING and executes nothing until its cancel beat has gone. The cycle after a START is
taken redirects fetch to START_PC and executes nothing. ``exe_fetch_take`` is 1 whenever the head
word is consumed, with or without a redirect, and 0 for a word that fails or waits.

Discriminator
-------------

A whole 16 x 16 product with its carry-propagate add did not fit a cycle at the slow corner.
Weights and I/Q are therefore split into a signed high byte and an unsigned low byte, and the
second stage registers the eight byte products. The third stage adds them to ~THRESHOLD in one
carry-save tree and one carry-propagate add at 34 bits and keeps the sign. The calibration entry
is read by ``ro_qubit`` into the input register.

Track
-----

Each qubit queue holds four entries of valid, open and slot bits, shifted so that the head slot
is a register, and four 32-bit stamps that stay in place behind a 2-bit head pointer. A stamp
holds the earliest end e and is overwritten with b in the cycle after its entry becomes the head,
when b is the later. Expiry is registered a cycle ahead against the limit now + 1 - TIMEOUT and
stays set. The limit is added in two 16-bit halves over two cycles, so TIMEOUT must be steady
for three cycles before a measurement arrives, which holds because it changes only while idle.

Landing takes the discriminator's output register, the qubit's head slot and a slot decode, and
writes the slot vectors in the same cycle. Owed cancelled records are picked from registers: a
cycle with a retirement holds the pick back for one cycle, and from then on the lowest owed slot
is ready in a register. The record is assembled in a register one cycle after its resolve.

Result
------

The FIFO of 128 records is one 128 x 64 register file with an output register and two spare
stages behind it. A read is issued only when its data is sure of a free stage, so the read enable
never depends on ``m_axis_res_tready``. A record reaches the port four cycles after it is written
(the cycle of ``trk_resolve_valid``), and records leave at one a cycle.

Registers
---------

The register block decides a refusal in the setup phase of a transfer. A setup in the cycle in
which a START request is taken is refused as well, because its write would land while the
sequencer runs. PROG_DATA0 reads wait two to four cycles for the program port.
