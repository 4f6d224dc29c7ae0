typedef enum int {
  SLOT_EMPTY,
  SLOT_PENDING,
  SLOT_KNOWN,
  SLOT_LOST
} fbs_slot_e;

typedef enum int {
  MEAS_PENDING,
  MEAS_LANDED,
  MEAS_LOST,
  MEAS_CANCELLED
} fbs_meas_e;

// what the readout side does with a measurement once its layer has left
typedef enum int {
  FATE_NONE,
  FATE_SCHEDULED,
  FATE_DOOMED
} fbs_fate_e;

typedef enum int {
  WAIT_NONE,
  WAIT_SLOT,
  WAIT_QUEUE,
  WAIT_FIFO,
  WAIT_BRANCH,
  WAIT_PENDING
} fbs_wait_e;

typedef struct {
  int          qubit;
  int          slot;
  logic [15:0] shot;
  int          tag;
  bit          open;
  longint      issue_beat;
  longint      close_beat;
  fbs_meas_e   state;
  fbs_fate_e   fate;
  bit          confirmed;
  int          batch;
} fbs_meas_t;

typedef struct {
  logic [63:0] data;
  bit          last;
  longint      seq;
  bit          shot;
} fbs_beat_t;

typedef struct {
  logic [63:0] data;
  int          meas;
  int          batch;
} fbs_owed_t;

