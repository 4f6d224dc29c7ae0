module mpc_admission_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         est_rec_valid,
    input logic [  2:0] est_rec_desc,
    input logic [191:0] est_rec_bias,
    input logic [191:0] est_rec_kept,
    input logic         pb_start_valid,
    input logic [  2:0] pb_start_desc,
    input logic         pb_end_valid,
    input logic [  2:0] pb_end_desc,
    input logic [191:0] thm_model,
    input logic [191:0] thm_pend,
    input logic         thm_bias_valid,
    input logic [191:0] reg_budget,
    input logic         reg_dec_commit_req,
    input logic         trp_set,
    input logic         trim_zero,
    input logic         bias_kept,
    input logic         est_change,
    input logic         pb_free_valid,
    input logic [  2:0] pb_free_desc,
    input logic [  7:0] adm_admit,
    input logic [  7:0] adm_discard,
    input logic         adm_dep_valid,
    input logic         adm_charge_valid,
    input logic [  2:0] adm_charge_desc,
    input logic [191:0] adm_charge_bias,
    input logic         adm_abort_valid,
    input logic         adm_abort_evt,
    input logic         adm_log_valid,
    input logic [  3:0] adm_log_kind,
    input logic         adm_commit_go,
    input logic [  7:0] adm_wait_q,
    input logic [  7:0] adm_deferred_q,
    input logic [  7:0] adm_queued_q,
    input logic [  7:0] adm_skip_due,
    input logic [ 15:0] adm_skip_q,
    input logic [  2:0] adm_head_q,
    input logic         adm_running_q,
    input logic [  2:0] adm_run_desc_q,
    input logic         adm_eval_s1,
    input logic         adm_eval_s2,
    input logic         adm_eval_s3,
    input logic         adm_eval_s4,
    input logic         adm_eval_start,
    input logic         adm_admit_any,
    input logic         adm_dec_req,
    input logic         adm_dec_pend_q,
    input logic         adm_trip_abort,
    input logic [  7:0] adm_trip_seq,
    input logic         adm_budget_abort,
    input logic [  7:0] adm_dec_seq,
    input logic         int_open_valid,
    input logic [  2:0] int_open_desc,
    input logic [  7:0] int_cur_seq,
    input logic         adm_trip_pend_q,
    input logic         reg_flush,
    input logic         adm_flush_pend_q,
    input logic         own_add_apply,
    input logic [  2:0] own_add_desc,
    input logic [  7:0] adm_discard_now,
    input logic [207:0] own_owed_pulse,
    input logic [  7:0] own_owed_carry,
    input logic [  7:0] own_owing_q,
    input logic [  7:0] own_billed_q,
    input logic [  7:0] own_release_q,
    input logic         own_dep_valid_q,
    input logic         own_rel_valid_q,
    input logic         own_mark_new_valid_q,
    input logic         own_mark_valid_q,
    input logic [211:0] own_mark_q,
    input logic [211:0] own_cap_q,
    input logic [211:0] own_used_q,
    input logic         own_take_valid_q,
    input logic         own_reach_valid_q,
    input logic [191:0] thm_bias_dep
);

  // checks start one cycle after reset, because reset releases at a clock edge and the first
  // edge after it still finds every register at its reset value
  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_armed_q <= 1'b0;
    else sva_armed_q <= 1'b1;
  end

  localparam int NUM_DESC = 8;
  localparam int NUM_STAGES = 4;
  localparam int E_W = 48;
  localparam int COUNT_W = E_W + 5;
  localparam int SUM_W = E_W + 4;

  // budget bound and bias cover
  // A layer recorded before a trip, or before an estimate-group copy that changes a bias or LEAD,
  // is stale until its descriptor is freed. Its bias can be charged beyond its estimate, and the
  // excess is taken from the front of the queue, which spends the estimates of the layers behind
  // it. The shortfall outlives the stale layer, so a stage re-arms only once a take is covered by
  // the retire mark of a layer freed after the last stale one (OB then holds exactly the estimates
  // behind that layer), or once nothing is owed two takes after the last stale free. A copy that
  // leaves the biases and LEAD alone changes no charge. A nonzero trim or a change of reg_budget
  // stops only the bound, which re-arms at the next admission because every admission
  // re-establishes it.
  logic [7:0] recorded_q;
  logic [7:0] stale_q;
  logic [NUM_STAGES-1:0] draining_q;
  logic [1:0] takes_q;
  logic mark_new_fresh_q;
  logic mark_fresh_q;
  logic [NUM_STAGES-1:0] bound_q;
  logic [191:0] budget_q;
  logic bias_entered_q;
  logic bias_pending_q;
  logic [191:0] take_q;

  wire settled = own_owing_q == '0 && own_billed_q == '0 && own_release_q == '0 && !own_add_apply &&
      !own_dep_valid_q && !own_rel_valid_q && !own_mark_new_valid_q && !own_mark_valid_q &&
      !own_reach_valid_q;
  wire stale_cause = trp_set || est_change || !bias_kept;
  wire [7:0] record_bit = est_rec_valid ? 8'd1 << est_rec_desc : 8'd0;
  wire [7:0] free_bit = pb_free_valid ? 8'd1 << pb_free_desc : 8'd0;
  wire budget_changed = reg_budget != budget_q;
  wire free_billed = pb_free_valid &&
      (own_billed_q[pb_free_desc] || (own_add_apply && own_add_desc == pb_free_desc));
  wire stale_left = (stale_q & ~free_bit) != '0;

  // take within the retire mark, per stage
  logic [NUM_STAGES-1:0] mark_reached;
  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      logic [COUNT_W-1:0] room;
      room = own_mark_q[s*COUNT_W+:COUNT_W] - own_used_q[s*COUNT_W+:COUNT_W] -
          COUNT_W'(take_q[s*E_W+:E_W]);
      mark_reached[s] = !room[COUNT_W-1];
    end
  end
  wire [NUM_STAGES-1:0] stage_clean = {NUM_STAGES{own_take_valid_q && own_mark_valid_q && mark_fresh_q}} &
      mark_reached;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recorded_q <= '0;
      stale_q <= '0;
      draining_q <= '0;
      takes_q <= '0;
      mark_new_fresh_q <= 1'b0;
      mark_fresh_q <= 1'b0;
      bound_q <= '0;
      budget_q <= '0;
      bias_entered_q <= 1'b0;
      bias_pending_q <= 1'b0;
    end else begin
      recorded_q <= (recorded_q | record_bit) & ~free_bit;
      if (trp_set || est_change) stale_q <= (stale_q | recorded_q | record_bit) & ~free_bit;
      else stale_q <= stale_q & ~free_bit;
      if (stale_cause || stale_q != '0) takes_q <= '0;
      else if (own_take_valid_q && takes_q != 2'd2) takes_q <= takes_q + 2'd1;

      // the mark of a free after the last stale one, as mpc_owed captures and uses it
      if (stale_cause) begin
        mark_new_fresh_q <= 1'b0;
        mark_fresh_q <= 1'b0;
      end else begin
        if (free_billed) mark_new_fresh_q <= !stale_left;
        if (own_take_valid_q) mark_fresh_q <= mark_new_fresh_q;
      end

      if (stale_cause) draining_q <= '1;
      else if (stale_q == '0 && settled && takes_q == 2'd2) draining_q <= '0;
      else if (stale_q == '0) draining_q <= draining_q & ~stage_clean;
      if (stale_cause || !trim_zero || budget_changed) bound_q <= '0;
      else if (adm_admit_any) bound_q <= bound_q | ~draining_q;
      budget_q <= reg_budget;
      if (thm_bias_valid) take_q <= thm_bias_dep;
      bias_entered_q <= thm_bias_valid;
      bias_pending_q <= bias_entered_q;
    end
  end

  logic [NUM_STAGES-1:0] over_budget;
  logic [NUM_STAGES-1:0] take_uncovered;
  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      logic [COUNT_W-1:0] bias_owed;
      logic [  SUM_W-1:0] total;
      bias_owed = own_cap_q[s*COUNT_W+:COUNT_W] - own_used_q[s*COUNT_W+:COUNT_W];
      total = SUM_W'(thm_model[s*E_W+:E_W]) + SUM_W'(thm_pend[s*E_W+:E_W]) +
          own_owed_pulse[s*SUM_W+:SUM_W] + (SUM_W'(own_owed_carry[s*2+:2]) << (SUM_W / 2)) +
          SUM_W'(bias_owed);
      over_budget[s] = bias_owed >= COUNT_W'(1) << SUM_W || total > SUM_W'(reg_budget[s*E_W+:E_W]);
      take_uncovered[s] = COUNT_W'(take_q[s*E_W+:E_W]) > bias_owed;
    end
  end

  // bias_w is in D from the cycle after thm_bias_valid and leaves OB at most two cycles later.
  // A new budget is already in reg_budget in the cycle bound_q sees the change, so that cycle is
  // left out as well.
  a_budget_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      !bias_entered_q && !bias_pending_q && !budget_changed |-> (over_budget & bound_q) == '0);

  a_bias_covered :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      own_take_valid_q |-> (take_uncovered & ~draining_q) == '0);

  // how often the two checks were armed, counting stages
  int bound_cycles;
  int bound_admits;
  int covered_takes;
  always_ff @(posedge clk) begin
    if (rst_n && sva_armed_q) bound_cycles <= bound_cycles + $countones(bound_q);
    if (rst_n && sva_armed_q && adm_admit_any) bound_admits <= bound_admits + $countones(bound_q);
    if (rst_n && sva_armed_q && own_take_valid_q) covered_takes <= covered_takes + $countones(~draining_q);
  end

  final
    $display("mpc_admission_sva: budget bound armed in %0d stage cycles and at %0d stage admissions, bias cover at %0d stage takes",
             bound_cycles, bound_admits, covered_takes);

  // discarded layers whose pulse energy is still in OE
  logic [7:0] leaving_q;
  wire  [7:0] add_bit = own_add_apply ? 8'd1 << own_add_desc : 8'd0;
  wire  [7:0] leaving_now = adm_discard_now & (own_owing_q | add_bit);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) leaving_q <= '0;
    else leaving_q <= (leaving_q & own_owing_q) | leaving_now;
  end

  // no evaluation samples O from a discard until the discarded energy has left it
  a_no_sample_while_leaving :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      adm_eval_s1 && ((leaving_q & own_owing_q) != '0 || leaving_now != '0) |=> !adm_eval_s2);

  // the charged bias estimate is the layer's GK or G and never above G
  logic [8*192-1:0] full_q;
  logic [8*192-1:0] kept_q;
  always_ff @(posedge clk) begin
    if (est_rec_valid) begin
      full_q[est_rec_desc*192+:192] <= est_rec_bias;
      kept_q[est_rec_desc*192+:192] <= est_rec_kept;
    end
  end

  wire [191:0] charge_full = full_q[adm_charge_desc*192+:192];
  wire [191:0] charge_kept = kept_q[adm_charge_desc*192+:192];
  logic charge_within;
  always_comb begin
    charge_within = 1'b1;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (adm_charge_bias[s*E_W+:E_W] > charge_full[s*E_W+:E_W]) charge_within = 1'b0;
    end
  end

  a_charge_is_estimate :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      adm_charge_valid |-> adm_charge_bias == charge_kept || adm_charge_bias == charge_full);

  a_charge_within_full :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      adm_charge_valid |-> charge_within);

  // the admit bit rises six cycles after the first cycle of the evaluation that admits
  localparam int ADMIT_DELAY = 6;

  wire [7:0] start_bit = adm_eval_start ? 8'd1 << adm_head_q : 8'd0;

  a_admit_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (adm_admit & ~$past(adm_admit) & ~$past(start_bit, ADMIT_DELAY)) == '0)
  else $error("admit bits %b rose without an evaluation started %0d cycles before",
              $sampled(adm_admit & ~$past(adm_admit)), ADMIT_DELAY);

  // decision bits
  a_admit_discard_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) (adm_admit & adm_discard) == '0);

  a_start_admitted :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) pb_start_valid |-> adm_admit[pb_start_desc]);

  a_release_not_admitted :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) (own_release_q & adm_admit) == '0);

  // deposits
  a_deposit_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) pb_end_valid |=> adm_dep_valid);

  a_deposit_only_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !pb_end_valid |=> !adm_dep_valid);

  a_end_is_running :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_end_valid |-> (pb_start_valid && pb_start_desc == pb_end_desc) ||
                       (adm_running_q && adm_run_desc_q == pb_end_desc));

  a_start_end_same_layer :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_start_valid && pb_end_valid |-> pb_start_desc == pb_end_desc);

  a_bias_spaced :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      thm_bias_valid |=> !thm_bias_valid ##1 !thm_bias_valid);

  // records and head
  a_arrival_on_clean_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) est_rec_valid |-> !adm_queued_q[est_rec_desc]);

  a_skipped_record_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      est_rec_valid && adm_skip_due[est_rec_desc] |-> (adm_wait_q | adm_deferred_q) == '0);

  // Layers from their header on, by the shot number they opened with. A flush discards every
  // layer that has not started, and an abort every layer of its shot that has not started and is
  // not admitted, whether or not its record has arrived. Layers that the intake opens in the two
  // cycles after a flush, or in the shot of a recent abort, are discarded as they open. The bit
  // then stays set until the descriptor is freed.
  localparam int ABORT_REACH = 8;

  logic [7:0] live_q;
  logic [7:0] begun_q;
  logic [7:0] seq_q[NUM_DESC];
  logic [1:0] flush_q;
  logic abort_seen_q;
  logic [7:0] abort_seq_q;
  int abort_age_q;
  logic [7:0] discard_due_q;
  logic [7:0] discard_kept_q;

  wire [7:0] open_bit = int_open_valid ? 8'd1 << int_open_desc : 8'd0;
  wire [7:0] begin_bit = pb_start_valid ? 8'd1 << pb_start_desc : 8'd0;
  wire [7:0] free_now = pb_free_valid ? 8'd1 << pb_free_desc : 8'd0;
  wire abort_now = adm_trip_abort || adm_budget_abort;
  wire [7:0] abort_now_seq = adm_trip_abort ? adm_trip_seq : adm_dec_seq;
  wire open_late = flush_q != 2'b00 ||
      (abort_seen_q && abort_age_q < ABORT_REACH && int_cur_seq == abort_seq_q);

  logic [7:0] discard_due;
  always_comb begin
    for (int d = 0; d < NUM_DESC; d++) begin
      logic [7:0] seq;
      logic waiting;
      seq = open_bit[d] ? int_cur_seq : seq_q[d];
      waiting = (live_q[d] || open_bit[d]) && !begun_q[d] && !begin_bit[d] && !free_now[d];
      discard_due[d] = waiting && (reg_flush ||
          (adm_trip_abort && seq == adm_trip_seq) ||
          (adm_budget_abort && !adm_admit[d] && seq == adm_dec_seq) ||
          (open_bit[d] && open_late));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      begun_q <= '0;
      flush_q <= '0;
      abort_seen_q <= 1'b0;
      abort_seq_q <= '0;
      abort_age_q <= 0;
      discard_due_q <= '0;
      discard_kept_q <= '0;
    end else begin
      live_q <= (live_q | open_bit) & ~free_now;
      begun_q <= (begun_q | begin_bit) & ~free_now & ~open_bit;
      discard_due_q <= discard_due;
      discard_kept_q <= adm_discard & ~free_now;
      for (int d = 0; d < NUM_DESC; d++) if (open_bit[d]) seq_q[d] <= int_cur_seq;
      flush_q <= {flush_q[0], reg_flush};
      if (abort_now) begin
        abort_seen_q <= 1'b1;
        abort_seq_q  <= abort_now_seq;
        abort_age_q  <= 0;
      end else if (abort_age_q < ABORT_REACH) begin
        abort_age_q <= abort_age_q + 1;
      end
    end
  end

  a_discard_before_record :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (adm_discard & discard_due_q) == discard_due_q)
  else
    $error("discard bits %b after a discard of %b", $sampled(adm_discard), $sampled(discard_due_q));

  a_discard_held :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (adm_discard & discard_kept_q) == discard_kept_q);

  // a record is 11 cycles behind its close and the descriptor is freed again 18 or more after it,
  // so no more than one record is ever owed a skip
  a_skip_at_most_one :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (adm_skip_q & 16'hAAAA) == '0);

  a_deferred_only_at_head :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      adm_deferred_q != '0 |-> adm_deferred_q == (8'd1 << adm_head_q));

  // one evaluation in flight
  a_single_evaluation :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $onehot0(
      {adm_eval_s1, adm_eval_s2, adm_eval_s3, adm_eval_s4, own_add_apply}
  ));

  // decision group copy between two evaluations
  a_commit_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) adm_commit_go |-> reg_dec_commit_req);

  a_commit_between_evaluations :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      adm_commit_go |-> !adm_eval_s1 && !adm_eval_s2 && !adm_eval_s3 && !adm_eval_s4 && !adm_eval_start);

  a_commit_holds_starts :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) reg_dec_commit_req |-> !adm_eval_start);

  a_commit_single :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) adm_commit_go |=> !adm_commit_go);

  a_commit_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $rose(
      reg_dec_commit_req
  ) |-> ##[1:8] adm_commit_go);

  // report slots never overrun
  a_decision_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !(adm_dec_req && adm_dec_pend_q));

  a_trip_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !(adm_trip_abort && adm_trip_pend_q));

  a_flush_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !(reg_flush && adm_flush_pend_q));

  a_abort_logged :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      adm_abort_valid |-> adm_log_valid && adm_log_kind == 4'd3 && adm_abort_evt);

  a_log_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      adm_log_valid |-> adm_log_kind inside {4'd1, 4'd2, 4'd3});

endmodule

// the trim is not visible in the admission unit; a build without it has none, and a testbench can
// name a signal of its own in MPC_SVA_TRIM_ZERO, and in MPC_SVA_BIAS_KEPT one that is low while its
// bias takes do not follow the wake rule
// MPC_SVA_EST_CHANGE is high in the cycle of an estimate-group copy that changes a bias or LEAD,
// and a bench without the register block takes every commit request as one
`ifndef MPC_SVA_EST_CHANGE
`define MPC_SVA_EST_CHANGE reg_dec_commit_req
`endif
`ifndef MPC_SVA_BIAS_KEPT
`define MPC_SVA_BIAS_KEPT 1'b1
`endif
`ifndef MPC_SVA_TRIM_ZERO
`ifdef MPC_NO_TRIM
`define MPC_SVA_TRIM_ZERO 1'b1
`else
`define MPC_SVA_TRIM_ZERO 1'b0
`endif
`endif

bind mpc_admission mpc_admission_sva u_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .est_rec_valid       (est_rec_valid),
    .est_rec_desc        (est_rec_desc),
    .est_rec_bias        (est_rec_bias),
    .est_rec_kept        (est_rec_kept),
    .pb_start_valid      (pb_start_valid),
    .pb_start_desc       (pb_start_desc),
    .pb_end_valid        (pb_end_valid),
    .pb_end_desc         (pb_end_desc),
    .thm_model           (thm_model),
    .thm_pend            (thm_pend),
    .thm_bias_valid      (thm_bias_valid),
    .reg_budget          (reg_budget),
    .reg_dec_commit_req  (reg_dec_commit_req),
    .trp_set             (trp_set),
    .trim_zero           (`MPC_SVA_TRIM_ZERO),
    .bias_kept           (`MPC_SVA_BIAS_KEPT),
    .est_change          (`MPC_SVA_EST_CHANGE),
    .pb_free_valid       (pb_free_valid),
    .pb_free_desc        (pb_free_desc),
    .adm_admit           (adm_admit),
    .adm_discard         (adm_discard),
    .adm_dep_valid       (adm_dep_valid),
    .adm_charge_valid    (adm_charge_valid),
    .adm_charge_desc     (adm_charge_desc),
    .adm_charge_bias     (adm_charge_bias),
    .adm_abort_valid     (adm_abort_valid),
    .adm_abort_evt       (adm_abort_evt),
    .adm_log_valid       (adm_log_valid),
    .adm_log_kind        (adm_log_kind),
    .adm_commit_go       (adm_commit_go),
    .adm_wait_q          (adm_wait_q),
    .adm_deferred_q      (adm_deferred_q),
    .adm_queued_q        (adm_queued_q),
    .adm_skip_due        (adm_skip_due),
    .adm_skip_q          (adm_skip_q),
    .adm_head_q          (adm_head_q),
    .adm_running_q       (adm_running_q),
    .adm_run_desc_q      (adm_run_desc_q),
    .adm_eval_s1         (adm_eval_s1),
    .adm_eval_s2         (adm_eval_s2),
    .adm_eval_s3         (adm_eval_s3),
    .adm_eval_s4         (adm_eval_s4),
    .adm_eval_start      (adm_eval_start),
    .adm_admit_any       (adm_admit_any),
    .adm_dec_req         (adm_dec_req),
    .adm_dec_pend_q      (adm_dec_pend_q),
    .adm_trip_abort      (adm_trip_abort),
    .adm_trip_seq        (adm_trip_seq),
    .adm_budget_abort    (adm_budget_abort),
    .adm_dec_seq         (adm_dec_seq),
    .int_open_valid      (int_open_valid),
    .int_open_desc       (int_open_desc),
    .int_cur_seq         (int_cur_seq),
    .adm_trip_pend_q     (adm_trip_pend_q),
    .reg_flush           (reg_flush),
    .adm_flush_pend_q    (adm_flush_pend_q),
    .own_add_apply       (own_add_apply),
    .own_add_desc        (own_add_desc),
    .adm_discard_now     (adm_discard_now),
    .own_owed_pulse      (own_owed_pulse),
    .own_owed_carry      (own_owed_carry),
    .own_owing_q         (u_owed.own_owing_q),
    .own_billed_q        (u_owed.own_billed_q),
    .own_release_q       (u_owed.own_release_q),
    .own_dep_valid_q     (u_owed.own_dep_valid_q),
    .own_rel_valid_q     (u_owed.own_rel_valid_q),
    .own_mark_new_valid_q(u_owed.own_mark_new_valid_q),
    .own_mark_valid_q    (u_owed.own_mark_valid_q),
    .own_mark_q          (u_owed.own_mark_q),
    .own_cap_q           (u_owed.own_cap_q),
    .own_used_q          (u_owed.own_used_q),
    .own_take_valid_q    (u_owed.own_take_valid_q),
    .own_reach_valid_q   (u_owed.own_reach_valid_q),
    .thm_bias_dep        (thm_bias_dep)
);
