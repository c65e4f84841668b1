// Pending error events of one unit, sent one per cycle with the lowest source first.
module pc_event_pick
  import pc_pkg::*;
#(
    parameter int N = 8
) (
    input logic clk,
    input logic clear,

    input err_event_t             first,   // sent at once, ahead of every pending event
    input logic       [    N-1:0] raise,
    input err_event_t [    N-1:0] entry,   // the event that each source stands for
    output logic      [    N-1:0] pending,
    output logic      [    N-1:0] sent,
    output err_event_t            ev
);

  err_event_t pick;

  // PICK
  always_comb begin
    sent = '0;
    pick = '0;
    if (!first.valid) begin
      for (int i = N - 1; i >= 0; i--) begin
        if (pending[i]) begin
          sent = N'(1) << i;
          pick = entry[i];
        end
      end
    end
  end

  // A new event of a source that is pending already is merged with it, unless the pending one
  // goes out in this cycle.
  always_ff @(posedge clk) begin
    if (clear) begin
      pending <= '0;
      ev <= '0;
    end else begin
      pending <= (pending & ~sent) | raise;
      ev <= first.valid ? first : pick;
    end
  end

endmodule
