module mpc_owed #(
    parameter ENERGY_W = 48
) (
    clk,
    rst_n,
    est_rec_valid,
    est_rec_desc,
    pb_end_valid,
    pb_end_desc,
    pb_free_valid,
    pb_free_desc,
    thm_bias_valid,
    thm_bias_dep,
    adm_rec_pulse,
    adm_add_bias,
    adm_admit_load,
    adm_dec_desc,
    adm_discard_now,
    adm_discard,
    own_add_apply,
    own_add_desc,
    own_release_busy,
    own_add_bias,
    own_dep_valid,
    own_dep_pulse,
    own_owed_pulse,
    own_owed_carry,
    own_bias_cap,
    own_bias_used
);

  `include "mpc_params.vh"

  localparam STAGE_W = NUM_STAGES * ENERGY_W;
  localparam TABLE_W = NUM_DESC * STAGE_W;
  localparam COUNT_W = ENERGY_W + 5;
  localparam STAGE_COUNT_W = NUM_STAGES * COUNT_W;
  localparam VIEW_W = COUNT_W - 1;
  localparam PULSE_W = ENERGY_W + 4;
  localparam DROP_W = ENERGY_W + 1;
  localparam STAGE_PULSE_W = NUM_STAGES * PULSE_W;
  localparam PULSE_LOW_W = PULSE_W / 2;
  localparam PULSE_HIGH_W = PULSE_W - PULSE_LOW_W;
  localparam [PULSE_W-ENERGY_W-1:0] PULSE_PAD = {(PULSE_W - ENERGY_W) {1'b0}};
  localparam LOW_W = COUNT_W / 2;
  localparam HIGH_W = COUNT_W - LOW_W;
  localparam STAGE_VIEW_W = NUM_STAGES * VIEW_W;
  localparam [NUM_DESC-1:0] DESC_ONE = {{(NUM_DESC - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-ENERGY_W-1:0] COUNT_PAD = {(COUNT_W - ENERGY_W) {1'b0}};

  input wire clk;
  input wire rst_n;
  input wire est_rec_valid;
  input wire [DESC_W-1:0] est_rec_desc;
  input wire pb_end_valid;
  input wire [DESC_W-1:0] pb_end_desc;
  input wire pb_free_valid;
  input wire [DESC_W-1:0] pb_free_desc;
  input wire thm_bias_valid;
  input wire [STAGE_W-1:0] thm_bias_dep;
  input wire [TABLE_W-1:0] adm_rec_pulse;
  input wire [STAGE_W-1:0] adm_add_bias;
  input wire adm_admit_load;
  input wire [DESC_W-1:0] adm_dec_desc;
  input wire [NUM_DESC-1:0] adm_discard_now;
  input wire [NUM_DESC-1:0] adm_discard;
  output wire own_add_apply;
  output wire [DESC_W-1:0] own_add_desc;
  output wire own_release_busy;
  output wire [STAGE_W-1:0] own_add_bias;
  output wire own_dep_valid;
  output wire [STAGE_W-1:0] own_dep_pulse;
  output wire [STAGE_PULSE_W-1:0] own_owed_pulse;
  output wire [NUM_STAGES*2-1:0] own_owed_carry;
  output wire [STAGE_VIEW_W-1:0] own_bias_cap;
  output wire [STAGE_VIEW_W-1:0] own_bias_used;

  function [NUM_DESC-1:0] desc_bit;
    input [DESC_W-1:0] index;
    begin
      desc_bit = DESC_ONE << index;
    end
  endfunction

  function [DESC_W-1:0] lowest_desc;
    input [NUM_DESC-1:0] bits;
    integer i;
    begin
      lowest_desc = {DESC_W{1'b0}};
      for (i = NUM_DESC - 1; i >= 0; i = i - 1) begin
        if (bits[i]) lowest_desc = i[DESC_W-1:0];
      end
    end
  endfunction

  // pulse energy owed, with one admit, one deposit and one release term per cycle
  reg [NUM_DESC-1:0] own_owing_q;
  reg [NUM_DESC-1:0] own_release_q;
  reg own_add_valid_q;
  reg [DESC_W-1:0] own_add_desc_q;
  reg [STAGE_W-1:0] own_add_pulse_q;
  reg [STAGE_W-1:0] own_add_bias_q;
  reg own_dep_valid_q;
  reg [DESC_W-1:0] own_dep_desc_q;
  reg [STAGE_W-1:0] own_dep_pulse_q;
  reg own_rel_valid_q;
  reg [DESC_W-1:0] own_rel_desc_q;
  reg [NUM_STAGES*DROP_W-1:0] own_drop_q;
  reg [STAGE_PULSE_W-1:0] own_pulse_q;
  reg [NUM_STAGES*2-1:0] own_pulse_carry_q;

  // bias queue: cumulative grants and use, end marks per descriptor, retire marks
  reg [NUM_DESC-1:0] own_billed_q;
  reg [NUM_DESC*STAGE_COUNT_W-1:0] own_end_q;
  reg [STAGE_COUNT_W-1:0] own_cap_q;
  reg [STAGE_COUNT_W-1:0] own_used_q;
  reg own_mark_new_valid_q;
  reg [STAGE_COUNT_W-1:0] own_mark_new_q;
  reg own_mark_valid_q;
  reg [STAGE_COUNT_W-1:0] own_mark_q;
  reg own_take_valid_q;
  reg [NUM_STAGES*HIGH_W-1:0] own_take_high_q;
  reg [NUM_STAGES*(LOW_W+1)-1:0] own_sum_low_q;
  reg [NUM_STAGES-1:0] own_mark_over_q;
  reg own_reach_valid_q;
  reg [STAGE_COUNT_W-1:0] own_reach_q;
  reg [STAGE_COUNT_W-1:0] own_reach_cap_q;
  reg [NUM_STAGES-1:0] own_short_carry_q;

  wire [NUM_DESC-1:0] own_arrive_bit = {NUM_DESC{est_rec_valid}} & desc_bit(est_rec_desc);
  wire [NUM_DESC-1:0] own_free_bit = {NUM_DESC{pb_free_valid}} & desc_bit(pb_free_desc);

  // terms applied in this cycle
  wire [NUM_DESC-1:0] own_add_bit = {NUM_DESC{own_add_valid_q}} & desc_bit(own_add_desc_q);
  wire [NUM_DESC-1:0] own_drop_bit = ({NUM_DESC{own_dep_valid_q}} & desc_bit(
      own_dep_desc_q
  )) | ({NUM_DESC{own_rel_valid_q}} & desc_bit(
      own_rel_desc_q
  ));

  // a record reusing a descriptor overwrites its energies, so a release still queued for that
  // descriptor is taken in that cycle
  wire own_release_urgent = |(own_release_q & own_arrive_bit);
  wire own_release_load = |own_release_q;
  wire [DESC_W-1:0] own_release_desc = own_release_urgent ? est_rec_desc : lowest_desc(
      own_release_q
  );
  wire [NUM_DESC-1:0] own_release_take = {NUM_DESC{own_release_load}} & desc_bit(own_release_desc);

  // a record that arrives discarded owes nothing, and the owing bit of a reused descriptor belongs
  // to the previous record until its release has been taken and applied, so a discard in either of
  // those cycles must not queue a second release
  wire [NUM_DESC-1:0] own_owing_left = own_owing_q & ~own_drop_bit & ~own_release_take;
  wire [NUM_DESC-1:0] own_release_set = (adm_discard_now & ~own_arrive_bit & (own_owing_left | own_add_bit)) |
      (own_add_bit & adm_discard);

  // retire mark of a freed descriptor, which may be granted in the same cycle
  wire own_free_add = own_add_valid_q & (own_add_desc_q == pb_free_desc);
  wire own_free_billed = |(own_free_bit & own_billed_q) | (pb_free_valid & own_free_add);

  // deposit and release leave together, so their sum is formed when they are captured
  wire [STAGE_W-1:0] own_dep_load = adm_rec_pulse[pb_end_desc*STAGE_W+:STAGE_W] & {STAGE_W{pb_end_valid}};
  wire [STAGE_W-1:0] own_rel_load = adm_rec_pulse[own_release_desc*STAGE_W+:STAGE_W] &
      {STAGE_W{own_release_load}};

  wire [STAGE_PULSE_W-1:0] own_pulse_next;
  wire [NUM_STAGES*2-1:0] own_pulse_carry_next;
  wire [NUM_STAGES*DROP_W-1:0] own_drop_next;
  wire [STAGE_COUNT_W-1:0] own_cap_next;
  wire [STAGE_COUNT_W-1:0] own_used_next;
  wire [NUM_STAGES*(LOW_W+1)-1:0] own_sum_low_next;
  wire [NUM_STAGES-1:0] own_mark_over_next;
  wire [NUM_STAGES*HIGH_W-1:0] own_take_high_next;
  wire [STAGE_COUNT_W-1:0] own_reach_next;
  wire [NUM_STAGES-1:0] own_short_carry_next;
  wire [STAGE_COUNT_W-1:0] own_free_mark;

  genvar s;
  generate
    for (s = 0; s < NUM_STAGES; s = s + 1) begin : g_stage
      wire [COUNT_W-1:0] own_cap = own_cap_q[s*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] own_used = own_used_q[s*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] own_mark = own_mark_q[s*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] own_take = {COUNT_PAD, thm_bias_dep[s*ENERGY_W+:ENERGY_W]};
      wire [ENERGY_W-1:0] own_add_e = own_add_pulse_q[s*ENERGY_W+:ENERGY_W];
      wire [COUNT_W-1:0] own_grant = {
        COUNT_PAD, own_add_bias_q[s*ENERGY_W+:ENERGY_W] & {ENERGY_W{own_add_valid_q}}
      };

      assign own_drop_next[s*DROP_W+:DROP_W] = {1'b0, own_dep_load[s*ENERGY_W+:ENERGY_W]} +
          {1'b0, own_rel_load[s*ENERGY_W+:ENERGY_W]};
      // OE + add - drop in two halves, the carry out of the low half entering the high half a
      // cycle later. OE is the halves plus that carry, modulo 2^PULSE_W, which the projection
      // resolves exactly because it works modulo the same width.
      wire [PULSE_W-1:0] own_owed_e = own_pulse_q[s*PULSE_W+:PULSE_W];
      wire [PULSE_W-1:0] own_gain_e = {PULSE_PAD, own_add_e};
      wire [PULSE_W-1:0] own_keep_e = ~{PULSE_PAD[PULSE_W-DROP_W-1:0], own_drop_q[s*DROP_W+:DROP_W]};
      wire [PULSE_LOW_W+1:0] own_pulse_low = {2'b00, own_owed_e[PULSE_LOW_W-1:0]} +
          {2'b00, own_gain_e[PULSE_LOW_W-1:0]} + {2'b00, own_keep_e[PULSE_LOW_W-1:0]} +
          {{(PULSE_LOW_W + 1) {1'b0}}, 1'b1};
      wire [PULSE_HIGH_W-1:0] own_pulse_high = own_owed_e[PULSE_W-1:PULSE_LOW_W] +
          own_gain_e[PULSE_W-1:PULSE_LOW_W] + own_keep_e[PULSE_W-1:PULSE_LOW_W] +
          {{(PULSE_HIGH_W - 2) {1'b0}}, own_pulse_carry_q[s*2+:2]};

      assign own_pulse_next[s*PULSE_W+:PULSE_W] = {own_pulse_high, own_pulse_low[PULSE_LOW_W-1:0]};
      assign own_pulse_carry_next[s*2+:2] = own_pulse_low[PULSE_LOW_W+1:PULSE_LOW_W];

      assign own_cap_next[s*COUNT_W+:COUNT_W] = own_cap + own_grant;

      // bias taken from the front of the queue and the use moved up to the retire mark, as
      // min(max(used + take, mark), cap) over three cycles, so a layer granted in between keeps its
      // whole estimate. Each comparison is formed in two halves with the carry registered: the low
      // half of the sum and its comparison with the mark as bias_w arrives, the high halves, the
      // maximum and the low comparison with the cap in the next cycle, which captures the cap,
      // and the high half and the minimum in the third. The counters never drift more than
      // 2^(COUNT_W-1) apart, so the signs of the differences decide.
      wire [ LOW_W-1:0] own_used_low = own_used[LOW_W-1:0];
      wire [HIGH_W-1:0] own_used_high = own_used[COUNT_W-1:LOW_W];
      wire [ LOW_W-1:0] own_mark_low = own_mark[LOW_W-1:0];
      wire [HIGH_W-1:0] own_mark_high = own_mark[COUNT_W-1:LOW_W];
      wire [ LOW_W-1:0] own_cap_low = own_cap[LOW_W-1:0];

      assign own_sum_low_next[s*(LOW_W+1)+:LOW_W+1] = {1'b0, own_used_low} +
          {1'b0, own_take[LOW_W-1:0]};
      assign own_mark_over_next[s] = own_mark_low > own_sum_low_next[s*(LOW_W+1)+:LOW_W];
      assign own_take_high_next[s*HIGH_W+:HIGH_W] = own_take[COUNT_W-1:LOW_W];

      wire [LOW_W:0] own_sum_low = own_sum_low_q[s*(LOW_W+1)+:LOW_W+1];
      wire [HIGH_W-1:0] own_take_high = own_take_high_q[s*HIGH_W+:HIGH_W];
      wire [HIGH_W-1:0] own_sum_high = own_used_high + own_take_high +
          {{(HIGH_W - 1) {1'b0}}, own_sum_low[LOW_W]};
      wire [1:0] own_ahead_in = {1'b0, own_sum_low[LOW_W]} + {1'b0, ~own_mark_over_q[s]};
      wire [HIGH_W-1:0] own_ahead_high = own_used_high + own_take_high + ~own_mark_high +
          {{(HIGH_W - 2) {1'b0}}, own_ahead_in};
      wire own_lift = own_mark_valid_q & own_ahead_high[HIGH_W-1];

      assign own_reach_next[s*COUNT_W+:COUNT_W] = own_lift ? own_mark :
          {own_sum_high, own_sum_low[LOW_W-1:0]};
      assign own_short_carry_next[s] = own_lift ? own_cap_low > own_mark_low :
          own_cap_low > own_sum_low[LOW_W-1:0];

      wire [COUNT_W-1:0] own_reach = own_reach_q[s*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] own_reach_cap = own_reach_cap_q[s*COUNT_W+:COUNT_W];
      wire [HIGH_W-1:0] own_short_high = own_reach_cap[COUNT_W-1:LOW_W] + ~own_reach[COUNT_W-1:LOW_W] +
          {{(HIGH_W - 1) {1'b0}}, own_short_carry_q[s]};

      assign own_used_next[s*COUNT_W+:COUNT_W] = ~own_reach_valid_q ? own_used :
          (own_short_high[HIGH_W-1] ? own_reach_cap : own_reach);

      // the projection needs the difference of the counters only modulo 2^VIEW_W
      assign own_bias_cap[s*VIEW_W+:VIEW_W] = own_cap[VIEW_W-1:0];
      assign own_bias_used[s*VIEW_W+:VIEW_W] = own_used[VIEW_W-1:0];

      assign own_free_mark[s*COUNT_W+:COUNT_W] = own_free_add ? own_cap_next[s*COUNT_W+:COUNT_W] :
          own_end_q[pb_free_desc*STAGE_COUNT_W+s*COUNT_W+:COUNT_W];
    end
  endgenerate

  // per-descriptor state
  integer d;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_owing_q   <= {NUM_DESC{1'b0}};
      own_release_q <= {NUM_DESC{1'b0}};
      own_billed_q  <= {NUM_DESC{1'b0}};
    end else begin
      for (d = 0; d < NUM_DESC; d = d + 1) begin
        if (own_add_bit[d]) own_owing_q[d] <= 1'b1;
        else if (own_drop_bit[d]) own_owing_q[d] <= 1'b0;

        if (own_release_set[d]) own_release_q[d] <= 1'b1;
        else if (own_release_take[d]) own_release_q[d] <= 1'b0;

        if (own_free_bit[d]) own_billed_q[d] <= 1'b0;
        else if (own_add_bit[d]) own_billed_q[d] <= 1'b1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_DESC; g = g + 1) begin : g_end
      always @(posedge clk) begin
        if (own_add_bit[g]) own_end_q[g*STAGE_COUNT_W+:STAGE_COUNT_W] <= own_cap_next;
      end
    end
  endgenerate

  // pulse energy owed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_pulse_q <= {STAGE_PULSE_W{1'b0}};
      own_pulse_carry_q <= {(NUM_STAGES * 2) {1'b0}};
      own_add_valid_q <= 1'b0;
      own_dep_valid_q <= 1'b0;
      own_rel_valid_q <= 1'b0;
      own_drop_q <= {(NUM_STAGES * DROP_W) {1'b0}};
      own_dep_pulse_q <= {STAGE_W{1'b0}};
    end else begin
      own_pulse_q <= own_pulse_next;
      own_pulse_carry_q <= own_pulse_carry_next;
      own_drop_q <= own_drop_next;
      own_add_valid_q <= adm_admit_load;
      own_dep_valid_q <= pb_end_valid;
      // zero outside a deposit, so the window sums add it without a select
      own_dep_pulse_q <= own_dep_load;
      own_rel_valid_q <= own_release_load;
    end
  end

  // the admit term follows the layer under decision; only its pulse energy waits for the late
  // trip and flush checks in adm_admit_load, which keeps the mask off the owed energy adder
  always @(posedge clk) begin
    own_add_desc_q  <= adm_dec_desc;
    own_add_pulse_q <= adm_rec_pulse[adm_dec_desc*STAGE_W+:STAGE_W] & {STAGE_W{adm_admit_load}};
    own_add_bias_q  <= adm_add_bias;
    if (pb_end_valid) begin
      own_dep_desc_q <= pb_end_desc;
    end
    if (own_release_load) own_rel_desc_q <= own_release_desc;
  end

  // bias owed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_cap_q <= {STAGE_COUNT_W{1'b0}};
      own_used_q <= {STAGE_COUNT_W{1'b0}};
      own_mark_new_valid_q <= 1'b0;
      own_mark_valid_q <= 1'b0;
      own_take_valid_q <= 1'b0;
      own_reach_valid_q <= 1'b0;
    end else begin
      own_cap_q  <= own_cap_next;
      own_used_q <= own_used_next;

      // a free up to the cycle of thm_bias_valid counts before that bias_w
      if (own_free_billed) own_mark_new_valid_q <= 1'b1;
      else if (own_take_valid_q) own_mark_new_valid_q <= 1'b0;
      if (own_take_valid_q) own_mark_valid_q <= own_mark_new_valid_q;

      // bias_w comes once a window, so the use and the marks have settled when the next one
      // arrives
      own_take_valid_q  <= thm_bias_valid;
      own_reach_valid_q <= own_take_valid_q;
    end
  end

  always @(posedge clk) begin
    if (own_free_billed) own_mark_new_q <= own_free_mark;
    if (own_take_valid_q) own_mark_q <= own_mark_new_q;
    if (thm_bias_valid) begin
      own_sum_low_q   <= own_sum_low_next;
      own_mark_over_q <= own_mark_over_next;
      own_take_high_q <= own_take_high_next;
    end
    if (own_take_valid_q) begin
      own_reach_q <= own_reach_next;
      own_reach_cap_q <= own_cap_q;
      own_short_carry_q <= own_short_carry_next;
    end
  end

  assign own_add_apply = own_add_valid_q;
  assign own_add_desc = own_add_desc_q;
  // the last release taken is applied at the end of the next cycle, in time for the sample of an
  // evaluation started in that cycle
  assign own_release_busy = own_release_load;
  assign own_add_bias = own_add_bias_q;
  assign own_dep_valid = own_dep_valid_q;
  assign own_dep_pulse = own_dep_pulse_q;
  assign own_owed_pulse = own_pulse_q;
  assign own_owed_carry = own_pulse_carry_q;

endmodule
