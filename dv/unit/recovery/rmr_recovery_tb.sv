module rmr_recovery_tb;
  import rmr_pkg::*;

  logic done_default;
  logic done_formal;
  logic done_plain;
  int   errors_default;
  int   errors_formal;
  int   errors_plain;

  rmr_recovery_env #(
      .Build       (RmrBuildDefault),
      .Directed    (1'b1),
      .RandomCycles(40000)
  ) u_default (
      .done_o  (done_default),
      .errors_o(errors_default)
  );

  rmr_recovery_env #(
      .Build       (RmrBuildFormal),
      .Directed    (1'b0),
      .RandomCycles(40000)
  ) u_formal (
      .done_o  (done_formal),
      .errors_o(errors_formal)
  );

  rmr_recovery_env #(
      .Build       (RmrBuildPlain),
      .Directed    (1'b1),
      .RandomCycles(20000)
  ) u_plain (
      .done_o  (done_plain),
      .errors_o(errors_plain)
  );

  // Each environment clocks at 10 time units a cycle and needs about
  // 45,000 cycles.
  initial begin
    #2_000_000;
    $fatal(1, "watchdog: the environments did not finish");
  end

  // The done flags start random under Verilator, so wait until both
  // environments have cleared them.
  initial begin
    #1;
    wait (done_default === 1'b1 && done_formal === 1'b1 && done_plain === 1'b1);
    if (errors_default + errors_formal + errors_plain != 0) begin
      $fatal(1, "%0d errors", errors_default + errors_formal + errors_plain);
    end
    $display("PASS");
    $finish;
  end

endmodule
