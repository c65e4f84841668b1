// Capture, count and fence checks for pc_ras.
module pc_ras_chk
  import pc_pkg::*;
#(
    parameter int NERR = 42,
    parameter int PORT_UNITS = 5
) (
    input logic clk,
    input logic rst_n,
    input logic cap_valid,
    input logic cap_clear,
    input err_e cap_code,
    input unit_e cap_unit,
    input port_t cap_port,
    input logic [ERR_ADDR_W-1:0] cap_addr,
    input logic [ERR_SYND_W-1:0] cap_syndrome,
    input logic err_pulse,
    input logic [NPORT-1:0][15:0] err_count,
    input logic [NPORT-1:0] err_count_clear,
    input err_event_t [NERR-1:0] event_q,
    input logic [NPORT-1:0] fence_req,
    input logic [NPORT-1:0][4:0][15:0] event_count,
    input logic [NPORT-1:0][4:0] event_count_clear
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A reset may last one cycle, and disable iff is tested only when a consequent is evaluated,
  // so an antecedent that a later cycle completes samples the reset itself.

  // FIRST-ERROR CAPTURE
  logic [$bits(err_e)+$bits(unit_e)+PORT_W+ERR_ADDR_W+ERR_SYND_W-1:0] capture;

  assign capture = {cap_code, cap_unit, cap_port, cap_addr, cap_syndrome};

  a_capture_held :
  assert property (rst_n && cap_valid && !cap_clear |=> cap_valid && $stable(capture));
  a_capture_taken :
  assert property (rst_n && (!cap_valid || cap_clear) && err_pulse |=> cap_valid);
  a_capture_cleared :
  assert property ((!cap_valid || cap_clear) && !err_pulse |=> !cap_valid);

  // COUNTS AND FENCES
  logic [NPORT-1:0] retrain_fail;

  always_comb begin
    retrain_fail = '0;
    for (int i = 0; i < NPORT * PORT_UNITS; i++) begin
      if (event_q[i].valid && event_q[i].code == ERR_RETRAIN_FAIL) begin
        retrain_fail[i/PORT_UNITS] = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NPORT; p++) begin : g_port
    a_count_no_loss :
    assert property (rst_n && !err_count_clear[p] |=> err_count[p] >= $past(err_count[p]));
    // One cycle per failed retrain, so that a later write of 0 clears the fence
    a_fence_request :
    assert property ($past(rst_n) |-> fence_req[p] == $past(retrain_fail[p]));

    for (genvar k = 0; k < 5; k++) begin : g_kind
      a_event_count_no_loss :
      assert property (rst_n && !event_count_clear[p][k] |=>
          event_count[p][k] >= $past(event_count[p][k]));
    end
  end

endmodule

bind pc_ras pc_ras_chk #(
    .NERR      (NERR),
    .PORT_UNITS(PORT_UNITS)
) u_pc_ras_chk (
    .clk              (clk),
    .rst_n            (rst_n_q),
    .cap_valid        (ras.cap_valid),
    .cap_clear        (ras.cap_clear),
    .cap_code         (ras.cap_code),
    .cap_unit         (ras.cap_unit),
    .cap_port         (ras.cap_port),
    .cap_addr         (ras.cap_addr),
    .cap_syndrome     (ras.cap_syndrome),
    .err_pulse        (ras.err_pulse),
    .err_count        (ras.err_count),
    .err_count_clear  (ras.err_count_clear),
    .event_q          (event_q),
    .fence_req        (ras.fence_req),
    .event_count      (ras.event_count),
    .event_count_clear(ras.event_count_clear)
);
