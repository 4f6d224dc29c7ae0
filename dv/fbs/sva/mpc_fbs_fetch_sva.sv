module mpc_fbs_fetch_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_prog_valid,
    input logic        reg_prog_write,
    input logic        exe_fetch_run,
    input logic [ 1:0] exe_fetch_take,
    input logic        exe_fetch_redirect,
    input logic [11:0] exe_fetch_redirect_pc,
    input logic        exe_fetch_redirect_hit,
    input logic        fet_head_valid,
    input logic [64:0] fet_head_word,
    input logic [11:0] fet_head_pc,
    input logic        fet_next_valid,
    input logic [64:0] fet_next_word,
    input logic        fet_target_valid,
    input logic [64:0] fet_target_word,
    input logic        fet_prog_rvalid,
    input logic        fet_ram_en,
    input logic        fet_ram_write
);

  `include "mpc_fbs_params.vh"

  // cycles a control word may wait at the head before its successor and target must both be there
  localparam int WAIT_BOUND = 3;
  localparam int WAIT_CNT_W = 3;

  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_armed_q <= 1'b0;
    else sva_armed_q <= 1'b1;
  end

  function automatic logic is_control_flow(input logic [WORD_W-1:0] word);
    logic [OP_W-1:0] op;
    op = word[OP_MSB:OP_LSB];
    return word[KIND_MSB:KIND_LSB] == KIND_CONTROL &&
        (op == OP_BRANCH || op == OP_JUMP || op == OP_CALL || op == OP_LOOP);
  endfunction

  logic head_control;
  logic head_waits;
  logic [PC_W-1:0] redirect_start;
  logic [WAIT_CNT_W-1:0] wait_cycles_q;
  logic resolved_q;
  logic follow_q;

  assign head_control = fet_head_valid && is_control_flow(fet_head_word);
  assign head_waits = exe_fetch_run && head_control && exe_fetch_take == 2'd0 &&
      !exe_fetch_redirect && !reg_prog_valid;
  assign redirect_start = exe_fetch_redirect_pc + PC_W'(exe_fetch_redirect_hit);

  // a control word that has waited leaves the stream without a gap behind it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolved_q <= 1'b0;
      follow_q   <= 1'b0;
    end else begin
      resolved_q <= exe_fetch_run && !reg_prog_valid && wait_cycles_q >= WAIT_CNT_W'(WAIT_BOUND) &&
          (exe_fetch_redirect ? exe_fetch_redirect_hit : exe_fetch_take != 2'd0);
      follow_q <= resolved_q && exe_fetch_run && !reg_prog_valid && !exe_fetch_redirect &&
          exe_fetch_take == 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_cycles_q <= '0;
    else if (!head_waits) wait_cycles_q <= '0;
    else if (wait_cycles_q != '1) wait_cycles_q <= wait_cycles_q + 1'b1;
  end

  // what exec may ask
  a_take_range :
  assert property (@(posedge clk) disable iff (!rst_n) exe_fetch_take != 2'd3);

  a_take_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      exe_fetch_run && !exe_fetch_redirect && exe_fetch_take != 2'd0 |->
      fet_head_valid && fet_head_pc != PC_OVERRUN);

  a_take_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      exe_fetch_run && !exe_fetch_redirect && exe_fetch_take == 2'd2 |->
      fet_next_valid && fet_head_pc < PC_OVERRUN - 1);

  a_hit_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      exe_fetch_redirect && exe_fetch_redirect_hit |->
      fet_target_valid && exe_fetch_redirect_pc == PC_W'(fet_head_word[TARGET_MSB:TARGET_LSB]));

  a_redirect_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      exe_fetch_redirect |-> exe_fetch_redirect_pc <= PC_OVERRUN);

  a_start_redirects :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) $rose(
      exe_fetch_run
  ) |-> exe_fetch_redirect);

  a_port_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) reg_prog_valid |-> !exe_fetch_run);

  // words held for exec
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      exe_fetch_run && fet_head_valid && exe_fetch_take == 2'd0 && !exe_fetch_redirect |=>
      !exe_fetch_run || (fet_head_valid && $stable(
      fet_head_word
  ) && $stable(
      fet_head_pc
  )));

  a_next_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      exe_fetch_run && fet_next_valid && exe_fetch_take == 2'd0 && !exe_fetch_redirect |=>
      !exe_fetch_run || (fet_next_valid && $stable(
      fet_next_word
  )));

  a_target_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      exe_fetch_run && fet_target_valid && exe_fetch_take == 2'd0 && !exe_fetch_redirect &&
      !reg_prog_valid |=>
      !exe_fetch_run || (fet_target_valid && $stable(
      fet_target_word
  )));

  a_target_control :
  assert property (@(posedge clk) disable iff (!rst_n) fet_target_valid |-> head_control);

  a_next_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) fet_next_valid |-> fet_head_valid);

  a_head_pc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      fet_head_valid |-> fet_head_pc <= PC_OVERRUN);

  a_past_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      fet_head_valid && fet_head_pc == PC_OVERRUN |->
      !fet_next_valid && fet_head_word[KIND_MSB:KIND_LSB] == KIND_CONTROL &&
      fet_head_word[OP_MSB:OP_LSB] == '0);

  // timing promised to exec
  // a hit may show the word after the target one cycle earlier, and exec may already take it
  a_redirect_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      exe_fetch_redirect && exe_fetch_run ##1
      exe_fetch_run && !exe_fetch_redirect && !reg_prog_valid |=>
      fet_head_valid && fet_head_pc == $past(
      redirect_start, 2
  ) + PC_W'($past(
      exe_fetch_take
  )));

  a_wait_successors :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_cycles_q >= WAIT_CNT_W'(WAIT_BOUND) |-> fet_next_valid && fet_target_valid);

  a_take_two_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      exe_fetch_run && !exe_fetch_redirect && exe_fetch_take == 2'd2 && !reg_prog_valid |=>
      fet_head_valid);

  a_hit_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      exe_fetch_run && exe_fetch_redirect && exe_fetch_redirect_hit && !reg_prog_valid |=>
      fet_head_valid && fet_head_pc == $past(
      redirect_start
  ));

  a_resolved_head :
  assert property (@(posedge clk) disable iff (!rst_n) resolved_q |-> fet_head_valid);

  a_resolved_follow :
  assert property (@(posedge clk) disable iff (!rst_n) follow_q |-> fet_head_valid);

  // memory ownership
  a_no_read_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      fet_ram_en && !reg_prog_valid |-> exe_fetch_run);

  a_write_from_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      fet_ram_write |-> reg_prog_valid && reg_prog_write && fet_ram_en);

  a_port_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_prog_valid && !reg_prog_write |-> ##2 fet_prog_rvalid);

  a_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) fet_prog_rvalid |-> $past(
      reg_prog_valid && !reg_prog_write, 2
  ));

  c_hit :
  cover property (@(posedge clk) disable iff (!rst_n) exe_fetch_redirect && exe_fetch_redirect_hit);

  c_take_two :
  cover property (@(posedge clk) disable iff (!rst_n) exe_fetch_take == 2'd2);

  c_past_end :
  cover property (@(posedge clk) disable iff (!rst_n) fet_head_valid && fet_head_pc == PC_OVERRUN);

  c_branch_wait :
  cover property (@(posedge clk) disable iff (!rst_n) wait_cycles_q == WAIT_CNT_W'(WAIT_BOUND));

endmodule

bind mpc_fbs_fetch mpc_fbs_fetch_sva u_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .reg_prog_valid        (reg_prog_valid),
    .reg_prog_write        (reg_prog_write),
    .exe_fetch_run         (exe_fetch_run),
    .exe_fetch_take        (exe_fetch_take),
    .exe_fetch_redirect    (exe_fetch_redirect),
    .exe_fetch_redirect_pc (exe_fetch_redirect_pc),
    .exe_fetch_redirect_hit(exe_fetch_redirect_hit),
    .fet_head_valid        (fet_head_valid),
    .fet_head_word         (fet_head_word),
    .fet_head_pc           (fet_head_pc),
    .fet_next_valid        (fet_next_valid),
    .fet_next_word         (fet_next_word),
    .fet_target_valid      (fet_target_valid),
    .fet_target_word       (fet_target_word),
    .fet_prog_rvalid       (fet_prog_rvalid),
    .fet_ram_en            (fet_ram_en),
    .fet_ram_write         (fet_ram_write)
);
