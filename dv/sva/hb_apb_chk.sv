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

  // Previous cycle
  logic rst_past;
  logic [11:0] addr_past;
  logic write_past;
  logic [31:0] wdata_past;
  logic [3:0] strb_past;

  always @(posedge clk) begin
    rst_past   <= rst_n;
    addr_past  <= paddr;
    write_past <= pwrite;
    wdata_past <= pwdata;
    strb_past  <= pstrb;
  end

  // Transfer phases
  // Each wait bound follows the oldest access that still waits for PREADY. The PREADY that
  // ends it also ends every later access, so one counter per bound is enough.
  logic setup_q;
  logic waiting_q;
  logic first_wait_q;
  logic setup_served_q;
  logic setup_linked_q;
  logic held_setup_q;
  logic wait_open_q;
  logic hold_open_q;
  logic held_open_q;
  int   wait_age_q;
  int   hold_age_q;
  int   held_age_q;

  logic setup;
  logic access;
  logic wait_open;
  logic hold_open;
  int   wait_age;
  int   hold_age;

  always_comb begin
    setup = psel && !penable;
    access = psel && penable;
    wait_open = wait_open_q || (setup_linked_q && access);
    hold_open = hold_open_q || (setup_q && access);
    wait_age = wait_open_q ? wait_age_q : 0;
    hold_age = hold_open_q ? hold_age_q : 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
      waiting_q <= 1'b0;
      first_wait_q <= 1'b0;
      setup_served_q <= 1'b0;
      setup_linked_q <= 1'b0;
      held_setup_q <= 1'b0;
      wait_open_q <= 1'b0;
      hold_open_q <= 1'b0;
      held_open_q <= 1'b0;
      wait_age_q <= 0;
      hold_age_q <= 0;
      held_age_q <= 0;
    end else begin
      setup_q <= setup;
      waiting_q <= access && !pready;
      setup_served_q <= setup && rst_past;
      first_wait_q <= setup_served_q && access && !pready;
      setup_linked_q <= setup && rst_past && tx_armed && tx_link;
      held_setup_q <= setup && tx_armed && tx_far_up && !tx_link;
      wait_open_q <= wait_open && !pready && wait_age < MAX_WAIT;
      wait_age_q <= wait_age + 1;
      hold_open_q <= hold_open && !pready && hold_age < MAX_HOLD;
      hold_age_q <= hold_age + 1;

      // The cover follows the latest start, whose window ends last
      if (held_setup_q && access) begin
        held_open_q <= 1'b1;
        held_age_q  <= 1;
      end else if (held_open_q) begin
        held_open_q <= held_age_q < MAX_HOLD;
        held_age_q  <= held_age_q + 1;
      end
    end
  end

  // Rules
  localparam int RULES = 8;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    SETUP_THEN_ACCESS,
    ACCESS_HELD,
    KNOWN_OUTPUTS,
    KNOWN_READ_DATA,
    TWO_WAIT_STATES,
    WAIT_BOUND,
    ACCESS_ENDS,
    ERROR_READS_ZERO
  } rule_e;

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // Requester
    broken[SETUP_THEN_ACCESS] = setup_q && !access;
    broken[ACCESS_HELD] = waiting_q && !(access && paddr == addr_past && pwrite == write_past &&
        pwdata == wdata_past && pstrb == strb_past);

    // Completer
    broken[KNOWN_OUTPUTS] = $isunknown({pready, pslverr});
    broken[KNOWN_READ_DATA] = access && pready && !pwrite && $isunknown(prdata);
    broken[TWO_WAIT_STATES] = (setup_served_q && access && pready) || (first_wait_q && pready);
    broken[WAIT_BOUND] = wait_open && !pready && wait_age == MAX_WAIT;

    // An access that waits for the link after a BIST reset still ends
    broken[ACCESS_ENDS] = hold_open && !pready && hold_age == MAX_HOLD;
    broken[ERROR_READS_ZERO] = access && pready && pslverr && prdata != 32'd0;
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
  else $error("hb_apb_chk: broken:%s", rule_names($sampled(broken)));

  c_held_then_served :
  cover property (@(posedge clk) disable iff (!rst_n) held_open_q && pready && !pslverr);

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) access && pready && pslverr);

endmodule
