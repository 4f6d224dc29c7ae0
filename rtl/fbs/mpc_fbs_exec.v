module mpc_fbs_exec (
    clk,
    rst_n,
    reg_start_req,
    reg_stop_req,
    reg_abandon_req,
    reg_start_pc,
    reg_recover_pc,
    reg_mask,
    reg_pattern,
    fet_head_valid,
    fet_head_word,
    fet_head_pc,
    fet_next_valid,
    fet_next_word,
    fet_target_valid,
    fet_target_word,
    exe_fetch_run,
    exe_fetch_take,
    exe_fetch_redirect,
    exe_fetch_redirect_pc,
    exe_fetch_redirect_hit,
    trk_resolve_valid,
    trk_resolve_slot,
    trk_resolve_qubit,
    trk_slot_known,
    trk_slot_lost,
    trk_slot_value,
    res_pop,
    exe_meas_valid,
    exe_meas_qubit,
    exe_meas_slot,
    exe_meas_open,
    exe_close_valid,
    exe_cancel_valid,
    exe_abandon_valid,
    exe_start_valid,
    exe_horizon,
    exe_shot_id,
    exe_idle,
    exe_running,
    exe_waiting,
    exe_error_flag,
    exe_done_flag,
    exe_start_pending,
    exe_pending_count,
    exe_done_pulse,
    exe_error_pulse,
    exe_error_pc,
    exe_error_cause,
    exe_recover_pulse,
    exe_shot_pulse,
    exe_branch_wait,
    exe_stream_stall,
    m_axis_evt_tvalid,
    m_axis_evt_tready,
    m_axis_evt_tdata,
    m_axis_evt_tlast
);

  `include "mpc_fbs_params.vh"

  localparam MASK_TABLE_W = NUM_MASKS * NUM_SLOTS;
  localparam COUNTER_SEL_W = 2;
  localparam STACK_INDEX_W = 2;
  localparam ADD_BLOCK_W = 4;
  localparam ADD_BLOCKS = HORIZON_W / ADD_BLOCK_W;

  localparam [1:0] TAKE_NONE = 2'd0;
  localparam [1:0] TAKE_ONE = 2'd1;
  localparam [1:0] TAKE_TWO = 2'd2;

  localparam [PC_W-1:0] PC_LAST = PC_OVERRUN - 1'b1;
  localparam [NUM_SLOTS-1:0] SLOT_ONE = {{(NUM_SLOTS - 1) {1'b0}}, 1'b1};
  localparam [QUEUE_CNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam [STACK_CNT_W-1:0] STACK_FULL = STACK_DEPTH;
  localparam [RES_CNT_W-1:0] FREE_ALL = RES_DEPTH;
  localparam [HORIZON_W-1:0] HORIZON_MAX = {HORIZON_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire reg_start_req;
  input wire reg_stop_req;
  input wire reg_abandon_req;
  input wire [PROG_ADDR_W-1:0] reg_start_pc;
  input wire [PROG_ADDR_W-1:0] reg_recover_pc;
  input wire [MASK_TABLE_W-1:0] reg_mask;
  input wire [MASK_TABLE_W-1:0] reg_pattern;
  input wire fet_head_valid;
  input wire [WORD_W-1:0] fet_head_word;
  input wire [PC_W-1:0] fet_head_pc;
  input wire fet_next_valid;
  input wire [WORD_W-1:0] fet_next_word;
  input wire fet_target_valid;
  input wire [WORD_W-1:0] fet_target_word;
  output wire exe_fetch_run;
  output wire [1:0] exe_fetch_take;
  output wire exe_fetch_redirect;
  output wire [PC_W-1:0] exe_fetch_redirect_pc;
  output wire exe_fetch_redirect_hit;
  input wire trk_resolve_valid;
  input wire [SLOT_W-1:0] trk_resolve_slot;
  input wire [QUBIT_W-1:0] trk_resolve_qubit;
  input wire [NUM_SLOTS-1:0] trk_slot_known;
  input wire [NUM_SLOTS-1:0] trk_slot_lost;
  input wire [NUM_SLOTS-1:0] trk_slot_value;
  input wire res_pop;
  output wire exe_meas_valid;
  output wire [QUBIT_W-1:0] exe_meas_qubit;
  output wire [SLOT_W-1:0] exe_meas_slot;
  output wire exe_meas_open;
  output wire exe_close_valid;
  output wire exe_cancel_valid;
  output wire exe_abandon_valid;
  output wire exe_start_valid;
  output wire [HORIZON_W-1:0] exe_horizon;
  output wire [SHOT_W-1:0] exe_shot_id;
  output wire exe_idle;
  output wire exe_running;
  output wire exe_waiting;
  output wire exe_error_flag;
  output wire exe_done_flag;
  output wire exe_start_pending;
  output wire [PENDING_CNT_W-1:0] exe_pending_count;
  output wire exe_done_pulse;
  output wire exe_error_pulse;
  output wire [PC_W-1:0] exe_error_pc;
  output wire [ERR_CAUSE_W-1:0] exe_error_cause;
  output wire exe_recover_pulse;
  output wire exe_shot_pulse;
  output wire exe_branch_wait;
  output wire exe_stream_stall;
  output wire m_axis_evt_tvalid;
  input wire m_axis_evt_tready;
  output wire [PAYLOAD_W-1:0] m_axis_evt_tdata;
  output wire m_axis_evt_tlast;

  // a shot header leaves with the number of the shot it opens
  function [WORD_W-1:0] stream_beat;
    input [WORD_W-1:0] word;
    input [SHOT_W-1:0] shot;
    begin
      stream_beat = word;
      if (word[KIND_MSB:KIND_LSB] == KIND_SHOT) begin
        stream_beat[SHOT_ID_MSB:SHOT_ID_LSB] = shot;
      end
    end
  endfunction

  // A header adds its length to the decremented horizon. The sum is H + length - 1 while H is not
  // 0, formed from one carry-save row (the -1 is all ones) and a carry-select add, so neither the
  // decrement nor a ripple carry sits in front of the late length from fetch.
  function [HORIZON_W-1:0] horizon_add;
    input [HORIZON_W-1:0] horizon;
    input horizon_zero;
    input [LEN_W-1:0] length;
    reg [HORIZON_W:0] wide_length;
    reg [HORIZON_W:0] save_sum;
    reg [HORIZON_W:0] save_carry;
    reg [HORIZON_W:0] total;
    reg [ADD_BLOCK_W:0] block_zero;
    reg [ADD_BLOCK_W:0] block_one;
    reg carry;
    integer block;
    begin
      wide_length = {{(HORIZON_W + 1 - LEN_W) {1'b0}}, length};
      save_sum = ~({1'b0, horizon} ^ wide_length);
      save_carry = {(horizon | wide_length[HORIZON_W-1:0]), 1'b0};
      carry = 1'b0;
      for (block = 0; block < ADD_BLOCKS; block = block + 1) begin
        block_zero = {1'b0, save_sum[block*ADD_BLOCK_W+:ADD_BLOCK_W]} +
            {1'b0, save_carry[block*ADD_BLOCK_W+:ADD_BLOCK_W]};
        block_one = block_zero + 1'b1;
        total[block*ADD_BLOCK_W+:ADD_BLOCK_W] = carry ? block_one[ADD_BLOCK_W-1:0] :
            block_zero[ADD_BLOCK_W-1:0];
        carry = carry ? block_one[ADD_BLOCK_W] : block_zero[ADD_BLOCK_W];
      end
      total[HORIZON_W] = save_sum[HORIZON_W] ^ save_carry[HORIZON_W] ^ carry;
      if (horizon_zero) begin
        horizon_add = wide_length[HORIZON_W-1:0];
      end else if (total[HORIZON_W]) begin
        horizon_add = HORIZON_MAX;
      end else begin
        horizon_add = total[HORIZON_W-1:0];
      end
    end
  endfunction

  // run state
  reg exe_run_q;
  reg exe_launch_q;
  reg exe_cancel_owed_q;
  reg exe_start_held_q;
  reg exe_open_q;
  reg exe_layer_end_q;

  // resource counts
  reg [NUM_SLOTS-1:0] exe_busy_q;
  reg [NUM_SLOTS-1:0] exe_open_bits_q;
  reg [NUM_QUBITS*QUEUE_CNT_W-1:0] exe_queue_q;
  reg [NUM_QUBITS*QUEUE_CNT_W-1:0] exe_queue_open_q;
  reg [RES_CNT_W-1:0] exe_free_q;
  reg [PENDING_CNT_W-1:0] exe_pending_q;

  // program state
  reg [NUM_LOOP_COUNTERS*LOOP_CNT_W-1:0] exe_loop_q;
  reg [STACK_DEPTH*PC_W-1:0] exe_stack_q;
  reg [STACK_CNT_W-1:0] exe_depth_q;
  reg [SHOT_W-1:0] exe_shot_q;
  reg [SHOT_W-1:0] exe_shot_base_q;
  reg exe_shot_pulse_q;
  reg [HORIZON_W-1:0] exe_horizon_q;

  // output register and skid buffer
  reg exe_out_valid_q;
  reg [WORD_W-1:0] exe_out_q;
  reg exe_skid_valid_q;
  reg [WORD_W-1:0] exe_skid_q;

  wire exe_room = ~exe_skid_valid_q;
  wire exe_stop_now = reg_stop_req & exe_run_q;
  wire exe_launch_now = exe_run_q & exe_launch_q;
  wire exe_go = exe_run_q & ~exe_launch_q & ~exe_cancel_owed_q & ~reg_stop_req & fet_head_valid;
  wire exe_cancel_go = exe_cancel_owed_q & exe_room;

  // head word fields
  wire [1:0] exe_head_kind = fet_head_word[KIND_MSB:KIND_LSB];
  wire exe_head_control = exe_head_kind == KIND_CONTROL;
  wire [OP_W-1:0] exe_op = fet_head_word[OP_MSB:OP_LSB];
  wire [1:0] exe_mode = fet_head_word[MODE_MSB:MODE_LSB];
  wire exe_value = fet_head_word[VALUE_BIT];
  wire [COUNTER_SEL_W-1:0] exe_counter = fet_head_word[COUNTER_MSB:COUNTER_LSB];
  wire [MASK_SEL_W-1:0] exe_mask_sel = fet_head_word[MASK_SEL_MSB:MASK_SEL_LSB];
  wire [SLOT_W-1:0] exe_slot = fet_head_word[SLOT_MSB:SLOT_LSB];
  wire [QUBIT_W-1:0] exe_qubit = fet_head_word[QUBIT_MSB:QUBIT_LSB];
  wire [LOOP_CNT_W-1:0] exe_count = fet_head_word[COUNT_MSB:COUNT_LSB];
  wire [PC_W-1:0] exe_target_pc = {1'b0, fet_head_word[TARGET_MSB:TARGET_LSB]};
  wire exe_overrun = fet_head_pc >= PC_OVERRUN;

  // field check
  reg [PAYLOAD_W-1:0] exe_fields;
  reg exe_op_known;

  always @(*) begin
    exe_op_known = 1'b1;
    exe_fields   = FIELDS_BASE;
    case (exe_op)
      OP_MEASURE: exe_fields = FIELDS_MEASURE;
      OP_BRANCH: begin
        case (exe_mode)
          MODE_BIT: exe_fields = FIELDS_BRANCH_BIT;
          MODE_PARITY: exe_fields = FIELDS_BRANCH_PARITY;
          MODE_MATCH: exe_fields = FIELDS_BRANCH_MATCH;
          default: exe_op_known = 1'b0;
        endcase
      end
      OP_JUMP, OP_CALL: exe_fields = FIELDS_TARGET;
      OP_RET, OP_WAIT, OP_HALT: exe_fields = FIELDS_BASE;
      OP_SETCNT: exe_fields = FIELDS_SETCNT;
      OP_LOOP: exe_fields = FIELDS_LOOP;
      default: exe_op_known = 1'b0;
    endcase
  end

  wire exe_reserved = ~exe_op_known | fet_head_word[WORD_LAST_BIT] |
      (|(fet_head_word[PAYLOAD_W-1:0] & ~exe_fields));

  // branch condition
  wire [NUM_SLOTS-1:0] exe_slot_bit = SLOT_ONE << exe_slot;
  wire [NUM_SLOTS-1:0] exe_mask = reg_mask[exe_mask_sel*NUM_SLOTS+:NUM_SLOTS];
  wire [NUM_SLOTS-1:0] exe_pattern = reg_pattern[exe_mask_sel*NUM_SLOTS+:NUM_SLOTS];
  wire [NUM_SLOTS-1:0] exe_read = (exe_mode == MODE_BIT) ? exe_slot_bit : exe_mask;
  wire exe_read_open = exe_open_q & (|(exe_read & exe_open_bits_q));
  wire exe_read_busy = |(exe_read & exe_busy_q);
  wire exe_read_empty = |(exe_read & ~exe_busy_q & ~trk_slot_known & ~trk_slot_lost);
  wire exe_read_lost = |(exe_read & ~exe_busy_q & trk_slot_lost);
  wire exe_parity = ^(exe_read & trk_slot_value);
  wire exe_match = ~|((trk_slot_value ^ exe_pattern) & exe_read);
  reg exe_taken;

  always @(*) begin
    case (exe_mode)
      MODE_BIT: exe_taken = trk_slot_value[exe_slot] == exe_value;
      MODE_PARITY: exe_taken = exe_parity == exe_value;
      default: exe_taken = exe_match;
    endcase
  end

  // measurement resources
  wire [QUEUE_CNT_W-1:0] exe_queue_used = exe_queue_q[exe_qubit*QUEUE_CNT_W+:QUEUE_CNT_W];
  wire [QUEUE_CNT_W-1:0] exe_queue_open = exe_queue_open_q[exe_qubit*QUEUE_CNT_W+:QUEUE_CNT_W];
  wire exe_queue_full = exe_queue_used == QUEUE_FULL;
  wire exe_meas_stuck = exe_open_q &
      (exe_open_bits_q[exe_slot] | (exe_queue_full & (exe_queue_open == QUEUE_FULL)));
  wire exe_meas_wait = exe_busy_q[exe_slot] | exe_queue_full | (exe_free_q == {RES_CNT_W{1'b0}});
  wire exe_open_pending = exe_open_q & (|exe_open_bits_q);
  wire exe_barrier_clear = exe_pending_q == {PENDING_CNT_W{1'b0}};

  // stream words that can issue now
  wire [1:0] exe_next_kind = fet_next_word[KIND_MSB:KIND_LSB];
  wire [1:0] exe_target_kind = fet_target_word[KIND_MSB:KIND_LSB];
  wire exe_head_can = exe_room & ((exe_head_kind != KIND_SHOT) | exe_barrier_clear);
  wire exe_next_can = fet_next_valid & (fet_head_pc != PC_LAST) & (exe_next_kind != KIND_CONTROL) &
      exe_room & ((exe_next_kind != KIND_SHOT) | exe_barrier_clear);
  wire exe_target_can = fet_target_valid & (exe_target_kind != KIND_CONTROL) & exe_room &
      ((exe_target_kind != KIND_SHOT) | exe_barrier_clear);

  // loop counter and return stack
  wire [LOOP_CNT_W-1:0] exe_loop_value = exe_loop_q[exe_counter*LOOP_CNT_W+:LOOP_CNT_W];
  wire [STACK_CNT_W-1:0] exe_depth_top = exe_depth_q - 1'b1;
  wire [PC_W-1:0] exe_stack_top = exe_stack_q[exe_depth_top[STACK_INDEX_W-1:0]*PC_W+:PC_W];

  // action of the head word
  reg exe_act_error;
  reg [ERR_CAUSE_W-1:0] exe_act_cause;
  reg exe_act_wait;
  reg exe_act_branch_wait;
  reg [1:0] exe_act_take;
  reg exe_act_redirect;
  reg [PC_W-1:0] exe_act_redirect_pc;
  reg exe_act_hit;
  reg exe_act_issue;
  reg exe_act_measure;
  reg exe_act_setcnt;
  reg exe_act_loop;
  reg exe_act_push;
  reg exe_act_pop;
  reg exe_act_recover;
  reg exe_act_halt;

  always @(*) begin
    exe_act_error = 1'b0;
    exe_act_cause = ERR_NONE;
    exe_act_wait = 1'b0;
    exe_act_branch_wait = 1'b0;
    exe_act_take = TAKE_NONE;
    exe_act_redirect = 1'b0;
    exe_act_redirect_pc = exe_target_pc;
    exe_act_hit = 1'b0;
    exe_act_issue = 1'b0;
    exe_act_measure = 1'b0;
    exe_act_setcnt = 1'b0;
    exe_act_loop = 1'b0;
    exe_act_push = 1'b0;
    exe_act_pop = 1'b0;
    exe_act_recover = 1'b0;
    exe_act_halt = 1'b0;

    // a taken jump issues the word at its target with it when that word can go now
    if (exe_go) begin
      if (exe_overrun) begin
        exe_act_error = 1'b1;
        exe_act_cause = ERR_PC_OVERRUN;
      end else if (!exe_head_control) begin
        if ((exe_head_kind == KIND_SHOT) && exe_open_pending) begin
          exe_act_error = 1'b1;
          exe_act_cause = ERR_OPEN_WAIT;
        end else if (exe_head_can) begin
          exe_act_issue = 1'b1;
          exe_act_take  = TAKE_ONE;
        end else begin
          exe_act_wait = 1'b1;
        end
      end else if (exe_reserved) begin
        exe_act_error = 1'b1;
        exe_act_cause = ERR_RESERVED;
      end else begin
        case (exe_op)
          OP_MEASURE: begin
            if (exe_meas_stuck) begin
              exe_act_error = 1'b1;
              exe_act_cause = ERR_OPEN_WAIT;
            end else if (exe_meas_wait) begin
              exe_act_wait = 1'b1;
            end else begin
              exe_act_measure = 1'b1;
              exe_act_take = TAKE_ONE;
            end
          end
          OP_BRANCH: begin
            if (exe_read_open) begin
              exe_act_error = 1'b1;
              exe_act_cause = ERR_OPEN_WAIT;
            end else if (exe_read_busy) begin
              exe_act_wait = 1'b1;
              exe_act_branch_wait = 1'b1;
            end else if (exe_read_empty) begin
              exe_act_error = 1'b1;
              exe_act_cause = ERR_EMPTY_SLOT;
            end else if (exe_read_lost) begin
              exe_act_recover = 1'b1;
              exe_act_take = TAKE_ONE;
              exe_act_redirect = 1'b1;
              exe_act_redirect_pc = {1'b0, reg_recover_pc};
            end else if (exe_taken) begin
              exe_act_take = TAKE_ONE;
              exe_act_redirect = 1'b1;
              exe_act_hit = exe_target_can;
              exe_act_issue = exe_target_can;
            end else if (exe_next_can) begin
              exe_act_take  = TAKE_TWO;
              exe_act_issue = 1'b1;
            end else begin
              exe_act_take = TAKE_ONE;
            end
          end
          OP_JUMP: begin
            exe_act_take = TAKE_ONE;
            exe_act_redirect = 1'b1;
            exe_act_hit = exe_target_can;
            exe_act_issue = exe_target_can;
          end
          OP_CALL: begin
            if (exe_depth_q == STACK_FULL) begin
              exe_act_error = 1'b1;
              exe_act_cause = ERR_STACK_OVERFLOW;
            end else begin
              exe_act_push = 1'b1;
              exe_act_take = TAKE_ONE;
              exe_act_redirect = 1'b1;
              exe_act_hit = exe_target_can;
              exe_act_issue = exe_target_can;
            end
          end
          OP_RET: begin
            if (exe_depth_q == {STACK_CNT_W{1'b0}}) begin
              exe_act_error = 1'b1;
              exe_act_cause = ERR_STACK_UNDERFLOW;
            end else begin
              exe_act_pop = 1'b1;
              exe_act_take = TAKE_ONE;
              exe_act_redirect = 1'b1;
              exe_act_redirect_pc = exe_stack_top;
            end
          end
          OP_SETCNT: begin
            exe_act_setcnt = 1'b1;
            exe_act_take   = TAKE_ONE;
          end
          OP_LOOP: begin
            if (exe_loop_value != {LOOP_CNT_W{1'b0}}) begin
              exe_act_loop = 1'b1;
              exe_act_take = TAKE_ONE;
              exe_act_redirect = 1'b1;
              exe_act_hit = exe_target_can;
              exe_act_issue = exe_target_can;
            end else begin
              exe_act_take = TAKE_ONE;
            end
          end
          default: begin
            // WAIT and HALT, the only opcodes left once the field check has passed
            if (exe_open_pending) begin
              exe_act_error = 1'b1;
              exe_act_cause = ERR_OPEN_WAIT;
            end else if (!exe_barrier_clear) begin
              exe_act_wait = 1'b1;
            end else begin
              exe_act_halt = exe_op == OP_HALT;
              exe_act_take = TAKE_ONE;
            end
          end
        endcase
      end
    end
  end

  wire exe_act_stop = exe_act_error | exe_act_halt;

  // A shot header adds to the shot number in the cycle after it issues, so the late issue
  // decision only loads a register and does not reach the increment.
  wire [SHOT_W-1:0] exe_shot_number = exe_shot_base_q + {{(SHOT_W - 1) {1'b0}}, exe_shot_pulse_q};

  // the word a stream issue would carry, chosen from the head and the branch condition only, so
  // the late issue decision gates valid bits and enables but no wide mux
  wire exe_pick_head = ~exe_head_control;
  wire exe_pick_next = (exe_op == OP_BRANCH) & ~exe_taken;
  reg [WORD_W-1:0] exe_issue_word;

  always @(*) begin
    if (exe_pick_head) begin
      exe_issue_word = stream_beat(fet_head_word, exe_shot_number);
    end else if (exe_pick_next) begin
      exe_issue_word = stream_beat(fet_next_word, exe_shot_number);
    end else begin
      exe_issue_word = stream_beat(fet_target_word, exe_shot_number);
    end
  end

  wire [1:0] exe_issue_kind = exe_issue_word[KIND_MSB:KIND_LSB];
  wire exe_issue_last = exe_issue_word[WORD_LAST_BIT];
  wire exe_issue_layer = exe_act_issue & (exe_issue_kind == KIND_LAYER);
  wire exe_issue_shot = exe_act_issue & (exe_issue_kind == KIND_SHOT);
  wire exe_close = exe_act_issue & exe_issue_last & exe_open_q;
  wire exe_open_new = exe_issue_layer & ~exe_issue_last;
  wire exe_layer_end = exe_close | exe_cancel_go;

  // run control
  // A cancel beat still owed does not keep the unit from idle. A START then waits behind it in
  // the launch, so the beat still leaves ahead of the new run.
  wire exe_idle_now = ~exe_run_q & (exe_pending_q == {PENDING_CNT_W{1'b0}});
  wire exe_start_want = exe_start_held_q | (reg_start_req & ~exe_run_q);
  wire exe_start_take = exe_start_want & exe_idle_now & ~reg_stop_req;
  wire exe_cancel_need = exe_open_q & (exe_stop_now | exe_act_stop | exe_act_recover);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exe_run_q <= 1'b0;
      exe_launch_q <= 1'b0;
      exe_cancel_owed_q <= 1'b0;
      exe_start_held_q <= 1'b0;
      exe_open_q <= 1'b0;
      exe_layer_end_q <= 1'b0;
    end else begin
      exe_layer_end_q <= exe_layer_end;
      exe_launch_q <= exe_start_take;
      exe_start_held_q <= exe_start_want & ~reg_stop_req & ~exe_start_take;
      if (exe_start_take) begin
        exe_run_q <= 1'b1;
      end else if (exe_stop_now || exe_act_stop) begin
        exe_run_q <= 1'b0;
      end
      if (exe_cancel_go) begin
        exe_cancel_owed_q <= 1'b0;
      end else if (exe_cancel_need) begin
        exe_cancel_owed_q <= 1'b1;
      end
      if (exe_layer_end) begin
        exe_open_q <= 1'b0;
      end else if (exe_open_new) begin
        exe_open_q <= 1'b1;
      end
    end
  end

  // slots, queues, result entries
  // The open-layer bits and counts are cleared in the cycle after the layer ends, and read only
  // while a layer is open, which keeps the late close off their 160 flip-flops.
  wire [NUM_SLOTS-1:0] exe_resolve_bit = trk_resolve_valid ? (SLOT_ONE << trk_resolve_slot) :
      {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] exe_measure_bit = exe_act_measure ? exe_slot_bit : {NUM_SLOTS{1'b0}};

  // The open-layer count of a resolved measurement drops a cycle later, off the late resolve
  // slot. The count is then high for one cycle, while the qubit's queue is short of full.
  reg exe_resolve_open_q;
  reg [QUBIT_W-1:0] exe_resolve_qubit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exe_resolve_open_q  <= 1'b0;
      exe_resolve_qubit_q <= {QUBIT_W{1'b0}};
    end else begin
      exe_resolve_open_q  <= trk_resolve_valid & exe_open_q & exe_open_bits_q[trk_resolve_slot];
      exe_resolve_qubit_q <= trk_resolve_qubit;
    end
  end

  // the counts one up and one down are formed ahead, and the late MEASURE decision picks one
  wire [RES_CNT_W-1:0] exe_free_up = exe_free_q + 1'b1;
  wire [RES_CNT_W-1:0] exe_free_down = exe_free_q - 1'b1;
  wire exe_free_rise = res_pop & ~exe_act_measure;
  wire exe_free_fall = ~res_pop & exe_act_measure;
  wire [PENDING_CNT_W-1:0] exe_pending_up = exe_pending_q + 1'b1;
  wire [PENDING_CNT_W-1:0] exe_pending_down = exe_pending_q - 1'b1;
  wire exe_pending_rise = exe_act_measure & ~trk_resolve_valid;
  wire exe_pending_fall = ~exe_act_measure & trk_resolve_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exe_busy_q <= {NUM_SLOTS{1'b0}};
      exe_open_bits_q <= {NUM_SLOTS{1'b0}};
      exe_free_q <= FREE_ALL;
      exe_pending_q <= {PENDING_CNT_W{1'b0}};
    end else begin
      exe_busy_q <= (exe_busy_q & ~exe_resolve_bit) | exe_measure_bit;
      if (exe_layer_end_q) begin
        exe_open_bits_q <= {NUM_SLOTS{1'b0}};
      end else begin
        exe_open_bits_q <= (exe_open_bits_q & ~exe_resolve_bit) |
            (exe_measure_bit & {NUM_SLOTS{exe_open_q}});
      end
      exe_free_q <= ({RES_CNT_W{exe_free_rise}} & exe_free_up) |
          ({RES_CNT_W{exe_free_fall}} & exe_free_down) |
          ({RES_CNT_W{~exe_free_rise & ~exe_free_fall}} & exe_free_q);
      exe_pending_q <= ({PENDING_CNT_W{exe_pending_rise}} & exe_pending_up) |
          ({PENDING_CNT_W{exe_pending_fall}} & exe_pending_down) |
          ({PENDING_CNT_W{~exe_pending_rise & ~exe_pending_fall}} & exe_pending_q);
    end
  end

  genvar qubit;
  generate
    for (qubit = 0; qubit < NUM_QUBITS; qubit = qubit + 1) begin : g_queue
      wire meas_here = exe_act_measure & (exe_qubit == qubit);
      wire resolve_here = trk_resolve_valid & (trk_resolve_qubit == qubit);
      wire resolve_open_here = exe_resolve_open_q & (exe_resolve_qubit_q == qubit);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          exe_queue_q[qubit*QUEUE_CNT_W+:QUEUE_CNT_W] <= {QUEUE_CNT_W{1'b0}};
          exe_queue_open_q[qubit*QUEUE_CNT_W+:QUEUE_CNT_W] <= {QUEUE_CNT_W{1'b0}};
        end else begin
          exe_queue_q[qubit*QUEUE_CNT_W+:QUEUE_CNT_W] <=
              exe_queue_q[qubit*QUEUE_CNT_W+:QUEUE_CNT_W] +
              {{(QUEUE_CNT_W - 1) {1'b0}}, meas_here} -
              {{(QUEUE_CNT_W - 1) {1'b0}}, resolve_here};
          if (exe_layer_end_q) begin
            exe_queue_open_q[qubit*QUEUE_CNT_W+:QUEUE_CNT_W] <= {QUEUE_CNT_W{1'b0}};
          end else begin
            exe_queue_open_q[qubit*QUEUE_CNT_W+:QUEUE_CNT_W] <=
                exe_queue_open_q[qubit*QUEUE_CNT_W+:QUEUE_CNT_W] +
                {{(QUEUE_CNT_W - 1) {1'b0}}, meas_here & exe_open_q} -
                {{(QUEUE_CNT_W - 1) {1'b0}}, resolve_open_here};
          end
        end
      end
    end
  endgenerate

  // loop counters
  genvar counter;
  generate
    for (counter = 0; counter < NUM_LOOP_COUNTERS; counter = counter + 1) begin : g_loop
      wire here = exe_counter == counter;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          exe_loop_q[counter*LOOP_CNT_W+:LOOP_CNT_W] <= {LOOP_CNT_W{1'b0}};
        end else if (exe_start_take) begin
          exe_loop_q[counter*LOOP_CNT_W+:LOOP_CNT_W] <= {LOOP_CNT_W{1'b0}};
        end else if (exe_act_setcnt && here) begin
          exe_loop_q[counter*LOOP_CNT_W+:LOOP_CNT_W] <= exe_count;
        end else if (exe_act_loop && here) begin
          exe_loop_q[counter*LOOP_CNT_W+:LOOP_CNT_W] <= exe_loop_value - 1'b1;
        end
      end
    end
  endgenerate

  // return stack
  wire [PC_W-1:0] exe_return_pc = fet_head_pc + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exe_depth_q <= {STACK_CNT_W{1'b0}};
    end else if (exe_start_take || exe_act_recover) begin
      exe_depth_q <= {STACK_CNT_W{1'b0}};
    end else if (exe_act_push) begin
      exe_depth_q <= exe_depth_q + 1'b1;
    end else if (exe_act_pop) begin
      exe_depth_q <= exe_depth_top;
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < STACK_DEPTH; entry = entry + 1) begin : g_stack
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          exe_stack_q[entry*PC_W+:PC_W] <= {PC_W{1'b0}};
        end else if (exe_act_push && (exe_depth_q == entry)) begin
          exe_stack_q[entry*PC_W+:PC_W] <= exe_return_pc;
        end
      end
    end
  endgenerate

  // shot number and play horizon
  // Each word that can issue has its own sum, picked by the branch condition alone, and the late
  // issue decision only chooses between that and the plain decrement. The AND-OR pick keeps
  // synthesis from sharing one adder behind a mux of the lengths.
  wire exe_horizon_zero = exe_horizon_q == {HORIZON_W{1'b0}};
  wire [HORIZON_W-1:0] exe_horizon_tick = exe_horizon_zero ? {HORIZON_W{1'b0}} :
      exe_horizon_q - 1'b1;
  wire [HORIZON_W-1:0] exe_horizon_head = horizon_add(
      exe_horizon_q, exe_horizon_zero, fet_head_word[LAYER_LEN_MSB:LAYER_LEN_LSB]
  );
  wire [HORIZON_W-1:0] exe_horizon_next = horizon_add(
      exe_horizon_q, exe_horizon_zero, fet_next_word[LAYER_LEN_MSB:LAYER_LEN_LSB]
  );
  wire [HORIZON_W-1:0] exe_horizon_target = horizon_add(
      exe_horizon_q, exe_horizon_zero, fet_target_word[LAYER_LEN_MSB:LAYER_LEN_LSB]
  );

  wire [HORIZON_W-1:0] exe_horizon_picked = ({HORIZON_W{exe_pick_head}} & exe_horizon_head) |
      ({HORIZON_W{~exe_pick_head & exe_pick_next}} & exe_horizon_next) |
      ({HORIZON_W{~exe_pick_head & ~exe_pick_next}} & exe_horizon_target);
  wire [HORIZON_W-1:0] exe_horizon_issue = (exe_issue_kind == KIND_LAYER) ? exe_horizon_picked :
      exe_horizon_tick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exe_shot_q <= {SHOT_W{1'b0}};
      exe_shot_base_q <= {SHOT_W{1'b0}};
      exe_horizon_q <= {HORIZON_W{1'b0}};
    end else begin
      if (exe_start_take) begin
        exe_shot_q <= {SHOT_W{1'b0}};
        exe_shot_base_q <= {SHOT_W{1'b0}};
      end else begin
        if (exe_issue_shot) begin
          exe_shot_q <= exe_shot_number;
        end
        exe_shot_base_q <= exe_shot_number;
      end
      exe_horizon_q <= exe_act_issue ? exe_horizon_issue : exe_horizon_tick;
    end
  end

  // event stream output
  // the issue decision reads only the skid buffer, so tready steers where the beat goes
  wire exe_beat_load = exe_act_issue | exe_cancel_go;
  wire [WORD_W-1:0] exe_beat = exe_cancel_owed_q ? {1'b1, CANCEL_BEAT} : exe_issue_word;
  wire exe_out_free = ~exe_out_valid_q | m_axis_evt_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exe_out_valid_q <= 1'b0;
      exe_out_q <= {WORD_W{1'b0}};
      exe_skid_valid_q <= 1'b0;
      exe_skid_q <= {WORD_W{1'b0}};
    end else if (exe_out_free) begin
      exe_out_valid_q <= exe_skid_valid_q | exe_beat_load;
      exe_out_q <= exe_skid_valid_q ? exe_skid_q : exe_beat;
      exe_skid_valid_q <= 1'b0;
    end else if (!exe_skid_valid_q) begin
      exe_skid_valid_q <= exe_beat_load;
      exe_skid_q <= exe_beat;
    end
  end

  // commands to track
  reg exe_meas_valid_q;
  reg [QUBIT_W-1:0] exe_meas_qubit_q;
  reg [SLOT_W-1:0] exe_meas_slot_q;
  reg exe_meas_open_q;
  reg exe_close_valid_q;
  reg exe_cancel_valid_q;
  reg exe_abandon_valid_q;
  reg exe_start_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exe_meas_valid_q <= 1'b0;
      exe_meas_qubit_q <= {QUBIT_W{1'b0}};
      exe_meas_slot_q <= {SLOT_W{1'b0}};
      exe_meas_open_q <= 1'b0;
      exe_close_valid_q <= 1'b0;
      exe_cancel_valid_q <= 1'b0;
      exe_abandon_valid_q <= 1'b0;
      exe_start_valid_q <= 1'b0;
    end else begin
      exe_meas_valid_q <= exe_act_measure;
      if (exe_act_measure) begin
        exe_meas_qubit_q <= exe_qubit;
        exe_meas_slot_q  <= exe_slot;
        exe_meas_open_q  <= exe_open_q;
      end
      exe_close_valid_q   <= exe_close;
      exe_cancel_valid_q  <= exe_cancel_go;
      exe_abandon_valid_q <= reg_abandon_req & ~exe_run_q;
      exe_start_valid_q   <= exe_start_take;
    end
  end

  // status
  reg exe_error_q;
  reg exe_done_q;
  reg [PC_W-1:0] exe_error_pc_q;
  reg [ERR_CAUSE_W-1:0] exe_error_cause_q;
  reg exe_error_pulse_q;
  reg exe_done_pulse_q;
  reg exe_recover_pulse_q;
  reg exe_waiting_q;
  reg exe_branch_wait_q;
  reg exe_stream_stall_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exe_error_q <= 1'b0;
      exe_done_q <= 1'b0;
      exe_error_pc_q <= {PC_W{1'b0}};
      exe_error_cause_q <= ERR_NONE;
      exe_error_pulse_q <= 1'b0;
      exe_done_pulse_q <= 1'b0;
      exe_recover_pulse_q <= 1'b0;
      exe_shot_pulse_q <= 1'b0;
      exe_waiting_q <= 1'b0;
      exe_branch_wait_q <= 1'b0;
      exe_stream_stall_q <= 1'b0;
    end else begin
      if (exe_start_take) begin
        exe_error_q <= 1'b0;
        exe_done_q  <= 1'b0;
      end else begin
        exe_error_q <= exe_error_q | exe_act_error;
        exe_done_q  <= exe_done_q | exe_act_halt;
      end
      if (exe_act_error) begin
        exe_error_pc_q <= fet_head_pc;
        exe_error_cause_q <= exe_act_cause;
      end
      exe_error_pulse_q <= exe_act_error;
      exe_done_pulse_q <= exe_act_halt;
      exe_recover_pulse_q <= exe_act_recover;
      exe_shot_pulse_q <= exe_issue_shot;
      exe_waiting_q <= exe_act_wait | (exe_run_q & ~exe_stop_now & exe_cancel_owed_q & ~exe_room);
      exe_branch_wait_q <= exe_act_branch_wait;
      exe_stream_stall_q <= exe_out_valid_q & ~m_axis_evt_tready;
    end
  end

  // fetch handshake
  // take counts the words consumed, so a taken transfer reports its own word with the redirect
  assign exe_fetch_run = exe_run_q;
  assign exe_fetch_take = exe_act_take;
  assign exe_fetch_redirect = exe_act_redirect | exe_launch_now;
  assign exe_fetch_redirect_pc = exe_launch_now ? {1'b0, reg_start_pc} : exe_act_redirect_pc;
  assign exe_fetch_redirect_hit = exe_act_hit;

  assign exe_meas_valid = exe_meas_valid_q;
  assign exe_meas_qubit = exe_meas_qubit_q;
  assign exe_meas_slot = exe_meas_slot_q;
  assign exe_meas_open = exe_meas_open_q;
  assign exe_close_valid = exe_close_valid_q;
  assign exe_cancel_valid = exe_cancel_valid_q;
  assign exe_abandon_valid = exe_abandon_valid_q;
  assign exe_start_valid = exe_start_valid_q;
  assign exe_horizon = exe_horizon_q;
  assign exe_shot_id = exe_shot_q;

  assign exe_idle = exe_idle_now;
  assign exe_running = exe_run_q;
  assign exe_waiting = exe_waiting_q;
  assign exe_error_flag = exe_error_q;
  assign exe_done_flag = exe_done_q;
  assign exe_start_pending = exe_start_held_q;
  assign exe_pending_count = exe_pending_q;
  assign exe_done_pulse = exe_done_pulse_q;
  assign exe_error_pulse = exe_error_pulse_q;
  assign exe_error_pc = exe_error_pc_q;
  assign exe_error_cause = exe_error_cause_q;
  assign exe_recover_pulse = exe_recover_pulse_q;
  assign exe_shot_pulse = exe_shot_pulse_q;
  assign exe_branch_wait = exe_branch_wait_q;
  assign exe_stream_stall = exe_stream_stall_q;

  assign m_axis_evt_tvalid = exe_out_valid_q;
  assign m_axis_evt_tdata = exe_out_q[PAYLOAD_W-1:0];
  assign m_axis_evt_tlast = exe_out_q[WORD_LAST_BIT];

endmodule
