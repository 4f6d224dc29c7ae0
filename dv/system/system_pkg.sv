package system_pkg;

  `include "mpc_fbs_params.vh"
  `include "mpc_fbs_regmap.vh"

  // channel plan of the system
  localparam int NUM_XY = 32;
  localparam int RO_FIRST = 56;
  localparam int NUM_RO = 8;
  localparam int QUBITS_PER_RO = 4;

  // waveform ids that the qubit model knows
  localparam int WAVE_IDLE = 0;
  localparam int WAVE_FLIP = 1;
  localparam int WAVE_RANDOM = 2;
  localparam int WAVE_RUS = 3;
  localparam int WAVE_READ = 8;

  function automatic int readout_channel(input int qubit);
    return RO_FIRST + qubit / QUBITS_PER_RO;
  endfunction

  // stream words
  function automatic logic [64:0] word_pulse(input int channel, input int wave, input int amp,
                                             input int dur, input int offset, input bit last = 0);
    logic [63:0] payload;
    payload = {2'd0, 6'(channel), 8'(wave), 16'(amp), 16'(dur), 16'(offset)};
    return {last, payload};
  endfunction

  function automatic logic [64:0] word_layer(input int tag, input int length, input bit last = 0);
    return {last, 2'd1, 30'd0, 16'(tag), 16'(length)};
  endfunction

  function automatic logic [64:0] word_shot();
    return {1'b0, 2'd2, 62'd0};
  endfunction

  // control words, as the software header builds them
  function automatic logic [64:0] word_control(input logic [3:0] opcode);
    return {1'b0, 2'd3, opcode, 58'd0};
  endfunction

  function automatic logic [64:0] word_measure(input int qubit, input int slot);
    logic [64:0] w;
    w = word_control(OP_MEASURE);
    w[SLOT_MSB:SLOT_LSB] = 6'(slot);
    w[QUBIT_MSB:QUBIT_LSB] = 5'(qubit);
    return w;
  endfunction

  function automatic logic [64:0] word_branch_bit(input int slot, input bit value,
                                                  input int target);
    logic [64:0] w;
    w = word_control(OP_BRANCH);
    w[MODE_MSB:MODE_LSB] = MODE_BIT;
    w[VALUE_BIT] = value;
    w[SLOT_MSB:SLOT_LSB] = 6'(slot);
    w[TARGET_MSB:TARGET_LSB] = 11'(target);
    return w;
  endfunction

  function automatic logic [64:0] word_branch_parity(input int mask, input bit value,
                                                     input int target);
    logic [64:0] w;
    w = word_control(OP_BRANCH);
    w[MODE_MSB:MODE_LSB] = MODE_PARITY;
    w[VALUE_BIT] = value;
    w[MASK_SEL_MSB:MASK_SEL_LSB] = 3'(mask);
    w[TARGET_MSB:TARGET_LSB] = 11'(target);
    return w;
  endfunction

  function automatic logic [64:0] word_branch_match(input int mask, input int target);
    logic [64:0] w;
    w = word_control(OP_BRANCH);
    w[MODE_MSB:MODE_LSB] = MODE_MATCH;
    w[MASK_SEL_MSB:MASK_SEL_LSB] = 3'(mask);
    w[TARGET_MSB:TARGET_LSB] = 11'(target);
    return w;
  endfunction

  function automatic logic [64:0] word_target(input logic [3:0] opcode, input int target);
    logic [64:0] w;
    w = word_control(opcode);
    w[TARGET_MSB:TARGET_LSB] = 11'(target);
    return w;
  endfunction

  function automatic logic [64:0] word_setcnt(input int counter, input int count);
    logic [64:0] w;
    w = word_control(OP_SETCNT);
    w[COUNTER_MSB:COUNTER_LSB] = 2'(counter);
    w[COUNT_MSB:COUNT_LSB] = 24'(count);
    return w;
  endfunction

  function automatic logic [64:0] word_loop(input int counter, input int target);
    logic [64:0] w;
    w = word_target(OP_LOOP, target);
    w[COUNTER_MSB:COUNTER_LSB] = 2'(counter);
    return w;
  endfunction

  // discriminator of the specification, exact at 64 bits
  function automatic bit discriminate(input logic [63:0] cal, input logic [15:0] i,
                                      input logic [15:0] q);
    longint product;
    longint threshold;
    product = longint'($signed(cal[CAL_WI_LSB+:16])) * longint'($signed(i)) +
        longint'($signed(cal[CAL_WQ_LSB+:16])) * longint'($signed(q));
    threshold = longint'($signed(cal[CAL_THR_LSB+:32]));
    return product > threshold;
  endfunction

  // one layer header seen on the schedule stream, with its pulses and its fate in Monywa-PCC
  class layer_record;
    int            index;
    int            shot;
    int            tag;
    int            length;
    logic   [63:0] pulses       [$];
    longint        accept_cycle;
    int            desc              = -1;
    longint        record_cycle      = -1;
    longint        admit_cycle       = -1;
    longint        start             = -1;
    longint        finish            = -1;
    int            next_pulse        = 0;
    bit            cancelled         = 1'b0;
    bit            stopped           = 1'b0;
    bit            discarded         = 1'b0;

    function new(input int index, input int shot, input int tag, input int length,
                 input longint accept_cycle);
      this.index = index;
      this.shot = shot;
      this.tag = tag;
      this.length = length;
      this.accept_cycle = accept_cycle;
    endfunction

    function automatic longint pulse_cycle(input int n);
      return start + longint'(pulses[n][15:0]);
    endfunction
  endclass

  // latency figures, worst and median
  function automatic string latency_line(input string name, input int samples[$]);
    int sorted[$];
    if (samples.size() == 0) return $sformatf("latency %s worst - typical - samples 0", name);
    sorted = samples;
    sorted.sort();
    return $sformatf(
        "latency %s worst %0d typical %0d samples %0d",
        name,
        sorted[$],
        sorted[sorted.size()/2],
        sorted.size()
    );
  endfunction

endpackage
