// Behavioural models of the ASAP7 fakeram macros, for lint and netlist simulation only
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);
  reg [255:0] mem[256];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram_256x128 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [127:0] wd_in,
    output reg  [127:0] rd_out
);
  reg [127:0] mem[256];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);
  reg [31:0] mem[256];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output reg  [33:0] rd_out
);
  reg [33:0] mem[256];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end
endmodule

module fakeram_512x8 (
    input  wire       clk,
    input  wire       ce_in,
    input  wire       we_in,
    input  wire [8:0] addr_in,
    input  wire [7:0] wd_in,
    output reg  [7:0] rd_out
);
  reg [7:0] mem[512];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end
endmodule

// Register file with one read and one write port. Read data holds until the next read.
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
  reg [63:0] mem[128];
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end
endmodule
