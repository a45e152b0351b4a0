// Register fields, classes, moves and in-group links of one decode group.
module rmr_group_decode
  import rmr_pkg::*;
#(
  parameter rmr_cfg_t Cfg = RmrCfgDefault,
  parameter type decode_req_t = logic,
  parameter type dec_slot_t = logic,
  localparam int unsigned W = Cfg.Width
) (
  input  decode_req_t       group_i,
  output dec_slot_t [W-1:0] dec_o
);
  assign dec_o = '0;
endmodule
