typedef struct {
  longint cycle;
  int     desc;
} playback_seen_t;

typedef struct {
  longint cycle;
  int     desc;
  bit     admit;
} decision_seen_t;

typedef struct {
  logic [15:0] shot;
  logic [15:0] tag;
} layer_name_t;

typedef struct {
  longint       cycle;
  int           desc;
  logic [191:0] bias;
} charge_seen_t;

record_t        records_seen[$];
playback_seen_t starts_seen[$];
playback_seen_t ends_seen[$];
decision_seen_t decisions_seen[$];
charge_seen_t   charges_seen[$];
longint         flush_cycles[$];
longint         drive_fall_cycles[$];
longint         drive_rise_cycles[$];
longint         enable_off_cycles[$];
longint         enable_on_cycles[$];

// scoreboard options, set by each test before check_path
bit             expect_all_admitted = 1'b1;
bit             expect_back_to_back = 1'b0;
int             back_to_back_from = 1;
bit             check_energy = 1'b1;
bit             check_lifetime = 1'b1;
bit             check_counters = 1'b1;
bit             check_irq = 1'b1;
bit             expect_trip = 1'b0;

// a budget abort is taken from the discard bits only where the word trace checks the decision;
// other tests name the layers whose shot they expect to abort
bit             decisions_from_trace = 1'b0;
layer_name_t    expected_budget_aborts[$];

// results of the last check, for the tests
int             underrun_min;
int             underrun_max;
int             trips_seen;

// stop to drive fall
localparam int TRIP_REACH = 4;

// charge rule timing, from the first cycle of the admitting evaluation
localparam int ADMIT_DELAY = 6;
localparam int CHARGE_DELAY = 5;

// discard bit of a layer whose charge lost its admit to the discard
localparam int CHARGE_REACH = 8;

logic [7:0] admit_prev = '0;
logic [7:0] discard_prev = '0;
bit         enable_now = 1'b1;

