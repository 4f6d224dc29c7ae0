// charged estimates and deposits of the current sweep

bit           sweep_on = 1'b0;
logic [15:0]  sweep_desc_tag[8];
logic [191:0] sweep_charge[int];
longint       sweep_first_wake = -1;
longint       sweep_last_end = -1;
longint       sweep_bias_cycles[$];
logic [191:0] sweep_bias_values[$];
logic [48:0]  sweep_peak[4];
logic [63:0]  sweep_power_prev = '0;

always @(posedge clk) begin
  if (!in_reset) begin
    if (u_dut.est_rec_valid === 1'b1) sweep_desc_tag[u_dut.est_rec_desc] = u_dut.est_rec_tag;
    if (u_dut.adm_charge_valid === 1'b1)
      sweep_charge[int'(sweep_desc_tag[u_dut.adm_charge_desc])] = u_dut.adm_charge_bias;
    if (sweep_on) begin
      if (sweep_first_wake < 0 && (gen_power_en & ~sweep_power_prev) != '0) sweep_first_wake = cycle;
      if (u_dut.pb_end_valid === 1'b1) sweep_last_end = cycle;
      if (u_dut.thm_bias_valid === 1'b1) begin
        sweep_bias_cycles.push_back(cycle);
        sweep_bias_values.push_back(u_dut.thm_bias_dep);
      end
      for (int s = 0; s < 4; s++) begin
        logic [48:0] total;
        total = 49'(u_dut.thm_model[48*s+:48]) + 49'(u_dut.thm_pend[48*s+:48]);
        if (total > sweep_peak[s]) sweep_peak[s] = total;
      end
    end
  end
  sweep_power_prev = gen_power_en;
end

task automatic sweep_measure_start();
  sweep_first_wake = -1;
  sweep_last_end = -1;
  sweep_bias_cycles.delete();
  sweep_bias_values.delete();
  sweep_peak = '{default: '0};
  sweep_on = 1'b1;
endtask

// bias entered D from the first wake to two windows after the last end
function automatic void sweep_deposited(output longint total[4]);
  total = '{default: 0};
  foreach (sweep_bias_cycles[i]) begin
    if (sweep_bias_cycles[i] <= sweep_first_wake || sweep_bias_cycles[i] > sweep_last_end + 2 * 64 + 16)
      continue;
    for (int s = 0; s < 4; s++) total[s] += longint'(sweep_bias_values[i][48*s+:48]);
  end
endfunction

// G and GK from the energy estimate formulas, with the biases and LEAD as written
function automatic void sweep_estimate(input logic [63:0] used, input logic [63:0] ahead,
                                       input int length, input int ahead_length,
                                       output logic [47:0] full[4], output logic [47:0] kept[4]);
  int n[3];
  int k[3];
  int total;
  int fresh;
  int lead;
  longint wake;
  longint fresh_wake;
  longint span;
  longint span_fresh;
  longint span_kept;
  n = '{0, 0, 0};
  k = '{0, 0, 0};
  for (int c = 0; c < 64; c++) begin
    if (!used[c]) continue;
    n[mpc_ref_pkg::class_of(c)]++;
    if (ahead[c] && ahead_length >= 24) k[mpc_ref_pkg::class_of(c)]++;
  end
  total = n[0] + n[1] + n[2];
  fresh = total - k[0] - k[1] - k[2];
  lead = int'(mpc_ref_pkg::lead);
  wake = 32 * ((total + 3) / 4) + 32;
  fresh_wake = 32 * ((fresh + 3) / 4) + 32;
  span = length + lead + wake + 10;
  span_fresh = length + lead + fresh_wake + 10;
  span_kept = lead + fresh_wake + 24 - ahead_length;
  if (span_kept < 0) span_kept = 0;
  if (span_kept > lead + fresh_wake) span_kept = lead + fresh_wake;
  span_kept += length + 10;
  for (int s = 0; s < 4; s++) begin
    logic [127:0] power;
    logic [127:0] power_kept;
    logic [127:0] power_fresh;
    power = '0;
    power_kept = '0;
    power_fresh = '0;
    for (int c = 0; c < 3; c++) begin
      power += 128'(n[c]) * 128'(mpc_ref_pkg::bias_power[s][c]);
      power_kept += 128'(k[c]) * 128'(mpc_ref_pkg::bias_power[s][c]);
      power_fresh += 128'(n[c] - k[c]) * 128'(mpc_ref_pkg::bias_power[s][c]);
    end
    if (power == 0) begin
      full[s] = '0;
      kept[s] = '0;
    end else begin
      full[s] = mpc_ref_pkg::sat48(mpc_ref_pkg::ceil_shift(power * 128'(span), BIAS_FRAC) + 128'(span / 64 + 2));
      kept[s] = mpc_ref_pkg::sat48(mpc_ref_pkg::ceil_shift(power_kept * 128'(span_kept) +
                                                           power_fresh * 128'(span_fresh), BIAS_FRAC) +
                                   128'(span_fresh / 64 + 2));
    end
  end
endfunction

function automatic logic [63:0] sweep_mask(input word_pulse_t pulses[$]);
  logic [63:0] mask;
  mask = '0;
  foreach (pulses[i]) mask[pulses[i].channel] = 1'b1;
  return mask;
endfunction

// one pulse on every channel of the pool in random order, four to an offset, then up to extra
// more on the same channels
function automatic void sweep_layer(ref word_pulse_t pulses[$], input int pool[$], input int extra);
  int order[$];
  int count;
  order = pool;
  order.shuffle();
  count = pool.size() + (extra > 0 ? int'($urandom % (extra + 1)) : 0);
  pulses.delete();
  for (int i = 0; i < count; i++)
    pulses.push_back(word_pulse(order[i%order.size()], int'($urandom % 65536), 1 + int'($urandom % 2),
                                2 * (i / 4)));
endfunction

// small pulse energy, decay by half each window, and bias on stages 0 to 2 only
task automatic sweep_setup(input int lead, input int defer_max, input int cooldown);
  int bias[4][3];
  bias = '{'{3000, 2600, 2200}, '{1200, 1000, 800}, '{400, 350, 300}, '{0, 0, 0}};
  for (int s = 0; s < 4; s++) begin
    for (int c = 0; c < 64; c++) set_coef(s, c, 18'(1 + $urandom % 1023));
    for (int k = 0; k < 3; k++) set_bias(s, k, 16'(bias[s][k]));
    reg_write(stage_addr(s, OFS_C1), 32'h8000_0000);
    reg_write(stage_addr(s, OFS_C2), 32'h8000_0000);
  end
  word_set_shifts(36, 38, 40, 34);
  set_lead(16'(lead));
  reg_write(ADDR_DEFER_MAX, defer_max);
  reg_write(ADDR_COOLDOWN, cooldown);
  commit();
endtask

// M + D with every pool channel awake and the largest pulse energy ending twice a window; both
// sections decay by half, so each holds at most twice its input
function automatic logic [47:0] sweep_heat_bound(input int stage, input int pool[$],
                                                 input logic [47:0] energy_max, input bit second);
  logic [127:0] power;
  logic [127:0] window;
  power = '0;
  foreach (pool[i]) power += 128'(mpc_ref_pkg::bias_power[stage][mpc_ref_pkg::class_of(pool[i])]);
  window = mpc_ref_pkg::rne(power * 64, BIAS_FRAC) + 2 * 128'(energy_max);
  return mpc_ref_pkg::sat48((second ? 6 : 4) * window + 8);
endfunction

typedef struct {
  int     layers;
  longint charged[4];
  longint deposited[4];
  int     deferred;
  int     admitted;
  int     as_kept;
  int     as_full;
  int     gaps;
} sweep_result_t;

// One sweep of back-to-back layers on one pool, queued at once so the stream keeps ahead. At the
// edge, each budget is the worst projection that the kept estimates allow, and G alone must
// exceed it.
task automatic sweep_phase(input string name, input int pool[$], input int count, input int extra,
                           input bit at_edge, ref int tag, ref logic [63:0] ahead,
                           ref int ahead_length, output sweep_result_t result);
  word_pulse_t layers[][$];
  int lengths[];
  int first_tag;
  logic [47:0] energy[][4];
  logic [47:0] full[][4];
  logic [47:0] kept[][4];
  logic [47:0] expect_charge[][4];
  logic [47:0] budget[4];
  logic [47:0] energy_max[4];
  logic [31:0] value;
  logic [31:0] cap;
  int deferred_before;
  int admitted_before;
  int starts_before;

  layers = new[count];
  lengths = new[count];
  energy = new[count];
  full = new[count];
  kept = new[count];
  expect_charge = new[count];
  energy_max = '{default: '0};
  first_tag = tag;
  for (int i = 0; i < count; i++) begin
    logic [63:0] used;
    lengths[i] = 64 + int'($urandom % 193);
    sweep_layer(layers[i], pool, extra);
    used = sweep_mask(layers[i]);
    sweep_estimate(used, ahead, lengths[i], ahead_length, full[i], kept[i]);
    for (int s = 0; s < 4; s++) begin
      energy[i][s] = word_layer_energy(s, layers[i]);
      if (energy[i][s] > energy_max[s]) energy_max[s] = energy[i][s];
      // the layer ahead of the first one ended before this sweep
      expect_charge[i][s] = i == 0 ? full[i][s] : kept[i][s];
    end
    ahead = used;
    ahead_length = lengths[i];
  end

  // budgets
  reg_read(ADDR_CAP, cap);
  budget = '{default: E_MAX};
  if (at_edge) begin
    int over_full;
    for (int s = 0; s < 4; s++) begin
      logic [47:0] heat;
      heat = sweep_heat_bound(s, pool, energy_max[s], cap[CAP_SECTION2] && s >= 2);
      budget[s] = '0;

      // descriptors bound the layers owed: seven queued and one running, with the remainders of
      // up to three freed ones, and the pulse energy of the eight
      for (int i = 0; i < count; i++) begin
        logic [47:0] worst;
        worst = heat;
        for (int j = (i > 10 ? i - 10 : 0); j <= i; j++) worst = mpc_ref_pkg::add48(worst, expect_charge[j][s]);
        for (int j = (i > 8 ? i - 8 : 0); j <= i; j++) worst = mpc_ref_pkg::add48(worst, energy[j][s]);
        if (worst > budget[s]) budget[s] = worst;
      end
      $display("%s: stage %0d budget %0d, M + D at most %0d", name, s, budget[s], heat);
    end

    // the six layers queued ahead of an evaluation hold their full G
    over_full = 0;
    for (int i = 0; i < count; i++) begin
      bit over;
      over = 1'b0;
      for (int s = 0; s < 4; s++) begin
        logic [47:0] least;
        least = '0;
        for (int j = (i > 6 ? i - 6 : 0); j <= i; j++) least = mpc_ref_pkg::add48(least, full[j][s]);
        if (full[i][s] != 0 && least > budget[s]) over = 1'b1;
      end
      if (over) over_full++;
    end
    $display("%s: %0d of %0d layers over a budget when charged G", name, over_full, count);
    if (over_full == 0) fail($sformatf("%s: the budgets leave room for G", name));
  end
  word_set_budget(budget);
  commit();

  // sweep
  reg_read(ADDR_CNT_DEFERRED, value);
  deferred_before = int'(value);
  reg_read(ADDR_CNT_ADMITTED, value);
  admitted_before = int'(value);
  starts_before = starts_seen.size();
  sweep_measure_start();
  push_shot(first_tag);
  for (int i = 0; i < count; i++) word_push_layer(tag++, lengths[i], layers[i]);
  wait_idle(200000 + 300 * count);
  word_wait_owed_clear();
  sweep_on = 1'b0;

  // results
  result.layers = count;
  sweep_deposited(result.deposited);
  result.charged = '{default: 0};
  result.as_kept = 0;
  result.as_full = 0;
  for (int i = 0; i < count; i++) begin
    logic [191:0] charge;
    logic [191:0] packed_kept;
    logic [191:0] packed_full;
    if (!sweep_charge.exists(first_tag + i)) continue;
    charge = sweep_charge[first_tag+i];
    packed_kept = {kept[i][3], kept[i][2], kept[i][1], kept[i][0]};
    packed_full = {full[i][3], full[i][2], full[i][1], full[i][0]};
    for (int s = 0; s < 4; s++) result.charged[s] += longint'(charge[48*s+:48]);
    if (charge == packed_kept && packed_kept != packed_full) result.as_kept++;
    else if (charge == packed_full) result.as_full++;
  end
  reg_read(ADDR_CNT_DEFERRED, value);
  result.deferred = int'(value) - deferred_before;
  reg_read(ADDR_CNT_ADMITTED, value);
  result.admitted = int'(value) - admitted_before;
  result.gaps = 0;
  for (int i = starts_before + 1; i < starts_seen.size(); i++) begin
    int layer;
    layer = i - starts_before - 1;
    if (layer < count && starts_seen[i].cycle != starts_seen[i-1].cycle + lengths[layer]) result.gaps++;
  end

  $display("%s: %0d layers, %0d admitted, %0d deferrals, %0d charged GK and %0d G, %0d gaps between layers",
           name, count, result.admitted, result.deferred, result.as_kept, result.as_full, result.gaps);
  for (int s = 0; s < 4; s++) begin
    if (result.deposited[s] == 0) begin
      $display("%s: stage %0d charged %0d, no bias deposited", name, s, result.charged[s]);
      continue;
    end
    $display("%s: stage %0d charged %0d, deposited %0d, ratio %.3f", name, s, result.charged[s],
             result.deposited[s], real'(result.charged[s]) / real'(result.deposited[s]));
    if (real'(result.charged[s]) > 1.25 * real'(result.deposited[s]))
      fail($sformatf("%s: stage %0d charged %.3f times the bias deposited", name, s,
                     real'(result.charged[s]) / real'(result.deposited[s])));
  end
  if (result.admitted != count) fail($sformatf("%s: %0d of %0d layers admitted", name, result.admitted, count));
  if (at_edge) begin
    if (result.deferred != 0) fail($sformatf("%s: %0d deferrals within the budgets", name, result.deferred));
    for (int s = 0; s < 4; s++) begin
      $display("%s: stage %0d peak M + D %0d, %.1f%% of the budget", name, s, sweep_peak[s],
               100.0 * real'(sweep_peak[s]) / real'(budget[s]));
      if (5 * longint'(sweep_peak[s]) >= 4 * longint'(budget[s]))
        fail($sformatf("%s: stage %0d M + D reached %0d of budget %0d", name, s, sweep_peak[s], budget[s]));
    end
  end
endtask

// each pool first with open budgets, then at the budgets that the kept estimates allow
task automatic test_sweep_shared(input int pool[$], input int extra);
  sweep_result_t result;
  logic [63:0] ahead;
  int ahead_length;
  int tag;
  void'($urandom(seed));
  watchdog_limit = 4_000_000;
  clean_start();
  start_log_drain(32);
  sweep_setup(64, 8, 64);
  sweep_charge.delete();
  ahead = '0;
  ahead_length = 0;
  tag = 1;
  sweep_phase($sformatf("sweep on %0d, open budgets", pool.size()), pool, 120, extra, 1'b0, tag, ahead,
              ahead_length, result);
  sweep_phase($sformatf("sweep on %0d, kept budgets", pool.size()), pool, 120, extra, 1'b1, tag, ahead,
              ahead_length, result);
  finish_path(1_000_000);
endtask

// layers alternate between two disjoint pools, so every layer wakes its generators, and the
// budgets admit one layer at a time above the heat bound
task automatic test_sweep_alternate();
  int pools[2][$];
  word_pulse_t layers[$][$];
  int lengths[$];
  logic [47:0] budget[4];
  logic [47:0] energy_max[4];
  logic [47:0] charge_max[4];
  logic [63:0] ahead;
  logic [31:0] cap;
  logic [31:0] value;
  int ahead_length;
  int both[$];
  longint deposited[4];
  longint charged[4];
  localparam int COUNT = 80;
  void'($urandom(seed));
  watchdog_limit = 4_000_000;
  clean_start();
  start_log_drain(32);
  expect_all_admitted = 1'b0;
  sweep_setup(64, 32, 64);
  sweep_charge.delete();
  pools[0] = '{0, 1, 2, 3, 32, 33, 56, 57};
  pools[1] = '{4, 5, 6, 7, 34, 35, 58, 59};
  both = {pools[0], pools[1]};

  ahead = '0;
  ahead_length = 0;
  energy_max = '{default: '0};
  charge_max = '{default: '0};
  for (int i = 0; i < COUNT; i++) begin
    word_pulse_t pulses[$];
    logic [47:0] full[4];
    logic [47:0] kept[4];
    lengths.push_back(64 + int'($urandom % 193));
    sweep_layer(pulses, pools[i%2], 4);
    layers.push_back(pulses);
    sweep_estimate(sweep_mask(pulses), ahead, lengths[i], ahead_length, full, kept);
    for (int s = 0; s < 4; s++) begin
      logic [47:0] energy;
      energy = word_layer_energy(s, pulses);
      if (energy > energy_max[s]) energy_max[s] = energy;
      if (full[s] > charge_max[s]) charge_max[s] = full[s];
    end
    ahead = sweep_mask(pulses);
    ahead_length = lengths[i];
  end
  reg_read(ADDR_CAP, cap);
  for (int s = 0; s < 4; s++) begin
    budget[s] = mpc_ref_pkg::add48(sweep_heat_bound(s, both, energy_max[s], cap[CAP_SECTION2] && s >= 2),
                                   mpc_ref_pkg::add48(charge_max[s], energy_max[s]));
    if (charge_max[s] == 0) budget[s] = E_MAX;
    $display("sweep_alternate: stage %0d budget %0d", s, budget[s]);
  end
  word_set_budget(budget);
  commit();

  sweep_measure_start();
  push_shot(1);
  for (int i = 0; i < COUNT; i++) word_push_layer(i + 1, lengths[i], layers[i]);
  wait_idle(400000);
  word_wait_owed_clear();
  sweep_on = 1'b0;

  sweep_deposited(deposited);
  charged = '{default: 0};
  foreach (sweep_charge[t])
    for (int s = 0; s < 4; s++) charged[s] += longint'(sweep_charge[t][48*s+:48]);
  for (int s = 0; s < 3; s++)
    $display("sweep_alternate: stage %0d charged %0d, deposited %0d, ratio %.3f", s, charged[s], deposited[s],
             real'(charged[s]) / real'(deposited[s]));
  reg_read(ADDR_CNT_DEFERRED, value);
  $display("sweep_alternate: %0d layers, %0d charged, %0d deferrals, peak M + D %0d %0d %0d", COUNT,
           sweep_charge.size(), value, sweep_peak[0], sweep_peak[1], sweep_peak[2]);
  if (value == 0) fail("no layer deferred at the budget edge");
  reg_read(ADDR_CNT_ADMITTED, value);
  check_value("ADMITTED", value, COUNT);
  finish_path(1_000_000);
endtask

// kept variants of the bias bound edge cases

logic [47:0] kept_total[4];
logic [47:0] kept_held[4];

// biases that are not a multiple of an LSB, no heat decay and no trim, so M + D + O is the pulse
// energy so far plus the charged estimates
task automatic kept_setup(input int channels[$], input int lead, input int defer_max, input int cooldown);
  for (int s = 0; s < 4; s++) begin
    foreach (channels[i]) set_coef(s, channels[i], 18'(1 + $urandom % 200000));
    set_bias(s, 0, 16'(7001 + 97 * s));
    set_bias(s, 1, 16'(5003 + 61 * s));
    set_bias(s, 2, 16'(301 + 33 * s));
    reg_write(stage_addr(s, OFS_C1), 32'h0);
    reg_write(stage_addr(s, OFS_C2), 32'h0);
  end
  word_set_shifts(24, 26, 28, 30);
  set_lead(16'(lead));
  reg_write(ADDR_DEFER_MAX, defer_max);
  reg_write(ADDR_COOLDOWN, cooldown);
  commit();
  kept_total = '{default: '0};
  kept_held = '{default: '0};
endtask

// the charge a layer must get, G or GK, added to the running sums
function automatic void kept_expect(input word_pulse_t pulses[$], input int length,
                                    input word_pulse_t ahead[$], input int ahead_length,
                                    input bit use_kept, output logic [47:0] charge[4]);
  logic [47:0] full[4];
  logic [47:0] kept[4];
  sweep_estimate(sweep_mask(pulses), sweep_mask(ahead), length, ahead_length, full, kept);
  for (int s = 0; s < 4; s++) begin
    charge[s] = use_kept ? kept[s] : full[s];
    kept_total[s] = mpc_ref_pkg::add48(kept_total[s], word_layer_energy(s, pulses));
    kept_held[s] = mpc_ref_pkg::add48(kept_held[s], charge[s]);
  end
  if (use_kept && kept == full) $display("kept estimate equals G for a layer of %0d cycles", length);
endfunction

// budgets on the running sums, exact on some stages and one LSB above on the others
task automatic kept_edge_budget(input int step, output logic [47:0] budget[4]);
  for (int s = 0; s < 4; s++) budget[s] = mpc_ref_pkg::add48(kept_total[s], kept_held[s]) + 48'((step + s) % 2);
  word_set_budget(budget);
  commit();
endtask

function automatic void kept_check_charge(input string what, input int tag, input logic [47:0] charge[4]);
  logic [191:0] seen;
  if (!sweep_charge.exists(tag)) begin
    fail($sformatf("%s: no charge reported for tag %0d", what, tag));
    return;
  end
  seen = sweep_charge[tag];
  for (int s = 0; s < 4; s++) begin
    if (seen[48*s+:48] !== charge[s])
      fail($sformatf("%s: tag %0d charged %0d at stage %0d, expected %0d", what, tag, seen[48*s+:48], s,
                     charge[s]));
  end
endfunction

function automatic int admits_seen();
  int count;
  count = 0;
  foreach (decisions_seen[i]) if (decisions_seen[i].admit) count++;
  return count;
endfunction

task automatic wait_admits_seen(input int count, input int limit = 40000);
  longint start;
  start = cycle;
  while (admits_seen() < count && cycle - start < limit) @(posedge clk);
  if (admits_seen() < count) fail($sformatf("only %0d admits, expected %0d", admits_seen(), count));
endtask

// three layers queued behind a long one, each sharing half its generators with the one before and
// waking the rest, each admitted on a budget edge with its kept estimate
task automatic test_kept_wake_overlap();
  int groups[4][$];
  int all_channels[$];
  int lengths[4];
  word_pulse_t layers[4][$];
  logic [47:0] charge[4][4];
  logic [47:0] budget[4];
  word_pulse_t none[$];
  void'($urandom(seed));
  watchdog_limit = 2_000_000;
  groups[0] = '{56, 57, 58, 59};
  for (int c = 0; c < 16; c++) begin
    groups[1].push_back(c);
    groups[2].push_back(8 + c);
  end
  for (int c = 16; c < 36; c++) groups[3].push_back(c);
  lengths = '{2500, 40, 40, 40};
  foreach (groups[k]) all_channels = {all_channels, groups[k]};
  clean_start();
  start_log_drain(16);
  sweep_charge.delete();
  kept_setup(all_channels, 200, 0, 256);

  push_shot(1);
  for (int k = 0; k < 4; k++) begin
    word_make_layer(layers[k], groups[k]);
    if (k == 0) kept_expect(layers[k], lengths[k], none, 0, 1'b0, charge[k]);
    else kept_expect(layers[k], lengths[k], layers[k-1], lengths[k-1], k >= 2, charge[k]);
    kept_edge_budget(k, budget);

    // complete early in a window, so the decision misses the cycles after a bias_w enters D
    word_wait_phase(12);
    word_push_layer(k + 1, lengths[k], layers[k]);
    wait_admits_seen(k + 1);
  end
  if (ends_seen.size() != 0) fail("the long layer ended before the others were admitted");
  word_check_settled(budget);
  finish_path();
  for (int k = 0; k < 4; k++) kept_check_charge("wake overlap", k + 1, charge[k]);
  word_check_counters(4, 0, 0);
endtask

// a short layer that keeps two generators of a long one starts in mid-window straight after it
// on its kept estimate, and a layer one LSB over the edge arrives as the long one ends
task automatic test_kept_layer_change();
  int channels[$];
  int long_channels[$];
  int short_channels[$];
  int probe_channels[$];
  word_pulse_t long_layer[$];
  word_pulse_t short_layer[$];
  word_pulse_t probe[$];
  word_pulse_t none[$];
  logic [47:0] charge[3][4];
  logic [47:0] budget[4];
  longint pad_start;
  longint long_end;
  int long_length;
  logic [31:0] deferred;
  void'($urandom(seed));
  watchdog_limit = 2_000_000;
  long_channels = '{48, 49, 50, 51};
  short_channels = '{48, 49, 0, 1, 2, 3, 4, 5};
  probe_channels = '{0, 1, 2, 3, 8, 9};
  channels = '{48, 49, 50, 51, 0, 1, 2, 3, 4, 5, 8, 9};
  clean_start();
  start_log_drain(16);
  expect_all_admitted = 1'b0;
  sweep_charge.delete();
  kept_setup(channels, 100, 8, 64);

  // an empty layer first, so the long one starts at a known cycle
  word_set_all_budgets(48'd0);
  commit();
  push_shot(1);
  push_empty_layer(1, 1000);
  wait_for_starts(1);
  pad_start = starts_seen[0].cycle - longint'(reset_end_cycle);
  long_length = 1500 + int'((64 - (pad_start + 1000 + 1500 - 32) % 64) % 64);

  word_make_layer(long_layer, long_channels);
  long_layer.push_back(word_pulse(long_channels[0], 21000, 8, long_length - 8));
  kept_expect(long_layer, long_length, none, 1000, 1'b0, charge[0]);
  kept_edge_budget(0, budget);
  word_push_layer(2, long_length, long_layer);
  wait_admits_seen(2);

  word_make_layer(short_layer, short_channels);
  kept_expect(short_layer, 24, long_layer, long_length, 1'b1, charge[1]);
  kept_edge_budget(1, budget);
  word_wait_phase(12);
  word_push_layer(3, 24, short_layer);
  wait_admits_seen(3);

  // the short layer runs out within the reach of the probe, so the probe is charged G
  word_make_layer(probe, probe_channels);
  kept_expect(probe, 24, short_layer, 24, 1'b0, charge[2]);
  for (int s = 0; s < 4; s++) budget[s] = mpc_ref_pkg::add48(kept_total[s], kept_held[s]) - 48'd1;
  word_set_budget(budget);
  commit();
  while (ends_seen.size() < 2) @(posedge clk);
  long_end = ends_seen[1].cycle;
  wait_cycles(4);
  word_push_layer(4, 24, probe);
  word_check_settled(budget);
  finish_path();

  if (starts_seen.size() != 4) begin
    fail($sformatf("%0d layers started, expected 4", starts_seen.size()));
  end else begin
    check_value("long layer start", starts_seen[1].cycle, starts_seen[0].cycle + 1000);
    check_value("short layer start", starts_seen[2].cycle, long_end + 1);
    check_value("short layer start in the window", (starts_seen[2].cycle - reset_end_cycle) % 64, 32);
  end
  for (int k = 0; k < 3; k++) kept_check_charge("layer change", k + 2, charge[k]);
  reg_read(ADDR_CNT_DEFERRED, deferred);
  if (deferred == 0) fail("layer over the edge admitted while the long layer's bias was owed");
  word_check_counters(4, deferred, 0);
endtask

// a layer behind a queued one that shares its generators, admitted around the last cycle of the
// running layer; the shared generators stay awake from the running layer to the last one
task automatic test_kept_end_admit();
  localparam int LENGTH = 300;
  int latency;
  int tag;
  void'($urandom(seed));
  clean_start();
  start_log_drain(16);
  sweep_charge.delete();
  collide_hit.delete();
  kept_setup('{10, 11, 12, 13}, 64, 4, 64);
  latency = 24;
  tag = 1;
  for (int target = -3; target <= 1; target++) begin
    for (int attempt = 0; attempt < 4 && !collide_hit.exists(target); attempt++) begin
      word_pulse_t running[$];
      word_pulse_t queued[$];
      word_pulse_t last[$];
      logic [47:0] charge[4];
      longint start;
      longint end_cycle;
      longint admit;
      longint last_end;
      int starts_before;
      int decisions_before;
      int offset;

      running = '{word_pulse(10, 2000, 2, 0), word_pulse(11, 2100, 2, 0), word_pulse(12, 2200, 2, 0),
                  word_pulse(10, 2300, 4, 60), word_pulse(11, 2400, 10, LENGTH - 10),
                  word_pulse(12, 2500, 4, LENGTH - 4)};
      queued = '{word_pulse(10, 2600, 2, 0), word_pulse(11, 2700, 2, 0), word_pulse(13, 2800, 2, 0),
                  word_pulse(10, 2900, 2, 196)};
      last = '{word_pulse(10, 3000, 2, 0), word_pulse(11, 3100, 2, 4)};
      kept_expect(last, 16, queued, 200, 1'b1, charge);

      starts_before = starts_seen.size();
      push_shot(tag);
      word_push_layer(tag, LENGTH, running);
      word_push_layer(tag + 1, 200, queued);
      word_push_layer(tag + 2, 16, last, 0, 1);
      wait_for_starts(starts_before + 1);
      wait_stream_drained();
      start = starts_seen[starts_before].cycle;
      end_cycle = start + LENGTH - 1;

      // the held beat sets when the last layer is admitted
      decisions_before = decisions_seen.size();
      wait_until_cycle(end_cycle + target - latency);
      word_push_layer(tag + 2, 16, last, 1, 2);
      wait_for_ends(starts_before + 3, 40000);
      last_end = ends_seen[starts_before+2].cycle;
      admit = -1;
      for (int i = decisions_before; i < decisions_seen.size(); i++)
        if (decisions_seen[i].admit && admit < 0) admit = decisions_seen[i].cycle;
      if (admit < 0) begin
        fail($sformatf("layer %0d never admitted", tag + 2));
        break;
      end
      offset = int'(admit - end_cycle);
      latency += offset - target;
      collide_hit[offset] = 1'b1;
      kept_check_charge($sformatf("admit bit %0d cycles from the end", offset), tag + 2, charge);

      // 10 and 11 are used by all three layers, 12 by the running one only
      for (int c = 10; c <= 11; c++) begin
        if (collide_count(collide_power_falls[c], start, last_end) != 0)
          fail($sformatf("admit bit at end %0d: generator %0d gated between the layers", offset, c));
        if (collide_count(collide_power_rises[c], start + 1, last_end) != 0)
          fail($sformatf("admit bit at end %0d: generator %0d woken again", offset, c));
      end
      if (collide_count(collide_power_falls[12], end_cycle + 1, end_cycle + 2) != 1)
        fail($sformatf("admit bit at end %0d: generator 12 not gated within two cycles of the end", offset));
      $display("admit bit %0d cycles from the end of the running layer, queued layer starts %0d cycles after it",
               offset, starts_seen[starts_before+1].cycle - end_cycle);
      wait_idle();
      tag += 3;
    end
  end
  finish_path();
  for (int offset = -3; offset <= 1; offset++) begin
    if (!collide_hit.exists(offset)) fail($sformatf("admit bit at end %0d never hit", offset));
    else $display("hit: admit bit at end %0d", offset);
  end
endtask

// A queued layer is discarded after the layer behind it was admitted on its kept estimate: a
// flush discards both, a trip stops the running layer and discards the queued one with its shot.
// calib is the decision of the last layer from the push of its header, -1 to measure it.
task automatic kept_discard_attempt(input bit use_trip, input int step, ref int calib, ref int shot);
  word_pulse_t running[$];
  word_pulse_t queued[$];
  word_pulse_t last[$];
  logic [47:0] charge[4];
  longint push;
  longint decision;
  int starts_before;
  int tag;
  int plays;
  bit measuring;
  logic [31:0] aborted_before;
  logic [31:0] aborted;

  tag = 4 * shot;
  measuring = calib < 0;
  running = '{word_pulse(1, 1000, 4, 0), word_pulse(2, 1100, 4, 0), word_pulse(3, 1200, 4, 0),
              word_pulse(4, 1300, 4, 0), word_pulse(1, 1400, 4, 390)};
  queued = '{word_pulse(5, 1500, 4, 0), word_pulse(6, 1600, 4, 0), word_pulse(5, 1700, 4, 90)};
  last = '{word_pulse(5, 1800, 4, 0), word_pulse(6, 1900, 4, 0), word_pulse(7, 2000, 4, 10)};
  kept_expect(last, 40, queued, 100, 1'b1, charge);
  reg_read(ADDR_CNT_ABORTED, aborted_before);
  starts_before = starts_seen.size();

  push_shot(shot);
  word_push_layer(tag, 400, running);
  word_push_layer(tag + 1, 100, queued);
  wait_for_starts(starts_before + 1);
  wait_stream_drained();
  wait_cycles(4);

  c2_clear_events();
  push = cycle;
  push_shot(shot + 1);
  word_push_layer(tag + 2, 40, last);
  if (!measuring) begin
    if (use_trip) c2_droop_at(push + calib - 5 + step);
    else c2_write_at(push + calib - 4 + step, ADDR_CTRL, 32'h5);
  end
  wait_cycles(60);
  decision = c2_first(c2_decisions);
  if (decision < 0) fail("no decision on the last layer");
  if (measuring) begin
    calib = int'(decision - push);
    $display("last layer decided %0d cycles after its shot header was pushed", calib);
  end else begin
    longint cut;
    cut = use_trip ? c2_first(c2_trip_sets) : c2_first(c2_flushes);
    $display("%s %0d cycles after the decision on the last layer", use_trip ? "trip" : "flush", cut - decision);
    if (cut <= decision) fail($sformatf("%s in cycle %0d, not after the decision in cycle %0d",
                                        use_trip ? "trip" : "flush", cut, decision));
    if (use_trip) c2_trip_release();
  end
  kept_check_charge($sformatf("%s at step %0d", measuring ? "calibration" : use_trip ? "trip" : "flush", step),
                    tag + 2, charge);
  wait_idle();
  reg_read(ADDR_CNT_ABORTED, aborted);
  check_value("ABORTED rise", aborted - aborted_before, step > 0);
  plays = step == 0 ? 3 : use_trip ? 2 : 1;
  check_value("layers started", starts_seen.size() - starts_before, plays);
  shot += 2;
endtask

task automatic test_kept_discard_ahead();
  int calib;
  int shot;
  void'($urandom(seed));
  clean_start();
  start_log_drain(16);
  expect_trip = 1'b1;
  sweep_charge.delete();
  kept_setup('{1, 2, 3, 4, 5, 6, 7}, 64, 4, 64);
  shot = 1;
  calib = -1;
  kept_discard_attempt(1'b0, 0, calib, shot);
  for (int step = 1; step <= 3; step++) kept_discard_attempt(1'b0, step, calib, shot);
  for (int step = 1; step <= 3; step++) kept_discard_attempt(1'b1, step, calib, shot);
  finish_path();
endtask

// the trip falls in the wake burst of a layer that keeps half its generators from the running one
task automatic test_kept_trip_wake();
  int running_pool[$];
  int pool[$];
  longint fall;
  longint cleared;
  longint delay;
  longint launch;
  int hits;
  void'($urandom(seed));
  clean_start();
  start_log_drain(16);
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  sweep_charge.delete();
  for (int c = 16; c < 24; c++) running_pool.push_back(c);
  for (int c = 16; c < 32; c++) pool.push_back(c);
  kept_setup(pool, 64, 4, 64);
  wait_cycles(40);
  launch = cycle + 4;
  droop_from(launch, fall);
  delay = fall - launch;
  droop_release(cleared);

  hits = 0;
  for (int step = 9; step < 49; step++) begin
    word_pulse_t running[$];
    word_pulse_t layer[$];
    logic [47:0] charge[4];
    longint first_wake;
    longint set_cycle;
    longint wakes_before;
    int starts_before;
    int channel;
    word_make_layer(running, running_pool);
    word_make_layer(layer, pool);
    kept_expect(layer, 60, running, 300, 1'b1, charge);
    starts_before = starts_seen.size();
    push_shot(2 * step + 1);
    word_push_layer(4 * step + 1, 300, running);
    wait_for_starts(starts_before + 1);
    wakes_before = u_gen.wake_count;
    push_shot(2 * step + 2);
    word_push_layer(4 * step + 2, 60, layer);
    while (u_gen.wake_count == wakes_before) @(posedge clk);
    first_wake = u_gen.wakes[$];
    droop_from(first_wake - 2 + step + 1 - delay, fall);
    set_cycle = fall - 1;
    channel = -1;
    foreach (collide_grant_cycles[i])
      if (collide_grant_cycles[i] == set_cycle - 1) channel = collide_grant_channels[i];
    if (collide_count(collide_grant_cycles, set_cycle, set_cycle) != 0)
      fail($sformatf("wake granted in the trip cycle %0d", set_cycle));
    wait_cycles(4);
    if (channel >= 0) begin
      hits++;
      if (collide_count(collide_power_rises[channel], set_cycle + 1, cycle) != 0)
        fail($sformatf("channel %0d woke after its grant met the trip", channel));
    end
    droop_release(cleared);
    wait_idle();
    if (channel >= 0 && collide_count(collide_power_rises[channel], cleared, cycle) == 0)
      fail($sformatf("channel %0d not woken again after the clear", channel));
    kept_check_charge($sformatf("trip %0d cycles after the first wake", set_cycle - first_wake), 4 * step + 2,
                      charge);
    $display("trip set %0d cycles after the first wake of the kept layer, grant of channel %0d before it",
             set_cycle - first_wake, channel);
  end
  finish_path();
  if (hits == 0) fail("no grant met the trip at the pins");
  else $display("hit: grant met the trip at the pins %0d times", hits);
endtask

`define MPC_SWEEP_TEST(NAME, CALL) \
  initial begin \
    wait (path_request != ""); \
    if (path_request == NAME) begin \
      path_claimed = 1'b1; \
      CALL; \
      path_done = 1'b1; \
    end \
  end

`MPC_SWEEP_TEST("sweep_shared16", test_sweep_shared('{0, 1, 2, 3, 4, 5, 6, 7, 32, 33, 34, 35, 36, 37, 56, 57}, 16))
`MPC_SWEEP_TEST("sweep_shared64", test_sweep_shared('{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 48, 49, 50, 51, 52, 53, 54, 55, 56, 57, 58, 59, 60, 61, 62, 63}, 0))
`MPC_SWEEP_TEST("sweep_alternate", test_sweep_alternate())
`MPC_SWEEP_TEST("kept_wake_overlap", test_kept_wake_overlap())
`MPC_SWEEP_TEST("kept_layer_change", test_kept_layer_change())
`MPC_SWEEP_TEST("kept_end_admit", test_kept_end_admit())
`MPC_SWEEP_TEST("kept_discard_ahead", test_kept_discard_ahead())
`MPC_SWEEP_TEST("kept_trip_wake", test_kept_trip_wake())

`undef MPC_SWEEP_TEST
