`timescale 1ns / 1ps

module tb_disc;

  `include "mpc_fbs_params.vh"

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam realtime PERIOD = 10.0;
  localparam longint THRESHOLD_MIN = -(64'sd1 <<< 31);
  localparam longint THRESHOLD_MAX = (64'sd1 <<< 31) - 1;
  localparam int NUM_EDGE = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic ro_valid = 1'b0;
  logic [QUBIT_W-1:0] ro_qubit = '0;
  logic [IQ_W-1:0] ro_i = '0;
  logic [IQ_W-1:0] ro_q = '0;
  logic [NUM_QUBITS*CAL_W-1:0] reg_cal = '0;

  wire dsc_valid;
  wire [QUBIT_W-1:0] dsc_qubit;
  wire dsc_state;
  wire [IQ_W-1:0] dsc_i;
  wire [IQ_W-1:0] dsc_q;

  mpc_fbs_disc u_disc (
      .clk      (clk),
      .rst_n    (rst_n),
      .ro_valid (ro_valid),
      .ro_qubit (ro_qubit),
      .ro_i     (ro_i),
      .ro_q     (ro_q),
      .reg_cal  (reg_cal),
      .dsc_valid(dsc_valid),
      .dsc_qubit(dsc_qubit),
      .dsc_state(dsc_state),
      .dsc_i    (dsc_i),
      .dsc_q    (dsc_q)
  );

  always #(PERIOD / 2) clk = ~clk;

  typedef struct {
    int due;
    logic [QUBIT_W-1:0] qubit;
    logic state;
    logic [IQ_W-1:0] i;
    logic [IQ_W-1:0] q;
  } result_t;

  result_t expect_q[$];

  int edges = 0;
  int cyc = 0;
  int errors = 0;
  int count_results = 0;
  int count_ones = 0;
  int count_ties = 0;
  int count_reset_drops = 0;
  bit qubit_seen[NUM_QUBITS];

  longint edge_values[NUM_EDGE] = '{-32768, -32767, -1, 0, 1, 32767};

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endtask

  function automatic longint weighted(logic [CAL_W-1:0] cal, logic [IQ_W-1:0] i,
                                      logic [IQ_W-1:0] q);
    longint wi;
    longint wq;
    wi = longint'($signed(cal[CAL_WI_LSB+:WEIGHT_W]));
    wq = longint'($signed(cal[CAL_WQ_LSB+:WEIGHT_W]));
    return wi * longint'($signed(i)) + wq * longint'($signed(q));
  endfunction

  function automatic logic [CAL_W-1:0] make_cal(longint wi, longint wq, longint threshold);
    return {32'(threshold), 16'(wq), 16'(wi)};
  endfunction

  // reference at the edge that samples the port
  always @(posedge clk) begin
    edges++;
    if (rst_n && ro_valid) begin
      result_t r;
      logic [CAL_W-1:0] cal;
      longint p;
      longint t;
      cal = reg_cal[ro_qubit*CAL_W+:CAL_W];
      p = weighted(cal, ro_i, ro_q);
      t = longint'($signed(cal[CAL_THR_LSB+:THRESHOLD_W]));
      r.due = edges + DSC_LATENCY - 1;
      r.qubit = ro_qubit;
      r.state = p > t;
      r.i = ro_i;
      r.q = ro_q;
      if (p == t) count_ties++;
      expect_q.push_back(r);
    end
  end

  // results caught by a reset are never seen
  always @(negedge rst_n) begin
    count_reset_drops += expect_q.size();
    expect_q.delete();
  end

  always @(negedge clk) begin
    cyc++;
    if (rst_n) begin
      if (expect_q.size() > 0 && expect_q[0].due < edges) begin
        fail($sformatf("result of qubit %0d missing", expect_q[0].qubit));
        void'(expect_q.pop_front());
      end
      if (expect_q.size() > 0 && expect_q[0].due == edges) begin
        if (dsc_valid !== 1'b1) begin
          fail(
              $sformatf(
              "no result %0d cycles after qubit %0d was on the port", DSC_LATENCY, expect_q[0].qubit
              ));
        end else begin
          if (dsc_qubit !== expect_q[0].qubit) begin
            fail($sformatf("qubit %0d, expected %0d", dsc_qubit, expect_q[0].qubit));
          end
          if (dsc_state !== expect_q[0].state) begin
            fail($sformatf(
                 "qubit %0d I %0d Q %0d: state %b, expected %b",
                 dsc_qubit,
                 $signed(
                     expect_q[0].i
                 ),
                 $signed(
                     expect_q[0].q
                 ),
                 dsc_state,
                 expect_q[0].state
                 ));
          end
          if (dsc_i !== expect_q[0].i || dsc_q !== expect_q[0].q) begin
            fail($sformatf("I %h Q %h, expected %h %h", dsc_i, dsc_q, expect_q[0].i, expect_q[0].q
                 ));
          end
          count_results++;
          if (expect_q[0].state) count_ones++;
          qubit_seen[expect_q[0].qubit] = 1'b1;
        end
        void'(expect_q.pop_front());
      end else if (dsc_valid !== 1'b0) begin
        fail("result with nothing on the port three cycles before");
      end
    end else if (dsc_valid !== 1'b0) begin
      fail("result during reset");
    end
  end

  task automatic idle();
    @(negedge clk);
    ro_valid = 1'b0;
    ro_qubit = QUBIT_W'($urandom());
    ro_i = IQ_W'($urandom());
    ro_q = IQ_W'($urandom());
  endtask

  task automatic send(int qubit, logic [IQ_W-1:0] i, logic [IQ_W-1:0] q);
    @(negedge clk);
    ro_valid = 1'b1;
    ro_qubit = QUBIT_W'(qubit);
    ro_i = i;
    ro_q = q;
  endtask

  task automatic scramble_cal();
    for (int w = 0; w < NUM_QUBITS * CAL_W / 32; w++) reg_cal[w*32+:32] = $urandom();
  endtask

  // the entry of the result's qubit is written in its own cycle, every other entry is noise
  task automatic send_with(int qubit, longint wi, longint wq, longint threshold, longint i,
                           longint q);
    send(qubit, IQ_W'(i), IQ_W'(q));
    scramble_cal();
    reg_cal[qubit*CAL_W+:CAL_W] = make_cal(wi, wq, threshold);
  endtask

  task automatic send_near(int qubit, longint wi, longint wq, longint i, longint q);
    longint p;
    p = wi * i + wq * q;
    for (longint d = -1; d <= 1; d++) begin
      if (p + d >= THRESHOLD_MIN && p + d <= THRESHOLD_MAX) send_with(qubit, wi, wq, p + d, i, q);
    end
  endtask

  // full-scale weights and I/Q, thresholds around P, every qubit
  task automatic case_edges();
    int qubit;
    longint threshold;
    qubit = 0;
    for (int a = 0; a < NUM_EDGE; a++) begin
      for (int b = 0; b < NUM_EDGE; b++) begin
        for (int c = 0; c < NUM_EDGE; c++) begin
          for (int d = 0; d < NUM_EDGE; d++) begin
            send_near(qubit, edge_values[a], edge_values[b], edge_values[c], edge_values[d]);
            qubit = (qubit + 1) % NUM_QUBITS;
          end
        end
      end
    end
    for (int n = 0; n < 2000; n++) begin
      threshold = ($urandom_range(1) == 1) ? THRESHOLD_MIN : THRESHOLD_MAX;
      send_with($urandom_range(NUM_QUBITS - 1), edge_values[$urandom_range(NUM_EDGE-1)],
                edge_values[$urandom_range(NUM_EDGE-1)], threshold, edge_values[$urandom_range(
                NUM_EDGE-1)], edge_values[$urandom_range(NUM_EDGE-1)]);
    end
    for (int n = 0; n < 4; n++) idle();
  endtask

  task automatic case_random(int count);
    longint wi;
    longint wq;
    longint i;
    longint q;
    longint p;
    longint t;
    for (int n = 0; n < count; n++) begin
      if ($urandom_range(99) < 10) begin
        repeat ($urandom_range(3, 1)) idle();
        if ($urandom_range(3) == 0) scramble_cal();
      end
      wi = longint'($signed(16'($urandom())));
      wq = longint'($signed(16'($urandom())));
      i  = longint'($signed(16'($urandom())));
      q  = longint'($signed(16'($urandom())));
      p  = wi * i + wq * q;
      case ($urandom_range(
          3
      ))
        0: t = longint'($signed($urandom()));
        1: t = p + longint'($urandom_range(8)) - 4;
        default: t = longint'($signed(32'(p))) + longint'($signed(16'($urandom())));
      endcase
      if (t < THRESHOLD_MIN) t = THRESHOLD_MIN;
      if (t > THRESHOLD_MAX) t = THRESHOLD_MAX;
      send_with($urandom_range(NUM_QUBITS - 1), wi, wq, t, i, q);
    end
    for (int n = 0; n < 4; n++) idle();
  endtask

  // reset in the middle of a stream of results, away from the falling edge that checks
  task automatic case_reset(int rounds);
    for (int round = 0; round < rounds; round++) begin
      fork
        case_random($urandom_range(40, 2));
        begin
          repeat ($urandom_range(30, 1)) @(posedge clk);
          repeat ($urandom_range(4, 1)) #(PERIOD / 10);
          rst_n = 1'b0;
          repeat ($urandom_range(4, 1)) @(posedge clk);
          repeat ($urandom_range(4, 1)) #(PERIOD / 10);
          rst_n = 1'b1;
        end
      join
      case_random($urandom_range(20, 1));
    end
  endtask

  initial begin
    #(PERIOD * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: simulation ran past %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    int seed;
    string test;
    int missing;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    void'($urandom(seed));
    for (int qubit = 0; qubit < NUM_QUBITS; qubit++) qubit_seen[qubit] = 1'b0;

    // results on the port during reset are ignored
    repeat (3) send($urandom_range(NUM_QUBITS - 1), IQ_W'($urandom()), IQ_W'($urandom()));
    #(PERIOD * 0.3);
    rst_n = 1'b1;

    if (test == "edges") begin
      case_edges();
    end else if (test == "reset") begin
      case_reset(200);
    end else begin
      case_random(20000);
    end
    repeat (4) idle();

    missing = 0;
    for (int qubit = 0; qubit < NUM_QUBITS; qubit++) if (!qubit_seen[qubit]) missing++;
    if (missing != 0) fail($sformatf("%0d qubits never discriminated", missing));
    if (expect_q.size() != 0) fail($sformatf("%0d results never came", expect_q.size()));
    $display(
        "%s seed %0d: %0d cycles, %0d results, %0d in state 1, %0d at P = THRESHOLD, %0d cut by reset",
        test, seed, cyc, count_results, count_ones, count_ties, count_reset_drops);
    if (count_results == 0) fail("no result checked");
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
