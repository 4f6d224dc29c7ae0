module mpc_playback_sva (
    input logic clk,
    input logic rst_n,
    input logic trp_active,
    input logic pb_que_rd_en,
    input logic [8:0] pb_que_rd_idx,
    input logic [9:0] pb_que_rd_ptr,
    input logic [3:0] gen_issue_valid,
    input logic [23:0] gen_issue_channel,
    input logic [31:0] gen_issue_wave,
    input logic [63:0] gen_issue_amp,
    input logic [63:0] gen_issue_dur,
    input logic pb_start_valid,
    input logic [2:0] pb_start_desc,
    input logic pb_end_valid,
    input logic [2:0] pb_end_desc,
    input logic pb_end_stopped,
    input logic pb_free_valid,
    input logic [2:0] pb_free_desc,
    input logic pb_running,
    input logic [2:0] pb_run_desc,
    input logic [15:0] pb_remain,
    input logic pb_idle,
    input logic pb_underrun_evt,
    input logic int_open_valid,
    input logic [2:0] int_open_desc,
    input logic int_close_discard,
    input logic [8:0] closed_end,
    input logic [4:0] win_rd,
    input logic [4:0] win_wr,
    input logic [4:0] win_resv,
    input logic [15:0] head_offset,
    input logic [15:0] iss_time,
    input logic [8:0] iss_left,
    input logic [8:0] iss_left_q,
    input logic rewind,
    input logic kill,
    input logic do_start,
    input logic do_retire,
    input logic [3:0] free_ptr,
    input logic [3:0] dec_ptr,
    input logic int_close_valid,
    input logic [2:0] int_close_desc,
    input logic [9:0] int_close_base,
    input logic [8:0] int_close_count,
    input logic [7:0] adm_admit,
    input logic [7:0] adm_discard,
    input logic reg_flush
);

  // checks start one cycle after reset, because reset releases at a clock edge and the first
  // edge after it still finds every register at its reset value
  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_armed_q <= 1'b0;
    else sva_armed_q <= 1'b1;
  end

  // proved in formal/playback_formal.sv and checked here in every test
  logic [9:0] layer_end[8];

  always_ff @(posedge clk) begin
    if (int_close_valid) layer_end[int_close_desc] <= int_close_base + 10'(int_close_count);
  end

  // admission discards an admitted layer only after a flush or trip; the unit bench also
  // discards without one to exercise the kills, and the proof assumes it never does
  logic [7:0] admit_last;
  logic [7:0] discard_last;
  logic stop_last;

  always_ff @(posedge clk) begin
    admit_last <= adm_admit;
    discard_last <= adm_discard;
    stop_last <= reg_flush || trp_active;
  end

  wire bare_discard = |(adm_discard & ~discard_last & admit_last) && !stop_last;

  ap_start_admitted :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_start_valid && !bare_discard |-> adm_admit[pb_start_desc] && !adm_discard[pb_start_desc]);

  ap_free_at_layer_end :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_free_valid |-> pb_que_rd_ptr == layer_end[pb_free_desc]);

  logic [2:0] free_expect;
  logic [8:0] read_ahead;
  logic [4:0] win_used;
  logic [4:0] win_avail;
  logic [3:0] dec_rel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_expect <= 3'd0;
    end else if (pb_free_valid) begin
      free_expect <= free_expect + 3'd1;
    end
  end

  assign read_ahead = closed_end - pb_que_rd_idx;
  assign win_used = win_resv - win_rd;
  assign win_avail = win_wr - win_rd;
  assign dec_rel = dec_ptr - free_ptr;

  // issue lanes
  a_lanes_packed :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      gen_issue_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});

  a_lane_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (gen_issue_valid == 4'b0000) |-> (gen_issue_channel == '0 && gen_issue_wave == '0 &&
      gen_issue_amp == '0 && gen_issue_dur == '0));

  a_trip_silences_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) trp_active |=> gen_issue_valid == 4'b0000);

  a_lanes_only_running :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) (gen_issue_valid != 4'b0000) |-> pb_running);

  // layer timing
  a_no_start_in_trip :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) trp_active |=> !pb_start_valid);

  a_start_runs :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_start_valid |-> pb_running && pb_run_desc == pb_start_desc);

  a_remain_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_running && !pb_end_valid |=>
      pb_running && !pb_start_valid && pb_remain == $past(pb_remain) - 16'd1);

  a_end_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_end_valid && !pb_end_stopped |-> pb_remain == 16'd0);

  a_end_while_running :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) pb_end_valid |-> pb_running);

  a_stop_only_on_trip :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) pb_end_stopped |-> trp_active && pb_end_valid);

  // admission aborts the shot of a layer running in the first trip cycle, its last cycle included
  a_stop_when_running :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      trp_active && pb_running |-> pb_end_valid && pb_end_stopped);

  a_end_releases :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_end_valid |=> !pb_running || pb_start_valid);

  a_layer_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_end_valid && !pb_end_stopped |-> iss_left_q == 9'd0);

  a_underrun_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) pb_underrun_evt |-> $past(pb_end_valid));

  // Layers in stream order at the ports: the next one to open, and the layers closed as
  // discarded. A layer after the ended one is opened when it lies between it and open_next.
  logic [2:0] open_next;
  logic [7:0] close_discarded;
  logic [7:0] counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_next <= 3'd0;
      close_discarded <= 8'd0;
    end else begin
      if (int_open_valid) begin
        open_next <= int_open_desc + 3'd1;
        close_discarded[int_open_desc] <= 1'b0;
      end
      if (int_close_valid && int_close_discard) close_discarded[int_close_desc] <= 1'b1;
    end
  end

  // the next layer after the ended one that is not discarded, and whether it is still undecided
  logic next_found;
  logic next_undecided;
  logic [2:0] next_desc;
  logic searching;
  logic [2:0] later;

  always_comb begin
    next_found = 1'b0;
    next_desc  = 3'd0;
    searching  = 1'b1;
    for (int step = 1; step < 8; step++) begin
      later = pb_end_desc + 3'(step);
      if (later == open_next) searching = 1'b0;
      if (searching && !(close_discarded[later] || adm_discard[later])) begin
        next_found = 1'b1;
        next_desc  = later;
        searching  = 1'b0;
      end
    end
    next_undecided = next_found && !adm_admit[next_desc];
  end

  // a trip in the end cycle makes the end a stop
  wire underrun_due = pb_end_valid && !trp_active && next_undecided;

  a_underrun_next_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      !bare_discard |=> pb_underrun_evt == $past(underrun_due));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted <= 8'd0;
    end else begin
      if (int_open_valid) counted[int_open_desc] <= 1'b0;
      if (underrun_due && !bare_discard) counted[next_desc] <= 1'b1;
    end
  end

  a_underrun_once :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      underrun_due && !bare_discard |-> !counted[next_desc]);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) pb_idle |-> !pb_running);

  // descriptors and free pointer
  a_free_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) pb_free_valid |-> pb_free_desc == free_expect);

  a_rd_ptr_on_free :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !pb_free_valid |-> $stable(pb_que_rd_ptr));

  a_dec_ptr_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) dec_rel <= 4'd8);

  a_one_head_action :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !(do_start && do_retire));

  a_no_decision_on_cancel :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) kill |-> !do_start && !do_retire);

  // queue reads and prefetch window
  a_read_inside_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_que_rd_en |-> read_ahead >= 9'd4 || read_ahead == 9'd0);

  a_window_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) win_used <= 5'd16 && win_avail <= win_used);

  a_no_read_on_rewind :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) rewind |-> !pb_que_rd_en);

  a_entry_not_late :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      !trp_active && iss_left != 9'd0 && win_avail != 5'd0 |-> head_offset >= iss_time);

