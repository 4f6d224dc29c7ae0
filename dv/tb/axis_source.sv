`timescale 1ns/1ps

module axis_source (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] cycle,
    output logic        tvalid,
    input  logic        tready,
    output logic [63:0] tdata,
    output logic        tlast
);

  // each beat waits the cycles in its top bits before it is offered
  logic [80:0] pending[$];
  int unsigned waited = 0;

  // accepted beats, for the reference model
  logic [63:0] accepted_data[$];
  bit          accepted_last[$];
  logic [63:0] accepted_cycle[$];

  int unsigned gap_percent = 0;
  int unsigned rng_state = 32'h1234_5678;
  bit          hold = 1'b0;

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tlast  = 1'b0;
  end

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  task automatic set_seed(input int unsigned seed);
    rng_state = (seed == 0) ? 32'h9E37_79B9 : seed;
  endtask

  task automatic push(input logic [63:0] data, input bit last);
    pending.push_back({16'd0, last, data});
  endtask

  // hold back the beat pushed last, if it is still waiting
  task automatic delay_last(input int unsigned cycles);
    if (pending.size() != 0) pending[pending.size()-1][80:65] = 16'(cycles);
  endtask

  task automatic clear();
    pending.delete();
    waited = 0;
    accepted_data.delete();
    accepted_last.delete();
    accepted_cycle.delete();
  endtask

  function automatic int unsigned queued();
    return pending.size() + (tvalid ? 1 : 0);
  endfunction

  task automatic wait_drained(input int unsigned limit = 1000000);
    int unsigned cycles = 0;
    while (queued() != 0 && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
  endtask

  // tvalid low during reset, and the beat on the bus is dropped there
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
    end else begin
      if (tvalid && tready) begin
        accepted_data.push_back(tdata);
        accepted_last.push_back(tlast);
        accepted_cycle.push_back(cycle);
      end
      if (!tvalid || tready) begin
        if (pending.size() != 0 && !hold && waited < int'(pending[0][80:65])) begin
          waited++;
          tvalid <= 1'b0;
        end else if (pending.size() != 0 && !hold && (next_random() % 100) >= gap_percent) begin
          logic [80:0] beat;
          beat = pending.pop_front();
          {tlast, tdata} <= beat[64:0];
          tvalid <= 1'b1;
          waited = 0;
        end else begin
          tvalid <= 1'b0;
        end
      end
    end
  end

endmodule
