// IEEE 1149.1 TAP controller with IDCODE, BYPASS and the register-access DR. Shifting is
// on the rising edge of TCK, while TDO, the instruction register and the DR update move
// on the falling edge. An update with GO hands the access to the crossing, and the next
// capture reports whether it has completed. The TAP never stalls a scan, so software
// polls until DONE, and an access that arrives while the link comes back up after a BIST
// reset simply stays BUSY a little longer.
module hb_tap (
    clk,
    rst_n,
    tms,
    tdi,
    tdo,
    tdo_en,
    tx_start,
    tx_payload,
    tx_idle,
    tx_armed,
    tx_busy,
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
  input wire tms;
  input wire tdi;
  output wire tdo;
  output wire tdo_en;
  output wire tx_start;
  output wire [PAYLOAD_W-1:0] tx_payload;
  input wire tx_idle;
  input wire tx_armed;
  input wire tx_busy;
  input wire tx_done;
  input wire tx_abort;
  input wire tx_link;
  input wire tx_far_up;
  input wire [RESPONSE_W-1:0] tx_response;

  // Controller states
  localparam [3:0] TAP_RESET = 4'd0;
  localparam [3:0] TAP_IDLE = 4'd1;
  localparam [3:0] TAP_SELECT_DR = 4'd2;
  localparam [3:0] TAP_CAPTURE_DR = 4'd3;
  localparam [3:0] TAP_SHIFT_DR = 4'd4;
  localparam [3:0] TAP_EXIT1_DR = 4'd5;
  localparam [3:0] TAP_PAUSE_DR = 4'd6;
  localparam [3:0] TAP_EXIT2_DR = 4'd7;
  localparam [3:0] TAP_UPDATE_DR = 4'd8;
  localparam [3:0] TAP_SELECT_IR = 4'd9;
  localparam [3:0] TAP_CAPTURE_IR = 4'd10;
  localparam [3:0] TAP_SHIFT_IR = 4'd11;
  localparam [3:0] TAP_EXIT1_IR = 4'd12;
  localparam [3:0] TAP_PAUSE_IR = 4'd13;
  localparam [3:0] TAP_EXIT2_IR = 4'd14;
  localparam [3:0] TAP_UPDATE_IR = 4'd15;

  localparam [HB_IR_W-1:0] IR_CAPTURE = 4'b0101;
  localparam integer IDCODE_W = 32;

  // Register-access DR fields
  localparam integer RA_DATA_W = 32;
  localparam integer RA_ADDR_LSB = 32;
  localparam integer RA_WRITE_BIT = 42;
  localparam integer RA_GO_BIT = 43;
  localparam integer RA_STATUS_W = 5;
  localparam integer RA_PAD_W = HB_RA_DR_W - RA_DATA_W - RA_STATUS_W;

  reg [3:0] tap_state_q;
  reg [3:0] tap_state_next;
  reg [HB_IR_W-1:0] tap_ir_shift_q;
  reg [HB_IR_W-1:0] tap_ir_q;
  reg [HB_RA_DR_W-1:0] tap_dr_q;
  reg tap_tdo_q;
  reg tap_tdo_en_q;

  // Controller
  always @(*) begin
    case (tap_state_q)
      TAP_RESET: tap_state_next = tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE: tap_state_next = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR: tap_state_next = tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: tap_state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR: tap_state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR: tap_state_next = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR: tap_state_next = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR: tap_state_next = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR: tap_state_next = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR: tap_state_next = tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: tap_state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR: tap_state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR: tap_state_next = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR: tap_state_next = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR: tap_state_next = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default: tap_state_next = tms ? TAP_SELECT_DR : TAP_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tap_state_q <= TAP_RESET;
    else tap_state_q <= tap_state_next;
  end

  wire tap_in_reset = tap_state_q == TAP_RESET;
  wire tap_shift_ir = tap_state_q == TAP_SHIFT_IR;
  wire tap_shift_dr = tap_state_q == TAP_SHIFT_DR;
  wire tap_sel_idcode = tap_ir_q == HB_IR_IDCODE;
  wire tap_sel_regacc = tap_ir_q == HB_IR_REGACC;

  // Instruction register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tap_ir_shift_q <= IR_CAPTURE;
    else if (tap_state_q == TAP_CAPTURE_IR) tap_ir_shift_q <= IR_CAPTURE;
    else if (tap_shift_ir) tap_ir_shift_q <= {tdi, tap_ir_shift_q[HB_IR_W-1:1]};
  end

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) tap_ir_q <= HB_IR_IDCODE;
    else if (tap_in_reset) tap_ir_q <= HB_IR_IDCODE;
    else if (tap_state_q == TAP_UPDATE_IR) tap_ir_q <= tap_ir_shift_q;
  end

  // Register-access status
  reg ra_pending_q;
  reg ra_waited_q;
  reg ra_done_q;
  reg ra_error_q;
  reg ra_refused_q;
  reg ra_discard_q;
  reg [RA_DATA_W-1:0] ra_data_q;
  reg ra_update_toggle_q;
  reg ra_update_seen_q;
  reg [PAYLOAD_W-1:0] ra_update_q;

  wire ra_response_error = tx_response[RESPONSE_W-1];
  wire [RA_DATA_W-1:0] ra_response_rdata = tx_response[RA_DATA_W-1:0];
  wire ra_arrives = (tx_done | tx_abort) & ~ra_discard_q;
  wire ra_arrival_error = tx_abort | ra_response_error;
  wire [RA_DATA_W-1:0] ra_arrival_data = tx_abort ? {RA_DATA_W{1'b0}} : ra_response_rdata;
  wire ra_busy = ra_pending_q | tx_busy;
  wire ra_update_event = ra_update_toggle_q != ra_update_seen_q;
  wire ra_issue = ra_pending_q & tx_idle & tx_link & tx_far_up;

  // A pending access is refused only if the BIST domain still shows as in reset a TCK
  // after the update, because the reset level can take five TCK edges to clear after
  // rst_n is released
  wire ra_not_ready = ra_pending_q & ra_waited_q & tx_armed & ~tx_far_up;

  // Capture takes an arriving result in the same edge, which saves a TCK in the round trip
  wire ra_cap_done = ra_arrives | (ra_done_q & ~ra_busy);
  wire ra_cap_busy = ra_busy & ~(tx_done | tx_abort);
  wire ra_cap_error = ra_arrives ? ra_arrival_error : ra_error_q;
  wire [RA_DATA_W-1:0] ra_cap_data = ra_arrives ? ra_arrival_data : ra_data_q;
  wire [RA_STATUS_W-1:0] ra_cap_status = {
    ~tx_far_up, ra_cap_error, ra_refused_q, ra_cap_busy, ra_cap_done
  };
  wire [HB_RA_DR_W-1:0] ra_capture = {{RA_PAD_W{1'b0}}, ra_cap_status, ra_cap_data};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_pending_q <= 1'b0;
      ra_waited_q <= 1'b0;
      ra_done_q <= 1'b0;
      ra_error_q <= 1'b0;
      ra_refused_q <= 1'b0;
      ra_discard_q <= 1'b0;
      ra_data_q <= {RA_DATA_W{1'b0}};
      ra_update_seen_q <= 1'b0;
    end else if (tap_in_reset) begin
      // Test-Logic-Reset forgets the access, and a result still on its way is dropped
      ra_pending_q <= 1'b0;
      ra_waited_q <= 1'b0;
      ra_done_q <= 1'b0;
      ra_error_q <= 1'b0;
      ra_refused_q <= 1'b0;
      ra_discard_q <= tx_busy & ~(tx_done | tx_abort);
      ra_data_q <= {RA_DATA_W{1'b0}};
      ra_update_seen_q <= ra_update_toggle_q;
    end else begin
      ra_update_seen_q <= ra_update_toggle_q;
      ra_waited_q <= ra_pending_q;

      if (tx_done | tx_abort) ra_discard_q <= 1'b0;

      if (ra_arrives) begin
        ra_done_q  <= 1'b1;
        ra_error_q <= ra_arrival_error;
        ra_data_q  <= ra_arrival_data;
      end

      if (ra_issue) begin
        ra_pending_q <= 1'b0;
      end else if (ra_not_ready) begin
        ra_pending_q <= 1'b0;
        ra_done_q <= 1'b1;
        ra_error_q <= 1'b1;
        ra_data_q <= {RA_DATA_W{1'b0}};
      end

      if (ra_update_event) begin
        if (ra_busy) begin
          ra_refused_q <= 1'b1;
        end else begin
          ra_pending_q <= 1'b1;
          ra_done_q <= 1'b0;
          ra_error_q <= 1'b0;
          ra_refused_q <= 1'b0;
          ra_data_q <= {RA_DATA_W{1'b0}};
        end
      end
    end
  end

  // Data registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_dr_q <= {HB_RA_DR_W{1'b0}};
    end else if (tap_state_q == TAP_CAPTURE_DR) begin
      if (tap_sel_regacc) tap_dr_q <= ra_capture;
      else if (tap_sel_idcode) tap_dr_q <= {{(HB_RA_DR_W - IDCODE_W) {1'b0}}, HB_IDCODE};
      else tap_dr_q <= {HB_RA_DR_W{1'b0}};
    end else if (tap_shift_dr) begin
      if (tap_sel_regacc) tap_dr_q <= {tdi, tap_dr_q[HB_RA_DR_W-1:1]};
      else if (tap_sel_idcode) tap_dr_q[IDCODE_W-1:0] <= {tdi, tap_dr_q[IDCODE_W-1:1]};
      else tap_dr_q[0] <= tdi;
    end
  end

  // Update-DR on the falling edge
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) ra_update_toggle_q <= 1'b0;
    else if ((tap_state_q == TAP_UPDATE_DR) && tap_sel_regacc && tap_dr_q[RA_GO_BIT])
      ra_update_toggle_q <= ~ra_update_toggle_q;
  end

  // The payload stays put while an access is outstanding, so a refused update cannot
  // change an access that is still waiting to be issued.
  always @(negedge clk) begin
    if ((tap_state_q == TAP_UPDATE_DR) && tap_sel_regacc && tap_dr_q[RA_GO_BIT] && !ra_busy) begin
      ra_update_q <= {
        tap_dr_q[RA_WRITE_BIT], tap_dr_q[RA_ADDR_LSB+:WORD_AW], 4'hF, tap_dr_q[RA_DATA_W-1:0]
      };
    end
  end

  // Test data out
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_tdo_q <= 1'b0;
      tap_tdo_en_q <= 1'b0;
    end else begin
      tap_tdo_q <= tap_shift_ir ? tap_ir_shift_q[0] : (tap_shift_dr ? tap_dr_q[0] : 1'b0);
      tap_tdo_en_q <= tap_shift_ir | tap_shift_dr;
    end
  end

  assign tdo = tap_tdo_q;
  assign tdo_en = tap_tdo_en_q;
  assign tx_start = ra_issue;
  assign tx_payload = ra_update_q;

endmodule
