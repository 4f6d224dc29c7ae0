Verification
============

The block is verified at two levels. The hardest units (intake, playback, estimator, thermal
model, admission, wake scheduler with the trip unit) and the event log have testbenches of their
own with an independent model in the bench. The top-level testbench drives the block through its
ports only and checks it against reference models written from the interface specification.
Bound checkers hold the concurrent assertions of every unit and run in every test. Every test
runs in the simulator, and ``make test`` runs them all.

The log's testbench (dv/unit/log) drives the log's inputs directly, because no stimulus at the
ports overruns its staging queue. It offers trip, admission and format error entries in the same
cycles for long spells, with the log full and with it open, and compares the count, LOST, the
head entry and both events with a model in every cycle. Every entry read must also be one
offered after the previous entry read, and the entries read, held and lost must add up to those
offered. It defines ``MPC_SVA_LOG_OVERRUN``, which leaves out the checker's assertion that the
staging queue never overflows.

Top-level testbench
-------------------

The testbench in dv/tb is module based. Bus-functional models drive the APB port
(``apb_master``, with random idle cycles between transfers), the schedule stream with random
``tvalid`` gaps and single beats held back (``axis_source``) and the supply flags
(``supply_monitor``). The generator bank model (``gen_bank``) checks every issued pulse and
every edge of ``gen_power_en`` and ``gen_drive_en``: no pulse on a channel without drive and power,
power for at least LEAD cycles before a pulse and through its duration, no overlap on a channel,
at most one wake per cycle and four in any 32 cycles, also across resets. A thermal plant in
real arithmetic (``thermal_plant``) turns the issued pulses and the awake generators into
thermometer samples.

The monitors of the testbench record events on the rising edge of the clock, and the test
threads wake on the same edge. The simulator and Verilator run them in different orders, so a test
that reads or clears the records of the edge on which it woke first waits for the falling edge.

Two reference models give the expected values:

- ``mpc_ref_pkg`` is the bit-exact transaction-level model of the path. It applies every format
  rule, predicts the store contents, descriptors, pulses, counters and log entries of each layer,
  and computes E, G and LIFETIME exactly, each layer with the estimate group committed before its
  header. The scoreboard replays every test through it (see "Path check").
- dv/model holds a bit-exact integer model and a float64 NumPy model of energy, bias, the thermal
  model, the trim and the projection. The word-side tests write a trace of the observation
  points and ``check_trace.py`` compares it with both models. It fails a test when a value is not
  bit-exact, when the float distance passes 2^-16 of full scale, or when a decision differs from
  the float model outside a margin of 2^-12 of the budget. Decisions inside that margin are listed.

``check_trace.py`` replays the intake from the accepted beats with every format rule, the flushes
written on the APB port and the aborts, so it knows which headers took descriptors, which pulses
each layer wrote and how each layer ended. A budget abort is taken from the abort entry in the log,
placed four cycles before its stamp, or from the discard bit, placed in the cycle before the bit
because a decision bit shows in the cycle after its decision. A trip abort is taken from a layer
that ends before T + length - 1 or that a trip abort entry names. As in the path check, beats of an
aborted shot accepted within eight cycles of the abort are judged by the records. E and G of every
record, also of a layer closed as discarded, must match the pulses it wrote, LIFETIME must match
every written pulse, and a layer stopped by a trip must deposit its whole E when it stops. The
trace also records the falls of ``gen_drive_en``, and each stop must be followed by one within four
cycles, with no layer running through it. A beat accepted from the second cycle after ENABLE was
cleared fails the test.

The owed energy is a queue of bias estimates in stream order, built with the earliest and with
the latest timing that the interface allows, and a decision must match one of the two. When a
flush or trip abort discards an admitted layer that has not started, its E leaves O between the
cycle before its discard bit and ten cycles after it. Its bias stays in the queue until the
layer is freed, which is when every layer ahead has been freed, and leaves with the second
bias_w after that. A discard whose bit was lost at the head of the queue is placed between its
cause and the stamp of its log entry. A trace with the option ``invariant`` is also checked in
every cycle after the first admission for M + D + O <= BUDGET, with the published M, the observed
D and the earliest O.

