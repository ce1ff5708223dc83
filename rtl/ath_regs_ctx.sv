// Per-context registers of the register file, in the blocks at 0x100 + 0x20 * context. The
// register file decodes and answers the access, and we give it the addressed word, whether the
// address is mapped or read-only, and whether a write is refused, then store the write when it
// commits with i_write. CTX_KEY, CTX_CFG.PORT and the grid of a treelet-mode context are refused
// while the context is busy, and the treelet table takes the grid's lock from us. A registered
// sum of the quota minimums keeps the quota check short.
module ath_regs_ctx
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // access
    input logic [APB_ADDR_W-1:0] i_addr,
    input logic [APB_DATA_W-1:0] i_wdata,
    input logic [3:0] i_strb,
    input logic i_write,
    output logic o_mapped,
    output logic o_read_only,
    output logic o_refused,
    output logic [APB_DATA_W-1:0] o_rd_data,
    // context status
    input ctx_state_e i_ctx_state[N_CTX],
    input logic [COUNT_W-1:0] i_occupancy[N_CTX],
    input logic [HIT_COUNT_W-1:0] i_hits_held[N_CTX],
    output logic [N_CTX-1:0] o_tree_locked,
    // configuration
    output logic [N_CTX-1:0] o_bypass,
    output logic [N_CTX-1:0] o_ctx_port,
    output logic [EXP_W-1:0] o_ctx_exp[N_CTX],
    output logic [BASE_W-1:0] o_ctx_base[N_CTX][3],
    output key_mode_e o_ctx_key_mode[N_CTX],
    output logic [DIR_BITS_W-1:0] o_ctx_dir_bits[N_CTX],
    output logic [COUNT_W-1:0] o_quota_min[N_CTX],
    output logic [COUNT_W-1:0] o_quota_max[N_CTX]
);

  localparam int unsigned BLOCK_LSB = 7;
  localparam int unsigned OFFSET_W = 5;
  localparam int unsigned QUOTA_SUM_W = 13;
  localparam int unsigned QUOTA_MAX_LSB = 16;
  localparam int unsigned KEY_MODE_LSB = 0;
  localparam int unsigned DIR_BITS_LSB = 4;

  // Legal ranges
  localparam int unsigned QUOTA_LIMIT = N_SLOTS;
  localparam int unsigned QUOTA_MIN_TOTAL = BATCH_MAX;

  // Storage
  logic [N_CTX-1:0] bypass_r;
  logic [N_CTX-1:0] port_r;
  logic [EXP_W-1:0] exp_r[N_CTX];
  logic [BASE_W-1:0] base_r[N_CTX][N_AXES];
  logic [COUNT_W-1:0] quota_min_r[N_CTX];
  logic [COUNT_W-1:0] quota_max_r[N_CTX];
  logic [QUOTA_SUM_W-1:0] quota_sum_r;
  logic [N_CTX-1:0][KEY_MODE_W-1:0] key_mode_r;
  logic [N_CTX-1:0][DIR_BITS_W-1:0] dir_bits_r;

  // Address decode
  logic in_block;
  logic [CTX_W-1:0] ctx;
  logic [APB_ADDR_W-1:0] offset;
  logic sel_cfg;
  logic sel_exp;
  logic [N_AXES-1:0] sel_base;
  logic sel_quota;
  logic sel_occ;
  logic sel_key;

  assign in_block = (i_addr[APB_ADDR_W-1:BLOCK_LSB] == REG_CTX_BASE[APB_ADDR_W-1:BLOCK_LSB]);
  assign ctx = i_addr[OFFSET_W+:CTX_W];
  assign offset = APB_ADDR_W'(i_addr[OFFSET_W-1:0]);
  assign sel_cfg = in_block && (offset == REG_CTX_CFG);
  assign sel_exp = in_block && (offset == REG_CTX_EXP);
  assign sel_base[0] = in_block && (offset == REG_CTX_BASE_X);
  assign sel_base[1] = in_block && (offset == REG_CTX_BASE_Y);
  assign sel_base[2] = in_block && (offset == REG_CTX_BASE_Z);
  assign sel_quota = in_block && (offset == REG_CTX_QUOTA);
  assign sel_occ = in_block && (offset == REG_CTX_OCC);
  assign sel_key = in_block && (offset == REG_CTX_KEY);

  assign o_read_only = sel_occ;
  assign o_mapped = sel_cfg || sel_exp || (|sel_base) || sel_quota || sel_occ || sel_key;

  // Read word
  logic [APB_DATA_W-1:0] read_word;

  always_comb begin
    read_word = '0;
    if (sel_cfg) begin
      read_word[CTX_CFG_BYPASS_BIT] = bypass_r[ctx];
      read_word[CTX_CFG_PORT_BIT] = port_r[ctx];
      read_word[CTX_CFG_STATE_LSB+:2] = i_ctx_state[ctx];
    end
    if (sel_exp) read_word = APB_DATA_W'(exp_r[ctx]);
    for (int axis = 0; axis < N_AXES; axis++) begin
      if (sel_base[axis]) read_word = APB_DATA_W'(base_r[ctx][axis]);
    end
    if (sel_quota) begin
      read_word[COUNT_W-1:0] = quota_min_r[ctx];
      read_word[QUOTA_MAX_LSB+:COUNT_W] = quota_max_r[ctx];
    end
    if (sel_occ) read_word = APB_DATA_W'(i_occupancy[ctx]);
    if (sel_key) begin
      read_word[KEY_MODE_LSB+:KEY_MODE_W] = key_mode_r[ctx];
      read_word[DIR_BITS_LSB+:DIR_BITS_W] = dir_bits_r[ctx];
    end
  end

  assign o_rd_data = read_word;

  // Merged write values
  // The read word is the old value of every writable field. The quota and key checks merge
  // from their own registers instead, to keep the read word's select chain out of the quota
  // adder's path to the commit. The merged words also carry bus bits and read-only fields that
  // no register takes.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] write_word;
  logic [APB_DATA_W-1:0] quota_old;
  logic [APB_DATA_W-1:0] quota_word;
  logic [APB_DATA_W-1:0] key_old;
  logic [APB_DATA_W-1:0] key_word;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    quota_old = '0;
    quota_old[COUNT_W-1:0] = quota_min_r[ctx];
    quota_old[QUOTA_MAX_LSB+:COUNT_W] = quota_max_r[ctx];
    key_old = '0;
    key_old[KEY_MODE_LSB+:KEY_MODE_W] = key_mode_r[ctx];
    key_old[DIR_BITS_LSB+:DIR_BITS_W] = dir_bits_r[ctx];
    for (int lane = 0; lane < 4; lane++) begin
      write_word[lane*8+:8] = i_strb[lane] ? i_wdata[lane*8+:8] : read_word[lane*8+:8];
      quota_word[lane*8+:8] = i_strb[lane] ? i_wdata[lane*8+:8] : quota_old[lane*8+:8];
      key_word[lane*8+:8]   = i_strb[lane] ? i_wdata[lane*8+:8] : key_old[lane*8+:8];
    end
  end

  // Legality
  logic [COUNT_W-1:0] new_min;
  logic [COUNT_W-1:0] new_max;
  logic [QUOTA_SUM_W-1:0] new_quota_sum;
  logic [DIR_BITS_W-1:0] new_dir_bits;
  logic [KEY_MODE_W-1:0] new_mode;
  logic [N_CTX-1:0] key_locked;
  logic [N_CTX-1:0] grid_locked;
  logic [N_CTX-1:0] port_locked;
  logic port_change;
  logic bad_quota;
  logic bad_key;
  logic bad_grid;
  logic bad_port;

  assign new_min = quota_word[COUNT_W-1:0];
  assign new_max = quota_word[QUOTA_MAX_LSB+:COUNT_W];
  assign new_quota_sum = quota_sum_r - QUOTA_SUM_W'(quota_min_r[ctx]) + QUOTA_SUM_W'(new_min);
  assign new_dir_bits = key_word[DIR_BITS_LSB+:DIR_BITS_W];
  assign new_mode = key_word[KEY_MODE_LSB+:KEY_MODE_W];

  // The state and occupancy come straight from flip-flops. We reduce each context's pair
  // before the select, so the select is the only logic they add to the response path.
  for (genvar c = 0; c < N_CTX; c++) begin : g_key_locked
    assign key_locked[c]  = (i_ctx_state[c] != CTX_DISABLED) || (i_occupancy[c] != '0);
    assign grid_locked[c] = (key_mode_r[c] == KEY_TREELET) && key_locked[c];
    assign port_locked[c] = key_locked[c] || (i_hits_held[c] != '0);
  end

  // PORT is in byte lane 0, so the merged value is the bus bit or the stored one
  assign port_change = i_strb[0] && (i_wdata[CTX_CFG_PORT_BIT] != port_r[ctx]);

  assign bad_quota = (new_min > new_max) || (new_max == '0) || (new_max > COUNT_W'(QUOTA_LIMIT)) ||
      (new_quota_sum > QUOTA_SUM_W'(QUOTA_MIN_TOTAL));
  assign bad_key = key_locked[ctx] || (new_mode > KEY_TREELET) ||
      (new_dir_bits < DIR_BITS_W'(DIR_BITS_MIN)) || (new_dir_bits > DIR_BITS_W'(DIR_BITS_MAX));
  assign bad_grid = grid_locked[ctx];
  assign bad_port = port_change && port_locked[ctx];
  assign o_refused = (sel_quota && bad_quota) || (sel_key && bad_key) ||
      ((sel_exp || (|sel_base)) && bad_grid) || (sel_cfg && bad_port);

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= '0;
      port_r <= '0;
      exp_r <= '{default: '0};
      base_r <= '{default: '{default: '0}};
      quota_min_r <= '{default: QUOTA_MIN_RESET};
      quota_max_r <= '{default: QUOTA_MAX_RESET};
      quota_sum_r <= QUOTA_SUM_W'(N_CTX * QUOTA_MIN_RESET);
      key_mode_r <= {N_CTX{KEY_ORIGIN}};
      dir_bits_r <= {N_CTX{DIR_BITS_RESET}};
    end else if (i_write) begin
      if (sel_cfg) begin
        bypass_r[ctx] <= write_word[CTX_CFG_BYPASS_BIT];
        port_r[ctx] <= write_word[CTX_CFG_PORT_BIT];
      end
      if (sel_exp) exp_r[ctx] <= write_word[EXP_W-1:0];
      for (int axis = 0; axis < N_AXES; axis++) begin
        if (sel_base[axis]) base_r[ctx][axis] <= write_word[BASE_W-1:0];
      end
      if (sel_quota) begin
        quota_min_r[ctx] <= new_min;
        quota_max_r[ctx] <= new_max;
        quota_sum_r <= new_quota_sum;
      end
      if (sel_key) begin
        key_mode_r[ctx] <= new_mode;
        dir_bits_r[ctx] <= new_dir_bits;
      end
    end
  end

  // Outputs
  assign o_tree_locked = grid_locked;
  assign o_bypass = bypass_r;
  assign o_ctx_port = port_r;
  assign o_ctx_exp = exp_r;
  assign o_ctx_base = base_r;
  assign o_quota_min = quota_min_r;
  assign o_quota_max = quota_max_r;
  for (genvar c = 0; c < N_CTX; c++) begin : g_key
    assign o_ctx_key_mode[c] = key_mode_e'(key_mode_r[c]);
    assign o_ctx_dir_bits[c] = dir_bits_r[c];
  end

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  a_commit_legal :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_write && o_mapped |-> !o_read_only && !o_refused);

  a_quota_sum :
  assert property (@(posedge i_clk) disable iff (in_reset)
      quota_sum_r == QUOTA_SUM_W'(quota_min_r[0]) + QUOTA_SUM_W'(quota_min_r[1]) +
      QUOTA_SUM_W'(quota_min_r[2]) + QUOTA_SUM_W'(quota_min_r[3]));

  a_quota_sum_legal :
  assert property (@(posedge i_clk) disable iff (in_reset)
      quota_sum_r <= QUOTA_SUM_W'(QUOTA_MIN_TOTAL));

  // Mode and DIR_BITS, and the grid, of each context for the checks below
  logic [N_CTX-1:0][KEY_MODE_W+DIR_BITS_W-1:0] key_setting;
  logic [N_CTX-1:0][EXP_W+N_AXES*BASE_W-1:0] grid;
  logic [N_CTX-1:0] treelet_busy;

  // The checks against the cycle before skip the first cycle after reset, because the reset
  // moves these registers without a write
  for (genvar c = 0; c < N_CTX; c++) begin : g_key_checks
    assign key_setting[c] = {key_mode_r[c], dir_bits_r[c]};
    assign grid[c] = {exp_r[c], base_r[c][2], base_r[c][1], base_r[c][0]};
    assign treelet_busy[c] = (key_mode_r[c] == KEY_TREELET) && (i_occupancy[c] != '0);

    a_key_mode_legal :
    assert property (@(posedge i_clk) disable iff (in_reset) key_mode_r[c] <= KEY_TREELET);

    a_dir_bits_legal :
    assert property (@(posedge i_clk) disable iff (in_reset)
        (dir_bits_r[c] >= DIR_BITS_W'(DIR_BITS_MIN)) &&
        (dir_bits_r[c] <= DIR_BITS_W'(DIR_BITS_MAX)));

    a_key_from_write :
    assert property (@(posedge i_clk) disable iff (in_reset) $past(
        i_rst_n
    ) && $changed(
        key_setting[c]
    ) |-> $past(
        i_write && sel_key && (ctx == CTX_W'(c))
    ));

    // A context never holds rays of both key modes
    a_key_change_idle :
    assert property (@(posedge i_clk) disable iff (in_reset) $past(
        i_rst_n
    ) && $changed(
        key_setting[c]
    ) |-> $past(
        !key_locked[c]
    ));

    a_grid_change_unlocked :
    assert property (@(posedge i_clk) disable iff (in_reset) $past(
        i_rst_n
    ) && $changed(
        grid[c]
    ) |-> $past(
        !grid_locked[c]
    ));

    a_treelet_busy_stable :
    assert property (@(posedge i_clk) disable iff (in_reset) treelet_busy[c] |=> $stable(
        key_mode_r[c]
    ) && $stable(
        grid[c]
    ));

    // A context changes its input only while it is DISABLED and holds no slot and no hit
    a_port_change_idle :
    assert property (@(posedge i_clk) disable iff (in_reset) $past(
        i_rst_n
    ) && $changed(
        port_r[c]
    ) |-> $past(
        i_write && sel_cfg && (ctx == CTX_W'(c)) && !port_locked[c]
    ));

    a_port_write_refused :
    assert property (@(posedge i_clk) disable iff (in_reset)
        sel_cfg && (ctx == CTX_W'(c)) && i_strb[0] &&
        (i_wdata[CTX_CFG_PORT_BIT] != port_r[c]) && port_locked[c] |-> o_refused);
  end
`endif

endmodule
