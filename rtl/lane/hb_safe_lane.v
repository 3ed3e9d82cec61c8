// Lane part of the in-field test. It issues the two self-check reads and, after an early
// release, the restore of every address that the cut test left complemented. It follows the
// address generator's element starts, ends and abort stops to know which addresses those
// are. In transparent mode it also supplies the comparator's expected word and hands each
// compared word to the shared signature register.
module hb_safe_lane (
    clk,
    rst_n,
    lane_act_s0,
    lane_transparent_s0,
    lane_bc_dir_s0,
    lane_bc_order_s0,
    lane_bc_elem_s0,
    safe_check_s0,
    safe_restore_s0,
    safe_check_mask,
    agen_begin_p,
    agen_end_p,
    agen_stop_p,
    agen_row_pos,
    agen_col_pos,
    port_busy,
    port_ret_valid,
    port_ret_rdata,
    cmp_valid_s1,
    cmp_bits_s1,
    safe_valid_s1,
    safe_rd_s1,
    safe_cw_s1,
    safe_addr_s1,
    safe_expect,
    safe_busy,
    safe_restore_done_p,
    safe_sig_valid,
    safe_sig_data
);
  parameter integer ROWS = 64;
  parameter integer CMUX = 1;
  parameter integer RAW = 6;
  parameter integer CAW = 0;
  parameter integer AW = 6;
  parameter integer DW = 8;
  parameter integer RLAT = 1;
  parameter [63:0] APERM = 64'hFEDC_BA98_7654_3210;
  parameter [15:0] AINV = 16'd0;

  localparam integer COL_W = (CAW > 0) ? CAW : 1;
  localparam integer ROW_LAST = ROWS - 1;

  // Elements of transparent March C- that complement the memory
  localparam [2:0] EL_UP_FIRST = 3'd1;
  localparam [2:0] EL_UP_SECOND = 3'd2;
  localparam [2:0] EL_DOWN_FIRST = 3'd3;
  localparam [2:0] EL_DOWN_SECOND = 3'd4;

  localparam [3:0] RS_IDLE = 4'd0;
  localparam [3:0] RS_CHECK0 = 4'd1;
  localparam [3:0] RS_CHECK1 = 4'd2;
  localparam [3:0] RS_RD0 = 4'd3;
  localparam [3:0] RS_RD1 = 4'd4;
  localparam [3:0] RS_GAP = 4'd5;
  localparam [3:0] RS_CW0 = 4'd6;
  localparam [3:0] RS_CW1 = 4'd7;
  localparam [3:0] RS_DRAIN = 4'd8;

  input wire clk;
  input wire rst_n;
  input wire lane_act_s0;
  input wire lane_transparent_s0;
  input wire lane_bc_dir_s0;
  input wire lane_bc_order_s0;
  input wire [2:0] lane_bc_elem_s0;
  input wire safe_check_s0;
  input wire safe_restore_s0;
  input wire [DW-1:0] safe_check_mask;
  input wire agen_begin_p;
  input wire agen_end_p;
  input wire agen_stop_p;
  input wire [RAW-1:0] agen_row_pos;
  input wire [COL_W-1:0] agen_col_pos;
  input wire port_busy;
  input wire port_ret_valid;
  input wire [DW-1:0] port_ret_rdata;
  input wire cmp_valid_s1;
  input wire [DW-1:0] cmp_bits_s1;
  output reg safe_valid_s1;
  output reg safe_rd_s1;
  output reg safe_cw_s1;
  output wire [AW-1:0] safe_addr_s1;
  output wire [DW-1:0] safe_expect;
  output wire safe_busy;
  output reg safe_restore_done_p;
  output reg safe_sig_valid;
  output reg [DW-1:0] safe_sig_data;

  // Where the test stands: cut inside an element, or every address complemented
  reg rec_cut_q;
  reg rec_complemented_q;
  reg [2:0] rec_elem_q;
  reg [RAW-1:0] rec_row_q;
  reg [COL_W-1:0] rec_col_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_cut_q <= 1'b0;
      rec_complemented_q <= 1'b0;
      rec_elem_q <= 3'd0;
      rec_row_q <= {RAW{1'b0}};
      rec_col_q <= {COL_W{1'b0}};
    end else if (!lane_transparent_s0) begin
      rec_cut_q <= 1'b0;
      rec_complemented_q <= 1'b0;
    end else begin
      if (agen_begin_p) rec_cut_q <= 1'b0;
      if (agen_end_p) begin
        rec_cut_q <= 1'b0;
        rec_complemented_q <= (lane_bc_elem_s0 == EL_UP_FIRST) ||
            (lane_bc_elem_s0 == EL_DOWN_FIRST);
      end
      if (agen_stop_p) begin
        rec_cut_q  <= 1'b1;
        rec_elem_q <= lane_bc_elem_s0;
        rec_row_q  <= agen_row_pos;
        rec_col_q  <= agen_col_pos;
      end
    end
  end

  // Restore range in the element's own count order
  wire cut_done_part = rec_cut_q && ((rec_elem_q == EL_UP_FIRST) || (rec_elem_q == EL_DOWN_FIRST));
  wire cut_open_part = rec_cut_q &&
      ((rec_elem_q == EL_UP_SECOND) || (rec_elem_q == EL_DOWN_SECOND));
  wire cut_at_start = (rec_row_q == {RAW{1'b0}}) && (rec_col_q == {COL_W{1'b0}});
  wire restore_all = !rec_cut_q && rec_complemented_q;
  wire restore_any = (cut_done_part && !cut_at_start) || cut_open_part || restore_all;

  reg [3:0] state_q;
  reg [RAW-1:0] row_q;
  reg [COL_W-1:0] col_q;
  reg [RAW-1:0] stop_row_q;
  reg [COL_W-1:0] stop_col_q;
  reg to_end_q;
  reg pair_q;
  reg last_group_q;
  reg [RAW-1:0] first_row_q;
  reg [COL_W-1:0] first_col_q;
  reg [RAW-1:0] second_row_q;
  reg [COL_W-1:0] second_col_q;
  reg rel_q;

  // Count to physical address and stepping, shared with the address generator
  wire [RAW-1:0] row_phys;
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
      .map_row_count(row_q),
      .map_col_count(col_q),
      .map_row_end(ROW_LAST[RAW-1:0]),
      .map_dir(lane_bc_dir_s0),
      .map_col_fast(lane_bc_order_s0),
      .map_row_phys(row_phys),
      .map_col_phys(col_phys),
      .map_row_last(row_last),
      .map_col_last(col_last),
      .map_row_next(row_next),
      .map_col_next(col_next)
  );

  wire group_end = to_end_q ? (row_last && col_last) :
      ((row_next == stop_row_q) && (col_next == stop_col_q));

  wire issue_read = (state_q == RS_RD0) || (state_q == RS_RD1);
  wire issue_check = (state_q == RS_CHECK0) || (state_q == RS_CHECK1);
  wire issue_cw = (state_q == RS_CW0) || (state_q == RS_CW1);
  wire start_restore = safe_restore_s0 && lane_act_s0 && lane_transparent_s0;
  wire start_check = safe_check_s0 && lane_act_s0 && lane_transparent_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RS_IDLE;
      row_q <= {RAW{1'b0}};
      col_q <= {COL_W{1'b0}};
      stop_row_q <= {RAW{1'b0}};
      stop_col_q <= {COL_W{1'b0}};
      to_end_q <= 1'b0;
      pair_q <= 1'b0;
      last_group_q <= 1'b0;
      first_row_q <= {RAW{1'b0}};
      first_col_q <= {COL_W{1'b0}};
      second_row_q <= {RAW{1'b0}};
      second_col_q <= {COL_W{1'b0}};
      safe_restore_done_p <= 1'b0;
    end else begin
      safe_restore_done_p <= 1'b0;
      case (state_q)
        RS_IDLE: begin
          if (start_check) begin
            state_q <= RS_CHECK0;
          end else if (start_restore) begin
            state_q <= restore_any ? RS_RD0 : RS_DRAIN;
            to_end_q <= !cut_done_part;
            row_q <= cut_open_part ? rec_row_q : {RAW{1'b0}};
            col_q <= cut_open_part ? rec_col_q : {COL_W{1'b0}};
            stop_row_q <= rec_row_q;
            stop_col_q <= rec_col_q;
            pair_q <= 1'b0;
          end
        end

        RS_CHECK0: state_q <= RS_CHECK1;

        RS_CHECK1: state_q <= RS_IDLE;

        // Up to RLAT reads back to back, then their complement-writes
        RS_RD0: begin
          first_row_q <= row_phys;
          first_col_q <= col_phys;
          row_q <= row_next;
          col_q <= col_next;
          last_group_q <= group_end;
          pair_q <= 1'b0;
          if (RLAT < 2) state_q <= RS_CW0;
          else state_q <= group_end ? RS_GAP : RS_RD1;
        end

        RS_RD1: begin
          second_row_q <= row_phys;
          second_col_q <= col_phys;
          row_q <= row_next;
          col_q <= col_next;
          last_group_q <= group_end;
          pair_q <= 1'b1;
          state_q <= RS_CW0;
        end

        RS_GAP: state_q <= RS_CW0;

        RS_CW0: begin
          if (pair_q) state_q <= RS_CW1;
          else state_q <= last_group_q ? RS_DRAIN : RS_RD0;
        end

        RS_CW1: state_q <= last_group_q ? RS_DRAIN : RS_RD0;

        // Done when the last complement-write has left the port's stages
        RS_DRAIN: begin
          if (!port_busy && !safe_valid_s1) begin
            safe_restore_done_p <= 1'b1;
            state_q <= RS_IDLE;
          end
        end

        default: state_q <= RS_IDLE;
      endcase
    end
  end

  // Issue register
  reg [  RAW-1:0] issue_row_s1;
  reg [COL_W-1:0] issue_col_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      safe_valid_s1 <= 1'b0;
      safe_rd_s1 <= 1'b0;
      safe_cw_s1 <= 1'b0;
      issue_row_s1 <= {RAW{1'b0}};
      issue_col_s1 <= {COL_W{1'b0}};
    end else begin
      safe_valid_s1 <= issue_read || issue_check || issue_cw;
      safe_rd_s1 <= issue_read || issue_check;
      safe_cw_s1 <= issue_cw;
      if (issue_read) begin
        issue_row_s1 <= row_phys;
        issue_col_s1 <= col_phys;
      end else if (issue_check) begin
        issue_row_s1 <= {RAW{1'b0}};
        issue_col_s1 <= {COL_W{1'b0}};
      end else if (state_q == RS_CW0) begin
        issue_row_s1 <= first_row_q;
        issue_col_s1 <= first_col_q;
      end else if (state_q == RS_CW1) begin
        issue_row_s1 <= second_row_q;
        issue_col_s1 <= second_col_q;
      end
    end
  end

  // Scramble to the pin address
  hb_addr_scramble #(
      .RAW  (RAW),
      .CAW  (CAW),
      .AW   (AW),
      .APERM(APERM),
      .AINV (AINV)
  ) u_scramble (
      .scramble_row (issue_row_s1),
      .scramble_col (issue_col_s1),
      .scramble_addr(safe_addr_s1)
  );

  // Self-check expected word: the first word read with the check bit flipped. Only the
  // two check reads are in flight then, so their returns are simply counted.
  reg [1:0] check_ret_q;
  reg [DW-1:0] check_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_ret_q  <= 2'd0;
      check_word_q <= {DW{1'b0}};
    end else if (start_check) begin
      check_ret_q <= 2'd2;
    end else if (port_ret_valid && (check_ret_q != 2'd0)) begin
      check_ret_q <= check_ret_q - 2'd1;
      if (check_ret_q == 2'd2) check_word_q <= port_ret_rdata;
    end
  end

  // March reads compare with zero, so the comparator passes the word read itself on
  assign safe_expect = (check_ret_q == 2'd1) ? (check_word_q ^ safe_check_mask) : {DW{1'b0}};

  // Words for the signature, none from the restore
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rel_q <= 1'b0;
    else if (!lane_transparent_s0) rel_q <= 1'b0;
    else if (start_restore) rel_q <= 1'b1;
  end

  wire sig_take = lane_transparent_s0 && cmp_valid_s1 && !rel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      safe_sig_valid <= 1'b0;
      safe_sig_data  <= {DW{1'b0}};
    end else begin
      safe_sig_valid <= sig_take;
      safe_sig_data  <= sig_take ? cmp_bits_s1 : {DW{1'b0}};
    end
  end

  assign safe_busy = (state_q != RS_IDLE);

endmodule
