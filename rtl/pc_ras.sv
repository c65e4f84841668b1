// First-error capture, per-port error counts and port fencing.
module pc_ras
  import pc_pkg::*;
#(
    parameter int NERR = 42
) (
    input logic clk,
    input logic rst_n,
    pc_cfg_if.unit cfg,
    pc_err_if.ras err[NERR],
    pc_ras_if.ras ras
);

  // CHIP RESET
  // Every reset of the unit comes from this flop, so the unit leaves reset a cycle after rst_n
  // rises.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  localparam int PORT_UNITS = 5;  // lrx, ltx, fc, inq, outq
  localparam int PORT_SOURCES = NPORT * PORT_UNITS;
  localparam int INQ_UNIT = 3;
  localparam int OUTQ_UNIT = 4;
  localparam int DROP_BASE = PORT_SOURCES + 2;  // discard events of each output, if present
  localparam int IN_DROP_BASE = DROP_BASE + NPORT;  // then of each input, if present
  localparam int COUNT_W = 16;
  localparam int INC_W = 3;  // seven events of a port at most
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int RAS_COUNTS = 5;

  // RAS EVENT KINDS
  localparam int KIND_HOL_TIMEOUT = 0;
  localparam int KIND_CAM_REPAIR = 1;
  localparam int KIND_CAM_LOST = 2;
  localparam int KIND_FLUSH = 3;
  localparam int KIND_AUDIT = 4;

  function automatic logic is_kind(input err_e code, input int kind);
    case (kind)
      KIND_HOL_TIMEOUT: return code == ERR_HOL_TIMEOUT;
      KIND_CAM_REPAIR: return code == ERR_CAM_PARITY;
      KIND_CAM_LOST: return code == ERR_CAM_LOST;
      KIND_FLUSH: return code == ERR_FLUSH_DROP;
      KIND_AUDIT:
      return code inside {ERR_AUDIT_POP, ERR_AUDIT_PUSH, ERR_AUDIT_LOST, ERR_AUDIT_LINK, ERR_AUDIT_AGE};
      default: return 1'b0;
    endcase
  endfunction

  // INPUT STAGE
  err_event_t [NERR-1:0] event_q;

  for (genvar i = 0; i < NERR; i++) begin : g_source
    always_ff @(posedge clk) begin
      if (!rst_n_q) begin
        event_q[i] <= '0;
      end else begin
        event_q[i] <= err[i].ev;
      end
    end
  end

  // DISCARD EVENTS OF THE OUTPUTS AND INPUTS
  err_event_t [NPORT-1:0] drop_q;
  err_event_t [NPORT-1:0] in_drop_q;

  for (genvar p = 0; p < NPORT; p++) begin : g_drop
    if (DROP_BASE + p < NERR) begin : g_used
      assign drop_q[p] = event_q[DROP_BASE+p];
    end else begin : g_none
      assign drop_q[p] = '0;
    end
    if (IN_DROP_BASE + p < NERR) begin : g_in_used
      assign in_drop_q[p] = event_q[IN_DROP_BASE+p];
    end else begin : g_in_none
      assign in_drop_q[p] = '0;
    end
  end

  // FIRST EVENT BY SOURCE NUMBER
  // A discard event ranks just behind the other event of its own input or output queues.
  logic any_event;
  err_event_t first_event;
  port_t first_port;

  always_comb begin
    first_event = '0;
    first_port  = '0;
    for (int i = DROP_BASE - 1; i >= 0; i--) begin
      if (i < PORT_SOURCES && i % PORT_UNITS == OUTQ_UNIT && drop_q[i/PORT_UNITS].valid) begin
        first_event = drop_q[i/PORT_UNITS];
        first_port  = port_t'(i / PORT_UNITS);
      end
      if (i < PORT_SOURCES && i % PORT_UNITS == INQ_UNIT && in_drop_q[i/PORT_UNITS].valid) begin
        first_event = in_drop_q[i/PORT_UNITS];
        first_port  = port_t'(i / PORT_UNITS);
      end
      if (event_q[i].valid) begin
        first_event = event_q[i];
        first_port  = (i < PORT_SOURCES) ? port_t'(i / PORT_UNITS) : '0;
      end
    end
  end

  assign any_event = first_event.valid;

  // CAPTURE
  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      ras.cap_valid <= 1'b0;
      ras.cap_code <= ERR_NONE;
      ras.cap_unit <= UNIT_LRX;
      ras.cap_port <= '0;
      ras.cap_addr <= '0;
      ras.cap_syndrome <= '0;
    end else if (!ras.cap_valid || ras.cap_clear) begin
      ras.cap_valid <= any_event;
      ras.cap_code <= first_event.code;
      ras.cap_unit <= first_event.unit;
      ras.cap_port <= first_port;
      ras.cap_addr <= first_event.addr;
      ras.cap_syndrome <= first_event.syndrome;
    end
  end

  assign ras.err_pulse = any_event;

  // PER-PORT COUNTS AND FENCES
  for (genvar p = 0; p < NPORT; p++) begin : g_port
    logic [INC_W-1:0] increment;
    logic fence_set;
    logic [COUNT_W:0] sum;

    always_comb begin
      increment = '0;
      fence_set = 1'b0;
      for (int k = 0; k < PORT_UNITS; k++) begin
        if (event_q[p*PORT_UNITS+k].valid) begin
          increment = increment + INC_W'(1);
          if (event_q[p*PORT_UNITS+k].code == ERR_RETRAIN_FAIL) begin
            fence_set = 1'b1;
          end
        end
      end
      if (drop_q[p].valid) increment = increment + INC_W'(1);
      if (in_drop_q[p].valid) increment = increment + INC_W'(1);
    end

    assign sum = (ras.err_count_clear[p] ? '0 : {1'b0, ras.err_count[p]}) + (COUNT_W + 1)'(increment);

    always_ff @(posedge clk) begin
      if (!rst_n_q) begin
        ras.err_count[p] <= '0;
        ras.fence_req[p] <= 1'b0;
      end else begin
        ras.err_count[p] <= sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];

        // The request lasts one cycle. The register block ORs it into a software write, so a
        // longer request would also win over a write of 0 in a later cycle.
        ras.fence_req[p] <= fence_set;
      end
    end

    // RAS EVENT COUNTS
    for (genvar k = 0; k < RAS_COUNTS; k++) begin : g_kind
      logic [INC_W-1:0] kind_increment;
      logic [COUNT_W:0] kind_sum;

      always_comb begin
        kind_increment = '0;
        for (int u = 0; u < PORT_UNITS; u++) begin
          if (event_q[p*PORT_UNITS+u].valid && is_kind(event_q[p*PORT_UNITS+u].code, k)) begin
            kind_increment = kind_increment + INC_W'(1);
          end
        end
        if (drop_q[p].valid && is_kind(drop_q[p].code, k)) begin
          kind_increment = kind_increment + INC_W'(1);
        end
        if (in_drop_q[p].valid && is_kind(in_drop_q[p].code, k)) begin
          kind_increment = kind_increment + INC_W'(1);
        end
      end

      assign kind_sum = (ras.event_count_clear[p][k] ? '0 : {1'b0, ras.event_count[p][k]}) +
          (COUNT_W + 1)'(kind_increment);

      always_ff @(posedge clk) begin
        if (!rst_n_q) begin
          ras.event_count[p][k] <= '0;
        end else begin
          ras.event_count[p][k] <= kind_sum[COUNT_W] ? COUNT_MAX : kind_sum[COUNT_W-1:0];
        end
      end
    end
  end

endmodule
