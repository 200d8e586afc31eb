// =============================================================================
// tb_fe.sv : front end unit testbench for both builds
// =============================================================================

`timescale 1ns / 1ps

module tb;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  logic clk;
  logic start;
  logic lpm4_done;
  logic rpf2_done;
  int   lpm4_passed;
  int   lpm4_failed;
  int   rpf2_passed;
  int   rpf2_failed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_fe_harness #(
      .NUM_PORTS(4),
      .RPF      (1'b0),
      .NUM_VRF  (16),
      .SEED     (11)
  ) u_lpm4 (
      .clk   (clk),
      .start (start),
      .done  (lpm4_done),
      .passed(lpm4_passed),
      .failed(lpm4_failed)
  );

  tb_fe_harness #(
      .NUM_PORTS(2),
      .RPF      (1'b1),
      .NUM_VRF  (2),
      .SEED     (23)
  ) u_rpf2 (
      .clk   (clk),
      .start (start),
      .done  (rpf2_done),
      .passed(rpf2_passed),
      .failed(rpf2_failed)
  );

  initial begin
    int failed;
    start = 1'b0;
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (lpm4_done && rpf2_done);
    repeat (4) @(posedge clk);
    failed = lpm4_failed + rpf2_failed;
    $display("%0d passed, %0d failed", lpm4_passed + rpf2_passed, failed);
    if (failed != 0) begin
      $error("front end testbench failed");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("0 passed, 1 failed");
    $error("watchdog: testbench did not finish");
    $finish;
  end

endmodule
