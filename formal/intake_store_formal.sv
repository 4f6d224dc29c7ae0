module intake_store_formal (
    input logic        clk,
    input logic        s_axis_tvalid,
    input logic [63:0] s_axis_tdata,
    input logic        s_axis_tlast,
    input logic        reg_enable,
    input logic        reg_est_commit_req,
    input logic        reg_flush,
    input logic        est_idle,
    input logic [ 9:0] free_target,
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
  logic [9:0] int_close_base;
  logic [8:0] int_close_count;
  logic [9:0] pb_que_rd_ptr;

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
      .int_close_base     (int_close_base),
      .int_close_count    (int_close_count),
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

  // free pointer model
  // the free pointer may jump to any entry up to the end of the last closed layer, which covers
  // every order in which playback frees closed layers
  logic [3:0] closed_held = 4'd0;
  logic [9:0] closed_end = 10'd0;
  logic [9:0] rd_ptr = 10'd0;
  logic [9:0] written = 10'd0;

  assign pb_que_rd_ptr = pb_free_valid ? free_target : rd_ptr;

  always @(posedge clk) begin
    if (!rst_n) begin
      closed_held <= 4'd0;
      closed_end <= 10'd0;
      rd_ptr <= 10'd0;
      written <= 10'd0;
    end else begin
      closed_held <= closed_held + int_close_valid - pb_free_valid;
      if (int_close_valid) closed_end <= int_close_base + {1'b0, int_close_count};
      rd_ptr <= pb_que_rd_ptr;
      if (int_que_wr_en) written <= written + 10'd1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!pb_free_valid || closed_held != 4'd0);
      assume (!pb_free_valid || free_target - rd_ptr <= closed_end - rd_ptr);
    end
  end

  always @(*) assume (s_axis_tdata[61:57] == 5'd0);

  // properties
  always @(posedge clk) begin
    if (rst_n) begin
      assert (dut.int_wr_ptr - pb_que_rd_ptr <= 10'd512);
      assert (!dut.int_do_write || dut.int_wr_ptr - pb_que_rd_ptr < 10'd512);
      assert (written + 10'(int_que_wr_en) - pb_que_rd_ptr <= 10'd512);
      assert (!int_que_wr_en || written - pb_que_rd_ptr < 10'd512);
      assert (!int_que_wr_en || int_que_wr_idx == written[8:0]);
    end
  end

  // supporting invariants
  wire [9:0] layer_end = dut.int_layer_base + {1'b0, dut.int_count};
  wire [9:0] closing_end = dut.int_closing_base_s3 + {1'b0, dut.int_closing_count_s3};
  wire [9:0] close_end = int_close_base + {1'b0, int_close_count};

  always @(posedge clk) begin
    if (rst_n) begin
      assert (written + 10'(int_que_wr_en) == dut.int_wr_ptr);
      assert (layer_end == dut.int_wr_ptr);
      assert (!dut.int_closing_s3 || closing_end == dut.int_wr_ptr);
      assert (!int_close_valid || close_end == dut.int_wr_ptr);
      assert (closed_end - rd_ptr <= dut.int_wr_ptr - rd_ptr);
    end
  end

endmodule
