// Lane comparator: sticky fail flag and saturating count of failing reads, and the compare
// record of every read for the diagnosis log and the lane's redundancy analysis
module hb_cmp_lane (
    clk,
    rst_n,
    sched_clr_p,
    cmp_quiet,
    port_ret_valid,
    port_ret_rdata,
    port_ret_expect,
    port_ret_rtag,
    cmp_busy,
    cmp_valid_s1,
    cmp_fail_s1,
    cmp_bits_s1,
    cmp_rtag_s1,
    lane_fail,
    lane_fail_count
);
  parameter integer DW = 8;
  parameter integer RTAG_W = 1;
  `include "hb_defs.vh"

  localparam [HB_MS_COUNT_W-1:0] COUNT_MAX = {HB_MS_COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire sched_clr_p;
  input wire cmp_quiet;
  input wire port_ret_valid;
  input wire [DW-1:0] port_ret_rdata;
  input wire [DW-1:0] port_ret_expect;
  input wire [RTAG_W-1:0] port_ret_rtag;
  output wire cmp_busy;
  output reg cmp_valid_s1;
  output wire cmp_fail_s1;
  output wire [DW-1:0] cmp_bits_s1;
  output reg [RTAG_W-1:0] cmp_rtag_s1;
  output reg lane_fail;
  output reg [HB_MS_COUNT_W-1:0] lane_fail_count;

  // Compare stage
  reg [DW-1:0] cmp_rdata_s1;
  reg [DW-1:0] cmp_expect_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_s1  <= 1'b0;
      cmp_rdata_s1  <= {DW{1'b0}};
      cmp_expect_s1 <= {DW{1'b0}};
      cmp_rtag_s1   <= {RTAG_W{1'b0}};
    end else begin
      cmp_valid_s1 <= port_ret_valid;
      if (port_ret_valid) begin
        cmp_rdata_s1  <= port_ret_rdata;
        cmp_expect_s1 <= port_ret_expect;
        cmp_rtag_s1   <= port_ret_rtag;
      end
    end
  end

  assign cmp_bits_s1 = cmp_rdata_s1 ^ cmp_expect_s1;
  // In transparent mode a mismatch is no fail, so nothing is counted or logged
  assign cmp_fail_s1 = cmp_valid_s1 && !cmp_quiet && (|cmp_bits_s1);

  // Results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_fail <= 1'b0;
      lane_fail_count <= {HB_MS_COUNT_W{1'b0}};
    end else if (sched_clr_p) begin
      lane_fail <= 1'b0;
      lane_fail_count <= {HB_MS_COUNT_W{1'b0}};
    end else if (cmp_fail_s1) begin
      lane_fail <= 1'b1;
      if (lane_fail_count != COUNT_MAX) lane_fail_count <= lane_fail_count + 1'b1;
    end
  end

  assign cmp_busy = cmp_valid_s1;

endmodule
