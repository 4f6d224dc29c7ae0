// Small programs whose outcome is worked out by hand from the rules, run through the model
// before every test.
class fbs_selftest;
  fbs_model model;
  int       failures;
  string    name;

  function void check(bit condition, string text);
    if (!condition) begin
      failures++;
      $error("model self-test %s: %s", name, text);
    end
  endfunction

  function void fresh(string test_name);
    name = test_name;
    model = new();
    model.weight_i[3] = 16'd1;
    model.threshold[3] = 32'd100;
    model.weight_q[5] = 16'hFFFF;
    model.threshold[5] = 32'hFFFF_FFF0;
  endfunction

  function void start(int address);
    model.start_pc = address;
    model.ctrl_write(1, 0, 0);
    model.run();
  endfunction

  function logic [63:0] beat(int index);
    if (index >= model.beats.size()) return 'x;
    return model.beats[index].data;
  endfunction

  function void expect_error(int cause, int address, string text);
    check(!model.running && model.status_error, {text, ": no program error"});
    check(model.error_cause == ERR_CAUSE_W'(cause), $sformatf(
          "%s: cause %0d, expected %0d", text, model.error_cause, cause));
    check(model.error_pc == PC_W'(address), $sformatf(
          "%s: error pc %0h, expected %0h", text, model.error_pc, address));
    check(model.irq_status[IRQ_ERROR_BIT], {text, ": no error interrupt"});
  endfunction

  // active reset: measure, branch on the state, shot numbers
  function void branch_and_shots();
    fresh("branch");
    model.prog[10] = fbs_shot('0, 16'hABCD, 0);
    model.prog[11] = fbs_layer(16'd5, 16'd10, '0, 0);
    model.prog[12] = fbs_measure(3, 7);
    model.prog[13] = fbs_pulse(62'h123, 1);
    model.prog[14] = fbs_branch_bit(7, 1, 17);
    model.prog[15] = fbs_layer(16'd6, 16'd4, '0, 1);
    model.prog[16] = fbs_jump(18);
    model.prog[17] = fbs_layer(16'd7, 16'd4, '0, 1);
    model.prog[18] = fbs_shot('0, 16'h5555, 1);
    model.prog[19] = fbs_halt();
    start(10);
    check(model.running && model.blocked && model.wait_kind == WAIT_BRANCH,
          "not waiting at BRANCH");
    check(model.pc == 14 && model.beats.size() == 3 && model.pending == 1, "wrong place to wait");
    check(beat(0) == 64'h8000_0000_0000_0000, "first shot header does not carry 0");
    check(model.beats[2].last && model.meas[0].close_beat == 2, "layer not closed by its LAST");
    check(model.claim(5, 3, FATE_SCHEDULED) == 0, "claim");
    model.land(3, 16'd101, 16'd0, 5, 1);
    model.run();
    check(!model.running && model.status_done && model.irq_status[IRQ_DONE_BIT], "no HALT");
    check(model.beats.size() == 5 && beat(3) [31:16] == 16'd7, "branch on state 1 not taken");
    check(beat(4) == 64'h8000_0000_0000_0001 && model.beats[4].last, "second shot header");
    check(model.results.size() == 1 && model.results[0] == fbs_record(
          0, 0, 1, 3, 7, 16'd0, 16'd101, 16'd0), "result record");
    check(model.count_shots == 2 && model.count_records == 1 && model.fifo_held == 1, "counters");
    check(model.status_word() == 32'h11, "status after HALT");

    // P = T exactly reads 0
    fresh("threshold");
    model.prog[0] = fbs_shot('0, '0, 0);
    model.prog[1] = fbs_layer(16'd1, 16'd1, '0, 0);
    model.prog[2] = fbs_measure(5, 2);
    model.prog[3] = fbs_pulse('0, 1);
    model.prog[4] = fbs_branch_bit(2, 0, 6);
    model.prog[5] = fbs_pulse('0, 0);
    model.prog[6] = fbs_halt();
    start(0);
    void'(model.claim(1, 5, FATE_SCHEDULED));
    model.land(5, 16'h1234, 16'd16, 1, 1);
    model.run();
    check(model.beats.size() == 3 && model.status_done, "P equal to THRESHOLD must read 0");
  endfunction

  // every cause, with the address and the cancel of an open layer
  function void program_errors();
    fresh("reserved");
    model.prog[0] = fbs_shot('0, '0, 0);
    model.prog[1] = fbs_control(12);
    start(0);
    expect_error(ERR_RESERVED, 1, "reserved opcode");

    fresh("last on control");
    model.prog[0] = fbs_wait();
    model.prog[0][WORD_LAST_BIT] = 1;
    start(0);
    expect_error(ERR_RESERVED, 0, "LAST on a control word");

    fresh("stray bit");
    model.prog[0] = fbs_jump(5);
    model.prog[0][20] = 1;
    start(0);
    expect_error(ERR_RESERVED, 0, "bit outside the fields");

    fresh("value on match");
    model.prog[0] = fbs_branch_match(1, 5);
    model.prog[0][VALUE_BIT] = 1;
    start(0);
    expect_error(ERR_RESERVED, 0, "value bit on MATCH");

    fresh("empty slot");
    model.prog[0] = fbs_shot('0, '0, 0);
    model.prog[1] = fbs_branch_bit(9, 0, 0);
    start(0);
    expect_error(ERR_EMPTY_SLOT, 1, "empty slot");

    fresh("open slot");
    model.prog[0] = fbs_shot('0, '0, 0);
    model.prog[1] = fbs_layer(16'd1, 16'd3, '0, 0);
    model.prog[2] = fbs_measure(4, 9);
    model.prog[3] = fbs_measure(1, 12);
    model.prog[4] = fbs_measure(2, 9);
    start(0);
    expect_error(ERR_OPEN_WAIT, 4, "MEASURE on an open-layer slot");
    check(model.beats.size() == 3 && beat(2) == CANCEL_BEAT && model.beats[2].last, "cancel beat");
    check(model.count_cancelled == 2 && model.owed.size() == 2 && model.pending == 0,
          "cancelled records");
    check(model.owed[0].data == fbs_record(1, 1, 0, 4, 9, 16'd0, '0, '0), "cancelled record");
    check(model.slot_state[12] == SLOT_LOST && model.queue[4].size() == 0, "retired slots");

    fresh("open queue");
    model.prog[0] = fbs_layer(16'd1, 16'd3, '0, 0);
    for (int k = 0; k < 5; k++) model.prog[1+k] = fbs_measure(6, 20 + k);
    start(0);
    expect_error(ERR_OPEN_WAIT, 5, "fifth MEASURE of a qubit in one layer");

    fresh("open shot");
    model.prog[0] = fbs_layer(16'd1, 16'd3, '0, 0);
    model.prog[1] = fbs_measure(6, 20);
    model.prog[2] = fbs_shot('0, '0, 0);
    start(0);
    expect_error(ERR_OPEN_WAIT, 2, "shot header in an open layer");

    fresh("overflow");
    for (int k = 0; k < 5; k++) model.prog[k] = fbs_call(k + 1);
    start(0);
    expect_error(ERR_STACK_OVERFLOW, 4, "fifth CALL");

    fresh("underflow");
    model.prog[0] = fbs_call(2);
    model.prog[1] = fbs_halt();
    model.prog[2] = fbs_ret();
    model.prog[3] = fbs_ret();
    start(0);
    check(model.status_done && !model.status_error, "CALL and RET");
    model.ctrl_write(1, 0, 0);
    model.start_pc = 3;
    model.run();
    expect_error(ERR_STACK_UNDERFLOW, 3, "RET with nothing pushed");
    check(!model.status_done, "START clears DONE");

    fresh("overrun");
    model.prog[2046] = fbs_layer(16'd1, 16'd3, '0, 0);
    model.prog[2047] = fbs_pulse('0, 0);
    start(2046);
    expect_error(ERR_PC_OVERRUN, 12'h800, "past the last word");
    check(model.beats.size() == 3 && beat(2) == CANCEL_BEAT, "cancel at overrun");
  endfunction

  // a lost slot takes the recovery path, from inside a CALL and an open layer
  function void recovery();
    fresh("recovery");
    model.timeout = 100;
    model.recover_pc = 40;
    model.prog[0] = fbs_shot('0, '0, 0);
    model.prog[1] = fbs_call(20);
    model.prog[2] = fbs_halt();
    model.prog[20] = fbs_layer(16'd2, 16'd3, '0, 0);
    model.prog[21] = fbs_measure(7, 30);
    model.prog[22] = fbs_pulse('0, 1);
    model.prog[23] = fbs_layer(16'd3, 16'd3, '0, 0);
    model.prog[24] = fbs_measure(8, 31);
    model.prog[25] = fbs_branch_bit(30, 0, 27);
    model.prog[26] = fbs_pulse('0, 1);
    model.prog[27] = fbs_ret();
    model.prog[40] = fbs_shot('0, '0, 0);
    model.prog[41] = fbs_halt();
    start(0);
    check(model.blocked && model.pc == 25, "waits for the withheld result");
    check(model.claim(2, 7, FATE_DOOMED) == 0, "claim");
    model.run();
    check(model.recoveries == 1 && model.irq_status[IRQ_LOST_BIT] && model.count_lost == 1,
          "no recovery");
    check(model.count_cancelled == 1 && beat(4) == CANCEL_BEAT, "open layer not cancelled");
    check(model.status_done && model.stack.size() == 0 && model.beats.size() == 6, "recovery code");
    check(beat(5) == 64'h8000_0000_0000_0001, "recovery shot number");
  endfunction

  function void loops_and_masks();
    fresh("loops");
    model.prog[0] = fbs_setcnt(1, 2);
    model.prog[1] = fbs_setcnt(2, 1);
    model.prog[2] = fbs_layer(16'd1, 16'd3, '0, 1);
    model.prog[3] = fbs_loop(2, 2);
    model.prog[4] = fbs_loop(1, 1);
    model.prog[5] = fbs_halt();
    start(0);
    check(model.status_done && model.beats.size() == 6, "SETCNT n runs the body n + 1 times");

    fresh("masks");
    model.mask[1] = 64'h0000_0000_0000_0006;
    model.pattern[1] = 64'hFFFF_FFFF_FFFF_FFF4;
    model.mask[2] = '0;
    model.prog[0] = fbs_layer(16'd1, 16'd3, '0, 0);
    model.prog[1] = fbs_measure(3, 1);
    model.prog[2] = fbs_measure(5, 2);
    model.prog[3] = fbs_pulse('0, 1);
    model.prog[4] = fbs_branch_parity(1, 1, 6);
    model.prog[5] = fbs_halt();
    model.prog[6] = fbs_branch_match(1, 8);
    model.prog[7] = fbs_halt();
    model.prog[8] = fbs_branch_parity(2, 0, 10);
    model.prog[9] = fbs_halt();
    model.prog[10] = fbs_branch_match(2, 12);
    model.prog[11] = fbs_halt();
    model.prog[12] = fbs_layer(16'd9, 16'd3, '0, 1);
    model.prog[13] = fbs_halt();
    start(0);
    void'(model.claim(1, 3, FATE_SCHEDULED));
    void'(model.claim(1, 5, FATE_SCHEDULED));
    model.land(3, 16'd50, 16'd0, 1, 1);
    model.run();
    check(model.blocked && model.pc == 4, "PARITY waits for every slot");
    model.land(5, 16'd0, 16'hFFFF, 1, 1);
    model.run();
    check(model.status_done && model.beats.size() == 3, "PARITY 1 over states 0, 1 and MATCH");
    check(model.slot_value[1] == 0 && model.slot_value[2] == 1, "states");
  endfunction

  // a fifth measurement waits for a place, the 129th for a record to leave
  function void queue_and_fifo();
    fresh("queue");
    model.prog[0] = fbs_layer(16'd1, 16'd3, '0, 0);
    for (int k = 0; k < 4; k++) model.prog[1+k] = fbs_measure(3, k);
    model.prog[5]  = fbs_pulse('0, 1);
    model.prog[6]  = fbs_layer(16'd2, 16'd3, '0, 0);
    model.prog[7]  = fbs_measure(3, 4);
    model.prog[8]  = fbs_pulse('0, 1);
    model.prog[9]  = fbs_wait();
    model.prog[10] = fbs_halt();
    start(0);
    check(model.blocked && model.wait_kind == WAIT_QUEUE && model.pc == 7, "queue place");
    repeat (4) void'(model.claim(1, 3, FATE_SCHEDULED));
    model.land(3, 16'd0, 16'd0, 1, 1);
    model.run();
    check(model.blocked && model.wait_kind == WAIT_PENDING && model.pc == 9, "WAIT");
    model.fifo_held = RES_DEPTH;
    model.prog[11]  = fbs_measure(9, 40);
    model.prog[12]  = fbs_halt();
    model.start_pc  = 11;
    model.ctrl_write(0, 1, 1);
    check(model.pending == 0 && model.count_cancelled == 4, "STOP and ABANDON");
    model.ctrl_write(1, 0, 0);
    model.run();
    check(model.blocked && model.wait_kind == WAIT_FIFO, "full result FIFO");
    model.note_pop();
    model.run();
    check(model.blocked && model.wait_kind == WAIT_PENDING && model.pc == 12, "entry freed");
  endfunction

  // START held while measurements are pending, STOP wins over START
  function void run_control();
    fresh("control");
    model.prog[0] = fbs_layer(16'd1, 16'd3, '0, 0);
    model.prog[1] = fbs_measure(3, 5);
    model.prog[2] = fbs_pulse('0, 1);
    model.prog[3] = fbs_layer(16'd2, 16'd3, '0, 0);
    model.prog[4] = fbs_wait();
    start(0);
    check(model.blocked && model.wait_kind == WAIT_PENDING, "WAIT on a closed layer");
    model.ctrl_write(1, 1, 0);
    check(!model.running && !model.start_held && model.beats.size() == 4, "STOP with START");
    check(beat(3) == CANCEL_BEAT && model.count_cancelled == 0 && model.pending == 1,
          "STOP cancel");
    model.ctrl_write(1, 0, 0);
    model.run();
    check(model.start_held && model.status_word() == 32'h0000_0120, "held START");
    void'(model.claim(1, 3, FATE_SCHEDULED));
    model.land(3, 16'd0, 16'd0, 1, 1);
    model.run();
    check(model.running && model.runs == 2 && model.slot_state[5] == SLOT_PENDING,
          "START once idle");
    model.ctrl_write(0, 0, 1);
    check(model.pending == 1, "ABANDON while running is ignored");
    model.land(4, 16'd0, 16'd0, 0, 0);
    check(model.count_unexpected == 1 && model.irq_status[IRQ_UNEXPECTED_BIT], "unexpected");
  endfunction

  function int run_all();
    failures = 0;
    branch_and_shots();
    program_errors();
    recovery();
    loops_and_masks();
    queue_and_fifo();
    run_control();
    return failures;
  endfunction
endclass
