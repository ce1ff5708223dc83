// Top-level testbench of the ray stream reorderer
`timescale 1ps / 1ps

module tb_top;
  import ath_pkg::*;
  import tb_model_pkg::*;

  localparam int unsigned HALF_PERIOD = 1302;
  localparam int unsigned RESET_SKEW = 100;
  localparam int unsigned SKEW = 200;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint watchdog_limit = 200_000;
  string test_name;

  always #(HALF_PERIOD) clk = ~clk;
  always @(posedge clk) cycle++;

  initial begin
    forever begin
      @(posedge clk);
      if (cycle > watchdog_limit)
        $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_limit);
    end
  end

  // Ports
  logic ray_tvalid, ray_tready;
  logic [TDATA_W-1:0] ray_tdata;
  logic [TUSER_W-1:0] ray_tuser;
  logic pkt_tvalid, pkt_tready, pkt_tlast;
  logic [TDATA_W-1:0] pkt_tdata;
  logic [TUSER_W-1:0] pkt_tuser;
  logic psel, penable, pwrite, pready, pslverr;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic irq;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [AXI_ID_W-1:0] awid, bid, arid, rid;
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;

  ath_rsu u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ray_tvalid (ray_tvalid),
      .o_ray_tready (ray_tready),
      .i_ray_tdata  (ray_tdata),
      .i_ray_tuser  (ray_tuser),
      .o_pkt_tvalid (pkt_tvalid),
      .i_pkt_tready (pkt_tready),
      .o_pkt_tdata  (pkt_tdata),
      .o_pkt_tuser  (pkt_tuser),
      .o_pkt_tlast  (pkt_tlast),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_prdata (prdata),
      .o_apb_pready (pready),
      .o_apb_pslverr(pslverr),
      .o_irq        (irq),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awcache(awcache),
      .o_axi_awprot (awprot),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast)
  );

  // Bus-functional models
  tb_ray_source #(.SKEW(SKEW)) u_source (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(ray_tvalid),
      .tready(ray_tready),
      .tdata (ray_tdata),
      .tuser (ray_tuser)
  );

  tb_packet_sink #(.SKEW(SKEW)) u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(pkt_tvalid),
      .tready(pkt_tready),
      .tdata (pkt_tdata),
      .tuser (pkt_tuser),
      .tlast (pkt_tlast)
  );

  tb_apb_master #(.SKEW(SKEW)) u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  tb_axi_memory #(.SKEW(SKEW)) u_memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  // Reference model and scoreboard on the ports and the observation points
  tb_scoreboard u_scoreboard (
      .clk           (clk),
      .rst_n         (rst_n),
      .ray_tvalid    (ray_tvalid),
      .ray_tready    (ray_tready),
      .ray_tdata     (ray_tdata),
      .ray_tuser     (ray_tuser),
      .pkt_tvalid    (pkt_tvalid),
      .pkt_tready    (pkt_tready),
      .pkt_tdata     (pkt_tdata),
      .pkt_tuser     (pkt_tuser),
      .pkt_tlast     (pkt_tlast),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .free_count    (u_dut.free_count),
      .occupancy_0   (u_dut.occupancy[0]),
      .occupancy_1   (u_dut.occupancy[1]),
      .occupancy_2   (u_dut.occupancy[2]),
      .occupancy_3   (u_dut.occupancy[3]),
      .ev_close      (u_dut.ev_close),
      .ev_close_cause(u_dut.ev_close_cause),
      .sorted_valid  (u_dut.sorted_valid),
      .sorted_ready  (u_dut.sorted_ready),
      .sorted_data   (u_dut.sorted_data)
  );

  // Idle AXI master outputs and the interrupt
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n === 1'b1 && u_memory.was_reset) begin
        if ({awid, awaddr, awlen, awsize, awburst, awcache, awprot, wdata, wstrb, wlast} !== '0 ||
            {arid, araddr, arlen, arsize, arburst, arcache, arprot} !== '0)
          $fatal(1, "axi: idle master drives a non-zero output at cycle %0d", cycle);
        if (bready !== 1'b1 || rready !== 1'b1)
          $fatal(1, "axi: idle master must hold BREADY and RREADY high, at cycle %0d", cycle);
        if ($isunknown(irq)) $fatal(1, "o_irq is X at cycle %0d", cycle);
      end
      if (rst_n === 1'b0 && u_memory.was_reset && irq !== 1'b0)
        $fatal(1, "o_irq high during reset at cycle %0d", cycle);
    end
  end

  `include "tb_top_tasks.svh"
  `include "tb_top_tests.svh"

  initial begin
    u_memory.expect_idle = 1;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    model_selftest();
    case (test_name)
      "smoke": test_smoke();
      "random_traffic": test_random_traffic();
      "corner_octant": test_corner_octant();
      "corner_far": test_corner_far();
      "identical_1024": test_identical_1024();
      "timeout_one": test_timeout_one();
      "flush_after_last": test_flush_after_last();
      "abort_after_last": test_abort_after_last();
      "abort_output_held": test_abort_output_held();
      "abort_pass2_stalled": test_abort_pass2_stalled();
      "quota_max": test_quota_max();
      "pressure_stall": test_pressure_stall();
      "reset_mid": test_reset_mid();
      "throughput": test_throughput(0, 0);
      "throughput_bypass": test_throughput(1, 0);
      "throughput_timeout": test_throughput(0, 1000);
      "registers": test_registers();
      "cells": test_cells();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish(test_name);
  end

endmodule