// Transaction-level model of the sequencer. It runs the program ahead of the design until a word
// must wait, and it is told of results, record transfers and register writes as they happen at
// the ports. Outcomes that depend on cycles it cannot know (the cycle of a loss, the place of a
// lost or cancelled record among result records) are kept as sets and checked against bounds.
class fbs_model;

  // configuration
  fbs_word_t              prog                [       PROG_DEPTH];
  int                     start_pc;
  int                     recover_pc;
  int unsigned            timeout;
  logic            [63:0] mask                [        NUM_MASKS];
  logic            [63:0] pattern             [        NUM_MASKS];
  logic            [15:0] weight_i            [       NUM_QUBITS];
  logic            [15:0] weight_q            [       NUM_QUBITS];
  logic            [31:0] threshold           [       NUM_QUBITS];

  // sequencer
  bit                     running;
  bit                     blocked;
  bit                     start_held;
  fbs_wait_e              wait_kind;
  int                     pc;
  logic            [15:0] shot_next;
  logic            [15:0] shot_current;
  int unsigned            loop_count          [NUM_LOOP_COUNTERS];
  int                     stack               [                $];
  bit                     layer_open;
  int                     layer_tag;
  int                     open_meas           [                $];

  // measurements
  fbs_slot_e              slot_state          [        NUM_SLOTS];
  bit                     slot_value          [        NUM_SLOTS];
  int                     slot_meas           [        NUM_SLOTS];
  int                     queue               [       NUM_QUBITS] [$];
  int                     fifo_held;
  int                     pending;
  fbs_meas_t              meas                [                $];
  int                     unconfirmed         [                $];

  // expected outputs
  fbs_beat_t              beats               [                $];
  longint                 beat_seq;
  logic            [63:0] results             [                $];
  int                     result_meas         [                $];
  fbs_owed_t              owed                [                $];
  int                     batches;
  longint                 batch_beat[int];
  longint                 batch_cycle[int];
  longint                 beat_cycle[longint];

  // registers as software sees them
  longint unsigned        count_shots;
  longint unsigned        count_records;
  longint unsigned        count_lost;
  longint unsigned        count_cancelled;
  longint unsigned        count_unexpected;
  bit              [ 3:0] irq_status;
  logic            [11:0] error_pc;
  logic            [ 2:0] error_cause;
  bit                     status_error;
  bit                     status_done;

  // activity
  longint                 now;
  longint                 last_change;
  int                     runs;
  int                     recoveries;
  int                     recoveries_in_call;
  int                     losses;
  int                     cancels;
  int                     halts;
  int                     program_errors;
  int                     branches_taken;
  int                     branches_not_taken;
  int                     landed;
  int                     results_held;
  int                     wait_count          [                6];
  int                     errors;
  int                     error_limit;

  function new();
    error_limit = 20;
    foreach (prog[i]) prog[i] = '0;
    reset();
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= error_limit) $error("[%0d] %s", now, text);
  endfunction

  // state after the internal reset: program memory is kept, configuration is not
  function void reset();
    start_pc = 0;
    recover_pc = 0;
    timeout = 0;
    foreach (mask[m]) begin
      mask[m] = '0;
      pattern[m] = '0;
    end
    foreach (weight_i[q]) begin
      weight_i[q]  = '0;
      weight_q[q]  = '0;
      threshold[q] = '0;
    end
    running = 0;
    blocked = 0;
    start_held = 0;
    wait_kind = WAIT_NONE;
    pc = 0;
    shot_next = '0;
    shot_current = '0;
    foreach (loop_count[c]) loop_count[c] = 0;
    stack.delete();
    layer_open = 0;
    layer_tag  = -1;
    open_meas.delete();
    foreach (slot_state[s]) begin
      slot_state[s] = SLOT_EMPTY;
      slot_value[s] = 0;
      slot_meas[s]  = -1;
    end
    foreach (queue[q]) queue[q].delete();
    fifo_held = 0;
    pending   = 0;
    meas.delete();
    unconfirmed.delete();
    beats.delete();
    beat_seq = 0;
    results.delete();
    result_meas.delete();
    results_held = 0;
    owed.delete();
    batches = 0;
    batch_beat.delete();
    batch_cycle.delete();
    beat_cycle.delete();
    clear_counters();
    irq_status = '0;
    error_pc = '0;
    error_cause = '0;
    status_error = 0;
    status_done = 0;
    last_change = now;
  endfunction

  function void clear_counters();
    count_shots = 0;
    count_records = 0;
    count_lost = 0;
    count_cancelled = 0;
    count_unexpected = 0;
  endfunction

  // status
  function bit idle();
    return !running && pending == 0;
  endfunction

  function logic [31:0] status_word();
    logic [31:0] word = '0;
    word[STATUS_IDLE_BIT] = idle();
    word[STATUS_RUNNING_BIT] = running;
    word[STATUS_WAITING_BIT] = running && blocked;
    word[STATUS_ERROR_BIT] = status_error;
    word[STATUS_DONE_BIT] = status_done;
    word[STATUS_START_PENDING_BIT] = start_held;
    word[STATUS_PENDING_LSB+:PENDING_CNT_W] = PENDING_CNT_W'(pending);
    return word;
  endfunction

  function bit doomed_pending();
    foreach (queue[q, k]) if (meas[queue[q][k]].fate == FATE_DOOMED) return 1;
    return 0;
  endfunction

  // a result of qubit q would be withheld: an older measurement of q was withheld and its loss
  // has not been seen yet, so a result now could land on it
  function bit qubit_tainted(int qubit);
    foreach (unconfirmed[k]) begin
      int id = unconfirmed[k];
      if (meas[id].qubit == qubit && meas[id].fate == FATE_DOOMED) return 1;
    end
    return 0;
  endfunction

  // The design is known to sit at the word the model waits on: every beat has left, every lost
  // or cancelled record has been seen and nothing changed for a while.
  function bit settled(int quiet_cycles);
    if (!running || !blocked || wait_kind == WAIT_FIFO) return 0;
    if (beats.size() != 0 || owed.size() != 0) return 0;
    if (now - last_change < quiet_cycles) return 0;
    if (timeout != 0 && doomed_pending()) return 0;
    return 1;
  endfunction

  // A result of qubit q driven now can only be unexpected: no measurement of q is pending, and
  // no MEASURE of q can issue before it lands, because the model waits on results that come
  // later or the sequencer is stopped.
  function bit qubit_quiet(int qubit, longint next_drive);
    if (queue[qubit].size() != 0 || owed.size() != 0 || start_held) return 0;
    if (now - last_change < 16) return 0;
    if (!running) return 1;
    if (!blocked || wait_kind == WAIT_FIFO) return 0;
    if (timeout != 0 && doomed_pending()) return 0;
    if (next_drive >= 0 && next_drive < now + 8) return 0;
    return 1;
  endfunction

  // run control
  function void begin_run();
    foreach (slot_state[s]) begin
      slot_state[s] = SLOT_EMPTY;
      slot_meas[s]  = -1;
    end
    shot_next = '0;
    shot_current = '0;
    foreach (loop_count[c]) loop_count[c] = 0;
    stack.delete();
    status_error = 0;
    status_done  = 0;
    start_held   = 0;
    layer_open   = 0;
    open_meas.delete();
    pc = start_pc;
    running = 1;
    blocked = 0;
    runs++;
  endfunction

  function void ctrl_write(bit start, bit stop, bit abandon);
    last_change = now;
    if (stop) begin
      if (running) begin
        cancel_open();
        running = 0;
        blocked = 0;
      end
      start_held = 0;
      if (abandon && !running) abandon_all();
      return;
    end
    if (abandon && !running) abandon_all();
    if (start && !running) start_held = 1;
  endfunction

  // Runs until a word waits or the sequencer stops. A withheld result with a timeout set is
  // taken as lost once the model has to wait, which the design does at its deadline anyway.
  function void run();
    int guard = 0;
    forever begin
      if (!running) begin
        if (timeout != 0) void'(lose_doomed());
        if (start_held && pending == 0) begin_run();
        else begin
          blocked = 0;
          return;
        end
      end
      if (step()) begin
        blocked = 0;
        guard++;
        if (guard > 200000) begin
          fail($sformatf("model: the program runs on without waiting at pc %0d", pc));
          running = 0;
          return;
        end
        continue;
      end
      if (timeout != 0 && lose_doomed()) continue;
      if (!blocked) wait_count[int'(wait_kind)]++;
      blocked = 1;
      return;
    end
  endfunction

  function bit lose_doomed();
    int lose_list[$];
    foreach (queue[q, k])
    if (meas[queue[q][k]].fate == FATE_DOOMED) lose_list.push_back(queue[q][k]);
    foreach (lose_list[k]) lose(lose_list[k]);
    return lose_list.size() != 0;
  endfunction

  function void program_error(int cause);
    cancel_open();
    running = 0;
    blocked = 0;
    error_pc = PC_W'(pc);
    error_cause = ERR_CAUSE_W'(cause);
    status_error = 1;
    irq_status[IRQ_ERROR_BIT] = 1;
    program_errors++;
  endfunction

  function bit open_pending();
    foreach (open_meas[k]) if (meas[open_meas[k]].state == MEAS_PENDING) return 1;
    return 0;
  endfunction

  function bit wait_for(fbs_wait_e kind);
    wait_kind = kind;
    return 0;
  endfunction

  // one word: 1 when it executed or stopped the sequencer, 0 when it waits
  function bit step();
    fbs_word_t word;
    logic [OP_W-1:0] op;
    logic [PAYLOAD_W-1:0] allowed;
    bit reserved;
    int target;

    if (pc >= PROG_DEPTH) begin
      pc = PC_OVERRUN;
      program_error(ERR_PC_OVERRUN);
      return 1;
    end
    word = prog[pc];
    if (word[KIND_MSB:KIND_LSB] != KIND_CONTROL) return stream_word(word);

    // decode
    op = word[OP_MSB:OP_LSB];
    reserved = 0;
    allowed = FIELDS_BASE;
    case (op)
      OP_MEASURE: allowed = FIELDS_MEASURE;
      OP_BRANCH:
      case (word[MODE_MSB:MODE_LSB])
        MODE_BIT: allowed = FIELDS_BRANCH_BIT;
        MODE_PARITY: allowed = FIELDS_BRANCH_PARITY;
        MODE_MATCH: allowed = FIELDS_BRANCH_MATCH;
        default: reserved = 1;
      endcase
      OP_JUMP, OP_CALL: allowed = FIELDS_TARGET;
      OP_RET, OP_WAIT, OP_HALT: allowed = FIELDS_BASE;
      OP_SETCNT: allowed = FIELDS_SETCNT;
      OP_LOOP: allowed = FIELDS_LOOP;
      default: reserved = 1;
    endcase
    if (reserved || word[WORD_LAST_BIT] || (word[PAYLOAD_W-1:0] & ~allowed) != 0) begin
      program_error(ERR_RESERVED);
      return 1;
    end
    target = int'(word[TARGET_MSB:TARGET_LSB]);

    case (op)
      OP_MEASURE: return measure(word[QUBIT_MSB:QUBIT_LSB], word[SLOT_MSB:SLOT_LSB]);
      OP_BRANCH: return branch(word);
      OP_JUMP: pc = target;
      OP_CALL: begin
        if (stack.size() == STACK_DEPTH) begin
          program_error(ERR_STACK_OVERFLOW);
          return 1;
        end
        stack.push_back(pc + 1);
        pc = target;
      end
      OP_RET: begin
        if (stack.size() == 0) begin
          program_error(ERR_STACK_UNDERFLOW);
          return 1;
        end
        pc = stack.pop_back();
      end
      OP_SETCNT: begin
        loop_count[word[COUNTER_MSB:COUNTER_LSB]] = word[COUNT_MSB:COUNT_LSB];
        pc++;
      end
      OP_LOOP: begin
        int c = word[COUNTER_MSB:COUNTER_LSB];
        if (loop_count[c] != 0) begin
          loop_count[c]--;
          pc = target;
        end else pc++;
      end
      OP_WAIT, OP_HALT: begin
        if (open_pending()) begin
          program_error(ERR_OPEN_WAIT);
          return 1;
        end
        if (pending != 0) return wait_for(WAIT_PENDING);
        if (op == OP_WAIT) pc++;
        else begin
          cancel_open();
          running = 0;
          blocked = 0;
          status_done = 1;
          irq_status[IRQ_DONE_BIT] = 1;
          halts++;
        end
      end
      default: ;
    endcase
    return 1;
  endfunction

  function bit stream_word(fbs_word_t word);
    fbs_beat_t beat;
    logic [1:0] kind = word[KIND_MSB:KIND_LSB];
    bit last = word[WORD_LAST_BIT];

    // shot barrier
    if (kind == KIND_SHOT) begin
      if (open_pending()) begin
        program_error(ERR_OPEN_WAIT);
        return 1;
      end
      if (pending != 0) return wait_for(WAIT_PENDING);
    end

    beat.data = word[PAYLOAD_W-1:0];
    beat.last = last;
    beat.seq  = beat_seq++;
    beat.shot = kind == KIND_SHOT;
    if (kind == KIND_SHOT) begin
      beat.data[SHOT_ID_MSB:SHOT_ID_LSB] = shot_next;
      shot_current = shot_next;
      shot_next++;
      count_shots++;
    end
    beats.push_back(beat);

    // open layer
    if (kind == KIND_LAYER && !last) begin
      layer_open = 1;
      layer_tag  = int'(beat.data[31:16]);
    end else if (last && layer_open) begin
      foreach (open_meas[k]) begin
        meas[open_meas[k]].open = 0;
        meas[open_meas[k]].close_beat = beat.seq;
      end
      open_meas.delete();
      layer_open = 0;
    end
    pc++;
    return 1;
  endfunction

  function bit measure(int qubit, int slot);
    fbs_meas_t entry;
    bit all_open;

    // waits that only the open layer could end
    if (slot_state[slot] == SLOT_PENDING && meas[slot_meas[slot]].open) begin
      program_error(ERR_OPEN_WAIT);
      return 1;
    end
    all_open = queue[qubit].size() == QUEUE_DEPTH;
    for (int k = 0; k < queue[qubit].size(); k++) if (!meas[queue[qubit][k]].open) all_open = 0;
    if (all_open) begin
      program_error(ERR_OPEN_WAIT);
      return 1;
    end

    if (slot_state[slot] == SLOT_PENDING) return wait_for(WAIT_SLOT);
    if (queue[qubit].size() == QUEUE_DEPTH) return wait_for(WAIT_QUEUE);
    if (fifo_held == RES_DEPTH) return wait_for(WAIT_FIFO);

    entry.qubit = qubit;
    entry.slot = slot;
    entry.shot = shot_current;
    entry.tag = layer_open ? layer_tag : -1;
    entry.open = layer_open;
    entry.issue_beat = beat_seq;
    entry.close_beat = -1;
    entry.state = MEAS_PENDING;
    // nothing answers a measurement outside a layer
    entry.fate = layer_open ? FATE_NONE : FATE_DOOMED;
    entry.confirmed = 0;
    entry.batch = -1;
    meas.push_back(entry);
    unconfirmed.push_back(meas.size() - 1);
    slot_state[slot] = SLOT_PENDING;
    slot_meas[slot]  = meas.size() - 1;
    queue[qubit].push_back(meas.size() - 1);
    if (layer_open) open_meas.push_back(meas.size() - 1);
    fifo_held++;
    pending++;
    pc++;
    return 1;
  endfunction

  function bit branch(fbs_word_t word);
    logic [63:0] reads, values;
    bit any_open, any_pending, any_empty, any_lost, condition;
    logic [1:0] mode = word[MODE_MSB:MODE_LSB];
    int m = word[MASK_SEL_MSB:MASK_SEL_LSB];
    int slot = word[SLOT_MSB:SLOT_LSB];

    reads = mode == MODE_BIT ? 64'd1 << slot : mask[m];
    values = '0;
    any_open = 0;
    any_pending = 0;
    any_empty = 0;
    any_lost = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (!reads[s]) continue;
      values[s] = slot_value[s];
      case (slot_state[s])
        SLOT_PENDING: begin
          any_pending = 1;
          if (meas[slot_meas[s]].open) any_open = 1;
        end
        SLOT_EMPTY: any_empty = 1;
        SLOT_LOST: any_lost = 1;
        default: ;
      endcase
    end

    if (any_open) begin
      program_error(ERR_OPEN_WAIT);
      return 1;
    end
    if (any_pending) return wait_for(WAIT_BRANCH);
    if (any_empty) begin
      program_error(ERR_EMPTY_SLOT);
      return 1;
    end

    // recovery
    if (any_lost) begin
      cancel_open();
      irq_status[IRQ_LOST_BIT] = 1;
      if (stack.size() != 0) recoveries_in_call++;
      stack.delete();
      pc = recover_pc;
      recoveries++;
      return 1;
    end

    case (mode)
      MODE_BIT: condition = slot_value[slot] == word[VALUE_BIT];
      MODE_PARITY: condition = (^(values & reads)) == word[VALUE_BIT];
      default: condition = ((values ^ pattern[m]) & reads) == 0;
    endcase
    if (condition) begin
      pc = int'(word[TARGET_MSB:TARGET_LSB]);
      branches_taken++;
    end else begin
      pc++;
      branches_not_taken++;
    end
    return 1;
  endfunction

  // retirement
  function void cancel_open();
    fbs_beat_t beat;
    int batch;
    int order[$];
    if (!layer_open) return;
    beat.data = CANCEL_BEAT;
    beat.last = 1;
    beat.seq  = beat_seq++;
    beat.shot = 0;
    beats.push_back(beat);
    batch = batches++;
    batch_beat[batch] = beat.seq;
    cancels++;
    order = open_meas;
    order.sort() with (meas[item].slot);
    foreach (order[k]) if (meas[order[k]].state == MEAS_PENDING) cancel(order[k], batch);
    open_meas.delete();
    layer_open = 0;
  endfunction

  function void abandon_all();
    int batch = batches++;
    int order[$];
    batch_beat[batch]  = -1;
    batch_cycle[batch] = now;
    foreach (queue[q, k]) order.push_back(queue[q][k]);
    order.sort() with (meas[item].slot);
    foreach (order[k]) cancel(order[k], batch);
  endfunction

  function void drop_from_queue(int id);
    int qubit = meas[id].qubit;
    for (int k = 0; k < queue[qubit].size(); k++) begin
      if (queue[qubit][k] == id) begin
        queue[qubit].delete(k);
        return;
      end
    end
    fail($sformatf("model: measurement %0d not in the queue of qubit %0d", id, qubit));
  endfunction

  function void retire(int id, fbs_meas_e state, int batch);
    fbs_owed_t entry;
    drop_from_queue(id);
    meas[id].state = state;
    meas[id].batch = batch;
    slot_state[meas[id].slot] = SLOT_LOST;
    slot_meas[meas[id].slot] = -1;
    pending--;
    entry.data = fbs_record(1, state == MEAS_CANCELLED, 0, meas[id].qubit, meas[id].slot,
                            meas[id].shot, '0, '0);
    entry.meas = id;
    entry.batch = batch;
    owed.push_back(entry);
    count_records++;
    last_change = now;
  endfunction

  function void cancel(int id, int batch);
    retire(id, MEAS_CANCELLED, batch);
    count_cancelled++;
  endfunction

  function void lose(int id);
    retire(id, MEAS_LOST, -1);
    count_lost++;
    losses++;
    irq_status[IRQ_LOST_BIT] = 1;
  endfunction

  // readout side
  // the oldest closed, unclaimed measurement of the qubit in a layer with this tag
  function int claim(int tag, int qubit, fbs_fate_e fate);
    for (int k = 0; k < queue[qubit].size(); k++) begin
      int id = queue[qubit][k];
      if (meas[id].tag == tag && meas[id].fate == FATE_NONE && meas[id].close_beat >= 0) begin
        meas[id].fate = fate;
        return id;
      end
    end
    fail($sformatf(
         "model: no measurement of qubit %0d in a layer with tag %0d to answer", qubit, tag));
    return -1;
  endfunction

  // a result lands: expected says the readout side meant it for a measurement of this tag
  function void land(int qubit, logic [15:0] i, logic [15:0] q, int tag, bit expected);
    int id;
    bit state;
    state = fbs_discriminate(weight_i[qubit], weight_q[qubit], threshold[qubit], i, q);
    last_change = now;
    if (queue[qubit].size() == 0) begin
      count_unexpected++;
      irq_status[IRQ_UNEXPECTED_BIT] = 1;
      if (expected)
        fail($sformatf("model: result of qubit %0d tag %0d finds nothing pending", qubit, tag));
      return;
    end
    id = queue[qubit].pop_front();
    if (!expected)
      fail($sformatf("model: unexpected result of qubit %0d lands on slot %0d", qubit, meas[id].slot
           ));
    else if (meas[id].tag != tag || meas[id].fate != FATE_SCHEDULED)
      fail($sformatf(
           "model: result of qubit %0d tag %0d lands on slot %0d of tag %0d (fate %s)",
           qubit,
           tag,
           meas[id].slot,
           meas[id].tag,
           meas[id].fate.name()
           ));
    meas[id].state = MEAS_LANDED;
    meas[id].confirmed = 1;
    slot_state[meas[id].slot] = SLOT_KNOWN;
    slot_value[meas[id].slot] = state;
    slot_meas[meas[id].slot] = -1;
    pending--;
    results.push_back(fbs_record(0, 0, state, qubit, meas[id].slot, meas[id].shot, i, q));
    // every landed result holds an entry until its record leaves
    results_held++;
    if (results_held > RES_DEPTH)
      fail($sformatf("%0d result records held, more than the FIFO entries", results_held));
    result_meas.push_back(id);
    count_records++;
    landed++;
  endfunction

  // ports
  function void note_beat(longint seq, longint cycle, bit shot);
    beat_cycle[seq] = cycle;
    last_change = now;
    // a shot header leaves only when nothing is pending, so every older measurement is resolved
    if (shot) begin
      int keep[$];
      foreach (unconfirmed[k]) begin
        int id = unconfirmed[k];
        if (meas[id].issue_beat <= seq && meas[id].state != MEAS_PENDING) meas[id].confirmed = 1;
        else if (meas[id].issue_beat <= seq)
          fail($sformatf(
               "model: shot header %0d left with slot %0d of qubit %0d pending",
               seq,
               meas[id].slot,
               meas[id].qubit
               ));
        if (!meas[id].confirmed) keep.push_back(id);
      end
      unconfirmed = keep;
    end
  endfunction

  function void note_pop();
    fifo_held--;
    last_change = now;
    if (fifo_held < 0) begin
      fail("model: more records left than measurements issued");
      fifo_held = 0;
    end
  endfunction

  function longint bound_cycle(longint seq);
    if (seq >= 0 && beat_cycle.exists(seq)) return beat_cycle[seq];
    return -1;
  endfunction

  function void confirm(int id);
    meas[id].confirmed = 1;
    foreach (unconfirmed[k]) begin
      if (unconfirmed[k] == id) begin
        unconfirmed.delete(k);
        break;
      end
    end
  endfunction

  // Result records must come in landing order. Lost and cancelled records may fall anywhere
  // between them; each must match one owed record, cancelled records of one cancel come in
  // ascending slot order, and none may come before the earliest cycle the rules allow.
  function void check_record(logic [63:0] data, longint cycle);
    int found = -1;
    if (!data[REC_LOST_BIT]) begin
      if (results.size() == 0) begin
        fail($sformatf("record %s with no result landed", fbs_record_text(data)));
        return;
      end
      if (data !== results[0])
        fail($sformatf("record %s, expected %s", fbs_record_text(data), fbs_record_text(results[0])
             ));
      void'(results.pop_front());
      void'(result_meas.pop_front());
      results_held--;
      return;
    end

    foreach (owed[k]) begin
      if (owed[k].data === data) begin
        found = k;
        break;
      end
    end
    // a withheld result may be lost before the model had to wait for it
    if (found < 0 && !data[REC_CANCELLED_BIT]) begin
      int qubit = data[REC_QUBIT_MSB:REC_QUBIT_LSB];
      for (int k = 0; k < queue[qubit].size(); k++) begin
        int id = queue[qubit][k];
        if (meas[id].fate == FATE_DOOMED && meas[id].slot == data[REC_SLOT_MSB:REC_SLOT_LSB] &&
            meas[id].shot == data[REC_SHOT_MSB:REC_SHOT_LSB]) begin
          lose(id);
          found = owed.size() - 1;
          break;
        end
      end
    end
    if (found < 0) begin
      fail($sformatf("record %s matches no lost or cancelled measurement", fbs_record_text(data)));
      return;
    end

    begin
      fbs_owed_t entry = owed[found];
      fbs_meas_t info = meas[entry.meas];
      longint earliest = -1;
      owed.delete(found);
      confirm(entry.meas);
      if (entry.batch >= 0) begin
        foreach (owed[k])
        if (owed[k].batch == entry.batch && meas[owed[k].meas].slot < info.slot)
          fail($sformatf(
               "cancelled record of slot %0d before slot %0d of the same cancel",
               info.slot,
               meas[owed[k].meas].slot
               ));
        if (batch_beat[entry.batch] >= 0) begin
          earliest = bound_cycle(batch_beat[entry.batch] - 2);
          if (earliest >= 0) earliest += 1;
        end else earliest = batch_cycle[entry.batch];
      end else begin
        earliest = info.close_beat >= 0 ? bound_cycle(info.close_beat - 2) :
            bound_cycle(info.issue_beat - 3);
        if (earliest >= 0) earliest += longint'(timeout) - 2;
      end
      if (earliest >= 0 && cycle < earliest)
        fail($sformatf(
             "record %s left in cycle %0d, before the earliest cycle %0d",
             fbs_record_text(
                 data
             ),
             cycle,
             earliest
             ));
    end
  endfunction

  // after a reset: expectations that the design could not meet any more are dropped
  function void drop_expectations();
    beats.delete();
    results_held = 0;
    results.delete();
    result_meas.delete();
    owed.delete();
  endfunction

endclass
