// Lane reductions of the sequencer. From the active lanes we take the largest row count and
// word-group count of the session, with one register stage for the ranking and one for the OR
// of the winners. The barrier and idle trees AND the lanes in groups of eight and then over
// the groups.
module hb_seq_lanes (
    clk,
    rst_n,
    sched_lane_act,
    lane_tag,
    lane_idle,
    seq_bc_tag_q,
    seq_rows_max_s2,
    seq_wbg_max_s2,
    seq_bar_all_s2,
    seq_bar_tag_s2,
    seq_idle_all_s2
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer SEQ_CNT_W = 16;
  localparam integer SEQ_MEM_FIELD_W = 16;
  localparam integer SEQ_BAR_GROUP = 8;
  localparam integer SEQ_BAR_GROUPS = (HB_NMEM + SEQ_BAR_GROUP - 1) / SEQ_BAR_GROUP;

  input wire clk;
  input wire rst_n;
  input wire [HB_NMEM-1:0] sched_lane_act;
  input wire [HB_NMEM-1:0] lane_tag;
  input wire [HB_NMEM-1:0] lane_idle;
  input wire seq_bc_tag_q;
  output reg [SEQ_CNT_W-1:0] seq_rows_max_s2;
  output reg [SEQ_CNT_W-1:0] seq_wbg_max_s2;
  output reg seq_bar_all_s2;
  output reg seq_bar_tag_s2;
  output reg seq_idle_all_s2;

  genvar group_index;
  genvar mem_index;
  genvar other_index;

  // Session bounds
  wire [HB_NMEM*HB_NMEM-1:0] seq_rows_above;
  wire [HB_NMEM*HB_NMEM-1:0] seq_wbg_above;
  reg [HB_NMEM-1:0] seq_lane_act_s1;
  reg [HB_NMEM-1:0] seq_rows_beaten_s1;
  reg [HB_NMEM-1:0] seq_wbg_beaten_s1;
  reg [SEQ_CNT_W-1:0] seq_rows_max_d;
  reg [SEQ_CNT_W-1:0] seq_wbg_max_d;

  // Barrier and idle trees
  reg [SEQ_BAR_GROUPS-1:0] seq_bar_group_s1;
  reg [SEQ_BAR_GROUPS-1:0] seq_idle_group_s1;
  reg seq_bar_tag_s1;

  // The constant tables decide at elaboration which lanes outrank which, ties going to the
  // higher index, so the run-time work is one OR tree per stage.
  generate
    for (mem_index = 0; mem_index < HB_NMEM; mem_index = mem_index + 1) begin : g_rank
      for (other_index = 0; other_index < HB_NMEM; other_index = other_index + 1) begin : g_other
        localparam [SEQ_MEM_FIELD_W-1:0] ROWS_SELF =
            HB_MEM_ROWS[SEQ_MEM_FIELD_W*mem_index+:SEQ_MEM_FIELD_W];
        localparam [SEQ_MEM_FIELD_W-1:0] ROWS_OTHER =
            HB_MEM_ROWS[SEQ_MEM_FIELD_W*other_index+:SEQ_MEM_FIELD_W];
        localparam [SEQ_MEM_FIELD_W-1:0] WBG_SELF =
            HB_MEM_WBG[SEQ_MEM_FIELD_W*mem_index+:SEQ_MEM_FIELD_W];
        localparam [SEQ_MEM_FIELD_W-1:0] WBG_OTHER =
            HB_MEM_WBG[SEQ_MEM_FIELD_W*other_index+:SEQ_MEM_FIELD_W];
        assign seq_rows_above[mem_index*HB_NMEM+other_index] = (ROWS_OTHER > ROWS_SELF) ||
            ((ROWS_OTHER == ROWS_SELF) && (other_index > mem_index));
        assign seq_wbg_above[mem_index*HB_NMEM+other_index] = (WBG_OTHER > WBG_SELF) ||
            ((WBG_OTHER == WBG_SELF) && (other_index > mem_index));
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin : beaten_lanes
    integer lane_index;
    if (!rst_n) begin
      seq_lane_act_s1 <= {HB_NMEM{1'b0}};
      seq_rows_beaten_s1 <= {HB_NMEM{1'b0}};
      seq_wbg_beaten_s1 <= {HB_NMEM{1'b0}};
    end else begin
      seq_lane_act_s1 <= sched_lane_act;
      for (lane_index = 0; lane_index < HB_NMEM; lane_index = lane_index + 1) begin
        seq_rows_beaten_s1[lane_index] <=
            |(sched_lane_act & seq_rows_above[lane_index*HB_NMEM+:HB_NMEM]);
        seq_wbg_beaten_s1[lane_index] <=
            |(sched_lane_act & seq_wbg_above[lane_index*HB_NMEM+:HB_NMEM]);
      end
    end
  end

  always @(*) begin : lane_maxima
    integer lane_index;
    seq_rows_max_d = {SEQ_CNT_W{1'b0}};
    seq_wbg_max_d  = {SEQ_CNT_W{1'b0}};
    for (lane_index = 0; lane_index < HB_NMEM; lane_index = lane_index + 1) begin
      if (seq_lane_act_s1[lane_index] && !seq_rows_beaten_s1[lane_index]) begin
        seq_rows_max_d = seq_rows_max_d | HB_MEM_ROWS[SEQ_MEM_FIELD_W*lane_index+:SEQ_MEM_FIELD_W];
      end
      if (seq_lane_act_s1[lane_index] && !seq_wbg_beaten_s1[lane_index]) begin
        seq_wbg_max_d = seq_wbg_max_d | HB_MEM_WBG[SEQ_MEM_FIELD_W*lane_index+:SEQ_MEM_FIELD_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rows_max_s2 <= {SEQ_CNT_W{1'b0}};
      seq_wbg_max_s2  <= {SEQ_CNT_W{1'b0}};
    end else begin
      seq_rows_max_s2 <= seq_rows_max_d;
      seq_wbg_max_s2  <= seq_wbg_max_d;
    end
  end

  // Barrier tree. Each stage carries the tag it compared against, so a match left in the
  // pipeline from the previous element can never release the barrier.
  generate
    for (group_index = 0; group_index < SEQ_BAR_GROUPS; group_index = group_index + 1) begin : g_bar
      localparam integer LOW = group_index * SEQ_BAR_GROUP;
      localparam integer SIZE = (HB_NMEM - LOW < SEQ_BAR_GROUP) ? HB_NMEM - LOW : SEQ_BAR_GROUP;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_bar_group_s1[group_index]  <= 1'b0;
          seq_idle_group_s1[group_index] <= 1'b1;
        end else begin
          seq_bar_group_s1[group_index]  <= &(lane_tag[LOW+:SIZE] ~^{SIZE{seq_bc_tag_q}});
          seq_idle_group_s1[group_index] <= &lane_idle[LOW+:SIZE];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bar_tag_s1  <= 1'b0;
      seq_bar_all_s2  <= 1'b0;
      seq_bar_tag_s2  <= 1'b0;
      seq_idle_all_s2 <= 1'b1;
    end else begin
      seq_bar_tag_s1  <= seq_bc_tag_q;
      seq_bar_all_s2  <= &seq_bar_group_s1;
      seq_bar_tag_s2  <= seq_bar_tag_s1;
      seq_idle_all_s2 <= &seq_idle_group_s1;
    end
  end
endmodule
