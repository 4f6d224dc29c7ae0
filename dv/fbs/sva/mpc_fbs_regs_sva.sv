module mpc_fbs_regs_sva (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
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
    fet_prog_rdata,
    fet_prog_rvalid,
    exe_idle,
    exe_done_pulse,
    exe_error_pulse,
    exe_recover_pulse,
    trk_rec_valid,
    trk_rec_lost,
    trk_rec_cancelled,
    trk_unexpected,
    reg_irq_status_q,
    reg_irq_enable_q,
    reg_count_q
);

  `include "mpc_fbs_params.vh"
  `include "mpc_fbs_regmap.vh"

  localparam int NUM_COUNTERS = 7;
  localparam int MAX_WAIT_STATES = 4;

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic [APB_DATA_W-1:0] pwdata;
  input logic [APB_STRB_W-1:0] pstrb;
  input logic [APB_DATA_W-1:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic irq;
  input logic reg_start_req;
  input logic reg_stop_req;
  input logic reg_abandon_req;
  input logic [PROG_ADDR_W-1:0] reg_start_pc;
  input logic [PROG_ADDR_W-1:0] reg_recover_pc;
  input logic [TIMEOUT_W-1:0] reg_timeout;
  input logic [NUM_MASKS*NUM_SLOTS-1:0] reg_mask;
  input logic [NUM_MASKS*NUM_SLOTS-1:0] reg_pattern;
  input logic [NUM_QUBITS*CAL_W-1:0] reg_cal;
  input logic reg_prog_valid;
  input logic reg_prog_write;
  input logic [WORD_W-1:0] fet_prog_rdata;
  input logic fet_prog_rvalid;
  input logic exe_idle;
  input logic exe_done_pulse;
  input logic exe_error_pulse;
  input logic exe_recover_pulse;
  input logic trk_rec_valid;
  input logic trk_rec_lost;
  input logic trk_rec_cancelled;
  input logic trk_unexpected;
  input logic [IRQ_W-1:0] reg_irq_status_q;
  input logic [IRQ_W-1:0] reg_irq_enable_q;
  input logic [NUM_COUNTERS*APB_DATA_W-1:0] reg_count_q;

  // checks start at the second edge after reset, because the first edge samples a transfer
  // that may have begun inside reset; disable iff reads the current value, hence two stages
  logic sva_released_q;
  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_released_q <= 1'b0;
      sva_armed_q <= 1'b0;
    end else begin
      sva_released_q <= 1'b1;
      sva_armed_q <= sva_released_q;
    end
  end

  wire apb_setup = psel && !penable;
  wire apb_wait = psel && penable && !pready;
  wire apb_done = psel && penable && pready;
  wire [APB_ADDR_W-1:0] word_addr = paddr & 12'hFFC;
  wire good_write = apb_done && pwrite && !pslverr;
  wire ctrl_write = good_write && (word_addr == ADDR_CTRL) && pstrb[0];

  // apb protocol
  ap_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) penable |-> psel);

  ap_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $rose(
      penable
  ) |-> $past(
      apb_setup
  ));

  ap_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      apb_setup |=> psel && penable);

  ap_enable_falls :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) apb_done |=> !penable);

  ap_stable_control :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      apb_setup || apb_wait |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ));

  ap_stable_write_data :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      (apb_setup || apb_wait) && pwrite |=> $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // ready and error
  // a register that powers up inside reset sees the reset only at the first clock edge in
  // simulation, so the check starts after that edge
  logic first_edge_seen_q = 1'b0;
  always_ff @(posedge clk) first_edge_seen_q <= 1'b1;

  ap_not_ready_in_reset :
  assert property (@(posedge clk) first_edge_seen_q && !rst_n |-> !pready && !irq);

  ap_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) pslverr |-> apb_done);

  ap_wait_only_program_read :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      apb_wait |-> !pwrite && word_addr == ADDR_PROG_DATA0);

  logic [3:0] wait_states_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_states_q <= '0;
    else if (apb_wait && sva_armed_q) wait_states_q <= wait_states_q + 1'b1;
    else wait_states_q <= '0;
  end

  ap_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      apb_wait |-> wait_states_q < MAX_WAIT_STATES);

  // one-cycle requests after a CTRL write
  ap_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_start_req |=> !reg_start_req);

  ap_stop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_stop_req |=> !reg_stop_req);

  ap_abandon_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_abandon_req |=> !reg_abandon_req);

  ap_requests_follow_write :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      ctrl_write |=> reg_start_req == $past(
      pwdata[CTRL_START_BIT]
  ) && reg_stop_req == $past(
      pwdata[CTRL_STOP_BIT]
  ) && reg_abandon_req == $past(
      pwdata[CTRL_ABANDON_BIT]
  ));

  ap_requests_need_write :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_start_req || reg_stop_req || reg_abandon_req |-> $past(
      ctrl_write
  ));

  // exec leaves idle in the cycle after the START it takes, which is what keeps configuration
  // closed behind the request
  ap_start_leaves_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_start_req && !reg_stop_req && exe_idle |=> !exe_idle);

  // configuration changes only while idle
  wire [NUM_MASKS*NUM_SLOTS*2+NUM_QUBITS*CAL_W+2*PROG_ADDR_W+TIMEOUT_W-1:0] config_bits = {
    reg_start_pc, reg_recover_pc, reg_timeout, reg_mask, reg_pattern, reg_cal
  };

  ap_config_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !$stable(
      config_bits
  ) |-> $past(
      exe_idle
  ));

  // program port, one access per pulse
  logic read_outstanding_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_outstanding_q <= 1'b0;
    else if (fet_prog_rvalid) read_outstanding_q <= 1'b0;
    else if (reg_prog_valid && !reg_prog_write) read_outstanding_q <= 1'b1;
  end

  ap_program_port_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) reg_prog_valid |-> exe_idle);

  ap_one_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      read_outstanding_q |-> !reg_prog_valid);

  ap_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_prog_valid && !reg_prog_write |=> ##[0:2] fet_prog_rvalid);

  ap_answer_needs_read :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      fet_prog_rvalid |-> read_outstanding_q);

  ap_read_needs_transfer :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_prog_valid && !reg_prog_write |-> $past(
      psel && !pwrite && word_addr == ADDR_PROG_DATA0
  ));

  ap_read_returns_word :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      fet_prog_rvalid |=> apb_done && prdata == $past(
      fet_prog_rdata[APB_DATA_W-1:0]
  ));

  ap_write_per_data2 :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      good_write && word_addr == ADDR_PROG_DATA2 |=> reg_prog_valid && reg_prog_write);

  ap_write_needs_data2 :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_prog_valid && reg_prog_write |-> $past(
      good_write && word_addr == ADDR_PROG_DATA2
  ));

  // interrupts, a hardware set wins over a clear
  ap_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      irq == |(reg_irq_status_q & reg_irq_enable_q));

  ap_done_sets :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_done_pulse |=> reg_irq_status_q[IRQ_DONE_BIT]);

  ap_lost_sets :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_recover_pulse || (trk_rec_valid && trk_rec_lost && !trk_rec_cancelled) |=>
      reg_irq_status_q[IRQ_LOST_BIT]);

  ap_unexpected_sets :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      trk_unexpected |=> reg_irq_status_q[IRQ_UNEXPECTED_BIT]);

  ap_error_sets :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      exe_error_pulse |=> reg_irq_status_q[IRQ_ERROR_BIT]);

  // counters step by one and saturate unless a write clears them; the previous values are
  // kept in registers here rather than taken with $past inside the generate loop
  logic [NUM_COUNTERS*APB_DATA_W-1:0] count_prev_q;
  logic [NUM_COUNTERS-1:0] cleared_prev_q;
  logic [NUM_COUNTERS-1:0] count_cleared;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_prev_q   <= '0;
      cleared_prev_q <= '1;
    end else begin
      count_prev_q   <= reg_count_q;
      cleared_prev_q <= count_cleared;
    end
  end

  genvar counter;
  generate
    for (counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
      wire [APB_DATA_W-1:0] count = reg_count_q[counter*APB_DATA_W+:APB_DATA_W];
      wire [APB_DATA_W-1:0] count_prev = count_prev_q[counter*APB_DATA_W+:APB_DATA_W];
      assign count_cleared[counter] = good_write && word_addr == ADDR_CNT_SHOTS + 4 * counter;

      ap_count_step :
      assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
          !cleared_prev_q[counter] |-> count == count_prev || count == count_prev + 1);

      ap_count_saturates :
      assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
          !cleared_prev_q[counter] && &count_prev |-> &count);

      ap_count_cleared :
      assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
          cleared_prev_q[counter] |-> count <= 1);
    end
  endgenerate

endmodule

bind mpc_fbs_regs mpc_fbs_regs_sva u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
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
    .fet_prog_rdata   (fet_prog_rdata),
    .fet_prog_rvalid  (fet_prog_rvalid),
    .exe_idle         (exe_idle),
    .exe_done_pulse   (exe_done_pulse),
    .exe_error_pulse  (exe_error_pulse),
    .exe_recover_pulse(exe_recover_pulse),
    .trk_rec_valid    (trk_rec_valid),
    .trk_rec_lost     (trk_rec_lost),
    .trk_rec_cancelled(trk_rec_cancelled),
    .trk_unexpected   (trk_unexpected),
    .reg_irq_status_q (reg_irq_status_q),
    .reg_irq_enable_q (reg_irq_enable_q),
    .reg_count_q      (reg_count_q)
);