Each record also carries the kept estimate GK and the reach LEAD + V + 24, which must match the
models as G does. A charge shows one cycle before its admit bit, which rises six cycles after the
first cycle of the admitting evaluation. The previous layer of the stream is read for the charge
rule in that first cycle, with the admit and discard bits as they show, and the charge must equal
the one estimate the rule gives there. A charge without an admit bit must belong to a layer whose
discard bit shows within eight cycles of it. Its rule is read five cycles before the charge, and
its bias stays owed until the layer is freed. Only a discard of the previous layer between its
cause and its bit allows either estimate, because the trace does not show when admission takes
the discard. A deferral or abort is projected with every estimate the rule allows in the cycle
before each sample cycle that the evaluation allows, and an admission with the charge it made.
The trace carries ``est_rec_kept`` and ``est_rec_reach`` as two more record fields, a ``charge``
line per charge and the option ``kept``. A trace without that option is checked with G charged at every
evaluation.

A reset splits the trace. TIME starts again from zero, and the checker starts every model again
from the reset values. The part before the reset is checked up to it without LIFETIME, and a
decision after the last log entry read before the reset is not timed, because the reset loses
the entries still held in the block. ``word_reset_traffic`` (in dv/tests_long.list) runs tight
budgets through a reset with beats still arriving.

Without the log a deferral leaves no trace, so a first admit bit after the 32-cycle bound may
belong to a later evaluation. Such a bit passes only when the layer projects over a budget in
some cycle between its record and the bound, so that a deferral can explain it. It is then
counted as not verifiable and listed in the summary, and the admit itself is still checked
against the models.

The interface gives no bound for a re-evaluation. The checker requires it within 40 cycles after
it became due, which is the first-decision bound with one commit copy, and has seen at most 9.
A deferral entry is stamped up to two cycles after the deferral, so a publish in those cycles may
come before the deferral, and the layer is then due only after the next publish.
``word_wake_overlap_edge`` queues three layers of 16 sleeping generators behind a running layer,
and ``word_layer_change_edge`` starts a short layer in mid-window straight after a long one and
offers a layer one LSB over the edge as the long one ends. Both admit layers exactly on or one LSB
inside the budgets, with no heat decay and no trim, and check that M + D stays within the budgets
once every layer has ended. ``word_commit_deferred`` commits a raised budget while a deferred
layer waits out a COOLDOWN of 2000 cycles, and checks that the commit completes and the stream
flows without waiting for that layer. ``word_kept_running`` queues a layer that shares two
generators with a running layer of 3000 cycles, with the budget exactly on its GK while 2000 cycles
are left, one LSB under it, and on GK again with under 150 cycles left, where G is due.

Path check
----------

The scoreboard collects the accepted beats, the APB writes, the records, starts and ends, the
rising edges of the admit and discard bits and the cycles in which ``gen_drive_en`` falls and
rises. After a test it replays them through ``mpc_ref_pkg`` in cycle order. A decision bit is
replayed in its decision cycle, the cycle before it shows, and a trip in its set cycle, the cycle
before ``gen_drive_en`` falls. Within a cycle the starts, ends, trips and logged aborts come
first, then a flush, then the decisions and then the beats, so a beat accepted in the flush cycle
is flushed.

The path check also compares GK and the reach of every record with the reference. Every admit
bit must follow an ``adm_charge_valid`` of its descriptor by one cycle, and the charge rule is read
six cycles before the bit, in the first cycle of the admitting evaluation. A charge without an
admit bit is matched to a discard bit of its descriptor within eight cycles, because the discard
won over the admit, and its rule is read five cycles before the charge. The charge must be the
estimate that the rule gives in that cycle. A discard of the previous layer between its cause and
its bit allows either estimate, because the testbench cannot see when admission takes it. The last layer of an epoch that ends without a reset stays the
previous layer of the next epoch's first layer.

The reference gives every layer that takes a descriptor its fate:

- a format error closes the layer as discarded and drops beats up to the next good shot header,
- a flush discards every layer that has not started and drops beats in the same way,
- a budget abort discards the layer that caused it and every later layer of its shot, queued or
  still arriving, and a trip does the same for the layers after the running one, which it stops,
- every other complete layer must be admitted and must play.

An abort reaches the intake a few cycles after the decision, and the specification gives no
bound for that delay. Beats of the aborted shot accepted within eight cycles of the decision are
therefore judged by the records: a header took a descriptor when its record follows in stream
order, and a pulse was written while the energy of the cut layer's record is not yet reached.
Later beats of the shot must be dropped, and a format error found in those eight cycles may or
may not be counted. A layer whose end comes before T + length - 1 was stopped by a trip, and
``gen_drive_en`` must fall within four cycles of that end. A layer whose last cycle is the trip's
set cycle was running and is stopped, with its shot aborted, whether or not the build has the
log. No layer may run across the fall or start in its cycle.

