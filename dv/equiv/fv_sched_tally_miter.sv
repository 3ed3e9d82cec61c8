// Run state machine with its clean tally, and the faulty tally beside it on the same inputs
module fv_sched_tally_miter (
    clk,
    rst_n
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;

  // Every other input of the state machine is left open, and the job makes it free in every
  // step. The faulty tally's inputs are tied to those of the clean one by the job.
  hb_sched_run gold (
      .clk  (clk),
      .rst_n(rst_n)
  );

  wire gate_pass_first;
  wire [HB_NMEM-1:0] gate_retest;
  wire gate_any_new;
  wire gate_any_unrep;
  wire gate_any_retest;
  wire [HB_NMEM-1:0] gate_mem_unrep;
  wire [HB_NMEM-1:0] gate_mem_repaired;

  hb_sched_tally_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .pass_first(gate_pass_first),
      .tally_retest_q(gate_retest),
      .tally_any_new_q(gate_any_new),
      .tally_any_unrep_q(gate_any_unrep),
      .tally_any_retest_q(gate_any_retest),
      .mem_unrep_q(gate_mem_unrep),
      .mem_repaired_q(gate_mem_repaired)
  );

  // Outputs of the clean tally, tied by the job
  wire gold_pass_first;
  wire [HB_NMEM-1:0] gold_retest;
  wire gold_any_new;
  wire gold_any_unrep;
  wire gold_any_retest;
  wire [HB_NMEM-1:0] gold_mem_unrep;
  wire [HB_NMEM-1:0] gold_mem_repaired;

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  // The state machine reads nothing else of its tally, so equal outputs in every step give
  // equal runs
  always @(*) begin
    if (!fv_first) begin
      assert (gold_pass_first == gate_pass_first);
      assert (gold_retest == gate_retest);
      assert (gold_any_new == gate_any_new);
      assert (gold_any_unrep == gate_any_unrep);
      assert (gold_any_retest == gate_any_retest);
      assert (gold_mem_unrep == gate_mem_unrep);
      assert (gold_mem_repaired == gate_mem_repaired);
    end
  end

endmodule
