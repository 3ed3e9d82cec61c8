// Front end of the lane analysis. A failing read is split against a copy of the spare table
// and registered, and a filter on that register drops it when the new spares or the store
// already cover each of its failing bits. The words that pass wait in a shift queue for the
// update step. A credit count holds the lane while the queue could not take every read
// still in flight.
module hb_bira_lane_queue (
    clk,
    rst_n,
    sched_bira_clr_p,
    bira_en,
    tab_valid,
    tab_target,
    old_col_bit,
    lane_read_p,
    lane_credit_clean,
    lane_credit_drop,
    lane_cmp_fail_s1,
    lane_cmp_bits_s1,
    lane_cmp_addr_s1,
    bira_nr_valid_q,
    bira_nr_row_q,
    bira_nc_valid_q,
    bira_nc_bit_q,
    bira_st_valid_q,
    bira_st_row_q,
    bira_st_bit_q,
    bira_unrep_q,
    step_s2_q,
    bira_accept_s1,
    bira_row_s1,
    bira_valid_s2,
    filter_push,
    filter_drop,
    bira_drop_q,
    queue_pop,
    queue_count_q,
    queue_head_valid_q,
    queue_head,
    bira_credit_q,
    bira_hold
);
  parameter integer RAW = 6;
  parameter integer CAW = 0;
  parameter integer AW = 6;
  parameter integer DW = 8;
  parameter integer BW = 3;
  parameter integer SPARE_ROWS = 1;
  parameter integer SPARE_COLS = 0;
  parameter integer DEPTH = 6;
  `include "hb_defs.vh"
  `include "hb_bira_params.vh"

  localparam integer TW = HB_TARGET_W;
  localparam integer CRW = (DEPTH < 16) ? 4 : 6;
  localparam integer QW = RAW + SR + SCV + KV + KV * BW + 1;

  input wire clk;
  input wire rst_n;
  input wire sched_bira_clr_p;
  input wire bira_en;
  input wire [S-1:0] tab_valid;
  input wire [S*TW-1:0] tab_target;
  input wire [SCV*BW-1:0] old_col_bit;
  input wire lane_read_p;
  input wire lane_credit_clean;
  input wire lane_credit_drop;
  input wire lane_cmp_fail_s1;
  input wire [DW-1:0] lane_cmp_bits_s1;
  input wire [AW-1:0] lane_cmp_addr_s1;
  input wire [SR-1:0] bira_nr_valid_q;
  input wire [SR*RAW-1:0] bira_nr_row_q;
  input wire [SCV-1:0] bira_nc_valid_q;
  input wire [SCV*BW-1:0] bira_nc_bit_q;
  input wire [EV-1:0] bira_st_valid_q;
  input wire [EV*RAW-1:0] bira_st_row_q;
  input wire [EV*BW-1:0] bira_st_bit_q;
  input wire bira_unrep_q;
  input wire step_s2_q;
  output wire bira_accept_s1;
  output wire [RAW-1:0] bira_row_s1;
  output reg bira_valid_s2;
  output wire filter_push;
  output wire filter_drop;
  output reg bira_drop_q;
  output wire queue_pop;
  output reg [CRW-1:0] queue_count_q;
  output reg queue_head_valid_q;
  output wire [QW-1:0] queue_head;
  output reg [CRW-1:0] bira_credit_q;
  output wire bira_hold;

  `include "hb_bira_funcs.vh"

  // Word split
  assign bira_accept_s1 = bira_en && lane_cmp_fail_s1 && !sched_bira_clr_p;
  assign bira_row_s1 = lane_cmp_addr_s1[AW-1:CAW];
  wire [SR-1:0] bira_elig_s1;
  wire [SCV-1:0] bira_ahit_s1;
  wire [KV-1:0] bira_cell_valid_s1;
  wire [KV*BW-1:0] bira_cell_bit_s1;
  wire bira_many_s1;

  generate
    if (CAW > 0) begin : g_col_part
      wire bira_col_unused = ^lane_cmp_addr_s1[CAW-1:0];
    end
  endgenerate

  // Table copy for the word split
  // The table changes only between passes, a broadcast or more before the next failing
  // read, so the split may see it a cycle late. That takes the table's fan-out off the path
  // into the split registers.
  reg [S-1:0] split_tab_valid_q;
  reg [S*TW-1:0] split_tab_target_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_tab_valid_q  <= {S{1'b0}};
      split_tab_target_q <= {S * TW{1'b0}};
    end else begin
      split_tab_valid_q  <= tab_valid;
      split_tab_target_q <= tab_target;
    end
  end

  hb_bira_word #(
      .RAW(RAW),
      .DW(DW),
      .BW(BW),
      .SPARE_ROWS(SR),
      .SPARE_COLS(SC)
  ) u_word (
      .tab_valid(split_tab_valid_q),
      .tab_target(split_tab_target_q),
      .word_row(bira_row_s1),
      .word_bits(lane_cmp_bits_s1),
      .word_elig(bira_elig_s1),
      .word_ahit(bira_ahit_s1),
      .word_cell_valid(bira_cell_valid_s1),
      .word_cell_bit(bira_cell_bit_s1),
      .word_many(bira_many_s1)
  );

  reg [RAW-1:0] bira_row_s2;
  reg [SR-1:0] bira_elig_s2;
  reg [SCV-1:0] bira_ahit_s2;
  reg [KV-1:0] bira_cell_valid_s2;
  reg [KV*BW-1:0] bira_cell_bit_s2;
  reg bira_many_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_valid_s2 <= 1'b0;
    end else begin
      bira_valid_s2 <= bira_accept_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_row_s2 <= {RAW{1'b0}};
      bira_elig_s2 <= {SR{1'b0}};
      bira_ahit_s2 <= {SCV{1'b0}};
      bira_cell_valid_s2 <= {KV{1'b0}};
      bira_cell_bit_s2 <= {KV * BW{1'b0}};
      bira_many_s2 <= 1'b0;
    end else if (bira_accept_s1) begin
      bira_row_s2 <= bira_row_s1;
      bira_elig_s2 <= bira_elig_s1;
      bira_ahit_s2 <= bira_ahit_s1;
      bira_cell_valid_s2 <= bira_cell_valid_s1;
      bira_cell_bit_s2 <= bira_cell_bit_s1;
      bira_many_s2 <= bira_many_s1;
    end
  end

  // Filter
  // Cells that are covered here stay covered, since spares are never given back and a
  // stored cell leaves the store only under a new spare, so the queue keeps only the rest.
  reg filter_row_new;
  reg [SCV-1:0] filter_ahit;
  reg [KV-1:0] filter_cell;
  reg filter_many;

  always @(*) begin : b_filter
    integer spare;
    integer item;
    integer entry;
    filter_row_new = 1'b0;
    for (spare = 0; spare < SR; spare = spare + 1) begin
      if (bira_nr_valid_q[spare] && bira_nr_row_q[spare*RAW+:RAW] == bira_row_s2)
        filter_row_new = 1'b1;
    end
    filter_ahit = {SCV{1'b0}};
    for (spare = 0; spare < SC; spare = spare + 1) begin
      filter_ahit[spare] = bira_ahit_s2[spare] &&
          !col_taken(bira_nc_valid_q, bira_nc_bit_q, old_col_bit[spare*BW+:BW]);
    end
    filter_cell = {KV{1'b0}};
    for (item = 0; item < K; item = item + 1) begin
      filter_cell[item] = bira_cell_valid_s2[item] && !filter_row_new &&
          !col_taken(bira_nc_valid_q, bira_nc_bit_q, bira_cell_bit_s2[item*BW+:BW]);
      for (entry = 0; entry < E; entry = entry + 1) begin
        if (bira_st_valid_q[entry] && bira_st_row_q[entry*RAW+:RAW] == bira_row_s2 &&
            bira_st_bit_q[entry*BW+:BW] == bira_cell_bit_s2[item*BW+:BW])
          filter_cell[item] = 1'b0;
      end
    end
    filter_many = bira_many_s2 && !filter_row_new;
  end

  assign filter_push = bira_valid_s2 && !bira_unrep_q && !sched_bira_clr_p &&
      ((filter_ahit != {SCV{1'b0}}) || (filter_cell != {KV{1'b0}}) || filter_many);
  assign filter_drop = bira_valid_s2 && !filter_push;

  // Queue
  // Entries shift toward the head, so the first stage always reads register 0.
  wire [QW-1:0] queue_in = {
    bira_row_s2, bira_elig_s2, filter_ahit, filter_cell, bira_cell_bit_s2, filter_many
  };
  reg [DEPTH*QW-1:0] queue_q;
  assign queue_pop = queue_head_valid_q && !step_s2_q;
  wire [CRW-1:0] queue_count_next = queue_count_q + {{(CRW - 1) {1'b0}}, filter_push} -
      {{(CRW - 1) {1'b0}}, queue_pop};

  // The head flag is a register of its own because every stage 1 term reads it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= {CRW{1'b0}};
      queue_head_valid_q <= 1'b0;
    end else if (sched_bira_clr_p) begin
      queue_count_q <= {CRW{1'b0}};
      queue_head_valid_q <= 1'b0;
    end else begin
      queue_count_q <= queue_count_next;
      queue_head_valid_q <= (queue_count_next != {CRW{1'b0}});
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_queue
      wire [QW-1:0] behind;
      if (slot + 1 < DEPTH) begin : g_shift
        assign behind = queue_q[(slot+1)*QW+:QW];
      end else begin : g_last
        assign behind = queue_q[slot*QW+:QW];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_q[slot*QW+:QW] <= {QW{1'b0}};
        end else if (queue_pop) begin
          queue_q[slot*QW+:QW] <= (filter_push && queue_count_q == slot + 1) ? queue_in : behind;
        end else if (filter_push && queue_count_q == slot) begin
          queue_q[slot*QW+:QW] <= queue_in;
        end
      end
    end
  endgenerate

  assign queue_head = queue_q[0+:QW];

  // Credits
  // Every read of the lane takes one at issue and gives it back on a clean compare, a drop
  // at the port, a filter drop (registered) or when its word leaves the queue.
  wire [CRW-1:0] credit_back = {{(CRW - 1) {1'b0}}, lane_credit_clean} +
      {{(CRW - 1) {1'b0}}, lane_credit_drop} + {{(CRW - 1) {1'b0}}, bira_drop_q} +
      {{(CRW - 1) {1'b0}}, queue_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_credit_q <= DEPTH[CRW-1:0];
      bira_drop_q   <= 1'b0;
    end else begin
      bira_drop_q <= filter_drop && !sched_bira_clr_p;
      if (!bira_en || sched_bira_clr_p) bira_credit_q <= DEPTH[CRW-1:0];
      else bira_credit_q <= bira_credit_q + credit_back - {{(CRW - 1) {1'b0}}, lane_read_p};
    end
  end

  assign bira_hold = bira_en && (bira_credit_q == {CRW{1'b0}});

endmodule
