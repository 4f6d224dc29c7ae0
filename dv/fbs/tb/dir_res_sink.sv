`timescale 1ns / 1ps

module dir_res_sink (
    input  logic        clk,
    input  logic        in_reset,
    input  logic [63:0] cycle,
    input  logic        tvalid,
    output logic        tready,
    input  logic [63:0] tdata
);

  typedef struct {
    longint      valid_cycle;
    longint      xfer_cycle;
    logic [63:0] data;
  } record_t;

  record_t records             [$];
  bit      ready_on = 1'b1;
  int      ready_percent = 100;
  longint  front_since = -1;

  initial tready = 1'b0;

  always @(posedge clk) begin
    int draw;
    draw = $urandom_range(99);
    if (in_reset) begin
      front_since = -1;
    end else begin
      if (tvalid === 1'b1 && front_since < 0) front_since = longint'(cycle);
      if (tvalid === 1'b1 && tready === 1'b1) begin
        records.push_back('{front_since, longint'(cycle), tdata});
        front_since = -1;
      end
    end
    tready <= ready_on && (ready_percent >= 100 || draw < ready_percent);
  end

  function automatic void clear();
    records.delete();
  endfunction

endmodule
