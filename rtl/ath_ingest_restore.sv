// One-record head for restored rays. It takes a record only when empty, so its ready depends
// on its own state alone, and holds a follow bit for the close marker like the input buffers.
// A record is judged from the cycle after its handshake, so a state that an abort sets at the
// end of the handshake cycle already applies to it.
module ath_ingest_restore
  import ath_pkg::*;
#(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned CTX_LSB = 0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // record side
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    // head
    output logic             o_valid,
    output logic [CTX_W-1:0] o_ctx,
    output logic             o_follow,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_pop,
    input  logic             i_follow_set
);

  logic valid_r;
  logic follow_r;
  logic [WIDTH-1:0] data_r;
  logic take;

  assign o_ready = i_rst_n && !valid_r;
  assign take = i_valid && o_ready;

  // Head state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= 1'b0;
      follow_r <= 1'b0;
    end else if (take) begin
      valid_r  <= 1'b1;
      follow_r <= 1'b0;
    end else if (i_pop) begin
      valid_r  <= 1'b0;
      follow_r <= 1'b0;
    end else begin
      follow_r <= follow_r || i_follow_set;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      data_r <= i_data;
    end
  end

  // Outputs, quiet in reset
  assign o_valid = i_rst_n && valid_r;
  assign o_follow = i_rst_n && follow_r;
  assign o_ctx = data_r[CTX_LSB+:CTX_W];
  assign o_data = data_r;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on


  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ready);
  a_pop_of_record :
  assert property (@(posedge i_clk) disable iff (in_reset) i_pop |-> valid_r);
  a_follow_on_record :
  assert property (@(posedge i_clk) disable iff (in_reset) follow_r |-> valid_r);
  a_set_on_record :
  assert property (@(posedge i_clk) disable iff (in_reset) i_follow_set |-> valid_r);
  a_record_held :
  assert property (@(posedge i_clk) disable iff (in_reset) valid_r && !i_pop |=> valid_r && $stable(
      data_r
  ));

`endif

endmodule
