`timescale 1ns / 1ps

module fakeregfile_128x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);
  input wire rclk;
  input wire ren_in;
  input wire [6:0] raddr_in;
  output reg [63:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [6:0] waddr_in;
  input wire [63:0] wdata_in;
  input wire [63:0] wmask_in;

  reg [63:0] mem_q[0:127];
  integer i;

  // an unknown enable or address spoils what it may have written
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (i = 0; i < 128; i = i + 1) mem_q[i] <= {64{1'bx}};
      end else begin
        mem_q[waddr_in] <= {64{1'bx}};
      end
    end
  end

  // read data holds until the next read, old data on a write to the same word
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem_q[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
