// Formal harness of hb_log: each record stored once, in SEQ order, and read back as taken
module fv_log (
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
    fv_pick
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer NM = HB_NMEM;
  localparam integer DEPTH = HB_LOG_DEPTH;
  localparam integer SEQ_W = HB_LOG_SEQ_W;
  localparam integer COUNT_W = HB_LS_COUNT_W;
  localparam integer SLOT_W = (DEPTH > 16) ? 5 : (DEPTH > 8) ? 4 : (DEPTH > 4) ? 3 : 2;
  localparam integer PAY_W = 5 + HB_PROG_AW + HB_EL_NOPS_W + 13 + 16 + 72;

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
  input wire [NM*16-1:0] lane_cmp_iter_s1;
  input wire [NM-1:0] lane_log_hold;
  input wire acc_win_rd;
  input wire acc_win_wr;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  input wire [31:0] acc_win_wdata;
  input wire [3:0] acc_win_strb;
  input wire fv_pick;

  wire [31:0] log_win_rdata;
  wire [31:0] log_status;
  wire log_wait;
  wire log_err_p;
  wire [COUNT_W-1:0] log_credit_free;
  wire log_credit_ret_p;

  hb_log dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_clr_p(sched_clr_p),
      .sched_log_en(sched_log_en),
      .sched_lane_act(sched_lane_act),
      .lane_cmp_fail_s1(lane_cmp_fail_s1),
      .lane_cmp_bits_s1(lane_cmp_bits_s1),
      .lane_cmp_addr_s1(lane_cmp_addr_s1),
      .lane_cmp_op_s1(lane_cmp_op_s1),
      .lane_cmp_elem_s1(lane_cmp_elem_s1),
      .lane_cmp_iter_s1(lane_cmp_iter_s1),
      .lane_log_hold(lane_log_hold),
      .acc_win_rd(acc_win_rd),
      .acc_win_wr(acc_win_wr),
      .acc_win_addr(acc_win_addr),
      .acc_win_wdata(acc_win_wdata),
      .acc_win_strb(acc_win_strb),
      .log_win_rdata(log_win_rdata),
      .log_status(log_status),
      .log_wait(log_wait),
      .log_err_p(log_err_p),
      .log_credit_free(log_credit_free),
      .log_credit_ret_p(log_credit_ret_p)
  );

  integer index;

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  // Session lane and record of this cycle, as the log should see them
  reg [NM-1:0] fv_act_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_act_q <= {NM{1'b0}};
    else fv_act_q <= sched_lane_act & {NM{sched_log_en}};
  end

  wire [NM-1:0] fv_take = fv_act_q & lane_cmp_fail_s1;

  // A logged session holds one memory, and a lane reads only under a credit
  always @(*) begin
    if (sched_log_en) assume ((sched_lane_act & (sched_lane_act - 1'b1)) == {NM{1'b0}});
    if (fv_take != {NM{1'b0}}) assume (log_credit_free != {COUNT_W{1'b0}});
  end

  // Fields of the record in the mux stage, taken from the one failing lane
  wire [HB_AW_SUM+12:0] fv_addr_bus = {13'd0, lane_cmp_addr_s1};
  wire [HB_DW_SUM+71:0] fv_bits_bus = {72'd0, lane_cmp_bits_s1};
  reg [4:0] fv_mem_d;
  reg [HB_PROG_AW-1:0] fv_elem_d;
  reg [HB_EL_NOPS_W-1:0] fv_op_d;
  reg [12:0] fv_addr_d;
  reg [15:0] fv_iter_d;
  reg [71:0] fv_bits_d;

  always @(*) begin
    fv_mem_d  = 5'd0;
    fv_elem_d = {HB_PROG_AW{1'b0}};
    fv_op_d   = {HB_EL_NOPS_W{1'b0}};
    fv_addr_d = 13'd0;
    fv_iter_d = 16'd0;
    fv_bits_d = 72'd0;
    for (index = 0; index < NM; index = index + 1) begin
      if (fv_take[index]) begin
        fv_mem_d = index[4:0];
        fv_elem_d = lane_cmp_elem_s1[HB_PROG_AW*index+:HB_PROG_AW];
        fv_op_d = lane_cmp_op_s1[HB_EL_NOPS_W*index+:HB_EL_NOPS_W];
        fv_iter_d = lane_cmp_iter_s1[16*index+:16];
        fv_addr_d = fv_addr_bus[HB_MEM_AOFF[16*index+:16]+:13] &
            ~(13'h1FFF << HB_MEM_AW[16*index+:16]);
        fv_bits_d = fv_bits_bus[HB_MEM_DOFF[16*index+:16]+:72] &
            ~({72{1'b1}} << HB_MEM_WIDTH[16*index+:16]);
      end
    end
  end

  // Accepted records and the SEQ each one must take
  reg fv_rec_q;
  reg [SEQ_W-1:0] fv_next_q;
  wire fv_accept = fv_rec_q && !sched_clr_p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_rec_q  <= 1'b0;
      fv_next_q <= {SEQ_W{1'b0}};
    end else begin
      fv_rec_q <= (fv_take != {NM{1'b0}}) && !sched_clr_p;
      if (sched_clr_p) fv_next_q <= {SEQ_W{1'b0}};
      else if (fv_accept) fv_next_q <= fv_next_q + 1'b1;
    end
  end

  // A free takes effect a cycle after its write
  reg fv_free_q;
  reg [SEQ_W-1:0] fv_free_seq_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_free_q <= 1'b0;
      fv_free_seq_q <= {SEQ_W{1'b0}};
    end else begin
      fv_free_q <= acc_win_wr && (acc_win_addr == HB_REG_LOG_FREE) && acc_win_strb[0];
      fv_free_seq_q <= acc_win_wdata[SEQ_W-1:0];
    end
  end

  // One record picked by the solver, followed from the mux stage until it is freed or the
  // log is cleared. It must keep the slot it was written to, with its own SEQ.
  reg fv_armed_q;
  reg fv_staged_q;
  reg fv_live_q;
  reg [SLOT_W-1:0] fv_slot_q;
  reg [SEQ_W-1:0] fv_seq_q;
  reg [4:0] fv_mem_q;
  reg [HB_PROG_AW-1:0] fv_elem_q;
  reg [HB_EL_NOPS_W-1:0] fv_op_q;
  reg [12:0] fv_addr_q;
  reg [15:0] fv_iter_q;
  reg [71:0] fv_bits_q;

  wire fv_pick_now = fv_pick && !fv_armed_q && (fv_take != {NM{1'b0}}) && !sched_clr_p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_armed_q  <= 1'b0;
      fv_staged_q <= 1'b0;
      fv_live_q   <= 1'b0;
      fv_slot_q   <= {SLOT_W{1'b0}};
      fv_seq_q    <= {SEQ_W{1'b0}};
      fv_mem_q    <= 5'd0;
      fv_elem_q   <= {HB_PROG_AW{1'b0}};
      fv_op_q     <= {HB_EL_NOPS_W{1'b0}};
      fv_addr_q   <= 13'd0;
      fv_iter_q   <= 16'd0;
      fv_bits_q   <= 72'd0;
    end else begin
      if (fv_pick_now) begin
        fv_armed_q  <= 1'b1;
        fv_staged_q <= 1'b1;
        fv_mem_q    <= fv_mem_d;
        fv_elem_q   <= fv_elem_d;
        fv_op_q     <= fv_op_d;
        fv_addr_q   <= fv_addr_d;
        fv_iter_q   <= fv_iter_d;
        fv_bits_q   <= fv_bits_d;
      end
      if (fv_staged_q) begin
        fv_staged_q <= 1'b0;
        fv_live_q   <= !sched_clr_p;
        fv_slot_q   <= dut.write_slot;
        fv_seq_q    <= fv_next_q;
      end
      if (fv_live_q && (sched_clr_p || (fv_free_q && (fv_free_seq_q == fv_seq_q)))) begin
        fv_live_q <= 1'b0;
      end
    end
  end

  // The picked record as the log stores it
  wire [PAY_W-1:0] fv_pay = {fv_mem_q, fv_elem_q, fv_op_q, fv_addr_q, fv_iter_q, fv_bits_q};
  wire fv_kept = dut.slot_valid_q[fv_slot_q] && (dut.slot_seq_q[fv_slot_q] == fv_seq_q) &&
      (dut.u_store.ram_array[fv_slot_q] == fv_pay);

  // Window reads of the picked record, one cycle after the read
  reg fv_rd_q;
  reg fv_rd_holds_q;
  reg [2:0] fv_word_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_rd_q <= 1'b0;
      fv_rd_holds_q <= 1'b0;
      fv_word_q <= 3'd0;
    end else begin
      fv_rd_q <= acc_win_rd && (acc_win_addr[HB_REG_AW-1:11] == HB_REG_LOG[HB_REG_AW-1:11]);
      fv_rd_holds_q <= fv_live_q && (acc_win_addr[5+:SLOT_W] == fv_slot_q);
      fv_word_q <= acc_win_addr[4:2];
    end
  end

  reg [31:0] fv_word;
  always @(*) begin
    case (fv_word_q)
      3'd0: fv_word = {1'b1, 4'd0, fv_op_q, 2'd0, fv_elem_q, 3'd0, fv_mem_q, fv_seq_q};
      3'd1: fv_word = {fv_iter_q, 3'd0, fv_addr_q};
      3'd2: fv_word = fv_bits_q[31:0];
      3'd3: fv_word = fv_bits_q[63:32];
      3'd4: fv_word = {24'd0, fv_bits_q[71:64]};
      default: fv_word = 32'd0;
    endcase
  end

  // Number of valid slots
  reg [COUNT_W-1:0] fv_valid_count;
  always @(*) begin
    fv_valid_count = {COUNT_W{1'b0}};
    for (index = 0; index < DEPTH; index = index + 1) begin
      fv_valid_count = fv_valid_count + {{(COUNT_W - 1) {1'b0}}, dut.slot_valid_q[index]};
    end
  end

  always @(posedge clk) begin
    if (rst_n && !fv_first) begin
      // Nothing lost, nothing doubled, SEQ in fail order
      assert (fv_accept == dut.log_write);
      assert (!fv_live_q || fv_kept);
      assert (!fv_staged_q || dut.rec_pay_s2 == fv_pay);
      assert (log_status[HB_LS_NEXT_LSB+:SEQ_W] == fv_next_q);

      // Reads and bookkeeping
      assert (!(fv_rd_q && fv_rd_holds_q) || log_win_rdata == fv_word);
      assert (log_status[HB_LS_COUNT_LSB+:COUNT_W] == fv_valid_count);
    end
  end

endmodule
