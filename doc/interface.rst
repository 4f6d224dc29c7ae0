Monywa-PCC interface specification
==================================

Monywa-PCC accepts a schedule of pulse events on an AXI4-Stream port, estimates the energy that
each layer of the schedule will deposit at four refrigeration stages, admits, defers or aborts
each layer against per-stage budgets, and plays admitted layers to 64 pulse generators with
exact timing. It power-gates idle generators and wakes them under a rate limit, and it removes
drive from every generator within six cycles of a supply or thermometer fault. This document
specifies everything that is seen at the ports and registers. A verification engineer must be
able to predict every output from it.

Channels 0 to 31 are XY generators, 32 to 55 are flux generators and 56 to 63 are readout
generators. These three groups are the channel classes. Stages are numbered 0 (50 K), 1 (4 K),
2 (still) and 3 (mixing chamber).

Clock, reset and build options
------------------------------

The block has one clock, ``clk``, specified at 450 MHz. One clock cycle is the schedule's time
step. Every input is sampled and every output changes on the rising edge of ``clk``, except
``droop_async`` and ``overcurrent_async``, which are asynchronous.

``rst_n`` is active low and asserted asynchronously. The block has one clock domain, so a reset
resets the whole block. Its release is synchronized inside the block, and the internal reset
ends on the second rising edge of ``clk`` after ``rst_n`` rises. While the internal reset is
asserted:

- ``s_axis_tready`` is low, so no beat is accepted,
- ``pready`` is low, so an APB transfer started then waits,
- ``gen_power_en``, ``gen_drive_en``, ``gen_issue_valid`` and ``irq`` are low,
- every register returns to its reset value, and the queue, descriptors, model state, counters
  and log are emptied.

The wake limiter leaves reset as if four wakes had just been issued, so no rising edge of
``gen_power_en`` occurs in the first 32 cycles after the internal reset ends. The limit of
four wakes in any 32 cycles therefore holds across a reset.

The cycle counter TIME is 0 in the first cycle after the internal reset ends and counts every
cycle. Thermal model windows are aligned to it: window w holds the cycles with
TIME = 64w to 64w + 63.

``pready``, ``s_axis_tready`` and ``gen_drive_en`` are still low in the first cycle after the
internal reset ends and rise in the next (TIME = 1). An APB transfer started in reset therefore
completes in the second cycle after the internal reset ends.

Three build options remove features. They are Verilog defines that set the top-level
parameters: ``MPC_NO_SECTION2`` (``SECOND_SECTION_EN`` = 0) removes the second thermal section,
``MPC_NO_TRIM`` (``TRIM_EN`` = 0) removes the thermometer trim and ``MPC_NO_LOG`` (``LOG_EN`` =
0) removes the event log. Registers of a removed feature read as zero and ignore writes, and
the CAP register reports which features are present.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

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
     - APB ready, high from the second cycle after the internal reset ends
   * - ``pslverr``
     - out
     - 1
     - APB error, high for an unmapped address
   * - ``s_axis_tvalid``
     - in
     - 1
     - schedule beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - schedule beat ready
   * - ``s_axis_tdata``
     - in
     - 64
     - one event
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a layer
   * - ``gen_issue_valid``
     - out
     - 4
     - one bit per issue lane, a pulse starts in this cycle
   * - ``gen_issue_channel``
     - out
     - 4 x 6
     - channel of lane j in bits 6j+5:6j
   * - ``gen_issue_wave``
     - out
     - 4 x 8
     - waveform id of lane j in bits 8j+7:8j
   * - ``gen_issue_amp``
     - out
     - 4 x 16
     - signed amplitude of lane j in bits 16j+15:16j
   * - ``gen_issue_dur``
     - out
     - 4 x 16
     - duration in cycles of lane j in bits 16j+15:16j
   * - ``gen_power_en``
     - out
     - 64
     - generator power, 1 is awake, a rising edge is a wake
   * - ``gen_drive_en``
     - out
     - 64
     - generator drive enable, 0 removes drive
   * - ``therm_valid``
     - in
     - 1
     - a thermometer sample is present
   * - ``therm_stage``
     - in
     - 2
     - stage of the sample
   * - ``therm_code``
     - in
     - 16
     - sample code, unsigned, a higher code is warmer
   * - ``droop_async``
     - in
     - 1
     - supply droop flag, asynchronous, active high
   * - ``overcurrent_async``
     - in
     - 1
     - overcurrent flag, asynchronous, active high
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high

The issue lanes have no back-pressure. Fields of a lane whose valid bit is low are don't-care.
``gen_drive_en`` is high on every channel from the second cycle after the internal reset ends
unless a trip gates it.

Schedule format
---------------

The stream follows AXI4-Stream. A beat is accepted in a cycle in which ``s_axis_tvalid`` and
``s_axis_tready`` are both high. Every beat is one 64-bit event, and bits 63:62 give its kind.

