// Formal harness of hb_fuse with immediate forms of the checker's table and pin rules
module fv_fuse (
    clk,
    rst_n,
    sched_fuse_load_p,
    acc_cmd_fuse_append_p,
    rchain_busy,
    alloc_wr_p,
    alloc_wr_mem,
    alloc_wr_spare,
    alloc_wr_target,
    acc_win_rd,
    acc_win_addr,
    fuse_rdata,
    fuse_busy
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer NE = HB_NMEM * (HB_SPARE_ROWS + HB_SPARE_COLS);
  localparam integer TW = HB_TARGET_W;
  localparam integer RECORDS = HB_FUSE_WORDS / 2;
  localparam integer RECORD_W = HB_FUSE_AW - 1;

  input wire clk;
  input wire rst_n;
  input wire sched_fuse_load_p;
  input wire acc_cmd_fuse_append_p;
  input wire rchain_busy;
  input wire alloc_wr_p;
  input wire [4:0] alloc_wr_mem;
  input wire [1:0] alloc_wr_spare;
  input wire [TW-1:0] alloc_wr_target;
  input wire acc_win_rd;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  input wire [31:0] fuse_rdata;
  input wire fuse_busy;

  wire fuse_load_done_p;
  wire fuse_ctl_busy;
  wire fuse_loaded;
  wire fuse_err_p;
  wire [31:0] fuse_status;
  wire [NE-1:0] fuse_tab_valid;
  wire [NE*TW-1:0] fuse_tab_target;
  wire [NE-1:0] fuse_tab_fused;
  wire [31:0] fuse_win_rdata;
  wire [HB_FUSE_AW-1:0] fuse_addr;
  wire fuse_rd;
  wire fuse_pgm;
  wire [4:0] fuse_pgm_bit;

  hb_fuse dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_fuse_load_p(sched_fuse_load_p),
      .fuse_load_done_p(fuse_load_done_p),
      .acc_cmd_fuse_append_p(acc_cmd_fuse_append_p),
      .fuse_ctl_busy(fuse_ctl_busy),
      .fuse_loaded(fuse_loaded),
      .fuse_err_p(fuse_err_p),
      .rchain_busy(rchain_busy),
      .fuse_status(fuse_status),
      .alloc_wr_p(alloc_wr_p),
      .alloc_wr_mem(alloc_wr_mem),
      .alloc_wr_spare(alloc_wr_spare),
      .alloc_wr_target(alloc_wr_target),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .fuse_tab_fused(fuse_tab_fused),
      .acc_win_rd(acc_win_rd),
      .acc_win_addr(acc_win_addr),
      .fuse_win_rdata(fuse_win_rdata),
      .fuse_addr(fuse_addr),
      .fuse_rd(fuse_rd),
      .fuse_rdata(fuse_rdata),
      .fuse_pgm(fuse_pgm),
      .fuse_pgm_bit(fuse_pgm_bit),
      .fuse_busy(fuse_busy)
  );

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  // Previous step, cleared by reset like the table
  reg [NE-1:0] fv_valid_q;
  reg [NE-1:0] fv_fused_q;
  reg [NE*TW-1:0] fv_target_q;
  reg fv_pgm_q;
  reg fv_win_rd_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_valid_q <= {NE{1'b0}};
      fv_fused_q <= {NE{1'b0}};
      fv_target_q <= {NE * TW{1'b0}};
      fv_pgm_q <= 1'b0;
      fv_win_rd_q <= 1'b0;
    end else begin
      fv_valid_q <= fuse_tab_valid;
      fv_fused_q <= fuse_tab_fused;
      fv_target_q <= fuse_tab_target;
      fv_pgm_q <= fuse_pgm;
      fv_win_rd_q <= acc_win_rd;
    end
  end

  reg [NE*TW-1:0] fv_kept;
  integer entry;
  always @(*) begin
    for (entry = 0; entry < NE; entry = entry + 1) begin
      fv_kept[entry*TW+:TW] = {TW{fv_valid_q[entry]}};
    end
  end

`ifndef FV_COUNTS_ONLY
`ifndef FV_DUE_ONLY
  always @(posedge clk) begin
    if (rst_n && !fv_first) begin
      assert ((fv_valid_q & ~fuse_tab_valid) == {NE{1'b0}});
      assert ((fv_fused_q & ~fuse_tab_fused) == {NE{1'b0}});
      assert ((fuse_tab_fused & ~fuse_tab_valid) == {NE{1'b0}});
      assert (((fuse_tab_target ^ fv_target_q) & fv_kept) == {NE * TW{1'b0}});
      assert (!(fuse_rd && fuse_pgm));
      assert (!(fuse_pgm && fv_pgm_q));
      assert (!(fuse_rd || fuse_pgm) || fuse_ctl_busy);
      assert (fuse_status[HB_FS_BUSY] == (fuse_ctl_busy || rchain_busy));
      assert (!fuse_load_done_p || fuse_loaded);
      assert (fuse_win_rdata == 32'd0 || fv_win_rd_q);
    end
  end
`endif
`endif

  // Program pulses. A pulse is given only over a low fuse_busy, and a busy still high in the
  // 256th cycle after the pulse ends the append with ERR.FUSE in the next cycle. The wait
  // count starts again at every pulse and stops at the first low busy. The wait does not
  // depend on the table, and on the large build's table it did not close in 14 minutes, so
  // only the small build proves it.
`ifdef FV_WAIT
  reg fv_busy_q;
  reg fv_waiting_q;
  reg [8:0] fv_wait_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_busy_q <= 1'b0;
      fv_waiting_q <= 1'b0;
      fv_wait_q <= 9'd0;
    end else begin
      fv_busy_q <= fuse_busy;
      if (fuse_pgm) begin
        fv_waiting_q <= 1'b1;
        fv_wait_q <= 9'd1;
      end else if (fv_waiting_q && fuse_busy && fuse_ctl_busy && fv_wait_q != 9'd511) begin
        fv_wait_q <= fv_wait_q + 9'd1;
      end else begin
        fv_waiting_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !fv_first) begin
      assert (!fuse_pgm || !fv_busy_q);
      if (fv_waiting_q && fv_wait_q > HB_FUSE_PGM_TIMEOUT) assert (!fuse_ctl_busy);
      if (fv_waiting_q && fv_wait_q == HB_FUSE_PGM_TIMEOUT + 1) assert (fuse_err_p);
      if (fv_waiting_q && fuse_err_p) assert (fv_wait_q == HB_FUSE_PGM_TIMEOUT + 1);
    end
  end
`endif

`ifdef FV_DUE
  // Wait before a pulse. A bit is due while the controller holds a 1 bit of the record that
  // it has not pulsed yet. It stays due for at most 257 cycles and ends with its pulse, or
  // with ERR.FUSE after a busy that was still high 256 cycles after the bit fell due. The
  // rule needs no table facts, so with the lemma below it closes by induction on both builds.
  wire fv_due = dut.fuse_state_q == 5'd10 && dut.fuse_append_word[dut.fuse_bit_q];
  reg fv_due_q;
  reg [8:0] fv_due_run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_due_q <= 1'b0;
      fv_due_run_q <= 9'd0;
    end else begin
      fv_due_q <= fv_due;
      if (!fv_due) fv_due_run_q <= 9'd0;
      else if (fv_due_run_q != 9'd511) fv_due_run_q <= fv_due_run_q + 9'd1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !fv_first) begin
      if (fv_due) assert (fv_due_run_q <= HB_FUSE_PGM_TIMEOUT);
      if (fv_due_q && !fv_due) begin
        assert (fuse_pgm || (fuse_err_p && fv_due_run_q == HB_FUSE_PGM_TIMEOUT + 1));
      end

      // Lemma: in ST_APP_BIT the controller's own wait count is the run of the due bit
      if (dut.fuse_state_q == 5'd10) assert (dut.fuse_wait_q == fv_due_run_q);
    end
  end
`endif

  // USED and BAD. The load counts a record in the step that also moves to the next one,
  // so before the table is loaded USED equals the record index, which bounds it by the
  // record count. During an append USED is the record index, or one more once a read-back
  // of the record has shown a 1 bit. These lemmas are stated with the counts so the solver
  // need not find them.
  //
  // A read's word is fuse_rdata in the cycle after fuse_rd, as the macro gives it. We keep
  // whether a read of record USED has returned a 1 bit since USED last moved. With the table
  // loaded, USED moves only by one and only after such a read, so every record below USED
  // holds a blown bit and no blank record stands in front of a used one. Such a read is
  // counted before the next pin operation and before the controller goes idle, and pins
  // reach only record USED, or the one below it once USED has moved past it.
`ifdef FV_COUNTS
  wire [7:0] fv_used = fuse_status[HB_FS_USED_LSB+:8];
  reg fv_loaded_q;
  reg [7:0] fv_used_q;
  reg fv_rd_q;
  reg [RECORD_W-1:0] fv_rd_record_q;
  reg fv_shown_q;
  wire [7:0] fv_pin_record = {{(8 - RECORD_W) {1'b0}}, fuse_addr[HB_FUSE_AW-1:1]};
  wire fv_shows = fuse_loaded && fv_rd_q && fuse_rdata != 32'd0 &&
      {{(8 - RECORD_W) {1'b0}}, fv_rd_record_q} == fv_used;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_loaded_q <= 1'b0;
      fv_used_q <= 8'd0;
      fv_rd_q <= 1'b0;
      fv_rd_record_q <= {RECORD_W{1'b0}};
      fv_shown_q <= 1'b0;
    end else begin
      fv_loaded_q <= fuse_loaded;
      fv_used_q <= fv_used;
      fv_rd_q <= fuse_rd;
      fv_rd_record_q <= fuse_addr[HB_FUSE_AW-1:1];
      fv_shown_q <= (fv_used != fv_used_q) ? fv_shows : (fv_shown_q || fv_shows);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !fv_first) begin
      if (fv_loaded_q && fuse_loaded && fv_used != fv_used_q)
        assert (fv_used == fv_used_q + 8'd1 && fv_shown_q);
      if (fv_shown_q && fv_used == fv_used_q) assert (!fuse_rd && !fuse_pgm && fuse_ctl_busy);
      if (fuse_loaded && (fuse_rd || fuse_pgm))
        assert (fv_pin_record == fv_used || fv_pin_record + 8'd1 == fv_used);

      // Lemmas: a read-back is counted in its check step
      if (!fuse_loaded) assert (!fv_shown_q);
      if (fuse_loaded && dut.fuse_state_q == 5'd15)
        assert (fv_shown_q ==
                (fv_used == {1'b0, dut.fuse_record_q} && dut.fuse_readback_q != 32'd0));
      if (fuse_loaded && dut.fuse_state_q != 5'd15 && fv_used == fv_used_q) assert (!fv_shown_q);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !fv_first) begin
      assert (fuse_status[HB_FS_USED_LSB+:8] <= RECORDS);
      assert (fuse_status[HB_FS_BAD_LSB+:8] <= fuse_status[HB_FS_USED_LSB+:8]);
      if (!fuse_loaded) assert (dut.fuse_used_q == {1'b0, dut.fuse_record_q});
      if (!fuse_loaded && dut.fuse_state_q == 5'd0) assert (dut.fuse_used_q == 8'd0);
      if (fuse_loaded && dut.fuse_state_q >= 5'd10)
        assert (dut.fuse_used_q == {1'b0, dut.fuse_record_q} ||
                dut.fuse_used_q == {1'b0, dut.fuse_record_q} + 8'd1);
      assert (dut.fuse_state_q <= 5'd16);
      if (dut.fuse_state_q != 5'd0) assert (fuse_loaded == (dut.fuse_state_q >= 5'd8));
    end
  end
`endif

endmodule
