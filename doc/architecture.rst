Monywa-PCC microarchitecture
============================

The block is split into a word side and a bit side. The word side (estimator, thermal model,
admission) does all arithmetic. The bit side (playback, wake scheduler, trip) acts only on
one-bit flags, as the controller in "Performance analysis of RISC-V cores for PLC" (section
2.2) keeps fast single-bit decisions apart from word arithmetic. The only flags that cross from
the word side to playback and wake are the per-descriptor admit and discard bits. The only flags
that cross back are the started, ended and freed pulses of playback.

.. code-block:: text

   APB ─► mpc_regs ─► status, counters, irq
                       ├─ mpc_shadow ─► active parameters
                       └─ mpc_log (128 x 128 bits in two 128 x 64 RAMs)
   AXIS ─► mpc_intake ─┬─► mpc_layer_queue (512 events in 4 banks)
                       ├─► mpc_estimator ─► layer records ─► mpc_admission ─► admit/discard bits
                       └─► close tokens ─► mpc_playback, mpc_wake                      │
   mpc_thermal ─► M, D, publish, bias deposits ─► mpc_admission ─► layer-end deposits ─┘
   mpc_layer_queue ─► mpc_playback ─► issue lanes
   mpc_wake ─► power state ─► mpc_trip ─► gen_power_en, gen_drive_en

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - prefix
     - job
   * - ``mpc_top``
     -
     - instances and wiring only
   * - ``mpc_regs``
     - ``reg_``
     - APB4 slave, address decode, read-back, STATUS, counters, interrupt, TIME
   * - ``mpc_shadow``
     - ``reg_``
     - shadow and active copies of the shadowed registers, commit requests and the two group
       copies (instantiated in ``mpc_regs``)
   * - ``mpc_log``
     - ``log_``
     - merges log events, timestamps them, stores them, read-out
   * - ``mpc_intake``
     - ``int_``
     - parses beats, checks format, allocates descriptors, writes the queue, feeds the estimator,
       closes layers, drops aborted shots, holds beats for the estimate copy of a commit
   * - ``mpc_layer_queue``
     - ``que_``
     - four banks of 128 x 64 (1R1W), event n in bank n mod 4 at address (n / 4) mod 128
   * - ``mpc_estimator``
     - ``est_``
     - per-pulse energy at four stages, layer accumulators, bias estimate, lifetime totals
   * - ``mpc_thermal``
     - ``thm_``
     - window deposits, filters every 64 cycles, second section, trim, pending deposits
   * - ``mpc_admission``
     - ``adm_``
     - records, projection, admit, defer, abort, log entries, decision group copy
   * - ``mpc_owed``
     - ``own_``
     - owed pulse energy OE and owed bias OB per stage, layer-end deposits (instantiated in
       ``mpc_admission``)
   * - ``mpc_playback``
     - ``pb_``
     - layer start, prefetch, four issue lanes, back-to-back layers, underrun count
   * - ``mpc_wake``
     - ``wak_``
     - wake planning, rate limiter, power state, readiness
   * - ``mpc_trip``
     - ``trp_``
     - synchronizers, over-limit bits, trip state, output gate and output registers

Wrappers hide the technology: ``mpc_ram_1r1w`` is a behavioral model in simulation and the
``fakeregfile_128x64`` macro in the flow (define ``MPC_RAM_MACRO``), ``mpc_sync2`` is the two-flop
synchronizer and ``mpc_reset_sync`` the reset synchronizer. No clock gates are used. The shared
saturating adder ``mpc_sat_add`` serves the estimator's accumulators. Round-to-nearest-even
narrowing is pipelined inside the estimator and the thermal model, because each splits it over
stages differently.

Descriptors
-----------

A layer holds one of eight descriptors from its header to its end. Descriptors are allocated in
stream order by the intake (0, 1, ..., 7, 0, ...) and freed in the same order by playback, when
a layer ends or when a discarded layer reaches the head. The descriptor index names the layer
between units, and each unit keeps its own per-descriptor fields. Every opened descriptor is
closed exactly once and freed exactly once. The intake counts free descriptors from
``pb_free_valid``.

