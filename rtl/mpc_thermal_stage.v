module mpc_thermal_stage #(
    parameter SECOND_SECTION_EN = 1,
    parameter TRIM_EN = 1
) (
    clk,
    rst_n,
    window_close,
    pass_valid,
    step,
    dep_energy,
    awake_xy,
    awake_flux,
    awake_ro,
    sample_valid,
    sample_code,
    c1,
    c2,
    bias,
    trim_base,
    trim_gain,
    trim_shift,
    trim_limit,
    pend,
    bias_valid,
    bias_energy,
    publish,
    h1,
    h2,
    trim,
    model
);

  `include "mpc_params.vh"

  localparam AWAKE_W = WINDOW_LOG2 + 6;
  localparam DIGIT_W = 16;
  localparam PROD_W = 2 * DIGIT_W;
  localparam BYTE_W = DIGIT_W / 2;
  localparam ACC_HIGH_W = PROD_W + 2 - DIGIT_W;
  localparam ACC_CARRY_W = 2;
  localparam BIAS_LOW_W = DIGIT_W - BIAS_FRAC;
  localparam HALF_W = E_W / 2;
  localparam ERR_W = E_W + 2;
  localparam STEP_W = TRIM_W + 2;
  localparam TRIM_SUM_W = TRIM_W + 3;
  localparam MODEL_SUM_W = E_W + 3;
  localparam SUM_HIGH_W = E_W + 1 - HALF_W;
  localparam ERR_HIGH_W = ERR_W - HALF_W;
  localparam ROOM_HIGH_W = TRIM_SUM_W - HALF_W;
  localparam MODEL_HIGH_W = MODEL_SUM_W - HALF_W;
  localparam TRIM_HIGH_W = TRIM_W - HALF_W;

  // accumulator operations
  localparam [1:0] ACC_HOLD = 2'd0;
  localparam [1:0] ACC_CLEAR = 2'd1;
  localparam [1:0] ACC_ADD = 2'd2;
  localparam [1:0] ACC_NEXT = 2'd3;

  // one product per step, from step 1 when the awake counts are complete
  localparam [WINDOW_LOG2-1:0] OP_BIAS = 6'd1;
  localparam [WINDOW_LOG2-1:0] OP_H1 = 6'd4;
  localparam [WINDOW_LOG2-1:0] OP_H2 = 6'd10;
  localparam [WINDOW_LOG2-1:0] OP_GAIN = 6'd16;

  // an accumulator result can be read three steps after its product was issued
  localparam [WINDOW_LOG2-1:0] CAP_BIAS = OP_BIAS + 6'd5;
  localparam [WINDOW_LOG2-1:0] CAP_H1_LOW = OP_H1 + 6'd3;
  localparam [WINDOW_LOG2-1:0] CAP_H1_ROUND = OP_H1 + 6'd5;
  localparam [WINDOW_LOG2-1:0] CAP_H1_DIGIT = OP_H1 + 6'd7;
  localparam [WINDOW_LOG2-1:0] CAP_H1_OUT = OP_H1 + 6'd8;
  localparam [WINDOW_LOG2-1:0] CAP_H2_LOW = OP_H2 + 6'd3;
  localparam [WINDOW_LOG2-1:0] CAP_H2_ROUND = OP_H2 + 6'd5;
  localparam [WINDOW_LOG2-1:0] CAP_H2_DIGIT = OP_H2 + 6'd7;
  localparam [WINDOW_LOG2-1:0] CAP_H2_OUT = OP_H2 + 6'd8;
  localparam [WINDOW_LOG2-1:0] CAP_GAIN_LOW = OP_GAIN + 6'd3;
  localparam [WINDOW_LOG2-1:0] CAP_GAIN_OUT = OP_GAIN + 6'd4;

  // update chain, every wide sum in two halves on consecutive steps
  localparam [WINDOW_LOG2-1:0] STEP_LIMIT_HIGH = 6'd1;
  localparam [WINDOW_LOG2-1:0] STEP_H1_LOW = CAP_H1_OUT + 6'd1;
  localparam [WINDOW_LOG2-1:0] STEP_H1_HIGH = CAP_H1_OUT + 6'd2;
  localparam [WINDOW_LOG2-1:0] STEP_H1_NEW = CAP_H1_OUT + 6'd3;
  localparam [WINDOW_LOG2-1:0] STEP_H2_LOW = CAP_H2_OUT + 6'd1;
  localparam [WINDOW_LOG2-1:0] STEP_H2_NEW = CAP_H2_OUT + 6'd2;
  localparam [WINDOW_LOG2-1:0] STEP_SUM_LOW = STEP_H2_NEW + 6'd1;
  localparam [WINDOW_LOG2-1:0] STEP_SUM_HIGH = STEP_SUM_LOW + 6'd1;
  localparam [WINDOW_LOG2-1:0] STEP_SHIFT = STEP_SUM_HIGH + 6'd1;
  localparam [WINDOW_LOG2-1:0] STEP_TRIM_LOW = STEP_SHIFT + 6'd1;
  localparam [WINDOW_LOG2-1:0] STEP_TRIM_HIGH = STEP_TRIM_LOW + 6'd1;
  localparam [WINDOW_LOG2-1:0] STEP_CLAMP = STEP_TRIM_HIGH + 6'd1;
  localparam [WINDOW_LOG2-1:0] STEP_MODEL = STEP_CLAMP + 6'd1;
  localparam [WINDOW_LOG2-1:0] STEP_PUBLISH = STEP_MODEL + 6'd1;

  input wire clk;
  input wire rst_n;
  input wire window_close;
  input wire pass_valid;
  input wire [WINDOW_LOG2-1:0] step;
  input wire [E_W-1:0] dep_energy;
  input wire [AWAKE_W-1:0] awake_xy;
  input wire [AWAKE_W-1:0] awake_flux;
  input wire [AWAKE_W-1:0] awake_ro;
  input wire sample_valid;
  input wire [CODE_W-1:0] sample_code;
  input wire [FRAC_W-1:0] c1;
  input wire [FRAC_W-1:0] c2;
  input wire [NUM_CLASS*BIAS_W-1:0] bias;
  input wire [CODE_W-1:0] trim_base;
  input wire [GAIN_W-1:0] trim_gain;
  input wire [SHIFT_W-1:0] trim_shift;
  input wire [E_W-1:0] trim_limit;
  output wire [E_W-1:0] pend;
  output wire bias_valid;
  output wire [E_W-1:0] bias_energy;
  output wire publish;
  output wire [E_W-1:0] h1;
  output wire [E_W-1:0] h2;
  output wire [TRIM_W-1:0] trim;
  output wire [E_W-1:0] model;

  // window sums and pending deposits
  reg [E_W-1:0] thm_open_q;
  reg [E_W-1:0] thm_proc_q;
  reg thm_proc_carry_q;
  reg [E_W-1:0] thm_pend_q;

  // thermometer samples of the open window
  reg thm_seen_q;
  reg [CODE_W-1:0] thm_code_q;

  // values latched at the window close
  reg thm_seen_proc_q;
  reg [CODE_W-1:0] thm_base_q;
  reg [CODE_W-1:0] thm_excess_q;
  reg [FRAC_W-1:0] thm_c1_q;
  reg [FRAC_W-1:0] thm_c2_q;
  reg [NUM_CLASS*BIAS_W-1:0] thm_bias_q;
  reg [GAIN_W-1:0] thm_gain_q;
  reg [SHIFT_W-1:0] thm_shift_q;
  reg [E_W-1:0] thm_limit_q;
  reg [TRIM_W-1:0] thm_limit_neg_q;
  reg [TRIM_SUM_W-1:0] thm_room_above_q;
  reg [TRIM_SUM_W-1:0] thm_room_below_q;
  reg thm_limit_borrow_q;
  reg thm_room_above_borrow_q;
  reg thm_room_below_carry_q;

  // multiplier and accumulator
  reg [DIGIT_W-1:0] thm_op_a_s1;
  reg [DIGIT_W-1:0] thm_op_b_s1;
  reg [1:0] thm_acc_op_s1;
  reg [DIGIT_W-1:0] thm_prod_low_s2;
  reg [2*DIGIT_W-1:0] thm_prod_mid_s2;
  reg [DIGIT_W-1:0] thm_prod_high_s2;
  reg [1:0] thm_acc_op_s2;
  reg [DIGIT_W-1:0] thm_acc_low_s3;
  reg [ACC_HIGH_W-1:0] thm_acc_high_s3;
  reg [ACC_CARRY_W-1:0] thm_acc_carry_s3;
  reg thm_sticky_q;
  reg thm_round_q;
  reg [DIGIT_W-1:0] thm_digit_q;
  reg thm_digit_carry_q;

  // update chain
  reg [E_W-1:0] thm_bias_w_q;
  reg [E_W-1:0] thm_pend_bias_q;
  reg thm_bias_valid_q;
  reg thm_bias_high_q;
  reg [E_W-1:0] thm_out1_q;
  reg [E_W-1:0] thm_out2_q;
  reg [E_W-1:0] thm_h1_diff_q;
  reg thm_h1_borrow_q;
  reg [E_W-1:0] thm_h1_new_q;
  reg thm_h1_carry_q;
  reg [E_W:0] thm_h2_sum_q;
  reg thm_h2_carry_q;
  reg [E_W-1:0] thm_h2_new_q;
  reg thm_h2_borrow_q;
  reg [E_W-1:0] thm_therm_energy_q;
  reg [E_W:0] thm_sum_q;
  reg thm_sum_carry_q;
  reg [ERR_W-1:0] thm_err_q;
  reg [1:0] thm_err_carry_q;
  reg [STEP_W-1:0] thm_shifted_q;
  reg thm_round_up_q;
  reg [TRIM_W-1:0] thm_trim_sum_q;
  reg thm_trim_carry_q;
  reg thm_above_low_q;
  reg thm_below_low_q;
  reg thm_above_q;
  reg thm_below_q;
  reg [TRIM_W-1:0] thm_trim_new_q;
  reg [MODEL_SUM_W-1:0] thm_model_sum_q;
  reg thm_model_carry_q;

  // published state
  reg thm_publish_q;
  reg [E_W-1:0] thm_h1_q;
  reg [E_W-1:0] thm_h2_q;
  reg [TRIM_W-1:0] thm_trim_q;
  reg [E_W-1:0] thm_model_q;

  reg [DIGIT_W-1:0] op_a;
  reg [DIGIT_W-1:0] op_b;
  reg [1:0] acc_op;
  reg [DIGIT_W-1:0] acc_low_base;
  reg [ACC_CARRY_W-1:0] acc_low_carry;
  reg [ACC_HIGH_W-1:0] acc_high_base;
  reg [TRIM_W-1:0] trim_next;

  wire publish_now = pass_valid && (step == STEP_PUBLISH);
  // the deposit is zero outside adm_dep_valid
  wire [E_W-1:0] dep_add = dep_energy;
  // the window start is decoded a cycle ahead, because its select fans out over the open sum
  reg window_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_start <= 1'b1;
    end else begin
      window_start <= (step == {WINDOW_LOG2{1'b1}});
    end
  end
  wire [E_W-1:0] open_base = window_start ? {E_W{1'b0}} : thm_open_q;
  wire [E_W-1:0] open_next;

  // deposits
  mpc_sat_add #(
      .WIDTH(E_W)
  ) u_open_add (
      .a  (open_base),
      .b  (dep_add),
      .sum(open_next)
  );

  // a publish never falls in window cycle 0, so D takes the open sum from its own adder and the
  // window-start decode stays off the path into D
  wire [E_W-1:0] publish_open;

  mpc_sat_add #(
      .WIDTH(E_W)
  ) u_publish_add (
      .a  (thm_open_q),
      .b  (dep_add),
      .sum(publish_open)
  );

  wire [E_W+1:0] pend_sum = {2'b00, thm_pend_q} + {2'b00, dep_add} + {2'b00, thm_pend_bias_q};

  wire [HALF_W:0] proc_low = {1'b0, thm_proc_q[HALF_W-1:0]} + {1'b0, thm_bias_w_q[HALF_W-1:0]};
  wire [HALF_W:0] proc_high = {1'b0, thm_proc_q[E_W-1:HALF_W]} +
      {1'b0, thm_bias_w_q[E_W-1:HALF_W]} + {{HALF_W{1'b0}}, thm_proc_carry_q};

  // The pending sum tracks sat(open + proc) without forming it, so a deposit enters D at the
  // same edge as it enters the window sums. At a publish the open sum alone remains. The sum of
  // a closed window moves to proc in window cycle 0 from the register, and bias_w enters proc in
  // two halves. Both are early enough because proc is first read at STEP_H1_HIGH.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thm_open_q <= {E_W{1'b0}};
      thm_proc_q <= {E_W{1'b0}};
      thm_proc_carry_q <= 1'b0;
      thm_pend_q <= {E_W{1'b0}};
    end else begin
      thm_open_q <= open_next;
      if (window_start) begin
        thm_proc_q <= thm_open_q;
      end else if (thm_bias_valid_q) begin
        thm_proc_q[HALF_W-1:0] <= proc_low[HALF_W-1:0];
        thm_proc_carry_q <= proc_low[HALF_W];
      end else if (thm_bias_high_q) begin
        if (proc_high[HALF_W]) begin
          thm_proc_q <= E_MAX;
        end else begin
          thm_proc_q[E_W-1:HALF_W] <= proc_high[HALF_W-1:0];
        end
      end else if (publish_now) begin
        thm_proc_q <= {E_W{1'b0}};
      end

      if (publish_now) begin
        thm_pend_q <= publish_open;
      end else if (|pend_sum[E_W+1:E_W]) begin
        thm_pend_q <= E_MAX;
      end else begin
        thm_pend_q <= pend_sum[E_W-1:0];
      end
    end
  end

  // samples
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thm_seen_q <= 1'b0;
      thm_code_q <= {CODE_W{1'b0}};
    end else begin
      if (window_close) begin
        thm_seen_q <= 1'b0;
      end else if (sample_valid) begin
        thm_seen_q <= 1'b1;
      end
      if (sample_valid) begin
        thm_code_q <= sample_code;
      end
    end
  end

  // parameter latch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thm_seen_proc_q <= 1'b0;
      thm_base_q <= {CODE_W{1'b0}};
      thm_c1_q <= {FRAC_W{1'b0}};
      thm_c2_q <= {FRAC_W{1'b0}};
      thm_bias_q <= {NUM_CLASS * BIAS_W{1'b0}};
      thm_gain_q <= {GAIN_W{1'b0}};
      thm_shift_q <= {SHIFT_W{1'b0}};
      thm_limit_q <= {E_W{1'b0}};
    end else if (window_close) begin
      thm_seen_proc_q <= sample_valid || thm_seen_q;
      thm_base_q <= trim_base;
      thm_c1_q <= c1;
      thm_c2_q <= c2;
      thm_bias_q <= bias;
      thm_gain_q <= trim_gain;
      thm_shift_q <= trim_shift;
      thm_limit_q <= trim_limit;
    end
  end

  // The trim is clamped by comparing the step with the largest step that keeps trim + step at or
  // under +limit (limit - trim) and the largest that takes it under -limit (-limit - trim - 1).
  wire [TRIM_SUM_W-1:0] trim_wide = {{(TRIM_SUM_W - TRIM_W) {thm_trim_q[TRIM_W-1]}}, thm_trim_q};
  wire [TRIM_SUM_W-1:0] limit_wide = {{(TRIM_SUM_W - E_W) {1'b0}}, thm_limit_q};
  wire [HALF_W:0] limit_neg_low = {(HALF_W + 1) {1'b0}} - {1'b0, thm_limit_q[HALF_W-1:0]};
  wire [TRIM_HIGH_W-1:0] limit_neg_high = {TRIM_HIGH_W{1'b0}} - {1'b0, thm_limit_q[E_W-1:HALF_W]} -
      {{(TRIM_HIGH_W - 1) {1'b0}}, thm_limit_borrow_q};
  wire [HALF_W:0] room_above_low = {1'b0, limit_wide[HALF_W-1:0]} - {1'b0, trim_wide[HALF_W-1:0]};
  wire [ROOM_HIGH_W-1:0] room_above_high = limit_wide[TRIM_SUM_W-1:HALF_W] -
      trim_wide[TRIM_SUM_W-1:HALF_W] - {{(ROOM_HIGH_W - 1) {1'b0}}, thm_room_above_borrow_q};
  wire [HALF_W:0] room_below_low = {1'b0, trim_wide[HALF_W-1:0]} + {1'b0, limit_wide[HALF_W-1:0]};
  wire [ROOM_HIGH_W-1:0] room_below_high = trim_wide[TRIM_SUM_W-1:HALF_W] +
      limit_wide[TRIM_SUM_W-1:HALF_W] + {{(ROOM_HIGH_W - 1) {1'b0}}, thm_room_below_carry_q};

  // The last thermometer code of the closed window is in thm_code_q by cycle 0, so the excess and
  // the limits are formed there from registers and not from the input ports.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thm_excess_q <= {CODE_W{1'b0}};
      thm_limit_neg_q <= {TRIM_W{1'b0}};
      thm_room_above_q <= {TRIM_SUM_W{1'b0}};
      thm_room_below_q <= {TRIM_SUM_W{1'b0}};
      thm_limit_borrow_q <= 1'b0;
      thm_room_above_borrow_q <= 1'b0;
      thm_room_below_carry_q <= 1'b0;
    end else if (window_start) begin
      thm_excess_q <= (thm_code_q > thm_base_q) ? thm_code_q - thm_base_q : {CODE_W{1'b0}};
      thm_limit_neg_q[HALF_W-1:0] <= limit_neg_low[HALF_W-1:0];
      thm_limit_borrow_q <= limit_neg_low[HALF_W];
      thm_room_above_q[HALF_W-1:0] <= room_above_low[HALF_W-1:0];
      thm_room_above_borrow_q <= room_above_low[HALF_W];
      thm_room_below_q[HALF_W-1:0] <= ~room_below_low[HALF_W-1:0];
      thm_room_below_carry_q <= room_below_low[HALF_W];
    end else if (step == STEP_LIMIT_HIGH) begin
      thm_limit_neg_q[TRIM_W-1:HALF_W] <= limit_neg_high;
      thm_room_above_q[TRIM_SUM_W-1:HALF_W] <= room_above_high;
      thm_room_below_q[TRIM_SUM_W-1:HALF_W] <= ~room_below_high;
    end
  end

  // operand select
  always @(*) begin
    op_a   = {DIGIT_W{1'b0}};
    op_b   = {DIGIT_W{1'b0}};
    acc_op = ACC_HOLD;
    case (step)
      OP_BIAS: begin
        op_a   = {{(DIGIT_W - AWAKE_W) {1'b0}}, awake_xy};
        op_b   = thm_bias_q[CLASS_XY*BIAS_W+:BIAS_W];
        acc_op = ACC_CLEAR;
      end
      OP_BIAS + 6'd1: begin
        op_a   = {{(DIGIT_W - AWAKE_W) {1'b0}}, awake_flux};
        op_b   = thm_bias_q[CLASS_FLUX*BIAS_W+:BIAS_W];
        acc_op = ACC_ADD;
      end
      OP_BIAS + 6'd2: begin
        op_a   = {{(DIGIT_W - AWAKE_W) {1'b0}}, awake_ro};
        op_b   = thm_bias_q[CLASS_RO*BIAS_W+:BIAS_W];
        acc_op = ACC_ADD;
      end
      OP_H1: begin
        op_a   = thm_h1_q[15:0];
        op_b   = thm_c1_q[15:0];
        acc_op = ACC_CLEAR;
      end
      OP_H1 + 6'd1: begin
        op_a   = thm_h1_q[31:16];
        op_b   = thm_c1_q[15:0];
        acc_op = ACC_NEXT;
      end
      OP_H1 + 6'd2: begin
        op_a   = thm_h1_q[15:0];
        op_b   = thm_c1_q[31:16];
        acc_op = ACC_ADD;
      end
      OP_H1 + 6'd3: begin
        op_a   = thm_h1_q[47:32];
        op_b   = thm_c1_q[15:0];
        acc_op = ACC_NEXT;
      end
      OP_H1 + 6'd4: begin
        op_a   = thm_h1_q[31:16];
        op_b   = thm_c1_q[31:16];
        acc_op = ACC_ADD;
      end
      OP_H1 + 6'd5: begin
        op_a   = thm_h1_q[47:32];
        op_b   = thm_c1_q[31:16];
        acc_op = ACC_NEXT;
      end
      OP_H2: begin
        op_a   = thm_h2_q[15:0];
        op_b   = thm_c2_q[15:0];
        acc_op = ACC_CLEAR;
      end
      OP_H2 + 6'd1: begin
        op_a   = thm_h2_q[31:16];
        op_b   = thm_c2_q[15:0];
        acc_op = ACC_NEXT;
      end
      OP_H2 + 6'd2: begin
        op_a   = thm_h2_q[15:0];
        op_b   = thm_c2_q[31:16];
        acc_op = ACC_ADD;
      end
      OP_H2 + 6'd3: begin
        op_a   = thm_h2_q[47:32];
        op_b   = thm_c2_q[15:0];
        acc_op = ACC_NEXT;
      end
      OP_H2 + 6'd4: begin
        op_a   = thm_h2_q[31:16];
        op_b   = thm_c2_q[31:16];
        acc_op = ACC_ADD;
      end
      OP_H2 + 6'd5: begin
        op_a   = thm_h2_q[47:32];
        op_b   = thm_c2_q[31:16];
        acc_op = ACC_NEXT;
      end
      OP_GAIN: begin
        op_a   = thm_excess_q;
        op_b   = thm_gain_q[15:0];
        acc_op = ACC_CLEAR;
      end
      OP_GAIN + 6'd1: begin
        op_a   = thm_excess_q;
        op_b   = thm_gain_q[31:16];
        acc_op = ACC_NEXT;
      end
      default: begin
        op_a   = {DIGIT_W{1'b0}};
        op_b   = {DIGIT_W{1'b0}};
        acc_op = ACC_HOLD;
      end
    endcase
  end

  // The accumulator is kept as a low digit, a high part and the carry out of the low digit,
  // which belongs to the high part. A shift to the next column moves that carry into the digit.
  always @(*) begin
    case (thm_acc_op_s2)
      ACC_ADD: begin
        acc_low_base  = thm_acc_low_s3;
        acc_low_carry = {ACC_CARRY_W{1'b0}};
        acc_high_base = thm_acc_high_s3 + {{(ACC_HIGH_W - ACC_CARRY_W) {1'b0}}, thm_acc_carry_s3};
      end
      ACC_NEXT: begin
        acc_low_base  = thm_acc_high_s3[DIGIT_W-1:0];
        acc_low_carry = thm_acc_carry_s3;
        acc_high_base = {{DIGIT_W{1'b0}}, thm_acc_high_s3[ACC_HIGH_W-1:DIGIT_W]};
      end
      default: begin
        acc_low_base  = {DIGIT_W{1'b0}};
        acc_low_carry = {ACC_CARRY_W{1'b0}};
        acc_high_base = {ACC_HIGH_W{1'b0}};
      end
    endcase
  end

  // multiply and accumulate by 16-bit columns, each product as four 8 x 8 partial products
  wire [DIGIT_W-1:0] prod_low = thm_op_a_s1[BYTE_W-1:0] * thm_op_b_s1[BYTE_W-1:0];
  wire [DIGIT_W-1:0] prod_mid_a = thm_op_a_s1[DIGIT_W-1:BYTE_W] * thm_op_b_s1[BYTE_W-1:0];
  wire [DIGIT_W-1:0] prod_mid_b = thm_op_a_s1[BYTE_W-1:0] * thm_op_b_s1[DIGIT_W-1:BYTE_W];
  wire [DIGIT_W-1:0] prod_high = thm_op_a_s1[DIGIT_W-1:BYTE_W] * thm_op_b_s1[DIGIT_W-1:BYTE_W];

  wire [ACC_HIGH_W-1:0] acc_low_sum = {{ACC_CARRY_W{1'b0}}, acc_low_base} +
      {{DIGIT_W{1'b0}}, acc_low_carry} + {{ACC_CARRY_W{1'b0}}, thm_prod_low_s2} +
      {{ACC_CARRY_W{1'b0}}, thm_prod_mid_s2[BYTE_W-1:0], {BYTE_W{1'b0}}} +
      {{ACC_CARRY_W{1'b0}}, thm_prod_mid_s2[DIGIT_W+BYTE_W-1:DIGIT_W], {BYTE_W{1'b0}}};
  wire [ACC_HIGH_W-1:0] acc_high_sum = acc_high_base + {{ACC_CARRY_W{1'b0}}, thm_prod_high_s2} +
      {{(ACC_HIGH_W - BYTE_W) {1'b0}}, thm_prod_mid_s2[DIGIT_W-1:BYTE_W]} +
      {{(ACC_HIGH_W - BYTE_W) {1'b0}}, thm_prod_mid_s2[2*DIGIT_W-1:DIGIT_W+BYTE_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thm_op_a_s1 <= {DIGIT_W{1'b0}};
      thm_op_b_s1 <= {DIGIT_W{1'b0}};
      thm_acc_op_s1 <= ACC_HOLD;
      thm_prod_low_s2 <= {DIGIT_W{1'b0}};
      thm_prod_mid_s2 <= {2 * DIGIT_W{1'b0}};
      thm_prod_high_s2 <= {DIGIT_W{1'b0}};
      thm_acc_op_s2 <= ACC_HOLD;
      thm_acc_low_s3 <= {DIGIT_W{1'b0}};
      thm_acc_high_s3 <= {ACC_HIGH_W{1'b0}};
      thm_acc_carry_s3 <= {ACC_CARRY_W{1'b0}};
    end else begin
      thm_op_a_s1 <= op_a;
      thm_op_b_s1 <= op_b;
      thm_acc_op_s1 <= acc_op;
      thm_prod_low_s2 <= prod_low;
      thm_prod_mid_s2 <= {prod_mid_b, prod_mid_a};
      thm_prod_high_s2 <= prod_high;
      thm_acc_op_s2 <= thm_acc_op_s1;
      if (thm_acc_op_s2 != ACC_HOLD) begin
        thm_acc_low_s3   <= acc_low_sum[DIGIT_W-1:0];
        thm_acc_high_s3  <= acc_high_sum;
        thm_acc_carry_s3 <= acc_low_sum[ACC_HIGH_W-1:DIGIT_W];
      end
    end
  end

  // narrowing of the products
  wire [ACC_HIGH_W-1:0] acc_high = thm_acc_high_s3 +
      {{(ACC_HIGH_W - ACC_CARRY_W) {1'b0}}, thm_acc_carry_s3};
  wire bias_round_up = thm_acc_low_s3[BIAS_FRAC-1] &&
      ((|thm_acc_low_s3[BIAS_FRAC-2:0]) || thm_acc_low_s3[BIAS_FRAC]);
  wire [BIAS_LOW_W-1:0] bias_low = thm_acc_low_s3[DIGIT_W-1:BIAS_FRAC] +
      {{(BIAS_LOW_W - 1) {1'b0}}, bias_round_up};
  wire bias_low_carry = bias_round_up && (&thm_acc_low_s3[DIGIT_W-1:BIAS_FRAC]);
  wire [ACC_HIGH_W:0] bias_high = {1'b0, acc_high} + {{ACC_HIGH_W{1'b0}}, bias_low_carry};
  wire [E_W-1:0] bias_w = {{(E_W - ACC_HIGH_W - 1 - BIAS_LOW_W) {1'b0}}, bias_high, bias_low};
  wire bias_now = pass_valid && (step == CAP_BIAS);

  // round up at the digit capture, its carry enters the upper bits at the output capture
  wire product_round_up = thm_round_q && (thm_sticky_q || thm_acc_low_s3[0]);
  wire [DIGIT_W:0] digit_rounded = {1'b0, thm_acc_low_s3} + {{DIGIT_W{1'b0}}, product_round_up};
  wire [DIGIT_W-1:0] product_mid = thm_acc_low_s3 + {{(DIGIT_W - 1) {1'b0}}, thm_digit_carry_q};
  wire product_mid_carry = thm_digit_carry_q && (&thm_acc_low_s3);
  wire [DIGIT_W-1:0] product_top = acc_high[DIGIT_W-1:0] +
      {{(DIGIT_W - 1) {1'b0}}, product_mid_carry};
  wire [E_W-1:0] product_high = {product_top, product_mid, thm_digit_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thm_bias_w_q <= {E_W{1'b0}};
      thm_pend_bias_q <= {E_W{1'b0}};
      thm_bias_valid_q <= 1'b0;
      thm_bias_high_q <= 1'b0;
      thm_sticky_q <= 1'b0;
      thm_round_q <= 1'b0;
      thm_digit_q <= {DIGIT_W{1'b0}};
      thm_digit_carry_q <= 1'b0;
      thm_out1_q <= {E_W{1'b0}};
      thm_out2_q <= {E_W{1'b0}};
      thm_therm_energy_q <= {E_W{1'b0}};
    end else begin
      thm_bias_valid_q <= bias_now;
      thm_bias_high_q  <= thm_bias_valid_q;
      // The bias for D has a register of its own that is zero outside thm_bias_valid, which
      // keeps the valid flag off the 48-bit pending sum.
      thm_pend_bias_q  <= bias_now ? bias_w : {E_W{1'b0}};
      case (step)
        CAP_BIAS: begin
          thm_bias_w_q <= bias_w;
        end
        CAP_H1_LOW, CAP_H2_LOW: begin
          thm_sticky_q <= |thm_acc_low_s3;
        end
        CAP_H1_ROUND, CAP_H2_ROUND: begin
          thm_round_q  <= thm_acc_low_s3[DIGIT_W-1];
          thm_sticky_q <= thm_sticky_q || (|thm_acc_low_s3[DIGIT_W-2:0]);
        end
        CAP_H1_DIGIT, CAP_H2_DIGIT: begin
          thm_digit_q <= digit_rounded[DIGIT_W-1:0];
          thm_digit_carry_q <= digit_rounded[DIGIT_W];
        end
        CAP_GAIN_LOW: begin
          thm_digit_q <= thm_acc_low_s3;
          thm_digit_carry_q <= 1'b0;
        end
        CAP_H1_OUT: begin
          thm_out1_q <= product_high;
        end
        CAP_H2_OUT: begin
          thm_out2_q <= product_high;
        end
        CAP_GAIN_OUT: begin
          thm_therm_energy_q <= product_high;
        end
        default: begin
        end
      endcase
    end
  end

  // first and second section
  wire [HALF_W:0] h1_diff_low = {1'b0, thm_h1_q[HALF_W-1:0]} - {1'b0, thm_out1_q[HALF_W-1:0]};
  wire [HALF_W-1:0] h1_diff_high = thm_h1_q[E_W-1:HALF_W] - thm_out1_q[E_W-1:HALF_W] -
      {{(HALF_W - 1) {1'b0}}, thm_h1_borrow_q};
  wire [HALF_W:0] h1_new_low = {1'b0, thm_h1_diff_q[HALF_W-1:0]} + {1'b0, thm_proc_q[HALF_W-1:0]};
  wire [HALF_W:0] h1_new_high = {1'b0, thm_h1_diff_q[E_W-1:HALF_W]} +
      {1'b0, thm_proc_q[E_W-1:HALF_W]} + {{HALF_W{1'b0}}, thm_h1_carry_q};

  // The second section adds out1 to H2 before out2 is ready and takes out2 off afterwards.
  // out2 never exceeds H2, so this gives the same saturated result as the order of the formula.
  wire [HALF_W:0] h2_sum_low = {1'b0, thm_h2_q[HALF_W-1:0]} + {1'b0, thm_out1_q[HALF_W-1:0]};
  wire [HALF_W:0] h2_sum_high = {1'b0, thm_h2_q[E_W-1:HALF_W]} +
      {1'b0, thm_out1_q[E_W-1:HALF_W]} + {{HALF_W{1'b0}}, thm_h2_carry_q};
  wire [HALF_W:0] h2_new_low = {1'b0, thm_h2_sum_q[HALF_W-1:0]} - {1'b0, thm_out2_q[HALF_W-1:0]};
  wire [HALF_W:0] h2_new_high = thm_h2_sum_q[E_W:HALF_W] - {1'b0, thm_out2_q[E_W-1:HALF_W]} -
      {{HALF_W{1'b0}}, thm_h2_borrow_q};

  // sum and error, the error as Q - H1' - H2' with a signed carry between the halves
  wire [HALF_W:0] sum_low = {1'b0, thm_h1_new_q[HALF_W-1:0]} + {1'b0, thm_h2_new_q[HALF_W-1:0]};
  wire [SUM_HIGH_W-1:0] sum_high = {1'b0, thm_h1_new_q[E_W-1:HALF_W]} +
      {1'b0, thm_h2_new_q[E_W-1:HALF_W]} + {{HALF_W{1'b0}}, thm_sum_carry_q};
  wire [HALF_W+1:0] err_low = {2'b00, thm_therm_energy_q[HALF_W-1:0]} -
      {2'b00, thm_h1_new_q[HALF_W-1:0]} - {2'b00, thm_h2_new_q[HALF_W-1:0]};
  wire [ERR_HIGH_W-1:0] err_high = {2'b00, thm_therm_energy_q[E_W-1:HALF_W]} -
      {2'b00, thm_h1_new_q[E_W-1:HALF_W]} - {2'b00, thm_h2_new_q[E_W-1:HALF_W]} +
      {{(ERR_HIGH_W - 2) {thm_err_carry_q[1]}}, thm_err_carry_q};

  // signed round half to even of err / 2^shift, shifts past the width leave the sign
  wire [STEP_W-1:0] err_wide = {{(STEP_W - ERR_W) {thm_err_q[ERR_W-1]}}, thm_err_q};
  wire [STEP_W-1:0] low_mask = ~({STEP_W{1'b1}} << thm_shift_q);
  wire [STEP_W-1:0] sticky_mask = low_mask >> 1;
  wire [STEP_W-1:0] half_mask = low_mask & ~sticky_mask;
  wire [STEP_W-1:0] err_shifted = $signed(err_wide) >>> thm_shift_q;
  wire err_half = |(err_wide & half_mask);
  wire err_sticky = |(err_wide & sticky_mask);

  // trim + step, and step > room as (shifted > room) or (round up and shifted == room)
  wire signed [ROOM_HIGH_W-1:0] shifted_high = {
    {(TRIM_SUM_W - STEP_W) {thm_shifted_q[STEP_W-1]}}, thm_shifted_q[STEP_W-1:HALF_W]
  };
  wire [HALF_W:0] trim_low = {1'b0, thm_trim_q[HALF_W-1:0]} + {1'b0, thm_shifted_q[HALF_W-1:0]} +
      {{HALF_W{1'b0}}, thm_round_up_q};
  wire [TRIM_HIGH_W-1:0] trim_high = thm_trim_q[TRIM_W-1:HALF_W] +
      thm_shifted_q[TRIM_W-1:HALF_W] + {{(TRIM_HIGH_W - 1) {1'b0}}, thm_trim_carry_q};
  wire above_low = (thm_shifted_q[HALF_W-1:0] > thm_room_above_q[HALF_W-1:0]) ||
      (thm_round_up_q && (thm_shifted_q[HALF_W-1:0] == thm_room_above_q[HALF_W-1:0]));
  wire below_low = (thm_shifted_q[HALF_W-1:0] > thm_room_below_q[HALF_W-1:0]) ||
      (thm_round_up_q && (thm_shifted_q[HALF_W-1:0] == thm_room_below_q[HALF_W-1:0]));
  wire signed [ROOM_HIGH_W-1:0] room_above_top = thm_room_above_q[TRIM_SUM_W-1:HALF_W];
  wire signed [ROOM_HIGH_W-1:0] room_below_top = thm_room_below_q[TRIM_SUM_W-1:HALF_W];
  wire step_above = (shifted_high > room_above_top) ||
      ((shifted_high == room_above_top) && thm_above_low_q);
  wire step_not_below = (shifted_high > room_below_top) ||
      ((shifted_high == room_below_top) && thm_below_low_q);

  // trim clamp and model
  always @(*) begin
    if ((TRIM_EN == 0) || !thm_seen_proc_q) begin
      trim_next = thm_trim_q;
    end else if (thm_above_q) begin
      trim_next = {1'b0, thm_limit_q};
    end else if (thm_below_q) begin
      trim_next = thm_limit_neg_q;
    end else begin
      trim_next = thm_trim_sum_q;
    end
  end

  wire [HALF_W:0] model_low = {1'b0, thm_sum_q[HALF_W-1:0]} + {1'b0, trim_next[HALF_W-1:0]};
  wire [MODEL_HIGH_W-1:0] sum_top = {{(MODEL_HIGH_W - SUM_HIGH_W) {1'b0}}, thm_sum_q[E_W:HALF_W]};
  wire [MODEL_HIGH_W-1:0] trim_top = {
    {(MODEL_HIGH_W - TRIM_HIGH_W) {thm_trim_new_q[TRIM_W-1]}}, thm_trim_new_q[TRIM_W-1:HALF_W]
  };
  wire [MODEL_HIGH_W-1:0] model_high = sum_top + trim_top +
      {{(MODEL_HIGH_W - 1) {1'b0}}, thm_model_carry_q};
  wire model_negative = thm_model_sum_q[MODEL_SUM_W-1];
  wire model_over = |thm_model_sum_q[MODEL_SUM_W-2:E_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thm_h1_diff_q <= {E_W{1'b0}};
      thm_h1_borrow_q <= 1'b0;
      thm_h1_new_q <= {E_W{1'b0}};
      thm_h1_carry_q <= 1'b0;
      thm_h2_sum_q <= {(E_W + 1) {1'b0}};
      thm_h2_carry_q <= 1'b0;
      thm_h2_new_q <= {E_W{1'b0}};
      thm_h2_borrow_q <= 1'b0;
      thm_sum_q <= {(E_W + 1) {1'b0}};
      thm_sum_carry_q <= 1'b0;
      thm_err_q <= {ERR_W{1'b0}};
      thm_err_carry_q <= 2'b00;
      thm_shifted_q <= {STEP_W{1'b0}};
      thm_round_up_q <= 1'b0;
      thm_trim_sum_q <= {TRIM_W{1'b0}};
      thm_trim_carry_q <= 1'b0;
      thm_above_low_q <= 1'b0;
      thm_below_low_q <= 1'b0;
      thm_above_q <= 1'b0;
      thm_below_q <= 1'b0;
      thm_trim_new_q <= {TRIM_W{1'b0}};
      thm_model_sum_q <= {MODEL_SUM_W{1'b0}};
      thm_model_carry_q <= 1'b0;
    end else begin
      case (step)
        STEP_H1_LOW: begin
          thm_h1_diff_q[HALF_W-1:0] <= h1_diff_low[HALF_W-1:0];
          thm_h1_borrow_q <= h1_diff_low[HALF_W];
          thm_h2_sum_q[HALF_W-1:0] <= h2_sum_low[HALF_W-1:0];
          thm_h2_carry_q <= h2_sum_low[HALF_W];
        end
        STEP_H1_HIGH: begin
          thm_h1_diff_q[E_W-1:HALF_W] <= h1_diff_high;
          thm_h1_new_q[HALF_W-1:0] <= h1_new_low[HALF_W-1:0];
          thm_h1_carry_q <= h1_new_low[HALF_W];
          thm_h2_sum_q[E_W:HALF_W] <= h2_sum_high;
        end
        STEP_H1_NEW: begin
          if (h1_new_high[HALF_W]) begin
            thm_h1_new_q <= E_MAX;
          end else begin
            thm_h1_new_q[E_W-1:HALF_W] <= h1_new_high[HALF_W-1:0];
          end
        end
        STEP_H2_LOW: begin
          if (SECOND_SECTION_EN != 0) begin
            thm_h2_new_q[HALF_W-1:0] <= h2_new_low[HALF_W-1:0];
            thm_h2_borrow_q <= h2_new_low[HALF_W];
          end
        end
        STEP_H2_NEW: begin
          if (SECOND_SECTION_EN == 0) begin
            thm_h2_new_q <= {E_W{1'b0}};
          end else if (h2_new_high[HALF_W]) begin
            thm_h2_new_q <= E_MAX;
          end else begin
            thm_h2_new_q[E_W-1:HALF_W] <= h2_new_high[HALF_W-1:0];
          end
        end
        STEP_SUM_LOW: begin
          thm_sum_q[HALF_W-1:0] <= sum_low[HALF_W-1:0];
          thm_sum_carry_q <= sum_low[HALF_W];
          thm_err_q[HALF_W-1:0] <= err_low[HALF_W-1:0];
          thm_err_carry_q <= err_low[HALF_W+1:HALF_W];
        end
        STEP_SUM_HIGH: begin
          thm_sum_q[E_W:HALF_W] <= sum_high;
          thm_err_q[ERR_W-1:HALF_W] <= err_high;
        end
        STEP_SHIFT: begin
          thm_shifted_q  <= err_shifted;
          thm_round_up_q <= err_half && (err_sticky || err_shifted[0]);
        end
        STEP_TRIM_LOW: begin
          thm_trim_sum_q[HALF_W-1:0] <= trim_low[HALF_W-1:0];
          thm_trim_carry_q <= trim_low[HALF_W];
          thm_above_low_q <= above_low;
          thm_below_low_q <= below_low;
        end
        STEP_TRIM_HIGH: begin
          thm_trim_sum_q[TRIM_W-1:HALF_W] <= trim_high;
          thm_above_q <= step_above;
          thm_below_q <= !step_not_below;
        end
        STEP_CLAMP: begin
          thm_trim_new_q <= trim_next;
          thm_model_sum_q[HALF_W-1:0] <= model_low[HALF_W-1:0];
          thm_model_carry_q <= model_low[HALF_W];
        end
        STEP_MODEL: begin
          thm_model_sum_q[MODEL_SUM_W-1:HALF_W] <= model_high;
        end
        default: begin
        end
      endcase
    end
  end

  // publish
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thm_publish_q <= 1'b0;
      thm_h1_q <= {E_W{1'b0}};
      thm_h2_q <= {E_W{1'b0}};
      thm_trim_q <= {TRIM_W{1'b0}};
      thm_model_q <= {E_W{1'b0}};
    end else begin
      thm_publish_q <= publish_now;
      if (publish_now) begin
        thm_h1_q   <= thm_h1_new_q;
        thm_h2_q   <= thm_h2_new_q;
        thm_trim_q <= (TRIM_EN != 0) ? thm_trim_new_q : {TRIM_W{1'b0}};
        if (model_negative) begin
          thm_model_q <= {E_W{1'b0}};
        end else if (model_over) begin
          thm_model_q <= E_MAX;
        end else begin
          thm_model_q <= thm_model_sum_q[E_W-1:0];
        end
      end
    end
  end

  assign pend = thm_pend_q;
  assign bias_valid = thm_bias_valid_q;
  assign bias_energy = thm_bias_w_q;
  assign publish = thm_publish_q;
  assign h1 = thm_h1_q;
  assign h2 = thm_h2_q;
  assign trim = thm_trim_q;
  assign model = thm_model_q;

endmodule
