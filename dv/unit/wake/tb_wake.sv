`timescale 1ns / 1ps

module tb_wake;

  localparam int NUM_CH = 64;
  localparam int NUM_DESC = 8;
  localparam int NUM_STAGES = 4;
  localparam int SPAN = 32;
  localparam int MAX_WAKES = 4;
  localparam int SLACK = 8;
  localparam int GATE_DELAY = 2;
  localparam int BIAS_PAD = 10;
  localparam int RO_FIRST = 56;
  // readiness is registered and the playback stand-in starts a layer the cycle after it
  localparam int READY_DELAY = 4;
  // the walker plans from a window value two cycles old, and a grant rises two cycles later
  localparam int PLAN_DELAY = 4;
  // wakes begin in the admission cycle and readiness is registered behind the begun state
  localparam int ADMIT_READY = 2;
  localparam int TABLE = 1024;
  localparam int UNSET = -1;
  localparam int ASLEEP = 32'h7fff_ffff;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int ASYNC_BOUND = 5;
  localparam int THERM_BOUND = 3;
  localparam realtime PERIOD = 10.0;

  localparam int UNDECIDED = 0;
  localparam int ADMIT = 1;
  localparam int DISCARD = 2;
  localparam int DROP = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic int_close_valid;
  logic [2:0] int_close_desc;
  logic [63:0] int_close_mask;
  logic [15:0] int_close_length;
  logic int_close_discard;
  logic [7:0] adm_admit;
  logic [7:0] adm_discard;
  logic pb_start_valid;
  logic [2:0] pb_start_desc;
  logic pb_end_valid;
  logic [2:0] pb_end_desc;
  logic pb_free_valid;
  logic [2:0] pb_free_desc;
  logic pb_running;
  logic [2:0] pb_run_desc;
  logic [15:0] pb_remain;
  logic [2:0] pb_head_desc;
  logic [15:0] reg_lead;
  logic droop_async;
  logic overcurrent_async;
  logic therm_valid;
  logic [1:0] therm_stage;
  logic [15:0] therm_code;
  logic [2:0] reg_trip_en;
  logic reg_readout_except;
  logic [63:0] reg_therm_limit;
  logic reg_trip_clear;

  wire [63:0] wak_power;
  wire [7:0] wak_ready;
  wire [63:0] gen_power_en;
  wire [63:0] gen_drive_en;
  wire trp_active;
  wire [63:0] trp_gate;
  wire trp_set;
  wire [2:0] trp_source;
  wire [3:0] trp_over;
  wire [2:0] trp_live;

  mpc_wake u_wake (
      .clk              (clk),
      .rst_n            (rst_n),
      .int_close_valid  (int_close_valid),
      .int_close_desc   (int_close_desc),
      .int_close_mask   (int_close_mask),
      .int_close_length (int_close_length),
      .int_close_discard(int_close_discard),
      .adm_admit        (adm_admit),
      .adm_discard      (adm_discard),
      .pb_start_valid   (pb_start_valid),
      .pb_start_desc    (pb_start_desc),
      .pb_end_valid     (pb_end_valid),
      .pb_end_desc      (pb_end_desc),
      .pb_free_valid    (pb_free_valid),
      .pb_free_desc     (pb_free_desc),
      .pb_running       (pb_running),
      .pb_run_desc      (pb_run_desc),
      .pb_remain        (pb_remain),
      .pb_head_desc     (pb_head_desc),
      .reg_lead         (reg_lead),
      .trp_active       (trp_active),
      .trp_gate         (trp_gate),
      .gen_power_en     (gen_power_en),
      .wak_power        (wak_power),
      .wak_ready        (wak_ready)
  );

  mpc_trip u_trip (
      .clk               (clk),
      .rst_n             (rst_n),
      .droop_async       (droop_async),
      .overcurrent_async (overcurrent_async),
      .therm_valid       (therm_valid),
      .therm_stage       (therm_stage),
      .therm_code        (therm_code),
      .reg_trip_en       (reg_trip_en),
      .reg_readout_except(reg_readout_except),
      .reg_therm_limit   (reg_therm_limit),
      .reg_trip_clear    (reg_trip_clear),
      .wak_power         (wak_power),
      .gen_power_en      (gen_power_en),
      .gen_drive_en      (gen_drive_en),
      .trp_active        (trp_active),
      .trp_gate          (trp_gate),
      .trp_set           (trp_set),
      .trp_source        (trp_source),
      .trp_over          (trp_over),
      .trp_live          (trp_live)
  );

  always #(PERIOD / 2) clk = ~clk;

  // model state
  int cyc = 0;
  int edge_count = 0;
  int since_release = 0;
  int errors = 0;
  logic [63:0] gen_prev = '0;
  logic [63:0] gate_prev = '0;
  logic [63:0] power_prev = '0;
  logic [63:0] power_prev2 = '0;
  int rise_window[SPAN] = '{default: 0};
  int rise_total = 0;
  int awake_since[NUM_CH];
  int worst_async = 0;
  int worst_therm = 0;

  logic [63:0] lay_mask[TABLE];
  int lay_len[TABLE];
  int lay_lead[TABLE];
  int lay_plan[TABLE];
  int lay_dec[TABLE];
  int lay_decide_at[TABLE];
  int lay_admit_at[TABLE];
  int lay_start[TABLE];
  int lay_end[TABLE];
  bit lay_ready_seen[TABLE];
  int lay_ready_at[TABLE];
  bit lay_tripped[TABLE];
  int lay_begin[TABLE];
  int lay_begin_asleep[TABLE];
  int lay_gone[TABLE];
  bit lay_trip_seen[TABLE];
  int lay_charge[TABLE][NUM_CH];
  int lay_charge_worst[TABLE];
  int alloc_ptr = 0;
  int free_ptr = 0;
  int decide_ptr = 0;
  int run_idx = -1;

  logic [63:0] pend_mask[TABLE];
  int pend_len[TABLE];
  int pend_plan[TABLE];
  int pend_delay[TABLE];
  int pend_rd = 0;
  int pend_wr = 0;

  bit flush_req = 0;
  int discard_req = -1;
  bit abort_on_trip = 0;
  int final_check_at = -1;
  int final_check_alloc = 0;
  int first_rise[NUM_CH];
  int idle_cycles = 0;
  int count_starts = 0;
  int count_chained = 0;
  int count_trips = 0;
  int count_wakes = 0;
  int last_end = UNSET;
  int reset_floor = 0;
  int begun_prev = 0;
  int worst_charge_margin = ASLEEP;
  int worst_start_margin = ASLEEP;
  int count_charged = 0;

  function automatic int slot(int index);
    return index % TABLE;
  endfunction

  function automatic int live_layer(int desc);
    for (int i = free_ptr; i < alloc_ptr; i++) begin
      if (i % NUM_DESC == desc) return i;
    end
    return -1;
  endfunction

  function automatic bit queue_idle();
    return (pend_rd == pend_wr) && (free_ptr == alloc_ptr) && (run_idx < 0);
  endfunction

  function automatic int wake_span(int asleep);
    return SPAN * ((asleep + MAX_WAKES - 1) / MAX_WAKES) + SPAN;
  endfunction

  // cycles for which the bias estimate pays per generator
  function automatic int bias_cycles(int s);
    return lay_len[s] + lay_lead[s] + wake_span($countones(lay_mask[s])) + BIAS_PAD;
  endfunction

  function automatic int start_bound(int s);
    return lay_lead[s] + wake_span(lay_begin_asleep[s]) + SLACK;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endtask

  // pins, every edge
  task automatic observe();
    logic [63:0] rise;
    rise = gen_power_en & ~gen_prev;
    rise_total += $countones(rise) - rise_window[edge_count%SPAN];
    rise_window[edge_count%SPAN] = $countones(rise);
    if ($countones(rise) > 1) fail($sformatf("%0d wakes in one cycle", $countones(rise)));
    if (rise_total > MAX_WAKES) fail($sformatf("%0d wakes in 32 cycles", rise_total));
    if (!rst_n && (gen_power_en != '0 || gen_drive_en != '0)) fail("outputs high in reset");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (rise[ch]) begin
        awake_since[ch] = cyc;
        if (first_rise[ch] == UNSET) first_rise[ch] = cyc;
      end else if (!gen_power_en[ch]) begin
        awake_since[ch] = ASLEEP;
      end
    end
  endtask

  function automatic bit settled(int ch, int lead);
    return gen_power_en[ch] && (awake_since[ch] != ASLEEP) && (awake_since[ch] <= cyc - lead);
  endfunction

  task automatic check_cycle();
    logic [63:0] rise;
    logic [63:0] fall;
    int index;
    int s;
    rise = gen_power_en & ~gen_prev;
    fall = gen_prev & ~gen_power_en;

    track_begins();
    charge_power();

    if (since_release < SPAN && rise != '0)
      fail($sformatf("wake %0d cycles after reset", since_release));

    // a grant reaches the pin two cycles later, so a rise over older power bypassed the limiter
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (rise[ch] && power_prev2[ch])
        fail($sformatf("channel %0d powered without a wake grant", ch));
    end

    // readiness promise
    for (int d = 0; d < NUM_DESC; d++) begin
      if (wak_ready[d]) begin
        index = live_layer(d);
        if (index >= 0) begin
          s = slot(index);
          for (int ch = 0; ch < NUM_CH; ch++) begin
            if (lay_mask[s][ch] && !settled(ch, lay_lead[s])) begin
              fail($sformatf("layer %0d ready but channel %0d not awake for LEAD", index, ch));
            end
          end
          if (lay_dec[s] == ADMIT) lay_ready_seen[s] = 1'b1;
          if (lay_ready_at[s] == UNSET) lay_ready_at[s] = cyc;
        end
      end
    end

    // running layer keeps power
    if (run_idx >= 0) begin
      s = slot(run_idx);
      if (!lay_tripped[s]) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (lay_mask[s][ch] && !gen_power_en[ch]) begin
            fail($sformatf("layer %0d running without channel %0d", run_idx, ch));
          end
          if (lay_mask[s][ch] && cyc == lay_start[s] && !settled(ch, lay_lead[s])) begin
            fail($sformatf("layer %0d started before channel %0d had LEAD cycles", run_idx, ch));
          end
        end
      end
    end

    // gating never hits a running or planned layer
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (fall[ch] && !gate_prev[ch]) begin
        for (int i = free_ptr; i < alloc_ptr; i++) begin
          s = slot(i);
          if (lay_mask[s][ch]) begin
            if (lay_start[s] != UNSET && !lay_tripped[s] &&
                (lay_end[s] == UNSET || lay_end[s] >= cyc - 1)) begin
              fail($sformatf("channel %0d gated under running layer %0d", ch, i));
            end else if (lay_start[s] == UNSET && lay_dec[s] == ADMIT && lay_ready_seen[s]) begin
              fail($sformatf("channel %0d gated under ready layer %0d", ch, i));
            end
          end
        end
      end
    end

    // trip bookkeeping
    if (trp_active) begin
      for (int i = free_ptr; i < alloc_ptr; i++) begin
        s = slot(i);
        if ((lay_mask[s] & trp_gate) != '0) lay_ready_seen[s] = 1'b0;
        if (lay_begin[s] != UNSET) lay_trip_seen[s] = 1'b1;
      end
      if (run_idx >= 0) lay_tripped[slot(run_idx)] = 1'b1;
    end

    if (queue_idle()) idle_cycles++;
    else idle_cycles = 0;
    if (idle_cycles > 4 && gen_power_en != '0) begin
      fail($sformatf("generators %h powered with no layer queued", gen_power_en));
    end

    if (final_check_at == cyc && alloc_ptr == final_check_alloc && pend_rd == pend_wr &&
        gen_power_en != '0) begin
      fail($sformatf("generators %h still powered after the last layer ended", gen_power_en));
    end
  endtask

  // wakes begin, as the wake unit reports it
  task automatic track_begins();
    int index;
    int s;
    for (int d = 0; d < NUM_DESC; d++) begin
      if (u_wake.wak_begun[d] && !begun_prev[d]) begin
        index = live_layer(d);
        if (index < 0) begin
          fail($sformatf("wakes begun for descriptor %0d with no live layer", d));
        end else begin
          s = slot(index);
          if (lay_admit_at[s] == UNSET || lay_admit_at[s] > cyc) begin
            fail($sformatf("wakes begun for layer %0d, not admitted", index));
          end
          if (lay_begin[s] == UNSET) begin
            lay_begin[s] = cyc;
            lay_begin_asleep[s] = $countones(lay_mask[s] & ~wak_power);
          end
        end
      end
    end
    begun_prev = u_wake.wak_begun;
  endtask

  // every powered generator is charged to the oldest begun layer that uses it and did not end
  // or get discarded more than two cycles before
  task automatic charge_power();
    int owner;
    int s;
    int margin;
    int oldest;
    oldest = (free_ptr - NUM_DESC > reset_floor) ? free_ptr - NUM_DESC : reset_floor;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (gen_power_en[ch]) begin
        owner = -1;
        for (int i = oldest; i < alloc_ptr && owner < 0; i++) begin
          s = slot(i);
          if (lay_mask[s][ch] && lay_begin[s] != UNSET &&
              (lay_gone[s] == UNSET || cyc - lay_gone[s] <= GATE_DELAY)) begin
            owner = i;
          end
        end
        if (owner < 0) begin
          fail($sformatf("channel %0d powered with no layer to charge", ch));
        end else begin
          s = slot(owner);
          lay_charge[s][ch]++;
          count_charged++;
          if (!lay_trip_seen[s]) begin
            margin = bias_cycles(s) - lay_charge[s][ch];
            if (margin < worst_charge_margin) worst_charge_margin = margin;
            if (lay_charge[s][ch] > lay_charge_worst[s]) begin
              lay_charge_worst[s] = lay_charge[s][ch];
              if (margin == -1) begin
                fail($sformatf(
                     "channel %0d charged to layer %0d past its %0d bias cycles",
                     ch,
                     owner,
                     bias_cycles(
                         s
                     )
                     ));
              end
            end
          end
        end
      end
    end
  endtask

  // intake stand-in
  task automatic step_intake();
    int p;
    int s;
    int_close_valid <= 1'b0;
    if (pend_rd < pend_wr && alloc_ptr - free_ptr < NUM_DESC) begin
      p = slot(pend_rd);
      s = slot(alloc_ptr);
      lay_mask[s] = pend_mask[p];
      lay_len[s] = pend_len[p];
      lay_lead[s] = int'(reg_lead);
      lay_plan[s] = pend_plan[p];
      lay_dec[s] = UNDECIDED;
      lay_decide_at[s] = cyc + 1 + pend_delay[p];
      lay_admit_at[s] = UNSET;
      lay_start[s] = UNSET;
      lay_end[s] = UNSET;
      lay_ready_seen[s] = 1'b0;
      lay_ready_at[s] = UNSET;
      lay_tripped[s] = 1'b0;
      lay_begin[s] = UNSET;
      lay_begin_asleep[s] = 0;
      lay_gone[s] = UNSET;
      lay_trip_seen[s] = 1'b0;
      lay_charge_worst[s] = 0;
      for (int ch = 0; ch < NUM_CH; ch++) lay_charge[s][ch] = 0;
      int_close_valid <= 1'b1;
      int_close_desc <= 3'(alloc_ptr % NUM_DESC);
      int_close_mask <= pend_mask[p];
      int_close_length <= 16'(pend_len[p]);
      int_close_discard <= (pend_plan[p] == DROP);
      alloc_ptr++;
      pend_rd++;
    end
  endtask

  // playback stand-in
  task automatic step_playback();
    int s;
    int d;
    int candidate;
    int head;
    bit running_next;
    int remain_next;
    pb_start_valid <= 1'b0;
    pb_end_valid   <= 1'b0;
    pb_free_valid  <= 1'b0;
    running_next = 1'b0;
    remain_next  = 0;

    if (run_idx >= 0 && pb_end_valid) begin
      lay_end[slot(run_idx)]  = cyc;
      lay_gone[slot(run_idx)] = cyc;
      if (run_idx == alloc_ptr - 1 && pend_rd == pend_wr) begin
        final_check_at = cyc + 3;
        final_check_alloc = alloc_ptr;
      end
      run_idx = -1;
    end

    if (run_idx >= 0) begin
      d = run_idx % NUM_DESC;
      running_next = 1'b1;
      if (trp_active) begin
        pb_end_valid <= 1'b1;
        pb_end_desc  <= 3'(d);
        if (abort_on_trip) flush_req = 1'b1;
      end else begin
        remain_next = int'(pb_remain) - 1;
        if (pb_remain == 16'd1) begin
          pb_end_valid <= 1'b1;
          pb_end_desc  <= 3'(d);
        end
      end
    end else begin
      candidate = -1;
      for (int i = free_ptr; i < alloc_ptr; i++) begin
        if (lay_start[slot(i)] == UNSET && lay_dec[slot(i)] != DISCARD) begin
          candidate = i;
          break;
        end
      end
      if (candidate >= 0) begin
        s = slot(candidate);
        d = candidate % NUM_DESC;
        if (lay_dec[s] == ADMIT && adm_admit[d] && wak_ready[d] && !trp_active) begin
          lay_start[s] = cyc + 1;
          run_idx = candidate;
          running_next = 1'b1;
          remain_next = lay_len[s] - 1;
          pb_start_valid <= 1'b1;
          pb_start_desc <= 3'(d);
          pb_run_desc <= 3'(d);
          if (lay_len[s] == 1) begin
            pb_end_valid <= 1'b1;
            pb_end_desc  <= 3'(d);
          end
        end
      end
    end
    pb_running <= running_next;
    pb_remain  <= 16'(remain_next);

    if (free_ptr < alloc_ptr) begin
      s = slot(free_ptr);
      if ((lay_end[s] != UNSET && lay_end[s] <= cyc) ||
          (lay_start[s] == UNSET && lay_dec[s] == DISCARD)) begin
        pb_free_valid <= 1'b1;
        pb_free_desc  <= 3'(free_ptr % NUM_DESC);
        free_ptr++;
      end
    end

    head = alloc_ptr % NUM_DESC;
    for (int i = free_ptr; i < alloc_ptr; i++) begin
      if (lay_start[slot(i)] == UNSET) begin
        head = i % NUM_DESC;
        break;
      end
    end
    pb_head_desc <= 3'(head);
  endtask

  // admission stand-in
  task automatic discard_one(int index);
    int s;
    int d;
    s = slot(index);
    d = index % NUM_DESC;
    if (lay_start[s] == UNSET && lay_dec[s] != DISCARD) begin
      lay_dec[s]  = DISCARD;
      lay_gone[s] = cyc + 1;
      adm_admit[d]   <= 1'b0;
      adm_discard[d] <= 1'b1;
    end
  endtask

  task automatic step_admission();
    int s;
    if (pb_free_valid) begin
      adm_admit[pb_free_desc]   <= 1'b0;
      adm_discard[pb_free_desc] <= 1'b0;
    end
    if (flush_req) begin
      for (int i = free_ptr; i < alloc_ptr; i++) discard_one(i);
      flush_req = 1'b0;
    end
    if (discard_req >= free_ptr && discard_req < alloc_ptr) discard_one(discard_req);
    discard_req = -1;
    while (decide_ptr < alloc_ptr && lay_dec[slot(decide_ptr)] != UNDECIDED) decide_ptr++;
    if (decide_ptr < alloc_ptr) begin
      s = slot(decide_ptr);
      if (cyc + 1 >= lay_decide_at[s]) begin
        if (lay_plan[s] == ADMIT) begin
          lay_dec[s] = ADMIT;
          lay_admit_at[s] = cyc + 1;
          adm_admit[decide_ptr%NUM_DESC] <= 1'b1;
        end else begin
          lay_dec[s] = DISCARD;
          adm_discard[decide_ptr%NUM_DESC] <= 1'b1;
        end
        decide_ptr++;
      end
    end
  endtask

  task automatic model_reset();
    alloc_ptr = ((alloc_ptr + NUM_DESC - 1) / NUM_DESC) * NUM_DESC;
    free_ptr = alloc_ptr;
    decide_ptr = alloc_ptr;
    run_idx = -1;
    pend_rd = pend_wr;
    flush_req = 1'b0;
    discard_req = -1;
    final_check_at = -1;
    since_release = 0;
    int_close_valid <= 1'b0;
    adm_admit <= '0;
    adm_discard <= '0;
    pb_start_valid <= 1'b0;
    pb_end_valid <= 1'b0;
    pb_free_valid <= 1'b0;
    pb_running <= 1'b0;
    pb_remain <= '0;
    pb_run_desc <= '0;
    pb_head_desc <= '0;
    reset_floor = alloc_ptr;
    begun_prev  = 0;
  endtask

  always @(posedge clk) begin
    edge_count++;
    observe();
    if (!rst_n) begin
      model_reset();
    end else begin
      if (pb_start_valid) begin
        count_starts++;
        if (last_end == cyc - 1) count_chained++;
        check_start_window(live_layer(int'(pb_start_desc)));
      end
      if (pb_end_valid) last_end = cyc;
      if (trp_set) count_trips++;
      count_wakes += $countones(gen_power_en & ~gen_prev);
      check_cycle();
      step_intake();
      step_playback();
      step_admission();
      since_release++;
    end
    gen_prev = gen_power_en;
    gate_prev = trp_gate;
    power_prev2 = power_prev;
    power_prev = wak_power;
    cyc++;
  end

  // a layer starts within LEAD + W + 8 cycles of its wakes beginning, unless a trip came between
  task automatic check_start_window(int index);
    int s;
    int margin;
    if (index < 0) return;
    s = slot(index);
    if (lay_begin[s] == UNSET || lay_trip_seen[s]) return;
    margin = start_bound(s) - (cyc - lay_begin[s]);
    if (margin < worst_start_margin) worst_start_margin = margin;
    if (margin < 0) begin
      fail($sformatf(
           "layer %0d started %0d cycles after its wakes began, bound %0d",
           index,
           cyc - lay_begin[s],
           start_bound(
               s
           )
           ));
    end
  endtask

  // stimulus helpers
  function automatic void enqueue(logic [63:0] mask, int len, int plan, int delay);
    pend_mask[slot(pend_wr)]  = mask;
    pend_len[slot(pend_wr)]   = len;
    pend_plan[slot(pend_wr)]  = plan;
    pend_delay[slot(pend_wr)] = delay;
    pend_wr++;
  endfunction

  task automatic push(logic [63:0] mask, int len, int plan, int delay);
    @(negedge clk);
    enqueue(mask, len, plan, delay);
  endtask

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while (!queue_idle()) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        $display(
            "free %0d alloc %0d run %0d pending %0d ready %b admit %b discard %b trip %b power %h",
            free_ptr, alloc_ptr, run_idx, pend_wr - pend_rd, wak_ready, adm_admit, adm_discard,
            trp_active, gen_power_en);
        for (int i = free_ptr; i < alloc_ptr; i++) begin
          $display("  layer %0d mask %h len %0d dec %0d start %0d end %0d", i, lay_mask[slot(i)],
                   lay_len[slot(i)], lay_dec[slot(i)], lay_start[slot(i)], lay_end[slot(i)]);
        end
        $fatal(1, "queue not drained after %0d cycles", limit);
      end
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic wait_start(int index, int limit);
    int waited;
    int s;
    waited = 0;
    s = slot(index);
    while (lay_start[s] == UNSET || cyc <= lay_start[s]) begin
      @(negedge clk);
      waited++;
      if (waited > limit) $fatal(1, "layer %0d did not start within %0d cycles", index, limit);
    end
  endtask

  task automatic wait_until(int target);
    while (cyc <= target) @(negedge clk);
  endtask

  task automatic set_defaults();
    droop_async = 1'b0;
    overcurrent_async = 1'b0;
    therm_valid = 1'b0;
    therm_stage = '0;
    therm_code = '0;
    reg_trip_en = 3'b111;
    reg_readout_except = 1'b0;
    reg_therm_limit = {NUM_STAGES{16'hffff}};
    reg_trip_clear = 1'b0;
    abort_on_trip = 1'b0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    #(PERIOD / 7);
    rst_n = 1'b0;
    set_defaults();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) first_rise[ch] = UNSET;
  endtask

  task automatic pulse_clear();
    @(posedge clk);
    #1 reg_trip_clear = 1'b1;
    @(posedge clk);
    #1 reg_trip_clear = 1'b0;
  endtask

  function automatic int awake_count();
    return $countones(gen_power_en);
  endfunction

  task automatic wait_awake(int count, int limit);
    int waited;
    waited = 0;
    while (awake_count() < count) begin
      @(negedge clk);
      waited++;
      if (waited > limit) $fatal(1, "%0d generators not awake after %0d cycles", count, limit);
    end
  endtask

  function automatic logic [63:0] range_mask(int first, int last);
    logic [63:0] mask;
    mask = '0;
    for (int ch = first; ch <= last; ch++) mask[ch] = 1'b1;
    return mask;
  endfunction

  // an asynchronous flag is raised at a random point inside a cycle
  task automatic async_trial(int source, output int latency);
    int first_edge;
    realtime offset;
    offset = PERIOD * (0.02 + 0.96 * ($urandom_range(0, 1000) / 1000.0));
    @(posedge clk);
    #(offset);
    first_edge = edge_count + 1;
    if (source == 0) droop_async = 1'b1;
    else overcurrent_async = 1'b1;
    latency = -1;
    for (int k = 0; k < 10; k++) begin
      @(negedge clk);
      if (latency < 0 && gen_drive_en[RO_FIRST-1:0] == '0 && gen_power_en[RO_FIRST-1:0] == '0) begin
        latency = edge_count - first_edge;
      end
    end
    if (latency < 0 || latency > ASYNC_BOUND) fail($sformatf("async trip latency %0d", latency));
    if (latency > worst_async) worst_async = latency;
    droop_async = 1'b0;
    overcurrent_async = 1'b0;
    repeat (3) @(posedge clk);
    pulse_clear();
    @(negedge clk);
    if (trp_active) fail("trip did not clear");
  endtask

  // a sample is presented for one whole cycle
  task automatic therm_sample(int stage, int code);
    @(posedge clk);
    #1;
    therm_valid = 1'b1;
    therm_stage = 2'(stage);
    therm_code  = 16'(code);
    @(posedge clk);
    #1 therm_valid = 1'b0;
  endtask

  task automatic therm_trial(int stage, output int latency);
    int sample_cycle;
    @(posedge clk);
    #1;
    sample_cycle = edge_count;
    therm_valid = 1'b1;
    therm_stage = 2'(stage);
    therm_code = reg_therm_limit[stage*16+:16];
    latency = -1;
    for (int k = 0; k < 8; k++) begin
      @(negedge clk);
      if (k == 1) therm_valid = 1'b0;
      if (latency < 0 && gen_drive_en[RO_FIRST-1:0] == '0) latency = edge_count - sample_cycle;
    end
    if (latency < 0 || latency > THERM_BOUND)
      fail($sformatf("thermometer trip latency %0d", latency));
    if (latency > worst_therm) worst_therm = latency;
    therm_sample(stage, 0);
    pulse_clear();
    @(negedge clk);
    if (trp_active) fail("trip did not clear after a sample below the limit");
  endtask

  // directed cases
  task automatic case_back_to_back();
    int base;
    int start;
    int previous;
    do_reset();
    reg_lead = 16'd200;
    base = alloc_ptr;
    for (int k = 0; k < 8; k++) push((k % 2 == 1) ? 64'h2 : 64'h1, 100, ADMIT, 2);
    wait_idle(20000);
    for (int k = 1; k < 8; k++) begin
      start = lay_start[slot(base+k)];
      previous = lay_start[slot(base+k-1)];
      if (start != previous + 100) begin
        fail($sformatf("layer %0d started at %0d, previous at %0d", k, start, previous));
      end
    end
    $display("back to back: first start %0d, last start %0d", lay_start[slot(base)],
             lay_start[slot(base+7)]);
  endtask

  task automatic case_long_then_short();
    int base;
    int nominal;
    int earliest;
    int first;
    logic [63:0] flux;
    do_reset();
    reg_lead = 16'd64;
    flux = range_mask(32, 55);
    base = alloc_ptr;
    push(64'h1, 20000, ADMIT, 3);
    push(flux, 200, ADMIT, 3);
    wait_idle(25000);
    nominal = lay_start[slot(base)] + 20000;
    earliest = nominal - 64 - (32 * 6 + 32) - SLACK;
    first = ASLEEP;
    for (int ch = 32; ch <= 55; ch++) begin
      if (first_rise[ch] != UNSET && first_rise[ch] < first) first = first_rise[ch];
    end
    if (first < earliest)
      fail($sformatf("flux wakes began at %0d, earliest allowed %0d", first, earliest));
    if (first > earliest + PLAN_DELAY)
      fail($sformatf("flux wakes began at %0d, planned for %0d", first, earliest + PLAN_DELAY));
    if (lay_start[slot(base+1)] != nominal) begin
      fail($sformatf("short layer started at %0d, nominal %0d", lay_start[slot(base+1)], nominal));
    end
    $display("long then short: wakes began %0d cycles before the nominal start", nominal - first);
  endtask

  task automatic case_gating_at_end();
    int base;
    int start;
    do_reset();
    reg_lead = 16'd64;
    base = alloc_ptr;
    push(64'h18, 300, ADMIT, 2);
    push(64'h08, 100, ADMIT, 2);
    push(64'h20, 50, ADMIT, 2);
    wait_start(base, 2000);
    start = lay_start[slot(base)];
    wait_until(start + 285);
    if (!gen_power_en[5]) fail("channel 5 of the third layer not awake before its discard");
    @(negedge clk);
    discard_req = base + 2;
    repeat (4) @(negedge clk);
    if (gen_power_en[5]) fail("channel 5 not gated after its layer was discarded");
    if (gen_power_en[4:3] != 2'b11) fail("channels of the running layer gated at a discard");
    wait_until(start + 299 + 3);
    if (gen_power_en[4]) fail("channel 4 not gated at the end of its layer");
    if (!gen_power_en[3]) fail("channel 3 gated although the next layer uses it");
    wait_idle(2000);
    if (lay_start[slot(base+1)] != start + 300) fail("second layer did not follow back to back");
  endtask

  task automatic case_all_channels();
    int base;
    int late;
    do_reset();
    reg_lead = 16'd64;
    base = alloc_ptr;
    push(64'h1, 2000, ADMIT, 2);
    push({64{1'b1}}, 100, ADMIT, 2);
    wait_idle(6000);
    late = lay_start[slot(base+1)] - lay_start[slot(base)] - 2000;
    if (late != 0) fail($sformatf("64-channel layer started %0d cycles late", late));
  endtask

  task automatic case_trip_in_burst();
    int base;
    int latency;
    int rises_after;
    do_reset();
    reg_lead = 16'd64;
    base = alloc_ptr;
    push(range_mask(0, 15), 100, ADMIT, 2);
    wait_awake(6, 500);
    async_trial(0, latency);
    for (int ch = 0; ch < NUM_CH; ch++) first_rise[ch] = UNSET;
    wait_idle(3000);
    rises_after = 0;
    for (int ch = 0; ch < 16; ch++) if (first_rise[ch] != UNSET) rises_after++;
    if (rises_after != 16)
      fail($sformatf("%0d of 16 channels woken again after the clear", rises_after));
  endtask

  task automatic case_clear_while_active();
    do_reset();
    repeat (40) @(negedge clk);
    overcurrent_async = 1'b1;
    repeat (5) @(negedge clk);
    if (!trp_active || trp_source != 3'b010 || trp_live != 3'b010)
      fail("overcurrent trip not seen");
    pulse_clear();
    repeat (3) @(negedge clk);
    if (!trp_active) fail("clear while the source is active was not ignored");
    overcurrent_async = 1'b0;
    repeat (4) @(negedge clk);
    if (trp_live != 3'b000) fail("live sources not cleared");
    pulse_clear();
    @(negedge clk);
    if (trp_active || trp_source != 3'b000) fail("trip not cleared");
  endtask

  task automatic case_therm_hold();
    int latency;
    do_reset();
    reg_therm_limit[2*16+:16] = 16'd1000;
    repeat (40) @(negedge clk);
    therm_trial(2, latency);
    therm_sample(2, 1200);
    repeat (3) @(negedge clk);
    if (!trp_active || trp_over != 4'b0100 || trp_source != 3'b100)
      fail("thermometer trip not seen");
    repeat (20) @(negedge clk);
    pulse_clear();
    repeat (2) @(negedge clk);
    if (!trp_active) fail("clear ignored the held over-limit bit");
    therm_sample(1, 65534);
    repeat (2) @(negedge clk);
    if (trp_over != 4'b0100) fail("a sample of another stage changed the over-limit bits");
    therm_sample(2, 999);
    repeat (2) @(negedge clk);
    if (trp_over != 4'b0000 || !trp_active) fail("below-limit sample handling");
    pulse_clear();
    @(negedge clk);
    if (trp_active) fail("trip not cleared after the bit fell");
  endtask

  task automatic case_readout_except();
    int base;
    do_reset();
    reg_lead = 16'd64;
    reg_readout_except = 1'b1;
    base = alloc_ptr;
    push(range_mask(56, 59) | 64'h1, 300, ADMIT, 2);
    push(range_mask(56, 59), 100, ADMIT, 2);
    wait_start(base, 2000);
    wait_until(lay_start[slot(base)] + 200);
    droop_async = 1'b1;
    repeat (5) @(negedge clk);
    for (int k = 0; k < 20; k++) begin
      @(negedge clk);
      if (gen_drive_en[63:56] != 8'hff || gen_power_en[59:56] != 4'hf)
        fail("readout channels gated");
      if (gen_drive_en[55:0] != '0 || gen_power_en[55:0] != '0) fail("channels below 56 not gated");
    end
    droop_async = 1'b0;
    repeat (4) @(negedge clk);
    pulse_clear();
    wait_idle(2000);
    if (lay_start[slot(base+1)] == UNSET) fail("readout layer did not run after the clear");
    reg_readout_except = 1'b0;
  endtask

  task automatic case_async_latency();
    int latency;
    do_reset();
    reg_lead = 16'd64;
    repeat (40) @(negedge clk);
    for (int k = 0; k < 40; k++) async_trial(k % 2, latency);
    reg_therm_limit = {4{16'd3000}};
    for (int k = 0; k < 8; k++) therm_trial(k % 4, latency);
    reg_therm_limit = {NUM_STAGES{16'hffff}};
    $display(
        "worst trip latency: %0d cycles from the first sampling edge of a flag, %0d from a sample",
        worst_async, worst_therm);
  endtask

  task automatic case_reset_after_wakes();
    do_reset();
    reg_lead = 16'd64;
    push(range_mask(8, 15), 100, ADMIT, 2);
    wait_awake(3, 500);
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    push(range_mask(16, 23), 100, ADMIT, 2);
    wait_idle(3000);
  endtask

  function automatic int earliest_rise(logic [63:0] mask);
    int first;
    first = UNSET;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (mask[ch] && first_rise[ch] != UNSET && (first == UNSET || first_rise[ch] < first)) begin
        first = first_rise[ch];
      end
    end
    return first;
  endfunction

  function automatic int latest_rise(logic [63:0] mask);
    int last;
    last = UNSET;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (mask[ch] && first_rise[ch] > last) last = first_rise[ch];
    end
    return last;
  endfunction

  // three layers of 16 asleep channels queued behind a short running layer
  task automatic case_queued_wakes();
    int base;
    int s;
    int last_ahead;
    int begin_at;
    logic [63:0] mask;
    do_reset();
    reg_lead = 16'd64;
    repeat (2 * SPAN) @(negedge clk);
    base = alloc_ptr;
    push(64'h1, 100, ADMIT, 2);
    wait_start(base, 500);
    for (int k = 1; k <= 3; k++) push(range_mask(16 * k - 8, 16 * k + 7), 200, ADMIT, 2);
    wait_idle(5000);

    last_ahead = UNSET;
    for (int k = 1; k <= 3; k++) begin
      s = slot(base + k);
      mask = lay_mask[s];
      begin_at = lay_begin[s];
      if (begin_at == UNSET) begin
        fail($sformatf("queued layer %0d never began its wakes", k));
      end else if (last_ahead != UNSET && begin_at <= last_ahead) begin
        fail(
            $sformatf(
            "queued layer %0d began at %0d, the layer ahead woke until %0d", k, begin_at, last_ahead
            ));
      end
      if (lay_charge_worst[s] > bias_cycles(s)) begin
        fail($sformatf(
             "queued layer %0d charged %0d cycles, estimate %0d",
             k,
             lay_charge_worst[s],
             bias_cycles(
                 s
             )
             ));
      end
      if (k > 1 && lay_start[s] != lay_start[slot(base+k-1)] + 200) begin
        fail($sformatf("queued layer %0d started at %0d, not back to back", k, lay_start[s]));
      end
      $display(
          "queued wakes: layer %0d began %0d, woke %0d to %0d, started %0d, charged %0d of %0d", k,
          begin_at, earliest_rise(mask), latest_rise(mask), lay_start[s], lay_charge_worst[s],
          bias_cycles(s));
      last_ahead = latest_rise(mask);
    end
  endtask

  // a layer queued behind one that waits for its 32 wakes with no layer running
  task automatic case_ahead_waiting();
    int lead;
    int ahead;
    int behind;
    int begin_at;
    int earliest;
    lead = 64;
    do_reset();
    reg_lead = 16'(lead);
    repeat (2 * SPAN) @(negedge clk);
    ahead  = alloc_ptr;
    behind = ahead + 1;
    push(range_mask(0, 31), 120, ADMIT, 2);
    push(range_mask(32, 35), 100, ADMIT, 2);
    wait_idle(5000);

    if (lay_admit_at[slot(
            behind
        )] == UNSET || lay_admit_at[slot(
            behind
        )] >= lay_start[slot(
            ahead
        )]) begin
      fail("stimulus: the second layer was not queued while the first waited");
    end
    begin_at = lay_begin[slot(behind)];
    earliest = lay_start[slot(behind)] - lead - wake_span(4) - SLACK;
    if (begin_at == UNSET || begin_at <= latest_rise(range_mask(0, 31))) begin
      fail($sformatf(
           "second layer began at %0d, the first woke until %0d",
           begin_at,
           latest_rise(
               range_mask(0, 31)
           )
           ));
    end
    if (begin_at < earliest) begin
      fail($sformatf("second layer began at %0d, its window opens at %0d", begin_at, earliest));
    end
    if (lay_start[slot(behind)] != lay_start[slot(ahead)] + 120) begin
      fail($sformatf(
           "second layer started at %0d, first at %0d",
           lay_start[slot(
               behind
           )],
           lay_start[slot(
               ahead
           )]
           ));
    end
    $display(
        "ahead waiting: first started %0d, second began %0d and started %0d, charged %0d of %0d",
        lay_start[slot(ahead)], begin_at, lay_start[slot(behind)], lay_charge_worst[slot(behind)],
        bias_cycles(slot(behind)));
  endtask

  task automatic case_idle_plan();
    int lead;
    int long_layer;
    int short_layer;
    int admitted;
    int next_admitted;
    int long_start;
    int short_start;
    int nominal;
    int earliest;
    int wake;
    lead = 64;
    do_reset();
    reg_lead = 16'(lead);
    repeat (2 * SPAN) @(negedge clk);
    long_layer  = alloc_ptr;
    short_layer = long_layer + 1;
    push(64'h1, 20000, ADMIT, 4);
    push(64'h2, 10, ADMIT, 0);
    wait_idle(25000);

    admitted = lay_admit_at[slot(long_layer)];
    next_admitted = lay_admit_at[slot(short_layer)];
    long_start = lay_start[slot(long_layer)];
    short_start = lay_start[slot(short_layer)];
    if (admitted == UNSET || next_admitted != admitted + 1) begin
      fail($sformatf("layers admitted at %0d and %0d, not back to back", admitted, next_admitted));
    end

    // only the long layer wakes at admission
    wake = first_rise[0];
    if (wake == UNSET || wake < admitted || wake > admitted + SLACK) begin
      fail($sformatf("channel 0 woke at %0d, long layer admitted at %0d", wake, admitted));
    end
    for (int ch = 2; ch < NUM_CH; ch++) begin
      if (first_rise[ch] != UNSET) fail($sformatf("channel %0d woke with no layer using it", ch));
    end

    // short layer waits for its window
    nominal = long_start + 20000;
    earliest = nominal - lead - wake_span(1) - SLACK;
    wake = first_rise[1];
    if (wake == UNSET) begin
      fail("channel 1 never woke");
    end else begin
      if (wake < long_start) begin
        fail($sformatf("channel 1 woke at %0d, long layer started at %0d", wake, long_start));
      end
      if (wake < earliest) begin
        fail($sformatf("channel 1 woke at %0d, earliest allowed %0d", wake, earliest));
      end
    end
    if (short_start != nominal) begin
      fail($sformatf("short layer started at %0d, nominal %0d", short_start, nominal));
    end
    $display("idle plan: channel 0 woke %0d cycles after admission, channel 1 %0d before its start",
             first_rise[0] - admitted, nominal - wake);
  endtask

  task automatic case_lead_commit();
    int running;
    int planned;
    int idle;
    int changed_at;
    int start;
    int nominal;
    int earliest;
    int wake;
    logic [63:0] mask;
    do_reset();
    reg_lead = 16'd64;
    repeat (2 * SPAN) @(negedge clk);

    // behind a running layer
    running = alloc_ptr;
    planned = running + 1;
    mask = range_mask(8, 15);
    push(64'h1, 3000, ADMIT, 2);
    wait_start(running, 500);
    push(mask, 100, ADMIT, 400);
    repeat (3) @(negedge clk);
    reg_lead   = 16'd1000;
    changed_at = cyc;
    wait_idle(6000);
    if (lay_lead[slot(planned)] != 64 || lay_admit_at[slot(planned)] <= changed_at) begin
      fail("stimulus: planned layer not closed with LEAD 64 ahead of the change");
    end
    nominal = lay_start[slot(running)] + 3000;
    earliest = nominal - 64 - wake_span(8) - SLACK;
    start = lay_start[slot(planned)];
    wake = earliest_rise(mask);
    if (wake == UNSET || wake < earliest) begin
      fail($sformatf("planned layer woke at %0d, earliest allowed %0d", wake, earliest));
    end
    if (start != nominal)
      fail($sformatf("planned layer started at %0d, nominal %0d", start, nominal));
    $display("lead commit: planned layer woke %0d cycles before its start", nominal - wake);

    // with no layer running
    reg_lead = 16'd64;
    idle = alloc_ptr;
    mask = range_mask(16, 19);
    push(mask, 50, ADMIT, 100);
    repeat (3) @(negedge clk);
    reg_lead   = 16'd1000;
    changed_at = cyc;
    wait_idle(3000);
    if (lay_lead[slot(idle)] != 64 || lay_admit_at[slot(idle)] <= changed_at) begin
      fail("stimulus: idle layer not closed with LEAD 64 ahead of the change");
    end
    start = lay_start[slot(idle)];
    wake  = latest_rise(mask);
    if (wake == UNSET || start - wake > 64 + READY_DELAY) begin
      fail($sformatf("idle layer started at %0d, last wake %0d", start, wake));
    end
    $display("lead commit: idle layer started %0d cycles after its last wake", start - wake);
    reg_lead = 16'd64;
  endtask

  task automatic case_readout_except_trip();
    int stopped;
    int kept;
    int gap;
    int clear_at;
    int count;
    int first;
    int fifth;
    int rises[$];
    logic [63:0] readout;
    readout = range_mask(RO_FIRST, NUM_CH - 1);
    do_reset();
    reg_lead = 16'd64;
    reg_readout_except = 1'b1;
    repeat (2 * SPAN) @(negedge clk);
    stopped = alloc_ptr;
    kept = stopped + 1;
    push(range_mask(RO_FIRST, 59) | 64'h1, 400, ADMIT, 2);
    push(readout, 100, ADMIT, 2);
    wait_start(stopped, 2000);

    // trip only once the second layer's wakes have begun, because a layer whose window has not
    // opened does not keep its channels when the running layer is stopped
    wait_awake(9, 600);
    repeat ($urandom_range(0, 20)) @(negedge clk);
    if (lay_start[slot(stopped)] + 400 - cyc < 40)
      fail("stimulus: trip comes too late in the first layer");

    // trip with the readout exception
    droop_async = 1'b1;
    repeat (5) @(negedge clk);
    if (!trp_active) fail("droop trip not seen");
    for (int k = 0; k < 20; k++) begin
      @(negedge clk);
      if (gen_power_en[63:56] != 8'hff || gen_drive_en[63:56] != 8'hff) begin
        fail("readout channels gated while the exception is set");
      end
      if (gen_power_en[55:0] != '0 || gen_drive_en[55:0] != '0) fail("channels below 56 not gated");
    end

    // exception withdrawn during the trip
    reg_readout_except = 1'b0;
    gap = $urandom_range(1, 40);
    for (int k = 0; k < gap + 4; k++) begin
      @(negedge clk);
      if (gen_power_en != '0 || gen_drive_en != '0) begin
        fail($sformatf("power %h drive %h without the exception", gen_power_en, gen_drive_en));
      end
      if (k == gap) droop_async = 1'b0;
    end
    for (int ch = 0; ch < NUM_CH; ch++) first_rise[ch] = UNSET;
    clear_at = cyc;
    pulse_clear();
    @(negedge clk);
    if (trp_active) fail("trip did not clear");
    wait_idle(3000);

    // every wake after the clear is paced by the limiter
    count = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (first_rise[ch] != UNSET) rises.push_back(first_rise[ch]);
    end
    rises.sort();
    for (int i = 1; i < rises.size(); i++) begin
      if (rises[i] == rises[i-1]) fail($sformatf("two channels woke in cycle %0d", rises[i]));
    end
    for (int i = MAX_WAKES; i < rises.size(); i++) begin
      first = rises[i-MAX_WAKES];
      fifth = rises[i];
      if (fifth - first < SPAN) fail($sformatf("five wakes from cycle %0d to %0d", first, fifth));
    end
    for (int ch = RO_FIRST; ch < NUM_CH; ch++) begin
      if (first_rise[ch] != UNSET && first_rise[ch] > clear_at) count++;
    end
    if (count != NUM_CH - RO_FIRST)
      fail($sformatf("%0d of 8 readout channels woken again after the clear", count));
    if (first_rise[0] != UNSET) fail("channel 0 of the stopped layer woke again");
    if (lay_start[slot(kept)] == UNSET || lay_start[slot(kept)] <= clear_at) begin
      fail("readout layer did not run after the clear");
    end
    if (rises.size() > 0) begin
      $display("readout exception trip: gap %0d, %0d wakes after the clear from %0d to %0d", gap,
               rises.size(), rises[0], rises[$]);
    end
  endtask

  // a layer on the running layer's channel is admitted the given number of cycles before the
  // running layer ends, closed long before or in the cycle ahead of its admission
  task automatic case_end_admit(int offset, bit late_close);
    int first;
    int later;
    int first_slot;
    int later_slot;
    int finish;
    int grants;
    int waited;
    logic [63:0] shared;
    do_reset();
    reg_lead = 16'd16;
    repeat (2 * SPAN) @(negedge clk);
    shared = 64'h20;
    first = alloc_ptr;
    later = first + 1;
    first_slot = slot(first);
    later_slot = slot(later);
    push(shared, 60, ADMIT, 2);
    if (!late_close) push(shared, 20, ADMIT, TABLE * TABLE);
    while (alloc_ptr <= first) @(negedge clk);
    wait_start(first, 1000);
    finish = lay_start[first_slot] + 59;
    if (!late_close) begin
      if (alloc_ptr <= later) fail("stimulus: later layer not closed before the first started");
      lay_decide_at[later_slot] = finish - offset;
    end

    // the shared channel stays up and takes no wake
    grants = 0;
    waited = 0;
    forever begin
      if (late_close && cyc == finish - offset - 2) enqueue(shared, 20, ADMIT, 1);
      @(negedge clk);
      if (alloc_ptr > later && lay_end[later_slot] != UNSET) break;
      if ((gen_power_en & shared) != shared || (wak_power & shared) != shared) begin
        fail($sformatf("shared channel gated, offset %0d", offset));
      end
      if (u_wake.wak_granted) grants++;
      waited++;
      if (waited > 2000) $fatal(1, "later layer did not end within %0d cycles", waited);
    end
    wait_idle(2000);

    if (lay_end[first_slot] != finish || lay_admit_at[later_slot] != finish - offset) begin
      fail($sformatf(
           "stimulus: first layer ended at %0d, later layer admitted at %0d, offset %0d",
           lay_end[first_slot],
           lay_admit_at[later_slot],
           offset
           ));
    end
    if (lay_begin[later_slot] == UNSET || lay_begin[later_slot] > lay_admit_at[later_slot] + 1) begin
      fail($sformatf(
           "later layer admitted at %0d began its wakes at %0d",
           lay_admit_at[later_slot],
           lay_begin[later_slot]
           ));
    end
    if (grants != 0) fail($sformatf("%0d wakes granted, offset %0d", grants, offset));
    $display("end admit: offset %0d, %s close, admitted %0d, ended %0d, began %0d, started %0d",
             offset, late_close ? "late" : "early", lay_admit_at[later_slot], finish,
             lay_begin[later_slot], lay_start[later_slot]);
  endtask

  // the same collision with a long layer between the two, whose window keeps the later layer's
  // wakes from beginning, so the shared channel is gated
  task automatic case_end_admit_waiting();
    int running;
    int later;
    int finish;
    logic [63:0] shared;
    do_reset();
    reg_lead = 16'd16;
    repeat (2 * SPAN) @(negedge clk);
    shared  = 64'h20;
    running = alloc_ptr;
    later   = running + 2;
    push(shared, 60, ADMIT, 2);
    push(64'h40, 400, ADMIT, 2);
    push(shared, 20, ADMIT, TABLE * TABLE);
    wait_start(running, 1000);
    finish = lay_start[slot(running)] + 59;
    if (alloc_ptr <= later) fail("stimulus: later layer not closed before the first started");
    lay_decide_at[slot(later)] = finish;
    wait_until(finish + GATE_DELAY);
    if (!gen_power_en[6]) fail("channel 6 of the layer between not awake at the end");
    if (gen_power_en[5]) fail("shared channel kept for a layer whose window is not open");
    if (lay_begin[slot(later)] != UNSET) fail("later layer began its wakes behind the long layer");
    wait_idle(3000);
    if (lay_admit_at[slot(later)] != finish) fail("stimulus: later layer not admitted at the end");
    $display("end admit behind a long layer: admitted %0d, began %0d, started %0d", finish,
             lay_begin[slot(later)], lay_start[slot(later)]);
  endtask

  // a layer closed on a channel awake for longer than LEAD is ready right after its admission,
  // and one closed on a channel awake for less is ready LEAD cycles after that channel woke
  task automatic case_awake_close();
    int first;
    int later;
    int later_slot;
    int finish;
    int woke;
    int ready;
    logic [63:0] shared;
    do_reset();
    reg_lead = 16'd200;
    repeat (2 * SPAN) @(negedge clk);
    shared = 64'h80;
    first = alloc_ptr;
    later = first + 1;
    later_slot = slot(later);
    push(shared, 400, ADMIT, 2);
    while (alloc_ptr <= first) @(negedge clk);
    wait_start(first, 1000);
    finish = lay_start[slot(first)] + 399;
    wait_until(finish - 72);
    push(shared, 30, ADMIT, TABLE * TABLE);
    while (alloc_ptr <= later) @(negedge clk);
    lay_decide_at[later_slot] = finish - 37;
    wait_idle(3000);

    ready = lay_ready_at[later_slot];
    if (lay_admit_at[later_slot] != finish - 37) fail("stimulus: later layer admitted late");
    if (ready != lay_admit_at[later_slot] + ADMIT_READY) begin
      fail($sformatf("awake layer admitted at %0d ready at %0d", lay_admit_at[later_slot], ready));
    end
    if (lay_start[later_slot] != finish + 1) begin
      fail($sformatf(
           "awake layer started at %0d, the layer ahead ended at %0d", lay_start[later_slot], finish
           ));
    end
    $display("awake close: admitted %0d, ready %0d, started %0d, layer ahead ended %0d",
             lay_admit_at[later_slot], ready, lay_start[later_slot], finish);

    // the later layer takes a longer LEAD than the channel has been awake at its close
    first = alloc_ptr;
    later = first + 1;
    later_slot = slot(later);
    push(shared, 100, ADMIT, 2);
    while (alloc_ptr <= first) @(negedge clk);
    wait_start(first, 1000);
    woke = awake_since[7];
    if (woke == ASLEEP) fail("stimulus: channel 7 asleep under a running layer");
    reg_lead = 16'd400;
    push(shared, 20, ADMIT, 2);
    wait_idle(3000);
    reg_lead = 16'd200;

    ready = lay_ready_at[later_slot];
    if (ready != woke + 400 + 1) begin
      fail($sformatf("layer with LEAD 400 on a channel awake from %0d ready at %0d", woke, ready));
    end
    $display("awake close: channel woke %0d, ready %0d with LEAD 400, started %0d", woke, ready,
             lay_start[later_slot]);
  endtask

  // random traffic
  task automatic random_push();
    int pick;
    int count;
    int plan;
    int len;
    logic [63:0] mask;
    int sizes[13] = '{0, 1, 1, 2, 3, 4, 6, 8, 12, 16, 24, 32, 64};
    pick  = $urandom_range(0, 99);
    plan  = (pick < 85) ? ADMIT : (pick < 95) ? DISCARD : DROP;
    count = sizes[$urandom_range(0, 12)];
    mask  = '0;
    while ($countones(mask) < count) mask[$urandom_range(0, NUM_CH-1)] = 1'b1;
    pick = $urandom_range(0, 99);
    if (pick < 10) len = $urandom_range(1, 8);
    else if (pick < 90) len = $urandom_range(10, 300);
    else len = $urandom_range(500, 3000);
    push(mask, len, plan, $urandom_range(1, 40));
  endtask

  task automatic run_random(int layers);
    int pushed;
    int phase;
    int source;
    int deadline;
    int stage;
    int choice;
    pushed = 0;
    phase = 0;
    source = 0;
    deadline = 0;
    stage = 0;
    do_reset();
    reg_lead = 16'd64;
    reg_therm_limit = {NUM_STAGES{16'd40000}};
    while (pushed < layers) begin
      @(negedge clk);
      therm_valid = 1'b0;
      reg_trip_clear = 1'b0;

      if (pend_wr - pend_rd < 2 && $urandom_range(0, 5) == 0) begin
        random_push();
        pushed++;
      end

      if (queue_idle() && $urandom_range(0, 40) == 0) begin
        choice = $urandom_range(0, 5);
        case (choice)
          0: reg_lead = 16'd0;
          1: reg_lead = 16'd1;
          2: reg_lead = 16'd9;
          3: reg_lead = 16'd64;
          4: reg_lead = 16'd200;
          default: reg_lead = 16'($urandom_range(2, 400));
        endcase
      end

      if ($urandom_range(0, 5999) == 0) flush_req = 1'b1;

      if ($urandom_range(0, 29999) == 0) begin
        do_reset();
        reg_therm_limit = {NUM_STAGES{16'd40000}};
        phase = 0;
        continue;
      end

      if (!therm_valid && $urandom_range(0, 50) == 0) begin
        therm_valid = 1'b1;
        therm_stage = 2'($urandom_range(0, 3));
        therm_code  = 16'($urandom_range(0, 39999));
      end

      case (phase)
        0: begin
          if ($urandom_range(0, 2499) == 0) begin
            source = $urandom_range(0, 2);
            abort_on_trip = ($urandom_range(0, 1) == 1);
            reg_readout_except = ($urandom_range(0, 3) == 0);
            if (source == 0) droop_async = 1'b1;
            else if (source == 1) overcurrent_async = 1'b1;
            else begin
              stage = $urandom_range(0, 3);
              therm_valid = 1'b1;
              therm_stage = 2'(stage);
              therm_code = 16'($urandom_range(40000, 65535));
            end
            deadline = cyc + $urandom_range(2, 150);
            phase = 1;
          end
        end
        1: begin
          if ($urandom_range(0, 60) == 0) reg_trip_clear = 1'b1;
          if (cyc >= deadline) begin
            droop_async = 1'b0;
            overcurrent_async = 1'b0;
            if (source == 2) begin
              therm_valid = 1'b1;
              therm_stage = 2'(stage);
              therm_code  = 16'($urandom_range(0, 39999));
            end
            deadline = cyc + $urandom_range(3, 100);
            phase = 2;
          end
        end
        default: begin
          if (cyc >= deadline) begin
            reg_trip_clear = 1'b1;
            if (!trp_active) phase = 0;
          end
        end
      endcase
    end

    @(negedge clk);
    therm_valid = 1'b0;
    droop_async = 1'b0;
    overcurrent_async = 1'b0;
    for (int st = 0; st < NUM_STAGES; st++) therm_sample(st, 0);
    repeat (4) @(negedge clk);
    pulse_clear();
    wait_idle(200000);
  endtask

  initial begin
    #(PERIOD * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: simulation ran past %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    int seed;
    string test;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "directed";
    void'($urandom(seed));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      awake_since[ch] = ASLEEP;
      first_rise[ch]  = UNSET;
    end
    int_close_valid = 1'b0;
    int_close_desc = '0;
    int_close_mask = '0;
    int_close_length = '0;
    int_close_discard = 1'b0;
    adm_admit = '0;
    adm_discard = '0;
    pb_start_valid = 1'b0;
    pb_start_desc = '0;
    pb_end_valid = 1'b0;
    pb_end_desc = '0;
    pb_free_valid = 1'b0;
    pb_free_desc = '0;
    pb_running = 1'b0;
    pb_run_desc = '0;
    pb_remain = '0;
    pb_head_desc = '0;
    reg_lead = 16'd64;
    set_defaults();

    if (test == "random") begin
      run_random(3000);
    end else if (test == "idle_plan") begin
      case_idle_plan();
    end else if (test == "queued_wakes") begin
      case_queued_wakes();
    end else if (test == "ahead_waiting") begin
      case_ahead_waiting();
    end else if (test == "lead_commit") begin
      case_lead_commit();
    end else if (test == "readout_except_trip") begin
      case_readout_except_trip();
    end else if (test == "awake_close") begin
      case_awake_close();
    end else if (test == "end_admit") begin
      for (int offset = 0; offset <= 3; offset++) begin
        case_end_admit(offset, 1'b0);
        case_end_admit(offset, 1'b1);
      end
      case_end_admit_waiting();
    end else begin
      case_back_to_back();
      case_long_then_short();
      case_gating_at_end();
      case_all_channels();
      case_trip_in_burst();
      case_clear_while_active();
      case_therm_hold();
      case_readout_except();
      case_async_latency();
      case_reset_after_wakes();
    end

    $display(
        "%s seed %0d: %0d cycles, %0d layers, %0d starts (%0d back to back), %0d wakes, %0d trips",
        test, seed, cyc, alloc_ptr, count_starts, count_chained, count_wakes, count_trips);
    if (worst_charge_margin != ASLEEP && worst_start_margin != ASLEEP) begin
      $display("tightest margins: %0d cycles of a bias estimate, %0d cycles of a wake window",
               worst_charge_margin, worst_start_margin);
    end
    if (count_charged == 0 && count_wakes > 0) fail("no powered cycle was charged");
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
