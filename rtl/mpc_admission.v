module mpc_admission (
    clk,
    rst_n,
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
    int_open_valid,
    int_open_desc,
    int_cur_seq,
    pb_start_valid,
    pb_start_desc,
    pb_end_valid,
    pb_end_desc,
    pb_free_valid,
    pb_free_desc,
    pb_running,
    pb_run_desc,
    pb_remain,
    thm_model,
    thm_pend,
    thm_publish,
    thm_bias_valid,
    thm_bias_dep,
    reg_budget,
    reg_cooldown,
    reg_defer_max,
    reg_dec_commit_req,
    reg_flush,
    trp_set,
    adm_admit,
    adm_discard,
    adm_abort_valid,
    adm_abort_seq,
    adm_dep_valid,
    adm_dep_pulse,
    adm_charge_valid,
    adm_charge_desc,
    adm_charge_bias,
    adm_admit_evt,
    adm_defer_evt,
    adm_abort_evt,
    adm_log_valid,
    adm_log_kind,
    adm_log_cause,
    adm_log_stages,
    adm_log_defers,
    adm_log_tag,
    adm_log_shot,
    adm_commit_go
);

  `include "mpc_params.vh"

  localparam STAGE_E_W = NUM_STAGES * E_W;
  localparam TABLE_E_W = NUM_DESC * STAGE_E_W;
  localparam PROJ_W = P_W + 1;
  localparam STAGE_PROJ_W = NUM_STAGES * PROJ_W;
  localparam PROJ_HALF_W = PROJ_W / 2;
  localparam REACH_W = LEAD_W + 1;
  localparam SKIP_W = 2;
  localparam [NUM_DESC-1:0] DESC_ONE = {{(NUM_DESC - 1) {1'b0}}, 1'b1};
  localparam [PROJ_W-E_W-1:0] PROJ_PAD = {(PROJ_W - E_W) {1'b0}};

  input wire clk;
  input wire rst_n;
  input wire est_rec_valid;
  input wire [DESC_W-1:0] est_rec_desc;
  input wire [STAGE_E_W-1:0] est_rec_pulse;
  input wire [STAGE_E_W-1:0] est_rec_bias;
  input wire [STAGE_E_W-1:0] est_rec_kept;
  input wire [REACH_W-1:0] est_rec_reach;
  input wire [SEQ_W-1:0] est_rec_seq;
  input wire [TAG_W-1:0] est_rec_tag;
  input wire [SHOT_W-1:0] est_rec_shot;
  input wire est_rec_discard;
  input wire int_open_valid;
  input wire [DESC_W-1:0] int_open_desc;
  input wire [SEQ_W-1:0] int_cur_seq;
  input wire pb_start_valid;
  input wire [DESC_W-1:0] pb_start_desc;
  input wire pb_end_valid;
  input wire [DESC_W-1:0] pb_end_desc;
  input wire pb_free_valid;
  input wire [DESC_W-1:0] pb_free_desc;
  input wire pb_running;
  input wire [DESC_W-1:0] pb_run_desc;
  input wire [LEN_W-1:0] pb_remain;
  input wire [STAGE_E_W-1:0] thm_model;
  input wire [STAGE_E_W-1:0] thm_pend;
  input wire thm_publish;
  input wire thm_bias_valid;
  input wire [STAGE_E_W-1:0] thm_bias_dep;
  input wire [STAGE_E_W-1:0] reg_budget;
  input wire [COOLDOWN_W-1:0] reg_cooldown;
  input wire [DEFER_W-1:0] reg_defer_max;
  input wire reg_dec_commit_req;
  input wire reg_flush;
  input wire trp_set;
  output wire [NUM_DESC-1:0] adm_admit;
  output wire [NUM_DESC-1:0] adm_discard;
  output wire adm_abort_valid;
  output wire [SEQ_W-1:0] adm_abort_seq;
  output wire adm_dep_valid;
  output wire [STAGE_E_W-1:0] adm_dep_pulse;
  output wire adm_charge_valid;
  output wire [DESC_W-1:0] adm_charge_desc;
  output wire [STAGE_E_W-1:0] adm_charge_bias;
  output wire adm_admit_evt;
  output wire adm_defer_evt;
  output wire adm_abort_evt;
  output wire adm_log_valid;
  output wire [3:0] adm_log_kind;
  output wire [3:0] adm_log_cause;
  output wire [NUM_STAGES-1:0] adm_log_stages;
  output wire [DEFER_W-1:0] adm_log_defers;
  output wire [TAG_W-1:0] adm_log_tag;
  output wire [SHOT_W-1:0] adm_log_shot;
  output wire adm_commit_go;

  function [NUM_DESC-1:0] desc_bit;
    input [DESC_W-1:0] index;
    begin
      desc_bit = DESC_ONE << index;
    end
  endfunction

  // a at or after b within half the sequence space
  function seq_at_or_after;
    input [SEQ_W-1:0] a;
    input [SEQ_W-1:0] b;
    reg [SEQ_W-1:0] diff;
    begin
      diff = a - b;
      seq_at_or_after = ~diff[SEQ_W-1];
    end
  endfunction

  // carry-save adder
  function [PROJ_W-1:0] csa_sum;
    input [PROJ_W-1:0] a;
    input [PROJ_W-1:0] b;
    input [PROJ_W-1:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  function [PROJ_W-1:0] csa_carry;
    input [PROJ_W-1:0] a;
    input [PROJ_W-1:0] b;
    input [PROJ_W-1:0] c;
    begin
      csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  // descriptor table
  reg [NUM_DESC-1:0] adm_wait_q;
  reg [NUM_DESC-1:0] adm_deferred_q;
  reg [NUM_DESC-1:0] adm_admit_q;
  reg [NUM_DESC-1:0] adm_discard_q;
  reg [NUM_DESC-1:0] adm_queued_q;
  reg [NUM_DESC-1:0] adm_started_q;
  reg [NUM_DESC-1:0] adm_coming_q;
  reg [NUM_DESC*SKIP_W-1:0] adm_skip_q;
  reg [NUM_DESC*SEQ_W-1:0] adm_seq_q;
  reg [NUM_DESC*TAG_W-1:0] adm_tag_q;
  reg [NUM_DESC*SHOT_W-1:0] adm_shot_q;
  reg [NUM_DESC*DEFER_W-1:0] adm_defers_q;
  reg [TABLE_E_W-1:0] adm_pulse_q;
  reg [TABLE_E_W-1:0] adm_bias_q;
  reg [TABLE_E_W-1:0] adm_kept_q;
  reg [NUM_DESC*REACH_W-1:0] adm_reach_q;
  reg [NUM_DESC-1:0] adm_prev_reused_q;

  reg [DESC_W-1:0] adm_head_q;
  reg [COOLDOWN_W-1:0] adm_cool_q;
  reg adm_publish_seen_q;
  reg adm_last_valid_q;
  reg [SEQ_W-1:0] adm_last_seq_q;
  reg [SHOT_W-1:0] adm_last_shot_q;
  reg adm_flush_s1;
  reg adm_flush_s2;

  // running layer
  reg adm_running_q;
  reg [DESC_W-1:0] adm_run_desc_q;

  // evaluation pipeline
  reg adm_eval_s1;
  reg [DESC_W-1:0] adm_eval_desc_s1;
  reg [STAGE_E_W-1:0] adm_pulse_s1;
  reg [STAGE_E_W-1:0] adm_bias_s1;
  reg adm_kept_s1;
  reg adm_eval_s2;
  reg [DESC_W-1:0] adm_eval_desc_s2;
  reg adm_kept_s2;
  reg [NUM_STAGES*PROJ_W-1:0] adm_proj_sum_s2;
  reg [NUM_STAGES*PROJ_W-1:0] adm_proj_carry_s2;
  reg adm_eval_s3;
  reg [DESC_W-1:0] adm_eval_desc_s3;
  reg adm_kept_s3;
  reg [NUM_STAGES*PROJ_HALF_W-1:0] adm_proj_high_s3;
  reg [NUM_STAGES-1:0] adm_proj_low_carry_s3;
  reg adm_eval_s4;
  reg [DESC_W-1:0] adm_eval_desc_s4;
  reg adm_kept_s4;
  reg [NUM_STAGES-1:0] adm_over_s4;

  // report slots and outputs
  reg adm_dec_pend_q;
  reg [3:0] adm_dec_kind_q;
  reg [NUM_STAGES-1:0] adm_dec_stages_q;
  reg [DEFER_W-1:0] adm_dec_defers_q;
  reg [TAG_W-1:0] adm_dec_tag_q;
  reg [SHOT_W-1:0] adm_dec_shot_q;
  reg [SEQ_W-1:0] adm_dec_seq_q;
  reg adm_trip_pend_q;
  reg [DEFER_W-1:0] adm_trip_defers_q;
  reg [TAG_W-1:0] adm_trip_tag_q;
  reg [SHOT_W-1:0] adm_trip_shot_q;
  reg [SEQ_W-1:0] adm_trip_seq_q;
  reg adm_flush_pend_q;
  reg [SHOT_W-1:0] adm_flush_shot_q;
  reg [SEQ_W-1:0] adm_flush_seq_q;

  reg adm_log_valid_q;
  reg [3:0] adm_log_kind_q;
  reg [3:0] adm_log_cause_q;
  reg [NUM_STAGES-1:0] adm_log_stages_q;
  reg [DEFER_W-1:0] adm_log_defers_q;
  reg [TAG_W-1:0] adm_log_tag_q;
  reg [SHOT_W-1:0] adm_log_shot_q;
  reg adm_abort_valid_q;
  reg [SEQ_W-1:0] adm_abort_seq_q;
  reg adm_admit_evt_q;
  reg adm_defer_evt_q;
  reg adm_commit_go_q;

  // owed energy
  wire own_add_apply;
  wire [DESC_W-1:0] own_add_desc;
  wire own_release_busy;
  wire [STAGE_E_W-1:0] own_add_bias;
  wire [STAGE_PROJ_W-1:0] own_owed_pulse;
  wire [NUM_STAGES*2-1:0] own_owed_carry;
  wire [STAGE_PROJ_W-1:0] own_bias_cap;
  wire [STAGE_PROJ_W-1:0] own_bias_used;

  // running layer
  wire adm_run_valid = pb_start_valid | adm_running_q;
  wire [DESC_W-1:0] adm_run_desc = pb_start_valid ? pb_start_desc : adm_run_desc_q;

  wire [NUM_DESC-1:0] adm_start_bit = {NUM_DESC{pb_start_valid}} & desc_bit(pb_start_desc);
  wire [NUM_DESC-1:0] adm_free_bit = {NUM_DESC{pb_free_valid}} & desc_bit(pb_free_desc);
  wire [NUM_DESC-1:0] adm_arrive_bit = {NUM_DESC{est_rec_valid}} & desc_bit(est_rec_desc);
  wire [NUM_DESC-1:0] adm_open_bit = {NUM_DESC{int_open_valid}} & desc_bit(int_open_desc);
  wire [NUM_DESC-1:0] adm_head_bit = desc_bit(adm_head_q);

  wire [NUM_DESC-1:0] adm_undecided = adm_wait_q | adm_deferred_q;
  wire [NUM_DESC-1:0] adm_held = adm_undecided | adm_admit_q;
  wire [NUM_DESC-1:0] adm_not_started = adm_held & ~adm_started_q & ~adm_start_bit;

  // trip abort of the running shot
  wire adm_trip_abort = trp_set & adm_run_valid;
  wire [SEQ_W-1:0] adm_trip_seq = pb_start_valid ? adm_seq_q[pb_start_desc*SEQ_W+:SEQ_W] :
      adm_seq_q[adm_run_desc_q*SEQ_W+:SEQ_W];

  // decision stage
  wire [DESC_W-1:0] adm_dec_desc = adm_eval_desc_s4;
  wire [NUM_DESC-1:0] adm_dec_bit = desc_bit(adm_dec_desc);
  wire [SEQ_W-1:0] adm_dec_seq = adm_seq_q[adm_dec_desc*SEQ_W+:SEQ_W];
  wire [DEFER_W-1:0] adm_dec_defers = adm_defers_q[adm_dec_desc*DEFER_W+:DEFER_W];
  wire adm_dec_fail = |adm_over_s4;
  wire adm_dec_exhausted = adm_dec_defers >= reg_defer_max;

  reg [NUM_DESC-1:0] adm_trip_hit;
  reg [NUM_DESC-1:0] adm_flush_hit;
  reg [NUM_DESC-1:0] adm_budget_match;
  reg [NUM_DESC-1:0] adm_fly_trip;
  reg [NUM_DESC-1:0] adm_fly_budget;
  reg [SEQ_W-1:0] adm_fly_seq;
  integer d;
  always @(*) begin
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      adm_trip_hit[d] = adm_trip_abort & adm_not_started[d] & (adm_seq_q[d*SEQ_W+:SEQ_W] == adm_trip_seq);
      adm_flush_hit[d] = reg_flush & adm_not_started[d];
      adm_budget_match[d] = adm_undecided[d] & (adm_seq_q[d*SEQ_W+:SEQ_W] == adm_dec_seq);

      // layers whose record is still on its way, the one opened in this cycle included
      adm_fly_seq = adm_open_bit[d] ? int_cur_seq : adm_seq_q[d*SEQ_W+:SEQ_W];
      adm_fly_trip[d] = adm_fly_seq == adm_trip_seq;
      adm_fly_budget[d] = adm_fly_seq == adm_dec_seq;
    end
  end

  // the layer under decision has not started, so a trip or flush hits it by its sequence number
  // alone
  wire adm_dec_head = |(adm_dec_bit & adm_head_bit & adm_undecided);
  wire adm_dec_trip_hit = adm_trip_abort & (adm_dec_seq == adm_trip_seq);
  wire adm_dec_live = adm_eval_s4 & adm_dec_head & ~adm_dec_trip_hit & ~reg_flush;
  wire adm_admit_load = adm_dec_live & ~adm_dec_fail;
  wire adm_defer_now = adm_dec_live & adm_dec_fail & ~adm_dec_exhausted;
  wire adm_budget_abort = adm_dec_live & adm_dec_fail & adm_dec_exhausted;
  wire [NUM_DESC-1:0] adm_budget_hit = {NUM_DESC{adm_budget_abort}} & adm_budget_match;

  // layers not yet recorded
  // a flush or an abort of their shot discards them at once, and a layer of an aborted shot that
  // opens later is discarded as it opens. The intake still opens layers from earlier beats for
  // two cycles after a flush, and those are flushed as well.
  wire [NUM_DESC-1:0] adm_fly = adm_coming_q | adm_open_bit;
  wire [NUM_DESC-1:0] adm_fly_hit = adm_fly & ({NUM_DESC{reg_flush}} |
      ({NUM_DESC{adm_trip_abort}} & adm_fly_trip) | ({NUM_DESC{adm_budget_abort}} & adm_fly_budget));
  wire adm_open_stale = adm_last_valid_q & seq_at_or_after(adm_last_seq_q, int_cur_seq);
  wire adm_open_drop = adm_open_stale | adm_flush_s1 | adm_flush_s2;
  wire [NUM_DESC-1:0] adm_open_hit = adm_open_bit & {NUM_DESC{adm_open_drop}};

  // record arrival
  // playback may retire a discarded layer before its record arrives, and that record is then
  // skipped. A skipped record can still be on its way when the descriptor is freed again.
  reg [NUM_DESC-1:0] adm_skip_due;
  integer k;
  always @(*) begin
    for (k = 0; k < NUM_DESC; k = k + 1) begin
      adm_skip_due[k] = adm_skip_q[k*SKIP_W+:SKIP_W] != {SKIP_W{1'b0}};
    end
  end

  wire adm_arrive_skip = |(adm_arrive_bit & (adm_skip_due | adm_free_bit));
  wire adm_seq_stale = adm_last_valid_q & seq_at_or_after(adm_last_seq_q, est_rec_seq);
  wire adm_arrive_drop = est_rec_discard | adm_seq_stale | reg_flush |
      (|(adm_arrive_bit & adm_discard_q)) |
      (adm_trip_abort & (est_rec_seq == adm_trip_seq)) |
      (adm_budget_abort & (est_rec_seq == adm_dec_seq));
  wire adm_arrive_discard = est_rec_valid & ~adm_arrive_skip & adm_arrive_drop;
  wire adm_arrive_wait = est_rec_valid & ~adm_arrive_skip & ~adm_arrive_drop;
  wire [NUM_DESC-1:0] adm_arrive_take = {NUM_DESC{~adm_arrive_skip}} & adm_arrive_bit;

  wire [NUM_DESC-1:0] adm_discard_now = adm_trip_hit | adm_flush_hit | adm_budget_hit |
      ({NUM_DESC{adm_arrive_discard}} & adm_arrive_bit);

  // a layer without a record owes nothing and is never under evaluation, so its discard stays
  // out of the release and the cancels
  wire [NUM_DESC-1:0] adm_discard_fly = adm_fly_hit | adm_open_hit;
  wire adm_release_due = |((adm_trip_hit | adm_flush_hit) & adm_admit_q);

  // admit takes effect together with its owed energy
  wire [NUM_DESC-1:0] adm_add_bit = {NUM_DESC{own_add_apply}} & desc_bit(own_add_desc);
  wire [NUM_DESC-1:0] adm_admit_now = adm_add_bit & ~adm_discard_now & ~adm_discard_q;
  wire adm_admit_any = |adm_admit_now;

  // evaluation start
  // a requested commit holds new evaluations, so the decision group is copied between two of them
  wire adm_eval_active = adm_eval_s1 | adm_eval_s2 | adm_eval_s3 | adm_eval_s4;
  wire adm_eval_busy = adm_eval_active | own_add_apply;
  wire adm_head_ready = |(adm_head_bit & adm_queued_q &
      (adm_wait_q | (adm_deferred_q & {NUM_DESC{(adm_cool_q == {COOLDOWN_W{1'b0}}) & adm_publish_seen_q}})));
  wire adm_eval_start = adm_head_ready & ~adm_eval_busy & ~own_release_busy & ~reg_dec_commit_req;
  wire adm_head_advance = |(adm_head_bit & adm_queued_q & ~adm_undecided);
  wire [NUM_DESC-1:0] adm_advance_bit = {NUM_DESC{adm_head_advance}} & adm_head_bit;

  // charge of the head, chosen in the cycle before the sample
  wire [DESC_W-1:0] adm_prev_desc = adm_head_q - 1'b1;
  wire [REACH_W-1:0] adm_prev_left = {1'b0, pb_remain} + 1'b1;
  wire adm_prev_running = pb_running & (pb_run_desc == adm_prev_desc);
  wire adm_prev_far = adm_prev_left >= adm_reach_q[adm_head_q*REACH_W+:REACH_W];
  wire adm_charge_kept = adm_admit_q[adm_prev_desc] & ~adm_prev_reused_q[adm_head_q] &
      (adm_prev_running ? adm_prev_far : ~adm_started_q[adm_prev_desc]);
  wire [STAGE_E_W-1:0] adm_charge_head = adm_charge_kept ?
      adm_kept_q[adm_head_q*STAGE_E_W+:STAGE_E_W] : adm_bias_q[adm_head_q*STAGE_E_W+:STAGE_E_W];
  wire [STAGE_E_W-1:0] adm_charge_dec = adm_kept_s4 ?
      adm_kept_q[adm_dec_desc*STAGE_E_W+:STAGE_E_W] : adm_bias_q[adm_dec_desc*STAGE_E_W+:STAGE_E_W];

  // per-stage arithmetic
  wire [NUM_STAGES*PROJ_W-1:0] adm_proj_sum;
  wire [NUM_STAGES*PROJ_W-1:0] adm_proj_carry;
  wire [NUM_STAGES*PROJ_HALF_W-1:0] adm_proj_high;
  wire [NUM_STAGES-1:0] adm_proj_low_carry;
  wire [NUM_STAGES-1:0] adm_over;

  genvar s;
  generate
    for (s = 0; s < NUM_STAGES; s = s + 1) begin : g_stage
      // projection minus budget minus one, as a sum and a carry word
      wire [PROJ_W-1:0] adm_proj_model = {PROJ_PAD, thm_model[s*E_W+:E_W]};
      wire [PROJ_W-1:0] adm_proj_pend = {PROJ_PAD, thm_pend[s*E_W+:E_W]};
      // the owed pulse energy enters as its two halves and the carry between them, the owed bias
      // as cap + ~used, and the one that completes that negation takes the free low bit of the
      // carry word
      wire [PROJ_W-1:0] adm_proj_owed = own_owed_pulse[s*PROJ_W+:PROJ_W];
      wire [PROJ_W-1:0] adm_proj_owed_carry = {
        {(PROJ_W - PROJ_HALF_W - 2) {1'b0}}, own_owed_carry[s*2+:2], {PROJ_HALF_W{1'b0}}
      };
      wire [PROJ_W-1:0] adm_proj_cap = own_bias_cap[s*PROJ_W+:PROJ_W];
      wire [PROJ_W-1:0] adm_proj_used = ~own_bias_used[s*PROJ_W+:PROJ_W];
      wire [PROJ_W-1:0] adm_proj_pulse = {PROJ_PAD, adm_pulse_s1[s*E_W+:E_W]};
      wire [PROJ_W-1:0] adm_proj_bias = {PROJ_PAD, adm_bias_s1[s*E_W+:E_W]};
      wire [PROJ_W-1:0] adm_proj_budget = ~{PROJ_PAD, reg_budget[s*E_W+:E_W]};
      wire [PROJ_W-1:0] adm_sum_a = csa_sum(adm_proj_model, adm_proj_pend, adm_proj_owed);
      wire [PROJ_W-1:0] adm_carry_a = csa_carry(adm_proj_model, adm_proj_pend, adm_proj_owed);
      wire [PROJ_W-1:0] adm_sum_b = csa_sum(adm_proj_cap, adm_proj_used, adm_proj_pulse);
      wire [PROJ_W-1:0] adm_carry_b = csa_carry(adm_proj_cap, adm_proj_used, adm_proj_pulse);
      wire [PROJ_W-1:0] adm_sum_c = csa_sum(adm_sum_a, adm_carry_a, adm_sum_b);
      wire [PROJ_W-1:0] adm_carry_c = csa_carry(adm_sum_a, adm_carry_a, adm_sum_b);
      wire [PROJ_W-1:0] adm_sum_f = csa_sum(adm_proj_owed_carry, adm_proj_bias, adm_proj_budget);
      wire [PROJ_W-1:0] adm_carry_f = csa_carry(
          adm_proj_owed_carry, adm_proj_bias, adm_proj_budget
      );
      wire [PROJ_W-1:0] adm_sum_d = csa_sum(adm_carry_b, adm_sum_f, adm_carry_f);
      wire [PROJ_W-1:0] adm_carry_d = csa_carry(adm_carry_b, adm_sum_f, adm_carry_f);
      wire [PROJ_W-1:0] adm_sum_e = csa_sum(adm_sum_c, adm_carry_c, adm_sum_d);
      wire [PROJ_W-1:0] adm_carry_e = csa_carry(adm_sum_c, adm_carry_c, adm_sum_d);

      assign adm_proj_sum[s*PROJ_W+:PROJ_W] = csa_sum(adm_sum_e, adm_carry_e, adm_carry_d);
      assign adm_proj_carry[s*PROJ_W+:PROJ_W] = csa_carry(
          adm_sum_e, adm_carry_e, adm_carry_d
      ) | {{(PROJ_W - 1) {1'b0}}, 1'b1};

      // the sign is resolved in two halves; a carry out of a + b is a > ~b
      wire [PROJ_HALF_W-1:0] adm_low_sum = adm_proj_sum_s2[s*PROJ_W+:PROJ_HALF_W];
      wire [PROJ_HALF_W-1:0] adm_low_carry = adm_proj_carry_s2[s*PROJ_W+:PROJ_HALF_W];
      wire [PROJ_HALF_W-1:0] adm_proj_high_sum = adm_proj_high_s3[s*PROJ_HALF_W+:PROJ_HALF_W];

      assign adm_proj_low_carry[s] = adm_low_sum > ~adm_low_carry;
      assign adm_proj_high[s*PROJ_HALF_W+:PROJ_HALF_W] = adm_proj_sum_s2[s*PROJ_W+PROJ_HALF_W+:PROJ_HALF_W] +
          adm_proj_carry_s2[s*PROJ_W+PROJ_HALF_W+:PROJ_HALF_W];
      assign adm_over[s] = ~(adm_proj_high_sum[PROJ_HALF_W-1] ^
          (adm_proj_low_carry_s3[s] & (&adm_proj_high_sum[PROJ_HALF_W-2:0])));
    end
  endgenerate

  // report requests
  wire adm_dec_req = adm_defer_now | adm_budget_abort | adm_admit_any;
  wire [3:0] adm_dec_kind = adm_admit_any ? LOG_KIND_ADMIT :
      (adm_defer_now ? LOG_KIND_DEFER : LOG_KIND_ABORT);
  wire [NUM_STAGES-1:0] adm_dec_stages = adm_admit_any ? {NUM_STAGES{1'b0}} : adm_over_s4;
  wire [DEFER_W-1:0] adm_report_defers = adm_admit_any ? adm_defers_q[own_add_desc*DEFER_W+:DEFER_W] :
      adm_dec_defers;
  wire [DEFER_W-1:0] adm_dec_defers_log = adm_defer_now ? adm_dec_defers + 1'b1 : adm_report_defers;
  wire [TAG_W-1:0] adm_report_tag = adm_admit_any ? adm_tag_q[own_add_desc*TAG_W+:TAG_W] :
      adm_tag_q[adm_dec_desc*TAG_W+:TAG_W];
  wire [SHOT_W-1:0] adm_report_shot = adm_admit_any ? adm_shot_q[own_add_desc*SHOT_W+:SHOT_W] :
      adm_shot_q[adm_dec_desc*SHOT_W+:SHOT_W];

  wire adm_flush_avail = reg_flush | adm_flush_pend_q;
  wire adm_trip_avail = adm_trip_abort | adm_trip_pend_q;
  wire adm_dec_avail = adm_dec_req | adm_dec_pend_q;
  wire adm_flush_win = adm_flush_avail;
  wire adm_trip_win = adm_trip_avail & ~adm_flush_avail;
  wire adm_dec_win = adm_dec_avail & ~adm_flush_avail & ~adm_trip_avail;

  wire [SEQ_W-1:0] adm_flush_seq = adm_flush_pend_q ? adm_flush_seq_q : int_cur_seq;
  wire [SHOT_W-1:0] adm_flush_shot = adm_flush_pend_q ? adm_flush_shot_q : adm_last_shot_q;
  wire [SEQ_W-1:0] adm_trip_seq_out = adm_trip_pend_q ? adm_trip_seq_q : adm_trip_seq;
  wire [TAG_W-1:0] adm_trip_tag_out = adm_trip_pend_q ? adm_trip_tag_q : adm_tag_q[adm_run_desc*TAG_W+:TAG_W];
  wire [SHOT_W-1:0] adm_trip_shot_out = adm_trip_pend_q ? adm_trip_shot_q :
      adm_shot_q[adm_run_desc*SHOT_W+:SHOT_W];
  wire [DEFER_W-1:0] adm_trip_defers_out = adm_trip_pend_q ? adm_trip_defers_q :
      adm_defers_q[adm_run_desc*DEFER_W+:DEFER_W];
  wire [3:0] adm_dec_kind_out = adm_dec_pend_q ? adm_dec_kind_q : adm_dec_kind;
  wire [NUM_STAGES-1:0] adm_dec_stages_out = adm_dec_pend_q ? adm_dec_stages_q : adm_dec_stages;
  wire [DEFER_W-1:0] adm_dec_defers_out = adm_dec_pend_q ? adm_dec_defers_q : adm_dec_defers_log;
  wire [TAG_W-1:0] adm_dec_tag_out = adm_dec_pend_q ? adm_dec_tag_q : adm_report_tag;
  wire [SHOT_W-1:0] adm_dec_shot_out = adm_dec_pend_q ? adm_dec_shot_q : adm_report_shot;
  wire [SEQ_W-1:0] adm_dec_seq_out = adm_dec_pend_q ? adm_dec_seq_q : adm_dec_seq;

  // last aborted shot
  wire adm_abort_any = reg_flush | adm_budget_abort | adm_trip_abort;
  wire [SEQ_W-1:0] adm_abort_new_seq = reg_flush ? int_cur_seq : (adm_budget_abort ? adm_dec_seq : adm_trip_seq);
  wire adm_abort_newer = seq_at_or_after(adm_abort_new_seq, adm_last_seq_q);
  wire adm_record_newer = seq_at_or_after(est_rec_seq, adm_last_seq_q);
  wire adm_last_update = adm_abort_any & (~adm_last_valid_q | adm_abort_newer);

  // a record of a later shot retires the remembered shot before the sequence number can wrap
  wire adm_last_expire = est_rec_valid & adm_last_valid_q & adm_record_newer &
      (est_rec_seq != adm_last_seq_q);

  // per-descriptor state
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_wait_q <= {NUM_DESC{1'b0}};
      adm_deferred_q <= {NUM_DESC{1'b0}};
      adm_admit_q <= {NUM_DESC{1'b0}};
      adm_discard_q <= {NUM_DESC{1'b0}};
      adm_queued_q <= {NUM_DESC{1'b0}};
      adm_started_q <= {NUM_DESC{1'b0}};
      adm_coming_q <= {NUM_DESC{1'b0}};
      adm_seq_q <= {(NUM_DESC * SEQ_W) {1'b0}};
      adm_tag_q <= {(NUM_DESC * TAG_W) {1'b0}};
      adm_shot_q <= {(NUM_DESC * SHOT_W) {1'b0}};
      adm_defers_q <= {(NUM_DESC * DEFER_W) {1'b0}};
    end else begin
      for (e = 0; e < NUM_DESC; e = e + 1) begin
        if (adm_free_bit[e]) begin
          adm_wait_q[e] <= 1'b0;
          adm_deferred_q[e] <= 1'b0;
          adm_admit_q[e] <= 1'b0;
          adm_discard_q[e] <= 1'b0;
          adm_started_q[e] <= 1'b0;
          adm_coming_q[e] <= 1'b0;
        end else if (adm_arrive_take[e]) begin
          adm_wait_q[e] <= adm_arrive_wait;
          adm_deferred_q[e] <= 1'b0;
          adm_admit_q[e] <= 1'b0;
          adm_discard_q[e] <= adm_arrive_discard;
          adm_started_q[e] <= 1'b0;
          adm_coming_q[e] <= 1'b0;
          adm_seq_q[e*SEQ_W+:SEQ_W] <= est_rec_seq;
          adm_tag_q[e*TAG_W+:TAG_W] <= est_rec_tag;
          adm_shot_q[e*SHOT_W+:SHOT_W] <= est_rec_shot;
          adm_defers_q[e*DEFER_W+:DEFER_W] <= {DEFER_W{1'b0}};
        end else begin
          if (adm_discard_now[e] || adm_discard_fly[e]) begin
            adm_wait_q[e] <= 1'b0;
            adm_deferred_q[e] <= 1'b0;
            adm_admit_q[e] <= 1'b0;
            adm_discard_q[e] <= 1'b1;
          end else if (adm_admit_now[e]) begin
            adm_wait_q[e] <= 1'b0;
            adm_deferred_q[e] <= 1'b0;
            adm_admit_q[e] <= 1'b1;
          end else if (adm_defer_now && adm_dec_bit[e]) begin
            adm_wait_q[e] <= 1'b0;
            adm_deferred_q[e] <= 1'b1;
            adm_defers_q[e*DEFER_W+:DEFER_W] <= adm_dec_defers + 1'b1;
          end
          if (adm_start_bit[e]) adm_started_q[e] <= 1'b1;
          if (adm_open_bit[e]) begin
            adm_coming_q[e] <= 1'b1;
            adm_seq_q[e*SEQ_W+:SEQ_W] <= int_cur_seq;
          end
        end

        if (adm_arrive_bit[e]) adm_queued_q[e] <= 1'b1;
        else if (adm_advance_bit[e]) adm_queued_q[e] <= 1'b0;
      end
    end
  end

  // records still to skip, one added when a layer is freed before its record and one taken by
  // each skipped arrival
  genvar f;
  generate
    for (f = 0; f < NUM_DESC; f = f + 1) begin : g_skip
      wire adm_skip_add = adm_free_bit[f] & adm_coming_q[f] & ~(adm_arrive_bit[f] & ~adm_skip_due[f]);
      wire adm_skip_take = adm_arrive_bit[f] & adm_skip_due[f];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adm_skip_q[f*SKIP_W+:SKIP_W] <= {SKIP_W{1'b0}};
        end else if (adm_skip_add && !adm_skip_take) begin
          adm_skip_q[f*SKIP_W+:SKIP_W] <= adm_skip_q[f*SKIP_W+:SKIP_W] + 1'b1;
        end else if (adm_skip_take && !adm_skip_add) begin
          adm_skip_q[f*SKIP_W+:SKIP_W] <= adm_skip_q[f*SKIP_W+:SKIP_W] - 1'b1;
        end
      end
    end
  endgenerate

  // energies, written at arrival
  genvar g;
  generate
    for (g = 0; g < NUM_DESC; g = g + 1) begin : g_energy
      always @(posedge clk) begin
        if (adm_arrive_bit[g]) begin
          adm_pulse_q[g*STAGE_E_W+:STAGE_E_W] <= est_rec_pulse;
          adm_bias_q[g*STAGE_E_W+:STAGE_E_W] <= est_rec_bias;
          adm_kept_q[g*STAGE_E_W+:STAGE_E_W] <= est_rec_kept;
          adm_reach_q[g*REACH_W+:REACH_W] <= est_rec_reach;
        end
      end
    end
  endgenerate

  // a record on the descriptor before d that arrives after d's own belongs to a newer layer, which
  // is never the layer ahead of d
  wire [NUM_DESC-1:0] adm_arrive_next = {adm_arrive_bit[NUM_DESC-2:0], adm_arrive_bit[NUM_DESC-1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) adm_prev_reused_q <= {NUM_DESC{1'b0}};
    else adm_prev_reused_q <= (adm_prev_reused_q & ~adm_arrive_bit) | adm_arrive_next;
  end

  // head, cooldown, running layer, last abort
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_head_q <= {DESC_W{1'b0}};
      adm_cool_q <= {COOLDOWN_W{1'b0}};
      adm_publish_seen_q <= 1'b0;
      adm_running_q <= 1'b0;
      adm_run_desc_q <= {DESC_W{1'b0}};
      adm_last_valid_q <= 1'b0;
      adm_last_seq_q <= {SEQ_W{1'b0}};
      adm_last_shot_q <= {SHOT_W{1'b0}};
      adm_flush_s1 <= 1'b0;
      adm_flush_s2 <= 1'b0;
    end else begin
      if (adm_head_advance) adm_head_q <= adm_head_q + 1'b1;

      if (adm_defer_now) begin
        adm_cool_q <= reg_cooldown;
        adm_publish_seen_q <= 1'b0;
      end else begin
        if (adm_cool_q != {COOLDOWN_W{1'b0}}) adm_cool_q <= adm_cool_q - 1'b1;
        if (thm_publish) adm_publish_seen_q <= 1'b1;
      end

      if (pb_start_valid) adm_run_desc_q <= pb_start_desc;
      if (pb_end_valid) adm_running_q <= 1'b0;
      else if (pb_start_valid) adm_running_q <= 1'b1;

      if (adm_last_update) begin
        adm_last_valid_q <= 1'b1;
        adm_last_seq_q   <= adm_abort_new_seq;
      end else if (adm_last_expire) begin
        adm_last_valid_q <= 1'b0;
      end

      if (est_rec_valid) adm_last_shot_q <= est_rec_shot;
      adm_flush_s1 <= reg_flush;
      adm_flush_s2 <= adm_flush_s1;
    end
  end

  // owed energy
  mpc_owed u_owed (
      .clk             (clk),
      .rst_n           (rst_n),
      .est_rec_valid   (est_rec_valid),
      .est_rec_desc    (est_rec_desc),
      .pb_end_valid    (pb_end_valid),
      .pb_end_desc     (pb_end_desc),
      .pb_free_valid   (pb_free_valid),
      .pb_free_desc    (pb_free_desc),
      .thm_bias_valid  (thm_bias_valid),
      .thm_bias_dep    (thm_bias_dep),
      .adm_rec_pulse   (adm_pulse_q),
      .adm_add_bias    (adm_charge_dec),
      .adm_admit_load  (adm_admit_load),
      .adm_dec_desc    (adm_dec_desc),
      .adm_discard_now (adm_discard_now),
      .adm_discard     (adm_discard_q),
      .own_add_apply   (own_add_apply),
      .own_add_desc    (own_add_desc),
      .own_release_busy(own_release_busy),
      .own_add_bias    (own_add_bias),
      .own_dep_valid   (adm_dep_valid),
      .own_dep_pulse   (adm_dep_pulse),
      .own_owed_pulse  (own_owed_pulse),
      .own_owed_carry  (own_owed_carry),
      .own_bias_cap    (own_bias_cap),
      .own_bias_used   (own_bias_used)
  );

  // evaluation pipeline control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_eval_s1 <= 1'b0;
      adm_eval_s2 <= 1'b0;
      adm_eval_s3 <= 1'b0;
      adm_eval_s4 <= 1'b0;
      adm_eval_desc_s1 <= {DESC_W{1'b0}};
      adm_eval_desc_s2 <= {DESC_W{1'b0}};
      adm_eval_desc_s3 <= {DESC_W{1'b0}};
      adm_eval_desc_s4 <= {DESC_W{1'b0}};
      adm_kept_s1 <= 1'b0;
      adm_kept_s2 <= 1'b0;
      adm_kept_s3 <= 1'b0;
      adm_kept_s4 <= 1'b0;
    end else begin
      adm_eval_s1 <= adm_eval_start;

      // a release still in flight would leave O too high in the sample, and so would a discard of
      // an admitted layer in the sample cycle, whose release is queued only at its end
      adm_eval_s2 <= adm_eval_s1 & ~own_release_busy & ~adm_release_due &
          ~adm_discard_now[adm_eval_desc_s1];

      // a discarded layer can be freed and its descriptor reused while the evaluation is in flight
      adm_eval_s3 <= adm_eval_s2 & ~adm_discard_now[adm_eval_desc_s2];
      adm_eval_s4 <= adm_eval_s3 & ~adm_discard_now[adm_eval_desc_s3];
      adm_eval_desc_s1 <= adm_head_q;
      adm_eval_desc_s2 <= adm_eval_desc_s1;
      adm_eval_desc_s3 <= adm_eval_desc_s2;
      if (adm_eval_s3) adm_eval_desc_s4 <= adm_eval_desc_s3;
      adm_kept_s1 <= adm_charge_kept;
      adm_kept_s2 <= adm_kept_s1;
      adm_kept_s3 <= adm_kept_s2;
      if (adm_eval_s3) adm_kept_s4 <= adm_kept_s3;
    end
  end

  // evaluation pipeline data
  always @(posedge clk) begin
    adm_pulse_s1 <= adm_pulse_q[adm_head_q*STAGE_E_W+:STAGE_E_W];
    adm_bias_s1 <= adm_charge_head;
    adm_proj_sum_s2 <= adm_proj_sum;
    adm_proj_carry_s2 <= adm_proj_carry;
    adm_proj_high_s3 <= adm_proj_high;
    adm_proj_low_carry_s3 <= adm_proj_low_carry;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) adm_over_s4 <= {NUM_STAGES{1'b0}};
    else if (adm_eval_s3) adm_over_s4 <= adm_over;
  end

  // report slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_dec_pend_q <= 1'b0;
      adm_dec_kind_q <= 4'd0;
      adm_dec_stages_q <= {NUM_STAGES{1'b0}};
      adm_dec_defers_q <= {DEFER_W{1'b0}};
      adm_dec_tag_q <= {TAG_W{1'b0}};
      adm_dec_shot_q <= {SHOT_W{1'b0}};
      adm_dec_seq_q <= {SEQ_W{1'b0}};
      adm_trip_pend_q <= 1'b0;
      adm_trip_defers_q <= {DEFER_W{1'b0}};
      adm_trip_tag_q <= {TAG_W{1'b0}};
      adm_trip_shot_q <= {SHOT_W{1'b0}};
      adm_trip_seq_q <= {SEQ_W{1'b0}};
      adm_flush_pend_q <= 1'b0;
      adm_flush_shot_q <= {SHOT_W{1'b0}};
      adm_flush_seq_q <= {SEQ_W{1'b0}};
    end else begin
      adm_dec_pend_q <= adm_dec_avail & ~adm_dec_win;
      adm_dec_kind_q <= adm_dec_kind_out;
      adm_dec_stages_q <= adm_dec_stages_out;
      adm_dec_defers_q <= adm_dec_defers_out;
      adm_dec_tag_q <= adm_dec_tag_out;
      adm_dec_shot_q <= adm_dec_shot_out;
      adm_dec_seq_q <= adm_dec_seq_out;
      adm_trip_pend_q <= adm_trip_avail & ~adm_trip_win;
      adm_trip_defers_q <= adm_trip_defers_out;
      adm_trip_tag_q <= adm_trip_tag_out;
      adm_trip_shot_q <= adm_trip_shot_out;
      adm_trip_seq_q <= adm_trip_seq_out;
      adm_flush_pend_q <= adm_flush_avail & ~adm_flush_win;
      adm_flush_shot_q <= adm_flush_shot;
      adm_flush_seq_q <= adm_flush_seq;
    end
  end

  // outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_log_valid_q <= 1'b0;
      adm_log_kind_q <= 4'd0;
      adm_log_cause_q <= 4'd0;
      adm_log_stages_q <= {NUM_STAGES{1'b0}};
      adm_log_defers_q <= {DEFER_W{1'b0}};
      adm_log_tag_q <= {TAG_W{1'b0}};
      adm_log_shot_q <= {SHOT_W{1'b0}};
      adm_abort_valid_q <= 1'b0;
      adm_abort_seq_q <= {SEQ_W{1'b0}};
      adm_admit_evt_q <= 1'b0;
      adm_defer_evt_q <= 1'b0;
      adm_commit_go_q <= 1'b0;
    end else begin
      adm_log_valid_q <= adm_flush_avail | adm_trip_avail | adm_dec_avail;
      if (adm_flush_win) begin
        adm_log_kind_q <= LOG_KIND_ABORT;
        adm_log_cause_q <= CAUSE_FLUSH;
        adm_log_stages_q <= {NUM_STAGES{1'b0}};
        adm_log_defers_q <= {DEFER_W{1'b0}};
        adm_log_tag_q <= {TAG_W{1'b0}};
        adm_log_shot_q <= adm_flush_shot;
        adm_abort_seq_q <= adm_flush_seq;
      end else if (adm_trip_win) begin
        adm_log_kind_q <= LOG_KIND_ABORT;
        adm_log_cause_q <= CAUSE_TRIP;
        adm_log_stages_q <= {NUM_STAGES{1'b0}};
        adm_log_defers_q <= adm_trip_defers_out;
        adm_log_tag_q <= adm_trip_tag_out;
        adm_log_shot_q <= adm_trip_shot_out;
        adm_abort_seq_q <= adm_trip_seq_out;
      end else begin
        adm_log_kind_q <= adm_dec_kind_out;
        adm_log_cause_q <= CAUSE_BUDGET;
        adm_log_stages_q <= adm_dec_stages_out;
        adm_log_defers_q <= adm_dec_defers_out;
        adm_log_tag_q <= adm_dec_tag_out;
        adm_log_shot_q <= adm_dec_shot_out;
        adm_abort_seq_q <= adm_dec_seq_out;
      end
      adm_abort_valid_q <= adm_flush_win | adm_trip_win |
          (adm_dec_win & (adm_dec_kind_out == LOG_KIND_ABORT));
      adm_admit_evt_q <= adm_admit_any;
      adm_defer_evt_q <= adm_defer_now;

      // s4 in the copy cycle could only come from s3 or s4 in this one, and the request still
      // holds new starts then
      adm_commit_go_q <= reg_dec_commit_req & ~adm_commit_go_q & ~adm_eval_active;
    end
  end

  assign adm_admit = adm_admit_q;
  assign adm_discard = adm_discard_q;
  assign adm_abort_valid = adm_abort_valid_q;
  assign adm_abort_seq = adm_abort_seq_q;
  assign adm_charge_valid = own_add_apply;
  assign adm_charge_desc = own_add_desc;
  assign adm_charge_bias = own_add_bias;
  assign adm_admit_evt = adm_admit_evt_q;
  assign adm_defer_evt = adm_defer_evt_q;
  assign adm_abort_evt = adm_abort_valid_q;
  assign adm_log_valid = adm_log_valid_q;
  assign adm_log_kind = adm_log_kind_q;
  assign adm_log_cause = adm_log_cause_q;
  assign adm_log_stages = adm_log_stages_q;
  assign adm_log_defers = adm_log_defers_q;
  assign adm_log_tag = adm_log_tag_q;
  assign adm_log_shot = adm_log_shot_q;
  assign adm_commit_go = adm_commit_go_q;

endmodule
