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
  ctx_state_e           ctx_state [N_CTX];
  logic                 ev_ray_in;
  logic                 ev_restored;
  logic                 ev_drop_in;
  logic                 kg_in_valid;
  logic                 kg_in_ready;
  kg_in_t               kg_in_data;
  logic                 kg_out_valid;
  logic                 kg_out_ready;
  kg_out_t              kg_out_data;
  logic                 byp_valid;
  logic                 byp_ready;
  byp_elem_t            byp_data;
  logic                 free_valid;
  slot_t                free_slot;
  logic                 hit_rd_valid;
  hit_rec_t             hit_rd_data;

  assign rst_n_r = u_netlist.rst_n_r;
  assign ev_close = u_netlist.ev_close;
  assign sorted_valid = u_netlist.sorted_valid;
  assign sorted_ready = u_netlist.sorted_ready;
  assign ev_hit_close = u_netlist.ev_hit_close;
  assign ev_ray_in = u_netlist.ev_ray_in;
  assign ev_restored = u_netlist.ev_restored;
  assign ev_drop_in = u_netlist.ev_drop_in;
  assign kg_in_valid = u_netlist.kg_in_valid;
  assign kg_in_ready = u_netlist.kg_in_ready;
  assign kg_out_valid = u_netlist.kg_out_valid;
  assign kg_out_ready = u_netlist.kg_out_ready;
  assign byp_valid = u_netlist.byp_valid;
  assign byp_ready = u_netlist.byp_ready;
  assign free_valid = u_netlist.free_valid;
  assign hit_rd_valid = u_netlist.hit_rd_valid;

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

  // Context 0 of hits_held is at the top, as for occupancy. HIT_HELD and STATUS put
  // context 0 at the bottom, so the register layout is no guide to the net order.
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

  // Context 0 of ctx_state is at the top too
  assign ctx_state[0] = ctx_state_e'({
      u_netlist.\ctx_state[7] , u_netlist.\ctx_state[6] 
  });

  assign ctx_state[1] = ctx_state_e'({
      u_netlist.\ctx_state[5] , u_netlist.\ctx_state[4] 
  });

  assign ctx_state[2] = ctx_state_e'({
      u_netlist.\ctx_state[3] , u_netlist.\ctx_state[2] 
  });

  assign ctx_state[3] = ctx_state_e'({
      u_netlist.\ctx_state[1] , u_netlist.\ctx_state[0] 
  });

