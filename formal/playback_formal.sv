module playback_formal (
    input logic         clk,
    input logic         int_open_valid,
    input logic         int_close_valid,
    input logic [  8:0] int_close_count,
    input logic [ 15:0] int_close_length,
    input logic         int_close_discard,
    input logic [  7:0] adm_admit,
    input logic [  7:0] adm_discard,
    input logic [  7:0] wak_ready,
    input logic         trp_active,
    input logic         reg_flush,
    input logic [255:0] que_rd_data
);

  logic       rst_n = 1'b0;
  logic [2:0] int_open_desc;
  logic [2:0] int_close_desc;
  logic [9:0] int_close_base;
  logic       pb_que_rd_en;
  logic [8:0] pb_que_rd_idx;
  logic [9:0] pb_que_rd_ptr;
  logic [3:0] gen_issue_valid;
  logic       pb_start_valid;
  logic [2:0] pb_start_desc;
  logic       pb_end_valid;
  logic [2:0] pb_end_desc;
  logic       pb_end_stopped;
  logic       pb_free_valid;
  logic [2:0] pb_free_desc;
  logic       pb_running;
  logic [2:0] pb_run_desc;
  logic       pb_underrun_evt;

  always @(posedge clk) rst_n <= 1'b1;

  mpc_playback dut (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .gen_issue_channel(),
      .gen_issue_wave   (),
      .gen_issue_amp    (),
      .gen_issue_dur    (),
      .pb_start_valid   (pb_start_valid),
      .pb_start_desc    (pb_start_desc),
      .pb_end_valid     (pb_end_valid),
      .pb_end_desc      (pb_end_desc),
      .pb_end_stopped   (pb_end_stopped),
      .pb_free_valid    (pb_free_valid),
      .pb_free_desc     (pb_free_desc),
      .pb_running       (pb_running),
      .pb_run_desc      (pb_run_desc),
      .pb_remain        (),
      .pb_head_desc     (),
      .pb_idle          (),
      .pb_underrun_evt  (pb_underrun_evt)
  );

  // descriptor life at the ports
  logic [2:0] open_next = 3'd0;
  logic [2:0] close_next = 3'd0;
  logic [2:0] free_next = 3'd0;
  logic [3:0] held = 4'd0;
  logic [3:0] unclosed = 4'd0;
  logic [7:0] closed = 8'd0;
  logic [7:0] closed_discard = 8'd0;
  logic [7:0] started = 8'd0;
  logic [7:0] running = 8'd0;
  logic [7:0] ended = 8'd0;
  logic [9:0] layer_end             [8];
  logic [9:0] written = 10'd0;
  logic [9:0] rd_ptr = 10'd0;
  logic       trip_last = 1'b0;
  logic       stopped_last = 1'b0;
  logic       flush_last = 1'b0;
  logic [7:0] admit_last = 8'd0;
  logic [7:0] discard_last = 8'd0;
  logic [7:0] freed_last = 8'd0;

  assign int_open_desc  = open_next;
  assign int_close_desc = close_next;
  assign int_close_base = written;

  wire [7:0] start_bit = pb_start_valid ? 8'd1 << pb_start_desc : 8'd0;
  wire [7:0] end_bit = pb_end_valid ? 8'd1 << pb_end_desc : 8'd0;
  wire [7:0] free_bit = pb_free_valid ? 8'd1 << pb_free_desc : 8'd0;
  wire [7:0] close_bit = int_close_valid ? 8'd1 << int_close_desc : 8'd0;
  wire [7:0] retired = ~started & (closed_discard | adm_discard);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_next <= 3'd0;
      close_next <= 3'd0;
      free_next <= 3'd0;
      held <= 4'd0;
      unclosed <= 4'd0;
      closed <= 8'd0;
      closed_discard <= 8'd0;
      started <= 8'd0;
      running <= 8'd0;
      ended <= 8'd0;
      written <= 10'd0;
      rd_ptr <= 10'd0;
      trip_last <= 1'b0;
      stopped_last <= 1'b0;
      flush_last <= 1'b0;
      admit_last <= 8'd0;
      discard_last <= 8'd0;
      freed_last <= 8'd0;
    end else begin
      if (int_open_valid) open_next <= open_next + 3'd1;
      if (int_close_valid) close_next <= close_next + 3'd1;
      if (pb_free_valid) free_next <= free_next + 3'd1;
      held <= held + int_open_valid - pb_free_valid;
      unclosed <= unclosed + int_open_valid - int_close_valid;
      closed <= (closed | close_bit) & ~free_bit;
      closed_discard <= (closed_discard & ~free_bit) | (int_close_discard ? close_bit : 8'd0);
      started <= (started | start_bit) & ~free_bit;
      running <= (running | start_bit) & ~end_bit;
      ended <= (ended | end_bit) & ~free_bit;
      if (int_close_valid) begin
        layer_end[int_close_desc] <= written + {1'b0, int_close_count};
        written <= written + {1'b0, int_close_count};
      end
      rd_ptr <= pb_que_rd_ptr;
      trip_last <= trp_active;
      stopped_last <= pb_end_valid && pb_end_stopped;
      flush_last <= reg_flush;
      admit_last <= adm_admit;
      discard_last <= adm_discard;
      freed_last <= free_bit;
    end
  end

  // older layers of the queue, oldest first from free_next
  function automatic logic older(input logic [2:0] first, input logic [2:0] a, input logic [2:0] b);
    older = (a - first) < (b - first);
  endfunction

  logic [7:0] settled;
  logic [7:0] admit_order_ok;
  logic       start_order_ok;

  always @(*) begin
    start_order_ok = 1'b1;
    for (int d = 0; d < 8; d++) begin
      settled[d] = started[d] | closed_discard[d] | adm_discard[d];
      if (older(free_next, 3'(d), pb_start_desc) && !settled[d]) start_order_ok = 1'b0;
    end
    for (int d = 0; d < 8; d++) begin
      admit_order_ok[d] = 1'b1;
      for (int e = 0; e < 8; e++) begin
        if (older(free_next, 3'(e), 3'(d)) && !(adm_admit[e] | settled[e]))
          admit_order_ok[d] = 1'b0;
      end
    end
  end

  wire [ 7:0] held_mask = 8'((9'd1 << held) - 9'd1);
  wire [15:0] held_twice = {8'd0, held_mask} << free_next;
  wire [ 7:0] allocated_bit = held_twice[7:0] | held_twice[15:8];
  wire [ 7:0] closed_mask = 8'((9'd1 << (held - unclosed)) - 9'd1);
  wire [15:0] closed_twice = {8'd0, closed_mask} << free_next;
  wire [ 7:0] closed_bit = closed_twice[7:0] | closed_twice[15:8];

  // intake side
  always @(*) begin
    if (rst_n) begin
      assume (!int_open_valid || held < 4'd8);
      assume (!int_close_valid || unclosed != 4'd0);
      assume (int_close_count <= 9'd8);
      assume (int_close_length <= 16'd6);
      assume (int_close_discard || int_close_length != 16'd0);
    end
  end

  // admission side
  // an admitted layer is discarded only in the cycle after a flush or a trip, both of which
  // playback sees itself
  always @(*) begin
    if (rst_n) begin
      for (int d = 0; d < 8; d++) begin
        assume (!(adm_admit[d] && adm_discard[d]));
        if (freed_last[d]) assume (!adm_admit[d] && !adm_discard[d]);
        if (adm_discard[d] && !discard_last[d]) begin
          assume (closed[d] && allocated_bit[d] && !started[d]);
          assume (!admit_last[d] || flush_last || trip_last);
        end
        if (adm_admit[d] && !admit_last[d]) begin
          assume (closed[d] && allocated_bit[d] && !started[d] && !closed_discard[d]);
          assume (admit_order_ok[d]);
        end
        if (discard_last[d] && !freed_last[d]) assume (adm_discard[d]);
        if (admit_last[d] && !freed_last[d]) assume (adm_admit[d] || adm_discard[d]);
      end
    end
  end

  // properties
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!pb_free_valid || pb_free_desc == free_next);
      assert (!pb_free_valid || held != 4'd0);
      assert (!pb_free_valid || closed[pb_free_desc]);
      assert (!pb_free_valid || !running[pb_free_desc]);
      assert (!pb_free_valid || ended[pb_free_desc] || retired[pb_free_desc]);

      assert (!pb_start_valid || allocated_bit[pb_start_desc]);
      assert (!pb_start_valid || closed[pb_start_desc] && !closed_discard[pb_start_desc]);
      assert (!pb_start_valid || adm_admit[pb_start_desc] && !adm_discard[pb_start_desc]);
      assert (!pb_start_valid || !started[pb_start_desc]);
      assert (!pb_start_valid || start_order_ok);

      assert (!trip_last || gen_issue_valid == 4'd0);
      assert (!(trp_active && pb_running) || pb_end_valid && pb_end_stopped);
      assert (!pb_underrun_evt || !stopped_last);

      assert (!pb_start_valid || running == 8'd0);
      assert (!pb_end_valid || running[pb_end_desc] || start_bit[pb_end_desc]);

      assert (!pb_free_valid || pb_que_rd_ptr == layer_end[pb_free_desc]);
      assert (pb_free_valid || pb_que_rd_ptr == rd_ptr);
      assert (written - pb_que_rd_ptr <= 10'd64);
    end
  end

  // supporting invariants
  wire [2:0] free_ptr = dut.pb_free_ptr_q[2:0];
  wire [3:0] dec_rel = dut.pb_dec_ptr_q - dut.pb_free_ptr_q;
  wire [7:0] pend_s1 = dut.pb_pend_valid_s1 ? 8'd1 << dut.pb_pend_desc_s1 : 8'd0;
  wire [7:0] pend_s2 = dut.pb_pend_valid_s2 ? 8'd1 << dut.pb_pend_desc_s2 : 8'd0;
  wire [7:0] pend_s3 = dut.pb_pend_valid_s3 ? 8'd1 << dut.pb_pend_desc_s3 : 8'd0;
  wire [7:0] pending = pend_s1 | pend_s2 | pend_s3;
  wire [7:0] run_bit = dut.pb_run_q ? 8'd1 << dut.pb_run_desc_q : 8'd0;
  wire [7:0] live = started | start_bit;
  logic [7:0] decided;

  // cycles from now to the last cycle of each scheduled layer, zero when there is none
  wire [15:0] run_end = dut.pb_run_q ? dut.pb_remain_q + 16'd1 : 16'd0;
  wire [15:0] s3_end = dut.pb_len_m1_q[dut.pb_pend_desc_s3] + 16'd2;
  wire [15:0] s2_end = dut.pb_len_m1_q[dut.pb_pend_desc_s2] + 16'd3;
  wire [15:0] s1_end = dut.pb_len_m1_q[dut.pb_pend_desc_s1] + 16'd4;
  wire [15:0] last_end = dut.pb_pend_valid_s1 ? s1_end : dut.pb_pend_valid_s2 ? s2_end :
                         dut.pb_pend_valid_s3 ? s3_end : run_end;
  logic [7:0] behind_s1;
  logic [7:0] behind_s2;
  logic [7:0] behind_s3;
  logic [7:0] ahead;

  always @(*) begin
    for (int d = 0; d < 8; d++) begin
      decided[d] = {1'b0, 3'(3'(d) - free_ptr)} < dec_rel;
      behind_s1[d] = !older(free_ptr, 3'(d), dut.pb_pend_desc_s1) || live[d] || dut.pb_done_q[d] ||
          pend_s2[d] || pend_s3[d];
      behind_s2[d] = !older(free_ptr, 3'(d), dut.pb_pend_desc_s2) || live[d] || dut.pb_done_q[d] ||
          pend_s3[d];
      behind_s3[d] = !older(free_ptr, 3'(d), dut.pb_pend_desc_s3) || live[d] || dut.pb_done_q[d];
      ahead[d] = (dut.pb_pend_valid_s1 && older(free_ptr, dut.pb_pend_desc_s1, 3'(d))) ||
          (dut.pb_pend_valid_s2 && older(free_ptr, dut.pb_pend_desc_s2, 3'(d))) ||
          (dut.pb_pend_valid_s3 && older(free_ptr, dut.pb_pend_desc_s3, 3'(d)));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (free_next + 3'(pb_free_valid) == free_ptr);
      assert (held <= 4'd8 && unclosed <= held);
      assert (open_next == free_next + 3'(held));
      assert (open_next == close_next + 3'(unclosed));
      assert (closed == closed_bit);
      assert ((closed_discard & ~closed) == 8'd0);
      assert (((started | ended | running) & ~closed) == 8'd0);
      assert ((allocated_bit & ~free_bit) == dut.pb_alloc_q);
      assert ((closed & ~free_bit) == dut.pb_closed_q);
      assert ((closed_discard & ~free_bit) == dut.pb_cdisc_q);
      assert (dec_rel <= 4'd8);
      assert ((decided & ~dut.pb_alloc_q) == 8'd0);
      assert ((decided & ~closed) == 8'd0);
      assert ((dut.pb_done_q & ~decided) == 8'd0);
      assert ((live & ~free_bit & ~decided) == 8'd0);
      assert ((pending & ~decided) == 8'd0);
      assert ((pending & (live | dut.pb_done_q)) == 8'd0);
      assert ((live & dut.pb_done_q & ~ended) == 8'd0);
      assert ((decided & ~(live | pending | dut.pb_done_q)) == 8'd0);
      assert ((pending & ~(adm_admit | adm_discard)) == 8'd0);
      assert ((pending & (~closed | closed_discard)) == 8'd0);
      assert ((dut.pb_done_q & ~started & ~(closed_discard | adm_discard)) == 8'd0);
      assert ((ended & ~started) == 8'd0);
      assert ((running & ~started) == 8'd0);
      assert ((running & ended) == 8'd0);
      assert ((running | start_bit) == run_bit);
      assert ((run_bit & dut.pb_done_q) == 8'd0);
      assert ((ahead & live & ~free_bit) == 8'd0);
      assert (!dut.pb_pend_valid_s1 || behind_s1 == 8'hff);
      assert (!dut.pb_pend_valid_s2 || behind_s2 == 8'hff);
      assert (!dut.pb_pend_valid_s3 || behind_s3 == 8'hff);
      assert ((pend_s1 & pend_s2) == 8'd0 && (pend_s1 & pend_s3) == 8'd0);
      assert ((pend_s2 & pend_s3) == 8'd0);
      assert (!dut.pb_run_q || dut.pb_end_q == (dut.pb_remain_q == 16'd0));
      assert (dut.pb_run_q || !dut.pb_end_q);
      assert (dut.pb_remain_q <= 16'd5 && dut.pb_gap_q <= 16'd5);
      assert (!dut.pb_pend_valid_s3 || run_end < 16'd2);
      assert (!dut.pb_pend_valid_s2 || (dut.pb_pend_valid_s3 ? s3_end : run_end) < 16'd3);
      assert (!dut.pb_pend_valid_s1 || (dut.pb_pend_valid_s2 ? s2_end :
                                        dut.pb_pend_valid_s3 ? s3_end : run_end) < 16'd4);
      assert (last_end < dut.pb_gap_q + 16'd5);
      assert (written - rd_ptr <= {(held - unclosed), 3'd0});
      for (int d = 0; d < 8; d++) begin
        if (closed[d])
          assert (written - layer_end[d] <= {1'b0, 3'(close_next - 3'(d) - 3'd1), 3'd0});
        if (closed[d]) assert (dut.pb_last_q[d] == layer_end[d]);
        if (closed[d]) assert (dut.pb_len_m1_q[d] <= 16'd5);
      end
      assert (pb_free_valid || dut.pb_rd_ptr_q == rd_ptr);
    end
  end

endmodule
