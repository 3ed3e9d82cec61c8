// Lane part of the redundancy analysis. A failing read is split against the old spares,
// registered and filtered, and the words not yet covered wait in a queue. A two-stage
// update step takes them from the queue head and writes the new spares and the fail store,
// which are held here. The lane holds a read while the queue could not take the fails of
// that read and of every read still in flight.
module hb_bira_lane (
    clk,
    rst_n,
    sched_bira_clr_p,
    bira_en,
    tab_valid,
    tab_target,
    spare_flag,
    spare_more,
    lane_read_p,
    lane_credit_clean,
    lane_credit_drop,
    lane_cmp_fail_s1,
    lane_cmp_defer_s1,
    lane_cmp_bits_s1,
    lane_cmp_addr_s1,
    bira_hold,
    bira_busy,
    bira_fail,
    bira_defer,
    bira_unrep,
    bira_new_valid,
    bira_new_target,
    bira_store_valid,
    bira_store_row,
    bira_store_bit
);
  parameter integer LANE = 0;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"
  parameter integer RAW = HB_MEM_RAW[16*LANE+:16];
  parameter integer CAW = HB_MEM_CAW[16*LANE+:16];
  parameter integer AW = HB_MEM_AW[16*LANE+:16];
  parameter integer DW = HB_MEM_WIDTH[16*LANE+:16];
  parameter integer BW = HB_MEM_BW[16*LANE+:16];
  parameter integer STAGES = HB_MEM_STAGES[16*LANE+:16];
  parameter integer RLAT = HB_MEM_RLAT[16*LANE+:16];
  parameter integer SPARE_ROWS = HB_SPARE_ROWS;
  parameter integer SPARE_COLS = HB_SPARE_COLS;
  // A read returns its credit at the latest two cycles after its compare (the word register
  // and the registered filter drop), so this covers every read the lane has in flight.
  parameter integer DEPTH = 5 + 2 * STAGES + RLAT;
  `include "hb_bira_params.vh"

  localparam integer TW = HB_TARGET_W;
  localparam integer SBW = 7;
  localparam integer CRW = (DEPTH < 16) ? 4 : 6;
  localparam integer QW = RAW + SR + SCV + KV + KV * BW + 1;

  input wire clk;
  input wire rst_n;
  input wire sched_bira_clr_p;
  input wire bira_en;
  input wire [S-1:0] tab_valid;
  input wire [S*TW-1:0] tab_target;
  input wire [S-1:0] spare_flag;
  input wire [S-1:0] spare_more;
  input wire lane_read_p;
  input wire lane_credit_clean;
  input wire lane_credit_drop;
  input wire lane_cmp_fail_s1;
  input wire lane_cmp_defer_s1;
  input wire [DW-1:0] lane_cmp_bits_s1;
  input wire [AW-1:0] lane_cmp_addr_s1;
  output wire bira_hold;
  output wire bira_busy;
  output wire bira_fail;
  output wire bira_defer;
  output wire bira_unrep;
  output wire [S-1:0] bira_new_valid;
  output wire [S*TW-1:0] bira_new_target;
  output wire [EV-1:0] bira_store_valid;
  output wire [EV*TW-1:0] bira_store_row;
  output wire [EV*SBW-1:0] bira_store_bit;

  // Analysis state
  reg [SR-1:0] bira_nr_valid_q;
  reg [SR*RAW-1:0] bira_nr_row_q;
  reg [SCV-1:0] bira_nc_valid_q;
  reg [SCV*BW-1:0] bira_nc_bit_q;
  reg [EV-1:0] bira_st_valid_q;
  reg [EV*RAW-1:0] bira_st_row_q;
  reg [EV*BW-1:0] bira_st_bit_q;
  reg [EV*SR-1:0] bira_st_elig_q;
  reg bira_unrep_q;
  reg bira_fail_q;
  reg bira_defer_q;
  reg bira_recheck_q;

  // Spares of each kind
  wire [SR-1:0] flag_row = spare_flag[SR-1:0];
  wire [SR-1:0] more_row = spare_more[SR-1:0];
  wire [SCV-1:0] flag_col;
  wire [SCV-1:0] more_col;
  wire [SCV*BW-1:0] old_col_bit;

  genvar spare_index;
  generate
    if (SC > 0) begin : g_col_spares
      assign flag_col = spare_flag[S-1:SR];
      assign more_col = spare_more[S-1:SR];
      for (spare_index = 0; spare_index < SC; spare_index = spare_index + 1) begin : g_old
        assign old_col_bit[spare_index*BW+:BW] = tab_target[(SR+spare_index)*TW+:BW];
      end
    end else begin : g_no_col_spares
      assign flag_col = 1'b0;
      assign more_col = 1'b0;
      assign old_col_bit = {BW{1'b0}};
    end
  endgenerate

  wire [ SR-1:0] free_row = ~tab_valid[SR-1:0] & ~bira_nr_valid_q;
  wire [SCV-1:0] free_col;
  generate
    if (SC > 0) begin : g_free_col
      assign free_col = ~tab_valid[S-1:SR] & ~bira_nc_valid_q;
    end else begin : g_no_free_col
      assign free_col = 1'b0;
    end
  endgenerate

  // Front end and queue
  wire bira_accept_s1;
  wire [RAW-1:0] bira_row_s1;
  wire bira_valid_s2;
  wire filter_push;
  wire filter_drop;
  wire bira_drop_q;
  wire queue_pop;
  wire [CRW-1:0] queue_count_q;
  wire queue_head_valid_q;
  wire [QW-1:0] queue_head;
  wire [CRW-1:0] bira_credit_q;

  // Update step
  wire step_go;
  wire step_s2_q;
  wire [RAW-1:0] step_row_q;
  wire [SR-1:0] step_elig_q;
  wire [SR-1:0] step_row_grant_q;
  wire [SR*RAW-1:0] step_row_target;
  wire [SCV-1:0] col_grant;
  wire [SCV*BW-1:0] col_grant_target;
  wire [EV-1:0] drop;
  wire [EV-1:0] slot_fill;
  wire [EV*BW-1:0] slot_bit;
  wire [KV-1:0] cell_left;
  wire step_unrep;
  wire step_alloc;

  hb_bira_lane_queue #(
      .RAW(RAW),
      .CAW(CAW),
      .AW(AW),
      .DW(DW),
      .BW(BW),
      .SPARE_ROWS(SR),
      .SPARE_COLS(SC),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .sched_bira_clr_p(sched_bira_clr_p),
      .bira_en(bira_en),
      .tab_valid(tab_valid),
      .tab_target(tab_target),
      .old_col_bit(old_col_bit),
      .lane_read_p(lane_read_p),
      .lane_credit_clean(lane_credit_clean),
      .lane_credit_drop(lane_credit_drop),
      .lane_cmp_fail_s1(lane_cmp_fail_s1),
      .lane_cmp_bits_s1(lane_cmp_bits_s1),
      .lane_cmp_addr_s1(lane_cmp_addr_s1),
      .bira_nr_valid_q(bira_nr_valid_q),
      .bira_nr_row_q(bira_nr_row_q),
      .bira_nc_valid_q(bira_nc_valid_q),
      .bira_nc_bit_q(bira_nc_bit_q),
      .bira_st_valid_q(bira_st_valid_q),
      .bira_st_row_q(bira_st_row_q),
      .bira_st_bit_q(bira_st_bit_q),
      .bira_unrep_q(bira_unrep_q),
      .step_s2_q(step_s2_q),
      .bira_accept_s1(bira_accept_s1),
      .bira_row_s1(bira_row_s1),
      .bira_valid_s2(bira_valid_s2),
      .filter_push(filter_push),
      .filter_drop(filter_drop),
      .bira_drop_q(bira_drop_q),
      .queue_pop(queue_pop),
      .queue_count_q(queue_count_q),
      .queue_head_valid_q(queue_head_valid_q),
      .queue_head(queue_head),
      .bira_credit_q(bira_credit_q),
      .bira_hold(bira_hold)
  );

  hb_bira_lane_step #(
      .RAW(RAW),
      .BW(BW),
      .SPARE_ROWS(SR),
      .SPARE_COLS(SC)
  ) u_step (
      .clk(clk),
      .rst_n(rst_n),
      .sched_bira_clr_p(sched_bira_clr_p),
      .flag_row(flag_row),
      .more_row(more_row),
      .flag_col(flag_col),
      .more_col(more_col),
      .old_col_bit(old_col_bit),
      .free_row(free_row),
      .free_col(free_col),
      .queue_head_valid_q(queue_head_valid_q),
      .queue_head(queue_head),
      .bira_nr_valid_q(bira_nr_valid_q),
      .bira_nr_row_q(bira_nr_row_q),
      .bira_nc_valid_q(bira_nc_valid_q),
      .bira_nc_bit_q(bira_nc_bit_q),
      .bira_st_valid_q(bira_st_valid_q),
      .bira_st_row_q(bira_st_row_q),
      .bira_st_bit_q(bira_st_bit_q),
      .bira_st_elig_q(bira_st_elig_q),
      .bira_unrep_q(bira_unrep_q),
      .bira_recheck_q(bira_recheck_q),
      .step_go(step_go),
      .step_s2_q(step_s2_q),
      .step_row_q(step_row_q),
      .step_elig_q(step_elig_q),
      .step_row_grant_q(step_row_grant_q),
      .step_row_target(step_row_target),
      .col_grant(col_grant),
      .col_grant_target(col_grant_target),
      .drop(drop),
      .slot_fill(slot_fill),
      .slot_bit(slot_bit),
      .cell_left(cell_left),
      .step_unrep(step_unrep),
      .step_alloc(step_alloc)
  );

  // State
  // Only the second stage writes it, and it holds otherwise. After the pass the allocator
  // writes the new spares into the table and the free counts seen here drop, so a step
  // running on its own then would start taking spares again.
  always @(posedge clk or negedge rst_n) begin : b_state_spare
    integer state_entry;
    integer state_spare;
    if (!rst_n) begin
      bira_nr_valid_q <= {SR{1'b0}};
      bira_nr_row_q <= {SR * RAW{1'b0}};
      bira_nc_valid_q <= {SCV{1'b0}};
      bira_nc_bit_q <= {SCV * BW{1'b0}};
      bira_st_valid_q <= {EV{1'b0}};
      bira_st_row_q <= {EV * RAW{1'b0}};
      bira_st_bit_q <= {EV * BW{1'b0}};
      bira_st_elig_q <= {EV * SR{1'b0}};
      bira_unrep_q <= 1'b0;
      bira_recheck_q <= 1'b0;
    end else if (sched_bira_clr_p) begin
      bira_nr_valid_q <= {SR{1'b0}};
      bira_nc_valid_q <= {SCV{1'b0}};
      bira_st_valid_q <= {EV{1'b0}};
      bira_unrep_q <= 1'b0;
      bira_recheck_q <= 1'b0;
    end else if (bira_unrep_q) begin
      bira_recheck_q <= 1'b0;
    end else if (step_s2_q) begin
      // The step that finds no cover still writes, so its late result only sets the flag
      // and does not gate every state register. The allocator ignores the state of an
      // unrepairable lane, and the state holds from the next cycle on.
      bira_unrep_q <= step_unrep;
      // Each allocation lowers a free count, which can force a stored row in the next step
      bira_recheck_q <= step_alloc && !step_unrep;
      bira_nr_valid_q <= bira_nr_valid_q | step_row_grant_q;
      for (state_spare = 0; state_spare < SR; state_spare = state_spare + 1) begin
        if (step_row_grant_q[state_spare])
          bira_nr_row_q[state_spare*RAW+:RAW] <= step_row_target[state_spare*RAW+:RAW];
      end
      bira_nc_valid_q <= bira_nc_valid_q | col_grant;
      for (state_spare = 0; state_spare < SC; state_spare = state_spare + 1) begin
        if (col_grant[state_spare])
          bira_nc_bit_q[state_spare*BW+:BW] <= col_grant_target[state_spare*BW+:BW];
      end
      bira_st_valid_q <= (bira_st_valid_q & ~drop) | slot_fill;
      for (state_entry = 0; state_entry < E; state_entry = state_entry + 1) begin
        if (slot_fill[state_entry]) begin
          bira_st_row_q[state_entry*RAW+:RAW] <= step_row_q;
          bira_st_bit_q[state_entry*BW+:BW]   <= slot_bit[state_entry*BW+:BW];
          bira_st_elig_q[state_entry*SR+:SR]  <= step_elig_q;
        end
      end
    end else if (step_go) begin
      bira_recheck_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_fail_q <= 1'b0;
    end else if (sched_bira_clr_p) begin
      bira_fail_q <= 1'b0;
    end else if (bira_accept_s1) begin
      bira_fail_q <= 1'b1;
    end
  end

  // Deferred pair-read fails of the pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_defer_q <= 1'b0;
    end else if (sched_bira_clr_p) begin
      bira_defer_q <= 1'b0;
    end else if (bira_en && lane_cmp_defer_s1) begin
      bira_defer_q <= 1'b1;
    end
  end

  // Outputs
  assign bira_busy = bira_accept_s1 || bira_valid_s2 || queue_head_valid_q || step_s2_q ||
      bira_recheck_q;
  assign bira_fail = bira_fail_q;
  assign bira_defer = bira_defer_q;
  assign bira_unrep = bira_unrep_q;

  genvar out_index;
  generate
    for (out_index = 0; out_index < SR; out_index = out_index + 1) begin : g_new_row
      assign bira_new_valid[out_index] = bira_nr_valid_q[out_index];
      assign bira_new_target[out_index*TW+:TW] = {
        {(TW - RAW) {1'b0}}, bira_nr_row_q[out_index*RAW+:RAW]
      };
    end
    for (out_index = 0; out_index < SC; out_index = out_index + 1) begin : g_new_col
      assign bira_new_valid[SR+out_index] = bira_nc_valid_q[out_index];
      assign bira_new_target[(SR+out_index)*TW+:TW] = {
        {(TW - BW) {1'b0}}, bira_nc_bit_q[out_index*BW+:BW]
      };
    end
    if (E > 0) begin : g_store
      for (out_index = 0; out_index < E; out_index = out_index + 1) begin : g_entry
        assign bira_store_valid[out_index] = bira_st_valid_q[out_index];
        assign bira_store_row[out_index*TW+:TW] = {
          {(TW - RAW) {1'b0}}, bira_st_row_q[out_index*RAW+:RAW]
        };
        assign bira_store_bit[out_index*SBW+:SBW] = {
          {(SBW - BW) {1'b0}}, bira_st_bit_q[out_index*BW+:BW]
        };
      end
    end else begin : g_no_store
      assign bira_store_valid = 1'b0;
      assign bira_store_row   = {TW{1'b0}};
      assign bira_store_bit   = {SBW{1'b0}};
    end
  endgenerate

endmodule
