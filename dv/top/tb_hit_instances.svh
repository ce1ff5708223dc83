// Hit path models, included in tb_top

tb_hit_source #(.SKEW(SKEW)) u_hit_source (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(hit_tvalid),
    .tready(hit_tready),
    .tdata (hit_tdata),
    .tuser (hit_tuser)
);

tb_hit_sink #(.SKEW(SKEW)) u_hit_sink (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(hitpkt_tvalid),
    .tready(hitpkt_tready),
    .tdata (hitpkt_tdata),
    .tuser (hitpkt_tuser),
    .tlast (hitpkt_tlast),
    .tdest (hitpkt_tdest)
);

tb_hit_scoreboard u_hit_scoreboard (
    .clk               (clk),
    .rst_n             (rst_n),
    .hit_tvalid        (hit_tvalid),
    .hit_tready        (hit_tready),
    .hit_tdata         (hit_tdata),
    .hit_tuser         (hit_tuser),
    .hitpkt_tvalid     (hitpkt_tvalid),
    .hitpkt_tready     (hitpkt_tready),
    .hitpkt_tdata      (hitpkt_tdata),
    .hitpkt_tuser      (hitpkt_tuser),
    .hitpkt_tlast      (hitpkt_tlast),
    .hitpkt_tdest      (hitpkt_tdest),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .prdata            (prdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .hit_free_entries  (u_dut.hit_free_entries),
    .hit_open_count    (u_dut.hit_open_count),
    .hit_drain_entries (u_dut.hit_drain_entries),
    .hits_held_0       (u_dut.hits_held[0]),
    .hits_held_1       (u_dut.hits_held[1]),
    .hits_held_2       (u_dut.hits_held[2]),
    .hits_held_3       (u_dut.hits_held[3]),
    .ev_hit_close      (u_dut.ev_hit_close),
    .ev_hit_close_cause(u_dut.ev_hit_close_cause),
    .hit_rd_valid      (u_dut.hit_rd_valid),
    .hit_rd_data       (u_dut.hit_rd_data)
);
