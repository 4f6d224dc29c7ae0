module mpc_thermal #(
    parameter SECOND_SECTION_EN = 1,
    parameter TRIM_EN = 1
) (
    clk,
    rst_n,
    adm_dep_pulse,
    gen_power_en,
    therm_valid,
    therm_stage,
    therm_code,
    reg_c1,
    reg_c2,
    reg_bias,
    reg_trim_base,
    reg_trim_gain,
    reg_trim_shift,
    reg_trim_limit,
    thm_model,
    thm_pend,
    thm_publish,
    thm_bias_valid,
    thm_bias_dep,
    thm_h1,
    thm_h2,
    thm_trim
);

  `include "mpc_params.vh"

  localparam STAGE_E_W = NUM_STAGES * E_W;
  localparam BIAS_TABLE_W = NUM_STAGES * NUM_CLASS * BIAS_W;
  localparam POP_XY_W = 6;
  localparam POP_FLUX_W = 5;
  localparam POP_RO_W = 4;
  localparam AWAKE_W = WINDOW_LOG2 + POP_XY_W;
  localparam [WINDOW_LOG2-1:0] LAST_CYCLE = {WINDOW_LOG2{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [STAGE_E_W-1:0] adm_dep_pulse;
  input wire [NUM_CH-1:0] gen_power_en;
  input wire therm_valid;
  input wire [STAGE_IDX_W-1:0] therm_stage;
  input wire [CODE_W-1:0] therm_code;
  input wire [NUM_STAGES*FRAC_W-1:0] reg_c1;
  input wire [NUM_STAGES*FRAC_W-1:0] reg_c2;
  input wire [BIAS_TABLE_W-1:0] reg_bias;
  input wire [NUM_STAGES*CODE_W-1:0] reg_trim_base;
  input wire [NUM_STAGES*GAIN_W-1:0] reg_trim_gain;
  input wire [NUM_STAGES*SHIFT_W-1:0] reg_trim_shift;
  input wire [STAGE_E_W-1:0] reg_trim_limit;
  output wire [STAGE_E_W-1:0] thm_model;
  output wire [STAGE_E_W-1:0] thm_pend;
  output wire thm_publish;
  output wire thm_bias_valid;
  output wire [STAGE_E_W-1:0] thm_bias_dep;
  output wire [STAGE_E_W-1:0] thm_h1;
  output wire [STAGE_E_W-1:0] thm_h2;
  output wire [NUM_STAGES*TRIM_W-1:0] thm_trim;

  reg [WINDOW_LOG2-1:0] thm_cycle_q;
  reg thm_pass_valid_q;

  // awake counts
  reg [POP_XY_W-1:0] thm_pop_xy_s1;
  reg [POP_FLUX_W-1:0] thm_pop_flux_s1;
  reg [POP_RO_W-1:0] thm_pop_ro_s1;
  reg [AWAKE_W-1:0] thm_awake_xy_q;
  reg [AWAKE_W-1:0] thm_awake_flux_q;
  reg [AWAKE_W-1:0] thm_awake_ro_q;
  reg [AWAKE_W-1:0] thm_awake_xy_proc_q;
  reg [AWAKE_W-1:0] thm_awake_flux_proc_q;
  reg [AWAKE_W-1:0] thm_awake_ro_proc_q;

  reg [POP_XY_W-1:0] pop_xy;
  reg [POP_FLUX_W-1:0] pop_flux;
  reg [POP_RO_W-1:0] pop_ro;
  integer ch;

  wire window_close = (thm_cycle_q == LAST_CYCLE);
  wire [NUM_STAGES-1:0] stage_bias_valid;
  wire [NUM_STAGES-1:0] stage_publish;

  // window counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thm_cycle_q <= {WINDOW_LOG2{1'b0}};
      thm_pass_valid_q <= 1'b0;
    end else begin
      thm_cycle_q <= thm_cycle_q + 1'b1;
      if (window_close) begin
        thm_pass_valid_q <= 1'b1;
      end
    end
  end

  always @(*) begin
    pop_xy   = {POP_XY_W{1'b0}};
    pop_flux = {POP_FLUX_W{1'b0}};
    pop_ro   = {POP_RO_W{1'b0}};
    for (ch = CH_XY_FIRST; ch < CH_FLUX_FIRST; ch = ch + 1) begin
      pop_xy = pop_xy + {{(POP_XY_W - 1) {1'b0}}, gen_power_en[ch]};
    end
    for (ch = CH_FLUX_FIRST; ch < CH_RO_FIRST; ch = ch + 1) begin
      pop_flux = pop_flux + {{(POP_FLUX_W - 1) {1'b0}}, gen_power_en[ch]};
    end
    for (ch = CH_RO_FIRST; ch < NUM_CH; ch = ch + 1) begin
      pop_ro = pop_ro + {{(POP_RO_W - 1) {1'b0}}, gen_power_en[ch]};
    end
  end

  // The counts of the last cycle of a window are still in the popcount register in the first
  // cycle of the next one, so the window in process takes its counts one cycle after the close.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thm_pop_xy_s1 <= {POP_XY_W{1'b0}};
      thm_pop_flux_s1 <= {POP_FLUX_W{1'b0}};
      thm_pop_ro_s1 <= {POP_RO_W{1'b0}};
      thm_awake_xy_q <= {AWAKE_W{1'b0}};
      thm_awake_flux_q <= {AWAKE_W{1'b0}};
      thm_awake_ro_q <= {AWAKE_W{1'b0}};
      thm_awake_xy_proc_q <= {AWAKE_W{1'b0}};
      thm_awake_flux_proc_q <= {AWAKE_W{1'b0}};
      thm_awake_ro_proc_q <= {AWAKE_W{1'b0}};
    end else begin
      thm_pop_xy_s1   <= pop_xy;
      thm_pop_flux_s1 <= pop_flux;
      thm_pop_ro_s1   <= pop_ro;
      if (thm_cycle_q == {WINDOW_LOG2{1'b0}}) begin
        thm_awake_xy_proc_q <= thm_awake_xy_q + {{(AWAKE_W - POP_XY_W) {1'b0}}, thm_pop_xy_s1};
        thm_awake_flux_proc_q <= thm_awake_flux_q + {{(AWAKE_W - POP_FLUX_W) {1'b0}}, thm_pop_flux_s1};
        thm_awake_ro_proc_q <= thm_awake_ro_q + {{(AWAKE_W - POP_RO_W) {1'b0}}, thm_pop_ro_s1};
        thm_awake_xy_q <= {AWAKE_W{1'b0}};
        thm_awake_flux_q <= {AWAKE_W{1'b0}};
        thm_awake_ro_q <= {AWAKE_W{1'b0}};
      end else begin
        thm_awake_xy_q   <= thm_awake_xy_q + {{(AWAKE_W - POP_XY_W) {1'b0}}, thm_pop_xy_s1};
        thm_awake_flux_q <= thm_awake_flux_q + {{(AWAKE_W - POP_FLUX_W) {1'b0}}, thm_pop_flux_s1};
        thm_awake_ro_q   <= thm_awake_ro_q + {{(AWAKE_W - POP_RO_W) {1'b0}}, thm_pop_ro_s1};
      end
    end
  end

  // one datapath per stage, all four run the same schedule
  genvar s;
  generate
    for (s = 0; s < NUM_STAGES; s = s + 1) begin : g_stage
      mpc_thermal_stage #(
          .SECOND_SECTION_EN((SECOND_SECTION_EN != 0) && (s >= 2)),
          .TRIM_EN          (TRIM_EN)
      ) u_stage (
          .clk         (clk),
          .rst_n       (rst_n),
          .window_close(window_close),
          .pass_valid  (thm_pass_valid_q),
          .step        (thm_cycle_q),
          .dep_energy  (adm_dep_pulse[s*E_W+:E_W]),
          .awake_xy    (thm_awake_xy_proc_q),
          .awake_flux  (thm_awake_flux_proc_q),
          .awake_ro    (thm_awake_ro_proc_q),
          .sample_valid(therm_valid && (therm_stage == s)),
          .sample_code (therm_code),
          .c1          (reg_c1[s*FRAC_W+:FRAC_W]),
          .c2          (reg_c2[s*FRAC_W+:FRAC_W]),
          .bias        (reg_bias[s*NUM_CLASS*BIAS_W+:NUM_CLASS*BIAS_W]),
          .trim_base   (reg_trim_base[s*CODE_W+:CODE_W]),
          .trim_gain   (reg_trim_gain[s*GAIN_W+:GAIN_W]),
          .trim_shift  (reg_trim_shift[s*SHIFT_W+:SHIFT_W]),
          .trim_limit  (reg_trim_limit[s*E_W+:E_W]),
          .pend        (thm_pend[s*E_W+:E_W]),
          .bias_valid  (stage_bias_valid[s]),
          .bias_energy (thm_bias_dep[s*E_W+:E_W]),
          .publish     (stage_publish[s]),
          .h1          (thm_h1[s*E_W+:E_W]),
          .h2          (thm_h2[s*E_W+:E_W]),
          .trim        (thm_trim[s*TRIM_W+:TRIM_W]),
          .model       (thm_model[s*E_W+:E_W])
      );
    end
  endgenerate

  assign thm_bias_valid = &stage_bias_valid;
  assign thm_publish = &stage_publish;

endmodule
