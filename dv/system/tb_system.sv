`timescale 1ns / 1ps

module tb_system;

  import system_pkg::*;

  localparam real HALF_PERIOD = 1.111;

  logic               clk = 1'b0;
  logic               rst_n = 1'b1;

  // sequencer
  wire                fbs_psel;
  wire                fbs_penable;
  wire                fbs_pwrite;
  wire         [11:0] fbs_paddr;
  wire         [31:0] fbs_pwdata;
  wire         [ 3:0] fbs_pstrb;
  wire         [ 2:0] fbs_pprot;
  wire         [31:0] fbs_prdata;
  wire                fbs_pready;
  wire                fbs_pslverr;
  wire                fbs_irq;
  wire                evt_tvalid;
  wire                evt_tready;
  wire         [63:0] evt_tdata;
  wire                evt_tlast;
  wire                ro_valid;
  wire         [ 4:0] ro_qubit;
  wire         [15:0] ro_i;
  wire         [15:0] ro_q;
  wire                res_tvalid;
  wire                res_tready;
  wire         [63:0] res_tdata;

  // controller
  wire                pcc_psel;
  wire                pcc_penable;
  wire                pcc_pwrite;
  wire         [11:0] pcc_paddr;
  wire         [31:0] pcc_pwdata;
  wire         [ 3:0] pcc_pstrb;
  wire         [ 2:0] pcc_pprot;
  wire         [31:0] pcc_prdata;
  wire                pcc_pready;
  wire                pcc_pslverr;
  wire                pcc_irq;
  wire         [ 3:0] gen_issue_valid;
  wire         [23:0] gen_issue_channel;
  wire         [31:0] gen_issue_wave;
  wire         [63:0] gen_issue_amp;
  wire         [63:0] gen_issue_dur;
  wire         [63:0] gen_power_en;
  wire         [63:0] gen_drive_en;
  wire                therm_valid;
  wire         [ 1:0] therm_stage;
  wire         [15:0] therm_code;
  wire                droop_async;
  wire                overcurrent_async;

  wire         [31:0] qubit_state;
  wire         [31:0] qubit_driving;

  logic        [63:0] cycle = '0;
  logic        [63:0] reset_end_cycle = '0;
  logic               in_reset = 1'b1;
  int                 reset_edges = 0;

  int                 errors = 0;
  int unsigned        seed = 1;
  longint             watchdog_limit = 2_000_000;
  string              test_name;

  always #(HALF_PERIOD) clk = ~clk;

  initial #0.5 rst_n = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // internal reset of both blocks ends on the second rising edge after rst_n rises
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

  mpc_fbs_top u_fbs (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (fbs_psel),
      .penable          (fbs_penable),
      .pwrite           (fbs_pwrite),
      .paddr            (fbs_paddr),
      .pwdata           (fbs_pwdata),
      .pstrb            (fbs_pstrb),
      .pprot            (fbs_pprot),
      .prdata           (fbs_prdata),
      .pready           (fbs_pready),
      .pslverr          (fbs_pslverr),
      .m_axis_evt_tvalid(evt_tvalid),
      .m_axis_evt_tready(evt_tready),
      .m_axis_evt_tdata (evt_tdata),
      .m_axis_evt_tlast (evt_tlast),
      .ro_valid         (ro_valid),
      .ro_qubit         (ro_qubit),
      .ro_i             (ro_i),
      .ro_q             (ro_q),
      .m_axis_res_tvalid(res_tvalid),
      .m_axis_res_tready(res_tready),
      .m_axis_res_tdata (res_tdata),
      .irq              (fbs_irq)
  );

  mpc_top u_pcc (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (pcc_psel),
      .penable          (pcc_penable),
      .pwrite           (pcc_pwrite),
      .paddr            (pcc_paddr),
      .pwdata           (pcc_pwdata),
      .pstrb            (pcc_pstrb),
      .pprot            (pcc_pprot),
      .prdata           (pcc_prdata),
      .pready           (pcc_pready),
      .pslverr          (pcc_pslverr),
      .s_axis_tvalid    (evt_tvalid),
      .s_axis_tready    (evt_tready),
      .s_axis_tdata     (evt_tdata),
      .s_axis_tlast     (evt_tlast),
      .gen_issue_valid  (gen_issue_valid),
      .gen_issue_channel(gen_issue_channel),
      .gen_issue_wave   (gen_issue_wave),
      .gen_issue_amp    (gen_issue_amp),
      .gen_issue_dur    (gen_issue_dur),
      .gen_power_en     (gen_power_en),
      .gen_drive_en     (gen_drive_en),
      .therm_valid      (therm_valid),
      .therm_stage      (therm_stage),
      .therm_code       (therm_code),
      .droop_async      (droop_async),
      .overcurrent_async(overcurrent_async),
      .irq              (pcc_irq)
  );

  apb_master u_apb_fbs (
      .clk    (clk),
      .cycle  (cycle),
      .psel   (fbs_psel),
      .penable(fbs_penable),
      .pwrite (fbs_pwrite),
      .paddr  (fbs_paddr),
      .pwdata (fbs_pwdata),
      .pstrb  (fbs_pstrb),
      .pprot  (fbs_pprot),
      .prdata (fbs_prdata),
      .pready (fbs_pready),
      .pslverr(fbs_pslverr)
  );

  apb_master u_apb_pcc (
      .clk    (clk),
      .cycle  (cycle),
      .psel   (pcc_psel),
      .penable(pcc_penable),
      .pwrite (pcc_pwrite),
      .paddr  (pcc_paddr),
      .pwdata (pcc_pwdata),
      .pstrb  (pcc_pstrb),
      .pprot  (pcc_pprot),
      .prdata (pcc_prdata),
      .pready (pcc_pready),
      .pslverr(pcc_pslverr)
  );

  gen_bank u_gen (
      .clk              (clk),
      .in_reset         (in_reset),
      .cycle            (cycle),
      .reset_end_cycle  (reset_end_cycle),
      .gen_issue_valid  (gen_issue_valid),
      .gen_issue_channel(gen_issue_channel),
      .gen_issue_wave   (gen_issue_wave),
      .gen_issue_amp    (gen_issue_amp),
      .gen_issue_dur    (gen_issue_dur),
      .gen_power_en     (gen_power_en),
      .gen_drive_en     (gen_drive_en)
  );

  thermal_plant u_plant (
      .clk            (clk),
      .in_reset       (in_reset),
      .cycle          (cycle),
      .gen_issue_valid(gen_issue_valid),
      .gen_issue_amp  (gen_issue_amp),
      .gen_issue_dur  (gen_issue_dur),
      .gen_power_en   (gen_power_en),
      .therm_valid    (therm_valid),
      .therm_stage    (therm_stage),
      .therm_code     (therm_code)
  );

  supply_monitor u_supply (
      .clk              (clk),
      .cycle            (cycle),
      .droop_async      (droop_async),
      .overcurrent_async(overcurrent_async)
  );

  qubit_model u_qubits (
      .clk              (clk),
      .in_reset         (in_reset),
      .cycle            (cycle),
      .gen_issue_valid  (gen_issue_valid),
      .gen_issue_channel(gen_issue_channel),
      .gen_issue_wave   (gen_issue_wave),
      .gen_issue_dur    (gen_issue_dur),
      .state            (qubit_state),
      .driving          (qubit_driving)
  );

  readout_chain u_readout (
      .clk              (clk),
      .in_reset         (in_reset),
      .cycle            (cycle),
      .gen_issue_valid  (gen_issue_valid),
      .gen_issue_channel(gen_issue_channel),
      .gen_issue_dur    (gen_issue_dur),
      .gen_power_en     (gen_power_en),
      .gen_drive_en     (gen_drive_en),
      .qubit_state      (qubit_state),
      .qubit_driving    (qubit_driving),
      .ro_valid         (ro_valid),
      .ro_qubit         (ro_qubit),
      .ro_i             (ro_i),
      .ro_q             (ro_q)
  );

  result_sink u_host (
      .clk     (clk),
      .in_reset(in_reset),
      .cycle   (cycle),
      .tvalid  (res_tvalid),
      .tready  (res_tready),
      .tdata   (res_tdata)
  );

  // layers are timed at Monywa-PCC's observation points
  schedule_monitor u_sched (
      .clk              (clk),
      .in_reset         (in_reset),
      .cycle            (cycle),
      .s_axis_tvalid    (evt_tvalid),
      .s_axis_tready    (evt_tready),
      .s_axis_tdata     (evt_tdata),
      .s_axis_tlast     (evt_tlast),
      .est_rec_valid    (u_pcc.est_rec_valid),
      .est_rec_desc     (u_pcc.est_rec_desc),
      .est_rec_tag      (u_pcc.est_rec_tag),
      .adm_admit        (u_pcc.adm_admit),
      .pb_start_valid   (u_pcc.pb_start_valid),
      .pb_start_desc    (u_pcc.pb_start_desc),
      .pb_end_valid     (u_pcc.pb_end_valid),
      .pb_end_desc      (u_pcc.pb_end_desc),
      .gen_issue_valid  (gen_issue_valid),
      .gen_issue_channel(gen_issue_channel),
      .gen_issue_wave   (gen_issue_wave),
      .gen_issue_amp    (gen_issue_amp),
      .gen_issue_dur    (gen_issue_dur)
  );

  sequence_checker u_seq (
      .clk       (clk),
      .in_reset  (in_reset),
      .cycle     (cycle),
      .evt_tvalid(evt_tvalid),
      .evt_tready(evt_tready),
      .evt_tdata (evt_tdata),
      .evt_tlast (evt_tlast),
      .res_tvalid(res_tvalid),
      .res_tready(res_tready),
      .res_tdata (res_tdata)
  );

  `include "system_util.svh"
  `include "system_reference.svh"
  `include "system_tests.svh"

  initial begin
    longint limit;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_limit = limit;
    void'($urandom(seed));
    u_qubits.set_seed(seed * 32'h9E37_79B9 + 7);
    u_readout.set_seed(seed * 32'h85EB_CA6B + 11);
    u_host.set_seed(seed * 32'hC2B2_AE35 + 13);
    $display("test %s seed %0d", test_name, seed);

    case (test_name)
      "active_reset": test_active_reset();
      "repeat_until_success": test_repeat_until_success();
      "budget_abort": test_budget_abort();
      "trip_recovery": test_trip_recovery();
      "backpressure": test_backpressure();
      default: $fatal(1, "no test named %s", test_name);
    endcase

    errors += u_gen.errors + u_apb_fbs.errors + u_apb_pcc.errors + u_sched.errors + u_seq.errors +
        u_readout.errors + u_host.errors + u_fbs.u_top_sva.failures;
    $display("%0d cycles, %0d errors", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
