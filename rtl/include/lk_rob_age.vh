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

// KILLED
// The core flush and the violation of one cycle each take their thread's ops at or after their
// own id. Units compare against both instead of a merged id, which keeps the compare of the two
// ids off the kill paths.
function lk_rob_killed;
  input [LK_ROB_W-1:0] rob;
  input flush_hit;
  input [LK_ROB_W-1:0] flush_from;
  input viol_hit;
  input [LK_ROB_W-1:0] viol_from;
  begin
    lk_rob_killed = (flush_hit && lk_rob_at_or_after(rob, flush_from)) ||
        (viol_hit && lk_rob_at_or_after(rob, viol_from));
  end
endfunction
