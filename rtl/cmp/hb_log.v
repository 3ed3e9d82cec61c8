// Diagnosis log. We take the failing compare record of the session's lane through a
// registered mux and write it into the first free slot, with the slot's valid bit and SEQ in
// flops and the rest of the entry in the flop RAM. Software frees an entry by naming its SEQ,
// and each free goes back to the lane as one credit. The lane never issues a read without a
// credit, so a record always finds a free slot.
module hb_log (
    clk,
    rst_n,
    sched_clr_p,
    sched_log_en,
    sched_lane_act,
    lane_cmp_fail_s1,
    lane_cmp_bits_s1,
    lane_cmp_addr_s1,
    lane_cmp_op_s1,
    lane_cmp_elem_s1,
    lane_cmp_iter_s1,
    lane_log_hold,
    acc_win_rd,
    acc_win_wr,
    acc_win_addr,
    acc_win_wdata,
    acc_win_strb,
    log_win_rdata,
    log_status,
    log_wait,
    log_err_p,
    log_credit_free,
    log_credit_ret_p
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer NM = HB_NMEM;
  localparam integer DEPTH = HB_LOG_DEPTH;
  localparam integer SLOT_W = (DEPTH > 16) ? 5 : (DEPTH > 8) ? 4 : (DEPTH > 4) ? 3 : 2;
  localparam integer COUNT_W = HB_LS_COUNT_W;
  localparam integer SEQ_W = HB_LOG_SEQ_W;
  localparam integer MEM_W = 5;
  localparam integer ADDR_W = 13;
  localparam integer ITER_W = 16;
  localparam integer BITS_W = HB_LOG_BITS_MAX;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH[COUNT_W-1:0];

  // Entry payload in the RAM, bits at the bottom
  localparam integer BITS_LSB = 0;
  localparam integer ITER_LSB = BITS_LSB + BITS_W;
  localparam integer ADDR_LSB = ITER_LSB + ITER_W;
  localparam integer OP_LSB = ADDR_LSB + ADDR_W;
  localparam integer ELEM_LSB = OP_LSB + HB_EL_NOPS_W;
  localparam integer MEM_LSB = ELEM_LSB + HB_PROG_AW;
  localparam integer PAY_W = MEM_LSB + MEM_W;

  // Window decode
  localparam integer WIN_LSB = 11;
  localparam integer WORD_LSB = 2;
  localparam integer SLOT_LSB = 5;

  input wire clk;
  input wire rst_n;
  input wire sched_clr_p;
  input wire sched_log_en;
  input wire [NM-1:0] sched_lane_act;
  input wire [NM-1:0] lane_cmp_fail_s1;
  input wire [HB_DW_SUM-1:0] lane_cmp_bits_s1;
  input wire [HB_AW_SUM-1:0] lane_cmp_addr_s1;
  input wire [NM*HB_EL_NOPS_W-1:0] lane_cmp_op_s1;
  input wire [NM*HB_PROG_AW-1:0] lane_cmp_elem_s1;
  input wire [NM*ITER_W-1:0] lane_cmp_iter_s1;
  input wire [NM-1:0] lane_log_hold;
  input wire acc_win_rd;
  input wire acc_win_wr;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  input wire [31:0] acc_win_wdata;
  input wire [3:0] acc_win_strb;
  output wire [31:0] log_win_rdata;
  output wire [31:0] log_status;
  output wire log_wait;
  output wire log_err_p;
  output wire [COUNT_W-1:0] log_credit_free;
  output wire log_credit_ret_p;

  // Session mask
  reg [NM-1:0] log_act_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_act_q <= {NM{1'b0}};
    else log_act_q <= sched_lane_act & {NM{sched_log_en}};
  end

  // Per-lane records, zero unless that lane failed
  wire [NM-1:0] lane_take = log_act_q & lane_cmp_fail_s1;
  wire [NM*PAY_W-1:0] lane_pay;

  genvar lane;
  generate
    for (lane = 0; lane < NM; lane = lane + 1) begin : g_lane
      localparam integer AOFF = HB_MEM_AOFF[16*lane+:16];
      localparam integer DOFF = HB_MEM_DOFF[16*lane+:16];
      localparam integer AW = HB_MEM_AW[16*lane+:16];
      localparam integer DW = HB_MEM_WIDTH[16*lane+:16];
      localparam integer MEM_NUMBER = lane;
      localparam [MEM_W-1:0] MEM_INDEX = MEM_NUMBER[MEM_W-1:0];

      wire [BITS_W-1:0] bits_wide;
      wire [ADDR_W-1:0] addr_wide;

      assign bits_wide[DW-1:0] = lane_cmp_bits_s1[DOFF+:DW];
      assign addr_wide[AW-1:0] = lane_cmp_addr_s1[AOFF+:AW];
      if (DW < BITS_W) begin : g_bits_pad
        assign bits_wide[BITS_W-1:DW] = {(BITS_W - DW) {1'b0}};
      end
      if (AW < ADDR_W) begin : g_addr_pad
        assign addr_wide[ADDR_W-1:AW] = {(ADDR_W - AW) {1'b0}};
      end

      assign lane_pay[PAY_W*lane+:PAY_W] = {PAY_W{lane_take[lane]}} & {
        MEM_INDEX,
        lane_cmp_elem_s1[HB_PROG_AW*lane+:HB_PROG_AW],
        lane_cmp_op_s1[HB_EL_NOPS_W*lane+:HB_EL_NOPS_W],
        addr_wide,
        lane_cmp_iter_s1[ITER_W*lane+:ITER_W],
        bits_wide
      };
    end
  endgenerate

  // Record mux
  reg [PAY_W-1:0] rec_pay_d;
  reg rec_fail_s2;
  reg [PAY_W-1:0] rec_pay_s2;

  always @(*) begin : record_mux
    integer lane_index;
    rec_pay_d = {PAY_W{1'b0}};
    for (lane_index = 0; lane_index < NM; lane_index = lane_index + 1) begin
      rec_pay_d = rec_pay_d | lane_pay[PAY_W*lane_index+:PAY_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_fail_s2 <= 1'b0;
      rec_pay_s2  <= {PAY_W{1'b0}};
    end else begin
      rec_fail_s2 <= (|lane_take) & ~sched_clr_p;
      if (|lane_take) rec_pay_s2 <= rec_pay_d;
    end
  end

  // Slot state
  reg [DEPTH-1:0] slot_valid_q;
  reg [SEQ_W-1:0] slot_seq_q[0:DEPTH-1];
  reg [COUNT_W-1:0] log_count_q;
  reg [SEQ_W-1:0] log_next_q;

  // First free slot
  reg [SLOT_W-1:0] write_slot;
  reg [DEPTH-1:0] write_hot;

  always @(*) begin : free_slot
    integer slot_index;
    write_slot = {SLOT_W{1'b0}};
    write_hot  = {DEPTH{1'b0}};
    for (slot_index = DEPTH - 1; slot_index >= 0; slot_index = slot_index - 1) begin
      if (!slot_valid_q[slot_index]) begin
        write_slot = slot_index[SLOT_W-1:0];
        write_hot = {DEPTH{1'b0}};
        write_hot[slot_index] = 1'b1;
      end
    end
  end

  wire log_full = &slot_valid_q;
  wire log_write = rec_fail_s2 & ~log_full & ~sched_clr_p;

  // Free by SEQ
  reg free_req_q;
  reg [SEQ_W-1:0] free_seq_q;
  reg [DEPTH-1:0] free_match;
  reg [DEPTH-1:0] free_hot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_req_q <= 1'b0;
      free_seq_q <= {SEQ_W{1'b0}};
    end else begin
      free_req_q <= acc_win_wr & (acc_win_addr == HB_REG_LOG_FREE) & acc_win_strb[0];
      if (acc_win_wr) free_seq_q <= acc_win_wdata[SEQ_W-1:0];
    end
  end

  // Two valid entries share a SEQ only after one has stayed through 256 later fails, and
  // the lower slot is freed then.
  always @(*) begin : free_by_seq
    integer slot_index;
    free_hot = {DEPTH{1'b0}};
    for (slot_index = 0; slot_index < DEPTH; slot_index = slot_index + 1) begin
      free_match[slot_index] = free_req_q & slot_valid_q[slot_index] &
          (slot_seq_q[slot_index] == free_seq_q);
    end
    for (slot_index = DEPTH - 1; slot_index >= 0; slot_index = slot_index - 1) begin
      if (free_match[slot_index]) begin
        free_hot = {DEPTH{1'b0}};
        free_hot[slot_index] = 1'b1;
      end
    end
  end

  wire free_hit = |free_match;
  wire free_miss = free_req_q & ~free_hit;

  // Next count
  // Both neighbours of the count are built ahead, so the late free match only selects.
  wire [COUNT_W-1:0] count_up = log_count_q + {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] count_down = log_count_q - {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] count_next = (log_write == free_hit) ? log_count_q :
      log_write ? count_up : count_down;

  // Slot updates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {DEPTH{1'b0}};
      log_count_q  <= {COUNT_W{1'b0}};
      log_next_q   <= {SEQ_W{1'b0}};
    end else if (sched_clr_p) begin
      slot_valid_q <= {DEPTH{1'b0}};
      log_count_q  <= {COUNT_W{1'b0}};
      log_next_q   <= {SEQ_W{1'b0}};
    end else begin
      slot_valid_q <= (slot_valid_q & ~free_hot) | (write_hot & {DEPTH{log_write}});
      log_count_q  <= count_next;
      if (log_write) log_next_q <= log_next_q + 1'b1;
    end
  end

  // The SEQ flops need no reset because a slot is read only while it is valid
  always @(posedge clk) begin
    if (log_write) slot_seq_q[write_slot] <= log_next_q;
  end

  // Entry store
  wire win_hit = (acc_win_addr[HB_REG_AW-1:WIN_LSB] == HB_REG_LOG[HB_REG_AW-1:WIN_LSB]);
  wire [SLOT_W-1:0] win_slot = acc_win_addr[SLOT_LSB+:SLOT_W];
  wire [2:0] win_word = acc_win_addr[WORD_LSB+:3];
  wire win_rd = acc_win_rd & win_hit;
  wire [PAY_W-1:0] store_rdata;
  wire [PAY_W-1:0] store_port_b_unused;

  // Only byte 0 of a LOG_FREE write names an entry, and the second read port is spare
  wire win_unused = ^{acc_win_wdata[31:SEQ_W], acc_win_strb[3:1], store_port_b_unused};

  hb_ram_flop #(
      .WIDTH(PAY_W),
      .DEPTH(DEPTH),
      .AW   (SLOT_W)
  ) u_store (
      .clk(clk),
      .ram_we(log_write),
      .ram_waddr(write_slot),
      .ram_wdata(rec_pay_s2),
      .ram_wmask({PAY_W{1'b1}}),
      .ram_re_a(win_rd),
      .ram_raddr_a(win_slot),
      .ram_rdata_a(store_rdata),
      .ram_re_b(1'b0),
      .ram_raddr_b({SLOT_W{1'b0}}),
      .ram_rdata_b(store_port_b_unused)
  );

  // Window reads
  reg win_rd_s1;
  reg win_valid_s1;
  reg [2:0] win_word_s1;
  reg [SEQ_W-1:0] win_seq_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rd_s1 <= 1'b0;
      win_valid_s1 <= 1'b0;
      win_word_s1 <= 3'd0;
      win_seq_s1 <= {SEQ_W{1'b0}};
    end else begin
      win_rd_s1 <= win_rd;
      if (win_rd) begin
        win_valid_s1 <= slot_valid_q[win_slot];
        win_word_s1  <= win_word;
        win_seq_s1   <= slot_seq_q[win_slot];
      end
    end
  end

  wire [31:0] entry_word0 = {
    1'b1,
    4'd0,
    store_rdata[OP_LSB+:HB_EL_NOPS_W],
    2'd0,
    store_rdata[ELEM_LSB+:HB_PROG_AW],
    3'd0,
    store_rdata[MEM_LSB+:MEM_W],
    win_seq_s1
  };
  wire [31:0] entry_word1 = {store_rdata[ITER_LSB+:ITER_W], 3'd0, store_rdata[ADDR_LSB+:ADDR_W]};
  reg [31:0] entry_word;

  always @(*) begin
    case (win_word_s1)
      3'd0: entry_word = entry_word0;
      3'd1: entry_word = entry_word1;
      3'd2: entry_word = store_rdata[BITS_LSB+:32];
      3'd3: entry_word = store_rdata[BITS_LSB+32+:32];
      3'd4: entry_word = {{(64 - BITS_W + 32) {1'b0}}, store_rdata[BITS_LSB+64+:BITS_W-64]};
      default: entry_word = 32'd0;
    endcase
  end

  assign log_win_rdata = (win_rd_s1 & win_valid_s1) ? entry_word : 32'd0;

  // Status, wait and error
  reg log_wait_q;
  reg log_err_q;
  reg log_ret_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_wait_q <= 1'b0;
      log_err_q  <= 1'b0;
      log_ret_q  <= 1'b0;
    end else begin
      log_wait_q <= (|lane_log_hold) & log_full & ~sched_clr_p;
      log_err_q  <= free_miss;
      log_ret_q  <= free_hit;
    end
  end

  assign log_status = {
    15'd0, log_wait_q, log_next_q, {(HB_LS_NEXT_LSB - COUNT_W) {1'b0}}, log_count_q
  };
  assign log_wait = log_wait_q;
  assign log_err_p = log_err_q;

  // A record still in the mux stage already owns a slot, so it is not offered as a credit
  assign log_credit_free = DEPTH_COUNT - log_count_q - {{(COUNT_W - 1) {1'b0}}, rec_fail_s2};
  assign log_credit_ret_p = log_ret_q;

endmodule
