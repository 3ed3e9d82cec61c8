// Repair registers at each update against the table and the test images, and the quiet
// spare-test passes
module hb_sched_image_chk (
    clk,
    rst_n,
    ready,
    lane_window,
    rep_shift,
    rep_update,
    rep_sdi_first,
    fuse_tab_valid,
    fuse_tab_target,
    sched_image,
    sched_session,
    sched_spare_pass,
    lane_cmp_fail_s1,
    lane_fail,
    lane_fail_count,
    log_next
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int NM = HB_NMEM;
  localparam int SR = HB_SPARE_ROWS;
  localparam int SC = HB_SPARE_COLS;
  localparam int S = SR + SC;
  localparam int TW = HB_TARGET_W;

  input wire clk;
  input wire rst_n;
  input wire ready;
  input wire [NM-1:0] lane_window;
  input wire rep_shift;
  input wire rep_update;
  input wire rep_sdi_first;
  input wire [NM*S-1:0] fuse_tab_valid;
  input wire [NM*S*TW-1:0] fuse_tab_target;
  input wire [1:0] sched_image;
  input wire [NM-1:0] sched_session;
  input wire [1:0] sched_spare_pass;
  input wire [NM-1:0] lane_cmp_fail_s1;
  input wire [NM-1:0] lane_fail;
  input wire [NM*HB_MS_COUNT_W-1:0] lane_fail_count;
  input wire [7:0] log_next;

  function automatic int raw_of(int mem);
    return int'(HB_MEM_RAW[16*mem+:16]);
  endfunction

  function automatic int bw_of(int mem);
    return int'(HB_MEM_BW[16*mem+:16]);
  endfunction

  function automatic int len_of(int mem);
    return SR * (1 + raw_of(mem)) + SC * (1 + bw_of(mem));
  endfunction

  function automatic int chain_length();
    int total = 0;
    for (int mem = 0; mem < NM; mem++) total += len_of(mem);
    return total;
  endfunction

  localparam int LEN = chain_length();

  // Bit offset of a memory's register in the chain model, memory NM-1 at the bottom
  function automatic int offset_of(int mem);
    int total = 0;
    for (int other = mem + 1; other < NM; other++) total += len_of(other);
    return total;
  endfunction

  // Register value of one memory for its table entries, plus the test spares of an image.
  // Free spares of the image's kind take the lowest targets that no valid spare of that kind
  // holds, in spare order.
  function automatic logic [127:0] expected_bits(int mem, int image);
    logic [127:0] bits = '0;
    logic [S-1:0] valid;
    logic [TW-1:0] target[S];
    int position = 0;
    int first;
    int last;
    int value;
    bit used;
    for (int spare = 0; spare < S; spare++) begin
      valid[spare]  = fuse_tab_valid[S*mem+spare];
      target[spare] = fuse_tab_target[(S*mem+spare)*TW+:TW];
    end
    if (image != 0) begin
      first = (image == 1) ? 0 : SR;
      last  = (image == 1) ? SR : S;
      value = 0;
      for (int spare = first; spare < last; spare++) begin
        if (fuse_tab_valid[S*mem+spare]) continue;
        for (int tries = 0; tries < S; tries++) begin
          used = 0;
          for (int other = first; other < last; other++) begin
            if (fuse_tab_valid[S*mem+other] && int'(target[other]) == value) used = 1;
          end
          if (used) value++;
        end
        valid[spare]  = 1'b1;
        target[spare] = TW'(value);
        value++;
      end
    end
    for (int spare = 0; spare < S; spare++) begin
      int width = (spare < SR) ? raw_of(mem) : bw_of(mem);
      for (int bit_index = 0; bit_index < width; bit_index++) begin
        bits[position+bit_index] = valid[spare] && target[spare][bit_index];
      end
      bits[position+width] = valid[spare];
      position += width + 1;
    end
    return bits;
  endfunction

  // Chain model. The memories' registers survive a reset of the block, so the model does
  // too, and it holds every register once LEN bits have been shifted in since the reset.
  logic [LEN-1:0] chain_q;
  int shifts_q;

  always @(posedge clk) begin
    if (rep_shift) chain_q <= {rep_sdi_first, chain_q[LEN-1:1]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) shifts_q <= 0;
    else if (rep_shift && shifts_q < LEN) shifts_q <= shifts_q + 1;
  end

  // Previous cycle
  logic spare_past;
  logic [NM-1:0] fail_past;
  logic [NM*HB_MS_COUNT_W-1:0] count_past;
  logic [7:0] next_past;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_past <= 1'b0;
      fail_past  <= '0;
      count_past <= '0;
      next_past  <= '0;
    end else begin
      spare_past <= sched_spare_pass != 2'd0;
      fail_past  <= lane_fail;
      count_past <= lane_fail_count;
      next_past  <= log_next;
    end
  end

  wire spare_window = sched_spare_pass != 2'd0 || spare_past;

  logic [NM-1:0] outside_bad;
  logic [NM-1:0] image_bad;
  logic [127:0] got;

  always_comb begin
    outside_bad = '0;
    image_bad = '0;
    got = '0;
    if (rep_update && shifts_q >= LEN) begin
      for (int mem = 0; mem < NM; mem++) begin
        got = '0;
        for (int bit_index = 0; bit_index < len_of(mem); bit_index++) begin
          got[bit_index] = chain_q[offset_of(mem)+bit_index];
        end
        if (ready && !lane_window[mem] && got != expected_bits(mem, 0)) outside_bad[mem] = 1'b1;
        if (got != expected_bits(mem, sched_session[mem] ? int'(sched_image) : 0))
          image_bad[mem] = 1'b1;
      end
    end
  end

  // A memory without its window gets exactly its table entries at every update (after
  // ready, because before it every lane is in test mode)
  a_outside_table :
  assert property (@(posedge clk) disable iff (!rst_n) outside_bad == '0)
  else
    $error(
        "hb_sched_image_chk: memories %h without a window got other than their table",
        $sampled(
            outside_bad
        )
    );

  // Every memory gets its table, or its test image while its session tests its spares
  a_image_fields :
  assert property (@(posedge clk) disable iff (!rst_n) image_bad == '0)
  else
    $error(
        "hb_sched_image_chk: memories %h got the wrong fields for image %0d",
        $sampled(
            image_bad
        ),
        $sampled(
            sched_image
        )
    );

  // A spare-test pass never fails a read, never changes MEM_FAIL or a fail count and
  // never logs
  a_spare_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) spare_window |->
      lane_cmp_fail_s1 == '0 && lane_fail == fail_past && lane_fail_count == count_past &&
      log_next == next_past)
  else $error("hb_sched_image_chk: a spare-test pass changed the results or the log");

endmodule
