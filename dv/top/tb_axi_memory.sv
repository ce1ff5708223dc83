// AXI4 slave memory with latency and error injection
`timescale 1ps / 1ps

module tb_axi_memory
  import ath_pkg::*;
#(
    parameter int unsigned SKEW = 200
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned beats;
    bit error;
    longint due;
  } burst_t;

  // Memory in 16-byte lines
  logic [AXI_DATA_W-1:0] memory[longint unsigned];

  // Settings
  int unsigned latency = 20;
  bit error_write[int unsigned];
  bit error_read[int unsigned];
  bit expect_idle = 1;

  longint cycle = 0;
  int unsigned write_bursts = 0;
  int unsigned read_bursts = 0;
  burst_t aw_queue[$];
  burst_t b_queue[$];
  burst_t r_queue[$];
  int unsigned r_beat = 0;
  bit w_error = 0;

  initial begin
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b0;
    bid     = '0;
    bresp   = '0;
    arready = 1'b0;
    rvalid  = 1'b0;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
  end

  bit aw_fire, w_fire, b_fire, ar_fire, r_fire;
  logic [AXI_DATA_W-1:0] w_data_s;
  logic [AXI_STRB_W-1:0] w_strb_s;
  logic w_last_s;
  burst_t incoming;
  bit was_reset = 0;

  always @(posedge clk) cycle++;

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n === 1'b1 && was_reset) begin
        if (expect_idle && (awvalid !== 1'b0 || arvalid !== 1'b0 || wvalid !== 1'b0))
          $fatal(1, "axi: master not idle at cycle %0d (awvalid %b wvalid %b arvalid %b)", cycle,
                 awvalid, wvalid, arvalid);
        if ($isunknown({awvalid, wvalid, arvalid, bready, rready}))
          $fatal(1, "axi: X on a master handshake signal at cycle %0d", cycle);
      end
      if (rst_n === 1'b0) begin
        was_reset = 1;
        if ({awvalid, wvalid, arvalid, bready, rready} !== 5'b0)
          $fatal(1, "axi: master handshake signal high during reset at cycle %0d", cycle);
      end
      aw_fire = rst_n && awvalid && awready;
      w_fire = rst_n && wvalid && wready;
      b_fire = rst_n && bvalid && bready;
      ar_fire = rst_n && arvalid && arready;
      r_fire = rst_n && rvalid && rready;
      if (aw_fire) begin
        incoming.id = awid;
        incoming.addr = awaddr;
        incoming.beats = awlen + 1;
        incoming.error = error_write.exists(write_bursts);
        incoming.due = 0;
        if (awburst != 2'b01 || awsize != 3'd4)
          $fatal(1, "axi: write burst type %0d size %0d, expected INCR of 16 bytes", awburst, awsize);
        if ((awaddr & 12'hFFF) + 16 * (awlen + 1) > 4096)
          $fatal(1, "axi: write burst at 0x%08h of %0d beats crosses 4 KB", awaddr, awlen + 1);
      end
      w_data_s = wdata;
      w_strb_s = wstrb;
      w_last_s = wlast;
      @(posedge clk);
      #(SKEW);
      if (rst_n !== 1'b1) begin
        aw_queue.delete();
        b_queue.delete();
        r_queue.delete();
        r_beat = 0;
        awready = 1'b0;
        wready = 1'b0;
        bvalid = 1'b0;
        arready = 1'b0;
        rvalid = 1'b0;
        continue;
      end

      // Write address and data
      if (aw_fire) begin
        aw_queue.push_back(incoming);
        write_bursts++;
      end
      if (w_fire) begin
        if (aw_queue.size() == 0) $fatal(1, "axi: write data before its address");
        for (int b = 0; b < AXI_STRB_W; b++)
          if (w_strb_s[b]) memory[aw_queue[0].addr>>4][8*b+:8] = w_data_s[8*b+:8];
        aw_queue[0].addr += 16;
        aw_queue[0].beats--;
        if ((aw_queue[0].beats == 0) != w_last_s)
          $fatal(1, "axi: WLAST at the wrong beat of a write burst");
        if (aw_queue[0].beats == 0) begin
          burst_t done;
          done = aw_queue.pop_front();
          done.due = cycle + latency;
          b_queue.push_back(done);
        end
      end
      awready = 1'b1;
      wready = aw_queue.size() != 0;

      // Write response
      if (b_fire) begin
        void'(b_queue.pop_front());
        bvalid = 1'b0;
      end
      if (!bvalid && b_queue.size() != 0 && b_queue[0].due <= cycle) begin
        bvalid = 1'b1;
        bid = b_queue[0].id;
        bresp = b_queue[0].error ? RESP_SLVERR : RESP_OKAY;
      end

      // Read address and data
      if (ar_fire) begin
        burst_t request;
        if (arburst != 2'b01 || arsize != 3'd4)
          $fatal(1, "axi: read burst type %0d size %0d, expected INCR of 16 bytes", arburst, arsize);
        request.id = arid;
        request.addr = araddr;
        request.beats = arlen + 1;
        request.error = error_read.exists(read_bursts);
        request.due = cycle + latency;
        r_queue.push_back(request);
        read_bursts++;
      end
      arready = 1'b1;
      if (r_fire) begin
        r_queue[0].addr += 16;
        r_queue[0].beats--;
        if (r_queue[0].beats == 0) void'(r_queue.pop_front());
        rvalid = 1'b0;
      end
      if (!rvalid && r_queue.size() != 0 && r_queue[0].due <= cycle) begin
        rvalid = 1'b1;
        rid = r_queue[0].id;
        rdata = memory.exists(r_queue[0].addr >> 4) ? memory[r_queue[0].addr>>4] : '0;
        rresp = r_queue[0].error ? RESP_SLVERR : RESP_OKAY;
        rlast = r_queue[0].beats == 1;
      end
    end
  end

endmodule
