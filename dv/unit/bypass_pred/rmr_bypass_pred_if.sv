interface rmr_bypass_pred_if;
  import rmr_pkg::*;
  import rmr_bypass_pred_ref::*;

  // The bench class drives and reads these through a virtual interface, which lint does not
  // follow.
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       clk;
  logic                       rst_n;
  logic                       lookup;
  logic                       lookup_first;
  logic                       lookup_load;
  logic       [   PcBits-1:0] lookup_pc;
  logic       [ HistBits-1:0] lookup_history;
  logic       [  RowBits-1:0] r1_row;
  logic                       pred_valid;
  logic                       pred_confident;
  pred_info_t                 pred_info;
  logic       [  RowBits-1:0] pred_row;
  logic                       train_valid;
  train_req_t                 train_req;
  logic       [CountBits-1:0] train_dropped;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */

endinterface
