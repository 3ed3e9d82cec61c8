// Clean and faulty session packer side by side, from reset on
module fv_sched_pack_miter (
    clk,
    rst_n,
    pack_init_p,
    pack_init_mask,
    pack_init_budget,
    pack_init_single,
    pack_take_p
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire pack_init_p;
  input wire [HB_NMEM-1:0] pack_init_mask;
  input wire [15:0] pack_init_budget;
  input wire pack_init_single;
  input wire pack_take_p;

  wire gold_valid;
  wire gold_found;
  wire [HB_NMEM-1:0] gold_session;
  wire [1:0] gold_group;
  wire gate_valid;
  wire gate_found;
  wire [HB_NMEM-1:0] gate_session;
  wire [1:0] gate_group;

  hb_sched_pack_gold gold (
      .clk(clk),
      .rst_n(rst_n),
      .pack_init_p(pack_init_p),
      .pack_init_mask(pack_init_mask),
      .pack_init_budget(pack_init_budget),
      .pack_init_single(pack_init_single),
      .pack_take_p(pack_take_p),
      .pack_valid(gold_valid),
      .pack_found(gold_found),
      .pack_session(gold_session),
      .pack_group(gold_group)
  );

  hb_sched_pack_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .pack_init_p(pack_init_p),
      .pack_init_mask(pack_init_mask),
      .pack_init_budget(pack_init_budget),
      .pack_init_single(pack_init_single),
      .pack_take_p(pack_take_p),
      .pack_valid(gate_valid),
      .pack_found(gate_found),
      .pack_session(gate_session),
      .pack_group(gate_group)
  );

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  // hb_sched reads the found flag, the session and the group only with pack_valid
  always @(*) begin
    if (!fv_first) begin
      assert (gold_valid == gate_valid);
      if (gold_valid) assert ({gold_found, gold_session, gold_group} ==
                              {gate_found, gate_session, gate_group});
    end
  end

endmodule
