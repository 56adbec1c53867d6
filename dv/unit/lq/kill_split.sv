// Spreads the per-thread kill of a queue bench over the core flush and violation ports.
module kill_split (
    input logic clk,
    input logic [1:0] kill_valid,  // the kill each thread must see
    input logic [15:0] kill_rob,
    output logic [1:0] core_valid,
    output logic [7:0] core_rob,
    output logic [1:0] viol_kill,
    output logic [7:0] viol_rob
);

  // ROUTE OF THE CYCLE
  // The bench changes its inputs at the falling edge, so the route is drawn at the rising one.
  logic [15:0] route;

  initial route = '0;
  always @(posedge clk) route <= 16'($urandom);

  // SPLIT
  // Both threads killed: one goes to each port. One thread killed: the core port, the violation
  // port, or both, where the second port names the same id or the next younger one, so the
  // older id of the two still decides. The core port carries one id, as the core flush does.
  logic thread;

  always_comb begin
    core_valid = kill_valid;
    viol_kill = 2'b00;
    viol_rob = route[15:8];
    thread = kill_valid[1];
    core_rob = kill_rob[thread*8+:8];
    if (kill_valid == 2'b11) begin
      thread = route[0];
      core_rob = thread ? kill_rob[7:0] : kill_rob[15:8];
      core_valid[thread] = 1'b0;
      viol_kill[thread] = 1'b1;
      viol_rob = kill_rob[thread*8+:8];
    end else if (kill_valid != 2'b00) begin
      case (route[2:1])
        2'd0: ;
        2'd1: begin
          core_valid[thread] = 1'b0;
          viol_kill[thread] = 1'b1;
          viol_rob = kill_rob[thread*8+:8];
        end
        2'd2: begin
          viol_kill[thread] = 1'b1;
          viol_rob = kill_rob[thread*8+:8] + 8'(route[3]);
        end
        default: begin
          viol_kill[thread] = 1'b1;
          viol_rob = kill_rob[thread*8+:8];
          core_rob = kill_rob[thread*8+:8] + 8'(route[3]);
        end
      endcase
    end
  end

endmodule
