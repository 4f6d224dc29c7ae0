`timescale 1ns / 1ps

module fbs_readout (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_reset,
    input  logic [63:0] cycle,
    input  logic        evt_tvalid,
    input  logic        evt_tready,
    input  logic [63:0] evt_tdata,
    input  logic        evt_tlast,
    output logic        ro_valid,
    output logic [ 4:0] ro_qubit,
    output logic [15:0] ro_i,
    output logic [15:0] ro_q
);

  import mpc_fbs_ref_pkg::*;

  typedef struct {
    longint      cycle;
    int          qubit;
    logic [15:0] i;
    logic [15:0] q;
    int          tag;
    bit          expected;
  } result_t;

  typedef enum int {
    CAL_NORMAL,
    CAL_BOUNDARY,
    CAL_EXTREME
  } cal_e;

  fbs_model        model;
  fbs_rng          rng;
  int              tag_qubits             [int]        [$];
  bit              tag_slow               [int];
  bit              tag_risky              [int];

  // knobs
  int              latency_min = 4;
  int              latency_max = 60;
  int              slow_min = 0;
  int              slow_max = 0;
  int              withhold_permille = 0;
  int              risky_permille = 0;
  int              late_percent = 0;
  int              stray_permille = 0;
  int              repeat_permille = 0;
  int              one_percent = 50;
  int              first_stray_qubit = 24;
  bit              trip = 0;
  bit              hold = 0;
  bit              quiet = 0;

  // calibration and the centres of the two states
  logic     [15:0] weight_i               [NUM_QUBITS];
  logic     [15:0] weight_q               [NUM_QUBITS];
  logic     [31:0] threshold              [NUM_QUBITS];
  cal_e            cal_kind               [NUM_QUBITS];
  int              centre_i               [NUM_QUBITS] [2];
  int              centre_q               [NUM_QUBITS] [2];
  int              spread = 800;

  result_t         schedule               [         $];
  result_t         flight                 [         $];
  logic     [15:0] late_i                 [NUM_QUBITS] [$];
  logic     [15:0] late_q                 [NUM_QUBITS] [$];
  logic     [15:0] last_i                 [NUM_QUBITS];
  logic     [15:0] last_q                 [NUM_QUBITS];
  longint          last_cycle             [NUM_QUBITS];
  int              layer_tag = -1;
  bit              layer_open = 0;

  longint          driven = 0;
  longint          withheld = 0;
  longint          strays = 0;
  longint          repeats = 0;
  longint          late_used = 0;
  longint          slow_used = 0;
  int              errors = 0;

  initial begin
    ro_valid = 1'b0;
    ro_qubit = '0;
    ro_i = '0;
    ro_q = '0;
    foreach (last_i[q]) begin
      last_i[q] = '0;
      last_q[q] = '0;
      last_cycle[q] = 0;
    end
  end

  function automatic int clip16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // most qubits have two well separated centres; a few sit on the threshold or at full scale
  function automatic void make_calibration(int boundary_qubits, int extreme_qubits);
    foreach (weight_i[q]) begin
      cal_kind[q] = CAL_NORMAL;
      if (q < boundary_qubits) cal_kind[q] = CAL_BOUNDARY;
      else if (q < boundary_qubits + extreme_qubits) cal_kind[q] = CAL_EXTREME;
      case (cal_kind[q])
        CAL_BOUNDARY: begin
          weight_i[q]  = rng.chance(50) ? 16'sd1 : -16'sd1;
          weight_q[q]  = '0;
          threshold[q] = 32'(rng.range(-30000, 30000));
        end
        CAL_EXTREME: begin
          weight_i[q]  = 16'h8000;
          weight_q[q]  = 16'h8000;
          threshold[q] = 32'h7FFF_FFFF;
        end
        default: begin
          longint sum;
          do begin
            centre_i[q][0] = rng.range(-12000, 12000);
            centre_q[q][0] = rng.range(-12000, 12000);
            centre_i[q][1] = rng.range(-12000, 12000);
            centre_q[q][1] = rng.range(-12000, 12000);
          end while ((centre_i[q][1] - centre_i[q][0]) ** 2 +
                     (centre_q[q][1] - centre_q[q][0]) ** 2 < 64000000);
          weight_i[q] = 16'(centre_i[q][1] - centre_i[q][0]);
          weight_q[q] = 16'(centre_q[q][1] - centre_q[q][0]);
          sum = longint'($signed(weight_i[q])) * (centre_i[q][0] + centre_i[q][1]) +
              longint'($signed(weight_q[q])) * (centre_q[q][0] + centre_q[q][1]);
          threshold[q] = 32'(sum / 2);
        end
      endcase
    end
  endfunction

  function automatic void draw(int qubit, output logic [15:0] i, output logic [15:0] q);
    bit one = rng.chance(one_percent);
    if (rng.chance(3)) begin
      i = 16'(rng.next());
      q = 16'(rng.next());
      return;
    end
    case (cal_kind[qubit])
      CAL_BOUNDARY: begin
        // P within two of the threshold, so that P = THRESHOLD comes up
        int product = $signed(threshold[qubit]) + (one ? 1 + rng.range(0, 2) : -rng.range(0, 2));
        i = 16'(product * int'($signed(weight_i[qubit])));
        q = 16'(rng.next());
      end
      CAL_EXTREME: begin
        // P = 2^31 only at full negative scale, one above the largest threshold
        i = 16'h8000;
        q = one ? 16'h8000 : 16'(16'h8001 + rng.range(0, 3));
      end
      default: begin
        i = 16'(clip16(centre_i[qubit][one] + rng.range(-spread, spread)));
        q = 16'(clip16(centre_q[qubit][one] + rng.range(-spread, spread)));
      end
    endcase
  endfunction

  function automatic bit cycle_taken(longint when);
    foreach (schedule[k]) if (schedule[k].cycle == when) return 1;
    return 0;
  endfunction

  function automatic void insert(result_t entry);
    int k = 0;
    while (k < schedule.size() && schedule[k].cycle <= entry.cycle) k++;
    schedule.insert(k, entry);
  endfunction

  // Once the last beat of a layer has been taken, one result for every qubit that its tag reads
  // out, or none when it is withheld, in order per qubit and at most one a cycle.
  function automatic void layer_done(int tag, longint now);
    int qubits[$];
    if (!tag_qubits.exists(tag)) begin
      errors++;
      $error("readout: layer tag %0d is in no table", tag);
      return;
    end
    qubits = tag_qubits[tag];
    foreach (qubits[k]) begin
      int q = qubits[k];
      if (trip || model.qubit_tainted(
              q
          ) || rng.permille(
              tag_risky.exists(tag) ? risky_permille : withhold_permille
          )) begin
        logic [15:0] i, v;
        void'(model.claim(tag, q, FATE_DOOMED));
        draw(q, i, v);
        late_i[q].push_back(i);
        late_q[q].push_back(v);
        withheld++;
      end else begin
        result_t entry;
        longint  when;
        entry.qubit = q;
        entry.tag = tag;
        entry.expected = 1;
        if (late_i[q].size() != 0 && rng.chance(late_percent)) begin
          entry.i = late_i[q].pop_front();
          entry.q = late_q[q].pop_front();
          late_used++;
        end else draw(q, entry.i, entry.q);
        if (tag_slow.exists(tag)) begin
          when = now + 1 + rng.range(slow_min, slow_max);
          slow_used++;
        end else when = now + 1 + rng.range(latency_min, latency_max);
        if (when <= last_cycle[q]) when = last_cycle[q] + 1;
        while (cycle_taken(when)) when++;
        entry.cycle   = when;
        last_cycle[q] = when;
        insert(entry);
        void'(model.claim(tag, q, FATE_SCHEDULED));
      end
    end
  endfunction

  function automatic void on_beat(logic [63:0] data, logic last, longint now);
    logic [1:0] kind = data[KIND_MSB:KIND_LSB];
    if (data == CANCEL_BEAT && last) begin
      layer_open = 0;
      return;
    end
    if (kind == KIND_LAYER) begin
      layer_tag  = int'(data[31:16]);
      layer_open = !last;
      if (last) layer_done(layer_tag, now);
      return;
    end
    if (last && layer_open) begin
      layer_open = 0;
      layer_done(layer_tag, now);
    end
  endfunction

  // the results not yet driven belong to retired measurements
  function automatic void expire();
    foreach (schedule[k]) schedule[k].expected = 0;
  endfunction

  function automatic void drop();
    schedule.delete();
  endfunction

  function automatic bit busy();
    return schedule.size() != 0 || flight.size() != 0;
  endfunction

  function automatic void clear();
    schedule.delete();
    flight.delete();
    foreach (last_cycle[q]) begin
      last_cycle[q] = 0;
      late_i[q].delete();
      late_q[q].delete();
    end
    layer_open = 0;
    layer_tag  = -1;
  endfunction

  always @(posedge clk) begin
    longint  now;
    result_t entry;
    bit      drive;
    int      pick;
    now = longint'(cycle);

    if (!rst_n || in_reset) begin
      clear();
      // garbage while rst_n is low, which the block must ignore
      ro_valid <= !rst_n && rng != null && rng.chance(30);
      ro_qubit <= 5'(cycle);
      ro_i <= 16'(cycle * 7);
      ro_q <= 16'(cycle * 13);
    end else if (model != null) begin
      model.now = now;

      // landing, three cycles after the cycle on ro_*
      while (flight.size() != 0 && flight[0].cycle + 3 <= now) begin
        entry = flight.pop_front();
        model.land(entry.qubit, entry.i, entry.q, entry.tag, entry.expected);
      end

      if (evt_tvalid === 1'b1 && evt_tready === 1'b1) on_beat(evt_tdata, evt_tlast, now);

      drive = 0;
      if (!hold && schedule.size() != 0 && schedule[0].cycle <= now + 1) begin
        entry = schedule.pop_front();
        drive = 1;
      end else if (!hold && !quiet && rng.permille(
              stray_permille
          ) && first_stray_qubit < NUM_QUBITS) begin
        entry.qubit = rng.range(first_stray_qubit, NUM_QUBITS - 1);
        draw(entry.qubit, entry.i, entry.q);
        entry.tag = -1;
        entry.expected = 0;
        drive = 1;
        strays++;
      end else if (!hold && !quiet && flight.size() == 0 && rng.permille(repeat_permille)) begin
        pick = rng.range(0, first_stray_qubit - 1);
        if (model.qubit_quiet(pick, schedule.size() != 0 ? schedule[0].cycle : -1)) begin
          entry.qubit = pick;
          if (rng.chance(50)) begin
            entry.i = last_i[pick];
            entry.q = last_q[pick];
          end else draw(pick, entry.i, entry.q);
          entry.tag = -1;
          entry.expected = 0;
          drive = 1;
          repeats++;
        end
      end

      if (drive) begin
        entry.cycle = now + 1;
        flight.push_back(entry);
        last_i[entry.qubit] = entry.i;
        last_q[entry.qubit] = entry.q;
        driven++;
        ro_valid <= 1'b1;
        ro_qubit <= 5'(entry.qubit);
        ro_i <= entry.i;
        ro_q <= entry.q;
      end else begin
        ro_valid <= 1'b0;
        ro_qubit <= 5'(rng.next());
        ro_i <= 16'(rng.next());
        ro_q <= 16'(rng.next());
      end
    end else ro_valid <= 1'b0;
  end

endmodule
