module mpc_estimator (
    clk,
    rst_n,
    int_est_valid,
    int_est_close,
    int_est_desc,
    int_est_channel,
    int_est_amp,
    int_est_dur,
    int_est_length,
    int_est_count_xy,
    int_est_count_flux,
    int_est_count_ro,
    int_est_keep_xy,
    int_est_keep_flux,
    int_est_keep_ro,
    int_est_prev_length,
    int_est_seq,
    int_est_tag,
    int_est_shot,
    int_est_discard,
    reg_coef,
    reg_shift,
    reg_bias,
    reg_lead,
    est_rec_valid,
    est_rec_desc,
    est_rec_pulse,
    est_rec_bias,
    est_rec_kept,
    est_rec_reach,
    est_rec_seq,
    est_rec_tag,
    est_rec_shot,
    est_rec_discard,
    est_idle,
    est_lifetime
);

  `include "mpc_params.vh"

  localparam STAGE_E_W = NUM_STAGES * E_W;
  localparam COEF_TABLE_W = NUM_STAGES * NUM_CH * COEF_W;
  localparam BIAS_TABLE_W = NUM_STAGES * NUM_CLASS * BIAS_W;
  localparam REACH_W = LEAD_W + 1;

  input wire clk;
  input wire rst_n;
  input wire int_est_valid;
  input wire int_est_close;
  input wire [DESC_W-1:0] int_est_desc;
  input wire [CH_W-1:0] int_est_channel;
  input wire [AMP_W-1:0] int_est_amp;
  input wire [DUR_W-1:0] int_est_dur;
  input wire [LEN_W-1:0] int_est_length;
  input wire [CNT_W-1:0] int_est_count_xy;
  input wire [CNT_W-1:0] int_est_count_flux;
  input wire [CNT_W-1:0] int_est_count_ro;
  input wire [CNT_W-1:0] int_est_keep_xy;
  input wire [CNT_W-1:0] int_est_keep_flux;
  input wire [CNT_W-1:0] int_est_keep_ro;
  input wire [LEN_W-1:0] int_est_prev_length;
  input wire [SEQ_W-1:0] int_est_seq;
  input wire [TAG_W-1:0] int_est_tag;
  input wire [SHOT_W-1:0] int_est_shot;
  input wire int_est_discard;
  input wire [COEF_TABLE_W-1:0] reg_coef;
  input wire [NUM_STAGES*SHIFT_W-1:0] reg_shift;
  input wire [BIAS_TABLE_W-1:0] reg_bias;
  input wire [LEAD_W-1:0] reg_lead;
  output wire est_rec_valid;
  output wire [DESC_W-1:0] est_rec_desc;
  output wire [STAGE_E_W-1:0] est_rec_pulse;
  output wire [STAGE_E_W-1:0] est_rec_bias;
  output wire [STAGE_E_W-1:0] est_rec_kept;
  output wire [REACH_W-1:0] est_rec_reach;
  output wire [SEQ_W-1:0] est_rec_seq;
  output wire [TAG_W-1:0] est_rec_tag;
  output wire [SHOT_W-1:0] est_rec_shot;
  output wire est_rec_discard;
  output wire est_idle;
  output wire [STAGE_E_W-1:0] est_lifetime;

  localparam SQ_W = 2 * AMP_W - 1;
  localparam AD_W = SQ_W + DUR_W;
  localparam BYTE_W = 8;
  localparam PART_W = 2 * BYTE_W;
  localparam SQ_TOP_W = SQ_W - 3 * BYTE_W;
  localparam SQ_TOP_PART_W = SQ_TOP_W + BYTE_W;
  localparam AD_LOW_W = 24;
  localparam LAST_STAGE = 10;
  localparam BIAS_TAP = 3;
  localparam META_W = DESC_W + SEQ_W + TAG_W + SHOT_W + 1;
  localparam SIZE_W = LEN_W + 3 * CNT_W;
  localparam KEEP_W = LEN_W + 3 * CNT_W;

  integer index;

  // token kind per pipeline stage
  reg [LAST_STAGE:1] est_pulse_s;
  reg [LAST_STAGE:1] est_close_s;
  reg est_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_pulse_s <= {LAST_STAGE{1'b0}};
      est_close_s <= {LAST_STAGE{1'b0}};
      est_busy_q  <= 1'b0;
    end else begin
      est_pulse_s <= {est_pulse_s[LAST_STAGE-1:1], int_est_valid & ~int_est_close};
      est_close_s <= {est_close_s[LAST_STAGE-1:1], int_est_valid & int_est_close};
      // a pulse is done after stage 10, a close token only after its record
      est_busy_q  <= int_est_valid | (|est_pulse_s[LAST_STAGE-1:1]) | (|est_close_s);
    end
  end

  assign est_idle = ~est_busy_q & ~int_est_valid;

  // close token fields
  reg [META_W-1:0] est_meta_s  [1:LAST_STAGE];
  reg [SIZE_W-1:0] est_size_s  [  1:BIAS_TAP];
  reg [KEEP_W-1:0] est_keep_s1;

  always @(posedge clk) begin
    est_meta_s[1] <= {int_est_desc, int_est_seq, int_est_tag, int_est_shot, int_est_discard};
    for (index = 2; index <= LAST_STAGE; index = index + 1) begin
      est_meta_s[index] <= est_meta_s[index-1];
    end
    est_size_s[1] <= {int_est_length, int_est_count_xy, int_est_count_flux, int_est_count_ro};
    for (index = 2; index <= BIAS_TAP; index = index + 1) begin
      est_size_s[index] <= est_size_s[index-1];
    end
    est_keep_s1 <= {int_est_prev_length, int_est_keep_xy, int_est_keep_flux, int_est_keep_ro};
  end

  // |a|^2 straight from the signed amplitude, which leaves a stage for the sum below
  wire signed [SQ_W-1:0] est_square = $signed(int_est_amp) * $signed(int_est_amp);

  reg [SQ_W-1:0] est_sq_s1;
  reg [DUR_W-1:0] est_dur_s1;

  always @(posedge clk) begin
    est_sq_s1  <= est_square;
    est_dur_s1 <= int_est_dur;
  end

  // |a|^2 * d as 8 x 8 products, packed into rows where they do not overlap
  wire [BYTE_W-1:0] est_dur_byte0 = est_dur_s1[BYTE_W-1:0];
  wire [BYTE_W-1:0] est_dur_byte1 = est_dur_s1[DUR_W-1:BYTE_W];
  wire [BYTE_W-1:0] est_sq_byte[0:2];
  wire [SQ_TOP_W-1:0] est_sq_top = est_sq_s1[SQ_W-1:3*BYTE_W];
  wire [PART_W-1:0] est_part0[0:2];
  wire [PART_W-1:0] est_part1[0:2];
  wire [SQ_TOP_PART_W-1:0] est_top_part0 = est_sq_top * est_dur_byte0;
  wire [SQ_TOP_PART_W-1:0] est_top_part1 = est_sq_top * est_dur_byte1;

  genvar slice;
  generate
    for (slice = 0; slice < 3; slice = slice + 1) begin : g_slice
      assign est_sq_byte[slice] = est_sq_s1[slice*BYTE_W+:BYTE_W];
      assign est_part0[slice]   = est_sq_byte[slice] * est_dur_byte0;
      assign est_part1[slice]   = est_sq_byte[slice] * est_dur_byte1;
    end
  endgenerate

  reg [2*PART_W-1:0] est_row_a_s2;
  reg [PART_W+SQ_TOP_PART_W-1:0] est_row_b_s2;
  reg [2*PART_W-1:0] est_row_c_s2;
  reg [PART_W+SQ_TOP_PART_W-1:0] est_row_d_s2;

  always @(posedge clk) begin
    est_row_a_s2 <= {est_part0[2], est_part0[0]};
    est_row_b_s2 <= {est_top_part1, est_part1[1]};
    est_row_c_s2 <= {est_part1[2], est_part1[0]};
    est_row_d_s2 <= {est_top_part0, est_part0[1]};
  end

  // rows at bits 0, 16, 8 and 8, carry-save to two
  wire [AD_W-1:0] est_term_a = {{(AD_W - 2 * PART_W) {1'b0}}, est_row_a_s2};
  wire [AD_W-1:0] est_term_b = {est_row_b_s2, {PART_W{1'b0}}};
  wire [AD_W-1:0] est_term_c = {
    {(AD_W - 2 * PART_W - BYTE_W) {1'b0}}, est_row_c_s2, {BYTE_W{1'b0}}
  };
  wire [AD_W-1:0] est_term_d = {
    {(AD_W - PART_W - SQ_TOP_PART_W - BYTE_W) {1'b0}}, est_row_d_s2, {BYTE_W{1'b0}}
  };
  wire [AD_W-1:0] est_abc_sum = est_term_a ^ est_term_b ^ est_term_c;
  wire [AD_W-1:0] est_abc_carry = ((est_term_a & est_term_b) | (est_term_a & est_term_c) |
      (est_term_b & est_term_c)) << 1;
  wire [AD_W-1:0] est_ad_sum = est_abc_sum ^ est_abc_carry ^ est_term_d;
  wire [AD_W-1:0] est_ad_carry = ((est_abc_sum & est_abc_carry) | (est_abc_sum & est_term_d) |
      (est_abc_carry & est_term_d)) << 1;

  // carry propagate over two stages with the carry registered between them
  reg [AD_LOW_W-1:0] est_ad_low_s3;
  reg est_ad_carry_s3;
  reg [AD_W-1:AD_LOW_W] est_sum_high_s3;
  reg [AD_W-1:AD_LOW_W] est_carry_high_s3;

  always @(posedge clk) begin
    {est_ad_carry_s3, est_ad_low_s3} <= {1'b0, est_ad_sum[AD_LOW_W-1:0]} +
        {1'b0, est_ad_carry[AD_LOW_W-1:0]};
    est_sum_high_s3 <= est_ad_sum[AD_W-1:AD_LOW_W];
    est_carry_high_s3 <= est_ad_carry[AD_W-1:AD_LOW_W];
  end

  reg [AD_W-1:0] est_ad_s4;

  always @(posedge clk) begin
    est_ad_s4[AD_LOW_W-1:0] <= est_ad_low_s3;
    est_ad_s4[AD_W-1:AD_LOW_W] <= est_sum_high_s3 + est_carry_high_s3 +
        {{(AD_W - AD_LOW_W - 1) {1'b0}}, est_ad_carry_s3};
  end

  // per-stage energy and accumulators
  wire [STAGE_E_W-1:0] est_layer_energy;

  genvar stage;
  generate
    for (stage = 0; stage < NUM_STAGES; stage = stage + 1) begin : g_stage
      mpc_estimator_stage u_stage (
          .clk             (clk),
          .rst_n           (rst_n),
          .int_est_channel (int_est_channel),
          .reg_coef        (reg_coef[stage*NUM_CH*COEF_W+:NUM_CH*COEF_W]),
          .est_ad_s4       (est_ad_s4),
          .reg_shift       (reg_shift[stage*SHIFT_W+:SHIFT_W]),
          .est_pulse_s10   (est_pulse_s[LAST_STAGE]),
          .est_close_s10   (est_close_s[LAST_STAGE]),
          .est_layer_energy(est_layer_energy[stage*E_W+:E_W]),
          .est_lifetime    (est_lifetime[stage*E_W+:E_W])
      );
    end
  endgenerate

  // bias estimates
  wire [CNT_W-1:0] est_count_xy_s1;
  wire [CNT_W-1:0] est_count_flux_s1;
  wire [CNT_W-1:0] est_count_ro_s1;
  wire [LEN_W-1:0] est_prev_length_s1;
  wire [CNT_W-1:0] est_keep_xy_s1;
  wire [CNT_W-1:0] est_keep_flux_s1;
  wire [CNT_W-1:0] est_keep_ro_s1;
  wire [LEN_W-1:0] est_length_s3;
  wire [CNT_W-1:0] est_count_xy_s3;
  wire [CNT_W-1:0] est_count_flux_s3;
  wire [CNT_W-1:0] est_count_ro_s3;
  wire [STAGE_E_W-1:0] est_bias_s10;
  wire [STAGE_E_W-1:0] est_kept_s10;
  wire [REACH_W-1:0] est_reach_s10;

  assign {est_count_xy_s1, est_count_flux_s1, est_count_ro_s1} = est_size_s[1][3*CNT_W-1:0];
  assign {est_prev_length_s1, est_keep_xy_s1, est_keep_flux_s1, est_keep_ro_s1} = est_keep_s1;
  assign {est_length_s3, est_count_xy_s3, est_count_flux_s3, est_count_ro_s3} = est_size_s[BIAS_TAP];

  mpc_estimator_bias u_bias (
      .clk               (clk),
      .est_count_xy_s1   (est_count_xy_s1),
      .est_count_flux_s1 (est_count_flux_s1),
      .est_count_ro_s1   (est_count_ro_s1),
      .est_keep_xy_s1    (est_keep_xy_s1),
      .est_keep_flux_s1  (est_keep_flux_s1),
      .est_keep_ro_s1    (est_keep_ro_s1),
      .est_prev_length_s1(est_prev_length_s1),
      .est_length_s3     (est_length_s3),
      .est_count_xy_s3   (est_count_xy_s3),
      .est_count_flux_s3 (est_count_flux_s3),
      .est_count_ro_s3   (est_count_ro_s3),
      .reg_bias          (reg_bias),
      .reg_lead          (reg_lead),
      .est_bias_s10      (est_bias_s10),
      .est_kept_s10      (est_kept_s10),
      .est_reach_s10     (est_reach_s10)
  );

  // layer record
  reg est_rec_valid_q;
  reg [STAGE_E_W-1:0] est_rec_pulse_q;
  reg [STAGE_E_W-1:0] est_rec_bias_q;
  reg [STAGE_E_W-1:0] est_rec_kept_q;
  reg [REACH_W-1:0] est_rec_reach_q;
  reg [META_W-1:0] est_rec_meta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_rec_valid_q <= 1'b0;
      est_rec_pulse_q <= {STAGE_E_W{1'b0}};
      est_rec_bias_q  <= {STAGE_E_W{1'b0}};
      est_rec_kept_q  <= {STAGE_E_W{1'b0}};
      est_rec_reach_q <= {REACH_W{1'b0}};
      est_rec_meta_q  <= {META_W{1'b0}};
    end else begin
      est_rec_valid_q <= est_close_s[LAST_STAGE];
      if (est_close_s[LAST_STAGE]) begin
        est_rec_pulse_q <= est_layer_energy;
        est_rec_bias_q  <= est_bias_s10;
        est_rec_kept_q  <= est_kept_s10;
        est_rec_reach_q <= est_reach_s10;
        est_rec_meta_q  <= est_meta_s[LAST_STAGE];
      end
    end
  end

  assign est_rec_valid = est_rec_valid_q;
  assign est_rec_pulse = est_rec_pulse_q;
  assign est_rec_bias = est_rec_bias_q;
  assign est_rec_kept = est_rec_kept_q;
  assign est_rec_reach = est_rec_reach_q;
  assign {est_rec_desc, est_rec_seq, est_rec_tag, est_rec_shot, est_rec_discard} = est_rec_meta_q;

endmodule
