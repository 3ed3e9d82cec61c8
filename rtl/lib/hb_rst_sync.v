// Reset synchronizer: asserts asynchronously, releases two edges after the reset input
// rises, and is the only source of a domain's internal reset.
module hb_rst_sync (
    clk,
    rst_in_n,
    rst_out_n
);
  input wire clk;
  input wire rst_in_n;
  output wire rst_out_n;

  reg rst_meta_s1;
  reg rst_out_s2;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      rst_meta_s1 <= 1'b0;
      rst_out_s2  <= 1'b0;
    end else begin
      rst_meta_s1 <= 1'b1;
      rst_out_s2  <= rst_meta_s1;
    end
  end

  assign rst_out_n = rst_out_s2;

endmodule
