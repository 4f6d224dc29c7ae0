// Monywa-FBS's reference model follows the run where no STOP is written. It waits on nothing at
// the stream, so it cannot place a STOP that lands while the stream stalls.

mpc_fbs_ref_pkg::fbs_model        model;
bit                               model_on = 1'b0;
logic                      [64:0] model_beats               [$];
logic                      [63:0] model_records             [$];
longint                           model_record_cycles       [$];
int                               model_landed = 0;
logic                      [ 7:0] discard_prev = '0;
bit                               model_doomed              [int];
longint                           model_beats_checked = 0;
longint                           model_records_checked = 0;
longint                           model_doomed_count = 0;

task automatic model_setup();
  model = new();
  model.now = longint'(cycle);
  foreach (prog[n]) model.prog[n] = prog[n];
  model.start_pc = start_pc;
  model.recover_pc = recover_pc;
  model.timeout = timeout;
  for (int m = 0; m < NUM_MASKS; m++) begin
    model.mask[m] = u_seq.masks[m];
    model.pattern[m] = u_seq.patterns[m];
  end
  for (int q = 0; q < NUM_QUBITS; q++) begin
    model.weight_i[q]  = cal[q][CAL_WI_LSB+:16];
    model.weight_q[q]  = cal[q][CAL_WQ_LSB+:16];
    model.threshold[q] = cal[q][CAL_THR_LSB+:32];
  end
  model_on = 1'b1;
endtask

task automatic model_ctrl(input bit start, input bit stop, input bit abandon);
  if (!model_on) return;
  model.now = longint'(cycle);
  model.ctrl_write(start, stop, abandon);
endtask

// a layer that Monywa-PCC discards before it starts never answers its measurements
function automatic void model_doom(input int desc);
  system_pkg::layer_record layer;
  layer = null;
  foreach (u_sched.live[n])
  if (u_sched.live[n].desc == desc && u_sched.live[n].start < 0) layer = u_sched.live[n];
  if (layer == null) return;
  for (int id = u_seq.measures.size() - 1; id >= 0; id--) begin
    if (u_seq.measures[id].layer_index == layer.index && !model_doomed.exists(id)) begin
      model_doomed[id] = 1'b1;
      model_doomed_count++;
      void'(model.claim(layer.tag, u_seq.measures[id].qubit, mpc_fbs_ref_pkg::FATE_DOOMED));
    end
  end
endfunction

always @(posedge clk) begin
  if (model_on && !in_reset) begin
    if (evt_tvalid === 1'b1 && evt_tready === 1'b1) model_beats.push_back({evt_tlast, evt_tdata});
    if (res_tvalid === 1'b1 && res_tready === 1'b1) begin
      model_records.push_back(res_tdata);
      model_record_cycles.push_back(longint'(cycle));
    end
    for (int d = 0; d < 8; d++)
    if (u_pcc.adm_discard[d] === 1'b1 && !discard_prev[d]) model_doom(d);
  end
  discard_prev = u_pcc.adm_discard;
end

// results land three cycles after ro_*, then beats and records are held against the model
always @(negedge clk) begin
  if (model_on && !in_reset) begin
    model.now = longint'(cycle);
    while (model_landed < u_readout.emitted.size() &&
           u_readout.emitted[model_landed].out_cycle + 3 <= longint'(cycle)) begin
      system_pkg::layer_record layer;
      int tag;
      int qubit;
      qubit = u_readout.emitted[model_landed].qubit;
      layer = u_sched.layer_at(u_readout.emitted[model_landed].pulse_cycle);
      tag   = layer != null ? layer.tag : -1;
      void'(model.claim(tag, qubit, mpc_fbs_ref_pkg::FATE_SCHEDULED));
      model.land(qubit, u_readout.emitted[model_landed].i, u_readout.emitted[model_landed].q, tag,
                 1'b1);
      model_landed++;
    end
    while (model_beats.size() != 0) begin
      logic [64:0] seen;
      mpc_fbs_ref_pkg::fbs_beat_t expected;
      seen = model_beats.pop_front();
      if (model.beats.size() == 0) model.run();
      if (model.beats.size() == 0) begin
        fail($sformatf(
             "reference model: beat {%0b, 0x%016h} with none expected", seen[64], seen[63:0]));
        continue;
      end
      expected = model.beats.pop_front();
      if (seen !== {expected.last, expected.data})
        fail($sformatf(
             "reference model: beat {%0b, 0x%016h}, expected {%0b, 0x%016h}",
             seen[64],
             seen[63:0],
             expected.last,
             expected.data
             ));
      model.note_beat(expected.seq, longint'(cycle), expected.shot);
      model_beats_checked++;
    end
    while (model_records.size() != 0) begin
      model.check_record(model_records.pop_front(), model_record_cycles.pop_front());
      model.note_pop();
      model_records_checked++;
    end
    model.run();
  end
end

task automatic model_finish();
  logic [31:0] data;
  if (!model_on) return;
  model.now = longint'(cycle);
  model.run();
  if (model.beats.size() != 0 || model.results.size() != 0 || model.owed.size() != 0)
    fail($sformatf(
         "reference model still expects %0d beats, %0d results and %0d lost or cancelled records",
         model.beats.size(),
         model.results.size(),
         model.owed.size()
         ));
  fbs_read(ADDR_STATUS, data);
  check_value("STATUS against the reference model", data, model.status_word());
  fbs_read(ADDR_IRQ_STATUS, data);
  check_value("IRQ_STATUS against the reference model", data, model.irq_status);
  fbs_read(ADDR_CNT_SHOTS, data);
  check_value("SHOTS against the reference model", data, model.count_shots);
  fbs_read(ADDR_CNT_RECORDS, data);
  check_value("RECORDS against the reference model", data, model.count_records);
  fbs_read(ADDR_CNT_LOST, data);
  check_value("LOST against the reference model", data, model.count_lost);
  fbs_read(ADDR_CNT_CANCELLED, data);
  check_value("CANCELLED against the reference model", data, model.count_cancelled);
  fbs_read(ADDR_CNT_UNEXPECTED, data);
  check_value("UNEXPECTED against the reference model", data, model.count_unexpected);
  errors += model.errors;
  $display(
      "reference model: %0d beats and %0d records matched, %0d measurements doomed by discards, %0d errors",
      model_beats_checked, model_records_checked, model_doomed_count, model.errors);
endtask
