module mpc_intake (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    reg_enable,
    reg_est_commit_req,
    reg_flush,
    int_commit_go,
    est_idle,
    pb_que_rd_ptr,
    pb_free_valid,
    adm_abort_valid,
    adm_abort_seq,
    int_que_wr_en,
    int_que_wr_idx,
    int_que_wr_data,
    int_open_valid,
    int_open_desc,
    int_est_valid,
    int_est_close,
    int_est_desc,
    int_est_channel,
    int_est_amp,
    int_est_dur,
    int_est_length,
    int_est_count_xy,
    int_est_count_flux,
    int_est_count_ro,
    int_est_keep_xy,
    int_est_keep_flux,
    int_est_keep_ro,
    int_est_prev_length,
    int_est_seq,
    int_est_tag,
    int_est_shot,
    int_est_discard,
    int_close_valid,
    int_close_desc,
    int_close_base,
    int_close_count,
    int_close_length,
    int_close_discard,
    int_close_mask,
    int_format_evt,
    int_log_valid,
    int_log_shot,
    int_log_tag,
    int_dropping,
    int_in_layer,
    int_cur_seq
);

  `include "mpc_params.vh"

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [EVT_W-1:0] s_axis_tdata;
  input wire s_axis_tlast;
  input wire reg_enable;
  input wire reg_est_commit_req;
  input wire reg_flush;
  output wire int_commit_go;
  input wire est_idle;
  input wire [QUE_PTR_W-1:0] pb_que_rd_ptr;
  input wire pb_free_valid;
  input wire adm_abort_valid;
  input wire [SEQ_W-1:0] adm_abort_seq;
  output wire int_que_wr_en;
  output wire [QUE_IDX_W-1:0] int_que_wr_idx;
  output wire [EVT_W-1:0] int_que_wr_data;
  output wire int_open_valid;
  output wire [DESC_W-1:0] int_open_desc;
  output wire int_est_valid;
  output wire int_est_close;
  output wire [DESC_W-1:0] int_est_desc;
  output wire [CH_W-1:0] int_est_channel;
  output wire [AMP_W-1:0] int_est_amp;
  output wire [DUR_W-1:0] int_est_dur;
  output wire [LEN_W-1:0] int_est_length;
  output wire [CNT_W-1:0] int_est_count_xy;
  output wire [CNT_W-1:0] int_est_count_flux;
  output wire [CNT_W-1:0] int_est_count_ro;
  output wire [CNT_W-1:0] int_est_keep_xy;
  output wire [CNT_W-1:0] int_est_keep_flux;
  output wire [CNT_W-1:0] int_est_keep_ro;
  output wire [LEN_W-1:0] int_est_prev_length;
  output wire [SEQ_W-1:0] int_est_seq;
  output wire [TAG_W-1:0] int_est_tag;
  output wire [SHOT_W-1:0] int_est_shot;
  output wire int_est_discard;
  output wire int_close_valid;
  output wire [DESC_W-1:0] int_close_desc;
  output wire [QUE_PTR_W-1:0] int_close_base;
  output wire [PULSE_CNT_W-1:0] int_close_count;
  output wire [LEN_W-1:0] int_close_length;
  output wire int_close_discard;
  output wire [NUM_CH-1:0] int_close_mask;
  output wire int_format_evt;
  output wire int_log_valid;
  output wire [SHOT_W-1:0] int_log_shot;
  output wire [TAG_W-1:0] int_log_tag;
  output wire int_dropping;
  output wire int_in_layer;
  output wire [SEQ_W-1:0] int_cur_seq;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SHOT = 2'd1;
  localparam [1:0] ST_LAYER = 2'd2;
  localparam [1:0] ST_DROP = 2'd3;
  localparam END_W = OFS_W + 1;
  localparam RUN_W = 3;
  localparam [RUN_W-1:0] MAX_RUN = 3'd4;
  localparam FREE_W = DESC_W + 1;
  localparam [FREE_W-1:0] FREE_ALL = NUM_DESC;
  localparam [QUE_PTR_W:0] QUE_FULL = QUE_DEPTH;

  // port side
  reg int_live;
  reg int_bubble;
  reg int_port_layer;
  reg int_pulse_room;
  reg int_desc_room;
  reg int_commit_go_q;

  // beat stages
  reg int_valid_s1;
  reg [EVT_W-1:0] int_data_s1;
  reg int_last_s1;
  reg int_flush_s1;
  reg int_valid_s2;
  reg [EVT_W-1:0] int_data_s2;
  reg int_last_s2;
  reg int_flush_s2;
  reg [END_W-1:0] int_end_s2;
  reg int_dur_zero_s2;
  reg int_bad_header_s2;
  reg int_bad_shot_s2;
  reg int_same_channel_s2;
  reg int_hist_used_s2;
  reg int_overlap_hist_s2;
  reg int_overlap_last_s2;
  reg int_prev_used_s2;

  // shot and layer state
  reg [1:0] int_state;
  reg [SEQ_W-1:0] int_seq;
  reg int_has_layer;
  reg [SHOT_W-1:0] int_shot;
  reg int_abort_valid_q;
  reg [SEQ_W-1:0] int_abort_seq_q;
  reg [DESC_W-1:0] int_desc_next;
  reg [FREE_W-1:0] int_desc_free;
  reg [QUE_PTR_W-1:0] int_wr_ptr;
  reg [DESC_W-1:0] int_layer_desc;
  reg [QUE_PTR_W-1:0] int_layer_base;
  reg [TAG_W-1:0] int_layer_tag;
  reg [LEN_W-1:0] int_layer_length;
  reg [PULSE_CNT_W-1:0] int_count;
  reg [OFS_W-1:0] int_last_offset;
  reg [RUN_W-1:0] int_run;
  reg [NUM_CH-1:0] int_used;
  reg [CNT_W-1:0] int_count_xy;
  reg [CNT_W-1:0] int_count_flux;
  reg [CNT_W-1:0] int_count_ro;
  reg [CNT_W-1:0] int_keep_xy;
  reg [CNT_W-1:0] int_keep_flux;
  reg [CNT_W-1:0] int_keep_ro;
  reg [NUM_CH-1:0] int_prev_mask;
  reg [LEN_W-1:0] int_prev_length;
  reg [NUM_CH*END_W-1:0] int_chan_end;
  reg int_wrote_last;
  reg int_opened_last;

  // closing stage
  reg int_closing_s3;
  reg [DESC_W-1:0] int_closing_desc_s3;
  reg [QUE_PTR_W-1:0] int_closing_base_s3;
  reg [PULSE_CNT_W-1:0] int_closing_count_s3;
  reg [LEN_W-1:0] int_closing_length_s3;
  reg [TAG_W-1:0] int_closing_tag_s3;
  reg [NUM_CH-1:0] int_closing_mask_s3;
  reg [CNT_W-1:0] int_closing_xy_s3;
  reg [CNT_W-1:0] int_closing_flux_s3;
  reg [CNT_W-1:0] int_closing_ro_s3;
  reg [CNT_W-1:0] int_closing_keep_xy_s3;
  reg [CNT_W-1:0] int_closing_keep_flux_s3;
  reg [CNT_W-1:0] int_closing_keep_ro_s3;
  reg [LEN_W-1:0] int_closing_prev_length_s3;
  reg [SEQ_W-1:0] int_closing_seq_s3;
  reg [SHOT_W-1:0] int_closing_shot_s3;
  reg int_closing_discard_s3;

  // output registers
  reg int_wr_en_out;
  reg [QUE_IDX_W-1:0] int_wr_idx_out;
  reg [EVT_W-1:0] int_wr_data_out;
  reg int_open_out;
  reg [DESC_W-1:0] int_open_desc_out;
  reg int_token_out;
  reg int_token_close_out;
  reg [DESC_W-1:0] int_token_desc_out;
  reg [CH_W-1:0] int_token_channel_out;
  reg [AMP_W-1:0] int_token_amp_out;
  reg [DUR_W-1:0] int_token_dur_out;
  reg [LEN_W-1:0] int_token_length_out;
  reg [CNT_W-1:0] int_token_xy_out;
  reg [CNT_W-1:0] int_token_flux_out;
  reg [CNT_W-1:0] int_token_ro_out;
  reg [CNT_W-1:0] int_token_keep_xy_out;
  reg [CNT_W-1:0] int_token_keep_flux_out;
  reg [CNT_W-1:0] int_token_keep_ro_out;
  reg [LEN_W-1:0] int_token_prev_length_out;
  reg [SEQ_W-1:0] int_token_seq_out;
  reg [TAG_W-1:0] int_token_tag_out;
  reg [SHOT_W-1:0] int_token_shot_out;
  reg int_token_discard_out;
  reg int_close_out;
  reg [DESC_W-1:0] int_close_desc_out;
  reg [QUE_PTR_W-1:0] int_close_base_out;
  reg [PULSE_CNT_W-1:0] int_close_count_out;
  reg [LEN_W-1:0] int_close_length_out;
  reg int_close_discard_out;
  reg [NUM_CH-1:0] int_close_mask_out;
  reg int_error_out;
  reg [SHOT_W-1:0] int_error_shot_out;
  reg [TAG_W-1:0] int_error_tag_out;

  // tready uses the kind bits of the offered beat (never tvalid), which lets a shot header
  // pass while the store or the descriptors are exhausted
  wire [1:0] int_port_kind = s_axis_tdata[KIND_MSB:KIND_LSB];
  wire [1:0] int_kind_s1 = int_data_s1[KIND_MSB:KIND_LSB];
  wire [1:0] int_kind_s2 = int_data_s2[KIND_MSB:KIND_LSB];
  wire int_shot_in_flight = (int_valid_s1 & (int_kind_s1 == KIND_SHOT)) |
                            (int_valid_s2 & (int_kind_s2 == KIND_SHOT));
  wire int_sure_drop = ((int_state == ST_DROP) | (int_state == ST_IDLE)) & ~int_shot_in_flight;
  wire int_commit_hold = reg_est_commit_req & (~int_port_layer | (int_state == ST_DROP));
  reg int_kind_ready;

  always @* begin
    case (int_port_kind)
      KIND_PULSE: int_kind_ready = int_pulse_room | int_sure_drop;
      KIND_LAYER: int_kind_ready = int_desc_room | int_sure_drop;
      default: int_kind_ready = 1'b1;
    endcase
  end

  assign s_axis_tready = int_live & reg_enable & ~int_bubble & ~int_commit_hold &
                         ~int_commit_go_q & int_kind_ready;

  wire int_accept = s_axis_tvalid & s_axis_tready;

  // room for the beats in flight
  wire [QUE_PTR_W-1:0] int_que_used = int_wr_ptr - pb_que_rd_ptr;
  wire int_pulse_s1 = int_valid_s1 & (int_kind_s1 == KIND_PULSE);
  wire int_pulse_s2 = int_valid_s2 & (int_kind_s2 == KIND_PULSE);
  wire int_pulse_port = int_accept & (int_port_kind == KIND_PULSE);
  wire int_header_s1 = int_valid_s1 & (int_kind_s1 == KIND_LAYER);
  wire int_header_s2 = int_valid_s2 & (int_kind_s2 == KIND_LAYER);
  wire int_header_port = int_accept & (int_port_kind == KIND_LAYER);
  wire [QUE_PTR_W:0] int_que_claim = {1'b0, int_que_used} + {{QUE_PTR_W{1'b0}}, int_pulse_s2} +
                                     {{QUE_PTR_W{1'b0}}, int_pulse_s1} +
                                     {{QUE_PTR_W{1'b0}}, int_pulse_port};
  wire [FREE_W:0] int_desc_supply = {1'b0, int_desc_free} + {{FREE_W{1'b0}}, pb_free_valid};
  wire [FREE_W:0] int_desc_claim = {{FREE_W{1'b0}}, int_header_s2} +
                                   {{FREE_W{1'b0}}, int_header_s1} +
                                   {{FREE_W{1'b0}}, int_header_port};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_live <= 1'b0;
      int_bubble <= 1'b0;
      int_port_layer <= 1'b0;
      int_pulse_room <= 1'b0;
      int_desc_room <= 1'b0;
    end else begin
      int_live   <= 1'b1;
      // one idle cycle after a tlast beat keeps the last pulse token and the close token apart
      int_bubble <= int_accept & s_axis_tlast;
      if (int_accept) begin
        if (s_axis_tlast | (int_port_kind == KIND_SHOT)) begin
          int_port_layer <= 1'b0;
        end else if (int_port_kind == KIND_LAYER) begin
          int_port_layer <= 1'b1;
        end
      end
      int_pulse_room <= (int_que_claim < QUE_FULL);
      int_desc_room  <= (int_desc_supply > int_desc_claim);
    end
  end

  // stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_valid_s1 <= 1'b0;
      int_flush_s1 <= 1'b0;
    end else begin
      int_valid_s1 <= int_accept;
      int_flush_s1 <= reg_flush;
    end
  end

  always @(posedge clk) begin
    if (int_accept) begin
      int_data_s1 <= s_axis_tdata;
      int_last_s1 <= s_axis_tlast;
    end
  end

  wire [CH_W-1:0] int_channel_s1 = int_data_s1[PULSE_CH_MSB:PULSE_CH_LSB];
  wire [OFS_W-1:0] int_offset_s1 = int_data_s1[PULSE_OFS_MSB:PULSE_OFS_LSB];
  wire [DUR_W-1:0] int_dur_s1 = int_data_s1[PULSE_DUR_MSB:PULSE_DUR_LSB];
  wire [END_W-1:0] int_end_s1 = {1'b0, int_offset_s1} + {1'b0, int_dur_s1};
  wire int_layer_rsv_s1 = |int_data_s1[PULSE_CH_MSB:PULSE_AMP_LSB];
  wire int_shot_rsv_s1 = |int_data_s1[PULSE_CH_MSB:PULSE_DUR_LSB];
  wire int_len_zero_s1 = (int_data_s1[LAYER_LEN_MSB:LAYER_LEN_LSB] == {LEN_W{1'b0}});
  wire [CH_W-1:0] int_channel_s2 = int_data_s2[PULSE_CH_MSB:PULSE_CH_LSB];

  // the beat ahead may still write this channel, so both ends are compared here and stage 2
  // picks one once it knows whether that beat was written
  wire int_same_channel_s1 = int_pulse_s2 & (int_channel_s2 == int_channel_s1);
  wire [END_W-1:0] int_hist_end_s1 = int_chan_end[int_channel_s1*END_W+:END_W];
  wire int_overlap_hist_s1 = ({1'b0, int_offset_s1} < int_hist_end_s1);
  wire int_overlap_last_s1 = ({1'b0, int_offset_s1} < int_end_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_valid_s2 <= 1'b0;
      int_flush_s2 <= 1'b0;
    end else begin
      int_valid_s2 <= int_valid_s1;
      int_flush_s2 <= int_flush_s1;
    end
  end

  always @(posedge clk) begin
    if (int_valid_s1) begin
      int_data_s2 <= int_data_s1;
      int_last_s2 <= int_last_s1;
      int_end_s2 <= int_end_s1;
      int_dur_zero_s2 <= (int_dur_s1 == {DUR_W{1'b0}});
      int_bad_header_s2 <= int_layer_rsv_s1 | int_len_zero_s1;
      int_bad_shot_s2 <= int_shot_rsv_s1 | int_last_s1;
      int_same_channel_s2 <= int_same_channel_s1;
      int_hist_used_s2 <= int_used[int_channel_s1];
      int_prev_used_s2 <= int_prev_mask[int_channel_s1];
      int_overlap_hist_s2 <= int_overlap_hist_s1;
      int_overlap_last_s2 <= int_overlap_last_s1;
    end
  end

  // stage 2 fields
  wire [OFS_W-1:0] int_offset_s2 = int_data_s2[PULSE_OFS_MSB:PULSE_OFS_LSB];
  wire [TAG_W-1:0] int_header_tag_s2 = int_data_s2[LAYER_TAG_MSB:LAYER_TAG_LSB];
  wire [LEN_W-1:0] int_header_length_s2 = int_data_s2[LAYER_LEN_MSB:LAYER_LEN_LSB];
  wire [SHOT_W-1:0] int_shot_id_s2 = int_data_s2[SHOT_ID_MSB:SHOT_ID_LSB];
  wire int_good_shot_s2 = ~int_bad_shot_s2;

  // channel history
  wire int_hit_s2 = int_same_channel_s2 & int_wrote_last;
  wire int_prior_used_s2 = ~int_opened_last & (int_hit_s2 | int_hist_used_s2);

  // pulse rules
  wire int_started_s2 = (int_count != {PULSE_CNT_W{1'b0}});
  wire int_same_offset_s2 = int_started_s2 & (int_offset_s2 == int_last_offset);
  wire int_err_count_s2 = int_count[PULSE_CNT_W-1];
  wire int_err_order_s2 = int_started_s2 & (int_offset_s2 < int_last_offset);
  wire int_err_crowd_s2 = int_same_offset_s2 & (int_run == MAX_RUN);
  wire int_err_late_s2 = (int_end_s2 > {1'b0, int_layer_length});
  wire int_err_overlap_s2 = int_prior_used_s2 &
                            (int_hit_s2 ? int_overlap_last_s2 : int_overlap_hist_s2);
  wire int_pulse_bad_s2 = int_err_count_s2 | int_err_order_s2 | int_err_crowd_s2 |
                          int_dur_zero_s2 | int_err_late_s2 | int_err_overlap_s2;

  // abort and flush act ahead of the beat
  // a shot with no layer yet still holds the number of the shot before it, so it never matches
  wire int_abort_hit = int_abort_valid_q & int_has_layer & (int_abort_seq_q == int_seq);
  wire int_kill = int_flush_s2 | int_abort_hit;
  wire [1:0] int_state_live = int_kill ? ST_DROP : int_state;
  wire int_beat = int_valid_s2 & ~int_flush_s2;

  reg [1:0] int_state_next;
  reg int_do_open;
  reg int_do_write;
  reg int_do_close;
  reg int_close_new;
  reg int_discard_close;
  reg int_do_error;
  reg int_error_in_layer;
  reg int_do_shot;

  always @* begin
    int_state_next = int_state_live;
    int_do_open = 1'b0;
    int_do_write = 1'b0;
    int_do_close = int_kill & (int_state == ST_LAYER);
    int_close_new = 1'b0;
    int_discard_close = 1'b1;
    int_do_error = 1'b0;
    int_error_in_layer = 1'b0;
    int_do_shot = 1'b0;
    if (int_beat) begin
      case (int_state_live)
        ST_IDLE: begin
          int_do_shot = (int_kind_s2 == KIND_SHOT) & int_good_shot_s2;
          int_do_error = ~int_do_shot;
          int_state_next = int_do_shot ? ST_SHOT : ST_DROP;
        end
        ST_SHOT: begin
          case (int_kind_s2)
            KIND_SHOT: begin
              int_do_shot = int_good_shot_s2;
              int_do_error = int_bad_shot_s2;
              int_state_next = int_good_shot_s2 ? ST_SHOT : ST_DROP;
            end
            KIND_LAYER: begin
              int_do_open = 1'b1;
              int_close_new = int_bad_header_s2 | int_last_s2;
              int_do_close = int_close_new;
              int_discard_close = int_bad_header_s2;
              int_do_error = int_bad_header_s2;
              int_error_in_layer = 1'b1;
              if (int_bad_header_s2) begin
                int_state_next = ST_DROP;
              end else if (int_last_s2) begin
                int_state_next = ST_SHOT;
              end else begin
                int_state_next = ST_LAYER;
              end
            end
            default: begin
              int_do_error   = 1'b1;
              int_state_next = ST_DROP;
            end
          endcase
        end
        ST_LAYER: begin
          int_do_close = (int_kind_s2 != KIND_PULSE) | int_pulse_bad_s2 | int_last_s2;
          int_do_error = (int_kind_s2 != KIND_PULSE) | int_pulse_bad_s2;
          int_discard_close = int_do_error;
          int_error_in_layer = 1'b1;
          int_do_write = (int_kind_s2 == KIND_PULSE) & ~int_pulse_bad_s2;
          int_do_shot = (int_kind_s2 == KIND_SHOT) & int_good_shot_s2;
          if (int_do_shot | (int_do_write & int_last_s2)) begin
            int_state_next = ST_SHOT;
          end else if (int_do_error) begin
            int_state_next = ST_DROP;
          end else begin
            int_state_next = ST_LAYER;
          end
        end
        default: begin
          int_do_shot = (int_kind_s2 == KIND_SHOT) & int_good_shot_s2;
          if (int_do_shot) begin
            int_state_next = ST_SHOT;
          end
        end
      endcase
    end
  end

  // layers closed in the flush cycle and the next are closed as discarded, because admission
  // drops records only up to the int_cur_seq of the flush cycle and a first layer opened in
  // these two cycles takes a later number
  wire int_flush_near = reg_flush | int_flush_s1;
  wire int_close_dropped = int_discard_close | int_flush_near;

  // shot sequence number
  wire int_first_layer = int_do_open & ~int_has_layer;
  wire [SEQ_W-1:0] int_seq_next = int_seq + {{(SEQ_W - 1) {1'b0}}, int_first_layer};

  // layer bookkeeping
  wire [NUM_CH-1:0] int_channel_bit_s2 = {{(NUM_CH - 1) {1'b0}}, 1'b1} << int_channel_s2;
  wire int_new_channel_s2 = int_do_write & ~int_prior_used_s2;
  wire int_class_ro_s2 = (int_channel_s2[CH_W-1:CH_W-3] == 3'b111);
  wire int_class_xy_s2 = ~int_channel_s2[CH_W-1];
  wire int_class_flux_s2 = ~int_class_xy_s2 & ~int_class_ro_s2;
  wire [DESC_W-1:0] int_layer_desc_next = int_do_open ? int_desc_next : int_layer_desc;
  wire [QUE_PTR_W-1:0] int_layer_base_next = int_do_open ? int_wr_ptr : int_layer_base;
  wire [TAG_W-1:0] int_layer_tag_next = int_do_open ? int_header_tag_s2 : int_layer_tag;
  wire [LEN_W-1:0] int_layer_length_next = int_do_open ? int_header_length_s2 : int_layer_length;
  wire [PULSE_CNT_W-1:0] int_count_next = int_do_open ? {PULSE_CNT_W{1'b0}} :
                                          int_count + {{(PULSE_CNT_W - 1) {1'b0}}, int_do_write};
  wire [NUM_CH-1:0] int_used_next = int_do_open ? {NUM_CH{1'b0}} :
                                    int_used | (int_do_write ? int_channel_bit_s2 : {NUM_CH{1'b0}});
  wire [CNT_W-1:0] int_count_xy_next = int_do_open ? {CNT_W{1'b0}} :
      int_count_xy + {{(CNT_W - 1) {1'b0}}, int_new_channel_s2 & int_class_xy_s2};
  wire [CNT_W-1:0] int_count_flux_next = int_do_open ? {CNT_W{1'b0}} :
      int_count_flux + {{(CNT_W - 1) {1'b0}}, int_new_channel_s2 & int_class_flux_s2};
  wire [CNT_W-1:0] int_count_ro_next = int_do_open ? {CNT_W{1'b0}} :
      int_count_ro + {{(CNT_W - 1) {1'b0}}, int_new_channel_s2 & int_class_ro_s2};

  // channels shared with the previous layer
  // the previous mask is read in stage 1. No pulse is written in the cycle after a close, so a
  // layer's first pulse always reads the mask after the close before it has replaced it.
  wire int_kept_channel_s2 = int_new_channel_s2 & int_prev_used_s2;
  wire [CNT_W-1:0] int_keep_xy_next = int_do_open ? {CNT_W{1'b0}} :
      int_keep_xy + {{(CNT_W - 1) {1'b0}}, int_kept_channel_s2 & int_class_xy_s2};
  wire [CNT_W-1:0] int_keep_flux_next = int_do_open ? {CNT_W{1'b0}} :
      int_keep_flux + {{(CNT_W - 1) {1'b0}}, int_kept_channel_s2 & int_class_flux_s2};
  wire [CNT_W-1:0] int_keep_ro_next = int_do_open ? {CNT_W{1'b0}} :
      int_keep_ro + {{(CNT_W - 1) {1'b0}}, int_kept_channel_s2 & int_class_ro_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_state <= ST_IDLE;
      int_seq <= {SEQ_W{1'b0}};
      int_has_layer <= 1'b0;
      int_shot <= {SHOT_W{1'b0}};
      int_abort_valid_q <= 1'b0;
      int_abort_seq_q <= {SEQ_W{1'b0}};
      int_desc_next <= {DESC_W{1'b0}};
      int_desc_free <= FREE_ALL;
      int_wr_ptr <= {QUE_PTR_W{1'b0}};
      int_layer_desc <= {DESC_W{1'b0}};
      int_layer_base <= {QUE_PTR_W{1'b0}};
      int_layer_tag <= {TAG_W{1'b0}};
      int_layer_length <= {LEN_W{1'b0}};
      int_count <= {PULSE_CNT_W{1'b0}};
      int_last_offset <= {OFS_W{1'b0}};
      int_run <= {RUN_W{1'b0}};
      int_used <= {NUM_CH{1'b0}};
      int_count_xy <= {CNT_W{1'b0}};
      int_count_flux <= {CNT_W{1'b0}};
      int_count_ro <= {CNT_W{1'b0}};
      int_keep_xy <= {CNT_W{1'b0}};
      int_keep_flux <= {CNT_W{1'b0}};
      int_keep_ro <= {CNT_W{1'b0}};
      int_prev_mask <= {NUM_CH{1'b0}};
      int_prev_length <= {LEN_W{1'b0}};
      int_wrote_last <= 1'b0;
      int_opened_last <= 1'b0;
    end else begin
      int_state <= int_state_next;
      int_abort_valid_q <= adm_abort_valid;
      int_abort_seq_q <= adm_abort_seq;
      int_seq <= int_seq_next;
      if (int_do_shot) begin
        int_has_layer <= 1'b0;
        int_shot <= int_shot_id_s2;
      end else if (int_do_open) begin
        int_has_layer <= 1'b1;
      end
      if (int_do_open) begin
        int_desc_next <= int_desc_next + 1'b1;
      end
      int_desc_free <= int_desc_free + {{DESC_W{1'b0}}, pb_free_valid} -
                       {{DESC_W{1'b0}}, int_do_open};
      if (int_do_write) begin
        int_wr_ptr <= int_wr_ptr + 1'b1;
        int_last_offset <= int_offset_s2;
        int_run <= int_same_offset_s2 ? int_run + 1'b1 : {{(RUN_W - 1) {1'b0}}, 1'b1};
      end
      int_layer_desc <= int_layer_desc_next;
      int_layer_base <= int_layer_base_next;
      int_layer_tag <= int_layer_tag_next;
      int_layer_length <= int_layer_length_next;
      int_count <= int_count_next;
      int_used <= int_used_next;
      int_count_xy <= int_count_xy_next;
      int_count_flux <= int_count_flux_next;
      int_count_ro <= int_count_ro_next;
      int_keep_xy <= int_keep_xy_next;
      int_keep_flux <= int_keep_flux_next;
      int_keep_ro <= int_keep_ro_next;
      if (int_do_close) begin
        int_prev_mask   <= int_used_next;
        int_prev_length <= int_layer_length_next;
      end
      int_wrote_last  <= int_do_write;
      int_opened_last <= int_do_open;
    end
  end

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CH; channel = channel + 1) begin : g_channel
      localparam [CH_W-1:0] CHANNEL_ID = channel;

      always @(posedge clk) begin
        if (int_do_write && (int_channel_s2 == CHANNEL_ID)) begin
          int_chan_end[channel*END_W+:END_W] <= int_end_s2;
        end
      end
    end
  endgenerate

  // closing stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_closing_s3 <= 1'b0;
    end else begin
      int_closing_s3 <= int_do_close;
    end
  end

  always @(posedge clk) begin
    if (int_do_close) begin
      int_closing_desc_s3 <= int_layer_desc_next;
      int_closing_base_s3 <= int_layer_base_next;
      int_closing_count_s3 <= int_count_next;
      int_closing_length_s3 <= int_layer_length_next;
      int_closing_tag_s3 <= int_layer_tag_next;
      int_closing_mask_s3 <= int_used_next;
      int_closing_xy_s3 <= int_count_xy_next;
      int_closing_flux_s3 <= int_count_flux_next;
      int_closing_ro_s3 <= int_count_ro_next;
      int_closing_keep_xy_s3 <= int_keep_xy_next;
      int_closing_keep_flux_s3 <= int_keep_flux_next;
      int_closing_keep_ro_s3 <= int_keep_ro_next;
      int_closing_prev_length_s3 <= int_prev_length;
      int_closing_seq_s3 <= int_seq_next;
      int_closing_shot_s3 <= int_shot;
      int_closing_discard_s3 <= int_close_dropped;
    end
  end

  // outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_wr_en_out <= 1'b0;
      int_open_out <= 1'b0;
      int_token_out <= 1'b0;
      int_token_close_out <= 1'b0;
      int_close_out <= 1'b0;
      int_error_out <= 1'b0;
    end else begin
      int_wr_en_out <= int_do_write;
      int_open_out <= int_do_open;
      int_token_out <= int_do_write | int_closing_s3;
      int_token_close_out <= int_closing_s3;
      int_close_out <= int_closing_s3;
      int_error_out <= int_do_error;
    end
  end

  always @(posedge clk) begin
    if (int_do_write) begin
      int_wr_idx_out  <= int_wr_ptr[QUE_IDX_W-1:0];
      int_wr_data_out <= int_data_s2;
    end
    if (int_do_open) begin
      int_open_desc_out <= int_desc_next;
    end
    if (int_closing_s3) begin
      int_token_desc_out <= int_closing_desc_s3;
      int_token_length_out <= int_closing_length_s3;
      int_token_xy_out <= int_closing_xy_s3;
      int_token_flux_out <= int_closing_flux_s3;
      int_token_ro_out <= int_closing_ro_s3;
      int_token_keep_xy_out <= int_closing_keep_xy_s3;
      int_token_keep_flux_out <= int_closing_keep_flux_s3;
      int_token_keep_ro_out <= int_closing_keep_ro_s3;
      int_token_prev_length_out <= int_closing_prev_length_s3;
      int_token_seq_out <= int_closing_seq_s3;
      int_token_tag_out <= int_closing_tag_s3;
      int_token_shot_out <= int_closing_shot_s3;
      int_token_discard_out <= int_closing_discard_s3;
      int_close_desc_out <= int_closing_desc_s3;
      int_close_base_out <= int_closing_base_s3;
      int_close_count_out <= int_closing_count_s3;
      int_close_length_out <= int_closing_length_s3;
      int_close_discard_out <= int_closing_discard_s3;
      int_close_mask_out <= int_closing_mask_s3;
    end else if (int_do_write) begin
      int_token_desc_out <= int_layer_desc;
      int_token_channel_out <= int_channel_s2;
      int_token_amp_out <= int_data_s2[PULSE_AMP_MSB:PULSE_AMP_LSB];
      int_token_dur_out <= int_data_s2[PULSE_DUR_MSB:PULSE_DUR_LSB];
    end
    if (int_do_error) begin
      int_error_shot_out <= int_shot;
      int_error_tag_out  <= int_error_in_layer ? int_layer_tag_next : {TAG_W{1'b0}};
    end
  end

  // estimate copy once every accepted beat has left the estimator
  wire int_pipe_empty = ~int_valid_s1 & ~int_valid_s2 & ~int_closing_s3 & ~int_wr_en_out &
                        ~int_open_out & ~int_token_out & ~int_close_out;
  wire int_commit_ready = int_commit_hold & ~int_commit_go_q & int_pipe_empty & est_idle &
                          (int_state != ST_LAYER);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_commit_go_q <= 1'b0;
    end else begin
      int_commit_go_q <= int_commit_ready;
    end
  end

  assign int_commit_go = int_commit_go_q;
  assign int_que_wr_en = int_wr_en_out;
  assign int_que_wr_idx = int_wr_idx_out;
  assign int_que_wr_data = int_wr_data_out;
  assign int_open_valid = int_open_out;
  assign int_open_desc = int_open_desc_out;
  assign int_est_valid = int_token_out;
  assign int_est_close = int_token_close_out;
  assign int_est_desc = int_token_desc_out;
  assign int_est_channel = int_token_channel_out;
  assign int_est_amp = int_token_amp_out;
  assign int_est_dur = int_token_dur_out;
  assign int_est_length = int_token_length_out;
  assign int_est_count_xy = int_token_xy_out;
  assign int_est_count_flux = int_token_flux_out;
  assign int_est_count_ro = int_token_ro_out;
  assign int_est_keep_xy = int_token_keep_xy_out;
  assign int_est_keep_flux = int_token_keep_flux_out;
  assign int_est_keep_ro = int_token_keep_ro_out;
  assign int_est_prev_length = int_token_prev_length_out;
  assign int_est_seq = int_token_seq_out;
  assign int_est_tag = int_token_tag_out;
  assign int_est_shot = int_token_shot_out;
  assign int_est_discard = int_token_discard_out;
  assign int_close_valid = int_close_out;
  assign int_close_desc = int_close_desc_out;
  assign int_close_base = int_close_base_out;
  assign int_close_count = int_close_count_out;
  assign int_close_length = int_close_length_out;
  assign int_close_discard = int_close_discard_out;
  assign int_close_mask = int_close_mask_out;
  assign int_format_evt = int_error_out;
  assign int_log_valid = int_error_out;
  assign int_log_shot = int_error_shot_out;
  assign int_log_tag = int_error_tag_out;
  assign int_dropping = (int_state == ST_DROP);
  assign int_in_layer = (int_state == ST_LAYER);
  assign int_cur_seq = int_seq;

endmodule
