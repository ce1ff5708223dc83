// Unit testbench for the APB4 register file
module tb_ath_regs #(
    parameter bit PAYLOAD_FP16 = 1'b0
);
  import ath_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_ACCESSES = 6000;
  localparam int unsigned RANDOM_TABLE_ACCESSES = 4000;
  localparam int unsigned N_RAY_COUNTERS = 15;
  localparam int unsigned N_COUNTERS = 28;

  // Release 1.5, and CONFIG with PAYLOAD_FP16 in bit 0 of the FP16 build
  localparam logic [31:0] ID_RELEASE = 32'h4154_0105;
  localparam logic [31:0] CONFIG_READ = PAYLOAD_FP16 ? 32'h0000_0001 : 32'h0000_0000;

  // Event inputs, driven as one vector
  typedef struct packed {
    logic ray_in;
    logic ray_out;
    logic packet;
    logic full_packet;
    logic drop_in;
    logic drop_out;
    logic nan;
    logic close;
    logic [2:0] close_cause;
    logic in_stall;
    logic out_stall;
    logic saved;
    logic restored;
    logic [N_CTX-1:0] abort_done;
    logic [N_CTX-1:0] save_done;
    logic restore_done;
    logic save_error;
    logic restore_error;
    logic cmd_error;
    logic stray_b;
    logic stray_r;
    logic hit_in;
    logic hit_out;
    logic hit_packet;
    logic hit_drop_in;
    logic hit_drop_out;
    logic hit_close;
    logic [2:0] hit_close_cause;
    logic hit_out_stall;
    logic ray_in1;
    logic in1_stall;
    logic wrong_port;
  } events_t;

  logic clk;
  logic rst_n;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Configuration and commands
  logic [N_CTX-1:0] bypass;
  logic [N_CTX-1:0] ctx_port;
  logic [EXP_W-1:0] ctx_exp[N_CTX];
  logic [BASE_W-1:0] ctx_base[N_CTX][3];
  key_mode_e ctx_key_mode[N_CTX];
  logic [DIR_BITS_W-1:0] ctx_dir_bits[N_CTX];
  logic [COUNT_W-1:0] quota_min[N_CTX];
  logic [COUNT_W-1:0] quota_max[N_CTX];
  logic [BATCH_LEN_W-1:0] threshold;
  logic [15:0] timeout;
  logic [COUNT_W-1:0] watermark;
  logic [4:0] prefix_len;
  logic cmd_valid;
  cmd_e cmd;
  logic [CTX_W-1:0] cmd_ctx;
  logic [AXI_ADDR_W-1:0] save_addr;
  logic [AXI_ADDR_W-1:0] restore_addr;
  logic [RECORD_COUNT_W-1:0] restore_count;
  logic [HIT_COUNT_W-1:0] hit_threshold;
  logic [HIT_TIMEOUT_W-1:0] hit_timeout;
  logic hit_flush;
  treelet_entry_t treelets[N_TREELETS];

  // Status
  ctx_state_e ctx_state[N_CTX];
  logic [COUNT_W-1:0] occupancy[N_CTX];
  logic [COUNT_W-1:0] free_count;
  logic save_busy;
  logic restore_busy;
  logic [RECORD_COUNT_W-1:0] save_records;
  logic [RECORD_COUNT_W-1:0] restore_records;
  logic batch_busy;
  logic pass1_busy;
  logic pass2_busy;
  logic [HIT_COUNT_W-1:0] hits_held[N_CTX];
  logic [HIT_COUNT_W-1:0] hit_open_count;
  logic [HIT_COUNT_W-1:0] hit_free_entries;
  logic hit_drain_busy;
  logic hit_flush_pending;

  localparam int unsigned EVENTS_W = $bits(events_t);

  events_t ev;
  events_t access_events;
  logic stub_cmd_error;

  ath_regs #(
      .PAYLOAD_FP16(PAYLOAD_FP16)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (pprot),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_irq             (irq),
      .o_bypass          (bypass),
      .o_ctx_port        (ctx_port),
      .o_ctx_exp         (ctx_exp),
      .o_ctx_base        (ctx_base),
      .o_ctx_key_mode    (ctx_key_mode),
      .o_ctx_dir_bits    (ctx_dir_bits),
      .o_quota_min       (quota_min),
      .o_quota_max       (quota_max),
      .o_threshold       (threshold),
      .o_timeout         (timeout),
      .o_watermark       (watermark),
      .o_prefix_len      (prefix_len),
      .o_cmd_valid       (cmd_valid),
      .o_cmd             (cmd),
      .o_cmd_ctx         (cmd_ctx),
      .o_save_addr       (save_addr),
      .o_restore_addr    (restore_addr),
      .o_restore_count   (restore_count),
      .o_hit_threshold   (hit_threshold),
      .o_hit_timeout     (hit_timeout),
      .o_hit_flush       (hit_flush),
      .o_treelets        (treelets),
      .i_ctx_state       (ctx_state),
      .i_occupancy       (occupancy),
      .i_free_count      (free_count),
      .i_save_busy       (save_busy),
      .i_restore_busy    (restore_busy),
      .i_save_records    (save_records),
      .i_restore_records (restore_records),
      .i_batch_busy      (batch_busy),
      .i_pass1_busy      (pass1_busy),
      .i_pass2_busy      (pass2_busy),
      .i_ev_ray_in       (ev.ray_in),
      .i_ev_ray_in1      (ev.ray_in1),
      .i_ev_ray_out      (ev.ray_out),
      .i_ev_packet       (ev.packet),
      .i_ev_full_packet  (ev.full_packet),
      .i_ev_drop_in      (ev.drop_in),
      .i_ev_drop_out     (ev.drop_out),
      .i_ev_wrong_port   (ev.wrong_port),
      .i_ev_nan          (ev.nan),
      .i_ev_close        (ev.close),
      .i_ev_close_cause  (close_cause_e'(ev.close_cause)),
      .i_ev_in_stall     (ev.in_stall),
      .i_ev_in1_stall    (ev.in1_stall),
      .i_ev_out_stall    (ev.out_stall),
      .i_ev_saved        (ev.saved),
      .i_ev_restored     (ev.restored),
      .i_ev_abort_done   (ev.abort_done),
      .i_ev_save_done    (ev.save_done),
      .i_ev_restore_done (ev.restore_done),
      .i_ev_save_error   (ev.save_error),
      .i_ev_restore_error(ev.restore_error),
      .i_ev_cmd_error    (ev.cmd_error || stub_cmd_error),
      .i_ev_stray_b      (ev.stray_b),
      .i_ev_stray_r      (ev.stray_r),
      .i_hits_held       (hits_held),
      .i_hit_open_count  (hit_open_count),
      .i_hit_free_entries(hit_free_entries),
      .i_hit_drain_busy  (hit_drain_busy),
      .i_hit_flush_pending(hit_flush_pending),
      .i_ev_hit_in       (ev.hit_in),
      .i_ev_hit_out      (ev.hit_out),
      .i_ev_hit_packet   (ev.hit_packet),
      .i_ev_hit_drop_in  (ev.hit_drop_in),
      .i_ev_hit_drop_out (ev.hit_drop_out),
      .i_ev_hit_close    (ev.hit_close),
      .i_ev_hit_close_cause(hit_close_e'(ev.hit_close_cause)),
      .i_ev_hit_out_stall(ev.hit_out_stall)
  );

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_ath_regs: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Results
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference model, written from the register map. It watches the APB and event inputs at every
  // clock edge, checks each response and every output, then applies the access.
  // ---------------------------------------------------------------------------------------------
  logic [31:0] m_threshold;
  logic [31:0] m_timeout;
  logic [31:0] m_watermark;
  logic [31:0] m_prefix;
  logic [31:0] m_hit_threshold;
  logic [31:0] m_hit_timeout;
  logic [31:0] m_save_addr;
  logic [31:0] m_restore_addr;
  logic [31:0] m_restore_count;
  logic [31:0] m_irq_status;
  logic [31:0] m_irq_enable;
  logic m_irq;
  logic [31:0] m_ctx_cfg[N_CTX];
  logic [31:0] m_ctx_exp[N_CTX];
  logic [31:0] m_ctx_base[N_CTX][3];
  logic [31:0] m_ctx_quota[N_CTX];
  logic [31:0] m_ctx_key[N_CTX];
  logic [31:0] m_tree_lo[N_TREELETS];
  logic [31:0] m_tree_hi[N_TREELETS];
  logic [31:0] m_cnt[N_COUNTERS];
  logic m_cmd_valid;
  logic m_hit_flush;
  bit m_clear_prev;
  int m_cmd_opcode;
  int m_cmd_ctx;
  logic m_pready;
  logic m_pslverr;
  logic [31:0] m_prdata;
  bit m_reset_seen;
  bit model_on = 1'b1;
  int model_checks = 0;

  task automatic model_reset();
    m_threshold = 1024;
    m_timeout = 0;
    m_watermark = 64;
    m_prefix = 0;
    m_hit_threshold = 128;
    m_hit_timeout = 0;
    m_save_addr = 0;
    m_restore_addr = 0;
    m_restore_count = 0;
    m_irq_status = 0;
    m_irq_enable = 0;
    m_irq = 0;
    for (int c = 0; c < N_CTX; c++) begin
      m_ctx_cfg[c] = 0;
      m_ctx_exp[c] = 0;
      for (int a = 0; a < 3; a++) m_ctx_base[c][a] = 0;
      m_ctx_quota[c] = 32'h0800_0000;
      m_ctx_key[c]   = 32'h30;
    end
    for (int i = 0; i < N_TREELETS; i++) begin
      m_tree_lo[i] = 32'h3FFF_FFFF;
      m_tree_hi[i] = 32'h0;
    end
    for (int i = 0; i < N_COUNTERS; i++) m_cnt[i] = 0;
    m_cmd_valid = 0;
    m_hit_flush = 0;
    m_clear_prev = 0;
    m_cmd_opcode = 0;
    m_cmd_ctx = 0;
    m_pready = 0;
    m_pslverr = 0;
    m_prdata = 0;
  endtask

  function automatic logic [31:0] lane_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[lane*8+:8] = {8{strobe[lane]}};
    return mask;
  endfunction

  // An o_treelets entry against the two register words it comes from
  function automatic bit entry_matches(input treelet_entry_t entry, input logic [31:0] lo,
                                       input logic [31:0] hi);
    bit ok = entry.enable === hi[31] && entry.owner === lo[31:30];
    for (int axis = 0; axis < N_AXES; axis++) begin
      ok &= entry.low[axis] === lo[10*axis+:10] && entry.high[axis] === hi[10*axis+:10];
    end
    return ok;
  endfunction

  function automatic logic [31:0] status_value();
    logic [31:0] value = 0;
    for (int c = 0; c < N_CTX; c++) value[2*c+:2] = ctx_state[c];
    value[8]  = save_busy;
    value[9]  = restore_busy;
    value[10] = batch_busy;
    value[11] = pass1_busy;
    value[12] = pass2_busy;
    return value;
  endfunction

  function automatic logic [31:0] hit_status_value();
    return {14'd0, hit_flush_pending, hit_drain_busy, hit_free_entries, hit_open_count};
  endfunction

  function automatic logic [31:0] hit_held_value();
    return {hits_held[3], hits_held[2], hits_held[1], hits_held[0]};
  endfunction

  // Counter n of the model at its address: ray counters from 0x200, hit counters from 0x240
  function automatic logic [11:0] counter_addr(input int n);
    return (n < N_RAY_COUNTERS) ? 12'(12'h200 + 4 * n) : 12'(12'h240 + 4 * (n - N_RAY_COUNTERS));
  endfunction

  // A read returns the events of the cycles before its decode cycle. An output or save event
  // input in the decode cycle belongs to the cycle before, so the read includes it.
  function automatic logic [31:0] late_pending(input int n);
    if (m_clear_prev) return 0;
    case (n)
      1: return 32'(ev.ray_out);
      2: return 32'(ev.packet);
      3: return 32'(ev.full_packet);
      12: return 32'(ev.out_stall);
      13: return 32'(ev.saved);
      default: return 0;
    endcase
  endfunction

  // Register kinds
  typedef enum int {
    K_UNMAPPED,
    K_RO,
    K_RW,
    K_W1C,
    K_WO
  } kind_e;

  // Kind, read value and writable mask of an address
  function automatic kind_e model_lookup(input logic [11:0] addr, output logic [31:0] value,
                                         output logic [31:0] mask);
    int unsigned a = addr;
    value = 0;
    mask  = 0;
    if (a >= 'h100 && a < 'h180) begin
      int c = (a - 'h100) / 'h20;
      case (a % 'h20)
        'h00: begin
          value = m_ctx_cfg[c] | (32'(ctx_state[c]) << 4);
          mask  = 32'h3;
          return K_RW;
        end
        'h04: begin
          value = m_ctx_exp[c];
          mask  = 32'hFF;
          return K_RW;
        end
        'h08, 'h0C, 'h10: begin
          value = m_ctx_base[c][(a%'h20-'h08)/4];
          mask  = 32'h00FF_FFFF;
          return K_RW;
        end
        'h14: begin
          value = m_ctx_quota[c];
          mask  = 32'h0FFF_0FFF;
          return K_RW;
        end
        'h18: begin
          value = 32'(occupancy[c]);
          return K_RO;
        end
        'h1C: begin
          value = m_ctx_key[c];
          mask  = 32'h73;
          return K_RW;
        end
        default: return K_UNMAPPED;
      endcase
    end
    if (a >= 'h200 && a <= 'h238 && a % 4 == 0) begin
      value = m_cnt[(a-'h200)/4] + late_pending((a - 'h200) / 4);
      return K_RO;
    end
    if (a >= 'h240 && a <= 'h270 && a % 4 == 0) begin
      value = m_cnt[N_RAY_COUNTERS+(a-'h240)/4];
      return K_RO;
    end
    if (a >= 'h300 && a < 'h380 && a % 4 == 0) begin
      int entry = (a - 'h300) / 8;
      if (a % 8 == 0) begin
        value = m_tree_lo[entry];
        mask  = 32'hFFFF_FFFF;
      end else begin
        value = m_tree_hi[entry];
        mask  = 32'hBFFF_FFFF;
      end
      return K_RW;
    end
    case (a)
      'h000: begin
        value = ID_RELEASE;
        return K_RO;
      end
      'h004: begin
        mask = 32'h1;
        return K_WO;
      end
      'h008: begin
        value = m_threshold;
        mask  = 32'h7FF;
        return K_RW;
      end
      'h00C: begin
        value = m_timeout;
        mask  = 32'hFFFF;
        return K_RW;
      end
      'h010: begin
        value = m_watermark;
        mask  = 32'hFFF;
        return K_RW;
      end
      'h014: begin
        value = m_prefix;
        mask  = 32'h1F;
        return K_RW;
      end
      'h018: begin
        value = m_hit_threshold;
        mask  = 32'hFF;
        return K_RW;
      end
      'h01C: begin
        value = m_hit_timeout;
        mask  = 32'hFFFF;
        return K_RW;
      end
      'h020: begin
        mask = 32'h30F;
        return K_WO;
      end
      'h024: begin
        value = m_save_addr;
        mask  = 32'hFFFF_FFF0;
        return K_RW;
      end
      'h028: begin
        value = m_restore_addr;
        mask  = 32'hFFFF_FFF0;
        return K_RW;
      end
      'h02C: begin
        value = m_restore_count;
        mask  = 32'hFFFF;
        return K_RW;
      end
      'h030: begin
        value = 32'(save_records);
        return K_RO;
      end
      'h034: begin
        value = 32'(restore_records);
        return K_RO;
      end
      'h038: begin
        value = CONFIG_READ;
        return K_RO;
      end
      'h040: begin
        value = status_value();
        return K_RO;
      end
      'h044: begin
        value = m_irq_status;
        mask  = 32'h1_FFFF;
        return K_W1C;
      end
      'h048: begin
        value = m_irq_enable;
        mask  = 32'h1_FFFF;
        return K_RW;
      end
      'h04C: begin
        value = 32'(free_count);
        return K_RO;
      end
      'h050: begin
        value = hit_status_value();
        return K_RO;
      end
      'h054: begin
        value = hit_held_value();
        return K_RO;
      end
      default: return K_UNMAPPED;
    endcase
  endfunction

  // Expected PSLVERR of a write, and the new field value it would store
  function automatic bit model_write_error(input logic [11:0] addr, input logic [31:0] data,
                                           input logic [3:0] strobe, output logic [31:0] stored);
    logic [31:0] value;
    logic [31:0] mask;
    logic [31:0] merged;
    kind_e kind = model_lookup(addr, value, mask);
    int unsigned a = addr;
    if (kind == K_UNMAPPED || kind == K_RO) begin
      stored = 0;
      return 1;
    end
    if (kind == K_WO || kind == K_W1C) value = 0;
    merged = (value & ~lane_mask(strobe)) | (data & lane_mask(strobe));
    stored = merged & mask;
    case (a)
      'h008:   return stored < 64 || stored > 1024;
      'h010:   return stored > 2048;
      'h014:   return stored > 30;
      'h018:   return stored < 16 || stored > 224;
      'h020:   return stored[3:0] < 1 || stored[3:0] > 7;
      default: ;
    endcase
    if (a >= 'h100 && a < 'h180 && a % 'h20 == 'h14) begin
      int c = (a - 'h100) / 'h20;
      int unsigned new_min = stored[11:0];
      int unsigned new_max = stored[27:16];
      int unsigned total = new_min;
      for (int other = 0; other < N_CTX; other++) begin
        if (other != c) total += m_ctx_quota[other][11:0];
      end
      return new_min > new_max || new_max == 0 || new_max > 2048 || total > 1024;
    end

    // CTX_CFG: a new PORT only for a DISABLED context that holds no slot and no hit
    if (a >= 'h100 && a < 'h180 && a % 'h20 == 'h00) begin
      int c = (a - 'h100) / 'h20;
      return stored[1] != m_ctx_cfg[c][1] &&
          (ctx_state[c] != CTX_DISABLED || occupancy[c] != 0 || hits_held[c] != 0);
    end

    // CTX_KEY: MODE 0 to 2, DIR_BITS 1 to 5, and only for a DISABLED context that holds no
    // slot, whatever the strobes
    if (a >= 'h100 && a < 'h180 && a % 'h20 == 'h1C) begin
      int c = (a - 'h100) / 'h20;
      return stored[1:0] == 2'd3 || stored[6:4] < 1 || stored[6:4] > 5 ||
          ctx_state[c] != CTX_DISABLED || occupancy[c] != 0;
    end

    // Grid of a treelet-mode context
    if (a >= 'h100 && a < 'h180 && a % 'h20 >= 'h04 && a % 'h20 <= 'h10) begin
      return ctx_locked((a - 'h100) / 'h20);
    end

    // Treelet table: the entry's owner before and after the merged write
    if (a >= 'h300 && a < 'h380) begin
      int entry = (a - 'h300) / 8;
      logic [31:0] lo_after = (a % 8 == 0) ? stored : m_tree_lo[entry];
      logic [31:0] hi_after = (a % 8 == 0) ? m_tree_hi[entry] : stored;
      return (m_tree_hi[entry][31] && ctx_locked(int'(m_tree_lo[entry][31:30]))) ||
          (hi_after[31] && ctx_locked(int'(lo_after[31:30])));
    end
    return 0;
  endfunction

  // Locked for the treelet table and its own grid
  function automatic bit ctx_locked(input int c);
    return m_ctx_key[c][1:0] == 2'd2 && (ctx_state[c] != CTX_DISABLED || occupancy[c] != 0);
  endfunction

  // Apply a legal write to the model
  task automatic model_apply_write(input logic [11:0] addr, input logic [31:0] stored);
    int unsigned a = addr;
    if (a >= 'h100 && a < 'h180) begin
      int c = (a - 'h100) / 'h20;
      case (a % 'h20)
        'h00: m_ctx_cfg[c] = stored;
        'h04: m_ctx_exp[c] = stored;
        'h08, 'h0C, 'h10: m_ctx_base[c][(a%'h20-'h08)/4] = stored;
        'h14: m_ctx_quota[c] = stored;
        'h1C: m_ctx_key[c] = stored;
        default: ;
      endcase
      return;
    end
    if (a >= 'h300 && a < 'h380) begin
      if (a % 8 == 0) m_tree_lo[(a-'h300)/8] = stored;
      else m_tree_hi[(a-'h300)/8] = stored;
      return;
    end
    case (a)
      'h004:   if (stored[0]) for (int i = 0; i < N_COUNTERS; i++) m_cnt[i] = 0;
      'h008:   m_threshold = stored;
      'h00C:   m_timeout = stored;
      'h010:   m_watermark = stored;
      'h014:   m_prefix = stored;
      'h018:   m_hit_threshold = stored;
      'h01C:   m_hit_timeout = stored;
      'h020: begin
        if (stored[3:0] == 7) begin
          m_hit_flush = 1;
        end else begin
          m_cmd_valid = 1;
          m_cmd_opcode = stored[3:0];
          m_cmd_ctx = stored[9:8];
        end
      end
      'h024:   m_save_addr = stored;
      'h028:   m_restore_addr = stored;
      'h02C:   m_restore_count = stored;
      'h044:   m_irq_status &= ~stored;
      'h048:   m_irq_enable = stored;
      default: ;
    endcase
  endtask

  function automatic cmd_e opcode_to_cmd(input int opcode);
    case (opcode)
      1: return CMD_ENABLE;
      2: return CMD_DISABLE;
      3: return CMD_FLUSH;
      4: return CMD_ABORT;
      5: return CMD_SAVE;
      default: return CMD_RESTORE;
    endcase
  endfunction

  task automatic model_check(input bit ok, input string what);
    if (ok) begin
      model_checks++;
    end else begin
      failed++;
      $display("FAIL (model) at cycle %0d: %s", cycle, what);
    end
  endtask

  // Outputs against the model
  task automatic model_compare();
    model_check(pready === m_pready, $sformatf("PREADY %b, model %b", pready, m_pready));
    model_check(pslverr === m_pslverr, $sformatf("PSLVERR %b, model %b", pslverr, m_pslverr));
    model_check(prdata === m_prdata, $sformatf("PRDATA %08h, model %08h", prdata, m_prdata));
    model_check(32'(threshold) === m_threshold, "o_threshold");
    model_check(32'(timeout) === m_timeout, "o_timeout");
    model_check(32'(watermark) === m_watermark, "o_watermark");
    model_check(32'(prefix_len) === m_prefix, "o_prefix_len");
    model_check(32'(hit_threshold) === m_hit_threshold, "o_hit_threshold");
    model_check(32'(hit_timeout) === m_hit_timeout, "o_hit_timeout");
    model_check(hit_flush === m_hit_flush, "o_hit_flush");
    model_check(save_addr === m_save_addr, "o_save_addr");
    model_check(restore_addr === m_restore_addr, "o_restore_addr");
    model_check(32'(restore_count) === m_restore_count, "o_restore_count");
    for (int c = 0; c < N_CTX; c++) begin
      model_check(bypass[c] === m_ctx_cfg[c][0], $sformatf("o_bypass[%0d]", c));
      model_check(ctx_port[c] === m_ctx_cfg[c][1], $sformatf("o_ctx_port[%0d]", c));
      model_check(32'(ctx_exp[c]) === m_ctx_exp[c], $sformatf("o_ctx_exp[%0d]", c));
      for (int a = 0; a < 3; a++) begin
        model_check(32'(ctx_base[c][a]) === m_ctx_base[c][a], $sformatf("o_ctx_base[%0d]", c));
      end
      model_check(quota_min[c] === m_ctx_quota[c][11:0], $sformatf("o_quota_min[%0d]", c));
      model_check(quota_max[c] === m_ctx_quota[c][27:16], $sformatf("o_quota_max[%0d]", c));
      model_check(ctx_key_mode[c] === key_mode_e'(m_ctx_key[c][1:0]), $sformatf(
                  "o_ctx_key_mode[%0d] %0d, model %0d", c, ctx_key_mode[c], m_ctx_key[c][1:0]));
      model_check(ctx_dir_bits[c] === m_ctx_key[c][6:4], $sformatf(
                  "o_ctx_dir_bits[%0d] %0d, model %0d", c, ctx_dir_bits[c], m_ctx_key[c][6:4]));
    end
    for (int i = 0; i < N_TREELETS; i++) begin
      model_check(entry_matches(treelets[i], m_tree_lo[i], m_tree_hi[i]), $sformatf(
                  "o_treelets[%0d] %016h, model LO %08h HI %08h", i, treelets[i], m_tree_lo[i],
                  m_tree_hi[i]));
    end
    model_check(irq === m_irq, "o_irq");
    model_check(cmd_valid === m_cmd_valid, "o_cmd_valid");
    if (m_cmd_valid) begin
      model_check(cmd === opcode_to_cmd(m_cmd_opcode), "o_cmd");
      model_check(32'(cmd_ctx) === m_cmd_ctx, "o_cmd_ctx");
    end
  endtask

  // The outputs are checked at an edge with reset low only when the edge before also had it
  // low, because they settle at the first edge of a reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_check(!m_reset_seen || (pready === 1'b0 && pslverr === 1'b0 && prdata === '0 &&
                                    cmd_valid === 1'b0 && hit_flush === 1'b0 && irq === 1'b0),
                  "PREADY, PSLVERR, PRDATA, command and interrupt low in reset");
      m_reset_seen = 1;
      model_reset();
    end else if (model_on) begin
      logic [31:0] value;
      logic [31:0] mask;
      logic [31:0] stored;
      logic [31:0] set_bits;
      kind_e kind;
      bit error;
      bit clear_counters;
      bit irq_next;

      m_reset_seen = 0;
      model_compare();
      irq_next = |(m_irq_status & m_irq_enable);
      m_cmd_valid = 0;
      m_hit_flush = 0;
      clear_counters = 0;

      // First access cycle: decode, apply a write, and answer in the next cycle
      if (psel && penable && !m_pready) begin
        kind = model_lookup(paddr, value, mask);
        if (pwrite) begin
          error = model_write_error(paddr, pwdata, pstrb, stored);
          if (!error) begin
            if (paddr == REG_CTRL && stored[0]) clear_counters = 1;
            model_apply_write(paddr, stored);
          end
          m_prdata = 0;
        end else begin
          error = (kind == K_UNMAPPED);
          m_prdata = error ? 32'd0 : value;
        end
        m_pready  = 1;
        m_pslverr = error;
      end else begin
        m_pready  = 0;
        m_pslverr = 0;
        m_prdata  = 0;
      end

      // Events. Output and save events arrive a cycle after they happened, so one that arrives
      // in the cycle after a clear's decode cycle belongs to the decode cycle and is lost.
      if (!clear_counters) begin
        m_cnt[0] += 32'(ev.ray_in);
        m_cnt[4] += 32'(ev.drop_in) + 32'(ev.drop_out);
        m_cnt[5] += 32'(ev.nan);
        if (ev.close && ev.close_cause <= 4) m_cnt[6+ev.close_cause] += 1;
        m_cnt[11] += 32'(ev.in_stall);
        m_cnt[14] += 32'(ev.restored);
        m_cnt[15] += 32'(ev.hit_in);
        m_cnt[16] += 32'(ev.hit_out);
        m_cnt[17] += 32'(ev.hit_packet);
        m_cnt[18] += 32'(ev.hit_drop_in) + 32'(ev.hit_drop_out);
        if (ev.hit_close && (ev.hit_close_cause <= 3 || ev.hit_close_cause == 5)) begin
          m_cnt[19+ev.hit_close_cause] += 1;
        end
        m_cnt[25] += 32'(ev.hit_out_stall);
        m_cnt[26] += 32'(ev.ray_in1);
        m_cnt[27] += 32'(ev.in1_stall);
        if (!m_clear_prev) begin
          m_cnt[1] += 32'(ev.ray_out);
          m_cnt[2] += 32'(ev.packet);
          m_cnt[3] += 32'(ev.full_packet);
          m_cnt[12] += 32'(ev.out_stall);
          m_cnt[13] += 32'(ev.saved);
        end
      end
      m_clear_prev = clear_counters;
      set_bits = 0;
      set_bits[3:0] = ev.abort_done;
      set_bits[7:4] = ev.save_done;
      set_bits[8] = ev.restore_done;
      set_bits[9] = ev.save_error;
      set_bits[10] = ev.restore_error;
      set_bits[11] = ev.cmd_error || stub_cmd_error;
      set_bits[12] = ev.drop_in || ev.drop_out;
      set_bits[13] = ev.nan;
      set_bits[14] = ev.stray_b;
      set_bits[15] = ev.stray_r;
      set_bits[16] = ev.wrong_port;
      m_irq_status |= set_bits;
      m_irq = irq_next;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // APB BFM
  // ---------------------------------------------------------------------------------------------
  logic [31:0] last_rdata;
  bit last_error;
  bit last_model_error;
  logic last_irq;
  logic [31:0] model_stored;
  int wait_states_checked = 0;

  // One transfer. Inputs change at the falling edge so the design and the model sample them
  // cleanly at the rising edge. The slave has exactly one wait state, PREADY low in the first
  // access cycle and high in the second, and access_events go with the first access cycle,
  // where the slave decodes.
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe);
    bit drive_events = (access_events != '0);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'($urandom);
    pstrb = write ? strobe : 4'd0;
    pprot = 3'($urandom);
    #2;
    check(pready === 1'b0 && pslverr === 1'b0, "PREADY and PSLVERR low in the setup phase");
    @(negedge clk);
    penable = 1'b1;
    if (drive_events) ev = access_events;
    #2;
    if (write) last_model_error = model_write_error(addr, data, strobe, model_stored);
    check(pready === 1'b0 && pslverr === 1'b0 && prdata === '0,
          "PREADY, PSLVERR and PRDATA low in the first access cycle");
    @(negedge clk);
    if (drive_events) ev = '0;
    #2;
    check(pready === 1'b1, "PREADY high in the second access cycle");
    wait_states_checked++;
    last_rdata = prdata;
    last_error = pslverr;
    last_irq = irq;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    access_events = '0;
  endtask

  // Requests run one at a time in the BFM process below, which keeps a single copy of the
  // transfer code in the compiled model
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strobe;
    bit check_response;
    bit expect_error;
    logic [31:0] expect_data;
    events_t events;
  } apb_request_t;

  apb_request_t apb_queue[$];
  int apb_issued = 0;
  int apb_completed = 0;

  initial begin
    apb_request_t request;
    forever begin
      wait (apb_queue.size() != 0);
      request = apb_queue.pop_front();
      access_events = request.events;
      apb_transfer(request.write, request.addr, request.data, request.strobe);
      if (request.check_response) begin
        check(last_error === request.expect_error, $sformatf(
              "%s %03h data %08h strobe %b: PSLVERR %b, expected %b",
              request.write ? "write" : "read",
              request.addr,
              request.data,
              request.strobe,
              last_error,
              request.expect_error
              ));
        if (request.write) begin
          check(last_model_error == request.expect_error, $sformatf(
                "model and test disagree on write %03h %08h", request.addr, request.data));
        end else if (!request.expect_error) begin
          check(last_rdata === request.expect_data, $sformatf(
                "read %03h: %08h, expected %08h", request.addr, last_rdata, request.expect_data));
        end
      end
      apb_completed++;
    end
  end

  task automatic apb_request(input bit write, input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strobe, input bit check_response,
                             input bit expect_error, input logic [31:0] expect_data);
    apb_queue.push_back('{write, addr, data, strobe, check_response, expect_error, expect_data,
                        access_events});
    access_events = '0;
    apb_issued++;
    wait (apb_completed == apb_issued);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF, input bit expect_error = 1'b0);
    apb_request(1'b1, addr, data, strobe, 1'b1, expect_error, 32'd0);
  endtask

  task automatic apb_read(input logic [11:0] addr, input logic [31:0] expect_data,
                          input bit expect_error = 1'b0);
    apb_request(1'b0, addr, 32'd0, 4'd0, 1'b1, expect_error, expect_data);
  endtask

  // Command monitor
  int   cmd_pulses = 0;
  int   cmd_off_ready = 0;
  cmd_e cmd_seen;
  int   cmd_ctx_seen;
  always @(posedge clk) begin
    if (rst_n && cmd_valid) begin
      cmd_pulses++;
      cmd_seen = cmd;
      cmd_ctx_seen = cmd_ctx;
      if (!(pready && psel && penable && pwrite && paddr == REG_CMD)) cmd_off_ready++;
    end
  end

  int hit_flush_pulses = 0;
  int flush_off_ready = 0;
  always @(posedge clk) begin
    if (rst_n && hit_flush) begin
      hit_flush_pulses++;
      if (!(pready && psel && penable && pwrite && paddr == REG_CMD)) flush_off_ready++;
      if (cmd_valid) flush_off_ready++;
    end
  end

  // Context unit stand-in: a state change shows in the cycle after the command, and a refused
  // command raises CMD_ERROR one cycle after that
  bit ctx_stub_on = 0;
  always @(posedge clk) begin
    stub_cmd_error <= 1'b0;
    if (ctx_stub_on && rst_n && cmd_valid) begin
      if (cmd == CMD_ENABLE) ctx_state[cmd_ctx] <= CTX_ACTIVE;
      else if (cmd == CMD_DISABLE) ctx_state[cmd_ctx] <= CTX_DISABLED;
      else stub_cmd_error <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  localparam logic [11:0] CTX_BLOCK[N_CTX] = '{12'h100, 12'h120, 12'h140, 12'h160};

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    ev <= '0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic drive_status_defaults();
    for (int c = 0; c < N_CTX; c++) begin
      ctx_state[c] <= CTX_DISABLED;
      occupancy[c] <= '0;
    end
    free_count <= 12'd2048;
    save_busy <= 1'b0;
    restore_busy <= 1'b0;
    save_records <= '0;
    restore_records <= '0;
    batch_busy <= 1'b0;
    pass1_busy <= 1'b0;
    pass2_busy <= 1'b0;
    for (int c = 0; c < N_CTX; c++) hits_held[c] <= '0;
    hit_open_count <= '0;
    hit_free_entries <= 8'd224;
    hit_drain_busy <= 1'b0;
    hit_flush_pending <= 1'b0;
  endtask

  task automatic test_reset_values();
    apb_read(REG_ID, ID_RELEASE);
    apb_read(REG_CTRL, 32'h0);
    apb_read(REG_THRESHOLD, 32'd1024);
    apb_read(REG_TIMEOUT, 32'd0);
    apb_read(REG_WATERMARK, 32'd64);
    apb_read(REG_PREFIX, 32'd0);
    apb_read(REG_HIT_THRESHOLD, 32'd128);
    apb_read(REG_HIT_TIMEOUT, 32'd0);
    apb_read(REG_HIT_STATUS, 32'h0000_E000);
    apb_read(REG_HIT_HELD, 32'd0);
    apb_read(REG_CMD, 32'd0);
    apb_read(REG_SAVE_ADDR, 32'd0);
    apb_read(REG_RESTORE_ADDR, 32'd0);
    apb_read(REG_RESTORE_COUNT, 32'd0);
    apb_read(REG_SAVE_RECORDS, 32'd0);
    apb_read(REG_RESTORE_RECORDS, 32'd0);
    apb_read(REG_CONFIG, CONFIG_READ);
    apb_read(REG_STATUS, 32'd0);
    apb_read(REG_IRQ_STATUS, 32'd0);
    apb_read(REG_IRQ_ENABLE, 32'd0);
    apb_read(REG_FREE_COUNT, 32'd2048);
    for (int c = 0; c < N_CTX; c++) begin
      apb_read(CTX_BLOCK[c] + REG_CTX_CFG, 32'd0);
      apb_read(CTX_BLOCK[c] + REG_CTX_EXP, 32'd0);
      apb_read(CTX_BLOCK[c] + REG_CTX_BASE_X, 32'd0);
      apb_read(CTX_BLOCK[c] + REG_CTX_BASE_Y, 32'd0);
      apb_read(CTX_BLOCK[c] + REG_CTX_BASE_Z, 32'd0);
      apb_read(CTX_BLOCK[c] + REG_CTX_QUOTA, 32'h0800_0000);
      apb_read(CTX_BLOCK[c] + REG_CTX_OCC, 32'd0);
      apb_read(CTX_BLOCK[c] + REG_CTX_KEY, 32'h30);
    end
    for (int i = 0; i < N_COUNTERS; i++) apb_read(counter_addr(i), 32'd0);
    check_table_reset();
    check(threshold == 11'd1024 && timeout == 0 && watermark == 12'd64 && prefix_len == 0,
          "global configuration outputs at reset");
    check(hit_threshold == 8'd128 && hit_timeout == 16'd0 && hit_flush == 1'b0,
          "hit path outputs at reset");
    check(bypass == 0 && save_addr == 0 && restore_addr == 0 && restore_count == 0,
          "bypass and command outputs at reset");
    check(ctx_port == 0, "o_ctx_port at reset");
    for (int c = 0; c < N_CTX; c++) begin
      check(ctx_exp[c] == 0 && ctx_base[c][0] == 0 && ctx_base[c][1] == 0 && ctx_base[c][2] == 0,
            "context configuration outputs at reset");
      check(quota_min[c] == 0 && quota_max[c] == 12'd2048, "quota outputs at reset");
      check(ctx_key_mode[c] == KEY_ORIGIN && ctx_dir_bits[c] == 3'd3, $sformatf(
            "context %0d key outputs at reset", c));
    end
    check(irq == 1'b0 && cmd_valid == 1'b0, "irq and command low at reset");
  endtask

  task automatic test_read_write_strobes();
    // Plain writes with unused bits set
    // Bits outside a field are dropped before the range check
    apb_write(REG_THRESHOLD, 32'hFFFF_F900);
    apb_read(REG_THRESHOLD, 32'h100);
    apb_write(REG_THRESHOLD, 32'h0000_0100);
    apb_read(REG_THRESHOLD, 32'h100);
    check(threshold == 11'h100, "o_threshold after write");
    apb_write(REG_THRESHOLD, 32'hFFFF_FF80, 4'b0001);
    apb_read(REG_THRESHOLD, 32'h180);
    apb_write(REG_TIMEOUT, 32'hABCD_1234);
    apb_read(REG_TIMEOUT, 32'h1234);
    apb_write(REG_TIMEOUT, 32'h0000_5600, 4'b0010);
    apb_read(REG_TIMEOUT, 32'h5634);
    apb_write(REG_TIMEOUT, 32'hFFFF_FFFF, 4'b1100);
    apb_read(REG_TIMEOUT, 32'h5634);
    check(timeout == 16'h5634, "o_timeout");
    apb_write(REG_WATERMARK, 32'h0000_0800);
    apb_read(REG_WATERMARK, 32'h800);
    apb_write(REG_WATERMARK, 32'h0000_0000);
    apb_read(REG_WATERMARK, 32'h0);
    apb_write(REG_PREFIX, 32'hFFFF_FFFE, 4'b0001);
    apb_read(REG_PREFIX, 32'd30);
    apb_write(REG_PREFIX, 32'h0000_0000);
    apb_write(REG_PREFIX, 32'h0000_001E);
    apb_read(REG_PREFIX, 32'd30);
    check(prefix_len == 5'd30, "o_prefix_len");
    apb_write(REG_SAVE_ADDR, 32'hDEAD_BEEF);
    apb_read(REG_SAVE_ADDR, 32'hDEAD_BEE0);
    check(save_addr == 32'hDEAD_BEE0, "o_save_addr");
    apb_write(REG_SAVE_ADDR, 32'h1200_0000, 4'b1000);
    apb_read(REG_SAVE_ADDR, 32'h12AD_BEE0);
    apb_write(REG_RESTORE_ADDR, 32'h0123_4567);
    apb_read(REG_RESTORE_ADDR, 32'h0123_4560);
    apb_write(REG_RESTORE_ADDR, 32'hFFFF_FFFF, 4'b0100);
    apb_read(REG_RESTORE_ADDR, 32'h01FF_4560);
    check(restore_addr == 32'h01FF_4560, "o_restore_addr");
    apb_write(REG_RESTORE_COUNT, 32'hFFFF_FFFF);
    apb_read(REG_RESTORE_COUNT, 32'hFFFF);
    apb_write(REG_RESTORE_COUNT, 32'h0000_0000, 4'b0001);
    apb_read(REG_RESTORE_COUNT, 32'hFF00);
    check(restore_count == 16'hFF00, "o_restore_count");
    apb_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    apb_read(REG_IRQ_ENABLE, 32'h1_FFFF);
    apb_write(REG_IRQ_ENABLE, 32'h0, 4'b0010);
    apb_read(REG_IRQ_ENABLE, 32'h1_00FF);
    apb_write(REG_IRQ_ENABLE, 32'h0, 4'b0100);
    apb_read(REG_IRQ_ENABLE, 32'h00FF);
    apb_write(REG_IRQ_ENABLE, 32'h0);
    apb_read(REG_IRQ_ENABLE, 32'h0);

    // Hit batch threshold and timeout
    apb_write(REG_HIT_THRESHOLD, 32'hFFFF_FF60);
    apb_read(REG_HIT_THRESHOLD, 32'h60);
    check(hit_threshold == 8'h60, "o_hit_threshold after write");
    apb_write(REG_HIT_THRESHOLD, 32'h0000_0020, 4'b0001);
    apb_read(REG_HIT_THRESHOLD, 32'h20);
    apb_write(REG_HIT_THRESHOLD, 32'h0000_00FF, 4'b1110);
    apb_read(REG_HIT_THRESHOLD, 32'h20);
    apb_write(REG_HIT_TIMEOUT, 32'h9876_FEDC);
    apb_read(REG_HIT_TIMEOUT, 32'hFEDC);
    apb_write(REG_HIT_TIMEOUT, 32'h0000_1200, 4'b0010);
    apb_read(REG_HIT_TIMEOUT, 32'h12DC);
    apb_write(REG_HIT_TIMEOUT, 32'hFFFF_FF00, 4'b0101);
    apb_read(REG_HIT_TIMEOUT, 32'h1200);
    check(hit_timeout == 16'h1200, "o_hit_timeout");

    // No strobes: a legal write that changes nothing
    apb_write(REG_THRESHOLD, 32'h0000_0000, 4'b0000);
    apb_read(REG_THRESHOLD, 32'h180);

    // Legality applies to the merged value
    apb_write(REG_THRESHOLD, 32'h0000_0400);
    apb_write(REG_THRESHOLD, 32'h0000_0000, 4'b0001);
    apb_read(REG_THRESHOLD, 32'h400);
    apb_write(REG_THRESHOLD, 32'h0000_0000, 4'b0010, 1'b1);
    apb_read(REG_THRESHOLD, 32'h400);

    // Context registers
    for (int c = 0; c < N_CTX; c++) begin
      apb_write(CTX_BLOCK[c] + REG_CTX_EXP, 32'h0000_01F0 + 32'(c));
      apb_read(CTX_BLOCK[c] + REG_CTX_EXP, 32'hF0 + 32'(c));
      apb_write(CTX_BLOCK[c] + REG_CTX_BASE_X, 32'hFF80_0001 + 32'(c));
      apb_read(CTX_BLOCK[c] + REG_CTX_BASE_X, 32'h0080_0001 + 32'(c));
      apb_write(CTX_BLOCK[c] + REG_CTX_BASE_Y, 32'h00AB_CDEF);
      apb_write(CTX_BLOCK[c] + REG_CTX_BASE_Y, 32'h1122_3344, 4'b0110);
      apb_read(CTX_BLOCK[c] + REG_CTX_BASE_Y, 32'h0022_33EF);
      apb_write(CTX_BLOCK[c] + REG_CTX_BASE_Z, 32'h0080_0000 | 32'(c << 4));
      apb_read(CTX_BLOCK[c] + REG_CTX_BASE_Z, 32'h0080_0000 | 32'(c << 4));
      check(
          ctx_exp[c] == 8'(8'hF0 + c) && ctx_base[c][0] == 24'(24'h80_0001 + c) &&
                ctx_base[c][1] == 24'h22_33EF && ctx_base[c][2] == 24'(24'h80_0000 | (c << 4)),
          $sformatf("context %0d configuration outputs", c));
    end
    apb_write(CTX_BLOCK[2] + REG_CTX_CFG, 32'hFFFF_FFF1);
    apb_read(CTX_BLOCK[2] + REG_CTX_CFG, 32'h1);
    check(bypass == 4'b0100, "o_bypass");
    apb_write(CTX_BLOCK[2] + REG_CTX_CFG, 32'h0000_0000, 4'b1110);
    apb_read(CTX_BLOCK[2] + REG_CTX_CFG, 32'h1);
    apb_write(CTX_BLOCK[2] + REG_CTX_CFG, 32'h0000_0030);
    apb_read(CTX_BLOCK[2] + REG_CTX_CFG, 32'h0);
    check(bypass == 4'b0000, "o_bypass cleared");
  endtask

  task automatic test_refused_writes();
    apb_write(REG_THRESHOLD, 32'd63, 4'hF, 1'b1);
    apb_write(REG_THRESHOLD, 32'd1025, 4'hF, 1'b1);
    apb_read(REG_THRESHOLD, 32'd1024);
    apb_write(REG_THRESHOLD, 32'd64);
    apb_read(REG_THRESHOLD, 32'd64);
    apb_write(REG_THRESHOLD, 32'd0, 4'hF, 1'b1);
    apb_write(REG_THRESHOLD, 32'd2047, 4'hF, 1'b1);
    apb_write(REG_THRESHOLD, 32'd1024);
    apb_write(REG_WATERMARK, 32'd2049, 4'hF, 1'b1);
    apb_write(REG_WATERMARK, 32'd4095, 4'hF, 1'b1);
    apb_read(REG_WATERMARK, 32'd0);
    apb_write(REG_WATERMARK, 32'd2048);
    apb_read(REG_WATERMARK, 32'd2048);
    apb_write(REG_PREFIX, 32'd31, 4'hF, 1'b1);
    apb_read(REG_PREFIX, 32'd30);
    apb_write(REG_PREFIX, 32'd0);
    apb_read(REG_PREFIX, 32'd0);

    // Hit threshold: 16 to 224, checked on the merged value
    apb_write(REG_HIT_THRESHOLD, 32'd16);
    apb_read(REG_HIT_THRESHOLD, 32'd16);
    apb_write(REG_HIT_THRESHOLD, 32'd15, 4'hF, 1'b1);
    apb_write(REG_HIT_THRESHOLD, 32'd0, 4'hF, 1'b1);
    apb_write(REG_HIT_THRESHOLD, 32'd225, 4'hF, 1'b1);
    apb_write(REG_HIT_THRESHOLD, 32'd255, 4'hF, 1'b1);
    apb_read(REG_HIT_THRESHOLD, 32'd16);
    check(hit_threshold == 8'd16, "o_hit_threshold kept after refused writes");
    apb_write(REG_HIT_THRESHOLD, 32'd224);
    apb_read(REG_HIT_THRESHOLD, 32'd224);
    apb_write(REG_HIT_THRESHOLD, 32'h0000_0100, 4'hF, 1'b1);
    apb_read(REG_HIT_THRESHOLD, 32'd224);
    apb_write(REG_HIT_THRESHOLD, 32'h0000_0108, 4'b0010);
    apb_read(REG_HIT_THRESHOLD, 32'd224);
    apb_write(REG_HIT_THRESHOLD, 32'h0000_0108, 4'b0001, 1'b1);
    apb_read(REG_HIT_THRESHOLD, 32'd224);
    apb_write(REG_HIT_THRESHOLD, 32'd128);

    // Quota: MIN > MAX, MAX = 0, MAX > 2048
    apb_write(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd100, 16'd101}, 4'hF, 1'b1);
    apb_write(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd0, 16'd0}, 4'hF, 1'b1);
    apb_write(CTX_BLOCK[1] + REG_CTX_QUOTA, {16'd2049, 16'd0}, 4'hF, 1'b1);
    apb_write(CTX_BLOCK[1] + REG_CTX_QUOTA, {16'd4095, 16'd0}, 4'hF, 1'b1);
    apb_read(CTX_BLOCK[0] + REG_CTX_QUOTA, 32'h0800_0000);
    apb_read(CTX_BLOCK[1] + REG_CTX_QUOTA, 32'h0800_0000);
    apb_write(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd100, 16'd100});
    apb_read(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd100, 16'd100});
    check(quota_min[0] == 12'd100 && quota_max[0] == 12'd100, "quota outputs");

    // Strobed quota write, MIN only, checked against the old MAX
    apb_write(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'hFFFF, 16'd101}, 4'b0011, 1'b1);
    apb_write(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'hFFFF, 16'd50}, 4'b0011);
    apb_read(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd100, 16'd50});

    // Sum of minimums
    apb_write(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd2048, 16'd1024});
    apb_write(CTX_BLOCK[1] + REG_CTX_QUOTA, {16'd2048, 16'd1}, 4'hF, 1'b1);
    apb_read(CTX_BLOCK[1] + REG_CTX_QUOTA, 32'h0800_0000);
    apb_write(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd2048, 16'd1025}, 4'hF, 1'b1);
    apb_write(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd2048, 16'd1024});
    apb_write(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd2048, 16'd0});

    // Legal maximum {0, 340, 340, 344}
    apb_write(CTX_BLOCK[1] + REG_CTX_QUOTA, {16'd2048, 16'd340});
    apb_write(CTX_BLOCK[2] + REG_CTX_QUOTA, {16'd1000, 16'd340});
    apb_write(CTX_BLOCK[3] + REG_CTX_QUOTA, {16'd344, 16'd344});
    apb_read(CTX_BLOCK[3] + REG_CTX_QUOTA, {16'd344, 16'd344});
    apb_write(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd2048, 16'd1}, 4'hF, 1'b1);
    apb_write(CTX_BLOCK[3] + REG_CTX_QUOTA, {16'd2048, 16'd345}, 4'hF, 1'b1);
    apb_write(CTX_BLOCK[3] + REG_CTX_QUOTA, {16'd2048, 16'd344});
    apb_write(CTX_BLOCK[2] + REG_CTX_QUOTA, {16'd2048, 16'd339});
    apb_write(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd2048, 16'd1});
    apb_write(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd2048, 16'd2}, 4'hF, 1'b1);
    apb_read(CTX_BLOCK[0] + REG_CTX_QUOTA, {16'd2048, 16'd1});
    apb_read(CTX_BLOCK[1] + REG_CTX_QUOTA, {16'd2048, 16'd340});
    apb_read(CTX_BLOCK[2] + REG_CTX_QUOTA, {16'd2048, 16'd339});
    apb_read(CTX_BLOCK[3] + REG_CTX_QUOTA, {16'd2048, 16'd344});
    check(quota_min[0] == 1 && quota_min[1] == 340 && quota_min[2] == 339 && quota_min[3] == 344,
          "quota minimum outputs");

    // Back to reset values
    for (int c = 0; c < N_CTX; c++) apb_write(CTX_BLOCK[c] + REG_CTX_QUOTA, 32'h0800_0000);
  endtask

  // CTX_KEY
  function automatic logic [11:0] key_addr(input int c);
    return CTX_BLOCK[c] + REG_CTX_KEY;
  endfunction

  // A CTX_KEY write with the context's state and occupancy set for its setup cycle, changed in
  // its decode cycle and again in its PREADY cycle. The outputs must hold their value through the
  // decode cycle and show an accepted write from the PREADY cycle on.
  task automatic key_write_around_decode(
      input int c, input logic [31:0] data, input ctx_state_e setup_state,
      input logic [COUNT_W-1:0] setup_slots, input ctx_state_e decode_state,
      input logic [COUNT_W-1:0] decode_slots, input ctx_state_e ready_state,
      input logic [COUNT_W-1:0] ready_slots, input bit expect_error);
    key_mode_e mode_before;
    logic [DIR_BITS_W-1:0] bits_before;
    ctx_state[c] <= setup_state;
    occupancy[c] <= setup_slots;
    @(posedge clk);
    mode_before = ctx_key_mode[c];
    bits_before = ctx_dir_bits[c];
    fork
      apb_write(key_addr(c), data, 4'hF, expect_error);
      begin
        @(posedge clk iff (psel === 1'b1 && penable === 1'b0));
        #1;
        ctx_state[c] = decode_state;
        occupancy[c] = decode_slots;
        check(ctx_key_mode[c] == mode_before && ctx_dir_bits[c] == bits_before, $sformatf(
              "context %0d key outputs unchanged in the decode cycle", c));
        @(posedge clk);
        #1;
        ctx_state[c] = ready_state;
        occupancy[c] = ready_slots;
        if (expect_error) begin
          check(ctx_key_mode[c] == mode_before && ctx_dir_bits[c] == bits_before, $sformatf(
                "context %0d key outputs unchanged by a refused write", c));
        end else begin
          check(ctx_key_mode[c] == key_mode_e'(data[1:0]) && ctx_dir_bits[c] == data[6:4],
                $sformatf("context %0d key outputs %0d, %0d after decode, expected %0d, %0d", c,
                          ctx_key_mode[c], ctx_dir_bits[c], data[1:0], data[6:4]));
        end
      end
    join
    drive_status_defaults();
    @(posedge clk);
  endtask

  task automatic test_ctx_key();
    logic [31:0] written[N_CTX] = '{32'h11, 32'h20, 32'h41, 32'h50};
    logic [31:0] expect_value;
    ctx_state_e busy[3] = '{CTX_ACTIVE, CTX_ABORTING, CTX_SAVING};
    logic [COUNT_W-1:0] held[3] = '{12'd1, 12'd2048, 12'($urandom_range(2, 2047))};

    // Both fields of every context, each on its own
    for (int c = 0; c < N_CTX; c++) apb_write(key_addr(c), written[c]);
    for (int c = 0; c < N_CTX; c++) begin
      apb_read(key_addr(c), written[c]);
      check(ctx_key_mode[c] == key_mode_e'(written[c][1:0]) &&
                ctx_dir_bits[c] == written[c][6:4],
            $sformatf("context %0d key outputs after its write", c));
    end

    // Reserved bits read 0 and are ignored
    apb_write(key_addr(0), 32'hFFFF_FFD1);
    apb_read(key_addr(0), 32'h51);
    apb_write(key_addr(0), 32'hFFFF_FF3E);
    apb_read(key_addr(0), 32'h32);
    check(ctx_key_mode[0] == KEY_TREELET, "context 0 in treelet mode");
    apb_write(key_addr(0), 32'hFFFF_FF3C);
    apb_read(key_addr(0), 32'h30);

    // Every DIR_BITS value in every mode, refused outside 1 to 5 and for MODE 3
    expect_value = 32'h20;
    for (int mode = 0; mode < 4; mode++) begin
      for (int bits = 0; bits < 8; bits++) begin
        bit legal = bits >= 1 && bits <= 5 && mode != 3;
        apb_write(key_addr(1), 32'(bits << 4) | 32'(mode), 4'hF, !legal);
        if (legal) expect_value = 32'(bits << 4) | 32'(mode);
        apb_read(key_addr(1), expect_value);
      end
    end

    // MODE and DIR_BITS share byte lane 0. Writes without it keep both and pass the check on
    // the merged value, writes with it are checked on the new DIR_BITS.
    apb_write(key_addr(2), 32'h0000_0000, 4'b1110);
    apb_read(key_addr(2), 32'h41);
    apb_write(key_addr(2), 32'hFFFF_FF00, 4'b1110);
    apb_write(key_addr(2), 32'h0000_0000, 4'b0000);
    apb_read(key_addr(2), 32'h41);
    apb_write(key_addr(2), 32'h1234_5661, 4'b0001, 1'b1);
    apb_write(key_addr(2), 32'hFFFF_FF0F, 4'b0001, 1'b1);
    apb_write(key_addr(2), 32'h0000_0070, 4'b0011, 1'b1);
    apb_read(key_addr(2), 32'h41);
    apb_write(key_addr(2), 32'h1234_5651, 4'b0001);
    apb_read(key_addr(2), 32'h51);

    // MODE 3 with every legal DIR_BITS, and beside bits that would be refused anyway
    for (int bits = 0; bits < 8; bits++) begin
      apb_write(key_addr(3), 32'(bits << 4) | 32'h3, 4'hF, 1'b1);
      apb_write(key_addr(3), 32'hFFFF_FF03 | 32'(bits << 4), 4'b0001, 1'b1);
      apb_read(key_addr(3), 32'h50);
      check(ctx_key_mode[3] == KEY_ORIGIN && ctx_dir_bits[3] == 3'd5,
            "context 3 key outputs kept by a MODE 3 write");
    end
    apb_write(key_addr(3), 32'h0000_0033, 4'b1110);
    apb_read(key_addr(3), 32'h50);
    apb_write(key_addr(3), 32'h0000_0032);
    apb_read(key_addr(3), 32'h32);
    check(ctx_key_mode[3] == KEY_TREELET && ctx_dir_bits[3] == 3'd3, "context 3 in treelet mode");
    apb_write(key_addr(3), 32'h0000_0033, 4'b0001, 1'b1);
    apb_read(key_addr(3), 32'h32);
    apb_write(key_addr(3), 32'h0000_0050);

    // Refused unless the context is DISABLED and holds no slot, whatever the other contexts do
    for (int c = 0; c < N_CTX; c++) key_refusals(c, busy, held);

    // The state and occupancy of the decode cycle decide, not those of the cycles around it
    key_write_around_decode(3, 32'h21, CTX_ACTIVE, 0, CTX_DISABLED, 0, CTX_ACTIVE, 0, 1'b0);
    key_write_around_decode(3, 32'h40, CTX_DISABLED, 0, CTX_ACTIVE, 0, CTX_DISABLED, 0, 1'b1);
    key_write_around_decode(3, 32'h40, CTX_DISABLED, 0, CTX_SAVING, 0, CTX_DISABLED, 0, 1'b1);
    key_write_around_decode(3, 32'h40, CTX_DISABLED, 0, CTX_DISABLED, 1, CTX_DISABLED, 0, 1'b1);
    key_write_around_decode(3, 32'h51, CTX_DISABLED, 5, CTX_DISABLED, 0, CTX_ABORTING, 9, 1'b0);
    key_write_around_decode(3, 32'h60, CTX_DISABLED, 0, CTX_DISABLED, 0, CTX_DISABLED, 0, 1'b1);
    key_write_around_decode(3, 32'h10, CTX_DISABLED, 0, CTX_DISABLED, 0, CTX_DISABLED, 0, 1'b0);
    apb_read(key_addr(3), 32'h10);

    // Back to reset values
    for (int c = 0; c < N_CTX; c++) apb_write(key_addr(c), 32'h30);
  endtask

  // Refusals of context c's CTX_KEY in every busy state with no slot held, and while DISABLED
  // with slots held, then a write taken with every other context busy and holding slots
  task automatic key_refusals(input int c, input ctx_state_e busy[3],
                              input logic [COUNT_W-1:0] held[3]);
    logic [31:0] kept;
    logic [31:0] taken;
    kept  = m_ctx_key[c];
    taken = (kept == 32'h51) ? 32'h10 : 32'h51;
    foreach (busy[s]) begin
      ctx_state[c] <= busy[s];
      occupancy[c] <= 12'd0;
      @(posedge clk);
      apb_write(key_addr(c), taken, 4'hF, 1'b1);
      apb_write(key_addr(c), 32'h0000_0000, 4'b0000, 1'b1);
      apb_write(key_addr(c), 32'h0000_0070, 4'hF, 1'b1);
      apb_read(key_addr(c), kept);
    end
    foreach (held[i]) begin
      ctx_state[c] <= CTX_DISABLED;
      occupancy[c] <= held[i];
      @(posedge clk);
      apb_write(key_addr(c), taken, 4'hF, 1'b1);
      apb_read(key_addr(c), kept);
      apb_read(CTX_BLOCK[c] + REG_CTX_OCC, 32'(held[i]));
    end
    for (int other = 0; other < N_CTX; other++) begin
      ctx_state[other] <= (other == c) ? CTX_DISABLED : busy[other%3];
      occupancy[other] <= (other == c) ? 12'd0 : 12'(100 + other);
    end
    @(posedge clk);
    apb_write(key_addr(c), taken);
    apb_read(key_addr(c), taken);
    check(ctx_key_mode[c] == key_mode_e'(taken[1:0]) && ctx_dir_bits[c] == taken[6:4], $sformatf(
          "context %0d key outputs after a write beside busy contexts", c));
    drive_status_defaults();
    @(posedge clk);
  endtask

  task automatic test_unmapped_and_read_only();
    logic [11:0] unmapped[$] = '{
        12'h03C,
        12'h058,
        12'h05C,
        12'h0FC,
        12'h180,
        12'h1FC,
        12'h23C,
        12'h274,
        12'h278,
        12'h27C,
        12'h280,
        12'h2FC,
        12'h380,
        12'h384,
        12'h3FC,
        12'hFFC,
        12'h001,
        12'h00A,
        12'h102,
        12'h201,
        12'h243,
        12'h301,
        12'h306,
        12'h37F
    };
    logic [11:0] read_only[$] = '{
        REG_ID,
        REG_SAVE_RECORDS,
        REG_RESTORE_RECORDS,
        REG_CONFIG,
        REG_STATUS,
        REG_FREE_COUNT,
        REG_HIT_STATUS,
        REG_HIT_HELD,
        12'h118,
        12'h138,
        12'h158,
        12'h178
    };
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], 32'd0, 1'b1);
      apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    foreach (read_only[i]) begin
      apb_write(read_only[i], 32'h0000_0000, 4'hF, 1'b1);
      apb_write(read_only[i], 32'hFFFF_FFFF, 4'b0000, 1'b1);
    end
    apb_read(REG_ID, ID_RELEASE);
    for (int i = 0; i < N_COUNTERS; i++) begin
      apb_write(counter_addr(i), 32'h1234_5678, 4'hF, 1'b1);
      apb_read(counter_addr(i), 32'd0);
    end
    // CMD and CTRL read as zero with no error
    apb_read(REG_CMD, 32'd0);
    apb_read(REG_CTRL, 32'd0);
    check(cmd_pulses == 0 && hit_flush_pulses == 0, "no command from refused writes");
  endtask

  // CONFIG reads the build and refuses every write, whatever the strobes and data
  task automatic test_config();
    logic [31:0] patterns[$] = '{32'h0000_0000, 32'hFFFF_FFFF, ~CONFIG_READ, 32'h0000_0001};
    int pulses_before = cmd_pulses;
    apb_read(REG_CONFIG, CONFIG_READ);
    foreach (patterns[i]) begin
      for (int strobe = 0; strobe < 16; strobe++) begin
        apb_write(REG_CONFIG, patterns[i], 4'(strobe), 1'b1);
        apb_read(REG_CONFIG, CONFIG_READ);
      end
    end
    for (int offset = 1; offset < 4; offset++) begin
      apb_read(REG_CONFIG + 12'(offset), 32'd0, 1'b1);
      apb_write(REG_CONFIG + 12'(offset), 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    apb_read(REG_ID, ID_RELEASE);
    apb_read(REG_RESTORE_RECORDS, 32'(restore_records));
    apb_read(REG_STATUS, status_value());
    apb_read(REG_CONFIG, CONFIG_READ);
    check(cmd_pulses == pulses_before, "no command from CONFIG writes");
  endtask

  // An address that is not a multiple of 4 is unmapped: PSLVERR on reads and writes, and no
  // write takes effect. The model follows every output, so a stray effect shows there too.
  task automatic test_unaligned();
    events_t e;
    logic [11:0] writable[$] = '{
        REG_CTRL,
        REG_THRESHOLD,
        REG_TIMEOUT,
        REG_WATERMARK,
        REG_PREFIX,
        REG_HIT_THRESHOLD,
        REG_HIT_TIMEOUT,
        REG_CMD,
        REG_SAVE_ADDR,
        REG_RESTORE_ADDR,
        REG_RESTORE_COUNT,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        12'h100,
        12'h124,
        12'h148,
        12'h16C,
        12'h170,
        12'h174,
        12'h11C,
        12'h15C
    };
    logic [11:0] readable[$] = '{
        REG_ID,
        REG_STATUS,
        REG_FREE_COUNT,
        REG_HIT_STATUS,
        REG_HIT_HELD,
        12'h118,
        12'h13C,
        REG_CNT_RAYS_IN,
        REG_CNT_RAYS_RESTORED,
        REG_CNT_HITS_IN,
        REG_CNT_HIT_OUT_STALL,
        REG_CNT_RAYS_IN1,
        REG_CNT_IN1_STALL
    };
    int pulses_before = cmd_pulses;
    int flushes_before = hit_flush_pulses;

    // Counters and interrupt bits to lose if an unaligned CTRL or IRQ_STATUS write acted
    e = '0;
    e.ray_in = 1;
    e.cmd_error = 1;
    e.hit_in = 1;
    pulse(e);
    apb_write(REG_IRQ_ENABLE, 32'h0000_0800);
    foreach (writable[i]) begin
      for (int offset = 1; offset < 4; offset++) begin
        logic [31:0] data;
        case (writable[i])
          REG_CTRL: data = 32'h0101_0101;
          REG_CMD: data = 32'h0707_0707;
          REG_THRESHOLD: data = 32'h0000_0140;
          REG_HIT_THRESHOLD: data = 32'h0000_0040;
          REG_WATERMARK: data = 32'h0000_0100;
          REG_PREFIX: data = 32'h0000_0003;
          12'h11C, 12'h15C: data = 32'h0000_0051;
          default: data = 32'hFFFF_FFFF;
        endcase
        apb_write(writable[i] + 12'(offset), data, 4'hF, 1'b1);
        apb_read(writable[i] + 12'(offset), 32'd0, 1'b1);
      end
    end
    foreach (readable[i]) begin
      for (int offset = 1; offset < 4; offset++) begin
        apb_read(readable[i] + 12'(offset), 32'd0, 1'b1);
      end
    end
    check(cmd_pulses == pulses_before && hit_flush_pulses == flushes_before,
          "no command from unaligned CMD writes");
    apb_read(REG_CNT_RAYS_IN, 32'd1);
    apb_read(REG_CNT_HITS_IN, 32'd1);
    apb_read(REG_IRQ_STATUS, 32'h0000_0800);
    apb_read(REG_IRQ_ENABLE, 32'h0000_0800);
    apb_read(REG_THRESHOLD, 32'd1024);
    apb_read(REG_HIT_THRESHOLD, 32'd128);
    apb_read(12'h11C, 32'h30);
    apb_read(12'h15C, 32'h30);
    check(irq == 1'b1, "o_irq kept by unaligned writes");
    apb_write(REG_IRQ_ENABLE, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'hFFFF);
    apb_write(REG_CTRL, 32'h1);
  endtask

  task automatic test_live_status();
    ctx_state[0] <= CTX_ACTIVE;
    ctx_state[1] <= CTX_ABORTING;
    ctx_state[2] <= CTX_SAVING;
    ctx_state[3] <= CTX_DISABLED;
    save_busy <= 1'b1;
    pass1_busy <= 1'b1;
    free_count <= 12'd1234;
    occupancy[0] <= 12'd7;
    occupancy[1] <= 12'd2048;
    occupancy[2] <= 12'd0;
    occupancy[3] <= 12'd813;
    save_records <= 16'hBEEF;
    restore_records <= 16'h0042;
    @(posedge clk);
    apb_read(REG_STATUS, 32'h0000_0800 | 32'h0000_0100 | 32'b00_11_10_01);
    apb_read(REG_FREE_COUNT, 32'd1234);
    apb_read(REG_SAVE_RECORDS, 32'hBEEF);
    apb_read(REG_RESTORE_RECORDS, 32'h42);
    apb_read(CTX_BLOCK[0] + REG_CTX_OCC, 32'd7);
    apb_read(CTX_BLOCK[1] + REG_CTX_OCC, 32'd2048);
    apb_read(CTX_BLOCK[3] + REG_CTX_OCC, 32'd813);
    apb_read(CTX_BLOCK[0] + REG_CTX_CFG, 32'h10);
    apb_read(CTX_BLOCK[1] + REG_CTX_CFG, 32'h20);
    apb_read(CTX_BLOCK[2] + REG_CTX_CFG, 32'h30);
    // Hit path status
    hits_held[0] <= 8'd1;
    hits_held[1] <= 8'd224;
    hits_held[2] <= 8'h5A;
    hits_held[3] <= 8'h80;
    hit_open_count <= 8'd97;
    hit_free_entries <= 8'd3;
    hit_drain_busy <= 1'b1;
    hit_flush_pending <= 1'b0;
    @(posedge clk);
    apb_read(REG_HIT_HELD, 32'h805A_E001);
    apb_read(REG_HIT_STATUS, 32'h0001_0361);
    hit_drain_busy <= 1'b0;
    hit_flush_pending <= 1'b1;
    hit_open_count <= 8'd224;
    hit_free_entries <= 8'd0;
    @(posedge clk);
    apb_read(REG_HIT_STATUS, 32'h0002_00E0);
    // STATE is read-only within a writable register
    apb_write(CTX_BLOCK[1] + REG_CTX_CFG, 32'h0000_0001);
    apb_read(CTX_BLOCK[1] + REG_CTX_CFG, 32'h21);
    apb_write(CTX_BLOCK[1] + REG_CTX_CFG, 32'h0000_0000);
    save_busy <= 1'b0;
    restore_busy <= 1'b1;
    batch_busy <= 1'b1;
    pass1_busy <= 1'b0;
    pass2_busy <= 1'b1;
    @(posedge clk);
    apb_read(REG_STATUS, 32'h0000_1600 | 32'b00_11_10_01);
    drive_status_defaults();
    @(posedge clk);
  endtask

  // Pulse events for one cycle
  task automatic pulse(input events_t events);
    @(negedge clk);
    ev = events;
    @(negedge clk);
    ev = '0;
  endtask

  // Every event alone, three rounds, then all together. Expected counts come from the register
  // map: one per event, two for the drop counters when both drops come in one cycle.
  task automatic test_counters();
    events_t e;
    events_t one[$];
    logic [31:0] expect_cnt[N_COUNTERS];
    int map[$];
    for (int i = 0; i < N_COUNTERS; i++) expect_cnt[i] = 0;

    for (int round = 0; round < 3; round++) begin
      one.delete();
      map.delete();
      e = '0;
      e.ray_in = 1;
      one.push_back(e);
      map.push_back(0);
      e = '0;
      e.ray_out = 1;
      one.push_back(e);
      map.push_back(1);
      e = '0;
      e.packet = 1;
      one.push_back(e);
      map.push_back(2);
      e = '0;
      e.full_packet = 1;
      one.push_back(e);
      map.push_back(3);
      e = '0;
      e.drop_in = 1;
      one.push_back(e);
      map.push_back(4);
      e = '0;
      e.drop_out = 1;
      one.push_back(e);
      map.push_back(4);
      e = '0;
      e.nan = 1;
      one.push_back(e);
      map.push_back(5);
      for (int cause = 0; cause < 5; cause++) begin
        e = '0;
        e.close = 1;
        e.close_cause = 3'(cause);
        one.push_back(e);
        map.push_back(6 + cause);
      end
      e = '0;
      e.in_stall = 1;
      one.push_back(e);
      map.push_back(11);
      e = '0;
      e.out_stall = 1;
      one.push_back(e);
      map.push_back(12);
      e = '0;
      e.saved = 1;
      one.push_back(e);
      map.push_back(13);
      e = '0;
      e.restored = 1;
      one.push_back(e);
      map.push_back(14);
      e = '0;
      e.hit_in = 1;
      one.push_back(e);
      map.push_back(15);
      e = '0;
      e.hit_out = 1;
      one.push_back(e);
      map.push_back(16);
      e = '0;
      e.hit_packet = 1;
      one.push_back(e);
      map.push_back(17);
      e = '0;
      e.hit_drop_in = 1;
      one.push_back(e);
      map.push_back(18);
      e = '0;
      e.hit_drop_out = 1;
      one.push_back(e);
      map.push_back(18);
      for (int cause = 0; cause < 6; cause++) begin
        if (cause == 4) continue;
        e = '0;
        e.hit_close = 1;
        e.hit_close_cause = 3'(cause);
        one.push_back(e);
        map.push_back(19 + cause);
      end
      e = '0;
      e.hit_out_stall = 1;
      one.push_back(e);
      map.push_back(25);
      e = '0;
      e.ray_in1 = 1;
      one.push_back(e);
      map.push_back(26);
      e = '0;
      e.in1_stall = 1;
      one.push_back(e);
      map.push_back(27);
      foreach (one[i]) begin
        pulse(one[i]);
        expect_cnt[map[i]]++;
        // Each counter moves alone
        if (round == 0) begin
          for (int n = 0; n < N_COUNTERS; n++) apb_read(counter_addr(n), expect_cnt[n]);
        end
      end
    end

    // Causes with no counter, and a cause with no close, count nothing
    for (int cause = 5; cause < 8; cause++) begin
      e = '0;
      e.close = 1;
      e.close_cause = 3'(cause);
      pulse(e);
    end
    e = '0;
    e.close_cause = 3'd2;
    e.hit_close_cause = 3'd1;
    pulse(e);
    for (int n = 0; n < N_COUNTERS; n++) apb_read(counter_addr(n), expect_cnt[n]);

    // Both drops in one cycle add two, on either path
    e = '0;
    e.drop_in = 1;
    e.drop_out = 1;
    e.hit_drop_in = 1;
    e.hit_drop_out = 1;
    pulse(e);
    expect_cnt[4] += 2;
    expect_cnt[18] += 2;
    repeat (5) pulse(all_events());
    for (int n = 0; n < N_COUNTERS; n++) begin
      if (n == 4 || n == 18) expect_cnt[n] += 10;
      else if ((n >= 6 && n <= 9) || (n >= 19 && n <= 23)) expect_cnt[n] += 0;
      else expect_cnt[n] += 5;
    end
    for (int n = 0; n < N_COUNTERS; n++) apb_read(counter_addr(n), expect_cnt[n]);

    // CTRL writes of zero and with no strobe clear nothing
    apb_write(REG_CTRL, 32'hFFFF_FFFE);
    apb_write(REG_CTRL, 32'h0000_0001, 4'b0000);
    apb_read(REG_CNT_RAYS_IN, expect_cnt[0]);
    apb_read(REG_CNT_RAYS_DROPPED, expect_cnt[4]);
    apb_read(REG_CNT_HITS_DROPPED, expect_cnt[18]);

    // Events around a clear
    test_clear_timing();
  endtask

  // Every event input high, closes by STANDING and TIMEOUT
  function automatic events_t all_events();
    events_t e = '0;
    e.ray_in = 1;
    e.ray_out = 1;
    e.packet = 1;
    e.full_packet = 1;
    e.drop_in = 1;
    e.drop_out = 1;
    e.nan = 1;
    e.close = 1;
    e.close_cause = 3'd4;
    e.in_stall = 1;
    e.out_stall = 1;
    e.saved = 1;
    e.restored = 1;
    e.hit_in = 1;
    e.hit_out = 1;
    e.hit_packet = 1;
    e.hit_drop_in = 1;
    e.hit_drop_out = 1;
    e.hit_close = 1;
    e.hit_close_cause = 3'd5;
    e.hit_out_stall = 1;
    e.ray_in1 = 1;
    e.in1_stall = 1;
    e.wrong_port = 1;
    return e;
  endfunction

  // A CTRL write with events driven in the cycles before, at and after its decode cycle
  task automatic clear_with_events(input events_t early, input events_t at_decode,
                                   input events_t after1, input events_t after2);
    @(negedge clk);
    ev = early;
    fork
      apb_write(REG_CTRL, 32'h0000_0001);
      begin
        // The decode cycle starts at the edge that ends the setup cycle
        @(posedge clk iff (psel === 1'b1 && penable === 1'b0));
        #1 ev = at_decode;
        @(posedge clk);
        #1 ev = after1;
        @(posedge clk);
        #1 ev = after2;
        @(posedge clk);
        #1 ev = '0;
      end
    join
  endtask

  // The counters count exactly the events of the cycles after the decode cycle. Output and save
  // events reach the register file one cycle after they happen, so their input in the cycle after
  // decode stands for an event of the decode cycle and is lost, and their input two cycles after
  // counts. Every other event input counts from the cycle after decode.
  task automatic test_clear_timing();
    events_t e;
    bit late[N_COUNTERS];
    int now_count;
    int late_count;
    e = all_events();
    for (int n = 0; n < N_COUNTERS; n++) late[n] = (n == 1 || n == 2 || n == 3 || n == 12 || n == 13);

    // Only the cycle after decode carries events
    clear_with_events('0, '0, e, '0);
    for (int n = 0; n < N_COUNTERS; n++) begin
      now_count = (n == 4 || n == 18) ? 2 : ((n >= 6 && n <= 9) || (n >= 19 && n <= 23)) ? 0 : 1;
      apb_read(counter_addr(n), late[n] ? 32'd0 : 32'(now_count));
    end

    // Only the second cycle after decode
    clear_with_events('0, '0, '0, e);
    for (int n = 0; n < N_COUNTERS; n++) begin
      now_count = (n == 4 || n == 18) ? 2 : ((n >= 6 && n <= 9) || (n >= 19 && n <= 23)) ? 0 : 1;
      apb_read(counter_addr(n), 32'(now_count));
    end

    // The cycle before and the decode cycle are lost on every counter
    clear_with_events(e, e, '0, '0);
    for (int n = 0; n < N_COUNTERS; n++) apb_read(counter_addr(n), 32'd0);

    // Every cycle: one event from each of the two cycles after decode
    clear_with_events(e, e, e, e);
    for (int n = 0; n < N_COUNTERS; n++) begin
      now_count = (n == 4 || n == 18) ? 4 : ((n >= 6 && n <= 9) || (n >= 19 && n <= 23)) ? 0 : 2;
      late_count = now_count / 2;
      apb_read(counter_addr(n), late[n] ? 32'(late_count) : 32'(now_count));
    end

    // A read decoded with an event input: an output or save event arriving then happened in the
    // cycle before and is read, any other event is not yet. The clear before each read leaves one
    // event of each kind, two drops on each drop counter.
    for (int n = 0; n < N_COUNTERS; n++) begin
      logic [31:0] base;
      base = (n == 4 || n == 18) ? 2 : ((n >= 6 && n <= 9) || (n >= 19 && n <= 23)) ? 0 : 1;
      clear_with_events('0, '0, '0, e);
      access_events = e;
      apb_read(counter_addr(n), late[n] ? base + 1 : base);
    end
    apb_write(REG_CTRL, 32'h0000_0001);
  endtask

  task automatic test_irq();
    events_t e;

    // Every status bit from its event, after clearing what earlier tests set
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    apb_read(REG_IRQ_STATUS, 32'h0);
    e = '0;
    e.abort_done = 4'b0101;
    pulse(e);
    apb_read(REG_IRQ_STATUS, 32'h0005);
    e = '0;
    e.abort_done = 4'b1010;
    e.save_done = 4'b1001;
    pulse(e);
    apb_read(REG_IRQ_STATUS, 32'h009F);
    e = '0;
    e.save_done = 4'b0110;
    e.restore_done = 1;
    pulse(e);
    e = '0;
    e.save_error = 1;
    pulse(e);
    e = '0;
    e.restore_error = 1;
    pulse(e);
    e = '0;
    e.cmd_error = 1;
    pulse(e);
    apb_read(REG_IRQ_STATUS, 32'h0FFF);

    // Hit path events set no bit
    e = '0;
    e.hit_in = 1;
    e.hit_out = 1;
    e.hit_packet = 1;
    e.hit_drop_in = 1;
    e.hit_drop_out = 1;
    e.hit_close = 1;
    e.hit_out_stall = 1;
    pulse(e);
    apb_read(REG_IRQ_STATUS, 32'h0FFF);

    // A drop at dispatch sets RAY_DROPPED as a discard at the input does
    e = '0;
    e.drop_out = 1;
    pulse(e);
    apb_read(REG_IRQ_STATUS, 32'h1FFF);
    apb_write(REG_IRQ_STATUS, 32'h0000_1000);
    apb_read(REG_IRQ_STATUS, 32'h0FFF);
    e = '0;
    e.drop_in = 1;
    pulse(e);
    apb_read(REG_IRQ_STATUS, 32'h1FFF);
    e = '0;
    e.nan = 1;
    pulse(e);
    apb_read(REG_IRQ_STATUS, 32'h3FFF);
    e = '0;
    e.stray_b = 1;
    pulse(e);
    apb_read(REG_IRQ_STATUS, 32'h7FFF);
    e = '0;
    e.stray_r = 1;
    pulse(e);
    apb_read(REG_IRQ_STATUS, 32'hFFFF);
    check(irq == 1'b0, "no irq while every bit is disabled");

    // W1C with strobes, and writing 0 clears nothing
    apb_write(REG_IRQ_STATUS, 32'h0000_0000);
    apb_read(REG_IRQ_STATUS, 32'hFFFF);
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0001);
    apb_read(REG_IRQ_STATUS, 32'hFF00);
    apb_write(REG_IRQ_STATUS, 32'h0000_0100);
    apb_read(REG_IRQ_STATUS, 32'hFE00);
    apb_write(REG_IRQ_STATUS, 32'h0000_4000);
    apb_read(REG_IRQ_STATUS, 32'hBE00);

    // A set and a clear in the same cycle leave the bit set
    e = '0;
    e.cmd_error = 1;
    e.stray_r = 1;
    access_events = e;
    apb_write(REG_IRQ_STATUS, 32'h0000_BE00);
    apb_read(REG_IRQ_STATUS, 32'h8800);
    apb_write(REG_IRQ_STATUS, 32'h0000_8000);
    apb_read(REG_IRQ_STATUS, 32'h0800);
    e = '0;
    e.abort_done = 4'b0001;
    access_events = e;
    apb_write(REG_IRQ_STATUS, 32'h0000_0800);
    apb_read(REG_IRQ_STATUS, 32'h0001);
    apb_write(REG_IRQ_STATUS, 32'h0000_0001);
    apb_read(REG_IRQ_STATUS, 32'h0000);

    // o_irq timing: high in the cycle after status & enable turns nonzero
    apb_write(REG_IRQ_ENABLE, 32'h0000_2000);
    e = '0;
    e.nan = 1;
    @(negedge clk);
    ev = e;
    @(posedge clk);
    #1;
    check(irq == 1'b0, "o_irq low in the cycle the status bit sets");
    @(negedge clk);
    ev = '0;
    @(posedge clk);
    #1;
    check(irq == 1'b1, "o_irq high one cycle after the status bit");

    // Low in the cycle after the enable drops. The write lands at the end of the first access
    // cycle, so the PREADY cycle is the one in which the enable has dropped.
    apb_write(REG_IRQ_ENABLE, 32'h0000_0000);
    check(last_irq == 1'b1, "o_irq still high in the cycle the enable drops");
    #1;
    check(irq == 1'b0, "o_irq low one cycle after the enable drops");
    apb_write(REG_IRQ_ENABLE, 32'h0000_FFFF);
    check(last_irq == 1'b0, "o_irq low in the cycle the enable rises");
    #1;
    check(irq == 1'b1, "o_irq high one cycle after the enable rises");

    // Low in the cycle after the clear takes the status to zero
    apb_write(REG_IRQ_STATUS, 32'h0000_2000);
    check(last_irq == 1'b1, "o_irq still high in the cycle the status clears");
    #1;
    check(irq == 1'b0, "o_irq low one cycle after the status clears");
    apb_write(REG_IRQ_ENABLE, 32'h0000_0000);
  endtask

  // WRONG_PORT in IRQ_STATUS bit 16, in byte lane 2 of IRQ_STATUS and IRQ_ENABLE
  task automatic test_wrong_port();
    events_t e;
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    apb_write(REG_CTRL, 32'h1);
    e = '0;
    e.wrong_port = 1;
    pulse(e);
    apb_read(REG_IRQ_STATUS, 32'h0001_0000);

    // The ingest raises the drop event beside it, so the bit alone counts nothing
    for (int n = 0; n < N_COUNTERS; n++) apb_read(counter_addr(n), 32'd0);
    check(irq == 1'b0, "no irq from a disabled WRONG_PORT");

    // W1C only through lane 2
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1011);
    apb_read(REG_IRQ_STATUS, 32'h0001_0000);
    apb_write(REG_IRQ_STATUS, 32'hFFFE_FFFF, 4'b0100);
    apb_read(REG_IRQ_STATUS, 32'h0001_0000);
    apb_write(REG_IRQ_STATUS, 32'h0001_0000, 4'b0100);
    apb_read(REG_IRQ_STATUS, 32'h0000_0000);

    // Enable, with the same lane
    apb_write(REG_IRQ_ENABLE, 32'h0001_0000);
    apb_read(REG_IRQ_ENABLE, 32'h0001_0000);
    apb_write(REG_IRQ_ENABLE, 32'h0000_0000, 4'b1011);
    apb_read(REG_IRQ_ENABLE, 32'h0001_0000);
    apb_write(REG_IRQ_ENABLE, 32'h0000_FFFF, 4'b0011);
    apb_read(REG_IRQ_ENABLE, 32'h0001_FFFF);
    apb_write(REG_IRQ_ENABLE, 32'h0001_0000);
    check(irq == 1'b0, "no irq before WRONG_PORT sets");

    // o_irq one cycle after the bit
    @(negedge clk);
    ev = e;
    @(posedge clk);
    #1;
    check(irq == 1'b0, "o_irq low in the cycle WRONG_PORT sets");
    @(negedge clk);
    ev = '0;
    @(posedge clk);
    #1;
    check(irq == 1'b1, "o_irq high one cycle after WRONG_PORT");

    // A set wins over a clear in the same cycle
    access_events = e;
    apb_write(REG_IRQ_STATUS, 32'h0001_0000);
    apb_read(REG_IRQ_STATUS, 32'h0001_0000);
    apb_write(REG_IRQ_STATUS, 32'h0001_0000);
    check(last_irq == 1'b1, "o_irq still high in the cycle WRONG_PORT clears");
    #1;
    check(irq == 1'b0, "o_irq low one cycle after WRONG_PORT clears");

    // A wrong-input discard as the ingest reports it
    e.drop_in = 1;
    pulse(e);
    apb_read(REG_IRQ_STATUS, 32'h0001_1000);
    apb_read(12'h210, 32'd1);
    check(irq == 1'b1, "o_irq from WRONG_PORT beside RAY_DROPPED");
    apb_write(REG_IRQ_ENABLE, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    apb_write(REG_CTRL, 32'h1);
  endtask

  // CNT_RAYS_IN1 and CNT_IN1_STALL beside their input-0 counterparts. An admission from
  // input 1 raises both admission events.
  task automatic test_second_input_counters();
    events_t e;
    apb_write(REG_CTRL, 32'h1);
    e = '0;
    e.ray_in = 1;
    e.ray_in1 = 1;
    repeat (3) pulse(e);
    e = '0;
    e.ray_in = 1;
    e.in1_stall = 1;
    repeat (2) pulse(e);
    e = '0;
    e.in_stall = 1;
    pulse(e);
    apb_read(12'h200, 32'd5);
    apb_read(12'h26C, 32'd3);
    apb_read(12'h22C, 32'd1);
    apb_read(12'h270, 32'd2);

    // Every cycle of a long run counts, up to a read decoded with an event
    e = '0;
    e.ray_in1 = 1;
    e.in1_stall = 1;
    @(negedge clk);
    ev = e;
    repeat (40) @(negedge clk);
    ev = '0;
    apb_read(12'h26C, 32'd43);
    apb_read(12'h270, 32'd42);
    access_events = e;
    apb_read(12'h26C, 32'd43);
    apb_read(12'h26C, 32'd44);

    // Both refuse writes and clear with the others
    apb_write(12'h26C, 32'h0, 4'hF, 1'b1);
    apb_write(12'h270, 32'hFFFF_FFFF, 4'hF, 1'b1);
    apb_write(12'h270, 32'h0, 4'b0000, 1'b1);
    apb_read(12'h270, 32'd43);
    apb_write(REG_CTRL, 32'h1);
    apb_read(12'h26C, 32'd0);
    apb_read(12'h270, 32'd0);
    apb_read(12'h200, 32'd0);
  endtask

  // Status of context c for a PORT write, set ahead of it
  task automatic set_port_status(input int c, input ctx_state_e state,
                                 input logic [COUNT_W-1:0] slots,
                                 input logic [HIT_COUNT_W-1:0] hits);
    ctx_state[c] <= state;
    occupancy[c] <= slots;
    hits_held[c] <= hits;
    @(posedge clk);
  endtask

  function automatic logic [11:0] cfg_addr(input int c);
    return CTX_BLOCK[c] + REG_CTX_CFG;
  endfunction

  // CTX_CFG as read: BYPASS, PORT and the live STATE
  function automatic logic [31:0] cfg_word(input int c, input bit bypass_bit, input bit port);
    return (32'(ctx_state[c]) << 4) | (32'(port) << 1) | 32'(bypass_bit);
  endfunction

  // A CTX_CFG write with context c's state, occupancy and held hits set for its setup cycle,
  // changed in its decode cycle and again in its PREADY cycle. o_ctx_port must hold through the
  // decode cycle and show an accepted PORT from the PREADY cycle on.
  task automatic port_write_around_decode(
      input int c, input logic [31:0] data, input ctx_state_e setup_state,
      input logic [COUNT_W-1:0] setup_slots, input logic [HIT_COUNT_W-1:0] setup_hits,
      input ctx_state_e decode_state, input logic [COUNT_W-1:0] decode_slots,
      input logic [HIT_COUNT_W-1:0] decode_hits, input bit expect_error);
    logic [N_CTX-1:0] port_before;
    logic [N_CTX-1:0] port_after;
    set_port_status(c, setup_state, setup_slots, setup_hits);
    port_before = ctx_port;
    port_after = port_before;
    if (!expect_error) port_after[c] = data[1];
    fork
      apb_write(cfg_addr(c), data, 4'hF, expect_error);
      begin
        @(posedge clk iff (psel === 1'b1 && penable === 1'b0));
        #1;
        ctx_state[c] = decode_state;
        occupancy[c] = decode_slots;
        hits_held[c] = decode_hits;
        check(ctx_port == port_before, $sformatf(
              "context %0d: o_ctx_port unchanged in the decode cycle", c));
        @(posedge clk);
        #1;
        ctx_state[c] = setup_state;
        occupancy[c] = setup_slots;
        hits_held[c] = setup_hits;
        check(ctx_port == port_after, $sformatf(
              "context %0d: o_ctx_port %b in the PREADY cycle, expected %b", c, ctx_port,
              port_after));
      end
    join
    drive_status_defaults();
    @(posedge clk);
  endtask

  // CTX_CFG.PORT: taken while the context is DISABLED and holds no slot and no hit, refused
  // with nothing changed otherwise, unless the merged PORT stays as it is
  task automatic test_ctx_port();
    ctx_state_e busy[3] = '{CTX_ACTIVE, CTX_ABORTING, CTX_SAVING};
    drive_status_defaults();
    @(posedge clk);

    // Each context on its own, while idle
    for (int c = 0; c < N_CTX; c++) begin
      apb_write(cfg_addr(c), 32'h2);
      apb_read(cfg_addr(c), 32'h2);
      check(ctx_port == 4'(1 << c) && bypass == 0, $sformatf(
            "o_ctx_port %b after context %0d's write", ctx_port, c));
      apb_write(cfg_addr(c), 32'h3);
      apb_read(cfg_addr(c), 32'h3);
      apb_write(cfg_addr(c), 32'hFFFF_FFFC);
      apb_read(cfg_addr(c), 32'h0);
      check(ctx_port == 0 && bypass == 0, $sformatf("context %0d back to input 0", c));
    end

    // Every blocking condition alone, in both directions
    for (int c = 0; c < N_CTX; c++) begin
      for (int port = 0; port < 2; port++) begin
        drive_status_defaults();
        @(posedge clk);
        apb_write(cfg_addr(c), 32'(port << 1));
        for (int v = 0; v < 5; v++) begin
          logic [N_CTX-1:0] kept_port;
          logic [N_CTX-1:0] kept_bypass;
          string what;
          if (v < 3) begin
            set_port_status(c, busy[v], 12'd0, 8'd0);
            what = busy[v].name();
          end else if (v == 3) begin
            set_port_status(c, CTX_DISABLED, 12'($urandom_range(1, 2048)), 8'd0);
            what = "DISABLED with slots";
          end else begin
            set_port_status(c, CTX_DISABLED, 12'd0, 8'($urandom_range(1, 224)));
            what = "DISABLED with hits";
          end
          kept_port = ctx_port;
          kept_bypass = bypass;

          // A new PORT, with or without a new BYPASS, changes nothing
          apb_write(cfg_addr(c), 32'((1 - port) << 1), 4'hF, 1'b1);
          apb_write(cfg_addr(c), 32'((1 - port) << 1) | 32'h1, 4'hF, 1'b1);
          apb_write(cfg_addr(c), 32'((1 - port) << 1) | 32'h1, 4'b0001, 1'b1);
          apb_write(cfg_addr(c), 32'hFFFF_FFFF ^ 32'(port << 1), 4'b1111, 1'b1);
          apb_read(cfg_addr(c), cfg_word(c, 1'b0, 1'(port)));
          check(ctx_port == kept_port && bypass == kept_bypass, $sformatf(
                "context %0d %s: outputs after refused PORT writes", c, what));

          // Kept PORT: BYPASS moves as before
          apb_write(cfg_addr(c), 32'(port << 1) | 32'h1);
          apb_read(cfg_addr(c), cfg_word(c, 1'b1, 1'(port)));
          check(bypass[c] == 1'b1 && ctx_port == kept_port, $sformatf(
                "context %0d %s: BYPASS set with PORT kept", c, what));

          // Without lane 0 the bus PORT is not merged
          apb_write(cfg_addr(c), 32'((1 - port) << 1), 4'b1110);
          apb_write(cfg_addr(c), 32'((1 - port) << 1), 4'b0000);
          apb_read(cfg_addr(c), cfg_word(c, 1'b1, 1'(port)));
          apb_write(cfg_addr(c), 32'(port << 1), 4'b0001);
          apb_read(cfg_addr(c), cfg_word(c, 1'b0, 1'(port)));
          check(ctx_port == kept_port && bypass == kept_bypass, $sformatf(
                "context %0d %s: outputs after writes that keep PORT", c, what));
        end

        // Every other context busy, with slots and hits, does not matter
        for (int other = 0; other < N_CTX; other++) begin
          ctx_state[other] <= (other == c) ? CTX_DISABLED : busy[other%3];
          occupancy[other] <= (other == c) ? 12'd0 : 12'(20 + other);
          hits_held[other] <= (other == c) ? 8'd0 : 8'(3 + other);
        end
        @(posedge clk);
        apb_write(cfg_addr(c), 32'((1 - port) << 1) | 32'h1);
        apb_read(cfg_addr(c), cfg_word(c, 1'b1, 1'(1 - port)));
        check(ctx_port[c] == 1'(1 - port) && bypass[c] == 1'b1, $sformatf(
              "context %0d: PORT taken beside busy contexts", c));
        apb_write(cfg_addr(c), 32'h0);
        check(ctx_port == 0 && bypass == 0, "every context back to input 0");
      end
    end

    // The decode cycle decides
    port_write_around_decode(2, 32'h2, CTX_ACTIVE, 12'd5, 8'd7, CTX_DISABLED, 12'd0, 8'd0, 1'b0);
    port_write_around_decode(2, 32'h0, CTX_DISABLED, 12'd0, 8'd0, CTX_ACTIVE, 12'd0, 8'd0, 1'b1);
    port_write_around_decode(2, 32'h0, CTX_DISABLED, 12'd0, 8'd0, CTX_DISABLED, 12'd1, 8'd0,
                             1'b1);
    port_write_around_decode(2, 32'h0, CTX_DISABLED, 12'd0, 8'd0, CTX_DISABLED, 12'd0, 8'd1,
                             1'b1);
    port_write_around_decode(2, 32'h0, CTX_DISABLED, 12'd0, 8'd9, CTX_DISABLED, 12'd0, 8'd0,
                             1'b0);
    port_write_around_decode(2, 32'h3, CTX_SAVING, 12'd0, 8'd0, CTX_ABORTING, 12'd0, 8'd0, 1'b1);
    apb_read(cfg_addr(2), 32'h0);
    check(ctx_port == 0 && bypass == 0, "PORT and BYPASS after the decode-cycle writes");
  endtask

  task automatic test_commands();
    cmd_e expect_cmd[7] = '{
        CMD_ENABLE,
        CMD_ENABLE,
        CMD_DISABLE,
        CMD_FLUSH,
        CMD_ABORT,
        CMD_SAVE,
        CMD_RESTORE
    };
    int pulses_before;
    int flushes_before;
    for (int opcode = 0; opcode < 16; opcode++) begin
      for (int c = 0; c < N_CTX; c++) begin
        bit legal = (opcode >= 1 && opcode <= 6);
        bit flush = (opcode == 7);
        pulses_before = cmd_pulses;
        flushes_before = hit_flush_pulses;
        apb_write(REG_CMD, 32'hFFFF_F0F0 | 32'(opcode) | 32'(c << 8), 4'hF, !legal && !flush);
        // The pulse came with PREADY, in the last cycle of the access
        #1;
        check(cmd_pulses == pulses_before + (legal ? 1 : 0), $sformatf(
              "one command per write of opcode %0d", opcode));
        check(hit_flush_pulses == flushes_before + (flush ? 1 : 0), $sformatf(
              "one hit flush per write of opcode %0d", opcode));
        check(hit_flush == 1'b0, "o_hit_flush lasts one cycle");
        if (legal) begin
          check(cmd_seen == expect_cmd[opcode] && cmd_ctx_seen == c, $sformatf(
                "o_cmd for opcode %0d context %0d", opcode, c));
        end
        check(cmd_valid == 1'b0, "o_cmd_valid lasts one cycle");
        @(posedge clk);
        #1;
        check(cmd_pulses == pulses_before + (legal ? 1 : 0) &&
              hit_flush_pulses == flushes_before + (flush ? 1 : 0), "no second command");
      end
    end

    // Without the context lane the context is 0, without the opcode lane the write is refused
    pulses_before = cmd_pulses;
    apb_write(REG_CMD, 32'h0000_0303, 4'b0001);
    @(posedge clk);
    #1;
    check(cmd_pulses == pulses_before + 1 && cmd_seen == CMD_FLUSH && cmd_ctx_seen == 0,
          "CMD with only the opcode lane");
    apb_write(REG_CMD, 32'h0000_0303, 4'b0010, 1'b1);
    apb_read(REG_CMD, 32'd0);
    check(cmd_pulses == pulses_before + 1, "no command from a refused CMD write");

    // Back-to-back APB transfers give back-to-back commands a cycle apart
    pulses_before = cmd_pulses;
    apb_write(REG_CMD, 32'h0000_0101);
    apb_write(REG_CMD, 32'h0000_0202);
    @(posedge clk);
    #1;
    check(cmd_pulses == pulses_before + 2 && cmd_seen == CMD_DISABLE && cmd_ctx_seen == 2,
          "two commands in a row");
    check(cmd_off_ready == 0, $sformatf("%0d command pulses outside the PREADY cycle of a CMD write",
                                        cmd_off_ready));

    // HIT_FLUSH back to back with other commands, each in its own cycle
    pulses_before = cmd_pulses;
    flushes_before = hit_flush_pulses;
    apb_write(REG_CMD, 32'h0000_0307);
    apb_write(REG_CMD, 32'h0000_0103);
    apb_write(REG_CMD, 32'h0000_0007, 4'b0001);
    @(posedge clk);
    #1;
    check(cmd_pulses == pulses_before + 1 && cmd_seen == CMD_FLUSH &&
          hit_flush_pulses == flushes_before + 2, "HIT_FLUSH between other commands");
    check(flush_off_ready == 0, $sformatf("%0d hit flush pulses outside the PREADY cycle",
                                          flush_off_ready));
  endtask

  // A command's effect on STATUS and CMD_ERROR shows in the very next access
  task automatic test_command_readback();
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    ctx_stub_on = 1;
    apb_write(REG_CMD, 32'h0000_0201);
    apb_read(REG_STATUS, 32'(CTX_ACTIVE) << 4);
    apb_write(REG_CMD, 32'h0000_0105);
    apb_read(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_ERROR);
    apb_write(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_ERROR);
    apb_write(REG_CMD, 32'h0000_0202);
    apb_read(CTX_BLOCK[2] + REG_CTX_CFG, 32'h0);
    apb_read(REG_IRQ_STATUS, 32'h0);
    ctx_stub_on = 0;
    drive_status_defaults();
    @(posedge clk);
  endtask

  // The slave samples a read in the first access cycle, so a change in the second is not seen
  task automatic test_wait_state();
    free_count <= 12'd100;
    @(posedge clk);
    fork
      apb_read(REG_FREE_COUNT, 32'd100);
      begin
        @(posedge clk iff (psel && penable));
        free_count <= 12'd200;
      end
    join
    apb_read(REG_FREE_COUNT, 32'd200);
    drive_status_defaults();
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Treelet table and the grid of treelet-mode contexts
  // ---------------------------------------------------------------------------------------------
  function automatic logic [11:0] tree_addr(input int entry, input bit high);
    return 12'(12'h300 + 8 * entry + (high ? 4 : 0));
  endfunction

  function automatic logic [31:0] lo_word(input logic [1:0] owner, input int x, input int y,
                                          input int z);
    return {owner, 10'(z), 10'(y), 10'(x)};
  endfunction

  function automatic logic [31:0] hi_word(input bit enable, input int x, input int y,
                                          input int z);
    return {enable, 1'b0, 10'(z), 10'(y), 10'(x)};
  endfunction

  // Cells that tell the entries apart
  function automatic logic [31:0] lo_of(input int entry, input logic [1:0] owner);
    return lo_word(owner, 10 * entry + 1, 10 * entry + 2, 10 * entry + 3);
  endfunction

  function automatic logic [31:0] hi_of(input int entry, input bit enable);
    return hi_word(enable, 500 + 10 * entry + 1, 500 + 10 * entry + 2, 500 + 10 * entry + 3);
  endfunction

  task automatic apb_peek(input logic [11:0] addr, output logic [31:0] value);
    apb_request(1'b0, addr, 32'd0, 4'd0, 1'b0, 1'b0, 32'd0);
    value = last_rdata;
  endtask

  task automatic check_table_reset();
    for (int i = 0; i < N_TREELETS; i++) begin
      apb_read(tree_addr(i, 0), 32'h3FFF_FFFF);
      apb_read(tree_addr(i, 1), 32'h0000_0000);
      check(treelets[i].enable === 1'b0 && treelets[i].owner === 2'd0 &&
                treelets[i].low[0] === 10'd1023 && treelets[i].low[1] === 10'd1023 &&
                treelets[i].low[2] === 10'd1023 && treelets[i].high[0] === 10'd0 &&
                treelets[i].high[1] === 10'd0 && treelets[i].high[2] === 10'd0,
            $sformatf("o_treelets[%0d] at reset: %016h", i, treelets[i]));
    end
  endtask

  // Key modes, written while every context is DISABLED and empty
  task automatic set_modes(input logic [1:0] modes[N_CTX]);
    drive_status_defaults();
    @(posedge clk);
    for (int c = 0; c < N_CTX; c++) apb_write(key_addr(c), 32'h30 | 32'(modes[c]));
  endtask

  task automatic set_status(input ctx_state_e states[N_CTX],
                            input logic [COUNT_W-1:0] slots[N_CTX]);
    for (int c = 0; c < N_CTX; c++) begin
      ctx_state[c] <= states[c];
      occupancy[c] <= slots[c];
    end
    @(posedge clk);
  endtask

  task automatic set_context(input int c, input ctx_state_e state, input logic [COUNT_W-1:0] slots);
    ctx_state[c] <= state;
    occupancy[c] <= slots;
    @(posedge clk);
  endtask

  // Both words of an entry, written while no context is locked
  task automatic tree_load(input int entry, input logic [31:0] lo, input logic [31:0] hi);
    apb_write(tree_addr(entry, 0), lo);
    apb_write(tree_addr(entry, 1), hi);
    apb_read(tree_addr(entry, 0), lo);
    apb_read(tree_addr(entry, 1), hi);
  endtask

  task automatic tree_accepted(input int entry, input bit high, input logic [31:0] data,
                               input logic [3:0] strobe, input logic [31:0] expect_lo,
                               input logic [31:0] expect_hi, input string what);
    apb_write(tree_addr(entry, high), data, strobe);
    apb_read(tree_addr(entry, 0), expect_lo);
    apb_read(tree_addr(entry, 1), expect_hi);
    check(entry_matches(treelets[entry], expect_lo, expect_hi), $sformatf(
          "%s: o_treelets[%0d] %016h after the write", what, entry, treelets[entry]));
  endtask

  // A refused write leaves both words of the entry and the whole of o_treelets as they were
  task automatic tree_refused(input int entry, input bit high, input logic [31:0] data,
                              input logic [3:0] strobe, input string what);
    treelet_entry_t kept[N_TREELETS];
    logic [31:0] lo;
    logic [31:0] hi;
    apb_peek(tree_addr(entry, 0), lo);
    apb_peek(tree_addr(entry, 1), hi);
    kept = treelets;
    apb_write(tree_addr(entry, high), data, strobe, 1'b1);
    apb_read(tree_addr(entry, 0), lo);
    apb_read(tree_addr(entry, 1), hi);
    for (int i = 0; i < N_TREELETS; i++) begin
      check(treelets[i] === kept[i], $sformatf("%s: o_treelets[%0d] %016h, was %016h", what, i,
                                               treelets[i], kept[i]));
    end
  endtask

  task automatic test_tree_strobes();
    logic [31:0] lo;
    logic [31:0] hi;
    drive_status_defaults();
    @(posedge clk);

    // Every lane of both words on its own
    lo = lo_word(2'd1, 1023, 0, 512);
    tree_accepted(10, 0, lo, 4'hF, lo, 32'h0, "full TREE_LO write");
    tree_accepted(10, 0, 32'h1234_5678, 4'b0001, {lo[31:8], 8'h78}, 32'h0, "TREE_LO lane 0");
    lo = {lo[31:8], 8'h78};
    tree_accepted(10, 0, 32'h1234_5678, 4'b0010, {lo[31:16], 8'h56, lo[7:0]}, 32'h0,
                  "TREE_LO lane 1");
    lo = {lo[31:16], 8'h56, lo[7:0]};
    tree_accepted(10, 0, 32'h1234_5678, 4'b0100, {lo[31:24], 8'h34, lo[15:0]}, 32'h0,
                  "TREE_LO lane 2");
    lo = {lo[31:24], 8'h34, lo[15:0]};
    tree_accepted(10, 0, 32'hC234_5678, 4'b1000, {8'hC2, lo[23:0]}, 32'h0, "TREE_LO lane 3");
    lo = {8'hC2, lo[23:0]};
    tree_accepted(10, 0, 32'h0000_0000, 4'b0000, lo, 32'h0, "TREE_LO with no strobe");

    // Bit 30 of TREE_HI reads 0
    tree_accepted(10, 1, 32'hFFFF_FFFF, 4'hF, lo, 32'hBFFF_FFFF, "TREE_HI all ones");
    tree_accepted(10, 1, 32'h4000_0000, 4'b1000, lo, 32'h00FF_FFFF, "TREE_HI bit 30 alone");
    tree_accepted(10, 1, 32'h8765_4321, 4'b0110, lo, 32'h0065_43FF, "TREE_HI lanes 1 and 2");
    tree_accepted(10, 1, 32'hC0A9_8700, 4'b1001, lo, 32'h8065_4300, "TREE_HI lanes 0 and 3");
    tree_accepted(10, 1, 32'h7FFF_FFFF, 4'b1000, lo, 32'h3F65_4300, "TREE_HI ENABLE cleared");

    // Back to the reset values
    tree_accepted(10, 0, 32'h3FFF_FFFF, 4'hF, 32'h3FFF_FFFF, 32'h3F65_4300, "TREE_LO reset value");
    tree_accepted(10, 1, 32'h0, 4'hF, 32'h3FFF_FFFF, 32'h0, "TREE_HI reset value");
  endtask

  // The write rule of the treelet table. Context 0 runs in origin mode, 1 and 2 are in
  // treelet mode and 3 runs in direction mode.
  task automatic test_tree_writes();
    ctx_state_e lock_states[8] = '{
        CTX_ACTIVE,
        CTX_ACTIVE,
        CTX_ABORTING,
        CTX_ABORTING,
        CTX_SAVING,
        CTX_SAVING,
        CTX_DISABLED,
        CTX_DISABLED
    };
    logic [COUNT_W-1:0] lock_slots[8] = '{0, 12, 0, 30, 0, 2048, 1, 2048};
    logic [31:0] lo;
    logic [31:0] hi;

    set_modes('{2'd0, 2'd2, 2'd2, 2'd1});

    // Entries 0 to 8, loaded while nothing is locked
    tree_load(0, lo_of(0, 0), hi_of(0, 1));
    tree_load(1, lo_of(1, 0), hi_of(1, 0));
    tree_load(2, lo_of(2, 0), hi_of(2, 1));
    tree_load(3, lo_of(3, 1), hi_of(3, 0));
    tree_load(4, lo_of(4, 1), hi_of(4, 1));
    tree_load(5, lo_of(5, 3), hi_of(5, 1));
    tree_load(6, lo_of(6, 1), hi_of(6, 0));
    tree_load(7, lo_of(7, 2), hi_of(7, 1));
    tree_load(8, lo_of(8, 2), hi_of(8, 0));

    // Every context runs but context 2, which is DISABLED and empty
    set_status('{CTX_ACTIVE, CTX_ACTIVE, CTX_DISABLED, CTX_ACTIVE},
               '{12'd40, 12'd12, 12'd0, 12'd9});

    // The examples of the specification
    tree_refused(0, 0, lo_of(0, 1), 4'hF, "enabled owner 0 to locked owner 1");
    tree_accepted(1, 0, lo_of(1, 1), 4'hF, lo_of(1, 1), hi_of(1, 0),
                  "disabled owner 0 to locked owner 1");
    tree_refused(1, 1, hi_of(1, 1), 4'hF, "ENABLE set for locked owner 1");
    hi = hi_word(1, 1000, 1001, 1002);
    tree_accepted(2, 1, hi, 4'hF, lo_of(2, 0), hi, "new high cells for origin-mode owner 0");
    tree_accepted(3, 0, lo_of(3, 0), 4'hF, lo_of(3, 0), hi_of(3, 0),
                  "disabled owner 1 to owner 0");
    tree_accepted(3, 1, hi_of(3, 1), 4'hF, lo_of(3, 0), hi_of(3, 1), "ENABLE set for owner 0");
    tree_refused(4, 1, hi_of(4, 0), 4'hF, "ENABLE cleared for locked owner 1");

    // Handed over from running origin-mode and direction-mode contexts
    tree_accepted(0, 0, lo_of(0, 2), 4'hF, lo_of(0, 2), hi_of(0, 1),
                  "enabled entry of running origin-mode context 0 to free context 2");
    tree_accepted(5, 0, lo_of(5, 0), 4'hF, lo_of(5, 0), hi_of(5, 1),
                  "enabled entry of running direction-mode context 3 to context 0");

    // Disabled entries of the running treelet-mode context 1 are free
    lo = lo_word(2'd1, 60, 61, 62);
    tree_accepted(6, 0, lo, 4'hF, lo, hi_of(6, 0), "new low cells of a disabled entry of owner 1");
    hi = hi_word(0, 70, 71, 72);
    tree_accepted(6, 1, hi, 4'hF, lo, hi, "new high cells of a disabled entry of owner 1");
    tree_accepted(6, 0, lo_of(6, 2), 4'hF, lo_of(6, 2), hi, "disabled entry of owner 1 to owner 2");
    tree_accepted(6, 1, hi_of(6, 1), 4'hF, lo_of(6, 2), hi_of(6, 1), "ENABLE set for free owner 2");

    // Enabled entries of context 1 are refused before the write, whatever it writes
    tree_refused(4, 0, lo_word(2'd1, 0, 0, 0), 4'hF, "new low cells of locked owner 1");
    tree_refused(4, 0, lo_of(4, 0), 4'hF, "locked owner 1 to origin-mode owner 0");
    tree_refused(4, 0, lo_of(4, 2), 4'hF, "locked owner 1 to free owner 2");
    tree_refused(4, 0, lo_of(4, 1), 4'hF, "same value for locked owner 1");
    tree_refused(4, 1, hi_word(1, 0, 0, 0), 4'hF, "new high cells of locked owner 1");
    tree_refused(4, 0, 32'h0, 4'b0000, "TREE_LO with no strobe for locked owner 1");
    tree_refused(4, 1, 32'h0, 4'b0000, "TREE_HI with no strobe for locked owner 1");

    // and after it
    tree_accepted(8, 0, lo_of(8, 1), 4'hF, lo_of(8, 1), hi_of(8, 0),
                  "disabled entry of owner 2 to owner 1");
    tree_refused(8, 1, hi_of(8, 1), 4'hF, "ENABLE set for locked owner 1");
    tree_refused(7, 0, lo_of(7, 1), 4'hF, "enabled free owner 2 to locked owner 1");

    // An owner change with one of the two contexts free is refused in both directions, for
    // every way of being locked. Occupancy alone locks a DISABLED context.
    for (int locked = 1; locked <= 2; locked++) begin
      int free = 3 - locked;
      set_context(1, CTX_DISABLED, 12'd0);
      set_context(2, CTX_DISABLED, 12'd0);
      tree_load(9, lo_of(9, 2'(locked)), hi_of(9, 1));
      tree_load(11, lo_of(11, 2'(free)), hi_of(11, 1));
      tree_load(12, lo_of(12, 2'(free)), hi_of(12, 0));
      tree_load(13, lo_of(13, 2'(locked)), hi_of(13, 0));
      foreach (lock_states[v]) begin
        set_context(locked, lock_states[v], lock_slots[v]);
        set_context(free, CTX_DISABLED, 12'd0);
        tree_refused(9, 0, lo_of(9, 2'(free)), 4'hF, $sformatf(
                     "locked owner %0d (%s, %0d slots) to free owner %0d", locked,
                     lock_states[v].name(), lock_slots[v], free));
        tree_refused(11, 0, lo_of(11, 2'(locked)), 4'hF, $sformatf(
                     "free owner %0d to locked owner %0d (%s, %0d slots)", free, locked,
                     lock_states[v].name(), lock_slots[v]));
        tree_refused(11, 0, lo_of(11, 2'(locked)), 4'b1000, $sformatf(
                     "TREE_LO lane 3 of an enabled entry to locked owner %0d (%s, %0d slots)",
                     locked, lock_states[v].name(), lock_slots[v]));
        tree_refused(13, 1, hi_of(13, 1), 4'hF, $sformatf(
                     "ENABLE set for locked owner %0d (%s, %0d slots)", locked,
                     lock_states[v].name(), lock_slots[v]));
        tree_refused(9, 1, hi_of(9, 0), 4'hF, $sformatf(
                     "ENABLE cleared for locked owner %0d (%s, %0d slots)", locked,
                     lock_states[v].name(), lock_slots[v]));
      end

      // Taken once both are free. Entry 12 is disabled, so its owner may move to a locked
      // context.
      set_context(locked, CTX_DISABLED, 12'd0);
      tree_accepted(9, 0, lo_of(9, 2'(free)), 4'hF, lo_of(9, 2'(free)), hi_of(9, 1), $sformatf(
                    "owner %0d to %0d, both free", locked, free));
      tree_accepted(11, 0, lo_of(11, 2'(locked)), 4'hF, lo_of(11, 2'(locked)), hi_of(11, 1),
                    $sformatf("owner %0d to %0d, both free", free, locked));
      set_context(locked, CTX_SAVING, 12'd5);
      tree_accepted(12, 0, lo_of(12, 2'(locked)), 4'b1000, lo_of(12, 2'(locked)), hi_of(12, 0),
                    $sformatf("disabled entry to locked owner %0d", locked));
      tree_accepted(12, 1, hi_of(12, 0) | 32'h4000_0000, 4'hF, lo_of(12, 2'(locked)),
                    hi_of(12, 0), $sformatf("disabled entry of locked owner %0d kept disabled",
                                            locked));
      set_context(locked, CTX_DISABLED, 12'd0);
    end

    // Strobes: the rule reads OWNER' and ENABLE' from the merged word. Context 1 runs, 2 is
    // free.
    set_status('{CTX_ACTIVE, CTX_ACTIVE, CTX_DISABLED, CTX_ACTIVE},
               '{12'd40, 12'd12, 12'd0, 12'd9});
    lo = lo_of(7, 2);
    tree_accepted(7, 0, 32'h7ABC_DEF0, 4'b0111, {lo[31:24], 24'hBC_DEF0}, hi_of(7, 1),
                  "TREE_LO without lane 3, OWNER 1 in the data");
    lo = {lo[31:24], 24'hBC_DEF0};
    tree_refused(7, 0, 32'h4000_0000, 4'b1000, "TREE_LO lane 3 to locked owner 1");
    tree_accepted(7, 0, 32'hBF00_0000, 4'b1000, {8'hBF, lo[23:0]}, hi_of(7, 1),
                  "TREE_LO lane 3, owner 2 kept");
    tree_refused(4, 1, 32'h0012_3456, 4'b0111, "TREE_HI without lane 3 for locked owner 1");
    tree_refused(4, 1, 32'h0000_0000, 4'b1000, "TREE_HI lane 3 clears ENABLE of locked owner 1");
    tree_refused(4, 0, 32'h0012_3456, 4'b0111, "TREE_LO without lane 3 for locked owner 1");
    hi = hi_of(6, 1);
    hi[31:24] = 8'h00;
    tree_accepted(6, 1, 32'h0000_0000, 4'b1000, lo_of(6, 2), hi,
                  "TREE_HI lane 3 clears ENABLE of owner 2");
    lo = lo_of(6, 2);
    lo[31:30] = 2'd1;
    tree_accepted(6, 0, lo_of(6, 1), 4'b1000, lo, hi, "disabled entry to locked owner 1 by lane 3");
    hi[23:0] = 24'hAB_CDEF;
    tree_accepted(6, 1, 32'hFFAB_CDEF, 4'b0111, lo, hi,
                  "TREE_HI without lane 3, ENABLE in the data");
    tree_refused(6, 1, 32'h8000_0000, 4'b1000, "TREE_HI lane 3 sets ENABLE for locked owner 1");
    hi[31:24] = 8'h3F;
    tree_accepted(6, 1, 32'h7F00_0000, 4'b1000, lo, hi,
                  "TREE_HI lane 3 with ENABLE clear and bit 30 set");

    // The states of the decode cycle decide, not those of the cycles around it
    drive_status_defaults();
    @(posedge clk);
    tree_load(14, lo_of(14, 1), hi_of(14, 1));
    write_around_decode(tree_addr(14, 1), hi_of(14, 0), 1, CTX_DISABLED, 0, CTX_ACTIVE, 0,
                        CTX_DISABLED, 0, 1'b1);
    write_around_decode(tree_addr(14, 1), hi_of(14, 0), 1, CTX_DISABLED, 0, CTX_DISABLED, 1,
                        CTX_DISABLED, 0, 1'b1);
    write_around_decode(tree_addr(14, 0), lo_of(14, 2), 1, CTX_ACTIVE, 3, CTX_DISABLED, 0,
                        CTX_ACTIVE, 3, 1'b0);
    apb_read(tree_addr(14, 0), lo_of(14, 2));
    write_around_decode(tree_addr(14, 0), lo_of(14, 1), 1, CTX_DISABLED, 0, CTX_SAVING, 0,
                        CTX_DISABLED, 0, 1'b1);
    apb_read(tree_addr(14, 0), lo_of(14, 2));

    // Back to origin mode and the reset values
    set_modes('{2'd0, 2'd0, 2'd0, 2'd0});
    for (int i = 0; i < N_TREELETS; i++) tree_load(i, 32'h3FFF_FFFF, 32'h0);
    check_table_reset();
  endtask

  // A write with context c's state and occupancy set for its setup cycle, changed in its decode
  // cycle and again in its PREADY cycle. The model follows every output through all three.
  task automatic write_around_decode(
      input logic [11:0] addr, input logic [31:0] data, input int c,
      input ctx_state_e setup_state, input logic [COUNT_W-1:0] setup_slots,
      input ctx_state_e decode_state, input logic [COUNT_W-1:0] decode_slots,
      input ctx_state_e ready_state, input logic [COUNT_W-1:0] ready_slots,
      input bit expect_error);
    ctx_state[c] <= setup_state;
    occupancy[c] <= setup_slots;
    @(posedge clk);
    fork
      apb_write(addr, data, 4'hF, expect_error);
      begin
        @(posedge clk iff (psel === 1'b1 && penable === 1'b0));
        #1;
        ctx_state[c] = decode_state;
        occupancy[c] = decode_slots;
        @(posedge clk);
        #1;
        ctx_state[c] = ready_state;
        occupancy[c] = ready_slots;
      end
    join
    drive_status_defaults();
    @(posedge clk);
  endtask

  // CTX_EXP and CTX_BASE of a treelet-mode context are written only while it is DISABLED and
  // empty. The other contexts are in treelet mode and running, which must not matter.
  task automatic test_grid_lock();
    ctx_state_e lock_states[9] = '{
        CTX_ACTIVE,
        CTX_ACTIVE,
        CTX_ACTIVE,
        CTX_ABORTING,
        CTX_ABORTING,
        CTX_SAVING,
        CTX_SAVING,
        CTX_DISABLED,
        CTX_DISABLED
    };
    logic [COUNT_W-1:0] lock_slots[9] = '{0, 1, 2048, 0, 77, 0, 300, 1, 2048};
    logic [11:0] offsets[4] = '{REG_CTX_EXP, REG_CTX_BASE_X, REG_CTX_BASE_Y, REG_CTX_BASE_Z};
    logic [31:0] masks[4] = '{32'hFF, 32'hFF_FFFF, 32'hFF_FFFF, 32'hFF_FFFF};

    for (int c = 0; c < N_CTX; c++) begin
      for (int mode = 0; mode < 3; mode++) begin
        logic [1:0] modes[N_CTX];
        logic [31:0] grid[4];
        for (int other = 0; other < N_CTX; other++) modes[other] = 2'd2;
        modes[c] = 2'(mode);
        set_modes(modes);
        foreach (offsets[r]) begin
          grid[r] = $urandom & masks[r];
          apb_write(CTX_BLOCK[c] + offsets[r], grid[r]);
        end
        for (int v = 0; v <= 9; v++) begin
          bit refuse = (mode == 2) && (v < 9);
          for (int other = 0; other < N_CTX; other++) begin
            if (other == c) continue;
            ctx_state[other] <= CTX_ACTIVE;
            occupancy[other] <= 12'(10 + other);
          end
          if (v < 9) set_context(c, lock_states[v], lock_slots[v]);
          else set_context(c, CTX_DISABLED, 12'd0);
          foreach (offsets[r]) begin
            logic [31:0] data;
            data = $urandom;
            if ((data & masks[r]) == grid[r]) data ^= 32'h1;
            apb_write(CTX_BLOCK[c] + offsets[r], data, 4'hF, refuse);
            if (!refuse) grid[r] = data & masks[r];
            apb_read(CTX_BLOCK[c] + offsets[r], grid[r]);
            check(32'(ctx_exp[c]) == grid[0] && 32'(ctx_base[c][0]) == grid[1] &&
                      32'(ctx_base[c][1]) == grid[2] && 32'(ctx_base[c][2]) == grid[3],
                  $sformatf("context %0d mode %0d, %s with %0d slots: grid after a %s write", c,
                            mode, (v < 9) ? lock_states[v].name() : "DISABLED",
                            (v < 9) ? lock_slots[v] : 0, refuse ? "refused" : "taken"));
          end
          apb_write(CTX_BLOCK[c] + REG_CTX_EXP, 32'h0, 4'b0000, refuse);
          apb_write(CTX_BLOCK[c] + REG_CTX_BASE_Z, 32'h0, 4'b0110, refuse);
          if (!refuse) grid[3] &= 32'h0000_00FF;
          apb_read(CTX_BLOCK[c] + REG_CTX_BASE_Z, grid[3]);
        end
        drive_status_defaults();
        @(posedge clk);
      end
    end

    // The decode cycle decides
    write_around_decode(CTX_BLOCK[1] + REG_CTX_EXP, 32'h55, 1, CTX_DISABLED, 0, CTX_DISABLED, 0,
                        CTX_DISABLED, 0, 1'b0);
    set_modes('{2'd0, 2'd2, 2'd0, 2'd0});
    write_around_decode(CTX_BLOCK[1] + REG_CTX_EXP, 32'h66, 1, CTX_DISABLED, 0, CTX_DISABLED, 1,
                        CTX_DISABLED, 0, 1'b1);
    write_around_decode(CTX_BLOCK[1] + REG_CTX_BASE_Y, 32'h12_3456, 1, CTX_ABORTING, 4,
                        CTX_DISABLED, 0, CTX_ABORTING, 4, 1'b0);
    write_around_decode(CTX_BLOCK[1] + REG_CTX_BASE_X, 32'h65_4321, 1, CTX_DISABLED, 0,
                        CTX_ACTIVE, 0, CTX_DISABLED, 0, 1'b1);
    apb_read(CTX_BLOCK[1] + REG_CTX_EXP, 32'h55);
    apb_read(CTX_BLOCK[1] + REG_CTX_BASE_Y, 32'h12_3456);
    set_modes('{2'd0, 2'd0, 2'd0, 2'd0});
  endtask

  // Random table, CTX_KEY and grid writes and reads with random states and occupancies
  task automatic test_tree_random(input int accesses);
    int taken[3] = '{0, 0, 0};
    int refused[3] = '{0, 0, 0};
    for (int n = 0; n < accesses; n++) begin
      int unsigned pick;
      logic [11:0] addr;
      logic [31:0] data;
      logic [3:0] strobe;
      logic [31:0] value;
      logic [31:0] mask;
      logic [31:0] stored;
      int group;
      bit error;
      pick = $urandom_range(0, 99);
      if ($urandom_range(0, 3) == 0) begin
        for (int c = 0; c < N_CTX; c++) begin
          ctx_state[c] <= ctx_state_e'($urandom_range(0, 3));
          occupancy[c] <= ($urandom_range(0, 1) == 0) ? 12'd0 : 12'($urandom_range(1, 2048));
        end
        @(posedge clk);
      end
      if (pick < 30) begin
        addr = tree_addr($urandom_range(0, N_TREELETS - 1), 1'($urandom));
        data = $urandom;
        group = 0;
      end else if (pick < 45) begin
        addr = key_addr($urandom_range(0, N_CTX - 1));
        data = ($urandom & ~32'h70) | (32'($urandom_range(1, 5)) << 4);
        group = 1;
      end else if (pick < 55) begin
        addr = CTX_BLOCK[$urandom_range(0, N_CTX-1)] + 12'(4 * $urandom_range(1, 4));
        data = $urandom;
        group = 2;
      end else begin
        addr = (pick < 85) ? tree_addr($urandom_range(0, N_TREELETS - 1), 1'($urandom)) :
            CTX_BLOCK[$urandom_range(0, N_CTX-1)] + 12'(4 * $urandom_range(1, 7));
        group = -1;
      end
      strobe = ($urandom_range(0, 1) == 0) ? 4'hF : 4'($urandom);
      if (group < 0) begin
        void'(model_lookup(addr, value, mask));
        apb_request(1'b0, addr, 32'd0, 4'd0, 1'b1, 1'b0, value);
      end else begin
        error = model_write_error(addr, data, strobe, stored);
        apb_request(1'b1, addr, data, strobe, 1'b1, error, 32'd0);
        if (error) refused[group]++;
        else taken[group]++;
      end
    end
    for (int group = 0; group < 3; group++) begin
      check(taken[group] > 20 && refused[group] > 20, $sformatf(
            "random %s writes: %0d taken, %0d refused", group == 0 ? "table" :
            group == 1 ? "CTX_KEY" : "grid", taken[group], refused[group]));
    end
    drive_status_defaults();
    @(posedge clk);
  endtask

  // 0x260 is a reserved counter word between BINS and TIMEOUT. Code 4 of the cause is never
  // driven with a hand-over, because it is not a value of hit_close_e.
  task automatic test_reserved_counter();
    events_t e;
    int expect_close[6] = '{1, 2, 3, 4, 0, 5};
    apb_write(REG_CTRL, 32'h1);
    e = '0;
    foreach (expect_close[cause]) begin
      if (cause == 4) continue;
      e.hit_close = 1;
      e.hit_close_cause = 3'(cause);
      repeat (expect_close[cause]) pulse(e);
    end
    e = '0;
    e.hit_close_cause = 3'd4;
    pulse(e);
    e = all_events();
    access_events = e;
    apb_read(12'h260, 32'd0);
    for (int cause = 0; cause < 6; cause++) begin
      apb_read(counter_addr(19 + cause), 32'(expect_close[cause]) + ((cause == 5) ? 32'd1 : 32'd0));
    end
    apb_write(12'h260, 32'hFFFF_FFFF, 4'hF, 1'b1);
    apb_write(12'h260, 32'h0000_0001, 4'b0001, 1'b1);
    apb_write(12'h260, 32'h0000_0000, 4'b0000, 1'b1);
    apb_read(12'h260, 32'd0);
    apb_read(REG_CNT_HIT_CLOSE_BINS, 32'd4);
    apb_read(REG_CNT_HIT_CLOSE_TIMEOUT, 32'd6);
    apb_read(REG_ID, ID_RELEASE);
    apb_write(REG_CTRL, 32'h1);
  endtask

  // Random accesses and events against the model
  logic [11:0] random_addrs[$];

  function automatic logic [31:0] random_data(input logic [11:0] addr);
    int unsigned pick = $urandom_range(0, 9);
    if (pick < 3) return $urandom;
    case (addr)
      REG_THRESHOLD: return $urandom_range(40, 1100);
      REG_WATERMARK: return $urandom_range(1900, 2100);
      REG_PREFIX: return $urandom_range(25, 31);
      REG_HIT_THRESHOLD: return $urandom_range(10, 230);
      REG_CMD: return $urandom_range(0, 8) | ($urandom_range(0, 3) << 8);
      REG_CTRL: return (pick < 5) ? 32'd1 : 32'd0;
      default: ;
    endcase
    if (addr >= 12'h100 && addr < 12'h180 && addr[4:0] == 5'h14) begin
      return {4'd0, 12'($urandom_range(0, 2100)), 4'd0, 12'($urandom_range(0, 420))};
    end
    if (addr >= 12'h100 && addr < 12'h180 && addr[4:0] == 5'h1C) begin
      return ($urandom & ~32'h70) | (32'($urandom_range(0, 7)) << 4);
    end
    return $urandom;
  endfunction

  task automatic test_random(input int accesses);
    bit stop_events = 0;
    random_addrs = '{
        12'h000,
        12'h004,
        12'h008,
        12'h00C,
        12'h010,
        12'h014,
        12'h020,
        12'h024,
        12'h028,
        12'h02C,
        12'h030,
        12'h034,
        12'h038,
        12'h040,
        12'h044,
        12'h048,
        12'h04C,
        12'h018,
        12'h01C,
        12'h050,
        12'h054,
        12'h058,
        12'h019,
        12'h052,
        12'h23C,
        12'h241,
        12'h274,
        12'h1FC,
        12'h003
    };
    for (int c = 0; c < N_CTX; c++) begin
      for (int offset = 0; offset < 'h20; offset += 4)
      random_addrs.push_back(CTX_BLOCK[c] + 12'(offset));
    end
    for (int i = 0; i < N_COUNTERS; i++) random_addrs.push_back(counter_addr(i));
    for (int i = 0; i < N_TREELETS; i++) begin
      random_addrs.push_back(tree_addr(i, 0));
      random_addrs.push_back(tree_addr(i, 1));
    end
    fork
      begin
        for (int n = 0; n < accesses; n++) begin
          logic [11:0] addr = random_addrs[$urandom_range(0, random_addrs.size()-1)];
          if ($urandom_range(0, 1) == 0) begin
            apb_request(1'b1, addr, random_data(addr), 4'($urandom), 1'b0, 1'b0, 32'd0);
          end else begin
            apb_request(1'b0, addr, 32'd0, 4'd0, 1'b0, 1'b0, 32'd0);
          end
          repeat ($urandom_range(0, 2)) @(posedge clk);
          if ($urandom_range(0, 99) == 0) begin
            // Half the contexts hold no slot, so CTX_KEY writes are accepted too
            for (int c = 0; c < N_CTX; c++) begin
              ctx_state[c] <= ctx_state_e'($urandom_range(0, 3));
              occupancy[c] <= ($urandom_range(0, 1) == 0) ? 12'd0 : 12'($urandom);
            end
            free_count <= 12'($urandom);
            {save_busy, restore_busy, batch_busy, pass1_busy, pass2_busy} <= 5'($urandom);
            save_records <= 16'($urandom);
            restore_records <= 16'($urandom);
            for (int c = 0; c < N_CTX; c++) hits_held[c] <= 8'($urandom);
            {hit_open_count, hit_free_entries} <= 16'($urandom);
            {hit_drain_busy, hit_flush_pending} <= 2'($urandom);
          end
        end
        stop_events = 1;
      end
      begin
        while (!stop_events) begin
          @(negedge clk);
          // Events sparse enough that W1C clears are seen to work. A hand-over carries a cause
          // of hit_close_e only, because the counter unit asserts on any other code.
          if ($urandom_range(0, 3) == 0) ev = events_t'(EVENTS_W'({$urandom, $urandom}));
          else ev = '0;
          if (ev.hit_close && ev.hit_close_cause inside {3'd4, 3'd6, 3'd7}) begin
            ev.hit_close_cause = 3'($urandom_range(0, 3));
          end
        end
        @(negedge clk);
        ev = '0;
      end
    join
    @(posedge clk);
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    events_t e;
    drive_status_defaults();
    @(posedge clk);
    apb_write(REG_THRESHOLD, 32'd500);
    apb_write(REG_IRQ_ENABLE, 32'hFFFF);
    apb_write(CTX_BLOCK[1] + REG_CTX_KEY, 32'h41);
    apb_read(CTX_BLOCK[1] + REG_CTX_KEY, 32'h41);
    apb_write(tree_addr(5, 0), lo_word(2'd3, 7, 8, 9));
    apb_write(tree_addr(5, 1), hi_word(1, 17, 18, 19));
    apb_write(CTX_BLOCK[2] + REG_CTX_KEY, 32'h32);
    e = '0;
    e.ray_in = 1;
    e.nan = 1;
    pulse(e);
    // Reset lands in the access phase of a write
    psel <= 1'b1;
    pwrite <= 1'b1;
    paddr <= REG_TIMEOUT;
    pwdata <= 32'h1111;
    pstrb <= 4'hF;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    rst_n <= 1'b0;
    ev <= e;
    @(posedge clk);
    #1;
    check(pready == 1'b0 && pslverr == 1'b0, "PREADY and PSLVERR low in reset");
    reset_dut(3);
    apb_read(REG_THRESHOLD, 32'd1024);
    apb_read(REG_TIMEOUT, 32'd0);
    apb_read(REG_IRQ_STATUS, 32'd0);
    apb_read(REG_IRQ_ENABLE, 32'd0);
    apb_read(REG_CNT_RAYS_IN, 32'd0);
    apb_read(CTX_BLOCK[1] + REG_CTX_KEY, 32'h30);
    apb_read(CTX_BLOCK[2] + REG_CTX_KEY, 32'h30);
    check(ctx_key_mode[1] == KEY_ORIGIN && ctx_dir_bits[1] == 3'd3, "key outputs after reset");
    check(ctx_key_mode[2] == KEY_ORIGIN, "treelet mode cleared by reset");
    check_table_reset();
    check(irq == 1'b0, "o_irq low after reset");
    // Write in the first cycle after reset
    reset_dut(2);
    apb_write(REG_PREFIX, 32'd7);
    apb_read(REG_PREFIX, 32'd7);

    // A read held in its access phase through reset is answered once, after reset
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = REG_THRESHOLD;
    @(negedge clk);
    penable = 1'b1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    #2;
    check(pready === 1'b0 && prdata === '0, "PREADY low in the first access cycle after reset");
    @(negedge clk);
    #2;
    check(pready === 1'b1 && pslverr === 1'b0 && prdata === 32'd1024,
          "read held through reset answered after it");
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    ev = '0;
    access_events = '0;
    stub_cmd_error = 1'b0;
    drive_status_defaults();
    reset_dut(4);

    test_reset_values();
    test_read_write_strobes();
    test_refused_writes();
    test_ctx_key();
    test_unmapped_and_read_only();
    test_unaligned();
    test_config();
    test_live_status();
    test_counters();
    test_irq();
    test_wrong_port();
    test_second_input_counters();
    test_ctx_port();
    test_commands();
    test_command_readback();
    test_wait_state();
    test_reserved_counter();
    test_tree_strobes();
    test_tree_writes();
    test_grid_lock();
    test_tree_random(RANDOM_TABLE_ACCESSES);
    test_random(RANDOM_ACCESSES);
    test_reset_mid_traffic();
    idle(4);

    check(model_checks > 100_000, $sformatf("model compared %0d values", model_checks));
    $display("model comparisons: %0d, wait states checked: %0d", model_checks,
             wait_states_checked);
    $display("ath_regs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ath_regs unit test failed");
    $finish;
  end

endmodule
