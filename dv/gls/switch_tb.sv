module switch_tb;
  import pc_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int BRING_UP_LIMIT = 4000;
  localparam int LATENCY_LIMIT = 24;
  localparam int IDLE_GAP = 64;
  localparam int WATCHDOG = 20_000;

  import "DPI-C" function void partner_init(input int seed);
  import "DPI-C" function void partner_reset(input bit on);
  import "DPI-C" function void partner_tx(input int port, input longint unsigned data, input bit ctrl,
                                          input bit valid, input bit retrain);
  import "DPI-C" function void partner_step();
  import "DPI-C" function void partner_rx(input int port, output longint unsigned data, output bit ctrl,
                                          output bit valid, output bit link_up);
  import "DPI-C" function int partner_links_up();
  import "DPI-C" function longint partner_send(input int src, input int dst, input int len);
  import "DPI-C" function void partner_uniform(input real load, input int packets);
  import "DPI-C" function int partner_drained();
  import "DPI-C" function longint partner_delivered();
  import "DPI-C" function longint partner_latency_count();
  import "DPI-C" function longint partner_latency_max();
  import "DPI-C" function void partner_id_register(output int address, output int value);
  import "DPI-C" function int partner_finish();
  import "DPI-C" function longint partner_passed();

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle;
  int seed;
  int packets;
  int passed;
  int failed;
  int unknown_cycles;
  bit reset_done;

  logic [NPORT-1:0][WORD_W-1:0] rx_data;
  logic [NPORT-1:0] rx_ctrl;
  logic [NPORT-1:0] rx_valid;
  logic [NPORT-1:0][WORD_W-1:0] tx_data;
  logic [NPORT-1:0] tx_ctrl;
  logic [NPORT-1:0] phy_link_up;
  logic [NPORT-1:0] phy_retrain;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  always #5 clk = ~clk;

  pc_switch dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_data_i    (rx_data),
      .rx_ctrl_i    (rx_ctrl),
      .rx_valid_i   (rx_valid),
      .tx_data_o    (tx_data),
      .tx_ctrl_o    (tx_ctrl),
      .phy_link_up_i(phy_link_up),
      .phy_retrain_o(phy_retrain),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (4'hF),
      .pprot_i      (3'b000),
      .pready_o     (pready),
      .prdata_o     (prdata),
      .pslverr_o    (pslverr),
      .irq_o        (irq)
  );

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // LINK PARTNERS
  // The partners see the outputs of the last edge and give the inputs of the next one.
  always @(posedge clk) begin
    if (rst_n === 1'b1) reset_done <= 1'b1;
  end

  always @(negedge clk) begin
    if (reset_done) check_known();
    for (int p = 0; p < NPORT; p++) begin
      partner_tx(p, tx_data[p], tx_ctrl[p], rst_n === 1'b1, phy_retrain[p] === 1'b1);
    end
    partner_step();
    for (int p = 0; p < NPORT; p++) begin
      longint unsigned data;
      bit ctrl;
      bit valid;
      bit up;
      partner_rx(p, data, ctrl, valid, up);
      rx_data[p] <= data;
      rx_ctrl[p] <= ctrl;
      rx_valid[p] <= valid;
      phy_link_up[p] <= up;
    end
    cycle <= cycle + 1;
  end

  // Every cycle carries a link word, so every output word must be known once reset is over.
  function automatic void check_known();
    bit known;
    known = !$isunknown({tx_data, tx_ctrl, phy_retrain, pready, pslverr, irq});
    if (!known) begin
      unknown_cycles++;
      if (unknown_cycles <= 10) begin
        for (int p = 0; p < NPORT; p++) begin
          if ($isunknown(tx_data[p])) $error("cycle %0d: tx_data_o[%0d] is unknown", cycle, p);
        end
        if ($isunknown({tx_ctrl, phy_retrain, pready, pslverr, irq})) begin
          $error("cycle %0d: control output unknown, tx_ctrl_o %b phy_retrain_o %b pready_o %b pslverr_o %b irq_o %b",
                 cycle, tx_ctrl, phy_retrain, pready, pslverr, irq);
        end
      end
    end
  endfunction

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // APB
  // Called at a falling edge, so the setup phase is the next cycle.
  task automatic apb_read(input logic [11:0] address, output logic [31:0] data, output bit error);
    int waited;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= address;
    @(negedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < 64);
    data = prdata;
    error = pslverr;
    check(pready === 1'b1, "APB read not completed within 64 cycles");
    check(!$isunknown(prdata), $sformatf("APB read data %h unknown", prdata));
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // BRING-UP
  // The ID register is read with its setup phase in the first cycle out of reset, which is the
  // second cycle after rst_n rises because every unit registers rst_n.
  task automatic bring_up();
    int released;
    int id_address;
    int id_value;
    logic [31:0] data;
    bit error;
    partner_reset(1'b1);
    rst_n <= 1'b0;
    run(RESET_CYCLES);
    @(negedge clk);
    rst_n <= 1'b1;
    released = cycle;
    partner_reset(1'b0);
    partner_id_register(id_address, id_value);
    @(negedge clk);
    apb_read(12'(id_address), data, error);
    check(!error && data == id_value, $sformatf("ID register %h in the first cycle after reset", data));
    while (partner_links_up() == 0 && cycle - released < BRING_UP_LIMIT) run(1);
    check(partner_links_up() != 0, $sformatf("links not up within %0d cycles of reset", BRING_UP_LIMIT));
    if (failed != 0) finish();
    $display("cycle %0d: every link up, %0d cycles after reset", cycle, cycle - released);
  endtask

  // IDLE LATENCY
  // One packet at a time for every pair of ports, with the length one, the largest, or drawn.
  task automatic idle_latency();
    int measured;
    int trials;
    trials = 0;
    measured = 0;
    run(600);
    for (int src = 0; src < NPORT; src++) begin
      for (int dst = 0; dst < NPORT; dst++) begin
        longint count_before;
        longint delivered_before;
        int len;
        int waited;
        if (dst == src) continue;
        len = trials % 3 == 0 ? 1 : trials % 3 == 1 ? 32 : 1 + $urandom_range(31);
        count_before = partner_latency_count();
        delivered_before = partner_delivered();
        void'(partner_send(src, dst, len));
        waited = 0;
        while (partner_delivered() == delivered_before && waited < 1000) begin
          run(1);
          waited++;
        end
        trials++;
        measured += partner_delivered() > delivered_before && partner_latency_count() > count_before;
        run(IDLE_GAP);
      end
    end
    check(measured == trials, $sformatf("%0d of %0d single packets delivered and measured", measured, trials));
    check(partner_latency_max() <= LATENCY_LIMIT, $sformatf(
          "idle latency, header in to header out, at most %0d cycles (worst %0d)",
          LATENCY_LIMIT,
          partner_latency_max()
          ));
    $display("cycle %0d: idle latency, %0d packets, worst %0d cycles", cycle, measured,
             partner_latency_max());
  endtask

  // UNIFORM TRAFFIC
  task automatic uniform();
    longint delivered;
    int quiet;
    partner_uniform(0.6, packets);
    delivered = partner_delivered();
    quiet = 0;
    while (partner_drained() == 0 && quiet < WATCHDOG) begin
      run(1);
      if (partner_delivered() != delivered) begin
        delivered = partner_delivered();
        quiet = 0;
      end else begin
        quiet++;
      end
    end
    check(partner_drained() != 0, $sformatf("uniform traffic stalled for %0d cycles", WATCHDOG));
    $display("cycle %0d: uniform traffic, %0d packets at load 0.6", cycle, packets);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("packets=%d", packets)) packets = 400;
    void'($urandom(seed));
    partner_init(seed);
    $display("switch_tb seed %0d", seed);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    rx_data = '0;
    rx_ctrl = '0;
    rx_valid = '0;
    phy_link_up = '0;

    bring_up();
    idle_latency();
    uniform();
    run(200);
    finish();
  end

  task automatic finish();
    failed += partner_finish();
    passed += int'(partner_passed());
    check(unknown_cycles == 0, $sformatf("outputs unknown in %0d cycles after reset", unknown_cycles));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "switch_tb failed");
    $finish;
  endtask

endmodule
