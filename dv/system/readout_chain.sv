`timescale 1ns / 1ps

module readout_chain (
    input  logic        clk,
    input  logic        in_reset,
    input  logic [63:0] cycle,
    input  logic [ 3:0] gen_issue_valid,
    input  logic [23:0] gen_issue_channel,
    input  logic [63:0] gen_issue_dur,
    input  logic [63:0] gen_power_en,
    input  logic [63:0] gen_drive_en,
    input  logic [31:0] qubit_state,
    input  logic [31:0] qubit_driving,
    output logic        ro_valid,
    output logic [ 4:0] ro_qubit,
    output logic [15:0] ro_i,
    output logic [15:0] ro_q
);

  typedef struct {
    int          id;
    int          qubit;
    bit          state;
    logic [15:0] i;
    logic [15:0] q;
    int          channel;
    longint      pulse_cycle;
    longint      end_cycle;
    longint      due;
    longint      out_cycle;
  } result_t;

  // chain latency after the end of integration, and its random spread per pulse
  int unsigned latency = 16;
  int unsigned jitter = 8;

  // state centres and noise half width, in I/Q units
  int          centre_i                  [32] [2];
  int          centre_q                  [32] [2];
  int          noise = 300;

  int unsigned rng_state = 32'h6C07_8965;
  int          next_id = 0;
  int          errors = 0;

  result_t     integrating               [ $];
  result_t     emitted                   [ $];
  result_t     cut                       [ $];

  initial begin
    ro_valid = 1'b0;
    ro_qubit = '0;
    ro_i = '0;
    ro_q = '0;
    for (int q = 0; q < 32; q++) begin
      centre_i[q] = '{-2000, 2000};
      centre_q[q] = '{0, 0};
    end
  end

  task automatic set_seed(input int unsigned seed);
    rng_state = (seed == 0) ? 32'h6C07_8965 : seed;
  endtask

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int spread(input int half_width);
    return int'(next_random() % (2 * half_width + 1)) - half_width;
  endfunction

  function automatic void fail(input string text);
    errors++;
    $error("readout_chain: cycle %0d: %s", cycle, text);
  endfunction

  // the longest time from the start of a readout pulse to its last result on ro_*
  function automatic int settle_cycles(input int duration);
    return duration + int'(latency + jitter) + 4 * system_pkg::NUM_RO + 2;
  endfunction

  always @(posedge clk) begin
    ro_valid <= 1'b0;
    if (in_reset) begin
      integrating.delete();
    end else begin
      int best;

      // an integration ends without a result when its generator loses drive or power
      for (int n = 0; n < integrating.size(); n++) begin
        int channel;
        channel = integrating[n].channel;
        if (longint'(cycle) <= integrating[n].end_cycle &&
            (gen_drive_en[channel] !== 1'b1 || gen_power_en[channel] !== 1'b1)) begin
          cut.push_back(integrating[n]);
          integrating.delete(n);
          n--;
        end
      end

      // readout pulses measure the four qubits of their channel
      for (int lane = 0; lane < 4; lane++) begin
        int channel;
        channel = int'(gen_issue_channel[6*lane+:6]);
        if (gen_issue_valid[lane] === 1'b1 && channel >= system_pkg::RO_FIRST) begin
          int extra;
          extra = int'(latency) + int'(next_random() % (jitter + 1));
          for (int j = 0; j < system_pkg::QUBITS_PER_RO; j++) begin
            result_t item;
            int q;
            q = (channel - system_pkg::RO_FIRST) * system_pkg::QUBITS_PER_RO + j;
            if (qubit_driving[q] === 1'b1)
              fail($sformatf("qubit %0d read out under a drive pulse", q));
            for (int other = 0; other < 4; other++)
            if (gen_issue_valid[other] === 1'b1 && int'(gen_issue_channel[6*other+:6]) == q)
              fail($sformatf("qubit %0d driven as its readout starts", q));
            item.id = next_id++;
            item.qubit = q;
            item.state = qubit_state[q];
            item.i = 16'(centre_i[q][item.state] + spread(noise));
            item.q = 16'(centre_q[q][item.state] + spread(noise));
            item.channel = channel;
            item.pulse_cycle = longint'(cycle);
            item.end_cycle = longint'(cycle) + longint'(gen_issue_dur[16*lane+:16]) - 1;
            item.due = item.end_cycle + 1 + extra;
            item.out_cycle = -1;
            integrating.push_back(item);
          end
        end
      end

      // one result a cycle, the earliest due first
      best = -1;
      foreach (integrating[n]) begin
        if (integrating[n].due <= longint'(cycle) &&
            (best < 0 || integrating[n].due < integrating[best].due))
          best = n;
      end
      if (best >= 0) begin
        result_t item;
        item = integrating[best];
        integrating.delete(best);
        item.out_cycle = longint'(cycle) + 1;
        emitted.push_back(item);
        ro_valid <= 1'b1;
        ro_qubit <= 5'(item.qubit);
        ro_i <= item.i;
        ro_q <= item.q;
      end
    end
  end

endmodule
