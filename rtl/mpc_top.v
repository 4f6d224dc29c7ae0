`ifdef MPC_NO_SECTION2
`define MPC_SECTION2_DEFAULT 0
`else
`define MPC_SECTION2_DEFAULT 1
`endif
`ifdef MPC_NO_TRIM
`define MPC_TRIM_DEFAULT 0
`else
`define MPC_TRIM_DEFAULT 1
`endif
`ifdef MPC_NO_LOG
`define MPC_LOG_DEFAULT 0
`else
`define MPC_LOG_DEFAULT 1
`endif

module mpc_top #(
    parameter SECOND_SECTION_EN = `MPC_SECTION2_DEFAULT,
    parameter TRIM_EN           = `MPC_TRIM_DEFAULT,
    parameter LOG_EN            = `MPC_LOG_DEFAULT
) (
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
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    gen_issue_valid,
    gen_issue_channel,
    gen_issue_wave,
    gen_issue_amp,
    gen_issue_dur,
    gen_power_en,
    gen_drive_en,
    therm_valid,
    therm_stage,
    therm_code,
    droop_async,
    overcurrent_async,
    irq
);

  `include "mpc_params.vh"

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
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [EVT_W-1:0] s_axis_tdata;
  input wire s_axis_tlast;
  output wire [LANES-1:0] gen_issue_valid;
  output wire [LANES*CH_W-1:0] gen_issue_channel;
  output wire [LANES*WAVE_W-1:0] gen_issue_wave;
  output wire [LANES*AMP_W-1:0] gen_issue_amp;
  output wire [LANES*DUR_W-1:0] gen_issue_dur;
  output wire [NUM_CH-1:0] gen_power_en;
  output wire [NUM_CH-1:0] gen_drive_en;
  input wire therm_valid;
  input wire [STAGE_IDX_W-1:0] therm_stage;
  input wire [CODE_W-1:0] therm_code;
  input wire droop_async;
  input wire overcurrent_async;
  output wire irq;

  localparam STAGE_E_W = NUM_STAGES * E_W;
  localparam COEF_TABLE_W = NUM_STAGES * NUM_CH * COEF_W;
  localparam BIAS_TABLE_W = NUM_STAGES * NUM_CLASS * BIAS_W;
  localparam REACH_W = LEAD_W + 1;

  wire rst_sync_n;

  // register outputs
  wire reg_enable;
  wire reg_est_commit_req;
  wire reg_dec_commit_req;
  wire reg_flush;
  wire [COEF_TABLE_W-1:0] reg_coef;
  wire [NUM_STAGES*SHIFT_W-1:0] reg_shift;
  wire [BIAS_TABLE_W-1:0] reg_bias;
  wire [LEAD_W-1:0] reg_lead;
  wire [COOLDOWN_W-1:0] reg_cooldown;
  wire [DEFER_W-1:0] reg_defer_max;
  wire [STAGE_E_W-1:0] reg_budget;
  wire [NUM_STAGES*FRAC_W-1:0] reg_c1;
  wire [NUM_STAGES*FRAC_W-1:0] reg_c2;
  wire [NUM_STAGES*CODE_W-1:0] reg_trim_base;
  wire [NUM_STAGES*GAIN_W-1:0] reg_trim_gain;
  wire [NUM_STAGES*SHIFT_W-1:0] reg_trim_shift;
  wire [STAGE_E_W-1:0] reg_trim_limit;
  wire [NUM_TRIP_SRC-1:0] reg_trip_en;
  wire reg_readout_except;
  wire [NUM_STAGES*CODE_W-1:0] reg_therm_limit;
  wire reg_trip_clear;
  wire reg_log_pop;
  wire reg_log_lost_clear;
  wire [TIME_W-1:0] reg_time;

  // intake outputs
  wire int_commit_go;
  wire int_que_wr_en;
  wire [QUE_IDX_W-1:0] int_que_wr_idx;
  wire [EVT_W-1:0] int_que_wr_data;
  wire int_open_valid;
  wire [DESC_W-1:0] int_open_desc;
  wire int_est_valid;
  wire int_est_close;
  wire [DESC_W-1:0] int_est_desc;
  wire [CH_W-1:0] int_est_channel;
  wire [AMP_W-1:0] int_est_amp;
  wire [DUR_W-1:0] int_est_dur;
  wire [LEN_W-1:0] int_est_length;
  wire [CNT_W-1:0] int_est_count_xy;
  wire [CNT_W-1:0] int_est_count_flux;
  wire [CNT_W-1:0] int_est_count_ro;
  wire [CNT_W-1:0] int_est_keep_xy;
  wire [CNT_W-1:0] int_est_keep_flux;
  wire [CNT_W-1:0] int_est_keep_ro;
  wire [LEN_W-1:0] int_est_prev_length;
  wire [SEQ_W-1:0] int_est_seq;
  wire [TAG_W-1:0] int_est_tag;
  wire [SHOT_W-1:0] int_est_shot;
  wire int_est_discard;
  wire int_close_valid;
  wire [DESC_W-1:0] int_close_desc;
  wire [QUE_PTR_W-1:0] int_close_base;
  wire [PULSE_CNT_W-1:0] int_close_count;
  wire [LEN_W-1:0] int_close_length;
  wire int_close_discard;
  wire [NUM_CH-1:0] int_close_mask;
  wire int_format_evt;
  wire int_log_valid;
  wire [SHOT_W-1:0] int_log_shot;
  wire [TAG_W-1:0] int_log_tag;
  wire int_dropping;
  wire int_in_layer;
  wire [SEQ_W-1:0] int_cur_seq;

  // layer queue outputs
  wire [LANES*EVT_W-1:0] que_rd_data;

  // playback outputs
  wire pb_que_rd_en;
  wire [QUE_IDX_W-1:0] pb_que_rd_idx;
  wire [QUE_PTR_W-1:0] pb_que_rd_ptr;
  wire pb_start_valid;
  wire [DESC_W-1:0] pb_start_desc;
  wire pb_end_valid;
  wire [DESC_W-1:0] pb_end_desc;
  wire pb_end_stopped;
  wire pb_free_valid;
  wire [DESC_W-1:0] pb_free_desc;
  wire pb_running;
  wire [DESC_W-1:0] pb_run_desc;
  wire [LEN_W-1:0] pb_remain;
  wire [DESC_W-1:0] pb_head_desc;
  wire pb_idle;
  wire pb_underrun_evt;

  // estimator outputs
  wire est_rec_valid;
  wire [DESC_W-1:0] est_rec_desc;
  wire [STAGE_E_W-1:0] est_rec_pulse;
  wire [STAGE_E_W-1:0] est_rec_bias;
  wire [STAGE_E_W-1:0] est_rec_kept;
  wire [REACH_W-1:0] est_rec_reach;
  wire [SEQ_W-1:0] est_rec_seq;
  wire [TAG_W-1:0] est_rec_tag;
  wire [SHOT_W-1:0] est_rec_shot;
  wire est_rec_discard;
  wire est_idle;
  wire [STAGE_E_W-1:0] est_lifetime;

  // thermal outputs
  wire [STAGE_E_W-1:0] thm_model;
  wire [STAGE_E_W-1:0] thm_pend;
  wire thm_publish;
  wire thm_bias_valid;
  wire [STAGE_E_W-1:0] thm_bias_dep;
  wire [STAGE_E_W-1:0] thm_h1;
  wire [STAGE_E_W-1:0] thm_h2;
  wire [NUM_STAGES*TRIM_W-1:0] thm_trim;

  // admission outputs
  wire [NUM_DESC-1:0] adm_admit;
  wire [NUM_DESC-1:0] adm_discard;
  wire adm_abort_valid;
  wire [SEQ_W-1:0] adm_abort_seq;
  wire adm_dep_valid;
  wire [STAGE_E_W-1:0] adm_dep_pulse;
  wire adm_charge_valid;
  wire [DESC_W-1:0] adm_charge_desc;
  wire [STAGE_E_W-1:0] adm_charge_bias;
  wire adm_admit_evt;
  wire adm_defer_evt;
  wire adm_abort_evt;
  wire adm_log_valid;
  wire [3:0] adm_log_kind;
  wire [3:0] adm_log_cause;
  wire [NUM_STAGES-1:0] adm_log_stages;
  wire [DEFER_W-1:0] adm_log_defers;
  wire [TAG_W-1:0] adm_log_tag;
  wire [SHOT_W-1:0] adm_log_shot;
  wire adm_commit_go;

  // wake outputs
  wire [NUM_CH-1:0] wak_power;
  wire [NUM_DESC-1:0] wak_ready;

  // trip outputs
  wire trp_active;
  wire [NUM_CH-1:0] trp_gate;
  wire trp_set;
  wire [NUM_TRIP_SRC-1:0] trp_source;
  wire [NUM_STAGES-1:0] trp_over;
  wire [NUM_TRIP_SRC-1:0] trp_live;

  // log outputs
  wire [LOG_IDX_W:0] log_count;
  wire [LOG_LOST_W-1:0] log_lost;
  wire [LOG_ENTRY_W-1:0] log_head;
  wire log_write_evt;
  wire log_lost_evt;

  mpc_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  mpc_regs #(
      .SECOND_SECTION_EN(SECOND_SECTION_EN),
      .TRIM_EN          (TRIM_EN),
      .LOG_EN           (LOG_EN)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .reg_enable        (reg_enable),
      .reg_est_commit_req(reg_est_commit_req),
      .reg_dec_commit_req(reg_dec_commit_req),
      .reg_flush         (reg_flush),
      .reg_coef          (reg_coef),
      .reg_shift         (reg_shift),
      .reg_bias          (reg_bias),
      .reg_lead          (reg_lead),
      .reg_cooldown      (reg_cooldown),
      .reg_defer_max     (reg_defer_max),
      .reg_budget        (reg_budget),
      .reg_c1            (reg_c1),
      .reg_c2            (reg_c2),
      .reg_trim_base     (reg_trim_base),
      .reg_trim_gain     (reg_trim_gain),
      .reg_trim_shift    (reg_trim_shift),
      .reg_trim_limit    (reg_trim_limit),
      .reg_trip_en       (reg_trip_en),
      .reg_readout_except(reg_readout_except),
      .reg_therm_limit   (reg_therm_limit),
      .reg_trip_clear    (reg_trip_clear),
      .reg_log_pop       (reg_log_pop),
      .reg_log_lost_clear(reg_log_lost_clear),
      .reg_time          (reg_time),
      .irq               (irq),
      .int_commit_go     (int_commit_go),
      .adm_commit_go     (adm_commit_go),
      .int_dropping      (int_dropping),
      .int_in_layer      (int_in_layer),
      .int_format_evt    (int_format_evt),
      .pb_underrun_evt   (pb_underrun_evt),
      .pb_idle           (pb_idle),
      .pb_running        (pb_running),
      .adm_admit_evt     (adm_admit_evt),
      .adm_defer_evt     (adm_defer_evt),
      .adm_abort_evt     (adm_abort_evt),
      .trp_active        (trp_active),
      .trp_set           (trp_set),
      .trp_source        (trp_source),
      .trp_over          (trp_over),
      .trp_live          (trp_live),
      .thm_model         (thm_model),
      .thm_h1            (thm_h1),
      .thm_h2            (thm_h2),
      .thm_trim          (thm_trim),
      .est_lifetime      (est_lifetime),
      .log_count         (log_count),
      .log_lost          (log_lost),
      .log_head          (log_head),
      .log_write_evt     (log_write_evt),
      .log_lost_evt      (log_lost_evt)
  );

  mpc_intake u_intake (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .s_axis_tdata       (s_axis_tdata),
      .s_axis_tlast       (s_axis_tlast),
      .reg_enable         (reg_enable),
      .reg_est_commit_req (reg_est_commit_req),
      .reg_flush          (reg_flush),
      .int_commit_go      (int_commit_go),
      .est_idle           (est_idle),
      .pb_que_rd_ptr      (pb_que_rd_ptr),
      .pb_free_valid      (pb_free_valid),
      .adm_abort_valid    (adm_abort_valid),
      .adm_abort_seq      (adm_abort_seq),
      .int_que_wr_en      (int_que_wr_en),
      .int_que_wr_idx     (int_que_wr_idx),
      .int_que_wr_data    (int_que_wr_data),
      .int_open_valid     (int_open_valid),
      .int_open_desc      (int_open_desc),
      .int_est_valid      (int_est_valid),
      .int_est_close      (int_est_close),
      .int_est_desc       (int_est_desc),
      .int_est_channel    (int_est_channel),
      .int_est_amp        (int_est_amp),
      .int_est_dur        (int_est_dur),
      .int_est_length     (int_est_length),
      .int_est_count_xy   (int_est_count_xy),
      .int_est_count_flux (int_est_count_flux),
      .int_est_count_ro   (int_est_count_ro),
      .int_est_keep_xy    (int_est_keep_xy),
      .int_est_keep_flux  (int_est_keep_flux),
      .int_est_keep_ro    (int_est_keep_ro),
      .int_est_prev_length(int_est_prev_length),
      .int_est_seq        (int_est_seq),
      .int_est_tag        (int_est_tag),
      .int_est_shot       (int_est_shot),
      .int_est_discard    (int_est_discard),
      .int_close_valid    (int_close_valid),
      .int_close_desc     (int_close_desc),
      .int_close_base     (int_close_base),
      .int_close_count    (int_close_count),
      .int_close_length   (int_close_length),
      .int_close_discard  (int_close_discard),
      .int_close_mask     (int_close_mask),
      .int_format_evt     (int_format_evt),
      .int_log_valid      (int_log_valid),
      .int_log_shot       (int_log_shot),
      .int_log_tag        (int_log_tag),
      .int_dropping       (int_dropping),
      .int_in_layer       (int_in_layer),
      .int_cur_seq        (int_cur_seq)
  );

  mpc_layer_queue u_layer_queue (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .int_que_wr_en  (int_que_wr_en),
      .int_que_wr_idx (int_que_wr_idx),
      .int_que_wr_data(int_que_wr_data),
      .pb_que_rd_en   (pb_que_rd_en),
      .pb_que_rd_idx  (pb_que_rd_idx),
      .que_rd_data    (que_rd_data)
  );

  mpc_playback u_playback (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .int_open_valid   (int_open_valid),
      .int_open_desc    (int_open_desc),
      .int_close_valid  (int_close_valid),
      .int_close_desc   (int_close_desc),
      .int_close_base   (int_close_base),
      .int_close_count  (int_close_count),
      .int_close_length (int_close_length),
      .int_close_discard(int_close_discard),
      .adm_admit        (adm_admit),
      .adm_discard      (adm_discard),
      .wak_ready        (wak_ready),
      .trp_active       (trp_active),
      .reg_flush        (reg_flush),
      .pb_que_rd_en     (pb_que_rd_en),
      .pb_que_rd_idx    (pb_que_rd_idx),
      .que_rd_data      (que_rd_data),
      .pb_que_rd_ptr    (pb_que_rd_ptr),
      .gen_issue_valid  (gen_issue_valid),
      .gen_issue_channel(gen_issue_channel),
      .gen_issue_wave   (gen_issue_wave),
      .gen_issue_amp    (gen_issue_amp),
      .gen_issue_dur    (gen_issue_dur),
      .pb_start_valid   (pb_start_valid),
      .pb_start_desc    (pb_start_desc),
      .pb_end_valid     (pb_end_valid),
      .pb_end_desc      (pb_end_desc),
      .pb_end_stopped   (pb_end_stopped),
      .pb_free_valid    (pb_free_valid),
      .pb_free_desc     (pb_free_desc),
      .pb_running       (pb_running),
      .pb_run_desc      (pb_run_desc),
      .pb_remain        (pb_remain),
      .pb_head_desc     (pb_head_desc),
      .pb_idle          (pb_idle),
      .pb_underrun_evt  (pb_underrun_evt)
  );

  mpc_estimator u_estimator (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .int_est_valid      (int_est_valid),
      .int_est_close      (int_est_close),
      .int_est_desc       (int_est_desc),
      .int_est_channel    (int_est_channel),
      .int_est_amp        (int_est_amp),
      .int_est_dur        (int_est_dur),
      .int_est_length     (int_est_length),
      .int_est_count_xy   (int_est_count_xy),
      .int_est_count_flux (int_est_count_flux),
      .int_est_count_ro   (int_est_count_ro),
      .int_est_keep_xy    (int_est_keep_xy),
      .int_est_keep_flux  (int_est_keep_flux),
      .int_est_keep_ro    (int_est_keep_ro),
      .int_est_prev_length(int_est_prev_length),
      .int_est_seq        (int_est_seq),
      .int_est_tag        (int_est_tag),
      .int_est_shot       (int_est_shot),
      .int_est_discard    (int_est_discard),
      .reg_coef           (reg_coef),
      .reg_shift          (reg_shift),
      .reg_bias           (reg_bias),
      .reg_lead           (reg_lead),
      .est_rec_valid      (est_rec_valid),
      .est_rec_desc       (est_rec_desc),
      .est_rec_pulse      (est_rec_pulse),
      .est_rec_bias       (est_rec_bias),
      .est_rec_kept       (est_rec_kept),
      .est_rec_reach      (est_rec_reach),
      .est_rec_seq        (est_rec_seq),
      .est_rec_tag        (est_rec_tag),
      .est_rec_shot       (est_rec_shot),
      .est_rec_discard    (est_rec_discard),
      .est_idle           (est_idle),
      .est_lifetime       (est_lifetime)
  );

  mpc_thermal #(
      .SECOND_SECTION_EN(SECOND_SECTION_EN),
      .TRIM_EN          (TRIM_EN)
  ) u_thermal (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .adm_dep_pulse (adm_dep_pulse),
      .gen_power_en  (gen_power_en),
      .therm_valid   (therm_valid),
      .therm_stage   (therm_stage),
      .therm_code    (therm_code),
      .reg_c1        (reg_c1),
      .reg_c2        (reg_c2),
      .reg_bias      (reg_bias),
      .reg_trim_base (reg_trim_base),
      .reg_trim_gain (reg_trim_gain),
      .reg_trim_shift(reg_trim_shift),
      .reg_trim_limit(reg_trim_limit),
      .thm_model     (thm_model),
      .thm_pend      (thm_pend),
      .thm_publish   (thm_publish),
      .thm_bias_valid(thm_bias_valid),
      .thm_bias_dep  (thm_bias_dep),
      .thm_h1        (thm_h1),
      .thm_h2        (thm_h2),
      .thm_trim      (thm_trim)
  );

  mpc_admission u_admission (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .est_rec_valid     (est_rec_valid),
      .est_rec_desc      (est_rec_desc),
      .est_rec_pulse     (est_rec_pulse),
      .est_rec_bias      (est_rec_bias),
      .est_rec_kept      (est_rec_kept),
      .est_rec_reach     (est_rec_reach),
      .est_rec_seq       (est_rec_seq),
      .est_rec_tag       (est_rec_tag),
      .est_rec_shot      (est_rec_shot),
      .est_rec_discard   (est_rec_discard),
      .int_open_valid    (int_open_valid),
      .int_open_desc     (int_open_desc),
      .int_cur_seq       (int_cur_seq),
      .pb_start_valid    (pb_start_valid),
      .pb_start_desc     (pb_start_desc),
      .pb_end_valid      (pb_end_valid),
      .pb_end_desc       (pb_end_desc),
      .pb_free_valid     (pb_free_valid),
      .pb_free_desc      (pb_free_desc),
      .pb_running        (pb_running),
      .pb_run_desc       (pb_run_desc),
      .pb_remain         (pb_remain),
      .thm_model         (thm_model),
      .thm_pend          (thm_pend),
      .thm_publish       (thm_publish),
      .thm_bias_valid    (thm_bias_valid),
      .thm_bias_dep      (thm_bias_dep),
      .reg_budget        (reg_budget),
      .reg_cooldown      (reg_cooldown),
      .reg_defer_max     (reg_defer_max),
      .reg_dec_commit_req(reg_dec_commit_req),
      .reg_flush         (reg_flush),
      .trp_set           (trp_set),
      .adm_admit         (adm_admit),
      .adm_discard       (adm_discard),
      .adm_abort_valid   (adm_abort_valid),
      .adm_abort_seq     (adm_abort_seq),
      .adm_dep_valid     (adm_dep_valid),
      .adm_dep_pulse     (adm_dep_pulse),
      .adm_charge_valid  (adm_charge_valid),
      .adm_charge_desc   (adm_charge_desc),
      .adm_charge_bias   (adm_charge_bias),
      .adm_admit_evt     (adm_admit_evt),
      .adm_defer_evt     (adm_defer_evt),
      .adm_abort_evt     (adm_abort_evt),
      .adm_log_valid     (adm_log_valid),
      .adm_log_kind      (adm_log_kind),
      .adm_log_cause     (adm_log_cause),
      .adm_log_stages    (adm_log_stages),
      .adm_log_defers    (adm_log_defers),
      .adm_log_tag       (adm_log_tag),
      .adm_log_shot      (adm_log_shot),
      .adm_commit_go     (adm_commit_go)
  );

  mpc_wake u_wake (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .int_close_valid  (int_close_valid),
      .int_close_desc   (int_close_desc),
      .int_close_mask   (int_close_mask),
      .int_close_length (int_close_length),
      .int_close_discard(int_close_discard),
      .adm_admit        (adm_admit),
      .adm_discard      (adm_discard),
      .pb_start_valid   (pb_start_valid),
      .pb_start_desc    (pb_start_desc),
      .pb_end_valid     (pb_end_valid),
      .pb_end_desc      (pb_end_desc),
      .pb_free_valid    (pb_free_valid),
      .pb_free_desc     (pb_free_desc),
      .pb_running       (pb_running),
      .pb_run_desc      (pb_run_desc),
      .pb_remain        (pb_remain),
      .pb_head_desc     (pb_head_desc),
      .reg_lead         (reg_lead),
      .trp_active       (trp_active),
      .trp_gate         (trp_gate),
      .gen_power_en     (gen_power_en),
      .wak_power        (wak_power),
      .wak_ready        (wak_ready)
  );

  mpc_trip u_trip (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .droop_async       (droop_async),
      .overcurrent_async (overcurrent_async),
      .therm_valid       (therm_valid),
      .therm_stage       (therm_stage),
      .therm_code        (therm_code),
      .reg_trip_en       (reg_trip_en),
      .reg_readout_except(reg_readout_except),
      .reg_therm_limit   (reg_therm_limit),
      .reg_trip_clear    (reg_trip_clear),
      .wak_power         (wak_power),
      .gen_power_en      (gen_power_en),
      .gen_drive_en      (gen_drive_en),
      .trp_active        (trp_active),
      .trp_gate          (trp_gate),
      .trp_set           (trp_set),
      .trp_source        (trp_source),
      .trp_over          (trp_over),
      .trp_live          (trp_live)
  );

  generate
    if (LOG_EN != 0) begin : g_log
      mpc_log u_log (
          .clk               (clk),
          .rst_n             (rst_sync_n),
          .reg_time          (reg_time),
          .adm_log_valid     (adm_log_valid),
          .adm_log_kind      (adm_log_kind),
          .adm_log_cause     (adm_log_cause),
          .adm_log_stages    (adm_log_stages),
          .adm_log_defers    (adm_log_defers),
          .adm_log_tag       (adm_log_tag),
          .adm_log_shot      (adm_log_shot),
          .int_log_valid     (int_log_valid),
          .int_log_shot      (int_log_shot),
          .int_log_tag       (int_log_tag),
          .trp_set           (trp_set),
          .trp_source        (trp_source),
          .trp_over          (trp_over),
          .reg_log_pop       (reg_log_pop),
          .reg_log_lost_clear(reg_log_lost_clear),
          .log_count         (log_count),
          .log_lost          (log_lost),
          .log_head          (log_head),
          .log_write_evt     (log_write_evt),
          .log_lost_evt      (log_lost_evt)
      );
    end else begin : g_no_log
      assign log_count = {(LOG_IDX_W + 1) {1'b0}};
      assign log_lost = {LOG_LOST_W{1'b0}};
      assign log_head = {LOG_ENTRY_W{1'b0}};
      assign log_write_evt = 1'b0;
      assign log_lost_evt = 1'b0;
    end
  endgenerate

endmodule
