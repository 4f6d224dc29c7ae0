`timescale 1ns / 1ps

module dir_readout (
    input  logic        clk,
    input  logic [63:0] cycle,
    output logic        ro_valid,
    output logic [ 4:0] ro_qubit,
    output logic [15:0] ro_i,
    output logic [15:0] ro_q,
    input  logic        evt_tvalid,
    input  logic        evt_tready,
    input  logic [63:0] evt_tdata,
    input  logic        evt_tlast
);

  localparam int READOUT_CHANNEL = 32;
  localparam logic [63:0] CANCEL = 64'hC000_0000_0000_0000;

  typedef struct {
    longint      at;
    logic [4:0]  qubit;
    logic [15:0] i;
    logic [15:0] q;
  } result_t;

  result_t        plan           [ $];
  result_t        sent           [ $];
  int             errors = 0;

  // the responder answers each readout pulse of a layer once the layer's last beat has gone
  bit             respond = 1'b0;
  int             delay = 20;
  bit             mute           [32];
  logic    [15:0] answer_i       [32];
  logic    [15:0] answer_q       [32];
  int             layer_qubits   [ $];

  initial begin
    ro_valid = 1'b0;
    ro_qubit = '0;
    ro_i = '0;
    ro_q = '0;
    foreach (mute[q]) begin
      mute[q] = 1'b0;
      answer_i[q] = 16'd100;
      answer_q[q] = 16'(q);
    end
  end

  function automatic bit taken(input longint at);
    foreach (plan[k]) if (plan[k].at == at) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void send(input longint at, input int qubit, input logic [15:0] i,
                               input logic [15:0] q);
    if (at <= longint'(cycle) || taken(at)) begin
      errors++;
      $error("dir_readout: result for cycle %0d cannot be placed at cycle %0d", at, cycle);
      return;
    end
    plan.push_back('{at, qubit[4:0], i, q});
  endfunction

  // first free cycle at or after at
  function automatic longint free_from(input longint at);
    while (taken(at)) at++;
    return at;
  endfunction

  function automatic void clear();
    plan.delete();
    sent.delete();
    layer_qubits.delete();
  endfunction

  always @(posedge clk) begin
    longint next;
    int found;
    next = longint'(cycle) + 1;

    if (respond && evt_tvalid === 1'b1 && evt_tready === 1'b1) begin
      if (evt_tdata[63:62] == 2'd0 && evt_tdata[61:56] >= READOUT_CHANNEL)
        layer_qubits.push_back(int'(evt_tdata[61:56]) - READOUT_CHANNEL);
      if (evt_tlast === 1'b1) begin
        if (evt_tdata != CANCEL) begin
          foreach (layer_qubits[k]) begin
            if (!mute[layer_qubits[k]]) begin
              longint at;
              at = free_from(longint'(cycle) + delay);
              plan.push_back('{at, layer_qubits[k][4:0], answer_i[layer_qubits[k]],
                             answer_q[layer_qubits[k]]});
            end
          end
        end
        layer_qubits.delete();
      end
    end

    found = -1;
    foreach (plan[k]) if (plan[k].at == next) found = k;
    if (found >= 0) begin
      ro_valid <= 1'b1;
      ro_qubit <= plan[found].qubit;
      ro_i <= plan[found].i;
      ro_q <= plan[found].q;
      sent.push_back(plan[found]);
      plan.delete(found);
    end else begin
      ro_valid <= 1'b0;
      ro_qubit <= 5'($urandom);
      ro_i <= 16'($urandom);
      ro_q <= 16'($urandom);
    end
  end

endmodule
