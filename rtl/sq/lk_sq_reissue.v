// Store queue re-issue pick and register.
module lk_sq_reissue #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    rei,
    valid,
    in_pass,
    committed,
    younger,
    entry_thread,
    entry_rob,
    entry_va,
    entry_size,
    kill_valid,
    kill_rob,
    viol_kill,
    viol_rob,

    rei_load,
    rei_grant,
    rei_killed,

    sq_rei_valid,
    sq_rei_ready,
    sq_rei_thread,
    sq_rei_sq,
    sq_rei_va,
    sq_rei_size
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam N = SQ_ENTRIES;
  localparam IW = LK_SQ_IDX_W;

  input wire clk;
  input wire rst_n;

  // ENTRY STATE
  input wire [N-1:0] rei;  // waits for re-issue
  input wire [N-1:0] valid;
  input wire [N-1:0] in_pass;
  input wire [N-1:0] committed;
  input wire [N*N-1:0] younger;
  input wire [N*LK_TID_W-1:0] entry_thread;
  input wire [N*LK_ROB_W-1:0] entry_rob;
  input wire [N*LK_VA_W-1:0] entry_va;
  input wire [N*LK_SIZE_W-1:0] entry_size;
  input wire [LK_THREADS-1:0] kill_valid;  // core flush per thread
  input wire [LK_ROB_W-1:0] kill_rob;
  input wire [LK_THREADS-1:0] viol_kill;  // violation per thread
  input wire [LK_ROB_W-1:0] viol_rob;

  // PICK
  output wire rei_load;
  output wire [N-1:0] rei_grant;
  output wire rei_killed;

  // RE-ISSUE REGISTER
  output reg sq_rei_valid;
  input wire sq_rei_ready;
  output reg [LK_TID_W-1:0] sq_rei_thread;
  output reg [IW-1:0] sq_rei_sq;
  output reg [LK_VA_W-1:0] sq_rei_va;
  output reg [LK_SIZE_W-1:0] sq_rei_size;

  integer entry;
  genvar index;

  function automatic [IW-1:0] encode;
    input [N-1:0] onehot;
    integer bit_index;
    begin
      encode = {IW{1'b0}};
      for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
        if (onehot[bit_index]) encode = encode | bit_index[IW-1:0];
      end
    end
  endfunction

  // ENTRY FIELDS
  wire [LK_TID_W-1:0] thread[0:N-1];
  wire [LK_ROB_W-1:0] rob[0:N-1];
  wire [LK_VA_W-1:0] va[0:N-1];
  wire [LK_SIZE_W-1:0] size[0:N-1];

  generate
    for (index = 0; index < N; index = index + 1) begin : g_field
      assign thread[index] = entry_thread[index*LK_TID_W+:LK_TID_W];
      assign rob[index] = entry_rob[index*LK_ROB_W+:LK_ROB_W];
      assign va[index] = entry_va[index*LK_VA_W+:LK_VA_W];
      assign size[index] = entry_size[index*LK_SIZE_W+:LK_SIZE_W];
    end
  endgenerate

  // RE-ISSUE PICK
  // Each thread's oldest waiter is picked from registers alone. A kill that takes a thread's
  // pick also takes every later waiter of that thread, so choosing between the two picks under
  // the kill still gives the oldest surviving waiter.
  wire [N-1:0] rei_waiting;
  wire [N-1:0] thread_one;
  wire [N-1:0] rei_oldest;
  wire [N-1:0] pick_hot[0:LK_THREADS-1];
  reg [LK_ROB_W-1:0] rei_rob_q;

  // A split store re-enters once, after the S2 of its second half.
  assign rei_waiting = rei & valid & ~in_pass;

  generate
    for (index = 0; index < N; index = index + 1) begin : g_rei
      wire [N-1:0] same_thread = thread_one[index] ? thread_one : ~thread_one;

      assign thread_one[index] = thread[index] == 1'b1;
      assign rei_oldest[index] = rei_waiting[index] && !(|(rei_waiting & younger[index*N+:N]));
      assign pick_hot[0][index] = rei_waiting[index] && !thread_one[index] &&
          !(|(rei_waiting & same_thread & younger[index*N+:N]));
      assign pick_hot[1][index] = rei_waiting[index] && thread_one[index] &&
          !(|(rei_waiting & same_thread & younger[index*N+:N]));
    end
  endgenerate

  // PICK FIELDS
  reg [IW-1:0] pick_index[0:LK_THREADS-1];
  reg [LK_ROB_W-1:0] pick_rob[0:LK_THREADS-1];
  reg [LK_VA_W-1:0] pick_va[0:LK_THREADS-1];
  reg [LK_SIZE_W-1:0] pick_size[0:LK_THREADS-1];
  reg [LK_THREADS-1:0] pick_committed;
  integer pick;

  always @(*) begin
    for (pick = 0; pick < LK_THREADS; pick = pick + 1) begin
      pick_index[pick] = encode(pick_hot[pick]);
      pick_rob[pick] = {LK_ROB_W{1'b0}};
      pick_va[pick] = {LK_VA_W{1'b0}};
      pick_size[pick] = {LK_SIZE_W{1'b0}};
      pick_committed[pick] = 1'b0;
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (pick_hot[pick][entry]) begin
          pick_rob[pick] = pick_rob[pick] | rob[entry];
          pick_va[pick] = pick_va[pick] | va[entry];
          pick_size[pick] = pick_size[pick] | size[entry];
          pick_committed[pick] = pick_committed[pick] | committed[entry];
        end
      end
    end
  end

  // CHOICE UNDER THE KILL
  // Each pick is compared with its thread's kill by its own ROB id, as the entry kill would be,
  // so the kill mask stays off the grant.
  reg [LK_THREADS-1:0] pick_live;

  always @(*) begin
    for (pick = 0; pick < LK_THREADS; pick = pick + 1) begin
      pick_live[pick] = (|pick_hot[pick]) &&
          !(!pick_committed[pick] &&
            lk_rob_killed(pick_rob[pick], kill_valid[pick], kill_rob, viol_kill[pick], viol_rob));
    end
  end

  // The thread is chosen before the kill, and a killed choice leaves the register empty for the
  // cycle. A flush of one thread thus never moves the other thread's pick in early.
  wire zero_first = |(rei_oldest & ~thread_one);
  wire take1 = (|pick_hot[1]) && (!zero_first || !(|pick_hot[0]));
  wire take_live = pick_live[take1];

  assign rei_grant = take_live ? pick_hot[take1] : {N{1'b0}};

  // RE-ISSUE REGISTER
  assign rei_killed = lk_rob_killed(
      rei_rob_q, kill_valid[sq_rei_thread], kill_rob, viol_kill[sq_rei_thread], viol_rob
  );
  assign rei_load = take_live && (!sq_rei_valid || sq_rei_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_rei_valid <= 1'b0;
      sq_rei_thread <= {LK_TID_W{1'b0}};
      rei_rob_q <= {LK_ROB_W{1'b0}};
    end else if (rei_load) begin
      sq_rei_valid <= 1'b1;
      sq_rei_thread <= take1;
      rei_rob_q <= pick_rob[take1];
    end else if (sq_rei_ready || rei_killed) begin
      sq_rei_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rei_load) begin
      sq_rei_sq   <= pick_index[take1];
      sq_rei_va   <= pick_va[take1];
      sq_rei_size <= pick_size[take1];
    end
  end

endmodule
