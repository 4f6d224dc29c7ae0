// directed and random programs for tb_exec

task automatic run_until_stopped(int limit);
  start_run();
  wait_stopped(limit);
endtask

task automatic slow_environment();
  ready_prob = 60;
  stall_prob = 20;
  fetch_fast = 1'b0;
  fetch_next_slow = 20;
endtask

// straight-line stream words leave one a cycle
task automatic test_straight();
  int want  [$];
  int first;
  int tag;
  int shots;
  clear_program();
  start_pc = 0;
  tag = 1;
  for (int shot = 0; shot < 3; shot++) begin
    put(w_shot(tag));
    want.push_back(tag);
    tag++;
    for (int layer = 0; layer < 4; layer++) begin
      put(w_layer(20 + layer * 7, tag));
      want.push_back(tag);
      tag++;
      for (int p = 0; p < layer; p++) begin
        put(w_pulse(tag));
        want.push_back(tag);
        tag++;
      end
      put(w_pulse(tag, 1'b1));
      want.push_back(tag);
      tag++;
    end
  end
  put(w_control(OP_HALT));

  for (int pass = 0; pass < 2; pass++) begin
    first = sent.size();
    if (pass == 1) slow_environment();
    run_until_stopped(2000);
    wait_idle(2000);
    expect_tags("straight line", first, want);
    shots = 0;
    for (int i = first; i < sent.size(); i++) begin
      if (sent[i].beat[63:62] == KIND_SHOT) begin
        expect_count("shot number", int'(sent[i].beat[15:0]), shots);
        shots++;
      end
      if (pass == 0 && i > first && sent[i].cycle != sent[i-1].cycle + 1) begin
        fail($sformatf(
             "straight line: beat %0d left %0d cycles after the one before",
             i - first,
             sent[i].cycle - sent[i-1].cycle
             ));
      end
    end
    if (!m_done || m_err) fail("straight line did not end with DONE");
  end
  env_defaults();

  // short headers that meet the horizon at and near zero
  clear_program();
  put(w_shot(1));
  for (int i = 0; i < 200; i++) begin
    put(w_layer($urandom_range(3) == 0 ? 0 : $urandom_range(4), 2, 1'b1));
    for (int p = 0; p < $urandom_range(3); p++) put(w_pulse(3));
  end
  put(w_control(OP_HALT));
  ready_prob = 70;
  run_until_stopped(3000);
  wait_idle(100);
  env_defaults();

  // enough long layers to saturate the horizon
  clear_program();
  put(w_shot(1));
  put(w_setcnt(0, 300));
  put(w_layer(32'hFFFF, 2, 1'b1));
  put(w_loop(0, 2));
  put(w_control(OP_HALT));
  run_until_stopped(3000);
  if (int'(exe_horizon) < HORIZON_MAX - 1000) begin
    fail($sformatf("horizon 0x%0h after 301 layers of 0xFFFF cycles", exe_horizon));
  end
  wait_idle(100);
endtask

// every control word but MEASURE and BRANCH
task automatic test_control();
  int want  [$];
  int first;
  clear_program();
  start_pc = 0;
  put(w_shot(1));
  put(w_setcnt(0, 2));
  put(w_pulse(10));
  put(w_loop(0, 2));
  put(w_setcnt(1, 1));
  put(w_setcnt(2, 2));
  put(w_pulse(20));
  put(w_loop(2, 6));
  put(w_loop(1, 5));
  put(w_target(OP_CALL, 100));
  put(w_pulse(11));
  put(w_target(OP_JUMP, 14));
  put(w_pulse(999));
  put(w_pulse(998));
  put(w_control(OP_WAIT));
  put(w_setcnt(3, 32'hFF_FFFF));
  put(w_loop(3, 18));
  put(w_pulse(997));
  put(w_pulse(12));
  put(w_control(OP_HALT));
  asm_pc = 100;
  put(w_pulse(30));
  put(w_target(OP_CALL, 110));
  put(w_control(OP_RET));
  asm_pc = 110;
  put(w_pulse(31));
  put(w_target(OP_CALL, 120));
  put(w_control(OP_RET));
  asm_pc = 120;
  put(w_pulse(32));
  put(w_target(OP_CALL, 130));
  put(w_control(OP_RET));
  asm_pc = 130;
  put(w_pulse(33));
  put(w_control(OP_RET));
  want = '{1, 10, 10, 10, 20, 20, 20, 20, 20, 20, 30, 31, 32, 33, 11, 12};
  for (int pass = 0; pass < 3; pass++) begin
    first = sent.size();
    if (pass == 1) slow_environment();
    if (pass == 2) ready_prob = 30;
    run_until_stopped(3000);
    wait_idle(2000);
    expect_tags("control words", first, want);
    if (!m_done || m_err) fail("control words did not end with DONE");
  end
  expect_some("redirect with hit", n_hit);
  expect_some("redirect without hit", n_jump_plain);
  env_defaults();
endtask

// BRANCH in every mode, both ways, with stream and control successors
task automatic test_branch();
  int want[$];
  int first;
  int q0[$];
  int s0[$];
  clear_program();
  start_pc = 0;
  mask_table[0] = 64'h7;
  mask_table[1] = 64'h3;
  pattern_table[1] = 64'h1;
  mask_table[2] = 64'h6;
  pattern_table[2] = 64'h2;
  mask_table[3] = '0;
  pattern_table[3] = '1;
  put(w_shot(1));
  q0 = '{0, 1, 2};
  s0 = '{0, 1, 2};
  put_layer(100, 10, 0, q0, s0);
  put(w_branch_bit(0, 1, 9));
  put(w_pulse(900));
  put(w_pulse(901));
  put(w_pulse(10));
  put(w_branch_bit(1, 1, 13));
  put(w_pulse(11));
  put(w_target(OP_JUMP, 14));
  put(w_pulse(902));
  put(w_branch_parity(0, 0, 17));
  put(w_pulse(903));
  put(w_pulse(904));
  put(w_pulse(12));
  put(w_branch_parity(0, 1, 21));
  put(w_pulse(13));
  put(w_target(OP_JUMP, 22));
  put(w_pulse(905));
  put(w_branch_match(1, 25));
  put(w_pulse(906));
  put(w_pulse(907));
  put(w_pulse(14));
  put(w_branch_match(2, 29));
  put(w_pulse(15));
  put(w_target(OP_JUMP, 30));
  put(w_pulse(908));
  put(w_branch_parity(3, 0, 33));
  put(w_pulse(909));
  put(w_pulse(910));
  put(w_pulse(16));
  put(w_branch_match(3, 37));
  put(w_pulse(911));
  put(w_pulse(912));
  put(w_pulse(17));
  put(w_branch_bit(2, 0, 41));
  put(w_measure(3, 3));
  put(w_branch_bit(3, 1, 43));
  put(w_pulse(913));
  put(w_pulse(914));
  put(w_control(OP_WAIT));
  put(w_pulse(18));
  put(w_control(OP_HALT));
  value_plan[0] = 1;
  value_plan[1] = 0;
  value_plan[2] = 1;
  value_plan[3] = 1;
  want = '{1, 100, 200, 10, 11, 12, 13, 14, 15, 16, 17, 18};
  for (int pass = 0; pass < 3; pass++) begin
    first = sent.size();
    land_prob = 100;
    if (pass == 1) slow_environment();
    if (pass == 2) land_prob = 5;
    run_until_stopped(5000);
    wait_idle(5000);
    expect_tags("branches", first, want);
    if (!m_done || m_err) fail("branches did not end with DONE");
  end
  expect_some("BIT branch", n_mode[MODE_BIT]);
  expect_some("PARITY branch", n_mode[MODE_PARITY]);
  expect_some("MATCH branch", n_mode[MODE_MATCH]);
  expect_some("branch fall-through with its successor", n_take_two);
  env_defaults();
endtask

// one program that ends in a program error, run after a START
task automatic error_case(string what, int cause, int pc, int want[$]);
  int first;
  first = sent.size();
  $display("cycle %0d: %s", cyc, what);
  run_until_stopped(3000);
  expect_error(what, cause, pc);
  land_prob = 100;
  allow_open_landing = 1'b1;
  wait_idle(3000);
  expect_tags(what, first, want);
  env_defaults();
  start_pc = 0;
endtask

task automatic test_errors();
  logic [64:0] w;
  int q[$];
  int s[$];
  int base;

  // reserved opcodes, mode and bits
  for (int op = 0; op < 16; op++) begin
    if (op >= 1 && op <= 9) continue;
    clear_program();
    put(w_shot(1));
    put(w_pulse(2));
    put(w_control(op));
    error_case($sformatf("opcode %0d", op), ERR_RESERVED, 2, '{1, 2});
  end
  begin
    logic [64:0] bad[$];
    w = w_branch_bit(0, 0, 5);
    w[57:56] = 2'd3;
    bad.push_back(w);
    w = w_measure(1, 2);
    w[50] = 1'b1;
    bad.push_back(w);
    w = w_control(OP_WAIT);
    w[0] = 1'b1;
    bad.push_back(w);
    w = w_branch_match(1, 5);
    w[55] = 1'b1;
    bad.push_back(w);
    w = w_target(OP_JUMP, 5);
    w[64] = 1'b1;
    bad.push_back(w);
    w = w_setcnt(1, 5);
    w[24] = 1'b1;
    bad.push_back(w);
    w = w_branch_bit(0, 0, 5);
    w[48] = 1'b1;
    bad.push_back(w);
    w = w_branch_parity(1, 0, 5);
    w[40] = 1'b1;
    bad.push_back(w);
    w = w_loop(1, 5);
    w[11] = 1'b1;
    bad.push_back(w);
    w = w_control(OP_HALT);
    w[64] = 1'b1;
    bad.push_back(w);
    foreach (bad[i]) begin
      clear_program();
      put(w_shot(1));
      put(w_layer(5, 2));
      put(bad[i]);
      error_case($sformatf("reserved bits %0d", i), ERR_RESERVED, 2, '{1, 2, TAG_CANCEL});
    end
  end

  // empty slots
  clear_program();
  put(w_shot(1));
  put(w_branch_bit(40, 1, 5));
  error_case("empty slot", ERR_EMPTY_SLOT, 1, '{1});
  clear_program();
  mask_table[4] = 64'h21;
  put(w_shot(1));
  put(w_measure(0, 0));
  put(w_branch_parity(4, 1, 5));
  land_prob = 20;
  error_case("empty slot in a mask", ERR_EMPTY_SLOT, 2, '{1});

  // waits that only the open layer could end
  clear_program();
  put(w_shot(1));
  put(w_layer(5, 2));
  put(w_measure(0, 7));
  put(w_measure(1, 7));
  error_case("MEASURE on an open slot", ERR_OPEN_WAIT, 3, '{1, 2, TAG_CANCEL});
  clear_program();
  put(w_shot(1));
  put(w_layer(5, 2));
  for (int i = 0; i < 5; i++) put(w_measure(4, 10 + i));
  error_case("MEASURE on a queue of open measurements", ERR_OPEN_WAIT, 6, '{1, 2, TAG_CANCEL});
  clear_program();
  put(w_shot(1));
  put(w_layer(5, 2));
  put(w_measure(0, 30));
  put(w_branch_bit(30, 1, 9));
  error_case("BRANCH on an open slot", ERR_OPEN_WAIT, 3, '{1, 2, TAG_CANCEL});
  clear_program();
  put(w_shot(1));
  put(w_measure(0, 31));
  put(w_layer(5, 2));
  put(w_measure(0, 30));
  put(w_branch_parity(5, 1, 9));
  mask_table[5] = (64'd1 << 30) | (64'd1 << 31);
  error_case("BRANCH on an open slot behind a pending one", ERR_OPEN_WAIT, 4, '{1, 2, TAG_CANCEL});
  clear_program();
  put(w_shot(1));
  put(w_layer(5, 2));
  put(w_measure(0, 30));
  put(w_control(OP_WAIT));
  error_case("WAIT on the open layer", ERR_OPEN_WAIT, 3, '{1, 2, TAG_CANCEL});
  clear_program();
  put(w_shot(1));
  put(w_layer(5, 2));
  put(w_measure(0, 30));
  put(w_control(OP_HALT));
  error_case("HALT on the open layer", ERR_OPEN_WAIT, 3, '{1, 2, TAG_CANCEL});
  clear_program();
  put(w_shot(1));
  put(w_layer(5, 2));
  put(w_measure(0, 30));
  put(w_shot(3));
  error_case("shot header on the open layer", ERR_OPEN_WAIT, 3, '{1, 2, TAG_CANCEL});

  // a queue full of mixed measurements only waits
  n_measure = 0;
  clear_program();
  put(w_shot(1));
  put(w_measure(4, 20));
  put(w_layer(5, 2));
  for (int i = 0; i < 4; i++) put(w_measure(4, 21 + i));
  put(w_pulse(3, 1'b1));
  put(w_control(OP_HALT));
  start_run();
  steps(30);
  if (m_err || !m_run) fail("mixed queue: the fifth MEASURE did not wait");
  land_requests.push_back(4);
  steps(10);
  if (n_measure != 5) fail("mixed queue: the fifth MEASURE did not follow the landing");
  land_prob = 100;
  wait_stopped(200);
  wait_idle(500);
  if (m_err || !m_done) fail("mixed queue did not end with DONE");
  env_defaults();

  // return stack
  clear_program();
  put(w_shot(1));
  put(w_target(OP_CALL, 10));
  for (int level = 0; level < 4; level++) begin
    asm_pc = 10 * (level + 1);
    put(w_pulse(10 + level));
    put(w_target(OP_CALL, 10 * (level + 2)));
  end
  error_case("fifth CALL", ERR_STACK_OVERFLOW, 41, '{1, 10, 11, 12, 13});
  clear_program();
  put(w_shot(1));
  put(w_pulse(2));
  put(w_control(OP_RET));
  error_case("RET on an empty stack", ERR_STACK_UNDERFLOW, 2, '{1, 2});

  // the last word
  clear_program();
  start_pc = 2040;
  asm_pc   = 2040;
  put(w_shot(1));
  for (int i = 0; i < 7; i++) put(w_pulse(2 + i));
  error_case("run past the last word", ERR_PC_OVERRUN, 32'h800, '{1, 2, 3, 4, 5, 6, 7, 8});
  clear_program();
  start_pc = 2044;
  asm_pc   = 2044;
  put(w_shot(1));
  put(w_pulse(2));
  put(w_pulse(3));
  put(w_target(OP_CALL, 1000));
  asm_pc = 1000;
  put(w_pulse(4));
  put(w_control(OP_RET));
  error_case("return past the last word", ERR_PC_OVERRUN, 32'h800, '{1, 2, 3, 4});
  clear_program();
  start_pc = 2040;
  asm_pc   = 2040;
  put(w_shot(1));
  put(w_measure(0, 0));
  for (int i = 0; i < 5; i++) put(w_pulse(2 + i));
  put(w_branch_bit(0, 1, 100));
  value_plan[0] = 0;
  land_prob = 100;
  overrun_next_valid = 1'b1;
  f_garbage = w_pulse(777);
  error_case("BRANCH falling through the last word", ERR_PC_OVERRUN, 32'h800, '{1, 2, 3, 4, 5, 6});
  f_garbage = random_word();
  clear_program();
  start_pc = 2047;
  asm_pc   = 2047;
  put(w_layer(9, 1));
  error_case("layer open at the last word", ERR_PC_OVERRUN, 32'h800, '{1, TAG_CANCEL});
  for (int cause = 1; cause <= 6; cause++)
    expect_some($sformatf("error cause %0d", cause), n_cause[cause]);
  env_defaults();
endtask

// a shot header waits for every pending measurement
task automatic test_barrier();
  int q[$];
  int s[$];
  int first;
  int shot_index;
  clear_program();
  put(w_shot(1));
  q = '{0, 1};
  s = '{0, 1};
  put_layer(10, 5, 0, q, s);
  put(w_shot(2));
  put(w_layer(5, 20, 1'b1));
  put(w_measure(2, 2));
  put(w_control(OP_WAIT));
  put(w_pulse(30));
  put(w_control(OP_HALT));
  first = sent.size();
  start_run();
  steps(40);
  if (n_wait_barrier == 0) fail("shot header did not wait");
  land_requests.push_back(1);
  steps(10);
  land_requests.push_back(0);
  steps(1);
  while (land_requests.size() > 0) step();
  steps(5);
  shot_index = -1;
  for (int i = first; i < sent.size(); i++) if (tag_of(sent[i].beat) == 2) shot_index = i;
  if (shot_index < 0) fail("second shot header never sent");
  else expect_count("second shot header cycle", sent[shot_index].cycle, last_resolve_cycle + 2);
  steps(20);
  land_requests.push_back(2);
  wait_stopped(200);
  wait_idle(200);
  expect_tags("barrier", first, '{1, 10, 110, 2, 20, 30});
  if (!m_done) fail("barrier program did not end with DONE");
  expect_count("shots", int'(sent[shot_index].beat[15:0]), 1);
  env_defaults();
endtask

// STOP, START and ABANDON in their orders
task automatic test_stop();
  int first;
  int q[$];
  int s[$];

  // STOP while a BRANCH waits
  clear_program();
  put(w_shot(1));
  put(w_measure(0, 0));
  put(w_branch_bit(0, 1, 5));
  put(w_pulse(2));
  put(w_control(OP_HALT));
  put(w_pulse(3));
  put(w_control(OP_HALT));
  first = sent.size();
  start_run();
  steps(20);
  if (n_branch_wait == 0) fail("branch did not wait");
  req_stop = 1'b1;
  steps(3);
  if (m_run || m_owed) fail("STOP did not stop the waiting branch");
  land_requests.push_back(0);
  wait_idle(100);
  expect_tags("stop at a branch", first, '{1});

  // STOP inside an open layer with the output path full, START held until idle
  clear_program();
  put(w_shot(1));
  put(w_layer(30, 2));
  put(w_measure(0, 1));
  put(w_measure(1, 2));
  for (int i = 0; i < 10; i++) put(w_pulse(10 + i));
  put(w_pulse(20, 1'b1));
  put(w_control(OP_HALT));
  first = sent.size();
  start_run();
  steps(8);
  ready_prob = 0;
  steps(10);
  req_stop = 1'b1;
  steps(10);
  if (!m_owed) fail("no cancel owed after STOP in an open layer");
  req_start = 1'b1;
  steps(5);
  if (!m_held) fail("START not held while stopping");
  ready_prob = 100;
  steps(3);
  land_prob = 100;
  while (!m_run) step();
  if (n_start_held == 0) fail("START was never held");
  wait_stopped(500);
  wait_idle(500);
  begin
    int want[$];
    int cancel_at;
    want = '{1, 2};
    cancel_at = -1;
    for (int i = first; i < sent.size(); i++) if (tag_of(sent[i].beat) == TAG_CANCEL) cancel_at = i;
    if (cancel_at < 0) fail("no cancel beat after STOP");
    for (int i = first + 2; i < cancel_at; i++) want.push_back(10 + i - first - 2);
    want.push_back(TAG_CANCEL);
    want = {want, 1, 2};
    for (int i = 0; i < 10; i++) want.push_back(10 + i);
    want.push_back(20);
    expect_tags("stop in a layer", first, want);
  end
  if (n_cancelled < 2) fail("cancelled records missing");
  env_defaults();

  // a cancel beat still owed does not hold a START back, and leaves ahead of the new run
  clear_program();
  put(w_shot(1));
  put(w_layer(5, 2));
  for (int i = 0; i < 6; i++) put(w_pulse(10 + i));
  put(w_pulse(20, 1'b1));
  put(w_control(OP_HALT));
  first = sent.size();
  start_run();
  steps(4);
  ready_prob = 0;
  steps(10);
  req_stop = 1'b1;
  steps(3);
  if (!m_owed || m_run) fail("no cancel owed behind a stalled stream");
  if (exe_idle !== 1'b1) fail("not idle with only a cancel beat owed");
  req_start = 1'b1;
  steps(5);
  if (!m_run || m_held) fail("START held behind an owed cancel beat");
  if (n_cancel != 1) fail("cancel beat issued with the stream stalled");
  ready_prob = 100;
  wait_stopped(500);
  wait_idle(500);
  begin
    int want[$];
    int cancel_at;
    want = '{1, 2};
    cancel_at = -1;
    for (int i = first; i < sent.size(); i++) if (tag_of(sent[i].beat) == TAG_CANCEL) cancel_at = i;
    for (int i = first + 2; i < cancel_at; i++) want.push_back(10 + i - first - 2);
    want.push_back(TAG_CANCEL);
    want = {want, 1, 2, 10, 11, 12, 13, 14, 15, 20};
    expect_tags("START behind a cancel beat", first, want);
  end
  env_defaults();

  // START and STOP in one write, START while running, STOP clearing a held START
  req_start = 1'b1;
  req_stop  = 1'b1;
  steps(3);
  if (m_run || m_held) fail("START with STOP took effect");
  clear_program();
  put(w_shot(1));
  put(w_measure(0, 0));
  put(w_control(OP_WAIT));
  put(w_control(OP_HALT));
  start_run();
  steps(5);
  req_start = 1'b1;
  steps(3);
  if (m_held) fail("START while running was held");
  req_stop = 1'b1;
  steps(3);
  req_start = 1'b1;
  steps(3);
  if (!m_held) fail("START with a measurement pending not held");
  req_stop = 1'b1;
  steps(2);
  if (m_held) fail("STOP did not clear the held START");
  land_requests.push_back(0);
  wait_idle(100);
  steps(5);
  if (m_run) fail("cleared START ran");
  land_requests.delete();
  env_defaults();
endtask

// ABANDON while stopped, with START in the same write
task automatic test_abandon();
  clear_program();
  put(w_shot(1));
  for (int i = 0; i < 8; i++) put(w_measure(i, 8 * i));
  put(w_control(OP_HALT));
  start_run();
  steps(30);
  req_abandon = 1'b1;
  steps(3);
  if (n_abandon != 0) fail("ABANDON while running acted");
  req_stop = 1'b1;
  steps(3);
  req_abandon = 1'b1;
  req_start   = 1'b1;
  step();
  step();
  if (!m_held) fail("START with ABANDON not held");
  begin
    int waited;
    waited = 0;
    while (!m_run && waited < 100) begin
      step();
      waited++;
    end
  end
  if (n_cancelled != 8)
    fail($sformatf("%0d cancelled records after ABANDON, expected 8", n_cancelled));
  if (!m_run) begin
    steps(5);
    if (!m_run) fail("held START did not run after ABANDON");
  end
  req_stop = 1'b1;
  steps(3);
  req_abandon = 1'b1;
  land_prob   = 40;
  wait_idle(200);
  env_defaults();
endtask

// a lost slot takes the recovery path from inside a CALL, again and again
task automatic test_recover();
  int first;
  int q[$];
  int s[$];
  clear_program();
  start_pc   = 0;
  recover_pc = 200;
  put(w_shot(1));
  put(w_setcnt(0, 5));
  put(w_target(OP_CALL, 10));
  put(w_pulse(50));
  put(w_control(OP_HALT));
  asm_pc = 10;
  put(w_target(OP_CALL, 20));
  put(w_control(OP_RET));
  asm_pc = 20;
  q = '{0};
  s = '{0};
  put_layer(300, 8, 0, q, s);
  put(w_layer(8, 310));
  put(w_measure(1, 1));
  put(w_measure(2, 2));
  put(w_branch_bit(0, 1, 30));
  put(w_pulse(311, 1'b1));
  put(w_control(OP_RET));
  asm_pc = 30;
  put(w_pulse(312, 1'b1));
  put(w_control(OP_RET));
  asm_pc = 200;
  put(w_control(OP_WAIT));
  put(w_shot(2));
  put(w_loop(0, 2));
  put(w_pulse(60));
  put(w_control(OP_HALT));

  lose_plan[0] = 1'b1;
  land_prob = 100;
  first = sent.size();
  run_until_stopped(5000);
  wait_idle(1000);
  if (m_err || !m_done) fail("recovery program did not end with DONE");
  expect_count("recoveries", n_recover, 6);
  begin
    int want[$];
    for (int i = 0; i < 6; i++) begin
      want.push_back(i == 0 ? 1 : 2);
      want = {want, 300, 400, 310, TAG_CANCEL};
    end
    want = {want, 2, 60};
    expect_tags("recovery", first, want);
  end

  // the same with stalls on the stream, and then the branch resolving both ways
  slow_environment();
  land_prob = 60;
  lose_plan[0] = 1'b1;
  run_until_stopped(20000);
  wait_idle(2000);
  expect_count("recoveries", n_recover, 12);
  lose_plan[0] = 1'b0;
  value_plan[0] = 1;
  first = sent.size();
  run_until_stopped(5000);
  wait_idle(1000);
  expect_tags("no recovery", first, '{1, 300, 400, 310, 312, 50});
  expect_count("recoveries", n_recover, 12);
  env_defaults();
endtask

// a MEASURE burst against the last free result entry
task automatic test_fifo();
  int pop_cycle;
  clear_program();
  put(w_shot(1));
  for (int i = 0; i < 127; i++) put(w_measure(i % 32, i % 64));
  put(w_measure(5, 50));
  put(w_measure(6, 51));
  put(w_measure(7, 52));
  put(w_measure(8, 53));
  put(w_control(OP_WAIT));
  put(w_control(OP_HALT));
  pop_prob  = 0;
  land_prob = 100;
  start_run();
  while (m_free != 0) step();
  steps(30);
  if (n_wait_free == 0) fail("MEASURE did not wait for a free entry");
  if (m_free != 0 || n_measure != 128) fail($sformatf("%0d measurements issued", n_measure));
  pop_prob = 100;
  while (!res_pop) step();
  pop_cycle = cyc;
  while (n_measure < 129) step();
  expect_count("MEASURE after the first pop", last_meas_issue_cycle, pop_cycle + 1);
  wait_stopped(2000);
  wait_idle(2000);
  if (!m_done) fail("FIFO program did not end with DONE");
  env_defaults();
endtask

// a MEASURE burst against a qubit queue with one place left, and a slot freed in the cycle
// a MEASURE wants it
task automatic test_queue();
  clear_program();
  put(w_shot(1));
  put(w_measure(5, 10));
  put(w_measure(5, 11));
  put(w_measure(5, 12));
  put(w_measure(5, 13));
  put(w_measure(5, 14));
  put(w_measure(6, 15));
  put(w_measure(7, 20));
  put(w_measure(8, 20));
  put(w_control(OP_WAIT));
  put(w_control(OP_HALT));
  start_run();
  steps(20);
  if (n_measure != 4) fail($sformatf("%0d measurements with a queue of four", n_measure));
  land_requests.push_back(5);
  while (land_requests.size() > 0) step();
  step();
  expect_count("MEASURE after the queue place freed", last_meas_issue_cycle,
               last_resolve_cycle + 1);
  steps(10);
  if (n_measure != 7) fail($sformatf("%0d measurements before the slot frees", n_measure));
  land_requests.push_back(7);
  while (land_requests.size() > 0) step();
  step();
  expect_count("MEASURE after the slot freed", last_meas_issue_cycle, last_resolve_cycle + 1);
  land_prob = 100;
  wait_stopped(200);
  wait_idle(200);
  expect_some("MEASURE waiting on a full queue", n_wait_queue);
  expect_some("MEASURE waiting on a busy slot", n_wait_slot);
  env_defaults();
endtask

// result to chosen word: the successor is loaded in the cycle after the resolve strobe
task automatic feedback_case(int mode, bit taken, int successor, int delay);
  int first;
  int q[$];
  int s[$];
  int want_tag;
  int branch_at;
  bit found;
  bit waited;
  logic [64:0] after;
  clear_program();
  mask_table[6] = 64'h18;
  pattern_table[6] = taken ? 64'h10 : 64'h08;
  put(w_shot(1));
  q = '{3, 4};
  s = '{3, 4};
  put_layer(10, 4, 0, q, s);
  put(w_pulse(12));
  branch_at = asm_pc;
  case (mode)
    MODE_BIT: put(w_branch_bit(4, 1, branch_at + 5));
    MODE_PARITY: put(w_branch_parity(6, 1, branch_at + 5));
    default: put(w_branch_match(6, branch_at + 5));
  endcase
  case (successor)
    0: after = w_pulse(20);
    1: after = w_shot(20);
    default: after = w_control(OP_WAIT);
  endcase
  put(after);
  put(w_pulse(21));
  put(w_control(OP_HALT));
  put(w_control(OP_HALT));
  asm_pc = branch_at + 5;
  if (successor == 0) put(w_pulse(30));
  else if (successor == 1) put(w_shot(30));
  else put(w_control(OP_WAIT));
  put(w_pulse(31));
  put(w_control(OP_HALT));
  value_plan[3] = 0;
  value_plan[4] = taken ? 1 : 0;
  want_tag = successor == 2 ? (taken ? 31 : 21) : (taken ? 30 : 20);
  first = sent.size();
  start_run();
  steps(delay);
  land_requests.push_back(3);
  land_requests.push_back(4);
  while (land_requests.size() > 0) step();
  waited = last_branch_wait_cycle == last_resolve_cycle;
  steps(10);
  found = 1'b0;
  for (int i = first; i < sent.size(); i++) begin
    if (tag_of(sent[i].beat) == want_tag) begin
      found = 1'b1;
      if (waited && successor != 2) n_feedback_timed++;
      if (waited && successor != 2 && sent[i].cycle != last_resolve_cycle + 2) begin
        fail($sformatf(
             "feedback mode %0d taken %b successor %0d delay %0d: chosen word valid %0d cycles after the strobe",
             mode,
             taken,
             successor,
             delay,
             sent[i].cycle - last_resolve_cycle
             ));
      end
    end
  end
  if (!found) fail("feedback: chosen word never sent");
  wait_stopped(200);
  wait_idle(200);
endtask

task automatic test_feedback();
  for (int mode = 0; mode < 3; mode++) begin
    for (int taken = 0; taken < 2; taken++) begin
      for (int successor = 0; successor < 3; successor++) begin
        feedback_case(mode, taken[0], successor, 30);
      end
    end
  end
  // the last bit lands around the cycle the branch reaches the head
  for (int delay = 0; delay < 14; delay++) begin
    feedback_case(MODE_BIT, delay[0], 0, delay);
    feedback_case(MODE_MATCH, delay[1], 0, delay);
  end
  expect_some("branch fall-through with its successor", n_take_two);
  expect_some("branch taken with a hit", n_hit);
  expect_some("feedback timed from the last strobe", n_feedback_timed);
  $display("feedback: %0d cases timed at two cycles from the resolve strobe", n_feedback_timed);
endtask

// stream words on both sides of a taken transfer are at most three cycles apart
task automatic test_jump_idle();
  int pairs[$];
  int at[int];
  int first;
  clear_program();
  put(w_shot(1));
  put(w_pulse(2));
  put(w_target(OP_JUMP, 10));
  asm_pc = 10;
  put(w_pulse(3));
  put(w_target(OP_CALL, 30));
  put(w_pulse(5));
  put(w_setcnt(0, 3));
  put(w_pulse(6));
  put(w_loop(0, 14));
  put(w_pulse(7));
  put(w_measure(0, 0));
  put(w_pulse(8));
  put(w_control(OP_WAIT));
  put(w_pulse(9));
  put(w_branch_bit(0, 1, 40));
  put(w_pulse(10));
  put(w_control(OP_HALT));
  asm_pc = 30;
  put(w_pulse(4));
  put(w_control(OP_RET));
  asm_pc = 40;
  put(w_pulse(11));
  put(w_target(OP_JUMP, 50));
  asm_pc = 50;
  put(w_target(OP_JUMP, 60));
  asm_pc = 60;
  put(w_pulse(12));
  put(w_control(OP_HALT));
  pairs = '{2, 3, 3, 4, 4, 5, 6, 6, 9, 11};
  value_plan[0] = 1;
  land_prob = 100;
  // fetch may leave a bubble behind a hit, which is before the transfer and not its cost
  hit_bubble = 1'b0;
  for (int pass = 0; pass < 4; pass++) begin
    fetch_fast = pass < 2;
    ready_prob = 100;
    first = sent.size();
    run_until_stopped(2000);
    wait_idle(500);
    at.delete();
    for (int i = first; i < sent.size(); i++) begin
      int tag;
      tag = tag_of(sent[i].beat);
      if (tag == 6 && at.exists(6) && !at.exists(66)) at[66] = sent[i].cycle;
      else if (tag != 6 && !at.exists(tag) || !at.exists(6)) at[tag] = sent[i].cycle;
    end
    for (int i = 0; i < pairs.size(); i += 2) begin
      int from_cycle;
      int to_cycle;
      from_cycle = at.exists(pairs[i]) ? at[pairs[i]] : -100;
      to_cycle = pairs[i+1] == 6 ?
          (at.exists(66) ? at[66] : 100000) : (at.exists(pairs[i+1]) ? at[pairs[i+1]] : 100000);
      if (to_cycle - from_cycle > 3) begin
        fail($sformatf(
             "transfer from beat %0d to beat %0d left %0d idle cycles",
             pairs[i],
             pairs[i+1],
             to_cycle - from_cycle - 1
             ));
      end
    end
  end
  env_defaults();
endtask

// a resolve strobe for an open-layer measurement around the cycle its cancel beat issues, with
// the output path full when the sequencer stops
task automatic cancel_race(int offset, int stop_kind);
  clear_program();
  recover_pc = 100;
  put(w_shot(1));
  put(w_measure(2, 9));
  put(w_layer(10, 2));
  for (int i = 0; i < 6; i++) put(w_pulse(10 + i));
  put(w_measure(0, 0));
  put(w_measure(1, 1));
  put(w_measure(0, 2));
  case (stop_kind)
    0: put(w_pulse(16));
    1: put(w_control(0));
    default: put(w_branch_bit(9, 1, 30));
  endcase
  put(w_pulse(20, 1'b1));
  put(w_control(OP_HALT));
  asm_pc = 100;
  put(w_shot(3));
  put(w_control(OP_HALT));
  lose_plan[9] = 1'b1;
  allow_open_landing = 1'b1;
  start_run();
  if (stop_kind == 2) land_requests.push_back(2);
  wait_head(7, 200);
  ready_prob = 0;
  wait_head(12, 20);
  if (stop_kind == 0) begin
    req_stop = 1'b1;
    step();
  end
  if (!m_owed || m_path.size() != 2) begin
    fail($sformatf(
         "cancel race %0d/%0d: no cancel owed behind a full output path", offset, stop_kind));
  end
  // the path drains in the first cycle with tready, and the cancel beat issues in the next
  ready_prob = 100;
  for (int i = -1; i <= 3; i++) begin
    if (i == offset) land_requests.push_back(0);
    step();
    if (i == 0 && !x_cancel)
      fail($sformatf("cancel race %0d/%0d: cancel beat late", offset, stop_kind));
  end
  steps(2);
  if (t_known[0] != (offset <= 1) || t_lost[0] != (offset > 1)) begin
    fail($sformatf(
         "cancel race %0d/%0d: slot 0 known %b lost %b", offset, stop_kind, t_known[0], t_lost[0]));
  end
  land_prob = 100;
  wait_stopped(300);
  wait_idle(300);
  land_requests.delete();
  env_defaults();
endtask

task automatic test_hazards();
  for (int kind = 0; kind < 3; kind++) begin
    for (int offset = -1; offset <= 3; offset++) cancel_race(offset, kind);
  end
  expect_some("cancel beat", n_cancel);
  expect_some("cancelled record", n_cancelled);
  expect_some("skid buffer full", n_skid);
  env_defaults();
endtask

// structured random programs
int gen_tag = 1000;

function automatic int next_tag();
  gen_tag += 10;
  return gen_tag;
endfunction

task automatic gen_layer(int measures, int first_slot, int slot_span);
  int used_slot [int];
  int used_qubit[int];
  int pulses;
  int tag;
  tag = next_tag();
  if ($urandom_range(9) == 0) begin
    put(w_layer($urandom_range(60), tag, 1'b1));
    return;
  end
  put(w_layer($urandom_range(3) == 0 ? $urandom_range(5000) : $urandom_range(80), tag));
  pulses = $urandom_range(4);
  for (int i = 0; i < pulses; i++) put(w_pulse(tag + 1 + i));
  for (int i = 0; i < measures; i++) begin
    int slot;
    int qubit;
    slot  = first_slot + $urandom_range(slot_span - 1);
    qubit = $urandom_range(NUM_QUBITS - 1);
    if (used_slot.exists(slot)) continue;
    if (used_qubit.exists(qubit) && used_qubit[qubit] >= QUEUE_DEPTH) continue;
    used_slot[slot]   = 1;
    used_qubit[qubit] = used_qubit.exists(qubit) ? used_qubit[qubit] + 1 : 1;
    put(w_measure(qubit, slot));
  end
  put(w_pulse(tag + 9, 1'b1));
endtask

task automatic gen_item(int depth, bit allow_call);
  int pick;
  int at;
  int jump_at;
  pick = $urandom_range(99);
  if (pick < 35) begin
    gen_layer($urandom_range(3), 8, 54);
  end else if (pick < 45) begin
    put(w_measure($urandom_range(NUM_QUBITS - 1), 8 + $urandom_range(53)));
  end else if (pick < 65) begin
    case ($urandom_range(
        2
    ))
      0: at = emit(w_branch_bit($urandom_range(7), $urandom_range(1), 0));
      1: at = emit(w_branch_parity($urandom_range(7), $urandom_range(1), 0));
      default: at = emit(w_branch_match($urandom_range(7), 0));
    endcase
    if ($urandom_range(3) == 0) put(w_shot(next_tag()));
    gen_layer($urandom_range(2), 8, 54);
    jump_at = emit(w_target(OP_JUMP, 0));
    patch_target(at, asm_pc);
    gen_layer($urandom_range(2), 8, 54);
    patch_target(jump_at, asm_pc);
  end else if (pick < 75 && allow_call) begin
    put(w_target(OP_CALL, 1000 + 100 * $urandom_range(2)));
  end else if (pick < 80) begin
    put(w_control(OP_WAIT));
  end else if (pick < 90) begin
    put(w_setcnt(1, $urandom_range(3)));
    at = asm_pc;
    gen_layer($urandom_range(2), 8, 54);
    put(w_loop(1, at));
  end else begin
    for (int i = 0; i < 3; i++) put(w_pulse(next_tag()));
  end
endtask

task automatic gen_program();
  int top;
  int bottom_jumps[$];
  int bottom;
  int items;
  int error_at;
  clear_program();
  start_pc   = 0;
  recover_pc = 1500;
  for (int m = 0; m < NUM_MASKS; m++) begin
    mask_table[m] = 64'($urandom_range(255));
    pattern_table[m] = {$urandom, $urandom};
  end
  mask_table[7] = '0;
  put(w_setcnt(0, 2 + $urandom_range(6)));
  top = asm_pc;
  put(w_shot(next_tag()));
  // slots 0 to 7 are measured at the start of every shot, so branches never read an empty slot
  put(w_layer($urandom_range(100), next_tag()));
  for (int s = 0; s < 8; s++) put(w_measure(s * 3 + $urandom_range(2), s));
  put(w_pulse(next_tag(), 1'b1));
  items = 3 + $urandom_range(8);
  error_at = $urandom_range(4) == 0 ? $urandom_range(items - 1) : -1;
  for (int i = 0; i < items; i++) begin
    if (i == error_at) begin
      case ($urandom_range(
          4
      ))
        0: put(w_control(11 + $urandom_range(4)));
        1: put(w_control(OP_RET));
        2: put(w_branch_bit(62, 0, 0));
        3: begin
          put(w_layer(5, next_tag()));
          put(w_measure(1, 61));
          put(w_control(OP_WAIT));
        end
        default: put(w_measure(1, 2) | (65'd1 << 64));
      endcase
    end
    gen_item(0, 1'b1);
  end
  bottom = emit(w_loop(0, top));
  put(w_pulse(next_tag()));
  put(w_control(OP_HALT));

  // subroutines, the last calling the first two levels deep at most
  for (int sub = 0; sub < 3; sub++) begin
    asm_pc = 1000 + 100 * sub;
    for (int i = 0; i < 1 + $urandom_range(2); i++) gen_item(1, 1'b0);
    if (sub < 2 && $urandom_range(1) == 1) put(w_target(OP_CALL, 1000 + 100 * (sub + 1)));
    put(w_control(OP_RET));
  end

  asm_pc = 1500;
  if ($urandom_range(1) == 1) put(w_control(OP_WAIT));
  put(w_shot(next_tag()));
  gen_layer(0, 8, 54);
  put(w_target(OP_JUMP, bottom));
endtask

task automatic random_environment();
  ready_prob = 40 + $urandom_range(60);
  stall_prob = $urandom_range(3) == 0 ? $urandom_range(20) : 0;
  pop_prob = 30 + $urandom_range(70);
  land_prob = 5 + $urandom_range(60);
  loss_prob = $urandom_range(2) == 0 ? 0 : $urandom_range(30);
  allow_open_landing = $urandom_range(9) == 0;
  fetch_fast = $urandom_range(1) == 1;
  fetch_next_slow = $urandom_range(30);
  for (int s = 0; s < NUM_SLOTS; s++) lose_plan[s] = 1'b0;
endtask

task automatic test_random(int programs);
  int limit;
  int waited;
  for (int p = 0; p < programs; p++) begin
    gen_program();
    random_environment();
    start_run();
    waited = 0;
    while (m_run || m_owed) begin
      step();
      waited++;
      if ($urandom_range(9999) < 3) req_stop = 1'b1;
      if ($urandom_range(9999) < 5) req_start = 1'b1;
      if ($urandom_range(9999) < 5) req_abandon = 1'b1;
      if ($urandom_range(999) < 2) pop_prob = pop_prob == 0 ? 100 : 0;
      if ($urandom_range(999) < 2) land_prob = land_prob == 0 ? 50 : 0;
      if (waited > 200000) $fatal(1, "cycle %0d: random program %0d did not stop", cyc, p);
    end
    if ($urandom_range(2) == 0) req_abandon = 1'b1;
    if ($urandom_range(2) == 0) req_start = 1'b1;
    land_prob = 50;
    pop_prob  = 100;
    steps(3);
    if (m_run) begin
      req_stop = 1'b1;
      steps(2);
    end
    wait_idle(20000);
    steps($urandom_range(5));
  end
  expect_some("recovery", n_recover);
  expect_some("cancel beat", n_cancel);
  expect_some("branch with its successor", n_take_two + n_hit);
endtask

task automatic run_test(string name);
  case (name)
    "straight": test_straight();
    "control": test_control();
    "branch": test_branch();
    "errors": test_errors();
    "barrier": test_barrier();
    "stop": test_stop();
    "abandon": test_abandon();
    "recover": test_recover();
    "fifo": test_fifo();
    "queue": test_queue();
    "feedback": test_feedback();
    "jump_idle": test_jump_idle();
    "hazards": test_hazards();
    "random": test_random(200);
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
