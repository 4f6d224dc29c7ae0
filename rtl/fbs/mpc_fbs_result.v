module mpc_fbs_result (
    clk,
    rst_n,
    trk_rec_valid,
    trk_rec_data,
    m_axis_res_tvalid,
    m_axis_res_tready,
    m_axis_res_tdata,
    res_pop
);

  `include "mpc_fbs_params.vh"

  localparam STAGE_CNT_W = 2;
  localparam [STAGE_CNT_W-1:0] STAGE_ROOM = 2;

  input wire clk;
  input wire rst_n;
  input wire trk_rec_valid;
  input wire [REC_W-1:0] trk_rec_data;
  output wire m_axis_res_tvalid;
  input wire m_axis_res_tready;
  output wire [REC_W-1:0] m_axis_res_tdata;
  output wire res_pop;

  // ram side
  reg [RES_ADDR_W-1:0] res_wr_addr_q;
  reg [RES_ADDR_W-1:0] res_rd_addr_q;
  reg [RES_CNT_W-1:0] res_unread_q;
  reg res_fetch_q;
  wire [REC_W-1:0] res_ram_data;

  // output register and two spare stages behind it, in stream order
  reg res_out_valid_q;
  reg [REC_W-1:0] res_out_data_q;
  reg [1:0] res_spare_valid_q;
  reg [REC_W-1:0] res_spare0_q;
  reg [REC_W-1:0] res_spare1_q;

  // a read is issued only when its data will find a free stage whatever the sink does, so read
  // data is taken in the cycle it arrives and the read enable does not depend on tready
  wire [STAGE_CNT_W-1:0] res_staged = {1'b0, res_spare_valid_q[0]} + {1'b0, res_spare_valid_q[1]} +
      {1'b0, res_fetch_q};
  wire res_read = (res_unread_q != {RES_CNT_W{1'b0}}) & (res_staged < STAGE_ROOM);

  mpc_ram_1r1w #(
      .ADDR_W(RES_ADDR_W),
      .DATA_W(REC_W)
  ) u_fifo (
      .clk    (clk),
      .rd_en  (res_read),
      .rd_addr(res_rd_addr_q),
      .rd_data(res_ram_data),
      .wr_en  (trk_rec_valid),
      .wr_addr(res_wr_addr_q),
      .wr_data(trk_rec_data)
  );

  assign res_pop = res_out_valid_q & m_axis_res_tready;

  // shift on a pop, then place the arriving read data in the first free stage
  wire res_out_kept = res_out_valid_q & ~res_pop;
  wire res_spare0_up = ~res_out_kept & res_spare_valid_q[0];
  wire res_spare1_up = res_spare_valid_q[1] & ~res_out_kept;
  wire res_out_full = res_out_kept | res_spare0_up;
  wire res_spare0_full = (res_spare_valid_q[0] & ~res_spare0_up) | res_spare1_up;
  wire res_spare1_full = res_spare_valid_q[1] & ~res_spare1_up;
  wire res_fetch_out = res_fetch_q & ~res_out_full;
  wire res_fetch_spare0 = res_fetch_q & res_out_full & ~res_spare0_full;
  wire res_fetch_spare1 = res_fetch_q & res_out_full & res_spare0_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_wr_addr_q <= {RES_ADDR_W{1'b0}};
      res_rd_addr_q <= {RES_ADDR_W{1'b0}};
      res_unread_q <= {RES_CNT_W{1'b0}};
      res_fetch_q <= 1'b0;
      res_out_valid_q <= 1'b0;
      res_spare_valid_q <= 2'b00;
    end else begin
      if (trk_rec_valid) begin
        res_wr_addr_q <= res_wr_addr_q + 1'b1;
      end
      if (res_read) begin
        res_rd_addr_q <= res_rd_addr_q + 1'b1;
      end
      res_unread_q <= res_unread_q + {{(RES_CNT_W - 1) {1'b0}}, trk_rec_valid} -
          {{(RES_CNT_W - 1) {1'b0}}, res_read};
      res_fetch_q <= res_read;
      res_out_valid_q <= res_out_full | res_fetch_out;
      res_spare_valid_q <= {res_spare1_full | res_fetch_spare1, res_spare0_full | res_fetch_spare0};
    end
  end

  always @(posedge clk) begin
    if (res_spare0_up) begin
      res_out_data_q <= res_spare0_q;
    end else if (res_fetch_out) begin
      res_out_data_q <= res_ram_data;
    end
    if (res_spare1_up) begin
      res_spare0_q <= res_spare1_q;
    end else if (res_fetch_spare0) begin
      res_spare0_q <= res_ram_data;
    end
    if (res_fetch_spare1) begin
      res_spare1_q <= res_ram_data;
    end
  end

  assign m_axis_res_tvalid = res_out_valid_q;
  assign m_axis_res_tdata  = res_out_data_q;

endmodule
