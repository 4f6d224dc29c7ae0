// layers behind a running layer that keeps their generators awake

localparam int READY_AHEAD_LENGTH = 400;
localparam int READY_LENGTH = 30;

// the admit entry's TIME, observed by the issue lanes this many cycles later on awake generators
localparam int READY_ADMIT_START = 6;

typedef struct {
  longint ahead_wake;
  longint ahead_start;
  longint ahead_done;
  longint push;
  longint admit;
  longint start;
  int     distance;
} ready_run_t;

int ready_shot = 1;

function automatic longint ready_max(input longint a, input longint b);
  return a > b ? a : b;
endfunction

function automatic longint ready_admit_entry(input int shot, input int tag);
  foreach (log_entries[i])
    if (entry_kind(log_entries[i]) == LOG_KIND_ADMIT && entry_shot(log_entries[i]) == 16'(shot) &&
        entry_tag(log_entries[i]) == 16'(tag))
      return longint'(log_entries[i][47:0]) + longint'(reset_end_cycle);
  return -1;
endfunction

function automatic longint ready_last_rise(input int channel, input longint first, input longint last);
  longint found;
  found = -1;
  for (int i = 0; i < collide_power_rises[channel].size(); i++)
    if (collide_power_rises[channel][i] >= first && collide_power_rises[channel][i] <= last)
      found = collide_power_rises[channel][i];
  return found;
endfunction

// One shot of the long layer on the kept channels, then one shot of the short layer on the kept
// channels and the fresh one (none when negative), sent so that its admit entry falls target
// cycles before the long layer has ended. latency is the guess from push to admit entry.
task automatic ready_run(input int kept[$], input int fresh, input int target, input int latency,
                         output ready_run_t run);
  word_pulse_t ahead[$];
  word_pulse_t layer[$];
  longint sent;
  int issues_before;

  foreach (kept[i]) ahead.push_back(word_pulse(kept[i], 1000 + int'($urandom % 30000), 2, 0));
  foreach (kept[i])
    ahead.push_back(word_pulse(kept[i], 1000 + int'($urandom % 30000), 2, READY_AHEAD_LENGTH - 3));
  foreach (kept[i]) layer.push_back(word_pulse(kept[i], 1000 + int'($urandom % 30000), 5, 0));
  if (fresh >= 0) layer.push_back(word_pulse(fresh, 1000 + int'($urandom % 30000), 5, 0));
  run.admit = -1;
  run.start = -1;
  run.distance = 0;

  // long layer, timed from its first pulse on lane 0
  issues_before = u_gen.issues.size();
  sent = cycle;
  push_shot(ready_shot);
  word_push_layer(1, READY_AHEAD_LENGTH, ahead);
  while (u_gen.issues.size() == issues_before && cycle - sent < 20000) @(posedge clk);
  if (u_gen.issues.size() == issues_before) begin
    fail($sformatf("shot %0d: long layer never started", ready_shot));
    ready_shot += 2;
    return;
  end
  run.ahead_start = u_gen.issues[issues_before].cycle;
  run.ahead_done = run.ahead_start + READY_AHEAD_LENGTH;
  run.ahead_wake = -1;
  foreach (kept[i]) run.ahead_wake = ready_max(run.ahead_wake, ready_last_rise(kept[i], sent, run.ahead_start));

  // short layer
  if (cycle >= run.ahead_done - target - latency)
    fail($sformatf("shot %0d: send cycle %0d already passed", ready_shot + 1, run.ahead_done - target - latency));
  wait_until_cycle(run.ahead_done - target - latency);
  run.push = cycle;
  push_shot(ready_shot + 1);
  word_push_layer(2, READY_LENGTH, layer);
  while (u_gen.issues.size() <= issues_before + ahead.size() && cycle < run.ahead_done + 2000) @(posedge clk);
  if (u_gen.issues.size() > issues_before + ahead.size()) begin
    issue_t first;
    first = u_gen.issues[issues_before+ahead.size()];
    run.start = first.cycle;
    if (first.lane != 0 || first.channel != kept[0])
      fail($sformatf("shot %0d: first pulse on lane %0d channel %0d, expected lane 0 channel %0d", ready_shot + 1,
                     first.lane, first.channel, kept[0]));
  end else begin
    fail($sformatf("shot %0d: short layer never started", ready_shot + 1));
  end

  wait_idle();
  run.admit = ready_admit_entry(ready_shot + 1, 2);
  if (run.admit < 0) fail($sformatf("shot %0d: no admit entry in the log", ready_shot + 1));
  else run.distance = int'(run.ahead_done - run.admit);
  ready_shot += 2;
endtask

// The short layer starts as soon as the long one has ended, six cycles after its admit entry,
// and LEAD after the last wake it waits for. A kept generator is never gated once the short
// layer is admitted ahead of the end.
task automatic ready_check(input string name, input int kept[$], input int fresh, input int lead,
                           input ready_run_t run);
  longint wake;
  longint earliest;
  longint latest;
  if (run.start < 0 || run.admit < 0) return;

  if (run.ahead_wake < 0) begin
    fail($sformatf("%s: no wake before the long layer", name));
  end else if (run.ahead_start < run.ahead_wake + lead || run.ahead_start > run.ahead_wake + lead + 5) begin
    fail($sformatf("%s: long layer starts %0d cycles after its last wake, expected %0d to %0d", name,
                   run.ahead_start - run.ahead_wake, lead, lead + 5));
  end

  wake = -1;
  foreach (kept[i]) begin
    if (run.distance >= 1 && collide_count(collide_power_falls[kept[i]], run.ahead_start, run.start) != 0)
      fail($sformatf("%s: generator %0d gated between the layers, admitted %0d cycles before the end", name,
                     kept[i], run.distance));
    wake = ready_max(wake, ready_last_rise(kept[i], run.ahead_start + 1, run.start));
  end
  if (fresh >= 0) begin
    longint rise;
    rise = ready_last_rise(fresh, run.push, run.start);
    if (rise < 0) fail($sformatf("%s: generator %0d not woken for the short layer", name, fresh));
    wake = ready_max(wake, rise);
  end

  if (wake < 0) begin
    earliest = ready_max(run.ahead_done, run.admit + READY_ADMIT_START);
    latest = earliest;
  end else begin
    earliest = ready_max(run.ahead_done, wake + lead);
    latest = ready_max(run.ahead_done, wake + lead + 5);
  end
  $display("%s: admitted %0d cycles before the long layer ends, starts %0d cycles after it ended, %0d after the admit entry%s",
           name, run.distance, run.start - run.ahead_done, run.start - run.admit,
           wake < 0 ? "" : $sformatf(", %0d after the last wake", run.start - wake));
  if (run.start < earliest || run.start > latest)
    fail($sformatf("%s: short layer starts in cycle %0d, %0d cycles after the long layer ended, expected cycle %0d%s",
                   name, run.start, run.start - run.ahead_done, earliest,
                   latest == earliest ? "" : $sformatf(" to %0d", latest)));
endtask

task automatic ready_setup(input int lead);
  void'($urandom(seed));
  clean_start();
  start_log_drain(16);
  set_lead(16'(lead));
  commit();
endtask

// each admission distance is reached within three cycles, the push moved by the miss
task automatic test_ready_kept(input string name, input int kept[$], input int fresh, input int lead,
                               input int targets[$]);
  int latency;
  ready_setup(lead);
  latency = 25;
  foreach (targets[t]) begin
    bit hit;
    hit = 1'b0;
    for (int attempt = 0; attempt < 4 && !hit; attempt++) begin
      ready_run_t run;
      ready_run(kept, fresh, targets[t], latency, run);
      ready_check($sformatf("%s, %0d before the end", name, targets[t]), kept, fresh, lead, run);
      if (run.admit < 0) break;
      hit = run.distance >= targets[t] - 3 && run.distance <= targets[t] + 3;
      latency += targets[t] - run.distance;
    end
    if (!hit) fail($sformatf("%s: admission %0d cycles before the end never reached", name, targets[t]));
  end
  finish_path();
endtask

// admissions from eight cycles before the long layer ends to three after it
task automatic test_ready_end(input string name, input int lead);
  int latency;
  bit hit_ahead;
  bit hit_after;
  ready_setup(lead);
  latency = 25;
  hit_ahead = 1'b0;
  hit_after = 1'b0;
  for (int target = 8; target >= -3; target--) begin
    ready_run_t run;
    ready_run('{7}, -1, target, latency, run);
    ready_check($sformatf("%s, %0d before the end", name, target), '{7}, -1, lead, run);
    if (run.admit < 0) continue;
    if (run.distance >= 1 && run.distance < READY_ADMIT_START) hit_ahead = 1'b1;
    if (run.distance <= 0) hit_after = 1'b1;
    latency += target - run.distance;
  end
  if (!hit_ahead) fail($sformatf("%s: no admission within six cycles ahead of the end", name));
  if (!hit_after) fail($sformatf("%s: no admission after the long layer ended", name));
  finish_path();
endtask

`define MPC_READY_TEST(NAME, CALL) \
  initial begin \
    wait (path_request != ""); \
    if (path_request == NAME) begin \
      path_claimed = 1'b1; \
      CALL; \
      path_done = 1'b1; \
    end \
  end

`MPC_READY_TEST("ready_kept", test_ready_kept("ready_kept", '{7}, -1, 200, '{37, 49, 61, 73, 85, 97}))
`MPC_READY_TEST("ready_kept_lead_zero", test_ready_kept("ready_kept_lead_zero", '{7}, -1, 0, '{37, 49, 61, 73, 85, 97}))
`MPC_READY_TEST("ready_kept_pair", test_ready_kept("ready_kept_pair", '{7, 40}, -1, 200, '{37, 61, 97}))
`MPC_READY_TEST("ready_kept_fresh", test_ready_kept("ready_kept_fresh", '{7}, 20, 200, '{37, 61, 97}))
`MPC_READY_TEST("ready_kept_end", test_ready_end("ready_kept_end", 200))
`MPC_READY_TEST("ready_kept_end_lead_zero", test_ready_end("ready_kept_end_lead_zero", 0))

`undef MPC_READY_TEST
