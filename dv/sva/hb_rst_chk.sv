// BIST-domain reset as the units see it: asserted with the pin, released on a clk edge
module hb_rst_chk (
    clk,
    rst_n,
    bist_rst_n,
    unit_rst_n
);
  parameter integer UNITS = 1;

  input wire clk;
  input wire rst_n;
  input wire bist_rst_n;
  input wire [UNITS-1:0] unit_rst_n;

  // Time of the last clk rise
  realtime clk_rise_time;

  always @(posedge clk) clk_rise_time <= $realtime;

  // Edges of clk since the pin last rose. The domain leaves reset on the second.
  logic [1:0] high_edges_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) high_edges_q <= 2'd0;
    else if (high_edges_q != 2'd3) high_edges_q <= high_edges_q + 2'd1;
  end

  // Both edges are checked where they happen. The domain reset falls only with the pin low,
  // and rises only in the time step of a clk rise. That it falls at once with the pin is
  // left to a_release_edge, whose count the pin clears.
  always @(negedge bist_rst_n) begin
    a_fall_with_pin :
    assert (rst_n === 1'b0)
    else $error("hb_rst_chk: reset fell at %0t with rst_n high", $time);
  end

  always @(posedge bist_rst_n) begin
    a_rise_on_clk :
    assert (rst_n === 1'b1 && clk === 1'b1 && $realtime == clk_rise_time)
    else $error("hb_rst_chk: reset released at %0t, not on a clk edge", $time);
  end

  a_release_edge :
  assert property (@(posedge clk) bist_rst_n == (high_edges_q >= 2'd2))
  else $error("hb_rst_chk: reset level wrong %0d edges after rst_n rose", $sampled(high_edges_q));

  a_units_share :
  assert property (@(posedge clk) unit_rst_n == {UNITS{bist_rst_n}})
  else $error("hb_rst_chk: unit resets %b differ from the domain's", $sampled(unit_rst_n));

endmodule
