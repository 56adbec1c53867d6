module f_flush_once (
    input logic clk,
    input logic reset_request,
    input logic flush_now,
    input logic flush_thread,
    output logic rst_n,
    output logic flush,  // the first copy alone takes the flush in this cycle
    output logic check,  // the cycle after the flush
    output logic other  // the thread that was not flushed, valid in the check cycle
);

  // Reset is held in the first cycle and may come again at any time.
  logic started = 1'b0;
  logic flushed_q = 1'b0;
  logic check_q = 1'b0;
  logic other_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    flushed_q <= flushed_q || flush;
    check_q <= flush;
    if (flush) other_q <= !flush_thread;
  end

  assign rst_n = started && !reset_request;
  assign flush = flush_now && !flushed_q && rst_n;
  assign check = check_q;
  assign other = other_q;

endmodule
