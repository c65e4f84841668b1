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
  logic [COUNT_W-1:0] timer_step[NQ];

  // The timer saturates, so the largest timeout still expires.
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      timer_step[q] = (timer[q] == '1) ? timer[q] : timer[q] + COUNT_W'(1);
    end
  end

  // The compare is made on the next count, so the expiry is a flop output. A restart arrives
  // late in the cycle, so it only masks the compare of the stepped count.
  always_ff @(posedge clk) begin
    if (rst) begin
      expired <= '0;
      for (int q = 0; q < NQ; q++) timer[q] <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        timer[q]   <= (restart[q] || !present[q]) ? '0 : timer_step[q];
        expired[q] <= (timeout != '0) && present[q] && !restart[q] && (timer_step[q] >= timeout);
      end
    end
  end

endmodule
