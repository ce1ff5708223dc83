// Formal harness of the hit gather: entry conservation and ownership
// Every entry is in exactly one of four sets kept here from the ports: free, reserved for a
// bin, written in the open batch, and handed to the drain. The drain side is free to do
// anything a drain may do, so it frees only entries it holds.
module fv_hit_gather
  import ath_pkg::*;
#(
    parameter  int unsigned ENTRIES = 8,
    parameter  int unsigned BINS    = 2,
    parameter  bit          HOLD    = 1'b1,
    parameter  bit          HELPERS = 1'b0,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic                         i_clk,
    input logic                         i_hit_valid,
    input hit_rec_t                     i_hit_data,
    input logic     [      2*N_CTX-1:0] i_ctx_states,
    input logic     [  HIT_COUNT_W-1:0] i_threshold,
    input logic     [HIT_TIMEOUT_W-1:0] i_timeout,
    input logic                         i_flush,
    input logic                         i_hand_ready,
    input logic                         i_free_valid,
    input logic     [      ENTRY_W-1:0] i_free_entry,
    input logic                         i_out_valid,
    input logic     [        CTX_W-1:0] i_out_ctx,
    input logic                         i_drop_valid,
    input logic     [        CTX_W-1:0] i_drop_ctx
);

  localparam int unsigned SUM_W = 8;
  localparam int unsigned BIN_BITS = $bits(hit_bin_t);

  logic init_r = 1'b1;
  logic rst_n;

  ctx_state_e ctx_state[N_CTX];
  logic hit_ready;
  logic wr_valid;
  hit_entry_t wr_entry;
  hit_rec_t wr_data;
  hit_entry_t wr_link;
  logic hand_valid;
  hit_bin_t hand_bins[HIT_BINS];
  logic [HIT_NBINS_W-1:0] hand_nbins;
  logic [HIT_COUNT_W-1:0] held[N_CTX];
  logic [HIT_COUNT_W-1:0] open_count;
  logic [HIT_COUNT_W-1:0] free_entries;
  logic flush_pending;
  logic ev_hit_in;
  logic ev_drop;
  logic ev_close;
  hit_close_e ev_close_cause;

  // Entry sets
  logic [ENTRIES-1:0] reserved_r;
  logic [ENTRIES-1:0] written_r;
  logic [ENTRIES-1:0] handed_r;
  logic [ENTRY_W-1:0] write_entry;
  logic [ENTRY_W-1:0] write_link;
  logic transfer;
  logic [SUM_W-1:0] reserved_count;
  logic [SUM_W-1:0] written_count;
  logic [SUM_W-1:0] handed_count;

  // Hand-over hold
  logic stall_r;
  logic transfer_r;
  logic [BINS*BIN_BITS-1:0] bins_flat;
  logic [BINS*BIN_BITS-1:0] bins_flat_r;
  logic [HIT_NBINS_W-1:0] nbins_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      ctx_state[c] = ctx_state_e'(i_ctx_states[2*c+:2]);
    end
  end

  ath_hit_gather #(
      .ENTRIES(ENTRIES),
      .BINS   (BINS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_hit_valid     (i_hit_valid),
      .o_hit_ready     (hit_ready),
      .i_hit_data      (i_hit_data),
      .i_ctx_state     (ctx_state),
      .i_threshold     (i_threshold),
      .i_timeout       (i_timeout),
      .i_flush         (i_flush),
      .o_wr_valid      (wr_valid),
      .o_wr_entry      (wr_entry),
      .o_wr_data       (wr_data),
      .o_wr_link       (wr_link),
      .o_hand_valid    (hand_valid),
      .i_hand_ready    (i_hand_ready),
      .o_hand_bins     (hand_bins),
      .o_hand_nbins    (hand_nbins),
      .i_free_valid    (i_free_valid),
      .i_free_entry    (hit_entry_t'(i_free_entry)),
      .i_out_valid     (i_out_valid),
      .i_out_ctx       (i_out_ctx),
      .i_drop_valid    (i_drop_valid),
      .i_drop_ctx      (i_drop_ctx),
      .o_held          (held),
      .o_open_count    (open_count),
      .o_free_entries  (free_entries),
      .o_flush_pending (flush_pending),
      .o_ev_hit_in     (ev_hit_in),
      .o_ev_drop       (ev_drop),
      .o_ev_close      (ev_close),
      .o_ev_close_cause(ev_close_cause)
  );

  assign write_entry = wr_entry[ENTRY_W-1:0];
  assign write_link = wr_link[ENTRY_W-1:0];
  assign transfer = hand_valid && i_hand_ready;

  // A write in the transfer cycle opens the next batch
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        reserved_r[i] <= (i < BINS);
      end
      written_r <= '0;
      handed_r  <= '0;
    end else begin
      if (transfer) begin
        handed_r  <= (handed_r | written_r) & ~(i_free_valid ? ENTRIES'(1) << i_free_entry : '0);
        written_r <= wr_valid ? ENTRIES'(1) << write_entry : '0;
      end else begin
        handed_r <= handed_r & ~(i_free_valid ? ENTRIES'(1) << i_free_entry : '0);
        if (wr_valid) begin
          written_r[write_entry] <= 1'b1;
        end
      end
      if (wr_valid) begin
        reserved_r[write_entry] <= 1'b0;
        reserved_r[write_link]  <= 1'b1;
      end
    end
  end

  always_comb begin
    reserved_count = '0;
    written_count  = '0;
    handed_count   = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      reserved_count += SUM_W'(reserved_r[i]);
      written_count += SUM_W'(written_r[i]);
      handed_count += SUM_W'(handed_r[i]);
    end
    for (int i = 0; i < BINS; i++) begin
      bins_flat[i*BIN_BITS+:BIN_BITS] = hand_bins[i];
    end
  end

  always_ff @(posedge i_clk) begin
    stall_r <= rst_n && hand_valid && !i_hand_ready;
    transfer_r <= rst_n && transfer;
    bins_flat_r <= bins_flat;
    nbins_r <= hand_nbins;
  end

  // The drain frees only entries it holds
  always_comb begin
    if (rst_n) begin
      m_free_handed : assume (!i_free_valid || handed_r[i_free_entry]);
    end
  end

  // Conservation and ownership
  always_comb begin
    if (rst_n) begin
      p_conserved :
      assert (32'(free_entries) + 32'(open_count) + 32'(handed_count) + BINS == ENTRIES);
      p_open_written : assert (SUM_W'(open_count) == written_count);
      p_reserved_count : assert (reserved_count == SUM_W'(BINS));
      p_write_reserved : assert (!wr_valid || reserved_r[write_entry]);
      p_link_free :
      assert (!wr_valid || !(reserved_r[write_link] || written_r[write_link]
          || handed_r[write_link]));
    end
  end

  // Hand-over held while the drain is not ready
  always_comb begin
    if (rst_n && HOLD) begin
      p_hand_held :
      assert (!stall_r || (hand_valid && bins_flat == bins_flat_r && hand_nbins == nbins_r));
    end
  end

  // Induction helpers
  // The entry sets here match the unit's own state: the free set is the map and the
  // candidate, the reserved set is the rows' reserved entries, and the written count is the
  // table count. The update-stage vectors always describe the table as it stands, which is
  // what the forwarding has to achieve.
  if (HELPERS) begin : g_helpers
    logic [ENTRIES-1:0] free_set;
    logic [ENTRIES-1:0] row_reserved_set;
    logic [SUM_W-1:0] map_count;
    logic [SUM_W-1:0] row_count_sum;
    logic [BINS-1:0] match_now;
    logic [BINS-1:0] above_now;
    hit_key_t up_key;

    assign up_key = '{ctx: u_dut.up_data_r.user.ctx, shader: u_dut.up_data_r.user.shader};

    always_comb begin
      free_set = u_dut.free_map_r;
      if (u_dut.cand_valid_r) begin
        free_set[u_dut.cand_r] = 1'b1;
      end
      map_count = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        map_count += SUM_W'(u_dut.free_map_r[i]);
      end
      row_reserved_set = '0;
      row_count_sum = '0;
      for (int i = 0; i < BINS; i++) begin
        row_reserved_set[u_dut.row_reserved_r[i]] = 1'b1;
        row_count_sum += SUM_W'(u_dut.row_count_r[i]);
        match_now[i] = u_dut.row_used_r[i] && (up_key == u_dut.row_key_r[i]);
        above_now[i] = !u_dut.row_used_r[i] || (up_key < u_dut.row_key_r[i]);
      end
    end

    always_comb begin
      if (rst_n) begin
        h_free_count : assert (SUM_W'(free_entries) == map_count + SUM_W'(u_dut.cand_valid_r));
        h_candidate : assert (!u_dut.cand_valid_r || !u_dut.free_map_r[u_dut.cand_r]);
        h_free_set : assert (free_set == ~(reserved_r | written_r | handed_r));
        h_disjoint :
        assert ((reserved_r & written_r) == '0 && (reserved_r & handed_r) == '0
            && (written_r & handed_r) == '0);
        h_reserved : assert (row_reserved_set == reserved_r);
        h_table_count : assert (row_count_sum == SUM_W'(open_count));
        h_match :
        assert (!u_dut.up_valid_r || (u_dut.up_match_r == match_now
            && u_dut.up_above_r == above_now));
        h_buffer : assert (!u_dut.buf_valid_r[1] || u_dut.buf_valid_r[0]);
      end
    end

    for (genvar i = 0; i < BINS; i++) begin : g_row
      always_comb begin
        if (rst_n) begin
          h_used_count :
          assert (u_dut.row_used_r[i] ? (u_dut.row_count_r[i] != '0)
              : (u_dut.row_count_r[i] == '0));
          h_count_max : assert (32'(u_dut.row_count_r[i]) <= ENTRIES);
        end
      end
      if (i > 0) begin : g_above
        always_comb begin
          if (rst_n) begin
            h_ordered :
            assert (!u_dut.row_used_r[i] || (u_dut.row_used_r[i-1]
                && u_dut.row_key_r[i-1] < u_dut.row_key_r[i]));
          end
        end
      end
      for (genvar j = i + 1; j < BINS; j++) begin : g_pair
        always_comb begin
          if (rst_n) begin
            h_distinct : assert (u_dut.row_reserved_r[i] != u_dut.row_reserved_r[j]);
          end
        end
      end
    end
  end

  // Traffic the assumptions allow
  always_comb begin
    if (rst_n) begin
      c_full_batch : cover (transfer && hand_nbins == HIT_NBINS_W'(BINS) && handed_count != '0);
      c_write_after_transfer : cover (transfer_r && wr_valid && handed_count != '0);
      c_no_free_entry :
      cover (free_entries == '0 && i_hit_valid && !hit_ready && handed_count != '0);
    end
  end

endmodule
