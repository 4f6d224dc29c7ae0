module mpc_intake_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       s_axis_tvalid,
    input logic       s_axis_tready,
    input logic       s_axis_tlast,
    input logic       reg_enable,
    input logic       reg_est_commit_req,
    input logic       int_commit_go,
    input logic       est_idle,
    input logic [9:0] pb_que_rd_ptr,
    input logic       int_que_wr_en,
    input logic [8:0] int_que_wr_idx,
    input logic       int_open_valid,
    input logic [2:0] int_open_desc,
    input logic       int_est_valid,
    input logic       int_est_close,
    input logic       int_close_valid,
    input logic [2:0] int_close_desc,
    input logic [8:0] int_close_count,
    input logic       int_close_discard,
    input logic [7:0] int_est_seq,
    input logic       int_format_evt,
    input logic       int_log_valid,
    input logic       int_dropping,
    input logic       int_in_layer,
    input logic [7:0] int_cur_seq,
    input logic       int_has_layer,
    input logic       int_do_write,
    input logic       int_do_open,
    input logic       int_closing_s3,
    input logic       int_port_layer,
    input logic       int_pipe_empty,
    input logic [9:0] int_wr_ptr,
    input logic [3:0] int_desc_free
);

  // checks start one cycle after reset, because reset releases at a clock edge and the first
  // edge after it still finds every register at its reset value
  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_armed_q <= 1'b0;
    else sva_armed_q <= 1'b1;
  end

  logic [8:0] next_write;
  logic [2:0] next_open;
  logic [2:0] next_close;
  logic [3:0] layers_open;
  logic [7:0] seq_expected;
  wire        first_layer = int_do_open && !int_has_layer;
  wire  [9:0] que_used = int_wr_ptr - pb_que_rd_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_write <= '0;
      next_open <= '0;
      next_close <= '0;
      layers_open <= '0;
      seq_expected <= '0;
    end else begin
      if (int_que_wr_en) next_write <= int_que_wr_idx + 1'b1;
      if (int_open_valid) next_open <= int_open_desc + 1'b1;
      if (int_close_valid) next_close <= int_close_desc + 1'b1;
      layers_open  <= layers_open + int_open_valid - int_close_valid;
      seq_expected <= int_cur_seq + first_layer;
    end
  end

  // handshake
  a_ready_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !reg_enable |-> !s_axis_tready);

  a_bubble_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
    s_axis_tvalid && s_axis_tready && s_axis_tlast |=> !s_axis_tready);

  // commit
  a_go_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_commit_go |=> !int_commit_go);

  a_go_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_commit_go |-> reg_est_commit_req);

  a_go_after_estimates :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
    int_commit_go |-> est_idle && int_pipe_empty);

  a_go_takes_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_commit_go |-> !s_axis_tready);

  a_go_outside_layer :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_commit_go |-> !int_in_layer);

  // the hold never outlasts the estimator draining
  a_go_once_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
    reg_est_commit_req && !int_commit_go && !int_in_layer && int_pipe_empty && est_idle &&
        (!int_port_layer || int_dropping) |=> int_commit_go);

  a_go_within_idle_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $rose(
      reg_est_commit_req
  ) && !int_port_layer |-> ##[0:23] int_commit_go);

  a_go_within_layer_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
    reg_est_commit_req && s_axis_tvalid && s_axis_tready && s_axis_tlast |-> ##[1:24] int_commit_go);

  // store and descriptors
  a_store_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) que_used <= 10'd512);

  a_write_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_do_write |-> que_used < 10'd512);

  a_writes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_que_wr_en |-> int_que_wr_idx == next_write);

  a_open_has_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_do_open |-> int_desc_free != 4'd0);

  a_free_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_desc_free <= 4'd8);

  a_opens_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_open_valid |-> int_open_desc == next_open);

  a_closes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
    int_close_valid |-> int_close_desc == next_close);

  a_closes_follow_opens :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
    int_close_valid |-> layers_open != 4'd0 || int_open_valid);

  a_close_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_close_valid |-> int_close_count <= 9'd256);

  // tokens
  a_single_token_source :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !(int_closing_s3 && int_do_write));

  a_close_token_with_close :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
    int_est_valid && int_est_close |-> int_close_valid);

  a_close_with_close_token :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
    int_close_valid |-> int_est_valid && int_est_close);

  // shot sequence number
  a_seq_only_at_first_layer :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_cur_seq == seq_expected);

  a_layer_has_seq :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_in_layer |-> int_has_layer);

  a_close_seq_current :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
    int_close_valid && !int_close_discard |-> int_est_seq == int_cur_seq);

  // status
  a_log_with_format :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) int_format_evt == int_log_valid);

  a_status_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) !(int_dropping && int_in_layer));

endmodule

bind mpc_intake mpc_intake_sva u_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_tvalid     (s_axis_tvalid),
    .s_axis_tready     (s_axis_tready),
    .s_axis_tlast      (s_axis_tlast),
    .reg_enable        (reg_enable),
    .reg_est_commit_req(reg_est_commit_req),
    .int_commit_go     (int_commit_go),
    .est_idle          (est_idle),
    .pb_que_rd_ptr     (pb_que_rd_ptr),
    .int_que_wr_en     (int_que_wr_en),
    .int_que_wr_idx    (int_que_wr_idx),
    .int_open_valid    (int_open_valid),
    .int_open_desc     (int_open_desc),
    .int_est_valid     (int_est_valid),
    .int_est_close     (int_est_close),
    .int_close_valid   (int_close_valid),
    .int_close_desc    (int_close_desc),
    .int_close_count   (int_close_count),
    .int_close_discard (int_close_discard),
    .int_est_seq       (int_est_seq),
    .int_format_evt    (int_format_evt),
    .int_log_valid     (int_log_valid),
    .int_dropping      (int_dropping),
    .int_in_layer      (int_in_layer),
    .int_cur_seq       (int_cur_seq),
    .int_has_layer     (int_has_layer),
    .int_do_write      (int_do_write),
    .int_do_open       (int_do_open),
    .int_closing_s3    (int_closing_s3),
    .int_port_layer    (int_port_layer),
    .int_pipe_empty    (int_pipe_empty),
    .int_wr_ptr        (int_wr_ptr),
    .int_desc_free     (int_desc_free)
);
