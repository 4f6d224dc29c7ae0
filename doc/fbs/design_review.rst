Design review
=============

The sequencer's plan was reviewed before design work by a reviewer who had no part in it and who
read the requirements, the plan and Monywa-PCC's stream contract. The reviewer worked ordinary
operation, limits and errors, and the budgets, and reported F1 to F7. A line-by-line reading of
the finished RTL against the specification, by a reviewer who had no part in the design, gave V1
to V3. Each row gives the failing case, its severity, the fix now in the design, and the tests or
checkers that cover it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - Active reset: header, readout pulse, MEASURE, last pulse, BRANCH. The last beat still
       waits in the output register when the BRANCH is decoded, so its slot reads as pending
       from the open layer, which gives a false program error and a cancel beat after the real
       last beat.
     - serious
     - Exec tracks the open layer in program order and closes it when the LAST word issues. It
       keeps the per-slot open bits, and sends no cancel beat once LAST has issued.
     - ``fbs_dir_branch_decode_same_cycle``, ``exec_branch``, ``exec_hazards``, ``active_reset``
       with the stream stalled by Monywa-PCC
   * - F2
     - STOP inside a layer whose MEASURE has issued. Monywa-PCC discards the layer, so the result
       never comes. With TIMEOUT = 0 START waits for ever, and with a timeout the shot gets false
       losses and long barrier waits.
     - serious
     - A cancel retires the open layer's measurements at once as cancelled, taken from the tails
       of their queues, with one record each. ABANDON retires every pending measurement while
       stopped.
     - ``fbs_dir_stop_open_layer``, ``fbs_dir_error_open_layer``, ``fbs_dir_recover_open_layer``,
       ``fbs_dir_abandon``, ``track_cancel_stray``, ``track_abandon_64``
   * - F3
     - COOLDOWN 20,000, DEFER_MAX 2, TIMEOUT 50,000, and four 20,000-cycle layers ahead of a
       readout. A timer started at MEASURE declares the measurement lost before its layer can
       play, recovery starts the next shot, and the late result lands in that shot's measurement
       of the same qubit.
     - serious
     - Timers start no earlier than the layer's earliest end by the play horizon. The
       specification states what TIMEOUT must cover and the recovery order after a trip.
     - ``fbs_dir_meas_behind_queue``, ``track_long_horizon``, ``budget_abort``,
       ``trip_recovery``
   * - F4
     - 127 of 128 result entries held, and four MEASUREs in four cycles see the free count a
       register late and reserve four, so three records have nowhere to go. Likewise a fifth
       measurement on a qubit queue of four.
     - serious
     - Exec keeps the free count, queue occupancy and slot-busy bits, updated in the issuing
       cycle and released by strobes from track and result.
     - ``fbs_dir_fifo_last_entry``, ``fbs_dir_queue_last_place``, ``fbs_dir_fifo_full_host_stalled``,
       ``exec_fifo``, ``exec_queue``, the top-level checker of reservations on every test
   * - F5
     - The 8-cycle feedback path as drawn needs eight registered boundaries with no slack, and
       the discriminator adds and then compares in one stage (about 2.2 ns against 2.222 ns).
     - serious
     - The state is the sign of W_I x I + W_Q x Q + ~THRESHOLD, one carry-save row and one
       add. The table read moves into the input register, and the 5-cycle allocation is in the
       specification.
     - ``fbs_dir_feedback_latency``, ``disc_edges``, the feedback checker on every test,
       ``make synth-fbs``
   * - F6
     - The recovery path leaves the return stack as it was, so a shot body entered by CALL
       leaks one entry per loss and the fifth loss overflows the stack.
     - minor
     - Recovery empties the return stack and keeps the loop counters and the shot number.
     - ``fbs_dir_recover_in_call``, ``exec_recover``, ``fbs_rand_loss``
   * - F7
     - Calibration written while stopped, with results still in flight, changes the state of a
       measurement taken under the old calibration.
     - minor
     - Configuration writes are refused unless the sequencer is stopped with nothing pending.
     - ``fbs_dir_regs_refuse_busy``, ``regs_refuse``
   * - V1
     - The event stream is held (``m_axis_evt_tready`` low) with a shot header and an open layer
       header in the output register and skid buffer, and STOP is written with no MEASURE
       issued. The owed cancel beat cannot load, so the sequencer reads neither idle nor running,
       a START_PC write is refused and a new START is held until the stream moves.
     - minor
     - Idle is stopped with nothing pending. An owed cancel beat no longer holds idle,
       configuration or START back, and a START taken meanwhile waits until the cancel beat has
       issued, so the beat still leads the new run.
     - ``exec_stop``, ``fbs_dir_start_behind_cancel``
   * - V2
     - The result FIFO kept an occupancy count whose only reader was a bound checker, with a lint
       waiver for the unused net.
     - minor
     - The count is gone from the RTL, and the checker keeps its own count from writes and
       transfers.
     - ``result_full``, ``result_random_1``
   * - V3
     - The unit contract said that take is 0 with a redirect and that a waiting branch always has
       both successors at hand, while exec reports take 1 with a redirect and fetch reads the
       target only after the branch has waited a cycle.
     - minor
     - The contract in the architecture document now says what the units do. A branch that
       resolves in its first cycles at the head takes a redirect without a hit, within the
       bound of two idle cycles.
     - ``fbs_dir_jump_idle``, ``fetch_branch_wait_1``, the throughput checker on every test
