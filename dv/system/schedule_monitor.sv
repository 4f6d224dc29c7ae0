`timescale 1ns / 1ps

module schedule_monitor (
    input logic        clk,
    input logic        in_reset,
    input logic [63:0] cycle,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [63:0] s_axis_tdata,
    input logic        s_axis_tlast,
    input logic        est_rec_valid,
    input logic [ 2:0] est_rec_desc,
    input logic [15:0] est_rec_tag,
    input logic [ 7:0] adm_admit,
    input logic        pb_start_valid,
    input logic [ 2:0] pb_start_desc,
    input logic        pb_end_valid,
    input logic [ 2:0] pb_end_desc,
    input logic [ 3:0] gen_issue_valid,
    input logic [23:0] gen_issue_channel,
    input logic [31:0] gen_issue_wave,
    input logic [63:0] gen_issue_amp,
    input logic [63:0] gen_issue_dur
);

  import system_pkg::layer_record;

  // every layer header accepted since reset, in stream order
  layer_record       layers             [$];
  layer_record       started            [$];
  layer_record       arriving           [$];
  layer_record       live               [$];
  layer_record       playing;
  layer_record       open_layer;

  int                current_shot = 0;
  int                errors = 0;
  longint            pulses_checked = 0;
  longint            layers_ended = 0;
  logic        [7:0] admit_prev = '0;

  // set by a test from the moment it trips Monywa-PCC until the recovery is over, so that
  // the running layer may be cut short from the cycle of the trip on
  bit                trip_window = 1'b0;
  longint            trip_from = -1;

  function automatic void fail(input string text);
    errors++;
    $error("schedule_monitor: cycle %0d: %s", cycle, text);
  endfunction

  function automatic void clear();
    layers.delete();
    started.delete();
    arriving.delete();
    live.delete();
    playing = null;
    open_layer = null;
    current_shot = 0;
  endfunction

  // the started layer that covers a cycle, null when none does
  function automatic layer_record layer_at(input longint at);
    for (int n = started.size() - 1; n >= 0; n--) begin
      if (started[n].start <= at) begin
        if (at < started[n].start + longint'(started[n].length)) return started[n];
        return null;
      end
    end
    return null;
  endfunction

  function automatic void accept_beat();
    logic [1:0] kind;
    kind = s_axis_tdata[63:62];
    case (kind)
      2'd2: begin
        if (open_layer != null) open_layer.cancelled = 1'b1;
        open_layer   = null;
        current_shot = int'(s_axis_tdata[15:0]);
      end
      2'd1: begin
        layer_record item;
        if (open_layer != null) open_layer.cancelled = 1'b1;
        item = new(
            layers.size(),
            current_shot,
            int'(s_axis_tdata[31:16]),
            int'(s_axis_tdata[15:0]),
            longint'(cycle)
        );
        layers.push_back(item);
        arriving.push_back(item);
        open_layer = s_axis_tlast ? null : item;
      end
      2'd0: begin
        if (open_layer != null) open_layer.pulses.push_back(s_axis_tdata);
        if (s_axis_tlast) open_layer = null;
      end
      default: begin
        if (open_layer != null) open_layer.cancelled = 1'b1;
        open_layer = null;
      end
    endcase
  endfunction

  // records come in stream order, and headers that took no descriptor are passed over
  function automatic void take_record();
    int desc;
    int found;
    desc = int'(est_rec_desc);
    for (int n = 0; n < live.size(); n++) begin
      if (live[n].desc == desc) begin
        if (live[n].start < 0) live[n].discarded = 1'b1;
        else if (live[n].finish < 0 && !live[n].stopped)
          fail($sformatf("descriptor %0d reused while layer %0d plays", desc, live[n].index));
        live.delete(n);
        n--;
      end
    end
    found = -1;
    foreach (arriving[n]) if (found < 0 && arriving[n].tag == int'(est_rec_tag)) found = n;
    if (found < 0) begin
      fail($sformatf("record of tag 0x%04h on descriptor %0d matches no header", est_rec_tag, desc
           ));
      return;
    end
    repeat (found) void'(arriving.pop_front());
    arriving[0].desc = desc;
    arriving[0].record_cycle = longint'(cycle);
    live.push_back(arriving.pop_front());
  endfunction

  function automatic void start_layer();
    layer_record item;
    item = null;
    foreach (live[n])
    if (item == null && live[n].desc == int'(pb_start_desc) && live[n].start < 0) item = live[n];
    if (item == null) begin
      fail($sformatf("layer starts on descriptor %0d with no layer waiting there", pb_start_desc));
      return;
    end
    if (playing != null && !playing.stopped && !trip_window)
      fail($sformatf("layer %0d starts while layer %0d plays", item.index, playing.index));
    if (started.size() != 0 && !trip_window &&
        longint'(cycle) < started[$].start + longint'(started[$].length))
      fail($sformatf(
           "layer %0d starts %0d cycles after layer %0d of length %0d",
           item.index,
           longint'(cycle) - started[$].start,
           started[$].index,
           started[$].length
           ));
    if (item.cancelled)
      fail($sformatf("layer %0d plays although the stream cancelled it", item.index));
    item.start = longint'(cycle);
    playing = item;
    started.push_back(item);
  endfunction

  // every pulse leaves in cycle T + offset, pulses of one offset on lanes 0 upward
  function automatic void check_issues();
    logic [63:0] expected[$];
    int valid_count;
    if (playing != null && !playing.stopped) begin
      while (playing.next_pulse < playing.pulses.size() && playing.pulse_cycle(
          playing.next_pulse
      ) < longint'(cycle)) begin
        if (trip_window && playing.pulse_cycle(playing.next_pulse) >= trip_from) begin
          playing.stopped = 1'b1;
          break;
        end
        fail($sformatf(
             "layer %0d (tag 0x%04h) pulse %0d due in cycle %0d never issued",
             playing.index,
             playing.tag,
             playing.next_pulse,
             playing.pulse_cycle(
                 playing.next_pulse
             )
             ));
        playing.next_pulse++;
      end
      while (!playing.stopped && playing.next_pulse < playing.pulses.size() && playing.pulse_cycle(
          playing.next_pulse
      ) == longint'(cycle)) begin
        expected.push_back(playing.pulses[playing.next_pulse]);
        playing.next_pulse++;
      end
    end
    valid_count = 0;
    for (int lane = 0; lane < 4; lane++) begin
      logic [63:0] seen;
      if (gen_issue_valid[lane] !== 1'b1) continue;
      valid_count++;
      seen = {
        2'd0,
        gen_issue_channel[6*lane+:6],
        gen_issue_wave[8*lane+:8],
        gen_issue_amp[16*lane+:16],
        gen_issue_dur[16*lane+:16],
        16'd0
      };
      if (lane >= expected.size()) begin
        fail($sformatf(
             "lane %0d issues channel %0d with no pulse due", lane, gen_issue_channel[6*lane+:6]));
      end else if ({expected[lane][63:16], 16'd0} !== seen) begin
        fail($sformatf(
             "lane %0d issues 0x%016h, layer %0d expects 0x%016h",
             lane,
             seen,
             playing.index,
             expected[lane]
             ));
      end else begin
        pulses_checked++;
      end
    end
    if (valid_count < expected.size()) begin
      if (trip_window && longint'(cycle) >= trip_from) playing.stopped = 1'b1;
      else
        fail($sformatf(
             "layer %0d: %0d pulses due, %0d issued", playing.index, expected.size(), valid_count));
    end
  endfunction

  function automatic void end_layer();
    if (playing == null || playing.desc != int'(pb_end_desc)) begin
      if (!trip_window)
        fail($sformatf("layer end on descriptor %0d with no layer playing there", pb_end_desc));
      return;
    end
    playing.finish = longint'(cycle);
    if (trip_window && playing.next_pulse < playing.pulses.size()) playing.stopped = 1'b1;
    if (!playing.stopped && !trip_window) begin
      if (playing.finish != playing.start + longint'(playing.length) - 1)
        fail($sformatf(
             "layer %0d of length %0d ends %0d cycles after its start",
             playing.index,
             playing.length,
             playing.finish - playing.start
             ));
      if (playing.next_pulse != playing.pulses.size())
        fail($sformatf(
             "layer %0d ends with %0d of %0d pulses issued",
             playing.index,
             playing.next_pulse,
             playing.pulses.size()
             ));
    end
    layers_ended++;
    playing = null;
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      clear();
      admit_prev = '0;
    end else begin
      if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) accept_beat();
      if (est_rec_valid === 1'b1) take_record();
      for (int d = 0; d < 8; d++) begin
        if (adm_admit[d] === 1'b1 && !admit_prev[d]) begin
          foreach (live[n])
          if (live[n].desc == d && live[n].start < 0 && live[n].admit_cycle < 0)
            live[n].admit_cycle = longint'(cycle);
        end
      end
      admit_prev = adm_admit;
      if (pb_start_valid === 1'b1) start_layer();
      check_issues();
      if (pb_end_valid === 1'b1) end_layer();
    end
  end

endmodule
