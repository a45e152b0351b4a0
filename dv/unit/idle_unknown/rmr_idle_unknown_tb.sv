module rmr_idle_unknown_tb;
  import rmr_pkg::*;

  logic done_default;
  logic done_plain;
  int   errors_default;
  int   errors_plain;

  rmr_idle_unknown_env #(
      .Build(RmrBuildDefault)
  ) u_default (
      .done_o  (done_default),
      .errors_o(errors_default)
  );

  rmr_idle_unknown_env #(
      .Build(RmrBuildPlain)
  ) u_plain (
      .done_o  (done_plain),
      .errors_o(errors_plain)
  );

  // Each environment clocks at 10 time units a cycle and stops itself at its cycle limit.
  initial begin
    #1_000_000;
    $fatal(1, "watchdog: the environments did not finish");
  end

  // The done flags start random under Verilator, so wait until every environment has set its own.
  initial begin
    int errors;
    #1;
    wait (done_default === 1'b1 && done_plain === 1'b1);
    errors = errors_default + errors_plain;
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
