typedef struct {
  int channel;
  int amp;
  int dur;
  int offset;
} word_pulse_t;

int           word_fd = 0;
string        word_path;
string        word_trace_dir = "build/v2/trace";
int           word_awake[3];
logic [7:0]   word_admit_prev = '0;
logic [7:0]   word_discard_prev = '0;
logic [255:0] word_pend_prev = '0;
bit           word_irq_prev = 1'b0;
bit           word_drive_prev = 1'b1;
bit           word_reset_prev = 1'b0;
longint       word_last_time = 0;
int           word_log_written = 0;

// events kept for the directed checks
longint       word_admit_cycles[$];
int           word_admit_descs[$];
longint       word_start_cycles[$];
int           word_start_descs[$];
longint       word_end_cycles[$];
longint       word_dep_cycles[$];
logic [191:0] word_dep_values[$];
longint       word_publish_cycles[$];
logic [191:0] word_publish_h1[$];
logic [191:0] word_publish_model[$];
logic [191:0] word_bias_values[$];
longint       word_bias_cycles[$];
longint       word_irq_cycles[$];
longint       word_last_cycles[$];

// beats offered and refused while counting
bit           word_stall_count = 1'b0;
int           word_stall_cycles = 0;

always @(posedge clk) begin
  if (word_stall_count && s_axis_tvalid === 1'b1 && s_axis_tready !== 1'b1) word_stall_cycles++;
end

// trace monitor
always @(posedge clk) begin
  if (!in_reset && word_fd != 0) word_sample();
  if (in_reset && !word_reset_prev && word_fd != 0) word_mark_reset();
  word_reset_prev = in_reset;
end

// entries as the testbench pops them, so those read before a reset stay with their epoch
function automatic void word_write_log();
  if (log_entries.size() < word_log_written) word_log_written = 0;
  while (word_log_written < log_entries.size()) begin
    $fdisplay(word_fd, "log %h", log_entries[word_log_written]);
    word_log_written++;
  end
endfunction

// TIME starts again from zero after a reset, and the checker starts its models again
function automatic void word_mark_reset();
  word_write_log();
  $fdisplay(word_fd, "reset %0d", word_last_time);
  word_awake = '{0, 0, 0};
  word_admit_prev = '0;
  word_discard_prev = '0;
  word_pend_prev = '0;
  word_irq_prev = 1'b0;
  word_drive_prev = 1'b1;
endfunction

