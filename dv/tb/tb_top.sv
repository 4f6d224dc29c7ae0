`timescale 1ns/1ps

module tb_top;

  import mpc_ref_pkg::*;

  localparam real HALF_PERIOD = 1.111;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;

  wire         psel;
  wire         penable;
  wire         pwrite;
  wire  [11:0] paddr;
  wire  [31:0] pwdata;
  wire  [ 3:0] pstrb;
  wire  [ 2:0] pprot;
  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         s_axis_tvalid;
  wire         s_axis_tready;
  wire  [63:0] s_axis_tdata;
  wire         s_axis_tlast;
  wire  [ 3:0] gen_issue_valid;
  wire  [23:0] gen_issue_channel;
  wire  [31:0] gen_issue_wave;
  wire  [63:0] gen_issue_amp;
  wire  [63:0] gen_issue_dur;
  wire  [63:0] gen_power_en;
  wire  [63:0] gen_drive_en;
  wire         therm_valid;
  wire  [ 1:0] therm_stage;
  wire  [15:0] therm_code;
  wire         droop_async;
  wire         overcurrent_async;
  wire         irq;

  logic [63:0] cycle = '0;
  logic [63:0] reset_end_cycle = '0;
  logic        in_reset = 1'b1;
  int          reset_edges = 0;

  int          errors = 0;
  int unsigned seed = 1;
  longint      watchdog_limit = 1_000_000;
  string       test_name;

  always #(HALF_PERIOD) clk = ~clk;

  // a real falling edge before the first clock, so a random start state is reset at once
  initial #0.5 rst_n = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // internal reset ends on the second rising edge after rst_n rises
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset <= 1'b1;
      reset_edges <= 0;
    end else if (in_reset) begin
      if (reset_edges == 1) begin
        in_reset <= 1'b0;
        reset_end_cycle <= cycle + 1;
      end
      reset_edges <= reset_edges + 1;
    end
  end

  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d cycles in test %s", cycle, test_name);
  end

  // the gate-level run puts the routed netlist in a shell with the same ports
`ifdef MPC_GATE_LEVEL
  `define MPC_DUT mpc_gate_top
  `define MPC_RTL u_dut.u_rtl
`else
  `define MPC_DUT mpc_top
  `define MPC_RTL u_dut
`endif

  `MPC_DUT u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .gen_issue_valid(gen_issue_valid),
      .gen_issue_channel(gen_issue_channel),
      .gen_issue_wave(gen_issue_wave),
      .gen_issue_amp(gen_issue_amp),
      .gen_issue_dur(gen_issue_dur),
      .gen_power_en(gen_power_en),
      .gen_drive_en(gen_drive_en),
      .therm_valid(therm_valid),
      .therm_stage(therm_stage),
      .therm_code(therm_code),
      .droop_async(droop_async),
      .overcurrent_async(overcurrent_async),
      .irq(irq)
  );

  apb_master u_apb (
      .clk(clk),
      .cycle(cycle),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  axis_source u_src (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata(s_axis_tdata),
      .tlast(s_axis_tlast)
  );

  gen_bank u_gen (
      .clk(clk),
      .in_reset(in_reset),
      .cycle(cycle),
      .reset_end_cycle(reset_end_cycle),
      .gen_issue_valid(gen_issue_valid),
      .gen_issue_channel(gen_issue_channel),
      .gen_issue_wave(gen_issue_wave),
      .gen_issue_amp(gen_issue_amp),
      .gen_issue_dur(gen_issue_dur),
      .gen_power_en(gen_power_en),
      .gen_drive_en(gen_drive_en)
  );

  thermal_plant u_plant (
      .clk(clk),
      .in_reset(in_reset),
      .cycle(cycle),
      .gen_issue_valid(gen_issue_valid),
      .gen_issue_amp(gen_issue_amp),
      .gen_issue_dur(gen_issue_dur),
      .gen_power_en(gen_power_en),
      .therm_valid(therm_valid),
      .therm_stage(therm_stage),
      .therm_code(therm_code)
  );

  supply_monitor u_supply (
      .clk(clk),
      .cycle(cycle),
      .droop_async(droop_async),
      .overcurrent_async(overcurrent_async)
  );

  charge_monitor u_charge (
      .clk(clk),
      .in_reset(in_reset),
      .cycle(cycle),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pready(pready),
      .pslverr(pslverr),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .gen_power_en(gen_power_en),
      .est_rec_valid(u_dut.est_rec_valid),
      .est_rec_desc(u_dut.est_rec_desc),
      .est_rec_tag(u_dut.est_rec_tag),
      .adm_admit(u_dut.adm_admit),
      .adm_discard(u_dut.adm_discard),
      .adm_charge_valid(u_dut.adm_charge_valid),
      .adm_charge_desc(u_dut.adm_charge_desc),
      .adm_charge_bias(u_dut.adm_charge_bias),
      .pb_end_valid(u_dut.pb_end_valid),
      .pb_end_desc(u_dut.pb_end_desc),
      .pb_free_valid(`MPC_RTL.u_admission.u_sva.pb_free_valid),
      .pb_free_desc(`MPC_RTL.u_admission.u_sva.pb_free_desc),
      .trp_set(`MPC_RTL.u_trip.u_sva.trp_set),
      .int_commit_go(`MPC_RTL.u_intake.u_sva.int_commit_go)
  );

  `include "tb_util.svh"
  `include "tb_scoreboard.svh"
  `include "tests_path.svh"
  `include "tests_word.svh"
  `include "tests_cover.svh"
  `include "tests_collide.svh"
  `include "tests_collide2.svh"
  `include "tests_sweep.svh"
  `include "tests_checks.svh"
  `include "tests_saturate.svh"
  `include "tests_ready.svh"
  `include "tests_discard.svh"

  initial begin
    bit found;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_src.set_seed(seed * 32'h9E37_79B9 + 1);
    $display("test %s seed %0d", test_name, seed);

    run_path_test(test_name, found);
    if (!found) run_word_test(test_name, found);
    if (!found) $fatal(1, "no test named %s", test_name);

    errors += u_gen.errors + u_apb.errors + u_charge.errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
