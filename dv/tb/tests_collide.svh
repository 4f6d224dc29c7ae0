// collision monitor

typedef enum int {
  HIT_COUNTER_WRITE,
  HIT_COUNTER_WRITE_LATE,
  HIT_IRQ_CLEAR,
  HIT_IRQ_CLEAR_LATE,
  HIT_COMMIT_EVAL,
  HIT_COMMIT_LAYER,
  HIT_SHADOW_PENDING,
  HIT_ABORT_ADMIT,
  HIT_ABORT_RECORD,
  HIT_TRIP_CLEAR,
  HIT_LOG_PUSH_POP,
  HIT_LOG_SEVERAL,
  HIT_FLUSH_TRIP_ABORT,
  HIT_THREE_ABORTS,
  HIT_DISCARD_DECISION,
  HIT_FORMAT_ABORT,
  HIT_TRIP_START,
  HIT_TRIP_END,
  HIT_BEAT_FLUSH,
  HIT_TRIP_WAKE,
  HIT_ROWS
} collide_row_t;

longint collide_hits[HIT_ROWS];
longint collide_end_admit_offset[int];
bit     collide_report = 1'b0;

initial begin
  foreach (collide_hits[i]) collide_hits[i] = 0;
  collide_report = $test$plusargs("COLLIDE_REPORT");
end

function automatic bit collide_is_counter(input logic [11:0] addr);
  return addr >= ADDR_CNT_ADMITTED && addr <= ADDR_CNT_TRIP;
endfunction

// counter events by address, in the cycle their unit reports them
function automatic bit collide_counter_event(input logic [11:0] addr);
  case (addr)
    ADDR_CNT_ADMITTED:
    return `MPC_RTL.u_admission.u_sva.adm_log_valid === 1'b1 && `MPC_RTL.u_admission.u_sva.adm_log_kind == LOG_KIND_ADMIT;
    ADDR_CNT_ABORTED:
    return `MPC_RTL.u_admission.u_sva.adm_abort_evt === 1'b1 || `MPC_RTL.u_regs.u_sva.reg_flush === 1'b1;
    ADDR_CNT_UNDERRUN: return `MPC_RTL.u_playback.u_sva.pb_underrun_evt === 1'b1;
    ADDR_CNT_FORMAT: return `MPC_RTL.u_intake.u_sva.int_format_evt === 1'b1;
    ADDR_CNT_TRIP: return `MPC_RTL.u_trip.u_sva.trp_set === 1'b1;
    default: return 1'b0;
  endcase
endfunction

logic [7:0] collide_irq_prev = '0;
bit         collide_counter_write_prev = 1'b0;
logic [11:0] collide_counter_addr_prev = '0;
logic [7:0] collide_irq_clear_prev = '0;
longint     collide_end_cycles[$];
logic [7:0] collide_admit_prev = '0;
bit         collide_in_layer = 1'b0;

// A flush or trip abort of the layer under evaluation in its decision cycle cancels the decision
// and hides its outcome. A cancelled evaluation is taken as a budget abort only when it must
// fail at DEFER_MAX: its own E plus the estimate it charges is over a budget and its deferrals
// have reached DEFER_MAX.
// The charge rule is read in the evaluation's first cycle, from the previous descriptor in the
// ring. The cycles left of that layer are kept and compared with the reach once the record is
// in, because the record can show a cycle after the evaluation starts.
localparam longint COLLIDE_NOT_STARTED = 64'h7FFF_FFFF;

logic [NUM_STAGES*E_W-1:0] collide_pulse[8];
logic [NUM_STAGES*E_W-1:0] collide_full[8];
logic [NUM_STAGES*E_W-1:0] collide_kept[8];
int             collide_reach[8];
bit             collide_started[8];
longint         collide_prev_left[8];
int             collide_deferrals[8];
logic [DEFER_W-1:0] collide_defer_max_shadow = RESET_DEFER_MAX;
logic [DEFER_W-1:0] collide_defer_max = RESET_DEFER_MAX;
int             collide_kept_charges = 0;
int             collide_charge_mismatches = 0;
int             collide_cancels = 0;
int             collide_cancels_kept = 0;
int             collide_budget_cancels = 0;

initial foreach (collide_prev_left[d]) collide_prev_left[d] = -1;

function automatic bit collide_charges_kept(input int desc);
  return collide_prev_left[desc] >= longint'(collide_reach[desc]);
endfunction

function automatic logic [NUM_STAGES*E_W-1:0] collide_charge(input int desc);
  return collide_charges_kept(desc) ? collide_kept[desc] : collide_full[desc];
endfunction

function automatic bit collide_must_abort(input int desc);
  logic [NUM_STAGES*E_W-1:0] charge;
  bit over;
  charge = collide_charge(desc);
  over = 1'b0;
  for (int s = 0; s < NUM_STAGES; s++)
    if ({1'b0, collide_pulse[desc][E_W*s+:E_W]} + {1'b0, charge[E_W*s+:E_W]} >
        {1'b0, `MPC_RTL.u_admission.u_sva.reg_budget[E_W*s+:E_W]})
      over = 1'b1;
  return over && collide_deferrals[desc] >= int'(collide_defer_max);
