function automatic bit cover_trim_register(input logic [11:0] addr, input int stage);
  logic [6:0] offsets[5] = '{
      OFS_TRIM_BASE,
      OFS_TRIM_GAIN,
      OFS_TRIM_SHIFT,
      OFS_TRIM_LIMIT_LO,
      OFS_TRIM_LIMIT_HI
  };
  foreach (offsets[k]) if (addr == stage_addr(stage, offsets[k])) return 1'b1;
  return 1'b0;
endfunction

// registers of the build in hand, the removed features reading zero
task automatic test_cover_registers();
  register_t map[$];
  logic [31:0] cap;
  int expected;
  clean_start();
  if (!$value$plusargs("COVER_CAP=%d", expected)) expected = 7;
  reg_read(ADDR_CAP, cap);
  check_value("CAP", cap, expected);

  register_map(map);
  foreach (map[i]) begin
    if (map[i].addr == ADDR_CAP) map[i].reset = cap;
    for (int s = 0; s < 4; s++) begin
      if (map[i].addr == stage_addr(s, OFS_C2) && !cap[CAP_SECTION2]) map[i].writable = 0;
      if (!cap[CAP_TRIM] && cover_trim_register(map[i].addr, s)) map[i].writable = 0;
    end
  end

  // reset values
  reg_check(ADDR_CTRL, 32'h1);
  reg_check(ADDR_STATUS, 32'h8);
  reg_check(ADDR_TRIP_CTRL, 32'h7);
  for (int c = 0; c < 4; c++) reg_check(ADDR_CNT_ADMITTED + 12'(4 * c), 0);
  reg_check(ADDR_CNT_FORMAT, 0);
  reg_check(ADDR_CNT_TRIP, 0);
  foreach (map[i]) reg_check(map[i].addr, map[i].reset);

  // all ones, then zero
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

  // a write clears a counter, and LOG_POP reads zero
  for (int c = 0; c < 6; c++) begin
    reg_write(ADDR_CNT_ADMITTED + 12'(4 * c), 32'hFFFF_FFFF);
    reg_check(ADDR_CNT_ADMITTED + 12'(4 * c), 0);
  end
  reg_check(ADDR_LOG_POP, 0);

  // committed values of the removed features stay zero
  commit();
  for (int s = 0; s < 4; s++) begin
    reg_check(stage_addr(s, OFS_H2_LO), 0);
    reg_check(stage_addr(s, OFS_H2_HI), 0);
    reg_check(stage_addr(s, OFS_TRIM_LO), 0);
    reg_check(stage_addr(s, OFS_TRIM_HI), 0);
  end
endtask

// saturation of the thermal model

function automatic bit cover_published(input logic [191:0] values[$], input longint cycles[$],
                                       input longint after, input int stage,
                                       input logic [47:0] expected);
  foreach (values[i]) if (cycles[i] > after && values[i][48*stage+:48] == expected) return 1'b1;
  return 1'b0;
endfunction

logic   [191:0] cover_publish_h2    [$];
longint         cover_publish_cycles[$];

always @(posedge clk) begin
  if (!in_reset && u_dut.thm_publish === 1'b1) begin
    cover_publish_h2.push_back(192'(u_dut.thm_h2));
    cover_publish_cycles.push_back(longint'(u_dut.reg_time));
  end
end

// Every pulse saturates at 2^48 - 1 on every stage (all coefficients at their maximum and no
// shift), so the estimate E of a layer saturates too and the layer fits a budget of E_MAX. The
// bias is committed after the admission, while the layer waits for its wake lead, so D and the
// closed window sum go past E_MAX by the bias. A trim of -E_MAX then frees the budget for a
// second layer, which takes H1 and H2 past E_MAX.
task automatic test_cover_thermal();
  word_pulse_t first[$];
  word_pulse_t second[$];
  logic [47:0] value;
  logic [31:0] cap;
  longint since;
  longint first_end;

  watchdog_limit = 400_000;
  word_begin("cover_thermal");
  reg_read(ADDR_CAP, cap);
  u_plant.interval = 8;
  for (int s = 0; s < 4; s++) begin
    u_plant.override_enable[s] = 1'b1;
    u_plant.override_code[s]   = 16'hFFFE;
  end

  for (int s = 0; s < 4; s++) begin
    for (int c = 0; c < 64; c++) set_coef(s, c, 18'h3FFFF);
    for (int k = 0; k < 3; k++) set_bias(s, k, 16'd0);
    word_set_thermal(s, 32'h1000_0000, 32'h0);
    word_set_trim(s, 16'd0, 32'd0, 6'd0, 48'h4000_0000_0000);
  end
  word_set_shifts(0, 0, 0, 0);
  word_set_all_budgets(E_MAX);
  reg_write(ADDR_DEFER_MAX, 32'd0);
  set_lead(16'd1500);
  word_commit();

  // one generator of each class
  first = '{
      word_pulse(3, 'h8000, 4, 0),
      word_pulse(40, 'h8000, 4, 8),
      word_pulse(60, 'h8000, 4, 70)
  };
  second = '{word_pulse(5, 'h8000, 4, 0), word_pulse(41, 'h8000, 4, 1)};
  push_shot(1);
  word_push_layer(1, 80, first);
  word_wait_admits(1);
  if (word_start_cycles.size() != 0) fail("first layer started before the bias commit");

  // bias and a positive trim while the first layer waits
  for (int s = 0; s < 4; s++) begin
    for (int k = 0; k < 3; k++) set_bias(s, k, 16'hFFFF);
    word_set_trim(s, 16'd0, 32'hFFFF_FFFF, 6'd0, 48'h4000_0000_0000);
  end
  word_commit();
  while (word_end_cycles.size() == 0) @(posedge clk);
  since = word_end_cycles[0];
  first_end = since;
  wait_cycles(64 * 2);

  // No thermometer heat and a limit of E_MAX, so the trim takes M to zero and lets the second
  // layer in on top of H1. H2 leaks slowly to shed the bias it holds past E_MAX.
  for (int s = 0; s < 4; s++) begin
    u_plant.override_code[s] = 16'd0;
    word_set_trim(s, 16'd0, 32'd0, 6'd0, E_MAX);
    for (int k = 0; k < 3; k++) set_bias(s, k, 16'd0);
    if (cap[CAP_TRIM]) word_set_thermal(s, 32'h1000_0000, 32'h0400_0000);
    else word_set_thermal(s, 32'hFFFF_FFFF, 32'h0);
  end

  // Without the trim H1 moves into H2 at once, where the bias taken in before the layer lies on
  // top of E_MAX. The model then has to decay before the second layer fits.
  if (!cap[CAP_TRIM]) begin
    word_commit();
    wait_cycles(64 * 4);
    for (int s = 0; s < 4; s++) word_set_thermal(s, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
  end
  word_commit();
  wait_cycles(64 * 10);
  word_push_layer(2, 20, second);
  for (int s = 0; s < 4; s++) begin
    if (!cover_published(word_publish_h1, word_publish_cycles, since, s, E_MAX))
      fail($sformatf("H1[%0d] never published at E_MAX after the first layer", s));
    if (!cover_published(word_publish_model, word_publish_cycles, since, s, E_MAX))
      fail($sformatf("MODEL[%0d] never published at E_MAX after the first layer", s));
  end
  word_wait_admits(2, 40_000);
  while (word_end_cycles.size() < 2) @(posedge clk);
  since = word_end_cycles[1];
  wait_cycles(64 * 24);
  for (int s = 0; s < 4; s++) begin
    if (!cover_published(word_publish_h1, word_publish_cycles, since, s, E_MAX))
      fail($sformatf("H1[%0d] never published at E_MAX after the second layer", s));
    if (cap[CAP_SECTION2] && s >= 2) begin
      if (!cover_published(cover_publish_h2, cover_publish_cycles, first_end, s, E_MAX))
        fail($sformatf("H2[%0d] never published at E_MAX", s));
    end
  end

  // fast decay under a trim of -E_MAX takes the model below zero
  for (int s = 0; s < 4; s++) word_set_thermal(s, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
  word_commit();
  wait_cycles(64 * 8);
  for (int s = 0; s < 4; s++) begin
    read_wide(stage_addr(s, OFS_MODEL_LO), value);
    if (cap[CAP_TRIM]) check_value($sformatf("MODEL[%0d] under a trim of -E_MAX", s), value, 0);
  end
  for (int s = 0; s < 4; s++) u_plant.override_enable[s] = 1'b0;
  word_finish();
endtask

// a flush swept over the end of a layer, so it meets the next start in each playback stage
bit cover_kill_seen[3];

always @(posedge clk) begin
  if (!in_reset) begin
    if (`MPC_RTL.u_playback.kill_cond_s1 === 1'b1) cover_kill_seen[0] = 1'b1;
    if (`MPC_RTL.u_playback.kill_cond_s2 === 1'b1) cover_kill_seen[1] = 1'b1;
    if (`MPC_RTL.u_playback.kill_cond_s3 === 1'b1) cover_kill_seen[2] = 1'b1;
  end
end

task automatic test_cover_start_flush();
  int pool[$];
  longint start;
  clean_start();
  start_log_drain();
  expect_all_admitted = 1'b0;
  check_lifetime = 1'b0;
  cover_kill_seen = '{default: 1'b0};
  pool = '{8, 9, 40, 60};
  for (int delay = 0; delay < 24; delay++) begin
    push_shot(100 + delay);
    push_grid_layer(1, 60, 4, pool, 1, 4);
    push_grid_layer(2, 20, 4, pool, 1, 4);
    wait_for_starts(starts_seen.size() + 1);
    start = starts_seen[$].cycle;
    while (cycle < start + 48 + delay) @(posedge clk);
    flush_schedule();
    wait_idle();
  end
  finish_path();
  foreach (cover_kill_seen[i])
    if (!cover_kill_seen[i]) fail($sformatf("no flush met a start in playback stage %0d", i + 1));
endtask

`define MPC_COVER_TEST(NAME, CALL) \
  initial begin \
    wait (path_request != ""); \
    if (path_request == NAME) begin \
      path_claimed = 1'b1; \
      CALL; \
      path_done = 1'b1; \
    end \
  end

`MPC_COVER_TEST("cover_registers", test_cover_registers())
`MPC_COVER_TEST("cover_thermal", test_cover_thermal())
`MPC_COVER_TEST("cover_start_flush", test_cover_start_flush())

`undef MPC_COVER_TEST