Event entries live in a circular store of 512 entries with 10-bit pointers (one wrap bit). The
intake writes pulses only, in stream order. Playback reads them and moves the free pointer
``pb_que_rd_ptr`` past each layer's entries, also for discarded layers.

Inter-unit signals
------------------

Pulses last one cycle. Levels are registered. Every unit treats ``rst_n`` as the synchronized
reset.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``int_que_wr_*``
     - write of pulse beat ``int_que_wr_data`` at event index ``int_que_wr_idx`` (mod 512)
   * - ``int_open_valid``, ``int_open_desc``
     - a layer header was accepted and the descriptor allocated. ``int_cur_seq`` holds the
       layer's shot sequence number in the same cycle.
   * - ``int_close_*``
     - the layer is closed: base pointer of its first entry, pulse count, length, used channel
       mask, and ``int_close_discard`` for a layer closed by a format error, an abort or a flush.
       It comes no earlier than the cycle of its last queue write.
   * - ``int_est_*``
     - token stream to the estimator, at most one per cycle: one pulse token per written pulse,
       then one close token (``int_est_close``) per descriptor with length, distinct channel
       counts per class, the counts per class of those channels that the previous layer also
       uses, the previous layer's length, shot sequence number, tag, shot id and discard flag.
       A shared channel is counted when the layer first uses it, against the used mask of the
       previous layer, which is replaced when a layer closes and cleared by reset.
   * - ``int_cur_seq``
     - internal sequence number of the intake's current shot. It advances at the first layer
       header of each shot, so shots without layers take no number and at most nine numbers are
       live. An abort matches the intake's shot only once that shot has a layer.
   * - ``reg_est_commit_req``, ``reg_dec_commit_req``
     - a commit was requested and the copy of its estimate group (decision group) is still to
       be made. Both rise in the cycle after the CTRL write and each falls after its own copy.
   * - ``int_commit_go``
     - the estimate group is copied at the end of this cycle. The intake raises it for one
       cycle outside a layer, with its own pipeline empty and ``est_idle`` high, and accepts no
       beat in that cycle.
   * - ``adm_commit_go``
     - the decision group is copied at the end of this cycle. Admission raises it for one cycle
       while ``reg_dec_commit_req`` is high and no evaluation is under way.
   * - ``est_rec_*``
     - a complete layer record, in stream order: pulse energy, full bias estimate G and kept
       bias estimate GK per stage, the reach LEAD + V + 24 and the close token's fields
   * - ``est_idle``
     - no token is in the estimator and none is at its input
   * - ``adm_admit[d]``, ``adm_discard[d]``
     - decision bits, set by admission and cleared when ``pb_free`` frees d. Never both high. A
       discard clears a set admit bit in the same cycle. A flush or abort sets the discard bit of
       every layer it reaches in the next cycle, also of a layer whose record has not arrived or
       that is still open.
   * - ``adm_abort_valid``, ``adm_abort_seq``
     - abort of the shot with that sequence number. The intake closes its open layer as
       discarded and drops up to the next shot header if it is still in that shot.
   * - ``adm_charge_valid``, ``adm_charge_desc``, ``adm_charge_bias``
     - the bias estimate charged to a layer, in the cycle in which ``mpc_owed`` adds it to CAP. The
       admit bit rises in the next cycle, unless a discard in this cycle wins over the admit, and
       the charge stays in OB as any discarded layer's bias does.
   * - ``adm_dep_valid``, ``adm_dep_pulse``
     - a layer's pulse energy, sent in the cycle after its ``pb_end``. In that cycle it is still in
       O. From the next cycle on it is in D and no longer in O. ``adm_dep_pulse`` is zero in every
       other cycle, so the thermal model adds it without a select, and ``adm_dep_valid`` is kept
       for the checkers and the testbench.
   * - ``thm_model``, ``thm_pend``, ``thm_publish``
     - M and D, registered and changing together. ``thm_publish`` marks the first cycle of a new
       M.
   * - ``thm_bias_valid``, ``thm_bias_dep``
     - bias_w of a closed window. In that cycle it is still owed. From the next cycle on it is in
       D, and it leaves OB two cycles after that, the latest the specification allows.
   * - ``pb_start_valid``, ``pb_start_desc``
     - cycle T of the layer, the cycle in which its offset-0 pulses leave the lanes
   * - ``pb_end_valid``, ``pb_end_desc``, ``pb_end_stopped``
     - the last cycle of the layer (T + length - 1), or the cycle in which a trip stopped it. For
       a layer of length 1 it comes in the same cycle as its start.
   * - ``pb_free_valid``, ``pb_free_desc``
     - the descriptor is freed, in order, at or after its end, or when a discarded layer is
       retired at the head
   * - ``pb_running``, ``pb_run_desc``, ``pb_remain``
     - a layer is running, its descriptor, and the cycles left after this one
   * - ``pb_head_desc``
     - the oldest allocated descriptor that has not started
   * - ``wak_power``
     - registered power state. ``mpc_trip`` registers ``wak_power & ~trp_gate`` onto
       ``gen_power_en``.
   * - ``wak_ready[d]``
     - high in cycle c only if every channel that d uses has had ``gen_power_en`` high in every
       cycle from c - LEAD to c, and will stay high until d ends unless a trip gates it
   * - ``trp_active``, ``trp_gate``
     - trip state and the channels it gates
   * - ``trp_set``
     - the trip state was set in this cycle (aborts the running shot, logs the trip)
   * - ``reg_flush``, ``reg_trip_clear``, ``reg_log_pop``
     - one-cycle requests from register writes. On ``reg_flush`` playback cancels every decided
       layer whose T is still ahead and starts none in that cycle, and admission discards every
       layer that has not started by then. Playback decides a start four cycles before T, so a
       registered discard alone would come too late for a layer due in the next cycle.

