module owed_formal (
    input logic        clk,
    input logic        est_rec_valid,
    input logic [ 2:0] est_rec_desc,
    input logic [15:0] rec_pulse,
    input logic [15:0] rec_bias,
    input logic        pb_end_valid,
    input logic [ 2:0] pb_end_desc,
    input logic        pb_free_valid,
    input logic        thm_bias_valid,
    input logic [15:0] thm_bias_dep,
    input logic        adm_admit_load,
    input logic        head_skip,
    input logic [ 7:0] adm_discard_now
);

  // two-bit energies: wide enough that a term added or taken twice shows in the sum, and narrow
  // enough for the sums over eight descriptors to solve; the counters are seven bits wide
  localparam int W = 2;
  localparam int NUM_STAGES = 4;
  localparam int STAGE_W = NUM_STAGES * W;
  localparam int COUNT_W = W + 5;
  localparam int STAGE_COUNT_W = NUM_STAGES * COUNT_W;
  localparam int PULSE_W = W + 4;
  localparam int LOW_W = COUNT_W / 2;
  localparam int HIGH_W = COUNT_W - LOW_W;
  localparam logic [COUNT_W-1:0] MAX = COUNT_W'((1 << W) - 1);

  logic rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // records, written at arrival as the admission unit does
  logic [8*STAGE_W-1:0] table_pulse;
  logic [8*STAGE_W-1:0] table_bias;

  // descriptors in stream order: [free_ptr, free_ptr + decided) are decided, the rest are free or
  // waiting for their decision
  logic [2:0] free_ptr;
  logic [3:0] decided;
  logic [7:0] admitted;
  logic [7:0] ended;
  logic [7:0] discarded;
  wire [2:0] head = free_ptr + decided[2:0];

  mpc_owed #(
      .ENERGY_W(W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .est_rec_valid   (est_rec_valid),
      .est_rec_desc    (est_rec_desc),
      .pb_end_valid    (pb_end_valid),
      .pb_end_desc     (pb_end_desc),
      .pb_free_valid   (pb_free_valid),
      .pb_free_desc    (free_ptr),
      .thm_bias_valid  (thm_bias_valid),
      .thm_bias_dep    (thm_bias_dep),
      .adm_rec_pulse   (table_pulse),
      .adm_add_bias    (table_bias[head*STAGE_W+:STAGE_W]),
      .adm_admit_load  (adm_admit_load),
      .adm_dec_desc    (head),
      .adm_discard_now (adm_discard_now),
      .adm_discard     (discarded),
      .own_add_apply   (),
      .own_add_desc    (),
      .own_release_busy(),
      .own_add_bias    (),
      .own_dep_valid   (),
      .own_dep_pulse   (),
      .own_owed_pulse  (),
      .own_bias_cap    (),
      .own_bias_used   ()
  );

  function automatic logic [2:0] pos(input logic [2:0] d);
    return d - free_ptr;
  endfunction

  function automatic logic [W-1:0] entry(input logic [8*STAGE_W-1:0] t, input int d, input int s);
    return t[d*STAGE_W+s*W+:W];
  endfunction

  // the owed pulse energy: two halves and the carry between them
  function automatic logic [PULSE_W-1:0] owed_now(input int s);
    return dut.own_pulse_q[s*PULSE_W+:PULSE_W] +
        (PULSE_W'(dut.own_pulse_carry_q[s*2+:2]) << (PULSE_W / 2));
  endfunction

  // k grants of at most MAX each
  function automatic logic [COUNT_W-1:0] grants(input logic [3:0] k);
    return (COUNT_W'(k) << W) - COUNT_W'(k);
  endfunction

  function automatic logic [COUNT_W-1:0] count(input logic [STAGE_COUNT_W-1:0] v, input int s);
    return v[s*COUNT_W+:COUNT_W];
  endfunction

  wire  [7:0] owing = dut.own_owing_q;
  wire  [7:0] billed = dut.own_billed_q;
  wire  [7:0] queued = dut.own_release_q;
  wire  [7:0] dropping = dut.own_drop_bit;

  logic [7:0] decided_bit;
  always @(*) begin
    for (int d = 0; d < 8; d++) decided_bit[d] = {1'b0, pos(3'(d))} < decided;
  end

  logic grant_fits;
  always @(*) begin
    grant_fits = 1'b1;
    for (int s = 0; s < NUM_STAGES; s++) begin
      logic [COUNT_W-1:0] room;
      room = count(dut.own_cap_q, s) - count(dut.own_used_q, s);
      if (room + COUNT_W'(entry(table_bias, head, s)) > MAX) grant_fits = 1'b0;
    end
  end

  // environment
  always @(*) begin
    // the admission unit is in reset too
    if (!rst_n) assume (!adm_admit_load);
    if (rst_n) begin
      if (adm_admit_load) begin
        assume (decided < 4'd8 && !head_skip);
        assume (!dut.own_add_valid_q);
        assume (!owing[head] && !queued[head] && !dropping[head]);
        assume (!adm_discard_now[head] && !discarded[head]);
        assume (!(est_rec_valid && est_rec_desc == head));
        // the admission keeps the owed bias and the new estimate within a budget of at most MAX
        assume (grant_fits);
      end
      // bias_w comes once a window
      if (thm_bias_valid) assume (!dut.own_take_valid_q && !dut.own_reach_valid_q);
      // a layer is decided a few cycles after its record, by when the owed energy of the
      // descriptor's previous layer has been released
      if (head_skip) assume (decided < 4'd8 && !owing[head] && !queued[head] && !dropping[head]);
      if (pb_free_valid) begin
        assume (decided != 4'd0);
        assume (!admitted[free_ptr] || ended[free_ptr] || discarded[free_ptr] ||
                (pb_end_valid && pb_end_desc == free_ptr));
      end
      if (pb_end_valid) begin
        assume (decided_bit[pb_end_desc] && admitted[pb_end_desc] && owing[pb_end_desc]);
        assume (!ended[pb_end_desc] && !discarded[pb_end_desc] && !adm_discard_now[pb_end_desc]);
      end
      for (int d = 0; d < 8; d++) if (adm_discard_now[d]) assume (!ended[d]);
      if (est_rec_valid) begin
        assume (!decided_bit[est_rec_desc]);
        assume (!owing[est_rec_desc] || queued[est_rec_desc] || dropping[est_rec_desc]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_ptr <= 3'd0;
      decided <= 4'd0;
      admitted <= 8'd0;
      ended <= 8'd0;
      discarded <= 8'd0;
    end else begin
      free_ptr <= free_ptr + 3'(pb_free_valid);
      decided  <= decided + 4'(adm_admit_load || head_skip) - 4'(pb_free_valid);
      for (int d = 0; d < 8; d++) begin
        if (pb_free_valid && free_ptr == 3'(d)) begin
          admitted[d] <= 1'b0;
          ended[d] <= 1'b0;
          discarded[d] <= 1'b0;
        end else begin
          if (adm_admit_load && head == 3'(d)) admitted[d] <= 1'b1;
          if (pb_end_valid && pb_end_desc == 3'(d)) ended[d] <= 1'b1;
          if (adm_discard_now[d]) discarded[d] <= 1'b1;
        end
      end
    end
    if (est_rec_valid) begin
      table_pulse[est_rec_desc*STAGE_W+:STAGE_W] <= rec_pulse;
      table_bias[est_rec_desc*STAGE_W+:STAGE_W]  <= rec_bias;
    end
  end

  // pulse energy owed per descriptor, as granted, and its sum
  logic [8*STAGE_W-1:0] owed_pulse;
  always @(posedge clk) begin
    for (int d = 0; d < 8; d++) begin
      if (!rst_n) owed_pulse[d*STAGE_W+:STAGE_W] <= '0;
      else if (dut.own_add_valid_q && dut.own_add_desc_q == 3'(d))
        owed_pulse[d*STAGE_W+:STAGE_W] <= dut.own_add_pulse_q;
      else if (dropping[d]) owed_pulse[d*STAGE_W+:STAGE_W] <= '0;
    end
  end

  // the same energy kept as one plain sum
  logic [NUM_STAGES*PULSE_W-1:0] owed_plain;
  always @(posedge clk) begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (!rst_n) owed_plain[s*PULSE_W+:PULSE_W] <= '0;
      else
        owed_plain[s*PULSE_W+:PULSE_W] <= owed_plain[s*PULSE_W+:PULSE_W] +
            PULSE_W'(dut.own_add_pulse_q[s*W+:W]) - PULSE_W'(dut.own_drop_q[s*(W+1)+:W+1]);
    end
  end

  // without a release the drop term is the deposit alone
  logic drop_is_deposit;
  always @(*) begin
    drop_is_deposit = 1'b1;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (dut.own_drop_q[s*(W+1)+:W+1] !=
          (dut.own_dep_valid_q ? {1'b0, dut.own_dep_pulse_q[s*W+:W]} : '0))
        drop_is_deposit = 1'b0;
    end
  end

  logic pulse_sums;
  logic pulse_parts;
  logic pulse_halves;
  always @(*) begin
    pulse_halves = 1'b1;
    pulse_sums   = 1'b1;
    pulse_parts  = 1'b1;
    for (int s = 0; s < NUM_STAGES; s++) begin
      logic [PULSE_W-1:0] total;
      logic [W:0] released;
      total = '0;
      released = dut.own_drop_q[s*(W+1)+:W+1] -
          (dut.own_dep_valid_q ? {1'b0, dut.own_dep_pulse_q[s*W+:W]} : '0);
      for (int d = 0; d < 8; d++) begin
        logic [W-1:0] part;
        part  = entry(owed_pulse, d, s);
        total = total + PULSE_W'(part);
        if (!owing[d] && part != '0) pulse_parts = 1'b0;
        if (owing[d] && dut.own_dep_valid_q && dut.own_dep_desc_q == 3'(d)) begin
          if (part != dut.own_dep_pulse_q[s*W+:W]) pulse_parts = 1'b0;
        end else if (owing[d] && dut.own_rel_valid_q && dut.own_rel_desc_q == 3'(d)) begin
          if (part != released) pulse_parts = 1'b0;
        end else if (owing[d] && part != entry(table_pulse, d, s)) begin
          pulse_parts = 1'b0;
        end
      end
      if (owed_plain[s*PULSE_W+:PULSE_W] != total) pulse_sums = 1'b0;
      if (owed_now(s) != owed_plain[s*PULSE_W+:PULSE_W]) pulse_halves = 1'b0;
    end
  end

  // the layer granted last, whose end mark is the cap while it is billed
  logic [2:0] last_add;
  logic last_live;
  always @(posedge clk) begin
    if (!rst_n) begin
      last_add  <= 3'd0;
      last_live <= 1'b0;
    end else if (dut.own_add_valid_q) begin
      last_add  <= dut.own_add_desc_q;
      last_live <= !(pb_free_valid && free_ptr == dut.own_add_desc_q);
    end else if (pb_free_valid && free_ptr == last_add) begin
      last_live <= 1'b0;
    end
  end

  // bias queue: every distance is taken down from the cap and stays within a few grants of it,
  // so the signed tests of the unit are exact
  logic room_ok;
  logic ends_ok;
  logic last_ok;
  logic marks_ok;
  logic empty_ok;
  logic reach_ok;
  always @(*) begin
    reach_ok = 1'b1;
    room_ok  = 1'b1;
    ends_ok  = 1'b1;
    last_ok  = 1'b1;
    marks_ok = 1'b1;
    empty_ok = 1'b1;
    for (int s = 0; s < NUM_STAGES; s++) begin
      logic [COUNT_W-1:0] cap;
      logic [COUNT_W-1:0] room;
      logic [COUNT_W-1:0] pending;
      logic [COUNT_W-1:0] mark_new_back;
      logic [COUNT_W-1:0] mark_back;
      logic [COUNT_W-1:0] reach;
      logic [COUNT_W-1:0] reach_cap;
      cap = count(dut.own_cap_q, s);
      room = cap - count(dut.own_used_q, s);
      pending = dut.own_add_valid_q ? COUNT_W'(dut.own_add_bias_q[s*W+:W]) : '0;
      if (room > MAX) room_ok = 1'b0;

      // a grant in flight already counts against the layers decided before it
      for (int d = 0; d < 8; d++) begin
        if (billed[d] && cap + pending - count(
                dut.own_end_q[d*STAGE_COUNT_W+:STAGE_COUNT_W], s
            ) > grants(
                decided - 4'd1 - {1'b0, pos(3'(d))}
            ))
          ends_ok = 1'b0;
      end
      if (last_live && count(dut.own_end_q[last_add*STAGE_COUNT_W+:STAGE_COUNT_W], s) != cap)
        last_ok = 1'b0;
      mark_new_back = cap - count(dut.own_mark_new_q, s);
      mark_back = cap - count(dut.own_mark_q, s);
      if (dut.own_mark_new_valid_q && mark_new_back > room + grants(
              dut.own_reach_valid_q ? 4'd7 : 4'd8
          ))
        marks_ok = 1'b0;
      // the use moves up at most once between a free and the capture of its retire mark, and
      // once more before the mark is applied
      if (dut.own_mark_valid_q && mark_back > room + grants(dut.own_reach_valid_q ? 4'd8 : 4'd9))
        marks_ok = 1'b0;
      // a take holds the low half of the sum and its comparison with the mark in its first
      // cycle, and moves the use to at most the cap of its first cycle in its second
      if (dut.own_take_valid_q) begin
        logic [LOW_W:0] sum_low;
        logic [LOW_W:0] take_low;
        logic [COUNT_W-1:0] take;
        logic [COUNT_W-1:0] used;
        used = count(dut.own_used_q, s);
        sum_low = dut.own_sum_low_q[s*(LOW_W+1)+:LOW_W+1];
        take_low = sum_low - {1'b0, used[LOW_W-1:0]};
        take = {dut.own_take_high_q[s*HIGH_W+:HIGH_W], take_low[LOW_W-1:0]};
        if (take_low[LOW_W] || take > MAX) reach_ok = 1'b0;
        if (dut.own_mark_over_q[s] != (count(
                dut.own_mark_q, s
            ) % (1 << LOW_W) > sum_low[LOW_W-1:0]))
          reach_ok = 1'b0;
      end
      reach = count(dut.own_reach_q, s);
      reach_cap = count(dut.own_reach_cap_q, s);
      if (dut.own_reach_valid_q) begin
        if (reach - count(dut.own_used_q, s) > MAX) reach_ok = 1'b0;
        if (reach_cap - count(dut.own_used_q, s) > MAX) reach_ok = 1'b0;
        if (cap - reach_cap > MAX) reach_ok = 1'b0;
        if (dut.own_short_carry_q[s] != (reach_cap % (1 << LOW_W) > reach % (1 << LOW_W)))
          reach_ok = 1'b0;
      end
      if (billed == 8'd0) begin
        if (dut.own_mark_new_valid_q) begin
          if (count(dut.own_mark_new_q, s) != cap) empty_ok = 1'b0;
        end else if (dut.own_mark_valid_q) begin
          if (count(dut.own_mark_q, s) != cap) empty_ok = 1'b0;
        end else if (dut.own_reach_valid_q) begin
          if (reach_cap != cap || reach - count(dut.own_used_q, s) < room) empty_ok = 1'b0;
        end else if (room != '0) begin
          empty_ok = 1'b0;
        end
      end
    end
  end

  wire nothing_owed = owing == 8'd0 && billed == 8'd0 && queued == 8'd0 && !dut.own_add_valid_q &&
      !dut.own_dep_valid_q && !dut.own_rel_valid_q;
  wire marks_used = !dut.own_mark_new_valid_q && !dut.own_mark_valid_q && !dut.own_reach_valid_q;

  always @(*) begin
    if (rst_n) begin
      // the property: nothing owed and no retire mark pending leaves O at zero
      assert (!(nothing_owed && marks_used) || (owed_now(
          0
      ) == '0 && owed_now(
          1
      ) == '0 && owed_now(
          2
      ) == '0 && owed_now(
          3
      ) == '0 && dut.own_cap_q == dut.own_used_q));

      // helpers
      assert (pulse_sums);
      assert (pulse_halves);
      assert (pulse_parts);
      assert (room_ok);
      assert (ends_ok);
      assert (last_ok);
      assert (marks_ok);
      assert (empty_ok);
      assert (reach_ok);
      assert (!(dut.own_take_valid_q && dut.own_reach_valid_q));
      assert (dut.own_rel_valid_q || drop_is_deposit);
      assert (last_live == billed[last_add]);
      assert (last_live || billed == 8'd0);
      for (int d = 0; d < 8; d++) assert (!billed[d] || pos(3'(d)) <= pos(last_add));
      assert ((queued & ~owing) == 8'd0);
      assert ((billed & ~decided_bit) == 8'd0);
      assert (((admitted | ended) & ~decided_bit) == 8'd0);
      assert ((ended & ~admitted) == 8'd0);
      assert ((ended & discarded) == 8'd0);
      assert ((queued & decided_bit & ~discarded) == 8'd0);
      assert ((owing & decided_bit & ~admitted) == 8'd0);
      assert ((owing & ended & ~dropping) == 8'd0);
      assert ((owing & (~decided_bit | discarded) & ~queued & ~dropping) == 8'd0);
      assert (!dut.own_dep_valid_q || (owing[dut.own_dep_desc_q] && !queued[dut.own_dep_desc_q]));
      assert (!dut.own_dep_valid_q || !decided_bit[dut.own_dep_desc_q] || ended[dut.own_dep_desc_q]);
      assert (!dut.own_rel_valid_q || !decided_bit[dut.own_rel_desc_q] ||
              discarded[dut.own_rel_desc_q]);
      assert (!dut.own_rel_valid_q || (owing[dut.own_rel_desc_q] && !queued[dut.own_rel_desc_q]));
      assert (!(dut.own_dep_valid_q && dut.own_rel_valid_q && dut.own_dep_desc_q == dut.own_rel_desc_q));
      assert (dut.own_add_valid_q || dut.own_add_pulse_q == '0);
      if (dut.own_add_valid_q) begin
        assert (!owing[dut.own_add_desc_q] && !billed[dut.own_add_desc_q]);
        assert (decided != 4'd0 && pos(dut.own_add_desc_q) == 3'(decided - 4'd1));
        assert (admitted[dut.own_add_desc_q] && !ended[dut.own_add_desc_q] &&
                !discarded[dut.own_add_desc_q]);
        assert (dut.own_add_pulse_q == table_pulse[dut.own_add_desc_q*STAGE_W+:STAGE_W]);
        assert (dut.own_add_bias_q == table_bias[dut.own_add_desc_q*STAGE_W+:STAGE_W]);
        for (int s = 0; s < NUM_STAGES; s++)
        assert (count(
            dut.own_cap_q, s
        ) - count(
            dut.own_used_q, s
        ) + COUNT_W'(dut.own_add_bias_q[s*W+:W]) <= MAX);
      end
      assert (decided <= 4'd8);
      assert ((billed & ~admitted) == 8'd0);
    end
  end

endmodule
