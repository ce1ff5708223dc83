// Cover points on the block's events, bound into ath_rsu for the coverage build
module tb_cover_top
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [COUNT_W-1:0] free_count,
    input logic [N_CTX-1:0] ctx_wait,
    input logic ev_close,
    input close_cause_e ev_close_cause,
    input logic [BATCH_LEN_W-1:0] threshold,
    input logic ev_in_stall,
    input logic ev_out_stall,
    input logic ev_drop_in,
    input logic ev_drop_out,
    input logic ev_nan,
    input logic ev_packet,
    input logic ev_full_packet,
    input logic [N_CTX-1:0] ev_abort_done,
    input logic ev_cmd_error,
    input logic apb_access,
    input logic apb_error,
    input logic irq,
    input logic bypass_take,
    input logic sort_open,
    input logic prefix_break,
    input logic save_start,
    input logic restore_start,
    input logic ev_save_error,
    input logic ev_restore_error,
    input logic restore_stop_end,
    input logic aw_take,
    input logic [AXI_ADDR_W-1:0] aw_addr,
    input logic [7:0] aw_len,
    input logic b_take,
    input logic ar_take,
    input logic [AXI_ADDR_W-1:0] ar_addr,
    input logic [7:0] ar_len
);

  // Batch close causes
  cp_close_fill: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_close && ev_close_cause == CLOSE_FILL);
  cp_close_fill_1024: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_close && ev_close_cause == CLOSE_FILL && threshold == BATCH_LEN_W'(BATCH_MAX));
  cp_close_marker: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_close && ev_close_cause == CLOSE_MARKER);
  cp_close_timeout: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_close && ev_close_cause == CLOSE_TIMEOUT);
  cp_close_pressure: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_close && ev_close_cause == CLOSE_PRESSURE);
  cp_close_standing: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_close && ev_close_cause == CLOSE_STANDING);

  // Slots and quotas
  cp_store_full: cover property (@(posedge i_clk) disable iff (!i_rst_n) free_count == '0);
  cp_alloc_wait: cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(ctx_wait != '0));
  cp_quota_wait: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ctx_wait != '0 && free_count > COUNT_W'(BATCH_MAX));

  // Streams and packets
  cp_input_stall: cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_in_stall);
  cp_output_stall: cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_out_stall);
  cp_packet: cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_packet);
  cp_full_packet: cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_full_packet);
  cp_prefix_break: cover property (@(posedge i_clk) disable iff (!i_rst_n) prefix_break);
  cp_bypass_in_batch: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass_take && sort_open);

  // Drops and NaN
  cp_drop_input: cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_drop_in);
  cp_drop_dispatch: cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_drop_out);
  cp_drop_both: cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_drop_in && ev_drop_out);
  cp_nan_ray: cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_nan);

  // Commands, registers and interrupt
  cp_abort_done: cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_abort_done != '0);
  cp_cmd_error: cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_cmd_error);
  cp_apb_error: cover property (@(posedge i_clk) disable iff (!i_rst_n) apb_access && apb_error);
  cp_irq_rise: cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(irq));

  // Save and restore engines
  cp_save_start: cover property (@(posedge i_clk) disable iff (!i_rst_n) save_start);
  cp_restore_start: cover property (@(posedge i_clk) disable iff (!i_rst_n) restore_start);
  cp_save_error: cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_save_error);
  cp_restore_error: cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_restore_error);
  cp_restore_stopped: cover property (@(posedge i_clk) disable iff (!i_rst_n) restore_stop_end);

  // Write bursts outstanding, counted at the ports from the AW handshake to the B handshake
  localparam int unsigned OUTSTANDING_W = $clog2(AXI_OUTSTANDING + 1) + 1;

  logic [OUTSTANDING_W-1:0] write_outstanding;

  always @(posedge i_clk) begin
    if (!i_rst_n) write_outstanding <= '0;
    else write_outstanding <= write_outstanding + OUTSTANDING_W'(aw_take) - OUTSTANDING_W'(b_take);
  end

  cp_write_outstanding_max: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      write_outstanding == OUTSTANDING_W'(AXI_OUTSTANDING));

  // A burst shorter than the maximum that ends exactly on a 4 KB boundary
  function automatic logic page_cut(input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len);
    int unsigned end_offset;
    end_offset = 32'(addr[11:0]) + AXI_BEAT_BYTES * (32'(len) + 1);
    return (32'(len) + 1 < AXI_BURST_MAX) && (end_offset == AXI_PAGE_BYTES);
  endfunction

  cp_write_cut_4k: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_take && page_cut(aw_addr, aw_len));
  cp_read_cut_4k: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_take && page_cut(ar_addr, ar_len));

  // Reset with slots in use. The first reset of a run is left out, because the free count is
  // random before it.
  bit released = 1'b0;
  always @(posedge i_clk) if (i_rst_n) released <= 1'b1;

  cp_reset_with_rays: cover property (@(posedge i_clk)
      released && !i_rst_n && $past(i_rst_n) && free_count != COUNT_W'(N_SLOTS));

endmodule

bind ath_rsu tb_cover_top u_tb_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .free_count      (free_count),
    .ctx_wait        (ctx_wait),
    .ev_close        (ev_close),
    .ev_close_cause  (ev_close_cause),
    .threshold       (cfg_threshold),
    .ev_in_stall     (ev_in_stall),
    .ev_out_stall    (ev_out_stall),
    .ev_drop_in      (ev_drop_in),
    .ev_drop_out     (ev_drop_out),
    .ev_nan          (ev_nan),
    .ev_packet       (ev_packet),
    .ev_full_packet  (ev_full_packet),
    .ev_abort_done   (ev_abort_done),
    .ev_cmd_error    (ev_cmd_error),
    .apb_access      (i_apb_psel && i_apb_penable),
    .apb_error       (o_apb_pslverr),
    .irq             (o_irq),
    .bypass_take     (u_dispatch.take_byp),
    .sort_open       (u_dispatch.sort_open),
    // Sorted packet ended only by the Morton prefix rule
    .prefix_break    (u_dispatch.leave && u_dispatch.hold_out && !u_dispatch.hold_r.bypass
                      && !u_dispatch.hold_r.batch_last && u_dispatch.sort_head_valid
                      && u_dispatch.sort_head.elem.pair.key.ctx == u_dispatch.hold_r.ctx
                      && u_dispatch.sort_head.elem.pair.key.octant == u_dispatch.hold_r.octant
                      && u_dispatch.pkt_count_r != $bits(u_dispatch.pkt_count_r)'(PACKET_MAX)
                      && ((u_dispatch.sort_head.elem.pair.key.morton ^ u_dispatch.pkt_morton_r)
                          & u_dispatch.prefix_mask) != '0),
    .save_start      (u_ctx.save_start),
    .restore_start   (u_ctx.restore_start),
    .ev_save_error   (ev_save_error),
    .ev_restore_error(ev_restore_error),
    .restore_stop_end(u_ctx.u_restore.end_stop),
    .aw_take         (o_axi_awvalid && i_axi_awready),
    .aw_addr         (o_axi_awaddr),
    .aw_len          (o_axi_awlen),
    .b_take          (i_axi_bvalid && o_axi_bready),
    .ar_take         (o_axi_arvalid && i_axi_arready),
    .ar_addr         (o_axi_araddr),
    .ar_len          (o_axi_arlen)
);
