module tb_admission;

  `include "mpc_params.vh"

  localparam int STAGE_E_W = NUM_STAGES * E_W;
  localparam int LAYERS = 4096;
  localparam int HIST = 256;
  localparam int WINDOW_BACK = 12;
  localparam int BIAS_LATE_MAX = 2;
  localparam int FIRST_DECISION_MAX = 32;
  localparam int COPY_MAX = 8;
  localparam int RELEASE_MAX = 10;
  localparam int RELEASE_HOLD_MAX = 8;
  localparam int START_TO_ADMIT = 6;
  localparam int CHOICE_TO_CHARGE = 5;
  localparam int CHOICE_TO_ADMIT_MAX = 8;
  localparam int REACH_W = LEAD_W + 1;
  localparam int REACH_NONE = (1 << REACH_W) - 1;
  localparam int COUNT_W = E_W + 5;
  localparam longint unsigned EMAX = 64'hFFFF_FFFF_FFFF;

  // the intake never opens a descriptor in the cycle of its free, and the layers it opens in the
  // two cycles after a flush are flushed with the rest
  localparam int OPEN_AFTER_FREE = 1;
  localparam int FLUSH_OPEN_REACH = 2;

  localparam int ST_NONE = 0;
  localparam int ST_WAIT = 1;
  localparam int ST_DEFER = 2;
  localparam int ST_ADMIT = 3;
  localparam int ST_DISC = 4;

  localparam int PB_WAITING = 0;
  localparam int PB_RUNNING = 1;
  localparam int PB_ENDED = 2;
  localparam int PB_RETIRED = 3;
  localparam int PB_FREED = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // unit ports
  logic est_rec_valid;
  logic [DESC_W-1:0] est_rec_desc;
  logic [STAGE_E_W-1:0] est_rec_pulse;
  logic [STAGE_E_W-1:0] est_rec_bias;
  logic [STAGE_E_W-1:0] est_rec_kept;
  logic [REACH_W-1:0] est_rec_reach;
  logic [SEQ_W-1:0] est_rec_seq;
  logic [TAG_W-1:0] est_rec_tag;
  logic [SHOT_W-1:0] est_rec_shot;
  logic est_rec_discard;
  logic int_open_valid;
  logic [DESC_W-1:0] int_open_desc;
  logic [SEQ_W-1:0] int_cur_seq;
  logic pb_start_valid;
  logic [DESC_W-1:0] pb_start_desc;
  logic pb_end_valid;
  logic [DESC_W-1:0] pb_end_desc;
  logic pb_free_valid;
  logic [DESC_W-1:0] pb_free_desc;
  logic pb_running;
  logic [DESC_W-1:0] pb_run_desc;
  logic [LEN_W-1:0] pb_remain;
  logic [STAGE_E_W-1:0] thm_model;
  logic [STAGE_E_W-1:0] thm_pend;
  logic thm_publish;
  logic thm_bias_valid;
  logic [STAGE_E_W-1:0] thm_bias_dep;
  logic [STAGE_E_W-1:0] reg_budget;
  logic [COOLDOWN_W-1:0] reg_cooldown;
  logic [DEFER_W-1:0] reg_defer_max;
  logic reg_dec_commit_req;
  logic reg_flush;
  logic trp_set;
  logic [NUM_DESC-1:0] adm_admit;
  logic [NUM_DESC-1:0] adm_discard;
  logic adm_abort_valid;
  logic [SEQ_W-1:0] adm_abort_seq;
  logic adm_dep_valid;
  logic [STAGE_E_W-1:0] adm_dep_pulse;
  logic adm_charge_valid;
  logic [DESC_W-1:0] adm_charge_desc;
  logic [STAGE_E_W-1:0] adm_charge_bias;
  logic adm_admit_evt;
  logic adm_defer_evt;
  logic adm_abort_evt;
  logic adm_log_valid;
  logic [3:0] adm_log_kind;
  logic [3:0] adm_log_cause;
  logic [NUM_STAGES-1:0] adm_log_stages;
  logic [DEFER_W-1:0] adm_log_defers;
  logic [TAG_W-1:0] adm_log_tag;
  logic [SHOT_W-1:0] adm_log_shot;
  logic adm_commit_go;

  // the thermal stand-in keeps M + D + O from rising and bias_w within the owed bias, as a model
  // without trim does, so the budget bound of the checker may arm
  bit model_bounded = 1'b0;

  mpc_admission dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .est_rec_valid     (est_rec_valid),
      .est_rec_desc      (est_rec_desc),
      .est_rec_pulse     (est_rec_pulse),
      .est_rec_bias      (est_rec_bias),
      .est_rec_kept      (est_rec_kept),
      .est_rec_reach     (est_rec_reach),
      .est_rec_seq       (est_rec_seq),
      .est_rec_tag       (est_rec_tag),
      .est_rec_shot      (est_rec_shot),
      .est_rec_discard   (est_rec_discard),
      .int_open_valid    (int_open_valid),
      .int_open_desc     (int_open_desc),
      .int_cur_seq       (int_cur_seq),
      .pb_start_valid    (pb_start_valid),
      .pb_start_desc     (pb_start_desc),
      .pb_end_valid      (pb_end_valid),
      .pb_end_desc       (pb_end_desc),
      .pb_free_valid     (pb_free_valid),
      .pb_free_desc      (pb_free_desc),
      .pb_running        (pb_running),
      .pb_run_desc       (pb_run_desc),
      .pb_remain         (pb_remain),
      .thm_model         (thm_model),
      .thm_pend          (thm_pend),
      .thm_publish       (thm_publish),
      .thm_bias_valid    (thm_bias_valid),
      .thm_bias_dep      (thm_bias_dep),
      .reg_budget        (reg_budget),
      .reg_cooldown      (reg_cooldown),
      .reg_defer_max     (reg_defer_max),
      .reg_dec_commit_req(reg_dec_commit_req),
      .reg_flush         (reg_flush),
      .trp_set           (trp_set),
      .adm_admit         (adm_admit),
      .adm_discard       (adm_discard),
      .adm_abort_valid   (adm_abort_valid),
      .adm_abort_seq     (adm_abort_seq),
      .adm_dep_valid     (adm_dep_valid),
      .adm_dep_pulse     (adm_dep_pulse),
      .adm_charge_valid  (adm_charge_valid),
      .adm_charge_desc   (adm_charge_desc),
      .adm_charge_bias   (adm_charge_bias),
      .adm_admit_evt     (adm_admit_evt),
      .adm_defer_evt     (adm_defer_evt),
      .adm_abort_evt     (adm_abort_evt),
      .adm_log_valid     (adm_log_valid),
      .adm_log_kind      (adm_log_kind),
      .adm_log_cause     (adm_log_cause),
      .adm_log_stages    (adm_log_stages),
      .adm_log_defers    (adm_log_defers),
      .adm_log_tag       (adm_log_tag),
      .adm_log_shot      (adm_log_shot),
      .adm_commit_go     (adm_commit_go)
  );

  int errors = 0;
  int cyc = 0;
  bit running_bench = 1'b0;
  string test_name;
  int seed;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
  endtask

  // layers
  // fields written by the stimulus, indexed by layer number modulo LAYERS
  longint unsigned lay_e[LAYERS][NUM_STAGES];
  longint unsigned lay_g[LAYERS][NUM_STAGES];
  longint unsigned lay_gk[LAYERS][NUM_STAGES];
  int lay_reach[LAYERS];
  bit lay_reach_rel[LAYERS];
  int lay_reach_sent[LAYERS];
  int lay_charge[LAYERS];
  int lay_len[LAYERS];
  int lay_shot_num[LAYERS];
  int lay_tag[LAYERS];
  int lay_shot_id[LAYERS];
  bit lay_flag[LAYERS];
  int lay_close[LAYERS];
  int lay_ready[LAYERS];
  int lay_pb[LAYERS];
  int lay_start_at[LAYERS];
  int lay_end[LAYERS];
  int lay_free_delay[LAYERS];
  int lay_result[LAYERS];
  int lay_defers[LAYERS];
  bit lay_arrived[LAYERS];
  int lay_arrive_at[LAYERS];
  int lay_free_at[LAYERS];
  int desc_free_at[NUM_DESC];
  int flush_at = -100;

  int alloc_tail = 0;
  int alloc_head = 0;
  int rec_ptr = 0;
  int pb_ptr = 0;
  int last_ready = 0;

  // pending layers for the generator
  longint unsigned gen_e[$];
  longint unsigned gen_g[$];
  longint unsigned gen_gk[$];
  int gen_reach[$];
  bit gen_reach_rel[$];
  int gen_len[$];
  bit gen_new_shot[$];
  bit gen_flag[$];
  int gen_gap[$];

  int shot_num = 0;
  int shot_id = 0;
  bit shot_dropped = 1'b1;
  int gen_next = 0;
  int rec_latency_min = 3;
  int rec_latency_max = 9;
  int start_delay_max = 2;
  int free_delay_min = 0;
  int free_delay_max = 2;
  int early_retire_pct = 50;
  int same_cycle_start_pct = 30;
  bit hold_starts = 1'b0;
  bit kept_random = 1'b0;

  function automatic int idx(input int n);
    return n % LAYERS;
  endfunction

  function automatic longint unsigned rnd_energy(input longint unsigned limit);
    longint unsigned v;
    v = {$urandom(), $urandom()};
    if (limit == 0) return 0;
    return v % (limit + 1);
  endfunction

  // reach_rel makes the reach relative to the cycles left of the layer ahead when the record is
  // sent, so reach 0 lands exactly on them at an evaluation that starts in the next cycle
  task automatic push_kept(input longint unsigned e[NUM_STAGES],
                           input longint unsigned g[NUM_STAGES],
                           input longint unsigned gk[NUM_STAGES], input int reach,
                           input bit reach_rel, input int len, input bit new_shot, input bit flag,
                           input int gap);
    for (int s = 0; s < NUM_STAGES; s++) begin
      gen_e.push_back(e[s]);
      gen_g.push_back(g[s]);
      gen_gk.push_back(gk[s]);
    end
    gen_reach.push_back(reach);
    gen_reach_rel.push_back(reach_rel);
    gen_len.push_back(len);
    gen_new_shot.push_back(new_shot);
    gen_flag.push_back(flag);
    gen_gap.push_back(gap);
  endtask

  // GK equals G and the reach is out of range unless the random kept estimates are on
  task automatic push_layer(input longint unsigned e[NUM_STAGES],
                            input longint unsigned g[NUM_STAGES], input int len, input bit new_shot,
                            input bit flag, input int gap);
    longint unsigned gk[NUM_STAGES];
    int reach;
    reach = REACH_NONE;
    for (int s = 0; s < NUM_STAGES; s++) gk[s] = g[s];
    if (kept_random) begin
      for (int s = 0; s < NUM_STAGES; s++) gk[s] = ($urandom_range(0, 3) == 0) ? g[s] : rnd_energy(g[s]);
      case ($urandom_range(0, 7))
        0: reach = REACH_NONE;
        1: reach = 0;
        default: reach = $urandom_range(1, 50);
      endcase
    end
    push_kept(e, g, gk, reach, 1'b0, len, new_shot, flag, gap);
  endtask

  task automatic push_flat(input longint unsigned e, input longint unsigned g, input int len,
                           input bit new_shot);
    longint unsigned ev[NUM_STAGES];
    longint unsigned gv[NUM_STAGES];
    for (int s = 0; s < NUM_STAGES; s++) begin
      ev[s] = e;
      gv[s] = g;
    end
    push_layer(ev, gv, len, new_shot, 1'b0, 0);
  endtask

  task automatic drop_shot_in_generator();
    shot_dropped = 1'b1;
    while (gen_len.size() > 0 && !gen_new_shot[0]) begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        void'(gen_e.pop_front());
        void'(gen_g.pop_front());
        void'(gen_gk.pop_front());
      end
      void'(gen_reach.pop_front());
      void'(gen_reach_rel.pop_front());
      void'(gen_len.pop_front());
      void'(gen_new_shot.pop_front());
      void'(gen_flag.pop_front());
      void'(gen_gap.pop_front());
    end
  endtask

  // thermal and registers
  longint unsigned th_m[NUM_STAGES];
  longint unsigned th_d[NUM_STAGES];
  longint unsigned budget[NUM_STAGES];
  int cooldown = 16;
  int defer_max = 4;
  longint unsigned act_budget[NUM_STAGES];
  int act_cooldown = 16;
  int act_defer_max = 4;
  bit commit_req = 1'b0;
  bit copy_due = 1'b0;
  longint unsigned copy_budget[NUM_STAGES];
  int copy_cooldown;
  int copy_defer_max;
  bit publish_req = 1'b0;
  longint unsigned publish_m[NUM_STAGES];
  bit bias_req = 1'b0;
  longint unsigned bias_v[NUM_STAGES];
  bit trip_req = 1'b0;
  bit flush_req = 1'b0;
  int trip_hold = 0;

  // random activity switches
  bit rand_thermal = 1'b0;
  bit rand_events = 1'b0;
  bit rand_regs = 1'b0;
  int trip_rate = 0;
  int flush_rate = 0;

  // stand-in state
  int run_id = -1;
  int last_end_cycle = -1;
  bit prev_dep_valid = 1'b0;
  longint unsigned prev_dep[NUM_STAGES];
  bit prev_bias_valid = 1'b0;
  longint unsigned prev_bias[NUM_STAGES];

  function automatic longint unsigned field(input logic [STAGE_E_W-1:0] v, input int s);
    return longint'(v[s*E_W+:E_W]);
  endfunction

  // drive cycle cyc + 1
  always @(negedge clk) begin
    int n;
    bit started;
    int run_seen;
    n = cyc + 1;
    est_rec_valid <= 1'b0;
    int_open_valid <= 1'b0;
    pb_start_valid <= 1'b0;
    pb_end_valid <= 1'b0;
    pb_free_valid <= 1'b0;
    thm_publish <= 1'b0;
    thm_bias_valid <= 1'b0;
    reg_flush <= 1'b0;
    trp_set <= 1'b0;
    if (running_bench) begin
      // pending deposits
      if (prev_dep_valid) for (int s = 0; s < NUM_STAGES; s++) th_d[s] += prev_dep[s];
      if (prev_bias_valid) for (int s = 0; s < NUM_STAGES; s++) th_d[s] += prev_bias[s];
      prev_dep_valid = adm_dep_valid;
      for (int s = 0; s < NUM_STAGES; s++) prev_dep[s] = field(adm_dep_pulse, s);
      prev_bias_valid = 1'b0;

      // random thermal activity
      if (rand_thermal) begin
        if (n % 64 == 5) begin
          publish_req = 1'b1;
          for (int s = 0; s < NUM_STAGES; s++) begin
            if (model_bounded) publish_m[s] = rnd_energy(th_m[s] + th_d[s] - th_d[s] / 2);
            else publish_m[s] = rnd_energy(budget[s] / 2);
          end
        end
        if (n % 64 == 20) begin
          bias_req = 1'b1;
          for (int s = 0; s < NUM_STAGES; s++) begin
            if (model_bounded) bias_v[s] = rnd_energy(ob_total(s));
            else bias_v[s] = ($urandom_range(0, 3) == 0) ? rnd_energy(2000000) : rnd_energy(100000);
          end
        end
      end
      if (publish_req) begin
        publish_req = 1'b0;
        thm_publish <= 1'b1;
        for (int s = 0; s < NUM_STAGES; s++) begin
          th_m[s] = publish_m[s];
          if (rand_thermal) th_d[s] = th_d[s] / 2;
          if (th_d[s] > EMAX) th_d[s] = EMAX;
        end
      end
      if (bias_req) begin
        bias_req = 1'b0;
        thm_bias_valid <= 1'b1;
        prev_bias_valid = 1'b1;
        for (int s = 0; s < NUM_STAGES; s++) begin
          if (bias_v[s] > EMAX) bias_v[s] = EMAX;
          prev_bias[s] = bias_v[s];
        end
      end
      for (int s = 0; s < NUM_STAGES; s++) begin
        if (th_d[s] > EMAX) th_d[s] = EMAX;
        thm_model[s*E_W+:E_W] <= th_m[s][E_W-1:0];
        thm_pend[s*E_W+:E_W] <= th_d[s][E_W-1:0];
        thm_bias_dep[s*E_W+:E_W] <= prev_bias[s][E_W-1:0];
      end

      // register copy at the end of a cycle with adm_commit_go, seen here in the next one; a
      // shadow write in the copy cycle reaches the shadow only
      if (copy_due) begin
        for (int s = 0; s < NUM_STAGES; s++) act_budget[s] = copy_budget[s];
        act_cooldown = copy_cooldown;
        act_defer_max = copy_defer_max;
        commit_req = 1'b0;
        copy_due = 1'b0;
      end
      if (adm_commit_go) begin
        for (int s = 0; s < NUM_STAGES; s++) copy_budget[s] = budget[s];
        copy_cooldown = cooldown;
        copy_defer_max = defer_max;
        copy_due = 1'b1;
      end

      // random register activity
      if (rand_regs && !copy_due && $urandom_range(0, 299) == 0) begin
        for (int s = 0; s < NUM_STAGES; s++) budget[s] = 64'd1000000 + rnd_energy(3000000);
        if ($urandom_range(0, 3) == 0) defer_max = $urandom_range(0, 4);
        if ($urandom_range(0, 3) == 0) cooldown = $urandom_range(0, 90);
        commit_req = 1'b1;
      end
      for (int s = 0; s < NUM_STAGES; s++) reg_budget[s*E_W+:E_W] <= act_budget[s][E_W-1:0];
      reg_cooldown <= act_cooldown[COOLDOWN_W-1:0];
      reg_defer_max <= act_defer_max[DEFER_W-1:0];
      reg_dec_commit_req <= commit_req;

      // trips and flushes
      if (rand_events && trip_rate != 0 && trip_hold == 0 && $urandom_range(1, trip_rate) == 1)
        trip_req = 1'b1;
      if (rand_events && flush_rate != 0 && $urandom_range(1, flush_rate) == 1) flush_req = 1'b1;
      if (trip_hold > 0) trip_hold--;

      // playback: end of the running layer
      run_seen = run_id;
      if (run_id >= 0 && lay_end[idx(run_id)] == n) begin
        pb_end_valid <= 1'b1;
        pb_end_desc  <= run_id[DESC_W-1:0];
        lay_pb[idx(run_id)] = PB_ENDED;
        last_end_cycle = n;
        run_id = -1;
      end

      // playback: retire or start the head
      while (pb_ptr < alloc_tail && lay_pb[idx(pb_ptr)] != PB_WAITING) pb_ptr++;
      started = 1'b0;
      if (pb_ptr < alloc_tail) begin
        int h;
        int d;
        h = idx(pb_ptr);
        d = pb_ptr % NUM_DESC;
        if ((lay_flag[h] && n > lay_close[h] && (lay_arrived[h] || $urandom_range(
                0, 99
            ) < early_retire_pct)) || adm_discard[d]) begin
          lay_pb[h] = PB_RETIRED;
        end else if (adm_admit[d] && !hold_starts && run_id < 0 && last_end_cycle < n && trip_hold == 0 &&
                     (!trip_req || $urandom_range(
                0, 99
            ) < same_cycle_start_pct)) begin
          if (lay_start_at[h] < 0) lay_start_at[h] = n + $urandom_range(0, start_delay_max);
          if (n >= lay_start_at[h]) begin
            pb_start_valid <= 1'b1;
            pb_start_desc  <= d[DESC_W-1:0];
            lay_pb[h] = PB_RUNNING;
            lay_end[h] = n + lay_len[h] - 1;
            started = 1'b1;
            run_seen = pb_ptr;
            if (lay_len[h] == 1) begin
              pb_end_valid <= 1'b1;
              pb_end_desc  <= d[DESC_W-1:0];
              lay_pb[h] = PB_ENDED;
              last_end_cycle = n;
            end else begin
              run_id = pb_ptr;
            end
          end
        end
      end

      // trip stops the running layer in the next cycle
      if (trip_req) begin
        trip_req = 1'b0;
        trp_set <= 1'b1;
        trip_hold = $urandom_range(3, 30);
        if (run_id >= 0 && lay_end[idx(run_id)] > n + 1) lay_end[idx(run_id)] = n + 1;
      end

      // running layer and the cycles it has left after this one
      pb_running <= run_seen >= 0;
      pb_run_desc <= (run_seen >= 0) ? run_seen[DESC_W-1:0] : '0;
      pb_remain <= (run_seen >= 0) ? LEN_W'(lay_end[idx(run_seen)] - n) : '0;
      if (flush_req) begin
        flush_req = 1'b0;
        reg_flush <= 1'b1;
        drop_shot_in_generator();
        gen_next = n + 1;
        flush_at = n;
      end

      // playback: free in order
      if (alloc_head < alloc_tail) begin
        int h;
        h = idx(alloc_head);
        if (lay_pb[h] == PB_RETIRED ||
            (lay_pb[h] == PB_ENDED && n >= lay_end[h] + lay_free_delay[h])) begin
          pb_free_valid <= 1'b1;
          pb_free_desc  <= alloc_head[DESC_W-1:0];
          lay_pb[h] = PB_FREED;
          lay_free_at[h] = n;
          desc_free_at[alloc_head%NUM_DESC] = n;
          alloc_head++;
        end
      end

      // intake reacts to an abort of its current shot
      if (adm_abort_valid && adm_abort_seq == shot_num[SEQ_W-1:0]) drop_shot_in_generator();

      // generator
      if (gen_len.size() > 0 && alloc_tail - alloc_head < NUM_DESC && n >= gen_next &&
          n >= desc_free_at[alloc_tail%NUM_DESC] + OPEN_AFTER_FREE) begin
        int h;
        h = idx(alloc_tail);
        if (gen_new_shot[0] || shot_dropped) begin
          shot_num++;
          shot_id = $urandom_range(0, 65535);
          shot_dropped = 1'b0;
        end
        for (int s = 0; s < NUM_STAGES; s++) begin
          lay_e[h][s]  = gen_e.pop_front();
          lay_g[h][s]  = gen_g.pop_front();
          lay_gk[h][s] = gen_gk.pop_front();
        end
        lay_reach[h] = gen_reach.pop_front();
        lay_reach_rel[h] = gen_reach_rel.pop_front();
        lay_charge[h] = -1;
        lay_len[h] = gen_len.pop_front();
        void'(gen_new_shot.pop_front());
        lay_flag[h] = gen_flag.pop_front() || n <= flush_at + FLUSH_OPEN_REACH;
        gen_next = n + 1 + gen_gap.pop_front();
        lay_shot_num[h] = shot_num;
        lay_shot_id[h] = shot_id;
        lay_tag[h] = $urandom_range(0, 65535);
        lay_close[h] = n;
        lay_ready[h] = n + $urandom_range(rec_latency_min, rec_latency_max);
        if (lay_ready[h] <= last_ready) lay_ready[h] = last_ready + 1;
        last_ready = lay_ready[h];
        lay_pb[h] = PB_WAITING;
        lay_start_at[h] = -1;
        lay_end[h] = -1;
        lay_free_delay[h] = $urandom_range(free_delay_min, free_delay_max);
        lay_result[h] = ST_NONE;
        lay_defers[h] = 0;
        lay_arrived[h] = 1'b0;
        lay_arrive_at[h] = -1;
        lay_free_at[h] = -1;
        int_open_valid <= 1'b1;
        int_open_desc  <= alloc_tail[DESC_W-1:0];
        alloc_tail++;
      end
      int_cur_seq <= shot_num[SEQ_W-1:0];

      // estimator records in order
      if (rec_ptr < alloc_tail && lay_ready[idx(rec_ptr)] <= n) begin
        int h;
        int reach;
        h = idx(rec_ptr);
        reach = lay_reach[h];
        if (lay_reach_rel[h] && rec_ptr > 0 && lay_end[idx(rec_ptr - 1)] >= n)
          reach += lay_end[idx(rec_ptr - 1)] - n;
        if (reach > REACH_NONE) reach = REACH_NONE;
        lay_reach_sent[h] = reach;
        est_rec_valid <= 1'b1;
        est_rec_desc  <= rec_ptr[DESC_W-1:0];
        for (int s = 0; s < NUM_STAGES; s++) begin
          est_rec_pulse[s*E_W+:E_W] <= lay_e[h][s][E_W-1:0];
          est_rec_bias[s*E_W+:E_W]  <= lay_g[h][s][E_W-1:0];
          est_rec_kept[s*E_W+:E_W]  <= lay_gk[h][s][E_W-1:0];
        end
        est_rec_reach <= REACH_W'(reach);
        est_rec_seq <= lay_shot_num[h][SEQ_W-1:0];
        est_rec_tag <= lay_tag[h][TAG_W-1:0];
        est_rec_shot <= lay_shot_id[h][SHOT_W-1:0];
        est_rec_discard <= lay_flag[h];
        lay_arrived[h]   = 1'b1;
        lay_arrive_at[h] = n;
        rec_ptr++;
      end
    end
  end

  // reference model
  int m_id[NUM_DESC];
  int m_state[NUM_DESC];
  bit m_started[NUM_DESC];
  bit m_owing[NUM_DESC];
  longint unsigned m_g[NUM_DESC][NUM_STAGES];
  longint unsigned m_gk[NUM_DESC][NUM_STAGES];
  longint unsigned m_charged[NUM_DESC][NUM_STAGES];
  int m_reach[NUM_DESC];
  int m_eval_start[NUM_DESC];
  int m_defers[NUM_DESC];
  int m_arrive[NUM_DESC];
  int m_ready[NUM_DESC];
  int m_defer_cycle[NUM_DESC];
  int m_cool[NUM_DESC];
  bit [NUM_DESC-1:0] exp_admit = '0;
  bit [NUM_DESC-1:0] exp_discard = '0;
  int und_q[$];
  longint unsigned mo[NUM_STAGES];
  longint unsigned bias_late[NUM_STAGES];

  // bias owed by granted layers, in stream order
  typedef struct {
    int desc;
    bit freed;
    int after;
    longint unsigned rem[NUM_STAGES];
  } owed_bias_t;
  owed_bias_t ob_q[$];
  int bias_since_free = 0;
  int commit_start = -1;
  int last_commit_req = -100;
  bit prev_commit_req = 1'b0;
  int count_commit = 0;
  int max_commit_latency = 0;
  int count_bound_cycles = 0;
  int count_cover_checks = 0;
  int count_retire = 0;
  int count_take_past_front = 0;
  int bias_late_until = -1;
  int m_run = -1;
  bit dep_pend = 1'b0;
  int dep_desc = 0;
  int last_abort_shot = 0;
  int last_rec_shot_id = 0;
  int last_release = -100;
  bit exp_dep = 1'b0;
  longint unsigned exp_dep_e[NUM_STAGES];
  int quiet_count = 0;
  int max_first_latency = 0;
  int count_admit = 0;
  int count_defer = 0;
  int count_abort = 0;
  int count_admit_evt = 0;
  int count_defer_evt = 0;
  int count_abort_evt = 0;
  int count_arrival_discard = 0;
  int count_release = 0;
  int race_admit = 0;
  int race_arrival = 0;
  int race_bias_end = 0;
  int race_bias_start = 0;
  int count_skip = 0;
  int count_flight_discard = 0;
  int count_abort_pair = 0;
  int count_reuse = 0;
  int count_reuse_discarded = 0;
  int count_charge_kept = 0;
  int count_charge_full = 0;
  int max_admit_latency = 0;

  // evaluation stage hit by the last trip: 1 start, 2 to 5 stages one to four, 6 admit applied
  int trip_stage = 0;
  int trip_defers = 0;
  int trip_cycle = -1;
  int admit_cycle[NUM_DESC];

  // owed pulse energy of the layers discarded by a watched flush, in descriptor order
  bit watch_release = 1'b0;
  int watch_cycle = -1;
  int watch_count = 0;
  longint unsigned watch_e[NUM_DESC][NUM_STAGES];
  int watch_checked = 0;
  int watch_clear = -1;

  // history of what the unit could have sampled
  longint unsigned h_m[HIST][NUM_STAGES];
  longint unsigned h_d[HIST][NUM_STAGES];
  longint unsigned h_b[HIST][NUM_STAGES];
  longint unsigned h_o[HIST][NUM_STAGES];
  longint unsigned h_late[HIST][NUM_STAGES];
  bit h_pub[HIST];
  bit [NUM_DESC-1:0] h_kept[HIST];
  int h_cool[HIST];
  int h_dmax[HIST];

  // expected log entries and abort pulses
  localparam int EXP_SLOTS = 64;
  bit x_valid[EXP_SLOTS];
  logic [3:0] x_kind[EXP_SLOTS];
  logic [3:0] x_cause[EXP_SLOTS];
  bit [15:0] x_masks[EXP_SLOTS];
  int x_defers[EXP_SLOTS];
  int x_tag[EXP_SLOTS];
  int x_shot[EXP_SLOTS];
  int x_time[EXP_SLOTS];
  bit a_valid[EXP_SLOTS];
  int a_seq[EXP_SLOTS];
  int a_time[EXP_SLOTS];

  task automatic expect_log(input logic [3:0] kind, input logic [3:0] cause, input bit [15:0] masks,
                            input int defers, input int tag, input int shot, input int time_at);
    for (int i = 0; i < EXP_SLOTS; i++) begin
      if (!x_valid[i]) begin
        x_valid[i] = 1'b1;
        x_kind[i] = kind;
        x_cause[i] = cause;
        x_masks[i] = masks;
        x_defers[i] = defers;
        x_tag[i] = tag;
        x_shot[i] = shot;
        x_time[i] = time_at;
        return;
      end
    end
    fail("expected log list overflow");
  endtask

  task automatic expect_abort(input int seq, input int time_at);
    for (int i = 0; i < EXP_SLOTS; i++) begin
      if (!a_valid[i]) begin
        a_valid[i] = 1'b1;
        a_seq[i]   = seq % 256;
        a_time[i]  = time_at;
        return;
      end
    end
    fail("expected abort list overflow");
  endtask

  // outcome of one evaluation sampled in cycle t: bit 4 set when admitted, else the stage mask;
  // late takes O as it was before a bias subtraction that may still be on its way
  function automatic int outcome(input int desc, input int t, input bit late);
    int mask;
    int h;
    bit kept;
    h = t % HIST;
    kept = h_kept[(t-1)%HIST][desc];
    mask = 0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      longint unsigned p;
      p = h_m[h][s] + h_d[h][s] + h_o[h][s] + lay_e[idx(m_id[desc])][s] +
          (kept ? m_gk[desc][s] : m_g[desc][s]);
      if (late) p += h_late[h][s];
      if (p > h_b[h][s]) mask |= 1 << s;
    end
    return (mask == 0) ? 16 : mask;
  endfunction

  // outcomes the unit may legally have reached for the head decided in cycle v
  function automatic bit [16:0] candidates(input int desc, input int v);
    bit [16:0] set;
    int lo;
    set = '0;
    lo  = m_ready[desc];
    if (v - WINDOW_BACK > lo) lo = v - WINDOW_BACK;
    for (int t = lo; t <= v - 2; t++) begin
      bit ok;
      ok = 1'b1;
      if (m_state[desc] == ST_DEFER) begin
        bit published;
        published = 1'b0;
        for (int p = m_defer_cycle[desc]; p < t; p++) if (h_pub[p%HIST]) published = 1'b1;
        ok = published && (t >= m_defer_cycle[desc] + m_cool[desc]);
      end
      if (ok) begin
        set[outcome(desc, t, 1'b0)] = 1'b1;
        set[outcome(desc, t, 1'b1)] = 1'b1;
      end
    end
    return set;
  endfunction

  // GK is charged when the layer just ahead in the stream is admitted and either has not started
  // or has at least the reach of cycles left, this one included
  function automatic bit model_kept(input int desc);
    int p;
    p = (desc + NUM_DESC - 1) % NUM_DESC;
    if (!exp_admit[p] || m_id[p] != m_id[desc] - 1) return 1'b0;
    if (pb_running && int'(pb_run_desc) == p) return int'(pb_remain) + 1 >= m_reach[desc];
    return !m_started[p];
  endfunction

  task automatic remove_undecided(input int desc, input int now);
    for (int i = 0; i < und_q.size(); i++) begin
      if (und_q[i] == desc) begin
        und_q.delete(i);
        if (i == 0 && und_q.size() > 0 && m_ready[und_q[0]] < now) m_ready[und_q[0]] = now;
        return;
      end
    end
  endtask

  function automatic longint unsigned ob_total(input int s);
    longint unsigned total;
    total = 0;
    foreach (ob_q[i]) total += ob_q[i].rem[s];
    return total;
  endfunction

  // bias granted with an admit joins the back of the queue
  task automatic grant_owed(input int desc);
    owed_bias_t entry;
    m_owing[desc] = 1'b1;
    for (int s = 0; s < NUM_STAGES; s++) begin
      mo[s] += lay_e[idx(m_id[desc])][s];
      entry.rem[s] = m_charged[desc][s];
    end
    entry.desc  = desc;
    entry.freed = 1'b0;
    entry.after = 0;
    ob_q.push_back(entry);
  endtask

  task automatic free_owed(input int desc);
    foreach (ob_q[i]) begin
      if (ob_q[i].desc == desc && !ob_q[i].freed) begin
        ob_q[i].freed = 1'b1;
        return;
      end
    end
  endtask

  // bias_w is taken from the front, then every layer freed two bias_w ago leaves with its rest
  task automatic take_owed(input int now);
    int last;
    for (int s = 0; s < NUM_STAGES; s++) begin
      longint unsigned want;
      want = field(thm_bias_dep, s);
      bias_late[s] = 0;
      foreach (ob_q[i]) begin
        longint unsigned part;
        part = (want < ob_q[i].rem[s]) ? want : ob_q[i].rem[s];
        if (part != 0 && i > 0 && ob_q[0].rem[s] == 0) count_take_past_front++;
        ob_q[i].rem[s] -= part;
        want -= part;
        bias_late[s] += part;
      end
    end
    last = -1;
    foreach (ob_q[i]) begin
      if (ob_q[i].freed) begin
        ob_q[i].after++;
        if (ob_q[i].after >= 2) last = i;
      end
    end
    for (int i = 0; i <= last; i++) begin
      for (int s = 0; s < NUM_STAGES; s++) bias_late[s] += ob_q[0].rem[s];
      void'(ob_q.pop_front());
      count_retire++;
    end
    bias_late_until = now + BIAS_LATE_MAX;
  endtask

  task automatic release_owed(input int desc, input int now, input bit discarded);
    if (m_owing[desc]) begin
      for (int s = 0; s < NUM_STAGES; s++) mo[s] -= lay_e[idx(m_id[desc])][s];
      m_owing[desc] = 1'b0;
      if (discarded) begin
        last_release = now;
        count_release++;
      end
    end
  endtask

  task automatic model_discard(input int desc, input int now);
    release_owed(desc, now + 1, 1'b1);
    if (m_state[desc] == ST_ADMIT) exp_admit[desc] = 1'b0;
    else remove_undecided(desc, now + 1);
    m_state[desc] = ST_DISC;
    exp_discard[desc] = 1'b1;
    lay_result[idx(m_id[desc])] = ST_DISC;
  endtask

  // a layer opened by cycle c whose record had not arrived and which was not freed by then
  function automatic bit in_flight(input int id, input int c);
    int h;
    h = idx(id);
    if (id >= alloc_tail || lay_close[h] > c) return 1'b0;
    if (lay_arrived[h] && lay_arrive_at[h] < c) return 1'b0;
    return !(lay_pb[h] == PB_FREED && lay_free_at[h] <= c);
  endfunction

  function automatic int shot_at(input int desc);
    return lay_shot_num[idx(m_id[desc])];
  endfunction

  // a layer in flight in the shot of the head, not yet discarded
  function automatic bit flight_of(input int id, input int head, input int c);
    return in_flight(id, c) && !exp_discard[id%NUM_DESC] && lay_shot_num[idx(id)] == shot_at(head);
  endfunction

  // layers of a flushed or aborted shot are discarded before their records arrive
  task automatic discard_in_flight(input bit every, input int shot, input int c);
    for (int id = alloc_head; id < alloc_tail; id++) begin
      if (in_flight(id, c) && (every || lay_shot_num[idx(id)] == shot)) begin
        exp_discard[id%NUM_DESC] = 1'b1;
        lay_result[idx(id)] = ST_DISC;
        count_flight_discard++;
      end
    end
  endtask

  function automatic bit first_decision(input int desc);
    return m_state[desc] == ST_WAIT;
  endfunction

  // a decision group copy may hold the evaluation for up to COPY_MAX cycles
  function automatic int first_limit(input int since);
    return FIRST_DECISION_MAX + ((last_commit_req >= since - COPY_MAX) ? COPY_MAX : 0);
  endfunction

  task automatic note_first_decision(input int desc, input int v);
    int latency;
    latency = v - m_ready[desc];
    if (latency > max_first_latency) max_first_latency = latency;
    if (latency > first_limit(m_ready[desc]))
      fail($sformatf("first decision on desc %0d took %0d cycles", desc, latency));
  endtask

  always @(posedge clk) begin
    if (running_bench) begin
      bit [NUM_DESC-1:0] new_admit;
      bit [NUM_DESC-1:0] new_discard;
      int k;
      int hs;
      cyc++;
      k = cyc;
      hs = k % HIST;

      // unit decisions visible in this cycle
      new_admit = adm_admit & ~exp_admit;
      if (new_admit != 0) begin
        int h;
        bit [16:0] cand;
        h = (und_q.size() > 0) ? und_q[0] : -1;
        if (h < 0 || new_admit != (8'd1 << h)) begin
          fail($sformatf("admit %b out of stream order (head %0d)", new_admit, h));
        end else begin
          cand = candidates(h, k);
          if (!cand[16])
            fail($sformatf("desc %0d admitted without a passing sample (%b)", h, cand));
          if (first_decision(h)) note_first_decision(h, k);
          if (k - m_eval_start[h] > max_admit_latency) max_admit_latency = k - m_eval_start[h];
          if (k - m_eval_start[h] > CHOICE_TO_ADMIT_MAX)
            fail($sformatf("desc %0d admitted %0d cycles after its evaluation started", h,
                           k - m_eval_start[h]));
          m_state[h] = ST_ADMIT;
          admit_cycle[h] = k;
          exp_admit[h] = 1'b1;
          lay_result[idx(m_id[h])] = ST_ADMIT;
          remove_undecided(h, k);
          expect_log(LOG_KIND_ADMIT, CAUSE_BUDGET, 16'h0001, m_defers[h], lay_tag[idx(m_id[h])],
                     lay_shot_id[idx(m_id[h])], k);
          count_admit++;
        end
      end
      if ($countones(new_admit) != (adm_admit_evt ? 1 : 0))
        fail("admit event does not match the admit bits");

      if (adm_defer_evt) begin
        int h;
        bit [16:0] cand;
        h = (und_q.size() > 0) ? und_q[0] : -1;
        if (h < 0) begin
          fail("deferral with no layer waiting");
        end else begin
          cand = candidates(h, k);
          if (cand[15:0] == 0) fail($sformatf("desc %0d deferred without a failing sample", h));
          if (m_defers[h] >= h_dmax[(k-1)%HIST])
            fail($sformatf("desc %0d deferred past DEFER_MAX", h));
          if (first_decision(h)) note_first_decision(h, k);
          m_defers[h]++;
          lay_defers[idx(m_id[h])] = m_defers[h];
          m_state[h] = ST_DEFER;
          m_defer_cycle[h] = k;
          m_cool[h] = h_cool[(k-1)%HIST];
          m_ready[h] = k;
          expect_log(LOG_KIND_DEFER, CAUSE_BUDGET, cand[15:0], m_defers[h], lay_tag[idx(m_id[h])],
                     lay_shot_id[idx(m_id[h])], k);
          count_defer++;
        end
      end

      new_discard = adm_discard & ~exp_discard;
      if (new_discard != 0) begin
        int h;
        bit [NUM_DESC-1:0] want;
        bit [16:0] cand;
        h = (und_q.size() > 0) ? und_q[0] : -1;
        want = '0;
        if (h >= 0) begin
          foreach (und_q[i])
          if (lay_shot_num[idx(m_id[und_q[i]])] == lay_shot_num[idx(m_id[h])])
            want[und_q[i]] = 1'b1;
          for (int id = alloc_head; id < alloc_tail; id++) begin
            if (flight_of(id, h, k - 1)) want[id%NUM_DESC] = 1'b1;
          end
        end
        if (h < 0 || new_discard != want) begin
          fail($sformatf("unexpected discard %b (budget abort would be %b)", new_discard, want));
          exp_discard |= new_discard;
        end else begin
          int shot_of;
          cand = candidates(h, k);
          if (cand[15:0] == 0) fail($sformatf("desc %0d aborted without a failing sample", h));
          if (m_defers[h] < h_dmax[(k-1)%HIST])
            fail($sformatf("desc %0d aborted before DEFER_MAX", h));
          if (first_decision(h)) note_first_decision(h, k);
          expect_log(LOG_KIND_ABORT, CAUSE_BUDGET, cand[15:0], m_defers[h], lay_tag[idx(m_id[h])],
                     lay_shot_id[idx(m_id[h])], k);
          shot_of = lay_shot_num[idx(m_id[h])];
          expect_abort(shot_of, k);
          if (shot_of > last_abort_shot) last_abort_shot = shot_of;
          for (int d = 0; d < NUM_DESC; d++) begin
            if (want[d] && m_state[d] inside {ST_WAIT, ST_DEFER} && shot_at(d) == shot_of)
              model_discard(d, k - 1);
          end
          discard_in_flight(1'b0, shot_of, k - 1);
          count_abort++;
        end
      end

      // history for later evaluations
      for (int s = 0; s < NUM_STAGES; s++) begin
        h_m[hs][s] = field(thm_model, s);
        h_d[hs][s] = field(thm_pend, s);
        h_b[hs][s] = field(reg_budget, s);
        h_o[hs][s] = mo[s] + ob_total(s);
        h_late[hs][s] = (k <= bias_late_until) ? bias_late[s] : 0;
      end
      for (int d = 0; d < NUM_DESC; d++) h_kept[hs][d] = model_kept(d);
      if (dut.adm_eval_start) m_eval_start[dut.adm_head_q] = k;
      h_pub[hs]  = thm_publish;
      h_cool[hs] = int'(reg_cooldown);
      h_dmax[hs] = int'(reg_defer_max);

      // owed energy against the model, the pulse part except just after a release
      for (int s = 0; s < NUM_STAGES; s++) begin
        longint unsigned owed_bias;
        owed_bias = bias_owed(s);
        if (k - last_release > 16 && owed_pulse(s) != mo[s])
          fail($sformatf("owed pulse energy stage %0d is %0d, model %0d", s, owed_pulse(s), mo[s]));
        if (owed_bias != ob_total(
                s
            ) && !(k <= bias_late_until && owed_bias == ob_total(
                s
            ) + bias_late[s]))
          fail($sformatf("owed bias stage %0d is %0d, model %0d", s, owed_bias, ob_total(s)));
      end

      // one watched layer leaves the owed pulse energy per cycle from the third cycle on
      if (watch_cycle >= 0 && k > watch_cycle && k <= watch_cycle + RELEASE_MAX + 2) begin
        int gone;
        bit clear;
        gone = k - watch_cycle - 2;
        if (gone < 0) gone = 0;
        if (gone > watch_count) gone = watch_count;
        clear = 1'b1;
        for (int s = 0; s < NUM_STAGES; s++) begin
          longint unsigned want;
          longint unsigned owed;
          want = mo[s];
          owed = owed_pulse(s);
          for (int i = gone; i < watch_count; i++) want += watch_e[i][s];
          if (owed != want)
            fail($sformatf(
                 "release: stage %0d owes %0d in cycle %0d after the flush, wanted %0d",
                 s,
                 owed,
                 k - watch_cycle,
                 want
                 ));
          if (owed != mo[s]) clear = 1'b0;
        end
        if (clear && watch_clear < 0) watch_clear = k - watch_cycle;
        if (!clear && k >= watch_cycle + RELEASE_MAX)
          fail($sformatf(
               "release: discarded energy still owed %0d cycles after the flush", k - watch_cycle));
        watch_checked++;
      end

      // charged bias estimate, as chosen in the evaluation's first cycle
      if (adm_charge_valid) begin
        int d;
        bit kept;
        d = int'(adm_charge_desc);
        kept = h_kept[(k-CHOICE_TO_CHARGE)%HIST][d];
        if (k - m_eval_start[d] != CHOICE_TO_CHARGE)
          fail($sformatf("desc %0d charged %0d cycles after its evaluation started", d,
                         k - m_eval_start[d]));
        for (int s = 0; s < NUM_STAGES; s++) begin
          m_charged[d][s] = kept ? m_gk[d][s] : m_g[d][s];
          if (field(adm_charge_bias, s) != m_charged[d][s])
            fail($sformatf("desc %0d stage %0d charged %0d, model %0d (%s)", d, s,
                           field(adm_charge_bias, s), m_charged[d][s], kept ? "GK" : "G"));
        end
        lay_charge[idx(m_id[d])] = kept;
        if (kept) count_charge_kept++;
        else count_charge_full++;
      end
      if (adm_charge_valid != dut.own_add_apply || adm_charge_desc != dut.own_add_desc)
        fail("charge does not follow the grant of the owed bias");

      // decision bits
      if (adm_admit != exp_admit) fail($sformatf("admit bits %b, model %b", adm_admit, exp_admit));
      if (adm_discard != exp_discard)
        fail($sformatf("discard bits %b, model %b", adm_discard, exp_discard));

      // deposits
      if (adm_dep_valid != exp_dep)
        fail($sformatf("deposit valid %0b, model %0b", adm_dep_valid, exp_dep));
      if (exp_dep && adm_dep_valid) begin
        for (int s = 0; s < NUM_STAGES; s++)
        if (field(adm_dep_pulse, s) != exp_dep_e[s]) fail($sformatf("deposit stage %0d wrong", s));
      end
      exp_dep = 1'b0;

      // log entries and abort pulses
      if (adm_log_valid) begin
        bit found;
        found = 1'b0;
        for (int i = 0; i < EXP_SLOTS && !found; i++) begin
          if (x_valid[i] && x_time[i] <= k && x_kind[i] == adm_log_kind && x_cause[i] == adm_log_cause &&
              x_masks[i][adm_log_stages] && x_defers[i] == int'(adm_log_defers) && x_tag[i] == int'(adm_log_tag) &&
              x_shot[i] == int'(adm_log_shot)) begin
            x_valid[i] = 1'b0;
            found = 1'b1;
          end
        end
        if (!found)
          fail($sformatf(
               "unexpected log entry kind %0d cause %0d stages %b defers %0d tag %h shot %h",
               adm_log_kind,
               adm_log_cause,
               adm_log_stages,
               adm_log_defers,
               adm_log_tag,
               adm_log_shot
               ));
      end
      for (int i = 0; i < EXP_SLOTS; i++) begin
        if (x_valid[i] && x_time[i] < k - 4) begin
          fail($sformatf(
               "missing log entry kind %0d cause %0d from cycle %0d",
               x_kind[i],
               x_cause[i],
               x_time[i]
               ));
          x_valid[i] = 1'b0;
        end
      end
      if (adm_abort_valid) begin
        bit found;
        found = 1'b0;
        for (int i = 0; i < EXP_SLOTS && !found; i++) begin
          if (a_valid[i] && a_time[i] <= k && a_seq[i] == int'(adm_abort_seq)) begin
            a_valid[i] = 1'b0;
            found = 1'b1;
          end
        end
        if (!found) fail($sformatf("unexpected abort of seq %0d", adm_abort_seq));
      end
      for (int i = 0; i < EXP_SLOTS; i++) begin
        if (a_valid[i] && a_time[i] < k - 4) begin
          fail($sformatf("missing abort of seq %0d from cycle %0d", a_seq[i], a_time[i]));
          a_valid[i] = 1'b0;
        end
      end
      if ((trp_set || reg_flush) && dut.own_add_apply) race_admit++;
      if ((trp_set || reg_flush) && est_rec_valid) race_arrival++;
      if (thm_bias_valid && pb_end_valid) race_bias_end++;
      if (thm_bias_valid && pb_start_valid) race_bias_start++;
      if (adm_abort_valid && $past(adm_abort_valid)) count_abort_pair++;
      if (est_rec_valid && dut.u_owed.own_release_q[est_rec_desc]) count_reuse++;
      if (est_rec_valid && est_rec_discard && dut.u_owed.own_release_q[est_rec_desc])
        count_reuse_discarded++;
      if (adm_admit_evt) count_admit_evt++;
      if (adm_defer_evt) count_defer_evt++;
      if (adm_abort_evt) count_abort_evt++;
      if (adm_abort_evt != adm_abort_valid) fail("abort event and abort pulse differ");

      // decision group copy
      if (reg_dec_commit_req) begin
        last_commit_req = k;
        if (!prev_commit_req) commit_start = k;
      end
      if (adm_commit_go) begin
        if (!reg_dec_commit_req) fail("decision copy without a request");
        if (dut.adm_eval_s1 || dut.adm_eval_s2 || dut.adm_eval_s3 || dut.adm_eval_s4 ||
            dut.adm_eval_start)
          fail("decision copy during an evaluation");
        if (k - commit_start > max_commit_latency) max_commit_latency = k - commit_start;
        if (k - commit_start > COPY_MAX)
          fail($sformatf("decision copy %0d cycles after the request", k - commit_start));
        count_commit++;
      end
      if (reg_dec_commit_req && dut.adm_eval_start) fail("evaluation started while a copy waits");
      prev_commit_req = reg_dec_commit_req;
      if (dut.u_sva.bound_q) count_bound_cycles++;
      if (dut.u_owed.own_take_valid_q && !dut.u_sva.draining_q) count_cover_checks++;

      // stalled head
      if (und_q.size() > 0) begin
        int h;
        int due;
        h   = und_q[0];
        due = -1;
        if (m_state[h] == ST_WAIT) begin
          due = m_ready[h] + first_limit(m_ready[h]);
        end else begin
          for (int p = m_defer_cycle[h]; p < k && p > k - HIST && due < 0; p++) begin
            if (h_pub[p%HIST]) begin
              due = p;
              if (due < m_defer_cycle[h] + m_cool[h]) due = m_defer_cycle[h] + m_cool[h];
              due += first_limit(due);
            end
          end
        end
        if (due >= 0 && k > due) begin
          fail($sformatf("no decision on desc %0d due in cycle %0d", h, due));
          m_ready[h] = k;
          m_defer_cycle[h] = k;
        end
      end

      // inputs of this cycle, effective from the next
      if (dep_pend) begin
        dep_pend = 1'b0;
        release_owed(dep_desc, k, 1'b0);
      end
      begin
        int run_now;
        run_now = pb_start_valid ? int'(pb_start_desc) : m_run;

        // owed bias: grants, then frees, then the bias_w of this cycle
        if (dut.own_add_apply) grant_owed(int'(dut.own_add_desc));
        if (pb_free_valid) begin
          free_owed(int'(pb_free_desc));
          bias_since_free = 0;
        end
        if (thm_bias_valid) begin
          take_owed(k);
          bias_since_free++;
        end
        if (pb_start_valid) begin
          if (!exp_admit[pb_start_desc])
            fail($sformatf("start of desc %0d that is not admitted", pb_start_desc));
          m_started[pb_start_desc] = 1'b1;
        end
        if (pb_end_valid) begin
          exp_dep = 1'b1;
          for (int s = 0; s < NUM_STAGES; s++) exp_dep_e[s] = lay_e[idx(m_id[pb_end_desc])][s];
          dep_pend = 1'b1;
          dep_desc = int'(pb_end_desc);
        end
        if (trp_set) begin
          trip_stage = dut.adm_eval_start ? 1 : dut.adm_eval_s1 ? 2 : dut.adm_eval_s2 ? 3 :
              dut.adm_eval_s3 ? 4 : dut.adm_eval_s4 ? 5 : dut.own_add_apply ? 6 : 0;
          trip_defers = count_defer;
          trip_cycle = k;
        end
        if (reg_flush && watch_release) begin
          watch_cycle   = k;
          watch_count   = 0;
          watch_checked = 0;
          watch_clear   = -1;
          for (int d = 0; d < NUM_DESC; d++) begin
            if (m_state[d] == ST_ADMIT && m_owing[d] && !m_started[d]) begin
              for (int s = 0; s < NUM_STAGES; s++) watch_e[watch_count][s] = lay_e[idx(m_id[d])][s];
              watch_count++;
            end
          end
        end
        if (trp_set && run_now >= 0) begin
          int trip_shot;
          trip_shot = lay_shot_num[idx(m_id[run_now])];
          for (int d = 0; d < NUM_DESC; d++) begin
            if ((m_state[d] == ST_WAIT || m_state[d] == ST_DEFER || m_state[d] == ST_ADMIT) &&
                !m_started[d] && lay_shot_num[idx(
                    m_id[d]
                )] == trip_shot)
              model_discard(d, k);
          end
          expect_log(LOG_KIND_ABORT, CAUSE_TRIP, 16'h0001, m_defers[run_now], lay_tag[idx(
                     m_id[run_now])], lay_shot_id[idx(m_id[run_now])], k + 1);
          expect_abort(trip_shot, k + 1);
          discard_in_flight(1'b0, trip_shot, k);
          last_release = k + 1;
          if (trip_shot > last_abort_shot) last_abort_shot = trip_shot;
          count_abort++;
        end
        if (reg_flush) begin
          for (int d = 0; d < NUM_DESC; d++) begin
            if ((m_state[d] == ST_WAIT || m_state[d] == ST_DEFER || m_state[d] == ST_ADMIT) && !m_started[d])
              model_discard(d, k);
          end
          expect_log(LOG_KIND_ABORT, CAUSE_FLUSH, 16'h0001, 0, 0, last_rec_shot_id, k + 1);
          expect_abort(shot_num, k + 1);
          discard_in_flight(1'b1, 0, k);
          last_release = k + 1;
          last_abort_shot = shot_num;
          count_abort++;
        end
        if (est_rec_valid) begin
          int d;
          int id;
          d  = int'(est_rec_desc);
          id = rec_ptr - 1;
          while (id % NUM_DESC != d) id--;
          last_rec_shot_id = int'(est_rec_shot);
          if (lay_pb[idx(id)] == PB_FREED || (pb_free_valid && int'(pb_free_desc) == d)) begin
            m_state[d] = ST_NONE;
            count_skip++;
          end else begin
            m_id[d] = id;
            m_started[d] = 1'b0;
            m_owing[d] = 1'b0;
            m_defers[d] = 0;
            m_arrive[d] = k;
            for (int s = 0; s < NUM_STAGES; s++) begin
              m_g[d][s]  = lay_g[idx(id)][s];
              m_gk[d][s] = lay_gk[idx(id)][s];
            end
            m_reach[d] = lay_reach_sent[idx(id)];
            if (est_rec_discard || lay_shot_num[idx(id)] <= last_abort_shot) begin
              m_state[d] = ST_DISC;
              exp_discard[d] = 1'b1;
              lay_result[idx(id)] = ST_DISC;
              count_arrival_discard++;
            end else begin
              m_state[d] = ST_WAIT;
              m_ready[d] = k + 1;
              und_q.push_back(d);
            end
          end
        end
        if (pb_free_valid) begin
          int d;
          d = int'(pb_free_desc);
          m_state[d] = ST_NONE;
          exp_admit[d] = 1'b0;
          exp_discard[d] = 1'b0;
        end

        // a layer that opens after a flush or in an aborted shot is discarded as it opens
        if (int_open_valid) begin
          int h;
          h = idx(alloc_tail - 1);
          if ((k > flush_at && k <= flush_at + FLUSH_OPEN_REACH) ||
              lay_shot_num[h] <= last_abort_shot) begin
            exp_discard[int_open_desc] = 1'b1;
            lay_result[h] = ST_DISC;
            count_flight_discard++;
          end
        end
        if (pb_end_valid) m_run = -1;
        else if (pb_start_valid) m_run = int'(pb_start_desc);
      end
    end
  end

  // sequencing helpers
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_budget(input longint unsigned b);
    for (int s = 0; s < NUM_STAGES; s++) begin
      budget[s] = b;
      th_d[s]   = 0;
    end
  endtask

  task automatic publish(input longint unsigned m);
    for (int s = 0; s < NUM_STAGES; s++) publish_m[s] = m;
    publish_req = 1'b1;
    wait_cycles(2);
  endtask

  task automatic commit_regs();
    int guard;
    commit_req = 1'b1;
    guard = 0;
    while (commit_req && guard < 100) begin
      @(posedge clk);
      guard++;
    end
    if (commit_req) fail("decision copy never made");
    wait_cycles(1);
  endtask

  // the owed pulse energy is held as two halves with the carry between them
  function automatic longint unsigned owed_pulse(input int s);
    logic [E_W+3:0] owed;
    owed = dut.own_owed_pulse[s*(E_W+4)+:E_W+4] +
        ((E_W + 4)'(dut.own_owed_carry[s*2+:2]) << ((E_W + 4) / 2));
    return longint'(owed);
  endfunction

  function automatic longint unsigned bias_owed(input int s);
    logic [COUNT_W-1:0] owed;
    owed = dut.u_owed.own_cap_q[s*COUNT_W+:COUNT_W] - dut.u_owed.own_used_q[s*COUNT_W+:COUNT_W];
    return longint'(owed);
  endfunction

  task automatic set_pend(input longint unsigned v);
    for (int s = 0; s < NUM_STAGES; s++) th_d[s] = v;
  endtask

  task automatic bias_event(input longint unsigned v);
    for (int s = 0; s < NUM_STAGES; s++) bias_v[s] = v;
    bias_req = 1'b1;
    wait_cycles(4);
  endtask

  task automatic trip_now();
    trip_req = 1'b1;
    wait_cycles(2);
  endtask

  task automatic flush_now();
    flush_req = 1'b1;
    wait_cycles(2);
  endtask

  // wait until every layer made so far has been freed and two bias_w have been taken since, then
  // check that nothing is owed
  task automatic drain(input string where);
    int guard;
    guard = 0;
    while ((gen_len.size() > 0 || alloc_head < alloc_tail || rec_ptr < alloc_tail) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) $fatal(1, "watchdog: %s did not drain", where);
    wait_cycles(24);
    if (rand_thermal) begin
      while (bias_since_free < 2 && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
    end else begin
      while (bias_since_free < 2) bias_event(0);
    end
    wait_cycles(4);
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (mo[s] != 0) fail($sformatf("%s: model owed pulse energy stage %0d not zero", where, s));
      if (ob_total(s) != 0) fail($sformatf("%s: model owed bias stage %0d not zero", where, s));
      if (owed_pulse(s) != 0) fail($sformatf("%s: owed pulse energy stage %0d not zero", where, s));
      if (bias_owed(s) != 0) fail($sformatf("%s: owed bias stage %0d not zero", where, s));
    end
    if (ob_q.size() != 0)
      fail($sformatf("%s: %0d layers still in the bias queue", where, ob_q.size()));
  endtask

  task automatic expect_result(input int id, input int result, input int defers, input string what);
    if (lay_result[idx(id)] != result)
      fail($sformatf("%s: layer %0d result %0d, wanted %0d", what, id, lay_result[idx(id)], result
           ));
    if (defers >= 0 && lay_defers[idx(id)] != defers)
      fail($sformatf(
           "%s: layer %0d deferred %0d times, wanted %0d", what, id, lay_defers[idx(id)], defers));
  endtask

  task automatic wait_result(input int id, input int guard_cycles);
    int guard;
    guard = 0;
    while ((id >= alloc_tail || lay_result[idx(
        id
    )] == ST_NONE) && guard < guard_cycles) begin
      @(posedge clk);
      guard++;
    end
  endtask

  task automatic wait_running(input int id, input int guard_cycles);
    int guard;
    guard = 0;
    while ((id >= alloc_tail || lay_pb[idx(
        id
    )] != PB_RUNNING) && guard < guard_cycles) begin
      @(posedge clk);
      guard++;
    end
    if (lay_pb[idx(id)] != PB_RUNNING) fail($sformatf("layer %0d never ran", id));
  endtask

  // directed cases
  task automatic case_exact_budget();
    int first;
    longint unsigned e[NUM_STAGES];
    longint unsigned g[NUM_STAGES];
    set_budget(1000);
    cooldown  = 4;
    defer_max = 4;
    commit_regs();
    publish(100);
    set_pend(50);
    wait_cycles(4);

    // lands exactly on the budget of stage 2
    first = alloc_tail;
    e = '{10, 20, 600, 0};
    g = '{0, 0, 250, 0};
    push_layer(e, g, 3, 1'b1, 1'b0, 0);
    wait_result(first, 60);
    expect_result(first, ST_ADMIT, 0, "exact budget");
    drain("exact budget");

    // one LSB over in stage 3 only
    set_pend(50);
    first = alloc_tail;
    e = '{0, 0, 0, 601};
    g = '{0, 0, 0, 250};
    push_layer(e, g, 3, 1'b1, 1'b0, 0);
    wait_cycles(40);
    if (lay_defers[idx(first)] == 0) fail("one LSB over budget was not deferred");
    expect_result(first, ST_NONE, -1, "one over");
    publish(99);
    wait_result(first, 80);
    expect_result(first, ST_ADMIT, -1, "one over after publish");
    drain("one over");
    set_pend(0);
  endtask

  task automatic case_cooldown();
    int first;
    set_budget(1000);
    cooldown  = 60;
    defer_max = 8;
    commit_regs();
    publish(900);
    first = alloc_tail;
    push_flat(100, 50, 4, 1'b1);
    wait_cycles(20);
    if (lay_defers[idx(first)] != 1) fail("cooldown: layer not deferred once");

    // a publish inside the cooldown must not trigger an evaluation before it ends
    publish(0);
    wait_cycles(20);
    if (lay_result[idx(first)] != ST_NONE) fail("cooldown: evaluated before COOLDOWN");
    wait_cycles(50);
    expect_result(first, ST_ADMIT, 1, "cooldown");
    drain("cooldown");

    // cooldown over but no publish yet
    cooldown = 5;
    commit_regs();
    publish(950);
    first = alloc_tail;
    push_flat(100, 50, 4, 1'b1);
    wait_cycles(30);
    publish(950);
    wait_cycles(30);
    publish(0);
    wait_result(first, 60);
    expect_result(first, ST_ADMIT, 2, "publish gating");
    drain("publish gating");
  endtask

  task automatic case_defer_max(input int limit);
    int first;
    set_budget(1000);
    cooldown  = 3;
    defer_max = limit;
    commit_regs();
    publish(990);
    first = alloc_tail;
    push_flat(100, 0, 4, 1'b1);
    push_flat(1, 0, 4, 1'b0);
    push_flat(1, 0, 4, 1'b0);
    push_flat(1, 0, 2, 1'b1);
    for (int i = 0; i < limit + 1; i++) begin
      wait_cycles(40);
      publish(990);
    end
    wait_result(first, 100);
    expect_result(first, ST_DISC, limit, "defer max");
    expect_result(first + 1, ST_DISC, 0, "defer max same shot");
    expect_result(first + 2, ST_DISC, 0, "defer max same shot");
    wait_result(first + 3, 100);
    expect_result(first + 3, ST_ADMIT, 0, "defer max next shot");
    drain("defer max");
  endtask

  task automatic case_stream_order();
    int first;
    set_budget(1000);
    cooldown  = 10;
    defer_max = 8;
    commit_regs();
    publish(800);
    first = alloc_tail;
    push_flat(300, 0, 5, 1'b1);
    push_flat(10, 0, 5, 1'b0);
    wait_cycles(60);
    if (lay_result[idx(first+1)] != ST_NONE) fail("stream order: later layer decided first");
    publish(100);
    wait_result(first + 1, 100);
    expect_result(first, ST_ADMIT, -1, "stream order");
    expect_result(first + 1, ST_ADMIT, 0, "stream order");
    drain("stream order");
  endtask

  task automatic case_trip_behind_running();
    int first;
    set_budget(100000);
    cooldown  = 4;
    defer_max = 4;
    commit_regs();
    publish(0);
    first = alloc_tail;
    push_flat(100, 40, 60, 1'b1);
    push_flat(200, 30, 5, 1'b0);
    push_flat(300, 20, 5, 1'b0);
    push_flat(400, 10, 5, 1'b1);
    wait_running(first, 200);
    wait_result(first + 3, 100);
    trip_now();
    wait_cycles(4);
    expect_result(first + 1, ST_DISC, 0, "trip B");
    expect_result(first + 2, ST_DISC, 0, "trip C");
    expect_result(first + 3, ST_ADMIT, 0, "trip next shot");
    drain("trip");
  endtask

  task automatic case_flush();
    int first;
    set_budget(100000);
    cooldown  = 4;
    defer_max = 4;
    commit_regs();
    publish(0);
    first = alloc_tail;
    push_flat(100, 40, 60, 1'b1);
    push_flat(200, 30, 5, 1'b0);
    push_flat(300, 20, 5, 1'b1);
    push_flat(400, 10, 5, 1'b0);
    wait_running(first, 200);
    wait_result(first + 3, 100);
    push_flat(5, 5, 3, 1'b0);
    push_flat(5, 5, 3, 1'b0);
    wait_cycles(3);
    flush_now();
    wait_cycles(4);
    expect_result(first + 1, ST_DISC, 0, "flush");
    expect_result(first + 2, ST_DISC, 0, "flush");
    expect_result(first + 3, ST_DISC, 0, "flush");
    drain("flush");
  endtask

  task automatic case_bias_to_zero();
    int first;
    set_budget(100000);
    commit_regs();
    publish(0);
    first = alloc_tail;
    push_flat(100, 100, 80, 1'b1);
    wait_running(first, 100);
    bias_event(30);
    bias_event(200);
    bias_event(5);
    drain("bias to zero");
  endtask

  task automatic case_wide_sum();
    int first;
    set_budget(EMAX);
    cooldown  = 2;
    defer_max = 1;
    commit_regs();
    publish(EMAX);
    set_pend(EMAX);
    first = alloc_tail;
    push_flat(1, 0, 2, 1'b1);
    wait_cycles(30);
    publish(EMAX);
    wait_result(first, 100);
    expect_result(first, ST_DISC, 1, "wide sum");
    set_pend(0);
    publish(0);
    drain("wide sum");
  endtask

  // trip or flush swept across the arrival and decision of a layer behind a running one
  task automatic case_race(input bit use_flush);
    for (int offset = 0; offset < 14; offset++) begin
      int first;
      set_budget(100000);
      cooldown  = 2;
      defer_max = 2;
      commit_regs();
      publish(0);
      rec_latency_min = 3;
      rec_latency_max = 3;
      first = alloc_tail;
      push_flat(100, 40, 40, 1'b1);
      wait_running(first, 100);
      push_flat(50, 20, 4, 1'b0);
      wait_cycles(offset);
      if (use_flush) flush_now();
      else trip_now();
      drain(use_flush ? "flush race" : "trip race");
    end
    rec_latency_min = 3;
    rec_latency_max = 9;
  endtask

  task automatic case_early_free();
    int first;
    longint unsigned e[NUM_STAGES];
    longint unsigned g[NUM_STAGES];
    set_budget(100000);
    commit_regs();
    publish(0);
    e = '{1, 1, 1, 1};
    g = '{1, 1, 1, 1};
    for (int pct = 0; pct <= 100; pct += 100) begin
      early_retire_pct = pct;
      first = alloc_tail;
      push_layer(e, g, 2, 1'b1, 1'b1, 0);
      push_layer(e, g, 2, 1'b0, 1'b1, 0);
      push_flat(3, 3, 2, 1'b0);
      wait_result(first + 2, 100);
      expect_result(first + 2, ST_ADMIT, 0, "early free");
      drain("early free");
    end
    early_retire_pct = 50;
  endtask

  task automatic case_late_records();
    int first;
    set_budget(1000);
    cooldown  = 2;
    defer_max = 0;
    commit_regs();
    publish(900);
    rec_latency_min = 4;
    rec_latency_max = 4;
    first = alloc_tail;
    push_flat(200, 0, 3, 1'b1);
    wait_cycles(3);
    rec_latency_min = 30;
    rec_latency_max = 30;
    for (int i = 0; i < 4; i++) push_flat(1, 0, 3, 1'b0);
    wait_result(first + 4, 200);
    for (int i = 0; i < 5; i++) expect_result(first + i, ST_DISC, 0, "late records");
    rec_latency_min = 3;
    rec_latency_max = 9;
    drain("late records");
  endtask

  task automatic case_double_abort();
    int first;
    set_budget(100000);
    commit_regs();
    publish(0);
    first = alloc_tail;
    push_flat(100, 40, 50, 1'b1);
    push_flat(100, 40, 5, 1'b0);
    wait_running(first, 100);
    wait_cycles(8);
    trip_req  = 1'b1;
    flush_req = 1'b1;
    wait_cycles(3);
    drain("double abort");
  endtask

  // descriptors reused right after a trip or flush while their releases are still queued, by
  // records that arrive live or already discarded
  task automatic case_reuse(input bit use_flush, input bit arrive_discarded);
    int first;
    int hits;
    longint unsigned e[NUM_STAGES];
    longint unsigned g[NUM_STAGES];
    set_budget(100000);
    cooldown  = 2;
    defer_max = 2;
    commit_regs();
    publish(0);
    free_delay_max   = 0;
    start_delay_max  = 0;

    // flagged layers retire only after their records arrive, so no record is skipped
    early_retire_pct = 0;
    while (alloc_tail % NUM_DESC != 5) begin
      push_flat(1, 1, 1, 1'b1);
      wait_cycles(1);
    end
    drain("reuse setup");

    // releases are taken lowest descriptor first, so the first reused ones are released last
    first = alloc_tail;
    push_flat(100, 40, 60, 1'b1);
    for (int i = 0; i < NUM_DESC - 1; i++) push_flat(64'd10 + longint'(i), 5, 2, 1'b0);
    wait_running(first, 100);
    wait_result(first + NUM_DESC - 1, 100);

    // refill waits in the generator for the frees
    rec_latency_min = 2;
    rec_latency_max = 2;
    for (int s = 0; s < NUM_STAGES; s++) begin
      e[s] = 7;
      g[s] = 7;
    end
    for (int i = 0; i < NUM_DESC - 1; i++) push_layer(e, g, 2, 1'b1, arrive_discarded, 0);
    hits = count_reuse_discarded;
    while (cyc < lay_end[idx(first)] - 2) @(posedge clk);
    if (use_flush) flush_now();
    else trip_now();
    drain(use_flush ? "reuse after flush" : "reuse after trip");
    if (arrive_discarded && count_reuse_discarded == hits)
      fail("reuse: no discarded record arrived on a descriptor with a queued release");

    rec_latency_min  = 3;
    rec_latency_max  = 9;
    free_delay_max   = 2;
    start_delay_max  = 2;
    early_retire_pct = 50;
  endtask

  task automatic expect_bias_owed(input longint unsigned v, input string what);
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (bias_owed(s) != v)
        fail($sformatf("%s: owed bias stage %0d is %0d, wanted %0d", what, s, bias_owed(s), v));
    end
  endtask

  task automatic wait_freed(input int id, input int guard_cycles);
    int guard;
    guard = 0;
    while (alloc_head <= id && guard < guard_cycles) begin
      @(posedge clk);
      guard++;
    end
    if (alloc_head <= id) fail($sformatf("layer %0d never freed", id));
    wait_cycles(2);
  endtask

  // a bias_w is taken from the oldest granted layer first, also from a layer that has ended
  task automatic case_bias_front();
    int first;
    set_budget(100000);
    cooldown = 4;
    defer_max = 4;
    start_delay_max = 0;
    free_delay_max = 0;
    commit_regs();
    publish(0);
    first = alloc_tail;
    push_flat(10, 100, 20, 1'b1);
    push_flat(10, 100, 20, 1'b0);
    wait_running(first + 1, 200);
    wait_cycles(2);
    if (alloc_head <= first) fail("bias front: first layer not freed while the second runs");
    expect_bias_owed(200, "bias front: both layers owe their bias");
    bias_event(30);
    wait_cycles(2);
    expect_bias_owed(170, "bias front: first bias_w from the ended layer");
    bias_event(100);
    wait_cycles(2);
    expect_bias_owed(70, "bias front: second bias_w across the layer change");
    drain("bias front");
    start_delay_max = 2;
    free_delay_max  = 2;
  endtask

  // what a freed layer still owes leaves with the second bias_w after its free
  task automatic case_bias_retire();
    int first;
    set_budget(100000);
    cooldown  = 4;
    defer_max = 4;
    commit_regs();
    publish(0);
    first = alloc_tail;
    push_flat(10, 500, 6, 1'b1);
    wait_freed(first, 200);
    expect_bias_owed(500, "bias retire: freed layer still owes its bias");
    bias_event(100);
    wait_cycles(2);
    expect_bias_owed(400, "bias retire: first bias_w after the free");
    bias_event(50);
    wait_cycles(2);
    expect_bias_owed(0, "bias retire: second bias_w after the free");
    drain("bias retire");
  endtask

  // a bias_w wide enough to reach the high halves of the split queue comparisons, taken past the
  // retire mark of a freed layer into the bias of the running one
  task automatic case_bias_wide();
    int first;
    longint unsigned g;
    g = 64'd1 << 40;
    set_budget(64'd1 << 46);
    cooldown = 4;
    defer_max = 4;
    start_delay_max = 0;
    free_delay_max = 0;
    commit_regs();
    publish(0);
    first = alloc_tail;
    push_flat(10, g, 20, 1'b1);
    push_flat(10, g, 2000, 1'b0);
    wait_running(first + 1, 200);
    wait_cycles(2);
    if (alloc_head <= first) fail("bias wide: first layer not freed while the second runs");
    expect_bias_owed(2 * g, "bias wide: both layers owe their bias");
    bias_event(g / 4);
    wait_cycles(2);
    expect_bias_owed(2 * g - g / 4, "bias wide: first bias_w from the ended layer");
    bias_event(g);
    wait_cycles(2);
    expect_bias_owed(g - g / 4, "bias wide: second bias_w past the retire mark");
    drain("bias wide");
    start_delay_max = 2;
    free_delay_max  = 2;
  endtask

  // a flushed layer behind a running one returns its pulse energy at once but keeps its bias
  // until it has reached the head, been freed and two bias_w have been taken
  task automatic case_discard_held();
    int first;
    set_budget(100000);
    cooldown = 4;
    defer_max = 4;
    free_delay_max = 0;
    commit_regs();
    publish(0);
    first = alloc_tail;
    push_flat(10, 100, 80, 1'b1);
    push_flat(20, 300, 5, 1'b0);
    wait_running(first, 200);
    wait_result(first + 1, 100);
    expect_result(first + 1, ST_ADMIT, 0, "discard held");
    flush_now();
    wait_cycles(12);
    expect_result(first + 1, ST_DISC, 0, "discard held");
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (owed_pulse(s) != 10)
        fail($sformatf(
             "discard held: owed pulse energy stage %0d is %0d, wanted 10", s, owed_pulse(s)));
    end
    expect_bias_owed(400, "discard held: flushed layer keeps its bias");
    bias_event(50);
    wait_cycles(2);
    expect_bias_owed(350, "discard held: bias_w from the running layer");
    wait_freed(first + 1, 200);
    expect_bias_owed(350, "discard held: both freed");
    bias_event(0);
    wait_cycles(2);
    expect_bias_owed(350, "discard held: first bias_w after the frees");
    bias_event(0);
    wait_cycles(2);
    expect_bias_owed(0, "discard held: second bias_w after the frees");
    drain("discard held");
    free_delay_max = 2;
  endtask

  // a budget raised through the decision group copy reaches the next evaluation of a deferred
  // layer
  task automatic case_commit_raise();
    int first;
    set_budget(1000);
    cooldown  = 20;
    defer_max = 4;
    commit_regs();
    publish(0);
    first = alloc_tail;
    push_flat(900, 600, 4, 1'b1);
    wait_cycles(40);
    expect_result(first, ST_NONE, 1, "commit raise: deferred");
    for (int s = 0; s < NUM_STAGES; s++) budget[s] = 2000;
    commit_regs();
    if (field(reg_budget, 0) != 2000) fail("commit raise: budget not copied");
    publish(0);
    wait_result(first, 100);
    expect_result(first, ST_ADMIT, 1, "commit raise: admitted on the next evaluation");
    drain("commit raise");
  endtask

  // a trip that discards six admitted layers lands in each cycle of the evaluation of a layer of
  // the next shot. Tight, that layer fits only once their energy has left O, so it is deferred
  // exactly when its sample was taken before the trip, and an evaluation held or cancelled by the
  // release decides at most RELEASE_HOLD_MAX cycles late. With a flush the layer is discarded too.
  task automatic case_discard_sweep(input bit use_flush, input bit tight);
    int covered;
    int dropped;
    covered = 0;
    dropped = NUM_DESC - 2;
    for (int offset = 0; offset < 10; offset++) begin
      int first;
      int last;
      int defers_before;
      int want_defers;
      set_budget(100000);
      cooldown  = 2;
      defer_max = 4;
      commit_regs();
      publish(0);
      rec_latency_min = 3;
      rec_latency_max = 3;
      first = alloc_tail;
      last = first + dropped + 1;
      push_flat(100, 0, 80, 1'b1);
      for (int i = 0; i < dropped; i++) push_flat(10000, 0, 4, 1'b0);
      wait_running(first, 100);
      wait_result(last - 1, 100);
      for (int i = 1; i <= dropped; i++) expect_result(first + i, ST_ADMIT, 0, "discard sweep");
      defers_before = count_defer;
      push_flat(tight ? 50000 : 10000, 0, 4, 1'b1);
      while (last >= alloc_tail || !lay_arrived[idx(last)]) @(posedge clk);
      wait_cycles(offset);
      if (use_flush) flush_now();
      else trip_now();
      wait_cycles(2);
      if (!use_flush) covered |= 1 << trip_stage;
      want_defers = (tight && (trip_stage >= 3 || (trip_stage == 0 && trip_defers > defers_before))) ? 1 : 0;
      for (int i = 1; i <= dropped; i++) expect_result(first + i, ST_DISC, 0, "discard sweep");
      if (use_flush) begin
        wait_result(last, 100);
        expect_result(last, ST_DISC, -1, "discard sweep: flushed");
      end else begin
        wait_cycles(8);
        if (lay_result[idx(last)] == ST_NONE && lay_defers[idx(last)] != 0) publish(0);
        wait_result(last, 100);
        expect_result(last, ST_ADMIT, want_defers, $sformatf(
                      "discard sweep: trip in evaluation stage %0d", trip_stage));
        if (trip_stage == 1 || trip_stage == 2) begin
          int late;
          late = admit_cycle[last%NUM_DESC] - (trip_cycle - trip_stage + 1 + START_TO_ADMIT);
          if (late > RELEASE_HOLD_MAX)
            fail($sformatf(
                 "discard sweep: trip in evaluation stage %0d delayed the decision by %0d cycles",
                 trip_stage,
                 late
                 ));
        end
      end
      drain(use_flush ? "discard sweep flush" : "discard sweep trip");
    end
    if (!use_flush && (covered & 'h3e) != 'h3e)
      fail($sformatf("discard sweep: trip missed evaluation stages (%b)", covered));
    if (!use_flush && !tight && (covered & 'h40) == 0)
      fail("discard sweep: no trip in the cycle an admit is applied");
    rec_latency_min = 3;
    rec_latency_max = 9;
  endtask

  // eight admitted layers that have not started are flushed at once with nothing running
  task automatic case_flush_eight();
    int first;
    set_budget(100000);
    cooldown  = 2;
    defer_max = 2;
    commit_regs();
    publish(0);
    hold_starts = 1'b1;
    first = alloc_tail;
    for (int i = 0; i < NUM_DESC; i++) push_flat(1000 * longint'(i + 1), 0, 4, i == 0);
    wait_result(first + NUM_DESC - 1, 200);
    for (int i = 0; i < NUM_DESC; i++) expect_result(first + i, ST_ADMIT, 0, "flush eight");
    wait_cycles(4);
    watch_release = 1'b1;
    flush_now();
    wait_cycles(RELEASE_MAX + 4);
    watch_release = 1'b0;
    if (watch_count != NUM_DESC)
      fail($sformatf("flush eight: %0d owing layers flushed, wanted %0d", watch_count, NUM_DESC));
    if (watch_checked != RELEASE_MAX + 2)
      fail($sformatf("flush eight: owed energy checked in %0d cycles", watch_checked));
    $display("flush of %0d owing layers: discarded energy left O %0d cycles after the flush",
             watch_count, watch_clear);
    watch_cycle = -1;
    hold_starts = 1'b0;
    drain("flush eight");
  endtask

  // layers of the kept cases owe G = 40 and GK = 15 at every stage
  task automatic push_charged(input int reach, input bit reach_rel, input int len,
                              input bit new_shot, input longint unsigned e = 10);
    longint unsigned ev[NUM_STAGES];
    longint unsigned gv[NUM_STAGES];
    longint unsigned kv[NUM_STAGES];
    for (int s = 0; s < NUM_STAGES; s++) begin
      ev[s] = e;
      gv[s] = 40;
      kv[s] = 15;
    end
    push_kept(ev, gv, kv, reach, reach_rel, len, new_shot, 1'b0, 0);
  endtask

  task automatic expect_charge(input int id, input bit kept, input string what);
    if (lay_charge[idx(id)] != int'(kept))
      fail($sformatf("%s: layer %0d charged %s, wanted %s", what, id,
                     (lay_charge[idx(id)] < 0) ? "nothing" : (lay_charge[idx(id)] != 0) ? "GK" : "G",
                     kept ? "GK" : "G"));
  endtask

  task automatic kept_setup();
    set_budget(100000);
    cooldown  = 4;
    defer_max = 4;
    commit_regs();
    publish(0);
  endtask

  // the first layer after reset has no layer ahead
  task automatic case_kept_first();
    if (alloc_tail != 0) fail("kept first: not the first layer after reset");
    kept_setup();
    push_charged(0, 1'b0, 5, 1'b1);
    wait_result(0, 100);
    expect_result(0, ST_ADMIT, 0, "kept first");
    expect_charge(0, 1'b0, "kept first");
    drain("kept first");
  endtask

  // admitted and not started, with the starts held. The layer behind fits its budget only with
  // GK in the projection.
  task automatic case_kept_not_started();
    int first;
    set_budget(1000);
    cooldown  = 4;
    defer_max = 4;
    commit_regs();
    publish(920);
    hold_starts = 1'b1;
    first = alloc_tail;
    push_charged(REACH_NONE, 1'b0, 30, 1'b1);
    push_charged(REACH_NONE, 1'b0, 5, 1'b0);
    wait_result(first + 1, 100);
    expect_result(first, ST_ADMIT, 0, "kept not started");
    expect_result(first + 1, ST_ADMIT, 0, "kept not started");
    expect_charge(first + 1, 1'b1, "kept not started");
    hold_starts = 1'b0;
    drain("kept not started");
  endtask

  // the layer behind a deferred layer waits. It is charged GK once the deferred layer is admitted,
  // and G once that layer is aborted and the layer behind starts the next shot.
  task automatic case_kept_deferred(input bit aborted);
    int first;
    set_budget(1000);
    cooldown  = 4;
    defer_max = aborted ? 1 : 4;
    commit_regs();
    publish(950);
    hold_starts = 1'b1;
    first = alloc_tail;
    push_charged(REACH_NONE, 1'b0, 30, 1'b1, 100);
    push_charged(REACH_NONE, 1'b0, 5, aborted);
    wait_cycles(30);
    expect_result(first, ST_NONE, 1, "kept deferred");
    if (lay_charge[idx(first + 1)] >= 0) fail("kept deferred: layer behind a deferred one charged");
    publish(aborted ? 950 : 0);
    wait_cycles(30);
    if (!aborted) begin
      expect_result(first, ST_ADMIT, 1, "kept deferred");
      publish(0);
    end else begin
      expect_result(first, ST_DISC, 1, "kept deferred then aborted");
      publish(0);
    end
    wait_result(first + 1, 100);
    expect_result(first + 1, ST_ADMIT, 0, "kept deferred");
    expect_charge(first + 1, !aborted, aborted ? "kept deferred then aborted" : "kept deferred");
    hold_starts = 1'b0;
    drain("kept deferred");
  endtask

  // the layer ahead was discarded at arrival
  task automatic case_kept_discarded();
    int first;
    longint unsigned ev[NUM_STAGES];
    longint unsigned gv[NUM_STAGES];
    kept_setup();
    early_retire_pct = 0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      ev[s] = 10;
      gv[s] = 40;
    end
    first = alloc_tail;
    push_flat(10, 40, 60, 1'b1);
    push_layer(ev, gv, 5, 1'b0, 1'b1, 0);
    push_charged(REACH_NONE, 1'b0, 5, 1'b1);
    wait_result(first + 2, 100);
    expect_result(first + 1, ST_DISC, 0, "kept discarded");
    expect_result(first + 2, ST_ADMIT, 0, "kept discarded");
    expect_charge(first + 2, 1'b0, "kept discarded");
    early_retire_pct = 50;
    drain("kept discarded");
  endtask

  // the layer ahead is running, with exactly the reach of cycles left or one fewer
  task automatic case_kept_running(input int below);
    int first;
    kept_setup();
    rec_latency_min = 3;
    rec_latency_max = 3;
    first = alloc_tail;
    push_charged(REACH_NONE, 1'b0, 120, 1'b1);
    wait_running(first, 100);
    wait_cycles(20);
    push_charged(below, 1'b1, 5, 1'b0);
    wait_result(first + 1, 100);
    expect_result(first + 1, ST_ADMIT, 0, "kept running");
    expect_charge(first + 1, below == 0, $sformatf("kept running, %0d below the reach", below));
    rec_latency_min = 3;
    rec_latency_max = 9;
    drain("kept running");
  endtask

  // the layer ahead has ended, before or after its free
  task automatic case_kept_ended(input bit freed);
    int first;
    kept_setup();
    free_delay_min = freed ? 0 : 200;
    free_delay_max = freed ? 0 : 200;
    first = alloc_tail;
    push_charged(REACH_NONE, 1'b0, 4, 1'b1);
    wait_running(first, 100);
    while (lay_pb[idx(first)] == PB_RUNNING) @(posedge clk);
    wait_cycles(4);
    if ((alloc_head > first) != freed) fail("kept ended: layer ahead in the wrong state");
    push_charged(0, 1'b0, 5, 1'b0);
    wait_result(first + 1, 100);
    expect_result(first + 1, ST_ADMIT, 0, "kept ended");
    expect_charge(first + 1, 1'b0, "kept ended");
    free_delay_min = 0;
    free_delay_max = 2;
    drain("kept ended");
  endtask

  // a layer deferred while the layer ahead waits is evaluated again once that layer runs, and is
  // then charged GK with a short reach and G with none
  task automatic case_kept_reevaluated(input bit reach_short);
    int first;
    kept_setup();
    publish(99950);
    hold_starts = 1'b1;
    first = alloc_tail;
    push_charged(REACH_NONE, 1'b0, 200, 1'b1, 1);
    push_charged(reach_short ? 5 : REACH_NONE, 1'b0, 5, 1'b0);
    wait_cycles(30);
    expect_result(first, ST_ADMIT, 0, "kept reevaluated");
    expect_result(first + 1, ST_NONE, 1, "kept reevaluated");
    hold_starts = 1'b0;
    wait_running(first, 100);
    wait_cycles(10);
    publish(0);
    wait_result(first + 1, 100);
    expect_result(first + 1, ST_ADMIT, 1, "kept reevaluated");
    expect_charge(first + 1, reach_short, "kept reevaluated");
    drain("kept reevaluated");
  endtask

  task automatic kept();
    case_kept_first();
    case_kept_not_started();
    case_kept_deferred(1'b0);
    case_kept_deferred(1'b1);
    case_kept_discarded();
    case_kept_running(0);
    case_kept_running(1);
    case_kept_ended(1'b0);
    case_kept_ended(1'b1);
    case_kept_reevaluated(1'b0);
    case_kept_reevaluated(1'b1);
    if (count_charge_kept == 0 || count_charge_full == 0) fail("kept: both charges not seen");
  endtask

  // records still in the estimator when their layers are flushed or their shot is aborted
  task automatic expect_flight(input int id, input string what);
    if (lay_arrived[idx(id)]) fail($sformatf("%s: record of layer %0d already arrived", what, id));
    if (!adm_discard[id%NUM_DESC] && lay_pb[idx(id)] != PB_FREED)
      fail($sformatf("%s: layer %0d not discarded before its record", what, id));
    expect_result(id, ST_DISC, 0, what);
  endtask

  task automatic wait_open(input int id);
    while (alloc_tail <= id) @(posedge clk);
  endtask

  task automatic case_flight_flush();
    int first;
    set_budget(100000);
    commit_regs();
    publish(0);
    rec_latency_min = 24;
    rec_latency_max = 24;
    first = alloc_tail;
    push_flat(10, 10, 3, 1'b1);
    push_flat(10, 10, 3, 1'b0);
    push_flat(10, 10, 3, 1'b1);
    wait_open(first + 2);
    flush_now();
    for (int i = 0; i < 3; i++) expect_flight(first + i, "flight flush");
    rec_latency_min = 3;
    rec_latency_max = 9;
    drain("flight flush");
  endtask

  task automatic case_flight_budget();
    int first;
    set_budget(1000);
    cooldown  = 2;
    defer_max = 0;
    commit_regs();
    publish(900);
    rec_latency_min = 4;
    rec_latency_max = 4;
    first = alloc_tail;
    push_flat(200, 0, 3, 1'b1);
    wait_open(first);
    rec_latency_min = 40;
    rec_latency_max = 40;
    push_flat(1, 0, 3, 1'b0);
    push_flat(1, 0, 3, 1'b0);
    push_flat(1, 0, 3, 1'b1);
    wait_result(first, 60);
    expect_result(first, ST_DISC, 0, "flight budget");
    wait_cycles(2);
    expect_flight(first + 1, "flight budget");
    expect_flight(first + 2, "flight budget");
    wait_result(first + 3, 200);
    expect_result(first + 3, ST_ADMIT, 0, "flight budget next shot");
    rec_latency_min = 3;
    rec_latency_max = 9;
    drain("flight budget");
  endtask

  task automatic case_flight_trip();
    int first;
    set_budget(100000);
    defer_max = 4;
    commit_regs();
    publish(0);
    first = alloc_tail;
    push_flat(100, 40, 60, 1'b1);
    wait_running(first, 100);
    rec_latency_min = 30;
    rec_latency_max = 30;
    push_flat(100, 40, 5, 1'b0);
    push_flat(100, 40, 5, 1'b0);
    push_flat(100, 40, 5, 1'b1);
    wait_open(first + 3);
    trip_now();
    expect_flight(first + 1, "flight trip");
    expect_flight(first + 2, "flight trip");
    wait_result(first + 3, 200);
    expect_result(first + 3, ST_ADMIT, 0, "flight trip next shot");
    rec_latency_min = 3;
    rec_latency_max = 9;
    drain("flight trip");
  endtask

  task automatic flight();
    case_flight_flush();
    case_flight_budget();
    case_flight_trip();
    if (count_flight_discard == 0) fail("flight: no layer discarded before its record");
  endtask

  task automatic directed();
    case_exact_budget();
    case_cooldown();
    case_defer_max(3);
    case_defer_max(0);
    case_stream_order();
    case_trip_behind_running();
    case_flush();
    case_bias_to_zero();
    case_wide_sum();
    case_race(1'b0);
    case_race(1'b1);
    case_early_free();
    case_late_records();
    case_double_abort();
    case_reuse(1'b1, 1'b0);
    case_reuse(1'b1, 1'b1);
    case_reuse(1'b0, 1'b0);
    case_reuse(1'b0, 1'b1);
    case_bias_front();
    case_bias_retire();
    case_bias_wide();
    case_discard_held();
    case_commit_raise();
    case_discard_sweep(1'b0, 1'b1);
    case_discard_sweep(1'b0, 1'b0);
    case_discard_sweep(1'b1, 1'b1);
    case_flush_eight();
  endtask

  // random sequences
  // with a bounded thermal stand-in the registers stay put and the traffic pauses now and then, so
  // the budget bound of the checker re-arms after trips
  task automatic random_run(input int layers, input bit stress, input bit bounded);
    longint unsigned e[NUM_STAGES];
    longint unsigned g[NUM_STAGES];
    for (int s = 0; s < NUM_STAGES; s++) budget[s] = 64'd2000000 + rnd_energy(3000000);
    defer_max = $urandom_range(0, 4);
    cooldown  = $urandom_range(0, 90);
    commit_regs();
    model_bounded = bounded;
    rand_thermal = 1'b1;
    rand_regs = !bounded;
    rand_events = 1'b1;
    trip_rate = stress ? 90 : 500;
    flush_rate = stress ? 150 : 900;
    start_delay_max = stress ? 0 : 6;
    free_delay_max = stress ? 0 : 3;
    if (stress) begin
      rec_latency_min = 2;
      rec_latency_max = 4;
    end
    for (int i = 0; i < layers; i++) begin
      int kind;
      kind = $urandom_range(0, 9);
      for (int s = 0; s < NUM_STAGES; s++) begin
        e[s] = (kind == 0) ? 0 : rnd_energy(400000);
        g[s] = (kind == 0) ? 0 : rnd_energy(150000);
      end
      if (kind == 1) e[$urandom_range(0, 3)] = rnd_energy(5000000);
      push_layer(e, g, (stress || $urandom_range(0, 3) == 0) ? $urandom_range(1, 3
                 ) : $urandom_range(4, 48), $urandom_range(0, 2) == 0, $urandom_range(0, 19) == 0,
                 $urandom_range(0, 8));
      while (gen_len.size() > 4) @(posedge clk);
      if (bounded && i % 30 == 29) begin
        while (gen_len.size() > 0 || alloc_head < alloc_tail || rec_ptr < alloc_tail)
        @(posedge clk);
        while (bias_since_free < 2) @(posedge clk);
        wait_cycles($urandom_range(0, 60));
      end
    end
    rand_events = 1'b0;
    rand_regs   = 1'b0;
    for (int s = 0; s < NUM_STAGES; s++) budget[s] = EMAX;
    commit_regs();
    drain("random");
    rand_thermal  = 1'b0;
    model_bounded = 1'b0;
    if (bounded && count_bound_cycles == 0) fail("the budget bound never armed");
    if (bounded && count_cover_checks == 0) fail("no bias_w was checked against the owed bias");
  endtask

  initial begin
    int layers;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("LAYERS=%d", layers)) layers = 1500;
    void'($urandom(seed));
    for (int s = 0; s < NUM_STAGES; s++) begin
      th_m[s] = 0;
      th_d[s] = 0;
      budget[s] = EMAX;
      act_budget[s] = EMAX;
      mo[s] = 0;
      prev_bias[s] = 0;
      bias_late[s] = 0;
    end
    for (int d = 0; d < NUM_DESC; d++) begin
      desc_free_at[d] = -100;
      m_state[d] = ST_NONE;
      m_id[d] = 0;
      m_owing[d] = 1'b0;
      m_started[d] = 1'b0;
      m_defers[d] = 0;
      m_reach[d] = REACH_NONE;
      m_eval_start[d] = 0;
      for (int s = 0; s < NUM_STAGES; s++) begin
        m_g[d][s] = 0;
        m_gk[d][s] = 0;
        m_charged[d][s] = 0;
      end
    end
    for (int i = 0; i < EXP_SLOTS; i++) begin
      x_valid[i] = 1'b0;
      a_valid[i] = 1'b0;
    end
    est_rec_valid = 1'b0;
    est_rec_desc = '0;
    est_rec_pulse = '0;
    est_rec_bias = '0;
    est_rec_kept = '0;
    est_rec_reach = '0;
    est_rec_seq = '0;
    est_rec_tag = '0;
    est_rec_shot = '0;
    est_rec_discard = 1'b0;
    int_open_valid = 1'b0;
    int_open_desc = '0;
    int_cur_seq = '0;
    pb_start_valid = 1'b0;
    pb_start_desc = '0;
    pb_end_valid = 1'b0;
    pb_end_desc = '0;
    pb_free_valid = 1'b0;
    pb_free_desc = '0;
    pb_running = 1'b0;
    pb_run_desc = '0;
    pb_remain = '0;
    thm_model = '0;
    thm_pend = '0;
    thm_publish = 1'b0;
    thm_bias_valid = 1'b0;
    thm_bias_dep = '0;
    reg_budget = '1;
    reg_cooldown = 16'd256;
    reg_defer_max = 8'd4;
    reg_dec_commit_req = 1'b0;
    reg_flush = 1'b0;
    trp_set = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    running_bench = 1'b1;
    wait_cycles(4);

    if ($test$plusargs("KEPT")) kept_random = 1'b1;
    if (test_name == "directed") directed();
    else if (test_name == "kept") kept();
    else if (test_name == "flight") flight();
    else if (test_name == "random") random_run(layers, 1'b0, 1'b0);
    else if (test_name == "stress") random_run(layers, 1'b1, 1'b0);
    else if (test_name == "bounded") random_run(layers, 1'b0, 1'b1);
    else if (test_name == "bounded_stress") random_run(layers, 1'b1, 1'b1);
    else $fatal(1, "unknown test %s", test_name);

    if (count_admit_evt != count_admit)
      fail($sformatf("%0d admit events for %0d admits", count_admit_evt, count_admit));
    if (count_defer_evt != count_defer)
      fail($sformatf("%0d defer events for %0d deferrals", count_defer_evt, count_defer));
    if (count_abort_evt != count_abort)
      fail($sformatf("%0d abort events for %0d aborts", count_abort_evt, count_abort));
    $display(
        "layers %0d admitted %0d deferrals %0d aborts %0d discarded on arrival %0d released %0d",
        alloc_tail, count_admit, count_defer, count_abort, count_arrival_discard, count_release);
    $display("longest first decision %0d cycles", max_first_latency);
    $display("chose GK %0d times and G %0d times; admit bit at most %0d cycles after the choice",
             count_charge_kept, count_charge_full, max_admit_latency);
    $display(
        "decision copies %0d, longest %0d cycles; bound armed %0d cycles, bias_w checked %0d; retired %0d, bias taken past the front %0d",
        count_commit, max_commit_latency, count_bound_cycles, count_cover_checks, count_retire,
        count_take_past_front);
    $display(
        "races: admit %0d arrival %0d bias at end %0d bias at start %0d, records after free %0d, aborts back to back %0d, reused while owed %0d (%0d discarded)",
        race_admit, race_arrival, race_bias_end, race_bias_start, count_skip, count_abort_pair,
        count_reuse, count_reuse_discarded);
    $display("discarded before their records arrived %0d", count_flight_discard);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "watchdog: simulation ran too long");
  end

endmodule
