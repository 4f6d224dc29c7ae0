module mpc_fbs_exec_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        m_axis_evt_tvalid,
    input logic        m_axis_evt_tready,
    input logic [63:0] m_axis_evt_tdata,
    input logic        m_axis_evt_tlast,
    input logic        fet_head_valid,
    input logic [64:0] fet_head_word,
    input logic        fet_next_valid,
    input logic        fet_target_valid,
    input logic [ 1:0] exe_fetch_take,
    input logic        exe_fetch_redirect,
    input logic        exe_fetch_redirect_hit,
    input logic        trk_resolve_valid,
    input logic [ 5:0] trk_resolve_slot,
    input logic [ 4:0] trk_resolve_qubit,
    input logic        res_pop,
    input logic        exe_run_q,
    input logic        exe_open_q,
    input logic        exe_cancel_owed_q,
    input logic        exe_cancel_go,
    input logic        exe_skid_valid_q,
    input logic        exe_beat_load,
    input logic        exe_act_issue,
    input logic        exe_pick_head,
    input logic        exe_layer_end_q,
    input logic        exe_act_measure,
    input logic        exe_act_error,
    input logic        exe_act_halt,
    input logic        exe_act_recover,
    input logic [ 4:0] exe_qubit,
    input logic [ 5:0] exe_slot,
    input logic [63:0] exe_busy_q,
    input logic [63:0] exe_open_bits_q,
    input logic [95:0] exe_queue_q,
    input logic [95:0] exe_queue_open_q,
    input logic        exe_resolve_open_q,
    input logic [ 4:0] exe_resolve_qubit_q,
    input logic [ 7:0] exe_free_q,
    input logic [ 6:0] exe_pending_q,
    input logic [ 2:0] exe_depth_q,
    input logic        exe_idle
);

  localparam int NUM_QUBITS = 32;
  localparam int QUEUE_DEPTH = 4;
  localparam int RES_DEPTH = 128;
  localparam int NUM_SLOTS = 64;
  localparam int STACK_DEPTH = 4;
  localparam logic [1:0] KIND_CONTROL = 2'd3;
  localparam logic [63:0] CANCEL_BEAT = 64'hC000_0000_0000_0000;

  // checks start one cycle after reset, because the first edge after the release still finds
  // every register at its reset value
  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_armed_q <= 1'b0;
    else sva_armed_q <= 1'b1;
  end

  function automatic int queue_used(logic [95:0] counts, int qubit);
    return int'(counts[qubit*3+:3]);
  endfunction

  logic queue_over;
  logic queue_open_over;
  always_comb begin
    queue_over = 1'b0;
    queue_open_over = 1'b0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (queue_used(exe_queue_q, q) > QUEUE_DEPTH) queue_over = 1'b1;
      if (queue_used(
              exe_queue_open_q, q
          ) > queue_used(
              exe_queue_q, q
          ) + int'(exe_resolve_open_q && int'(exe_resolve_qubit_q) == q))
        queue_open_over = 1'b1;
    end
  end

  // event stream handshake
  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      m_axis_evt_tvalid && !m_axis_evt_tready |=> m_axis_evt_tvalid &&
      $stable(
      m_axis_evt_tdata
  ) && $stable(
      m_axis_evt_tlast
  ))
  else $error("event beat changed or dropped before its transfer");

  a_evt_known :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      m_axis_evt_tvalid |-> !$isunknown(
      {m_axis_evt_tdata, m_axis_evt_tlast}
  ))
  else $error("event beat carries unknown bits");

  // output path
  a_load_with_room :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_beat_load |-> !exe_skid_valid_q)
  else $error("beat loaded while the skid buffer is full");

  a_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      !(exe_act_issue && exe_cancel_go))
  else $error("a stream word and a cancel beat issued in one cycle");

  a_cancel_only_open :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) exe_cancel_go |-> exe_open_q)
  else $error("cancel beat with no open layer");

  // a cancel beat never follows a beat with tlast in stream order, since no layer is then open
  logic last_sent_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_sent_q <= 1'b1;
    else if (m_axis_evt_tvalid && m_axis_evt_tready) last_sent_q <= m_axis_evt_tlast;
  end

  a_cancel_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      m_axis_evt_tvalid && m_axis_evt_tready && m_axis_evt_tdata == CANCEL_BEAT |-> !last_sent_q)
  else $error("cancel beat sent with no layer open");

  // one control word and one stream word a cycle
  a_issue_from_stream_head :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_act_issue && exe_pick_head |-> fet_head_word[63:62] != KIND_CONTROL)
  else $error("a control word issued as a beat");

  a_successor_after_control :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_act_issue && !exe_pick_head |-> fet_head_word[63:62] == KIND_CONTROL)
  else $error("a successor issued behind a stream word");

  a_actions_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $onehot0(
      {exe_act_measure, exe_act_error, exe_act_halt, exe_act_recover}
  ))
  else $error("two control actions in one cycle");

  a_act_running :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_act_issue || exe_act_measure || exe_act_error |-> exe_run_q && fet_head_valid)
  else $error("a word executed while stopped or without a head");

  // fetch handshake
  a_take_two :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_fetch_take == 2'd2 |-> fet_next_valid && fet_head_valid)
  else $error("take 2 without a valid successor");

  a_take_three :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) exe_fetch_take != 2'd3)
  else $error("take 3");

  a_hit :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_fetch_redirect_hit |-> exe_fetch_redirect && fet_target_valid && exe_act_issue)
  else $error("redirect hit without the target word");

  a_take_with_redirect :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_fetch_redirect |-> exe_fetch_take != 2'd2)
  else $error("take 2 with a redirect");

  // measurement resources
  a_measure_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_act_measure |-> !exe_busy_q[exe_slot])
  else $error("MEASURE issued on a busy slot %0d", exe_slot);

  a_measure_queue_place :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_act_measure |-> queue_used(
      exe_queue_q, int'(exe_qubit)
  ) < QUEUE_DEPTH)
  else $error("MEASURE issued on the full queue of qubit %0d", exe_qubit);

  a_measure_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_act_measure |-> exe_free_q != 0)
  else $error("MEASURE issued with no free result entry");

  a_resolve_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      trk_resolve_valid |-> exe_busy_q[trk_resolve_slot] && exe_pending_q != 0 &&
      queue_used(
      exe_queue_q, int'(trk_resolve_qubit)
  ) != 0)
  else $error("resolve strobe for slot %0d that holds no measurement", trk_resolve_slot);

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      res_pop |-> int'(exe_free_q) < RES_DEPTH)
  else $error("record popped with every result entry free");

  // counts in range
  a_pending_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      int'(exe_pending_q) == $countones(
      exe_busy_q
  ))
  else $error("pending count %0d differs from the busy slots", exe_pending_q);

  a_entries_held :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      int'(exe_free_q) + int'(exe_pending_q) <= RES_DEPTH)
  else $error("free entries %0d and pending %0d exceed the FIFO", exe_free_q, exe_pending_q);

  a_queue_range :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !queue_over)
  else $error("qubit queue count above four");

  a_queue_open_range :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !queue_open_over)
  else $error("open-layer count of a qubit above its queue count");

  a_open_bits_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (exe_open_bits_q & ~exe_busy_q) == '0)
  else $error("open-layer bit on a slot that is not busy");

  a_open_bits_layer :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      !exe_open_q && !exe_layer_end_q |-> exe_open_bits_q == '0)
  else $error("open-layer bits with no open layer");

  a_depth_range :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int'(exe_depth_q) <= STACK_DEPTH)
  else $error("return stack depth %0d", exe_depth_q);

  a_idle_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_idle |-> (!exe_open_q || exe_cancel_owed_q) && exe_busy_q == '0)
  else $error("idle with an open layer not being cancelled or a busy slot");

  c_skid_used :
  cover property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) exe_skid_valid_q);
  c_cancel :
  cover property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) exe_cancel_go);
  c_take_two :
  cover property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) exe_fetch_take == 2'd2);
  c_hit :
  cover property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) exe_fetch_redirect_hit);

