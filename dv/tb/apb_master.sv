`timescale 1ns/1ps

module apb_master (
    input  logic        clk,
    input  logic [63:0] cycle,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } request_t;

  // callers queue requests and one process carries them out in order, which also keeps each
  // call site small when the tasks are inlined
  request_t    requests[$];
  int unsigned ticket_next = 0;
  int unsigned ticket_done = 0;
  logic [31:0] done_data;
  bit          done_err;

  logic [63:0] last_start_cycle;
  logic [63:0] last_done_cycle;
  bit          last_err;
  int          errors = 0;

  // reset holds pready low, so tests that hold reset long raise this
  int unsigned timeout = 2000;

  // chance in percent of an idle cycle before each transfer
  int unsigned gap_percent = 0;

  // when set, a request already queued as a transfer ends is set up in the next cycle, with no
  // idle cycle after the access phase
  bit          back_to_back = 1'b0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  initial begin
    bit chained;
    chained = 1'b0;
    forever begin
      request_t request;
      int unsigned waited;
      if (!chained) @(posedge clk);
      chained = 1'b0;
      if (requests.size() != 0 && gap_percent != 0 && ($urandom % 100) < gap_percent) continue;
      if (requests.size() != 0) begin
        request = requests.pop_front();
        last_start_cycle = cycle;
        psel    <= 1'b1;
        penable <= 1'b0;
        pwrite  <= request.write;
        paddr   <= request.addr;
        pwdata  <= request.write ? request.data : $urandom;
        pstrb   <= request.write ? request.strb : 4'h0;
        pprot   <= 3'($urandom);

        @(posedge clk);
        penable <= 1'b1;

        waited = 0;
        do begin
          @(posedge clk);
          waited++;
        end while (pready !== 1'b1 && waited < timeout);
        if (pready !== 1'b1) begin
          errors++;
          $error("apb_master: no pready for %0d cycles at 0x%03h", waited, request.addr);
        end
        done_data = prdata;
        done_err = pslverr;
        last_err = pslverr;
        last_done_cycle = cycle;
        psel    <= 1'b0;
        penable <= 1'b0;
        ticket_done++;
        chained = back_to_back && requests.size() != 0;
      end
    end
  end

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned ticket;
    ticket = ticket_next;
    ticket_next++;
    requests.push_back('{write, addr, wdata, strb});
    wait (ticket_done > ticket);
    rdata = done_data;
    err = done_err;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit err;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, '0, 4'h0, data, err);
  endtask

endmodule
