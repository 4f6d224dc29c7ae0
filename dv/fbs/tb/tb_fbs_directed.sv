`timescale 1ns / 1ps

module tb_fbs_directed;

  `include "mpc_fbs_params.vh"
  `include "mpc_fbs_regmap.vh"

  localparam real HALF_PERIOD = 1.111;

  // every qubit is calibrated to state 1 when 3 I - 2 Q > 50
  localparam logic [15:0] CAL_WI = 16'd3;
  localparam logic [15:0] CAL_WQ = -16'sd2;
  localparam logic [31:0] CAL_THRESHOLD = 32'd50;
  localparam logic [15:0] HIGH_I = 16'd100;
  localparam logic [15:0] LOW_I = -16'sd100;
  localparam int READOUT_CHANNEL = 32;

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
  wire                m_axis_evt_tvalid;
  wire                m_axis_evt_tready;
  wire         [63:0] m_axis_evt_tdata;
  wire                m_axis_evt_tlast;
  wire                ro_valid;
  wire         [ 4:0] ro_qubit;
  wire         [15:0] ro_i;
  wire         [15:0] ro_q;
  wire                m_axis_res_tvalid;
  wire                m_axis_res_tready;
  wire         [63:0] m_axis_res_tdata;
  wire                irq;

  logic        [63:0] cycle = '0;
  longint             reset_end_cycle = 0;
  logic               in_reset = 1'b1;
  int                 reset_edges = 0;

  int                 errors = 0;
  int unsigned        seed = 1;
  longint             watchdog_limit = 400_000;
  string              test_name;

  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // internal reset ends on the second rising edge after rst_n rises
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset <= 1'b1;
      reset_edges <= 0;
    end else if (in_reset) begin
      if (reset_edges == 1) begin
        in_reset <= 1'b0;
        reset_end_cycle <= longint'(cycle) + 1;
      end
      reset_edges <= reset_edges + 1;
    end
  end

  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d cycles in test %s", cycle, test_name);
  end

  mpc_fbs_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .m_axis_evt_tvalid(m_axis_evt_tvalid),
      .m_axis_evt_tready(m_axis_evt_tready),
      .m_axis_evt_tdata (m_axis_evt_tdata),
      .m_axis_evt_tlast (m_axis_evt_tlast),
      .ro_valid         (ro_valid),
      .ro_qubit         (ro_qubit),
      .ro_i             (ro_i),
      .ro_q             (ro_q),
      .m_axis_res_tvalid(m_axis_res_tvalid),
      .m_axis_res_tready(m_axis_res_tready),
      .m_axis_res_tdata (m_axis_res_tdata),
      .irq              (irq)
  );

  apb_master u_apb (
      .clk    (clk),
      .cycle  (cycle),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  dir_evt_sink u_evt (
      .clk     (clk),
      .in_reset(in_reset),
      .cycle   (cycle),
      .tvalid  (m_axis_evt_tvalid),
      .tready  (m_axis_evt_tready),
      .tdata   (m_axis_evt_tdata),
      .tlast   (m_axis_evt_tlast)
  );

  dir_res_sink u_res (
      .clk     (clk),
      .in_reset(in_reset),
      .cycle   (cycle),
      .tvalid  (m_axis_res_tvalid),
      .tready  (m_axis_res_tready),
      .tdata   (m_axis_res_tdata)
  );

  dir_readout u_ro (
      .clk       (clk),
      .cycle     (cycle),
      .ro_valid  (ro_valid),
      .ro_qubit  (ro_qubit),
      .ro_i      (ro_i),
      .ro_q      (ro_q),
      .evt_tvalid(m_axis_evt_tvalid),
      .evt_tready(m_axis_evt_tready),
      .evt_tdata (m_axis_evt_tdata),
      .evt_tlast (m_axis_evt_tlast)
  );

  // program words

  function automatic logic [WORD_W-1:0] w_pulse(input int channel, input int tag,
                                                input bit last = 1'b0);
    logic [WORD_W-1:0] word;
    word = '0;
    word[WORD_LAST_BIT] = last;
    word[KIND_MSB:KIND_LSB] = KIND_PULSE;
    word[61:56] = 6'(channel);
    word[47:32] = 16'(tag);
    word[31:16] = 16'd1;
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] w_readout(input int qubit, input int tag,
                                                  input bit last = 1'b0);
    return w_pulse(READOUT_CHANNEL + qubit, tag, last);
  endfunction

  function automatic logic [WORD_W-1:0] w_layer(input int length, input int tag = 0,
                                                input bit last = 1'b0);
    logic [WORD_W-1:0] word;
    word = '0;
    word[WORD_LAST_BIT] = last;
    word[KIND_MSB:KIND_LSB] = KIND_LAYER;
    word[31:16] = 16'(tag);
    word[LAYER_LEN_MSB:LAYER_LEN_LSB] = 16'(length);
    return word;
  endfunction

  // the id field is filled by the sequencer, so the image carries a marker there
  function automatic logic [WORD_W-1:0] w_shot();
    logic [WORD_W-1:0] word;
    word = '0;
    word[KIND_MSB:KIND_LSB] = KIND_SHOT;
    word[SHOT_ID_MSB:SHOT_ID_LSB] = 16'hABCD;
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] w_control(input int op);
    logic [WORD_W-1:0] word;
    word = '0;
    word[KIND_MSB:KIND_LSB] = KIND_CONTROL;
    word[OP_MSB:OP_LSB] = 4'(op);
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] w_measure(input int qubit, input int slot);
    logic [WORD_W-1:0] word;
    word = w_control(OP_MEASURE);
    word[SLOT_MSB:SLOT_LSB] = 6'(slot);
    word[QUBIT_MSB:QUBIT_LSB] = 5'(qubit);
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] w_branch_bit(input int slot, input bit value,
                                                     input int target);
    logic [WORD_W-1:0] word;
    word = w_control(OP_BRANCH);
    word[MODE_MSB:MODE_LSB] = MODE_BIT;
    word[VALUE_BIT] = value;
    word[SLOT_MSB:SLOT_LSB] = 6'(slot);
    word[TARGET_MSB:TARGET_LSB] = 11'(target);
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] w_branch_parity(input int mask, input bit value,
                                                        input int target);
    logic [WORD_W-1:0] word;
    word = w_control(OP_BRANCH);
    word[MODE_MSB:MODE_LSB] = MODE_PARITY;
    word[VALUE_BIT] = value;
    word[MASK_SEL_MSB:MASK_SEL_LSB] = 3'(mask);
    word[TARGET_MSB:TARGET_LSB] = 11'(target);
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] w_branch_match(input int mask, input int target);
    logic [WORD_W-1:0] word;
    word = w_control(OP_BRANCH);
    word[MODE_MSB:MODE_LSB] = MODE_MATCH;
    word[MASK_SEL_MSB:MASK_SEL_LSB] = 3'(mask);
    word[TARGET_MSB:TARGET_LSB] = 11'(target);
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] w_jump(input int target);
    logic [WORD_W-1:0] word;
    word = w_control(OP_JUMP);
    word[TARGET_MSB:TARGET_LSB] = 11'(target);
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] w_call(input int target);
    logic [WORD_W-1:0] word;
    word = w_control(OP_CALL);
    word[TARGET_MSB:TARGET_LSB] = 11'(target);
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] w_ret();
    return w_control(OP_RET);
  endfunction

  function automatic logic [WORD_W-1:0] w_setcnt(input int counter, input int count);
    logic [WORD_W-1:0] word;
    word = w_control(OP_SETCNT);
    word[COUNTER_MSB:COUNTER_LSB] = 2'(counter);
    word[COUNT_MSB:COUNT_LSB] = 24'(count);
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] w_loop(input int counter, input int target);
    logic [WORD_W-1:0] word;
    word = w_control(OP_LOOP);
    word[COUNTER_MSB:COUNTER_LSB] = 2'(counter);
    word[TARGET_MSB:TARGET_LSB] = 11'(target);
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] w_wait();
    return w_control(OP_WAIT);
  endfunction

  function automatic logic [WORD_W-1:0] w_halt();
    return w_control(OP_HALT);
  endfunction

  // program image

  logic [WORD_W-1:0] image[int];
  int here = 0;

  function automatic void org(input int pc);
    here = pc;
  endfunction

  function automatic void emit(input logic [WORD_W-1:0] word);
    image[here] = word;
    here = (here + 1) % PROG_DEPTH;
  endfunction

  // checks

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s: cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  // apb

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    u_apb.apb_write(addr, data, strb);
    check(!u_apb.last_err, $sformatf("write of 0x%03h refused", addr));
  endtask

  task automatic wr_err(input logic [11:0] addr, input logic [31:0] data, output bit err,
                        input logic [3:0] strb = 4'hF);
    u_apb.apb_write(addr, data, strb);
    err = u_apb.last_err;
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    u_apb.apb_read(addr, data, err);
    check(!err, $sformatf("read of 0x%03h refused", addr));
  endtask

  task automatic rd_err(input logic [11:0] addr, output logic [31:0] data, output bit err);
    u_apb.apb_read(addr, data, err);
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input string what = "", input logic [31:0] mask = '1);
    logic [31:0] data;
    rd(addr, data);
    check((data & mask) === (value & mask), $sformatf(
          "0x%03h %s reads 0x%08h, expected 0x%08h under 0x%08h", addr, what, data, value, mask));
  endtask

  task automatic expect_refused(input logic [11:0] addr, input bit refused, input string what);
    logic [31:0] data;
    bit err;
    rd_err(addr, data, err);
    check(err == refused, $sformatf("read of 0x%03h %s: pslverr %0d", addr, what, err));
  endtask

  task automatic expect_write_refused(input logic [11:0] addr, input bit refused,
                                      input string what);
    bit err;
    wr_err(addr, 32'h0000_0155, err);
    check(err == refused, $sformatf("write of 0x%03h %s: pslverr %0d", addr, what, err));
  endtask

  task automatic load_program();
    int next;
    next = -1;
    foreach (image[address]) begin
      if (address != next) wr(ADDR_PROG_ADDR, 32'(address));
      wr(ADDR_PROG_DATA0, image[address][31:0]);
      wr(ADDR_PROG_DATA1, image[address][63:32]);
      wr(ADDR_PROG_DATA2, 32'(image[address][WORD_LAST_BIT]));
      next = (address + 1) % PROG_DEPTH;
    end
  endtask

  task automatic calibrate(input int first = 0, input int count = NUM_QUBITS);
    for (int q = first; q < first + count; q++) begin
      wr(ADDR_CAL_BASE + 12'(8 * q), {CAL_WQ, CAL_WI});
      wr(ADDR_CAL_BASE + 12'(8 * q + 4), CAL_THRESHOLD);
    end
  endtask

  function automatic bit state_of(input logic [15:0] i, input logic [15:0] q);
    return 3 * int'($signed(i)) - 2 * int'($signed(q)) > int'($signed(CAL_THRESHOLD));
  endfunction

  // run control

  task automatic start_at(input int pc);
    wr(ADDR_START_PC, 32'(pc));
    wr(ADDR_CTRL, 32'(1 << CTRL_START_BIT));
  endtask

  task automatic ctrl(input logic [31:0] bits);
    wr(ADDR_CTRL, bits);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_status(input logic [31:0] mask, input logic [31:0] value, input string what,
                             input int limit = 100_000);
    logic [31:0] status;
    longint deadline;
    deadline = longint'(cycle) + limit;
    forever begin
      rd(ADDR_STATUS, status);
      if ((status & mask) == value) break;
      if (longint'(cycle) > deadline) begin
        check(0, $sformatf(
              "STATUS 0x%08h never reached 0x%08h under 0x%08h (%s)", status, value, mask, what));
        break;
      end
      wait_cycles(4);
    end
  endtask

  // stopped with no START held
  task automatic wait_stopped(input int limit = 100_000);
    wait_status(32'(1 << STATUS_RUNNING_BIT | 1 << STATUS_START_PENDING_BIT), 0, "stopped", limit);
  endtask

  task automatic wait_idle(input int limit = 100_000);
    wait_status(32'(1 << STATUS_IDLE_BIT), 32'(1 << STATUS_IDLE_BIT), "idle", limit);
  endtask

  task automatic wait_beats(input int count, input int limit = 100_000);
    longint deadline;
    deadline = longint'(cycle) + limit;
    while (u_evt.beats.size() < count && longint'(cycle) <= deadline) @(posedge clk);
    check(u_evt.beats.size() >= count, $sformatf(
          "%0d event beats, expected at least %0d", u_evt.beats.size(), count));
  endtask

  task automatic wait_records(input int count, input int limit = 100_000);
    longint deadline;
    deadline = longint'(cycle) + limit;
    while (u_res.records.size() < count && longint'(cycle) <= deadline) @(posedge clk);
    check(u_res.records.size() >= count, $sformatf(
          "%0d records, expected at least %0d", u_res.records.size(), count));
  endtask

  // cycle in which the first beat with this payload was first valid
  task automatic wait_beat(input logic [63:0] data, output longint valid_cycle,
                           input int limit = 100_000);
    int index;
    longint deadline;
    deadline = longint'(cycle) + limit;
    index = u_evt.find(data);
    while (index < 0 && longint'(cycle) <= deadline) begin
      @(posedge clk);
      index = u_evt.find(data);
    end
    check(index >= 0, $sformatf("no beat %h", data));
    valid_cycle = index >= 0 ? u_evt.beats[index].valid_cycle : 0;
  endtask

  function automatic void send(input longint at, input int qubit, input logic [15:0] i,
                               input logic [15:0] q = 16'h0011);
    if (at < longint'(cycle) + 2) begin
      errors++;
      $error("%s: result for cycle %0d planned too late at cycle %0d", test_name, at, cycle);
    end
    u_ro.send(at, qubit, i, q);
  endfunction

  // expected beats and records

  typedef struct {
    logic [63:0] data;
    bit          last;
  } want_beat_t;

  want_beat_t want_beats[$];
  logic [63:0] want_records[$];

  // control words send no beat
  function automatic void want_word(input int address);
    if (image[address][KIND_MSB:KIND_LSB] == KIND_CONTROL) return;
    if (image[address][KIND_MSB:KIND_LSB] == KIND_SHOT)
      $fatal(1, "use want_shot for a shot header");
    want_beats.push_back('{image[address][63:0], image[address][WORD_LAST_BIT]});
  endfunction

  function automatic void want_words(input int first, input int last);
    for (int a = first; a <= last; a++) want_word(a);
  endfunction

  function automatic void want_shot(input int number);
    want_beats.push_back('{{KIND_SHOT, 46'h0, 16'(number)}, 1'b0});
  endfunction

  function automatic void want_cancel();
    want_beats.push_back('{CANCEL_BEAT, 1'b1});
  endfunction

  function automatic logic [63:0] record_of(input bit lost, input bit cancelled, input bit state,
                                            input int qubit, input int slot, input int shot,
                                            input logic [15:0] i, input logic [15:0] q);
    return {lost, cancelled, state, 5'(qubit), 6'(slot), 2'b00, 16'(shot), i, q};
  endfunction

  function automatic void want_result(input int qubit, input int slot, input int shot,
                                      input logic [15:0] i, input logic [15:0] q);
    want_records.push_back(record_of(1'b0, 1'b0, state_of(i, q), qubit, slot, shot, i, q));
  endfunction

  function automatic void want_lost(input int qubit, input int slot, input int shot);
    want_records.push_back(record_of(1'b1, 1'b0, 1'b0, qubit, slot, shot, '0, '0));
  endfunction

  function automatic void want_cancelled(input int qubit, input int slot, input int shot);
    want_records.push_back(record_of(1'b1, 1'b1, 1'b0, qubit, slot, shot, '0, '0));
  endfunction

  task automatic check_beats(input string where);
    int count;
    longint deadline;
    deadline = longint'(cycle) + 200;
    while (u_evt.beats.size() < want_beats.size() && u_evt.ready_on && u_evt.xfer_limit < 0 &&
           longint'(cycle) < deadline)
      @(posedge clk);
    count = u_evt.beats.size() < want_beats.size() ? u_evt.beats.size() : want_beats.size();
    for (int k = 0; k < count; k++) begin
      if (u_evt.beats[k].data !== want_beats[k].data || u_evt.beats[k].last !== want_beats[k].last) begin
        check(0, $sformatf(
              "%s: beat %0d is %h last %0d, expected %h last %0d",
              where,
              k,
              u_evt.beats[k].data,
              u_evt.beats[k].last,
              want_beats[k].data,
              want_beats[k].last
              ));
        return;
      end
    end
    check(u_evt.beats.size() == want_beats.size(), $sformatf(
          "%s: %0d beats, expected %0d", where, u_evt.beats.size(), want_beats.size()));
  endtask

  // a record can still be in the result FIFO when the sequencer stops, so allow it to arrive
  task automatic check_records(input string where);
    int count;
    longint deadline;
    deadline = longint'(cycle) + 200;
    while (u_res.records.size() < want_records.size() && u_res.ready_on &&
           longint'(cycle) < deadline)
      @(posedge clk);
    count = u_res.records.size() < want_records.size() ? u_res.records.size() : want_records.size();
    for (int k = 0; k < count; k++) begin
      if (u_res.records[k].data !== want_records[k]) begin
        check(0, $sformatf(
              "%s: record %0d is %h, expected %h", where, k, u_res.records[k].data, want_records[k]
              ));
        return;
      end
    end
    check(u_res.records.size() == want_records.size(), $sformatf(
          "%s: %0d records, expected %0d", where, u_res.records.size(), want_records.size()));
  endtask

  function automatic void clear_capture();
    u_evt.clear();
    u_res.clear();
    u_ro.clear();
    want_beats.delete();
    want_records.delete();
  endfunction

  function automatic void new_program();
    image.delete();
    here = 0;
  endfunction

  task automatic expect_counters(input int shots, input int records, input int lost,
                                 input int cancelled, input int unexpected, input string where);
    expect_reg(ADDR_CNT_SHOTS, 32'(shots), {where, " SHOTS"});
    expect_reg(ADDR_CNT_RECORDS, 32'(records), {where, " RECORDS"});
    expect_reg(ADDR_CNT_LOST, 32'(lost), {where, " LOST"});
    expect_reg(ADDR_CNT_CANCELLED, 32'(cancelled), {where, " CANCELLED"});
    expect_reg(ADDR_CNT_UNEXPECTED, 32'(unexpected), {where, " UNEXPECTED"});
  endtask

  task automatic expect_error(input int pc, input int cause, input string where);
    expect_reg(ADDR_ERROR_PC, 32'(pc), {where, " ERROR_PC"});
    expect_reg(ADDR_ERROR_CAUSE, 32'(cause), {where, " ERROR_CAUSE"});
    expect_reg(ADDR_STATUS, 32'(1 << STATUS_ERROR_BIT), {where, " STATUS"},
               32'(1 << STATUS_RUNNING_BIT | 1 << STATUS_ERROR_BIT | 1 << STATUS_DONE_BIT));
    expect_reg(ADDR_IRQ_STATUS, 32'(1 << IRQ_ERROR_BIT), {where, " IRQ_STATUS"},
               32'(1 << IRQ_ERROR_BIT));
    check(irq === 1'b1, {where, ": irq low with ERROR set and enabled"});
  endtask

  task automatic reset_pulse(input int cycles = 3);
    @(posedge clk);
    #0.4 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.3 rst_n = 1'b1;
    wait (!in_reset);
    @(posedge clk);
  endtask

  // every test starts out of reset, calibrated, with every interrupt enabled
  task automatic prepare();
    wait (!in_reset);
    @(posedge clk);
    calibrate();
    wr(ADDR_IRQ_ENABLE, 32'hF);
  endtask

  // register map

  task automatic test_regs_reset();
    logic [31:0] data;
    logic [11:0] zero_regs[$];
    logic [11:0] unmapped[$];
    bit err;
    wait (!in_reset);
    @(posedge clk);

    expect_reg(ADDR_ID, ID_VALUE, "ID");
    expect_reg(ADDR_VERSION, VERSION_VALUE, "VERSION");
    expect_reg(ADDR_CTRL, 32'h0, "CTRL");
    expect_reg(ADDR_STATUS, 32'h1, "STATUS");
    zero_regs = '{
        ADDR_START_PC,
        ADDR_RECOVER_PC,
        ADDR_TIMEOUT,
        ADDR_IRQ_STATUS,
        ADDR_IRQ_ENABLE,
        ADDR_ERROR_PC,
        ADDR_ERROR_CAUSE,
        ADDR_PROG_ADDR,
        ADDR_PROG_DATA1,
        ADDR_PROG_DATA2,
        ADDR_CNT_SHOTS,
        ADDR_CNT_RECORDS,
        ADDR_CNT_LOST,
        ADDR_CNT_CANCELLED,
        ADDR_CNT_UNEXPECTED,
        ADDR_CNT_BRANCH_WAIT,
        ADDR_CNT_STREAM_STALL
    };
    for (int m = 0; m < NUM_MASKS; m++) begin
      zero_regs.push_back(ADDR_MASK_BASE + 12'(8 * m));
      zero_regs.push_back(ADDR_MASK_BASE + 12'(8 * m + 4));
      zero_regs.push_back(ADDR_PATTERN_BASE + 12'(8 * m));
      zero_regs.push_back(ADDR_PATTERN_BASE + 12'(8 * m + 4));
    end
    for (int q = 0; q < NUM_QUBITS; q++) begin
      zero_regs.push_back(ADDR_CAL_BASE + 12'(8 * q));
      zero_regs.push_back(ADDR_CAL_BASE + 12'(8 * q + 4));
    end
    foreach (zero_regs[k]) expect_reg(zero_regs[k], 32'h0, "after reset");
    check(irq === 1'b0, "irq high after reset");

    // byte address bits 1:0 are ignored
    expect_reg(12'h003, ID_VALUE, "ID at 0x003");
    expect_reg(12'h006, VERSION_VALUE, "VERSION at 0x006");

    // holes in the map
    unmapped = '{
        12'h02C,
        12'h05C,
        12'h060,
        12'h0FC,
        12'h180,
        12'h1FC,
        12'h300,
        12'h410,
        12'h800,
        12'hFFC
    };
    foreach (unmapped[k]) begin
      rd_err(unmapped[k], data, err);
      check(err && data === 32'h0, $sformatf(
            "read of hole 0x%03h: pslverr %0d data 0x%08h", unmapped[k], err, data));
      wr_err(unmapped[k], 32'hFFFF_FFFF, err);
      check(err, $sformatf("write of hole 0x%03h: no pslverr", unmapped[k]));
    end
    expect_reg(ADDR_START_PC, 32'h0, "START_PC after a write to 0x410");

    // read-only registers ignore writes without error
    wr(ADDR_ID, 32'hFFFF_FFFF);
    wr(ADDR_VERSION, 32'hFFFF_FFFF);
    wr(ADDR_STATUS, 32'hFFFF_FFFF);
    wr(ADDR_ERROR_PC, 32'hFFFF_FFFF);
    wr(ADDR_ERROR_CAUSE, 32'hFFFF_FFFF);
    expect_reg(ADDR_ID, ID_VALUE, "ID after a write");
    expect_reg(ADDR_VERSION, VERSION_VALUE, "VERSION after a write");
    expect_reg(ADDR_STATUS, 32'h1, "STATUS after a write");
    expect_reg(ADDR_ERROR_PC, 32'h0, "ERROR_PC after a write");
    expect_reg(ADDR_ERROR_CAUSE, 32'h0, "ERROR_CAUSE after a write");
    wr(ADDR_CTRL, 32'h0);
    expect_reg(ADDR_CTRL, 32'h0, "CTRL");

    // bits not named read zero
    wr(ADDR_START_PC, 32'hFFFF_FFFF);
    expect_reg(ADDR_START_PC, 32'h7FF, "START_PC");
    wr(ADDR_RECOVER_PC, 32'hFFFF_FFFF);
    expect_reg(ADDR_RECOVER_PC, 32'h7FF, "RECOVER_PC");
    wr(ADDR_TIMEOUT, 32'hFFFF_FFFF);
    expect_reg(ADDR_TIMEOUT, 32'h3FFF_FFFF, "TIMEOUT");
    wr(ADDR_PROG_ADDR, 32'hFFFF_FFFF);
    expect_reg(ADDR_PROG_ADDR, 32'h7FF, "PROG_ADDR");
    wr(ADDR_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(ADDR_IRQ_ENABLE, 32'hF, "IRQ_ENABLE");
    wr(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_reg(ADDR_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    check(irq === 1'b0, "irq high with nothing pending");
    wr(ADDR_MASK_BASE + 12'd28, 32'hFFFF_FFFF);
    expect_reg(ADDR_MASK_BASE + 12'd28, 32'hFFFF_FFFF, "MASK_HI[3]");
    wr(ADDR_PATTERN_BASE + 12'd56, 32'hA5A5_5A5A);
    expect_reg(ADDR_PATTERN_BASE + 12'd56, 32'hA5A5_5A5A, "PATTERN_LO[7]");
    wr(ADDR_CAL_BASE + 12'd248, 32'hFFFF_FFFF);
    expect_reg(ADDR_CAL_BASE + 12'd248, 32'hFFFF_FFFF, "CAL_WEIGHT[31]");
    wr(ADDR_CAL_BASE + 12'd252, 32'h8000_0001);
    expect_reg(ADDR_CAL_BASE + 12'd252, 32'h8000_0001, "CAL_THRESHOLD[31]");

    // byte strobes
    wr(ADDR_START_PC, 32'h0);
    wr(ADDR_START_PC, 32'hFFFF_FFFF, 4'b0010);
    expect_reg(ADDR_START_PC, 32'h700, "START_PC after a byte 1 write");
    wr(ADDR_START_PC, 32'h0000_0055, 4'b0001);
    expect_reg(ADDR_START_PC, 32'h755, "START_PC after a byte 0 write");
    wr(ADDR_TIMEOUT, 32'h0);
    wr(ADDR_TIMEOUT, 32'hFF00_0000, 4'b1000);
    expect_reg(ADDR_TIMEOUT, 32'h3F00_0000, "TIMEOUT after a byte 3 write");
    wr(ADDR_CAL_BASE + 12'd44, 32'h0);
    wr(ADDR_CAL_BASE + 12'd44, 32'h1122_3344, 4'b1010);
    expect_reg(ADDR_CAL_BASE + 12'd44, 32'h1100_3300, "CAL_THRESHOLD[5] after bytes 1 and 3");
    wr(ADDR_MASK_BASE, 32'h0);
    wr(ADDR_MASK_BASE, 32'hFFFF_FFFF, 4'b0100);
    expect_reg(ADDR_MASK_BASE, 32'h00FF_0000, "MASK_LO[0] after a byte 2 write");
  endtask

  // wait states of the last access
  function automatic int wait_states();
    return int'(u_apb.last_done_cycle - u_apb.last_start_cycle) - 2;
  endfunction

  task automatic test_regs_prog_window();
    logic [WORD_W-1:0] words[3];
    logic [31:0] data;
    int waits;
    prepare();
    words[0] = {1'b1, 64'h0123_4567_89AB_CDEF};
    words[1] = {1'b0, 64'hFEDC_BA98_7654_3210};
    words[2] = {1'b1, 64'hC5A5_0F0F_F0F0_5A5A};

    // load across the wrap from 2047 to 0
    wr(ADDR_PROG_ADDR, 32'd2046);
    for (int k = 0; k < 3; k++) begin
      wr(ADDR_PROG_DATA0, words[k][31:0]);
      check(wait_states() == 0, "PROG_DATA0 write has wait states");
      wr(ADDR_PROG_DATA1, words[k][63:32]);
      expect_reg(ADDR_PROG_ADDR, 32'(k == 0 ? 2046 : k == 1 ? 2047 : 0),
                 "PROG_ADDR before the PROG_DATA2 write");
      wr(ADDR_PROG_DATA2, 32'(words[k][WORD_LAST_BIT]));
    end
    expect_reg(ADDR_PROG_ADDR, 32'd1, "PROG_ADDR after three words from 2046");
    expect_reg(ADDR_PROG_DATA2, 32'h1, "PROG_DATA2 holds LAST");
    expect_reg(ADDR_PROG_DATA1, words[2][63:32], "PROG_DATA1 holds the written word");

    // read back with wait states on PROG_DATA0 only
    wr(ADDR_PROG_ADDR, 32'd2046);
    for (int k = 0; k < 3; k++) begin
      rd(ADDR_PROG_DATA0, data);
      waits = wait_states();
      check(waits >= 1 && waits <= 4, $sformatf("PROG_DATA0 read took %0d wait states", waits));
      check(data === words[k][31:0], $sformatf("word %0d bits 31:0 read 0x%08h", k, data));
      expect_reg(ADDR_PROG_DATA1, words[k][63:32], $sformatf("word %0d bits 63:32", k));
      check(wait_states() == 0, "PROG_DATA1 read has wait states");
      expect_reg(ADDR_PROG_ADDR, 32'(k == 0 ? 2046 : k == 1 ? 2047 : 0),
                 "PROG_ADDR before the PROG_DATA2 read");
      expect_reg(ADDR_PROG_DATA2, 32'(words[k][WORD_LAST_BIT]), $sformatf("word %0d LAST", k));
      check(wait_states() == 0, "PROG_DATA2 read has wait states");
    end
    expect_reg(ADDR_PROG_ADDR, 32'd1, "PROG_ADDR after reading three words");
    $display("%s: PROG_DATA0 read wait states %0d", test_name, waits);

    // byte strobes on the window, then the word in memory
    wr(ADDR_PROG_ADDR, 32'd5);
    wr(ADDR_PROG_DATA0, 32'hFFFF_FFFF);
    wr(ADDR_PROG_DATA0, 32'h0000_0000, 4'b0101);
    wr(ADDR_PROG_DATA1, 32'h1234_5678);
    wr(ADDR_PROG_DATA1, 32'hFFFF_FFFF, 4'b1000);
    wr(ADDR_PROG_DATA2, 32'h0);
    wr(ADDR_PROG_ADDR, 32'd5);
    expect_reg(ADDR_PROG_DATA0, 32'hFF00_FF00, "word 5 bits 31:0 after strobed writes");
    expect_reg(ADDR_PROG_DATA1, 32'hFF34_5678, "word 5 bits 63:32 after strobed writes");
    expect_reg(ADDR_PROG_DATA2, 32'h0, "word 5 LAST");

    // a full program through the window
    new_program();
    org(100);
    for (int k = 0; k < 20; k++) emit({k[0], 64'hD00D_0000_0000_0000 | 64'(k * 32'h0101_0101)});
    load_program();
    wr(ADDR_PROG_ADDR, 32'd100);
    for (int k = 0; k < 20; k++) begin
      expect_reg(ADDR_PROG_DATA0, image[100+k][31:0], $sformatf("word %0d bits 31:0", 100 + k));
      expect_reg(ADDR_PROG_DATA1, image[100+k][63:32], $sformatf("word %0d bits 63:32", 100 + k));
      expect_reg(ADDR_PROG_DATA2, 32'(image[100+k][WORD_LAST_BIT]), $sformatf(
                 "word %0d LAST", 100 + k));
    end
    expect_reg(ADDR_PROG_ADDR, 32'd120, "PROG_ADDR after the read back");
  endtask

  task automatic test_regs_counters();
    logic [31:0] data;
    longint cleared;
    logic [11:0] counters[$];
    prepare();
    wr(ADDR_TIMEOUT, 32'd60);
    u_ro.respond = 1'b1;
    u_ro.delay   = 10;
    u_ro.mute[1] = 1'b1;

    new_program();
    emit(w_shot());
    emit(w_layer(4));
    emit(w_readout(0, 2));
    emit(w_measure(0, 0));
    emit(w_readout(1, 4));
    emit(w_measure(1, 1));
    emit(w_pulse(3, 6, 1'b1));
    emit(w_branch_bit(0, 1'b1, 9));
    emit(w_pulse(3, 8));
    emit(w_shot());
    emit(w_halt());
    org(20);
    emit(w_shot());
    emit(w_layer(10));
    emit(w_measure(2, 2));
    emit(w_measure(3, 3));
    emit(w_pulse(3, 24));
    emit(w_pulse(3, 25));
    emit(w_pulse(3, 26));
    emit(w_pulse(3, 27, 1'b1));
    emit(w_halt());
    load_program();

    // a result, a loss, a branch wait and two shot headers
    start_at(0);
    wait_stopped();
    want_shot(0);
    want_words(1, 2);
    want_word(4);
    want_word(6);
    want_shot(1);
    want_result(0, 0, 0, HIGH_I, 16'd0);
    want_lost(1, 1, 0);
    wait_records(2);
    check_beats("first run");
    check_records("first run");
    expect_counters(2, 2, 1, 0, 0, "first run");
    rd(ADDR_CNT_BRANCH_WAIT, data);
    check(data >= 5 && data <= 30, $sformatf("BRANCH_WAIT %0d after a wait of about 13 cycles", data
          ));
    expect_reg(ADDR_CNT_STREAM_STALL, 32'h0, "STREAM_STALL with tready high");

    // unexpected results while idle
    for (int k = 0; k < 3; k++) send(longint'(cycle) + 4 + 2 * k, 9, HIGH_I);
    wait_cycles(20);
    expect_reg(ADDR_CNT_UNEXPECTED, 32'd3, "UNEXPECTED");

    // cancelled measurements and stall cycles
    clear_capture();
    u_ro.respond = 1'b0;
    u_evt.xfer_limit = 2;
    start_at(20);
    wait_cycles(40);
    ctrl(32'(1 << CTRL_STOP_BIT));
    wait_stopped();
    wait_cycles(10);

    // a clear and an increment in one cycle read 1, and the count goes on
    rd(ADDR_CNT_STREAM_STALL, data);
    check(data > 20, $sformatf("STREAM_STALL %0d after a long stall", data));
    wr(ADDR_CNT_STREAM_STALL, 32'h1234_5678);
    cleared = longint'(u_apb.last_done_cycle);
    rd(ADDR_CNT_STREAM_STALL, data);
    check(data >= 1 && data <= 4, $sformatf("STREAM_STALL read %0d right after its clear", data));
    u_evt.xfer_limit = -1;
    wait_records(2);
    want_shot(0);
    want_word(21);
    want_word(24);
    want_word(25);
    want_cancel();
    want_cancelled(2, 2, 0);
    want_cancelled(3, 3, 0);
    wait_idle();
    check_beats("stopped run");
    check_records("stopped run");
    expect_counters(3, 4, 1, 2, 3, "after the stopped run");
    // the count may lag the port by one cycle, so the increment taken with the clear can be
    // that of the cycle before the write
    rd(ADDR_CNT_STREAM_STALL, data);
    check(data == u_evt.stalls_from(cleared) || data == u_evt.stalls_from(cleared - 1), $sformatf(
          "STREAM_STALL %0d, the stream stalled in %0d cycles from its clear on",
          data,
          u_evt.stalls_from(
              cleared
          )
          ));

    // any write clears
    counters = '{
        ADDR_CNT_SHOTS,
        ADDR_CNT_RECORDS,
        ADDR_CNT_LOST,
        ADDR_CNT_CANCELLED,
        ADDR_CNT_UNEXPECTED,
        ADDR_CNT_BRANCH_WAIT,
        ADDR_CNT_STREAM_STALL
    };
    foreach (counters[k]) begin
      wr(counters[k], $urandom);
      expect_reg(counters[k], 32'h0, "counter after a write");
    end
    $display("%s: counter saturation at 2^32 - 1 is not reachable in simulation and is not tested",
             test_name);
  endtask

  task automatic test_regs_irq();
    logic [31:0] data;
    prepare();
    wr(ADDR_IRQ_ENABLE, 32'h0);

    // status sets whatever the enable
    send(longint'(cycle) + 4, 0, HIGH_I);
    wait_cycles(20);
    expect_reg(ADDR_IRQ_STATUS, 32'h4, "IRQ_STATUS after an unexpected result");
    check(irq === 1'b0, "irq high with nothing enabled");
    wr(ADDR_IRQ_ENABLE, 32'h4);
    wait_cycles(2);
    check(irq === 1'b1, "irq low with UNEXPECTED set and enabled");
    wr(ADDR_IRQ_ENABLE, 32'hB);
    expect_reg(ADDR_IRQ_ENABLE, 32'hB, "IRQ_ENABLE");
    wait_cycles(2);
    check(irq === 1'b0, "irq high with UNEXPECTED not enabled");

    // write 1 to clear
    wr(ADDR_IRQ_STATUS, 32'h0);
    expect_reg(ADDR_IRQ_STATUS, 32'h4, "IRQ_STATUS after writing 0");
    wr(ADDR_IRQ_STATUS, 32'hB);
    expect_reg(ADDR_IRQ_STATUS, 32'h4, "IRQ_STATUS after writing other bits");
    wr(ADDR_IRQ_STATUS, 32'h4);
    expect_reg(ADDR_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing UNEXPECTED");

    new_program();
    emit(w_shot());
    emit(w_halt());
    org(10);
    emit(w_shot());
    emit(w_control(0));
    org(20);
    emit(w_shot());
    emit(w_measure(1, 1));
    emit(w_wait());
    emit(w_halt());
    load_program();

    // DONE
    wr(ADDR_IRQ_ENABLE, 32'h1);
    start_at(0);
    wait_stopped();
    expect_reg(ADDR_STATUS, 32'(1 << STATUS_DONE_BIT | 1 << STATUS_IDLE_BIT), "STATUS after HALT",
               32'hFF);
    expect_reg(ADDR_IRQ_STATUS, 32'h1, "IRQ_STATUS after HALT");
    check(irq === 1'b1, "irq low with DONE set and enabled");

    // ERROR with DONE still set, since START clears STATUS.DONE but not its interrupt
    start_at(10);
    wait_stopped();
    expect_reg(ADDR_IRQ_STATUS, 32'h9, "IRQ_STATUS after an error");
    expect_reg(ADDR_STATUS, 32'(1 << STATUS_ERROR_BIT | 1 << STATUS_IDLE_BIT),
               "STATUS after an error", 32'hFF);
    wr(ADDR_IRQ_STATUS, 32'h1);
    wait_cycles(2);
    check(irq === 1'b0, "irq high with only ERROR set and DONE enabled");
    wr(ADDR_IRQ_ENABLE, 32'h8);
    wait_cycles(2);
    check(irq === 1'b1, "irq low with ERROR set and enabled");
    wr(ADDR_IRQ_STATUS, 32'h8);
    wait_cycles(2);
    check(irq === 1'b0, "irq high after ERROR was cleared");

    // LOST and DONE together
    wr(ADDR_TIMEOUT, 32'd10);
    wr(ADDR_IRQ_ENABLE, 32'h2);
    start_at(20);
    wait_stopped();
    expect_reg(ADDR_IRQ_STATUS, 32'h3, "IRQ_STATUS after a loss and HALT");
    expect_reg(ADDR_CNT_LOST, 32'h1, "LOST");
    check(irq === 1'b1, "irq low with LOST set and enabled");
    wr(ADDR_IRQ_STATUS, 32'h1);
    wait_cycles(2);
    check(irq === 1'b1, "irq low with LOST still set");
    wr(ADDR_IRQ_STATUS, 32'h2);
    wait_cycles(2);
    check(irq === 1'b0, "irq high after LOST was cleared");
    expect_reg(ADDR_IRQ_STATUS, 32'h0, "IRQ_STATUS at the end");
    $display(
        "%s: a set and a write 1 in the same cycle cannot be aligned from the ports and is not tested",
        test_name);
  endtask

  task automatic test_regs_refuse_busy();
    logic [11:0] config_regs[$];
    logic [31:0] values_before[$];
    logic [31:0] data;
    bit err;
    prepare();
    wr(ADDR_START_PC, 32'h0);
    wr(ADDR_RECOVER_PC, 32'h33);
    new_program();
    emit(w_shot());
    emit(w_layer(4));
    emit(w_readout(0, 2));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 4, 1'b1));
    emit(w_wait());
    emit(w_halt());
    load_program();

    config_regs = '{
        ADDR_START_PC,
        ADDR_RECOVER_PC,
        ADDR_TIMEOUT,
        ADDR_PROG_ADDR,
        ADDR_MASK_BASE,
        ADDR_MASK_BASE + 12'h03C,
        ADDR_PATTERN_BASE + 12'h010,
        ADDR_PATTERN_BASE + 12'h02C,
        ADDR_CAL_BASE,
        ADDR_CAL_BASE + 12'h0FC
    };
    foreach (config_regs[k]) begin
      rd(config_regs[k], data);
      values_before.push_back(data);
    end

    start_at(0);
    wait_status(32'(1 << STATUS_RUNNING_BIT | 1 << STATUS_WAITING_BIT | 1 << STATUS_IDLE_BIT),
                32'(1 << STATUS_RUNNING_BIT | 1 << STATUS_WAITING_BIT), "running and waiting");
    for (int pass = 0; pass < 2; pass++) begin
      string when;
      when = pass == 0 ? "while running" : "while stopped with a measurement pending";
      foreach (config_regs[k]) begin
        expect_write_refused(config_regs[k], 1'b1, when);
        expect_reg(config_regs[k], values_before[k], {"after a refused write ", when});
      end
      expect_write_refused(ADDR_PROG_DATA0, 1'b1, when);
      expect_write_refused(ADDR_PROG_DATA1, 1'b1, when);
      expect_write_refused(ADDR_PROG_DATA2, 1'b1, when);
      expect_refused(ADDR_PROG_DATA0, 1'b1, when);
      expect_refused(ADDR_PROG_DATA1, 1'b1, when);
      expect_refused(ADDR_PROG_DATA2, 1'b1, when);
      expect_reg(ADDR_PROG_ADDR, values_before[3], {"PROG_ADDR after refused window accesses ", when
                 });

      // registers outside the configuration stay writable
      expect_write_refused(ADDR_IRQ_ENABLE, 1'b0, when);
      wr(ADDR_IRQ_ENABLE, 32'hF);
      expect_write_refused(ADDR_CNT_BRANCH_WAIT, 1'b0, when);
      expect_write_refused(ADDR_IRQ_STATUS, 1'b0, when);
      if (pass == 0) begin
        ctrl(32'(1 << CTRL_STOP_BIT));
        wait_stopped();
        expect_reg(ADDR_STATUS, 32'h0000_0100, "STATUS stopped with one pending", 32'h0000_7F3F);
      end
    end

    // idle again once the result lands
    send(longint'(cycle) + 4, 0, HIGH_I);
    wait_idle();
    wr(ADDR_START_PC, 32'h44);
    expect_reg(ADDR_START_PC, 32'h44, "START_PC written while idle");
    wr(ADDR_PROG_ADDR, 32'h0);
    rd_err(ADDR_PROG_DATA0, data, err);
    check(!err && data === image[0][31:0], "PROG_DATA0 read while idle");
  endtask

  // reset

  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    prepare();
    wr(ADDR_TIMEOUT, 32'd100);
    u_ro.respond = 1'b1;
    u_ro.delay   = 6;
    new_program();
    emit(w_shot());
    emit(w_layer(4));
    emit(w_readout(0, 2));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 4, 1'b1));
    emit(w_branch_bit(0, 1'b1, 7));
    emit(w_pulse(3, 6));
    emit(w_pulse(3, 7));
    emit(w_jump(0));
    load_program();
    wr(ADDR_MASK_BASE, 32'h0000_00FF);
    start_at(0);
    send(longint'(cycle) + 6, 20, HIGH_I);
    wait_cycles(400);
    check(u_evt.beats.size() > 50 && u_res.records.size() > 10, "no traffic before the reset");
    check(irq === 1'b1, "no interrupt pending before the reset");

    // reset between clock edges, with results arriving during it
    #0.37 rst_n = 1'b0;
    u_ro.clear();
    u_ro.respond = 1'b0;
    send(longint'(cycle) + 2, 3, HIGH_I);
    send(longint'(cycle) + 3, 4, HIGH_I);
    repeat (5) begin
      @(posedge clk);
      check(
          m_axis_evt_tvalid === 1'b0 && m_axis_res_tvalid === 1'b0 && pready === 1'b0 &&
            irq === 1'b0,
          "an output active in reset");
    end
    #0.3 rst_n = 1'b1;
    wait (!in_reset);
    @(posedge clk);
    check(m_axis_evt_tvalid === 1'b0 && m_axis_res_tvalid === 1'b0 && irq === 1'b0,
          "an output active right after reset");

    expect_reg(ADDR_STATUS, 32'h1, "STATUS after reset");
    expect_counters(0, 0, 0, 0, 0, "after reset");
    expect_reg(ADDR_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    expect_reg(ADDR_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
    expect_reg(ADDR_TIMEOUT, 32'h0, "TIMEOUT after reset");
    expect_reg(ADDR_CAL_BASE, 32'h0, "CAL_WEIGHT[0] after reset");
    expect_reg(ADDR_MASK_BASE, 32'h0, "MASK_LO[0] after reset");
    expect_reg(ADDR_ERROR_CAUSE, 32'h0, "ERROR_CAUSE after reset");

    // the program memory keeps its words
    wr(ADDR_PROG_ADDR, 32'h0);
    for (int a = 0; a < 9; a++) begin
      expect_reg(ADDR_PROG_DATA0, image[a][31:0], $sformatf("word %0d after reset", a));
      expect_reg(ADDR_PROG_DATA1, image[a][63:32], $sformatf("word %0d after reset", a));
      expect_reg(ADDR_PROG_DATA2, 32'(image[a][WORD_LAST_BIT]), $sformatf("word %0d after reset", a
                 ));
    end

    // the same program runs again from a fresh state
    clear_capture();
    calibrate(0, 1);
    wr(ADDR_TIMEOUT, 32'd100);
    u_ro.respond = 1'b1;
    start_at(0);
    wait_cycles(100);
    ctrl(32'(1 << CTRL_STOP_BIT));
    wait_idle();
    check(u_evt.beats.size() > 8, "no beats after the restart");
    want_shot(0);
    want_words(1, 2);
    want_word(4);
    for (int k = 0; k < 4; k++) begin
      check(u_evt.beats.size() > k && u_evt.beats[k].data === want_beats[k].data, $sformatf(
            "beat %0d after the restart", k));
    end
    check(u_res.records.size() > 0 && u_res.records[0].data[47:32] == 16'h0,
          "first record after the restart is not of shot 0");
    u_ro.respond = 1'b0;
    send(longint'(cycle) + 4, 5, HIGH_I);
    send(longint'(cycle) + 8, 6, HIGH_I);
    wait_cycles(20);
    expect_reg(ADDR_CNT_UNEXPECTED, 32'd2, "UNEXPECTED after two results while idle");
  endtask

  // an access whose setup phase is the first cycle out of reset
  task automatic first_cycle_access(input bit write, input logic [11:0] addr,
                                    input logic [31:0] value);
    logic [31:0] data;
    bit err;
    @(posedge clk);
    #0.4 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    @(posedge clk);
    #0.2;
    if (write) begin
      u_apb.apb_write(addr, value, 4'hF);
      err = u_apb.last_err;
    end else begin
      u_apb.apb_read(addr, data, err);
    end
    check(longint'(u_apb.last_start_cycle) + 1 == reset_end_cycle, $sformatf(
          "setup phase in cycle %0d, first cycle out of reset %0d",
          u_apb.last_start_cycle + 1,
          reset_end_cycle
          ));
    check(wait_states() == 0, $sformatf("first access took %0d wait states", wait_states()));
    check(!err, "first access after reset refused");
    if (!write) check(data === value, $sformatf("first read of 0x%03h gave 0x%08h", addr, data));
  endtask

  task automatic test_apb_after_reset();
    wait (!in_reset);
    first_cycle_access(1'b0, ADDR_ID, ID_VALUE);
    first_cycle_access(1'b1, ADDR_START_PC, 32'h123);
    expect_reg(ADDR_START_PC, 32'h123, "START_PC written in the first cycle");
    first_cycle_access(1'b0, ADDR_START_PC, 32'h0);
    first_cycle_access(1'b0, ADDR_STATUS, 32'h1);
    first_cycle_access(1'b1, ADDR_IRQ_ENABLE, 32'hF);
    expect_reg(ADDR_IRQ_ENABLE, 32'hF, "IRQ_ENABLE written in the first cycle");
  endtask

  // run control

  task automatic test_start_held();
    prepare();
    new_program();
    emit(w_shot());
    emit(w_layer(4));
    emit(w_readout(0, 2));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 4, 1'b1));
    emit(w_wait());
    emit(w_halt());
    load_program();
    start_at(0);
    wait_beats(4);
    wait_cycles(10);
    ctrl(32'(1 << CTRL_STOP_BIT));
    wait_stopped();
    expect_reg(ADDR_STATUS, 32'h0000_0100, "STATUS stopped with one pending", 32'h0000_7F3F);

    // held while the measurement is pending
    ctrl(32'(1 << CTRL_START_BIT));
    expect_reg(ADDR_STATUS, 32'h0000_0120, "STATUS with START held", 32'h0000_7F3F);
    wait_cycles(50);
    expect_reg(ADDR_STATUS, 32'h0000_0120, "STATUS with START still held", 32'h0000_7F3F);
    check(u_evt.beats.size() == 4, "beats while START is held");

    // the record makes it idle and the START takes effect
    send(longint'(cycle) + 4, 0, HIGH_I);
    wait_beats(8);
    wait_cycles(10);
    expect_reg(ADDR_STATUS, 32'h0000_0106, "STATUS after the held START", 32'h0000_7F3F);

    // START while running is ignored
    ctrl(32'(1 << CTRL_START_BIT));
    wait_cycles(40);
    check(u_evt.beats.size() == 8, "beats after a START while running");
    expect_reg(ADDR_STATUS, 32'h0000_0106, "STATUS after a START while running", 32'h0000_7F3F);

    // STOP clears a held START
    ctrl(32'(1 << CTRL_STOP_BIT));
    wait_stopped();
    ctrl(32'(1 << CTRL_START_BIT));
    expect_reg(ADDR_STATUS, 32'h0000_0120, "STATUS with the second START held", 32'h0000_7F3F);
    ctrl(32'(1 << CTRL_STOP_BIT));
    expect_reg(ADDR_STATUS, 32'h0000_0100, "STATUS after STOP cleared the held START",
               32'h0000_7F3F);
    send(longint'(cycle) + 4, 0, LOW_I);
    wait_idle();
    wait_cycles(50);
    for (int run = 0; run < 2; run++) begin
      want_shot(0);
      want_words(1, 2);
      want_word(4);
    end
    want_result(0, 0, 0, HIGH_I, 16'h0011);
    want_result(0, 0, 0, LOW_I, 16'h0011);
    check_beats("held START");
    check_records("held START");
    expect_reg(ADDR_STATUS, 32'h1, "STATUS at the end", 32'h0000_7F3F);
  endtask

  task automatic test_start_stop_together();
    int count;
    prepare();

    // while idle nothing starts
    ctrl(32'(1 << CTRL_START_BIT | 1 << CTRL_STOP_BIT));
    wait_cycles(50);
    expect_reg(ADDR_STATUS, 32'h1, "STATUS after START and STOP while idle", 32'h0000_7F3F);
    check(u_evt.beats.size() == 0, "beats after START and STOP while idle");

    // while running STOP wins and nothing restarts
    new_program();
    emit(w_shot());
    emit(w_layer(4));
    emit(w_pulse(3, 2));
    emit(w_jump(2));
    load_program();
    start_at(0);
    wait_cycles(60);
    ctrl(32'(1 << CTRL_START_BIT | 1 << CTRL_STOP_BIT));
    wait_stopped();
    wait_cycles(40);
    expect_reg(ADDR_STATUS, 32'h1, "STATUS after START and STOP while running", 32'h0000_7F3F);
    count = u_evt.beats.size();
    check(count >= 4, "too few beats");
    want_shot(0);
    want_word(1);
    for (int k = 2; k < count - 1; k++) want_word(2);
    want_cancel();
    check_beats("START and STOP while running");
  endtask

  task automatic test_abandon_start_together();
    prepare();
    new_program();
    emit(w_shot());
    emit(w_layer(4));
    emit(w_readout(0, 2));
    emit(w_measure(0, 5));
    emit(w_measure(1, 2));
    emit(w_pulse(3, 5, 1'b1));
    emit(w_wait());
    emit(w_halt());
    load_program();
    start_at(0);
    wait_beats(4);
    wait_cycles(10);
    ctrl(32'(1 << CTRL_STOP_BIT));
    wait_stopped();
    expect_reg(ADDR_STATUS, 32'h0000_0200, "STATUS stopped with two pending", 32'h0000_7F3F);

    // retired first, then the START runs
    ctrl(32'(1 << CTRL_ABANDON_BIT | 1 << CTRL_START_BIT));
    wait_beats(8);
    wait_cycles(10);
    expect_reg(ADDR_STATUS, 32'h0000_0206, "STATUS after ABANDON and START", 32'h0000_7F3F);
    ctrl(32'(1 << CTRL_STOP_BIT));
    wait_stopped();
    ctrl(32'(1 << CTRL_ABANDON_BIT));
    wait_idle();
    for (int run = 0; run < 2; run++) begin
      want_shot(0);
      want_words(1, 2);
      want_word(5);
      want_cancelled(1, 2, 0);
      want_cancelled(0, 5, 0);
    end
    check_beats("ABANDON and START");
    check_records("ABANDON and START");
    expect_counters(2, 4, 0, 4, 0, "ABANDON and START");
  endtask

  task automatic test_abandon();
    logic [31:0] data;
    longint written;
    prepare();
    new_program();
    emit(w_shot());
    emit(w_layer(4));
    emit(w_measure(3, 9));
    emit(w_measure(4, 2));
    emit(w_measure(5, 5));
    emit(w_pulse(3, 5, 1'b1));
    emit(w_wait());
    emit(w_halt());
    load_program();
    start_at(0);
    wait_beats(3);
    wait_cycles(10);
    expect_reg(ADDR_STATUS, 32'h0000_0306, "STATUS running with three pending", 32'h0000_7F3F);

    // ignored while running
    ctrl(32'(1 << CTRL_ABANDON_BIT));
    wait_cycles(30);
    expect_reg(ADDR_STATUS, 32'h0000_0306, "STATUS after ABANDON while running", 32'h0000_7F3F);
    check(u_res.records.size() == 0, "records after ABANDON while running");

    ctrl(32'(1 << CTRL_STOP_BIT));
    wait_stopped();
    expect_reg(ADDR_STATUS, 32'h0000_0300, "STATUS stopped with three pending", 32'h0000_7F3F);
    ctrl(32'(1 << CTRL_ABANDON_BIT));
    written = longint'(u_apb.last_done_cycle);
    wait_records(3);
    $display("%s: first cancelled record valid %0d cycles after the ABANDON write", test_name,
             u_res.records[0].valid_cycle - written);
    check(u_res.records[0].valid_cycle - written <= 12, "cancelled records late after ABANDON");
    wait_idle();
    want_shot(0);
    want_word(1);
    want_word(5);
    want_cancelled(4, 2, 0);
    want_cancelled(5, 5, 0);
    want_cancelled(3, 9, 0);
    check_beats("ABANDON");
    check_records("ABANDON");
    expect_counters(1, 3, 0, 3, 0, "ABANDON");
    expect_reg(ADDR_IRQ_STATUS, 32'h0, "IRQ_STATUS after ABANDON");

    // a retired measurement catches nothing
    send(longint'(cycle) + 4, 3, HIGH_I);
    wait_cycles(20);
    expect_reg(ADDR_CNT_UNEXPECTED, 32'd1, "UNEXPECTED after a result for an abandoned qubit");
    check(u_res.records.size() == 3, "record for a result after ABANDON");
  endtask
  // measurements, losses and cancels

  // play horizon after the layer headers among the beats, each issued one cycle before it was
  // first valid, which holds while tready is high
  function automatic longint horizon_at(input longint when);
    longint horizon;
    longint issued[$];
    int length[$];
    foreach (u_evt.beats[k]) begin
      if (u_evt.beats[k].data[KIND_MSB:KIND_LSB] == KIND_LAYER) begin
        issued.push_back(u_evt.beats[k].valid_cycle - 1);
        length.push_back(int'(u_evt.beats[k].data[LAYER_LEN_MSB:LAYER_LEN_LSB]));
      end
    end
    horizon = 0;
    for (longint t = issued.size() > 0 ? issued[0] : when; t < when; t++) begin
      horizon = horizon > 0 ? horizon - 1 : 0;
      foreach (issued[k]) if (issued[k] == t) horizon += length[k];
    end
    return horizon;
  endfunction

  task automatic test_meas_behind_queue();
    longint close_cycle;
    longint deadline;
    longint seen;
    prepare();
    wr(ADDR_TIMEOUT, 32'd100);
    u_ro.respond = 1'b1;
    u_ro.delay   = 3000;
    u_ro.mute[1] = 1'b1;
    new_program();
    emit(w_shot());
    for (int k = 0; k < 4; k++) emit(w_layer(1500, k, 1'b1));
    emit(w_layer(10, 5));
    emit(w_readout(0, 6));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 8, 1'b1));
    emit(w_wait());
    emit(w_layer(10, 10));
    emit(w_readout(1, 11));
    emit(w_measure(1, 1));
    emit(w_pulse(3, 13, 1'b1));
    emit(w_wait());
    emit(w_halt());
    load_program();
    start_at(0);
    wait_stopped(40_000);
    wait_records(2);
    want_shot(0);
    want_words(1, 8);
    want_words(10, 13);
    want_result(0, 0, 0, HIGH_I, 16'd0);
    want_lost(1, 1, 0);
    check_beats("behind queued layers");
    check_records("behind queued layers");
    expect_counters(1, 2, 1, 0, 0, "behind queued layers");

    // the loss comes TIMEOUT after the earliest end of its layer
    close_cycle = u_evt.beats[u_evt.find(image[13][63:0])].valid_cycle - 1;
    deadline = close_cycle + 1 + horizon_at(close_cycle + 1) + 100;
    seen = u_res.records[1].valid_cycle;
    $display(
        "%s: first result %0d cycles after its layer closed, loss due at cycle %0d, record valid at %0d",
        test_name, u_res.records[0].valid_cycle - u_evt.beats[u_evt.find(image[8][63:0]
        )].valid_cycle, deadline, seen);
    check(seen >= deadline + 1 && seen <= deadline + 10, $sformatf(
          "loss record valid at cycle %0d, the timer rule gives cycle %0d", seen, deadline));
  endtask

  task automatic test_stop_open_layer();
    prepare();
    new_program();
    emit(w_shot());
    emit(w_layer(20));
    emit(w_measure(1, 7));
    emit(w_measure(2, 3));
    emit(w_readout(1, 4));
    emit(w_readout(2, 5));
    emit(w_pulse(3, 6, 1'b1));
    emit(w_halt());
    load_program();
    u_evt.xfer_limit = 0;
    start_at(0);
    wait_cycles(30);
    expect_reg(ADDR_STATUS, 32'h0000_0206, "STATUS stalled inside the layer", 32'h0000_7F3F);
    ctrl(32'(1 << CTRL_STOP_BIT));
    wait_cycles(10);
    u_evt.xfer_limit = -1;
    wait_idle();
    want_shot(0);
    want_word(1);
    want_cancel();
    want_cancelled(2, 3, 0);
    want_cancelled(1, 7, 0);
    check_beats("STOP in an open layer");
    check_records("STOP in an open layer");
    expect_counters(1, 2, 0, 2, 0, "STOP in an open layer");
    expect_reg(ADDR_STATUS, 32'h1, "STATUS after STOP", 32'h0000_7F3F);
    expect_reg(ADDR_IRQ_STATUS, 32'h0, "IRQ_STATUS after STOP");
  endtask

  task automatic test_error_open_layer();
    prepare();
    new_program();
    emit(w_shot());
    emit(w_layer(20));
    emit(w_measure(1, 7));
    emit(w_measure(2, 3));
    emit(w_control(0));
    emit(w_readout(1, 5));
    emit(w_pulse(3, 6, 1'b1));
    emit(w_halt());
    load_program();
    start_at(0);
    wait_stopped();
    wait_idle();
    want_shot(0);
    want_word(1);
    want_cancel();
    want_cancelled(2, 3, 0);
    want_cancelled(1, 7, 0);
    check_beats("error in an open layer");
    check_records("error in an open layer");
    expect_counters(1, 2, 0, 2, 0, "error in an open layer");
    expect_error(4, ERR_RESERVED, "error in an open layer");
  endtask

  task automatic test_recover_open_layer();
    prepare();
    wr(ADDR_TIMEOUT, 32'd30);
    wr(ADDR_RECOVER_PC, 32'd30);
    new_program();
    emit(w_shot());
    emit(w_layer(5));
    emit(w_readout(0, 2));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 4, 1'b1));
    emit(w_layer(5));
    emit(w_measure(1, 9));
    emit(w_measure(2, 4));
    emit(w_branch_bit(0, 1'b1, 20));
    emit(w_halt());
    org(20);
    emit(w_halt());
    org(30);
    emit(w_shot());
    emit(w_halt());
    load_program();
    start_at(0);
    wait_stopped();
    wait_idle();
    want_shot(0);
    want_words(1, 2);
    want_words(4, 5);
    want_cancel();
    want_shot(1);
    want_lost(0, 0, 0);
    want_cancelled(2, 4, 0);
    want_cancelled(1, 9, 0);
    check_beats("recovery from an open layer");
    check_records("recovery from an open layer");
    expect_counters(2, 3, 1, 2, 0, "recovery from an open layer");
    expect_reg(ADDR_IRQ_STATUS, 32'h3, "IRQ_STATUS after recovery and HALT");
    expect_reg(ADDR_STATUS, 32'h11, "STATUS after recovery and HALT", 32'h0000_7F3F);
  endtask

  task automatic test_recover_in_call();
    prepare();
    wr(ADDR_TIMEOUT, 32'd20);
    wr(ADDR_RECOVER_PC, 32'd20);
    new_program();
    emit(w_setcnt(0, 5));
    emit(w_shot());
    emit(w_call(10));
    emit(w_halt());
    org(10);
    emit(w_layer(4));
    emit(w_readout(0, 11));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 13, 1'b1));
    emit(w_branch_bit(0, 1'b1, 16));
    emit(w_ret());
    emit(w_ret());
    org(20);
    emit(w_shot());
    emit(w_loop(0, 2));
    emit(w_halt());
    load_program();
    start_at(0);
    wait_stopped(20_000);
    want_shot(0);
    for (int k = 0; k < 6; k++) begin
      want_words(10, 11);
      want_word(13);
      want_shot(k + 1);
      want_lost(0, 0, k);
    end
    check_beats("recovery from a CALL");
    check_records("recovery from a CALL");
    expect_counters(7, 6, 6, 0, 0, "recovery from a CALL");
    expect_reg(ADDR_STATUS, 32'h11, "STATUS after six recoveries", 32'h0000_7F3F);
    expect_reg(ADDR_ERROR_CAUSE, 32'h0, "ERROR_CAUSE after six recoveries");
  endtask

  task automatic test_fifo_last_entry();
    logic [31:0] data;
    prepare();
    wr(ADDR_TIMEOUT, 32'd1);
    u_res.ready_on = 1'b0;
    new_program();
    emit(w_setcnt(0, 126));
    emit(w_measure(0, 0));
    emit(w_loop(0, 1));
    emit(w_measure(1, 1));
    emit(w_measure(2, 2));
    emit(w_wait());
    emit(w_halt());
    load_program();
    start_at(0);
    do begin
      wait_cycles(20);
      rd(ADDR_CNT_RECORDS, data);
    end while (data < 128 && cycle < 20_000);
    wait_cycles(50);
    expect_reg(ADDR_CNT_RECORDS, 32'd128, "RECORDS with the host stalled");
    expect_reg(ADDR_STATUS, 32'h0000_0006, "STATUS waiting for a result entry", 32'h0000_7F3F);
    check(u_res.records.size() == 0, "records taken while the host is stalled");
    u_res.ready_on = 1'b1;
    wait_stopped();
    wait_records(129);
    for (int k = 0; k < 127; k++) want_lost(0, 0, 0);
    want_lost(1, 1, 0);
    want_lost(2, 2, 0);
    check_records("last result entry");
    expect_counters(0, 129, 129, 0, 0, "last result entry");
  endtask

  task automatic test_fifo_full_host_stalled();
    logic [31:0] data;
    prepare();
    wr(ADDR_TIMEOUT, 32'd1);
    u_res.ready_on = 1'b0;
    new_program();
    emit(w_setcnt(0, 127));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 2));
    emit(w_loop(0, 1));
    emit(w_measure(1, 1));
    emit(w_pulse(3, 5));
    emit(w_wait());
    emit(w_halt());
    load_program();
    start_at(0);
    do begin
      wait_cycles(20);
      rd(ADDR_CNT_RECORDS, data);
    end while (data < 128 && cycle < 20_000);
    wait_cycles(100);
    expect_reg(ADDR_STATUS, 32'h0000_0006, "STATUS with the result FIFO full", 32'h0000_7F3F);
    check(u_evt.beats.size() == 128, $sformatf("%0d beats with the FIFO full", u_evt.beats.size()));
    check(u_evt.find(image[5][63:0]) < 0, "the word after the blocked MEASURE was sent");
    u_res.ready_on = 1'b1;
    wait_stopped();
    wait_records(129);
    for (int k = 0; k < 128; k++) want_word(2);
    want_word(5);
    for (int k = 0; k < 128; k++) want_lost(0, 0, 0);
    want_lost(1, 1, 0);
    check_beats("result FIFO full");
    check_records("result FIFO full");
    expect_counters(0, 129, 129, 0, 0, "result FIFO full");
  endtask

  task automatic test_queue_last_place();
    longint at;
    prepare();
    new_program();
    emit(w_shot());
    emit(w_layer(4));
    emit(w_measure(5, 0));
    emit(w_measure(5, 1));
    emit(w_measure(5, 2));
    emit(w_pulse(3, 5, 1'b1));
    emit(w_measure(5, 10));
    emit(w_measure(5, 11));
    emit(w_measure(6, 12));
    emit(w_wait());
    emit(w_halt());
    load_program();
    start_at(0);
    wait_beats(3);
    wait_cycles(20);
    expect_reg(ADDR_STATUS, 32'h0000_0406, "STATUS with qubit 5 full", 32'h0000_7F3F);
    at = longint'(cycle) + 3;
    send(at, 5, HIGH_I, 16'd1);
    send(at + 1, 5, LOW_I, 16'd2);
    send(at + 2, 5, HIGH_I, 16'd3);
    send(at + 3, 5, LOW_I, 16'd4);
    send(at + 20, 5, HIGH_I, 16'd5);
    send(at + 25, 6, LOW_I, 16'd6);
    wait_stopped();
    want_shot(0);
    want_word(1);
    want_word(5);
    want_result(5, 0, 0, HIGH_I, 16'd1);
    want_result(5, 1, 0, LOW_I, 16'd2);
    want_result(5, 2, 0, HIGH_I, 16'd3);
    want_result(5, 10, 0, LOW_I, 16'd4);
    want_result(5, 11, 0, HIGH_I, 16'd5);
    want_result(6, 12, 0, LOW_I, 16'd6);
    check_beats("qubit queue with one place");
    check_records("qubit queue with one place");
    expect_counters(1, 6, 0, 0, 0, "qubit queue with one place");
  endtask

  task automatic test_result_queue_full();
    longint at;
    prepare();
    new_program();
    emit(w_shot());
    emit(w_layer(4));
    for (int s = 0; s < 4; s++) emit(w_measure(3, s));
    emit(w_pulse(3, 6, 1'b1));
    emit(w_measure(3, 4));
    emit(w_wait());
    emit(w_halt());
    load_program();
    start_at(0);
    wait_beats(3);
    wait_cycles(10);
    expect_reg(ADDR_STATUS, 32'h0000_0406, "STATUS with qubit 3 full", 32'h0000_7F3F);
    at = longint'(cycle) + 3;
    for (int k = 0; k < 4; k++) send(at + k, 3, k[0] ? LOW_I : HIGH_I, 16'(k));
    send(at + 15, 3, HIGH_I, 16'd4);
    wait_stopped();
    want_shot(0);
    want_word(1);
    want_word(6);
    for (int k = 0; k < 4; k++) want_result(3, k, 0, k[0] ? LOW_I : HIGH_I, 16'(k));
    want_result(3, 4, 0, HIGH_I, 16'd4);
    check_beats("results into a full queue");
    check_records("results into a full queue");
    expect_counters(1, 5, 0, 0, 0, "results into a full queue");
  endtask

  task automatic test_results_back_to_back();
    longint at;
    prepare();
    new_program();
    emit(w_shot());
    emit(w_layer(4));
    for (int q = 0; q < 16; q++) emit(w_measure(q, 40 + q));
    emit(w_pulse(3, 18, 1'b1));
    emit(w_wait());
    emit(w_halt());
    load_program();
    start_at(0);
    wait_beats(3);
    at = longint'(cycle) + 3;
    for (int q = 0; q < 16; q++) send(at + q, q, q[1] ? LOW_I : HIGH_I, 16'(q));
    wait_stopped();
    want_shot(0);
    want_word(1);
    want_word(18);
    for (int q = 0; q < 16; q++) want_result(q, 40 + q, 0, q[1] ? LOW_I : HIGH_I, 16'(q));
    check_beats("results back to back");
    check_records("results back to back");
    expect_counters(1, 16, 0, 0, 0, "results back to back");
  endtask

  task automatic test_result_at_expiry();
    longint shot_valid;
    longint anchor_valid;
    prepare();
    wr(ADDR_TIMEOUT, 32'd20);
    new_program();
    emit(w_shot());
    emit(w_measure(4, 6));
    emit(w_wait());
    emit(w_pulse(3, 3));
    emit(w_measure(4, 7));
    emit(w_wait());
    emit(w_halt());
    load_program();
    start_at(0);

    // MEASURE issues one cycle after the shot header, in the cycle the header is first valid,
    // so its deadline is that cycle + 1 + TIMEOUT with nothing on the horizon
    wait_beat({KIND_SHOT, 62'h0}, shot_valid);
    send(shot_valid + 1 + 20 - 3, 4, HIGH_I, 16'd6);

    // one cycle late, so the measurement is lost and the result is unexpected
    wait_beat(image[3][63:0], anchor_valid);
    send(anchor_valid + 1 + 20 - 2, 4, HIGH_I, 16'd7);
    wait_stopped();
    wait_cycles(20);
    want_shot(0);
    want_word(3);
    want_result(4, 6, 0, HIGH_I, 16'd6);
    want_lost(4, 7, 0);
    check_beats("result at expiry");
    check_records("result at expiry");
    expect_counters(1, 2, 1, 0, 1, "result at expiry");
  endtask

  task automatic test_branch_decode_same_cycle();
    longint shot_valid;
    longint result_at;
    longint path_valid;
    int index;
    string table_text;
    prepare();
    new_program();
    emit(w_shot());
    for (int k = 1; k <= 4; k++) emit(w_pulse(3, k));
    emit(w_layer(4));
    emit(w_readout(0, 6));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 8, 1'b1));
    emit(w_pulse(3, 9));
    emit(w_pulse(3, 10));
    emit(w_branch_bit(0, 1'b1, 14));
    emit(w_pulse(4, 12));
    emit(w_halt());
    emit(w_pulse(5, 14));
    emit(w_halt());
    load_program();
    table_text = "";

    // the result lands from four cycles before the branch is decoded to five after
    for (int k = 0; k < 10; k++) begin
      bit state;
      clear_capture();
      state = !k[0];
      start_at(0);
      wait_beat({KIND_SHOT, 62'h0}, shot_valid);
      result_at = shot_valid + 5 + k;
      send(result_at, 0, state ? HIGH_I : LOW_I, 16'(k));
      wait_stopped();
      want_shot(0);
      want_words(1, 6);
      want_words(8, 10);
      want_word(state ? 14 : 12);
      want_result(0, 0, 0, state ? HIGH_I : LOW_I, 16'(k));
      check_beats($sformatf("branch, result %0d cycles after the shot header", 5 + k));
      check_records($sformatf("branch, result %0d cycles after the shot header", 5 + k));
      index = u_evt.find(image[state?14 : 12][63:0]);
      path_valid = index >= 0 ? u_evt.beats[index].valid_cycle : 0;
      table_text = {table_text, $sformatf(" %0d", path_valid - result_at)};
      check(path_valid - result_at <= 8, $sformatf(
            "path valid %0d cycles after the result", path_valid - result_at));
    end
    $display("%s: cycles from result to path for results 5 to 14 cycles after the shot header:%s",
             test_name, table_text);
  endtask

  task automatic test_stop_inside_layer();
    prepare();
    new_program();
    emit(w_shot());
    emit(w_layer(20));
    emit(w_pulse(3, 2));
    emit(w_pulse(3, 3));
    emit(w_pulse(3, 4));
    emit(w_pulse(3, 5, 1'b1));
    emit(w_halt());
    org(10);
    emit(w_shot());
    emit(w_layer(4));
    emit(w_readout(0, 12));
    emit(w_measure(0, 1));
    emit(w_pulse(3, 14, 1'b1));
    emit(w_wait());
    emit(w_halt());
    load_program();

    // the word waiting for room does not execute, the issued ones still leave
    u_evt.xfer_limit = 2;
    start_at(0);
    wait_cycles(30);
    ctrl(32'(1 << CTRL_STOP_BIT));
    wait_stopped();
    u_evt.xfer_limit = -1;
    wait_cycles(20);
    want_shot(0);
    want_words(1, 3);
    want_cancel();
    check_beats("STOP inside a layer");
    check(u_res.records.size() == 0, "records after STOP in a layer without measurements");

    // outside a layer no cancel beat is sent and the measurement resolves later
    clear_capture();
    start_at(10);
    wait_beats(4);
    wait_cycles(10);
    ctrl(32'(1 << CTRL_STOP_BIT));
    wait_stopped();
    send(longint'(cycle) + 10, 0, LOW_I, 16'd1);
    wait_idle();
    want_shot(0);
    want_words(11, 12);
    want_word(14);
    want_result(0, 1, 0, LOW_I, 16'd1);
    check_beats("STOP outside a layer");
    check_records("STOP outside a layer");
    expect_counters(2, 1, 0, 0, 0, "STOP inside and outside a layer");
  endtask

  task automatic test_start_behind_cancel();
    int first;
    prepare();
    wr(ADDR_TIMEOUT, 32'd30);
    wr(ADDR_RECOVER_PC, 32'd30);
    new_program();
    emit(w_shot());
    emit(w_layer(20));
    emit(w_pulse(3, 2));
    emit(w_pulse(3, 3));
    emit(w_pulse(3, 4));
    emit(w_pulse(3, 5, 1'b1));
    emit(w_halt());
    org(10);
    emit(w_shot());
    emit(w_layer(5));
    emit(w_readout(0, 12));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 14, 1'b1));
    emit(w_layer(5));
    emit(w_pulse(3, 16));
    emit(w_pulse(3, 17));
    emit(w_branch_bit(0, 1'b1, 20));
    emit(w_halt());
    org(20);
    emit(w_halt());
    org(30);
    emit(w_shot());
    emit(w_pulse(5, 31));
    emit(w_halt());
    load_program();

    // STOP with the cancel beat waiting for room, then START at once
    u_evt.xfer_limit = 2;
    start_at(0);
    wait_cycles(30);
    ctrl(32'(1 << CTRL_STOP_BIT));
    expect_reg(ADDR_STATUS, 32'h1, "STATUS with the cancel beat waiting", 32'h0000_7F3F);
    ctrl(32'(1 << CTRL_START_BIT));
    wait_cycles(4);
    expect_reg(ADDR_STATUS, 32'h6, "STATUS with START behind the cancel beat", 32'h0000_7F3F);
    wait_cycles(30);
    check(u_evt.beats.size() == 2, "beats while the output is stalled");
    u_evt.xfer_limit = -1;
    wait_stopped();
    want_shot(0);
    want_words(1, 3);
    want_cancel();
    want_shot(0);
    want_words(1, 5);
    check_beats("START behind a cancel beat");
    first = u_evt.find(CANCEL_BEAT);
    check(first > 0 && idle_between(first - 1, first) == 0 && idle_between(first, first + 1) == 0,
          "idle cycles around the cancel beat once the output is free");
    check(u_res.records.size() == 0, "records without measurements");

    // the recovery path with its cancel beat waiting for room
    clear_capture();
    u_evt.xfer_limit = 5;
    start_at(10);
    wait_records(1);
    wait_cycles(20);
    expect_reg(ADDR_STATUS, 32'h6, "STATUS with RECOVER_PC behind the cancel beat", 32'h0000_7F3F);
    u_evt.xfer_limit = -1;
    wait_stopped();
    want_shot(0);
    want_words(11, 12);
    want_words(14, 17);
    want_cancel();
    want_shot(1);
    want_word(31);
    want_lost(0, 0, 0);
    check_beats("recovery behind a cancel beat");
    check_records("recovery behind a cancel beat");
    first = u_evt.find(CANCEL_BEAT);
    check(first > 0 && idle_between(first - 1, first) == 0 && idle_between(first, first + 1) == 0,
          "idle cycles around the recovery's cancel beat");
    expect_reg(ADDR_IRQ_STATUS, 32'h3, "IRQ_STATUS after recovery and HALT");
  endtask

  task automatic test_error_inside_layer();
    prepare();
    new_program();
    emit(w_shot());
    emit(w_layer(20));
    emit(w_pulse(3, 2));
    emit(w_ret());
    emit(w_pulse(3, 4, 1'b1));
    org(10);
    emit(w_shot());
    emit(w_pulse(3, 11));
    emit(w_ret());
    emit(w_pulse(3, 13));
    load_program();
    start_at(0);
    wait_stopped();
    wait_cycles(10);
    want_shot(0);
    want_words(1, 2);
    want_cancel();
    check_beats("error inside a layer");
    expect_error(3, ERR_STACK_UNDERFLOW, "error inside a layer");
    wr(ADDR_IRQ_STATUS, 32'hF);
    clear_capture();
    start_at(10);
    wait_stopped();
    wait_cycles(10);
    want_shot(0);
    want_word(11);
    check_beats("error outside a layer");
    expect_error(12, ERR_STACK_UNDERFLOW, "error outside a layer");
  endtask

  task automatic test_loss_inside_layer();
    prepare();
    wr(ADDR_TIMEOUT, 32'd30);
    u_ro.respond = 1'b1;
    u_ro.delay   = 10;
    u_ro.mute[0] = 1'b1;
    new_program();
    emit(w_shot());
    emit(w_layer(3));
    emit(w_readout(0, 2));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 4, 1'b1));
    emit(w_layer(3));
    emit(w_readout(1, 6));
    emit(w_measure(1, 1));
    emit(w_pulse(3, 8));
    emit(w_pulse(3, 9));
    emit(w_pulse(3, 10));
    emit(w_pulse(3, 11, 1'b1));
    emit(w_branch_bit(1, 1'b1, 14));
    emit(w_halt());
    emit(w_pulse(5, 14));
    emit(w_halt());
    load_program();
    u_evt.xfer_limit = 5;
    start_at(0);
    wait_cycles(200);

    // the earlier layer's measurement is lost, the open layer's is not
    check(u_res.records.size() == 1, $sformatf(
          "%0d records while stalled in the open layer", u_res.records.size()));
    expect_reg(ADDR_STATUS, 32'h0000_0106, "STATUS stalled in the open layer", 32'h0000_7F3F);
    expect_reg(ADDR_CNT_LOST, 32'd1, "LOST while stalled in the open layer");
    u_evt.xfer_limit = -1;
    wait_stopped();
    want_shot(0);
    want_words(1, 2);
    want_words(4, 6);
    want_words(8, 11);
    want_word(14);
    want_lost(0, 0, 0);
    want_result(1, 1, 0, HIGH_I, 16'd1);
    check_beats("loss inside an open layer");
    check_records("loss inside an open layer");
    expect_counters(1, 2, 1, 0, 0, "loss inside an open layer");
    expect_reg(ADDR_IRQ_STATUS, 32'h3, "IRQ_STATUS after the loss and HALT");
  endtask

  task automatic test_shot_barrier();
    longint shot_valid;
    longint result_at;
    prepare();
    u_ro.respond = 1'b1;
    u_ro.delay   = 40;
    new_program();
    emit(w_shot());
    emit(w_layer(4));
    emit(w_readout(0, 2));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 4, 1'b1));
    emit(w_shot());
    emit(w_layer(4, 6, 1'b1));
    emit(w_halt());
    load_program();
    start_at(0);
    wait_beats(4);
    wait_cycles(15);
    expect_reg(ADDR_STATUS, 32'h0000_0106, "STATUS at the barrier", 32'h0000_7F3F);
    wait_stopped();
    want_shot(0);
    want_words(1, 2);
    want_word(4);
    want_shot(1);
    want_word(6);
    want_result(0, 0, 0, HIGH_I, 16'd0);
    check_beats("shot barrier");
    check_records("shot barrier");
    expect_counters(2, 1, 0, 0, 0, "shot barrier");
    result_at = u_ro.sent.size() > 0 ? u_ro.sent[0].at : 0;
    wait_beat({KIND_SHOT, 46'h0, 16'd1}, shot_valid);
    $display("%s: shot header valid %0d cycles after the last result", test_name,
             shot_valid - result_at);
    check(shot_valid >= result_at + 5 && shot_valid <= result_at + 8, $sformatf(
          "shot header valid %0d cycles after the result that ends the barrier",
          shot_valid - result_at
          ));
  endtask
  // control flow at its limits

  task automatic test_call_depth();
    prepare();
    new_program();
    emit(w_shot());
    emit(w_call(10));
    emit(w_halt());
    org(10);
    emit(w_pulse(3, 10));
    emit(w_call(20));
    emit(w_pulse(3, 12));
    emit(w_ret());
    org(20);
    emit(w_pulse(3, 20));
    emit(w_call(30));
    emit(w_pulse(3, 22));
    emit(w_ret());
    org(30);
    emit(w_pulse(3, 30));
    emit(w_call(40));
    emit(w_pulse(3, 32));
    emit(w_ret());
    org(40);
    emit(w_pulse(3, 40));
    emit(w_ret());
    load_program();
    start_at(0);
    wait_stopped();
    want_shot(0);
    want_word(10);
    want_word(20);
    want_word(30);
    want_word(40);
    want_word(32);
    want_word(22);
    want_word(12);
    check_beats("four nested calls");
    expect_reg(ADDR_STATUS, 32'h11, "STATUS after four nested calls", 32'h0000_7F3F);
    expect_reg(ADDR_ERROR_CAUSE, 32'h0, "ERROR_CAUSE after four nested calls");
  endtask

  task automatic test_loop_limits();
    logic [31:0] status;
    int count;
    prepare();
    watchdog_limit = 600_000;
    new_program();
    emit(w_shot());
    emit(w_setcnt(0, 1));
    emit(w_setcnt(1, 2));
    emit(w_setcnt(2, 0));
    emit(w_setcnt(3, 3));
    emit(w_pulse(3, 5));
    emit(w_loop(3, 5));
    emit(w_pulse(3, 7));
    emit(w_loop(2, 7));
    emit(w_pulse(3, 9));
    emit(w_loop(1, 9));
    emit(w_pulse(3, 11));
    emit(w_loop(0, 11));
    emit(w_setcnt(0, 2));
    emit(w_setcnt(1, 1));
    emit(w_pulse(3, 15));
    emit(w_loop(1, 15));
    emit(w_pulse(3, 17));
    emit(w_loop(0, 14));
    emit(w_halt());
    org(30);
    emit(w_shot());
    emit(w_setcnt(2, 24'hFF_FFFF));
    emit(w_pulse(3, 32));
    emit(w_loop(2, 32));
    emit(w_halt());
    load_program();

    // n + 1 passes for each counter, and nested loops
    start_at(0);
    wait_stopped();
    want_shot(0);
    repeat (4) want_word(5);
    repeat (1) want_word(7);
    repeat (3) want_word(9);
    repeat (2) want_word(11);
    repeat (3) begin
      want_word(15);
      want_word(15);
      want_word(17);
    end
    check_beats("loop counts");
    expect_reg(ADDR_STATUS, 32'h11, "STATUS after the loops", 32'h0000_7F3F);

    // the largest count runs past 2^16 passes without ending or failing
    clear_capture();
    start_at(30);
    while (u_evt.beats.size() < 70_000 && cycle < 550_000) wait_cycles(1000);
    rd(ADDR_STATUS, status);
    check(status[STATUS_RUNNING_BIT] && !status[STATUS_DONE_BIT] && !status[STATUS_ERROR_BIT],
          $sformatf("STATUS 0x%08h after 70,000 passes of SETCNT 2^24 - 1", status));
    ctrl(32'(1 << CTRL_STOP_BIT));
    wait_stopped();
    count = u_evt.beats.size();
    check(count > 70_000, $sformatf("only %0d passes", count - 1));
    want_shot(0);
    for (int k = 1; k < count; k++) want_word(32);
    check_beats("SETCNT 2^24 - 1");
    $display("%s: %0d passes of a loop loaded with 2^24 - 1, then STOP", test_name, count - 1);
  endtask

  task automatic test_last_word();
    prepare();
    new_program();
    org(0);
    emit(w_pulse(6, 0));
    emit(w_pulse(3, 1));
    emit(w_halt());
    org(2044);
    emit(w_shot());
    emit(w_layer(10));
    emit(w_pulse(3, 2046));
    emit(w_pulse(3, 2047));
    load_program();

    // straight on past the last word, inside an open layer
    start_at(2044);
    wait_stopped();
    wait_cycles(10);
    want_shot(0);
    want_words(2045, 2047);
    want_cancel();
    check_beats("running past the last word");
    expect_error(12'h800, ERR_PC_OVERRUN, "running past the last word");
    wr(ADDR_IRQ_STATUS, 32'hF);

    // a jump in the last word
    clear_capture();
    org(2045);
    emit(w_shot());
    emit(w_pulse(3, 2046));
    emit(w_jump(1));
    load_program();
    start_at(2045);
    wait_stopped();
    want_shot(0);
    want_word(2046);
    want_word(1);
    check_beats("JUMP in the last word");
    expect_reg(ADDR_STATUS, 32'h11, "STATUS after a JUMP in the last word", 32'h0000_7F3F);
  endtask

  // program errors

  task automatic error_case(input int start, input int pc, input int cause, input string what,
                            input int words = 1, input bit cancel = 1'b0);
    clear_capture();
    start_at(start);
    wait_stopped();
    wait_idle();
    want_shot(0);
    for (int k = 1; k < words; k++) want_word(start + k);
    if (cancel) want_cancel();
    check_beats(what);
    expect_error(pc, cause, what);
    wr(ADDR_IRQ_STATUS, 32'hF);
  endtask

  task automatic test_err_reserved();
    logic [WORD_W-1:0] word;
    logic [WORD_W-1:0] cases[$];
    prepare();
    cases.push_back(w_control(0));
    cases.push_back(w_control(10));
    cases.push_back(w_control(15));
    word = w_branch_bit(0, 1'b0, 3);
    word[MODE_MSB:MODE_LSB] = 2'd3;
    cases.push_back(word);
    word = w_measure(1, 1);
    word[39] = 1'b1;
    cases.push_back(word);
    word = w_halt();
    word[WORD_LAST_BIT] = 1'b1;
    cases.push_back(word);
    word = w_setcnt(0, 5);
    word[24] = 1'b1;
    cases.push_back(word);
    word = w_jump(3);
    word[11] = 1'b1;
    cases.push_back(word);
    word = w_branch_bit(0, 1'b1, 3);
    word[MASK_SEL_LSB] = 1'b1;
    cases.push_back(word);
    word = w_ret();
    word[0] = 1'b1;
    cases.push_back(word);
    word = w_wait();
    word[QUBIT_LSB] = 1'b1;
    cases.push_back(word);
    word = w_branch_parity(0, 1'b1, 3);
    word[SLOT_LSB] = 1'b1;
    cases.push_back(word);
    word = w_branch_match(0, 3);
    word[VALUE_BIT] = 1'b1;
    cases.push_back(word);
    word = w_loop(0, 3);
    word[QUBIT_LSB] = 1'b1;
    cases.push_back(word);
    word = w_call(3);
    word[54] = 1'b1;
    cases.push_back(word);
    new_program();
    foreach (cases[k]) begin
      org(10 * k);
      emit(w_shot());
      emit(cases[k]);
      emit(w_halt());
      emit(w_halt());
    end
    load_program();
    foreach (cases[k])
      error_case(10 * k, 10 * k + 1, ERR_RESERVED, $sformatf("reserved word %0d", k));
    check(u_res.records.size() == 0, "a reserved MEASURE issued");
    expect_reg(ADDR_CNT_RECORDS, 32'h0, "RECORDS after reserved words");
  endtask

  task automatic test_err_empty_slot();
    prepare();
    u_ro.respond = 1'b1;
    u_ro.delay   = 5;
    wr(ADDR_MASK_BASE + 12'd16, 32'h0000_0003);
    new_program();
    emit(w_shot());
    emit(w_branch_bit(9, 1'b1, 5));
    emit(w_halt());
    org(10);
    emit(w_shot());
    emit(w_layer(4));
    emit(w_readout(0, 12));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 14, 1'b1));
    emit(w_wait());
    emit(w_branch_parity(2, 1'b0, 20));
    emit(w_halt());
    load_program();
    error_case(0, 1, ERR_EMPTY_SLOT, "BRANCH BIT on an empty slot");
    error_case(10, 16, ERR_EMPTY_SLOT, "BRANCH PARITY with one empty slot", 5);
  endtask

  task automatic test_branch_empty_mask();
    prepare();
    new_program();
    emit(w_shot());
    emit(w_branch_match(3, 4));
    emit(w_pulse(3, 2));
    emit(w_halt());
    emit(w_pulse(3, 4));
    emit(w_branch_parity(3, 1'b1, 8));
    emit(w_pulse(3, 6));
    emit(w_halt());
    emit(w_pulse(3, 8));
    emit(w_halt());
    load_program();
    start_at(0);
    wait_stopped();
    want_shot(0);
    want_word(4);
    want_word(6);
    check_beats("branches on an empty mask");
    expect_reg(ADDR_STATUS, 32'h11, "STATUS after branches on an empty mask", 32'h0000_7F3F);
  endtask

  task automatic test_err_open_wait();
    int cancelled;
    prepare();
    wr(ADDR_MASK_BASE + 12'd8, 32'h0000_0201);
    new_program();
    org(0);
    emit(w_shot());
    emit(w_layer(10));
    emit(w_measure(0, 0));
    emit(w_measure(1, 0));
    org(10);
    emit(w_shot());
    emit(w_layer(10));
    for (int s = 0; s < 4; s++) emit(w_measure(2, s));
    emit(w_measure(2, 4));
    org(20);
    emit(w_shot());
    emit(w_layer(10));
    emit(w_measure(0, 5));
    emit(w_branch_bit(5, 1'b1, 20));
    org(30);
    emit(w_shot());
    emit(w_layer(10));
    emit(w_measure(0, 6));
    emit(w_wait());
    org(40);
    emit(w_shot());
    emit(w_layer(10));
    emit(w_measure(0, 7));
    emit(w_halt());
    org(50);
    emit(w_shot());
    emit(w_layer(10));
    emit(w_measure(0, 8));
    emit(w_shot());
    org(60);
    emit(w_shot());
    emit(w_layer(10));
    emit(w_measure(3, 9));
    emit(w_branch_parity(1, 1'b0, 60));
    load_program();

    error_case(0, 3, ERR_OPEN_WAIT, "MEASURE on a slot of the open layer", 2, 1);
    error_case(10, 16, ERR_OPEN_WAIT, "MEASURE on a queue full of the open layer", 2, 1);
    error_case(20, 23, ERR_OPEN_WAIT, "BRANCH on a slot of the open layer", 2, 1);
    error_case(30, 33, ERR_OPEN_WAIT, "WAIT on the open layer", 2, 1);
    error_case(40, 43, ERR_OPEN_WAIT, "HALT on the open layer", 2, 1);
    error_case(50, 53, ERR_OPEN_WAIT, "shot header on the open layer", 2, 1);
    error_case(60, 63, ERR_OPEN_WAIT, "PARITY on a slot of the open layer", 2, 1);

    // every case cancels its open layer, so the records are all cancelled
    cancelled = 1 + 4 + 1 + 1 + 1 + 1 + 1;
    expect_counters(7, cancelled, 0, cancelled, 0, "open-layer waits");
    check(u_res.records.size() == 1, "records of the last case");
  endtask

  task automatic test_err_stack_overflow();
    prepare();
    new_program();
    emit(w_shot());
    for (int k = 1; k <= 5; k++) emit(w_call(k + 1));
    emit(w_halt());
    load_program();
    error_case(0, 5, ERR_STACK_OVERFLOW, "fifth nested CALL");
  endtask

  task automatic test_err_stack_underflow();
    prepare();
    new_program();
    emit(w_shot());
    emit(w_ret());
    emit(w_halt());
    org(10);
    emit(w_shot());
    emit(w_call(14));
    emit(w_pulse(3, 12));
    emit(w_ret());
    emit(w_ret());
    load_program();
    error_case(0, 1, ERR_STACK_UNDERFLOW, "RET on an empty stack");
    clear_capture();
    start_at(10);
    wait_stopped();
    want_shot(0);
    want_word(12);
    check_beats("RET after the stack emptied");
    expect_error(13, ERR_STACK_UNDERFLOW, "RET after the stack emptied");
  endtask

  task automatic test_err_pc_overrun();
    prepare();
    u_ro.respond = 1'b1;
    u_ro.delay   = 5;
    new_program();
    org(2040);
    emit(w_shot());
    emit(w_layer(4));
    emit(w_readout(0, 2042));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 2044, 1'b1));
    emit(w_wait());
    emit(w_pulse(3, 2046));
    emit(w_branch_bit(0, 1'b1, 2040));
    org(0);
    emit(w_pulse(6, 0));
    emit(w_halt());
    org(100);
    emit(w_ret());
    load_program();

    // a branch in the last word falling through
    u_ro.answer_i[0] = LOW_I;
    clear_capture();
    start_at(2040);
    wait_stopped();
    wait_idle();
    want_shot(0);
    want_words(2041, 2042);
    want_word(2044);
    want_word(2046);
    check_beats("BRANCH falling through the last word");
    expect_error(12'h800, ERR_PC_OVERRUN, "BRANCH falling through the last word");
    wr(ADDR_IRQ_STATUS, 32'hF);

    // the return address of a CALL in the last word is past the end
    org(2046);
    emit(w_shot());
    emit(w_call(100));
    load_program();
    error_case(2046, 12'h800, ERR_PC_OVERRUN, "RET to the word after a CALL in the last word");
  endtask

  // latency

  task automatic test_feedback_latency();
    longint close_valid;
    longint result_at;
    longint path_valid;
    int index;
    int worst;
    int sum;
    string table_text;
    prepare();
    wr(ADDR_MASK_BASE, 32'h0000_0003);
    wr(ADDR_PATTERN_BASE, 32'h0000_0001);
    new_program();
    for (int mode = 0; mode < 3; mode++) begin
      int base;
      base = 20 * mode;
      org(base);
      emit(w_shot());
      emit(w_layer(4));
      emit(w_readout(1, base + 2));
      emit(w_measure(1, 1));
      emit(w_readout(0, base + 4));
      emit(w_measure(0, 0));
      emit(w_pulse(3, base + 6, 1'b1));
      emit(mode == 0 ? w_branch_bit(0, 1'b1, base + 10) : mode == 1 ? w_branch_parity(
           0, 1'b1, base + 10) : w_branch_match(0, base + 10));
      emit(w_pulse(4, base + 8));
      emit(w_halt());
      emit(w_pulse(5, base + 10));
      emit(w_halt());
    end
    load_program();
    worst = 0;
    sum = 0;
    table_text = "";

    // slot 1 is known early and slot 0 decides, taken on state 1 of slot 0 in every mode
    for (int run = 0; run < 6; run++) begin
      int base;
      bit state;
      base  = 20 * (run / 2);
      state = !run[0];
      clear_capture();
      start_at(base);
      wait_beat(image[base+6][63:0], close_valid);
      send(close_valid + 6, 1, LOW_I, 16'd1);
      result_at = close_valid + 40;
      send(result_at, 0, state ? HIGH_I : LOW_I, 16'd0);
      wait_stopped();
      want_shot(0);
      want_words(base + 1, base + 6);
      want_word(base + (state ? 10 : 8));
      want_result(1, 1, 0, LOW_I, 16'd1);
      want_result(0, 0, 0, state ? HIGH_I : LOW_I, 16'd0);
      check_beats($sformatf("feedback run %0d", run));
      check_records($sformatf("feedback run %0d", run));
      index = u_evt.find(image[base+(state?10 : 8)][63:0]);
      path_valid = index >= 0 ? u_evt.beats[index].valid_cycle : 0;
      table_text = {table_text, $sformatf(" %0d", path_valid - result_at)};
      if (path_valid - result_at > worst) worst = int'(path_valid - result_at);
      sum += int'(path_valid - result_at);
      check(path_valid - result_at <= 8, $sformatf(
            "run %0d: chosen path valid %0d cycles after the result", run, path_valid - result_at));
    end
    $display(
        "%s: feedback latency BIT, BIT, PARITY, PARITY, MATCH, MATCH (taken, not taken):%s, worst %0d, mean %0.2f, plan 5",
        test_name, table_text, worst, real'(sum) / 6.0);
  endtask

  // idle cycles between the beats at two indices
  function automatic int idle_between(input int first, input int second);
    if (second >= u_evt.beats.size()) return -1;
    return int'(u_evt.beats[second].xfer_cycle - u_evt.beats[first].xfer_cycle) - 1;
  endfunction

  task automatic test_jump_idle();
    int gap;
    string table_text;
    prepare();
    u_ro.respond = 1'b1;
    u_ro.delay   = 20;
    new_program();
    emit(w_shot());
    emit(w_pulse(3, 1));
    emit(w_jump(10));
    org(10);
    emit(w_pulse(3, 10));
    emit(w_call(20));
    emit(w_pulse(3, 12));
    emit(w_setcnt(0, 2));
    emit(w_pulse(3, 14));
    emit(w_loop(0, 14));
    emit(w_pulse(3, 16));
    emit(w_halt());
    org(20);
    emit(w_pulse(3, 20));
    emit(w_ret());

    // a branch that waits, so its target and successor are both at hand
    org(40);
    emit(w_shot());
    emit(w_layer(4));
    emit(w_readout(0, 42));
    emit(w_measure(0, 0));
    emit(w_pulse(3, 44, 1'b1));
    emit(w_branch_bit(0, 1'b1, 52));
    emit(w_pulse(3, 46));
    emit(w_pulse(3, 47));
    emit(w_jump(60));
    org(52);
    emit(w_pulse(3, 52));
    emit(w_pulse(3, 53));
    emit(w_jump(60));
    org(60);
    emit(w_pulse(3, 60));
    emit(w_halt());
    load_program();
    start_at(0);
    wait_stopped();
    want_shot(0);
    want_word(1);
    want_word(10);
    want_word(20);
    want_word(12);
    repeat (3) want_word(14);
    want_word(16);
    check_beats("taken jumps");
    table_text = "";
    if (u_evt.beats.size() == 9) begin
      string names[8];
      int limits[8];
      names = '{
          "straight",
          "JUMP",
          "CALL",
          "RET",
          "SETCNT",
          "LOOP taken",
          "LOOP taken",
          "LOOP not taken"
      };
      limits = '{0, 2, 2, 2, 1, 2, 2, 1};
      for (int k = 0; k < 8; k++) begin
        gap = int'(u_evt.beats[k+1].xfer_cycle - u_evt.beats[k].xfer_cycle) - 1;
        table_text = {table_text, $sformatf(" %s %0d,", names[k], gap)};
        check(gap <= limits[k], $sformatf("%0d idle cycles across %s", gap, names[k]));
      end
    end
    $display("%s: idle stream cycles:%s", test_name, table_text);

    // straight on from the chosen path of a branch, then a JUMP
    for (int run = 0; run < 2; run++) begin
      bit state;
      state = !run[0];
      clear_capture();
      u_ro.answer_i[0] = state ? HIGH_I : LOW_I;
      start_at(40);
      wait_stopped();
      want_shot(0);
      want_words(41, 42);
      want_word(44);
      want_words(state ? 52 : 46, state ? 53 : 47);
      want_word(60);
      check_beats($sformatf("branch %s, then a JUMP", state ? "taken" : "not taken"));
      $display(
          "%s: branch %s: idle cycles %0d between the first two words of the path, %0d across the JUMP after them",
          test_name, state ? "taken" : "not taken", idle_between(4, 5), idle_between(5, 6));
      check(idle_between(4, 5) == 0, $sformatf(
            "%0d idle cycles between straight-line words after a %s branch",
            idle_between(
                4, 5
            ),
            state ? "taken" : "not taken"
            ));
      check(idle_between(5, 6) <= 2 && idle_between(5, 6) >= 0, $sformatf(
            "%0d idle cycles across a JUMP after a %s branch",
            idle_between(
                5, 6
            ),
            state ? "taken" : "not taken"
            ));
    end
  endtask

  task automatic test_unexpected_result();
    longint shot_valid;
    prepare();
    wr(ADDR_IRQ_ENABLE, 32'h4);

    // while idle
    send(longint'(cycle) + 4, 7, HIGH_I);
    wait_cycles(20);
    expect_reg(ADDR_CNT_UNEXPECTED, 32'd1, "UNEXPECTED while idle");
    expect_reg(ADDR_IRQ_STATUS, 32'h4, "IRQ_STATUS while idle");
    check(irq === 1'b1, "irq low with UNEXPECTED set and enabled");
    wr(ADDR_IRQ_STATUS, 32'h4);

    new_program();
    emit(w_shot());
    for (int k = 1; k <= 6; k++) emit(w_pulse(3, k));
    emit(w_measure(7, 1));
    emit(w_wait());
    emit(w_halt());
    load_program();

    // MEASURE issues six cycles after the shot header is first valid, so a result two cycles
    // before that is unexpected and one cycle before lands
    for (int run = 0; run < 2; run++) begin
      clear_capture();
      start_at(0);
      wait_beat({KIND_SHOT, 62'h0}, shot_valid);
      send(shot_valid + 4 + run, 7, HIGH_I, 16'(run));
      if (run == 0) send(shot_valid + 40, 7, LOW_I, 16'd9);
      wait_stopped();
      want_shot(0);
      want_words(1, 6);
      if (run == 0) want_result(7, 1, 0, LOW_I, 16'd9);
      else want_result(7, 1, 0, HIGH_I, 16'd1);
      check_beats($sformatf("result %0d cycles before its MEASURE", 2 - run));
      check_records($sformatf("result %0d cycles before its MEASURE", 2 - run));
    end
    expect_reg(ADDR_CNT_UNEXPECTED, 32'd2, "UNEXPECTED after an early result");
    expect_reg(ADDR_IRQ_STATUS, 32'h5, "IRQ_STATUS after an early result");
    check(irq === 1'b1, "irq low after an early result");

    // a result for a qubit with nothing pending while running
    clear_capture();
    start_at(0);
    wait_beat({KIND_SHOT, 62'h0}, shot_valid);
    send(shot_valid + 3, 12, HIGH_I);
    send(shot_valid + 30, 7, HIGH_I);
    wait_stopped();
    expect_reg(ADDR_CNT_UNEXPECTED, 32'd3, "UNEXPECTED after a result for an idle qubit");
    expect_counters(3, 3, 0, 0, 3, "unexpected results");
  endtask

  // read timing

  typedef enum {
    AT_SHOT,
    AT_RECORD,
    AT_STALL,
    AT_LAND
  } timed_event_t;

  localparam int PC_LOSS = 0;
  localparam int PC_CANCEL = 10;
  localparam int PC_STALL = 20;

  longint run_start;
  longint irq_rise = -1;

  always @(posedge clk) if (irq === 1'b1 && irq_rise < 0) irq_rise = longint'(cycle);

  // the master sets up a request in the cycle after the edge that finds it queued, so the request
  // is queued within cycle setup - 1
  task automatic access_at(input longint setup, input bit write, input logic [11:0] addr,
                           output logic [31:0] data);
    bit err;
    #0.2;
    check(longint'(cycle) < setup, $sformatf(
          "access to 0x%03h for cycle %0d placed too late", addr, setup));
    while (longint'(cycle) < setup - 1) begin
      @(posedge clk);
      #0.2;
    end
    if (write) begin
      u_apb.apb_write(addr, 32'hFFFF_FFFF, 4'hF);
      err = u_apb.last_err;
    end else begin
      u_apb.apb_read(addr, data, err);
    end
    check(!err, $sformatf("access to 0x%03h refused", addr));
    check(longint'(u_apb.last_start_cycle) + 1 == setup && wait_states() == 0, $sformatf(
          "access to 0x%03h set up in cycle %0d with %0d wait states, wanted cycle %0d",
          addr,
          u_apb.last_start_cycle + 1,
          wait_states(),
          setup
          ));
  endtask

  // from reset, START at pc, or for a negative pc send an unexpected result of qubit 9 ten cycles
  // after run_start. A non-negative offset places one access with its setup at run_start + offset.
  task automatic timed_run(input int pc, input bit stall, input bit write,
                           input logic [11:0] addr, input longint offset,
                           output logic [31:0] data);
    reset_pulse();
    clear_capture();
    irq_rise = -1;
    wr(ADDR_TIMEOUT, 32'd20);
    wr(ADDR_IRQ_ENABLE, 32'h4);
    u_evt.ready_on = !stall;
    if (pc >= 0) begin
      wr(ADDR_START_PC, 32'(pc));
      ctrl(32'(1 << CTRL_START_BIT));
      run_start = longint'(u_apb.last_start_cycle) + 1;
    end else begin
      #0.2 run_start = longint'(cycle);
      send(run_start + 10, 9, HIGH_I);
    end
    if (offset >= 0) access_at(run_start + offset, write, addr, data);
    if (stall) begin
      wait_cycles(20);
      u_evt.ready_on = 1'b1;
    end

    // every scenario ends by then, and STATUS is under test so it does not pace the run
    while (longint'(cycle) < run_start + 60) @(posedge clk);
    if (pc >= 0) wait_idle();
  endtask

  // cycle of the run's event after run_start, as the ports show it
  function automatic longint event_at(input timed_event_t kind);
    case (kind)
      AT_SHOT: if (u_evt.beats.size() > 0) return u_evt.beats[0].valid_cycle - 1 - run_start;
      AT_RECORD:
      if (u_res.records.size() > 0) return u_res.records[0].valid_cycle - 4 - run_start;
      AT_STALL: if (u_evt.stall_at.size() > 0) return u_evt.stall_at[0] - run_start;
      AT_LAND: if (u_ro.sent.size() > 0) return u_ro.sent[0].at + 3 - run_start;
    endcase
    return -1;
  endfunction

  // a read set up delay cycles after the event shows it and a read one cycle earlier does not
  task automatic read_boundary(input string what, input int pc, input bit stall,
                               input timed_event_t kind, input logic [11:0] addr,
                               input int delay, input logic [31:0] mask,
                               input logic [31:0] old_value, input logic [31:0] new_value);
    logic [31:0] data;
    logic [31:0] want;
    longint located;
    timed_run(pc, stall, 1'b0, addr, -1, data);
    located = event_at(kind);
    check(located > 0, $sformatf("%s: no event found", what));
    $display("%s: %s event in cycle %0d of the run, reads set up in cycles %0d and %0d", test_name,
             what, located, located + delay - 1, located + delay);
    for (int late = 0; late < 2; late++) begin
      timed_run(pc, stall, 1'b0, addr, located + delay - 1 + late, data);
      check(event_at(kind) == located, $sformatf(
            "%s: event moved from cycle %0d to %0d of the run", what, located, event_at(kind)));
      want = late ? new_value : old_value;
      check((data & mask) === (want & mask), $sformatf(
            "%s: read set up %0d cycles after the event gives 0x%08h, expected 0x%08h under 0x%08h",
            what,
            delay - 1 + late,
            data,
            want,
            mask
            ));
    end
  endtask

  task automatic test_regs_read_timing();
    localparam logic [31:0] RUN_BITS =
        32'(1 << STATUS_IDLE_BIT | 1 << STATUS_RUNNING_BIT | 1 << STATUS_DONE_BIT);
    logic [31:0] data;
    longint land;
    longint access;
    prepare();
    new_program();
    org(PC_LOSS);
    emit(w_shot());
    emit(w_measure(1, 1));
    emit(w_halt());
    org(PC_CANCEL);
    emit(w_shot());
    emit(w_layer(3));
    emit(w_measure(2, 2));
    emit(w_wait());
    org(PC_STALL);
    emit(w_shot());
    for (int k = 1; k <= 4; k++) emit(w_pulse(3, k));
    emit(w_halt());
    load_program();

    // the scenarios as the streams show them
    timed_run(PC_LOSS, 1'b0, 1'b0, '0, -1, data);
    want_shot(0);
    want_lost(1, 1, 0);
    check_beats("loss");
    check_records("loss");
    timed_run(PC_CANCEL, 1'b0, 1'b0, '0, -1, data);
    want_shot(0);
    want_word(PC_CANCEL + 1);
    want_cancel();
    want_cancelled(2, 2, 0);
    check_beats("cancel");
    check_records("cancel");

    // counters from the second cycle after the event
    read_boundary("SHOTS", PC_LOSS, 1'b0, AT_SHOT, ADDR_CNT_SHOTS, 2, '1, 0, 1);
    read_boundary("RECORDS for a loss", PC_LOSS, 1'b0, AT_RECORD, ADDR_CNT_RECORDS, 2, '1, 0, 1);
    read_boundary("LOST", PC_LOSS, 1'b0, AT_RECORD, ADDR_CNT_LOST, 2, '1, 0, 1);
    read_boundary("CANCELLED", PC_CANCEL, 1'b0, AT_RECORD, ADDR_CNT_CANCELLED, 2, '1, 0, 1);
    read_boundary("UNEXPECTED", -1, 1'b0, AT_LAND, ADDR_CNT_UNEXPECTED, 2, '1, 0, 1);
    read_boundary("STREAM_STALL", PC_STALL, 1'b1, AT_STALL, ADDR_CNT_STREAM_STALL, 2, '1, 0, 1);

    // a clear with its access phase in the cycle of the landing or the cycle after still counts it
    timed_run(-1, 1'b0, 1'b0, '0, -1, data);
    land = event_at(AT_LAND);
    for (int k = 0; k < 3; k++) begin
      timed_run(-1, 1'b0, 1'b1, ADDR_CNT_UNEXPECTED, land + k - 1, data);
      expect_reg(ADDR_CNT_UNEXPECTED, 32'(k < 2), $sformatf(
                 "UNEXPECTED cleared with its access phase %0d cycles after the landing", k));
    end

    // IRQ_STATUS and irq from the second cycle after the landing
    read_boundary("IRQ_STATUS.UNEXPECTED", -1, 1'b0, AT_LAND, ADDR_IRQ_STATUS, 2, 32'h4, 0, 32'h4);
    timed_run(-1, 1'b0, 1'b0, '0, -1, data);
    check(irq_rise - run_start == event_at(AT_LAND) + 2, $sformatf(
          "irq rose %0d cycles after the landing", irq_rise - run_start - event_at(AT_LAND)));

    // STATUS after a HALT that waits for the loss record
    read_boundary("STATUS after HALT", PC_LOSS, 1'b0, AT_RECORD, ADDR_STATUS, 2, RUN_BITS,
                  32'(1 << STATUS_RUNNING_BIT),
                  32'(1 << STATUS_IDLE_BIT | 1 << STATUS_DONE_BIT));

    // STATUS after START, where only a read straight behind the write sees the old value
    reset_pulse();
    wr(ADDR_TIMEOUT, 32'd20);
    wr(ADDR_START_PC, 32'(PC_LOSS));
    u_apb.back_to_back = 1'b1;
    fork
      begin
        ctrl(32'(1 << CTRL_START_BIT));
        access = longint'(u_apb.last_done_cycle);
      end
      begin
        #0.1;
        rd(ADDR_STATUS, data);
      end
    join
    u_apb.back_to_back = 1'b0;
    check(longint'(u_apb.last_start_cycle) == access, $sformatf(
          "STATUS read set up in cycle %0d, START access phase in cycle %0d",
          u_apb.last_start_cycle + 1,
          access
          ));
    check((data & RUN_BITS) === 32'(1 << STATUS_IDLE_BIT), $sformatf(
          "STATUS 0x%08h in the cycle after the START access phase", data));
    timed_run(PC_LOSS, 1'b0, 1'b0, ADDR_STATUS, 3, data);
    check((data & RUN_BITS) === 32'(1 << STATUS_RUNNING_BIT), $sformatf(
          "STATUS 0x%08h two cycles after the START access phase", data));
  endtask

  task automatic run_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "regs_reset": test_regs_reset();
      "regs_prog_window": test_regs_prog_window();
      "regs_counters": test_regs_counters();
      "regs_irq": test_regs_irq();
      "regs_refuse_busy": test_regs_refuse_busy();
      "reset_mid_traffic": test_reset_mid_traffic();
      "apb_after_reset": test_apb_after_reset();
      "start_held": test_start_held();
      "start_stop_together": test_start_stop_together();
      "abandon_start_together": test_abandon_start_together();
      "abandon": test_abandon();
      "meas_behind_queue": test_meas_behind_queue();
      "stop_open_layer": test_stop_open_layer();
      "error_open_layer": test_error_open_layer();
      "recover_open_layer": test_recover_open_layer();
      "recover_in_call": test_recover_in_call();
      "fifo_last_entry": test_fifo_last_entry();
      "fifo_full_host_stalled": test_fifo_full_host_stalled();
      "queue_last_place": test_queue_last_place();
      "result_queue_full": test_result_queue_full();
      "results_back_to_back": test_results_back_to_back();
      "result_at_expiry": test_result_at_expiry();
      "branch_decode_same_cycle": test_branch_decode_same_cycle();
      "stop_inside_layer": test_stop_inside_layer();
      "start_behind_cancel": test_start_behind_cancel();
      "error_inside_layer": test_error_inside_layer();
      "loss_inside_layer": test_loss_inside_layer();
      "shot_barrier": test_shot_barrier();
      "call_depth": test_call_depth();
      "loop_limits": test_loop_limits();
      "last_word": test_last_word();
      "err_reserved": test_err_reserved();
      "err_empty_slot": test_err_empty_slot();
      "branch_empty_mask": test_branch_empty_mask();
      "err_open_wait": test_err_open_wait();
      "err_stack_overflow": test_err_stack_overflow();
      "err_stack_underflow": test_err_stack_underflow();
      "err_pc_overrun": test_err_pc_overrun();
      "feedback_latency": test_feedback_latency();
      "jump_idle": test_jump_idle();
      "unexpected_result": test_unexpected_result();
      "regs_read_timing": test_regs_read_timing();
      default: found = 1'b0;
    endcase
  endtask

  initial begin
    bit found;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;

    run_test(test_name, found);
    if (!found) $fatal(1, "no test named %s", test_name);

    wait_cycles(20);
    errors += u_apb.errors + u_ro.errors + u_dut.u_top_sva.failures;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
