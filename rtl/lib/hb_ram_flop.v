// Flop-based RAM wrapper with one write port and two registered read ports. Arrays of
// up to 4,096 bits stay in flops; a larger array maps to a macro behind this same wrapper.
// The array itself has no reset, so a read of a never-written word returns unknown data.
module hb_ram_flop (
    clk,
    ram_we,
    ram_waddr,
    ram_wdata,
    ram_wmask,
    ram_re_a,
    ram_raddr_a,
    ram_rdata_a,
    ram_re_b,
    ram_raddr_b,
    ram_rdata_b
);
  parameter integer WIDTH = 32;
  parameter integer DEPTH = 64;
  parameter integer AW = 6;

  input wire clk;
  input wire ram_we;
  input wire [AW-1:0] ram_waddr;
  input wire [WIDTH-1:0] ram_wdata;
  input wire [WIDTH-1:0] ram_wmask;
  input wire ram_re_a;
  input wire [AW-1:0] ram_raddr_a;
  output reg [WIDTH-1:0] ram_rdata_a;
  input wire ram_re_b;
  input wire [AW-1:0] ram_raddr_b;
  output reg [WIDTH-1:0] ram_rdata_b;

  reg [WIDTH-1:0] ram_array[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_we) begin
      ram_array[ram_waddr] <= (ram_array[ram_waddr] & ~ram_wmask) | (ram_wdata & ram_wmask);
    end
  end

  always @(posedge clk) begin
    if (ram_re_a) ram_rdata_a <= ram_array[ram_raddr_a];
    if (ram_re_b) ram_rdata_b <= ram_array[ram_raddr_b];
  end

endmodule
