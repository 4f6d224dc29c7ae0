module mpc_fbs_disc (
    clk,
    rst_n,
    ro_valid,
    ro_qubit,
    ro_i,
    ro_q,
    reg_cal,
    dsc_valid,
    dsc_qubit,
    dsc_state,
    dsc_i,
    dsc_q
);

  `include "mpc_fbs_params.vh"

  localparam BYTE_W = 8;
  localparam MIXED_W = BYTE_W * 2 + 1;
  localparam SUM_W = THRESHOLD_W + 2;
  localparam CAL_SHIFT = 6;

  input wire clk;
  input wire rst_n;
  input wire ro_valid;
  input wire [QUBIT_W-1:0] ro_qubit;
  input wire [IQ_W-1:0] ro_i;
  input wire [IQ_W-1:0] ro_q;
  input wire [NUM_QUBITS*CAL_W-1:0] reg_cal;
  output wire dsc_valid;
  output wire [QUBIT_W-1:0] dsc_qubit;
  output wire dsc_state;
  output wire [IQ_W-1:0] dsc_i;
  output wire [IQ_W-1:0] dsc_q;

  // input register with the qubit's calibration
  reg dsc_valid_s1;
  reg [QUBIT_W-1:0] dsc_qubit_s1;
  reg [IQ_W-1:0] dsc_i_s1;
  reg [IQ_W-1:0] dsc_q_s1;
  reg [WEIGHT_W-1:0] dsc_wi_s1;
  reg [WEIGHT_W-1:0] dsc_wq_s1;
  reg [THRESHOLD_W-1:0] dsc_threshold_s1;

  wire [CAL_W-1:0] dsc_cal = reg_cal[{ro_qubit, {CAL_SHIFT{1'b0}}}+:CAL_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_valid_s1 <= 1'b0;
    end else begin
      dsc_valid_s1 <= ro_valid;
    end
  end

  always @(posedge clk) begin
    if (ro_valid) begin
      dsc_qubit_s1 <= ro_qubit;
      dsc_i_s1 <= ro_i;
      dsc_q_s1 <= ro_q;
      dsc_wi_s1 <= dsc_cal[CAL_WI_LSB+:WEIGHT_W];
      dsc_wq_s1 <= dsc_cal[CAL_WQ_LSB+:WEIGHT_W];
      dsc_threshold_s1 <= dsc_cal[CAL_THR_LSB+:THRESHOLD_W];
    end
  end

  // products, each in four parts that the last stage adds up
  reg dsc_valid_s2;
  reg [QUBIT_W-1:0] dsc_qubit_s2;
  reg [IQ_W-1:0] dsc_i_s2;
  reg [IQ_W-1:0] dsc_q_s2;
  reg [BYTE_W*2-1:0] dsc_i_hh_s2;
  reg [MIXED_W-1:0] dsc_i_hl_s2;
  reg [MIXED_W-1:0] dsc_i_lh_s2;
  reg [BYTE_W*2-1:0] dsc_i_ll_s2;
  reg [BYTE_W*2-1:0] dsc_q_hh_s2;
  reg [MIXED_W-1:0] dsc_q_hl_s2;
  reg [MIXED_W-1:0] dsc_q_lh_s2;
  reg [BYTE_W*2-1:0] dsc_q_ll_s2;
  reg [THRESHOLD_W-1:0] dsc_bias_s2;

  // A whole 16 x 16 product with its carry-propagate add does not fit a cycle at the slow corner.
  // Weights and I/Q are therefore split into a signed high byte and an unsigned low byte, and the
  // last stage adds the byte products up with the threshold.
  wire signed [BYTE_W-1:0] dsc_wi_high = dsc_wi_s1[WEIGHT_W-1:BYTE_W];
  wire signed [BYTE_W:0] dsc_wi_low = {1'b0, dsc_wi_s1[BYTE_W-1:0]};
  wire signed [BYTE_W-1:0] dsc_i_high = dsc_i_s1[IQ_W-1:BYTE_W];
  wire signed [BYTE_W:0] dsc_i_low = {1'b0, dsc_i_s1[BYTE_W-1:0]};
  wire signed [BYTE_W-1:0] dsc_wq_high = dsc_wq_s1[WEIGHT_W-1:BYTE_W];
  wire signed [BYTE_W:0] dsc_wq_low = {1'b0, dsc_wq_s1[BYTE_W-1:0]};
  wire signed [BYTE_W-1:0] dsc_q_high = dsc_q_s1[IQ_W-1:BYTE_W];
  wire signed [BYTE_W:0] dsc_q_low = {1'b0, dsc_q_s1[BYTE_W-1:0]};

  wire signed [BYTE_W*2-1:0] dsc_i_hh = dsc_wi_high * dsc_i_high;
  wire signed [MIXED_W-1:0] dsc_i_hl = dsc_wi_high * dsc_i_low;
  wire signed [MIXED_W-1:0] dsc_i_lh = dsc_wi_low * dsc_i_high;
  wire [BYTE_W*2-1:0] dsc_i_ll = dsc_wi_s1[BYTE_W-1:0] * dsc_i_s1[BYTE_W-1:0];
  wire signed [BYTE_W*2-1:0] dsc_q_hh = dsc_wq_high * dsc_q_high;
  wire signed [MIXED_W-1:0] dsc_q_hl = dsc_wq_high * dsc_q_low;
  wire signed [MIXED_W-1:0] dsc_q_lh = dsc_wq_low * dsc_q_high;
  wire [BYTE_W*2-1:0] dsc_q_ll = dsc_wq_s1[BYTE_W-1:0] * dsc_q_s1[BYTE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_valid_s2 <= 1'b0;
    end else begin
      dsc_valid_s2 <= dsc_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (dsc_valid_s1) begin
      dsc_qubit_s2 <= dsc_qubit_s1;
      dsc_i_s2 <= dsc_i_s1;
      dsc_q_s2 <= dsc_q_s1;
      dsc_i_hh_s2 <= dsc_i_hh;
      dsc_i_hl_s2 <= dsc_i_hl;
      dsc_i_lh_s2 <= dsc_i_lh;
      dsc_i_ll_s2 <= dsc_i_ll;
      dsc_q_hh_s2 <= dsc_q_hh;
      dsc_q_hl_s2 <= dsc_q_hl;
      dsc_q_lh_s2 <= dsc_q_lh;
      dsc_q_ll_s2 <= dsc_q_ll;
      dsc_bias_s2 <= ~dsc_threshold_s1;
    end
  end

  // sign of P + ~THRESHOLD, which is not negative exactly when P > THRESHOLD
  wire [SUM_W-1:0] dsc_term_i_hh = {
    {(SUM_W - BYTE_W * 4) {dsc_i_hh_s2[BYTE_W*2-1]}}, dsc_i_hh_s2, {(BYTE_W * 2) {1'b0}}
  };
  wire [SUM_W-1:0] dsc_term_i_hl = {
    {(SUM_W - MIXED_W - BYTE_W) {dsc_i_hl_s2[MIXED_W-1]}}, dsc_i_hl_s2, {BYTE_W{1'b0}}
  };
  wire [SUM_W-1:0] dsc_term_i_lh = {
    {(SUM_W - MIXED_W - BYTE_W) {dsc_i_lh_s2[MIXED_W-1]}}, dsc_i_lh_s2, {BYTE_W{1'b0}}
  };
  wire [SUM_W-1:0] dsc_term_i_ll = {{(SUM_W - BYTE_W * 2) {1'b0}}, dsc_i_ll_s2};
  wire [SUM_W-1:0] dsc_term_q_hh = {
    {(SUM_W - BYTE_W * 4) {dsc_q_hh_s2[BYTE_W*2-1]}}, dsc_q_hh_s2, {(BYTE_W * 2) {1'b0}}
  };
  wire [SUM_W-1:0] dsc_term_q_hl = {
    {(SUM_W - MIXED_W - BYTE_W) {dsc_q_hl_s2[MIXED_W-1]}}, dsc_q_hl_s2, {BYTE_W{1'b0}}
  };
  wire [SUM_W-1:0] dsc_term_q_lh = {
    {(SUM_W - MIXED_W - BYTE_W) {dsc_q_lh_s2[MIXED_W-1]}}, dsc_q_lh_s2, {BYTE_W{1'b0}}
  };
  wire [SUM_W-1:0] dsc_term_q_ll = {{(SUM_W - BYTE_W * 2) {1'b0}}, dsc_q_ll_s2};
  wire [SUM_W-1:0] dsc_term_bias = {
    {(SUM_W - THRESHOLD_W) {dsc_bias_s2[THRESHOLD_W-1]}}, dsc_bias_s2
  };

  // one carry-save tree and one carry-propagate add
  wire [SUM_W-1:0] dsc_sum = dsc_term_i_hh + dsc_term_i_hl + dsc_term_i_lh + dsc_term_i_ll +
      dsc_term_q_hh + dsc_term_q_hl + dsc_term_q_lh + dsc_term_q_ll + dsc_term_bias;

  // output register
  reg dsc_valid_q;
  reg [QUBIT_W-1:0] dsc_qubit_q;
  reg dsc_state_q;
  reg [IQ_W-1:0] dsc_i_q;
  reg [IQ_W-1:0] dsc_q_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_valid_q <= 1'b0;
    end else begin
      dsc_valid_q <= dsc_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (dsc_valid_s2) begin
      dsc_qubit_q <= dsc_qubit_s2;
      dsc_state_q <= ~dsc_sum[SUM_W-1];
      dsc_i_q <= dsc_i_s2;
      dsc_q_q <= dsc_q_s2;
    end
  end

  assign dsc_valid = dsc_valid_q;
  assign dsc_qubit = dsc_qubit_q;
  assign dsc_state = dsc_state_q;
  assign dsc_i = dsc_i_q;
  assign dsc_q = dsc_q_q;

endmodule
