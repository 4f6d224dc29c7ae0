module mpc_owed_sva #(
    parameter int ENERGY_W = 48
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        est_rec_valid,
    input logic [                 2:0] est_rec_desc,
    input logic                        pb_end_valid,
    input logic [                 2:0] pb_end_desc,
    input logic                        pb_free_valid,
    input logic [                 2:0] pb_free_desc,
    input logic                        thm_bias_valid,
    input logic [      4*ENERGY_W-1:0] thm_bias_dep,
    input logic [    8*4*ENERGY_W-1:0] adm_rec_pulse,
    input logic [                 7:0] own_owing_q,
    input logic [                 7:0] own_release_q,
    input logic [                 7:0] own_release_set,
    input logic [                 7:0] own_release_take,
    input logic [                 7:0] own_drop_bit,
    input logic [                 7:0] own_billed_q,
    input logic                        own_add_valid_q,
    input logic [                 2:0] own_add_desc_q,
    input logic                        own_dep_valid_q,
    input logic [                 2:0] own_dep_desc_q,
    input logic [      4*ENERGY_W-1:0] own_dep_pulse_q,
    input logic                        own_rel_valid_q,
    input logic [                 2:0] own_rel_desc_q,
    input logic [  4*(ENERGY_W+1)-1:0] own_drop_q,
    input logic [  4*(ENERGY_W+4)-1:0] own_pulse_q,
    input logic [                 7:0] own_pulse_carry_q,
    input logic [8*4*(ENERGY_W+5)-1:0] own_end_q,
    input logic [  4*(ENERGY_W+5)-1:0] own_cap_q,
    input logic [  4*(ENERGY_W+5)-1:0] own_used_q,
    input logic                        own_mark_new_valid_q,
    input logic [  4*(ENERGY_W+5)-1:0] own_mark_new_q,
    input logic                        own_mark_valid_q,
    input logic [  4*(ENERGY_W+5)-1:0] own_mark_q,
    input logic                        own_take_valid_q,
    input logic                        own_reach_valid_q
);

  localparam int NUM_DESC = 8;
  localparam int NUM_STAGES = 4;
  localparam int STAGE_W = NUM_STAGES * ENERGY_W;
  localparam int COUNT_W = ENERGY_W + 5;
  localparam int STAGE_COUNT_W = NUM_STAGES * COUNT_W;
  localparam int WIDE_W = ENERGY_W + 4;
  localparam logic [COUNT_W-1:0] ENERGY_MAX = {{5{1'b0}}, {ENERGY_W{1'b1}}};
  localparam int RELEASE_MAX = 10;

  // checks start one cycle after reset, because reset releases at a clock edge and the first
  // edge after it still finds every register at its reset value
  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_armed_q <= 1'b0;
    else sva_armed_q <= 1'b1;
  end

  // pulse energy owed, the two halves with the carry between them, against the table, wide
  // enough to show a wrap; a descriptor whose
  // energy is leaving in this cycle counts with the captured term, since a reused descriptor may
  // already hold its next record
  logic [NUM_STAGES*WIDE_W-1:0] pulse_sum;
  logic [NUM_STAGES*WIDE_W-1:0] pulse_wide;
  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      logic [WIDE_W-1:0] total;
      logic [ENERGY_W:0] rel_pulse;
      rel_pulse = own_drop_q[s*(ENERGY_W+1)+:ENERGY_W+1] -
          (own_dep_valid_q ? {1'b0, own_dep_pulse_q[s*ENERGY_W+:ENERGY_W]} : '0);
      total = '0;
      for (int d = 0; d < NUM_DESC; d++) begin
        if (own_owing_q[d] && own_dep_valid_q && own_dep_desc_q == 3'(d))
          total = total + WIDE_W'(own_dep_pulse_q[s*ENERGY_W+:ENERGY_W]);
        else if (own_owing_q[d] && own_rel_valid_q && own_rel_desc_q == 3'(d))
          total = total + WIDE_W'(rel_pulse);
        else if (own_owing_q[d])
          total = total + WIDE_W'(adm_rec_pulse[d*STAGE_W+s*ENERGY_W+:ENERGY_W]);
      end
      pulse_sum[s*WIDE_W+:WIDE_W] = total;
      pulse_wide[s*WIDE_W+:WIDE_W] = own_pulse_q[s*WIDE_W+:WIDE_W] +
          (WIDE_W'(own_pulse_carry_q[s*2+:2]) << (WIDE_W / 2));
    end
  end

  // distances of the bias counters
  logic bias_owed_fits;
  logic ends_near;
  logic marks_near;
  logic bias_zero;
  always_comb begin
    bias_owed_fits = 1'b1;
    ends_near = 1'b1;
    marks_near = 1'b1;
    bias_zero = 1'b1;
    for (int s = 0; s < NUM_STAGES; s++) begin
      logic [COUNT_W-1:0] cap;
      logic [COUNT_W-1:0] owed;
      cap  = own_cap_q[s*COUNT_W+:COUNT_W];
      owed = cap - own_used_q[s*COUNT_W+:COUNT_W];
      if (owed > ENERGY_MAX) bias_owed_fits = 1'b0;
      if (owed != '0) bias_zero = 1'b0;
      for (int d = 0; d < NUM_DESC; d++) begin
        if (own_billed_q[d] && cap - own_end_q[d*STAGE_COUNT_W+s*COUNT_W+:COUNT_W] > 7 * ENERGY_MAX)
          ends_near = 1'b0;
      end
      if (own_mark_new_valid_q && cap - own_mark_new_q[s*COUNT_W+:COUNT_W] > 8 * ENERGY_MAX)
        marks_near = 1'b0;
      if (own_mark_valid_q && cap - own_mark_q[s*COUNT_W+:COUNT_W] > 9 * ENERGY_MAX)
        marks_near = 1'b0;
    end
  end

  // the use reaches the retire mark applied two cycles before
  logic [STAGE_COUNT_W-1:0] mark_taken_q;
  logic [STAGE_COUNT_W-1:0] mark_last_q;
  logic used_at_mark;
  always_ff @(posedge clk) begin
    mark_taken_q <= own_mark_q;
    mark_last_q  <= mark_taken_q;
  end
  always_comb begin
    used_at_mark = 1'b1;
    for (int s = 0; s < NUM_STAGES; s++) begin
      logic [COUNT_W-1:0] past_mark;
      past_mark = own_used_q[s*COUNT_W+:COUNT_W] - mark_last_q[s*COUNT_W+:COUNT_W];
      if (past_mark[COUNT_W-1]) used_at_mark = 1'b0;
    end
  end

  wire nothing_owed = own_owing_q == '0 && own_billed_q == '0 && own_release_q == '0 &&
      !own_add_valid_q && !own_dep_valid_q && !own_rel_valid_q;
  wire marks_used = !own_mark_new_valid_q && !own_mark_valid_q && !own_reach_valid_q;

  // the thermal model adds the deposit without a select
  a_deposit_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      !own_dep_valid_q |-> own_dep_pulse_q == '0);

  // pulse energy owed
  a_pulse_matches_table :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) pulse_wide == pulse_sum);

  a_owed_zero_when_nothing_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      nothing_owed && marks_used |-> pulse_wide == '0 && bias_zero);

  a_release_still_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) (own_release_q & ~own_owing_q) == '0);

  a_release_drains :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      own_release_q != '0 |-> ##[1:24] own_release_q == '0);

  a_end_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) pb_end_valid |-> own_owing_q[pb_end_desc]);

  // releases are taken one a cycle and applied two cycles later, so a discard of all eight
  // descriptors clears its last one in cycle ten
  for (genvar d = 0; d < NUM_DESC; d++) begin : g_release
    a_release_in_time :
    assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
        own_release_set[d] |-> ##[1:RELEASE_MAX] !own_owing_q[d]);
  end

  a_arrival_keeps_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      est_rec_valid && own_owing_q[est_rec_desc] |-> own_release_take[est_rec_desc] ||
                                                    own_drop_bit[est_rec_desc]);

  a_single_add :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      own_add_valid_q |-> !own_owing_q[own_add_desc_q] && !own_billed_q[own_add_desc_q]);

  // bias owed
  a_take_follows_bias :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      thm_bias_valid |=> own_take_valid_q ##1 own_reach_valid_q);

  a_bias_owed_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) bias_owed_fits);

  a_ends_near_cap :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) ends_near);

  a_marks_near_cap :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) marks_near);

  a_free_marks :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      pb_free_valid && own_billed_q[pb_free_desc] |=> own_mark_new_valid_q);

  a_mark_retires :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      own_take_valid_q && own_mark_valid_q |=> ##1 used_at_mark);

