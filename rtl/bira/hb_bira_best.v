// Cover choice of the allocator. At the end of every round the covering ordering with the
// fewest spares is registered, and it replaces the best cover of the earlier rounds only
// when it needs fewer spares. After the last round the result goes to the writer.
module hb_bira_best (
    clk,
    rst_n,
    best_clear,
    best_round_end,
    best_restart,
    best_order_ok,
    best_order_used,
    best_order_pick,
    best_used,
    best_pick,
    best_found
);
  parameter integer SPARES = 1;
  parameter integer ORDERS = 1;
  parameter integer CELL_W = 2;
  parameter integer COUNT_W = 1;

  localparam integer S = SPARES;
  localparam integer NORD = ORDERS;
  localparam [NORD-1:0] ORDER_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire best_clear;
  input wire best_round_end;
  input wire best_restart;
  input wire [NORD-1:0] best_order_ok;
  input wire [NORD*S-1:0] best_order_used;
  input wire [NORD*S*CELL_W-1:0] best_order_pick;
  output wire [S-1:0] best_used;
  output wire [S*CELL_W-1:0] best_pick;
  output wire best_found;

  // Covering ordering with the fewest spares, the first one of those on a tie. Spares left
  // free are what a retest can still use when a new spare turns out faulty.
  reg [COUNT_W-1:0] used_count[0:NORD-1];
  reg [S:0] count_seen;
  reg [S:0] count_least;
  reg [NORD-1:0] fewest;
  reg [COUNT_W-1:0] fewest_count;

  always @(*) begin : b_spare_count
    integer count_spare;
    integer count_order;
    integer spare_count;
    for (count_order = 0; count_order < NORD; count_order = count_order + 1) begin
      used_count[count_order] = {COUNT_W{1'b0}};
      for (count_spare = 0; count_spare < S; count_spare = count_spare + 1) begin
        used_count[count_order] = used_count[count_order] +
            {{(COUNT_W - 1) {1'b0}}, best_order_used[S*count_order+count_spare]};
      end
    end
    count_seen = {(S + 1) {1'b0}};
    for (spare_count = 0; spare_count <= S; spare_count = spare_count + 1) begin
      for (count_order = 0; count_order < NORD; count_order = count_order + 1) begin
        if (best_order_ok[count_order] && used_count[count_order] == spare_count[COUNT_W-1:0]) begin
          count_seen[spare_count] = 1'b1;
        end
      end
    end
    count_least = count_seen & ~(count_seen -{{S{1'b0}}, 1'b1});
    fewest = {NORD{1'b0}};
    fewest_count = {COUNT_W{1'b0}};
    for (spare_count = 0; spare_count <= S; spare_count = spare_count + 1) begin
      if (count_least[spare_count]) fewest_count = fewest_count | spare_count[COUNT_W-1:0];
      for (count_order = 0; count_order < NORD; count_order = count_order + 1) begin
        if (count_least[spare_count] && best_order_ok[count_order] &&
            used_count[count_order] == spare_count[COUNT_W-1:0]) begin
          fewest[count_order] = 1'b1;
        end
      end
    end
  end

  wire [NORD-1:0] winner = fewest & ~(fewest - ORDER_ONE);
  wire round_found = (best_order_ok != {NORD{1'b0}});

  // Best cover of the earlier rounds. A later round replaces it only with fewer spares, so
  // the first round, which takes every kind in ascending order, wins every tie.
  reg best_found_q;
  reg [COUNT_W-1:0] best_count_q;
  reg [S-1:0] best_used_q;
  reg [S*CELL_W-1:0] best_pick_q;
  reg [NORD-1:0] beats_best;

  always @(*) begin : b_beat_order
    integer beat_order;
    for (beat_order = 0; beat_order < NORD; beat_order = beat_order + 1) begin
      beats_best[beat_order] = best_order_ok[beat_order] && (used_count[beat_order] < best_count_q);
    end
  end

  wire round_better = round_found && (!best_found_q || (beats_best != {NORD{1'b0}}));

  // Round result, registered at the end of the round
  reg [NORD-1:0] winner_q;
  reg found_q;
  reg better_q;
  reg [COUNT_W-1:0] count_q;

  always @(posedge clk) begin
    if (best_round_end) begin
      winner_q <= winner;
      found_q  <= round_found;
      better_q <= round_better;
      count_q  <= fewest_count;
    end
  end

  reg [S-1:0] round_used;
  reg [S*CELL_W-1:0] round_pick;

  always @(*) begin : b_win_index
    integer win_index;
    round_used = {S{1'b0}};
    round_pick = {S * CELL_W{1'b0}};
    for (win_index = 0; win_index < NORD; win_index = win_index + 1) begin
      if (winner_q[win_index]) begin
        round_used = round_used | best_order_used[S*win_index+:S];
        round_pick = round_pick | best_order_pick[S*CELL_W*win_index+:S*CELL_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_found_q <= 1'b0;
    end else if (best_clear) begin
      best_found_q <= 1'b0;
    end else if (best_restart && better_q) begin
      best_found_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (best_restart && better_q) begin
      best_count_q <= count_q;
      best_used_q  <= round_used;
      best_pick_q  <= round_pick;
    end
  end

  wire keep_best = best_found_q && !better_q;
  assign best_used  = keep_best ? best_used_q : round_used;
  assign best_pick  = keep_best ? best_pick_q : round_pick;
  assign best_found = found_q || best_found_q;

endmodule
