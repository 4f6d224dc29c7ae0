module mpc_ram_1p #(
    parameter ADDR_W = 11,
    parameter DATA_W = 39
) (
    input  wire              clk,
    input  wire              en,
    input  wire              write,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wdata,
    output wire [DATA_W-1:0] rdata
);

`ifdef MPC_RAM_MACRO
  // the flow maps 2048 x 39 onto the platform one-port macro, which has no write mask
  fakeram7_2048x39 u_macro (
      .clk    (clk),
      .ce_in  (en),
      .we_in  (write),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
  );
`else
  localparam DEPTH = 1 << ADDR_W;

  reg [DATA_W-1:0] mem_q[0:DEPTH-1];
  reg [DATA_W-1:0] rd_data_q;

  always @(posedge clk) begin
    if (en && write) begin
      mem_q[addr] <= wdata;
    end
  end

  // The macro's read arc from clk has no condition on we_in and its Liberty does not say which
  // word a write leaves on rd_out, so the model makes it unknown until the next read.
  always @(posedge clk) begin
    if (en) begin
      if (write) begin
        rd_data_q <= {DATA_W{1'bx}};
      end else begin
        rd_data_q <= mem_q[addr];
      end
    end
  end

  assign rdata = rd_data_q;
`endif

endmodule
