module mpc_estimator_sva (
    clk,
    rst_n,
    int_est_valid,
    int_est_close,
    reg_coef,
    reg_shift,
    reg_bias,
    reg_lead,
    est_pulse_s,
    est_close_s,
    est_layer_energy,
    est_rec_valid,
    est_rec_bias,
    est_rec_kept,
    est_idle,
    est_lifetime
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
  localparam LAST_STAGE = 10;
  localparam LATENCY = LAST_STAGE + 1;
  localparam BIAS_USED_W = 36;

  input logic clk;
  input logic rst_n;
  input logic int_est_valid;
  input logic int_est_close;
  input logic [COEF_TABLE_W-1:0] reg_coef;
  input logic [NUM_STAGES*SHIFT_W-1:0] reg_shift;
  input logic [BIAS_TABLE_W-1:0] reg_bias;
  input logic [LEAD_W-1:0] reg_lead;
  input logic [LAST_STAGE:1] est_pulse_s;
  input logic [LAST_STAGE:1] est_close_s;
  input logic [STAGE_E_W-1:0] est_layer_energy;
  input logic est_rec_valid;
  input logic [STAGE_E_W-1:0] est_rec_bias;
  input logic [STAGE_E_W-1:0] est_rec_kept;
  input logic est_idle;
  input logic [STAGE_E_W-1:0] est_lifetime;

  wire est_in_flight = |est_pulse_s || |est_close_s;

  // read by the testbench
  int unsigned failures = 0;

  // record timing
  ap_record_after_close :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      int_est_valid && int_est_close |-> ##LATENCY est_rec_valid)
  else begin
    failures++;
    $error("ap_record_after_close");
  end

  ap_record_from_close :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      est_rec_valid |-> $past(int_est_valid && int_est_close, LATENCY))
  else begin
    failures++;
    $error("ap_record_from_close");
  end

  ap_pulse_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !(|(est_pulse_s & est_close_s)))
  else begin
    failures++;
    $error("ap_pulse_kind");
  end

  // idle flag
  ap_idle_no_input :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) est_idle |-> !int_est_valid)
  else begin
    failures++;
    $error("ap_idle_no_input");
  end

  ap_busy_after_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      int_est_valid |-> (!est_idle) [* LATENCY])
  else begin
    failures++;
    $error("ap_busy_after_pulse");
  end

  ap_busy_until_record :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      int_est_valid && int_est_close |-> (!est_idle) [* LATENCY + 1])
  else begin
    failures++;
    $error("ap_busy_until_record");
  end

  ap_idle_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (!int_est_valid) [* LATENCY + 1] |-> est_idle)
  else begin
    failures++;
    $error("ap_idle_when_drained");
  end

  // parameters may change only while no token is in flight
  ap_params_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      est_in_flight |-> $stable(reg_coef) && $stable(reg_shift) && $stable(reg_bias) &&
          $stable(reg_lead))
  else begin
    failures++;
    $error("ap_params_stable");
  end

  // accumulators
  ap_layer_restart :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      est_close_s[LAST_STAGE] |=> est_layer_energy == '0)
  else begin
    failures++;
    $error("ap_layer_restart");
  end

  ap_lifetime_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      !est_pulse_s[LAST_STAGE] |=> $stable(est_lifetime))
  else begin
    failures++;
    $error("ap_lifetime_hold");
  end

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage
    ap_lifetime_rises :
    assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
        est_lifetime[stage*E_W+:E_W] >= $past(est_lifetime[stage*E_W+:E_W]))
    else begin
      failures++;
      $error("ap_lifetime_rises");
    end

    ap_layer_rises :
    assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
        !est_close_s[LAST_STAGE] |=>
            est_layer_energy[stage*E_W+:E_W] >= $past(est_layer_energy[stage*E_W+:E_W]))
    else begin
      failures++;
      $error("ap_layer_rises");
    end

    ap_bias_range :
    assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
        est_rec_valid |-> est_rec_bias[stage*E_W+BIAS_USED_W+:E_W-BIAS_USED_W] == '0)
    else begin
      failures++;
      $error("ap_bias_range");
    end

    ap_kept_within_full :
    assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
        est_rec_valid |-> est_rec_kept[stage*E_W+:E_W] <= est_rec_bias[stage*E_W+:E_W])
    else begin
      failures++;
      $error("ap_kept_within_full");
    end
  end

endmodule

bind mpc_estimator mpc_estimator_sva u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .int_est_valid   (int_est_valid),
    .int_est_close   (int_est_close),
    .reg_coef        (reg_coef),
    .reg_shift       (reg_shift),
    .reg_bias        (reg_bias),
    .reg_lead        (reg_lead),
    .est_pulse_s     (est_pulse_s),
    .est_close_s     (est_close_s),
    .est_layer_energy(est_layer_energy),
    .est_rec_valid   (est_rec_valid),
    .est_rec_bias    (est_rec_bias),
    .est_rec_kept    (est_rec_kept),
    .est_idle        (est_idle),
    .est_lifetime    (est_lifetime)
);
