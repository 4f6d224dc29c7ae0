module charge_monitor (
    input logic         clk,
    input logic         in_reset,
    input logic [ 63:0] cycle,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic         pready,
    input logic         pslverr,
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [  3:0] pstrb,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [ 63:0] s_axis_tdata,
    input logic         s_axis_tlast,
    input logic [ 63:0] gen_power_en,
    input logic         est_rec_valid,
    input logic [  2:0] est_rec_desc,
    input logic [ 15:0] est_rec_tag,
    input logic [  7:0] adm_admit,
    input logic [  7:0] adm_discard,
    input logic         adm_charge_valid,
    input logic [  2:0] adm_charge_desc,
    input logic [191:0] adm_charge_bias,
    input logic         pb_end_valid,
    input logic [  2:0] pb_end_desc,
    input logic         pb_free_valid,
    input logic [  2:0] pb_free_desc,
    input logic         trp_set,
    input logic         int_commit_go
);

  import mpc_ref_pkg::*;

  typedef struct {
    logic [15:0] tag;
    logic [63:0] channels;
  } intake_layer_t;

  typedef struct {
    int           desc;
    logic [15:0]  tag;
    logic [63:0]  channels;
    longint       admit_cycle;
    longint       over_cycle;
    bit           freed;
    bit           charge_seen;
    logic [191:0] charge;
    longint       sum[4];
    string        skip;
  } charged_layer_t;

  int errors = 0;
  int checked = 0;
  int skipped_trip = 0;
  int skipped_commit = 0;
  int skipped_reset = 0;
  int skipped_unmatched = 0;
  longint uncharged = 0;

  // largest charge of a checked layer over its estimate
  real worst_ratio = 0.0;

  intake_layer_t  arriving[$];
  bit             in_layer = 1'b0;
  charged_layer_t live[$];

  // bias and LEAD as written, pending and active
  logic [15:0] bias_shadow[4][3];
  logic [15:0] lead_shadow;
  logic [15:0] bias_request[4][3];
  logic [15:0] lead_request;
  logic [15:0] bias_active[4][3];
  logic [15:0] lead_active;
  bit          commit_pending = 1'b0;

  logic [7:0] admit_prev = '0;
  logic [7:0] discard_prev = '0;

  function automatic void fail(input string text);
    errors++;
    $error("cycle %0d: charge monitor: %s", cycle, text);
  endfunction

  function automatic void settings_reset();
    for (int s = 0; s < 4; s++)
      for (int k = 0; k < 3; k++) begin
        bias_shadow[s][k] = '0;
        bias_request[s][k] = '0;
        bias_active[s][k] = '0;
      end
    lead_shadow = RESET_LEAD;
    lead_request = RESET_LEAD;
    lead_active = RESET_LEAD;
    commit_pending = 1'b0;
  endfunction

  initial settings_reset();

  function automatic int find_live(input int desc);
    foreach (live[i]) if (live[i].desc == desc && !live[i].freed) return i;
    return -1;
  endfunction

  function automatic bit chargeable(input charged_layer_t item);
    return item.over_cycle < 0 || cycle - item.over_cycle <= 2;
  endfunction

  function automatic void skip_live(input string cause);
    foreach (live[i]) if (live[i].skip == "" && chargeable(live[i])) live[i].skip = cause;
  endfunction

  function automatic void count_skip(input string cause);
    case (cause)
      "trip": skipped_trip++;
      "commit": skipped_commit++;
      "reset": skipped_reset++;
      default: skipped_unmatched++;
    endcase
  endfunction

  // shadow writes that the bus accepted
  function automatic void bus_write();
    logic [11:0] word;
    logic [31:0] mask;
    word = {paddr[11:2], 2'b00};
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{pstrb[b]}};
    if (word == ADDR_LEAD) begin
      lead_shadow = 16'(({16'd0, lead_shadow} & ~mask) | (pwdata & mask));
    end else if (word == ADDR_CTRL && pstrb[0] && pwdata[CTRL_COMMIT] && !commit_pending) begin
      commit_pending = 1'b1;
      bias_request = bias_shadow;
      lead_request = lead_shadow;
    end else if (word >= ADDR_STAGE_BASE && word < ADDR_STAGE_BASE + 4 * ADDR_STAGE_STRIDE) begin
      int stage;
      logic [6:0] offset;
      stage = int'(word - ADDR_STAGE_BASE) / int'(ADDR_STAGE_STRIDE);
      offset = 7'(word - ADDR_STAGE_BASE - ADDR_STAGE_STRIDE * stage);
      if (offset >= OFS_BIAS_XY && offset <= OFS_BIAS_RO) begin
        int k;
        k = int'(offset - OFS_BIAS_XY) / 4;
        bias_shadow[stage][k] = 16'(({16'd0, bias_shadow[stage][k]} & ~mask) | (pwdata & mask));
      end
    end
  endfunction

  // the layer's channels as they were accepted, matched to its record by tag
  function automatic void take_record();
    charged_layer_t item;
    int found;
    item.desc = int'(est_rec_desc);
    item.tag = est_rec_tag;
    item.channels = '0;
    item.admit_cycle = -1;
    item.over_cycle = -1;
    item.freed = 1'b0;
    item.charge_seen = 1'b0;
    item.charge = '0;
    item.sum = '{default: 0};
    item.skip = "";
    found = find_live(item.desc);
    if (found >= 0) live[found].freed = 1'b1;
    found = -1;
    foreach (arriving[i]) if (found < 0 && arriving[i].tag == item.tag) found = i;
    if (found < 0) begin
      item.skip = "unmatched";
    end else begin
      item.channels = arriving[found].channels;
      repeat (found + 1) void'(arriving.pop_front());
    end
    live.push_back(item);
  endfunction

  function automatic void accept_beat();
    case (s_axis_tdata[63:62])
      KIND_LAYER: begin
        arriving.push_back('{s_axis_tdata[31:16], 64'd0});
        in_layer = 1'b1;
      end
      KIND_PULSE: if (in_layer && arriving.size() > 0) arriving[$].channels[s_axis_tdata[61:56]] = 1'b1;
      default: in_layer = 1'b0;
    endcase
    if (s_axis_tlast) in_layer = 1'b0;
  endfunction

  function automatic void check_layer(input charged_layer_t item);
    if (item.admit_cycle < 0) return;
    if (item.skip != "") begin
      count_skip(item.skip);
      return;
    end
    if (!item.charge_seen) begin
      fail($sformatf("layer tag %0d on descriptor %0d admitted in cycle %0d with no charge reported",
                     item.tag, item.desc, item.admit_cycle));
      return;
    end
    checked++;
    for (int s = 0; s < 4; s++) begin
      longint bound;
      bound = longint'(item.charge[48*s+:48]) * 256;
      if (item.sum[s] > bound)
        fail($sformatf("layer tag %0d stage %0d: %0d/256 charged, estimate %0d", item.tag, s,
                       item.sum[s], item.charge[48*s+:48]));
      if (bound > 0 && real'(item.sum[s]) / real'(bound) > worst_ratio)
        worst_ratio = real'(item.sum[s]) / real'(bound);
    end
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      foreach (live[i]) if (live[i].admit_cycle >= 0) count_skip("reset");
      live.delete();
      arriving.delete();
      in_layer = 1'b0;
      settings_reset();
      admit_prev = '0;
      discard_prev = '0;
    end else begin
      logic [7:0] admit_rise;
      logic [7:0] discard_rise;

      // register writes and the estimate-group copy
      if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && pready === 1'b1 && pslverr !== 1'b1)
        bus_write();
      if (int_commit_go === 1'b1) begin
        if (bias_request != bias_active || lead_request != lead_active) skip_live("commit");
        bias_active = bias_request;
        lead_active = lead_request;
        commit_pending = 1'b0;
      end
      if (trp_set === 1'b1) skip_live("trip");

      // layer events
      if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) accept_beat();
      if (est_rec_valid === 1'b1) take_record();
      admit_rise = adm_admit & ~admit_prev;
      discard_rise = adm_discard & ~discard_prev;
      for (int d = 0; d < 8; d++) begin
        int i;
        i = find_live(d);
        if (i < 0) continue;
        if (admit_rise[d] === 1'b1 && live[i].admit_cycle < 0) live[i].admit_cycle = cycle;
        if (discard_rise[d] === 1'b1 && live[i].admit_cycle >= 0 && live[i].over_cycle < 0)
          live[i].over_cycle = cycle;
      end
      if (adm_charge_valid === 1'b1) begin
        int i;
        i = find_live(int'(adm_charge_desc));
        if (i < 0) begin
          fail($sformatf("charge reported on descriptor %0d with no layer", adm_charge_desc));
        end else begin
          live[i].charge_seen = 1'b1;
          live[i].charge = adm_charge_bias;
        end
      end
      if (pb_end_valid === 1'b1) begin
        int i;
        i = find_live(int'(pb_end_desc));
        if (i >= 0 && live[i].over_cycle < 0) live[i].over_cycle = cycle;
      end

      // each powered generator to the oldest admitted layer that holds it
      for (int c = 0; c < 64; c++) begin
        bit found;
        if (gen_power_en[c] !== 1'b1) continue;
        found = 1'b0;
        foreach (live[i]) begin
          if (found || live[i].admit_cycle < 0 || !live[i].channels[c]) continue;
          if (!chargeable(live[i])) continue;
          found = 1'b1;
          for (int s = 0; s < 4; s++) live[i].sum[s] += longint'(bias_active[s][class_of(c)]);
        end
        if (!found) uncharged++;
      end

      // a freed layer is checked once its last charged cycle has passed
      if (pb_free_valid === 1'b1) begin
        int i;
        i = find_live(int'(pb_free_desc));
        if (i >= 0) begin
          live[i].freed = 1'b1;
          if (live[i].over_cycle < 0) live[i].over_cycle = cycle;
        end
      end
      for (int i = 0; i < live.size(); i++) begin
        if (!live[i].freed || (live[i].admit_cycle >= 0 && chargeable(live[i]))) continue;
        check_layer(live[i]);
        live.delete(i);
        i--;
      end

      admit_prev = adm_admit;
      discard_prev = adm_discard;
    end
  end

  final begin
    int open;
    open = 0;
    foreach (live[i]) if (live[i].admit_cycle >= 0) open++;
    $display("charge monitor: %0d layers checked, worst %.3f of the estimate, %0d skipped (%0d trip, %0d commit, %0d reset, %0d unmatched), %0d admitted still open, %0d generator cycles with no layer",
             checked, worst_ratio, skipped_trip + skipped_commit + skipped_reset + skipped_unmatched,
             skipped_trip, skipped_commit, skipped_reset, skipped_unmatched, open, uncharged);
  end

endmodule
