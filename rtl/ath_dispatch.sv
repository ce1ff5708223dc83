module ath_dispatch
  import ath_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    // pass-2 stream and bypass FIFO
    input  logic i_sort_valid,
    output logic o_sort_ready,
    input  sort_elem_t i_sort_data,
    input  logic i_byp_valid,
    output logic o_byp_ready,
    input  byp_elem_t i_byp_data,
    // configuration and state
    input  ctx_state_e i_ctx_state[N_CTX],
    input  logic [4:0] i_prefix_len,
    // payload read
    output logic o_store_rd_valid,
    output slot_t o_store_rd_slot,
    input  logic i_store_rd_valid,
    input  payload_t i_store_rd_data,
    // slot frees
    output logic o_free_valid,
    output slot_t o_free_slot,
    output logic [CTX_W-1:0] o_free_ctx,
    // packet output
    output logic o_pkt_valid,
    input  logic i_pkt_ready,
    output payload_t o_pkt_data,
    output logic o_pkt_last,
    // save diversion
    output logic o_save_valid,
    input  logic i_save_ready,
    output payload_t o_save_data,
    // status and events
    output logic [N_CTX-1:0] o_ctx_busy,
    output logic o_ev_ray_out,
    output logic o_ev_packet,
    output logic o_ev_full_packet,
    output logic o_ev_drop,
    output logic o_ev_out_stall
);

  // placeholder until the unit lands
  assign o_sort_ready = '0;
  assign o_byp_ready = '0;
  assign o_store_rd_valid = '0;
  assign o_store_rd_slot = '0;
  assign o_free_valid = '0;
  assign o_free_slot = '0;
  assign o_free_ctx = '0;
  assign o_pkt_valid = '0;
  assign o_pkt_data = '0;
  assign o_pkt_last = '0;
  assign o_save_valid = '0;
  assign o_save_data = '0;
  assign o_ctx_busy = '0;
  assign o_ev_ray_out = '0;
  assign o_ev_packet = '0;
  assign o_ev_full_packet = '0;
  assign o_ev_drop = '0;
  assign o_ev_out_stall = '0;

endmodule
