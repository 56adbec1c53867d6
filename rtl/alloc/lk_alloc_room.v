// Room of each thread for a full group in the next cycle.
module lk_alloc_room #(
    parameter COUNT_W = 7,
    parameter RESERVED = 16,
    parameter SHARED = 40,
    parameter CAP = 56,
    parameter MISS_CAP = 26,
    parameter GROUP = 3
) (
    count0,
    count1,
    miss0,
    miss1,
    room
);

  localparam WORK_W = COUNT_W + 2;

  input wire [COUNT_W-1:0] count0;
  input wire [COUNT_W-1:0] count1;
  input wire miss0;
  input wire miss1;
  output wire [1:0] room;

  wire [WORK_W-1:0] held0 = {2'b00, count0};
  wire [WORK_W-1:0] held1 = {2'b00, count1};
  wire [WORK_W-1:0] reserved = RESERVED[WORK_W-1:0];
  wire [WORK_W-1:0] group = GROUP[WORK_W-1:0];

  // SHARED ENTRIES IN USE
  wire [WORK_W-1:0] over0 = (held0 > reserved) ? held0 - reserved : {WORK_W{1'b0}};
  wire [WORK_W-1:0] over1 = (held1 > reserved) ? held1 - reserved : {WORK_W{1'b0}};
  wire [WORK_W-1:0] free_shared = SHARED[WORK_W-1:0] - over0 - over1;

  // RESERVED ENTRIES LEFT
  wire [WORK_W-1:0] spare0 = (held0 < reserved) ? reserved - held0 : {WORK_W{1'b0}};
  wire [WORK_W-1:0] spare1 = (held1 < reserved) ? reserved - held1 : {WORK_W{1'b0}};

  // CAPS
  wire [WORK_W-1:0] cap0 = miss0 ? MISS_CAP[WORK_W-1:0] : CAP[WORK_W-1:0];
  wire [WORK_W-1:0] cap1 = miss1 ? MISS_CAP[WORK_W-1:0] : CAP[WORK_W-1:0];

  assign room[0] = (held0 + group <= cap0) && (group <= spare0 + free_shared);
  assign room[1] = (held1 + group <= cap1) && (group <= spare1 + free_shared);

endmodule
