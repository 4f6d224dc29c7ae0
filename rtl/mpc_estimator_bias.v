module mpc_estimator_bias (
    clk,
    est_length_s3,
    est_count_xy_s3,
    est_count_flux_s3,
    est_count_ro_s3,
    reg_bias,
    reg_lead,
    est_bias_s10
);

  `include "mpc_params.vh"

  localparam STAGE_E_W = NUM_STAGES * E_W;
  localparam BIAS_TABLE_W = NUM_STAGES * NUM_CLASS * BIAS_W;
  localparam TERM_W = CNT_W + BIAS_W;
  localparam SUM_W = TERM_W + 2;
  localparam COUNT_SUM_W = CNT_W + 2;
  localparam QUAD_W = COUNT_SUM_W - 1;
  localparam WINDOW_W = QUAD_W + 5;
  localparam LEN_LEAD_W = LEN_W + 1;
  localparam AWAKE_W = LEN_LEAD_W + 1;
  localparam BYTE_W = 8;
  localparam PART_W = 2 * BYTE_W;
  localparam POWER_TOP_W = SUM_W - 2 * BYTE_W;
  localparam TOP_PART_W = POWER_TOP_W + BYTE_W;
  localparam AWAKE_TOP_W = AWAKE_W - 2 * BYTE_W;
  localparam TOP_PP_W = SUM_W + AWAKE_TOP_W;
  localparam SB_W = SUM_W + AWAKE_W;
  localparam SB_LOW_W = 22;
  localparam G_W = SB_W - BIAS_FRAC + 1;
  localparam WINDOWS_W = AWAKE_W - WINDOW_LOG2 + 1;
  localparam GATE_DELAY = 2;
  localparam [WINDOW_W-1:0] BIAS_MARGIN = WAKE_SLACK + GATE_DELAY;
  localparam [WINDOWS_W-1:0] EXTRA_WINDOWS = 2;

  input wire clk;
  input wire [LEN_W-1:0] est_length_s3;
  input wire [CNT_W-1:0] est_count_xy_s3;
  input wire [CNT_W-1:0] est_count_flux_s3;
  input wire [CNT_W-1:0] est_count_ro_s3;
  input wire [BIAS_TABLE_W-1:0] reg_bias;
  input wire [LEAD_W-1:0] reg_lead;
  output wire [STAGE_E_W-1:0] est_bias_s10;

  // awake cycles B = length + LEAD + 32 * (ceil(n / 4) + 1) + BIAS_MARGIN
  wire [COUNT_SUM_W-1:0] est_count_sum = {2'b00, est_count_xy_s3} + {2'b00, est_count_flux_s3} +
      {2'b00, est_count_ro_s3};
  wire [QUAD_W-1:0] est_quads = {1'b0, est_count_sum[COUNT_SUM_W-1:2]} +
      {{(QUAD_W - 1) {1'b0}}, |est_count_sum[1:0]} + {{(QUAD_W - 1) {1'b0}}, 1'b1};

  reg [WINDOW_W-1:0] est_window_s4;
  reg [LEN_LEAD_W-1:0] est_len_lead_s4;

  // the margin is below 32 and only fills the zero low bits of the window
  always @(posedge clk) begin
    est_window_s4   <= {est_quads, 5'b00000} + BIAS_MARGIN;
    est_len_lead_s4 <= {1'b0, est_length_s3} + {1'b0, reg_lead};
  end

  reg [AWAKE_W-1:0] est_awake_s5;

  always @(posedge clk) begin
    est_awake_s5 <= {1'b0, est_len_lead_s4} + {{(AWAKE_W - WINDOW_W) {1'b0}}, est_window_s4};
  end

  // one LSB for each window the span can touch covers the rounding of every window's bias
  reg [WINDOWS_W-1:0] est_windows_s6;
  reg [WINDOWS_W-1:0] est_windows_s7;
  reg [WINDOWS_W-1:0] est_windows_s8;
  reg [WINDOWS_W-1:0] est_windows_s9;

  always @(posedge clk) begin
    est_windows_s6 <= {1'b0, est_awake_s5[AWAKE_W-1:WINDOW_LOG2]} + EXTRA_WINDOWS;
    est_windows_s7 <= est_windows_s6;
    est_windows_s8 <= est_windows_s7;
    est_windows_s9 <= est_windows_s8;
  end

  wire [BYTE_W-1:0] est_awake_byte0 = est_awake_s5[BYTE_W-1:0];
  wire [BYTE_W-1:0] est_awake_byte1 = est_awake_s5[2*BYTE_W-1:BYTE_W];
  wire [AWAKE_TOP_W-1:0] est_awake_top = est_awake_s5[AWAKE_W-1:2*BYTE_W];

  genvar stage;
  generate
    for (stage = 0; stage < NUM_STAGES; stage = stage + 1) begin : g_stage
      localparam BASE = stage * NUM_CLASS * BIAS_W;

      wire [BIAS_W-1:0] bias_xy = reg_bias[BASE+CLASS_XY*BIAS_W+:BIAS_W];
      wire [BIAS_W-1:0] bias_flux = reg_bias[BASE+CLASS_FLUX*BIAS_W+:BIAS_W];
      wire [BIAS_W-1:0] bias_ro = reg_bias[BASE+CLASS_RO*BIAS_W+:BIAS_W];

      // power per class
      reg  [TERM_W-1:0] est_term_xy_s4;
      reg  [TERM_W-1:0] est_term_flux_s4;
      reg  [TERM_W-1:0] est_term_ro_s4;

      always @(posedge clk) begin
        est_term_xy_s4   <= est_count_xy_s3 * bias_xy;
        est_term_flux_s4 <= est_count_flux_s3 * bias_flux;
        est_term_ro_s4   <= est_count_ro_s3 * bias_ro;
      end

      reg [SUM_W-1:0] est_power_s5;

      always @(posedge clk) begin
        est_power_s5 <= {2'b00, est_term_xy_s4} + {2'b00, est_term_flux_s4} +
            {2'b00, est_term_ro_s4};
      end

      // power times awake cycles as 8 x 8 products, the top awake bits as a small product
      wire [BYTE_W-1:0] est_power_byte0 = est_power_s5[BYTE_W-1:0];
      wire [BYTE_W-1:0] est_power_byte1 = est_power_s5[2*BYTE_W-1:BYTE_W];
      wire [POWER_TOP_W-1:0] est_power_top = est_power_s5[SUM_W-1:2*BYTE_W];
      wire [PART_W-1:0] est_part00 = est_power_byte0 * est_awake_byte0;
      wire [PART_W-1:0] est_part01 = est_power_byte0 * est_awake_byte1;
      wire [PART_W-1:0] est_part10 = est_power_byte1 * est_awake_byte0;
      wire [PART_W-1:0] est_part11 = est_power_byte1 * est_awake_byte1;
      wire [TOP_PART_W-1:0] est_part20 = est_power_top * est_awake_byte0;
      wire [TOP_PART_W-1:0] est_part21 = est_power_top * est_awake_byte1;

      // a stage with no bias power owes no rounding margin
      reg est_live_s6;
      reg est_live_s7;
      reg est_live_s8;
      reg est_live_s9;

      always @(posedge clk) begin
        est_live_s6 <= (est_power_s5 != {SUM_W{1'b0}});
        est_live_s7 <= est_live_s6;
        est_live_s8 <= est_live_s7;
        est_live_s9 <= est_live_s8;
      end

      reg [2*PART_W-1:0] est_row_a_s6;
      reg [PART_W+TOP_PART_W-1:0] est_row_b_s6;
      reg [PART_W-1:0] est_row_c_s6;
      reg [TOP_PART_W-1:0] est_row_d_s6;
      reg [TOP_PP_W-1:0] est_row_e_s6;

      always @(posedge clk) begin
        est_row_a_s6 <= {est_part11, est_part00};
        est_row_b_s6 <= {est_part21, est_part10};
        est_row_c_s6 <= est_part01;
        est_row_d_s6 <= est_part20;
        est_row_e_s6 <= est_power_s5 * est_awake_top;
      end

      // rows at bits 0, 8, 8, 16 and 16, reduced to two
      wire [SB_W-1:0] est_term_a = {{(SB_W - 2 * PART_W) {1'b0}}, est_row_a_s6};
      wire [SB_W-1:0] est_term_b = {
        {(SB_W - PART_W - TOP_PART_W - BYTE_W) {1'b0}}, est_row_b_s6, {BYTE_W{1'b0}}
      };
      wire [SB_W-1:0] est_term_c = {
        {(SB_W - PART_W - BYTE_W) {1'b0}}, est_row_c_s6, {BYTE_W{1'b0}}
      };
      wire [SB_W-1:0] est_term_d = {
        {(SB_W - TOP_PART_W - PART_W) {1'b0}}, est_row_d_s6, {PART_W{1'b0}}
      };
      wire [SB_W-1:0] est_term_e = {
        {(SB_W - TOP_PP_W - PART_W) {1'b0}}, est_row_e_s6, {PART_W{1'b0}}
      };
      wire [SB_W-1:0] est_abc_sum = est_term_a ^ est_term_b ^ est_term_c;
      wire [SB_W-1:0] est_abc_carry = ((est_term_a & est_term_b) | (est_term_a & est_term_c) |
          (est_term_b & est_term_c)) << 1;
      wire [SB_W-1:0] est_de_sum = est_abc_sum ^ est_term_d ^ est_term_e;
      wire [SB_W-1:0] est_de_carry = ((est_abc_sum & est_term_d) | (est_abc_sum & est_term_e) |
          (est_term_d & est_term_e)) << 1;

      reg [SB_W-1:0] est_sum_s7;
      reg [SB_W-1:0] est_carry_s7;

      // carries out of the top bit are dropped because the energy is below 2^43
      always @(posedge clk) begin
        est_sum_s7 <= est_de_sum ^ est_de_carry ^ est_abc_carry;
        est_carry_s7 <= ((est_de_sum & est_de_carry) | (est_de_sum & est_abc_carry) |
            (est_de_carry & est_abc_carry)) << 1;
      end

      // carry propagate in two stages with the carry registered between them
      reg [SB_LOW_W-1:0] est_energy_low_s8;
      reg est_energy_carry_s8;
      reg [SB_W-1:SB_LOW_W] est_sum_high_s8;
      reg [SB_W-1:SB_LOW_W] est_carry_high_s8;

      always @(posedge clk) begin
        {est_energy_carry_s8, est_energy_low_s8} <= {1'b0, est_sum_s7[SB_LOW_W-1:0]} +
            {1'b0, est_carry_s7[SB_LOW_W-1:0]};
        est_sum_high_s8 <= est_sum_s7[SB_W-1:SB_LOW_W];
        est_carry_high_s8 <= est_carry_s7[SB_W-1:SB_LOW_W];
      end

      reg [SB_W-1:0] est_energy_s9;

      always @(posedge clk) begin
        est_energy_s9[SB_LOW_W-1:0] <= est_energy_low_s8;
        est_energy_s9[SB_W-1:SB_LOW_W] <= est_sum_high_s8 + est_carry_high_s8 +
            {{(SB_W - SB_LOW_W - 1) {1'b0}}, est_energy_carry_s8};
      end

      // round up at 2^-8
      wire est_round_up = |est_energy_s9[BIAS_FRAC-1:0];

      reg [G_W-1:0] est_estimate_s10;

      always @(posedge clk) begin
        est_estimate_s10 <= {1'b0, est_energy_s9[SB_W-1:BIAS_FRAC]} +
            {{(G_W - WINDOWS_W) {1'b0}}, est_windows_s9 & {WINDOWS_W{est_live_s9}}} + {{(G_W - 1) {1'b0}}, est_round_up};
      end

      // the estimate stays below 2^36 for any count, so it never reaches the 48-bit limit
      assign est_bias_s10[stage*E_W+:E_W] = {{(E_W - G_W) {1'b0}}, est_estimate_s10};
    end
  endgenerate

endmodule
