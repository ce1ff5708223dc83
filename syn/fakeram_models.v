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
