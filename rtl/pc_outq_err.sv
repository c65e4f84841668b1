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
    input logic hol_valid,
    input oq_t hol_q,
    input logic flush_valid,
    output err_event_t ev
);

  // PENDING EVENTS
  // Events of one kind and entry that meet before the first is sent are merged.
  logic [NSAQ-1:0] cam_repair;
  logic [NSAQ-1:0] cam_lost;
  logic [NOVF-1:0] ovf_repair;
  logic [NOVF-1:0] ovf_gone;
  logic [NOQ-1:0] hol;
  logic flush;
  logic refused;
  logic [ERR_ADDR_W-1:0] refused_held;

  logic [NSAQ-1:0] cam_repair_new;
  logic [NSAQ-1:0] cam_lost_new;
  logic [NOVF-1:0] ovf_repair_new;
  logic [NOQ-1:0] hol_new;

  always_comb begin
    cam_repair_new = '0;
    cam_lost_new = '0;
    ovf_repair_new = '0;
    hol_new = '0;
    if (cam_repair_valid) cam_repair_new[cam_repair_index] = 1'b1;
    if (cam_lost_valid) cam_lost_new[cam_lost_index] = 1'b1;
    if (ovf_repair_valid) ovf_repair_new[ovf_repair_index] = 1'b1;
    for (int q = 0; q < NOQ; q++) hol_new[q] = hol_valid && (hol_q == oq_t'(q));
  end

  // PICK
  err_event_t pick;
  logic [NSAQ-1:0] cam_repair_sent;
  logic [NSAQ-1:0] cam_lost_sent;
  logic [NOVF-1:0] ovf_repair_sent;
  logic [NOVF-1:0] ovf_gone_sent;
  logic [NOQ-1:0] hol_sent;
  logic flush_sent;
  logic refused_sent;

  always_comb begin
    pick = cbuf_err;
    cam_repair_sent = '0;
    cam_lost_sent = '0;
    ovf_repair_sent = '0;
    ovf_gone_sent = '0;
    hol_sent = '0;
    flush_sent = 1'b0;
    refused_sent = 1'b0;
    if (!cbuf_err.valid) begin
      if (flush) begin
        pick = error_event(UNIT_OUTQ, ERR_FLUSH_DROP, '0);
        flush_sent = 1'b1;
      end else if (cam_lost != '0) begin
        for (int k = NSAQ - 1; k >= 0; k--) begin
          if (cam_lost[k]) begin
            pick = error_event(UNIT_OUTQ, ERR_CAM_LOST, ERR_ADDR_W'(k));
            cam_lost_sent = NSAQ'(1) << k;
          end
        end
      end else if (ovf_gone != '0) begin
        for (int i = NOVF - 1; i >= 0; i--) begin
          if (ovf_gone[i]) begin
            pick = error_event(UNIT_OUTQ, ERR_CAM_LOST, ERR_ADDR_W'(OVF_ADDR + i));
            ovf_gone_sent = NOVF'(1) << i;
          end
        end
      end else if (cam_repair != '0) begin
        for (int k = NSAQ - 1; k >= 0; k--) begin
          if (cam_repair[k]) begin
            pick = error_event(UNIT_OUTQ, ERR_CAM_PARITY, ERR_ADDR_W'(k));
            cam_repair_sent = NSAQ'(1) << k;
          end
        end
      end else if (ovf_repair != '0) begin
        for (int i = NOVF - 1; i >= 0; i--) begin
          if (ovf_repair[i]) begin
            pick = error_event(UNIT_OUTQ, ERR_CAM_PARITY, ERR_ADDR_W'(OVF_ADDR + i));
            ovf_repair_sent = NOVF'(1) << i;
          end
        end
      end else if (hol != '0) begin
        for (int q = NOQ - 1; q >= 0; q--) begin
          if (hol[q]) begin
            pick = error_event(UNIT_OUTQ, ERR_HOL_TIMEOUT, ERR_ADDR_W'(q));
            hol_sent = NOQ'(1) << q;
          end
        end
      end else if (refused) begin
        pick = error_event(UNIT_OUTQ, ERR_ALLOC_REFUSED, refused_held);
        refused_sent = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cam_repair <= '0;
      cam_lost <= '0;
      ovf_repair <= '0;
      ovf_gone <= '0;
      hol <= '0;
      flush <= 1'b0;
      refused <= 1'b0;
      ev <= '0;
    end else begin
      cam_repair <= (cam_repair & ~cam_repair_sent) | cam_repair_new;
      cam_lost <= (cam_lost & ~cam_lost_sent) | cam_lost_new;
      ovf_repair <= (ovf_repair & ~ovf_repair_sent) | ovf_repair_new;
      ovf_gone <= (ovf_gone & ~ovf_gone_sent) | ovf_lost;
      hol <= (hol & ~hol_sent) | hol_new;
      flush <= (flush && !flush_sent) || flush_valid;
      refused <= (refused && !refused_sent) || refused_valid;
      ev <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (refused_valid) refused_held <= refused_addr;
  end

endmodule