endmodule

bind mpc_playback mpc_playback_sva u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .trp_active       (trp_active),
    .pb_que_rd_en     (pb_que_rd_en),
    .pb_que_rd_idx    (pb_que_rd_idx),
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
    .pb_idle          (pb_idle),
    .pb_underrun_evt  (pb_underrun_evt),
    .int_open_valid   (int_open_valid),
    .int_open_desc    (int_open_desc),
    .int_close_discard(int_close_discard),
    .closed_end       (pb_closed_end_q[8:0]),
    .win_rd           (pb_win_rd_q),
    .win_wr           (pb_win_wr_q),
    .win_resv         (win_resv),
    .head_offset      (head_entry[0][15:0]),
    .iss_time         (iss_time),
    .iss_left         (iss_left),
    .iss_left_q       (pb_iss_left_q),
    .rewind           (rewind),
    .kill             (kill),
    .do_start         (do_start),
    .do_retire        (do_retire),
    .free_ptr         (pb_free_ptr_q),
    .dec_ptr          (pb_dec_ptr_q),
    .int_close_valid  (int_close_valid),
    .int_close_desc   (int_close_desc),
    .int_close_base   (int_close_base),
    .int_close_count  (int_close_count),
    .adm_admit        (adm_admit),
    .adm_discard      (adm_discard),
    .reg_flush        (reg_flush)
);
