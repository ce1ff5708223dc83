// Synthesized block with the testbench's observation points rebuilt from netlist nets
module tb_gate_rsu
  import ath_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_ray_tvalid,
    output logic                  o_ray_tready,
    input  logic [   TDATA_W-1:0] i_ray_tdata,
    input  logic [   TUSER_W-1:0] i_ray_tuser,
    output logic                  o_pkt_tvalid,
    input  logic                  i_pkt_tready,
    output logic [   TDATA_W-1:0] o_pkt_tdata,
    output logic [   TUSER_W-1:0] o_pkt_tuser,
    output logic                  o_pkt_tlast,
    input  logic                  i_hit_tvalid,
    output logic                  o_hit_tready,
    input  logic [HIT_DATA_W-1:0] i_hit_tdata,
    input  logic [HIT_USER_W-1:0] i_hit_tuser,
    output logic                  o_hitpkt_tvalid,
    input  logic                  i_hitpkt_tready,
    output logic [HIT_DATA_W-1:0] o_hitpkt_tdata,
    output logic [HIT_USER_W-1:0] o_hitpkt_tuser,
    output logic                  o_hitpkt_tlast,
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,
    output logic                  o_irq,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast
);

  ath_rsu u_netlist (.*);

  // Observation points
  logic                 rst_n_r;
  logic [COUNT_W-1:0]   free_count;
  logic [COUNT_W-1:0]   occupancy [N_CTX];
  logic                 ev_close;
  close_cause_e         ev_close_cause;
  logic                 sorted_valid;
  logic                 sorted_ready;
  sort_elem_t           sorted_data;
  logic [HIT_COUNT_W-1:0] hit_free_entries;
  logic [HIT_COUNT_W-1:0] hit_open_count;
  logic [HIT_COUNT_W-1:0] hit_drain_entries;
  logic [HIT_COUNT_W-1:0] hits_held [N_CTX];
  logic                 ev_hit_close;
  hit_close_e           ev_hit_close_cause;

  assign rst_n_r = u_netlist.rst_n_r;
  assign ev_close = u_netlist.ev_close;
  assign sorted_valid = u_netlist.sorted_valid;
  assign sorted_ready = u_netlist.sorted_ready;
  assign ev_hit_close = u_netlist.ev_hit_close;

  // Vectors are split into one net per bit. Yosys packs an unpacked array with element 0 at
  // the top, so context 0 is occupancy[47:36].
  assign free_count = {
      u_netlist.\free_count[11] , u_netlist.\free_count[10] , u_netlist.\free_count[9] ,
      u_netlist.\free_count[8] , u_netlist.\free_count[7] , u_netlist.\free_count[6] ,
      u_netlist.\free_count[5] , u_netlist.\free_count[4] , u_netlist.\free_count[3] ,
      u_netlist.\free_count[2] , u_netlist.\free_count[1] , u_netlist.\free_count[0] 
  };

  assign occupancy[0] = {
      u_netlist.\occupancy[47] , u_netlist.\occupancy[46] , u_netlist.\occupancy[45] ,
      u_netlist.\occupancy[44] , u_netlist.\occupancy[43] , u_netlist.\occupancy[42] ,
      u_netlist.\occupancy[41] , u_netlist.\occupancy[40] , u_netlist.\occupancy[39] ,
      u_netlist.\occupancy[38] , u_netlist.\occupancy[37] , u_netlist.\occupancy[36] 
  };

  assign occupancy[1] = {
      u_netlist.\occupancy[35] , u_netlist.\occupancy[34] , u_netlist.\occupancy[33] ,
      u_netlist.\occupancy[32] , u_netlist.\occupancy[31] , u_netlist.\occupancy[30] ,
      u_netlist.\occupancy[29] , u_netlist.\occupancy[28] , u_netlist.\occupancy[27] ,
      u_netlist.\occupancy[26] , u_netlist.\occupancy[25] , u_netlist.\occupancy[24] 
  };

  assign occupancy[2] = {
      u_netlist.\occupancy[23] , u_netlist.\occupancy[22] , u_netlist.\occupancy[21] ,
      u_netlist.\occupancy[20] , u_netlist.\occupancy[19] , u_netlist.\occupancy[18] ,
      u_netlist.\occupancy[17] , u_netlist.\occupancy[16] , u_netlist.\occupancy[15] ,
      u_netlist.\occupancy[14] , u_netlist.\occupancy[13] , u_netlist.\occupancy[12] 
  };

  assign occupancy[3] = {
      u_netlist.\occupancy[11] , u_netlist.\occupancy[10] , u_netlist.\occupancy[9] ,
      u_netlist.\occupancy[8] , u_netlist.\occupancy[7] , u_netlist.\occupancy[6] ,
      u_netlist.\occupancy[5] , u_netlist.\occupancy[4] , u_netlist.\occupancy[3] ,
      u_netlist.\occupancy[2] , u_netlist.\occupancy[1] , u_netlist.\occupancy[0] 
  };

  assign ev_close_cause = close_cause_e'({
      u_netlist.\ev_close_cause[2] , u_netlist.\ev_close_cause[1] , u_netlist.\ev_close_cause[0] 
  });

  assign sorted_data = sort_elem_t'({
      u_netlist.\sorted_data[46] , u_netlist.\sorted_data[45] , u_netlist.\sorted_data[44] ,
      u_netlist.\sorted_data[43] , u_netlist.\sorted_data[42] , u_netlist.\sorted_data[41] ,
      u_netlist.\sorted_data[40] , u_netlist.\sorted_data[39] , u_netlist.\sorted_data[38] ,
      u_netlist.\sorted_data[37] , u_netlist.\sorted_data[36] , u_netlist.\sorted_data[35] ,
      u_netlist.\sorted_data[34] , u_netlist.\sorted_data[33] , u_netlist.\sorted_data[32] ,
      u_netlist.\sorted_data[31] , u_netlist.\sorted_data[30] , u_netlist.\sorted_data[29] ,
      u_netlist.\sorted_data[28] , u_netlist.\sorted_data[27] , u_netlist.\sorted_data[26] ,
      u_netlist.\sorted_data[25] , u_netlist.\sorted_data[24] , u_netlist.\sorted_data[23] ,
      u_netlist.\sorted_data[22] , u_netlist.\sorted_data[21] , u_netlist.\sorted_data[20] ,
      u_netlist.\sorted_data[19] , u_netlist.\sorted_data[18] , u_netlist.\sorted_data[17] ,
      u_netlist.\sorted_data[16] , u_netlist.\sorted_data[15] , u_netlist.\sorted_data[14] ,
      u_netlist.\sorted_data[13] , u_netlist.\sorted_data[12] , u_netlist.\sorted_data[11] ,
      u_netlist.\sorted_data[10] , u_netlist.\sorted_data[9] , u_netlist.\sorted_data[8] ,
      u_netlist.\sorted_data[7] , u_netlist.\sorted_data[6] , u_netlist.\sorted_data[5] ,
      u_netlist.\sorted_data[4] , u_netlist.\sorted_data[3] , u_netlist.\sorted_data[2] ,
      u_netlist.\sorted_data[1] , u_netlist.\sorted_data[0] 
  });

  assign hit_free_entries = {
      u_netlist.\hit_free_entries[7] , u_netlist.\hit_free_entries[6] ,
      u_netlist.\hit_free_entries[5] , u_netlist.\hit_free_entries[4] ,
      u_netlist.\hit_free_entries[3] , u_netlist.\hit_free_entries[2] ,
      u_netlist.\hit_free_entries[1] , u_netlist.\hit_free_entries[0] 
  };

  assign hit_open_count = {
      u_netlist.\hit_open_count[7] , u_netlist.\hit_open_count[6] ,
      u_netlist.\hit_open_count[5] , u_netlist.\hit_open_count[4] ,
      u_netlist.\hit_open_count[3] , u_netlist.\hit_open_count[2] ,
      u_netlist.\hit_open_count[1] , u_netlist.\hit_open_count[0] 
  };

  assign hit_drain_entries = {
      u_netlist.\hit_drain_entries[7] , u_netlist.\hit_drain_entries[6] ,
      u_netlist.\hit_drain_entries[5] , u_netlist.\hit_drain_entries[4] ,
      u_netlist.\hit_drain_entries[3] , u_netlist.\hit_drain_entries[2] ,
      u_netlist.\hit_drain_entries[1] , u_netlist.\hit_drain_entries[0] 
  };

  // Context 0 of hits_held is at the top, as for occupancy
  assign hits_held[0] = {
      u_netlist.\hits_held[31] , u_netlist.\hits_held[30] ,
      u_netlist.\hits_held[29] , u_netlist.\hits_held[28] ,
      u_netlist.\hits_held[27] , u_netlist.\hits_held[26] ,
      u_netlist.\hits_held[25] , u_netlist.\hits_held[24] 
  };

  assign hits_held[1] = {
      u_netlist.\hits_held[23] , u_netlist.\hits_held[22] ,
      u_netlist.\hits_held[21] , u_netlist.\hits_held[20] ,
      u_netlist.\hits_held[19] , u_netlist.\hits_held[18] ,
      u_netlist.\hits_held[17] , u_netlist.\hits_held[16] 
  };

  assign hits_held[2] = {
      u_netlist.\hits_held[15] , u_netlist.\hits_held[14] ,
      u_netlist.\hits_held[13] , u_netlist.\hits_held[12] ,
      u_netlist.\hits_held[11] , u_netlist.\hits_held[10] ,
      u_netlist.\hits_held[9] , u_netlist.\hits_held[8] 
  };

  assign hits_held[3] = {
      u_netlist.\hits_held[7] , u_netlist.\hits_held[6] ,
      u_netlist.\hits_held[5] , u_netlist.\hits_held[4] ,
      u_netlist.\hits_held[3] , u_netlist.\hits_held[2] ,
      u_netlist.\hits_held[1] , u_netlist.\hits_held[0] 
  };

  assign ev_hit_close_cause = hit_close_e'({
      u_netlist.\ev_hit_close_cause[2] , u_netlist.\ev_hit_close_cause[1] ,
      u_netlist.\ev_hit_close_cause[0] 
  });

endmodule
