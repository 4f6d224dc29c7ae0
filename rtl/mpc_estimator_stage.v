module mpc_estimator_stage (
    clk,
    rst_n,
    int_est_channel,
    reg_coef,
    est_ad_s4,
    reg_shift,
    est_pulse_s10,
    est_close_s10,
    est_layer_energy,
    est_lifetime
);

  `include "mpc_params.vh"

  localparam SQ_W = 2 * AMP_W - 1;
  localparam AD_W = SQ_W + DUR_W;
  localparam BYTE_W = 8;
  localparam PART_W = 2 * BYTE_W;
  localparam TOP_BYTE_W = AD_W - 5 * BYTE_W;
  localparam TOP_PART_W = TOP_BYTE_W + BYTE_W;
  localparam COEF_LOW_W = 16;
  localparam COEF_TOP_W = COEF_W - COEF_LOW_W;
  localparam ROW_A_W = 3 * PART_W + TOP_PART_W;
  localparam ROW_B_W = 2 * PART_W;
  localparam ROW_C_W = 2 * PART_W + TOP_PART_W;
  localparam ROW_D_W = 3 * PART_W;
  localparam PROD_W = 64;
  localparam LOW_W = 16;
  localparam MID_W = 40;
  localparam E_HALF_W = E_W / 2;

  input wire clk;
  input wire rst_n;
  input wire [CH_W-1:0] int_est_channel;
  input wire [NUM_CH*COEF_W-1:0] reg_coef;
  input wire [AD_W-1:0] est_ad_s4;
  input wire [SHIFT_W-1:0] reg_shift;
  input wire est_pulse_s10;
  input wire est_close_s10;
  output reg [E_W-1:0] est_layer_energy;
  output reg [E_W-1:0] est_lifetime;

  // coefficient lookup
  wire [COEF_W-1:0] est_coef_row[0:NUM_CH-1];

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CH; channel = channel + 1) begin : g_row
      assign est_coef_row[channel] = reg_coef[channel*COEF_W+:COEF_W];
    end
  endgenerate

  reg [COEF_W-1:0] est_coef_s1;
  reg [COEF_W-1:0] est_coef_s2;
  reg [COEF_W-1:0] est_coef_s3;
  reg [COEF_W-1:0] est_coef_s4;

  always @(posedge clk) begin
    est_coef_s1 <= est_coef_row[int_est_channel];
    est_coef_s2 <= est_coef_s1;
    est_coef_s3 <= est_coef_s2;
    est_coef_s4 <= est_coef_s3;
  end

  // 8 x 8 products of the coefficient bytes and the bytes of |a|^2 * d, packed four to a row
  // where they do not overlap
  wire [BYTE_W-1:0] est_coef_byte0 = est_coef_s4[BYTE_W-1:0];
  wire [BYTE_W-1:0] est_coef_byte1 = est_coef_s4[COEF_LOW_W-1:BYTE_W];
  wire [BYTE_W-1:0] est_ad_byte[0:4];
  wire [TOP_BYTE_W-1:0] est_ad_top = est_ad_s4[AD_W-1:5*BYTE_W];
  wire [PART_W-1:0] est_part0[0:4];
  wire [PART_W-1:0] est_part1[0:4];
  wire [TOP_PART_W-1:0] est_top_part0 = est_ad_top * est_coef_byte0;
  wire [TOP_PART_W-1:0] est_top_part1 = est_ad_top * est_coef_byte1;

  genvar slice;
  generate
    for (slice = 0; slice < 5; slice = slice + 1) begin : g_slice
      assign est_ad_byte[slice] = est_ad_s4[slice*BYTE_W+:BYTE_W];
      assign est_part0[slice]   = est_ad_byte[slice] * est_coef_byte0;
      assign est_part1[slice]   = est_ad_byte[slice] * est_coef_byte1;
    end
  endgenerate

  reg [ROW_A_W-1:0] est_row_a_s5;
  reg [ROW_B_W-1:0] est_row_b_s5;
  reg [ROW_C_W-1:0] est_row_c_s5;
  reg [ROW_D_W-1:0] est_row_d_s5;
  reg [AD_W-1:0] est_ad_s5;
  reg [COEF_TOP_W-1:0] est_coef_top_s5;

  always @(posedge clk) begin
    est_row_a_s5 <= {est_top_part1, est_part0[4], est_part0[2], est_part0[0]};
    est_row_b_s5 <= {est_part1[3], est_part1[1]};
    est_row_c_s5 <= {est_top_part0, est_part0[3], est_part0[1]};
    est_row_d_s5 <= {est_part1[4], est_part1[2], est_part1[0]};
    est_ad_s5 <= est_ad_s4;
    est_coef_top_s5 <= est_coef_s4[COEF_W-1:COEF_LOW_W];
  end

  // rows at bits 0, 16, 8 and 8, top coefficient bits as shift-adds
  wire [PROD_W-1:0] est_term_row_a = {{(PROD_W - ROW_A_W) {1'b0}}, est_row_a_s5};
  wire [PROD_W-1:0] est_term_row_b = {
    {(PROD_W - ROW_B_W - PART_W) {1'b0}}, est_row_b_s5, {PART_W{1'b0}}
  };
  wire [PROD_W-1:0] est_term_row_c = {
    {(PROD_W - ROW_C_W - BYTE_W) {1'b0}}, est_row_c_s5, {BYTE_W{1'b0}}
  };
  wire [PROD_W-1:0] est_term_row_d = {
    {(PROD_W - ROW_D_W - BYTE_W) {1'b0}}, est_row_d_s5, {BYTE_W{1'b0}}
  };
  wire [PROD_W-1:0] est_term_bit16 = est_coef_top_s5[0] ? {1'b0, est_ad_s5, {COEF_LOW_W{1'b0}}} : {PROD_W{1'b0}};
  wire [PROD_W-1:0] est_term_bit17 = est_coef_top_s5[1] ? {est_ad_s5, {(COEF_LOW_W + 1) {1'b0}}} : {PROD_W{1'b0}};

  // carry-save reduction
  // carries out of bit 63 are dropped because the product is below 2^64
  wire [PROD_W-1:0] est_rows_sum = est_term_row_a ^ est_term_row_b ^ est_term_row_c;
  wire [PROD_W-1:0] est_rows_carry = ((est_term_row_a & est_term_row_b) |
      (est_term_row_a & est_term_row_c) | (est_term_row_b & est_term_row_c)) << 1;
  wire [PROD_W-1:0] est_shift_sum = est_term_row_d ^ est_term_bit16 ^ est_term_bit17;
  wire [PROD_W-1:0] est_shift_carry = ((est_term_row_d & est_term_bit16) |
      (est_term_row_d & est_term_bit17) | (est_term_bit16 & est_term_bit17)) << 1;
  wire [PROD_W-1:0] est_csa_sum = est_rows_sum ^ est_rows_carry ^ est_shift_sum;
  wire [PROD_W-1:0] est_csa_carry = ((est_rows_sum & est_rows_carry) |
      (est_rows_sum & est_shift_sum) | (est_rows_carry & est_shift_sum)) << 1;

  // The carry-propagate add runs over three stages (16, 24 and 24 bits) with the carries
  // registered between them, so synthesis cannot merge it back into one long adder.
  wire [PROD_W-1:0] est_final_sum = est_csa_sum ^ est_csa_carry ^ est_shift_carry;
  wire [PROD_W-1:0] est_final_carry = ((est_csa_sum & est_csa_carry) | (est_csa_sum & est_shift_carry) |
      (est_csa_carry & est_shift_carry)) << 1;

  reg [LOW_W-1:0] est_prod_low_s6;
  reg est_prod_carry_s6;
  reg [PROD_W-1:LOW_W] est_sum_s6;
  reg [PROD_W-1:LOW_W] est_carry_s6;

  always @(posedge clk) begin
    {est_prod_carry_s6, est_prod_low_s6} <= {1'b0, est_final_sum[LOW_W-1:0]} +
        {1'b0, est_final_carry[LOW_W-1:0]};
    est_sum_s6 <= est_final_sum[PROD_W-1:LOW_W];
    est_carry_s6 <= est_final_carry[PROD_W-1:LOW_W];
  end

  reg [MID_W-1:0] est_prod_low_s7;
  reg est_prod_carry_s7;
  reg [PROD_W-1:MID_W] est_sum_high_s7;
  reg [PROD_W-1:MID_W] est_carry_high_s7;

  always @(posedge clk) begin
    est_prod_low_s7[LOW_W-1:0] <= est_prod_low_s6;
    {est_prod_carry_s7, est_prod_low_s7[MID_W-1:LOW_W]} <= {1'b0, est_sum_s6[MID_W-1:LOW_W]} +
        {1'b0, est_carry_s6[MID_W-1:LOW_W]} + {{(MID_W - LOW_W) {1'b0}}, est_prod_carry_s6};
    est_sum_high_s7 <= est_sum_s6[PROD_W-1:MID_W];
    est_carry_high_s7 <= est_carry_s6[PROD_W-1:MID_W];
  end

  reg [PROD_W-1:0] est_prod_s8;

  always @(posedge clk) begin
    est_prod_s8[MID_W-1:0] <= est_prod_low_s7;
    est_prod_s8[PROD_W-1:MID_W] <= est_sum_high_s7 + est_carry_high_s7 +
        {{(PROD_W - MID_W - 1) {1'b0}}, est_prod_carry_s7};
  end

  // shift with guard and sticky
  wire [PROD_W-1:0] est_kept;
  wire [PROD_W-1:0] est_dropped;

  assign {est_kept, est_dropped} = {est_prod_s8, {PROD_W{1'b0}}} >> reg_shift;

  reg [E_W-1:0] est_kept_s9;
  reg est_low_ones_s9;
  reg est_over_s9;
  reg est_guard_s9;
  reg est_sticky_s9;

  always @(posedge clk) begin
    est_kept_s9 <= est_kept[E_W-1:0];
    est_low_ones_s9 <= &est_kept[E_HALF_W-1:0];
    est_over_s9 <= |est_kept[PROD_W-1:E_W];
    est_guard_s9 <= est_dropped[PROD_W-1];
    est_sticky_s9 <= |est_dropped[PROD_W-2:0];
  end

  // round half to even, saturate
  // The carry into the upper half comes from a flag registered with the shift, so the two halves
  // are incremented side by side.
  wire est_round_up = est_guard_s9 & (est_sticky_s9 | est_kept_s9[0]);
  wire [E_HALF_W-1:0] est_round_low = est_kept_s9[E_HALF_W-1:0] + {{(E_HALF_W - 1) {1'b0}}, est_round_up};
  wire [E_W-E_HALF_W:0] est_round_high = {1'b0, est_kept_s9[E_W-1:E_HALF_W]} +
      {{(E_W - E_HALF_W) {1'b0}}, est_round_up & est_low_ones_s9};

  reg [E_W-1:0] est_energy_s10;

  always @(posedge clk) begin
    est_energy_s10 <= (est_over_s9 | est_round_high[E_W-E_HALF_W]) ? E_MAX :
        {est_round_high[E_W-E_HALF_W-1:0], est_round_low};
  end

  // layer and lifetime accumulators
  // Each sum is held in two halves, and the carry out of the low half enters the high half a cycle
  // later, so no 48-bit carry chain closes the loop. Addends are never negative, so a carry out of
  // the top sticks the sum at its maximum, and the sum is read with the pending carry added.
  wire [E_HALF_W-1:0] est_add_low = est_energy_s10[E_HALF_W-1:0] & {E_HALF_W{est_pulse_s10}};
  wire [E_W-E_HALF_W-1:0] est_add_high = est_energy_s10[E_W-1:E_HALF_W] &
      {(E_W - E_HALF_W) {est_pulse_s10}};

  reg [E_HALF_W-1:0] est_layer_low_q;
  reg [E_W-E_HALF_W-1:0] est_layer_high_q;
  reg est_layer_carry_q;
  reg est_layer_full_q;
  reg [E_HALF_W-1:0] est_life_low_q;
  reg [E_W-E_HALF_W-1:0] est_life_high_q;
  reg est_life_carry_q;
  reg est_life_full_q;

  wire [E_HALF_W:0] est_layer_low_sum = {1'b0, est_layer_low_q} + {1'b0, est_add_low};
  wire [E_W-E_HALF_W:0] est_layer_high_sum = {1'b0, est_layer_high_q} + {1'b0, est_add_high} +
      {{(E_W - E_HALF_W) {1'b0}}, est_layer_carry_q};
  wire [E_HALF_W:0] est_life_low_sum = {1'b0, est_life_low_q} + {1'b0, est_add_low};
  wire [E_W-E_HALF_W:0] est_life_high_sum = {1'b0, est_life_high_q} + {1'b0, est_add_high} +
      {{(E_W - E_HALF_W) {1'b0}}, est_life_carry_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_layer_low_q   <= {E_HALF_W{1'b0}};
      est_layer_high_q  <= {(E_W - E_HALF_W) {1'b0}};
      est_layer_carry_q <= 1'b0;
      est_layer_full_q  <= 1'b0;
    end else if (est_close_s10) begin
      est_layer_low_q   <= {E_HALF_W{1'b0}};
      est_layer_high_q  <= {(E_W - E_HALF_W) {1'b0}};
      est_layer_carry_q <= 1'b0;
      est_layer_full_q  <= 1'b0;
    end else begin
      est_layer_low_q   <= est_layer_low_sum[E_HALF_W-1:0];
      est_layer_high_q  <= est_layer_high_sum[E_W-E_HALF_W-1:0];
      est_layer_carry_q <= est_layer_low_sum[E_HALF_W];
      est_layer_full_q  <= est_layer_full_q | est_layer_high_sum[E_W-E_HALF_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_life_low_q   <= {E_HALF_W{1'b0}};
      est_life_high_q  <= {(E_W - E_HALF_W) {1'b0}};
      est_life_carry_q <= 1'b0;
      est_life_full_q  <= 1'b0;
    end else begin
      est_life_low_q   <= est_life_low_sum[E_HALF_W-1:0];
      est_life_high_q  <= est_life_high_sum[E_W-E_HALF_W-1:0];
      est_life_carry_q <= est_life_low_sum[E_HALF_W];
      est_life_full_q  <= est_life_full_q | est_life_high_sum[E_W-E_HALF_W];
    end
  end

  // sums with the pending carry
  wire [E_W-E_HALF_W:0] est_layer_top = {1'b0, est_layer_high_q} +
      {{(E_W - E_HALF_W) {1'b0}}, est_layer_carry_q};
  wire [E_W-E_HALF_W:0] est_life_top = {1'b0, est_life_high_q} +
      {{(E_W - E_HALF_W) {1'b0}}, est_life_carry_q};

  always @(*) begin
    est_layer_energy = (est_layer_full_q | est_layer_top[E_W-E_HALF_W]) ? E_MAX :
        {est_layer_top[E_W-E_HALF_W-1:0], est_layer_low_q};
    est_lifetime = (est_life_full_q | est_life_top[E_W-E_HALF_W]) ? E_MAX :
        {est_life_top[E_W-E_HALF_W-1:0], est_life_low_q};
  end

endmodule