Pipelines
---------

Estimator
~~~~~~~~~

The estimator takes one token per cycle and has a fixed latency of 11 cycles from a close token
to its record. ``|a|^2`` is formed first from the signed amplitude, then the partial products
with the duration, whose sum takes two stages with the carry held between them. The products of
that 47-bit value with the low 16 bits of the coefficient are built from 8 x 8 pieces packed into
rows, while the top two coefficient bits are shift-adds. The 64-bit product sum is spread over
three stages, followed by the shift with guard and sticky bits, the rounding increment in two
halves with saturation, and the 48-bit saturating accumulate. No pipeline stage holds more than
one 16 x 16 multiply. Close tokens travel down the same
pipeline, so a layer's record leaves after its last pulse. The full bias estimate G is formed from the
close token in a short side pipeline of its own. The window count floor(B / 64) + 2 is formed
from B in parallel with the product and is added together with the rounding increment in the
last stage. It is forced to zero for a layer without pulses, so such a layer's estimate is 0.

The kept estimate GK has a side pipeline beside that of G. It takes the close token in stage 1,
two stages ahead of G, because it needs two products of the size of X * B. These are formed on
consecutive stages, so no stage holds more partial products than G's does, and GK leaves in the
same record as G without added latency. Both products are split into 8 x 8 pieces as for G. The
force to zero is taken from G, since X = XK + XW.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - GK side pipeline
   * - 2
     - k_c, set to zero when Lp is under 24, and w_c = n_c - k_c
   * - 3
     - V from m, LEAD + 24 - Lp, the class terms of XW
   * - 4
     - BW, LEAD + V, the start gap LEAD + V + 24 - Lp, XW, the class terms of XK
   * - 5
     - BK with the gap clamped to [0, LEAD + V], floor(BW / 64) + 2, XK, the rows of XW * BW
   * - 6
     - the rows of XW * BW reduced to two, the rows of XK * BK
   * - 7
     - all seven rows reduced to two
   * - 8, 9
     - carry-propagate sum in two halves with the carry registered between them
   * - 10
     - the rounding increment and the window count added, the reach LEAD + V + 24

Registers and commit
~~~~~~~~~~~~~~~~~~~~

``mpc_regs`` decodes each APB access and passes shadow writes to ``mpc_shadow`` as per-register
write strobes with the byte-masked data. A write of 1 to CTRL.COMMIT while no commit is pending
sets both group requests. COMMIT_PENDING is the OR of the two, and COMMIT_DONE is set at the
clock edge of the later copy, which also clears the last request. The active copies are held
only in ``mpc_shadow`` and feed the other units directly.

