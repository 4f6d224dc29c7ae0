`timescale 1ns / 1ps

module tb_regs;

  `include "mpc_fbs_params.vh"
  `include "mpc_fbs_regmap.vh"

  localparam realtime PERIOD = 10.0;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int BFM_TIMEOUT = 200;
  localparam int NUM_COUNTERS = 7;
  localparam int MASK_WORDS = 2 * NUM_MASKS;
  localparam int CAL_WORDS = 2 * NUM_QUBITS;
  localparam logic [11:0] MASK_SPAN = 12'(8 * NUM_MASKS);
  localparam logic [11:0] CAL_SPAN = 12'(8 * NUM_QUBITS);
  localparam logic [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  // stand-in events, one bit each
  localparam int EV_SHOT = 0;
  localparam int EV_RECORD = 1;
  localparam int EV_LOSS = 2;
  localparam int EV_CANCEL = 3;
  localparam int EV_UNEXPECTED = 4;
  localparam int EV_BRANCH_WAIT = 5;
  localparam int EV_STREAM_STALL = 6;
  localparam int EV_DONE = 7;
  localparam int EV_ERROR = 8;
  localparam int EV_RECOVER = 9;
  localparam int NUM_EV = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cyc = 0;
  int errors = 0;

  // apb
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  // to the units
  wire reg_start_req;
  wire reg_stop_req;
  wire reg_abandon_req;
  wire [PROG_ADDR_W-1:0] reg_start_pc;
  wire [PROG_ADDR_W-1:0] reg_recover_pc;
  wire [TIMEOUT_W-1:0] reg_timeout;
  wire [NUM_MASKS*NUM_SLOTS-1:0] reg_mask;
  wire [NUM_MASKS*NUM_SLOTS-1:0] reg_pattern;
  wire [NUM_QUBITS*CAL_W-1:0] reg_cal;
  wire reg_prog_valid;
  wire reg_prog_write;
  wire [PROG_ADDR_W-1:0] reg_prog_addr;
  wire [WORD_W-1:0] reg_prog_wdata;

  // from the units
  logic [WORD_W-1:0] fet_prog_rdata = '0;
  logic fet_prog_rvalid = 1'b0;
  logic exe_idle = 1'b1;
  logic exe_running = 1'b0;
  logic exe_waiting = 1'b0;
  logic exe_error_flag = 1'b0;
  logic exe_done_flag = 1'b0;
  logic exe_start_pending = 1'b0;
  logic [PENDING_CNT_W-1:0] exe_pending_count = '0;
  logic exe_done_pulse = 1'b0;
  logic exe_error_pulse = 1'b0;
  logic [PC_W-1:0] exe_error_pc = '0;
  logic [ERR_CAUSE_W-1:0] exe_error_cause = '0;
  logic exe_recover_pulse = 1'b0;
  logic exe_shot_pulse = 1'b0;
  logic exe_branch_wait = 1'b0;
  logic exe_stream_stall = 1'b0;
  logic trk_rec_valid = 1'b0;
  logic trk_rec_lost = 1'b0;
  logic trk_rec_cancelled = 1'b0;
  logic trk_unexpected = 1'b0;

  mpc_fbs_regs u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .reg_start_req    (reg_start_req),
      .reg_stop_req     (reg_stop_req),
      .reg_abandon_req  (reg_abandon_req),
      .reg_start_pc     (reg_start_pc),
      .reg_recover_pc   (reg_recover_pc),
      .reg_timeout      (reg_timeout),
      .reg_mask         (reg_mask),
      .reg_pattern      (reg_pattern),
      .reg_cal          (reg_cal),
      .reg_prog_valid   (reg_prog_valid),
      .reg_prog_write   (reg_prog_write),
      .reg_prog_addr    (reg_prog_addr),
      .reg_prog_wdata   (reg_prog_wdata),
      .fet_prog_rdata   (fet_prog_rdata),
      .fet_prog_rvalid  (fet_prog_rvalid),
      .exe_idle         (exe_idle),
      .exe_running      (exe_running),
      .exe_waiting      (exe_waiting),
      .exe_error_flag   (exe_error_flag),
      .exe_done_flag    (exe_done_flag),
      .exe_start_pending(exe_start_pending),
      .exe_pending_count(exe_pending_count),
      .exe_done_pulse   (exe_done_pulse),
      .exe_error_pulse  (exe_error_pulse),
      .exe_error_pc     (exe_error_pc),
      .exe_error_cause  (exe_error_cause),
      .exe_recover_pulse(exe_recover_pulse),
      .exe_shot_pulse   (exe_shot_pulse),
      .exe_branch_wait  (exe_branch_wait),
      .exe_stream_stall (exe_stream_stall),
      .trk_rec_valid    (trk_rec_valid),
      .trk_rec_lost     (trk_rec_lost),
      .trk_rec_cancelled(trk_rec_cancelled),
      .trk_unexpected   (trk_unexpected)
  );

  always #(PERIOD / 2) clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endtask

  // statistics
  int count_transfers = 0;
  int count_refused = 0;
  int count_program_reads = 0;
  int count_program_writes = 0;
  int count_resets = 0;
  int count_count_collisions = 0;
  int count_irq_collisions = 0;
  int count_start_pulses = 0;
  int count_stop_pulses = 0;
  int count_abandon_pulses = 0;

  // program memory stand-in: writes at once, reads answered after 1 to 3 cycles
  logic [WORD_W-1:0] mem[PROG_DEPTH];
  int mem_answer_in = -1;
  logic [WORD_W-1:0] mem_answer_word;

  always @(posedge clk) begin
    fet_prog_rvalid <= 1'b0;
    fet_prog_rdata  <= {$urandom, $urandom, $urandom};
    if (!rst_n) begin
      mem_answer_in = -1;
    end else begin
      if (reg_prog_valid) begin
        if (reg_prog_write) begin
          mem[reg_prog_addr] = reg_prog_wdata;
          count_program_writes++;
        end else begin
          mem_answer_in   = $urandom_range(2, 0);
          mem_answer_word = mem[reg_prog_addr];
          count_program_reads++;
        end
      end else if (mem_answer_in > 0) begin
        mem_answer_in--;
      end
      if (mem_answer_in == 0) begin
        fet_prog_rvalid <= 1'b1;
        fet_prog_rdata  <= mem_answer_word;
        mem_answer_in = -1;
      end
    end
  end

  // exec and track stand-ins
  bit exe_manual = 1'b0;
  bit x_auto = 1'b0;
  int evt_percent = 0;
  int measure_percent = 10;
  int drain_percent = 20;
  int halt_permille = 20;
  int waiting_percent = 25;
  bit x_running = 1'b0;
  int x_pending = 0;
  bit x_held = 1'b0;
  bit x_error = 1'b0;
  bit x_done = 1'b0;
  bit x_abandon = 1'b0;
  int x_run_cycles = 0;
  logic [PC_W-1:0] x_error_pc = '0;
  logic [ERR_CAUSE_W-1:0] x_error_cause = '0;

  // manual drive of exec's status
  logic man_idle = 1'b1;
  logic man_running = 1'b0;
  logic man_waiting = 1'b0;
  logic man_error = 1'b0;
  logic man_done = 1'b0;
  logic man_start_pending = 1'b0;
  logic [PENDING_CNT_W-1:0] man_pending = '0;
  logic [PC_W-1:0] man_error_pc = '0;
  logic [ERR_CAUSE_W-1:0] man_error_cause = '0;

  // events for the next cycle, or for the access cycle of the next transfer
  logic [NUM_EV-1:0] inject_next = '0;
  logic [NUM_EV-1:0] inject_access = '0;

  task automatic begin_run();
    x_running = 1'b1;
    x_error = 1'b0;
    x_done = 1'b0;
    x_run_cycles = 0;
  endtask

  always @(posedge clk) begin
    logic [NUM_EV-1:0] ev;
    ev = '0;
    if (!rst_n) begin
      x_running = 1'b0;
      x_pending = 0;
      x_held = 1'b0;
      x_error = 1'b0;
      x_done = 1'b0;
      x_abandon = 1'b0;
      x_error_pc = '0;
      x_error_cause = '0;
    end else begin
      ev = inject_next;
      inject_next = '0;
      if (psel && !penable && inject_access != '0) begin
        ev |= inject_access;
        inject_access = '0;
      end
      for (int b = 0; b < NUM_EV; b++) begin
        if (evt_percent != 0 && ($urandom % 100) < evt_percent) ev[b] = 1'b1;
      end

      // run control as exec carries it out
      if (reg_stop_req) begin
        x_running = 1'b0;
        x_held = 1'b0;
      end else if (reg_start_req && !x_running) begin
        if (x_pending == 0) begin_run();
        else x_held = 1'b1;
      end
      if (reg_abandon_req && !x_running) x_abandon = 1'b1;

      if (x_running && x_auto) begin
        x_run_cycles++;
        if (x_pending < NUM_SLOTS && ($urandom % 100) < measure_percent) x_pending++;
        if (x_run_cycles > 4 && ($urandom % 1000) < halt_permille) begin
          x_running = 1'b0;
          if (x_pending == 0 && $urandom % 2 == 0) begin
            x_done = 1'b1;
            ev[EV_DONE] = 1'b1;
          end else begin
            x_error = 1'b1;
            ev[EV_ERROR] = 1'b1;
            x_error_pc = PC_W'($urandom);
            x_error_cause = ERR_CAUSE_W'($urandom_range(6, 1));
          end
        end
      end
      // like exec, a held START shows for one idle cycle before it runs
      if (x_held && !x_running && x_pending == 0) begin
        begin_run();
        x_held = 1'b0;
      end
      if (x_pending > 0 && (x_abandon || ($urandom % 100) < drain_percent)) x_pending--;
      if (x_pending == 0) x_abandon = 1'b0;
    end

    if (exe_manual) begin
      exe_idle <= man_idle;
      exe_running <= man_running;
      exe_waiting <= man_waiting;
      exe_error_flag <= man_error;
      exe_done_flag <= man_done;
      exe_start_pending <= man_start_pending;
      exe_pending_count <= man_pending;
      exe_error_pc <= man_error_pc;
      exe_error_cause <= man_error_cause;
    end else begin
      exe_idle <= !x_running && x_pending == 0;
      exe_running <= x_running;
      exe_waiting <= x_running && ($urandom % 100) < waiting_percent;
      exe_error_flag <= x_error;
      exe_done_flag <= x_done;
      exe_start_pending <= x_held;
      exe_pending_count <= PENDING_CNT_W'(x_pending);
      exe_error_pc <= x_error_pc;
      exe_error_cause <= x_error_cause;
    end
    exe_shot_pulse <= ev[EV_SHOT];
    trk_rec_valid <= ev[EV_RECORD] | ev[EV_LOSS] | ev[EV_CANCEL];
    trk_rec_lost <= ev[EV_LOSS] | ev[EV_CANCEL];
    trk_rec_cancelled <= ev[EV_CANCEL];
    trk_unexpected <= ev[EV_UNEXPECTED];
    exe_branch_wait <= ev[EV_BRANCH_WAIT];
    exe_stream_stall <= ev[EV_STREAM_STALL];
    exe_done_pulse <= ev[EV_DONE];
    exe_error_pulse <= ev[EV_ERROR];
    exe_recover_pulse <= ev[EV_RECOVER];
  end

  // reference model of the register file, stepped at every edge from the sampled pins
  typedef struct {
    logic [31:0] value;
    bit mapped;
    bit guarded;
    bit window;
  } view_t;

  logic [PROG_ADDR_W-1:0] m_start_pc;
  logic [PROG_ADDR_W-1:0] m_recover_pc;
  logic [TIMEOUT_W-1:0] m_timeout;
  logic [IRQ_W-1:0] m_irq_status;
  logic [IRQ_W-1:0] m_irq_enable;
  logic [31:0] m_count[NUM_COUNTERS];
  logic [31:0] m_mask[MASK_WORDS];
  logic [31:0] m_pattern[MASK_WORDS];
  logic [31:0] m_cal[CAL_WORDS];
  logic [PROG_ADDR_W-1:0] m_window;
  logic [31:0] m_data0;
  logic [31:0] m_data1;
  logic m_data2;
  logic [WORD_W-1:0] m_prog[PROG_DEPTH];

  bit exp_start = 1'b0;
  bit exp_stop = 1'b0;
  bit exp_abandon = 1'b0;
  bit exp_write = 1'b0;
  logic [PROG_ADDR_W-1:0] exp_write_addr;
  logic [WORD_W-1:0] exp_write_word;
  bit read_issued = 1'b0;
  int xfer_waits = 0;
  bit xfer_saw_reset = 1'b0;
  view_t snap;
  bit snap_idle = 1'b0;
  // a register that powers up inside reset sees the reset only at the first edge
  bit first_edge_seen = 1'b0;

  task automatic model_reset();
    m_start_pc = '0;
    m_recover_pc = '0;
    m_timeout = '0;
    m_irq_status = '0;
    m_irq_enable = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) m_count[i] = '0;
    for (int i = 0; i < MASK_WORDS; i++) begin
      m_mask[i] = '0;
      m_pattern[i] = '0;
    end
    for (int i = 0; i < CAL_WORDS; i++) m_cal[i] = '0;
    m_window = '0;
    m_data0 = '0;
    m_data1 = '0;
    m_data2 = 1'b0;
    exp_start = 1'b0;
    exp_stop = 1'b0;
    exp_abandon = 1'b0;
    exp_write = 1'b0;
    read_issued = 1'b0;
    snap_idle = 1'b0;
  endtask

  function automatic view_t model_view(logic [11:0] addr);
    view_t v;
    logic [11:0] word;
    word = addr & 12'hFFC;
    v.value = '0;
    v.mapped = 1'b1;
    v.guarded = 1'b0;
    v.window = 1'b0;
    if (word >= ADDR_MASK_BASE && word < ADDR_MASK_BASE + MASK_SPAN) begin
      v.guarded = 1'b1;
      v.value   = m_mask[(word-ADDR_MASK_BASE)>>2];
    end else if (word >= ADDR_PATTERN_BASE && word < ADDR_PATTERN_BASE + MASK_SPAN) begin
      v.guarded = 1'b1;
      v.value   = m_pattern[(word-ADDR_PATTERN_BASE)>>2];
    end else if (word >= ADDR_CAL_BASE && word < ADDR_CAL_BASE + CAL_SPAN) begin
      v.guarded = 1'b1;
      v.value   = m_cal[(word-ADDR_CAL_BASE)>>2];
    end else if (word >= ADDR_CNT_SHOTS && word <= ADDR_CNT_STREAM_STALL) begin
      v.value = m_count[(word-ADDR_CNT_SHOTS)>>2];
    end else begin
      case (word)
        ADDR_ID: v.value = 32'h4D46_4253;
        ADDR_VERSION: v.value = 32'h0001_0000;
        ADDR_CTRL: v.value = '0;
        ADDR_STATUS:
        v.value = {
          17'd0,
          exe_pending_count,
          2'd0,
          exe_start_pending,
          exe_done_flag,
          exe_error_flag,
          exe_waiting,
          exe_running,
          exe_idle
        };
        ADDR_START_PC: begin
          v.guarded = 1'b1;
          v.value   = 32'(m_start_pc);
        end
        ADDR_RECOVER_PC: begin
          v.guarded = 1'b1;
          v.value   = 32'(m_recover_pc);
        end
        ADDR_TIMEOUT: begin
          v.guarded = 1'b1;
          v.value   = 32'(m_timeout);
        end
        ADDR_IRQ_STATUS: v.value = 32'(m_irq_status);
        ADDR_IRQ_ENABLE: v.value = 32'(m_irq_enable);
        ADDR_ERROR_PC: v.value = 32'(exe_error_pc);
        ADDR_ERROR_CAUSE: v.value = 32'(exe_error_cause);
        ADDR_PROG_ADDR: begin
          v.guarded = 1'b1;
          v.value   = 32'(m_window);
        end
        ADDR_PROG_DATA0: begin
          v.guarded = 1'b1;
          v.window  = 1'b1;
        end
        ADDR_PROG_DATA1: begin
          v.guarded = 1'b1;
          v.window  = 1'b1;
          v.value   = m_data1;
        end
        ADDR_PROG_DATA2: begin
          v.guarded = 1'b1;
          v.window  = 1'b1;
          v.value   = 32'(m_data2);
        end
        default: v.mapped = 1'b0;
      endcase
    end
    return v;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    return (old & ~strobe_mask(strb)) | (data & strobe_mask(strb));
  endfunction

  task automatic check_outputs();
    if (irq !== |(m_irq_status & m_irq_enable))
      fail($sformatf("irq %b, model %b", irq, |(m_irq_status & m_irq_enable)));
    if (reg_start_req !== exp_start)
      fail($sformatf("reg_start_req %b, expected %b", reg_start_req, exp_start));
    if (reg_stop_req !== exp_stop)
      fail($sformatf("reg_stop_req %b, expected %b", reg_stop_req, exp_stop));
    if (reg_abandon_req !== exp_abandon)
      fail($sformatf("reg_abandon_req %b, expected %b", reg_abandon_req, exp_abandon));
    if (reg_start_pc !== m_start_pc)
      fail($sformatf("reg_start_pc %h, model %h", reg_start_pc, m_start_pc));
    if (reg_recover_pc !== m_recover_pc)
      fail($sformatf("reg_recover_pc %h, model %h", reg_recover_pc, m_recover_pc));
    if (reg_timeout !== m_timeout)
      fail($sformatf("reg_timeout %h, model %h", reg_timeout, m_timeout));
    for (int w = 0; w < MASK_WORDS; w++) begin
      if (reg_mask[32*w+:32] !== m_mask[w])
        fail($sformatf("reg_mask word %0d %h, model %h", w, reg_mask[32*w+:32], m_mask[w]));
      if (reg_pattern[32*w+:32] !== m_pattern[w])
        fail($sformatf("reg_pattern word %0d %h, model %h", w, reg_pattern[32*w+:32], m_pattern[w]
             ));
    end
    for (int w = 0; w < CAL_WORDS; w++) begin
      if (reg_cal[32*w+:32] !== m_cal[w])
        fail($sformatf("reg_cal word %0d %h, model %h", w, reg_cal[32*w+:32], m_cal[w]));
    end
  endtask

  task automatic model_write(logic [11:0] word, logic [31:0] data, logic [3:0] strb,
                             ref bit [NUM_COUNTERS-1:0] cleared, ref logic [IRQ_W-1:0] clear);
    logic [31:0] m;
    m = strobe_mask(strb);
    if (word >= ADDR_MASK_BASE && word < ADDR_MASK_BASE + MASK_SPAN) begin
      m_mask[(word-ADDR_MASK_BASE)>>2] = merge(m_mask[(word-ADDR_MASK_BASE)>>2], data, strb);
    end else if (word >= ADDR_PATTERN_BASE && word < ADDR_PATTERN_BASE + MASK_SPAN) begin
      m_pattern[(word-ADDR_PATTERN_BASE)>>2] =
          merge(m_pattern[(word-ADDR_PATTERN_BASE)>>2], data, strb);
    end else if (word >= ADDR_CAL_BASE && word < ADDR_CAL_BASE + CAL_SPAN) begin
      m_cal[(word-ADDR_CAL_BASE)>>2] = merge(m_cal[(word-ADDR_CAL_BASE)>>2], data, strb);
    end else if (word >= ADDR_CNT_SHOTS && word <= ADDR_CNT_STREAM_STALL) begin
      cleared[(word-ADDR_CNT_SHOTS)>>2] = 1'b1;
    end else begin
      case (word)
        ADDR_CTRL: begin
          if (strb[0]) begin
            exp_start   = data[CTRL_START_BIT];
            exp_stop    = data[CTRL_STOP_BIT];
            exp_abandon = data[CTRL_ABANDON_BIT];
          end
        end
        ADDR_START_PC: m_start_pc = PROG_ADDR_W'(merge(32'(m_start_pc), data, strb));
        ADDR_RECOVER_PC: m_recover_pc = PROG_ADDR_W'(merge(32'(m_recover_pc), data, strb));
        ADDR_TIMEOUT: m_timeout = TIMEOUT_W'(merge(32'(m_timeout), data, strb));
        ADDR_IRQ_STATUS: clear = IRQ_W'(data & m);
        ADDR_IRQ_ENABLE: m_irq_enable = IRQ_W'(merge(32'(m_irq_enable), data, strb));
        ADDR_PROG_ADDR: m_window = PROG_ADDR_W'(merge(32'(m_window), data, strb));
        ADDR_PROG_DATA0: m_data0 = merge(m_data0, data, strb);
        ADDR_PROG_DATA1: m_data1 = merge(m_data1, data, strb);
        ADDR_PROG_DATA2: begin
          if (strb[0]) m_data2 = data[0];
          exp_write = 1'b1;
          exp_write_addr = m_window;
          exp_write_word = {m_data2, m_data1, m_data0};
          m_window = m_window + 1'b1;
        end
        default: ;
      endcase
    end
  endtask

  always @(posedge clk) begin
    bit [NUM_COUNTERS-1:0] cleared;
    bit [NUM_COUNTERS-1:0] count_evt;
    logic [IRQ_W-1:0] clear;
    logic [IRQ_W-1:0] set;
    view_t prev;
    bit prev_idle;
    bit done;
    bit exp_err;
    logic [11:0] word;
    logic [31:0] exp_data;

    cleared = '0;
    clear   = '0;
    if (!rst_n) begin
      if (first_edge_seen && pready !== 1'b0) fail("pready high in reset");
      if (first_edge_seen && irq !== 1'b0) fail("irq high in reset");
      if (first_edge_seen && (reg_start_req || reg_stop_req || reg_abandon_req))
        fail("request in reset");
      if (first_edge_seen && reg_prog_valid !== 1'b0) fail("program access in reset");
      first_edge_seen = 1'b1;
      model_reset();
      if (psel) xfer_saw_reset = 1'b1;
    end else begin
      check_outputs();
      if (reg_start_req) count_start_pulses++;
      if (reg_stop_req) count_stop_pulses++;
      if (reg_abandon_req) count_abandon_pulses++;
      exp_start = 1'b0;
      exp_stop = 1'b0;
      exp_abandon = 1'b0;

      // program port
      if (reg_prog_valid) begin
        if (reg_prog_write) begin
          if (!exp_write) fail("program write without a PROG_DATA2 write");
          else if (reg_prog_addr !== exp_write_addr || reg_prog_wdata !== exp_write_word)
            fail($sformatf(
                 "program write %03h %h, expected %03h %h",
                 reg_prog_addr,
                 reg_prog_wdata,
                 exp_write_addr,
                 exp_write_word
                 ));
          // a reset in the cycle after the transfer drops the write, so the model follows the port
          m_prog[reg_prog_addr] = reg_prog_wdata;
        end else begin
          if (!(psel && !pwrite && (paddr & 12'hFFC) == ADDR_PROG_DATA0))
            fail("program read outside a PROG_DATA0 read");
          else if (read_issued) fail("second program read in one transfer");
          else if (reg_prog_addr !== m_window)
            fail($sformatf("program read at %03h, PROG_ADDR %03h", reg_prog_addr, m_window));
          read_issued = 1'b1;
        end
      end else if (exp_write) begin
        fail("PROG_DATA2 write without a program write");
      end
      exp_write = 1'b0;

      // transfer
      prev = snap;
      prev_idle = snap_idle;
      snap = model_view(paddr);
      snap_idle = exe_idle;
      if (psel && penable && !pready) xfer_waits++;
      done = psel && penable && pready;
      if (done) begin
        word = paddr & 12'hFFC;
        exp_err = !prev.mapped ||
            (!(prev_idle && exe_idle) && (prev.window || (pwrite && prev.guarded)));
        if (pslverr !== exp_err)
          fail(
              $sformatf(
              "%s %03h: pslverr %b, expected %b", pwrite ? "write" : "read", paddr, pslverr, exp_err
              ));
        if (exp_err) count_refused++;
        if (!pwrite) begin
          exp_data = prev.value;
          if (word == ADDR_PROG_DATA0) exp_data = m_prog[m_window][31:0];
          if (exp_err) exp_data = '0;
          if (prdata !== exp_data)
            fail($sformatf("read %03h: %h, expected %h", paddr, prdata, exp_data));
        end
        if (!xfer_saw_reset) begin
          if (word == ADDR_PROG_DATA0 && !pwrite && !exp_err) begin
            if (xfer_waits < 1 || xfer_waits > 4)
              fail($sformatf("PROG_DATA0 read with %0d wait states", xfer_waits));
          end else if (xfer_waits != 0) begin
            fail($sformatf("%0d wait states at %03h", xfer_waits, paddr));
          end
        end
        if (word == ADDR_PROG_DATA0 && !pwrite) begin
          if (!exp_err && !read_issued) fail("PROG_DATA0 read without a program read");
          if (exp_err && read_issued) fail("refused PROG_DATA0 read reached the program memory");
          if (!exp_err) {m_data2, m_data1, m_data0} = m_prog[m_window];
        end
        read_issued = 1'b0;
        if (!exp_err && pwrite) model_write(word, pwdata, pstrb, cleared, clear);
        if (!exp_err && !pwrite && word == ADDR_PROG_DATA2) m_window = m_window + 1'b1;
        xfer_waits = 0;
        xfer_saw_reset = 1'b0;
        count_transfers++;
      end

      // events
      count_evt = {
        exe_stream_stall,
        exe_branch_wait,
        trk_unexpected,
        trk_rec_valid && trk_rec_cancelled,
        trk_rec_valid && trk_rec_lost && !trk_rec_cancelled,
        trk_rec_valid,
        exe_shot_pulse
      };
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (cleared[i]) begin
          if (count_evt[i]) count_count_collisions++;
          m_count[i] = 32'(count_evt[i]);
        end else if (count_evt[i] && m_count[i] != COUNT_MAX) begin
          m_count[i] = m_count[i] + 1;
        end
      end
      set = '0;
      set[IRQ_DONE_BIT] = exe_done_pulse;
      set[IRQ_LOST_BIT] = (trk_rec_valid && trk_rec_lost && !trk_rec_cancelled) || exe_recover_pulse;
      set[IRQ_UNEXPECTED_BIT] = trk_unexpected;
      set[IRQ_ERROR_BIT] = exe_error_pulse;
      if ((set & clear) != '0) count_irq_collisions++;
      m_irq_status = (m_irq_status & ~clear) | set;
    end
  end

  // bus-functional master: one process owns the pins and takes requests in order; a request
  // that is queued when a transfer completes starts its setup phase in the next cycle
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } request_t;

  request_t bfm_queue[$];
  int unsigned bfm_submitted = 0;
  int unsigned bfm_completed = 0;
  logic [31:0] bfm_rdata[int unsigned];
  bit bfm_err[int unsigned];
  int bfm_waited = 0;
  int gap_percent = 0;

  always @(posedge clk) begin
    logic next_psel;
    logic next_penable;
    bit free;
    request_t request;
    next_psel = psel;
    next_penable = penable;
    free = !psel;
    if (psel && penable) begin
      if (pready === 1'b1) begin
        bfm_rdata[bfm_completed] = prdata;
        bfm_err[bfm_completed]   = pslverr;
        bfm_completed++;
        bfm_waited = 0;
        next_psel = 1'b0;
        next_penable = 1'b0;
        free = 1'b1;
      end else begin
        bfm_waited++;
        if (bfm_waited > BFM_TIMEOUT)
          $fatal(1, "no pready for %0d cycles at %03h", bfm_waited, paddr);
      end
    end else if (psel) begin
      next_penable = 1'b1;
    end
    if (free && bfm_queue.size() != 0 && !(gap_percent != 0 && ($urandom % 100) < gap_percent))
        begin
      request = bfm_queue.pop_front();
      next_psel = 1'b1;
      next_penable = 1'b0;
      pwrite <= request.write;
      paddr  <= request.addr;
      pwdata <= request.write ? request.data : $urandom;
      pstrb  <= request.write ? request.strb : 4'h0;
      pprot  <= 3'($urandom);
    end
    psel <= next_psel;
    penable <= next_penable;
  end

  // queue a request between edges, so it starts at the next rising edge at the earliest
  task automatic apb_submit(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output int unsigned ticket);
    request_t request;
    request.write = write;
    request.addr  = addr;
    request.data  = data;
    request.strb  = strb;
    @(negedge clk);
    bfm_queue.push_back(request);
    ticket = bfm_submitted;
    bfm_submitted++;
  endtask

  task automatic apb_result(input int unsigned ticket, output logic [31:0] rdata, output bit err);
    wait (bfm_completed > ticket);
    rdata = bfm_rdata[ticket];
    err   = bfm_err[ticket];
    bfm_rdata.delete(ticket);
    bfm_err.delete(ticket);
  endtask

  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned ticket;
    apb_submit(write, addr, data, strb, ticket);
    apb_result(ticket, rdata, err);
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           output bit err);
    logic [31:0] unused;
    apb_xfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic write_ok(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    bit err;
    apb_write(addr, data, strb, err);
    if (err) fail($sformatf("write %03h refused", addr));
  endtask

  // two writes with no idle cycle between them; refused gives the expected pslverr of each
  task automatic write_pair(logic [11:0] first_addr, logic [31:0] first_data,
                            logic [11:0] second_addr, logic [31:0] second_data, bit [1:0] refused);
    int unsigned first;
    logic [31:0] unused;
    bit first_err;
    bit second_err;
    apb_submit(1'b1, first_addr, first_data, 4'hF, first);
    bfm_queue.push_back('{1'b1, second_addr, second_data, 4'hF});
    bfm_submitted++;
    apb_result(first, unused, first_err);
    apb_result(first + 1, unused, second_err);
    if ({second_err, first_err} !== {refused[1], refused[0]})
      fail($sformatf(
           "writes %03h, %03h back to back: pslverr %b %b",
           first_addr,
           second_addr,
           first_err,
           second_err
           ));
  endtask

  task automatic write_refused(logic [11:0] addr, logic [31:0] data);
    bit err;
    apb_write(addr, data, 4'hF, err);
    if (!err) fail($sformatf("write %03h accepted while not idle", addr));
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data, output bit err);
    apb_xfer(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, bit expected_err = 1'b0);
    logic [31:0] data;
    bit err;
    read_reg(addr, data, err);
    if (err !== expected_err || data !== expected)
      fail($sformatf(
           "read %03h: %h err %b, expected %h err %b", addr, data, err, expected, expected_err));
  endtask

  task automatic idle_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // put the stand-in exec into a state, between edges
  task automatic exe_set(bit auto_run, int pending, int drain);
    @(negedge clk);
    x_auto = auto_run;
    x_pending = pending;
    drain_percent = drain;
    @(posedge clk);
  endtask

  task automatic wait_exe_idle();
    int waited = 0;
    while (!(exe_idle && !exe_start_pending)) begin
      @(posedge clk);
      waited++;
      if (waited > 10000) $fatal(1, "stand-in exec not idle after %0d cycles", waited);
    end
  endtask

  task automatic force_idle();
    bit err;
    apb_write(ADDR_CTRL, 32'h2, 4'h1, err);
    exe_set(1'b0, 0, 20);
    wait_exe_idle();
    repeat (4) @(posedge clk);
  endtask

  // every writable register: address and the bits it holds
  function automatic logic [31:0] field_mask(logic [11:0] word);
    if (word >= ADDR_MASK_BASE && word < ADDR_PATTERN_BASE + MASK_SPAN) return 32'hFFFF_FFFF;
    if (word >= ADDR_CAL_BASE && word < ADDR_CAL_BASE + CAL_SPAN) return 32'hFFFF_FFFF;
    case (word)
      ADDR_START_PC, ADDR_RECOVER_PC, ADDR_PROG_ADDR: return 32'h0000_07FF;
      ADDR_TIMEOUT: return 32'h3FFF_FFFF;
      ADDR_IRQ_ENABLE: return 32'h0000_000F;
      ADDR_PROG_DATA1: return 32'hFFFF_FFFF;
      ADDR_PROG_DATA2: return 32'h0000_0001;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit is_config(logic [11:0] word);
    if (word >= ADDR_MASK_BASE && word < ADDR_PATTERN_BASE + MASK_SPAN) return 1'b1;
    if (word >= ADDR_CAL_BASE && word < ADDR_CAL_BASE + CAL_SPAN) return 1'b1;
    return word == ADDR_START_PC || word == ADDR_RECOVER_PC || word == ADDR_TIMEOUT ||
        (word >= ADDR_PROG_ADDR && word <= ADDR_PROG_DATA2);
  endfunction

  function automatic bit is_mapped(logic [11:0] word);
    if (word >= ADDR_MASK_BASE && word < ADDR_PATTERN_BASE + MASK_SPAN) return 1'b1;
    if (word >= ADDR_CAL_BASE && word < ADDR_CAL_BASE + CAL_SPAN) return 1'b1;
    if (word >= ADDR_CNT_SHOTS && word <= ADDR_CNT_STREAM_STALL) return 1'b1;
    return word <= ADDR_ERROR_CAUSE || (word >= ADDR_PROG_ADDR && word <= ADDR_PROG_DATA2);
  endfunction

  logic [11:0] config_words[$];

  task automatic collect_config_words();
    config_words.delete();
    for (int a = 0; a < 4096; a += 4) begin
      if (is_config(12'(a))) config_words.push_back(12'(a));
    end
  endtask

  // reset values, read literally
  task automatic case_reset_values();
    logic [31:0] expected;
    for (int a = 0; a < 4096; a += 4) begin
      logic [11:0] word = 12'(a);
      if (!is_mapped(word) || word == ADDR_PROG_DATA0) continue;
      case (word)
        ADDR_ID: expected = 32'h4D46_4253;
        ADDR_VERSION: expected = 32'h0001_0000;
        ADDR_STATUS: expected = 32'h0000_0001;
        default: expected = '0;
      endcase
      expect_read(word, expected);
    end
    if (reg_start_pc !== '0 || reg_recover_pc !== '0 || reg_timeout !== '0 || reg_mask !== '0 ||
        reg_pattern !== '0 || reg_cal !== '0 || irq !== 1'b0)
      fail("configuration outputs not zero after reset");

    // the holding registers start at zero, seen through a PROG_DATA2 write with no strobe
    write_ok(ADDR_PROG_ADDR, 32'h0);
    mem[0] = {WORD_W{1'b1}};
    m_prog[0] = mem[0];
    write_ok(ADDR_PROG_DATA2, 32'hFFFF_FFFF, 4'h0);
    idle_cycles(2);
    if (mem[0] !== '0) fail($sformatf("holding registers after reset wrote %h", mem[0]));
    expect_read(ADDR_PROG_ADDR, 32'h1);
  endtask

  // read, write and strobes of every register
  task automatic case_rw_strobes();
    logic [31:0] held  [logic [11:0]];
    logic [31:0] value;
    logic [ 3:0] strb;

    for (int a = 0; a < 4096; a += 4) begin
      logic [11:0] word = 12'(a);
      if (field_mask(word) != 0) held[word] = '0;
    end
    for (int round = 0; round < 4; round++) begin
      foreach (held[word]) begin
        value = $urandom;
        strb  = (round == 0) ? 4'hF : 4'($urandom);
        // low address bits are ignored
        write_ok(word | 12'($urandom_range(3, 0)), value, strb);
        held[word] = merge(held[word], value, strb) & field_mask(word);
        if (word == ADDR_PROG_DATA2) held[ADDR_PROG_ADDR] = (held[ADDR_PROG_ADDR] + 1) & 32'h7FF;
        if (word != ADDR_PROG_DATA2 && word != ADDR_PROG_DATA0) begin
          expect_read(word | 12'($urandom_range(3, 0)), held[word]);
        end
      end
    end

    // the exported tables
    for (int q = 0; q < NUM_QUBITS; q++) begin
      logic [63:0] entry = reg_cal[64*q+:64];
      if (entry[15:0] !== held[ADDR_CAL_BASE+8*q][15:0] ||
          entry[31:16] !== held[ADDR_CAL_BASE+8*q][31:16] ||
          entry[63:32] !== held[ADDR_CAL_BASE+8*q+4])
        fail($sformatf("reg_cal entry %0d is %h", q, entry));
    end
    for (int m = 0; m < NUM_MASKS; m++) begin
      if (reg_mask[64*m+:64] !== {held[ADDR_MASK_BASE+8*m+4], held[ADDR_MASK_BASE+8*m]})
        fail($sformatf("reg_mask %0d is %h", m, reg_mask[64*m+:64]));
      if (reg_pattern[64*m+:64] !== {held[ADDR_PATTERN_BASE+8*m+4], held[ADDR_PATTERN_BASE+8*m]})
        fail($sformatf("reg_pattern %0d is %h", m, reg_pattern[64*m+:64]));
    end
    if (reg_start_pc !== held[ADDR_START_PC][10:0] || reg_recover_pc !== held[ADDR_RECOVER_PC][10:0] ||
        reg_timeout !== held[ADDR_TIMEOUT][29:0])
      fail("run configuration outputs differ from the registers");

    // read-only registers ignore writes without an error
    exe_manual = 1'b1;
    man_error_pc = 12'h800;
    man_error_cause = 3'd6;
    idle_cycles(2);
    write_ok(ADDR_ID, 32'h0);
    write_ok(ADDR_VERSION, 32'h0);
    write_ok(ADDR_STATUS, 32'hFFFF_FFFF);
    write_ok(ADDR_ERROR_PC, 32'h0);
    write_ok(ADDR_ERROR_CAUSE, 32'h0);
    expect_read(ADDR_ID, 32'h4D46_4253);
    expect_read(ADDR_VERSION, 32'h0001_0000);
    expect_read(ADDR_ERROR_PC, 32'h800);
    expect_read(ADDR_ERROR_CAUSE, 32'h6);
    man_error_pc = 12'h5A5;
    man_error_cause = 3'd3;
    idle_cycles(2);
    expect_read(ADDR_ERROR_PC, 32'h5A5);
    expect_read(ADDR_ERROR_CAUSE, 32'h3);

    // every STATUS field from exec
    for (int bit_index = 0; bit_index < 6; bit_index++) begin
      {man_start_pending, man_done, man_error, man_waiting, man_running, man_idle} =
          6'(1 << bit_index);
      man_pending = 7'($urandom_range(64, 0));
      idle_cycles(2);
      expect_read(ADDR_STATUS, (32'(man_pending) << 8) | 32'(1 << bit_index));
    end
    man_pending = 7'd64;
    {man_start_pending, man_done, man_error, man_waiting, man_running, man_idle} = 6'h3F;
    idle_cycles(2);
    expect_read(ADDR_STATUS, 32'h0000_403F);
    {man_start_pending, man_done, man_error, man_waiting, man_running, man_idle} = 6'h01;
    man_pending = '0;
    idle_cycles(2);
    exe_manual = 1'b0;
    idle_cycles(2);

    // CTRL reads zero
    write_ok(ADDR_CTRL, 32'h0);
    expect_read(ADDR_CTRL, 32'h0);
    write_ok(ADDR_CTRL, 32'h2);
    expect_read(ADDR_CTRL, 32'h0);
  endtask

  // every unmapped word refuses reads and writes and changes nothing
  task automatic case_unmapped();
    int refused = 0;
    for (int a = 0; a < 4096; a += 4) begin
      logic [11:0] word = 12'(a);
      if (is_mapped(word)) begin
        if (word != ADDR_PROG_DATA0) expect_read_any(word, 1'b0);
        continue;
      end
      expect_read(word | 12'($urandom_range(3, 0)), 32'h0, 1'b1);
      begin
        bit err;
        apb_write(word, $urandom, 4'($urandom), err);
        if (!err) fail($sformatf("write to unmapped %03h accepted", word));
      end
      refused++;
    end
    // a full read-back after the sweep; the model holds the values
    for (int a = 0; a < 4096; a += 4) begin
      if (is_mapped(12'(a)) && 12'(a) != ADDR_PROG_DATA0) expect_read_any(12'(a), 1'b0);
    end
    $display("%0d unmapped words refused", refused);
  endtask

  task automatic expect_read_any(logic [11:0] addr, bit expected_err);
    logic [31:0] data;
    bit err;
    read_reg(addr, data, err);
    if (err !== expected_err) fail($sformatf("read %03h: err %b", addr, err));
  endtask

  // configuration and the program window refused in every state that is not idle
  task automatic refuse_all(string state);
    logic [31:0] data;
    bit err;
    int program_accesses;
    program_accesses = count_program_reads + count_program_writes;
    foreach (config_words[i]) begin
      logic [11:0] word = config_words[i];
      write_refused(word, $urandom);
      read_reg(word, data, err);
      if (word >= ADDR_PROG_DATA0 && word <= ADDR_PROG_DATA2) begin
        if (!err || data !== '0)
          fail($sformatf("%s: read %03h gave %h err %b", state, word, data, err));
      end else if (err) begin
        fail($sformatf("%s: read %03h refused", state, word));
      end
    end
    // registers outside the configuration stay writable
    write_ok(ADDR_IRQ_ENABLE, 32'h0);
    write_ok(ADDR_CNT_SHOTS, 32'h0);
    if (count_program_reads + count_program_writes != program_accesses)
      fail($sformatf("%s: the program memory was accessed", state));
  endtask

  task automatic case_refuse();
    logic [31:0] status;
    bit err;
    waiting_percent = 0;
    // give every configuration register a known non-zero value first
    foreach (config_words[i]) write_ok(config_words[i], $urandom);

    // running
    exe_set(1'b0, 0, 0);
    // a write whose setup meets the START request completes after exec has left idle
    write_pair(ADDR_CTRL, 32'h1, ADDR_START_PC, 32'h123, 2'b10);
    expect_read(ADDR_STATUS, 32'h2);
    refuse_all("running");

    // running with measurements pending
    exe_set(1'b0, 5, 0);
    refuse_all("running with pending");

    // stopped with measurements pending
    write_ok(ADDR_CTRL, 32'h2);
    idle_cycles(2);
    expect_read(ADDR_STATUS, 32'h0500);
    refuse_all("stopped with pending");

    // a held START
    write_ok(ADDR_CTRL, 32'h1);
    idle_cycles(2);
    expect_read(ADDR_STATUS, 32'h0520);
    refuse_all("start pending");

    // STOP drops the held START, ABANDON retires the pending measurements
    write_ok(ADDR_CTRL, 32'h2);
    write_ok(ADDR_CTRL, 32'h4);
    wait_exe_idle();
    @(posedge clk);
    read_reg(ADDR_STATUS, status, err);
    if (status !== 32'h1) fail($sformatf("STATUS %h after ABANDON", status));

    // a write right after the STOP that ends a run
    exe_set(1'b0, 0, 0);
    write_ok(ADDR_CTRL, 32'h1);
    idle_cycles(3);
    write_pair(ADDR_CTRL, 32'h2, ADDR_TIMEOUT, 32'h55, 2'b10);
    write_ok(ADDR_TIMEOUT, 32'h66);
    expect_read(ADDR_TIMEOUT, 32'h66);

    // START and STOP together leave the sequencer idle and configuration open
    write_ok(ADDR_CTRL, 32'h3);
    idle_cycles(4);
    write_ok(ADDR_START_PC, 32'h77);
    expect_read(ADDR_START_PC, 32'h77);

    // idle again, everything writable
    foreach (config_words[i]) begin
      write_ok(config_words[i], $urandom);
    end
    waiting_percent = 25;
  endtask

  // the program window
  task automatic load_word(logic [WORD_W-1:0] word);
    write_ok(ADDR_PROG_DATA0, word[31:0]);
    write_ok(ADDR_PROG_DATA1, word[63:32]);
    write_ok(ADDR_PROG_DATA2, 32'(word[64]) | ($urandom & 32'hFFFF_FFFE));
  endtask

  task automatic check_word(logic [WORD_W-1:0] word);
    expect_read(ADDR_PROG_DATA0, word[31:0]);
    expect_read(ADDR_PROG_DATA1, word[63:32]);
    expect_read(ADDR_PROG_DATA2, 32'(word[64]));
  endtask

  task automatic case_program();
    logic [WORD_W-1:0] image[PROG_DEPTH];
    logic [WORD_W-1:0] word;
    int base;

    for (int a = 0; a < PROG_DEPTH; a++) image[a] = {$urandom, $urandom, $urandom};

    // load every word, then read every word back
    write_ok(ADDR_PROG_ADDR, 32'h0);
    for (int a = 0; a < PROG_DEPTH; a++) load_word(image[a]);
    expect_read(ADDR_PROG_ADDR, 32'h0);
    idle_cycles(2);
    for (int a = 0; a < PROG_DEPTH; a++) begin
      if (mem[a] !== image[a]) fail($sformatf("word %0d holds %h, loaded %h", a, mem[a], image[a]));
    end
    for (int a = 0; a < PROG_DEPTH; a++) check_word(image[a]);
    expect_read(ADDR_PROG_ADDR, 32'h0);

    // wrap on a write and on a read
    write_ok(ADDR_PROG_ADDR, 32'h7FF);
    word = {$urandom, $urandom, $urandom};
    load_word(word);
    image[2047] = word;
    idle_cycles(2);
    expect_read(ADDR_PROG_ADDR, 32'h0);
    write_ok(ADDR_PROG_ADDR, 32'hFFFF_FFFF);
    expect_read(ADDR_PROG_ADDR, 32'h7FF);
    check_word(word);
    expect_read(ADDR_PROG_ADDR, 32'h0);
    check_word(image[0]);
    expect_read(ADDR_PROG_ADDR, 32'h1);

    // a PROG_DATA0 or PROG_DATA1 read does not move the address
    base = $urandom_range(2040, 8);
    write_ok(ADDR_PROG_ADDR, base);
    expect_read(ADDR_PROG_DATA0, image[base][31:0]);
    expect_read(ADDR_PROG_DATA0, image[base][31:0]);
    expect_read(ADDR_PROG_DATA1, image[base][63:32]);
    expect_read(ADDR_PROG_ADDR, base);

    // read, change one field and write back
    write_ok(ADDR_PROG_DATA1, 32'hA5A5_0000, 4'b1100);
    write_ok(ADDR_PROG_DATA2, 32'h0, 4'h0);
    word = image[base];
    word[63:48] = 16'hA5A5;
    image[base] = word;
    idle_cycles(2);
    if (mem[base] !== word)
      fail($sformatf("read-modify-write left %h, expected %h", mem[base], word));
    expect_read(ADDR_PROG_ADDR, base + 1);

    // strobes on the holding registers and PROG_ADDR
    write_ok(ADDR_PROG_ADDR, 32'h0000_0300, 4'b0010);
    expect_read(ADDR_PROG_ADDR, (base + 1) & 32'h0FF | 32'h300);
    write_ok(ADDR_PROG_ADDR, 32'h10);
    write_ok(ADDR_PROG_DATA0, 32'h1234_5678);
    write_ok(ADDR_PROG_DATA0, 32'hFFFF_FFFF, 4'b0101);
    write_ok(ADDR_PROG_DATA1, 32'h9ABC_DEF0);
    write_ok(ADDR_PROG_DATA2, 32'h1);
    idle_cycles(2);
    if (mem[16] !== {1'b1, 32'h9ABC_DEF0, 32'h12FF_56FF})
      fail($sformatf("strobed word %h", mem[16]));
    image[16] = mem[16];

    // a burst with no idle cycle between transfers: load, rewind and read back
    for (int n = 0; n < 20; n++) begin
      int unsigned tickets[8];
      logic [31:0] results[8];
      bit errs[8];
      int a = $urandom_range(PROG_DEPTH - 1, 0);
      word = {$urandom, $urandom, $urandom};
      apb_submit(1'b1, ADDR_PROG_ADDR, a, 4'hF, tickets[0]);
      bfm_queue.push_back('{1'b1, ADDR_PROG_DATA0, word[31:0], 4'hF});
      bfm_queue.push_back('{1'b1, ADDR_PROG_DATA1, word[63:32], 4'hF});
      bfm_queue.push_back('{1'b1, ADDR_PROG_DATA2, 32'(word[64]), 4'hF});
      bfm_queue.push_back('{1'b1, ADDR_PROG_ADDR, a, 4'hF});
      bfm_queue.push_back('{1'b0, ADDR_PROG_DATA0, 32'h0, 4'h0});
      bfm_queue.push_back('{1'b0, ADDR_PROG_DATA1, 32'h0, 4'h0});
      bfm_queue.push_back('{1'b0, ADDR_PROG_DATA2, 32'h0, 4'h0});
      for (int t = 1; t < 8; t++) tickets[t] = bfm_submitted++;
      for (int t = 0; t < 8; t++) apb_result(tickets[t], results[t], errs[t]);
      for (int t = 0; t < 8; t++) begin
        if (errs[t]) fail($sformatf("burst transfer %0d refused", t));
      end
      if ({results[7][0], results[6], results[5]} !== word)
        fail($sformatf(
             "burst read back %h, loaded %h", {results[7][0], results[6], results[5]}, word));
      image[a] = word;
    end

    // random access in the window
    for (int n = 0; n < 200; n++) begin
      int a = $urandom_range(PROG_DEPTH - 1, 0);
      write_ok(ADDR_PROG_ADDR, a);
      if ($urandom % 2) begin
        word = {$urandom, $urandom, $urandom};
        load_word(word);
        image[a] = word;
      end else begin
        check_word(image[a]);
      end
    end
  endtask

  // counters
  task automatic inject_events(int bit_index, int n);
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      inject_next[bit_index] = 1'b1;
      @(posedge clk);
    end
    idle_cycles(2);
  endtask

  function automatic int counter_event(int counter);
    case (counter)
      0: return EV_SHOT;
      1: return EV_RECORD;
      2: return EV_LOSS;
      3: return EV_CANCEL;
      4: return EV_UNEXPECTED;
      5: return EV_BRANCH_WAIT;
      default: return EV_STREAM_STALL;
    endcase
  endfunction

  task automatic case_counters();
    logic [11:0] addr;
    int n;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      addr = ADDR_CNT_SHOTS + 12'(4 * c);
      write_ok(addr, 32'h0);
      n = $urandom_range(20, 1);
      inject_events(counter_event(c), n);
      expect_read(addr, n);

      // a write clears, an increment in the write's cycle counts after the clear
      inject_access[counter_event(c)] = 1'b1;
      write_ok(addr, $urandom, 4'($urandom));
      if (inject_access != '0) fail("access injection not used");
      expect_read(addr, 32'h1);
      // an increment right after the clear
      write_ok(addr, 32'h0);
      @(negedge clk);
      inject_next[counter_event(c)] = 1'b1;
      @(posedge clk);
      idle_cycles(1);
      expect_read(addr, 32'h1);

      // saturation, from a value placed just under the top
      // the checkers would see the jump, so they are off for the edge that follows
      @(negedge clk);
      $assertkill(0, tb_regs.u_dut.u_sva);
      u_dut.reg_count_q[32*c+:32] = COUNT_MAX - 2;
      m_count[c] = COUNT_MAX - 2;
      @(posedge clk);
      @(negedge clk);
      $asserton(0, tb_regs.u_dut.u_sva);
      inject_events(counter_event(c), 5);
      expect_read(addr, COUNT_MAX);
      inject_access[counter_event(c)] = 1'b1;
      write_ok(addr, 32'h0);
      expect_read(addr, 32'h1);
      write_ok(addr, 32'h0);
      expect_read(addr, 32'h0);
    end

    // a plain record counts in RECORDS only, a cancelled record in RECORDS and CANCELLED
    write_ok(ADDR_IRQ_STATUS, 32'hF);
    for (int c = 0; c < NUM_COUNTERS; c++) write_ok(ADDR_CNT_SHOTS + 12'(4 * c), 32'h0);
    inject_events(EV_RECORD, 3);
    inject_events(EV_LOSS, 2);
    inject_events(EV_CANCEL, 4);
    expect_read(ADDR_CNT_RECORDS, 9);
    expect_read(ADDR_CNT_LOST, 2);
    expect_read(ADDR_CNT_CANCELLED, 4);
    expect_read(ADDR_CNT_SHOTS, 0);
    expect_read(ADDR_CNT_UNEXPECTED, 0);
    expect_read(ADDR_IRQ_STATUS, 32'h1 << IRQ_LOST_BIT);
    write_ok(ADDR_IRQ_STATUS, 32'hF);
  endtask

  // interrupts
  task automatic case_irq();
    int sources[4] = '{EV_DONE, EV_LOSS, EV_UNEXPECTED, EV_ERROR};
    int bits[4] = '{IRQ_DONE_BIT, IRQ_LOST_BIT, IRQ_UNEXPECTED_BIT, IRQ_ERROR_BIT};
    write_ok(ADDR_IRQ_STATUS, 32'hF);
    write_ok(ADDR_IRQ_ENABLE, 32'h0);
    for (int s = 0; s < 4; s++) begin
      logic [31:0] one = 32'h1 << bits[s];
      inject_events(sources[s], 1);
      expect_read(ADDR_IRQ_STATUS, one);
      if (irq !== 1'b0) fail("irq with the bit disabled");
      write_ok(ADDR_IRQ_ENABLE, one);
      @(posedge clk);
      if (irq !== 1'b1) fail($sformatf("no irq for bit %0d", bits[s]));
      // other enables do not raise it
      write_ok(ADDR_IRQ_ENABLE, ~one);
      @(posedge clk);
      if (irq !== 1'b0) fail("irq from another enable");
      write_ok(ADDR_IRQ_ENABLE, one);
      // writing 0 keeps the bit, writing 1 clears it
      write_ok(ADDR_IRQ_STATUS, ~one);
      expect_read(ADDR_IRQ_STATUS, one);
      write_ok(ADDR_IRQ_STATUS, one, 4'h0);
      expect_read(ADDR_IRQ_STATUS, one);
      // a set meeting the clear wins
      inject_access[sources[s]] = 1'b1;
      write_ok(ADDR_IRQ_STATUS, one);
      expect_read(ADDR_IRQ_STATUS, one);
      if (irq !== 1'b1) fail("irq dropped by a clear that met a set");
      write_ok(ADDR_IRQ_STATUS, one);
      expect_read(ADDR_IRQ_STATUS, 32'h0);
      @(posedge clk);
      if (irq !== 1'b0) fail("irq after clear");
      write_ok(ADDR_IRQ_ENABLE, 32'h0);
    end

    // recovery sets LOST, a cancelled or plain record does not
    inject_events(EV_RECOVER, 1);
    expect_read(ADDR_IRQ_STATUS, 32'h1 << IRQ_LOST_BIT);
    write_ok(ADDR_IRQ_STATUS, 32'hF);
    inject_events(EV_CANCEL, 1);
    inject_events(EV_RECORD, 1);
    expect_read(ADDR_IRQ_STATUS, 32'h0);

    // enable strobes
    write_ok(ADDR_IRQ_ENABLE, 32'hF, 4'b1110);
    expect_read(ADDR_IRQ_ENABLE, 32'h0);
    write_ok(ADDR_IRQ_ENABLE, 32'h5, 4'b0001);
    expect_read(ADDR_IRQ_ENABLE, 32'h5);

    // several sources in one cycle
    @(negedge clk);
    inject_next = '0;
    inject_next[EV_DONE] = 1'b1;
    inject_next[EV_ERROR] = 1'b1;
    inject_next[EV_UNEXPECTED] = 1'b1;
    @(posedge clk);
    idle_cycles(2);
    expect_read(ADDR_IRQ_STATUS, 32'hD);
    if (irq !== 1'b1) fail("no irq for DONE and UNEXPECTED");
    write_ok(ADDR_IRQ_STATUS, 32'hF);
    write_ok(ADDR_IRQ_ENABLE, 32'h0);
  endtask

  // CTRL pulses, checked cycle by cycle by the model
  task automatic case_ctrl();
    int starts;
    exe_set(1'b0, 0, 20);
    for (int v = 0; v < 8; v++) begin
      for (int s = 0; s < 2; s++) begin
        logic [3:0] strb = s ? 4'b1110 : 4'b0001;
        starts = count_start_pulses;
        write_ok(ADDR_CTRL, 32'(v) | ($urandom & 32'hFFFF_FFF8), strb);
        idle_cycles(2);
        if (count_start_pulses != starts + ((strb[0] && v[0]) ? 1 : 0)) fail("START pulse count");
        expect_read(ADDR_CTRL, 32'h0);
        force_idle();
      end
    end
    // back-to-back CTRL writes give pulses in consecutive transfers
    write_ok(ADDR_CTRL, 32'h4);
    write_ok(ADDR_CTRL, 32'h4);
    write_ok(ADDR_CTRL, 32'h2);
    idle_cycles(2);
    if (count_abandon_pulses < 2) fail("ABANDON pulses missing");
  endtask

  // reset in the middle of transfers and an access in the first cycle after reset
  task automatic reset_during(bit write, logic [11:0] addr, logic [31:0] data, int phase);
    logic [31:0] rdata;
    bit err;
    bit crossed = 1'b0;
    fork
      apb_xfer(write, addr, data, 4'hF, rdata, err);
      begin
        // the setup phase starts at the edge after the request is queued
        @(negedge clk);
        @(posedge clk);
        repeat (phase) @(posedge clk);
        #(PERIOD * 0.3);
        // a late phase can find a program read already answered
        crossed = psel;
        rst_n   = 1'b0;
        count_resets++;
        #(PERIOD * 0.1);
        if (pready !== 1'b0) fail("pready high just after reset asserted");
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    if (err) fail($sformatf("transfer at %03h across reset refused", addr));
    if (!crossed) $display("reset at phase %0d came after the transfer at %03h", phase, addr);
    if (!write && crossed && addr == ADDR_PROG_DATA0 && rdata !== mem[0][31:0])
      fail($sformatf("PROG_DATA0 across reset read %h", rdata));
    if (!write && addr == ADDR_ID && rdata !== 32'h4D46_4253)
      fail($sformatf("ID across reset read %h", rdata));
  endtask

  // start a transfer so that its setup (phase 0) or access (phase 1) is the first cycle
  // after reset
  task automatic first_cycle(bit write, logic [11:0] addr, logic [31:0] data, int phase,
                             output logic [31:0] rdata, output bit err);
    @(negedge clk);
    rst_n = 1'b0;
    count_resets++;
    repeat (2) @(negedge clk);
    fork
      apb_xfer(write, addr, data, 4'hF, rdata, err);
      begin
        // release after the edge that raises psel (phase 0) or penable (phase 1)
        @(negedge clk);
        @(posedge clk);
        if (phase == 1) @(posedge clk);
        #(PERIOD / 2);
        rst_n = 1'b1;
      end
    join
  endtask

  task automatic case_reset_mid();
    logic [31:0] rdata;
    bit err;
    for (int phase = 0; phase < 2; phase++) begin
      reset_during(1'b1, ADDR_TIMEOUT, 32'h1234, phase);
      expect_read(ADDR_TIMEOUT, 32'h1234);
      expect_read(ADDR_START_PC, 32'h0);
      reset_during(1'b0, ADDR_ID, 32'h0, phase);
      write_ok(ADDR_PROG_ADDR, 32'h5);
      reset_during(1'b0, ADDR_PROG_DATA0, 32'h0, phase);
      expect_read(ADDR_PROG_ADDR, 32'h0);
      write_ok(ADDR_IRQ_ENABLE, 32'hF);
      inject_events(EV_DONE, 1);
      reset_during(1'b1, ADDR_CTRL, 32'h1, phase);
      expect_read(ADDR_IRQ_STATUS, 32'h0);
      expect_read(ADDR_IRQ_ENABLE, 32'h0);
      force_idle();
    end
    // inside the wait for the program memory
    for (int phase = 2; phase < 5; phase++) begin
      write_ok(ADDR_PROG_ADDR, 32'h9);
      reset_during(1'b0, ADDR_PROG_DATA0, 32'h0, phase);
      expect_read(ADDR_PROG_ADDR, 32'h0);
    end

    for (int phase = 0; phase < 2; phase++) begin
      first_cycle(1'b0, ADDR_ID, 32'h0, phase, rdata, err);
      if (err || rdata !== 32'h4D46_4253)
        fail($sformatf("first-cycle ID read %h err %b", rdata, err));
      first_cycle(1'b1, ADDR_RECOVER_PC, 32'h2AB, phase, rdata, err);
      if (err) fail("first-cycle write refused");
      expect_read(ADDR_RECOVER_PC, 32'h2AB);
      first_cycle(1'b0, ADDR_PROG_DATA0, 32'h0, phase, rdata, err);
      if (err || rdata !== mem[0][31:0]) fail($sformatf("first-cycle PROG_DATA0 read %h", rdata));
      first_cycle(1'b0, 12'h02C, 32'h0, phase, rdata, err);
      if (!err || rdata !== 32'h0) fail("first-cycle unmapped read not refused");
      first_cycle(1'b1, ADDR_CTRL, 32'h1, phase, rdata, err);
      if (err) fail("first-cycle CTRL write refused");
      force_idle();
    end
  endtask

  // random traffic against the model
  function automatic logic [11:0] random_word();
    int pick = $urandom % 100;
    if (pick < 8) return ADDR_CTRL;
    if (pick < 30) return 12'($urandom_range(ADDR_PROG_DATA2 >> 2, ADDR_PROG_ADDR >> 2) << 2);
    if (pick < 50) return 12'($urandom_range(ADDR_CNT_STREAM_STALL >> 2, 0) << 2);
    if (pick < 60) return ADDR_MASK_BASE + 12'($urandom_range(2 * MASK_WORDS - 1, 0) << 2);
    if (pick < 70) return ADDR_CAL_BASE + 12'($urandom_range(CAL_WORDS - 1, 0) << 2);
    if (pick < 75) return 12'($urandom_range(1023, 0) << 2);
    return 12'($urandom_range(ADDR_IRQ_ENABLE >> 2, ADDR_STATUS >> 2) << 2);
  endfunction

  task automatic case_random(int transfers);
    logic [31:0] rdata;
    bit err;
    x_auto = 1'b1;
    evt_percent = $urandom_range(10, 1);
    gap_percent = $urandom_range(60, 0);
    halt_permille = $urandom_range(40, 5);
    drain_percent = $urandom_range(40, 5);
    $display("events %0d%%, gaps %0d%%, halts %0d per mille, drain %0d%%", evt_percent,
             gap_percent, halt_permille, drain_percent);
    for (int n = 0; n < transfers; n++) begin
      logic [11:0] addr = random_word() | 12'($urandom_range(3, 0));
      bit write = $urandom % 2;
      logic [31:0] data = $urandom;
      logic [3:0] strb = ($urandom % 4 == 0) ? 4'($urandom) : 4'hF;
      if ((addr & 12'hFFC) == ADDR_CTRL) begin
        write = 1'b1;
        // mostly one request at a time
        case ($urandom % 8)
          0, 1, 2: data = 32'h1;
          3, 4: data = 32'h2;
          5: data = 32'h4;
          6: data = 32'h5;
          default: data = 32'($urandom % 8);
        endcase
      end
      if ($urandom % 1000 < 3) begin
        fork
          begin
            repeat ($urandom_range(3, 0)) @(posedge clk);
            #(PERIOD * 0.3);
            rst_n = 1'b0;
            count_resets++;
            @(posedge clk);
            repeat ($urandom_range(4, 1)) @(negedge clk);
            rst_n = 1'b1;
          end
        join_none
      end
      // a queued request follows the one before it with no idle cycle
      if ($urandom % 4 == 0) begin
        @(negedge clk);
        bfm_queue.push_back('{write, addr, data, strb});
        bfm_submitted++;
      end else begin
        apb_xfer(write, addr, data, strb, rdata, err);
      end
      if (n % 97 == 0) idle_cycles($urandom_range(40, 0));
    end
    wait (bfm_completed == bfm_submitted);
    x_auto = 1'b0;
    evt_percent = 0;
    gap_percent = 0;
    idle_cycles(10);
  endtask

  initial begin
    #(PERIOD * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: simulation ran past %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    int seed;
    string test;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "directed";
    void'($urandom(seed));
    for (int a = 0; a < PROG_DEPTH; a++) begin
      mem[a] = {$urandom, $urandom, $urandom};
      m_prog[a] = mem[a];
    end
    model_reset();
    collect_config_words();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    if (test == "reset_values") case_reset_values();
    else if (test == "rw_strobes") case_rw_strobes();
    else if (test == "unmapped") case_unmapped();
    else if (test == "refuse") case_refuse();
    else if (test == "program") case_program();
    else if (test == "counters") case_counters();
    else if (test == "irq") case_irq();
    else if (test == "ctrl") case_ctrl();
    else if (test == "reset_mid") case_reset_mid();
    else if (test == "random") case_random(20000);
    else begin
      case_reset_values();
      case_rw_strobes();
      case_unmapped();
      case_refuse();
      case_counters();
      case_irq();
      case_ctrl();
      case_reset_mid();
    end
    idle_cycles(5);

    $display(
        "%s seed %0d: %0d cycles, %0d transfers, %0d refused, %0d program reads, %0d program writes",
        test, seed, cyc, count_transfers, count_refused, count_program_reads, count_program_writes);
    $display("%0d resets, %0d counter writes met an increment, %0d interrupt clears met a set",
             count_resets, count_count_collisions, count_irq_collisions);
    $display("%0d START, %0d STOP, %0d ABANDON pulses", count_start_pulses, count_stop_pulses,
             count_abandon_pulses);
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
