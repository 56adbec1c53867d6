// Wrap-aware age compare of two ROB ids of one thread, included after lk_defs.vh.

// OLDER
// Ids exactly 128 apart are neither older nor at or after each other. Two live ids of a thread
// are never that far apart, because the core keeps at most LK_ROB_WINDOW ops of a thread in flight.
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
// Units compare against both the flush and the violation id rather than a merged id, to keep
// the compare of the two ids off the kill paths.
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
