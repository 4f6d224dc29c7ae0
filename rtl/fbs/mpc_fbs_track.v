module mpc_fbs_track (
    clk,
    rst_n,
    dsc_valid,
    dsc_qubit,
    dsc_state,
    dsc_i,
    dsc_q,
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
    reg_timeout,
    trk_resolve_valid,
    trk_resolve_slot,
    trk_resolve_qubit,
    trk_slot_known,
    trk_slot_lost,
    trk_slot_value,
    trk_rec_valid,
    trk_rec_data,
    trk_rec_lost,
    trk_rec_cancelled,
    trk_unexpected
);

  `include "mpc_fbs_params.vh"

  localparam QUEUE_LAST = QUEUE_DEPTH - 1;
  localparam PLACE_W = 2;
  localparam QUEUE_SLOTS_W = QUEUE_DEPTH * SLOT_W;
  localparam QUEUE_STAMPS_W = QUEUE_DEPTH * TIME_W;
  localparam [TIME_W-1:0] LIMIT_RESET = 1;
  localparam [TIME_W-1:0] OFFSET_BASE = 3;
  localparam HALF_W = TIME_W / 2;
  localparam [HALF_W:0] LIMIT_LOW_RESET = 2;
  localparam UPPER_W = TIME_W - HORIZON_W;
  localparam [UPPER_W-1:0] UPPER_RESET = 1;

  input wire clk;
  input wire rst_n;
  input wire dsc_valid;
  input wire [QUBIT_W-1:0] dsc_qubit;
  input wire dsc_state;
  input wire [IQ_W-1:0] dsc_i;
  input wire [IQ_W-1:0] dsc_q;
  input wire exe_meas_valid;
  input wire [QUBIT_W-1:0] exe_meas_qubit;
  input wire [SLOT_W-1:0] exe_meas_slot;
  input wire exe_meas_open;
  input wire exe_close_valid;
  input wire exe_cancel_valid;
  input wire exe_abandon_valid;
  input wire exe_start_valid;
  input wire [HORIZON_W-1:0] exe_horizon;
  input wire [SHOT_W-1:0] exe_shot_id;
  input wire [TIMEOUT_W-1:0] reg_timeout;
  output wire trk_resolve_valid;
  output wire [SLOT_W-1:0] trk_resolve_slot;
  output wire [QUBIT_W-1:0] trk_resolve_qubit;
  output wire [NUM_SLOTS-1:0] trk_slot_known;
  output wire [NUM_SLOTS-1:0] trk_slot_lost;
  output wire [NUM_SLOTS-1:0] trk_slot_value;
  output wire trk_rec_valid;
  output wire [REC_W-1:0] trk_rec_data;
  output wire trk_rec_lost;
  output wire trk_rec_cancelled;
  output wire trk_unexpected;

  function [NUM_SLOTS-1:0] slot_decode;
    input [SLOT_W-1:0] slot;
    begin
      slot_decode = {{(NUM_SLOTS - 1) {1'b0}}, 1'b1} << slot;
    end
  endfunction

  // lowest set bit as {found, index}, in groups of eight to keep the depth low
  function [3:0] first_of8;
    input [7:0] bits;
    begin
      casez (bits)
        8'b???????1: first_of8 = 4'b1000;
        8'b??????10: first_of8 = 4'b1001;
        8'b?????100: first_of8 = 4'b1010;
        8'b????1000: first_of8 = 4'b1011;
        8'b???10000: first_of8 = 4'b1100;
        8'b??100000: first_of8 = 4'b1101;
        8'b?1000000: first_of8 = 4'b1110;
        8'b10000000: first_of8 = 4'b1111;
        default: first_of8 = 4'b0000;
      endcase
    end
  endfunction

  function [2:0] first_of4;
    input [3:0] bits;
    begin
      casez (bits)
        4'b???1: first_of4 = 3'b100;
        4'b??10: first_of4 = 3'b101;
        4'b?100: first_of4 = 3'b110;
        4'b1000: first_of4 = 3'b111;
        default: first_of4 = 3'b000;
      endcase
    end
  endfunction

  function [SLOT_W:0] first_slot;
    input [NUM_SLOTS-1:0] bits;
    reg [7:0] group_any;
    reg [2:0] group_first[0:7];
    reg [3:0] group;
    integer g;
    begin
      for (g = 0; g < 8; g = g + 1) begin
        {group_any[g], group_first[g]} = first_of8(bits[g*8+:8]);
      end
      group = first_of8(group_any);
      first_slot = {group[3], group[2:0], group_first[group[2:0]]};
    end
  endfunction

  function [QUBIT_W:0] first_qubit;
    input [NUM_QUBITS-1:0] bits;
    reg [3:0] group_any;
    reg [2:0] group_first[0:3];
    reg [2:0] group;
    integer g;
    begin
      for (g = 0; g < 4; g = g + 1) begin
        {group_any[g], group_first[g]} = first_of8(bits[g*8+:8]);
      end
      group = first_of4(group_any);
      first_qubit = {group[2], group[1:0], group_first[group[1:0]]};
    end
  endfunction

  // per-queue views
  wire [NUM_QUBITS-1:0] trk_head_valid;
  wire [NUM_QUBITS-1:0] trk_expired;
  wire [SLOT_W-1:0] trk_head_slot[0:NUM_QUBITS-1];
  wire [TIME_W-1:0] trk_head_stamp[0:NUM_QUBITS-1];

  // per-slot state
  reg [NUM_SLOTS-1:0] trk_known_q;
  reg [NUM_SLOTS-1:0] trk_lost_q;
  reg [NUM_SLOTS-1:0] trk_value_q;
  reg [NUM_SLOTS-1:0] trk_queued_q;
  reg [NUM_SLOTS-1:0] trk_open_q;
  reg [NUM_SLOTS-1:0] trk_owed_q;
  wire [QUBIT_W-1:0] trk_slot_qubit[0:NUM_SLOTS-1];

  // owed record next in line
  reg trk_owed_ready_q;
  reg [SLOT_W-1:0] trk_owed_slot_q;
  wire [QUBIT_W-1:0] trk_owed_qubit = trk_slot_qubit[trk_owed_slot_q];

  // timer base
  reg [TIME_W-1:0] trk_now_q;
  reg [UPPER_W-1:0] trk_now_up_q;
  reg [TIME_W-1:0] trk_offset_q;
  reg [TIME_W-1:0] trk_limit_q;
  reg [HALF_W:0] trk_limit_low_q;
  reg [HALF_W-1:0] trk_limit_high_q;

  // head that took over in the previous cycle
  reg trk_fresh_valid_q;
  reg [QUBIT_W-1:0] trk_fresh_qubit_q;

  // record stage
  reg trk_rec_valid_q;
  reg trk_rec_lost_q;
  reg trk_rec_cancelled_q;
  reg trk_unexpected_q;
  reg [REC_W-1:0] trk_rec_data_q;

  // The limit is the latest base that has expired by the next cycle, now + 1 - TIMEOUT. It is
  // added in two halves over two cycles, one cycle ahead, because the counter's fan-out left a
  // 32-bit carry chain short of the clock. TIMEOUT changes only while nothing is queued.
  wire [TIME_W-1:0] trk_now_next = trk_now_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_now_q <= {TIME_W{1'b0}};
      trk_now_up_q <= UPPER_RESET;
      trk_offset_q <= OFFSET_BASE;
      trk_limit_q <= LIMIT_RESET;
      trk_limit_low_q <= LIMIT_LOW_RESET;
      trk_limit_high_q <= {HALF_W{1'b0}};
    end else begin
      trk_now_q <= trk_now_next;
      trk_now_up_q <= trk_now_next[TIME_W-1:HORIZON_W] + 1'b1;
      trk_offset_q <= OFFSET_BASE - {{(TIME_W - TIMEOUT_W) {1'b0}}, reg_timeout};
      trk_limit_low_q <= {1'b0, trk_now_q[HALF_W-1:0]} + {1'b0, trk_offset_q[HALF_W-1:0]};
      trk_limit_high_q <= trk_now_q[TIME_W-1:HALF_W] + trk_offset_q[TIME_W-1:HALF_W];
      trk_limit_q <= {
        trk_limit_high_q + {{(HALF_W - 1) {1'b0}}, trk_limit_low_q[HALF_W]},
        trk_limit_low_q[HALF_W-1:0]
      };
    end
  end

  // earliest end now + H. the stamp fans out to every entry, so the carry into the upper bits
  // selects a precomputed increment instead of rippling through them.
  wire [HORIZON_W:0] trk_stamp_low = {1'b0, trk_now_q[HORIZON_W-1:0]} + {1'b0, exe_horizon};
  wire [UPPER_W-1:0] trk_stamp_up = trk_stamp_low[HORIZON_W] ? trk_now_up_q :
      trk_now_q[TIME_W-1:HORIZON_W];
  wire [TIME_W-1:0] trk_stamp_now = {trk_stamp_up, trk_stamp_low[HORIZON_W-1:0]};
  wire trk_loss_on = reg_timeout != {TIMEOUT_W{1'b0}};
  wire trk_timeout_one = reg_timeout == {{(TIMEOUT_W - 1) {1'b0}}, 1'b1};
  wire trk_quick = trk_timeout_one & (exe_horizon == {HORIZON_W{1'b0}});

  // landing
  wire trk_land = dsc_valid & trk_head_valid[dsc_qubit];
  wire [SLOT_W-1:0] trk_land_slot = trk_head_slot[dsc_qubit];

  // loss of the lowest expired head
  wire trk_loss_any;
  wire [QUBIT_W-1:0] trk_loss_qubit;
  assign {trk_loss_any, trk_loss_qubit} = first_qubit(trk_expired);
  wire [SLOT_W-1:0] trk_loss_slot = trk_head_slot[trk_loss_qubit];

  // one record a cycle: result, then owed cancelled record, then loss. a loss waits while any
  // record is owed, also in the cycle in which the next owed slot is being picked.
  wire trk_owed_any = |trk_owed_q;
  wire trk_owed_take = ~trk_land & trk_owed_ready_q;
  wire trk_loss_take = ~trk_land & ~trk_owed_any & trk_loss_any;
  wire trk_pop_valid = trk_land | trk_loss_take;
  wire [QUBIT_W-1:0] trk_pop_qubit = trk_land ? dsc_qubit : trk_loss_qubit;

  assign trk_resolve_valid = trk_land | trk_owed_ready_q | (~trk_owed_any & trk_loss_any);
  assign trk_resolve_slot = trk_land ? trk_land_slot :
      trk_owed_ready_q ? trk_owed_slot_q : trk_loss_slot;
  assign trk_resolve_qubit = trk_land ? dsc_qubit :
      trk_owed_ready_q ? trk_owed_qubit : trk_loss_qubit;

  // slot updates
  wire [NUM_SLOTS-1:0] trk_resolve_hit = slot_decode(trk_resolve_slot);
  wire [NUM_SLOTS-1:0] trk_pop_hit = trk_resolve_hit & {NUM_SLOTS{trk_pop_valid}};
  wire [NUM_SLOTS-1:0] trk_owed_hit = slot_decode(trk_owed_slot_q) & {NUM_SLOTS{trk_owed_take}};
  wire [NUM_SLOTS-1:0] trk_meas_hit = slot_decode(exe_meas_slot) & {NUM_SLOTS{exe_meas_valid}};
  wire [NUM_SLOTS-1:0] trk_retire_base = exe_abandon_valid ? trk_queued_q :
      exe_cancel_valid ? trk_queued_q & trk_open_q : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] trk_retire = trk_retire_base & ~trk_pop_hit;
  wire [NUM_SLOTS-1:0] trk_landed = trk_pop_hit & {NUM_SLOTS{trk_land}};
  wire [NUM_SLOTS-1:0] trk_timed_out = trk_pop_hit & {NUM_SLOTS{~trk_land}};
  wire [NUM_SLOTS-1:0] trk_cleared = trk_pop_hit | trk_retire | trk_meas_hit;
  wire [NUM_SLOTS-1:0] trk_owed_next = (trk_owed_q & ~trk_owed_hit) | trk_retire;
  wire [NUM_SLOTS-1:0] trk_open_kept = exe_close_valid ? {NUM_SLOTS{1'b0}} :
      trk_open_q & ~trk_pop_hit & ~trk_retire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_known_q  <= {NUM_SLOTS{1'b0}};
      trk_lost_q   <= {NUM_SLOTS{1'b0}};
      trk_value_q  <= {NUM_SLOTS{1'b0}};
      trk_queued_q <= {NUM_SLOTS{1'b0}};
      trk_open_q   <= {NUM_SLOTS{1'b0}};
      trk_owed_q   <= {NUM_SLOTS{1'b0}};
    end else begin
      if (exe_start_valid) begin
        trk_known_q <= {NUM_SLOTS{1'b0}};
        trk_lost_q  <= {NUM_SLOTS{1'b0}};
        trk_value_q <= {NUM_SLOTS{1'b0}};
      end else begin
        trk_known_q <= (trk_known_q & ~trk_cleared) | trk_landed;
        trk_lost_q  <= (trk_lost_q & ~trk_cleared) | trk_timed_out | trk_retire;
        trk_value_q <= (trk_value_q & ~trk_cleared) | (trk_landed & {NUM_SLOTS{dsc_state}});
      end
      trk_queued_q <= (trk_queued_q & ~trk_pop_hit & ~trk_retire) | trk_meas_hit;
      trk_open_q <= trk_open_kept | (trk_meas_hit & {NUM_SLOTS{exe_meas_open & ~exe_close_valid}});
      trk_owed_q <= trk_owed_next;
    end
  end

  assign trk_slot_known = trk_known_q;
  assign trk_slot_lost  = trk_lost_q;
  assign trk_slot_value = trk_value_q;

  // qubit of each slot, kept for the records owed after a cancel
  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot
      reg [QUBIT_W-1:0] qubit_q;

      always @(posedge clk) begin
        if (trk_meas_hit[slot]) begin
          qubit_q <= exe_meas_qubit;
        end
      end

      assign trk_slot_qubit[slot] = qubit_q;
    end
  endgenerate

  // lowest owed slot for the next cycle, picked from registers only. a cancel or an abandon that
  // retires anything holds the pick back for one cycle, so that the retired slots join the owed
  // set first and the records still leave in ascending slot order.
  wire trk_first_any;
  wire [SLOT_W-1:0] trk_first_slot;
  wire trk_second_any;
  wire [SLOT_W-1:0] trk_second_slot;

  assign {trk_first_any, trk_first_slot} = first_slot(trk_owed_q);
  assign {trk_second_any, trk_second_slot} = first_slot(trk_owed_q & ~slot_decode(trk_owed_slot_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_owed_ready_q <= 1'b0;
      trk_owed_slot_q  <= {SLOT_W{1'b0}};
    end else begin
      if (|trk_retire_base) begin
        trk_owed_ready_q <= 1'b0;
      end else if (trk_owed_take) begin
        trk_owed_ready_q <= trk_second_any;
        trk_owed_slot_q  <= trk_second_slot;
      end else begin
        trk_owed_ready_q <= trk_first_any;
        trk_owed_slot_q  <= trk_first_slot;
      end
    end
  end

  // a head that took over is based on max(e, b) with b the cycle after the pop. the max is
  // formed here one cycle later for the one queue that popped, since at most one pops a cycle,
  // by writing b over an earlier stamp.
  wire [TIME_W-1:0] trk_fresh_stamp = trk_head_stamp[trk_fresh_qubit_q];
  wire [TIME_W-1:0] trk_fresh_ahead = trk_fresh_stamp - trk_now_q;
  wire trk_fresh_late = trk_fresh_valid_q & trk_fresh_ahead[TIME_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_fresh_valid_q <= 1'b0;
      trk_fresh_qubit_q <= {QUBIT_W{1'b0}};
    end else begin
      trk_fresh_valid_q <= trk_pop_valid;
      trk_fresh_qubit_q <= trk_pop_qubit;
    end
  end

  // qubit queues. valid, open and slot bits shift so that the oldest entry sits at position 0.
  // the stamps stay in place behind a head pointer, so that no stamp write waits for the pop.
  genvar qubit;
  genvar place;
  generate
    for (qubit = 0; qubit < NUM_QUBITS; qubit = qubit + 1) begin : g_queue
      reg [QUEUE_DEPTH-1:0] valid_q;
      reg [QUEUE_DEPTH-1:0] open_q;
      reg [PLACE_W-1:0] head_q;
      reg expired_q;
      reg [QUEUE_SLOTS_W-1:0] slots_q;
      reg [QUEUE_STAMPS_W-1:0] stamps_q;

      wire pop = (dsc_valid & (dsc_qubit == qubit) & valid_q[0]) |
          (trk_loss_take & (trk_loss_qubit == qubit));
      wire append = exe_meas_valid & (exe_meas_qubit == qubit);
      wire fresh = trk_fresh_valid_q & (trk_fresh_qubit_q == qubit);
      wire fresh_late = trk_fresh_late & (trk_fresh_qubit_q == qubit);

      // pop, then retire, then append
      wire [QUEUE_DEPTH-1:0] valid_shift = pop ? {1'b0, valid_q[QUEUE_LAST:1]} : valid_q;
      wire [QUEUE_DEPTH-1:0] open_shift = pop ? {1'b0, open_q[QUEUE_LAST:1]} : open_q;
      wire [QUEUE_SLOTS_W-1:0] slots_shift = pop ?
          {{SLOT_W{1'b0}}, slots_q[QUEUE_SLOTS_W-1:SLOT_W]} : slots_q;
      wire [QUEUE_DEPTH-1:0] valid_kept = exe_abandon_valid ? {QUEUE_DEPTH{1'b0}} :
          exe_cancel_valid ? valid_shift & ~open_shift : valid_shift;
      wire [QUEUE_DEPTH-1:0] append_at = {QUEUE_DEPTH{append}} & ~valid_kept &
          {valid_kept[QUEUE_LAST-1:0], 1'b1};
      wire [QUEUE_DEPTH-1:0] closing = {QUEUE_DEPTH{exe_close_valid}} & valid_kept & open_shift;
      wire [QUEUE_DEPTH-1:0] valid_next = valid_kept | append_at;
      wire [QUEUE_DEPTH-1:0] open_next = (valid_kept & open_shift & ~closing) |
          (append_at & {QUEUE_DEPTH{exe_meas_open & ~exe_close_valid}});
      wire [QUEUE_SLOTS_W-1:0] slots_next;
      wire [QUEUE_DEPTH-1:0] open_place;

      for (place = 0; place < QUEUE_DEPTH; place = place + 1) begin : g_place
        wire [PLACE_W-1:0] age = place[PLACE_W-1:0] - head_q;

        assign slots_next[place*SLOT_W+:SLOT_W] = append_at[place] ? exe_meas_slot :
            slots_shift[place*SLOT_W+:SLOT_W];
        assign open_place[place] = open_q[age];
      end

      // stamps by place. an append never meets a cancel or an abandon, so it lands at head plus
      // count whatever pops, and an entry closing now was open before the pop.
      wire [PLACE_W-1:0] count = {valid_q[1] & ~valid_q[3], ^valid_q};
      wire [PLACE_W-1:0] tail = head_q + count;
      wire [TIME_W-1:0] head_stamp = stamps_q[head_q*TIME_W+:TIME_W];
      reg [QUEUE_STAMPS_W-1:0] stamps_next;
      integer index;

      always @(*) begin
        stamps_next = stamps_q;
        if (fresh_late) begin
          stamps_next[head_q*TIME_W+:TIME_W] = trk_now_q;
        end
        for (index = 0; index < QUEUE_DEPTH; index = index + 1) begin
          if ((append && tail == index[PLACE_W-1:0]) || (exe_close_valid && open_place[index])) begin
            stamps_next[index*TIME_W+:TIME_W] = trk_stamp_now;
          end
        end
      end

      // expiry for the next cycle. the stamp of a head that arrives or closes now is not yet in
      // its register, and a head that took over in the previous cycle still lacks its max with b,
      // so only TIMEOUT = 1 can expire them next cycle and that case is decided here.
      wire [TIME_W-1:0] head_gap = trk_limit_q - head_stamp;
      wire head_due = ~head_gap[TIME_W-1];
      wire head_new = append_at[0] | closing[0];
      wire head_armed = trk_loss_on & valid_next[0] & ~open_next[0] & ~pop;
      wire expired_next = head_armed & (head_new ? trk_quick :
          fresh ? head_due & trk_timeout_one : expired_q | head_due);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q   <= {QUEUE_DEPTH{1'b0}};
          open_q    <= {QUEUE_DEPTH{1'b0}};
          head_q    <= {PLACE_W{1'b0}};
          expired_q <= 1'b0;
        end else begin
          valid_q   <= valid_next;
          open_q    <= open_next;
          head_q    <= head_q + {{(PLACE_W - 1) {1'b0}}, pop};
          expired_q <= expired_next;
        end
      end

      always @(posedge clk) begin
        slots_q  <= slots_next;
        stamps_q <= stamps_next;
      end

      assign trk_head_valid[qubit] = valid_q[0];
      assign trk_expired[qubit] = expired_q;
      assign trk_head_slot[qubit] = slots_q[SLOT_W-1:0];
      assign trk_head_stamp[qubit] = head_stamp;
    end
  endgenerate

  // records
  wire [REC_W-1:0] trk_rec_next = {
    ~trk_land,
    trk_owed_take,
    trk_land & dsc_state,
    trk_resolve_qubit,
    trk_resolve_slot,
    2'b00,
    exe_shot_id,
    trk_land ? dsc_i : {IQ_W{1'b0}},
    trk_land ? dsc_q : {IQ_W{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_rec_valid_q <= 1'b0;
      trk_rec_lost_q <= 1'b0;
      trk_rec_cancelled_q <= 1'b0;
      trk_unexpected_q <= 1'b0;
    end else begin
      trk_rec_valid_q <= trk_resolve_valid;
      trk_rec_lost_q <= trk_loss_take;
      trk_rec_cancelled_q <= trk_owed_take;
      trk_unexpected_q <= dsc_valid & ~trk_head_valid[dsc_qubit];
    end
  end

  always @(posedge clk) begin
    if (trk_resolve_valid) begin
      trk_rec_data_q <= trk_rec_next;
    end
  end

  assign trk_rec_valid = trk_rec_valid_q;
  assign trk_rec_data = trk_rec_data_q;
  assign trk_rec_lost = trk_rec_lost_q;
  assign trk_rec_cancelled = trk_rec_cancelled_q;
  assign trk_unexpected = trk_unexpected_q;

endmodule
