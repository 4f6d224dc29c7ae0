`timescale 1ns / 1ps

// The routed netlist drives every port. The RTL runs beside it on the same inputs and gives the
// observation points that the netlist no longer has, and each output of the netlist must equal
// the RTL's wherever the RTL's value is known.
module mpc_gate_top (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [63:0] s_axis_tdata,
    input  wire        s_axis_tlast,
    output wire [ 3:0] gen_issue_valid,
    output wire [23:0] gen_issue_channel,
    output wire [31:0] gen_issue_wave,
    output wire [63:0] gen_issue_amp,
    output wire [63:0] gen_issue_dur,
    output wire [63:0] gen_power_en,
    output wire [63:0] gen_drive_en,
    input  wire        therm_valid,
    input  wire [ 1:0] therm_stage,
    input  wire [15:0] therm_code,
    input  wire        droop_async,
    input  wire        overcurrent_async,
    output wire        irq
);
  `include "mpc_params.vh"

  localparam STAGE_E_W = NUM_STAGES * E_W;
  localparam int REPORT_LIMIT = 10;

  wire [31:0] rtl_prdata;
  wire        rtl_pready;
  wire        rtl_pslverr;
  wire        rtl_s_axis_tready;
  wire [ 3:0] rtl_gen_issue_valid;
  wire [23:0] rtl_gen_issue_channel;
  wire [31:0] rtl_gen_issue_wave;
  wire [63:0] rtl_gen_issue_amp;
  wire [63:0] rtl_gen_issue_dur;
  wire [63:0] rtl_gen_power_en;
  wire [63:0] rtl_gen_drive_en;
  wire        rtl_irq;

  mpc_top_routed u_routed (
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

  mpc_top u_rtl (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(rtl_prdata),
      .pready(rtl_pready),
      .pslverr(rtl_pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(rtl_s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .gen_issue_valid(rtl_gen_issue_valid),
      .gen_issue_channel(rtl_gen_issue_channel),
      .gen_issue_wave(rtl_gen_issue_wave),
      .gen_issue_amp(rtl_gen_issue_amp),
      .gen_issue_dur(rtl_gen_issue_dur),
      .gen_power_en(rtl_gen_power_en),
      .gen_drive_en(rtl_gen_drive_en),
      .therm_valid(therm_valid),
      .therm_stage(therm_stage),
      .therm_code(therm_code),
      .droop_async(droop_async),
      .overcurrent_async(overcurrent_async),
      .irq(rtl_irq)
  );

  // observation points
  wire est_rec_valid = u_rtl.est_rec_valid;
  wire [DESC_W-1:0] est_rec_desc = u_rtl.est_rec_desc;
  wire [STAGE_E_W-1:0] est_rec_pulse = u_rtl.est_rec_pulse;
  wire [STAGE_E_W-1:0] est_rec_bias = u_rtl.est_rec_bias;
  wire [STAGE_E_W-1:0] est_rec_kept = u_rtl.est_rec_kept;
  wire [LEAD_W:0] est_rec_reach = u_rtl.est_rec_reach;
  wire [TAG_W-1:0] est_rec_tag = u_rtl.est_rec_tag;
  wire thm_publish = u_rtl.thm_publish;
  wire [STAGE_E_W-1:0] thm_model = u_rtl.thm_model;
  wire [STAGE_E_W-1:0] thm_h1 = u_rtl.thm_h1;
  wire [STAGE_E_W-1:0] thm_h2 = u_rtl.thm_h2;
  wire [NUM_STAGES*TRIM_W-1:0] thm_trim = u_rtl.thm_trim;
  wire [STAGE_E_W-1:0] thm_pend = u_rtl.thm_pend;
  wire thm_bias_valid = u_rtl.thm_bias_valid;
  wire [STAGE_E_W-1:0] thm_bias_dep = u_rtl.thm_bias_dep;
  wire adm_dep_valid = u_rtl.adm_dep_valid;
  wire [STAGE_E_W-1:0] adm_dep_pulse = u_rtl.adm_dep_pulse;
  wire adm_charge_valid = u_rtl.adm_charge_valid;
  wire [DESC_W-1:0] adm_charge_desc = u_rtl.adm_charge_desc;
  wire [STAGE_E_W-1:0] adm_charge_bias = u_rtl.adm_charge_bias;
  wire [NUM_DESC-1:0] adm_admit = u_rtl.adm_admit;
  wire [NUM_DESC-1:0] adm_discard = u_rtl.adm_discard;
  wire pb_start_valid = u_rtl.pb_start_valid;
  wire [DESC_W-1:0] pb_start_desc = u_rtl.pb_start_desc;
  wire pb_end_valid = u_rtl.pb_end_valid;
  wire [DESC_W-1:0] pb_end_desc = u_rtl.pb_end_desc;
  wire [TIME_W-1:0] reg_time = u_rtl.reg_time;

  // ports against the RTL, half a cycle after the edge
  int mismatches = 0;

  function automatic void check_port(input string name, input logic [63:0] routed,
                                     input logic [63:0] rtl, input int width);
    for (int i = 0; i < width; i++) begin
      if ((rtl[i] === 1'b0 || rtl[i] === 1'b1) && routed[i] !== rtl[i]) begin
        mismatches++;
        if (mismatches <= REPORT_LIMIT)
          $error("netlist %s[%0d] is %b, RTL %b", name, i, routed[i], rtl[i]);
        return;
      end
    end
  endfunction

  always @(negedge clk) begin
    check_port("prdata", 64'(prdata), 64'(rtl_prdata), 32);
    check_port("pready", 64'(pready), 64'(rtl_pready), 1);
    check_port("pslverr", 64'(pslverr), 64'(rtl_pslverr), 1);
    check_port("s_axis_tready", 64'(s_axis_tready), 64'(rtl_s_axis_tready), 1);
    check_port("gen_issue_valid", 64'(gen_issue_valid), 64'(rtl_gen_issue_valid), 4);
    check_port("gen_issue_channel", 64'(gen_issue_channel), 64'(rtl_gen_issue_channel), 24);
    check_port("gen_issue_wave", 64'(gen_issue_wave), 64'(rtl_gen_issue_wave), 32);
    check_port("gen_issue_amp", gen_issue_amp, rtl_gen_issue_amp, 64);
    check_port("gen_issue_dur", gen_issue_dur, rtl_gen_issue_dur, 64);
    check_port("gen_power_en", gen_power_en, rtl_gen_power_en, 64);
    check_port("gen_drive_en", gen_drive_en, rtl_gen_drive_en, 64);
    check_port("irq", 64'(irq), 64'(rtl_irq), 1);
  end

  final begin
    if (mismatches > 0) $error("netlist and RTL outputs differ %0d times", mismatches);
  end

endmodule
