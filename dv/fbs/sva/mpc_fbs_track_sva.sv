module mpc_fbs_track_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         dsc_valid,
    input logic [  4:0] dsc_qubit,
    input logic         exe_meas_valid,
    input logic [  4:0] exe_meas_qubit,
    input logic [  5:0] exe_meas_slot,
    input logic         exe_close_valid,
    input logic         exe_cancel_valid,
    input logic         exe_abandon_valid,
    input logic         exe_start_valid,
    input logic [ 15:0] exe_shot_id,
    input logic [ 29:0] reg_timeout,
    input logic         trk_resolve_valid,
    input logic [  5:0] trk_resolve_slot,
    input logic [  4:0] trk_resolve_qubit,
    input logic [ 63:0] trk_slot_known,
    input logic [ 63:0] trk_slot_lost,
    input logic [ 63:0] trk_slot_value,
    input logic         trk_rec_valid,
    input logic [ 63:0] trk_rec_data,
    input logic         trk_rec_lost,
    input logic         trk_rec_cancelled,
    input logic         trk_unexpected,
    input logic         trk_land,
    input logic         trk_owed_take,
    input logic         trk_loss_take,
    input logic [127:0] trk_queue_valid,
    input logic [ 63:0] trk_queued_q,
    input logic [ 63:0] trk_open_q,
    input logic [ 63:0] trk_owed_q,
    input logic         trk_owed_ready_q,
    input logic [  5:0] trk_owed_slot_q
);

  localparam int NUM_SLOTS = 64;
  localparam int NUM_QUBITS = 32;
  localparam int DEPTH = 4;

  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_armed_q <= 1'b0;
    else sva_armed_q <= 1'b1;
  end

  // measurements pending from arrival to record, and the qubit of each
  logic [NUM_SLOTS-1:0] pending;
  logic [4:0] pending_qubit[NUM_SLOTS];
  logic [2:0] qubit_pending[NUM_QUBITS];
  int records;
  int measurements;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      records <= 0;
      measurements <= 0;
      for (int s = 0; s < NUM_SLOTS; s++) pending_qubit[s] <= '0;
      for (int q = 0; q < NUM_QUBITS; q++) qubit_pending[q] <= '0;
    end else begin
      for (int q = 0; q < NUM_QUBITS; q++) begin
        qubit_pending[q] <= qubit_pending[q] +
            3'(exe_meas_valid && exe_meas_qubit == 5'(q)) -
            3'(trk_resolve_valid && trk_resolve_qubit == 5'(q));
      end
      if (trk_resolve_valid) begin
        pending[trk_resolve_slot] <= 1'b0;
        records <= records + 1;
      end
      if (exe_meas_valid) begin
        pending[exe_meas_slot] <= 1'b1;
        pending_qubit[exe_meas_slot] <= exe_meas_qubit;
        measurements <= measurements + 1;
      end
    end
  end

  function automatic int queue_count(input logic [127:0] valid, input logic [4:0] q);
    return $countones(valid[q*DEPTH+:DEPTH]);
  endfunction

  // commands as exec issues them
  a_meas_on_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) exe_meas_valid |-> !pending[exe_meas_slot])
  else $error("MEASURE into slot %0d, which is still pending", exe_meas_slot);

  a_meas_queue_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      exe_meas_valid |-> qubit_pending[exe_meas_qubit] < 3'(DEPTH))
  else $error("fifth pending measurement of qubit %0d", exe_meas_qubit);

  a_meas_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      exe_meas_valid |-> !exe_cancel_valid && !exe_abandon_valid && !exe_start_valid);

  a_close_or_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) !(exe_close_valid && exe_cancel_valid));

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) exe_start_valid |-> pending == '0);

  a_timeout_held :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      trk_queue_valid != '0 |-> $stable(
      reg_timeout
  ));

  // one record a cycle, each for a pending measurement
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {trk_land, trk_owed_take, trk_loss_take}
  ) && trk_resolve_valid == (trk_land || trk_owed_take || trk_loss_take));

  a_resolve_pending :
  assert property (@(posedge clk) disable iff (!rst_n) trk_resolve_valid |-> pending[trk_resolve_slot])
  else $error("record for slot %0d, which has no pending measurement", trk_resolve_slot);

  a_resolve_qubit :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_resolve_valid |-> trk_resolve_qubit == pending_qubit[trk_resolve_slot]);

  a_resolve_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_resolve_valid |-> trk_queued_q[trk_resolve_slot] != trk_owed_take &&
          trk_owed_q[trk_resolve_slot] == trk_owed_take);

  a_loss_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) trk_loss_take |-> reg_timeout != '0);

  a_loss_closed :
  assert property (@(posedge clk) disable iff (!rst_n) trk_loss_take |-> !trk_open_q[trk_resolve_slot]);

  a_record_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      1'b1 |=> trk_rec_valid == $past(
      trk_resolve_valid
  ) && trk_rec_lost == $past(
      trk_loss_take
  ) && trk_rec_cancelled == $past(
      trk_owed_take
  ));

  a_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      trk_rec_valid |-> trk_rec_data[60:56] == $past(
      trk_resolve_qubit
  ) && trk_rec_data[55:50] == $past(
      trk_resolve_slot
  ) && trk_rec_data[47:32] == $past(
      exe_shot_id
  ));

  a_record_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rec_valid |-> trk_rec_data[63] == (trk_rec_lost || trk_rec_cancelled) &&
          trk_rec_data[62] == trk_rec_cancelled && trk_rec_data[49:48] == 2'b00 &&
          (!trk_rec_data[63] || (trk_rec_data[61] == 1'b0 && trk_rec_data[31:0] == '0)));

  a_unexpected :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      1'b1 |=> trk_unexpected == $past(
      dsc_valid && !trk_land
  ));

  // queues and slots
  a_queue_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (((trk_queue_valid & {NUM_QUBITS{4'b1110}}) >> 1) & ~trk_queue_valid) == '0);

  // a place freed by a pop in the same cycle is taken by the append
  a_queue_place :
  assert property (@(posedge clk) disable iff (!rst_n) exe_meas_valid |-> queue_count(
      trk_queue_valid, exe_meas_qubit
  ) < DEPTH || (trk_land && dsc_qubit == exe_meas_qubit) ||
      (trk_loss_take && trk_resolve_qubit == exe_meas_qubit))
  else $error("MEASURE into the full queue of qubit %0d", exe_meas_qubit);

  a_queue_matches_slots :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      trk_queued_q
  ) == $countones(
      trk_queue_valid
  ));

  // a ready pick is the lowest owed slot, and a pick is missing only after a cancel or abandon
  a_owed_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_owed_ready_q |-> trk_owed_q[trk_owed_slot_q] &&
          (trk_owed_q & ((64'd1 << trk_owed_slot_q) - 64'd1)) == '0);

  a_owed_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      trk_owed_q != '0 && !trk_owed_ready_q |-> $past(
      exe_cancel_valid || exe_abandon_valid
  ));

  a_slot_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_queued_q & trk_owed_q) == '0 && ((trk_queued_q | trk_owed_q) & ~pending) == '0 &&
          (trk_open_q & ~trk_queued_q) == '0);

  a_slot_vectors :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_slot_known & trk_slot_lost) == '0 && (trk_slot_value & ~trk_slot_known) == '0 &&
          ((trk_slot_known | trk_slot_lost) & trk_queued_q) == '0);

  final
    $display(
        "mpc_fbs_track_sva: %0d measurements, %0d records, %0d pending",
        measurements,
        records,
        $countones(
            pending
        )
    );