endfunction

always @(posedge clk) begin
  if (in_reset) begin
    collide_defer_max_shadow = RESET_DEFER_MAX;
    collide_defer_max = RESET_DEFER_MAX;
    foreach (collide_started[d]) collide_started[d] = 1'b0;
    foreach (collide_prev_left[d]) collide_prev_left[d] = -1;
  end else begin
    logic [7:0] evaluated;
    logic [7:0] discarded;
    evaluated = `MPC_RTL.u_admission.u_sva.adm_wait_q;
    discarded = `MPC_RTL.u_admission.u_sva.adm_discard_now;
    if (`MPC_RTL.u_admission.u_sva.adm_dec_req === 1'b1 && `MPC_RTL.u_admission.u_sva.adm_admit_any !== 1'b1 &&
        (evaluated & discarded) == '0)
      for (int d = 0; d < 8; d++) if (evaluated[d] === 1'b1) collide_deferrals[d]++;

    // records
    if (u_dut.est_rec_valid === 1'b1) begin
      int d;
      d = int'(u_dut.est_rec_desc);
      collide_deferrals[d] = 0;
      collide_started[d] = 1'b0;
      collide_pulse[d] = u_dut.est_rec_pulse;
      collide_full[d] = u_dut.est_rec_bias;
      collide_kept[d] = u_dut.est_rec_kept;
      collide_reach[d] = int'(u_dut.est_rec_reach);
    end
    if (u_dut.pb_start_valid === 1'b1) collide_started[int'(u_dut.pb_start_desc)] = 1'b1;

    // charge rule in the first cycle
    if (`MPC_RTL.u_admission.u_sva.adm_eval_start === 1'b1) begin
      int d;
      int p;
      d = int'(`MPC_RTL.u_admission.u_sva.adm_head_q);
      p = (d + 7) % 8;
      if (u_dut.adm_admit[p] !== 1'b1 || u_dut.adm_discard[p] === 1'b1) collide_prev_left[d] = -1;
      else if (`MPC_RTL.u_playback.u_sva.pb_running === 1'b1 && int'(`MPC_RTL.u_playback.u_sva.pb_run_desc) == p)
        collide_prev_left[d] = longint'(`MPC_RTL.u_playback.u_sva.pb_remain) + 1;
      else if (collide_started[p]) collide_prev_left[d] = -1;
      else collide_prev_left[d] = COLLIDE_NOT_STARTED;
    end

    // a completed evaluation shows its charge
    if (u_dut.adm_charge_valid === 1'b1) begin
      int d;
      d = int'(u_dut.adm_charge_desc);
      if (u_dut.adm_charge_bias !== collide_charge(d)) begin
        collide_charge_mismatches++;
        fail($sformatf("descriptor %0d charged 0x%h, the rule in the first cycle of its evaluation gives %s 0x%h",
                       d, u_dut.adm_charge_bias, collide_charges_kept(d) ? "GK" : "G", collide_charge(d)));
      end
      if (collide_charges_kept(d)) collide_kept_charges++;
    end

    if (`MPC_RTL.u_admission.u_sva.adm_commit_go === 1'b1) collide_defer_max = collide_defer_max_shadow;
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 && pslverr !== 1'b1 &&
        {paddr[11:2], 2'b00} == ADDR_DEFER_MAX && pstrb[0])
      collide_defer_max_shadow = pwdata[DEFER_W-1:0];
  end
end

always @(posedge clk) begin
  if (!in_reset) begin
    bit apb_write;
    bit trip_set;
    bit flush;
    bit trip_abort;
    bit budget_abort;
    bit budget_cancelled;
    logic [7:0] evaluated_discard;
    logic [11:0] word_addr;
    logic [7:0] irq_set;
    int log_sources;

    apb_write = psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1;
    word_addr = {paddr[11:2], 2'b00};
    trip_set = `MPC_RTL.u_trip.u_sva.trp_set === 1'b1;
    flush = `MPC_RTL.u_regs.u_sva.reg_flush === 1'b1;
    trip_abort = `MPC_RTL.u_admission.u_sva.adm_trip_abort === 1'b1;
    evaluated_discard = `MPC_RTL.u_admission.u_sva.adm_wait_q & `MPC_RTL.u_admission.u_sva.adm_discard_now;
    budget_abort = `MPC_RTL.u_admission.u_sva.adm_dec_req === 1'b1 && `MPC_RTL.u_admission.u_sva.adm_admit_any !== 1'b1 &&
        evaluated_discard != '0;
    budget_cancelled = 1'b0;
    if ((flush || trip_abort) && `MPC_RTL.u_admission.u_sva.adm_eval_s4 === 1'b1 &&
        `MPC_RTL.u_admission.u_sva.adm_dec_req !== 1'b1)
      for (int d = 0; d < 8; d++) begin
        if (evaluated_discard[d] !== 1'b1) continue;
        collide_cancels++;
        if (collide_charges_kept(d) && collide_kept[d] != collide_full[d]) collide_cancels_kept++;
        if (collide_must_abort(d)) begin
          budget_cancelled = 1'b1;
          collide_budget_cancels++;
        end
      end
    budget_abort = budget_abort || budget_cancelled;

    // counter write against its increment, in the event cycle and the one after
    if (apb_write && collide_is_counter(word_addr) && collide_counter_event(word_addr))
      collide_hits[HIT_COUNTER_WRITE]++;
    if (collide_counter_write_prev && collide_counter_event(collide_counter_addr_prev))
      collide_hits[HIT_COUNTER_WRITE_LATE]++;
    collide_counter_write_prev = apb_write && collide_is_counter(word_addr);
    collide_counter_addr_prev = word_addr;

    // a write-one-to-clear meeting a hardware set of the same bit
    irq_set = `MPC_RTL.u_regs.u_sva.reg_irq_status_q & ~collide_irq_prev;
    if (apb_write && word_addr == ADDR_IRQ_STATUS && pstrb[0]) begin
      logic [7:0] events;
      events = '0;
      events[IRQ_TRIP] = trip_set;
      events[IRQ_FORMAT] = `MPC_RTL.u_intake.u_sva.int_format_evt === 1'b1;
      events[IRQ_UNDERRUN] = `MPC_RTL.u_playback.u_sva.pb_underrun_evt === 1'b1;
      events[IRQ_ABORT] = `MPC_RTL.u_admission.u_sva.adm_abort_evt === 1'b1 || flush;
      if ((pwdata[7:0] & events) != '0) collide_hits[HIT_IRQ_CLEAR]++;
    end
    if ((collide_irq_clear_prev & irq_set) != '0) collide_hits[HIT_IRQ_CLEAR_LATE]++;
    collide_irq_clear_prev = (apb_write && word_addr == ADDR_IRQ_STATUS && pstrb[0]) ? pwdata[7:0] : '0;
    collide_irq_prev = `MPC_RTL.u_regs.u_sva.reg_irq_status_q;

    // commit against an evaluation and against a layer arriving
    if (`MPC_RTL.u_admission.u_sva.reg_dec_commit_req === 1'b1 &&
        (`MPC_RTL.u_admission.u_sva.adm_eval_s1 === 1'b1 || `MPC_RTL.u_admission.u_sva.adm_eval_s2 === 1'b1 ||
         `MPC_RTL.u_admission.u_sva.adm_eval_s3 === 1'b1 || `MPC_RTL.u_admission.u_sva.adm_eval_s4 === 1'b1))
      collide_hits[HIT_COMMIT_EVAL]++;
    if (apb_write && word_addr == ADDR_CTRL && pstrb[0] && pwdata[CTRL_COMMIT] && collide_in_layer)
      collide_hits[HIT_COMMIT_LAYER]++;
    if (apb_write && pslverr === 1'b1 && word_addr != ADDR_CTRL) collide_hits[HIT_SHADOW_PENDING]++;
    if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) begin
      if (s_axis_tdata[63:62] == 2'd1) collide_in_layer = !s_axis_tlast;
      else if (s_axis_tlast === 1'b1 || s_axis_tdata[63:62] == 2'd2) collide_in_layer = 1'b0;
    end

    // abort against an admit and against a layer completing
    if (`MPC_RTL.u_admission.u_sva.adm_abort_evt === 1'b1 && `MPC_RTL.u_admission.u_sva.adm_admit_any === 1'b1)
      collide_hits[HIT_ABORT_ADMIT]++;
    if (`MPC_RTL.u_admission.u_sva.adm_abort_evt === 1'b1 && u_dut.est_rec_valid === 1'b1)
      collide_hits[HIT_ABORT_RECORD]++;

    if (trip_set && `MPC_RTL.u_trip.u_sva.reg_trip_clear === 1'b1) collide_hits[HIT_TRIP_CLEAR]++;
    log_sources = int'(trip_set) + int'(`MPC_RTL.u_admission.u_sva.adm_log_valid === 1'b1) +
                  int'(`MPC_RTL.u_intake.u_sva.int_log_valid === 1'b1);
    if (log_sources > 0 && `MPC_RTL.u_regs.u_sva.reg_log_pop === 1'b1) collide_hits[HIT_LOG_PUSH_POP]++;
    if (log_sources > 1) collide_hits[HIT_LOG_SEVERAL]++;

    // flush, trip abort and budget abort
    if (flush && trip_abort) collide_hits[HIT_FLUSH_TRIP_ABORT]++;
    if (flush && trip_abort && budget_abort) collide_hits[HIT_THREE_ABORTS]++;
    if ((flush || trip_abort) && (budget_cancelled || (`MPC_RTL.u_admission.u_sva.own_add_apply === 1'b1 &&
                                                       `MPC_RTL.u_admission.u_sva.adm_admit_any !== 1'b1)))
      collide_hits[HIT_DISCARD_DECISION]++;
    if (`MPC_RTL.u_intake.u_sva.int_format_evt === 1'b1 && `MPC_RTL.u_admission.u_sva.adm_abort_valid === 1'b1)
      collide_hits[HIT_FORMAT_ABORT]++;

    // trip against a start, an end and a wake grant
    if (trip_set && u_dut.pb_start_valid === 1'b1) collide_hits[HIT_TRIP_START]++;
    if (trip_set && u_dut.pb_end_valid === 1'b1 && `MPC_RTL.u_playback.u_sva.pb_remain == '0)
      collide_hits[HIT_TRIP_END]++;
    if (trip_set && `MPC_RTL.u_wake.u_sva.wak_grant !== '0) collide_hits[HIT_TRIP_WAKE]++;
    if (flush && s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) collide_hits[HIT_BEAT_FLUSH]++;

    // admit bits rising from three cycles before an end to one after it
    if (u_dut.pb_end_valid === 1'b1) collide_end_cycles.push_back(cycle);
    while (collide_end_cycles.size() > 0 && collide_end_cycles[0] < cycle - 1)
      void'(collide_end_cycles.pop_front());
    for (int d = 0; d < 8; d++) begin
      if (u_dut.adm_admit[d] === 1'b1 && collide_admit_prev[d] !== 1'b1) begin
        foreach (collide_end_cycles[e]) begin
          int offset;
          offset = int'(cycle - collide_end_cycles[e]);
          if (offset <= 1) collide_end_admit_offset[offset]++;
        end
      end
    end
  end
  collide_admit_prev = u_dut.adm_admit;
end

// admit bits that rise up to three cycles before an end are matched once the end shows
always @(posedge clk) begin
  if (!in_reset && u_dut.pb_end_valid === 1'b1) begin
    foreach (decisions_seen[i]) begin
      if (decisions_seen[i].admit && decisions_seen[i].cycle >= cycle - 3 &&
          decisions_seen[i].cycle < cycle && decisions_seen[i].desc != int'(u_dut.pb_end_desc))
        collide_end_admit_offset[int'(decisions_seen[i].cycle - cycle)]++;
    end
  end
end

final begin
  if (collide_report) begin
    collide_row_t row;
    string text;
    for (int i = 0; i < HIT_ROWS; i++) begin
      row = collide_row_t'(i);
      $display("collision %s %0d", row.name(), collide_hits[i]);
    end
    text = "";
    foreach (collide_end_admit_offset[o]) text = {text, $sformatf(" %0d:%0d", o, collide_end_admit_offset[o])};
    $display("collision end against admit bit, offset:count%s", text);
    $display("collision charges on GK %0d, cancelled evaluations %0d (%0d on a GK below G), judged budget aborts %0d",
             collide_kept_charges, collide_cancels, collide_cancels_kept, collide_budget_cancels);
  end
end

// shared timing helpers

bit     collide_hit[int];
longint collide_power_falls[64][$];
longint collide_power_rises[64][$];
logic [63:0] collide_power_prev = '0;

always @(posedge clk) begin
  if (!in_reset) begin
    for (int c = 0; c < 64; c++) begin
      if (collide_power_prev[c] === 1'b1 && gen_power_en[c] !== 1'b1) collide_power_falls[c].push_back(cycle);
      if (collide_power_prev[c] !== 1'b1 && gen_power_en[c] === 1'b1) collide_power_rises[c].push_back(cycle);
    end
  end
  collide_power_prev = gen_power_en;
end

longint collide_trip_sets[$];

always @(posedge clk) if (!in_reset && `MPC_RTL.u_trip.u_sva.trp_set === 1'b1) collide_trip_sets.push_back(cycle);

function automatic int collide_count(input longint items[$], input longint first, input longint last);
  int count;
  count = 0;
  foreach (items[i]) if (items[i] >= first && items[i] <= last) count++;
  return count;
endfunction

task automatic wait_until_cycle(input longint target);
  while (cycle < target) @(posedge clk);
endtask

// raises droop in time for the flops to see it; the first cycle with drive removed is returned
task automatic droop_from(input longint launch, output longint fall);
  longint seen;
  if (cycle >= launch) fail($sformatf("droop launch in cycle %0d already passed", launch));
  wait_until_cycle(launch);
  u_supply.assert_flag(0, seen);
  while (gen_drive_en[0] === 1'b1 && cycle - seen < 20) @(posedge clk);
  fall = cycle;
endtask

task automatic droop_release(output longint cleared);
  logic [31:0] status;
  u_supply.deassert_flag(0);
  wait_cycles(4);
  reg_write(ADDR_TRIP_CTRL, 32'h107);
  reg_read(ADDR_TRIP_STATUS, status);
  if (status[TRIP_STATUS_TRIPPED]) fail("trip not cleared");
  cleared = cycle;
endtask

function automatic longint last_start_of(input int count);
  return starts_seen.size() >= count ? starts_seen[count-1].cycle : -1;
endfunction

// trip in the last cycle of a layer and at T of a one-cycle layer

typedef struct {
  logic [15:0] shot;
  logic [15:0] tag;
} trip_victim_t;

trip_victim_t trip_victims[$];

// ends in the last three cycles on four channels, so a stop shows on the lanes
task automatic push_tail_layer(input int tag, input int length);
  u_src.push(beat_layer(tag, length), 1'b0);
  u_src.push(beat_pulse(4, 1, 16'h1000, 4, 0), 1'b0);
  u_src.push(beat_pulse(5, 2, 16'h1100, 4, 8), 1'b0);
  u_src.push(beat_pulse(4, 3, 16'h1200, 1, length - 3), 1'b0);
  u_src.push(beat_pulse(5, 4, 16'h1300, 1, length - 2), 1'b0);
  u_src.push(beat_pulse(6, 5, 16'h1400, 1, length - 1), 1'b0);
  u_src.push(beat_pulse(7, 6, 16'h1500, 1, length - 1), 1'b1);
endtask

// a layer whose last beat is sent later, so it has no decision
task automatic push_waiting_layer(input int tag, output logic [63:0] last_beat);
  u_src.push(beat_layer(tag, 20), 1'b0);
  u_src.push(beat_pulse(4, 7, 16'h0800, 2, 0), 1'b0);
  u_src.push(beat_pulse(5, 7, 16'h0800, 2, 4), 1'b0);
  last_beat = beat_pulse(6, 7, 16'h0800, 2, 10);
endtask

task automatic test_collide_trip_end();
  localparam int LENGTH = 24;
  longint fall;
  longint cleared;
  longint delay;
  logic [31:0] underrun_before;
  logic [31:0] aborted_before;
  logic [31:0] counter;
  int shot;
  clean_start();
  start_log_drain(8);
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  trip_victims.delete();
  collide_hit.delete();

  // flag to drive fall, measured on the idle block
  wait_cycles(40);
  begin
    longint launch;
    launch = cycle + 4;
    droop_from(launch, fall);
    delay = fall - launch;
    droop_release(cleared);
  end
  $display("droop launch to drive fall: %0d cycles", delay);

  shot = 10;
  for (int one_cycle = 0; one_cycle < 2; one_cycle++) begin
    for (int offset = -1; offset <= 1; offset++) begin
      logic [63:0] last_beat;
      longint start;
      longint end_cycle;
      longint target;
      longint set_cycle;
      int starts_before;
      int ends_before;
      int expect_underrun;
      bit expect_abort;
      trip_victim_t victim;

      wait_cycles(200);
      reg_read(ADDR_CNT_UNDERRUN, underrun_before);
      reg_read(ADDR_CNT_ABORTED, aborted_before);
      starts_before = starts_seen.size();
      ends_before = ends_seen.size();

      push_shot(shot);
      push_tail_layer(shot, LENGTH);
      if (one_cycle) begin
        push_shot(shot + 1);
        u_src.push(beat_layer(shot + 1, 1), 1'b0);
        u_src.push(beat_pulse(4, 9, 16'h0400, 1, 0), 1'b1);
      end
      push_shot(shot + 2);
      push_waiting_layer(shot + 2, last_beat);
      wait_for_starts(starts_before + 1);
      start = starts_seen[starts_before].cycle;
      end_cycle = start + LENGTH - 1;

      // the one-cycle layer runs back to back, so its T is the long layer's end plus one
      target = one_cycle ? end_cycle + 1 + offset : end_cycle + offset;
      droop_from(target + 1 - delay, fall);
      set_cycle = fall - 1;
      if (collide_count(collide_trip_sets, set_cycle, set_cycle) != 1)
        fail($sformatf("drive fell in cycle %0d without the trip state set the cycle before", fall));
      wait_cycles(8);
      reg_read(ADDR_CNT_UNDERRUN, counter);

      // what the trip met
      if (one_cycle && offset == 0) begin
        victim = '{16'(shot + 1), 16'(shot + 1)};
        expect_abort = 1'b1;
      end else if (offset == 1) begin
        victim = '{16'd0, 16'd0};
        expect_abort = 1'b0;
      end else begin
        victim = '{16'(shot), 16'(shot)};
        expect_abort = 1'b1;
      end
      expect_underrun = offset == 1 ? 1 : 0;
      check_value($sformatf("%s, trip at %0d: UNDERRUN rise", one_cycle ? "one-cycle layer" : "last cycle",
                            offset), counter - underrun_before, expect_underrun);
      reg_read(ADDR_CNT_ABORTED, counter);
      check_value($sformatf("%s, trip at %0d: ABORTED rise", one_cycle ? "one-cycle layer" : "last cycle",
                            offset), counter - aborted_before, expect_abort);
      if (expect_abort) trip_victims.push_back(victim);

      // the stopped layer ends in the trip cycle, and nothing leaves the lanes after it
      if (expect_abort) begin
        bit ended;
        ended = 1'b0;
        for (int i = ends_before; i < ends_seen.size(); i++)
          if (ends_seen[i].cycle == set_cycle) ended = 1'b1;
        if (!ended) fail($sformatf("no layer end in the trip cycle %0d", set_cycle));
      end
      if (one_cycle && offset == -1 && starts_seen.size() > starts_before + 1)
        fail($sformatf("one-cycle layer started in cycle %0d during the trip", starts_seen[starts_before+1].cycle));

      droop_release(cleared);
      foreach (u_gen.issues[i])
        if (u_gen.issues[i].cycle > set_cycle && u_gen.issues[i].cycle <= cleared)
          fail($sformatf("pulse in cycle %0d lane %0d after the trip in cycle %0d", u_gen.issues[i].cycle,
                         u_gen.issues[i].lane, set_cycle));

      // the one-cycle layer must have run back to back for its offset to count
      if (one_cycle && offset >= 0) begin
        if (starts_seen.size() < starts_before + 2 || starts_seen[starts_before+1].cycle != end_cycle + 1)
          fail("one-cycle layer did not start right after the long layer");
        else if (set_cycle - starts_seen[starts_before+1].cycle == offset)
          collide_hit[10 + offset] = 1'b1;
      end else if (one_cycle) begin
        if (set_cycle - end_cycle - 1 == offset) collide_hit[10 + offset] = 1'b1;
      end else if (set_cycle - end_cycle == offset) begin
        collide_hit[offset] = 1'b1;
      end
      $display("%s: trip set in cycle %0d, %0d after %s, pulses in that cycle %0d",
               one_cycle ? "one-cycle layer" : "long layer", set_cycle,
               one_cycle ? set_cycle - end_cycle - 1 : set_cycle - end_cycle,
               one_cycle ? "its T" : "its last cycle", collide_count_issues(set_cycle));

      u_src.push(last_beat, 1'b1);
      wait_idle();
      shot += 3;
    end
  end

  finish_path();

  // one trip abort entry for each stopped layer, and none for a trip after the end
  begin
    int entries;
    entries = 0;
    foreach (log_entries[i]) begin
      if (entry_kind(log_entries[i]) == LOG_KIND_ABORT && entry_cause(log_entries[i]) == CAUSE_TRIP) begin
        bit known;
        known = 1'b0;
        foreach (trip_victims[v])
          if (entry_shot(log_entries[i]) == trip_victims[v].shot && entry_tag(log_entries[i]) == trip_victims[v].tag)
            known = 1'b1;
        if (!known) fail($sformatf("trip abort entry of shot %0d tag %0d", entry_shot(log_entries[i]),
                                   entry_tag(log_entries[i])));
        entries++;
      end
    end
    if (log_present) check_value("trip abort entries", entries, trip_victims.size());
  end

  for (int k = 0; k < 2; k++) begin
    for (int offset = -1; offset <= 1; offset++) begin
      if (!collide_hit.exists(10 * k + offset))
        fail($sformatf("trip at %s %0d never hit", k ? "T of the one-cycle layer" : "last cycle", offset));
      else $display("hit: trip at %s %0d", k ? "T of the one-cycle layer" : "last cycle", offset);
    end
  end
endtask

function automatic int collide_count_issues(input longint at);
  int count;
  count = 0;
  foreach (u_gen.issues[i]) if (u_gen.issues[i].cycle == at) count++;
  return count;
endfunction

// a layer end against the admit of a later layer on the same generators

int     end_admit_tags[$];
longint end_admit_ends[$];

function automatic longint collide_first(input longint items[$], input longint after);
  foreach (items[i]) if (items[i] >= after) return items[i];
  return after - 1000;
endfunction

task automatic test_collide_end_admit();
  localparam int LENGTH = 120;
  int latency;
  int tag;
  clean_start();
  start_log_drain(16);
  collide_hit.delete();
  latency = 24;
  tag = 1;
  for (int target = -4; target <= 2; target++) begin
    for (int attempt = 0; attempt < 4 && !collide_hit.exists(target); attempt++) begin
      longint start;
      longint end_cycle;
      longint push_cycle;
      longint admit;
      longint later_end;
      int starts_before;
      int decisions_before;
      int offset;

      starts_before = starts_seen.size();
      push_shot(tag);
      u_src.push(beat_layer(tag, LENGTH), 1'b0);
      u_src.push(beat_pulse(10, 1, 16'h2000, 2, 0), 1'b0);
      u_src.push(beat_pulse(11, 1, 16'h2000, 2, 0), 1'b0);
      u_src.push(beat_pulse(12, 1, 16'h2000, 2, 0), 1'b0);
      u_src.push(beat_pulse(10, 2, 16'h2000, 4, 60), 1'b0);
      u_src.push(beat_pulse(11, 3, 16'h2000, 10, 110), 1'b0);
      u_src.push(beat_pulse(12, 4, 16'h2000, 4, 116), 1'b1);
      u_src.push(beat_layer(tag + 1, 16), 1'b0);
      u_src.push(beat_pulse(10, 5, 16'h2000, 2, 0), 1'b0);
      wait_for_starts(starts_before + 1);
      wait_stream_drained();
      start = starts_seen[starts_before].cycle;
      end_cycle = start + LENGTH - 1;

      // the held beat sets when the later layer is admitted
      push_cycle = end_cycle + target - latency;
      decisions_before = decisions_seen.size();
      wait_until_cycle(push_cycle);
      u_src.push(beat_pulse(11, 6, 16'h2000, 2, 4), 1'b1);
      wait_for_starts(starts_before + 2);
      wait_for_ends(starts_before + 2);
      later_end = ends_seen[starts_before+1].cycle;
      admit = -1;
      for (int i = decisions_before; i < decisions_seen.size(); i++)
        if (decisions_seen[i].admit && admit < 0) admit = decisions_seen[i].cycle;
      if (admit < 0) begin
        fail($sformatf("layer %0d never admitted", tag + 1));
        break;
      end
      offset = int'(admit - end_cycle);
      latency += offset - target;

      // Wakes begin at the earliest in the cycle in which the admit bit rises, so an admit bit up
      // to the end cycle keeps the shared generators powered and the other one is gated. A later
      // bit may gate them and wake them again.
      if (offset > 0) begin
        $display("admit bit %0d cycles from the end, after the end: generator 10 falls at %0d",
                 offset, collide_first(collide_power_falls[10], end_cycle - 4) - end_cycle);
        collide_hit[offset] = 1'b1;
        wait_idle();
        tag += 2;
        continue;
      end
      for (int c = 10; c <= 11; c++) begin
        if (collide_count(collide_power_falls[c], start, later_end) != 0)
          fail($sformatf("admit bit at end %0d: generator %0d gated between the layers", offset, c));
        if (collide_count(collide_power_rises[c], start + 1, later_end) != 0)
          fail($sformatf("admit bit at end %0d: generator %0d woken again", offset, c));
      end
      if (collide_count(u_gen.wakes, start + 1, later_end) != 0)
        fail($sformatf("admit bit at end %0d: %0d wakes between the layers", offset,
                       collide_count(u_gen.wakes, start + 1, later_end)));
      if (collide_count(collide_power_falls[12], end_cycle + 1, end_cycle + 2) != 1)
        fail($sformatf("admit bit at end %0d: generator 12 not gated within two cycles of the end", offset));
      $display("admit bit %0d cycles from the end in cycle %0d, generator 10 falls at %0d and rises at %0d, later layer starts %0d cycles after the end",
               offset, end_cycle, collide_first(collide_power_falls[10], end_cycle - 4) - end_cycle,
               collide_first(collide_power_rises[10], end_cycle - 4) - end_cycle,
               starts_seen[starts_before+1].cycle - end_cycle);
      end_admit_tags.push_back(tag + 1);
      end_admit_ends.push_back(end_cycle);
      collide_hit[offset] = 1'b1;
      wait_idle();
      tag += 2;
    end
  end
  finish_path();

  // the admit entries give the admission cycle, stamped at most two cycles after it
  foreach (end_admit_tags[i]) begin
    foreach (log_entries[e]) begin
      if (entry_kind(log_entries[e]) == LOG_KIND_ADMIT && entry_tag(log_entries[e]) == end_admit_tags[i])
        $display("layer %0d: admit entry stamped %0d cycles from the end", end_admit_tags[i],
                 longint'(log_entries[e][47:0]) + longint'(reset_end_cycle) - end_admit_ends[i]);
    end
  end
  for (int offset = -3; offset <= 1; offset++) begin
    if (!collide_hit.exists(offset)) fail($sformatf("admit bit at end %0d never hit", offset));
    else $display("hit: admit bit at end %0d", offset);
  end
endtask

// trip against a wake grant

longint collide_grant_cycles[$];
int     collide_grant_channels[$];

always @(posedge clk)
  if (!in_reset && `MPC_RTL.u_wake.u_sva.wak_grant !== '0) begin
    collide_grant_cycles.push_back(cycle);
    for (int c = 0; c < 64; c++)
      if (`MPC_RTL.u_wake.u_sva.wak_grant[c] === 1'b1) collide_grant_channels.push_back(c);
  end

// A grant becomes a rising edge two cycles later, and the trip state reaches the pins one cycle
// after it sets, so a grant one cycle before the trip meets the gate at the pins in the same cycle.
task automatic test_collide_trip_wake();
  int pool[$];
  longint fall;
  longint cleared;
  longint delay;
  longint launch;
  int hits;
  clean_start();
  start_log_drain(16);
  expect_trip = 1'b1;
  expect_all_admitted = 1'b0;
  for (int c = 16; c < 32; c++) pool.push_back(c);
  wait_cycles(40);
  launch = cycle + 4;
  droop_from(launch, fall);
  delay = fall - launch;
  droop_release(cleared);

  // sweep the trip over more than one limiter period of a 16-channel wake burst
  hits = 0;
  for (int step = 9; step < 49; step++) begin
    longint first_wake;
    longint set_cycle;
    longint wakes_before;
    int channel;
    wakes_before = u_gen.wake_count;
    push_shot(step);
    push_grid_layer(step, 60, 16, pool, 4, 8);
    while (u_gen.wake_count == wakes_before) @(posedge clk);
    first_wake = u_gen.wakes[$];
    droop_from(first_wake - 2 + step + 1 - delay, fall);
    set_cycle = fall - 1;
    channel = -1;
    foreach (collide_grant_cycles[i])
      if (collide_grant_cycles[i] == set_cycle - 1) channel = collide_grant_channels[i];
    if (collide_count(collide_grant_cycles, set_cycle, set_cycle) != 0)
      fail($sformatf("wake granted in the trip cycle %0d", set_cycle));
    wait_cycles(4);
    if (channel >= 0) begin
      hits++;
      if (collide_count(collide_power_rises[channel], set_cycle + 1, cycle) != 0)
        fail($sformatf("channel %0d woke after its grant met the trip", channel));
    end
    droop_release(cleared);
    wait_idle();
    if (channel >= 0) begin
      if (collide_count(collide_power_rises[channel], cleared, cycle) == 0)
        fail($sformatf("channel %0d not woken again after the clear", channel));
      $display("trip set in cycle %0d one cycle after the grant of channel %0d, %0d cycles after the first wake",
               set_cycle, channel, set_cycle - first_wake);
    end
  end
  finish_path();
  if (hits == 0) fail("no grant met the trip at the pins");
  else $display("hit: grant met the trip at the pins %0d times", hits);
endtask

`define MPC_COLLIDE_TEST(NAME, CALL) \
  initial begin \
    wait (path_request != ""); \
    if (path_request == NAME) begin \
      path_claimed = 1'b1; \
      collide_report = 1'b1; \
      CALL; \
      path_done = 1'b1; \
    end \
  end

`MPC_COLLIDE_TEST("collide_trip_end", test_collide_trip_end())
`MPC_COLLIDE_TEST("collide_end_admit", test_collide_end_admit())
`MPC_COLLIDE_TEST("collide_trip_wake", test_collide_trip_wake())

`undef MPC_COLLIDE_TEST
