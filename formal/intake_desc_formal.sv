module intake_desc_formal (
    input logic        clk,
    input logic        s_axis_tvalid,
    input logic [63:0] s_axis_tdata,
    input logic        s_axis_tlast,
    input logic        reg_enable,
    input logic        reg_est_commit_req,
    input logic        reg_flush,
    input logic        est_idle,
    input logic [ 9:0] pb_que_rd_ptr,
    input logic        pb_free_valid,
    input logic        adm_abort_valid,
    input logic [ 7:0] adm_abort_seq
);

  logic       rst_n = 1'b0;
  logic       s_axis_tready;
  logic       int_commit_go;
  logic       int_que_wr_en;
  logic [8:0] int_que_wr_idx;
  logic       int_open_valid;
  logic [2:0] int_open_desc;
  logic       int_close_valid;
  logic [2:0] int_close_desc;

  always @(posedge clk) rst_n <= 1'b1;

  mpc_intake dut (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .int_que_wr_data    (),
      .int_open_valid     (int_open_valid),
      .int_open_desc      (int_open_desc),
      .int_est_valid      (),
      .int_est_close      (),
      .int_est_desc       (),
      .int_est_channel    (),
      .int_est_amp        (),
      .int_est_dur        (),
      .int_est_length     (),
      .int_est_count_xy   (),
      .int_est_count_flux (),
      .int_est_count_ro   (),
      .int_est_keep_xy    (),
      .int_est_keep_flux  (),
      .int_est_keep_ro    (),
      .int_est_prev_length(),
      .int_est_seq        (),
      .int_est_tag        (),
      .int_est_shot       (),
      .int_est_discard    (),
      .int_close_valid    (int_close_valid),
      .int_close_desc     (int_close_desc),
      .int_close_base     (),
      .int_close_count    (),
      .int_close_length   (),
      .int_close_discard  (),
      .int_close_mask     (),
      .int_format_evt     (),
      .int_log_valid      (),
      .int_log_shot       (),
      .int_log_tag        (),
      .int_dropping       (),
      .int_in_layer       (),
      .int_cur_seq        ()
  );

  // allocation bookkeeping at the ports
  logic [2:0] open_next = 3'd0;
  logic [2:0] close_next = 3'd0;
  logic [3:0] held = 4'd0;
  logic [1:0] unclosed = 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_next <= 3'd0;
      close_next <= 3'd0;
      held <= 4'd0;
      unclosed <= 2'd0;
    end else begin
      if (int_open_valid) open_next <= open_next + 3'd1;
      if (int_close_valid) close_next <= close_next + 3'd1;
      held <= held + int_open_valid - pb_free_valid;
      unclosed <= unclosed + int_open_valid - int_close_valid;
    end
  end

  // a descriptor is freed only after the cycle in which it was opened
  always @(*) if (rst_n) assume (!pb_free_valid || held != 4'd0);

  // two pulse channels are enough for the overlap checks to meet
  always @(*) assume (s_axis_tdata[61:57] == 5'd0);

  // properties
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!int_open_valid || int_open_desc == open_next);
      assert (!int_open_valid || held < 4'd8);
      assert (held <= 4'd8);
      assert (!int_close_valid || int_close_desc == close_next);
      assert (!int_close_valid || unclosed != 2'd0);
      assert (!int_open_valid || unclosed == 2'd0 || (unclosed == 2'd1 && int_close_valid));
      assert (unclosed <= 2'd1);
      assert (!dut.int_do_open || dut.int_desc_free != 4'd0);
      assert (dut.int_desc_free <= 4'd8);
    end
  end

  // supporting invariants
  wire       in_layer = dut.int_state == 2'd2;
  wire [2:0] closing_desc = close_next + 3'(int_close_valid);

  always @(posedge clk) begin
    if (rst_n) begin
      assert (held + 4'(int_open_valid) + dut.int_desc_free == 4'd8);
      assert (open_next + 3'(int_open_valid) == dut.int_desc_next);
      assert (open_next == close_next + 3'(unclosed));
      assert (2'(unclosed) + 2'(int_open_valid) ==
              2'(in_layer) + 2'(dut.int_closing_s3) + 2'(int_close_valid));
      assert (!dut.int_closing_s3 || dut.int_closing_desc_s3 == closing_desc);
      assert (!in_layer || dut.int_layer_desc == closing_desc + 3'(dut.int_closing_s3));
    end
  end

endmodule
