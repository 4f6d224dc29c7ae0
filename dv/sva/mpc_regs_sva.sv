module mpc_regs_sva (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pready,
    pslverr,
    reg_flush,
    reg_trip_clear,
    reg_log_pop,
    reg_log_lost_clear,
    reg_commit_pending,
    reg_est_commit_req,
    reg_dec_commit_req,
    irq,
    reg_irq_status_q,
    reg_irq_enable_q
);

  // checks start one cycle after reset, because reset releases at a clock edge and the first
  // edge after it still finds every register at its reset value
  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_armed_q <= 1'b0;
    else sva_armed_q <= 1'b1;
  end

  `include "mpc_params.vh"
  `include "mpc_regmap.vh"

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic [APB_DATA_W-1:0] pwdata;
  input logic [APB_STRB_W-1:0] pstrb;
  input logic pready;
  input logic pslverr;
  input logic reg_flush;
  input logic reg_trip_clear;
  input logic reg_log_pop;
  input logic reg_log_lost_clear;
  input logic reg_commit_pending;
  input logic reg_est_commit_req;
  input logic reg_dec_commit_req;
  input logic irq;
  input logic [NUM_IRQ-1:0] reg_irq_status_q;
  input logic [NUM_IRQ-1:0] reg_irq_enable_q;

  wire apb_setup = psel && !penable;
  wire apb_wait = psel && penable && !pready;
  wire apb_done = psel && penable && pready;

  // apb protocol
  ap_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) penable |-> psel);

  ap_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $rose(penable) |-> $past(apb_setup));

  ap_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) apb_setup |=> psel && penable);

  ap_enable_falls :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) apb_done |=> !penable);

  ap_stable_control :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) apb_setup || apb_wait |=> $stable(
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

  // one-cycle requests
  ap_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) reg_flush |=> !reg_flush);

  ap_trip_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) reg_trip_clear |=> !reg_trip_clear);

  ap_log_pop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) reg_log_pop |=> !reg_log_pop);

  ap_lost_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) reg_log_lost_clear |=> !reg_log_lost_clear);

  ap_requests_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $onehot0(
      {reg_flush, reg_trip_clear, reg_log_pop, reg_log_lost_clear}
  ));

  ap_request_in_write :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_trip_clear || reg_log_pop || reg_log_lost_clear |-> apb_done && pwrite);

  ap_flush_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) reg_flush |-> $past(apb_done && pwrite));

  // commit
  wire commit_write = apb_done && pwrite && !pslverr && ((paddr & 12'hFFC) == ADDR_CTRL) &&
      pstrb[0] && pwdata[CTRL_COMMIT];

  ap_commit_request :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      commit_write && !reg_commit_pending |=> reg_est_commit_req && reg_dec_commit_req);

  ap_commit_needs_write :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      $rose(reg_commit_pending) |-> $past(commit_write));

  ap_done_when_pending_clears :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      $fell(reg_commit_pending) |-> reg_irq_status_q[IRQ_COMMIT_DONE]);

  ap_done_only_when_pending_clears :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      $rose(reg_irq_status_q[IRQ_COMMIT_DONE]) |-> $fell(reg_commit_pending));

  // a shadow write while a commit is pending is refused; pending is sampled in the setup cycle
  wire [11:0] word_addr = paddr & 12'hFFC;
  wire shadow_addr = (word_addr >= 12'h030 && word_addr <= 12'h03C) ||
      (word_addr >= 12'h100 && word_addr < 12'h300 && word_addr[6:0] <= 7'h2C) ||
      (word_addr >= 12'h400 && word_addr < 12'h800);

  ap_shadow_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      apb_done && pwrite && shadow_addr |-> pslverr == $past(reg_commit_pending));

  // interrupt
  ap_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      irq == |(reg_irq_status_q & reg_irq_enable_q));

endmodule

bind mpc_regs mpc_regs_sva u_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pready            (pready),
    .pslverr           (pslverr),
    .reg_flush         (reg_flush),
    .reg_trip_clear    (reg_trip_clear),
    .reg_log_pop       (reg_log_pop),
    .reg_log_lost_clear(reg_log_lost_clear),
    .reg_commit_pending(reg_commit_pending),
    .reg_est_commit_req(reg_est_commit_req),
    .reg_dec_commit_req(reg_dec_commit_req),
    .irq               (irq),
    .reg_irq_status_q  (reg_irq_status_q),
    .reg_irq_enable_q  (reg_irq_enable_q)
);
