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
  logic hit_tvalid, hit_tready, hitpkt_tvalid, hitpkt_tready, hitpkt_tlast;
  logic [HIT_DATA_W-1:0] hit_tdata, hitpkt_tdata;
  logic [HIT_USER_W-1:0] hit_tuser, hitpkt_tuser;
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

  // The block's reset flip-flop starts as random as any other. The reset is taken as held since
  // before time 0, so the units see it at the first edge, but that edge still samples their
  // random start state, and their assertions are off until it has passed. Verilator ignores the
  // scope of $assertoff, so the testbench's own assertions skip that edge too.
  // The netlist has no assertions and is simulated from its first edge in reset as it is.
`ifndef GATE_LEVEL
  initial begin
    $assertoff(0, u_dut);
    force u_dut.rst_n_r = 1'b0;
    @(posedge clk);
    #1 release u_dut.rst_n_r;
    $asserton(0, u_dut);
  end
`endif

  // The netlist sits in a wrapper that rebuilds the observation points from its nets
`ifdef GATE_LEVEL
  tb_gate_rsu u_dut (
`else
  ath_rsu u_dut (
`endif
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
      .i_hit_tvalid (hit_tvalid),
      .o_hit_tready (hit_tready),
      .i_hit_tdata  (hit_tdata),
      .i_hit_tuser  (hit_tuser),
      .o_hitpkt_tvalid(hitpkt_tvalid),
      .i_hitpkt_tready(hitpkt_tready),
      .o_hitpkt_tdata (hitpkt_tdata),
      .o_hitpkt_tuser (hitpkt_tuser),
      .o_hitpkt_tlast (hitpkt_tlast),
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
      .awcache(awcache),
      .awprot (awprot),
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
      .arcache(arcache),
      .arprot (arprot),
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
      .sorted_data   (u_dut.sorted_data),
      .awvalid       (awvalid),
      .awready       (awready),
      .awaddr        (awaddr),
      .awlen         (awlen),
      .wvalid        (wvalid),
      .wready        (wready),
      .wdata         (wdata),
      .wlast         (wlast),
      .bvalid        (bvalid),
      .bready        (bready),
      .bresp         (bresp),
      .arvalid       (arvalid),
      .arready       (arready),
      .araddr        (araddr),
      .arlen         (arlen),
      .rvalid        (rvalid),
      .rready        (rready),
      .rdata         (rdata),
      .rresp         (rresp)
  );

  // Ports around reset: every ready and valid and o_irq low from the first rising edge with
  // rst_n low through the first cycle after reset
  bit reset_at_edge = 1'b0;
  always @(posedge clk) reset_at_edge <= (rst_n !== 1'b1);

  initial begin
    forever begin
      @(negedge clk);
      if (reset_at_edge && {ray_tready, pkt_tvalid, pready, pslverr, irq, awvalid, wvalid, bready,
                            arvalid, rready} !== '0)
        $fatal(1, "ports: a ready, valid or o_irq is not low at cycle %0d, after an edge in reset",
               cycle);
      if (rst_n === 1'b1 && u_memory.was_reset && $isunknown(irq))
        $fatal(1, "o_irq is X at cycle %0d", cycle);
    end
  end

  `include "tb_hit_instances.svh"

  `include "tb_top_tasks.svh"
  `include "tb_top_tests.svh"
  `include "tb_top_tests_model.svh"
  `include "tb_top_tests_errors.svh"
  `include "tb_top_tests_flow.svh"
  `include "tb_top_tests_release.svh"
  `include "tb_top_tests_limits.svh"
  `include "tb_top_tests_hit.svh"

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
      "save_basic": test_save_basic();
      "restore_basic": test_restore_basic();
      "save_slverr": test_save_slverr();
      "restore_decerr": test_restore_decerr();
      "save_error_first": test_save_error(0);
      "save_error_middle": test_save_error(1);
      "restore_error_beat": test_restore_error_beat();
      "abort_restore": test_abort_restore();
      "save_restore_target": test_save_restore_target();
      "engine_busy": test_engine_busy();
      "save_4k": test_save_4k();
      "restore_4k": test_restore_4k();
      "reset_mid_save": test_reset_mid_engine(0);
      "reset_mid_restore": test_reset_mid_engine(1);
      "round_trip": test_round_trip();
      "save_after_last": test_save_after_last();
      "save_ingest_stalled": test_save_ingest_stalled();
      "save_restore_serialized": test_save_restore_serialized();
      "save_pass2_stalled": test_save_pass2_stalled();
      "save_records_resume": test_save_records_resume();
      "save_dispatch_bound": test_save_dispatch_bound();
      "restore_rate": test_restore_rate();
      "disable_inside": test_disable_inside();
      "quota_lowered": test_quota_lowered();
      "batch_close_rules": test_batch_close_rules();
      "reset_edge": test_reset_edge();
      "counter_clear_traffic": test_counter_clear_traffic();
      "irq_causes": test_irq_causes();
      "restore_burst_limit": test_restore_burst_limit();
      "abort_restore_full": test_abort_restore_full();
      default: run_hit_test(test_name);
    endcase
    finish(test_name);
  end

endmodule
