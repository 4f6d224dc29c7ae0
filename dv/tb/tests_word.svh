`include "word_trace.svh"

// pulse energy of the layers so far, which is M once they have ended, and the bias estimates
// that O still holds
logic [47:0] word_total[4];
logic [47:0] word_held[4];

function automatic void word_add_total(input word_pulse_t pulses[$]);
  for (int s = 0; s < 4; s++)
    word_total[s] = mpc_ref_pkg::add48(word_total[s], word_layer_energy(s, pulses));
endfunction

function automatic void word_add_held(input word_pulse_t pulses[$], input int length);
  for (int s = 0; s < 4; s++)
    word_held[s] = mpc_ref_pkg::add48(word_held[s], word_layer_bias(s, pulses, length));
endfunction

function automatic logic [47:0] word_fit(input int stage, input word_pulse_t pulses[$],
                                         input int length);
  return mpc_ref_pkg::add48(mpc_ref_pkg::add48(word_total[stage], word_held[stage]),
                            mpc_ref_pkg::add48(word_layer_energy(stage, pulses),
                                               word_layer_bias(stage, pulses, length)));
endfunction

// budgets exactly at what is owed plus this layer, one less on the stages in under
task automatic word_fit_budget(input word_pulse_t pulses[$], input logic [3:0] under,
                               input logic [3:0] open_stages = 4'h0, input int length = 40);
  logic [47:0] budget[4];
  for (int s = 0; s < 4; s++) begin
    budget[s] = word_fit(s, pulses, length);
    if (under[s]) budget[s] = budget[s] - 48'd1;
    if (open_stages[s]) budget[s] = E_MAX;
  end
  word_set_budget(budget);
endtask

task automatic word_settle();
  wait_idle();
  word_wait_owed_clear();
  word_held = '{default: '0};
endtask

task automatic word_wait_counter(input logic [11:0] addr, input int value, input int limit = 20000);
  logic [31:0] data;
  longint start;
  start = cycle;
  do begin
    wait_cycles(8);
    reg_read(addr, data);
  end while (int'(data) < value && cycle - start < limit);
  if (int'(data) < value) fail($sformatf("counter 0x%03h at %0d, expected %0d", addr, data, value));
endtask

task automatic word_check_masks(input logic [3:0] kind, input logic [3:0] expected[$]);
  logic [3:0] masks[$];
  word_log_masks(kind, masks);
  if (masks.size() != expected.size()) begin
    fail($sformatf("%0d log entries of kind %0d, expected %0d", masks.size(), kind,
                   expected.size()));
  end else begin
    foreach (masks[i])
      check_value($sformatf("stage mask of entry %0d of kind %0d", i, kind), masks[i],
                  expected[i]);
  end
endtask

function automatic logic [31:0] word_random_fraction();
  return $urandom >> ($urandom % 22);
endfunction

task automatic word_random_thermal(input int bias_limit = 2048);
  for (int s = 0; s < 4; s++) begin
    for (int k = 0; k < 3; k++) set_bias(s, k, 16'($urandom % bias_limit));
    word_set_thermal(s, word_random_fraction() | 32'h400, word_random_fraction());
    word_set_trim(s, 16'(900 + $urandom % 200), $urandom >> ($urandom % 32), 6'($urandom % 24),
                  {16'($urandom), $urandom} >> ($urandom % 40));
  end
endtask

task automatic word_random_energy();
  for (int s = 0; s < 4; s++)
    for (int c = 0; c < 64; c++) set_coef(s, c, 18'($urandom));
  word_set_shifts(20 + $urandom % 20, 20 + $urandom % 20, 20 + $urandom % 20,
                  20 + $urandom % 20);
endtask

// random stream until TIME reaches the end, with a commit of new parameters now and then
task automatic word_random_schedule(input longint end_time, input longint commit_every,
                                    input bit one_layer_shots, input int max_pulses,
                                    input bit new_budgets = 1'b0);
  int pool[$];
  int tag;
  int shot;
  longint next_commit;
  tag = 0;
  shot = 0;
  next_commit = commit_every;
  while (longint'(u_dut.reg_time) < end_time) begin
    if (u_src.queued() < 48) begin
      if (one_layer_shots || tag % 8 == 0) begin
        shot++;
        pick_channels(pool, 2 + $urandom % 14);
        push_shot(shot);
      end
      tag++;
      if ($urandom % 16 == 0) push_empty_layer(tag, 1 + $urandom % 60);
      else push_random_layer(tag, 16 + $urandom % 300, 1 + $urandom % max_pulses, pool,
                             1 + $urandom % 16);
      if ($urandom % 64 == 0) u_plant.inject_sample(2'($urandom), 16'($urandom % 65535));
    end else begin
      @(posedge clk);
    end
    if (longint'(u_dut.reg_time) >= next_commit) begin
      wait_stream_drained();
      if (new_budgets) begin
        word_admission_budgets();
      end else begin
        word_random_energy();
        word_random_thermal();
      end
      word_wait_phase($urandom % 64);
      word_commit();
      next_commit += commit_every;
    end
  end
endtask

task automatic word_admission_budgets();
  for (int s = 0; s < 4; s++) begin
    set_budget(s, (48'd1 << 26) + 48'($urandom % (1 << 27)));
    reg_write(stage_addr(s, OFS_C1), 32'h1000_0000 + ($urandom % (1 << 28)));
  end
  reg_write(ADDR_DEFER_MAX, $urandom % 4);
  reg_write(ADDR_COOLDOWN, 16 + $urandom % 300);
endtask

// energy and filter state over a long random schedule
task automatic test_word_random_energy();
  watchdog_limit = 4_000_000;
  word_begin("word_random_energy");
  word_random_energy();
  word_random_thermal();
  word_commit();
  u_plant.interval = 37;
  word_random_schedule(1_000_000, 150_000, 1'b0, 64);
  word_finish(400000);
endtask

task automatic word_admission_setup();
  for (int s = 0; s < 4; s++) begin
    for (int c = 0; c < 64; c++) set_coef(s, c, 18'((1 << 16) + $urandom % (3 << 16)));
    for (int k = 0; k < 3; k++) set_bias(s, k, 16'($urandom % 256));
    reg_write(stage_addr(s, OFS_C2), 32'h0800_0000);
    word_set_trim(s, 16'd1000, $urandom % 1024, 6'd4, 48'd1 << 20);
  end
  word_set_shifts(28, 29, 30, 31);
  word_admission_budgets();
  word_commit();
endtask

// decisions against the float projection under tight budgets
task automatic test_word_random_admission();
  watchdog_limit = 2_000_000;
  word_begin("word_random_admission");
  word_admission_setup();
  u_plant.interval = 29;
  word_random_schedule(300_000, 50_000, 1'b1, 24, 1'b1);
  word_finish(400000);
endtask

// the same decisions through a reset in mid-traffic, with the trace kept open across it
task automatic test_word_reset_traffic();
  watchdog_limit = 2_000_000;
  word_begin("word_reset_traffic");
  word_admission_setup();
  u_plant.interval = 29;
  word_random_schedule(20_000 + $urandom % 20_000, 64'd1 << 40, 1'b1, 24);
  stop_log_drain();
  wait_cycles($urandom % 100);
  @(posedge clk);
  #(0.3);
  rst_n = 1'b0;
  wait_cycles(2 + $urandom % 4);
  @(negedge clk);
  rst_n = 1'b1;
  wait (in_reset == 1'b0);

  // queued beats reach the block from the first cycle after the reset
  start_log_drain(16);
  reg_write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_COMMIT_DONE);
  word_admission_setup();
  word_random_schedule(60_000, 20_000, 1'b1, 24, 1'b1);
  word_finish(400000);
endtask

// rounding error of the layer sums, random and all-tie pulses
task automatic word_push_tie_layer(input int tag, input int length, input int count,
                                   input int pool[$], input int dur_step);
  word_pulse_t pulses[$];
  int busy_until[64];
  int offset;
  int at_offset;
  foreach (busy_until[c]) busy_until[c] = 0;
  offset = 0;
  at_offset = 0;
  while (pulses.size() < count && offset < length) begin
    int channel;
    int dur;
    channel = pool[$urandom % pool.size()];
    dur = dur_step * (1 + 2 * ($urandom % 4));
    if (at_offset == 4 || busy_until[channel] > offset || offset + dur > length) begin
      offset++;
      at_offset = 0;
      continue;
    end
    busy_until[channel] = offset + dur;
    pulses.push_back(word_pulse(channel, int'($urandom % 64) | 1, dur, offset));
    at_offset++;
  end
  word_push_layer(tag, length, pulses);
endtask

task automatic test_word_rounding();
  int pool[$];
  watchdog_limit = 2_000_000;
  word_begin("word_rounding", 1);
  word_random_energy();
  for (int s = 0; s < 4; s++) word_set_thermal(s, 32'h4000_0000, 32'h4000_0000);
  word_set_shifts(16 + $urandom % 8, 22 + $urandom % 8, 28 + $urandom % 8, 34 + $urandom % 10);
  word_commit();
  push_shot(1);
  for (int tag = 1; tag <= 24; tag++) begin
    pick_channels(pool, 8 + $urandom % 24);
    push_random_layer(tag, 200 + $urandom % 200, 256, pool, 8);
  end
  wait_idle();

  // shift 1 with odd products, then shift 2 with products of 2 mod 4, every pulse a tie
  for (int phase = 1; phase <= 2; phase++) begin
    for (int s = 0; s < 4; s++)
      for (int c = 0; c < 64; c++) set_coef(s, c, 18'($urandom % 256) | 18'd1);
    word_set_shifts(phase, phase, phase, phase);
    word_commit();
    push_shot(1 + phase);
    for (int tag = 1; tag <= 16; tag++) begin
      pick_channels(pool, 16 + $urandom % 16);
      word_push_tie_layer(tag, 300, 256, pool, phase);
    end
    wait_idle();
  end
  word_finish();
endtask

// a layer exactly on the budget and one LSB over on each stage
task automatic test_word_budget_exact();
  int channels[$];
  word_pulse_t pulses[$];
  channels = {3, 40, 60};
  word_begin("word_budget_exact");
  word_quiet_setup(channels, 1);
  word_total = '{default: '0};
  word_held = '{default: '0};

  word_make_layer(pulses, channels);
  word_fit_budget(pulses, 4'h0);
  word_commit();
  push_shot(1);
  word_push_layer(1, 40, pulses);
  word_settle();
  word_add_total(pulses);

  for (int stage = 0; stage < 4; stage++) begin
    word_make_layer(pulses, channels);
    word_fit_budget(pulses, 4'(1 << stage));
    word_commit();
    push_shot(10 + stage);
    word_push_layer(1, 40, pulses);
    word_wait_counter(ADDR_CNT_DEFERRED, stage + 1);
    word_fit_budget(pulses, 4'h0);
    word_commit();
    word_settle();
    word_add_total(pulses);
  end

  reg_write(ADDR_DEFER_MAX, 32'd0);
  word_make_layer(pulses, channels);
  word_fit_budget(pulses, 4'hF);
  word_commit();
  push_shot(20);
  word_push_layer(1, 40, pulses);
  word_finish();
  word_check_counters(5, 4, 1);
  word_check_masks(LOG_KIND_DEFER, {4'h1, 4'h2, 4'h4, 4'h8});
  word_check_masks(LOG_KIND_ABORT, {4'hF});
endtask

// full-scale amplitude at the longest durations on all 64 channels
task automatic test_word_full_scale();
  word_pulse_t pulses[$];
  logic [47:0] expected[$];
  word_begin("word_full_scale");
  for (int s = 0; s < 4; s++) begin
    for (int c = 0; c < 64; c++) set_coef(s, c, 18'h3FFFF);
    for (int k = 0; k < 3; k++) set_bias(s, k, 16'hFFFF);
  end
  word_set_shifts(0, 16, 40, 63);
  reg_write(ADDR_DEFER_MAX, 32'd0);
  word_set_all_budgets(48'd0);
  word_commit();

  for (int group = 0; group < 17; group++) begin
    pulses.delete();
    if (group < 16) begin
      for (int i = 0; i < 4; i++) pulses.push_back(word_pulse(4 * group + i, 'h8000, 65535, 0));
    end else begin
      for (int i = 0; i < 64; i++) pulses.push_back(word_pulse(i, 'h8000, 65535 - i / 4, i / 4));
    end
    for (int s = 0; s < 4; s++) expected.push_back(word_layer_energy(s, pulses));
    push_shot(group + 1);
    word_push_layer(1, 65535, pulses);
  end
  word_finish();

  if (records_seen.size() != 17) fail($sformatf("%0d records, expected 17", records_seen.size()));
  foreach (records_seen[i])
    for (int s = 0; s < 4; s++)
      if (i < 17) check_value($sformatf("full-scale layer %0d E[%0d]", i, s),
                              records_seen[i].pulse[48*s+:48], expected[4*i+s]);
  word_check_counters(0, 0, 17);
endtask

// a budget committed while a layer arrives reaches that layer's first decision, and one written
// after the decision group was copied waits in the shadow for the next commit
task automatic word_open_layer_commit(input int shot, input word_pulse_t pulses[$],
                                      input bit write_first, input logic [47:0] budget[4]);
  logic [31:0] status;
  push_shot(shot);
  word_push_layer(1, 40, pulses, 0, 1);
  wait_stream_drained();
  wait_cycles(20);
  if (write_first) word_set_budget(budget);
  word_commit_request();
  wait_cycles(20);
  reg_read(ADDR_STATUS, status);
  if (!status[STATUS_COMMIT_PENDING])
    fail("commit carried out before the open layer's last beat");
  if (!write_first) word_set_budget(budget);
  word_push_layer(1, 40, pulses, 1);
  word_commit_wait();
  word_settle();
endtask

task automatic test_word_budget_mid_layer();
  int channels[$];
  word_pulse_t pulses[$];
  logic [47:0] low[4];
  channels = {5, 33, 57};
  word_begin("word_budget_mid_layer");
  word_quiet_setup(channels, 0);
  word_total = '{default: '0};
  word_held = '{default: '0};

  // committed in mid-layer, so stage 0 aborts the layer itself
  word_make_layer(pulses, channels);
  for (int s = 0; s < 4; s++) low[s] = E_MAX;
  low[0] = word_fit(0, pulses, 40) - 48'd1;
  word_open_layer_commit(1, pulses, 1'b1, low);

  // written while the commit is pending, so the write is refused and the layer is admitted
  word_set_all_budgets(E_MAX);
  word_commit();
  word_make_layer(pulses, channels);
  low[0] = word_fit(0, pulses, 40) - 48'd1;
  word_open_layer_commit(2, pulses, 1'b0, low);
  word_add_total(pulses);
  reg_check(stage_addr(0, OFS_BUDGET_LO), E_MAX[31:0]);

  // written again with no commit pending, the next commit takes it, and the same channels over
  // the same length need more than it
  word_set_budget(low);
  reg_check(stage_addr(0, OFS_BUDGET_LO), low[0][31:0]);
  word_commit();
  word_make_layer(pulses, channels);
  push_shot(3);
  word_push_layer(1, 40, pulses);
  word_finish();
  word_check_counters(1, 0, 2);
  word_check_masks(LOG_KIND_ABORT, {4'h1, 4'h1});
endtask

// deferrals running out into an abort
task automatic test_word_defer_abort();
  int channels[$];
  word_pulse_t pulses[$];
  channels = {7, 44};
  word_begin("word_defer_abort");
  reg_write(ADDR_COOLDOWN, 32'd100);
  word_quiet_setup(channels, 3);
  word_total = '{default: '0};
  word_held = '{default: '0};
  word_make_layer(pulses, channels);
  word_fit_budget(pulses, 4'hF);
  word_commit();
  push_shot(1);
  word_push_layer(1, 40, pulses);
  word_finish();
  word_check_counters(0, 3, 1);
  word_check_masks(LOG_KIND_DEFER, {4'hF, 4'hF, 4'hF});
  word_check_masks(LOG_KIND_ABORT, {4'hF});
endtask

// commits landing at every phase of the thermal window, some with a layer held open so that
// windows close between the copies of the two groups
task automatic test_word_commit_mid_window();
  int phases[$];
  int pool[$];
  word_pulse_t pulses[$];
  watchdog_limit = 2_000_000;
  phases = {0, 1, 2, 5, 7, 8, 9, 16, 27, 28, 29, 30, 31, 45, 58, 60, 61, 62, 63};
  word_begin("word_commit_mid_window");
  word_random_energy();
  word_random_thermal();
  word_commit();
  u_plant.interval = 23;
  foreach (phases[i]) begin
    push_shot(i + 1);
    pick_channels(pool, 6);
    for (int tag = 1; tag <= 3; tag++) push_random_layer(tag, 60 + $urandom % 100, 12, pool, 8);
    if (i % 3 == 1) begin
      word_make_layer(pulses, pool);
      word_push_layer(4, 80, pulses, 0, 2);
      wait_stream_drained();
      word_random_thermal();
      word_wait_phase(phases[i]);
      word_commit_request();
      wait_cycles(130 + $urandom % 64);
      word_push_layer(4, 80, pulses, 2);
      word_commit_wait();
    end else begin
      if (i % 2 == 0) wait_stream_drained();
      word_random_thermal();
      word_wait_phase(phases[i]);
      word_commit();
    end
    wait_cycles(100 + $urandom % 64);
  end
  word_finish();
endtask

// a layer decided while the one ahead starts, runs, ends and deposits (R1)
task automatic test_word_decide_while_running();
  int first_channels[$];
  int second_channels[$];
  int all_channels[$];
  word_pulse_t first[$];
  word_pulse_t second[$];
  int admitted;
  int aborted;
  longint first_end;
  logic [3:0] under;
  logic [3:0] masks[$];
  first_channels = {1, 2, 35};
  second_channels = {3, 36, 58};
  all_channels = {first_channels, second_channels};
  watchdog_limit = 2_000_000;
  word_begin("word_decide_while_running");
  word_quiet_setup(all_channels, 0);
  word_total = '{default: '0};
  word_held = '{default: '0};
  admitted = 0;
  aborted = 0;
  for (int step = 0; step < 48; step++) begin
    word_make_layer(first, first_channels);
    word_make_layer(second, second_channels);
    under = (step % 3 == 2) ? 4'(1 << (step % 4)) : 4'h0;
    word_add_total(first);
    word_add_held(first, 24);
    word_fit_budget(second, under, 4'h0, 24);
    word_commit();
    push_shot(100 + step);
    word_push_layer(1, 24, first);
    word_wait_admits(admitted + 1);
    wait_cycles(2 * step);
    word_push_layer(2, 24, second);
    word_settle();
    admitted++;
    if (under == 4'h0) begin
      word_add_total(second);
      admitted++;
    end else begin
      aborted++;
      masks.push_back(under);
    end
    if (word_admit_cycles.size() != admitted)
      fail($sformatf("step %0d: %0d admits, expected %0d", step, word_admit_cycles.size(),
                     admitted));

    // the budget counts the first layer's bias estimate, which O holds for two windows after
    // its end, so the second must be complete well inside them
    first_end = word_end_cycles[word_end_cycles.size() - (under == 4'h0 ? 2 : 1)];
    if (word_last_cycles[word_last_cycles.size() - 1] > first_end + 20)
      fail($sformatf("step %0d: second layer complete %0d cycles after the first ended", step,
                     word_last_cycles[word_last_cycles.size() - 1] - first_end));
  end
  word_finish();
  word_check_counters(admitted, 0, aborted);
  word_check_masks(LOG_KIND_ABORT, masks);
endtask

// a trip aborts the shot with admitted layers queued, then O is empty again once the bias
// estimates of the discarded layers have been released
task automatic test_word_trip_owed();
  int channels[$];
  int pair[$];
  word_pulse_t layers[4][$];
  word_pulse_t pulses[$];
  longint seen;
  logic [31:0] value;
  channels = {8, 9, 10, 41, 42, 59};
  word_begin("word_trip_owed");
  word_quiet_setup(channels, 0);
  word_total = '{default: '0};
  word_held = '{default: '0};
  expect_trip = 1'b1;

  push_shot(1);
  for (int i = 0; i < 4; i++) begin
    pair = {channels[i], channels[i+2]};
    word_make_layer(layers[i], pair);
    word_push_layer(i + 1, i == 0 ? 400 : 100, layers[i]);
  end
  word_wait_admits(4);
  while (word_start_cycles.size() == 0) @(posedge clk);
  wait_cycles(100);
  u_supply.assert_droop(seen);
  wait_cycles(10);
  u_supply.deassert_droop();
  wait_cycles(10);
  reg_write(ADDR_TRIP_CTRL, 32'h107);
  word_settle();
  if (word_start_cycles.size() != 1)
    fail($sformatf("%0d layers started around the trip, expected 1", word_start_cycles.size()));
  word_add_total(layers[0]);

  for (int under = 0; under < 2; under++) begin
    pair = {channels[4], channels[5]};
    word_make_layer(pulses, pair);
    word_fit_budget(pulses, under ? 4'hF : 4'h0, 4'h0, 50);
    word_commit();
    push_shot(2 + under);
    word_push_layer(1, 50, pulses);
    word_settle();
    if (!under) word_add_total(pulses);
  end
  word_finish();
  word_check_counters(5, 0, 2);
  reg_read(ADDR_CNT_TRIP, value);
  check_value("TRIPS", value, 1);
  if (word_start_cycles.size() != 2)
    fail($sformatf("%0d layers started, expected the stopped one and the exact fit", word_start_cycles.size()));
endtask

// pulses at the end of a long layer are deposited when the layer ends
task automatic test_word_late_pulses();
  int channels[$];
  word_pulse_t pulses[$];
  word_pulse_t tail[$];
  int pair[$];
  channels = {12, 13, 45, 62};
  word_begin("word_late_pulses");
  word_quiet_setup(channels, 0);
  foreach (channels[i]) pulses.push_back(word_pulse(channels[i], 20000 + i, 4, 2990 + i));
  pair = {channels[0]};
  word_make_layer(tail, pair);
  push_shot(1);
  word_push_layer(1, 3000, pulses);
  word_push_layer(2, 20, tail);
  wait_idle();
  if (word_start_cycles.size() < 1 || word_end_cycles.size() < 1 || word_dep_cycles.size() < 1) begin
    fail("long layer did not start, end and deposit");
  end else begin
    check_value("long layer end", word_end_cycles[0] - word_start_cycles[0], 2999);
    check_value("deposit cycle after the end", word_dep_cycles[0] - word_end_cycles[0], 1);
    for (int s = 0; s < 4; s++)
      check_value($sformatf("deposit of the long layer stage %0d", s),
                  word_dep_values[0][48*s+:48], word_layer_energy(s, pulses));
  end
  word_finish();
endtask

// the running layer's owed bias shrinks as its windows are deposited, so a layer behind it lands
// exactly on the budget
task automatic test_word_bias_running();
  word_pulse_t first[$];
  word_pulse_t second[$];
  logic [47:0] budget[4];
  watchdog_limit = 2_000_000;
  word_begin("word_bias_running");
  word_trace_option("invariant", 1);
  for (int s = 0; s < 4; s++) begin
    set_bias(s, 0, 16'd4096);
    set_bias(s, 1, 16'd0);
    set_bias(s, 2, 16'd0);
    word_set_thermal(s, 32'd0, 32'd0);
  end
  reg_write(ADDR_DEFER_MAX, 32'd0);
  for (int i = 0; i < 4; i++) first.push_back(word_pulse(i, 1000, 10, 0));
  for (int i = 0; i < 4; i++) first.push_back(word_pulse(i, 1000, 10, 29990));
  second.push_back(word_pulse(4, 1000, 5, 0));

  // 16 energy units a cycle for each awake XY generator, G of 1929304 and 2372
  for (int s = 0; s < 4; s++)
    budget[s] = word_layer_bias(s, first, 30000) + word_layer_bias(s, second, 10);
  check_value("bias estimates", budget[0], 48'd1929304 + 48'd2372);
  word_set_budget(budget);
  word_commit();
  push_shot(1);
  word_push_layer(1, 30000, first);
  while (word_start_cycles.size() == 0) @(posedge clk);
  wait_cycles(20000);

  // decided away from the cycles in which a bias_w is in D and not yet taken from O
  word_wait_phase(12);
  push_shot(2);
  word_push_layer(1, 10, second);
  wait_idle(100000);
  if (word_admit_cycles.size() != 2 || word_end_cycles.size() == 0)
    fail($sformatf("%0d admits, expected the layer behind the long one as well",
                   word_admit_cycles.size()));
  else if (word_admit_cycles[1] > word_end_cycles[0])
    fail("layer behind the long one admitted only after it ended");
  word_check_settled(budget);
  word_finish(100000);
  word_check_counters(2, 0, 0);
endtask

// A layer that shares two generators with the long layer ahead is charged GK while that layer
// has more than its reach still to run, and G once it is about to end. Without heat decay M + D
// keeps what earlier steps deposited, and the budget adds to it the bias the running layer owes
// and GK, exactly and one LSB under.
task automatic test_word_kept_running();
  word_pulse_t running[$];
  word_pulse_t behind[$];
  logic [47:0] budget[4];
  int length;
  int admits;
  int started;
  watchdog_limit = 2_000_000;
  length = 3000;
  word_begin("word_kept_running");
  word_trace_option("invariant", 1);
  for (int s = 0; s < 4; s++) begin
    set_bias(s, 0, 16'd4096);
    set_bias(s, 1, 16'd0);
    set_bias(s, 2, 16'd0);
    word_set_thermal(s, 32'd0, 32'd0);
  end
  reg_write(ADDR_DEFER_MAX, 32'd0);
  for (int i = 0; i < 4; i++) running.push_back(word_pulse(i, 1000, 10, 0));
  for (int i = 0; i < 4; i++) running.push_back(word_pulse(i, 1000, 10, length - 10));
  for (int i = 0; i < 2; i++) behind.push_back(word_pulse(i, 1000, 5, 0));
  behind.push_back(word_pulse(4, 1000, 5, 0));

  // 16 energy units a cycle for each awake XY generator, G of 8548 and GK of 4452 behind
  check_value("G behind the running layer", word_layer_bias(0, behind, 40), 48'd8548);
  check_value("GK behind the running layer", word_layer_kept(0, behind, 40, running, length),
              48'd4452);

  for (int step = 0; step < 3; step++) begin
    for (int s = 0; s < 4; s++) begin
      budget[s] = mpc_ref_pkg::add48(word_layer_bias(s, running, length),
                                     word_layer_kept(s, behind, 40, running, length));
      budget[s] = mpc_ref_pkg::add48(budget[s],
                                     word_stage(256'(u_dut.thm_model), $bits(u_dut.thm_model), s));
      budget[s] = mpc_ref_pkg::add48(budget[s],
                                     word_stage(256'(u_dut.thm_pend), $bits(u_dut.thm_pend), s));
      if (step == 1) budget[s] = budget[s] - 48'd1;
    end
    word_set_budget(budget);
    word_commit();
    started = word_start_cycles.size();
    push_shot(3 * step + 1);
    word_push_layer(1, length, running);
    while (word_start_cycles.size() == started) @(posedge clk);

    // decided away from the cycles in which a bias_w is in D and not yet taken from O, with
    // about 2000 cycles left to run, or under 150 at the last step
    if (step < 2) wait_cycles(1000);
    else wait_cycles(length - 150);
    word_wait_phase(12);
    admits = word_admit_cycles.size();
    push_shot(3 * step + 2);
    word_push_layer(1, 40, behind);
    word_settle();
    if (word_admit_cycles.size() - admits != (step == 0))
      fail($sformatf("step %0d: layer behind %s", step,
                     step == 0 ? "not admitted on GK" : "admitted over the budget"));
  end
  word_finish(100000);
  word_check_counters(4, 0, 2);
endtask

// re-evaluation waits for COOLDOWN and for a new publish (R14)
task automatic test_word_cooldown_publish();
  int channels[$];
  word_pulse_t pulses[$];
  int cooldowns[2];
  channels = {20, 50};
  cooldowns = '{4, 300};
  word_begin("word_cooldown_publish");
  word_quiet_setup(channels, 0);
  word_total = '{default: '0};
  word_held = '{default: '0};
  for (int part = 0; part < 2; part++) begin
    reg_write(ADDR_COOLDOWN, cooldowns[part]);
    reg_write(ADDR_DEFER_MAX, part == 0 ? 5 : 3);
    word_make_layer(pulses, channels);
    word_fit_budget(pulses, 4'h5, 4'h0, 30);
    word_commit();
    push_shot(part + 1);
    word_push_layer(1, 30, pulses);
    wait_idle();
  end
  word_finish();
  word_check_counters(0, 8, 2);
  word_check_masks(LOG_KIND_DEFER, {4'h5, 4'h5, 4'h5, 4'h5, 4'h5, 4'h5, 4'h5, 4'h5});
  begin
    longint evaluations[$];
    int part;
    part = 0;
    foreach (log_entries[i]) begin
      if (entry_kind(log_entries[i]) == LOG_KIND_DEFER || entry_kind(log_entries[i]) == LOG_KIND_ABORT)
        evaluations.push_back(longint'(log_entries[i][47:0]));
      if (entry_kind(log_entries[i]) == LOG_KIND_ABORT) begin
        for (int e = 1; e < evaluations.size(); e++) begin
          bit published;
          published = 1'b0;
          foreach (word_publish_cycles[p])
            if (word_publish_cycles[p] > evaluations[e-1] - 2 && word_publish_cycles[p] <= evaluations[e])
              published = 1'b1;
          if (!published)
            fail($sformatf("re-evaluation in cycle %0d without a publish since %0d", evaluations[e],
                           evaluations[e-1]));
          if (evaluations[e] - evaluations[e-1] < cooldowns[part] - 2)
            fail($sformatf("re-evaluation %0d cycles after the deferral, COOLDOWN %0d",
                           evaluations[e] - evaluations[e-1], cooldowns[part]));
        end
        evaluations.delete();
        part++;
      end
    end
  end
endtask

// first section with time constants of seconds (R10)
task automatic test_word_c1_seconds();
  int channels[$];
  word_pulse_t pulses[$];
  logic [31:0] c1[4];
  watchdog_limit = 2_000_000;
  channels = {0, 16, 32, 63};
  c1 = '{32'd611, 32'd611, 32'd122, 32'd61};
  word_begin("word_c1_seconds");
  for (int s = 0; s < 4; s++) begin
    foreach (channels[i]) set_coef(s, channels[i], 18'h20000);
    for (int k = 0; k < 3; k++) set_bias(s, k, 16'd0);
    word_set_thermal(s, c1[s], s >= 2 ? 32'd61 : 32'd0);
  end
  word_set_shifts(10, 10, 10, 10);
  word_commit();
  foreach (channels[i]) pulses.push_back(word_pulse(channels[i], 30000, 64, 0));
  push_shot(1);
  word_push_layer(1, 100, pulses);
  wait_idle();
  wait_cycles(64 * 300);
  begin
    int decays;
    decays = 0;
    for (int p = 1; p < word_publish_cycles.size(); p++) begin
      for (int s = 0; s < 4; s++) begin
        logic [47:0] held;
        logic [47:0] next;
        logic [127:0] out;
        held = word_publish_h1[p-1][48*s+:48];
        next = word_publish_h1[p][48*s+:48];
        if (held == 0 || word_publish_cycles[p] < word_dep_cycles[0] + 64) continue;
        out = mpc_ref_pkg::rne(128'(held) * 128'(c1[s]), 32);
        check_value($sformatf("H1[%0d] decay in cycle %0d", s, word_publish_cycles[p]), next,
                    held - 48'(out));
        if (next >= held) fail($sformatf("H1[%0d] does not decay in cycle %0d", s, word_publish_cycles[p]));
        decays++;
      end
    end
    if (decays < 4 * 250) fail($sformatf("only %0d decay steps seen", decays));
  end
  word_finish();
endtask

// every window's bias enters the model once (R4)
task automatic test_word_bias_once();
  int channels[$];
  word_pulse_t pulses[$];
  logic [47:0] sum[4];
  channels = {0, 1, 33, 34, 57};
  word_begin("word_bias_once");
  for (int s = 0; s < 4; s++) begin
    set_bias(s, 0, 16'(301 + s));
    set_bias(s, 1, 16'(517 + 7 * s));
    set_bias(s, 2, 16'(709 + 13 * s));
    word_set_thermal(s, 32'd0, 32'd0);
  end
  word_commit();
  foreach (channels[i]) pulses.push_back(word_pulse(channels[i], 500, 2, i));
  foreach (channels[i]) pulses.push_back(word_pulse(channels[i], 500, 2, 5900 + i));
  push_shot(1);
  word_push_layer(1, 6000, pulses);
  wait_idle();
  wait_cycles(64 * 4);
  sum = '{default: '0};
  foreach (word_bias_values[i])
    for (int s = 0; s < 4; s++) sum[s] += word_bias_values[i][48*s+:48];
  for (int p = 1; p < word_publish_cycles.size(); p++) begin
    for (int s = 0; s < 4; s++) begin
      logic [47:0] entered;
      entered = '0;
      foreach (word_bias_cycles[i])
        if (word_bias_cycles[i] > word_publish_cycles[p-1] && word_bias_cycles[i] < word_publish_cycles[p])
          entered += word_bias_values[i][48*s+:48];
      check_value($sformatf("M[%0d] step at publish %0d", s, word_publish_cycles[p]),
                  word_publish_model[p][48*s+:48] - word_publish_model[p-1][48*s+:48], entered);
    end
  end
  for (int s = 0; s < 4; s++) begin
    check_value($sformatf("M[%0d] against the sum of bias_w", s),
                word_publish_model[word_publish_model.size()-1][48*s+:48], sum[s]);
    check_value($sformatf("D[%0d] after the last publish", s), u_dut.thm_pend[48*s+:48], 0);
    if (sum[s] == 0) fail($sformatf("no bias deposited at stage %0d", s));
  end
  word_finish();
endtask

// bias per awake generator that is not a multiple of an LSB, no heat decay and no trim
task automatic word_edge_setup(input int channels[$], input int lead, input int defer_max,
                               input int cooldown);
  for (int s = 0; s < 4; s++) begin
    foreach (channels[i]) set_coef(s, channels[i], 18'(1 + $urandom % 200000));
    set_bias(s, 0, 16'(7001 + 97 * s));
    set_bias(s, 1, 16'(5003 + 61 * s));
    set_bias(s, 2, 16'(301 + 33 * s));
    word_set_thermal(s, 32'd0, 32'd0);
  end
  word_set_shifts(24, 26, 28, 30);
  set_lead(16'(lead));
  reg_write(ADDR_DEFER_MAX, defer_max);
  reg_write(ADDR_COOLDOWN, cooldown);
  word_commit();
endtask

// budgets on the running sum of E + G, exact on some stages and one LSB above on the others
task automatic word_edge_budget(input word_pulse_t pulses[$], input int length, input int step,
                                output logic [47:0] budget[4]);
  for (int s = 0; s < 4; s++) begin
    word_total[s] = mpc_ref_pkg::add48(word_total[s], word_layer_energy(s, pulses));
    word_held[s] = mpc_ref_pkg::add48(word_held[s], word_layer_bias(s, pulses, length));
    budget[s] = mpc_ref_pkg::add48(word_total[s], word_held[s]) + 48'((step + s) % 2);
  end
  word_set_budget(budget);
  word_commit();
endtask

// three layers of 16 sleeping generators queued behind a running layer, each admitted on a
// budget edge, so their wake windows overlap and M accumulates every deposit
task automatic test_word_wake_overlap_edge();
  int groups[4][$];
  int all_channels[$];
  int lengths[4];
  word_pulse_t layers[4][$];
  logic [47:0] budget[4];
  watchdog_limit = 2_000_000;
  groups[0] = {56, 57, 58, 59};
  for (int c = 0; c < 16; c++) begin
    groups[1].push_back(c);
    groups[2].push_back(16 + c);
    groups[3].push_back(32 + c);
  end
  lengths = '{2500, 40, 40, 40};
  foreach (groups[k]) all_channels = {all_channels, groups[k]};
  word_begin("word_wake_overlap_edge");
  word_trace_option("invariant", 1);
  word_edge_setup(all_channels, 200, 0, 256);
  word_total = '{default: '0};
  word_held = '{default: '0};

  push_shot(1);
  for (int k = 0; k < 4; k++) begin
    word_make_layer(layers[k], groups[k]);
    word_edge_budget(layers[k], lengths[k], k, budget);

    // complete early in a window, so the decision misses the cycles after a bias_w enters D
    word_wait_phase(12);
    word_push_layer(k + 1, lengths[k], layers[k]);
    word_wait_admits(k + 1);
  end
  if (word_end_cycles.size() != 0) fail("the first layer ended before the others were admitted");
  word_check_settled(budget);
  word_finish();
  word_check_counters(4, 0, 0);
endtask

// a short layer on a budget edge starts in mid-window straight after a long one, and a layer
// one LSB over the edge arrives as the long one ends: its bias estimate is still owed for two
// windows, so the new layer is deferred until a remainder leaves O
task automatic test_word_layer_change_edge();
  int channels[$];
  int long_channels[$];
  int short_channels[$];
  int probe_channels[$];
  word_pulse_t long_layer[$];
  word_pulse_t short_layer[$];
  word_pulse_t probe[$];
  word_pulse_t none[$];
  logic [47:0] budget[4];
  longint pad_start;
  longint long_end;
  int long_length;
  logic [31:0] deferred;
  watchdog_limit = 2_000_000;
  long_channels = {48, 49, 50, 51};
  short_channels = {0, 1, 2, 3, 4, 5, 6, 7};
  probe_channels = {8, 9, 10, 11};
  channels = {long_channels, short_channels, probe_channels};
  word_begin("word_layer_change_edge");
  word_trace_option("invariant", 1);
  word_edge_setup(channels, 100, 8, 64);
  word_total = '{default: '0};
  word_held = '{default: '0};

  // an empty layer first, so the long one starts at a known cycle
  word_set_all_budgets(48'd0);
  word_commit();
  push_shot(1);
  push_empty_layer(1, 1000);
  while (word_start_cycles.size() == 0) @(posedge clk);
  pad_start = word_start_cycles[0];
  long_length = 1500 + int'((64 - (pad_start + 1000 + 1500 - 32) % 64) % 64);

  word_make_layer(long_layer, long_channels);
  long_layer.push_back(word_pulse(long_channels[0], 21000, 8, long_length - 8));
  word_edge_budget(long_layer, long_length, 0, budget);
  word_push_layer(2, long_length, long_layer);
  word_wait_admits(2);

  word_make_layer(short_layer, short_channels);
  word_edge_budget(short_layer, 24, 1, budget);
  word_wait_phase(12);
  word_push_layer(3, 24, short_layer);
  word_wait_admits(3);

  word_make_layer(probe, probe_channels);
  for (int s = 0; s < 4; s++)
    budget[s] = word_fit(s, probe, 24) - 48'd1;
  word_set_budget(budget);
  word_commit();
  while (word_end_cycles.size() < 2) @(posedge clk);
  long_end = word_end_cycles[1];
  wait_cycles(4);
  word_push_layer(4, 24, probe);
  word_check_settled(budget);
  word_finish();

  if (word_start_cycles.size() != 4) begin
    fail($sformatf("%0d layers started, expected 4", word_start_cycles.size()));
  end else begin
    check_value("long layer start", word_start_cycles[1], pad_start + 1000);
    check_value("short layer start", word_start_cycles[2], long_end + 1);
    check_value("short layer start in the window", word_start_cycles[2] % 64, 32);
  end
  reg_read(ADDR_CNT_DEFERRED, deferred);
  if (deferred == 0) fail("layer over the edge admitted while the long layer's bias was owed");
  word_check_counters(4, deferred, 0);
endtask

// a commit is carried out while a deferred layer waits out a long COOLDOWN with a layer of its
// shot queued behind it, the stream keeps flowing, and the raised budget admits the deferred
// layer on its next evaluation
task automatic test_word_commit_deferred();
  int channels[$];
  int groups[5][$];
  word_pulse_t layers[5][$];
  longint request;
  longint last_beat;
  longint done;
  logic [31:0] pending;
  watchdog_limit = 2_000_000;
  groups[0] = {1, 34};
  groups[1] = {2, 35};
  groups[2] = {3, 36, 58};
  groups[3] = {4, 37};
  groups[4] = {5, 59};
  foreach (groups[k]) channels = {channels, groups[k]};
  word_begin("word_commit_deferred");
  word_edge_setup(channels, 64, 10, 2000);
  word_total = '{default: '0};
  word_held = '{default: '0};
  foreach (layers[k]) word_make_layer(layers[k], groups[k]);

  word_fit_budget(layers[0], 4'h1, 4'hE);
  word_commit();
  push_shot(1);
  word_push_layer(1, 40, layers[0]);
  word_push_layer(2, 40, layers[1]);
  word_wait_counter(ADDR_CNT_DEFERRED, 1);

  // requested with a layer of the next shot open
  push_shot(2);
  word_push_layer(1, 40, layers[2], 0, 1);
  wait_stream_drained();
  wait_cycles(20);
  word_set_all_budgets(E_MAX);
  word_stall_cycles = 0;
  word_stall_count = 1'b1;
  request = longint'(u_dut.reg_time);
  word_commit_request();
  word_push_layer(1, 40, layers[2], 1);
  word_push_layer(2, 40, layers[3]);
  push_shot(3);
  word_push_layer(1, 40, layers[4]);
  word_commit_wait(5000);
  wait_stream_drained();
  word_stall_count = 1'b0;

  // the trace holds the cycles of the last beat and of COMMIT_DONE
  last_beat = -1;
  foreach (word_last_cycles[i]) if (word_last_cycles[i] > request && last_beat < 0)
    last_beat = word_last_cycles[i];
  done = word_irq_cycles.size() ? word_irq_cycles[word_irq_cycles.size() - 1] : -1;
  if (last_beat < 0 || done < last_beat || done > last_beat + 26)
    fail($sformatf("COMMIT_DONE in cycle %0d, the open layer's last beat in cycle %0d", done,
                   last_beat));
  if (word_stall_cycles > 24 + 3)
    fail($sformatf("stream held for %0d cycles while the commit was pending",
                   word_stall_cycles));
  if (word_admit_cycles.size() != 0)
    fail("deferred layer admitted before COOLDOWN ran out");

  wait_idle();
  word_finish();
  word_check_counters(5, 1, 0);
  begin
    longint deferral;
    deferral = -1;
    foreach (log_entries[i])
      if (entry_kind(log_entries[i]) == LOG_KIND_DEFER) deferral = longint'(log_entries[i][47:0]);
    if (word_admit_cycles.size() == 0 || deferral < 0)
      fail("no deferral or no admit");
    else if (word_admit_cycles[0] < deferral + 2000 - 2 || word_admit_cycles[0] > deferral + 2000 + 100)
      fail($sformatf("deferred layer admitted %0d cycles after its deferral, COOLDOWN 2000",
                     word_admit_cycles[0] - deferral));
  end
endtask

// build options: the removed feature reads zero and the model runs without it
task automatic test_word_option();
  logic [31:0] cap;
  logic [31:0] value;
  int expected;
  watchdog_limit = 2_000_000;
  if (!$value$plusargs("WORD_CAP=%d", expected)) expected = 7;
  word_begin("word_option");
  reg_read(ADDR_CAP, cap);
  check_value("CAP", cap, expected);
  word_random_energy();
  word_random_thermal();
  word_commit();
  reg_read(stage_addr(2, OFS_C2), value);
  if (!cap[CAP_SECTION2]) check_value("C2[2] without the second section", value, 0);
  reg_read(stage_addr(1, OFS_TRIM_GAIN), value);
  if (!cap[CAP_TRIM]) check_value("TRIM_GAIN[1] without the trim", value, 0);
  u_plant.interval = 31;
  word_random_schedule(150_000, 50_000, 1'b0, 32);
  word_finish();
endtask

// one process per test
string word_request = "";
bit    word_claimed = 1'b0;
bit    word_done = 1'b0;

`define MPC_WORD_TEST(NAME, CALL) \
  initial begin \
    wait (word_request != ""); \
    if (word_request == NAME) begin \
      word_claimed = 1'b1; \
      CALL; \
      word_done = 1'b1; \
    end \
  end

