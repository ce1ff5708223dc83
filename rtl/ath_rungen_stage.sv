// One 2:1 streaming merge stage of the run generator.
// Input runs of RUN_IN pairs arrive aligned from the batch start. Each pair of runs is split
// into a first FIFO (earlier run) and a second FIFO (later run), and the merge side offers the
// smaller head downstream, the first run winning ties. A batch-last element in the first run
// pushes an empty marker into the second FIFO, so the merge knows that run is empty.
module ath_rungen_stage
  import ath_pkg::*;
#(
    parameter int unsigned RUN_IN = 1
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    output logic       o_ready,
    input  sort_elem_t i_data,
    output logic       o_valid,
    input  logic       i_ready,
    output sort_elem_t o_data
);

  // Ready comes from registered counts, so each FIFO holds one entry more than its peak
  // occupancy at full rate (first run RUN_IN + 1, second run RUN_IN).
  localparam int unsigned FIRST_DEPTH = RUN_IN + 2;
  localparam int unsigned SECOND_DEPTH = RUN_IN + 1;
  localparam int unsigned PHASE_W = $clog2(RUN_IN) + 1;
  localparam int unsigned TAKEN_W = (RUN_IN > 1) ? $clog2(RUN_IN) : 1;
  localparam int unsigned FIRST_CNT_W = $clog2(FIRST_DEPTH + 1);
  localparam int unsigned SECOND_CNT_W = $clog2(SECOND_DEPTH + 1);
  localparam int unsigned ELEM_W = $bits(sort_elem_t);

  typedef struct packed {
    logic empty;
    sort_elem_t elem;
  } second_elem_t;

  localparam int unsigned SECOND_W = $bits(second_elem_t);

  // Input split
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] phase_nxt;
  logic in_second;
  logic accept;
  logic first_push;
  logic first_push_ready;
  logic second_push;
  logic second_push_ready;
  second_elem_t second_push_data;

  // FIFO heads
  logic first_valid;
  sort_elem_t first_head;
  logic [FIRST_CNT_W-1:0] first_count;
  logic second_valid;
  second_elem_t second_head;
  logic [SECOND_CNT_W-1:0] second_count;

  // Merge state
  logic first_done_r;
  logic second_done_r;
  logic pair_last_r;
  logic [TAKEN_W-1:0] first_taken_r;
  logic [TAKEN_W-1:0] second_taken_r;
  logic fire;
  logic select_first;
  logic select_second;
  logic first_live;
  logic second_live;
  logic second_marker;
  logic second_over;
  logic first_wins;
  logic take_first;
  logic take_second;
  logic first_end;
  logic second_end;
  logic marker_pop;
  logic first_done_now;
  logic second_done_now;
  logic pair_end;
  sort_elem_t offer;

  // Input split
  assign in_second = phase_r[PHASE_W-1];
  assign o_ready = in_second ? second_push_ready : (first_push_ready && second_push_ready);
  assign accept = i_valid && o_ready;
  assign first_push = accept && !in_second;
  assign second_push = accept && (in_second || i_data.batch_last);

  always_comb begin
    second_push_data.empty = !in_second;
    second_push_data.elem = i_data;
    phase_nxt = phase_r;
    if (accept) begin
      phase_nxt = i_data.batch_last ? '0 : phase_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_nxt;
    end
  end

  ath_fifo #(
      .WIDTH(ELEM_W),
      .DEPTH(FIRST_DEPTH)
  ) u_first_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(first_push),
      .o_push_ready(first_push_ready),
      .i_push_data (i_data),
      .o_pop_valid (first_valid),
      .i_pop_ready (take_first),
      .o_pop_data  (first_head),
      .o_count     (first_count)
  );

  ath_fifo #(
      .WIDTH(SECOND_W),
      .DEPTH(SECOND_DEPTH)
  ) u_second_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(second_push),
      .o_push_ready(second_push_ready),
      .i_push_data (second_push_data),
      .o_pop_valid (second_valid),
      .i_pop_ready (take_second || marker_pop),
      .o_pop_data  (second_head),
      .o_count     (second_count)
  );

  // Head select, independent of i_ready so the offer holds until taken
  assign first_live = first_valid && !first_done_r;
  assign second_marker = second_valid && !second_done_r && second_head.empty;
  assign second_live = second_valid && !second_done_r && !second_head.empty;
  assign second_over = second_done_r || second_marker;
  assign first_wins = (first_head.pair.key <= second_head.elem.pair.key);

  assign select_first = first_live && (second_over || (second_live && first_wins));
  assign select_second = second_live && (first_done_r || (first_live && !first_wins));
  assign o_valid = select_first || select_second;
  assign fire = o_valid && i_ready;
  assign take_first = fire && select_first;
  assign take_second = fire && select_second;
  assign marker_pop = take_first && second_marker;

  // Run ends, as if the offer is taken
  assign first_end = select_first &&
      (first_head.batch_last || (first_taken_r == TAKEN_W'(RUN_IN - 1)));
  assign second_end = select_second &&
      (second_head.elem.batch_last || (second_taken_r == TAKEN_W'(RUN_IN - 1)));
  assign first_done_now = first_done_r || first_end;
  assign second_done_now = second_done_r || second_end || (select_first && second_marker);
  assign pair_end = first_done_now && second_done_now;

  always_comb begin
    offer = select_first ? first_head : second_head.elem;
    offer.batch_last = pair_end && (pair_last_r || offer.batch_last);
  end

  assign o_data = offer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_done_r <= 1'b0;
      second_done_r <= 1'b0;
      pair_last_r <= 1'b0;
      first_taken_r <= '0;
      second_taken_r <= '0;
    end else if (fire && pair_end) begin
      first_done_r <= 1'b0;
      second_done_r <= 1'b0;
      pair_last_r <= 1'b0;
      first_taken_r <= '0;
      second_taken_r <= '0;
    end else if (fire) begin
      first_done_r <= first_done_now;
      second_done_r <= second_done_now;
      pair_last_r <= pair_last_r ||
          (take_first && first_head.batch_last) || (take_second && second_head.elem.batch_last);
      if (take_first) begin
        first_taken_r <= first_taken_r + 1'b1;
      end
      if (take_second) begin
        second_taken_r <= second_taken_r + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  a_in_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_first_no_overflow :
  assert property (@(posedge i_clk) disable iff (in_reset) first_push |-> first_push_ready);
  a_second_no_overflow :
  assert property (@(posedge i_clk) disable iff (in_reset) second_push |-> second_push_ready);
  a_first_no_underflow :
  assert property (@(posedge i_clk) disable iff (in_reset) take_first |-> first_count != '0);
  a_second_no_underflow :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (take_second || marker_pop) |-> second_count != '0);
  a_one_take :
  assert property (@(posedge i_clk) disable iff (in_reset) !(take_first && take_second));
  // The first run is complete before the second run starts, so the merge never waits on it
  a_first_complete :
  assert property (@(posedge i_clk) disable iff (in_reset)
      second_live && !first_done_r |-> first_valid);
  a_marker_alone :
  assert property (@(posedge i_clk) disable iff (in_reset) !(second_marker && first_done_r));
`endif

endmodule
