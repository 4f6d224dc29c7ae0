`timescale 1ns / 1ps

module result_sink (
    input  logic        clk,
    input  logic        in_reset,
    input  logic [63:0] cycle,
    input  logic        tvalid,
    output logic        tready,
    input  logic [63:0] tdata
);

  // chance in percent that the host takes a record in a cycle, and a hold that stops it
  int unsigned        ready_percent = 100;
  bit                 hold = 1'b0;
  int unsigned        rng_state = 32'h3C6E_F372;

  longint             received = 0;
  int                 errors = 0;

  // longest run of records taken in consecutive cycles
  int                 burst = 0;
  int                 longest_burst = 0;

  logic               valid_prev = 1'b0;
  logic               ready_prev = 1'b0;
  logic        [63:0] data_prev = '0;

  initial tready = 1'b0;

  task automatic set_seed(input int unsigned seed);
    rng_state = (seed == 0) ? 32'h3C6E_F372 : seed;
  endtask

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic void fail(input string text);
    errors++;
    $error("result_sink: cycle %0d: %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      tready <= 1'b0;
      valid_prev <= 1'b0;
      burst = 0;
    end else begin
      if (tvalid !== 1'b1 && tvalid !== 1'b0) fail("m_axis_res_tvalid unknown");

      // a record once offered stays until it is taken
      if (valid_prev && !ready_prev) begin
        if (tvalid !== 1'b1) fail("record withdrawn before transfer");
        else if (tdata !== data_prev) fail("record changed before transfer");
      end

      if (tvalid === 1'b1 && tready === 1'b1) begin
        received++;
        burst++;
        if (burst > longest_burst) longest_burst = burst;
      end else begin
        burst = 0;
      end

      valid_prev <= tvalid === 1'b1;
      ready_prev <= tready;
      data_prev <= tdata;
      tready <= !hold && (ready_percent >= 100 || (next_random() % 100) < ready_percent);
    end
  end

endmodule
