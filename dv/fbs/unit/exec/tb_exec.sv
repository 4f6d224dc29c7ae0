`timescale 1ns / 1ps

module tb_exec;

  localparam int NUM_SLOTS = 64;
  localparam int NUM_QUBITS = 32;
  localparam int NUM_MASKS = 8;
  localparam int QUEUE_DEPTH = 4;
  localparam int RES_DEPTH = 128;
  localparam int STACK_DEPTH = 4;
  localparam int PROG_DEPTH = 2048;
  localparam int HORIZON_MAX = 32'h00FF_FFFF;
  localparam logic [63:0] CANCEL_BEAT = 64'hC000_0000_0000_0000;
  localparam realtime PERIOD = 2.222;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int MAX_ERRORS = 20;
  localparam int RECORD_DELAY = 3;

  localparam logic [1:0] KIND_PULSE = 2'd0;
  localparam logic [1:0] KIND_LAYER = 2'd1;
  localparam logic [1:0] KIND_SHOT = 2'd2;
  localparam logic [1:0] KIND_CONTROL = 2'd3;

  localparam int OP_MEASURE = 1;
  localparam int OP_BRANCH = 2;
  localparam int OP_JUMP = 3;
  localparam int OP_CALL = 4;
  localparam int OP_RET = 5;
  localparam int OP_SETCNT = 6;
  localparam int OP_LOOP = 7;
  localparam int OP_WAIT = 8;
  localparam int OP_HALT = 9;
  localparam int MODE_BIT = 0;
  localparam int MODE_PARITY = 1;
  localparam int MODE_MATCH = 2;

  localparam int ERR_RESERVED = 1;
  localparam int ERR_EMPTY_SLOT = 2;
  localparam int ERR_OPEN_WAIT = 3;
  localparam int ERR_STACK_OVERFLOW = 4;
  localparam int ERR_STACK_UNDERFLOW = 5;
  localparam int ERR_PC_OVERRUN = 6;

  // slot states as a branch reads them
  localparam int ST_EMPTY = 0;
  localparam int ST_PENDING = 1;
  localparam int ST_PENDING_OPEN = 2;
  localparam int ST_KNOWN = 3;
  localparam int ST_LOST = 4;

  // record kinds of the track model
  localparam int REC_NONE = 0;
  localparam int REC_RESULT = 1;
  localparam int REC_LOSS = 2;
  localparam int REC_CANCELLED = 3;

  localparam int TAG_CANCEL = -1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic reg_start_req;
  logic reg_stop_req;
  logic reg_abandon_req;
  logic [10:0] reg_start_pc;
  logic [10:0] reg_recover_pc;
  logic [511:0] reg_mask;
  logic [511:0] reg_pattern;
  logic fet_head_valid;
  logic [64:0] fet_head_word;
  logic [11:0] fet_head_pc;
  logic fet_next_valid;
  logic [64:0] fet_next_word;
  logic fet_target_valid;
  logic [64:0] fet_target_word;
  logic trk_resolve_valid;
  logic [5:0] trk_resolve_slot;
  logic [4:0] trk_resolve_qubit;
  logic [63:0] trk_slot_known;
  logic [63:0] trk_slot_lost;
  logic [63:0] trk_slot_value;
  logic res_pop;
  logic m_axis_evt_tready;

  wire exe_fetch_run;
  wire [1:0] exe_fetch_take;
  wire exe_fetch_redirect;
  wire [11:0] exe_fetch_redirect_pc;
  wire exe_fetch_redirect_hit;
  wire exe_meas_valid;
  wire [4:0] exe_meas_qubit;
  wire [5:0] exe_meas_slot;
  wire exe_meas_open;
  wire exe_close_valid;
  wire exe_cancel_valid;
  wire exe_abandon_valid;
  wire exe_start_valid;
  wire [23:0] exe_horizon;
  wire [15:0] exe_shot_id;
  wire exe_idle;
  wire exe_running;
  wire exe_waiting;
  wire exe_error_flag;
  wire exe_done_flag;
  wire exe_start_pending;
  wire [6:0] exe_pending_count;
  wire exe_done_pulse;
  wire exe_error_pulse;
  wire [11:0] exe_error_pc;
  wire [2:0] exe_error_cause;
  wire exe_recover_pulse;
  wire exe_shot_pulse;
  wire exe_branch_wait;
  wire exe_stream_stall;
  wire m_axis_evt_tvalid;
  wire [63:0] m_axis_evt_tdata;
  wire m_axis_evt_tlast;

  mpc_fbs_exec u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_start_req         (reg_start_req),
      .reg_stop_req          (reg_stop_req),
      .reg_abandon_req       (reg_abandon_req),
      .reg_start_pc          (reg_start_pc),
      .reg_recover_pc        (reg_recover_pc),
      .reg_mask              (reg_mask),
      .reg_pattern           (reg_pattern),
      .fet_head_valid        (fet_head_valid),
      .fet_head_word         (fet_head_word),
      .fet_head_pc           (fet_head_pc),
      .fet_next_valid        (fet_next_valid),
      .fet_next_word         (fet_next_word),
      .fet_target_valid      (fet_target_valid),
      .fet_target_word       (fet_target_word),
      .exe_fetch_run         (exe_fetch_run),
      .exe_fetch_take        (exe_fetch_take),
      .exe_fetch_redirect    (exe_fetch_redirect),
      .exe_fetch_redirect_pc (exe_fetch_redirect_pc),
      .exe_fetch_redirect_hit(exe_fetch_redirect_hit),
      .trk_resolve_valid     (trk_resolve_valid),
      .trk_resolve_slot      (trk_resolve_slot),
      .trk_resolve_qubit     (trk_resolve_qubit),
      .trk_slot_known        (trk_slot_known),
      .trk_slot_lost         (trk_slot_lost),
      .trk_slot_value        (trk_slot_value),
      .res_pop               (res_pop),
      .exe_meas_valid        (exe_meas_valid),
      .exe_meas_qubit        (exe_meas_qubit),
      .exe_meas_slot         (exe_meas_slot),
      .exe_meas_open         (exe_meas_open),
      .exe_close_valid       (exe_close_valid),
      .exe_cancel_valid      (exe_cancel_valid),
      .exe_abandon_valid     (exe_abandon_valid),
      .exe_start_valid       (exe_start_valid),
      .exe_horizon           (exe_horizon),
      .exe_shot_id           (exe_shot_id),
      .exe_idle              (exe_idle),
      .exe_running           (exe_running),
      .exe_waiting           (exe_waiting),
      .exe_error_flag        (exe_error_flag),
      .exe_done_flag         (exe_done_flag),
      .exe_start_pending     (exe_start_pending),
      .exe_pending_count     (exe_pending_count),
      .exe_done_pulse        (exe_done_pulse),
      .exe_error_pulse       (exe_error_pulse),
      .exe_error_pc          (exe_error_pc),
      .exe_error_cause       (exe_error_cause),
      .exe_recover_pulse     (exe_recover_pulse),
      .exe_shot_pulse        (exe_shot_pulse),
      .exe_branch_wait       (exe_branch_wait),
      .exe_stream_stall      (exe_stream_stall),
      .m_axis_evt_tvalid     (m_axis_evt_tvalid),
      .m_axis_evt_tready     (m_axis_evt_tready),
      .m_axis_evt_tdata      (m_axis_evt_tdata),
      .m_axis_evt_tlast      (m_axis_evt_tlast)
  );

  always #(PERIOD / 2) clk = ~clk;

  int cyc = 0;
  int errors = 0;
  string test;
  int seed;

  // program and configuration
  logic [64:0] prog[PROG_DEPTH];
  logic [63:0] mask_table[NUM_MASKS];
  logic [63:0] pattern_table[NUM_MASKS];
  int start_pc = 0;
  int recover_pc = 0;

  // requests for the next cycle
  bit req_start = 1'b0;
  bit req_stop = 1'b0;
  bit req_abandon = 1'b0;

  // environment knobs
  int ready_prob = 100;
  int stall_prob = 0;
  int stall_left = 0;
  int pop_prob = 100;
  int land_prob = 0;
  int loss_prob = 0;
  bit allow_open_landing = 1'b0;
  bit fetch_fast = 1'b1;
  int fetch_next_slow = 0;
  bit overrun_next_valid = 1'b0;
  bit hit_bubble = 1'b1;
  int value_plan[NUM_SLOTS];
  bit lose_plan[NUM_SLOTS];
  int land_requests[$];

  // fetch model
  bit f_active = 1'b0;
  int f_pc = 0;
  int f_head_at = 0;
  int f_next_at = 0;
  int f_target_at = 0;
  logic [64:0] f_garbage;

  // track model
  typedef struct {
    int qubit;
    int slot;
    bit open;
    int arrived;
  } meas_t;
  meas_t t_queue[NUM_QUBITS][$];
  bit t_known[NUM_SLOTS];
  bit t_lost[NUM_SLOTS];
  bit t_value[NUM_SLOTS];
  bit t_owed[NUM_SLOTS];
  int owed_qubit[NUM_SLOTS];
  int t_records[$];
  int r_kind = REC_NONE;
  int r_slot = 0;
  int r_qubit = 0;
  bit r_value = 1'b0;

  // reference model of the unit
  bit m_run;
  bit m_launch;
  bit m_owed;
  bit m_held;
  bit m_open;
  bit m_err;
  bit m_done;
  bit m_busy[NUM_SLOTS];
  bit m_obit[NUM_SLOTS];
  int m_qcnt[NUM_QUBITS];
  int m_qopen[NUM_QUBITS];
  int m_free;
  int m_pending;
  int m_loop[4];
  int m_stack[$];
  int m_shot;
  int m_shot_next;
  int m_h;
  logic [64:0] m_path[$];
  int m_err_pc;
  int m_err_cause;

  // registered outputs expected in the next cycle
  bit x_meas;
  int x_meas_qubit;
  int x_meas_slot;
  bit x_meas_open;
  bit x_close;
  bit x_cancel;
  bit x_abandon;
  bit x_start;
  bit x_err_pulse;
  bit x_done_pulse;
  bit x_recover;
  bit x_shot_pulse;
  bit x_waiting;
  bit x_branch_wait;
  bit x_stall;

  // beats as they left the port
  typedef struct {
    logic [64:0] beat;
    int cycle;
  } sent_t;
  sent_t sent[$];

  // events seen, for directed checks and the summary
  int n_issue = 0;
  int n_take_two = 0;
  int n_hit = 0;
  int n_jump_plain = 0;
  int n_measure = 0;
  int n_wait_slot = 0;
  int n_wait_queue = 0;
  int n_wait_free = 0;
  int n_wait_room = 0;
  int n_wait_barrier = 0;
  int n_branch_wait = 0;
  int n_cause[7];
  int n_recover = 0;
  int n_cancel = 0;
  int n_abandon = 0;
  int n_start = 0;
  int n_start_held = 0;
  int n_halt = 0;
  int n_shots = 0;
  int n_skid = 0;
  int n_results = 0;
  int n_cancelled = 0;
  int n_losses = 0;
  int n_mode[3];
  int n_op[16];
  int last_resolve_cycle = -1;
  int last_meas_issue_cycle = -1;
  int last_branch_wait_cycle = -1;
  int n_feedback_timed = 0;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endtask

  // program words
  function automatic logic [64:0] w_pulse(int tag, bit last = 1'b0);
    return {last, KIND_PULSE, 14'd0, 32'(tag), 16'd0};
  endfunction

  function automatic logic [64:0] w_layer(int length, int tag, bit last = 1'b0);
    return {last, KIND_LAYER, 14'd0, 32'(tag), 16'(length)};
  endfunction

  // the low bits are replaced by the shot number
  function automatic logic [64:0] w_shot(int tag);
    return {1'b0, KIND_SHOT, 14'd0, 32'(tag), 16'hBEEF};
  endfunction

  function automatic logic [64:0] w_control(int op);
    logic [64:0] w;
    w = '0;
    w[63:62] = KIND_CONTROL;
    w[61:58] = 4'(op);
    return w;
  endfunction

  function automatic logic [64:0] w_measure(int qubit, int slot);
    logic [64:0] w;
    w = w_control(OP_MEASURE);
    w[45:40] = 6'(slot);
    w[36:32] = 5'(qubit);
    return w;
  endfunction

  function automatic logic [64:0] w_branch_bit(int slot, int value, int target);
    logic [64:0] w;
    w = w_control(OP_BRANCH);
    w[57:56] = 2'(MODE_BIT);
    w[55] = 1'(value);
    w[45:40] = 6'(slot);
    w[10:0] = 11'(target);
    return w;
  endfunction

  function automatic logic [64:0] w_branch_parity(int mask, int value, int target);
    logic [64:0] w;
    w = w_control(OP_BRANCH);
    w[57:56] = 2'(MODE_PARITY);
    w[55] = 1'(value);
    w[50:48] = 3'(mask);
    w[10:0] = 11'(target);
    return w;
  endfunction

  function automatic logic [64:0] w_branch_match(int mask, int target);
    logic [64:0] w;
    w = w_control(OP_BRANCH);
    w[57:56] = 2'(MODE_MATCH);
    w[50:48] = 3'(mask);
    w[10:0] = 11'(target);
    return w;
  endfunction

  function automatic logic [64:0] w_target(int op, int target);
    logic [64:0] w;
    w = w_control(op);
    w[10:0] = 11'(target);
    return w;
  endfunction

  function automatic logic [64:0] w_setcnt(int counter, int count);
    logic [64:0] w;
    w = w_control(OP_SETCNT);
    w[53:52] = 2'(counter);
    w[23:0] = 24'(count);
    return w;
  endfunction

  function automatic logic [64:0] w_loop(int counter, int target);
    logic [64:0] w;
    w = w_control(OP_LOOP);
    w[53:52] = 2'(counter);
    w[10:0] = 11'(target);
    return w;
  endfunction

  function automatic int tag_of(logic [64:0] beat);
    if (beat[63:0] == CANCEL_BEAT) return TAG_CANCEL;
    return int'(beat[47:16]);
  endfunction

  function automatic bit is_flow(logic [64:0] w);
    int op;
    op = int'(w[61:58]);
    return w[63:62] == KIND_CONTROL &&
        (op == OP_BRANCH || op == OP_JUMP || op == OP_CALL || op == OP_LOOP);
  endfunction

  function automatic logic [64:0] random_word();
    return {1'($urandom), $urandom, $urandom};
  endfunction

  function automatic logic [64:0] word_at(int pc);
    if (pc < PROG_DEPTH) return prog[pc];
    return f_garbage;
  endfunction

  // program assembly
  int asm_pc = 0;

  task automatic clear_program();
    for (int i = 0; i < PROG_DEPTH; i++) prog[i] = w_control(0) | 65'(i);
    asm_pc = 0;
  endtask

  function automatic int emit(logic [64:0] w);
    prog[asm_pc] = w;
    asm_pc++;
    return asm_pc - 1;
  endfunction

  task automatic put(logic [64:0] w);
    void'(emit(w));
  endtask

  task automatic patch_target(int pc, int target);
    prog[pc][10:0] = 11'(target);
  endtask

  // a layer of pulses closed by a LAST pulse, with measurements placed before the LAST
  task automatic put_layer(int tag, int length, int pulses, int qubits[$], int slots[$]);
    put(w_layer(length, tag));
    for (int i = 0; i < pulses; i++) put(w_pulse(tag + 1 + i));
    for (int i = 0; i < qubits.size(); i++) put(w_measure(qubits[i], slots[i]));
    put(w_pulse(tag + 100, 1'b1));
  endtask

  // environment
  task automatic drive_fetch();
    bit head_ok;
    bit next_ok;
    bit target_ok;
    logic [64:0] head;
    head_ok = f_active && cyc >= f_head_at;
    head = head_ok ? word_at(f_pc) : random_word();
    fet_head_valid = head_ok;
    fet_head_word = head;
    fet_head_pc = head_ok ? 12'(f_pc) : 12'($urandom);
    next_ok = head_ok && cyc >= f_next_at && f_pc < PROG_DEPTH &&
        (f_pc + 1 < PROG_DEPTH || overrun_next_valid);
    fet_next_valid = next_ok;
    fet_next_word = next_ok ? word_at(f_pc + 1) : random_word();
    target_ok = head_ok && f_pc < PROG_DEPTH && is_flow(head) && cyc >= f_target_at;
    fet_target_valid = target_ok;
    fet_target_word = target_ok ? prog[int'(head[10:0])] : random_word();
  endtask

  task automatic fetch_schedule(int first);
    f_head_at   = first;
    f_next_at   = first;
    f_target_at = first;
    if (!fetch_fast) begin
      if ($urandom_range(99) < fetch_next_slow) f_next_at = first + 1 + $urandom_range(1);
      f_target_at = first + $urandom_range(3);
    end
  endtask

  task automatic fetch_react();
    if (exe_fetch_redirect) begin
      f_active = 1'b1;
      if (exe_fetch_redirect_hit) f_pc = int'(fet_head_word[10:0]) + 1;
      else f_pc = int'(exe_fetch_redirect_pc);
      if (exe_fetch_redirect_hit && !hit_bubble) fetch_schedule(cyc + 1);
      else fetch_schedule(cyc + 1 + (fetch_fast ? 0 : $urandom_range(1)));
    end else if (!exe_fetch_run) begin
      f_active = 1'b0;
    end else if (exe_fetch_take == 2'd1) begin
      fetch_schedule(fet_next_valid || fetch_fast ? cyc + 1 : cyc + 1 + $urandom_range(1));
      f_pc = f_pc + 1;
    end else if (exe_fetch_take == 2'd2) begin
      f_pc = f_pc + 2;
      fetch_schedule(cyc + 1 + (fetch_fast ? 0 : $urandom_range(1)));
    end
  endtask

  function automatic bit qubit_ready(int qubit);
    if (t_queue[qubit].size() == 0) return 1'b0;
    if (t_queue[qubit][0].arrived >= cyc) return 1'b0;
    return !t_queue[qubit][0].open || allow_open_landing;
  endfunction

  function automatic int pick_qubit();
    int ready[$];
    for (int q = 0; q < NUM_QUBITS; q++) if (qubit_ready(q)) ready.push_back(q);
    if (ready.size() == 0) return -1;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  task automatic drive_track();
    int qubit;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      trk_slot_known[s] = t_known[s];
      trk_slot_lost[s]  = t_lost[s];
      trk_slot_value[s] = t_value[s];
    end
    r_kind = REC_NONE;
    qubit  = -1;
    if (land_requests.size() > 0 && qubit_ready(land_requests[0])) begin
      qubit = land_requests.pop_front();
    end else if (land_prob > 0 && $urandom_range(99) < land_prob) begin
      qubit = pick_qubit();
    end
    if (qubit >= 0) begin
      r_qubit = qubit;
      r_slot  = t_queue[qubit][0].slot;
      r_kind  = lose_plan[r_slot] ? REC_LOSS : REC_RESULT;
      r_value = value_plan[r_slot] >= 0 ? value_plan[r_slot][0] : 1'($urandom);
    end
    if (r_kind == REC_NONE) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (t_owed[s]) begin
          r_kind  = REC_CANCELLED;
          r_slot  = s;
          r_qubit = owed_qubit[s];
          break;
        end
      end
    end
    if (r_kind == REC_NONE && loss_prob > 0 && $urandom_range(999) < loss_prob) begin
      qubit = pick_qubit();
      if (qubit >= 0) begin
        r_kind  = REC_LOSS;
        r_qubit = qubit;
        r_slot  = t_queue[qubit][0].slot;
      end
    end
    trk_resolve_valid = r_kind != REC_NONE;
    trk_resolve_slot  = 6'(r_slot);
    trk_resolve_qubit = 5'(r_qubit);
  endtask

  task automatic retire(bit everything);
    for (int q = 0; q < NUM_QUBITS; q++) begin
      for (int i = t_queue[q].size() - 1; i >= 0; i--) begin
        if (everything || t_queue[q][i].open) begin
          t_owed[t_queue[q][i].slot] = 1'b1;
          owed_qubit[t_queue[q][i].slot] = q;
          t_lost[t_queue[q][i].slot] = 1'b1;
          t_known[t_queue[q][i].slot] = 1'b0;
          t_value[t_queue[q][i].slot] = 1'b0;
          t_queue[q].delete(i);
        end
      end
    end
  endtask

  task automatic track_react();
    case (r_kind)
      REC_RESULT: begin
        void'(t_queue[r_qubit].pop_front());
        t_known[r_slot] = 1'b1;
        t_lost[r_slot]  = 1'b0;
        t_value[r_slot] = r_value;
        n_results++;
      end
      REC_LOSS: begin
        void'(t_queue[r_qubit].pop_front());
        t_known[r_slot] = 1'b0;
        t_lost[r_slot]  = 1'b1;
        t_value[r_slot] = 1'b0;
        n_losses++;
      end
      REC_CANCELLED: begin
        t_owed[r_slot] = 1'b0;
        n_cancelled++;
      end
      default: ;
    endcase
    if (r_kind != REC_NONE) begin
      t_records.push_back(cyc + RECORD_DELAY);
      last_resolve_cycle = cyc;
    end

    // commands that arrived in this cycle act at its end
    if (exe_start_valid) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        t_known[s] = 1'b0;
        t_lost[s]  = 1'b0;
        t_value[s] = 1'b0;
      end
    end
    if (exe_meas_valid) begin
      meas_t m;
      m.qubit = int'(exe_meas_qubit);
      m.slot = int'(exe_meas_slot);
      m.open = exe_meas_open;
      m.arrived = cyc;
      t_queue[m.qubit].push_back(m);
      t_known[m.slot] = 1'b0;
      t_lost[m.slot]  = 1'b0;
      t_value[m.slot] = 1'b0;
    end
    if (exe_close_valid) begin
      for (int q = 0; q < NUM_QUBITS; q++) begin
        for (int i = 0; i < t_queue[q].size(); i++) t_queue[q][i].open = 1'b0;
      end
    end
    if (exe_cancel_valid) retire(1'b0);
    if (exe_abandon_valid) retire(1'b1);
  endtask

  task automatic drive_inputs();
    reg_start_req = req_start;
    reg_stop_req = req_stop;
    reg_abandon_req = req_abandon;
    req_start = 1'b0;
    req_stop = 1'b0;
    req_abandon = 1'b0;
    reg_start_pc = 11'(start_pc);
    reg_recover_pc = 11'(recover_pc);
    for (int m = 0; m < NUM_MASKS; m++) begin
      reg_mask[m*64+:64]    = mask_table[m];
      reg_pattern[m*64+:64] = pattern_table[m];
    end
    if (stall_left > 0) begin
      stall_left--;
      m_axis_evt_tready = 1'b0;
    end else if (stall_prob > 0 && $urandom_range(999) < stall_prob) begin
      stall_left = 4 + $urandom_range(40);
      m_axis_evt_tready = 1'b0;
    end else begin
      m_axis_evt_tready = $urandom_range(99) < ready_prob;
    end
    res_pop = t_records.size() > 0 && t_records[0] <= cyc && $urandom_range(99) < pop_prob;
    if (res_pop) void'(t_records.pop_front());
    drive_fetch();
    drive_track();
  endtask

  // reference model
  function automatic logic [63:0] field(int msb, int lsb);
    logic [63:0] ones;
    ones = '1;
    return (ones >> (63 - msb + lsb)) << lsb;
  endfunction

  function automatic bit reserved_word(logic [64:0] w);
    logic [63:0] allowed;
    int op;
    int mode;
    op = int'(w[61:58]);
    mode = int'(w[57:56]);
    allowed = field(63, 58);
    if (w[64]) return 1'b1;
    case (op)
      OP_MEASURE: allowed |= field(45, 40) | field(36, 32);
      OP_BRANCH: begin
        if (mode == 3) return 1'b1;
        allowed |= field(57, 56) | field(10, 0);
        if (mode != MODE_MATCH) allowed |= field(55, 55);
        if (mode == MODE_BIT) allowed |= field(45, 40);
        else allowed |= field(50, 48);
      end
      OP_JUMP, OP_CALL: allowed |= field(10, 0);
      OP_RET, OP_WAIT, OP_HALT: ;
      OP_SETCNT: allowed |= field(53, 52) | field(23, 0);
      OP_LOOP: allowed |= field(53, 52) | field(10, 0);
      default: return 1'b1;
    endcase
    return (w[63:0] & ~allowed) != '0;
  endfunction

  function automatic int slot_state(int s);
    if (m_busy[s]) return m_obit[s] ? ST_PENDING_OPEN : ST_PENDING;
    if (trk_slot_lost[s]) return ST_LOST;
    if (trk_slot_known[s]) return ST_KNOWN;
    return ST_EMPTY;
  endfunction

  function automatic bit open_pending();
    for (int s = 0; s < NUM_SLOTS; s++) if (m_obit[s]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit can_issue(logic [64:0] w, bit room);
    if (w[63:62] == KIND_CONTROL || !room) return 1'b0;
    return w[63:62] != KIND_SHOT || m_pending == 0;
  endfunction

  function automatic bit branch_taken(logic [64:0] w);
    int mode;
    int m;
    bit parity;
    bit match;
    mode = int'(w[57:56]);
    m = int'(w[50:48]);
    if (mode == MODE_BIT) return trk_slot_value[int'(w[45:40])] == w[55];
    parity = 1'b0;
    match  = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (mask_table[m][s]) begin
        parity ^= trk_slot_value[s];
        if (trk_slot_value[s] != pattern_table[m][s]) match = 1'b0;
      end
    end
    if (mode == MODE_PARITY) return parity == w[55];
    return match;
  endfunction

  task automatic model_reset();
    m_run = 1'b0;
    m_launch = 1'b0;
    m_owed = 1'b0;
    m_held = 1'b0;
    m_open = 1'b0;
    m_err = 1'b0;
    m_done = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      m_busy[s] = 1'b0;
      m_obit[s] = 1'b0;
    end
    for (int q = 0; q < NUM_QUBITS; q++) begin
      m_qcnt[q]  = 0;
      m_qopen[q] = 0;
    end
    m_free = RES_DEPTH;
    m_pending = 0;
    for (int c = 0; c < 4; c++) m_loop[c] = 0;
    m_stack.delete();
    m_shot = 0;
    m_shot_next = 0;
    m_h = 0;
    m_path.delete();
    m_err_pc = 0;
    m_err_cause = 0;
    x_meas = 1'b0;
    x_meas_qubit = 0;
    x_meas_slot = 0;
    x_meas_open = 1'b0;
    x_close = 1'b0;
    x_cancel = 1'b0;
    x_abandon = 1'b0;
    x_start = 1'b0;
    x_err_pulse = 1'b0;
    x_done_pulse = 1'b0;
    x_recover = 1'b0;
    x_shot_pulse = 1'b0;
    x_waiting = 1'b0;
    x_branch_wait = 1'b0;
    x_stall = 1'b0;
  endtask

  task automatic expect_bit(string name, logic seen, bit want);
    if (seen !== want) fail($sformatf("%s is %b, expected %b", name, seen, want));
  endtask

  task automatic expect_int(string name, logic [31:0] seen, int want);
    if (seen !== 32'(want)) fail($sformatf("%s is 0x%0h, expected 0x%0h", name, seen, want));
  endtask

  // registered outputs of the cycle, against what the model set up a cycle earlier
  task automatic check_registered();
    expect_bit("exe_meas_valid", exe_meas_valid, x_meas);
    if (x_meas) begin
      expect_int("exe_meas_qubit", 32'(exe_meas_qubit), x_meas_qubit);
      expect_int("exe_meas_slot", 32'(exe_meas_slot), x_meas_slot);
      expect_bit("exe_meas_open", exe_meas_open, x_meas_open);
    end
    expect_bit("exe_close_valid", exe_close_valid, x_close);
    expect_bit("exe_cancel_valid", exe_cancel_valid, x_cancel);
    expect_bit("exe_abandon_valid", exe_abandon_valid, x_abandon);
    expect_bit("exe_start_valid", exe_start_valid, x_start);
    expect_int("exe_horizon", 32'(exe_horizon), m_h);
    expect_int("exe_shot_id", 32'(exe_shot_id), m_shot);
    expect_bit("exe_idle", exe_idle, !m_run && m_pending == 0);
    expect_bit("exe_running", exe_running, m_run);
    expect_bit("exe_fetch_run", exe_fetch_run, m_run);
    expect_bit("exe_error_flag", exe_error_flag, m_err);
    expect_bit("exe_done_flag", exe_done_flag, m_done);
    expect_bit("exe_start_pending", exe_start_pending, m_held);
    expect_int("exe_pending_count", 32'(exe_pending_count), m_pending);
    expect_bit("exe_error_pulse", exe_error_pulse, x_err_pulse);
    expect_bit("exe_done_pulse", exe_done_pulse, x_done_pulse);
    expect_bit("exe_recover_pulse", exe_recover_pulse, x_recover);
    expect_bit("exe_shot_pulse", exe_shot_pulse, x_shot_pulse);
    expect_bit("exe_waiting", exe_waiting, x_waiting);
    expect_bit("exe_branch_wait", exe_branch_wait, x_branch_wait);
    expect_bit("exe_stream_stall", exe_stream_stall, x_stall);
    expect_int("exe_error_pc", 32'(exe_error_pc), m_err_pc);
    expect_int("exe_error_cause", 32'(exe_error_cause), m_err_cause);
    expect_bit("m_axis_evt_tvalid", m_axis_evt_tvalid, m_path.size() > 0);
    if (m_path.size() > 0 && {m_axis_evt_tlast, m_axis_evt_tdata} !== m_path[0]) begin
      fail($sformatf(
           "beat %h last %b, expected %h last %b",
           m_axis_evt_tdata,
           m_axis_evt_tlast,
           m_path[0][63:0],
           m_path[0][64]
           ));
    end
  endtask

  task automatic model_cycle();
    bit room;
    bit stop_now;
    bit go;
    bit cancel_go;
    bit idle;
    bit want;
    bit start_take;
    int e_take;
    bit e_redirect;
    int e_pc;
    bit e_hit;
    bit issue;
    logic [64:0] issue_word;
    bit measure;
    bit error;
    int cause;
    bit halt;
    bit recover;
    bit waits;
    bit branch_waits;
    bit push;
    bit pop;
    bit setcnt;
    bit loop_dec;
    bit close;
    bit open_new;
    logic [64:0] w;
    int pc;
    int op;
    int qubit;
    int slot;
    int counter;
    int h_tick;
    bit any_open;
    bit any_pending;
    bit any_empty;
    bit any_lost;
    logic [63:0] read_set;
    logic [64:0] beat;

    w = fet_head_word;
    pc = int'(fet_head_pc);
    op = int'(w[61:58]);
    qubit = int'(w[36:32]);
    slot = int'(w[45:40]);
    counter = int'(w[53:52]);
    e_take = 0;
    e_redirect = 1'b0;
    e_pc = 0;
    e_hit = 1'b0;
    issue = 1'b0;
    issue_word = '0;
    measure = 1'b0;
    error = 1'b0;
    cause = 0;
    halt = 1'b0;
    recover = 1'b0;
    waits = 1'b0;
    branch_waits = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    setcnt = 1'b0;
    loop_dec = 1'b0;

    room = m_path.size() <= 1;
    stop_now = reg_stop_req && m_run;
    go = m_run && !m_launch && !m_owed && !reg_stop_req && fet_head_valid;
    cancel_go = m_owed && room;
    if (m_run && m_launch) begin
      e_redirect = 1'b1;
      e_pc = start_pc;
    end

    if (go) begin
      if (pc >= PROG_DEPTH) begin
        error = 1'b1;
        cause = ERR_PC_OVERRUN;
      end else if (w[63:62] != KIND_CONTROL) begin
        if (w[63:62] == KIND_SHOT && open_pending()) begin
          error = 1'b1;
          cause = ERR_OPEN_WAIT;
        end else if (can_issue(w, room)) begin
          issue = 1'b1;
          issue_word = w;
          e_take = 1;
        end else begin
          waits = 1'b1;
          if (!room) n_wait_room++;
          else n_wait_barrier++;
        end
      end else if (reserved_word(w)) begin
        error = 1'b1;
        cause = ERR_RESERVED;
      end else begin
        case (op)
          OP_MEASURE: begin
            if (m_obit[slot] || (m_qcnt[qubit] == QUEUE_DEPTH && m_qopen[qubit] == QUEUE_DEPTH)) begin
              error = 1'b1;
              cause = ERR_OPEN_WAIT;
            end else if (m_busy[slot] || m_qcnt[qubit] == QUEUE_DEPTH || m_free == 0) begin
              waits = 1'b1;
              if (m_busy[slot]) n_wait_slot++;
              if (m_qcnt[qubit] == QUEUE_DEPTH) n_wait_queue++;
              if (m_free == 0) n_wait_free++;
            end else begin
              measure = 1'b1;
              e_take  = 1;
            end
          end
          OP_BRANCH: begin
            read_set = '0;
            if (int'(w[57:56]) == MODE_BIT) read_set[slot] = 1'b1;
            else read_set = mask_table[int'(w[50:48])];
            any_open = 1'b0;
            any_pending = 1'b0;
            any_empty = 1'b0;
            any_lost = 1'b0;
            for (int s = 0; s < NUM_SLOTS; s++) begin
              if (read_set[s]) begin
                case (slot_state(
                    s
                ))
                  ST_PENDING_OPEN: any_open = 1'b1;
                  ST_PENDING: any_pending = 1'b1;
                  ST_EMPTY: any_empty = 1'b1;
                  ST_LOST: any_lost = 1'b1;
                  default: ;
                endcase
              end
            end
            if (any_open) begin
              error = 1'b1;
              cause = ERR_OPEN_WAIT;
            end else if (any_pending) begin
              waits = 1'b1;
              branch_waits = 1'b1;
            end else if (any_empty) begin
              error = 1'b1;
              cause = ERR_EMPTY_SLOT;
            end else if (any_lost) begin
              recover = 1'b1;
              e_take = 1;
              e_redirect = 1'b1;
              e_pc = recover_pc;
            end else begin
              n_mode[int'(w[57:56])]++;
              if (branch_taken(w)) begin
                e_take = 1;
                e_redirect = 1'b1;
                e_pc = int'(w[10:0]);
                if (fet_target_valid && can_issue(fet_target_word, room)) begin
                  e_hit = 1'b1;
                  issue = 1'b1;
                  issue_word = fet_target_word;
                end
              end else if (fet_next_valid && pc != PROG_DEPTH - 1 && can_issue(
                      fet_next_word, room
                  )) begin
                e_take = 2;
                issue = 1'b1;
                issue_word = fet_next_word;
              end else begin
                e_take = 1;
              end
            end
          end
          OP_JUMP, OP_CALL, OP_LOOP: begin
            if (op == OP_CALL && m_stack.size() == STACK_DEPTH) begin
              error = 1'b1;
              cause = ERR_STACK_OVERFLOW;
            end else if (op == OP_LOOP && m_loop[counter] == 0) begin
              e_take = 1;
            end else begin
              push = op == OP_CALL;
              loop_dec = op == OP_LOOP;
              e_take = 1;
              e_redirect = 1'b1;
              e_pc = int'(w[10:0]);
              if (fet_target_valid && can_issue(fet_target_word, room)) begin
                e_hit = 1'b1;
                issue = 1'b1;
                issue_word = fet_target_word;
              end
            end
          end
          OP_RET: begin
            if (m_stack.size() == 0) begin
              error = 1'b1;
              cause = ERR_STACK_UNDERFLOW;
            end else begin
              pop = 1'b1;
              e_take = 1;
              e_redirect = 1'b1;
              e_pc = m_stack[$];
            end
          end
          OP_SETCNT: begin
            setcnt = 1'b1;
            e_take = 1;
          end
          default: begin
            if (open_pending()) begin
              error = 1'b1;
              cause = ERR_OPEN_WAIT;
            end else if (m_pending != 0) begin
              waits = 1'b1;
            end else begin
              halt   = op == OP_HALT;
              e_take = 1;
            end
          end
        endcase
        if (!error && !waits) n_op[op]++;
      end
    end

    // the handshake to fetch is combinational, so it is checked in the same cycle
    expect_int("exe_fetch_take", 32'(exe_fetch_take), e_take);
    expect_bit("exe_fetch_redirect", exe_fetch_redirect, e_redirect);
    if (e_redirect) expect_int("exe_fetch_redirect_pc", 32'(exe_fetch_redirect_pc), e_pc);
    expect_bit("exe_fetch_redirect_hit", exe_fetch_redirect_hit, e_hit);

    if (error) n_cause[cause]++;
    if (issue) n_issue++;
    if (e_take == 2) n_take_two++;
    if (e_hit) n_hit++;
    if (e_redirect && !e_hit && !(m_run && m_launch)) n_jump_plain++;
    if (measure) begin
      n_measure++;
      last_meas_issue_cycle = cyc;
    end
    if (branch_waits) begin
      n_branch_wait++;
      last_branch_wait_cycle = cyc;
    end
    if (recover) n_recover++;
    if (cancel_go) n_cancel++;
    if (halt) n_halt++;
    if (m_path.size() == 2) n_skid++;

    // next state
    idle = !m_run && m_pending == 0;
    want = m_held || (reg_start_req && !m_run);
    start_take = want && idle && !reg_stop_req;
    if (start_take) n_start++;
    if (m_held && !start_take && !reg_stop_req) n_start_held++;

    x_stall = m_path.size() > 0 && !m_axis_evt_tready;
    if (m_path.size() > 0 && m_axis_evt_tready) begin
      sent_t entry;
      entry.beat  = m_path[0];
      entry.cycle = cyc;
      sent.push_back(entry);
      void'(m_path.pop_front());
    end
    if (issue) begin
      beat = issue_word;
      if (beat[63:62] == KIND_SHOT) beat[15:0] = 16'(m_shot_next);
      m_path.push_back(beat);
    end
    if (cancel_go) m_path.push_back({1'b1, CANCEL_BEAT});

    h_tick = m_h == 0 ? 0 : m_h - 1;
    if (issue && issue_word[63:62] == KIND_LAYER) begin
      m_h = h_tick + int'(issue_word[15:0]);
      if (m_h > HORIZON_MAX) m_h = HORIZON_MAX;
    end else begin
      m_h = h_tick;
    end

    x_shot_pulse = issue && issue_word[63:62] == KIND_SHOT;
    if (start_take) begin
      m_shot = 0;
      m_shot_next = 0;
    end else if (x_shot_pulse) begin
      m_shot = m_shot_next;
      m_shot_next = (m_shot_next + 1) % 65536;
      n_shots++;
    end

    close = issue && issue_word[64] && m_open;
    open_new = issue && issue_word[63:62] == KIND_LAYER && !issue_word[64];

    if (trk_resolve_valid) begin
      int rs;
      int rq;
      rs = int'(trk_resolve_slot);
      rq = int'(trk_resolve_qubit);
      if (!m_busy[rs]) fail($sformatf("testbench resolved slot %0d that is not busy", rs));
      if (m_obit[rs]) m_qopen[rq]--;
      m_busy[rs] = 1'b0;
      m_obit[rs] = 1'b0;
      m_qcnt[rq]--;
      m_pending--;
    end
    if (res_pop) m_free++;
    if (measure) begin
      m_busy[slot] = 1'b1;
      m_obit[slot] = m_open;
      m_qcnt[qubit]++;
      if (m_open) m_qopen[qubit]++;
      m_pending++;
      m_free--;
    end

    x_meas = measure;
    if (measure) begin
      x_meas_qubit = qubit;
      x_meas_slot  = slot;
      x_meas_open  = m_open;
    end
    x_close   = close;
    x_cancel  = cancel_go;
    x_abandon = reg_abandon_req && !m_run;
    if (x_abandon) n_abandon++;
    x_start = start_take;
    x_err_pulse = error;
    x_done_pulse = halt;
    x_recover = recover;
    x_waiting = waits || (m_run && !stop_now && m_owed && !room);
    x_branch_wait = branch_waits;

    if (start_take) begin
      for (int c = 0; c < 4; c++) m_loop[c] = 0;
      m_stack.delete();
      m_err  = 1'b0;
      m_done = 1'b0;
    end else begin
      if (push) m_stack.push_back(pc + 1);
      if (pop) void'(m_stack.pop_back());
      if (recover) m_stack.delete();
      if (setcnt) m_loop[counter] = int'(w[23:0]);
      if (loop_dec) m_loop[counter]--;
    end
    if (error) begin
      m_err = 1'b1;
      m_err_pc = pc;
      m_err_cause = cause;
    end
    if (halt) m_done = 1'b1;

    if (cancel_go) m_owed = 1'b0;
    else if (m_open && (stop_now || error || halt || recover)) m_owed = 1'b1;
    if (close || cancel_go) begin
      m_open = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) m_obit[s] = 1'b0;
      for (int q = 0; q < NUM_QUBITS; q++) m_qopen[q] = 0;
    end else if (open_new) begin
      m_open = 1'b1;
    end

    m_launch = start_take;
    m_held   = want && !reg_stop_req && !start_take;
    if (start_take) m_run = 1'b1;
    else if (stop_now || error || halt) m_run = 1'b0;
  endtask

  // One process runs the whole bench each cycle, and the tests only wait for it. Tests set their
  // requests between cycles, and the next cycle drives them.
  event cycle_done;

  always begin
    @(posedge clk);
    #0.1;
    cyc++;
    if (rst_n) check_registered();
    drive_inputs();
    #0.5;
    if (rst_n) begin
      model_cycle();
      fetch_react();
      track_react();
    end
    ->cycle_done;
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  task automatic env_defaults();
    ready_prob = 100;
    stall_prob = 0;
    stall_left = 0;
    pop_prob = 100;
    land_prob = 0;
    loss_prob = 0;
    allow_open_landing = 1'b0;
    fetch_fast = 1'b1;
    fetch_next_slow = 0;
    overrun_next_valid = 1'b0;
    hit_bubble = 1'b1;
    land_requests.delete();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      value_plan[s] = -1;
      lose_plan[s]  = 1'b0;
    end
  endtask

  task automatic reset_bench();
    rst_n = 1'b0;
    req_start = 1'b0;
    req_stop = 1'b0;
    req_abandon = 1'b0;
    f_active = 1'b0;
    f_garbage = random_word();
    for (int q = 0; q < NUM_QUBITS; q++) t_queue[q].delete();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      t_known[s] = 1'b0;
      t_lost[s]  = 1'b0;
      t_value[s] = 1'b0;
      t_owed[s]  = 1'b0;
    end
    t_records.delete();
    r_kind = REC_NONE;
    for (int m = 0; m < NUM_MASKS; m++) begin
      mask_table[m] = '0;
      pattern_table[m] = '0;
    end
    model_reset();
    env_defaults();
    steps(3);
    rst_n = 1'b1;
    steps(2);
  endtask

  task automatic start_run();
    req_start = 1'b1;
    step();
  endtask

  task automatic wait_stopped(int limit);
    int waited;
    waited = 0;
    while (m_run || m_owed) begin
      step();
      waited++;
      if (waited > limit) begin
        $display("run %b owed %b pending %0d head %b pc %0d path %0d", m_run, m_owed, m_pending,
                 fet_head_valid, fet_head_pc, m_path.size());
        $fatal(1, "cycle %0d: run did not stop within %0d cycles", cyc, limit);
      end
    end
  endtask

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while (m_run || m_owed || m_pending != 0 || m_path.size() > 0) begin
      step();
      waited++;
      if (waited > limit) $fatal(1, "cycle %0d: unit not idle within %0d cycles", cyc, limit);
    end
  endtask

  task automatic wait_head(int pc, int limit);
    int waited;
    waited = 0;
    while (!(fet_head_valid && int'(fet_head_pc) == pc)) begin
      step();
      waited++;
      if (waited > limit) $fatal(1, "cycle %0d: pc %0d never reached the head", cyc, pc);
    end
  endtask

  // compare the tags of the beats sent since index first with a list
  task automatic expect_tags(string what, int first, int want[$]);
    int seen[$];
    for (int i = first; i < sent.size(); i++) seen.push_back(tag_of(sent[i].beat));
    if (seen != want) begin
      string a;
      string b;
      a = "";
      b = "";
      foreach (seen[i]) a = {a, $sformatf(" %0d", seen[i])};
      foreach (want[i]) b = {b, $sformatf(" %0d", want[i])};
      fail($sformatf("%s: beats%s, expected%s", what, a, b));
    end
  endtask

  // the flags reach the outputs at the edge after the model has set them
  task automatic expect_error(string what, int cause, int pc);
    step();
    if (!m_err || m_err_cause != cause || m_err_pc != pc) begin
      fail($sformatf(
           "%s: model error %b cause %0d pc 0x%0h, expected cause %0d pc 0x%0h",
           what,
           m_err,
           m_err_cause,
           m_err_pc,
           cause,
           pc
           ));
    end
    if (exe_error_cause !== 3'(cause) || exe_error_pc !== 12'(pc) || !exe_error_flag) begin
      fail($sformatf(
           "%s: unit reports error %b cause %0d pc 0x%0h",
           what,
           exe_error_flag,
           exe_error_cause,
           exe_error_pc
           ));
    end
  endtask

  task automatic expect_count(string what, int seen, int want);
    if (seen != want) fail($sformatf("%s: %0d, expected %0d", what, seen, want));
  endtask

  task automatic expect_some(string what, int seen);
    if (seen == 0) fail($sformatf("%s never happened", what));
  endtask

  `include "tb_exec_tests.svh"

  initial begin
    #(PERIOD * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: simulation ran past %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "straight";
    void'($urandom(seed));
    for (int i = 0; i < 7; i++) n_cause[i] = 0;
    for (int i = 0; i < 3; i++) n_mode[i] = 0;
    for (int i = 0; i < 16; i++) n_op[i] = 0;
    reg_start_req = 1'b0;
    reg_stop_req = 1'b0;
    reg_abandon_req = 1'b0;
    reg_start_pc = '0;
    reg_recover_pc = '0;
    reg_mask = '0;
    reg_pattern = '0;
    fet_head_valid = 1'b0;
    fet_head_word = '0;
    fet_head_pc = '0;
    fet_next_valid = 1'b0;
    fet_next_word = '0;
    fet_target_valid = 1'b0;
    fet_target_word = '0;
    trk_resolve_valid = 1'b0;
    trk_resolve_slot = '0;
    trk_resolve_qubit = '0;
    trk_slot_known = '0;
    trk_slot_lost = '0;
    trk_slot_value = '0;
    res_pop = 1'b0;
    m_axis_evt_tready = 1'b1;
    clear_program();
    reset_bench();

    run_test(test);

    $display("%s seed %0d: %0d cycles, %0d beats, %0d measurements, %0d records", test, seed, cyc,
             sent.size(), n_measure, n_results + n_losses + n_cancelled);
    $display("issue %0d, take two %0d, hit %0d, plain redirect %0d, skid full %0d, branch wait %0d",
             n_issue, n_take_two, n_hit, n_jump_plain, n_skid, n_branch_wait);
    $display("waits: slot %0d, queue %0d, free %0d, room %0d, barrier %0d", n_wait_slot,
             n_wait_queue, n_wait_free, n_wait_room, n_wait_barrier);
    $display("errors by cause %0d %0d %0d %0d %0d %0d, recoveries %0d, cancels %0d, aborts %0d",
             n_cause[1], n_cause[2], n_cause[3], n_cause[4], n_cause[5], n_cause[6], n_recover,
             n_cancel, n_abandon);
    $display("starts %0d (held cycles %0d), halts %0d, shots %0d, lost %0d, cancelled %0d",
             n_start, n_start_held, n_halt, n_shots, n_losses, n_cancelled);
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
