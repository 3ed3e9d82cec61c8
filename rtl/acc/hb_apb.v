// APB4 completer in the PCLK domain. Every access is held in wait states while it crosses
// into the BIST domain and back, and PREADY, PRDATA and PSLVERR are registered. While the
// BIST domain is in reset an access is refused locally after a few wait states. Right
// after that reset an access waits until the link is up again, and one whose request is
// withdrawn because the link dropped ends with PSLVERR.
module hb_apb (
    clk,
    rst_n,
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
    tx_start,
    tx_payload,
    tx_idle,
    tx_armed,
    tx_done,
    tx_abort,
    tx_link,
    tx_far_up,
    tx_response
);
  `include "hb_defs.vh"

  localparam integer WORD_AW = HB_REG_AW - 2;
  localparam integer PAYLOAD_W = 1 + WORD_AW + 4 + 32;
  localparam integer RESPONSE_W = 1 + 32;

  input wire clk;
  input wire rst_n;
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
  output wire tx_start;
  output wire [PAYLOAD_W-1:0] tx_payload;
  input wire tx_idle;
  input wire tx_armed;
  input wire tx_done;
  input wire tx_abort;
  input wire tx_link;
  input wire tx_far_up;
  input wire [RESPONSE_W-1:0] tx_response;

  localparam [1:0] APB_IDLE = 2'd0;
  localparam [1:0] APB_ISSUE = 2'd1;
  localparam [1:0] APB_REFUSE = 2'd2;
  localparam [1:0] APB_CROSS = 2'd3;

  reg [1:0] apb_state_q;
  reg apb_waited_q;
  reg apb_ready_q;
  reg apb_slverr_q;
  reg [31:0] apb_rdata_q;

  // Protection and the byte offset carry nothing here
  wire apb_unused = ^{pprot, paddr[1:0]};

  // An access that finds the link down waits in ISSUE. It is refused only if the BIST
  // domain still shows as in reset after its first cycle there, because the reset level
  // can take five PCLK edges to clear after rst_n is released.
  wire apb_setup = psel & ~penable;
  wire apb_issue = ((apb_state_q == APB_ISSUE) | ((apb_state_q == APB_IDLE) & apb_setup)) &
      tx_idle & tx_link & tx_far_up;
  wire apb_refuse = (apb_state_q == APB_ISSUE) & apb_waited_q & tx_armed & ~tx_far_up;
  wire apb_response_error = tx_response[RESPONSE_W-1];
  wire [31:0] apb_response_rdata = tx_response[31:0];

  // Transfer sequence
  // PSLVERR resets high so that an access phase cut by presetn ends as an error, not as
  // a silent read of zero.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q  <= APB_IDLE;
      apb_waited_q <= 1'b0;
      apb_ready_q  <= 1'b1;
      apb_slverr_q <= 1'b1;
      apb_rdata_q  <= 32'd0;
    end else begin
      apb_waited_q <= apb_state_q == APB_ISSUE;

      case (apb_state_q)
        APB_IDLE: begin
          if (apb_setup) begin
            apb_ready_q <= 1'b0;
            apb_state_q <= apb_issue ? APB_CROSS : APB_ISSUE;
          end
        end
        APB_ISSUE: begin
          if (apb_issue) apb_state_q <= APB_CROSS;
          else if (apb_refuse) apb_state_q <= APB_REFUSE;
        end
        APB_REFUSE: begin
          apb_ready_q  <= 1'b1;
          apb_slverr_q <= 1'b1;
          apb_rdata_q  <= 32'd0;
          apb_state_q  <= APB_IDLE;
        end
        default: begin
          if (tx_done) begin
            apb_ready_q  <= 1'b1;
            apb_slverr_q <= apb_response_error;
            apb_rdata_q  <= apb_response_error ? 32'd0 : apb_response_rdata;
            apb_state_q  <= APB_IDLE;
          end else if (tx_abort) begin
            apb_state_q <= APB_REFUSE;
          end
        end
      endcase
    end
  end

  // The request leaves in the setup phase when the crossing is free. The address phase
  // signals hold through the access phase, so a later start takes them live as well.
  assign tx_start = apb_issue;
  assign tx_payload = {pwrite, paddr[HB_REG_AW-1:2], pwrite ? pstrb : 4'd0, pwdata};

  assign prdata = apb_rdata_q;
  assign pready = apb_ready_q;
  assign pslverr = apb_slverr_q;

endmodule
