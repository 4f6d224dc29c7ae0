`timescale 1ns / 1ps

module fbs_evt_sink (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_reset,
    input  logic [63:0] cycle,
    input  logic        tvalid,
    output logic        tready,
    input  logic [63:0] tdata,
    input  logic        tlast
);

  import mpc_fbs_ref_pkg::*;

  fbs_seen_t        beats               [$];
  longint           stalls = 0;
  longint           taken = 0;
  int               errors = 0;

  // knobs: ready chance per phase, and long stalls now and then
  int               ready_min = 40;
  int               phase_min = 50;
  int               phase_max = 2000;
  int               stall_permille = 0;
  int               stall_min = 50;
  int               stall_max = 300;
  fbs_rng           rng;

  int               ready_percent = 100;
  int               phase_left = 0;
  int               stall_left = 0;
  bit               offered = 0;
  logic      [63:0] offered_data;
  logic             offered_last;

  bit               reset_edge = 0;

  initial tready = 1'b0;

  function automatic bit next_ready();
    if (rng == null) return 1'b1;
    if (stall_left > 0) begin
      stall_left--;
      return 1'b0;
    end
    if (stall_permille != 0 && rng.permille(stall_permille)) begin
      stall_left = rng.range(stall_min, stall_max);
      return 1'b0;
    end
    if (phase_left == 0) begin
      phase_left = rng.range(phase_min, phase_max);
      ready_percent = rng.chance(30) ? 100 : rng.range(ready_min, 100);
    end
    phase_left--;
    return rng.chance(ready_percent);
  endfunction

  always @(posedge clk) begin
    // from the second edge of a reset: a random start state whose reset net starts low sees no
    // reset edge, so its flops clear only at the first clock edge
    if (!rst_n && reset_edge && tvalid !== 1'b0) begin
      errors++;
      $error("event stream: tvalid %b in reset", tvalid);
    end
    if (in_reset) begin
      beats.delete();
      stalls  = 0;
      offered = 0;
    end else begin
      if (tvalid === 1'b1 && tready) begin
        beats.push_back('{tdata, tlast, longint'(cycle)});
        taken++;
      end
      if (tvalid === 1'b1 && !tready) stalls++;

      // a beat offered and not taken must stay as it was
      if (offered && (tvalid !== 1'b1 || tdata !== offered_data || tlast !== offered_last)) begin
        errors++;
        $error("event stream: beat %016h changed or withdrawn before it was taken", offered_data);
      end
      offered = tvalid === 1'b1 && !tready;
      offered_data = tdata;
      offered_last = tlast;
    end
    reset_edge = !rst_n;
    tready <= next_ready();
  end

endmodule