With the fates known, the scoreboard checks every issued pulse against the reference (lane,
channel, waveform, amplitude, duration and cycle T + offset), that layers start in stream order,
after their admit bit, after the previous layer and never during a trip, and that no pulse of a
malformed, aborted or flushed layer, or of a layer before its admission, reaches a generator. It
also checks the E of every record and the G of every complete layer, every log entry, the
counters, LIFETIME and the IRQ_STATUS bits of aborts, trips, underruns, deferrals and format
errors. A part of a test that a reset ends is checked up to the reset, without the counters and
LIFETIME, against the log entries read before it.

UNDERRUN is predicted from the ends. After a layer ends, discarded layers are passed over, since
they take no time, and the first layer left counts once when its header was accepted before the
end and it has no admit or discard bit. A decision within one cycle of the end, or a header
accepted in the four cycles before it, can go either way, so the prediction is a range and the
counter must lie in it.

The path reference has no thermal state, so it cannot predict a budget decision. In a test that
also writes the word trace, it takes each layer's decision from the observation points: an admit
bit admits the layer, and a discard bit that no flush, trip or format error explains is the budget
abort of that layer's shot. A layer retired at the head of the queue can lose its discard bit, and
then the budget abort entry of the log gives the decision. ``check_trace.py`` checks every one of
these decisions against the word model in the same test, and the path reference predicts
everything that follows from them, which later layers and beats of the shot are dropped and
which play. In a test without the trace the test gives the decisions: every complete layer is
admitted unless the test names it with ``expect_budget_abort``, and any other budget abort fails
the test.

Random tests
------------

``random`` and ``random_budget`` run well-formed schedules with a format error now and then.
``random_mixed`` runs three parts of 150 layers each (``+MIXED_LAYERS`` sets the number):

- the first part has budgets that defer and abort, with DEFER_MAX between 1 and 4, and writes the
  word trace,
- the second part opens the budgets and ends in a reset at a random phase in mid-traffic, with an
  APB read waiting through the reset,
- the third part sends beats from the first cycle after the reset, under the reset settings until
  its first commit.

In every part a second process flushes, trips the block from the droop, overcurrent and
thermometer sources in turn and clears it (sometimes with a clear written while the source is
still active), commits new coefficients, shifts, biases, LEAD, budgets, COOLDOWN and DEFER_MAX
while layers arrive, clears ENABLE for up to 400 cycles, holds the stream, and changes the
``tvalid`` gaps and the idle cycles between APB transfers. The stream mixes empty layers, layers of
one cycle, layers of 256 pulses and random layers, holds the last beat of one layer in twenty back
for 100 to 600 cycles, and ends one shot in 25 with one of eleven format errors. Every layer has a
tag of its own, which the reference uses to match records.

dv/tests.list runs ``random_mixed`` at seed 701 and, from a random initial state, at seed 702.
dv/tests_long.list runs six more seeds with 1,000 layers per part, two of them from a random
initial state, and the seeds of the random tests at which a failure was once found, in every
build. In the simulator one run of dv/tests.list took about a minute on eight jobs, of
which each ``random_mixed`` test took 8 seconds, and dv/tests_long.list took 90 seconds.

Top-level checker
-----------------

``mpc_top_sva`` is bound to ``mpc_top`` and sees only its ports and observation points. Its
assertion ``a_first_decision_bound`` checks the 32-cycle bound on a layer's first decision. The
checker applies the format rules, flushes and shot state to the stream to know which headers take
a descriptor, gives the records to those headers in order, and takes a layer's last beat as the
first ``tlast`` after its header, or its record when a format error, flush or abort closed it
sooner. First decisions in the log go to layers in stream order, so tags decide only for a header
of a shot that an abort meets while it arrives, where a repeated tag leaves the layer not
verifiable (``repeat_tags`` gives every layer the same tag). The bound runs from the later of that beat and the decision of every layer ahead. It grows
by eight cycles when an admitted layer is discarded, which releases owed energy, and by eight more
when a commit is requested, from eight cycles before the bound starts. A decision is an admit or
discard bit, a flush written on the APB port, or the abort of the shot of an earlier layer, seen
as its discard bit or its log entry. A deferral shows only in the log, so a layer without a bit at
the end of its bound must have a defer entry, or a budget or format abort entry, stamped at most
four cycles later. The checker reads the entries as the testbench pops them over APB. Where the
log is absent, lost entries or is not read, such a layer is counted as not verifiable, and the
count is printed when the simulation ends.

