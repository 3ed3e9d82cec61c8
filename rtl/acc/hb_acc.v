// Access unit. The TAP and the APB completer each reach the register file through a
// four-phase crossing into the BIST clock domain, where APB wins a tie. After a BIST reset
// a receiver keeps its link low until the sender has seen it, so no request from before
// the reset is served after it. The front ends also see the BIST reset input itself, so
// they refuse accesses only while it is asserted and hold a later one until the link is up.
module hb_acc (
    clk,
    rst_n,
    acc_rst_n,
    tck,
    trst_n,
    tms,
    tdi,
    tdo,
    tdo_en,
    pclk,
    presetn,
    psel,
    penable,
    pwrite,
    paddr,
    pprot,
    pstrb,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    alarm,
    acc_cmd_pend,
    acc_cmd_start_p,
    acc_cmd_abort_p,
    acc_cmd_fuse_append_p,
    acc_cmd_repair_apply_p,
    acc_run_alg,
    acc_run_ustart,
    acc_run_log_en,
    acc_run_bira_en,
    acc_run_repair_en,
    acc_group_en,
    acc_mem_en,
    acc_budget,
    acc_wdog,
    acc_safe_ctrl,
    acc_safe_period,
    acc_safe_mask,
    acc_safe_gnt_to,
    acc_win_rd,
    acc_win_wr,
    acc_win_addr,
    acc_win_wdata,
    acc_win_strb,
    seq_win_rdata,
    log_win_rdata,
    fuse_win_rdata,
    sched_busy,
    sched_done,
    sched_pass,
    sched_aborted,
    sched_owner,
    sched_group,
    sched_ready,
    sched_ready_pass,
    sched_por_ran,
    seq_cur_elem,
    err_set,
    err_info,
    mem_done,
    mem_fail,
    mem_skip,
    mem_unrep,
    mem_repaired,
    mem_fail_count,
    log_status,
    fuse_status,
    safe_status,
    safe_failed_set,
    safe_skipped_set,
    spare_tested,
    spare_count,
    spare_more,
    spare_pos
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire acc_rst_n;
  input wire tck;
  input wire trst_n;
  input wire tms;
  input wire tdi;
  output wire tdo;
  output wire tdo_en;
  input wire pclk;
  input wire presetn;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [HB_REG_AW-1:0] paddr;
  input wire [2:0] pprot;
  input wire [3:0] pstrb;
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  output wire alarm;
  output wire acc_cmd_pend;
  output wire acc_cmd_start_p;
  output wire acc_cmd_abort_p;
  output wire acc_cmd_fuse_append_p;
  output wire acc_cmd_repair_apply_p;
  output wire [HB_RUN_ALG_W-1:0] acc_run_alg;
  output wire [HB_RUN_USTART_W-1:0] acc_run_ustart;
  output wire acc_run_log_en;
  output wire acc_run_bira_en;
  output wire acc_run_repair_en;
  output wire [HB_NGRP-1:0] acc_group_en;
  output wire [HB_NMEM-1:0] acc_mem_en;
  output wire [15:0] acc_budget;
  output wire [31:0] acc_wdog;
  output wire [31:0] acc_safe_ctrl;
  output wire [31:0] acc_safe_period;
  output wire [HB_NMEM-1:0] acc_safe_mask;
  output wire [15:0] acc_safe_gnt_to;
  output wire acc_win_rd;
  output wire acc_win_wr;
  output wire [HB_REG_AW-1:0] acc_win_addr;
  output wire [31:0] acc_win_wdata;
  output wire [3:0] acc_win_strb;
  input wire [31:0] seq_win_rdata;
  input wire [31:0] log_win_rdata;
  input wire [31:0] fuse_win_rdata;
  input wire sched_busy;
  input wire sched_done;
  input wire sched_pass;
  input wire sched_aborted;
  input wire [1:0] sched_owner;
  input wire [1:0] sched_group;
  input wire sched_ready;
  input wire sched_ready_pass;
  input wire sched_por_ran;
  input wire [HB_PROG_AW-1:0] seq_cur_elem;
  input wire [HB_ERR_W-1:0] err_set;
  input wire [31:0] err_info;
  input wire [HB_NMEM-1:0] mem_done;
  input wire [HB_NMEM-1:0] mem_fail;
  input wire [HB_NMEM-1:0] mem_skip;
  input wire [HB_NMEM-1:0] mem_unrep;
  input wire [HB_NMEM-1:0] mem_repaired;
  input wire [HB_NMEM*HB_MS_COUNT_W-1:0] mem_fail_count;
  input wire [31:0] log_status;
  input wire [31:0] fuse_status;
  input wire [31:0] safe_status;
  input wire [HB_NMEM-1:0] safe_failed_set;
  input wire [HB_NMEM-1:0] safe_skipped_set;
  input wire [HB_NMEM*(HB_SPARE_ROWS+HB_SPARE_COLS)-1:0] spare_tested;
  input wire [HB_NMEM*2*(HB_SPARE_ROWS+HB_SPARE_COLS)-1:0] spare_count;
  input wire [HB_NMEM*(HB_SPARE_ROWS+HB_SPARE_COLS)-1:0] spare_more;
  input wire [HB_NMEM*2*(HB_SPARE_ROWS+HB_SPARE_COLS)*HB_TARGET_W-1:0] spare_pos;

  localparam integer WORD_AW = HB_REG_AW - 2;
  localparam integer PAYLOAD_W = 1 + WORD_AW + 4 + 32;
  localparam integer RESPONSE_W = 1 + 32;
  localparam integer PL_WRITE_BIT = PAYLOAD_W - 1;
  localparam integer PL_ADDR_LSB = 36;
  localparam integer PL_STRB_LSB = 32;
  localparam integer SRC_APB = 0;
  localparam integer SRC_TAP = 1;

  // Domain resets. The BIST domain's comes from the top level's synchronizer, so the
  // register file leaves reset on the same edge as the units it controls.
  wire tap_rst_n;
  wire apb_rst_n;

  hb_rst_sync u_tap_rst_sync (
      .clk(tck),
      .rst_in_n(trst_n),
      .rst_out_n(tap_rst_n)
  );

  hb_rst_sync u_apb_rst_sync (
      .clk(pclk),
      .rst_in_n(presetn),
      .rst_out_n(apb_rst_n)
  );

  // TAP front end
  wire tap_tx_start;
  wire [PAYLOAD_W-1:0] tap_tx_payload;
  wire tap_tx_idle;
  wire tap_tx_armed;
  wire tap_tx_busy;
  wire tap_tx_done;
  wire tap_tx_abort;
  wire tap_tx_link;
  wire tap_tx_far_up;
  wire [RESPONSE_W-1:0] tap_tx_response;
  wire tap_xing_req;
  wire [PAYLOAD_W-1:0] tap_xing_payload;
  wire tap_xing_ack;
  wire [RESPONSE_W-1:0] tap_xing_response;
  wire tap_xing_link;
  wire tap_xing_echo;

  hb_tap u_tap (
      .clk(tck),
      .rst_n(tap_rst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .tx_start(tap_tx_start),
      .tx_payload(tap_tx_payload),
      .tx_idle(tap_tx_idle),
      .tx_armed(tap_tx_armed),
      .tx_busy(tap_tx_busy),
      .tx_done(tap_tx_done),
      .tx_abort(tap_tx_abort),
      .tx_link(tap_tx_link),
      .tx_far_up(tap_tx_far_up),
      .tx_response(tap_tx_response)
  );

  hb_xing_tx #(
      .PAYLOAD_W (PAYLOAD_W),
      .RESPONSE_W(RESPONSE_W)
  ) u_tap_tx (
      .clk(tck),
      .rst_n(tap_rst_n),
      .tx_start(tap_tx_start),
      .tx_payload(tap_tx_payload),
      .tx_idle(tap_tx_idle),
      .tx_armed(tap_tx_armed),
      .tx_busy(tap_tx_busy),
      .tx_done(tap_tx_done),
      .tx_abort(tap_tx_abort),
      .tx_link(tap_tx_link),
      .tx_far_up(tap_tx_far_up),
      .tx_response(tap_tx_response),
      .xing_rst_n(rst_n),
      .xing_req(tap_xing_req),
      .xing_payload(tap_xing_payload),
      .xing_ack(tap_xing_ack),
      .xing_response(tap_xing_response),
      .xing_link(tap_xing_link),
      .xing_echo(tap_xing_echo)
  );

  // APB front end
  wire apb_tx_start;
  wire [PAYLOAD_W-1:0] apb_tx_payload;
  wire apb_tx_idle;
  wire apb_tx_armed;
  wire apb_tx_busy;
  wire apb_tx_done;
  wire apb_tx_abort;
  wire apb_tx_link;
  wire apb_tx_far_up;
  wire [RESPONSE_W-1:0] apb_tx_response;
  wire apb_xing_req;
  wire [PAYLOAD_W-1:0] apb_xing_payload;
  wire apb_xing_ack;
  wire [RESPONSE_W-1:0] apb_xing_response;
  wire apb_xing_link;
  wire apb_xing_echo;

  hb_apb u_apb (
      .clk(pclk),
      .rst_n(apb_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pprot(pprot),
      .pstrb(pstrb),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .tx_start(apb_tx_start),
      .tx_payload(apb_tx_payload),
      .tx_idle(apb_tx_idle),
      .tx_armed(apb_tx_armed),
      .tx_done(apb_tx_done),
      .tx_abort(apb_tx_abort),
      .tx_link(apb_tx_link),
      .tx_far_up(apb_tx_far_up),
      .tx_response(apb_tx_response)
  );

  hb_xing_tx #(
      .PAYLOAD_W (PAYLOAD_W),
      .RESPONSE_W(RESPONSE_W)
  ) u_apb_tx (
      .clk(pclk),
      .rst_n(apb_rst_n),
      .tx_start(apb_tx_start),
      .tx_payload(apb_tx_payload),
      .tx_idle(apb_tx_idle),
      .tx_armed(apb_tx_armed),
      .tx_busy(apb_tx_busy),
      .tx_done(apb_tx_done),
      .tx_abort(apb_tx_abort),
      .tx_link(apb_tx_link),
      .tx_far_up(apb_tx_far_up),
      .tx_response(apb_tx_response),
      .xing_rst_n(rst_n),
      .xing_req(apb_xing_req),
      .xing_payload(apb_xing_payload),
      .xing_ack(apb_xing_ack),
      .xing_response(apb_xing_response),
      .xing_link(apb_xing_link),
      .xing_echo(apb_xing_echo)
  );

  // The APB side reads its request state only through tx_idle
  wire apb_unused = apb_tx_busy;

  // BIST-domain receivers
  wire tap_rx_pending;
  wire [PAYLOAD_W-1:0] tap_rx_payload;
  wire tap_rx_grant;
  wire tap_rx_done;
  wire apb_rx_pending;
  wire [PAYLOAD_W-1:0] apb_rx_payload;
  wire apb_rx_grant;
  wire apb_rx_done;
  wire [RESPONSE_W-1:0] regs_response;

  hb_xing_rx #(
      .PAYLOAD_W (PAYLOAD_W),
      .RESPONSE_W(RESPONSE_W)
  ) u_tap_rx (
      .clk(clk),
      .rst_n(acc_rst_n),
      .xing_req(tap_xing_req),
      .xing_payload(tap_xing_payload),
      .xing_ack(tap_xing_ack),
      .xing_response(tap_xing_response),
      .xing_link(tap_xing_link),
      .xing_echo(tap_xing_echo),
      .rx_pending(tap_rx_pending),
      .rx_payload(tap_rx_payload),
      .rx_grant(tap_rx_grant),
      .rx_done(tap_rx_done),
      .rx_response(regs_response)
  );

  hb_xing_rx #(
      .PAYLOAD_W (PAYLOAD_W),
      .RESPONSE_W(RESPONSE_W)
  ) u_apb_rx (
      .clk(clk),
      .rst_n(acc_rst_n),
      .xing_req(apb_xing_req),
      .xing_payload(apb_xing_payload),
      .xing_ack(apb_xing_ack),
      .xing_response(apb_xing_response),
      .xing_link(apb_xing_link),
      .xing_echo(apb_xing_echo),
      .rx_pending(apb_rx_pending),
      .rx_payload(apb_rx_payload),
      .rx_grant(apb_rx_grant),
      .rx_done(apb_rx_done),
      .rx_response(regs_response)
  );

  // Arbiter, APB first
  wire [PAYLOAD_W-1:0] arb_payload = apb_rx_pending ? apb_rx_payload : tap_rx_payload;

  assign apb_rx_grant = apb_rx_pending;
  assign tap_rx_grant = tap_rx_pending & ~apb_rx_pending;

  // Register file
  wire regs_done;
  wire regs_done_src;
  wire [31:0] regs_rdata;
  wire regs_err;

  hb_regs u_regs (
      .clk(clk),
      .rst_n(acc_rst_n),
      .regs_valid(apb_rx_pending | tap_rx_pending),
      .regs_src(~apb_rx_pending),
      .regs_write(arb_payload[PL_WRITE_BIT]),
      .regs_addr({arb_payload[PL_ADDR_LSB+:WORD_AW], 2'b00}),
      .regs_wdata(arb_payload[31:0]),
      .regs_strb(arb_payload[PL_STRB_LSB+:4]),
      .regs_done(regs_done),
      .regs_done_src(regs_done_src),
      .regs_rdata(regs_rdata),
      .regs_err(regs_err),
      .irq(irq),
      .alarm(alarm),
      .acc_cmd_pend(acc_cmd_pend),
      .acc_cmd_start_p(acc_cmd_start_p),
      .acc_cmd_abort_p(acc_cmd_abort_p),
      .acc_cmd_fuse_append_p(acc_cmd_fuse_append_p),
      .acc_cmd_repair_apply_p(acc_cmd_repair_apply_p),
      .acc_run_alg(acc_run_alg),
      .acc_run_ustart(acc_run_ustart),
      .acc_run_log_en(acc_run_log_en),
      .acc_run_bira_en(acc_run_bira_en),
      .acc_run_repair_en(acc_run_repair_en),
      .acc_group_en(acc_group_en),
      .acc_mem_en(acc_mem_en),
      .acc_budget(acc_budget),
      .acc_wdog(acc_wdog),
      .acc_safe_ctrl(acc_safe_ctrl),
      .acc_safe_period(acc_safe_period),
      .acc_safe_mask(acc_safe_mask),
      .acc_safe_gnt_to(acc_safe_gnt_to),
      .acc_win_rd(acc_win_rd),
      .acc_win_wr(acc_win_wr),
      .acc_win_addr(acc_win_addr),
      .acc_win_wdata(acc_win_wdata),
      .acc_win_strb(acc_win_strb),
      .seq_win_rdata(seq_win_rdata),
      .log_win_rdata(log_win_rdata),
      .fuse_win_rdata(fuse_win_rdata),
      .sched_busy(sched_busy),
      .sched_done(sched_done),
      .sched_pass(sched_pass),
      .sched_aborted(sched_aborted),
      .sched_owner(sched_owner),
      .sched_group(sched_group),
      .sched_ready(sched_ready),
      .sched_ready_pass(sched_ready_pass),
      .sched_por_ran(sched_por_ran),
      .seq_cur_elem(seq_cur_elem),
      .err_set(err_set),
      .err_info(err_info),
      .mem_done(mem_done),
      .mem_fail(mem_fail),
      .mem_skip(mem_skip),
      .mem_unrep(mem_unrep),
      .mem_repaired(mem_repaired),
      .mem_fail_count(mem_fail_count),
      .log_status(log_status),
      .fuse_status(fuse_status),
      .safe_status(safe_status),
      .safe_failed_set(safe_failed_set),
      .safe_skipped_set(safe_skipped_set),
      .spare_tested(spare_tested),
      .spare_count(spare_count),
      .spare_more(spare_more),
      .spare_pos(spare_pos)
  );

  assign regs_response = {regs_err, regs_rdata};
  assign apb_rx_done   = regs_done & (regs_done_src == SRC_APB[0]);
  assign tap_rx_done   = regs_done & (regs_done_src == SRC_TAP[0]);

endmodule