.. list-table::
   :header-rows: 1

   * - kind
     - name
     - fields
     - bits that must be zero
   * - 0
     - pulse
     - channel 61:56, waveform id 55:48, amplitude 47:32 (two's complement), duration 31:16
       (cycles), offset 15:0 (cycles from the layer start)
     - none
   * - 1
     - layer header
     - layer tag 31:16, layer length 15:0 (cycles)
     - 61:32
   * - 2
     - shot header
     - shot id 15:0
     - 61:16
   * - 3
     - reserved
     -
     -

A shot header starts a shot. A layer is a layer header followed by its pulses, and
``s_axis_tlast`` is set on the last beat of the layer. For an empty layer, which is a pure
delay, ``s_axis_tlast`` is set on the header itself. Layers keep stream order everywhere in
the block.

A layer is well formed when all of the following hold:

- its length is at least 1,
- it holds at most 256 pulses,
- offsets never decrease from one pulse to the next,
- no offset holds more than four pulses,
- every pulse has a duration of at least 1 and ends by the layer length
  (offset + duration <= length),
- no pulse starts before the previous pulse on its channel ends
  (offset >= previous offset + previous duration on that channel),
- bits that must be zero are zero in every beat.

Format errors
~~~~~~~~~~~~~

A beat that breaks a rule is a format error. The check acts on the offending beat itself, so
the offending beat is never written to the queue (a 257th pulse is never stored). Every format
error increments the FORMAT counter, sets the FORMAT interrupt bit and writes one log entry of
kind abort with cause format. The intake then drops beats, accepting and discarding them, up
to the next shot header, which it accepts as the start of a new shot. Errors found while
dropping are not counted.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - a pulse or layer header breaks a rule while a layer is open, including a layer header or
       a shot header that arrives before the open layer's ``tlast``
     - layer error: the open layer is closed as discarded with the pulses written so far, and
       its shot is aborted. The log entry carries the shot id and the layer's tag. A well-formed
       shot header that reveals the error still starts the next shot. A malformed shot header
       or a beat of the reserved kind inside a layer counts as one error, closes the layer and
       starts no shot.
   * - a layer header inside a shot breaks a rule (length 0 or a nonzero reserved bit) while no
       layer is open
     - layer error: the layer takes a descriptor and is closed at once as discarded, and the log
       entry carries its tag
   * - a pulse with no open layer, a layer header before the first shot header of the stream
       or after a reset, a reserved kind, a shot header with a nonzero reserved bit, or a shot
       header with ``tlast`` set
     - shot error: the log entry carries the current shot id (zero before the first shot) and
       tag 0. A shot header with a nonzero reserved bit or with ``tlast`` starts no new shot.

Aborting a shot for a format error discards the offending layer and every later layer of the
shot. Layers of the shot that were closed before the error are not affected. A format error
sets only the FORMAT interrupt bit. While dropping, a malformed shot header is dropped as well
and does not end the drop.

A layer header takes a descriptor when it opens a layer, which is when it arrives inside a
shot, outside a layer and outside a drop, whether or not it breaks a rule. Headers inside a
layer, before the first shot and while dropping take none.

Intake flow
~~~~~~~~~~~

The intake accepts one beat per cycle while CTRL.ENABLE is set, the queue has room for the
beat and, for a layer header, a descriptor is free. The queue holds 512 pulses and eight
layers, so it always holds two layers of 256 pulses. A layer header accepted in the three
cycles before counts against the free descriptors whether or not it takes one, so with one
descriptor free a layer header can wait up to two cycles behind a header that took none.

Beats that are dropped need no room and are accepted one per cycle. In the two cycles after
the offending beat of a format error is accepted, and in the flush cycle and the two cycles
after it, a pulse still waits for room and a layer header for a free descriptor, although the
intake drops them. ``s_axis_tready`` may also fall for one cycle after any beat with ``tlast``,
a dropped one included, and while the estimate group of a commit waits for the estimator (see
COMMIT). It never depends on ``s_axis_tvalid``, but it can depend on the kind bits of the
offered beat, so a shot header or a dropped beat is taken while the store is full.

Timing rule
-----------

Each admitted layer has a start cycle T. Every pulse of the layer leaves an issue lane in cycle
T + offset. Pulses with the same offset leave on lanes 0 upward in stream order. The next layer
starts in cycle T + length or later, and never earlier. Layers are delayed only between layers,
never inside one. A layer starts at the earliest cycle at which

- the previous layer has ended (cycle T + length of the previous layer has been reached),
- the layer has been admitted and six cycles have passed since its admission (the TIME that its
  admit entry carries, in a build with the log),
- every generator its pulses use is awake and has been awake for LEAD + 5 cycles since the last
  of them woke, however long before the layer's admission that was, and
- no trip is active.

A layer also starts no earlier than six cycles after its wakes begin, as set out under "Wake and
power gating".

When the stream keeps ahead, every layer is admitted ahead of time and its generators are
awake, so layers run back to back with no idle cycle. Playback issues up to four pulses per cycle,
which the 512-entry store sustains for as long as it holds the layers ahead. Over a long run the
pulse rate is bounded by the intake's one beat per cycle. An empty layer delays the next layer by
its length. A discarded layer is retired without issuing a pulse. Playback retires one discarded layer
per cycle from the head, so a run of k discarded layers behind a layer shorter than k + 1
cycles delays the next layer by the difference.

Underrun
~~~~~~~~

When a layer ends and the next layer is queued but neither admitted nor discarded (it is still
arriving, undecided or deferred), the next layer waits for its decision and the UNDERRUN counter
increments once for it. A layer is queued from the fourth cycle after its header is accepted, so
a header accepted in the four cycles before the end may or may not count. A layer is counted at
most once. No underrun is counted when the queue holds no next layer. A flush or abort in the last
cycle of the layer ahead still counts an underrun for an undecided next layer, because its discard
shows from the next cycle.

Energy estimate
---------------

All energies are unsigned integers in one energy unit, which the coefficient table defines. A
budget, an estimate and the thermal state share that unit. Every energy is 48 bits wide and
saturates at 2^48 - 1.

For a pulse with amplitude a, duration d and channel c, the energy at stage s is

.. code-block:: text

   P    = |a|^2 * d * k[s][c]                      (exact, below 2^64)
   E[s] = min(RNE(P, shift[s]), 2^48 - 1)

where k[s][c] is the 18-bit unsigned coefficient, shift[s] is a 6-bit unsigned right shift and
``|a|`` of -32768 is 32768. RNE(x, n) divides x by 2^n and rounds to the nearest integer, with
ties to the even integer (RNE(x, 0) = x). Each pulse is narrowed once, so its rounding error is
at most half an LSB and has no bias.

A layer's pulse energy is the saturating sum of E[s] over its pulses. Each layer carries two bias
estimates, the full estimate G and the kept estimate GK. Each is an upper bound of the bias energy
deposited on the layer's behalf (see "Bias charged to a layer"), G in every case and GK when the
layer ahead keeps some of the layer's generators awake. An admission charges one of them (see
"Admission").

