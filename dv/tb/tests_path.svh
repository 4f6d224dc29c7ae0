// stream shapes

task automatic push_grid_layer(input int tag, input int length, input int count,
                               input int pool[$], input int per_offset = 4, input int step = 1);
  u_src.push(beat_layer(tag, length), count == 0);
  for (int i = 0; i < count; i++) begin
    int offset;
    offset = (i / per_offset) * step;
    u_src.push(beat_pulse(pool[i%pool.size()], $urandom % 256, $urandom, step, offset),
               i == count - 1);
  end
endtask

function automatic void pick_channels(ref int pool[$], input int count);
  pool.delete();
  while (pool.size() < count) begin
    int channel;
    bit taken;
    channel = $urandom % 64;
    taken = 1'b0;
    foreach (pool[i]) if (pool[i] == channel) taken = 1'b1;
    if (!taken) pool.push_back(channel);
  end
endfunction

// random coefficients, shifts and biases, committed before traffic
task automatic setup_energy();
  logic [5:0] shifts[4];
  for (int s = 0; s < 4; s++) begin
    for (int c = 0; c < 64; c++) set_coef(s, c, 18'($urandom));
    for (int k = 0; k < 3; k++) set_bias(s, k, 16'($urandom % 4096));
    shifts[s] = 6'(20 + $urandom % 8);
    reg_write(stage_addr(s, OFS_C1), 32'h2000_0000);
  end
  set_shift(shifts);
  commit();
endtask

task automatic wait_for_starts(input int count, input int limit = 20000);
  longint begin_cycle;
  begin_cycle = cycle;
  while (starts_seen.size() < count && cycle - begin_cycle < limit) @(posedge clk);
  if (starts_seen.size() < count) fail($sformatf("only %0d layers started", starts_seen.size()));
endtask

// timing rule

task automatic test_smoke();
  int pool[$];
  clean_start();
  start_log_drain();
  pool = '{0, 1, 40, 60};
  push_shot(1);
  push_random_layer(1, 20, 4, pool);
  push_empty_layer(2, 5);
  push_random_layer(3, 30, 8, pool);
  finish_path();
endtask

task automatic test_back_to_back();
  int pool[$];
  clean_start();
  start_log_drain();
  setup_energy();
  pool = '{3, 17, 34, 58};
  expect_back_to_back = 1'b1;
  push_shot(7);
  for (int tag = 1; tag <= 16; tag++) push_grid_layer(tag, 60 + $urandom % 40, 16, pool, 4, 2);
  finish_path();
endtask

task automatic test_four_per_offset();
  int pool[$];
  clean_start();
  start_log_drain();
  pool = '{0, 9, 33, 57, 1, 10, 34, 56};
  push_shot(2);
  push_grid_layer(1, 64, 48, pool, 4, 1);
  push_grid_layer(2, 20, 4, pool, 4, 1);
  finish_path();
endtask

task automatic test_pulses_256();
  int pool[$];
  clean_start();
  start_log_drain();
  setup_energy();
  pool = '{5, 6, 7, 8};
  push_shot(3);
  push_grid_layer(1, 300, 256, pool, 4, 1);
  push_grid_layer(2, 256, 256, pool, 4, 1);
  push_grid_layer(3, 50, 8, pool, 4, 1);
  finish_path();
endtask

task automatic test_empty_layer();
  int pool[$];
  clean_start();
  start_log_drain();
  pool = '{12, 40};
  push_shot(4);
  push_grid_layer(1, 30, 4, pool, 2, 4);
  push_empty_layer(2, 50);
  push_grid_layer(3, 30, 4, pool, 2, 4);
  finish_path();
  if (starts_seen.size() == 3 && starts_seen[2].cycle < starts_seen[0].cycle + 80)
    fail("the empty layer did not delay the next layer by its length");
endtask

task automatic test_empty_layers();
  int pool[$];
  clean_start();
  start_log_drain();
  pool = '{20, 21};
  push_shot(5);
  push_grid_layer(1, 10, 2, pool, 2, 1);
  push_empty_layer(2, 1);
  push_empty_layer(3, 3);
  push_empty_layer(4, 17);
  push_empty_layer(5, 1);
  push_grid_layer(6, 10, 2, pool, 2, 1);
  push_shot(6);
  push_empty_layer(7, 2);
  push_empty_layer(8, 2);
  finish_path();
endtask

task automatic test_layers_40x32();
  int pool[$];
  clean_start();
  start_log_drain();
  setup_energy();
  pool = '{0, 1, 2, 3};
  expect_back_to_back = 1'b1;
  push_shot(9);
  for (int tag = 1; tag <= 24; tag++) push_grid_layer(tag, 40, 32, pool, 4, 4);
  finish_path();
endtask

// format errors

task automatic push_format_case(input string which, input int pool[$]);
  case (which)
    "format_offset_back": begin
      u_src.push(beat_layer(2, 30), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 1, 5), 1'b0);
      u_src.push(beat_pulse(pool[1], 1, 100, 1, 3), 1'b1);
    end
    "format_five_per_offset": begin
      u_src.push(beat_layer(2, 30), 1'b0);
      for (int i = 0; i < 5; i++) u_src.push(beat_pulse(pool[i], 1, 100, 1, 4), i == 4);
    end
    "format_duration_zero": begin
      u_src.push(beat_layer(2, 30), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 2, 0), 1'b0);
      u_src.push(beat_pulse(pool[1], 1, 100, 0, 1), 1'b1);
    end
    "format_past_length": begin
      u_src.push(beat_layer(2, 10), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 5, 5), 1'b0);
      u_src.push(beat_pulse(pool[1], 1, 100, 6, 5), 1'b1);
    end
    "format_channel_overlap": begin
      u_src.push(beat_layer(2, 30), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 5, 0), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 2, 4), 1'b1);
    end
    "format_length_zero": u_src.push(beat_layer(2, 0), 1'b1);
    "format_layer_reserved": u_src.push(beat_layer(2, 10) | 64'h0000_0100_0000_0000, 1'b1);
    "format_header_in_layer": begin
      u_src.push(beat_layer(2, 30), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 1, 0), 1'b0);
      u_src.push(beat_layer(3, 10), 1'b1);
    end
    "format_shot_in_layer": begin
      u_src.push(beat_layer(2, 30), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 1, 0), 1'b0);
      u_src.push(beat_shot(11), 1'b0);
    end
    "format_pulse_outside": u_src.push(beat_pulse(pool[0], 1, 100, 1, 0), 1'b1);
    "format_reserved_kind": u_src.push(64'hC000_0000_0000_0001, 1'b0);
    "format_shot_reserved": u_src.push(beat_shot(11) | 64'h0000_0000_0010_0000, 1'b0);
    "format_shot_last": u_src.push(beat_shot(11), 1'b1);
    "format_pulse_257": begin
      u_src.push(beat_layer(2, 400), 1'b0);
      for (int i = 0; i < 257; i++)
        u_src.push(beat_pulse(pool[i%4], i % 256, 1000 + i, 1, i / 4), i == 256);
    end
    default: fail($sformatf("no format case %s", which));
  endcase
endtask

task automatic test_format(input string which);
  int pool[$];
  clean_start();
  start_log_drain();
  setup_energy();
  pool = '{4, 36, 50, 60, 61};
  if (which == "format_layer_first") begin
    push_grid_layer(1, 20, 4, pool);
  end else begin
    push_shot(10);
    push_grid_layer(1, 20, 4, pool);
    push_format_case(which, pool);
  end
  push_grid_layer(5, 20, 4, pool);
  push_shot(12);
  push_grid_layer(6, 20, 4, pool);
  push_grid_layer(7, 10, 2, pool);
  finish_path();
  if (mpc_ref_pkg::format_errors.size() != 1)
    fail($sformatf("case %s made %0d format errors in the reference", which,
                   mpc_ref_pkg::format_errors.size()));
endtask

// aborts through the budget

// the cheap channels carry energy on stage 1, whose budget stays open, so the record of a layer
// that the abort cuts shows which of its pulses were written
task automatic setup_abort_budget(input int cheap[$]);
  set_coef(0, 0, 18'h3FFFF);
  foreach (cheap[i]) set_coef(1, cheap[i], 18'd1);
  reg_write(ADDR_DEFER_MAX, 32'd1);
  reg_write(ADDR_COOLDOWN, 32'd16);
  set_budget(0, 48'd100000);
  commit();
endtask

task automatic test_abort_next_layer(input bit next_shot);
  int cheap[$];
  int costly[$];
  int headers;
  int layer;
  logic [31:0] counter;
  clean_start();
  start_log_drain();
  cheap = '{1, 2, 3, 4};
  costly = '{0};
  setup_abort_budget(cheap);
  expect_all_admitted = 1'b0;
  expect_budget_abort(20, 2);
  push_shot(20);
  push_grid_layer(1, 30, 8, cheap);
  push_grid_layer(2, 30, 4, costly, 1, 4);
  wait_stream_drained();

  // headers at full rate, pulses of layer 3 slowly, so the abort meets layer 3 in every seed
  headers = u_src.accepted_cycle.size() + (next_shot ? 2 : 1);
  if (next_shot) push_shot(21);
  push_grid_layer(3, 300, 200, cheap);
  push_grid_layer(4, 30, 8, cheap);
  while (u_src.accepted_cycle.size() < headers) @(posedge clk);
  u_src.gap_percent = 90;
  wait_stream_drained();
  u_src.gap_percent = 0;
  push_shot(22);
  push_grid_layer(5, 30, 8, cheap);
  finish_path();
  reg_read(ADDR_CNT_ABORTED, counter);
  check_value("ABORTED", counter, 1);

  // the abort is decided up to four cycles before the stamp of its entry, and layer 3 must be
  // open across that span: the abort cuts it in the same shot, and it plays in the next shot
  layer = find_layer(next_shot ? 16'd21 : 16'd20, 16'd3);
  if (layer < 0) fail("layer 3 took no descriptor");
  foreach (log_entries[i]) begin
    if (layer >= 0 && entry_kind(log_entries[i]) == LOG_KIND_ABORT &&
        entry_cause(log_entries[i]) == CAUSE_BUDGET) begin
      ref_layer_t item;
      longint stamp;
      bit missed;
      item = mpc_ref_pkg::layers[layer];
      stamp = longint'(log_entries[i][47:0]) + reset_end_cycle;
      missed = item.header_cycle >= stamp - 4;
      if (next_shot) missed |= item.state != LAYER_CLOSED || item.close_cycle <= stamp;
      else missed |= item.state != LAYER_CUT;
      if (missed)
        fail($sformatf("abort decided in cycles %0d to %0d missed layer 3 (%s, cycles %0d to %0d)",
                       stamp - 4, stamp, item.state.name(), item.header_cycle, item.close_cycle));
    end
  end
endtask

// flush, enable and commit

task automatic test_flush_mid_layer();
  int pool[$];
  logic [31:0] counter;
  clean_start();
  start_log_drain();
  expect_all_admitted = 1'b0;
  check_lifetime = 1'b0;
  pool = '{8, 9, 10, 11};
  push_shot(30);
  push_grid_layer(1, 300, 16, pool, 4, 16);
  push_grid_layer(2, 40, 8, pool);
  wait_stream_drained();
  u_src.gap_percent = 80;
  push_grid_layer(3, 200, 100, pool);
  wait_for_starts(1);
  wait_cycles(20 + $urandom % 100);
  flush_schedule();
  wait_stream_drained();
  u_src.gap_percent = 0;
  push_shot(31);
  push_grid_layer(4, 30, 8, pool);
  finish_path();
  reg_read(ADDR_CNT_ABORTED, counter);
  check_value("ABORTED after a flush", counter, 1);
  if (starts_seen.size() != 2) fail($sformatf("%0d layers started, expected 2", starts_seen.size()));
endtask

task automatic test_enable_low();
  int pool[$];
  int accepted;
  logic [31:0] value;
  clean_start();
  start_log_drain();
  pool = '{16, 17};
  push_shot(40);
  push_grid_layer(1, 400, 8, pool, 2, 40);
  push_grid_layer(2, 100, 4, pool, 2, 10);
  wait_stream_drained();
  set_enable(1'b0);
  accepted = u_src.accepted_data.size();
  push_grid_layer(3, 30, 4, pool);
  wait_cycles(2);
  repeat (300) begin
    @(posedge clk);
    if (s_axis_tready === 1'b1) fail("tready high with ENABLE low");
  end
  if (u_src.accepted_data.size() != accepted)
    fail($sformatf("%0d beats accepted with ENABLE low", u_src.accepted_data.size() - accepted));
  wait_for_starts(2, 2000);
  reg_read(ADDR_CTRL, value);
  check_value("CTRL with ENABLE low", value, 0);
  set_enable(1'b1);
  finish_path();
endtask

always @(posedge clk) begin
  if (in_reset && cycle >= 2 && s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1)
    fail("beat accepted during reset");
  if (in_reset && cycle >= 2 && psel === 1'b1 && penable === 1'b1 && pready === 1'b1)
    fail("APB transfer completed during reset");
end

task automatic test_commit_mid_layer();
  int pool[$];
  int costly[$];
  logic [31:0] status;
  logic [5:0] shifts[4];
  longint last_beat;
  clean_start();
  start_log_drain();
  set_coef(0, 0, 18'h3FFFF);
  set_coef(0, 1, 18'h3FFFF);
  shifts = '{30, 0, 0, 0};
  set_shift(shifts);
  reg_write(stage_addr(0, OFS_C1), 32'hFFFF_FFFF);
  reg_write(ADDR_DEFER_MAX, 32'd0);
  commit();
  expect_all_admitted = 1'b0;
  pool = '{1, 2};
  costly = '{0, 1};
  push_shot(50);
  u_src.gap_percent = 85;
  push_grid_layer(1, 200, 40, costly, 2, 4);

  // the budget reaches the arriving layer's decision, the coefficients only the next layer
  while (u_src.accepted_data.size() < 12) @(posedge clk);
  set_coef(0, 0, 18'd1);
  set_coef(0, 1, 18'd1);
  set_budget(0, 48'd1000);
  reg_write(ADDR_CTRL, 32'h3);
  expect_budget_abort(50, 1);
  wait_cycles(30);
  reg_read(ADDR_STATUS, status);
  if (!status[STATUS_COMMIT_PENDING]) fail("commit carried out while the layer arrives");
  wait_stream_drained();
  last_beat = longint'(u_src.accepted_cycle[u_src.accepted_cycle.size()-1]);
  do reg_read(ADDR_STATUS, status); while (status[STATUS_COMMIT_PENDING] && cycle < last_beat + 100);
  if (cycle > last_beat + 24 + 8)
    fail($sformatf("commit carried out %0d cycles after the layer's last beat", cycle - last_beat));
  u_src.gap_percent = 0;
  push_shot(51);
  push_grid_layer(2, 200, 40, costly, 2, 4);
  wait_idle();
  wait_cycles(300);
  push_shot(52);
  push_grid_layer(3, 20, 2, pool, 2, 1);
  finish_path();
  begin
    logic [31:0] counter;
    reg_read(ADDR_CNT_ABORTED, counter);
    check_value("ABORTED under the new budget", counter, 1);
  end
  if (starts_seen.size() != 2) fail($sformatf("%0d layers started, expected 2", starts_seen.size()));
endtask

// reset

task automatic test_reset_traffic();
  int pool[$];
  logic [31:0] data;
  bit err;
  longint apb_done;
  clean_start();
  start_log_drain();
  pool = '{0, 1, 2, 3, 4, 5};
  push_shot(60);
  for (int tag = 1; tag <= 6; tag++) push_random_layer(tag, 50, 12, pool);
  wait_cycles(100 + $urandom % 300);

  // reset at a random phase, traffic still queued in the source
  log_drain_enable = 1'b0;
  wait (log_drain_busy == 1'b0);
  #($urandom % 2000 * 1ps);
  rst_n = 1'b0;
  wait_cycles(3);
  @(negedge clk);
  rst_n = 1'b1;
  clear_observations();
  push_shot(61);
  push_grid_layer(10, 30, 4, pool);
  u_apb.apb_read(ADDR_ID, data, err);
  apb_done = u_apb.last_done_cycle;
  check_value("ID after reset", data, ID_VALUE);
  if (err) fail("pslverr on ID after reset");
  if (u_apb.last_start_cycle != reset_end_cycle - 2)
    fail($sformatf("APB setup in cycle %0d, reset ended in %0d", u_apb.last_start_cycle, reset_end_cycle));
  if (apb_done < reset_end_cycle || apb_done > reset_end_cycle + 1)
    fail($sformatf("first APB transfer done in cycle %0d, reset ended in %0d", apb_done, reset_end_cycle));
  wait (u_src.accepted_cycle.size() > 0);
  if (u_src.accepted_cycle[0] < reset_end_cycle || u_src.accepted_cycle[0] > reset_end_cycle + 2)
    fail($sformatf("first beat accepted in cycle %0d, reset ended in %0d", u_src.accepted_cycle[0], reset_end_cycle));
  start_log_drain();
  finish_path();
endtask

task automatic test_wake_reset();
  int pool[$];
  longint wakes_before;
  clean_start();
  start_log_drain();
  pick_channels(pool, 12);
  push_shot(70);
  push_grid_layer(1, 60, 12, pool, 4, 4);
  while (u_gen.wake_count < 3) @(posedge clk);
  wait_cycles($urandom % 10);
  log_drain_enable = 1'b0;
  reset_dut();
  clear_observations();
  wakes_before = u_gen.wake_count;
  push_shot(71);
  push_grid_layer(2, 60, 12, pool, 4, 4);
  wait_cycles(40);
  if (u_gen.wake_count != wakes_before) fail("wake within 32 cycles of the reset");
  start_log_drain();
  finish_path();
endtask

// registers

typedef struct {
  logic [11:0] addr;
  logic [31:0] reset;
  logic [31:0] writable;
} register_t;

function automatic void register_map(ref register_t map[$]);
  map.delete();
  map.push_back('{ADDR_ID, ID_VALUE, 0});
  map.push_back('{ADDR_CAP, 32'h7, 0});
  map.push_back('{ADDR_VERSION, 32'h0001_0000, 0});
  map.push_back('{ADDR_IRQ_STATUS, 0, 0});
  map.push_back('{ADDR_IRQ_ENABLE, 0, 32'hFF});
  map.push_back('{ADDR_TRIP_STATUS, 0, 0});
  for (int s = 0; s < 4; s++) map.push_back('{ADDR_THERM_LIMIT0 + 12'(4 * s), 32'hFFFF, 32'hFFFF});
  map.push_back('{ADDR_LEAD, 64, 32'hFFFF});
  map.push_back('{ADDR_COOLDOWN, 256, 32'hFFFF});
  map.push_back('{ADDR_DEFER_MAX, 4, 32'hFF});
  map.push_back('{ADDR_SHIFT, 0, 32'h3F3F_3F3F});
  map.push_back('{ADDR_LOG_STATUS, 0, 0});
  for (int i = 0; i < 4; i++) map.push_back('{ADDR_LOG_DATA0 + 12'(4 * i), 0, 0});
  map.push_back('{ADDR_TIME_HI, 0, 0});
  for (int s = 0; s < 4; s++) begin
    map.push_back('{stage_addr(s, OFS_BUDGET_LO), 32'hFFFF_FFFF, 32'hFFFF_FFFF});
    map.push_back('{stage_addr(s, OFS_BUDGET_HI), 32'hFFFF, 32'hFFFF});
    map.push_back('{stage_addr(s, OFS_C1), 0, 32'hFFFF_FFFF});
    map.push_back('{stage_addr(s, OFS_C2), 0, s >= 2 ? 32'hFFFF_FFFF : 32'h0});
    map.push_back('{stage_addr(s, OFS_BIAS_XY), 0, 32'hFFFF});
    map.push_back('{stage_addr(s, OFS_BIAS_FLUX), 0, 32'hFFFF});
    map.push_back('{stage_addr(s, OFS_BIAS_RO), 0, 32'hFFFF});
    map.push_back('{stage_addr(s, OFS_TRIM_BASE), 0, 32'hFFFF});
    map.push_back('{stage_addr(s, OFS_TRIM_GAIN), 0, 32'hFFFF_FFFF});
    map.push_back('{stage_addr(s, OFS_TRIM_SHIFT), 0, 32'h3F});
    map.push_back('{stage_addr(s, OFS_TRIM_LIMIT_LO), 0, 32'hFFFF_FFFF});
    map.push_back('{stage_addr(s, OFS_TRIM_LIMIT_HI), 0, 32'hFFFF});
    for (int k = 0; k < 10; k++) map.push_back('{stage_addr(s, OFS_MODEL_LO + 7'(4 * k)), 0, 0});
  end
  for (int s = 0; s < 4; s++)
    for (int c = 0; c < 64; c += 9) map.push_back('{ADDR_COEF_BASE + 12'(4 * (64 * s + c)), 0, 32'h3FFFF});
endfunction

task automatic test_registers();
  register_t map[$];
  clean_start();
  register_map(map);

  // reset values and fixed registers
  reg_check(ADDR_CTRL, 32'h1);
  reg_check(ADDR_STATUS, 32'h8);
  reg_check(ADDR_TRIP_CTRL, 32'h7);
  for (int c = 0; c < 4; c++) reg_check(ADDR_CNT_ADMITTED + 12'(4 * c), 0);
  reg_check(ADDR_CNT_FORMAT, 0);
  reg_check(ADDR_CNT_TRIP, 0);
  foreach (map[i]) reg_check(map[i].addr, map[i].reset);

  // write all ones, then zero, through every register
  foreach (map[i]) begin
    reg_write(map[i].addr, 32'hFFFF_FFFF);
    reg_check(map[i].addr, map[i].writable != 0 ? map[i].writable : map[i].reset,
              map[i].addr == ADDR_IRQ_STATUS ? 32'h0 : 32'hFFFF_FFFF);
    if (u_apb.last_err) fail($sformatf("pslverr on mapped 0x%03h", map[i].addr));
    if (map[i].writable != 0) begin
      reg_write(map[i].addr, 32'h0);
      reg_check(map[i].addr, 32'h0);
    end
  end
  reg_check(ADDR_ID, ID_VALUE);
  reg_check(ADDR_VERSION, 32'h0001_0000);
  reg_write(ADDR_LOG_POP, 32'h0);
  if (u_apb.last_err) fail("pslverr on LOG_POP");

  // flush reads zero, clear reads zero
  reg_write(ADDR_CTRL, 32'h5);
  reg_check(ADDR_CTRL, 32'h1);
  reg_write(ADDR_TRIP_CTRL, 32'h10F);
  reg_check(ADDR_TRIP_CTRL, 32'hF);
  reg_write(ADDR_TRIP_CTRL, 32'h7);
endtask

task automatic test_unmapped();
  logic [11:0] holes[$];
  logic [31:0] data;
  bit err;
  clean_start();
  holes = '{12'h058, 12'h05C, 12'h068, 12'h06C, 12'h08C, 12'h0FC, 12'h158, 12'h17C,
            12'h2D8, 12'h300, 12'h3FC, 12'h800, 12'hFFC};
  foreach (holes[i]) begin
    reg_write(holes[i], 32'hFFFF_FFFF);
    if (!u_apb.last_err) fail($sformatf("no pslverr writing 0x%03h", holes[i]));
    u_apb.apb_read(holes[i], data, err);
    if (!err) fail($sformatf("no pslverr reading 0x%03h", holes[i]));
    check_value($sformatf("read of unmapped 0x%03h", holes[i]), data, 0);
  end

  // aliases of low address bits must not reach a register
  reg_write(ADDR_LEAD | 12'h1, 32'h55);
  reg_check(ADDR_LEAD, 32'h55);
  reg_check(ADDR_CTRL, 32'h1);
  reg_check(ADDR_STATUS, 32'h8);
endtask

task automatic test_pstrb();
  clean_start();
  reg_write(stage_addr(1, OFS_C1), 32'h1122_3344);
  reg_write(stage_addr(1, OFS_C1), 32'hAABB_CCDD, 4'b0101);
  reg_check(stage_addr(1, OFS_C1), 32'h11BB_33DD);
  reg_write(stage_addr(1, OFS_C1), 32'h0000_0000, 4'b1000);
  reg_check(stage_addr(1, OFS_C1), 32'h00BB_33DD);
  reg_write(stage_addr(1, OFS_C1), 32'hFFFF_FFFF, 4'b0000);
  reg_check(stage_addr(1, OFS_C1), 32'h00BB_33DD);
  reg_write(ADDR_LEAD, 32'h0000_1234, 4'b0010);
  reg_check(ADDR_LEAD, 32'h1240);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF, 4'b1110);
  reg_check(ADDR_IRQ_ENABLE, 32'h0);
endtask

// one shot error at a time, so FORMAT counts each
task automatic make_format_errors(input int count, input int first_shot = 100);
  for (int i = 0; i < count; i++) begin
    u_src.push(beat_pulse(0, 0, 0, 1, 0), 1'b1);
    push_shot(first_shot + i);
  end
  wait_stream_drained();
  wait_cycles(8);
endtask

task automatic test_counters_irq();
  logic [31:0] data;
  clean_start();
  make_format_errors(3);
  reg_check(ADDR_CNT_FORMAT, 3);
  reg_check(ADDR_IRQ_STATUS, 32'h30, 32'h30);
  if (irq !== 1'b0) fail("irq with IRQ_ENABLE clear");

  // enable, clear and write-one-to-clear
  reg_write(ADDR_IRQ_ENABLE, 32'h10);
  wait_cycles(2);
  if (irq !== 1'b1) fail("irq low with FORMAT set and enabled");
  reg_write(ADDR_IRQ_STATUS, 32'h0);
  reg_check(ADDR_IRQ_STATUS, 32'h30, 32'h30);
  reg_write(ADDR_IRQ_STATUS, 32'h10);
  reg_check(ADDR_IRQ_STATUS, 32'h20, 32'h30);
  wait_cycles(2);
  if (irq !== 1'b0) fail("irq high after FORMAT cleared");
  reg_write(ADDR_IRQ_ENABLE, 32'h20);
  wait_cycles(2);
  if (irq !== 1'b1) fail("irq low with LOG set and enabled");
  reg_write(ADDR_IRQ_STATUS, 32'hFF);
  reg_check(ADDR_IRQ_STATUS, 32'h0, 32'h30);
  wait_cycles(2);
  if (irq !== 1'b0) fail("irq high after clearing every bit");

  // counters clear on any write
  reg_write(ADDR_CNT_FORMAT, 32'h1234_5678);
  reg_check(ADDR_CNT_FORMAT, 0);
  make_format_errors(2, 200);
  reg_check(ADDR_CNT_FORMAT, 2);
  for (int c = 0; c < 6; c++) begin
    reg_write(ADDR_CNT_ADMITTED + 12'(4 * c), 32'h0);
    reg_check(ADDR_CNT_ADMITTED + 12'(4 * c), 0);
  end

  // commit done
  reg_write(ADDR_IRQ_ENABLE, 32'h80);
  commit();
  reg_check(ADDR_IRQ_STATUS, 32'h80, 32'h80);
  if (irq !== 1'b1) fail("irq low with COMMIT_DONE set and enabled");
endtask

task automatic test_hold_registers();
  logic [31:0] data;
  logic [47:0] value;
  logic [5:0] shifts[4];
  clean_start();
  start_log_drain();
  set_coef(0, 0, 18'h3FFFF);
  shifts = '{0, 0, 0, 0};
  set_shift(shifts);
  commit();
  push_shot(80);
  u_src.push(beat_layer(1, 20), 1'b0);
  u_src.push(beat_pulse(0, 0, 16'h8000, 16, 0), 1'b1);
  finish_path();

  // a LIFETIME_LO read captures its upper bits for every _HI register
  read_wide(stage_addr(0, OFS_LIFETIME_LO), value);
  check_value("LIFETIME[0]", value, mpc_ref_pkg::lifetime[0]);
  reg_read(stage_addr(0, OFS_LIFETIME_LO), data);
  reg_check(ADDR_TIME_HI, {16'd0, mpc_ref_pkg::lifetime[0][47:32]});
  reg_check(stage_addr(2, OFS_MODEL_HI), {16'd0, mpc_ref_pkg::lifetime[0][47:32]});
  reg_read(ADDR_TIME_LO, data);
  reg_check(stage_addr(0, OFS_LIFETIME_HI), 32'h0);
endtask

// event log

task automatic test_log_fill();
  logic [31:0] status;
  logic [31:0] word[4];
  clean_start();
  reg_write(ADDR_IRQ_ENABLE, 32'h40);
  make_format_errors(140);
  reg_read(ADDR_LOG_STATUS, status);
  check_value("entries held", status[7:0], 128);
  check_value("LOST", status[31:16], 12);
  reg_check(ADDR_IRQ_STATUS, 32'h60, 32'h60);
  if (irq !== 1'b1) fail("irq low with LOG_LOST set and enabled");
  reg_write(ADDR_LOG_STATUS, 32'h0);
  reg_read(ADDR_LOG_STATUS, status);
  check_value("LOST after a write", status[31:16], 0);
  check_value("entries after a LOST clear", status[7:0], 128);

  // oldest first
  for (int i = 0; i < 128; i++) begin
    logic [127:0] entry;
    for (int k = 0; k < 4; k++) reg_read(ADDR_LOG_DATA0 + 12'(4 * k), word[k]);
    entry = {word[3], word[2], word[1], word[0]};
    check_value($sformatf("entry %0d kind", i), entry_kind(entry), LOG_KIND_ABORT);
    check_value($sformatf("entry %0d cause", i), entry_cause(entry), CAUSE_FORMAT);
    check_value($sformatf("entry %0d shot", i), entry_shot(entry), i == 0 ? 0 : 100 + i - 1);
    check_value($sformatf("entry %0d tag", i), entry_tag(entry), 0);
    reg_write(ADDR_LOG_POP, 32'h0);
    if (i % 32 == 0) begin
      reg_read(ADDR_LOG_STATUS, status);
      check_value("entries while popping", status[7:0], 127 - i);
    end
  end

  // pop of an empty log
  reg_write(ADDR_LOG_POP, 32'h0);
  reg_read(ADDR_LOG_STATUS, status);
  check_value("entries after popping all", status[7:0], 0);
  for (int k = 0; k < 4; k++) reg_check(ADDR_LOG_DATA0 + 12'(4 * k), 0);
  make_format_errors(1, 300);
  reg_read(ADDR_LOG_STATUS, status);
  check_value("entries after a pop of the empty log", status[7:0], 1);
  reg_check(ADDR_CNT_FORMAT, 141);
endtask

// trip

int worst_trip_latency = 0;

task automatic measure_trip(input int source, output int latency);
  longint seen;
  if (source == 2) begin
    u_plant.inject_sample(2'($urandom % 4), 16'hFFFF);
    do @(posedge clk); while (therm_valid !== 1'b1);
    seen = cycle;
  end else begin
    u_supply.assert_flag(source, seen);
  end
  while (gen_drive_en[0] === 1'b1 && cycle - seen < 40) @(posedge clk);
  latency = int'(cycle - seen);
  if (latency > worst_trip_latency) worst_trip_latency = latency;
  if (latency > 6) fail($sformatf("drive removed %0d cycles after the trip source", latency));
  else if (latency > (source == 2 ? 3 : 5))
    fail($sformatf("trip latency %0d above the specified %0d", latency, source == 2 ? 3 : 5));
endtask

task automatic release_trip(input int source);
  logic [31:0] status;
  if (source == 2) begin
    for (int s = 0; s < 4; s++) u_plant.inject_sample(2'(s), 16'h0);
    wait_cycles(8);
  end else begin
    wait_cycles(2 + $urandom % 8);
    u_supply.deassert_flag(source);
    wait_cycles(4);
  end
  reg_write(ADDR_TRIP_CTRL, 32'h107);
  reg_read(ADDR_TRIP_STATUS, status);
  if (status[TRIP_STATUS_TRIPPED]) fail("trip not cleared");
  wait_cycles(2);
  if (gen_drive_en !== '1) fail("drive not restored after the clear");
endtask

task automatic check_trip_entry(input int source);
  int trips;
  trips = 0;
  foreach (log_entries[i]) begin
    if (entry_kind(log_entries[i]) == LOG_KIND_TRIP) begin
      trips++;
      check_value("trip entry sources", log_entries[i][LOG_SOURCE_LSB+:3], 3'b001 << source);
      if (source != 2) check_value("trip entry over-limit bits", log_entries[i][LOG_OVER_LSB+:4], 0);
      else if (log_entries[i][LOG_OVER_LSB+:4] == 0) fail("thermometer trip entry without an over-limit bit");
    end
  end
  if (log_present && trips != 1) fail($sformatf("%0d trip entries, expected 1", trips));
endtask

task automatic test_trip(input int source);
  int pool[$];
  int latency;
  logic [31:0] data;
  for (int iteration = 0; iteration < 10; iteration++) begin
    int scenario;
    scenario = iteration % 5;
    clean_start();
    expect_trip = 1'b1;
    expect_all_admitted = 1'b0;
    start_log_drain();
    pick_channels(pool, scenario == 1 ? 16 : 4);
    push_shot(90 + iteration);
    case (scenario)
      0: begin
        push_grid_layer(1, 300, 32, pool, 4, 32);
        push_grid_layer(2, 40, 8, pool);
        wait_for_starts(1);
        wait_cycles($urandom % 200);
        measure_trip(source, latency);
      end
      1: begin
        push_grid_layer(1, 100, 16, pool, 4, 4);
        while (u_gen.wake_count == 0) @(posedge clk);
        wait_cycles($urandom % 60);
        measure_trip(source, latency);
      end
      2: begin
        push_grid_layer(1, 100, 8, pool);
        wait_cycles($urandom % 200);
        fork
          reg_read(stage_addr(0, OFS_C1), data);
          begin
            wait (psel === 1'b1);
            measure_trip(source, latency);
          end
        join
      end
      3: begin
        u_src.gap_percent = 90;
        push_grid_layer(1, 200, 60, pool);
        while (u_src.accepted_data.size() < 8) @(posedge clk);
        fork
          reg_write(ADDR_CTRL, 32'h3);
          begin
            wait_cycles(1 + $urandom % 20);
            measure_trip(source, latency);
          end
        join
      end
      default: begin
        wait_cycles($urandom % 8);
        measure_trip(source, latency);
        push_grid_layer(1, 40, 8, pool);
      end
    endcase
    release_trip(source);
    u_src.gap_percent = 0;
    push_shot(200 + iteration);
    push_grid_layer(20, 40, 8, pool);
    finish_path();
    reg_check(ADDR_CNT_TRIP, 1);
    check_trip_entry(source);
  end
  $display("worst trip latency %0d cycles (source %0d)", worst_trip_latency, source);
endtask

task automatic test_trip_clear_active();
  int pool[$];
  int latency;
  logic [31:0] status;
  clean_start();
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  start_log_drain();
  measure_trip(0, latency);
  reg_write(ADDR_TRIP_CTRL, 32'h107);
  reg_read(ADDR_TRIP_STATUS, status);
  if (!status[TRIP_STATUS_TRIPPED]) fail("clear acted while droop was active");
  check_value("live sources", status[10:8], 3'b001);
  if (gen_drive_en !== '0) fail("drive restored while droop was active");
  release_trip(0);
  pool = '{1, 2};
  push_shot(1);
  push_grid_layer(1, 30, 4, pool);
  finish_path();
endtask

task automatic test_trip_therm_clear();
  int latency;
  logic [31:0] status;
  clean_start();
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  start_log_drain();
  reg_write(ADDR_THERM_LIMIT0 + 12'h4, 32'h8000);
  u_plant.inject_sample(2'd1, 16'h8000);
  while (gen_drive_en[0] === 1'b1) @(posedge clk);
  reg_write(ADDR_TRIP_CTRL, 32'h107);
  reg_read(ADDR_TRIP_STATUS, status);
  if (!status[TRIP_STATUS_TRIPPED]) fail("clear acted with an over-limit bit set");
  check_value("over-limit bits", status[7:4], 4'b0010);
  u_plant.inject_sample(2'd0, 16'h9000);
  wait_cycles(4);
  reg_read(ADDR_TRIP_STATUS, status);
  check_value("over-limit bits after a stage 0 sample", status[7:4], 4'b0010);
  u_plant.inject_sample(2'd1, 16'h7FFF);
  wait_cycles(4);
  reg_write(ADDR_TRIP_CTRL, 32'h107);
  reg_read(ADDR_TRIP_STATUS, status);
  if (status[TRIP_STATUS_TRIPPED]) fail("clear ignored under the limit");
  finish_path();
endtask

task automatic test_trip_readout();
  int pool[$];
  int latency;
  clean_start();
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  start_log_drain();
  reg_write(ADDR_TRIP_CTRL, 32'hF);
  pool = '{56, 57, 60, 63};
  push_shot(1);
  push_grid_layer(1, 200, 16, pool, 4, 8);
  wait_for_starts(1);
  measure_trip(1, latency);
  wait_cycles(4);
  if (gen_drive_en[63:56] !== 8'hFF) fail("readout drive removed with READOUT_EXCEPT set");
  if (gen_drive_en[55:0] !== '0) fail("drive left on a gated channel");
  if (gen_power_en[55:0] !== '0) fail("power left on a gated channel");
  u_supply.deassert_flag(1);
  wait_cycles(4);
  reg_write(ADDR_TRIP_CTRL, 32'h10F);
  push_shot(2);
  push_grid_layer(2, 40, 8, pool);
  finish_path();
endtask

task automatic test_trip_rewake();
  int pool[$];
  int latency;
  longint wakes_before;
  clean_start();
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  start_log_drain();
  pick_channels(pool, 12);
  push_shot(1);
  push_grid_layer(1, 300, 24, pool, 4, 8);
  wait_for_starts(1);
  measure_trip(0, latency);
  wait_cycles(4);
  if (gen_power_en !== '0) fail("power left on during a trip");
  release_trip(0);
  wakes_before = u_gen.wake_count;
  push_shot(2);
  push_grid_layer(2, 100, 24, pool, 4, 4);
  finish_path();
  if (u_gen.wake_count - wakes_before < 12)
    fail($sformatf("%0d wakes after the clear, expected 12", u_gen.wake_count - wakes_before));
endtask

// random schedules

task automatic push_random_error(input int pool[$]);
  case ($urandom % 4)
    0: begin
      u_src.push(beat_layer(16'hEEEE, 20), 1'b0);
      u_src.push(beat_pulse(pool[0], 0, 1, 0, 0), 1'b1);
    end
    1: u_src.push(beat_pulse(pool[0], 0, 1, 1, 0), 1'b1);
    2: u_src.push(64'hC000_0000_0000_0000 | 64'($urandom), 1'b0);
    default: u_src.push(beat_layer(16'hEEEF, 0), 1'b1);
  endcase
endtask

task automatic test_random(input int layer_total, input bit tight_budget = 1'b0);
  int pool[$];
  int tag;
  int shot;
  clean_start();
  watchdog_limit = cycle + 3_000_000;
  start_log_drain(32);
  setup_energy();

  // budgets that hold any one layer but not a full queue, so layers defer and then pass
  if (tight_budget) begin
    logic [5:0] shifts[4];
    shifts = '{27, 27, 27, 27};
    set_shift(shifts);
    for (int s = 0; s < 4; s++) begin
      set_budget(s, 48'h1000_0000);
      reg_write(stage_addr(s, OFS_C1), 32'h8000_0000);
      reg_write(stage_addr(s, OFS_C2), 32'h8000_0000);
    end
    reg_write(ADDR_DEFER_MAX, 32'd255);
    reg_write(ADDR_COOLDOWN, 32'd32 + $urandom % 200);
    commit();
    expect_all_admitted = 1'b0;
  end
  u_src.gap_percent = $urandom % 60;
  pick_channels(pool, 4 + $urandom % 12);
  tag = 1;
  shot = 1;
  while (tag <= layer_total) begin
    push_shot(shot);
    shot++;
    for (int k = 1 + $urandom % 6; k > 0 && tag <= layer_total; k--) begin
      int shape;
      shape = $urandom % 100;
      if (shape < 8) push_empty_layer(tag, 1 + $urandom % 40);
      else if (shape < 16) push_grid_layer(tag, 1, $urandom % 5, pool, 4, 1);
      else if (shape < 20) push_grid_layer(tag, 256 + $urandom % 64, 256, pool, 4, 1);
      else push_random_layer(tag, 10 + $urandom % 200, $urandom % 64, pool);
      tag++;
      if ($urandom % 100 < 3) begin
        push_random_error(pool);
        break;
      end
    end
    if ($urandom % 8 == 0) pick_channels(pool, 4 + $urandom % 12);
  end
  finish_path(2_000_000);
endtask

// underrun

task automatic wait_for_ends(input int count, input int limit = 20000);
  longint begin_cycle;
  begin_cycle = cycle;
  while (ends_seen.size() < count && cycle - begin_cycle < limit) @(posedge clk);
  if (ends_seen.size() < count) fail($sformatf("only %0d layers ended", ends_seen.size()));
endtask

// a layer whose last beat is held back past the end of the layer ahead
task automatic push_starved_pair(input int tag, input int pool[$], input int hold_cycles);
  push_grid_layer(tag, 120, 8, pool, 2, 10);
  push_grid_layer(tag + 1, 40, 6, pool, 2, 4);
  u_src.delay_last(hold_cycles);
endtask

typedef struct {
  int length;
  int discarded;
  int hold;
  int shot;
  int tag;
  int counted;
  bit irq;
} gap_case_t;

function automatic gap_case_t gap_case(input int length, input int discarded, input int hold);
  gap_case_t item;
  item.length = length;
  item.discarded = discarded;
  item.hold = hold;
  item.shot = 0;
  item.tag = 0;
  item.counted = -1;
  item.irq = 1'b0;
  return item;
endfunction

// a short layer ends while the layers of the next shot are budget-aborted and the first layer
// of the shot after them is still arriving
task automatic push_discard_gap(input int shot, input int tag, input int short_length,
                                input int discarded, input int hold_cycles, input int pool[$]);
  push_shot(shot);
  push_grid_layer(tag, 400, 8, pool, 2, 40);
  push_grid_layer(tag + 1, short_length, 1, pool);
  expect_budget_abort(shot + 1, tag + 2);
  push_shot(shot + 1);
  push_grid_layer(tag + 2, 30, 4, '{0}, 1, 4);
  for (int i = 1; i < discarded; i++) push_grid_layer(tag + 2 + i, 40, 6, pool, 2, 4);
  push_shot(shot + 2);
  push_grid_layer(tag + 2 + discarded, 40, 6, pool, 2, 4);
  if (hold_cycles > 0) u_src.delay_last(hold_cycles);
endtask

task automatic check_underrun_count(input int expected);
  logic [31:0] counter;
  wait_cycles(8);
  reg_read(ADDR_CNT_UNDERRUN, counter);
  check_value("UNDERRUN", counter, expected);
endtask

task automatic test_underrun();
  int pool[$];
  int latency;
  int started;
  logic [31:0] status;
  gap_case_t gap_cases[$];
  int gap_low;
  int gap_high;
  clean_start();
  start_log_drain();
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  reg_write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_UNDERRUN);
  pool = '{2, 35, 58};

  // the next layer's last beat arrives after the end: one underrun, and the interrupt
  push_shot(1);
  push_starved_pair(1, pool, 400);
  wait_for_ends(1);
  wait_cycles(4);
  check_underrun_count(1);
  reg_read(ADDR_IRQ_STATUS, status);
  if (!status[IRQ_UNDERRUN]) fail("IRQ_STATUS.UNDERRUN clear after an underrun");
  if (irq !== 1'b1) fail("irq low with UNDERRUN set and enabled");
  wait_for_ends(2);
  check_underrun_count(1);
  reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_UNDERRUN);
  wait_cycles(2);
  if (irq !== 1'b0) fail("irq high after UNDERRUN cleared");

  // the next layer decided in time, and an end with nothing queued: no underrun
  push_shot(2);
  push_grid_layer(3, 200, 8, pool, 2, 20);
  push_grid_layer(4, 40, 6, pool, 2, 4);
  wait_for_ends(4);
  wait_cycles(100);
  check_underrun_count(1);

  // a discarded layer between them takes no time, so the layer after it waits
  push_shot(3);
  push_grid_layer(5, 120, 8, pool, 2, 10);
  u_src.push(beat_layer(6, 0), 1'b1);
  push_shot(4);
  push_grid_layer(7, 40, 6, pool, 2, 4);
  u_src.delay_last(400);
  wait_for_ends(6);
  check_underrun_count(2);
  reg_read(ADDR_IRQ_STATUS, status);
  if (!status[IRQ_UNDERRUN]) fail("IRQ_STATUS.UNDERRUN not set again");

  // six discarded layers between them take no time either
  push_shot(7);
  push_grid_layer(13, 120, 8, pool, 2, 10);
  for (int i = 0; i < 6; i++) begin
    u_src.push(beat_layer(14 + i, 0), 1'b1);
    push_shot(8 + i);
  end
  push_grid_layer(20, 40, 6, pool, 2, 4);
  u_src.delay_last(400);
  wait_for_ends(8);
  check_underrun_count(3);

  // a layer stopped by a trip while the next one starves: no underrun at a stop
  push_shot(5);
  push_starved_pair(8, pool, 600);
  wait_for_starts(9);
  wait_cycles(30);
  measure_trip(0, latency);
  release_trip(0);
  wait_idle();
  check_underrun_count(3);

  // two starved layers in a row count once each
  push_shot(6);
  push_starved_pair(10, pool, 400);
  push_grid_layer(12, 40, 6, pool, 2, 4);
  u_src.delay_last(300);
  wait_idle();
  check_underrun_count(5);

  // layers flushed behind the running one, then a starved layer of the next shot
  started = starts_seen.size();
  push_shot(20);
  push_grid_layer(21, 300, 8, pool, 2, 30);
  push_grid_layer(22, 40, 6, pool, 2, 4);
  push_grid_layer(23, 40, 6, pool, 2, 4);
  wait_for_starts(started + 1);
  wait_cycles(100);
  flush_schedule();
  push_shot(21);
  push_grid_layer(24, 40, 6, pool, 2, 4);
  u_src.delay_last(400);
  wait_idle();
  check_underrun_count(6);

  // a shot aborted for its budget behind the running layer, then a starved layer of the next shot
  set_coef(0, 0, 18'h3FFFF);
  reg_write(ADDR_DEFER_MAX, 32'd1);
  reg_write(ADDR_COOLDOWN, 32'd16);
  set_budget(0, 48'd100000);
  commit();
  expect_budget_abort(30, 26);
  push_shot(30);
  push_grid_layer(25, 400, 8, pool, 2, 40);
  push_grid_layer(26, 30, 4, '{0}, 1, 4);
  push_grid_layer(27, 40, 6, pool, 2, 4);
  push_grid_layer(28, 40, 6, pool, 2, 4);
  push_shot(31);
  push_grid_layer(29, 40, 6, pool, 2, 4);
  u_src.delay_last(600);
  wait_idle();

  // a short layer ends with only budget-aborted layers and a late layer behind it
  gap_cases.push_back(gap_case(1, 4, 0));
  gap_cases.push_back(gap_case(1, 4, 600));
  gap_cases.push_back(gap_case(2, 4, 600));
  gap_cases.push_back(gap_case(1, 1, 600));
  gap_cases.push_back(gap_case(2, 1, 600));
  gap_cases.push_back(gap_case(1, 2, 600));
  gap_cases.push_back(gap_case(2, 2, 600));
  gap_cases.push_back(gap_case(1, 7, 600));
  gap_cases.push_back(gap_case(1, 5, 600));
  gap_cases.push_back(gap_case(2, 5, 600));
  foreach (gap_cases[i]) begin
    logic [31:0] counter_start;
    logic [31:0] counter_end;
    gap_cases[i].shot = i == 1 ? 30 : 40 + 3 * i;
    gap_cases[i].tag = 40 + 10 * i;
    reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_UNDERRUN);
    reg_read(ADDR_CNT_UNDERRUN, counter_start);
    started = ends_seen.size();
    push_discard_gap(gap_cases[i].shot, gap_cases[i].tag, gap_cases[i].length,
                     gap_cases[i].discarded, gap_cases[i].hold, pool);
    wait_for_ends(started + 2);
    wait_cycles(8);
    reg_read(ADDR_CNT_UNDERRUN, counter_end);
    reg_read(ADDR_IRQ_STATUS, status);
    gap_cases[i].counted = int'(counter_end - counter_start);
    gap_cases[i].irq = status[IRQ_UNDERRUN];
    wait_idle();
  end

  finish_path();

  // each short layer against its own prediction; past five discarded layers the next header
  // waits for the long layer's descriptor, so only the reference's range is checked there
  gap_low = 0;
  gap_high = 0;
  foreach (gap_cases[i]) begin
    int layer;
    int low;
    int high;
    int expected;
    expected = gap_cases[i].hold > 0 ? 1 : 0;
    layer = find_layer(16'(gap_cases[i].shot), 16'(gap_cases[i].tag + 1));
    if (layer < 0) begin
      fail($sformatf("short layer tag %0d missing from the reference", gap_cases[i].tag + 1));
      continue;
    end
    underruns_after(layer, low, high);
    gap_low += low;
    gap_high += high;
    if (gap_cases[i].discarded <= 5 && (low != expected || high != expected))
      fail($sformatf("end of tag %0d predicts %0d to %0d underruns, the schedule makes %0d",
                     gap_cases[i].tag + 1, low, high, expected));
    if (gap_cases[i].counted < low || gap_cases[i].counted > high)
      fail($sformatf("end of tag %0d (%0d cycles, %0d discarded): UNDERRUN rose by %0d, expected %0d to %0d",
                     gap_cases[i].tag + 1, gap_cases[i].length, gap_cases[i].discarded,
                     gap_cases[i].counted, low, high));
    if (gap_cases[i].irq != (gap_cases[i].counted > 0))
      fail($sformatf("end of tag %0d: IRQ_STATUS.UNDERRUN %0d with UNDERRUN risen by %0d",
                     gap_cases[i].tag + 1, gap_cases[i].irq, gap_cases[i].counted));
  end
  if (underrun_min - gap_low != 7 || underrun_max - gap_high != 7)
    fail($sformatf("%0d to %0d underruns predicted ahead of the short layers, the schedule makes 7",
                   underrun_min - gap_low, underrun_max - gap_high));
endtask

// random schedules with every disturbance

int mixed_tag = 0;
int mixed_shot = 0;
int mixed_pool[$];
bit mixed_running = 1'b0;
bit mixed_disturbing = 1'b0;
bit mixed_tight = 1'b0;
bit mixed_trace = 1'b0;
int mixed_trips = 0;
int mixed_lead_min = RESET_LEAD;

// every layer gets its own tag, so the reference knows each record
function automatic int mixed_next_tag();
  mixed_tag = mixed_tag % 60000 + 1;
  return mixed_tag;
endfunction

task automatic push_mixed_error(input int pool[$]);
  int tag;
  tag = mixed_next_tag();
  case ($urandom % 11)
    0: begin
      u_src.push(beat_layer(tag, 30), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 1, 5), 1'b0);
      u_src.push(beat_pulse(pool[1], 1, 100, 1, 3), 1'b1);
    end
    1: begin
      u_src.push(beat_layer(tag, 30), 1'b0);
      for (int i = 0; i < 5; i++) u_src.push(beat_pulse(8 * i + 1, 1, 100, 1, 4), i == 4);
    end
    2: begin
      u_src.push(beat_layer(tag, 30), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 2, 0), 1'b0);
      u_src.push(beat_pulse(pool[1], 1, 100, 0, 1), 1'b1);
    end
    3: begin
      u_src.push(beat_layer(tag, 10), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 6, 5), 1'b1);
    end
    4: begin
      u_src.push(beat_layer(tag, 30), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 5, 0), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 2, 4), 1'b1);
    end
    5: u_src.push(beat_layer(tag, 0), 1'b1);
    6: u_src.push(beat_layer(tag, 10) | 64'h0000_0100_0000_0000, 1'b1);
    7: begin
      u_src.push(beat_layer(tag, 30), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 1, 0), 1'b0);
      u_src.push(beat_layer(mixed_next_tag(), 10), 1'b1);
    end
    8: begin
      u_src.push(beat_layer(tag, 30), 1'b0);
      u_src.push(beat_pulse(pool[0], 1, 100, 1, 0), 1'b0);
      u_src.push(64'hC000_0000_0000_0000 | 64'($urandom), 1'b0);
    end
    9: u_src.push(beat_pulse(pool[0], 0, 1, 1, 0), 1'b1);
    default: u_src.push(beat_shot(mixed_shot) | 64'h0000_0000_0010_0000, 1'b0);
  endcase
endtask

task automatic push_mixed_layer(input int pool[$]);
  int tag;
  int shape;
  tag = mixed_next_tag();
  shape = $urandom % 100;
  if (shape < 8) push_empty_layer(tag, 1 + $urandom % 40);
  else if (shape < 14) push_grid_layer(tag, 1, $urandom % 5, pool, 4, 1);
  else if (shape < 18) push_grid_layer(tag, 256 + $urandom % 64, 256, pool, 4, 1);
  else push_random_layer(tag, 10 + $urandom % 200, $urandom % 64, pool);

  // a late last beat leaves the layer without a decision when the one ahead ends
  if ($urandom % 100 < 5) u_src.delay_last(100 + $urandom % 500);
endtask

task automatic mixed_stream(input int layer_total);
  int layers;
  layers = 0;
  pick_channels(mixed_pool, 4 + $urandom % 12);
  while (layers < layer_total && mixed_running) begin
    if (u_src.queued() > 96) begin
      @(posedge clk);
      continue;
    end
    mixed_shot++;
    push_shot(mixed_shot);
    for (int k = 1 + $urandom % 6; k > 0 && layers < layer_total; k--) begin
      push_mixed_layer(mixed_pool);
      layers++;
      if ($urandom % 100 < 4) begin
        push_mixed_error(mixed_pool);
        break;
      end
    end
    if ($urandom % 8 == 0) pick_channels(mixed_pool, 4 + $urandom % 12);
  end
endtask

// estimate and decision groups, committed together
task automatic mixed_settings(input bit all_channels);
  logic [5:0] shifts[4];
  for (int s = 0; s < 4; s++) begin
    if (all_channels) for (int c = 0; c < 64; c++) set_coef(s, c, 18'($urandom));
    else for (int k = 0; k < 4; k++) set_coef(s, $urandom % 64, 18'($urandom));
    shifts[s] = 6'(mixed_tight ? 26 + $urandom % 3 : 20 + $urandom % 8);
    for (int k = 0; k < 3; k++) set_bias(s, k, 16'($urandom % 2048));
    reg_write(stage_addr(s, OFS_C1), 32'h1000_0000 + ($urandom % (1 << 29)));
    if (s >= 2) reg_write(stage_addr(s, OFS_C2), 32'h0800_0000 + ($urandom % (1 << 28)));
    set_budget(s, mixed_tight ? (48'd1 << 27) + 48'($urandom % (1 << 29)) : E_MAX);
  end
  set_shift(shifts);
  reg_write(ADDR_DEFER_MAX, mixed_tight ? 1 + $urandom % 4 : 32'd255);
  reg_write(ADDR_COOLDOWN, 16 + $urandom % 300);
  if ($urandom % 4 == 0) begin
    int lead;
    lead = 16 + $urandom % 112;
    reg_write(ADDR_LEAD, lead);
    mpc_ref_pkg::lead = 16'(lead);
    if (lead < mixed_lead_min) mixed_lead_min = lead;
    u_gen.lead = mixed_lead_min;
  end
endtask

task automatic mixed_commit(input bit all_channels = 1'b0);
  mixed_settings(all_channels);
  if (mixed_trace) word_commit();
  else commit();
endtask

// a trip from one source, held a while, with a clear that comes too early now and then
task automatic mixed_trip(input int source);
  longint seen;
  int waited;
  if (source == 2) u_plant.inject_sample(2'($urandom % 4), 16'hFFFF);
  else u_supply.assert_flag(source, seen);
  waited = 0;
  while (gen_drive_en[0] === 1'b1 && waited < 40) begin
    @(posedge clk);
    waited++;
  end
  if (gen_drive_en[0] === 1'b1) fail($sformatf("no trip from source %0d", source));
  wait_cycles(10 + $urandom % 300);
  if ($urandom % 4 == 0) reg_write(ADDR_TRIP_CTRL, 32'h107);
  if (source == 2) begin
    for (int s = 0; s < 4; s++) u_plant.inject_sample(2'(s), 16'h0);
    wait_cycles(8);
  end else begin
    u_supply.deassert_flag(source);
    wait_cycles(4);
  end
  reg_write(ADDR_TRIP_CTRL, 32'h107);
  wait_cycles(2);
  if (gen_drive_en !== '1) fail("drive not restored after the clear");
endtask

task automatic mixed_disturb(input int first_commit = -1);
  mixed_disturbing = 1'b1;
  if (first_commit >= 0) begin
    wait_cycles(first_commit);
    mixed_commit(1'b1);
  end
  while (mixed_running) begin
    int pause;
    pause = 100 + $urandom % 1200;
    while (pause > 0 && mixed_running) begin
      @(posedge clk);
      pause--;
    end
    if (!mixed_running) break;
    case ($urandom % 10)
      0, 1: flush_schedule();
      2, 3: begin
        mixed_trip(mixed_trips % 3);
        mixed_trips++;
      end
      4, 5: mixed_commit();
      6: begin
        set_enable(1'b0);
        wait_cycles(20 + $urandom % 400);
        set_enable(1'b1);
      end
      7: u_src.gap_percent = $urandom % 70;
      8: begin
        u_src.hold = 1'b1;
        wait_cycles(20 + $urandom % 600);
        u_src.hold = 1'b0;
      end
      default: u_apb.gap_percent = $urandom % 60;
    endcase
  end
  u_src.hold = 1'b0;
  mixed_disturbing = 1'b0;
endtask

task automatic mixed_phase(input int layer_total, input int first_commit = -1);
  mixed_running = 1'b1;
  fork
    begin
      mixed_stream(layer_total);
      wait_stream_drained(2_000_000);
      mixed_running = 1'b0;
    end
    mixed_disturb(first_commit);
  join
endtask

// layers in each of the three parts, +MIXED_LAYERS=n for longer runs
function automatic int mixed_layers();
  int count;
  if (!$value$plusargs("MIXED_LAYERS=%d", count)) count = 150;
  return count;
endfunction

task automatic test_random_mixed(input int layer_total);
  longint cut;
  logic [31:0] data;
  bit err;
  watchdog_limit = cycle + 200 * layer_total * 10 + 2_000_000;
  mixed_tag = int'(seed % 1000) * 50;

  // budgets that defer and abort, with the decisions checked against the word model
  word_begin("random_mixed");
  decisions_from_trace = 1'b1;
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  mixed_trace = 1'b1;
  mixed_tight = 1'b1;
  mixed_lead_min = RESET_LEAD;
  mixed_commit(1'b1);
  u_src.gap_percent = $urandom % 50;
  mixed_phase(layer_total);
  word_finish(1_000_000);
  run_path_check();

  // open budgets and a reset in mid-traffic, with an APB transfer waiting through it
  mpc_ref_pkg::desc_base = (mpc_ref_pkg::desc_base + mpc_ref_pkg::header_count) % 8;
  clear_observations();
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  mixed_trace = 1'b0;
  mixed_tight = 1'b0;
  start_log_drain(16);
  for (int s = 0; s < 4; s++) set_budget(s, E_MAX);
  commit();
  mixed_running = 1'b1;
  fork
    mixed_stream(layer_total);
    mixed_disturb(0);
    begin
      wait_cycles(2000 + $urandom % 20000);
      mixed_running = 1'b0;
    end
  join
  wait (!mixed_disturbing);
  stop_log_drain();
  wait_cycles($urandom % 100);
  #($urandom % 2000 * 1ps);
  rst_n = 1'b0;
  cut = longint'(cycle);
  run_path_check(cut);
  clear_observations();
  mpc_ref_pkg::reset_settings();
  mixed_lead_min = RESET_LEAD;
  u_gen.lead = RESET_LEAD;
  u_apb.gap_percent = 0;
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  fork
    begin
      u_apb.apb_read(ADDR_ID, data, err);
      check_value("ID read across the reset", data, ID_VALUE);
    end
  join_none
  wait_cycles(2 + $urandom % 4);
  @(negedge clk);
  rst_n = 1'b1;

  // traffic from the first cycle after reset, under the reset settings until the first commit
  start_log_drain(16);
  mixed_phase(layer_total, 200 + $urandom % 2000);
  finish_path(1_000_000);
endtask

// tests added later share one process, so the others keep their random streams
task automatic test_later(input string name);
  if (name == "underrun") test_underrun();
  else test_random_mixed(mixed_layers());
endtask

// each test runs in a process of its own, which keeps every compiled process small
string path_request = "";
bit    path_claimed = 1'b0;
bit    path_done = 1'b0;

`define MPC_PATH_TEST(NAME, CALL) \
  initial begin \
    wait (path_request != ""); \
    if (NAME) begin \
      path_claimed = 1'b1; \
      CALL; \
      path_done = 1'b1; \
    end \
  end

`MPC_PATH_TEST(path_request.substr(0, 6) == "format_", test_format(path_request))
`MPC_PATH_TEST(path_request == "smoke", test_smoke())
`MPC_PATH_TEST(path_request == "back_to_back", test_back_to_back())
`MPC_PATH_TEST(path_request == "four_per_offset", test_four_per_offset())
`MPC_PATH_TEST(path_request == "pulses_256", test_pulses_256())
`MPC_PATH_TEST(path_request == "empty_layer", test_empty_layer())
`MPC_PATH_TEST(path_request == "empty_layers", test_empty_layers())
`MPC_PATH_TEST(path_request == "layers_40x32", test_layers_40x32())
`MPC_PATH_TEST(path_request == "abort_next_layer", test_abort_next_layer(1'b0))
`MPC_PATH_TEST(path_request == "abort_next_shot", test_abort_next_layer(1'b1))
`MPC_PATH_TEST(path_request == "flush_mid_layer", test_flush_mid_layer())
`MPC_PATH_TEST(path_request == "enable_low", test_enable_low())
`MPC_PATH_TEST(path_request == "commit_mid_layer", test_commit_mid_layer())
`MPC_PATH_TEST(path_request == "reset_traffic", test_reset_traffic())
`MPC_PATH_TEST(path_request == "wake_reset", test_wake_reset())
`MPC_PATH_TEST(path_request == "registers", test_registers())
`MPC_PATH_TEST(path_request == "unmapped", test_unmapped())
`MPC_PATH_TEST(path_request == "pstrb", test_pstrb())
`MPC_PATH_TEST(path_request == "counters_irq", test_counters_irq())
`MPC_PATH_TEST(path_request == "hold_registers", test_hold_registers())
`MPC_PATH_TEST(path_request == "log_fill", test_log_fill())
`MPC_PATH_TEST(path_request == "trip_droop", test_trip(0))
`MPC_PATH_TEST(path_request == "trip_overcurrent", test_trip(1))
`MPC_PATH_TEST(path_request == "trip_therm", test_trip(2))
`MPC_PATH_TEST(path_request == "trip_clear_active", test_trip_clear_active())
`MPC_PATH_TEST(path_request == "trip_therm_clear", test_trip_therm_clear())
`MPC_PATH_TEST(path_request == "trip_readout", test_trip_readout())
`MPC_PATH_TEST(path_request == "trip_rewake", test_trip_rewake())
`MPC_PATH_TEST(path_request == "random", test_random(400))
`MPC_PATH_TEST(path_request == "random_budget", test_random(300, 1'b1))
`MPC_PATH_TEST(path_request == "random_mixed" || path_request == "underrun", test_later(path_request))

`undef MPC_PATH_TEST

task automatic run_path_test(input string name, output bit found);
  path_request = name;
  @(posedge clk);
  found = path_claimed;
  if (found) wait (path_done);
endtask
