// RAM with one read and one masked write port, on the fakeregfile_128x64 macro where the shape fits.
module rmr_ram_1r1w #(
    parameter  int unsigned Words    = 128,
    parameter  int unsigned Bits     = 64,
    localparam int unsigned AddrBits = $clog2(Words)
) (
    input logic clk_i,

    input  logic                read_i,
    input  logic [AddrBits-1:0] read_addr_i,
    output logic [    Bits-1:0] read_data_o,

    input logic                write_i,
    input logic [AddrBits-1:0] write_addr_i,
    input logic [    Bits-1:0] write_data_i,
    input logic [    Bits-1:0] write_mask_i
);

  if (Words == 128 && Bits == 64) begin : g_macro
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (read_addr_i),
        .rdata_out(read_data_o),
        .wen_in   (write_i),
        .waddr_in (write_addr_i),
        .wdata_in (write_data_i),
        .wmask_in (write_mask_i)
    );
  end else begin : g_flops
    logic [Bits-1:0] mem_q[Words];  // data, not reset
    logic [Bits-1:0] read_data_q;

    // Both ports sample before either updates, so a read of the word being
    // written returns the old word, as the macro's does.
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_q <= mem_q[read_addr_i];
      end
      if (write_i) begin
        mem_q[write_addr_i] <= (mem_q[write_addr_i] & ~write_mask_i)
            | (write_data_i & write_mask_i);
      end
    end

    assign read_data_o = read_data_q;
  end

  // ASSERTIONS
  a_read_known :
  assert property (@(posedge clk_i) !$isunknown(read_i) && (!read_i || !$isunknown(read_addr_i)))
  else $error("RAM read with unknown enable or address");

  a_write_known :
  assert property (@(posedge clk_i) !$isunknown(
      write_i
  ) && (!write_i || !$isunknown(
      {write_addr_i, write_mask_i}
  )))
  else $error("RAM write with unknown enable, address or mask");

  a_read_in_range :
  assert property (@(posedge clk_i) read_i |-> {1'b0, read_addr_i} < (AddrBits + 1)'(Words))
  else $error("RAM read address %0d past the last word", read_addr_i);

  a_write_in_range :
  assert property (@(posedge clk_i) write_i |-> {1'b0, write_addr_i} < (AddrBits + 1)'(Words))
  else $error("RAM write address %0d past the last word", write_addr_i);

endmodule
