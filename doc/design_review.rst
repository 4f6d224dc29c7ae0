Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. They
worked concrete cases through the plan and reported only faults they could show. A second
reading of the plan added cases S1 to S5. The specification as changed for S1 to S5 was then
reviewed again in the same way, which gave A1 to A14. A review of the finished design found C1
to C3, and the specification as changed for C1 and C2 was read by one further reviewer, who saw
only the requirements and the changed sections and gave B1 to B12. A line-by-line reading of
the owed-energy, admission, shadow, register, wake and playback RTL against the specification
gave D1 to D8. The kept bias estimate that now answers B2 was read by one more reviewer, who saw
only the requirements and the changed sections of the specification (the energy estimate, the
admission unit with its owed energy, bias charge and budget invariant, and the wake rule they
refer to), and gave K1 to K7. Three faults of release 1.0 that were shown at the ports are L1 to L3. The
mends of L1 and L2 were each read by one more reviewer, who saw only the requirements and the
changed sections of the specification and the plan, and gave W1 to W3 and U1 and U2. Each row gives the failing case, its severity, the fix now in the design, or the
reason for none, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A layer starts in the middle of a thermal window. Its energy leaves the owed term but
       reaches the published model only about 90 cycles later, so a layer decided in that gap is
       admitted against a model that misses the energy.
     - serious
     - The thermal model publishes the pending deposits D with M, and the projection is
       M + D + O + E + G. A deposit is in exactly one term in every cycle.
     - ``word_decide_while_running``, ``word_random_admission``
   * - R2
     - A queue slot freed at its last read is refilled while its layer still runs, so its length,
       record and decision bits are overwritten and its end retires the wrong layer.
     - serious
     - Layer metadata lives in eight descriptors freed only at the layer's end, or when a
       discarded layer reaches the head. Event entries alone are freed at read.
     - ``layers_40x32``, ``random_101``, the ``intake_desc`` proof
   * - R3
     - A generator used by layer k and by a queued admitted layer k+2 is gated at the end of k
       because only k+1 is considered, and k+2 starts with it off.
     - serious
     - A generator is never gated while a running or planned layer uses it. Awake state,
       readiness and gating come from one registered power state.
     - ``wake_directed`` (gating while a later layer is planned)
   * - R4
     - Bias folded into the layer energy is deposited at the layer start and again per awake
       cycle, so the model drifts upward.
     - serious
     - Pulse and bias energy are separate everywhere. Only pulse energy is deposited per layer,
       and bias enters the model only from awake cycles.
     - ``word_bias_once``
   * - R5
     - A short layer behind a 20,000-cycle layer is admitted early and its generators are woken
       at once, staying awake about 75 times longer than the bias estimate assumes.
     - serious
     - Wakes begin no earlier than the nominal start minus LEAD minus the wake window, and the
       bias estimate charges length + LEAD + the wake window.
     - ``wake_directed`` (a 200-cycle layer behind a 20,000-cycle layer)
   * - R6
     - A trip gates power at the pins but the wake unit keeps its awake set, so on clear 56
       generators rise in one cycle.
     - serious
     - A trip clears the power state, readiness and planning of every gated channel. The limiter
       counts rising edges after the trip gate.
     - ``trip_rewake``, ``wake_directed``
   * - R7
     - An abort of shot S1 arrives while the intake is already in S2 and drops S2, or misses a
       layer of S1 that is still arriving.
     - serious
     - An abort carries an internal shot sequence number. The intake drops only while still in
       that shot, and every held or arriving layer of the shot is discarded. A discard wins over
       an admit or a completion in the same cycle.
     - ``abort_next_layer``, ``abort_next_shot``
   * - R8
     - Four wakes just before a reset and four just after put eight rising edges in 27 cycles.
     - serious
     - The limiter leaves reset full, so no wake is issued in the first 32 cycles after reset.
     - ``wake_reset``, ``wake_directed``
   * - R9
     - 40-cycle layers of 32 pulses with two fixed slots leave an idle gap after every layer.
     - serious
     - A circular store of 512 events with eight descriptors runs short layers far enough ahead.
     - ``layers_40x32``
   * - R10
     - An 18-bit filter fraction cannot reach a time constant of seconds at a 64-cycle update.
     - serious
     - c1 and c2 are 32-bit fractions.
     - ``word_c1_seconds``
   * - R11
     - An empty layer has no last event, so with freeing at the last read it is never freed and
       two delays hang the intake.
     - minor
     - Descriptors are freed at the layer's end, which an empty layer has.
     - ``empty_layers``
   * - R12
     - An 18-bit coefficient makes 16 x 18 multiplies, and the partial-product sum has no stage.
     - minor
     - The coefficient's top two bits are shift-adds, and the sum has its own stage.
     - ``estimator_extremes``, ``estimator_random``, ``make synth``
   * - R13
     - A commit during the thermal pass gives the two sections different c1 values.
     - minor
     - Parameters are latched at the window boundary. LEAD is latched per layer.
     - ``thermal_commit``, ``word_commit_mid_window``
   * - R14
     - With COOLDOWN shorter than a publish period, re-evaluations see the same M and DEFER_MAX is
       used up at once.
     - minor
     - A deferred layer is evaluated again only after COOLDOWN and a new publish.
     - ``word_cooldown_publish``
   * - R15
     - A ready time compared against a wrapping counter reads as reached at once.
     - minor
     - Timers are countdowns or compare modulo their width.
     - ``wake_random_1`` to ``wake_random_4``
   * - R16
     - A 257th pulse would address the next layer's entries before the check flags it.
     - minor
     - The format check blocks the offending write itself.
     - ``format_pulse_257``
   * - R17
     - A 64-bit log entry leaves a 24-bit timestamp that wraps every 37 ms.
     - minor
     - Log entries are 128 bits with a 48-bit timestamp.
     - ``log_fill``
   * - R18
     - A layer behind a deferred one cannot be decided within 32 cycles of its last beat.
     - minor
     - The bound runs from the later of the last beat and the admission of the layer ahead.
     - ``admission_directed`` (first decision within 32 cycles)
   * - S1
     - Admitted layers B and C behind a running layer are discarded by a trip and never leave the
       owed energy, so after a few trips nearly every shot aborts.
     - serious
     - Everything a discarded admitted layer still owes leaves O at the discard, so O is zero
       whenever no admitted layer remains.
     - ``word_trip_owed``, ``admission_directed``
   * - S2
     - Pulse energy deposited at the start of a 65,000-cycle layer decays for 60,000 cycles
       before the pulses play, so the next layer is admitted against a model that is far too
       cool.
     - serious
     - A layer's pulse energy stays owed until the layer ends and is deposited then. The pulses
       play at or before the end, so the model never runs cooler than the plant on this account.
     - ``word_late_pulses``
   * - S3
     - With LEAD = 200, wakes planned only for the next layer leave about 100 idle cycles between
       short layers that alternate channels.
     - serious
     - Wakes are planned for every admitted queued layer from its nominal start, and gating
       spares every planned layer's generators.
     - ``wake_directed`` (eight 100-cycle layers, LEAD 200)
   * - S4
     - A thermometer trip can be cleared between samples while the stage is still too hot.
     - serious
     - Each stage keeps an over-limit bit that only its own samples change, and a clear fails
       while it is set.
     - ``trip_therm_clear``
   * - S5
     - A running layer's bias is counted in full in O while it is also deposited, so a layer that
       fits is deferred and its shot aborted.
     - serious
     - Each window's bias is subtracted from the running layer's owed bias as it enters D,
       stopping at zero.
     - ``word_bias_running``
   * - A1
     - With no layer running, every admitted layer's wakes begin at admission, so a 10-cycle layer queued behind a 20,000-cycle one keeps its generator awake for the whole of it.
     - serious
     - With no layer running only the oldest admitted layer wakes at admission, and later layers are planned as if it started in the current cycle.
     - ``wake_idle_plan``
   * - A2
     - The bias estimate's awake bound leaves out the eight cycles of planning slack and the gating delay after the layer ends.
     - minor
     - The bound is length + LEAD + W + 10.
     - ``estimator_bias``
   * - A3
     - One sentence spares generators of layers whose wakes have begun, another those of every admitted layer, which lets a generator stay awake unbounded.
     - serious
     - A layer is planned once its wakes have begun and stays planned until it ends or is discarded. Only planned and running layers spare their generators.
     - ``wake_directed`` (gating while a later layer is planned)
   * - A4
     - A layer deferred with LEAD 64 is admitted after a commit of LEAD 1000, and its generators wake 936 cycles earlier than its bias estimate allows.
     - serious
     - The wake unit latches LEAD when the layer closes, which is the value its estimate used.
     - ``wake_lead_commit``
   * - A5
     - A commit waits for the first decision of a layer queued behind a deferred layer, so raising a budget cannot help the deferred layer and the stream waits up to DEFER_MAX x COOLDOWN cycles.
     - minor
     - No change. Waiting keeps every layer's first decision on its own side of the commit, as the architecture requires. The wait is specified.
     - none, no change
   * - A6
     - A shot sequence number per shot header wraps after 256 empty shot headers while a layer is deferred, so a budget abort discards a later shot.
     - serious
     - The number advances at the first layer header of each shot, and an abort matches the intake's shot only once it has a layer.
     - ``intake_sequence``
   * - A7
     - A limiter that counts rising edges of gen_power_en cannot see the two grants still in flight and allows a fifth wake.
     - serious
     - The limiter counts its own grants. Already so in the design, and the specification now says it.
     - ``wake_random_1`` to ``wake_random_4`` (limit checked at the pins)
   * - A8
     - Clearing READOUT_EXCEPT during a trip gates the readout generators, and a trip clear could then raise eight of them at once.
     - serious
     - The wake unit clears the power state of every gated channel in every cycle of a trip.
     - ``wake_readout_except_trip_1``
   * - A9
     - Four pulses per cycle cannot be sustained from an intake of one beat per cycle.
     - minor
     - No change to the interface. Four pulses per cycle is stated as the peak that the store sustains while it holds the layers ahead.
     - ``four_per_offset``
   * - A10
     - Saturating running sums lose energy when they are decremented after saturating.
     - minor
     - No change. O stays below the budget because every admit requires P within budget, and D saturates only when two windows deposit 2^48 or more.
     - none, no change
   * - A11
     - The deposit cycle of a layer ending in the last cycle of a window differs between the two documents.
     - minor
     - A layer deposits in the cycle after its last cycle, into the window holding that cycle.
     - ``word_random_energy`` (deposit window checked)
   * - A12
     - At a layer change, the last window of the ended layer's bias is in no term for a few cycles and is then subtracted from the next layer as well.
     - minor
     - Fixed by C1. Bias is taken from the front of the owed queue, and a freed layer's
       remainder leaves only with the second bias_w after its free.
     - ``word_layer_change_edge``, ``a_budget_bound``
   * - A13
     - A flush or trip that discards seven admitted layers cannot release their owed energy in one cycle at 450 MHz.
     - minor
     - Releases take one descriptor per cycle, and evaluations wait until they are done.
     - ``admission_stress_1``
   * - A14
     - A supply flag that is high through a reset reaches the trip only after the synchronizers fill, so drive is enabled for a few cycles.
     - minor
     - No change. No generator can be powered in that time, because no wake is issued in the first 32 cycles. The exception is specified.
     - none, no change
   * - C1
     - The projection can under-count. Bias is attributed by window, so at a layer change it
       misses up to two windows of bias, and overlapping wake windows let the limiter delay a
       layer past its nominal start while its generators stay awake longer than its estimate.
       A layer admitted at a budget's edge then takes the stage over its budget.
     - serious
     - Wakes are planned one layer at a time from exact expected starts, so a layer starts within
       LEAD + W + 8 cycles of its first wake and B bounds the cycles charged to it. G rounds up
       and adds one LSB per window. Bias is taken from the front of a queue of the admitted
       layers' estimates, and a freed layer's remainder leaves with the second bias_w after its
       free. The budget invariant is specified and asserted.
     - ``word_wake_overlap_edge``, ``word_layer_change_edge``, ``wake_queued_wakes``,
       ``wake_ahead_waiting``, ``a_budget_bound``, ``a_bias_covered``,
       ``a_start_within_window``, ``a_power_charged`` (assertions in every test)
   * - C2
     - A COMMIT waits until every layer before it has had its first decision. Behind a deferred
       layer the stream stalls for up to DEFER_MAX x COOLDOWN cycles, and a budget raised to
       release the deferred shot cannot reach it.
     - serious
     - The shadowed registers form an estimate group, copied at a stream layer boundary once the
       estimator has drained, and a decision group, copied between two evaluations. No copy
       waits for a decision.
     - ``word_commit_deferred``, ``word_budget_mid_layer``, ``commit_mid_layer``,
       ``a_commit_between_evaluations``
   * - C3
     - The admission unit and the register block are past the split size.
     - minor
     - Owed energy moved to ``mpc_owed`` and the shadowed parameters with the commit to
       ``mpc_shadow``, each with its own checker.
     - ``admission_directed``, ``admission_random_1`` to ``admission_random_4``, ``registers``
   * - B1
     - Several short layers are freed between two takes of bias_w, and the rule that both later
       takes are "taken from it first" cannot hold for all of them, so remainders pile up.
     - serious
     - Wording. The remainders of every layer freed before the previous take leave together at
       the next take, which the two cumulative counters of the queue already did.
     - ``admission_directed``, ``a_mark_retires``
   * - B2
     - Dense short layers on generators that never sleep are each charged LEAD + W + 10 cycles
       of bias on top of their length, and a freed entry waits up to two windows, so a dense
       calibration sweep can be deferred for bias that is never drawn.
     - serious
     - Each layer carries a kept estimate GK beside G. It charges the generators shared with the
       previous layer of the stream for the layer's length, 10 cycles and the start gap, and
       forms the wake window from the others alone. An evaluation charges GK while the previous
       layer is admitted and has not started, or runs with LEAD + V + 24 cycles to come. Dense
       sweeps are now charged 1.08 to 1.13 times the bias they deposit, where G alone charged
       2.3 to 4.8 times, and a remainder still waits up to two windows.
     - ``sweep_shared16``, ``sweep_shared64``, ``sweep_alternate``, ``kept_*``, the charge
       monitor, ``a_budget_bound``, ``a_bias_covered``
   * - B3
     - A publish raises M + D + O when M is taken as the second section's state alone.
     - serious
     - Not a fault of the design. M is the sum of both sections and the trim, so a publish
       never raises M + D (section Update).
     - ``a_budget_bound`` (word tests with the second section)
   * - B4
     - A flush that discards a layer under evaluation can leave its energy owed, and the
       specification named no release for a trip-stopped layer.
     - serious
     - The specification lists every discard of an admitted layer (flush and trip abort) and
       says that a discard cancels an evaluation under way, as the decision stage already did.
       A stopped layer deposits its whole E.
     - ``admission_directed``, ``word_trip_owed``, ``a_owed_zero_when_nothing_owed``
   * - B5
     - A grant in flight for a layer discarded in the same cycle powers a generator that no
       layer uses and that is never gated.
     - serious
     - No change needed. A grant to a killed layer is suppressed in its discard cycle, and the
       gating event clears the power state of granted generators. Every powered generator must
       be charged to a layer.
     - ``a_power_charged`` (every test)
   * - B6
     - Software writes new budgets and coefficients while the estimate copy of an earlier commit
       waits, and the estimate copy then pairs new coefficients with old budgets.
     - serious
     - A write to a shadowed register while a commit is pending completes with PSLVERR and
       changes nothing.
     - ``word_budget_mid_layer``, ``ap_shadow_write_refused`` (every test)
   * - B7
     - The estimate copy waits for the open layer's last beat, which can wait for room in the
       queue behind a deferred layer.
     - minor
     - The specification says so. The decision copy never waits, so a raised budget still
       releases the deferred layer.
     - ``word_commit_deferred``
   * - B8
     - The decision-copy bound depends on the evaluation length, and the first-decision bound
       did not say whether its two extensions add.
     - minor
     - Each extension is up to eight cycles and they add.
     - ``mpc_top_sva`` first-decision bound (every top-level test)
   * - B9
     - With BUDGET = 2^48 - 1 a saturated projection passes.
     - minor
     - Not a fault. The projection is formed one bit wider than its terms without saturation.
     - ``word_full_scale``
   * - B10
     - After a commit of biases or LEAD the specification did not say when the invariant holds
       again.
     - minor
     - It holds again for a stage once every layer admitted before the change has been freed and
       a later bias_w has been taken within the bias of the layers freed after them, or once
       nothing has been owed for two bias_w (an excess of an older layer is taken from the layers
       behind it). The assertion re-arms per stage under that condition.
     - ``a_budget_bound``
   * - B11
     - With the trim on, an empty layer can be deferred and finally abort its shot.
     - minor
     - No change. An empty layer is decided like any other, so the layers of a shot keep their
       order.
     - none, no change
   * - B12
     - A stopped layer is charged for two cycles after the stop while power may fall later, and
       the specification said nothing of reset for the new state.
     - minor
     - A reset clears O, the queue, every grant and a pending commit. Every powered generator
       must be charged to a layer, including after a trip stop.
     - ``a_power_charged`` (trip tests)
   * - D1
     - A layer admitted in the last cycle of the layer ahead has not begun its wakes when the
       keep set is formed, so a generator it shares with that layer is gated and woken again.
     - serious
     - The keep set holds a layer that begins its wakes in the cycle of the end, and a layer
       whose window is open with no generator asleep begins in the cycle of its admit bit. An
       admit bit that rises after the end can still see the shared generators gated, which the
       collision table now states.
     - ``wake_end_admit``, ``collide_end_admit``, ``a_planned_not_gated``, ``a_admit_begins``
   * - D2
     - The budget bound and bias cover assertions stayed off after any commit, trip or nonzero
       trim until nothing at all was owed, so the edge tests checked no admission.
     - serious
     - The checks stop at a trip or at a commit that changes biases or LEAD, and re-arm per
       stage by the rule of B10. A nonzero trim or a budget change stops only the bound until the
       next admission. The checker prints how often each was armed.
     - ``a_budget_bound``, ``a_bias_covered`` (random tests check 771 to 1,596 stage
       admissions each)
   * - D3
     - A trip set in a running layer's last cycle was not reported as a stop, so an underrun was
       counted while admission aborted the shot.
     - serious
     - The stop includes the layer's last cycle, and a stop counts no underrun.
     - ``playback_trip_edge``, ``collide_trip_end``, ``formal/playback.sby``
   * - D4
     - An evaluation whose sample falls in the cycle of a flush or trip discard of an admitted
       layer keeps that layer's E in O.
     - minor
     - Such a discard cancels the evaluation.
     - ``case_discard_sweep`` in ``admission_directed``, ``a_no_sample_while_leaving``
   * - D5
     - The underrun assertion restated the RTL rule with the same registered bits.
     - minor
     - Rewritten from the specification's definition at the unit's ports.
     - ``a_underrun_next_waits`` (playback unit tests)
   * - D6
     - A bias-cover term in the owed checker was computed and never asserted.
     - minor
     - Removed, because the admission checker asserts the cover under the conditions in which
       it holds.
     - ``a_bias_covered``
   * - D7
     - Eight admitted layers discarded at once leave OE in ten cycles, not the eight the
       specification gave.
     - minor
     - The specification states ten cycles. Two releases per cycle would cost a second 192-bit
       select for latency that no evaluation sees.
     - ``case_flush_eight`` in ``admission_directed``, ``a_release_in_time``
   * - D8
     - FLUSH said everything a flushed layer owes leaves O at once, while Owed energy keeps its
       bias in OB until the layers ahead are freed.
     - minor
     - Wording. FLUSH refers to Owed energy.
     - none, text only
   * - K1
     - The wake rule counted a generator that the previous layer had been granted but that was
       not yet powered as asleep, so the next layer's wake window could be formed from more than
       m generators and its unshared generators charged beyond BW.
     - serious
     - Wording. n counts the generators neither powered nor granted in the cycle the wakes
       begin, as the wake unit counts them from its grant state after two cycles without a
       grant.
     - ``a_kept_wake_window``, ``a_start_within_window``, ``kept_wake_overlap``
   * - K2
     - A discard of the previous layer after the next one was charged GK would leave the kept
       generators to be woken again.
     - serious
     - Not a fault of the design. A flush discards every layer that has not started, so it never
       keeps the next layer, and a trip abort, which can, is outside the invariant. The
       specification now says so.
     - ``kept_discard_ahead``, the charge monitor
   * - K3
     - The invariant counted commits from the admission, but a deferred layer keeps the estimate
       it was given at its close, so a commit of biases between the two broke the bound.
     - serious
     - Wording. The premise counts from the estimate. The bound assertion already treats every
       layer recorded before a commit as stale.
     - ``a_budget_bound``
   * - K4
     - The kept argument relied on two latencies that no rule stated.
     - minor
     - The specification states them: the admit bit rises six cycles after the evaluation's
       first cycle, and a layer next in line begins its wakes within four cycles, plus one for
       each discarded layer ahead and, after a trip has restarted the walker, one for each begun
       layer ahead that waits behind a layer still being granted wakes. The checker of the
       second found both extra cycles, which the first wording missed, the second only in the
       long random tests.
     - ``a_admit_after_start``, ``a_next_begins``
   * - K5
     - The kept argument gave a start gap of V + 10 - Lp for a running previous layer, where it is
       zero, listed a previous layer that is not admitted, which cannot occur, and the cap on BK
       never binds when a generator is kept.
     - minor
     - Wording for the first two. The cap stays in the formula, and the specification notes that
       it only applies where every k_c is 0.
     - none, text only
   * - K6
     - A commit of LEAD alone cannot break the invariant, because LEAD is latched per layer at
       its close.
     - minor
     - No change to the premise, which stays a sufficient one. The checker now stops the bound
       only at a copy that changes biases or LEAD, so edge tests that copy new budgets after
       their layers were estimated keep it armed.
     - ``a_budget_bound`` in ``kept_wake_overlap`` and ``word_wake_overlap_edge``
   * - K7
     - The expected start of a layer left with no layer ahead after a discard was not defined.
     - minor
     - Wording. It is the running layer's end, or the current cycle when none runs, as the wake
       unit already takes it.
     - ``kept_discard_ahead``, ``a_next_begins``
   * - L1
     - With LEAD 200, a layer B on generator 7, which the running layer A keeps awake, is admitted
       37 cycles before A ends. B starts 169 cycles after A ends, because its readiness count was
       loaded with LEAD when its wakes began, however long its generators had been awake.
     - serious
     - Readiness counts from the last wake of the layer's generators. Each channel keeps an awake
       age, and a minimum over the layer's mask at its close sets the count.
     - ``ready_kept``, ``ready_kept_pair``, ``ready_kept_end``, ``wake_awake_close``,
       ``a_ready_not_early``, ``a_ready_not_late``
   * - L2
     - A flush, or a budget abort of the shot, 2 to 12 cycles before the running layer ends, while
       the records of the layers behind it are still in the estimator. Those layers read as
       undecided until their records arrive, so UNDERRUN counts one at the end.
     - serious
     - Admission follows each layer from its header and discards it at the flush or abort,
       whether or not its record has arrived. The record is dropped on arrival.
     - ``underrun_flush_discard``, ``underrun_abort_discard``, ``admission_flight``,
       ``a_discard_before_record``, ``a_flush_discards_closed``, ``a_abort_discards_closed``
   * - L3
     - The layout report of a layout with -100 ps setup slack at WC, -15 ps hold slack at BC and two
       router violations printed them and passed. Setup at BC and hold at WC were not reported.
     - serious
     - The report reads setup and hold at both corners and fails on negative slack at either and
       on any router violation.
     - ``make pnr``, checked by hand on reports of each failing kind
   * - W1
     - A generator wakes in cycle W with LEAD 200. The start rule allowed the layer to start at
       W + 200, but it starts at W + 205, and on settled generators six cycles after its admission.
     - serious
     - Wording. The specification states LEAD + 5 and six cycles after the admission.
     - ``ready_kept_fresh``, ``ready_kept_end``
   * - W2
     - With LEAD 0, a layer of one cycle ahead waits for a wake, and the layer behind it, admitted
       nine cycles before that layer's end, begins its wakes only after the last grant ahead and
       starts one cycle late. The plan promised back to back from its admit bit.
     - minor
     - Wording. Back to back needs the layer's wakes to begin six cycles before the layer ahead
       ends.
     - none, text only
   * - W3
     - The start rule named the admit entry's TIME, which the build without the log does not have.
     - minor
     - Wording. The rule names the admission, with the entry's TIME where the log is built.
     - none, text only
   * - U1
     - The plan sized the count of records to skip for a descriptor freed twice before its late
       record arrives, which cannot happen: the record arrives 11 cycles after the close, and the
       descriptor is freed again no earlier than 18 cycles after it.
     - minor
     - The count keeps two bits, and the checker asserts that it never exceeds one.
     - ``a_skip_at_most_one``
   * - U2
     - A budget abort of the next layer's shot decided in the last cycle of the running layer still
       counts an underrun, because the discard shows from the next cycle.
     - minor
     - Wording. The specification states it under Underrun.
     - ``underrun_abort_discard`` (offset 0)
