module mpc_wake_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [ 63:0] gen_power_en,
    input logic [ 63:0] wak_power,
    input logic         trp_active,
    input logic [ 63:0] trp_gate,
    input logic [ 63:0] wak_grant,
    input logic [ 63:0] wak_clear,
    input logic [ 63:0] wak_keep,
    input logic         wak_allow,
    input logic [  3:0] wak_slot_free,
    input logic         pb_start_valid,
    input logic [  2:0] pb_start_desc,
    input logic         pb_end_valid,
    input logic [  2:0] pb_end_desc,
    input logic         pb_running,
    input logic [  2:0] pb_run_desc,
    input logic [ 15:0] pb_remain,
    input logic [  2:0] pb_head_desc,
    input logic         int_close_valid,
    input logic [  2:0] int_close_desc,
    input logic [  7:0] wak_admitted,
    input logic [  7:0] wak_begun,
    input logic [  7:0] wak_drop_event,
    input logic [  7:0] wak_started,
    input logic [  7:0] wak_discarded,
    input logic [  7:0] wak_unsettled,
    input logic [  7:0] wak_ready,
    input logic [511:0] layer_masks,
    input logic [127:0] layer_leads,
    input logic [127:0] layer_lengths,
    input logic [ 63:0] run_mask
);

  // checks start one cycle after reset, because reset releases at a clock edge and the first
  // edge after it still finds every register at its reset value
  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_armed_q <= 1'b0;
    else sva_armed_q <= 1'b1;
  end

  localparam int SPAN = 32;
  localparam int MAX_WAKES = 4;
  localparam int NUM_DESC = 8;
  localparam int SLACK = 8;
  localparam int GATE_DELAY = 2;
  localparam int RESTART_SETTLE = 3;

  logic [63:0] power_prev;
  logic [SPAN-1:0] rise_history;
  logic [5:0] cycles_out_of_reset;
  logic [63:0] rise;

  assign rise = gen_power_en & ~power_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_prev <= '0;
      rise_history <= '0;
      cycles_out_of_reset <= '0;
    end else begin
      power_prev <= gen_power_en;
      rise_history <= {rise_history[SPAN-2:0], |rise};
      if (cycles_out_of_reset != 6'd63) cycles_out_of_reset <= cycles_out_of_reset + 6'd1;
    end
  end

  // wake limit at the pins
  a_one_wake_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $countones(rise) <= 1);

  a_wake_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      $countones({rise_history[SPAN-2:0], |rise}) <= MAX_WAKES);

  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) cycles_out_of_reset < 6'(SPAN) |-> rise == '0);

  // grants
  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $countones(wak_grant) <= 1);

  a_grant_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) wak_grant != '0 |-> wak_allow);

  a_grant_asleep :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) (wak_grant & wak_power) == '0);

  a_grant_not_gated :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) (wak_grant & trp_gate) == '0);

  a_grant_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) (wak_grant & ~wak_keep) == '0);

  a_power_rises_by_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      1'b1 |=> (wak_power & ~$past(wak_power)) == ($past(wak_grant) & ~$past(wak_clear)));

  // gating
  a_keep_never_gated :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) (wak_clear & wak_keep & ~trp_gate) == '0);

  a_trip_clears_power :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      trp_active |=> (wak_power & $past(trp_gate)) == '0);

  a_trip_gates_pins :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      trp_active && trp_gate != '0 |=> (gen_power_en & $past(trp_gate)) == '0);

  a_limiter_slots :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) wak_allow == (wak_slot_free != '0));

  a_running_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_running && !pb_end_valid && !trp_active
      |=> ($past(run_mask & wak_power) & ~wak_power) == '0);

  // wake window of each layer, from the cycle its wakes begin
  logic [31:0] cycle;
  logic [NUM_DESC-1:0] begun_prev;
  logic [NUM_DESC-1:0] window_valid;
  logic [NUM_DESC-1:0] window_tripped;
  logic [31:0] window_begin[NUM_DESC];
  logic [31:0] window_bound[NUM_DESC];

  // powered channels each layer accounts for
  logic [NUM_DESC-1:0] charge_live;
  logic [63:0] charge_mask[NUM_DESC];
  logic [63:0] linger_mask[NUM_DESC];
  logic [1:0] linger_left[NUM_DESC];
  logic [63:0] charged;

  function automatic logic [63:0] mask_of(input int d);
    return layer_masks[d*64+:64];
  endfunction

  function automatic logic [31:0] bound_of(input int d);
    int asleep;
    int span;
    asleep = $countones(mask_of(d) & ~wak_power);
    span = SPAN * ((asleep + MAX_WAKES - 1) / MAX_WAKES) + SPAN;
    return 32'(layer_leads[d*16+:16]) + 32'(span + SLACK);
  endfunction

  always_comb begin
    charged = '0;
    for (int d = 0; d < NUM_DESC; d++) begin
      if (charge_live[d]) charged |= charge_mask[d];
      if (linger_left[d] != 2'd0) charged |= linger_mask[d];
    end
    if (pb_running) charged |= run_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      begun_prev <= '0;
      window_valid <= '0;
      window_tripped <= '0;
      charge_live <= '0;
      for (int d = 0; d < NUM_DESC; d++) begin
        window_begin[d] <= '0;
        window_bound[d] <= '0;
        charge_mask[d]  <= '0;
        linger_mask[d]  <= '0;
        linger_left[d]  <= '0;
      end
    end else begin
      cycle <= cycle + 32'd1;
      begun_prev <= wak_begun;
      for (int d = 0; d < NUM_DESC; d++) begin
        if (linger_left[d] != 2'd0) linger_left[d] <= linger_left[d] - 2'd1;
        if (wak_begun[d] && !begun_prev[d]) begin
          window_valid[d] <= 1'b1;
          window_tripped[d] <= 1'b0;
          window_begin[d] <= cycle;
          window_bound[d] <= bound_of(d);
          charge_live[d] <= 1'b1;
          charge_mask[d] <= mask_of(d);
        end
        if (trp_active) window_tripped[d] <= 1'b1;
        if (pb_start_valid && pb_start_desc == 3'(d)) window_valid[d] <= 1'b0;
        if ((pb_end_valid && pb_end_desc == 3'(d)) || wak_drop_event[d]) begin
          window_valid[d] <= 1'b0;
          charge_live[d]  <= 1'b0;
          linger_mask[d]  <= charge_live[d] ? charge_mask[d] : '0;
          linger_left[d]  <= 2'(GATE_DELAY);
        end
      end
    end
  end

  a_start_within_window :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_start_valid && window_valid[pb_start_desc] && !window_tripped[pb_start_desc] && !trp_active
      |-> cycle - window_begin[pb_start_desc] <= window_bound[pb_start_desc])
  else
    $error("layer %0d started %0d cycles after its wakes began, bound %0d", pb_start_desc,
           cycle - window_begin[pb_start_desc], window_bound[pb_start_desc]);

  a_power_charged :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (gen_power_en & ~charged) == '0);

  // readiness from the last wake of a layer's channels. until the youngest age of a closed
  // layer reaches its count, the count can still hold the whole LEAD.
  localparam int CLOSE_SETTLE = 4;

  logic [63:0] powered;
  logic [63:0] powered_prev;
  int awake_from[64];
  int since_close[NUM_DESC];
  logic [NUM_DESC-1:0] ready_allowed;
  logic [NUM_DESC-1:0] ready_allowed_q;
  logic [NUM_DESC-1:0] ready_due;
  logic [NUM_DESC-1:0] ready_due_q;

  assign powered = wak_power & gen_power_en;

  function automatic int last_wake(input int d);
    logic [63:0] mask;
    int last;
    mask = mask_of(d);
    last = 0;
    for (int ch = 0; ch < 64; ch++) begin
      if (mask[ch] && powered[ch] && !powered_prev[ch]) last = int'(cycle);
      else if (mask[ch] && awake_from[ch] > last) last = awake_from[ch];
    end
    return last;
  endfunction

  function automatic bit settled_for_lead(input int d);
    return (mask_of(d) & ~powered) == '0 &&
        int'(cycle) - last_wake(d) >= int'(layer_leads[d*16+:16]);
  endfunction

  function automatic int settle_left(input int d);
    int left;
    if (since_close[d] < CLOSE_SETTLE) return int'(layer_leads[d*16+:16]);
    left = int'(layer_leads[d*16+:16]) - (int'(cycle) - last_wake(d));
    return left > 0 ? left : 0;
  endfunction

  always_comb begin
    for (int d = 0; d < NUM_DESC; d++) begin
      ready_allowed[d] = mask_of(d) == '0 || settled_for_lead(d);
      ready_due[d] = wak_begun[d] && !wak_started[d] && !wak_discarded[d] && !trp_active &&
          since_close[d] >= CLOSE_SETTLE && ready_allowed[d];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      powered_prev <= '0;
      ready_allowed_q <= '0;
      ready_due_q <= '0;
      for (int ch = 0; ch < 64; ch++) awake_from[ch] <= 0;
      for (int d = 0; d < NUM_DESC; d++) since_close[d] <= CLOSE_SETTLE;
    end else begin
      powered_prev <= powered;
      ready_allowed_q <= ready_allowed;
      ready_due_q <= ready_due;
      for (int ch = 0; ch < 64; ch++) begin
        if (powered[ch] && !powered_prev[ch]) awake_from[ch] <= int'(cycle);
      end
      for (int d = 0; d < NUM_DESC; d++) begin
        if (int_close_valid && int_close_desc == 3'(d)) since_close[d] <= 1;
        else if (since_close[d] < CLOSE_SETTLE) since_close[d] <= since_close[d] + 1;
      end
    end
  end

  // ready only once every channel has been awake for LEAD cycles since the last of them woke
  a_ready_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (wak_ready & ~ready_allowed_q) == '0)
  else
    $error("layers %b ready before LEAD cycles since their last wake",
           $sampled(wak_ready & ~ready_allowed_q));

  // a begun layer whose channels have been awake for LEAD cycles is ready in the next cycle
  a_ready_not_late :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (ready_due_q & ~wak_ready) == '0)
  else
    $error("layers %b not ready a cycle after LEAD cycles since their last wake",
           $sampled(ready_due_q & ~wak_ready));

  // channels of the layers planned in this cycle
  logic [63:0] planned;

  always_comb begin
    planned = '0;
    for (int d = 0; d < NUM_DESC; d++) if (wak_begun[d]) planned |= mask_of(d);
  end

  // a layer that begins its wakes in the cycle of a layer end or discard keeps its channels
  a_planned_not_gated :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      1'b1 |=> ($past(wak_power & ~trp_gate) & ~wak_power & planned) == '0);

  // a layer admitted next in line, with the running layer's end inside its shortest window,
  // begins its wakes in the cycle of its admission. the walker needs a few cycles after a restart
  // and after a start to catch up with the head, so those cycles are not checked.
  logic [NUM_DESC-1:0] admitted_prev;
  logic [RESTART_SETTLE-1:0] restart_history;
  logic [1:0] start_history;
  logic [NUM_DESC-1:0] begin_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_prev <= '0;
      restart_history <= '0;
      start_history <= '0;
    end else begin
      admitted_prev <= wak_admitted;
      restart_history <= {restart_history[RESTART_SETTLE-2:0], trp_active || wak_drop_event != '0};
      start_history <= {start_history[0], pb_start_valid};
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DESC; d++) begin
      begin_due[d] = wak_admitted[d] && !admitted_prev[d] && pb_head_desc == 3'(d) &&
          (!pb_running || 32'(pb_remain) < 32'(layer_leads[d*16+:16]) + SPAN + SLACK) &&
          !trp_active && wak_drop_event == '0 && restart_history == '0 && !pb_start_valid &&
          start_history == '0;
    end
  end

  a_admit_begins :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      1'b1 |=> ($past(begin_due) & ~wak_begun) == '0)
  else $error("a layer admitted next in line did not begin its wakes at its admission");

  // a layer next in line whose window is open begins its wakes within four cycles of the later of
  // its admit bit and the grant that completes the layers ahead, and one more for each layer ahead
  // of it when the wait began that is discarded or follows a layer granted a wake in that cycle.
  // the window is judged against the latest start that the layers ahead can still make, each ready
  // no sooner than the walker assumes and started by playback after its delay, so only windows
  // surely open are checked.
  localparam int BEGIN_LIMIT = 4;
  localparam int READY_SLACK = 6;
  localparam int SETTLE_SLACK = 8;
  localparam int UNSETTLED_SLACK = 10;

  logic [2:0] trip_history;
  logic [2:0] drop_history;
  logic [1:0] start_recent;
  logic [6:0] asleep_prev[NUM_DESC];
  logic [6:0] asleep_older[NUM_DESC];
  logic [NUM_DESC-1:0] next_open;
  logic [NUM_DESC-1:0] next_before;
  int next_held[NUM_DESC];
  int next_skipped[NUM_DESC];
  int next_checked;

  function automatic int asleep_of(input int d);
    return $countones(mask_of(d) & ~wak_power);
  endfunction

  // fewest channels asleep over the cycles behind the walker's count
  function automatic int asleep_least(input int d);
    int least;
    least = asleep_of(d);
    if (int'(asleep_prev[d]) < least) least = int'(asleep_prev[d]);
    if (int'(asleep_older[d]) < least) least = int'(asleep_older[d]);
    return least;
  endfunction

  function automatic int latest_ready(input int a);
    if (wak_ready[a]) return READY_SLACK;
    if (wak_unsettled[a]) return int'(layer_leads[a*16+:16]) + UNSETTLED_SLACK;
    return settle_left(a) + SETTLE_SLACK;
  endfunction

  // every layer ahead has started, is discarded, or has begun and has every wake granted
  function automatic bit next_in_line(input int d);
    for (int k = 0; k < NUM_DESC; k++) begin
      int a;
      a = (int'(pb_head_desc) + k) % NUM_DESC;
      if (a == d) return 1'b1;
      if (wak_started[a] || wak_discarded[a]) continue;
      if (!wak_admitted[a] || !wak_begun[a] || (mask_of(a) & ~(wak_power | wak_grant)) != '0)
        return 1'b0;
    end
    return 1'b0;
  endfunction

  function automatic int latest_start(input int d);
    int latest;
    latest = pb_running ? int'(pb_remain) + 1 : 0;
    for (int k = 0; k < NUM_DESC; k++) begin
      int a;
      int ready;
      a = (int'(pb_head_desc) + k) % NUM_DESC;
      if (a == d) break;
      if (wak_started[a] || wak_discarded[a]) continue;
      ready = latest_ready(a);
      latest = (ready > latest ? ready : latest) + int'(layer_lengths[a*16+:16]);
    end
    return latest;
  endfunction

  always_comb begin
    for (int d = 0; d < NUM_DESC; d++) begin
      int window;
      window = SPAN * ((asleep_least(d) + MAX_WAKES - 1) / MAX_WAKES) + SPAN;
      next_open[d] = wak_admitted[d] && !wak_begun[d] && !wak_started[d] && next_in_line(d) &&
          latest_start(d) <= int'(layer_leads[d*16+:16]) + window + SLACK &&
          !trp_active && trip_history == '0 && wak_drop_event == '0 && drop_history == '0 &&
          !pb_start_valid && start_recent == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trip_history <= '0;
      drop_history <= '0;
      start_recent <= '0;
      next_before <= '0;
      for (int d = 0; d < NUM_DESC; d++) begin
        asleep_prev[d] <= '0;
        asleep_older[d] <= '0;
        next_held[d] <= 0;
        next_skipped[d] <= 0;
      end
    end else begin
      trip_history <= {trip_history[1:0], trp_active};
      drop_history <= {drop_history[1:0], wak_drop_event != '0};
      start_recent <= {start_recent[0], pb_start_valid};
      next_before <= next_open;
      for (int d = 0; d < NUM_DESC; d++) begin
        asleep_prev[d] <= 7'(asleep_of(d));
        asleep_older[d] <= asleep_prev[d];
        next_held[d] <= next_open[d] ? next_held[d] + 1 : 0;
        next_skipped[d] <= next_allowed[d];
      end
      next_checked <= next_checked + $countones(next_open & ~next_before);
    end
  end

  logic [NUM_DESC-1:0] next_late;
  int next_allowed[NUM_DESC];

  // the walker steps over one discarded layer a cycle. after a trip or discard it folds the begun
  // layers in again, one a cycle in stream order, so each layer behind the one whose last wake is
  // in flight costs a cycle.
  function automatic int skipped_before(input int d);
    int skipped;
    bit waking;
    skipped = 0;
    waking = 1'b0;
    for (int k = 0; k < NUM_DESC; k++) begin
      int a;
      a = (int'(pb_head_desc) + k) % NUM_DESC;
      if (a == d) break;
      if (wak_started[a]) continue;
      if (wak_discarded[a] || waking) skipped++;
      if (!wak_discarded[a] && (mask_of(a) & ~wak_power) != '0) waking = 1'b1;
    end
    return skipped;
  endfunction

  // count the layers once, when the wait begins. playback frees the discarded ones while the walker
  // steps over them, so a count taken later misses the cycles already spent on them.
  always_comb begin
    for (int d = 0; d < NUM_DESC; d++) begin
      next_allowed[d] = next_held[d] == 0 ? skipped_before(d) : next_skipped[d];
      next_late[d] = next_open[d] && next_held[d] > BEGIN_LIMIT + next_allowed[d];
    end
  end

  a_next_begins :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) next_late == '0)
  else
    $error("cycle %0d: layers %b next in line with an open window have not begun their wakes in the cycles allowed",
           $sampled(cycle), $sampled(next_late));

  final $display("mpc_wake_sva: %0d layers next in line with an open window checked", next_checked);

endmodule

bind mpc_wake mpc_wake_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .gen_power_en  (gen_power_en),
    .wak_power     (wak_power),
    .trp_active    (trp_active),
    .trp_gate      (trp_gate),
    .wak_grant     (wak_grant),
    .wak_clear     (wak_clear),
    .wak_keep      (wak_keep),
    .wak_allow     (wak_allow),
    .wak_slot_free (wak_slot_free),
    .pb_start_valid(pb_start_valid),
    .pb_start_desc (pb_start_desc),
    .pb_end_valid  (pb_end_valid),
    .pb_end_desc   (pb_end_desc),
    .pb_running    (pb_running),
    .pb_run_desc   (pb_run_desc),
    .pb_remain     (pb_remain),
    .pb_head_desc  (pb_head_desc),
    .int_close_valid(int_close_valid),
    .int_close_desc(int_close_desc),
    .wak_admitted  (wak_admitted),
    .wak_begun     (wak_begun),
    .wak_drop_event(wak_drop_event),
    .wak_started   (wak_started),
    .wak_discarded (wak_discarded),
    .wak_unsettled (wak_unsettled),
    .wak_ready     (wak_ready),
    .layer_masks   ({wak_mask[7], wak_mask[6], wak_mask[5], wak_mask[4],
                     wak_mask[3], wak_mask[2], wak_mask[1], wak_mask[0]}),
    .layer_leads   ({wak_lead[7], wak_lead[6], wak_lead[5], wak_lead[4],
                     wak_lead[3], wak_lead[2], wak_lead[1], wak_lead[0]}),
    .layer_lengths ({wak_length[7], wak_length[6], wak_length[5], wak_length[4],
                     wak_length[3], wak_length[2], wak_length[1], wak_length[0]}),
    .run_mask      (wak_mask[pb_run_desc])
);
