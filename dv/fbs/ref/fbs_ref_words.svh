// splitmix64, so that every stream of choices follows from the test seed alone
class fbs_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h2545_F491_4F6C_DD1D;
  endfunction

  function longint unsigned next();
    longint unsigned z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(next() % longint'(high - low + 1));
  endfunction

  function bit chance(int percent);
    return int'(next() % 100) < percent;
  endfunction

  function bit permille(int count);
    return int'(next() % 1000) < count;
  endfunction
endclass

// a beat or record as taken at a port
typedef struct {
  logic [63:0] data;
  bit          last;
  longint      cycle;
} fbs_seen_t;

// stream words
function automatic fbs_word_t fbs_pulse(input logic [61:0] body, input bit last);
  return {last, KIND_PULSE, body};
endfunction

function automatic fbs_word_t fbs_layer(input logic [15:0] tag, input logic [15:0] length,
                                        input logic [29:0] body, input bit last);
  return {last, KIND_LAYER, body, tag, length};
endfunction

function automatic fbs_word_t fbs_shot(input logic [45:0] body, input logic [15:0] id,
                                       input bit last);
  return {last, KIND_SHOT, body, id};
endfunction

// control words
function automatic fbs_word_t fbs_control(input int op);
  fbs_word_t word = '0;
  word[KIND_MSB:KIND_LSB] = KIND_CONTROL;
  word[OP_MSB:OP_LSB] = OP_W'(op);
  return word;
endfunction

function automatic fbs_word_t fbs_measure(input int qubit, input int slot);
  fbs_word_t word = fbs_control(OP_MEASURE);
  word[SLOT_MSB:SLOT_LSB]   = SLOT_W'(slot);
  word[QUBIT_MSB:QUBIT_LSB] = QUBIT_W'(qubit);
  return word;
endfunction

function automatic fbs_word_t fbs_branch_bit(input int slot, input bit value, input int target);
  fbs_word_t word = fbs_control(OP_BRANCH);
  word[MODE_MSB:MODE_LSB] = MODE_BIT;
  word[VALUE_BIT] = value;
  word[SLOT_MSB:SLOT_LSB] = SLOT_W'(slot);
  word[TARGET_MSB:TARGET_LSB] = PROG_ADDR_W'(target);
  return word;
endfunction

function automatic fbs_word_t fbs_branch_parity(input int mask, input bit value, input int target);
  fbs_word_t word = fbs_control(OP_BRANCH);
  word[MODE_MSB:MODE_LSB] = MODE_PARITY;
  word[VALUE_BIT] = value;
  word[MASK_SEL_MSB:MASK_SEL_LSB] = MASK_SEL_W'(mask);
  word[TARGET_MSB:TARGET_LSB] = PROG_ADDR_W'(target);
  return word;
endfunction

function automatic fbs_word_t fbs_branch_match(input int mask, input int target);
  fbs_word_t word = fbs_control(OP_BRANCH);
  word[MODE_MSB:MODE_LSB] = MODE_MATCH;
  word[MASK_SEL_MSB:MASK_SEL_LSB] = MASK_SEL_W'(mask);
  word[TARGET_MSB:TARGET_LSB] = PROG_ADDR_W'(target);
  return word;
endfunction

function automatic fbs_word_t fbs_jump(input int target);
  fbs_word_t word = fbs_control(OP_JUMP);
  word[TARGET_MSB:TARGET_LSB] = PROG_ADDR_W'(target);
  return word;
endfunction

function automatic fbs_word_t fbs_call(input int target);
  fbs_word_t word = fbs_control(OP_CALL);
  word[TARGET_MSB:TARGET_LSB] = PROG_ADDR_W'(target);
  return word;
endfunction

function automatic fbs_word_t fbs_ret();
  return fbs_control(OP_RET);
endfunction

function automatic fbs_word_t fbs_setcnt(input int counter, input int count);
  fbs_word_t word = fbs_control(OP_SETCNT);
  word[COUNTER_MSB:COUNTER_LSB] = 2'(counter);
  word[COUNT_MSB:COUNT_LSB] = LOOP_CNT_W'(count);
  return word;
endfunction

function automatic fbs_word_t fbs_loop(input int counter, input int target);
  fbs_word_t word = fbs_control(OP_LOOP);
  word[COUNTER_MSB:COUNTER_LSB] = 2'(counter);
  word[TARGET_MSB:TARGET_LSB]   = PROG_ADDR_W'(target);
  return word;
endfunction

function automatic fbs_word_t fbs_wait();
  return fbs_control(OP_WAIT);
endfunction

function automatic fbs_word_t fbs_halt();
  return fbs_control(OP_HALT);
endfunction

function automatic bit fbs_is_target_word(input fbs_word_t word);
  logic [OP_W-1:0] op = word[OP_MSB:OP_LSB];
  return word[KIND_MSB:KIND_LSB] == KIND_CONTROL &&
      (op == OP_BRANCH || op == OP_JUMP || op == OP_CALL || op == OP_LOOP);
endfunction

// state = W_I * I + W_Q * Q > THRESHOLD, at full width
function automatic bit fbs_discriminate(input logic [15:0] weight_i, input logic [15:0] weight_q,
                                        input logic [31:0] threshold, input logic [15:0] i,
                                        input logic [15:0] q);
  longint product;
  product = longint'($signed(weight_i)) * longint'($signed(i)) +
      longint'($signed(weight_q)) * longint'($signed(q));
  return product > longint'($signed(threshold));
endfunction

function automatic logic [63:0] fbs_record(input bit lost, input bit cancelled, input bit state,
                                           input int qubit, input int slot, input logic [15:0] shot,
                                           input logic [15:0] i, input logic [15:0] q);
  logic [63:0] record = '0;
  record[REC_LOST_BIT] = lost;
  record[REC_CANCELLED_BIT] = cancelled;
  record[REC_STATE_BIT] = state;
  record[REC_QUBIT_MSB:REC_QUBIT_LSB] = QUBIT_W'(qubit);
  record[REC_SLOT_MSB:REC_SLOT_LSB] = SLOT_W'(slot);
  record[REC_SHOT_MSB:REC_SHOT_LSB] = shot;
  record[REC_I_MSB:REC_I_LSB] = i;
  record[REC_Q_MSB:REC_Q_LSB] = q;
  return record;
endfunction

function automatic string fbs_record_text(input logic [63:0] record);
  return $sformatf(
      "%016h (lost %0d cancelled %0d state %0d qubit %0d slot %0d shot %0d)",
      record,
      record[REC_LOST_BIT],
      record[REC_CANCELLED_BIT],
      record[REC_STATE_BIT],
      record[REC_QUBIT_MSB:REC_QUBIT_LSB],
      record[REC_SLOT_MSB:REC_SLOT_LSB],
      record[REC_SHOT_MSB:REC_SHOT_LSB]
  );
endfunction

function automatic string fbs_disasm(input fbs_word_t word);
  logic [OP_W-1:0] op = word[OP_MSB:OP_LSB];
  string text;
  case (word[KIND_MSB:KIND_LSB])
    KIND_PULSE: text = "pulse";
    KIND_LAYER: text = $sformatf("layer tag %0d length %0d", word[31:16], word[15:0]);
    KIND_SHOT: text = "shot";
    default:
    case (op)
      OP_MEASURE:
      text = $sformatf("MEASURE q%0d s%0d", word[QUBIT_MSB:QUBIT_LSB], word[SLOT_MSB:SLOT_LSB]);
      OP_BRANCH:
      text = $sformatf(
          "BRANCH mode %0d v%0d s%0d m%0d -> %0d",
          word[MODE_MSB:MODE_LSB],
          word[VALUE_BIT],
          word[SLOT_MSB:SLOT_LSB],
          word[MASK_SEL_MSB:MASK_SEL_LSB],
          word[TARGET_MSB:TARGET_LSB]
      );
      OP_JUMP: text = $sformatf("JUMP %0d", word[TARGET_MSB:TARGET_LSB]);
      OP_CALL: text = $sformatf("CALL %0d", word[TARGET_MSB:TARGET_LSB]);
      OP_RET: text = "RET";
      OP_SETCNT:
      text = $sformatf("SETCNT c%0d %0d", word[COUNTER_MSB:COUNTER_LSB], word[COUNT_MSB:COUNT_LSB]);
      OP_LOOP:
      text =
          $sformatf("LOOP c%0d -> %0d", word[COUNTER_MSB:COUNTER_LSB], word[TARGET_MSB:TARGET_LSB]);
      OP_WAIT: text = "WAIT";
      OP_HALT: text = "HALT";
      default: text = $sformatf("reserved op %0d", op);
    endcase
  endcase
  return {text, word[WORD_LAST_BIT] ? " LAST" : ""};
endfunction
