// Fuse controller and merged repair table. The table is plain flops, one entry per memory
// and spare, written by the fuse load, by the allocator and by a successful append. The
// load walks the records with one FSM step per word and spreads the record check over three
// cycles. An append walks the table in memory and spare order and blows each soft entry's
// record bit by bit, reading every word back before it moves on.
module hb_fuse (
    clk,
    rst_n,
    sched_fuse_load_p,
    fuse_load_done_p,
    acc_cmd_fuse_append_p,
    fuse_ctl_busy,
    fuse_loaded,
    fuse_err_p,
    rchain_busy,
    fuse_status,
    alloc_wr_p,
    alloc_wr_mem,
    alloc_wr_spare,
    alloc_wr_target,
    fuse_tab_valid,
    fuse_tab_target,
    fuse_tab_fused,
    acc_win_rd,
    acc_win_addr,
    fuse_win_rdata,
    fuse_addr,
    fuse_rd,
    fuse_rdata,
    fuse_pgm,
    fuse_pgm_bit,
    fuse_busy
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer NM = HB_NMEM;
  localparam integer SR = HB_SPARE_ROWS;
  localparam integer S = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam integer NE = NM * S;
  localparam integer TW = HB_TARGET_W;
  localparam integer RECORD_W = HB_FUSE_AW - 1;
  localparam integer RECORDS = HB_FUSE_WORDS / 2;
  localparam integer CNT_W = 8;
  localparam integer FIELD_W = 16;
  localparam integer LIMIT_W = TW + 1;
  localparam integer WAIT_W = 9;
  localparam integer NM_LAST = NM - 1;
  localparam integer S_LAST = S - 1;

  localparam [CNT_W-1:0] RECORD_ALL = RECORDS[CNT_W-1:0];
  localparam [RECORD_W-1:0] RECORD_LAST = {RECORD_W{1'b1}};
  localparam [4:0] MEM_LAST = NM_LAST[4:0];
  localparam [1:0] SPARE_LAST = S_LAST[1:0];
  localparam [WAIT_W-1:0] WAIT_LIMIT = HB_FUSE_PGM_TIMEOUT[WAIT_W-1:0];

  // Controller states
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_LOAD_RD0 = 5'd1;
  localparam [4:0] ST_LOAD_RD1 = 5'd2;
  localparam [4:0] ST_LOAD_CAP0 = 5'd3;
  localparam [4:0] ST_LOAD_CAP1 = 5'd4;
  localparam [4:0] ST_LOAD_CHECK = 5'd5;
  localparam [4:0] ST_LOAD_JUDGE = 5'd6;
  localparam [4:0] ST_LOAD_APPLY = 5'd7;
  localparam [4:0] ST_APP_SCAN = 5'd8;
  localparam [4:0] ST_APP_START = 5'd9;
  localparam [4:0] ST_APP_BIT = 5'd10;
  localparam [4:0] ST_APP_WAIT = 5'd11;
  localparam [4:0] ST_APP_RD = 5'd12;
  localparam [4:0] ST_APP_RDW = 5'd13;
  localparam [4:0] ST_APP_CAP = 5'd14;
  localparam [4:0] ST_APP_CHK = 5'd15;
  localparam [4:0] ST_APP_COMMIT = 5'd16;

  // Append phases (word 2k, word 2k+1 below the commit field, the commit field)
  localparam [1:0] PH_PAYLOAD = 2'd0;
  localparam [1:0] PH_COMPLEMENT = 2'd1;
  localparam [1:0] PH_COMMIT = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire sched_fuse_load_p;
  output wire fuse_load_done_p;
  input wire acc_cmd_fuse_append_p;
  output wire fuse_ctl_busy;
  output wire fuse_loaded;
  output wire fuse_err_p;
  input wire rchain_busy;
  output wire [31:0] fuse_status;
  input wire alloc_wr_p;
  input wire [4:0] alloc_wr_mem;
  input wire [1:0] alloc_wr_spare;
  input wire [TW-1:0] alloc_wr_target;
  output wire [NE-1:0] fuse_tab_valid;
  output wire [NE*TW-1:0] fuse_tab_target;
  output wire [NE-1:0] fuse_tab_fused;
  input wire acc_win_rd;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  output wire [31:0] fuse_win_rdata;
  output wire [HB_FUSE_AW-1:0] fuse_addr;
  output wire fuse_rd;
  input wire [31:0] fuse_rdata;
  output wire fuse_pgm;
  output wire [4:0] fuse_pgm_bit;
  input wire fuse_busy;

  genvar entry_index;

  reg [4:0] fuse_state_q;
  reg fuse_loaded_q;
  reg fuse_done_q;
  reg fuse_err_q;
  reg [CNT_W-1:0] fuse_used_q;
  reg [CNT_W-1:0] fuse_bad_q;
  reg [RECORD_W-1:0] fuse_record_q;

  // Macro pins
  reg fuse_rd_q;
  reg fuse_pgm_q;
  reg [HB_FUSE_AW-1:0] fuse_addr_q;
  reg [4:0] fuse_pgm_bit_q;

  // Load words and check results
  reg [31:0] fuse_word0_q;
  reg [31:0] fuse_word1_q;
  reg fuse_blank_q;
  reg fuse_form_q;
  reg fuse_taken_q;
  reg [LIMIT_W-1:0] fuse_limit_q;
  reg fuse_good_q;

  // Append walk and bit sequence
  reg [4:0] fuse_walk_mem_q;
  reg [1:0] fuse_walk_spare_q;
  reg [HB_FR_PAYLOAD_W-1:0] fuse_payload_q;
  reg [1:0] fuse_phase_q;
  reg fuse_second_q;
  reg [4:0] fuse_bit_q;
  reg [WAIT_W-1:0] fuse_wait_q;
  reg [31:0] fuse_readback_q;

  // Window read stage
  reg fuse_win_hit_s1;
  reg [TW+1:0] fuse_win_entry_s1;

  // Record fields as the load sees them
  wire [4:0] fuse_record_mem = fuse_word0_q[HB_FR_MEM_LSB+:HB_FR_MEM_W];
  wire [1:0] fuse_record_spare = fuse_word0_q[HB_FR_SPARE_LSB+:HB_FR_SPARE_W];
  wire [TW-1:0] fuse_record_target = fuse_word0_q[HB_FR_TARGET_LSB+:TW];
  wire [HB_FR_PAYLOAD_W-1:0] fuse_record_payload = fuse_word0_q[HB_FR_PAYLOAD_W-1:0];
  wire fuse_record_blank = (fuse_word0_q == 32'd0) && (fuse_word1_q == 32'd0);
  wire fuse_record_shape = (fuse_word0_q[31:HB_FR_PAYLOAD_W] == 12'd0) &&
      (fuse_word1_q[HB_FR_PAYLOAD_W-1:0] == ~fuse_record_payload) &&
      (fuse_word1_q[HB_FR_COMMIT_LO-1:HB_FR_PAYLOAD_W] == 10'd0) &&
      (fuse_word1_q[HB_FR_COMMIT_HI:HB_FR_COMMIT_LO] == 2'b11);
  wire fuse_load_wr = (fuse_state_q == ST_LOAD_APPLY) && fuse_good_q;

  // Target limit of the named memory and spare kind
  reg [LIMIT_W-1:0] fuse_record_limit;
  always @(*) begin : record_limit
    integer mem_index;
    fuse_record_limit = {LIMIT_W{1'b0}};
    for (mem_index = 0; mem_index < NM; mem_index = mem_index + 1) begin
      if (fuse_record_mem == mem_index[4:0]) begin
        if ({1'b0, fuse_record_spare} < SR[2:0]) begin
          fuse_record_limit = {{(LIMIT_W - 1) {1'b0}}, 1'b1} << HB_MEM_RAW[FIELD_W*mem_index+:4];
        end else begin
          fuse_record_limit = HB_MEM_WIDTH[FIELD_W*mem_index+:LIMIT_W];
        end
      end
    end
  end

  // Append words of the walked entry
  wire [31:0] fuse_append_word0 = {12'd0, fuse_payload_q};
  wire [31:0] fuse_append_word1 = {2'b11, 10'd0, ~fuse_payload_q};
  wire [31:0] fuse_append_word = (fuse_phase_q == PH_PAYLOAD) ? fuse_append_word0 : fuse_append_word1;
  wire [4:0] fuse_bit_last = (fuse_phase_q == PH_COMPLEMENT) ? 5'd29 : 5'd31;
  wire fuse_bit_done = fuse_bit_q == fuse_bit_last;
  wire fuse_rd_word1 = (fuse_phase_q == PH_COMPLEMENT) || fuse_second_q;
  wire [31:0] fuse_expect = !fuse_rd_word1 ? fuse_append_word0 :
      (fuse_phase_q == PH_COMPLEMENT) ? {2'b00, fuse_append_word1[29:0]} : fuse_append_word1;
  wire fuse_walk_last = (fuse_walk_mem_q == MEM_LAST) && (fuse_walk_spare_q == SPARE_LAST);
  wire fuse_commit_wr = fuse_state_q == ST_APP_COMMIT;

  // Per-entry decode, table flops and selections
  wire [NE-1:0] fuse_load_hit;
  wire [NE-1:0] fuse_alloc_hit;
  wire [NE-1:0] fuse_walk_hit;
  wire [NE-1:0] fuse_win_hit;
  wire [NE-1:0] fuse_walk_soft_bits;
  wire [NE*TW-1:0] fuse_walk_target_bits;
  wire [NE*(TW+2)-1:0] fuse_win_entry_bits;
  wire [4:0] fuse_win_mem = acc_win_addr[8:4];
  wire [1:0] fuse_win_spare = acc_win_addr[3:2];
  wire fuse_win_repair = acc_win_addr[HB_REG_AW-1:9] == HB_REG_REPAIR[HB_REG_AW-1:9];

  generate
    for (entry_index = 0; entry_index < NE; entry_index = entry_index + 1) begin : g_entry
      localparam integer ENTRY_MEM_INDEX = entry_index / S;
      localparam integer ENTRY_SPARE_INDEX = entry_index % S;
      localparam [4:0] ENTRY_MEM = ENTRY_MEM_INDEX[4:0];
      localparam [1:0] ENTRY_SPARE = ENTRY_SPARE_INDEX[1:0];

      reg valid_q;
      reg fused_q;
      reg [TW-1:0] target_q;

      assign fuse_load_hit[entry_index] = (fuse_record_mem == ENTRY_MEM) &&
          (fuse_record_spare == ENTRY_SPARE);
      assign fuse_alloc_hit[entry_index] = (alloc_wr_mem == ENTRY_MEM) &&
          (alloc_wr_spare == ENTRY_SPARE);
      assign fuse_walk_hit[entry_index] = (fuse_walk_mem_q == ENTRY_MEM) &&
          (fuse_walk_spare_q == ENTRY_SPARE);
      assign fuse_win_hit[entry_index] = (fuse_win_mem == ENTRY_MEM) &&
          (fuse_win_spare == ENTRY_SPARE);

      // A valid entry keeps its target, and only an append may set its fused bit
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q  <= 1'b0;
          fused_q  <= 1'b0;
          target_q <= {TW{1'b0}};
        end else if (!valid_q) begin
          if (fuse_load_wr && fuse_load_hit[entry_index]) begin
            valid_q  <= 1'b1;
            fused_q  <= 1'b1;
            target_q <= fuse_record_target;
          end else if (alloc_wr_p && fuse_alloc_hit[entry_index]) begin
            valid_q  <= 1'b1;
            target_q <= alloc_wr_target;
          end
        end else if (fuse_commit_wr && fuse_walk_hit[entry_index]) begin
          fused_q <= 1'b1;
        end
      end

      assign fuse_tab_valid[entry_index] = valid_q;
      assign fuse_tab_fused[entry_index] = fused_q;
      assign fuse_tab_target[entry_index*TW+:TW] = target_q;
      assign fuse_walk_soft_bits[entry_index] = fuse_walk_hit[entry_index] & valid_q & ~fused_q;
      assign fuse_walk_target_bits[entry_index*TW+:TW] = {TW{fuse_walk_hit[entry_index]}} &
          target_q;
      assign fuse_win_entry_bits[entry_index*(TW+2)+:TW+2] = {(TW + 2) {fuse_win_hit[entry_index]}} &
          {fused_q, valid_q, target_q};
    end
  endgenerate

  // OR trees over the one-hot selections
  reg fuse_taken;
  reg fuse_walk_soft;
  reg [TW-1:0] fuse_walk_target;
  reg [TW+1:0] fuse_win_entry;
  always @(*) begin : or_trees
    integer or_index;
    fuse_taken = 1'b0;
    fuse_walk_soft = 1'b0;
    fuse_walk_target = {TW{1'b0}};
    fuse_win_entry = {(TW + 2) {1'b0}};
    for (or_index = 0; or_index < NE; or_index = or_index + 1) begin
      fuse_taken = fuse_taken | (fuse_load_hit[or_index] & fuse_tab_valid[or_index]);
      fuse_walk_soft = fuse_walk_soft | fuse_walk_soft_bits[or_index];
      fuse_walk_target = fuse_walk_target | fuse_walk_target_bits[or_index*TW+:TW];
      fuse_win_entry = fuse_win_entry | fuse_win_entry_bits[or_index*(TW+2)+:TW+2];
    end
  end

  // Controller
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fuse_state_q <= ST_IDLE;
      fuse_loaded_q <= 1'b0;
      fuse_done_q <= 1'b0;
      fuse_err_q <= 1'b0;
      fuse_used_q <= {CNT_W{1'b0}};
      fuse_bad_q <= {CNT_W{1'b0}};
      fuse_record_q <= {RECORD_W{1'b0}};
      fuse_rd_q <= 1'b0;
      fuse_pgm_q <= 1'b0;
      fuse_addr_q <= {HB_FUSE_AW{1'b0}};
      fuse_pgm_bit_q <= 5'd0;
      fuse_word0_q <= 32'd0;
      fuse_word1_q <= 32'd0;
      fuse_blank_q <= 1'b0;
      fuse_form_q <= 1'b0;
      fuse_taken_q <= 1'b0;
      fuse_limit_q <= {LIMIT_W{1'b0}};
      fuse_good_q <= 1'b0;
      fuse_walk_mem_q <= 5'd0;
      fuse_walk_spare_q <= 2'd0;
      fuse_payload_q <= {HB_FR_PAYLOAD_W{1'b0}};
      fuse_phase_q <= PH_PAYLOAD;
      fuse_second_q <= 1'b0;
      fuse_bit_q <= 5'd0;
      fuse_wait_q <= {WAIT_W{1'b0}};
      fuse_readback_q <= 32'd0;
    end else begin
      fuse_done_q <= 1'b0;
      fuse_err_q  <= 1'b0;
      fuse_rd_q   <= 1'b0;
      fuse_pgm_q  <= 1'b0;

      case (fuse_state_q)
        ST_IDLE: begin
          // A second load request finds the table complete and reads nothing
          if (sched_fuse_load_p) begin
            if (fuse_loaded_q) begin
              fuse_done_q <= 1'b1;
            end else begin
              fuse_record_q <= {RECORD_W{1'b0}};
              fuse_state_q  <= ST_LOAD_RD0;
            end
          end else if (acc_cmd_fuse_append_p && fuse_loaded_q) begin
            fuse_walk_mem_q <= 5'd0;
            fuse_walk_spare_q <= 2'd0;
            fuse_state_q <= ST_APP_SCAN;
          end
        end

        // Fuse load
        ST_LOAD_RD0: begin
          fuse_rd_q <= 1'b1;
          fuse_addr_q <= {fuse_record_q, 1'b0};
          fuse_state_q <= ST_LOAD_RD1;
        end
        ST_LOAD_RD1: begin
          fuse_rd_q <= 1'b1;
          fuse_addr_q <= {fuse_record_q, 1'b1};
          fuse_state_q <= ST_LOAD_CAP0;
        end
        ST_LOAD_CAP0: begin
          fuse_word0_q <= fuse_rdata;
          fuse_state_q <= ST_LOAD_CAP1;
        end
        ST_LOAD_CAP1: begin
          fuse_word1_q <= fuse_rdata;
          fuse_state_q <= ST_LOAD_CHECK;
        end
        ST_LOAD_CHECK: begin
          fuse_blank_q <= fuse_record_blank;
          // A memory or spare index outside the build matches no entry
          fuse_form_q  <= fuse_record_shape && (|fuse_load_hit);
          fuse_taken_q <= fuse_taken;
          fuse_limit_q <= fuse_record_limit;
          fuse_state_q <= ST_LOAD_JUDGE;
        end
        ST_LOAD_JUDGE: begin
          fuse_good_q  <= fuse_form_q && !fuse_taken_q && ({1'b0, fuse_record_target} < fuse_limit_q);
          fuse_state_q <= ST_LOAD_APPLY;
        end
        ST_LOAD_APPLY: begin
          if (fuse_blank_q) begin
            fuse_loaded_q <= 1'b1;
            fuse_done_q   <= 1'b1;
            fuse_state_q  <= ST_IDLE;
          end else begin
            fuse_used_q <= fuse_used_q + 1'b1;
            if (!fuse_good_q) begin
              fuse_bad_q <= fuse_bad_q + 1'b1;
              fuse_err_q <= 1'b1;
            end
            if (fuse_record_q == RECORD_LAST) begin
              fuse_loaded_q <= 1'b1;
              fuse_done_q   <= 1'b1;
              fuse_state_q  <= ST_IDLE;
            end else begin
              fuse_record_q <= fuse_record_q + 1'b1;
              fuse_state_q  <= ST_LOAD_RD0;
            end
          end
        end

        // Fuse append
        ST_APP_SCAN: begin
          if (fuse_walk_soft) begin
            fuse_state_q <= ST_APP_START;
          end else if (fuse_walk_last) begin
            fuse_state_q <= ST_IDLE;
          end else if (fuse_walk_spare_q == SPARE_LAST) begin
            fuse_walk_spare_q <= 2'd0;
            fuse_walk_mem_q   <= fuse_walk_mem_q + 1'b1;
          end else begin
            fuse_walk_spare_q <= fuse_walk_spare_q + 1'b1;
          end
        end
        ST_APP_START: begin
          if (fuse_used_q == RECORD_ALL) begin
            fuse_err_q   <= 1'b1;
            fuse_state_q <= ST_IDLE;
          end else begin
            fuse_payload_q <= {fuse_walk_target, fuse_walk_spare_q, fuse_walk_mem_q};
            fuse_record_q <= fuse_used_q[RECORD_W-1:0];
            fuse_phase_q <= PH_PAYLOAD;
            fuse_second_q <= 1'b0;
            fuse_bit_q <= 5'd0;
            fuse_wait_q <= {WAIT_W{1'b0}};
            fuse_state_q <= ST_APP_BIT;
          end
        end
        ST_APP_BIT: begin
          if (fuse_append_word[fuse_bit_q]) begin
            // The macro ignores a pulse while busy, which can be left over from a time-out,
            // so the pulse waits for busy low under the same time-out
            if (!fuse_busy) begin
              fuse_pgm_q <= 1'b1;
              fuse_addr_q <= {fuse_record_q, fuse_phase_q != PH_PAYLOAD};
              fuse_pgm_bit_q <= fuse_bit_q;
              fuse_wait_q <= {WAIT_W{1'b0}};
              fuse_state_q <= ST_APP_WAIT;
            end else if (fuse_wait_q == WAIT_LIMIT) begin
              fuse_err_q   <= 1'b1;
              fuse_state_q <= ST_IDLE;
            end else begin
              fuse_wait_q <= fuse_wait_q + 1'b1;
            end
          end else if (fuse_bit_done) begin
            fuse_state_q <= ST_APP_RD;
          end else begin
            fuse_bit_q <= fuse_bit_q + 1'b1;
          end
        end
        ST_APP_WAIT: begin
          // The pulse is on the pins in the first wait cycle, and the macro raises busy
          // only after it, so busy is not looked at before the count reaches one
          fuse_wait_q <= fuse_wait_q + 1'b1;
          if (fuse_wait_q != {WAIT_W{1'b0}} && !fuse_busy) begin
            if (fuse_bit_done) begin
              fuse_state_q <= ST_APP_RD;
            end else begin
              fuse_bit_q   <= fuse_bit_q + 1'b1;
              fuse_wait_q  <= {WAIT_W{1'b0}};
              fuse_state_q <= ST_APP_BIT;
            end
          end else if (fuse_wait_q == WAIT_LIMIT) begin
            fuse_err_q   <= 1'b1;
            fuse_state_q <= ST_IDLE;
          end
        end
        ST_APP_RD: begin
          fuse_rd_q <= 1'b1;
          fuse_addr_q <= {fuse_record_q, fuse_rd_word1};
          fuse_state_q <= ST_APP_RDW;
        end
        ST_APP_RDW: begin
          fuse_state_q <= ST_APP_CAP;
        end
        ST_APP_CAP: begin
          fuse_readback_q <= fuse_rdata;
          fuse_state_q <= ST_APP_CHK;
        end
        ST_APP_CHK: begin
          // USED takes the record only once a read-back shows one of its bits blown, right or
          // wrong. A record whose pulses all failed, or that timed out before its first
          // read-back, stays free, so no blank record is ever left in front of a used one.
          if (|fuse_readback_q) begin
            fuse_used_q <= {{(CNT_W - RECORD_W) {1'b0}}, fuse_record_q} + 1'b1;
          end
          if (fuse_readback_q != fuse_expect) begin
            fuse_err_q   <= 1'b1;
            fuse_state_q <= ST_IDLE;
          end else if (fuse_phase_q == PH_PAYLOAD) begin
            fuse_phase_q <= PH_COMPLEMENT;
            fuse_bit_q   <= 5'd0;
            fuse_wait_q  <= {WAIT_W{1'b0}};
            fuse_state_q <= ST_APP_BIT;
          end else if (fuse_phase_q == PH_COMPLEMENT) begin
            fuse_phase_q <= PH_COMMIT;
            fuse_bit_q   <= 5'd30;
            fuse_wait_q  <= {WAIT_W{1'b0}};
            fuse_state_q <= ST_APP_BIT;
          end else if (!fuse_second_q) begin
            fuse_second_q <= 1'b1;
            fuse_state_q  <= ST_APP_RD;
          end else begin
            fuse_state_q <= ST_APP_COMMIT;
          end
        end
        ST_APP_COMMIT: begin
          if (fuse_walk_last) begin
            fuse_state_q <= ST_IDLE;
          end else begin
            if (fuse_walk_spare_q == SPARE_LAST) begin
              fuse_walk_spare_q <= 2'd0;
              fuse_walk_mem_q   <= fuse_walk_mem_q + 1'b1;
            end else begin
              fuse_walk_spare_q <= fuse_walk_spare_q + 1'b1;
            end
            fuse_state_q <= ST_APP_SCAN;
          end
        end
        default: begin
          fuse_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Window reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fuse_win_hit_s1   <= 1'b0;
      fuse_win_entry_s1 <= {(TW + 2) {1'b0}};
    end else begin
      fuse_win_hit_s1 <= acc_win_rd && fuse_win_repair;
      if (acc_win_rd) begin
        fuse_win_entry_s1 <= fuse_win_entry;
      end
    end
  end

  // Word-aligned accesses only
  wire fuse_win_unused = ^acc_win_addr[1:0];

  assign fuse_win_rdata = fuse_win_hit_s1 ? {
    14'd0,
    fuse_win_entry_s1[TW+1],
    fuse_win_entry_s1[TW],
    3'd0,
    fuse_win_entry_s1[TW-1:0]
  } : 32'd0;

  // Status and pins
  assign fuse_ctl_busy = fuse_state_q != ST_IDLE;
  assign fuse_loaded = fuse_loaded_q;
  assign fuse_load_done_p = fuse_done_q;
  assign fuse_err_p = fuse_err_q;
  assign fuse_status = {
    8'd0, fuse_bad_q, fuse_used_q, 6'd0, fuse_loaded_q, fuse_ctl_busy | rchain_busy
  };
  assign fuse_addr = fuse_addr_q;
  assign fuse_rd = fuse_rd_q;
  assign fuse_pgm = fuse_pgm_q;
  assign fuse_pgm_bit = fuse_pgm_bit_q;

endmodule