// observation points, decision bits and register writes in one process, which leaves the random
// streams of the other processes as they were
always @(posedge clk) begin
  if (!in_reset) begin
    for (int d = 0; d < 8; d++) begin
      if (u_dut.adm_admit[d] === 1'b1 && admit_prev[d] !== 1'b1)
        decisions_seen.push_back('{cycle, d, 1'b1});
      if (u_dut.adm_discard[d] === 1'b1 && discard_prev[d] !== 1'b1)
        decisions_seen.push_back('{cycle, d, 1'b0});
    end
  end
  admit_prev <= u_dut.adm_admit;
  discard_prev <= u_dut.adm_discard;

  // a shadow write refused while a commit is pending changes nothing
  if (!in_reset && psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && pready === 1'b1) begin
    if (pslverr !== 1'b1) mpc_ref_pkg::bus_write(paddr, pwdata, pstrb, cycle);
    if ({paddr[11:2], 2'b00} == ADDR_CTRL && pstrb[0]) begin
      if (pwdata[CTRL_FLUSH]) flush_cycles.push_back(cycle + 1);
      if (pwdata[CTRL_ENABLE] != enable_now) begin
        if (pwdata[CTRL_ENABLE]) enable_on_cycles.push_back(cycle);
        else enable_off_cycles.push_back(cycle);
        enable_now = pwdata[CTRL_ENABLE];
      end
    end
  end
  if (in_reset) enable_now = 1'b1;

  if (!in_reset) begin
    if (u_dut.est_rec_valid === 1'b1) begin
      record_t item;
      item.cycle = cycle;
      item.desc = int'(u_dut.est_rec_desc);
      item.tag = u_dut.est_rec_tag;
      item.pulse = u_dut.est_rec_pulse;
      item.bias = u_dut.est_rec_bias;
      item.kept = u_dut.est_rec_kept;
      item.reach = int'(u_dut.est_rec_reach);
      records_seen.push_back(item);
    end
    if (u_dut.adm_charge_valid === 1'b1)
      charges_seen.push_back('{cycle, int'(u_dut.adm_charge_desc), 192'(u_dut.adm_charge_bias)});
    if (u_dut.pb_start_valid === 1'b1) starts_seen.push_back('{cycle, int'(u_dut.pb_start_desc)});
    if (u_dut.pb_end_valid === 1'b1) ends_seen.push_back('{cycle, int'(u_dut.pb_end_desc)});
  end
end

logic [63:0] drive_prev = '0;
always @(posedge clk) begin
  if (!in_reset && drive_prev[0] === 1'b1 && gen_drive_en[0] !== 1'b1) drive_fall_cycles.push_back(cycle);
  if (!in_reset && drive_prev[0] === 1'b0 && gen_drive_en[0] === 1'b1 && drive_fall_cycles.size() > 0)
    drive_rise_cycles.push_back(cycle);
  if (!in_reset && !expect_trip && gen_drive_en !== '1 && gen_drive_en !== drive_prev)
    fail($sformatf("drive removed without a trip: 0x%016h", gen_drive_en));
  drive_prev <= gen_drive_en;
end

task automatic clear_scoreboard();
  records_seen.delete();
  starts_seen.delete();
  ends_seen.delete();
  decisions_seen.delete();
  charges_seen.delete();
  flush_cycles.delete();
  drive_fall_cycles.delete();
  drive_rise_cycles.delete();
  enable_off_cycles.delete();
  enable_on_cycles.delete();
  log_entries.delete();
  log_lost = 0;
  expect_all_admitted = 1'b1;
  expect_back_to_back = 1'b0;
  back_to_back_from = 1;
  check_energy = 1'b1;
  check_lifetime = 1'b1;
  check_counters = 1'b1;
  check_irq = 1'b1;
  expect_trip = 1'b0;
  decisions_from_trace = 1'b0;
  expected_budget_aborts.delete();
endtask

// a beat pushed in the edge that ends the write could be offered in the flush cycle, depending on
// the simulator's order, and would then be flushed with the rest, so the caller resumes a cycle later
task automatic flush_schedule();
  reg_write(ADDR_CTRL, 32'h5);
  @(posedge clk);
endtask

task automatic expect_budget_abort(input int shot, input int tag);
  expected_budget_aborts.push_back('{16'(shot), 16'(tag)});
endtask

function automatic int find_layer(input logic [15:0] shot, input logic [15:0] tag);
  foreach (mpc_ref_pkg::layers[i])
    if (mpc_ref_pkg::layers[i].shot_id == shot && mpc_ref_pkg::layers[i].tag == tag) return i;
  return -1;
endfunction

function automatic string layer_name(input int layer);
  return $sformatf("shot %0d tag %0d", mpc_ref_pkg::layers[layer].shot_id,
                   mpc_ref_pkg::layers[layer].tag);
endfunction

// pulses issued in [first, last] against the layer started at start
task automatic check_layer_pulses(input int layer, input longint start, input longint first,
                                  input longint last, input bit stopped);
  ref_layer_t item;
  int seen_index[$];
  item = mpc_ref_pkg::layers[layer];
  foreach (u_gen.issues[k])
    if (u_gen.issues[k].cycle >= first && u_gen.issues[k].cycle <= last) seen_index.push_back(k);

  for (int i = 0; i < item.count; i++) begin
    ref_pulse_t pulse;
    longint when;
    int lane;
    int match;
    pulse = mpc_ref_pkg::layer_pulse(layer, i);
    when = start + pulse.offset;
    lane = mpc_ref_pkg::pulse_lane(layer, i);
    if (when > last || (stopped && when == last)) continue;
    match = -1;
    foreach (seen_index[j]) begin
      if (u_gen.issues[seen_index[j]].cycle == when && u_gen.issues[seen_index[j]].lane == lane)
        match = j;
    end
    if (match < 0) begin
      fail($sformatf("layer tag %0d: pulse %0d (offset %0d) missing on lane %0d in cycle %0d",
                     item.tag, i, pulse.offset, lane, when));
    end else begin
      issue_t seen;
      seen = u_gen.issues[seen_index[match]];
      if (seen.channel !== pulse.channel || seen.wave !== pulse.wave || seen.amp !== pulse.amp ||
          seen.dur !== pulse.dur)
        fail($sformatf("layer tag %0d pulse %0d: ch %0d wave %0d amp 0x%h dur %0d, expected ch %0d wave %0d amp 0x%h dur %0d",
                       item.tag, i, seen.channel, seen.wave, seen.amp, seen.dur, pulse.channel,
                       pulse.wave, pulse.amp, pulse.dur));
      seen_index.delete(match);
    end
  end
  foreach (seen_index[j]) begin
    if (!(stopped && u_gen.issues[seen_index[j]].cycle == last))
      fail($sformatf("layer tag %0d: unexpected pulse in cycle %0d lane %0d", item.tag,
                     u_gen.issues[seen_index[j]].cycle, u_gen.issues[seen_index[j]].lane));
  end
endtask

// replay state
int     last_started;
longint last_end;
longint cut_cycle;
bit     trip_matched[$];
longint natural_ends[$];
int     natural_end_layers[$];

function automatic bit budget_abort_expected(input int layer);
  foreach (expected_budget_aborts[i])
    if (expected_budget_aborts[i].shot == mpc_ref_pkg::layers[layer].shot_id &&
        expected_budget_aborts[i].tag == mpc_ref_pkg::layers[layer].tag)
      return 1'b1;
  return 1'b0;
endfunction

// first admit or discard of a layer; a discard at the head can be retired before its bit shows,
// so the cause of a discard counts as well
function automatic longint decided_cycle(input int layer);
  ref_layer_t item;
  longint first;
  item = mpc_ref_pkg::layers[layer];
  first = -1;
  if (item.admit_cycle >= 0) first = item.admit_cycle;
  if (item.discard_cycle >= 0 && (first < 0 || item.discard_cycle < first)) first = item.discard_cycle;
  if (item.fate != FATE_NONE && (first < 0 || item.fate_cycle < first)) first = item.fate_cycle;
  return first;
endfunction

// a discard without a bit lies between its cause and the log entry that shows it, and a format
// discard reaches admission with the record of its layer
function automatic longint discard_latest(input int layer);
  ref_layer_t item;
  longint latest;
  item = mpc_ref_pkg::layers[layer];
  if (item.discard_cycle >= 0) return item.discard_cycle;
  if (item.fate == FATE_NONE) return -1;
  latest = item.fate_cycle + 4;
  if (item.fate == FATE_FORMAT && item.record >= 0 && mpc_ref_pkg::records[item.record].cycle + 2 > latest)
    latest = mpc_ref_pkg::records[item.record].cycle + 2;
  return latest;
endfunction

// a budget abort dated by the discard bit of the layer that caused it rather than by its entry
function automatic bit abort_from_bit(input int layer);
  foreach (mpc_ref_pkg::aborts[a]) begin
    int cause;
    cause = mpc_ref_pkg::aborts[a].layer;
    if (mpc_ref_pkg::aborts[a].cause == FATE_BUDGET &&
        mpc_ref_pkg::aborts[a].cycle == mpc_ref_pkg::layers[layer].fate_cycle &&
        mpc_ref_pkg::layers[cause].shot_seq == mpc_ref_pkg::layers[layer].shot_seq)
      return mpc_ref_pkg::layers[cause].discard_cycle == mpc_ref_pkg::aborts[a].cycle;
  end
  return 1'b0;
endfunction

// A flush, a trip abort and a budget abort dated by its bit discard every layer they name in
// their own cycle, whether or not its record is complete. The layer's own discard bit can show
// later and is not waited for. -1 where the cycle is not known exactly.
function automatic longint discard_exact(input int layer);
  ref_layer_t item;
  item = mpc_ref_pkg::layers[layer];
  if (item.fate == FATE_FLUSH || item.fate == FATE_TRIP) return item.fate_cycle;
  if (item.fate == FATE_BUDGET && abort_from_bit(layer)) return item.fate_cycle - 1;
  return -1;
endfunction

function automatic longint discard_first(input int layer);
  ref_layer_t item;
  item = mpc_ref_pkg::layers[layer];
  if (item.fate != FATE_NONE && (item.discard_cycle < 0 || item.fate_cycle < item.discard_cycle))
    return item.fate_cycle;
  return item.discard_cycle;
endfunction

// every layer ahead admitted or discarded by this cycle
function automatic bit ahead_decided(input int layer, input longint now);
  for (int i = 0; i < layer; i++) begin
    longint decided;
    decided = decided_cycle(i);
    if (decided < 0 || decided > now) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic bit record_done(input int layer, input longint now);
  int r;
  r = mpc_ref_pkg::layers[layer].record;
  return r >= 0 && mpc_ref_pkg::records[r].cycle <= now;
endfunction

task automatic replay_start(input playback_seen_t start);
  int layer;
  layer = mpc_ref_pkg::layer_on(start.desc);
  if (layer < 0) begin
    fail($sformatf("start of descriptor %0d in cycle %0d with no layer", start.desc, start.cycle));
    return;
  end
  if (mpc_ref_pkg::layers[layer].start_cycle >= 0) begin
    fail($sformatf("layer %s started twice", layer_name(layer)));
    return;
  end
  if (!mpc_ref_pkg::layer_plays(layer))
    fail($sformatf("layer %s started in cycle %0d, discarded (state %s, fate %s)",
                   layer_name(layer), start.cycle, mpc_ref_pkg::layers[layer].state.name(),
                   mpc_ref_pkg::layers[layer].fate.name()));
  if (mpc_ref_pkg::layers[layer].admit_cycle < 0 || mpc_ref_pkg::layers[layer].admit_cycle >= start.cycle)
    fail($sformatf("layer %s started in cycle %0d before its admit bit", layer_name(layer),
                   start.cycle));
  for (int i = last_started + 1; i < layer; i++)
    if (mpc_ref_pkg::layer_plays(i) && mpc_ref_pkg::layers[i].start_cycle < 0)
      fail($sformatf("layer %s started ahead of %s", layer_name(layer), layer_name(i)));
  if (layer < last_started) fail($sformatf("layer %s started out of stream order", layer_name(layer)));
  if (start.cycle <= last_end)
    fail($sformatf("layer %s starts in cycle %0d before the previous layer ended (%0d)",
                   layer_name(layer), start.cycle, last_end));
  if (expect_back_to_back && last_started >= 0 && layer >= back_to_back_from && start.cycle != last_end + 1)
    fail($sformatf("layer %s starts %0d cycles after the previous layer", layer_name(layer),
                   start.cycle - last_end - 1));
  foreach (drive_fall_cycles[t]) begin
    longint rise;
    rise = t < drive_rise_cycles.size() ? drive_rise_cycles[t] : cut_cycle;
    if (start.cycle >= drive_fall_cycles[t] && start.cycle < rise - 1)
      fail($sformatf("layer %s started in cycle %0d during the trip from cycle %0d",
                     layer_name(layer), start.cycle, drive_fall_cycles[t]));
  end
  mpc_ref_pkg::layers[layer].start_cycle = start.cycle;
  if (layer > last_started) last_started = layer;
  last_end = start.cycle + mpc_ref_pkg::layers[layer].length - 1;
endtask

task automatic replay_end(input playback_seen_t item);
  int layer;
  longint natural;
  layer = mpc_ref_pkg::layer_on(item.desc);
  if (layer < 0 || mpc_ref_pkg::layers[layer].start_cycle < 0) begin
    fail($sformatf("end of descriptor %0d in cycle %0d with no running layer", item.desc, item.cycle));
    return;
  end
  natural = mpc_ref_pkg::layers[layer].start_cycle + mpc_ref_pkg::layers[layer].length - 1;
  mpc_ref_pkg::layers[layer].end_cycle = item.cycle;
  if (item.cycle > natural) begin
    fail($sformatf("layer %s ends in cycle %0d, expected %0d", layer_name(layer), item.cycle, natural));
  end else if (item.cycle < natural) begin
    int trip;
    trip = -1;
    foreach (drive_fall_cycles[t])
      if (trip < 0 && !trip_matched[t] && drive_fall_cycles[t] >= item.cycle &&
          drive_fall_cycles[t] <= item.cycle + TRIP_REACH)
        trip = t;
    if (trip < 0) begin
      fail($sformatf("layer %s stopped in cycle %0d without a trip", layer_name(layer), item.cycle));
    end else begin
      trip_matched[trip] = 1'b1;
      mpc_ref_pkg::layers[layer].stop_cycle = item.cycle;
      mpc_ref_pkg::abort_shot(layer, FATE_TRIP, item.cycle);
    end
  end else begin
    natural_ends.push_back(item.cycle);
    natural_end_layers.push_back(layer);
  end
  last_end = item.cycle;
endtask

// A trip that cut no layer short. Drive falls the cycle after the trip is set, because pulses of
// the set cycle still leave with drive, so a layer whose last cycle is the set cycle was running
// and is stopped there. One that ended earlier was not running, and none may end later.
task automatic replay_trip(input int trip);
  longint fall;
  if (trip_matched[trip]) return;
  trip_matched[trip] = 1'b1;
  fall = drive_fall_cycles[trip];
  foreach (mpc_ref_pkg::layers[i]) begin
    ref_layer_t item;
    item = mpc_ref_pkg::layers[i];
    if (item.start_cycle < 0 || item.start_cycle > fall) continue;
    if (item.end_cycle < 0 || item.end_cycle >= fall) begin
      fail($sformatf("layer %s runs through the trip in cycle %0d", layer_name(i), fall));
    end else if (item.end_cycle == fall - 1) begin
      mpc_ref_pkg::layers[i].stop_cycle = item.end_cycle;
      mpc_ref_pkg::abort_shot(i, FATE_TRIP, item.end_cycle);
    end
  end
endtask

task automatic replay_beat(input int i);
  longint when;
  when = longint'(u_src.accepted_cycle[i]);
  foreach (enable_off_cycles[k]) begin
    longint back_on;
    back_on = k < enable_on_cycles.size() ? enable_on_cycles[k] : cut_cycle;
    if (when >= enable_off_cycles[k] + 2 && when <= back_on)
      fail($sformatf("beat accepted in cycle %0d with ENABLE clear since cycle %0d", when,
                     enable_off_cycles[k]));
  end
  mpc_ref_pkg::accept_beat(u_src.accepted_data[i], u_src.accepted_last[i], when);
endtask

task automatic replay_admit(input decision_seen_t item);
  int layer;
  layer = mpc_ref_pkg::layer_on(item.desc);
  if (layer < 0) begin
    fail($sformatf("admit bit of descriptor %0d in cycle %0d with no layer", item.desc, item.cycle));
    return;
  end
  if (mpc_ref_pkg::layers[layer].admit_cycle >= 0) fail($sformatf("layer %s admitted twice", layer_name(layer)));
  if (mpc_ref_pkg::layers[layer].state != LAYER_CLOSED)
    fail($sformatf("layer %s admitted in state %s", layer_name(layer), mpc_ref_pkg::layers[layer].state.name()));
  else if (mpc_ref_pkg::layers[layer].fate != FATE_NONE)
    fail($sformatf("layer %s admitted after its discard (%s)", layer_name(layer),
                   mpc_ref_pkg::layers[layer].fate.name()));
  if (!record_done(layer, item.cycle)) fail($sformatf("layer %s admitted before its record", layer_name(layer)));
  if (!ahead_decided(layer, item.cycle))
    fail($sformatf("layer %s admitted ahead of an undecided layer", layer_name(layer)));
  mpc_ref_pkg::layers[layer].admit_cycle = item.cycle;
  mpc_ref_pkg::layers[layer].charged = mpc_ref_pkg::layers[layer].bias;
endtask

task automatic replay_discard(input decision_seen_t item);
  int layer;
  layer = mpc_ref_pkg::layer_on(item.desc);
  if (layer < 0) begin
    fail($sformatf("discard bit of descriptor %0d in cycle %0d with no layer", item.desc, item.cycle));
    return;
  end
  if (mpc_ref_pkg::layers[layer].discard_cycle >= 0) return;
  mpc_ref_pkg::layers[layer].discard_cycle = item.cycle;
  if (mpc_ref_pkg::layers[layer].fate != FATE_NONE) return;
  if (mpc_ref_pkg::layers[layer].state == LAYER_OPEN) begin
    fail($sformatf("layer %s discarded in cycle %0d while arriving, with no cause", layer_name(layer), item.cycle));
    return;
  end
  if (mpc_ref_pkg::layers[layer].admit_cycle >= 0) begin
    fail($sformatf("admitted layer %s discarded in cycle %0d without a flush or trip", layer_name(layer),
                   item.cycle));
    return;
  end

  // what is left is the budget abort of the layer's shot, decided the cycle before its bit
  if (!decisions_from_trace && !budget_abort_expected(layer))
    fail($sformatf("layer %s aborted in cycle %0d, not expected", layer_name(layer), item.cycle));
  mpc_ref_pkg::abort_shot(layer, FATE_BUDGET, item.cycle, mpc_ref_pkg::ABORT_REACH - 1);
endtask

// a budget abort whose discard bit was not seen, as the log names it; the entry is stamped up to
// two cycles after the decision, and up to two more behind other entries of the admission unit
task automatic replay_logged_abort(input logic [127:0] entry, input longint now);
  int layer;
  layer = -1;
  foreach (mpc_ref_pkg::layers[i])
    if (mpc_ref_pkg::layers[i].shot_id == entry_shot(entry) && mpc_ref_pkg::layers[i].tag == entry_tag(entry))
      layer = i;
  if (layer < 0 || mpc_ref_pkg::layers[layer].fate != FATE_NONE) return;

  // a discard bit that still shows dates the abort exactly, so the entry gives way to it
  begin
    int desc;
    longint stamped;
    desc = (mpc_ref_pkg::desc_base + mpc_ref_pkg::layers[layer].index) % 8;
    stamped = longint'(entry[47:0]) + reset_end_cycle;
    foreach (decisions_seen[i])
      if (!decisions_seen[i].admit && decisions_seen[i].desc == desc && decisions_seen[i].cycle > now &&
          decisions_seen[i].cycle <= stamped + 1)
        return;
  end
  if (mpc_ref_pkg::layers[layer].state != LAYER_CLOSED || mpc_ref_pkg::layers[layer].admit_cycle >= 0) begin
    fail($sformatf("budget abort logged for %s in state %s", layer_name(layer),
                   mpc_ref_pkg::layers[layer].state.name()));
    return;
  end
  if (!decisions_from_trace && !budget_abort_expected(layer))
    fail($sformatf("layer %s aborted at time %0d, not expected", layer_name(layer), entry[47:0]));
  mpc_ref_pkg::abort_shot(layer, FATE_BUDGET, longint'(entry[47:0]) + reset_end_cycle - 4,
                          mpc_ref_pkg::ABORT_REACH + 4);
endtask

// discard bits of one cycle, in stream order, so an abort is laid on the layer that caused it
task automatic replay_discards(input decision_seen_t items[$]);
  int order[$];
  foreach (items[i]) order.push_back(i);
  for (int i = 1; i < order.size(); i++) begin
    for (int j = i; j > 0; j--) begin
      int a;
      int b;
      a = mpc_ref_pkg::layer_on(items[order[j-1]].desc);
      b = mpc_ref_pkg::layer_on(items[order[j]].desc);
      if (a > b) begin
        int hold;
        hold = order[j];
        order[j] = order[j-1];
        order[j-1] = hold;
      end
    end
  end
  foreach (order[i]) replay_discard(items[order[i]]);
endtask

// Every observation and stimulus in cycle order. A trip is replayed in its set cycle, the cycle
// before drive falls. A decision bit shows in the cycle after the decision, so it is replayed in
// the decision cycle, behind the starts, ends, trips and flush of that cycle, which it cannot have
// met, and ahead of its beats. A layer admitted the cycle before a trip is therefore admitted and
// then discarded.
task automatic replay(input longint cut);
  int i_start;
  int i_end;
  int i_trip;
  int i_flush;
  int i_beat;
  int i_decision;
  int i_logged;
  logic [127:0] logged[$];

  foreach (log_entries[e])
    if (entry_kind(log_entries[e]) == LOG_KIND_ABORT && entry_cause(log_entries[e]) == CAUSE_BUDGET)
      logged.push_back(log_entries[e]);
  mpc_ref_pkg::reset_stream(1'b0);
  mpc_ref_pkg::forget_prior_before(longint'(reset_end_cycle));
  mpc_ref_pkg::records = records_seen;
  last_started = -1;
  last_end = -1;
  cut_cycle = cut;
  trip_matched.delete();
  foreach (drive_fall_cycles[t]) trip_matched.push_back(1'b0);
  natural_ends.delete();
  natural_end_layers.delete();
  i_start = 0;
  i_end = 0;
  i_trip = 0;
  i_flush = 0;
  i_beat = 0;
  i_decision = 0;
  i_logged = 0;

  forever begin
    longint now;
    now = cut;
    if (i_start < starts_seen.size() && starts_seen[i_start].cycle < now) now = starts_seen[i_start].cycle;
    if (i_end < ends_seen.size() && ends_seen[i_end].cycle < now) now = ends_seen[i_end].cycle;
    if (i_trip < drive_fall_cycles.size() && drive_fall_cycles[i_trip] - 1 < now) now = drive_fall_cycles[i_trip] - 1;
    if (i_flush < flush_cycles.size() && flush_cycles[i_flush] < now) now = flush_cycles[i_flush];
    if (i_beat < u_src.accepted_cycle.size() && longint'(u_src.accepted_cycle[i_beat]) < now)
      now = longint'(u_src.accepted_cycle[i_beat]);
    if (i_decision < decisions_seen.size() && decisions_seen[i_decision].cycle < cut &&
        decisions_seen[i_decision].cycle - 1 < now)
      now = decisions_seen[i_decision].cycle - 1;
    if (i_logged < logged.size() && longint'(logged[i_logged][47:0]) + reset_end_cycle - 4 < now)
      now = longint'(logged[i_logged][47:0]) + reset_end_cycle - 4;
    if (now >= cut) break;

    while (i_start < starts_seen.size() && starts_seen[i_start].cycle == now) begin
      replay_start(starts_seen[i_start]);
      i_start++;
    end
    while (i_end < ends_seen.size() && ends_seen[i_end].cycle == now) begin
      replay_end(ends_seen[i_end]);
      i_end++;
    end
    while (i_trip < drive_fall_cycles.size() && drive_fall_cycles[i_trip] - 1 == now) begin
      replay_trip(i_trip);
      i_trip++;
    end
    while (i_logged < logged.size() && longint'(logged[i_logged][47:0]) + reset_end_cycle - 4 == now) begin
      replay_logged_abort(logged[i_logged], now);
      i_logged++;
    end
    while (i_flush < flush_cycles.size() && flush_cycles[i_flush] == now) begin
      mpc_ref_pkg::flush(now);
      i_flush++;
    end
    begin
      decision_seen_t discards[$];
      while (i_decision < decisions_seen.size() && decisions_seen[i_decision].cycle < cut &&
             decisions_seen[i_decision].cycle - 1 == now) begin
        if (decisions_seen[i_decision].admit) replay_admit(decisions_seen[i_decision]);
        else discards.push_back(decisions_seen[i_decision]);
        i_decision++;
      end
      if (discards.size() > 0) replay_discards(discards);
    end
    while (i_beat < u_src.accepted_cycle.size() && longint'(u_src.accepted_cycle[i_beat]) == now) begin
      replay_beat(i_beat);
      i_beat++;
    end
  end
endtask

// underruns one natural end allows: discarded layers after it are retired and the first layer
// left waits for its decision; a decision within a cycle of the end, or a header accepted in the
// four cycles before it, may go either way
function automatic void underruns_at(input int end_index, output int low, output int high);
  longint ended;
  low = 0;
  high = 0;
  ended = natural_ends[end_index];
  if (mpc_ref_pkg::layers[natural_end_layers[end_index]].stop_cycle >= 0) return;
  for (int next = natural_end_layers[end_index] + 1; next < mpc_ref_pkg::layers.size(); next++) begin
    longint header;
    longint admitted;
    longint dropped_first;
    longint dropped_latest;
    longint dropped_exact;
    header = mpc_ref_pkg::layers[next].header_cycle;
    admitted = mpc_ref_pkg::layers[next].admit_cycle;
    dropped_first = discard_first(next);
    dropped_latest = discard_latest(next);
    dropped_exact = discard_exact(next);
    if (header > ended) return;
    if (dropped_exact >= 0 && dropped_exact < ended) continue;
    if (dropped_latest >= 0 && dropped_latest < ended - 1) continue;
    if (admitted >= 0 && admitted < ended - 1 && (dropped_first < 0 || dropped_first > ended + 1)) return;
    high = 1;
    if (header < ended - 4 && (admitted < 0 || admitted > ended + 1) &&
        (dropped_first < 0 || dropped_first > ended + 1))
      low = 1;
    return;
  end
endfunction

task automatic predict_underruns();
  underrun_min = 0;
  underrun_max = 0;
  foreach (natural_ends[i]) begin
    int low;
    int high;
    underruns_at(i, low, high);
    underrun_min += low;
    underrun_max += high;
  end
endtask

// underruns predicted at the end of one layer, for the directed tests; no natural end gives -1
function automatic void underruns_after(input int layer, output int low, output int high);
  low = -1;
  high = -1;
  foreach (natural_end_layers[i])
    if (natural_end_layers[i] == layer) underruns_at(i, low, high);
endfunction

// log entries against the replay; a cut epoch lost its newest entries in the reset
task automatic check_log(input bit whole);
  bit abort_matched[];
  bit admit_matched[];
  int flush_index;
  int format_index;
  int admits;
  int defers;
  int trips;

  abort_matched = new[mpc_ref_pkg::aborts.size()];
  admit_matched = new[mpc_ref_pkg::layers.size()];
  flush_index = 0;
  format_index = 0;
  admits = 0;
  defers = 0;
  trips = 0;
  foreach (log_entries[i]) begin
    logic [127:0] entry;
    int layer;
    entry = log_entries[i];
    if (entry[127:108] != '0) fail($sformatf("log entry %0d: nonzero bits 127:108", i));
    if (i > 0 && entry[47:0] < log_entries[i-1][47:0])
      fail($sformatf("log entry %0d: timestamp goes back", i));
    layer = find_layer(entry_shot(entry), entry_tag(entry));
    case (entry_kind(entry))
      LOG_KIND_ADMIT: begin
        admits++;
        if (layer < 0 || mpc_ref_pkg::layers[layer].admit_cycle < 0)
          fail($sformatf("admit entry of shot %0d tag %0d, a layer without an admit bit",
                         entry_shot(entry), entry_tag(entry)));
        else if (admit_matched[layer]) fail($sformatf("second admit entry of %s", layer_name(layer)));
        else admit_matched[layer] = 1'b1;
      end
      LOG_KIND_DEFER: begin
        defers++;
        if (layer < 0 || mpc_ref_pkg::layers[layer].state != LAYER_CLOSED)
          fail($sformatf("defer entry of shot %0d tag %0d, not a well-formed layer", entry_shot(entry),
                         entry_tag(entry)));
        else if (mpc_ref_pkg::layers[layer].start_cycle >= 0 &&
                 longint'(entry[47:0]) + reset_end_cycle > mpc_ref_pkg::layers[layer].start_cycle)
          fail($sformatf("defer entry of %s after it started", layer_name(layer)));
      end
      LOG_KIND_ABORT: begin
        case (entry_cause(entry))
          CAUSE_FORMAT: begin
            while (format_index < mpc_ref_pkg::format_errors.size() &&
                   mpc_ref_pkg::format_errors[format_index].optional &&
                   !(mpc_ref_pkg::format_errors[format_index].shot_id == entry_shot(entry) &&
                     mpc_ref_pkg::format_errors[format_index].tag == entry_tag(entry)))
              format_index++;
            if (format_index >= mpc_ref_pkg::format_errors.size()) begin
              fail($sformatf("format entry %0d (shot %0d tag %0d) not expected", i, entry_shot(entry),
                             entry_tag(entry)));
            end else begin
              check_value($sformatf("format entry %0d shot id", i), entry_shot(entry),
                          mpc_ref_pkg::format_errors[format_index].shot_id);
              check_value($sformatf("format entry %0d tag", i), entry_tag(entry),
                          mpc_ref_pkg::format_errors[format_index].tag);
              format_index++;
            end
          end
          CAUSE_FLUSH: begin
            if (flush_index >= flush_cycles.size()) fail($sformatf("flush entry %0d with no flush", i));
            else check_flush_entry(entry, flush_cycles[flush_index]);
            flush_index++;
          end
          default: begin
            int found;
            fate_t cause;
            cause = entry_cause(entry) == CAUSE_TRIP ? FATE_TRIP : FATE_BUDGET;
            if (entry_cause(entry) != CAUSE_TRIP && entry_cause(entry) != CAUSE_BUDGET)
              fail($sformatf("abort entry %0d with cause %0d", i, entry_cause(entry)));
            found = -1;
            foreach (mpc_ref_pkg::aborts[a])
              if (found < 0 && !abort_matched[a] && mpc_ref_pkg::aborts[a].cause == cause &&
                  mpc_ref_pkg::aborts[a].shot_id == entry_shot(entry) && mpc_ref_pkg::aborts[a].tag == entry_tag(entry))
                found = a;
            if (found < 0) fail($sformatf("%s abort entry of shot %0d tag %0d not expected",
                                          cause.name(), entry_shot(entry), entry_tag(entry)));
            else abort_matched[found] = 1'b1;
          end
        endcase
      end
      LOG_KIND_TRIP: begin
        trips++;
        if (entry_shot(entry) != 0 || entry_tag(entry) != 0) fail("trip entry with a shot id or tag");
      end
      default: fail($sformatf("log entry %0d of kind %0d", i, entry_kind(entry)));
    endcase
  end
  if (!whole) return;

  foreach (mpc_ref_pkg::aborts[a])
    if (!abort_matched[a])
      fail($sformatf("no log entry for the %s abort of shot %0d tag %0d", mpc_ref_pkg::aborts[a].cause.name(),
                     mpc_ref_pkg::aborts[a].shot_id, mpc_ref_pkg::aborts[a].tag));
  foreach (mpc_ref_pkg::layers[l])
    if (mpc_ref_pkg::layers[l].admit_cycle >= 0 && !admit_matched[l])
      fail($sformatf("no admit entry for %s", layer_name(l)));
  if (flush_index != flush_cycles.size())
    fail($sformatf("%0d flush entries for %0d flushes", flush_index, flush_cycles.size()));
  for (int f = format_index; f < mpc_ref_pkg::format_errors.size(); f++)
    if (!mpc_ref_pkg::format_errors[f].optional)
      fail($sformatf("no log entry for the format error in cycle %0d", mpc_ref_pkg::format_errors[f].cycle));
  if (trips != trips_seen) fail($sformatf("%0d trip entries for %0d trips", trips, trips_seen));
endtask

// each charge against the rule, read from the previous layer in the evaluation's first cycle
task automatic check_charge_rule(input int layer, input charge_seen_t charge, input string how);
  ref_layer_t item;
  longint first;
  logic [1:0] options;
  item = mpc_ref_pkg::layers[layer];
  first = charge.cycle - CHARGE_DELAY;
  options = mpc_ref_pkg::charge_options(layer, first);
  if (!((charge.bias == 192'(item.kept) && options[1]) || (charge.bias == 192'(item.bias) && options[0])))
    fail($sformatf("%s %s charged 0x%h in cycle %0d, G 0x%h, GK 0x%h, the rule allows %s in cycle %0d",
                   layer_name(layer), how, charge.bias, charge.cycle, 192'(item.bias), 192'(item.kept),
                   options == 2'b11 ? "either" : options[1] ? "GK" : "G", first));
endtask

task automatic check_charges(input longint cut);
  bit matched[];
  matched = new[charges_seen.size()];
  foreach (mpc_ref_pkg::layers[i]) begin
    ref_layer_t item;
    int desc;
    int found;
    item = mpc_ref_pkg::layers[i];
    if (item.admit_cycle < 0) continue;
    desc = (mpc_ref_pkg::desc_base + item.index) % 8;
    found = -1;
    foreach (charges_seen[k])
      if (!matched[k] && charges_seen[k].desc == desc &&
          charges_seen[k].cycle == item.admit_cycle - ADMIT_DELAY + CHARGE_DELAY)
        found = k;
    if (found < 0) begin
      fail($sformatf("no charge for %s in cycle %0d, admitted in cycle %0d", layer_name(i),
                     item.admit_cycle - ADMIT_DELAY + CHARGE_DELAY, item.admit_cycle));
      continue;
    end
    matched[found] = 1'b1;
    mpc_ref_pkg::layers[i].charged = charges_seen[found].bias;
    check_charge_rule(i, charges_seen[found], "admitted");
  end

  // a discard that wins over the admit in its cycle still leaves the charge in OB
  foreach (charges_seen[k]) begin
    int layer;
    if (matched[k] || charges_seen[k].cycle + CHARGE_REACH >= cut) continue;
    layer = -1;
    foreach (mpc_ref_pkg::layers[i]) begin
      longint distance;
      if (mpc_ref_pkg::layers[i].admit_cycle >= 0 || mpc_ref_pkg::layers[i].discard_cycle < 0) continue;
      if ((mpc_ref_pkg::desc_base + mpc_ref_pkg::layers[i].index) % 8 != charges_seen[k].desc) continue;
      distance = charges_seen[k].cycle - mpc_ref_pkg::layers[i].discard_cycle;
      if (distance < 0) distance = -distance;
      if (distance <= CHARGE_REACH) layer = i;
    end
    if (layer < 0)
      fail($sformatf("charge on descriptor %0d in cycle %0d with no admit or discard bit",
                     charges_seen[k].desc, charges_seen[k].cycle));
    else
      check_charge_rule(layer, charges_seen[k], "discarded");
  end
endtask

// a flush names the shot of the last layer estimated before it
task automatic check_flush_entry(input logic [127:0] entry, input longint flush);
  bit ok;
  ok = 1'b0;
  if (entry_tag(entry) != 0) fail("flush entry with a tag");
  foreach (mpc_ref_pkg::layers[i]) begin
    int r;
    r = mpc_ref_pkg::layers[i].record;
    if (mpc_ref_pkg::layers[i].header_cycle < flush && r >= 0 && entry_shot(entry) == mpc_ref_pkg::layers[i].shot_id) begin
      bit later;
      later = 1'b0;
      foreach (mpc_ref_pkg::layers[j])
        if (j > i && mpc_ref_pkg::layers[j].record >= 0 &&
            mpc_ref_pkg::records[mpc_ref_pkg::layers[j].record].cycle < flush - 2)
          later = 1'b1;
      if (!later) ok = 1'b1;
    end
  end
  if (!ok && !(entry_shot(entry) == 0 && mpc_ref_pkg::layers.size() == 0))
    fail($sformatf("flush in cycle %0d logged with shot %0d", flush, entry_shot(entry)));
endtask

task automatic check_counters_now();
  logic [31:0] counter;
  int required_format;
  int aborts;
  int admits;
  int defers;
  required_format = 0;
  foreach (mpc_ref_pkg::format_errors[i]) if (!mpc_ref_pkg::format_errors[i].optional) required_format++;
  reg_read(ADDR_CNT_FORMAT, counter);
  if (counter < required_format || counter > mpc_ref_pkg::format_errors.size())
    fail($sformatf("FORMAT %0d, expected %0d to %0d", counter, required_format,
                   mpc_ref_pkg::format_errors.size()));
  aborts = mpc_ref_pkg::aborts.size() + flush_cycles.size();
  reg_read(ADDR_CNT_ABORTED, counter);
  check_value("ABORTED", counter, aborts);
  admits = 0;
  foreach (mpc_ref_pkg::layers[i]) if (mpc_ref_pkg::layers[i].admit_cycle >= 0) admits++;
  reg_read(ADDR_CNT_ADMITTED, counter);
  check_value("ADMITTED", counter, admits);
  reg_read(ADDR_CNT_TRIP, counter);
  check_value("TRIPS", counter, trips_seen);
  reg_read(ADDR_CNT_UNDERRUN, counter);
  if (counter < underrun_min || counter > underrun_max)
    fail($sformatf("UNDERRUN %0d, expected %0d to %0d", counter, underrun_min, underrun_max));
  defers = 0;
  foreach (log_entries[i]) if (entry_kind(log_entries[i]) == LOG_KIND_DEFER) defers++;
  reg_read(ADDR_CNT_DEFERRED, counter);
  if (log_lost == 0 && log_present) check_value("DEFERRED", counter, defers);
  if (expect_all_admitted) check_value("DEFERRED with every layer admitted", counter, 0);

  if (check_irq) begin
    logic [31:0] status;
    reg_read(ADDR_IRQ_STATUS, status);
    check_value("IRQ_STATUS.ABORT", status[IRQ_ABORT], aborts > 0);
    check_value("IRQ_STATUS.TRIP", status[IRQ_TRIP], trips_seen > 0);
    if (counter != 0 && !status[IRQ_DEFER]) fail("IRQ_STATUS.DEFER clear after a deferral");
    if (underrun_min > 0 && !status[IRQ_UNDERRUN]) fail("IRQ_STATUS.UNDERRUN clear after an underrun");
    if (underrun_max == 0 && status[IRQ_UNDERRUN]) fail("IRQ_STATUS.UNDERRUN set with no underrun");
    if (required_format > 0 && !status[IRQ_FORMAT]) fail("IRQ_STATUS.FORMAT clear after a format error");
    if (mpc_ref_pkg::format_errors.size() == 0 && status[IRQ_FORMAT]) fail("IRQ_STATUS.FORMAT set with no error");
  end
endtask

// the whole path of one epoch; cut is the cycle of a reset that ended it, and then only what
// happened before it is checked
task automatic check_path(input longint cut = -1);
  bit whole;
  int started;
  whole = cut < 0;
  if (whole) cut = longint'(cycle) + 1;

  replay(cut);
  trips_seen = drive_fall_cycles.size();
  foreach (mpc_ref_pkg::mismatches[i]) fail(mpc_ref_pkg::mismatches[i]);
  if (mpc_ref_pkg::record_next < records_seen.size())
    fail($sformatf("%0d records match no layer, first of tag %0d in cycle %0d",
                   records_seen.size() - mpc_ref_pkg::record_next,
                   records_seen[mpc_ref_pkg::record_next].tag, records_seen[mpc_ref_pkg::record_next].cycle));

  // each layer against its fate
  started = 0;
  foreach (mpc_ref_pkg::layers[i]) begin
    ref_layer_t item;
    item = mpc_ref_pkg::layers[i];
    if (item.record >= 0 && item.state != LAYER_OPEN && check_energy) begin
      record_t rec;
      rec = mpc_ref_pkg::records[item.record];
      for (int s = 0; s < 4; s++) begin
        check_value($sformatf("%s E[%0d]", layer_name(i), s), rec.pulse[48*s+:48], item.energy[s]);
        if (item.state == LAYER_CLOSED)
          check_value($sformatf("%s G[%0d]", layer_name(i), s), rec.bias[48*s+:48], item.bias[s]);
        if (item.state == LAYER_CLOSED)
          check_value($sformatf("%s GK[%0d]", layer_name(i), s), rec.kept[48*s+:48], item.kept[s]);
      end
      if (item.state == LAYER_CLOSED)
        check_value($sformatf("%s reach", layer_name(i)), rec.reach, item.reach);
    end
    if (item.start_cycle >= 0) begin
      longint last;
      bit stopped;
      started++;
      last = item.start_cycle + item.length - 1;
      stopped = item.stop_cycle >= 0;
      if (stopped) last = item.stop_cycle;
      if (last >= cut) last = cut - 1;
      check_layer_pulses(i, item.start_cycle, item.start_cycle, last, stopped);
      if (item.end_cycle < 0 && item.start_cycle + item.length - 1 < cut)
        fail($sformatf("layer %s has no end", layer_name(i)));
    end else if (whole && mpc_ref_pkg::layer_plays(i)) begin
      fail($sformatf("layer %s never played", layer_name(i)));
    end
  end

  // every pulse belongs to a started layer
  foreach (u_gen.issues[k]) begin
    bit in_window;
    if (u_gen.issues[k].cycle >= cut) continue;
    in_window = 1'b0;
    foreach (mpc_ref_pkg::layers[i]) begin
      longint first;
      first = mpc_ref_pkg::layers[i].start_cycle;
      if (first >= 0 && u_gen.issues[k].cycle >= first &&
          u_gen.issues[k].cycle < first + mpc_ref_pkg::layers[i].length)
        in_window = 1'b1;
    end
    if (!in_window) fail($sformatf("pulse in cycle %0d lane %0d outside every layer", u_gen.issues[k].cycle, u_gen.issues[k].lane));
  end

  // a budget abort needs the layer's record and a decision on every layer ahead
  foreach (mpc_ref_pkg::aborts[a]) begin
    int layer;
    longint decided;
    layer = mpc_ref_pkg::aborts[a].layer;
    if (mpc_ref_pkg::aborts[a].cause != FATE_BUDGET) continue;
    decided = mpc_ref_pkg::layers[layer].discard_cycle;
    if (decided < 0) decided = mpc_ref_pkg::aborts[a].cycle + 4;
    if (!record_done(layer, decided)) fail($sformatf("layer %s aborted before its record", layer_name(layer)));
    for (int i = 0; i < layer; i++)
      if (decided_cycle(i) < 0 || decided_cycle(i) > decided)
        fail($sformatf("layer %s aborted in cycle %0d ahead of undecided %s", layer_name(layer), decided,
                       layer_name(i)));
  end

  foreach (expected_budget_aborts[e]) begin
    bit found;
    found = 1'b0;
    foreach (mpc_ref_pkg::aborts[a])
      if (mpc_ref_pkg::aborts[a].cause == FATE_BUDGET && mpc_ref_pkg::aborts[a].shot_id == expected_budget_aborts[e].shot &&
          mpc_ref_pkg::aborts[a].tag == expected_budget_aborts[e].tag)
        found = 1'b1;
    if (whole && !found)
      fail($sformatf("shot %0d tag %0d not aborted", expected_budget_aborts[e].shot, expected_budget_aborts[e].tag));
  end

  check_charges(cut);
  predict_underruns();
  if (log_present && log_lost == 0) check_log(whole);
  if (whole && check_counters) check_counters_now();
  if (whole && check_lifetime) begin
    for (int st = 0; st < 4; st++) begin
      logic [47:0] value;
      read_wide(stage_addr(st, OFS_LIFETIME_LO), value);
      check_value($sformatf("LIFETIME[%0d]", st), value, mpc_ref_pkg::lifetime[st]);
    end
  end

  $display("path check: %0d layers, %0d started, %0d pulses issued, %0d format errors, %0d aborts, %0d flushes, %0d trips, underrun %0d to %0d, %0d log entries%s",
           mpc_ref_pkg::layers.size(), started, u_gen.issues.size(), mpc_ref_pkg::format_errors.size(),
           mpc_ref_pkg::aborts.size(), flush_cycles.size(), trips_seen, underrun_min, underrun_max,
           log_entries.size(), whole ? "" : $sformatf(", cut by a reset in cycle %0d", cut));
endtask

// the check runs in its own process, so it exists once in the compiled bench
bit     path_check_pending = 1'b0;
longint path_check_cut = -1;

initial begin
  forever begin
    wait (path_check_pending);
    check_path(path_check_cut);
    path_check_pending = 1'b0;
  end
end

task automatic run_path_check(input longint cut = -1);
  path_check_cut = cut;
  path_check_pending = 1'b1;
  wait (!path_check_pending);
endtask

// drain, wait for idle and run every path check
task automatic finish_path(input int limit = 400000);
  wait_idle(limit);
  stop_log_drain();
  run_path_check();
endtask
