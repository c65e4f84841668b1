// APB4 register block: configuration, port control, counters and interrupt.
module pc_csr
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic penable_i,  // a transfer is framed by psel_i and pready_o
    /* verilator lint_on UNUSEDSIGNAL */
    input logic pwrite_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [11:0] paddr_i,  // bits 1:0 are ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] pprot_i,  // protection is not checked
    /* verilator lint_on UNUSEDSIGNAL */
    output logic pready_o,
    output logic [31:0] prdata_o,
    output logic pslverr_o,
    output logic irq_o,
    pc_cfg_if.csr cfg,
    pc_ras_if.csr ras,
    pc_stat_if.csr stat[NPORT]
);

  // CHIP RESET
  // Every reset of the unit comes from this flop, so the unit leaves reset a cycle after rst_n
  // rises.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // ADDRESS MAP
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_VERSION = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_IN_XOFF = 12'h010;
  localparam logic [11:0] ADDR_IN_XON = 12'h014;
  localparam logic [11:0] ADDR_OUT_XOFF = 12'h018;
  localparam logic [11:0] ADDR_OUT_XON = 12'h01C;
  localparam logic [11:0] ADDR_CREDIT_WINDOW = 12'h020;
  localparam logic [11:0] ADDR_REFRESH = 12'h024;
  localparam logic [11:0] ADDR_ACK_TIMEOUT = 12'h028;
  localparam logic [11:0] ADDR_HOL_TIMEOUT = 12'h02C;
  localparam logic [11:0] ADDR_RETRAIN_LIMIT = 12'h030;
  localparam logic [11:0] ADDR_RESIDENCY = 12'h034;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h040;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] ADDR_LINK_STATUS = 12'h048;
  localparam logic [11:0] ADDR_ERR_CAP = 12'h050;
  localparam logic [11:0] ADDR_ERR_INFO = 12'h054;
  localparam logic [6:0] PORT_CTRL_PAGE = 7'h04;  // 0x080 to 0x09C

  localparam logic [31:0] ID_VALUE = 32'h5043_5357;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam int NCOUNT = 8;
  localparam int COUNT_INDEX_W = 3;
  localparam int ERRORS_INDEX = 8;
  localparam int ISO_STATUS_INDEX = 9;
  localparam logic [3:0] RAS_COUNT_PAGE = 4'h3;  // 0x300 + 0x20 p
  localparam int RAS_COUNTS = 5;
  localparam int RAS_COUNT_W = 3;
  localparam int ISO_IN_LSB = 0;
  localparam int ISO_OUT_LSB = 8;

  // IRQ BITS
  localparam int IRQ_ERR_CAPTURED = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_FENCE_LSB = 8;
  localparam int IRQ_LINK_DOWN_LSB = 16;
  localparam logic [31:0] IRQ_MASK = 32'h00FF_FF03;

  // APB INPUT REGISTER
  // Every APB input is registered before any decode, so each transfer takes one wait state.
  // A transfer starts in the cycle after its setup was seen here, or in the cycle after an
  // access whose setup fell in reset. pready then rises in the second access cycle.
  logic psel_q;
  logic pwrite_q;
  logic [11:2] paddr_q;
  logic [31:0] pwdata_q;
  logic [3:0] pstrb_q;
  logic pready_q;
  logic done_q;  // the transfer completed in the last cycle
  logic start;
  logic [11:0] addr;

  always_ff @(posedge clk) begin
    if (!rst_n_q) psel_q <= 1'b0;
    else psel_q <= psel_i;
  end

  always_ff @(posedge clk) begin
    pwrite_q <= pwrite_i;
    paddr_q  <= paddr_i[11:2];
    pwdata_q <= pwdata_i;
    pstrb_q  <= pstrb_i;
  end

  assign start = psel_q && !pready_q && !done_q;
  assign addr  = {paddr_q, 2'b00};

  // REGISTERS
  logic iso_en;
  cell_cnt_t in_xoff;
  cell_cnt_t in_xon;
  cell_cnt_t out_xoff;
  cell_cnt_t out_xon;
  logic [7:0] credit_window;
  logic [15:0] refresh_cycles;
  logic [15:0] ack_timeout;
  logic [15:0] hol_timeout;
  logic [3:0] retrain_limit;
  logic [RESIDENCY_W-1:0] residency;
  logic [31:0] irq_status;
  logic [31:0] irq_enable;
  logic [NPORT-1:0] port_rst;
  logic [NPORT-1:0] port_fence;
  logic [NPORT-1:0] link_up_q;
  logic cap_valid_q;
  logic cap_clear_q;

  logic [NPORT-1:0][NCOUNT-1:0][31:0] count;
  logic [NPORT-1:0][NSAQ-1:0] saq_in_use;
  logic [NPORT-1:0][NSAQ-1:0] saq_out_use;

  // DECODE
  logic counter_page;
  logic port_ctrl_page;
  port_t count_port;
  port_t ras_port;
  port_t ctrl_port;
  logic [3:0] count_index;
  logic ras_count_page;
  logic [RAS_COUNT_W-1:0] ras_count_index;
  logic mapped;
  logic read_only;
  logic [31:0] read_value;

  assign counter_page = (addr[11:10] == 2'b00) && (addr[9:8] == 2'b01 || addr[9:8] == 2'b10);
  assign port_ctrl_page = (addr[11:5] == PORT_CTRL_PAGE);
  // Each page has its own port field, so no page decode sits in front of the read selects.
  assign count_port = {addr[9], addr[7:6]};
  assign ras_port = addr[7:5];
  assign ctrl_port = addr[4:2];
  assign count_index = addr[5:2];
  assign ras_count_page = addr[11:8] == RAS_COUNT_PAGE && addr[4:2] < RAS_COUNT_W'(RAS_COUNTS);
  assign ras_count_index = addr[4:2];

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    read_value = '0;
    if (counter_page) begin
      if (count_index < 4'(NCOUNT)) begin
        read_value = count[count_port][count_index[COUNT_INDEX_W-1:0]];
      end else if (count_index == 4'(ERRORS_INDEX)) begin
        read_value = 32'(ras.err_count[count_port]);
      end else if (count_index == 4'(ISO_STATUS_INDEX)) begin
        read_value[ISO_IN_LSB+:NSAQ] = saq_in_use[count_port];
        read_value[ISO_OUT_LSB+:NSAQ] = saq_out_use[count_port];
        read_only = 1'b1;
      end else begin
        mapped = 1'b0;
      end
    end else if (ras_count_page) begin
      for (int k = 0; k < RAS_COUNTS; k++) begin
        if (ras_count_index == RAS_COUNT_W'(k)) read_value = 32'(ras.event_count[ras_port][k]);
      end
    end else if (port_ctrl_page) begin
      read_value[0] = port_rst[ctrl_port];
      read_value[1] = port_fence[ctrl_port];
    end else begin
      case (addr)
        ADDR_ID: begin
          read_value = ID_VALUE;
          read_only  = 1'b1;
        end
        ADDR_VERSION: begin
          read_value = VERSION_VALUE;
          read_only  = 1'b1;
        end
        ADDR_CTRL: read_value[0] = iso_en;
        ADDR_IN_XOFF: read_value = 32'(in_xoff);
        ADDR_IN_XON: read_value = 32'(in_xon);
        ADDR_OUT_XOFF: read_value = 32'(out_xoff);
        ADDR_OUT_XON: read_value = 32'(out_xon);
        ADDR_CREDIT_WINDOW: read_value = 32'(credit_window);
        ADDR_REFRESH: read_value = 32'(refresh_cycles);
        ADDR_ACK_TIMEOUT: read_value = 32'(ack_timeout);
        ADDR_HOL_TIMEOUT: read_value = 32'(hol_timeout);
        ADDR_RETRAIN_LIMIT: read_value = 32'(retrain_limit);
        ADDR_RESIDENCY: read_value = 32'(residency);
        ADDR_IRQ_STATUS: read_value = irq_status;
        ADDR_IRQ_ENABLE: read_value = irq_enable;
        ADDR_LINK_STATUS: begin
          read_value = 32'(link_up_q);
          read_only  = 1'b1;
        end
        ADDR_ERR_CAP: begin
          if (ras.cap_valid) begin
            read_value[0] = 1'b1;
            read_value[13:8] = ras.cap_code;
            read_value[19:16] = ras.cap_unit;
            read_value[26:24] = ras.cap_port;
          end
        end
        ADDR_ERR_INFO: begin
          if (ras.cap_valid) begin
            read_value[15:0]  = ras.cap_addr;
            read_value[23:16] = ras.cap_syndrome;
          end
          read_only = 1'b1;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  // RESPONSE, SAMPLED IN THE FIRST ACCESS CYCLE
  logic [31:0] read_data_q;
  logic error_q;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      read_data_q <= '0;
      error_q <= 1'b0;
      pready_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      if (start) read_data_q <= (mapped && !pwrite_q) ? read_value : '0;
      error_q  <= start && (!mapped || (pwrite_q && read_only));
      pready_q <= start;
      done_q   <= pready_q;
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = read_data_q;
  assign pslverr_o = error_q;

  // WRITES
  // A write is decoded in the first access cycle and applied in the second from the registered
  // decode, on the edge that completes the access. A decode is registered only out of reset.
  logic transfer_write;
  logic global_hit_q;
  logic [11:0] write_addr_q;
  logic [31:0] write_data_q;
  logic [3:0] write_strobe_q;
  logic [31:0] write_mask_q;
  logic global_write;
  logic [NPORT-1:0] port_ctrl_write;
  logic [NPORT-1:0] errors_write;

  assign transfer_write = start && pwrite_q && mapped && !read_only;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      global_hit_q <= 1'b0;
    end else begin
      global_hit_q <= transfer_write && !counter_page && !ras_count_page;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      write_addr_q   <= addr;
      write_data_q   <= pwdata_q;
      write_strobe_q <= pstrb_q;
    end
  end

  always_comb begin
    for (int b = 0; b < 4; b++) write_mask_q[b*8+:8] = {8{write_strobe_q[b]}};
  end

  assign global_write = global_hit_q && write_addr_q[11:5] != PORT_CTRL_PAGE;

  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      port_ctrl_write[p] = global_hit_q && write_addr_q[11:5] == PORT_CTRL_PAGE &&
          write_addr_q[4:2] == port_t'(p);
    end
  end

  // A write keeps the unstrobed bytes of the register it replaces.
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // COUNTER WRITES
  // The strobes are registered per counter and the data per port, and each copy loads under
  // its own decode, so synthesis cannot merge the copies into one flop with a large fan-out.
  logic [NPORT-1:0] port_hit;
  logic [NPORT-1:0][NCOUNT-1:0] counter_hit;
  logic [NPORT-1:0] errors_hit;
  logic [NPORT-1:0][NCOUNT-1:0][3:0] count_bytes_q;
  logic [NPORT-1:0] errors_hit_q;
  logic [NPORT-1:0][RAS_COUNTS-1:0] ras_count_hit;
  logic [NPORT-1:0][RAS_COUNTS-1:0] ras_count_hit_q;
  logic [NPORT-1:0][31:0] count_data_q;

  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      port_hit[p] = transfer_write && counter_page && count_port == port_t'(p);
      for (int i = 0; i < NCOUNT; i++) begin
        counter_hit[p][i] = port_hit[p] && count_index == 4'(i);
      end
      errors_hit[p] = port_hit[p] && count_index == 4'(ERRORS_INDEX) && pstrb_q != '0;
      for (int k = 0; k < RAS_COUNTS; k++) begin
        ras_count_hit[p][k] = transfer_write && ras_count_page && ras_port == port_t'(p) &&
            ras_count_index == RAS_COUNT_W'(k) && pstrb_q != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      count_bytes_q <= '0;
      errors_hit_q <= '0;
      ras_count_hit_q <= '0;
    end else begin
      for (int p = 0; p < NPORT; p++) begin
        for (int i = 0; i < NCOUNT; i++) begin
          count_bytes_q[p][i] <= counter_hit[p][i] ? pstrb_q : '0;
        end
      end
      errors_hit_q <= errors_hit;
      ras_count_hit_q <= ras_count_hit;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NPORT; p++) begin
      if (port_hit[p]) count_data_q[p] <= pwdata_q;
    end
  end

  assign errors_write = errors_hit_q;

  assign ras.cap_clear = global_write && write_addr_q == ADDR_ERR_CAP && write_strobe_q[0] &&
      write_data_q[0];
  assign ras.err_count_clear = errors_write;
  assign ras.event_count_clear = ras_count_hit_q;

  // CONFIGURATION
  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      iso_en <= 1'b1;
      in_xoff <= cell_cnt_t'(DEF_XOFF_CELLS);
      in_xon <= cell_cnt_t'(DEF_XON_CELLS);
      out_xoff <= cell_cnt_t'(DEF_OUT_XOFF_CELLS);
      out_xon <= cell_cnt_t'(DEF_OUT_XON_CELLS);
      credit_window <= 8'(DEF_CREDIT_WINDOW);
      refresh_cycles <= 16'(DEF_REFRESH_CYCLES);
      ack_timeout <= 16'(DEF_ACK_TIMEOUT);
      hol_timeout <= 16'(DEF_HOL_TIMEOUT);
      retrain_limit <= 4'(DEF_RETRAIN_LIMIT);
      residency <= RESIDENCY_W'(DEF_RESIDENCY);
      irq_enable <= '0;
    end else if (global_write) begin
      case (write_addr_q)
        ADDR_CTRL: iso_en <= write_strobe_q[0] ? write_data_q[0] : iso_en;
        ADDR_IN_XOFF: in_xoff <= cell_cnt_t'(merge(32'(in_xoff), write_data_q, write_mask_q));
        ADDR_IN_XON: in_xon <= cell_cnt_t'(merge(32'(in_xon), write_data_q, write_mask_q));
        ADDR_OUT_XOFF: out_xoff <= cell_cnt_t'(merge(32'(out_xoff), write_data_q, write_mask_q));
        ADDR_OUT_XON: out_xon <= cell_cnt_t'(merge(32'(out_xon), write_data_q, write_mask_q));
        ADDR_CREDIT_WINDOW:
        credit_window <= 8'(merge(32'(credit_window), write_data_q, write_mask_q));
        ADDR_REFRESH: refresh_cycles <= 16'(merge(32'(refresh_cycles), write_data_q, write_mask_q));
        ADDR_ACK_TIMEOUT: ack_timeout <= 16'(merge(32'(ack_timeout), write_data_q, write_mask_q));
        ADDR_HOL_TIMEOUT: hol_timeout <= 16'(merge(32'(hol_timeout), write_data_q, write_mask_q));
        ADDR_RETRAIN_LIMIT:
        retrain_limit <= 4'(merge(32'(retrain_limit), write_data_q, write_mask_q));
        ADDR_RESIDENCY:
        residency <= RESIDENCY_W'(merge(32'(residency), write_data_q, write_mask_q));
        ADDR_IRQ_ENABLE: irq_enable <= merge(irq_enable, write_data_q, write_mask_q) & IRQ_MASK;
        default: ;
      endcase
    end
  end

  // PORT CONTROL
  // The next reset state goes out beside the register, so that a unit can keep a copy of the
  // port reset in a flop of its own.
  logic [NPORT-1:0] port_rst_next;

  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      port_rst_next[p] = (port_ctrl_write[p] && write_strobe_q[0]) ? write_data_q[0]
          : port_rst[p];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      port_rst   <= '0;
      port_fence <= '0;
    end else begin
      port_rst <= port_rst_next;
      for (int p = 0; p < NPORT; p++) begin
        if (port_ctrl_write[p] && write_strobe_q[0]) begin
          port_fence[p] <= write_data_q[1] || ras.fence_req[p];
        end else begin
          port_fence[p] <= port_fence[p] || ras.fence_req[p];
        end
      end
    end
  end

  assign cfg.iso_en = iso_en;
  assign cfg.xoff_cells = in_xoff;
  assign cfg.xon_cells = in_xon;
  assign cfg.out_xoff_cells = out_xoff;
  assign cfg.out_xon_cells = out_xon;
  assign cfg.credit_window = credit_window;
  assign cfg.refresh_cycles = refresh_cycles;
  assign cfg.ack_timeout = ack_timeout;
  assign cfg.hol_timeout = hol_timeout;
  assign cfg.retrain_limit = retrain_limit;
  assign cfg.residency = residency;
  assign cfg.port_rst = port_rst;
  assign cfg.port_rst_next = port_rst_next;
  assign cfg.port_fence = port_fence;

  // INTERRUPT EVENTS

  logic [NPORT-1:0] link_up_now;
  logic [31:0] irq_event;
  logic [31:0] irq_clear;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_ERR_CAPTURED] = ras.cap_valid && (!cap_valid_q || cap_clear_q);
    irq_event[IRQ_ERROR] = ras.err_pulse;
    irq_event[IRQ_FENCE_LSB+:NPORT] = ras.fence_req;
    irq_event[IRQ_LINK_DOWN_LSB+:NPORT] = link_up_q & ~link_up_now;
  end

  assign irq_clear = (global_write && write_addr_q == ADDR_IRQ_STATUS) ?
      (write_data_q & write_mask_q) : '0;

  logic [31:0] irq_status_next;
  logic [31:0] irq_enable_next;

  assign irq_status_next = ((irq_status & ~irq_clear) | irq_event) & IRQ_MASK;
  assign irq_enable_next = (global_write && write_addr_q == ADDR_IRQ_ENABLE) ? merge(
      irq_enable, write_data_q, write_mask_q
  ) & IRQ_MASK : irq_enable;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      irq_status  <= '0;
      link_up_q   <= '0;
      cap_valid_q <= 1'b0;
      cap_clear_q <= 1'b0;
      irq_o       <= 1'b0;
    end else begin
      irq_status  <= irq_status_next;
      link_up_q   <= link_up_now;
      cap_valid_q <= ras.cap_valid;
      cap_clear_q <= ras.cap_clear;
      irq_o       <= |(irq_status_next & irq_enable_next);
    end
  end

  // PORT COUNTERS
  for (genvar p = 0; p < NPORT; p++) begin : g_port
    assign link_up_now[p] = stat[p].link_up;
    assign saq_in_use[p]  = stat[p].in_saq_valid;
    assign saq_out_use[p] = stat[p].out_saq_valid;

    pc_csr_port u_count (
        .clk        (clk),
        .rst_n      (rst_n_q),
        .rx_pkt     (stat[p].rx_pkt),
        .rx_len     (stat[p].rx_len),
        .rx_discard (stat[p].rx_discard),
        .tx_pkt     (stat[p].tx_pkt),
        .tx_len     (stat[p].tx_len),
        .tx_replay  (stat[p].tx_replay),
        .in_drop    (stat[p].in_drop),
        .out_drop   (stat[p].out_drop),
        .write_bytes(count_bytes_q[p]),
        .write_data (count_data_q[p]),
        .count      (count[p])
    );
  end

endmodule
