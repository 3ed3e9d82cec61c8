// Spare-test recorder of one lane. We give every free spare row the lowest row targets that no
// valid spare row uses, and every free spare column the lowest such bit indices, and offer
// the two test images built from them to the chain. In the pass of each image the failing
// reads that reach a test spare are reduced to positions (bit indices for a spare row, rows
// for a spare column), and each spare keeps up to the other kind's spare count of them.
module hb_bira_spare (
    clk,
    rst_n,
    sched_clr_p,
    spare_clr_p,
    spare_pass,
    lane_act,
    tab_valid,
    tab_target,
    lane_cmp_valid_s1,
    lane_cmp_bits_s1,
    lane_cmp_addr_s1,
    spare_quiet,
    spare_tested,
    spare_count,
    spare_more,
    spare_pos,
    spare_flag,
    image1_valid,
    image1_target,
    image2_valid,
    image2_target
);
  parameter integer LANE = 0;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"
  parameter integer RAW = HB_MEM_RAW[16*LANE+:16];
  parameter integer CAW = HB_MEM_CAW[16*LANE+:16];
  parameter integer AW = HB_MEM_AW[16*LANE+:16];
  parameter integer DW = HB_MEM_WIDTH[16*LANE+:16];
  parameter integer BW = HB_MEM_BW[16*LANE+:16];
  parameter integer SPARE_ROWS = HB_SPARE_ROWS;
  parameter integer SPARE_COLS = HB_SPARE_COLS;
  `include "hb_bira_params.vh"

  localparam integer TW = HB_TARGET_W;
  localparam integer ROW_CANDIDATES = 2 * SR;
  localparam integer COL_CANDIDATES = (SC > 0) ? 2 * SC : 1;
  localparam integer FOUND = 3;
  localparam [1:0] ROW_CAPACITY = SC[1:0];
  localparam [1:0] COL_CAPACITY = SR[1:0];
  localparam [1:0] PASS_ROWS = 2'd1;
  localparam [1:0] PASS_COLS = 2'd2;
  localparam integer LEAVES = 1 << BW;

  // Lowest set bit of a word as {any, index}, one two-way choice per level
  function automatic [BW:0] pick_lowest;
    input [DW-1:0] flags;
    reg [LEAVES*(BW+1)-1:0] nodes;
    reg [BW:0] low;
    reg [BW:0] high;
    integer width;
    integer node;
    begin
      for (node = 0; node < LEAVES; node = node + 1) begin
        nodes[node*(BW+1)+:BW+1] = {(node < DW) ? flags[node] : 1'b0, node[BW-1:0]};
      end
      for (width = LEAVES / 2; width >= 1; width = width / 2) begin
        for (node = 0; node < width; node = node + 1) begin
          low = nodes[2*node*(BW+1)+:BW+1];
          high = nodes[(2*node+1)*(BW+1)+:BW+1];
          nodes[node*(BW+1)+:BW+1] = {low[BW] | high[BW], low[BW] ? low[BW-1:0] : high[BW-1:0]};
        end
      end
      pick_lowest = nodes[0+:BW+1];
    end
  endfunction

  input wire clk;
  input wire rst_n;
  input wire sched_clr_p;
  input wire spare_clr_p;
  input wire [1:0] spare_pass;
  input wire lane_act;
  input wire [S-1:0] tab_valid;
  input wire [S*TW-1:0] tab_target;
  input wire lane_cmp_valid_s1;
  input wire [DW-1:0] lane_cmp_bits_s1;
  input wire [AW-1:0] lane_cmp_addr_s1;
  output wire spare_quiet;
  output wire [S-1:0] spare_tested;
  output wire [2*S-1:0] spare_count;
  output wire [S-1:0] spare_more;
  output wire [2*S*TW-1:0] spare_pos;
  output wire [S-1:0] spare_flag;
  output wire [S-1:0] image1_valid;
  output wire [S*TW-1:0] image1_target;
  output wire [S-1:0] image2_valid;
  output wire [S*TW-1:0] image2_target;

  // Test targets
  reg [S*TW-1:0] test_target;
  reg [ROW_CANDIDATES-1:0] row_open;
  reg [COL_CANDIDATES-1:0] col_open;
  reg row_taken;
  reg col_taken;

  always @(*) begin : b_row_spare
    integer col_value;
    integer col_other;
    integer col_spare;
    integer row_value;
    integer row_other;
    integer row_spare;
    test_target = {S * TW{1'b0}};

    row_open = {ROW_CANDIDATES{1'b1}};
    for (row_value = 0; row_value < ROW_CANDIDATES; row_value = row_value + 1) begin
      for (row_other = 0; row_other < SR; row_other = row_other + 1) begin
        if (tab_valid[row_other] && tab_target[row_other*TW+:TW] == row_value[TW-1:0])
          row_open[row_value] = 1'b0;
      end
    end
    for (row_spare = 0; row_spare < SR; row_spare = row_spare + 1) begin
      row_taken = 1'b0;
      for (row_value = 0; row_value < ROW_CANDIDATES; row_value = row_value + 1) begin
        if (!tab_valid[row_spare] && !row_taken && row_open[row_value]) begin
          test_target[row_spare*TW+:TW] = row_value[TW-1:0];
          row_open[row_value] = 1'b0;
          row_taken = 1'b1;
        end
      end
    end

    col_open = {COL_CANDIDATES{1'b1}};
    for (col_value = 0; col_value < COL_CANDIDATES; col_value = col_value + 1) begin
      for (col_other = SR; col_other < S; col_other = col_other + 1) begin
        if (tab_valid[col_other] && tab_target[col_other*TW+:TW] == col_value[TW-1:0])
          col_open[col_value] = 1'b0;
      end
    end
    for (col_spare = SR; col_spare < S; col_spare = col_spare + 1) begin
      col_taken = 1'b0;
      for (col_value = 0; col_value < COL_CANDIDATES; col_value = col_value + 1) begin
        if (!tab_valid[col_spare] && !col_taken && col_open[col_value]) begin
          test_target[col_spare*TW+:TW] = col_value[TW-1:0];
          col_open[col_value] = 1'b0;
          col_taken = 1'b1;
        end
      end
    end
  end

  // Images and the bits behind valid spare columns
  reg [S-1:0] image1_valid_q;
  reg [S*TW-1:0] image1_target_q;
  reg [S-1:0] image2_valid_q;
  reg [S*TW-1:0] image2_target_q;
  reg [S*TW-1:0] test_target_q;
  reg [S-1:0] free_q;
  reg [DW-1:0] held_bits_q;

  always @(posedge clk or negedge rst_n) begin : b_image_spare
    integer held_bit;
    integer held_spare;
    integer image_spare;
    if (!rst_n) begin
      image1_valid_q <= {S{1'b0}};
      image1_target_q <= {S * TW{1'b0}};
      image2_valid_q <= {S{1'b0}};
      image2_target_q <= {S * TW{1'b0}};
      test_target_q <= {S * TW{1'b0}};
      free_q <= {S{1'b0}};
      held_bits_q <= {DW{1'b0}};
    end else begin
      test_target_q <= test_target;
      free_q <= ~tab_valid;
      for (image_spare = 0; image_spare < S; image_spare = image_spare + 1) begin
        if (image_spare < SR) begin
          image1_valid_q[image_spare] <= 1'b1;
          image1_target_q[image_spare*TW+:TW] <= tab_valid[image_spare] ?
              tab_target[image_spare*TW+:TW] : test_target[image_spare*TW+:TW];
          image2_valid_q[image_spare] <= tab_valid[image_spare];
          image2_target_q[image_spare*TW+:TW] <= tab_target[image_spare*TW+:TW];
        end else begin
          image1_valid_q[image_spare] <= tab_valid[image_spare];
          image1_target_q[image_spare*TW+:TW] <= tab_target[image_spare*TW+:TW];
          image2_valid_q[image_spare] <= 1'b1;
          image2_target_q[image_spare*TW+:TW] <= tab_valid[image_spare] ?
              tab_target[image_spare*TW+:TW] : test_target[image_spare*TW+:TW];
        end
      end

      held_bits_q <= {DW{1'b0}};
      for (held_spare = SR; held_spare < S; held_spare = held_spare + 1) begin
        for (held_bit = 0; held_bit < DW; held_bit = held_bit + 1) begin
          if (tab_valid[held_spare] && tab_target[held_spare*TW+:TW] == held_bit[TW-1:0])
            held_bits_q[held_bit] <= 1'b1;
        end
      end
    end
  end

  // Pass controls
  reg [1:0] pass_s0;
  reg act_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_s0 <= 2'd0;
      act_s0  <= 1'b0;
    end else begin
      pass_s0 <= spare_pass;
      act_s0  <= lane_act;
    end
  end

  wire rec_rows = act_s0 && (pass_s0 == PASS_ROWS);
  wire rec_cols = act_s0 && (pass_s0 == PASS_COLS);
  wire rec_clear = sched_clr_p || spare_clr_p;

  // Reads that reach a test spare
  wire [RAW-1:0] cmp_row_s1 = lane_cmp_addr_s1[AW-1:CAW];
  wire [TW-1:0] cmp_row_wide_s1 = {{(TW - RAW) {1'b0}}, cmp_row_s1};
  reg [SR-1:0] row_hit_s1;
  reg [SCV-1:0] col_hit_s1;

  generate
    if (CAW > 0) begin : g_col_part
      wire cmp_col_unused = ^lane_cmp_addr_s1[CAW-1:0];
    end
  endgenerate

  always @(*) begin : b_hit_spare
    integer hit_bit;
    integer hit_spare;
    row_hit_s1 = {SR{1'b0}};
    col_hit_s1 = {SCV{1'b0}};
    for (hit_spare = 0; hit_spare < SR; hit_spare = hit_spare + 1) begin
      row_hit_s1[hit_spare] = lane_cmp_valid_s1 && rec_rows && free_q[hit_spare] &&
          (cmp_row_wide_s1 == test_target_q[hit_spare*TW+:TW]);
    end
    for (hit_spare = 0; hit_spare < SC; hit_spare = hit_spare + 1) begin
      for (hit_bit = 0; hit_bit < DW; hit_bit = hit_bit + 1) begin
        if (lane_cmp_valid_s1 && rec_cols && free_q[SR+hit_spare] &&
            (test_target_q[(SR+hit_spare)*TW+:TW] == hit_bit[TW-1:0]) && lane_cmp_bits_s1[hit_bit])
          col_hit_s1[hit_spare] = 1'b1;
      end
    end
  end

  reg [SCV-1:0] col_hit_s2;
  reg [ TW-1:0] col_row_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_hit_s2 <= {SCV{1'b0}};
      col_row_s2 <= {TW{1'b0}};
    end else begin
      col_hit_s2 <= col_hit_s1;
      col_row_s2 <= cmp_row_wide_s1;
    end
  end

  // Lowest failing bits of a spare-row word
  // One bit is taken per stage, so no stage holds more than one priority chain. Three bits
  // are enough for a capacity of two: with more failing bits than that, at least one new
  // bit is left over whatever the record already holds.
  reg [SR-1:0] find_hit_q[0:FOUND];
  reg [DW-1:0] find_left_q[0:FOUND];
  reg [FOUND*BW-1:0] find_bit_q[0:FOUND];
  reg [FOUND-1:0] find_ok_q[0:FOUND];
  reg [BW-1:0] find_lowest[0:FOUND-1];
  reg [DW-1:0] find_next[0:FOUND-1];
  reg [FOUND-1:0] find_any;
  reg [BW:0] find_pick;

  // The lowest bit comes from a pick tree and the bits left are all but that one. A scan
  // across the word, or a prefix OR, was rebuilt by synthesis as one chain of the word.
  always @(*) begin : b_find_stage
    integer find_index;
    integer find_stage;
    find_any = {FOUND{1'b0}};
    for (find_stage = 0; find_stage < FOUND; find_stage = find_stage + 1) begin
      find_pick = pick_lowest(find_left_q[find_stage]);
      find_lowest[find_stage] = find_pick[BW-1:0];
      find_any[find_stage] = find_pick[BW];
      for (find_index = 0; find_index < DW; find_index = find_index + 1) begin
        find_next[find_stage][find_index] = find_left_q[find_stage][find_index] &
            (find_pick[BW-1:0] != find_index[BW-1:0]);
      end
    end
  end


  always @(posedge clk or negedge rst_n) begin : b_pipe_stage
    integer pipe_stage;
    if (!rst_n) begin
      for (pipe_stage = 0; pipe_stage <= FOUND; pipe_stage = pipe_stage + 1) begin
        find_hit_q[pipe_stage]  <= {SR{1'b0}};
        find_left_q[pipe_stage] <= {DW{1'b0}};
        find_bit_q[pipe_stage]  <= {FOUND * BW{1'b0}};
        find_ok_q[pipe_stage]   <= {FOUND{1'b0}};
      end
    end else begin
      find_hit_q[0]  <= row_hit_s1 & {SR{|(lane_cmp_bits_s1 & ~held_bits_q)}};
      find_left_q[0] <= lane_cmp_bits_s1 & ~held_bits_q;
      find_bit_q[0]  <= {FOUND * BW{1'b0}};
      find_ok_q[0]   <= {FOUND{1'b0}};
      for (pipe_stage = 1; pipe_stage <= FOUND; pipe_stage = pipe_stage + 1) begin
        find_hit_q[pipe_stage] <= find_hit_q[pipe_stage-1];
        find_bit_q[pipe_stage] <= find_bit_q[pipe_stage-1];
        find_ok_q[pipe_stage] <= find_ok_q[pipe_stage-1];
        find_bit_q[pipe_stage][(pipe_stage-1)*BW+:BW] <= find_lowest[pipe_stage-1];
        find_ok_q[pipe_stage][pipe_stage-1] <= find_any[pipe_stage-1];
        find_left_q[pipe_stage] <= find_next[pipe_stage-1];
      end
    end
  end

  wire [SR-1:0] word_hit = find_hit_q[FOUND];
  wire [FOUND*BW-1:0] word_bit = find_bit_q[FOUND];
  wire [FOUND-1:0] word_ok = find_ok_q[FOUND];
  wire word_over = |find_left_q[FOUND];

  // Records
  reg [S-1:0] tested_q;
  reg [2*S-1:0] count_q;
  reg [S-1:0] more_q;
  reg [2*S*TW-1:0] pos_q;
  reg [S-1:0] tested_next;
  reg [2*S-1:0] count_next;
  reg [S-1:0] more_next;
  reg [2*S*TW-1:0] pos_next;
  reg [1:0] rec_count;
  reg rec_more;
  reg [2*TW-1:0] rec_pos;
  reg rec_known;
  reg [TW-1:0] rec_new;

  always @(*) begin : b_rec_spare
    integer rec_item;
    integer rec_spare;
    tested_next = tested_q;
    count_next = count_q;
    more_next = more_q;
    pos_next = pos_q;
    rec_known = 1'b0;
    rec_new = {TW{1'b0}};
    for (rec_spare = 0; rec_spare < S; rec_spare = rec_spare + 1) begin
      rec_count = count_q[2*rec_spare+:2];
      rec_more  = more_q[rec_spare];
      rec_pos   = pos_q[2*rec_spare*TW+:2*TW];

      if (rec_spare < SR) begin
        if (rec_rows && free_q[rec_spare]) tested_next[rec_spare] = 1'b1;
        if (word_hit[rec_spare]) begin
          // Each candidate is checked against the record as it was, because the candidates
          // of one word are distinct bits
          for (rec_item = 0; rec_item < FOUND; rec_item = rec_item + 1) begin
            rec_new = {{(TW - BW) {1'b0}}, word_bit[rec_item*BW+:BW]};
            rec_known = (count_q[2*rec_spare+:2] >= 2'd1 && pos_q[2*rec_spare*TW+:TW] == rec_new) ||
                (count_q[2*rec_spare+:2] >= 2'd2 && pos_q[(2*rec_spare+1)*TW+:TW] == rec_new);
            if (word_ok[rec_item] && !rec_known) begin
              if (rec_count != ROW_CAPACITY) begin
                rec_pos[rec_count[0]*TW+:TW] = rec_new;
                rec_count = rec_count + 2'd1;
              end else begin
                rec_more = 1'b1;
              end
            end
          end
          if (word_over) rec_more = 1'b1;
        end
      end else begin
        if (rec_cols && free_q[rec_spare]) tested_next[rec_spare] = 1'b1;
        if (col_hit_s2[rec_spare-SR]) begin
          rec_known = (rec_count >= 2'd1 && rec_pos[0+:TW] == col_row_s2) ||
              (rec_count >= 2'd2 && rec_pos[TW+:TW] == col_row_s2);
          if (!rec_known) begin
            if (rec_count != COL_CAPACITY) begin
              rec_pos[rec_count[0]*TW+:TW] = col_row_s2;
              rec_count = rec_count + 2'd1;
            end else begin
              rec_more = 1'b1;
            end
          end
        end
      end

      count_next[2*rec_spare+:2] = rec_count;
      more_next[rec_spare] = rec_more;
      pos_next[2*rec_spare*TW+:2*TW] = rec_pos;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tested_q <= {S{1'b0}};
      count_q <= {2 * S{1'b0}};
      more_q <= {S{1'b0}};
      pos_q <= {2 * S * TW{1'b0}};
    end else if (rec_clear) begin
      tested_q <= {S{1'b0}};
      count_q <= {2 * S{1'b0}};
      more_q <= {S{1'b0}};
      pos_q <= {2 * S * TW{1'b0}};
    end else begin
      tested_q <= tested_next;
      count_q <= count_next;
      more_q <= more_next;
      pos_q <= pos_next;
    end
  end

  assign spare_quiet = pass_s0 != 2'd0;
  assign spare_tested = tested_q;
  assign spare_count = count_q;
  assign spare_more = more_q;
  assign spare_pos = pos_q;
  assign image1_valid = image1_valid_q;
  assign image1_target = image1_target_q;
  assign image2_valid = image2_valid_q;
  assign image2_target = image2_target_q;

  genvar flag_spare;
  generate
    for (flag_spare = 0; flag_spare < S; flag_spare = flag_spare + 1) begin : g_flag
      assign spare_flag[flag_spare] = count_q[2*flag_spare+:2] != 2'd0;
    end
  endgenerate

endmodule
