// Simulation model of the ASAP7 fakeram_64x20 single-port macro.
module fakeram_64x20 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [19:0] wd_in,
    output logic [19:0] rd_out
);

  logic [19:0] mem[64];

  // The macro gives no read data in a write cycle, so the output goes unknown
  // to catch a user that reads it.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  // ASSERTIONS
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(ce_in))
  else $error("fakeram_64x20: unknown chip enable");

  a_access_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("fakeram_64x20: access with unknown write enable or address");

endmodule
