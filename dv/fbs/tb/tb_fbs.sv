`timescale 1ns / 1ps

module tb_fbs;

  import mpc_fbs_ref_pkg::*;

  localparam real HALF_PERIOD = 1.111;

  logic               clk = 1'b0;
  logic               rst_n = 1'b1;

  wire                psel;
  wire                penable;
  wire                pwrite;
  wire         [11:0] paddr;
  wire         [31:0] pwdata;
  wire         [ 3:0] pstrb;
  wire         [ 2:0] pprot;
  wire         [31:0] prdata;
  wire                pready;
  wire                pslverr;
  wire                evt_tvalid;
  wire                evt_tready;
  wire         [63:0] evt_tdata;
  wire                evt_tlast;
  wire                ro_valid;
  wire         [ 4:0] ro_qubit;
  wire         [15:0] ro_i;
  wire         [15:0] ro_q;
  wire                res_tvalid;
  wire                res_tready;
  wire         [63:0] res_tdata;
  wire                irq;

  // cycle counts at the falling edge, so every process of one rising edge sees the same value
  logic        [63:0] cycle = '0;
  logic               in_reset = 1'b1;
  int                 reset_edges = 0;

  fbs_model           model;
  fbs_gen             gen;
  fbs_image           image;
  fbs_rng             rng;
  string              test_name;
  int unsigned        seed = 1;
  int                 errors = 0;
  longint             watchdog_limit = 40_000_000;
  longint             stall_limit = 400_000;
  bit                 checking = 0;

  // test settings
  int                 shot_target = 2000;
  int                 shots_per_pass = 40;
  int unsigned        timeout_value = 0;
  bit                 error_runs = 0;
  bit                 control_actions = 0;
  int                 hold_permille = 0;
  int                 hold_min = 100;
  int                 hold_max = 600;
  int                 trip_period = 0;
  bit                 reset_mid = 0;
  longint             reset_at = -1;
  bit                 need_fifo_full = 0;
  bit                 need_losses = 0;
  int                 boundary_qubits = 3;
  int                 extreme_qubits = 2;

  // activity
  longint             shots_seen = 0;
  longint             beats_seen = 0;
  longint             records_seen = 0;
  int                 resets_done = 0;
  int                 stops = 0;
  int                 abandons = 0;
  int                 held_starts = 0;
  int                 trips = 0;
  int                 ignored_writes = 0;
  int                 end_causes                  [8];
  logic        [ 3:0] irq_enable = '0;
  longint             hold_until = 0;
  bit                 acting = 0;

  always #(HALF_PERIOD) clk = ~clk;

  // a falling edge before the first clock, so a random start state is reset at once
  initial #0.5 rst_n = 1'b0;

  always @(negedge clk) cycle <= cycle + 1;

  // internal reset ends on the second rising edge after rst_n rises
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset <= 1'b1;
      reset_edges <= 0;
    end else if (in_reset) begin
      if (reset_edges == 1) in_reset <= 1'b0;
      reset_edges <= reset_edges + 1;
    end
  end

  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d cycles in test %s", cycle, test_name);
  end

  mpc_fbs_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axis_evt_tvalid(evt_tvalid),
      .m_axis_evt_tready(evt_tready),
      .m_axis_evt_tdata(evt_tdata),
      .m_axis_evt_tlast(evt_tlast),
      .ro_valid(ro_valid),
      .ro_qubit(ro_qubit),
      .ro_i(ro_i),
      .ro_q(ro_q),
      .m_axis_res_tvalid(res_tvalid),
      .m_axis_res_tready(res_tready),
      .m_axis_res_tdata(res_tdata),
      .irq(irq)
  );

  apb_master u_apb (
      .clk(clk),
      .cycle(cycle),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  fbs_evt_sink u_evt (
      .clk(clk),
      .rst_n(rst_n),
      .in_reset(in_reset),
      .cycle(cycle),
      .tvalid(evt_tvalid),
      .tready(evt_tready),
      .tdata(evt_tdata),
      .tlast(evt_tlast)
  );

  fbs_res_sink u_res (
      .clk(clk),
      .rst_n(rst_n),
      .in_reset(in_reset),
      .cycle(cycle),
      .tvalid(res_tvalid),
      .tready(res_tready),
      .tdata(res_tdata)
  );

  fbs_readout u_ro (
      .clk(clk),
      .rst_n(rst_n),
      .in_reset(in_reset),
      .cycle(cycle),
      .evt_tvalid(evt_tvalid),
      .evt_tready(evt_tready),
      .evt_tdata(evt_tdata),
      .evt_tlast(evt_tlast),
      .ro_valid(ro_valid),
      .ro_qubit(ro_qubit),
      .ro_i(ro_i),
      .ro_q(ro_q)
  );

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $error("[%0d] %s", cycle, text);
  endfunction

  // beats and records against the model, then the model runs on
  always @(negedge clk) begin
    if (checking && model != null) begin
      model.now = longint'(cycle);
      while (u_evt.beats.size() != 0) begin
        fbs_seen_t seen;
        fbs_beat_t expected;
        seen = u_evt.beats.pop_front();
        beats_seen++;
        if (model.beats.size() == 0) model.run();
        if (model.beats.size() == 0) begin
          fail($sformatf("beat %016h last %0d with none expected", seen.data, seen.last));
          continue;
        end
        expected = model.beats.pop_front();
        if (seen.data !== expected.data || seen.last !== expected.last)
          fail($sformatf(
               "beat %0d is %016h last %0d, expected %016h last %0d",
               expected.seq,
               seen.data,
               seen.last,
               expected.data,
               expected.last
               ));
        model.note_beat(expected.seq, seen.cycle, expected.shot);
        if (expected.shot) shots_seen++;
      end
      while (u_res.records.size() != 0) begin
        fbs_seen_t seen;
        seen = u_res.records.pop_front();
        records_seen++;
        model.check_record(seen.data, seen.cycle);
        model.note_pop();
      end
      model.run();
    end
  end

  // registers
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 0, input logic [3:0] strobes = 4'hF);
    logic [31:0] unused;
    bit          error;
    u_apb.transfer(1'b1, addr, data, strobes, unused, error);
    if (error !== expect_error)
      fail($sformatf(
           "write of %08h to %03h: pslverr %0d, expected %0d", data, addr, error, expect_error));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 0);
    bit error;
    u_apb.transfer(1'b0, addr, '0, 4'h0, data, error);
    if (error !== expect_error)
      fail($sformatf("read of %03h: pslverr %0d, expected %0d", addr, error, expect_error));
  endtask

  task automatic reg_check(input logic [11:0] addr, input logic [31:0] expected, input string name);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected)
      fail($sformatf("%s (%03h) reads %08h, expected %08h", name, addr, data, expected));
  endtask

  task automatic ctrl(input bit start, input bit stop, input bit abandon);
    reg_write(ADDR_CTRL, {29'd0, abandon, stop, start});
    model.now = longint'(cycle);
    model.ctrl_write(start, stop, abandon);
  endtask

  task automatic check_reset_values();
    logic [31:0] data;
    logic [11:0] hole [6] = '{12'h02C, 12'h05C, 12'h0FC, 12'h180, 12'h300, 12'hFFC};
    reg_check(ADDR_ID, ID_VALUE, "ID");
    reg_check(ADDR_VERSION, VERSION_VALUE, "VERSION");
    reg_check(ADDR_STATUS, 32'h1, "STATUS");
    reg_check(ADDR_START_PC, '0, "START_PC");
    reg_check(ADDR_RECOVER_PC, '0, "RECOVER_PC");
    reg_check(ADDR_TIMEOUT, '0, "TIMEOUT");
    reg_check(ADDR_IRQ_STATUS, '0, "IRQ_STATUS");
    reg_check(ADDR_IRQ_ENABLE, '0, "IRQ_ENABLE");
    reg_check(ADDR_ERROR_PC, '0, "ERROR_PC");
    reg_check(ADDR_ERROR_CAUSE, '0, "ERROR_CAUSE");
    reg_check(ADDR_PROG_ADDR, '0, "PROG_ADDR");
    for (logic [11:0] a = ADDR_CNT_SHOTS; a <= ADDR_CNT_STREAM_STALL; a += 4)
      reg_check(a, '0, $sformatf("counter %03h", a));
    for (int m = 0; m < NUM_MASKS; m += 3) begin
      reg_check(ADDR_MASK_BASE + 12'(8 * m) + 12'd4, '0, "MASK_HI");
      reg_check(ADDR_PATTERN_BASE + 12'(8 * m), '0, "PATTERN_LO");
    end
    for (int q = 0; q < NUM_QUBITS; q += 7) begin
      reg_check(ADDR_CAL_BASE + 12'(8 * q), '0, "CAL_WEIGHT");
      reg_check(ADDR_CAL_BASE + 12'(8 * q) + 12'd4, '0, "CAL_THRESHOLD");
    end
    if (irq !== 1'b0) fail("irq high after reset");

    // holes in the map answer with pslverr, read-only registers ignore writes
    foreach (hole[k]) begin
      reg_read(hole[k], data, 1);
      if (data !== '0) fail($sformatf("read of the hole %03h gives %08h", hole[k], data));
      reg_write(hole[k], 32'hFFFF_FFFF, 1);
    end
    reg_write(ADDR_ID, 32'h1234_5678);
    reg_check(ADDR_ID, ID_VALUE, "ID after a write");
  endtask

  task automatic reset_dut(input int cycles);
    checking = 0;
    @(negedge clk);
    #0.3 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.4 rst_n = 1'b1;
    wait (!in_reset);
    @(negedge clk);
    model.now = longint'(cycle);
    model.reset();
    u_evt.stalls = 0;
    checking = 1;
  endtask

  // program window, one run of addresses at a time
  task automatic load_program();
    int a = 0;
    while (a < PROG_DEPTH) begin
      if (!image.used[a]) begin
        a++;
        continue;
      end
      reg_write(ADDR_PROG_ADDR, 32'(a));
      while (a < PROG_DEPTH && image.used[a]) begin
        fbs_word_t word = image.words[a];
        reg_write(ADDR_PROG_DATA0, word[31:0]);
        reg_write(ADDR_PROG_DATA1, word[63:32]);
        reg_write(ADDR_PROG_DATA2, {31'd0, word[64]});
        model.prog[a] = word;
        a++;
      end
    end
  endtask

  task automatic read_back(input int count);
    int          used [$];
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] top;
    foreach (image.used[a]) if (image.used[a]) used.push_back(a);
    repeat (count) begin
      int a = used[rng.range(0, used.size()-1)];
      reg_write(ADDR_PROG_ADDR, 32'(a));
      reg_read(ADDR_PROG_DATA0, low);
      reg_read(ADDR_PROG_DATA1, high);
      reg_read(ADDR_PROG_DATA2, top);
      if ({top[0], high, low} !== image.words[a] || top[31:1] !== '0)
        fail($sformatf(
             "program word %0d reads %0h_%08h_%08h, expected %017h",
             a,
             top,
             high,
             low,
             image.words[a]
             ));
      reg_check(ADDR_PROG_ADDR, 32'((a + 1) % PROG_DEPTH), "PROG_ADDR after a read");
    end
  endtask

  task automatic configure();
    u_ro.make_calibration(boundary_qubits, extreme_qubits);
    for (int q = 0; q < NUM_QUBITS; q++) begin
      logic [31:0] weights = {u_ro.weight_q[q], u_ro.weight_i[q]};
      logic [11:0] base = ADDR_CAL_BASE + 12'(8 * q);
      if (rng.chance(25)) begin
        reg_write(base, {16'hDEAD, weights[15:0]}, 0, 4'b0011);
        reg_write(base, {weights[31:16], 16'hBEEF}, 0, 4'b1100);
      end else reg_write(base, weights);
      reg_write(base + 12'd4, u_ro.threshold[q]);
      model.weight_i[q]  = u_ro.weight_i[q];
      model.weight_q[q]  = u_ro.weight_q[q];
      model.threshold[q] = u_ro.threshold[q];
    end
    reg_check(ADDR_CAL_BASE + 12'd8, {u_ro.weight_q[1], u_ro.weight_i[1]}, "CAL_WEIGHT[1]");
    for (int m = 0; m < NUM_MASKS; m++) begin
      logic [11:0] offset = 12'(8 * m);
      reg_write(ADDR_MASK_BASE + offset, image.mask[m][31:0]);
      reg_write(ADDR_MASK_BASE + offset + 12'd4, image.mask[m][63:32]);
      reg_write(ADDR_PATTERN_BASE + offset, image.pattern[m][31:0]);
      reg_write(ADDR_PATTERN_BASE + offset + 12'd4, image.pattern[m][63:32]);
      model.mask[m] = image.mask[m];
      model.pattern[m] = image.pattern[m];
    end
    reg_write(ADDR_TIMEOUT, timeout_value);
    model.timeout = timeout_value;
    reg_check(ADDR_TIMEOUT, timeout_value, "TIMEOUT");
    irq_enable = 4'(rng.next());
    reg_write(ADDR_IRQ_ENABLE, {28'd0, irq_enable});
    u_ro.tag_qubits = image.tag_qubits;
    u_ro.tag_slow   = image.tag_slow;
    u_ro.tag_risky  = image.tag_risky;
  endtask

  // state at a quiet point: nothing runs, nothing is pending, every record has left
  task automatic check_quiet();
    logic [31:0] data;
    u_ro.quiet = 1;
    wait (!u_ro.busy());
    repeat (16) @(posedge clk);

    // control words run in no time in the model, so the design may still walk a loop to its HALT
    for (int tries = 0; tries < 200; tries++) begin
      reg_read(ADDR_STATUS, data);
      if (!data[STATUS_RUNNING_BIT]) break;
    end
    if (evt_tvalid !== 1'b0 || res_tvalid !== 1'b0) fail("a stream is valid at a quiet point");
    if (model.beats.size() != 0 || model.results.size() != 0 || model.owed.size() != 0)
      fail($sformatf(
           "%0d beats, %0d result and %0d lost records still expected",
           model.beats.size(),
           model.results.size(),
           model.owed.size()
           ));

    reg_check(ADDR_STATUS, model.status_word(), "STATUS");
    reg_check(ADDR_ERROR_PC, 32'(model.error_pc), "ERROR_PC");
    reg_check(ADDR_ERROR_CAUSE, 32'(model.error_cause), "ERROR_CAUSE");
    reg_check(ADDR_IRQ_STATUS, 32'(model.irq_status), "IRQ_STATUS");
    if (irq !== |(model.irq_status & irq_enable))
      fail($sformatf("irq %b with status %b and enable %b", irq, model.irq_status, irq_enable));
    reg_check(ADDR_CNT_SHOTS, 32'(model.count_shots), "SHOTS");
    reg_check(ADDR_CNT_RECORDS, 32'(model.count_records), "RECORDS");
    reg_check(ADDR_CNT_LOST, 32'(model.count_lost), "LOST");
    reg_check(ADDR_CNT_CANCELLED, 32'(model.count_cancelled), "CANCELLED");
    reg_check(ADDR_CNT_UNEXPECTED, 32'(model.count_unexpected), "UNEXPECTED");
    reg_check(ADDR_CNT_STREAM_STALL, 32'(u_evt.stalls), "STREAM_STALL");

    // clear some interrupt bits and now and then the counters
    if (rng.chance(50)) begin
      logic [3:0] bits = 4'(rng.next());
      reg_write(ADDR_IRQ_STATUS, {28'd0, bits});
      model.irq_status &= ~bits;
      reg_check(ADDR_IRQ_STATUS, 32'(model.irq_status), "IRQ_STATUS after clearing");
      if (irq !== |(model.irq_status & irq_enable)) fail("irq after clearing");
    end
    if (rng.chance(30)) begin
      for (logic [11:0] a = ADDR_CNT_SHOTS; a <= ADDR_CNT_STREAM_STALL; a += 4)
      reg_write(a, 32'(rng.next()));
      model.clear_counters();
      u_evt.stalls = 0;
      reg_check(ADDR_CNT_RECORDS, '0, "RECORDS after clearing");
    end
  endtask

  function automatic bit finished();
    return !model.running && !model.start_held && model.pending == 0 && model.beats.size() == 0 &&
        model.results.size() == 0 && model.owed.size() == 0 && model.fifo_held == 0 &&
        !u_ro.busy();
  endfunction

  function automatic string model_state();
    return $sformatf(
        "running %0d blocked %0d wait %s pc %0d pending %0d held %0d fifo %0d beats %0d results %0d owed %0d readout %0d/%0d",
        model.running,
        model.blocked,
        model.wait_kind.name(),
        model.pc,
        model.pending,
        model.start_held,
        model.fifo_held,
        model.beats.size(),
        model.results.size(),
        model.owed.size(),
        u_ro.schedule.size(),
        u_ro.flight.size()
    );
  endfunction

  // STOP, ABANDON and START while the sequencer waits at a known word
  task automatic control_action();
    logic [31:0] data;
    int          choice = rng.range(0, 5);
    acting = 1;
    u_ro.hold = 1;

    // a result sent in the cycle of the decision still lands, so look again once it has
    repeat (8) @(posedge clk);
    if (!model.settled(64) || u_ro.flight.size() != 0) begin
      acting = 0;
      return;
    end
    reg_check(ADDR_STATUS, model.status_word(), "STATUS while waiting");
    reg_write(ADDR_TIMEOUT, timeout_value + 1, 1);
    reg_check(ADDR_TIMEOUT, timeout_value, "TIMEOUT after a refused write");
    reg_read(ADDR_PROG_DATA0, data, 1);
    case (choice)
      0: begin
        ctrl(0, 1, 0);
        stops++;
      end
      1: begin
        ctrl(1, 1, 0);
        stops++;
      end
      2: begin
        ctrl(0, 0, 1);
        ignored_writes++;
      end
      3: begin
        ctrl(1, 0, 0);
        ignored_writes++;
      end
      4: begin
        ctrl(0, 1, 0);
        stops++;
        repeat (8) @(posedge clk);
        ctrl(1, 0, 0);
        held_starts++;
      end
      default: begin
        ctrl(0, 1, 0);
        stops++;
        repeat (8) @(posedge clk);
        if (rng.chance(50)) begin
          ctrl(1, 0, 1);
          u_ro.drop();
        end else begin
          ctrl(0, 0, 1);
          u_ro.expire();
        end
        abandons++;
      end
    endcase
    repeat (12) @(posedge clk);
    // a START that took effect lets the model run ahead of the block
    if (model.owed.size() == 0 && (!model.running || model.settled(0)))
      reg_check(ADDR_STATUS, model.status_word(), $sformatf("STATUS after CTRL action %0d", choice
                ));
    u_ro.hold = 0;
    acting = 0;
  endtask

  // the readout chain stopped answering and nothing times out: the recovery order
  task automatic trip_recovery();
    acting = 1;
    u_ro.hold = 1;
    reg_check(ADDR_STATUS, model.status_word(), "STATUS of a stuck run");
    ctrl(0, 1, 0);
    repeat (8) @(posedge clk);
    if (model.owed.size() == 0) reg_check(ADDR_STATUS, model.status_word(), "STATUS after STOP");
    u_ro.drop();
    if (rng.chance(50)) ctrl(1, 0, 1);
    else ctrl(0, 0, 1);
    u_ro.trip = 0;
    stops++;
    abandons++;
    repeat (8) @(posedge clk);
    u_ro.hold = 0;
    acting = 0;
  endtask

  task automatic maybe_control();
    if (!acting && !u_ro.hold && hold_permille != 0 && rng.permille(hold_permille)) begin
      u_ro.hold  = 1;
      hold_until = longint'(cycle) + rng.range(hold_min, hold_max);
    end
    if (!acting && u_ro.hold && longint'(cycle) >= hold_until) u_ro.hold = 0;
    if (trip_period != 0 && !u_ro.trip && model.running && rng.range(1, trip_period) == 1) begin
      u_ro.trip = 1;
      trips++;
    end
    // a START held behind a measurement that the trip will never answer needs the recovery too
    if (u_ro.trip && !u_ro.busy() && !model.running && model.pending != 0 &&
        longint'(cycle) - model.last_change > 64) begin
      trip_recovery();
    end else if (model.settled(64)) begin
      if (u_ro.trip && !u_ro.busy()) trip_recovery();
      else if (u_ro.hold && rng.chance(50)) control_action();
    end
  endtask

  task automatic start_run(input int entry);
    reg_write(ADDR_START_PC, 32'(image.entry_start[entry]));
    reg_write(ADDR_RECOVER_PC, 32'(image.entry_recover[entry]));
    model.start_pc = image.entry_start[entry];
    model.recover_pc = image.entry_recover[entry];
    u_ro.quiet = 1;
    wait (!u_ro.busy());
    repeat (8) @(posedge clk);
    ctrl(1, 0, 0);
    repeat (16) @(posedge clk);
    u_ro.quiet = 0;
  endtask

  // one run from START to a quiet point, or to a reset in the middle of it
  task automatic run_entry(input int entry);
    bit     restarted = 0;
    longint last_seen = -1;
    start_run(entry);
    forever begin
      @(posedge clk);
      if (finished()) break;
      if (reset_at >= 0 && longint'(cycle) >= reset_at) begin
        reset_at   = -1;
        u_ro.quiet = 1;
        reset_dut(rng.range(1, 6));
        resets_done++;
        check_reset_values();
        read_back(24);
        configure();
        start_run(entry);
        continue;
      end
      if (control_actions) maybe_control();

      // a START held behind the results of a failed run, once the block has stopped too
      if (error_runs && !restarted && !model.running && model.status_error && model.pending != 0 &&
          rng.chance(
              5
          )) begin
        logic [31:0] status;
        u_ro.quiet = 1;
        repeat (4) @(posedge clk);
        reg_read(ADDR_STATUS, status);
        if (!status[STATUS_RUNNING_BIT]) begin
          ctrl(1, 0, 0);
          restarted = 1;
          held_starts++;
        end
        repeat (16) @(posedge clk);
        u_ro.quiet = 0;
      end

      if (longint'(cycle) - model.last_change > stall_limit) begin
        fail($sformatf("nothing moves for %0d cycles: %s", stall_limit, model_state()));
        $fatal(1, "test %s stuck", test_name);
      end
    end
    if (model.status_error) end_causes[model.error_cause]++;
    else end_causes[0]++;
    check_quiet();
  endtask

  task automatic setup_test();
    int unsigned margin;
    gen = new(longint'(seed) * 64'h9E37_79B9 + 17);
    u_evt.rng = new(longint'(seed) * 3 + 1);
    u_res.rng = new(longint'(seed) * 5 + 2);
    u_ro.rng = new(longint'(seed) * 7 + 3);
    u_ro.model = model;
    u_ro.quiet = 1;
    u_apb.gap_percent = 20;

    // common traffic
    u_evt.stall_permille = 2;
    u_evt.stall_min = 40;
    u_evt.stall_max = 300;
    u_res.ready_percent = 70;
    u_ro.latency_min = 4;
    u_ro.latency_max = 60;
    u_ro.stray_permille = 3;
    u_ro.repeat_permille = 8;
    u_ro.first_stray_qubit = gen.qubits;
    // every result lands well before its deadline: a LAST may wait two stalls to leave
    margin = 2 * u_evt.stall_max + u_ro.latency_max + 400;
    timeout_value = rng.chance(50) ? 0 : rng.range(margin, 4 * margin);

    case (test_name)
      "rand", "init", "reset": begin
        if (test_name == "reset") reset_mid = 1;
      end
      "loss": begin
        timeout_value = rng.range(margin, 2 * margin);
        u_ro.withhold_permille = 20;
        u_ro.risky_permille = 300;
        u_ro.late_percent = 40;
        u_ro.slow_min = timeout_value + 200;
        u_ro.slow_max = timeout_value + 1000;
        gen.long_length = timeout_value + 1000 + 12 * (u_evt.stall_max + 50) + 500;
        gen.weight[SHOT_CALL] = 24;
        gen.weight[SHOT_RUS] = 14;
        gen.weight[SHOT_INLAYER] = 10;
        gen.weight[SHOT_LONG] = 1;
        gen.weight[SHOT_LOOSE] = 1;
        need_losses = 1;
      end
      "host": begin
        u_res.stop_permille = 1;
        u_res.stop_min = 3000;
        u_res.stop_max = 12000;
        gen.weight[SHOT_BURST] = 30;
        need_fifo_full = 1;
      end
      "ctrl": begin
        timeout_value = 0;
        control_actions = 1;
        hold_permille = 1;
        trip_period = 60000;
        u_ro.repeat_permille = 30;
      end
      "errors": begin
        error_runs = 1;
        gen.weight[SHOT_CALL] = 14;
      end
      default: $fatal(1, "no test named %s", test_name);
    endcase
  endtask

  task automatic report();
    $display("%s seed %0d: %0d runs, %0d shots, %0d beats, %0d records, cycles %0d", test_name,
             seed, model.runs, shots_seen, beats_seen, records_seen, cycle);
    $display(
        "  results %0d driven, %0d landed, %0d withheld, %0d strays, %0d repeats, %0d late, %0d slow",
        u_ro.driven, model.landed, u_ro.withheld, u_ro.strays, u_ro.repeats, u_ro.late_used,
        u_ro.slow_used);
    $display(
        "  branches %0d taken, %0d not, %0d recoveries (%0d in a call), %0d cancel beats, %0d halts, %0d program errors",
        model.branches_taken, model.branches_not_taken, model.recoveries, model.recoveries_in_call,
        model.cancels, model.halts, model.program_errors);
    $display("  ends by cause %p, waits slot %0d queue %0d fifo %0d branch %0d pending %0d",
             end_causes, model.wait_count[WAIT_SLOT], model.wait_count[WAIT_QUEUE],
             model.wait_count[WAIT_FIFO], model.wait_count[WAIT_BRANCH],
             model.wait_count[WAIT_PENDING]);
    $display(
        "  %0d stops, %0d abandons, %0d held starts, %0d trips, %0d ignored writes, %0d resets, %0d host stops, timeout %0d",
        stops, abandons, held_starts, trips, ignored_writes, resets_done, u_res.host_stops,
        timeout_value);
  endtask

  initial begin : main
    fbs_selftest selftest;
    int order[$];
    int entry;
    int passes_of_order;

    passes_of_order = 0;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("SHOTS=%d", shot_target));
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    rng = new(longint'(seed));

    selftest = new();
    if (selftest.run_all() != 0) errors++;

    model = new();
    setup_test();

    // reset, then the program and the configuration
    wait (rst_n === 1'b0);
    repeat (10) @(posedge clk);
    #0.4 rst_n = 1'b1;
    wait (!in_reset);
    @(negedge clk);
    model.now = longint'(cycle);
    model.reset();
    checking = 1;
    check_reset_values();

    if (error_runs) begin
      fbs_end_e ends[$];
      for (int k = 0; k < END_KINDS; k++) ends.push_back(fbs_end_e'(k));
      image = gen.build_ends(rng.range(1, 2), shots_per_pass, ends);
    end else
      image = gen.build_run(
          (shot_target + shots_per_pass - 1) / shots_per_pass,
          shots_per_pass,
          rng.chance(
              50) ? END_HALT : END_HALT_OPEN
      );
    if ($test$plusargs("LIST"))
      foreach (image.used[a])
      if (image.used[a]) $display("%4d %017h %s", a, image.words[a], fbs_disasm(image.words[a]));
    load_program();
    read_back(16);
    configure();
    if (reset_mid) reset_at = longint'(cycle) + rng.range(10000, 60000);

    // every end of an error run comes at least once
    while (shots_seen < shot_target || (error_runs && passes_of_order == 0)) begin
      entry = 0;
      if (error_runs) begin
        if (order.size() == 0) begin
          for (int k = 0; k < image.entry_start.size(); k++) order.push_back(k);
          order.shuffle();
        end
        entry = order.pop_front();
        if (order.size() == 0) passes_of_order++;
      end
      run_entry(entry);
      if (error_runs && !model.status_done && model.error_cause != ERR_CAUSE_W'(fbs_end_cause(
              image.entry_end[entry]
          )))
        fail($sformatf(
             "run %s ended with cause %0d", image.entry_end[entry].name(), model.error_cause));
    end

    // coverage the test is there for
    if (need_losses && (model.recoveries_in_call == 0 || u_ro.slow_used == 0 || model.losses == 0))
      fail("no recovery from a call, no late result behind a long layer or no loss");
    if (need_fifo_full && model.wait_count[WAIT_FIFO] == 0) fail("the result FIFO never filled");
    if (control_actions && (stops == 0 || abandons == 0)) fail("no STOP or no ABANDON");
    if (reset_mid && resets_done == 0) fail("the run ended before the reset");
    if (error_runs)
      foreach (end_causes[c])
      if (c <= ERR_PC_OVERRUN && end_causes[c] == 0)
        fail($sformatf("no run ended with cause %0d", c));

    report();
    errors += model.errors + u_apb.errors + u_evt.errors + u_res.errors + u_ro.errors;
    if (u_dut.u_top_sva.failures != 0) begin
      $display("%0d failures of the bound top-level checkers", u_dut.u_top_sva.failures);
      errors += u_dut.u_top_sva.failures;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
