// Ray stream reorderer top level
module ath_rsu
  import ath_pkg::*;
#(
    parameter bit PAYLOAD_FP16 = 1'b0
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // ray input, AXI4-Stream
    input  logic                  i_ray_tvalid,
    output logic                  o_ray_tready,
    input  logic [   TDATA_W-1:0] i_ray_tdata,
    input  logic [   TUSER_W-1:0] i_ray_tuser,
    // second ray input, AXI4-Stream
    input  logic                  i_ray1_tvalid,
    output logic                  o_ray1_tready,
    input  logic [   TDATA_W-1:0] i_ray1_tdata,
    input  logic [   TUSER_W-1:0] i_ray1_tuser,
    // packet output, AXI4-Stream
    output logic                  o_pkt_tvalid,
    input  logic                  i_pkt_tready,
    output logic [   TDATA_W-1:0] o_pkt_tdata,
    output logic [   TUSER_W-1:0] o_pkt_tuser,
    output logic                  o_pkt_tlast,
    output logic                  o_pkt_tdest,
    // hit input, AXI4-Stream
    input  logic                  i_hit_tvalid,
    output logic                  o_hit_tready,
    input  logic [HIT_DATA_W-1:0] i_hit_tdata,
    input  logic [HIT_USER_W-1:0] i_hit_tuser,
    // hit packet output, AXI4-Stream
    output logic                  o_hitpkt_tvalid,
    input  logic                  i_hitpkt_tready,
    output logic [HIT_DATA_W-1:0] o_hitpkt_tdata,
    output logic [HIT_USER_W-1:0] o_hitpkt_tuser,
    output logic                  o_hitpkt_tlast,
    output logic                  o_hitpkt_tdest,
    // configuration, APB4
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
    // context save and restore, AXI4 master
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

  // Configuration
  logic [N_CTX-1:0] cfg_bypass;
  logic [N_CTX-1:0] ctx_port;
  logic [EXP_W-1:0] cfg_ctx_exp[N_CTX];
  logic [BASE_W-1:0] cfg_ctx_base[N_CTX][3];
  key_mode_e cfg_ctx_key_mode[N_CTX];
  logic [DIR_BITS_W-1:0] cfg_ctx_dir_bits[N_CTX];
  treelet_entry_t cfg_treelets[N_TREELETS];
  logic [COUNT_W-1:0] cfg_quota_min[N_CTX];
  logic [COUNT_W-1:0] cfg_quota_max[N_CTX];
  logic [BATCH_LEN_W-1:0] cfg_threshold;
  logic [15:0] cfg_timeout;
  logic [COUNT_W-1:0] cfg_watermark;
  logic [4:0] cfg_prefix_len;

  // Commands and context state
  logic cmd_valid;
  cmd_e cmd;
  logic [CTX_W-1:0] cmd_ctx;
  logic [AXI_ADDR_W-1:0] cmd_save_addr;
  logic [AXI_ADDR_W-1:0] cmd_restore_addr;
  logic [RECORD_COUNT_W-1:0] cmd_restore_count;
  ctx_state_e ctx_state[N_CTX];
  logic save_busy;
  logic restore_busy;
  logic [RECORD_COUNT_W-1:0] save_records;
  logic [RECORD_COUNT_W-1:0] restore_records;

  // Close markers, restore and save streams
  logic mark_valid;
  logic mark_ready;
  mark_cause_e mark_cause;
  logic [CTX_W-1:0] mark_ctx;
  logic mark_passed;
  logic restore_valid;
  logic restore_ready;
  payload_t restore_data;
  logic save_valid;
  logic save_ready;
  payload_t save_data;

  // Ingest
  payload_t ray_in_data;
  payload_t ray1_in_data;
  logic free_valid;
  slot_t free_slot;
  logic [CTX_W-1:0] free_ctx;
  logic store_wr_valid;
  logic store_wr_ready;
  slot_t store_wr_slot;
  logic [store_width(PAYLOAD_FP16)-1:0] store_wr_data;
  logic kg_in_valid;
  logic kg_in_ready;
  kg_in_t kg_in_data;
  logic [COUNT_W-1:0] free_count;
  logic [COUNT_W-1:0] occupancy[N_CTX];
  logic [N_CTX-1:0] ctx_wait;

  // Keygen to batch
  logic kg_out_valid;
  logic kg_out_ready;
  kg_out_t kg_out_data;

  // Batch, rungen, runmem, merge
  logic batch_sort_valid;
  logic batch_sort_ready;
  sort_elem_t batch_sort_data;
  logic byp_valid;
  logic byp_ready;
  byp_elem_t byp_data;
  logic bank0_open;
  logic pass1_start;
  logic pass2_start;
  logic bank0_written;
  logic pass1_read_done;
  logic pass1_write_done;
  logic pass2_read_done;
  logic batch_busy;
  logic pass1_busy;
  logic pass2_busy;
  logic run_valid;
  logic run_ready;
  sort_elem_t run_data;
  logic [MERGE_WAYS-1:0] leaf_valid;
  logic [MERGE_WAYS-1:0] leaf_ready;
  merge_elem_t leaf_data[MERGE_WAYS];
  logic [KEY_W-1:0] leaf_key[MERGE_WAYS];
  logic [SLOT_W-1:0] leaf_tag[MERGE_WAYS];
  logic [MERGE_WAYS-1:0] leaf_last;
  logic [MERGE_WAYS-1:0] leaf_empty;
  logic root_valid;
  logic root_ready;
  merge_elem_t root_data;
  logic sorted_valid;
  logic sorted_ready;
  sort_elem_t sorted_data;

  // Dispatch
  logic store_rd_valid;
  slot_t store_rd_slot;
  logic store_rd_data_valid;
  logic [store_width(PAYLOAD_FP16)-1:0] store_rd_data;
  payload_t pkt_data;
  logic [N_CTX-1:0] dispatch_busy;

  // Events
  logic ev_ray_in;
  logic ev_ray_in1;
  logic ev_restored;
  logic ev_drop_in;
  logic ev_wrong_port;
  logic ev_nan;
  logic ev_in_stall;
  logic ev_in1_stall;
  logic [N_INGEST_HEADS-1:0] in_move;
  logic ev_close;
  close_cause_e ev_close_cause;
  logic ev_ray_out;
  logic ev_packet;
  logic ev_full_packet;
  logic ev_drop_out;
  logic ev_out_stall;
  logic [N_CTX-1:0] ev_abort_done;
  logic [N_CTX-1:0] ev_save_done;
  logic ev_restore_done;
  logic ev_save_error;
  logic ev_restore_error;
  logic ev_cmd_error;
  logic ev_saved;
  logic ev_stray_b;
  logic ev_stray_r;

  // Hit path
  logic [HIT_COUNT_W-1:0] cfg_hit_threshold;
  logic [HIT_TIMEOUT_W-1:0] cfg_hit_timeout;
  logic hit_flush;
  hit_rec_t hit_in_data;
  logic hit_wr_valid;
  hit_entry_t hit_wr_entry;
  hit_rec_t hit_wr_data;
  hit_entry_t hit_wr_link;
  logic hit_hand_valid;
  logic hit_hand_ready;
  hit_bin_t hit_hand_bins[HIT_BINS];
  logic [HIT_NBINS_W-1:0] hit_hand_nbins;
  logic hit_rd_valid;
  hit_entry_t hit_rd_entry;
  hit_rec_t hit_rd_data;
  hit_entry_t hit_rd_link;
  logic hit_free_valid;
  hit_entry_t hit_free_entry;
  hit_rec_t hitpkt_data;
  logic [HIT_COUNT_W-1:0] hits_held[N_CTX];
  logic [N_CTX-1:0] hit_admit;
  logic [N_CTX-1:0] ray_admit;
  logic [HIT_COUNT_W-1:0] hit_open_count;
  logic [HIT_COUNT_W-1:0] hit_free_entries;
  logic [HIT_COUNT_W-1:0] hit_drain_entries;
  logic hit_drain_busy;
  logic hit_flush_pending;
  logic ev_hit_in;
  logic ev_hit_drop_in;
  logic ev_hit_close;
  hit_close_e ev_hit_close_cause;
  logic ev_hit_out;
  logic ev_hit_packet;
  logic ev_hit_drop_out;
  logic [CTX_W-1:0] hit_drop_ctx;
  logic ev_hit_out_stall;

  // Port handshakes held off in reset
  logic rst_n_r;
  logic ray_ready;
  logic ray1_ready;
  logic pkt_valid;
  logic pkt_last;
  logic pkt_dest;
  logic apb_ready;
  logic apb_error;
  logic irq;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_bready;
  logic axi_arvalid;
  logic axi_rready;
  logic hit_ready;
  logic hitpkt_valid;
  logic hitpkt_last;
  logic hitpkt_dest;

  // i_rst_n goes into this one flip-flop only, so no output port follows an input port
  // combinationally. The units take their reset from it, one cycle after the port, and gate
  // every ready, valid and o_irq with it inside, where the unit layouts repair the hold of
  // that path against their own clock trees. The ports stay quiet from the first edge with
  // i_rst_n low through the first cycle after reset.
  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  assign o_ray_tready    = ray_ready;
  assign o_ray1_tready   = ray1_ready;
  assign o_pkt_tvalid    = pkt_valid;
  assign o_pkt_tlast     = pkt_last;
  assign o_apb_pready    = apb_ready;
  assign o_apb_pslverr   = apb_error;
  assign o_irq           = irq;
  assign o_axi_awvalid   = axi_awvalid;
  assign o_axi_wvalid    = axi_wvalid;
  assign o_axi_bready    = axi_bready;
  assign o_axi_arvalid   = axi_arvalid;
  assign o_axi_rready    = axi_rready;
  assign o_hit_tready    = hit_ready;
  assign o_hitpkt_tvalid = hitpkt_valid;
  assign o_hitpkt_tlast  = hitpkt_last;

  // Stream packing
  assign ray_in_data     = payload_t'({i_ray_tuser, i_ray_tdata});
  assign ray1_in_data    = payload_t'({i_ray1_tuser, i_ray1_tdata});
  assign o_pkt_tdest     = pkt_dest;
  assign o_hitpkt_tdest  = hitpkt_dest;
  assign o_pkt_tdata     = pkt_data.data;
  assign o_pkt_tuser     = pkt_data.user;
  assign hit_in_data     = hit_rec_t'({i_hit_tuser, i_hit_tdata});
  assign o_hitpkt_tdata  = hitpkt_data.data;
  assign o_hitpkt_tuser  = hitpkt_data.user;

  ath_regs #(
      .PAYLOAD_FP16(PAYLOAD_FP16)
  ) u_regs (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n_r),
      .i_psel              (i_apb_psel),
      .i_penable           (i_apb_penable),
      .i_pwrite            (i_apb_pwrite),
      .i_paddr             (i_apb_paddr),
      .i_pwdata            (i_apb_pwdata),
      .i_pstrb             (i_apb_pstrb),
      .i_pprot             (i_apb_pprot),
      .o_prdata            (o_apb_prdata),
      .o_pready            (apb_ready),
      .o_pslverr           (apb_error),
      .o_irq               (irq),
      .o_bypass            (cfg_bypass),
      .o_ctx_port          (ctx_port),
      .o_ctx_exp           (cfg_ctx_exp),
      .o_ctx_base          (cfg_ctx_base),
      .o_ctx_key_mode      (cfg_ctx_key_mode),
      .o_ctx_dir_bits      (cfg_ctx_dir_bits),
      .o_treelets          (cfg_treelets),
      .o_quota_min         (cfg_quota_min),
      .o_quota_max         (cfg_quota_max),
      .o_threshold         (cfg_threshold),
      .o_timeout           (cfg_timeout),
      .o_watermark         (cfg_watermark),
      .o_prefix_len        (cfg_prefix_len),
      .o_cmd_valid         (cmd_valid),
      .o_cmd               (cmd),
      .o_cmd_ctx           (cmd_ctx),
      .o_save_addr         (cmd_save_addr),
      .o_restore_addr      (cmd_restore_addr),
      .o_restore_count     (cmd_restore_count),
      .o_hit_threshold     (cfg_hit_threshold),
      .o_hit_timeout       (cfg_hit_timeout),
      .o_hit_flush         (hit_flush),
      .i_ctx_state         (ctx_state),
      .i_occupancy         (occupancy),
      .i_free_count        (free_count),
      .i_save_busy         (save_busy),
      .i_restore_busy      (restore_busy),
      .i_save_records      (save_records),
      .i_restore_records   (restore_records),
      .i_batch_busy        (batch_busy),
      .i_pass1_busy        (pass1_busy),
      .i_pass2_busy        (pass2_busy),
      .i_ev_ray_in         (ev_ray_in),
      .i_ev_ray_in1        (ev_ray_in1),
      .i_ev_ray_out        (ev_ray_out),
      .i_ev_packet         (ev_packet),
      .i_ev_full_packet    (ev_full_packet),
      .i_ev_drop_in        (ev_drop_in),
      .i_ev_wrong_port     (ev_wrong_port),
      .i_ev_drop_out       (ev_drop_out),
      .i_ev_nan            (ev_nan),
      .i_ev_close          (ev_close),
      .i_ev_close_cause    (ev_close_cause),
      .i_ev_in_stall       (ev_in_stall),
      .i_ev_in1_stall      (ev_in1_stall),
      .i_ev_out_stall      (ev_out_stall),
      .i_ev_saved          (ev_saved),
      .i_ev_restored       (ev_restored),
      .i_ev_abort_done     (ev_abort_done),
      .i_ev_save_done      (ev_save_done),
      .i_ev_restore_done   (ev_restore_done),
      .i_ev_save_error     (ev_save_error),
      .i_ev_restore_error  (ev_restore_error),
      .i_ev_cmd_error      (ev_cmd_error),
      .i_ev_stray_b        (ev_stray_b),
      .i_ev_stray_r        (ev_stray_r),
      .i_hits_held         (hits_held),
      .i_hit_open_count    (hit_open_count),
      .i_hit_free_entries  (hit_free_entries),
      .i_hit_drain_busy    (hit_drain_busy),
      .i_hit_flush_pending (hit_flush_pending),
      .i_ev_hit_in         (ev_hit_in),
      .i_ev_hit_out        (ev_hit_out),
      .i_ev_hit_packet     (ev_hit_packet),
      .i_ev_hit_drop_in    (ev_hit_drop_in),
      .i_ev_hit_drop_out   (ev_hit_drop_out),
      .i_ev_hit_close      (ev_hit_close),
      .i_ev_hit_close_cause(ev_hit_close_cause),
      .i_ev_hit_out_stall  (ev_hit_out_stall)
  );

  // An abort or save marker leaving the input for the key pipeline
  assign mark_passed = kg_in_valid && kg_in_ready && kg_in_data.marker &&
      (kg_in_data.cause != MARK_FLUSH);

  ath_ctx u_ctx (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n_r),
      .i_cmd_valid       (cmd_valid),
      .i_cmd             (cmd),
      .i_cmd_ctx         (cmd_ctx),
      .i_save_addr       (cmd_save_addr),
      .i_restore_addr    (cmd_restore_addr),
      .i_restore_count   (cmd_restore_count),
      .o_ctx_state       (ctx_state),
      .i_occupancy       (occupancy),
      .i_dispatch_busy   (dispatch_busy),
      .i_hits_held       (hits_held),
      .i_hit_admit       (hit_admit),
      .i_ray_admit       (ray_admit),
      .o_mark_valid      (mark_valid),
      .i_mark_ready      (mark_ready),
      .o_mark_cause      (mark_cause),
      .o_mark_ctx        (mark_ctx),
      .i_mark_passed     (mark_passed),
      .i_mark_passed_ctx (kg_in_data.ctx),
      .o_restore_valid   (restore_valid),
      .i_restore_ready   (restore_ready),
      .o_restore_data    (restore_data),
      .i_save_valid      (save_valid),
      .o_save_ready      (save_ready),
      .i_save_data       (save_data),
      .o_axi_awvalid     (axi_awvalid),
      .i_axi_awready     (i_axi_awready),
      .o_axi_awid        (o_axi_awid),
      .o_axi_awaddr      (o_axi_awaddr),
      .o_axi_awlen       (o_axi_awlen),
      .o_axi_awsize      (o_axi_awsize),
      .o_axi_awburst     (o_axi_awburst),
      .o_axi_awcache     (o_axi_awcache),
      .o_axi_awprot      (o_axi_awprot),
      .o_axi_wvalid      (axi_wvalid),
      .i_axi_wready      (i_axi_wready),
      .o_axi_wdata       (o_axi_wdata),
      .o_axi_wstrb       (o_axi_wstrb),
      .o_axi_wlast       (o_axi_wlast),
      .i_axi_bvalid      (i_axi_bvalid),
      .o_axi_bready      (axi_bready),
      .i_axi_bid         (i_axi_bid),
      .i_axi_bresp       (i_axi_bresp),
      .o_axi_arvalid     (axi_arvalid),
      .i_axi_arready     (i_axi_arready),
      .o_axi_arid        (o_axi_arid),
      .o_axi_araddr      (o_axi_araddr),
      .o_axi_arlen       (o_axi_arlen),
      .o_axi_arsize      (o_axi_arsize),
      .o_axi_arburst     (o_axi_arburst),
      .o_axi_arcache     (o_axi_arcache),
      .o_axi_arprot      (o_axi_arprot),
      .i_axi_rvalid      (i_axi_rvalid),
      .o_axi_rready      (axi_rready),
      .i_axi_rid         (i_axi_rid),
      .i_axi_rdata       (i_axi_rdata),
      .i_axi_rresp       (i_axi_rresp),
      .i_axi_rlast       (i_axi_rlast),
      .o_save_busy       (save_busy),
      .o_restore_busy    (restore_busy),
      .o_save_records    (save_records),
      .o_restore_records (restore_records),
      .o_ev_abort_done   (ev_abort_done),
      .o_ev_save_done    (ev_save_done),
      .o_ev_restore_done (ev_restore_done),
      .o_ev_save_error   (ev_save_error),
      .o_ev_restore_error(ev_restore_error),
      .o_ev_cmd_error    (ev_cmd_error),
      .o_ev_saved        (ev_saved),
      .o_ev_stray_b      (ev_stray_b),
      .o_ev_stray_r      (ev_stray_r)
  );

  ath_ingest #(
      .PAYLOAD_FP16(PAYLOAD_FP16)
  ) u_ingest (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_ray_valid     (i_ray_tvalid),
      .o_ray_ready     (ray_ready),
      .i_ray_data      (ray_in_data),
      .i_ray1_valid    (i_ray1_tvalid),
      .o_ray1_ready    (ray1_ready),
      .i_ray1_data     (ray1_in_data),
      .i_restore_valid (restore_valid),
      .o_restore_ready (restore_ready),
      .i_restore_data  (restore_data),
      .i_mark_valid    (mark_valid),
      .o_mark_ready    (mark_ready),
      .i_mark_cause    (mark_cause),
      .i_mark_ctx      (mark_ctx),
      .i_ctx_state     (ctx_state),
      .i_ctx_port      (ctx_port),
      .i_quota_min     (cfg_quota_min),
      .i_quota_max     (cfg_quota_max),
      .i_free_valid    (free_valid),
      .i_free_slot     (free_slot),
      .i_free_ctx      (free_ctx),
      .o_store_wr_valid(store_wr_valid),
      .i_store_wr_ready(store_wr_ready),
      .o_store_wr_slot (store_wr_slot),
      .o_store_wr_data (store_wr_data),
      .o_kg_valid      (kg_in_valid),
      .i_kg_ready      (kg_in_ready),
      .o_kg_data       (kg_in_data),
      .o_free_count    (free_count),
      .o_occupancy     (occupancy),
      .o_ctx_wait      (ctx_wait),
      .o_ev_ray_in     (ev_ray_in),
      .o_ev_ray_in1    (ev_ray_in1),
      .o_ev_restored   (ev_restored),
      .o_ev_drop       (ev_drop_in),
      .o_ev_wrong_port (ev_wrong_port),
      .o_ev_nan        (ev_nan),
      .o_ev_in_stall   (ev_in_stall),
      .o_ev_in1_stall  (ev_in1_stall),
      .o_ev_move       (in_move),
      .o_admit         (ray_admit)
  );

  ath_keygen u_keygen (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n_r),
      .i_valid   (kg_in_valid),
      .o_ready   (kg_in_ready),
      .i_data    (kg_in_data),
      .i_ctx_exp (cfg_ctx_exp),
      .i_ctx_base(cfg_ctx_base),
      .i_ctx_key_mode(cfg_ctx_key_mode),
      .i_ctx_dir_bits(cfg_ctx_dir_bits),
      .i_treelets(cfg_treelets),
      .o_valid   (kg_out_valid),
      .i_ready   (kg_out_ready),
      .o_data    (kg_out_data)
  );

  ath_store #(
      .PAYLOAD_FP16(PAYLOAD_FP16)
  ) u_store (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n_r),
      .i_wr_valid(store_wr_valid),
      .o_wr_ready(store_wr_ready),
      .i_wr_slot (store_wr_slot),
      .i_wr_data (store_wr_data),
      .i_rd_valid(store_rd_valid),
      .i_rd_slot (store_rd_slot),
      .o_rd_valid(store_rd_data_valid),
      .o_rd_data (store_rd_data)
  );

  ath_batch u_batch (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n_r),
      .i_kg_valid        (kg_out_valid),
      .o_kg_ready        (kg_out_ready),
      .i_kg_data         (kg_out_data),
      .i_ctx_state       (ctx_state),
      .i_bypass          (cfg_bypass),
      .i_threshold       (cfg_threshold),
      .i_timeout         (cfg_timeout),
      .i_watermark       (cfg_watermark),
      .i_free_count      (free_count),
      .i_ctx_wait        (ctx_wait),
      .o_sort_valid      (batch_sort_valid),
      .i_sort_ready      (batch_sort_ready),
      .o_sort_data       (batch_sort_data),
      .o_byp_valid       (byp_valid),
      .i_byp_ready       (byp_ready),
      .o_byp_data        (byp_data),
      .o_bank0_open      (bank0_open),
      .o_pass1_start     (pass1_start),
      .o_pass2_start     (pass2_start),
      .i_bank0_written   (bank0_written),
      .i_pass1_read_done (pass1_read_done),
      .i_pass1_write_done(pass1_write_done),
      .i_pass2_read_done (pass2_read_done),
      .o_batch_busy      (batch_busy),
      .o_pass1_busy      (pass1_busy),
      .o_pass2_busy      (pass2_busy),
      .o_ev_close        (ev_close),
      .o_ev_close_cause  (ev_close_cause)
  );

  ath_rungen u_rungen (
      .i_clk  (i_clk),
      .i_rst_n(rst_n_r),
      .i_valid(batch_sort_valid),
      .o_ready(batch_sort_ready),
      .i_data (batch_sort_data),
      .o_valid(run_valid),
      .i_ready(run_ready),
      .o_data (run_data)
  );

  ath_runmem u_runmem (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n_r),
      .i_fill_valid      (run_valid),
      .o_fill_ready      (run_ready),
      .i_fill_data       (run_data),
      .i_bank0_open      (bank0_open),
      .i_pass1_start     (pass1_start),
      .i_pass2_start     (pass2_start),
      .o_bank0_written   (bank0_written),
      .o_pass1_read_done (pass1_read_done),
      .o_pass1_write_done(pass1_write_done),
      .o_pass2_read_done (pass2_read_done),
      .o_leaf_valid      (leaf_valid),
      .i_leaf_ready      (leaf_ready),
      .o_leaf_data       (leaf_data),
      .i_root_valid      (root_valid),
      .o_root_ready      (root_ready),
      .i_root_data       (root_data),
      .o_out_valid       (sorted_valid),
      .i_out_ready       (sorted_ready),
      .o_out_data        (sorted_data)
  );

  // Leaf fields
  for (genvar leaf = 0; leaf < MERGE_WAYS; leaf++) begin : g_leaf
    assign leaf_key[leaf]   = leaf_data[leaf].pair.key;
    assign leaf_tag[leaf]   = leaf_data[leaf].pair.slot;
    assign leaf_last[leaf]  = leaf_data[leaf].run_last;
    assign leaf_empty[leaf] = leaf_data[leaf].empty;
  end

  ath_merge #(
      .KEY_W(KEY_W),
      .TAG_W(SLOT_W)
  ) u_merge (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n_r),
      .i_leaf_valid(leaf_valid),
      .o_leaf_ready(leaf_ready),
      .i_leaf_key  (leaf_key),
      .i_leaf_tag  (leaf_tag),
      .i_leaf_last (leaf_last),
      .i_leaf_empty(leaf_empty),
      .o_root_valid(root_valid),
      .i_root_ready(root_ready),
      .o_root_key  (root_data.pair.key),
      .o_root_tag  (root_data.pair.slot),
      .o_root_last (root_data.run_last),
      .o_root_empty(root_data.empty)
  );

  ath_dispatch #(
      .PAYLOAD_FP16(PAYLOAD_FP16)
  ) u_dispatch (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_sort_valid    (sorted_valid),
      .o_sort_ready    (sorted_ready),
      .i_sort_data     (sorted_data),
      .i_byp_valid     (byp_valid),
      .o_byp_ready     (byp_ready),
      .i_byp_data      (byp_data),
      .i_ctx_state     (ctx_state),
      .i_ctx_port      (ctx_port),
      .i_prefix_len    (cfg_prefix_len),
      .o_store_rd_valid(store_rd_valid),
      .o_store_rd_slot (store_rd_slot),
      .i_store_rd_valid(store_rd_data_valid),
      .i_store_rd_data (store_rd_data),
      .o_free_valid    (free_valid),
      .o_free_slot     (free_slot),
      .o_free_ctx      (free_ctx),
      .o_pkt_valid     (pkt_valid),
      .i_pkt_ready     (i_pkt_tready),
      .o_pkt_data      (pkt_data),
      .o_pkt_last      (pkt_last),
      .o_pkt_dest      (pkt_dest),
      .o_save_valid    (save_valid),
      .i_save_ready    (save_ready),
      .o_save_data     (save_data),
      .o_ctx_busy      (dispatch_busy),
      .o_ev_ray_out    (ev_ray_out),
      .o_ev_packet     (ev_packet),
      .o_ev_full_packet(ev_full_packet),
      .o_ev_drop       (ev_drop_out),
      .o_ev_out_stall  (ev_out_stall)
  );

  ath_hit_gather u_hit_gather (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_hit_valid     (i_hit_tvalid),
      .o_hit_ready     (hit_ready),
      .i_hit_data      (hit_in_data),
      .i_ctx_state     (ctx_state),
      .i_threshold     (cfg_hit_threshold),
      .i_timeout       (cfg_hit_timeout),
      .i_flush         (hit_flush),
      .o_wr_valid      (hit_wr_valid),
      .o_wr_entry      (hit_wr_entry),
      .o_wr_data       (hit_wr_data),
      .o_wr_link       (hit_wr_link),
      .o_hand_valid    (hit_hand_valid),
      .i_hand_ready    (hit_hand_ready),
      .o_hand_bins     (hit_hand_bins),
      .o_hand_nbins    (hit_hand_nbins),
      .i_free_valid    (hit_free_valid),
      .i_free_entry    (hit_free_entry),
      .i_out_valid     (ev_hit_out),
      .i_out_ctx       (hitpkt_data.user.ctx),
      .i_drop_valid    (ev_hit_drop_out),
      .i_drop_ctx      (hit_drop_ctx),
      .o_held          (hits_held),
      .o_admit         (hit_admit),
      .o_open_count    (hit_open_count),
      .o_free_entries  (hit_free_entries),
      .o_flush_pending (hit_flush_pending),
      .o_ev_hit_in     (ev_hit_in),
      .o_ev_drop       (ev_hit_drop_in),
      .o_ev_close      (ev_hit_close),
      .o_ev_close_cause(ev_hit_close_cause)
  );

  ath_hit_store u_hit_store (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n_r),
      .i_wr_valid(hit_wr_valid),
      .i_wr_entry(hit_wr_entry),
      .i_wr_data (hit_wr_data),
      .i_wr_link (hit_wr_link),
      .i_rd_valid(hit_rd_valid),
      .i_rd_entry(hit_rd_entry),
      .o_rd_data (hit_rd_data),
      .o_rd_link (hit_rd_link)
  );

  ath_hit_drain u_hit_drain (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n_r),
      .i_hand_valid  (hit_hand_valid),
      .o_hand_ready  (hit_hand_ready),
      .i_hand_bins   (hit_hand_bins),
      .i_hand_nbins  (hit_hand_nbins),
      .o_rd_valid    (hit_rd_valid),
      .o_rd_entry    (hit_rd_entry),
      .i_rd_data     (hit_rd_data),
      .i_rd_link     (hit_rd_link),
      .i_ctx_state   (ctx_state),
      .i_ctx_port    (ctx_port),
      .o_free_valid  (hit_free_valid),
      .o_free_entry  (hit_free_entry),
      .o_pkt_valid   (hitpkt_valid),
      .i_pkt_ready   (i_hitpkt_tready),
      .o_pkt_data    (hitpkt_data),
      .o_pkt_last    (hitpkt_last),
      .o_pkt_dest    (hitpkt_dest),
      .o_busy        (hit_drain_busy),
      .o_entries     (hit_drain_entries),
      .o_ev_hit_out  (ev_hit_out),
      .o_ev_packet   (ev_hit_packet),
      .o_ev_drop     (ev_hit_drop_out),
      .o_drop_ctx    (hit_drop_ctx),
      .o_ev_out_stall(ev_hit_out_stall)
  );

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(rst_n_r);
  // verilog_format: on

  // Slot conservation
  logic [COUNT_W+1:0] occupied_sum;
  always_comb begin
    occupied_sum = '0;
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      occupied_sum += (COUNT_W + 2)'(occupancy[ctx]);
    end
  end

  a_slot_conservation :
  assert property (@(posedge i_clk) disable iff (in_reset)
      occupied_sum + (COUNT_W + 2)'(free_count) == (COUNT_W + 2)'(N_SLOTS));

  // Hit entry conservation: free, in the open batch, handed to the drain and one reserved
  // entry per bin slot
  a_hit_entry_conservation :
  assert property (@(posedge i_clk) disable iff (in_reset)
      32'(hit_free_entries) + 32'(hit_open_count) + 32'(hit_drain_entries) + HIT_BINS ==
      HIT_ENTRIES);

  a_ports_quiet_in_reset :
  assert property (@(posedge i_clk) !rst_n_r |-> !o_ray_tready && !o_ray1_tready &&
      !o_pkt_tvalid && !o_pkt_tlast && !o_apb_pready && !o_apb_pslverr && !o_irq &&
      !o_axi_awvalid && !o_axi_wvalid && !o_axi_bready && !o_axi_arvalid && !o_axi_rready &&
      !o_hit_tready && !o_hitpkt_tvalid && !o_hitpkt_tlast);
`endif

endmodule
