module mpc_top_sva #(
    parameter int LOG_EN = 1
) (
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
    input logic         pb_start_valid,
    input logic [  2:0] pb_start_desc,
    input logic         pb_end_valid,
    input logic [  2:0] pb_end_desc,
    input logic [ 47:0] reg_time,
    input logic [ 16:0] est_rec_reach,
    input logic         adm_charge_valid,
    input logic [  2:0] adm_charge_desc,
    input logic         adm_charge_kept,
    input logic         trp_active,
    input logic [ 63:0] wak_power,
    input logic [  7:0] wak_begun,
    input logic [511:0] wak_masks,
    input logic [127:0] wak_leads,
    input logic         reg_flush,
    input logic         int_close_valid,
    input logic [  2:0] int_close_desc,
    input logic [  7:0] int_est_seq,
    input logic         pb_free_valid,
    input logic [  2:0] pb_free_desc,
    input logic         adm_abort_valid,
    input logic [  7:0] adm_abort_seq
);

  localparam int NUM_DESC = 8;
  localparam int NUM_CH = 64;
  localparam int MAX_PULSES = 256;
  localparam int PER_OFFSET = 4;
  localparam int DECISION_MAX = 32;
  localparam int DECISION_EXTRA = 8;
  localparam int LOG_DELAY = 4;
  localparam int ABORT_REACH = 8;
  localparam int HISTORY = 128;
  localparam int RECENT = 8;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_LOG_STATUS = 12'h060;
  localparam logic [11:0] ADDR_LOG_POP = 12'h064;
  localparam logic [11:0] ADDR_LOG_DATA0 = 12'h070;
  localparam logic [1:0] BEAT_PULSE = 2'd0;
  localparam logic [1:0] BEAT_LAYER = 2'd1;
  localparam logic [1:0] BEAT_SHOT = 2'd2;
  localparam logic [3:0] KIND_ADMIT = 4'd1;
  localparam logic [3:0] KIND_DEFER = 4'd2;
  localparam logic [3:0] KIND_ABORT = 4'd3;
  localparam logic [3:0] CAUSE_BUDGET = 4'd0;
  localparam logic [3:0] CAUSE_TRIP = 4'd2;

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

  typedef enum int {
    BY_NONE,
    BY_BIT,
    BY_FLUSH,
    BY_FORMAT,
    BY_SHOT,
    BY_OWN
  } cause_t;

  // a header that may have taken a descriptor, in stream order
  typedef struct {
    longint      header;
    logic [15:0] tag;
    int          shot;
    logic [15:0] shot_id;
    int          length;
    longint      closed;
    bit          by_tlast;
    bit          format;
    bit          uncertain;
  } opening_t;

  // a layer from its record on, in stream order
  typedef struct {
    int          seq;
    int          desc;
    logic [15:0] tag;
    int          shot;
    logic [15:0] shot_id;
    int          length;
    longint      header;
    longint      last_beat;
    longint      decided;
    cause_t      cause;
    bit          admitted;
    bit          from_log;
    longint      start;
    longint      due;
    bit          awaiting_log;
    longint      logged;
    bit          entry_done;
    bit          unsure;
  } layer_t;

  typedef struct {
    int          seq;
    int          shot;
    logic [15:0] tag;
    logic [15:0] shot_id;
    int          length;
    longint      start;
    longint      ended;
  } run_t;

  // intake state
  bit          in_shot;
  bit          dropping;
  bit          in_layer;
  int          shot;
  logic [15:0] shot_id;
  int          open_length;
  int          pulse_count;
  int          last_offset;
  int          at_offset;
  int          channel_free[NUM_CH];
  longint      abort_seen;
  longint      flush_next;
  opening_t    openings[$];

  // layers, decisions and the log
  layer_t      layers[$];
  run_t        runs[$];
  int          next_seq;
  int          desc_seq[NUM_DESC];
  int          desc_shot[NUM_DESC];
  int          desc_length[NUM_DESC];
  logic [15:0] desc_tag[NUM_DESC];
  logic [15:0] desc_shot_id[NUM_DESC];
  int          aborted_shot[$];
  int          aborted_after[$];
  longint      aborted_time[$];
  longint      flush_times[$];
  longint      rise_time[NUM_DESC];
  bit          rise_admit[NUM_DESC];
  longint      release_time;
  longint      commit_time;
  longint      decided_ahead;
  longint      last_stamp;
  int          entry_next;
  int          deferred_seq;
  bit          entries_synced;
  logic [ 7:0] admit_q;
  logic [ 7:0] discard_q;
  logic [31:0] log_word[4];
  logic [ 3:0] log_word_valid;
  bit          decision_late;

  int          layers_checked = 0;
  int          logged_first = 0;
  longint      worst_latency = 0;
  int          unverified = 0;
  int          ambiguous = 0;
  int          mismatched = 0;

  function automatic longint later(input longint a, input longint b);
    return a > b ? a : b;
  endfunction

  function automatic int index_of(input int seq);
    foreach (layers[i]) if (layers[i].seq == seq) return i;
    return -1;
  endfunction

  // intake model, which follows the format rules to know which headers take descriptors

  function automatic void close_open(input longint now, input bit by_tlast, input bit format);
    if (in_layer && openings.size() > 0 && openings[$].closed < 0) begin
      openings[$].closed = now;
      openings[$].by_tlast = by_tlast;
      openings[$].format = format;
    end
    in_layer = 1'b0;
  endfunction

  function automatic void begin_drop();
    dropping = 1'b1;
    abort_seen = -1;
  endfunction

  function automatic void new_shot(input logic [15:0] id);
    in_shot = 1'b1;
    dropping = 1'b0;
    shot++;
    shot_id = id;
    abort_seen = -1;
  endfunction

  function automatic bit pulse_fits(input logic [63:0] beat);
    int channel;
    int offset;
    int duration;
    channel = int'(beat[61:56]);
    duration = int'(beat[31:16]);
    offset = int'(beat[15:0]);
    if (pulse_count >= MAX_PULSES) return 1'b0;
    if (pulse_count > 0 && offset < last_offset) return 1'b0;
    if (pulse_count > 0 && offset == last_offset && at_offset >= PER_OFFSET) return 1'b0;
    if (duration == 0 || offset + duration > open_length) return 1'b0;
    return offset >= channel_free[channel];
  endfunction

  function automatic void take_beat(input logic [63:0] beat, input bit last, input longint now);
    bit shot_good;
    shot_good = beat[61:16] == '0 && !last;
    if (dropping) begin
      if (beat[63:62] == BEAT_SHOT && shot_good) new_shot(beat[15:0]);
      return;
    end
    case (beat[63:62])
      BEAT_SHOT: begin
        if (in_layer) close_open(now, 1'b0, 1'b1);
        if (shot_good) new_shot(beat[15:0]);
        else begin_drop();
      end
      BEAT_LAYER: begin
        if (in_layer) begin
          close_open(now, 1'b0, 1'b1);
          begin_drop();
        end else if (!in_shot) begin
          begin_drop();
        end else begin
          opening_t item;
          item.header = now;
          item.tag = beat[31:16];
          item.shot = shot;
          item.shot_id = shot_id;
          item.length = int'(beat[15:0]);
          item.closed = -1;
          item.by_tlast = 1'b0;
          item.format = 1'b0;
          item.uncertain = abort_seen >= 0;
          if (beat[61:32] != '0 || beat[15:0] == '0) begin
            item.closed = now;
            item.format = 1'b1;
            openings.push_back(item);
            begin_drop();
          end else if (last) begin
            item.closed = now;
            item.by_tlast = 1'b1;
            openings.push_back(item);
          end else begin
            openings.push_back(item);
            in_layer = 1'b1;
            open_length = item.length;
            pulse_count = 0;
            last_offset = 0;
            at_offset = 0;
            foreach (channel_free[c]) channel_free[c] = 0;
          end
        end
      end
      BEAT_PULSE: begin
        if (!in_layer) begin
          begin_drop();
        end else if (!pulse_fits(beat)) begin
          close_open(now, 1'b0, 1'b1);
          begin_drop();
        end else begin
          if (pulse_count > 0 && int'(beat[15:0]) == last_offset) at_offset++;
          else at_offset = 1;
          last_offset = int'(beat[15:0]);
          channel_free[beat[61:56]] = int'(beat[15:0]) + int'(beat[31:16]);
          pulse_count++;
          if (last) close_open(now, 1'b1, 1'b0);
        end
      end
      default: begin
        if (in_layer) close_open(now, 1'b0, 1'b1);
        begin_drop();
      end
    endcase
  endfunction

  // an abort discards the later layers of its shot, queued or still arriving, and the intake
  // drops the rest of the shot once the abort reaches it
  function automatic void abort_shot(input int shot_seq, input int after_seq, input longint when,
                                     input bit from_log);
    foreach (layers[i]) begin
      if (layers[i].shot == shot_seq && layers[i].seq > after_seq && layers[i].decided < 0) begin
        layers[i].decided = when;
        layers[i].cause = BY_SHOT;
        layers[i].from_log = from_log;
      end
    end
    aborted_shot.push_back(shot_seq);
    aborted_after.push_back(after_seq);
    aborted_time.push_back(when);
    if (aborted_shot.size() > RECENT) begin
      void'(aborted_shot.pop_front());
      void'(aborted_after.pop_front());
      void'(aborted_time.pop_front());
    end
    foreach (openings[i])
      if (openings[i].shot == shot_seq && openings[i].header >= when - LOG_DELAY - 1)
        openings[i].uncertain = 1'b1;
    if (in_shot && !dropping && shot == shot_seq && (abort_seen < 0 || when < abort_seen))
      abort_seen = when;
  endfunction

  // first decisions are posted in stream order among the layers evaluated, so a layer discarded
  // before its evaluation gets no entry and is passed over. A discard by a flush, a format error
  // or the abort of its shot within the entry's stamping delay may have come after the entry.
  function automatic bit passed_over(input layer_t item, input logic [3:0] kind,
                                     input longint stamp);
    if (item.decided < 0) return 1'b0;
    if (item.decided + LOG_DELAY < stamp) return 1'b1;
    if (item.admitted) return kind == KIND_ABORT;
    return kind == KIND_ADMIT;
  endfunction

  function automatic bit maybe_passed(input layer_t item, input longint stamp);
    return item.decided >= 0 && item.decided <= stamp && !item.admitted &&
           item.cause inside {BY_FLUSH, BY_FORMAT, BY_SHOT};
  endfunction

  function automatic void decision_entry(input logic [3:0] kind, input int count,
                                         input logic [15:0] tag, input logic [15:0] entry_shot,
                                         input longint stamp);
    int found;
    bit first;
    first = kind == KIND_DEFER ? count == 1 : count == 0;

    // a later evaluation of the layer deferred last
    if (!first) begin
      found = index_of(deferred_seq);
      if (!entries_synced) begin
        found = -1;
        foreach (layers[i])
          if (layers[i].tag == tag && layers[i].shot_id == entry_shot) found = i;
      end
      if (found >= 0 && kind == KIND_ABORT) begin
        if (layers[found].decided < 0) begin
          layers[found].decided = stamp;
          layers[found].cause = BY_OWN;
          layers[found].from_log = 1'b1;
        end
        abort_shot(layers[found].shot, layers[found].seq, stamp, 1'b1);
      end
      return;
    end

    if (!entries_synced) begin
      found = -1;
      foreach (layers[i])
        if (found < 0 && layers[i].tag == tag && layers[i].shot_id == entry_shot &&
            !layers[i].entry_done)
          found = i;
    end else begin
      int maybe;
      found = -1;
      maybe = -1;
      foreach (layers[i]) begin
        if (layers[i].seq < entry_next || passed_over(layers[i], kind, stamp)) continue;
        if (maybe_passed(layers[i], stamp)) begin
          if (maybe < 0 && layers[i].tag == tag && layers[i].shot_id == entry_shot) maybe = i;
          continue;
        end
        found = i;
        break;
      end
      if (maybe >= 0 &&
          (found < 0 || layers[found].tag != tag || layers[found].shot_id != entry_shot))
        found = maybe;

      // the order gives the layer; a tag or shot that differs means a layer was passed over
      // that the checker did not know was discarded
      if (found >= 0 && (layers[found].tag != tag || layers[found].shot_id != entry_shot)) begin
        int alternative;
        alternative = -1;
        for (int i = found + 1; i < layers.size() && alternative < 0; i++)
          if (layers[i].tag == tag && layers[i].shot_id == entry_shot) alternative = i;
        mismatched++;
        $display("mpc_top_sva: time %0d: first decision of shot %0d tag %0d stamped %0d, expected on layer %0d (shot %0d tag %0d)",
                 reg_time, entry_shot, tag, stamp, layers[found].seq, layers[found].shot_id,
                 layers[found].tag);
        for (int i = found; i < alternative; i++) begin
          layers[i].unsure = 1'b1;
          if (layers[i].awaiting_log) begin
            layers[i].awaiting_log = 1'b0;
            unverified++;
          end
        end
        found = alternative;
      end
      if (found < 0) return;
      foreach (layers[i]) if (i < found && layers[i].seq >= entry_next) layers[i].entry_done = 1'b1;
      entry_next = layers[found].seq + 1;
    end
    if (found < 0) return;

    layers[found].logged = stamp;
    layers[found].entry_done = 1'b1;
    if (kind == KIND_DEFER) deferred_seq = layers[found].seq;
    if (kind == KIND_ABORT) begin
      if (layers[found].decided < 0) begin
        layers[found].decided = stamp;
        layers[found].cause = BY_OWN;
        layers[found].from_log = 1'b1;
      end
      abort_shot(layers[found].shot, layers[found].seq, stamp, 1'b1);
    end
  endfunction

  // a trip aborts the shot of the layer running when it set
  function automatic void trip_entry(input logic [15:0] tag, input logic [15:0] entry_shot,
                                     input longint stamp);
    int found;
    found = -1;
    foreach (runs[i]) begin
      if (runs[i].start > stamp || (runs[i].ended >= 0 && runs[i].ended < stamp - 2 * LOG_DELAY))
        continue;
      if (found < 0 || runs[found].tag != tag || runs[found].shot_id != entry_shot ||
          (runs[i].tag == tag && runs[i].shot_id == entry_shot))
        found = i;
    end
    if (found >= 0) abort_shot(runs[found].shot, runs[found].seq, stamp, 1'b1);
  endfunction

  function automatic void note_entry(input logic [127:0] entry);
    logic [3:0] kind;
    logic [3:0] cause;
    longint stamp;
    kind = entry[83:80];
    cause = entry[91:88];
    stamp = longint'(entry[47:0]);
    if (kind == KIND_ADMIT || kind == KIND_DEFER || (kind == KIND_ABORT && cause == CAUSE_BUDGET))
      decision_entry(kind, int'(entry[103:96]), entry[79:64], entry[63:48], stamp);
    if (kind == KIND_ABORT && cause == CAUSE_TRIP) trip_entry(entry[79:64], entry[63:48], stamp);
    last_stamp = later(last_stamp, stamp);
  endfunction

  // an expired bound is met by a first decision in the log, or by a discard known to have come
  // in time
  function automatic void settle(input int i);
    bit in_time;
    if (layers[i].logged >= 0) begin
      in_time = layers[i].logged <= layers[i].due + LOG_DELAY;
      if (in_time) logged_first++;
    end else if (layers[i].entry_done || last_stamp > layers[i].due + 2 * LOG_DELAY) begin
      in_time = layers[i].decided >= 0 &&
                layers[i].decided <= layers[i].due + (layers[i].from_log ? LOG_DELAY : 0);
      if (in_time && layers[i].from_log) logged_first++;
    end else begin
      return;
    end
    layers[i].awaiting_log = 1'b0;
    layers[i].entry_done = 1'b1;
    if (!in_time) begin
      $display("mpc_top_sva: time %0d: layer %0d (shot %0d tag %0d) has no first decision by time %0d (bound from time %0d)",
               reg_time, layers[i].seq, layers[i].shot_id, layers[i].tag, layers[i].due,
               layers[i].start);
      decision_late = 1'b1;
    end
  endfunction

  function automatic void give_up_waiting();
    foreach (layers[i]) begin
      if (layers[i].awaiting_log) begin
        layers[i].awaiting_log = 1'b0;
        unverified++;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_shot = 1'b0;
      dropping = 1'b0;
      in_layer = 1'b0;
      shot = 0;
      shot_id = '0;
      abort_seen = -1;
      flush_next = -1;
      openings.delete();
      give_up_waiting();
      layers.delete();
      runs.delete();
      next_seq = 0;
      aborted_shot.delete();
      aborted_after.delete();
      aborted_time.delete();
      flush_times.delete();
      foreach (rise_time[d]) rise_time[d] = -1;
      release_time = -1000;
      commit_time = -1000;
      decided_ahead = 0;
      last_stamp = -1;
      entry_next = 0;
      deferred_seq = -1;
      entries_synced = 1'b1;
      admit_q = '0;
      discard_q = '0;
      log_word_valid = '0;
      decision_late = 1'b0;
    end else if (sva_armed_q) begin
      longint now;
      logic [7:0] admit_rise;
      logic [7:0] discard_rise;
      logic [7:0] rise_taken;
      bit all_ahead;
      longint ahead;
      now = longint'(reg_time);
      decision_late = 1'b0;

      // stream, after a flush acting in this cycle and an abort that has reached the intake
      if (now == flush_next) begin
        close_open(now, 1'b0, 1'b0);
        begin_drop();
      end
      if (abort_seen >= 0 && now > abort_seen + ABORT_REACH) begin
        close_open(now, 1'b0, 1'b0);
        begin_drop();
      end
      if (s_axis_tvalid && s_axis_tready && now != flush_next)
        take_beat(s_axis_tdata, s_axis_tlast, now);

      // records, in stream order, each owned by the next header that took a descriptor
      if (est_rec_valid) begin
        layer_t item;
        int found;
        bit passed;
        found = -1;
        passed = 1'b0;
        foreach (openings[i]) begin
          if (openings[i].tag == est_rec_tag) begin
            found = i;
            break;
          end
          if (!openings[i].uncertain) passed = 1'b1;
        end
        item.seq = next_seq;
        item.desc = int'(est_rec_desc);
        item.tag = est_rec_tag;
        item.unsure = found < 0 || passed;
        if (found >= 0) begin
          // a header of an aborted shot that may have been dropped, with its tag repeated later
          if (openings[found].uncertain)
            for (int j = found + 1; j < openings.size(); j++)
              if (openings[j].tag == est_rec_tag) item.unsure = 1'b1;

          // a record of the open layer means the abort reached the intake
          if (openings[found].closed < 0) begin
            openings[found].closed = now;
            if (in_layer && found == openings.size() - 1) begin
              in_layer = 1'b0;
              begin_drop();
            end
          end
          item.header = openings[found].header;
          item.shot = openings[found].shot;
          item.shot_id = openings[found].shot_id;
          item.length = openings[found].length;
          item.last_beat = openings[found].by_tlast ? openings[found].closed : now;
          item.decided = openings[found].format ? now : -1;
          item.cause = openings[found].format ? BY_FORMAT : BY_NONE;
          for (int i = 0; i <= found; i++) void'(openings.pop_front());
        end else begin
          item.header = now;
          item.shot = -1;
          item.shot_id = '0;
          item.length = 0;
          item.last_beat = now;
          item.decided = -1;
          item.cause = BY_NONE;
        end
        if (item.unsure) begin
          if (found < 0 || passed) begin
            mismatched++;
            $display("mpc_top_sva: time %0d: record of tag %0d on descriptor %0d %s", reg_time,
                     est_rec_tag, est_rec_desc,
                     found < 0 ? "matches no header" : "passes a header that took a descriptor");
          end else begin
            ambiguous++;
          end
        end
        item.admitted = 1'b0;
        item.from_log = 1'b0;
        if (rise_time[item.desc] >= item.header) begin
          item.decided = rise_time[item.desc];
          item.admitted = rise_admit[item.desc];
          item.cause = item.admitted ? BY_NONE : BY_BIT;
        end
        foreach (flush_times[i]) begin
          if (item.decided < 0 && flush_times[i] > item.header) begin
            item.decided = flush_times[i];
            item.cause = BY_FLUSH;
          end
        end
        foreach (aborted_shot[i]) begin
          if (item.decided < 0 && aborted_shot[i] == item.shot && item.seq > aborted_after[i]) begin
            item.decided = later(aborted_time[i], item.header);
            item.cause = BY_SHOT;
          end
        end
        item.start = -1;
        item.due = -1;
        item.awaiting_log = 1'b0;
        item.logged = -1;
        item.entry_done = 1'b0;
        rise_time[item.desc] = -1;
        desc_seq[item.desc] = item.seq;
        desc_shot[item.desc] = item.shot;
        desc_length[item.desc] = item.length;
        desc_tag[item.desc] = item.tag;
        desc_shot_id[item.desc] = item.shot_id;
        layers.push_back(item);
        next_seq++;
        layers_checked++;
      end

      // playback: a layer that ends before its last cycle was stopped by a trip
      if (pb_start_valid) begin
        run_t item;
        item.seq = desc_seq[pb_start_desc];
        item.shot = desc_shot[pb_start_desc];
        item.tag = desc_tag[pb_start_desc];
        item.shot_id = desc_shot_id[pb_start_desc];
        item.length = desc_length[pb_start_desc];
        item.start = now;
        item.ended = -1;
        runs.push_back(item);
        if (runs.size() > RECENT) void'(runs.pop_front());
      end
      if (pb_end_valid) begin
        for (int i = runs.size() - 1; i >= 0; i--) begin
          if (runs[i].seq == desc_seq[pb_end_desc] && runs[i].ended < 0) begin
            runs[i].ended = now;
            if (runs[i].length > 0 && now < runs[i].start + runs[i].length - 1)
              abort_shot(runs[i].shot, runs[i].seq, now, 1'b0);
            break;
          end
        end
      end

      // decision bits, laid on the layers in stream order. A flush or abort sets the discard bit
      // of a layer whose record has not arrived, and the record then takes the rise.
      admit_rise = adm_admit & ~admit_q;
      discard_rise = adm_discard & ~discard_q;
      rise_taken = '0;
      foreach (layers[i]) begin
        int d;
        d = layers[i].desc;
        if (layers[i].decided < 0 && (admit_rise[d] || discard_rise[d])) begin
          rise_taken[d] = 1'b1;
          layers[i].decided = now;
          layers[i].admitted = admit_rise[d];
          layers[i].cause = admit_rise[d] ? BY_NONE : BY_BIT;
          if (discard_rise[d] && !adm_admit[d])
            abort_shot(layers[i].shot, layers[i].seq, now, 1'b0);
        end
      end
      for (int d = 0; d < NUM_DESC; d++) begin
        if ((admit_rise[d] || discard_rise[d]) && !rise_taken[d]) begin
          rise_time[d] = now;
          rise_admit[d] = admit_rise[d];
        end
        if (discard_rise[d] && (adm_admit[d] || admit_q[d])) release_time = now;
      end
      admit_q = adm_admit;
      discard_q = adm_discard;

      // commit requests and flushes
      if (psel && penable && pwrite && pready && {paddr[11:2], 2'b00} == ADDR_CTRL && pstrb[0]) begin
        if (pwdata[1]) commit_time = now;
        if (pwdata[2]) begin
          flush_next = now + 1;
          flush_times.push_back(now + 1);
          if (flush_times.size() > RECENT) void'(flush_times.pop_front());
          foreach (layers[i]) begin
            if (layers[i].decided < 0) begin
              layers[i].decided = now + 1;
              layers[i].cause = BY_FLUSH;
            end
          end
        end
      end

      // log entries as software reads them; a lost entry breaks the order until the log has
      // drained with every layer decided
      if (psel && penable && pready && !pwrite && paddr[11:4] == ADDR_LOG_DATA0[11:4]) begin
        log_word[paddr[3:2]] = prdata;
        log_word_valid[paddr[3:2]] = 1'b1;
      end
      if (psel && penable && pready && !pwrite && {paddr[11:2], 2'b00} == ADDR_LOG_STATUS) begin
        if (prdata[31:16] != 0) begin
          entries_synced = 1'b0;
          give_up_waiting();
        end else if (!entries_synced && prdata[7:0] == 0) begin
          bit settled_all;
          settled_all = 1'b1;
          foreach (layers[i])
            if (layers[i].decided < 0 || layers[i].decided + 2 * LOG_DELAY >= now)
              settled_all = 1'b0;
          if (settled_all) begin
            entries_synced = 1'b1;
            entry_next = next_seq;
            foreach (layers[i]) layers[i].entry_done = 1'b1;
          end
        end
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
        if (all_ahead && layers[i].decided < 0 && layers[i].due < 0) begin
          longint due;
          due = layers[i].start + DECISION_MAX;
          if (release_time >= layers[i].start - DECISION_EXTRA && release_time <= now)
            due += DECISION_EXTRA;
          if (commit_time >= layers[i].start - DECISION_EXTRA && commit_time <= now)
            due += DECISION_EXTRA;
          if (now > due) begin
            layers[i].due = due;
            if (layers[i].unsure || !entries_synced || LOG_EN == 0) unverified++;
            else layers[i].awaiting_log = 1'b1;
          end
        end
        if (layers[i].awaiting_log) settle(i);
        if (layers[i].decided < 0) all_ahead = 1'b0;
        else ahead = later(ahead, layers[i].decided);
      end

      // a layer leaves once decided and its first decision in the log is placed
      while (layers.size() > 0 && layers[0].decided >= 0 && !layers[0].awaiting_log &&
             (layers[0].entry_done || layers.size() > HISTORY)) begin
        if (!layers[0].entry_done) entries_synced = 1'b0;
        if (layers[0].start >= 0 && layers[0].due < 0)
          worst_latency = later(worst_latency, layers[0].decided - layers[0].start);
        decided_ahead = later(decided_ahead, layers[0].decided);
        void'(layers.pop_front());
      end
      if (layers.size() > HISTORY) begin
        if (layers[0].awaiting_log) unverified++;
        entries_synced = 1'b0;
        decided_ahead = later(decided_ahead, layers[0].decided);
        void'(layers.pop_front());
      end
    end
  end

  // a first decision without an admit or discard bit must be a deferral or abort in the log
  a_first_decision_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !decision_late);

  // a layer charged GK begins its wakes with so few generators asleep that their wake window
  // fits in its V, which the reach gives as reach - LEAD - 24 with the layer's own LEAD
  localparam int WAKE_SPAN = 32;
  localparam int WAKE_MAX = 4;
  localparam int REACH_MARGIN = 24;

  logic [NUM_DESC-1:0] kept_charged_q;
  logic [NUM_DESC-1:0] kept_tripped_q;
  logic [NUM_DESC-1:0] begun_q;
  logic [16:0] kept_reach_q[NUM_DESC];
  logic [NUM_DESC-1:0] kept_begin;
  logic [NUM_DESC-1:0] kept_too_wide;
  int kept_begins;

  function automatic int asleep_of(input int d);
    return $countones(wak_masks[d*64+:64] & ~wak_power);
  endfunction

  function automatic int wake_window(input int asleep);
    return WAKE_SPAN * ((asleep + WAKE_MAX - 1) / WAKE_MAX) + WAKE_SPAN;
  endfunction

  function automatic int kept_window(input int d);
    return int'(kept_reach_q[d]) - int'(wak_leads[d*16+:16]) - REACH_MARGIN;
  endfunction

  // a layer live across a trip is woken again after the clear, which the kept bound leaves out
  always_comb begin
    for (int d = 0; d < NUM_DESC; d++) begin
      kept_begin[d] = wak_begun[d] && !begun_q[d] && kept_charged_q[d] && !kept_tripped_q[d] &&
          !trp_active;
      kept_too_wide[d] = kept_begin[d] && wake_window(asleep_of(d)) > kept_window(d);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_charged_q <= '0;
      kept_tripped_q <= '0;
      begun_q <= '0;
    end else begin
      begun_q <= wak_begun;
      for (int d = 0; d < NUM_DESC; d++) begin
        if (est_rec_valid && est_rec_desc == 3'(d)) begin
          kept_charged_q[d] <= 1'b0;
          kept_tripped_q[d] <= trp_active;
          kept_reach_q[d] <= est_rec_reach;
        end else begin
          if (adm_charge_valid && adm_charge_desc == 3'(d)) kept_charged_q[d] <= adm_charge_kept;
          if (trp_active) kept_tripped_q[d] <= 1'b1;
        end
      end
      kept_begins <= kept_begins + $countones(kept_begin);
    end
  end

  function automatic int first_set(input logic [NUM_DESC-1:0] bits);
    for (int d = 0; d < NUM_DESC; d++) if (bits[d]) return d;
    return 0;
  endfunction

  int wide_desc;
  int wide_asleep;
  int wide_window;
  always_comb begin
    wide_desc = first_set(kept_too_wide);
    wide_asleep = asleep_of(wide_desc);
    wide_window = kept_window(wide_desc);
  end

  a_kept_wake_window :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) kept_too_wide == '0)
  else
    $error("mpc_top_sva: time %0d: layer on descriptor %0d (tag %0d) charged GK began its wakes with %0d generators asleep, V %0d",
           $sampled(reg_time), $sampled(wide_desc), desc_tag[$sampled(wide_desc)],
           $sampled(wide_asleep), $sampled(wide_window));

  // A layer closed before a flush is discarded from the cycle after the flush, and a layer of an
  // aborted shot by the time the abort is reported, whether or not its record has arrived. A
  // budget abort leaves the admitted layers ahead of the one that failed.
  logic [NUM_DESC-1:0] closed_live_q;
  logic [NUM_DESC-1:0] closed_begun_q;
  logic [7:0] closed_seq_q[NUM_DESC];
  logic [NUM_DESC-1:0] flush_due;
  logic [NUM_DESC-1:0] flush_due_q;
  logic [NUM_DESC-1:0] abort_due;
  wire [NUM_DESC-1:0] close_bit = int_close_valid ? 8'd1 << int_close_desc : 8'd0;
  wire [NUM_DESC-1:0] start_bit = pb_start_valid ? 8'd1 << pb_start_desc : 8'd0;
  wire [NUM_DESC-1:0] free_bit = pb_free_valid ? 8'd1 << pb_free_desc : 8'd0;

  always_comb begin
    for (int d = 0; d < NUM_DESC; d++) begin
      logic waiting;
      waiting = closed_live_q[d] && !closed_begun_q[d] && !start_bit[d];
      flush_due[d] = reg_flush && waiting && !free_bit[d];
      abort_due[d] = adm_abort_valid && waiting && !adm_admit[d] &&
          closed_seq_q[d] == adm_abort_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_live_q  <= '0;
      closed_begun_q <= '0;
      flush_due_q    <= '0;
    end else begin
      closed_live_q  <= (closed_live_q | close_bit) & ~free_bit;
      closed_begun_q <= (closed_begun_q | start_bit) & ~free_bit & ~close_bit;
      flush_due_q    <= flush_due;
      for (int d = 0; d < NUM_DESC; d++) if (close_bit[d]) closed_seq_q[d] <= int_est_seq;
    end
  end

  a_flush_discards_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (adm_discard & flush_due_q) == flush_due_q);

  a_abort_discards_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (adm_discard & abort_due) == abort_due);

  final begin
    give_up_waiting();
    $display("mpc_top_sva: %0d layers timed, worst %0d cycles to an admit or discard bit, %0d first decisions found in the log, %0d not verifiable, %0d records or entries out of order, %0d ambiguous after an abort",
             layers_checked, worst_latency, logged_first, unverified, mismatched, ambiguous);
    $display("mpc_top_sva: %0d layers charged GK began their wakes untouched by a trip",
             kept_begins);
  end

endmodule

// without the log a deferral leaves no trace, so a late first decision cannot be judged
bind mpc_top mpc_top_sva #(
    .LOG_EN(LOG_EN)
) u_top_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .prdata          (prdata),
    .pready          (pready),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tdata    (s_axis_tdata),
    .s_axis_tlast    (s_axis_tlast),
    .est_rec_valid   (est_rec_valid),
    .est_rec_desc    (est_rec_desc),
    .est_rec_tag     (est_rec_tag),
    .adm_admit       (adm_admit),
    .adm_discard     (adm_discard),
    .pb_start_valid  (pb_start_valid),
    .pb_start_desc   (pb_start_desc),
    .pb_end_valid    (pb_end_valid),
    .pb_end_desc     (pb_end_desc),
    .reg_time        (reg_time),
    .est_rec_reach   (est_rec_reach),
    .adm_charge_valid(adm_charge_valid),
    .adm_charge_desc (adm_charge_desc),
    .adm_charge_kept (u_admission.adm_kept_s4),
    .trp_active      (trp_active),
    .wak_power       (wak_power),
    .wak_begun       (u_wake.wak_begun),
    .wak_masks       ({u_wake.wak_mask[7], u_wake.wak_mask[6], u_wake.wak_mask[5],
                       u_wake.wak_mask[4], u_wake.wak_mask[3], u_wake.wak_mask[2],
                       u_wake.wak_mask[1], u_wake.wak_mask[0]}),
    .wak_leads       ({u_wake.wak_lead[7], u_wake.wak_lead[6], u_wake.wak_lead[5],
                       u_wake.wak_lead[4], u_wake.wak_lead[3], u_wake.wak_lead[2],
                       u_wake.wak_lead[1], u_wake.wak_lead[0]}),
    .reg_flush       (reg_flush),
    .int_close_valid (int_close_valid),
    .int_close_desc  (int_close_desc),
    .int_est_seq     (int_est_seq),
    .pb_free_valid   (pb_free_valid),
    .pb_free_desc    (pb_free_desc),
    .adm_abort_valid (adm_abort_valid),
    .adm_abort_seq   (adm_abort_seq)
);
