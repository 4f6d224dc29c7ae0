// pending deposits seen at full scale, per stage
bit saturate_pend_seen[4];

always @(posedge clk) begin
  if (!in_reset) begin
    for (int s = 0; s < 4; s++)
      if (u_dut.thm_pend[48*s+:48] === E_MAX) saturate_pend_seen[s] = 1'b1;
  end
end

// Three pulses of duration 1 with |a|^2 of 2^30, 2^18 and 1. With no shift, a layer's E is then
// 2^30 k_hi + 2^18 k_mid + k_lo, so the coefficients give any 48-bit energy exactly.
function automatic void saturate_layer(ref word_pulse_t pulses[$], input int channels[3]);
  pulses.delete();
  pulses.push_back(word_pulse(channels[0], 'h8000, 1, 0));
  pulses.push_back(word_pulse(channels[1], 'h0200, 1, 0));
  pulses.push_back(word_pulse(channels[2], 1, 1, 0));
endfunction

task automatic saturate_coefs(input int channels[3], input logic [47:0] energy[4]);
  for (int s = 0; s < 4; s++) begin
    set_coef(s, channels[0], 18'(energy[s] >> 30));
    set_coef(s, channels[1], 18'((energy[s] >> 18) & 48'hFFF));
    set_coef(s, channels[2], 18'(energy[s] & 48'h3FFFF));
  end
endtask

task automatic saturate_check_energy(input string name, input word_pulse_t pulses[$],
                                     input logic [47:0] energy[4]);
  for (int s = 0; s < 4; s++)
    check_value($sformatf("%s E[%0d] as set up", name, s), word_layer_energy(s, pulses),
                energy[s]);
endtask

// common registers, every stage alike apart from the energies
task automatic saturate_setup(input logic [15:0] bias, input logic [15:0] lead);
  for (int s = 0; s < 4; s++) begin
    for (int k = 0; k < 3; k++) set_bias(s, k, bias);
    word_set_thermal(s, 32'd0, 32'd0);
    set_coef(s, 2, 18'd1);
  end
  word_set_shifts(0, 0, 0, 0);
  word_set_all_budgets(E_MAX);
  reg_write(ADDR_DEFER_MAX, 32'd0);
  set_lead(lead);
endtask

// a layer of E = 1 that would take the pair past E_MAX
task automatic saturate_push_extra(input int shot);
  word_pulse_t extra[$];
  extra.push_back(word_pulse(2, 1, 1, 0));
  push_shot(shot);
  word_push_layer(1, 4, extra);
endtask

// last two deposits in one window
task automatic saturate_check_pair(input string name, input logic [47:0] total[4]);
  int last;
  last = word_dep_cycles.size() - 1;
  if (last < 1) begin
    fail($sformatf("%s: %0d deposits, expected the pair", name, last + 1));
    return;
  end
  if (word_dep_cycles[last] / 64 != word_dep_cycles[last-1] / 64)
    fail($sformatf("%s: deposits in cycles %0d and %0d fall in two windows", name,
                   word_dep_cycles[last-1], word_dep_cycles[last]));
  for (int s = 0; s < 4; s++)
    check_value($sformatf("%s open window sum of the pair, stage %0d", name, s),
                49'(word_dep_values[last-1][48*s+:48]) + 49'(word_dep_values[last][48*s+:48]),
                49'(total[s]));
endtask

task automatic saturate_check_published(input string name, input longint since);
  for (int s = 0; s < 4; s++) begin
    if (!cover_published(word_publish_h1, word_publish_cycles, since, s, E_MAX))
      fail($sformatf("%s: H1[%0d] never published at E_MAX", name, s));
    if (!cover_published(word_publish_model, word_publish_cycles, since, s, E_MAX))
      fail($sformatf("%s: MODEL[%0d] never published at E_MAX", name, s));
  end
endtask

// Two layers estimated with zero bias fill a budget of E_MAX between them. Biases and LEAD are
// then committed before either plays, and empty layers ahead of them place the pair so that the
// second deposit meets the publish of the window before.
task automatic test_saturate_commit();
  int first_channels[3] = '{0, 32, 56};
  int second_channels[3] = '{1, 33, 57};
  word_pulse_t first[$];
  word_pulse_t second[$];
  logic [47:0] first_energy[4];
  logic [47:0] second_energy[4];
  longint lead_in_start;
  longint committed;
  int pad;

  word_begin("saturate_commit");
  saturate_pend_seen = '{default: 1'b0};
  saturate_setup(16'd0, 16'd300);
  for (int s = 0; s < 4; s++) begin
    second_energy[s] = 48'h0000_1234_5679 + 48'(s) * 48'h0123_4567_89AB;
    first_energy[s] = E_MAX - second_energy[s];
  end
  saturate_layer(first, first_channels);
  saturate_layer(second, second_channels);
  saturate_coefs(first_channels, first_energy);
  saturate_coefs(second_channels, second_energy);
  word_commit();
  saturate_check_energy("first", first, first_energy);
  saturate_check_energy("second", second, second_energy);

  // first starts at window cycle 13, second deposits at window cycle 29
  push_shot(1);
  push_empty_layer(1, 600);
  while (word_start_cycles.size() == 0) @(posedge clk);
  lead_in_start = word_start_cycles[0];
  pad = int'((64 + 13 - (lead_in_start + 600) % 64) % 64);
  if (pad == 0) pad = 64;
  push_empty_layer(2, pad);
  word_push_layer(3, 8, first);
  word_push_layer(4, 8, second);
  word_wait_admits(4);

  for (int s = 0; s < 4; s++)
    for (int k = 0; k < 3; k++) set_bias(s, k, 16'hFFFF);
  set_lead(16'd400);
  word_commit();

  // the pair keeps the LEAD latched when it closed
  u_gen.lead = 300;
  committed = longint'(u_dut.reg_time);
  saturate_push_extra(2);

  while (word_end_cycles.size() < 4) @(posedge clk);
  wait_cycles(64 * 4);
  if (word_start_cycles.size() != 4) begin
    fail($sformatf("%0d layers started, expected 4", word_start_cycles.size()));
  end else begin
    if (committed >= word_start_cycles[2])
      fail($sformatf("bias commit done in cycle %0d, after the first start in cycle %0d",
                     committed, word_start_cycles[2]));
    check_value("first start, window cycle", word_start_cycles[2] % 64, 13);
  end
  saturate_check_pair("commit", '{default: E_MAX});
  if (word_dep_cycles.size() > 0)
    check_value("second deposit, window cycle", word_dep_cycles[$] % 64, 29);
  saturate_check_published("commit", word_dep_cycles.size() > 0 ? word_dep_cycles[$] : 0);
  for (int s = 0; s < 4; s++)
    if (!saturate_pend_seen[s]) fail($sformatf("commit: D[%0d] never at E_MAX", s));

  word_finish();
  word_check_counters(4, 0, 1);
  word_check_masks(LOG_KIND_ABORT, {4'hF});
endtask

// The pair fills E_MAX together with its bias estimates. A trip while its generators wait out
// LEAD gates them, and the wakes after the clear are charged again, beyond the estimates.
task automatic test_saturate_trip();
  int first_channels[3] = '{0, 32, 56};
  int second_channels[3] = '{1, 33, 57};
  word_pulse_t first[$];
  word_pulse_t second[$];
  logic [47:0] first_energy[4];
  logic [47:0] second_energy[4];
  logic [47:0] estimates[4];
  logic [47:0] pulse_total[4];
  logic [48:0] charged[4];
  logic [31:0] value;
  longint seen;

  word_begin("saturate_trip");
  expect_trip = 1'b1;
  saturate_setup(16'h0100, 16'd300);
  saturate_layer(first, first_channels);
  saturate_layer(second, second_channels);
  for (int s = 0; s < 4; s++) begin
    estimates[s] = word_layer_bias(s, first, 48) + word_layer_bias(s, second, 1);
    second_energy[s] = 48'h0000_0876_5433 + 48'(s) * 48'h0321_0FED_CBA9;
    pulse_total[s] = E_MAX - estimates[s];
    first_energy[s] = pulse_total[s] - second_energy[s];
  end
  saturate_coefs(first_channels, first_energy);
  saturate_coefs(second_channels, second_energy);
  word_commit();
  saturate_check_energy("first", first, first_energy);
  saturate_check_energy("second", second, second_energy);

  // second wakes up to 32 cycles after first behind the wake limit, so first is long enough
  // for both to play back to back
  push_shot(1);
  word_push_layer(1, 48, first);
  word_push_layer(2, 1, second);
  word_wait_admits(2);
  while (gen_power_en === '0) @(posedge clk);
  wait_cycles(150);
  if (word_start_cycles.size() != 0) fail("pair started before the trip");

  u_supply.assert_droop(seen);
  wait_cycles(10);
  u_supply.deassert_droop();
  wait_cycles(10);
  reg_write(ADDR_TRIP_CTRL, 32'h107);
  saturate_push_extra(2);

  while (word_end_cycles.size() < 2) @(posedge clk);
  wait_cycles(64 * 4);
  saturate_check_pair("trip", pulse_total);
  saturate_check_published("trip", word_dep_cycles.size() > 0 ? word_dep_cycles[$] : 0);
  charged = '{default: '0};
  foreach (word_bias_values[i])
    for (int s = 0; s < 4; s++) charged[s] += 49'(word_bias_values[i][48*s+:48]);
  for (int s = 0; s < 4; s++)
    if (charged[s] <= 49'(estimates[s]))
      fail($sformatf("trip: bias charged on stage %0d is %0d, within the estimates %0d", s,
                     charged[s], estimates[s]));

  word_finish();
  word_check_counters(2, 0, 1);
  word_check_masks(LOG_KIND_ABORT, {4'hF});
  reg_read(ADDR_CNT_TRIP, value);
  check_value("TRIPS", value, 1);
endtask

task automatic test_saturate_window();
  test_saturate_commit();
  test_saturate_trip();
endtask

`define MPC_SATURATE_TEST(NAME, CALL) \
  initial begin \
    wait (path_request != ""); \
    if (path_request == NAME) begin \
      path_claimed = 1'b1; \
      CALL; \
      path_done = 1'b1; \
    end \
  end

`MPC_SATURATE_TEST("saturate_window", test_saturate_window())

`undef MPC_SATURATE_TEST