`ifdef GATE_FP16
  // In the FP16 build the key floats come from the binary16 lanes of the ingest output stage,
  // widened by the model. Exponent bits 5 and 6 of a widened single are equal for every
  // binary16 value, so no proof on the netlist could tell apart the two nets that carry them.
  half_t kg_in_half [6];
  logic [16:0] kg_in_fields;

  assign kg_in_half[0] = half_t'({
      u_netlist.\store_wr_data[15] , u_netlist.\store_wr_data[14] , u_netlist.\store_wr_data[13] ,
      u_netlist.\store_wr_data[12] , u_netlist.\store_wr_data[11] , u_netlist.\store_wr_data[10] ,
      u_netlist.\store_wr_data[9] , u_netlist.\store_wr_data[8] , u_netlist.\store_wr_data[7] ,
      u_netlist.\store_wr_data[6] , u_netlist.\store_wr_data[5] , u_netlist.\store_wr_data[4] ,
      u_netlist.\store_wr_data[3] , u_netlist.\store_wr_data[2] , u_netlist.\store_wr_data[1] ,
      u_netlist.\store_wr_data[0] 
  });

  assign kg_in_half[1] = half_t'({
      u_netlist.\store_wr_data[31] , u_netlist.\store_wr_data[30] , u_netlist.\store_wr_data[29] ,
      u_netlist.\store_wr_data[28] , u_netlist.\store_wr_data[27] , u_netlist.\store_wr_data[26] ,
      u_netlist.\store_wr_data[25] , u_netlist.\store_wr_data[24] , u_netlist.\store_wr_data[23] ,
      u_netlist.\store_wr_data[22] , u_netlist.\store_wr_data[21] , u_netlist.\store_wr_data[20] ,
      u_netlist.\store_wr_data[19] , u_netlist.\store_wr_data[18] , u_netlist.\store_wr_data[17] ,
      u_netlist.\store_wr_data[16] 
  });

  assign kg_in_half[2] = half_t'({
      u_netlist.\store_wr_data[47] , u_netlist.\store_wr_data[46] , u_netlist.\store_wr_data[45] ,
      u_netlist.\store_wr_data[44] , u_netlist.\store_wr_data[43] , u_netlist.\store_wr_data[42] ,
      u_netlist.\store_wr_data[41] , u_netlist.\store_wr_data[40] , u_netlist.\store_wr_data[39] ,
      u_netlist.\store_wr_data[38] , u_netlist.\store_wr_data[37] , u_netlist.\store_wr_data[36] ,
      u_netlist.\store_wr_data[35] , u_netlist.\store_wr_data[34] , u_netlist.\store_wr_data[33] ,
      u_netlist.\store_wr_data[32] 
  });

  assign kg_in_half[3] = half_t'({
      u_netlist.\store_wr_data[63] , u_netlist.\store_wr_data[62] , u_netlist.\store_wr_data[61] ,
      u_netlist.\store_wr_data[60] , u_netlist.\store_wr_data[59] , u_netlist.\store_wr_data[58] ,
      u_netlist.\store_wr_data[57] , u_netlist.\store_wr_data[56] , u_netlist.\store_wr_data[55] ,
      u_netlist.\store_wr_data[54] , u_netlist.\store_wr_data[53] , u_netlist.\store_wr_data[52] ,
      u_netlist.\store_wr_data[51] , u_netlist.\store_wr_data[50] , u_netlist.\store_wr_data[49] ,
      u_netlist.\store_wr_data[48] 
  });

  assign kg_in_half[4] = half_t'({
      u_netlist.\store_wr_data[79] , u_netlist.\store_wr_data[78] , u_netlist.\store_wr_data[77] ,
      u_netlist.\store_wr_data[76] , u_netlist.\store_wr_data[75] , u_netlist.\store_wr_data[74] ,
      u_netlist.\store_wr_data[73] , u_netlist.\store_wr_data[72] , u_netlist.\store_wr_data[71] ,
      u_netlist.\store_wr_data[70] , u_netlist.\store_wr_data[69] , u_netlist.\store_wr_data[68] ,
      u_netlist.\store_wr_data[67] , u_netlist.\store_wr_data[66] , u_netlist.\store_wr_data[65] ,
      u_netlist.\store_wr_data[64] 
  });

  assign kg_in_half[5] = half_t'({
      u_netlist.\store_wr_data[95] , u_netlist.\store_wr_data[94] , u_netlist.\store_wr_data[93] ,
      u_netlist.\store_wr_data[92] , u_netlist.\store_wr_data[91] , u_netlist.\store_wr_data[90] ,
      u_netlist.\store_wr_data[89] , u_netlist.\store_wr_data[88] , u_netlist.\store_wr_data[87] ,
      u_netlist.\store_wr_data[86] , u_netlist.\store_wr_data[85] , u_netlist.\store_wr_data[84] ,
      u_netlist.\store_wr_data[83] , u_netlist.\store_wr_data[82] , u_netlist.\store_wr_data[81] ,
      u_netlist.\store_wr_data[80] 
  });

  assign kg_in_fields = {
      u_netlist.\kg_in_data[208] , u_netlist.\kg_in_data[207] , u_netlist.\kg_in_data[206] ,
      u_netlist.\kg_in_data[205] , u_netlist.\kg_in_data[204] , u_netlist.\kg_in_data[203] ,
      u_netlist.\kg_in_data[202] , u_netlist.\kg_in_data[201] , u_netlist.\kg_in_data[200] ,
      u_netlist.\kg_in_data[199] , u_netlist.\kg_in_data[198] , u_netlist.\kg_in_data[197] ,
      u_netlist.\kg_in_data[196] , u_netlist.\kg_in_data[195] , u_netlist.\kg_in_data[194] ,
      u_netlist.\kg_in_data[193] , u_netlist.\kg_in_data[192] 
  };

  always_comb begin
    kg_in_data = kg_in_t'({kg_in_fields, 192'(0)});
    kg_in_data.origin_x = tb_model_pkg::single_of(kg_in_half[LANE_ORIGIN_X]);
    kg_in_data.origin_y = tb_model_pkg::single_of(kg_in_half[LANE_ORIGIN_Y]);
    kg_in_data.origin_z = tb_model_pkg::single_of(kg_in_half[LANE_ORIGIN_Z]);
    kg_in_data.dir_x = tb_model_pkg::single_of(kg_in_half[LANE_DIR_X]);
    kg_in_data.dir_y = tb_model_pkg::single_of(kg_in_half[LANE_DIR_Y]);
    kg_in_data.dir_z = tb_model_pkg::single_of(kg_in_half[LANE_DIR_Z]);
  end

  // The netlist's own widening into the key pipeline must give the same floats in every cycle.
  // A net out of place here could only make this check fail, so the order proof leaves these
  // nets out.
  logic [191:0] kg_in_floats;

  assign kg_in_floats = {
      u_netlist.\kg_in_data[191] , u_netlist.\kg_in_data[190] , u_netlist.\kg_in_data[189] ,
      u_netlist.\kg_in_data[188] , u_netlist.\kg_in_data[187] , u_netlist.\kg_in_data[186] ,
      u_netlist.\kg_in_data[185] , u_netlist.\kg_in_data[184] , u_netlist.\kg_in_data[183] ,
      u_netlist.\kg_in_data[182] , u_netlist.\kg_in_data[181] , u_netlist.\kg_in_data[180] ,
      u_netlist.\kg_in_data[179] , u_netlist.\kg_in_data[178] , u_netlist.\kg_in_data[177] ,
      u_netlist.\kg_in_data[176] , u_netlist.\kg_in_data[175] , u_netlist.\kg_in_data[174] ,
      u_netlist.\kg_in_data[173] , u_netlist.\kg_in_data[172] , u_netlist.\kg_in_data[171] ,
      u_netlist.\kg_in_data[170] , u_netlist.\kg_in_data[169] , u_netlist.\kg_in_data[168] ,
      u_netlist.\kg_in_data[167] , u_netlist.\kg_in_data[166] , u_netlist.\kg_in_data[165] ,
      u_netlist.\kg_in_data[164] , u_netlist.\kg_in_data[163] , u_netlist.\kg_in_data[162] ,
      u_netlist.\kg_in_data[161] , u_netlist.\kg_in_data[160] , u_netlist.\kg_in_data[159] ,
      u_netlist.\kg_in_data[158] , u_netlist.\kg_in_data[157] , u_netlist.\kg_in_data[156] ,
      u_netlist.\kg_in_data[155] , u_netlist.\kg_in_data[154] , u_netlist.\kg_in_data[153] ,
      u_netlist.\kg_in_data[152] , u_netlist.\kg_in_data[151] , u_netlist.\kg_in_data[150] ,
      u_netlist.\kg_in_data[149] , u_netlist.\kg_in_data[148] , u_netlist.\kg_in_data[147] ,
      u_netlist.\kg_in_data[146] , u_netlist.\kg_in_data[145] , u_netlist.\kg_in_data[144] ,
      u_netlist.\kg_in_data[143] , u_netlist.\kg_in_data[142] , u_netlist.\kg_in_data[141] ,
      u_netlist.\kg_in_data[140] , u_netlist.\kg_in_data[139] , u_netlist.\kg_in_data[138] ,
      u_netlist.\kg_in_data[137] , u_netlist.\kg_in_data[136] , u_netlist.\kg_in_data[135] ,
      u_netlist.\kg_in_data[134] , u_netlist.\kg_in_data[133] , u_netlist.\kg_in_data[132] ,
      u_netlist.\kg_in_data[131] , u_netlist.\kg_in_data[130] , u_netlist.\kg_in_data[129] ,
      u_netlist.\kg_in_data[128] , u_netlist.\kg_in_data[127] , u_netlist.\kg_in_data[126] ,
      u_netlist.\kg_in_data[125] , u_netlist.\kg_in_data[124] , u_netlist.\kg_in_data[123] ,
      u_netlist.\kg_in_data[122] , u_netlist.\kg_in_data[121] , u_netlist.\kg_in_data[120] ,
      u_netlist.\kg_in_data[119] , u_netlist.\kg_in_data[118] , u_netlist.\kg_in_data[117] ,
      u_netlist.\kg_in_data[116] , u_netlist.\kg_in_data[115] , u_netlist.\kg_in_data[114] ,
      u_netlist.\kg_in_data[113] , u_netlist.\kg_in_data[112] , u_netlist.\kg_in_data[111] ,
      u_netlist.\kg_in_data[110] , u_netlist.\kg_in_data[109] , u_netlist.\kg_in_data[108] ,
      u_netlist.\kg_in_data[107] , u_netlist.\kg_in_data[106] , u_netlist.\kg_in_data[105] ,
      u_netlist.\kg_in_data[104] , u_netlist.\kg_in_data[103] , u_netlist.\kg_in_data[102] ,
      u_netlist.\kg_in_data[101] , u_netlist.\kg_in_data[100] , u_netlist.\kg_in_data[99] ,
      u_netlist.\kg_in_data[98] , u_netlist.\kg_in_data[97] , u_netlist.\kg_in_data[96] ,
      u_netlist.\kg_in_data[95] , u_netlist.\kg_in_data[94] , u_netlist.\kg_in_data[93] ,
      u_netlist.\kg_in_data[92] , u_netlist.\kg_in_data[91] , u_netlist.\kg_in_data[90] ,
      u_netlist.\kg_in_data[89] , u_netlist.\kg_in_data[88] , u_netlist.\kg_in_data[87] ,
      u_netlist.\kg_in_data[86] , u_netlist.\kg_in_data[85] , u_netlist.\kg_in_data[84] ,
      u_netlist.\kg_in_data[83] , u_netlist.\kg_in_data[82] , u_netlist.\kg_in_data[81] ,
      u_netlist.\kg_in_data[80] , u_netlist.\kg_in_data[79] , u_netlist.\kg_in_data[78] ,
      u_netlist.\kg_in_data[77] , u_netlist.\kg_in_data[76] , u_netlist.\kg_in_data[75] ,
      u_netlist.\kg_in_data[74] , u_netlist.\kg_in_data[73] , u_netlist.\kg_in_data[72] ,
      u_netlist.\kg_in_data[71] , u_netlist.\kg_in_data[70] , u_netlist.\kg_in_data[69] ,
      u_netlist.\kg_in_data[68] , u_netlist.\kg_in_data[67] , u_netlist.\kg_in_data[66] ,
      u_netlist.\kg_in_data[65] , u_netlist.\kg_in_data[64] , u_netlist.\kg_in_data[63] ,
      u_netlist.\kg_in_data[62] , u_netlist.\kg_in_data[61] , u_netlist.\kg_in_data[60] ,
      u_netlist.\kg_in_data[59] , u_netlist.\kg_in_data[58] , u_netlist.\kg_in_data[57] ,
      u_netlist.\kg_in_data[56] , u_netlist.\kg_in_data[55] , u_netlist.\kg_in_data[54] ,
      u_netlist.\kg_in_data[53] , u_netlist.\kg_in_data[52] , u_netlist.\kg_in_data[51] ,
      u_netlist.\kg_in_data[50] , u_netlist.\kg_in_data[49] , u_netlist.\kg_in_data[48] ,
      u_netlist.\kg_in_data[47] , u_netlist.\kg_in_data[46] , u_netlist.\kg_in_data[45] ,
      u_netlist.\kg_in_data[44] , u_netlist.\kg_in_data[43] , u_netlist.\kg_in_data[42] ,
      u_netlist.\kg_in_data[41] , u_netlist.\kg_in_data[40] , u_netlist.\kg_in_data[39] ,
      u_netlist.\kg_in_data[38] , u_netlist.\kg_in_data[37] , u_netlist.\kg_in_data[36] ,
      u_netlist.\kg_in_data[35] , u_netlist.\kg_in_data[34] , u_netlist.\kg_in_data[33] ,
      u_netlist.\kg_in_data[32] , u_netlist.\kg_in_data[31] , u_netlist.\kg_in_data[30] ,
      u_netlist.\kg_in_data[29] , u_netlist.\kg_in_data[28] , u_netlist.\kg_in_data[27] ,
      u_netlist.\kg_in_data[26] , u_netlist.\kg_in_data[25] , u_netlist.\kg_in_data[24] ,
      u_netlist.\kg_in_data[23] , u_netlist.\kg_in_data[22] , u_netlist.\kg_in_data[21] ,
      u_netlist.\kg_in_data[20] , u_netlist.\kg_in_data[19] , u_netlist.\kg_in_data[18] ,
      u_netlist.\kg_in_data[17] , u_netlist.\kg_in_data[16] , u_netlist.\kg_in_data[15] ,
      u_netlist.\kg_in_data[14] , u_netlist.\kg_in_data[13] , u_netlist.\kg_in_data[12] ,
      u_netlist.\kg_in_data[11] , u_netlist.\kg_in_data[10] , u_netlist.\kg_in_data[9] ,
      u_netlist.\kg_in_data[8] , u_netlist.\kg_in_data[7] , u_netlist.\kg_in_data[6] ,
      u_netlist.\kg_in_data[5] , u_netlist.\kg_in_data[4] , u_netlist.\kg_in_data[3] ,
      u_netlist.\kg_in_data[2] , u_netlist.\kg_in_data[1] , u_netlist.\kg_in_data[0] 
  };

  always @(negedge i_clk) begin
    if (kg_in_floats != kg_in_data[191:0])
      $fatal(1, "gate: the netlist widens the key floats to 0x%048h, the model to 0x%048h",
             kg_in_floats, kg_in_data[191:0]);
  end
`else
  assign kg_in_data = kg_in_t'({
      u_netlist.\kg_in_data[208] , u_netlist.\kg_in_data[207] , u_netlist.\kg_in_data[206] ,
      u_netlist.\kg_in_data[205] , u_netlist.\kg_in_data[204] , u_netlist.\kg_in_data[203] ,
      u_netlist.\kg_in_data[202] , u_netlist.\kg_in_data[201] , u_netlist.\kg_in_data[200] ,
      u_netlist.\kg_in_data[199] , u_netlist.\kg_in_data[198] , u_netlist.\kg_in_data[197] ,
      u_netlist.\kg_in_data[196] , u_netlist.\kg_in_data[195] , u_netlist.\kg_in_data[194] ,
      u_netlist.\kg_in_data[193] , u_netlist.\kg_in_data[192] , u_netlist.\kg_in_data[191] ,
      u_netlist.\kg_in_data[190] , u_netlist.\kg_in_data[189] , u_netlist.\kg_in_data[188] ,
      u_netlist.\kg_in_data[187] , u_netlist.\kg_in_data[186] , u_netlist.\kg_in_data[185] ,
      u_netlist.\kg_in_data[184] , u_netlist.\kg_in_data[183] , u_netlist.\kg_in_data[182] ,
      u_netlist.\kg_in_data[181] , u_netlist.\kg_in_data[180] , u_netlist.\kg_in_data[179] ,
      u_netlist.\kg_in_data[178] , u_netlist.\kg_in_data[177] , u_netlist.\kg_in_data[176] ,
      u_netlist.\kg_in_data[175] , u_netlist.\kg_in_data[174] , u_netlist.\kg_in_data[173] ,
      u_netlist.\kg_in_data[172] , u_netlist.\kg_in_data[171] , u_netlist.\kg_in_data[170] ,
      u_netlist.\kg_in_data[169] , u_netlist.\kg_in_data[168] , u_netlist.\kg_in_data[167] ,
      u_netlist.\kg_in_data[166] , u_netlist.\kg_in_data[165] , u_netlist.\kg_in_data[164] ,
      u_netlist.\kg_in_data[163] , u_netlist.\kg_in_data[162] , u_netlist.\kg_in_data[161] ,
      u_netlist.\kg_in_data[160] , u_netlist.\kg_in_data[159] , u_netlist.\kg_in_data[158] ,
      u_netlist.\kg_in_data[157] , u_netlist.\kg_in_data[156] , u_netlist.\kg_in_data[155] ,
      u_netlist.\kg_in_data[154] , u_netlist.\kg_in_data[153] , u_netlist.\kg_in_data[152] ,
      u_netlist.\kg_in_data[151] , u_netlist.\kg_in_data[150] , u_netlist.\kg_in_data[149] ,
      u_netlist.\kg_in_data[148] , u_netlist.\kg_in_data[147] , u_netlist.\kg_in_data[146] ,
      u_netlist.\kg_in_data[145] , u_netlist.\kg_in_data[144] , u_netlist.\kg_in_data[143] ,
      u_netlist.\kg_in_data[142] , u_netlist.\kg_in_data[141] , u_netlist.\kg_in_data[140] ,
      u_netlist.\kg_in_data[139] , u_netlist.\kg_in_data[138] , u_netlist.\kg_in_data[137] ,
      u_netlist.\kg_in_data[136] , u_netlist.\kg_in_data[135] , u_netlist.\kg_in_data[134] ,
      u_netlist.\kg_in_data[133] , u_netlist.\kg_in_data[132] , u_netlist.\kg_in_data[131] ,
      u_netlist.\kg_in_data[130] , u_netlist.\kg_in_data[129] , u_netlist.\kg_in_data[128] ,
      u_netlist.\kg_in_data[127] , u_netlist.\kg_in_data[126] , u_netlist.\kg_in_data[125] ,
      u_netlist.\kg_in_data[124] , u_netlist.\kg_in_data[123] , u_netlist.\kg_in_data[122] ,
      u_netlist.\kg_in_data[121] , u_netlist.\kg_in_data[120] , u_netlist.\kg_in_data[119] ,
      u_netlist.\kg_in_data[118] , u_netlist.\kg_in_data[117] , u_netlist.\kg_in_data[116] ,
      u_netlist.\kg_in_data[115] , u_netlist.\kg_in_data[114] , u_netlist.\kg_in_data[113] ,
      u_netlist.\kg_in_data[112] , u_netlist.\kg_in_data[111] , u_netlist.\kg_in_data[110] ,
      u_netlist.\kg_in_data[109] , u_netlist.\kg_in_data[108] , u_netlist.\kg_in_data[107] ,
      u_netlist.\kg_in_data[106] , u_netlist.\kg_in_data[105] , u_netlist.\kg_in_data[104] ,
      u_netlist.\kg_in_data[103] , u_netlist.\kg_in_data[102] , u_netlist.\kg_in_data[101] ,
      u_netlist.\kg_in_data[100] , u_netlist.\kg_in_data[99] , u_netlist.\kg_in_data[98] ,
      u_netlist.\kg_in_data[97] , u_netlist.\kg_in_data[96] , u_netlist.\kg_in_data[95] ,
      u_netlist.\kg_in_data[94] , u_netlist.\kg_in_data[93] , u_netlist.\kg_in_data[92] ,
      u_netlist.\kg_in_data[91] , u_netlist.\kg_in_data[90] , u_netlist.\kg_in_data[89] ,
      u_netlist.\kg_in_data[88] , u_netlist.\kg_in_data[87] , u_netlist.\kg_in_data[86] ,
      u_netlist.\kg_in_data[85] , u_netlist.\kg_in_data[84] , u_netlist.\kg_in_data[83] ,
      u_netlist.\kg_in_data[82] , u_netlist.\kg_in_data[81] , u_netlist.\kg_in_data[80] ,
      u_netlist.\kg_in_data[79] , u_netlist.\kg_in_data[78] , u_netlist.\kg_in_data[77] ,
      u_netlist.\kg_in_data[76] , u_netlist.\kg_in_data[75] , u_netlist.\kg_in_data[74] ,
      u_netlist.\kg_in_data[73] , u_netlist.\kg_in_data[72] , u_netlist.\kg_in_data[71] ,
      u_netlist.\kg_in_data[70] , u_netlist.\kg_in_data[69] , u_netlist.\kg_in_data[68] ,
      u_netlist.\kg_in_data[67] , u_netlist.\kg_in_data[66] , u_netlist.\kg_in_data[65] ,
      u_netlist.\kg_in_data[64] , u_netlist.\kg_in_data[63] , u_netlist.\kg_in_data[62] ,
      u_netlist.\kg_in_data[61] , u_netlist.\kg_in_data[60] , u_netlist.\kg_in_data[59] ,
      u_netlist.\kg_in_data[58] , u_netlist.\kg_in_data[57] , u_netlist.\kg_in_data[56] ,
      u_netlist.\kg_in_data[55] , u_netlist.\kg_in_data[54] , u_netlist.\kg_in_data[53] ,
      u_netlist.\kg_in_data[52] , u_netlist.\kg_in_data[51] , u_netlist.\kg_in_data[50] ,
      u_netlist.\kg_in_data[49] , u_netlist.\kg_in_data[48] , u_netlist.\kg_in_data[47] ,
      u_netlist.\kg_in_data[46] , u_netlist.\kg_in_data[45] , u_netlist.\kg_in_data[44] ,
      u_netlist.\kg_in_data[43] , u_netlist.\kg_in_data[42] , u_netlist.\kg_in_data[41] ,
      u_netlist.\kg_in_data[40] , u_netlist.\kg_in_data[39] , u_netlist.\kg_in_data[38] ,
      u_netlist.\kg_in_data[37] , u_netlist.\kg_in_data[36] , u_netlist.\kg_in_data[35] ,
      u_netlist.\kg_in_data[34] , u_netlist.\kg_in_data[33] , u_netlist.\kg_in_data[32] ,
      u_netlist.\kg_in_data[31] , u_netlist.\kg_in_data[30] , u_netlist.\kg_in_data[29] ,
      u_netlist.\kg_in_data[28] , u_netlist.\kg_in_data[27] , u_netlist.\kg_in_data[26] ,
      u_netlist.\kg_in_data[25] , u_netlist.\kg_in_data[24] , u_netlist.\kg_in_data[23] ,
      u_netlist.\kg_in_data[22] , u_netlist.\kg_in_data[21] , u_netlist.\kg_in_data[20] ,
      u_netlist.\kg_in_data[19] , u_netlist.\kg_in_data[18] , u_netlist.\kg_in_data[17] ,
      u_netlist.\kg_in_data[16] , u_netlist.\kg_in_data[15] , u_netlist.\kg_in_data[14] ,
      u_netlist.\kg_in_data[13] , u_netlist.\kg_in_data[12] , u_netlist.\kg_in_data[11] ,
      u_netlist.\kg_in_data[10] , u_netlist.\kg_in_data[9] , u_netlist.\kg_in_data[8] ,
      u_netlist.\kg_in_data[7] , u_netlist.\kg_in_data[6] , u_netlist.\kg_in_data[5] ,
      u_netlist.\kg_in_data[4] , u_netlist.\kg_in_data[3] , u_netlist.\kg_in_data[2] ,
      u_netlist.\kg_in_data[1] , u_netlist.\kg_in_data[0] 
  });
