module mpc_playback (
    clk,
    rst_n,
    int_open_valid,
    int_open_desc,
    int_close_valid,
    int_close_desc,
    int_close_base,
    int_close_count,
    int_close_length,
    int_close_discard,
    adm_admit,
    adm_discard,
    wak_ready,
    trp_active,
    reg_flush,
    pb_que_rd_en,
    pb_que_rd_idx,
    que_rd_data,
    pb_que_rd_ptr,
    gen_issue_valid,
    gen_issue_channel,
    gen_issue_wave,
    gen_issue_amp,
    gen_issue_dur,
    pb_start_valid,
    pb_start_desc,
    pb_end_valid,
    pb_end_desc,
    pb_end_stopped,
    pb_free_valid,
    pb_free_desc,
    pb_running,
    pb_run_desc,
    pb_remain,
    pb_head_desc,
    pb_idle,
    pb_underrun_evt
);

  `include "mpc_params.vh"

  localparam WIN_DEPTH = 16;
  localparam WIN_IDX_W = 4;
  localparam WIN_PTR_W = 5;
  localparam ENTRY_W = EVT_W - 2;
  localparam READ_W = 3;
  localparam LANE_SEL_W = 2;
  localparam [WIN_PTR_W-1:0] WIN_ROOM = WIN_DEPTH - LANES;
  localparam [QUE_PTR_W-1:0] LANES_PTR = LANES;
  localparam [PULSE_CNT_W-1:0] LANES_CNT = LANES;

  input wire clk;
  input wire rst_n;
  input wire int_open_valid;
  input wire [DESC_W-1:0] int_open_desc;
  input wire int_close_valid;
  input wire [DESC_W-1:0] int_close_desc;
  input wire [QUE_PTR_W-1:0] int_close_base;
  input wire [PULSE_CNT_W-1:0] int_close_count;
  input wire [LEN_W-1:0] int_close_length;
  input wire int_close_discard;
  input wire [NUM_DESC-1:0] adm_admit;
  input wire [NUM_DESC-1:0] adm_discard;
  input wire [NUM_DESC-1:0] wak_ready;
  input wire trp_active;
  input wire reg_flush;
  output wire pb_que_rd_en;
  output wire [QUE_IDX_W-1:0] pb_que_rd_idx;
  input wire [LANES*EVT_W-1:0] que_rd_data;
  output wire [QUE_PTR_W-1:0] pb_que_rd_ptr;
  output wire [LANES-1:0] gen_issue_valid;
  output wire [LANES*CH_W-1:0] gen_issue_channel;
  output wire [LANES*WAVE_W-1:0] gen_issue_wave;
  output wire [LANES*AMP_W-1:0] gen_issue_amp;
  output wire [LANES*DUR_W-1:0] gen_issue_dur;
  output wire pb_start_valid;
  output wire [DESC_W-1:0] pb_start_desc;
  output wire pb_end_valid;
  output wire [DESC_W-1:0] pb_end_desc;
  output wire pb_end_stopped;
  output wire pb_free_valid;
  output wire [DESC_W-1:0] pb_free_desc;
  output wire pb_running;
  output wire [DESC_W-1:0] pb_run_desc;
  output wire [LEN_W-1:0] pb_remain;
  output wire [DESC_W-1:0] pb_head_desc;
  output wire pb_idle;
  output wire pb_underrun_evt;

  integer d;
  integer j;
  integer i;
  integer e;

  // descriptor table
  reg [NUM_DESC-1:0] pb_alloc_q;
  reg [NUM_DESC-1:0] pb_closed_q;
  reg [NUM_DESC-1:0] pb_cdisc_q;
  reg [NUM_DESC-1:0] pb_done_q;
  reg [NUM_DESC-1:0] pb_fetch_need_q;
  reg [NUM_DESC-1:0] pb_fetch_busy_q;
  reg [QUE_PTR_W-1:0] pb_base_q[0:NUM_DESC-1];
  reg [QUE_PTR_W-1:0] pb_last_q[0:NUM_DESC-1];
  reg [PULSE_CNT_W-1:0] pb_count_q[0:NUM_DESC-1];
  reg [LEN_W-1:0] pb_len_m1_q[0:NUM_DESC-1];
  reg [WIN_PTR_W-1:0] pb_win_start_q[0:NUM_DESC-1];

  reg [DESC_PTR_W-1:0] pb_free_ptr_q;
  reg [DESC_PTR_W-1:0] pb_dec_ptr_q;
  reg [LEN_W-1:0] pb_gap_q;
  reg [QUE_PTR_W-1:0] pb_closed_end_q;
  reg [QUE_PTR_W-1:0] pb_rd_ptr_q;

  // a decided layer waits here three cycles, so its first pulses reach the lanes four cycles after
  // the decision
  reg pb_pend_valid_s1;
  reg pb_pend_valid_s2;
  reg pb_pend_valid_s3;
  reg [DESC_W-1:0] pb_pend_desc_s1;
  reg [DESC_W-1:0] pb_pend_desc_s2;
  reg [DESC_W-1:0] pb_pend_desc_s3;
  reg [NUM_DESC-1:0] pb_cancel_s1;
  reg [NUM_DESC-1:0] pb_cancel_s2;
  reg [NUM_DESC-1:0] pb_cancel_s3;
  reg [NUM_DESC-1:0] pb_from_free_q;

  // fetcher and the read in flight
  reg pb_fch_active_q;
  reg [DESC_W-1:0] pb_fch_desc_q;
  reg [QUE_PTR_W-1:0] pb_fch_last_idx_q;
  reg [PULSE_CNT_W-1:0] pb_fch_last_left_q;
  reg [READ_W-1:0] pb_fch_last_count_q;
  reg pb_read_valid_s1;
  reg [WIN_IDX_W-1:0] pb_read_slot_s1;
  reg [READ_W-1:0] pb_read_count_s1;
  reg [LANE_SEL_W-1:0] pb_read_shift_s1;

  // prefetch window
  reg [ENTRY_W-1:0] pb_win_q[0:WIN_DEPTH-1];
  reg [WIN_PTR_W-1:0] pb_win_rd_q;
  reg [WIN_PTR_W-1:0] pb_win_wr_q;
  reg [WIN_PTR_W-1:0] pb_win_resv_base_q;
  reg [READ_W-1:0] pb_win_resv_step_q;

  // issue and running layer
  reg [LEN_W-1:0] pb_iss_time_q;
  reg [PULSE_CNT_W-1:0] pb_iss_left_q;
  reg pb_run_q;
  reg [DESC_W-1:0] pb_run_desc_q;
  reg [LEN_W-1:0] pb_remain_q;
  reg pb_end_q;
  reg pb_start_q;
  reg [DESC_W-1:0] pb_start_desc_q;

  // outputs
  reg [LANES-1:0] pb_lane_valid_q;
  reg [LANES*CH_W-1:0] pb_lane_channel_q;
  reg [LANES*WAVE_W-1:0] pb_lane_wave_q;
  reg [LANES*AMP_W-1:0] pb_lane_amp_q;
  reg [LANES*DUR_W-1:0] pb_lane_dur_q;
  reg pb_free_q;
  reg [DESC_W-1:0] pb_free_desc_q;
  reg [DESC_W-1:0] pb_head_q;
  reg pb_idle_q;
  reg pb_underrun_q;

  // Age order from the oldest descriptor. A descriptor at or above the free index is older than
  // one below it, and within each side the lower index is older.
  function [NUM_DESC-1:0] upper_set;
    input [DESC_W-1:0] free;
    integer k;
    begin
      for (k = 0; k < NUM_DESC; k = k + 1) begin
        upper_set[k] = (k[DESC_W-1:0] >= free);
      end
    end
  endfunction

  // decided layers from desc on, the set that a cancel of desc takes back
  function [NUM_DESC-1:0] cancel_set;
    input [DESC_PTR_W-1:0] free_ptr;
    input [DESC_PTR_W-1:0] dec_ptr;
    input [DESC_W-1:0] desc;
    integer k;
    reg [NUM_DESC-1:0] up;
    reg dec_upper;
    reg desc_upper;
    reg full;
    reg decided;
    reg older;
    begin
      up = upper_set(free_ptr[DESC_W-1:0]);
      dec_upper = (dec_ptr[DESC_W-1:0] >= free_ptr[DESC_W-1:0]);
      desc_upper = (desc >= free_ptr[DESC_W-1:0]);
      full = dec_ptr[DESC_W] ^ free_ptr[DESC_W] ^ !dec_upper;
      for (k = 0; k < NUM_DESC; k = k + 1) begin
        decided = full || ((up[k] == dec_upper) ? (k[DESC_W-1:0] < dec_ptr[DESC_W-1:0]) : up[k]);
        older = (up[k] == desc_upper) ? (k[DESC_W-1:0] < desc) : up[k];
        cancel_set[k] = decided && !older;
      end
    end
  endfunction

  wire [DESC_W-1:0] free_idx = pb_free_ptr_q[DESC_W-1:0];
  wire [DESC_PTR_W-1:0] dec_rel = pb_dec_ptr_q - pb_free_ptr_q;
  wire [DESC_W-1:0] head = pb_dec_ptr_q[DESC_W-1:0];
  wire head_wait = !dec_rel[DESC_W] && pb_alloc_q[head];

  // pointer of each decided layer, where a cancel sends the head back to
  wire wrap_s1 = pb_free_ptr_q[DESC_W] ^ !pb_from_free_q[pb_pend_desc_s1];
  wire wrap_s2 = pb_free_ptr_q[DESC_W] ^ !pb_from_free_q[pb_pend_desc_s2];
  wire wrap_s3 = pb_free_ptr_q[DESC_W] ^ !pb_from_free_q[pb_pend_desc_s3];
  wire [DESC_PTR_W-1:0] pend_ptr_s1 = {wrap_s1, pb_pend_desc_s1};
  wire [DESC_PTR_W-1:0] pend_ptr_s2 = {wrap_s2, pb_pend_desc_s2};
  wire [DESC_PTR_W-1:0] pend_ptr_s3 = {wrap_s3, pb_pend_desc_s3};

  reg [NUM_DESC-1:0] free_onehot;
  reg [NUM_DESC-1:0] older_mask[0:NUM_DESC-1];

  always @(*) begin
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      free_onehot[d] = (d[DESC_W-1:0] == free_idx);
      for (e = 0; e < NUM_DESC; e = e + 1) begin
        older_mask[d][e] = (pb_from_free_q[e] == pb_from_free_q[d]) ? (e < d) : pb_from_free_q[e];
      end
    end
  end

  // A trip, flush or discard that reaches a decided layer before its T cancels it and every layer
  // decided after it, and sends them back to the head. Admission discards the flushed ones a cycle
  // later, so playback must not start them in between. The cancel sets are registered a cycle
  // ahead, so the cancel conditions, which arrive late, only choose among finished masks.
  wire kill_cond_s1 = pb_pend_valid_s1 && (trp_active || reg_flush || adm_discard[pb_pend_desc_s1]);
  wire kill_cond_s2 = pb_pend_valid_s2 && (trp_active || reg_flush || adm_discard[pb_pend_desc_s2]);
  wire kill_cond_s3 = pb_pend_valid_s3 && (trp_active || reg_flush || adm_discard[pb_pend_desc_s3]);
  wire kill_s3 = kill_cond_s3;
  wire kill_s2 = kill_cond_s2 || kill_s3;
  wire kill = kill_cond_s1 || kill_s2;
  wire [NUM_DESC-1:0] kill_mask = kill_cond_s3 ? pb_cancel_s3 :
                                  kill_cond_s2 ? pb_cancel_s2 :
                                  kill_cond_s1 ? pb_cancel_s1 : {NUM_DESC{1'b0}};
  wire [DESC_PTR_W-1:0] kill_ptr = kill_cond_s3 ? pend_ptr_s3 :
                                   kill_cond_s2 ? pend_ptr_s2 : pend_ptr_s1;

  // head decision
  wire head_closed = pb_closed_q[head];
  wire head_discard = pb_cdisc_q[head] || adm_discard[head];
  wire gap_done = (pb_gap_q == {LEN_W{1'b0}});
  wire do_retire = head_wait && head_closed && head_discard && !kill;
  wire do_start = head_wait && head_closed && !head_discard && adm_admit[head] &&
      wak_ready[head] && !trp_active && !reg_flush && gap_done && !kill;

  // An index is less than LANES entries below the closed end when its row is the end's row and its
  // lane is not past the end's lane, or when its row is the row below and its lane is past it.
  // Both tests are equalities, so no subtraction follows the pick.
  wire [QUE_PTR_W-LANE_SEL_W-1:0] closed_row = pb_closed_end_q[QUE_PTR_W-1:LANE_SEL_W];
  wire [QUE_PTR_W-LANE_SEL_W-1:0] closed_row_below = closed_row - 1'b1;
  wire [LANE_SEL_W-1:0] closed_lane = pb_closed_end_q[LANE_SEL_W-1:0];

  function near_end;
    input [QUE_PTR_W-1:0] idx;
    input [QUE_PTR_W-LANE_SEL_W-1:0] row;
    input [QUE_PTR_W-LANE_SEL_W-1:0] row_below;
    input [LANE_SEL_W-1:0] lane;
    begin
      near_end = (idx[LANE_SEL_W-1:0] <= lane) ? (idx[QUE_PTR_W-1:LANE_SEL_W] == row) :
          (idx[QUE_PTR_W-1:LANE_SEL_W] == row_below);
    end
  endfunction

  // per-descriptor read figures, ready before the pick
  reg [NUM_DESC-1:0] base_tail;
  reg [NUM_DESC-1:0] base_more;
  reg [  READ_W-1:0] base_read [0:NUM_DESC-1];

  always @(*) begin
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      base_tail[d] = near_end(pb_base_q[d], closed_row, closed_row_below, closed_lane);
      base_more[d] = (pb_count_q[d] > LANES_CNT);
      base_read[d] = base_more[d] ? LANES : pb_count_q[d][READ_W-1:0];
    end
  end

  // oldest layer waiting for its fetch, and oldest cancelled fetch
  wire [NUM_DESC-1:0] fetch_cand = pb_fetch_need_q & ~kill_mask;
  wire [NUM_DESC-1:0] rewind_cand = pb_fetch_busy_q & kill_mask;
  wire fetch_sel_valid = |fetch_cand;
  wire rewind = |rewind_cand;
  reg [NUM_DESC-1:0] fetch_first;
  reg [NUM_DESC-1:0] rewind_first;
  reg [DESC_W-1:0] fetch_sel;
  reg [QUE_PTR_W-1:0] fetch_base;
  reg [PULSE_CNT_W-1:0] fetch_count;
  reg [READ_W-1:0] fetch_read;
  reg [WIN_PTR_W-1:0] rewind_ptr;
  reg fetch_tail;
  reg fetch_more;

  // one-hot picks, the oldest descriptor stands in when there is no candidate
  always @(*) begin
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      fetch_first[d] = fetch_sel_valid ? fetch_cand[d] && !(|(fetch_cand & older_mask[d])) :
          free_onehot[d];
      rewind_first[d] = rewind ? rewind_cand[d] && !(|(rewind_cand & older_mask[d])) :
          free_onehot[d];
    end
    fetch_sel   = {DESC_W{1'b0}};
    fetch_base  = {QUE_PTR_W{1'b0}};
    fetch_count = {PULSE_CNT_W{1'b0}};
    fetch_read  = {READ_W{1'b0}};
    rewind_ptr  = {WIN_PTR_W{1'b0}};
    fetch_tail  = 1'b0;
    fetch_more  = 1'b0;
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      fetch_sel   = fetch_sel | ({DESC_W{fetch_first[d]}} & d[DESC_W-1:0]);
      fetch_base  = fetch_base | ({QUE_PTR_W{fetch_first[d]}} & pb_base_q[d]);
      fetch_count = fetch_count | ({PULSE_CNT_W{fetch_first[d]}} & pb_count_q[d]);
      fetch_read  = fetch_read | ({READ_W{fetch_first[d]}} & base_read[d]);
      rewind_ptr  = rewind_ptr | ({WIN_PTR_W{rewind_first[d]}} & pb_win_start_q[d]);
      fetch_tail  = fetch_tail | (fetch_first[d] & base_tail[d]);
      fetch_more  = fetch_more | (fetch_first[d] & base_more[d]);
    end
  end

  // the reservation keeps its last step apart, so the read decision ends at the registers
  wire [WIN_PTR_W-1:0] win_resv = pb_win_resv_base_q +
      {{(WIN_PTR_W - READ_W) {1'b0}}, pb_win_resv_step_q};

  // The running fetch keeps the index and count of its last read, and the step past them is
  // added here from registers, so the select path ends at the registers without an adder.
  wire [QUE_PTR_W-1:0] keep_idx = pb_fch_last_idx_q +
      {{(QUE_PTR_W - READ_W) {1'b0}}, pb_fch_last_count_q};
  wire [PULSE_CNT_W-1:0] keep_left = pb_fch_last_left_q -
      {{(PULSE_CNT_W - READ_W) {1'b0}}, pb_fch_last_count_q};
  wire keep_more = (keep_left > LANES_CNT);
  wire [READ_W-1:0] keep_read = keep_more ? LANES : keep_left[READ_W-1:0];
  wire keep_tail = near_end(keep_idx, closed_row, closed_row_below, closed_lane);

  // fetch
  wire fch_keep = pb_fch_active_q && !kill_mask[pb_fch_desc_q];
  wire fch_valid = fch_keep || fetch_sel_valid;
  wire [DESC_W-1:0] fch_desc = fch_keep ? pb_fch_desc_q : fetch_sel;
  wire [QUE_PTR_W-1:0] fch_idx = fch_keep ? keep_idx : fetch_base;
  wire [PULSE_CNT_W-1:0] fch_left = fch_keep ? keep_left : fetch_count;
  wire [READ_W-1:0] read_count = fch_keep ? keep_read : fetch_read;
  wire fch_more = fch_keep ? keep_more : fetch_more;
  wire [WIN_PTR_W-1:0] win_used = win_resv - pb_win_rd_q;
  wire do_read = fch_valid && (win_used <= WIN_ROOM) && !trp_active;

  // near the end of the closed entries the read is moved back to end at the last closed entry,
  // because the intake may be writing the entries just past it
  wire [LANE_SEL_W-1:0] closed_ahead = closed_lane - fch_idx[LANE_SEL_W-1:0];
  wire read_tail = fch_keep ? keep_tail : fetch_tail;
  wire [QUE_IDX_W-1:0] read_back = pb_closed_end_q[QUE_IDX_W-1:0] - LANES_PTR[QUE_IDX_W-1:0];
  wire [QUE_IDX_W-1:0] read_idx = read_tail ? read_back : fch_idx[QUE_IDX_W-1:0];
  wire [LANE_SEL_W-1:0] read_shift = read_tail ? -closed_ahead : {LANE_SEL_W{1'b0}};

  // issue
  wire load = pb_pend_valid_s3 && !kill_s3;
  wire [LEN_W-1:0] iss_time = load ? {LEN_W{1'b0}} : pb_iss_time_q;
  wire [PULSE_CNT_W-1:0] iss_left = load ? pb_count_q[pb_pend_desc_s3] : pb_iss_left_q;
  wire [WIN_PTR_W-1:0] win_avail = pb_win_wr_q - pb_win_rd_q;

  reg [ENTRY_W-1:0] head_entry[0:LANES-1];
  reg [LANES-1:0] take;
  reg [READ_W-1:0] take_count;
  reg [WIN_IDX_W-1:0] head_slot;

  reg take_chain;

  always @(*) begin
    take_count = {READ_W{1'b0}};
    take_chain = !trp_active;
    for (j = 0; j < LANES; j = j + 1) begin
      head_slot = pb_win_rd_q[WIN_IDX_W-1:0] + j[WIN_IDX_W-1:0];
      head_entry[j] = pb_win_q[head_slot];
      take_chain = take_chain && (win_avail > j[WIN_PTR_W-1:0]) &&
          (iss_left > j[PULSE_CNT_W-1:0]) &&
          (head_entry[j][PULSE_OFS_MSB:PULSE_OFS_LSB] == iss_time);
      take[j] = take_chain;
      if (take_chain) begin
        take_count = take_count + 1'b1;
      end
    end
  end

  // the stop comes in the first trip cycle, a layer's last included, so pb_end is not registered
  wire stop = trp_active && pb_run_q;
  wire end_now = pb_end_q || stop;
  wire [LEN_W-1:0] load_len_m1 = pb_len_m1_q[pb_pend_desc_s3];

  // free in order
  wire free_now = pb_alloc_q[free_idx] && pb_done_q[free_idx];

  // next head and idle
  wire pend_next_s2 = pb_pend_valid_s1 && !kill;
  wire pend_next_s3 = pb_pend_valid_s2 && !kill_s2;
  wire [DESC_PTR_W-1:0] dec_ptr_next = kill ? kill_ptr :
                                       (do_start || do_retire) ? pb_dec_ptr_q + 1'b1 :
                                       pb_dec_ptr_q;
  wire [DESC_W-1:0] head_next = pend_next_s3 ? pb_pend_desc_s2 :
                                pend_next_s2 ? pb_pend_desc_s1 :
                                do_start ? head : dec_ptr_next[DESC_W-1:0];
  wire [DESC_PTR_W-1:0] free_ptr_next = pb_free_ptr_q + {{(DESC_PTR_W - 1) {1'b0}}, free_now};
  reg [NUM_DESC-1:0] alloc_next;

  always @(*) begin
    alloc_next = pb_alloc_q;
    if (free_now) begin
      alloc_next[free_idx] = 1'b0;
    end
    if (int_open_valid) begin
      alloc_next[int_open_desc] = 1'b1;
    end
  end

  // Discarded layers are retired one per cycle and can still be at the head when a layer ends,
  // so the underrun looks past them to the first undecided layer that is not discarded.
  reg [NUM_DESC-1:0] skip;
  reg [NUM_DESC-1:0] waiting;
  reg [NUM_DESC-1:0] first_waiting;
  reg [DESC_W-1:0] head_dist[0:NUM_DESC-1];
  reg [DESC_W:0] free_dist;

  always @(*) begin
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      head_dist[d] = d[DESC_W-1:0] - head;
      free_dist = dec_rel + {1'b0, head_dist[d]};
      skip[d] = pb_alloc_q[d] && (pb_cdisc_q[d] || adm_discard[d]);
      waiting[d] = !free_dist[DESC_W] && pb_alloc_q[d] &&
          !(adm_admit[d] || adm_discard[d] || pb_cdisc_q[d]);
    end
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      first_waiting[d] = waiting[d];
      for (e = 0; e < NUM_DESC; e = e + 1) begin
        first_waiting[d] = first_waiting[d] && (skip[e] || (head_dist[e] >= head_dist[d]));
      end
    end
  end

  wire pend_any = pb_pend_valid_s1 || pb_pend_valid_s2 || pb_pend_valid_s3;
  wire underrun = pb_end_q && !stop && !pend_any && (|first_waiting);

  // descriptor state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_alloc_q <= {NUM_DESC{1'b0}};
      pb_closed_q <= {NUM_DESC{1'b0}};
      pb_cdisc_q <= {NUM_DESC{1'b0}};
      pb_done_q <= {NUM_DESC{1'b0}};
      pb_fetch_need_q <= {NUM_DESC{1'b0}};
      pb_fetch_busy_q <= {NUM_DESC{1'b0}};
    end else begin
      pb_alloc_q <= alloc_next;
      for (d = 0; d < NUM_DESC; d = d + 1) begin
        if (free_now && (free_idx == d[DESC_W-1:0])) begin
          pb_closed_q[d] <= 1'b0;
          pb_cdisc_q[d] <= 1'b0;
          pb_done_q[d] <= 1'b0;
          pb_fetch_need_q[d] <= 1'b0;
          pb_fetch_busy_q[d] <= 1'b0;
        end
        if (int_close_valid && (int_close_desc == d[DESC_W-1:0])) begin
          pb_closed_q[d] <= 1'b1;
          pb_cdisc_q[d]  <= int_close_discard;
        end
        if (kill_mask[d]) begin
          pb_done_q[d] <= 1'b0;
          pb_fetch_need_q[d] <= 1'b0;
          pb_fetch_busy_q[d] <= 1'b0;
        end
        if (do_start && (head == d[DESC_W-1:0])) begin
          pb_fetch_need_q[d] <= (pb_count_q[d] != {PULSE_CNT_W{1'b0}});
        end
        if ((do_retire && (head == d[DESC_W-1:0])) || (end_now && (pb_run_desc_q == d[DESC_W-1:0]))) begin
          pb_done_q[d] <= 1'b1;
        end
        if (do_read && !fch_keep && (fetch_sel == d[DESC_W-1:0])) begin
          pb_fetch_need_q[d] <= 1'b0;
          pb_fetch_busy_q[d] <= 1'b1;
        end
      end
    end
  end

  // descriptor fields, qualified by the closed bit
  always @(posedge clk) begin
    if (int_close_valid) begin
      pb_base_q[int_close_desc] <= int_close_base;
      pb_last_q[int_close_desc] <= int_close_base + {1'b0, int_close_count};
      pb_count_q[int_close_desc] <= int_close_count;
      pb_len_m1_q[int_close_desc] <= (int_close_length == {LEN_W{1'b0}}) ? {LEN_W{1'b0}} :
          int_close_length - 1'b1;
    end
    if (do_read && !fch_keep) begin
      pb_win_start_q[fetch_sel] <= win_resv;
    end
  end

  // decision and start pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_free_ptr_q <= {DESC_PTR_W{1'b0}};
      pb_dec_ptr_q <= {DESC_PTR_W{1'b0}};
      pb_gap_q <= {LEN_W{1'b0}};
      pb_closed_end_q <= {QUE_PTR_W{1'b0}};
      pb_rd_ptr_q <= {QUE_PTR_W{1'b0}};
      pb_pend_valid_s1 <= 1'b0;
      pb_pend_valid_s2 <= 1'b0;
      pb_pend_valid_s3 <= 1'b0;
      pb_pend_desc_s1 <= {DESC_W{1'b0}};
      pb_pend_desc_s2 <= {DESC_W{1'b0}};
      pb_pend_desc_s3 <= {DESC_W{1'b0}};
      pb_cancel_s1 <= {NUM_DESC{1'b0}};
      pb_cancel_s2 <= {NUM_DESC{1'b0}};
      pb_cancel_s3 <= {NUM_DESC{1'b0}};
      pb_from_free_q <= {NUM_DESC{1'b1}};
    end else begin
      pb_dec_ptr_q  <= dec_ptr_next;
      pb_free_ptr_q <= free_ptr_next;
      if (free_now) begin
        pb_rd_ptr_q <= pb_last_q[free_idx];
      end

      if (trp_active || kill) begin
        pb_gap_q <= {LEN_W{1'b0}};
      end else if (do_start) begin
        pb_gap_q <= pb_len_m1_q[head];
      end else if (!gap_done) begin
        pb_gap_q <= pb_gap_q - 1'b1;
      end

      if (int_close_valid) begin
        pb_closed_end_q <= int_close_base + {1'b0, int_close_count};
      end

      pb_pend_valid_s1 <= do_start;
      pb_pend_valid_s2 <= pend_next_s2;
      pb_pend_valid_s3 <= pend_next_s3;
      pb_pend_desc_s1 <= head;
      pb_pend_desc_s2 <= pb_pend_desc_s1;
      pb_pend_desc_s3 <= pb_pend_desc_s2;

      // age masks for the pointers of the next cycle
      pb_cancel_s1 <= cancel_set(free_ptr_next, dec_ptr_next, head);
      pb_cancel_s2 <= cancel_set(free_ptr_next, dec_ptr_next, pb_pend_desc_s1);
      pb_cancel_s3 <= cancel_set(free_ptr_next, dec_ptr_next, pb_pend_desc_s2);
      pb_from_free_q <= upper_set(free_ptr_next[DESC_W-1:0]);
    end
  end

  // fetcher
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_fch_active_q <= 1'b0;
      pb_fch_desc_q <= {DESC_W{1'b0}};
      pb_fch_last_idx_q <= {QUE_PTR_W{1'b0}};
      pb_fch_last_left_q <= {PULSE_CNT_W{1'b0}};
      pb_fch_last_count_q <= {READ_W{1'b0}};
      pb_read_valid_s1 <= 1'b0;
      pb_read_slot_s1 <= {WIN_IDX_W{1'b0}};
      pb_read_count_s1 <= {READ_W{1'b0}};
      pb_read_shift_s1 <= {LANE_SEL_W{1'b0}};
      pb_win_rd_q <= {WIN_PTR_W{1'b0}};
      pb_win_wr_q <= {WIN_PTR_W{1'b0}};
      pb_win_resv_base_q <= {WIN_PTR_W{1'b0}};
      pb_win_resv_step_q <= {READ_W{1'b0}};
    end else begin
      if (trp_active) begin
        pb_fch_active_q <= 1'b0;
      end else if (do_read) begin
        pb_fch_active_q <= fch_more;
        pb_fch_desc_q <= fch_desc;
        pb_fch_last_idx_q <= fch_idx;
        pb_fch_last_left_q <= fch_left;
        pb_fch_last_count_q <= read_count;
      end else if (!fch_keep) begin
        pb_fch_active_q <= 1'b0;
      end

      pb_read_valid_s1 <= do_read;
      pb_read_slot_s1  <= win_resv[WIN_IDX_W-1:0];
      pb_read_count_s1 <= read_count;
      pb_read_shift_s1 <= read_shift;

      if (trp_active) begin
        pb_win_rd_q <= {WIN_PTR_W{1'b0}};
        pb_win_wr_q <= {WIN_PTR_W{1'b0}};
        pb_win_resv_base_q <= {WIN_PTR_W{1'b0}};
        pb_win_resv_step_q <= {READ_W{1'b0}};
      end else begin
        pb_win_rd_q <= pb_win_rd_q + {{(WIN_PTR_W - READ_W) {1'b0}}, take_count};
        if (rewind) begin
          pb_win_wr_q <= rewind_ptr;
          pb_win_resv_base_q <= rewind_ptr;
          pb_win_resv_step_q <= {READ_W{1'b0}};
        end else begin
          pb_win_wr_q <= win_resv;
          pb_win_resv_base_q <= win_resv;
          pb_win_resv_step_q <= do_read ? read_count : {READ_W{1'b0}};
        end
      end
    end
  end

  // window fill
  reg [WIN_IDX_W-1:0] fill_rel;
  reg [LANE_SEL_W-1:0] fill_lane;
  reg [WIN_DEPTH-1:0] fill_en;
  reg [ENTRY_W-1:0] fill_entry[0:WIN_DEPTH-1];

  always @(*) begin
    for (i = 0; i < WIN_DEPTH; i = i + 1) begin
      fill_rel = i[WIN_IDX_W-1:0] - pb_read_slot_s1;
      fill_lane = pb_read_shift_s1 + fill_rel[LANE_SEL_W-1:0];
      fill_en[i] = pb_read_valid_s1 && ({1'b0, fill_rel} < {2'b00, pb_read_count_s1});
      fill_entry[i] = que_rd_data[fill_lane*EVT_W+:ENTRY_W];
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < WIN_DEPTH; i = i + 1) begin
      if (fill_en[i]) begin
        pb_win_q[i] <= fill_entry[i];
      end
    end
  end

  // issue lanes and layer timing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_iss_time_q <= {LEN_W{1'b0}};
      pb_iss_left_q <= {PULSE_CNT_W{1'b0}};
      pb_run_q <= 1'b0;
      pb_run_desc_q <= {DESC_W{1'b0}};
      pb_remain_q <= {LEN_W{1'b0}};
      pb_end_q <= 1'b0;
      pb_start_q <= 1'b0;
      pb_start_desc_q <= {DESC_W{1'b0}};
      pb_lane_valid_q <= {LANES{1'b0}};
      pb_lane_channel_q <= {(LANES * CH_W) {1'b0}};
      pb_lane_wave_q <= {(LANES * WAVE_W) {1'b0}};
      pb_lane_amp_q <= {(LANES * AMP_W) {1'b0}};
      pb_lane_dur_q <= {(LANES * DUR_W) {1'b0}};
    end else begin
      pb_iss_time_q <= iss_time + 1'b1;
      pb_iss_left_q <= trp_active ? {PULSE_CNT_W{1'b0}} :
          iss_left - {{(PULSE_CNT_W - READ_W) {1'b0}}, take_count};

      pb_start_q <= load;
      pb_start_desc_q <= pb_pend_desc_s3;
      if (load) begin
        pb_run_q <= 1'b1;
        pb_run_desc_q <= pb_pend_desc_s3;
        pb_remain_q <= load_len_m1;
        pb_end_q <= (load_len_m1 == {LEN_W{1'b0}});
      end else if (pb_run_q && !end_now) begin
        pb_remain_q <= pb_remain_q - 1'b1;
        pb_end_q <= (pb_remain_q == {{(LEN_W - 1) {1'b0}}, 1'b1});
      end else begin
        pb_run_q <= 1'b0;
        pb_remain_q <= {LEN_W{1'b0}};
        pb_end_q <= 1'b0;
      end

      pb_lane_valid_q <= take;
      for (j = 0; j < LANES; j = j + 1) begin
        pb_lane_channel_q[j*CH_W+:CH_W] <=
            take[j] ? head_entry[j][PULSE_CH_MSB:PULSE_CH_LSB] : {CH_W{1'b0}};
        pb_lane_wave_q[j*WAVE_W+:WAVE_W] <=
            take[j] ? head_entry[j][PULSE_WAVE_MSB:PULSE_WAVE_LSB] : {WAVE_W{1'b0}};
        pb_lane_amp_q[j*AMP_W+:AMP_W] <=
            take[j] ? head_entry[j][PULSE_AMP_MSB:PULSE_AMP_LSB] : {AMP_W{1'b0}};
        pb_lane_dur_q[j*DUR_W+:DUR_W] <=
            take[j] ? head_entry[j][PULSE_DUR_MSB:PULSE_DUR_LSB] : {DUR_W{1'b0}};
      end
    end
  end

  // free, head, idle, underrun
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_free_q <= 1'b0;
      pb_free_desc_q <= {DESC_W{1'b0}};
      pb_head_q <= {DESC_W{1'b0}};
      pb_idle_q <= 1'b1;
      pb_underrun_q <= 1'b0;
    end else begin
      pb_free_q <= free_now;
      pb_free_desc_q <= free_idx;
      pb_head_q <= head_next;
      pb_idle_q <= (alloc_next == {NUM_DESC{1'b0}});
      pb_underrun_q <= underrun;
    end
  end

  assign pb_que_rd_en = do_read;
  assign pb_que_rd_idx = read_idx;
  assign pb_que_rd_ptr = pb_rd_ptr_q;
  assign gen_issue_valid = pb_lane_valid_q;
  assign gen_issue_channel = pb_lane_channel_q;
  assign gen_issue_wave = pb_lane_wave_q;
  assign gen_issue_amp = pb_lane_amp_q;
  assign gen_issue_dur = pb_lane_dur_q;
  assign pb_start_valid = pb_start_q;
  assign pb_start_desc = pb_start_desc_q;
  assign pb_end_valid = end_now;
  assign pb_end_desc = pb_run_desc_q;
  assign pb_end_stopped = stop;
  assign pb_free_valid = pb_free_q;
  assign pb_free_desc = pb_free_desc_q;
  assign pb_running = pb_run_q;
  assign pb_run_desc = pb_run_desc_q;
  assign pb_remain = pb_remain_q;
  assign pb_head_desc = pb_head_q;
  assign pb_idle = pb_idle_q;
  assign pb_underrun_evt = pb_underrun_q;

endmodule
