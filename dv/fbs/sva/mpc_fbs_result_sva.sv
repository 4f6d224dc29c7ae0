module mpc_fbs_result_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        trk_rec_valid,
    input logic        m_axis_res_tvalid,
    input logic        m_axis_res_tready,
    input logic [63:0] m_axis_res_tdata,
    input logic        res_pop,
    input logic [ 7:0] res_unread_q,
    input logic        res_fetch_q,
    input logic        res_out_valid_q,
    input logic [ 1:0] res_spare_valid_q
);

  localparam int DEPTH = 128;

  // checks start one cycle after reset, because the first edge after the release still finds
  // every register at its reset value
  logic sva_armed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_armed_q <= 1'b0;
    else sva_armed_q <= 1'b1;
  end

  // stream handshake
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      m_axis_res_tvalid && !m_axis_res_tready |=> m_axis_res_tvalid);

  a_tdata_held :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      m_axis_res_tvalid && !m_axis_res_tready |=> $stable(
      m_axis_res_tdata
  ));

  a_pop_is_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) res_pop == (m_axis_res_tvalid && m_axis_res_tready));

  a_tvalid_from_register :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_res_tvalid == res_out_valid_q);

  // occupancy, counted here from writes and transfers
  logic [7:0] res_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) res_count <= 8'd0;
    else res_count <= res_count + 8'(trk_rec_valid) - 8'(res_pop);
  end

  a_write_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) trk_rec_valid |-> res_count < 8'(DEPTH))
  else $error("record written with %0d entries held", res_count);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) res_count <= 8'(DEPTH));

  a_count_is_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_count == res_unread_q + 8'(res_fetch_q) + 8'(res_out_valid_q) +
          8'(res_spare_valid_q[0]) + 8'(res_spare_valid_q[1]));

  a_stages_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!res_spare_valid_q[1] || res_spare_valid_q[0]) && (!res_spare_valid_q[0] || res_out_valid_q));

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      4'(res_spare_valid_q[0]) + 4'(res_spare_valid_q[1]) + 4'(res_fetch_q) <= 4'd2);

  // a held record reaches the port within two cycles, and a record behind the one taken follows
  // in the next cycle
  a_output_fills :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      res_count != 8'd0 && !m_axis_res_tvalid |-> ##[1:2] m_axis_res_tvalid);

  a_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n || !sva_armed_q)
      res_pop && (res_spare_valid_q[0] || res_fetch_q) |=> m_axis_res_tvalid);

endmodule

bind mpc_fbs_result mpc_fbs_result_sva u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .trk_rec_valid    (trk_rec_valid),
    .m_axis_res_tvalid(m_axis_res_tvalid),
    .m_axis_res_tready(m_axis_res_tready),
    .m_axis_res_tdata (m_axis_res_tdata),
    .res_pop          (res_pop),
    .res_unread_q     (res_unread_q),
    .res_fetch_q      (res_fetch_q),
    .res_out_valid_q  (res_out_valid_q),
    .res_spare_valid_q(res_spare_valid_q)
);
