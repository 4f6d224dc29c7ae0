module mpc_fbs_fetch (
    clk,
    rst_n,
    reg_prog_valid,
    reg_prog_write,
    reg_prog_addr,
    reg_prog_wdata,
    fet_prog_rdata,
    fet_prog_rvalid,
    exe_fetch_run,
    exe_fetch_take,
    exe_fetch_redirect,
    exe_fetch_redirect_pc,
    exe_fetch_redirect_hit,
    fet_head_valid,
    fet_head_word,
    fet_head_pc,
    fet_next_valid,
    fet_next_word,
    fet_target_valid,
    fet_target_word
);

  `include "mpc_fbs_params.vh"

  localparam RAM_DATA_W = 39;
  localparam RAM_W = 2 * RAM_DATA_W;
  localparam PAD_W = RAM_W - WORD_W;
  localparam COUNT_W = 2;
  localparam HELD_W = 3;
  localparam [COUNT_W-1:0] BUF_EMPTY = 2'd0;
  localparam [COUNT_W-1:0] BUF_ONE = 2'd1;
  localparam [COUNT_W-1:0] BUF_TWO = 2'd2;
  localparam [COUNT_W-1:0] BUF_FULL = 2'd3;
  // the word shown at pc 0x800 is a reserved control word, so it can never leave as a beat
  localparam [WORD_W-1:0] PAST_END_WORD = {1'b0, CANCEL_BEAT};

  input wire clk;
  input wire rst_n;
  input wire reg_prog_valid;
  input wire reg_prog_write;
  input wire [PROG_ADDR_W-1:0] reg_prog_addr;
  input wire [WORD_W-1:0] reg_prog_wdata;
  output wire [WORD_W-1:0] fet_prog_rdata;
  output wire fet_prog_rvalid;
  input wire exe_fetch_run;
  input wire [1:0] exe_fetch_take;
  input wire exe_fetch_redirect;
  input wire [PC_W-1:0] exe_fetch_redirect_pc;
  input wire exe_fetch_redirect_hit;
  output wire fet_head_valid;
  output wire [WORD_W-1:0] fet_head_word;
  output wire [PC_W-1:0] fet_head_pc;
  output wire fet_next_valid;
  output wire [WORD_W-1:0] fet_next_word;
  output wire fet_target_valid;
  output wire [WORD_W-1:0] fet_target_word;

  // prefetch buffer, with the memory output as the entry after it
  reg [WORD_W-1:0] fet_buf0_word_q;
  reg [WORD_W-1:0] fet_buf1_word_q;
  reg [WORD_W-1:0] fet_buf2_word_q;
  reg [COUNT_W-1:0] fet_buf_count_q;
  // a copy of buffer-not-empty for the head word select, which 65 multiplexers read
  reg fet_head_buf_q;
  reg fet_ram_seq_q;
  reg fet_ram_end_q;
  reg fet_head_stay_q;
  reg fet_run_q;
  reg [PC_W-1:0] fet_head_pc_q;
  reg [PC_W-1:0] fet_fetch_pc_q;

  // target of a waiting control word, and the word after the target in the memory output
  reg fet_ram_target_q;
  reg fet_target_held_q;
  reg [WORD_W-1:0] fet_target_word_q;
  reg fet_ram_after_q;
  reg [PC_W-1:0] fet_after_pc_q;

  // program port
  reg fet_prog_read_q;
  reg fet_prog_rvalid_q;
  reg [WORD_W-1:0] fet_prog_rdata_q;

  // program memory
  wire fet_ram_en;
  wire fet_ram_write;
  wire [PROG_ADDR_W-1:0] fet_ram_addr;
  wire [RAM_W-1:0] fet_ram_wdata = {{PAD_W{1'b0}}, reg_prog_wdata};
  wire [RAM_W-1:0] fet_ram_rdata;

  mpc_ram_1p #(
      .ADDR_W(PROG_ADDR_W),
      .DATA_W(RAM_DATA_W)
  ) u_ram_low (
      .clk  (clk),
      .en   (fet_ram_en),
      .write(fet_ram_write),
      .addr (fet_ram_addr),
      .wdata(fet_ram_wdata[RAM_DATA_W-1:0]),
      .rdata(fet_ram_rdata[RAM_DATA_W-1:0])
  );

  mpc_ram_1p #(
      .ADDR_W(PROG_ADDR_W),
      .DATA_W(RAM_DATA_W)
  ) u_ram_high (
      .clk  (clk),
      .en   (fet_ram_en),
      .write(fet_ram_write),
      .addr (fet_ram_addr),
      .wdata(fet_ram_wdata[RAM_W-1:RAM_DATA_W]),
      .rdata(fet_ram_rdata[RAM_W-1:RAM_DATA_W])
  );

  wire [WORD_W-1:0] fet_ram_word = fet_ram_end_q ? PAST_END_WORD : fet_ram_rdata[WORD_W-1:0];

  // words to exec
  wire fet_buf_some = fet_buf_count_q != BUF_EMPTY;
  wire fet_buf_one = fet_buf_count_q == BUF_ONE;
  wire fet_buf_two = fet_buf_count_q == BUF_TWO;
  wire fet_buf_full = fet_buf_count_q == BUF_FULL;

  assign fet_head_valid = fet_head_buf_q | fet_ram_seq_q;
  assign fet_head_word = fet_head_buf_q ? fet_buf0_word_q : fet_ram_word;
  assign fet_head_pc = fet_head_pc_q;
  assign fet_next_valid = fet_buf_two | fet_buf_full | (fet_buf_one & fet_ram_seq_q);
  assign fet_next_word = fet_buf_one ? fet_ram_word : fet_buf1_word_q;
  assign fet_target_valid = fet_ram_target_q | fet_target_held_q;
  assign fet_target_word = fet_ram_target_q ? fet_ram_rdata[WORD_W-1:0] : fet_target_word_q;

  // memory requests
  wire [OP_W-1:0] fet_buf0_op = fet_buf0_word_q[OP_MSB:OP_LSB];
  wire fet_buf0_control = (fet_buf0_word_q[KIND_MSB:KIND_LSB] == KIND_CONTROL) &
      ((fet_buf0_op == OP_BRANCH) | (fet_buf0_op == OP_JUMP) | (fet_buf0_op == OP_CALL) |
       (fet_buf0_op == OP_LOOP));
  wire fet_fetch_end = fet_fetch_pc_q[PC_W-1];
  wire fet_fetch_past = fet_fetch_end & (|fet_fetch_pc_q[PROG_ADDR_W-1:0]);
  wire fet_after_end = fet_after_pc_q[PC_W-1];
  wire fet_target_none = ~fet_ram_target_q & ~fet_target_held_q & ~fet_ram_after_q;
  wire fet_seq_three = fet_buf_full | (fet_buf_two & fet_ram_seq_q);
  // nothing is read in the cycle of a start, whose redirect sets the address
  wire fet_read_ok = exe_fetch_run & fet_run_q & ~reg_prog_valid;

  // A control word that has waited a cycle at the head, with the two words after it in hand, has
  // its target read, and then the word after the target. Whichever way it goes, the stream then
  // goes on without a gap. Reading the target earlier would cost the straight-line prefetch a
  // slot for every jump.
  wire fet_target_read = fet_read_ok & fet_head_stay_q & fet_buf_some & fet_buf0_control &
      fet_target_none & (fet_seq_three | fet_fetch_past);
  wire fet_after_read = fet_read_ok & fet_ram_target_q;
  wire fet_seq_read = fet_read_ok & ~fet_target_read & ~fet_ram_target_q & ~fet_ram_after_q &
      ~fet_fetch_past & (~fet_ram_seq_q | ~fet_buf_full);

  // no read is made for pc 0x800
  assign fet_ram_en = reg_prog_valid | fet_target_read | (fet_after_read & ~fet_after_end) |
      (fet_seq_read & ~fet_fetch_end);
  assign fet_ram_write = reg_prog_valid & reg_prog_write;
  assign fet_ram_addr = reg_prog_valid ? reg_prog_addr :
      fet_target_read ? fet_buf0_word_q[TARGET_MSB:TARGET_LSB] :
      fet_after_read ? fet_after_pc_q[PROG_ADDR_W-1:0] : fet_fetch_pc_q[PROG_ADDR_W-1:0];

  wire fet_ram_reload = fet_ram_en | fet_seq_read | fet_after_read;

  // buffer step, entry j takes entry j + take of the buffer and the memory output
  wire fet_take_none = exe_fetch_take == 2'd0;
  wire [HELD_W-1:0] fet_held = {1'b0, fet_buf_count_q} + {{(HELD_W - 1) {1'b0}}, fet_ram_seq_q};
  wire [HELD_W-1:0] fet_take_wide = {1'b0, exe_fetch_take};
  wire [HELD_W-1:0] fet_left = (fet_take_wide > fet_held) ? {HELD_W{1'b0}} :
      fet_held - fet_take_wide;
  wire [COUNT_W-1:0] fet_count_next = (fet_left > {1'b0, BUF_FULL}) ? BUF_FULL :
      fet_left[COUNT_W-1:0];

  // a sequential word that has no room when the memory output is reloaded is read again later
  wire fet_ram_keep = fet_ram_seq_q & fet_buf_full & fet_take_none;
  wire fet_ram_drop = fet_ram_keep & fet_ram_reload;

  // A hit goes on at the word after the target, which the memory output holds or is reading.
  // Its address comes from the target read, which keeps an adder off exec's redirect.
  wire fet_after_ready = fet_ram_after_q | fet_after_read;
  wire [PC_W-1:0] fet_after_next_pc = fet_after_pc_q + 1'b1;

  wire [COUNT_W-1:0] fet_shift = (fet_take_wide > fet_held) ? BUF_EMPTY : exe_fetch_take;
  wire [HELD_W-1:0] fet_from1 = {1'b0, fet_shift} + 3'd1;
  wire [HELD_W-1:0] fet_from2 = {1'b0, fet_shift} + 3'd2;

  // both steps of the head pc are ready before exec decides on its take
  wire [PC_W-1:0] fet_head_pc_one = fet_head_pc_q + 1'b1;
  wire [PC_W-1:0] fet_head_pc_two = fet_head_pc_q + {{(PC_W - 2) {1'b0}}, 2'd2};
  wire [PC_W-1:0] fet_head_pc_next = (fet_shift == 2'd0) ? fet_head_pc_q :
      (fet_shift == 2'd1) ? fet_head_pc_one : fet_head_pc_two;

  reg [WORD_W-1:0] fet_buf0_next;
  reg [WORD_W-1:0] fet_buf1_next;
  reg [WORD_W-1:0] fet_buf2_next;

  always @(*) begin
    case (fet_shift)
      2'd0: fet_buf0_next = fet_buf_some ? fet_buf0_word_q : fet_ram_word;
      2'd1: fet_buf0_next = (fet_buf_two | fet_buf_full) ? fet_buf1_word_q : fet_ram_word;
      default: fet_buf0_next = fet_buf_full ? fet_buf2_word_q : fet_ram_word;
    endcase
    if (fet_from1 < {1'b0, fet_buf_count_q}) begin
      fet_buf1_next = (fet_from1 == 3'd1) ? fet_buf1_word_q : fet_buf2_word_q;
    end else begin
      fet_buf1_next = fet_ram_word;
    end
    if (fet_from2 < {1'b0, fet_buf_count_q}) begin
      fet_buf2_next = fet_buf2_word_q;
    end else begin
      fet_buf2_next = fet_ram_word;
    end
  end

  always @(posedge clk) begin
    fet_buf0_word_q <= fet_buf0_next;
    fet_buf1_word_q <= fet_buf1_next;
    fet_buf2_word_q <= fet_buf2_next;
    if (fet_ram_target_q) begin
      fet_target_word_q <= fet_ram_rdata[WORD_W-1:0];
    end
    if (fet_target_read) begin
      fet_after_pc_q <= {1'b0, fet_buf0_word_q[TARGET_MSB:TARGET_LSB]} + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fet_buf_count_q <= BUF_EMPTY;
      fet_head_buf_q <= 1'b0;
      fet_ram_seq_q <= 1'b0;
      fet_ram_end_q <= 1'b0;
      fet_ram_target_q <= 1'b0;
      fet_target_held_q <= 1'b0;
      fet_ram_after_q <= 1'b0;
      fet_head_stay_q <= 1'b0;
      fet_head_pc_q <= {PC_W{1'b0}};
      fet_fetch_pc_q <= {PC_W{1'b0}};
    end else if (exe_fetch_redirect) begin
      fet_buf_count_q <= BUF_EMPTY;
      fet_head_buf_q  <= 1'b0;
      fet_ram_seq_q   <= exe_fetch_redirect_hit & fet_after_ready;
      if (fet_after_read) begin
        fet_ram_end_q <= fet_after_end;
      end
      fet_ram_target_q  <= 1'b0;
      fet_target_held_q <= 1'b0;
      fet_ram_after_q   <= 1'b0;
      fet_head_stay_q   <= 1'b0;
      if (exe_fetch_redirect_hit) begin
        fet_head_pc_q  <= fet_after_pc_q;
        fet_fetch_pc_q <= fet_after_ready ? fet_after_next_pc : fet_after_pc_q;
      end else begin
        fet_head_pc_q  <= exe_fetch_redirect_pc;
        fet_fetch_pc_q <= exe_fetch_redirect_pc;
      end
    end else if (!exe_fetch_run) begin
      fet_buf_count_q <= BUF_EMPTY;
      fet_head_buf_q <= 1'b0;
      fet_ram_seq_q <= 1'b0;
      fet_ram_target_q <= 1'b0;
      fet_target_held_q <= 1'b0;
      fet_ram_after_q <= 1'b0;
      fet_head_stay_q <= 1'b0;
    end else begin
      fet_buf_count_q <= fet_count_next;
      fet_head_buf_q  <= fet_count_next != BUF_EMPTY;
      fet_ram_seq_q   <= fet_seq_read | (fet_ram_keep & ~fet_ram_reload);
      if (fet_seq_read) begin
        fet_ram_end_q <= fet_fetch_end;
      end else if (fet_after_read) begin
        fet_ram_end_q <= fet_after_end;
      end
      fet_ram_target_q <= fet_take_none & fet_target_read;
      fet_target_held_q <= fet_take_none &
          ((fet_target_held_q & ~fet_ram_reload) | (fet_ram_target_q & fet_after_read));
      fet_ram_after_q <= fet_take_none & (fet_after_read | (fet_ram_after_q & ~fet_ram_reload));
      fet_head_stay_q <= fet_head_valid & fet_take_none;
      fet_head_pc_q <= fet_head_pc_next;
      if (fet_seq_read) begin
        fet_fetch_pc_q <= fet_fetch_pc_q + 1'b1;
      end else if (fet_ram_drop) begin
        fet_fetch_pc_q <= fet_fetch_pc_q - 1'b1;
      end
    end
  end

  // program port answers two cycles after the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fet_run_q <= 1'b0;
      fet_prog_read_q <= 1'b0;
      fet_prog_rvalid_q <= 1'b0;
    end else begin
      fet_run_q <= exe_fetch_run;
      fet_prog_read_q <= reg_prog_valid & ~reg_prog_write;
      fet_prog_rvalid_q <= fet_prog_read_q;
    end
  end

  always @(posedge clk) begin
    if (fet_prog_read_q) begin
      fet_prog_rdata_q <= fet_ram_rdata[WORD_W-1:0];
    end
  end

  assign fet_prog_rvalid = fet_prog_rvalid_q;
  assign fet_prog_rdata  = fet_prog_rdata_q;

endmodule
