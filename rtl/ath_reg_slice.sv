// Full-throughput register slice; cuts the valid, data and ready paths
module ath_reg_slice #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             main_valid_r;
  logic [WIDTH-1:0] main_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;

  // Ready depends on the skid entry only; both handshakes stay low in reset
  assign o_ready = i_rst_n && !skid_valid_r;
  assign o_valid = i_rst_n && main_valid_r;
  assign o_data  = main_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (!main_valid_r || i_ready) begin
        main_valid_r <= skid_valid_r || i_valid;
        skid_valid_r <= 1'b0;
      end else if (i_valid && o_ready) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!main_valid_r || i_ready) begin
      main_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (o_ready) begin
      skid_data_r <= i_data;
    end
  end

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_valid && !i_ready |=> o_valid && $stable(o_data));
`endif

endmodule
