// Two-flop synchronizer for single-bit levels. Every signal that crosses a clock domain
// passes through this wrapper, so a library synchronizer cell can replace the body.
module hb_sync (
    clk,
    rst_n,
    sync_in,
    sync_out
);
  parameter integer WIDTH = 1;
  parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] sync_in;
  output wire [WIDTH-1:0] sync_out;

  reg [WIDTH-1:0] sync_meta_s1;
  reg [WIDTH-1:0] sync_out_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_s1 <= RESET_VALUE;
      sync_out_s2  <= RESET_VALUE;
    end else begin
      sync_meta_s1 <= sync_in;
      sync_out_s2  <= sync_meta_s1;
    end
  end

  assign sync_out = sync_out_s2;

endmodule
