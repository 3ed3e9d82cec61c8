// Repair chain broadcast with readback. Counters walk the memories from NM-1 down, their
// spares and each field's bits, and two register stages turn the walk into the bit on
// rep_sdi_first, so the table is never muxed more than one entry wide in a cycle. The same
// walk runs a second time after the update and capture, and each bit that leaves the chain
// is compared with the bit going in, which is the one shifted in sum(LEN) shifts earlier.
module hb_rchain (
    clk,
    rst_n,
    sched_chain_start_p,
    fuse_tab_valid,
    fuse_tab_target,
    rep_shift,
    rep_update,
    rep_capture,
    rep_sdi_first,
    rep_sdo_last,
    rchain_busy,
    rchain_done_p,
    rchain_err_p,
    rchain_err_mem
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer NM = HB_NMEM;
  localparam integer SR = HB_SPARE_ROWS;
  localparam integer S = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam integer NE = NM * S;
  localparam integer TW = HB_TARGET_W;
  localparam integer FIELD_W = 16;
  localparam integer NM_LAST = NM - 1;
  localparam integer S_LAST = S - 1;
  localparam [4:0] MEM_LAST = NM_LAST[4:0];
  localparam [1:0] SPARE_LAST = S_LAST[1:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SHIFT1 = 3'd1;
  localparam [2:0] ST_UPDATE = 3'd2;
  localparam [2:0] ST_CAPTURE = 3'd3;
  localparam [2:0] ST_SHIFT2 = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;
  localparam [1:0] DRAIN_LAST = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire sched_chain_start_p;
  input wire [NE-1:0] fuse_tab_valid;
  input wire [NE*TW-1:0] fuse_tab_target;
  output wire rep_shift;
  output wire rep_update;
  output wire rep_capture;
  output wire rep_sdi_first;
  input wire rep_sdo_last;
  output wire rchain_busy;
  output wire rchain_done_p;
  output wire rchain_err_p;
  output wire [4:0] rchain_err_mem;

  // Walk
  reg [2:0] rchain_state_q;
  reg [4:0] rchain_mem_q;
  reg [1:0] rchain_spare_q;
  reg [3:0] rchain_position_q;
  reg [1:0] rchain_drain_q;
  reg rchain_done_q;

  // Entry stage
  reg rchain_shift_s1;
  reg rchain_update_s1;
  reg rchain_capture_s1;
  reg rchain_check_s1;
  reg [4:0] rchain_mem_s1;
  reg [3:0] rchain_position_s1;
  reg rchain_flag_s1;
  reg rchain_valid_s1;
  reg [TW-1:0] rchain_target_s1;

  // Pin stage
  reg rep_shift_s2;
  reg rep_update_s2;
  reg rep_capture_s2;
  reg rep_sdi_s2;
  reg rchain_check_s2;
  reg [4:0] rchain_mem_s2;

  // Readback compare
  reg rchain_compare_valid_s3;
  reg rchain_compare_miss_s3;
  reg [4:0] rchain_compare_mem_s3;
  reg rchain_err_seen_q;
  reg rchain_err_q;
  reg [4:0] rchain_err_mem_q;

  // Field length of the walked spare, as the position of its valid bit
  reg [3:0] rchain_flag_position;
  always @(*) begin : flag_position
    integer mem_index;
    rchain_flag_position = 4'd0;
    for (mem_index = 0; mem_index < NM; mem_index = mem_index + 1) begin
      if (rchain_mem_q == mem_index[4:0]) begin
        if ({1'b0, rchain_spare_q} < SR[2:0]) begin
          rchain_flag_position = HB_MEM_RAW[FIELD_W*mem_index+:4];
        end else begin
          rchain_flag_position = HB_MEM_BW[FIELD_W*mem_index+:4];
        end
      end
    end
  end

  // Entry of the walked spare
  wire [NE-1:0] rchain_hit;
  genvar hit_index;
  generate
    for (hit_index = 0; hit_index < NE; hit_index = hit_index + 1) begin : g_hit
      localparam integer HIT_MEM_INDEX = hit_index / S;
      localparam integer HIT_SPARE_INDEX = hit_index % S;
      localparam [4:0] HIT_MEM = HIT_MEM_INDEX[4:0];
      localparam [1:0] HIT_SPARE = HIT_SPARE_INDEX[1:0];
      assign rchain_hit[hit_index] = (rchain_mem_q == HIT_MEM) && (rchain_spare_q == HIT_SPARE);
    end
  endgenerate

  reg rchain_select_valid;
  reg [TW-1:0] rchain_select_target;
  always @(*) begin : entry_select
    integer entry_index;
    rchain_select_valid  = 1'b0;
    rchain_select_target = {TW{1'b0}};
    for (entry_index = 0; entry_index < NE; entry_index = entry_index + 1) begin
      rchain_select_valid = rchain_select_valid | (rchain_hit[entry_index] & fuse_tab_valid[entry_index]);
      rchain_select_target = rchain_select_target |
          ({TW{rchain_hit[entry_index]}} & fuse_tab_target[entry_index*TW+:TW]);
    end
  end

  wire rchain_walking = (rchain_state_q == ST_SHIFT1) || (rchain_state_q == ST_SHIFT2);
  wire rchain_field_end = rchain_position_q == rchain_flag_position;
  wire rchain_mem_end = rchain_field_end && (rchain_spare_q == SPARE_LAST);
  wire rchain_walk_end = rchain_mem_end && (rchain_mem_q == 5'd0);

  // Walk control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rchain_state_q <= ST_IDLE;
      rchain_mem_q <= MEM_LAST;
      rchain_spare_q <= 2'd0;
      rchain_position_q <= 4'd0;
      rchain_drain_q <= 2'd0;
      rchain_done_q <= 1'b0;
    end else begin
      rchain_done_q <= 1'b0;

      // Counters
      if (rchain_walking) begin
        if (rchain_walk_end) begin
          rchain_mem_q <= MEM_LAST;
          rchain_spare_q <= 2'd0;
          rchain_position_q <= 4'd0;
        end else if (rchain_mem_end) begin
          rchain_mem_q <= rchain_mem_q - 1'b1;
          rchain_spare_q <= 2'd0;
          rchain_position_q <= 4'd0;
        end else if (rchain_field_end) begin
          rchain_spare_q <= rchain_spare_q + 1'b1;
          rchain_position_q <= 4'd0;
        end else begin
          rchain_position_q <= rchain_position_q + 1'b1;
        end
      end

      // Phases
      case (rchain_state_q)
        ST_IDLE: begin
          if (sched_chain_start_p) begin
            rchain_mem_q <= MEM_LAST;
            rchain_spare_q <= 2'd0;
            rchain_position_q <= 4'd0;
            rchain_state_q <= ST_SHIFT1;
          end
        end
        ST_SHIFT1: begin
          if (rchain_walk_end) begin
            rchain_state_q <= ST_UPDATE;
          end
        end
        ST_UPDATE: begin
          rchain_state_q <= ST_CAPTURE;
        end
        ST_CAPTURE: begin
          rchain_state_q <= ST_SHIFT2;
        end
        ST_SHIFT2: begin
          if (rchain_walk_end) begin
            rchain_drain_q <= 2'd0;
            rchain_state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          // Two pipeline stages and the compare are still working on the last bit
          rchain_drain_q <= rchain_drain_q + 1'b1;
          if (rchain_drain_q == DRAIN_LAST) begin
            rchain_done_q  <= 1'b1;
            rchain_state_q <= ST_IDLE;
          end
        end
        default: begin
          rchain_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // The position also names the valid bit, past the target's top bit
  wire [15:0] rchain_target_wide_s1 = {{(16 - TW) {1'b0}}, rchain_target_s1};

  // Entry and pin stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rchain_shift_s1 <= 1'b0;
      rchain_update_s1 <= 1'b0;
      rchain_capture_s1 <= 1'b0;
      rchain_check_s1 <= 1'b0;
      rchain_mem_s1 <= 5'd0;
      rchain_position_s1 <= 4'd0;
      rchain_flag_s1 <= 1'b0;
      rchain_valid_s1 <= 1'b0;
      rchain_target_s1 <= {TW{1'b0}};
      rep_shift_s2 <= 1'b0;
      rep_update_s2 <= 1'b0;
      rep_capture_s2 <= 1'b0;
      rep_sdi_s2 <= 1'b0;
      rchain_check_s2 <= 1'b0;
      rchain_mem_s2 <= 5'd0;
    end else begin
      rchain_shift_s1 <= rchain_walking;
      rchain_update_s1 <= rchain_state_q == ST_UPDATE;
      rchain_capture_s1 <= rchain_state_q == ST_CAPTURE;
      rchain_check_s1 <= rchain_state_q == ST_SHIFT2;
      rchain_mem_s1 <= rchain_mem_q;
      rchain_position_s1 <= rchain_position_q;
      rchain_flag_s1 <= rchain_field_end;
      rchain_valid_s1 <= rchain_select_valid;
      rchain_target_s1 <= rchain_select_target;

      rep_shift_s2 <= rchain_shift_s1;
      rep_update_s2 <= rchain_update_s1;
      rep_capture_s2 <= rchain_capture_s1;
      rep_sdi_s2 <= rchain_shift_s1 && rchain_valid_s1 &&
          (rchain_flag_s1 || rchain_target_wide_s1[rchain_position_s1]);
      rchain_check_s2 <= rchain_check_s1;
      rchain_mem_s2 <= rchain_mem_s1;
    end
  end

  // Readback compare, first mismatch only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rchain_compare_valid_s3 <= 1'b0;
      rchain_compare_miss_s3 <= 1'b0;
      rchain_compare_mem_s3 <= 5'd0;
      rchain_err_seen_q <= 1'b0;
      rchain_err_q <= 1'b0;
      rchain_err_mem_q <= 5'd0;
    end else begin
      rchain_compare_valid_s3 <= rep_shift_s2 && rchain_check_s2;
      rchain_compare_miss_s3 <= rep_sdo_last ^ rep_sdi_s2;
      rchain_compare_mem_s3 <= rchain_mem_s2;
      rchain_err_q <= 1'b0;
      if (sched_chain_start_p && (rchain_state_q == ST_IDLE)) begin
        rchain_err_seen_q <= 1'b0;
      end else if (rchain_compare_valid_s3 && rchain_compare_miss_s3 && !rchain_err_seen_q) begin
        rchain_err_seen_q <= 1'b1;
        rchain_err_q <= 1'b1;
        rchain_err_mem_q <= rchain_compare_mem_s3;
      end
    end
  end

  assign rep_shift = rep_shift_s2;
  assign rep_update = rep_update_s2;
  assign rep_capture = rep_capture_s2;
  assign rep_sdi_first = rep_sdi_s2;
  assign rchain_busy = rchain_state_q != ST_IDLE;
  assign rchain_done_p = rchain_done_q;
  assign rchain_err_p = rchain_err_q;
  assign rchain_err_mem = rchain_err_mem_q;

endmodule
