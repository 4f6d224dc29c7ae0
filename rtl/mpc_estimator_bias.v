module mpc_estimator_bias (
    clk,
    est_count_xy_s1,
    est_count_flux_s1,
    est_count_ro_s1,
    est_keep_xy_s1,
    est_keep_flux_s1,
    est_keep_ro_s1,
    est_prev_length_s1,
    est_length_s3,
    est_count_xy_s3,
    est_count_flux_s3,
    est_count_ro_s3,
    reg_bias,
    reg_lead,
    est_bias_s10,
    est_kept_s10,
    est_reach_s10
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
  localparam REACH_W = LEAD_W + 1;
  localparam GAP_W = LEN_W + 2;
  localparam [LEN_W-1:0] KEEP_LENGTH_MIN = 24;
  localparam [4:0] REACH_MARGIN = 24;

  input wire clk;
  input wire [CNT_W-1:0] est_count_xy_s1;
  input wire [CNT_W-1:0] est_count_flux_s1;
  input wire [CNT_W-1:0] est_count_ro_s1;
  input wire [CNT_W-1:0] est_keep_xy_s1;
  input wire [CNT_W-1:0] est_keep_flux_s1;
  input wire [CNT_W-1:0] est_keep_ro_s1;
  input wire [LEN_W-1:0] est_prev_length_s1;
  input wire [LEN_W-1:0] est_length_s3;
  input wire [CNT_W-1:0] est_count_xy_s3;
  input wire [CNT_W-1:0] est_count_flux_s3;
  input wire [CNT_W-1:0] est_count_ro_s3;
  input wire [BIAS_TABLE_W-1:0] reg_bias;
  input wire [LEAD_W-1:0] reg_lead;
  output wire [STAGE_E_W-1:0] est_bias_s10;
  output wire [STAGE_E_W-1:0] est_kept_s10;
  output reg [REACH_W-1:0] est_reach_s10;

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

  // kept estimate GK, taken from the close token two stages ahead of G so that its two
  // products can go on consecutive stages and the record still leaves with G
  function [2*SB_W-1:0] compress;
    input [SB_W-1:0] row_a;
    input [SB_W-1:0] row_b;
    input [SB_W-1:0] row_c;
    compress = {row_a ^ row_b ^ row_c, ((row_a & row_b) | (row_a & row_c) | (row_b & row_c)) << 1};
  endfunction

  // kept and woken channels, none kept behind a layer shorter than 24 cycles
  wire est_prev_short = (est_prev_length_s1 < KEEP_LENGTH_MIN);
  wire [CNT_W-1:0] est_keep_xy = est_prev_short ? {CNT_W{1'b0}} : est_keep_xy_s1;
  wire [CNT_W-1:0] est_keep_flux = est_prev_short ? {CNT_W{1'b0}} : est_keep_flux_s1;
  wire [CNT_W-1:0] est_keep_ro = est_prev_short ? {CNT_W{1'b0}} : est_keep_ro_s1;

  reg [CNT_W-1:0] est_kept_xy_s2;
  reg [CNT_W-1:0] est_kept_flux_s2;
  reg [CNT_W-1:0] est_kept_ro_s2;
  reg [CNT_W-1:0] est_wake_xy_s2;
  reg [CNT_W-1:0] est_wake_flux_s2;
  reg [CNT_W-1:0] est_wake_ro_s2;
  reg [LEN_W-1:0] est_prev_length_s2;
  reg est_prev_short_s2;

  always @(posedge clk) begin
    est_kept_xy_s2 <= est_keep_xy;
    est_kept_flux_s2 <= est_keep_flux;
    est_kept_ro_s2 <= est_keep_ro;
    est_wake_xy_s2 <= est_count_xy_s1 - est_keep_xy;
    est_wake_flux_s2 <= est_count_flux_s1 - est_keep_flux;
    est_wake_ro_s2 <= est_count_ro_s1 - est_keep_ro;
    est_prev_length_s2 <= est_prev_length_s1;
    est_prev_short_s2 <= est_prev_short;
  end

  // wake window V = 32 * (ceil(m / 4) + 1) and LEAD + 24 - Lp
  wire [COUNT_SUM_W-1:0] est_wake_count = {2'b00, est_wake_xy_s2} + {2'b00, est_wake_flux_s2} +
      {2'b00, est_wake_ro_s2};
  wire [QUAD_W-1:0] est_wake_quads = {1'b0, est_wake_count[COUNT_SUM_W-1:2]} +
      {{(QUAD_W - 1) {1'b0}}, |est_wake_count[1:0]} + {{(QUAD_W - 1) {1'b0}}, 1'b1};

  reg [QUAD_W-1:0] est_wake_quads_s3;
  reg [GAP_W-1:0] est_lead_gap_s3;
  reg [CNT_W-1:0] est_kept_xy_s3;
  reg [CNT_W-1:0] est_kept_flux_s3;
  reg [CNT_W-1:0] est_kept_ro_s3;
  reg est_prev_short_s3;

  always @(posedge clk) begin
    est_wake_quads_s3 <= est_wake_quads;
    est_lead_gap_s3 <= {2'b00, reg_lead} + {{(GAP_W - 5) {1'b0}}, REACH_MARGIN} -
        {2'b00, est_prev_length_s2};
    est_kept_xy_s3 <= est_kept_xy_s2;
    est_kept_flux_s3 <= est_kept_flux_s2;
    est_kept_ro_s3 <= est_kept_ro_s2;
    est_prev_short_s3 <= est_prev_short_s2;
  end

  // BW = length + LEAD + V + BIAS_MARGIN, and the start gap LEAD + V + 24 - Lp
  wire [WINDOW_W-1:0] est_wake_window = {est_wake_quads_s3, 5'b00000};

  reg [AWAKE_W-1:0] est_wake_awake_s4;
  reg [LEN_LEAD_W-1:0] est_kept_length_s4;
  reg [LEN_LEAD_W-1:0] est_lead_window_s4;
  reg [GAP_W-1:0] est_gap_s4;
  reg est_prev_short_s4;

  always @(posedge clk) begin
    est_wake_awake_s4 <= {2'b00, est_length_s3} + {2'b00, reg_lead} +
        {{(AWAKE_W - WINDOW_W) {1'b0}}, est_wake_window + BIAS_MARGIN};
    est_kept_length_s4 <= {1'b0, est_length_s3} + {{(LEN_LEAD_W - WINDOW_W) {1'b0}}, BIAS_MARGIN};
    est_lead_window_s4 <= {1'b0, reg_lead} + {{(LEN_LEAD_W - WINDOW_W) {1'b0}}, est_wake_window};
    est_gap_s4 <= est_lead_gap_s3 + {{(GAP_W - WINDOW_W) {1'b0}}, est_wake_window};
    est_prev_short_s4 <= est_prev_short_s3;
  end

  // BK = length + BIAS_MARGIN + min(max(gap, 0), LEAD + V). The gap exceeds LEAD + V exactly
  // when Lp is under 24, so the flag picks the upper bound and the sign the lower.
  wire [LEN_LEAD_W-1:0] est_gap_bound = est_prev_short_s4 ? est_lead_window_s4 :
      est_gap_s4[GAP_W-1] ? {LEN_LEAD_W{1'b0}} : est_gap_s4[LEN_LEAD_W-1:0];

  reg [AWAKE_W-1:0] est_kept_awake_s5;
  reg [WINDOWS_W-1:0] est_wake_windows_s5;
  reg [WINDOWS_W-1:0] est_wake_windows_s6;
  reg [WINDOWS_W-1:0] est_wake_windows_s7;
  reg [WINDOWS_W-1:0] est_wake_windows_s8;
  reg [WINDOWS_W-1:0] est_wake_windows_s9;

  always @(posedge clk) begin
    est_kept_awake_s5   <= {1'b0, est_kept_length_s4} + {1'b0, est_gap_bound};
    est_wake_windows_s5 <= {1'b0, est_wake_awake_s4[AWAKE_W-1:WINDOW_LOG2]} + EXTRA_WINDOWS;
    est_wake_windows_s6 <= est_wake_windows_s5;
    est_wake_windows_s7 <= est_wake_windows_s6;
    est_wake_windows_s8 <= est_wake_windows_s7;
    est_wake_windows_s9 <= est_wake_windows_s8;
  end

  // reach LEAD + V + 24, which never wraps in 17 bits
  reg [QUAD_W-1:0] est_wake_quads_s4;
  reg [QUAD_W-1:0] est_wake_quads_s5;
  reg [QUAD_W-1:0] est_wake_quads_s6;
  reg [QUAD_W-1:0] est_wake_quads_s7;
  reg [QUAD_W-1:0] est_wake_quads_s8;
  reg [QUAD_W-1:0] est_wake_quads_s9;

  always @(posedge clk) begin
    est_wake_quads_s4 <= est_wake_quads_s3;
    est_wake_quads_s5 <= est_wake_quads_s4;
    est_wake_quads_s6 <= est_wake_quads_s5;
    est_wake_quads_s7 <= est_wake_quads_s6;
    est_wake_quads_s8 <= est_wake_quads_s7;
    est_wake_quads_s9 <= est_wake_quads_s8;
    est_reach_s10 <= {1'b0, reg_lead} + {{(REACH_W - WINDOW_W) {1'b0}}, est_wake_quads_s9,
        REACH_MARGIN};
  end

  wire [BYTE_W-1:0] est_wake_awake_byte0 = est_wake_awake_s4[BYTE_W-1:0];
  wire [BYTE_W-1:0] est_wake_awake_byte1 = est_wake_awake_s4[2*BYTE_W-1:BYTE_W];
  wire [AWAKE_TOP_W-1:0] est_wake_awake_top = est_wake_awake_s4[AWAKE_W-1:2*BYTE_W];
  wire [BYTE_W-1:0] est_kept_awake_byte0 = est_kept_awake_s5[BYTE_W-1:0];
  wire [BYTE_W-1:0] est_kept_awake_byte1 = est_kept_awake_s5[2*BYTE_W-1:BYTE_W];
  wire [AWAKE_TOP_W-1:0] est_kept_awake_top = est_kept_awake_s5[AWAKE_W-1:2*BYTE_W];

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

      // woken power XW, then kept power XK a stage later
      reg [TERM_W-1:0] est_wake_term_xy_s3;
      reg [TERM_W-1:0] est_wake_term_flux_s3;
      reg [TERM_W-1:0] est_wake_term_ro_s3;

      always @(posedge clk) begin
        est_wake_term_xy_s3   <= est_wake_xy_s2 * bias_xy;
        est_wake_term_flux_s3 <= est_wake_flux_s2 * bias_flux;
        est_wake_term_ro_s3   <= est_wake_ro_s2 * bias_ro;
      end

      reg [ SUM_W-1:0] est_wake_power_s4;
      reg [TERM_W-1:0] est_kept_term_xy_s4;
      reg [TERM_W-1:0] est_kept_term_flux_s4;
      reg [TERM_W-1:0] est_kept_term_ro_s4;

      always @(posedge clk) begin
        est_wake_power_s4 <= {2'b00, est_wake_term_xy_s3} + {2'b00, est_wake_term_flux_s3} +
            {2'b00, est_wake_term_ro_s3};
        est_kept_term_xy_s4 <= est_kept_xy_s3 * bias_xy;
        est_kept_term_flux_s4 <= est_kept_flux_s3 * bias_flux;
        est_kept_term_ro_s4 <= est_kept_ro_s3 * bias_ro;
      end

      // XW * BW as the rows of G's product
      wire [BYTE_W-1:0] est_wake_power_byte0 = est_wake_power_s4[BYTE_W-1:0];
      wire [BYTE_W-1:0] est_wake_power_byte1 = est_wake_power_s4[2*BYTE_W-1:BYTE_W];
      wire [POWER_TOP_W-1:0] est_wake_power_top = est_wake_power_s4[SUM_W-1:2*BYTE_W];
      wire [PART_W-1:0] est_wake_part00 = est_wake_power_byte0 * est_wake_awake_byte0;
      wire [PART_W-1:0] est_wake_part01 = est_wake_power_byte0 * est_wake_awake_byte1;
      wire [PART_W-1:0] est_wake_part10 = est_wake_power_byte1 * est_wake_awake_byte0;
      wire [PART_W-1:0] est_wake_part11 = est_wake_power_byte1 * est_wake_awake_byte1;
      wire [TOP_PART_W-1:0] est_wake_part20 = est_wake_power_top * est_wake_awake_byte0;
      wire [TOP_PART_W-1:0] est_wake_part21 = est_wake_power_top * est_wake_awake_byte1;

      reg [2*PART_W-1:0] est_wake_row_a_s5;
      reg [PART_W+TOP_PART_W-1:0] est_wake_row_b_s5;
      reg [PART_W-1:0] est_wake_row_c_s5;
      reg [TOP_PART_W-1:0] est_wake_row_d_s5;
      reg [TOP_PP_W-1:0] est_wake_row_e_s5;
      reg [SUM_W-1:0] est_kept_power_s5;

      always @(posedge clk) begin
        est_wake_row_a_s5 <= {est_wake_part11, est_wake_part00};
        est_wake_row_b_s5 <= {est_wake_part21, est_wake_part10};
        est_wake_row_c_s5 <= est_wake_part01;
        est_wake_row_d_s5 <= est_wake_part20;
        est_wake_row_e_s5 <= est_wake_power_s4 * est_wake_awake_top;
        est_kept_power_s5 <= {2'b00, est_kept_term_xy_s4} + {2'b00, est_kept_term_flux_s4} +
            {2'b00, est_kept_term_ro_s4};
      end

      // XW * BW reduced to two rows while the rows of XK * BK are formed
      wire [SB_W-1:0] est_wake_term_a = {{(SB_W - 2 * PART_W) {1'b0}}, est_wake_row_a_s5};
      wire [SB_W-1:0] est_wake_term_b = {
        {(SB_W - PART_W - TOP_PART_W - BYTE_W) {1'b0}}, est_wake_row_b_s5, {BYTE_W{1'b0}}
      };
      wire [SB_W-1:0] est_wake_term_c = {
        {(SB_W - PART_W - BYTE_W) {1'b0}}, est_wake_row_c_s5, {BYTE_W{1'b0}}
      };
      wire [SB_W-1:0] est_wake_term_d = {
        {(SB_W - TOP_PART_W - PART_W) {1'b0}}, est_wake_row_d_s5, {PART_W{1'b0}}
      };
      wire [SB_W-1:0] est_wake_term_e = {
        {(SB_W - TOP_PP_W - PART_W) {1'b0}}, est_wake_row_e_s5, {PART_W{1'b0}}
      };
      wire [2*SB_W-1:0] est_wake_abc = compress(est_wake_term_a, est_wake_term_b, est_wake_term_c);
      wire [2*SB_W-1:0] est_wake_de = compress(
          est_wake_abc[2*SB_W-1:SB_W], est_wake_term_d, est_wake_term_e
      );
      wire [2*SB_W-1:0] est_wake_two = compress(
          est_wake_de[2*SB_W-1:SB_W], est_wake_de[SB_W-1:0], est_wake_abc[SB_W-1:0]
      );

      wire [BYTE_W-1:0] est_kept_power_byte0 = est_kept_power_s5[BYTE_W-1:0];
      wire [BYTE_W-1:0] est_kept_power_byte1 = est_kept_power_s5[2*BYTE_W-1:BYTE_W];
      wire [POWER_TOP_W-1:0] est_kept_power_top = est_kept_power_s5[SUM_W-1:2*BYTE_W];
      wire [PART_W-1:0] est_kept_part00 = est_kept_power_byte0 * est_kept_awake_byte0;
      wire [PART_W-1:0] est_kept_part01 = est_kept_power_byte0 * est_kept_awake_byte1;
      wire [PART_W-1:0] est_kept_part10 = est_kept_power_byte1 * est_kept_awake_byte0;
      wire [PART_W-1:0] est_kept_part11 = est_kept_power_byte1 * est_kept_awake_byte1;
      wire [TOP_PART_W-1:0] est_kept_part20 = est_kept_power_top * est_kept_awake_byte0;
      wire [TOP_PART_W-1:0] est_kept_part21 = est_kept_power_top * est_kept_awake_byte1;

      reg [2*SB_W-1:0] est_wake_two_s6;
      reg [2*PART_W-1:0] est_kept_row_a_s6;
      reg [PART_W+TOP_PART_W-1:0] est_kept_row_b_s6;
      reg [PART_W-1:0] est_kept_row_c_s6;
      reg [TOP_PART_W-1:0] est_kept_row_d_s6;
      reg [TOP_PP_W-1:0] est_kept_row_e_s6;

      always @(posedge clk) begin
        est_wake_two_s6   <= est_wake_two;
        est_kept_row_a_s6 <= {est_kept_part11, est_kept_part00};
        est_kept_row_b_s6 <= {est_kept_part21, est_kept_part10};
        est_kept_row_c_s6 <= est_kept_part01;
        est_kept_row_d_s6 <= est_kept_part20;
        est_kept_row_e_s6 <= est_kept_power_s5 * est_kept_awake_top;
      end

      // seven rows to two, with carries out of the top dropped as the sum is below 2^40
      wire [SB_W-1:0] est_kept_term_a = {{(SB_W - 2 * PART_W) {1'b0}}, est_kept_row_a_s6};
      wire [SB_W-1:0] est_kept_term_b = {
        {(SB_W - PART_W - TOP_PART_W - BYTE_W) {1'b0}}, est_kept_row_b_s6, {BYTE_W{1'b0}}
      };
      wire [SB_W-1:0] est_kept_term_c = {
        {(SB_W - PART_W - BYTE_W) {1'b0}}, est_kept_row_c_s6, {BYTE_W{1'b0}}
      };
      wire [SB_W-1:0] est_kept_term_d = {
        {(SB_W - TOP_PART_W - PART_W) {1'b0}}, est_kept_row_d_s6, {PART_W{1'b0}}
      };
      wire [SB_W-1:0] est_kept_term_e = {
        {(SB_W - TOP_PP_W - PART_W) {1'b0}}, est_kept_row_e_s6, {PART_W{1'b0}}
      };
      wire [2*SB_W-1:0] est_kept_first_a = compress(
          est_kept_term_a, est_kept_term_b, est_kept_term_c
      );
      wire [2*SB_W-1:0] est_kept_first_b = compress(
          est_kept_term_d, est_kept_term_e, est_wake_two_s6[2*SB_W-1:SB_W]
      );
      wire [2*SB_W-1:0] est_kept_second = compress(
          est_kept_first_a[2*SB_W-1:SB_W],
          est_kept_first_a[SB_W-1:0],
          est_kept_first_b[2*SB_W-1:SB_W]
      );
      wire [2*SB_W-1:0] est_kept_third = compress(
          est_kept_second[2*SB_W-1:SB_W], est_kept_second[SB_W-1:0], est_kept_first_b[SB_W-1:0]
      );

      reg [2*SB_W-1:0] est_kept_two_s7;

      always @(posedge clk) begin
        est_kept_two_s7 <= compress(est_kept_third[2*SB_W-1:SB_W], est_kept_third[SB_W-1:0],
                                    est_wake_two_s6[SB_W-1:0]);
      end

      // carry propagate in two stages, as for G
      wire [SB_W-1:0] est_kept_sum_s7 = est_kept_two_s7[2*SB_W-1:SB_W];
      wire [SB_W-1:0] est_kept_carry_s7 = est_kept_two_s7[SB_W-1:0];

      reg [SB_LOW_W-1:0] est_kept_low_s8;
      reg est_kept_low_carry_s8;
      reg [SB_W-1:SB_LOW_W] est_kept_sum_high_s8;
      reg [SB_W-1:SB_LOW_W] est_kept_carry_high_s8;

      always @(posedge clk) begin
        {est_kept_low_carry_s8, est_kept_low_s8} <= {1'b0, est_kept_sum_s7[SB_LOW_W-1:0]} +
            {1'b0, est_kept_carry_s7[SB_LOW_W-1:0]};
        est_kept_sum_high_s8 <= est_kept_sum_s7[SB_W-1:SB_LOW_W];
        est_kept_carry_high_s8 <= est_kept_carry_s7[SB_W-1:SB_LOW_W];
      end

      reg [SB_W-1:0] est_kept_energy_s9;

      always @(posedge clk) begin
        est_kept_energy_s9[SB_LOW_W-1:0] <= est_kept_low_s8;
        est_kept_energy_s9[SB_W-1:SB_LOW_W] <= est_kept_sum_high_s8 + est_kept_carry_high_s8 +
            {{(SB_W - SB_LOW_W - 1) {1'b0}}, est_kept_low_carry_s8};
      end

      // X = XK + XW, so G's flag also zeroes GK
      wire est_kept_round_up = |est_kept_energy_s9[BIAS_FRAC-1:0];

      reg [G_W-1:0] est_kept_estimate_s10;

      always @(posedge clk) begin
        est_kept_estimate_s10 <= {1'b0, est_kept_energy_s9[SB_W-1:BIAS_FRAC]} +
            {{(G_W - WINDOWS_W) {1'b0}}, est_wake_windows_s9 & {WINDOWS_W{est_live_s9}}} +
            {{(G_W - 1) {1'b0}}, est_kept_round_up};
      end

      // GK never exceeds G, so it stays below the 48-bit limit as well
      assign est_kept_s10[stage*E_W+:E_W] = {{(E_W - G_W) {1'b0}}, est_kept_estimate_s10};
    end
  endgenerate

endmodule
