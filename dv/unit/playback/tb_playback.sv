module tb_playback;

  `include "mpc_params.vh"

  // cycles from the start decision of a layer to its cycle T
  localparam int DECIDE_LEAD = 4;
  localparam int MAX_LAYERS = 4000;
  localparam int MAX_ENTRIES = 400000;
  localparam int WATCHDOG = 400000;
  localparam int NO_TRIP = -1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic int_open_valid;
  logic [DESC_W-1:0] int_open_desc;
  logic int_close_valid;
  logic [DESC_W-1:0] int_close_desc;
  logic [QUE_PTR_W-1:0] int_close_base;
  logic [PULSE_CNT_W-1:0] int_close_count;
  logic [LEN_W-1:0] int_close_length;
  logic int_close_discard;
  logic [NUM_DESC-1:0] adm_admit;
  logic [NUM_DESC-1:0] adm_discard;
  logic [NUM_DESC-1:0] wak_ready;
  logic trp_active;
  logic pb_que_rd_en;
  logic [QUE_IDX_W-1:0] pb_que_rd_idx;
  logic [LANES*EVT_W-1:0] que_rd_data;
  logic [QUE_PTR_W-1:0] pb_que_rd_ptr;
  logic [LANES-1:0] gen_issue_valid;
  logic [LANES*CH_W-1:0] gen_issue_channel;
  logic [LANES*WAVE_W-1:0] gen_issue_wave;
  logic [LANES*AMP_W-1:0] gen_issue_amp;
  logic [LANES*DUR_W-1:0] gen_issue_dur;
  logic pb_start_valid;
  logic [DESC_W-1:0] pb_start_desc;
  logic pb_end_valid;
  logic [DESC_W-1:0] pb_end_desc;
  logic pb_end_stopped;
  logic pb_free_valid;
  logic [DESC_W-1:0] pb_free_desc;
  logic pb_running;
  logic [DESC_W-1:0] pb_run_desc;
  logic [LEN_W-1:0] pb_remain;
  logic [DESC_W-1:0] pb_head_desc;
  logic pb_idle;
  logic pb_underrun_evt;

  mpc_playback u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .int_open_valid   (int_open_valid),
      .int_open_desc    (int_open_desc),
      .int_close_valid  (int_close_valid),
      .int_close_desc   (int_close_desc),
      .int_close_base   (int_close_base),
      .int_close_count  (int_close_count),
      .int_close_length (int_close_length),
      .int_close_discard(int_close_discard),
      .adm_admit        (adm_admit),
      .adm_discard      (adm_discard),
      .wak_ready        (wak_ready),
      .trp_active       (trp_active),
      .reg_flush        (1'b0),
      .pb_que_rd_en     (pb_que_rd_en),
      .pb_que_rd_idx    (pb_que_rd_idx),
      .que_rd_data      (que_rd_data),
      .pb_que_rd_ptr    (pb_que_rd_ptr),
      .gen_issue_valid  (gen_issue_valid),
      .gen_issue_channel(gen_issue_channel),
      .gen_issue_wave   (gen_issue_wave),
      .gen_issue_amp    (gen_issue_amp),
      .gen_issue_dur    (gen_issue_dur),
      .pb_start_valid   (pb_start_valid),
      .pb_start_desc    (pb_start_desc),
      .pb_end_valid     (pb_end_valid),
      .pb_end_desc      (pb_end_desc),
      .pb_end_stopped   (pb_end_stopped),
      .pb_free_valid    (pb_free_valid),
      .pb_free_desc     (pb_free_desc),
      .pb_running       (pb_running),
      .pb_run_desc      (pb_run_desc),
      .pb_remain        (pb_remain),
      .pb_head_desc     (pb_head_desc),
      .pb_idle          (pb_idle),
      .pb_underrun_evt  (pb_underrun_evt)
  );

  // behavioral layer queue
  logic [EVT_W-1:0] que_mem[QUE_DEPTH];
  logic [LANES-1:0] que_wr_en;
  logic [LANES-1:0][QUE_IDX_W-1:0] que_wr_idx;
  logic [LANES-1:0][EVT_W-1:0] que_wr_data;

  always @(posedge clk) begin
    if (pb_que_rd_en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        que_rd_data[lane*EVT_W+:EVT_W] <= que_mem[QUE_IDX_W'(pb_que_rd_idx + lane)];
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (que_wr_en[lane]) begin
        que_mem[que_wr_idx[lane]] <= que_wr_data[lane];
      end
    end
  end

  // layer list
  int n_layers;
  int n_ent;
  int lay_len[MAX_LAYERS];
  int lay_cnt[MAX_LAYERS];
  int lay_first[MAX_LAYERS];
  bit lay_cdisc[MAX_LAYERS];
  bit lay_adm_disc[MAX_LAYERS];
  int lay_adm_delay[MAX_LAYERS];
  int lay_ready_delay[MAX_LAYERS];
  int lay_late_disc[MAX_LAYERS];
  int lay_kill_lead[MAX_LAYERS];
  int lay_open_gap[MAX_LAYERS];
  int lay_trip_at[MAX_LAYERS];
  int lay_trip_len[MAX_LAYERS];
  int lay_trip_last[MAX_LAYERS];
  bit lay_in_time[MAX_LAYERS];
  logic [EVT_W-1:0] ent[MAX_ENTRIES];

  // stimulus progress
  int lay_open_cyc[MAX_LAYERS];
  int lay_close_cyc[MAX_LAYERS];
  int lay_adm_cyc[MAX_LAYERS];
  int lay_ready_cyc[MAX_LAYERS];
  int lay_late_cyc[MAX_LAYERS];
  logic [QUE_PTR_W-1:0] lay_qbase[MAX_LAYERS];

  // model results
  int lay_t[MAX_LAYERS];
  int lay_end[MAX_LAYERS];
  bit lay_stopped[MAX_LAYERS];
  int lay_retire[MAX_LAYERS];
  int lay_free[MAX_LAYERS];
  int lay_seen_open[MAX_LAYERS];
  int lay_seen_close[MAX_LAYERS];
  int lay_start_seen[MAX_LAYERS];

  int cyc;
  int errors;
  int wr_per_cycle;
  int trip_rate;
  int abort_follow;
  bit trip_edges;
  bit check_in_time;
  int want_underruns;
  string test_name;
  int seed;

  // intake stand-in
  int in_k;
  int in_state;
  int in_written;
  int in_gap;
  int opened;
  int freed;
  logic [QUE_PTR_W-1:0] in_wp;

  // trip stand-in
  int trip_from;
  int trip_until;

  // model state
  int m_open_n;
  int m_close_n;
  int m_head;
  int m_lb;
  int m_free_n;
  int m_run;
  int m_run_ptr;
  bit m_under_pend;
  logic [QUE_PTR_W-1:0] m_rd_ptr;
  int n_started;
  int n_pulses;
  int n_underrun;
  int n_underrun_seen;
  int n_stopped;
  int n_retired;
  int n_gaps;
  int last_end;
  int n_stop_last;
  int n_stop_start_end;
  int n_stop_masked;
  int n_trip_after_end;
  int n_trip_sets;

  // admission's view of the running layer, which decides the trip abort
  bit adm_running;
  bit trip_last;

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom() % (hi - lo + 1));
  endfunction

  function automatic logic [EVT_W-1:0] make_pulse(int ofs, int dur);
    logic [EVT_W-1:0] e;
    e = '0;
    e[PULSE_CH_MSB:PULSE_CH_LSB] = CH_W'($urandom());
    e[PULSE_WAVE_MSB:PULSE_WAVE_LSB] = WAVE_W'($urandom());
    e[PULSE_AMP_MSB:PULSE_AMP_LSB] = AMP_W'($urandom());
    e[PULSE_DUR_MSB:PULSE_DUR_LSB] = DUR_W'(dur);
    e[PULSE_OFS_MSB:PULSE_OFS_LSB] = OFS_W'(ofs);
    return e;
  endfunction

  // layer builders
  function automatic int new_layer(int len);
    int k;
    k = n_layers;
    n_layers++;
    lay_len[k] = len;
    lay_cnt[k] = 0;
    lay_first[k] = n_ent;
    lay_cdisc[k] = 1'b0;
    lay_adm_disc[k] = 1'b0;
    lay_adm_delay[k] = 0;
    lay_ready_delay[k] = 0;
    lay_late_disc[k] = -1;
    lay_kill_lead[k] = -1;
    lay_open_gap[k] = 0;
    lay_trip_at[k] = -1;
    lay_trip_len[k] = 0;
    lay_trip_last[k] = NO_TRIP;
    lay_in_time[k] = 1'b0;
    return k;
  endfunction

  function automatic void add_pulse(int k, int ofs);
    int dur;
    dur = rand_range(1, lay_len[k] - ofs);
    ent[n_ent] = make_pulse(ofs, dur);
    n_ent++;
    lay_cnt[k]++;
  endfunction

  // four pulses on each of the first offsets
  function automatic int dense_layer(int len, int cnt);
    int k;
    k = new_layer(len);
    for (int p = 0; p < cnt; p++) begin
      add_pulse(k, p / 4);
    end
    return k;
  endfunction

  // non-decreasing offsets, at most four on one offset
  function automatic int spread_layer(int len, int cnt);
    int k;
    int ofs;
    int same;
    int limit;
    int step;
    k = new_layer(len);
    ofs = 0;
    same = 0;
    step = (cnt > 0) ? 2 * len / cnt + 1 : 1;
    for (int p = 0; p < cnt; p++) begin
      limit = len - (cnt - p + 3) / 4;
      if (same == 4 || (($urandom() % 2) == 0 && ofs < limit)) begin
        ofs = ofs + rand_range(1, step);
        if (ofs > limit) begin
          ofs = limit;
        end
        same = 0;
      end
      add_pulse(k, ofs);
      same++;
    end
    return k;
  endfunction

  function automatic int random_layer();
    int len;
    int cnt;
    int pick;
    pick = rand_range(0, 99);
    if (pick < 10) begin
      len = rand_range(1, 3);
    end else if (pick < 85) begin
      len = rand_range(4, 60);
    end else begin
      len = rand_range(61, 400);
    end
    pick = rand_range(0, 99);
    if (pick < 8) begin
      cnt = 0;
    end else if (pick < 30) begin
      cnt = (len * 4 < 256) ? len * 4 : 256;
    end else begin
      cnt = rand_range(1, (len * 4 < 256) ? len * 4 : 256);
    end
    if (($urandom() % 4) == 0 && cnt > 0) begin
      return dense_layer(len, cnt);
    end
    return spread_layer(len, cnt);
  endfunction

  // checks of one cycle against the model
  task automatic check_cycle();
    int x;
    int exp_start;
    int t;
    int n;
    logic [LANES-1:0] exp_valid;
    logic [EVT_W-1:0] e;
    bit exp_end;
    bit exp_stop;
    int k;
    int exp_head;
    int allocated;

    x = cyc;

    // start
    exp_start = -1;
    for (k = m_free_n; k < m_head; k++) begin
      if (lay_t[k] == x) begin
        exp_start = k;
      end
    end
    if (exp_start >= 0) begin
      if (m_run >= 0) begin
        $error("cycle %0d: layer %0d starts while layer %0d runs", x, exp_start, m_run);
        errors++;
      end
      if (last_end >= 0 && x <= last_end) begin
        $error("cycle %0d: layer %0d starts before the previous layer ended", x, exp_start);
        errors++;
      end
      if (last_end >= 0 && x != last_end + 1) begin
        n_gaps++;
        if (lay_in_time[exp_start] && check_in_time) begin
          $error("cycle %0d: layer %0d was ready in time but starts %0d cycles late", x,
                 exp_start, x - last_end - 1);
          errors++;
        end
      end
      m_run = exp_start;
      m_run_ptr = 0;
      lay_start_seen[exp_start] = x;
      n_started++;
    end
    if (pb_start_valid !== (exp_start >= 0) ||
        (exp_start >= 0 && pb_start_desc !== DESC_W'(exp_start))) begin
      $error("cycle %0d: pb_start %0b/%0d, expected %0b/%0d", x, pb_start_valid, pb_start_desc,
             exp_start >= 0, exp_start % NUM_DESC);
      errors++;
    end

    // lanes
    exp_valid = '0;
    if (m_run >= 0) begin
      t = x - lay_t[m_run];
      n = 0;
      while (m_run_ptr < lay_cnt[m_run] &&
             int'(ent[lay_first[m_run]+m_run_ptr][PULSE_OFS_MSB:PULSE_OFS_LSB]) < t) begin
        $error("cycle %0d: pulse %0d of layer %0d was never issued", x, m_run_ptr, m_run);
        errors++;
        m_run_ptr++;
      end
      while (m_run_ptr < lay_cnt[m_run] && n < LANES &&
             int'(ent[lay_first[m_run]+m_run_ptr][PULSE_OFS_MSB:PULSE_OFS_LSB]) == t) begin
        e = ent[lay_first[m_run]+m_run_ptr];
        exp_valid[n] = 1'b1;
        if (gen_issue_valid[n] !== 1'b1 ||
            gen_issue_channel[n*CH_W+:CH_W] !== e[PULSE_CH_MSB:PULSE_CH_LSB] ||
            gen_issue_wave[n*WAVE_W+:WAVE_W] !== e[PULSE_WAVE_MSB:PULSE_WAVE_LSB] ||
            gen_issue_amp[n*AMP_W+:AMP_W] !== e[PULSE_AMP_MSB:PULSE_AMP_LSB] ||
            gen_issue_dur[n*DUR_W+:DUR_W] !== e[PULSE_DUR_MSB:PULSE_DUR_LSB]) begin
          $error("cycle %0d: lane %0d does not carry pulse %0d of layer %0d (offset %0d)", x, n,
                 m_run_ptr, m_run, t);
          errors++;
        end
        n++;
        m_run_ptr++;
        n_pulses++;
      end
    end
    if (gen_issue_valid !== exp_valid) begin
      $error("cycle %0d: lanes valid %b, expected %b", x, gen_issue_valid, exp_valid);
      errors++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (!gen_issue_valid[lane] && (gen_issue_channel[lane*CH_W+:CH_W] !== '0 ||
          gen_issue_wave[lane*WAVE_W+:WAVE_W] !== '0 || gen_issue_amp[lane*AMP_W+:AMP_W] !== '0 ||
          gen_issue_dur[lane*DUR_W+:DUR_W] !== '0)) begin
        $error("cycle %0d: idle lane %0d has nonzero fields", x, lane);
        errors++;
      end
    end

    // running, end, stop
    exp_end  = 1'b0;
    exp_stop = 1'b0;
    if (m_run >= 0) begin
      exp_end  = (x == lay_t[m_run] + lay_len[m_run] - 1);
      exp_stop = trp_active;
      if (pb_running !== 1'b1 || pb_run_desc !== DESC_W'(m_run) ||
          pb_remain !== LEN_W'(lay_t[m_run] + lay_len[m_run] - 1 - x)) begin
        $error("cycle %0d: running %0b desc %0d remain %0d, expected layer %0d remain %0d", x,
               pb_running, pb_run_desc, pb_remain, m_run,
               lay_t[m_run] + lay_len[m_run] - 1 - x);
        errors++;
      end
    end else if (pb_running !== 1'b0) begin
      $error("cycle %0d: pb_running with no layer running", x);
      errors++;
    end
    if (pb_end_valid !== (exp_end || exp_stop) || pb_end_stopped !== exp_stop ||
        ((exp_end || exp_stop) && pb_end_desc !== DESC_W'(m_run))) begin
      $error("cycle %0d: pb_end %0b stopped %0b desc %0d, expected %0b %0b", x, pb_end_valid,
             pb_end_stopped, pb_end_desc, exp_end || exp_stop, exp_stop);
      errors++;
    end
    if (exp_end || exp_stop) begin
      if (exp_end && m_run_ptr != lay_cnt[m_run]) begin
        $error("cycle %0d: layer %0d ended with %0d pulses not issued", x, m_run,
               lay_cnt[m_run] - m_run_ptr);
        errors++;
      end
      lay_end[m_run] = x;
      lay_stopped[m_run] = exp_stop;
      if (exp_stop) begin
        n_stopped++;
      end
      if (exp_stop && exp_end) begin
        n_stop_last++;
        if (x == lay_t[m_run]) begin
          n_stop_start_end++;
        end
      end
      last_end = x;
      m_run = -1;
    end

    // the trip abort of admission and the stop of playback
    if (trp_active === 1'b1 && !trip_last) begin
      n_trip_sets++;
      if (pb_end_stopped !== (pb_start_valid || adm_running)) begin
        $error("cycle %0d: trip set with stop %0b, admission aborts %0b", x, pb_end_stopped,
               pb_start_valid || adm_running);
        errors++;
      end
      if (last_end == x - 1 && m_run < 0) begin
        n_trip_after_end++;
      end
    end
    trip_last = (trp_active === 1'b1);
    if (pb_end_valid === 1'b1) begin
      adm_running = 1'b0;
    end else if (pb_start_valid === 1'b1) begin
      adm_running = 1'b1;
    end

    // underrun
    if (pb_underrun_evt !== m_under_pend) begin
      $error("cycle %0d: pb_underrun_evt %0b, expected %0b", x, pb_underrun_evt, m_under_pend);
      errors++;
    end
    if (pb_underrun_evt === 1'b1) begin
      n_underrun_seen++;
    end

    // free order and pointer
    if (pb_free_valid === 1'b1) begin
      k = m_free_n;
      if (k >= m_open_n || pb_free_desc !== DESC_W'(k)) begin
        $error("cycle %0d: free of descriptor %0d, expected layer %0d", x, pb_free_desc, k);
        errors++;
      end else begin
        if (!((lay_end[k] >= 0 && lay_end[k] <= x) || (lay_retire[k] >= 0 && lay_retire[k] < x)))
        begin
          $error("cycle %0d: layer %0d freed before its end or retirement", x, k);
          errors++;
        end
        if (pb_que_rd_ptr !== lay_qbase[k] + QUE_PTR_W'(lay_cnt[k])) begin
          $error("cycle %0d: free pointer %0d after layer %0d, expected %0d", x, pb_que_rd_ptr, k,
                 lay_qbase[k] + QUE_PTR_W'(lay_cnt[k]));
          errors++;
        end
        if (lay_t[k] < 0 && lay_retire[k] < 0) begin
          $error("cycle %0d: layer %0d freed without start or retirement", x, k);
          errors++;
        end
        lay_free[k] = x;
        m_free_n++;
        m_rd_ptr = pb_que_rd_ptr;
      end
    end else if (pb_que_rd_ptr !== m_rd_ptr) begin
      $error("cycle %0d: free pointer moved without a free", x);
      errors++;
    end

    // head and idle
    exp_head = m_head % NUM_DESC;
    for (k = m_head - 1; k >= m_free_n; k--) begin
      if (lay_t[k] > x) begin
        exp_head = k % NUM_DESC;
      end
    end
    if (pb_head_desc !== DESC_W'(exp_head)) begin
      $error("cycle %0d: pb_head_desc %0d, expected %0d", x, pb_head_desc, exp_head);
      errors++;
    end
    allocated = m_open_n - m_free_n;
    if (pb_idle !== (allocated == 0)) begin
      $error("cycle %0d: pb_idle %0b with %0d descriptors allocated", x, pb_idle, allocated);
      errors++;
    end
  endtask

  // decision model of one cycle
  task automatic model_cycle();
    int x;
    int p;
    int h;
    int d;
    bit pend_any;
    bit ended_here;
    bit stopped_here;

    x = cyc;

    // underrun, judged on the state before this cycle's decision
    ended_here = 1'b0;
    stopped_here = 1'b0;
    for (int k = m_free_n; k < m_head; k++) begin
      if (lay_end[k] == x) begin
        ended_here   = !lay_stopped[k];
        stopped_here = lay_stopped[k];
      end
    end
    pend_any = 1'b0;
    for (int k = m_free_n; k < m_head; k++) begin
      if (lay_t[k] > x) begin
        pend_any = 1'b1;
      end
    end
    // discarded layers take no time, so the first layer behind them is the one that waits
    h = m_head;
    while (h < m_open_n && (adm_discard[h%NUM_DESC] || (lay_seen_close[h] >= 0 && lay_cdisc[h])))
    begin
      h++;
    end
    d = h % NUM_DESC;
    m_under_pend = ended_here && !pend_any && h < m_open_n && !adm_admit[d];
    if (m_under_pend) begin
      n_underrun++;
    end
    if (stopped_here && !pend_any && h < m_open_n && !adm_admit[d]) begin
      n_stop_masked++;
    end

    // cancel of decided layers that have not reached T
    p = -1;
    for (int k = m_head - 1; k >= m_free_n; k--) begin
      if (lay_t[k] > x && (trp_active || adm_discard[k%NUM_DESC])) begin
        p = k;
      end
    end
    if (trp_active && last_end == x && m_lb > x + 1) begin
      m_lb = x + 1;
    end
    if (p >= 0) begin
      for (int k = p; k < m_head; k++) begin
        lay_t[k] = -1;
        lay_retire[k] = -1;
      end
      m_head = p;
      m_lb = 0;
      for (int k = p - 1; k >= m_free_n; k--) begin
        if (lay_t[k] >= 0 && m_lb == 0) begin
          m_lb = lay_stopped[k] ? lay_end[k] + 1 : lay_t[k] + lay_len[k];
        end
      end
      return;
    end

    // head layer
    h = m_head;
    if (h >= m_open_n || lay_seen_open[h] >= x) begin
      return;
    end
    if (lay_seen_close[h] < 0 || lay_seen_close[h] >= x) begin
      return;
    end
    d = h % NUM_DESC;
    if (lay_cdisc[h] || adm_discard[d]) begin
      lay_retire[h] = x;
      m_head++;
      n_retired++;
    end else if (adm_admit[d] && wak_ready[d] && !trp_active && x + DECIDE_LEAD >= m_lb) begin
      lay_t[h] = x + DECIDE_LEAD;
      m_lb = lay_t[h] + ((lay_len[h] > 0) ? lay_len[h] : 1);
      m_head++;
      if (lay_kill_lead[h] >= 0) begin
        lay_late_cyc[h] = lay_t[h] - lay_kill_lead[h];
      end
    end
  endtask

  // opens and closes as the unit saw them
  task automatic watch_intake();
    int k;
    if (int_open_valid) begin
      k = m_open_n;
      if (int_open_desc !== DESC_W'(k)) begin
        $error("cycle %0d: stand-in opened descriptor %0d out of order", cyc, int_open_desc);
        errors++;
      end
      lay_seen_open[k] = cyc;
      m_open_n++;
    end
    if (int_close_valid) begin
      k = m_close_n;
      lay_seen_close[k] = cyc;
      m_close_n++;
    end
  endtask

  // queue reads must never meet a write of the same entry
  task automatic check_collision();
    for (int lane = 0; lane < LANES; lane++) begin
      if (que_wr_en[lane] && pb_que_rd_en) begin
        for (int r = 0; r < LANES; r++) begin
          if (QUE_IDX_W'(pb_que_rd_idx + r) == que_wr_idx[lane]) begin
            $error("cycle %0d: read of entry %0d while it is written", cyc, que_wr_idx[lane]);
            errors++;
          end
        end
      end
    end
  endtask

  // stand-ins for intake, admission, wake and trip, driving the next cycle
  task automatic drive_inputs();
    int nxt;
    int k;
    int d;
    logic [NUM_DESC-1:0] admit_n;
    logic [NUM_DESC-1:0] discard_n;
    logic [NUM_DESC-1:0] ready_n;
    bit close_now;
    bit running_next;
    logic [QUE_PTR_W-1:0] used;
    logic [LANES-1:0] wr_en_n;
    logic [LANES-1:0][QUE_IDX_W-1:0] wr_idx_n;
    logic [LANES-1:0][EVT_W-1:0] wr_data_n;

    nxt = cyc + 1;
    if (pb_free_valid) begin
      freed++;
    end

    // intake
    int_open_valid <= 1'b0;
    int_close_valid <= 1'b0;
    wr_en_n = '0;
    wr_idx_n = que_wr_idx;
    wr_data_n = que_wr_data;
    close_now = 1'b0;
    if (in_state == 0 && in_k < n_layers) begin
      if (in_gap > 0) begin
        in_gap--;
      end else if (opened - freed < NUM_DESC) begin
        int_open_valid <= 1'b1;
        int_open_desc <= DESC_W'(in_k);
        lay_open_cyc[in_k] = nxt;
        lay_qbase[in_k] = in_wp;
        opened++;
        in_written = 0;
        in_state = 1;
        if (lay_cnt[in_k] == 0 && ($urandom() % 2) == 0) begin
          close_now = 1'b1;
        end
      end
    end else if (in_state == 1) begin
      for (int lane = 0; lane < wr_per_cycle; lane++) begin
        used = in_wp - pb_que_rd_ptr;
        if (in_written < lay_cnt[in_k] && used < QUE_PTR_W'(QUE_DEPTH)) begin
          wr_en_n[lane] = 1'b1;
          wr_idx_n[lane] = in_wp[QUE_IDX_W-1:0];
          wr_data_n[lane] = ent[lay_first[in_k]+in_written];
          in_wp = in_wp + 1'b1;
          in_written++;
        end
      end
      if (in_written == lay_cnt[in_k]) begin
        if (($urandom() % 2) == 0) begin
          close_now = 1'b1;
        end else begin
          in_state = 2;
        end
      end
    end else if (in_state == 2) begin
      close_now = 1'b1;
    end
    que_wr_en <= wr_en_n;
    que_wr_idx <= wr_idx_n;
    que_wr_data <= wr_data_n;
    if (close_now) begin
      k = in_k;
      int_close_valid <= 1'b1;
      int_close_desc <= DESC_W'(k);
      int_close_base <= lay_qbase[k];
      int_close_count <= PULSE_CNT_W'(lay_cnt[k]);
      int_close_length <= LEN_W'(lay_len[k]);
      int_close_discard <= lay_cdisc[k];
      lay_close_cyc[k] = nxt;
      lay_adm_cyc[k] = nxt + 1 + lay_adm_delay[k];
      if (k > 0 && lay_adm_cyc[k] <= lay_adm_cyc[k-1]) begin
        lay_adm_cyc[k] = lay_adm_cyc[k-1] + 1;
      end
      lay_ready_cyc[k] = nxt + 1 + lay_ready_delay[k];
      if (lay_late_disc[k] >= 0) begin
        lay_late_cyc[k] = lay_adm_cyc[k] + lay_late_disc[k];
      end
      in_k++;
      in_state = 0;
      in_gap = (in_k < n_layers) ? lay_open_gap[in_k] : 0;
    end

    // trip
    if (trip_until <= nxt) begin
      if (trip_rate > 0 && ($urandom() % trip_rate) == 0) begin
        trip_from  = nxt;
        trip_until = nxt + rand_range(1, 40);
      end
    end
    for (k = m_free_n; k < m_head; k++) begin
      if (lay_t[k] > cyc && lay_trip_at[k] >= 0) begin
        trip_from = lay_t[k] + lay_trip_at[k];
        trip_until = trip_from + lay_trip_len[k];
        lay_trip_at[k] = -1;
      end
      if (lay_t[k] > cyc && lay_trip_last[k] != NO_TRIP) begin
        trip_from = lay_t[k] + lay_len[k] - 1 + lay_trip_last[k];
        trip_until = trip_from + lay_trip_len[k];
        lay_trip_last[k] = NO_TRIP;
      end
    end
    trp_active <= (nxt >= trip_from && nxt < trip_until);

    // the shot of a layer running in the first trip cycle is aborted
    running_next = (m_run >= 0);
    for (k = m_free_n; k < m_head; k++) begin
      if (lay_t[k] == nxt) begin
        running_next = 1'b1;
      end
    end
    if (nxt == trip_from && running_next) begin
      k = 0;
      for (int q = m_free_n; q < n_layers && k < abort_follow; q++) begin
        if ((lay_t[q] < 0 || lay_t[q] > cyc) && lay_retire[q] < 0 && q != m_run) begin
          lay_adm_disc[q] = 1'b1;
          if (lay_adm_cyc[q] >= 0 && lay_adm_cyc[q] <= nxt) begin
            lay_late_cyc[q] = nxt + 1;
          end
          k++;
        end
      end
    end

    // admission and wake
    admit_n = adm_admit;
    discard_n = adm_discard;
    ready_n = wak_ready;
    if (pb_free_valid) begin
      admit_n[pb_free_desc] = 1'b0;
      discard_n[pb_free_desc] = 1'b0;
      ready_n[pb_free_desc] = 1'b0;
    end
    for (k = m_free_n; k < in_k; k++) begin
      d = k % NUM_DESC;
      if (lay_free[k] >= 0) begin
        continue;
      end
      if (lay_adm_cyc[k] == nxt) begin
        if (lay_adm_disc[k] || lay_cdisc[k]) begin
          discard_n[d] = 1'b1;
        end else begin
          admit_n[d] = 1'b1;
        end
      end
      if (lay_late_cyc[k] == nxt && lay_start_seen[k] < 0 && !(lay_t[k] >= 0 && lay_t[k] <= cyc))
      begin
        admit_n[d]   = 1'b0;
        discard_n[d] = 1'b1;
      end
      if (lay_ready_cyc[k] == nxt) begin
        ready_n[d] = 1'b1;
      end
    end
    adm_admit <= admit_n;
    adm_discard <= discard_n;
    wak_ready <= ready_n;
  endtask

  // directed cases
  task automatic build_back_to_back();
    int k;
    for (int n = 0; n < 12; n++) begin
      k = spread_layer(rand_range(20, 50), rand_range(5, 60));
      lay_in_time[k] = (n > 0);
    end
  endtask

  task automatic build_four_per_offset();
    int k;
    k = dense_layer(70, 256);
    k = dense_layer(64, 256);
    lay_in_time[k] = 1'b1;
    k = dense_layer(3, 12);
    k = dense_layer(2, 8);
    lay_in_time[k] = 1'b1;
  endtask

  task automatic build_big_layer();
    int k;
    k = spread_layer(1000, 256);
    k = spread_layer(300, 256);
    lay_in_time[k] = 1'b1;
  endtask

  task automatic build_empty();
    int k;
    k = spread_layer(10, 8);
    k = new_layer(7);
    lay_in_time[k] = 1'b1;
    k = spread_layer(10, 8);
    lay_in_time[k] = 1'b1;
    for (int n = 1; n <= 5; n++) begin
      k = new_layer(n);
      lay_in_time[k] = 1'b1;
    end
    k = new_layer(1);
    lay_in_time[k] = 1'b1;
    k = dense_layer(4, 16);
    lay_in_time[k] = 1'b1;
  endtask

  task automatic build_forty_by_32();
    int k;
    for (int n = 0; n < 24; n++) begin
      k = (n % 2 == 0) ? spread_layer(40, 32) : dense_layer(40, 32);
      lay_in_time[k] = (n > 0);
    end
  endtask

  task automatic build_length_one();
    int k;
    k = spread_layer(30, 40);
    lay_adm_delay[k] = 120;
    for (int n = 0; n < 7; n++) begin
      k = new_layer(1);
      for (int p = 0; p < n % 5; p++) begin
        add_pulse(k, 0);
      end
      lay_in_time[k] = 1'b1;
    end
    k = spread_layer(30, 10);
    lay_adm_delay[k] = 200;
    for (int n = 0; n < 7; n++) begin
      k = dense_layer(1, 4);
      lay_in_time[k] = 1'b1;
    end
  endtask

  task automatic build_discard_between();
    int k;
    k = spread_layer(30, 20);
    k = spread_layer(20, 10);
    lay_adm_disc[k] = 1'b1;
    k = spread_layer(30, 20);
    lay_in_time[k] = 1'b1;
    k = spread_layer(20, 10);
    lay_cdisc[k] = 1'b1;
    k = spread_layer(12, 0);
    lay_adm_disc[k] = 1'b1;
    k = dense_layer(30, 40);
    lay_in_time[k] = 1'b1;
  endtask

  task automatic build_admit_late();
    int k;
    k = spread_layer(20, 10);
    k = spread_layer(20, 10);
    lay_adm_delay[k] = 80;
    k = spread_layer(20, 10);
    lay_in_time[k] = 1'b1;
  endtask

  task automatic build_ready_late();
    int k;
    k = spread_layer(20, 10);
    k = spread_layer(20, 10);
    lay_ready_delay[k] = 90;
    k = spread_layer(20, 10);
    lay_in_time[k] = 1'b1;
  endtask

  task automatic build_trip();
    int k;
    k = spread_layer(30, 20);
    k = dense_layer(100, 200);
    lay_in_time[k] = 1'b1;
    lay_trip_at[k] = 37;
    lay_trip_len[k] = 25;
    k = spread_layer(40, 20);
    k = spread_layer(40, 20);
    k = spread_layer(40, 20);
    k = spread_layer(40, 20);
    k = spread_layer(8, 4);
    lay_trip_at[k] = 0;
    lay_trip_len[k] = 3;
    k = spread_layer(3, 4);
    k = spread_layer(30, 20);
  endtask

  task automatic build_cancel();
    int k;
    k = dense_layer(40, 60);
    k = dense_layer(1, 4);
    k = dense_layer(10, 30);
    lay_kill_lead[k] = 3;
    k = dense_layer(5, 8);
    k = dense_layer(40, 60);
    k = dense_layer(12, 40);
    lay_kill_lead[k] = 2;
    k = dense_layer(9, 30);
    k = dense_layer(40, 60);
    k = dense_layer(2, 8);
    lay_kill_lead[k] = 1;
    k = dense_layer(2, 8);
    k = dense_layer(1, 4);
    k = dense_layer(30, 8);
  endtask

  // a layer of one or two cycles, a run of discarded layers, then a layer admitted late or early
  task automatic build_discard_run();
    int k;
    for (int len = 1; len <= 2; len++) begin
      for (int run = 1; run <= 7; run++) begin
        for (int late = 0; late <= 1; late++) begin
          k = spread_layer(20, 8);
          k = new_layer(len);
          add_pulse(k, 0);
          lay_ready_delay[k] = 100;
          for (int n = 0; n < run; n++) begin
            k = spread_layer(rand_range(1, 30), rand_range(0, 4));
            if (n % 2 == 0) begin
              lay_cdisc[k] = 1'b1;
            end else begin
              lay_adm_disc[k] = 1'b1;
            end
          end
          k = spread_layer(20, 8);
          if (late) begin
            lay_adm_delay[k] = 150;
          end
        end
      end
    end
  endtask

  // A trip one cycle before, in and one cycle after the last cycle of a full layer, with the next
  // layer undecided, admitted back to back, or not yet opened. Each case opens after a pause, so
  // the intake is not far enough ahead for the next layer's admission to come before the end.
  task automatic build_trip_edge();
    int k;
    int next_len;
    next_len = 1;
    for (int len = 1; len <= 6; len = len + ((len < 2) ? 1 : 4)) begin
      for (int shift = -1; shift <= 1; shift++) begin
        for (int behind = 0; behind < 3; behind++) begin
          k = spread_layer(24, 8);
          lay_open_gap[k] = 300;
          k = dense_layer(len, 4 * len);
          lay_trip_last[k] = shift;
          lay_trip_len[k] = 4;
          if (behind == 0) begin
            k = spread_layer(12, 6);
            lay_adm_delay[k] = 200;
          end else if (behind == 1) begin
            k = dense_layer(next_len, 4 * next_len);
            next_len = (next_len == 1) ? 5 : 1;
          end
        end
      end
    end
  endtask

  task automatic build_trip_ends(int count);
    int k;
    for (int n = 0; n < count; n++) begin
      k = random_layer();
      lay_adm_delay[k] = (($urandom() % 4) == 0) ? rand_range(20, 150) : rand_range(0, 12);
      lay_ready_delay[k] = rand_range(0, 20);
      lay_open_gap[k] = (($urandom() % 6) == 0) ? rand_range(1, 80) : 0;
      lay_cdisc[k] = (($urandom() % 25) == 0);
      lay_adm_disc[k] = (($urandom() % 20) == 0);
      if (($urandom() % 6) == 0) begin
        lay_trip_last[k] = rand_range(-1, 1);
        lay_trip_len[k] = rand_range(1, 12);
      end
    end
  endtask

  task automatic build_directed();
    build_back_to_back();
    build_four_per_offset();
    build_big_layer();
    build_empty();
    build_forty_by_32();
    build_length_one();
    build_discard_between();
    build_admit_late();
    build_ready_late();
    build_cancel();
    build_trip();
  endtask

  task automatic build_random(int count);
    int k;
    for (int n = 0; n < count; n++) begin
      k = random_layer();
      lay_adm_delay[k] = (($urandom() % 8) == 0) ? rand_range(20, 150) : rand_range(0, 12);
      lay_ready_delay[k] = (($urandom() % 8) == 0) ? rand_range(20, 150) : rand_range(0, 20);
      lay_open_gap[k] = (($urandom() % 10) == 0) ? rand_range(1, 60) : 0;
      lay_cdisc[k] = (($urandom() % 25) == 0);
      lay_adm_disc[k] = (($urandom() % 20) == 0);
      if (($urandom() % 25) == 0) begin
        lay_late_disc[k] = rand_range(0, 60);
      end
      if (($urandom() % 25) == 0) begin
        lay_kill_lead[k] = rand_range(1, 3);
      end
    end
  endtask

  initial begin
    errors = 0;
    n_layers = 0;
    n_ent = 0;
    wr_per_cycle = 1;
    trip_rate = 0;
    abort_follow = 2;
    check_in_time = 1'b0;
    trip_edges = 1'b0;
    want_underruns = -1;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "directed";
    end

    case (test_name)
      "directed": begin
        wr_per_cycle = 4;
        check_in_time = 1'b1;
        build_directed();
      end
      "directed_slow": begin
        wr_per_cycle = 1;
        build_directed();
      end
      "trip_edge": begin
        wr_per_cycle = 4;
        abort_follow = 1;
        trip_edges = 1'b1;
        want_underruns = 3;
        build_trip_edge();
      end
      "random_trip_end": begin
        wr_per_cycle = rand_range(1, 4);
        abort_follow = 1;
        trip_edges = 1'b1;
        build_trip_ends(600);
      end
      "discard_run": begin
        wr_per_cycle = 4;
        check_in_time = 1'b1;
        want_underruns = 12;
        build_discard_run();
      end
      "random": begin
        wr_per_cycle = rand_range(1, 4);
        build_random(600);
      end
      "random_trip": begin
        wr_per_cycle = rand_range(1, 4);
        trip_rate = 1500;
        build_random(600);
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    $display("test %s seed %0d: %0d layers, %0d pulses, %0d writes per cycle", test_name, seed,
             n_layers, n_ent, wr_per_cycle);

    for (int k = 0; k < n_layers; k++) begin
      lay_open_cyc[k] = -1;
      lay_close_cyc[k] = -1;
      lay_adm_cyc[k] = -1;
      lay_ready_cyc[k] = -1;
      lay_late_cyc[k] = -1;
      lay_t[k] = -1;
      lay_end[k] = -1;
      lay_stopped[k] = 1'b0;
      lay_retire[k] = -1;
      lay_free[k] = -1;
      lay_seen_open[k] = -1;
      lay_seen_close[k] = -1;
      lay_start_seen[k] = -1;
    end

    cyc = 0;
    in_k = 0;
    in_state = 0;
    in_written = 0;
    in_gap = (n_layers > 0) ? lay_open_gap[0] : 0;
    opened = 0;
    freed = 0;
    in_wp = '0;
    trip_from = -1;
    trip_until = -1;
    m_open_n = 0;
    m_close_n = 0;
    m_head = 0;
    m_lb = 0;
    m_free_n = 0;
    m_run = -1;
    m_run_ptr = 0;
    m_under_pend = 1'b0;
    m_rd_ptr = '0;
    n_started = 0;
    n_pulses = 0;
    n_underrun = 0;
    n_underrun_seen = 0;
    n_stopped = 0;
    n_retired = 0;
    n_gaps = 0;
    last_end = -1;
    n_stop_last = 0;
    n_stop_start_end = 0;
    n_stop_masked = 0;
    n_trip_after_end = 0;
    n_trip_sets = 0;
    adm_running = 1'b0;
    trip_last = 1'b0;

    int_open_valid = 1'b0;
    int_open_desc = '0;
    int_close_valid = 1'b0;
    int_close_desc = '0;
    int_close_base = '0;
    int_close_count = '0;
    int_close_length = '0;
    int_close_discard = 1'b0;
    adm_admit = '0;
    adm_discard = '0;
    wak_ready = '0;
    trp_active = 1'b0;
    que_wr_en = '0;
    que_wr_idx = '0;
    que_wr_data = '0;
    que_rd_data = '0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    forever begin
      @(posedge clk);
      check_collision();
      check_cycle();
      model_cycle();
      watch_intake();
      drive_inputs();
      cyc++;
      if (m_free_n == n_layers && in_k == n_layers && trip_until <= cyc) begin
        break;
      end
      if (cyc > WATCHDOG) begin
        $fatal(1, "watchdog: %0d of %0d layers freed after %0d cycles", m_free_n, n_layers, cyc);
      end
    end

    repeat (10) begin
      @(posedge clk);
      check_cycle();
      model_cycle();
      drive_inputs();
      cyc++;
    end
    if (pb_idle !== 1'b1) begin
      $error("unit not idle after the last layer");
      errors++;
    end
    if (n_underrun != n_underrun_seen) begin
      $error("underrun events %0d, expected %0d", n_underrun_seen, n_underrun);
      errors++;
    end
    if (want_underruns >= 0 && n_underrun != want_underruns) begin
      $error("the model counts %0d underruns, the case is built for %0d", n_underrun,
             want_underruns);
      errors++;
    end

    if (trip_edges && (n_stop_last == 0 || n_stop_start_end == 0 || n_stop_masked == 0 ||
        n_trip_after_end == 0)) begin
      $error("edge trips: %0d in a last cycle, %0d at T, %0d undecided next, %0d after an end",
             n_stop_last, n_stop_start_end, n_stop_masked, n_trip_after_end);
      errors++;
    end

    $display("%0d cycles: %0d layers started, %0d retired, %0d stopped, %0d pulses, %0d gaps, %0d underruns",
             cyc, n_started, n_retired, n_stopped, n_pulses, n_gaps, n_underrun);
    $display("%0d trips: %0d stops in a last cycle, %0d at T, %0d undecided next, %0d after an end",
             n_trip_sets, n_stop_last, n_stop_start_end, n_stop_masked, n_trip_after_end);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
