// Self-check of the assertion mask: masked checks stay quiet, the rest fire.
`timescale 1ns / 1ps

module tb_assert_mask;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bad = 1'b0;
  int   errors = 0;

  always #1.5625 clk = ~clk;

  omr_mask_probe u_left (
      .clk_i (clk),
      .rst_ni(rst_n),
      .bad_i (bad)
  );

  omr_mask_probe u_right (
      .clk_i (clk),
      .rst_ni(rst_n),
      .bad_i (bad)
  );

  task automatic check(bit ok, string message);
    if (!ok) begin
      errors++;
      $display("CHECK FAILED: %s", message);
    end
  endtask

  // One clock of bad input, counting the failures it raises.
  task automatic pulse(output int failures);
    int start = omr_assert_pkg::expected_failures;
    @(negedge clk);
    bad = 1'b1;
    @(negedge clk);
    bad = 1'b0;
    repeat (2) @(negedge clk);
    failures = omr_assert_pkg::expected_failures - start;
  endtask

  initial begin
    int failures;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    check(u_left.a_probe_mask == '0 && u_right.a_other_mask == '0, "mask state set with empty lists");

    // Every probe failure is counted, and none is reported.
    omr_assert_pkg::expect_failure("a_probe");
    @(negedge clk);
    check(u_left.a_probe_mask.expected && !u_left.a_other_mask.expected, "a_other expected by the a_probe entry");
    omr_assert_pkg::expect_failure("a_other");
    @(negedge clk);
    check(omr_assert_pkg::masked_now == 0, $sformatf("%0d instances masked with no mask", omr_assert_pkg::masked_now));

    // UNMASKED
    pulse(failures);
    check(failures == 4, $sformatf("%0d failures unmasked, expected 4", failures));

    // ONE NAME IN ONE INSTANCE
    omr_assert_pkg::mask("a_probe", "*.u_left");
    @(negedge clk);
    check(omr_assert_pkg::masked_now == 1, $sformatf("%0d instances masked by a_probe in u_left", omr_assert_pkg::masked_now));
    check(u_left.a_probe_mask.masked && !u_right.a_probe_mask.masked, "a_probe masked in the wrong instance");
    check(!u_left.a_other_mask.masked, "a_other masked in u_left by the a_probe entry");
    pulse(failures);
    check(failures == 3, $sformatf("%0d failures with a_probe masked in u_left, expected 3", failures));

    // ONE NAME EVERYWHERE
    omr_assert_pkg::mask("a_probe");
    @(negedge clk);
    check(omr_assert_pkg::masked_now == 2, $sformatf("%0d instances masked by a_probe everywhere", omr_assert_pkg::masked_now));
    pulse(failures);
    check(failures == 2, $sformatf("%0d failures with a_probe masked everywhere, expected 2", failures));

    // UNKNOWN NAME AND SCOPE
    omr_assert_pkg::unmask("a_probe", "*.u_left");
    omr_assert_pkg::unmask("a_probe");
    omr_assert_pkg::mask("a_probes");
    omr_assert_pkg::mask("a_probe", "*.u_middle");
    @(negedge clk);
    check(omr_assert_pkg::masked_now == 0, $sformatf("%0d instances masked by entries that name no instance", omr_assert_pkg::masked_now));
    pulse(failures);
    check(failures == 4, $sformatf("%0d failures after the unmask, expected 4", failures));

    // CLEAR
    omr_assert_pkg::mask("a_probe");
    @(negedge clk);
    omr_assert_pkg::clear();
    omr_assert_pkg::expect_failure("a_probe");
    omr_assert_pkg::expect_failure("a_other");
    @(negedge clk);
    check(omr_assert_pkg::masked_now == 0, "instances still masked after the clear");
    pulse(failures);
    check(failures == 4, $sformatf("%0d failures after the clear, expected 4", failures));

    omr_assert_pkg::clear();
    @(negedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks", errors);
    $finish;
  end

endmodule
