module mpc_top_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [  3:0] pstrb,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [ 63:0] s_axis_tdata,
    input logic         s_axis_tlast,
    input logic         est_rec_valid,
    input logic [  2:0] est_rec_desc,
    input logic [ 15:0] est_rec_tag,
    input logic [  7:0] adm_admit,
    input logic [  7:0] adm_discard,
    input logic [ 47:0] reg_time
);

  localparam int NUM_DESC = 8;
  localparam int DECISION_MAX = 32;
  localparam int DECISION_EXTRA = 8;
  localparam int LOG_DELAY = 4;
  localparam int HISTORY = 64;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_LOG_STATUS = 12'h060;
  localparam logic [11:0] ADDR_LOG_POP = 12'h064;
  localparam logic [11:0] ADDR_LOG_DATA0 = 12'h070;
  localparam logic [3:0] KIND_DEFER = 4'd2;
  localparam logic [3:0] KIND_ABORT = 4'd3;
  localparam logic [3:0] CAUSE_BUDGET = 4'd0;
  localparam logic [3:0] CAUSE_FORMAT = 4'd1;
  localparam logic [3:0] CAUSE_TRIP = 4'd2;
  localparam logic [3:0] CAUSE_FLUSH = 4'd3;

  // the internal reset ends on the second edge after rst_n rises, and checks start one cycle
  // after that
  logic [1:0] reset_edges_q;
  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_edges_q <= '0;
      sva_armed_q <= 1'b0;
    end else if (!sva_armed_q) begin
      reset_edges_q <= reset_edges_q + 2'd1;
      if (reset_edges_q == 2'd2) sva_armed_q <= 1'b1;
    end
  end

  typedef struct {
    int          desc;
    logic [15:0] tag;
    int          shot;
    logic [15:0] shot_id;
    longint      header;
    longint      last_beat;
    longint      decided;
    longint      start;
    longint      deferred;
    bit          awaiting_log;
  } layer_t;

  typedef struct {
    logic [15:0] tag;
    longint      start;
    longint      due;
  } verdict_t;

  longint      header_times[$];
  logic [15:0] header_tags[$];
  int          header_shots[$];
  logic [15:0] header_shot_ids[$];
  int          shot;
  logic [15:0] shot_id;
  int          aborted_shot[$];
  longint      aborted_after[$];
  longint      aborted_time[$];
  longint      last_times[$];
  layer_t      layers[$];
  verdict_t    verdicts[$];
  longint      rise_time[NUM_DESC];
  longint      release_time;
  longint      commit_time;
  longint      flush_time;
  longint      decided_ahead;
  logic [ 7:0] admit_q;
  logic [ 7:0] discard_q;
  logic [31:0] log_word[4];
  logic [ 3:0] log_word_valid;
  bit          decision_late;
  int          layers_checked = 0;
  int          logged_first = 0;
  longint      worst_latency = 0;
  int          unverified = 0;

  function automatic longint later(input longint a, input longint b);
    return a > b ? a : b;
  endfunction

  function automatic int header_of(input logic [15:0] tag);
    for (int i = header_tags.size() - 1; i >= 0; i--) if (header_tags[i] == tag) return i;
    return -1;
  endfunction

  // an abort discards the later layers of its shot, queued or still arriving, and the bit of a
  // layer retired at once may never show
  function automatic void abort_after(input int shot_seq, input longint header, input longint when);
    foreach (layers[i])
      if (layers[i].shot == shot_seq && layers[i].header > header && layers[i].decided < 0)
        layers[i].decided = when;
    aborted_shot.push_back(shot_seq);
    aborted_after.push_back(header);
    aborted_time.push_back(when);
    if (aborted_shot.size() > 8) begin
      void'(aborted_shot.pop_front());
      void'(aborted_after.pop_front());
      void'(aborted_time.pop_front());
    end
  endfunction

  // last beat of a layer: the first tlast from its header on, or its record when a format
  // error, flush or abort closed it sooner
  function automatic longint last_beat_of(input longint header, input longint now);
    foreach (last_times[i]) if (last_times[i] >= header && last_times[i] < now) return last_times[i];
    return now;
  endfunction

  function automatic bit near(input longint event_time, input longint start, input longint now);
    return event_time >= start - DECISION_EXTRA && event_time <= now;
  endfunction

  function automatic void note_entry(input logic [127:0] entry);
    logic [3:0] kind;
    logic [3:0] cause;
    logic [15:0] tag;
    longint stamp;
    kind = entry[83:80];
    cause = entry[91:88];
    tag = entry[79:64];
    stamp = longint'(entry[47:0]);
    if (kind == KIND_ABORT && cause != CAUSE_FLUSH) begin
      foreach (layers[i])
        if (cause != CAUSE_TRIP && layers[i].tag == tag && layers[i].shot_id == entry[63:48] &&
            layers[i].decided < 0)
          layers[i].decided = stamp;
      for (int i = header_tags.size() - 1; i >= 0; i--) begin
        if (header_tags[i] == tag && header_shot_ids[i] == entry[63:48]) begin
          abort_after(header_shots[i], header_times[i], stamp);
          break;
        end
      end
      for (int i = verdicts.size() - 1; i >= 0; i--) begin
        foreach (layers[k]) begin
          if (layers[k].tag == verdicts[i].tag && layers[k].decided >= 0 &&
              layers[k].decided <= verdicts[i].due) begin
            verdicts.delete(i);
            logged_first++;
            break;
          end
        end
      end
    end
    if (kind == KIND_DEFER || (kind == KIND_ABORT && (cause == CAUSE_BUDGET || cause == CAUSE_FORMAT))) begin
      foreach (verdicts[i]) begin
        if (verdicts[i].tag == tag && stamp <= verdicts[i].due + LOG_DELAY) begin
          verdicts.delete(i);
          logged_first++;
          return;
        end
      end
    end

    // software can pop a deferral before its bound runs out, so keep it on the layer until then
    if (kind == KIND_DEFER) begin
      foreach (layers[i])
        if (layers[i].tag == tag && layers[i].shot_id == entry[63:48] && layers[i].decided < 0 &&
            !layers[i].awaiting_log && layers[i].deferred < 0)
          layers[i].deferred = stamp;
    end

    // entries are kept in order, so an entry well past a due time closes that verdict
    for (int i = verdicts.size() - 1; i >= 0; i--) begin
      if (stamp > verdicts[i].due + 2 * LOG_DELAY) begin
        $display("mpc_top_sva: time %0d: layer tag %0d has no first decision by time %0d (bound from time %0d)",
                 reg_time, verdicts[i].tag, verdicts[i].due, verdicts[i].start);
        decision_late = 1'b1;
        verdicts.delete(i);
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_times.delete();
      header_tags.delete();
      header_shots.delete();
      header_shot_ids.delete();
      aborted_shot.delete();
      aborted_after.delete();
      aborted_time.delete();
      shot = 0;
      shot_id = '0;
      last_times.delete();
      layers.delete();
      unverified += verdicts.size();
      verdicts.delete();
      foreach (rise_time[d]) rise_time[d] = -1;
      release_time = -1000;
      commit_time = -1000;
      flush_time = -1000;
      decided_ahead = 0;
      admit_q = '0;
      discard_q = '0;
      log_word_valid = '0;
      decision_late = 1'b0;
    end else if (sva_armed_q) begin
      longint now;
      logic [7:0] admit_rise;
      logic [7:0] discard_rise;
      bit all_ahead;
      longint ahead;
      now = longint'(reg_time);
      decision_late = 1'b0;

      // stream
      if (s_axis_tvalid && s_axis_tready) begin
        if (s_axis_tdata[63:62] == 2'd2 && s_axis_tdata[61:16] == '0 && !s_axis_tlast) begin
          shot++;
          shot_id = s_axis_tdata[15:0];
        end
        if (s_axis_tdata[63:62] == 2'd1) begin
          header_times.push_back(now);
          header_tags.push_back(s_axis_tdata[31:16]);
          header_shots.push_back(shot);
          header_shot_ids.push_back(shot_id);
          if (header_times.size() > HISTORY) begin
            void'(header_times.pop_front());
            void'(header_tags.pop_front());
            void'(header_shots.pop_front());
            void'(header_shot_ids.pop_front());
          end
        end
        if (s_axis_tlast) begin
          last_times.push_back(now);
          if (last_times.size() > HISTORY) void'(last_times.pop_front());
        end
      end

      // records, in stream order
      if (est_rec_valid) begin
        layer_t item;
        int found;
        found = header_of(est_rec_tag);
        item.desc = int'(est_rec_desc);
        item.tag = est_rec_tag;
        item.header = found >= 0 ? header_times[found] : now;
        item.shot = found >= 0 ? header_shots[found] : -1;
        item.shot_id = found >= 0 ? header_shot_ids[found] : '0;
        item.last_beat = last_beat_of(item.header, now);
        item.decided = rise_time[item.desc] >= item.header ? rise_time[item.desc] : -1;
        if (item.decided < 0 && flush_time >= item.header) item.decided = flush_time;
        foreach (aborted_shot[i])
          if (item.decided < 0 && aborted_shot[i] == item.shot && item.header > aborted_after[i])
            item.decided = later(aborted_time[i], item.header);
        item.start = -1;
        item.deferred = -1;
        item.awaiting_log = 1'b0;
        rise_time[item.desc] = -1;
        layers.push_back(item);
        layers_checked++;
      end

      // decision bits
      admit_rise = adm_admit & ~admit_q;
      discard_rise = adm_discard & ~discard_q;
      for (int d = 0; d < NUM_DESC; d++) begin
        if (admit_rise[d] || discard_rise[d]) begin
          int found;
          found = -1;
          foreach (layers[i]) if (layers[i].desc == d && layers[i].decided < 0) found = i;
          if (found >= 0) layers[found].decided = now;
          else rise_time[d] = now;
          if (found >= 0 && discard_rise[d] && !adm_admit[d])
            abort_after(layers[found].shot, layers[found].header, now);
        end
        if (discard_rise[d] && (adm_admit[d] || admit_q[d])) release_time = now;
      end
      admit_q = adm_admit;
      discard_q = adm_discard;

      // commit requests and flushes
      if (psel && penable && pwrite && pready && {paddr[11:2], 2'b00} == ADDR_CTRL && pstrb[0]) begin
        if (pwdata[1]) commit_time = now;
        if (pwdata[2]) begin
          flush_time = now + 1;
          foreach (layers[i]) if (layers[i].decided < 0) layers[i].decided = flush_time;
        end
      end

      // log entries as software reads them
      if (psel && penable && pready && !pwrite && paddr[11:4] == ADDR_LOG_DATA0[11:4]) begin
        log_word[paddr[3:2]] = prdata;
        log_word_valid[paddr[3:2]] = 1'b1;
      end
      if (psel && penable && pready && !pwrite && {paddr[11:2], 2'b00} == ADDR_LOG_STATUS &&
          prdata[31:16] != 0) begin
        unverified += verdicts.size();
        verdicts.delete();
      end
      if (psel && penable && pready && pwrite && {paddr[11:2], 2'b00} == ADDR_LOG_POP) begin
        if (log_word_valid == 4'hF) note_entry({log_word[3], log_word[2], log_word[1], log_word[0]});
        log_word_valid = '0;
      end

      // bound from the later of the last beat and the decision of every layer ahead
      all_ahead = 1'b1;
      ahead = decided_ahead;
      foreach (layers[i]) begin
        if (all_ahead && layers[i].start < 0) layers[i].start = later(layers[i].last_beat, ahead);
        if (all_ahead && layers[i].decided < 0 && !layers[i].awaiting_log) begin
          longint due;
          due = layers[i].start + DECISION_MAX;
          if (near(release_time, layers[i].start, now)) due += DECISION_EXTRA;
          if (near(commit_time, layers[i].start, now)) due += DECISION_EXTRA;
          if (now > due) begin
            layers[i].awaiting_log = 1'b1;
            if (layers[i].deferred >= 0 && layers[i].deferred <= due + LOG_DELAY) logged_first++;
            else verdicts.push_back('{layers[i].tag, layers[i].start, due});
          end
        end
        if (layers[i].decided < 0) all_ahead = 1'b0;
        else ahead = later(ahead, layers[i].decided);
      end
      while (layers.size() > 0 && layers[0].decided >= 0) begin
        if (layers[0].start >= 0 && !layers[0].awaiting_log)
          worst_latency = later(worst_latency, layers[0].decided - layers[0].start);
        decided_ahead = later(decided_ahead, layers[0].decided);
        void'(layers.pop_front());
      end
    end
  end

  // a first decision without an admit or discard bit must be a deferral or abort in the log
  a_first_decision_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !decision_late);

  final begin
    unverified += verdicts.size();
    $display("mpc_top_sva: %0d layers timed, worst %0d cycles to an admit or discard bit, %0d first decisions found in the log, %0d not verifiable",
             layers_checked, worst_latency, logged_first, unverified);
  end

endmodule

bind mpc_top mpc_top_sva u_top_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .prdata       (prdata),
    .pready       (pready),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tlast (s_axis_tlast),
    .est_rec_valid(est_rec_valid),
    .est_rec_desc (est_rec_desc),
    .est_rec_tag  (est_rec_tag),
    .adm_admit    (adm_admit),
    .adm_discard  (adm_discard),
    .reg_time     (reg_time)
);
