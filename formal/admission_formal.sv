module admission_formal (
    input logic         clk,
    input logic         est_rec_valid,
    input logic [  2:0] est_rec_desc,
    input logic [191:0] est_rec_pulse,
    input logic [191:0] est_rec_bias,
    input logic [  7:0] est_rec_seq,
    input logic [ 15:0] est_rec_tag,
    input logic [ 15:0] est_rec_shot,
    input logic         est_rec_discard,
    input logic [  7:0] int_cur_seq,
    input logic         pb_start_valid,
    input logic [  2:0] pb_start_desc,
    input logic         pb_end_valid,
    input logic [  2:0] pb_end_desc,
    input logic         pb_free_valid,
    input logic [  2:0] pb_free_desc,
    input logic [191:0] thm_model,
    input logic [191:0] thm_pend,
    input logic         thm_publish,
    input logic         thm_bias_valid,
    input logic [191:0] thm_bias_dep,
    input logic [191:0] reg_budget,
    input logic [ 15:0] reg_cooldown,
    input logic [  7:0] reg_defer_max,
    input logic         reg_dec_commit_req,
    input logic         reg_flush,
    input logic         trp_set
);

  logic       rst_n = 1'b0;
  logic [7:0] adm_admit;
  logic [7:0] adm_discard;

  always @(posedge clk) rst_n <= 1'b1;

  mpc_admission dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .est_rec_valid     (est_rec_valid),
      .est_rec_desc      (est_rec_desc),
      .est_rec_pulse     (est_rec_pulse),
      .est_rec_bias      (est_rec_bias),
      .est_rec_seq       (est_rec_seq),
      .est_rec_tag       (est_rec_tag),
      .est_rec_shot      (est_rec_shot),
      .est_rec_discard   (est_rec_discard),
      .int_cur_seq       (int_cur_seq),
      .pb_start_valid    (pb_start_valid),
      .pb_start_desc     (pb_start_desc),
      .pb_end_valid      (pb_end_valid),
      .pb_end_desc       (pb_end_desc),
      .pb_free_valid     (pb_free_valid),
      .pb_free_desc      (pb_free_desc),
      .thm_model         (thm_model),
      .thm_pend          (thm_pend),
      .thm_publish       (thm_publish),
      .thm_bias_valid    (thm_bias_valid),
      .thm_bias_dep      (thm_bias_dep),
      .reg_budget        (reg_budget),
      .reg_cooldown      (reg_cooldown),
      .reg_defer_max     (reg_defer_max),
      .reg_dec_commit_req(reg_dec_commit_req),
      .reg_flush         (reg_flush),
      .trp_set           (trp_set),
      .adm_admit         (adm_admit),
      .adm_discard       (adm_discard),
      .adm_abort_valid   (),
      .adm_abort_seq     (),
      .adm_dep_valid     (),
      .adm_dep_pulse     (),
      .adm_admit_evt     (),
      .adm_defer_evt     (),
      .adm_abort_evt     (),
      .adm_log_valid     (),
      .adm_log_kind      (),
      .adm_log_cause     (),
      .adm_log_stages    (),
      .adm_log_defers    (),
      .adm_log_tag       (),
      .adm_log_shot      (),
      .adm_commit_go     ()
  );

  // the decision bits stay exclusive whatever the other units do, so every input is left free
  always @(posedge clk) if (rst_n) assert ((adm_admit & adm_discard) == 8'd0);

endmodule
