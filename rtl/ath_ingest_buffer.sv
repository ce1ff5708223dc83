// Two-entry buffer of one ray input. Its ready depends only on the second entry and the reset,
// so no decision further down reaches the input. Each entry carries a follow bit for the close
// marker, which is set on request while the entry stays and travels with it from the second
// place to the head.
module ath_ingest_buffer
  import ath_pkg::*;
#(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned CTX_LSB = 0,
    localparam int unsigned DEPTH   = 2
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // input side
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    // entries, head first
    output logic [DEPTH-1:0] o_valid,
    output logic [CTX_W-1:0] o_ctx       [DEPTH],
    output logic [DEPTH-1:0] o_follow,
    output logic [WIDTH-1:0] o_head_data,
    input  logic             i_pop,
    input  logic [DEPTH-1:0] i_follow_set
);

  localparam int unsigned HEAD = 0;
  localparam int unsigned SECOND = 1;

  logic head_valid_r;
  logic head_follow_r;
  logic [WIDTH-1:0] head_data_r;
  logic second_valid_r;
  logic second_follow_r;
  logic [WIDTH-1:0] second_data_r;
  logic push;
  logic advance;

  assign o_ready = i_rst_n && !second_valid_r;
  assign push = i_valid && o_ready;

  // The head takes a new entry when it is empty or leaves
  assign advance = !head_valid_r || i_pop;

  // Entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      head_follow_r <= 1'b0;
      second_valid_r <= 1'b0;
      second_follow_r <= 1'b0;
    end else if (advance) begin
      head_valid_r <= second_valid_r || push;
      head_follow_r <= second_valid_r && (second_follow_r || i_follow_set[SECOND]);
      second_valid_r <= 1'b0;
      second_follow_r <= 1'b0;
    end else begin
      head_follow_r <= head_follow_r || i_follow_set[HEAD];
      if (push) begin
        second_valid_r  <= 1'b1;
        second_follow_r <= 1'b0;
      end else begin
        second_follow_r <= second_valid_r && (second_follow_r || i_follow_set[SECOND]);
      end
    end
  end

  // Entry data
  always_ff @(posedge i_clk) begin
    if (advance) begin
      head_data_r <= second_valid_r ? second_data_r : i_data;
    end
    if (o_ready) begin
      second_data_r <= i_data;
    end
  end

  // Outputs, quiet in reset
  assign o_valid[HEAD] = i_rst_n && head_valid_r;
  assign o_valid[SECOND] = i_rst_n && second_valid_r;
  assign o_follow[HEAD] = i_rst_n && head_follow_r;
  assign o_follow[SECOND] = i_rst_n && second_follow_r;
  assign o_ctx[HEAD] = head_data_r[CTX_LSB+:CTX_W];
  assign o_ctx[SECOND] = second_data_r[CTX_LSB+:CTX_W];
  assign o_head_data = head_data_r;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on


  logic [1:0] sim_count;

  assign sim_count = 2'(head_valid_r) + 2'(second_valid_r);

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ready);
  a_second_behind_head :
  assert property (@(posedge i_clk) disable iff (in_reset) second_valid_r |-> head_valid_r);
  a_pop_of_head :
  assert property (@(posedge i_clk) disable iff (in_reset) i_pop |-> head_valid_r);
  a_follow_on_entry :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (!head_follow_r || head_valid_r) && (!second_follow_r || second_valid_r));
  a_set_on_entry :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (!i_follow_set[HEAD] || head_valid_r) && (!i_follow_set[SECOND] || second_valid_r));
  // No entry lost or duplicated: the fill moves by the push less the pop
  a_fill_step :
  assert property (@(posedge i_clk) disable iff (in_reset) 1'b1 |=> sim_count == $past(
      sim_count
  ) + 2'($past(
      push
  )) - 2'($past(
      i_pop
  )));
  a_head_held :
  assert property (@(posedge i_clk) disable iff (in_reset)
      head_valid_r && !i_pop |=> head_valid_r && $stable(
      head_data_r
  ));
  a_input_held :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ));

`endif

endmodule
