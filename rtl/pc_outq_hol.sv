// Head-of-queue timers of the output queues.
module pc_outq_hol #(
    parameter  int NQ      = pc_pkg::NOQ,
    localparam int COUNT_W = 16
) (
    input  logic               clk,
    input  logic               rst,
    input  logic [COUNT_W-1:0] timeout,  // 0 turns the timers off
    input  logic [     NQ-1:0] present,  // a head waits that has not started
    input  logic [     NQ-1:0] restart,  // the head started or left
    output logic [     NQ-1:0] expired
);

  logic [COUNT_W-1:0] timer[NQ];
  logic [COUNT_W-1:0] timer_next[NQ];

  // The timer saturates, so the largest timeout still expires.
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      if (restart[q] || !present[q]) timer_next[q] = '0;
      else if (timer[q] == '1) timer_next[q] = timer[q];
      else timer_next[q] = timer[q] + COUNT_W'(1);
    end
  end

  // The compare is made on the next count, so the expiry is a flop output.
  always_ff @(posedge clk) begin
    if (rst) begin
      expired <= '0;
      for (int q = 0; q < NQ; q++) timer[q] <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        timer[q]   <= timer_next[q];
        expired[q] <= (timeout != '0) && present[q] && !restart[q] && (timer_next[q] >= timeout);
      end
    end
  end

endmodule
