// Fuse controller invariants: the table only grows, macro pins, status and window reads
module hb_fuse_chk (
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
    fuse_tab_valid,
    fuse_tab_target,
    fuse_tab_fused,
    acc_win_rd,
    fuse_win_rdata,
    fuse_addr,
    fuse_rd,
    fuse_rdata,
    fuse_pgm,
    fuse_busy,
    fuse_state_q,
    fuse_bit_q,
    fuse_append_word
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int S = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam int NE = HB_NMEM * S;
  localparam int TW = HB_TARGET_W;
  localparam int NREC = HB_FUSE_WORDS / 2;
  localparam int RECORD_W = HB_FUSE_AW - 1;

  input wire clk;
  input wire rst_n;
  input wire sched_fuse_load_p;
  input wire fuse_load_done_p;
  input wire acc_cmd_fuse_append_p;
  input wire fuse_ctl_busy;
  input wire fuse_loaded;
  input wire fuse_err_p;
  input wire rchain_busy;
  input wire [31:0] fuse_status;
  input wire alloc_wr_p;
  input wire [4:0] alloc_wr_mem;
  input wire [1:0] alloc_wr_spare;
  input wire [NE-1:0] fuse_tab_valid;
  input wire [NE*TW-1:0] fuse_tab_target;
  input wire [NE-1:0] fuse_tab_fused;
  input wire acc_win_rd;
  input wire [31:0] fuse_win_rdata;
  input wire [HB_FUSE_AW-1:1] fuse_addr;
  input wire fuse_rd;
  input wire [31:0] fuse_rdata;
  input wire fuse_pgm;
  input wire fuse_busy;
  input wire [4:0] fuse_state_q;
  input wire [4:0] fuse_bit_q;
  input wire [31:0] fuse_append_word;

  function automatic logic [NE*TW-1:0] target_mask(input logic [NE-1:0] valid);
    logic [NE*TW-1:0] mask = '0;
    for (int entry = 0; entry < NE; entry++) begin
      if (valid[entry]) mask[entry*TW+:TW] = '1;
    end
    return mask;
  endfunction

  function automatic bit alloc_free(input logic [4:0] mem, input logic [1:0] spare,
                                    input logic [NE-1:0] valid);
    if (int'(mem) >= HB_NMEM || int'(spare) >= S) return 1'b0;
    return !valid[int'(mem)*S+int'(spare)];
  endfunction

  // Previous cycle
  logic [NE-1:0] valid_past;
  logic [NE-1:0] fused_past;
  logic [NE*TW-1:0] target_past;
  logic busy_past;
  logic win_rd_past;
  logic pgm_q;
  logic loaded_q;

  always @(posedge clk) begin
    valid_past  <= fuse_tab_valid;
    fused_past  <= fuse_tab_fused;
    target_past <= fuse_tab_target;
    busy_past   <= fuse_ctl_busy;
    win_rd_past <= acc_win_rd;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pgm_q <= 1'b0;
      loaded_q <= 1'b0;
    end else begin
      pgm_q <= fuse_pgm;
      loaded_q <= fuse_loaded;
    end
  end

  // Cycles since the last program pulse while the macro's busy has stayed high
  logic macro_busy_q;
  logic waiting_q;
  int   wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      macro_busy_q <= 1'b0;
      waiting_q <= 1'b0;
      wait_q <= 0;
    end else begin
      macro_busy_q <= fuse_busy;
      if (fuse_pgm) begin
        waiting_q <= 1'b1;
        wait_q <= 1;
      end else if (waiting_q && fuse_busy && fuse_ctl_busy) begin
        wait_q <= wait_q + 1;
      end else begin
        waiting_q <= 1'b0;
      end
    end
  end

  // Consecutive cycles before this one in which a bit was due: the controller holds a 1 bit
  // of the record (ST_APP_BIT) that it has not pulsed yet
  localparam logic [4:0] APP_BIT = 5'd10;

  logic due;
  logic due_q;
  int   due_run_q;

  assign due = fuse_state_q == APP_BIT && fuse_append_word[fuse_bit_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= 1'b0;
      due_run_q <= 0;
    end else begin
      due_q <= due;
      due_run_q <= due ? due_run_q + 1 : 0;
    end
  end

  // Whether a read of record USED returned a 1 bit since USED last moved. The word of a read
  // is fuse_rdata in the cycle after fuse_rd.
  logic [7:0] used;
  logic [7:0] used_q;
  logic [7:0] pin_record;
  logic read_q;
  logic [RECORD_W-1:0] read_record_q;
  logic shows;
  logic shown_q;

  assign used = fuse_status[HB_FS_USED_LSB+:8];
  assign pin_record = 8'(fuse_addr[HB_FUSE_AW-1:1]);
  assign shows = fuse_loaded && read_q && 8'(read_record_q) == used && fuse_rdata != '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      read_q <= 1'b0;
      read_record_q <= '0;
      shown_q <= 1'b0;
    end else begin
      used_q <= used;
      read_q <= fuse_rd;
      read_record_q <= fuse_addr[HB_FUSE_AW-1:1];
      shown_q <= (used != used_q) ? shows : (shown_q || shows);
    end
  end

  // Rules
  localparam int RULES = 26;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    ALLOC_FREE,
    VALID_STAYS,
    FUSED_STAYS,
    FUSED_VALID,
    TARGET_STAYS,
    PINS_EXCLUSIVE,
    PGM_SINGLE,
    PINS_BUSY,
    LOAD_IDLE,
    APPEND_IDLE,
    STATUS_BUSY,
    STATUS_LOADED,
    STATUS_USED,
    STATUS_BAD,
    LOADED_STAYS,
    DONE_LOADED,
    ERR_FROM_WORK,
    WIN_QUIET,
    PGM_OVER_IDLE,
    PGM_TIMEOUT,
    ERR_AT_TIMEOUT,
    DUE_TIMEOUT,
    DUE_ENDS,
    USED_STEP,
    USED_COUNTS,
    PINS_RECORD
  } rule_e;

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // A pulse only over a low busy, and a busy still high in the 256th cycle after its pulse
    // ends the append with ERR.FUSE in the next cycle
    broken[PGM_OVER_IDLE] = fuse_pgm && macro_busy_q;
    broken[PGM_TIMEOUT] = waiting_q && wait_q > HB_FUSE_PGM_TIMEOUT && fuse_ctl_busy;
    broken[ERR_AT_TIMEOUT] = waiting_q && (wait_q == HB_FUSE_PGM_TIMEOUT + 1) != fuse_err_p;

    // A due bit waits at most 256 cycles after the first for a low busy, and ends with its
    // pulse or with ERR.FUSE at the time-out
    broken[DUE_TIMEOUT] = due && due_run_q > HB_FUSE_PGM_TIMEOUT;
    broken[DUE_ENDS] = due_q && !due &&
        !(fuse_pgm || (fuse_err_p && due_run_q == HB_FUSE_PGM_TIMEOUT + 1));

    // The allocator writes only free entries of the build
    broken[ALLOC_FREE] = alloc_wr_p && !alloc_free(alloc_wr_mem, alloc_wr_spare, fuse_tab_valid);

    // Nothing but reset removes or changes an entry
    broken[VALID_STAYS] = (valid_past & ~fuse_tab_valid) != '0;
    broken[FUSED_STAYS] = (fused_past & ~fuse_tab_fused) != '0;
    broken[FUSED_VALID] = (fuse_tab_fused & ~fuse_tab_valid) != '0;
    broken[TARGET_STAYS] = ((fuse_tab_target ^ target_past) & target_mask(valid_past)) != '0;

    // Macro pins
    broken[PINS_EXCLUSIVE] = fuse_rd && fuse_pgm;
    broken[PGM_SINGLE] = pgm_q && fuse_pgm;
    broken[PINS_BUSY] = (fuse_rd || fuse_pgm) && !fuse_ctl_busy;

    // Requests arrive only while the controller is idle
    broken[LOAD_IDLE] = sched_fuse_load_p && fuse_ctl_busy;
    broken[APPEND_IDLE] = acc_cmd_fuse_append_p && !(!fuse_ctl_busy && fuse_loaded);

    // Status
    broken[STATUS_BUSY] = fuse_status[HB_FS_BUSY] != (fuse_ctl_busy || rchain_busy);
    broken[STATUS_LOADED] = fuse_status[HB_FS_LOADED] != fuse_loaded;
    broken[STATUS_USED] = int'(fuse_status[HB_FS_USED_LSB+:8]) > NREC;
    broken[STATUS_BAD] = fuse_status[HB_FS_BAD_LSB+:8] > fuse_status[HB_FS_USED_LSB+:8];
    broken[LOADED_STAYS] = loaded_q && !fuse_loaded;
    broken[DONE_LOADED] = fuse_load_done_p && !fuse_loaded;
    broken[ERR_FROM_WORK] = fuse_err_p && !busy_past;

    // With the table loaded, USED moves by one and only after a read of record USED returned
    // a 1 bit, so no blank record stands in front of a used one. Such a read is counted
    // before the next pin operation and before the controller goes idle, and pins reach
    // only record USED or the one below it.
    broken[USED_STEP] = loaded_q && fuse_loaded && used != used_q && !(used == used_q + 1 && shown_q);
    broken[USED_COUNTS] = shown_q && used == used_q && (fuse_rd || fuse_pgm || !fuse_ctl_busy);
    broken[PINS_RECORD] = fuse_loaded && (fuse_rd || fuse_pgm) &&
        pin_record != used && pin_record + 1 != used;

    // Window data only in the cycle after a read
    broken[WIN_QUIET] = !win_rd_past && fuse_win_rdata != '0;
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

  a_rules :
  assert property (@(posedge clk) disable iff (!rst_n) broken == '0)
  else $error("hb_fuse_chk: broken:%s", rule_names($sampled(broken)));

endmodule
