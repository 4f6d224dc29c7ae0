module tb_estimator;

  `include "mpc_params.vh"

  localparam STAGE_E_W = NUM_STAGES * E_W;
  localparam COEF_TABLE_W = NUM_STAGES * NUM_CH * COEF_W;
  localparam BIAS_TABLE_W = NUM_STAGES * NUM_CLASS * BIAS_W;
  localparam REACH_W = LEAD_W + 1;
  localparam int COEF_MAX = (1 << COEF_W) - 1;
  localparam int SHIFT_MAX = (1 << SHIFT_W) - 1;
  localparam int AMP_MIN = -32768;
  localparam int AMP_MAX = 32767;
  localparam int DUR_MAX = 65535;
  localparam int WIDE_MAX = 65535;
  localparam longint AWAKE_MARGIN = 10;
  localparam longint KEEP_LENGTH_MIN = 24;
  localparam longint REACH_MARGIN = 24;
  localparam int IDLE_TIMEOUT = 64;
  localparam longint WATCHDOG_CYCLES = 20_000_000;
  localparam int MAX_REPORTS = 20;

  typedef struct {
    logic [DESC_W-1:0] desc;
    logic [STAGE_E_W-1:0] pulse;
    logic [STAGE_E_W-1:0] bias;
    logic [STAGE_E_W-1:0] kept;
    longint reach;
    bit kept_none;
    logic [SEQ_W-1:0] seq;
    logic [TAG_W-1:0] tag;
    logic [SHOT_W-1:0] shot;
    logic discard;
  } record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic int_est_valid = 1'b0;
  logic int_est_close = 1'b0;
  logic [DESC_W-1:0] int_est_desc = '0;
  logic [CH_W-1:0] int_est_channel = '0;
  logic [AMP_W-1:0] int_est_amp = '0;
  logic [DUR_W-1:0] int_est_dur = '0;
  logic [LEN_W-1:0] int_est_length = '0;
  logic [CNT_W-1:0] int_est_count_xy = '0;
  logic [CNT_W-1:0] int_est_count_flux = '0;
  logic [CNT_W-1:0] int_est_count_ro = '0;
  logic [CNT_W-1:0] int_est_keep_xy = '0;
  logic [CNT_W-1:0] int_est_keep_flux = '0;
  logic [CNT_W-1:0] int_est_keep_ro = '0;
  logic [LEN_W-1:0] int_est_prev_length = '0;
  logic [SEQ_W-1:0] int_est_seq = '0;
  logic [TAG_W-1:0] int_est_tag = '0;
  logic [SHOT_W-1:0] int_est_shot = '0;
  logic int_est_discard = 1'b0;
  logic [COEF_TABLE_W-1:0] reg_coef = '0;
  logic [NUM_STAGES*SHIFT_W-1:0] reg_shift = '0;
  logic [BIAS_TABLE_W-1:0] reg_bias = '0;
  logic [LEAD_W-1:0] reg_lead = '0;

  wire est_rec_valid;
  wire [DESC_W-1:0] est_rec_desc;
  wire [STAGE_E_W-1:0] est_rec_pulse;
  wire [STAGE_E_W-1:0] est_rec_bias;
  wire [STAGE_E_W-1:0] est_rec_kept;
  wire [REACH_W-1:0] est_rec_reach;
  wire [SEQ_W-1:0] est_rec_seq;
  wire [TAG_W-1:0] est_rec_tag;
  wire [SHOT_W-1:0] est_rec_shot;
  wire est_rec_discard;
  wire est_idle;
  wire [STAGE_E_W-1:0] est_lifetime;

  mpc_estimator dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .int_est_valid      (int_est_valid),
      .int_est_close      (int_est_close),
      .int_est_desc       (int_est_desc),
      .int_est_channel    (int_est_channel),
      .int_est_amp        (int_est_amp),
      .int_est_dur        (int_est_dur),
      .int_est_length     (int_est_length),
      .int_est_count_xy   (int_est_count_xy),
      .int_est_count_flux (int_est_count_flux),
      .int_est_count_ro   (int_est_count_ro),
      .int_est_keep_xy    (int_est_keep_xy),
      .int_est_keep_flux  (int_est_keep_flux),
      .int_est_keep_ro    (int_est_keep_ro),
      .int_est_prev_length(int_est_prev_length),
      .int_est_seq        (int_est_seq),
      .int_est_tag        (int_est_tag),
      .int_est_shot       (int_est_shot),
      .int_est_discard    (int_est_discard),
      .reg_coef           (reg_coef),
      .reg_shift          (reg_shift),
      .reg_bias           (reg_bias),
      .reg_lead           (reg_lead),
      .est_rec_valid      (est_rec_valid),
      .est_rec_desc       (est_rec_desc),
      .est_rec_pulse      (est_rec_pulse),
      .est_rec_bias       (est_rec_bias),
      .est_rec_kept       (est_rec_kept),
      .est_rec_reach      (est_rec_reach),
      .est_rec_seq        (est_rec_seq),
      .est_rec_tag        (est_rec_tag),
      .est_rec_shot       (est_rec_shot),
      .est_rec_discard    (est_rec_discard),
      .est_idle           (est_idle),
      .est_lifetime       (est_lifetime)
  );

  always #1 clk = ~clk;

  // active parameters as the model sees them
  int unsigned coef[NUM_STAGES][NUM_CH];
  int unsigned shift[NUM_STAGES];
  int unsigned bias[NUM_STAGES][NUM_CLASS];
  int unsigned lead;

  // model state
  logic [E_W-1:0] layer_energy[NUM_STAGES];
  logic [E_W-1:0] lifetime[NUM_STAGES];
  logic [127:0] layer_exact[NUM_STAGES];
  bit layer_saturated[NUM_STAGES];
  int layer_pulses;
  longint records_sent;
  longint kept_records;
  longint kept_below;
  logic [DESC_W-1:0] next_desc;
  record_t expected[$];
  longint close_cycles[$];

  // rounding statistics
  longint pulses_sent;
  longint energies_rounded;
  real error_sum;
  real error_max;
  longint ties;
  longint ties_even;
  longint ties_odd;
  real tie_error_sum;
  longint layers_measured;
  real layer_error_max;
  real layer_error_sum;

  int errors;
  int gap_percent;
  longint cycle;
  int latency = -1;
  string test_name;

  task automatic fail(input string message);
    errors++;
    if (errors <= MAX_REPORTS) $error("%s", message);
  endtask

  // arithmetic from the definitions
  function automatic logic [127:0] rne(input logic [127:0] value, input int unsigned places);
    logic [127:0] quotient;
    logic [127:0] remainder;
    logic [127:0] half;
    if (places == 0) return value;
    quotient = value >> places;
    remainder = value - (quotient << places);
    half = 128'd1 << (places - 1);
    if (remainder > half || (remainder == half && quotient[0])) quotient = quotient + 1;
    return quotient;
  endfunction

  function automatic logic [127:0] ceil_shift(input logic [127:0] value, input int unsigned places);
    logic [127:0] quotient = value >> places;
    if ((quotient << places) != value) quotient = quotient + 1;
    return quotient;
  endfunction

  function automatic logic [E_W-1:0] limit(input logic [127:0] value);
    return (value > 128'(E_MAX)) ? E_MAX : value[E_W-1:0];
  endfunction

  function automatic logic [E_W-1:0] sat_add(input logic [E_W-1:0] a, input logic [E_W-1:0] b);
    return limit(128'(a) + 128'(b));
  endfunction

  function automatic real to_real(input logic [63:0] value);
    return real'(value[63:32]) * 4294967296.0 + real'(value[31:0]);
  endfunction

  function automatic logic [127:0] exact_energy(input int stage, input int channel, input int amp,
                                                input int unsigned dur);
    longint magnitude = (amp < 0) ? -longint'(amp) : longint'(amp);
    return 128'(magnitude) * 128'(magnitude) * 128'(dur) * 128'(coef[stage][channel]);
  endfunction

  function automatic logic [E_W-1:0] bias_estimate(input int stage, input int length,
                                                   input int count_xy, input int count_flux,
                                                   input int count_ro);
    longint n = longint'(count_xy) + longint'(count_flux) + longint'(count_ro);
    longint window = 32 * ((n + 3) / 4) + 32;
    longint awake = longint'(length) + longint'(lead) + window + AWAKE_MARGIN;
    longint power = longint'(count_xy) * bias[stage][CLASS_XY] +
        longint'(count_flux) * bias[stage][CLASS_FLUX] + longint'(count_ro) * bias[stage][CLASS_RO];
    if (n == 0 || power == 0) return '0;
    return limit(ceil_shift(128'(power) * 128'(awake), BIAS_FRAC) + 128'(awake / 64) + 128'd2);
  endfunction

  // kept channels count only behind a previous layer of at least 24 cycles
  function automatic longint kept_count(input int keep, input int prev_length);
    return (longint'(prev_length) < KEEP_LENGTH_MIN) ? 0 : longint'(keep);
  endfunction

  function automatic longint wake_window(input int counts[3], input int keeps[3],
                                         input int prev_length);
    longint m = 0;
    for (int c = 0; c < 3; c++) m += longint'(counts[c]) - kept_count(keeps[c], prev_length);
    return 32 * ((m + 3) / 4) + 32;
  endfunction

  function automatic longint reach_of(input int counts[3], input int keeps[3],
                                      input int prev_length);
    return longint'(lead) + wake_window(counts, keeps, prev_length) + REACH_MARGIN;
  endfunction

  function automatic logic [E_W-1:0] kept_estimate(input int stage, input int length,
                                                   input int counts[3], input int keeps[3],
                                                   input int prev_length);
    longint v = wake_window(counts, keeps, prev_length);
    longint awake_woken = longint'(length) + longint'(lead) + v + AWAKE_MARGIN;
    longint gap = longint'(lead) + v + REACH_MARGIN - longint'(prev_length);
    longint awake_kept;
    longint power = 0;
    longint power_kept = 0;
    longint power_woken = 0;
    if (gap < 0) gap = 0;
    if (gap > longint'(lead) + v) gap = longint'(lead) + v;
    awake_kept = longint'(length) + AWAKE_MARGIN + gap;
    for (int c = 0; c < 3; c++) begin
      longint k = kept_count(keeps[c], prev_length);
      power += longint'(counts[c]) * bias[stage][c];
      power_kept += k * bias[stage][c];
      power_woken += (longint'(counts[c]) - k) * bias[stage][c];
    end
    if (power == 0) return '0;
    return limit(
        ceil_shift(
            128'(power_kept) * 128'(awake_kept) + 128'(power_woken) * 128'(awake_woken),
            BIAS_FRAC) + 128'(awake_woken / 64) + 128'd2
    );
  endfunction

  // parameters go to the unit only while it is idle
  task automatic load_params();
    @(negedge clk);
    if (!est_idle) fail("parameters changed while tokens were in flight");
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      for (int channel = 0; channel < NUM_CH; channel++) begin
        reg_coef[(stage*NUM_CH+channel)*COEF_W+:COEF_W] = COEF_W'(coef[stage][channel]);
      end
      reg_shift[stage*SHIFT_W+:SHIFT_W] = SHIFT_W'(shift[stage]);
      for (int class_index = 0; class_index < NUM_CLASS; class_index++) begin
        reg_bias[(stage*NUM_CLASS+class_index)*BIAS_W+:BIAS_W] = BIAS_W'(bias[stage][class_index]);
      end
    end
    reg_lead = LEAD_W'(lead);
  endtask

  task automatic measure_pulse(input int stage, input logic [127:0] exact,
                               input logic [E_W-1:0] energy);
    logic [127:0] quotient = exact >> shift[stage];
    logic [127:0] remainder = exact - (quotient << shift[stage]);
    real error;
    if (rne(exact, shift[stage]) > 128'(E_MAX)) return;
    error = real'(longint'(energy) - longint'(quotient[E_W:0])) -
        to_real(remainder[63:0]) / (2.0 ** shift[stage]);
    energies_rounded++;
    error_sum += error;
    if (error > error_max) error_max = error;
    if (-error > error_max) error_max = -error;
    if (error > 0.5 || error < -0.5) begin
      fail($sformatf("stage %0d rounding error %f exceeds half an LSB", stage, error));
    end
    if (shift[stage] > 0 && remainder == (128'd1 << (shift[stage] - 1))) begin
      ties++;
      tie_error_sum += error;
      if (quotient[0]) ties_odd++;
      else ties_even++;
    end
  endtask

  task automatic measure_layer();
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      logic [127:0] whole;
      logic [127:0] fraction;
      real error;
      if (layer_saturated[stage] || layer_pulses == 0) continue;
      whole = layer_exact[stage] >> shift[stage];
      fraction = layer_exact[stage] - (whole << shift[stage]);
      error = real'(longint'(layer_energy[stage]) - longint'(whole[E_W+8:0])) -
          to_real(fraction[63:0]) / (2.0 ** shift[stage]);
      layers_measured++;
      layer_error_sum += error;
      if (error > 0.5 * layer_pulses || error < -0.5 * layer_pulses) begin
        fail($sformatf("stage %0d layer error %f over %0d pulses", stage, error, layer_pulses));
      end
      if (error / layer_pulses > layer_error_max) layer_error_max = error / layer_pulses;
      if (-error / layer_pulses > layer_error_max) layer_error_max = -error / layer_pulses;
    end
  endtask

  task automatic gap();
    if (gap_percent > 0 && $urandom_range(99) < gap_percent) begin
      repeat ($urandom_range(4, 1)) @(negedge clk);
    end
  endtask

  // token drivers, one cycle each
  task automatic send_pulse(input int channel, input int amp, input int unsigned dur);
    gap();
    @(negedge clk);
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      logic [  127:0] exact = exact_energy(stage, channel, amp, dur);
      logic [E_W-1:0] energy = limit(rne(exact, shift[stage]));
      logic [  127:0] total = 128'(layer_energy[stage]) + 128'(energy);
      measure_pulse(stage, exact, energy);
      if (energy == E_MAX || total > 128'(E_MAX)) layer_saturated[stage] = 1'b1;
      layer_energy[stage] = sat_add(layer_energy[stage], energy);
      lifetime[stage] = sat_add(lifetime[stage], energy);
      layer_exact[stage] += exact;
    end
    layer_pulses++;
    pulses_sent++;
    int_est_valid = 1'b1;
    int_est_close = 1'b0;
    int_est_desc = DESC_W'($urandom);
    int_est_channel = CH_W'(channel);
    int_est_amp = AMP_W'(amp);
    int_est_dur = DUR_W'(dur);
    int_est_length = LEN_W'($urandom);
    int_est_count_xy = CNT_W'($urandom);
    int_est_count_flux = CNT_W'($urandom);
    int_est_count_ro = CNT_W'($urandom);
    int_est_keep_xy = CNT_W'($urandom);
    int_est_keep_flux = CNT_W'($urandom);
    int_est_keep_ro = CNT_W'($urandom);
    int_est_prev_length = LEN_W'($urandom);
    int_est_seq = SEQ_W'($urandom);
    int_est_tag = TAG_W'($urandom);
    int_est_shot = SHOT_W'($urandom);
    int_est_discard = 1'($urandom);
    @(posedge clk);
    int_est_valid <= 1'b0;
  endtask

  task automatic send_close(input int length, input int count_xy, input int count_flux,
                            input int count_ro, input int keep_xy = 0, input int keep_flux = 0,
                            input int keep_ro = 0, input int prev_length = 0);
    record_t record;
    int counts[3] = '{count_xy, count_flux, count_ro};
    int keeps[3] = '{keep_xy, keep_flux, keep_ro};
    gap();
    @(negedge clk);
    measure_layer();
    record.desc = next_desc;
    record.seq = SEQ_W'($urandom);
    record.tag = TAG_W'($urandom);
    record.shot = SHOT_W'($urandom);
    record.discard = ($urandom_range(9) == 0);
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      record.pulse[stage*E_W+:E_W] = layer_energy[stage];
      record.bias[stage*E_W+:E_W] = bias_estimate(stage, length, count_xy, count_flux, count_ro);
      record.kept[stage*E_W+:E_W] = kept_estimate(stage, length, counts, keeps, prev_length);
      layer_energy[stage] = '0;
      layer_exact[stage] = '0;
      layer_saturated[stage] = 1'b0;
    end
    record.reach = reach_of(counts, keeps, prev_length);
    record.kept_none = 1'b1;
    foreach (keeps[c]) if (kept_count(keeps[c], prev_length) != 0) record.kept_none = 1'b0;
    layer_pulses = 0;
    expected.push_back(record);
    records_sent++;
    next_desc++;
    int_est_valid = 1'b1;
    int_est_close = 1'b1;
    int_est_desc = record.desc;
    int_est_channel = CH_W'($urandom);
    int_est_amp = AMP_W'($urandom);
    int_est_dur = DUR_W'($urandom);
    int_est_length = LEN_W'(length);
    int_est_count_xy = CNT_W'(count_xy);
    int_est_count_flux = CNT_W'(count_flux);
    int_est_count_ro = CNT_W'(count_ro);
    int_est_keep_xy = CNT_W'(keep_xy);
    int_est_keep_flux = CNT_W'(keep_flux);
    int_est_keep_ro = CNT_W'(keep_ro);
    int_est_prev_length = LEN_W'(prev_length);
    int_est_seq = record.seq;
    int_est_tag = record.tag;
    int_est_shot = record.shot;
    int_est_discard = record.discard;
    @(posedge clk);
    int_est_valid <= 1'b0;
  endtask

  function automatic int pick_keep(input int count);
    int unsigned choice = $urandom_range(5);
    case (choice)
      0, 1: return 0;
      2: return count;
      default: return $urandom_range(count);
    endcase
  endfunction

  function automatic int pick_prev_length();
    int unsigned choice = $urandom_range(9);
    case (choice)
      0: return $urandom_range(KEEP_LENGTH_MIN - 1);
      1: return KEEP_LENGTH_MIN;
      2: return WIDE_MAX;
      3, 4: return (int'(lead) > WIDE_MAX - 600) ? WIDE_MAX : int'(lead) + $urandom_range(600);
      5, 6: return $urandom_range(1000, KEEP_LENGTH_MIN);
      default: return $urandom_range(WIDE_MAX);
    endcase
  endfunction

  task automatic send_random_close();
    int count_xy = $urandom_range(NUM_XY);
    int count_flux = $urandom_range(NUM_FLUX);
    int count_ro = $urandom_range(NUM_RO);
    send_close($urandom_range(WIDE_MAX, 1), count_xy, count_flux, count_ro, pick_keep(count_xy),
               pick_keep(count_flux), pick_keep(count_ro), pick_prev_length());
  endtask

  task automatic wait_idle();
    int waited = 0;
    @(posedge clk);
    while (!est_idle) begin
      waited++;
      if (waited > IDLE_TIMEOUT) begin
        fail("est_idle did not return after the last token");
        break;
      end
      @(posedge clk);
    end
    if (expected.size() != 0) fail($sformatf("%0d records missing", expected.size()));
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      if (est_lifetime[stage*E_W+:E_W] !== lifetime[stage]) begin
        fail($sformatf(
             "stage %0d lifetime %0d, expected %0d",
             stage,
             est_lifetime[stage*E_W+:E_W],
             lifetime[stage]
             ));
      end
    end
  endtask

  // record and idle checks
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
      if (int_est_valid && int_est_close) close_cycles.push_back(cycle);
      if (est_idle && int_est_valid) fail("est_idle high with a token at the input");
      if (est_idle && expected.size() != 0) fail("est_idle high with a record outstanding");
      if (est_rec_valid) check_record();
    end
  end

  task automatic check_record();
    record_t record;
    int measured;
    if (expected.size() == 0) begin
      fail("record without a close token");
      return;
    end
    record   = expected.pop_front();
    measured = int'(cycle - close_cycles.pop_front());
    if (latency < 0) latency = measured;
    else if (measured != latency) fail($sformatf("record latency %0d, was %0d", measured, latency));
    if (est_rec_desc !== record.desc || est_rec_seq !== record.seq || est_rec_tag !== record.tag ||
        est_rec_shot !== record.shot || est_rec_discard !== record.discard) begin
      fail($sformatf(
           "record fields desc %0d seq %0d tag %0h shot %0h discard %0b, expected %0d %0d %0h %0h %0b",
           est_rec_desc,
           est_rec_seq,
           est_rec_tag,
           est_rec_shot,
           est_rec_discard,
           record.desc,
           record.seq,
           record.tag,
           record.shot,
           record.discard
           ));
    end
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      if (est_rec_pulse[stage*E_W+:E_W] !== record.pulse[stage*E_W+:E_W]) begin
        fail($sformatf(
             "desc %0d stage %0d pulse energy %0d, expected %0d",
             record.desc,
             stage,
             est_rec_pulse[stage*E_W+:E_W],
             record.pulse[stage*E_W+:E_W]
             ));
      end
      if (est_rec_bias[stage*E_W+:E_W] !== record.bias[stage*E_W+:E_W]) begin
        fail($sformatf(
             "desc %0d stage %0d bias estimate %0d, expected %0d",
             record.desc,
             stage,
             est_rec_bias[stage*E_W+:E_W],
             record.bias[stage*E_W+:E_W]
             ));
      end
      if (est_rec_kept[stage*E_W+:E_W] !== record.kept[stage*E_W+:E_W]) begin
        fail($sformatf(
             "desc %0d stage %0d kept estimate %0d, expected %0d",
             record.desc,
             stage,
             est_rec_kept[stage*E_W+:E_W],
             record.kept[stage*E_W+:E_W]
             ));
      end
      if (record.kept_none && est_rec_kept[stage*E_W+:E_W] !== est_rec_bias[stage*E_W+:E_W]) begin
        fail($sformatf(
             "desc %0d stage %0d kept estimate differs from G with nothing kept", record.desc, stage
             ));
      end
    end
    if (longint'(est_rec_reach) != record.reach || $isunknown(est_rec_reach)) begin
      fail($sformatf("desc %0d reach %0d, expected %0d", record.desc, est_rec_reach, record.reach));
    end
    kept_records++;
    if (!record.kept_none && est_rec_kept != est_rec_bias) kept_below++;
  endtask

  // parameter sets
  function automatic int unsigned pick_coef();
    int unsigned choice = $urandom_range(9);
    case (choice)
      0: return 0;
      1: return 1;
      2: return COEF_MAX;
      3: return 1 << $urandom_range(COEF_W - 1);
      4: return $urandom_range(255);
      default: return $urandom_range(COEF_MAX);
    endcase
  endfunction

  function automatic int unsigned pick_wide();
    int unsigned choice = $urandom_range(7);
    case (choice)
      0: return 0;
      1: return WIDE_MAX;
      2: return 1;
      default: return $urandom_range(WIDE_MAX);
    endcase
  endfunction

  task automatic random_params();
    int unsigned choice;
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      for (int channel = 0; channel < NUM_CH; channel++) coef[stage][channel] = pick_coef();
      choice = $urandom_range(9);
      case (choice)
        0, 1: shift[stage] = $urandom_range(4);
        2: shift[stage] = SHIFT_MAX;
        3, 4: shift[stage] = $urandom_range(SHIFT_MAX);
        default: shift[stage] = $urandom_range(44, 16);
      endcase
      for (int class_index = 0; class_index < NUM_CLASS; class_index++) begin
        bias[stage][class_index] = pick_wide();
      end
    end
    lead = pick_wide();
    load_params();
  endtask

  function automatic int pick_amp();
    int unsigned choice = $urandom_range(9);
    case (choice)
      0: return AMP_MIN;
      1: return AMP_MAX;
      2: return int'($urandom_range(2)) - 1;
      3, 4: return int'($urandom_range(511)) - 256;
      default: return int'($urandom_range(65535)) - 32768;
    endcase
  endfunction

  function automatic int unsigned pick_dur();
    int unsigned choice = $urandom_range(9);
    case (choice)
      0: return 1;
      1: return DUR_MAX;
      2, 3: return $urandom_range(64, 1);
      4, 5: return $urandom_range(4096, 1);
      default: return $urandom_range(DUR_MAX, 1);
    endcase
  endfunction

  function automatic int pick_layer_size();
    int unsigned choice = $urandom_range(9);
    case (choice)
      0: return 0;
      1: return MAX_PULSES;
      2, 3: return $urandom_range(MAX_PULSES, 21);
      default: return $urandom_range(20, 1);
    endcase
  endfunction

  // tests
  task automatic test_random();
    int target = 100000;
    int unsigned layers;
    void'($value$plusargs("PULSES=%d", target));
    while (pulses_sent < longint'(target)) begin
      random_params();
      layers = $urandom_range(40, 1);
      repeat (layers) begin
        repeat (pick_layer_size()) send_pulse($urandom_range(NUM_CH - 1), pick_amp(), pick_dur());
        send_random_close();
      end
      wait_idle();
    end
  endtask

  task automatic test_extremes();
    int amps[8] = '{AMP_MIN, AMP_MAX, 0, -1, 1, -32767, 16384, -12345};
    int unsigned durs[4] = '{1, DUR_MAX, 2, 32768};
    int unsigned coefs[8] = '{0, 1, COEF_MAX, 1 << 17, 1 << 16, 65535, 3, (1 << 17) + 1};
    int unsigned shift_sets[5][NUM_STAGES] = '{
        '{0, 1, SHIFT_MAX, 16},
        '{SHIFT_MAX, 0, 1, 32},
        '{1, SHIFT_MAX, 0, 47},
        '{48, 20, 8, 2},
        '{62, 46, 17, 33}
    };
    for (int set = 0; set < 5; set++) begin
      for (int stage = 0; stage < NUM_STAGES; stage++) begin
        shift[stage] = shift_sets[set][stage];
        for (int channel = 0; channel < NUM_CH; channel++) begin
          coef[stage][channel] = coefs[(channel+stage+set)%8];
        end
        for (int class_index = 0; class_index < NUM_CLASS; class_index++) begin
          bias[stage][class_index] = pick_wide();
        end
      end
      lead = pick_wide();
      load_params();
      foreach (amps[a]) begin
        foreach (durs[d]) begin
          for (int channel = 0; channel < NUM_CH; channel++) begin
            send_pulse(channel, amps[a], durs[d]);
          end
          send_random_close();
        end
      end
      wait_idle();
    end
  endtask

  task automatic test_ties();
    int unsigned magnitude;
    int unsigned pulse_channel;
    int amplitude;
    shift = '{1, 2, 3, SHIFT_MAX};
    for (int channel = 0; channel < NUM_CH; channel++) begin
      coef[0][channel] = $urandom_range(COEF_MAX) | 1;
      coef[1][channel] = ($urandom_range(COEF_MAX >> 1) | 1) << 1;
      coef[2][channel] = ($urandom_range(COEF_MAX >> 2) | 1) << 2;
      coef[3][channel] = 1 << 17;
    end
    lead = 0;
    bias = '{default: '{default: 0}};
    load_params();

    // odd |a| and d make every energy of stages 0 to 2 an exact tie
    for (int layer = 0; layer < 40; layer++) begin
      repeat (100) begin
        magnitude = $urandom_range(511) | 1;
        pulse_channel = $urandom_range(NUM_CH - 1);
        amplitude = ($urandom_range(1) == 1) ? int'(magnitude) : -int'(magnitude);
        send_pulse(pulse_channel, amplitude, $urandom_range(2047) | 1);
      end
      send_random_close();
    end

    // 2^62 at a shift of 63 rounds to 0
    send_pulse(0, AMP_MIN, 32768);
    send_close(1, 1, 0, 0);

    // 2^61 and 3 * 2^61 at a shift of 62 round to 0 and 2
    shift[3] = 62;
    wait_idle();
    load_params();
    send_pulse(1, AMP_MIN, 16384);
    send_close(1, 1, 0, 0);
    send_pulse(2, AMP_MIN, 49152);
    send_close(1, 1, 0, 0);

    // 0.5, 1.5, 2.5 and 3.5 at a shift of 1
    coef[0] = '{default: 1};
    wait_idle();
    load_params();
    for (int dur = 1; dur <= 7; dur += 2) begin
      send_pulse(5, 1, dur);
      send_close(16, 1, 0, 0);
    end
    wait_idle();
    if (ties_even == 0 || ties_odd == 0) fail("ties did not cover both even and odd quotients");
  endtask

  task automatic test_saturation();
    shift = '{0, 16, 17, 15};
    coef  = '{default: '{default: COEF_MAX}};
    bias  = '{default: '{default: WIDE_MAX}};
    lead  = WIDE_MAX;
    load_params();

    // one pulse saturates stages 0 and 3, two saturate stage 1, three stage 2
    for (int count = 1; count <= 4; count++) begin
      repeat (count) send_pulse($urandom_range(NUM_CH - 1), AMP_MIN, DUR_MAX);
      if (count % 2 == 0) begin
        send_close(WIDE_MAX, NUM_XY, NUM_FLUX, NUM_RO, NUM_XY, NUM_FLUX, NUM_RO, KEEP_LENGTH_MIN);
      end else begin
        send_close(WIDE_MAX, NUM_XY, NUM_FLUX, NUM_RO);
      end
    end

    // small pulses after a saturated one, then a fresh layer
    send_pulse(3, AMP_MAX, DUR_MAX);
    repeat (5) send_pulse(4, 7, 3);
    send_close(100, 2, 1, 0);
    repeat (5) send_pulse(4, 7, 3);
    send_close(100, 2, 1, 0);
    wait_idle();
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      if (lifetime[stage] != E_MAX) fail($sformatf("stage %0d lifetime did not saturate", stage));
    end
  endtask

  task automatic test_full_layer();
    int unsigned shift_sets[3][NUM_STAGES] = '{
        '{0, 16, 40, SHIFT_MAX},
        '{17, 24, 32, 48},
        '{1, 2, 18, 30}
    };
    coef = '{default: '{default: COEF_MAX}};
    bias = '{default: '{default: WIDE_MAX}};
    lead = WIDE_MAX;
    for (int set = 0; set < 3; set++) begin
      shift = shift_sets[set];
      load_params();
      repeat (2) begin
        for (int channel = 0; channel < NUM_CH; channel++) send_pulse(channel, AMP_MIN, DUR_MAX);
        send_close(WIDE_MAX, NUM_XY, NUM_FLUX, NUM_RO);
      end
      wait_idle();
    end
  endtask

  task automatic test_bias();
    int counts[11][3] = '{
        '{0, 0, 0},
        '{NUM_XY, NUM_FLUX, NUM_RO},
        '{1, 0, 0},
        '{0, 2, 0},
        '{0, 0, 3},
        '{2, 2, 0},
        '{4, 0, 1},
        '{NUM_XY, 0, 0},
        '{0, NUM_FLUX, 0},
        '{0, 0, NUM_RO},
        '{31, 23, 7}
    };
    int lengths[4] = '{1, WIDE_MAX, 2, 1000};
    int leads[3] = '{0, WIDE_MAX, 37};
    for (int set = 0; set < 4; set++) begin
      random_params();
      if (set == 0) bias = '{default: '{default: WIDE_MAX}};
      if (set == 1) bias = '{default: '{default: 0}};
      foreach (leads[l]) begin
        lead = leads[l];
        wait_idle();
        load_params();
        foreach (counts[c]) begin
          foreach (lengths[n]) begin
            if ($urandom_range(1) == 1)
              send_pulse($urandom_range(NUM_CH - 1), pick_amp(), pick_dur());
            send_close(lengths[n], counts[c][0], counts[c][1], counts[c][2]);
          end
        end
      end
      wait_idle();
    end

    // 128 / 256 of a unit per cycle is exact on even B and rounds up on odd B, and B = 124 to
    // 134 steps over a multiple of 64
    bias = '{default: '{default: 128}};
    lead = 0;
    load_params();
    for (int length = 50; length <= 60; length++) send_close(length, 1, 0, 0);
    wait_idle();
  endtask

  task automatic test_empty();
    random_params();
    repeat (20) send_close($urandom_range(WIDE_MAX, 1), 0, 0, 0);
    repeat (20) begin
      send_pulse($urandom_range(NUM_CH - 1), pick_amp(), pick_dur());
      send_random_close();
    end
    repeat (50) begin
      if ($urandom_range(1) == 1) send_pulse($urandom_range(NUM_CH - 1), pick_amp(), pick_dur());
      send_random_close();
      send_close(1, 0, 0, 0);
    end
    wait_idle();
  endtask

  // kept estimate: short, exact and long previous layers, shared and woken channels, the start
  // gap around zero, stages without bias, the largest inputs and the largest LEAD
  task automatic test_kept();
    int leads[4] = '{0, 37, 1000, WIDE_MAX};
    int lengths[4] = '{1, 24, 1000, WIDE_MAX};
    int cases[14][7] = '{
        '{4, 2, 1, 0, 0, 0, 0},
        '{4, 2, 1, 4, 2, 1, 23},
        '{4, 2, 1, 4, 2, 1, 1},
        '{4, 2, 1, 4, 2, 1, 24},
        '{4, 2, 1, 4, 2, 1, 25},
        '{NUM_XY, NUM_FLUX, NUM_RO, NUM_XY, NUM_FLUX, NUM_RO, 24},
        '{NUM_XY, NUM_FLUX, NUM_RO, NUM_XY, NUM_FLUX, NUM_RO, 100},
        '{NUM_XY, NUM_FLUX, NUM_RO, NUM_XY, NUM_FLUX, NUM_RO, WIDE_MAX},
        '{5, 3, 2, 0, 0, 0, 500},
        '{6, 5, 4, 6, 0, 2, 300},
        '{6, 5, 4, 0, 5, 0, 300},
        '{6, 5, 4, 1, 1, 1, 300},
        '{0, 0, 0, 0, 0, 0, 100},
        '{5, 0, 0, 5, 0, 0, 30}
    };
    kept_records = 0;
    kept_below   = 0;
    for (int set = 0; set < 4; set++) begin
      random_params();
      for (int stage = 0; stage < NUM_STAGES; stage++) begin
        for (int c = 0; c < NUM_CLASS; c++) begin
          case (set)
            0: bias[stage][c] = $urandom_range(WIDE_MAX, 1);
            1: bias[stage][c] = (stage == 1 || (stage == 2 && c == CLASS_XY)) ? 0 : 300 + c;
            2: bias[stage][c] = WIDE_MAX;
            default: bias[stage][c] = pick_wide();
          endcase
        end
      end
      foreach (leads[l]) begin
        lead = leads[l];
        wait_idle();
        load_params();
        foreach (cases[c]) begin
          foreach (lengths[n]) begin
            send_close(lengths[n], cases[c][0], cases[c][1], cases[c][2], cases[c][3], cases[c][4],
                       cases[c][5], cases[c][6]);
          end
        end

        // start gap of -1, 0 and +1 cycles, with three channels of each class woken
        for (int delta = -1; delta <= 1; delta++) begin
          int counts[3] = '{6, 5, 4};
          int keeps[3] = '{3, 2, 1};
          int gap_zero = int'(reach_of(counts, keeps, KEEP_LENGTH_MIN));
          if (gap_zero + delta <= WIDE_MAX) begin
            send_close(500, 6, 5, 4, 3, 2, 1, gap_zero + delta);
          end
        end
      end
      wait_idle();
    end
    if (kept_below == 0) fail("no record had a kept estimate below G");
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("SEED=%d", seed)) process::self().srandom(seed);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("GAP=%d", gap_percent)) gap_percent = 0;
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      layer_energy[stage] = '0;
      lifetime[stage] = '0;
      layer_exact[stage] = '0;
      layer_saturated[stage] = 1'b0;
    end
    next_desc = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (!est_idle) fail("est_idle low after reset");

    case (test_name)
      "random": test_random();
      "extremes": test_extremes();
      "ties": test_ties();
      "saturation": test_saturation();
      "full_layer": test_full_layer();
      "bias": test_bias();
      "empty": test_empty();
      "kept": test_kept();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wait_idle();

    $display("test %s: %0d pulses, %0d records, latency %0d cycles", test_name, pulses_sent,
             records_sent, latency);
    $display("kept estimates: %0d records, %0d below G", kept_records, kept_below);
    $display("rounding: %0d energies, max |error| %f LSB, mean error %f LSB", energies_rounded,
             error_max, (energies_rounded > 0) ? error_sum / energies_rounded : 0.0);
    $display("ties: %0d (%0d even, %0d odd), mean error %f LSB", ties, ties_even, ties_odd,
             (ties > 0) ? tie_error_sum / ties : 0.0);
    $display("layers: %0d measured, worst error %f LSB per pulse, mean error %f LSB",
             layers_measured, layer_error_max,
             (layers_measured > 0) ? layer_error_sum / layers_measured : 0.0);
    if (ties >= 1000 && (tie_error_sum / ties > 0.05 || tie_error_sum / ties < -0.05)) begin
      fail("rounding of ties is biased");
    end
    if (dut.u_sva.failures != 0) fail($sformatf("%0d assertion failures", dut.u_sva.failures));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
