// Save writer: packs diverted rays into 48-byte records and writes them in INCR bursts
module ath_ctx_save
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // control
    input logic i_start,
    input logic [AXI_ADDR_W-1:0] i_addr,
    input logic i_drained,
    output logic o_idle,
    output logic o_error,
    output logic o_failed,
    output logic [RECORD_COUNT_W-1:0] o_records,
    output logic o_ev_saved,
    // diverted rays
    input logic i_ray_valid,
    output logic o_ray_ready,
    input payload_t i_ray_data,
    // AXI4 write channels
    output logic o_axi_awvalid,
    input logic i_axi_awready,
    output logic [AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [7:0] o_axi_awlen,
    output logic [2:0] o_axi_awsize,
    output logic [1:0] o_axi_awburst,
    output logic [3:0] o_axi_awcache,
    output logic [2:0] o_axi_awprot,
    output logic o_axi_wvalid,
    input logic i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic o_axi_wlast,
    input logic i_axi_bvalid,
    output logic o_axi_bready,
    input logic [AXI_ID_W-1:0] i_axi_bid,
    input logic [1:0] i_axi_bresp
);

  // Placeholder until the writer lands: idle, takes nothing
  assign o_idle = 1'b1;
  assign o_error = 1'b0;
  assign o_failed = 1'b0;
  assign o_records = '0;
  assign o_ev_saved = 1'b0;
  assign o_ray_ready = 1'b0;
  assign o_axi_awvalid = 1'b0;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = '0;
  assign o_axi_awlen = '0;
  assign o_axi_awsize = '0;
  assign o_axi_awburst = '0;
  assign o_axi_awcache = '0;
  assign o_axi_awprot = '0;
  assign o_axi_wvalid = 1'b0;
  assign o_axi_wdata = '0;
  assign o_axi_wstrb = '0;
  assign o_axi_wlast = 1'b0;
  assign o_axi_bready = 1'b0;

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_start, i_addr, i_drained, i_ray_valid, i_ray_data,
                    i_axi_awready, i_axi_wready, i_axi_bvalid, i_axi_bid, i_axi_bresp};

endmodule