endmodule

bind mpc_owed mpc_owed_sva #(
    .ENERGY_W(ENERGY_W)
) u_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .est_rec_valid       (est_rec_valid),
    .est_rec_desc        (est_rec_desc),
    .pb_end_valid        (pb_end_valid),
    .pb_end_desc         (pb_end_desc),
    .pb_free_valid       (pb_free_valid),
    .pb_free_desc        (pb_free_desc),
    .thm_bias_valid      (thm_bias_valid),
    .thm_bias_dep        (thm_bias_dep),
    .adm_rec_pulse       (adm_rec_pulse),
    .own_owing_q         (own_owing_q),
    .own_release_q       (own_release_q),
    .own_release_set     (own_release_set),
    .own_release_take    (own_release_take),
    .own_drop_bit        (own_drop_bit),
    .own_billed_q        (own_billed_q),
    .own_add_valid_q     (own_add_valid_q),
    .own_add_desc_q      (own_add_desc_q),
    .own_dep_valid_q     (own_dep_valid_q),
    .own_dep_desc_q      (own_dep_desc_q),
    .own_dep_pulse_q     (own_dep_pulse_q),
    .own_rel_valid_q     (own_rel_valid_q),
    .own_rel_desc_q      (own_rel_desc_q),
    .own_drop_q          (own_drop_q),
    .own_pulse_q         (own_pulse_q),
    .own_pulse_carry_q   (own_pulse_carry_q),
    .own_end_q           (own_end_q),
    .own_cap_q           (own_cap_q),
    .own_used_q          (own_used_q),
    .own_mark_new_valid_q(own_mark_new_valid_q),
    .own_mark_new_q      (own_mark_new_q),
    .own_mark_valid_q    (own_mark_valid_q),
    .own_mark_q          (own_mark_q),
    .own_take_valid_q    (own_take_valid_q),
    .own_reach_valid_q   (own_reach_valid_q)
);
