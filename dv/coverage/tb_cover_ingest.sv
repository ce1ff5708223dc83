// Cover points of the ingest heads, bound into ath_ingest_arbiter for its unit test and the top level
module tb_cover_ingest
  import ath_pkg::*;
#(
    localparam int unsigned RAY_HEADS = N_RAY_INPUTS + 1,
    localparam int unsigned ENTRIES   = RAY_HEADS + N_RAY_INPUTS
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic [N_INGEST_HEADS-1:0] move,
    input logic [N_INGEST_HEADS-1:0] can_move,
    input logic [     RAY_HEADS-1:0] wrong_port,
    input logic                      marker_held,
    input logic [       ENTRIES-1:0] follow
);

  localparam int unsigned RAY0 = int'(HEAD_RAY0);
  localparam int unsigned RAY1 = int'(HEAD_RAY1);
  localparam int unsigned RESTORE = int'(HEAD_RESTORE);
  localparam int unsigned MARK = int'(HEAD_MARK);

  // Winners
  cp_win_input0: cover property (@(posedge i_clk) disable iff (!i_rst_n) move[RAY0]);
  cp_win_input1: cover property (@(posedge i_clk) disable iff (!i_rst_n) move[RAY1]);
  cp_win_restore: cover property (@(posedge i_clk) disable iff (!i_rst_n) move[RESTORE]);
  cp_win_marker: cover property (@(posedge i_clk) disable iff (!i_rst_n) move[MARK]);

  // Two heads able to move in one cycle
  cp_contend_input0_input1: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      can_move[RAY0] && can_move[RAY1]);
  cp_contend_input0_restore: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      can_move[RAY0] && can_move[RESTORE]);
  cp_contend_input0_marker: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      can_move[RAY0] && can_move[MARK]);
  cp_contend_input1_restore: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      can_move[RAY1] && can_move[RESTORE]);
  cp_contend_input1_marker: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      can_move[RAY1] && can_move[MARK]);
  cp_contend_restore_marker: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      can_move[RESTORE] && can_move[MARK]);

  // Marker waiting behind an entry of each source
  cp_marker_waits_input0: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      marker_held && (follow[RAY0] || follow[RAY_HEADS+RAY0]));
  cp_marker_waits_input1: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      marker_held && (follow[RAY1] || follow[RAY_HEADS+RAY1]));
  cp_marker_waits_restore: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      marker_held && follow[RESTORE]);

  // Ray discarded on the input that does not own its context
  cp_wrong_input0: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      move[RAY0] && wrong_port[RAY0]);
  cp_wrong_input1: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      move[RAY1] && wrong_port[RAY1]);

endmodule

bind ath_ingest_arbiter tb_cover_ingest u_tb_cover_ingest (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .move       (o_move),
    .can_move   (can_move),
    .wrong_port (wrong_port),
    .marker_held(mark_valid),
    .follow     (i_entry_follow)
);
