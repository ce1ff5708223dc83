// APB4 register file: configuration, context commands, status, interrupts and counters.
// We decode in the first access cycle, apply a write at its end and answer from flip-flops in
// the second, so every access has one wait state. A write is merged under PSTRB and checked
// before anything changes. The per-context registers, the treelet table and the counters sit
// in banks of their own, which give us their read word and their verdict on a write.
module ath_regs
  import ath_pkg::*;
#(
    parameter bit PAYLOAD_FP16 = 1'b0
) (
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
    output logic [N_CTX-1:0] o_ctx_port,
    output logic [EXP_W-1:0] o_ctx_exp[N_CTX],
    output logic [BASE_W-1:0] o_ctx_base[N_CTX][3],
    output key_mode_e o_ctx_key_mode[N_CTX],
    output logic [DIR_BITS_W-1:0] o_ctx_dir_bits[N_CTX],
    output treelet_entry_t o_treelets[N_TREELETS],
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
    input logic i_ev_ray_in1,
    input logic i_ev_ray_out,
    input logic i_ev_packet,
    input logic i_ev_full_packet,
    input logic i_ev_drop_in,
    input logic i_ev_drop_out,
    input logic i_ev_wrong_port,
    input logic i_ev_nan,
    input logic i_ev_close,
    input close_cause_e i_ev_close_cause,
    input logic i_ev_in_stall,
    input logic i_ev_in1_stall,
    input logic i_ev_out_stall,
    input logic i_ev_saved,
    input logic i_ev_restored,
    input logic [N_CTX-1:0] i_ev_abort_done,
    input logic [N_CTX-1:0] i_ev_save_done,
    input logic i_ev_restore_done,
    input logic i_ev_save_error,
    input logic i_ev_restore_error,
    input logic i_ev_cmd_error,
    input logic i_ev_stray_b,
    input logic i_ev_stray_r,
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

  localparam int unsigned ADDR_LSB_W = 4;
  localparam int unsigned SAVE_ADDR_W = AXI_ADDR_W - ADDR_LSB_W;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned PREFIX_W = 5;
  localparam int unsigned OPCODE_W = 4;
  localparam int unsigned CMD_CTX_LSB = 8;
  localparam logic [OPCODE_W-1:0] OPCODE_HIT_FLUSH = 4'd7;

  // Legal ranges
  localparam int unsigned THRESHOLD_MIN = 64;
  localparam int unsigned THRESHOLD_MAX = BATCH_MAX;
  localparam int unsigned WATERMARK_MAX = N_SLOTS;
  localparam int unsigned PREFIX_MAX = MORTON_W;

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
  logic [HIT_COUNT_W-1:0] hit_threshold_r;
  logic [HIT_TIMEOUT_W-1:0] hit_timeout_r;
  logic [SAVE_ADDR_W-1:0] save_addr_r;
  logic [SAVE_ADDR_W-1:0] restore_addr_r;
  logic [RECORD_COUNT_W-1:0] restore_count_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic irq_r;
  logic cmd_valid_r;
  logic hit_flush_r;
  cmd_e cmd_r;
  logic [CTX_W-1:0] cmd_ctx_r;

  // First access cycle
  logic pready_r;
  logic access_first;
  logic write_access;
  logic read_access;

  assign access_first = i_psel && i_penable && !pready_r;
  assign write_access = access_first && i_pwrite;
  assign read_access  = access_first && !i_pwrite;

  // Address decode
  logic sel_id;
  logic sel_ctrl;
  logic sel_threshold;
  logic sel_timeout;
  logic sel_watermark;
  logic sel_prefix;
  logic sel_hit_threshold;
  logic sel_hit_timeout;
  logic sel_cmd;
  logic sel_save_addr;
  logic sel_restore_addr;
  logic sel_restore_count;
  logic sel_save_records;
  logic sel_restore_records;
  logic sel_config;
  logic sel_status;
  logic sel_irq_status;
  logic sel_irq_enable;
  logic sel_free_count;
  logic sel_hit_status;
  logic sel_hit_held;
  logic ctx_mapped;
  logic ctx_read_only;
  logic ctx_refused;
  logic [APB_DATA_W-1:0] ctx_data;
  logic tree_mapped;
  logic tree_refused;
  logic [APB_DATA_W-1:0] tree_data;
  logic in_cnt_block;
  logic cnt_mapped;
  logic [APB_DATA_W-1:0] cnt_data;
  logic sel_cnt;
  logic mapped;
  logic read_only;

  assign sel_id = (i_paddr == REG_ID);
  assign sel_ctrl = (i_paddr == REG_CTRL);
  assign sel_threshold = (i_paddr == REG_THRESHOLD);
  assign sel_timeout = (i_paddr == REG_TIMEOUT);
  assign sel_watermark = (i_paddr == REG_WATERMARK);
  assign sel_prefix = (i_paddr == REG_PREFIX);
  assign sel_hit_threshold = (i_paddr == REG_HIT_THRESHOLD);
  assign sel_hit_timeout = (i_paddr == REG_HIT_TIMEOUT);
  assign sel_cmd = (i_paddr == REG_CMD);
  assign sel_save_addr = (i_paddr == REG_SAVE_ADDR);
  assign sel_restore_addr = (i_paddr == REG_RESTORE_ADDR);
  assign sel_restore_count = (i_paddr == REG_RESTORE_COUNT);
  assign sel_save_records = (i_paddr == REG_SAVE_RECORDS);
  assign sel_restore_records = (i_paddr == REG_RESTORE_RECORDS);
  assign sel_config = (i_paddr == REG_CONFIG);
  assign sel_status = (i_paddr == REG_STATUS);
  assign sel_irq_status = (i_paddr == REG_IRQ_STATUS);
  assign sel_irq_enable = (i_paddr == REG_IRQ_ENABLE);
  assign sel_free_count = (i_paddr == REG_FREE_COUNT);
  assign sel_hit_status = (i_paddr == REG_HIT_STATUS);
  assign sel_hit_held = (i_paddr == REG_HIT_HELD);

  // Counters at 0x200 to 0x238 and 0x240 to 0x270, with a reserved word at 0x260
  localparam int unsigned CNT_LSB = REG_CNT_INDEX_W + 2;

  assign in_cnt_block = (i_paddr[APB_ADDR_W-1:CNT_LSB] == REG_CNT_RAYS_IN[APB_ADDR_W-1:CNT_LSB]);
  assign sel_cnt = in_cnt_block && (i_paddr[1:0] == 2'd0) && cnt_mapped;

  // Every other decode compares the whole address, so an unaligned address maps nowhere
  assign read_only = sel_id || sel_save_records || sel_restore_records || sel_config ||
      sel_status || sel_free_count || sel_hit_status || sel_hit_held || ctx_read_only || sel_cnt;
  assign mapped = read_only || sel_ctrl || sel_threshold || sel_timeout || sel_watermark ||
      sel_prefix || sel_hit_threshold || sel_hit_timeout || sel_cmd || sel_save_addr ||
      sel_restore_addr || sel_restore_count || sel_irq_status || sel_irq_enable || ctx_mapped ||
      tree_mapped;

  // Merged write values
  // The merged words carry bus bits that a register does not hold
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] wr_threshold;
  logic [APB_DATA_W-1:0] wr_timeout;
  logic [APB_DATA_W-1:0] wr_watermark;
  logic [APB_DATA_W-1:0] wr_prefix;
  logic [APB_DATA_W-1:0] wr_hit_threshold;
  logic [APB_DATA_W-1:0] wr_hit_timeout;
  logic [APB_DATA_W-1:0] wr_plain;
  logic [APB_DATA_W-1:0] wr_save_addr;
  logic [APB_DATA_W-1:0] wr_restore_addr;
  logic [APB_DATA_W-1:0] wr_restore_count;
  logic [APB_DATA_W-1:0] wr_irq_enable;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_threshold = merge_lanes(APB_DATA_W'(threshold_r), i_pwdata, i_pstrb);
  assign wr_timeout = merge_lanes(APB_DATA_W'(timeout_r), i_pwdata, i_pstrb);
  assign wr_watermark = merge_lanes(APB_DATA_W'(watermark_r), i_pwdata, i_pstrb);
  assign wr_prefix = merge_lanes(APB_DATA_W'(prefix_r), i_pwdata, i_pstrb);
  assign wr_hit_threshold = merge_lanes(APB_DATA_W'(hit_threshold_r), i_pwdata, i_pstrb);
  assign wr_hit_timeout = merge_lanes(APB_DATA_W'(hit_timeout_r), i_pwdata, i_pstrb);
  assign wr_save_addr = merge_lanes({save_addr_r, 4'd0}, i_pwdata, i_pstrb);
  assign wr_restore_addr = merge_lanes({restore_addr_r, 4'd0}, i_pwdata, i_pstrb);
  assign wr_restore_count = merge_lanes(APB_DATA_W'(restore_count_r), i_pwdata, i_pstrb);
  assign wr_irq_enable = merge_lanes(APB_DATA_W'(irq_enable_r), i_pwdata, i_pstrb);

  // CTRL, CMD and the W1C mask have an old value of zero
  assign wr_plain = merge_lanes('0, i_pwdata, i_pstrb);

  // Legality
  logic [BATCH_LEN_W-1:0] new_threshold;
  logic [COUNT_W-1:0] new_watermark;
  logic [PREFIX_W-1:0] new_prefix;
  logic [HIT_COUNT_W-1:0] new_hit_threshold;
  logic [OPCODE_W-1:0] new_opcode;
  logic bad_threshold;
  logic bad_watermark;
  logic bad_prefix;
  logic bad_hit_threshold;
  logic bad_opcode;
  logic write_error;
  logic write_ok;

  assign new_threshold = wr_threshold[BATCH_LEN_W-1:0];
  assign new_watermark = wr_watermark[COUNT_W-1:0];
  assign new_prefix = wr_prefix[PREFIX_W-1:0];
  assign new_hit_threshold = wr_hit_threshold[HIT_COUNT_W-1:0];
  assign new_opcode = wr_plain[OPCODE_W-1:0];

  assign bad_threshold = (new_threshold < BATCH_LEN_W'(THRESHOLD_MIN)) ||
      (new_threshold > BATCH_LEN_W'(THRESHOLD_MAX));
  assign bad_watermark = (new_watermark > COUNT_W'(WATERMARK_MAX));
  assign bad_prefix = (new_prefix > PREFIX_W'(PREFIX_MAX));
  assign bad_hit_threshold = (new_hit_threshold < HIT_COUNT_W'(HIT_THRESHOLD_MIN)) ||
      (new_hit_threshold > HIT_COUNT_W'(HIT_THRESHOLD_MAX));
  assign bad_opcode = (new_opcode == '0) || (new_opcode > OPCODE_HIT_FLUSH);

  assign write_error = !mapped || read_only || (sel_threshold && bad_threshold) ||
      (sel_watermark && bad_watermark) || (sel_prefix && bad_prefix) ||
      (sel_hit_threshold && bad_hit_threshold) || (sel_cmd && bad_opcode) || ctx_refused ||
      tree_refused;
  assign write_ok = write_access && !write_error;

  // Read mux
  logic [APB_DATA_W-1:0] config_word;
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] hit_status_word;
  logic [APB_DATA_W-1:0] hit_held_word;
  logic [APB_DATA_W-1:0] read_data;

  assign config_word = APB_DATA_W'(PAYLOAD_FP16);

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
    hit_status_word = '0;
    hit_status_word[HIT_COUNT_W-1:0] = i_hit_open_count;
    hit_status_word[HIT_COUNT_W+:HIT_COUNT_W] = i_hit_free_entries;
    hit_status_word[16] = i_hit_drain_busy;
    hit_status_word[17] = i_hit_flush_pending;
    for (int c = 0; c < N_CTX; c++) begin
      hit_held_word[HIT_COUNT_W*c+:HIT_COUNT_W] = i_hits_held[c];
    end
  end

  always_comb begin
    read_data = '0;
    if (sel_id) read_data = ID_VALUE;
    if (sel_threshold) read_data = APB_DATA_W'(threshold_r);
    if (sel_timeout) read_data = APB_DATA_W'(timeout_r);
    if (sel_watermark) read_data = APB_DATA_W'(watermark_r);
    if (sel_prefix) read_data = APB_DATA_W'(prefix_r);
    if (sel_hit_threshold) read_data = APB_DATA_W'(hit_threshold_r);
    if (sel_hit_timeout) read_data = APB_DATA_W'(hit_timeout_r);
    if (sel_save_addr) read_data = {save_addr_r, 4'd0};
    if (sel_restore_addr) read_data = {restore_addr_r, 4'd0};
    if (sel_restore_count) read_data = APB_DATA_W'(restore_count_r);
    if (sel_save_records) read_data = APB_DATA_W'(i_save_records);
    if (sel_restore_records) read_data = APB_DATA_W'(i_restore_records);
    if (sel_config) read_data = config_word;
    if (sel_status) read_data = status_word;
    if (sel_irq_status) read_data = APB_DATA_W'(irq_status_r);
    if (sel_irq_enable) read_data = APB_DATA_W'(irq_enable_r);
    if (sel_free_count) read_data = APB_DATA_W'(i_free_count);
    if (sel_hit_status) read_data = hit_status_word;
    if (sel_hit_held) read_data = hit_held_word;
    if (ctx_mapped) read_data = ctx_data;
    if (tree_mapped) read_data = tree_data;
    if (sel_cnt) read_data = cnt_data;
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
  assign o_pready  = i_rst_n && pready_r;
  assign o_pslverr = i_rst_n && pslverr_r;

  // Global configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_r <= THRESHOLD_RESET;
      timeout_r <= TIMEOUT_RESET;
      watermark_r <= WATERMARK_RESET;
      prefix_r <= PREFIX_RESET;
      hit_threshold_r <= HIT_THRESHOLD_RESET;
      hit_timeout_r <= HIT_TIMEOUT_RESET;
      save_addr_r <= '0;
      restore_addr_r <= '0;
      restore_count_r <= '0;
      irq_enable_r <= '0;
    end else if (write_ok) begin
      if (sel_threshold) threshold_r <= new_threshold;
      if (sel_timeout) timeout_r <= wr_timeout[TIMEOUT_W-1:0];
      if (sel_watermark) watermark_r <= new_watermark;
      if (sel_prefix) prefix_r <= new_prefix;
      if (sel_hit_threshold) hit_threshold_r <= new_hit_threshold;
      if (sel_hit_timeout) hit_timeout_r <= wr_hit_timeout[HIT_TIMEOUT_W-1:0];
      if (sel_save_addr) save_addr_r <= wr_save_addr[AXI_ADDR_W-1:ADDR_LSB_W];
      if (sel_restore_addr) restore_addr_r <= wr_restore_addr[AXI_ADDR_W-1:ADDR_LSB_W];
      if (sel_restore_count) restore_count_r <= wr_restore_count[RECORD_COUNT_W-1:0];
      if (sel_irq_enable) irq_enable_r <= wr_irq_enable[IRQ_W-1:0];
    end
  end

  // Per-context registers
  key_mode_e ctx_key_mode[N_CTX];
  logic [N_CTX-1:0] treelet_locked;

  ath_regs_ctx u_ctx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_addr        (i_paddr),
      .i_wdata       (i_pwdata),
      .i_strb        (i_pstrb),
      .i_write       (write_ok),
      .o_mapped      (ctx_mapped),
      .o_read_only   (ctx_read_only),
      .o_refused     (ctx_refused),
      .o_rd_data     (ctx_data),
      .i_ctx_state   (i_ctx_state),
      .i_occupancy   (i_occupancy),
      .i_hits_held   (i_hits_held),
      .o_tree_locked (treelet_locked),
      .o_bypass      (o_bypass),
      .o_ctx_port    (o_ctx_port),
      .o_ctx_exp     (o_ctx_exp),
      .o_ctx_base    (o_ctx_base),
      .o_ctx_key_mode(ctx_key_mode),
      .o_ctx_dir_bits(o_ctx_dir_bits),
      .o_quota_min   (o_quota_min),
      .o_quota_max   (o_quota_max)
  );

  assign o_ctx_key_mode = ctx_key_mode;

  // Treelet table, which commits its own writes
  ath_regs_tree u_tree (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_addr        (i_paddr),
      .i_wdata       (i_pwdata),
      .i_strb        (i_pstrb),
      .i_write_access(write_access),
      .o_mapped      (tree_mapped),
      .o_refused     (tree_refused),
      .o_rd_data     (tree_data),
      .i_tree_locked (treelet_locked),
      .o_treelets    (o_treelets)
  );

  // Commands. HIT_FLUSH goes to the hit gather and not to the context unit.
  cmd_e cmd_decoded;
  logic cmd_write;
  logic hit_flush_write;

  assign hit_flush_write = write_ok && sel_cmd && (new_opcode == OPCODE_HIT_FLUSH);
  assign cmd_write = write_ok && sel_cmd && !hit_flush_write;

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
      hit_flush_r <= 1'b0;
      cmd_r <= CMD_ENABLE;
      cmd_ctx_r <= '0;
    end else begin
      cmd_valid_r <= cmd_write;
      hit_flush_r <= hit_flush_write;
      if (cmd_write) begin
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
    irq_set[IRQ_RAY_DROPPED] = i_ev_drop_in || i_ev_drop_out;
    irq_set[IRQ_NAN_RAY] = i_ev_nan;
    irq_set[IRQ_STRAY_B] = i_ev_stray_b;
    irq_set[IRQ_STRAY_R] = i_ev_stray_r;
    irq_set[IRQ_WRONG_PORT] = i_ev_wrong_port;
  end

  // A set wins over a clear in the same cycle
  assign irq_clear = (write_ok && sel_irq_status) ? wr_plain[IRQ_W-1:0] : '0;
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

  assign counter_clear = write_ok && sel_ctrl && wr_plain[0];

  ath_regs_counters u_counters (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (counter_clear),
      .i_rd_index          (i_paddr[2+:REG_CNT_INDEX_W]),
      .o_rd_mapped         (cnt_mapped),
      .o_rd_data           (cnt_data),
      .i_ev_ray_in         (i_ev_ray_in),
      .i_ev_ray_in1        (i_ev_ray_in1),
      .i_ev_drop_in        (i_ev_drop_in),
      .i_ev_drop_out       (i_ev_drop_out),
      .i_ev_nan            (i_ev_nan),
      .i_ev_close          (i_ev_close),
      .i_ev_close_cause    (i_ev_close_cause),
      .i_ev_in_stall       (i_ev_in_stall),
      .i_ev_in1_stall      (i_ev_in1_stall),
      .i_ev_restored       (i_ev_restored),
      .i_ev_ray_out        (i_ev_ray_out),
      .i_ev_packet         (i_ev_packet),
      .i_ev_full_packet    (i_ev_full_packet),
      .i_ev_out_stall      (i_ev_out_stall),
      .i_ev_saved          (i_ev_saved),
      .i_ev_hit_in         (i_ev_hit_in),
      .i_ev_hit_out        (i_ev_hit_out),
      .i_ev_hit_packet     (i_ev_hit_packet),
      .i_ev_hit_drop_in    (i_ev_hit_drop_in),
      .i_ev_hit_drop_out   (i_ev_hit_drop_out),
      .i_ev_hit_close      (i_ev_hit_close),
      .i_ev_hit_close_cause(i_ev_hit_close_cause),
      .i_ev_hit_out_stall  (i_ev_hit_out_stall)
  );

  // Outputs
  assign o_irq = i_rst_n && irq_r;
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
  assign o_hit_threshold = hit_threshold_r;
  assign o_hit_timeout = hit_timeout_r;
  assign o_hit_flush = i_rst_n && hit_flush_r;

  // PPROT carries no meaning here
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  a_one_wait_state :
  assert property (@(posedge i_clk) disable iff (in_reset) access_first |=> o_pready);

  a_pready_after_decode :
  assert property (@(posedge i_clk) disable iff (in_reset) o_pready |-> $past(
      access_first
  ));

  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (in_reset) o_pready |-> i_psel && i_penable);

  a_pslverr_with_pready :
  assert property (@(posedge i_clk) disable iff (in_reset) o_pslverr |-> o_pready);

  a_prdata_idle_zero :
  assert property (@(posedge i_clk) disable iff (in_reset) !o_pready |-> o_prdata == '0);

  a_cmd_one_cycle :
  assert property (@(posedge i_clk) disable iff (in_reset) o_cmd_valid |=> !o_cmd_valid);

  a_cmd_from_write :
  assert property (@(posedge i_clk) disable iff (in_reset) o_cmd_valid |-> $past(
      cmd_write
  ));

  a_hit_flush_one_cycle :
  assert property (@(posedge i_clk) disable iff (in_reset) o_hit_flush |=> !o_hit_flush);

  a_hit_flush_not_cmd :
  assert property (@(posedge i_clk) disable iff (in_reset) !(o_hit_flush && o_cmd_valid));

  // The table commits on its own verdict, which must be ours
  a_tree_verdict :
  assert property (@(posedge i_clk) disable iff (in_reset)
      write_access && tree_mapped |-> write_error == tree_refused);

  a_refused_write_no_change :
  assert property (@(posedge i_clk) disable iff (in_reset) write_access && write_error |=> $stable(
      threshold_r
  ) && $stable(
      watermark_r
  ) && $stable(
      prefix_r
  ) && $stable(
      hit_threshold_r
  ) && !o_cmd_valid && !o_hit_flush);

  // CTX_CFG.PORT of a busy context: the write is refused and nothing in CTX_CFG moves. We keep
  // the previous values by hand, because Verilator's $past of an array element misbehaves. The
  // first cycle after reset is skipped, because the reset clears PORT without a write.
  for (genvar c = 0; c < N_CTX; c++) begin : g_port_checks
    logic port_write;
    logic port_idle;
    logic port_prev_r;
    logic port_taken_r;

    assign port_write = write_access &&
        (i_paddr == REG_CTX_BASE + APB_ADDR_W'(c * REG_CTX_STRIDE) + REG_CTX_CFG) && i_pstrb[0] &&
        (i_pwdata[CTX_CFG_PORT_BIT] != o_ctx_port[c]);
    assign port_idle = (i_ctx_state[c] == CTX_DISABLED) && (i_occupancy[c] == '0) &&
        (i_hits_held[c] == '0);

    always_ff @(posedge i_clk) begin
      port_prev_r  <= o_ctx_port[c];
      port_taken_r <= port_write && port_idle;
    end

    a_port_refused :
    assert property (@(posedge i_clk) disable iff (in_reset)
        port_write && !port_idle |=> o_pslverr && $stable(o_ctx_port) && $stable(o_bypass));

    a_port_taken :
    assert property (@(posedge i_clk) disable iff (in_reset) $past(
        i_rst_n
    ) && port_taken_r |-> !o_pslverr && (o_ctx_port[c] != port_prev_r));

    a_port_from_write :
    assert property (@(posedge i_clk) disable iff (in_reset) $past(
        i_rst_n
    ) && (o_ctx_port[c] != port_prev_r) |-> port_taken_r);
  end

  a_config_read :
  assert property (@(posedge i_clk) disable iff (in_reset)
      read_access && sel_config |=> o_prdata == APB_DATA_W'(PAYLOAD_FP16) && !o_pslverr);

  a_config_write_refused :
  assert property (@(posedge i_clk) disable iff (in_reset)
      write_access && sel_config |=> o_pslverr);

  // Lock of each context as the treelet table rule defines it
  for (genvar c = 0; c < N_CTX; c++) begin : g_lock_checks
    a_treelet_lock_rule :
    assert property (@(posedge i_clk) disable iff (in_reset)
        treelet_locked[c] == ((ctx_key_mode[c] == KEY_TREELET) &&
        ((i_ctx_state[c] != CTX_DISABLED) || (i_occupancy[c] != '0))));
  end

  // An enabled entry of a treelet-mode context that holds slots holds. We check it here, from
  // the status inputs, because the table sees only the lock.
  logic [N_CTX-1:0] treelet_busy_prev_r;
  treelet_entry_t [N_TREELETS-1:0] treelets_prev_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CTX; c++) begin
      treelet_busy_prev_r[c] <= i_rst_n && (ctx_key_mode[c] == KEY_TREELET) &&
          (i_occupancy[c] != '0);
    end
    for (int i = 0; i < N_TREELETS; i++) treelets_prev_r[i] <= o_treelets[i];
  end

  for (genvar i = 0; i < N_TREELETS; i++) begin : g_entry_checks
    a_busy_entry_stable :
    assert property (@(posedge i_clk) disable iff (in_reset)
        treelets_prev_r[i].enable && treelet_busy_prev_r[treelets_prev_r[i].owner] |->
        o_treelets[i] == treelets_prev_r[i]);
  end
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_pslverr && !o_irq);
`endif

endmodule
