module ath_batch
  import ath_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    // keygen output
    input  logic i_kg_valid,
    output logic o_kg_ready,
    input  kg_out_t i_kg_data,
    // configuration and state
    input  ctx_state_e i_ctx_state[N_CTX],
    input  logic [N_CTX-1:0] i_bypass,
    input  logic [BATCH_LEN_W-1:0] i_threshold,
    input  logic [15:0] i_timeout,
    input  logic [COUNT_W-1:0] i_watermark,
    input  logic [COUNT_W-1:0] i_free_count,
    input  logic i_alloc_wait,
    // sorted path
    output logic o_sort_valid,
    input  logic i_sort_ready,
    output sort_elem_t o_sort_data,
    // bypass FIFO
    output logic o_byp_valid,
    input  logic i_byp_ready,
    output byp_elem_t o_byp_data,
    // pass sequencing
    output logic o_bank0_open,
    output logic o_pass1_start,
    output logic o_pass2_start,
    input  logic i_bank0_written,
    input  logic i_pass1_read_done,
    input  logic i_pass1_write_done,
    input  logic i_pass2_read_done,
    // status and events
    output logic o_batch_busy,
    output logic o_pass1_busy,
    output logic o_pass2_busy,
    output logic o_ev_close,
    output close_cause_e o_ev_close_cause
);

  // placeholder until the unit lands
  assign o_kg_ready = '0;
  assign o_sort_valid = '0;
  assign o_sort_data = '0;
  assign o_byp_valid = '0;
  assign o_byp_data = '0;
  assign o_bank0_open = '0;
  assign o_pass1_start = '0;
  assign o_pass2_start = '0;
  assign o_batch_busy = '0;
  assign o_pass1_busy = '0;
  assign o_pass2_busy = '0;
  assign o_ev_close = '0;
  assign o_ev_close_cause = CLOSE_FILL;

endmodule
