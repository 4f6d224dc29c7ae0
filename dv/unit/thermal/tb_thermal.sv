package tb_thermal_pkg;

  // coverage points
  localparam int COV_N = 24;
  localparam int COV_DEP_FIRST = 0;
  localparam int COV_DEP_CLOSE = 1;
  localparam int COV_DEP_MULTI = 2;
  localparam int COV_DEP_BIAS = 3;
  localparam int COV_DEP_PUBLISH = 4;
  localparam int COV_SAT_PEND = 5;
  localparam int COV_SAT_H1 = 6;
  localparam int COV_C1_ZERO = 7;
  localparam int COV_C1_MAX = 8;
  localparam int COV_TIE_OUT = 9;
  localparam int COV_TIE_BIAS = 10;
  localparam int COV_TIE_TRIM = 11;
  localparam int COV_CLAMP_HIGH = 12;
  localparam int COV_CLAMP_LOW = 13;
  localparam int COV_BELOW_BASE = 14;
  localparam int COV_MULTI_SAMPLE = 15;
  localparam int COV_SOME_STAGES = 16;
  localparam int COV_MODEL_ZERO = 17;
  localparam int COV_MODEL_MAX = 18;
  localparam int COV_SAT_H2 = 19;
  localparam int COV_POWER_TOGGLE = 20;
  localparam int COV_PARAM_IN_PASS = 21;
  localparam int COV_SAMPLE_CLOSE = 22;
  localparam int COV_SAT_OPEN = 23;

endpackage

module tb_thermal_ref
  import tb_thermal_pkg::*;