endmodule

bind mpc_fbs_exec mpc_fbs_exec_sva u_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .m_axis_evt_tvalid     (m_axis_evt_tvalid),
    .m_axis_evt_tready     (m_axis_evt_tready),
    .m_axis_evt_tdata      (m_axis_evt_tdata),
    .m_axis_evt_tlast      (m_axis_evt_tlast),
    .fet_head_valid        (fet_head_valid),
    .fet_head_word         (fet_head_word),
    .fet_next_valid        (fet_next_valid),
    .fet_target_valid      (fet_target_valid),
    .exe_fetch_take        (exe_fetch_take),
    .exe_fetch_redirect    (exe_fetch_redirect),
    .exe_fetch_redirect_hit(exe_fetch_redirect_hit),
    .trk_resolve_valid     (trk_resolve_valid),
    .trk_resolve_slot      (trk_resolve_slot),
    .trk_resolve_qubit     (trk_resolve_qubit),
    .res_pop               (res_pop),
    .exe_run_q             (exe_run_q),
    .exe_open_q            (exe_open_q),
    .exe_cancel_owed_q     (exe_cancel_owed_q),
    .exe_cancel_go         (exe_cancel_go),
    .exe_skid_valid_q      (exe_skid_valid_q),
    .exe_beat_load         (exe_beat_load),
    .exe_act_issue         (exe_act_issue),
    .exe_pick_head         (exe_pick_head),
    .exe_layer_end_q       (exe_layer_end_q),
    .exe_act_measure       (exe_act_measure),
    .exe_act_error         (exe_act_error),
    .exe_act_halt          (exe_act_halt),
    .exe_act_recover       (exe_act_recover),
    .exe_qubit             (exe_qubit),
    .exe_slot              (exe_slot),
    .exe_busy_q            (exe_busy_q),
    .exe_open_bits_q       (exe_open_bits_q),
    .exe_queue_q           (exe_queue_q),
    .exe_queue_open_q      (exe_queue_open_q),
    .exe_resolve_open_q    (exe_resolve_open_q),
    .exe_resolve_qubit_q   (exe_resolve_qubit_q),
    .exe_free_q            (exe_free_q),
    .exe_pending_q         (exe_pending_q),
    .exe_depth_q           (exe_depth_q),
    .exe_idle              (exe_idle)
);