Charge monitor
--------------

``charge_monitor`` runs in every top-level test. It applies the rule of "Bias charged to a layer"
to ``gen_power_en`` in every cycle: a powered generator is charged to the oldest admitted layer
that uses it and that did not end, stop or get discarded more than two cycles before. A layer's
wakes are taken to begin with its admit bit. A layer's generators are the channels of its pulses
as they were accepted, and its record is matched to them by tag. The charge is summed per layer
and stage in units of 2^-8 with the active biases, which the monitor follows from the APB writes
and the copy of the estimate group. Once the layer's descriptor is freed and its last charged
cycle has passed, the sum must not exceed 256 times the estimate reported on ``adm_charge_bias``.
A layer that is live across a trip, a reset or a copy that changes a bias or LEAD is not checked,
and the numbers of checked and skipped layers are printed when the simulation ends.

The sweep tests measure the kept estimate on dense schedules. ``sweep_shared16`` and
``sweep_shared64`` queue 120 layers of 64 to 256 cycles on the same 16 or 64 generators, with
bias well above the pulse energy and stage 3 without bias. Over each sweep the charged estimates
of a stage must stay within 1.25 times the bias that entered D from the first wake to two windows
after the last end. A second sweep runs at budgets taken from the G and GK formulas: each budget
is the worst projection that GK allows with eight layers owed and the remainders of three freed
ones, above a bound of M + D for both sections decaying by half per window. The full G of seven
queued layers must exceed it for some layers, every layer must be admitted without a deferral, and
M + D must stay below 80% of each budget. ``sweep_alternate`` alternates two disjoint pools, so
every layer wakes its generators, at budgets that admit about one layer at a time.

The ``kept_*`` tests run the edge cases of the bias bound with a previous layer that shares
generators, so the kept estimate is charged, and check the charge of each such layer against GK
computed from the formulas. ``kept_wake_overlap`` and ``kept_layer_change`` are the kept forms of
``word_wake_overlap_edge`` and ``word_layer_change_edge``. ``kept_end_admit`` admits a layer behind
a queued one around the last cycle of the running layer, ``kept_discard_ahead`` discards the queued
layer by a flush or a trip a few cycles after the decision on the layer behind it, and
``kept_trip_wake`` sweeps a trip over the wake burst of a layer that keeps half its generators.

Cover points
------------

Each cover point below is the case of the directed tests named beside it.

.. list-table::
   :header-rows: 1

   * - cover point
     - tests
   * - every format rule with its outcome, a 257th pulse
     - ``format_*``, ``intake_format``
   * - back-to-back layers with no idle cycle, four pulses on one offset, a 256-pulse layer, empty
       and consecutive empty layers, 40-cycle layers of 32 pulses
     - ``back_to_back``, ``four_per_offset``, ``pulses_256``, ``empty_layer``, ``empty_layers``,
       ``layers_40x32``
   * - abort of a shot while its next layer arrives and while the intake is in the next shot
     - ``abort_next_layer``, ``abort_next_shot``
   * - a layer that lands exactly on a budget and one LSB over
     - ``word_budget_exact``
   * - full-scale amplitude at maximum duration on all 64 channels
     - ``word_full_scale``, ``estimator_full_layer``
   * - a budget write in mid-layer before and after COMMIT, a commit in mid-window, a commit while
       a layer arrives that reaches its decision with the budget and only the next layer with
       the coefficients
     - ``word_budget_mid_layer``, ``commit_mid_layer``, ``word_commit_mid_window``
   * - deferrals running out into an abort
     - ``word_defer_abort``
   * - the kept estimate charged behind a running layer that shares generators, and G when that
       layer is about to end
     - ``word_kept_running``
   * - a trip in the middle of a wake burst and from every other state
     - ``trip_droop``, ``trip_overcurrent``, ``trip_therm``
   * - reset in mid-traffic with an APB access and a beat in the first cycle after reset
     - ``reset_traffic``, ``wake_reset``
   * - each build option
     - ``word_no_section2``, ``word_no_trim``, ``word_no_log``, ``word_all_options``
   * - an underrun after a late last beat, after malformed, flushed and budget-aborted layers
       between, none with the next layer decided, with nothing queued or at a stop, and the
       UNDERRUN interrupt
     - ``underrun``
   * - no underrun after a flush or a budget abort at each of the 24 cycles before the running
       layer ends, with the records of the seven layers behind it still in the estimator
     - ``underrun_flush_discard``, ``underrun_abort_discard``
   * - a layer on a generator that the layer ahead keeps awake, admitted from 97 cycles before
       that layer ends to 3 after, with LEAD 200 and 0, on two kept generators, and on one kept
       and one woken generator
     - ``ready_kept``, ``ready_kept_lead_zero``, ``ready_kept_end``,
       ``ready_kept_end_lead_zero``, ``ready_kept_pair``, ``ready_kept_fresh``
   * - budget aborts, format errors, flushes, trips, commits, ENABLE and backpressure at random
       times, and a reset in mid-traffic
     - ``random_mixed_*``
   * - a staging overrun of the log with the log full and with it open, LOST saturated, and LOST
       cleared in the cycle of a loss
     - ``log_directed``, ``log_staging_*``, ``log_saturate_*``

