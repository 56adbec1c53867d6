// Wrap-aware age compare of two ROB ids of one thread, included after lk_defs.vh.

// Id a is older than id b when (b - a) mod 256 lies in 1 to 127, and at or after b when it is b
// or younger. Ids exactly 128 apart count as neither, and two live ids of a thread are never that
// far apart because the core keeps at most LK_ROB_WINDOW (128) ops of a thread in flight.

// OLDER
function lk_rob_older;
  input [LK_ROB_W-1:0] rob;
  input [LK_ROB_W-1:0] than;
  reg [LK_ROB_W-1:0] distance;
  begin
    distance = than - rob;
    lk_rob_older = (distance != {LK_ROB_W{1'b0}}) && !distance[LK_ROB_W-1];
  end
endfunction

// AT OR AFTER
function lk_rob_at_or_after;
  input [LK_ROB_W-1:0] rob;
  input [LK_ROB_W-1:0] from;
  reg [LK_ROB_W-1:0] distance;
  begin
    distance = rob - from;
    lk_rob_at_or_after = !distance[LK_ROB_W-1];
  end
endfunction
