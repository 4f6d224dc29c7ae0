package mpc_ref_pkg;

  `include "mpc_params.vh"
  `include "mpc_regmap.vh"

  // cycles after an abort in which the intake may still take beats of the aborted shot
  localparam int ABORT_REACH = 8;

  // kept estimate: shortest previous layer that keeps generators, and the margin of the reach
  localparam int KEEP_LENGTH = 24;
  localparam int KEEP_SLACK = 24;

  typedef struct packed {
    logic [5:0]  channel;
    logic [7:0]  wave;
    logic [15:0] amp;
    logic [15:0] dur;
    logic [15:0] offset;
  } ref_pulse_t;

  typedef struct {
    longint      cycle;
    int          lane;
    logic [5:0]  channel;
    logic [7:0]  wave;
    logic [15:0] amp;
    logic [15:0] dur;
  } issue_t;

  typedef enum int {
    LAYER_OPEN,
    LAYER_CLOSED,
    LAYER_FORMAT,
    LAYER_FLUSHED,
    LAYER_CUT
  } layer_state_t;

  typedef enum int {
    FATE_NONE,
    FATE_FORMAT,
    FATE_FLUSH,
    FATE_BUDGET,
    FATE_TRIP
  } fate_t;

  typedef struct {
    logic [17:0] coef[4][64];
    logic [5:0]  shift[4];
    logic [15:0] bias_power[4][3];
    logic [15:0] lead;
  } settings_t;

  typedef struct {
    longint       cycle;
    int           desc;
    logic [15:0]  tag;
    logic [191:0] pulse;
    logic [191:0] bias;
    logic [191:0] kept;
    int           reach;
  } record_t;

  typedef struct {
    int               index;
    int               shot_seq;
    logic [15:0]      shot_id;
    logic [15:0]      tag;
    logic [15:0]      length;
    int               first;
    int               count;
    layer_state_t     state;
    longint           header_cycle;
    longint           close_cycle;
    logic [3:0][47:0] energy;
    logic [3:0][47:0] bias;
    logic [3:0][47:0] kept;
    int               reach;
    logic [3:0][47:0] charged;
    logic [63:0]      channels;
    int               settings;
    int               record;
    fate_t            fate;
    longint           fate_cycle;
    longint           admit_cycle;
    longint           discard_cycle;
    longint           start_cycle;
    longint           end_cycle;
    longint           stop_cycle;
  } ref_layer_t;

  typedef struct {
    logic [15:0] shot_id;
    logic [15:0] tag;
    longint      cycle;
    bit          layer_error;
    bit          optional;
  } ref_format_t;

  typedef struct {
    longint      cycle;
    fate_t       cause;
    int          layer;
    logic [15:0] shot_id;
    logic [15:0] tag;
  } ref_abort_t;

  // expected contents of one epoch between resets
  ref_pulse_t  pulses[$];
  ref_layer_t  layers[$];
  ref_format_t format_errors[$];
  ref_abort_t  aborts[$];
  string       mismatches[$];
  logic [47:0] lifetime[4];

  // shadow settings as written, and each commit of them
  logic [17:0] coef[4][64];
  logic [5:0]  shift[4];
  logic [15:0] bias_power[4][3];
  logic [15:0] lead;
  settings_t   committed[$];
  longint      committed_cycle[$];

  // records seen at the observation points, consumed by the layers that take descriptors
  record_t     records[$];
  int          record_next;

  // descriptors taken before this epoch, since the last reset
  int          desc_base = 0;

  // the last layer of the epoch before, which stays the previous layer when no reset came between
  bit          prior_valid = 1'b0;
  logic [63:0] prior_channels;
  logic [15:0] prior_length;
  longint      prior_cycle;

  // intake state
  bit          in_shot;
  bit          layer_open;
  bit          dropping;
  logic [15:0] shot_id;
  int          shot_seq;
  int          header_count;
  longint      flush_cycle;
  int          open_layer;
  logic [15:0] last_offset;
  int          offset_count;
  logic [16:0] channel_end[64];
  int          desc_layer[8];
  bit          aborted_seq[int];
  fate_t       aborted_cause[int];
  bit          abort_pending;
  longint      abort_deadline;

  function automatic logic [63:0] beat_pulse(input int channel, input int wave, input int amp,
                                             input int dur, input int offset);
    logic [63:0] beat;
    beat = '0;
    beat[63:62] = KIND_PULSE;
    beat[61:56] = channel[5:0];
    beat[55:48] = wave[7:0];
    beat[47:32] = amp[15:0];
    beat[31:16] = dur[15:0];
    beat[15:0] = offset[15:0];
    return beat;
  endfunction

  function automatic logic [63:0] beat_layer(input int tag, input int length);
    logic [63:0] beat;
    beat = '0;
    beat[63:62] = KIND_LAYER;
    beat[31:16] = tag[15:0];
    beat[15:0] = length[15:0];
    return beat;
  endfunction

  function automatic logic [63:0] beat_shot(input int id);
    logic [63:0] beat;
    beat = '0;
    beat[63:62] = KIND_SHOT;
    beat[15:0] = id[15:0];
    return beat;
  endfunction

  function automatic int class_of(input int channel);
    if (channel < CH_FLUX_FIRST) return CLASS_XY;
    if (channel < CH_RO_FIRST) return CLASS_FLUX;
    return CLASS_RO;
  endfunction

  // round half to even, written from the definition
  function automatic logic [127:0] rne(input logic [127:0] value, input int n);
    logic [127:0] quotient;
    logic [127:0] remainder;
    logic [127:0] half;
    if (n == 0) return value;
    quotient = value >> n;
    remainder = value - (quotient << n);
    half = 128'd1 << (n - 1);
    if (remainder > half || (remainder == half && quotient[0])) quotient = quotient + 1;
    return quotient;
  endfunction

  // round up
  function automatic logic [127:0] ceil_shift(input logic [127:0] value, input int n);
    logic [127:0] quotient;
    quotient = value >> n;
    if ((quotient << n) != value) quotient = quotient + 1;
    return quotient;
  endfunction

  function automatic logic [47:0] sat48(input logic [127:0] value);
    if (value > {80'd0, E_MAX}) return E_MAX;
    return value[47:0];
  endfunction

  function automatic logic [47:0] add48(input logic [47:0] a, input logic [47:0] b);
    return sat48({80'd0, a} + {80'd0, b});
  endfunction

  function automatic logic [47:0] pulse_energy(input int stage, input ref_pulse_t pulse,
                                               input int set);
    logic [127:0] magnitude;
    logic [127:0] product;
    magnitude = pulse.amp[15] ? 128'(17'h10000 - {1'b0, pulse.amp}) : 128'(pulse.amp);
    product = magnitude * magnitude * 128'(pulse.dur) *
        128'(committed[set].coef[stage][pulse.channel]);
    return sat48(rne(product, committed[set].shift[stage]));
  endfunction

  function automatic logic [47:0] layer_bias(input int stage, input ref_layer_t layer);
    int n_class[3];
    int n;
    logic [127:0] width;
    logic [127:0] span;
    logic [127:0] power;
    n_class = '{0, 0, 0};
    for (int c = 0; c < 64; c++) if (layer.channels[c]) n_class[class_of(c)]++;
    n = n_class[0] + n_class[1] + n_class[2];
    if (n == 0) return '0;
    width = 32 * ((n + 3) / 4) + 32;
    span = 128'(layer.length) + 128'(committed[layer.settings].lead) + width + 128'(10);
    power = 0;
    for (int k = 0; k < 3; k++)
      power += 128'(n_class[k]) * 128'(committed[layer.settings].bias_power[stage][k]);
    if (power == 0) return '0;
    return sat48(ceil_shift(power * span, BIAS_FRAC) + span / WINDOW + 2);
  endfunction

  function automatic logic [127:0] wake_window(input int count);
    return 128'(32 * ((count + 3) / 4) + 32);
  endfunction

  // channels and length of the layer closed before layer index, if any
  function automatic bit previous_layer(input int index, output logic [63:0] channels,
                                        output logic [15:0] length);
    channels = '0;
    length = '0;
    if (index > 0) begin
      channels = layers[index-1].channels;
      length = layers[index-1].length;
      return 1'b1;
    end
    if (!prior_valid) return 1'b0;
    channels = prior_channels;
    length = prior_length;
    return 1'b1;
  endfunction

  // generators per class that the previous layer also uses, and the others
  function automatic void kept_counts(input ref_layer_t layer, input int index,
                                      output int kept[3], output int fresh[3]);
    logic [63:0] earlier;
    logic [15:0] earlier_length;
    bit keeps;
    keeps = previous_layer(index, earlier, earlier_length) && earlier_length >= KEEP_LENGTH;
    kept = '{0, 0, 0};
    fresh = '{0, 0, 0};
    for (int c = 0; c < 64; c++) begin
      if (!layer.channels[c]) continue;
      if (keeps && earlier[c]) kept[class_of(c)]++;
      else fresh[class_of(c)]++;
    end
  endfunction

  function automatic int layer_reach(input ref_layer_t layer, input int index);
    int kept[3];
    int fresh[3];
    kept_counts(layer, index, kept, fresh);
    return int'(committed[layer.settings].lead) + int'(wake_window(fresh[0] + fresh[1] + fresh[2])) +
        KEEP_SLACK;
  endfunction

  function automatic logic [47:0] layer_kept(input int stage, input ref_layer_t layer,
                                             input int index);
    int kept[3];
    int fresh[3];
    logic [63:0] earlier;
    logic [15:0] earlier_length;
    logic [127:0] wake;
    logic [127:0] gap;
    logic [127:0] kept_span;
    logic [127:0] fresh_span;
    logic [127:0] kept_power;
    logic [127:0] fresh_power;
    if (layer.channels == '0) return '0;
    kept_counts(layer, index, kept, fresh);
    void'(previous_layer(index, earlier, earlier_length));
    wake = 128'(committed[layer.settings].lead) + wake_window(fresh[0] + fresh[1] + fresh[2]);
    gap = wake + KEEP_SLACK > 128'(earlier_length) ? wake + KEEP_SLACK - 128'(earlier_length) : 0;
    if (gap > wake) gap = wake;
    kept_span = 128'(layer.length) + 128'(10) + gap;
    fresh_span = 128'(layer.length) + wake + 128'(10);
    kept_power = 0;
    fresh_power = 0;
    for (int k = 0; k < 3; k++) begin
      kept_power += 128'(kept[k]) * 128'(committed[layer.settings].bias_power[stage][k]);
      fresh_power += 128'(fresh[k]) * 128'(committed[layer.settings].bias_power[stage][k]);
    end
    if (kept_power + fresh_power == 0) return '0;
    return sat48(ceil_shift(kept_power * kept_span + fresh_power * fresh_span, BIAS_FRAC) +
                 fresh_span / WINDOW + 2);
  endfunction

  // settings

  function automatic void commit_request(input longint cycle);
    settings_t set;
    set.coef = coef;
    set.shift = shift;
    set.bias_power = bias_power;
    set.lead = lead;
    committed.push_back(set);
    committed_cycle.push_back(cycle);
  endfunction

  function automatic void reset_settings();
    for (int s = 0; s < 4; s++) begin
      for (int c = 0; c < 64; c++) coef[s][c] = '0;
      for (int k = 0; k < 3; k++) bias_power[s][k] = '0;
      shift[s] = '0;
    end
    lead = RESET_LEAD;
    committed.delete();
    committed_cycle.delete();
    commit_request(-1);
    desc_base = 0;
    prior_valid = 1'b0;
  endfunction

  // a header takes the estimate group committed before it, because the intake holds every
  // beat outside a layer until the copy
  function automatic int settings_at(input longint cycle);
    int found;
    found = 0;
    foreach (committed_cycle[i]) if (committed_cycle[i] < cycle) found = i;
    return found;
  endfunction

  // shadow writes seen on the bus
  function automatic void bus_write(input logic [11:0] addr, input logic [31:0] data,
                                    input logic [3:0] strb, input longint cycle);
    logic [31:0] mask;
    logic [11:0] word;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    word = {addr[11:2], 2'b00};
    if (word >= ADDR_COEF_BASE) begin
      int index;
      index = int'(word - ADDR_COEF_BASE) / 4;
      coef[index/64][index%64] = 18'(({14'd0, coef[index/64][index%64]} & ~mask) | (data & mask));
    end else if (word == ADDR_SHIFT) begin
      for (int s = 0; s < 4; s++) if (strb[s]) shift[s] = data[8*s+:6];
    end else if (word == ADDR_LEAD) begin
      lead = 16'(({16'd0, lead} & ~mask) | (data & mask));
    end else if (word >= ADDR_STAGE_BASE && word < ADDR_STAGE_BASE + 4 * ADDR_STAGE_STRIDE) begin
      int stage;
      logic [6:0] offset;
      stage = int'(word - ADDR_STAGE_BASE) / int'(ADDR_STAGE_STRIDE);
      offset = 7'(word - ADDR_STAGE_BASE - ADDR_STAGE_STRIDE * stage);
      if (offset >= OFS_BIAS_XY && offset <= OFS_BIAS_RO) begin
        int k;
        k = int'(offset - OFS_BIAS_XY) / 4;
        bias_power[stage][k] = 16'(({16'd0, bias_power[stage][k]} & ~mask) | (data & mask));
      end
    end else if (word == ADDR_CTRL && strb[0] && data[CTRL_COMMIT]) begin
      commit_request(cycle);
    end
  endfunction

  // replay

  // a replay of the same epoch keeps the prior layer it had
  function automatic void reset_stream(input bit new_epoch = 1'b1);
    if (new_epoch && layers.size() > 0) begin
      prior_valid = 1'b1;
      prior_channels = layers[layers.size()-1].channels;
      prior_length = layers[layers.size()-1].length;
      prior_cycle = layers[layers.size()-1].header_cycle;
    end
    pulses.delete();
    layers.delete();
    format_errors.delete();
    aborts.delete();
    mismatches.delete();
    for (int s = 0; s < 4; s++) lifetime[s] = '0;
    in_shot = 1'b0;
    layer_open = 1'b0;
    dropping = 1'b0;
    shot_id = '0;
    shot_seq = 0;
    header_count = 0;
    open_layer = -1;
    flush_cycle = -1;
    foreach (desc_layer[d]) desc_layer[d] = -1;
    aborted_seq.delete();
    aborted_cause.delete();
    abort_pending = 1'b0;
    abort_deadline = -1;
    record_next = 0;
  endfunction

  function automatic void forget_prior_before(input longint reset_end);
    if (prior_valid && prior_cycle < reset_end) prior_valid = 1'b0;
  endfunction

  function automatic void mismatch(input string text);
    mismatches.push_back(text);
  endfunction

  function automatic void set_fate(input int layer, input fate_t fate, input longint cycle);
    if (layers[layer].fate != FATE_NONE) return;
    layers[layer].fate = fate;
    layers[layer].fate_cycle = cycle;
  endfunction

  function automatic void close_layer(input layer_state_t state, input longint cycle);
    ref_layer_t layer;
    layer = layers[open_layer];
    layer.state = state;
    layer.close_cycle = cycle;
    for (int s = 0; s < 4; s++) begin
      layer.bias[s] = layer_bias(s, layer);
      layer.kept[s] = layer_kept(s, layer, open_layer);
    end
    layer.reach = layer_reach(layer, open_layer);
    layers[open_layer] = layer;
    if (state == LAYER_FORMAT) set_fate(open_layer, FATE_FORMAT, cycle);
    layer_open = 1'b0;
    open_layer = -1;
  endfunction

  function automatic void format_error(input bit layer_error, input logic [15:0] tag,
                                       input longint cycle, input bit optional);
    ref_format_t item;
    item.shot_id = shot_id;
    item.tag = tag;
    item.cycle = cycle;
    item.layer_error = layer_error;
    item.optional = optional;
    format_errors.push_back(item);
  endfunction

  function automatic void open_new_layer(input logic [63:0] beat, input longint cycle);
    ref_layer_t layer;
    layer.index = header_count;
    layer.shot_seq = shot_seq;
    layer.shot_id = shot_id;
    layer.tag = beat[31:16];
    layer.length = beat[15:0];
    layer.first = pulses.size();
    layer.count = 0;
    layer.state = LAYER_OPEN;
    layer.header_cycle = cycle;
    layer.close_cycle = -1;
    layer.energy = '0;
    layer.bias = '0;
    layer.kept = '0;
    layer.reach = 0;
    layer.charged = '0;
    layer.channels = '0;
    layer.settings = settings_at(cycle);
    layer.record = -1;
    layer.fate = FATE_NONE;
    layer.fate_cycle = -1;
    layer.admit_cycle = -1;
    layer.discard_cycle = -1;
    layer.start_cycle = -1;
    layer.end_cycle = -1;
    layer.stop_cycle = -1;

    // each layer that takes a descriptor owns the next record
    if (record_next < records.size()) begin
      record_t item;
      item = records[record_next];
      if (item.tag !== layer.tag || item.cycle < cycle)
        mismatch($sformatf("record of tag %0d in cycle %0d, expected tag %0d opened in cycle %0d",
                           item.tag, item.cycle, layer.tag, cycle));
      else if (item.desc != (desc_base + header_count) % 8)
        mismatch($sformatf("record of tag %0d on descriptor %0d, expected %0d", item.tag,
                           item.desc, (desc_base + header_count) % 8));
      layer.record = record_next;
      record_next++;
    end

    layers.push_back(layer);
    open_layer = layers.size() - 1;
    desc_layer[(desc_base + header_count) % 8] = open_layer;
    layer_open = 1'b1;
    header_count++;
    last_offset = '0;
    offset_count = 0;
    for (int c = 0; c < 64; c++) channel_end[c] = '0;
    if (aborted_seq.exists(shot_seq)) set_fate(open_layer, aborted_cause[shot_seq], cycle);
  endfunction

  function automatic bit shot_header_good(input logic [63:0] beat, input bit last);
    return beat[61:16] == '0 && !last;
  endfunction

  function automatic void start_shot(input logic [63:0] beat);
    in_shot = 1'b1;
    shot_id = beat[15:0];
    shot_seq++;
    dropping = 1'b0;
    abort_pending = 1'b0;
  endfunction

  // the intake meets the abort of its shot: close the open layer and drop
  function automatic void intake_abort(input longint cycle);
    if (layer_open) close_layer(LAYER_CUT, cycle);
    dropping = 1'b1;
    abort_pending = 1'b0;
  endfunction

  // pulse rules against the open layer
  function automatic bit pulse_breaks_rule(input ref_layer_t layer, input ref_pulse_t pulse);
    if (layer.count >= MAX_PULSES) return 1'b1;
    if (layer.count > 0 && pulse.offset < last_offset) return 1'b1;
    if (layer.count > 0 && pulse.offset == last_offset && offset_count >= LANES) return 1'b1;
    if (pulse.dur == 0) return 1'b1;
    if ({1'b0, pulse.offset} + {1'b0, pulse.dur} > {1'b0, layer.length}) return 1'b1;
    if ({1'b0, pulse.offset} < channel_end[pulse.channel]) return 1'b1;
    return 1'b0;
  endfunction

  // A beat of the aborted shot that arrives while the abort travels to the intake, judged by
  // the records: a header took a descriptor when its record follows, and a pulse was written
  // while the energy of the cut layer's record is not yet reached. A malformed pulse is never
  // written, so the record cannot tell, and its format error is left optional.
  function automatic bit taken_after_abort(input logic [63:0] beat);
    logic [1:0] kind;
    kind = beat[63:62];
    if (layer_open && kind == KIND_PULSE) begin
      ref_layer_t layer;
      layer = layers[open_layer];
      if (layer.record < 0) return 1'b1;
      if (pulse_breaks_rule(layer, beat[61:0])) return 1'b1;
      return layer.energy != records[layer.record].pulse;
    end
    if (!layer_open && kind == KIND_LAYER && in_shot) begin
      if (record_next >= records.size()) return 1'b0;
      return records[record_next].tag === beat[31:16];
    end
    return 1'b1;
  endfunction

  // one accepted beat, in acceptance order
  function automatic void accept_beat(input logic [63:0] beat, input bit last,
                                      input longint cycle);
    logic [1:0]   kind;
    bit           error;
    bit           layer_error;
    logic [15:0]  error_tag;
    bit           close;
    layer_state_t close_state;
    bit           open;
    bit           new_shot;
    bit           racing;

    kind = beat[63:62];
    error = 1'b0;
    layer_error = 1'b0;
    error_tag = '0;
    close = 1'b0;
    close_state = LAYER_CLOSED;
    open = 1'b0;
    new_shot = 1'b0;

    if (cycle == flush_cycle) return;

    if (abort_pending && cycle > abort_deadline) intake_abort(cycle);
    racing = abort_pending;
    if (racing && !taken_after_abort(beat)) intake_abort(cycle);

    if (dropping) begin
      if (kind == KIND_SHOT && shot_header_good(beat, last)) start_shot(beat);
      return;
    end

    if (layer_open) begin
      ref_layer_t layer;
      ref_pulse_t pulse;
      layer = layers[open_layer];
      pulse = beat[61:0];
      error = kind != KIND_PULSE || pulse_breaks_rule(layer, pulse);
      if (error) begin
        layer_error = 1'b1;
        error_tag = layer.tag;
        close = 1'b1;
        close_state = LAYER_FORMAT;
        new_shot = kind == KIND_SHOT && shot_header_good(beat, last);
      end else begin
        if (layer.count > 0 && pulse.offset == last_offset) offset_count++;
        else offset_count = 1;
        last_offset = pulse.offset;
        channel_end[pulse.channel] = {1'b0, pulse.offset} + {1'b0, pulse.dur};
        pulses.push_back(pulse);
        for (int s = 0; s < 4; s++) begin
          logic [47:0] energy;
          energy = pulse_energy(s, pulse, layer.settings);
          lifetime[s] = add48(lifetime[s], energy);
          layer.energy[s] = add48(layer.energy[s], energy);
        end
        layer.count++;
        layer.channels[pulse.channel] = 1'b1;
        layers[open_layer] = layer;
        close = last;
      end
    end else begin
      case (kind)
        KIND_SHOT: begin
          new_shot = shot_header_good(beat, last);
          error = !new_shot;
        end
        KIND_LAYER: begin
          if (!in_shot) begin
            error = 1'b1;
          end else begin
            open = 1'b1;
            if (beat[61:32] != '0 || beat[15:0] == 16'd0) begin
              error = 1'b1;
              layer_error = 1'b1;
              error_tag = beat[31:16];
              close = 1'b1;
              close_state = LAYER_FORMAT;
            end else begin
              close = last;
            end
          end
        end
        default: error = 1'b1;
      endcase
    end

    if (open) open_new_layer(beat, cycle);
    if (error) format_error(layer_error, error_tag, cycle, racing);
    if (close) close_layer(close_state, cycle);
    if (new_shot) start_shot(beat);
    else if (error) dropping = 1'b1;
  endfunction

  // CTRL.FLUSH acting in this cycle, which drops every beat accepted in it
  function automatic void flush(input longint cycle);
    if (layer_open) close_layer(LAYER_FLUSHED, cycle);
    foreach (layers[i]) if (layers[i].start_cycle < 0) set_fate(i, FATE_FLUSH, cycle);
    dropping = 1'b1;
    abort_pending = 1'b0;
    flush_cycle = cycle;
  endfunction

  // abort of the shot of a layer: that layer (or, for a trip, the layers after the stopped
  // one) and every later layer of the shot, queued or still to arrive
  function automatic void abort_shot(input int layer, input fate_t cause, input longint cycle,
                                    input int reach = ABORT_REACH);
    ref_abort_t item;
    int seq;
    seq = layers[layer].shot_seq;
    item.cycle = cycle;
    item.cause = cause;
    item.layer = layer;
    item.shot_id = layers[layer].shot_id;
    item.tag = layers[layer].tag;
    aborts.push_back(item);
    aborted_seq[seq] = 1'b1;
    aborted_cause[seq] = cause;
    for (int i = layer; i < layers.size(); i++) begin
      if (layers[i].shot_seq == seq && (cause == FATE_BUDGET || i > layer))
        set_fate(i, cause, cycle);
    end
    if (in_shot && shot_seq == seq && !dropping) begin
      abort_pending = 1'b1;
      abort_deadline = cycle + reach;
    end
  endfunction

  // the layer held by a descriptor now
  function automatic int layer_on(input int desc);
    return desc_layer[desc];
  endfunction

  function automatic ref_pulse_t layer_pulse(input int layer, input int i);
    return pulses[layers[layer].first+i];
  endfunction

  // lane of every pulse of a layer: stream order among pulses of one offset
  function automatic int pulse_lane(input int layer, input int i);
    int lane;
    lane = 0;
    for (int j = i - 1; j >= 0; j--) begin
      if (layer_pulse(layer, j).offset != layer_pulse(layer, i).offset) break;
      lane++;
    end
    return lane;
  endfunction

  // The charge rule read from the previous layer in one cycle, bit 1 for GK and bit 0 for G. A
  // discard of that layer whose bit has not shown yet allows both, because the testbench dates
  // the cause and the bit but cannot see when admission takes the discard in between. A previous
  // layer of an earlier epoch has ended.
  function automatic logic [1:0] charge_options(input int index, input longint cycle);
    ref_layer_t earlier;
    longint discard_seen;
    bit may_keep;
    if (index == 0) return 2'b01;
    earlier = layers[index-1];
    if (earlier.admit_cycle < 0 || earlier.admit_cycle > cycle) return 2'b01;
    discard_seen = earlier.discard_cycle;
    if (discard_seen >= 0 && discard_seen <= cycle) return 2'b01;
    if (earlier.start_cycle < 0 || earlier.start_cycle > cycle) may_keep = 1'b1;
    else if (earlier.end_cycle >= 0 && earlier.end_cycle < cycle) may_keep = 1'b0;
    else may_keep = earlier.start_cycle + longint'(earlier.length) - cycle >=
        longint'(layers[index].reach);
    if (earlier.fate != FATE_NONE && earlier.fate_cycle <= cycle) return may_keep ? 2'b11 : 2'b01;
    return may_keep ? 2'b10 : 2'b01;
  endfunction

  // a layer that is neither discarded nor malformed must play
  function automatic bit layer_plays(input int layer);
    return layers[layer].state == LAYER_CLOSED && layers[layer].fate == FATE_NONE;
  endfunction

endpackage
