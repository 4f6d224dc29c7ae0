`timescale 1ns / 1ps

module sequence_checker (
    input logic        clk,
    input logic        in_reset,
    input logic [63:0] cycle,
    input logic        evt_tvalid,
    input logic        evt_tready,
    input logic [63:0] evt_tdata,
    input logic        evt_tlast,
    input logic        res_tvalid,
    input logic        res_tready,
    input logic [63:0] res_tdata
);

  import system_pkg::*;

  typedef enum {
    MODE_IDLE,
    MODE_RUNNING,
    MODE_STOPPING,
    MODE_STOPPED,
    MODE_HALTED,
    MODE_BROKEN
  } mode_t;

  typedef struct {
    int          qubit;
    int          slot;
    int          shot;
    int          run;
    int          pc;
    int          layer_index;
    int          layer_tag;
    bit          cancel_due;
    bit          abandoned;
    bit          recorded;
    logic [63:0] record;
    longint      record_cycle;
  } measure_t;

  // program and settings
  logic     [64:0] program_words          [       PROG_DEPTH];
  int              start_pc = 0;
  int              recover_pc = 0;
  logic     [63:0] masks                  [        NUM_MASKS];
  logic     [63:0] patterns               [        NUM_MASKS];

  // walk state
  mode_t           mode = MODE_IDLE;
  int              run = 0;
  int              pc = 0;
  int              counters               [NUM_LOOP_COUNTERS];
  int              stack                  [                $];
  int              shot_next = 0;
  bit              layer_open = 1'b0;
  int              layer_index = -1;
  int              layer_tag = -1;
  int              open_ids               [                $];
  bit              cancel_due = 1'b0;
  bit              halting = 1'b0;
  int              slot_latest            [        NUM_SLOTS];
  int              slot_waiting           [        NUM_SLOTS] [$];

  // every measurement, and the order in which records named them
  measure_t        measures               [                $];
  int              recorded_ids           [                $];

  // port traffic not yet consumed
  logic     [64:0] beats                  [                $];
  longint          beat_cycles            [                $];
  logic     [63:0] records                [                $];
  longint          record_cycles          [                $];

  // layer headers consumed since reset, which equals the schedule monitor's count
  int              layers_seen = 0;
  int              run_first_layer = 0;

  int              errors = 0;
  longint          beats_checked = 0;
  longint          shots_sent = 0;
  longint          records_seen = 0;
  longint          lost_seen = 0;
  longint          cancelled_seen = 0;
  longint          recoveries = 0;
  longint          branches_taken = 0;
  longint          branches_not_taken = 0;
  longint          cancel_beats = 0;
  longint          unexecuted = 0;

  function automatic void fail(input string text);
    errors++;
    $error("sequence_checker: cycle %0d: pc %0d: %s", cycle, pc, text);
  endfunction

  function automatic void broken(input string text);
    fail(text);
    mode = MODE_BROKEN;
  endfunction

  function automatic void clear_slots();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_latest[s] = -1;
      slot_waiting[s].delete();
    end
  endfunction

  initial begin
    clear_slots();
    foreach (counters[c]) counters[c] = 0;
    foreach (masks[m]) begin
      masks[m] = '0;
      patterns[m] = '0;
    end
  end

  // records of a slot come in the order of its measurements
  function automatic bit attach_record();
    logic [63:0] record;
    int slot;
    int id;
    bit lost;
    bit cancelled;
    record = records[0];
    slot   = int'(record[REC_SLOT_MSB:REC_SLOT_LSB]);
    if (slot_waiting[slot].size() == 0) return 1'b0;
    id = slot_waiting[slot].pop_front();
    lost = record[REC_LOST_BIT];
    cancelled = record[REC_CANCELLED_BIT];
    if (int'(record[REC_QUBIT_MSB:REC_QUBIT_LSB]) != measures[id].qubit)
      fail($sformatf(
           "record 0x%016h of slot %0d names qubit %0d, measurement is of qubit %0d",
           record,
           slot,
           record[REC_QUBIT_MSB:REC_QUBIT_LSB],
           measures[id].qubit
           ));
    if (int'(record[REC_SHOT_MSB:REC_SHOT_LSB]) != measures[id].shot)
      fail($sformatf(
           "record 0x%016h of slot %0d carries shot %0d, measurement is in shot %0d",
           record,
           slot,
           record[REC_SHOT_MSB:REC_SHOT_LSB],
           measures[id].shot
           ));
    if (record[49:48] != 2'b00) fail($sformatf("record 0x%016h has bits 49:48 set", record));
    if (cancelled && !lost) fail($sformatf("record 0x%016h is cancelled but not lost", record));
    if (lost && (record[REC_STATE_BIT] || record[31:0] != '0))
      fail($sformatf("lost record 0x%016h carries state, I or Q", record));
    if (cancelled && !measures[id].cancel_due && !measures[id].abandoned)
      fail($sformatf("record 0x%016h is cancelled, but its measurement was never cancelled", record
           ));
    if (lost && !cancelled) lost_seen++;
    if (cancelled) cancelled_seen++;
    measures[id].recorded = 1'b1;
    measures[id].record = record;
    measures[id].record_cycle = record_cycles[0];
    recorded_ids.push_back(id);
    records_seen++;
    void'(records.pop_front());
    void'(record_cycles.pop_front());
    return 1'b1;
  endfunction

  function automatic void cancel_open();
    foreach (open_ids[n]) measures[open_ids[n]].cancel_due = 1'b1;
    open_ids.delete();
    layer_open = 1'b0;
    cancel_beats++;
  endfunction

  function automatic bit take_beat(input logic [64:0] expected);
    logic [64:0] beat;
    beat = beats[0];
    if (beat == {1'b1, CANCEL_BEAT} && mode == MODE_STOPPING && layer_open) begin
      void'(beats.pop_front());
      void'(beat_cycles.pop_front());
      cancel_open();
      mode = MODE_STOPPED;
      return 1'b0;
    end
    if (beat !== expected) begin
      broken($sformatf(
             "beat {%0b, 0x%016h} in cycle %0d, expected {%0b, 0x%016h}",
             beat[64],
             beat[63:0],
             beat_cycles[0],
             expected[64],
             expected[63:0]
             ));
      return 1'b0;
    end
    void'(beats.pop_front());
    void'(beat_cycles.pop_front());
    beats_checked++;
    return 1'b1;
  endfunction

  function automatic bit slot_value(input int slot);
    return measures[slot_latest[slot]].record[REC_STATE_BIT];
  endfunction

  function automatic bit in_open_layer(input int id);
    foreach (open_ids[n]) if (open_ids[n] == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit record_needs_measure();
    return records.size() != 0 && slot_waiting[records[0][REC_SLOT_MSB:REC_SLOT_LSB]].size() == 0;
  endfunction

  // one word, or 0 when the walk must wait for the ports
  function automatic bit step();
    logic [64:0] w;
    logic [ 3:0] opcode;
    if (mode != MODE_RUNNING && mode != MODE_STOPPING) return 1'b0;

    // after a STOP a word counts as executed only when a later beat or record proves it
    if (mode == MODE_STOPPING && beats.size() == 0 && !record_needs_measure()) return 1'b0;

    if (cancel_due) begin
      if (beats.size() == 0) return 1'b0;
      if (!take_beat({1'b1, CANCEL_BEAT})) return 1'b0;
      cancel_open();
      cancel_due = 1'b0;
      if (halting) mode = MODE_HALTED;
      return 1'b1;
    end

    if (pc >= PROG_DEPTH) begin
      broken("the program runs past its last word");
      return 1'b0;
    end
    w = program_words[pc];

    // stream words
    if (w[KIND_MSB:KIND_LSB] != KIND_CONTROL) begin
      logic [64:0] expected;
      if (beats.size() == 0) return 1'b0;
      expected = w;
      if (w[KIND_MSB:KIND_LSB] == KIND_SHOT) expected[SHOT_ID_MSB:SHOT_ID_LSB] = 16'(shot_next);
      if (!take_beat(expected)) return mode == MODE_STOPPED;
      if (w[KIND_MSB:KIND_LSB] == KIND_SHOT) begin
        shot_next = (shot_next + 1) % 65536;
        shots_sent++;
      end
      if (w[KIND_MSB:KIND_LSB] == KIND_LAYER) begin
        layer_index = layers_seen;
        layer_tag   = int'(w[31:16]);
        layers_seen++;
      end
      if (w[KIND_MSB:KIND_LSB] == KIND_LAYER && !w[WORD_LAST_BIT]) begin
        layer_open = 1'b1;
        open_ids.delete();
      end else if (w[WORD_LAST_BIT]) begin
        layer_open = 1'b0;
        open_ids.delete();
      end
      pc++;
      return 1'b1;
    end

    opcode = w[OP_MSB:OP_LSB];
    case (opcode)
      OP_MEASURE: begin
        measure_t item;
        int slot;
        slot = int'(w[SLOT_MSB:SLOT_LSB]);
        item.qubit = int'(w[QUBIT_MSB:QUBIT_LSB]);
        item.slot = slot;
        item.shot = (shot_next + 65535) % 65536;
        item.run = run;
        item.pc = pc;
        item.layer_index = layer_open ? layer_index : -1;
        item.layer_tag = layer_open ? layer_tag : -1;
        item.cancel_due = 1'b0;
        item.abandoned = 1'b0;
        item.recorded = 1'b0;
        item.record = '0;
        item.record_cycle = -1;
        if (slot_latest[slot] >= 0 && !measures[slot_latest[slot]].recorded && in_open_layer(
                slot_latest[slot]
            )) begin
          broken($sformatf("MEASURE on slot %0d pending from the open layer", slot));
          return 1'b0;
        end
        slot_latest[slot] = measures.size();
        slot_waiting[slot].push_back(measures.size());
        if (layer_open) open_ids.push_back(measures.size());
        measures.push_back(item);
        pc++;
      end

      OP_BRANCH: begin
        logic [63:0] read;
        bit waiting;
        bit lost;
        bit taken;
        case (w[MODE_MSB:MODE_LSB])
          MODE_BIT: begin
            read = '0;
            read[w[SLOT_MSB:SLOT_LSB]] = 1'b1;
          end
          MODE_PARITY, MODE_MATCH: read = masks[w[MASK_SEL_MSB:MASK_SEL_LSB]];
          default: begin
            broken("reserved branch mode");
            return 1'b0;
          end
        endcase
        waiting = 1'b0;
        lost = 1'b0;
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (!read[s] || slot_latest[s] < 0 || measures[slot_latest[s]].recorded) continue;
          if (in_open_layer(slot_latest[s])) begin
            broken($sformatf("BRANCH reads slot %0d pending from the open layer", s));
            return 1'b0;
          end
          waiting = 1'b1;
        end
        if (waiting) return 1'b0;
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (!read[s]) continue;
          if (slot_latest[s] < 0) begin
            broken($sformatf("BRANCH reads empty slot %0d", s));
            return 1'b0;
          end
          if (measures[slot_latest[s]].record[REC_LOST_BIT]) lost = 1'b1;
        end
        if (lost) begin
          recoveries++;
          if (layer_open) cancel_due = 1'b1;
          stack.delete();
          pc = recover_pc;
          return 1'b1;
        end
        case (w[MODE_MSB:MODE_LSB])
          MODE_BIT: taken = slot_value(int'(w[SLOT_MSB:SLOT_LSB])) == w[VALUE_BIT];
          MODE_PARITY: begin
            bit parity;
            parity = 1'b0;
            for (int s = 0; s < NUM_SLOTS; s++) if (read[s]) parity ^= slot_value(s);
            taken = parity == w[VALUE_BIT];
          end
          default: begin
            taken = 1'b1;
            for (int s = 0; s < NUM_SLOTS; s++)
            if (read[s] && slot_value(s) != patterns[w[MASK_SEL_MSB:MASK_SEL_LSB]][s]) taken = 1'b0;
          end
        endcase
        if (taken) begin
          branches_taken++;
          pc = int'(w[TARGET_MSB:TARGET_LSB]);
        end else begin
          branches_not_taken++;
          pc++;
        end
      end

      OP_JUMP: pc = int'(w[TARGET_MSB:TARGET_LSB]);

      OP_CALL: begin
        if (stack.size() == STACK_DEPTH) begin
          broken("CALL with a full return stack");
          return 1'b0;
        end
        stack.push_back(pc + 1);
        pc = int'(w[TARGET_MSB:TARGET_LSB]);
      end

      OP_RET: begin
        if (stack.size() == 0) begin
          broken("RET with an empty return stack");
          return 1'b0;
        end
        pc = stack.pop_back();
      end

      OP_SETCNT: begin
        counters[w[COUNTER_MSB:COUNTER_LSB]] = int'(w[COUNT_MSB:COUNT_LSB]);
        pc++;
      end

      OP_LOOP: begin
        if (counters[w[COUNTER_MSB:COUNTER_LSB]] != 0) begin
          counters[w[COUNTER_MSB:COUNTER_LSB]]--;
          pc = int'(w[TARGET_MSB:TARGET_LSB]);
        end else begin
          pc++;
        end
      end

      OP_WAIT: pc++;

      OP_HALT: begin
        if (layer_open) begin
          cancel_due = 1'b1;
          halting = 1'b1;
        end else begin
          mode = MODE_HALTED;
        end
      end

      default: begin
        broken($sformatf("reserved opcode %0d", opcode));
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  // branches are decided from the records themselves, so the walk waits for the host
  function automatic void advance();
    int budget;
    budget = 100000;
    while (budget > 0) begin
      budget--;
      if (records.size() != 0 && attach_record()) continue;
      if (step()) continue;
      break;
    end
    if (budget == 0) broken("the walk makes no progress");
  endfunction

  always @(posedge clk) begin
    if (!in_reset) begin
      if (evt_tvalid === 1'b1 && evt_tready === 1'b1) begin
        beats.push_back({evt_tlast, evt_tdata});
        beat_cycles.push_back(longint'(cycle));
      end
      if (res_tvalid === 1'b1 && res_tready === 1'b1) begin
        records.push_back(res_tdata);
        record_cycles.push_back(longint'(cycle));
      end
      advance();
    end
  end

  // run control, called by the test as it writes CTRL

  task automatic begin_run();
    advance();
    if (beats.size() != 0) fail($sformatf("%0d beats of the last run never matched", beats.size()));
    if (records.size() != 0)
      fail($sformatf("%0d records of the last run never matched", records.size()));
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int n = 0; n < slot_waiting[s].size(); n++) begin
        if (mode == MODE_STOPPING || mode == MODE_STOPPED) unexecuted++;
        else
          fail($sformatf(
               "measurement of qubit %0d in slot %0d never got a record",
               measures[slot_waiting[s][n]].qubit,
               s
               ));
      end
    end
    beats.delete();
    beat_cycles.delete();
    records.delete();
    record_cycles.delete();
    clear_slots();
    run++;
    run_first_layer = layers_seen;
    pc = start_pc;
    foreach (counters[c]) counters[c] = 0;
    stack.delete();
    shot_next  = 0;
    layer_open = 1'b0;
    open_ids.delete();
    cancel_due = 1'b0;
    halting = 1'b0;
    mode = MODE_RUNNING;
  endtask

  task automatic note_stop();
    if (mode == MODE_RUNNING) mode = MODE_STOPPING;
  endtask

  task automatic note_abandon();
    foreach (measures[n]) if (!measures[n].recorded) measures[n].abandoned = 1'b1;
  endtask

  function automatic int pending_count();
    int count;
    count = 0;
    for (int s = 0; s < NUM_SLOTS; s++) count += slot_waiting[s].size();
    return count;
  endfunction

  task automatic finish();
    advance();
    if (mode != MODE_HALTED) fail($sformatf("the program walk ends in mode %s", mode.name()));
    if (beats.size() != 0) fail($sformatf("%0d beats after the end of the program", beats.size()));
    if (records.size() != 0) fail($sformatf("%0d records never matched", records.size()));
    if (pending_count() != 0)
      fail($sformatf("%0d measurements never got a record", pending_count()));
  endtask

endmodule
