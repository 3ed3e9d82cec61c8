// Unit test of hb_bira_spare on a 72-bit memory: random tables and random compare records in
// both spare-test passes, against the recording rules

module tb_bira_spare;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int LANE = 1;
  localparam int RAW = HB_MEM_RAW[16*LANE+:16];
  localparam int CAW = HB_MEM_CAW[16*LANE+:16];
  localparam int AW = HB_MEM_AW[16*LANE+:16];
  localparam int DW = HB_MEM_WIDTH[16*LANE+:16];
  localparam int SR = HB_SPARE_ROWS;
  localparam int SC = HB_SPARE_COLS;
  localparam int S = SR + SC;
  localparam int TW = HB_TARGET_W;
  localparam int TRIALS = 400;
  localparam int READS = 60;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic sched_clr_p;
  logic spare_clr_p;
  logic [1:0] spare_pass;
  logic lane_act;
  logic [S-1:0] tab_valid;
  logic [S*TW-1:0] tab_target;
  logic lane_cmp_valid_s1;
  logic [DW-1:0] lane_cmp_bits_s1;
  logic [AW-1:0] lane_cmp_addr_s1;
  logic spare_quiet;
  logic [S-1:0] spare_tested;
  logic [2*S-1:0] spare_count;
  logic [S-1:0] spare_more;
  logic [2*S*TW-1:0] spare_pos;
  logic [S-1:0] spare_flag;
  logic [S-1:0] image1_valid;
  logic [S*TW-1:0] image1_target;
  logic [S-1:0] image2_valid;
  logic [S*TW-1:0] image2_target;

  hb_bira_spare #(
      .LANE(LANE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_clr_p(sched_clr_p),
      .spare_clr_p(spare_clr_p),
      .spare_pass(spare_pass),
      .lane_act(lane_act),
      .tab_valid(tab_valid),
      .tab_target(tab_target),
      .lane_cmp_valid_s1(lane_cmp_valid_s1),
      .lane_cmp_bits_s1(lane_cmp_bits_s1),
      .lane_cmp_addr_s1(lane_cmp_addr_s1),
      .spare_quiet(spare_quiet),
      .spare_tested(spare_tested),
      .spare_count(spare_count),
      .spare_more(spare_more),
      .spare_pos(spare_pos),
      .spare_flag(spare_flag),
      .image1_valid(image1_valid),
      .image1_target(image1_target),
      .image2_valid(image2_valid),
      .image2_target(image2_target)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Expected state, kept as lists
  int target_of[S];
  bit tested[S];
  int positions[S][$];
  bit more[S];

  // Test targets by sorting: the free spares of a kind take the values not held by a valid
  // spare of that kind, smallest first
  task automatic plan_targets();
    for (int kind = 0; kind < 2; kind++) begin
      int first = kind == 0 ? 0 : SR;
      int last = kind == 0 ? SR : S;
      int open[$];
      for (int value = 0; value < 16; value++) begin
        bit held = 0;
        for (int spare = first; spare < last; spare++)
          if (tab_valid[spare] && int'(tab_target[spare*TW+:TW]) == value) held = 1;
        if (!held) open.push_back(value);
      end
      for (int spare = first; spare < last; spare++) begin
        target_of[spare] = -1;
        if (!tab_valid[spare]) target_of[spare] = open.pop_front();
      end
    end
  endtask

  function automatic void note(int spare, int position, int capacity);
    foreach (positions[spare][item]) if (positions[spare][item] == position) return;
    if (positions[spare].size() < capacity) positions[spare].push_back(position);
    else more[spare] = 1;
  endfunction

  // One read of a pass, on a row near the test rows and with a few failing bits, mostly near
  // the test columns
  task automatic read(input int pass);
    int row = ($urandom_range(3, 0) != 0) ? $urandom_range(2 * SR, 0) : $urandom_range(
        (1 << RAW) - 1, 0);
    logic [DW-1:0] bits = '0;
    int failing = ($urandom_range(5, 0) == 0) ? $urandom_range(5, 1) : 0;
    for (int item = 0; item < failing; item++)
      bits[($urandom_range(1, 0) != 0) ? $urandom_range(2 * SC + 1, 0) : $urandom_range(DW - 1, 0)] = 1'b1;
    lane_cmp_valid_s1 <= 1'b1;
    lane_cmp_bits_s1 <= bits;
    lane_cmp_addr_s1 <= AW'((row << CAW) | $urandom_range((1 << CAW) - 1, 0));
    for (int spare = 0; spare < S; spare++) begin
      if (tab_valid[spare]) continue;
      if (pass == 1 && spare < SR && row == target_of[spare]) begin
        for (int data_bit = 0; data_bit < DW; data_bit++) begin
          bit held = 0;
          for (int column = SR; column < S; column++)
            if (tab_valid[column] && int'(tab_target[column*TW+:TW]) == data_bit) held = 1;
          if (bits[data_bit] && !held) note(spare, data_bit, SC);
        end
      end
      if (pass == 2 && spare >= SR && bits[target_of[spare]]) note(spare, row, SR);
    end
    @(posedge clk);
    lane_cmp_valid_s1 <= 1'b0;
    if ($urandom_range(3, 0) == 0) @(posedge clk);
  endtask

  task automatic run_pass(input int pass);
    spare_pass <= 2'(pass);
    lane_act   <= 1'b1;
    @(posedge clk);
    for (int spare = 0; spare < S; spare++)
      if (!tab_valid[spare] && (pass == 1) == (spare < SR)) tested[spare] = 1;
    repeat (READS) read(pass);
    spare_pass <= 2'd0;
    lane_act   <= 1'b0;
    repeat (10) @(posedge clk);
  endtask

  // Coverage of the interesting records
  int full_records = 0;
  int exact_records = 0;
  int more_records = 0;
  int column_records = 0;

  task automatic compare(input string what);
    for (int spare = 0; spare < S; spare++) begin
      bit same = spare_tested[spare] == tested[spare] && spare_more[spare] == more[spare] &&
          int'(spare_count[2*spare+:2]) == positions[spare].size() &&
          spare_flag[spare] == (positions[spare].size() != 0);
      foreach (positions[spare][item])
        if (int'(spare_pos[(2*spare+item)*TW+:TW]) != positions[spare][item]) same = 0;
      check(same, $sformatf("%s: spare %0d record T%0d C%0d M%0d %p", what, spare,
                            spare_tested[spare], spare_count[2*spare+:2], spare_more[spare],
                            positions[spare]));
      if (positions[spare].size() == 2) full_records++;
      if (positions[spare].size() == 2 && !more[spare]) exact_records++;
      if (more[spare]) more_records++;
      if (spare >= SR && positions[spare].size() != 0) column_records++;
    end
  endtask

  // Images: table entries plus the test spares of the image's kind
  task automatic compare_images();
    for (int spare = 0; spare < S; spare++) begin
      bit row = spare < SR;
      int expect_target = tab_valid[spare] ? int'(tab_target[spare*TW+:TW]) : target_of[spare];
      check(image1_valid[spare] == (tab_valid[spare] || row) &&
                (!image1_valid[spare] || int'(image1_target[spare*TW+:TW]) == expect_target),
            $sformatf("image 1, spare %0d", spare));
      check(image2_valid[spare] == (tab_valid[spare] || !row) &&
                (!image2_valid[spare] || int'(image2_target[spare*TW+:TW]) == expect_target),
            $sformatf("image 2, spare %0d", spare));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    sched_clr_p = 1'b0;
    spare_clr_p = 1'b0;
    spare_pass = 2'd0;
    lane_act = 1'b0;
    tab_valid = '0;
    tab_target = '0;
    lane_cmp_valid_s1 = 1'b0;
    lane_cmp_bits_s1 = '0;
    lane_cmp_addr_s1 = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int trial = 0; trial < TRIALS; trial++) begin
      for (int spare = 0; spare < S; spare++) begin
        tab_valid[spare] <= $urandom_range(2, 0) == 0;
        tab_target[spare*TW+:TW] <= TW'((spare < SR) ? $urandom_range(3, 0) : $urandom_range(5, 0));
      end
      @(posedge clk);
      for (int spare = 0; spare < S; spare++) begin
        tested[spare] = 0;
        more[spare] = 0;
        positions[spare].delete();
      end
      plan_targets();
      if (trial % 2 == 0) spare_clr_p <= 1'b1;
      else sched_clr_p <= 1'b1;
      @(posedge clk);
      spare_clr_p <= 1'b0;
      sched_clr_p <= 1'b0;
      @(posedge clk);
      compare_images();
      check(!spare_quiet, "quiet only in a spare-test pass");
      run_pass(1);
      if (SC > 0) run_pass(2);
      compare($sformatf("trial %0d", trial));
    end

    check(full_records > 0 && exact_records > 0 && more_records > 0 &&
              (SC == 0 || column_records > 0),
          "records with two positions, with and without MORE, and on spare columns were seen");
    $display("records: %0d with two positions (%0d without MORE), %0d with MORE, %0d on spare columns",
             full_records, exact_records, more_records, column_records);
    $display("tb_bira_spare: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_bira_spare failed");
    $finish;
  end

endmodule