`endif

  assign kg_out_data = kg_out_t'({
      u_netlist.\kg_out_data[51] , u_netlist.\kg_out_data[50] , u_netlist.\kg_out_data[49] ,
      u_netlist.\kg_out_data[48] , u_netlist.\kg_out_data[47] , u_netlist.\kg_out_data[46] ,
      u_netlist.\kg_out_data[45] , u_netlist.\kg_out_data[44] , u_netlist.\kg_out_data[43] ,
      u_netlist.\kg_out_data[42] , u_netlist.\kg_out_data[41] , u_netlist.\kg_out_data[40] ,
      u_netlist.\kg_out_data[39] , u_netlist.\kg_out_data[38] , u_netlist.\kg_out_data[37] ,
      u_netlist.\kg_out_data[36] , u_netlist.\kg_out_data[35] , u_netlist.\kg_out_data[34] ,
      u_netlist.\kg_out_data[33] , u_netlist.\kg_out_data[32] , u_netlist.\kg_out_data[31] ,
      u_netlist.\kg_out_data[30] , u_netlist.\kg_out_data[29] , u_netlist.\kg_out_data[28] ,
      u_netlist.\kg_out_data[27] , u_netlist.\kg_out_data[26] , u_netlist.\kg_out_data[25] ,
      u_netlist.\kg_out_data[24] , u_netlist.\kg_out_data[23] , u_netlist.\kg_out_data[22] ,
      u_netlist.\kg_out_data[21] , u_netlist.\kg_out_data[20] , u_netlist.\kg_out_data[19] ,
      u_netlist.\kg_out_data[18] , u_netlist.\kg_out_data[17] , u_netlist.\kg_out_data[16] ,
      u_netlist.\kg_out_data[15] , u_netlist.\kg_out_data[14] , u_netlist.\kg_out_data[13] ,
      u_netlist.\kg_out_data[12] , u_netlist.\kg_out_data[11] , u_netlist.\kg_out_data[10] ,
      u_netlist.\kg_out_data[9] , u_netlist.\kg_out_data[8] , u_netlist.\kg_out_data[7] ,
      u_netlist.\kg_out_data[6] , u_netlist.\kg_out_data[5] , u_netlist.\kg_out_data[4] ,
      u_netlist.\kg_out_data[3] , u_netlist.\kg_out_data[2] , u_netlist.\kg_out_data[1] ,
      u_netlist.\kg_out_data[0] 
  });

  assign byp_data = byp_elem_t'({
      u_netlist.\byp_data[15] , u_netlist.\byp_data[14] , u_netlist.\byp_data[13] ,
      u_netlist.\byp_data[12] , u_netlist.\byp_data[11] , u_netlist.\byp_data[10] ,
      u_netlist.\byp_data[9] , u_netlist.\byp_data[8] , u_netlist.\byp_data[7] ,
      u_netlist.\byp_data[6] , u_netlist.\byp_data[5] , u_netlist.\byp_data[4] ,
      u_netlist.\byp_data[3] , u_netlist.\byp_data[2] , u_netlist.\byp_data[1] ,
      u_netlist.\byp_data[0] 
  });

  assign free_slot = slot_t'({
      u_netlist.\free_slot[10] , u_netlist.\free_slot[9] , u_netlist.\free_slot[8] ,
      u_netlist.\free_slot[7] , u_netlist.\free_slot[6] , u_netlist.\free_slot[5] ,
      u_netlist.\free_slot[4] , u_netlist.\free_slot[3] , u_netlist.\free_slot[2] ,
      u_netlist.\free_slot[1] , u_netlist.\free_slot[0] 
  });

  assign hit_rd_data = hit_rec_t'({
      u_netlist.\hit_rd_data[169] , u_netlist.\hit_rd_data[168] , u_netlist.\hit_rd_data[167] ,
      u_netlist.\hit_rd_data[166] , u_netlist.\hit_rd_data[165] , u_netlist.\hit_rd_data[164] ,
      u_netlist.\hit_rd_data[163] , u_netlist.\hit_rd_data[162] , u_netlist.\hit_rd_data[161] ,
      u_netlist.\hit_rd_data[160] , u_netlist.\hit_rd_data[159] , u_netlist.\hit_rd_data[158] ,
      u_netlist.\hit_rd_data[157] , u_netlist.\hit_rd_data[156] , u_netlist.\hit_rd_data[155] ,
      u_netlist.\hit_rd_data[154] , u_netlist.\hit_rd_data[153] , u_netlist.\hit_rd_data[152] ,
      u_netlist.\hit_rd_data[151] , u_netlist.\hit_rd_data[150] , u_netlist.\hit_rd_data[149] ,
      u_netlist.\hit_rd_data[148] , u_netlist.\hit_rd_data[147] , u_netlist.\hit_rd_data[146] ,
      u_netlist.\hit_rd_data[145] , u_netlist.\hit_rd_data[144] , u_netlist.\hit_rd_data[143] ,
      u_netlist.\hit_rd_data[142] , u_netlist.\hit_rd_data[141] , u_netlist.\hit_rd_data[140] ,
      u_netlist.\hit_rd_data[139] , u_netlist.\hit_rd_data[138] , u_netlist.\hit_rd_data[137] ,
      u_netlist.\hit_rd_data[136] , u_netlist.\hit_rd_data[135] , u_netlist.\hit_rd_data[134] ,
      u_netlist.\hit_rd_data[133] , u_netlist.\hit_rd_data[132] , u_netlist.\hit_rd_data[131] ,
      u_netlist.\hit_rd_data[130] , u_netlist.\hit_rd_data[129] , u_netlist.\hit_rd_data[128] ,
      u_netlist.\hit_rd_data[127] , u_netlist.\hit_rd_data[126] , u_netlist.\hit_rd_data[125] ,
      u_netlist.\hit_rd_data[124] , u_netlist.\hit_rd_data[123] , u_netlist.\hit_rd_data[122] ,
      u_netlist.\hit_rd_data[121] , u_netlist.\hit_rd_data[120] , u_netlist.\hit_rd_data[119] ,
      u_netlist.\hit_rd_data[118] , u_netlist.\hit_rd_data[117] , u_netlist.\hit_rd_data[116] ,
      u_netlist.\hit_rd_data[115] , u_netlist.\hit_rd_data[114] , u_netlist.\hit_rd_data[113] ,
      u_netlist.\hit_rd_data[112] , u_netlist.\hit_rd_data[111] , u_netlist.\hit_rd_data[110] ,
      u_netlist.\hit_rd_data[109] , u_netlist.\hit_rd_data[108] , u_netlist.\hit_rd_data[107] ,
      u_netlist.\hit_rd_data[106] , u_netlist.\hit_rd_data[105] , u_netlist.\hit_rd_data[104] ,
      u_netlist.\hit_rd_data[103] , u_netlist.\hit_rd_data[102] , u_netlist.\hit_rd_data[101] ,
      u_netlist.\hit_rd_data[100] , u_netlist.\hit_rd_data[99] , u_netlist.\hit_rd_data[98] ,
      u_netlist.\hit_rd_data[97] , u_netlist.\hit_rd_data[96] , u_netlist.\hit_rd_data[95] ,
      u_netlist.\hit_rd_data[94] , u_netlist.\hit_rd_data[93] , u_netlist.\hit_rd_data[92] ,
      u_netlist.\hit_rd_data[91] , u_netlist.\hit_rd_data[90] , u_netlist.\hit_rd_data[89] ,
      u_netlist.\hit_rd_data[88] , u_netlist.\hit_rd_data[87] , u_netlist.\hit_rd_data[86] ,
      u_netlist.\hit_rd_data[85] , u_netlist.\hit_rd_data[84] , u_netlist.\hit_rd_data[83] ,
      u_netlist.\hit_rd_data[82] , u_netlist.\hit_rd_data[81] , u_netlist.\hit_rd_data[80] ,
      u_netlist.\hit_rd_data[79] , u_netlist.\hit_rd_data[78] , u_netlist.\hit_rd_data[77] ,
      u_netlist.\hit_rd_data[76] , u_netlist.\hit_rd_data[75] , u_netlist.\hit_rd_data[74] ,
      u_netlist.\hit_rd_data[73] , u_netlist.\hit_rd_data[72] , u_netlist.\hit_rd_data[71] ,
      u_netlist.\hit_rd_data[70] , u_netlist.\hit_rd_data[69] , u_netlist.\hit_rd_data[68] ,
      u_netlist.\hit_rd_data[67] , u_netlist.\hit_rd_data[66] , u_netlist.\hit_rd_data[65] ,
      u_netlist.\hit_rd_data[64] , u_netlist.\hit_rd_data[63] , u_netlist.\hit_rd_data[62] ,
      u_netlist.\hit_rd_data[61] , u_netlist.\hit_rd_data[60] , u_netlist.\hit_rd_data[59] ,
      u_netlist.\hit_rd_data[58] , u_netlist.\hit_rd_data[57] , u_netlist.\hit_rd_data[56] ,
      u_netlist.\hit_rd_data[55] , u_netlist.\hit_rd_data[54] , u_netlist.\hit_rd_data[53] ,
      u_netlist.\hit_rd_data[52] , u_netlist.\hit_rd_data[51] , u_netlist.\hit_rd_data[50] ,
      u_netlist.\hit_rd_data[49] , u_netlist.\hit_rd_data[48] , u_netlist.\hit_rd_data[47] ,
      u_netlist.\hit_rd_data[46] , u_netlist.\hit_rd_data[45] , u_netlist.\hit_rd_data[44] ,
      u_netlist.\hit_rd_data[43] , u_netlist.\hit_rd_data[42] , u_netlist.\hit_rd_data[41] ,
      u_netlist.\hit_rd_data[40] , u_netlist.\hit_rd_data[39] , u_netlist.\hit_rd_data[38] ,
      u_netlist.\hit_rd_data[37] , u_netlist.\hit_rd_data[36] , u_netlist.\hit_rd_data[35] ,
      u_netlist.\hit_rd_data[34] , u_netlist.\hit_rd_data[33] , u_netlist.\hit_rd_data[32] ,
      u_netlist.\hit_rd_data[31] , u_netlist.\hit_rd_data[30] , u_netlist.\hit_rd_data[29] ,
      u_netlist.\hit_rd_data[28] , u_netlist.\hit_rd_data[27] , u_netlist.\hit_rd_data[26] ,
      u_netlist.\hit_rd_data[25] , u_netlist.\hit_rd_data[24] , u_netlist.\hit_rd_data[23] ,
      u_netlist.\hit_rd_data[22] , u_netlist.\hit_rd_data[21] , u_netlist.\hit_rd_data[20] ,
      u_netlist.\hit_rd_data[19] , u_netlist.\hit_rd_data[18] , u_netlist.\hit_rd_data[17] ,
      u_netlist.\hit_rd_data[16] , u_netlist.\hit_rd_data[15] , u_netlist.\hit_rd_data[14] ,
      u_netlist.\hit_rd_data[13] , u_netlist.\hit_rd_data[12] , u_netlist.\hit_rd_data[11] ,
      u_netlist.\hit_rd_data[10] , u_netlist.\hit_rd_data[9] , u_netlist.\hit_rd_data[8] ,
      u_netlist.\hit_rd_data[7] , u_netlist.\hit_rd_data[6] , u_netlist.\hit_rd_data[5] ,
      u_netlist.\hit_rd_data[4] , u_netlist.\hit_rd_data[3] , u_netlist.\hit_rd_data[2] ,
      u_netlist.\hit_rd_data[1] , u_netlist.\hit_rd_data[0] 
  });

endmodule
