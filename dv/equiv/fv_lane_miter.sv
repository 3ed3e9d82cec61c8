// Every lane of the small build, clean and faulty
module fv_lane_miter (
    clk,
    rst_n
);
  input wire clk;
  input wire rst_n;

  fv_lane_pair #(
      .LANE(0)
  ) lane0 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fv_lane_pair #(
      .LANE(1)
  ) lane1 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fv_lane_pair #(
      .LANE(2)
  ) lane2 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fv_lane_pair #(
      .LANE(3)
  ) lane3 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fv_lane_pair #(
      .LANE(4)
  ) lane4 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fv_lane_pair #(
      .LANE(5)
  ) lane5 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fv_lane_pair #(
      .LANE(6)
  ) lane6 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  fv_lane_pair #(
      .LANE(7)
  ) lane7 (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule
