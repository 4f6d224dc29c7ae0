// common start of every test

task automatic bring_up();
  reset_system();
  setup_readout();
  u_qubits.flip_permille[WAVE_RANDOM] = 500;
  setup_controller();
  prog.delete();
  random_offsets();
  group_masks();
endtask

function automatic int plusarg_or(input string name, input int fallback);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

// latency from a result on ro_* to the conditional pulse it causes, split at the event stream

function automatic void report_latency();
  int end_to_end[$];
  int sequencer[$];
  int controller[$];
  int feedback[$];
  int intake[$];
  int decision[$];
  int wake[$];
  int measure_index;
  measure_index = -1;
  for (int n = 0; n < u_sched.layers.size(); n++) begin
    system_pkg::layer_record layer;
    system_pkg::layer_record previous;
    longint result_cycle;
    longint beat_cycle;
    longint issue_cycle;
    int qubit;
    bit clean;
    layer = u_sched.layers[n];
    if (layer.tag == TAG_MEAS) measure_index = n;
    if (layer.tag < TAG_COND || layer.tag >= TAG_COND + 32 || measure_index < 0) continue;
    qubit = layer.tag - TAG_COND;
    if (!ro_cycle_of.exists(longint'(measure_index) * 32 + qubit)) begin
      fail($sformatf("conditional layer %0d for qubit %0d follows no result", n, qubit));
      continue;
    end
    if (layer.start < 0) begin
      fail($sformatf("conditional layer %0d for qubit %0d never played", n, qubit));
      continue;
    end
    result_cycle = ro_cycle_of[longint'(measure_index)*32+qubit];
    beat_cycle   = header_valid[n];
    issue_cycle  = layer.pulse_cycle(0);
    end_to_end.push_back(int'(issue_cycle - result_cycle));
    sequencer.push_back(int'(beat_cycle - result_cycle));
    controller.push_back(int'(issue_cycle - beat_cycle));
    if (layer.record_cycle >= 0 && layer.admit_cycle >= 0) begin
      intake.push_back(int'(layer.record_cycle - beat_cycle));
      decision.push_back(int'(layer.admit_cycle - layer.record_cycle));
      wake.push_back(int'(issue_cycle - layer.admit_cycle));
    end

    // the branch waited for this result when it follows the previous beat directly in the
    // program, that beat had left before the result came and tready stayed high
    previous = u_sched.layers[n-1];
    clean = (qubit == 0 ? previous.tag == TAG_MEAS : previous.tag == TAG_COND + qubit - 1) &&
        header_prev_transfer[n] < result_cycle &&
        ready_low_count[beat_cycle] == ready_low_count[result_cycle-1];
    if (clean) begin
      feedback.push_back(int'(beat_cycle - result_cycle));
      if (beat_cycle - result_cycle > 8)
        fail($sformatf(
             "feedback for qubit %0d took %0d cycles from ro_* to the event stream",
             qubit,
             beat_cycle - result_cycle
             ));
    end
  end
  $display("%s", latency_line("ro_to_issue", end_to_end));
  $display("%s", latency_line("ro_to_beat", sequencer));
  $display("%s", latency_line("ro_to_beat_waiting", feedback));
  $display("%s", latency_line("beat_to_issue", controller));
  $display("%s", latency_line("beat_to_record", intake));
  $display("%s", latency_line("record_to_admit", decision));
  $display("%s", latency_line("admit_to_issue", wake));
  if (feedback.size() == 0) fail("no conditional layer followed a waiting branch");
endfunction

// latency of the taken path of a BRANCH: from the target qubit's result to the reset layer

function automatic void report_taken_latency();
  int end_to_end[$];
  int feedback  [$];
  for (int n = 1; n < u_sched.layers.size(); n++) begin
    system_pkg::layer_record layer;
    longint result_cycle;
    longint beat_cycle;
    int k;
    int target;
    layer = u_sched.layers[n];
    if (layer.tag < TAG_RUS_RESET || layer.tag >= TAG_RUS_RESET + NUM_RO) continue;
    k = layer.tag - TAG_RUS_RESET;
    target = 4 * k + k % 4;
    if (u_sched.layers[n-1].tag != TAG_RUS_MEAS + k || !ro_cycle_of.exists(
            longint'(n - 1) * 32 + target
        )) begin
      fail($sformatf("reset layer %0d follows no measurement of qubit %0d", n, target));
      continue;
    end
    result_cycle = ro_cycle_of[longint'(n-1)*32+target];
    beat_cycle   = header_valid[n];
    if (layer.start >= 0) end_to_end.push_back(int'(layer.pulse_cycle(0) - result_cycle));
    if (header_prev_transfer[n] < result_cycle &&
        ready_low_count[beat_cycle] == ready_low_count[result_cycle-1]) begin
      feedback.push_back(int'(beat_cycle - result_cycle));
      if (beat_cycle - result_cycle > 8)
        fail($sformatf(
             "taken branch on qubit %0d took %0d cycles from ro_* to the event stream",
             target,
             beat_cycle - result_cycle
             ));
    end
  end
  $display("%s", latency_line("ro_to_issue_taken", end_to_end));
  $display("%s", latency_line("ro_to_beat_taken_waiting", feedback));
  if (feedback.size() == 0) fail("no reset layer followed a waiting branch");
endfunction

// active reset checks: every verify reads 0, and the qubits read 1 in a shot are exactly those
// that got a conditional layer in it

function automatic void check_reset_shots(input bit whole_run, output int shots_checked);
  logic [31:0] ones[int];
  logic [31:0] flipped[int];
  int verified;
  int ones_count;
  int conditional;
  verified = 0;
  ones_count = 0;
  conditional = 0;
  foreach (u_seq.measures[id]) begin
    int shot;
    if (!u_seq.measures[id].recorded || u_seq.measures[id].run != u_seq.run) continue;
    if (u_seq.measures[id].cancel_due || u_seq.measures[id].abandoned) continue;
    shot = u_seq.measures[id].shot;
    if (u_seq.measures[id].layer_tag == TAG_MEAS && !u_seq.measures[id].record[REC_LOST_BIT] &&
        u_seq.measures[id].record[REC_STATE_BIT]) begin
      if (!ones.exists(shot)) ones[shot] = '0;
      ones[shot][u_seq.measures[id].qubit] = 1'b1;
      ones_count++;
    end
    if (u_seq.measures[id].layer_tag == TAG_VERIFY) begin
      if (u_seq.measures[id].record[REC_LOST_BIT] || u_seq.measures[id].record[REC_STATE_BIT])
        fail($sformatf(
             "verify of qubit %0d in shot %0d reads 0x%016h",
             u_seq.measures[id].qubit,
             shot,
             u_seq.measures[id].record
             ));
      verified++;
    end
  end
  if (whole_run) begin
    foreach (u_sched.layers[n]) begin
      int qubit;
      int shot;
      if (u_sched.layers[n].tag < TAG_COND || u_sched.layers[n].tag >= TAG_COND + 32) continue;
      if (u_sched.layers[n].start < 0 || n < u_seq.run_first_layer) continue;
      qubit = u_sched.layers[n].tag - TAG_COND;
      shot  = u_sched.layers[n].shot;
      if (!flipped.exists(shot)) flipped[shot] = '0;
      if (flipped[shot][qubit]) fail($sformatf("qubit %0d flipped twice in shot %0d", qubit, shot));
      flipped[shot][qubit] = 1'b1;
      conditional++;
    end
    foreach (ones[shot])
    if (!flipped.exists(shot) || flipped[shot] != ones[shot])
      fail($sformatf(
           "shot %0d reads 1 on qubits 0x%08h, conditional layers played for 0x%08h",
           shot,
           ones[shot],
           flipped.exists(
               shot
           ) ? flipped[shot] : 32'd0
           ));
    foreach (flipped[shot])
    if (!ones.exists(shot))
      fail($sformatf("shot %0d flips qubits 0x%08h that read 0", shot, flipped[shot]));
    if (verified % 32 != 0)
      fail($sformatf("%0d verify records is no whole number of shots", verified));
  end
  shots_checked = verified / 32;
  $display("active reset: %0d shots verified, %0d qubits found in 1, %0d conditional layers played",
           shots_checked, ones_count, conditional);
endfunction

task automatic test_active_reset();
  int shots;
  int verified;
  shots = plusarg_or("SHOTS", 1000);
  bring_up();

  void'(emit(word_setcnt(0, shots - 1)));
  recover_pc = here();
  emit_reset_shot(1'b0, 1'b0);
  void'(emit(word_loop(0, recover_pc)));
  void'(emit(word_control(OP_HALT)));
  start_pc = 0;
  timeout  = timeout_cycles();
  setup_sequencer();
  model_setup();

  start_sequencer();
  wait_sequencer(1'b1, longint'(shots) * 2000);
  finish_checks(0, 0, 0);
  model_finish();
  check_all_played();
  check_reset_shots(1'b1, verified);
  check_value("shots verified", verified, shots);
  check_value("recoveries", u_seq.recoveries, 0);
  report_latency();
endtask

// repeat-until-success on one qubit of each readout group, at most `bound` attempts a shot

task automatic test_repeat_until_success();
  int rounds;
  int bound;
  int round;
  int successes;
  int exhausted;
  int attempts_total;
  rounds = plusarg_or("ROUNDS", 25);
  bound  = 4;
  bring_up();
  u_qubits.flip_permille[WAVE_RUS] = 300;

  void'(emit(word_setcnt(0, rounds - 1)));
  round = here();
  for (int k = 0; k < NUM_RO; k++) begin
    int target;
    int attempt;
    int success;
    int next;
    target = 4 * k + k % 4;
    void'(emit(word_shot()));
    void'(emit(word_setcnt(1, bound - 1)));
    attempt = here();
    void'(emit(word_layer(TAG_ROT + k, XY_DUR)));
    void'(emit(word_pulse(target, WAVE_RUS, XY_AMP, XY_DUR, 0, 1)));
    void'(emit(word_layer(TAG_RUS_MEAS + k, RO_LEN)));
    for (int j = 0; j < QUBITS_PER_RO; j++) void'(emit(word_measure(4 * k + j, 4 * k + j)));
    void'(emit(word_pulse(RO_FIRST + k, WAVE_READ, RO_AMP, RO_DUR, 0, 1)));
    success = emit(word_branch_bit(target, 1'b1, 0));
    void'(emit(word_loop(1, attempt)));
    next = emit(word_target(OP_JUMP, 0));
    set_target(success, here());
    void'(emit(word_layer(TAG_RUS_RESET + k, XY_DUR)));
    void'(emit(word_pulse(target, WAVE_FLIP, XY_AMP, XY_DUR, 0, 1)));
    set_target(next, here());
  end
  void'(emit(word_loop(0, round)));
  void'(emit(word_control(OP_HALT)));
  start_pc = 0;
  recover_pc = round;
  timeout = timeout_cycles();
  setup_sequencer();
  model_setup();

  start_sequencer();
  wait_sequencer(1'b1, longint'(rounds) * 8 * 3000);
  finish_checks(0, 0, 0);
  model_finish();
  check_all_played();
  check_value("recoveries", u_seq.recoveries, 0);

  // attempts of each shot against the rotations the qubit model drew in it
  successes = 0;
  exhausted = 0;
  attempts_total = 0;
  for (int shot = 0; shot < rounds * NUM_RO; shot++) begin
    int k;
    int target;
    bit outcomes[$];
    bit states  [$];
    int resets;
    k = shot % NUM_RO;
    target = 4 * k + k % 4;
    foreach (u_qubits.rotations[n]) begin
      system_pkg::layer_record layer;
      if (u_qubits.rotations[n].wave != WAVE_RUS) continue;
      layer = u_sched.layer_at(u_qubits.rotations[n].cycle);
      if (layer == null) fail("rotation outside any layer");
      else if (layer.shot == shot) begin
        if (u_qubits.rotations[n].qubit != target)
          fail(
              $sformatf(
              "shot %0d rotates qubit %0d, target is %0d", shot, u_qubits.rotations[n].qubit, target
              ));
        outcomes.push_back(u_qubits.rotations[n].flipped);
      end
    end
    foreach (u_seq.measures[id]) begin
      if (u_seq.measures[id].shot != shot || u_seq.measures[id].layer_tag != TAG_RUS_MEAS + k)
        continue;
      if (u_seq.measures[id].record[REC_LOST_BIT]) begin
        fail($sformatf("measurement of qubit %0d lost in shot %0d", u_seq.measures[id].qubit, shot
             ));
      end else if (u_seq.measures[id].qubit == target) begin
        states.push_back(u_seq.measures[id].record[REC_STATE_BIT]);
      end else if (u_seq.measures[id].record[REC_STATE_BIT]) begin
        fail($sformatf("bystander qubit %0d reads 1 in shot %0d", u_seq.measures[id].qubit, shot));
      end
    end
    resets = 0;
    foreach (u_sched.layers[n])
    if (u_sched.layers[n].shot == shot && u_sched.layers[n].tag == TAG_RUS_RESET + k) resets++;

    if (states.size() != outcomes.size())
      fail($sformatf(
           "shot %0d: %0d attempts measured, %0d rotations drawn",
           shot,
           states.size(),
           outcomes.size()
           ));
    if (states.size() == 0 || states.size() > bound)
      fail($sformatf("shot %0d: %0d attempts, bound %0d", shot, states.size(), bound));
    for (int n = 0; n < states.size() && n < outcomes.size(); n++) begin
      if (states[n] != outcomes[n])
        fail(
            $sformatf(
            "shot %0d attempt %0d reads %0b, the rotation gave %0b", shot, n, states[n], outcomes[n]
            ));
      if (n < states.size() - 1 && states[n])
        fail($sformatf("shot %0d goes on after a success in attempt %0d", shot, n));
    end
    if (states.size() != 0) begin
      if (!states[$] && states.size() != bound)
        fail($sformatf(
             "shot %0d stops after %0d failed attempts, bound %0d", shot, states.size(), bound));
      if (resets != (states[$] ? 1 : 0))
        fail($sformatf(
             "shot %0d: %0d resets after %s", shot, resets, states[$] ? "a success" : "running out"
             ));
      if (states[$]) successes++;
      else exhausted++;
    end
    attempts_total += states.size();
  end
  report_taken_latency();
  $display("repeat until success: %0d shots, %0d attempts, %0d successes, %0d at the bound of %0d",
           rounds * NUM_RO, attempts_total, successes, exhausted, bound);
  if (successes == 0 || exhausted == 0) fail("both ends of the loop must be reached");
endtask

// a readout layer above the stage-0 budget is deferred DEFER_MAX times and its shot aborted,
// so its measurements are lost by the timer and the program recovers

task automatic test_budget_abort();
  int rounds;
  int round;
  int heavy_lost;
  int verified;
  int early;
  int late;
  logic [31:0] data;
  rounds = plusarg_or("ROUNDS", 3);
  bring_up();

  void'(emit(word_setcnt(0, rounds - 1)));
  round = here();
  emit_reset_shot(1'b1, 1'b0);
  emit_reset_shot(1'b1, 1'b1);
  recover_pc = here();
  emit_reset_shot(1'b1, 1'b0);
  void'(emit(word_loop(0, round)));
  void'(emit(word_control(OP_HALT)));
  start_pc = 0;
  timeout  = timeout_cycles();
  setup_sequencer();
  model_setup();

  start_sequencer();
  wait_sequencer(1'b1, longint'(rounds) * 30000);
  finish_checks(0, rounds, 0);
  model_finish();
  check_reset_shots(1'b1, verified);
  check_value("shots verified", verified, 2 * rounds);
  check_value("recoveries", u_seq.recoveries, rounds);
  check_value("cancel beats", u_seq.cancel_beats, 0);

  // losses come after the layer's earliest end plus TIMEOUT, one a cycle
  heavy_lost = 0;
  early = 0;
  late = 0;
  foreach (u_seq.measures[id]) begin
    longint due;
    int index;
    if (u_seq.measures[id].layer_tag != TAG_HEAVY) continue;
    index = u_seq.measures[id].layer_index;
    if (!u_seq.measures[id].record[REC_LOST_BIT] || u_seq.measures[id].record[REC_CANCELLED_BIT]) begin
      fail($sformatf(
           "measurement of qubit %0d in the aborted shot %0d has record 0x%016h",
           u_seq.measures[id].qubit,
           u_seq.measures[id].shot,
           u_seq.measures[id].record
           ));
      continue;
    end
    heavy_lost++;
    if (u_sched.layers[index].start >= 0) fail($sformatf("aborted layer %0d played", index));
    due = earliest_end[index] + longint'(timeout);
    if (u_seq.measures[id].record_cycle < due + 1) begin
      early++;
      fail($sformatf(
           "qubit %0d lost in cycle %0d, earliest end %0d plus TIMEOUT is %0d",
           u_seq.measures[id].qubit,
           u_seq.measures[id].record_cycle,
           earliest_end[index],
           due
           ));
    end
    if (u_seq.measures[id].record_cycle > due + 64) begin
      late++;
      fail($sformatf(
           "qubit %0d lost in cycle %0d, due from cycle %0d",
           u_seq.measures[id].qubit,
           u_seq.measures[id].record_cycle,
           due
           ));
    end
  end
  check_value("measurements lost in aborted shots", heavy_lost, 32 * rounds);
  pcc_read(mpc_ref_pkg::ADDR_CNT_DEFERRED, data);
  check_value("Monywa-PCC DEFERRED", data, rounds * defer_max);
  check_value("LOST", u_seq.lost_seen, 32 * rounds);
  $display("budget abort: %0d shots aborted, %0d measurements lost, %0d early, %0d late", rounds,
           heavy_lost, early, late);
endtask

// a droop trips Monywa-PCC in the middle of a run, software recovers in the specified order
// and starts again

task automatic trip_and_recover(input int mode, inout int trips);
  logic [31:0] data;
  longint seen;
  int waited;
  int layers;

  // trip as the sequencer starts sending a shot, as a readout plays, while the prep layer
  // plays, or at a random time
  case (mode)
    0: begin
      layers = u_sched.layers.size();
      wait_cycles(500 + int'($urandom % 2000));
      while (u_sched.layers.size() == layers || u_sched.layers[$].tag != TAG_PREP) wait_cycles(1);
    end
    1: begin
      wait_cycles(500 + int'($urandom % 2000));
      while (u_sched.playing == null || u_sched.playing.start != longint'(cycle) - 1 ||
             (u_sched.playing.tag != TAG_MEAS && u_sched.playing.tag != TAG_VERIFY))
      wait_cycles(1);
      wait_cycles(int'($urandom % RO_DUR));
    end
    2: begin
      wait_cycles(500 + int'($urandom % 2000));
      while (u_sched.playing == null || u_sched.playing.start != longint'(cycle) - 1 ||
             u_sched.playing.tag != TAG_PREP)
      wait_cycles(1);
    end
    default: wait_cycles(1500 + int'($urandom % 4500));
  endcase
  u_sched.trip_window = 1'b1;
  u_sched.trip_from   = longint'(cycle);
  u_supply.assert_droop(seen);
  fork
    begin
      wait_cycles(8);
      u_supply.deassert_droop();
    end
  join_none
  trips++;
  $display("droop seen in cycle %0d, trip mode %0d", seen, mode);

  waited = 0;
  do begin
    pcc_read(mpc_ref_pkg::ADDR_TRIP_STATUS, data);
    waited++;
  end while (!data[0] && waited < 100);
  if (!data[0]) fail("Monywa-PCC did not trip");

  u_seq.note_stop();
  fbs_write(ADDR_CTRL, 32'd1 << CTRL_STOP_BIT);
  pcc_write(mpc_ref_pkg::ADDR_CTRL,
            (1 << mpc_ref_pkg::CTRL_ENABLE) | (1 << mpc_ref_pkg::CTRL_FLUSH));

  // results of readouts that ended before the trip are still in the chain; ABANDON now would
  // let them land in the next run's measurements
  wait_cycles(u_readout.settle_cycles(RO_DUR));
  u_seq.note_abandon();
  fbs_write(ADDR_CTRL, 32'd1 << CTRL_ABANDON_BIT);
  wait_sequencer(1'b0, 20000);
  wait_records_drained();
  waited = 0;
  while (evt_tvalid === 1'b1 && waited < 10000) begin
    wait_cycles(1);
    waited++;
  end
  if (evt_tvalid === 1'b1) fail("event stream not drained after the flush");

  wait_cycles(16);
  pcc_write(mpc_ref_pkg::ADDR_TRIP_CTRL, 32'h107);
  pcc_read(mpc_ref_pkg::ADDR_TRIP_STATUS, data);
  if (data[0]) fail("trip not cleared");
  pcc_write(mpc_ref_pkg::ADDR_IRQ_STATUS, 32'hFF);
  u_sched.trip_window = 1'b0;
endtask

task automatic test_trip_recovery();
  int shots;
  int runs;
  int trips;
  int verified;
  shots = plusarg_or("SHOTS", 12);
  runs  = plusarg_or("RUNS", 3);
  bring_up();

  void'(emit(word_setcnt(0, shots - 1)));
  recover_pc = here();
  emit_reset_shot(1'b1, 1'b0);
  void'(emit(word_loop(0, recover_pc)));
  void'(emit(word_control(OP_HALT)));
  start_pc = 0;
  timeout  = timeout_cycles();
  setup_sequencer();

  trips = 0;
  for (int run = 0; run < runs - 1; run++) begin
    start_sequencer();
    trip_and_recover((run + int'(seed)) % 4, trips);
  end
  start_sequencer();
  wait_sequencer(1'b1, longint'(shots) * 3000);
  finish_checks(-1, -1, trips);

  // the last run has no trip, so all its shots verify
  check_reset_shots(1'b1, verified);
  check_value("verified shots of the last run", verified, shots);
  $display("trip recovery: %0d trips, %0d runs", trips, runs);
endtask

// Monywa-PCC's queue fills with delay layers while the host stops reading for long phases

task automatic test_backpressure();
  int shots;
  int delays;
  bit done;
  int verified;
  shots  = plusarg_or("SHOTS", 16);
  delays = 12;
  bring_up();

  void'(emit(word_setcnt(0, shots - 1)));
  recover_pc = here();
  emit_reset_shot(1'b1, 1'b0);
  for (int n = 0; n < delays; n++) void'(emit(word_layer(TAG_DELAY + n, 300, 1)));
  void'(emit(word_loop(0, recover_pc)));
  void'(emit(word_control(OP_HALT)));
  start_pc = 0;
  timeout  = timeout_cycles();
  setup_sequencer();
  model_setup();

  done = 1'b0;
  fork
    begin
      while (!done) begin
        u_host.hold = 1'b1;
        wait_cycles(6000 + int'($urandom % 8000));
        // the host first empties the FIFO at full rate, so a full FIFO shows as one burst
        u_host.ready_percent = 100;
        u_host.hold = 1'b0;
        wait_cycles(200);
        u_host.ready_percent = 50 + $urandom % 51;
        wait_cycles(100 + int'($urandom % 1200));
      end
      u_host.hold = 1'b0;
      u_host.ready_percent = 100;
    end
  join_none

  start_sequencer();
  wait_sequencer(1'b1, longint'(shots) * 20000);
  done = 1'b1;
  u_host.hold = 1'b0;
  u_host.ready_percent = 100;
  finish_checks(0, 0, 0);
  model_finish();
  check_all_played();
  check_reset_shots(1'b1, verified);
  check_value("shots verified", verified, shots);
  if (u_host.longest_burst < RES_DEPTH)
    fail($sformatf("the result FIFO never filled: longest burst %0d records", u_host.longest_burst
         ));
  if (evt_stall_cycles < 1000)
    fail($sformatf("Monywa-PCC held the stream for only %0d cycles", evt_stall_cycles));
endtask
