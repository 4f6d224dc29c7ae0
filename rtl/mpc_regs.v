module mpc_regs #(
    parameter SECOND_SECTION_EN = 1,
    parameter TRIM_EN = 1,
    parameter LOG_EN = 1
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
    reg_enable,
    reg_est_commit_req,
    reg_dec_commit_req,
    reg_flush,
    reg_coef,
    reg_shift,
    reg_bias,
    reg_lead,
    reg_cooldown,
    reg_defer_max,
    reg_budget,
    reg_c1,
    reg_c2,
    reg_trim_base,
    reg_trim_gain,
    reg_trim_shift,
    reg_trim_limit,
    reg_trip_en,
    reg_readout_except,
    reg_therm_limit,
    reg_trip_clear,
    reg_log_pop,
    reg_log_lost_clear,
    reg_time,
    irq,
    int_commit_go,
    adm_commit_go,
    int_dropping,
    int_in_layer,
    int_format_evt,
    pb_underrun_evt,
    pb_idle,
    pb_running,
    adm_admit_evt,
    adm_defer_evt,
    adm_abort_evt,
    trp_active,
    trp_set,
    trp_source,
    trp_over,
    trp_live,
    thm_model,
    thm_h1,
    thm_h2,
    thm_trim,
    est_lifetime,
    log_count,
    log_lost,
    log_head,
    log_write_evt,
    log_lost_evt
);

  `include "mpc_params.vh"
  `include "mpc_regmap.vh"

  localparam STAGE_E_W = NUM_STAGES * E_W;
  localparam COEF_TABLE_W = NUM_STAGES * NUM_CH * COEF_W;
  localparam BIAS_TABLE_W = NUM_STAGES * NUM_CLASS * BIAS_W;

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
  output wire reg_enable;
  output wire reg_est_commit_req;
  output wire reg_dec_commit_req;
  output wire reg_flush;
  output wire [COEF_TABLE_W-1:0] reg_coef;
  output wire [NUM_STAGES*SHIFT_W-1:0] reg_shift;
  output wire [BIAS_TABLE_W-1:0] reg_bias;
  output wire [LEAD_W-1:0] reg_lead;
  output wire [COOLDOWN_W-1:0] reg_cooldown;
  output wire [DEFER_W-1:0] reg_defer_max;
  output wire [STAGE_E_W-1:0] reg_budget;
  output wire [NUM_STAGES*FRAC_W-1:0] reg_c1;
  output wire [NUM_STAGES*FRAC_W-1:0] reg_c2;
  output wire [NUM_STAGES*CODE_W-1:0] reg_trim_base;
  output wire [NUM_STAGES*GAIN_W-1:0] reg_trim_gain;
  output wire [NUM_STAGES*SHIFT_W-1:0] reg_trim_shift;
  output wire [STAGE_E_W-1:0] reg_trim_limit;
  output wire [NUM_TRIP_SRC-1:0] reg_trip_en;
  output wire reg_readout_except;
  output wire [NUM_STAGES*CODE_W-1:0] reg_therm_limit;
  output wire reg_trip_clear;
  output wire reg_log_pop;
  output wire reg_log_lost_clear;
  output wire [TIME_W-1:0] reg_time;
  output wire irq;
  input wire int_commit_go;
  input wire adm_commit_go;
  input wire int_dropping;
  input wire int_in_layer;
  input wire int_format_evt;
  input wire pb_underrun_evt;
  input wire pb_idle;
  input wire pb_running;
  input wire adm_admit_evt;
  input wire adm_defer_evt;
  input wire adm_abort_evt;
  input wire trp_active;
  input wire trp_set;
  input wire [NUM_TRIP_SRC-1:0] trp_source;
  input wire [NUM_STAGES-1:0] trp_over;
  input wire [NUM_TRIP_SRC-1:0] trp_live;
  input wire [STAGE_E_W-1:0] thm_model;
  input wire [STAGE_E_W-1:0] thm_h1;
  input wire [STAGE_E_W-1:0] thm_h2;
  input wire [NUM_STAGES*TRIM_W-1:0] thm_trim;
  input wire [STAGE_E_W-1:0] est_lifetime;
  input wire [LOG_IDX_W:0] log_count;
  input wire [LOG_LOST_W-1:0] log_lost;
  input wire [LOG_ENTRY_W-1:0] log_head;
  input wire log_write_evt;
  input wire log_lost_evt;

  localparam NUM_COUNTERS = 6;
  localparam COUNTER_IDX_W = 3;
  localparam COEF_WORDS = NUM_STAGES * NUM_CH;
  localparam COEF_IDX_W = 8;
  localparam STAGE_OFS_W = 7;
  localparam STAGE_REL_W = STAGE_OFS_W + STAGE_IDX_W;
  localparam HI_W = E_W - APB_DATA_W;
  localparam HOLD_W = TRIM_W - APB_DATA_W;
  localparam TRIP_CTRL_W = 4;
  localparam [APB_ADDR_W-1:0] WORD_MASK = {{(APB_ADDR_W - 2) {1'b1}}, 2'b00};
  localparam [APB_ADDR_W-1:0] ADDR_STAGE_END = 12'h300;
  localparam [APB_ADDR_W-1:0] ADDR_COEF_END = 12'h800;
  localparam [APB_ADDR_W-1:0] ADDR_WORD = 12'h004;
  localparam [TRIP_CTRL_W-1:0] RESET_TRIP_CTRL = 4'h7;

  // apb phases
  reg reg_ready_q;
  reg [APB_ADDR_W-1:0] reg_addr_q;
  reg reg_write_q;
  reg reg_error_q;
  reg [APB_DATA_W-1:0] reg_rdata_q;
  reg [HOLD_W-1:0] reg_hold_q;

  // setup-phase capture repeats while pready is low so a transfer started in reset completes
  wire reg_capture = psel & (~penable | ~reg_ready_q);
  wire reg_access = psel & penable & reg_ready_q;

  // control and status
  reg reg_enable_q;
  reg reg_flush_q;
  reg reg_trip_clear_q;
  reg reg_log_pop_q;
  reg reg_log_lost_clear_q;
  reg [NUM_IRQ-1:0] reg_irq_status_q;
  reg [NUM_IRQ-1:0] reg_irq_enable_q;
  reg reg_irq_q;
  reg [TRIP_CTRL_W-1:0] reg_trip_ctrl_q;
  reg [NUM_STAGES*CODE_W-1:0] reg_therm_limit_q;
  reg [TIME_W-1:0] reg_time_q;
  reg [NUM_COUNTERS*APB_DATA_W-1:0] reg_count_q;

  // commit state and shadow views for read-back
  wire reg_commit_pending;
  wire reg_commit_done;
  wire [LEAD_W-1:0] reg_lead_shadow;
  wire [COOLDOWN_W-1:0] reg_cooldown_shadow;
  wire [DEFER_W-1:0] reg_defer_max_shadow;
  wire [NUM_STAGES*SHIFT_W-1:0] reg_shift_shadow;
  wire [STAGE_E_W-1:0] reg_budget_shadow;
  wire [NUM_STAGES*FRAC_W-1:0] reg_c1_shadow;
  wire [NUM_STAGES*FRAC_W-1:0] reg_c2_shadow;
  wire [BIAS_TABLE_W-1:0] reg_bias_shadow;
  wire [NUM_STAGES*CODE_W-1:0] reg_trim_base_shadow;
  wire [NUM_STAGES*GAIN_W-1:0] reg_trim_gain_shadow;
  wire [NUM_STAGES*SHIFT_W-1:0] reg_trim_shift_shadow;
  wire [STAGE_E_W-1:0] reg_trim_limit_shadow;
  wire [COEF_TABLE_W-1:0] reg_coef_shadow;

  // removed features read zero
  wire reg_log_on = (LOG_EN != 0);
  wire [STAGE_E_W-1:0] reg_h2_view = (SECOND_SECTION_EN != 0) ? thm_h2 : {STAGE_E_W{1'b0}};
  wire [NUM_STAGES*TRIM_W-1:0] reg_trim_view =
      (TRIM_EN != 0) ? thm_trim : {(NUM_STAGES * TRIM_W) {1'b0}};
  wire [APB_DATA_W-1:0] reg_cap = {
    {(APB_DATA_W - 3) {1'b0}}, LOG_EN != 0, TRIM_EN != 0, SECOND_SECTION_EN != 0
  };

  // pprot is ignored
  wire reg_unused_prot = ^pprot;

  // read address decode
  wire [APB_ADDR_W-1:0] reg_rd_addr = paddr & WORD_MASK;
  wire [STAGE_REL_W-1:0] reg_rd_stage_rel =
      reg_rd_addr[STAGE_REL_W-1:0] - ADDR_STAGE_BASE[STAGE_REL_W-1:0];
  wire reg_rd_in_stage = (reg_rd_addr >= ADDR_STAGE_BASE) && (reg_rd_addr < ADDR_STAGE_END);
  wire [STAGE_IDX_W-1:0] reg_rd_stage = reg_rd_stage_rel[STAGE_OFS_W+:STAGE_IDX_W];
  wire [STAGE_OFS_W-1:0] reg_rd_ofs = reg_rd_stage_rel[STAGE_OFS_W-1:0];
  wire reg_rd_in_coef = (reg_rd_addr >= ADDR_COEF_BASE) && (reg_rd_addr < ADDR_COEF_END);
  wire [COEF_IDX_W-1:0] reg_rd_coef_idx =
      reg_rd_addr[2+:COEF_IDX_W] - ADDR_COEF_BASE[2+:COEF_IDX_W];
  // the hold keeps 17 bits for TRIM_HI sign extension, 48-bit values leave bit 16 clear
  wire [APB_DATA_W-1:0] reg_hold_ext = {{(APB_DATA_W - HOLD_W) {reg_hold_q[HOLD_W-1]}}, reg_hold_q};

  // read mux
  reg [APB_DATA_W-1:0] reg_rd_data;
  reg reg_rd_hit;
  reg reg_rd_shadowed;
  reg reg_rd_hold_load;
  reg [HOLD_W-1:0] reg_rd_hold;
  integer index;

  always @(*) begin
    reg_rd_data = {APB_DATA_W{1'b0}};
    reg_rd_hit = 1'b1;
    reg_rd_shadowed = 1'b0;
    reg_rd_hold_load = 1'b0;
    reg_rd_hold = {HOLD_W{1'b0}};
    if (reg_rd_in_coef) begin
      reg_rd_shadowed = 1'b1;
      reg_rd_data[COEF_W-1:0] = reg_coef_shadow[reg_rd_coef_idx*COEF_W+:COEF_W];
    end else if (reg_rd_in_stage) begin
      reg_rd_shadowed = (reg_rd_ofs <= OFS_TRIM_LIMIT_HI);
      case (reg_rd_ofs)
        OFS_BUDGET_LO: reg_rd_data = reg_budget_shadow[reg_rd_stage*E_W+:APB_DATA_W];
        OFS_BUDGET_HI: reg_rd_data[HI_W-1:0] = reg_budget_shadow[reg_rd_stage*E_W+APB_DATA_W+:HI_W];
        OFS_C1: reg_rd_data = reg_c1_shadow[reg_rd_stage*FRAC_W+:FRAC_W];
        OFS_C2: reg_rd_data = reg_c2_shadow[reg_rd_stage*FRAC_W+:FRAC_W];
        OFS_BIAS_XY:
        reg_rd_data[BIAS_W-1:0] = reg_bias_shadow[(reg_rd_stage*NUM_CLASS+CLASS_XY)*BIAS_W+:BIAS_W];
        OFS_BIAS_FLUX:
        reg_rd_data[BIAS_W-1:0] = reg_bias_shadow[(reg_rd_stage*NUM_CLASS+CLASS_FLUX)*BIAS_W+:BIAS_W];
        OFS_BIAS_RO:
        reg_rd_data[BIAS_W-1:0] = reg_bias_shadow[(reg_rd_stage*NUM_CLASS+CLASS_RO)*BIAS_W+:BIAS_W];
        OFS_TRIM_BASE: reg_rd_data[CODE_W-1:0] = reg_trim_base_shadow[reg_rd_stage*CODE_W+:CODE_W];
        OFS_TRIM_GAIN: reg_rd_data = reg_trim_gain_shadow[reg_rd_stage*GAIN_W+:GAIN_W];
        OFS_TRIM_SHIFT:
        reg_rd_data[SHIFT_W-1:0] = reg_trim_shift_shadow[reg_rd_stage*SHIFT_W+:SHIFT_W];
        OFS_TRIM_LIMIT_LO: reg_rd_data = reg_trim_limit_shadow[reg_rd_stage*E_W+:APB_DATA_W];
        OFS_TRIM_LIMIT_HI:
        reg_rd_data[HI_W-1:0] = reg_trim_limit_shadow[reg_rd_stage*E_W+APB_DATA_W+:HI_W];
        OFS_MODEL_LO: begin
          reg_rd_data = thm_model[reg_rd_stage*E_W+:APB_DATA_W];
          reg_rd_hold_load = 1'b1;
          reg_rd_hold[HI_W-1:0] = thm_model[reg_rd_stage*E_W+APB_DATA_W+:HI_W];
        end
        OFS_H1_LO: begin
          reg_rd_data = thm_h1[reg_rd_stage*E_W+:APB_DATA_W];
          reg_rd_hold_load = 1'b1;
          reg_rd_hold[HI_W-1:0] = thm_h1[reg_rd_stage*E_W+APB_DATA_W+:HI_W];
        end
        OFS_H2_LO: begin
          reg_rd_data = reg_h2_view[reg_rd_stage*E_W+:APB_DATA_W];
          reg_rd_hold_load = 1'b1;
          reg_rd_hold[HI_W-1:0] = reg_h2_view[reg_rd_stage*E_W+APB_DATA_W+:HI_W];
        end
        OFS_TRIM_LO: begin
          reg_rd_data = reg_trim_view[reg_rd_stage*TRIM_W+:APB_DATA_W];
          reg_rd_hold_load = 1'b1;
          reg_rd_hold = reg_trim_view[reg_rd_stage*TRIM_W+APB_DATA_W+:HOLD_W];
        end
        OFS_LIFETIME_LO: begin
          reg_rd_data = est_lifetime[reg_rd_stage*E_W+:APB_DATA_W];
          reg_rd_hold_load = 1'b1;
          reg_rd_hold[HI_W-1:0] = est_lifetime[reg_rd_stage*E_W+APB_DATA_W+:HI_W];
        end
        OFS_MODEL_HI, OFS_H1_HI, OFS_LIFETIME_HI: reg_rd_data = reg_hold_ext;
        OFS_H2_HI: if (SECOND_SECTION_EN != 0) reg_rd_data = reg_hold_ext;
        OFS_TRIM_HI: if (TRIM_EN != 0) reg_rd_data = reg_hold_ext;
        default: reg_rd_hit = 1'b0;
      endcase
    end else begin
      case (reg_rd_addr)
        ADDR_ID: reg_rd_data = ID_VALUE;
        ADDR_CAP: reg_rd_data = reg_cap;
        ADDR_CTRL: begin
          reg_rd_data[CTRL_ENABLE] = reg_enable_q;
          reg_rd_data[CTRL_COMMIT] = reg_commit_pending;
        end
        ADDR_STATUS: begin
          reg_rd_data[STATUS_TRIPPED] = trp_active;
          reg_rd_data[STATUS_COMMIT_PENDING] = reg_commit_pending;
          reg_rd_data[STATUS_DROPPING] = int_dropping;
          reg_rd_data[STATUS_IDLE] = pb_idle & ~int_in_layer;
          reg_rd_data[STATUS_RUNNING] = pb_running;
        end
        ADDR_IRQ_STATUS: reg_rd_data[NUM_IRQ-1:0] = reg_irq_status_q;
        ADDR_IRQ_ENABLE: reg_rd_data[NUM_IRQ-1:0] = reg_irq_enable_q;
        ADDR_TRIP_CTRL: reg_rd_data[TRIP_CTRL_W-1:0] = reg_trip_ctrl_q;
        ADDR_TRIP_STATUS: begin
          reg_rd_data[TRIP_STATUS_TRIPPED] = trp_active;
          reg_rd_data[TRIP_STATUS_SOURCE_LSB+:NUM_TRIP_SRC] = trp_source;
          reg_rd_data[TRIP_STATUS_OVER_LSB+:NUM_STAGES] = trp_over;
          reg_rd_data[TRIP_STATUS_LIVE_LSB+:NUM_TRIP_SRC] = trp_live;
        end
        ADDR_THERM_LIMIT0: reg_rd_data[CODE_W-1:0] = reg_therm_limit_q[0*CODE_W+:CODE_W];
        ADDR_THERM_LIMIT0 + ADDR_WORD:
        reg_rd_data[CODE_W-1:0] = reg_therm_limit_q[1*CODE_W+:CODE_W];
        ADDR_THERM_LIMIT0 + 2 * ADDR_WORD:
        reg_rd_data[CODE_W-1:0] = reg_therm_limit_q[2*CODE_W+:CODE_W];
        ADDR_THERM_LIMIT0 + 3 * ADDR_WORD:
        reg_rd_data[CODE_W-1:0] = reg_therm_limit_q[3*CODE_W+:CODE_W];
        ADDR_LEAD: begin
          reg_rd_shadowed = 1'b1;
          reg_rd_data[LEAD_W-1:0] = reg_lead_shadow;
        end
        ADDR_COOLDOWN: begin
          reg_rd_shadowed = 1'b1;
          reg_rd_data[COOLDOWN_W-1:0] = reg_cooldown_shadow;
        end
        ADDR_DEFER_MAX: begin
          reg_rd_shadowed = 1'b1;
          reg_rd_data[DEFER_W-1:0] = reg_defer_max_shadow;
        end
        ADDR_SHIFT: begin
          reg_rd_shadowed = 1'b1;
          for (index = 0; index < NUM_STAGES; index = index + 1) begin
            reg_rd_data[8*index+:SHIFT_W] = reg_shift_shadow[index*SHIFT_W+:SHIFT_W];
          end
        end
        ADDR_CNT_ADMITTED: reg_rd_data = reg_count_q[0*APB_DATA_W+:APB_DATA_W];
        ADDR_CNT_DEFERRED: reg_rd_data = reg_count_q[1*APB_DATA_W+:APB_DATA_W];
        ADDR_CNT_ABORTED: reg_rd_data = reg_count_q[2*APB_DATA_W+:APB_DATA_W];
        ADDR_CNT_UNDERRUN: reg_rd_data = reg_count_q[3*APB_DATA_W+:APB_DATA_W];
        ADDR_CNT_FORMAT: reg_rd_data = reg_count_q[4*APB_DATA_W+:APB_DATA_W];
        ADDR_CNT_TRIP: reg_rd_data = reg_count_q[5*APB_DATA_W+:APB_DATA_W];
        ADDR_LOG_STATUS: begin
          if (reg_log_on) begin
            reg_rd_data[LOG_IDX_W:0] = log_count;
            reg_rd_data[APB_DATA_W-1-:LOG_LOST_W] = log_lost;
          end
        end
        ADDR_LOG_POP: reg_rd_data = {APB_DATA_W{1'b0}};
        ADDR_LOG_DATA0: if (reg_log_on) reg_rd_data = log_head[0*APB_DATA_W+:APB_DATA_W];
        ADDR_LOG_DATA0 + ADDR_WORD:
        if (reg_log_on) reg_rd_data = log_head[1*APB_DATA_W+:APB_DATA_W];
        ADDR_LOG_DATA0 + 2 * ADDR_WORD:
        if (reg_log_on) reg_rd_data = log_head[2*APB_DATA_W+:APB_DATA_W];
        ADDR_LOG_DATA0 + 3 * ADDR_WORD:
        if (reg_log_on) reg_rd_data = log_head[3*APB_DATA_W+:APB_DATA_W];
        ADDR_TIME_LO: begin
          reg_rd_data = reg_time_q[APB_DATA_W-1:0];
          reg_rd_hold_load = 1'b1;
          reg_rd_hold[HI_W-1:0] = reg_time_q[TIME_W-1:APB_DATA_W];
        end
        ADDR_TIME_HI: reg_rd_data = reg_hold_ext;
        ADDR_VERSION: reg_rd_data = VERSION_VALUE;
        default: reg_rd_hit = 1'b0;
      endcase
    end
  end

  // read data, error and one-cycle requests are registered in the setup phase, so a pop
  // takes effect with the access and the next transfer already reads the new head
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ready_q <= 1'b0;
      reg_addr_q <= {APB_ADDR_W{1'b0}};
      reg_write_q <= 1'b0;
      reg_error_q <= 1'b0;
      reg_rdata_q <= {APB_DATA_W{1'b0}};
      reg_hold_q <= {HOLD_W{1'b0}};
      reg_trip_clear_q <= 1'b0;
      reg_log_pop_q <= 1'b0;
      reg_log_lost_clear_q <= 1'b0;
    end else begin
      reg_ready_q <= 1'b1;
      // a shadow write while a commit is pending is refused, so both copies see one set
      reg_error_q <= reg_capture & (~reg_rd_hit | (pwrite & reg_rd_shadowed & reg_commit_pending));
      reg_trip_clear_q <= reg_capture & pwrite & (reg_rd_addr == ADDR_TRIP_CTRL) &
          pstrb[TRIP_CTRL_CLEAR/8] & pwdata[TRIP_CTRL_CLEAR];
      reg_log_pop_q <= reg_capture & pwrite & (reg_rd_addr == ADDR_LOG_POP) & reg_log_on;
      reg_log_lost_clear_q <= reg_capture & pwrite & (reg_rd_addr == ADDR_LOG_STATUS) & reg_log_on;
      if (reg_capture) begin
        reg_addr_q  <= reg_rd_addr;
        reg_write_q <= pwrite;
        reg_rdata_q <= reg_rd_data;
      end
      if (reg_capture & ~pwrite & reg_rd_hold_load) begin
        reg_hold_q <= reg_rd_hold;
      end
    end
  end

  // write decode
  wire reg_wr = reg_access & reg_write_q & ~reg_error_q;
  wire [APB_DATA_W-1:0] reg_wr_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [APB_DATA_W-1:0] reg_wr_bits = pwdata & reg_wr_mask;
  wire [APB_DATA_W-1:0] reg_wr_keep = ~reg_wr_mask;

  wire [STAGE_REL_W-1:0] reg_wr_stage_rel =
      reg_addr_q[STAGE_REL_W-1:0] - ADDR_STAGE_BASE[STAGE_REL_W-1:0];
  wire reg_wr_in_stage = (reg_addr_q >= ADDR_STAGE_BASE) && (reg_addr_q < ADDR_STAGE_END);
  wire [STAGE_IDX_W-1:0] reg_wr_stage = reg_wr_stage_rel[STAGE_OFS_W+:STAGE_IDX_W];
  wire [STAGE_OFS_W-1:0] reg_wr_ofs = reg_wr_stage_rel[STAGE_OFS_W-1:0];
  wire [NUM_STAGES-1:0] reg_wr_stage_sel =
      {{(NUM_STAGES - 1) {1'b0}}, reg_wr & reg_wr_in_stage} << reg_wr_stage;

  wire reg_wr_in_coef = (reg_addr_q >= ADDR_COEF_BASE) && (reg_addr_q < ADDR_COEF_END);
  wire [COEF_IDX_W-1:0] reg_wr_coef_idx = reg_addr_q[2+:COEF_IDX_W] - ADDR_COEF_BASE[2+:COEF_IDX_W];
  wire [COEF_WORDS-1:0] reg_wr_coef_sel =
      {{(COEF_WORDS - 1) {1'b0}}, reg_wr & reg_wr_in_coef} << reg_wr_coef_idx;

  wire reg_wr_in_count = (reg_addr_q >= ADDR_CNT_ADMITTED) && (reg_addr_q <= ADDR_CNT_TRIP);
  wire [COUNTER_IDX_W-1:0] reg_wr_count_idx =
      reg_addr_q[2+:COUNTER_IDX_W] - ADDR_CNT_ADMITTED[2+:COUNTER_IDX_W];
  wire [NUM_COUNTERS-1:0] reg_wr_count_sel =
      {{(NUM_COUNTERS - 1) {1'b0}}, reg_wr & reg_wr_in_count} << reg_wr_count_idx;

  wire reg_wr_ctrl = reg_wr & (reg_addr_q == ADDR_CTRL) & pstrb[0];
  wire reg_wr_commit = reg_wr_ctrl & pwdata[CTRL_COMMIT];
  wire reg_wr_irq_status = reg_wr & (reg_addr_q == ADDR_IRQ_STATUS);
  wire reg_wr_irq_enable = reg_wr & (reg_addr_q == ADDR_IRQ_ENABLE);
  wire reg_wr_trip_ctrl = reg_wr & (reg_addr_q == ADDR_TRIP_CTRL);
  wire reg_wr_lead = reg_wr & (reg_addr_q == ADDR_LEAD);
  wire reg_wr_cooldown = reg_wr & (reg_addr_q == ADDR_COOLDOWN);
  wire reg_wr_defer_max = reg_wr & (reg_addr_q == ADDR_DEFER_MAX);
  wire reg_wr_shift = reg_wr & (reg_addr_q == ADDR_SHIFT);
  wire reg_wr_therm_limit = reg_wr & (reg_addr_q >= ADDR_THERM_LIMIT0) & (reg_addr_q < ADDR_LEAD);
  wire [STAGE_IDX_W-1:0] reg_wr_therm_stage = reg_addr_q[2+:STAGE_IDX_W];

  // interrupts
  wire [NUM_IRQ-1:0] reg_irq_set;
  assign reg_irq_set[IRQ_DEFER] = adm_defer_evt;
  assign reg_irq_set[IRQ_ABORT] = adm_abort_evt;
  assign reg_irq_set[IRQ_TRIP] = trp_set;
  assign reg_irq_set[IRQ_UNDERRUN] = pb_underrun_evt;
  assign reg_irq_set[IRQ_FORMAT] = int_format_evt;
  assign reg_irq_set[IRQ_LOG] = log_write_evt;
  assign reg_irq_set[IRQ_LOG_LOST] = log_lost_evt;
  assign reg_irq_set[IRQ_COMMIT_DONE] = reg_commit_done;

  wire [NUM_IRQ-1:0] reg_irq_clear = reg_wr_irq_status ? reg_wr_bits[NUM_IRQ-1:0] : {NUM_IRQ{1'b0}};
  wire [NUM_IRQ-1:0] reg_irq_status_d = (reg_irq_status_q & ~reg_irq_clear) | reg_irq_set;
  wire [NUM_IRQ-1:0] reg_irq_enable_d = reg_wr_irq_enable ?
      (reg_irq_enable_q & reg_wr_keep[NUM_IRQ-1:0]) | reg_wr_bits[NUM_IRQ-1:0] : reg_irq_enable_q;

  // control, interrupts, trip and time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_enable_q <= 1'b1;
      reg_flush_q <= 1'b0;
      reg_irq_status_q <= {NUM_IRQ{1'b0}};
      reg_irq_enable_q <= {NUM_IRQ{1'b0}};
      reg_irq_q <= 1'b0;
      reg_trip_ctrl_q <= RESET_TRIP_CTRL;
      reg_therm_limit_q <= {NUM_STAGES{RESET_THERM_LIMIT}};
      reg_time_q <= {TIME_W{1'b0}};
    end else begin
      if (reg_wr_ctrl) begin
        reg_enable_q <= pwdata[CTRL_ENABLE];
      end
      reg_flush_q <= reg_wr_ctrl & pwdata[CTRL_FLUSH];

      reg_irq_status_q <= reg_irq_status_d;
      reg_irq_enable_q <= reg_irq_enable_d;
      reg_irq_q <= |(reg_irq_status_d & reg_irq_enable_d);

      if (reg_wr_trip_ctrl) begin
        reg_trip_ctrl_q <= (reg_trip_ctrl_q & reg_wr_keep[TRIP_CTRL_W-1:0]) |
            reg_wr_bits[TRIP_CTRL_W-1:0];
      end
      if (reg_wr_therm_limit) begin
        reg_therm_limit_q[reg_wr_therm_stage*CODE_W+:CODE_W] <=
            (reg_therm_limit_q[reg_wr_therm_stage*CODE_W+:CODE_W] & reg_wr_keep[CODE_W-1:0]) |
            reg_wr_bits[CODE_W-1:0];
      end

      reg_time_q <= reg_time_q + 1'b1;
    end
  end

  // event counters, a write clears and a same-cycle event then counts
  wire [NUM_COUNTERS-1:0] reg_count_evt = {
    trp_set, int_format_evt, pb_underrun_evt, adm_abort_evt, adm_defer_evt, adm_admit_evt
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

  // shadowed parameters and commit
  mpc_shadow #(
      .SECOND_SECTION_EN(SECOND_SECTION_EN),
      .TRIM_EN          (TRIM_EN)
  ) u_shadow (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_wr_bits          (reg_wr_bits),
      .reg_wr_keep          (reg_wr_keep),
      .reg_wr_lead          (reg_wr_lead),
      .reg_wr_cooldown      (reg_wr_cooldown),
      .reg_wr_defer_max     (reg_wr_defer_max),
      .reg_wr_shift         (reg_wr_shift),
      .reg_wr_stage_sel     (reg_wr_stage_sel),
      .reg_wr_ofs           (reg_wr_ofs),
      .reg_wr_coef_sel      (reg_wr_coef_sel),
      .reg_commit_write     (reg_wr_commit),
      .int_commit_go        (int_commit_go),
      .adm_commit_go        (adm_commit_go),
      .reg_commit_pending   (reg_commit_pending),
      .reg_commit_done      (reg_commit_done),
      .reg_est_commit_req   (reg_est_commit_req),
      .reg_dec_commit_req   (reg_dec_commit_req),
      .reg_lead_shadow      (reg_lead_shadow),
      .reg_cooldown_shadow  (reg_cooldown_shadow),
      .reg_defer_max_shadow (reg_defer_max_shadow),
      .reg_shift_shadow     (reg_shift_shadow),
      .reg_budget_shadow    (reg_budget_shadow),
      .reg_c1_shadow        (reg_c1_shadow),
      .reg_c2_shadow        (reg_c2_shadow),
      .reg_bias_shadow      (reg_bias_shadow),
      .reg_trim_base_shadow (reg_trim_base_shadow),
      .reg_trim_gain_shadow (reg_trim_gain_shadow),
      .reg_trim_shift_shadow(reg_trim_shift_shadow),
      .reg_trim_limit_shadow(reg_trim_limit_shadow),
      .reg_coef_shadow      (reg_coef_shadow),
      .reg_coef             (reg_coef),
      .reg_shift            (reg_shift),
      .reg_bias             (reg_bias),
      .reg_lead             (reg_lead),
      .reg_cooldown         (reg_cooldown),
      .reg_defer_max        (reg_defer_max),
      .reg_budget           (reg_budget),
      .reg_c1               (reg_c1),
      .reg_c2               (reg_c2),
      .reg_trim_base        (reg_trim_base),
      .reg_trim_gain        (reg_trim_gain),
      .reg_trim_shift       (reg_trim_shift),
      .reg_trim_limit       (reg_trim_limit)
  );

  // outputs
  assign prdata = reg_rdata_q;
  assign pready = reg_ready_q;
  assign pslverr = reg_error_q;
  assign reg_enable = reg_enable_q;
  assign reg_flush = reg_flush_q;
  assign reg_trip_en = reg_trip_ctrl_q[NUM_TRIP_SRC-1:0];
  assign reg_readout_except = reg_trip_ctrl_q[TRIP_CTRL_READOUT_EXCEPT];
  assign reg_therm_limit = reg_therm_limit_q;
  assign reg_trip_clear = reg_trip_clear_q;
  assign reg_log_pop = reg_log_pop_q;
  assign reg_log_lost_clear = reg_log_lost_clear_q;
  assign reg_time = reg_time_q;
  assign irq = reg_irq_q;

endmodule
