module mpc_fbs_disc_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          ro_valid,
    input logic [   4:0] ro_qubit,
    input logic [  15:0] ro_i,
    input logic [  15:0] ro_q,
    input logic [2047:0] reg_cal,
    input logic          dsc_valid_s1,
    input logic          dsc_valid_s2,
    input logic          dsc_valid,
    input logic [   4:0] dsc_qubit,
    input logic          dsc_state,
    input logic [  15:0] dsc_i,
    input logic [  15:0] dsc_q
);

  `include "mpc_fbs_params.vh"

  localparam int SINCE_W = 2;

  // cycles since reset, up to the latency
  logic [SINCE_W-1:0] since_reset_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset_q <= '0;
    else if (since_reset_q != SINCE_W'(DSC_LATENCY)) since_reset_q <= since_reset_q + 1'b1;
  end

  // reference state at full width
  logic [CAL_W-1:0] cal_entry;
  logic expected_state;

  assign cal_entry = reg_cal[ro_qubit*CAL_W+:CAL_W];

  always_comb begin
    longint weighted;
    longint threshold;
    weighted = longint'($signed(cal_entry[CAL_WI_LSB+:WEIGHT_W])) * longint'($signed(ro_i)) +
        longint'($signed(cal_entry[CAL_WQ_LSB+:WEIGHT_W])) * longint'($signed(ro_q));
    threshold = longint'($signed(cal_entry[CAL_THR_LSB+:THRESHOLD_W]));
    expected_state = weighted > threshold;
  end

  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset_q != SINCE_W'(DSC_LATENCY) |-> !dsc_valid);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset_q == SINCE_W'(DSC_LATENCY) |-> dsc_valid == $past(
      ro_valid, DSC_LATENCY
  ));

  a_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset_q == SINCE_W'(DSC_LATENCY) && dsc_valid |->
      dsc_qubit == $past(
      ro_qubit, DSC_LATENCY
  ) && dsc_i == $past(
      ro_i, DSC_LATENCY
  ) && dsc_q == $past(
      ro_q, DSC_LATENCY
  ));

  a_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset_q == SINCE_W'(DSC_LATENCY) && dsc_valid |->
      dsc_state == $past(
      expected_state, DSC_LATENCY
  ));

  // valid pipeline
  a_stage_two :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_valid_s2 == $past(dsc_valid_s1));

  a_stage_out :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_valid == $past(dsc_valid_s2));

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      dsc_valid
  ) && (!dsc_valid || !$isunknown(
      {dsc_qubit, dsc_state, dsc_i, dsc_q}
  )));

  c_state_one :
  cover property (@(posedge clk) disable iff (!rst_n) dsc_valid && dsc_state);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) dsc_valid [* 4]);

endmodule

bind mpc_fbs_disc mpc_fbs_disc_sva u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ro_valid    (ro_valid),
    .ro_qubit    (ro_qubit),
    .ro_i        (ro_i),
    .ro_q        (ro_q),
    .reg_cal     (reg_cal),
    .dsc_valid_s1(dsc_valid_s1),
    .dsc_valid_s2(dsc_valid_s2),
    .dsc_valid   (dsc_valid),
    .dsc_qubit   (dsc_qubit),
    .dsc_state   (dsc_state),
    .dsc_i       (dsc_i),
    .dsc_q       (dsc_q)
);
