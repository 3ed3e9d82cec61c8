// Register file of the whole register map, in the BIST clock domain. An access enters
// stage 1 with its address already decoded. In that cycle writes commit, window accesses
// go out to the owning unit and the local read mux is formed. Stage 2 ORs in the window
// read data and returns the result, so a new access can enter every cycle and each one
// sees the writes of the one before it.
module hb_regs (
    clk,
    rst_n,
    regs_valid,
    regs_src,
    regs_write,
    regs_addr,
    regs_wdata,
    regs_strb,
    regs_done,
    regs_done_src,
    regs_rdata,
    regs_err,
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
  input wire regs_valid;
  input wire regs_src;
  input wire regs_write;
  input wire [HB_REG_AW-1:0] regs_addr;
  input wire [31:0] regs_wdata;
  input wire [3:0] regs_strb;
  output wire regs_done;
  output wire regs_done_src;
  output wire [31:0] regs_rdata;
  output wire regs_err;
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

  // Local register selects
  localparam integer R_ID = 0;
  localparam integer R_BUILD = 1;
  localparam integer R_CMD = 2;
  localparam integer R_RUN_CFG = 3;
  localparam integer R_GROUP_EN = 4;
  localparam integer R_MEM_EN = 5;
  localparam integer R_BUDGET = 6;
  localparam integer R_WDOG = 7;
  localparam integer R_STATUS = 8;
  localparam integer R_ERR = 9;
  localparam integer R_MEM_DONE = 10;
  localparam integer R_MEM_FAIL = 11;
  localparam integer R_MEM_SKIP = 12;
  localparam integer R_MEM_UNREP = 13;
  localparam integer R_MEM_REPAIRED = 14;
  localparam integer R_IRQ_EN = 15;
  localparam integer R_ERR_INFO = 16;
  localparam integer R_SCRATCH = 17;
  localparam integer R_LOG_STATUS = 18;
  localparam integer R_LOG_FREE = 19;
  localparam integer R_FUSE_STATUS = 20;
  localparam integer R_SAFE_CTRL = 21;
  localparam integer R_SAFE_PERIOD = 22;
  localparam integer R_SAFE_MASK = 23;
  localparam integer R_SAFE_GNT_TO = 24;
  localparam integer R_SAFE_STATUS = 25;
  localparam integer R_SAFE_FAILED = 26;
  localparam integer R_SAFE_SKIPPED = 27;
  localparam integer R_MEM_PORTS = 28;
  localparam integer R_COUNT = 29;

  // Windows, named by the byte address bits from their LSB up
  localparam integer MS_LSB = 8;
  localparam integer REPAIR_LSB = 9;
  localparam integer PROG_LSB = 9;
  localparam integer PARAM_LSB = 9;
  localparam integer LOG_LSB = 11;
  localparam integer SPARE_LSB = 9;
  localparam integer MS_INDEX_W = MS_LSB - 2;
  localparam integer MS_SELECT_W = (HB_NMEM > 16) ? 5 : (HB_NMEM > 8) ? 4 : (HB_NMEM > 4) ? 3 : 2;
  localparam integer REPAIR_MEM_W = REPAIR_LSB - 4;
  localparam integer PARAM_INDEX_W = PARAM_LSB - 2;
  localparam integer LOG_ENTRY_W = LOG_LSB - 5;
  localparam integer SPARE_MEM_W = SPARE_LSB - 4;
  localparam integer SPARE_SELECT_W = MS_SELECT_W + 2;
  localparam integer SPARES = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam integer LOG_DEPTH_M1 = HB_LOG_DEPTH - 1;
  localparam integer NGRP_M1 = HB_NGRP - 1;
  localparam [MS_INDEX_W:0] MS_ENTRIES = HB_NMEM[MS_INDEX_W:0];
  localparam [REPAIR_MEM_W:0] REPAIR_MEMS = HB_NMEM[REPAIR_MEM_W:0];
  localparam [SPARE_MEM_W:0] SPARE_MEMS = HB_NMEM[SPARE_MEM_W:0];
  localparam integer TW = HB_TARGET_W;
  localparam [2:0] REPAIR_SPARES = SPARES[2:0];
  localparam [PARAM_INDEX_W:0] PARAM_ENTRIES = HB_PARAM_DEPTH[PARAM_INDEX_W:0];
  localparam [LOG_ENTRY_W:0] LOG_ENTRIES = HB_LOG_DEPTH[LOG_ENTRY_W:0];

  // Reset values and field masks
  localparam [31:0] ID_VALUE = {HB_ID_MAGIC, HB_BUILD_ID[7:0], HB_ID_VERSION};
  localparam [31:0] BUILD_VALUE = {
    8'd0,
    LOG_DEPTH_M1[5:0],
    HB_SPARE_COLS[1:0],
    2'd0,
    HB_SPARE_ROWS[1:0],
    2'd0,
    NGRP_M1[1:0],
    2'd0,
    HB_NMEM[5:0]
  };
  localparam [HB_RUN_ALG_W-1:0] RUN_ALG_RESET = HB_ALG_MARCHCM;
  localparam [15:0] BUDGET_RESET = 16'hFFFF;
  localparam [31:0] WDOG_RESET = 32'h0001_0000;
  localparam [31:0] SAFE_PERIOD_RESET = 32'h0010_0000;
  localparam [15:0] SAFE_GNT_TO_RESET = 16'h1000;
  localparam [31:0] SAFE_CTRL_MASK = 32'h0000_7F03;
  localparam [31:0] ERR_INFO_MASK = 32'h0000_1F1F;
  localparam [31:0] LOG_STATUS_MASK = 32'h0000_FF3F;
  localparam [31:0] FUSE_STATUS_MASK = 32'h00FF_FF03;
  localparam [31:0] SAFE_STATUS_MASK = 32'h1F01_0F1F;


  // Decode of the incoming access
  reg [R_COUNT-1:0] dec_sel;
  wire [MS_INDEX_W-1:0] dec_ms_index = regs_addr[MS_LSB-1:2];
  wire [REPAIR_MEM_W-1:0] dec_repair_mem = regs_addr[REPAIR_LSB-1:4];
  wire [1:0] dec_repair_spare = regs_addr[3:2];
  wire [PARAM_INDEX_W-1:0] dec_param_index = regs_addr[PARAM_LSB-1:2];
  wire [LOG_ENTRY_W-1:0] dec_log_entry = regs_addr[LOG_LSB-1:5];
  wire [SPARE_MEM_W-1:0] dec_spare_mem = regs_addr[SPARE_LSB-1:4];

  wire dec_in_ms = (regs_addr[HB_REG_AW-1:MS_LSB] == HB_REG_MEM_STAT[HB_REG_AW-1:MS_LSB]) &
      ({1'b0, dec_ms_index} < MS_ENTRIES);
  wire dec_in_repair = (regs_addr[HB_REG_AW-1:REPAIR_LSB] ==
      HB_REG_REPAIR[HB_REG_AW-1:REPAIR_LSB]) & ({1'b0, dec_repair_mem} < REPAIR_MEMS) &
      ({1'b0, dec_repair_spare} < REPAIR_SPARES);
  wire dec_in_spare = (regs_addr[HB_REG_AW-1:SPARE_LSB] == HB_REG_SPARE[HB_REG_AW-1:SPARE_LSB]) &
      ({1'b0, dec_spare_mem} < SPARE_MEMS) & ({1'b0, dec_repair_spare} < REPAIR_SPARES);
  wire dec_in_prog = regs_addr[HB_REG_AW-1:PROG_LSB] == HB_REG_PROG[HB_REG_AW-1:PROG_LSB];
  wire dec_in_param = (regs_addr[HB_REG_AW-1:PARAM_LSB] == HB_REG_PARAM[HB_REG_AW-1:PARAM_LSB]) &
      ({1'b0, dec_param_index} < PARAM_ENTRIES);
  wire dec_param_fixed = dec_param_index == {PARAM_INDEX_W{1'b0}};
  wire dec_in_log = (regs_addr[HB_REG_AW-1:LOG_LSB] == HB_REG_LOG[HB_REG_AW-1:LOG_LSB]) &
      ({1'b0, dec_log_entry} < LOG_ENTRIES);

  always @(*) begin
    dec_sel = {R_COUNT{1'b0}};
    case (regs_addr)
      HB_REG_ID: dec_sel[R_ID] = 1'b1;
      HB_REG_BUILD: dec_sel[R_BUILD] = 1'b1;
      HB_REG_CMD: dec_sel[R_CMD] = 1'b1;
      HB_REG_RUN_CFG: dec_sel[R_RUN_CFG] = 1'b1;
      HB_REG_GROUP_EN: dec_sel[R_GROUP_EN] = 1'b1;
      HB_REG_MEM_EN: dec_sel[R_MEM_EN] = 1'b1;
      HB_REG_BUDGET: dec_sel[R_BUDGET] = 1'b1;
      HB_REG_WDOG: dec_sel[R_WDOG] = 1'b1;
      HB_REG_STATUS: dec_sel[R_STATUS] = 1'b1;
      HB_REG_ERR: dec_sel[R_ERR] = 1'b1;
      HB_REG_MEM_DONE: dec_sel[R_MEM_DONE] = 1'b1;
      HB_REG_MEM_FAIL: dec_sel[R_MEM_FAIL] = 1'b1;
      HB_REG_MEM_SKIP: dec_sel[R_MEM_SKIP] = 1'b1;
      HB_REG_MEM_UNREP: dec_sel[R_MEM_UNREP] = 1'b1;
      HB_REG_MEM_REPAIRED: dec_sel[R_MEM_REPAIRED] = 1'b1;
      HB_REG_IRQ_EN: dec_sel[R_IRQ_EN] = 1'b1;
      HB_REG_ERR_INFO: dec_sel[R_ERR_INFO] = 1'b1;
      HB_REG_SCRATCH: dec_sel[R_SCRATCH] = 1'b1;
      HB_REG_LOG_STATUS: dec_sel[R_LOG_STATUS] = 1'b1;
      HB_REG_LOG_FREE: dec_sel[R_LOG_FREE] = 1'b1;
      HB_REG_FUSE_STATUS: dec_sel[R_FUSE_STATUS] = 1'b1;
      HB_REG_SAFE_CTRL: dec_sel[R_SAFE_CTRL] = 1'b1;
      HB_REG_SAFE_PERIOD: dec_sel[R_SAFE_PERIOD] = 1'b1;
      HB_REG_SAFE_MASK: dec_sel[R_SAFE_MASK] = 1'b1;
      HB_REG_SAFE_GNT_TO: dec_sel[R_SAFE_GNT_TO] = 1'b1;
      HB_REG_SAFE_STATUS: dec_sel[R_SAFE_STATUS] = 1'b1;
      HB_REG_SAFE_FAILED: dec_sel[R_SAFE_FAILED] = 1'b1;
      HB_REG_SAFE_SKIPPED: dec_sel[R_SAFE_SKIPPED] = 1'b1;
      HB_REG_MEM_PORTS: dec_sel[R_MEM_PORTS] = 1'b1;
      default: dec_sel = {R_COUNT{1'b0}};
    endcase
  end

  wire dec_local_ro = dec_sel[R_ID] | dec_sel[R_BUILD] | dec_sel[R_STATUS] |
      dec_sel[R_MEM_DONE] | dec_sel[R_MEM_FAIL] | dec_sel[R_MEM_SKIP] | dec_sel[R_MEM_UNREP] |
      dec_sel[R_MEM_REPAIRED] | dec_sel[R_ERR_INFO] | dec_sel[R_LOG_STATUS] |
      dec_sel[R_FUSE_STATUS] | dec_sel[R_SAFE_STATUS] | dec_sel[R_MEM_PORTS];
  wire dec_run_reg = dec_sel[R_RUN_CFG] | dec_sel[R_GROUP_EN] | dec_sel[R_MEM_EN] |
      dec_sel[R_BUDGET] | dec_sel[R_WDOG];
  wire dec_window = dec_in_repair | dec_in_prog | dec_in_param | dec_in_log;

  // Stage 1
  reg s1_valid_q;
  reg s1_src_q;
  reg s1_write_q;
  reg [HB_REG_AW-1:0] s1_addr_q;
  reg [31:0] s1_wdata_q;
  reg [3:0] s1_strb_q;
  reg [R_COUNT-1:0] s1_sel_q;
  reg [MS_SELECT_W-1:0] s1_ms_index_q;
  reg s1_ms_q;
  reg [SPARE_SELECT_W-1:0] s1_spare_index_q;
  reg s1_spare_q;
  reg s1_window_q;
  reg s1_window_wr_q;
  reg s1_mapped_q;
  reg s1_read_only_q;
  reg s1_guarded_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_src_q <= 1'b0;
      s1_write_q <= 1'b0;
      s1_addr_q <= {HB_REG_AW{1'b0}};
      s1_wdata_q <= 32'd0;
      s1_strb_q <= 4'd0;
      s1_sel_q <= {R_COUNT{1'b0}};
      s1_ms_index_q <= {MS_SELECT_W{1'b0}};
      s1_ms_q <= 1'b0;
      s1_spare_index_q <= {SPARE_SELECT_W{1'b0}};
      s1_spare_q <= 1'b0;
      s1_window_q <= 1'b0;
      s1_window_wr_q <= 1'b0;
      s1_mapped_q <= 1'b0;
      s1_read_only_q <= 1'b0;
      s1_guarded_q <= 1'b0;
    end else begin
      s1_valid_q <= regs_valid;
      if (regs_valid) begin
        s1_src_q <= regs_src;
        s1_write_q <= regs_write;
        s1_addr_q <= regs_addr;
        s1_wdata_q <= regs_wdata;
        s1_strb_q <= regs_strb;
        s1_sel_q <= dec_sel;
        s1_ms_index_q <= dec_ms_index[MS_SELECT_W-1:0];
        s1_ms_q <= dec_in_ms;
        s1_spare_index_q <= {dec_spare_mem[MS_SELECT_W-1:0], dec_repair_spare};
        s1_spare_q <= dec_in_spare;
        s1_window_q <= dec_window;
        s1_window_wr_q <= dec_in_prog | (dec_in_param & ~dec_param_fixed) | dec_sel[R_LOG_FREE];
        s1_mapped_q <= (|dec_sel) | dec_in_ms | dec_in_spare | dec_window;
        s1_read_only_q <= dec_local_ro | dec_in_ms | dec_in_spare | dec_in_repair | dec_in_log |
            (dec_in_param & dec_param_fixed);
        s1_guarded_q <= dec_run_reg | dec_in_prog | dec_in_param;
      end
    end
  end

  // Register state
  reg cmd_start_q;
  reg cmd_abort_q;
  reg cmd_fuse_append_q;
  reg cmd_repair_apply_q;
  reg [1:0] cmd_tail_q;
  reg [HB_RUN_ALG_W-1:0] run_alg_q;
  reg [HB_RUN_USTART_W-1:0] run_ustart_q;
  reg run_log_en_q;
  reg run_bira_en_q;
  reg run_repair_en_q;
  reg [HB_NGRP-1:0] group_en_q;
  reg [HB_NMEM-1:0] mem_en_q;
  reg [15:0] budget_q;
  reg [31:0] wdog_q;
  reg [HB_ERR_W-1:0] err_q;
  reg [2:0] irq_en_q;
  reg [31:0] scratch_q;
  reg [31:0] safe_ctrl_q;
  reg [31:0] safe_period_q;
  reg [HB_NMEM-1:0] safe_mask_q;
  reg [15:0] safe_gnt_to_q;
  reg [HB_NMEM-1:0] safe_failed_q;
  reg [HB_NMEM-1:0] safe_skipped_q;
  reg irq_q;

  // The log shows LOG_WAIT above its LOG_STATUS fields
  wire log_wait = log_status[16];

  // Refusals
  // A start pulse still on its way to the scheduler counts as busy, because the
  // scheduler raises sched_busy only in the cycle after it.
  wire s1_engine_held = sched_busy | (sched_owner == HB_OWN_POR) | cmd_start_q;
  wire s1_alg_defined = (run_alg_q <= HB_ALG_DISTURB) | (run_alg_q == HB_ALG_TWOPORT) |
      (run_alg_q == HB_ALG_USER);

  // The fuse controller and the scheduler show FUSE_STATUS.BUSY up to three cycles after
  // the command pulse, so every accepted command holds off the next one for that long.
  wire s1_cmd_held = cmd_start_q | cmd_fuse_append_q | cmd_repair_apply_q | (|cmd_tail_q);
  wire s1_fuse_busy = fuse_status[HB_FS_BUSY];
  wire s1_fuse_loaded = fuse_status[HB_FS_LOADED];
  wire s1_cmd_free = (sched_owner == HB_OWN_NONE) & ~s1_engine_held & ~s1_cmd_held &
      sched_ready & ~s1_fuse_busy;
  wire s1_start_free = s1_cmd_free & s1_alg_defined & (~run_bira_en_q | s1_fuse_loaded);
  wire s1_append_free = s1_cmd_free & s1_fuse_loaded;

  // Command bits of a CMD write
  wire s1_cmd_byte = s1_sel_q[R_CMD] & s1_strb_q[0];
  wire s1_start_req = s1_cmd_byte & s1_wdata_q[HB_CMD_START];
  wire s1_append_req = s1_cmd_byte & s1_wdata_q[HB_CMD_FUSE_APPEND];
  wire s1_apply_req = s1_cmd_byte & s1_wdata_q[HB_CMD_REPAIR_APPLY];
  wire s1_cmd_many = (s1_start_req & s1_append_req) | (s1_start_req & s1_apply_req) |
      (s1_append_req & s1_apply_req);

  wire s1_refused = s1_write_q & ((s1_guarded_q & s1_engine_held) |
      (s1_start_req & ~s1_start_free) | (s1_append_req & ~s1_append_free) |
      (s1_apply_req & ~s1_cmd_free) | s1_cmd_many);
  wire s1_err = ~s1_mapped_q | (s1_write_q & s1_read_only_q) | s1_refused;
  wire s1_commit = s1_valid_q & s1_write_q & ~s1_err;

  wire [31:0] s1_bytes = {
    {8{s1_strb_q[3]}}, {8{s1_strb_q[2]}}, {8{s1_strb_q[1]}}, {8{s1_strb_q[0]}}
  };
  wire [31:0] s1_set_bits = s1_wdata_q & s1_bytes;

  // Merged write value of each RW register
  wire [31:0] run_cfg_value;
  wire [31:0] group_en_value = {{(32 - HB_NGRP) {1'b0}}, group_en_q};
  wire [31:0] mem_en_value;
  wire [31:0] safe_mask_value;
  wire [31:0] run_cfg_next = (run_cfg_value & ~s1_bytes) | s1_set_bits;
  wire [HB_NGRP-1:0] group_en_next = (group_en_q & ~s1_bytes[HB_NGRP-1:0]) |
      s1_set_bits[HB_NGRP-1:0];
  wire [HB_NMEM-1:0] mem_en_next = (mem_en_q & ~s1_bytes[HB_NMEM-1:0]) | s1_set_bits[HB_NMEM-1:0];
  wire [15:0] budget_next = (budget_q & ~s1_bytes[15:0]) | s1_set_bits[15:0];
  wire [31:0] wdog_next = (wdog_q & ~s1_bytes) | s1_set_bits;
  wire [31:0] scratch_next = (scratch_q & ~s1_bytes) | s1_set_bits;
  wire [31:0] safe_ctrl_next = (safe_ctrl_q & ~s1_bytes) | s1_set_bits;
  wire [31:0] safe_period_next = (safe_period_q & ~s1_bytes) | s1_set_bits;
  wire [HB_NMEM-1:0] safe_mask_next = (safe_mask_q & ~s1_bytes[HB_NMEM-1:0]) |
      s1_set_bits[HB_NMEM-1:0];
  wire [15:0] safe_gnt_to_next = (safe_gnt_to_q & ~s1_bytes[15:0]) | s1_set_bits[15:0];

  generate
    if (HB_NMEM < 32) begin : g_mem_pad
      assign mem_en_value = {{(32 - HB_NMEM) {1'b0}}, mem_en_q};
      assign safe_mask_value = {{(32 - HB_NMEM) {1'b0}}, safe_mask_q};
    end else begin : g_mem_full
      assign mem_en_value = mem_en_q;
      assign safe_mask_value = safe_mask_q;
    end
  endgenerate

  assign run_cfg_value = {
    13'd0, run_repair_en_q, run_bira_en_q, run_log_en_q, 2'd0, run_ustart_q, 3'd0, run_alg_q
  };

  // Write-one-to-clear registers. A set pulse wins over a clear in the same cycle.
  function automatic [31:0] w1c_next;
    input [31:0] value;
    input clear;
    input [31:0] clear_bits;
    input [31:0] set_bits;
    begin
      w1c_next = (value & ~(clear ? clear_bits : 32'd0)) | set_bits;
    end
  endfunction

  wire err_clear = s1_commit & s1_sel_q[R_ERR];
  wire failed_clear = s1_commit & s1_sel_q[R_SAFE_FAILED];
  wire skipped_clear = s1_commit & s1_sel_q[R_SAFE_SKIPPED];
  wire [31:0] err_wide = {{(32 - HB_ERR_W) {1'b0}}, err_q};
  wire [31:0] err_set_wide = {{(32 - HB_ERR_W) {1'b0}}, err_set};
  wire [31:0] failed_wide = widen_mem(safe_failed_q);
  wire [31:0] failed_set_wide = widen_mem(safe_failed_set);
  wire [31:0] skipped_wide = widen_mem(safe_skipped_q);
  wire [31:0] skipped_set_wide = widen_mem(safe_skipped_set);
  wire [31:0] err_next = w1c_next(err_wide, err_clear, s1_set_bits, err_set_wide);
  wire [31:0] safe_failed_next = w1c_next(failed_wide, failed_clear, s1_set_bits, failed_set_wide);
  wire [31:0] safe_skipped_next = w1c_next(
      skipped_wide, skipped_clear, s1_set_bits, skipped_set_wide
  );
  wire err_next_unused = ^err_next[31:HB_ERR_W];

  generate
    if (HB_NMEM < 32) begin : g_w1c_pad
      wire mem_next_unused = ^{safe_failed_next[31:HB_NMEM], safe_skipped_next[31:HB_NMEM]};
    end
  endgenerate

  // Writes and command pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_start_q <= 1'b0;
      cmd_abort_q <= 1'b0;
      cmd_fuse_append_q <= 1'b0;
      cmd_repair_apply_q <= 1'b0;
      cmd_tail_q <= 2'd0;
      run_alg_q <= RUN_ALG_RESET;
      run_ustart_q <= {HB_RUN_USTART_W{1'b0}};
      run_log_en_q <= 1'b0;
      run_bira_en_q <= 1'b0;
      run_repair_en_q <= 1'b0;
      group_en_q <= {HB_NGRP{1'b1}};
      mem_en_q <= {HB_NMEM{1'b1}};
      budget_q <= BUDGET_RESET;
      wdog_q <= WDOG_RESET;
      err_q <= {HB_ERR_W{1'b0}};
      irq_en_q <= 3'd0;
      scratch_q <= 32'd0;
      safe_ctrl_q <= 32'd0;
      safe_period_q <= SAFE_PERIOD_RESET;
      safe_mask_q <= {HB_NMEM{1'b0}};
      safe_gnt_to_q <= SAFE_GNT_TO_RESET;
      safe_failed_q <= {HB_NMEM{1'b0}};
      safe_skipped_q <= {HB_NMEM{1'b0}};
      irq_q <= 1'b0;
    end else begin
      cmd_start_q <= s1_commit & s1_start_req;
      cmd_abort_q <= s1_commit & s1_sel_q[R_CMD] & s1_set_bits[HB_CMD_ABORT];
      cmd_fuse_append_q <= s1_commit & s1_append_req;
      cmd_repair_apply_q <= s1_commit & s1_apply_req;
      cmd_tail_q <= {cmd_tail_q[0], cmd_start_q | cmd_fuse_append_q | cmd_repair_apply_q};

      if (s1_commit & s1_sel_q[R_RUN_CFG]) begin
        run_alg_q <= run_cfg_next[HB_RUN_ALG_LSB+:HB_RUN_ALG_W];
        run_ustart_q <= run_cfg_next[HB_RUN_USTART_LSB+:HB_RUN_USTART_W];
        run_log_en_q <= run_cfg_next[HB_RUN_LOG_BIT];
        run_bira_en_q <= run_cfg_next[HB_RUN_BIRA_BIT];
        run_repair_en_q <= run_cfg_next[HB_RUN_REPAIR_BIT];
      end
      if (s1_commit & s1_sel_q[R_GROUP_EN]) group_en_q <= group_en_next;
      if (s1_commit & s1_sel_q[R_MEM_EN]) mem_en_q <= mem_en_next;
      if (s1_commit & s1_sel_q[R_BUDGET]) budget_q <= budget_next;
      if (s1_commit & s1_sel_q[R_WDOG]) wdog_q <= wdog_next;
      if (s1_commit & s1_sel_q[R_IRQ_EN]) irq_en_q <= s1_strb_q[0] ? s1_wdata_q[2:0] : irq_en_q;
      if (s1_commit & s1_sel_q[R_SCRATCH]) scratch_q <= scratch_next;
      if (s1_commit & s1_sel_q[R_SAFE_CTRL]) safe_ctrl_q <= safe_ctrl_next & SAFE_CTRL_MASK;
      if (s1_commit & s1_sel_q[R_SAFE_PERIOD]) safe_period_q <= safe_period_next;
      if (s1_commit & s1_sel_q[R_SAFE_MASK]) safe_mask_q <= safe_mask_next;
      if (s1_commit & s1_sel_q[R_SAFE_GNT_TO]) safe_gnt_to_q <= safe_gnt_to_next;

      err_q <= err_next[HB_ERR_W-1:0];
      safe_failed_q <= safe_failed_next[HB_NMEM-1:0];
      safe_skipped_q <= safe_skipped_next[HB_NMEM-1:0];

      irq_q <= (sched_done & irq_en_q[HB_IRQ_DONE]) | (log_wait & irq_en_q[HB_IRQ_LOG]) |
          ((err_q[HB_ERR_SAFE] | err_q[HB_ERR_GNT]) & irq_en_q[HB_IRQ_SAFE]);
    end
  end

  // Read values
  wire [31:0] status_value = {
    6'd0,
    sched_group,
    2'd0,
    seq_cur_elem,
    6'd0,
    sched_owner,
    log_wait,
    sched_por_ran,
    sched_ready_pass,
    sched_ready,
    sched_aborted,
    sched_pass,
    sched_done,
    sched_busy
  };

  wire [HB_NMEM*32-1:0] ms_words;
  wire [HB_NMEM*4*32-1:0] spare_words;
  wire [32*R_COUNT-1:0] local_values;
  reg [31:0] s1_local_rdata;

  genvar mem_index;
  generate
    for (mem_index = 0; mem_index < HB_NMEM; mem_index = mem_index + 1) begin : g_ms
      assign ms_words[32*mem_index+:32] = {
        11'd0,
        mem_repaired[mem_index],
        mem_unrep[mem_index],
        mem_skip[mem_index],
        mem_done[mem_index],
        mem_fail[mem_index],
        mem_fail_count[HB_MS_COUNT_W*mem_index+:HB_MS_COUNT_W]
      };
    end
  endgenerate

  // SPARE words, four slots per memory as the address has them
  genvar spare_mem;
  genvar spare_slot;
  generate
    for (spare_mem = 0; spare_mem < HB_NMEM; spare_mem = spare_mem + 1) begin : g_spare_mem
      for (spare_slot = 0; spare_slot < 4; spare_slot = spare_slot + 1) begin : g_spare_slot
        localparam integer ENTRY = SPARES * spare_mem + spare_slot;
        if (spare_slot < SPARES) begin : g_used
          assign spare_words[32*(4*spare_mem+spare_slot)+:32] = {
            spare_more[ENTRY],
            spare_count[2*ENTRY+:2],
            spare_pos[(2*ENTRY+1)*TW+:TW],
            2'd0,
            spare_tested[ENTRY],
            spare_pos[2*ENTRY*TW+:TW]
          };
        end else begin : g_unused
          assign spare_words[32*(4*spare_mem+spare_slot)+:32] = 32'd0;
        end
      end
    end
  endgenerate

  function automatic [31:0] widen_mem;
    input [HB_NMEM-1:0] bits;
    reg [31:0] word;
    begin
      word = 32'd0;
      word[HB_NMEM-1:0] = bits;
      widen_mem = word;
    end
  endfunction

  assign local_values[32*R_ID+:32] = ID_VALUE;
  assign local_values[32*R_BUILD+:32] = BUILD_VALUE;
  assign local_values[32*R_CMD+:32] = 32'd0;
  assign local_values[32*R_RUN_CFG+:32] = run_cfg_value;
  assign local_values[32*R_GROUP_EN+:32] = group_en_value;
  assign local_values[32*R_MEM_EN+:32] = mem_en_value;
  assign local_values[32*R_BUDGET+:32] = {16'd0, budget_q};
  assign local_values[32*R_WDOG+:32] = wdog_q;
  assign local_values[32*R_STATUS+:32] = status_value;
  assign local_values[32*R_ERR+:32] = {{(32 - HB_ERR_W) {1'b0}}, err_q};
  assign local_values[32*R_MEM_DONE+:32] = widen_mem(mem_done);
  assign local_values[32*R_MEM_FAIL+:32] = widen_mem(mem_fail);
  assign local_values[32*R_MEM_SKIP+:32] = widen_mem(mem_skip);
  assign local_values[32*R_MEM_UNREP+:32] = widen_mem(mem_unrep);
  assign local_values[32*R_MEM_REPAIRED+:32] = widen_mem(mem_repaired);
  assign local_values[32*R_IRQ_EN+:32] = {29'd0, irq_en_q};
  assign local_values[32*R_ERR_INFO+:32] = err_info & ERR_INFO_MASK;
  assign local_values[32*R_SCRATCH+:32] = scratch_q;
  assign local_values[32*R_LOG_STATUS+:32] = log_status & LOG_STATUS_MASK;
  assign local_values[32*R_LOG_FREE+:32] = 32'd0;
  assign local_values[32*R_FUSE_STATUS+:32] = fuse_status & FUSE_STATUS_MASK;
  assign local_values[32*R_SAFE_CTRL+:32] = safe_ctrl_q;
  assign local_values[32*R_SAFE_PERIOD+:32] = safe_period_q;
  assign local_values[32*R_SAFE_MASK+:32] = safe_mask_value;
  assign local_values[32*R_SAFE_GNT_TO+:32] = {16'd0, safe_gnt_to_q};
  assign local_values[32*R_SAFE_STATUS+:32] = safe_status & SAFE_STATUS_MASK;
  assign local_values[32*R_SAFE_FAILED+:32] = widen_mem(safe_failed_q);
  assign local_values[32*R_SAFE_SKIPPED+:32] = widen_mem(safe_skipped_q);
  assign local_values[32*R_MEM_PORTS+:32] = widen_mem(HB_TWO_PORT_MASK[HB_NMEM-1:0]);

  // Local read mux, one-hot select from stage 1
  always @(*) begin : b_reg_index
    integer reg_index;
    s1_local_rdata = 32'd0;
    for (reg_index = 0; reg_index < R_COUNT; reg_index = reg_index + 1) begin
      s1_local_rdata = s1_local_rdata | ({32{s1_sel_q[reg_index]}} &
          local_values[32*reg_index+:32]);
    end
  end

  wire [31:0] s1_ms_rdata = ms_words[32*s1_ms_index_q+:32];
  wire [31:0] s1_spare_rdata = spare_words[32*s1_spare_index_q+:32];
  wire s1_reads = s1_valid_q & ~s1_write_q & ~s1_err;

  // Window bus
  assign acc_win_rd = s1_reads & s1_window_q;
  assign acc_win_wr = s1_commit & s1_window_wr_q;
  assign acc_win_addr = s1_addr_q;
  assign acc_win_wdata = s1_wdata_q;
  assign acc_win_strb = s1_strb_q;

  // Stage 2
  reg s2_valid_q;
  reg s2_src_q;
  reg s2_err_q;
  reg s2_window_q;
  reg [31:0] s2_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q  <= 1'b0;
      s2_src_q    <= 1'b0;
      s2_err_q    <= 1'b0;
      s2_window_q <= 1'b0;
      s2_rdata_q  <= 32'd0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_src_q <= s1_src_q;
      s2_err_q <= s1_err;
      s2_window_q <= acc_win_rd;
      s2_rdata_q  <= s1_reads ? (s1_local_rdata | (s1_ms_q ? s1_ms_rdata : 32'd0) |
          (s1_spare_q ? s1_spare_rdata : 32'd0)) : 32'd0;
    end
  end

  wire [31:0] s2_window_rdata = seq_win_rdata | log_win_rdata | fuse_win_rdata;

  assign regs_done = s2_valid_q;
  assign regs_done_src = s2_src_q;
  assign regs_rdata = s2_rdata_q | (s2_window_q ? s2_window_rdata : 32'd0);
  assign regs_err = s2_err_q;

  // A command write in stage 1 or its pulse holds off an in-field claim
  assign acc_cmd_pend = (s1_valid_q & s1_write_q & (s1_start_req | s1_append_req | s1_apply_req)) |
      cmd_start_q | cmd_fuse_append_q | cmd_repair_apply_q;

  // Configuration outputs
  assign irq = irq_q;
  assign alarm = err_q[HB_ERR_SAFE];
  assign acc_cmd_start_p = cmd_start_q;
  assign acc_cmd_abort_p = cmd_abort_q;
  assign acc_cmd_fuse_append_p = cmd_fuse_append_q;
  assign acc_cmd_repair_apply_p = cmd_repair_apply_q;
  assign acc_run_alg = run_alg_q;
  assign acc_run_ustart = run_ustart_q;
  assign acc_run_log_en = run_log_en_q;
  assign acc_run_bira_en = run_bira_en_q;
  assign acc_run_repair_en = run_repair_en_q;
  assign acc_group_en = group_en_q;
  assign acc_mem_en = mem_en_q;
  assign acc_budget = budget_q;
  assign acc_wdog = wdog_q;
  assign acc_safe_ctrl = safe_ctrl_q;
  assign acc_safe_period = safe_period_q;
  assign acc_safe_mask = safe_mask_q;
  assign acc_safe_gnt_to = safe_gnt_to_q;

endmodule
