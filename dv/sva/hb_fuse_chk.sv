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
    fuse_rd,
    fuse_pgm
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int S = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam int NE = HB_NMEM * S;
  localparam int TW = HB_TARGET_W;
  localparam int NREC = HB_FUSE_WORDS / 2;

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
  input wire fuse_rd;
  input wire fuse_pgm;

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

  // The allocator writes only free entries of the build
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_wr_p |-> alloc_free(
      alloc_wr_mem, alloc_wr_spare, fuse_tab_valid
  ));

  // Nothing but reset removes or changes an entry
  a_valid_stays :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      fuse_tab_valid
  ) & ~fuse_tab_valid) == '0);

  a_fused_stays :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      fuse_tab_fused
  ) & ~fuse_tab_fused) == '0);

  a_fused_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (fuse_tab_fused & ~fuse_tab_valid) == '0);

  a_target_stays :
  assert property (@(posedge clk) disable iff (!rst_n) ((fuse_tab_target ^ $past(
      fuse_tab_target
  )) & target_mask(
      $past(fuse_tab_valid)
  )) == '0);

  // Macro pins
  a_pins_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(fuse_rd && fuse_pgm));

  a_pgm_single :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_pgm |=> !fuse_pgm);

  a_pins_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (fuse_rd || fuse_pgm) |-> fuse_ctl_busy);

  // Requests arrive only while the controller is idle
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sched_fuse_load_p |-> !fuse_ctl_busy);

  a_append_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_cmd_fuse_append_p |-> !fuse_ctl_busy && fuse_loaded);

  // Status
  a_status_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      fuse_status[HB_FS_BUSY] == (fuse_ctl_busy || rchain_busy));

  a_status_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_status[HB_FS_LOADED] == fuse_loaded);

  a_status_used :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fuse_status[HB_FS_USED_LSB+:8]) <= NREC);

  a_status_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
      fuse_status[HB_FS_BAD_LSB+:8] <= fuse_status[HB_FS_USED_LSB+:8]);

  a_loaded_stays :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_loaded |=> fuse_loaded);

  a_done_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_load_done_p |-> fuse_loaded);

  a_err_from_work :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_err_p |-> $past(fuse_ctl_busy));

  // Window data only in the cycle after a read
  a_win_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(acc_win_rd) |-> fuse_win_rdata == '0);

endmodule
