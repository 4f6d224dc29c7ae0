// layers discarded behind a long layer while their records are still estimated

localparam int DISCARD_LONG = 200;
localparam int DISCARD_SHORT = 20;
localparam int DISCARD_QUEUED = 7;
localparam int DISCARD_MORE = 2;
localparam int DISCARD_LEAD_IN = 30;
localparam int DISCARD_OFFSETS = 24;
localparam int DISCARD_TRIES = 4;
localparam int DISCARD_WAVE_LONG = 11;
localparam int DISCARD_WAVE_QUEUED = 22;
localparam int DISCARD_WAVE_LATER = 33;

typedef struct {
  longint start;
  longint last;
  longint header;
  longint discard;
  int     offset;
  bit     hit;
  int     counted;
} discard_result_t;

// cycles from a push or write launch to the event it makes, refined by every attempt
int discard_stream_lag = 1;
int discard_write_lag = 4;
int discard_abort_lag = 22;

function automatic int discard_issues(input int first, input int wave, output longint at);
  int count;
  count = 0;
  at = -1;
  for (int i = first; i < u_gen.issues.size(); i++) begin
    if (u_gen.issues[i].wave != wave) continue;
    if (at < 0) at = u_gen.issues[i].cycle;
    count++;
  end
  return count;
endfunction

function automatic longint discard_decision(input int first, input int desc, input bit admit);
  for (int i = first; i < decisions_seen.size(); i++)
    if (decisions_seen[i].desc == desc && decisions_seen[i].admit == admit) return decisions_seen[i].cycle;
  return -1;
endfunction

