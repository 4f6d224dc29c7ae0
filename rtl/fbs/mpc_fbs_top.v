module mpc_fbs_top (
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
    output wire        m_axis_evt_tvalid,
    input  wire        m_axis_evt_tready,
    output wire [63:0] m_axis_evt_tdata,
    output wire        m_axis_evt_tlast,
    input  wire        ro_valid,
    input  wire [ 4:0] ro_qubit,
    input  wire [15:0] ro_i,
    input  wire [15:0] ro_q,
    output wire        m_axis_res_tvalid,
    input  wire        m_axis_res_tready,
    output wire [63:0] m_axis_res_tdata,
    output wire        irq
);

  `include "mpc_fbs_params.vh"

  wire                           rst_sync_n;

  // registers to the other units
  wire                           reg_start_req;
  wire                           reg_stop_req;
  wire                           reg_abandon_req;
  wire [        PROG_ADDR_W-1:0] reg_start_pc;
  wire [        PROG_ADDR_W-1:0] reg_recover_pc;
  wire [          TIMEOUT_W-1:0] reg_timeout;
  wire [NUM_MASKS*NUM_SLOTS-1:0] reg_mask;
  wire [NUM_MASKS*NUM_SLOTS-1:0] reg_pattern;
  wire [   NUM_QUBITS*CAL_W-1:0] reg_cal;
  wire                           reg_prog_valid;
  wire                           reg_prog_write;
  wire [        PROG_ADDR_W-1:0] reg_prog_addr;
  wire [             WORD_W-1:0] reg_prog_wdata;

  // fetch
  wire [             WORD_W-1:0] fet_prog_rdata;
  wire                           fet_prog_rvalid;
  wire                           fet_head_valid;
  wire [             WORD_W-1:0] fet_head_word;
  wire [               PC_W-1:0] fet_head_pc;
  wire                           fet_next_valid;
  wire [             WORD_W-1:0] fet_next_word;
  wire                           fet_target_valid;
  wire [             WORD_W-1:0] fet_target_word;

  // exec
  wire                           exe_fetch_run;
  wire [                    1:0] exe_fetch_take;
  wire                           exe_fetch_redirect;
  wire [               PC_W-1:0] exe_fetch_redirect_pc;
  wire                           exe_fetch_redirect_hit;
  wire                           exe_meas_valid;
  wire [            QUBIT_W-1:0] exe_meas_qubit;
  wire [             SLOT_W-1:0] exe_meas_slot;
  wire                           exe_meas_open;
  wire                           exe_close_valid;
  wire                           exe_cancel_valid;
  wire                           exe_abandon_valid;
  wire                           exe_start_valid;
  wire [          HORIZON_W-1:0] exe_horizon;
  wire [             SHOT_W-1:0] exe_shot_id;
  wire                           exe_idle;
  wire                           exe_running;
  wire                           exe_waiting;
  wire                           exe_error_flag;
  wire                           exe_done_flag;
  wire                           exe_start_pending;
  wire [      PENDING_CNT_W-1:0] exe_pending_count;
  wire                           exe_done_pulse;
  wire                           exe_error_pulse;
  wire [               PC_W-1:0] exe_error_pc;
  wire [        ERR_CAUSE_W-1:0] exe_error_cause;
  wire                           exe_recover_pulse;
  wire                           exe_shot_pulse;
  wire                           exe_branch_wait;
  wire                           exe_stream_stall;

  // discriminator
  wire                           dsc_valid;
  wire [            QUBIT_W-1:0] dsc_qubit;
  wire                           dsc_state;
  wire [               IQ_W-1:0] dsc_i;
  wire [               IQ_W-1:0] dsc_q;

  // track
  wire                           trk_resolve_valid;
  wire [             SLOT_W-1:0] trk_resolve_slot;
  wire [            QUBIT_W-1:0] trk_resolve_qubit;
  wire [          NUM_SLOTS-1:0] trk_slot_known;
  wire [          NUM_SLOTS-1:0] trk_slot_lost;
  wire [          NUM_SLOTS-1:0] trk_slot_value;
  wire                           trk_rec_valid;
  wire [              REC_W-1:0] trk_rec_data;
  wire                           trk_rec_lost;
  wire                           trk_rec_cancelled;
  wire                           trk_unexpected;

  // result
  wire                           res_pop;

  mpc_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  mpc_fbs_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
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

  mpc_fbs_fetch u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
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

  mpc_fbs_exec u_exec (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .reg_start_req         (reg_start_req),
      .reg_stop_req          (reg_stop_req),
      .reg_abandon_req       (reg_abandon_req),
      .reg_start_pc          (reg_start_pc),
      .reg_recover_pc        (reg_recover_pc),
      .reg_mask              (reg_mask),
      .reg_pattern           (reg_pattern),
      .fet_head_valid        (fet_head_valid),
      .fet_head_word         (fet_head_word),
      .fet_head_pc           (fet_head_pc),
      .fet_next_valid        (fet_next_valid),
      .fet_next_word         (fet_next_word),
      .fet_target_valid      (fet_target_valid),
      .fet_target_word       (fet_target_word),
      .exe_fetch_run         (exe_fetch_run),
      .exe_fetch_take        (exe_fetch_take),
      .exe_fetch_redirect    (exe_fetch_redirect),
      .exe_fetch_redirect_pc (exe_fetch_redirect_pc),
      .exe_fetch_redirect_hit(exe_fetch_redirect_hit),
      .trk_resolve_valid     (trk_resolve_valid),
      .trk_resolve_slot      (trk_resolve_slot),
      .trk_resolve_qubit     (trk_resolve_qubit),
      .trk_slot_known        (trk_slot_known),
      .trk_slot_lost         (trk_slot_lost),
      .trk_slot_value        (trk_slot_value),
      .res_pop               (res_pop),
      .exe_meas_valid        (exe_meas_valid),
      .exe_meas_qubit        (exe_meas_qubit),
      .exe_meas_slot         (exe_meas_slot),
      .exe_meas_open         (exe_meas_open),
      .exe_close_valid       (exe_close_valid),
      .exe_cancel_valid      (exe_cancel_valid),
      .exe_abandon_valid     (exe_abandon_valid),
      .exe_start_valid       (exe_start_valid),
      .exe_horizon           (exe_horizon),
      .exe_shot_id           (exe_shot_id),
      .exe_idle              (exe_idle),
      .exe_running           (exe_running),
      .exe_waiting           (exe_waiting),
      .exe_error_flag        (exe_error_flag),
      .exe_done_flag         (exe_done_flag),
      .exe_start_pending     (exe_start_pending),
      .exe_pending_count     (exe_pending_count),
      .exe_done_pulse        (exe_done_pulse),
      .exe_error_pulse       (exe_error_pulse),
      .exe_error_pc          (exe_error_pc),
      .exe_error_cause       (exe_error_cause),
      .exe_recover_pulse     (exe_recover_pulse),
      .exe_shot_pulse        (exe_shot_pulse),
      .exe_branch_wait       (exe_branch_wait),
      .exe_stream_stall      (exe_stream_stall),
      .m_axis_evt_tvalid     (m_axis_evt_tvalid),
      .m_axis_evt_tready     (m_axis_evt_tready),
      .m_axis_evt_tdata      (m_axis_evt_tdata),
      .m_axis_evt_tlast      (m_axis_evt_tlast)
  );

  mpc_fbs_disc u_disc (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .ro_valid (ro_valid),
      .ro_qubit (ro_qubit),
      .ro_i     (ro_i),
      .ro_q     (ro_q),
      .reg_cal  (reg_cal),
      .dsc_valid(dsc_valid),
      .dsc_qubit(dsc_qubit),
      .dsc_state(dsc_state),
      .dsc_i    (dsc_i),
      .dsc_q    (dsc_q)
  );

  mpc_fbs_track u_track (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .dsc_valid        (dsc_valid),
      .dsc_qubit        (dsc_qubit),
      .dsc_state        (dsc_state),
      .dsc_i            (dsc_i),
      .dsc_q            (dsc_q),
      .exe_meas_valid   (exe_meas_valid),
      .exe_meas_qubit   (exe_meas_qubit),
      .exe_meas_slot    (exe_meas_slot),
      .exe_meas_open    (exe_meas_open),
      .exe_close_valid  (exe_close_valid),
      .exe_cancel_valid (exe_cancel_valid),
      .exe_abandon_valid(exe_abandon_valid),
      .exe_start_valid  (exe_start_valid),
      .exe_horizon      (exe_horizon),
      .exe_shot_id      (exe_shot_id),
      .reg_timeout      (reg_timeout),
      .trk_resolve_valid(trk_resolve_valid),
      .trk_resolve_slot (trk_resolve_slot),
      .trk_resolve_qubit(trk_resolve_qubit),
      .trk_slot_known   (trk_slot_known),
      .trk_slot_lost    (trk_slot_lost),
      .trk_slot_value   (trk_slot_value),
      .trk_rec_valid    (trk_rec_valid),
      .trk_rec_data     (trk_rec_data),
      .trk_rec_lost     (trk_rec_lost),
      .trk_rec_cancelled(trk_rec_cancelled),
      .trk_unexpected   (trk_unexpected)
  );

  mpc_fbs_result u_result (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .trk_rec_valid    (trk_rec_valid),
      .trk_rec_data     (trk_rec_data),
      .m_axis_res_tvalid(m_axis_res_tvalid),
      .m_axis_res_tready(m_axis_res_tready),
      .m_axis_res_tdata (m_axis_res_tdata),
      .res_pop          (res_pop)
  );

endmodule
