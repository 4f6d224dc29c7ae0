module mpc_wake (
    clk,
    rst_n,
    int_close_valid,
    int_close_desc,
    int_close_mask,
    int_close_length,
    int_close_discard,
    adm_admit,
    adm_discard,
    pb_start_valid,
    pb_start_desc,
    pb_end_valid,
    pb_end_desc,
    pb_free_valid,
    pb_free_desc,
    pb_running,
    pb_run_desc,
    pb_remain,
    pb_head_desc,
    reg_lead,
    trp_active,
    trp_gate,
    gen_power_en,
    wak_power,
    wak_ready
);

  `include "mpc_params.vh"

  localparam DISTANCE_W = LEN_W + 4;
  localparam REACH_W = LEAD_W + 1;
  localparam LIMIT_W = 5;
  localparam AGE_W = 2;
  localparam GROUP_SHIFT = 2;
  localparam SPAN_SHIFT = 5;
  localparam [REACH_W-1:0] WINDOW_BASE = WAKE_SPAN + WAKE_SLACK;
  localparam [LIMIT_W-1:0] LIMIT_HOLD = WAKE_SPAN[LIMIT_W-1:0] - 1'b1;
  localparam [CNT_W-1:0] GROUP_ROUND = WAKE_MAX - 1;
  localparam [AGE_W-1:0] AGE_SETTLED = 2;
  // playback starts a layer four cycles after it sees readiness, and the walker acts on what
  // it saw a cycle earlier
  localparam [DISTANCE_W-1:0] START_DELAY = 5;
  localparam YOUNG_WAYS = 4;
  localparam YOUNG_S1 = NUM_CH / YOUNG_WAYS;
  localparam YOUNG_S2 = YOUNG_S1 / YOUNG_WAYS;
  localparam GAP_W = LEAD_W + 2;
  localparam [LEAD_W-1:0] AGE_FULL = {LEAD_W{1'b1}};
  // the youngest age is taken in the close cycle, and the count it gives applies four cycles later
  localparam [GAP_W-1:0] YOUNG_DELAY = 4;

  input wire clk;
  input wire rst_n;
  input wire int_close_valid;
  input wire [DESC_W-1:0] int_close_desc;
  input wire [NUM_CH-1:0] int_close_mask;
  input wire [LEN_W-1:0] int_close_length;
  input wire int_close_discard;
  input wire [NUM_DESC-1:0] adm_admit;
  input wire [NUM_DESC-1:0] adm_discard;
  input wire pb_start_valid;
  input wire [DESC_W-1:0] pb_start_desc;
  input wire pb_end_valid;
  input wire [DESC_W-1:0] pb_end_desc;
  input wire pb_free_valid;
  input wire [DESC_W-1:0] pb_free_desc;
  input wire pb_running;
  input wire [DESC_W-1:0] pb_run_desc;
  input wire [LEN_W-1:0] pb_remain;
  input wire [DESC_W-1:0] pb_head_desc;
  input wire [LEAD_W-1:0] reg_lead;
  input wire trp_active;
  input wire [NUM_CH-1:0] trp_gate;
  input wire [NUM_CH-1:0] gen_power_en;
  output wire [NUM_CH-1:0] wak_power;
  output wire [NUM_DESC-1:0] wak_ready;

  function [LEAD_W-1:0] younger;
    input [LEAD_W-1:0] first;
    input [LEAD_W-1:0] second;
    begin
      younger = (second < first) ? second : first;
    end
  endfunction

  function [LEAD_W-1:0] youngest;
    input [YOUNG_WAYS*LEAD_W-1:0] ages;
    reg [LEAD_W-1:0] low_pair;
    reg [LEAD_W-1:0] high_pair;
    begin
      low_pair  = younger(ages[0+:LEAD_W], ages[LEAD_W+:LEAD_W]);
      high_pair = younger(ages[2*LEAD_W+:LEAD_W], ages[3*LEAD_W+:LEAD_W]);
      youngest  = younger(low_pair, high_pair);
    end
  endfunction

  function [CNT_W-1:0] count_ones;
    input [NUM_CH-1:0] bits;
    integer i;
    begin
      count_ones = {CNT_W{1'b0}};
      for (i = 0; i < NUM_CH; i = i + 1) begin
        count_ones = count_ones + {{(CNT_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  // per-descriptor views
  wire [NUM_CH-1:0] wak_mask[0:NUM_DESC-1];
  wire [LEN_W-1:0] wak_length[0:NUM_DESC-1];
  wire [LEAD_W-1:0] wak_lead[0:NUM_DESC-1];
  wire [LEAD_W-1:0] wak_settle[0:NUM_DESC-1];
  wire [NUM_CH-1:0] wak_open_mask[0:NUM_DESC-1];
  wire [NUM_DESC-1:0] wak_closed;
  wire [NUM_DESC-1:0] wak_started;
  wire [NUM_DESC-1:0] wak_discarded;
  wire [NUM_DESC-1:0] wak_admitted;
  wire [NUM_DESC-1:0] wak_begun;
  wire [NUM_DESC-1:0] wak_walked;
  wire [NUM_DESC-1:0] wak_awake;
  wire [NUM_DESC-1:0] wak_unsettled;
  wire [NUM_DESC-1:0] wak_kill;
  wire [NUM_DESC-1:0] wak_end_hit;
  wire [NUM_DESC-1:0] wak_drop_event;
  wire [NUM_DESC-1:0] wak_request;
  wire [NUM_DESC-1:0] wak_begin_hit;
  wire [NUM_DESC-1:0] wak_walk_mark;

  // walker state
  reg [DESC_W-1:0] wak_walk_desc_q;
  reg [AGE_W-1:0] wak_walk_age_q;
  reg [DISTANCE_W-1:0] wak_ahead_q;
  reg [DESC_W-1:0] wak_tail_desc_q;
  reg wak_tail_valid_q;
  reg wak_fold_s1;
  reg wak_seat_s1;
  reg [DISTANCE_W-1:0] wak_fold_wait_s1;
  reg [LEN_W-1:0] wak_fold_span_s1;
  reg [CNT_W-1:0] wak_asleep_s1;
  reg [REACH_W-1:0] wak_reach_s2;
  reg [1:0] wak_grant_history_q;

  // grant state
  reg [DESC_W-1:0] wak_sel_desc_s1;
  reg wak_sel_valid_s1;
  reg [NUM_CH-1:0] wak_power_q;

  wire [NUM_CH-1:0] wak_asleep = ~wak_power_q;
  wire [NUM_CH-1:0] wak_idle_pin = ~gen_power_en;
  wire [NUM_CH-1:0] wak_grant;
  wire wak_granted;

  // walker step
  wire [DESC_W-1:0] wak_walk = wak_walk_desc_q;
  wire wak_restart = trp_active | (|(wak_drop_event & wak_walked));
  wire wak_walk_new = wak_closed[wak_walk] & ~wak_walked[wak_walk];
  wire wak_walk_seat = wak_walk_new & wak_started[wak_walk];
  wire wak_walk_skip = wak_walk_new & wak_discarded[wak_walk] & ~wak_started[wak_walk];
  wire wak_walk_queued = wak_walk_new & wak_admitted[wak_walk] & ~wak_started[wak_walk];
  wire wak_walk_fold = wak_walk_queued & wak_begun[wak_walk] & wak_awake[wak_walk];
  wire wak_walk_candidate = wak_walk_queued & ~wak_begun[wak_walk];
  wire wak_walk_advance = ~wak_restart & (wak_walk_seat | wak_walk_skip | wak_walk_fold);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wak_walk_desc_q <= {DESC_W{1'b0}};
      wak_walk_age_q  <= {AGE_W{1'b0}};
    end else begin
      if (wak_restart) begin
        wak_walk_desc_q <= pb_head_desc;
      end else if (wak_walk_advance) begin
        wak_walk_desc_q <= wak_walk_desc_q + 1'b1;
      end
      if (wak_restart || wak_walk_advance || !wak_closed[wak_walk]) begin
        wak_walk_age_q <= {AGE_W{1'b0}};
      end else if (wak_walk_age_q != AGE_SETTLED) begin
        wak_walk_age_q <= wak_walk_age_q + 1'b1;
      end
    end
  end

  // readiness horizon of the visited layer
  reg [DISTANCE_W-1:0] wak_walk_wait;

  always @(*) begin
    if (wak_ready[wak_walk]) begin
      wak_walk_wait = START_DELAY;
    end else if (wak_unsettled[wak_walk]) begin
      wak_walk_wait = {{(DISTANCE_W - LEAD_W) {1'b0}}, wak_lead[wak_walk]} + START_DELAY + 1'b1;
    end else begin
      wak_walk_wait = {{(DISTANCE_W - LEAD_W) {1'b0}}, wak_settle[wak_walk]} + START_DELAY;
    end
  end

  wire [LEN_W-1:0] wak_walk_span = (wak_length[wak_walk] == {LEN_W{1'b0}}) ? {LEN_W{1'b0}} :
      wak_length[wak_walk] - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wak_fold_s1 <= 1'b0;
      wak_seat_s1 <= 1'b0;
      wak_fold_wait_s1 <= {DISTANCE_W{1'b0}};
      wak_fold_span_s1 <= {LEN_W{1'b0}};
      wak_tail_desc_q <= {DESC_W{1'b0}};
      wak_tail_valid_q <= 1'b0;
    end else begin
      wak_fold_s1 <= wak_walk_advance & wak_walk_fold;
      wak_seat_s1 <= wak_walk_advance & wak_walk_seat;
      wak_fold_wait_s1 <= wak_walk_wait;
      wak_fold_span_s1 <= wak_walk_span;
      if (wak_restart) begin
        wak_tail_valid_q <= 1'b0;
      end else if (wak_walk_advance && !wak_walk_skip) begin
        wak_tail_desc_q  <= wak_walk;
        wak_tail_valid_q <= 1'b1;
      end else if (pb_free_valid && (pb_free_desc == wak_tail_desc_q)) begin
        wak_tail_valid_q <= 1'b0;
      end
    end
  end

  // expected end of the walked layers
  // the start of the last walked layer replaces the estimate by its exact end
  wire wak_tail_start = pb_start_valid & wak_tail_valid_q & (pb_start_desc == wak_tail_desc_q);
  wire [DISTANCE_W-1:0] wak_running_end = pb_running ?
      {{(DISTANCE_W - LEN_W) {1'b0}}, pb_remain} : {DISTANCE_W{1'b0}};
  wire [DISTANCE_W-1:0] wak_ahead_tick = (wak_ahead_q == {DISTANCE_W{1'b0}}) ? {DISTANCE_W{1'b0}} :
      wak_ahead_q - 1'b1;
  wire [DISTANCE_W-1:0] wak_ahead_base = (wak_fold_wait_s1 > wak_ahead_q) ? wak_fold_wait_s1 :
      wak_ahead_q;
  wire [DISTANCE_W-1:0] wak_ahead_fold = wak_ahead_base +
      {{(DISTANCE_W - LEN_W) {1'b0}}, wak_fold_span_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wak_ahead_q <= {DISTANCE_W{1'b0}};
    end else if (wak_restart || wak_tail_start || wak_seat_s1) begin
      wak_ahead_q <= wak_running_end;
    end else if (wak_fold_s1) begin
      wak_ahead_q <= wak_ahead_fold;
    end else begin
      wak_ahead_q <= wak_ahead_tick;
    end
  end

  // window of the candidate
  wire [  CNT_W-1:0] wak_asleep_groups = (wak_asleep_s1 + GROUP_ROUND) >> GROUP_SHIFT;
  wire [REACH_W-1:0] wak_reach_least = {1'b0, wak_lead[wak_walk]} + WINDOW_BASE;
  reg  [REACH_W-1:0] wak_reach_value;

  always @(*) begin
    wak_reach_value = wak_reach_least;
    wak_reach_value = wak_reach_value + ({{(REACH_W - CNT_W) {1'b0}}, wak_asleep_groups} << SPAN_SHIFT);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wak_asleep_s1 <= {CNT_W{1'b0}};
      wak_reach_s2 <= {REACH_W{1'b0}};
      wak_grant_history_q <= 2'b00;
    end else begin
      wak_asleep_s1 <= count_ones(wak_mask[wak_walk] & wak_asleep);
      wak_reach_s2 <= wak_reach_value;
      wak_grant_history_q <= {wak_grant_history_q[0], wak_granted};
    end
  end

  // the asleep count is two cycles old, so no grant may have landed since it was taken
  wire wak_window_open = {{(DISTANCE_W - REACH_W) {1'b0}}, wak_reach_s2} >= wak_ahead_q;
  wire wak_window_settled = (wak_walk_age_q == AGE_SETTLED) & ~(|wak_grant_history_q) &
      ~wak_granted & wak_window_open;

  // a window open with no channel asleep needs no count, so such a layer begins in the cycle of its
  // admission and a layer end in that cycle keeps its channels. the expected end lags by a cycle
  // after the walker passes a layer.
  wire wak_ahead_current = ~wak_fold_s1 & ~wak_seat_s1;
  wire wak_window_sure = wak_ahead_current &
      ({{(DISTANCE_W - REACH_W) {1'b0}}, wak_reach_least} >= wak_ahead_q);
  wire wak_begin_now = wak_walk_candidate & ~wak_restart & (wak_window_sure | wak_window_settled);

  // gating
  reg [NUM_CH-1:0] wak_keep;
  integer keep_desc;

  always @(*) begin
    wak_keep = {NUM_CH{1'b0}};
    for (keep_desc = 0; keep_desc < NUM_DESC; keep_desc = keep_desc + 1) begin
      wak_keep = wak_keep | wak_open_mask[keep_desc];
    end
    if (pb_running && !wak_end_hit[pb_run_desc]) begin
      wak_keep = wak_keep | wak_mask[pb_run_desc];
    end
  end

  wire wak_gate_event = pb_end_valid | (|wak_drop_event);
  wire [NUM_CH-1:0] wak_clear = trp_gate | ({NUM_CH{wak_gate_event}} & ~wak_keep);

  // earliest requesting layer
  wire [2*NUM_DESC-1:0] wak_request_twice = {wak_request, wak_request};
  wire [NUM_DESC-1:0] wak_request_rotated = wak_request_twice[{1'b0, pb_head_desc}+:NUM_DESC];
  reg [DESC_W-1:0] wak_first_offset;
  integer offset;

  always @(*) begin
    wak_first_offset = {DESC_W{1'b0}};
    for (offset = NUM_DESC - 1; offset >= 0; offset = offset - 1) begin
      if (wak_request_rotated[offset]) begin
        wak_first_offset = offset[DESC_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wak_sel_desc_s1  <= {DESC_W{1'b0}};
      wak_sel_valid_s1 <= 1'b0;
    end else begin
      wak_sel_desc_s1  <= pb_head_desc + wak_first_offset;
      wak_sel_valid_s1 <= |wak_request;
    end
  end

  // its lowest asleep channel
  wire [WAKE_MAX-1:0] wak_slot_free;
  wire wak_allow = |wak_slot_free;

  wire wak_sel_live = wak_sel_valid_s1 & wak_begun[wak_sel_desc_s1] & ~wak_kill[wak_sel_desc_s1];
  wire [NUM_CH-1:0] wak_candidate = wak_mask[wak_sel_desc_s1] & wak_asleep & ~trp_gate &
      {NUM_CH{wak_sel_live & wak_allow}};
  assign wak_grant   = wak_candidate & (~wak_candidate + 1'b1);
  assign wak_granted = |wak_candidate;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wak_power_q <= {NUM_CH{1'b0}};
    end else begin
      wak_power_q <= (wak_power_q | wak_grant) & ~wak_clear;
    end
  end

  // rate limiter
  // the timers leave reset loaded, as if four wakes had just been granted
  wire [WAKE_MAX-1:0] wak_slot_load = wak_slot_free & (~wak_slot_free + 1'b1) &
      {WAKE_MAX{wak_granted}};

  genvar limit_slot;
  generate
    for (limit_slot = 0; limit_slot < WAKE_MAX; limit_slot = limit_slot + 1) begin : g_limit
      reg [LIMIT_W-1:0] timer_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          timer_q <= LIMIT_HOLD;
        end else if (wak_slot_load[limit_slot]) begin
          timer_q <= LIMIT_HOLD;
        end else if (timer_q != {LIMIT_W{1'b0}}) begin
          timer_q <= timer_q - 1'b1;
        end
      end

      assign wak_slot_free[limit_slot] = (timer_q == {LIMIT_W{1'b0}});
    end
  endgenerate

  // awake age of each channel
  wire [NUM_CH-1:0] wak_powered = ~wak_asleep & ~wak_idle_pin;
  wire [NUM_CH*LEAD_W-1:0] wak_close_age;

  genvar age_ch;
  generate
    for (age_ch = 0; age_ch < NUM_CH; age_ch = age_ch + 1) begin : g_age
      reg [LEAD_W-1:0] age_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age_q <= {LEAD_W{1'b0}};
        end else if (!wak_powered[age_ch]) begin
          age_q <= {LEAD_W{1'b0}};
        end else if (age_q != AGE_FULL) begin
          age_q <= age_q + 1'b1;
        end
      end

      assign wak_close_age[age_ch*LEAD_W+:LEAD_W] = int_close_mask[age_ch] ? age_q : AGE_FULL;
    end
  endgenerate

  // youngest channel of the closing layer
  reg [YOUNG_S1*LEAD_W-1:0] wak_young_s1;
  reg [YOUNG_S2*LEAD_W-1:0] wak_young_s2;
  reg [LEAD_W-1:0] wak_young_s3;
  reg wak_young_valid_s1;
  reg wak_young_valid_s2;
  reg wak_young_valid_s3;
  reg wak_young_clean_s1;
  reg wak_young_clean_s2;
  reg wak_young_clean_s3;
  reg [DESC_W-1:0] wak_young_desc_s1;
  reg [DESC_W-1:0] wak_young_desc_s2;
  reg [DESC_W-1:0] wak_young_desc_s3;
  integer group;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wak_young_s1 <= {(YOUNG_S1 * LEAD_W) {1'b1}};
      wak_young_s2 <= {(YOUNG_S2 * LEAD_W) {1'b1}};
      wak_young_s3 <= AGE_FULL;
      wak_young_valid_s1 <= 1'b0;
      wak_young_valid_s2 <= 1'b0;
      wak_young_valid_s3 <= 1'b0;
      wak_young_clean_s1 <= 1'b0;
      wak_young_clean_s2 <= 1'b0;
      wak_young_clean_s3 <= 1'b0;
      wak_young_desc_s1 <= {DESC_W{1'b0}};
      wak_young_desc_s2 <= {DESC_W{1'b0}};
      wak_young_desc_s3 <= {DESC_W{1'b0}};
    end else begin
      for (group = 0; group < YOUNG_S1; group = group + 1) begin
        wak_young_s1[group*LEAD_W+:LEAD_W] <=
            youngest(wak_close_age[group*YOUNG_WAYS*LEAD_W+:YOUNG_WAYS*LEAD_W]);
      end
      for (group = 0; group < YOUNG_S2; group = group + 1) begin
        wak_young_s2[group*LEAD_W+:LEAD_W] <=
            youngest(wak_young_s1[group*YOUNG_WAYS*LEAD_W+:YOUNG_WAYS*LEAD_W]);
      end
      wak_young_s3 <= youngest(wak_young_s2);
      wak_young_valid_s1 <= int_close_valid;
      wak_young_valid_s2 <= wak_young_valid_s1;
      wak_young_valid_s3 <= wak_young_valid_s2;
      wak_young_clean_s1 <= ~(|(int_close_mask & ~wak_powered));
      wak_young_clean_s2 <= wak_young_clean_s1 & ~wak_unsettled[wak_young_desc_s1];
      wak_young_clean_s3 <= wak_young_clean_s2 & ~wak_unsettled[wak_young_desc_s2];
      wak_young_desc_s1 <= int_close_desc;
      wak_young_desc_s2 <= wak_young_desc_s1;
      wak_young_desc_s3 <= wak_young_desc_s2;
    end
  end

  // a channel asleep at any point of the pipeline makes the youngest age wrong, and the layer
  // then keeps the count that the close and the reloads give it, which is exact in that case
  wire [GAP_W-1:0] wak_young_gap = {2'b00, wak_lead[wak_young_desc_s3]} - {2'b00, wak_young_s3} -
      YOUNG_DELAY;
  wire [LEAD_W-1:0] wak_young_settle = wak_young_gap[GAP_W-1] ? {LEAD_W{1'b0}} :
      wak_young_gap[LEAD_W-1:0];
  wire wak_young_land = wak_young_valid_s3 & wak_young_clean_s3;

  // descriptors

  genvar desc;
  generate
    for (desc = 0; desc < NUM_DESC; desc = desc + 1) begin : g_desc
      localparam [DESC_W-1:0] DESC_ID = desc;

      reg [NUM_CH-1:0] mask_q;
      reg [LEN_W-1:0] length_q;
      reg closed_q;
      reg dropped_q;
      reg started_q;
      reg drop_seen_q;
      reg begun_q;
      reg walked_q;
      reg [LEAD_W-1:0] lead_q;
      reg [LEAD_W-1:0] settle_q;
      reg ready_q;

      wire close_hit = int_close_valid & (int_close_desc == DESC_ID);
      wire free_hit = pb_free_valid & (pb_free_desc == DESC_ID);
      wire start_hit = pb_start_valid & (pb_start_desc == DESC_ID);
      wire end_hit = pb_end_valid & (pb_end_desc == DESC_ID);
      wire started = started_q | start_hit;
      wire discarded = adm_discard[desc] | dropped_q;
      wire admitted = adm_admit[desc] & closed_q & ~discarded;
      wire drop_event = closed_q & discarded & ~started & ~drop_seen_q;
      wire trip_hit = trp_active & (|(mask_q & trp_gate));
      wire kill = free_hit | end_hit | (discarded & ~started) | trip_hit;
      wire unsettled = |(mask_q & (wak_asleep | wak_idle_pin));
      wire young_hit = wak_young_land & (wak_young_desc_s3 == DESC_ID);

      assign wak_ready[desc] = ready_q;
      assign wak_mask[desc] = mask_q;
      assign wak_length[desc] = length_q;
      assign wak_lead[desc] = lead_q;
      assign wak_settle[desc] = settle_q;
      assign wak_open_mask[desc] = mask_q & {NUM_CH{(begun_q | wak_begin_hit[desc]) & ~kill}};
      assign wak_closed[desc] = closed_q;
      assign wak_started[desc] = started;
      assign wak_discarded[desc] = discarded;
      assign wak_admitted[desc] = admitted;
      assign wak_begun[desc] = begun_q;
      assign wak_walked[desc] = walked_q;
      assign wak_awake[desc] = ~(|(mask_q & wak_asleep));
      assign wak_unsettled[desc] = unsettled;
      assign wak_kill[desc] = kill;
      assign wak_end_hit[desc] = end_hit;
      assign wak_drop_event[desc] = drop_event;
      assign wak_request[desc] = begun_q & ~kill & (|(mask_q & wak_asleep & ~trp_gate));
      assign wak_begin_hit[desc] = wak_begin_now & (wak_walk == DESC_ID);
      assign wak_walk_mark[desc] = wak_walk_advance & (wak_walk == DESC_ID);

      // layer record
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_q <= {NUM_CH{1'b0}};
          length_q <= {LEN_W{1'b0}};
          closed_q <= 1'b0;
          dropped_q <= 1'b0;
          started_q <= 1'b0;
          drop_seen_q <= 1'b0;
        end else if (free_hit) begin
          closed_q <= 1'b0;
          dropped_q <= 1'b0;
          started_q <= 1'b0;
          drop_seen_q <= 1'b0;
        end else begin
          if (drop_event) begin
            drop_seen_q <= 1'b1;
          end
          if (close_hit) begin
            mask_q <= int_close_mask;
            length_q <= int_close_length;
            closed_q <= 1'b1;
            dropped_q <= int_close_discard;
          end
          if (start_hit) begin
            started_q <= 1'b1;
          end
        end
      end

      // planning
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          begun_q  <= 1'b0;
          walked_q <= 1'b0;
          lead_q   <= {LEAD_W{1'b0}};
        end else begin
          // the lead of the layer's bias estimate, which no commit can change before the estimate
          if (close_hit) begin
            lead_q <= reg_lead;
          end
          if (kill) begin
            begun_q <= 1'b0;
          end else if (wak_begin_hit[desc]) begin
            begun_q <= 1'b1;
          end
          // a restart marks the started layers as walked, so a walk that wraps stops at the
          // oldest live layer instead of folding it in again
          if (free_hit) begin
            walked_q <= 1'b0;
          end else if (wak_restart) begin
            walked_q <= started;
          end else if (wak_walk_mark[desc]) begin
            walked_q <= 1'b1;
          end
        end
      end

      // readiness
      // the count restarts while any channel is asleep at either the power state or the pin
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          settle_q <= {LEAD_W{1'b0}};
          ready_q  <= 1'b0;
        end else begin
          if (close_hit) begin
            settle_q <= reg_lead;
          end else if (unsettled) begin
            settle_q <= lead_q;
          end else if (young_hit) begin
            settle_q <= wak_young_settle;
          end else if (settle_q != {LEAD_W{1'b0}}) begin
            settle_q <= settle_q - 1'b1;
          end
          ready_q <= ~kill & closed_q &
              ((mask_q == {NUM_CH{1'b0}}) | (begun_q & ~unsettled & (settle_q == {LEAD_W{1'b0}})));
        end
      end
    end
  endgenerate

  assign wak_power = wak_power_q;

endmodule
