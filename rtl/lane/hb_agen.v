// Address generator of one lane. It sweeps this memory's physical rows and column positions
// for the current element and loads one operation per cycle into the issue register,
// repeating the operation list at each address as often as the hammer count asks. We count
// rows and columns up from zero in every mode and apply the direction only when mapping the
// counts to a physical address, so the counters are always cleared between elements and the
// first address of an element needs no load cycle. On a two-port memory a pair also
// issues the partner's coordinates and pin address beside the current word's.
module hb_agen (
    clk,
    rst_n,
    lane_bc_start_s0,
    lane_bc_tag_s0,
    lane_bc_abort_s0,
    lane_act_s0,
    lane_bc_ops_s0,
    lane_bc_nops_s0,
    lane_bc_pair_s0,
    lane_bc_dir_s0,
    lane_bc_order_s0,
    lane_bc_amode_s0,
    lane_bc_hammer_s0,
    lane_bc_iter_s0,
    lane_bc_has_below_s0,
    lane_bc_has_above_s0,
    lane_bc_past_rows_s0,
    lane_bc_skip_s0,
    lane_log_live_s0,
    lane_credit_free_s0,
    lane_credit_ret_s0,
    lane_credit_clean,
    lane_credit_drop,
    lane_bira_hold,
    agen_valid_s1,
    agen_rd_s1,
    agen_wr_s1,
    agen_cw_s1,
    agen_inv_s1,
    agen_op_s1,
    agen_row_s1,
    agen_col_s1,
    agen_addr_s1,
    agen_pair_s1,
    agen_pform_s1,
    agen_paddr_s1,
    agen_load_s0,
    agen_row_s0,
    agen_col_s0,
    agen_inv_s0,
    agen_prow_s0,
    agen_pcol_s0,
    agen_pinv_s0,
    agen_busy,
    agen_tag,
    agen_hold,
    agen_read_p,
    agen_begin_p,
    agen_end_p,
    agen_stop_p,
    agen_row_pos,
    agen_col_pos
);
  parameter integer ROWS = 64;
  parameter integer CMUX = 1;
  parameter integer RAW = 6;
  parameter integer CAW = 0;
  parameter integer AW = 6;
  parameter integer RLAT = 1;
  parameter integer TWO_PORT = 0;
  parameter [63:0] APERM = 64'hFEDC_BA98_7654_3210;
  parameter [15:0] AINV = 16'd0;
  `include "hb_defs.vh"

  localparam integer COUNT_W = 16;
  localparam integer CREDIT_W = HB_LS_COUNT_W;
  localparam integer COL_W = (CAW > 0) ? CAW : 1;
  localparam integer ROW_LAST = ROWS - 1;

  // Partner row check: a row value plus a constant bias plus PROW below ROWS, as one
  // compare with a constant per PROW value
  function below;
    input [RAW-1:0] value;
    input integer limit;
    begin
      below = (limit > 0) && ({{(32 - RAW) {1'b0}}, value} < $unsigned(limit));
    end
  endfunction

  function partner_fits;
    input [RAW-1:0] value;
    input [HB_EL_PROW_W-1:0] offset;
    input integer bias;
    begin
      case (offset)
        2'd0: partner_fits = below(value, ROWS - bias);
        2'd1: partner_fits = below(value, ROWS - bias - 1);
        2'd2: partner_fits = below(value, ROWS - bias - 2);
        default: partner_fits = below(value, ROWS - bias - 3);
      endcase
    end
  endfunction

  // Partner row check at one row count of the element. A down sweep's row is ROWS - 1 minus
  // the count, so its partner exists once the count reaches PROW. The neighbor mode visits
  // its first wordline at count 0 and the other one, if any, at count 1.
  function partner_in_rows;
    input [RAW-1:0] count;
    input [HB_EL_PROW_W-1:0] offset;
    input dir;
    input sweep;
    input neighbors;
    input above_first;
    input [RAW-1:0] target;
    reg above;
    begin
      above = count[0] ^ above_first;
      if (sweep && dir) begin
        partner_in_rows = ({{(32 - RAW) {1'b0}}, count} >= {{(32 - HB_EL_PROW_W) {1'b0}}, offset});
      end else if (sweep) begin
        partner_in_rows = partner_fits(count, offset, 0);
      end else if (neighbors) begin
        partner_in_rows = above ? partner_fits(target, offset, 1) :
            partner_fits(target, offset, -1);
      end else begin
        partner_in_rows = partner_fits(target, offset, 0);
      end
    end
  endfunction

  // Slot phases of one operation
  localparam [1:0] PH_OP = 2'd0;
  localparam [1:0] PH_GAP = 2'd1;
  localparam [1:0] PH_CW = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire lane_bc_start_s0;
  input wire lane_bc_tag_s0;
  input wire lane_bc_abort_s0;
  input wire lane_act_s0;
  input wire [HB_EL_OPS_W-1:0] lane_bc_ops_s0;
  input wire [HB_EL_NOPS_W-1:0] lane_bc_nops_s0;
  input wire [HB_PAIR_W-1:0] lane_bc_pair_s0;
  input wire lane_bc_dir_s0;
  input wire lane_bc_order_s0;
  input wire [HB_EL_AMODE_W-1:0] lane_bc_amode_s0;
  input wire [COUNT_W-1:0] lane_bc_hammer_s0;
  input wire [COUNT_W-1:0] lane_bc_iter_s0;
  input wire lane_bc_has_below_s0;
  input wire lane_bc_has_above_s0;
  input wire lane_bc_past_rows_s0;
  input wire lane_bc_skip_s0;
  input wire lane_log_live_s0;
  input wire [CREDIT_W-1:0] lane_credit_free_s0;
  input wire lane_credit_ret_s0;
  input wire lane_credit_clean;
  input wire lane_credit_drop;
  input wire lane_bira_hold;
  output reg agen_valid_s1;
  output reg agen_rd_s1;
  output reg agen_wr_s1;
  output reg agen_cw_s1;
  output reg agen_inv_s1;
  output reg [HB_EL_NOPS_W-1:0] agen_op_s1;
  output reg [RAW-1:0] agen_row_s1;
  output reg [COL_W-1:0] agen_col_s1;
  output wire [AW-1:0] agen_addr_s1;
  output wire agen_pair_s1;
  output wire agen_pform_s1;
  output wire [AW-1:0] agen_paddr_s1;
  output wire agen_load_s0;
  output wire [RAW-1:0] agen_row_s0;
  output wire [COL_W-1:0] agen_col_s0;
  output wire agen_inv_s0;
  output wire [RAW-1:0] agen_prow_s0;
  output wire [COL_W-1:0] agen_pcol_s0;
  output wire agen_pinv_s0;
  output reg agen_busy;
  output reg agen_tag;
  output reg agen_hold;
  output wire agen_read_p;
  output wire agen_begin_p;
  output wire agen_end_p;
  output wire agen_stop_p;
  output wire [RAW-1:0] agen_row_pos;
  output wire [COL_W-1:0] agen_col_pos;

  reg [RAW-1:0] agen_row_count;
  reg [COL_W-1:0] agen_col_count;
  reg [HB_EL_NOPS_W-1:0] agen_op_index;
  reg [COUNT_W-1:0] agen_hammer_count;
  reg [1:0] agen_phase;
  reg [CREDIT_W-1:0] agen_credit_q;

  // Element exclusion
  wire amode_all = (lane_bc_amode_s0 != HB_AMODE_WL) && (lane_bc_amode_s0 != HB_AMODE_NBR);
  wire amode_nbr = (lane_bc_amode_s0 == HB_AMODE_NBR);
  // The lane compares the target wordline with the rows when it takes the element, which
  // keeps the compares out of the issue cycle that the data generator also needs.
  wire iter_past_rows = lane_bc_past_rows_s0;
  wire has_below = lane_bc_has_below_s0;
  wire has_above = lane_bc_has_above_s0;
  wire agen_iter_unused = ^lane_bc_iter_s0[COUNT_W-1:RAW];
  wire wordline_excluded = !amode_all && (iter_past_rows || (amode_nbr && !has_below && !has_above));
  wire elem_skip = !lane_act_s0 || lane_bc_abort_s0 || lane_bc_skip_s0 || wordline_excluded;
  wire elem_begin = lane_bc_start_s0 && !elem_skip;
  wire elem_live = agen_busy || elem_begin;

  // Target wordlines in visiting order
  wire [RAW-1:0] wordline = lane_bc_iter_s0[RAW-1:0];
  wire [RAW-1:0] wordline_below = wordline - 1'b1;
  wire [RAW-1:0] wordline_above = wordline + 1'b1;
  wire nbr_both = amode_nbr && has_below && has_above;
  reg [RAW-1:0] wordline_first;
  reg [RAW-1:0] wordline_second;

  always @(*) begin
    wordline_first  = wordline;
    wordline_second = wordline;
    if (amode_nbr) begin
      if (nbr_both) begin
        wordline_first  = lane_bc_dir_s0 ? wordline_above : wordline_below;
        wordline_second = lane_bc_dir_s0 ? wordline_below : wordline_above;
      end else if (has_below) begin
        wordline_first = wordline_below;
      end else begin
        wordline_first = wordline_above;
      end
    end
  end

  // Physical address of the counts, and the next counts
  // The in-field restore walks its addresses through the same map
  wire [RAW-1:0] row_limit = amode_all ? ROW_LAST[RAW-1:0] : {{(RAW - 1) {1'b0}}, nbr_both};
  wire col_fast = lane_bc_order_s0 && amode_all;
  wire [RAW-1:0] row_sweep;
  wire [COL_W-1:0] col_phys;
  wire row_last;
  wire col_last;
  wire [RAW-1:0] row_next;
  wire [COL_W-1:0] col_next;

  hb_addr_map #(
      .ROWS(ROWS),
      .CMUX(CMUX),
      .RAW (RAW),
      .CAW (CAW)
  ) u_map (
      .map_row_count(agen_row_count),
      .map_col_count(agen_col_count),
      .map_row_end(row_limit),
      .map_dir(lane_bc_dir_s0),
      .map_col_fast(col_fast),
      .map_row_phys(row_sweep),
      .map_col_phys(col_phys),
      .map_row_last(row_last),
      .map_col_last(col_last),
      .map_row_next(row_next),
      .map_col_next(col_next)
  );

  wire [RAW-1:0] row_wordline = agen_row_count[0] ? wordline_second : wordline_first;
  wire [RAW-1:0] row_phys = amode_all ? row_sweep : row_wordline;

  // Pair fields
  wire [HB_EL_PROW_W-1:0] pair_prow = lane_bc_pair_s0[HB_PAIR_PROW_LSB+:HB_EL_PROW_W];
  wire pair_pcol = lane_bc_pair_s0[HB_PAIR_PCOL_BIT];
  wire pair_ppol = lane_bc_pair_s0[HB_PAIR_PPOL_BIT];
  wire pair_spol = lane_bc_pair_s0[HB_PAIR_SPOL_BIT];
  wire pair_second;

  // Current operation
  // The inv bit of a pair is its form: 0 reads here and writes the partner, 1 the reverse.
  // A read or write of the partner happens only with the secondary access, so a pair that
  // loses it is a plain access of the current word and its missing read takes no credit.
  wire [HB_OP_W-1:0] op_code = lane_bc_ops_s0[HB_OP_W*agen_op_index+:HB_OP_W];
  wire [1:0] op_kind = op_code[HB_OP_W-1:1];
  wire op_inv = op_code[0];
  wire op_pair = (op_kind == HB_OPK_PAIR);
  wire op_pol = op_pair ? pair_ppol : op_inv;
  wire op_reads = (op_kind == HB_OPK_R) || (op_kind == HB_OPK_RWC) ||
      (op_pair && (!op_inv || pair_second));
  wire op_writes = (op_kind == HB_OPK_W) || (op_pair && (op_inv || pair_second));
  wire op_boundary = elem_live && (agen_phase == PH_OP) && !lane_bc_abort_s0;
  wire credit_out = lane_log_live_s0 && (agen_credit_q == {CREDIT_W{1'b0}});
  wire log_hold = op_boundary && op_reads && credit_out;
  wire credit_hold = op_boundary && op_reads && (credit_out || lane_bira_hold);
  wire op_slot = op_boundary && !credit_hold;
  wire abort_stop = agen_busy && (agen_phase == PH_OP) && lane_bc_abort_s0;
  wire issue_rwc = op_slot && (op_kind == HB_OPK_RWC);
  wire issue_cw = agen_busy && (agen_phase == PH_CW);
  wire op_done = (op_slot && !issue_rwc) || issue_cw;

  // The data generator registers its word from the operation being issued
  assign agen_load_s0 = op_slot;
  assign agen_row_s0  = row_phys;
  assign agen_col_s0  = col_phys;
  assign agen_inv_s0  = op_pol;

  // Stepping
  wire last_op = (agen_op_index == lane_bc_nops_s0);
  wire last_hammer = (agen_hammer_count >= lane_bc_hammer_s0);
  wire addr_step = op_done && last_op && last_hammer;
  wire elem_end = addr_step && row_last && col_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agen_valid_s1 <= 1'b0;
      agen_rd_s1 <= 1'b0;
      agen_wr_s1 <= 1'b0;
      agen_cw_s1 <= 1'b0;
      agen_inv_s1 <= 1'b0;
      agen_op_s1 <= {HB_EL_NOPS_W{1'b0}};
      agen_row_s1 <= {RAW{1'b0}};
      agen_col_s1 <= {COL_W{1'b0}};
    end else begin
      agen_valid_s1 <= op_slot || issue_cw;
      agen_rd_s1 <= op_slot && op_reads;
      agen_wr_s1 <= op_slot && op_writes;
      agen_cw_s1 <= issue_cw;
      if (op_slot) agen_inv_s1 <= op_pol;
      if (op_slot) agen_op_s1 <= agen_op_index;
      if (op_slot || issue_cw) begin
        agen_row_s1 <= row_phys;
        agen_col_s1 <= col_phys;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agen_phase <= PH_OP;
    end else if (issue_rwc) begin
      agen_phase <= (RLAT > 1) ? PH_GAP : PH_CW;
    end else if (agen_phase == PH_GAP) begin
      agen_phase <= PH_CW;
    end else if (issue_cw) begin
      agen_phase <= PH_OP;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agen_op_index <= {HB_EL_NOPS_W{1'b0}};
      agen_hammer_count <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      agen_row_count <= {RAW{1'b0}};
      agen_col_count <= {COL_W{1'b0}};
    end else if (abort_stop) begin
      agen_op_index <= {HB_EL_NOPS_W{1'b0}};
      agen_hammer_count <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      agen_row_count <= {RAW{1'b0}};
      agen_col_count <= {COL_W{1'b0}};
    end else if (op_done) begin
      if (!last_op) begin
        agen_op_index <= agen_op_index + 1'b1;
      end else if (!last_hammer) begin
        agen_op_index <= {HB_EL_NOPS_W{1'b0}};
        agen_hammer_count <= agen_hammer_count + 1'b1;
      end else begin
        agen_op_index <= {HB_EL_NOPS_W{1'b0}};
        agen_hammer_count <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        agen_row_count <= row_next;
        agen_col_count <= col_next;
      end
    end
  end

  // Log credits
  // Outside a logged session the count follows the log's free entries, so it is exact at the
  // first read. Inside, a read spends one at issue and gets it back on a clean compare, on a
  // drop at the port, or when software frees its entry.
  wire credit_spend = op_slot && op_reads;
  assign agen_read_p = credit_spend;
  wire [CREDIT_W-1:0] credit_back = {{(CREDIT_W - 1) {1'b0}}, lane_credit_ret_s0} +
      {{(CREDIT_W - 1) {1'b0}}, lane_credit_clean} + {{(CREDIT_W - 1) {1'b0}}, lane_credit_drop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agen_credit_q <= {CREDIT_W{1'b0}};
      agen_hold <= 1'b0;
    end else begin
      if (!lane_log_live_s0) agen_credit_q <= lane_credit_free_s0;
      else agen_credit_q <= agen_credit_q + credit_back - {{(CREDIT_W - 1) {1'b0}}, credit_spend};
      agen_hold <= log_hold;
    end
  end

  // Element state and tag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agen_busy <= 1'b0;
      agen_tag  <= 1'b0;
    end else begin
      agen_busy <= elem_live && !elem_end && !abort_stop;
      if ((lane_bc_start_s0 && elem_skip) || elem_end || abort_stop) agen_tag <= lane_bc_tag_s0;
    end
  end

  // Element events and the count position for the in-field restore
  assign agen_begin_p = elem_begin;
  assign agen_end_p   = elem_end;
  assign agen_stop_p  = abort_stop;
  assign agen_row_pos = agen_row_count;
  assign agen_col_pos = agen_col_count;

  // Scramble to the pin address
  hb_addr_scramble #(
      .RAW  (RAW),
      .CAW  (CAW),
      .AW   (AW),
      .APERM(APERM),
      .AINV (AINV)
  ) u_scramble (
      .scramble_row (agen_row_s1),
      .scramble_col (agen_col_s1),
      .scramble_addr(agen_addr_s1)
  );

  // Pair partner of a two-port memory
  // The partner is row r + PROW at position (c + PCOL) mod CMUX. The issue decision waits on
  // whether the partner row exists. A sweep's check is registered for the count in use and
  // for the count after a step, so only an element's first address decides it in the issue
  // cycle, where the counts are zero. The wordline modes take their rows from the element.
  // The mode picks between the two as late as it can, because the mode fields drive every
  // lane and reach the lane through a deep buffer tree. The partner row adds PROW ahead of the
  // mode mux, which keeps the adder out of the partner's data path.
  generate
    if (TWO_PORT != 0) begin : g_partner
      reg agen_pair_q;
      reg agen_pform_q;
      reg [RAW-1:0] agen_prow_s1;
      reg [COL_W-1:0] agen_pcol_s1;
      reg sweep_here_q;
      reg sweep_next_q;
      reg stepped_q;

      // Partner row range
      wire above_first = nbr_both ? lane_bc_dir_s0 : !has_below;
      wire sweep_first = partner_in_rows(
          {RAW{1'b0}}, pair_prow, lane_bc_dir_s0, 1'b1, 1'b0, above_first, wordline
      );
      wire sweep_here = partner_in_rows(
          agen_row_count, pair_prow, lane_bc_dir_s0, 1'b1, 1'b0, above_first, wordline
      );
      wire sweep_next = partner_in_rows(
          row_next, pair_prow, lane_bc_dir_s0, 1'b1, 1'b0, above_first, wordline
      );
      wire sweep_fits = lane_bc_start_s0 ? sweep_first : (stepped_q ? sweep_next_q : sweep_here_q);
      wire line_fits = partner_in_rows(
          agen_row_count, pair_prow, lane_bc_dir_s0, 1'b0, amode_nbr, above_first, wordline
      );
      wire row_fits = amode_all ? sweep_fits : line_fits;
      wire same_word = (pair_prow == {HB_EL_PROW_W{1'b0}}) && (!pair_pcol || (CMUX == 1));
      assign pair_second = row_fits && !same_word;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sweep_here_q <= 1'b0;
          sweep_next_q <= 1'b0;
          stepped_q <= 1'b0;
        end else begin
          sweep_here_q <= sweep_here;
          sweep_next_q <= sweep_next;
          stepped_q <= addr_step;
        end
      end

      // Partner coordinates
      wire [RAW-1:0] prow_wide = {{(RAW - HB_EL_PROW_W) {1'b0}}, pair_prow};
      wire [RAW-1:0] partner_up = agen_row_count + prow_wide;
      wire [RAW-1:0] partner_down = ROW_LAST[RAW-1:0] + prow_wide - agen_row_count;
      wire [RAW-1:0] partner_first = wordline_first + prow_wide;
      wire [RAW-1:0] partner_second = wordline_second + prow_wide;
      wire [RAW-1:0] partner_sweep = lane_bc_dir_s0 ? partner_down : partner_up;
      wire [RAW-1:0] partner_line = agen_row_count[0] ? partner_second : partner_first;
      assign agen_prow_s0 = amode_all ? partner_sweep : partner_line;
      if (CAW > 0) begin : g_pcol
        assign agen_pcol_s0 = col_phys + {{(COL_W - 1) {1'b0}}, pair_pcol};
      end else begin : g_no_pcol
        assign agen_pcol_s0 = 1'b0;
      end
      assign agen_pinv_s0 = pair_spol;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          agen_pair_q  <= 1'b0;
          agen_pform_q <= 1'b0;
          agen_prow_s1 <= {RAW{1'b0}};
          agen_pcol_s1 <= {COL_W{1'b0}};
        end else begin
          agen_pair_q <= op_slot && op_pair && pair_second;
          if (op_slot) agen_pform_q <= op_pair && op_inv;
          if (op_slot || issue_cw) begin
            agen_prow_s1 <= agen_prow_s0;
            agen_pcol_s1 <= agen_pcol_s0;
          end
        end
      end

      assign agen_pair_s1  = agen_pair_q;
      assign agen_pform_s1 = agen_pform_q;

      hb_addr_scramble #(
          .RAW  (RAW),
          .CAW  (CAW),
          .AW   (AW),
          .APERM(APERM),
          .AINV (AINV)
      ) u_partner_scramble (
          .scramble_row (agen_prow_s1),
          .scramble_col (agen_pcol_s1),
          .scramble_addr(agen_paddr_s1)
      );
    end else begin : g_no_partner
      wire partner_unused = ^{pair_prow, pair_pcol, pair_spol};
      assign pair_second   = 1'b0;
      assign agen_pair_s1  = 1'b0;
      assign agen_pform_s1 = 1'b0;
      assign agen_paddr_s1 = {AW{1'b0}};
      assign agen_prow_s0  = {RAW{1'b0}};
      assign agen_pcol_s0  = {COL_W{1'b0}};
      assign agen_pinv_s0  = 1'b0;
    end
  endgenerate

endmodule
