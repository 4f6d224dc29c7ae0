`timescale 1ns / 1ps

module tb_track;

  localparam int NUM_SLOTS = 64;
  localparam int NUM_QUBITS = 32;
  localparam int DEPTH = 4;
  localparam int HORIZON_MAX = (1 << 24) - 1;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam realtime PERIOD = 2.222;

  localparam int KIND_RESULT = 0;
  localparam int KIND_CANCELLED = 1;
  localparam int KIND_LOST = 2;

  typedef struct {
    int slot;
    bit open;
    longint e;
    longint b;
    bit b_set;
    longint closed_at;
  } entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic dsc_valid = 1'b0;
  logic [4:0] dsc_qubit = '0;
  logic dsc_state = 1'b0;
  logic [15:0] dsc_i = '0;
  logic [15:0] dsc_q = '0;
  logic exe_meas_valid = 1'b0;
  logic [4:0] exe_meas_qubit = '0;
  logic [5:0] exe_meas_slot = '0;
  logic exe_meas_open = 1'b0;
  logic exe_close_valid = 1'b0;
  logic exe_cancel_valid = 1'b0;
  logic exe_abandon_valid = 1'b0;
  logic exe_start_valid = 1'b0;
  logic [23:0] exe_horizon = '0;
  logic [15:0] exe_shot_id = '0;
  logic [29:0] reg_timeout = '0;

  wire trk_resolve_valid;
  wire [5:0] trk_resolve_slot;
  wire [4:0] trk_resolve_qubit;
  wire [63:0] trk_slot_known;
  wire [63:0] trk_slot_lost;
  wire [63:0] trk_slot_value;
  wire trk_rec_valid;
  wire [63:0] trk_rec_data;
  wire trk_rec_lost;
  wire trk_rec_cancelled;
  wire trk_unexpected;

  mpc_fbs_track u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .dsc_valid        (dsc_valid),
      .dsc_qubit        (dsc_qubit),
      .dsc_state        (dsc_state),
      .dsc_i            (dsc_i),
      .dsc_q            (dsc_q),
      .exe_meas_valid   (exe_meas_valid),
      .exe_meas_qubit   (exe_meas_qubit),
      .exe_meas_slot    (exe_meas_slot),
      .exe_meas_open    (exe_meas_open),
      .exe_close_valid  (exe_close_valid),
      .exe_cancel_valid (exe_cancel_valid),
      .exe_abandon_valid(exe_abandon_valid),
      .exe_start_valid  (exe_start_valid),
      .exe_horizon      (exe_horizon),
      .exe_shot_id      (exe_shot_id),
      .reg_timeout      (reg_timeout),
      .trk_resolve_valid(trk_resolve_valid),
      .trk_resolve_slot (trk_resolve_slot),
      .trk_resolve_qubit(trk_resolve_qubit),
      .trk_slot_known   (trk_slot_known),
      .trk_slot_lost    (trk_slot_lost),
      .trk_slot_value   (trk_slot_value),
      .trk_rec_valid    (trk_rec_valid),
      .trk_rec_data     (trk_rec_data),
      .trk_rec_lost     (trk_rec_lost),
      .trk_rec_cancelled(trk_rec_cancelled),
      .trk_unexpected   (trk_unexpected)
  );

  always #(PERIOD / 2) clk = ~clk;

  // reference model of track
  entry_t queue[NUM_QUBITS][$];
  bit owed[NUM_SLOTS];
  bit known[NUM_SLOTS];
  bit lost[NUM_SLOTS];
  bit value[NUM_SLOTS];
  int slot_qubit[NUM_SLOTS];
  longint last_leave[NUM_QUBITS];
  longint cycle = 0;

  bit rec_due = 1'b0;
  logic [63:0] rec_due_data;
  bit rec_due_lost;
  bit rec_due_cancelled;
  bit unexpected_due = 1'b0;
  bit retire_before = 1'b0;

  // exec as track sees it: busy slots and pending places per qubit, released by resolve strobes
  bit busy[NUM_SLOTS];
  int places[NUM_QUBITS];
  bit layer_open = 1'b0;
  bit stopped = 1'b0;
  int layer_count = 0;
  int horizon = 0;
  int timeout = 0;
  int hold_meas = 0;
  int issued[NUM_SLOTS];
  int recorded[NUM_SLOTS];

  // inputs for the next cycle
  bit nxt_dsc_valid;
  int nxt_dsc_qubit;
  bit nxt_dsc_state;
  logic [15:0] nxt_dsc_i;
  logic [15:0] nxt_dsc_q;
  bit nxt_meas_valid;
  int nxt_meas_qubit;
  int nxt_meas_slot;
  bit nxt_meas_open;
  bit nxt_close;
  bit nxt_cancel;
  bit nxt_abandon;
  bit nxt_start;
  int nxt_timeout;
  logic [15:0] nxt_shot;

  // test knobs
  string test_name;
  int seed = 1;
  logic [31:0] now_start;
  int errors = 0;
  int run_cycles = 20000;
  int p_meas = 40;
  int p_result = 30;
  int p_target = 85;
  int p_open = 10;
  int p_close = 15;
  int p_cancel = 3;
  int p_stop = 50;
  int p_halt = 2;
  int p_abandon = 10;
  int p_start = 20;
  int p_bump = 5;
  int len_max = 16;
  int open_below = HORIZON_MAX;
  int qubit_span = NUM_QUBITS;
  bit race_results = 1'b0;
  bit stray_results = 1'b0;
  bit fill_then_abandon = 1'b0;
  int timeout_choice[$];
  int fill_rounds = 0;
  bit filling = 1'b0;
  int stray_qubits[$];
  longint stray_from = 0;

  // coverage
  int cov_land = 0;
  int cov_loss = 0;
  int cov_cancelled = 0;
  int cov_unexpected = 0;
  int cov_land_at_expiry = 0;
  int cov_land_full = 0;
  int cov_loss_long = 0;
  int cov_cancel_land = 0;
  int cov_after_cancel = 0;
  int cov_owed_peak = 0;
  int cov_quick = 0;
  int cov_head_late = 0;
  int cov_meas_close = 0;
  int cov_land_open = 0;
  int cov_append_stray = 0;

  function automatic int rnd(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  function automatic longint deadline(entry_t h);
    longint base;
    base = (h.e > h.b) ? h.e : h.b;
    return base + timeout;
  endfunction

  function automatic bit head_expired(int q, longint at);
    entry_t h;
    if (queue[q].size() == 0 || timeout == 0) return 1'b0;
    h = queue[q][0];
    if (h.open || !h.b_set) return 1'b0;
    return at >= deadline(h);
  endfunction

  function automatic int owed_count();
    int n = 0;
    foreach (owed[s]) n += owed[s];
    return n;
  endfunction

  function automatic int busy_count();
    int n = 0;
    foreach (busy[s]) n += busy[s];
    return n;
  endfunction

  function automatic bit model_empty();
    foreach (queue[q]) if (queue[q].size() != 0) return 1'b0;
    return owed_count() == 0;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // compare the outputs of this cycle with the model, then advance the model to the next cycle
  task automatic check_and_step();
    bit land;
    int kind;
    int r_slot;
    int r_qubit;
    bit r_valid;
    logic [63:0] r_data;
    int dq;
    bit retire_now;

    dq = int'(dsc_qubit);
    retire_now = 1'b0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      for (int i = 0; i < queue[q].size(); i++) begin
        if (exe_abandon_valid || (exe_cancel_valid && queue[q][i].open)) retire_now = 1'b1;
      end
    end
    land = dsc_valid && queue[dq].size() != 0;
    r_valid = 1'b0;
    kind = KIND_RESULT;
    r_slot = 0;
    r_qubit = 0;
    if (land) begin
      r_valid = 1'b1;
      r_slot  = queue[dq][0].slot;
      r_qubit = dq;
    end else if (owed_count() != 0) begin
      // the cycle after a cancel or abandon that retired anything writes no cancelled record,
      // and a loss still waits
      if (!retire_before) begin
        r_valid = 1'b1;
        kind = KIND_CANCELLED;
        for (int s = NUM_SLOTS - 1; s >= 0; s--) if (owed[s]) r_slot = s;
        r_qubit = slot_qubit[r_slot];
      end
    end else begin
      for (int q = NUM_QUBITS - 1; q >= 0; q--) begin
        if (head_expired(q, cycle)) begin
          r_valid = 1'b1;
          kind = KIND_LOST;
          r_qubit = q;
          r_slot = queue[q][0].slot;
        end
      end
    end

    // outputs of this cycle
    if (trk_resolve_valid !== r_valid) begin
      fail($sformatf(
           "resolve valid %b, expected %b (kind %0d slot %0d qubit %0d)",
           trk_resolve_valid,
           r_valid,
           kind,
           r_slot,
           r_qubit
           ));
    end else if (r_valid && (trk_resolve_slot !== 6'(r_slot) || trk_resolve_qubit !== 5'(r_qubit))) begin
      fail($sformatf(
           "resolve slot %0d qubit %0d, expected slot %0d qubit %0d (kind %0d)",
           trk_resolve_slot,
           trk_resolve_qubit,
           r_slot,
           r_qubit,
           kind
           ));
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (trk_slot_known[s] !== known[s] || trk_slot_lost[s] !== lost[s] ||
          trk_slot_value[s] !== value[s]) begin
        fail($sformatf(
             "slot %0d known/lost/value %b%b%b, expected %b%b%b",
             s,
             trk_slot_known[s],
             trk_slot_lost[s],
             trk_slot_value[s],
             known[s],
             lost[s],
             value[s]
             ));
        break;
      end
    end
    if (trk_rec_valid !== rec_due) begin
      fail($sformatf("record valid %b, expected %b", trk_rec_valid, rec_due));
    end else if (rec_due && (trk_rec_data !== rec_due_data || trk_rec_lost !== rec_due_lost ||
                             trk_rec_cancelled !== rec_due_cancelled)) begin
      fail($sformatf(
           "record %h lost %b cancelled %b, expected %h lost %b cancelled %b",
           trk_rec_data,
           trk_rec_lost,
           trk_rec_cancelled,
           rec_due_data,
           rec_due_lost,
           rec_due_cancelled
           ));
    end
    if (trk_unexpected !== unexpected_due) begin
      fail($sformatf("unexpected %b, expected %b", trk_unexpected, unexpected_due));
    end

    // coverage of the cases the directed tests aim at
    if (land) begin
      entry_t h = queue[dq][0];
      cov_land++;
      if (queue[dq].size() == DEPTH) cov_land_full++;
      if (h.open) cov_land_open++;
      if (!h.open && h.b_set && timeout != 0 && cycle == deadline(h)) cov_land_at_expiry++;
      if (exe_cancel_valid && h.open) cov_cancel_land++;
    end
    if (dsc_valid && cycle > stray_from) begin
      foreach (stray_qubits[i]) if (stray_qubits[i] == dq) cov_after_cancel++;
    end
    if (kind == KIND_LOST && r_valid) begin
      entry_t h = queue[r_qubit][0];
      cov_loss++;
      if (h.e - h.closed_at > timeout) cov_loss_long++;
      if (cycle == ((h.e > h.b) ? h.e : h.b) + 1) cov_quick++;
      if (h.b > h.e) cov_head_late++;
      if (cycle < h.e + timeout) fail("loss before the earliest end plus TIMEOUT");
    end
    if (kind == KIND_CANCELLED && r_valid) cov_cancelled++;
    if (dsc_valid && !land) cov_unexpected++;
    if (dsc_valid && !land && exe_meas_valid && exe_meas_qubit == dsc_qubit) cov_append_stray++;
    if (exe_meas_valid && exe_close_valid) cov_meas_close++;

    // record of this cycle, checked in the next
    rec_due = r_valid;
    rec_due_lost = r_valid && kind == KIND_LOST;
    rec_due_cancelled = r_valid && kind == KIND_CANCELLED;
    r_data = '0;
    r_data[63] = kind != KIND_RESULT;
    r_data[62] = kind == KIND_CANCELLED;
    r_data[61] = (kind == KIND_RESULT) ? dsc_state : 1'b0;
    r_data[60:56] = 5'(r_qubit);
    r_data[55:50] = 6'(r_slot);
    r_data[47:32] = exe_shot_id;
    if (kind == KIND_RESULT) begin
      r_data[31:16] = dsc_i;
      r_data[15:0]  = dsc_q;
    end
    rec_due_data   = r_data;
    unexpected_due = dsc_valid && !land;
    if (r_valid) recorded[r_slot]++;

    // resolve
    if (r_valid) begin
      if (kind == KIND_CANCELLED) begin
        owed[r_slot] = 1'b0;
      end else begin
        void'(queue[r_qubit].pop_front());
        last_leave[r_qubit] = cycle;
        if (queue[r_qubit].size() != 0) begin
          queue[r_qubit][0].b = cycle + 1;
          queue[r_qubit][0].b_set = 1'b1;
        end
        known[r_slot] = kind == KIND_RESULT;
        lost[r_slot]  = kind == KIND_LOST;
        value[r_slot] = kind == KIND_RESULT && dsc_state;
      end
    end

    // retirement of the open layer or of everything
    if (exe_cancel_valid || exe_abandon_valid) begin
      for (int q = 0; q < NUM_QUBITS; q++) begin
        while (queue[q].size() != 0 &&
               (exe_abandon_valid || queue[q][queue[q].size()-1].open)) begin
          entry_t t = queue[q].pop_back();
          owed[t.slot]  = 1'b1;
          known[t.slot] = 1'b0;
          lost[t.slot]  = 1'b1;
          value[t.slot] = 1'b0;
          last_leave[q] = cycle;
        end
        for (int i = 0; i < queue[q].size(); i++)
        if (queue[q][i].open) fail("open measurement behind a closed one");
      end
    end

    // close
    if (exe_close_valid) begin
      for (int q = 0; q < NUM_QUBITS; q++) begin
        for (int i = 0; i < queue[q].size(); i++) begin
          if (queue[q][i].open) begin
            queue[q][i].open = 1'b0;
            queue[q][i].e = cycle + exe_horizon;
            queue[q][i].closed_at = cycle;
          end
        end
      end
    end

    // append
    if (exe_meas_valid) begin
      entry_t n;
      int q = int'(exe_meas_qubit);
      int s = int'(exe_meas_slot);
      n.slot = s;
      n.open = exe_meas_open && !exe_close_valid;
      n.e = cycle + exe_horizon;
      n.closed_at = cycle;
      n.b_set = queue[q].size() == 0;
      n.b = (cycle - 1 > last_leave[q] + 1) ? cycle - 1 : last_leave[q] + 1;
      queue[q].push_back(n);
      if (queue[q].size() > DEPTH) fail($sformatf("queue of qubit %0d over %0d", q, DEPTH));
      known[s] = 1'b0;
      lost[s] = 1'b0;
      value[s] = 1'b0;
      slot_qubit[s] = q;
    end

    if (exe_start_valid) begin
      foreach (known[s]) begin
        known[s] = 1'b0;
        lost[s]  = 1'b0;
        value[s] = 1'b0;
      end
    end

    if (owed_count() > cov_owed_peak) cov_owed_peak = owed_count();
    retire_before = retire_now;
    cycle++;
  endtask

  // exec's issue for the next cycle, decided from its state before this cycle's resolve
  task automatic issue_command();
    bit stray_now;
    nxt_meas_valid = 1'b0;
    nxt_close = 1'b0;
    nxt_cancel = 1'b0;
    nxt_abandon = 1'b0;
    nxt_start = 1'b0;
    nxt_meas_open = 1'b0;
    nxt_timeout = timeout;
    stray_now = 1'b0;
    if (horizon > 0) horizon--;
    if (hold_meas > 0) hold_meas--;

    if (stopped) begin
      if (busy_count() == 0 && chance(p_start)) begin
        nxt_start = 1'b1;
        stopped   = 1'b0;
        if (timeout_choice.size() != 0) nxt_timeout = timeout_choice[rnd(timeout_choice.size())];
        hold_meas = 2;
        filling   = fill_then_abandon;
      end else if (busy_count() != 0 && chance(p_abandon)) begin
        nxt_abandon = 1'b1;
      end
    end else if (filling) begin
      // fill every slot without results, then stop and abandon
      if (busy_count() == NUM_SLOTS) begin
        if (layer_open) begin
          nxt_cancel = chance(50);
          nxt_close  = !nxt_cancel;
          layer_open = 1'b0;
        end else begin
          filling = 1'b0;
          stopped = 1'b1;
          nxt_abandon = 1'b1;
          fill_rounds++;
        end
      end else if (hold_meas == 0) begin
        if (!layer_open && chance(20)) begin
          layer_open = 1'b1;
          horizon += 1 + rnd(len_max);
        end else if (layer_open && chance(5)) begin
          nxt_close  = 1'b1;
          layer_open = 1'b0;
        end
        pick_measure();
      end
    end else begin
      if (layer_open && chance(p_cancel)) begin
        nxt_cancel = 1'b1;
        layer_open = 1'b0;
        stray_now = stray_results;
        stopped = chance(p_stop);
      end else if (layer_open && chance(p_close)) begin
        nxt_close  = 1'b1;
        layer_open = 1'b0;
        if (chance(10)) pick_measure();
        if (nxt_meas_valid) nxt_meas_open = 1'b1;
      end else if (!layer_open && horizon <= open_below && chance(p_open)) begin
        layer_open = 1'b1;
        horizon += rnd(len_max + 1);
      end else if (chance(p_bump)) begin
        horizon += rnd(len_max + 1);
      end else if (!layer_open && chance(p_halt)) begin
        stopped = 1'b1;
      end else if (hold_meas == 0 && chance(p_meas)) begin
        pick_measure();
      end
    end
    if (horizon > HORIZON_MAX) horizon = HORIZON_MAX;

    // qubits whose open measurements the cancel retires, for strays in the cycles after it
    if (cycle > stray_from + 3) stray_qubits.delete();
    if (stray_now) begin
      stray_qubits.delete();
      stray_from = cycle;
      for (int q = 0; q < NUM_QUBITS; q++) begin
        for (int i = 0; i < queue[q].size(); i++) begin
          if (queue[q][i].open) begin
            stray_qubits.push_back(q);
            break;
          end
        end
      end
    end
  endtask

  task automatic pick_measure();
    int q;
    int s;
    int tries = 0;
    do begin
      q = rnd(qubit_span);
      tries++;
    end while (places[q] >= DEPTH && tries < 64);
    if (places[q] >= DEPTH) return;
    if (busy_count() == NUM_SLOTS) return;
    do s = rnd(NUM_SLOTS); while (busy[s]);
    nxt_meas_valid = 1'b1;
    nxt_meas_qubit = q;
    nxt_meas_slot = s;
    nxt_meas_open = layer_open;
    busy[s] = 1'b1;
    places[q]++;
    issued[s]++;
  endtask

  // the result in the discriminator's output register in the next cycle
  task automatic pick_result(bit cancel_next);
    int candidates[$];
    int q;
    nxt_dsc_valid = 1'b0;
    nxt_dsc_state = rnd(2);
    nxt_dsc_i = 16'($urandom);
    nxt_dsc_q = 16'($urandom);

    if (race_results) begin
      for (int k = 0; k < NUM_QUBITS; k++)
      if (head_expired(k, cycle) && !head_expired(k, cycle - 1)) candidates.push_back(k);
      if (candidates.size() != 0 && chance(70)) begin
        nxt_dsc_valid = 1'b1;
        nxt_dsc_qubit = candidates[rnd(candidates.size())];
        return;
      end
      candidates.delete();
    end
    if (cancel_next) begin
      for (int k = 0; k < NUM_QUBITS; k++)
      if (queue[k].size() != 0 && queue[k][0].open) candidates.push_back(k);
      if (candidates.size() != 0) begin
        nxt_dsc_valid = 1'b1;
        nxt_dsc_qubit = candidates[rnd(candidates.size())];
        return;
      end
    end
    // a stray result for a qubit whose empty queue takes a measurement in the same cycle
    if (nxt_meas_valid && queue[nxt_meas_qubit].size() == 0 && chance(15)) begin
      nxt_dsc_valid = 1'b1;
      nxt_dsc_qubit = nxt_meas_qubit;
      return;
    end
    if (stray_qubits.size() != 0 && chance(80)) begin
      nxt_dsc_valid = 1'b1;
      nxt_dsc_qubit = stray_qubits[rnd(stray_qubits.size())];
      return;
    end
    if (filling || !chance(p_result)) return;
    nxt_dsc_valid = 1'b1;
    for (int k = 0; k < NUM_QUBITS; k++) if (queue[k].size() != 0) candidates.push_back(k);
    if (candidates.size() != 0 && chance(p_target)) q = candidates[rnd(candidates.size())];
    else q = rnd(NUM_QUBITS);
    nxt_dsc_qubit = q;
  endtask

  task automatic release_place(bit valid, int slot, int qubit);
    if (!valid) return;
    if (!busy[slot]) fail($sformatf("resolve strobe for slot %0d, which exec holds free", slot));
    busy[slot] = 1'b0;
    places[qubit]--;
  endtask

  task automatic drive_next();
    dsc_valid <= nxt_dsc_valid;
    dsc_qubit <= 5'(nxt_dsc_qubit);
    dsc_state <= nxt_dsc_state;
    dsc_i <= nxt_dsc_i;
    dsc_q <= nxt_dsc_q;
    exe_meas_valid <= nxt_meas_valid;
    exe_meas_qubit <= 5'(nxt_meas_qubit);
    exe_meas_slot <= 6'(nxt_meas_slot);
    exe_meas_open <= nxt_meas_open;
    exe_close_valid <= nxt_close;
    exe_cancel_valid <= nxt_cancel;
    exe_abandon_valid <= nxt_abandon;
    exe_start_valid <= nxt_start;
    exe_horizon <= 24'(horizon);
    exe_shot_id <= nxt_shot;
    reg_timeout <= 30'(nxt_timeout);
  endtask

  task automatic configure();
    case (test_name)
      "random": begin
        timeout_choice = '{0, 1, 1, 2, 3, 5, 8, 20, 60};
        p_cancel = 3;
      end
      "expire_race": begin
        timeout_choice = '{1, 2, 3, 4, 7, 12};
        race_results = 1'b1;
        p_result = 8;
        len_max = 6;
      end
      "queue_full": begin
        timeout_choice = '{0, 6, 30};
        qubit_span = 3;
        p_meas = 70;
        p_result = 20;
      end
      "long_horizon": begin
        timeout_choice = '{20, 50, 100};
        len_max = 3000;
        open_below = 200;
        p_halt = 0;
        p_open = 20;
        p_bump = 0;
        p_result = 3;
        p_cancel = 1;
      end
      "cancel_stray": begin
        timeout_choice = '{0, 4, 40};
        p_open = 25;
        p_close = 4;
        p_cancel = 12;
        p_meas = 60;
        p_result = 10;
        stray_results = 1'b1;
      end
      "abandon_64": begin
        timeout_choice = '{0, 10};
        fill_then_abandon = 1'b1;
        p_abandon = 100;
        p_start = 100;
        p_result = 40;
      end
      "no_timeout": begin
        timeout_choice = '{0};
        p_result = 10;
        p_target = 60;
        p_abandon = 30;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  task automatic require(string name, int count);
    if (count == 0) fail($sformatf("test did not reach: %s", name));
  endtask

  initial begin
    int watchdog;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("CYCLES=%d", run_cycles));
    void'($urandom(seed));
    configure();
    foreach (busy[s]) begin
      busy[s] = 1'b0;
      issued[s] = 0;
      recorded[s] = 0;
      owed[s] = 1'b0;
      known[s] = 1'b0;
      lost[s] = 1'b0;
      value[s] = 1'b0;
      slot_qubit[s] = 0;
    end
    foreach (places[q]) begin
      places[q] = 0;
      last_leave[q] = -10;
    end
    nxt_shot = '0;

    // start stopped, so that the first START sets TIMEOUT
    stopped  = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // start the cycle counter close to its wrap, so that stamps carry into the upper bits and
    // deadlines compare across the wrap. the three timer registers are moved together.
    if ($value$plusargs("NOW_START=%h", now_start)) begin
      @(negedge clk);
      u_track.trk_now_q = now_start;
      u_track.trk_now_up_q = now_start[31:24] + 8'd1;
      u_track.trk_limit_q = now_start + 32'd1;
      u_track.trk_limit_low_q = {1'b0, now_start[15:0] + 16'd2};
      u_track.trk_limit_high_q = now_start[31:16] + {15'd0, (now_start[15:0] > 16'hFFFD)};
    end

    watchdog = 0;
    while (cycle < run_cycles || !(stopped && model_empty() && busy_count() == 0)) begin
      @(negedge clk);
      check_and_step();
      // wind down: cancel, stop and abandon what is left
      if (cycle >= run_cycles) begin
        p_meas = 0;
        p_open = 0;
        p_start = 0;
        fill_then_abandon = 1'b0;
        filling = 1'b0;
        if (layer_open) p_cancel = 100;
        else if (!stopped) stopped = 1'b1;
        p_abandon = 20;
      end
      issue_command();
      release_place(trk_resolve_valid, int'(trk_resolve_slot), int'(trk_resolve_qubit));
      pick_result(nxt_cancel);
      if (chance(2)) nxt_shot = 16'($urandom);
      timeout = nxt_timeout;
      @(posedge clk);
      drive_next();
      if (++watchdog > WATCHDOG_CYCLES) $fatal(1, "watchdog: the test did not wind down");
    end
    repeat (2) @(negedge clk);

    foreach (issued[s]) begin
      if (issued[s] != recorded[s])
        fail($sformatf("slot %0d: %0d measurements, %0d records", s, issued[s], recorded[s]));
    end

    $display("coverage: land %0d loss %0d cancelled %0d unexpected %0d", cov_land, cov_loss,
             cov_cancelled, cov_unexpected);
    $display("coverage: land at expiry %0d, land on full queue %0d, long horizon loss %0d",
             cov_land_at_expiry, cov_land_full, cov_loss_long);
    $display("coverage: land in cancel cycle %0d, stray after cancel %0d, owed peak %0d",
             cov_cancel_land, cov_after_cancel, cov_owed_peak);
    $display("coverage: quick loss %0d, head later than end %0d, measure with close %0d",
             cov_quick, cov_head_late, cov_meas_close);
    $display("coverage: land on open measurement %0d, abandon rounds %0d, stray at arrival %0d",
             cov_land_open, fill_rounds, cov_append_stray);

    require("a landing", cov_land);
    require("a cancelled record", cov_cancelled);
    require("an unexpected result", cov_unexpected);
    case (test_name)
      "random": begin
        require("a loss", cov_loss);
        require("a loss one cycle after its base", cov_quick);
        require("a head whose start is later than its end", cov_head_late);
        require("a stray result as a measurement arrives", cov_append_stray);
      end
      "expire_race": begin
        require("a result in the cycle its measurement expires", cov_land_at_expiry);
        require("a loss", cov_loss);
      end
      "queue_full": require("a result on a full queue", cov_land_full);
      "long_horizon": require("a loss behind a horizon longer than TIMEOUT", cov_loss_long);
      "cancel_stray": begin
        require("a result landing in the cancel cycle", cov_cancel_land);
        require("a stray result after a cancel", cov_after_cancel);
      end
      "abandon_64": begin
        require("64 pending at an abandon", fill_rounds);
        if (cov_owed_peak < NUM_SLOTS - 1) fail($sformatf("owed peak only %0d", cov_owed_peak));
      end
      "no_timeout": if (cov_loss != 0) fail("loss with TIMEOUT 0");
      default: ;
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
