// Restore reader: reads saved records in INCR bursts and feeds them to the input
module ath_ctx_restore
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // control
    input logic i_start,
    input logic [AXI_ADDR_W-1:0] i_addr,
    input logic [RECORD_COUNT_W-1:0] i_count,
    input logic [CTX_W-1:0] i_ctx,
    input logic i_stop,
    output logic o_busy,
    output logic o_ev_done,
    output logic o_ev_error,
    output logic [RECORD_COUNT_W-1:0] o_records,
    // restored rays
    output logic o_ray_valid,
    input logic i_ray_ready,
    output payload_t o_ray_data,
    // AXI4 read channels
    output logic o_axi_arvalid,
    input logic i_axi_arready,
    output logic [AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [7:0] o_axi_arlen,
    output logic [2:0] o_axi_arsize,
    output logic [1:0] o_axi_arburst,
    output logic [3:0] o_axi_arcache,
    output logic [2:0] o_axi_arprot,
    input logic i_axi_rvalid,
    output logic o_axi_rready,
    input logic [AXI_ID_W-1:0] i_axi_rid,
    input logic [AXI_DATA_W-1:0] i_axi_rdata,
    input logic [1:0] i_axi_rresp,
    input logic i_axi_rlast
);

  // Placeholder until the reader lands: idle, offers nothing
  assign o_busy = 1'b0;
  assign o_ev_done = 1'b0;
  assign o_ev_error = 1'b0;
  assign o_records = '0;
  assign o_ray_valid = 1'b0;
  assign o_ray_data = '0;
  assign o_axi_arvalid = 1'b0;
  assign o_axi_arid = '0;
  assign o_axi_araddr = '0;
  assign o_axi_arlen = '0;
  assign o_axi_arsize = '0;
  assign o_axi_arburst = '0;
  assign o_axi_arcache = '0;
  assign o_axi_arprot = '0;
  assign o_axi_rready = 1'b0;

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_start, i_addr, i_count, i_ctx, i_stop, i_ray_ready,
                    i_axi_arready, i_axi_rvalid, i_axi_rid, i_axi_rdata, i_axi_rresp,
                    i_axi_rlast};

endmodule
