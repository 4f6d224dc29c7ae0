module mpc_shadow #(
    parameter SECOND_SECTION_EN = 1,
    parameter TRIM_EN = 1
) (
    clk,
    rst_n,
    reg_wr_bits,
    reg_wr_keep,
    reg_wr_lead,
    reg_wr_cooldown,
    reg_wr_defer_max,
    reg_wr_shift,
    reg_wr_stage_sel,
    reg_wr_ofs,
    reg_wr_coef_sel,
    reg_commit_write,
    int_commit_go,
    adm_commit_go,
    reg_commit_pending,
    reg_commit_done,
    reg_est_commit_req,
    reg_dec_commit_req,
    reg_lead_shadow,
    reg_cooldown_shadow,
    reg_defer_max_shadow,
    reg_shift_shadow,
    reg_budget_shadow,
    reg_c1_shadow,
    reg_c2_shadow,
    reg_bias_shadow,
    reg_trim_base_shadow,
    reg_trim_gain_shadow,
    reg_trim_shift_shadow,
    reg_trim_limit_shadow,
    reg_coef_shadow,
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
    reg_trim_limit
);

  `include "mpc_params.vh"
  `include "mpc_regmap.vh"

  localparam STAGE_E_W = NUM_STAGES * E_W;
  localparam COEF_WORDS = NUM_STAGES * NUM_CH;
  localparam COEF_TABLE_W = COEF_WORDS * COEF_W;
  localparam BIAS_TABLE_W = NUM_STAGES * NUM_CLASS * BIAS_W;
  localparam STAGE_OFS_W = 7;
  localparam HI_W = E_W - APB_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire [APB_DATA_W-1:0] reg_wr_bits;
  input wire [APB_DATA_W-1:0] reg_wr_keep;
  input wire reg_wr_lead;
  input wire reg_wr_cooldown;
  input wire reg_wr_defer_max;
  input wire reg_wr_shift;
  input wire [NUM_STAGES-1:0] reg_wr_stage_sel;
  input wire [STAGE_OFS_W-1:0] reg_wr_ofs;
  input wire [COEF_WORDS-1:0] reg_wr_coef_sel;
  input wire reg_commit_write;
  input wire int_commit_go;
  input wire adm_commit_go;
  output wire reg_commit_pending;
  output wire reg_commit_done;
  output wire reg_est_commit_req;
  output wire reg_dec_commit_req;
  output wire [LEAD_W-1:0] reg_lead_shadow;
  output wire [COOLDOWN_W-1:0] reg_cooldown_shadow;
  output wire [DEFER_W-1:0] reg_defer_max_shadow;
  output wire [NUM_STAGES*SHIFT_W-1:0] reg_shift_shadow;
  output wire [STAGE_E_W-1:0] reg_budget_shadow;
  output wire [NUM_STAGES*FRAC_W-1:0] reg_c1_shadow;
  output wire [NUM_STAGES*FRAC_W-1:0] reg_c2_shadow;
  output wire [BIAS_TABLE_W-1:0] reg_bias_shadow;
  output wire [NUM_STAGES*CODE_W-1:0] reg_trim_base_shadow;
  output wire [NUM_STAGES*GAIN_W-1:0] reg_trim_gain_shadow;
  output wire [NUM_STAGES*SHIFT_W-1:0] reg_trim_shift_shadow;
  output wire [STAGE_E_W-1:0] reg_trim_limit_shadow;
  output wire [COEF_TABLE_W-1:0] reg_coef_shadow;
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

  integer index;

  // commit requests, one per group
  reg reg_est_req_q;
  reg reg_dec_req_q;

  wire reg_pending = reg_est_req_q | reg_dec_req_q;
  wire reg_commit_start = reg_commit_write & ~reg_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_est_req_q <= 1'b0;
      reg_dec_req_q <= 1'b0;
    end else begin
      if (int_commit_go) begin
        reg_est_req_q <= 1'b0;
      end else if (reg_commit_start) begin
        reg_est_req_q <= 1'b1;
      end
      if (adm_commit_go) begin
        reg_dec_req_q <= 1'b0;
      end else if (reg_commit_start) begin
        reg_dec_req_q <= 1'b1;
      end
    end
  end

  // done with the later of the two copies
  assign reg_commit_done = reg_pending & (~reg_est_req_q | int_commit_go) &
                           (~reg_dec_req_q | adm_commit_go);

  // global registers
  reg [LEAD_W-1:0] reg_lead_shadow_q;
  reg [LEAD_W-1:0] reg_lead_q;
  reg [COOLDOWN_W-1:0] reg_cooldown_shadow_q;
  reg [COOLDOWN_W-1:0] reg_cooldown_q;
  reg [DEFER_W-1:0] reg_defer_max_shadow_q;
  reg [DEFER_W-1:0] reg_defer_max_q;
  reg [NUM_STAGES*SHIFT_W-1:0] reg_shift_shadow_q;
  reg [NUM_STAGES*SHIFT_W-1:0] reg_shift_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_lead_shadow_q <= RESET_LEAD;
      reg_lead_q <= RESET_LEAD;
      reg_cooldown_shadow_q <= RESET_COOLDOWN;
      reg_cooldown_q <= RESET_COOLDOWN;
      reg_defer_max_shadow_q <= RESET_DEFER_MAX;
      reg_defer_max_q <= RESET_DEFER_MAX;
      reg_shift_shadow_q <= {(NUM_STAGES * SHIFT_W) {1'b0}};
      reg_shift_q <= {(NUM_STAGES * SHIFT_W) {1'b0}};
    end else begin
      if (reg_wr_lead) begin
        reg_lead_shadow_q <= (reg_lead_shadow_q & reg_wr_keep[LEAD_W-1:0]) | reg_wr_bits[LEAD_W-1:0];
      end
      if (reg_wr_cooldown) begin
        reg_cooldown_shadow_q <= (reg_cooldown_shadow_q & reg_wr_keep[COOLDOWN_W-1:0]) |
            reg_wr_bits[COOLDOWN_W-1:0];
      end
      if (reg_wr_defer_max) begin
        reg_defer_max_shadow_q <= (reg_defer_max_shadow_q & reg_wr_keep[DEFER_W-1:0]) |
            reg_wr_bits[DEFER_W-1:0];
      end
      if (reg_wr_shift) begin
        for (index = 0; index < NUM_STAGES; index = index + 1) begin
          reg_shift_shadow_q[index*SHIFT_W+:SHIFT_W] <=
              (reg_shift_shadow_q[index*SHIFT_W+:SHIFT_W] & reg_wr_keep[8*index+:SHIFT_W]) |
              reg_wr_bits[8*index+:SHIFT_W];
        end
      end
      if (int_commit_go) begin
        reg_lead_q  <= reg_lead_shadow_q;
        reg_shift_q <= reg_shift_shadow_q;
      end
      if (adm_commit_go) begin
        reg_cooldown_q  <= reg_cooldown_shadow_q;
        reg_defer_max_q <= reg_defer_max_shadow_q;
      end
    end
  end

  // per-stage registers
  genvar stage;
  generate
    for (stage = 0; stage < NUM_STAGES; stage = stage + 1) begin : g_stage
      wire wr_budget_lo = reg_wr_stage_sel[stage] & (reg_wr_ofs == OFS_BUDGET_LO);
      wire wr_budget_hi = reg_wr_stage_sel[stage] & (reg_wr_ofs == OFS_BUDGET_HI);
      wire wr_c1 = reg_wr_stage_sel[stage] & (reg_wr_ofs == OFS_C1);
      wire wr_bias_xy = reg_wr_stage_sel[stage] & (reg_wr_ofs == OFS_BIAS_XY);
      wire wr_bias_flux = reg_wr_stage_sel[stage] & (reg_wr_ofs == OFS_BIAS_FLUX);
      wire wr_bias_ro = reg_wr_stage_sel[stage] & (reg_wr_ofs == OFS_BIAS_RO);

      reg [E_W-1:0] reg_budget_shadow_q;
      reg [E_W-1:0] reg_budget_q;
      reg [FRAC_W-1:0] reg_c1_shadow_q;
      reg [FRAC_W-1:0] reg_c1_q;
      reg [NUM_CLASS*BIAS_W-1:0] reg_bias_shadow_q;
      reg [NUM_CLASS*BIAS_W-1:0] reg_bias_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_budget_shadow_q <= E_MAX;
          reg_budget_q <= E_MAX;
          reg_c1_shadow_q <= {FRAC_W{1'b0}};
          reg_c1_q <= {FRAC_W{1'b0}};
          reg_bias_shadow_q <= {(NUM_CLASS * BIAS_W) {1'b0}};
          reg_bias_q <= {(NUM_CLASS * BIAS_W) {1'b0}};
        end else begin
          if (wr_budget_lo) begin
            reg_budget_shadow_q[APB_DATA_W-1:0] <= (reg_budget_shadow_q[APB_DATA_W-1:0] & reg_wr_keep) |
                reg_wr_bits;
          end
          if (wr_budget_hi) begin
            reg_budget_shadow_q[E_W-1:APB_DATA_W] <=
                (reg_budget_shadow_q[E_W-1:APB_DATA_W] & reg_wr_keep[HI_W-1:0]) | reg_wr_bits[HI_W-1:0];
          end
          if (wr_c1) begin
            reg_c1_shadow_q <= (reg_c1_shadow_q & reg_wr_keep) | reg_wr_bits;
          end
          if (wr_bias_xy) begin
            reg_bias_shadow_q[CLASS_XY*BIAS_W+:BIAS_W] <=
                (reg_bias_shadow_q[CLASS_XY*BIAS_W+:BIAS_W] & reg_wr_keep[BIAS_W-1:0]) |
                reg_wr_bits[BIAS_W-1:0];
          end
          if (wr_bias_flux) begin
            reg_bias_shadow_q[CLASS_FLUX*BIAS_W+:BIAS_W] <=
                (reg_bias_shadow_q[CLASS_FLUX*BIAS_W+:BIAS_W] & reg_wr_keep[BIAS_W-1:0]) |
                reg_wr_bits[BIAS_W-1:0];
          end
          if (wr_bias_ro) begin
            reg_bias_shadow_q[CLASS_RO*BIAS_W+:BIAS_W] <=
                (reg_bias_shadow_q[CLASS_RO*BIAS_W+:BIAS_W] & reg_wr_keep[BIAS_W-1:0]) |
                reg_wr_bits[BIAS_W-1:0];
          end
          if (int_commit_go) begin
            reg_bias_q <= reg_bias_shadow_q;
          end
          if (adm_commit_go) begin
            reg_budget_q <= reg_budget_shadow_q;
            reg_c1_q <= reg_c1_shadow_q;
          end
        end
      end

      assign reg_budget_shadow[stage*E_W+:E_W] = reg_budget_shadow_q;
      assign reg_budget[stage*E_W+:E_W] = reg_budget_q;
      assign reg_c1_shadow[stage*FRAC_W+:FRAC_W] = reg_c1_shadow_q;
      assign reg_c1[stage*FRAC_W+:FRAC_W] = reg_c1_q;
      assign reg_bias_shadow[stage*NUM_CLASS*BIAS_W+:NUM_CLASS*BIAS_W] = reg_bias_shadow_q;
      assign reg_bias[stage*NUM_CLASS*BIAS_W+:NUM_CLASS*BIAS_W] = reg_bias_q;

      // second section on stages 2 and 3 only
      if ((SECOND_SECTION_EN != 0) && (stage >= 2)) begin : g_c2
        wire wr_c2 = reg_wr_stage_sel[stage] & (reg_wr_ofs == OFS_C2);
        reg [FRAC_W-1:0] reg_c2_shadow_q;
        reg [FRAC_W-1:0] reg_c2_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            reg_c2_shadow_q <= {FRAC_W{1'b0}};
            reg_c2_q <= {FRAC_W{1'b0}};
          end else begin
            if (wr_c2) begin
              reg_c2_shadow_q <= (reg_c2_shadow_q & reg_wr_keep) | reg_wr_bits;
            end
            if (adm_commit_go) begin
              reg_c2_q <= reg_c2_shadow_q;
            end
          end
        end

        assign reg_c2_shadow[stage*FRAC_W+:FRAC_W] = reg_c2_shadow_q;
        assign reg_c2[stage*FRAC_W+:FRAC_W] = reg_c2_q;
      end else begin : g_no_c2
        assign reg_c2_shadow[stage*FRAC_W+:FRAC_W] = {FRAC_W{1'b0}};
        assign reg_c2[stage*FRAC_W+:FRAC_W] = {FRAC_W{1'b0}};
      end

      if (TRIM_EN != 0) begin : g_trim
        wire wr_base = reg_wr_stage_sel[stage] & (reg_wr_ofs == OFS_TRIM_BASE);
        wire wr_gain = reg_wr_stage_sel[stage] & (reg_wr_ofs == OFS_TRIM_GAIN);
        wire wr_shift = reg_wr_stage_sel[stage] & (reg_wr_ofs == OFS_TRIM_SHIFT);
        wire wr_limit_lo = reg_wr_stage_sel[stage] & (reg_wr_ofs == OFS_TRIM_LIMIT_LO);
        wire wr_limit_hi = reg_wr_stage_sel[stage] & (reg_wr_ofs == OFS_TRIM_LIMIT_HI);
        reg [CODE_W-1:0] reg_trim_base_shadow_q;
        reg [CODE_W-1:0] reg_trim_base_q;
        reg [GAIN_W-1:0] reg_trim_gain_shadow_q;
        reg [GAIN_W-1:0] reg_trim_gain_q;
        reg [SHIFT_W-1:0] reg_trim_shift_shadow_q;
        reg [SHIFT_W-1:0] reg_trim_shift_q;
        reg [E_W-1:0] reg_trim_limit_shadow_q;
        reg [E_W-1:0] reg_trim_limit_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            reg_trim_base_shadow_q <= {CODE_W{1'b0}};
            reg_trim_base_q <= {CODE_W{1'b0}};
            reg_trim_gain_shadow_q <= {GAIN_W{1'b0}};
            reg_trim_gain_q <= {GAIN_W{1'b0}};
            reg_trim_shift_shadow_q <= {SHIFT_W{1'b0}};
            reg_trim_shift_q <= {SHIFT_W{1'b0}};
            reg_trim_limit_shadow_q <= {E_W{1'b0}};
            reg_trim_limit_q <= {E_W{1'b0}};
          end else begin
            if (wr_base) begin
              reg_trim_base_shadow_q <= (reg_trim_base_shadow_q & reg_wr_keep[CODE_W-1:0]) | reg_wr_bits[CODE_W-1:0];
            end
            if (wr_gain) begin
              reg_trim_gain_shadow_q <= (reg_trim_gain_shadow_q & reg_wr_keep) | reg_wr_bits;
            end
            if (wr_shift) begin
              reg_trim_shift_shadow_q <= (reg_trim_shift_shadow_q & reg_wr_keep[SHIFT_W-1:0]) |
                  reg_wr_bits[SHIFT_W-1:0];
            end
            if (wr_limit_lo) begin
              reg_trim_limit_shadow_q[APB_DATA_W-1:0] <= (reg_trim_limit_shadow_q[APB_DATA_W-1:0] & reg_wr_keep) |
                  reg_wr_bits;
            end
            if (wr_limit_hi) begin
              reg_trim_limit_shadow_q[E_W-1:APB_DATA_W] <=
                  (reg_trim_limit_shadow_q[E_W-1:APB_DATA_W] & reg_wr_keep[HI_W-1:0]) |
                  reg_wr_bits[HI_W-1:0];
            end
            if (adm_commit_go) begin
              reg_trim_base_q  <= reg_trim_base_shadow_q;
              reg_trim_gain_q  <= reg_trim_gain_shadow_q;
              reg_trim_shift_q <= reg_trim_shift_shadow_q;
              reg_trim_limit_q <= reg_trim_limit_shadow_q;
            end
          end
        end

        assign reg_trim_base_shadow[stage*CODE_W+:CODE_W] = reg_trim_base_shadow_q;
        assign reg_trim_base[stage*CODE_W+:CODE_W] = reg_trim_base_q;
        assign reg_trim_gain_shadow[stage*GAIN_W+:GAIN_W] = reg_trim_gain_shadow_q;
        assign reg_trim_gain[stage*GAIN_W+:GAIN_W] = reg_trim_gain_q;
        assign reg_trim_shift_shadow[stage*SHIFT_W+:SHIFT_W] = reg_trim_shift_shadow_q;
        assign reg_trim_shift[stage*SHIFT_W+:SHIFT_W] = reg_trim_shift_q;
        assign reg_trim_limit_shadow[stage*E_W+:E_W] = reg_trim_limit_shadow_q;
        assign reg_trim_limit[stage*E_W+:E_W] = reg_trim_limit_q;
      end else begin : g_no_trim
        assign reg_trim_base_shadow[stage*CODE_W+:CODE_W] = {CODE_W{1'b0}};
        assign reg_trim_base[stage*CODE_W+:CODE_W] = {CODE_W{1'b0}};
        assign reg_trim_gain_shadow[stage*GAIN_W+:GAIN_W] = {GAIN_W{1'b0}};
        assign reg_trim_gain[stage*GAIN_W+:GAIN_W] = {GAIN_W{1'b0}};
        assign reg_trim_shift_shadow[stage*SHIFT_W+:SHIFT_W] = {SHIFT_W{1'b0}};
        assign reg_trim_shift[stage*SHIFT_W+:SHIFT_W] = {SHIFT_W{1'b0}};
        assign reg_trim_limit_shadow[stage*E_W+:E_W] = {E_W{1'b0}};
        assign reg_trim_limit[stage*E_W+:E_W] = {E_W{1'b0}};
      end
    end
  endgenerate

  // coefficient table
  genvar word;
  generate
    for (word = 0; word < COEF_WORDS; word = word + 1) begin : g_coef
      reg [COEF_W-1:0] reg_coef_shadow_q;
      reg [COEF_W-1:0] reg_coef_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_coef_shadow_q <= {COEF_W{1'b0}};
          reg_coef_q <= {COEF_W{1'b0}};
        end else begin
          if (reg_wr_coef_sel[word]) begin
            reg_coef_shadow_q <= (reg_coef_shadow_q & reg_wr_keep[COEF_W-1:0]) | reg_wr_bits[COEF_W-1:0];
          end
          if (int_commit_go) begin
            reg_coef_q <= reg_coef_shadow_q;
          end
        end
      end

      assign reg_coef_shadow[word*COEF_W+:COEF_W] = reg_coef_shadow_q;
      assign reg_coef[word*COEF_W+:COEF_W] = reg_coef_q;
    end
  endgenerate

  // outputs
  assign reg_commit_pending = reg_pending;
  assign reg_est_commit_req = reg_est_req_q;
  assign reg_dec_commit_req = reg_dec_req_q;
  assign reg_lead_shadow = reg_lead_shadow_q;
  assign reg_cooldown_shadow = reg_cooldown_shadow_q;
  assign reg_defer_max_shadow = reg_defer_max_shadow_q;
  assign reg_shift_shadow = reg_shift_shadow_q;
  assign reg_lead = reg_lead_q;
  assign reg_shift = reg_shift_q;
  assign reg_cooldown = reg_cooldown_q;
  assign reg_defer_max = reg_defer_max_q;

endmodule
