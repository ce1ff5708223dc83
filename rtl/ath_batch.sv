// Batch unit: routes bypass rays to the bypass FIFO, forms batches from all other rays and
// sequences the two merge passes over the key banks. The latest pair of the open batch is held
// back, so a close only has to mark it batch-last. Pressure, timeout and the standing cause only
// act while the open batch is the one filling bank 0, which keeps one pressure episode from
// closing a string of small batches. A context's wait for a slot counts as pressure only once the
// open batch holds one of its rays and has taken no ray for 16 cycles.
module ath_batch
  import ath_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // keygen output
    input  logic                           i_kg_valid,
    output logic                           o_kg_ready,
    input  kg_out_t                        i_kg_data,
    // configuration and state
    input  ctx_state_e                     i_ctx_state       [N_CTX],
    input  logic         [      N_CTX-1:0] i_bypass,
    input  logic         [BATCH_LEN_W-1:0] i_threshold,
    input  logic         [           15:0] i_timeout,
    input  logic         [    COUNT_W-1:0] i_watermark,
    input  logic         [    COUNT_W-1:0] i_free_count,
    input  logic         [      N_CTX-1:0] i_ctx_wait,
    // sorted path
    output logic                           o_sort_valid,
    input  logic                           i_sort_ready,
    output sort_elem_t                     o_sort_data,
    // bypass FIFO
    output logic                           o_byp_valid,
    input  logic                           i_byp_ready,
    output byp_elem_t                      o_byp_data,
    // pass sequencing
    output logic                           o_bank0_open,
    output logic                           o_pass1_start,
    output logic                           o_pass2_start,
    input  logic                           i_bank0_written,
    input  logic                           i_pass1_read_done,
    input  logic                           i_pass1_write_done,
    input  logic                           i_pass2_read_done,
    // status and events
    output logic                           o_batch_busy,
    output logic                           o_pass1_busy,
    output logic                           o_pass2_busy,
    output logic                           o_ev_close,
    output close_cause_e                   o_ev_close_cause
);

  localparam int unsigned TIMER_W = 16;
  localparam int unsigned PENDING_W = 7;
  localparam int unsigned BYP_CNT_W = $clog2(BYPASS_DEPTH + 1);

  // A wait counts as pressure once the open batch has taken no ray for this many cycles
  localparam int unsigned WAIT_IDLE_CYCLES = 16;
  localparam int unsigned IDLE_W = $clog2(WAIT_IDLE_CYCLES);
  localparam logic [IDLE_W-1:0] IDLE_FULL = IDLE_W'(WAIT_IDLE_CYCLES - 1);

  typedef enum logic [1:0] {
    BANK_FILL = 2'd0,
    BANK_FULL = 2'd1,
    BANK_READ = 2'd2
  } bank_state_e;

  // Input routing
  logic is_marker;
  logic is_bypass;
  logic is_sorted;
  logic marker_accept;
  logic bypass_accept;
  logic sorted_accept;
  logic byp_push_ready;
  byp_elem_t byp_push_data;
  logic [BYP_CNT_W-1:0] byp_count;
  logic byp_pop_valid;

  // Held pair and output slice
  logic hold_valid_r;
  logic hold_last_r;
  pair_t hold_pair_r;
  logic hold_move;
  logic slice_ready;
  logic slice_valid;
  sort_elem_t slice_push_data;

  // Open batch
  logic [BATCH_LEN_W-1:0] count_r;
  logic [BATCH_LEN_W-1:0] count_after;
  logic [N_CTX-1:0] present_r;
  logic [N_CTX-1:0] present_after;
  logic [N_CTX-1:0] stopping;
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic [IDLE_W-1:0] idle_r;
  logic batch_idle;
  logic wait_pressure;
  logic filling_bank0;
  logic gate;
  logic timer_gate;
  logic close_fill;
  logic close_marker;
  logic close_standing;
  logic close_pressure;
  logic close_timeout;
  logic close_now;
  close_cause_e close_cause;
  logic ev_close_r;
  close_cause_e ev_cause_r;

  // Bank and passes
  bank_state_e bank_state_r;
  bank_state_e bank_state_nxt;
  logic [PENDING_W-1:0] pending_r;
  logic pass1_go;
  logic pass1_start_r;
  logic pass2_start_r;
  logic pass1_busy_r;
  logic pass2_busy_r;

  // Input routing
  assign is_marker = i_kg_data.marker;
  assign is_bypass = !is_marker && i_bypass[i_kg_data.ctx];
  assign is_sorted = !is_marker && !i_bypass[i_kg_data.ctx];

  always_comb begin
    o_kg_ready = 1'b1;
    if (is_bypass) begin
      o_kg_ready = byp_push_ready;
    end else if (is_sorted) begin
      o_kg_ready = !hold_valid_r || slice_ready;
    end
    o_kg_ready = o_kg_ready && i_rst_n;
  end

  assign marker_accept = i_kg_valid && o_kg_ready && is_marker;
  assign bypass_accept = i_kg_valid && o_kg_ready && is_bypass;
  assign sorted_accept = i_kg_valid && o_kg_ready && is_sorted;

  // Bypass FIFO
  assign byp_push_data.ctx = i_kg_data.ctx;
  assign byp_push_data.octant = i_kg_data.pair.key.octant;
  assign byp_push_data.slot = i_kg_data.pair.slot;

  ath_fifo #(
      .WIDTH($bits(byp_elem_t)),
      .DEPTH(BYPASS_DEPTH)
  ) u_bypass_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(bypass_accept),
      .o_push_ready(byp_push_ready),
      .i_push_data (byp_push_data),
      .o_pop_valid (byp_pop_valid),
      .i_pop_ready (i_byp_ready),
      .o_pop_data  (o_byp_data),
      .o_count     (byp_count)
  );

  assign o_byp_valid = byp_pop_valid && i_rst_n;

  // Close causes, judged on the batch including this cycle's arrival
  always_comb begin
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      stopping[ctx] = (i_ctx_state[ctx] == CTX_ABORTING) || (i_ctx_state[ctx] == CTX_SAVING);
    end
  end

  always_comb begin
    present_after = present_r;
    if (sorted_accept) begin
      present_after[i_kg_data.ctx] = 1'b1;
    end
  end

  assign count_after = count_r + BATCH_LEN_W'(sorted_accept);
  assign filling_bank0 = (bank_state_r == BANK_FILL) && (pending_r == '0);
  assign gate = filling_bank0 && (count_after != '0);
  assign timer_gate = filling_bank0 && (count_r != '0);

  assign close_fill = sorted_accept && (count_after >= i_threshold);
  assign close_marker = marker_accept && (count_r != '0);
  assign close_standing = gate && ((present_after & stopping) != '0);
  assign batch_idle = (idle_r == IDLE_FULL) && !sorted_accept;
  assign wait_pressure = batch_idle && ((i_ctx_wait & present_r) != '0);
  assign close_pressure = gate && ((i_free_count <= i_watermark) || wait_pressure);
  assign close_timeout = timer_gate && (i_timeout != '0) &&
      ({1'b0, timer_r} + 1'b1 >= {1'b0, i_timeout});
  assign close_now = close_fill || close_marker || close_standing || close_pressure ||
      close_timeout;

  always_comb begin
    if (close_fill) begin
      close_cause = CLOSE_FILL;
    end else if (close_marker) begin
      close_cause = CLOSE_MARKER;
    end else if (close_standing) begin
      close_cause = CLOSE_STANDING;
    end else if (close_pressure) begin
      close_cause = CLOSE_PRESSURE;
    end else begin
      close_cause = CLOSE_TIMEOUT;
    end
  end

  // Timer counts cycles that start with a non-empty batch filling bank 0
  always_comb begin
    timer_nxt = timer_r;
    if (close_now) begin
      timer_nxt = '0;
    end else if (timer_gate && (timer_r != '1)) begin
      timer_nxt = timer_r + 1'b1;
    end
  end

  // Quiet cycles before this one, saturating at 15. With no join in this cycle either, the
  // batch has then been idle for 16 cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || sorted_accept) begin
      idle_r <= '0;
    end else if (idle_r != IDLE_FULL) begin
      idle_r <= idle_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      present_r <= '0;
      timer_r <= '0;
      ev_close_r <= 1'b0;
      ev_cause_r <= CLOSE_FILL;
    end else begin
      count_r <= close_now ? '0 : count_after;
      present_r <= close_now ? '0 : present_after;
      timer_r <= timer_nxt;
      ev_close_r <= close_now;
      if (close_now) begin
        ev_cause_r <= close_cause;
      end
    end
  end

  assign o_ev_close = ev_close_r;
  assign o_ev_close_cause = ev_cause_r;
  assign o_batch_busy = (count_r != '0);

  // Held pair: leaves on the next arrival, or at once when it closes the batch
  assign hold_move = hold_valid_r && slice_ready && (hold_last_r || sorted_accept);
  assign slice_push_data.batch_last = hold_last_r;
  assign slice_push_data.pair = hold_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      hold_last_r  <= 1'b0;
    end else if (sorted_accept) begin
      hold_valid_r <= 1'b1;
      hold_last_r  <= close_now;
    end else if (hold_move) begin
      hold_valid_r <= 1'b0;
      hold_last_r  <= 1'b0;
    end else if (close_now) begin
      hold_last_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sorted_accept) begin
      hold_pair_r <= i_kg_data.pair;
    end
  end

  ath_reg_slice #(
      .WIDTH($bits(sort_elem_t))
  ) u_sort_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(hold_move),
      .o_ready(slice_ready),
      .i_data (slice_push_data),
      .o_valid(slice_valid),
      .i_ready(i_sort_ready),
      .o_data (o_sort_data)
  );

  assign o_sort_valid = slice_valid && i_rst_n;

  // Bank 0 state and pass sequencing
  assign pass1_go = (bank_state_r == BANK_FULL) && !pass1_busy_r && !pass2_busy_r;

  always_comb begin
    bank_state_nxt = bank_state_r;
    case (bank_state_r)
      BANK_FILL: begin
        if (i_bank0_written) begin
          bank_state_nxt = BANK_FULL;
        end
      end
      BANK_FULL: begin
        if (pass1_go) begin
          bank_state_nxt = BANK_READ;
        end
      end
      default: begin
        if (i_pass1_read_done) begin
          bank_state_nxt = BANK_FILL;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_state_r <= BANK_FILL;
      pending_r <= '0;
      pass1_start_r <= 1'b0;
      pass2_start_r <= 1'b0;
      pass1_busy_r <= 1'b0;
      pass2_busy_r <= 1'b0;
    end else begin
      bank_state_r <= bank_state_nxt;
      pending_r <= pending_r + PENDING_W'(close_now) - PENDING_W'(i_bank0_written);
      pass1_start_r <= pass1_go;
      pass2_start_r <= i_pass1_write_done;
      if (pass1_go) begin
        pass1_busy_r <= 1'b1;
      end else if (i_pass1_write_done) begin
        pass1_busy_r <= 1'b0;
      end
      if (i_pass1_write_done) begin
        pass2_busy_r <= 1'b1;
      end else if (i_pass2_read_done) begin
        pass2_busy_r <= 1'b0;
      end
    end
  end

  assign o_bank0_open  = (bank_state_r == BANK_FILL);
  assign o_pass1_start = pass1_start_r;
  assign o_pass2_start = pass2_start_r;
  assign o_pass1_busy  = pass1_busy_r;
  assign o_pass2_busy  = pass2_busy_r;

  // NaN rays sort as ordinary rays, and every marker cause closes alike
  logic unused_kg_fields;
  assign unused_kg_fields = i_kg_data.nan ^ (^i_kg_data.cause);

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  logic threshold_moved_r;
  logic reset_last_r;
  logic [BATCH_LEN_W-1:0] threshold_seen_r;

  // A lowered threshold lets the open batch run past it until the next arrival. The register
  // file resets THRESHOLD at our own reset edge, so that change shows one cycle later, when
  // the batch is already empty, and is not counted.
  always_ff @(posedge i_clk) begin
    threshold_seen_r <= i_threshold;
    reset_last_r <= !i_rst_n;
    if (!i_rst_n || close_now) begin
      threshold_moved_r <= 1'b0;
    end else if (i_threshold != threshold_seen_r && !reset_last_r) begin
      threshold_moved_r <= 1'b1;
    end
  end

  a_kg_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_kg_valid && !o_kg_ready |=> i_kg_valid && $stable(
      i_kg_data
  ));
  a_sort_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_sort_valid && !i_sort_ready |=> o_sort_valid && $stable(
      o_sort_data
  ));
  a_byp_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_byp_valid && !i_byp_ready |=> o_byp_valid && $stable(
      o_byp_data
  ));
  a_byp_bound :
  assert property (@(posedge i_clk) disable iff (in_reset) byp_count <= BYP_CNT_W'(BYPASS_DEPTH));
  a_byp_push_room :
  assert property (@(posedge i_clk) disable iff (in_reset) bypass_accept |-> byp_push_ready);
  a_close_not_empty :
  assert property (@(posedge i_clk) disable iff (in_reset) close_now |-> count_after != '0);
  // verilog_format: off
  let threshold_changing = $sampled(threshold_moved_r) ||
      ($sampled(i_threshold) != $sampled(threshold_seen_r));
  // verilog_format: on

  a_len_threshold :
  assert property (@(posedge i_clk) disable iff (in_reset || threshold_changing)
      count_r < i_threshold);
  a_len_max :
  assert property (@(posedge i_clk) disable iff (in_reset) count_r < BATCH_LEN_W'(BATCH_MAX));
  a_hold_open :
  assert property (@(posedge i_clk) disable iff (in_reset)
      count_r != '0 |-> hold_valid_r && !hold_last_r);
  a_hold_push_room :
  assert property (@(posedge i_clk) disable iff (in_reset) hold_move |-> slice_ready);
  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (in_reset) !(&pending_r));
  a_pass1_start_legal :
  assert property (@(posedge i_clk) disable iff (in_reset) o_pass1_start |-> $past(
      bank_state_r == BANK_FULL && !pass1_busy_r && !pass2_busy_r
  ));
  a_pass2_start_legal :
  assert property (@(posedge i_clk) disable iff (in_reset) o_pass2_start |-> $past(
      pass1_busy_r && !pass2_busy_r
  ));
  a_pass1_single :
  assert property (@(posedge i_clk) disable iff (in_reset) o_pass1_start |=> !o_pass1_start);
  a_written_legal :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_bank0_written |-> bank_state_r == BANK_FILL && pending_r != '0);
  a_read_done_legal :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_pass1_read_done |-> bank_state_r == BANK_READ);
  a_write_done_legal :
  assert property (@(posedge i_clk) disable iff (in_reset) i_pass1_write_done |-> pass1_busy_r);
  a_pass2_done_legal :
  assert property (@(posedge i_clk) disable iff (in_reset) i_pass2_read_done |-> pass2_busy_r);

  // Joins of the last WAIT_IDLE_CYCLES cycles, this one included
  logic [WAIT_IDLE_CYCLES-2:0] join_history_r;
  logic [WAIT_IDLE_CYCLES-1:0] joins;
  logic waiter_present;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_history_r <= '1;
    end else begin
      join_history_r <= joins[WAIT_IDLE_CYCLES-2:0];
    end
  end

  assign joins = {join_history_r, sorted_accept};
  assign waiter_present = (i_ctx_wait & present_after) != '0;

  a_wait_close_idle :
  assert property (@(posedge i_clk) disable iff (in_reset)
      close_pressure && (i_free_count > i_watermark) |-> joins == '0 && waiter_present);
  a_wait_close_taken :
  assert property (@(posedge i_clk) disable iff (in_reset)
      gate && joins == '0 && waiter_present |-> close_now);
  a_idle_count :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (idle_r == IDLE_FULL) == (join_history_r == '0));
`endif

endmodule
