// Lowest, second lowest and highest set bits of a free vector, by log-depth prefix.
module lk_alloc_pick #(
    parameter WIDTH   = 72,
    parameter INDEX_W = 7
) (
    free,
    first_hot,
    second_hot,
    last_hot,
    first_index,
    second_index,
    last_index
);

  input wire [WIDTH-1:0] free;
  output wire [WIDTH-1:0] first_hot;
  output wire [WIDTH-1:0] second_hot;
  output wire [WIDTH-1:0] last_hot;
  output reg [INDEX_W-1:0] first_index;
  output reg [INDEX_W-1:0] second_index;
  output reg [INDEX_W-1:0] last_index;

  // PREFIX COUNTS
  // A some_below bit is set with at least one free entry below it, a two_below bit with two.
  reg [WIDTH-1:0] some_up;
  reg [WIDTH-1:0] two_up;
  reg [WIDTH-1:0] some_down;
  integer step;

  always @(*) begin
    some_up   = free;
    two_up    = {WIDTH{1'b0}};
    some_down = free;
    for (step = 1; step < WIDTH; step = step * 2) begin
      two_up    = two_up | (two_up << step) | (some_up & (some_up << step));
      some_up   = some_up | (some_up << step);
      some_down = some_down | (some_down >> step);
    end
  end

  wire [WIDTH-1:0] some_below = some_up << 1;
  wire [WIDTH-1:0] two_below = two_up << 1;
  wire [WIDTH-1:0] some_above = some_down >> 1;

  // ONE-HOT PICKS
  assign first_hot  = free & ~some_below;
  assign second_hot = free & some_below & ~two_below;
  assign last_hot   = free & ~some_above;

  // ONE-HOT TO INDEX
  integer entry;
  always @(*) begin
    first_index  = {INDEX_W{1'b0}};
    second_index = {INDEX_W{1'b0}};
    last_index   = {INDEX_W{1'b0}};
    for (entry = 0; entry < WIDTH; entry = entry + 1) begin
      if (first_hot[entry]) first_index = first_index | entry[INDEX_W-1:0];
      if (second_hot[entry]) second_index = second_index | entry[INDEX_W-1:0];
      if (last_hot[entry]) last_index = last_index | entry[INDEX_W-1:0];
    end
  end

endmodule