endmodule

bind mpc_fbs_track mpc_fbs_track_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .dsc_valid(dsc_valid),
    .dsc_qubit(dsc_qubit),
    .exe_meas_valid(exe_meas_valid),
    .exe_meas_qubit(exe_meas_qubit),
    .exe_meas_slot(exe_meas_slot),
    .exe_close_valid(exe_close_valid),
    .exe_cancel_valid(exe_cancel_valid),
    .exe_abandon_valid(exe_abandon_valid),
    .exe_start_valid(exe_start_valid),
    .exe_shot_id(exe_shot_id),
    .reg_timeout(reg_timeout),
    .trk_resolve_valid(trk_resolve_valid),
    .trk_resolve_slot(trk_resolve_slot),
    .trk_resolve_qubit(trk_resolve_qubit),
    .trk_slot_known(trk_slot_known),
    .trk_slot_lost(trk_slot_lost),
    .trk_slot_value(trk_slot_value),
    .trk_rec_valid(trk_rec_valid),
    .trk_rec_data(trk_rec_data),
    .trk_rec_lost(trk_rec_lost),
    .trk_rec_cancelled(trk_rec_cancelled),
    .trk_unexpected(trk_unexpected),
    .trk_land(trk_land),
    .trk_owed_take(trk_owed_take),
    .trk_loss_take(trk_loss_take),
    .trk_queue_valid({
      g_queue[31].valid_q,
      g_queue[30].valid_q,
      g_queue[29].valid_q,
      g_queue[28].valid_q,
      g_queue[27].valid_q,
      g_queue[26].valid_q,
      g_queue[25].valid_q,
      g_queue[24].valid_q,
      g_queue[23].valid_q,
      g_queue[22].valid_q,
      g_queue[21].valid_q,
      g_queue[20].valid_q,
      g_queue[19].valid_q,
      g_queue[18].valid_q,
      g_queue[17].valid_q,
      g_queue[16].valid_q,
      g_queue[15].valid_q,
      g_queue[14].valid_q,
      g_queue[13].valid_q,
      g_queue[12].valid_q,
      g_queue[11].valid_q,
      g_queue[10].valid_q,
      g_queue[9].valid_q,
      g_queue[8].valid_q,
      g_queue[7].valid_q,
      g_queue[6].valid_q,
      g_queue[5].valid_q,
      g_queue[4].valid_q,
      g_queue[3].valid_q,
      g_queue[2].valid_q,
      g_queue[1].valid_q,
      g_queue[0].valid_q
    }),
    .trk_queued_q(trk_queued_q),
    .trk_open_q(trk_open_q),
    .trk_owed_q(trk_owed_q),
    .trk_owed_ready_q(trk_owed_ready_q),
    .trk_owed_slot_q(trk_owed_slot_q)
);
