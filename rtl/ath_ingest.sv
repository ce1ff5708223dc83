module ath_ingest
  import ath_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    // ray stream
    input  logic i_ray_valid,
    output logic o_ray_ready,
    input  payload_t i_ray_data,
    // restored rays
    input  logic i_restore_valid,
    output logic o_restore_ready,
    input  payload_t i_restore_data,
    // close markers
    input  logic i_mark_valid,
    output logic o_mark_ready,
    input  mark_cause_e i_mark_cause,
    input  logic [CTX_W-1:0] i_mark_ctx,
    // context state and quotas
    input  ctx_state_e i_ctx_state[N_CTX],
    input  logic [COUNT_W-1:0] i_quota_min[N_CTX],
    input  logic [COUNT_W-1:0] i_quota_max[N_CTX],
    // slot frees
    input  logic i_free_valid,
    input  slot_t i_free_slot,
    input  logic [CTX_W-1:0] i_free_ctx,
    // payload write
    output logic o_store_wr_valid,
    input  logic i_store_wr_ready,
    output slot_t o_store_wr_slot,
    output payload_t o_store_wr_data,
    // key fields
    output logic o_kg_valid,
    input  logic i_kg_ready,
    output kg_in_t o_kg_data,
    // status
    output logic [COUNT_W-1:0] o_free_count,
    output logic [COUNT_W-1:0] o_occupancy[N_CTX],
    output logic o_alloc_wait,
    // events
    output logic o_ev_ray_in,
    output logic o_ev_restored,
    output logic o_ev_drop,
    output logic o_ev_nan,
    output logic o_ev_in_stall
);

  // placeholder until the unit lands
  assign o_ray_ready = '0;
  assign o_restore_ready = '0;
  assign o_mark_ready = '0;
  assign o_store_wr_valid = '0;
  assign o_store_wr_slot = '0;
  assign o_store_wr_data = '0;
  assign o_kg_valid = '0;
  assign o_kg_data = '0;
  assign o_free_count = '0;
  always_comb o_occupancy = '{default: '0};
  assign o_alloc_wait = '0;
  assign o_ev_ray_in = '0;
  assign o_ev_restored = '0;
  assign o_ev_drop = '0;
  assign o_ev_nan = '0;
  assign o_ev_in_stall = '0;

endmodule
