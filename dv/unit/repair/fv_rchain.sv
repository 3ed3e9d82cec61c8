// Formal harness of hb_rchain with immediate forms of the checker's control and count rules
module fv_rchain (
    clk,
    rst_n,
    sched_chain_start_p,
    fuse_tab_valid,
    fuse_tab_target,
    rep_sdo_last
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer NE = HB_NMEM * (HB_SPARE_ROWS + HB_SPARE_COLS);
  localparam integer CW = 12;

  function automatic integer field_length(input integer mem, input integer spare);
    begin
      if (spare < HB_SPARE_ROWS) field_length = HB_MEM_RAW[16*mem+:16] + 1;
      else field_length = HB_MEM_BW[16*mem+:16] + 1;
    end
  endfunction

  function automatic integer mem_length(input integer mem);
    integer spare;
    begin
      mem_length = 0;
      for (spare = 0; spare < HB_SPARE_ROWS + HB_SPARE_COLS; spare = spare + 1) begin
        mem_length = mem_length + field_length(mem, spare);
      end
    end
  endfunction

  function automatic integer chain_length;
    input integer first_mem;
    integer mem;
    begin
      chain_length = 0;
      for (mem = first_mem; mem < HB_NMEM; mem = mem + 1) begin
        chain_length = chain_length + mem_length(mem);
      end
    end
  endfunction

  localparam integer LEN = chain_length(0);
  localparam [CW-1:0] LEN_C = LEN[CW-1:0];

  input wire clk;
  input wire rst_n;
  input wire sched_chain_start_p;
  input wire [NE-1:0] fuse_tab_valid;
  input wire [NE*HB_TARGET_W-1:0] fuse_tab_target;
  input wire rep_sdo_last;

  wire rep_shift;
  wire rep_update;
  wire rep_capture;
  wire rep_sdi_first;
  wire rchain_busy;
  wire rchain_done_p;
  wire rchain_err_p;
  wire [4:0] rchain_err_mem;

  hb_rchain dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_chain_start_p(sched_chain_start_p),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .rep_shift(rep_shift),
      .rep_update(rep_update),
      .rep_capture(rep_capture),
      .rep_sdi_first(rep_sdi_first),
      .rep_sdo_last(rep_sdo_last),
      .rchain_busy(rchain_busy),
      .rchain_done_p(rchain_done_p),
      .rchain_err_p(rchain_err_p),
      .rchain_err_mem(rchain_err_mem)
  );

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  // The scheduler starts a broadcast only while the chain is idle
  always @(*) if (rchain_busy) assume (!sched_chain_start_p);

  // Progress of the current broadcast, counted at the pins as the checker does
  reg [CW-1:0] fv_shifts_q;
  reg [CW-1:0] fv_cycles_q;
  reg [1:0] fv_updates_q;
  reg [1:0] fv_captures_q;
  reg fv_active_q;
  reg fv_update_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_shifts_q <= {CW{1'b0}};
      fv_cycles_q <= {CW{1'b0}};
      fv_updates_q <= 2'd0;
      fv_captures_q <= 2'd0;
      fv_active_q <= 1'b0;
      fv_update_q <= 1'b0;
    end else begin
      fv_update_q <= rep_update;
      if (sched_chain_start_p) begin
        fv_shifts_q <= {CW{1'b0}};
        fv_cycles_q <= {{(CW - 1) {1'b0}}, 1'b1};
        fv_updates_q <= 2'd0;
        fv_captures_q <= 2'd0;
        fv_active_q <= 1'b1;
      end else begin
        if (rep_shift) fv_shifts_q <= fv_shifts_q + 1'b1;
        else if (rep_update || rep_capture) fv_shifts_q <= {CW{1'b0}};
        if (fv_active_q && fv_cycles_q != {CW{1'b1}}) fv_cycles_q <= fv_cycles_q + 1'b1;
        if (rchain_done_p) fv_active_q <= 1'b0;
        if (rep_update && fv_updates_q != 2'd3) fv_updates_q <= fv_updates_q + 2'd1;
        if (rep_capture && fv_captures_q != 2'd3) fv_captures_q <= fv_captures_q + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !fv_first) begin
      assert ({1'b0, rep_shift} + {1'b0, rep_update} + {1'b0, rep_capture} <= 2'd1);
      assert (!(rep_shift || rep_update || rep_capture) || rchain_busy);
      assert (!rep_sdi_first || rep_shift);
      assert (!rchain_done_p || !rchain_busy);

      // One full shift, one update, one capture, one full shift, within the bound
      if (rep_update) assert (fv_shifts_q == LEN_C && fv_updates_q == 2'd0);
      if (fv_update_q) assert (rep_capture);
      if (rchain_done_p) begin
        assert (fv_shifts_q == LEN_C && fv_updates_q == 2'd1 && fv_captures_q == 2'd1);
      end
      if (fv_active_q) assert (fv_cycles_q <= 2 * LEN_C + 16);
    end
  end

  // Walk lemmas. The walk counts memories, spares and bit positions, so we give the solver
  // the number of bits walked so far and where each phase stands against the pin counts.
  wire [2:0] fv_state = dut.rchain_state_q;
  wire [4:0] fv_mem = dut.rchain_mem_q;
  wire [1:0] fv_spare = dut.rchain_spare_q;
  wire [3:0] fv_position = dut.rchain_position_q;
  wire fv_s1 = dut.rchain_shift_s1;
  wire fv_s2 = rep_shift;

  reg [CW-1:0] fv_walked;
  reg fv_walk_legal;
  integer mem_index;
  integer spare_index;
  always @(*) begin
    fv_walked = {{(CW - 4) {1'b0}}, fv_position};
    fv_walk_legal = 1'b0;
    for (mem_index = 0; mem_index < HB_NMEM; mem_index = mem_index + 1) begin
      if (mem_index > fv_mem) fv_walked = fv_walked + mem_length(mem_index);
      for (spare_index = 0; spare_index < HB_SPARE_ROWS + HB_SPARE_COLS;
           spare_index = spare_index + 1) begin
        if (mem_index == fv_mem && spare_index < fv_spare) begin
          fv_walked = fv_walked + field_length(mem_index, spare_index);
        end
        if (mem_index == fv_mem && spare_index == fv_spare &&
            fv_position < field_length(mem_index, spare_index)) begin
          fv_walk_legal = 1'b1;
        end
      end
    end
  end

  wire fv_walk_home = fv_mem == HB_NMEM - 1 && fv_spare == 2'd0 && fv_position == 4'd0;
  wire fv_pipe_walked = fv_s1 == (fv_walked >= 1) && fv_s2 == (fv_walked >= 2);
  wire [CW-1:0] fv_in_flight = {{(CW - 1) {1'b0}}, fv_s1} + {{(CW - 1) {1'b0}}, fv_s2};
  wire fv_no_marks = !dut.rchain_update_s1 && !rep_update && !dut.rchain_capture_s1 &&
      !rep_capture;

  always @(posedge clk) begin
    if (rst_n && !fv_first) begin
      assert (fv_walk_legal);
      assert (fv_state <= 3'd5);
      if (fv_state != 3'd1 && fv_state != 3'd4) assert (fv_walk_home);
      assert (fv_active_q == (fv_state != 3'd0 || rchain_done_p));
      if (fv_state == 3'd0) begin
        assert (!fv_s1 && !fv_s2 && fv_no_marks);
        if (rchain_done_p) begin
          assert (fv_cycles_q == 2 * LEN_C + 6);
        end
      end
      if (fv_state == 3'd1) begin
        assert (fv_pipe_walked && fv_no_marks);
        assert (fv_shifts_q == fv_walked - fv_in_flight);
        assert (fv_cycles_q == fv_walked + 1'b1);
        assert (fv_updates_q == 2'd0 && fv_captures_q == 2'd0);
      end
      if (fv_state == 3'd2) begin
        assert (fv_s1 && fv_s2 && fv_no_marks);
        assert (fv_shifts_q == LEN_C - 2 && fv_cycles_q == LEN_C + 1);
        assert (fv_updates_q == 2'd0 && fv_captures_q == 2'd0);
      end
      if (fv_state == 3'd3) begin
        assert (!fv_s1 && fv_s2 && dut.rchain_update_s1 && !rep_update);
        assert (!dut.rchain_capture_s1 && !rep_capture);
        assert (fv_shifts_q == LEN_C - 1 && fv_cycles_q == LEN_C + 2);
        assert (fv_updates_q == 2'd0 && fv_captures_q == 2'd0);
      end
      if (fv_state == 3'd4) begin
        assert (fv_pipe_walked && !dut.rchain_update_s1);
        assert (dut.rchain_capture_s1 == (fv_walked == 0));
        assert (rep_update == (fv_walked == 0));
        assert (rep_capture == (fv_walked == 1));
        assert (fv_cycles_q == LEN_C + 3 + fv_walked);
        if (fv_walked == 0) begin
          assert (fv_shifts_q == LEN_C && fv_updates_q == 2'd0 && fv_captures_q == 2'd0);
        end else if (fv_walked == 1) begin
          assert (fv_shifts_q == 0 && fv_updates_q == 2'd1 && fv_captures_q == 2'd0);
        end else begin
          assert (fv_shifts_q == fv_walked - 2 && fv_updates_q == 2'd1 && fv_captures_q == 2'd1);
        end
      end
      if (fv_state == 3'd5) begin
        assert (dut.rchain_drain_q <= 2'd2 && fv_no_marks);
        assert (fv_s1 == (dut.rchain_drain_q == 2'd0) && fv_s2 == (dut.rchain_drain_q != 2'd2));
        assert (fv_shifts_q == LEN_C - 2 + dut.rchain_drain_q);
        assert (fv_cycles_q == 2 * LEN_C + 3 + dut.rchain_drain_q);
        assert (fv_updates_q == 2'd1 && fv_captures_q == 2'd1);
      end
    end
  end

endmodule
