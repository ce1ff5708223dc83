module ath_ctx
  import ath_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    // commands
    input  logic i_cmd_valid,
    input  cmd_e i_cmd,
    input  logic [CTX_W-1:0] i_cmd_ctx,
    input  logic [AXI_ADDR_W-1:0] i_save_addr,
    input  logic [AXI_ADDR_W-1:0] i_restore_addr,
    input  logic [RECORD_COUNT_W-1:0] i_restore_count,
    // context state
    output ctx_state_e o_ctx_state[N_CTX],
    input  logic [COUNT_W-1:0] i_occupancy[N_CTX],
    input  logic [N_CTX-1:0] i_dispatch_busy,
    // close markers
    output logic o_mark_valid,
    input  logic i_mark_ready,
    output mark_cause_e o_mark_cause,
    output logic [CTX_W-1:0] o_mark_ctx,
    // restored rays
    output logic o_restore_valid,
    input  logic i_restore_ready,
    output payload_t o_restore_data,
    // saved rays
    input  logic i_save_valid,
    output logic o_save_ready,
    input  payload_t i_save_data,
    // AXI4 master
    output logic o_axi_awvalid,
    input  logic i_axi_awready,
    output logic [AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [7:0] o_axi_awlen,
    output logic [2:0] o_axi_awsize,
    output logic [1:0] o_axi_awburst,
    output logic [3:0] o_axi_awcache,
    output logic [2:0] o_axi_awprot,
    output logic o_axi_wvalid,
    input  logic i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic o_axi_wlast,
    input  logic i_axi_bvalid,
    output logic o_axi_bready,
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [1:0] i_axi_bresp,
    output logic o_axi_arvalid,
    input  logic i_axi_arready,
    output logic [AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [7:0] o_axi_arlen,
    output logic [2:0] o_axi_arsize,
    output logic [1:0] o_axi_arburst,
    output logic [3:0] o_axi_arcache,
    output logic [2:0] o_axi_arprot,
    input  logic i_axi_rvalid,
    output logic o_axi_rready,
    input  logic [AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [1:0] i_axi_rresp,
    input  logic i_axi_rlast,
    // status and events
    output logic o_save_busy,
    output logic o_restore_busy,
    output logic [RECORD_COUNT_W-1:0] o_save_records,
    output logic [RECORD_COUNT_W-1:0] o_restore_records,
    output logic [N_CTX-1:0] o_ev_abort_done,
    output logic [N_CTX-1:0] o_ev_save_done,
    output logic o_ev_restore_done,
    output logic o_ev_save_error,
    output logic o_ev_restore_error,
    output logic o_ev_cmd_error,
    output logic o_ev_saved
);

  // placeholder until the unit lands
  always_comb o_ctx_state = '{default: CTX_DISABLED};
  assign o_mark_valid = '0;
  assign o_mark_cause = MARK_FLUSH;
  assign o_mark_ctx = '0;
  assign o_restore_valid = '0;
  assign o_restore_data = '0;
  assign o_save_ready = '0;
  assign o_axi_awvalid = '0;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = '0;
  assign o_axi_awlen = '0;
  assign o_axi_awsize = '0;
  assign o_axi_awburst = '0;
  assign o_axi_awcache = '0;
  assign o_axi_awprot = '0;
  assign o_axi_wvalid = '0;
  assign o_axi_wdata = '0;
  assign o_axi_wstrb = '0;
  assign o_axi_wlast = '0;
  assign o_axi_bready = '0;
  assign o_axi_arvalid = '0;
  assign o_axi_arid = '0;
  assign o_axi_araddr = '0;
  assign o_axi_arlen = '0;
  assign o_axi_arsize = '0;
  assign o_axi_arburst = '0;
  assign o_axi_arcache = '0;
  assign o_axi_arprot = '0;
  assign o_axi_rready = '0;
  assign o_save_busy = '0;
  assign o_restore_busy = '0;
  assign o_save_records = '0;
  assign o_restore_records = '0;
  assign o_ev_abort_done = '0;
  assign o_ev_save_done = '0;
  assign o_ev_restore_done = '0;
  assign o_ev_save_error = '0;
  assign o_ev_restore_error = '0;
  assign o_ev_cmd_error = '0;
  assign o_ev_saved = '0;

endmodule
