`timescale 1ns / 1ps

module tb_fetch;

  `include "mpc_fbs_params.vh"

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam realtime PERIOD = 10.0;
  // the port answers a read within this many cycles
  localparam int PORT_LATENCY_MAX = 3;
  // a redirect without a hit shows the new head this many cycles later
  localparam int REDIRECT_BOUND = 2;
  // a control word waiting at the head has its successor and target after this many cycles
  localparam int WAIT_BOUND = 3;
  localparam int END_PC = 2048;

  localparam int M_STOPPED = 0;
  localparam int M_LOAD = 1;
  localparam int M_RANDOM = 2;
  localparam int M_STREAM = 3;
  localparam int M_WAIT = 4;
  localparam int M_SWEEP = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic reg_prog_valid = 1'b0;
  logic reg_prog_write = 1'b0;
  logic [PROG_ADDR_W-1:0] reg_prog_addr = '0;
  logic [WORD_W-1:0] reg_prog_wdata = '0;
  logic exe_fetch_run = 1'b0;
  logic [1:0] exe_fetch_take = 2'd0;
  logic exe_fetch_redirect = 1'b0;
  logic [PC_W-1:0] exe_fetch_redirect_pc = '0;
  logic exe_fetch_redirect_hit = 1'b0;

  wire [WORD_W-1:0] fet_prog_rdata;
  wire fet_prog_rvalid;
  wire fet_head_valid;
  wire [WORD_W-1:0] fet_head_word;
  wire [PC_W-1:0] fet_head_pc;
  wire fet_next_valid;
  wire [WORD_W-1:0] fet_next_word;
  wire fet_target_valid;
  wire [WORD_W-1:0] fet_target_word;

  mpc_fbs_fetch u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_prog_valid        (reg_prog_valid),
      .reg_prog_write        (reg_prog_write),
      .reg_prog_addr         (reg_prog_addr),
      .reg_prog_wdata        (reg_prog_wdata),
      .fet_prog_rdata        (fet_prog_rdata),
      .fet_prog_rvalid       (fet_prog_rvalid),
      .exe_fetch_run         (exe_fetch_run),
      .exe_fetch_take        (exe_fetch_take),
      .exe_fetch_redirect    (exe_fetch_redirect),
      .exe_fetch_redirect_pc (exe_fetch_redirect_pc),
      .exe_fetch_redirect_hit(exe_fetch_redirect_hit),
      .fet_head_valid        (fet_head_valid),
      .fet_head_word         (fet_head_word),
      .fet_head_pc           (fet_head_pc),
      .fet_next_valid        (fet_next_valid),
      .fet_next_word         (fet_next_word),
      .fet_target_valid      (fet_target_valid),
      .fet_target_word       (fet_target_word)
  );

  // memory pins, for the reads around the last word
  wire ram_en = u_fetch.fet_ram_en;
  wire ram_write = u_fetch.fet_ram_write;
  wire [PROG_ADDR_W-1:0] ram_addr = u_fetch.fet_ram_addr;

  always #(PERIOD / 2) clk = ~clk;

  // program model
  logic [WORD_W-1:0] prog[PROG_DEPTH];
  logic [WORD_W-1:0] image[PROG_DEPTH];
  bit checked[PROG_DEPTH];

  // port reads in flight
  int port_issue_q[$];
  logic [WORD_W-1:0] port_data_q[$];

  int cyc = 0;
  int errors = 0;
  int mode = M_STOPPED;
  int load_addr = 0;
  int start_pc = 0;
  int port_sweep_addr = -1;
  int marker_pc = -1;

  // random mix, in percent
  int p_redirect = 5;
  int p_hit = 50;
  int p_hold = 30;
  int p_port = 40;
  int p_port_write = 50;
  int wait_min = 2;
  int wait_max = 12;
  int marker_hold = 4;

  // expectation
  int exp_pc = 0;
  int redirect_due = -1;
  int redirect_pc_seen = 0;
  bit stream_live = 1'b0;
  int held = 0;
  bit held_last = 1'b0;
  int wait_left = -1;
  int resolved_at = -1;
  bit resolved_follow = 1'b0;
  int at_marker = 0;
  int low_read_floor = -1;
  bit low_read_seen = 1'b0;

  // counts
  int count_words = 0;
  int count_next = 0;
  int count_target = 0;
  int count_take2 = 0;
  int count_redirect = 0;
  int count_hit = 0;
  int count_waits = 0;
  int count_marker = 0;
  int count_port_reads = 0;
  int count_port_writes = 0;
  int count_runs = 0;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endtask

  function automatic bit is_control_flow(logic [WORD_W-1:0] word);
    logic [OP_W-1:0] op;
    op = word[OP_MSB:OP_LSB];
    return word[KIND_MSB:KIND_LSB] == KIND_CONTROL &&
        (op == OP_BRANCH || op == OP_JUMP || op == OP_CALL || op == OP_LOOP);
  endfunction

  function automatic logic [WORD_W-1:0] random_word(int control_share, int near_end);
    logic [WORD_W-1:0] word;
    logic [  OP_W-1:0] ops  [4] = '{OP_BRANCH, OP_JUMP, OP_CALL, OP_LOOP};
    word = {1'($urandom()), $urandom(), $urandom()};
    if ($urandom_range(99) < control_share) begin
      word[KIND_MSB:KIND_LSB] = KIND_CONTROL;
      word[OP_MSB:OP_LSB] = ops[$urandom_range(3)];
      if ($urandom_range(99) < near_end) begin
        word[TARGET_MSB:TARGET_LSB] = 11'(PROG_DEPTH - 1 - $urandom_range(3));
      end
    end else if (word[KIND_MSB:KIND_LSB] == KIND_CONTROL && $urandom_range(1) == 0) begin
      word[KIND_MSB:KIND_LSB] = KIND_PULSE;
    end
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] stream_word();
    logic [WORD_W-1:0] word;
    word = {1'($urandom()), $urandom(), $urandom()};
    word[KIND_MSB:KIND_LSB] = 2'($urandom_range(2));
    return word;
  endfunction

  function automatic int random_pc();
    int r;
    r = $urandom_range(99);
    if (r < 10) return END_PC - $urandom_range(8);
    if (r < 12) return END_PC;
    return $urandom_range(PROG_DEPTH - 1);
  endfunction

  function automatic int restart_pc();
    return marker_pc >= 0 ? marker_pc : random_pc();
  endfunction

  // words seen by exec against the program, by address
  task automatic check_outputs();
    logic [WORD_W-1:0] want;
    int target;

    if (fet_prog_rvalid) begin
      if (port_issue_q.size() == 0) begin
        fail("port answer with no read asked");
      end else begin
        // a word never written has no value in the model
        if (!$isunknown(port_data_q[0]) && fet_prog_rdata !== port_data_q[0]) begin
          fail($sformatf(
               "port read asked in cycle %0d returned %h, expected %h",
               port_issue_q[0],
               fet_prog_rdata,
               port_data_q[0]
               ));
        end
        void'(port_issue_q.pop_front());
        void'(port_data_q.pop_front());
      end
    end
    if (port_issue_q.size() > 0 && cyc - port_issue_q[0] >= PORT_LATENCY_MAX) begin
      fail($sformatf("port read asked in cycle %0d not answered", port_issue_q[0]));
      void'(port_issue_q.pop_front());
      void'(port_data_q.pop_front());
    end

    if (!exe_fetch_run) return;

    if (redirect_due == cyc) begin
      if (!fet_head_valid) begin
        fail($sformatf(
             "no head %0d cycles after the redirect to %h", REDIRECT_BOUND, redirect_pc_seen));
      end
      redirect_due = -1;
    end

    if (mode == M_STREAM || mode == M_SWEEP) begin
      if (fet_head_valid) stream_live = 1'b1;
      else if (stream_live) fail("straight-line code left a cycle without a head");
    end else begin
      stream_live = 1'b0;
    end

    if (fet_head_valid && held_last) held++;
    else held = 0;
    if (held >= WAIT_BOUND && is_control_flow(fet_head_word)) begin
      if (!fet_next_valid)
        fail($sformatf("control word at %h waits without its successor", exp_pc));
      if (!fet_target_valid) fail($sformatf("control word at %h waits without its target", exp_pc));
    end

    // a control word that waited leaves no gap behind it
    if (resolved_at >= 0 && (cyc == resolved_at + 1 || (cyc == resolved_at + 2 && resolved_follow))) begin
      if (!fet_head_valid)
        fail($sformatf("no head %0d cycles after a waiting control word went", cyc - resolved_at));
    end

    if (!fet_head_valid) begin
      if (fet_next_valid) fail("next word without a head");
      if (fet_target_valid) fail("target word without a head");
      return;
    end

    if (fet_head_pc !== PC_W'(exp_pc)) begin
      fail($sformatf("head pc %h, expected %h", fet_head_pc, exp_pc));
      return;
    end

    if (exp_pc == END_PC) begin
      count_marker++;
      if (fet_head_word[KIND_MSB:KIND_LSB] !== KIND_CONTROL || fet_head_word[OP_MSB:OP_LSB] !== '0) begin
        fail($sformatf("word at pc 800 is %h, not a reserved control word", fet_head_word));
      end
      if (fet_next_valid) fail("next word after pc 800");
      if (fet_target_valid) fail("target word at pc 800");
      return;
    end

    want = prog[exp_pc];
    if (fet_head_word !== want) begin
      fail($sformatf("head word at %h is %h, expected %h", exp_pc, fet_head_word, want));
    end
    checked[exp_pc] = 1'b1;
    count_words++;

    if (fet_next_valid) begin
      count_next++;
      if (exp_pc + 1 == END_PC) begin
        if (fet_next_word[KIND_MSB:KIND_LSB] !== KIND_CONTROL ||
            fet_next_word[OP_MSB:OP_LSB] !== '0) begin
          fail($sformatf("next word at pc 800 is %h", fet_next_word));
        end
      end else if (fet_next_word !== prog[exp_pc+1]) begin
        fail($sformatf(
             "next word at %h is %h, expected %h", exp_pc + 1, fet_next_word, prog[exp_pc+1]));
      end
    end

    if (fet_target_valid) begin
      count_target++;
      if (!is_control_flow(want)) begin
        fail($sformatf("target word shown for %h at %h", want, exp_pc));
      end else begin
        target = int'(want[TARGET_MSB:TARGET_LSB]);
        if (fet_target_word !== prog[target]) begin
          fail($sformatf(
               "target word at %h is %h, expected %h", target, fet_target_word, prog[target]));
        end
      end
    end
  endtask

  task automatic redirect_to(int pc, bit hit);
    exe_fetch_redirect = 1'b1;
    exe_fetch_redirect_pc = PC_W'(pc);
    exe_fetch_redirect_hit = hit;
    count_redirect++;
    if (hit) count_hit++;
  endtask

  // exec's answer for this cycle, within its contract
  task automatic drive_run();
    bit head_ok;
    bit next_ok;
    bit control;
    int r;

    head_ok = fet_head_valid && fet_head_pc != PC_W'(END_PC);
    next_ok = fet_next_valid && int'(fet_head_pc) < END_PC - 1;
    control = head_ok && is_control_flow(fet_head_word);
    r = $urandom_range(99);

    if (!exe_fetch_run) begin
      exe_fetch_run = 1'b1;
      count_runs++;
      redirect_to(start_pc, 1'b0);
      return;
    end

    if (fet_head_valid && !head_ok) at_marker++;
    else at_marker = 0;

    case (mode)
      M_SWEEP: begin
        if (head_ok) exe_fetch_take = 2'd1;
      end
      M_STREAM: begin
        if (at_marker > marker_hold) begin
          redirect_to(restart_pc(), 1'b0);
        end else if (control && r < 40) begin
          if (fet_target_valid && r < 20)
            redirect_to(int'(fet_head_word[TARGET_MSB:TARGET_LSB]), 1'b1);
          else redirect_to(int'(fet_head_word[TARGET_MSB:TARGET_LSB]), 1'b0);
        end else if (head_ok) begin
          exe_fetch_take = 2'd1;
        end
      end
      M_WAIT: begin
        if (at_marker > marker_hold) begin
          redirect_to(restart_pc(), 1'b0);
        end else if (control) begin
          if (wait_left < 0) begin
            wait_left = $urandom_range(wait_max, wait_min);
            count_waits++;
          end
          if (wait_left > 0) begin
            wait_left--;
          end else begin
            wait_left = -1;
            if (r < 30 && fet_target_valid) begin
              redirect_to(int'(fet_head_word[TARGET_MSB:TARGET_LSB]), 1'b1);
            end else if (r < 55 && next_ok) begin
              exe_fetch_take = 2'd2;
            end else if (r < 80) begin
              exe_fetch_take = 2'd1;
            end else begin
              redirect_to(int'(fet_head_word[TARGET_MSB:TARGET_LSB]), 1'b0);
            end
          end
        end else if (head_ok) begin
          exe_fetch_take = 2'd1;
        end
      end
      default: begin
        if (r < p_redirect || at_marker > marker_hold) begin
          if (fet_target_valid && $urandom_range(99) < p_hit) begin
            redirect_to(int'(fet_head_word[TARGET_MSB:TARGET_LSB]), 1'b1);
          end else begin
            redirect_to(random_pc(), 1'b0);
          end
        end else if (head_ok && $urandom_range(99) >= p_hold) begin
          if (next_ok && $urandom_range(2) == 0) exe_fetch_take = 2'd2;
          else exe_fetch_take = 2'd1;
        end
      end
    endcase
  endtask

  task automatic drive_port();
    int addr;
    if (mode == M_LOAD) begin
      reg_prog_valid  = 1'b1;
      reg_prog_write  = 1'b1;
      reg_prog_addr   = PROG_ADDR_W'(load_addr);
      reg_prog_wdata  = image[load_addr];
      prog[load_addr] = image[load_addr];
      count_port_writes++;
      load_addr++;
      if (load_addr == PROG_DEPTH) mode = M_STOPPED;
      return;
    end
    if ($urandom_range(99) >= p_port) return;
    if (port_sweep_addr >= 0) begin
      addr = port_sweep_addr;
      port_sweep_addr = (port_sweep_addr + 1) % PROG_DEPTH;
    end else begin
      addr = $urandom_range(PROG_DEPTH - 1);
    end
    reg_prog_valid = 1'b1;
    reg_prog_addr  = PROG_ADDR_W'(addr);
    if ($urandom_range(99) < p_port_write) begin
      reg_prog_write = 1'b1;
      reg_prog_wdata = random_word(30, 10);
      prog[addr] = reg_prog_wdata;
      count_port_writes++;
    end else begin
      port_issue_q.push_back(cyc);
      port_data_q.push_back(prog[addr]);
      count_port_reads++;
    end
  endtask

  // the model's step at the coming edge
  task automatic step_model();
    if (resolved_at >= 0 && cyc == resolved_at + 1) begin
      resolved_follow = exe_fetch_run && !exe_fetch_redirect && exe_fetch_take == 2'd1;
    end
    if (exe_fetch_run && held >= WAIT_BOUND && is_control_flow(
            fet_head_word
        ) && (exe_fetch_redirect ? exe_fetch_redirect_hit : exe_fetch_take != 2'd0)) begin
      resolved_at = cyc;
      resolved_follow = 1'b0;
    end
    held_last = exe_fetch_run && fet_head_valid && !exe_fetch_redirect && exe_fetch_take == 2'd0;
    if (exe_fetch_take == 2'd2) count_take2++;
    if (exe_fetch_redirect) begin
      exp_pc = int'(exe_fetch_redirect_pc) + int'(exe_fetch_redirect_hit);
      redirect_due = cyc + REDIRECT_BOUND;
      redirect_pc_seen = exp_pc;
      stream_live = 1'b0;
      wait_left = -1;
    end else if (exe_fetch_run) begin
      exp_pc += int'(exe_fetch_take);
    end
  endtask

  always @(posedge clk) begin
    if (low_read_floor >= 0 && ram_en && !reg_prog_valid && int'(ram_addr) < low_read_floor) begin
      low_read_seen = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      cyc++;
      check_outputs();
      reg_prog_valid = 1'b0;
      reg_prog_write = 1'b0;
      exe_fetch_take = 2'd0;
      exe_fetch_redirect = 1'b0;
      exe_fetch_redirect_hit = 1'b0;
      if (mode == M_STOPPED || mode == M_LOAD) begin
        exe_fetch_run = 1'b0;
        if (mode == M_LOAD || port_issue_q.size() < PORT_LATENCY_MAX) drive_port();
      end else begin
        drive_run();
      end
      step_model();
    end
  end

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic load_program();
    load_addr = 0;
    mode = M_LOAD;
    wait (mode == M_STOPPED);
    cycles(PORT_LATENCY_MAX + 1);
  endtask

  task automatic stop_for(int n, int port_share);
    p_port = port_share;
    mode   = M_STOPPED;
    cycles(n);
    p_port = 0;
    cycles(PORT_LATENCY_MAX + 1);
  endtask

  task automatic run_for(int run_mode, int pc, int n);
    start_pc = pc;
    mode = run_mode;
    cycles(n);
  endtask

  task automatic make_image(int control_share, int near_end);
    for (int a = 0; a < PROG_DEPTH; a++) image[a] = random_word(control_share, near_end);
  endtask

  task automatic case_random(int rounds);
    make_image(30, 10);
    load_program();
    for (int round = 0; round < rounds; round++) begin
      p_redirect = $urandom_range(12, 1);
      p_hold = $urandom_range(60, 5);
      p_hit = $urandom_range(90, 10);
      case ($urandom_range(
          3
      ))
        0: run_for(M_RANDOM, random_pc(), $urandom_range(3000, 200));
        1: run_for(M_WAIT, random_pc(), $urandom_range(3000, 200));
        2: run_for(M_STREAM, random_pc(), $urandom_range(3000, 200));
        default: stop_for($urandom_range(200, 5), $urandom_range(90, 10));
      endcase
    end
    stop_for(4, 0);
  endtask

  // straight-line code over the whole memory, every word checked at its address
  task automatic case_sweep();
    int missing;
    make_image(20, 5);
    load_program();
    run_for(M_SWEEP, 0, PROG_DEPTH + 10);
    stop_for(4, 0);
    missing = 0;
    for (int a = 0; a < PROG_DEPTH; a++) if (!checked[a]) missing++;
    if (missing != 0) fail($sformatf("%0d words never reached the head", missing));
    for (int round = 0; round < 20; round++) begin
      run_for(M_STREAM, random_pc(), 400);
      stop_for(2, 0);
    end
  endtask

  task automatic case_branch_wait(int rounds);
    make_image(45, 15);
    load_program();
    for (int round = 0; round < rounds; round++) begin
      wait_min = $urandom_range(3, 0);
      wait_max = wait_min + $urandom_range(10);
      run_for(M_WAIT, random_pc(), $urandom_range(2000, 200));
      if ($urandom_range(3) == 0) stop_for($urandom_range(20, 2), 20);
    end
    stop_for(4, 0);
  endtask

  task automatic case_port();
    int addr;
    make_image(30, 10);
    load_program();
    // read back the whole memory, one read a cycle
    port_sweep_addr = 0;
    p_port = 100;
    p_port_write = 0;
    mode = M_STOPPED;
    cycles(PROG_DEPTH);
    port_sweep_addr = -1;
    p_port = 0;
    cycles(PORT_LATENCY_MAX + 1);
    if (count_port_reads < PROG_DEPTH) fail("readback did not cover the memory");
    // mixed, back to back and spaced
    for (int round = 0; round < 20; round++) begin
      p_port_write = $urandom_range(100);
      stop_for($urandom_range(300, 20), $urandom_range(100, 5));
      run_for(M_RANDOM, random_pc(), $urandom_range(300, 50));
    end
    p_port_write = 50;
    stop_for(4, 0);
    addr = 0;
    for (int a = 0; a < PROG_DEPTH; a++) if (checked[a]) addr++;
    $display("%0d words checked at the head", addr);
  endtask

  // the last word, pc 800 and no read past the end
  task automatic case_last_word();
    make_image(0, 0);
    for (int a = 0; a < 16; a++) image[a] = stream_word();
    for (int a = PROG_DEPTH - 40; a < PROG_DEPTH; a++) image[a] = stream_word();
    load_program();

    low_read_floor = PROG_DEPTH - 40;
    run_for(M_SWEEP, PROG_DEPTH - 40, 80);
    if (fet_head_pc !== PC_W'(END_PC) || !fet_head_valid)
      fail("straight-line run did not stop at pc 800");
    if (low_read_seen) fail("memory read below the end while running past the last word");
    stop_for(4, 0);
    low_read_floor = -1;

    // a branch on the last word waits with the marker as its successor
    image[PROG_DEPTH-1] = {1'b0, KIND_CONTROL, OP_BRANCH, 47'd0, 11'(PROG_DEPTH - 3)};
    image[PROG_DEPTH-2] = {1'b0, KIND_CONTROL, OP_JUMP, 47'd0, 11'(PROG_DEPTH - 1)};
    load_program();
    wait_min = 6;
    wait_max = 10;
    marker_pc = PROG_DEPTH - 4;
    low_read_floor = PROG_DEPTH - 8;
    for (int round = 0; round < 40; round++) begin
      run_for(M_WAIT, PROG_DEPTH - 1 - $urandom_range(6), 40);
      stop_for(2, 0);
    end
    if (low_read_seen) fail("memory read below the end while waiting at the last words");
    low_read_floor = -1;
    marker_pc = -1;

    // redirects onto pc 800 and hits whose next word is pc 800
    for (int round = 0; round < 40; round++) begin
      p_redirect = 20;
      p_hit = 90;
      run_for(M_RANDOM, END_PC - $urandom_range(2), 60);
      stop_for(2, 0);
    end
    if (count_marker == 0) fail("pc 800 never reached the head");
  endtask

  initial begin
    #(PERIOD * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: simulation ran past %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    int seed;
    string test;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    void'($urandom(seed));
    for (int a = 0; a < PROG_DEPTH; a++) checked[a] = 1'b0;

    cycles(3);
    rst_n = 1'b1;
    cycles(2);

    if (test == "sweep") begin
      case_sweep();
    end else if (test == "branch_wait") begin
      case_branch_wait(30);
    end else if (test == "port") begin
      case_port();
    end else if (test == "last_word") begin
      case_last_word();
    end else begin
      case_random(60);
    end

    $display(
        "%s seed %0d: %0d cycles, %0d runs, %0d head words, %0d next, %0d target, %0d take 2, %0d redirects (%0d hits), %0d waits, %0d at pc 800, %0d port reads, %0d port writes",
        test, seed, cyc, count_runs, count_words, count_next, count_target, count_take2,
        count_redirect, count_hit, count_waits, count_marker, count_port_reads, count_port_writes);
    if (count_words == 0) fail("no word reached the head");
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
