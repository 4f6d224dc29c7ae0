module mpc_shadow_sva (
    clk,
    rst_n,
    reg_commit_write,
    int_commit_go,
    adm_commit_go,
    reg_commit_pending,
    reg_commit_done,
    reg_est_commit_req,
    reg_dec_commit_req,
    reg_lead_shadow,
    reg_cooldown_shadow,
    reg_defer_max_shadow,
    reg_shift_shadow,
    reg_budget_shadow,
    reg_c1_shadow,
    reg_c2_shadow,
    reg_bias_shadow,
    reg_trim_base_shadow,
    reg_trim_gain_shadow,
    reg_trim_shift_shadow,
    reg_trim_limit_shadow,
    reg_coef_shadow,
    reg_coef,
    reg_shift,
    reg_bias,
    reg_lead,
    reg_cooldown,
    reg_defer_max,
    reg_budget,
    reg_c1,
    reg_c2,
    reg_trim_base,
    reg_trim_gain,
    reg_trim_shift,
    reg_trim_limit
);

  // checks start one cycle after reset, because reset releases at a clock edge and the first
  // edge after it still finds every register at its reset value
  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_armed_q <= 1'b0;
    else sva_armed_q <= 1'b1;
  end

  `include "mpc_params.vh"

  localparam STAGE_E_W = NUM_STAGES * E_W;
  localparam COEF_TABLE_W = NUM_STAGES * NUM_CH * COEF_W;
  localparam BIAS_TABLE_W = NUM_STAGES * NUM_CLASS * BIAS_W;
  localparam EST_GROUP_W = COEF_TABLE_W + NUM_STAGES * SHIFT_W + BIAS_TABLE_W + LEAD_W;
  localparam DEC_GROUP_W = 2 * STAGE_E_W + COOLDOWN_W + DEFER_W + 2 * NUM_STAGES * FRAC_W +
      NUM_STAGES * (CODE_W + GAIN_W + SHIFT_W);

  input logic clk;
  input logic rst_n;
  input logic reg_commit_write;
  input logic int_commit_go;
  input logic adm_commit_go;
  input logic reg_commit_pending;
  input logic reg_commit_done;
  input logic reg_est_commit_req;
  input logic reg_dec_commit_req;
  input logic [LEAD_W-1:0] reg_lead_shadow;
  input logic [COOLDOWN_W-1:0] reg_cooldown_shadow;
  input logic [DEFER_W-1:0] reg_defer_max_shadow;
  input logic [NUM_STAGES*SHIFT_W-1:0] reg_shift_shadow;
  input logic [STAGE_E_W-1:0] reg_budget_shadow;
  input logic [NUM_STAGES*FRAC_W-1:0] reg_c1_shadow;
  input logic [NUM_STAGES*FRAC_W-1:0] reg_c2_shadow;
  input logic [BIAS_TABLE_W-1:0] reg_bias_shadow;
  input logic [NUM_STAGES*CODE_W-1:0] reg_trim_base_shadow;
  input logic [NUM_STAGES*GAIN_W-1:0] reg_trim_gain_shadow;
  input logic [NUM_STAGES*SHIFT_W-1:0] reg_trim_shift_shadow;
  input logic [STAGE_E_W-1:0] reg_trim_limit_shadow;
  input logic [COEF_TABLE_W-1:0] reg_coef_shadow;
  input logic [COEF_TABLE_W-1:0] reg_coef;
  input logic [NUM_STAGES*SHIFT_W-1:0] reg_shift;
  input logic [BIAS_TABLE_W-1:0] reg_bias;
  input logic [LEAD_W-1:0] reg_lead;
  input logic [COOLDOWN_W-1:0] reg_cooldown;
  input logic [DEFER_W-1:0] reg_defer_max;
  input logic [STAGE_E_W-1:0] reg_budget;
  input logic [NUM_STAGES*FRAC_W-1:0] reg_c1;
  input logic [NUM_STAGES*FRAC_W-1:0] reg_c2;
  input logic [NUM_STAGES*CODE_W-1:0] reg_trim_base;
  input logic [NUM_STAGES*GAIN_W-1:0] reg_trim_gain;
  input logic [NUM_STAGES*SHIFT_W-1:0] reg_trim_shift;
  input logic [STAGE_E_W-1:0] reg_trim_limit;

  wire commit_start = reg_commit_write && !reg_commit_pending;

  wire [EST_GROUP_W-1:0] est_active = {reg_coef, reg_shift, reg_bias, reg_lead};
  wire [EST_GROUP_W-1:0] est_shadow = {
    reg_coef_shadow, reg_shift_shadow, reg_bias_shadow, reg_lead_shadow
  };
  wire [DEC_GROUP_W-1:0] dec_active = {
    reg_budget,
    reg_cooldown,
    reg_defer_max,
    reg_c1,
    reg_c2,
    reg_trim_base,
    reg_trim_gain,
    reg_trim_shift,
    reg_trim_limit
  };
  wire [DEC_GROUP_W-1:0] dec_shadow = {
    reg_budget_shadow,
    reg_cooldown_shadow,
    reg_defer_max_shadow,
    reg_c1_shadow,
    reg_c2_shadow,
    reg_trim_base_shadow,
    reg_trim_gain_shadow,
    reg_trim_shift_shadow,
    reg_trim_limit_shadow
  };

  // copies made since the last request
  logic est_copied_q;
  logic dec_copied_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_copied_q <= 1'b0;
      dec_copied_q <= 1'b0;
    end else begin
      if (commit_start) begin
        est_copied_q <= 1'b0;
        dec_copied_q <= 1'b0;
      end
      if (int_commit_go) est_copied_q <= 1'b1;
      if (adm_commit_go) dec_copied_q <= 1'b1;
    end
  end

  // requests
  ap_pending_until_both :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_commit_pending == (reg_est_commit_req || reg_dec_commit_req));

  ap_request_sets_both :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      commit_start |=> reg_est_commit_req && reg_dec_commit_req);

  ap_est_request_from_start :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $rose(
      reg_est_commit_req
  ) |-> $past(
      commit_start
  ));

  ap_dec_request_from_start :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $rose(
      reg_dec_commit_req
  ) |-> $past(
      commit_start
  ));

  ap_est_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_est_commit_req && !int_commit_go |=> reg_est_commit_req);

  ap_dec_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_dec_commit_req && !adm_commit_go |=> reg_dec_commit_req);

  ap_est_request_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      int_commit_go |=> !reg_est_commit_req);

  ap_dec_request_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      adm_commit_go |=> !reg_dec_commit_req);

  // copies
  ap_est_copy_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      int_commit_go |-> reg_est_commit_req);

  ap_dec_copy_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      adm_commit_go |-> reg_dec_commit_req);

  ap_est_copy_once :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      int_commit_go |-> !est_copied_q);

  ap_dec_copy_once :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      adm_commit_go |-> !dec_copied_q);

  ap_both_copied_at_end :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $fell(
      reg_commit_pending
  ) |-> est_copied_q && dec_copied_q);

  ap_done_at_end :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $fell(
      reg_commit_pending
  ) |-> $past(
      reg_commit_done
  ));

  ap_done_ends_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_commit_done |-> reg_commit_pending ##1 !reg_commit_pending);

  // active copies change only when copied, and take the shadow from before the edge
  ap_est_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      !int_commit_go |=> est_active == $past(
      est_active
  ));

  ap_dec_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      !adm_commit_go |=> dec_active == $past(
      dec_active
  ));

  ap_est_copy_value :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      int_commit_go |=> est_active == $past(
      est_shadow
  ));

  ap_dec_copy_value :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      adm_commit_go |=> dec_active == $past(
      dec_shadow
  ));

endmodule

bind mpc_shadow mpc_shadow_sva u_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .reg_commit_write     (reg_commit_write),
    .int_commit_go        (int_commit_go),
    .adm_commit_go        (adm_commit_go),
    .reg_commit_pending   (reg_commit_pending),
    .reg_commit_done      (reg_commit_done),
    .reg_est_commit_req   (reg_est_commit_req),
    .reg_dec_commit_req   (reg_dec_commit_req),
    .reg_lead_shadow      (reg_lead_shadow),
    .reg_cooldown_shadow  (reg_cooldown_shadow),
    .reg_defer_max_shadow (reg_defer_max_shadow),
    .reg_shift_shadow     (reg_shift_shadow),
    .reg_budget_shadow    (reg_budget_shadow),
    .reg_c1_shadow        (reg_c1_shadow),
    .reg_c2_shadow        (reg_c2_shadow),
    .reg_bias_shadow      (reg_bias_shadow),
    .reg_trim_base_shadow (reg_trim_base_shadow),
    .reg_trim_gain_shadow (reg_trim_gain_shadow),
    .reg_trim_shift_shadow(reg_trim_shift_shadow),
    .reg_trim_limit_shadow(reg_trim_limit_shadow),
    .reg_coef_shadow      (reg_coef_shadow),
    .reg_coef             (reg_coef),
    .reg_shift            (reg_shift),
    .reg_bias             (reg_bias),
    .reg_lead             (reg_lead),
    .reg_cooldown         (reg_cooldown),
    .reg_defer_max        (reg_defer_max),
    .reg_budget           (reg_budget),
    .reg_c1               (reg_c1),
    .reg_c2               (reg_c2),
    .reg_trim_base        (reg_trim_base),
    .reg_trim_gain        (reg_trim_gain),
    .reg_trim_shift       (reg_trim_shift),
    .reg_trim_limit       (reg_trim_limit)
);
