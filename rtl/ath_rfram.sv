// Two-port (1R1W) RAM wrapper: behavioural model in simulation, ASAP7 register-file tiles
// under synthesis. Read data appears one cycle after a read and holds until the next read.
// A write leaves the read data unchanged. Contents are not reset.
module ath_rfram #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

`ifndef SYNTHESIS

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
    // The tiles leave a read of the word being written undefined, and so does the model
    if (i_rd_en) begin
      o_rd_data <= (i_wr_en && (i_wr_addr == i_rd_addr)) ? 'x : mem_r[i_rd_addr];
    end
  end

`else

  if (DEPTH == 256 && WIDTH == 178) begin : g_hit_store
    // Two rows of three 128 x 64 tiles, 14 bits of the top column unused
    localparam int unsigned ROWS = 2;
    localparam int unsigned COLUMNS = 3;
    localparam int unsigned TILE_W = 64;
    localparam int unsigned TILE_ADDR_W = 7;

    logic [ROWS-1:0] row_rd_en;
    logic [ROWS-1:0] row_wr_en;
    logic row_sel_r;
    logic [COLUMNS*TILE_W-1:0] wdata_wide;
    logic [COLUMNS*TILE_W-1:0] rdata_wide[ROWS];

    assign wdata_wide = (COLUMNS * TILE_W)'(i_wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_rd_en[row] = i_rd_en && (i_rd_addr[TILE_ADDR_W] == row[0]);
      assign row_wr_en[row] = i_wr_en && (i_wr_addr[TILE_ADDR_W] == row[0]);
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_tile (
            .rclk     (i_clk),
            .ren_in   (row_rd_en[row]),
            .raddr_in (i_rd_addr[TILE_ADDR_W-1:0]),
            .rdata_out(rdata_wide[row][column*TILE_W+:TILE_W]),
            .wclk     (i_clk),
            .wen_in   (row_wr_en[row]),
            .waddr_in (i_wr_addr[TILE_ADDR_W-1:0]),
            .wdata_in (wdata_wide[column*TILE_W+:TILE_W]),
            .wmask_in ('1)
        );
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        row_sel_r <= i_rd_addr[TILE_ADDR_W];
      end
    end

    assign o_rd_data = rdata_wide[row_sel_r][WIDTH-1:0];

  end else begin : g_unsupported
    $error("ath_rfram: no macro tiling for this depth and width");
  end

`endif

`ifndef SYNTHESIS
  a_rd_addr_known :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr));
  a_wr_addr_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr));
`endif

endmodule
