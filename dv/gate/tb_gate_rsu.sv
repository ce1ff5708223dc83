// Synthesized block with the testbench's observation points read at unit ports
module tb_gate_rsu
  import ath_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_ray_tvalid,
    output logic                  o_ray_tready,
    input  logic [   TDATA_W-1:0] i_ray_tdata,
    input  logic [   TUSER_W-1:0] i_ray_tuser,
    input  logic                  i_ray1_tvalid,
    output logic                  o_ray1_tready,
    input  logic [   TDATA_W-1:0] i_ray1_tdata,
    input  logic [   TUSER_W-1:0] i_ray1_tuser,
    output logic                  o_pkt_tvalid,
    input  logic                  i_pkt_tready,
    output logic [   TDATA_W-1:0] o_pkt_tdata,
    output logic [   TUSER_W-1:0] o_pkt_tuser,
    output logic                  o_pkt_tlast,
    output logic                  o_pkt_tdest,
    input  logic                  i_hit_tvalid,
    output logic                  o_hit_tready,
    input  logic [HIT_DATA_W-1:0] i_hit_tdata,
    input  logic [HIT_USER_W-1:0] i_hit_tuser,
    output logic                  o_hitpkt_tvalid,
    input  logic                  i_hitpkt_tready,
    output logic [HIT_DATA_W-1:0] o_hitpkt_tdata,
    output logic [HIT_USER_W-1:0] o_hitpkt_tuser,
    output logic                  o_hitpkt_tlast,
    output logic                  o_hitpkt_tdest,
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
  logic                   rst_n_r;
  logic [COUNT_W-1:0]     free_count;
  logic [COUNT_W-1:0]     occupancy         [N_CTX];
  logic                   ev_close;
  close_cause_e           ev_close_cause;
  logic                   sorted_valid;
  logic                   sorted_ready;
  sort_elem_t             sorted_data;
  logic [HIT_COUNT_W-1:0] hit_free_entries;
  logic [HIT_COUNT_W-1:0] hit_open_count;
  logic [HIT_COUNT_W-1:0] hit_drain_entries;
  logic [HIT_COUNT_W-1:0] hits_held         [N_CTX];
  logic                   ev_hit_close;
  hit_close_e             ev_hit_close_cause;
  ctx_state_e             ctx_state         [N_CTX];
  logic                   ev_ray_in;
  logic                   ev_restored;
  logic                   ev_drop_in;
  logic [N_INGEST_HEADS-1:0] in_move;
  logic                   kg_in_valid;
  logic                   kg_in_ready;
  kg_in_t                 kg_in_data;
  logic                   kg_out_valid;
  logic                   kg_out_ready;
  kg_out_t                kg_out_data;
  logic                   byp_valid;
  logic                   byp_ready;
  byp_elem_t              byp_data;
  logic                   free_valid;
  slot_t                  free_slot;
  logic                   hit_rd_valid;
  hit_rec_t               hit_rd_data;

  // Every point is read at a port of a unit that the netlist keeps as a module of its own.
  // Synthesis keeps a module's ports whole, so each vector has the bit order of its
  // declaration in the RTL and needs no mapping of single nets.
  assign rst_n_r            = u_netlist.u_keygen.i_rst_n;

  assign free_count         = u_netlist.u_ingest.o_free_count;
  assign ev_ray_in          = u_netlist.u_ingest.o_ev_ray_in;
  assign ev_restored        = u_netlist.u_ingest.o_ev_restored;
  assign ev_drop_in         = u_netlist.u_ingest.o_ev_drop;
  assign in_move            = u_netlist.u_ingest.o_ev_move;

  assign kg_in_valid        = u_netlist.u_keygen.i_valid;
  assign kg_in_ready        = u_netlist.u_keygen.o_ready;
  assign kg_in_data         = kg_in_t'(u_netlist.u_keygen.i_data);
  assign kg_out_valid       = u_netlist.u_keygen.o_valid;
  assign kg_out_ready       = u_netlist.u_keygen.i_ready;
  assign kg_out_data        = kg_out_t'(u_netlist.u_keygen.o_data);

  assign ev_close           = u_netlist.u_batch.o_ev_close;
  assign ev_close_cause     = close_cause_e'(u_netlist.u_batch.o_ev_close_cause);

  assign sorted_valid       = u_netlist.u_dispatch.i_sort_valid;
  assign sorted_ready       = u_netlist.u_dispatch.o_sort_ready;
  assign sorted_data        = sort_elem_t'(u_netlist.u_dispatch.i_sort_data);
  assign byp_valid          = u_netlist.u_dispatch.i_byp_valid;
  assign byp_ready          = u_netlist.u_dispatch.o_byp_ready;
  assign byp_data           = byp_elem_t'(u_netlist.u_dispatch.i_byp_data);
  assign free_valid         = u_netlist.u_dispatch.o_free_valid;
  assign free_slot          = slot_t'(u_netlist.u_dispatch.o_free_slot);

  assign hit_free_entries   = u_netlist.u_hit_gather.o_free_entries;
  assign hit_open_count     = u_netlist.u_hit_gather.o_open_count;
  assign ev_hit_close       = u_netlist.u_hit_gather.o_ev_close;
  assign ev_hit_close_cause = hit_close_e'(u_netlist.u_hit_gather.o_ev_close_cause);

  assign hit_drain_entries  = u_netlist.u_hit_drain.o_entries;
  assign hit_rd_valid       = u_netlist.u_hit_drain.o_rd_valid;
  assign hit_rd_data        = hit_rec_t'(u_netlist.u_hit_drain.i_rd_data);

  // An unpacked array port is flattened into one vector with element 0 in its top bits
  localparam int STATE_W = $bits(ctx_state_e);

  for (genvar ctx = 0; ctx < N_CTX; ctx++) begin : g_ctx
    localparam int POSITION = N_CTX - 1 - ctx;

    assign occupancy[ctx] = u_netlist.u_ingest.o_occupancy[POSITION*COUNT_W+:COUNT_W];
    assign hits_held[ctx] = u_netlist.u_hit_gather.o_held[POSITION*HIT_COUNT_W+:HIT_COUNT_W];
    assign ctx_state[ctx] =
        ctx_state_e'(u_netlist.u_dispatch.i_ctx_state[POSITION*STATE_W+:STATE_W]);
  end

  // A port of another width would be cut or padded without a warning
  function automatic void check_width(string name, int netlist, int expected);
    if (netlist != expected)
      $fatal(1, "gate: %s is %0d bits wide in the netlist, %0d expected", name, netlist,
             expected);
  endfunction

  initial begin
    check_width("free_count", $bits(u_netlist.u_ingest.o_free_count), COUNT_W);
    check_width("occupancy", $bits(u_netlist.u_ingest.o_occupancy), N_CTX * COUNT_W);
    check_width("in_move", $bits(u_netlist.u_ingest.o_ev_move), N_INGEST_HEADS);
    check_width("kg_in_data", $bits(u_netlist.u_keygen.i_data), $bits(kg_in_t));
    check_width("kg_out_data", $bits(u_netlist.u_keygen.o_data), $bits(kg_out_t));
    check_width("ev_close_cause", $bits(u_netlist.u_batch.o_ev_close_cause),
                $bits(close_cause_e));
    check_width("sorted_data", $bits(u_netlist.u_dispatch.i_sort_data), $bits(sort_elem_t));
    check_width("byp_data", $bits(u_netlist.u_dispatch.i_byp_data), $bits(byp_elem_t));
    check_width("free_slot", $bits(u_netlist.u_dispatch.o_free_slot), $bits(slot_t));
    check_width("ctx_state", $bits(u_netlist.u_dispatch.i_ctx_state), N_CTX * STATE_W);
    check_width("hit_free_entries", $bits(u_netlist.u_hit_gather.o_free_entries), HIT_COUNT_W);
    check_width("hit_open_count", $bits(u_netlist.u_hit_gather.o_open_count), HIT_COUNT_W);
    check_width("hits_held", $bits(u_netlist.u_hit_gather.o_held), N_CTX * HIT_COUNT_W);
    check_width("ev_hit_close_cause", $bits(u_netlist.u_hit_gather.o_ev_close_cause),
                $bits(hit_close_e));
    check_width("hit_drain_entries", $bits(u_netlist.u_hit_drain.o_entries), HIT_COUNT_W);
    check_width("hit_rd_data", $bits(u_netlist.u_hit_drain.i_rd_data), $bits(hit_rec_t));
  end

endmodule
