// Per-context occupancy and slot grant. The grant for a context is a mux of registered flags:
// below its maximum, below its reserved minimum, and headroom left above the slots that the
// other admitting contexts still reserve. The headroom flags come from a two-stage pipeline
// and are corrected for the allocations that the pipeline has not seen yet.
module ath_ingest_quota
  import ath_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  ctx_state_e               i_ctx_state [N_CTX],
    input  logic       [COUNT_W-1:0] i_quota_min [N_CTX],
    input  logic       [COUNT_W-1:0] i_quota_max [N_CTX],
    input  logic       [COUNT_W-1:0] i_free_count,
    input  logic                     i_alloc,
    input  logic       [  CTX_W-1:0] i_alloc_ctx,
    input  logic                     i_free,
    input  logic       [  CTX_W-1:0] i_free_ctx,
    output logic       [  N_CTX-1:0] o_grant,
    output logic       [COUNT_W-1:0] o_occupancy [N_CTX]
);

  // Allocations made while the headroom pipeline catches up
  localparam int unsigned LAG = 2;
  localparam int unsigned LAG_CNT_W = 2;
  localparam int unsigned SUM_W = COUNT_W + 2;
  localparam int unsigned DIFF_W = SUM_W + 1;
  localparam int unsigned HOLD_W = 2;
  localparam logic [HOLD_W-1:0] HOLD_RESET = 2'd2;

  function automatic logic admits(ctx_state_e state);
    return (state == CTX_ACTIVE) || (state == CTX_SAVING);
  endfunction

  logic [COUNT_W-1:0] occ_r[N_CTX];
  logic [COUNT_W-1:0] occ_nxt[N_CTX];
  logic [N_CTX-1:0] below_max_r;
  logic [N_CTX-1:0] below_max_nxt;
  logic [N_CTX-1:0] below_min_r;
  logic [N_CTX-1:0] below_min_nxt;
  logic [N_CTX-1:0] inc;
  logic [N_CTX-1:0] dec;
  logic [N_CTX-1:0] admitting;

  // Headroom pipeline
  logic [COUNT_W-1:0] reserve_r[N_CTX];
  logic [COUNT_W-1:0] free_p_r;
  logic [LAG:0] headroom_r[N_CTX];
  logic [LAG-1:0] recent_r;
  logic [LAG_CNT_W-1:0] recent_cnt;

  // Settling after a change
  logic [COUNT_W-1:0] min_prev_r[N_CTX];
  logic [N_CTX-1:0] admitting_prev_r;
  logic changed;
  logic [HOLD_W-1:0] hold_r;

  // Admitting contexts
  always_comb begin
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      admitting[ctx] = admits(i_ctx_state[ctx]);
    end
  end

  // Occupancy step
  always_comb begin
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      logic [COUNT_W-1:0] occ_up;
      logic [COUNT_W-1:0] occ_down;
      inc[ctx] = i_alloc && (i_alloc_ctx == CTX_W'(ctx));
      dec[ctx] = i_free && (i_free_ctx == CTX_W'(ctx));
      occ_up = occ_r[ctx] + 1'b1;
      occ_down = occ_r[ctx] - 1'b1;
      // Compare all three outcomes, then pick, to keep the grant off the compare path
      unique case ({
        inc[ctx], dec[ctx]
      })
        2'b10: begin
          occ_nxt[ctx] = occ_up;
          below_max_nxt[ctx] = occ_up < i_quota_max[ctx];
          below_min_nxt[ctx] = occ_up < i_quota_min[ctx];
        end
        2'b01: begin
          occ_nxt[ctx] = occ_down;
          below_max_nxt[ctx] = occ_down < i_quota_max[ctx];
          below_min_nxt[ctx] = occ_down < i_quota_min[ctx];
        end
        default: begin
          occ_nxt[ctx] = occ_r[ctx];
          below_max_nxt[ctx] = occ_r[ctx] < i_quota_max[ctx];
          below_min_nxt[ctx] = occ_r[ctx] < i_quota_min[ctx];
        end
      endcase
      below_min_nxt[ctx] = below_min_nxt[ctx] && admitting[ctx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '{default: '0};
      below_max_r <= '0;
      below_min_r <= '0;
      recent_r <= '0;
      hold_r <= HOLD_RESET;
    end else begin
      occ_r <= occ_nxt;
      below_max_r <= below_max_nxt;
      below_min_r <= below_min_nxt;
      recent_r <= {recent_r[LAG-2:0], i_alloc};
      if (changed) begin
        hold_r <= HOLD_W'(1);
      end else if (hold_r != '0) begin
        hold_r <= hold_r - 1'b1;
      end
    end
  end

  // Headroom, stage one: slots each admitting context still reserves
  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      if (admitting[ctx] && (occ_r[ctx] < i_quota_min[ctx])) begin
        reserve_r[ctx] <= i_quota_min[ctx] - occ_r[ctx];
      end else begin
        reserve_r[ctx] <= '0;
      end
    end
    free_p_r <= i_free_count;
    min_prev_r <= i_quota_min;
    admitting_prev_r <= admitting;
  end

  // Headroom, stage two: free slots above the others' reservations, as thresholds 0 to LAG
  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      logic [SUM_W-1:0] others;
      logic signed [DIFF_W-1:0] spare;
      others = '0;
      for (int other = 0; other < N_CTX; other++) begin
        if (other != ctx) begin
          others += SUM_W'(reserve_r[other]);
        end
      end
      spare = signed'(DIFF_W'(free_p_r)) - signed'(DIFF_W'(others));
      for (int level = 0; level <= LAG; level++) begin
        headroom_r[ctx][level] <= spare > DIFF_W'(level);
      end
    end
  end

  // Any change of minimum or admitting set is seen by the flags two cycles later. The cycle
  // in between gets no headroom grant, so a stale flag can only refuse.
  always_comb begin
    changed = (admitting != admitting_prev_r);
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      changed = changed || (i_quota_min[ctx] != min_prev_r[ctx]);
    end
  end

  // Grant
  always_comb begin
    recent_cnt = '0;
    for (int i = 0; i < LAG; i++) begin
      recent_cnt += LAG_CNT_W'(recent_r[i]);
    end
    // A new state counts in its own cycle, so a change of the admitting set also blocks
    // headroom grants in that cycle. A new minimum does not, because a grant in its first
    // cycle is still judged by the old quota.
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      o_grant[ctx] = below_max_r[ctx] && (below_min_r[ctx] || ((hold_r == '0)
          && (admitting == admitting_prev_r) && headroom_r[ctx][recent_cnt]));
    end
  end

  assign o_occupancy = occ_r;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on


  // Quotas one cycle late, as the grant sees them
  logic [COUNT_W-1:0] sim_min_r[N_CTX];
  logic [COUNT_W-1:0] sim_max_r[N_CTX];
  logic sim_min_moved_r;
  logic sim_rule_ok;

  always_ff @(posedge i_clk) begin
    sim_min_r <= i_quota_min;
    sim_max_r <= i_quota_max;
    sim_min_moved_r <= (i_quota_min != sim_min_r);
  end

  // The grant rule for the allocating context. A quota holds from the cycle after it shows
  // and a state in its own cycle. In the cycle after a minimum moves, only a context below
  // its own minimum may take a slot.
  always_comb begin
    int reserved;
    int own;
    own = int'(i_alloc_ctx);
    reserved = 0;
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      if ((ctx != own) && admitting[ctx] && (occ_r[ctx] < sim_min_r[ctx])) begin
        reserved += int'(sim_min_r[ctx]) - int'(occ_r[ctx]);
      end
    end
    sim_rule_ok = (occ_r[own] < sim_max_r[own])
        && ((admitting[own] && (occ_r[own] < sim_min_r[own]))
            || (!sim_min_moved_r && (int'(i_free_count) > reserved)));
  end

  a_grant_within_rule :
  assert property (@(posedge i_clk) disable iff (in_reset) i_alloc |-> sim_rule_ok);
  a_alloc_granted :
  assert property (@(posedge i_clk) disable iff (in_reset) i_alloc |-> o_grant[i_alloc_ctx]);
  a_free_of_occupied :
  assert property (@(posedge i_clk) disable iff (in_reset) i_free |-> occ_r[i_free_ctx] != '0);

`endif

endmodule
