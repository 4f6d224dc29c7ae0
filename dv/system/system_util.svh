// pulses and layers of the programs
localparam int XY_DUR = 8;
localparam int XY_AMP = 2000;
localparam int RO_DUR = 24;
localparam int RO_AMP = 1500;
localparam int HEAVY_AMP = 32000;
localparam int PREP_LEN = 16;
localparam int RO_LEN = RO_DUR + 1;

// layer tags name the program layer, so a record of Monywa-PCC finds its header
localparam int TAG_PREP = 'h0100;
localparam int TAG_HEAVY_PREP = 'h0101;
localparam int TAG_MEAS = 'h0200;
localparam int TAG_VERIFY = 'h0300;
localparam int TAG_COND = 'h0400;
localparam int TAG_HEAVY = 'h0500;
localparam int TAG_ROT = 'h0600;
localparam int TAG_RUS_MEAS = 'h0700;
localparam int TAG_RUS_RESET = 'h0800;
localparam int TAG_DELAY = 'h0900;

// Monywa-PCC settings
int unsigned            lead = 16;
int unsigned            cooldown = 128;
int unsigned            defer_max = 2;
longint unsigned        budget_stage0 = 64'd20_000_000_000;

// sequencer settings
int unsigned            timeout = 0;
logic            [63:0] cal                                [32];
int                     cond_offset                        [32];
int                     expected_unexpected = 0;

// program under construction
logic            [64:0] prog                               [ $];
int                     start_pc = 0;
int                     recover_pc = 0;

// event stream probes, indexed like the schedule monitor's layers
longint                 evt_valid_since = -1;
longint                 evt_stall_cycles = 0;
logic            [64:0] evt_prev_beat;
bit                     evt_prev_waiting = 1'b0;
longint                 header_valid                       [ $];
longint                 header_prev_transfer               [ $];
longint                 earliest_end                       [ $];
longint                 horizon_end = 0;
longint                 last_transfer = -1;
int                     ready_low_count                    [ $];

// records against readout results
int                     record_cursor = 0;
int                     emitted_cursor = 0;
int                     result_queue                       [32]      [$];
longint                 ro_cycle_of                        [longint];
longint                 results_matched = 0;

function automatic void fail(input string text);
  errors++;
  $error("cycle %0d: %s", cycle, text);
  if (errors > 200) $fatal(1, "too many errors");
endfunction

function automatic void check_value(input string what, input longint seen, input longint expected);
  if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
endfunction

task automatic wait_cycles(input int count);
  repeat (count) @(posedge clk);
endtask

// register access

task automatic fbs_write(input logic [11:0] addr, input logic [31:0] data);
  logic [31:0] unused;
  bit err;
  u_apb_fbs.transfer(1'b1, addr, data, 4'hF, unused, err);
  if (err) fail($sformatf("sequencer refuses 0x%08h at 0x%03h", data, addr));
endtask