function automatic void word_sample();
  longint now;
  logic [7:0] rising;
  now = longint'(u_dut.reg_time);
  word_last_time = now;
  word_write_log();

  if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) begin
    $fdisplay(word_fd, "beat %0d %h %0d", now, s_axis_tdata, s_axis_tlast);
    if (s_axis_tlast === 1'b1) word_last_cycles.push_back(now);
  end
  if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && pready === 1'b1)
    $fdisplay(word_fd, "apb %0d %h %h %h %0d", now, paddr, pwdata, pstrb, pslverr === 1'b1);
  if (irq === 1'b1 && !word_irq_prev) begin
    $fdisplay(word_fd, "irq %0d", now);
    word_irq_cycles.push_back(now);
  end
  word_irq_prev = (irq === 1'b1);

  if (u_dut.est_rec_valid === 1'b1)
    $fdisplay(word_fd, "rec %0d %0d %h %h %h %h %0d", now, u_dut.est_rec_desc, u_dut.est_rec_tag,
              u_dut.est_rec_pulse, u_dut.est_rec_bias, u_dut.est_rec_kept, u_dut.est_rec_reach);
  if (u_dut.adm_charge_valid === 1'b1)
    $fdisplay(word_fd, "charge %0d %0d %h", now, u_dut.adm_charge_desc, u_dut.adm_charge_bias);
  if (u_dut.pb_start_valid === 1'b1) begin
    $fdisplay(word_fd, "start %0d %0d", now, u_dut.pb_start_desc);
    word_start_cycles.push_back(now);
    word_start_descs.push_back(int'(u_dut.pb_start_desc));
  end
  if (u_dut.pb_end_valid === 1'b1) begin
    $fdisplay(word_fd, "end %0d %0d", now, u_dut.pb_end_desc);
    word_end_cycles.push_back(now);
  end
  if (u_dut.adm_dep_valid === 1'b1) begin
    $fdisplay(word_fd, "dep %0d %h", now, u_dut.adm_dep_pulse);
    word_dep_cycles.push_back(now);
    word_dep_values.push_back(192'(u_dut.adm_dep_pulse));
  end

  rising = u_dut.adm_admit & ~word_admit_prev;
  if (rising != '0) begin
    $fdisplay(word_fd, "admit %0d %h", now, rising);
    for (int d = 0; d < 8; d++) begin
      if (rising[d]) begin
        word_admit_cycles.push_back(now);
        word_admit_descs.push_back(d);
      end
    end
  end
  word_admit_prev = u_dut.adm_admit;
  rising = u_dut.adm_discard & ~word_discard_prev;
  if (rising != '0) $fdisplay(word_fd, "discard %0d %h", now, rising);
  word_discard_prev = u_dut.adm_discard;

  if (u_dut.thm_bias_valid === 1'b1) begin
    $fdisplay(word_fd, "tbias %0d %h", now, u_dut.thm_bias_dep);
    word_bias_values.push_back(192'(u_dut.thm_bias_dep));
    word_bias_cycles.push_back(now);
  end
  if (u_dut.thm_publish === 1'b1) begin
    $fdisplay(word_fd, "pub %0d %h %h %h %h", now, u_dut.thm_model, u_dut.thm_h1, u_dut.thm_h2,
              u_dut.thm_trim);
    word_publish_cycles.push_back(now);
    word_publish_h1.push_back(192'(u_dut.thm_h1));
    word_publish_model.push_back(192'(u_dut.thm_model));
  end
  if (256'(u_dut.thm_pend) !== word_pend_prev) begin
    $fdisplay(word_fd, "pend %0d %h", now, u_dut.thm_pend);
    word_pend_prev = 256'(u_dut.thm_pend);
  end
  if (therm_valid === 1'b1) $fdisplay(word_fd, "therm %0d %0d %h", now, therm_stage, therm_code);
  if ((gen_drive_en[0] === 1'b1) != word_drive_prev) begin
    word_drive_prev = (gen_drive_en[0] === 1'b1);
    $fdisplay(word_fd, "drive %0d %0d", now, word_drive_prev);
  end

  // awake generators per class over the window
  word_awake[0] += $countones(gen_power_en[31:0]);
  word_awake[1] += $countones(gen_power_en[55:32]);
  word_awake[2] += $countones(gen_power_en[63:56]);
  if (now % 64 == 63) begin
    $fdisplay(word_fd, "awake %0d %0d %0d %0d", now / 64, word_awake[0], word_awake[1],
              word_awake[2]);
    word_awake = '{0, 0, 0};
  end
endfunction

function automatic void word_clear_events();
  word_admit_cycles.delete();
  word_admit_descs.delete();
  word_start_cycles.delete();
  word_start_descs.delete();
  word_end_cycles.delete();
  word_dep_cycles.delete();
  word_dep_values.delete();
  word_publish_cycles.delete();
  word_publish_h1.delete();
  word_publish_model.delete();
  word_bias_values.delete();
  word_bias_cycles.delete();
  word_irq_cycles.delete();
  word_last_cycles.delete();
endfunction

// reset, open the trace and let the commit interrupt through
task automatic word_begin(input string name, input int rounding = 0);
  logic [31:0] cap;
  if (word_fd != 0) $fclose(word_fd);
  word_fd = 0;
  clean_start();
  expect_trip = 1'b0;
  void'($value$plusargs("WORD_TRACE_DIR=%s", word_trace_dir));
  void'($system({"mkdir -p ", word_trace_dir}));
  word_path = $sformatf("%s/%s_%0d.txt", word_trace_dir, name, seed);
  reg_read(ADDR_CAP, cap);
  reg_write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_COMMIT_DONE);
  word_clear_events();
  word_awake = '{0, 0, 0};
  word_admit_prev = u_dut.adm_admit;
  word_discard_prev = u_dut.adm_discard;
  word_pend_prev = '0;
  word_irq_prev = 1'b0;
  word_drive_prev = 1'b1;
  word_reset_prev = 1'b0;
  word_log_written = 0;
  word_fd = $fopen(word_path, "w");
  if (word_fd == 0) $fatal(1, "cannot open %s", word_path);
  $fdisplay(word_fd, "test %s", name);
  $fdisplay(word_fd, "cap %h", cap[2:0]);
  $fdisplay(word_fd, "option rounding %0d", rounding);
  $fdisplay(word_fd, "option drive 1");
  $fdisplay(word_fd, "width est_rec_pulse %0d", $bits(u_dut.est_rec_pulse));
  $fdisplay(word_fd, "width est_rec_bias %0d", $bits(u_dut.est_rec_bias));
  $fdisplay(word_fd, "width adm_dep_pulse %0d", $bits(u_dut.adm_dep_pulse));
  $fdisplay(word_fd, "width thm_bias_dep %0d", $bits(u_dut.thm_bias_dep));
  $fdisplay(word_fd, "width thm_model %0d", $bits(u_dut.thm_model));
  $fdisplay(word_fd, "width thm_h1 %0d", $bits(u_dut.thm_h1));
  $fdisplay(word_fd, "width thm_h2 %0d", $bits(u_dut.thm_h2));
  $fdisplay(word_fd, "width thm_trim %0d", $bits(u_dut.thm_trim));
  $fdisplay(word_fd, "width thm_pend %0d", $bits(u_dut.thm_pend));
  $fdisplay(word_fd, "option kept 1");
  $fdisplay(word_fd, "width est_rec_kept %0d", $bits(u_dut.est_rec_kept));
  $fdisplay(word_fd, "width adm_charge_bias %0d", $bits(u_dut.adm_charge_bias));
  start_log_drain(16);
endtask

task automatic word_trace_option(input string name, input int value);
  $fdisplay(word_fd, "option %s %0d", name, value);
endtask

// drain, dump the log and LIFETIME, then run the model comparison
task automatic word_finish(input int limit = 400000, input int settle_windows = 3);
  logic [47:0] value[4];
  int status;
  wait_idle(limit);
  wait_cycles(64 * settle_windows);
  stop_log_drain();
  for (int s = 0; s < 4; s++) read_wide(stage_addr(s, OFS_LIFETIME_LO), value[s]);
  word_write_log();
  $fdisplay(word_fd, "lifetime %h %h %h %h", value[0], value[1], value[2], value[3]);
  $fdisplay(word_fd, "done %0d", longint'(u_dut.reg_time));
  $fclose(word_fd);
  word_fd = 0;
  if (log_lost != 0) fail($sformatf("%0d log entries lost, the trace misses decisions", log_lost));
  status = $system({"python3 dv/model/check_trace.py ", word_path});
  if (status != 0) fail($sformatf("model comparison failed for %s (exit %0d)", word_path, status));
endtask

// commit and time it by the COMMIT_DONE interrupt
task automatic word_commit_request();
  reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
  reg_write(ADDR_CTRL, 32'h3);
endtask

task automatic word_commit(input int limit = 200000);
  word_commit_request();
  word_commit_wait(limit);
endtask

task automatic word_commit_wait(input int limit = 200000);
  int waited;
  waited = 0;
  while (irq !== 1'b1 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (irq !== 1'b1) fail("commit not carried out");
  reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
endtask

task automatic word_wait_phase(input int phase);
  while (int'(u_dut.reg_time % 64) != phase) @(posedge clk);
endtask

// register writes

task automatic word_set_budget(input logic [47:0] budget[4]);
  for (int s = 0; s < 4; s++) set_budget(s, budget[s]);
endtask

task automatic word_set_all_budgets(input logic [47:0] value);
  for (int s = 0; s < 4; s++) set_budget(s, value);
endtask

task automatic word_set_stage_wide(input int stage, input logic [6:0] offset,
                                   input logic [47:0] value);
  reg_write(stage_addr(stage, offset), value[31:0]);
  reg_write(stage_addr(stage, offset + 7'h4), {16'd0, value[47:32]});
endtask

task automatic word_set_thermal(input int stage, input logic [31:0] c1, input logic [31:0] c2);
  reg_write(stage_addr(stage, OFS_C1), c1);
  reg_write(stage_addr(stage, OFS_C2), c2);
endtask

task automatic word_set_trim(input int stage, input logic [15:0] base, input logic [31:0] gain,
                             input logic [5:0] shift, input logic [47:0] limit);
  reg_write(stage_addr(stage, OFS_TRIM_BASE), {16'd0, base});
  reg_write(stage_addr(stage, OFS_TRIM_GAIN), gain);
  reg_write(stage_addr(stage, OFS_TRIM_SHIFT), {26'd0, shift});
  word_set_stage_wide(stage, OFS_TRIM_LIMIT_LO, limit);
endtask

task automatic word_set_shifts(input int s0, input int s1, input int s2, input int s3);
  logic [5:0] shifts[4];
  shifts = '{6'(s0), 6'(s1), 6'(s2), 6'(s3)};
  set_shift(shifts);
endtask

// expected energies, written from the energy estimate formulas

function automatic logic [47:0] word_pulse_energy(input int stage, input word_pulse_t pulse);
  logic [127:0] size;
  logic [15:0] amp;
  amp = pulse.amp[15:0];
  size = amp[15] ? 128'(17'h10000 - {1'b0, amp}) : 128'(amp);
  size = size * size * 128'(pulse.dur[15:0]) * 128'(mpc_ref_pkg::coef[stage][pulse.channel]);
  return mpc_ref_pkg::sat48(mpc_ref_pkg::rne(size, int'(mpc_ref_pkg::shift[stage])));
endfunction

function automatic logic [47:0] word_layer_energy(input int stage, input word_pulse_t pulses[$]);
  logic [47:0] total;
  total = '0;
  foreach (pulses[i]) total = mpc_ref_pkg::add48(total, word_pulse_energy(stage, pulses[i]));
  return total;
endfunction

function automatic logic [47:0] word_layer_bias(input int stage, input word_pulse_t pulses[$],
                                                input int length);
  bit used[64];
  int count[3];
  int n;
  logic [127:0] span;
  logic [127:0] power;
  foreach (used[c]) used[c] = 1'b0;
  foreach (pulses[i]) used[pulses[i].channel] = 1'b1;
  count = '{0, 0, 0};
  foreach (used[c]) if (used[c]) count[mpc_ref_pkg::class_of(c)]++;
  n = count[0] + count[1] + count[2];
  if (n == 0) return '0;
  span = 128'(length) + 128'(mpc_ref_pkg::lead) + 128'(32 * ((n + 3) / 4) + 32 + 10);
  power = '0;
  for (int k = 0; k < 3; k++) power += 128'(count[k]) * 128'(mpc_ref_pkg::bias_power[stage][k]);
  if (power == 0) return '0;
  return mpc_ref_pkg::sat48(((power * span + 128'd255) >> 8) + span / 64 + 128'd2);
endfunction

// GK of a layer behind a previous layer of the stream with the given pulses and length
function automatic logic [47:0] word_layer_kept(input int stage, input word_pulse_t pulses[$],
                                                input int length, input word_pulse_t earlier[$],
                                                input int earlier_length);
  bit used[64];
  bit shared[64];
  int kept[3];
  int fresh[3];
  logic [127:0] wake;
  logic [127:0] gap;
  logic [127:0] kept_span;
  logic [127:0] fresh_span;
  logic [127:0] kept_power;
  logic [127:0] fresh_power;
  foreach (used[c]) begin
    used[c] = 1'b0;
    shared[c] = 1'b0;
  end
  foreach (pulses[i]) used[pulses[i].channel] = 1'b1;
  if (earlier_length >= 24) foreach (earlier[i]) shared[earlier[i].channel] = 1'b1;
  kept = '{0, 0, 0};
  fresh = '{0, 0, 0};
  foreach (used[c]) begin
    if (used[c] && shared[c]) kept[mpc_ref_pkg::class_of(c)]++;
    else if (used[c]) fresh[mpc_ref_pkg::class_of(c)]++;
  end
  if (kept[0] + kept[1] + kept[2] + fresh[0] + fresh[1] + fresh[2] == 0) return '0;

  wake = 128'(mpc_ref_pkg::lead) + 128'(32 * ((fresh[0] + fresh[1] + fresh[2] + 3) / 4) + 32);
  gap = wake + 24 > 128'(earlier_length) ? wake + 24 - 128'(earlier_length) : '0;
  if (gap > wake) gap = wake;
  kept_span = 128'(length) + 128'd10 + gap;
  fresh_span = 128'(length) + wake + 128'd10;
  kept_power = '0;
  fresh_power = '0;
  for (int k = 0; k < 3; k++) begin
    kept_power += 128'(kept[k]) * 128'(mpc_ref_pkg::bias_power[stage][k]);
    fresh_power += 128'(fresh[k]) * 128'(mpc_ref_pkg::bias_power[stage][k]);
  end
  if (kept_power + fresh_power == 0) return '0;
  return mpc_ref_pkg::sat48(((kept_power * kept_span + fresh_power * fresh_span + 128'd255) >> 8) +
                            fresh_span / 64 + 128'd2);
endfunction

// pulses [first, upto) of a layer, with the header when first is 0
task automatic word_push_layer(input int tag, input int length, input word_pulse_t pulses[$],
                               input int first = 0, input int upto = -1);
  if (upto < 0) upto = pulses.size();
  if (first == 0) u_src.push(beat_layer(tag, length), pulses.size() == 0);
  for (int i = first; i < upto; i++)
    u_src.push(beat_pulse(pulses[i].channel, i % 256, pulses[i].amp, pulses[i].dur,
                          pulses[i].offset), i == pulses.size() - 1);
endtask

function automatic word_pulse_t word_pulse(input int channel, input int amp, input int dur,
                                           input int offset);
  word_pulse_t pulse;
  pulse.channel = channel;
  pulse.amp = amp;
  pulse.dur = dur;
  pulse.offset = offset;
  return pulse;
endfunction

// a small layer on the given channels, one pulse each at offsets 0, 1, ...
function automatic void word_make_layer(ref word_pulse_t pulses[$], input int channels[$],
                                        input int dur = 4);
  pulses.delete();
  foreach (channels[i])
    pulses.push_back(word_pulse(channels[i], 1000 + int'($urandom % 30000), dur, i));
endfunction

// zero heat decay, bias and trim, so M + D + O is the sum of admitted pulse energy and of the
// bias estimates not yet released
task automatic word_quiet_setup(input int channels[$], input int defer_max = 0);
  for (int s = 0; s < 4; s++) begin
    foreach (channels[i]) set_coef(s, channels[i], 18'(1 + $urandom % 200000));
    for (int k = 0; k < 3; k++) set_bias(s, k, 16'd0);
    word_set_thermal(s, 32'd0, 32'd0);
  end
  word_set_shifts(24, 26, 28, 30);
  reg_write(ADDR_DEFER_MAX, defer_max);
  word_commit();
endtask

task automatic word_wait_admits(input int count, input int limit = 20000);
  longint start;
  start = cycle;
  while (word_admit_cycles.size() < count && cycle - start < limit) @(posedge clk);
  if (word_admit_cycles.size() < count)
    fail($sformatf("only %0d admits, expected %0d", word_admit_cycles.size(), count));
endtask

// the bias left of ended layers leaves O with the second bias_w after their descriptors are
// freed, so wait for two once the block is idle
task automatic word_wait_owed_clear();
  longint from;
  int seen;
  from = longint'(u_dut.reg_time) + 2;
  seen = 0;
  while (seen < 2) begin
    @(posedge clk);
    if (u_dut.thm_bias_valid === 1'b1 && longint'(u_dut.reg_time) > from) seen++;
  end
  wait_cycles(4);
endtask

function automatic logic [47:0] word_stage(input logic [255:0] value, input int width,
                                           input int stage);
  return 48'((value >> (stage * (width / 4))) & ((256'd1 << (width / 4)) - 1));
endfunction

// once every layer has ended and two more windows have closed, M + D stays within the budgets
task automatic word_check_settled(input logic [47:0] budget[4], input int windows = 2);
  int closes;
  bit over[4];
  wait_idle();
  closes = 0;
  while (closes < 2) begin
    @(posedge clk);
    if (u_dut.reg_time % 64 == 0) closes++;
  end
  over = '{default: 1'b0};
  repeat (64 * windows) begin
    @(posedge clk);
    for (int s = 0; s < 4; s++) begin
      logic [48:0] total;
      total = 49'(word_stage(256'(u_dut.thm_model), $bits(u_dut.thm_model), s)) +
              49'(word_stage(256'(u_dut.thm_pend), $bits(u_dut.thm_pend), s));
      if (total > 49'(budget[s]) && !over[s]) begin
        over[s] = 1'b1;
        fail($sformatf("stage %0d: M + D = %0d over BUDGET %0d after every layer ended", s, total,
                       budget[s]));
      end
    end
  end
endtask

task automatic word_check_counters(input int admitted, input int deferred, input int aborted);
  logic [31:0] value;
  reg_read(ADDR_CNT_ADMITTED, value);
  check_value("ADMITTED", value, admitted);
  reg_read(ADDR_CNT_DEFERRED, value);
  check_value("DEFERRED", value, deferred);
  reg_read(ADDR_CNT_ABORTED, value);
  check_value("ABORTED", value, aborted);
endtask

// abort and defer masks in log order
function automatic void word_log_masks(input logic [3:0] kind, ref logic [3:0] masks[$]);
  masks.delete();
  foreach (log_entries[i])
    if (entry_kind(log_entries[i]) == kind && (kind != LOG_KIND_ABORT ||
                                              entry_cause(log_entries[i]) == CAUSE_BUDGET))
      masks.push_back(log_entries[i][LOG_STAGES_LSB+:4]);
endfunction
