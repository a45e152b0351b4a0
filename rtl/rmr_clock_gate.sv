// Clock gate with a latched enable, the technology wrapper for gated snapshot clocks.
module rmr_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

`ifdef RMR_CLOCK_GATE_CELL
  // Integrated clock gate of the library, named by synthesis (ASAP7 pin names)
  `RMR_CLOCK_GATE_CELL u_cell (
      .CLK (clk_i),
      .ENA (enable_i),
      .SE  (test_enable_i),
      .GCLK(clk_o)
  );
`else
  logic enable_latched;

  // Transparent while the clock is low, so the enable settles before the rising edge.
  always_latch begin
    if (!clk_i) begin
      enable_latched = enable_i | test_enable_i;
    end
  end

  assign clk_o = clk_i & enable_latched;
`endif

endmodule
