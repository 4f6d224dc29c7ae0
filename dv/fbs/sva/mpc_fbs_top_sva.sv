module mpc_fbs_top_sva (
    input logic          clk,
    input logic          rst_sync_n,
    input logic          pready,
    input logic          irq,
    input logic          m_axis_evt_tvalid,
    input logic          m_axis_evt_tready,
    input logic [  63:0] m_axis_evt_tdata,
    input logic          m_axis_evt_tlast,
    input logic          ro_valid,
    input logic [   4:0] ro_qubit,
    input logic [  15:0] ro_i,
    input logic [  15:0] ro_q,
    input logic          m_axis_res_tvalid,
    input logic          m_axis_res_tready,
    input logic [  63:0] m_axis_res_tdata,
    input logic          reg_stop_req,
    input logic [  29:0] reg_timeout,
    input logic [ 511:0] reg_mask,
    input logic [2047:0] reg_cal,
    input logic          fet_head_valid,
    input logic [  64:0] fet_head_word,
    input logic [  11:0] fet_head_pc,
    input logic          fet_next_valid,
    input logic [  64:0] fet_next_word,
    input logic          fet_target_valid,
    input logic [  64:0] fet_target_word,
    input logic          exe_fetch_run,
    input logic [   1:0] exe_fetch_take,
    input logic          exe_fetch_redirect,
    input logic [  11:0] exe_fetch_redirect_pc,
    input logic          exe_fetch_redirect_hit,
    input logic          exe_meas_valid,
    input logic [   4:0] exe_meas_qubit,
    input logic [   5:0] exe_meas_slot,
    input logic          exe_meas_open,
    input logic          exe_close_valid,
    input logic          exe_cancel_valid,
    input logic          exe_abandon_valid,
    input logic          exe_start_valid,
    input logic [  23:0] exe_horizon,
    input logic          exe_running,
    input logic          trk_resolve_valid,
    input logic [   5:0] trk_resolve_slot,
    input logic [   4:0] trk_resolve_qubit,
    input logic [  63:0] trk_slot_known,
    input logic [  63:0] trk_slot_lost,
    input logic          trk_rec_valid,
    input logic [  63:0] trk_rec_data,
    input logic          trk_rec_lost,
    input logic          trk_rec_cancelled,
    input logic          trk_unexpected,
    input logic          res_pop
);

  `include "mpc_fbs_params.vh"

  localparam int FEEDBACK_MAX = 8;
  localparam int FEEDBACK_PLAN = 5;
  localparam int JUMP_IDLE_MAX = 2;
  localparam int HISTOGRAM = 16;
  localparam longint NONE = -1;
  localparam longint HORIZON_MAX = (64'd1 << HORIZON_W) - 1;

  typedef struct {
    logic [63:0] data;
    bit          last;
    int          seq;
    longint      feedback_from;
    int          after_jump;
    longint      first_valid;
  } beat_t;

  // the model of the measurements, the output path and the records runs at the rising edge and
  // sets a fail bit with its details, and the assertions below report it one edge later
  longint        now;

  // results on ro_*, index 0 one cycle back
  bit            ro_seen                 [         3];
  logic   [ 4:0] ro_qubit_d              [         3];
  logic   [15:0] ro_i_d                  [         3];
  logic   [15:0] ro_q_d                  [         3];
  bit            ro_state_d              [         3];

  // measurements by slot
  bit            busy                    [ NUM_SLOTS];
  bit            in_open                 [ NUM_SLOTS];
  bit            queued                  [ NUM_SLOTS];
  bit            owed                    [ NUM_SLOTS];
  logic   [ 4:0] owner                   [ NUM_SLOTS];
  logic   [15:0] shot_of                 [ NUM_SLOTS];
  longint        earliest_end            [ NUM_SLOTS];
  longint        head_since              [ NUM_SLOTS];
  int            queue_slot              [NUM_QUBITS] [QUEUE_DEPTH];
  int            queue_len               [NUM_QUBITS];
  int            held_by_qubit           [NUM_QUBITS];
  int            pending;
  int            owed_count;
  bit            owed_hold;
  bit            owed_hold_next;
  bit            land_open;
  int            entries_held;

  // issue side
  logic   [15:0] shot_count;
  bit            shot_any;
  bit            layer_open;
  bit            layer_open_prev;
  bit            close_prev;
  longint        horizon;
  bit            redirect_prev;
  bit            run_prev;
  bit            stop_prev;
  bit            pop_prev;
  bit            resolve_prev;
  logic   [ 4:0] resolve_qubit_prev;
  logic   [ 5:0] resolve_slot_prev;

  // output path and records
  beat_t         beats                   [         $];
  int            beat_seq;
  logic   [63:0] records                 [         $];
  bit            record_due;
  logic   [63:0] record_expect;
  bit            record_lost_expect;
  bit            record_cancelled_expect;
  longint        unexpected_due          [         $];
  longint        tready_low_last;
  longint        xfer_last_cycle;
  int            xfer_last_seq;
  bit            rate_held;
  logic   [11:0] rate_held_pc;
  int            rate_held_occupancy;
  logic   [63:0] rate_held_word;

  // taken jumps and feedback
  bit            last_issue_stream;
  int            last_issue_seq;
  logic   [11:0] last_issue_pc;
  longint        last_issue_cycle;
  longint        stop_last;
  bit            jump_open;
  int            jump_before;
  int            jump_pending;
  int            feedback_state;
  longint        feedback_from;
  logic   [11:0] feedback_pc;
  logic   [63:0] feedback_set;
  int            feedback_pending;

  // statistics
  int            feedback_count;
  longint        feedback_sum;
  longint        feedback_worst;
  int            feedback_histogram      [ HISTOGRAM];
  int            jump_count;
  longint        jump_worst;
  int            results_seen;
  int            records_seen;
  int            failures;

  // fail bits and their details
  bit fail_evt_beat, fail_evt_valid, fail_rate, fail_jump, fail_feedback, fail_barrier;
  bit fail_result, fail_unexpected, fail_record, fail_record_data, fail_res_order, fail_res_pop;
  bit fail_fifo, fail_queue, fail_slot, fail_loss, fail_horizon, fail_layer, fail_cancel;
  bit            feedback_seen;
  longint        feedback_latency;
  longint        detail_cycle;
  longint        detail_a;
  longint        detail_b;
  logic   [63:0] detail_seen;
  logic   [63:0] detail_expect;

  function automatic bit is_stream(input logic [WORD_W-1:0] word);
    return word[KIND_MSB:KIND_LSB] != KIND_CONTROL;
  endfunction

  function automatic bit is_op(input logic [WORD_W-1:0] word, input logic [OP_W-1:0] op);
    return word[KIND_MSB:KIND_LSB] == KIND_CONTROL && word[OP_MSB:OP_LSB] == op;
  endfunction

  function automatic logic [NUM_SLOTS-1:0] branch_slots(input logic [WORD_W-1:0] word);
    logic [NUM_SLOTS-1:0] set;
    set = '0;
    if (word[MODE_MSB:MODE_LSB] == MODE_BIT) set[word[SLOT_MSB:SLOT_LSB]] = 1'b1;
    else set = reg_mask[word[MASK_SEL_MSB:MASK_SEL_LSB]*NUM_SLOTS+:NUM_SLOTS];
    return set;
  endfunction

  function automatic bit discriminate(input logic [4:0] qubit, input logic [15:0] i,
                                      input logic [15:0] q);
    logic signed [33:0] weight_i, weight_q, value_i, value_q, threshold;
    weight_i  = 34'($signed(reg_cal[qubit*CAL_W+CAL_WI_LSB+:WEIGHT_W]));
    weight_q  = 34'($signed(reg_cal[qubit*CAL_W+CAL_WQ_LSB+:WEIGHT_W]));
    threshold = 34'($signed(reg_cal[qubit*CAL_W+CAL_THR_LSB+:THRESHOLD_W]));
    value_i   = 34'($signed(i));
    value_q   = 34'($signed(q));
    return weight_i * value_i + weight_q * value_q > threshold;
  endfunction

  function automatic logic [63:0] record_of(
      input bit lost, input bit cancelled, input bit state, input logic [4:0] qubit,
      input logic [5:0] slot, input logic [15:0] shot, input logic [15:0] i, input logic [15:0] q);
    return {lost, cancelled, state, qubit, slot, 2'b00, shot, i, q};
  endfunction

  function automatic longint later(input longint a, input longint b);
    return a > b ? a : b;
  endfunction

  function automatic void fail(input longint a, input longint b, input logic [63:0] seen,
                               input logic [63:0] expect_value);
    detail_cycle = now;
    detail_a = a;
    detail_b = b;
    detail_seen = seen;
    detail_expect = expect_value;
  endfunction

  function automatic void clear_model();
    now = 0;
    foreach (ro_seen[k]) ro_seen[k] = 1'b0;
    foreach (busy[s]) begin
      busy[s] = 1'b0;
      in_open[s] = 1'b0;
      queued[s] = 1'b0;
      owed[s] = 1'b0;
      earliest_end[s] = NONE;
      head_since[s] = NONE;
    end
    foreach (queue_len[q]) begin
      queue_len[q] = 0;
      held_by_qubit[q] = 0;
    end
    pending = 0;
    owed_count = 0;
    owed_hold = 1'b0;
    owed_hold_next = 1'b0;
    entries_held = 0;
    shot_count = '0;
    shot_any = 1'b0;
    layer_open = 1'b0;
    layer_open_prev = 1'b0;
    close_prev = 1'b0;
    horizon = 0;
    redirect_prev = 1'b0;
    run_prev = 1'b0;
    stop_prev = 1'b0;
    pop_prev = 1'b0;
    resolve_prev = 1'b0;
    beats.delete();
    records.delete();
    unexpected_due.delete();
    record_due = 1'b0;
    tready_low_last = 0;
    xfer_last_cycle = NONE;
    xfer_last_seq = -1;
    rate_held = 1'b0;
    last_issue_stream = 1'b0;
    last_issue_cycle = NONE;
    stop_last = 0;
    jump_open = 1'b0;
    feedback_state = 0;
  endfunction

  function automatic void clear_fails();
    fail_evt_beat = 1'b0;
    fail_evt_valid = 1'b0;
    fail_rate = 1'b0;
    fail_jump = 1'b0;
    fail_feedback = 1'b0;
    fail_barrier = 1'b0;
    fail_result = 1'b0;
    fail_unexpected = 1'b0;
    fail_record = 1'b0;
    fail_record_data = 1'b0;
    fail_res_order = 1'b0;
    fail_res_pop = 1'b0;
    fail_fifo = 1'b0;
    fail_queue = 1'b0;
    fail_slot = 1'b0;
    fail_loss = 1'b0;
    fail_horizon = 1'b0;
    fail_layer = 1'b0;
    fail_cancel = 1'b0;
    feedback_seen = 1'b0;
  endfunction

  // removes a slot from the queue of its qubit, and the next one becomes head from the next cycle
  function automatic void unqueue(input int slot);
    int qubit;
    int at;
    qubit = owner[slot];
    at = -1;
    for (int k = 0; k < queue_len[qubit]; k++) if (queue_slot[qubit][k] == slot) at = k;
    if (at < 0) return;
    for (int k = at; k < queue_len[qubit] - 1; k++) queue_slot[qubit][k] = queue_slot[qubit][k+1];
    queue_len[qubit]--;
    queued[slot] = 1'b0;
    if (at == 0 && queue_len[qubit] > 0 && head_since[queue_slot[qubit][0]] == NONE)
      head_since[queue_slot[qubit][0]] = now + 1;
  endfunction

  // a retirement holds the owed records and losses back for one cycle
  function automatic void retire(input bit open_only);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (busy[s] && queued[s] && (!open_only || in_open[s])) begin
        unqueue(s);
        owed[s] = 1'b1;
        owed_count++;
        owed_hold_next = 1'b1;
      end
      if (open_only) in_open[s] = 1'b0;
    end
  endfunction

  function automatic int lowest_owed();
    for (int s = 0; s < NUM_SLOTS; s++) if (owed[s]) return s;
    return -1;
  endfunction

  // the expired head of the lowest-numbered qubit, or -1
  function automatic int expired_head();
    longint deadline;
    int slot;
    if (reg_timeout == '0) return -1;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (queue_len[q] == 0) continue;
      slot = queue_slot[q][0];
      if (in_open[slot] || earliest_end[slot] == NONE || head_since[slot] == NONE) continue;
      deadline = later(earliest_end[slot], head_since[slot]) + longint'(reg_timeout);
      if (now >= deadline) return slot;
    end
    return -1;
  endfunction

  function automatic void push_beat(input logic [63:0] data, input bit last);
    beat_t beat;
    beat.data = data;
    beat.last = last;
    beat.seq = beat_seq;
    beat.feedback_from = NONE;
    beat.after_jump = -1;
    beat.first_valid = NONE;
    beats.push_back(beat);
    beat_seq++;
  endfunction

  function automatic void step();
    int pending_now;
    int occupancy;
    bit landing;
    int land_qubit;
    int land_slot;
    int slot;
    int qubit;
    int expired;
    int arm_from;
    logic [NUM_SLOTS-1:0] head_set;
    logic [WORD_W-1:0] word[2];
    logic [11:0] word_pc[2];
    bit word_is_head[2];
    int words;
    longint added;
    longint latency;
    bit halted;
    bit head_taken;

    now++;
    pending_now = pending + (exe_meas_valid === 1'b1 ? 1 : 0);
    arm_from = -1;

    // records one cycle after their resolve
    if (trk_rec_valid !== record_due) begin
      fail_record = 1'b1;
      fail(trk_rec_valid === 1'b1, record_due, trk_rec_data, record_expect);
    end else if (record_due && (trk_rec_data !== record_expect ||
                                trk_rec_lost !== record_lost_expect ||
                                trk_rec_cancelled !== record_cancelled_expect)) begin
      fail_record_data = 1'b1;
      fail({trk_rec_lost, trk_rec_cancelled}, {record_lost_expect, record_cancelled_expect},
           trk_rec_data, record_expect);
    end
    record_due = 1'b0;

    // a MEASURE issued in the previous cycle, against what was free then
    if (exe_meas_valid === 1'b1) begin
      slot  = exe_meas_slot;
      qubit = exe_meas_qubit;
      if (entries_held + (pop_prev ? 1 : 0) >= RES_DEPTH) begin
        fail_fifo = 1'b1;
        fail(entries_held + (pop_prev ? 1 : 0), slot, '0, '0);
      end
      if (held_by_qubit[qubit] + (resolve_prev && resolve_qubit_prev == qubit ? 1 : 0) >= QUEUE_DEPTH) begin
        fail_queue = 1'b1;
        fail(qubit, held_by_qubit[qubit], '0, '0);
      end
      if (busy[slot] || (resolve_prev && resolve_slot_prev == slot)) begin
        fail_slot = 1'b1;
        fail(slot, qubit, '0, '0);
      end
      if (exe_meas_open !== layer_open_prev) begin
        fail_layer = 1'b1;
        fail(exe_meas_open, layer_open_prev, '0, '0);
      end
    end

    // result stream in the order written
    if (res_pop !== (m_axis_res_tvalid === 1'b1 && m_axis_res_tready === 1'b1)) begin
      fail_res_pop = 1'b1;
      fail(res_pop, m_axis_res_tvalid, '0, '0);
    end
    if (trk_rec_valid === 1'b1) records.push_back(trk_rec_data);
    if (m_axis_res_tvalid === 1'b1 && records.size() == 0) begin
      fail_res_order = 1'b1;
      fail(0, 0, m_axis_res_tdata, '0);
    end else if (m_axis_res_tvalid === 1'b1 && m_axis_res_tready === 1'b1) begin
      if (m_axis_res_tdata !== records[0]) begin
        fail_res_order = 1'b1;
        fail(records.size(), 1, m_axis_res_tdata, records[0]);
      end
      void'(records.pop_front());
      entries_held--;
    end

    // a result on ro_* three cycles back lands in the oldest pending measurement of its qubit
    landing = 1'b0;
    land_open = 1'b0;
    owed_hold = owed_hold_next;
    owed_hold_next = 1'b0;
    if (ro_seen[2]) begin
      results_seen++;
      land_qubit = ro_qubit_d[2];
      if (queue_len[land_qubit] > 0) begin
        landing   = 1'b1;
        land_slot = queue_slot[land_qubit][0];
        land_open = in_open[land_slot];
        if (trk_resolve_valid !== 1'b1 || trk_resolve_qubit !== land_qubit[4:0] ||
            trk_resolve_slot !== land_slot[5:0]) begin
          fail_result = 1'b1;
          fail(land_qubit, land_slot, {
               trk_resolve_valid, 2'b0, trk_resolve_qubit, 2'b0, trk_resolve_slot}, '0);
        end
      end else begin
        unexpected_due.push_back(now + 1);
      end
    end

    // every resolve, against the rules for results, cancelled records and losses
    expired = expired_head();
    if (landing) begin
      slot = land_slot;
      record_expect = record_of(1'b0, 1'b0, ro_state_d[2], owner[slot], slot[5:0], shot_of[slot],
                                ro_i_d[2], ro_q_d[2]);
      record_lost_expect = 1'b0;
      record_cancelled_expect = 1'b0;
    end else if (owed_count > 0 && owed_hold) begin
      if (trk_resolve_valid === 1'b1) begin
        fail_cancel = 1'b1;
        fail(-3, owed_count, {trk_resolve_valid, 2'b0, trk_resolve_qubit, 2'b0, trk_resolve_slot},
             '0);
      end
      record_lost_expect = 1'b0;
      record_cancelled_expect = 1'b1;
    end else if (owed_count > 0) begin
      slot = lowest_owed();
      if (trk_resolve_valid !== 1'b1 || trk_resolve_slot !== slot[5:0] ||
          trk_resolve_qubit !== owner[slot]) begin
        fail_cancel = 1'b1;
        fail(slot, owed_count, {trk_resolve_valid, 2'b0, trk_resolve_qubit, 2'b0, trk_resolve_slot},
             '0);
      end
      record_expect = record_of(1'b1, 1'b1, 1'b0, owner[slot], slot[5:0], shot_of[slot], '0, '0);
      record_lost_expect = 1'b0;
      record_cancelled_expect = 1'b1;
    end else begin
      slot = expired;
      if (trk_resolve_valid === 1'b1 && (slot < 0 || trk_resolve_slot !== slot[5:0] ||
                                         trk_resolve_qubit !== owner[slot])) begin
        fail_loss = 1'b1;
        fail(trk_resolve_slot, slot, {trk_resolve_qubit}, '0);
      end else if (trk_resolve_valid !== 1'b1 && slot >= 0) begin
        fail_loss = 1'b1;
        fail(-1, slot, '0, '0);
      end
      if (slot >= 0)
        record_expect = record_of(1'b1, 1'b0, 1'b0, owner[slot], slot[5:0], shot_of[slot], '0, '0);
      record_lost_expect = 1'b1;
      record_cancelled_expect = 1'b0;
    end

    if (trk_resolve_valid === 1'b1) begin
      slot = trk_resolve_slot;
      if (!busy[slot]) begin
        fail_record = 1'b1;
        fail(2, slot, '0, '0);
      end else begin
        record_due = 1'b1;
        if (owed[slot]) begin
          owed[slot] = 1'b0;
          owed_count--;
        end
        unqueue(slot);
        busy[slot] = 1'b0;
        in_open[slot] = 1'b0;
        held_by_qubit[owner[slot]]--;
        pending--;
        records_seen++;
      end
    end

    // unexpected results are counted in the landing cycle or the next one
    if (trk_unexpected === 1'b1) begin
      if (unexpected_due.size() == 0) begin
        fail_unexpected = 1'b1;
        fail(0, 0, '0, '0);
      end else void'(unexpected_due.pop_front());
    end
    if (unexpected_due.size() > 0 && unexpected_due[0] < now) begin
      fail_unexpected = 1'b1;
      fail(unexpected_due[0] - 4, 1, '0, '0);
      void'(unexpected_due.pop_front());
    end

    // feedback arms when a result clears the last pending slot of a waiting branch
    if (landing && fet_head_valid === 1'b1 && is_op(
            fet_head_word, OP_BRANCH
        ) && exe_fetch_take === 2'd0 && exe_fetch_run === 1'b1 && feedback_state == 0) begin
      head_set = branch_slots(fet_head_word);
      if (head_set[land_slot]) begin
        arm_from = 1;
        for (int s = 0; s < NUM_SLOTS; s++) if (head_set[s] && busy[s]) arm_from = -1;
        feedback_set = head_set;
      end
    end

    // close, cancel and abandon
    if (exe_close_valid !== close_prev) begin
      fail_layer = 1'b1;
      fail(exe_close_valid, close_prev, '0, '0);
    end
    if (exe_close_valid === 1'b1) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (busy[s] && in_open[s]) begin
          in_open[s] = 1'b0;
          earliest_end[s] = now + horizon;
        end
      end
    end
    if (exe_cancel_valid === 1'b1) begin
      if (!layer_open_prev) begin
        fail_cancel = 1'b1;
        fail(-2, 0, '0, '0);
      end
      if (land_open) owed_hold_next = 1'b1;
      retire(1'b1);
      layer_open = 1'b0;
    end
    if (exe_abandon_valid === 1'b1) begin
      if (landing) owed_hold_next = 1'b1;
      retire(1'b0);
    end

    // a MEASURE joins its qubit after this cycle's landing
    if (exe_meas_valid === 1'b1) begin
      slot = exe_meas_slot;
      qubit = exe_meas_qubit;
      busy[slot] = 1'b1;
      owner[slot] = qubit[4:0];
      shot_of[slot] = shot_any ? shot_count - 16'd1 : 16'd0;
      in_open[slot] = exe_meas_open === 1'b1;
      earliest_end[slot] = exe_meas_open === 1'b1 ? NONE : now + horizon;
      head_since[slot] = queue_len[qubit] == 0 ? now - 1 : NONE;
      owed[slot] = 1'b0;
      if (queue_len[qubit] < QUEUE_DEPTH) begin
        queue_slot[qubit][queue_len[qubit]] = slot;
        queue_len[qubit]++;
        queued[slot] = 1'b1;
      end
      held_by_qubit[qubit]++;
      pending++;
      entries_held++;
    end

    if (exe_start_valid === 1'b1) begin
      shot_count = '0;
      shot_any   = 1'b0;
    end

    if (exe_horizon !== HORIZON_W'(horizon)) begin
      fail_horizon = 1'b1;
      fail(exe_horizon, horizon, '0, '0);
    end

    // output path, where a cancel beat joins the cycle after it issued
    if (exe_cancel_valid === 1'b1) push_beat(CANCEL_BEAT, 1'b1);
    occupancy = beats.size();
    if (m_axis_evt_tvalid !== (beats.size() > 0)) begin
      fail_evt_valid = 1'b1;
      fail(m_axis_evt_tvalid, beats.size(), '0, '0);
    end
    if (m_axis_evt_tvalid === 1'b1 && beats.size() > 0) begin
      if (beats[0].first_valid == NONE) begin
        beats[0].first_valid = now;
        if (beats[0].feedback_from != NONE) begin
          latency = now - beats[0].feedback_from;
          if (tready_low_last < beats[0].feedback_from) begin
            feedback_seen = 1'b1;
            feedback_latency = latency;
            feedback_count++;
            feedback_sum += latency;
            if (latency > feedback_worst) feedback_worst = latency;
            feedback_histogram[latency<HISTOGRAM?latency : HISTOGRAM-1]++;
            if (latency > FEEDBACK_MAX) begin
              fail_feedback = 1'b1;
              fail(beats[0].feedback_from, latency, beats[0].data, '0);
            end
          end
        end
      end
      if (m_axis_evt_tready === 1'b1) begin
        if (m_axis_evt_tdata !== beats[0].data || m_axis_evt_tlast !== beats[0].last) begin
          fail_evt_beat = 1'b1;
          fail(m_axis_evt_tlast, beats[0].last, m_axis_evt_tdata, beats[0].data);
        end
        if (beats[0].after_jump >= 0 && beats[0].after_jump == xfer_last_seq &&
            tready_low_last < xfer_last_cycle) begin
          jump_count++;
          if (now - xfer_last_cycle - 1 > jump_worst) jump_worst = now - xfer_last_cycle - 1;
          if (now - xfer_last_cycle - 1 > JUMP_IDLE_MAX) begin
            fail_jump = 1'b1;
            fail(xfer_last_cycle, now - xfer_last_cycle - 1, beats[0].data, '0);
          end
        end
        xfer_last_cycle = now;
        xfer_last_seq   = beats[0].seq;
        void'(beats.pop_front());
      end
    end

    // words issued this cycle in program order, where a redirect consumes a control word at the
    // head whatever exe_fetch_take says
    head_taken = fet_head_valid === 1'b1 &&
        (exe_fetch_take === 2'd1 || exe_fetch_take === 2'd2 ||
         (exe_fetch_redirect === 1'b1 && !is_stream(fet_head_word) && run_prev));
    words = 0;
    if (head_taken) begin
      word[words] = fet_head_word;
      word_pc[words] = fet_head_pc;
      word_is_head[words] = 1'b1;
      words++;
    end
    if (exe_fetch_take === 2'd2 && fet_next_valid === 1'b1 && words == 1) begin
      word[words] = fet_next_word;
      word_pc[words] = fet_head_pc + 12'd1;
      word_is_head[words] = 1'b0;
      words++;
    end
    if (exe_fetch_redirect === 1'b1 && exe_fetch_redirect_hit === 1'b1 &&
        fet_target_valid === 1'b1 && words == 1) begin
      word[words] = fet_target_word;
      word_pc[words] = exe_fetch_redirect_pc;
      word_is_head[words] = 1'b0;
      words++;
    end

    // a stream word at the head issues while the sequencer runs and the output path has room
    // a held word is judged a cycle late, because a cancel beat owed from a stop or a recovery
    // takes the load in the cycle it issues and shows on exe_cancel_valid only a cycle after.
    if (rate_held && exe_cancel_valid !== 1'b1) begin
      fail_rate = 1'b1;
      fail(rate_held_pc, rate_held_occupancy, rate_held_word, '0);
      detail_cycle = now - 1;
    end
    rate_held = fet_head_valid === 1'b1 && is_stream(fet_head_word) && fet_head_pc !== PC_OVERRUN &&
        exe_running === 1'b1 && exe_fetch_run === 1'b1 && run_prev && !redirect_prev &&
        reg_stop_req !== 1'b1 && !stop_prev && occupancy < 2 &&
        !(fet_head_word[KIND_MSB:KIND_LSB] == KIND_SHOT && pending_now > 0) && !head_taken;
    rate_held_pc = fet_head_pc;
    rate_held_occupancy = occupancy;
    rate_held_word = fet_head_word[63:0];

    close_prev = 1'b0;
    halted = 1'b0;
    added = 0;
    for (int k = 0; k < words; k++) begin
      if (is_stream(word[k])) begin
        logic [63:0] data;
        data = word[k][63:0];

        // straight-line stream words issue in consecutive cycles
        if (last_issue_stream && last_issue_cycle != NONE && word_pc[k] == last_issue_pc + 12'd1 &&
            now > last_issue_cycle + 1 && tready_low_last + 2 < last_issue_cycle &&
            stop_last < last_issue_cycle && word[k][KIND_MSB:KIND_LSB] != KIND_SHOT) begin
          fail_rate = 1'b1;
          fail(word_pc[k], now - last_issue_cycle - 1, data, '0);
        end
        if (word[k][KIND_MSB:KIND_LSB] == KIND_SHOT) begin
          if (pending_now > 0) begin
            fail_barrier = 1'b1;
            fail(pending_now, 0, data, '0);
          end
          data[SHOT_ID_MSB:SHOT_ID_LSB] = shot_count;
          shot_count++;
          shot_any = 1'b1;
        end
        if (word[k][KIND_MSB:KIND_LSB] == KIND_LAYER) added += word[k][LAYER_LEN_MSB:LAYER_LEN_LSB];
        push_beat(data, word[k][WORD_LAST_BIT]);
        if (word[k][WORD_LAST_BIT]) begin
          if (layer_open) close_prev = 1'b1;
          layer_open = 1'b0;
        end else if (word[k][KIND_MSB:KIND_LSB] == KIND_LAYER) begin
          layer_open = 1'b1;
        end

        // first word of a chosen path or of a taken jump's target, untimed for a shot header
        // behind the barrier
        if (feedback_state == 2) begin
          if (word[k][KIND_MSB:KIND_LSB] != KIND_SHOT || feedback_pending == 0)
            beats[$].feedback_from = feedback_from;
          feedback_state = 0;
        end
        if (jump_open) begin
          if (word[k][KIND_MSB:KIND_LSB] != KIND_SHOT || jump_pending == 0)
            beats[$].after_jump = jump_before;
          jump_open = 1'b0;
        end
        last_issue_stream = 1'b1;
        last_issue_seq = beats[$].seq;
        last_issue_pc = word_pc[k];
        last_issue_cycle = now;
      end else begin
        if (feedback_state == 2) feedback_state = 0;
        jump_open = 1'b0;
        if (word_is_head[k] && exe_fetch_redirect === 1'b1 && last_issue_stream && (is_op(
                word[k], OP_JUMP
            ) || is_op(
                word[k], OP_CALL
            ) || is_op(
                word[k], OP_RET
            ) || is_op(
                word[k], OP_LOOP
            ))) begin
          jump_open = 1'b1;
          jump_before = last_issue_seq;
          jump_pending = pending_now;
        end
        if (is_op(word[k], OP_HALT)) halted = 1'b1;
        if (word_is_head[k] && feedback_state == 1 && is_op(
                word[k], OP_BRANCH
            ) && fet_head_pc === feedback_pc) begin
          if ((trk_slot_lost & feedback_set) != '0 ||
              (trk_slot_known & feedback_set) != feedback_set)
            feedback_state = 0;
          else feedback_state = 2;
          feedback_pending = pending_now;
        end
        last_issue_stream = 1'b0;
      end
    end

    // feedback gives up when the branch leaves without a path or the sequencer stops
    if (feedback_state == 1 && (exe_fetch_run !== 1'b1 || fet_head_valid !== 1'b1 ||
                                fet_head_pc !== feedback_pc))
      feedback_state = 0;
    if (feedback_state == 2 && exe_fetch_run !== 1'b1) feedback_state = 0;
    if (exe_fetch_run !== 1'b1) jump_open = 1'b0;
    if (arm_from > 0) begin
      feedback_state = 1;
      feedback_from = now - 3;
      feedback_pc = fet_head_pc;
    end

    // play horizon
    horizon = later(horizon - 1, 0) + added;
    if (horizon > HORIZON_MAX) horizon = HORIZON_MAX;

    layer_open_prev = layer_open;
    redirect_prev = exe_fetch_redirect === 1'b1;
    run_prev = exe_fetch_run === 1'b1;
    stop_prev = reg_stop_req === 1'b1 || halted;
    if (stop_prev || exe_fetch_run !== 1'b1) stop_last = now;
    pop_prev = res_pop === 1'b1;
    resolve_prev = trk_resolve_valid === 1'b1;
    resolve_qubit_prev = trk_resolve_qubit;
    resolve_slot_prev = trk_resolve_slot;
    if (m_axis_evt_tready !== 1'b1) tready_low_last = now;

    // results enter the landing pipeline with the calibration in force
    for (int k = 2; k > 0; k--) begin
      ro_seen[k] = ro_seen[k-1];
      ro_qubit_d[k] = ro_qubit_d[k-1];
      ro_i_d[k] = ro_i_d[k-1];
      ro_q_d[k] = ro_q_d[k-1];
      ro_state_d[k] = ro_state_d[k-1];
    end
    ro_seen[0] = ro_valid === 1'b1;
    ro_qubit_d[0] = ro_qubit;
    ro_i_d[0] = ro_i;
    ro_q_d[0] = ro_q;
    ro_state_d[0] = ro_valid === 1'b1 ? discriminate(ro_qubit, ro_i, ro_q) : 1'b0;
  endfunction

  always @(posedge clk) begin
    clear_fails();
    if (rst_sync_n !== 1'b1) clear_model();
    else step();
  end

  initial begin
    feedback_count = 0;
    feedback_sum   = 0;
    feedback_worst = 0;
    foreach (feedback_histogram[k]) feedback_histogram[k] = 0;
    jump_count = 0;
    jump_worst = 0;
    results_seen = 0;
    records_seen = 0;
    failures = 0;
    beat_seq = 0;
    clear_model();
    clear_fails();
  end

  // reset, checked from its second edge because a random start state with the reset already
  // low sees no falling edge to clear it
  a_reset_quiet :
  assert property (@(posedge clk) rst_sync_n === 1'b0 ##1 rst_sync_n === 1'b0 |->
      !m_axis_evt_tvalid && !m_axis_res_tvalid && !pready && !irq)
  else begin
    failures++;
    $error("mpc_fbs_top_sva: an output is active in reset ({evt, res, pready, irq} %b)",
           $sampled({m_axis_evt_tvalid, m_axis_res_tvalid, pready, irq}));
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !$isunknown(
      {
        m_axis_evt_tvalid,
        m_axis_res_tvalid,
        irq,
        exe_fetch_run,
        exe_meas_valid,
        exe_close_valid,
        exe_cancel_valid,
        trk_resolve_valid,
        trk_rec_valid,
        trk_unexpected,
        res_pop
      }
  ))
  else begin
    failures++;
    $error("mpc_fbs_top_sva: a valid or strobe is unknown");
  end

  // AXI4-Stream on both outputs
  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      m_axis_evt_tvalid && !m_axis_evt_tready |=>
      m_axis_evt_tvalid && $stable(
      m_axis_evt_tdata
  ) && $stable(
      m_axis_evt_tlast
  ))
  else begin
    failures++;
    $error("mpc_fbs_top_sva: event beat changed or dropped before its transfer");
  end

  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      m_axis_res_tvalid && !m_axis_res_tready |=> m_axis_res_tvalid && $stable(
      m_axis_res_tdata
  ))
  else begin
    failures++;
    $error("mpc_fbs_top_sva: record changed or dropped before its transfer");
  end

  // event stream against the words issued
  a_evt_beat :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_evt_beat)
  else begin
    failures++;
    $error("mpc_fbs_top_sva: cycle %0d: event beat %h last %0d, issued %h last %0d",
           $sampled(detail_cycle), $sampled(detail_seen), $sampled(detail_a),
           $sampled(detail_expect), $sampled(detail_b));
  end

  a_evt_valid :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_evt_valid)
  else begin
    failures++;
    $error("mpc_fbs_top_sva: cycle %0d: m_axis_evt_tvalid %0d with %0d issued beats not sent",
           $sampled(detail_cycle), $sampled(detail_a), $sampled(detail_b));
  end

  a_stream_rate :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_rate)
  else begin
    failures++;
    $error(
        "mpc_fbs_top_sva: cycle %0d: straight-line stream word %h at pc 0x%03h held back (%0d beats in the output path or %0d idle cycles after the word before)",
        $sampled(detail_cycle), $sampled(detail_seen), $sampled(detail_a), $sampled(detail_b),
        $sampled(detail_b));
  end

  a_jump_idle :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_jump)
  else begin
    failures++;
    $error(
        "mpc_fbs_top_sva: cycle %0d: %0d idle cycles before target beat %h of a taken jump (limit %0d)",
        $sampled(detail_cycle), $sampled(detail_b), $sampled(detail_seen), JUMP_IDLE_MAX);
  end

  a_feedback :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_feedback)
  else begin
    failures++;
    $error(
        "mpc_fbs_top_sva: cycle %0d: beat %h of the chosen path came %0d cycles after the result of cycle %0d (limit %0d)",
        $sampled(detail_cycle), $sampled(detail_seen), $sampled(detail_b), $sampled(detail_a),
        FEEDBACK_MAX);
  end

  c_feedback_plan :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      feedback_seen && feedback_latency == FEEDBACK_PLAN);

  a_barrier :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_barrier)
  else begin
    failures++;
    $error("mpc_fbs_top_sva: cycle %0d: shot header issued with %0d measurements pending",
           $sampled(detail_cycle), $sampled(detail_a));
  end

  // results and records
  a_result_lands :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_result)
  else begin
    failures++;
    $error(
        "mpc_fbs_top_sva: cycle %0d: result of qubit %0d should land in slot %0d, resolve seen {valid, qubit, slot} %h",
        $sampled(detail_cycle), $sampled(detail_a), $sampled(detail_b), $sampled(detail_seen));
  end

  a_unexpected :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_unexpected)
  else begin
    failures++;
    if ($sampled(detail_b) == 0)
      $error(
          "mpc_fbs_top_sva: cycle %0d: unexpected pulse without a result", $sampled(detail_cycle)
      );
    else
      $error(
          "mpc_fbs_top_sva: cycle %0d: result of cycle %0d neither landed nor counted unexpected",
          $sampled(
              detail_cycle
          ),
          $sampled(
              detail_a
          )
      );
  end

  a_record :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_record)
  else begin
    failures++;
    $error(
        "mpc_fbs_top_sva: cycle %0d: record without its measurement or measurement without its record (%0d, %0d)",
        $sampled(detail_cycle), $sampled(detail_a), $sampled(detail_b));
  end

  a_record_data :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_record_data)
  else begin
    failures++;
    $error("mpc_fbs_top_sva: cycle %0d: record %h (lost, cancelled %b), expected %h (%b)",
           $sampled(detail_cycle), $sampled(detail_seen), $sampled(detail_a[1:0]),
           $sampled(detail_expect), $sampled(detail_b[1:0]));
  end

  a_res_order :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_res_order)
  else begin
    failures++;
    $error("mpc_fbs_top_sva: cycle %0d: result stream sent %h, next record written %h (%0d held)",
           $sampled(detail_cycle), $sampled(detail_seen), $sampled(detail_expect), $sampled(
                                                                                       detail_a));
  end

  a_res_pop :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_res_pop)
  else begin
    failures++;
    $error("mpc_fbs_top_sva: cycle %0d: res_pop does not match the record transfer",
           $sampled(detail_cycle));
  end

  a_cancel :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_cancel)
  else begin
    failures++;
    if ($sampled(detail_a) == -2)
      $error("mpc_fbs_top_sva: cycle %0d: cancel beat with no layer open", $sampled(detail_cycle));
    else if ($sampled(detail_a) == -3)
      $error(
          "mpc_fbs_top_sva: cycle %0d: record in the cycle after a retirement, resolve seen %h",
          $sampled(
              detail_cycle
          ),
          $sampled(
              detail_seen
          )
      );
    else
      $error(
          "mpc_fbs_top_sva: cycle %0d: cancelled record owed for slot %0d (%0d owed), resolve seen {valid, qubit, slot} %h",
          $sampled(
              detail_cycle
          ),
          $sampled(
              detail_a
          ),
          $sampled(
              detail_b
          ),
          $sampled(
              detail_seen
          )
      );
  end

  a_loss :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_loss)
  else begin
    failures++;
    $error(
        "mpc_fbs_top_sva: cycle %0d: loss of slot %0d, the timer rule gives slot %0d (-1 for none)",
        $sampled(detail_cycle), $sampled(detail_a), $sampled(detail_b));
  end

  // MEASURE against its resources
  a_measure_fifo :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_fifo)
  else begin
    failures++;
    $error("mpc_fbs_top_sva: cycle %0d: MEASURE on slot %0d issued with %0d result entries held",
           $sampled(detail_cycle), $sampled(detail_b), $sampled(detail_a));
  end

  a_measure_queue :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_queue)
  else begin
    failures++;
    $error("mpc_fbs_top_sva: cycle %0d: MEASURE on qubit %0d issued with %0d pending",
           $sampled(detail_cycle), $sampled(detail_a), $sampled(detail_b));
  end

  a_measure_slot :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_slot)
  else begin
    failures++;
    $error("mpc_fbs_top_sva: cycle %0d: MEASURE on slot %0d issued while the slot was pending",
           $sampled(detail_cycle), $sampled(detail_a));
  end

  // exec against the stream it issued
  a_horizon :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_horizon)
  else begin
    failures++;
    $error("mpc_fbs_top_sva: cycle %0d: exe_horizon %0d, the issued layer headers give %0d",
           $sampled(detail_cycle), $sampled(detail_a), $sampled(detail_b));
  end

  a_layer :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !fail_layer)
  else begin
    failures++;
    $error("mpc_fbs_top_sva: cycle %0d: open-layer command %0d, the issued words give %0d",
           $sampled(detail_cycle), $sampled(detail_a), $sampled(detail_b));
  end

  final begin
    $display(
        "mpc_fbs_top_sva: %0d results, %0d records, %0d taken jumps timed (worst %0d idle cycles)",
        results_seen, records_seen, jump_count, jump_worst);
    if (feedback_count > 0) begin
      string spread;
      spread = "";
      for (int k = 0; k < HISTOGRAM; k++)
      if (feedback_histogram[k] > 0)
        spread = {spread, $sformatf(" %0d:%0d", k, feedback_histogram[k])};
      $display(
          "mpc_fbs_top_sva: feedback %0d branches, worst %0d cycles, mean %0.2f, latency:count%s",
          feedback_count, feedback_worst, real'(feedback_sum) / feedback_count, spread);
    end else begin
      $display("mpc_fbs_top_sva: feedback not timed");
    end
  end

endmodule

bind mpc_fbs_top mpc_fbs_top_sva u_top_sva (
    .clk                   (clk),
    .rst_sync_n            (rst_sync_n),
    .pready                (pready),
    .irq                   (irq),
    .m_axis_evt_tvalid     (m_axis_evt_tvalid),
    .m_axis_evt_tready     (m_axis_evt_tready),
    .m_axis_evt_tdata      (m_axis_evt_tdata),
    .m_axis_evt_tlast      (m_axis_evt_tlast),
    .ro_valid              (ro_valid),
    .ro_qubit              (ro_qubit),
    .ro_i                  (ro_i),
    .ro_q                  (ro_q),
    .m_axis_res_tvalid     (m_axis_res_tvalid),
    .m_axis_res_tready     (m_axis_res_tready),
    .m_axis_res_tdata      (m_axis_res_tdata),
    .reg_stop_req          (reg_stop_req),
    .reg_timeout           (reg_timeout),
    .reg_mask              (reg_mask),
    .reg_cal               (reg_cal),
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
    .exe_meas_valid        (exe_meas_valid),
    .exe_meas_qubit        (exe_meas_qubit),
    .exe_meas_slot         (exe_meas_slot),
    .exe_meas_open         (exe_meas_open),
    .exe_close_valid       (exe_close_valid),
    .exe_cancel_valid      (exe_cancel_valid),
    .exe_abandon_valid     (exe_abandon_valid),
    .exe_start_valid       (exe_start_valid),
    .exe_horizon           (exe_horizon),
    .exe_running           (exe_running),
    .trk_resolve_valid     (trk_resolve_valid),
    .trk_resolve_slot      (trk_resolve_slot),
    .trk_resolve_qubit     (trk_resolve_qubit),
    .trk_slot_known        (trk_slot_known),
    .trk_slot_lost         (trk_slot_lost),
    .trk_rec_valid         (trk_rec_valid),
    .trk_rec_data          (trk_rec_data),
    .trk_rec_lost          (trk_rec_lost),
    .trk_rec_cancelled     (trk_rec_cancelled),
    .trk_unexpected        (trk_unexpected),
    .res_pop               (res_pop)
);
