// Reset synchronizer with asynchronous assertion and two-flop release.
module lk_reset_sync (
    clk,
    rst_n,
    rst_sync_n
);
  input wire clk;
  input wire rst_n;
  output wire rst_sync_n;

  // The two stages are separate flops rather than a vector, so that lint sees the output stage
  // used only as a reset and the first stage only as data.
  reg release_q;
  reg rst_sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q  <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      release_q  <= 1'b1;
      rst_sync_q <= release_q;
    end
  end

  assign rst_sync_n = rst_sync_q;

endmodule
