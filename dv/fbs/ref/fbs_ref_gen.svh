typedef enum int {
  SHOT_RESET,
  SHOT_PARITY,
  SHOT_MATCH,
  SHOT_FEED,
  SHOT_RUS,
  SHOT_LOOPS,
  SHOT_CALL,
  SHOT_WAIT,
  SHOT_INLAYER,
  SHOT_QUEUE,
  SHOT_STREAM,
  SHOT_BURST,
  SHOT_LONG,
  SHOT_LOOSE,
  SHOT_KINDS
} fbs_shot_e;

// how a run ends
typedef enum int {
  END_HALT,
  END_HALT_OPEN,
  END_RESERVED_OP,
  END_RESERVED_MODE,
  END_STRAY_BIT,
  END_CONTROL_LAST,
  END_EMPTY_SLOT,
  END_OPEN_SLOT,
  END_OPEN_QUEUE,
  END_OPEN_BRANCH,
  END_OPEN_WAIT,
  END_OPEN_HALT,
  END_OPEN_SHOT,
  END_OVERFLOW,
  END_UNDERFLOW,
  END_OVERRUN,
  END_KINDS
} fbs_end_e;

function automatic int fbs_end_cause(fbs_end_e kind);
  case (kind)
    END_HALT, END_HALT_OPEN: return ERR_NONE;
    END_RESERVED_OP, END_RESERVED_MODE, END_STRAY_BIT, END_CONTROL_LAST: return ERR_RESERVED;
    END_EMPTY_SLOT: return ERR_EMPTY_SLOT;
    END_OVERFLOW: return ERR_STACK_OVERFLOW;
    END_UNDERFLOW: return ERR_STACK_UNDERFLOW;
    END_OVERRUN: return ERR_PC_OVERRUN;
    default: return ERR_OPEN_WAIT;
  endcase
endfunction

// slot that no program measures, for the empty-slot error
localparam int FBS_SPARE_SLOT = NUM_SLOTS - 1;

class fbs_image;
  fbs_word_t        words          [PROG_DEPTH];
  bit               used           [PROG_DEPTH];
  logic      [63:0] mask           [ NUM_MASKS];
  logic      [63:0] pattern        [ NUM_MASKS];
  int               entry_start    [         $];
  int               entry_recover  [         $];
  fbs_end_e         entry_end      [         $];
  int               entry_shots    [         $];
  int               tag_qubits[int]             [$];
  bit               tag_slow[int];
  bit               tag_risky[int];

  function new();
    foreach (words[a]) begin
      words[a] = '0;
      used[a]  = 0;
    end
  endfunction
endclass

