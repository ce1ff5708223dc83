// Top-level testbench of the ray stream reorderer
`timescale 1ps / 1ps

module tb_top #(
    parameter bit PAYLOAD_FP16 = 1'b0
);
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
  logic ray1_tvalid, ray1_tready;
  logic [TDATA_W-1:0] ray1_tdata;
  logic [TUSER_W-1:0] ray1_tuser;
  logic pkt_tvalid, pkt_tready, pkt_tlast, pkt_tdest;
  logic [TDATA_W-1:0] pkt_tdata;
  logic [TUSER_W-1:0] pkt_tuser;
  logic hit_tvalid, hit_tready, hitpkt_tvalid, hitpkt_tready, hitpkt_tlast, hitpkt_tdest;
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

  // Reset is held from time 0, but the block registers it once, so at the first edge its units
  // still see a reset flip-flop at a random value. Assertions stay off until that edge has
  // passed and come on with the registered reset low. Verilator ignores the scope of
  // $assertoff, so the testbench's own assertions skip the first edge too.
`ifndef GATE_LEVEL
  initial begin
    $assertoff(0, u_dut);
    repeat (2) @(posedge clk);
    #1 $asserton(0, u_dut);
  end
`endif

  // The netlist sits in a wrapper that rebuilds the observation points from its nets
`ifdef GATE_LEVEL
  tb_gate_rsu u_dut (
`else
  ath_rsu #(
      .PAYLOAD_FP16(PAYLOAD_FP16)
  ) u_dut (
`endif
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ray_tvalid (ray_tvalid),
      .o_ray_tready (ray_tready),
      .i_ray_tdata  (ray_tdata),
      .i_ray_tuser  (ray_tuser),
      .i_ray1_tvalid(ray1_tvalid),
      .o_ray1_tready(ray1_tready),
      .i_ray1_tdata (ray1_tdata),
      .i_ray1_tuser (ray1_tuser),
      .o_pkt_tvalid (pkt_tvalid),
      .i_pkt_tready (pkt_tready),
      .o_pkt_tdata  (pkt_tdata),
      .o_pkt_tuser  (pkt_tuser),
      .o_pkt_tlast  (pkt_tlast),
      .o_pkt_tdest  (pkt_tdest),
      .i_hit_tvalid (hit_tvalid),
      .o_hit_tready (hit_tready),
      .i_hit_tdata  (hit_tdata),
      .i_hit_tuser  (hit_tuser),
      .o_hitpkt_tvalid(hitpkt_tvalid),
      .i_hitpkt_tready(hitpkt_tready),
      .o_hitpkt_tdata (hitpkt_tdata),
      .o_hitpkt_tuser (hitpkt_tuser),
      .o_hitpkt_tlast (hitpkt_tlast),
      .o_hitpkt_tdest (hitpkt_tdest),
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

  tb_ray_source #(.SKEW(SKEW)) u_source1 (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(ray1_tvalid),
      .tready(ray1_tready),
      .tdata (ray1_tdata),
      .tuser (ray1_tuser)
  );

  tb_packet_sink #(.SKEW(SKEW)) u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(pkt_tvalid),
      .tready(pkt_tready),
      .tdata (pkt_tdata),
      .tuser (pkt_tuser),
      .tlast (pkt_tlast),
      .tdest (pkt_tdest)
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
  tb_scoreboard #(
      .PAYLOAD_FP16(PAYLOAD_FP16)
  ) u_scoreboard (
      .clk           (clk),
      .rst_n         (rst_n),
      .ray_tvalid    (ray_tvalid),
      .ray_tready    (ray_tready),
      .ray_tdata     (ray_tdata),
      .ray_tuser     (ray_tuser),
      .ray1_tvalid   (ray1_tvalid),
      .ray1_tready   (ray1_tready),
      .ray1_tdata    (ray1_tdata),
      .ray1_tuser    (ray1_tuser),
      .pkt_tvalid    (pkt_tvalid),
      .pkt_tready    (pkt_tready),
      .pkt_tdata     (pkt_tdata),
      .pkt_tuser     (pkt_tuser),
      .pkt_tlast     (pkt_tlast),
      .pkt_tdest     (pkt_tdest),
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
      .ctx_state_0   (u_dut.ctx_state[0]),
      .ctx_state_1   (u_dut.ctx_state[1]),
      .ctx_state_2   (u_dut.ctx_state[2]),
      .ctx_state_3   (u_dut.ctx_state[3]),
      .ev_ray_in     (u_dut.ev_ray_in),
      .ev_restored   (u_dut.ev_restored),
      .ev_drop_in    (u_dut.ev_drop_in),
      .in_move       (u_dut.in_move),
      .kg_in_valid   (u_dut.kg_in_valid),
      .kg_in_ready   (u_dut.kg_in_ready),
      .kg_in_data    (u_dut.kg_in_data),
      .kg_out_valid  (u_dut.kg_out_valid),
      .kg_out_ready  (u_dut.kg_out_ready),
      .kg_out_data   (u_dut.kg_out_data),
      .byp_valid     (u_dut.byp_valid),
      .byp_ready     (u_dut.byp_ready),
      .byp_data      (u_dut.byp_data),
      .free_valid    (u_dut.free_valid),
      .free_slot     (u_dut.free_slot),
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
  // rst_n low through the first cycle after reset. TLAST of both packet outputs is held to
  // the same rule, as it must be low whenever its TVALID is.
  localparam int N_HANDSHAKE = 15;
  string handshake_names[N_HANDSHAKE] = '{
      "o_ray_tready", "o_ray1_tready", "o_pkt_tvalid", "o_pkt_tlast", "o_apb_pready",
      "o_apb_pslverr", "o_irq", "o_axi_awvalid", "o_axi_wvalid", "o_axi_bready",
      "o_axi_arvalid", "o_axi_rready", "o_hit_tready", "o_hitpkt_tvalid", "o_hitpkt_tlast"};

  // Bit i is the port named by handshake_names[i]
  function automatic logic [N_HANDSHAKE-1:0] handshake_ports();
    return {hitpkt_tlast, hitpkt_tvalid, hit_tready, rready, arvalid, bready, wvalid, awvalid, irq,
            pslverr, pready, pkt_tlast, pkt_tvalid, ray1_tready, ray_tready};
  endfunction

  // Names of the ports whose bit is not 0
  function automatic string port_names(input logic [N_HANDSHAKE-1:0] ports);
    string names;
    names = "";
    for (int i = 0; i < N_HANDSHAKE; i++)
      if (ports[i] !== 1'b0)
        names = {names, names == "" ? "" : ", ", handshake_names[i], ports[i] === 1'b1 ? "" : " (X)"};
    return names;
  endfunction

  bit reset_at_edge = 1'b0;
  always @(posedge clk) reset_at_edge <= (rst_n !== 1'b1);

  initial begin
    forever begin
      @(negedge clk);
      if (reset_at_edge && handshake_ports() !== '0)
        $fatal(1, "ports: %s not low at cycle %0d, after an edge in reset",
               port_names(handshake_ports()), cycle);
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
  `include "tb_top_tests_exact.svh"
  `include "tb_top_tests_hit.svh"
  `include "tb_top_tests_dirkey.svh"
  `include "tb_top_tests_workload.svh"
  `include "tb_top_tests_spec.svh"
  `include "tb_top_tests_review.svh"
  `include "tb_top_tests_restore.svh"
  `include "tb_top_tests_treelet.svh"
  `include "tb_top_tests_fp16.svh"
  `include "tb_top_tests_dual.svh"
  `include "tb_top_tests_dual_directed.svh"
  `include "tb_top_tests_reset.svh"
  `include "tb_top_tests_reset_command.svh"

  // A run under random output backpressure holds only unstalled batches to the drain bound
  initial if ($test$plusargs("pkt_ready_percent=")) u_scoreboard.bound_backpressured = 0;

  initial begin
    u_memory.expect_idle = 1;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    model_selftest();
    // Every test runs in a fork of its own, which Verilator compiles into a function of its
    // own, so the build splits into files that compile in parallel. Called inline, all tests
    // made one function that took over ten minutes in one compiler process.
    if (test_name.substr(0, 4) == "fp16_" || test_name == "save_delay_bound")
      fork run_fp16_test(test_name); join
    else if (test_name.substr(0, 4) == "dual_")
      fork run_dual_test(test_name); join
    else case (test_name)
      "smoke": fork test_smoke(); join
      "random_traffic": fork test_random_traffic(); join
      "corner_octant": fork test_corner_octant(); join
      "corner_far": fork test_corner_far(); join
      "identical_1024": fork test_identical_1024(); join
      "timeout_one": fork test_timeout_one(); join
      "flush_after_last": fork test_flush_after_last(); join
      "abort_after_last": fork test_abort_after_last(); join
      "abort_output_held": fork test_abort_output_held(); join
      "abort_pass2_stalled": fork test_abort_pass2_stalled(); join
      "quota_max": fork test_quota_max(); join
      "pressure_stall": fork test_pressure_stall(); join
      "reset_mid": fork test_reset_mid(); join
      "throughput": fork test_throughput(0, 0); join
      "throughput_bypass": fork test_throughput(1, 0); join
      "throughput_timeout": fork test_throughput(0, 1000); join
      "throughput_direction": fork test_throughput(0, 0, 5); join
      "glossy": fork test_glossy(); join
      "registers": fork test_registers(); join
      "cells": fork test_cells(); join
      "save_basic": fork test_save_basic(); join
      "restore_basic": fork test_restore_basic(); join
      "save_slverr": fork test_save_slverr(); join
      "restore_decerr": fork test_restore_decerr(); join
      "save_error_first": fork test_save_error(0); join
      "save_error_middle": fork test_save_error(1); join
      "restore_error_beat": fork test_restore_error_beat(); join
      "abort_restore": fork test_abort_restore(); join
      "save_restore_target": fork test_save_restore_target(); join
      "engine_busy": fork test_engine_busy(); join
      "save_4k": fork test_save_4k(); join
      "restore_4k": fork test_restore_4k(); join
      "reset_mid_save": fork test_reset_mid_engine(0); join
      "reset_mid_restore": fork test_reset_mid_engine(1); join
      "round_trip": fork test_round_trip(); join
      "save_after_last": fork test_save_after_last(); join
      "save_ingest_stalled": fork test_save_ingest_stalled(); join
      "save_restore_serialized": fork test_save_restore_serialized(); join
      "save_pass2_stalled": fork test_save_pass2_stalled(); join
      "save_records_resume": fork test_save_records_resume(); join
      "save_dispatch_bound": fork test_save_dispatch_bound(); join
      "restore_rate": fork test_restore_rate(); join
      "disable_inside": fork test_disable_inside(); join
      "quota_lowered": fork test_quota_lowered(); join
      "batch_close_rules": fork test_batch_close_rules(); join
      "reset_edge": fork test_reset_edge(); join
      "reset_one_edge": fork test_reset_one_edge(); join
      "reset_edge_command": fork test_reset_edge_command(); join
      "reset_ports_fall": fork test_reset_ports_fall(); join
      "counter_clear_traffic": fork test_counter_clear_traffic(); join
      "irq_causes": fork test_irq_causes(); join
      "restore_burst_limit": fork test_restore_burst_limit(); join
      "abort_restore_full": fork test_abort_restore_full(); join
      "stray_b": fork test_stray_b(); join
      "stray_r": fork test_stray_r(); join
      "drop_flags": fork test_drop_flags(); join
      "marker_cycle": fork test_marker_cycle(); join
      "disable_boundary": fork test_disable_boundary(); join
      "config_timing": fork test_config_timing(); join
      "dirkey_corners": fork test_dirkey_corners(); join
      "dirkey_mixed_batch": fork test_dirkey_mixed_batch(); join
      "dirkey_random": fork test_dirkey_random(); join
      "dirkey_write_rules": fork test_dirkey_write_rules(); join
      "dirkey_save_restore": fork test_dirkey_save_restore(); join
      "bypass_state_change": fork test_bypass_state_change(); join
      "config_window": fork test_config_window(); join
      "bypass_nan_packets": fork test_bypass_nan_packets(); join
      "bypass_share_drop": fork test_bypass_share_drop(); join
      "save_error_held_hits": fork test_save_error_held_hits(); join
      "command_meets_end": fork test_command_meets_end(); join
      "markers_held": fork test_markers_held(); join
      "save_restore_rekey": fork test_save_restore_rekey(); join
      "irq_set_meets_clear": fork test_irq_set_meets_clear(); join
      "restore_done_waiting": fork test_restore_done_waiting(); join
      "hit_drop_clear": fork test_hit_drop_clear(); join
      "hit_held_drop": fork test_hit_held_drop(); join
      "hit_out_clear": fork test_hit_out_clear(); join
      "hit_held_out": fork test_hit_held_out(); join
      "hit_threshold_raise": fork test_hit_threshold_raise(); join
      "abort_restore_end": fork test_abort_restore_end(); join
      "flush_waiting_records": fork test_flush_waiting_records(); join
      "treelet_registers": fork test_treelet_registers(); join
      "treelet_examples": fork test_treelet_examples(); join
      "treelet_corners": fork test_treelet_corners(); join
      "treelet_mixed_batch": fork test_treelet_mixed_batch(); join
      "treelet_random": fork test_treelet_random(); join
      "treelet_write_rules": fork test_treelet_write_rules(); join
      "treelet_grid_rules": fork test_treelet_grid_rules(); join
      "treelet_save_restore": fork test_treelet_save_restore(); join
      "throughput_treelet": fork test_throughput_treelet(); join
      "treelet_workload": fork test_treelet_workload(); join
      default: run_hit_test(test_name);
    endcase
    finish(test_name);
  end

endmodule