.. code-block:: text

   n_c   = number of distinct channels of class c used by the layer's pulses
   k_c   = number of those channels that the previous layer of the stream also uses,
           or 0 when the previous layer is shorter than 24 cycles
   w_c   = n_c - k_c
   n     = n_xy + n_flux + n_ro
   m     = w_xy + w_flux + w_ro
   W     = 32 * ceil(n / 4) + 32
   V     = 32 * ceil(m / 4) + 32
   B     = length + LEAD + W + 10
   BW    = length + LEAD + V + 10
   BK    = length + 10 + min(max(LEAD + V + 24 - Lp, 0), LEAD + V)
   X[s]  = n_xy * bias[s][xy] + n_flux * bias[s][flux] + n_ro * bias[s][ro]
   XK[s] = k_xy * bias[s][xy] + k_flux * bias[s][flux] + k_ro * bias[s][ro]
   XW[s] = w_xy * bias[s][xy] + w_flux * bias[s][flux] + w_ro * bias[s][ro]
   G[s]  = min(CEIL(X[s] * B, 8) + floor(B / 64) + 2, 2^48 - 1)                    (X[s] > 0)
   GK[s] = min(CEIL(XK[s] * BK + XW[s] * BW, 8) + floor(BW / 64) + 2, 2^48 - 1)    (X[s] > 0)
   G[s]  = GK[s] = 0                                                              (X[s] = 0)

The previous layer of the stream is the layer closed just before this one, whatever its fate, and
Lp is its length. The first layer after a reset has none, so its k_c are 0. With every k_c zero,
V is W and GK equals G, and GK never exceeds G. CEIL(x, n) divides x by 2^n and rounds up.

B bounds the cycles for which each of the layer's generators is charged to it: the wake window
W, LEAD, the layer's length, 8 cycles of planning slack and the gating delay of 2 cycles after
the layer ends. BW is the same bound with the wake window formed from the generators that are
not kept, and BK bounds a kept generator by the layer's length, the same 10 cycles and the start
gap, the cycles by which the layer can start after the previous layer ends. Bias is rounded to
the nearest LSB once per window (bias_w below), and a charge of B cycles can touch at most
floor(B / 64) + 2 windows, so one LSB per window covers that rounding. A stage whose biases are
zero for the layer's classes gets no bias_w from its generators, so its estimates are 0.
bias[s][c] is a 16-bit unsigned bias power per awake generator in units of 2^-8 energy units per
cycle. An empty layer has pulse energy 0 and bias estimates 0. Layers are estimated with the
coefficients, shifts, biases and LEAD that are active while they are estimated, which COMMIT keeps
constant over a layer.

LIFETIME[s] is the saturating sum of E[s] over every pulse that was written to the queue since
reset, whatever the fate of its layer.

Thermal model
-------------

The thermal model holds the heat stored at each stage. It deposits energy into window sums and
updates once per 64-cycle window.

Deposits
~~~~~~~~

The deposit u_w[s] of window w is the saturating sum of

- the pulse energy of every layer whose deposit falls in window w. A layer deposits in the cycle
  after its last cycle, or after the cycle in which a trip stopped it, so a layer that ends in
  the last cycle of window w deposits into window w + 1, and
- the bias energy of window w, added after the window closes:

.. code-block:: text

   A_w[c]    = sum over the 64 cycles of window w of the number of class-c channels
               with gen_power_en high
   bias_w[s] = min(RNE(sum over c of A_w[c] * bias[s][c], 8), 2^48 - 1)

A layer's pulse energy is deposited when the layer ends, not when it starts, so the model never
lets heat decay before the pulses that make it have played. This is conservative, because the
pulses of a layer play at or before its end.

Update
~~~~~~

When window w closes, the model latches its parameters (c1, c2, bias and the trim registers)
from the active register copies and updates every stage s with the latched values:

.. code-block:: text

   out1  = RNE(H1 * c1[s], 32)
   H1'   = min(H1 - out1 + u_w[s], 2^48 - 1)
   out2  = RNE(H2 * c2[s], 32)                     (stages 2 and 3 only)
   H2'   = min(H2 - out2 + out1, 2^48 - 1)         (stages 2 and 3 only)

c1 and c2 are 32-bit unsigned fractions (value / 2^32). Stages 0 and 1 have no second section,
and neither has any stage in a build without it, so their H2 stays 0. H1 and H2 are 0 after
reset.

The trim corrects the model from thermometer samples. For each stage with at least one
thermometer sample in window w, the last such sample's code r is used:

.. code-block:: text

   Q     = max(r - base[s], 0) * gain[s]           (16-bit code, 32-bit gain, 48-bit product)
   e     = Q - (H1' + H2')                          (signed)
   step  = RNES(e, tshift[s])                       (signed shift, ties to even)
   trim' = clamp(trim + step, -limit[s], +limit[s])

RNES is RNE applied to a signed value (the quotient rounded to the nearest integer, ties to
even). trim is a 49-bit signed value, 0 after reset, and stays 0 in a build without the trim.
Stages without a sample in window w keep their trim.

The model value is

