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

  // Reference records, in the layout of the unit's outputs
  // The records change only in a recording pass, so we step the reference in the clocked
  // block alone and the compare below wakes only when a record moves.
  logic [S-1:0] ref_tested_q;
  logic [2*S-1:0] ref_count_q;
  logic [S-1:0] ref_more_q;
  logic [2*S*TW-1:0] ref_pos_q;
  logic [3:0] quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_tested_q <= '0;
      ref_count_q <= '0;
      ref_more_q <= '0;
      ref_pos_q <= '0;
      quiet_q <= '0;
    end else begin
      if (sched_clr_p || spare_clr_p) begin
        ref_tested_q <= '0;
        ref_count_q <= '0;
        ref_more_q <= '0;
        ref_pos_q <= '0;
      end else if (rec_rows || rec_cols) begin
        logic [S-1:0] tested;
        logic [2*S-1:0] counts;
        logic [S-1:0] more;
        logic [2*S*TW-1:0] positions;
        int row;
        int target;
        int count;
        int capacity;
        int position;
        bit seen;

        tested = ref_tested_q;
        counts = ref_count_q;
        more = ref_more_q;
        positions = ref_pos_q;
        row = int'(lane_cmp_row_s1);
        for (int spare = 0; spare < S; spare++) begin
          if (tab_valid[spare] || !((spare < SR) ? rec_rows : rec_cols)) continue;
          tested[spare] = 1'b1;
          if (!lane_cmp_valid_s1) continue;
          target = test_target(spare);
          if (spare < SR && row != target) continue;
          count = int'(counts[2*spare+:2]);
          capacity = (spare < SR) ? SC : SR;
          for (int data_bit = 0; data_bit < DW; data_bit++) begin
            if (!lane_cmp_bits_s1[data_bit]) continue;
            if (spare < SR) begin
              if (held_by_column(data_bit)) continue;
              position = data_bit;
            end else begin
              if (data_bit != target) continue;
              position = row;
            end
            seen = 0;
            for (int item = 0; item < count; item++) begin
              if (int'(positions[(2*spare+item)*TW+:TW]) == position) seen = 1;
            end
            if (seen) continue;
            if (count < capacity) begin
              positions[(2*spare+count)*TW+:TW] = TW'(position);
              count++;
            end else begin
              more[spare] = 1'b1;
            end
          end
          counts[2*spare+:2] = 2'(count);
        end
        ref_tested_q <= tested;
        ref_count_q <= counts;
        ref_more_q <= more;
        ref_pos_q <= positions;
      end
      if (lane_cmp_valid_s1) quiet_q <= '0;
      else if (int'(quiet_q) < SETTLE) quiet_q <= quiet_q + 1'b1;
    end
  end

  // Once no read has been compared for a few cycles the records equal the reference
  logic [S-1:0] record_bad;

  always_comb begin
    record_bad = '0;
    for (int spare = 0; spare < S; spare++) begin
      if (spare_tested[spare] != ref_tested_q[spare] || spare_more[spare] != ref_more_q[spare] ||
          spare_count[2*spare+:2] != ref_count_q[2*spare+:2])
        record_bad[spare] = 1'b1;
      for (int item = 0; item < 2; item++) begin
        if (item < int'(ref_count_q[2*spare+:2]) &&
            spare_pos[(2*spare+item)*TW+:TW] != ref_pos_q[(2*spare+item)*TW+:TW])
          record_bad[spare] = 1'b1;
      end
    end
  end

  a_records :
  assert property (@(posedge clk) disable iff (!rst_n) int'(quiet_q) >= SETTLE |-> record_bad == '0)
  else
    $error(
        "hb_bira_spare_chk: records of spares %b differ from the recording rules",
        $sampled(
            record_bad
        )
    );

endmodule
