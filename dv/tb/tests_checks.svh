// first decisions with one tag throughout

typedef struct {
  logic [3:0]  kind;
  logic [15:0] shot;
  int          defers;
} decision_entry_t;

decision_entry_t repeat_expected[$];

function automatic void expect_decision(input logic [3:0] kind, input int shot, input int defers);
  repeat_expected.push_back('{kind, 16'(shot), defers});
endfunction

task automatic push_repeat_layers(input int shot, input int count, input int pool[$]);
  push_shot(shot);
  for (int i = 0; i < count; i++) begin
    if (i % 3 == 2) push_empty_layer(5, 1 + $urandom % 6);
    else push_grid_layer(5, 10 + $urandom % 20, 4, pool, 2, 2);
    expect_decision(LOG_KIND_ADMIT, shot, 0);
  end
endtask

// 4,194,032 at stage 0 with channel 0 at full coefficient and a shift of 28
task automatic push_costly_layer(input int tag);
  u_src.push(beat_layer(tag, 40), 1'b0);
  for (int i = 0; i < 4; i++) u_src.push(beat_pulse(0, 1, 16'h7FFF, 1, 4 * i), i == 3);
endtask

function automatic int repeat_admits();
  int count;
  count = 0;
  foreach (repeat_expected[i]) if (repeat_expected[i].kind == LOG_KIND_ADMIT) count++;
  return count;
endfunction

// admits, deferrals and budget aborts in the log, in stream order
task automatic check_repeat_entries();
  int next;
  next = 0;
  foreach (log_entries[i]) begin
    logic [3:0] kind;
    kind = entry_kind(log_entries[i]);
    if (kind == LOG_KIND_ABORT && entry_cause(log_entries[i]) != CAUSE_BUDGET) continue;
    if (kind != LOG_KIND_ADMIT && kind != LOG_KIND_DEFER && kind != LOG_KIND_ABORT) continue;
    if (next >= repeat_expected.size()) begin
      fail($sformatf("log entry %0d: decision of kind %0d not expected", i, kind));
      continue;
    end
    check_value($sformatf("decision %0d kind", next), kind, repeat_expected[next].kind);
    check_value($sformatf("decision %0d shot", next), entry_shot(log_entries[i]),
                repeat_expected[next].shot);
    check_value($sformatf("decision %0d tag", next), entry_tag(log_entries[i]), 5);
    check_value($sformatf("decision %0d deferrals", next), log_entries[i][LOG_DEFERS_LSB+:8],
                repeat_expected[next].defers);
    next++;
  end
  if (next != repeat_expected.size())
    fail($sformatf("%0d decisions in the log, expected %0d", next, repeat_expected.size()));
endtask

task automatic test_repeat_tags();
  logic [5:0] shifts[4];
  int cheap[$];
  int latency;
  logic [31:0] counter;
  logic [47:0] model;
  clean_start();
  start_log_drain(2);
  expect_all_admitted = 1'b0;
  expect_trip = 1'b1;
  repeat_expected.delete();
  cheap = '{1, 2, 3, 4};

  // channel 0 costs about 2^20 a pulse at stage 0, the other channels nothing
  set_coef(0, 0, 18'h3FFFF);
  shifts = '{28, 0, 0, 0};
  set_shift(shifts);
  reg_write(ADDR_DEFER_MAX, 32'd8);
  reg_write(ADDR_COOLDOWN, 32'd400);
  set_budget(0, 48'd100000);
  commit();

  // two layers of one shot and tag wait behind a deferred layer, the first of them deferred
  // as soon as the layer ahead is admitted; the log is read often, so its deferral is read
  // while the second one waits
  push_shot(1);
  push_costly_layer(5);
  push_costly_layer(5);
  push_grid_layer(5, 40, 8, cheap);
  for (int i = 0; i < 2; i++) begin
    expect_decision(LOG_KIND_DEFER, 1, 1);
    expect_decision(LOG_KIND_ADMIT, 1, 1);
  end
  expect_decision(LOG_KIND_ADMIT, 1, 0);
  word_wait_counter(ADDR_CNT_DEFERRED, 1);
  set_budget(0, 48'd6_000_000);
  commit();
  word_wait_counter(ADDR_CNT_DEFERRED, 2);
  set_budget(0, E_MAX);
  commit();
  wait_idle();

  // back to back, with empty layers between
  push_repeat_layers(2, 9, cheap);
  wait_idle();

  // a header inside a layer of the same tag
  push_shot(3);
  push_grid_layer(5, 20, 4, cheap);
  u_src.push(beat_layer(5, 30), 1'b0);
  u_src.push(beat_pulse(cheap[0], 1, 100, 1, 0), 1'b0);
  u_src.push(beat_layer(5, 10), 1'b1);
  push_grid_layer(5, 20, 4, cheap);
  expect_decision(LOG_KIND_ADMIT, 3, 0);
  push_repeat_layers(4, 2, cheap);
  wait_idle();

  // a budget abort behind a running layer and the rest of its shot; the model holds the first
  // layer's energy, so the budget leaves room for the cheap layers only. The scoreboard lays a
  // logged abort on the last layer of its shot and tag, so the follower has a tag of its own.
  wait_cycles(200);
  read_wide(stage_addr(0, OFS_MODEL_LO), model);
  reg_write(ADDR_DEFER_MAX, 32'd0);
  set_budget(0, model + 48'h10_0000);
  commit();
  push_shot(6);
  push_grid_layer(5, 300, 4, cheap, 2, 40);
  expect_decision(LOG_KIND_ADMIT, 6, 0);
  expect_budget_abort(7, 5);
  push_shot(7);
  push_grid_layer(5, 30, 4, cheap);
  push_costly_layer(5);
  push_grid_layer(6, 30, 4, cheap);
  expect_decision(LOG_KIND_ADMIT, 7, 0);
  expect_decision(LOG_KIND_ABORT, 7, 0);
  push_repeat_layers(8, 2, cheap);
  wait_idle();

  // a flush of layers queued behind a running layer
  push_shot(9);
  push_grid_layer(5, 300, 4, cheap, 2, 40);
  push_grid_layer(5, 30, 4, cheap);
  push_grid_layer(5, 30, 4, cheap);
  for (int i = 0; i < 3; i++) expect_decision(LOG_KIND_ADMIT, 9, 0);
  word_wait_counter(ADDR_CNT_ADMITTED, repeat_admits());
  flush_schedule();
  wait_cycles(4);
  push_repeat_layers(10, 2, cheap);
  wait_idle();

  // a trip stops a layer of the same tag as the layer queued behind it
  push_shot(11);
  push_grid_layer(5, 300, 4, cheap, 2, 40);
  push_grid_layer(5, 30, 4, cheap);
  for (int i = 0; i < 2; i++) expect_decision(LOG_KIND_ADMIT, 11, 0);
  wait_for_starts(starts_seen.size() + 1);
  wait_cycles(20);
  measure_trip(0, latency);
  release_trip(0);
  push_repeat_layers(12, 2, cheap);

  // the scoreboard names log entries by shot and tag, so the entries are checked in order here
  log_present = 1'b0;
  finish_path();
  log_present = 1'b1;
  check_repeat_entries();
  reg_read(ADDR_CNT_DEFERRED, counter);
  check_value("DEFERRED", counter, 2);
endtask

// thermometer trip per stage

task automatic therm_sample(input int stage, input logic [15:0] code);
  u_plant.inject_sample(2'(stage), code);
  while (u_plant.injected.size() != 0) @(posedge clk);
  wait_cycles(5);
endtask

task automatic check_therm_trip(input string what, input bit tripped, input logic [3:0] over);
  logic [31:0] status;
  reg_read(ADDR_TRIP_STATUS, status);
  check_value({what, ": TRIPPED"}, status[TRIP_STATUS_TRIPPED], tripped);
  check_value({what, ": over-limit bits"}, status[TRIP_STATUS_OVER_LSB+:4], over);
  check_value({what, ": live thermometer source"}, status[TRIP_STATUS_LIVE_LSB+2], over != 0);
  check_value({what, ": sources seen"}, status[TRIP_STATUS_SOURCE_LSB+:3],
              tripped ? 3'b100 : 3'b000);
  if (gen_drive_en !== (tripped ? 64'h0 : '1))
    fail($sformatf("%s: gen_drive_en 0x%016h", what, gen_drive_en));
endtask

task automatic test_trip_stage_limits();
  logic [15:0] limit[4];
  int order[$];
  int trips;
  clean_start();
  expect_trip = 1'b1;
  start_log_drain();
  order = '{0, 1, 2, 3};
  order.shuffle();
  foreach (order[k]) begin
    int s;
    int second;
    s = order[k];
    second = (s + 1 + $urandom % 3) % 4;

    // stage s low, the others high; a new limit acts from the next sample of its stage
    for (int t = 0; t < 4; t++) begin
      limit[t] = t == s ? 16'h1000 + 16'($urandom % 16'h1000) : 16'hC000 + 16'($urandom % 16'h1000);
      reg_write(ADDR_THERM_LIMIT0 + 12'(4 * t), {16'd0, limit[t]});
    end

    // over stage s's limit on the other stages, and just under it on stage s
    for (int t = 0; t < 4; t++)
      if (t != s) therm_sample(t, limit[s] + 16'($urandom % (limit[t] - limit[s])));
    check_therm_trip($sformatf("stage %0d: other stages over its limit", s), 1'b0, 4'h0);
    therm_sample(s, limit[s] - 1);
    check_therm_trip($sformatf("stage %0d: one under its limit", s), 1'b0, 4'h0);
    therm_sample(s, limit[s]);
    check_therm_trip($sformatf("stage %0d: at its limit", s), 1'b1, 4'h1 << s);

    // a second stage over its own limit; each bit is cleared by its own stage only
    therm_sample(second, limit[second] + 16'($urandom % 16'h100));
    check_therm_trip($sformatf("stage %0d: stage %0d over too", s, second), 1'b1,
                     (4'h1 << s) | (4'h1 << second));
    therm_sample(s, limit[s] - 1 - 16'($urandom % 16'h100));
    check_therm_trip($sformatf("stage %0d: under again", s), 1'b1, 4'h1 << second);
    for (int t = 0; t < 4; t++) if (t != second) therm_sample(t, 16'h0);
    check_therm_trip($sformatf("stage %0d: zero on every stage but %0d", s, second), 1'b1,
                     4'h1 << second);
    therm_sample(second, limit[second] - 1);
    check_therm_trip($sformatf("stage %0d: stage %0d under again", s, second), 1'b1, 4'h0);
    reg_write(ADDR_TRIP_CTRL, 32'h107);
    wait_cycles(2);
    check_therm_trip($sformatf("stage %0d: cleared", s), 1'b0, 4'h0);
  end

  // play once more, and the trip entries name the stage that tripped
  push_shot(1);
  push_grid_layer(1, 40, 8, '{3, 40, 41, 57});
  finish_path();
  trips = 0;
  foreach (log_entries[i]) begin
    if (entry_kind(log_entries[i]) != LOG_KIND_TRIP) continue;
    if (trips < order.size()) begin
      check_value($sformatf("trip entry %0d over-limit bits", trips),
                  log_entries[i][LOG_OVER_LSB+:4], 4'h1 << order[trips]);
      check_value($sformatf("trip entry %0d sources", trips), log_entries[i][LOG_SOURCE_LSB+:3],
                  3'b100);
    end
    trips++;
  end
  if (trips != order.size()) fail($sformatf("%0d trip entries, expected %0d", trips, order.size()));
endtask

// log overrun

// order of the sources within one cycle
function automatic int entry_rank(input logic [127:0] entry);
  if (entry_kind(entry) == LOG_KIND_TRIP) return 0;
  if (entry_kind(entry) == LOG_KIND_ABORT && entry_cause(entry) == CAUSE_FORMAT) return 2;
  return 1;
endfunction

// LOG_LOST is set only once LOST counts an entry; the status is read after the interrupt bit, so
// a loss between the two reads is seen in LOST
task automatic check_lost_irq(input string what);
  logic [31:0] irq_status;
  logic [31:0] status;
  reg_read(ADDR_IRQ_STATUS, irq_status);
  reg_read(ADDR_LOG_STATUS, status);
  if (irq_status[IRQ_LOG_LOST] && status[31:16] == 0)
    fail($sformatf("%s: IRQ_STATUS.LOG_LOST set with nothing lost", what));
endtask

task automatic log_overrun_trips(input int count, ref bit running);
  longint seen;
  for (int i = 0; i < count && running; i++) begin
    u_supply.assert_flag(0, seen);
    wait_cycles(1);
    u_supply.deassert_flag(0);
    wait_cycles(3);
    reg_write(ADDR_TRIP_CTRL, 32'h107);
  end
endtask

task automatic test_log_overrun();
  int errors_sent;
  int trips_sent;
  bit running;
  logic [31:0] status;
  logic [31:0] counter[6];
  logic [31:0] irq_status;
  logic [127:0] kept[$];
  longint error_times[$];
  longint made;
  int formats;
  int trips;
  int admits;
  int aborts;
  int densest;
  int densest_cycles;
  int surplus;
  clean_start();
  expect_trip = 1'b1;
  reg_write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_LOG_LOST);

  // eight empty layers of their own shots, admitted and queued for the trips to stop
  for (int i = 0; i < 8; i++) begin
    push_shot(500 + i);
    push_empty_layer(i + 1, 1000);
  end
  word_wait_counter(ADDR_CNT_ADMITTED, 8);
  wait_for_starts(1);
  reg_read(ADDR_IRQ_STATUS, irq_status);
  check_value("IRQ_STATUS.LOG_LOST before the overrun", irq_status[IRQ_LOG_LOST], 0);
  check_value("IRQ_STATUS.LOG", irq_status[IRQ_LOG], 1);
  if (irq !== 1'b0) fail("irq high before any entry was lost");

  // a shot error every two beats, trips every ten cycles or so, and the status polled
  errors_sent = 140;
  trips_sent = 20;
  for (int k = 0; k < errors_sent; k++) begin
    push_shot(600 + k);
    u_src.push(beat_pulse(0, 0, 1, 1, 0), 1'b0);
  end
  running = 1'b1;
  fork
    begin
      wait_stream_drained();
      wait_cycles(16);
      running = 1'b0;
    end
    log_overrun_trips(trips_sent, running);
    while (running) begin
      wait_cycles(20);
      check_lost_irq("during the overrun");
    end
  join
  wait_cycles(16);

  // every event wrote an entry, the log kept 128 and the rest are LOST
  for (int c = 0; c < 6; c++) reg_read(ADDR_CNT_ADMITTED + 12'(4 * c), counter[c]);
  made = 0;
  foreach (counter[c]) if (c != 3) made += counter[c];
  reg_read(ADDR_LOG_STATUS, status);
  check_value("entries held", status[7:0], 128);
  check_value("LOST", status[31:16], made - 128);
  check_value("FORMAT", counter[4], errors_sent);
  check_value("ADMITTED", counter[0], 8);
  check_value("DEFERRED", counter[1], 0);
  reg_read(ADDR_IRQ_STATUS, irq_status);
  check_value("IRQ_STATUS.LOG_LOST after the overrun", irq_status[IRQ_LOG_LOST], 1);
  if (irq !== 1'b1) fail("irq low with LOG_LOST set and enabled");
  log_lost += status[31:16];

  // a write clears LOST and keeps the entries; the interrupt bit stays until written
  reg_write(ADDR_LOG_STATUS, 32'hFFFF_FFFF);
  reg_read(ADDR_LOG_STATUS, status);
  check_value("LOST after a write", status[31:16], 0);
  check_value("entries after a LOST clear", status[7:0], 128);
  reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_LOG_LOST);
  wait_cycles(2);
  if (irq !== 1'b0) fail("irq high after LOG_LOST cleared");

  // the oldest 128 entries survive, in the order they were made
  for (int i = 0; i < 128; i++) begin
    logic [31:0] word[4];
    for (int k = 0; k < 4; k++) reg_read(ADDR_LOG_DATA0 + 12'(4 * k), word[k]);
    reg_write(ADDR_LOG_POP, 32'h0);
    kept.push_back({word[3], word[2], word[1], word[0]});
  end
  formats = 0;
  trips = 0;
  admits = 0;
  aborts = 0;
  foreach (kept[i]) begin
    if (i > 0 && kept[i][47:0] < kept[i-1][47:0])
      fail($sformatf("kept entry %0d: timestamp goes back", i));
    if (i > 0 && kept[i][47:0] == kept[i-1][47:0] && entry_rank(kept[i]) < entry_rank(kept[i-1]))
      fail($sformatf("kept entry %0d: kind %0d after kind %0d in one cycle", i, entry_kind(kept[i]),
                     entry_kind(kept[i-1])));
    case (entry_kind(kept[i]))
      LOG_KIND_ADMIT: begin
        check_value($sformatf("kept entry %0d: admitted shot", i), entry_shot(kept[i]),
                    500 + admits);
        admits++;
      end
      LOG_KIND_TRIP: trips++;
      LOG_KIND_ABORT: begin
        if (entry_cause(kept[i]) == CAUSE_FORMAT) begin
          check_value($sformatf("kept entry %0d: shot of the error", i), entry_shot(kept[i]),
                      600 + formats);
          check_value($sformatf("kept entry %0d: tag of the error", i), entry_tag(kept[i]), 0);
          formats++;
        end else begin
          check_value($sformatf("kept entry %0d: abort cause", i), entry_cause(kept[i]),
                      CAUSE_TRIP);
          check_value($sformatf("kept entry %0d: stopped shot", i), entry_shot(kept[i]),
                      500 + aborts);
          check_value($sformatf("kept entry %0d: stopped tag", i), entry_tag(kept[i]), aborts + 1);
          aborts++;
        end
      end
      default: fail($sformatf("kept entry %0d of kind %0d", i, entry_kind(kept[i])));
    endcase
  end
  check_value("admit entries kept", admits, 8);

  // no entry made before the last one kept was lost: every shot error accepted two cycles or
  // more before it is kept
  foreach (u_src.accepted_data[i])
    if (u_src.accepted_data[i][63:62] == KIND_PULSE)
      error_times.push_back(longint'(u_src.accepted_cycle[i]) - longint'(reset_end_cycle));
  foreach (error_times[i])
    if (error_times[i] + 2 < longint'(kept[127][47:0]) && i >= formats)
      fail($sformatf("shot error at time %0d lost, the last entry kept is stamped %0d",
                     error_times[i], kept[127][47:0]));

  // the densest stretch kept, and the most entries beyond one a cycle over any stretch
  densest = 0;
  densest_cycles = 1;
  surplus = 0;
  for (int i = 0; i < 128; i++) begin
    for (int j = i + 1; j < 128; j++) begin
      int span;
      span = int'(kept[j][47:0] - kept[i][47:0]) + 1;
      if (j - i + 1 - span > surplus) surplus = j - i + 1 - span;
      if (j - i >= 16 && (j - i + 1) * densest_cycles > densest * span) begin
        densest = j - i + 1;
        densest_cycles = span;
      end
    end
  end
  $display("log overrun: %0d entries made, 128 kept, densest %0d entries in %0d cycles, at most %0d entries beyond one a cycle",
           made, densest, densest_cycles, surplus);

  // with room again, new entries are kept and nothing is lost
  push_shot(799);
  make_format_errors(3, 800);
  reg_read(ADDR_LOG_STATUS, status);
  check_value("entries after the overrun", status[7:0], 3);
  check_value("LOST after the overrun", status[31:16], 0);
  reg_read(ADDR_IRQ_STATUS, irq_status);
  check_value("IRQ_STATUS.LOG_LOST with room", irq_status[IRQ_LOG_LOST], 0);
  finish_path();
endtask

`define MPC_CHECKS_TEST(NAME, CALL) \
  initial begin \
    wait (path_request != ""); \
    if (path_request == NAME) begin \
      path_claimed = 1'b1; \
      CALL; \
      path_done = 1'b1; \
    end \
  end

`MPC_CHECKS_TEST("repeat_tags", test_repeat_tags())
`MPC_CHECKS_TEST("trip_stage_limits", test_trip_stage_limits())
`MPC_CHECKS_TEST("log_overrun", test_log_overrun())

`undef MPC_CHECKS_TEST
