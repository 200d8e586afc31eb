// =============================================================================
// tb_lookup.sv : lookup pipeline unit testbench, both builds
// =============================================================================

module tb;

  localparam int unsigned WATCHDOG_CYCLES = 60000;
  localparam time CLOCK_PERIOD = 1667ps;

  logic clk;
  logic rst_n;
  int   lpm4_pass;
  int   lpm4_fail;
  logic lpm4_done;
  int   rpf2_pass;
  int   rpf2_fail;
  logic rpf2_done;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  end

  // ===========================================================================
  // Builds
  // ===========================================================================

  tb_lookup_harness #(
      .NUM_PORTS(4),
      .RPF      (1'b0),
      .SEED     (11)
  ) u_lpm4 (
      .clk       (clk),
      .rst_n     (rst_n),
      .pass_count(lpm4_pass),
      .fail_count(lpm4_fail),
      .done      (lpm4_done)
  );

  tb_lookup_harness #(
      .NUM_PORTS(2),
      .RPF      (1'b1),
      .SEED     (23),
      .LOOKUPS  (1500)
  ) u_rpf2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .pass_count(rpf2_pass),
      .fail_count(rpf2_fail),
      .done      (rpf2_done)
  );

  // ===========================================================================
  // Completion and watchdog
  // ===========================================================================

  // Checker assertion failures count as failed checks
  initial begin
    int unsigned cycles;
    int unsigned passed;
    int unsigned failed;
    cycles = 0;
    while (!(lpm4_done === 1'b1 && rpf2_done === 1'b1) && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    passed = lpm4_pass + rpf2_pass;
    failed = lpm4_fail + rpf2_fail + chn_lookup_chk_pkg::failures;
    if (cycles >= WATCHDOG_CYCLES) begin
      $error("watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("lookup unit test failed");
    end
    $finish;
  end

endmodule
