// event cycles of the current attempt

longint c2_format_evts[$];
longint c2_trip_sets[$];
longint c2_flushes[$];
longint c2_decisions[$];
longint c2_admits[$];
longint c2_abort_reports[$];
longint c2_admit_reports[$];
longint c2_writes[$];
int     c2_three_aborts = 0;
int     c2_trip_budget = 0;

always @(posedge clk) begin
  if (!in_reset) begin
    bit decision;
    bit budget_decision;
    decision = `MPC_RTL.u_admission.u_sva.adm_dec_req === 1'b1;
    budget_decision = decision && `MPC_RTL.u_admission.u_sva.adm_admit_any !== 1'b1;
    if (`MPC_RTL.u_intake.u_sva.int_format_evt === 1'b1) c2_format_evts.push_back(cycle);
    if (`MPC_RTL.u_trip.u_sva.trp_set === 1'b1) c2_trip_sets.push_back(cycle);
    if (`MPC_RTL.u_regs.u_sva.reg_flush === 1'b1) c2_flushes.push_back(cycle);
    if (decision) c2_decisions.push_back(cycle);
    if (`MPC_RTL.u_admission.u_sva.adm_admit_any === 1'b1) c2_admits.push_back(cycle);
    if (`MPC_RTL.u_admission.u_sva.adm_abort_evt === 1'b1) c2_abort_reports.push_back(cycle);
    if (`MPC_RTL.u_admission.u_sva.adm_log_valid === 1'b1 && `MPC_RTL.u_admission.u_sva.adm_log_kind == LOG_KIND_ADMIT)
      c2_admit_reports.push_back(cycle);
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1) c2_writes.push_back(cycle);

    // the monitor takes a budget abort only where no trip abort is reported, so these two
    // cases are counted here from the decision cycle
    if (budget_decision && `MPC_RTL.u_admission.u_sva.adm_trip_abort === 1'b1) begin
      c2_trip_budget++;
      if (`MPC_RTL.u_regs.u_sva.reg_flush === 1'b1) c2_three_aborts++;
    end
  end
end

// The records of a rising edge are read or cleared only from its falling edge, because the
// simulators wake the monitor above and the test on the same rising edge in different orders.
task automatic c2_settle();
  @(negedge clk);
endtask

task automatic c2_clear_events();
  c2_settle();
  c2_format_evts.delete();
  c2_trip_sets.delete();
  c2_flushes.delete();
  c2_decisions.delete();
  c2_admits.delete();
  c2_abort_reports.delete();
  c2_admit_reports.delete();
  c2_writes.delete();
endtask

function automatic longint c2_first(input longint items[$]);
  return items.size() > 0 ? items[0] : -1;
endfunction

// log entries read since index first, by kind and cause
function automatic int c2_entries(input int first, input logic [3:0] kind, input int cause = -1,
                                  input int shot = -1, input int tag = -1);
  int count;
  count = 0;
  for (int i = first; i < log_entries.size(); i++) begin
    if (entry_kind(log_entries[i]) != kind) continue;
    if (cause >= 0 && entry_cause(log_entries[i]) != 4'(cause)) continue;
    if (shot >= 0 && entry_shot(log_entries[i]) != 16'(shot)) continue;
    if (tag >= 0 && entry_tag(log_entries[i]) != 16'(tag)) continue;
    count++;
  end
  return count;
endfunction

task automatic c2_read_counter(input logic [11:0] addr, output int value);
  logic [31:0] data;
  reg_read(addr, data);
  value = int'(data);
endtask

// costly channel 0 fails the stage 0 budget at its first evaluation, channels 1 to 4 are cheap
task automatic c2_setup_budget();
  int cheap[$];
  cheap = '{1, 2, 3, 4};
  set_coef(0, 0, 18'h3FFFF);
  foreach (cheap[i]) set_coef(1, cheap[i], 18'd1);
  reg_write(ADDR_DEFER_MAX, 32'd0);
  reg_write(ADDR_COOLDOWN, 32'd16);
  set_budget(0, 48'd100000);
  commit();
endtask

task automatic c2_trip_release();
  u_supply.deassert_flag(0);
  wait_cycles(4);
  reg_write(ADDR_TRIP_CTRL, 32'h107);
  reg_check(ADDR_TRIP_STATUS, 32'h0, 32'h1);
  wait_cycles(4);
endtask

task automatic c2_droop_at(input longint launch);
  longint seen;
  if (cycle >= launch) fail($sformatf("droop launch in cycle %0d already passed", launch));
  wait_until_cycle(launch);
  u_supply.assert_flag(0, seen);
endtask

task automatic c2_write_at(input longint launch, input logic [11:0] addr, input logic [31:0] data);
  if (cycle >= launch) fail($sformatf("write launch in cycle %0d already passed", launch));
  wait_until_cycle(launch);
  reg_write(addr, data);
endtask

task automatic c2_require_hit(input string what, input bit hit);
  if (!hit) fail($sformatf("%s never hit", what));
  else $display("hit: %s", what);
endtask

// register writes against hardware events

// a shot error whose beat is offered in the next cycle; the shot header ends the drop
task automatic c2_shot_error(input int shot);
  u_src.push(beat_pulse(0, 0, 0, 1, 0), 1'b1);
  push_shot(shot);
endtask

// one counter write swept against one increment; the counter holds at least 1 before, so a lost
// write and a lost increment both show
task automatic c2_counter_sweep(input string name, input logic [11:0] addr, input int source,
                                ref int shot, output bit hit);
  hit = 1'b0;
  for (int k = -3; k <= 3; k++) begin
    int value;
    longint launch;
    longint event_cycle;
    longint monitor_cycle;
    longint write_cycle;
    longint hits_before;
    int expected;

    // preload
    if (source == 0) begin
      c2_shot_error(shot++);
      wait_cycles(12);
    end else if (source == 1) begin
      c2_droop_at(cycle + 2);
      wait_cycles(8);
      c2_trip_release();
    end else begin
      push_shot(shot++);
      push_grid_layer(shot, 8, 2, '{1, 2});
      wait_idle();
    end
    c2_read_counter(addr, value);
    if (value < 1) fail($sformatf("%s not preloaded", name));

    c2_clear_events();
    hits_before = collide_hits[HIT_COUNTER_WRITE];
    launch = cycle + 6;
    fork
      begin
        wait_until_cycle(launch);
        if (source == 0) c2_shot_error(shot++);
        else if (source == 1) c2_droop_at(launch + 1);
        else begin
          push_shot(shot++);
          push_grid_layer(shot, 8, 2, '{1, 2});
        end
      end
      // format event 4 cycles after the push, trip set 6, admit 26
      c2_write_at(launch + (source == 0 ? 1 : source == 1 ? 3 : 23) + k, addr, 32'hFFFF_FFFF);
    join
    wait_cycles(source == 2 ? 40 : 16);
    // ADMITTED counts with the admit report, where the monitor also counts it
    monitor_cycle = source == 0 ? c2_first(c2_format_evts) : source == 1 ? c2_first(c2_trip_sets) : c2_first(c2_admit_reports);
    event_cycle = source == 2 ? c2_first(c2_admit_reports) : monitor_cycle;
    write_cycle = c2_first(c2_writes);
    c2_read_counter(addr, value);
    expected = write_cycle <= event_cycle ? 1 : 0;
    if (event_cycle < 0) fail($sformatf("%s: no increment in the attempt", name));
    check_value($sformatf("%s written %0d cycles from its increment", name, write_cycle - event_cycle),
                value, expected);
    if ((collide_hits[HIT_COUNTER_WRITE] != hits_before) != (write_cycle == monitor_cycle))
      fail($sformatf("%s: monitor and event cycles disagree at offset %0d", name, write_cycle - monitor_cycle));
    if (write_cycle == event_cycle) begin
      hit = 1'b1;
      $display("%s: write met its increment at sweep step %0d, reads %0d", name, k, value);
    end
    if (source == 1) c2_trip_release();
    if (source == 2) wait_idle();
  end
endtask

// W1C of one IRQ_STATUS bit swept against its set; the bit is set before, and irq follows it
task automatic c2_irq_sweep(input string name, input int bit_index, input int source, ref int shot,
                            output bit hit);
  hit = 1'b0;
  reg_write(ADDR_IRQ_ENABLE, 32'h1 << bit_index);
  for (int k = -3; k <= 3; k++) begin
    logic [31:0] status;
    longint launch;
    longint event_cycle;
    longint write_cycle;
    longint hits_before;
    bit irq_fell;

    if (source == 0) begin
      c2_shot_error(shot++);
      wait_cycles(12);
    end else begin
      c2_droop_at(cycle + 2);
      wait_cycles(8);
      c2_trip_release();
    end
    reg_read(ADDR_IRQ_STATUS, status);
    if (!status[bit_index]) fail($sformatf("%s not set before the sweep", name));

    c2_clear_events();
    hits_before = collide_hits[HIT_IRQ_CLEAR];
    launch = cycle + 6;
    irq_fell = 1'b0;
    fork
      begin
        wait_until_cycle(launch);
        if (source == 0) c2_shot_error(shot++);
        else c2_droop_at(launch + 1);
      end
      c2_write_at(launch + (source == 0 ? 1 : 3) + k, ADDR_IRQ_STATUS, 32'h1 << bit_index);
      repeat (14) begin
        @(posedge clk);
        if (irq !== 1'b1) irq_fell = 1'b1;
      end
    join
    c2_settle();
    event_cycle = source == 0 ? c2_first(c2_format_evts) : c2_first(c2_trip_sets);
    write_cycle = c2_first(c2_writes);
    reg_read(ADDR_IRQ_STATUS, status);
    if (event_cycle < 0) fail($sformatf("%s: no set in the attempt", name));
    check_value($sformatf("IRQ_STATUS.%s cleared %0d cycles from its set", name, write_cycle - event_cycle),
                status[bit_index], write_cycle <= event_cycle);
    if ((collide_hits[HIT_IRQ_CLEAR] != hits_before) != (write_cycle == event_cycle))
      fail($sformatf("%s: monitor and event cycles disagree at offset %0d", name, write_cycle - event_cycle));
    if (write_cycle == event_cycle) begin
      hit = 1'b1;
      if (irq_fell) fail($sformatf("irq fell when the clear of %s met its set", name));
      $display("IRQ_STATUS.%s: clear met its set at sweep step %0d, bit reads %0d", name, k, status[bit_index]);
    end
    if (source == 1) c2_trip_release();
  end
  reg_write(ADDR_IRQ_STATUS, 32'hFF);
  reg_write(ADDR_IRQ_ENABLE, 32'h0);
endtask

// TRIP_CTRL.CLEAR swept against the set of a trip; the trip stays set whatever the order
task automatic c2_trip_clear_sweep(output bit hit);
  hit = 1'b0;
  for (int k = -3; k <= 3; k++) begin
    longint launch;
    longint set_cycle;
    longint hits_before;
    int trips_before;
    int trips;
    int entries_before;
    bit drive_back;
    logic [31:0] status;

    c2_read_counter(ADDR_CNT_TRIP, trips_before);
    entries_before = log_entries.size();
    c2_clear_events();
    hits_before = collide_hits[HIT_TRIP_CLEAR];
    launch = cycle + 6;
    drive_back = 1'b0;
    fork
      c2_droop_at(launch);
      c2_write_at(launch + 2 + k, ADDR_TRIP_CTRL, 32'h107);
    join
    repeat (16) begin
      @(posedge clk);
      set_cycle = c2_first(c2_trip_sets);
      if (set_cycle >= 0 && cycle > set_cycle + 2 && gen_drive_en[0] !== 1'b0) drive_back = 1'b1;
    end
    c2_settle();
    set_cycle = c2_first(c2_trip_sets);
    if (set_cycle < 0) fail("no trip set in the attempt");
    reg_read(ADDR_TRIP_STATUS, status);
    c2_read_counter(ADDR_CNT_TRIP, trips);
    log_drain_once();
    if (!status[TRIP_STATUS_TRIPPED]) fail($sformatf("trip cleared by a clear %0d cycles from its set", c2_first(c2_writes) - set_cycle));
    if (drive_back) fail("drive back while the trip holds");
    check_value("TRIPS rise", trips - trips_before, 1);
    if (log_present) check_value("trip entries", c2_entries(entries_before, LOG_KIND_TRIP), 1);
    if ((collide_hits[HIT_TRIP_CLEAR] != hits_before) != (c2_first(c2_writes) == set_cycle))
      fail($sformatf("TRIP_CTRL.CLEAR: monitor and event cycles disagree at offset %0d", c2_first(c2_writes) - set_cycle));
    if (c2_first(c2_writes) == set_cycle) begin
      hit = 1'b1;
      $display("TRIP_CTRL.CLEAR met the trip set at sweep step %0d", k);
    end
    c2_trip_release();
  end
endtask

task automatic test_collide_register_writes();
  int shot;
  bit hit;
  bit any;
  clean_start();
  expect_trip = 1'b1;
  shot = 1;

  // counter write against its increment
  any = 1'b0;
  c2_counter_sweep("FORMAT", ADDR_CNT_FORMAT, 0, shot, hit);
  c2_require_hit("FORMAT write against its increment", hit);
  c2_counter_sweep("TRIPS", ADDR_CNT_TRIP, 1, shot, hit);
  c2_require_hit("TRIPS write against its increment", hit);
  c2_counter_sweep("ADMITTED", ADDR_CNT_ADMITTED, 2, shot, hit);
  c2_require_hit("ADMITTED write against its increment", hit);

  // write one to clear against the set
  c2_irq_sweep("FORMAT", IRQ_FORMAT, 0, shot, hit);
  c2_require_hit("IRQ_STATUS.FORMAT clear against its set", hit);
  c2_irq_sweep("TRIP", IRQ_TRIP, 1, shot, hit);
  c2_require_hit("IRQ_STATUS.TRIP clear against its set", hit);

  // trip set against a clear
  log_drain_once();
  c2_trip_clear_sweep(hit);
  c2_require_hit("trip set against TRIP_CTRL.CLEAR", hit);

  check_counters = 1'b0;
  check_irq = 1'b0;
  finish_path();
endtask

// aborts against decisions

typedef struct {
  bit costly;
  bit same_shot;
  bit use_flush;
  bit use_trip;
  int flush_step;
  int trip_step;
  bit kept;
} c2_case_t;

typedef struct {
  longint push;
  longint decision;
  longint flush;
  longint trip;
  bit     budget_counted;
  bit     admitted;
} c2_result_t;

// A runs long with no stage 0 bias in its estimate, and B then shares its generator 1 under a
// large stage 0 bias. The budget lies one LSB under E + G of B, so B passes only on GK. A long
// LEAD keeps G - GK of B above the bias A burns after the commit, and full decay keeps the heat
// of earlier attempts out of M.
localparam int C2_KEPT_LEAD = 1000;
localparam int C2_KEPT_LENGTH = C2_KEPT_LEAD + 300;

logic [47:0] c2_kept_limit;

task automatic c2_kept_ahead();
  set_bias(0, 0, 16'd0);
  set_lead(16'(C2_KEPT_LEAD));
  reg_write(stage_addr(0, OFS_C1), 32'hFFFF_FFFF);
  set_budget(0, E_MAX);
  commit();
endtask

task automatic c2_kept_budget();
  word_pulse_t layer[$];
  logic [47:0] full[4];
  logic [47:0] kept[4];
  layer.push_back(word_pulse(1, 16'h2000, 4, 2));
  set_bias(0, 0, 16'hFFFF);
  sweep_estimate(sweep_mask(layer), 64'h1E, 20, C2_KEPT_LENGTH, full, kept);
  c2_kept_limit = mpc_ref_pkg::add48(word_layer_energy(0, layer), full[0]) - 48'd1;
  set_budget(0, c2_kept_limit);
  commit();
endtask

// the record of B must put the budget between E + GK and E + G
function automatic void c2_kept_check(input int tag);
  int found;
  logic [E_W:0] pulse;
  found = -1;
  foreach (records_seen[i]) if (records_seen[i].tag == 16'(tag)) found = i;
  if (found < 0) begin
    fail($sformatf("no record of layer %0d", tag));
    return;
  end
  pulse = {1'b0, records_seen[found].pulse[E_W-1:0]};
  if (pulse + {1'b0, records_seen[found].kept[E_W-1:0]} > {1'b0, c2_kept_limit} ||
      pulse + {1'b0, records_seen[found].bias[E_W-1:0]} <= {1'b0, c2_kept_limit})
    fail($sformatf("stage 0 budget %0d not between E + GK %0d and E + G %0d of layer %0d", c2_kept_limit,
                   pulse + records_seen[found].kept[E_W-1:0], pulse + records_seen[found].bias[E_W-1:0], tag));
endfunction

// A runs long on cheap channels in shot S, and B, one pulse, arrives in shot S or S + 1 behind
// it. calib is the cycle of B's decision from the push of its header, and the flush and trip are
// launched to meet it at the given steps.
task automatic c2_abort_attempt(input c2_case_t item, input int calib, ref int shot,
                                output c2_result_t result);
  int shot_a;
  int shot_b;
  int tag_a;
  int tag_b;
  int starts_before;
  int entries_before;
  int aborted_before;
  int admitted_before;
  int aborted;
  int admitted;
  longint push;
  longint predicted;
  bit flush_first;
  bit trip_first;

  shot_a = shot;
  shot_b = item.same_shot ? shot : shot + 1;
  tag_a = 4 * shot + 1;
  tag_b = 4 * shot + 2;
  shot += 2;
  log_drain_once();
  entries_before = log_entries.size();
  c2_read_counter(ADDR_CNT_ABORTED, aborted_before);
  c2_read_counter(ADDR_CNT_ADMITTED, admitted_before);
  starts_before = starts_seen.size();

  if (item.kept) c2_kept_ahead();
  push_shot(shot_a);
  push_grid_layer(tag_a, item.kept ? C2_KEPT_LENGTH : 200, 8, '{1, 2, 3, 4}, 1, 20);
  wait_for_starts(starts_before + 1);
  if (!item.same_shot) push_shot(shot_b);
  wait_stream_drained();
  if (item.kept) c2_kept_budget();
  wait_cycles(4);

  c2_clear_events();
  push = cycle;
  result.push = push;
  predicted = push + calib;
  u_src.push(beat_layer(tag_b, 20), 1'b0);
  u_src.push(beat_pulse(item.costly ? 0 : 1, 3, 16'h2000, 4, 2), 1'b1);
  fork
    if (item.use_flush) c2_write_at(push + calib - 4 + item.flush_step, ADDR_CTRL, 32'h5);
    if (item.use_trip) c2_droop_at(push + calib - 5 + item.trip_step);
  join
  wait_cycles(30);

  if (item.kept) c2_kept_check(tag_b);
  result.decision = c2_decisions.size() > 0 ? c2_decisions[0] : predicted;
  result.flush = c2_first(c2_flushes);
  result.trip = c2_first(c2_trip_sets);
  if (c2_decisions.size() > 0 && c2_decisions[0] != predicted)
    $display("%0d: B decided in cycle %0d, %0d from the calibration", cycle, c2_decisions[0],
             c2_decisions[0] - predicted);

  // B is decided before a discard unless the discard comes in its decision cycle or earlier
  flush_first = item.use_flush && result.flush <= result.decision;
  trip_first = item.use_trip && item.same_shot && result.trip <= result.decision;
  result.budget_counted = item.costly && !flush_first && !trip_first;
  result.admitted = !item.costly && !flush_first && !trip_first;
  if (result.budget_counted) expect_budget_abort(shot_b, tag_b);

  if (item.use_trip) c2_trip_release();
  wait_idle();
  log_drain_once();
  c2_read_counter(ADDR_CNT_ABORTED, aborted);
  c2_read_counter(ADDR_CNT_ADMITTED, admitted);
  check_value($sformatf("ABORTED rise, flush %0d trip %0d from the decision", result.flush - result.decision,
                        result.trip - result.decision),
              aborted - aborted_before, int'(item.use_flush) + int'(item.use_trip) + int'(result.budget_counted));
  check_value($sformatf("ADMITTED rise, flush %0d trip %0d from the decision", result.flush - result.decision,
                        result.trip - result.decision),
              admitted - admitted_before, 1 + int'(result.admitted));
  if (log_present) begin
    check_value("flush entries", c2_entries(entries_before, LOG_KIND_ABORT, CAUSE_FLUSH), item.use_flush);
    check_value("trip abort entries", c2_entries(entries_before, LOG_KIND_ABORT, CAUSE_TRIP, shot_a, tag_a),
                item.use_trip);
    check_value("budget abort entries of B", c2_entries(entries_before, LOG_KIND_ABORT, CAUSE_BUDGET, shot_b, tag_b),
                result.budget_counted);
    check_value("admit entries of B", c2_entries(entries_before, LOG_KIND_ADMIT, -1, shot_b, tag_b), result.admitted);
  end
  if (starts_seen.size() != starts_before + 1 + int'(result.admitted && !(item.use_flush || (item.use_trip && item.same_shot))))
    fail($sformatf("%0d layers started in the attempt", starts_seen.size() - starts_before));
endtask

task automatic c2_calibrate(input bit costly, ref int shot, output int calib, input bit kept = 1'b0);
  c2_case_t item;
  c2_result_t result;
  item = '{costly, 1'b1, 1'b0, 1'b0, 0, 0, kept};
  c2_abort_attempt(item, 0, shot, result);
  if (c2_decisions.size() == 0) fail("no decision in the calibration");
  calib = int'(result.decision - result.push);
  $display("%s layer decided %0d cycles after its header was pushed", kept ? "kept" : costly ? "costly" : "cheap",
           calib);
endtask

// sweeps one case over steps -3 to 3 of the swept event; counts how often each row rose
task automatic c2_sweep(input string name, input c2_case_t item, input int calib, input bit sweep_trip,
                        ref int shot, input collide_row_t row, output int exact, output int counted);
  exact = 0;
  counted = 0;
  for (int k = -3; k <= 3; k++) begin
    c2_result_t result;
    longint hits_before;
    int trip_budget_before;
    int three_before;
    longint offset;
    if (sweep_trip) item.trip_step = k;
    else item.flush_step = k;
    hits_before = collide_hits[row];
    trip_budget_before = c2_trip_budget;
    three_before = c2_three_aborts;
    c2_abort_attempt(item, calib, shot, result);
    offset = sweep_trip ? result.trip - result.decision : result.flush - result.decision;
    if (offset == 0 && (!item.use_flush || !item.use_trip || result.flush == result.trip)) exact++;
    if (collide_hits[row] != hits_before) counted++;
    $display("%s step %0d: %s %0d cycles from the decision, flush-trip %0d, row %s %0d, trip+budget %0d, three %0d, budget counted %0d, admitted %0d",
             name, k, sweep_trip ? "trip" : "flush", offset, result.flush - result.trip, row.name(),
             collide_hits[row] - hits_before, c2_trip_budget - trip_budget_before, c2_three_aborts - three_before,
             result.budget_counted, result.admitted);
  end
endtask

// the budget abort of B is reported while the record of C, the next layer of its shot, arrives
task automatic c2_record_sweep(ref int shot, output bit hit);
  hit = 1'b0;
  for (int k = 0; k <= 8; k++) begin
    int tag_b;
    int tag_c;
    int entries_before;
    int aborted_before;
    int admitted_before;
    int aborted;
    int admitted;
    int starts_before;
    longint hits_before;
    tag_b = 4 * shot + 1;
    tag_c = 4 * shot + 2;
    log_drain_once();
    entries_before = log_entries.size();
    c2_read_counter(ADDR_CNT_ABORTED, aborted_before);
    c2_read_counter(ADDR_CNT_ADMITTED, admitted_before);
    starts_before = starts_seen.size();
    hits_before = collide_hits[HIT_ABORT_RECORD];
    c2_clear_events();
    expect_budget_abort(shot, tag_b);
    push_shot(shot);
    u_src.push(beat_layer(tag_b, 20), 1'b0);
    u_src.push(beat_pulse(0, 1, 16'h2000, 4, 2), 1'b1);
    u_src.push(beat_layer(tag_c, 20), 1'b0);
    u_src.push(beat_pulse(1, 2, 16'h2000, 4, 0), 1'b1);
    u_src.delay_last(k);
    wait_idle();
    log_drain_once();
    c2_read_counter(ADDR_CNT_ABORTED, aborted);
    c2_read_counter(ADDR_CNT_ADMITTED, admitted);
    check_value("ABORTED rise", aborted - aborted_before, 1);
    check_value("ADMITTED rise", admitted - admitted_before, 0);
    if (log_present) begin
      check_value("budget abort entries", c2_entries(entries_before, LOG_KIND_ABORT, CAUSE_BUDGET, shot, tag_b), 1);
      check_value("admit entries", c2_entries(entries_before, LOG_KIND_ADMIT), 0);
    end
    if (starts_seen.size() != starts_before) fail("a layer of the aborted shot started");
    if (collide_hits[HIT_ABORT_RECORD] != hits_before) begin
      hit = 1'b1;
      $display("budget abort report met the record of the next layer with its last beat held %0d cycles", k);
    end
    shot++;
  end
endtask

task automatic test_collide_abort_decisions();
  int shot;
  int calib_cheap;
  int calib_costly;
  int exact;
  int counted;
  bit hit;
  clean_start();
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  c2_setup_budget();
  shot = 1;
  c2_calibrate(1'b0, shot, calib_cheap);
  c2_calibrate(1'b1, shot, calib_costly);

  // flush or trip abort in the cycle of an admit or budget abort of a layer it discards; the
  // discard cancels the decision, so its cycle is taken from the calibration
  c2_sweep("flush against admit", '{1'b0, 1'b1, 1'b1, 1'b0, 0, 0, 1'b0}, calib_cheap, 1'b0, shot,
           HIT_DISCARD_DECISION, exact, counted);
  c2_require_hit("flush in the cycle of an admit", exact > 0);
  c2_sweep("flush against budget abort", '{1'b1, 1'b1, 1'b1, 1'b0, 0, 0, 1'b0}, calib_costly, 1'b0, shot,
           HIT_DISCARD_DECISION, exact, counted);
  c2_require_hit("flush against a budget abort report (monitor)", counted > 0);
  c2_require_hit("flush in the cycle of a budget abort", exact > 0);
  c2_sweep("trip against admit", '{1'b0, 1'b1, 1'b0, 1'b1, 0, 0, 1'b0}, calib_cheap, 1'b1, shot,
           HIT_DISCARD_DECISION, exact, counted);
  c2_require_hit("trip abort in the cycle of an admit", exact > 0);
  begin
    int base;
    base = c2_trip_budget;
    c2_sweep("trip against budget abort", '{1'b1, 1'b1, 1'b0, 1'b1, 0, 0, 1'b0}, calib_costly, 1'b1, shot,
             HIT_DISCARD_DECISION, exact, counted);
    c2_require_hit("trip abort in the cycle of a budget abort", exact > 0);
  end

  // abort report against an admit of the next shot, and against a record
  c2_sweep("trip against admit of the next shot", '{1'b0, 1'b0, 1'b0, 1'b1, 0, 0, 1'b0}, calib_cheap, 1'b1, shot,
           HIT_ABORT_ADMIT, exact, counted);
  c2_require_hit("abort against an admit (monitor)", counted > 0);
  c2_record_sweep(shot, hit);
  c2_require_hit("abort against a layer completing (monitor)", hit);

  // flush against an admit on GK with the budget under E + G
  begin
    int calib_kept;
    int cancels;
    int judged;
    c2_calibrate(1'b0, shot, calib_kept, 1'b1);
    cancels = collide_cancels_kept;
    judged = collide_budget_cancels;
    c2_sweep("flush against admit on GK", '{1'b0, 1'b1, 1'b1, 1'b0, 0, 0, 1'b1}, calib_kept, 1'b0, shot,
             HIT_DISCARD_DECISION, exact, counted);
    c2_require_hit("flush cancelling an evaluation on a GK below G", collide_cancels_kept > cancels);
    if (collide_budget_cancels != judged)
      fail($sformatf("%0d cancelled evaluations within the budget on GK taken as budget aborts",
                     collide_budget_cancels - judged));
  end

  finish_path();
endtask

// a format error of the intake's open layer as the budget abort of its shot arrives
task automatic c2_format_sweep(ref int shot, output bit hit);
  hit = 1'b0;
  for (int k = 0; k <= 10; k++) begin
    int tag_b;
    int tag_c;
    int entries_before;
    int aborted_before;
    int format_before;
    int aborted;
    int format;
    int starts_before;
    int format_entries;
    longint hits_before;
    tag_b = 4 * shot + 1;
    tag_c = 4 * shot + 2;
    log_drain_once();
    entries_before = log_entries.size();
    c2_read_counter(ADDR_CNT_ABORTED, aborted_before);
    c2_read_counter(ADDR_CNT_FORMAT, format_before);
    starts_before = starts_seen.size();
    hits_before = collide_hits[HIT_FORMAT_ABORT];
    c2_clear_events();
    expect_budget_abort(shot, tag_b);
    push_shot(shot);
    u_src.push(beat_layer(tag_b, 20), 1'b0);
    u_src.push(beat_pulse(0, 1, 16'h2000, 4, 2), 1'b1);
    u_src.push(beat_layer(tag_c, 40), 1'b0);
    u_src.push(beat_pulse(1, 2, 16'h2000, 4, 10), 1'b0);
    u_src.delay_last(12);
    u_src.push(beat_pulse(2, 2, 16'h2000, 4, 5), 1'b1);
    u_src.delay_last(k);
    push_shot(shot + 1);
    push_grid_layer(4 * shot + 3, 20, 2, '{1, 2});
    wait_idle();
    log_drain_once();
    c2_read_counter(ADDR_CNT_ABORTED, aborted);
    c2_read_counter(ADDR_CNT_FORMAT, format);
    check_value("ABORTED rise", aborted - aborted_before, 1);
    if (format - format_before > 1) fail($sformatf("FORMAT rose by %0d", format - format_before));
    if (log_present) begin
      format_entries = c2_entries(entries_before, LOG_KIND_ABORT, CAUSE_FORMAT);
      check_value("format entries against FORMAT", format_entries, format - format_before);
      check_value("format entries of the open layer", c2_entries(entries_before, LOG_KIND_ABORT, CAUSE_FORMAT, shot, tag_c),
                  format_entries);
      check_value("budget abort entries", c2_entries(entries_before, LOG_KIND_ABORT, CAUSE_BUDGET, shot, tag_b), 1);
    end
    if (starts_seen.size() != starts_before + 1) fail("the next shot did not play alone");
    $display("format sweep step %0d: FORMAT rose by %0d, format event %0d cycles from the abort report",
             k, format - format_before, c2_first(c2_format_evts) - c2_first(c2_abort_reports));
    if (collide_hits[HIT_FORMAT_ABORT] != hits_before) begin
      hit = 1'b1;
      $display("format error met the abort of its shot with the bad beat held %0d cycles, FORMAT rose by %0d",
               k, format - format_before);
    end
    shot += 2;
  end
endtask

task automatic test_collide_abort_pairs();
  int shot;
  int calib_cheap;
  int calib_costly;
  int exact;
  int counted;
  bit hit;
  clean_start();
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  c2_setup_budget();
  shot = 1;
  c2_calibrate(1'b0, shot, calib_cheap);
  c2_calibrate(1'b1, shot, calib_costly);

  // flush and trip abort, trip and budget abort of another shot, then all three
  c2_sweep("flush and trip", '{1'b0, 1'b0, 1'b1, 1'b1, 3, 0, 1'b0}, calib_cheap, 1'b1, shot,
           HIT_FLUSH_TRIP_ABORT, exact, counted);
  c2_require_hit("flush and trip abort in one cycle (monitor)", counted > 0);
  begin
    int base;
    base = c2_trip_budget;
    c2_sweep("trip and budget abort", '{1'b1, 1'b0, 1'b0, 1'b1, 0, 0, 1'b0}, calib_costly, 1'b1, shot,
             HIT_DISCARD_DECISION, exact, counted);
    c2_require_hit("trip abort and budget abort in one cycle", c2_trip_budget > base);
    base = c2_three_aborts;
    c2_sweep("flush, trip and budget abort", '{1'b1, 1'b0, 1'b1, 1'b1, 0, 0, 1'b0}, calib_costly, 1'b1, shot,
             HIT_THREE_ABORTS, exact, counted);
    c2_require_hit("flush, trip abort and budget abort in one cycle", exact > 0);
  end

  // format error against the abort of the intake's shot
  c2_format_sweep(shot, hit);
  c2_require_hit("format error against an abort of its shot (monitor)", hit);

  finish_path();
endtask

`define MPC_COLLIDE2_TEST(NAME, CALL) \
  initial begin \
    wait (path_request != ""); \
    if (path_request == NAME) begin \
      path_claimed = 1'b1; \
      collide_report = 1'b1; \
      CALL; \
      path_done = 1'b1; \
    end \
  end

`MPC_COLLIDE2_TEST("collide_register_writes", test_collide_register_writes())
`MPC_COLLIDE2_TEST("collide_abort_decisions", test_collide_abort_decisions())
`MPC_COLLIDE2_TEST("collide_abort_pairs", test_collide_abort_pairs())

`undef MPC_COLLIDE2_TEST
