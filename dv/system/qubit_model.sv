`timescale 1ns / 1ps

module qubit_model (
    input  logic        clk,
    input  logic        in_reset,
    input  logic [63:0] cycle,
    input  logic [ 3:0] gen_issue_valid,
    input  logic [23:0] gen_issue_channel,
    input  logic [31:0] gen_issue_wave,
    input  logic [63:0] gen_issue_dur,
    output logic [31:0] state,
    output logic [31:0] driving
);

  typedef struct {
    longint cycle;
    int     qubit;
    int     wave;
    bit     flipped;
  } rotation_t;

  // chance in per mille that a pulse of each waveform flips its qubit
  int unsigned        flip_permille             [256];
  int unsigned        rng_state = 32'h2545_F491;

  rotation_t          rotations                 [  $];
  longint             flips = 0;
  longint             busy_until                [ 32];
  logic        [31:0] next_state;

  initial begin
    state = '0;
    driving = '0;
    next_state = '0;
    foreach (flip_permille[w]) flip_permille[w] = 0;
    flip_permille[system_pkg::WAVE_FLIP] = 1000;
    foreach (busy_until[q]) busy_until[q] = -1;
  end

  task automatic set_seed(input int unsigned seed);
    rng_state = (seed == 0) ? 32'h2545_F491 : seed;
  endtask

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  always @(posedge clk) begin
    for (int lane = 0; lane < 4; lane++) begin
      int channel;
      int wave;
      channel = int'(gen_issue_channel[6*lane+:6]);
      wave = int'(gen_issue_wave[8*lane+:8]);
      if (gen_issue_valid[lane] === 1'b1 && !in_reset && channel < system_pkg::NUM_XY) begin
        int unsigned chance;
        busy_until[channel] = longint'(cycle) + longint'(gen_issue_dur[16*lane+:16]) - 1;
        chance = flip_permille[wave];
        if (chance != 0) begin
          rotation_t item;
          item.cycle = longint'(cycle);
          item.qubit = channel;
          item.wave = wave;
          item.flipped = chance >= 1000 || (next_random() % 1000) < chance;
          rotations.push_back(item);
          if (item.flipped) begin
            next_state[channel] = ~next_state[channel];
            flips++;
          end
        end
      end
    end
    // driving tells the readout chain which qubits are still under a pulse in the next cycle
    for (int q = 0; q < 32; q++) driving[q] <= busy_until[q] > longint'(cycle);
    state <= next_state;
  end

endmodule
