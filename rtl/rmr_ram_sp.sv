// Single-port RAM, on the fakeram_64x20 macro where the shape fits and in flops otherwise.
module rmr_ram_sp #(
    parameter  int unsigned Words    = 64,
    parameter  int unsigned Bits     = 20,
    localparam int unsigned AddrBits = $clog2(Words)
) (
    input  logic                clk_i,
    input  logic                ce_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [    Bits-1:0] wdata_i,
    output logic [    Bits-1:0] rdata_o
);

  localparam int unsigned MacroWords = 64;
  localparam int unsigned MacroBits = 20;

  if (Words == MacroWords && Bits <= MacroBits) begin : g_macro
    logic [MacroBits-1:0] macro_wdata;
    logic [MacroBits-1:0] macro_rdata;

    // Unused data bits are written as zero and never read.
    assign macro_wdata = MacroBits'(wdata_i);

    fakeram_64x20 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );

    assign rdata_o = macro_rdata[Bits-1:0];

    if (Bits < MacroBits) begin : g_spare
      logic unused_spare;
      assign unused_spare = ^macro_rdata[MacroBits-1:Bits];
    end
  end else begin : g_flops
    logic [Bits-1:0] mem_q[Words];  // data, not reset
    logic [Bits-1:0] rdata_q;

    // The output goes unknown after a write, as the macro's does, so that a
    // flop build cannot come to rely on it.
    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
          rdata_q       <= 'x;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

  // ASSERTIONS
  a_enable_known :
  assert property (@(posedge clk_i) !$isunknown(ce_i))
  else $error("RAM enable is unknown");

  a_access_known :
  assert property (@(posedge clk_i) ce_i |-> !$isunknown({we_i, addr_i}))
  else $error("RAM access with unknown write enable or address");

  a_address_in_range :
  assert property (@(posedge clk_i) ce_i |-> {1'b0, addr_i} < (AddrBits + 1)'(Words))
  else $error("RAM address %0d past the last word", addr_i);

endmodule