Code coverage
-------------

Line and branch coverage is measured in Verilator over the top-level tests of dv/tests.list,
dv/tests_word.list and dv/tests_options.list (``make coverage``). Each of the four builds (the
default build and the builds without the second section, the trim and the log) is compiled once
with a counter in every module copy, and its figure is taken over its own tests only. A point of a
copy counts as covered only when that copy reaches it, so each of the four thermal stages and each
of the four estimator stages is counted apart. One more figure counts each source point once over
every copy and build. The run fails when any build is under 90%.

dv/tests_options.list runs a subset of the top-level tests again in each option build, with the
seed moved by 1000, 2000 or 3000, and the directed tests of dv/tb/tests_cover.svh in every build.
``make test`` runs it in the simulator as well.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``cover_registers``
     - every register of the build written with ones and with zeros and read back, with the
       registers of a removed feature reading zero, and every counter cleared by a write
   * - ``cover_thermal``
     - every pulse at E_MAX on every stage, so E, LIFETIME, D, the closed window sum, H1 and H2
       saturate in each stage copy, and the model taken past E_MAX and below zero. The bias is
       committed after the layer's admission, which lets the deposits and the bias pass the
       budget, and a trim of -E_MAX lets a second layer in on top of a saturated H1.
   * - ``cover_start_flush``
     - a flush swept over the end of a layer, so that it meets the start of the next layer in each
       of the three playback stages

Points that a build or a copy cannot reach are listed with their reason in
dv/coverage/exclusions.txt, by line, build, copy and arm. These are the arms fixed by a build
parameter, the saturation of the open window sum, which the admission keeps within the budget, and
the held flush report of the admission, since a flush always takes the report slot. An entry that
matches no point fails the run, and so does a listed point that a test reaches after its reset.
The tests from a random start state can reach such a point once before the reset, and the report
counts those apart. Only passing tests count toward coverage. The figures are in the README.

A test that is known to fail is listed in dv/known_failures.txt with where it fails (the
simulator, the coverage build or both) and why. ``make test`` and ``make coverage`` print such a
test as KNOWN and do not count it, and a listed test that passes fails the run.

The four builds are verilated at once and compiled under one job limit together with the tests.
The default build, which runs the longest test (``word_random_energy``), is compiled first at -O1,
so that this test starts while the option builds compile at -Og. The runtime library is compiled
once for all four. On eight jobs the whole run took 11 minutes, of which the default build took
3.5 minutes and the option builds were done after 8.5.

Mutants
-------

dv/mutants/mutants.tsv holds 41 one-line RTL faults, which are deliberate test bugs applied to a
copy of the tree and never to the design. ``draw.py`` draws them with a fixed seed per unit from
decision logic only (comparators, state updates, arithmetic, handshake and ordering conditions),
never from loop bounds, index widths or reset polarity, and gives each unit a share in proportion
to its logic. ``run.sh`` first checks that the test named in each row passes on the unchanged
tree, then applies the row to a copy and runs that one test, which must fail. A row whose fault
changes nothing is proved equivalent by an equivalence proof in dv/mutants/equiv, does not count
toward its unit's share, and is replaced by the next draw. The table's header lists the rows
replaced and why.
