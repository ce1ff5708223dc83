// Cover points on the key modes and the treelet table, bound into ath_rsu for the coverage build
module tb_cover_keys
  import ath_pkg::*;
  import tb_model_pkg::cell_of;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic apb_write_ok,
    input logic [APB_ADDR_W-1:0] apb_addr,
    input logic [APB_DATA_W-1:0] apb_wdata,
    input logic [3:0] apb_strb,
    input logic sorted_take,
    input logic [CTX_W-1:0] sorted_ctx,
    input logic sorted_last,
    input logic key_take,
    input kg_in_t key_item
);

  // Mode, grid and treelet table from the writes that the block accepted. The block takes
  // CTX_KEY, and in treelet mode the grid and every entry the context can match, only while
  // the context holds no ray, so these are also the values of the rays inside.
  key_mode_e mode[N_CTX];
  logic signed [EXP_W-1:0] exponent[N_CTX];
  logic signed [BASE_W-1:0] base[N_CTX][3];
  logic [31:0] tree_low[N_TREELETS];
  logic [31:0] tree_high[N_TREELETS];
  logic [2:0] batch_modes;

  function automatic logic [2:0] mode_bit(input key_mode_e m);
    return 3'b001 << m;
  endfunction

  function automatic logic [31:0] merged(input logic [31:0] old);
    logic [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) if (apb_strb[b]) value[8*b+:8] = apb_wdata[8*b+:8];
    return value;
  endfunction

  // How the table meets a treelet-mode ray entering the key pipeline
  typedef struct packed {
    logic none;
    logic one;
    logic several;
    logic entry_15;
    logic clamped;
    logic disabled;
    logic other_owner;
  } match_t;

  // A clamp acted when the cell stays at 0 or 1023 with the base moved one cell outward
  function automatic bit clamped_axis(input logic [31:0] f, input int e, input int b);
    int unsigned value;
    value = cell_of(f, e, b);
    return (value == 0 && cell_of(f, e, b - 1) == 0) ||
        (value == 1023 && cell_of(f, e, b + 1) == 1023);
  endfunction

  function automatic match_t classify(input kg_in_t item);
    match_t seen;
    logic [31:0] origin[3];
    int unsigned cells[3];
    int c, hits, first;
    bit clamped;
    seen = '0;
    c = int'(item.ctx);
    origin = '{item.origin_x, item.origin_y, item.origin_z};
    clamped = 0;
    for (int axis = 0; axis < 3; axis++) begin
      cells[axis] = cell_of(origin[axis], int'(exponent[c]), int'(base[c][axis]));
      if (clamped_axis(origin[axis], int'(exponent[c]), int'(base[c][axis]))) clamped = 1;
    end
    hits = 0;
    first = -1;
    for (int i = 0; i < N_TREELETS; i++) begin
      bit holds;
      holds = 1;
      for (int axis = 0; axis < 3; axis++)
        if (cells[axis] < tree_low[i][10*axis+:10] || cells[axis] > tree_high[i][10*axis+:10])
          holds = 0;
      if (!holds) continue;
      if (!tree_high[i][31]) begin
        if (int'(tree_low[i][31:30]) == c && !clamped) seen.disabled = 1;
      end else if (int'(tree_low[i][31:30]) != c) begin
        if (!clamped) seen.other_owner = 1;
      end else if (clamped) begin
        seen.clamped = 1;
      end else begin
        hits++;
        if (first < 0) first = i;
      end
    end
    seen.none = !clamped && hits == 0;
    seen.one = hits == 1;
    seen.several = hits > 1;
    seen.entry_15 = first == N_TREELETS - 1;
    return seen;
  endfunction

  match_t match_seen;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < N_CTX; c++) begin
        mode[c] <= KEY_ORIGIN;
        exponent[c] <= '0;
        for (int axis = 0; axis < 3; axis++) base[c][axis] <= '0;
      end
      for (int i = 0; i < N_TREELETS; i++) begin
        tree_low[i] <= 32'h3FFF_FFFF;
        tree_high[i] <= '0;
      end
      batch_modes <= '0;
      match_seen <= '0;
    end else begin
      // Accepted writes
      if (apb_write_ok && apb_addr >= REG_CTX_BASE &&
          apb_addr < REG_CTX_BASE + APB_ADDR_W'(N_CTX * REG_CTX_STRIDE)) begin
        int c;
        c = int'(apb_addr[6:5]);
        case (apb_addr[4:0])
          REG_CTX_KEY[4:0]: if (apb_strb[0]) mode[c] <= key_mode_e'(apb_wdata[1:0]);
          REG_CTX_EXP[4:0]: exponent[c] <= EXP_W'(merged(32'(exponent[c])));
          REG_CTX_BASE_X[4:0]: base[c][0] <= BASE_W'(merged(32'(base[c][0])));
          REG_CTX_BASE_Y[4:0]: base[c][1] <= BASE_W'(merged(32'(base[c][1])));
          REG_CTX_BASE_Z[4:0]: base[c][2] <= BASE_W'(merged(32'(base[c][2])));
          default: ;
        endcase
      end
      if (apb_write_ok && apb_addr >= REG_TREE_BASE &&
          apb_addr < REG_TREE_BASE + APB_ADDR_W'(N_TREELETS * REG_TREE_STRIDE)) begin
        int i;
        i = int'(apb_addr[6:3]);
        if (apb_addr[2]) tree_high[i] <= merged(tree_high[i]) & 32'hBFFF_FFFF;
        else tree_low[i] <= merged(tree_low[i]);
      end

      // Match cases of each treelet-mode ray
      if (key_take && !key_item.marker && !key_item.nan && mode[key_item.ctx] == KEY_TREELET)
        match_seen <= classify(key_item);
      else match_seen <= '0;

      if (sorted_take) batch_modes <= sorted_last ? '0 : batch_modes | mode_bit(mode[sorted_ctx]);
    end
  end

  cp_batch_both_modes: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sorted_take && sorted_last &&
      ((batch_modes | mode_bit(mode[sorted_ctx])) & 3'b011) == 3'b011);

  cp_batch_three_modes: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sorted_take && sorted_last && (batch_modes | mode_bit(mode[sorted_ctx])) == 3'b111);

  cp_treelet_none: cover property (@(posedge i_clk) disable iff (!i_rst_n) match_seen.none);
  cp_treelet_one: cover property (@(posedge i_clk) disable iff (!i_rst_n) match_seen.one);
  cp_treelet_overlap: cover property (@(posedge i_clk) disable iff (!i_rst_n) match_seen.several);
  cp_treelet_entry_15: cover property (@(posedge i_clk) disable iff (!i_rst_n) match_seen.entry_15);
  cp_treelet_clamped: cover property (@(posedge i_clk) disable iff (!i_rst_n) match_seen.clamped);
  cp_treelet_disabled: cover property (@(posedge i_clk) disable iff (!i_rst_n) match_seen.disabled);
  cp_treelet_other_owner: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      match_seen.other_owner);

endmodule

bind ath_rsu tb_cover_keys u_tb_cover_keys (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .apb_write_ok(i_apb_psel && i_apb_penable && i_apb_pwrite && o_apb_pready && !o_apb_pslverr),
    .apb_addr    (i_apb_paddr),
    .apb_wdata   (i_apb_pwdata),
    .apb_strb    (i_apb_pstrb),
    .sorted_take (sorted_valid && sorted_ready),
    .sorted_ctx  (sorted_data.pair.key.ctx),
    .sorted_last (sorted_data.batch_last),
    .key_take    (kg_in_valid && kg_in_ready),
    .key_item    (kg_in_data)
);
