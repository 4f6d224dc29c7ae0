module mpc_log_sva (
    clk,
    rst_n,
    reg_log_pop,
    log_count,
    log_head,
    log_next_q,
    log_rd_ptr_q,
    log_wr_ptr_q,
    log_write,
    log_ram_rd_en,
    log_ram_rd_addr,
    log_staging_count_q,
    log_overflow
);

  // checks start one cycle after reset, because reset releases at a clock edge and the first
  // edge after it still finds every register at its reset value
  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_armed_q <= 1'b0;
    else sva_armed_q <= 1'b1;
  end

  `include "mpc_params.vh"

  localparam BODY_W = LOG_OVER_LSB + NUM_STAGES;
  localparam STAGING_DEPTH = 16;
  localparam STAGING_IDX_W = 4;

  input logic clk;
  input logic rst_n;
  input logic reg_log_pop;
  input logic [LOG_IDX_W:0] log_count;
  input logic [LOG_ENTRY_W-1:0] log_head;
  input logic [BODY_W-1:0] log_next_q;
  input logic [LOG_IDX_W-1:0] log_rd_ptr_q;
  input logic [LOG_IDX_W-1:0] log_wr_ptr_q;
  input logic log_write;
  input logic log_ram_rd_en;
  input logic [LOG_IDX_W-1:0] log_ram_rd_addr;
  input logic [STAGING_IDX_W:0] log_staging_count_q;
  input logic [1:0] log_overflow;

  wire [LOG_IDX_W-1:0] log_used = log_wr_ptr_q - log_rd_ptr_q;

  // count and pointers
  ap_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) log_count <= LOG_DEPTH);

  ap_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) log_count <= $past(
      log_count
  ) + 1 && log_count + 1 >= $past(
      log_count
  ));

  ap_pointers_match_count :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) log_used == log_count[LOG_IDX_W-1:0]);

  ap_no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      log_count == LOG_DEPTH && !reg_log_pop |-> !log_write);

  // ram ports
  ap_ram_no_same_address :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      !(log_ram_rd_en && log_write && log_ram_rd_addr == log_wr_ptr_q));

  // head read-out
  ap_empty_head_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) log_count == 0 |-> log_head == '0);

  ap_pop_shows_next :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      reg_log_pop && log_count > 1 |=> log_head[BODY_W-1:0] == $past(
      log_next_q
  ));

  ap_upper_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) log_head[LOG_ENTRY_W-1:BODY_W] == '0);

  // staging
  ap_staging_range :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) log_staging_count_q <= STAGING_DEPTH);

  // the unit bench overruns the staging queue on purpose and defines MPC_SVA_LOG_OVERRUN
`ifndef MPC_SVA_LOG_OVERRUN
  ap_staging_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q) log_overflow == '0);
`endif

endmodule

bind mpc_log mpc_log_sva u_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .reg_log_pop        (reg_log_pop),
    .log_count          (log_count),
    .log_head           (log_head),
    .log_next_q         (log_next_q),
    .log_rd_ptr_q       (log_rd_ptr_q),
    .log_wr_ptr_q       (log_wr_ptr_q),
    .log_write          (log_write),
    .log_ram_rd_en      (log_ram_rd_en),
    .log_ram_rd_addr    (log_ram_rd_addr),
    .log_staging_count_q(log_staging_count_q),
    .log_overflow       (log_overflow)
);
