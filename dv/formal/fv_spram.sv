// Behavioural single-port RAM for proofs at sizes that have no macro tiling.
// It takes the place of rtl/ath_spram.sv, whose SYNTHESIS branch only builds the product sizes,
// and matches that file's simulation model.
module ath_spram #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
    if (i_ce && !i_we) begin
      o_rdata <= mem_r[i_addr];
    end
  end

endmodule
