// Session packer of the scheduler. It holds the memories of the run that still wait for a
// session and works out the next session from them: the lowest group with a memory waiting,
// and in it the waiting memories in index order whose running weight sum stays within the
// budget. The running sums come from a prefix adder segmented by group and cut into three
// register stages, so an answer is valid three cycles after the waiting set changes.
module hb_sched_pack (
    clk,
    rst_n,
    pack_init_p,
    pack_init_mask,
    pack_init_budget,
    pack_init_single,
    pack_take_p,
    pack_valid,
    pack_found,
    pack_session,
    pack_group
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  // Weight table helpers
  function integer weight_of;
    input integer index;
    begin
      weight_of = {16'd0, HB_MEM_WEIGHT[16*index+:16]};
    end
  endfunction

  function integer group_of;
    input integer index;
    begin
      group_of = {16'd0, HB_MEM_GROUP[16*index+:16]};
    end
  endfunction

  function [HB_NMEM-1:0] members_of;
    input integer group;
    integer index;
    begin
      members_of = {HB_NMEM{1'b0}};
      for (index = 0; index < HB_NMEM; index = index + 1) begin
        if (group_of(index) == group) members_of[index] = 1'b1;
      end
    end
  endfunction

  function integer weight_total;
    input integer first;
    integer index;
    begin
      weight_total = 0;
      for (index = first; index < HB_NMEM; index = index + 1) begin
        weight_total = weight_total + weight_of(index);
      end
    end
  endfunction

  function integer bits_for;
    input integer value;
    integer width;
    begin
      bits_for = 1;
      for (width = 1; width < 32; width = width + 1) begin
        if ((value >> width) != 0) bits_for = width + 1;
      end
    end
  endfunction

  function integer rank_in_group;
    input integer index;
    integer other;
    begin
      rank_in_group = 0;
      for (other = 0; other < index; other = other + 1) begin
        if (group_of(other) == group_of(index)) rank_in_group = rank_in_group + 1;
      end
    end
  endfunction

  function integer member_at;
    input integer group;
    input integer rank;
    integer other;
    integer seen;
    begin
      member_at = 0;
      seen = 0;
      for (other = 0; other < HB_NMEM; other = other + 1) begin
        if (group_of(other) == group) begin
          if (seen == rank) member_at = other;
          seen = seen + 1;
        end
      end
    end
  endfunction

  // A sum never exceeds the weight of the whole build, so the adders are only that wide
  localparam integer SUM_W = bits_for(weight_total(0));
  localparam [31:0] SUM_LIMIT = (32'd1 << SUM_W) - 32'd1;
  localparam [SUM_W-1:0] SUM_ONE = {{(SUM_W - 1) {1'b0}}, 1'b1};
  localparam [SUM_W-1:0] SUM_ZERO = {SUM_W{1'b0}};
  localparam integer GROUP_W = 2;

  input wire clk;
  input wire rst_n;
  input wire pack_init_p;
  input wire [HB_NMEM-1:0] pack_init_mask;
  input wire [15:0] pack_init_budget;
  input wire pack_init_single;
  input wire pack_take_p;
  output wire pack_valid;
  output wire pack_found;
  output wire [HB_NMEM-1:0] pack_session;
  output wire [GROUP_W-1:0] pack_group;

  reg [HB_NMEM-1:0] pack_remain;
  reg [SUM_W-1:0] pack_budget;
  reg pack_single;
  wire pack_remain_we;
  wire [31:0] pack_budget_wide;

  wire [HB_NMEM*SUM_W-1:0] scan_l0;
  wire [HB_NMEM*SUM_W-1:0] scan_l1;
  wire [HB_NMEM*SUM_W-1:0] scan_l2;
  wire [HB_NMEM*SUM_W-1:0] scan_l3;
  wire [HB_NMEM*SUM_W-1:0] scan_l4;
  wire [HB_NMEM*SUM_W-1:0] scan_l5;
  wire [HB_NGRP-1:0] group_any_s0;

  reg [HB_NMEM*SUM_W-1:0] scan_s1;
  reg [HB_NMEM-1:0] remain_s1;
  reg [HB_NGRP-1:0] group_any_s1;
  reg valid_s1;
  reg [HB_NMEM*SUM_W-1:0] scan_s2;
  reg [HB_NMEM-1:0] remain_s2;
  reg [HB_NGRP-1:0] group_any_s2;
  reg valid_s2;

  reg [GROUP_W-1:0] pick_group_s2;
  wire [HB_NMEM-1:0] session_s2;

  reg valid_s3;
  reg found_s3;
  reg [HB_NMEM-1:0] session_s3;
  reg [GROUP_W-1:0] group_s3;

  assign pack_remain_we   = pack_init_p | pack_take_p;
  assign pack_budget_wide = {16'd0, pack_init_budget};

  // Waiting set and run settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_remain <= {HB_NMEM{1'b0}};
      pack_budget <= SUM_ZERO;
      pack_single <= 1'b0;
    end else if (pack_init_p) begin
      pack_remain <= pack_init_mask;
      pack_single <= pack_init_single;
      if (pack_init_single) pack_budget <= SUM_ONE;
      else if (pack_budget_wide > SUM_LIMIT) pack_budget <= {SUM_W{1'b1}};
      else pack_budget <= pack_budget_wide[SUM_W-1:0];
    end else if (pack_take_p) begin
      pack_remain <= pack_remain & ~session_s3;
    end
  end

  // Segmented prefix sums
  genvar mem;
  generate
    for (mem = 0; mem < HB_NMEM; mem = mem + 1) begin : g_scan
      localparam integer WEIGHT = weight_of(mem);
      localparam integer GROUP = group_of(mem);
      localparam integer RANK = rank_in_group(mem);
      localparam [SUM_W-1:0] WEIGHT_SUM = WEIGHT[SUM_W-1:0];

      // Group members 1, 2, 4, 8 and 16 places lower, where they exist
      localparam integer PEER1 = member_at(GROUP, RANK - 1);
      localparam integer PEER2 = member_at(GROUP, RANK - 2);
      localparam integer PEER4 = member_at(GROUP, RANK - 4);
      localparam integer PEER8 = member_at(GROUP, RANK - 8);
      localparam integer PEER16 = member_at(GROUP, RANK - 16);

      assign scan_l0[SUM_W*mem+:SUM_W] = !pack_remain[mem] ? SUM_ZERO :
          pack_single ? SUM_ONE : WEIGHT_SUM;

      if (RANK >= 1) begin : g_l1
        assign scan_l1[SUM_W*mem+:SUM_W] = scan_l0[SUM_W*mem+:SUM_W] + scan_l0[SUM_W*PEER1+:SUM_W];
      end else begin : g_l1_pass
        assign scan_l1[SUM_W*mem+:SUM_W] = scan_l0[SUM_W*mem+:SUM_W];
      end

      if (RANK >= 2) begin : g_l2
        assign scan_l2[SUM_W*mem+:SUM_W] = scan_l1[SUM_W*mem+:SUM_W] + scan_l1[SUM_W*PEER2+:SUM_W];
      end else begin : g_l2_pass
        assign scan_l2[SUM_W*mem+:SUM_W] = scan_l1[SUM_W*mem+:SUM_W];
      end

      if (RANK >= 4) begin : g_l3
        assign scan_l3[SUM_W*mem+:SUM_W] = scan_s1[SUM_W*mem+:SUM_W] + scan_s1[SUM_W*PEER4+:SUM_W];
      end else begin : g_l3_pass
        assign scan_l3[SUM_W*mem+:SUM_W] = scan_s1[SUM_W*mem+:SUM_W];
      end

      if (RANK >= 8) begin : g_l4
        assign scan_l4[SUM_W*mem+:SUM_W] = scan_l3[SUM_W*mem+:SUM_W] + scan_l3[SUM_W*PEER8+:SUM_W];
      end else begin : g_l4_pass
        assign scan_l4[SUM_W*mem+:SUM_W] = scan_l3[SUM_W*mem+:SUM_W];
      end

      if (RANK >= 16) begin : g_l5
        assign scan_l5[SUM_W*mem+:SUM_W] = scan_s2[SUM_W*mem+:SUM_W] + scan_s2[SUM_W*PEER16+:SUM_W];
      end else begin : g_l5_pass
        assign scan_l5[SUM_W*mem+:SUM_W] = scan_s2[SUM_W*mem+:SUM_W];
      end

      // Fit test and group pick
      assign session_s2[mem] = remain_s2[mem] & (scan_l5[SUM_W*mem+:SUM_W] <= pack_budget) &
          (pick_group_s2 == GROUP[GROUP_W-1:0]);
    end
  endgenerate

  // Groups that still have a memory waiting
  genvar group_gen;
  generate
    for (group_gen = 0; group_gen < HB_NGRP; group_gen = group_gen + 1) begin : g_group_any
      assign group_any_s0[group_gen] = |(pack_remain & members_of(group_gen));
    end
  endgenerate

  always @(*) begin : b_group_index
    integer group_index;
    pick_group_s2 = {GROUP_W{1'b0}};
    for (group_index = HB_NGRP - 1; group_index >= 0; group_index = group_index - 1) begin
      if (group_any_s2[group_index]) pick_group_s2 = group_index[GROUP_W-1:0];
    end
  end

  // Pipeline registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_s1 <= {HB_NMEM * SUM_W{1'b0}};
      remain_s1 <= {HB_NMEM{1'b0}};
      group_any_s1 <= {HB_NGRP{1'b0}};
      valid_s1 <= 1'b0;
      scan_s2 <= {HB_NMEM * SUM_W{1'b0}};
      remain_s2 <= {HB_NMEM{1'b0}};
      group_any_s2 <= {HB_NGRP{1'b0}};
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      found_s3 <= 1'b0;
      session_s3 <= {HB_NMEM{1'b0}};
      group_s3 <= {GROUP_W{1'b0}};
    end else begin
      scan_s1 <= scan_l2;
      remain_s1 <= pack_remain;
      group_any_s1 <= group_any_s0;
      valid_s1 <= ~pack_remain_we;
      scan_s2 <= scan_l4;
      remain_s2 <= remain_s1;
      group_any_s2 <= group_any_s1;
      valid_s2 <= valid_s1 & ~pack_remain_we;
      valid_s3 <= valid_s2 & ~pack_remain_we;
      found_s3 <= |group_any_s2;
      session_s3 <= session_s2;
      group_s3 <= pick_group_s2;
    end
  end

  assign pack_valid   = valid_s3;
  assign pack_found   = found_s3;
  assign pack_session = session_s3;
  assign pack_group   = group_s3;

endmodule