task automatic fbs_read(input logic [11:0] addr, output logic [31:0] data);
  bit err;
  u_apb_fbs.transfer(1'b0, addr, '0, 4'h0, data, err);
  if (err) fail($sformatf("sequencer refuses a read of 0x%03h", addr));
endtask

task automatic pcc_write(input logic [11:0] addr, input logic [31:0] data);
  logic [31:0] unused;
  bit err;
  u_apb_pcc.transfer(1'b1, addr, data, 4'hF, unused, err);
  if (err) fail($sformatf("Monywa-PCC refuses 0x%08h at 0x%03h", data, addr));
endtask

task automatic pcc_read(input logic [11:0] addr, output logic [31:0] data);
  bit err;
  u_apb_pcc.transfer(1'b0, addr, '0, 4'h0, data, err);
  if (err) fail($sformatf("Monywa-PCC refuses a read of 0x%03h", addr));
endtask

function automatic logic [11:0] stage_addr(input int stage, input logic [6:0] offset);
  return mpc_ref_pkg::ADDR_STAGE_BASE + mpc_ref_pkg::ADDR_STAGE_STRIDE * stage + 12'(offset);
endfunction

// reset

task automatic reset_system();
  @(posedge clk);
  #(0.3);
  rst_n = 1'b0;
  repeat (4) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  wait (in_reset == 1'b0);
  @(posedge clk);
endtask

// readout centres and the calibration that separates them

task automatic setup_readout();
  u_readout.latency = 16;
  u_readout.jitter  = 12;
  u_readout.noise   = 300;
  for (int q = 0; q < 32; q++) begin
    int zero_i;
    int zero_q;
    int step_i;
    int step_q;
    real angle;
    longint threshold;
    zero_i = int'($urandom % 12001) - 6000;
    zero_q = int'($urandom % 12001) - 6000;
    angle = 6.283185307 * real'($urandom % 3600) / 3600.0;
    step_i = int'($rtoi(4000.0 * $cos(angle)));
    step_q = int'($rtoi(4000.0 * $sin(angle)));
    u_readout.centre_i[q] = '{zero_i, zero_i + step_i};
    u_readout.centre_q[q] = '{zero_q, zero_q + step_q};
    threshold = (longint'(step_i) * longint'(2 * zero_i + step_i) +
                 longint'(step_q) * longint'(2 * zero_q + step_q)) / 2;
    cal[q] = {32'(threshold), 16'(step_q), 16'(step_i)};

    // every corner of the noise box must land on its own side
    for (int state = 0; state < 2; state++) begin
      for (int corner = 0; corner < 4; corner++) begin
        logic [15:0] i;
        logic [15:0] iq;
        i = 16'(u_readout.centre_i[q][state] + ((corner & 1) ? u_readout.noise : -u_readout.noise));
        iq = 16'(u_readout.centre_q[q][state] + ((corner & 2) ? u_readout.noise : -u_readout.noise));
        if (discriminate(cal[q], i, iq) != state)
          $fatal(1, "calibration of qubit %0d does not separate its states", q);
      end
    end
  end
endtask

// Monywa-PCC: energies on the readout channels at stage 0 and the XY channels at stage 1

task automatic setup_controller();
  logic [31:0] status;
  int waited;
  for (int c = RO_FIRST; c < RO_FIRST + NUM_RO; c++)
    pcc_write(mpc_ref_pkg::ADDR_COEF_BASE + 12'(4 * (64 * 0 + c)), 32'd1);
  for (int c = 0; c < NUM_XY; c++)
    pcc_write(mpc_ref_pkg::ADDR_COEF_BASE + 12'(4 * (64 * 1 + c)), 32'd1);
  pcc_write(mpc_ref_pkg::ADDR_SHIFT, 32'd0);
  for (int s = 0; s < 4; s++) begin
    pcc_write(stage_addr(s, mpc_ref_pkg::OFS_C1), 32'h1000_0000);
    pcc_write(stage_addr(s, mpc_ref_pkg::OFS_BIAS_XY), 32'd16);
    pcc_write(stage_addr(s, mpc_ref_pkg::OFS_BIAS_FLUX), 32'd16);
    pcc_write(stage_addr(s, mpc_ref_pkg::OFS_BIAS_RO), 32'd16);
  end
  pcc_write(stage_addr(0, mpc_ref_pkg::OFS_BUDGET_LO), budget_stage0[31:0]);
  pcc_write(stage_addr(0, mpc_ref_pkg::OFS_BUDGET_HI), {16'd0, budget_stage0[47:32]});
  pcc_write(mpc_ref_pkg::ADDR_LEAD, lead);
  pcc_write(mpc_ref_pkg::ADDR_COOLDOWN, cooldown);
  pcc_write(mpc_ref_pkg::ADDR_DEFER_MAX, defer_max);
  pcc_write(mpc_ref_pkg::ADDR_CTRL,
            (1 << mpc_ref_pkg::CTRL_ENABLE) | (1 << mpc_ref_pkg::CTRL_COMMIT));
  waited = 0;
  do begin
    pcc_read(mpc_ref_pkg::ADDR_STATUS, status);
    waited++;
  end while (status[mpc_ref_pkg::STATUS_COMMIT_PENDING] && waited < 1000);
  if (status[mpc_ref_pkg::STATUS_COMMIT_PENDING]) fail("commit of Monywa-PCC still pending");
  u_gen.lead = lead;
endtask

// TIMEOUT covers the deferrals, the wake windows and decisions of the layers that can wait
// ahead of a readout layer, and the readout chain
function automatic int unsigned timeout_cycles();
  int unsigned wake_window;
  wake_window = 32 * 64 / 4 + 32 + 8;
  return (defer_max + 1) * (cooldown + 2 * 64) + 9 * (lead + wake_window + 32) +
      u_readout.settle_cycles(
      RO_DUR
  ) + 64;
endfunction

// program building

function automatic int here();
  return prog.size();
endfunction

function automatic int emit(input logic [64:0] w);
  prog.push_back(w);
  return prog.size() - 1;
endfunction

function automatic void set_target(input int at, input int target);
  prog[at][TARGET_MSB:TARGET_LSB] = 11'(target);
endfunction

function automatic void emit_prep(input int tag);
  void'(emit(word_layer(tag, PREP_LEN)));
  for (int q = 0; q < NUM_XY; q++)
  void'(emit(word_pulse(q, WAVE_RANDOM, XY_AMP, XY_DUR, q / 4, q == NUM_XY - 1)));
endfunction

// one readout pulse per channel, each followed by the MEASUREs of its four qubits, which
// for the last channel come before its pulse because that pulse closes the layer
function automatic void emit_readout_layer(input int tag, input int slot_base, input int amp);
  void'(emit(word_layer(tag, RO_LEN)));
  for (int k = 0; k < NUM_RO; k++) begin
    if (k != NUM_RO - 1) void'(emit(word_pulse(RO_FIRST + k, WAVE_READ, amp, RO_DUR, k / 4)));
    for (int j = 0; j < QUBITS_PER_RO; j++)
    void'(emit(word_measure(4 * k + j, slot_base + 4 * k + j)));
  end
  void'(emit(word_pulse(RO_FIRST + NUM_RO - 1, WAVE_READ, amp, RO_DUR, (NUM_RO - 1) / 4, 1)));
endfunction

function automatic void emit_conditional(input int qubit);
  int skip;
  skip = emit(word_branch_bit(qubit, 1'b0, 0));
  void'(emit(word_layer(TAG_COND + qubit, cond_offset[qubit] + XY_DUR)));
  void'(emit(word_pulse(qubit, WAVE_FLIP, XY_AMP, XY_DUR, cond_offset[qubit], 1)));
  set_target(skip, here());
endfunction

// with group_match, one MATCH per readout group skips the group when all four read 0
function automatic void emit_reset_shot(input bit group_match, input bit heavy);
  void'(emit(word_shot()));
  emit_prep(heavy ? TAG_HEAVY_PREP : TAG_PREP);
  emit_readout_layer(heavy ? TAG_HEAVY : TAG_MEAS, 0, heavy ? HEAVY_AMP : RO_AMP);
  for (int k = 0; k < NUM_RO; k++) begin
    int skip;
    if (group_match) skip = emit(word_branch_match(k, 0));
    for (int j = 0; j < QUBITS_PER_RO; j++) emit_conditional(4 * k + j);
    if (group_match) set_target(skip, here());
  end
  emit_readout_layer(TAG_VERIFY, 32, RO_AMP);
endfunction

function automatic void group_masks();
  for (int k = 0; k < NUM_MASKS; k++) begin
    u_seq.masks[k] = 64'hF << (4 * k);
    u_seq.patterns[k] = '0;
  end
endfunction

function automatic void random_offsets();
  foreach (cond_offset[q]) cond_offset[q] = int'($urandom % 8);
endfunction

// sequencer set-up: calibration, masks, timeout, program and its read-back

task automatic setup_sequencer();
  logic [31:0] data;
  fbs_read(ADDR_ID, data);
  if (data !== ID_VALUE) fail($sformatf("sequencer ID reads 0x%08h", data));
  fbs_read(ADDR_VERSION, data);
  if (data !== VERSION_VALUE) fail($sformatf("sequencer VERSION reads 0x%08h", data));

  for (int q = 0; q < NUM_QUBITS; q++) begin
    fbs_write(ADDR_CAL_BASE + ADDR_ARRAY_STRIDE * q, cal[q][31:0]);
    fbs_write(ADDR_CAL_BASE + ADDR_ARRAY_STRIDE * q + 12'h4, cal[q][63:32]);
  end
  for (int m = 0; m < NUM_MASKS; m++) begin
    fbs_write(ADDR_MASK_BASE + ADDR_ARRAY_STRIDE * m, u_seq.masks[m][31:0]);
    fbs_write(ADDR_MASK_BASE + ADDR_ARRAY_STRIDE * m + 12'h4, u_seq.masks[m][63:32]);
    fbs_write(ADDR_PATTERN_BASE + ADDR_ARRAY_STRIDE * m, u_seq.patterns[m][31:0]);
    fbs_write(ADDR_PATTERN_BASE + ADDR_ARRAY_STRIDE * m + 12'h4, u_seq.patterns[m][63:32]);
  end
  fbs_write(ADDR_TIMEOUT, timeout);
  fbs_write(ADDR_START_PC, start_pc);
  fbs_write(ADDR_RECOVER_PC, recover_pc);
  fbs_write(ADDR_IRQ_ENABLE, 32'hF);

  if (prog.size() > PROG_DEPTH) $fatal(1, "program of %0d words", prog.size());
  fbs_write(ADDR_PROG_ADDR, 0);
  foreach (prog[n]) begin
    fbs_write(ADDR_PROG_DATA0, prog[n][31:0]);
    fbs_write(ADDR_PROG_DATA1, prog[n][63:32]);
    fbs_write(ADDR_PROG_DATA2, {31'd0, prog[n][64]});
  end
  fbs_write(ADDR_PROG_ADDR, 0);
  foreach (prog[n]) begin
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] last;
    fbs_read(ADDR_PROG_DATA0, low);
    fbs_read(ADDR_PROG_DATA1, high);
    fbs_read(ADDR_PROG_DATA2, last);
    if ({last[0], high, low} !== prog[n])
      fail($sformatf(
           "program word %0d reads back {%0b, 0x%08h%08h}, written {%0b, 0x%016h}",
           n,
           last[0],
           high,
           low,
           prog[n][64],
           prog[n][63:0]
           ));
  end

  foreach (u_seq.program_words[n]) u_seq.program_words[n] = n < prog.size() ? prog[n] : '0;
  u_seq.start_pc   = start_pc;
  u_seq.recover_pc = recover_pc;
  $display("program of %0d words, TIMEOUT %0d, LEAD %0d, COOLDOWN %0d, DEFER_MAX %0d", prog.size(),
           timeout, lead, cooldown, defer_max);
endtask

// run control

task automatic start_sequencer();
  u_seq.begin_run();
  fbs_write(ADDR_CTRL, 32'd1 << CTRL_START_BIT);
  model_ctrl(1'b1, 1'b0, 1'b0);
endtask

task automatic wait_sequencer(input bit done, input longint limit);
  logic [31:0] status;
  longint start;
  start = longint'(cycle);
  do begin
    wait_cycles(64);
    fbs_read(ADDR_STATUS, status);
  end while ((!status[STATUS_IDLE_BIT] || (done && !status[STATUS_DONE_BIT])) &&
             longint'(cycle) - start < limit);
  if (!status[STATUS_IDLE_BIT] || (done && !status[STATUS_DONE_BIT]))
    fail($sformatf(
         "sequencer not %s after %0d cycles, STATUS 0x%08h", done ? "done" : "idle", limit, status
         ));
endtask

task automatic wait_records_drained();
  logic [31:0] written;
  int waited;
  waited = 0;
  do begin
    wait_cycles(16);
    fbs_read(ADDR_CNT_RECORDS, written);
    waited++;
  end while (longint'(written) != u_host.received && waited < 20000);
  if (longint'(written) != u_host.received)
    fail($sformatf("%0d records written, %0d taken by the host", written, u_host.received));
endtask

task automatic wait_controller_idle();
  logic [31:0] status;
  int waited;
  waited = 0;
  do begin
    wait_cycles(16);
    pcc_read(mpc_ref_pkg::ADDR_STATUS, status);
    waited++;
  end while ((!status[mpc_ref_pkg::STATUS_IDLE] || status[mpc_ref_pkg::STATUS_RUNNING]) &&
             waited < 20000);
  if (!status[mpc_ref_pkg::STATUS_IDLE])
    fail($sformatf("Monywa-PCC not idle, STATUS 0x%08h", status));
endtask

// event stream probes

always @(posedge clk) begin
  ready_low_count.push_back(
      (ready_low_count.size() == 0 ? 0 : ready_low_count[$]) + (evt_tready !== 1'b1 ? 1 : 0));
  if (!in_reset) begin
    if (evt_prev_waiting && (evt_tvalid !== 1'b1 || {evt_tlast, evt_tdata} !== evt_prev_beat))
      fail("event beat changed or withdrawn before its transfer");
    evt_prev_waiting = evt_tvalid === 1'b1 && evt_tready !== 1'b1;
    evt_prev_beat = {evt_tlast, evt_tdata};
    if (evt_tvalid === 1'b1 && evt_valid_since < 0) evt_valid_since = longint'(cycle);
    if (evt_tvalid === 1'b1 && evt_tready !== 1'b1) evt_stall_cycles++;
    if (evt_tvalid === 1'b1 && evt_tready === 1'b1) begin
      longint issued;
      issued = evt_valid_since - 1;
      if (evt_tdata[KIND_MSB:KIND_LSB] == KIND_LAYER) begin
        header_valid.push_back(evt_valid_since);
        header_prev_transfer.push_back(last_transfer);
        earliest_end.push_back(-1);
        if (horizon_end < issued + 1) horizon_end = issued + 1;
        horizon_end += longint'(evt_tdata[15:0]);
      end
      if (evt_tlast && evt_tdata[KIND_MSB:KIND_LSB] != KIND_CONTROL && earliest_end.size() != 0)
        earliest_end[$] = horizon_end > issued + 1 ? horizon_end : issued + 1;
      last_transfer   = longint'(cycle);
      evt_valid_since = -1;
    end
  end else begin
    evt_prev_waiting = 1'b0;
    evt_valid_since  = -1;
  end
  check_records();
end

// records against the readout chain

function automatic void collect_results();
  while (emitted_cursor < u_readout.emitted.size()) begin
    result_queue[u_readout.emitted[emitted_cursor].qubit].push_back(emitted_cursor);
    emitted_cursor++;
  end
endfunction

function automatic void check_result_record(input int id);
  logic [63:0] record;
  int qubit;
  int k;
  bit state;
  system_pkg::layer_record layer;
  record = u_seq.measures[id].record;
  qubit  = u_seq.measures[id].qubit;
  if (result_queue[qubit].size() == 0) begin
    fail($sformatf("record 0x%016h of qubit %0d, but no result of that qubit is left", record, qubit
         ));
    return;
  end
  k = result_queue[qubit].pop_front();
  if (record[REC_I_MSB:REC_I_LSB] !== u_readout.emitted[k].i ||
      record[REC_Q_MSB:REC_Q_LSB] !== u_readout.emitted[k].q)
    fail($sformatf(
         "record 0x%016h of qubit %0d, next result on ro_* was I 0x%04h Q 0x%04h",
         record,
         qubit,
         u_readout.emitted[k].i,
         u_readout.emitted[k].q
         ));
  state = discriminate(cal[qubit], u_readout.emitted[k].i, u_readout.emitted[k].q);
  if (record[REC_STATE_BIT] !== state)
    fail($sformatf(
         "record 0x%016h of qubit %0d has state %0b, the discriminator gives %0b",
         record,
         qubit,
         record[REC_STATE_BIT],
         state
         ));
  if (u_readout.emitted[k].state != state)
    fail($sformatf(
         "qubit %0d was in state %0b and reads %0b", qubit, u_readout.emitted[k].state, state));
  if (u_seq.measures[id].record_cycle <= u_readout.emitted[k].out_cycle + 3)
    fail($sformatf(
         "record of qubit %0d taken in cycle %0d, its result was on ro_* in cycle %0d",
         qubit,
         u_seq.measures[id].record_cycle,
         u_readout.emitted[k].out_cycle
         ));
  layer = u_sched.layer_at(u_readout.emitted[k].pulse_cycle);
  if (layer == null) begin
    fail($sformatf(
         "result of qubit %0d comes from a pulse in cycle %0d that no layer holds",
         qubit,
         u_readout.emitted[k].pulse_cycle
         ));
  end else if (layer.index != u_seq.measures[id].layer_index) begin
    fail($sformatf(
         "result of layer %0d (tag 0x%04h, shot %0d) landed in a measurement of layer %0d (shot %0d)",
         layer.index,
         layer.tag,
         layer.shot,
         u_seq.measures[id].layer_index,
         u_seq.measures[id].shot
         ));
  end
  if (u_seq.measures[id].layer_index >= 0)
    ro_cycle_of[longint'(u_seq.measures[id].layer_index)*32+qubit] = u_readout.emitted[k].out_cycle;
  results_matched++;
endfunction

function automatic void check_lost_record(input int id);
  int index;
  index = u_seq.measures[id].layer_index;
  if (index < 0 || index >= u_sched.layers.size()) return;
  if (!u_seq.measures[id].record[REC_CANCELLED_BIT] && u_sched.layers[index].start >= 0 &&
      !u_sched.layers[index].stopped)
    fail($sformatf(
         "measurement of qubit %0d lost although its layer %0d (tag 0x%04h) played",
         u_seq.measures[id].qubit,
         index,
         u_sched.layers[index].tag
         ));
endfunction

function automatic void check_records();
  collect_results();
  while (record_cursor < u_seq.recorded_ids.size()) begin
    int id;
    id = u_seq.recorded_ids[record_cursor];
    record_cursor++;
    if (u_seq.measures[id].record[REC_LOST_BIT]) check_lost_record(id);
    else check_result_record(id);
  end
endfunction

// end of a run: counters, status and interrupts against what the ports showed

task automatic finish_checks(input int expect_format, input int expect_aborted,
                             input int expect_trips);
  logic [31:0] data;
  int left;
  int stopped;
  wait_controller_idle();
  wait_records_drained();
  wait_cycles(32);
  u_seq.finish();
  check_records();

  left = 0;
  for (int q = 0; q < 32; q++) left += result_queue[q].size();
  check_value("results on ro_* that landed in no measurement", left, expected_unexpected);

  fbs_read(ADDR_CNT_RECORDS, data);
  check_value("RECORDS", data, u_host.received);
  fbs_read(ADDR_CNT_LOST, data);
  check_value("LOST", data, u_seq.lost_seen);
  fbs_read(ADDR_CNT_CANCELLED, data);
  check_value("CANCELLED", data, u_seq.cancelled_seen);
  fbs_read(ADDR_CNT_UNEXPECTED, data);
  check_value("UNEXPECTED", data, expected_unexpected);
  fbs_read(ADDR_CNT_SHOTS, data);
  check_value("SHOTS", data, u_seq.shots_sent);
  fbs_read(ADDR_CNT_STREAM_STALL, data);
  check_value("STREAM_STALL", data, evt_stall_cycles);
  fbs_read(ADDR_CNT_BRANCH_WAIT, data);
  if (data == 0) fail("no BRANCH ever waited for a result");

  fbs_read(ADDR_STATUS, data);
  if (!data[STATUS_IDLE_BIT] || data[STATUS_RUNNING_BIT] || data[STATUS_ERROR_BIT] ||
      !data[STATUS_DONE_BIT] || data[14:8] != 0)
    fail($sformatf("sequencer STATUS 0x%08h at the end", data));
  fbs_read(ADDR_IRQ_STATUS, data);
  if (!data[IRQ_DONE_BIT]) fail("IRQ_STATUS.DONE clear after HALT");
  if (data[IRQ_LOST_BIT] != (u_seq.lost_seen != 0 || u_seq.recoveries != 0))
    fail($sformatf(
         "IRQ_STATUS.LOST is %0b with %0d losses and %0d recoveries",
         data[IRQ_LOST_BIT],
         u_seq.lost_seen,
         u_seq.recoveries
         ));
  if (data[IRQ_UNEXPECTED_BIT] != (expected_unexpected != 0)) fail("IRQ_STATUS.UNEXPECTED wrong");
  if (data[IRQ_ERROR_BIT]) fail("IRQ_STATUS.ERROR set");
  if (fbs_irq !== (data[3:0] != 0))
    fail($sformatf("irq is %b with IRQ_STATUS 0x%0h", fbs_irq, data));

  pcc_read(mpc_ref_pkg::ADDR_CNT_FORMAT, data);
  if (expect_format >= 0) check_value("Monywa-PCC FORMAT", data, expect_format);
  else if (data > u_seq.cancel_beats)
    fail($sformatf("FORMAT %0d above %0d cancel beats", data, u_seq.cancel_beats));
  pcc_read(mpc_ref_pkg::ADDR_CNT_ABORTED, data);
  if (expect_aborted >= 0) check_value("Monywa-PCC ABORTED", data, expect_aborted);
  pcc_read(mpc_ref_pkg::ADDR_CNT_TRIP, data);
  check_value("Monywa-PCC TRIPS", data, expect_trips);

  $display(
      "sequence check: %0d beats, %0d shots, %0d records (%0d results, %0d lost, %0d cancelled), %0d recoveries, %0d cancel beats, %0d branches taken, %0d not taken, %0d not executed at a stop",
      u_seq.beats_checked, u_seq.shots_sent, u_seq.records_seen, results_matched, u_seq.lost_seen,
      u_seq.cancelled_seen, u_seq.recoveries, u_seq.cancel_beats, u_seq.branches_taken,
      u_seq.branches_not_taken, u_seq.unexecuted);
  stopped = 0;
  foreach (u_sched.started[n]) if (u_sched.started[n].stopped) stopped++;
  $display(
      "schedule check: %0d layers, %0d started, %0d stopped, %0d ended, %0d pulses issued as scheduled, %0d qubit flips, %0d readout results, %0d readouts cut, %0d stream stall cycles, longest host burst %0d",
      u_sched.layers.size(), u_sched.started.size(), stopped, u_sched.layers_ended,
      u_sched.pulses_checked, u_qubits.flips, u_readout.emitted.size(), u_readout.cut.size(),
      evt_stall_cycles, u_host.longest_burst);
endtask

// every layer the stream sent played in full
function automatic void check_all_played();
  foreach (u_sched.layers[n]) begin
    if (u_sched.layers[n].start < 0 || u_sched.layers[n].finish < 0 || u_sched.layers[n].stopped)
      fail($sformatf(
           "layer %0d (tag 0x%04h, shot %0d) did not play in full",
           n,
           u_sched.layers[n].tag,
           u_sched.layers[n].shot
           ));
  end
endfunction