#(
    parameter int SECOND_SECTION_EN = 1,
    parameter int TRIM_EN = 1,
    parameter int BIAS_DELAY = 8,
    parameter int PUBLISH_DELAY = 30
) (
    input logic clk,
    input logic rst_n,
    input logic adm_dep_valid,
    input logic [191:0] adm_dep_pulse,
    input logic [63:0] gen_power_en,
    input logic therm_valid,
    input logic [1:0] therm_stage,
    input logic [15:0] therm_code,
    input logic [127:0] reg_c1,
    input logic [127:0] reg_c2,
    input logic [191:0] reg_bias,
    input logic [63:0] reg_trim_base,
    input logic [127:0] reg_trim_gain,
    input logic [23:0] reg_trim_shift,
    input logic [191:0] reg_trim_limit,
    input logic [191:0] thm_model,
    input logic [191:0] thm_pend,
    input logic thm_publish,
    input logic thm_bias_valid,
    input logic [191:0] thm_bias_dep,
    input logic [191:0] thm_h1,
    input logic [191:0] thm_h2,
    input logic [195:0] thm_trim,
    output int errors,
    output logic [COV_N-1:0] covered
);

  typedef logic [127:0] wide_t;
  typedef logic signed [127:0] swide_t;

  localparam wide_t MAX48 = (128'd1 << 48) - 1;

  int cycle;
  bit pass_active;
  int close_cycle;

  // open window
  wide_t open_dep[4];
  int open_deposits;
  int awake_open[3];
  bit seen_open[4];
  logic [15:0] code_open[4];
  int power_changes;
  logic [63:0] power_last;

  // window in process
  wide_t proc_dep[4];
  wide_t bias_w[4];
  wide_t new_h1[4];
  wide_t new_h2[4];
  swide_t new_trim[4];
  wide_t new_model[4];
  logic [127:0] latched_c1;
  logic [191:0] latched_bias;

  // published state
  wide_t h1[4];
  wide_t h2[4];
  swide_t trim[4];
  wide_t model[4];

  // expected outputs of the current cycle
  wide_t exp_pend[4];
  bit exp_publish;
  bit exp_bias_valid;

  function automatic wide_t rne(input wide_t x, input int n);
    wide_t q, r, half;
    if (n == 0) return x;
    q = x >> n;
    r = x - (q << n);
    half = 128'd1 << (n - 1);
    if (r > half || (r == half && q[0])) q = q + 1;
    return q;
  endfunction

  function automatic bit rne_tie(input wide_t x, input int n);
    if (n == 0) return 0;
    return (x & ((128'd1 << n) - 1)) == (128'd1 << (n - 1));
  endfunction

  function automatic swide_t rne_signed(input swide_t x, input int n);
    swide_t q, r, half;
    if (n == 0) return x;
    q = x >>> n;
    r = x - (q <<< n);
    half = swide_t'(128'd1 << (n - 1));
    if (r > half || (r == half && q[0])) q = q + 1;
    return q;
  endfunction

  function automatic wide_t min48(input wide_t x);
    return (x > MAX48) ? MAX48 : x;
  endfunction

  function automatic int class_of(input int ch);
    if (ch < 32) return 0;
    if (ch < 56) return 1;
    return 2;
  endfunction

  task automatic reset_model();
    cycle = 0;
    pass_active = 0;
    close_cycle = 0;
    open_deposits = 0;
    power_changes = 0;
    power_last = '0;
    for (int s = 0; s < 4; s++) begin
      open_dep[s] = 0;
      seen_open[s] = 0;
      code_open[s] = 0;
      proc_dep[s] = 0;
      bias_w[s] = 0;
      h1[s] = 0;
      h2[s] = 0;
      trim[s] = 0;
      model[s] = 0;
      exp_pend[s] = 0;
    end
    for (int c = 0; c < 3; c++) awake_open[c] = 0;
    exp_publish = 0;
    exp_bias_valid = 0;
    latched_c1 = '0;
    latched_bias = '0;
  endtask

  // update of one window, straight from the model equations
  task automatic close_window();
    int sampled;
    sampled = 0;
    for (int s = 0; s < 4; s++) begin
      wide_t sum_bias, u_w, p1, out1, p2, out2, h1_raw, h2_raw, q_energy, excess;
      swide_t err, stp, tsum, lim, msum;
      int tshift;
      logic [31:0] c1, c2;

      sum_bias = 0;
      for (int c = 0; c < 3; c++) begin
        sum_bias = sum_bias + wide_t'(awake_open[c]) * wide_t'(reg_bias[(3*s+c)*16+:16]);
      end
      bias_w[s] = min48(rne(sum_bias, 8));
      if (rne_tie(sum_bias, 8)) covered[COV_TIE_BIAS] = 1;
      if (open_dep[s] >= MAX48) covered[COV_SAT_OPEN] = 1;
      proc_dep[s] = open_dep[s];
      u_w = min48(min48(open_dep[s]) + bias_w[s]);

      c1 = reg_c1[s*32+:32];
      p1 = h1[s] * wide_t'(c1);
      out1 = rne(p1, 32);
      if (rne_tie(p1, 32)) covered[COV_TIE_OUT] = 1;
      if (c1 == 0 && h1[s] != 0) covered[COV_C1_ZERO] = 1;
      if (c1 == 32'hFFFF_FFFF && h1[s] != 0) covered[COV_C1_MAX] = 1;
      h1_raw = h1[s] - out1 + u_w;
      if (h1_raw > MAX48) covered[COV_SAT_H1] = 1;
      new_h1[s] = min48(h1_raw);

      if (SECOND_SECTION_EN != 0 && s >= 2) begin
        c2   = reg_c2[s*32+:32];
        p2   = h2[s] * wide_t'(c2);
        out2 = rne(p2, 32);
        if (rne_tie(p2, 32)) covered[COV_TIE_OUT] = 1;
        h2_raw = h2[s] - out2 + out1;
        if (h2_raw > MAX48) covered[COV_SAT_H2] = 1;
        new_h2[s] = min48(h2_raw);
      end else begin
        new_h2[s] = 0;
      end

      new_trim[s] = trim[s];
      if (TRIM_EN != 0 && seen_open[s]) begin
        sampled++;
        if (code_open[s] < reg_trim_base[s*16+:16]) covered[COV_BELOW_BASE] = 1;
        excess = (code_open[s] > reg_trim_base[s*16+:16]) ?
            wide_t'(code_open[s]) - wide_t'(reg_trim_base[s*16+:16]) : 0;
        q_energy = excess * wide_t'(reg_trim_gain[s*32+:32]);
        err = swide_t'(q_energy) - swide_t'(new_h1[s] + new_h2[s]);
        tshift = int'(reg_trim_shift[s*6+:6]);
        stp = rne_signed(err, tshift);
        if (rne_tie(wide_t'(err), tshift)) covered[COV_TIE_TRIM] = 1;
        tsum = trim[s] + stp;
        lim  = swide_t'(reg_trim_limit[s*48+:48]);
        if (tsum > lim) begin
          new_trim[s] = lim;
          covered[COV_CLAMP_HIGH] = 1;
        end else if (tsum < -lim) begin
          new_trim[s] = -lim;
          covered[COV_CLAMP_LOW] = 1;
        end else begin
          new_trim[s] = tsum;
        end
      end

      msum = swide_t'(new_h1[s] + new_h2[s]) + new_trim[s];
      if (msum < 0) begin
        new_model[s] = 0;
        covered[COV_MODEL_ZERO] = 1;
      end else if (msum > swide_t'(MAX48)) begin
        new_model[s] = MAX48;
        covered[COV_MODEL_MAX] = 1;
      end else begin
        new_model[s] = wide_t'(msum);
      end
    end
    if (sampled > 0 && sampled < 4) covered[COV_SOME_STAGES] = 1;
    if (open_deposits > 1) covered[COV_DEP_MULTI] = 1;
    if (power_changes == 64) covered[COV_POWER_TOGGLE] = 1;

    for (int s = 0; s < 4; s++) begin
      open_dep[s]  = 0;
      seen_open[s] = 0;
    end
    for (int c = 0; c < 3; c++) awake_open[c] = 0;
    open_deposits = 0;
    power_changes = 0;
    latched_c1 = reg_c1;
    latched_bias = reg_bias;
    pass_active = 1;
    close_cycle = cycle;
  endtask

  // inputs of the cycle that ends at this edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_model();
    end else begin
      int k;
      k = cycle % 64;
      if (adm_dep_valid) begin
        for (int s = 0; s < 4; s++) open_dep[s] = open_dep[s] + wide_t'(adm_dep_pulse[s*48+:48]);
        open_deposits++;
        if (k == 0) covered[COV_DEP_FIRST] = 1;
        if (k == 63) covered[COV_DEP_CLOSE] = 1;
        if (exp_bias_valid) covered[COV_DEP_BIAS] = 1;
        if (exp_publish) covered[COV_DEP_PUBLISH] = 1;
      end
      for (int ch = 0; ch < 64; ch++) awake_open[class_of(ch)] += int'(gen_power_en[ch]);
      if (gen_power_en != power_last) power_changes++;
      power_last = gen_power_en;
      if (therm_valid) begin
        if (seen_open[therm_stage]) covered[COV_MULTI_SAMPLE] = 1;
        if (k == 63) covered[COV_SAMPLE_CLOSE] = 1;
        seen_open[therm_stage] = 1;
        code_open[therm_stage] = therm_code;
      end
      if (pass_active && (reg_c1 != latched_c1 || reg_bias != latched_bias)) begin
        covered[COV_PARAM_IN_PASS] = 1;
      end
      if (k == 63) close_window();

      cycle++;
      exp_bias_valid = pass_active && (cycle == close_cycle + BIAS_DELAY);
      exp_publish = pass_active && (cycle == close_cycle + PUBLISH_DELAY);
      if (exp_publish) begin
        for (int s = 0; s < 4; s++) begin
          h1[s] = new_h1[s];
          h2[s] = new_h2[s];
          trim[s] = new_trim[s];
          model[s] = new_model[s];
        end
        pass_active = 0;
      end
      for (int s = 0; s < 4; s++) begin
        wide_t total;
        total = open_dep[s];
        if (pass_active) begin
          total = total + proc_dep[s];
          if (cycle > close_cycle + BIAS_DELAY) total = total + bias_w[s];
        end
        exp_pend[s] = min48(total);
        if (total >= MAX48) covered[COV_SAT_PEND] = 1;
      end
    end
  end

  // outputs of the current cycle
  always @(negedge clk) begin
    if (rst_n) begin
      if (thm_publish !== exp_publish) begin
        errors++;
        $error("cycle %0d: thm_publish %b, expected %b", cycle, thm_publish, exp_publish);
      end
      if (thm_bias_valid !== exp_bias_valid) begin
        errors++;
        $error("cycle %0d: thm_bias_valid %b, expected %b", cycle, thm_bias_valid, exp_bias_valid);
      end
      for (int s = 0; s < 4; s++) begin
        if (thm_pend[s*48+:48] !== exp_pend[s][47:0]) begin
          errors++;
          $error("cycle %0d stage %0d: D %0d, expected %0d", cycle, s, thm_pend[s*48+:48],
                 exp_pend[s][47:0]);
        end
        if (exp_bias_valid && thm_bias_dep[s*48+:48] !== bias_w[s][47:0]) begin
          errors++;
          $error("cycle %0d stage %0d: bias_w %0d, expected %0d", cycle, s, thm_bias_dep[s*48+:48],
                 bias_w[s][47:0]);
        end
        if (thm_h1[s*48+:48] !== h1[s][47:0]) begin
          errors++;
          $error("cycle %0d stage %0d: H1 %0d, expected %0d", cycle, s, thm_h1[s*48+:48],
                 h1[s][47:0]);
        end
        if (thm_h2[s*48+:48] !== h2[s][47:0]) begin
          errors++;
          $error("cycle %0d stage %0d: H2 %0d, expected %0d", cycle, s, thm_h2[s*48+:48],
                 h2[s][47:0]);
        end
        if (thm_trim[s*49+:49] !== trim[s][48:0]) begin
          errors++;
          $error("cycle %0d stage %0d: trim %0d, expected %0d", cycle, s,
                 $signed(thm_trim[s*49+:49]), $signed(trim[s][48:0]));
        end
        if (thm_model[s*48+:48] !== model[s][47:0]) begin
          errors++;
          $error("cycle %0d stage %0d: M %0d, expected %0d", cycle, s, thm_model[s*48+:48],
                 model[s][47:0]);
        end
      end
    end
  end

  initial begin
    errors  = 0;
    covered = '0;
  end

endmodule

module tb_thermal;

  import tb_thermal_pkg::*;

  localparam int NUM_CFG = 4;
  localparam real CLK_PERIOD = 10.0;
  localparam int MAX_CYCLES = 60000;
  localparam int MAX_ERRORS = 50;
  localparam logic [47:0] MAX48 = '1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic adm_dep_valid;
  logic [191:0] adm_dep_pulse = '0;
  logic [63:0] gen_power_en;
  logic therm_valid;
  logic [1:0] therm_stage;
  logic [15:0] therm_code;
  logic [127:0] reg_c1;
  logic [127:0] reg_c2;
  logic [191:0] reg_bias;
  logic [63:0] reg_trim_base;
  logic [127:0] reg_trim_gain;
  logic [23:0] reg_trim_shift;
  logic [191:0] reg_trim_limit;

  int errors[NUM_CFG];
  logic [COV_N-1:0] covered[NUM_CFG];

  int cyc;
  int missed;
  string test_name;
  int unsigned seed;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // full build, no second section, no trim, neither
  genvar g;
  generate
    for (g = 0; g < NUM_CFG; g++) begin : g_cfg
      localparam int SECTION2 = (g % 2 == 0) ? 1 : 0;
      localparam int TRIM = (g < 2) ? 1 : 0;

      logic [191:0] thm_model;
      logic [191:0] thm_pend;
      logic thm_publish;
      logic thm_bias_valid;
      logic [191:0] thm_bias_dep;
      logic [191:0] thm_h1;
      logic [191:0] thm_h2;
      logic [195:0] thm_trim;

      mpc_thermal #(
          .SECOND_SECTION_EN(SECTION2),
          .TRIM_EN(TRIM)
      ) u_dut (
          .clk(clk),
          .rst_n(rst_n),
          .adm_dep_pulse(adm_dep_pulse),
          .gen_power_en(gen_power_en),
          .therm_valid(therm_valid),
          .therm_stage(therm_stage),
          .therm_code(therm_code),
          .reg_c1(reg_c1),
          .reg_c2(reg_c2),
          .reg_bias(reg_bias),
          .reg_trim_base(reg_trim_base),
          .reg_trim_gain(reg_trim_gain),
          .reg_trim_shift(reg_trim_shift),
          .reg_trim_limit(reg_trim_limit),
          .thm_model(thm_model),
          .thm_pend(thm_pend),
          .thm_publish(thm_publish),
          .thm_bias_valid(thm_bias_valid),
          .thm_bias_dep(thm_bias_dep),
          .thm_h1(thm_h1),
          .thm_h2(thm_h2),
          .thm_trim(thm_trim)
      );

      tb_thermal_ref #(
          .SECOND_SECTION_EN(SECTION2),
          .TRIM_EN(TRIM)
      ) u_ref (
          .clk(clk),
          .rst_n(rst_n),
          .adm_dep_valid(adm_dep_valid),
          .adm_dep_pulse(adm_dep_pulse),
          .gen_power_en(gen_power_en),
          .therm_valid(therm_valid),
          .therm_stage(therm_stage),
          .therm_code(therm_code),
          .reg_c1(reg_c1),
          .reg_c2(reg_c2),
          .reg_bias(reg_bias),
          .reg_trim_base(reg_trim_base),
          .reg_trim_gain(reg_trim_gain),
          .reg_trim_shift(reg_trim_shift),
          .reg_trim_limit(reg_trim_limit),
          .thm_model(thm_model),
          .thm_pend(thm_pend),
          .thm_publish(thm_publish),
          .thm_bias_valid(thm_bias_valid),
          .thm_bias_dep(thm_bias_dep),
          .thm_h1(thm_h1),
          .thm_h2(thm_h2),
          .thm_trim(thm_trim),
          .errors(errors[g]),
          .covered(covered[g])
      );
    end
  endgenerate

  // stimulus helpers
  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [47:0] rand_energy();
    case ($urandom_range(
        0, 9
    ))
      0: return 48'd0;
      1: return MAX48 - 48'($urandom_range(0, 3));
      2: return 48'(rand64());
      3, 4: return 48'(rand64()) >> $urandom_range(8, 40);
      default: return 48'($urandom_range(0, 1 << 20));
    endcase
  endfunction

  function automatic logic [31:0] rand_fraction();
    case ($urandom_range(
        0, 7
    ))
      0: return 32'd0;
      1: return 32'hFFFF_FFFF;
      2: return 32'h8000_0000;
      default: return $urandom;
    endcase
  endfunction

  task automatic set_stage_params(input int s);
    reg_c1[s*32+:32] = rand_fraction();
    reg_c2[s*32+:32] = rand_fraction();
    for (int c = 0; c < 3; c++) reg_bias[(3*s+c)*16+:16] = 16'($urandom);
    reg_trim_base[s*16+:16] = ($urandom_range(0, 1) == 1) ? 16'($urandom) :
        16'($urandom_range(0, 64));
    case ($urandom_range(
        0, 3
    ))
      0: reg_trim_gain[s*32+:32] = $urandom_range(0, 15);
      1: reg_trim_gain[s*32+:32] = 32'hFFFF_FFFF;
      default: reg_trim_gain[s*32+:32] = $urandom;
    endcase
    reg_trim_shift[s*6+:6] = ($urandom_range(0, 1) == 1) ? 6'($urandom) : 6'($urandom_range(0, 4));
    case ($urandom_range(
        0, 3
    ))
      0: reg_trim_limit[s*48+:48] = 48'($urandom_range(0, 1000));
      1: reg_trim_limit[s*48+:48] = MAX48;
      default: reg_trim_limit[s*48+:48] = rand_energy();
    endcase
  endtask

  task automatic randomize_params();
    for (int s = 0; s < 4; s++) set_stage_params(s);
  endtask

  // one cycle: inputs are applied mid-cycle and sampled at the next rising edge
  task automatic next_cycle();
    @(negedge clk);
    cyc++;
    adm_dep_valid = 1'b0;
    adm_dep_pulse = '0;
    therm_valid   = 1'b0;
    if (cyc > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cyc);
    for (int g = 0; g < NUM_CFG; g++) begin
      if (errors[g] > MAX_ERRORS) $fatal(1, "too many errors");
    end
  endtask

  task automatic deposit(input logic [47:0] e0, input logic [47:0] e1, input logic [47:0] e2,
                         input logic [47:0] e3);
    adm_dep_valid = 1'b1;
    adm_dep_pulse = {e3, e2, e1, e0};
  endtask

  task automatic deposit_random();
    deposit(rand_energy(), rand_energy(), rand_energy(), rand_energy());
  endtask

  task automatic sample (input int stage, input int code);
    therm_valid = 1'b1;
    therm_stage = 2'(stage);
    therm_code  = 16'(code);
  endtask

  task automatic power_random();
    case ($urandom_range(
        0, 7
    ))
      0: gen_power_en = '0;
      1: gen_power_en = '1;
      default: gen_power_en = rand64();
    endcase
  endtask

  task automatic run_random(input int cycles, input int dep_pct, input int sample_pct,
                            input int param_pct);
    repeat (cycles) begin
      next_cycle();
      if ($urandom_range(0, 99) < dep_pct) deposit_random();
      if ($urandom_range(0, 99) < sample_pct) sample ($urandom_range(0, 3), $urandom);
      if ($urandom_range(0, 99) < param_pct) set_stage_params($urandom_range(0, 3));
      power_random();
    end
  endtask

  task automatic finish_windows(input int windows);
    repeat (windows * 64) begin
      next_cycle();
      power_random();
    end
  endtask

  // tests
  task automatic test_deposits();
    randomize_params();
    for (int w = 0; w < 12; w++) begin
      for (int k = 0; k < 64; k++) begin
        next_cycle();
        gen_power_en = rand64();
        if (k == 0 || k == 7 || k == 28 || k == 29 || k == 62 || k == 63 || $urandom_range(
                0, 9
            ) == 0)
          deposit(48'($urandom_range(0, 1 << 30)), 48'($urandom), 48'($urandom_range(0, 999)),
                  48'($urandom));
        if ($urandom_range(0, 15) == 0) sample ($urandom_range(0, 3), $urandom);
      end
      if (w == 5) randomize_params();
    end
    finish_windows(2);
  endtask

  task automatic test_saturation();
    randomize_params();
    for (int s = 0; s < 4; s++) begin
      reg_c1[s*32+:32] = 32'd0;
      reg_c2[s*32+:32] = 32'hFFFF_FFFF;
    end
    for (int w = 0; w < 10; w++) begin
      for (int k = 0; k < 64; k++) begin
        next_cycle();
        power_random();
        if (k % 16 == 5) deposit(MAX48, MAX48 >> 1, MAX48 - 48'd5, 48'd1 << 46);
        if (k == 63) deposit(MAX48, MAX48, MAX48, MAX48);
      end
      if (w == 4) begin
        for (int s = 0; s < 4; s++) begin
          reg_c1[s*32+:32] = 32'hFFFF_FFFF;
          reg_c2[s*32+:32] = 32'd0;
        end
      end
    end
    finish_windows(3);
  endtask

  task automatic test_coefficients();
    randomize_params();
    for (int w = 0; w < 16; w++) begin
      for (int s = 0; s < 4; s++) begin
        reg_c1[s*32+:32] = (w % 4 == 0) ? 32'd0 : (w % 4 == 1) ? 32'hFFFF_FFFF : $urandom;
        reg_c2[s*32+:32] = (w % 4 == 2) ? 32'd0 : (w % 4 == 3) ? 32'hFFFF_FFFF : $urandom;
      end
      for (int k = 0; k < 64; k++) begin
        next_cycle();
        power_random();
        if ($urandom_range(0, 7) == 0) deposit_random();
      end
    end
    finish_windows(2);
  endtask

  // halves in every rounding: c = 1/2 with odd state, one xy channel, shifts of one
  task automatic test_ties();
    randomize_params();
    for (int s = 0; s < 4; s++) begin
      reg_c1[s*32+:32] = 32'd0;
      reg_c2[s*32+:32] = 32'h8000_0000;
      reg_bias[(3*s)*16+:16] = (s % 2 == 0) ? 16'd2 : 16'd6;
      reg_bias[(3*s+1)*16+:16] = 16'd0;
      reg_bias[(3*s+2)*16+:16] = 16'd0;
      reg_trim_base[s*16+:16] = 16'd0;
      reg_trim_gain[s*32+:32] = 32'd1;
      reg_trim_shift[s*6+:6] = 6'd1;
      reg_trim_limit[s*48+:48] = MAX48;
    end
    for (int w = 0; w < 24; w++) begin
      for (int k = 0; k < 64; k++) begin
        next_cycle();
        gen_power_en = 64'd1;
        if (k == 10)
          deposit(48'($urandom) | 48'd1, 48'($urandom) | 48'd1, 48'($urandom_range(0, 9999)),
                  48'($urandom));
        if (k == 40) sample (w % 4, $urandom_range(0, 65535));
        if (k == 41) sample ((w + 1) % 4, $urandom_range(0, 3));
      end
      for (int s = 0; s < 4; s++) begin
        reg_c1[s*32+:32] = 32'h8000_0000;
        reg_trim_shift[s*6+:6] = 6'($urandom_range(1, 3));
      end
    end
    finish_windows(2);
  endtask

  task automatic test_trim();
    randomize_params();
    for (int s = 0; s < 4; s++) begin
      reg_c1[s*32+:32] = 32'h1000_0000;
      reg_c2[s*32+:32] = 32'h1000_0000;
      reg_trim_base[s*16+:16] = 16'd1000;
      reg_trim_gain[s*32+:32] = 32'hFFFF_FFFF;
      reg_trim_shift[s*6+:6] = 6'd0;
      reg_trim_limit[s*48+:48] = 48'd100000;
    end

    // high samples push the trim into its upper limit
    for (int w = 0; w < 4; w++) begin
      for (int k = 0; k < 64; k++) begin
        next_cycle();
        power_random();
        if (k == 3) deposit(48'd5000, 48'd6000, 48'd7000, 48'd8000);
        if (k == 20) sample (0, 65535);
        if (k == 21) sample (1, 40000);
        if (k == 22) sample (1, 60000);
        if (k == 63) sample (2, 50000);
        if (k == 0 && w > 0) sample (3, 2000);
      end
    end

    // codes below the base and large heat push it into the lower limit
    for (int w = 0; w < 4; w++) begin
      for (int k = 0; k < 64; k++) begin
        next_cycle();
        power_random();
        if (k == 5) deposit(48'd1 << 40, 48'd1 << 41, 48'd1 << 42, 48'd1 << 43);
        if (k == 30) sample (k % 4, 10);
        if (k == 31) sample (1, 999);
        if (k == 32) sample (2, 0);
        if (k == 33 && w % 2 == 0) sample (3, 500);
      end
    end

    // a large negative trim outlasts the heat, so the model clamps at zero
    for (int s = 0; s < 4; s++) begin
      reg_trim_limit[s*48+:48] = MAX48;
      reg_trim_gain[s*32+:32]  = 32'd0;
    end
    for (int k = 0; k < 64; k++) begin
      next_cycle();
      if (k == 1) deposit(48'd1 << 46, 48'd1 << 46, 48'd1 << 46, 48'd1 << 46);
      if (k == 50) sample (0, 0);
      if (k == 51) sample (1, 0);
      if (k == 52) sample (2, 0);
      if (k == 53) sample (3, 0);
    end
    for (int s = 0; s < 4; s++) begin
      reg_c1[s*32+:32] = 32'hFFFF_FFFF;
      reg_c2[s*32+:32] = 32'hFFFF_FFFF;
    end
    finish_windows(3);

    // saturated heat with a positive trim clamps at the top
    for (int s = 0; s < 4; s++) begin
      reg_c1[s*32+:32] = 32'd0;
      reg_c2[s*32+:32] = 32'd0;
      reg_trim_base[s*16+:16] = 16'd0;
      reg_trim_gain[s*32+:32] = 32'hFFFF_FFFF;
    end
    for (int w = 0; w < 4; w++) begin
      for (int k = 0; k < 64; k++) begin
        next_cycle();
        power_random();
        if (k == 9) deposit(MAX48, MAX48, MAX48, MAX48);
        if (k == 44) sample (k % 4, 65535);
      end
    end
    run_random(64 * 6, 10, 20, 0);
    finish_windows(2);
  endtask

  // parameters change while the pass of the previous window runs
  task automatic test_commit();
    randomize_params();
    for (int w = 0; w < 16; w++) begin
      for (int k = 0; k < 64; k++) begin
        next_cycle();
        power_random();
        if (k <= 40 || k == 63) randomize_params();
        if ($urandom_range(0, 5) == 0) deposit_random();
        if ($urandom_range(0, 5) == 0) sample ($urandom_range(0, 3), $urandom);
      end
    end
    finish_windows(2);
  endtask

  task automatic test_random();
    randomize_params();
    run_random(20000, 12, 15, 2);
    finish_windows(2);
  endtask

  task automatic require(input int point, input string name);
    if (!covered[0][point]) begin
      $error("%s: coverage point %s was not reached", test_name, name);
      missed++;
    end
  endtask

  initial begin
    adm_dep_valid = 1'b0;
    adm_dep_pulse = '0;
    gen_power_en = '0;
    therm_valid = 1'b0;
    therm_stage = '0;
    therm_code = '0;
    reg_c1 = '0;
    reg_c2 = '0;
    reg_bias = '0;
    reg_trim_base = '0;
    reg_trim_gain = '0;
    reg_trim_shift = '0;
    reg_trim_limit = '0;
    cyc = -1;
    missed = 0;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    $display("test %s seed %0d", test_name, seed);

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    case (test_name)
      "deposits": test_deposits();
      "saturation": test_saturation();
      "coefficients": test_coefficients();
      "ties": test_ties();
      "trim": test_trim();
      "commit": test_commit();
      "random": test_random();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    case (test_name)
      "deposits": begin
        require(COV_DEP_FIRST, "deposit in the first cycle");
        require(COV_DEP_CLOSE, "deposit in the close cycle");
        require(COV_DEP_MULTI, "several deposits in a window");
        require(COV_DEP_BIAS, "deposit in the bias cycle");
        require(COV_DEP_PUBLISH, "deposit in the publish cycle");
        require(COV_POWER_TOGGLE, "power changing every cycle");
      end
      "saturation": begin
        require(COV_SAT_PEND, "saturated D");
        require(COV_SAT_H1, "saturated H1");
        require(COV_SAT_H2, "saturated H2");
        require(COV_SAT_OPEN, "saturated window sum");
        require(COV_MODEL_MAX, "model clamped at the top");
      end
      "coefficients": begin
        require(COV_C1_ZERO, "c1 = 0");
        require(COV_C1_MAX, "c1 = 2^32 - 1");
      end
      "ties": begin
        require(COV_TIE_OUT, "tie in out1 or out2");
        require(COV_TIE_BIAS, "tie in bias_w");
        require(COV_TIE_TRIM, "tie in the trim step");
        require(COV_SOME_STAGES, "samples on some stages");
      end
      "trim": begin
        require(COV_CLAMP_HIGH, "trim clamped high");
        require(COV_CLAMP_LOW, "trim clamped low");
        require(COV_BELOW_BASE, "sample below base");
        require(COV_MULTI_SAMPLE, "several samples in a window");
        require(COV_SOME_STAGES, "samples on some stages");
        require(COV_MODEL_ZERO, "model clamped at zero");
        require(COV_SAMPLE_CLOSE, "sample in the close cycle");
      end
      "commit": require(COV_PARAM_IN_PASS, "parameter change during a pass");
      default:  ;
    endcase

    begin
      int total;
      total = missed;
      for (int g = 0; g < NUM_CFG; g++) total += errors[g];
      $display("%0d cycles, %0d errors, coverage %b", cyc + 1, total, covered[0]);
      if (total == 0) $display("TEST PASSED");
      else $error("TEST FAILED");
    end
    $finish;
  end

endmodule