While ``reg_est_commit_req`` is high, the intake stops taking beats outside a layer. Beats of an
open layer still pass up to its ``tlast``, except for a layer that opens just after a drop ends.
The hold covers every beat until the intake has left the drop state, so that layer's first pulse
can wait a cycle. Once the beats already taken have left the intake pipeline and the estimator
has drained, the intake raises ``int_commit_go``. It is high 17 cycles after the cycle in which
the layer's last beat was accepted, or two cycles after the CTRL write when nothing is in flight.
The hold does not wait for admission, so a deferred layer does not hold up the stream.

Thermal model
~~~~~~~~~~~~~

Deposits are added to the open window's sum as they come. At the window boundary the per-class
awake counts are latched, and in window cycle 0 the closed window's sum becomes the window in
process. One time-multiplexed datapath with a small number of 16 x 16 multipliers then forms
bias_w, updates the first section of all four stages, the second section of stages 2 and 3 and
the trim, and publishes all results together well inside the next window. Parameters are latched
at the window boundary, so a commit in the middle of the pass cannot mix old and new values. Each
stage has its own multiplier, which forms each 16 x 16 product as four 8 x 8 partial products.
The accumulator holds its low 16-bit digit, its upper bits and the carry between the two in
separate registers. Every wide sum and difference of the update is formed in two halves on
consecutive steps with a registered carry, and only the deposit sums of the open window and of D
take one cycle. ``thm_bias_valid`` is high in window cycle 7 of the next window (bias_w is in D
from cycle 8), and ``thm_publish`` is high in window cycle 29.

Admission
~~~~~~~~~

Records enter a per-descriptor table, which keeps E, G, GK and the reach of each layer. The
evaluation pipeline samples M, D and O in one cycle, adds the layer's energies and compares each
stage against its budget over a few cycles. The eight terms of a stage (M, D, OE, the two bias
counters of OB, E, the charged bias estimate and the budget) are reduced in a carry-save tree to
a sum and a carry word, and the sign is resolved in two halves on the next two cycles. After an
admit the next evaluation waits until O includes it, and no evaluation starts while a release of
discarded energy is under way. A flush or trip abort that discards an admitted layer in the sample
cycle cancels the evaluation, because its release is queued only at the end of that cycle.

The charge is chosen in the cycle in which an evaluation starts, the cycle before the sample. The
intake gives descriptors to layers in ring order, also to layers closed as discarded, so the layer
ahead of the head is held in the descriptor before it in the ring. GK is charged when that layer is
admitted and either has not started or is running with at least the reach of cycles left, which is
``pb_remain`` + 1 for ``pb_run_desc``. Otherwise G is charged. The chosen estimate is loaded with E
for the sample, and only the choice bit follows the evaluation down the pipeline. At the decision
stage the bit selects the estimate from the table again for ``mpc_owed``. A record that arrives on
the descriptor before a layer after the layer's own belongs to a newer layer, and a flag per
descriptor keeps such a record from being taken for the layer ahead. A deferred layer is charged
afresh at each evaluation. The admit bit rises six cycles after the evaluation starts.

Admission follows each layer from its header, not only from its record. On ``int_open_valid`` the
descriptor takes the shot sequence number from ``int_cur_seq`` and a bit that marks its record as
still to come. A flush discards such a layer in the same cycle as the layers held in the table, and
a trip or budget abort discards it when the sequence numbers match, so its discard bit rises in
the cycle after the flush or abort. The intake still opens layers for up to two cycles after a
flush, and until an abort reaches it, from beats accepted before. A layer opened in the two cycles
after a flush, or in a shot at or before the last one aborted, is therefore discarded as it opens.
The record of a discarded layer is dropped on arrival, with no evaluation, log entry or charge.

Playback may retire and free a discarded layer before its record arrives, and that record is then
skipped. Each descriptor counts the records still to be skipped in two bits. At most one is ever
owed, because a record reaches admission 11 cycles after its close and the descriptor is freed
again no earlier than 18 cycles after it, and the checker asserts this. A skipped record leaves the state of a
reopened descriptor alone and only moves the head past it.

