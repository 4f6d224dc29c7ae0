`timescale 1ns / 1ps

module fbs_res_sink (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_reset,
    input  logic [63:0] cycle,
    input  logic        tvalid,
    output logic        tready,
    input  logic [63:0] tdata
);

  import mpc_fbs_ref_pkg::*;

  fbs_seen_t        records            [$];
  longint           taken = 0;
  longint           host_stops = 0;
  int               errors = 0;

  // knobs: ready chance, and phases in which the host reads nothing
  int               ready_percent = 80;
  int               stop_permille = 0;
  int               stop_min = 1000;
  int               stop_max = 5000;
  fbs_rng           rng;

  int               stop_left = 0;
  bit               offered = 0;
  logic      [63:0] offered_data;

  bit               reset_edge = 0;

  initial tready = 1'b0;

  function automatic bit next_ready();
    if (rng == null) return 1'b1;
    if (stop_left > 0) begin
      stop_left--;
      return 1'b0;
    end
    if (stop_permille != 0 && rng.permille(stop_permille)) begin
      stop_left = rng.range(stop_min, stop_max);
      host_stops++;
      return 1'b0;
    end
    return rng.chance(ready_percent);
  endfunction

  always @(posedge clk) begin
    // from the second edge of a reset: a random start state whose reset net starts low sees no
    // reset edge, so its flops clear only at the first clock edge
    if (!rst_n && reset_edge && tvalid !== 1'b0) begin
      errors++;
      $error("result stream: tvalid %b in reset", tvalid);
    end
    if (in_reset) begin
      records.delete();
      offered = 0;
    end else begin
      if (tvalid === 1'b1 && tready) begin
        records.push_back('{tdata, 1'b1, longint'(cycle)});
        taken++;
      end
      if (offered && (tvalid !== 1'b1 || tdata !== offered_data)) begin
        errors++;
        $error("result stream: record %016h changed or withdrawn before it was taken",
               offered_data);
      end
      offered = tvalid === 1'b1 && !tready;
      offered_data = tdata;
    end
    reset_edge = !rst_n;
    tready <= next_ready();
  end

endmodule
