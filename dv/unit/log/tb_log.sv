module tb_log;

  // entry layout and sizes of the interface specification
  localparam int ENTRY_W = 128;
  localparam int TIME_W = 48;
  localparam int SHOT_LSB = 48;
  localparam int TAG_LSB = 64;
  localparam int KIND_LSB = 80;
  localparam int STAGES_LSB = 84;
  localparam int CAUSE_LSB = 88;
  localparam int SOURCE_LSB = 92;
  localparam int DEFERS_LSB = 96;
  localparam int OVER_LSB = 104;
  localparam logic [3:0] KIND_ABORT = 4'd3;
  localparam logic [3:0] KIND_TRIP = 4'd4;
  localparam logic [3:0] CAUSE_FORMAT = 4'd1;
  localparam int DEPTH = 128;
  localparam int LOST_MAX = 65535;
  // the model stages an entry in the cycle after its event, holds 16 and passes one a cycle to
  // the log, as the design does
  localparam int STAGING_DEPTH = 16;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int ERROR_LIMIT = 50;
  localparam realtime PERIOD = 10.0;

  typedef logic [ENTRY_W-1:0] entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TIME_W-1:0] reg_time = '0;
  logic adm_log_valid = 1'b0;
  logic [3:0] adm_log_kind = '0;
  logic [3:0] adm_log_cause = '0;
  logic [3:0] adm_log_stages = '0;
  logic [7:0] adm_log_defers = '0;
  logic [15:0] adm_log_tag = '0;
  logic [15:0] adm_log_shot = '0;
  logic int_log_valid = 1'b0;
  logic [15:0] int_log_shot = '0;
  logic [15:0] int_log_tag = '0;
  logic trp_set = 1'b0;
  logic [2:0] trp_source = '0;
  logic [3:0] trp_over = '0;
  logic reg_log_pop = 1'b0;
  logic reg_log_lost_clear = 1'b0;

  wire [7:0] log_count;
  wire [15:0] log_lost;
  wire [ENTRY_W-1:0] log_head;
  wire log_write_evt;
  wire log_lost_evt;

  mpc_log u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_time          (reg_time),
      .adm_log_valid     (adm_log_valid),
      .adm_log_kind      (adm_log_kind),
      .adm_log_cause     (adm_log_cause),
      .adm_log_stages    (adm_log_stages),
      .adm_log_defers    (adm_log_defers),
      .adm_log_tag       (adm_log_tag),
      .adm_log_shot      (adm_log_shot),
      .int_log_valid     (int_log_valid),
      .int_log_shot      (int_log_shot),
      .int_log_tag       (int_log_tag),
      .trp_set           (trp_set),
      .trp_source        (trp_source),
      .trp_over          (trp_over),
      .reg_log_pop       (reg_log_pop),
      .reg_log_lost_clear(reg_log_lost_clear),
      .log_count         (log_count),
      .log_lost          (log_lost),
      .log_head          (log_head),
      .log_write_evt     (log_write_evt),
      .log_lost_evt      (log_lost_evt)
  );

  always #(PERIOD / 2) clk = ~clk;

  int errors = 0;
  int cyc = 0;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cyc, message);
    if (errors >= ERROR_LIMIT) $fatal(1, "stopping after %0d errors", errors);
  endtask

  // reference model
  entry_t staged[$];
  entry_t kept[$];
  int lost = 0;
  bit want_write_evt = 1'b0;
  bit want_lost_evt = 1'b0;

  // entries of the previous cycle, on their way to the staging queue
  bit held_trip = 1'b0;
  logic [TIME_W-1:0] held_trip_time;
  logic [2:0] held_trip_source;
  logic [3:0] held_trip_over;
  entry_t held[$];

  // every entry in the order it was offered, for the order check of the entries read
  entry_t offered[$];
  int offered_next = 0;

  // entries in and out since the last reset, counted at the outputs
  longint epoch_offered = 0;
  longint epoch_read = 0;
  longint epoch_lost = 0;
  bit epoch_saturated = 1'b0;
  int lost_seen = 0;

  // stimulus
  bit source_owed = 1'b0;
  bit drove_clear = 1'b0;
  int next_source = -1;
  logic [3:0] last_adm_kind;
  logic [TIME_W-1:0] last_time;

  // cases reached
  int count_offered = 0;
  int count_reads = 0;
  int count_total_lost = 0;
  int count_staging_lost_full = 0;
  int count_staging_lost_open = 0;
  int count_full_lost = 0;
  int count_clear_on_loss = 0;
  int count_saturated = 0;
  int count_three_kept = 0;
  int count_pop_push = 0;
  int count_full_pop_push = 0;
  int count_empty_pops = 0;
  int count_late_sources = 0;

  function automatic entry_t make_entry(
      input logic [3:0] kind, input logic [3:0] stages, input logic [3:0] cause,
      input logic [2:0] source, input logic [7:0] defers, input logic [3:0] over,
      input logic [15:0] tag, input logic [15:0] shot, input logic [TIME_W-1:0] stamp);
    entry_t entry;
    entry = '0;
    entry[0+:TIME_W] = stamp;
    entry[SHOT_LSB+:16] = shot;
    entry[TAG_LSB+:16] = tag;
    entry[KIND_LSB+:4] = kind;
    entry[STAGES_LSB+:4] = stages;
    entry[CAUSE_LSB+:4] = cause;
    entry[SOURCE_LSB+:3] = source;
    entry[DEFERS_LSB+:8] = defers;
    entry[OVER_LSB+:4] = over;
    return entry;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // one rising edge, with the inputs driven before it
  task automatic model_edge();
    entry_t arriving[$];
    entry_t entry;
    int losses;
    int staging_losses;
    bit popped;
    bit was_full;
    bit written;
    losses = 0;
    staging_losses = 0;
    written = 1'b0;
    was_full = (kept.size() == DEPTH);

    // pop first, then the oldest staged entry goes to the log
    popped = reg_log_pop && kept.size() > 0;
    if (popped) void'(kept.pop_front());
    else if (reg_log_pop) count_empty_pops++;
    if (staged.size() > 0) begin
      entry = staged.pop_front();
      if (kept.size() < DEPTH) begin
        kept.push_back(entry);
        written = 1'b1;
        if (popped) count_pop_push++;
        if (popped && was_full) count_full_pop_push++;
      end else begin
        losses++;
        count_full_lost++;
      end
    end

    // last cycle's entries, trip first
    if (held_trip) begin
      // a trip with no source in its own cycle takes source and over-limit bits from the next
      if (held_trip_source == '0) begin
        held_trip_source = trp_source;
        held_trip_over = trp_over;
        count_late_sources++;
      end
      arriving.push_back(make_entry(KIND_TRIP, 4'd0, 4'd0, held_trip_source, 8'd0,
                                    held_trip_over, 16'd0, 16'd0, held_trip_time));
    end
    foreach (held[i]) arriving.push_back(held[i]);
    foreach (arriving[i]) begin
      offered.push_back(arriving[i]);
      epoch_offered++;
      count_offered++;
      if (staged.size() < STAGING_DEPTH) begin
        staged.push_back(arriving[i]);
      end else begin
        staging_losses++;
        if (kept.size() == DEPTH) count_staging_lost_full++;
        else count_staging_lost_open++;
      end
    end
    if (arriving.size() == 3 && staging_losses == 0) count_three_kept++;
    losses += staging_losses;
    count_total_lost += losses;

    // a clear in the cycle of a loss still counts that cycle's losses
    if (reg_log_lost_clear) begin
      lost = 0;
      if (losses > 0) count_clear_on_loss++;
    end
    lost += losses;
    if (lost > LOST_MAX) begin
      lost = LOST_MAX;
      count_saturated++;
    end
    want_write_evt = written;
    want_lost_evt = (losses > 0);

    // this cycle's entries
    held_trip = trp_set;
    held_trip_time = reg_time;
    held_trip_source = trp_source;
    held_trip_over = trp_over;
    held.delete();
    if (adm_log_valid) begin
      held.push_back(make_entry(adm_log_kind, adm_log_stages, adm_log_cause, 3'd0,
                                adm_log_defers, 4'd0, adm_log_tag, adm_log_shot, reg_time));
    end
    if (int_log_valid) begin
      held.push_back(make_entry(KIND_ABORT, 4'd0, CAUSE_FORMAT, 3'd0, 8'd0, 4'd0, int_log_tag,
                                int_log_shot, reg_time));
    end
  endtask

  task automatic model_reset();
    staged.delete();
    kept.delete();
    held.delete();
    held_trip = 1'b0;
    lost = 0;
    want_write_evt = 1'b0;
    want_lost_evt = 1'b0;
    offered_next = offered.size();
    epoch_offered = 0;
    epoch_read = 0;
    epoch_lost = 0;
    epoch_saturated = 1'b0;
    lost_seen = 0;
  endtask

  // outputs after an edge
  task automatic check_outputs();
    entry_t want;
    want = (kept.size() > 0) ? kept[0] : '0;
    if (log_count !== 8'(kept.size()))
      fail($sformatf("count %0d, expected %0d", log_count, kept.size()));
    if (log_head !== want) fail($sformatf("head %h, expected %h", log_head, want));
    if (log_lost !== 16'(lost)) fail($sformatf("lost %0d, expected %0d", log_lost, lost));
    if (log_write_evt !== want_write_evt)
      fail($sformatf("write event %b, expected %b", log_write_evt, want_write_evt));
    if (log_lost_evt !== want_lost_evt)
      fail($sformatf("lost event %b, expected %b", log_lost_evt, want_lost_evt));

    // losses as the outputs show them, for the balance at the end
    if (!$isunknown(log_lost)) begin
      epoch_lost += drove_clear ? int'(log_lost) : int'(log_lost) - lost_seen;
      lost_seen = int'(log_lost);
      if (log_lost == 16'(LOST_MAX)) epoch_saturated = 1'b1;
    end
  endtask

  // the head must be a later offered entry than the one read before it
  task automatic read_head();
    int index;
    index = offered_next;
    while (index < offered.size() && offered[index] !== log_head) index++;
    if (index == offered.size()) begin
      fail($sformatf("entry %h read, not offered after the previous one read", log_head));
    end else begin
      offered_next = index + 1;
    end
    epoch_read++;
    count_reads++;
  endtask

  // drive one cycle at the falling edge, step the model at the rising edge, check at the next
  // falling edge
  task automatic tick(input bit trip, input bit adm, input bit format_error, input bit pop,
                      input bit clear);
    if (pop && log_count != 0) read_head();

    trp_set = trip;
    if (next_source >= 0) trp_source = 3'(next_source);
    else if (source_owed) trp_source = 3'($urandom_range(1, 7));
    else if (trip && chance(25)) trp_source = 3'd0;
    else if (trip) trp_source = 3'($urandom_range(1, 7));
    else trp_source = 3'($urandom);
    next_source = -1;
    source_owed = trip && trp_source == 3'd0;
    trp_over = 4'($urandom);

    adm_log_valid = adm;
    adm_log_kind = 4'($urandom);
    adm_log_cause = 4'($urandom);
    adm_log_stages = 4'($urandom);
    adm_log_defers = 8'($urandom);
    adm_log_tag = 16'($urandom);
    adm_log_shot = 16'($urandom);
    int_log_valid = format_error;
    int_log_shot = 16'($urandom);
    int_log_tag = 16'($urandom);
    reg_log_pop = pop;
    reg_log_lost_clear = clear;
    drove_clear = clear;
    reg_time = reg_time + 1'b1;
    last_adm_kind = adm_log_kind;
    last_time = reg_time;

    @(posedge clk);
    model_edge();
    @(negedge clk);
    cyc++;
    check_outputs();
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    trp_set = 1'b0;
    adm_log_valid = 1'b0;
    int_log_valid = 1'b0;
    reg_log_pop = 1'b0;
    reg_log_lost_clear = 1'b0;
    source_owed = 1'b0;
    drove_clear = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_outputs();
  endtask

  task automatic expect_value(input string what, input longint seen, input longint want);
    if (seen != want) fail($sformatf("%s: %0d, expected %0d", what, seen, want));
  endtask

  // every staged entry reaches the log, then what went in must equal what came out
  task automatic finish_epoch();
    idle(STAGING_DEPTH + 4);
    if (epoch_saturated) begin
      if (epoch_read + log_count + epoch_lost > epoch_offered)
        fail($sformatf("%0d read, %0d held and %0d lost of %0d offered", epoch_read, log_count,
                       epoch_lost, epoch_offered));
    end else if (epoch_read + log_count + epoch_lost != epoch_offered) begin
      fail($sformatf("%0d read, %0d held and %0d lost of %0d offered", epoch_read, log_count,
                     epoch_lost, epoch_offered));
    end
  endtask

  task automatic require(input string what, input int count);
    if (count == 0) fail($sformatf("stimulus: no %s", what));
  endtask

  // directed cases
  task automatic directed();
    logic [TIME_W-1:0] stamp;
    logic [3:0] kind;

    expect_value("count after reset", log_count, 0);
    expect_value("lost after reset", log_lost, 0);
    if (log_head !== '0) fail("head not zero after reset");

    // three entries in one cycle keep the order trip, admission, format error
    tick(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    stamp = last_time;
    kind = last_adm_kind;
    idle(6);
    expect_value("count after three entries", log_count, 3);
    expect_value("first kind", log_head[KIND_LSB+:4], KIND_TRIP);
    expect_value("first stamp", log_head[0+:TIME_W], stamp);
    tick(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    expect_value("second kind", log_head[KIND_LSB+:4], kind);
    expect_value("second stamp", log_head[0+:TIME_W], stamp);
    tick(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    expect_value("third kind", log_head[KIND_LSB+:4], KIND_ABORT);
    expect_value("third cause", log_head[CAUSE_LSB+:4], CAUSE_FORMAT);
    expect_value("third stamp", log_head[0+:TIME_W], stamp);
    tick(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    expect_value("count after three pops", log_count, 0);

    // a pop of an empty log does nothing
    tick(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    expect_value("count after an empty pop", log_count, 0);
    if (log_head !== '0) fail("head not zero after an empty pop");

    // a trip without its source in the set cycle takes it from the next cycle
    next_source = 0;
    tick(1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    next_source = 5;
    tick(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    idle(4);
    expect_value("late trip source", log_head[SOURCE_LSB+:3], 5);
    tick(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);

    // pushes and pops in the same cycles
    for (int i = 0; i < 40; i++) tick(i % 3 == 0, i % 3 == 1, i % 3 == 2, 1'b1, 1'b0);
    idle(4);
    expect_value("lost with pops keeping pace", log_lost, 0);
    while (log_count != 0) tick(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);

    // fill to 128, then five more are lost
    for (int i = 0; i < DEPTH; i++) tick(i % 3 == 0, i % 3 == 1, i % 3 == 2, 1'b0, 1'b0);
    idle(4);
    expect_value("count when full", log_count, DEPTH);
    expect_value("lost when just full", log_lost, 0);
    for (int i = 0; i < 5; i++) tick(1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    idle(4);
    expect_value("lost after five more", log_lost, 5);

    // a full log with a pop and a push in every cycle loses nothing
    tick(1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    tick(1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    for (int i = 0; i < 40; i++) tick(1'b0, i < 38, 1'b0, 1'b1, 1'b0);
    idle(4);
    expect_value("count after pops at full", log_count, DEPTH);
    expect_value("lost after pops at full", log_lost, 5);

    // a clear in the cycle of a loss at the full log counts that loss
    for (int i = 0; i < 5; i++) tick(1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
    tick(1'b0, 1'b0, 1'b1, 1'b0, 1'b1);
    expect_value("lost after a clear with one loss", log_lost, 1);
    idle(4);
    tick(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    expect_value("lost after a clear", log_lost, 0);

    // staging overrun with the log full: two staging losses and one at the log a cycle
    for (int i = 0; i < 30; i++) tick(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    tick(1'b1, 1'b1, 1'b1, 1'b0, 1'b1);
    expect_value("lost after a clear in an overrun at the full log", log_lost, 3);
    for (int i = 0; i < 10; i++) tick(1'b1, 1'b0, 1'b1, 1'b0, 1'b0);
    tick(1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
    expect_value("lost after a clear with two entries a cycle", log_lost, 2);
    idle(STAGING_DEPTH + 4);
    while (log_count != 0) tick(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);

    // staging overrun with the log open: two staging losses a cycle
    tick(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    for (int i = 0; i < 30; i++) tick(1'b1, 1'b1, 1'b1, 1'b1, 1'b0);
    tick(1'b1, 1'b1, 1'b1, 1'b1, 1'b1);
    expect_value("lost after a clear in an overrun at the open log", log_lost, 2);
    idle(STAGING_DEPTH + 4);
    if (log_count >= DEPTH) fail("log filled in the open overrun");
    while (log_count != 0) tick(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);

    finish_epoch();
    require("staging loss at the full log", count_staging_lost_full);
    require("staging loss at the open log", count_staging_lost_open);
    require("pop and write in one cycle at the full log", count_full_pop_push);
  endtask

  // bursts and quiet spells at random, with the log full and open
  task automatic staging_run(input int phases);
    int pick;
    int length;
    int trip_rate;
    int adm_rate;
    int format_rate;
    int pop_rate;
    int clear_rate;
    for (int phase = 0; phase < phases; phase++) begin
      pick = $urandom_range(0, 99);
      length = $urandom_range(5, 400);
      clear_rate = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 10);
      if (pick < 40) begin
        trip_rate = $urandom_range(50, 100);
        adm_rate = $urandom_range(50, 100);
        format_rate = $urandom_range(50, 100);
        case ($urandom_range(0, 3))
          0: pop_rate = 0;
          1: pop_rate = 100;
          default: pop_rate = $urandom_range(0, 100);
        endcase
      end else if (pick < 55) begin
        trip_rate = $urandom_range(0, 20);
        adm_rate = $urandom_range(0, 20);
        format_rate = $urandom_range(0, 20);
        pop_rate = $urandom_range(50, 100);
      end else if (pick < 70) begin
        trip_rate = $urandom_range(20, 60);
        adm_rate = $urandom_range(20, 60);
        format_rate = $urandom_range(20, 60);
        pop_rate = 0;
      end else if (pick < 85) begin
        trip_rate = 0;
        adm_rate = 0;
        format_rate = 0;
        pop_rate = 100;
      end else if (pick < 97) begin
        trip_rate = $urandom_range(0, 100);
        adm_rate = $urandom_range(0, 100);
        format_rate = $urandom_range(0, 100);
        pop_rate = $urandom_range(0, 100);
      end else begin
        // a reset in mid-traffic loses what is held and in flight
        reset_dut();
        continue;
      end
      repeat (length) begin
        tick(chance(trip_rate), chance(adm_rate), chance(format_rate), chance(pop_rate),
             chance(clear_rate));
      end
    end
    finish_epoch();
    require("staging loss at the full log", count_staging_lost_full);
    require("staging loss at the open log", count_staging_lost_open);
    require("loss at the full log", count_full_lost);
    require("clear in the cycle of a loss", count_clear_on_loss);
    require("three entries kept in one cycle", count_three_kept);
    require("pop and write in one cycle", count_pop_push);
    require("pop and write in one cycle at the full log", count_full_pop_push);
    require("late trip source", count_late_sources);
  endtask

  // normal traffic, which never loses an entry
  task automatic traffic_run(input int cycles);
    int burst_left;
    int cooldown;
    int pop_rate;
    bit burst;
    burst_left = 0;
    cooldown = 0;
    pop_rate = 50;
    for (int c = 0; c < cycles; c++) begin
      if (c % 500 == 0) pop_rate = $urandom_range(15, 95);
      if (burst_left == 0 && cooldown == 0 && chance(2)) begin
        burst_left = $urandom_range(1, 4);
        cooldown = 30;
      end
      burst = burst_left > 0;
      if (burst) burst_left--;
      else if (cooldown > 0) cooldown--;
      tick(burst || chance(3), burst || chance(30), burst || chance(10),
           log_count >= DEPTH - 8 || chance(pop_rate), chance(1));
    end
    finish_epoch();
    while (log_count != 0) tick(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    if (count_total_lost != 0) fail($sformatf("stimulus: normal traffic lost %0d entries", count_total_lost));
    require("three entries kept in one cycle", count_three_kept);
    require("pop and write in one cycle", count_pop_push);
    require("pop of an empty log", count_empty_pops);
  endtask

  // the lost counter held at its maximum, then cleared
  task automatic saturate_run();
    while (lost < LOST_MAX - 600) tick(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    // near the limit the counter meets it by steps of one to three
    while (lost < LOST_MAX) tick(chance(60), chance(60), chance(60), 1'b0, 1'b0);
    for (int i = 0; i < 300; i++) tick(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_value("lost held at its maximum", log_lost, LOST_MAX);
    expect_value("count of the full log", log_count, DEPTH);

    tick(1'b1, 1'b1, 1'b1, 1'b0, 1'b1);
    expect_value("lost after a clear in the cycle of three losses", log_lost, 3);
    tick(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_value("lost a cycle later", log_lost, 6);
    idle(STAGING_DEPTH + 4);
    tick(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    expect_value("lost after a clear with no loss", log_lost, 0);

    // the entries kept are read out in order
    while (log_count != 0) tick(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    finish_epoch();
    require("saturation", count_saturated);
    require("clear in the cycle of a loss", count_clear_on_loss);
  endtask

  initial begin
    #(PERIOD * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: simulation ran past %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    int seed;
    string test;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "directed";
    void'($urandom(seed));
    reg_time = {16'($urandom), 32'($urandom)};

    repeat (2) @(negedge clk);
    reset_dut();

    if (test == "directed") directed();
    else if (test == "staging") staging_run(120);
    else if (test == "traffic") traffic_run(20000);
    else if (test == "saturate") saturate_run();
    else $fatal(1, "unknown test %s", test);

    $display("%s seed %0d: %0d cycles, %0d entries offered, %0d read", test, seed, cyc,
             count_offered, count_reads);
    $display(
        "lost %0d: %0d staging with the log full, %0d staging with it open, %0d at the full log",
        count_total_lost, count_staging_lost_full, count_staging_lost_open, count_full_lost);
    $display(
        "clears on a loss %0d, saturated %0d, three kept in a cycle %0d, pop with write %0d (%0d at full), empty pops %0d, late trip sources %0d",
        count_clear_on_loss, count_saturated, count_three_kept, count_pop_push,
        count_full_pop_push, count_empty_pops, count_late_sources);
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
