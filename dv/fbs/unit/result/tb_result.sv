`timescale 1ns / 1ps

module tb_result;

  localparam int DEPTH = 128;
  localparam int LATENCY = 3;
  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam realtime PERIOD = 2.222;

  typedef struct {
    logic [63:0] data;
    longint written;
  } record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic trk_rec_valid = 1'b0;
  logic [63:0] trk_rec_data = '0;
  logic m_axis_res_tready = 1'b0;

  wire m_axis_res_tvalid;
  wire [63:0] m_axis_res_tdata;
  wire res_pop;

  mpc_fbs_result u_result (
      .clk              (clk),
      .rst_n            (rst_n),
      .trk_rec_valid    (trk_rec_valid),
      .trk_rec_data     (trk_rec_data),
      .m_axis_res_tvalid(m_axis_res_tvalid),
      .m_axis_res_tready(m_axis_res_tready),
      .m_axis_res_tdata (m_axis_res_tdata),
      .res_pop          (res_pop)
  );

  always #(PERIOD / 2) clk = ~clk;

  record_t held[$];
  longint cycle = 0;
  int errors = 0;
  int seed = 1;
  int run_cycles = 20000;
  string test_name;

  // test knobs, in percent per cycle
  int p_write = 40;
  int p_ready = 60;
  int p_burst = 0;
  int p_stall = 0;
  int burst_left = 0;
  int stall_left = 0;
  bit fill_mode = 1'b0;
  bit filling = 1'b0;

  bit nxt_write;
  logic [63:0] nxt_data;
  bit nxt_ready;

  int cov_writes = 0;
  int cov_pops = 0;
  int cov_full = 0;
  int cov_back_to_back = 0;
  int cov_write_pop = 0;
  int cov_stall_hold = 0;
  bit pop_prev = 1'b0;

  function automatic int rnd(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  task automatic check_and_step();
    bit popped;
    popped = m_axis_res_tvalid === 1'b1 && m_axis_res_tready;
    if (res_pop !== popped)
      fail($sformatf(
           "res_pop %b with tvalid %b tready %b", res_pop, m_axis_res_tvalid, m_axis_res_tready));
    if (m_axis_res_tvalid === 1'b1) begin
      if (held.size() == 0) fail("tvalid with no record held");
      else if (m_axis_res_tdata !== held[0].data)
        fail($sformatf("tdata %h, expected %h", m_axis_res_tdata, held[0].data));
    end else if (m_axis_res_tvalid !== 1'b0) begin
      fail("tvalid unknown");
    end

    // a record written LATENCY cycles ago or earlier is at the port
    if (held.size() != 0 && held[0].written <= cycle - LATENCY && m_axis_res_tvalid !== 1'b1)
      fail($sformatf("record written in cycle %0d not yet at the port", held[0].written));

    if (trk_rec_valid && held.size() >= DEPTH) fail("testbench wrote into a full FIFO");
    if (held.size() == DEPTH) cov_full++;
    if (popped && pop_prev) cov_back_to_back++;
    if (popped && trk_rec_valid) cov_write_pop++;
    if (m_axis_res_tvalid === 1'b1 && !m_axis_res_tready) cov_stall_hold++;
    pop_prev = popped;

    if (popped) begin
      void'(held.pop_front());
      cov_pops++;
    end
    if (trk_rec_valid) begin
      record_t r;
      r.data = trk_rec_data;
      r.written = cycle;
      held.push_back(r);
      cov_writes++;
    end
    cycle++;
  endtask

  // the next cycle's write, never beyond the entries that exec reserves
  task automatic choose_next(bit winding_down);
    int room;
    room = DEPTH - held.size();
    if (burst_left > 0) burst_left--;
    if (stall_left > 0) stall_left--;
    if (!winding_down && burst_left == 0 && chance(p_burst)) burst_left = 20 + rnd(200);
    if (!winding_down && stall_left == 0 && chance(p_stall)) stall_left = 50 + rnd(300);
    if (fill_mode && !winding_down) begin
      if (held.size() == 0) filling = 1'b1;
      if (held.size() == DEPTH) filling = 1'b0;
    end

    nxt_write = !winding_down && room > 0 && (filling || burst_left > 0 || chance(p_write));
    nxt_data  = {$urandom, $urandom};
    nxt_ready = (stall_left == 0) && !filling && (winding_down || chance(p_ready));
  endtask

  task automatic configure();
    case (test_name)
      "random": begin
        p_write = 40;
        p_ready = 60;
      end
      "back_to_back": begin
        p_write = 20;
        p_ready = 97;
        p_burst = 3;
      end
      "full": begin
        fill_mode = 1'b1;
        p_ready   = 70;
      end
      "stall": begin
        p_write = 50;
        p_ready = 50;
        p_burst = 2;
        p_stall = 2;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  task automatic require(string name, int count);
    if (count == 0) fail($sformatf("test did not reach: %s", name));
  endtask

  initial begin
    int watchdog;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("CYCLES=%d", run_cycles));
    void'($urandom(seed));
    configure();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    watchdog = 0;
    while (cycle < run_cycles || held.size() != 0) begin
      @(negedge clk);
      check_and_step();
      choose_next(cycle >= run_cycles);
      @(posedge clk);
      trk_rec_valid <= nxt_write;
      trk_rec_data <= nxt_data;
      m_axis_res_tready <= nxt_ready;
      if (++watchdog > WATCHDOG_CYCLES) $fatal(1, "watchdog: the FIFO did not drain");
    end
    repeat (4) begin
      @(negedge clk);
      check_and_step();
      @(posedge clk);
      trk_rec_valid <= 1'b0;
      m_axis_res_tready <= 1'b1;
    end
    if (m_axis_res_tvalid !== 1'b0 || held.size() != 0) fail("FIFO not empty at the end");

    $display("coverage: writes %0d pops %0d, full cycles %0d, back-to-back pops %0d", cov_writes,
             cov_pops, cov_full, cov_back_to_back);
    $display("coverage: write with pop %0d, stalled beats %0d", cov_write_pop, cov_stall_hold);
    require("a write", cov_writes);
    require("a write and a pop in one cycle", cov_write_pop);
    require("a beat held against tready low", cov_stall_hold);
    case (test_name)
      "back_to_back": if (cov_back_to_back < 1000) fail("too few back-to-back pops");
      "full": require("128 records held", cov_full);
      default: ;
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
