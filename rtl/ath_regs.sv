module ath_regs
  import ath_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    // APB4
    input  logic i_psel,
    input  logic i_penable,
    input  logic i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [3:0] i_pstrb,
    input  logic [2:0] i_pprot,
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
    // status
    input  ctx_state_e i_ctx_state[N_CTX],
    input  logic [COUNT_W-1:0] i_occupancy[N_CTX],
    input  logic [COUNT_W-1:0] i_free_count,
    input  logic i_save_busy,
    input  logic i_restore_busy,
    input  logic [RECORD_COUNT_W-1:0] i_save_records,
    input  logic [RECORD_COUNT_W-1:0] i_restore_records,
    input  logic i_batch_busy,
    input  logic i_pass1_busy,
    input  logic i_pass2_busy,
    // events
    input  logic i_ev_ray_in,
    input  logic i_ev_ray_out,
    input  logic i_ev_packet,
    input  logic i_ev_full_packet,
    input  logic i_ev_drop_in,
    input  logic i_ev_drop_out,
    input  logic i_ev_nan,
    input  logic i_ev_close,
    input  close_cause_e i_ev_close_cause,
    input  logic i_ev_in_stall,
    input  logic i_ev_out_stall,
    input  logic i_ev_saved,
    input  logic i_ev_restored,
    input  logic [N_CTX-1:0] i_ev_abort_done,
    input  logic [N_CTX-1:0] i_ev_save_done,
    input  logic i_ev_restore_done,
    input  logic i_ev_save_error,
    input  logic i_ev_restore_error,
    input  logic i_ev_cmd_error
);

  // placeholder until the unit lands
  assign o_prdata = '0;
  assign o_pready = '0;
  assign o_pslverr = '0;
  assign o_irq = '0;
  assign o_bypass = '0;
  always_comb o_ctx_exp = '{default: '0};
  always_comb o_ctx_base = '{default: '0};
  always_comb o_quota_min = '{default: '0};
  always_comb o_quota_max = '{default: '0};
  assign o_threshold = '0;
  assign o_timeout = '0;
  assign o_watermark = '0;
  assign o_prefix_len = '0;
  assign o_cmd_valid = '0;
  assign o_cmd = CMD_ENABLE;
  assign o_cmd_ctx = '0;
  assign o_save_addr = '0;
  assign o_restore_addr = '0;
  assign o_restore_count = '0;

endmodule
