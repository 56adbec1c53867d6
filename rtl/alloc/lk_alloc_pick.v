// Picks the lowest, second lowest and highest set bits of a free vector.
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

  wire [WIDTH-1:0] rest;
  wire [WIDTH-1:0] free_reversed;
  wire [WIDTH-1:0] last_reversed;

  genvar bit_index;

  // LOWEST TWO
  assign first_hot  = free & (~free + {{(WIDTH - 1) {1'b0}}, 1'b1});
  assign rest       = free & ~first_hot;
  assign second_hot = rest & (~rest + {{(WIDTH - 1) {1'b0}}, 1'b1});

  // HIGHEST
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_reverse
      assign free_reversed[bit_index] = free[WIDTH-1-bit_index];
      assign last_hot[bit_index] = last_reversed[WIDTH-1-bit_index];
    end
  endgenerate

  assign last_reversed = free_reversed & (~free_reversed + {{(WIDTH - 1) {1'b0}}, 1'b1});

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
