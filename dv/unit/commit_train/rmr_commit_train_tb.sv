module rmr_commit_train_tb;
  import rmr_pkg::*;

  logic done_default;
  logic done_membyp;
  logic done_movelim;
  logic done_plain;
  int   errors_default;
  int   errors_membyp;
  int   errors_movelim;
  int   errors_plain;

  rmr_commit_train_env #(
      .Build       (RmrBuildDefault),
      .Directed    (1'b1),
      .RandomCycles(20000)
  ) u_default (
      .done_o  (done_default),
      .errors_o(errors_default)
  );

  rmr_commit_train_env #(
      .Build       (RmrBuildMemByp),
      .Directed    (1'b1),
      .RandomCycles(10000)
  ) u_membyp (
      .done_o  (done_membyp),
      .errors_o(errors_membyp)
  );

  // Without bypass the training outputs stay low under the same traffic.
  rmr_commit_train_env #(
      .Build       (RmrBuildMovElim),
      .Directed    (1'b0),
      .RandomCycles(5000)
  ) u_movelim (
      .done_o  (done_movelim),
      .errors_o(errors_movelim)
  );

  rmr_commit_train_env #(
      .Build       (RmrBuildPlain),
      .Directed    (1'b0),
      .RandomCycles(5000)
  ) u_plain (
      .done_o  (done_plain),
      .errors_o(errors_plain)
  );

  // Each environment clocks at 10 time units a cycle and needs about 21,000 cycles.
  initial begin
    #1_000_000;
    $fatal(1, "watchdog: the environments did not finish");
  end

  // The done flags start random under Verilator, so wait until every environment has set its own.
  initial begin
    int errors;
    #1;
    wait (done_default === 1'b1 && done_membyp === 1'b1 && done_movelim === 1'b1
          && done_plain === 1'b1);
    errors = errors_default + errors_membyp + errors_movelim + errors_plain;
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