// A runs 200 cycles on channel 2. Seven short layers of its shot fill the other descriptors and
// two more wait behind them. A flush, or the budget abort of the first short layer, discards
// them all offset cycles before A's end.
task automatic discard_attempt(input bit use_abort, input int offset, ref int shot,
                               output discard_result_t result);
  int tag;
  int issues_before;
  int beats_before;
  int starts_before;
  int ends_before;
  int decisions_before;
  int long_desc;
  int first_desc;
  int high;
  int count;
  bit first_played;
  longint target;
  longint launch;
  longint write_launch;
  longint admitted;
  longint later_start;
  longint long_end;
  longint at;
  logic [31:0] underrun_before;
  logic [31:0] underrun_after;
  logic [31:0] aborted_before;
  logic [31:0] aborted_after;
  logic [31:0] deferred_before;
  logic [31:0] deferred_after;
  logic [31:0] status;

  tag = 16 * shot;
  result.start = -1;
  result.header = -1;
  result.discard = -1;
  result.offset = -1;
  result.hit = 1'b0;
  result.counted = 0;

  reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_UNDERRUN);
  reg_read(ADDR_CNT_UNDERRUN, underrun_before);
  reg_read(ADDR_CNT_ABORTED, aborted_before);
  reg_read(ADDR_CNT_DEFERRED, deferred_before);
  c2_settle();
  issues_before = u_gen.issues.size();
  beats_before = u_src.accepted_cycle.size();
  starts_before = starts_seen.size();
  ends_before = ends_seen.size();
  decisions_before = decisions_seen.size();
  if (use_abort) expect_budget_abort(shot, tag + 1);

  // the long layer, timed from its pulse at the issue lanes
  push_shot(shot);
  u_src.push(beat_layer(tag, DISCARD_LONG), 1'b0);
  u_src.push(beat_pulse(2, DISCARD_WAVE_LONG, $urandom, 8, 0), 1'b1);
  launch = cycle;
  while (discard_issues(issues_before, DISCARD_WAVE_LONG, at) == 0 && cycle - launch < 4000) @(negedge clk);
  if (at < 0) begin
    fail($sformatf("long layer of shot %0d never issued its pulse", shot));
    shot += 2;
    return;
  end
  result.start = at;
  result.last = at + DISCARD_LONG - 1;

  // the short layers, as fast as the intake takes them
  if (use_abort) target = result.last - offset - discard_abort_lag;
  else target = result.last + 1 - DISCARD_LEAD_IN - offset;
  wait_until_cycle(target - discard_stream_lag);
  launch = cycle;
  for (int i = 0; i < DISCARD_QUEUED + DISCARD_MORE; i++) begin
    u_src.push(beat_layer(tag + 1 + i, DISCARD_SHORT), 1'b0);
    u_src.push(beat_pulse(2, DISCARD_WAVE_QUEUED, $urandom, 4, 0), 1'b0);
    u_src.push(beat_pulse(3, DISCARD_WAVE_QUEUED, 16'h2000 + $urandom % 16'h1000, 4, 1), 1'b1);
  end

  if (!use_abort) begin
    write_launch = result.last + 1 - offset - discard_write_lag;
    c2_write_at(write_launch, ADDR_CTRL, 32'h5);
  end
  wait_until_cycle(result.last + 40);
  c2_settle();

  // the cycles that were really hit
  if (u_src.accepted_cycle.size() > beats_before + 3) result.header = longint'(u_src.accepted_cycle[beats_before + 3]);
  if (starts_seen.size() <= starts_before || starts_seen[starts_before].cycle != result.start) begin
    fail($sformatf("long layer of shot %0d has no start in cycle %0d", shot, result.start));
    long_desc = 0;
  end else begin
    long_desc = starts_seen[starts_before].desc;
  end
  first_desc = (long_desc + 1) % 8;
  if (use_abort) begin
    longint bit_cycle;
    bit_cycle = discard_decision(decisions_before, first_desc, 1'b0);
    if (bit_cycle < 0) fail($sformatf("no discard bit for shot %0d tag %0d", shot, tag + 1));
    else result.discard = bit_cycle - 1;
    result.offset = int'(result.last - result.discard);
    result.hit = result.discard >= 0 && result.offset == offset;
    if (result.discard >= 0 && result.header >= 0) discard_abort_lag = int'(result.discard - result.header);
  end else begin
    if (flush_cycles.size() > 0) result.discard = flush_cycles[flush_cycles.size()-1];
    result.offset = int'(result.last + 1 - result.discard);
    result.hit = result.offset == offset && result.header == result.discard - DISCARD_LEAD_IN;
    if (result.discard >= 0) discard_write_lag = int'(result.discard - write_launch);
  end
  if (result.header >= 0) discard_stream_lag = int'(result.header - launch);

  // the next shot, after every short layer is gone
  push_shot(shot + 1);
  u_src.push(beat_layer(tag + 12, DISCARD_SHORT), 1'b0);
  u_src.push(beat_pulse(2, DISCARD_WAVE_LATER, $urandom, 4, 0), 1'b1);
  wait_idle();
  log_drain_once();
  reg_read(ADDR_CNT_UNDERRUN, underrun_after);
  reg_read(ADDR_IRQ_STATUS, status);
  reg_read(ADDR_CNT_ABORTED, aborted_after);
  reg_read(ADDR_CNT_DEFERRED, deferred_after);
  c2_settle();

  // An underrun may count only where the discard falls in A's last cycle or later and the first
  // short layer was not admitted by then. A discard in an earlier cycle leaves no layer to wait for.
  high = 0;
  if (result.discard >= result.last) begin
    admitted = discard_decision(decisions_before, first_desc, 1'b1);
    if (admitted < 0 || admitted >= result.last - 1) high = 1;
  end
  result.counted = int'(underrun_after - underrun_before);
  if (result.counted < 0 || result.counted > high)
    fail($sformatf("%s %0d cycles before the end of shot %0d: UNDERRUN rose by %0d, expected at most %0d",
                   use_abort ? "budget abort" : "flush", result.offset, shot, result.counted, high));
  if (status[IRQ_UNDERRUN] && high == 0)
    fail($sformatf("%s %0d cycles before the end of shot %0d: IRQ_STATUS.UNDERRUN set",
                   use_abort ? "budget abort" : "flush", result.offset, shot));
  else if (status[IRQ_UNDERRUN] != (result.counted > 0))
    fail($sformatf("%s %0d cycles before the end of shot %0d: IRQ_STATUS.UNDERRUN %0d with UNDERRUN risen by %0d",
                   use_abort ? "budget abort" : "flush", result.offset, shot, status[IRQ_UNDERRUN],
                   result.counted));
  check_value("ABORTED rise", aborted_after - aborted_before, 1);
  check_value("DEFERRED rise", deferred_after - deferred_before, 0);

  // A plays to its end
  long_end = -1;
  for (int i = ends_before; i < ends_seen.size(); i++)
    if (long_end < 0 && ends_seen[i].desc == long_desc) long_end = ends_seen[i].cycle;
  if (long_end != result.last)
    fail($sformatf("long layer of shot %0d ends in cycle %0d, expected %0d", shot, long_end, result.last));
  check_value("pulses of the long layer", discard_issues(issues_before, DISCARD_WAVE_LONG, at), 1);

  // The short layers reach no generator. A first short layer that starts in the flush cycle
  // itself was running when the flush came, so it plays whole.
  if (discard_issues(issues_before, DISCARD_WAVE_LATER, later_start) != 1)
    fail($sformatf("layer of shot %0d issued %0d pulses", shot + 1,
                   discard_issues(issues_before, DISCARD_WAVE_LATER, at)));
  first_played = 1'b0;
  for (int i = starts_before + 1; i < starts_seen.size(); i++) begin
    if (starts_seen[i].cycle == later_start) continue;
    if (!use_abort && starts_seen[i].desc == first_desc && starts_seen[i].cycle == result.discard &&
        result.discard == result.last + 1) begin
      first_played = 1'b1;
      continue;
    end
    fail($sformatf("layer on descriptor %0d started in cycle %0d behind the long layer of shot %0d",
                   starts_seen[i].desc, starts_seen[i].cycle, shot));
  end
  count = discard_issues(issues_before, DISCARD_WAVE_QUEUED, at);
  if (count != 2 * int'(first_played))
    fail($sformatf("%0d pulses of the short layers of shot %0d issued, first in cycle %0d", count, shot, at));

  $display("%s in cycle end%s%0d, first header in end%s%0d: UNDERRUN rose by %0d (at most %0d), IRQ_STATUS.UNDERRUN %0d%s%s",
           use_abort ? "budget abort decided" : "flush", result.discard > result.last ? "+" : "-",
           result.discard > result.last ? result.discard - result.last : result.last - result.discard,
           result.header > result.last ? "+" : "-",
           result.header > result.last ? result.header - result.last : result.last - result.header,
           result.counted, high, status[IRQ_UNDERRUN], first_played ? ", first short layer played" : "",
           result.hit ? "" : $sformatf(", offset %0d missed", offset));
  shot += 2;
endtask

// every offset from 0 to 23, each retried until its cycles are hit
task automatic test_discard_underrun(input bit use_abort);
  bit hit[DISCARD_OFFSETS];
  int shot;
  clean_start();
  expect_all_admitted = 1'b0;
  set_lead(16'd4);

  // only channel 3 costs energy, at stage 0, so the first short layer fails and nothing else
  if (use_abort) begin
    set_coef(0, 3, 18'd1);
    reg_write(ADDR_DEFER_MAX, 32'd0);
    set_budget(0, 48'd100000);
  end
  commit();

  shot = 1;
  foreach (hit[k]) hit[k] = 1'b0;
  for (int offset = 0; offset < DISCARD_OFFSETS; offset++) begin
    for (int attempt = 0; attempt < DISCARD_TRIES && !hit[offset]; attempt++) begin
      discard_result_t result;
      discard_attempt(use_abort, offset, shot, result);
      if (result.hit) hit[offset] = 1'b1;
    end
  end
  finish_path();
  foreach (hit[k])
    if (!hit[k]) fail($sformatf("%s %0d cycles before the end never hit", use_abort ? "budget abort" : "flush", k));
endtask

`define MPC_DISCARD_TEST(NAME, CALL) \
  initial begin \
    wait (path_request != ""); \
    if (path_request == NAME) begin \
      path_claimed = 1'b1; \
      CALL; \
      path_done = 1'b1; \
    end \
  end

`MPC_DISCARD_TEST("underrun_flush_discard", test_discard_underrun(1'b0))
`MPC_DISCARD_TEST("underrun_abort_discard", test_discard_underrun(1'b1))

`undef MPC_DISCARD_TEST
