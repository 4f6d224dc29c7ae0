`timescale 1ns / 1ps

module dir_evt_sink (
    input  logic        clk,
    input  logic        in_reset,
    input  logic [63:0] cycle,
    input  logic        tvalid,
    output logic        tready,
    input  logic [63:0] tdata,
    input  logic        tlast
);

  typedef struct {
    longint      valid_cycle;
    longint      xfer_cycle;
    logic [63:0] data;
    bit          last;
  } beat_t;

  beat_t  beats               [$];

  // tready is registered, so settings changed by a test act from the next edge on
  bit     ready_on = 1'b1;
  int     ready_percent = 100;
  int     xfer_limit = -1;
  int     xfer_count = 0;
  longint front_since = -1;
  int     stall_cycles = 0;
  longint stall_at            [$];

  initial tready = 1'b0;

  always @(posedge clk) begin
    int draw;
    draw = $urandom_range(99);
    if (in_reset) begin
      front_since = -1;
    end else begin
      if (tvalid === 1'b1 && front_since < 0) front_since = longint'(cycle);
      if (tvalid === 1'b1 && tready !== 1'b1) begin
        stall_cycles++;
        stall_at.push_back(longint'(cycle));
      end
      if (tvalid === 1'b1 && tready === 1'b1) begin
        beats.push_back('{front_since, longint'(cycle), tdata, tlast});
        xfer_count++;
        front_since = -1;
      end
    end
    tready <= ready_on && (xfer_limit < 0 || xfer_count < xfer_limit) &&
        (ready_percent >= 100 || draw < ready_percent);
  end

  function automatic void clear();
    beats.delete();
    xfer_count   = 0;
    stall_cycles = 0;
    stall_at.delete();
  endfunction

  function automatic int stalls_from(input longint first);
    int count;
    count = 0;
    foreach (stall_at[k]) if (stall_at[k] >= first) count++;
    return count;
  endfunction

  // index of the first beat at or after from with this payload, or -1
  function automatic int find(input logic [63:0] data, input int from = 0);
    for (int k = from; k < beats.size(); k++) if (beats[k].data == data) return k;
    return -1;
  endfunction

endmodule
