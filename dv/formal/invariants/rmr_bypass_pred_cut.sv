// Bypass predictor of the proofs, whose lookup result is a free choice in every cycle.
module rmr_bypass_pred
  import rmr_pkg::*;
#(
    parameter rmr_cfg_t Cfg = RmrCfgFormal,
    parameter type pred_info_t = logic,
    parameter type train_req_t = logic,
    localparam int unsigned RowBits = rmr_row_bits(Cfg),
    localparam int unsigned CountBits = rmr_count_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                          lookup_i,
    input  logic                          lookup_first_i,
    input  logic                          lookup_load_i,
    input  logic       [  Cfg.PcBits-1:0] lookup_pc_i,
    input  logic       [Cfg.HistBits-1:0] lookup_history_i,
    input  logic       [     RowBits-1:0] r1_row_i,
    output logic                          pred_valid_o,
    output logic                          pred_confident_o,
    output pred_info_t                    pred_info_o,
    output logic       [     RowBits-1:0] pred_row_o,

    input  logic                       train_valid_i,
    input  train_req_t                 train_req_i,
    output logic       [CountBits-1:0] train_dropped_o
);

  localparam int unsigned Rows = Cfg.RobRows;
  localparam int unsigned W = Cfg.Width;
  localparam int unsigned DistBits = rmr_dist_bits(Cfg);
  localparam int unsigned SlotBits = rmr_slot_bits(Cfg);
  localparam int unsigned ConfBits = 2;
  localparam int unsigned FreeBits = 1 + 2 + ConfBits + DistBits + SlotBits + CountBits;

  // FREE LOOKUP RESULT
  logic [FreeBits-1:0] free_value;
  logic                valid;
  logic [         1:0] provider;
  logic [ConfBits-1:0] conf;
  logic [DistBits-1:0] free_row;
  logic [SlotBits-1:0] free_slot;
  logic [DistBits-1:0] dist_row;
  logic [SlotBits-1:0] dist_slot;

  rmr_formal_free #(
      .Bits(FreeBits)
  ) u_free (
      .clk_i  (clk_i),
      .value_o(free_value)
  );

  assign {valid, provider, conf, free_row, free_slot, train_dropped_o} = free_value;

  // The tables hold only distances below the row count and slots below the width.
  assign dist_row = ({1'b0, free_row} < (DistBits + 1)'(Rows)) ? free_row : '0;
  assign dist_slot = ({1'b0, free_slot} < (SlotBits + 1)'(W)) ? free_slot : '0;

  // PRODUCER ROW
  // Derived from the distance as the predictor does, so the row read from the
  // log always agrees with the distance that R1 tests.
  function automatic logic [RowBits-1:0] row_back(logic [RowBits-1:0] row,
                                                  logic [DistBits-1:0] distance);
    logic [RowBits:0] difference;
    difference = {1'b0, row} - (RowBits + 1)'(distance);
    return difference[RowBits] ? RowBits'(difference + (RowBits + 1)'(Rows))
        : difference[RowBits-1:0];
  endfunction

  always_comb begin
    pred_info_o           = '0;
    pred_info_o.lookup    = valid;
    pred_info_o.provider  = (provider == 2'd3) ? RmrProviderBase : rmr_provider_e'(provider);
    pred_info_o.conf      = conf;
    pred_info_o.dist_row  = dist_row;
    pred_info_o.dist_slot = dist_slot;
    pred_info_o.mismatch  = 1'b0;
  end

  assign pred_valid_o     = valid;
  assign pred_confident_o = valid & conf[ConfBits-1];
  assign pred_row_o       = row_back(r1_row_i, dist_row);

  // UNUSED
  logic unused_inputs;
  assign unused_inputs = ^{rst_ni, lookup_i, lookup_first_i, lookup_load_i, lookup_pc_i,
                           lookup_history_i, train_valid_i, train_req_i};

endmodule
