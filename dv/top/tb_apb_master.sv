// APB4 master for register access
`timescale 1ps / 1ps

module tb_apb_master
  import ath_pkg::*;
#(
    parameter int unsigned SKEW = 200,
    parameter int unsigned READY_LIMIT = 16
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [           3:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [APB_DATA_W-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  typedef struct {
    bit write;
    bit immediate;
    bit expect_error;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [3:0] strb;
    logic [APB_DATA_W-1:0] mask;
  } request_t;

  // Cycle numbers count rising edges, so a cycle is named by the edge that ends it.
  // first_access_cycle is the first access cycle of the latest transfer, where the block
  // decodes it, and last_access_cycle the cycle with PREADY high.
  longint cycle = 0;
  longint first_access_cycle = 0;
  longint last_access_cycle = 0;
  int unsigned last_waits = 0;
  bit last_abandoned = 0;

  // Only a test that resets in the middle of an access may drop it
  bit allow_drop = 0;

  // Random idle cycles between transfers: up to idle_max, in idle_percent of the gaps
  int unsigned idle_percent = 0;
  int unsigned idle_max = 3;

  request_t requests[$];
  int unsigned issued = 0;
  int unsigned completed = 0;
  logic [APB_DATA_W-1:0] result;
  event kick;
  event done;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  always @(posedge clk) cycle++;

  // Callers queue requests and one process runs them, so every call site stays small
  task automatic access(input request_t request, output logic [APB_DATA_W-1:0] data);
    int unsigned ticket;
    ticket = issued++;
    requests.push_back(request);
    ->kick;
    while (completed <= ticket) @(done);
    data = result;
  endtask

  request_t request;
  int unsigned waits;
  bit error;

  initial begin
    forever begin
      if (requests.size() == 0) @(kick);
      request = requests[0];

      // Setup phase, at once for accesses placed on an exact cycle
      if (!request.immediate) begin
        @(posedge clk);
        #(SKEW);
        if (idle_percent != 0 && ($urandom % 100) < idle_percent) begin
          repeat ($urandom_range(1, idle_max)) @(posedge clk);
          #(SKEW);
        end
      end
      psel = 1'b1;
      penable = 1'b0;
      pwrite = request.write;
      paddr = request.addr;
      pwdata = request.write ? request.data : $urandom;
      pstrb = request.write ? request.strb : 4'b0000;
      pprot = 3'($urandom);

      // Access phase, held until PREADY
      @(posedge clk);
      #(SKEW);
      penable = 1'b1;
      first_access_cycle = cycle + 1;
      waits = 0;
      last_abandoned = 0;
      forever begin
        @(negedge clk);
        if ($isunknown(pready) && rst_n === 1'b1)
          $fatal(1, "apb: PREADY is X at cycle %0d", cycle);
        if (rst_n === 1'b1 && pready === 1'b1) break;
        waits++;
        if (waits > READY_LIMIT)
          $fatal(1, "apb: no PREADY within %0d cycles for address 0x%03h", READY_LIMIT,
                 request.addr);

        // We are reset with the block, so an access still waiting for PREADY at an edge with
        // rst_n low is dropped there and the bus is idle from the next cycle
        @(posedge clk);
        if (rst_n !== 1'b1) begin
          if (!allow_drop)
            $fatal(1, "apb: access to 0x%03h still waiting for PREADY at an edge with rst_n low",
                   request.addr);
          last_abandoned = 1;
          break;
        end
      end
      last_waits = waits;

      if (last_abandoned) begin
        #(SKEW);
        last_access_cycle = cycle;
        psel = 1'b0;
        penable = 1'b0;
        result = 'x;
        void'(requests.pop_front());
        completed++;
        ->done;
        continue;
      end

      // Response, valid with PREADY
      if ($isunknown(pslverr)) $fatal(1, "apb: PSLVERR is X at address 0x%03h", request.addr);
      error = pslverr;
      result = prdata;
      if (error !== request.expect_error)
        $fatal(1, "apb: %s 0x%03h (data 0x%08h, strobes %04b) gave PSLVERR %0d, expected %0d",
               request.write ? "write to" : "read of", request.addr, request.data, request.strb,
               error, request.expect_error);
      if (!request.write && !error && $isunknown(result))
        $fatal(1, "apb: read data has X at address 0x%03h: %08h", request.addr, result);
      if (!request.write && !error && ((result ^ request.data) & request.mask) != 0)
        $fatal(1, "apb: read of 0x%03h gave 0x%08h, expected 0x%08h under mask 0x%08h",
               request.addr, result, request.data, request.mask);
      @(posedge clk);
      #(SKEW);
      last_access_cycle = cycle;
      psel = 1'b0;
      penable = 1'b0;
      void'(requests.pop_front());
      completed++;
      ->done;
    end
  end

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input bit expect_error = 0, input logic [3:0] strb = 4'hF,
                       input bit immediate = 0);
    request_t request;
    logic [APB_DATA_W-1:0] unused;
    request = '{1'b1, immediate, expect_error, addr, data, strb, '0};
    access(request, unused);
  endtask

  // Read and compare the bits under mask
  task automatic read_check(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] expected,
                            input logic [APB_DATA_W-1:0] mask = '1, input bit expect_error = 0,
                            input bit immediate = 0);
    request_t request;
    logic [APB_DATA_W-1:0] unused;
    request = '{1'b0, immediate, expect_error, addr, expected, 4'h0, mask};
    access(request, unused);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      input bit expect_error = 0, input bit immediate = 0);
    request_t request;
    request = '{1'b0, immediate, expect_error, addr, '0, 4'h0, '0};
    access(request, data);
  endtask

endmodule
