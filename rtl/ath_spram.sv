// Single-port RAM wrapper: behavioural model in simulation, ASAP7 macro tiles under synthesis.
// Read data appears one cycle after a read and holds until the next read. A write leaves
// the read data unchanged. Contents are not reset and are never read before written.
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

`ifndef SYNTHESIS

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
    if (i_ce && !i_we) begin
      o_rdata <= mem_r[i_addr];
    end
  end

  a_addr_known :
  assert property (@(posedge i_clk) i_ce |-> !$isunknown({i_we, i_addr}));

`else

  if (DEPTH == 512 && WIDTH == ath_pkg::PAYLOAD_W) begin : g_store_bank
    // Two rows of 256 x 256 plus 256 x 32 (26 bits used)
    localparam int unsigned ROWS = 2;
    logic [ROWS-1:0] row_ce;
    logic row_sel_r;
    logic [255:0] data_lo[ROWS];
    logic [31:0] data_hi[ROWS];
    logic [31:0] wdata_hi;

    assign wdata_hi = {6'b0, i_wdata[281:256]};

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_ce[row] = i_ce && (i_addr[8] == row[0]);
      fakeram7_256x256 u_lo (
          .clk(i_clk),
          .ce_in(row_ce[row]),
          .we_in(i_we),
          .addr_in(i_addr[7:0]),
          .wd_in(i_wdata[255:0]),
          .rd_out(data_lo[row])
      );
      fakeram7_256x32 u_hi (
          .clk(i_clk),
          .ce_in(row_ce[row]),
          .we_in(i_we),
          .addr_in(i_addr[7:0]),
          .wd_in(wdata_hi),
          .rd_out(data_hi[row])
      );
    end

    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        row_sel_r <= i_addr[8];
      end
    end

    assign o_rdata = {data_hi[row_sel_r][25:0], data_lo[row_sel_r]};

  end else if (DEPTH == 1024 && WIDTH == 46) begin : g_key_bank
    // Bits 31:0 in four 256 x 32 rows, bits 45:32 in two rows of two 512 x 8
    logic [3:0] quarter_ce;
    logic [1:0] half_ce;
    logic [1:0] quarter_sel_r;
    logic [31:0] data_lo[4];
    logic [15:0] data_hi[2];
    logic [15:0] wdata_hi;

    assign wdata_hi = {2'b0, i_wdata[45:32]};

    for (genvar quarter = 0; quarter < 4; quarter++) begin : g_quarter
      assign quarter_ce[quarter] = i_ce && (i_addr[9:8] == quarter[1:0]);
      fakeram7_256x32 u_lo (
          .clk(i_clk),
          .ce_in(quarter_ce[quarter]),
          .we_in(i_we),
          .addr_in(i_addr[7:0]),
          .wd_in(i_wdata[31:0]),
          .rd_out(data_lo[quarter])
      );
    end

    for (genvar half = 0; half < 2; half++) begin : g_half
      assign half_ce[half] = i_ce && (i_addr[9] == half[0]);
      for (genvar lane = 0; lane < 2; lane++) begin : g_lane
        fakeram_512x8 u_hi (
            .clk(i_clk),
            .ce_in(half_ce[half]),
            .we_in(i_we),
            .addr_in(i_addr[8:0]),
            .wd_in(wdata_hi[lane*8+:8]),
            .rd_out(data_hi[half][lane*8+:8])
        );
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        quarter_sel_r <= i_addr[9:8];
      end
    end

    assign o_rdata = {data_hi[quarter_sel_r[1]][13:0], data_lo[quarter_sel_r]};

  end else if (DEPTH == 256 && WIDTH == 34) begin : g_free_list
    fakeram7_256x34 u_ram (
        .clk(i_clk),
        .ce_in(i_ce),
        .we_in(i_we),
        .addr_in(i_addr),
        .wd_in(i_wdata),
        .rd_out(o_rdata)
    );

  end else if (DEPTH == 512 && WIDTH == ath_pkg::HALF_PAYLOAD_W) begin : g_half_store_bank
    // Two rows of 256 x 128 plus 256 x 32 (26 bits used)
    localparam int unsigned ROWS = 2;
    logic [ROWS-1:0] row_ce;
    logic row_sel_r;
    logic [127:0] data_lo[ROWS];
    logic [31:0] data_hi[ROWS];
    logic [31:0] wdata_hi;

    assign wdata_hi = {6'b0, i_wdata[153:128]};

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_ce[row] = i_ce && (i_addr[8] == row[0]);
      fakeram_256x128 u_lo (
          .clk(i_clk),
          .ce_in(row_ce[row]),
          .we_in(i_we),
          .addr_in(i_addr[7:0]),
          .wd_in(i_wdata[127:0]),
          .rd_out(data_lo[row])
      );
      fakeram7_256x32 u_hi (
          .clk(i_clk),
          .ce_in(row_ce[row]),
          .we_in(i_we),
          .addr_in(i_addr[7:0]),
          .wd_in(wdata_hi),
          .rd_out(data_hi[row])
      );
    end

    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        row_sel_r <= i_addr[8];
      end
    end

    assign o_rdata = {data_hi[row_sel_r][25:0], data_lo[row_sel_r]};

  end else begin : g_unsupported
    $error("ath_spram: no macro tiling for this depth and width");
  end

`endif

endmodule