`MPC_WORD_TEST("word_random_energy", test_word_random_energy())
`MPC_WORD_TEST("word_random_admission", test_word_random_admission())
`MPC_WORD_TEST("word_rounding", test_word_rounding())
`MPC_WORD_TEST("word_budget_exact", test_word_budget_exact())
`MPC_WORD_TEST("word_full_scale", test_word_full_scale())
`MPC_WORD_TEST("word_budget_mid_layer", test_word_budget_mid_layer())
`MPC_WORD_TEST("word_defer_abort", test_word_defer_abort())
`MPC_WORD_TEST("word_commit_mid_window", test_word_commit_mid_window())
`MPC_WORD_TEST("word_decide_while_running", test_word_decide_while_running())
`MPC_WORD_TEST("word_trip_owed", test_word_trip_owed())
`MPC_WORD_TEST("word_late_pulses", test_word_late_pulses())
`MPC_WORD_TEST("word_bias_running", test_word_bias_running())
`MPC_WORD_TEST("word_kept_running", test_word_kept_running())
`MPC_WORD_TEST("word_cooldown_publish", test_word_cooldown_publish())
`MPC_WORD_TEST("word_c1_seconds", test_word_c1_seconds())
`MPC_WORD_TEST("word_bias_once", test_word_bias_once())
`MPC_WORD_TEST("word_wake_overlap_edge", test_word_wake_overlap_edge())
`MPC_WORD_TEST("word_layer_change_edge", test_word_layer_change_edge())
`MPC_WORD_TEST("word_commit_deferred", test_word_commit_deferred())
`MPC_WORD_TEST("word_option", test_word_option())
`MPC_WORD_TEST("word_reset_traffic", test_word_reset_traffic())

`undef MPC_WORD_TEST

task automatic run_word_test(input string name, output bit found);
  word_request = name;
  @(posedge clk);
  found = word_claimed;
  if (found) wait (word_done);
endtask
