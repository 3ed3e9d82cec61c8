// Spare-test records against a reference of the recording rules, taken from the compare
// stage of the lane
module hb_bira_spare_chk #(
    parameter int RAW = 6,
    parameter int DW  = 8,
    parameter int SR  = 1,
    parameter int SC  = 0
) (
    input wire clk,
    input wire rst_n,
    input wire sched_clr_p,
    input wire spare_clr_p,
    input wire rec_rows,
    input wire rec_cols,
    input wire [SR+SC-1:0] tab_valid,
    input wire [(SR+SC)*13-1:0] tab_target,
    input wire lane_cmp_valid_s1,
    input wire [DW-1:0] lane_cmp_bits_s1,
    input wire [RAW-1:0] lane_cmp_row_s1,
    input wire [SR+SC-1:0] spare_tested,
    input wire [2*(SR+SC)-1:0] spare_count,
    input wire [SR+SC-1:0] spare_more,
    input wire [2*(SR+SC)*13-1:0] spare_pos
);
  localparam int S = SR + SC;
  localparam int TW = 13;
  localparam int SETTLE = 8;

  // Test target of a free spare, the lowest values that no valid spare of its kind holds
  function automatic int test_target(int spare);
    int first = (spare < SR) ? 0 : SR;
    int last = (spare < SR) ? SR : S;
    int value = 0;
    bit used;
    for (int other = first; other <= spare; other++) begin
      if (tab_valid[other]) continue;
      for (int tries = 0; tries <= S; tries++) begin
        used = 0;
        for (int held = first; held < last; held++) begin
          if (tab_valid[held] && int'(tab_target[held*TW+:TW]) == value) used = 1;
        end
        if (used) value++;
      end
      if (other == spare) return value;
      value++;
    end
    return -1;
  endfunction

  function automatic bit held_by_column(int data_bit);
    for (int spare = SR; spare < S; spare++) begin
      if (tab_valid[spare] && int'(tab_target[spare*TW+:TW]) == data_bit) return 1;
    end
    return 0;
  endfunction

  // Reference records
  bit ref_tested_q[S];
  int ref_count_q[S];
  bit ref_more_q[S];
  int ref_pos_q[S][2];
  bit ref_tested[S];
  int ref_count[S];
  bit ref_more[S];
  int ref_pos[S][2];
  int quiet_q;
  int row;
  int position;
  bit seen;

  always_comb begin
    row = int'(lane_cmp_row_s1);
    position = 0;
    seen = 0;
    for (int spare = 0; spare < S; spare++) begin
      ref_tested[spare] = ref_tested_q[spare];
      ref_count[spare] = ref_count_q[spare];
      ref_more[spare] = ref_more_q[spare];
      ref_pos[spare] = ref_pos_q[spare];
      if (!tab_valid[spare] && ((spare < SR && rec_rows) || (spare >= SR && rec_cols))) begin
        ref_tested[spare] = 1;
        for (int data_bit = 0; data_bit < DW; data_bit++) begin
          if (spare < SR) begin
            if (!lane_cmp_valid_s1 || row != test_target(
                    spare
                ) || !lane_cmp_bits_s1[data_bit] || held_by_column(
                    data_bit
                ))
              continue;
            position = data_bit;
          end else begin
            if (!lane_cmp_valid_s1 || data_bit != test_target(spare) || !lane_cmp_bits_s1[data_bit])
              continue;
            position = row;
          end
          seen = 0;
          for (int item = 0; item < ref_count[spare]; item++) begin
            if (ref_pos[spare][item] == position) seen = 1;
          end
          if (seen) continue;
          if (ref_count[spare] < ((spare < SR) ? SC : SR)) begin
            ref_pos[spare][ref_count[spare]] = position;
            ref_count[spare]++;
          end else begin
            ref_more[spare] = 1;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int spare = 0; spare < S; spare++) begin
        ref_tested_q[spare] <= 0;
        ref_count_q[spare] <= 0;
        ref_more_q[spare] <= 0;
        ref_pos_q[spare] <= '{0, 0};
      end
      quiet_q <= 0;
    end else begin
      for (int spare = 0; spare < S; spare++) begin
        ref_tested_q[spare] <= (sched_clr_p || spare_clr_p) ? 0 : ref_tested[spare];
        ref_count_q[spare] <= (sched_clr_p || spare_clr_p) ? 0 : ref_count[spare];
        ref_more_q[spare] <= (sched_clr_p || spare_clr_p) ? 0 : ref_more[spare];
        ref_pos_q[spare] <= (sched_clr_p || spare_clr_p) ? '{0, 0} : ref_pos[spare];
      end
      quiet_q <= lane_cmp_valid_s1 ? 0 : (quiet_q < SETTLE ? quiet_q + 1 : quiet_q);
    end
  end

  // Once no read has been compared for a few cycles the records equal the reference
  logic [S-1:0] record_bad;

  always_comb begin
    record_bad = '0;
    for (int spare = 0; spare < S; spare++) begin
      if (spare_tested[spare] != ref_tested_q[spare] || spare_more[spare] != ref_more_q[spare] ||
          int'(spare_count[2*spare+:2]) != ref_count_q[spare])
        record_bad[spare] = 1'b1;
      for (int item = 0; item < 2; item++) begin
        if (item < ref_count_q[spare] &&
            int'(spare_pos[(2*spare+item)*TW+:TW]) != ref_pos_q[spare][item])
          record_bad[spare] = 1'b1;
      end
    end
  end

  a_records :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q >= SETTLE |-> record_bad == '0)
  else
    $error(
        "hb_bira_spare_chk: records of spares %b differ from the recording rules",
        $sampled(
            record_bad
        )
    );

endmodule
