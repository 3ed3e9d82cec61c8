// Invariants of the diagnosis log
module hb_log_chk (
    clk,
    rst_n,
    sched_clr_p,
    log_act_q,
    lane_take,
    rec_fail_s2,
    slot_valid_q,
    log_count_q,
    log_next_q,
    log_write,
    free_req_q,
    free_hot,
    log_wait_q,
    log_err_q,
    acc_win_wr,
    acc_win_addr,
    acc_win_strb0,
    lane_cmp_bits_s1,
    lane_cmp_addr_s1,
    lane_cmp_op_s1,
    lane_cmp_elem_s1,
    lane_cmp_iter_s1,
    rec_pay_s2,
    write_slot,
    slot_seq_q,
    win_rd,
    win_slot,
    store_rdata
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int DEPTH = HB_LOG_DEPTH;
  localparam int SLOT_W = (DEPTH > 16) ? 5 : (DEPTH > 8) ? 4 : (DEPTH > 4) ? 3 : 2;
  localparam int PAY_W = 5 + HB_PROG_AW + HB_EL_NOPS_W + 13 + 16 + HB_LOG_BITS_MAX;

  input wire clk;
  input wire rst_n;
  input wire sched_clr_p;
  input wire [HB_NMEM-1:0] log_act_q;
  input wire [HB_NMEM-1:0] lane_take;
  input wire rec_fail_s2;
  input wire [HB_LOG_DEPTH-1:0] slot_valid_q;
  input wire [HB_LS_COUNT_W-1:0] log_count_q;
  input wire [HB_LOG_SEQ_W-1:0] log_next_q;
  input wire log_write;
  input wire free_req_q;
  input wire [HB_LOG_DEPTH-1:0] free_hot;
  input wire log_wait_q;
  input wire log_err_q;
  input wire acc_win_wr;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  input wire acc_win_strb0;
  input wire [HB_DW_SUM-1:0] lane_cmp_bits_s1;
  input wire [HB_AW_SUM-1:0] lane_cmp_addr_s1;
  input wire [HB_NMEM*HB_EL_NOPS_W-1:0] lane_cmp_op_s1;
  input wire [HB_NMEM*HB_PROG_AW-1:0] lane_cmp_elem_s1;
  input wire [HB_NMEM*16-1:0] lane_cmp_iter_s1;
  input wire [PAY_W-1:0] rec_pay_s2;
  input wire [SLOT_W-1:0] write_slot;
  input wire [HB_LOG_SEQ_W-1:0] slot_seq_q[HB_LOG_DEPTH];
  input wire win_rd;
  input wire [SLOT_W-1:0] win_slot;
  input wire [PAY_W-1:0] store_rdata;

  // Previous cycle, and a freed slot two cycles back
  logic clr_past;
  logic write_past;
  logic free_none_past;
  logic full_past;
  logic [HB_LOG_SEQ_W-1:0] next_past;
  logic [1:0] freed_q;

  always @(posedge clk) begin
    clr_past <= sched_clr_p;
    write_past <= log_write;
    free_none_past <= free_req_q && free_hot == '0;
    full_past <= &slot_valid_q;
    next_past <= log_next_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) freed_q <= 2'b00;
    else freed_q <= {freed_q[0], free_hot != '0};
  end

  // LOG_FREE writes on the window bus, one and two cycles back. A write during reset does
  // not count, so an error pulse right after rst_n has no write to follow.
  logic [1:0] free_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_write_q <= 2'b00;
    else
      free_write_q <= {
        free_write_q[0], acc_win_wr && acc_win_addr == HB_REG_LOG_FREE && acc_win_strb0
      };
  end

  // Record the failing lane should hand over, in the store's field order
  logic [PAY_W-1:0] record_d;
  logic [PAY_W-1:0] record_q;
  logic [HB_AW_SUM+12:0] addr_bus;
  logic [HB_DW_SUM+HB_LOG_BITS_MAX-1:0] bits_bus;

  always_comb begin
    addr_bus = {13'd0, lane_cmp_addr_s1};
    bits_bus = {{HB_LOG_BITS_MAX{1'b0}}, lane_cmp_bits_s1};
    record_d = '0;
    for (int lane = 0; lane < HB_NMEM; lane++) begin
      if (lane_take[lane]) begin
        record_d = {
          5'(lane),
          lane_cmp_elem_s1[HB_PROG_AW*lane+:HB_PROG_AW],
          lane_cmp_op_s1[HB_EL_NOPS_W*lane+:HB_EL_NOPS_W],
          addr_bus[int'(HB_MEM_AOFF[16*lane+:16])+:13] & ~(13'h1FFF << HB_MEM_AW[16*lane+:16]),
          lane_cmp_iter_s1[16*lane+:16],
          bits_bus[int'(HB_MEM_DOFF[16*lane+:16])+:HB_LOG_BITS_MAX] &
              ~({HB_LOG_BITS_MAX{1'b1}} << HB_MEM_WIDTH[16*lane+:16])
        };
      end
    end
  end

  // Fails accepted since the clear, and what each slot was written with
  logic [HB_LOG_SEQ_W-1:0] accepted_q;
  logic [HB_LOG_SEQ_W-1:0] shadow_seq[DEPTH];
  logic [PAY_W-1:0] shadow_pay[DEPTH];
  logic read_q;
  logic [SLOT_W-1:0] read_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
      accepted_q <= '0;
      read_q <= 1'b0;
      read_slot_q <= '0;
    end else begin
      if (lane_take != '0) record_q <= record_d;
      if (sched_clr_p) accepted_q <= '0;
      else if (rec_fail_s2) accepted_q <= accepted_q + 1'b1;
      read_q <= win_rd && slot_valid_q[win_slot];
      read_slot_q <= win_slot;
    end
  end

  always @(posedge clk) begin
    if (log_write) begin
      shadow_seq[write_slot] <= accepted_q;
      shadow_pay[write_slot] <= record_q;
    end
  end

  logic seq_kept;
  always_comb begin
    seq_kept = 1'b1;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (slot_valid_q[slot] && slot_seq_q[slot] != shadow_seq[slot]) seq_kept = 1'b0;
    end
  end

  // Rules
  localparam int RULES = 15;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    SLOT_FOR_RECORD,
    ONE_SESSION_LANE,
    ONE_RECORD,
    COUNT_VALID,
    NEXT_STEPS,
    FREE_ONE,
    ERR_FROM_FREE,
    ERR_FROM_WRITE,
    WAIT_FULL,
    WAIT_FALLS,
    WRITE_FROM_RECORD,
    NEXT_CLEARED,
    RECORD_FIELDS,
    SEQ_KEPT,
    ENTRY_KEPT
  } rule_e;

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // No fail is dropped
    broken[SLOT_FOR_RECORD] = rec_fail_s2 && !sched_clr_p && !log_write;
    broken[ONE_SESSION_LANE] = !$onehot0(log_act_q);
    broken[ONE_RECORD] = !$onehot0(lane_take);

    // Bookkeeping
    broken[COUNT_VALID] = int'(log_count_q) != $countones(slot_valid_q);
    broken[NEXT_STEPS] = !clr_past && log_next_q != next_past + HB_LOG_SEQ_W'(write_past);
    broken[FREE_ONE] = !($onehot0(free_hot) && (free_req_q || free_hot == '0));
    broken[ERR_FROM_FREE] = log_err_q && !free_none_past;
    broken[ERR_FROM_WRITE] = log_err_q && !free_write_q[1];
    broken[WAIT_FULL] = log_wait_q && !full_past;

    // A held lane has no read in flight, so a freed slot stays free long enough for LOG_WAIT
    // to fall
    broken[WAIT_FALLS] = freed_q[1] && log_wait_q;

    // Each accepted fail is written once, with its own fields and its SEQ in fail order, and
    // its slot keeps both until it is freed
    broken[WRITE_FROM_RECORD] = log_write && !rec_fail_s2;
    broken[NEXT_CLEARED] = clr_past && log_next_q != '0;
    broken[RECORD_FIELDS] = rec_fail_s2 && rec_pay_s2 != record_q;
    broken[SEQ_KEPT] = !seq_kept;
    broken[ENTRY_KEPT] = read_q && store_rdata != shadow_pay[read_slot_q];
  end

  function automatic string rule_names(logic [RULES-1:0] rules);
    string names = "";
    rule_e rule;
    for (int index = 0; index < RULES; index++) begin
      rule = rule_e'(index);
      if (rules[index]) names = {names, " ", rule.name()};
    end
    return names;
  endfunction

  // SLOT_FOR_RECORD means a failing record found every slot valid
  a_rules :
  assert property (@(posedge clk) disable iff (!rst_n) broken == '0)
  else $error("hb_log_chk: broken:%s", rule_names($sampled(broken)));

endmodule