While ``reg_dec_commit_req`` is high, no evaluation starts. ``adm_commit_go`` is raised in the
first cycle after the evaluation in flight has left stage four, so the decision group is copied
at most five cycles after the request. Each evaluation therefore uses the budgets, COOLDOWN and
DEFER_MAX of one side of the copy.

Owed energy
~~~~~~~~~~~

``mpc_owed`` keeps the two parts of O per stage. OE is a register that changes by two terms per
cycle, both captured from the record table one cycle ahead: the pulse energy of an admit, and
the sum of a layer-end deposit and a release. The deposit also drives ``adm_dep_valid`` and
``adm_dep_pulse``. Releases of discarded layers are queued per descriptor and taken one per
cycle, lowest descriptor first, except that a record arriving on a descriptor with a queued
release takes that release in its own cycle. A release leaves OE two cycles after it is taken, so
eight layers discarded at once have left by the tenth cycle. The update is a carry-save step followed by a
carry-select adder of two halves.

OB needs no subtraction per descriptor. Each stage keeps two counters of E_W + 5 bits: CAP, the sum
of the bias estimates of every layer granted so far, and USED, the bias taken or released so far.
OB is CAP - USED and enters the projection as CAP + ~USED, with the missing one in the free low bit
of the carry word. An admit adds the charged bias estimate to CAP and stores the new CAP as the end
mark of the descriptor. A free of a granted descriptor makes its end mark the newest retire mark,
and each bias_w captures the newest mark for the next one.

A bias_w sets USED to min(max(USED + bias_w, mark), CAP), where mark is the retire mark
captured at the previous bias_w and CAP is taken in the cycle after ``thm_bias_valid``, so a
layer granted later keeps its whole estimate. The result takes three cycles, with every
comparison split into halves and the carry registered, and USED changes at the end of the
second cycle after ``thm_bias_valid``. A layer's remainder therefore leaves OB with the second
bias_w after its free, and a free up to the cycle of ``thm_bias_valid`` counts before that
bias_w. The pipeline needs bias_w at least three cycles apart, which the window of 64 cycles
gives. The counters never drift more than ten grants apart, so every minimum and maximum is
taken from the sign of a difference. A freed descriptor can be reused at once, because only its
end mark is kept.

Playback
~~~~~~~~

Playback reads four consecutive entries per cycle from the four banks into a prefetch window,
and issues, in each cycle of the layer, every entry of the running layer at the head of the
window whose offset equals the layer time. The path from the window to the lanes has a fixed
latency, so T is defined at the lanes. The next layer's first entries are fetched while the
current layer runs, so back-to-back layers need no idle cycle.

A start decision passes three pipeline stages before T. A trip, a flush or a discard of a layer
in one of these stages cancels that layer and every layer decided after it. The cancel
conditions come late in the cycle, from registers of the trip unit, the register block and
admission, so what they choose among is held in registers:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - register
     - holds
   * - ``pb_cancel_s1`` to ``pb_cancel_s3``
     - the descriptors that a cancel in that stage takes back, formed from the next free and
       decision pointers
   * - ``pb_from_free_q``
     - the descriptors at or above the free index, which give the age order for the fetch and
       rewind picks
   * - ``pb_fch_last_idx_q``, ``pb_fch_last_left_q``, ``pb_fch_last_count_q``
     - the index of the running fetch's last read, the pulses left before it and its size
   * - ``pb_win_resv_base_q``, ``pb_win_resv_step_q``
     - the window reservation before the last read and the size of that read

The fetcher and the window add the size of the last read at the start of the next cycle, so no
adder follows the fetch pick. Whether a read comes within four entries of the closed end is
decided by comparing the row of its index with the row of the closed end and the row below it,
without a subtraction.

An underrun is judged in the last cycle of a layer that ends without a stop, when no decided layer
is waiting in the start stages. Discarded layers are retired at the head one per cycle, so a run of
them can still stand ahead of the next layer at that point. The check therefore looks past them to
the first undecided layer that is not discarded, testing every descriptor at once against the
descriptors between it and the head, and counts an underrun when that layer has been opened but not
admitted. Admission sets the discard bit of a flushed or aborted layer whose record is still in the
estimator, or which is still open at the intake, so such a layer is looked past as well. A layer
discarded before it closes is retired once its close arrives.

