module mpc_fbs_regs (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    reg_start_req,
    reg_stop_req,
    reg_abandon_req,
    reg_start_pc,
    reg_recover_pc,
    reg_timeout,
    reg_mask,
    reg_pattern,
    reg_cal,
    reg_prog_valid,
    reg_prog_write,
    reg_prog_addr,
    reg_prog_wdata,
    fet_prog_rdata,
    fet_prog_rvalid,
    exe_idle,
    exe_running,
    exe_waiting,
    exe_error_flag,
    exe_done_flag,
    exe_start_pending,
    exe_pending_count,
    exe_done_pulse,
    exe_error_pulse,
    exe_error_pc,
    exe_error_cause,
    exe_recover_pulse,
    exe_shot_pulse,
    exe_branch_wait,
    exe_stream_stall,
    trk_rec_valid,
    trk_rec_lost,
    trk_rec_cancelled,
    trk_unexpected
);

  `include "mpc_fbs_params.vh"
  `include "mpc_fbs_regmap.vh"

  localparam MASK_TABLE_W = NUM_MASKS * NUM_SLOTS;
  localparam CAL_TABLE_W = NUM_QUBITS * CAL_W;

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  input wire [2:0] pprot;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  output wire reg_start_req;
  output wire reg_stop_req;
  output wire reg_abandon_req;
  output wire [PROG_ADDR_W-1:0] reg_start_pc;
  output wire [PROG_ADDR_W-1:0] reg_recover_pc;
  output wire [TIMEOUT_W-1:0] reg_timeout;
  output wire [MASK_TABLE_W-1:0] reg_mask;
  output wire [MASK_TABLE_W-1:0] reg_pattern;
  output wire [CAL_TABLE_W-1:0] reg_cal;
  output wire reg_prog_valid;
  output wire reg_prog_write;
  output wire [PROG_ADDR_W-1:0] reg_prog_addr;
  output wire [WORD_W-1:0] reg_prog_wdata;
  input wire [WORD_W-1:0] fet_prog_rdata;
  input wire fet_prog_rvalid;
  input wire exe_idle;
  input wire exe_running;
  input wire exe_waiting;
  input wire exe_error_flag;
  input wire exe_done_flag;
  input wire exe_start_pending;
  input wire [PENDING_CNT_W-1:0] exe_pending_count;
  input wire exe_done_pulse;
  input wire exe_error_pulse;
  input wire [PC_W-1:0] exe_error_pc;
  input wire [ERR_CAUSE_W-1:0] exe_error_cause;
  input wire exe_recover_pulse;
  input wire exe_shot_pulse;
  input wire exe_branch_wait;
  input wire exe_stream_stall;
  input wire trk_rec_valid;
  input wire trk_rec_lost;
  input wire trk_rec_cancelled;
  input wire trk_unexpected;

  localparam NUM_COUNTERS = 7;
  localparam COUNTER_IDX_W = 3;
  localparam MASK_WORDS = MASK_TABLE_W / APB_DATA_W;
  localparam MASK_IDX_W = 4;
  localparam CAL_WORDS = CAL_TABLE_W / APB_DATA_W;
  localparam CAL_IDX_W = 6;
  localparam [APB_ADDR_W-1:0] WORD_MASK = {{(APB_ADDR_W - 2) {1'b1}}, 2'b00};
  localparam [APB_ADDR_W-1:0] ADDR_MASK_END = ADDR_MASK_BASE + MASK_WORDS * 4;
  localparam [APB_ADDR_W-1:0] ADDR_PATTERN_END = ADDR_PATTERN_BASE + MASK_WORDS * 4;
  localparam [APB_ADDR_W-1:0] ADDR_CAL_END = ADDR_CAL_BASE + CAL_WORDS * 4;

  // apb phases
  reg reg_ready_q;
  reg reg_wait_q;
  reg [APB_ADDR_W-1:0] reg_addr_q;
  reg reg_write_q;
  reg reg_error_q;
  reg [APB_DATA_W-1:0] reg_rdata_q;

  // setup-phase capture repeats while pready is low out of reset, so a transfer started in
  // reset completes; a program read holds pready low on its own and is not captured again
  wire reg_capture = psel & (~penable | (~reg_ready_q & ~reg_wait_q));
  wire reg_access = psel & penable & reg_ready_q;

  // control and status
  reg reg_start_req_q;
  reg reg_stop_req_q;
  reg reg_abandon_req_q;
  reg [IRQ_W-1:0] reg_irq_status_q;
  reg [IRQ_W-1:0] reg_irq_enable_q;
  reg reg_irq_q;
  reg [NUM_COUNTERS*APB_DATA_W-1:0] reg_count_q;

  // configuration
  reg [PROG_ADDR_W-1:0] reg_start_pc_q;
  reg [PROG_ADDR_W-1:0] reg_recover_pc_q;
  reg [TIMEOUT_W-1:0] reg_timeout_q;
  reg [MASK_TABLE_W-1:0] reg_mask_q;
  reg [MASK_TABLE_W-1:0] reg_pattern_q;
  reg [CAL_TABLE_W-1:0] reg_cal_q;

  // program window and port
  reg [PROG_ADDR_W-1:0] reg_window_addr_q;
  reg [APB_DATA_W-1:0] reg_prog_data0_q;
  reg [APB_DATA_W-1:0] reg_prog_data1_q;
  reg reg_prog_data2_q;
  reg reg_prog_valid_q;
  reg reg_prog_write_q;
  reg [PROG_ADDR_W-1:0] reg_prog_addr_q;

  // pprot is ignored
  wire reg_unused_prot = ^pprot;

  // exec takes a START in the request's cycle and leaves idle one cycle later, so a setup phase
  // in the request's cycle is refused as well; its write would land while the sequencer runs
  wire reg_start_taken = reg_start_req_q & ~reg_stop_req_q & exe_idle;
  wire reg_idle = exe_idle & ~exe_start_pending & ~reg_start_taken;

  // read address decode
  wire [APB_ADDR_W-1:0] reg_rd_addr = paddr & WORD_MASK;
  wire reg_rd_in_mask = (reg_rd_addr >= ADDR_MASK_BASE) && (reg_rd_addr < ADDR_MASK_END);
  wire reg_rd_in_pattern = (reg_rd_addr >= ADDR_PATTERN_BASE) && (reg_rd_addr < ADDR_PATTERN_END);
  wire reg_rd_in_cal = (reg_rd_addr >= ADDR_CAL_BASE) && (reg_rd_addr < ADDR_CAL_END);
  wire [MASK_IDX_W-1:0] reg_rd_mask_idx = reg_rd_addr[2+:MASK_IDX_W];
  wire [CAL_IDX_W-1:0] reg_rd_cal_idx = reg_rd_addr[2+:CAL_IDX_W];

  // read mux
  reg [APB_DATA_W-1:0] reg_rd_data;
  reg reg_rd_hit;
  reg reg_rd_config;
  reg reg_rd_window;

  always @(*) begin
    reg_rd_data = {APB_DATA_W{1'b0}};
    reg_rd_hit = 1'b1;
    reg_rd_config = 1'b0;
    reg_rd_window = 1'b0;
    if (reg_rd_in_mask) begin
      reg_rd_config = 1'b1;
      reg_rd_data   = reg_mask_q[reg_rd_mask_idx*APB_DATA_W+:APB_DATA_W];
    end else if (reg_rd_in_pattern) begin
      reg_rd_config = 1'b1;
      reg_rd_data   = reg_pattern_q[reg_rd_mask_idx*APB_DATA_W+:APB_DATA_W];
    end else if (reg_rd_in_cal) begin
      reg_rd_config = 1'b1;
      reg_rd_data   = reg_cal_q[reg_rd_cal_idx*APB_DATA_W+:APB_DATA_W];
    end else begin
      case (reg_rd_addr)
        ADDR_ID: reg_rd_data = ID_VALUE;
        ADDR_VERSION: reg_rd_data = VERSION_VALUE;
        ADDR_CTRL: reg_rd_data = {APB_DATA_W{1'b0}};
        ADDR_STATUS: begin
          reg_rd_data[STATUS_IDLE_BIT] = exe_idle;
          reg_rd_data[STATUS_RUNNING_BIT] = exe_running;
          reg_rd_data[STATUS_WAITING_BIT] = exe_waiting;
          reg_rd_data[STATUS_ERROR_BIT] = exe_error_flag;
          reg_rd_data[STATUS_DONE_BIT] = exe_done_flag;
          reg_rd_data[STATUS_START_PENDING_BIT] = exe_start_pending;
          reg_rd_data[STATUS_PENDING_LSB+:PENDING_CNT_W] = exe_pending_count;
        end
        ADDR_START_PC: begin
          reg_rd_config = 1'b1;
          reg_rd_data[PROG_ADDR_W-1:0] = reg_start_pc_q;
        end
        ADDR_RECOVER_PC: begin
          reg_rd_config = 1'b1;
          reg_rd_data[PROG_ADDR_W-1:0] = reg_recover_pc_q;
        end
        ADDR_TIMEOUT: begin
          reg_rd_config = 1'b1;
          reg_rd_data[TIMEOUT_W-1:0] = reg_timeout_q;
        end
        ADDR_IRQ_STATUS: reg_rd_data[IRQ_W-1:0] = reg_irq_status_q;
        ADDR_IRQ_ENABLE: reg_rd_data[IRQ_W-1:0] = reg_irq_enable_q;
        ADDR_ERROR_PC: reg_rd_data[PC_W-1:0] = exe_error_pc;
        ADDR_ERROR_CAUSE: reg_rd_data[ERR_CAUSE_W-1:0] = exe_error_cause;
        ADDR_PROG_ADDR: begin
          reg_rd_config = 1'b1;
          reg_rd_data[PROG_ADDR_W-1:0] = reg_window_addr_q;
        end
        // the program read loads reg_rdata_q when the memory answers
        ADDR_PROG_DATA0: begin
          reg_rd_config = 1'b1;
          reg_rd_window = 1'b1;
        end
        ADDR_PROG_DATA1: begin
          reg_rd_config = 1'b1;
          reg_rd_window = 1'b1;
          reg_rd_data   = reg_prog_data1_q;
        end
        ADDR_PROG_DATA2: begin
          reg_rd_config  = 1'b1;
          reg_rd_window  = 1'b1;
          reg_rd_data[0] = reg_prog_data2_q;
        end
        ADDR_CNT_SHOTS: reg_rd_data = reg_count_q[0*APB_DATA_W+:APB_DATA_W];
        ADDR_CNT_RECORDS: reg_rd_data = reg_count_q[1*APB_DATA_W+:APB_DATA_W];
        ADDR_CNT_LOST: reg_rd_data = reg_count_q[2*APB_DATA_W+:APB_DATA_W];
        ADDR_CNT_CANCELLED: reg_rd_data = reg_count_q[3*APB_DATA_W+:APB_DATA_W];
        ADDR_CNT_UNEXPECTED: reg_rd_data = reg_count_q[4*APB_DATA_W+:APB_DATA_W];
        ADDR_CNT_BRANCH_WAIT: reg_rd_data = reg_count_q[5*APB_DATA_W+:APB_DATA_W];
        ADDR_CNT_STREAM_STALL: reg_rd_data = reg_count_q[6*APB_DATA_W+:APB_DATA_W];
        default: reg_rd_hit = 1'b0;
      endcase
    end
  end

  // refusal and program read, decided in the setup phase
  wire reg_rd_refused = reg_rd_window | (pwrite & reg_rd_config);
  wire reg_rd_error = ~reg_rd_hit | (~reg_idle & reg_rd_refused);
  wire reg_prog_read = reg_capture & ~pwrite & ~reg_rd_error & (reg_rd_addr == ADDR_PROG_DATA0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ready_q <= 1'b0;
      reg_wait_q  <= 1'b0;
      reg_addr_q  <= {APB_ADDR_W{1'b0}};
      reg_write_q <= 1'b0;
      reg_error_q <= 1'b0;
      reg_rdata_q <= {APB_DATA_W{1'b0}};
    end else begin
      reg_error_q <= reg_capture & reg_rd_error;
      if (reg_capture) begin
        reg_addr_q  <= reg_rd_addr;
        reg_write_q <= pwrite;
        reg_rdata_q <= reg_rd_error ? {APB_DATA_W{1'b0}} : reg_rd_data;
      end
      if (reg_wait_q) begin
        if (fet_prog_rvalid) begin
          reg_ready_q <= 1'b1;
          reg_wait_q  <= 1'b0;
          reg_rdata_q <= fet_prog_rdata[APB_DATA_W-1:0];
        end
      end else if (reg_prog_read) begin
        reg_ready_q <= 1'b0;
        reg_wait_q  <= 1'b1;
      end else begin
        reg_ready_q <= 1'b1;
      end
    end
  end

  // write decode, in the access phase
  wire reg_wr = reg_access & reg_write_q & ~reg_error_q;
  wire reg_rd = reg_access & ~reg_write_q & ~reg_error_q;
  wire [APB_DATA_W-1:0] reg_wr_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [APB_DATA_W-1:0] reg_wr_bits = pwdata & reg_wr_mask;
  wire [APB_DATA_W-1:0] reg_wr_keep = ~reg_wr_mask;

  wire reg_wr_in_mask = (reg_addr_q >= ADDR_MASK_BASE) && (reg_addr_q < ADDR_MASK_END);
  wire reg_wr_in_pattern = (reg_addr_q >= ADDR_PATTERN_BASE) && (reg_addr_q < ADDR_PATTERN_END);
  wire reg_wr_in_cal = (reg_addr_q >= ADDR_CAL_BASE) && (reg_addr_q < ADDR_CAL_END);
  wire [MASK_IDX_W-1:0] reg_wr_mask_idx = reg_addr_q[2+:MASK_IDX_W];
  wire [CAL_IDX_W-1:0] reg_wr_cal_idx = reg_addr_q[2+:CAL_IDX_W];
  wire [MASK_WORDS-1:0] reg_wr_mask_sel =
      {{(MASK_WORDS - 1) {1'b0}}, reg_wr & reg_wr_in_mask} << reg_wr_mask_idx;
  wire [MASK_WORDS-1:0] reg_wr_pattern_sel =
      {{(MASK_WORDS - 1) {1'b0}}, reg_wr & reg_wr_in_pattern} << reg_wr_mask_idx;
  wire [CAL_WORDS-1:0] reg_wr_cal_sel =
      {{(CAL_WORDS - 1) {1'b0}}, reg_wr & reg_wr_in_cal} << reg_wr_cal_idx;

  wire reg_wr_in_count = (reg_addr_q >= ADDR_CNT_SHOTS) && (reg_addr_q <= ADDR_CNT_STREAM_STALL);
  wire [COUNTER_IDX_W-1:0] reg_wr_count_idx =
      reg_addr_q[2+:COUNTER_IDX_W] - ADDR_CNT_SHOTS[2+:COUNTER_IDX_W];
  wire [NUM_COUNTERS-1:0] reg_wr_count_sel =
      {{(NUM_COUNTERS - 1) {1'b0}}, reg_wr & reg_wr_in_count} << reg_wr_count_idx;

  wire reg_wr_ctrl = reg_wr & (reg_addr_q == ADDR_CTRL) & pstrb[0];
  wire reg_wr_start_pc = reg_wr & (reg_addr_q == ADDR_START_PC);
  wire reg_wr_recover_pc = reg_wr & (reg_addr_q == ADDR_RECOVER_PC);
  wire reg_wr_timeout = reg_wr & (reg_addr_q == ADDR_TIMEOUT);
  wire reg_wr_irq_status = reg_wr & (reg_addr_q == ADDR_IRQ_STATUS);
  wire reg_wr_irq_enable = reg_wr & (reg_addr_q == ADDR_IRQ_ENABLE);
  wire reg_wr_window_addr = reg_wr & (reg_addr_q == ADDR_PROG_ADDR);
  wire reg_wr_prog_data0 = reg_wr & (reg_addr_q == ADDR_PROG_DATA0);
  wire reg_wr_prog_data1 = reg_wr & (reg_addr_q == ADDR_PROG_DATA1);
  wire reg_wr_prog_data2 = reg_wr & (reg_addr_q == ADDR_PROG_DATA2);
  wire reg_rd_prog_data2 = reg_rd & (reg_addr_q == ADDR_PROG_DATA2);

  // control requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_start_req_q <= 1'b0;
      reg_stop_req_q <= 1'b0;
      reg_abandon_req_q <= 1'b0;
    end else begin
      reg_start_req_q <= reg_wr_ctrl & pwdata[CTRL_START_BIT];
      reg_stop_req_q <= reg_wr_ctrl & pwdata[CTRL_STOP_BIT];
      reg_abandon_req_q <= reg_wr_ctrl & pwdata[CTRL_ABANDON_BIT];
    end
  end

  // interrupts
  wire reg_lost_evt = trk_rec_valid & trk_rec_lost & ~trk_rec_cancelled;
  wire reg_cancelled_evt = trk_rec_valid & trk_rec_cancelled;

  wire [IRQ_W-1:0] reg_irq_set;
  assign reg_irq_set[IRQ_DONE_BIT] = exe_done_pulse;
  assign reg_irq_set[IRQ_LOST_BIT] = reg_lost_evt | exe_recover_pulse;
  assign reg_irq_set[IRQ_UNEXPECTED_BIT] = trk_unexpected;
  assign reg_irq_set[IRQ_ERROR_BIT] = exe_error_pulse;

  wire [IRQ_W-1:0] reg_irq_clear = reg_wr_irq_status ? reg_wr_bits[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] reg_irq_status_d = (reg_irq_status_q & ~reg_irq_clear) | reg_irq_set;
  wire [IRQ_W-1:0] reg_irq_enable_d = reg_wr_irq_enable ?
      (reg_irq_enable_q & reg_wr_keep[IRQ_W-1:0]) | reg_wr_bits[IRQ_W-1:0] : reg_irq_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_irq_status_q <= {IRQ_W{1'b0}};
      reg_irq_enable_q <= {IRQ_W{1'b0}};
      reg_irq_q <= 1'b0;
    end else begin
      reg_irq_status_q <= reg_irq_status_d;
      reg_irq_enable_q <= reg_irq_enable_d;
      reg_irq_q <= |(reg_irq_status_d & reg_irq_enable_d);
    end
  end

  // run configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_start_pc_q <= {PROG_ADDR_W{1'b0}};
      reg_recover_pc_q <= {PROG_ADDR_W{1'b0}};
      reg_timeout_q <= {TIMEOUT_W{1'b0}};
    end else begin
      if (reg_wr_start_pc) begin
        reg_start_pc_q <= (reg_start_pc_q & reg_wr_keep[PROG_ADDR_W-1:0]) | reg_wr_bits[PROG_ADDR_W-1:0];
      end
      if (reg_wr_recover_pc) begin
        reg_recover_pc_q <= (reg_recover_pc_q & reg_wr_keep[PROG_ADDR_W-1:0]) | reg_wr_bits[PROG_ADDR_W-1:0];
      end
      if (reg_wr_timeout) begin
        reg_timeout_q <= (reg_timeout_q & reg_wr_keep[TIMEOUT_W-1:0]) | reg_wr_bits[TIMEOUT_W-1:0];
      end
    end
  end

  // masks, patterns and calibration, one 32-bit word each
  genvar word;
  generate
    for (word = 0; word < MASK_WORDS; word = word + 1) begin : g_mask_word
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_mask_q[word*APB_DATA_W+:APB_DATA_W] <= {APB_DATA_W{1'b0}};
          reg_pattern_q[word*APB_DATA_W+:APB_DATA_W] <= {APB_DATA_W{1'b0}};
        end else begin
          if (reg_wr_mask_sel[word]) begin
            reg_mask_q[word*APB_DATA_W+:APB_DATA_W] <=
                (reg_mask_q[word*APB_DATA_W+:APB_DATA_W] & reg_wr_keep) | reg_wr_bits;
          end
          if (reg_wr_pattern_sel[word]) begin
            reg_pattern_q[word*APB_DATA_W+:APB_DATA_W] <=
                (reg_pattern_q[word*APB_DATA_W+:APB_DATA_W] & reg_wr_keep) | reg_wr_bits;
          end
        end
      end
    end

    for (word = 0; word < CAL_WORDS; word = word + 1) begin : g_cal_word
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_cal_q[word*APB_DATA_W+:APB_DATA_W] <= {APB_DATA_W{1'b0}};
        end else if (reg_wr_cal_sel[word]) begin
          reg_cal_q[word*APB_DATA_W+:APB_DATA_W] <=
              (reg_cal_q[word*APB_DATA_W+:APB_DATA_W] & reg_wr_keep) | reg_wr_bits;
        end
      end
    end
  endgenerate

  // program window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_window_addr_q <= {PROG_ADDR_W{1'b0}};
      reg_prog_data0_q  <= {APB_DATA_W{1'b0}};
      reg_prog_data1_q  <= {APB_DATA_W{1'b0}};
      reg_prog_data2_q  <= 1'b0;
      reg_prog_valid_q  <= 1'b0;
      reg_prog_write_q  <= 1'b0;
      reg_prog_addr_q   <= {PROG_ADDR_W{1'b0}};
    end else begin
      reg_prog_valid_q <= reg_prog_read | reg_wr_prog_data2;
      reg_prog_write_q <= reg_wr_prog_data2;
      if (reg_prog_read | reg_wr_prog_data2) begin
        reg_prog_addr_q <= reg_window_addr_q;
      end

      if (reg_wr_window_addr) begin
        reg_window_addr_q <= (reg_window_addr_q & reg_wr_keep[PROG_ADDR_W-1:0]) | reg_wr_bits[PROG_ADDR_W-1:0];
      end else if (reg_wr_prog_data2 | reg_rd_prog_data2) begin
        reg_window_addr_q <= reg_window_addr_q + 1'b1;
      end

      if (reg_wait_q & fet_prog_rvalid) begin
        reg_prog_data0_q <= fet_prog_rdata[APB_DATA_W-1:0];
        reg_prog_data1_q <= fet_prog_rdata[PAYLOAD_W-1:APB_DATA_W];
        reg_prog_data2_q <= fet_prog_rdata[WORD_LAST_BIT];
      end else begin
        if (reg_wr_prog_data0) begin
          reg_prog_data0_q <= (reg_prog_data0_q & reg_wr_keep) | reg_wr_bits;
        end
        if (reg_wr_prog_data1) begin
          reg_prog_data1_q <= (reg_prog_data1_q & reg_wr_keep) | reg_wr_bits;
        end
        if (reg_wr_prog_data2 & pstrb[0]) begin
          reg_prog_data2_q <= pwdata[0];
        end
      end
    end
  end

  // event counters, a write clears and a same-cycle event then counts
  wire [NUM_COUNTERS-1:0] reg_count_evt = {
    exe_stream_stall,
    exe_branch_wait,
    trk_unexpected,
    reg_cancelled_evt,
    reg_lost_evt,
    trk_rec_valid,
    exe_shot_pulse
  };

  genvar counter;
  generate
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin : g_counter
      // the write select arrives late with penable, so it only picks between finished values
      wire [APB_DATA_W-1:0] count_now = reg_count_q[counter*APB_DATA_W+:APB_DATA_W];
      wire count_inc = reg_count_evt[counter] & ~&count_now;
      wire [APB_DATA_W-1:0] count_held = count_now + {{(APB_DATA_W - 1) {1'b0}}, count_inc};
      wire [APB_DATA_W-1:0] count_cleared = {{(APB_DATA_W - 1) {1'b0}}, reg_count_evt[counter]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_count_q[counter*APB_DATA_W+:APB_DATA_W] <= {APB_DATA_W{1'b0}};
        end else begin
          reg_count_q[counter*APB_DATA_W+:APB_DATA_W] <= reg_wr_count_sel[counter] ?
              count_cleared : count_held;
        end
      end
    end
  endgenerate

  // outputs
  assign prdata = reg_rdata_q;
  assign pready = reg_ready_q;
  assign pslverr = reg_error_q;
  assign irq = reg_irq_q;
  assign reg_start_req = reg_start_req_q;
  assign reg_stop_req = reg_stop_req_q;
  assign reg_abandon_req = reg_abandon_req_q;
  assign reg_start_pc = reg_start_pc_q;
  assign reg_recover_pc = reg_recover_pc_q;
  assign reg_timeout = reg_timeout_q;
  assign reg_mask = reg_mask_q;
  assign reg_pattern = reg_pattern_q;
  assign reg_cal = reg_cal_q;
  assign reg_prog_valid = reg_prog_valid_q;
  assign reg_prog_write = reg_prog_write_q;
  assign reg_prog_addr = reg_prog_addr_q;
  assign reg_prog_wdata = {reg_prog_data2_q, reg_prog_data1_q, reg_prog_data0_q};

endmodule
