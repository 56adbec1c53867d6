// Next LQ picks, merged from this cycle's picks and a search of the other free entries.
module lk_alloc_next #(
    parameter WIDTH   = 72,
    parameter INDEX_W = 7
) (
    rest,
    pick_hot,
    pick_index,
    take,
    next_hot,
    next_index
);

  localparam PICKS = 3;  // first, second, last
  localparam LOW = 5;  // the three picks, then the two lowest of the rest
  localparam HIGH = 4;  // the three picks, then the highest of the rest

  input wire [WIDTH-1:0] rest;  // free next cycle, apart from the three picks
  input wire [PICKS*WIDTH-1:0] pick_hot;
  input wire [PICKS*INDEX_W-1:0] pick_index;
  input wire [PICKS-1:0] take;
  output reg [PICKS*WIDTH-1:0] next_hot;
  output reg [PICKS*INDEX_W-1:0] next_index;

  // SEARCH OF THE REST
  wire [  WIDTH-1:0] rest_first_hot;
  wire [  WIDTH-1:0] rest_second_hot;
  wire [  WIDTH-1:0] rest_last_hot;
  wire [INDEX_W-1:0] rest_first_index;
  wire [INDEX_W-1:0] rest_second_index;
  wire [INDEX_W-1:0] rest_last_index;

  lk_alloc_pick #(
      .WIDTH  (WIDTH),
      .INDEX_W(INDEX_W)
  ) u_rest_pick (
      .free        (rest),
      .first_hot   (rest_first_hot),
      .second_hot  (rest_second_hot),
      .last_hot    (rest_last_hot),
      .first_index (rest_first_index),
      .second_index(rest_second_index),
      .last_index  (rest_last_index)
  );

  // CANDIDATES
  // With fewer than three free entries the last pick repeats the first or the second, so it
  // is kept once, and taking it also takes the pick it repeats.
  wire [WIDTH-1:0] first_hot = pick_hot[0+:WIDTH];
  wire [WIDTH-1:0] second_hot = pick_hot[WIDTH+:WIDTH];
  wire [WIDTH-1:0] last_hot = pick_hot[2*WIDTH+:WIDTH];
  wire [INDEX_W-1:0] first_index = pick_index[0+:INDEX_W];
  wire [INDEX_W-1:0] second_index = pick_index[INDEX_W+:INDEX_W];
  wire [INDEX_W-1:0] last_index = pick_index[2*INDEX_W+:INDEX_W];

  wire first_exists = |first_hot;
  wire second_exists = |second_hot;
  wire last_any = |last_hot;
  wire last_is_first = last_any && first_exists && last_index == first_index;
  wire last_is_second = last_any && second_exists && last_index == second_index;
  wire last_exists = last_any && !last_is_first && !last_is_second;

  reg [WIDTH-1:0] low_hot[0:LOW-1];
  reg [INDEX_W-1:0] low_index[0:LOW-1];
  reg [LOW-1:0] low_early;  // present unless taken
  reg [LOW-1:0] low_kept;
  reg [LOW-1:0] below[0:LOW-1];  // bit y set when candidate y lies below x

  reg [WIDTH-1:0] high_hot[0:HIGH-1];
  reg [INDEX_W-1:0] high_index[0:HIGH-1];
  reg [HIGH-1:0] high_early;
  reg [HIGH-1:0] high_kept;
  reg [HIGH-1:0] above[0:HIGH-1];

  integer x;
  integer y;

  always @(*) begin
    low_hot[0] = first_hot;
    low_hot[1] = second_hot;
    low_hot[2] = last_hot;
    low_hot[3] = rest_first_hot;
    low_hot[4] = rest_second_hot;
    low_index[0] = first_index;
    low_index[1] = second_index;
    low_index[2] = last_index;
    low_index[3] = rest_first_index;
    low_index[4] = rest_second_index;
    low_early = {|rest_second_hot, |rest_first_hot, last_exists, second_exists, first_exists};

    high_hot[0] = first_hot;
    high_hot[1] = second_hot;
    high_hot[2] = last_hot;
    high_hot[3] = rest_last_hot;
    high_index[0] = first_index;
    high_index[1] = second_index;
    high_index[2] = last_index;
    high_index[3] = rest_last_index;
    high_early = {|rest_last_hot, last_exists, second_exists, first_exists};

    // ORDER
    for (x = 0; x < LOW; x = x + 1)
    for (y = 0; y < LOW; y = y + 1) below[x][y] = low_index[y] < low_index[x];
    for (x = 0; x < HIGH; x = x + 1)
    for (y = 0; y < HIGH; y = y + 1) above[x][y] = high_index[y] > high_index[x];
  end

  // TAKES
  wire first_gone = take[0] || (take[2] && last_is_first);
  wire second_gone = take[1] || (take[2] && last_is_second);
  wire last_gone = take[2];

  always @(*) begin
    low_kept  = low_early & {2'b11, !last_gone, !second_gone, !first_gone};
    high_kept = high_early & {1'b1, !last_gone, !second_gone, !first_gone};
  end

  // MERGE
  // Kept candidates sit on distinct entries, so the lowest is the one with no kept candidate
  // below it and the second the one with exactly one.
  reg [ LOW-1:0] none_below;
  reg [ LOW-1:0] one_below;
  reg [ LOW-1:0] two_below;
  reg [HIGH-1:0] none_above;

  always @(*) begin
    for (x = 0; x < LOW; x = x + 1) begin
      none_below[x] = 1'b1;
      two_below[x]  = 1'b0;
      for (y = 0; y < LOW; y = y + 1) begin
        if (y != x && low_kept[y] && below[x][y]) begin
          two_below[x]  = two_below[x] || !none_below[x];
          none_below[x] = 1'b0;
        end
      end
      one_below[x] = !none_below[x] && !two_below[x];
    end
    for (x = 0; x < HIGH; x = x + 1) begin
      none_above[x] = 1'b1;
      for (y = 0; y < HIGH; y = y + 1)
      if (y != x && high_kept[y] && above[x][y]) none_above[x] = 1'b0;
    end
  end

  // SELECT
  always @(*) begin
    next_hot   = {PICKS * WIDTH{1'b0}};
    next_index = {PICKS * INDEX_W{1'b0}};
    for (x = 0; x < LOW; x = x + 1) begin
      if (low_kept[x] && none_below[x]) begin
        next_hot[0+:WIDTH]     = next_hot[0+:WIDTH] | low_hot[x];
        next_index[0+:INDEX_W] = next_index[0+:INDEX_W] | low_index[x];
      end
      if (low_kept[x] && one_below[x]) begin
        next_hot[WIDTH+:WIDTH]       = next_hot[WIDTH+:WIDTH] | low_hot[x];
        next_index[INDEX_W+:INDEX_W] = next_index[INDEX_W+:INDEX_W] | low_index[x];
      end
    end
    for (x = 0; x < HIGH; x = x + 1) begin
      if (high_kept[x] && none_above[x]) begin
        next_hot[2*WIDTH+:WIDTH]       = next_hot[2*WIDTH+:WIDTH] | high_hot[x];
        next_index[2*INDEX_W+:INDEX_W] = next_index[2*INDEX_W+:INDEX_W] | high_index[x];
      end
    end
  end

endmodule
