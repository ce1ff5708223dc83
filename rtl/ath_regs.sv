// APB4 register file: configuration, context commands, status, interrupts and counters.
// We decode in the first access cycle, apply a write at its end and answer from flip-flops in
// the second, so every access has one wait state. A write is merged under PSTRB and checked
// before anything changes. A registered sum of the quota minimums keeps that check short.
module ath_regs
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // APB4
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [3:0] i_pstrb,
    input logic [2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic o_pready,
    output logic o_pslverr,
    output logic o_irq,
    // configuration
    output logic [N_CTX-1:0] o_bypass,
    output logic [EXP_W-1:0] o_ctx_exp[N_CTX],
    output logic [BASE_W-1:0] o_ctx_base[N_CTX][3],
    output logic [COUNT_W-1:0] o_quota_min[N_CTX],
    output logic [COUNT_W-1:0] o_quota_max[N_CTX],
    output logic [BATCH_LEN_W-1:0] o_threshold,
    output logic [15:0] o_timeout,
    output logic [COUNT_W-1:0] o_watermark,
    output logic [4:0] o_prefix_len,
    // commands
    output logic o_cmd_valid,
    output cmd_e o_cmd,
    output logic [CTX_W-1:0] o_cmd_ctx,
    output logic [AXI_ADDR_W-1:0] o_save_addr,
    output logic [AXI_ADDR_W-1:0] o_restore_addr,
    output logic [RECORD_COUNT_W-1:0] o_restore_count,
    output logic [HIT_COUNT_W-1:0] o_hit_threshold,
    output logic [HIT_TIMEOUT_W-1:0] o_hit_timeout,
    output logic o_hit_flush,
    // status
    input ctx_state_e i_ctx_state[N_CTX],
    input logic [COUNT_W-1:0] i_occupancy[N_CTX],
    input logic [COUNT_W-1:0] i_free_count,
    input logic i_save_busy,
    input logic i_restore_busy,
    input logic [RECORD_COUNT_W-1:0] i_save_records,
    input logic [RECORD_COUNT_W-1:0] i_restore_records,
    input logic i_batch_busy,
    input logic i_pass1_busy,
    input logic i_pass2_busy,
    // events
    input logic i_ev_ray_in,
    input logic i_ev_ray_out,
    input logic i_ev_packet,
    input logic i_ev_full_packet,
    input logic i_ev_drop_in,
    input logic i_ev_drop_out,
    input logic i_ev_nan,
    input logic i_ev_close,
    input close_cause_e i_ev_close_cause,
    input logic i_ev_in_stall,
    input logic i_ev_out_stall,
    input logic i_ev_saved,
    input logic i_ev_restored,
    input logic [N_CTX-1:0] i_ev_abort_done,
    input logic [N_CTX-1:0] i_ev_save_done,
    input logic i_ev_restore_done,
    input logic i_ev_save_error,
    input logic i_ev_restore_error,
    input logic i_ev_cmd_error,
    // hit path
    input logic [HIT_COUNT_W-1:0] i_hits_held[N_CTX],
    input logic [HIT_COUNT_W-1:0] i_hit_open_count,
    input logic [HIT_COUNT_W-1:0] i_hit_free_entries,
    input logic i_hit_drain_busy,
    input logic i_hit_flush_pending,
    input logic i_ev_hit_in,
    input logic i_ev_hit_out,
    input logic i_ev_hit_packet,
    input logic i_ev_hit_drop_in,
    input logic i_ev_hit_drop_out,
    input logic i_ev_hit_close,
    input hit_close_e i_ev_hit_close_cause,
    input logic i_ev_hit_out_stall
);

  // Hit path registers: interim values until the register file implements them
  assign o_hit_threshold = HIT_THRESHOLD_RESET;
  assign o_hit_timeout = HIT_TIMEOUT_RESET;
  assign o_hit_flush = 1'b0;


  localparam int unsigned N_AXES = 3;
  localparam int unsigned ADDR_LSB_W = 4;
  localparam int unsigned SAVE_ADDR_W = AXI_ADDR_W - ADDR_LSB_W;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned PREFIX_W = 5;
  localparam int unsigned OPCODE_W = 4;
  localparam int unsigned QUOTA_SUM_W = 13;
  localparam int unsigned QUOTA_MAX_LSB = 16;
  localparam int unsigned CMD_CTX_LSB = 8;
  localparam int unsigned CTX_STATE_LSB = 4;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned CNT_INC_W = 2;

  // Legal ranges
  localparam int unsigned THRESHOLD_MIN = 64;
  localparam int unsigned THRESHOLD_MAX = BATCH_MAX;
  localparam int unsigned WATERMARK_MAX = N_SLOTS;
  localparam int unsigned PREFIX_MAX = MORTON_W;
  localparam int unsigned QUOTA_LIMIT = N_SLOTS;
  localparam int unsigned QUOTA_MIN_TOTAL = BATCH_MAX;

  // Counter indices follow the counter addresses
  localparam int unsigned N_CNT = 15;
  localparam int unsigned CNT_IDX_W = 4;
  localparam int unsigned CNT_RAYS_IN = int'(REG_CNT_RAYS_IN[5:2]);
  localparam int unsigned CNT_RAYS_OUT = int'(REG_CNT_RAYS_OUT[5:2]);
  localparam int unsigned CNT_PACKETS = int'(REG_CNT_PACKETS[5:2]);
  localparam int unsigned CNT_FULL_PACKETS = int'(REG_CNT_FULL_PACKETS[5:2]);
  localparam int unsigned CNT_RAYS_DROPPED = int'(REG_CNT_RAYS_DROPPED[5:2]);
  localparam int unsigned CNT_NAN_RAYS = int'(REG_CNT_NAN_RAYS[5:2]);
  localparam int unsigned CNT_CLOSE_FILL = int'(REG_CNT_CLOSE_FILL[5:2]);
  localparam int unsigned CNT_CLOSE_MARKER = int'(REG_CNT_CLOSE_MARKER[5:2]);
  localparam int unsigned CNT_CLOSE_TIMEOUT = int'(REG_CNT_CLOSE_TIMEOUT[5:2]);
  localparam int unsigned CNT_CLOSE_PRESSURE = int'(REG_CNT_CLOSE_PRESSURE[5:2]);
  localparam int unsigned CNT_CLOSE_STANDING = int'(REG_CNT_CLOSE_STANDING[5:2]);
  localparam int unsigned CNT_IN_STALL = int'(REG_CNT_IN_STALL[5:2]);
  localparam int unsigned CNT_OUT_STALL = int'(REG_CNT_OUT_STALL[5:2]);
  localparam int unsigned CNT_RAYS_SAVED = int'(REG_CNT_RAYS_SAVED[5:2]);
  localparam int unsigned CNT_RAYS_RESTORED = int'(REG_CNT_RAYS_RESTORED[5:2]);

  // Byte lane merge under PSTRB
  function automatic logic [APB_DATA_W-1:0] merge_lanes(input logic [APB_DATA_W-1:0] old_value,
                                                        input logic [APB_DATA_W-1:0] new_value,
                                                        input logic [3:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  // Storage
  logic [BATCH_LEN_W-1:0] threshold_r;
  logic [TIMEOUT_W-1:0] timeout_r;
  logic [COUNT_W-1:0] watermark_r;
  logic [PREFIX_W-1:0] prefix_r;
  logic [SAVE_ADDR_W-1:0] save_addr_r;
  logic [SAVE_ADDR_W-1:0] restore_addr_r;
  logic [RECORD_COUNT_W-1:0] restore_count_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic irq_r;
  logic [N_CTX-1:0] bypass_r;
  logic [EXP_W-1:0] exp_r[N_CTX];
  logic [BASE_W-1:0] base_r[N_CTX][N_AXES];
  logic [COUNT_W-1:0] quota_min_r[N_CTX];
  logic [COUNT_W-1:0] quota_max_r[N_CTX];
  logic [QUOTA_SUM_W-1:0] quota_sum_r;
  logic [CNT_W-1:0] cnt_r[N_CNT];
  logic cmd_valid_r;
  cmd_e cmd_r;
  logic [CTX_W-1:0] cmd_ctx_r;

  // First access cycle
  logic pready_r;
  logic access_first;
  logic write_access;
  logic read_access;

  assign access_first = i_psel && i_penable && !pready_r;
  assign write_access = access_first && i_pwrite;
  assign read_access = access_first && !i_pwrite;

  // Address decode
  logic hit_id;
  logic hit_ctrl;
  logic hit_threshold;
  logic hit_timeout;
  logic hit_watermark;
  logic hit_prefix;
  logic hit_cmd;
  logic hit_save_addr;
  logic hit_restore_addr;
  logic hit_restore_count;
  logic hit_save_records;
  logic hit_restore_records;
  logic hit_status;
  logic hit_irq_status;
  logic hit_irq_enable;
  logic hit_free_count;
  logic in_ctx_block;
  logic [CTX_W-1:0] ctx_sel;
  logic [APB_ADDR_W-1:0] ctx_offset;
  logic hit_ctx_cfg;
  logic hit_ctx_exp;
  logic [N_AXES-1:0] hit_ctx_base;
  logic hit_ctx_quota;
  logic hit_ctx_occ;
  logic in_cnt_block;
  logic [CNT_IDX_W-1:0] cnt_sel;
  logic hit_cnt;
  logic mapped;
  logic read_only;

  assign hit_id = (i_paddr == REG_ID);
  assign hit_ctrl = (i_paddr == REG_CTRL);
  assign hit_threshold = (i_paddr == REG_THRESHOLD);
  assign hit_timeout = (i_paddr == REG_TIMEOUT);
  assign hit_watermark = (i_paddr == REG_WATERMARK);
  assign hit_prefix = (i_paddr == REG_PREFIX);
  assign hit_cmd = (i_paddr == REG_CMD);
  assign hit_save_addr = (i_paddr == REG_SAVE_ADDR);
  assign hit_restore_addr = (i_paddr == REG_RESTORE_ADDR);
  assign hit_restore_count = (i_paddr == REG_RESTORE_COUNT);
  assign hit_save_records = (i_paddr == REG_SAVE_RECORDS);
  assign hit_restore_records = (i_paddr == REG_RESTORE_RECORDS);
  assign hit_status = (i_paddr == REG_STATUS);
  assign hit_irq_status = (i_paddr == REG_IRQ_STATUS);
  assign hit_irq_enable = (i_paddr == REG_IRQ_ENABLE);
  assign hit_free_count = (i_paddr == REG_FREE_COUNT);

  // Context blocks sit at 0x100, 0x120, 0x140 and 0x160
  assign in_ctx_block = (i_paddr[APB_ADDR_W-1:7] == REG_CTX_BASE[APB_ADDR_W-1:7]);
  assign ctx_sel = i_paddr[6:5];
  assign ctx_offset = {7'd0, i_paddr[4:0]};
  assign hit_ctx_cfg = in_ctx_block && (ctx_offset == REG_CTX_CFG);
  assign hit_ctx_exp = in_ctx_block && (ctx_offset == REG_CTX_EXP);
  assign hit_ctx_base[0] = in_ctx_block && (ctx_offset == REG_CTX_BASE_X);
  assign hit_ctx_base[1] = in_ctx_block && (ctx_offset == REG_CTX_BASE_Y);
  assign hit_ctx_base[2] = in_ctx_block && (ctx_offset == REG_CTX_BASE_Z);
  assign hit_ctx_quota = in_ctx_block && (ctx_offset == REG_CTX_QUOTA);
  assign hit_ctx_occ = in_ctx_block && (ctx_offset == REG_CTX_OCC);

  // Counters at 0x200 to 0x238
  assign in_cnt_block = (i_paddr[APB_ADDR_W-1:6] == REG_CNT_RAYS_IN[APB_ADDR_W-1:6]);
  assign cnt_sel = i_paddr[5:2];
  assign hit_cnt = in_cnt_block && (i_paddr[1:0] == 2'd0) && (cnt_sel < CNT_IDX_W'(N_CNT));

  assign read_only = hit_id || hit_save_records || hit_restore_records || hit_status ||
      hit_free_count || hit_ctx_occ || hit_cnt;
  assign mapped = read_only || hit_ctrl || hit_threshold || hit_timeout || hit_watermark ||
      hit_prefix || hit_cmd || hit_save_addr || hit_restore_addr || hit_restore_count ||
      hit_irq_status || hit_irq_enable || hit_ctx_cfg || hit_ctx_exp || (|hit_ctx_base) ||
      hit_ctx_quota;

  // Merged write values
  // The merged words carry bus bits that a register does not hold
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] wr_threshold;
  logic [APB_DATA_W-1:0] wr_timeout;
  logic [APB_DATA_W-1:0] wr_watermark;
  logic [APB_DATA_W-1:0] wr_prefix;
  logic [APB_DATA_W-1:0] wr_plain;
  logic [APB_DATA_W-1:0] wr_save_addr;
  logic [APB_DATA_W-1:0] wr_restore_addr;
  logic [APB_DATA_W-1:0] wr_restore_count;
  logic [APB_DATA_W-1:0] wr_irq_enable;
  logic [APB_DATA_W-1:0] wr_ctx_cfg;
  logic [APB_DATA_W-1:0] wr_ctx_exp;
  logic [APB_DATA_W-1:0] wr_ctx_base[N_AXES];
  logic [APB_DATA_W-1:0] wr_ctx_quota;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_threshold = merge_lanes(APB_DATA_W'(threshold_r), i_pwdata, i_pstrb);
  assign wr_timeout = merge_lanes(APB_DATA_W'(timeout_r), i_pwdata, i_pstrb);
  assign wr_watermark = merge_lanes(APB_DATA_W'(watermark_r), i_pwdata, i_pstrb);
  assign wr_prefix = merge_lanes(APB_DATA_W'(prefix_r), i_pwdata, i_pstrb);
  assign wr_save_addr = merge_lanes({save_addr_r, 4'd0}, i_pwdata, i_pstrb);
  assign wr_restore_addr = merge_lanes({restore_addr_r, 4'd0}, i_pwdata, i_pstrb);
  assign wr_restore_count = merge_lanes(APB_DATA_W'(restore_count_r), i_pwdata, i_pstrb);
  assign wr_irq_enable = merge_lanes(APB_DATA_W'(irq_enable_r), i_pwdata, i_pstrb);
  assign wr_ctx_cfg = merge_lanes(APB_DATA_W'(bypass_r[ctx_sel]), i_pwdata, i_pstrb);
  assign wr_ctx_exp = merge_lanes(APB_DATA_W'(exp_r[ctx_sel]), i_pwdata, i_pstrb);
  for (genvar axis = 0; axis < N_AXES; axis++) begin : g_wr_base
    assign wr_ctx_base[axis] = merge_lanes(APB_DATA_W'(base_r[ctx_sel][axis]), i_pwdata, i_pstrb);
  end
  assign wr_ctx_quota = merge_lanes(
      {4'd0, quota_max_r[ctx_sel], 4'd0, quota_min_r[ctx_sel]}, i_pwdata, i_pstrb
  );

  // CTRL, CMD and the W1C mask have an old value of zero
  assign wr_plain = merge_lanes('0, i_pwdata, i_pstrb);

  // Legality
  logic [BATCH_LEN_W-1:0] new_threshold;
  logic [COUNT_W-1:0] new_watermark;
  logic [PREFIX_W-1:0] new_prefix;
  logic [OPCODE_W-1:0] new_opcode;
  logic [COUNT_W-1:0] new_min;
  logic [COUNT_W-1:0] new_max;
  logic [QUOTA_SUM_W-1:0] new_quota_sum;
  logic bad_threshold;
  logic bad_watermark;
  logic bad_prefix;
  logic bad_opcode;
  logic bad_quota;
  logic write_error;
  logic write_ok;

  assign new_threshold = wr_threshold[BATCH_LEN_W-1:0];
  assign new_watermark = wr_watermark[COUNT_W-1:0];
  assign new_prefix = wr_prefix[PREFIX_W-1:0];
  assign new_opcode = wr_plain[OPCODE_W-1:0];
  assign new_min = wr_ctx_quota[COUNT_W-1:0];
  assign new_max = wr_ctx_quota[QUOTA_MAX_LSB+:COUNT_W];
  assign new_quota_sum = quota_sum_r - QUOTA_SUM_W'(quota_min_r[ctx_sel]) + QUOTA_SUM_W'(new_min);

  assign bad_threshold = (new_threshold < BATCH_LEN_W'(THRESHOLD_MIN)) ||
      (new_threshold > BATCH_LEN_W'(THRESHOLD_MAX));
  assign bad_watermark = (new_watermark > COUNT_W'(WATERMARK_MAX));
  assign bad_prefix = (new_prefix > PREFIX_W'(PREFIX_MAX));
  assign bad_opcode = (new_opcode == '0) || (new_opcode > OPCODE_W'(6));
  assign bad_quota = (new_min > new_max) || (new_max == '0) || (new_max > COUNT_W'(QUOTA_LIMIT)) ||
      (new_quota_sum > QUOTA_SUM_W'(QUOTA_MIN_TOTAL));

  assign write_error = !mapped || read_only || (hit_threshold && bad_threshold) ||
      (hit_watermark && bad_watermark) || (hit_prefix && bad_prefix) || (hit_cmd && bad_opcode) ||
      (hit_ctx_quota && bad_quota);
  assign write_ok = write_access && !write_error;

  // Read mux
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] read_data;

  always_comb begin
    status_word = '0;
    for (int c = 0; c < N_CTX; c++) begin
      status_word[2*c+:2] = i_ctx_state[c];
    end
    status_word[8]  = i_save_busy;
    status_word[9]  = i_restore_busy;
    status_word[10] = i_batch_busy;
    status_word[11] = i_pass1_busy;
    status_word[12] = i_pass2_busy;
  end

  always_comb begin
    read_data = '0;
    if (hit_id) read_data = ID_VALUE;
    if (hit_threshold) read_data = APB_DATA_W'(threshold_r);
    if (hit_timeout) read_data = APB_DATA_W'(timeout_r);
    if (hit_watermark) read_data = APB_DATA_W'(watermark_r);
    if (hit_prefix) read_data = APB_DATA_W'(prefix_r);
    if (hit_save_addr) read_data = {save_addr_r, 4'd0};
    if (hit_restore_addr) read_data = {restore_addr_r, 4'd0};
    if (hit_restore_count) read_data = APB_DATA_W'(restore_count_r);
    if (hit_save_records) read_data = APB_DATA_W'(i_save_records);
    if (hit_restore_records) read_data = APB_DATA_W'(i_restore_records);
    if (hit_status) read_data = status_word;
    if (hit_irq_status) read_data = APB_DATA_W'(irq_status_r);
    if (hit_irq_enable) read_data = APB_DATA_W'(irq_enable_r);
    if (hit_free_count) read_data = APB_DATA_W'(i_free_count);
    if (hit_ctx_cfg) begin
      read_data[0] = bypass_r[ctx_sel];
      read_data[CTX_STATE_LSB+:2] = i_ctx_state[ctx_sel];
    end
    if (hit_ctx_exp) read_data = APB_DATA_W'(exp_r[ctx_sel]);
    for (int axis = 0; axis < N_AXES; axis++) begin
      if (hit_ctx_base[axis]) read_data = APB_DATA_W'(base_r[ctx_sel][axis]);
    end
    if (hit_ctx_quota) begin
      read_data[COUNT_W-1:0] = quota_min_r[ctx_sel];
      read_data[QUOTA_MAX_LSB+:COUNT_W] = quota_max_r[ctx_sel];
    end
    if (hit_ctx_occ) read_data = APB_DATA_W'(i_occupancy[ctx_sel]);
    if (hit_cnt) read_data = cnt_r[cnt_sel];
  end

  // Response registers
  logic pslverr_r;
  logic [APB_DATA_W-1:0] prdata_r;

  // PRDATA reads zero outside a read response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
    end else begin
      pready_r  <= access_first;
      pslverr_r <= access_first && (i_pwrite ? write_error : !mapped);
      prdata_r  <= read_access ? read_data : '0;
    end
  end

  assign o_prdata  = prdata_r;
  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;

  // Global configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_r <= THRESHOLD_RESET;
      timeout_r <= TIMEOUT_RESET;
      watermark_r <= WATERMARK_RESET;
      prefix_r <= PREFIX_RESET;
      save_addr_r <= '0;
      restore_addr_r <= '0;
      restore_count_r <= '0;
      irq_enable_r <= '0;
    end else if (write_ok) begin
      if (hit_threshold) threshold_r <= new_threshold;
      if (hit_timeout) timeout_r <= wr_timeout[TIMEOUT_W-1:0];
      if (hit_watermark) watermark_r <= new_watermark;
      if (hit_prefix) prefix_r <= new_prefix;
      if (hit_save_addr) save_addr_r <= wr_save_addr[AXI_ADDR_W-1:ADDR_LSB_W];
      if (hit_restore_addr) restore_addr_r <= wr_restore_addr[AXI_ADDR_W-1:ADDR_LSB_W];
      if (hit_restore_count) restore_count_r <= wr_restore_count[RECORD_COUNT_W-1:0];
      if (hit_irq_enable) irq_enable_r <= wr_irq_enable[IRQ_W-1:0];
    end
  end

  // Per-context configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= '0;
      exp_r <= '{default: '0};
      base_r <= '{default: '{default: '0}};
      quota_min_r <= '{default: QUOTA_MIN_RESET};
      quota_max_r <= '{default: QUOTA_MAX_RESET};
      quota_sum_r <= QUOTA_SUM_W'(N_CTX * QUOTA_MIN_RESET);
    end else if (write_ok) begin
      if (hit_ctx_cfg) bypass_r[ctx_sel] <= wr_ctx_cfg[0];
      if (hit_ctx_exp) exp_r[ctx_sel] <= wr_ctx_exp[EXP_W-1:0];
      for (int axis = 0; axis < N_AXES; axis++) begin
        if (hit_ctx_base[axis]) base_r[ctx_sel][axis] <= wr_ctx_base[axis][BASE_W-1:0];
      end
      if (hit_ctx_quota) begin
        quota_min_r[ctx_sel] <= new_min;
        quota_max_r[ctx_sel] <= new_max;
        quota_sum_r <= new_quota_sum;
      end
    end
  end

  // Commands
  cmd_e cmd_decoded;

  always_comb begin
    case (new_opcode)
      4'd1: cmd_decoded = CMD_ENABLE;
      4'd2: cmd_decoded = CMD_DISABLE;
      4'd3: cmd_decoded = CMD_FLUSH;
      4'd4: cmd_decoded = CMD_ABORT;
      4'd5: cmd_decoded = CMD_SAVE;
      default: cmd_decoded = CMD_RESTORE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
      cmd_r <= CMD_ENABLE;
      cmd_ctx_r <= '0;
    end else begin
      cmd_valid_r <= write_ok && hit_cmd;
      if (write_ok && hit_cmd) begin
        cmd_r <= cmd_decoded;
        cmd_ctx_r <= wr_plain[CMD_CTX_LSB+:CTX_W];
      end
    end
  end

  // Interrupt status and line
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_ABORT_DONE_LSB+:N_CTX] = i_ev_abort_done;
    irq_set[IRQ_SAVE_DONE_LSB+:N_CTX] = i_ev_save_done;
    irq_set[IRQ_RESTORE_DONE] = i_ev_restore_done;
    irq_set[IRQ_SAVE_ERROR] = i_ev_save_error;
    irq_set[IRQ_RESTORE_ERROR] = i_ev_restore_error;
    irq_set[IRQ_CMD_ERROR] = i_ev_cmd_error;
    irq_set[IRQ_RAY_DROPPED] = i_ev_drop_in;
    irq_set[IRQ_NAN_RAY] = i_ev_nan;
  end

  // A set wins over a clear in the same cycle
  assign irq_clear = (write_ok && hit_irq_status) ? wr_plain[IRQ_W-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  // Counters
  logic counter_clear;
  logic [CNT_INC_W-1:0] cnt_inc[N_CNT];

  assign counter_clear = write_ok && hit_ctrl && wr_plain[0];

  always_comb begin
    cnt_inc = '{default: '0};
    cnt_inc[CNT_RAYS_IN] = CNT_INC_W'(i_ev_ray_in);
    cnt_inc[CNT_RAYS_OUT] = CNT_INC_W'(i_ev_ray_out);
    cnt_inc[CNT_PACKETS] = CNT_INC_W'(i_ev_packet);
    cnt_inc[CNT_FULL_PACKETS] = CNT_INC_W'(i_ev_full_packet);
    cnt_inc[CNT_RAYS_DROPPED] = CNT_INC_W'(i_ev_drop_in) + CNT_INC_W'(i_ev_drop_out);
    cnt_inc[CNT_NAN_RAYS] = CNT_INC_W'(i_ev_nan);
    cnt_inc[CNT_IN_STALL] = CNT_INC_W'(i_ev_in_stall);
    cnt_inc[CNT_OUT_STALL] = CNT_INC_W'(i_ev_out_stall);
    cnt_inc[CNT_RAYS_SAVED] = CNT_INC_W'(i_ev_saved);
    cnt_inc[CNT_RAYS_RESTORED] = CNT_INC_W'(i_ev_restored);
    if (i_ev_close) begin
      case (i_ev_close_cause)
        CLOSE_FILL: cnt_inc[CNT_CLOSE_FILL] = 1;
        CLOSE_MARKER: cnt_inc[CNT_CLOSE_MARKER] = 1;
        CLOSE_TIMEOUT: cnt_inc[CNT_CLOSE_TIMEOUT] = 1;
        CLOSE_PRESSURE: cnt_inc[CNT_CLOSE_PRESSURE] = 1;
        CLOSE_STANDING: cnt_inc[CNT_CLOSE_STANDING] = 1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || counter_clear) begin
      cnt_r <= '{default: '0};
    end else begin
      for (int i = 0; i < N_CNT; i++) begin
        cnt_r[i] <= cnt_r[i] + CNT_W'(cnt_inc[i]);
      end
    end
  end

  // Outputs
  assign o_irq = irq_r;
  assign o_bypass = bypass_r;
  assign o_ctx_exp = exp_r;
  assign o_ctx_base = base_r;
  assign o_quota_min = quota_min_r;
  assign o_quota_max = quota_max_r;
  assign o_threshold = threshold_r;
  assign o_timeout = timeout_r;
  assign o_watermark = watermark_r;
  assign o_prefix_len = prefix_r;
  assign o_cmd_valid = i_rst_n && cmd_valid_r;
  assign o_cmd = cmd_r;
  assign o_cmd_ctx = cmd_ctx_r;
  assign o_save_addr = {save_addr_r, 4'd0};
  assign o_restore_addr = {restore_addr_r, 4'd0};
  assign o_restore_count = restore_count_r;

  // PPROT carries no meaning here
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

`ifndef SYNTHESIS
  a_one_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_first |=> o_pready);

  a_pready_after_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> $past(access_first));

  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_pslverr_with_pready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  a_prdata_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_pready |-> o_prdata == '0);

  a_cmd_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |=> !o_cmd_valid);

  a_cmd_from_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |-> $past(
      write_ok && hit_cmd
  ));

  // An explicit previous value, because $past of an unpacked array element misbehaves in
  // Verilator
  for (genvar i = 0; i < N_CNT; i++) begin : g_cnt_step
    logic [CNT_W-1:0] count_prev_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_prev_r <= '0;
      end else begin
        count_prev_r <= cnt_r[i];
      end
    end

    a_cnt_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (cnt_r[i] == '0) || ((cnt_r[i] - count_prev_r) <= CNT_W'(2)));
  end

  a_quota_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quota_sum_r == QUOTA_SUM_W'(quota_min_r[0]) + QUOTA_SUM_W'(quota_min_r[1]) +
      QUOTA_SUM_W'(quota_min_r[2]) + QUOTA_SUM_W'(quota_min_r[3]));

  a_quota_sum_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quota_sum_r <= QUOTA_SUM_W'(QUOTA_MIN_TOTAL));

  a_refused_write_no_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_access && write_error |=> $stable(
      threshold_r
  ) && $stable(
      watermark_r
  ) && $stable(
      prefix_r
  ) && $stable(
      quota_sum_r
  ) && !o_cmd_valid);
`endif

endmodule
