// APB handshake, interrupt and fence checks for pc_csr.
module pc_csr_chk
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [11:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic pready_o,
    input logic pslverr_o,
    input logic irq_o,
    input logic [31:0] irq_status,
    input logic [31:0] irq_enable,
    input logic [31:0] irq_event,
    input logic [NPORT-1:0] fence_req,
    input logic [NPORT-1:0] port_fence,
    input logic [31:0] irq_clear,
    input logic [NPORT-1:0] ctrl_write,  // PORT_CTRL write with byte 0 strobed
    input logic fence_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A reset may last one cycle, and disable iff is tested only when a consequent is evaluated,
  // so an antecedent that a later cycle completes samples the reset itself.

  // APB
  // One wait state, because the APB inputs are registered
  a_one_wait :
  assert property (psel_i && !penable_i && $past(rst_n) |=> !pready_o ##1 pready_o);
  a_ready_in_access :
  assert property (pready_o |-> psel_i && penable_i);
  a_access_after_setup :
  assert property (psel_i && penable_i |-> $past(psel_i && (!penable_i || !pready_o)));
  logic [44:0] request;

  assign request = {pwrite_i, paddr_i, pwdata_i};

  a_access_stable :
  assert property (psel_i && penable_i |-> $stable(request));
  a_error_in_access :
  assert property (pslverr_o |-> psel_i && penable_i && pready_o);

  // INTERRUPT
  a_irq_level :
  assert property (irq_o == |(irq_status & irq_enable));
  a_event_wins :
  assert property (rst_n && irq_event != '0 |=> (irq_status & $past(
      irq_event
  )) == $past(
      irq_event
  ));

  logic [31:0] clear_only;

  assign clear_only = irq_clear & ~irq_event;

  a_clear_without_event :
  assert property (rst_n && clear_only != '0 |=> (irq_status & $past(clear_only)) == '0);

  // FENCE
  for (genvar p = 0; p < NPORT; p++) begin : g_port
    a_fence_latched :
    assert property (rst_n && fence_req[p] |=> port_fence[p]);
    a_fence_cleared :
    assert property (rst_n && ctrl_write[p] && !fence_data && !fence_req[p] |=> !port_fence[p]);
  end

endmodule

bind pc_csr pc_csr_chk u_pc_csr_chk (
    .clk       (clk),
    .rst_n     (rst_n_q),
    .psel_i    (psel_i),
    .penable_i (penable_i),
    .pwrite_i  (pwrite_i),
    .paddr_i   (paddr_i),
    .pwdata_i  (pwdata_i),
    .pready_o  (pready_o),
    .pslverr_o (pslverr_o),
    .irq_o     (irq_o),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq_event (irq_event),
    .fence_req (ras.fence_req),
    .port_fence(port_fence),
    .irq_clear (irq_clear),
    .ctrl_write(port_ctrl_write & {NPORT{write_strobe_q[0]}}),
    .fence_data(write_data_q[1])
);
