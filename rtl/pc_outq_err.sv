// Error events of one output port, merged into one event per cycle.
module pc_outq_err
  import pc_pkg::*;
#(
    localparam int IW = $clog2(NSAQ),
    localparam int OVF_W = $clog2(NOVF),
    localparam int OVF_ADDR = 8  // overflow entry i is reported at 8 + i
) (
    input logic clk,
    input logic rst_n,
    input err_event_t cbuf_err,
    input logic cam_repair_valid,
    input logic [IW-1:0] cam_repair_index,
    input logic cam_lost_valid,
    input logic [IW-1:0] cam_lost_index,
    input logic ovf_repair_valid,
    input logic [OVF_W-1:0] ovf_repair_index,
    input logic [NOVF-1:0] ovf_lost,
    input logic refused_valid,
    input logic [ERR_ADDR_W-1:0] refused_addr,
    input logic flush_valid,
    output err_event_t ev
);

  localparam int FLUSH_BIT = 0;
  localparam int CAM_LOST_BASE = FLUSH_BIT + 1;
  localparam int OVF_GONE_BASE = CAM_LOST_BASE + NSAQ;
  localparam int CAM_REPAIR_BASE = OVF_GONE_BASE + NOVF;
  localparam int OVF_REPAIR_BASE = CAM_REPAIR_BASE + NSAQ;
  localparam int REFUSED_BIT = OVF_REPAIR_BASE + NOVF;
  localparam int SOURCES = REFUSED_BIT + 1;

  logic [SOURCES-1:0] raise;
  err_event_t [SOURCES-1:0] entry;
  logic [ERR_ADDR_W-1:0] refused_held;

  // SOURCES IN PRIORITY ORDER
  always_comb begin
    raise = '0;
    raise[FLUSH_BIT] = flush_valid;
    if (cam_lost_valid) raise[CAM_LOST_BASE+int'(cam_lost_index)] = 1'b1;
    raise[OVF_GONE_BASE+:NOVF] = ovf_lost;
    if (cam_repair_valid) raise[CAM_REPAIR_BASE+int'(cam_repair_index)] = 1'b1;
    if (ovf_repair_valid) raise[OVF_REPAIR_BASE+int'(ovf_repair_index)] = 1'b1;
    raise[REFUSED_BIT] = refused_valid;
  end

  always_comb begin
    entry[FLUSH_BIT] = error_event(UNIT_OUTQ, ERR_FLUSH_DROP, '0);
    for (int k = 0; k < NSAQ; k++) begin
      entry[CAM_LOST_BASE+k]   = error_event(UNIT_OUTQ, ERR_CAM_LOST, ERR_ADDR_W'(k));
      entry[CAM_REPAIR_BASE+k] = error_event(UNIT_OUTQ, ERR_CAM_PARITY, ERR_ADDR_W'(k));
    end
    for (int i = 0; i < NOVF; i++) begin
      entry[OVF_GONE_BASE+i]   = error_event(UNIT_OUTQ, ERR_CAM_LOST, ERR_ADDR_W'(OVF_ADDR + i));
      entry[OVF_REPAIR_BASE+i] = error_event(UNIT_OUTQ, ERR_CAM_PARITY, ERR_ADDR_W'(OVF_ADDR + i));
    end
    entry[REFUSED_BIT] = error_event(UNIT_OUTQ, ERR_ALLOC_REFUSED, refused_held);
  end

  // Buffer events go first, and the others wait while it reports.
  /* verilator lint_off PINCONNECTEMPTY */
  pc_event_pick #(
      .N(SOURCES)
  ) u_pick (
      .clk    (clk),
      .clear  (!rst_n),
      .first  (cbuf_err),
      .raise  (raise),
      .entry  (entry),
      .pending(),
      .sent   (),
      .ev     (ev)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (refused_valid) refused_held <= refused_addr;
  end

endmodule
