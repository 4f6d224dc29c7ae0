module tb_intake;

  `include "mpc_params.vh"

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int EST_LATENCY = 12;
  localparam int COMMIT_IDLE_MAX = 24;
  localparam int COMMIT_DRAIN_MAX = 4;

  typedef enum int {
    M_IDLE,
    M_SHOT,
    M_LAYER,
    M_DROP
  } model_state_t;

  typedef enum int {
    R_NONE,
    R_RESERVED_KIND,
    R_PULSE_OUTSIDE,
    R_LAYER_BITS,
    R_SHOT_BITS,
    R_LENGTH_ZERO,
    R_TOO_MANY,
    R_ORDER,
    R_CROWD,
    R_DURATION_ZERO,
    R_PAST_END,
    R_OVERLAP,
    R_HEADER_IN_LAYER,
    R_SHOT_IN_LAYER,
    R_SHOT_LAST,
    R_NO_SHOT
  } reason_t;

  typedef struct packed {
    logic close;
    logic [2:0] desc;
    logic [5:0] channel;
    logic [15:0] amp;
    logic [15:0] dur;
    logic [15:0] length;
    logic [6:0] count_xy;
    logic [6:0] count_flux;
    logic [6:0] count_ro;
    logic [6:0] keep_xy;
    logic [6:0] keep_flux;
    logic [6:0] keep_ro;
    logic [15:0] prev_length;
    logic [7:0] seq;
    logic [15:0] tag;
    logic [15:0] shot;
    logic discard;
    int at;
  } token_t;

  typedef struct packed {
    logic [2:0] desc;
    logic [9:0] base;
    logic [8:0] count;
    logic [15:0] length;
    logic discard;
    logic [63:0] mask;
    int at;
  } close_t;

  typedef struct packed {
    logic [8:0]  idx;
    logic [63:0] data;
  } write_t;

  typedef struct packed {
    logic [15:0] shot;
    logic [15:0] tag;
  } error_t;

  typedef struct packed {
    logic [63:0] data;
    logic last;
    logic flush;
    logic [7:0] gap;
  } beat_t;

  typedef struct packed {
    logic [9:0] base;
    logic [8:0] count;
    int ready_at;
  } held_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic [63:0] s_axis_tdata = '0;
  logic s_axis_tlast = 1'b0;
  logic reg_enable = 1'b1;
  logic reg_est_commit_req = 1'b0;
  logic reg_flush = 1'b0;
  logic int_commit_go;
  logic est_idle;
  logic [9:0] pb_que_rd_ptr = '0;
  logic pb_free_valid = 1'b0;
  logic adm_abort_valid = 1'b0;
  logic [7:0] adm_abort_seq = '0;
  logic int_que_wr_en;
  logic [8:0] int_que_wr_idx;
  logic [63:0] int_que_wr_data;
  logic int_open_valid;
  logic [2:0] int_open_desc;
  logic int_est_valid;
  logic int_est_close;
  logic [2:0] int_est_desc;
  logic [5:0] int_est_channel;
  logic [15:0] int_est_amp;
  logic [15:0] int_est_dur;
  logic [15:0] int_est_length;
  logic [6:0] int_est_count_xy;
  logic [6:0] int_est_count_flux;
  logic [6:0] int_est_count_ro;
  logic [6:0] int_est_keep_xy;
  logic [6:0] int_est_keep_flux;
  logic [6:0] int_est_keep_ro;
  logic [15:0] int_est_prev_length;
  logic [7:0] int_est_seq;
  logic [15:0] int_est_tag;
  logic [15:0] int_est_shot;
  logic int_est_discard;
  logic int_close_valid;
  logic [2:0] int_close_desc;
  logic [9:0] int_close_base;
  logic [8:0] int_close_count;
  logic [15:0] int_close_length;
  logic int_close_discard;
  logic [63:0] int_close_mask;
  logic int_format_evt;
  logic int_log_valid;
  logic [15:0] int_log_shot;
  logic [15:0] int_log_tag;
  logic int_dropping;
  logic int_in_layer;
  logic [7:0] int_cur_seq;
  logic pb_que_rd_en = 1'b0;
  logic [8:0] pb_que_rd_idx = '0;
  logic [255:0] que_rd_data;

  mpc_intake u_intake (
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
      .int_que_wr_data    (int_que_wr_data),
      .int_open_valid     (int_open_valid),
      .int_open_desc      (int_open_desc),
      .int_est_valid      (int_est_valid),
      .int_est_close      (int_est_close),
      .int_est_desc       (int_est_desc),
      .int_est_channel    (int_est_channel),
      .int_est_amp        (int_est_amp),
      .int_est_dur        (int_est_dur),
      .int_est_length     (int_est_length),
      .int_est_count_xy   (int_est_count_xy),
      .int_est_count_flux (int_est_count_flux),
      .int_est_count_ro   (int_est_count_ro),
      .int_est_keep_xy    (int_est_keep_xy),
      .int_est_keep_flux  (int_est_keep_flux),
      .int_est_keep_ro    (int_est_keep_ro),
      .int_est_prev_length(int_est_prev_length),
      .int_est_seq        (int_est_seq),
      .int_est_tag        (int_est_tag),
      .int_est_shot       (int_est_shot),
      .int_est_discard    (int_est_discard),
      .int_close_valid    (int_close_valid),
      .int_close_desc     (int_close_desc),
      .int_close_base     (int_close_base),
      .int_close_count    (int_close_count),
      .int_close_length   (int_close_length),
      .int_close_discard  (int_close_discard),
      .int_close_mask     (int_close_mask),
      .int_format_evt     (int_format_evt),
      .int_log_valid      (int_log_valid),
      .int_log_shot       (int_log_shot),
      .int_log_tag        (int_log_tag),
      .int_dropping       (int_dropping),
      .int_in_layer       (int_in_layer),
      .int_cur_seq        (int_cur_seq)
  );

  mpc_layer_queue u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .int_que_wr_en  (int_que_wr_en),
      .int_que_wr_idx (int_que_wr_idx),
      .int_que_wr_data(int_que_wr_data),
      .pb_que_rd_en   (pb_que_rd_en),
      .pb_que_rd_idx  (pb_que_rd_idx),
      .que_rd_data    (que_rd_data)
  );

  int failures = 0;
  int cycle = 0;
  string test_name;
  int seed;

  task automatic fail(input string message);
    failures++;
    $error("[%0d] %s", cycle, message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
  end

  // reference model of the intake

  model_state_t m_state;
  logic [7:0] m_seq;
  logic m_has_layer;
  logic [15:0] m_shot;
  logic [2:0] m_desc_next;
  logic [9:0] m_wr;
  logic [2:0] m_desc;
  logic [9:0] m_base;
  logic [15:0] m_tag;
  logic [15:0] m_length;
  int m_count;
  logic [63:0] m_prev_mask;
  logic [15:0] m_prev_length;
  int m_offset[256];
  int m_end[256];
  int m_channel[256];
  logic [63:0] m_store[512];
  reason_t m_reason;
  int m_errors;
  int m_writes;
  int m_closes;
  int m_discards;

  token_t exp_token[$];
  close_t exp_close[$];
  write_t exp_write[$];
  logic [2:0] exp_open[$];
  error_t exp_error[$];

  function automatic logic good_shot(input logic [63:0] d, input logic last);
    return (d[63:62] == KIND_SHOT) && (d[61:16] == '0) && !last;
  endfunction

  function automatic void model_reset();
    m_state = M_IDLE;
    m_seq = '0;
    m_has_layer = 1'b0;
    m_shot = '0;
    m_desc_next = '0;
    m_wr = '0;
    m_count = 0;
    m_prev_mask = '0;
    m_prev_length = '0;
    m_reason = R_NONE;
    m_errors = 0;
    m_writes = 0;
    m_closes = 0;
    m_discards = 0;
    exp_token.delete();
    exp_close.delete();
    exp_write.delete();
    exp_open.delete();
    exp_error.delete();
  endfunction

  function automatic void model_error(input reason_t reason, input logic [15:0] tag);
    error_t e;
    e.shot = m_shot;
    e.tag  = tag;
    exp_error.push_back(e);
    m_reason = reason;
    m_errors++;
  endfunction

  // a shot takes the next sequence number with its first layer
  function automatic void model_open(input logic [63:0] d);
    if (!m_has_layer) m_seq = m_seq + 1'b1;
    m_has_layer = 1'b1;
    exp_open.push_back(m_desc_next);
    m_desc = m_desc_next;
    m_desc_next = m_desc_next + 1'b1;
    m_base = m_wr;
    m_tag = d[31:16];
    m_length = d[15:0];
    m_count = 0;
  endfunction

  function automatic void model_close(input logic discard);
    close_t c;
    token_t t;
    logic [63:0] mask = '0;
    int xy = 0;
    int flux = 0;
    int ro = 0;
    int keep[3] = '{0, 0, 0};
    for (int i = 0; i < m_count; i++) mask[m_channel[i]] = 1'b1;
    for (int ch = 0; ch < 64; ch++) begin
      if (mask[ch]) begin
        if (ch < 32) xy++;
        else if (ch < 56) flux++;
        else ro++;
      end
      if (mask[ch] && m_prev_mask[ch]) keep[(ch<32)?0 : (ch<56)?1 : 2]++;
    end
    c.desc = m_desc;
    c.base = m_base;
    c.count = 9'(m_count);
    c.length = m_length;
    c.discard = discard;
    c.mask = mask;
    c.at = cycle;
    exp_close.push_back(c);
    t = '0;
    t.close = 1'b1;
    t.desc = m_desc;
    t.length = m_length;
    t.count_xy = 7'(xy);
    t.count_flux = 7'(flux);
    t.count_ro = 7'(ro);
    t.keep_xy = 7'(keep[0]);
    t.keep_flux = 7'(keep[1]);
    t.keep_ro = 7'(keep[2]);
    t.prev_length = m_prev_length;
    m_prev_mask = mask;
    m_prev_length = m_length;
    t.seq = m_seq;
    t.tag = m_tag;
    t.shot = m_shot;
    t.discard = discard;
    t.at = cycle;
    exp_token.push_back(t);
    m_closes++;
    if (discard) m_discards++;
  endfunction

  function automatic reason_t pulse_fault(input logic [63:0] d);
    int channel = int'(d[61:56]);
    int dur = int'(d[31:16]);
    int offset = int'(d[15:0]);
    int same = 0;
    if (m_count == 256) return R_TOO_MANY;
    if (m_count > 0 && offset < m_offset[m_count-1]) return R_ORDER;
    for (int i = 0; i < m_count; i++) if (m_offset[i] == offset) same++;
    if (same >= 4) return R_CROWD;
    if (dur == 0) return R_DURATION_ZERO;
    if (offset + dur > int'(m_length)) return R_PAST_END;
    for (int i = m_count - 1; i >= 0; i--) begin
      if (m_channel[i] == channel) begin
        if (offset < m_end[i]) return R_OVERLAP;
        break;
      end
    end
    return R_NONE;
  endfunction

  function automatic void model_write(input logic [63:0] d);
    write_t w;
    token_t t;
    w.idx  = m_wr[8:0];
    w.data = d;
    exp_write.push_back(w);
    m_store[m_wr[8:0]] = d;
    m_wr = m_wr + 1'b1;
    m_offset[m_count] = int'(d[15:0]);
    m_end[m_count] = int'(d[15:0]) + int'(d[31:16]);
    m_channel[m_count] = int'(d[61:56]);
    m_count++;
    t = '0;
    t.desc = m_desc;
    t.channel = d[61:56];
    t.amp = d[47:32];
    t.dur = d[31:16];
    exp_token.push_back(t);
    m_writes++;
  endfunction

  function automatic void model_start_shot(input logic [63:0] d);
    m_has_layer = 1'b0;
    m_shot = d[15:0];
    m_state = M_SHOT;
  endfunction

  function automatic void model_beat(input logic [63:0] d, input logic last);
    logic [1:0] kind = d[63:62];
    reason_t fault;
    case (m_state)
      M_DROP: begin
        if (good_shot(d, last)) model_start_shot(d);
      end
      M_IDLE: begin
        if (good_shot(d, last)) begin
          model_start_shot(d);
        end else begin
          if (kind == KIND_SHOT) model_error(last ? R_SHOT_LAST : R_SHOT_BITS, 16'd0);
          else if (kind == KIND_RESERVED) model_error(R_RESERVED_KIND, 16'd0);
          else model_error(R_NO_SHOT, 16'd0);
          m_state = M_DROP;
        end
      end
      M_SHOT: begin
        if (kind == KIND_SHOT) begin
          if (good_shot(d, last)) begin
            model_start_shot(d);
          end else begin
            model_error(last ? R_SHOT_LAST : R_SHOT_BITS, 16'd0);
            m_state = M_DROP;
          end
        end else if (kind == KIND_LAYER) begin
          model_open(d);
          if (d[61:32] != '0 || d[15:0] == '0) begin
            model_error(d[15:0] == '0 ? R_LENGTH_ZERO : R_LAYER_BITS, d[31:16]);
            model_close(1'b1);
            m_state = M_DROP;
          end else if (last) begin
            model_close(1'b0);
          end else begin
            m_state = M_LAYER;
          end
        end else begin
          model_error(kind == KIND_PULSE ? R_PULSE_OUTSIDE : R_RESERVED_KIND, 16'd0);
          m_state = M_DROP;
        end
      end
      M_LAYER: begin
        if (kind == KIND_PULSE) begin
          fault = pulse_fault(d);
          if (fault == R_NONE) begin
            model_write(d);
            if (last) begin
              model_close(1'b0);
              m_state = M_SHOT;
            end
          end else begin
            model_error(fault, m_tag);
            model_close(1'b1);
            m_state = M_DROP;
          end
        end else if (kind == KIND_LAYER) begin
          model_error(R_HEADER_IN_LAYER, m_tag);
          model_close(1'b1);
          m_state = M_DROP;
        end else if (kind == KIND_SHOT) begin
          model_error(R_SHOT_IN_LAYER, m_tag);
          model_close(1'b1);
          if (good_shot(d, last)) model_start_shot(d);
          else m_state = M_DROP;
        end else begin
          model_error(R_RESERVED_KIND, m_tag);
          model_close(1'b1);
          m_state = M_DROP;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void model_kill();
    if (m_state == M_LAYER) model_close(1'b1);
    m_state = M_DROP;
  endfunction

  // a flush also discards the layers closed by the two beats accepted just before it, which
  // have not reached admission yet
  function automatic void model_flush();
    foreach (exp_close[i]) begin
      if (!exp_close[i].discard && exp_close[i].at >= cycle - 2) begin
        exp_close[i].discard = 1'b1;
        m_discards++;
      end
    end
    foreach (exp_token[i]) begin
      if (exp_token[i].close && exp_token[i].at >= cycle - 2) exp_token[i].discard = 1'b1;
    end
    model_kill();
  endfunction

  // stimulus helpers

  function automatic logic [63:0] pulse(input int channel, input int amp, input int dur,
                                        input int offset, input int wave = 0);
    return {KIND_PULSE, 6'(channel), 8'(wave), 16'(amp), 16'(dur), 16'(offset)};
  endfunction

  function automatic logic [63:0] layer_header(input int tag, input int length);
    return {KIND_LAYER, 30'd0, 16'(tag), 16'(length)};
  endfunction

  function automatic logic [63:0] shot_header(input int id);
    return {KIND_SHOT, 46'd0, 16'(id)};
  endfunction

  beat_t stream[$];
  int gap_max = 0;
  logic driver_busy = 1'b0;
  int accepted = 0;

  task automatic send(input logic [63:0] d, input logic last = 1'b0, input logic flush = 1'b0);
    beat_t b;
    b.data  = d;
    b.last  = last;
    b.flush = flush;
    b.gap   = (gap_max > 0) ? 8'($urandom_range(0, gap_max)) : 8'd0;
    stream.push_back(b);
  endtask

  // stream driver
  logic taken = 1'b0;
  int   gap_left = 0;
  logic flush_armed = 1'b0;

  always @(posedge clk) taken <= s_axis_tvalid && s_axis_tready;

  initial begin
    forever begin
      @(negedge clk);
      reg_flush = 1'b0;
      if (!rst_n) begin
        s_axis_tvalid = 1'b0;
        driver_busy   = 1'b0;
      end else if (!s_axis_tvalid || taken) begin
        s_axis_tvalid = 1'b0;
        s_axis_tlast  = 1'b0;
        s_axis_tdata  = {$urandom, $urandom};
        if (stream.size() == 0) begin
          driver_busy = 1'b0;
        end else if (gap_left > 0) begin
          gap_left--;
        end else begin
          automatic beat_t b = stream.pop_front();
          s_axis_tvalid = 1'b1;
          s_axis_tdata = b.data;
          s_axis_tlast = b.last;
          reg_flush = b.flush;
          driver_busy = 1'b1;
          if (stream.size() > 0) gap_left = int'(stream[0].gap);
        end
      end
    end
  end

  // estimator stand-in
  int last_token_cycle = -100;

  assign est_idle = !int_est_valid && (cycle - last_token_cycle > EST_LATENCY);

  // free-pointer stand-in
  held_t held[$];
  logic hold_free = 1'b0;
  logic freeing = 1'b0;
  int free_delay_max = 8;
  int commit_count = 0;
  int commit_request_cycle = 0;
  int commit_latency = 0;
  int commit_drained = 0;
  int flush_count = 0;
  int abort_count = 0;
  int dut_writes = 0;
  int dut_opens = 0;
  logic [7:0] close_seq = '0;
  logic close_discard = 1'b0;
  logic [36:0] close_keep = '0;
  logic [9:0] dut_wr_ptr = '0;
  logic flush_hit = 1'b0;

  task automatic read_check(input logic [9:0] start, input logic [9:0] base, input int count);
    pb_que_rd_en  = 1'b1;
    pb_que_rd_idx = start[8:0];
    @(negedge clk);
    pb_que_rd_en = 1'b0;
    for (int lane = 0; lane < 4; lane++) begin
      logic [9:0] index = start + 10'(lane);
      if (10'(index - base) < 10'(count)) begin
        if (que_rd_data[lane*64+:64] !== m_store[index[8:0]])
          fail($sformatf(
               "queue read at %0d lane %0d: got %h, expected %h",
               start,
               lane,
               que_rd_data[lane*64+:64],
               m_store[index[8:0]]
               ));
      end
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      pb_free_valid = 1'b0;
      if (rst_n && held.size() > 0 && !hold_free && cycle >= held[0].ready_at) begin
        automatic held_t h = held.pop_front();
        freeing = 1'b1;
        for (int k = 0; k < h.count; k += 4) read_check(h.base + 10'(k), h.base, int'(h.count));
        if (h.count > 0)
          read_check(h.base + 10'($urandom_range(0, int'(h.count) - 1)), h.base, int'(h.count));
        pb_que_rd_ptr = h.base + 10'(h.count);
        pb_free_valid = 1'b1;
        freeing = 1'b0;
      end
    end
  end

  // checks at every clock edge
  always @(posedge clk) begin
    if (!rst_n) begin
      if (s_axis_tready) fail("tready high in reset");
    end else begin
      if (!reg_enable && s_axis_tready) fail("tready high while ENABLE is clear");

      // flush, abort and beats in port order
      if (reg_flush) begin
        model_flush();
        flush_count++;
      end
      if (s_axis_tvalid && s_axis_tready) begin
        accepted++;
        if (reg_est_commit_req && (m_state == M_IDLE || m_state == M_SHOT))
          fail("beat accepted outside a layer while a commit is pending");
        if (int_commit_go) fail("beat accepted in the commit cycle");
        if (reg_flush) flush_hit = 1'b1;
        if (!reg_flush) model_beat(s_axis_tdata, s_axis_tlast);
      end

      if (int_que_wr_en) begin
        if (10'(dut_wr_ptr - pb_que_rd_ptr) >= 10'd512) fail("write into a full store");
        if (exp_write.size() == 0) begin
          fail($sformatf("unexpected write at %0d", int_que_wr_idx));
        end else begin
          automatic write_t w = exp_write.pop_front();
          if (int_que_wr_idx !== w.idx || int_que_wr_data !== w.data)
            fail($sformatf(
                 "write %0d:%h, expected %0d:%h", int_que_wr_idx, int_que_wr_data, w.idx, w.data));
        end
        dut_wr_ptr = dut_wr_ptr + 1'b1;
        dut_writes++;
      end

      if (int_open_valid) begin
        dut_opens++;
        if (exp_open.size() == 0) fail("unexpected open");
        else begin
          automatic logic [2:0] d = exp_open.pop_front();
          if (int_open_desc !== d) fail($sformatf("open %0d, expected %0d", int_open_desc, d));
        end
      end

      if (int_est_valid) begin
        last_token_cycle = cycle;
        if (exp_token.size() == 0) begin
          fail("unexpected token");
        end else begin
          automatic token_t t = exp_token.pop_front();
          if (int_est_close !== t.close) begin
            fail($sformatf("token close flag %0b, expected %0b", int_est_close, t.close));
          end else if (t.close) begin
            close_seq = int_est_seq;
            close_discard = int_est_discard;
            close_keep = {int_est_keep_xy, int_est_keep_flux, int_est_keep_ro, int_est_prev_length};
            if ({int_est_keep_xy, int_est_keep_flux, int_est_keep_ro, int_est_prev_length} !==
                {t.keep_xy, t.keep_flux, t.keep_ro, t.prev_length})
              fail($sformatf(
                   "close token d%0d kept %0d/%0d/%0d after a layer of %0d, expected %0d/%0d/%0d after %0d",
                   int_est_desc,
                   int_est_keep_xy,
                   int_est_keep_flux,
                   int_est_keep_ro,
                   int_est_prev_length,
                   t.keep_xy,
                   t.keep_flux,
                   t.keep_ro,
                   t.prev_length
                   ));
            if ({int_est_desc, int_est_length, int_est_count_xy, int_est_count_flux,
                 int_est_count_ro, int_est_seq, int_est_tag, int_est_shot, int_est_discard} !==
                {t.desc, t.length, t.count_xy, t.count_flux, t.count_ro, t.seq, t.tag,
                 t.shot, t.discard})
              fail($sformatf(
                   "close token d%0d len %0d n %0d/%0d/%0d seq %0d tag %0d shot %0d x%0b, expected d%0d len %0d n %0d/%0d/%0d seq %0d tag %0d shot %0d x%0b",
                   int_est_desc,
                   int_est_length,
                   int_est_count_xy,
                   int_est_count_flux,
                   int_est_count_ro,
                   int_est_seq,
                   int_est_tag,
                   int_est_shot,
                   int_est_discard,
                   t.desc,
                   t.length,
                   t.count_xy,
                   t.count_flux,
                   t.count_ro,
                   t.seq,
                   t.tag,
                   t.shot,
                   t.discard
                   ));
          end else begin
            if ({int_est_desc, int_est_channel, int_est_amp, int_est_dur} !==
                {t.desc, t.channel, t.amp, t.dur})
              fail($sformatf(
                   "pulse token d%0d ch %0d amp %h dur %0d, expected d%0d ch %0d amp %h dur %0d",
                   int_est_desc,
                   int_est_channel,
                   int_est_amp,
                   int_est_dur,
                   t.desc,
                   t.channel,
                   t.amp,
                   t.dur
                   ));
          end
        end
      end

      if (int_close_valid) begin
        if (exp_close.size() == 0) begin
          fail("unexpected close");
        end else begin
          automatic close_t c = exp_close.pop_front();
          held_t h;
          if ({int_close_desc, int_close_base, int_close_count, int_close_length,
               int_close_discard, int_close_mask} !==
              {c.desc, c.base, c.count, c.length, c.discard, c.mask})
            fail($sformatf(
                 "close d%0d base %0d n %0d len %0d x%0b mask %h, expected d%0d base %0d n %0d len %0d x%0b mask %h",
                 int_close_desc,
                 int_close_base,
                 int_close_count,
                 int_close_length,
                 int_close_discard,
                 int_close_mask,
                 c.desc,
                 c.base,
                 c.count,
                 c.length,
                 c.discard,
                 c.mask
                 ));
          if (10'(dut_wr_ptr - (c.base + 10'(c.count))) >= 10'd512)
            fail("close before the last write of its layer");
          h.base = c.base;
          h.count = c.count;
          h.ready_at = cycle + $urandom_range(2, free_delay_max);
          held.push_back(h);
        end
      end

      if (int_format_evt || int_log_valid) begin
        if (!(int_format_evt && int_log_valid)) fail("format event without its log entry");
        if (exp_error.size() == 0) begin
          fail("unexpected format error");
        end else begin
          automatic error_t e = exp_error.pop_front();
          if (int_log_shot !== e.shot || int_log_tag !== e.tag)
            fail($sformatf(
                 "format log shot %0d tag %0d, expected shot %0d tag %0d",
                 int_log_shot,
                 int_log_tag,
                 e.shot,
                 e.tag
                 ));
        end
      end

      if (int_commit_go) begin
        commit_count++;
        commit_latency = cycle - commit_request_cycle;
        if (!reg_est_commit_req) fail("commit without a request");
        if (!est_idle) fail("commit while the estimator is busy");
        if (m_state == M_LAYER) fail("commit inside a layer");
        if (exp_token.size() != 0 || exp_write.size() != 0 || exp_close.size() != 0)
          fail("commit with work still in the intake");
      end

      // once the estimator has drained outside a layer, the copy follows within a few cycles
      if (reg_est_commit_req && !int_commit_go && est_idle && m_state != M_LAYER &&
          exp_token.size() == 0 && exp_write.size() == 0 && exp_close.size() == 0)
        commit_drained++;
      else commit_drained = 0;
      if (commit_drained > COMMIT_DRAIN_MAX) fail("commit held after the estimator drained");
    end
  end

  // the register block clears the request at the end of the copy cycle
  logic commit_seen = 1'b0;

  always @(posedge clk) commit_seen <= int_commit_go;

  always @(negedge clk) if (commit_seen) reg_est_commit_req = 1'b0;

  task automatic request_commit();
    if (!reg_est_commit_req) commit_request_cycle = cycle;
    reg_est_commit_req = 1'b1;
  endtask

  // sequencing helpers

  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_stream();
    int limit = cycle + 200000;
    while ((stream.size() > 0 || driver_busy) && cycle < limit) step();
    if (cycle >= limit) fail("stream did not drain");
  endtask

  task automatic wait_quiet();
    int limit;
    wait_stream();
    limit = cycle + 20000;
    while ((exp_token.size() > 0 || exp_write.size() > 0 || exp_close.size() > 0 ||
            exp_open.size() > 0 || exp_error.size() > 0 || held.size() > 0 || freeing) &&
           cycle < limit)
      step();
    if (cycle >= limit) fail("outputs did not drain");
    step(4);
  endtask

  task automatic check_status(input string where);
    if (int_cur_seq !== m_seq)
      fail($sformatf("%s: seq %0d, expected %0d", where, int_cur_seq, m_seq));
    if (int_dropping !== (m_state == M_DROP))
      fail($sformatf("%s: dropping %0b, model state %s", where, int_dropping, m_state.name()));
    if (int_in_layer !== (m_state == M_LAYER))
      fail($sformatf("%s: in layer %0b, model state %s", where, int_in_layer, m_state.name()));
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    stream.delete();
    held.delete();
    gap_left = 0;
    hold_free = 1'b0;
    reg_enable = 1'b1;
    reg_est_commit_req = 1'b0;
    adm_abort_valid = 1'b0;
    pb_que_rd_ptr = '0;
    dut_wr_ptr = '0;
    dut_writes = 0;
    dut_opens = 0;
    model_reset();
    step(3);
    rst_n = 1'b1;
    step(2);
  endtask

  task automatic abort(input logic [7:0] seq);
    wait_stream();
    step(6);
    adm_abort_valid = 1'b1;
    adm_abort_seq   = seq;
    abort_count++;
    if (m_has_layer && seq == m_seq) model_kill();
    step();
    adm_abort_valid = 1'b0;
    step(4);
  endtask

  // directed cases

  task automatic expect_error(input reason_t reason, input int errors_before, input string what);
    wait_quiet();
    if (m_errors != errors_before + 1 || m_reason != reason)
      fail($sformatf(
           "%s: model saw %0d errors (%s), expected one %s",
           what,
           m_errors - errors_before,
           m_reason.name(),
           reason.name()
           ));
    check_status(what);
  endtask

  task automatic good_layer(input int tag, input int pulses, input int base_channel = 0);
    send(layer_header(tag, 4 * pulses + 8), pulses == 0);
    for (int i = 0; i < pulses; i++)
      send(pulse((base_channel + i) % 64, 1000 + i, 3, 4 * i, i), i == pulses - 1);
  endtask

  task automatic run_format();
    int mark;
    int opens;

    // layer header before the first shot
    mark = m_errors;
    send(layer_header(5, 10));
    send(pulse(1, 1, 1, 0), 1'b1);
    expect_error(R_NO_SHOT, mark, "layer before the first shot");
    if (dut_opens != 0) fail("a header before the first shot took a descriptor");

    // a pulse with no open layer
    send(shot_header(11));
    good_layer(100, 3);
    mark = m_errors;
    send(pulse(2, 5, 1, 0));
    send(pulse(3, 5, 1, 0), 1'b1);
    expect_error(R_PULSE_OUTSIDE, mark, "pulse outside a layer");

    // reserved kind inside a layer
    send(shot_header(12));
    send(layer_header(101, 50));
    send(pulse(4, 7, 2, 0));
    mark = m_errors;
    send({KIND_RESERVED, 62'h5});
    send(pulse(5, 7, 2, 1), 1'b1);
    expect_error(R_RESERVED_KIND, mark, "reserved kind");
    if (!close_discard) fail("reserved kind: layer not closed as discarded");

    // nonzero reserved bits in a layer header and a shot header
    send(shot_header(13));
    mark = m_errors;
    send(layer_header(102, 20) | (64'd1 << 40));
    send(pulse(6, 7, 2, 0), 1'b1);
    expect_error(R_LAYER_BITS, mark, "layer header reserved bits");
    send(shot_header(14));
    good_layer(103, 2);
    mark = m_errors;
    send(shot_header(15) | (64'd1 << 20));
    good_layer(104, 2);
    expect_error(R_SHOT_BITS, mark, "shot header reserved bits");

    // layer length 0
    send(shot_header(16));
    mark = m_errors;
    send(layer_header(105, 0), 1'b1);
    expect_error(R_LENGTH_ZERO, mark, "length 0");

    // 257 pulses
    send(shot_header(17));
    send(layer_header(106, 100));
    mark = m_errors;
    for (int i = 0; i < 257; i++) send(pulse(i % 4, i, 1, i / 4), i == 256);
    expect_error(R_TOO_MANY, mark, "257th pulse");

    // a full layer of 256 pulses is legal
    send(shot_header(18));
    send(layer_header(107, 100));
    mark = m_errors;
    for (int i = 0; i < 256; i++) send(pulse(i % 4, i, 1, i / 4), i == 255);
    wait_quiet();
    if (m_errors != mark) fail("256-pulse layer flagged");

    // decreasing offset
    send(layer_header(108, 40));
    send(pulse(1, 1, 1, 5));
    mark = m_errors;
    send(pulse(2, 1, 1, 3), 1'b1);
    expect_error(R_ORDER, mark, "decreasing offset");

    // five pulses on one offset after four legal ones
    send(shot_header(19));
    send(layer_header(109, 40));
    for (int i = 0; i < 4; i++) send(pulse(10 + i, 1, 1, 2));
    mark = m_errors;
    send(pulse(20, 1, 1, 2), 1'b1);
    expect_error(R_CROWD, mark, "five pulses on one offset");

    // duration 0
    send(shot_header(20));
    send(layer_header(110, 40));
    mark = m_errors;
    send(pulse(1, 1, 0, 2), 1'b1);
    expect_error(R_DURATION_ZERO, mark, "duration 0");

    // a pulse ending exactly at the layer end, then one past it
    send(shot_header(21));
    send(layer_header(111, 10));
    send(pulse(1, 1, 3, 7));
    mark = m_errors;
    send(pulse(2, 1, 3, 8), 1'b1);
    expect_error(R_PAST_END, mark, "pulse past the layer end");

    // same-channel overlap, back to back
    send(shot_header(22));
    send(layer_header(112, 40));
    send(pulse(7, 1, 5, 0));
    send(pulse(7, 1, 2, 5));
    mark = m_errors;
    send(pulse(7, 1, 2, 6), 1'b1);
    expect_error(R_OVERLAP, mark, "same-channel overlap back to back");

    // same-channel overlap through the channel history
    send(shot_header(23));
    send(layer_header(113, 40));
    send(pulse(9, 1, 5, 0));
    send(pulse(8, 1, 1, 1));
    send(pulse(40, 1, 1, 2));
    mark = m_errors;
    send(pulse(9, 1, 1, 4), 1'b1);
    expect_error(R_OVERLAP, mark, "same-channel overlap");

    // channel history is per layer
    send(shot_header(24));
    send(layer_header(114, 40));
    send(pulse(9, 1, 30, 0), 1'b1);
    send(layer_header(115, 40));
    mark = m_errors;
    send(pulse(9, 1, 1, 0), 1'b1);
    wait_quiet();
    if (m_errors != mark) fail("channel history kept across layers");

    // header inside a layer
    send(layer_header(116, 40));
    send(pulse(1, 1, 1, 0));
    mark = m_errors;
    send(layer_header(117, 40));
    send(pulse(2, 1, 1, 0), 1'b1);
    expect_error(R_HEADER_IN_LAYER, mark, "header inside a layer");

    // shot header inside a layer still starts the next shot
    send(shot_header(25));
    send(layer_header(118, 40));
    send(pulse(1, 1, 1, 0));
    mark = m_errors;
    send(shot_header(26));
    good_layer(119, 3);
    expect_error(R_SHOT_IN_LAYER, mark, "shot header inside a layer");

    // shot header with tlast
    mark = m_errors;
    send(shot_header(27), 1'b1);
    good_layer(120, 2);
    expect_error(R_SHOT_LAST, mark, "shot header with tlast");

    // errors while dropping are not counted
    mark = m_errors;
    send({KIND_RESERVED, 62'h0});
    send(layer_header(121, 0), 1'b1);
    send(shot_header(28));
    good_layer(122, 5, 30);
    wait_quiet();
    if (m_errors != mark) fail("error counted while dropping");

    // malformed shot headers inside a layer close it and start no shot
    send(shot_header(29));
    send(layer_header(123, 40));
    send(pulse(1, 1, 1, 0));
    wait_quiet();
    opens = dut_opens;
    mark  = m_errors;
    send(shot_header(30) | (64'd1 << 33));
    send(layer_header(124, 10), 1'b1);
    expect_error(R_SHOT_IN_LAYER, mark, "shot header with reserved bits inside a layer");
    if (!close_discard || !int_dropping || dut_opens != opens)
      fail("shot header with reserved bits inside a layer");
    send(shot_header(31));
    send(layer_header(125, 40));
    send(pulse(2, 1, 1, 0));
    wait_quiet();
    opens = dut_opens;
    mark  = m_errors;
    send(shot_header(32), 1'b1);
    send(layer_header(126, 10), 1'b1);
    expect_error(R_SHOT_IN_LAYER, mark, "shot header with tlast inside a layer");
    if (!close_discard || !int_dropping || dut_opens != opens)
      fail("shot header with tlast inside a layer");

    // malformed shot headers while dropping are dropped and do not end the drop
    mark  = m_errors;
    opens = dut_opens;
    send(shot_header(33) | (64'd1 << 61));
    send(layer_header(127, 10), 1'b1);
    send(shot_header(34), 1'b1);
    send(layer_header(128, 10), 1'b1);
    wait_quiet();
    if (m_errors != mark || !int_dropping || dut_opens != opens)
      fail("malformed shot header ended a drop");
    check_status("malformed shot header while dropping");

    // only a header inside a shot, outside a layer and outside a drop takes a descriptor
    opens = dut_opens;
    send(shot_header(35));
    send(layer_header(130, 0), 1'b1);
    send(layer_header(131, 10), 1'b1);
    send(shot_header(36));
    send(layer_header(132, 20) | (64'd1 << 50));
    send(shot_header(37));
    send(layer_header(133, 20));
    send(layer_header(134, 20), 1'b1);
    send(shot_header(38));
    good_layer(135, 2);
    wait_quiet();
    if (dut_opens - opens != 4)
      fail($sformatf("descriptor takers: %0d opens, expected 4", dut_opens - opens));
    check_status("format end");
  endtask

  // channels shared with the previous layer, counted per class, and its length
  task automatic keep_layer(input int tag, input int length, input int channels[$]);
    send(layer_header(tag, length), channels.size() == 0);
    foreach (channels[i]) send(pulse(channels[i], 100 + i, 1, i), i == channels.size() - 1);
  endtask

  task automatic expect_keep(input string what, input int xy, input int flux, input int ro,
                             input int prev_length);
    wait_quiet();
    if (close_keep !== {7'(xy), 7'(flux), 7'(ro), 16'(prev_length)})
      fail($sformatf(
           "%s: kept %0d/%0d/%0d after a layer of %0d, expected %0d/%0d/%0d after %0d",
           what,
           close_keep[36:30],
           close_keep[29:23],
           close_keep[22:16],
           close_keep[15:0],
           xy,
           flux,
           ro,
           prev_length
           ));
  endtask

  task automatic run_keep();
    send(shot_header(90));
    keep_layer(600, 30, '{0, 1, 33, 57});
    expect_keep("first layer after reset", 0, 0, 0, 0);
    keep_layer(601, 24, '{0, 1, 33, 57, 0});
    expect_keep("all shared", 2, 1, 1, 30);
    keep_layer(602, 40, '{2, 3, 40});
    expect_keep("none shared", 0, 0, 0, 24);
    keep_layer(603, 23, '{0, 2, 33, 40, 57, 58, 3});
    expect_keep("mixed classes", 2, 1, 0, 40);
    keep_layer(604, 100, '{2, 40, 58, 10});
    expect_keep("behind a layer of 23 cycles", 1, 1, 1, 23);

    // a layer closed by a format error keeps the pulses it wrote
    send(layer_header(605, 50));
    send(pulse(5, 1, 1, 0));
    send(pulse(34, 1, 1, 1));
    send(pulse(60, 1, 1, 2));
    send(pulse(6, 1, 0, 3), 1'b1);
    wait_quiet();
    if (!close_discard) fail("duration 0 did not discard the layer");
    send(shot_header(91));
    keep_layer(606, 20, '{5, 34, 60, 6});
    expect_keep("behind a discarded layer", 1, 1, 1, 50);

    // a shot header closes the layer, and the next layer's first pulse follows two cycles later
    send(layer_header(607, 60));
    send(pulse(7, 1, 1, 0));
    send(pulse(35, 1, 1, 1));
    send(shot_header(92));
    keep_layer(608, 30, '{7, 35, 8});
    expect_keep("first pulse right behind the close", 1, 1, 0, 60);

    // a flush in mid-layer
    send(layer_header(609, 70));
    send(pulse(9, 1, 1, 0));
    send(pulse(41, 1, 1, 1));
    send(pulse(10, 1, 1, 2), 1'b0, 1'b1);
    wait_quiet();
    send(shot_header(93));
    keep_layer(610, 30, '{9, 41, 61, 10});
    expect_keep("behind a flushed layer", 1, 1, 0, 70);

    // a header of length 0 and an empty layer
    send(layer_header(611, 0), 1'b1);
    wait_quiet();
    send(shot_header(94));
    keep_layer(612, 30, '{9});
    expect_keep("behind a header of length 0", 0, 0, 0, 0);
    keep_layer(613, 77, '{});
    expect_keep("empty layer", 0, 0, 0, 30);
    keep_layer(614, 30, '{9, 11});
    expect_keep("behind an empty layer", 0, 0, 0, 77);

    // a reset forgets the previous layer
    reset_all();
    send(shot_header(95));
    keep_layer(615, 30, '{9, 11});
    expect_keep("first layer after a reset", 0, 0, 0, 0);
    keep_layer(616, 30, '{11, 9});
    expect_keep("same channels in another order", 2, 0, 0, 30);
    check_status("keep end");
  endtask

  task automatic run_control();
    int mark;

    // abort with the current seq in mid-layer
    send(shot_header(40));
    good_layer(200, 4);
    send(layer_header(201, 64));
    for (int i = 0; i < 5; i++) send(pulse(i, 3, 2, i));
    wait_quiet();
    mark = m_discards;
    abort(m_seq);
    send(pulse(6, 3, 2, 7), 1'b1);
    send(layer_header(202, 10), 1'b1);
    wait_quiet();
    if (m_discards != mark + 1 || !int_dropping) fail("abort with the current seq");
    check_status("abort current");

    // abort with another seq is ignored
    send(shot_header(41));
    send(layer_header(203, 64));
    send(pulse(1, 3, 2, 0));
    wait_quiet();
    mark = m_discards;
    abort(m_seq - 1'b1);
    send(pulse(2, 3, 2, 1), 1'b1);
    wait_quiet();
    if (m_discards != mark || m_state != M_SHOT) fail("abort with another seq");
    check_status("abort other");

    // abort outside a layer
    abort(m_seq);
    good_layer(204, 2);
    wait_quiet();
    check_status("abort outside a layer");

    // flush in mid-layer
    send(shot_header(42));
    send(layer_header(205, 64));
    for (int i = 0; i < 6; i++) send(pulse(i, 3, 2, i));
    send(pulse(6, 3, 2, 6), 1'b0, 1'b1);
    send(pulse(7, 3, 2, 7), 1'b1);
    flush_hit = 1'b0;
    wait_quiet();
    if (!flush_hit) fail("flush did not meet a beat");
    check_status("flush mid-layer");

    // a shot header in the flush cycle is flushed too
    send(shot_header(43), 1'b0, 1'b1);
    good_layer(206, 2);
    flush_hit = 1'b0;
    wait_quiet();
    if (!flush_hit || m_state != M_DROP) fail("shot header in the flush cycle");
    check_status("flush on a shot header");
    send(shot_header(44));
    good_layer(207, 2);
    wait_quiet();

    // a flush in the cycle after a layer closes discards it, three cycles after it does not
    send(shot_header(46));
    send(layer_header(212, 6), 1'b1);
    send(shot_header(47), 1'b0, 1'b1);
    wait_quiet();
    if (!close_discard) fail("layer closed just before a flush was kept");
    send(layer_header(213, 6), 1'b1);
    send(shot_header(50));
    send(shot_header(48), 1'b0, 1'b1);
    wait_quiet();
    if (close_discard) fail("layer closed three cycles before a flush was discarded");
    check_status("flush after a close");
    send(shot_header(49));
    good_layer(214, 2);
    wait_quiet();

    // ENABLE low in mid-layer
    send(layer_header(208, 64));
    for (int i = 0; i < 10; i++) send(pulse(i, 3, 2, i), i == 9);
    step(3);
    reg_enable = 1'b0;
    mark = accepted;
    step(20);
    if (accepted != mark) fail("beats accepted while ENABLE is clear");
    reg_enable = 1'b1;
    wait_quiet();
    check_status("enable");

    // commit requested in mid-layer waits for the layer end
    send(layer_header(209, 200));
    for (int i = 0; i < 20; i++) send(pulse(i, 3, 2, 2 * i));
    wait_stream();
    request_commit();
    mark = commit_count;
    for (int i = 20; i < 30; i++) send(pulse(i, 3, 2, 2 * i), i == 29);
    good_layer(210, 4);
    wait_quiet();
    if (commit_count != mark + 1 || reg_est_commit_req) fail("commit after a layer");

    // commit while idle
    step(30);
    request_commit();
    step(40);
    if (commit_count != mark + 2 || reg_est_commit_req) fail("commit while idle");
    if (commit_latency > COMMIT_IDLE_MAX)
      fail($sformatf("commit while idle took %0d cycles", commit_latency));

    // commit right behind the last beat of a layer
    send(layer_header(212, 40));
    for (int i = 0; i < 8; i++) send(pulse(i, 3, 2, 4 * i), i == 7);
    while (!(s_axis_tvalid && s_axis_tready && s_axis_tlast)) step();
    request_commit();
    step(40);
    if (commit_count != mark + 3 || reg_est_commit_req) fail("commit behind a layer");
    if (commit_latency > COMMIT_IDLE_MAX)
      fail($sformatf("commit behind a layer took %0d cycles", commit_latency));
    wait_quiet();

    // commit while dropping
    send({KIND_RESERVED, 62'h0});
    wait_quiet();
    request_commit();
    send(pulse(1, 1, 1, 0));
    send(shot_header(45));
    good_layer(211, 3);
    wait_quiet();
    if (commit_count != mark + 4 || reg_est_commit_req) fail("commit while dropping");

    // A format error closes the layer with no token ahead of the close, so the estimator is
    // already idle while the close is still in the intake. The copy must wait for it.
    send(layer_header(214, 64));
    for (int i = 0; i < 4; i++) send(pulse(i, 3, 2, i));
    wait_quiet();
    step(EST_LATENCY + 4);
    request_commit();
    send(pulse(5, 3, 0, 6));
    wait_quiet();
    step(40);
    if (commit_count != mark + 5 || reg_est_commit_req) fail("commit behind a format error");
    send(shot_header(47));
    good_layer(215, 2);
    wait_quiet();
    check_status("control end");
  endtask

  task automatic run_sequence();
    logic [7:0] first_seq;
    logic [7:0] second_seq;
    logic [7:0] third_seq;
    int mark;

    // a shot with a layer, then 300 shots without one
    send(shot_header(70));
    good_layer(400, 3);
    wait_quiet();
    first_seq = close_seq;
    for (int i = 0; i < 300; i++) send(shot_header(1000 + i));
    wait_quiet();
    if (int_cur_seq !== first_seq) fail("shots without a layer took a sequence number");

    // an abort of the first shot leaves the open layer of the next one alone
    send(shot_header(71));
    send(layer_header(401, 64));
    for (int i = 0; i < 4; i++) send(pulse(i, 5, 2, i));
    wait_quiet();
    mark = m_discards;
    abort(first_seq);
    send(pulse(4, 5, 2, 8), 1'b1);
    wait_quiet();
    second_seq = close_seq;
    if (close_discard || m_discards != mark || int_dropping)
      fail("abort of an earlier shot closed the open layer");
    if (second_seq !== first_seq + 8'd1)
      fail($sformatf("shot numbers %0d and %0d do not differ by 1", first_seq, second_seq));
    check_status("abort of an earlier shot");

    // a shot without a layer yet does not match the number it still holds
    send(shot_header(72));
    wait_quiet();
    abort(second_seq);
    if (int_dropping) fail("abort matched a shot without a layer");
    good_layer(402, 2);
    wait_quiet();
    third_seq = close_seq;
    if (close_discard || third_seq !== second_seq + 8'd1)
      fail($sformatf("shot after an abort: seq %0d discard %0b", third_seq, close_discard));

    // 255 shots without a layer, where a number per shot header would wrap onto third_seq
    for (int i = 0; i < 255; i++) send(shot_header(2000 + i));
    send(shot_header(73));
    send(layer_header(403, 64));
    for (int i = 0; i < 3; i++) send(pulse(i, 5, 2, i));
    wait_quiet();
    mark = m_discards;
    abort(third_seq);
    if (int_dropping || m_discards != mark) fail("abort after a wrap closed the open layer");
    check_status("abort after a wrap");

    // the current number still aborts the open layer
    abort(third_seq + 8'd1);
    if (!int_dropping || m_discards != mark + 1) fail("abort of the current shot was ignored");
    wait_quiet();
    if (!close_discard || close_seq !== third_seq + 8'd1)
      fail($sformatf("aborted layer: seq %0d discard %0b", close_seq, close_discard));
    check_status("sequence end");
  endtask

  task automatic run_drop_full();
    int mark;
    int first;
    int opens;

    // dropped pulses against a full store, one per cycle
    hold_free = 1'b1;
    mark = accepted + 1 + 2 * 257 + 1 + 1;
    send(shot_header(80));
    for (int layer = 0; layer < 2; layer++) begin
      send(layer_header(500 + layer, 100));
      for (int i = 0; i < 256; i++) send(pulse(i % 4, i, 1, i / 4), i == 255);
    end
    send(layer_header(502, 100));
    send({KIND_RESERVED, 62'h0});
    for (int i = 0; i < 24; i++) send(pulse(i, i, 1, i), i == 23);

    // mark is the reserved beat, and the first dropped pulse waits for the drop state, so the
    // timing starts at the second
    while (accepted < mark + 2 && cycle < WATCHDOG_CYCLES) step();
    first = cycle;
    while (accepted < mark + 24 && cycle < WATCHDOG_CYCLES) step();
    if (dut_writes != 512) fail($sformatf("drop rate: %0d writes, expected 512", dut_writes));
    if (cycle - first != 22)
      fail($sformatf("drop rate: 23 dropped pulses took %0d cycles", cycle - first + 1));
    hold_free = 1'b0;
    wait_quiet();
    check_status("drop rate");

    // a shot header right behind dropped beats, with no descriptor free
    hold_free = 1'b1;
    send(shot_header(81));
    for (int i = 0; i < 8; i++) send(layer_header(510 + i, 5), 1'b1);
    wait_stream();
    step(10);
    opens = dut_opens;
    send({KIND_RESERVED, 62'h0});
    send(pulse(1, 1, 1, 0));
    send(pulse(2, 1, 1, 1));
    send(shot_header(82));
    send(layer_header(518, 5), 1'b1);
    step(60);
    if (m_shot != 16'd82) fail("shot in flight: shot header was held back");
    if (!s_axis_tvalid || s_axis_tready || dut_opens != opens)
      fail("shot in flight: a header was taken with no descriptor free");
    hold_free = 1'b0;
    wait_quiet();
    if (dut_opens != opens + 1) fail("shot in flight: the header was not opened once freed");
    check_status("shot in flight");
  endtask

  task automatic run_backpressure();
    int writes;
    int start;

    // full store
    hold_free = 1'b1;
    send(shot_header(60));
    for (int layer = 0; layer < 2; layer++) begin
      send(layer_header(300 + layer, 100));
      for (int i = 0; i < 256; i++) send(pulse(i % 4, i, 1, i / 4), i == 255);
    end
    send(layer_header(302, 100));
    for (int i = 0; i < 6; i++) send(pulse(8 + i, i, 1, i), i == 5);
    step(700);
    writes = dut_writes;
    step(60);
    if (dut_writes != 512 || writes != 512)
      fail($sformatf("full store: %0d writes, expected 512", dut_writes));
    if (!s_axis_tvalid || s_axis_tready) fail("full store: a pulse was not held back");
    hold_free = 1'b0;
    wait_quiet();
    check_status("full store");

    // dropped beats need no room
    hold_free = 1'b1;
    send(shot_header(61));
    for (int layer = 0; layer < 2; layer++) begin
      send(layer_header(303 + layer, 100));
      for (int i = 0; i < 256; i++) send(pulse(i % 4, i, 1, i / 4), i == 255);
    end
    send(layer_header(305, 100));
    send({KIND_RESERVED, 62'h0});
    for (int i = 0; i < 20; i++) send(pulse(i, i, 1, i), i == 19);
    send(layer_header(306, 10), 1'b1);
    step(700);
    if (stream.size() != 0 || driver_busy) fail("full store: dropped beats were held back");
    hold_free = 1'b0;
    wait_quiet();
    check_status("full store while dropping");

    // descriptor exhaustion, with a shot header passing meanwhile
    hold_free = 1'b1;
    send(shot_header(62));
    for (int i = 0; i < 8; i++) send(layer_header(310 + i, 5), 1'b1);
    send(shot_header(63));
    send(layer_header(318, 5), 1'b1);
    step(60);
    if (exp_open.size() != 0 || held.size() != 8) fail("descriptors: eight layers not opened");
    if (m_shot != 16'd63 || int_cur_seq != m_seq) fail("descriptors: shot header was held back");
    if (!s_axis_tvalid || s_axis_tready) fail("descriptors: ninth header was not held back");
    hold_free = 1'b0;
    wait_quiet();
    check_status("descriptors");

    // sustained rate
    start  = cycle;
    writes = accepted;
    send(shot_header(64));
    for (int layer = 0; layer < 4; layer++) good_layer(320 + layer, 40, layer);
    wait_stream();
    if (cycle - start > (accepted - writes) + 4 + 6)
      fail($sformatf("rate: %0d beats took %0d cycles", accepted - writes, cycle - start));
    wait_quiet();
  endtask

  // random streams

  task automatic random_layer(input int tag);
    int length = $urandom_range(1, 300);
    int pulses = ($urandom_range(0, 15) == 0) ? $urandom_range(200, 260) : $urandom_range(0, 24);
    int offset = 0;
    int run = 0;
    int busy_until[64];
    foreach (busy_until[c]) busy_until[c] = 0;
    if ($urandom_range(0, 40) == 0) begin
      send(layer_header(tag, $urandom_range(0, 3) == 0 ? 0 : length) | ($urandom_range(0, 1
           ) != 0 ? (64'd1 << $urandom_range(32, 61)) : 64'd0), pulses == 0);
    end else begin
      send(layer_header(tag, length), pulses == 0);
    end
    for (int i = 0; i < pulses; i++) begin
      logic [63:0] d;
      int channel = $urandom_range(0, 63);
      int dur;
      if ($urandom_range(0, 2) == 0 || run == 4) begin
        offset = offset + $urandom_range(1, 3);
        run = 0;
      end
      if (offset >= length) offset = length - 1;
      for (int tries = 0; tries < 64 && busy_until[channel] > offset; tries++)
      channel = (channel + 1) % 64;
      dur = $urandom_range(1, 8);
      if (offset + dur > length) dur = length - offset;
      d = pulse(channel, $urandom, dur, offset, $urandom_range(0, 255));
      if ($urandom_range(0, 300) == 0) begin
        case ($urandom_range(
            0, 5
        ))
          0: d[31:16] = 16'd0;
          1: d[15:0] = 16'(length);
          2: d[63:62] = KIND_RESERVED;
          3: d = layer_header(tag + 1, 9);
          4: d = shot_header($urandom_range(0, 9999));
          default: d[15:0] = (offset > 0) ? 16'(offset - 1) : 16'(offset);
        endcase
      end
      busy_until[channel] = offset + dur;
      run++;
      send(d, i == pulses - 1);
    end
  endtask

  task automatic run_random();
    int shots = $urandom_range(150, 200);
    int tag = 1000;
    fork
      begin : disturb
        forever begin
          step($urandom_range(1, 40));
          case ($urandom_range(
              0, 30
          ))
            0: request_commit();
            1: begin
              reg_enable = 1'b0;
              step($urandom_range(1, 12));
              reg_enable = 1'b1;
            end
            2: hold_free = ~hold_free;
            3: if (stream.size() > 0 && $urandom_range(0, 3) == 0) stream[0].flush = 1'b1;
            default: ;
          endcase
          if (hold_free && $urandom_range(0, 3) == 0) hold_free = 1'b0;
        end
      end
      begin : generate_stream
        for (int shot = 0; shot < shots; shot++) begin
          gap_max = $urandom_range(0, 3) == 0 ? $urandom_range(1, 6) : 0;
          free_delay_max = $urandom_range(2, 60);
          if ($urandom_range(0, 12) == 0) send(shot_header(shot) | 64'h1_0000);
          else send(shot_header(shot), $urandom_range(0, 30) == 0);
          for (int layer = $urandom_range(1, 6); layer > 0; layer--) begin
            random_layer(tag);
            tag = tag + 2;
          end
          if ($urandom_range(0, 20) == 0) send(pulse(1, 1, 1, 0));
          if ($urandom_range(0, 8) == 0) begin
            wait_stream();
            abort($urandom_range(0, 3) == 0 ? m_seq + 8'd3 : m_seq);
          end
          while (stream.size() > 600) step(10);
        end
        wait_stream();
      end
    join_any
    disable fork;
    hold_free = 1'b0;
    reg_enable = 1'b1;
    gap_max = 0;
    wait_quiet();
    step(100);
    if (reg_est_commit_req) fail("random: commit never carried out");
    check_status("random end");
    $display("random: %0d beats, %0d writes, %0d closes (%0d discarded), %0d format errors",
             accepted, m_writes, m_closes, m_discards, m_errors);
    $display("random: %0d commits, %0d flushes, %0d aborts", commit_count, flush_count,
             abort_count);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    model_reset();
    reset_all();
    case (test_name)
      "format": run_format();
      "control": run_control();
      "backpressure": run_backpressure();
      "drop_full": run_drop_full();
      "keep": run_keep();
      "sequence": run_sequence();
      "random": run_random();
      "directed": begin
        run_format();
        reset_all();
        run_control();
        reset_all();
        run_backpressure();
        reset_all();
        run_sequence();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_quiet();
    if (exp_token.size() != 0 || exp_write.size() != 0 || exp_close.size() != 0 ||
        exp_open.size() != 0 || exp_error.size() != 0)
      fail("expected events never came");
    $display("%s: %0d cycles, %0d beats, %0d failures", test_name, cycle, accepted, failures);
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
