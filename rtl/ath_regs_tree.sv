// Treelet table of the register file, 16 entries at 0x300 + 8 * entry. Like the context bank,
// we give the register file the addressed word, whether the address is mapped and whether the
// merged write is refused. A write is refused when it would touch an enabled entry of a locked
// treelet-mode context, before or after the merge. Unlike the other banks we commit a write
// ourselves, from the access strobe and our own verdict.
module ath_regs_tree
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // access
    input logic [APB_ADDR_W-1:0] i_addr,
    input logic [APB_DATA_W-1:0] i_wdata,
    input logic [3:0] i_strb,
    input logic i_write_access,
    output logic o_mapped,
    output logic o_refused,
    output logic [APB_DATA_W-1:0] o_rd_data,
    // context locks
    input logic [N_CTX-1:0] i_tree_locked,
    // table
    output treelet_entry_t o_treelets[N_TREELETS]
);

  localparam int unsigned ENTRY_LSB = $clog2(REG_TREE_STRIDE);
  localparam int unsigned BLOCK_LSB = ENTRY_LSB + TREELET_INDEX_W;
  localparam int unsigned TOP_LANE = 3;
  localparam treelet_entry_t ENTRY_RESET = '{
      enable: 1'b0,
      owner: '0,
      low: {N_AXES{TREE_LOW_RESET}},
      high: {N_AXES{TREE_HIGH_RESET}}
  };

  // Storage
  treelet_entry_t [N_TREELETS-1:0] entry_r;

  // Address decode
  logic in_block;
  logic [TREELET_INDEX_W-1:0] index;
  logic [APB_ADDR_W-1:0] offset;
  logic sel_lo;
  logic sel_hi;

  assign in_block = (i_addr[APB_ADDR_W-1:BLOCK_LSB] == REG_TREE_BASE[APB_ADDR_W-1:BLOCK_LSB]);
  assign index = i_addr[ENTRY_LSB+:TREELET_INDEX_W];
  assign offset = APB_ADDR_W'(i_addr[ENTRY_LSB-1:0]);
  assign sel_lo = in_block && (offset == REG_TREE_LO);
  assign sel_hi = in_block && (offset == REG_TREE_HI);

  assign o_mapped = sel_lo || sel_hi;

  // Read word
  treelet_entry_t entry;
  logic [APB_DATA_W-1:0] read_word;

  assign entry = entry_r[index];

  always_comb begin
    read_word = '0;
    if (sel_lo) begin
      read_word[MORTON_W-1:0] = entry.low;
      read_word[TREE_OWNER_LSB+:CTX_W] = entry.owner;
    end
    if (sel_hi) begin
      read_word[MORTON_W-1:0] = entry.high;
      read_word[TREE_ENABLE_BIT] = entry.enable;
    end
  end

  assign o_rd_data = read_word;

  // Locks
  // The context bank gives us one lock per context, and we reduce each entry to one bit from
  // its own flip-flops, so only the address select sits in front of the verdict.
  logic [N_TREELETS-1:0] entry_locked;

  for (genvar i = 0; i < N_TREELETS; i++) begin : g_entry_locked
    assign entry_locked[i] = entry_r[i].enable && i_tree_locked[entry_r[i].owner];
  end

  // Legality
  logic new_enable;
  logic [CTX_W-1:0] new_owner;
  logic new_locked;

  assign new_enable = (sel_hi && i_strb[TOP_LANE]) ? i_wdata[TREE_ENABLE_BIT] : entry.enable;
  assign new_owner  = (sel_lo && i_strb[TOP_LANE]) ? i_wdata[TREE_OWNER_LSB+:CTX_W] : entry.owner;
  assign new_locked = new_enable && i_tree_locked[new_owner];
  assign o_refused  = o_mapped && (entry_locked[index] || new_locked);

  // Commit
  // The register file's own verdict reaches its registers through the quota adder. We commit on
  // our verdict instead, which is the same for a table address, to keep the adder out of the
  // enables of these 1,008 flip-flops.
  logic commit;
  logic [N_TREELETS-1:0] write_lo;
  logic [N_TREELETS-1:0] write_hi;

  assign commit = i_write_access && o_mapped && !o_refused;

  for (genvar i = 0; i < N_TREELETS; i++) begin : g_write
    assign write_lo[i] = commit && sel_lo && (index == TREELET_INDEX_W'(i));
    assign write_hi[i] = commit && sel_hi && (index == TREELET_INDEX_W'(i));
  end

  // Each entry merges the bus word with its own value, so the read select stays off the data
  // path. Bit 30 of TREE_HI is held by no register.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] lo_merged[N_TREELETS];
  logic [APB_DATA_W-1:0] hi_merged[N_TREELETS];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < N_TREELETS; i++) begin
      lo_merged[i] = {entry_r[i].owner, entry_r[i].low};
      hi_merged[i] = {entry_r[i].enable, 1'b0, entry_r[i].high};
      for (int lane = 0; lane < 4; lane++) begin
        if (i_strb[lane]) begin
          lo_merged[i][lane*8+:8] = i_wdata[lane*8+:8];
          hi_merged[i][lane*8+:8] = i_wdata[lane*8+:8];
        end
      end
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= {N_TREELETS{ENTRY_RESET}};
    end else begin
      for (int i = 0; i < N_TREELETS; i++) begin
        if (write_lo[i]) begin
          entry_r[i].low   <= lo_merged[i][MORTON_W-1:0];
          entry_r[i].owner <= lo_merged[i][TREE_OWNER_LSB+:CTX_W];
        end
        if (write_hi[i]) begin
          entry_r[i].high   <= hi_merged[i][MORTON_W-1:0];
          entry_r[i].enable <= hi_merged[i][TREE_ENABLE_BIT];
        end
      end
    end
  end

  for (genvar i = 0; i < N_TREELETS; i++) begin : g_out
    assign o_treelets[i] = entry_r[i];
  end

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  // Locks and entries of the previous cycle, kept by hand because $past does not index well
  logic [N_CTX-1:0] locked_prev_r;
  treelet_entry_t [N_TREELETS-1:0] entry_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_prev_r <= '0;
      entry_prev_r  <= {N_TREELETS{ENTRY_RESET}};
    end else begin
      locked_prev_r <= i_tree_locked;
      entry_prev_r  <= entry_r;
    end
  end

  a_one_write :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0({write_lo, write_hi}));

  for (genvar i = 0; i < N_TREELETS; i++) begin : g_entry_checks
    // An enabled entry of a locked context holds
    a_locked_entry_stable :
    assert property (@(posedge i_clk) disable iff (in_reset)
        entry_prev_r[i].enable && locked_prev_r[entry_prev_r[i].owner] |->
        entry_r[i] == entry_prev_r[i]);

    // No write hands an enabled entry to a context that was locked
    a_no_new_locked_entry :
    assert property (@(posedge i_clk) disable iff (in_reset)
        (entry_r[i] != entry_prev_r[i]) && entry_r[i].enable |->
        !locked_prev_r[entry_r[i].owner]);

    a_entry_from_write :
    assert property (@(posedge i_clk) disable iff (in_reset)
        entry_r[i] != entry_prev_r[i] |-> $past(
        write_lo[i] || write_hi[i]
    ));
  end
`endif

endmodule