Wake scheduler
~~~~~~~~~~~~~~

The wake unit keeps each descriptor's used mask, length, LEAD, readiness count and planning
state, and an awake age per channel. A walker visits the layers in stream order, one descriptor
per cycle, and holds the expected end of the layers it has passed as a number of cycles from
now, which falls by one in every cycle. What it does with the layer it visits depends on that
layer's state:

.. list-table::
   :header-rows: 1

   * - layer at the walker
     - action
   * - not closed, undecided, or passed before
     - wait
   * - discarded
     - pass, the expected end is unchanged
   * - started
     - pass, the expected end becomes the running layer's remaining cycles
   * - admitted, wakes not begun
     - begin its wakes once the expected end is within its window, then wait
   * - wakes begun, a channel still asleep
     - wait
   * - wakes begun, every channel awake
     - pass, the expected end becomes the later of itself and the layer's ready start, plus the
       layer's length

The ready start is the layer's remaining readiness count plus five cycles (four from readiness
to T in playback, one for the registered view), so it is never earlier than the real start. Since
the walker waits at a layer until all its wakes are granted, one layer is woken at a time.

The window of a layer is LEAD + 32 x ceil(n/4) + 32 + 8, with n its asleep channels. The count
is registered and the window formed a cycle later, so a layer whose window depends on the count
begins its wakes only after the walker has held on it for two cycles with no wake granted since
the count was taken. A layer whose window is open with no channel asleep (LEAD + 40) needs no
count and begins as soon as the walker holds on it with the expected end up to date. With no
layer running and none passed, the expected end is zero and a layer's wakes begin at its
admission. The keep set used for gating also holds the layer that begins in the cycle of an end
or discard.

The walker restarts at playback's head while a trip is active and when a passed layer is
discarded, with the running layer's remaining cycles (or zero) as the expected end. A restart
marks the started layers as passed, so a walk over a full queue stops at the oldest live layer.
When the last passed layer starts, its exact end replaces the estimate.

A layer's readiness counts from the last wake of the channels it uses. A channel counts as
awake when both its power state and ``gen_power_en`` are high. Each channel has a 16-bit
saturating age, cleared in every cycle in which it is not awake, so it holds the cycles since the
channel last woke. When a layer closes, the youngest age over its used mask is found by a
64-way minimum in three stages of four ways, and in the fourth cycle after the close the
descriptor's count is set to LEAD minus that age minus four, or zero. The close itself loads the
count with LEAD. The count is reloaded with LEAD in every cycle in which a channel of the mask
is not awake, and otherwise falls by one to zero. A channel that is not awake in the close cycle
or in the two cycles after it voids the minimum, and the count from the close and the reloads is
then kept, because the last wake lies after the close. The count is therefore exact from the
fourth cycle after the close. A layer is ready (``wak_ready``, registered) in the cycle after one
in which its wakes have begun, every channel of its mask is awake and its count is zero. A layer
with an empty mask is ready once closed.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - layer
     - ``wak_ready`` rises, T in playback
   * - waits for its wakes
     - LEAD + 1 cycles after the last of its channels wakes, T = wake + LEAD + 5
   * - channels awake for LEAD cycles, wakes begin at the admit bit
     - 2 cycles after the admit bit, T no earlier than the admit bit + 6

A layer whose channels are already settled, and whose wakes begin at least six cycles before the
layer ahead reaches its T + length, therefore starts back to back with it.

Channels of layers whose wakes have begun are requested, and the request of the oldest such layer
from the head is served. One request is granted per cycle when the limiter allows it. The limiter
has one 32-cycle timer per wake slot, loaded by each grant and full out of reset.

Trip unit
~~~~~~~~~

The trip state drives the output registers of ``gen_drive_en`` and ``gen_power_en`` directly, so
the path from a synchronized flag to the pins is two registers long whatever the rest of the
block is doing.