.. code-block:: text

   M[s] = clamp(H1' + H2' + trim', 0, 2^48 - 1)

H1, H2, trim and M of window w are published together in one cycle, a fixed number of cycles
after the window closes and before window w + 1 closes. Registers MODEL, H1, H2 and TRIM read
the published values.

Pending deposits
~~~~~~~~~~~~~~~~

Alongside M the model keeps, per stage, the pending deposits D[s]: the deposits made in the
open window so far, plus u_w of a closed window until M includes it. A layer's pulse energy is
counted in exactly one of D, M and the owed energy O of the admission unit in every cycle. Bias
energy of the open window is still owed by the admitted layers (below) and enters D when the
window's bias_w is formed. bias_w is in D from window cycle 8 of the next window, and the new M
is published in window cycle 29 of the next window.

Admission
---------

A layer's record is complete when the last of its beats has been estimated. Layers are
evaluated in stream order. A layer is evaluated only when every layer ahead of it is admitted or
discarded. For each stage the admission unit projects

.. code-block:: text

   P[s] = M[s] + D[s] + O[s] + E[s] + G[s]

where E is the layer's pulse energy, G is its charged bias estimate (below) and O[s] is the energy
still owed by admitted layers that have not ended. M, D and O are taken in the same cycle. P[s] is
an exact sum and does not saturate. The layer is admitted when P[s] <= BUDGET[s] for every stage,
so a layer that lands exactly on a budget is admitted. Otherwise the layer is deferred. A deferred
layer is evaluated again once the COOLDOWN active at its deferral has passed and a new M has been
published since the deferral. A failed evaluation of a layer whose deferral count is at or above
the DEFER_MAX active then aborts its shot instead of deferring it (with DEFER_MAX = 0 the first
failed evaluation aborts). The first decision on a layer is posted within 32 cycles of the later of
its last beat and the cycle in which every layer ahead of it is admitted or discarded, unless owed
energy of discarded layers is being released or the decision parameters are being copied by a
commit (up to eight cycles more for each). An evaluation uses the budgets, COOLDOWN and DEFER_MAX
active when it starts, and a commit never copies them while an evaluation is under way.

An evaluation charges the kept estimate GK in place of G when, in the cycle before it takes M, D
and O, the previous layer of the stream is admitted and not discarded, and either has not
started or is running with at least LEAD + V + 24 of its cycles still to come (its T plus its
length minus the current cycle, LEAD and V as in the layer's own estimate). Otherwise it charges G.
That cycle is the evaluation's first cycle, and the admit bit of a layer it admits rises six
cycles later.
An admission adds the charged estimate to OB and writes nothing else of the choice. A deferred
layer is charged afresh at each evaluation.

Owed energy
~~~~~~~~~~~

The owed energy of a stage is O[s] = OE[s] + OB[s], the pulse energy and the bias still owed by
admitted layers.

- When a layer is admitted, its E[s] is added to OE[s] and its charged bias estimate to OB[s].
- A layer's E[s] leaves OE[s] in the cycle in which it is deposited into the open window. When
  an admitted layer is discarded before it starts (by a trip abort or a flush), its E[s] leaves
  OE[s] within ten cycles of the discard, and no evaluation samples O in between.
- Each window's bias_w[s] is taken from OB[s], stopping at zero. It is taken from the bias of
  the oldest admitted layer first: the bias estimates of the admitted layers form a queue in
  stream order, and bias_w is taken from its front. The subtraction takes effect no earlier than
  the cycle in which bias_w enters D and at most two cycles later, and the over-count in between
  is conservative.
- A layer's descriptor is freed when the layer ends or, for a discarded layer, when it reaches
  the head. Layers are freed in stream order, so the freed layers are always at the front of the
  queue. When a bias_w is taken, what is left of the bias of every admitted layer freed before
  the previous bias_w was taken leaves OB[s] in the same cycle, after the new bias_w has been
  taken from the front. The bias of a layer freed between two takes therefore stays in OB for
  two more takes, and it is used first by both.

O[s] is therefore zero once no admitted layer remains and two windows of bias have been taken.
A discarded layer's bias stays in OB until every admitted layer ahead of it has been freed.
Every discard of an admitted layer is made by a flush or a trip abort (a budget abort discards
only layers that have no decision yet). A discard also cancels an evaluation of the layer that
is under way, so a discarded layer is never admitted afterwards. A layer stopped by a trip
deposits its whole E when it stops. A reset clears O, the queue, every grant and a pending
commit.

Bias charged to a layer
~~~~~~~~~~~~~~~~~~~~~~~

Each cycle in which a generator's ``gen_power_en`` is high is charged to the oldest admitted
layer that uses the generator, whose wakes have begun (see "Wake and power gating") and which
did not end, stop or get discarded more than two cycles before. The wake rule charges each generator to a
layer for at most B cycles: its wakes begin no more than LEAD + W + 8 cycles before its start,
and its generators are gated within two cycles of its end or discard. A powered generator is
always charged to some layer. Because bias is taken from the front of the queue and a layer's
remainder leaves only after two more windows have been taken, OB[s] never runs out while bias
charged to an admitted layer is still to come.

The kept estimate rests on the layer P just before the charged layer L. When GK is charged, P is
admitted and its end is far enough off that L's wakes begin no later than the cycle in which P
ends. L's admit bit rises six cycles after the evaluation's first cycle (see "Admission"), and
its wakes begin within four cycles of the latest of that bit, the cycle in which P's wakes are all
granted and the first cycle that its window allows, which is at least LEAD + 40 cycles before P's
expected end (see "Wake and power gating"). A generator that L shares with P is then never gated
between the two layers, and it is charged to P, or to an older layer, until two cycles after P
ends. It is charged to L for at most L's length and the start gap after that. The wake rule bounds
the start gap by LEAD + V + 20 - Lp when P had not started at the evaluation, and to zero when P
was running. Every generator that L shares with P is powered or granted when L's wakes begin, so
L's wake window is formed from at most m generators, and each generator that L does not share
with P is charged to L for at most BW cycles. A flush discards every layer
that has not started, so it never discards P and keeps L. The cases that are charged G in full
are the ones the kept estimate cannot bound with this argument: a previous layer that is
discarded, shorter than 24 cycles, already ended or ending too soon, and the first layer after a
reset. A trip, which can discard P and keep L, and a commit of biases or LEAD break the kept bound
as they break the full one (see "Budget invariant"). The cap on BK applies only when Lp is below
24, where every k_c is 0 and BK is not used.

Budget invariant
~~~~~~~~~~~~~~~~

An admission ensures M + D + O <= BUDGET for each stage in its cycle. A publish replaces part of
D by M and lets the model decay, a pulse deposit moves energy from O to D, and bias_w moves
energy from O to D, so none of them raises M + D + O. Hence, while the trim is zero (a build
without it, or TRIM_LIMIT zero), the budgets, biases and LEAD are not changed by a commit and no
trip has set since the admitted layers were estimated, M[s] + D[s] + O[s] <= BUDGET[s] holds in
every cycle after an admission, except in the two cycles in which a bias_w is in D and not yet
taken from OB. A trip breaks the bound because a layer whose wakes had begun before the trip is
woken again after the clear, and its estimate has already paid for the cycles it was awake
before the trip. A commit of biases or LEAD breaks it because a layer estimated before the copy
can be charged at the new rate. Such a layer's excess is taken from the bias of the layers
behind it and is not made good when it is freed. After a trip or such a commit, the bound
therefore holds again for a stage once every layer admitted before it has been freed and a later
bias_w of that stage has been taken wholly within the bias still owed by the layers freed after
them, or once nothing has been owed at that stage for two bias_w.

Aborts
~~~~~~

An abort names a shot. It discards the layer that caused it and every later layer of that shot,
whether decided, queued or still arriving. If the intake is still in that shot, it closes its
open layer as discarded and drops beats up to the next shot header. A discard wins over an
admit or the completion of a layer in the same cycle. Discarded layers never reach a generator.
Each abort increments the ABORTED counter once, sets the ABORT interrupt bit and writes one log
entry with the shot id, the tag of the layer that caused it and the cause:

.. list-table::
   :header-rows: 1

   * - cause
     - code
     - made by
   * - budget
     - 0
     - a failed evaluation after DEFER_MAX deferrals. The entry's stage mask names the stages
       over budget.
   * - format
     - 1
     - a format error (counted in FORMAT, not in ABORTED)
   * - trip
     - 2
     - a trip while a layer runs: the running layer is stopped at once and its shot aborted
   * - flush
     - 3
     - a write of CTRL.FLUSH

Every admitted layer increments ADMITTED and writes an admit entry, and every deferral
increments DEFERRED, sets the DEFER interrupt bit and writes a defer entry with the mask of the
stages over budget and the number of deferrals of the layer so far, this deferral included.

Wake and power gating
---------------------

Generators are power-gated while idle. A wake is a rising edge of ``gen_power_en``.

- At most one generator wakes per cycle, and no 32 consecutive cycles of ``gen_power_en`` hold
  more than four wakes. The limiter counts its own grants, each of which becomes a rising edge of
  ``gen_power_en`` two cycles later unless a trip gates it, so it also covers the edges in flight.
- A layer starts only when every generator its pulses use has been awake for at least LEAD
  cycles since the last of them woke, and that generator stays awake until the layer ends. LEAD
  is latched per layer when the layer closes, so the wake rule and the bias estimate use the same
  value.
- Wakes are planned for admitted layers one layer at a time, in stream order. A layer's wakes
  begin once every admitted layer ahead of it that has not started has been granted all its wakes,
  and no earlier than its expected start minus LEAD minus (32 x ceil(n/4) + 32) minus 8 cycles of
  planning slack, where n counts its generators that are neither powered nor granted in the cycle
  in which its wakes begin. Its expected start is the expected end of the layer ahead: the running
  layer's start plus its length, or, for an admitted layer ahead that has not started, the later
  of its own expected start and the cycle in which it will be ready, plus its length. With no
  admitted layer ahead that has not started, it is the running layer's end, or the current cycle
  when no layer runs. A layer next in line whose window is open begins its wakes within four cycles
  of the later of its admit bit and the cycle in which the layers ahead have all their wakes
  granted, and one cycle later for each layer ahead of it in that cycle that is discarded, whether
  or not it has been freed since, or that is admitted, has not started and follows a layer ahead
  that is granted a wake in that cycle. A layer admitted when every layer ahead of it has
  started or been discarded, and whose expected start is then at most LEAD + 40 cycles away,
  begins its wakes in the cycle in which its admit bit rises, unless a trip or a discard of a
  layer that has not started falls in that cycle or the three before it, or a layer starts in
  that cycle or the two before it. With no layer running and none ahead, this is every
  admission. A layer whose wakes have begun is planned until it ends or is discarded. Deferred,
  undecided and discarded layers wake nothing.
- A layer therefore starts no more than LEAD + 32 x ceil(n/4) + 32 + 8 cycles after its wakes
  begin, unless a trip sets in between. This bound is what the bias estimate charges.
- When a layer ends or is stopped, and when a layer that has not started is discarded, every
  generator that is not used by the running layer or by a planned layer is power-gated within two
  cycles. A generator used by a running or planned layer is never gated.

Trip
----

The trip unit gates generators when the supply or a stage is in danger.

- ``droop_async`` and ``overcurrent_async`` each pass through a two-flop synchronizer. An
  asserted flag must last at least two cycles to be seen.
- Each stage s has an over-limit bit. A thermometer sample of stage s with a code at or above
  THERM_LIMIT[s] sets it, and a sample of stage s below the limit clears it. Only samples of
  stage s change it, so between samples it holds its last result. A sample acts on its
  over-limit bit and on the thermometer source in the cycle in which it is presented.
- A source is active when its enable bit in TRIP_CTRL is set and its flag is high: the
  synchronized flag for droop and overcurrent, any over-limit bit for the thermometer source.
- The trip state is set in the cycle after a source is active, and the cycle in which it is
  set is the first cycle in which it holds (TRIP_STATUS.TRIPPED reads 1 from then on). It holds
  until software writes TRIP_CTRL.CLEAR while no source is active. A clear written while a
  source is active has no effect.
- While the trip state is set, ``gen_drive_en`` and ``gen_power_en`` are low on every channel,
  except the readout channels 56 to 63 when TRIP_CTRL.READOUT_EXCEPT is set.
- ``gen_drive_en`` falls within five cycles of the first rising clock edge at which an
  asynchronous flag is high, and within three cycles of the cycle in which an over-limit sample
  is presented. Both are inside the requirement of six cycles from any state.
- When the trip state is set, the running layer is stopped, no further pulse leaves the issue
  lanes from the cycle after the trip state is set, and the running layer's shot is aborted
  with cause trip. A layer whose T is the cycle in which the trip state is set counts as
  running. With no layer running, no shot is aborted. No layer starts while the trip state is
  set. A stopped layer ends for gating and deposits, and no underrun is counted at a stop.
- A flag that is high through a reset is seen only once the synchronizers have filled, so
  ``gen_drive_en``, which rises in the second cycle after the internal reset ends, can be high
  for up to three cycles (TIME = 1 to 3) before the trip gates it. No generator is powered in
  that time, because the limiter issues no wake in the first 32 cycles.
- The wake state of every gated generator is cleared, so after a clear every generator is woken
  again through the limiter.
- Each trip increments TRIPS, sets the TRIP interrupt bit and writes a trip log entry with the
  sources that were active and the over-limit bits.
- THERM_LIMIT and TRIP_CTRL are not shadowed. A new enable acts at once, and a new limit acts
  from the next sample of its stage.

Event log
---------

The log keeps up to 128 entries of 128 bits, oldest first. When it is full, new entries are lost
and LOG_STATUS.LOST counts them, saturating at 65,535. Entries made in the same cycle are all
kept, in the order trip, admission, format error. The admission unit reports at most one entry a
cycle, in the order flush abort, trip abort, decision, so one of its entries can be delayed by up
to two cycles. Entries reach the log within a few cycles of their event, and the log then holds
up to 16 in flight, so a sustained rate of more than one entry a cycle for over 16 cycles loses
entries even when the log is not full.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 47:0
     - timestamp, the TIME value when the event was reported (at most two cycles after it). A
       format error's entry carries the TIME three cycles after the offending beat was accepted.
   * - 63:48
     - shot id (0 for a trip)
   * - 79:64
     - layer tag (0 for a trip, a flush or a shot error)
   * - 83:80
     - kind: 1 admit, 2 defer, 3 abort, 4 trip
   * - 87:84
     - stages over budget (defer, abort with cause budget)
   * - 91:88
     - abort cause code
   * - 94:92
     - trip sources: bit 0 droop, bit 1 overcurrent, bit 2 thermometer
   * - 103:96
     - deferrals of the layer so far (admit, defer, abort), a defer entry's own deferral included
   * - 107:104
     - over-limit bits (trip)
   * - 127:108
     - zero

LOG_DATA0 to LOG_DATA3 read bits 31:0 to 127:96 of the oldest entry, and read zero when the log
is empty. A write to LOG_POP removes the oldest entry, and the next APB access reads the entry
after it. A pop of an empty log does nothing. A new entry and a pop in the same cycle are both
carried out, the pop first.

Registers
---------

The APB4 slave has zero wait states from the second cycle after the internal reset ends. Addresses
are byte addresses of 32-bit registers. A read returns the value that the register holds in the
setup cycle of the transfer. An access to an address that is not in the map completes with
``pslverr`` high, reads zero and writes nothing. Writes to read-only registers are ignored without
error. ``pstrb`` selects the bytes that a write changes, and ``pprot`` is ignored. Bits not named
read zero.

Shadowed registers (S in the table) are read and written as a shadow copy. Their active copy,
which the hardware uses, takes the shadow's value at a commit. A write to a shadowed register
while a commit is pending completes with ``pslverr`` high and changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 8 14 38

   * - address
     - name
     - access
     - S
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     -
     - 0x4D504343
     -
   * - 0x004
     - CAP
     - RO
     -
     - build
     - 0 second section, 1 trim, 2 log
   * - 0x008
     - CTRL
     - RW
     -
     - 0x1
     - 0 ENABLE, 1 COMMIT (write 1 to request, reads 1 while pending), 2 FLUSH (write 1, reads 0)
   * - 0x00C
     - STATUS
     - RO
     -
     - 0x8
     - 0 TRIPPED, 1 COMMIT_PENDING, 2 DROPPING, 3 IDLE, 4 RUNNING
   * - 0x010
     - IRQ_STATUS
     - W1C
     -
     - 0
     - 0 DEFER, 1 ABORT, 2 TRIP, 3 UNDERRUN, 4 FORMAT, 5 LOG, 6 LOG_LOST, 7 COMMIT_DONE
   * - 0x014
     - IRQ_ENABLE
     - RW
     -
     - 0
     - same bits as IRQ_STATUS
   * - 0x018
     - TRIP_CTRL
     - RW
     -
     - 0x7
     - 0 DROOP_EN, 1 OVERCURRENT_EN, 2 THERM_EN, 3 READOUT_EXCEPT, 8 CLEAR (write 1, reads 0)
   * - 0x01C
     - TRIP_STATUS
     - RO
     -
     - 0
     - 0 TRIPPED, 3:1 sources seen since the trip was set, 7:4 over-limit bits, 10:8 live
       sources (synchronized droop, synchronized overcurrent, any over-limit bit)
   * - 0x020 + 4s
     - THERM_LIMIT[s]
     - RW
     -
     - 0xFFFF
     - 15:0 limit code
   * - 0x030
     - LEAD
     - RW
     - S
     - 64
     - 15:0 cycles
   * - 0x034
     - COOLDOWN
     - RW
     - S
     - 256
     - 15:0 cycles
   * - 0x038
     - DEFER_MAX
     - RW
     - S
     - 4
     - 7:0
   * - 0x03C
     - SHIFT
     - RW
     - S
     - 0
     - shift[s] in bits 8s+5:8s
   * - 0x040
     - ADMITTED
     - RW
     -
     - 0
     - counter
   * - 0x044
     - DEFERRED
     - RW
     -
     - 0
     - counter
   * - 0x048
     - ABORTED
     - RW
     -
     - 0
     - counter
   * - 0x04C
     - UNDERRUN
     - RW
     -
     - 0
     - counter
   * - 0x050
     - FORMAT
     - RW
     -
     - 0
     - counter
   * - 0x054
     - TRIPS
     - RW
     -
     - 0
     - counter
   * - 0x060
     - LOG_STATUS
     - RW
     -
     - 0
     - 7:0 entries held, 31:16 LOST (a write of any value clears LOST)
   * - 0x064
     - LOG_POP
     - WO
     -
     -
     - a write of any value pops the oldest entry
   * - 0x070 + 4i
     - LOG_DATA[i]
     - RO
     -
     - 0
     - word i of the oldest entry
   * - 0x080
     - TIME_LO
     - RO
     -
     - 0
     - cycle counter bits 31:0
   * - 0x084
     - TIME_HI
     - RO
     -
     - 0
     - cycle counter bits 47:32
   * - 0x088
     - VERSION
     - RO
     -
     - 0x00010000
     - 15:0 MINOR, 31:16 MAJOR
   * - 0x100 + 0x80s + 0x00
     - BUDGET_LO[s]
     - RW
     - S
     - 0xFFFFFFFF
     - budget bits 31:0
   * - + 0x04
     - BUDGET_HI[s]
     - RW
     - S
     - 0xFFFF
     - budget bits 47:32
   * - + 0x08
     - C1[s]
     - RW
     - S
     - 0
     - first-section fraction
   * - + 0x0C
     - C2[s]
     - RW
     - S
     - 0
     - second-section fraction (stages 2 and 3 with the second section, else reads 0)
   * - + 0x10, 0x14, 0x18
     - BIAS_XY[s], BIAS_FLUX[s], BIAS_RO[s]
     - RW
     - S
     - 0
     - 15:0 bias per awake generator
   * - + 0x1C
     - TRIM_BASE[s]
     - RW
     - S
     - 0
     - 15:0 code
   * - + 0x20
     - TRIM_GAIN[s]
     - RW
     - S
     - 0
     - 31:0
   * - + 0x24
     - TRIM_SHIFT[s]
     - RW
     - S
     - 0
     - 5:0
   * - + 0x28, 0x2C
     - TRIM_LIMIT_LO[s], TRIM_LIMIT_HI[s]
     - RW
     - S
     - 0
     - limit bits 31:0 and 47:32
   * - + 0x30, 0x34
     - MODEL_LO[s], MODEL_HI[s]
     - RO
     -
     - 0
     - published M[s]
   * - + 0x38, 0x3C
     - H1_LO[s], H1_HI[s]
     - RO
     -
     - 0
     - published H1[s]
   * - + 0x40, 0x44
     - H2_LO[s], H2_HI[s]
     - RO
     -
     - 0
     - published H2[s]
   * - + 0x48, 0x4C
     - TRIM_LO[s], TRIM_HI[s]
     - RO
     -
     - 0
     - published trim[s], HI sign-extended from bit 48
   * - + 0x50, 0x54
     - LIFETIME_LO[s], LIFETIME_HI[s]
     - RO
     -
     - 0
     - LIFETIME[s]
   * - 0x400 + 4(64s + c)
     - COEF[s][c]
     - RW
     - S
     - 0
     - 17:0 coefficient k[s][c]

Trim registers exist only with the trim, C2 only with the second section, and log registers
only with the log. Otherwise they read zero.

Wide read-only values
~~~~~~~~~~~~~~~~~~~~~

A read of a read-only _LO register returns bits 31:0 and captures the upper bits of the same
value in a hold register. A read of any read-only _HI register returns the hold register.
Software reads _LO first and then its _HI to get one consistent 48-bit value.

Counters
~~~~~~~~

Counters are 32 bits and saturate at 2^32 - 1. A write of any value clears a counter, whatever its
byte strobes. An increment in the same cycle as the write is applied after the clear, so the
counter reads 1.

Interrupts
~~~~~~~~~~

``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. A hardware event sets its
IRQ_STATUS bit, and writing 1 clears it. When a set and a clear meet in one cycle the bit stays
set. LOG sets when an entry is written, LOG_LOST when one is lost and COMMIT_DONE when a commit
has been carried out.

COMMIT
~~~~~~

Writing 1 to CTRL.COMMIT requests a commit, and STATUS.COMMIT_PENDING is set until it is carried
out. A request while one is pending has no further effect. The shadowed registers fall into two
groups, each copied to its active copy in one cycle at its own boundary:

.. list-table::
   :header-rows: 1

   * - group
     - registers
     - copied
   * - estimate
     - COEF, SHIFT, BIAS_XY, BIAS_FLUX, BIAS_RO, LEAD
     - at a layer boundary of the stream: the intake accepts no beat outside a layer until every
       accepted beat has been estimated, then the group is copied
   * - decision
     - BUDGET, COOLDOWN, DEFER_MAX, C1, C2, TRIM_BASE, TRIM_GAIN, TRIM_SHIFT, TRIM_LIMIT
     - between two evaluations: no evaluation starts in the copy cycle, and none is under way

COMMIT_PENDING clears and COMMIT_DONE sets in the cycle after the later of the two copies. The
decision group is copied within eight cycles of the request. The estimate group is copied within 24
cycles of the request when no layer is open, and otherwise within 24 cycles of the end of the open
layer's last beat. The decision copy never waits for a decision, so a raised budget reaches the
next evaluation of a deferred layer. The estimate copy waits for the open layer's last beat, which
can itself wait for room in the queue. A layer header accepted in the cycle of the CTRL write that
requests a commit opens its layer first, and that layer keeps the old estimate group. While
COMMIT_PENDING is set, a write to a shadowed register completes with ``pslverr`` high and changes
nothing, so both copies of one commit take the values written before its request.

A layer therefore always uses one set of coefficients, shifts, biases and LEAD, and every
evaluation uses one set of budgets, COOLDOWN and DEFER_MAX. The thermal model picks up new C1,
C2, bias and trim values when the next window closes after their copy.

FLUSH
~~~~~

Writing 1 to CTRL.FLUSH flushes the schedule in the first cycle after the write. Every layer that
has not started is discarded, whether decided, deferred or still arriving, and what it owes leaves
O as set out under "Owed energy". If the intake is in a layer, it closes that layer as discarded,
and in either case it drops beats up to the next shot header. A beat accepted in the flush cycle is
flushed with the rest, even a shot header, which then starts no shot. A pulse accepted in the flush
cycle is not written to the queue and does not enter LIFETIME. The running layer plays to its end,
and a layer whose T is the flush cycle has started and plays to its end as well. A flush increments
ABORTED once and writes one abort entry with cause flush, carrying the shot id of the last layer
estimated before the flush and tag 0.

ENABLE
~~~~~~

While CTRL.ENABLE is clear, ``s_axis_tready`` is low. Queued layers are still decided and played.

STATUS
~~~~~~

TRIPPED mirrors the trip state. DROPPING is set while the intake drops beats. IDLE is set when
no layer is queued or running and the intake is not inside a layer. RUNNING is set while a layer
plays.

Observation points
------------------

The testbench may observe these nets of ``mpc_top`` read-only, to measure the accuracy targets
and to time layers. Their timing is given in the microarchitecture document. Layers are given
descriptors in stream order, so the n-th layer header since reset that takes a descriptor (see
"Format errors") holds descriptor n mod 8.

.. list-table::
   :header-rows: 1

   * - net
     - meaning
   * - ``est_rec_valid``, ``est_rec_desc``, ``est_rec_pulse``, ``est_rec_bias``, ``est_rec_tag``
     - a layer's record: pulse energy E and bias estimate G, stage s in bits 48s+47:48s
   * - ``est_rec_kept``, ``est_rec_reach``
     - the same record's kept estimate GK (as ``est_rec_bias``) and LEAD + V + 24
   * - ``adm_charge_valid``, ``adm_charge_desc``, ``adm_charge_bias``
     - the charged bias estimate of a layer, in the cycle it is added to OB, also when a discard
       wins over the admit in that cycle
   * - ``thm_publish``, ``thm_model``, ``thm_h1``, ``thm_h2``, ``thm_trim``
     - the published M, H1, H2 and trim (49 bits a stage), new in the cycle of ``thm_publish``
   * - ``thm_pend``, ``thm_bias_valid``, ``thm_bias_dep``
     - pending deposits D, and bias_w in the cycle it enters D
   * - ``adm_dep_valid``, ``adm_dep_pulse``
     - a layer's pulse energy deposited into the open window
   * - ``adm_admit``, ``adm_discard``
     - per-descriptor decision bits
   * - ``pb_start_valid``, ``pb_start_desc``, ``pb_end_valid``, ``pb_end_desc``
     - cycle T of a layer and its last cycle
   * - ``reg_time``
     - TIME

Resources that requests can meet on
-----------------------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - APB write of a counter and its increment
     - cleared, then incremented (reads 1)
   * - APB write 1 to an IRQ_STATUS bit and its hardware set
     - the bit stays set
   * - COMMIT against an evaluation
     - the decision group is copied between two evaluations, so an evaluation uses one set of
       decision parameters
   * - COMMIT against a layer arriving
     - the estimate group is copied after the layer's last beat is estimated, so the layer uses
       one set of estimate parameters
   * - shadow write against a pending commit
     - the write is refused with ``pslverr``, so a copy never meets a shadow write
   * - abort against admit, or against a layer completing
     - the discard wins
   * - an active source against TRIP_CTRL.CLEAR
     - the trip stays set
   * - log push against pop
     - both, the pop first
   * - several log entries in one cycle
     - all kept, in the order trip, admission, format error
   * - a flush and a trip abort in one cycle, or a trip abort and a budget abort of another shot
     - each is carried out and counted, so ABORTED rises by each one. A budget abort in the cycle
       of a flush is never counted, because the flush discards its layer (next row).
   * - an admit or a budget abort of a layer that a flush or trip abort discards in the same cycle
     - the discard wins, and the admit or budget abort is neither counted nor logged
   * - a format error in the cycle in which an abort of the intake's shot arrives
     - the order is free: the error may or may not be counted
   * - a trip in the cycle in which a layer starts
     - the layer counts as running, so it is stopped and its shot aborted
   * - a beat against FLUSH
     - a beat accepted in the flush cycle is flushed
   * - trip against a wake in the same cycle
     - the gate wins, and the wake is cleared
   * - layer end against admit of a later layer
     - the admitted layer's generators are not gated when its admit bit rises in or before the
       last cycle of the layer ahead and its wakes begin in the cycle of that bit. Otherwise they
       can be gated and woken again within its window.
