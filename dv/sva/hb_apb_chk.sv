// APB4 protocol at the completer, requester rules included because the testbench drives them.
// A transfer whose setup phase meets the completer's reset is left out of the wait-state
// rules, because the completer answers it at once with PSLVERR.
module hb_apb_chk #(
    parameter int MAX_WAIT = 16,
    parameter int MAX_HOLD = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [ 3:0] pstrb,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        tx_armed,
    input logic        tx_link,
    input logic        tx_far_up
);

  // Requester
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // Completer
  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr}));

  a_known_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && !pwrite |-> !$isunknown(
      prdata
  ));

  a_two_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !penable && $past(
      rst_n
  )) ##1 (psel && penable) |-> !pready ##1 !pready);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !penable && $past(
      rst_n
  ) && tx_armed && tx_link) ##1 (psel && penable) |-> ##[0:MAX_WAIT] pready);

  // An access that waits for the link after a BIST reset still ends
  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !penable) ##1 (psel && penable)
      |-> ##[0:MAX_HOLD] pready);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && pslverr |-> prdata == 32'd0);

  c_held_then_served :
  cover property (@(posedge clk) disable iff (!rst_n)
      (psel && !penable && tx_armed && tx_far_up && !tx_link) ##1 (psel && penable) ##[1:MAX_HOLD]
      (pready && !pslverr));

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);

endmodule
