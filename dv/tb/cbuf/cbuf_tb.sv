// Unit testbench of pc_cbuf at the input and output sizes.
module cbuf_tb;
  import pc_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;

  logic clk;
  int   seed;
  int   in_passed;
  int   in_failed;
  logic in_done;
  int   out_passed;
  int   out_failed;
  logic out_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  cbuf_unit #(
      .CELLS(IN_CELLS),
      .NQ(NIQ),
      .UNIT(UNIT_INQ),
      .WRITE_GAP(1)
  ) u_in (
      .clk(clk),
      .seed(seed),
      .passed(in_passed),
      .failed(in_failed),
      .done(in_done)
  );

  cbuf_unit #(
      .CELLS(OUT_CELLS),
      .NQ(NOQ),
      .UNIT(UNIT_OUTQ),
      .WRITE_GAP(0)
  ) u_out (
      .clk(clk),
      .seed(seed + 1000),
      .passed(out_passed),
      .failed(out_failed),
      .done(out_done)
  );

  initial begin
    int cycles;
    int total_passed;
    int total_failed;
    cycles = 0;
    @(posedge clk);
    while (!(in_done === 1'b1 && out_done === 1'b1) && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    total_passed = in_passed + out_passed;
    total_failed = in_failed + out_failed;
    if (cycles >= WATCHDOG_CYCLES) begin
      $display("watchdog: no finish after %0d cycles", cycles);
      total_failed++;
    end
    if (total_passed == 0) total_failed++;
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "cbuf_tb failed");
    $finish;
  end

endmodule
