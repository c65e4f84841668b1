// Unit testbench of the register block and the RAS block, checked against a register model.
module csr_tb;
  import pc_pkg::*;

  localparam int NERR = NPORT * 5 + 2;
  localparam int PORT_SOURCES = NPORT * 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NCOUNT = 8;
  localparam int ERRORS_MAX = 65535;
  localparam int NRAS = 5;  // HOL_TIMEOUTS, CAM_REPAIRS, CAM_LOST, FLUSHES, AUDIT_FAILS

  // REGISTER OFFSETS
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_IN_XOFF = 12'h010;
  localparam logic [11:0] A_IN_XON = 12'h014;
  localparam logic [11:0] A_OUT_XOFF = 12'h018;
  localparam logic [11:0] A_OUT_XON = 12'h01C;
  localparam logic [11:0] A_CREDIT_WINDOW = 12'h020;
  localparam logic [11:0] A_REFRESH = 12'h024;
  localparam logic [11:0] A_ACK_TIMEOUT = 12'h028;
  localparam logic [11:0] A_HOL_TIMEOUT = 12'h02C;
  localparam logic [11:0] A_RETRAIN_LIMIT = 12'h030;
  localparam logic [11:0] A_RESIDENCY = 12'h034;
  localparam logic [11:0] A_IRQ_STATUS = 12'h040;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] A_LINK_STATUS = 12'h048;
  localparam logic [11:0] A_ERR_CAP = 12'h050;
  localparam logic [11:0] A_ERR_INFO = 12'h054;
  localparam logic [31:0] IRQ_BITS = 32'h00FF_FF03;

  function automatic logic [11:0] a_port_ctrl(int p);
    return 12'(12'h080 + 4 * p);
  endfunction

  function automatic logic [11:0] a_count(int p, int index);
    return 12'(12'h100 + 12'h40 * p + 4 * index);
  endfunction

  function automatic logic [11:0] a_ras(int p, int index);
    return 12'(12'h300 + 12'h20 * p + 4 * index);
  endfunction

  // RW registers with their writable bits and reset values
  localparam int NRW = 12;
  localparam logic [11:0] RW_ADDR[NRW] = '{
      A_CTRL,
      A_IN_XOFF,
      A_IN_XON,
      A_OUT_XOFF,
      A_OUT_XON,
      A_CREDIT_WINDOW,
      A_REFRESH,
      A_ACK_TIMEOUT,
      A_HOL_TIMEOUT,
      A_RETRAIN_LIMIT,
      A_RESIDENCY,
      A_IRQ_ENABLE
  };
  localparam logic [31:0] RW_MASK[NRW] = '{
      32'h1,
      32'h1FF,
      32'h1FF,
      32'h1FF,
      32'h1FF,
      32'hFF,
      32'hFFFF,
      32'hFFFF,
      32'hFFFF,
      32'hF,
      32'hFFFF,
      IRQ_BITS
  };
  localparam logic [31:0] RW_RESET[NRW] = '{1, 16, 8, 8, 4, 32, 256, 512, 65535, 4, 4100, 0};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   seed = 1;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;

  always #5 clk = ~clk;

  // DUT
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  err_event_t err_drive[NERR];
  logic [NPORT-1:0] link_drive = '0;
  logic [NPORT-1:0] rx_pkt_drive = '0;
  logic [NPORT-1:0] rx_discard_drive = '0;
  logic [NPORT-1:0] tx_pkt_drive = '0;
  logic [NPORT-1:0] tx_replay_drive = '0;
  logic [NPORT-1:0] in_drop_drive = '0;
  logic [NPORT-1:0] out_drop_drive = '0;
  logic [NPORT-1:0][NSAQ-1:0] in_saq_drive = '0;
  logic [NPORT-1:0][NSAQ-1:0] out_saq_drive = '0;
  plen_t rx_len_drive[NPORT];
  plen_t tx_len_drive[NPORT];

  pc_cfg_if cfg ();
  pc_ras_if ras ();
  pc_stat_if stat[NPORT] ();
  pc_err_if err[NERR] ();

  for (genvar i = 0; i < NERR; i++) begin : g_err
    assign err[i].ev = err_drive[i];
  end

  for (genvar p = 0; p < NPORT; p++) begin : g_stat
    assign stat[p].rx_pkt = rx_pkt_drive[p];
    assign stat[p].rx_len = rx_len_drive[p];
    assign stat[p].rx_discard = rx_discard_drive[p];
    assign stat[p].tx_pkt = tx_pkt_drive[p];
    assign stat[p].tx_len = tx_len_drive[p];
    assign stat[p].tx_replay = tx_replay_drive[p];
    assign stat[p].in_drop = in_drop_drive[p];
    assign stat[p].out_drop = out_drop_drive[p];
    assign stat[p].link_up = link_drive[p];
    assign stat[p].in_saq_valid = in_saq_drive[p];
    assign stat[p].out_saq_valid = out_saq_drive[p];
  end

  pc_ras #(
      .NERR(NERR)
  ) u_ras (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .err  (err),
      .ras  (ras)
  );

  pc_csr u_csr (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .paddr_i  (paddr),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pprot_i  (pprot),
      .pready_o (pready),
      .prdata_o (prdata),
      .pslverr_o(pslverr),
      .irq_o    (irq),
      .cfg      (cfg),
      .ras      (ras),
      .stat     (stat)
  );

  // CHECK HELPERS
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // MODEL STATE
  logic [31:0] m_rw[NRW];
  logic [31:0] m_irq_status;
  logic [NPORT-1:0] m_port_rst;
  logic [NPORT-1:0] m_port_fence;
  logic [31:0] m_count[NPORT][NCOUNT];
  int m_errors[NPORT];
  int m_ras[NPORT][NRAS];
  logic [NPORT-1:0] m_fence_req;
  logic m_cap_valid;
  err_event_t m_cap;
  port_t m_cap_port;
  err_event_t m_err_q[NERR];  // events as the RAS block registered them
  logic [NPORT-1:0] m_link_q;
  logic m_cap_valid_q;
  logic m_cap_clear_q;
  logic [7:0] m_stat_q[NPORT];  // events as the counters registered them
  plen_t m_rx_len_q[NPORT];
  plen_t m_tx_len_q[NPORT];
  logic [31:0] m_read_data;
  bit m_read_error;

  function automatic int rw_index(logic [11:0] addr);
    for (int i = 0; i < NRW; i++) if (RW_ADDR[i] == addr) return i;
    return -1;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[b*8+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // Decode of an address from the map: 0 unmapped, 1 read only, 2 writable.
  function automatic int m_kind(logic [11:0] addr);
    logic [11:0] a;
    a = {addr[11:2], 2'b00};
    if (a >= 12'h100 && a < 12'h300) begin
      if ((a & 12'h03F) == 12'h024) return 1;
      return ((a & 12'h03F) <= 12'h020) ? 2 : 0;
    end
    if (a >= 12'h300 && a < 12'h400) return ((a & 12'h01F) < 12'h014) ? 2 : 0;
    if (a >= 12'h080 && a < 12'h0A0) return 2;
    if (rw_index(a) >= 0) return 2;
    if (a == A_IRQ_STATUS || a == A_ERR_CAP) return 2;
    if (a == A_ID || a == A_VERSION || a == A_LINK_STATUS || a == A_ERR_INFO) return 1;
    return 0;
  endfunction

  function automatic logic [31:0] m_read(logic [11:0] addr);
    logic [11:0] a;
    int p;
    int index;
    a = {addr[11:2], 2'b00};
    if (m_kind(a) == 0) return '0;
    if (a >= 12'h300) return 32'(m_ras[(a-12'h300)/12'h20][(a&12'h01F)/4]);
    if (a >= 12'h100) begin
      p = (a - 12'h100) / 12'h40;
      index = (a & 12'h03F) / 4;
      if (index == 9) return {20'b0, out_saq_drive[p], 4'b0, in_saq_drive[p]};
      return (index < NCOUNT) ? m_count[p][index] : 32'(m_errors[p]);
    end
    if (a >= 12'h080) begin
      p = (a - 12'h080) / 4;
      return {30'b0, m_port_fence[p], m_port_rst[p]};
    end
    if (rw_index(a) >= 0) return m_rw[rw_index(a)];
    case (a)
      A_ID: return 32'h5043_5357;
      A_VERSION: return 32'h0001_0000;
      A_IRQ_STATUS: return m_irq_status;
      A_LINK_STATUS: return 32'(m_link_q);
      A_ERR_CAP:
      return m_cap_valid ? {5'b0, m_cap_port, 4'b0, 4'(m_cap.unit), 2'b0, 6'(m_cap.code), 7'b0, 1'b1}
          : '0;
      A_ERR_INFO: return m_cap_valid ? {8'b0, m_cap.syndrome, m_cap.addr} : '0;
      default: return '0;
    endcase
  endfunction

  // RAS count that an error code advances, -1 for none
  function automatic int ras_kind(err_e code);
    case (code)
      ERR_HOL_TIMEOUT: return 0;
      ERR_CAM_PARITY: return 1;
      ERR_CAM_LOST: return 2;
      ERR_FLUSH_DROP: return 3;
      ERR_AUDIT_POP, ERR_AUDIT_PUSH, ERR_AUDIT_LOST, ERR_AUDIT_LINK, ERR_AUDIT_AGE: return 4;
      default: return -1;
    endcase
  endfunction

  task automatic m_reset();
    for (int i = 0; i < NRW; i++) m_rw[i] = RW_RESET[i];
    m_irq_status = '0;
    m_port_rst = '0;
    m_port_fence = '0;
    m_fence_req = '0;
    m_cap_valid = 1'b0;
    m_cap = '0;
    m_cap_port = '0;
    m_link_q = '0;
    m_cap_valid_q = 1'b0;
    m_cap_clear_q = 1'b0;
    m_read_data = '0;
    m_read_error = 1'b0;
    for (int p = 0; p < NPORT; p++) begin
      m_errors[p] = 0;
      for (int k = 0; k < NRAS; k++) m_ras[p][k] = 0;
      m_stat_q[p] = '0;
      for (int i = 0; i < NCOUNT; i++) m_count[p][i] = '0;
    end
    for (int i = 0; i < NERR; i++) m_err_q[i] = '0;
  endtask

  // APB pins as the block saw them at the last two edges
  logic psel_d = 1'b0;
  logic penable_d = 1'b0;
  logic psel_dd = 1'b0;
  logic penable_dd = 1'b0;
  logic pwrite_d;
  logic [11:0] paddr_d;
  logic [31:0] pwdata_d;
  logic [3:0] pstrb_d;

  // One clock edge of the documented behaviour, from the inputs seen at that edge.
  task automatic m_step();
    bit setup;
    bit access;
    bit write;
    logic [11:0] a;
    logic [31:0] mask;
    logic [31:0] clear_bits;
    logic [31:0] events;
    logic [NPORT-1:0] fence_next;
    logic [NPORT-1:0] errors_clear;
    bit ras_clear[NPORT][NRAS];
    bit cap_clear;
    int first;
    int n;
    logic cap_valid_before;

    cap_valid_before = m_cap_valid;
    // The block registers the APB pins, so it sees every transfer one edge late and takes one
    // wait state: the setup is seen at the end of the first access cycle and the write lands
    // at the end of the second.
    setup = psel_d && !penable_d;
    access = psel_d && penable_d && psel_dd && !penable_dd;
    a = {paddr_d[11:2], 2'b00};
    mask = strobe_mask(pstrb_d);
    write = access && pwrite_d && m_kind(a) == 2;
    clear_bits = '0;
    cap_clear = 1'b0;
    errors_clear = '0;
    ras_clear = '{default: 0};

    // read response sampled in the setup cycle
    if (setup) begin
      m_read_error = m_kind(a) == 0 || (pwrite_d && m_kind(a) == 1);
      m_read_data  = (!pwrite_d && m_kind(a) != 0) ? m_read(a) : '0;
    end

    // interrupt events from the state before the edge
    events = '0;
    events[0] = m_cap_valid && (!m_cap_valid_q || m_cap_clear_q);
    for (int i = 0; i < NERR; i++) if (m_err_q[i].valid) events[1] = 1'b1;
    events[15:8] = m_fence_req;
    events[23:16] = m_link_q & ~link_drive;

    // writes
    fence_next = m_port_fence | m_fence_req;
    if (write) begin
      if (a >= 12'h300) begin
        if (pstrb_d != 0) ras_clear[(a-12'h300)/12'h20][(a&12'h01F)/4] = 1'b1;
      end else if (a >= 12'h100) begin
        int p;
        int index;
        p = (a - 12'h100) / 12'h40;
        index = (a & 12'h03F) / 4;
        if (index < NCOUNT) m_count[p][index] = (m_count[p][index] & ~mask) | (pwdata_d & mask);
        else if (pstrb_d != 0) errors_clear[p] = 1'b1;
      end else if (a >= 12'h080) begin
        int p;
        p = (a - 12'h080) / 4;
        if (pstrb_d[0]) begin
          m_port_rst[p] = pwdata_d[0];
          fence_next[p] = pwdata_d[1] || m_fence_req[p];
        end
      end else if (rw_index(a) >= 0) begin
        int i;
        i = rw_index(a);
        m_rw[i] = ((m_rw[i] & ~mask) | (pwdata_d & mask)) & RW_MASK[i];
      end else if (a == A_IRQ_STATUS) begin
        clear_bits = pwdata_d & mask;
      end else if (a == A_ERR_CAP) begin
        cap_clear = pstrb_d[0] && pwdata_d[0];
      end
    end
    m_irq_status = ((m_irq_status & ~clear_bits) | events) & IRQ_BITS;

    // counters count what they registered in the cycle before
    for (int p = 0; p < NPORT; p++) begin
      m_count[p][0] += 32'(m_stat_q[p][0]);
      m_count[p][1] += m_stat_q[p][0] ? 32'(m_rx_len_q[p]) * 8 : 0;
      m_count[p][2] += 32'(m_stat_q[p][2]);
      m_count[p][3] += m_stat_q[p][2] ? 32'(m_tx_len_q[p]) * 8 : 0;
      m_count[p][4] += 32'(m_stat_q[p][1]);
      m_count[p][5] += 32'(m_stat_q[p][4]);
      m_count[p][6] += 32'(m_stat_q[p][5]);
      m_count[p][7] += 32'(m_stat_q[p][3]);
      m_stat_q[p] = {
        2'b0,
        out_drop_drive[p],
        in_drop_drive[p],
        tx_replay_drive[p],
        tx_pkt_drive[p],
        rx_discard_drive[p],
        rx_pkt_drive[p]
      };
      m_rx_len_q[p] = rx_len_drive[p];
      m_tx_len_q[p] = tx_len_drive[p];
    end

    // RAS: capture, counts and fences from the registered events
    first = -1;
    for (int i = NERR - 1; i >= 0; i--) if (m_err_q[i].valid) first = i;
    if (!m_cap_valid || cap_clear) begin
      m_cap_valid = first >= 0;
      if (first >= 0) begin
        m_cap = m_err_q[first];
        m_cap_port = (first < PORT_SOURCES) ? port_t'(first / 5) : '0;
      end
    end
    for (int p = 0; p < NPORT; p++) begin
      bit fence_set;
      n = 0;
      fence_set = 1'b0;
      for (int k = 0; k < 5; k++) begin
        if (m_err_q[p*5+k].valid) begin
          n++;
          if (m_err_q[p*5+k].code == ERR_RETRAIN_FAIL) begin
            fence_set = 1'b1;
          end
        end
      end
      m_errors[p] = (errors_clear[p] ? 0 : m_errors[p]) + n;
      if (m_errors[p] > ERRORS_MAX) m_errors[p] = ERRORS_MAX;
      for (int r = 0; r < NRAS; r++) begin
        n = 0;
        for (int k = 0; k < 5; k++) begin
          if (m_err_q[p*5+k].valid && ras_kind(m_err_q[p*5+k].code) == r) n++;
        end
        m_ras[p][r] = (ras_clear[p][r] ? 0 : m_ras[p][r]) + n;
        if (m_ras[p][r] > ERRORS_MAX) m_ras[p][r] = ERRORS_MAX;
      end
      m_fence_req[p] = fence_set;
    end
    m_port_fence = fence_next;
    for (int i = 0; i < NERR; i++) m_err_q[i] = err_drive[i];

    m_cap_valid_q = cap_valid_before;
    m_cap_clear_q = cap_clear;
    m_link_q = link_drive;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
    if (!rst_n) begin
      m_reset();
    end else begin
      m_step();
    end
    psel_dd = rst_n && psel_d;
    penable_dd = penable_d;
    psel_d = rst_n && psel;
    penable_d = penable;
    pwrite_d = pwrite;
    paddr_d = paddr;
    pwdata_d = pwdata;
    pstrb_d = pstrb;
  end

  // Outputs that must match the model in every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      check(irq == |(m_irq_status & m_rw[NRW-1]), $sformatf(
            "irq_o %0b, status %h enable %h", irq, m_irq_status, m_rw[NRW-1]));
      check(cfg.port_rst == m_port_rst && cfg.port_fence == m_port_fence, $sformatf(
            "port control rst %h fence %h, expected %h %h",
            cfg.port_rst,
            cfg.port_fence,
            m_port_rst,
            m_port_fence
            ));
      check(
          cfg.iso_en == m_rw[0][0] && cfg.xoff_cells == m_rw[1][8:0] &&
                cfg.xon_cells == m_rw[2][8:0] && cfg.out_xoff_cells == m_rw[3][8:0] &&
                cfg.out_xon_cells == m_rw[4][8:0] && cfg.credit_window == m_rw[5][7:0] &&
                cfg.refresh_cycles == m_rw[6][15:0] && cfg.ack_timeout == m_rw[7][15:0] &&
                cfg.hol_timeout == m_rw[8][15:0] && cfg.retrain_limit == m_rw[9][3:0] &&
                cfg.residency == m_rw[10][15:0],
          "configuration outputs");
    end
  end

  // APB MASTER
  // One transfer: setup in one cycle, access in the next. The response is compared with the
  // model, which sampled it in the setup cycle.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'b0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready === 1'b0, "pready in the first access cycle");
    @(negedge clk);
    #1;
    rdata = prdata;
    error = pslverr;
    check(pready === 1'b1, "pready in the second access cycle");
    check(error === m_read_error, $sformatf(
          "%s 0x%03h pslverr %0b, expected %0b", write ? "write" : "read", addr, error, m_read_error
          ));
    if (!write) begin
      check(rdata === m_read_data, $sformatf(
            "read 0x%03h gave %h, expected %h", addr, rdata, m_read_data));
    end
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // From the start of apb() to the cycle whose events meet the write at its edge: the setup
  // cycle and the one wait state.
  task automatic to_write_cycle();
    repeat (2) @(negedge clk);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    apb(1'b1, addr, data, 4'hF, rdata, error);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] rdata);
    bit error;
    apb(1'b0, addr, '0, 4'h0, rdata, error);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic clear_events();
    for (int i = 0; i < NERR; i++) err_drive[i] = '0;
    rx_pkt_drive = '0;
    rx_discard_drive = '0;
    tx_pkt_drive = '0;
    tx_replay_drive = '0;
    in_drop_drive = '0;
    out_drop_drive = '0;
  endtask

  function automatic err_event_t random_event(int source);
    err_event_t ev;
    ev.valid = 1'b1;
    ev.code = err_e'(1 + $urandom_range(32));
    ev.unit = (source < PORT_SOURCES) ? unit_e'(source % 5) : unit_e'(5 + source - PORT_SOURCES);
    ev.addr = 16'($urandom);
    ev.syndrome = 8'($urandom);
    return ev;
  endfunction

  // Error codes other than the two that fence a port.
  function automatic err_event_t quiet_event(int source);
    err_event_t ev;
    ev = random_event(source);
    if (ev.code == ERR_PTR_DBE || ev.code == ERR_RETRAIN_FAIL) ev.code = ERR_FRAMING;
    return ev;
  endfunction

  // Random traffic and error events for one cycle, driven at the negedge.
  task automatic random_events(int stat_pct, int err_pct, int fence_pct, int link_pct);
    clear_events();
    for (int p = 0; p < NPORT; p++) begin
      rx_pkt_drive[p] = $urandom_range(99) < stat_pct;
      rx_discard_drive[p] = $urandom_range(99) < stat_pct;
      tx_pkt_drive[p] = $urandom_range(99) < stat_pct;
      tx_replay_drive[p] = $urandom_range(99) < stat_pct;
      in_drop_drive[p] = $urandom_range(99) < stat_pct;
      out_drop_drive[p] = $urandom_range(99) < stat_pct;
      rx_len_drive[p] = plen_t'(1 + $urandom_range(31));
      tx_len_drive[p] = plen_t'(1 + $urandom_range(31));
      if ($urandom_range(99) < link_pct) link_drive[p] = !link_drive[p];
    end
    for (int i = 0; i < NERR; i++) begin
      if ($urandom_range(999) < err_pct) begin
        err_drive[i] = ($urandom_range(99) < fence_pct) ? random_event(i) : quiet_event(i);
      end
    end
  endtask

  // TESTS
  logic [31:0] rdata;
  bit error;

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    clear_events();
    idle(cycles);
    rst_n = 1'b1;
    idle(1);
  endtask

  task automatic test_reset_values();
    // first access in the first cycle out of reset, then every register
    read_reg(A_ID, rdata);
    check(rdata == 32'h5043_5357, "ID value");
    read_reg(A_VERSION, rdata);
    check(rdata == 32'h0001_0000, "VERSION value");
    for (int i = 0; i < NRW; i++) begin
      read_reg(RW_ADDR[i], rdata);
      check(rdata == RW_RESET[i], $sformatf("reset value of 0x%03h is %h", RW_ADDR[i], rdata));
    end
    for (logic [11:0] a = 12'h040; a <= 12'h054; a += 4) read_reg(a, rdata);
    for (int p = 0; p < NPORT; p++) begin
      read_reg(a_port_ctrl(p), rdata);
      check(rdata == 0, "PORT_CTRL reset value");
      for (int i = 0; i <= NCOUNT; i++) begin
        read_reg(a_count(p, i), rdata);
        check(rdata == 0, "counter reset value");
      end
      for (int i = 0; i < NRAS; i++) begin
        read_reg(a_ras(p, i), rdata);
        check(rdata == 0, "RAS count reset value");
      end
    end
  endtask

  task automatic test_rw();
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < NRW; i++) begin
        logic [31:0] data;
        logic [ 3:0] strb;
        data = $urandom;
        strb = (round == 0) ? 4'hF : 4'($urandom);
        apb(1'b1, RW_ADDR[i], data, strb, rdata, error);
        read_reg(RW_ADDR[i], rdata);
      end
    end
    // explicit strobe case: only byte 1 of REFRESH changes
    write_reg(A_REFRESH, 32'h0000_1234);
    apb(1'b1, A_REFRESH, 32'hFFFF_ABCD, 4'b0010, rdata, error);
    read_reg(A_REFRESH, rdata);
    check(rdata == 32'h0000_AB34, $sformatf("REFRESH after strobed write %h", rdata));
    apb(1'b1, A_REFRESH, 32'hFFFF_FFFF, 4'b0000, rdata, error);
    read_reg(A_REFRESH, rdata);
    check(rdata == 32'h0000_AB34, "write without strobes changes nothing");
    for (int i = 0; i < NRW; i++) write_reg(RW_ADDR[i], RW_RESET[i]);
  endtask

  task automatic test_errors_on_bus();
    logic [11:0] unmapped[] = '{
        12'h00C,
        12'h038,
        12'h03C,
        12'h04C,
        12'h058,
        12'h07C,
        12'h0A0,
        12'h0FC,
        12'h128,
        12'h13C,
        12'h2E8,
        12'h2FC,
        12'h314,
        12'h33C,
        12'h3FC,
        12'h400,
        12'h800,
        12'hFFC
    };
    logic [11:0] read_only[] = '{A_ID, A_VERSION, A_LINK_STATUS, A_ERR_INFO, 12'h124, 12'h2E4};
    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], '0, 4'h0, rdata, error);
      check(error && rdata == 0, $sformatf("unmapped read 0x%03h", unmapped[i]));
      apb(1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, rdata, error);
      check(error, $sformatf("unmapped write 0x%03h", unmapped[i]));
    end
    foreach (read_only[i]) begin
      apb(1'b1, read_only[i], 32'h1234_5678, 4'hF, rdata, error);
      check(error, $sformatf("write to read-only 0x%03h", read_only[i]));
      read_reg(read_only[i], rdata);
    end
    read_reg(A_ID, rdata);
    check(rdata == 32'h5043_5357, "ID unchanged by a write");
    // byte addresses inside a word reach the word
    apb(1'b0, A_ID + 12'h3, '0, 4'h0, rdata, error);
    check(rdata == 32'h5043_5357 && !error, "paddr[1:0] ignored");
  endtask

  task automatic test_counters();
    // traffic on every port, then read back
    repeat (200) begin
      random_events(40, 0, 0, 0);
      @(negedge clk);
    end
    clear_events();
    idle(2);
    for (int p = 0; p < NPORT; p++) for (int i = 0; i < NCOUNT; i++) read_reg(a_count(p, i), rdata);

    // write in the cycle in which the counter counts: written value plus the increment
    for (int p = 0; p < NPORT; p++) begin
      fork
        apb(1'b1, a_count(p, 0), 32'h0000_0100, 4'hF, rdata, error);
        begin
          to_write_cycle();
          rx_pkt_drive[p] = 1'b1;
          rx_len_drive[p] = 6'd5;
          @(negedge clk);
          rx_pkt_drive[p] = 1'b0;
        end
      join
      read_reg(a_count(p, 0), rdata);
      check(rdata == 32'h0000_0101, $sformatf("RX_PKTS after write and count: %h", rdata));
    end

    // strobed write keeps the other bytes
    write_reg(a_count(3, 3), 32'h1122_3344);
    apb(1'b1, a_count(3, 3), 32'hAAAA_AAAA, 4'b1000, rdata, error);
    read_reg(a_count(3, 3), rdata);
    check(rdata == 32'hAA22_3344, "strobed counter write");

    // wrap at 2^32
    write_reg(a_count(5, 2), 32'hFFFF_FFFF);
    @(negedge clk);
    tx_pkt_drive[5] = 1'b1;
    tx_len_drive[5] = 6'd1;
    @(negedge clk);
    tx_pkt_drive[5] = 1'b0;
    idle(2);
    read_reg(a_count(5, 2), rdata);
    check(rdata == 0, "TX_PKTS wraps to zero");

    // carries through every nibble of packet and byte counters
    write_reg(a_count(2, 4), 32'h7FFF_FFFF);
    write_reg(a_count(6, 1), 32'hFFFF_FF00);
    write_reg(a_count(6, 3), 32'h00FF_FFF8);
    @(negedge clk);
    rx_discard_drive[2] = 1'b1;
    rx_pkt_drive[6] = 1'b1;
    rx_len_drive[6] = 6'd32;
    tx_pkt_drive[6] = 1'b1;
    tx_len_drive[6] = 6'd1;
    @(negedge clk);
    clear_events();
    idle(2);
    read_reg(a_count(2, 4), rdata);
    check(rdata == 32'h8000_0000, $sformatf("RX_DISCARDS carry: %h", rdata));
    read_reg(a_count(6, 1), rdata);
    check(rdata == 32'h0000_0000, $sformatf("RX_BYTES carry and wrap: %h", rdata));
    read_reg(a_count(6, 3), rdata);
    check(rdata == 32'h0100_0000, $sformatf("TX_BYTES carry: %h", rdata));

    // strobed write of the top byte in the cycle of a carry into it
    write_reg(a_count(1, 7), 32'h00FF_FFFF);
    fork
      apb(1'b1, a_count(1, 7), 32'h1200_0000, 4'b1000, rdata, error);
      begin
        to_write_cycle();
        tx_replay_drive[1] = 1'b1;
        @(negedge clk);
        tx_replay_drive[1] = 1'b0;
      end
    join
    read_reg(a_count(1, 7), rdata);
    check(rdata == 32'h1300_0000, $sformatf("TX_REPLAYS strobed write and carry: %h", rdata));

    // carry through a byte of ones written in the same cycle
    write_reg(a_count(4, 5), 32'h0000_00FF);
    fork
      apb(1'b1, a_count(4, 5), 32'h0000_FF00, 4'b0010, rdata, error);
      begin
        to_write_cycle();
        in_drop_drive[4] = 1'b1;
        @(negedge clk);
        in_drop_drive[4] = 1'b0;
      end
    join
    read_reg(a_count(4, 5), rdata);
    check(rdata == 32'h0001_0000, $sformatf("IN_DROPS carry through written ones: %h", rdata));
  endtask

  task automatic test_capture();
    // nothing held, then a single error
    apb(1'b1, A_ERR_CAP, 32'h1, 4'h1, rdata, error);
    idle(3);
    read_reg(A_ERR_CAP, rdata);
    @(negedge clk);
    err_drive[17] = '{
        valid: 1'b1,
        code: ERR_HDR_CRC,
        unit: UNIT_LRX,
        addr: 16'hBEEF,
        syndrome: 8'h5A
    };
    err_drive[23] = '{
        valid: 1'b1,
        code: ERR_CAM_PARITY,
        unit: UNIT_INQ,
        addr: 16'h1,
        syndrome: 8'h2
    };
    @(negedge clk);
    clear_events();
    idle(3);
    read_reg(A_ERR_CAP, rdata);
    check(rdata == {5'b0, 3'd3, 4'b0, 4'(UNIT_LRX), 3'b0, 5'(ERR_HDR_CRC), 8'h01}, $sformatf(
          "ERR_CAP of source 17 is %h", rdata));
    read_reg(A_ERR_INFO, rdata);
    check(rdata == 32'h005A_BEEF, $sformatf("ERR_INFO is %h", rdata));

    // later errors do not replace it
    @(negedge clk);
    err_drive[2] = quiet_event(2);
    @(negedge clk);
    clear_events();
    idle(3);
    read_reg(A_ERR_INFO, rdata);
    check(rdata == 32'h005A_BEEF, "capture held");

    // clear without a new error
    apb(1'b1, A_ERR_CAP, 32'h0, 4'hF, rdata, error);
    read_reg(A_ERR_CAP, rdata);
    check(rdata[0], "writing 0 keeps the capture");
    apb(1'b1, A_ERR_CAP, 32'h1, 4'hF, rdata, error);
    read_reg(A_ERR_CAP, rdata);
    check(rdata == 0, "capture cleared");

    // an error that meets the clear is captured
    @(negedge clk);
    err_drive[41] = '{
        valid: 1'b1,
        code: ERR_FRAMING,
        unit: UNIT_XBAR,
        addr: 16'h77,
        syndrome: 8'h1
    };
    @(negedge clk);
    clear_events();
    idle(3);
    apb(1'b1, A_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, rdata, error);
    read_reg(A_IRQ_STATUS, rdata);
    check(rdata == 0, "status clear before the clear meets an error");
    fork
      apb(1'b1, A_ERR_CAP, 32'h1, 4'h1, rdata, error);
      begin
        to_write_cycle();
        err_drive[40] = '{
            valid: 1'b1,
            code: ERR_ALLOC_REFUSED,
            unit: UNIT_ALLOC,
            addr: 16'h42,
            syndrome: 8'h9
        };
        @(negedge clk);
        clear_events();
      end
    join
    idle(2);
    read_reg(A_ERR_INFO, rdata);
    check(rdata == 32'h0009_0042, $sformatf("error meeting the clear captured, %h", rdata));
    read_reg(A_IRQ_STATUS, rdata);
    check(rdata[0], "ERR_CAPTURED set again by the error that met the clear");
    read_reg(A_ERR_CAP, rdata);
    check(rdata[26:24] == 0 && rdata[19:16] == 4'(UNIT_ALLOC), "allocator capture port 0");
    apb(1'b1, A_ERR_CAP, 32'h1, 4'h1, rdata, error);

    // error counts: saturation and clear against events
    for (int n = 0; n < ERRORS_MAX / 5 + 10; n++) begin
      @(negedge clk);
      for (int k = 0; k < 5; k++) err_drive[10+k] = quiet_event(10 + k);
    end
    @(negedge clk);
    clear_events();
    idle(3);
    read_reg(a_count(2, 8), rdata);
    check(rdata == ERRORS_MAX, $sformatf("ERRORS saturates, %0d", rdata));
    fork
      apb(1'b1, a_count(2, 8), 32'h0, 4'h1, rdata, error);
      begin
        to_write_cycle();
        err_drive[11] = quiet_event(11);
        err_drive[13] = quiet_event(13);
        @(negedge clk);
        clear_events();
      end
    join
    read_reg(a_count(2, 8), rdata);
    check(rdata == 2, $sformatf("ERRORS clear meeting two events gives 2, %0d", rdata));
    apb(1'b1, a_count(2, 8), 32'h0, 4'h0, rdata, error);
    read_reg(a_count(2, 8), rdata);
    check(rdata == 2, "ERRORS write without strobes keeps the count");
    apb(1'b1, A_ERR_CAP, 32'h1, 4'h1, rdata, error);
  endtask

  task automatic test_interrupts();
    write_reg(A_IRQ_STATUS, 32'hFFFF_FFFF);
    write_reg(A_IRQ_ENABLE, 32'h0);
    @(negedge clk);
    err_drive[6] = quiet_event(6);
    @(negedge clk);
    clear_events();
    idle(4);
    read_reg(A_IRQ_STATUS, rdata);
    check(rdata == 32'h3, $sformatf("ERROR and ERR_CAPTURED set, %h", rdata));
    check(!irq, "irq low while disabled");
    write_reg(A_IRQ_ENABLE, 32'h2);
    @(negedge clk);
    check(irq, "irq follows the enable");
    write_reg(A_IRQ_STATUS, 32'h2);
    @(negedge clk);
    check(!irq, "irq drops after W1C");

    // link down per port
    write_reg(A_IRQ_ENABLE, IRQ_BITS);
    link_drive = 8'hFF;
    idle(2);
    read_reg(A_LINK_STATUS, rdata);
    check(rdata == 32'hFF, "LINK_STATUS all up");
    link_drive[4] = 1'b0;
    idle(2);
    read_reg(A_IRQ_STATUS, rdata);
    check(rdata[23:16] == 8'h10, $sformatf("LINK_DOWN of port 4, %h", rdata));
    check(irq, "irq on link down");

    // W1C meeting a new event of the same bit: the event wins
    fork
      apb(1'b1, A_IRQ_STATUS, 32'h0010_0000, 4'hF, rdata, error);
      begin
        to_write_cycle();
        link_drive[4] = 1'b1;
        @(negedge clk);
        link_drive[4] = 1'b0;  // falls, seen at the access edge
      end
    join
    read_reg(A_IRQ_STATUS, rdata);
    check(rdata[20], "LINK_DOWN event wins over W1C");
    write_reg(A_IRQ_STATUS, 32'hFFFF_FFFF);
    read_reg(A_IRQ_STATUS, rdata);
    check(rdata == 0, $sformatf("status clear %h", rdata));

    // a pointer error flushes its buffer and sets no fence
    @(negedge clk);
    err_drive[3*5+3] = '{
        valid: 1'b1,
        code: ERR_PTR_DBE,
        unit: UNIT_INQ,
        addr: 16'h3,
        syndrome: 8'h7
    };
    @(negedge clk);
    clear_events();
    idle(4);
    read_reg(a_port_ctrl(3), rdata);
    check(rdata == 32'h0, $sformatf("port 3 not fenced by PTR_DBE, %h", rdata));
    check(!cfg.port_fence[3], "cfg.port_fence of port 3 after PTR_DBE");
    write_reg(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // fence from RAS: PORT_CTRL.FENCE, FENCE interrupt, held until written 0
    @(negedge clk);
    err_drive[6*5+1] = '{
        valid: 1'b1,
        code: ERR_RETRAIN_FAIL,
        unit: UNIT_LTX,
        addr: 16'h0,
        syndrome: 8'h0
    };
    @(negedge clk);
    clear_events();
    idle(4);
    read_reg(a_port_ctrl(6), rdata);
    check(rdata == 32'h2, $sformatf("port 6 fenced by RAS, %h", rdata));
    check(cfg.port_fence == 8'h40, "cfg.port_fence of port 6");
    read_reg(A_IRQ_STATUS, rdata);
    check(rdata[14], "FENCE interrupt of port 6");
    idle(20);
    check(cfg.port_fence[6], "fence held");
    write_reg(a_port_ctrl(6), 32'h0);
    read_reg(a_port_ctrl(6), rdata);
    check(rdata == 0, "fence cleared by software");

    // fence raised in the cycle of a write of 0 stays
    @(negedge clk);
    err_drive[1*5+1] = '{
        valid: 1'b1,
        code: ERR_RETRAIN_FAIL,
        unit: UNIT_LTX,
        addr: 0,
        syndrome: 0
    };
    fork
      apb(1'b1, a_port_ctrl(1), 32'h0, 4'h1, rdata, error);
      begin
        to_write_cycle();
        clear_events();
      end
    join
    idle(4);
    read_reg(a_port_ctrl(1), rdata);
    check(rdata[1], "fence from RETRAIN_FAIL");
    write_reg(a_port_ctrl(1), 32'h0);
    write_reg(A_IRQ_STATUS, 32'hFFFF_FFFF);
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  function automatic err_event_t make_event(err_e code, unit_e unit, int addr, int syndrome);
    err_event_t ev;
    ev.valid = 1'b1;
    ev.code = code;
    ev.unit = unit;
    ev.addr = 16'(addr);
    ev.syndrome = 8'(syndrome);
    return ev;
  endfunction

  // Every new RAS code is captured with its source and raises the interrupt.
  task automatic test_ras_capture();
    err_e codes[] = '{
        ERR_HOL_TIMEOUT,
        ERR_CAM_PARITY,
        ERR_CAM_LOST,
        ERR_AUDIT_POP,
        ERR_AUDIT_PUSH,
        ERR_AUDIT_LOST,
        ERR_FREE_LINK,
        ERR_FLUSH_DROP
    };
    write_reg(A_IRQ_ENABLE, 32'h1);
    foreach (codes[i]) begin
      int p;
      int k;
      p = $urandom_range(NPORT - 1);
      k = 3 + i % 2;  // input queues, then output queues
      apb(1'b1, A_ERR_CAP, 32'h1, 4'h1, rdata, error);
      write_reg(A_IRQ_STATUS, 32'hFFFF_FFFF);
      check(!irq, "irq low before the event");
      @(negedge clk);
      err_drive[p*5+k] = make_event(codes[i], unit_e'(k), 4 + i, 16 * i + 1);
      @(negedge clk);
      clear_events();
      idle(3);
      check(irq, $sformatf("%s raises the interrupt", codes[i].name()));
      read_reg(A_ERR_CAP, rdata);
      check(rdata == {5'b0, 3'(p), 4'b0, 4'(k), 3'b0, 5'(codes[i]), 8'h01}, $sformatf(
            "%s captured as %h", codes[i].name(), rdata));
      read_reg(A_ERR_INFO, rdata);
      check(rdata == {8'b0, 8'(16 * i + 1), 16'(4 + i)}, $sformatf(
            "%s ERR_INFO %h", codes[i].name(), rdata));
      read_reg(A_IRQ_STATUS, rdata);
      check(rdata[1:0] == 2'b11, $sformatf("%s status %h", codes[i].name(), rdata));
    end
    apb(1'b1, A_ERR_CAP, 32'h1, 4'h1, rdata, error);
    write_reg(A_IRQ_STATUS, 32'hFFFF_FFFF);
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  // Per-port RAS counts: one kind at a time, both queue units, then clear and saturation.
  task automatic test_ras_counts();
    err_e kind_code[NRAS] = '{
        ERR_HOL_TIMEOUT, ERR_CAM_PARITY, ERR_CAM_LOST, ERR_FLUSH_DROP, ERR_AUDIT_POP
    };
    err_e audit_codes[5] = '{
        ERR_AUDIT_POP, ERR_AUDIT_PUSH, ERR_AUDIT_LOST, ERR_AUDIT_LINK, ERR_AUDIT_AGE
    };
    int expected;

    for (int p = 0; p < NPORT; p++) begin
      for (int r = 0; r < NRAS; r++) begin
        read_reg(a_ras(p, r), rdata);
        expected = int'(rdata);
        repeat (5 + $urandom_range(10)) begin
          @(negedge clk);
          clear_events();
          for (int k = 3; k <= 4; k++) begin
            if ($urandom_range(1)) begin
              err_e code;
              code = (r == 4) ? audit_codes[$urandom_range(4)] : kind_code[r];
              err_drive[p*5+k] = make_event(code, unit_e'(k), $urandom, $urandom);
              expected++;
            end
          end
          // an unrelated event of the same port counts in ERRORS only
          if ($urandom_range(3) == 0) err_drive[p*5+1] = make_event(ERR_NAK_RX, UNIT_LTX, 0, 0);
        end
        @(negedge clk);
        clear_events();
        idle(3);
        for (int q = 0; q < NRAS; q++) begin
          read_reg(a_ras(p, q), rdata);
          if (q == r) begin
            check(rdata == 32'(expected), $sformatf(
                  "port %0d RAS count %0d is %0d, expected %0d", p, q, rdata, expected));
          end
        end
        apb(1'b1, a_ras(p, r), 32'h0, 4'h2, rdata, error);
        check(!error, "RAS count write accepted");
        read_reg(a_ras(p, r), rdata);
        check(rdata == 0, $sformatf("port %0d RAS count %0d cleared, %0d", p, r, rdata));
      end
    end

    // a clear that meets two events leaves 2, a write without strobes keeps the count
    fork
      apb(1'b1, a_ras(4, 2), 32'h0, 4'h1, rdata, error);
      begin
        to_write_cycle();
        err_drive[4*5+3] = make_event(ERR_CAM_LOST, UNIT_INQ, 1, 0);
        err_drive[4*5+4] = make_event(ERR_CAM_LOST, UNIT_OUTQ, 2, 0);
        @(negedge clk);
        clear_events();
      end
    join
    read_reg(a_ras(4, 2), rdata);
    check(rdata == 2, $sformatf("CAM_LOST clear meeting two events gives 2, %0d", rdata));
    apb(1'b1, a_ras(4, 2), 32'h0, 4'h0, rdata, error);
    read_reg(a_ras(4, 2), rdata);
    check(rdata == 2, "CAM_LOST write without strobes keeps the count");

    // saturation at 0xFFFF with five events a cycle
    for (int n = 0; n < ERRORS_MAX / 5 + 10; n++) begin
      @(negedge clk);
      for (int k = 0; k < 5; k++) begin
        err_drive[7*5+k] = make_event(ERR_HOL_TIMEOUT, unit_e'(k), k, 0);
      end
    end
    @(negedge clk);
    clear_events();
    idle(3);
    read_reg(a_ras(7, 0), rdata);
    check(rdata == ERRORS_MAX, $sformatf("HOL_TIMEOUTS saturates, %0d", rdata));
    write_reg(a_ras(7, 0), 32'h0);
    read_reg(a_ras(7, 0), rdata);
    check(rdata == 0, "HOL_TIMEOUTS cleared after saturation");
    write_reg(a_count(7, 8), 32'h0);
    apb(1'b1, A_ERR_CAP, 32'h1, 4'h1, rdata, error);
    write_reg(A_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  // A timeout of 0 is stored and reaches the units, since it turns the timeout off.
  task automatic test_hol_timeout();
    write_reg(A_HOL_TIMEOUT, 32'h0);
    read_reg(A_HOL_TIMEOUT, rdata);
    check(rdata == 0 && cfg.hol_timeout == 0, "HOL_TIMEOUT of 0 stored");
    write_reg(A_HOL_TIMEOUT, 32'h0001_0001);
    read_reg(A_HOL_TIMEOUT, rdata);
    check(rdata == 1 && cfg.hol_timeout == 1, "HOL_TIMEOUT keeps 16 bits");
    write_reg(A_HOL_TIMEOUT, 32'(DEF_HOL_TIMEOUT));
  endtask

  // FENCE SWEEP
  // A software write that clears the fence of a port, or its FENCE interrupt bit, is swept edge
  // by edge across a fence from the RAS block. A write that takes effect at the edge that sets
  // the fence loses to it, and a write at any later edge clears the bit.
  // Fence, interrupt, capture and error count of the port back to idle after a trial
  task automatic fence_idle(input int port);
    write_reg(a_port_ctrl(port), 32'h0);
    write_reg(A_IRQ_STATUS, 32'hFFFF_FFFF);
    apb(1'b1, A_ERR_CAP, 32'h1, 4'h1, rdata, error);
    write_reg(a_count(port, 8), 32'h0);
  endtask

  task automatic fence_trial(input bit irq_write, input int delay, output int offset);
    int port;
    int fence_edge;
    int ctrl_edge;
    int write_edge;
    bit fenced;
    bit expected;
    string name;
    logic [11:0] addr;
    logic [31:0] data;

    port = $urandom_range(NPORT - 1);
    name = irq_write ? "IRQ_STATUS.FENCE" : "PORT_CTRL.FENCE";
    addr = irq_write ? A_IRQ_STATUS : a_port_ctrl(port);
    data = irq_write ? 32'h100 << port : 32'h0;
    write_reg(A_IRQ_ENABLE, 32'h100 << port);
    fence_edge = -1;
    ctrl_edge  = -1;
    write_edge = -1;

    // The setup cycle of the write starts at the fifth falling edge, and the error event at
    // falling edge 1 + delay.
    fork
      begin
        idle(4);
        apb(1'b1, addr, data, 4'hF, rdata, error);
      end
      begin
        idle(1 + delay);
        err_drive[port*5+1] = make_event(ERR_RETRAIN_FAIL, UNIT_LTX, 0, 0);
        @(negedge clk);
        clear_events();
      end
      begin
        repeat (delay + 12) begin
          @(negedge clk);
          if (psel && penable && pready) write_edge = cycle + 1;
          if (irq && fence_edge < 0) fence_edge = cycle;
          if (cfg.port_fence[port] && ctrl_edge < 0) ctrl_edge = cycle;
        end
      end
    join
    offset = write_edge - fence_edge;

    // outcome
    check(fence_edge >= 0 && write_edge >= 0, $sformatf(
          "fence sweep port %0d delay %0d: fence edge %0d, write edge %0d",
          port,
          delay,
          fence_edge,
          write_edge
          ));
    check(ctrl_edge == fence_edge, $sformatf(
          "PORT_CTRL.FENCE of port %0d set at edge %0d, IRQ_STATUS.FENCE at %0d",
          port,
          ctrl_edge,
          fence_edge
          ));
    expected = offset <= 0;
    if (irq_write) begin
      read_reg(A_IRQ_STATUS, rdata);
      fenced = rdata[8+port];
    end else begin
      read_reg(a_port_ctrl(port), rdata);
      fenced = rdata[1];
    end
    check(fenced == expected, $sformatf(
          "%s write %0d edges after the fence of port %0d leaves %0b, expected %0b",
          name,
          offset,
          port,
          fenced,
          expected
          ));

    fence_idle(port);
  endtask

  // A read of PORT_CTRL swept across the same fence returns the bit as it stood before the
  // edge that ends its first access cycle.
  task automatic fence_read_trial(input int delay, output int offset);
    int port;
    int fence_edge;
    int read_edge;
    logic [31:0] value;

    port = $urandom_range(NPORT - 1);
    write_reg(A_IRQ_ENABLE, 32'h100 << port);
    fence_edge = -1;
    read_edge  = -1;
    fork
      begin
        idle(4);
        apb(1'b0, a_port_ctrl(port), 32'h0, 4'h0, value, error);
      end
      begin
        idle(1 + delay);
        err_drive[port*5+1] = make_event(ERR_RETRAIN_FAIL, UNIT_LTX, 0, 0);
        @(negedge clk);
        clear_events();
      end
      begin
        repeat (delay + 12) begin
          @(negedge clk);
          if (psel && penable && !pready) read_edge = cycle + 1;
          if (irq && fence_edge < 0) fence_edge = cycle;
        end
      end
    join
    offset = read_edge - fence_edge;
    check(fence_edge >= 0 && read_edge >= 0, $sformatf(
          "fence read sweep port %0d delay %0d: fence edge %0d, read edge %0d",
          port,
          delay,
          fence_edge,
          read_edge
          ));
    check(value[1] == (offset >= 1), $sformatf(
          "PORT_CTRL.FENCE read ending %0d edges after the fence of port %0d gave %0b",
          offset,
          port,
          value[1]
          ));
    fence_idle(port);
  endtask

  task automatic test_fence_sweep();
    bit [2:0][4:0] covered;
    int offset;

    covered = '0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int delay = 0; delay < 10; delay++) begin
        if (kind == 2) fence_read_trial(delay, offset);
        else fence_trial(kind[0], delay, offset);
        if (offset >= -2 && offset <= 2) covered[kind][offset+2] = 1'b1;
      end
    end
    check(covered == '1, $sformatf("fence sweep covers edges -2 to 2, %b", covered));
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_port_reset();
    write_reg(a_count(2, 0), 32'h55);
    write_reg(a_port_ctrl(2), 32'h1);
    check(cfg.port_rst == 8'h04, "port 2 in soft reset");
    idle(5);
    write_reg(a_port_ctrl(2), 32'h0);
    // access in the first cycle after the soft reset ends
    read_reg(a_port_ctrl(2), rdata);
    check(rdata == 0 && cfg.port_rst == 0, "soft reset released");
    read_reg(a_count(2, 0), rdata);
    check(rdata == 32'h55, "soft reset keeps the counters");
  endtask

  task automatic test_iso_status();
    for (int round = 0; round < 8; round++) begin
      for (int p = 0; p < NPORT; p++) begin
        in_saq_drive[p]  = NSAQ'($urandom());
        out_saq_drive[p] = NSAQ'($urandom());
      end
      for (int p = 0; p < NPORT; p++) begin
        logic [11:0] a;
        a = 12'h124 + 12'(p * 'h40);
        read_reg(a, rdata);
        check(rdata == {20'b0, out_saq_drive[p], 4'b0, in_saq_drive[p]}, $sformatf(
              "ISO_STATUS port %0d reads %h", p, rdata));
      end
    end
  endtask

  task automatic test_random(int transfers);
    logic [11:0] addr;
    for (int n = 0; n < transfers; n++) begin
      fork
        begin
          case ($urandom_range(
              9
          ))
            0: addr = 12'($urandom) & 12'hFFC;
            1: addr = a_count($urandom_range(NPORT - 1), $urandom_range(NCOUNT + 1));
            2: addr = a_ras($urandom_range(NPORT - 1), $urandom_range(NRAS));
            3: addr = a_port_ctrl($urandom_range(NPORT - 1));
            4: addr = 12'h040 + 12'(4 * $urandom_range(5));
            default: addr = RW_ADDR[$urandom_range(NRW-1)];
          endcase
          // keep soft resets and fences mostly clear
          if ((addr & 12'hFE0) == 12'h080) begin
            apb(1'b1, addr, 32'($urandom_range(3)) & (($urandom_range(3) == 0) ? 32'h3 : 32'h0),
                4'($urandom), rdata, error);
          end else begin
            apb($urandom_range(1), addr, (addr == A_ERR_CAP) ? 32'($urandom_range(1)) : $urandom,
                4'($urandom), rdata, error);
          end
        end
        begin
          @(negedge clk);
          random_events(30, 20, 10, 3);
          @(negedge clk);
          random_events(30, 20, 10, 3);
        end
      join
      if ($urandom_range(3) == 0) begin
        random_events(30, 20, 10, 3);
        @(negedge clk);
      end
      clear_events();
    end
  endtask

  // The three words after the five RAS counts of every port hold no counter. Each read must be
  // refused and return zero while the counts beside it are not zero.
  task automatic test_ras_count_gap();
    logic [31:0] rdata;
    bit error;
    int nonzero;
    nonzero = 0;
    for (int n = 0; n < 40; n++) begin
      @(negedge clk);
      random_events(0, 100, 0, 0);
    end
    @(negedge clk);
    clear_events();
    idle(4);
    for (int p = 0; p < NPORT; p++) begin
      for (int k = 0; k < NRAS; k++) begin
        read_reg(a_ras(p, k), rdata);
        if (rdata != 0) nonzero++;
      end
      for (int k = NRAS; k < 8; k++) begin
        apb(1'b0, a_ras(p, k), '0, 4'h0, rdata, error);
        check(error && rdata == 0, $sformatf(
              "read of RAS offset 0x%02h of port %0d gave %h", 4 * k, p, rdata));
      end
    end
    check(nonzero > 0, "no RAS count was raised before the reads past the last count");
  endtask

  initial begin
    string only;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("csr_tb seed %0d", seed);
    clear_events();
    for (int p = 0; p < NPORT; p++) begin
      rx_len_drive[p] = 6'd1;
      tx_len_drive[p] = 6'd1;
    end

    reset_dut(4);

    // One directed test alone
    if ($value$plusargs("test=%s", only)) begin
      case (only)
        "fence_sweep": test_fence_sweep();
        default: check(1'b0, {"unknown test ", only});
      endcase
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "csr_tb failed");
      $finish;
    end

    test_reset_values();
    test_rw();
    test_errors_on_bus();
    test_counters();
    test_capture();
    test_interrupts();
    test_fence_sweep();
    test_port_reset();
    test_iso_status();
    test_ras_capture();
    test_ras_counts();
    test_hol_timeout();
    test_random(3000);

    // Reset in mid-traffic, then an access in the first cycle out of reset. The register block
    // sees rst_n a cycle late, so the transfer in progress is held for that cycle.
    fork
      test_random(200);
      begin
        idle(300);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    clear_events();
    link_drive = '0;
    idle(2);
    rst_n = 1'b1;
    idle(1);
    test_reset_values();
    test_random(1000);
    test_ras_count_gap();

    idle(5);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "csr_tb failed");
    $finish;
  end

endmodule