// Structured random programs: a run is a loop over shots built from templates. Counter 0 counts
// the passes, counter 2 holds the index of the template that runs, and counters 1 and 3 serve
// loop nests and retries. Recovery code starts a new shot and goes on with the template after
// the one that failed, through a chain of LOOPs on counter 2, so every program ends.
// Subroutines hold no loops and call only deeper ones.
class fbs_gen;
  fbs_rng   rng;
  fbs_image image;

  // knobs
  int       qubits;
  int       weight           [SHOT_KINDS];
  int       sub_depth;
  int       long_length;
  int       layer_length_max;

  // assembler
  int       pc;
  int       label_addr       [         $];
  int       fix_addr         [         $];
  int       fix_label        [         $];
  int       next_tag;
  int       sub_label        [         5] [$];
  bit       slot_used        [ NUM_SLOTS];
  int       shots_made;

  function new(longint unsigned seed);
    rng = new(seed);
    qubits = 24;
    sub_depth = 4;
    long_length = 8000;
    layer_length_max = 24;
    foreach (weight[k]) weight[k] = 0;
    weight[SHOT_RESET] = 14;
    weight[SHOT_PARITY] = 8;
    weight[SHOT_MATCH] = 8;
    weight[SHOT_FEED] = 8;
    weight[SHOT_RUS] = 10;
    weight[SHOT_LOOPS] = 8;
    weight[SHOT_CALL] = 10;
    weight[SHOT_WAIT] = 5;
    weight[SHOT_INLAYER] = 6;
    weight[SHOT_QUEUE] = 5;
    weight[SHOT_STREAM] = 6;
  endfunction

  // assembler
  function void emit(fbs_word_t word);
    if (pc >= PROG_DEPTH) $fatal(1, "generator: program does not fit the memory");
    if (image.used[pc]) $fatal(1, "generator: word %0d written twice", pc);
    image.words[pc] = word;
    image.used[pc]  = 1;
    pc++;
  endfunction

  function int label();
    label_addr.push_back(-1);
    return label_addr.size() - 1;
  endfunction

  function void place(int id);
    label_addr[id] = pc;
  endfunction

  function void emit_to(fbs_word_t word, int id);
    fix_addr.push_back(pc);
    fix_label.push_back(id);
    emit(word);
  endfunction

  function void resolve();
    foreach (fix_addr[k]) begin
      if (label_addr[fix_label[k]] < 0)
        $fatal(1, "generator: label %0d never placed", fix_label[k]);
      image.words[fix_addr[k]][TARGET_MSB:TARGET_LSB] = PROG_ADDR_W'(label_addr[fix_label[k]]);
    end
    fix_addr.delete();
    fix_label.delete();
  endfunction

  // stream words
  function logic [61:0] body62();
    return 62'(rng.next());
  endfunction

  function void shot_header();
    emit(fbs_shot(46'(rng.next()), 16'(rng.next()), 0));
    foreach (slot_used[s]) slot_used[s] = 0;
    shots_made++;
  endfunction

  function int new_tag(int qs[$], bit slow);
    int tag = next_tag++;
    if (next_tag > 16'hFFFF) $fatal(1, "generator: out of layer tags");
    image.tag_qubits[tag] = qs;
    if (slow) image.tag_slow[tag] = 1;
    return tag;
  endfunction

  function int length();
    return rng.range(1, layer_length_max);
  endfunction

  // header, pulses and MEASUREs in random order, and a pulse with LAST
  function void layer(int qs[$], int ss[$], int size = -1, bit slow = 0);
    int items[$];
    int tag = new_tag(qs, slow);
    int extra = rng.range(0, 3);
    if (size < 0) size = length();
    if (qs.size() == 0 && rng.chance(15)) begin
      emit(fbs_layer(16'(tag), 16'(size), 30'(rng.next()), 1));
      return;
    end
    foreach (qs[k]) items.push_back(k);
    repeat (extra) items.push_back(-1);
    items.shuffle();
    emit(fbs_layer(16'(tag), 16'(size), 30'(rng.next()), 0));
    foreach (items[k]) begin
      if (items[k] < 0) emit(fbs_pulse(body62(), 0));
      else emit(fbs_measure(qs[items[k]], ss[items[k]]));
    end
    emit(fbs_pulse(body62(), 1));
  endfunction

  function void plain_layer();
    int none[$];
    layer(none, none);
  endfunction

  // n measurements on fresh slots, at most four of one qubit
  function void pick(int n, ref int qs[$], ref int ss[$]);
    int per_qubit[NUM_QUBITS];
    qs.delete();
    ss.delete();
    foreach (per_qubit[q]) per_qubit[q] = 0;
    for (int k = 0; k < n; k++) begin
      int q, s;
      do q = rng.range(0, qubits - 1); while (per_qubit[q] >= QUEUE_DEPTH);
      per_qubit[q]++;
      s = fresh_slot(ss);
      qs.push_back(q);
      ss.push_back(s);
    end
  endfunction

  function int fresh_slot(int taken[$]);
    int s;
    for (int tries = 0; tries < 64; tries++) begin
      s = rng.range(0, FBS_SPARE_SLOT - 1);
      if (!slot_used[s] && !holds(taken, s)) begin
        slot_used[s] = 1;
        return s;
      end
    end
    do s = rng.range(0, FBS_SPARE_SLOT - 1); while (holds(taken, s));
    return s;
  endfunction

  function bit holds(int list[$], int value);
    foreach (list[k]) if (list[k] == value) return 1;
    return 0;
  endfunction

  function void measured_layer(int n, ref int qs[$], ref int ss[$]);
    pick(n, qs, ss);
    layer(qs, ss);
  endfunction

  // act on one known slot: a flip layer on one value, or one of two layers
  function void conditional(int slot);
    int skip = label();
    bit value = rng.range(0, 1);
    if (rng.chance(50)) begin
      emit_to(fbs_branch_bit(slot, value, 0), skip);
      plain_layer();
    end else begin
      int flip = label();
      emit_to(fbs_branch_bit(slot, value, 0), flip);
      if (rng.chance(50)) plain_layer();
      emit_to(fbs_jump(0), skip);
      place(flip);
      plain_layer();
    end
    place(skip);
  endfunction

  // every slot of a mask is measured, over one or two layers
  function void measure_mask(int m);
    int slots[$], qs[$], ss[$], per_qubit[NUM_QUBITS];
    for (int s = 0; s < NUM_SLOTS; s++) if (image.mask[m][s]) slots.push_back(s);
    slots.shuffle();
    foreach (per_qubit[q]) per_qubit[q] = 0;
    foreach (slots[k]) begin
      int q;
      if (ss.size() != 0 && (ss.size() >= 6 || rng.chance(20))) begin
        layer(qs, ss);
        qs.delete();
        ss.delete();
        foreach (per_qubit[j]) per_qubit[j] = 0;
      end
      do q = rng.range(0, qubits - 1); while (per_qubit[q] >= QUEUE_DEPTH);
      per_qubit[q]++;
      qs.push_back(q);
      ss.push_back(slots[k]);
      slot_used[slots[k]] = 1;
    end
    if (ss.size() != 0) layer(qs, ss);
  endfunction

  function void make_masks();
    for (int m = 0; m < NUM_MASKS; m++) begin
      int size = m == NUM_MASKS - 1 ? (rng.chance(
          50
      ) ? 0 : rng.range(
          1, 3
      )) : m == NUM_MASKS - 2 ? rng.range(
          6, 12
      ) : rng.range(
          1, 6
      );
      image.mask[m] = '0;
      while ($countones(image.mask[m]) < size) image.mask[m][rng.range(0, FBS_SPARE_SLOT-1)] = 1'b1;
      image.pattern[m] = {rng.next()};
      // a pattern that the slots can meet now and then
      if (rng.chance(50)) image.pattern[m] = '0;
    end
  endfunction

  // templates, one shot each
  function void shot_reset();
    int qs[$], ss[$];
    shot_header();
    measured_layer(rng.range(1, 4), qs, ss);
    foreach (ss[k]) if (rng.chance(85)) conditional(ss[k]);
    if (rng.chance(30)) plain_layer();
  endfunction

  function void shot_parity();
    int m = rng.range(0, NUM_MASKS - 1);
    int skip = label();
    bit value = rng.range(0, 1);
    shot_header();
    measure_mask(m);
    if (rng.chance(50)) begin
      emit_to(fbs_branch_parity(m, value, 0), skip);
      plain_layer();
    end else begin
      int fix = label();
      emit_to(fbs_branch_parity(m, value, 0), fix);
      emit_to(fbs_jump(0), skip);
      place(fix);
      plain_layer();
    end
    place(skip);
  endfunction

  function void shot_match();
    int m = rng.range(0, NUM_MASKS - 1);
    int hit = label();
    int done = label();
    shot_header();
    measure_mask(m);
    emit_to(fbs_branch_match(m, 0), hit);
    plain_layer();
    emit_to(fbs_jump(0), done);
    place(hit);
    plain_layer();
    if (rng.chance(40)) plain_layer();
    place(done);
  endfunction

  function void shot_feed();
    int q1[$], s1[$], q2[$], s2[$];
    int other = label();
    int done = label();
    shot_header();
    measured_layer(rng.range(1, 2), q1, s1);
    if (rng.chance(60)) measured_layer(rng.range(1, 3), q2, s2);
    else plain_layer();
    emit_to(fbs_branch_bit(s1[0], rng.range(0, 1), 0), other);
    plain_layer();
    if (s2.size() != 0) conditional(s2[0]);
    emit_to(fbs_jump(0), done);
    place(other);
    plain_layer();
    place(done);
  endfunction

  // repeat until success, with at most count + 1 tries
  function void shot_rus();
    int qs[$], ss[$];
    int top = label();
    int done = label();
    shot_header();
    emit(fbs_setcnt(3, rng.range(0, 3)));
    place(top);
    measured_layer(rng.range(1, 2), qs, ss);
    emit_to(fbs_branch_bit(ss[0], rng.range(0, 1), 0), done);
    plain_layer();
    if (rng.chance(20) && sub_label[1].size() != 0) call_sub(1);
    emit_to(fbs_loop(3, 0), top);
    plain_layer();
    place(done);
    if (rng.chance(50)) plain_layer();
  endfunction

  function void shot_loops();
    int qs[$], ss[$];
    int outer = label();
    shot_header();
    emit(fbs_setcnt(1, rng.range(0, 3)));
    place(outer);
    if (rng.chance(70)) begin
      measured_layer(rng.range(1, 3), qs, ss);
      if (rng.chance(60)) conditional(ss[0]);
    end else plain_layer();
    if (rng.chance(50)) begin
      int inner = label();
      emit(fbs_setcnt(3, rng.range(0, 2)));
      place(inner);
      if (rng.chance(50)) measured_layer(rng.range(1, 2), qs, ss);
      else plain_layer();
      emit_to(fbs_loop(3, 0), inner);
    end
    if (rng.chance(25) && sub_label[1].size() != 0) call_sub(1);
    emit_to(fbs_loop(1, 0), outer);
  endfunction

  function void call_sub(int level);
    int list[$] = sub_label[level];
    emit_to(fbs_call(0), list[rng.range(0, list.size()-1)]);
  endfunction

  function void shot_call();
    shot_header();
    if (rng.chance(50)) plain_layer();
    call_sub(1);
    if (rng.chance(50)) plain_layer();
    if (rng.chance(40)) call_sub(1);
  endfunction

  function void shot_wait();
    int qs[$], ss[$];
    shot_header();
    measured_layer(rng.range(1, 4), qs, ss);
    if (rng.chance(50)) plain_layer();
    emit(fbs_wait());
    plain_layer();
    if (rng.chance(50)) conditional(ss[0]);
  endfunction

  // a branch inside an open layer, on a slot of an earlier layer
  function void shot_inlayer();
    int qs[$], ss[$], inner_q[$], inner_s[$];
    int other = label();
    int done = label();
    int tag;
    shot_header();
    measured_layer(rng.range(1, 2), qs, ss);
    image.tag_risky[next_tag-1] = 1;
    if (rng.chance(80)) begin
      inner_q.push_back(rng.range(0, qubits - 1));
      inner_s.push_back(fresh_slot(ss));
    end
    tag = new_tag(inner_q, 0);
    emit(fbs_layer(16'(tag), 16'(length()), 30'(rng.next()), 0));
    if (rng.chance(50)) emit(fbs_pulse(body62(), 0));
    if (inner_q.size() != 0) emit(fbs_measure(inner_q[0], inner_s[0]));
    emit_to(fbs_branch_bit(ss[0], rng.range(0, 1), 0), other);
    emit(fbs_pulse(body62(), 0));
    emit(fbs_pulse(body62(), 1));
    emit_to(fbs_jump(0), done);
    place(other);
    emit(fbs_pulse(body62(), 1));
    place(done);
    if (inner_s.size() != 0 && rng.chance(50)) conditional(inner_s[0]);
  endfunction

  // four measurements of one qubit in a layer, and a fifth that waits for a place
  function void shot_queue();
    int qs[$], ss[$], q5[$], s5[$];
    int q = rng.range(0, qubits - 1);
    shot_header();
    repeat (QUEUE_DEPTH) begin
      qs.push_back(q);
      ss.push_back(fresh_slot(ss));
    end
    layer(qs, ss);
    q5.push_back(q);
    s5.push_back(fresh_slot(ss));
    layer(q5, s5);
    conditional(rng.chance(50) ? s5[0] : ss[rng.range(0, QUEUE_DEPTH-1)]);
  endfunction

  function void shot_stream();
    shot_header();
    repeat (rng.range(
        1, 4
    )) begin
      int none[$];
      int tag = new_tag(none, 0);
      if (rng.chance(25)) emit(fbs_layer(16'(tag), 16'(length()), 30'(rng.next()), 1));
      else begin
        emit(fbs_layer(16'(tag), 16'(length()), 30'(rng.next()), 0));
        repeat (rng.range(0, 8)) emit(fbs_pulse(body62(), 0));
        emit(fbs_pulse(body62(), 1));
      end
    end
  endfunction

  // many measurements, for a host that stops reading records
  function void shot_burst();
    int qs[$], ss[$];
    shot_header();
    repeat (rng.range(
        3, 10
    )) begin
      int used_qubit[NUM_QUBITS];
      qs.delete();
      ss.delete();
      foreach (used_qubit[q]) used_qubit[q] = 0;
      repeat (rng.range(
          2, 6
      )) begin
        int q;
        do q = rng.range(0, qubits - 1); while (used_qubit[q] != 0);
        used_qubit[q] = 1;
        qs.push_back(q);
        ss.push_back(fresh_slot(ss));
      end
      layer(qs, ss);
    end
    if (rng.chance(50)) conditional(ss[0]);
  endfunction

  // a readout behind a layer far longer than the timeout, answered after the timeout
  function void shot_long();
    int qs[$], ss[$];
    shot_header();
    layer(qs, ss, long_length);
    pick(1, qs, ss);
    layer(qs, ss, -1, 1);
    conditional(ss[0]);
  endfunction

  // a measurement outside any layer: nothing answers it, so it is lost and the branch recovers
  function void shot_loose();
    int qs[$], ss[$];
    int q = rng.range(0, qubits - 1);
    int s;
    shot_header();
    measured_layer(1, qs, ss);
    s = fresh_slot(ss);
    emit(fbs_measure(q, s));
    plain_layer();
    conditional(s);
  endfunction

  function fbs_shot_e pick_shot();
    int total = 0, draw;
    foreach (weight[k]) total += weight[k];
    draw = rng.range(0, total - 1);
    foreach (weight[k]) begin
      if (draw < weight[k]) return fbs_shot_e'(k);
      draw -= weight[k];
    end
    return SHOT_RESET;
  endfunction

  // the templates of one pass: every kind with a weight once, the rest drawn by weight
  function void pass_body(int count, ref int starts[$]);
    fbs_shot_e kinds[$];
    foreach (weight[k]) if (weight[k] != 0 && kinds.size() < count) kinds.push_back(fbs_shot_e'(k));
    while (kinds.size() < count) kinds.push_back(pick_shot());
    kinds.shuffle();
    starts.delete();
    foreach (kinds[k]) begin
      starts.push_back(label());
      place(starts[k]);
      emit(fbs_setcnt(2, k));
      any_shot(kinds[k]);
    end
    starts.push_back(label());
    place(starts[kinds.size()]);
  endfunction

  // with counter 2 at k, the chain goes on at template k + 1
  function void emit_resume(int starts[$]);
    for (int k = 0; k + 1 < starts.size(); k++) begin
      int next = label();
      emit_to(fbs_loop(2, 0), next);
      emit_to(fbs_jump(0), starts[k+1]);
      place(next);
    end
    emit_to(fbs_jump(0), starts[starts.size()-1]);
  endfunction

  function void any_shot(fbs_shot_e kind);
    case (kind)
      SHOT_RESET: shot_reset();
      SHOT_PARITY: shot_parity();
      SHOT_MATCH: shot_match();
      SHOT_FEED: shot_feed();
      SHOT_RUS: shot_rus();
      SHOT_LOOPS: shot_loops();
      SHOT_CALL: shot_call();
      SHOT_WAIT: shot_wait();
      SHOT_INLAYER: shot_inlayer();
      SHOT_QUEUE: shot_queue();
      SHOT_STREAM: shot_stream();
      SHOT_BURST: shot_burst();
      SHOT_LONG: shot_long();
      SHOT_LOOSE: shot_loose();
      default: shot_reset();
    endcase
  endfunction

  function void make_sub_labels(int depth);
    for (int level = 1; level <= 4; level++) begin
      sub_label[level].delete();
      if (level <= depth) repeat (2) sub_label[level].push_back(label());
    end
  endfunction

  function void emit_subs(int depth);
    for (int level = 1; level <= depth; level++) begin
      for (int k = 0; k < sub_label[level].size(); k++) begin
        int qs[$], ss[$];
        place(sub_label[level][k]);
        foreach (slot_used[s]) slot_used[s] = 0;
        if (rng.chance(30)) plain_layer();
        measured_layer(rng.range(1, 3), qs, ss);
        conditional(ss[rng.range(0, ss.size()-1)]);
        if (level < depth && rng.chance(70)) call_sub(level + 1);
        if (rng.chance(40)) plain_layer();
        emit(fbs_ret());
      end
    end
  endfunction

  // a run's end: HALT, or a word that fails with a known cause
  function void emit_end(fbs_end_e kind, int overrun_label);
    int qs[$], ss[$];
    int q = rng.range(0, qubits - 1);
    int s = rng.range(0, FBS_SPARE_SLOT - 1);
    int tag;
    fbs_word_t word;
    if (kind >= END_OPEN_SLOT && kind <= END_OPEN_SHOT) begin
      qs.push_back(q);
      tag = new_tag(qs, 0);
      emit(fbs_layer(16'(tag), 16'(length()), 30'(rng.next()), 0));
      emit(fbs_pulse(body62(), 0));
      emit(fbs_measure(q, s));
    end
    case (kind)
      END_HALT: emit(fbs_halt());
      END_HALT_OPEN: begin
        int none[$];
        tag = new_tag(none, 0);
        emit(fbs_layer(16'(tag), 16'(length()), 30'(rng.next()), 0));
        repeat (rng.range(0, 2)) emit(fbs_pulse(body62(), 0));
        emit(fbs_halt());
      end
      END_RESERVED_OP: begin
        int ops[$] = '{0, 10, 11, 12, 13, 14, 15};
        emit(fbs_control(ops[rng.range(0, ops.size()-1)]));
      end
      END_RESERVED_MODE: begin
        word = fbs_branch_bit(s, 0, 0);
        word[MODE_MSB:MODE_LSB] = 2'd3;
        emit(word);
      end
      END_STRAY_BIT: begin
        logic [PAYLOAD_W-1:0] allowed;
        int bit_index;
        case (rng.range(
            0, 5
        ))
          0: begin
            word = fbs_measure(q, s);
            allowed = FIELDS_MEASURE;
          end
          1: begin
            word = fbs_jump(0);
            allowed = FIELDS_TARGET;
          end
          2: begin
            word = fbs_setcnt(1, 3);
            allowed = FIELDS_SETCNT;
          end
          3: begin
            word = fbs_branch_match(2, 0);
            allowed = FIELDS_BRANCH_MATCH;
          end
          4: begin
            word = fbs_wait();
            allowed = FIELDS_BASE;
          end
          default: begin
            word = fbs_branch_bit(s, 1, 0);
            allowed = FIELDS_BRANCH_BIT;
          end
        endcase
        do bit_index = rng.range(0, PAYLOAD_W - 1); while (allowed[bit_index]);
        word[bit_index] = 1'b1;
        emit(word);
      end
      END_CONTROL_LAST: begin
        word = rng.chance(50) ? fbs_wait() : fbs_setcnt(2, 1);
        word[WORD_LAST_BIT] = 1'b1;
        emit(word);
      end
      END_EMPTY_SLOT: emit(fbs_branch_bit(FBS_SPARE_SLOT, rng.range(0, 1), pc));
      END_OPEN_SLOT: emit(fbs_measure((q + 1) % qubits, s));
      END_OPEN_QUEUE:
      for (int k = 1; k <= QUEUE_DEPTH; k++) emit(fbs_measure(q, (s + k) % FBS_SPARE_SLOT));
      END_OPEN_BRANCH: emit(fbs_branch_bit(s, rng.range(0, 1), pc));
      END_OPEN_WAIT: emit(fbs_wait());
      END_OPEN_HALT: emit(fbs_halt());
      END_OPEN_SHOT: emit(fbs_shot(46'(rng.next()), 16'(rng.next()), 0));
      END_OVERFLOW: begin
        int next;
        repeat (STACK_DEPTH + 1) begin
          next = label();
          emit_to(fbs_call(0), next);
          place(next);
          if (rng.chance(50)) plain_layer();
        end
        emit(fbs_ret());
      end
      END_UNDERFLOW: emit(fbs_ret());
      END_OVERRUN: emit_to(fbs_jump(0), overrun_label);
      default: emit(fbs_halt());
    endcase
  endfunction

  // the last words of the memory: a layer that runs past word 2,047
  function void emit_overrun_tail(int id);
    int qs[$], ss[$];
    int keep = pc;
    qs.push_back(rng.range(0, qubits - 1));
    ss.push_back(rng.range(0, FBS_SPARE_SLOT - 1));
    pc = PROG_DEPTH - 4;
    place(id);
    emit(fbs_layer(16'(new_tag(qs, 0)), 16'(length()), 30'(rng.next()), 0));
    emit(fbs_measure(qs[0], ss[0]));
    emit(fbs_pulse(body62(), 0));
    emit(fbs_pulse(body62(), 0));
    pc = keep;
  endfunction

  function void start_image();
    image = new();
    label_addr.delete();
    next_tag   = 1;
    shots_made = 0;
    make_masks();
    pc = rng.range(0, 48);
  endfunction

  // one run: passes of a loop over shots, HALT at the end
  function fbs_image build_run(int passes, int shots_per_pass, fbs_end_e last);
    int top, pass_end, recover, tail;
    int starts[$];
    start_image();
    top = label();
    pass_end = label();
    recover = label();
    tail = label();
    make_sub_labels(sub_depth);

    image.entry_start.push_back(pc);
    shot_header();
    if (rng.chance(50)) plain_layer();
    emit(fbs_setcnt(0, passes - 1));
    place(top);
    shots_made = 0;
    pass_body(shots_per_pass, starts);
    image.entry_shots.push_back(1 + passes * shots_made);
    place(pass_end);
    emit_to(fbs_loop(0, 0), top);
    if (rng.chance(50)) plain_layer();
    if (last == END_OVERRUN) emit_overrun_tail(tail);
    emit_end(last, tail);
    image.entry_end.push_back(last);

    // recovery starts a new shot and goes on with the next template
    place(recover);
    image.entry_recover.push_back(pc);
    shot_header();
    if (rng.chance(60)) plain_layer();
    emit_resume(starts);

    emit_subs(sub_depth);
    resolve();
    return image;
  endfunction

  // several runs that share one body through a CALL and end in different ways
  function fbs_image build_ends(int passes, int shots_per_pass, fbs_end_e ends[$]);
    int body, top, tail, recover;
    int starts[$];
    int body_shots;
    start_image();
    body = label();
    top  = label();
    tail = label();
    make_sub_labels(sub_depth - 1);

    place(body);
    emit(fbs_setcnt(0, passes - 1));
    place(top);
    shots_made = 0;
    pass_body(shots_per_pass, starts);
    body_shots = passes * shots_made;
    emit_to(fbs_loop(0, 0), top);
    emit(fbs_ret());

    recover = pc;
    shot_header();
    emit(fbs_halt());

    foreach (ends[k]) begin
      if (ends[k] == END_OVERRUN && label_addr[tail] < 0) emit_overrun_tail(tail);
      image.entry_start.push_back(pc);
      image.entry_recover.push_back(recover);
      image.entry_end.push_back(ends[k]);
      image.entry_shots.push_back(1 + body_shots);
      shot_header();
      if (rng.chance(50)) plain_layer();
      emit_to(fbs_call(0), body);
      emit_end(ends[k], tail);
    end

    emit_subs(sub_depth - 1);
    resolve();
    return image;
  endfunction

endclass
