// Simulation model of the ASAP7 fakeregfile_128x64 macro, one read and one masked write port.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[128];

  // A read and a write of one word at the same edge return the old word,
  // because both ports sample before either updates.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // ASSERTIONS
  a_read_enable_known :
  assert property (@(posedge rclk) !$isunknown(ren_in))
  else $error("fakeregfile_128x64: unknown read enable");

  a_read_address_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("fakeregfile_128x64: read with unknown address");

  a_write_enable_known :
  assert property (@(posedge wclk) !$isunknown(wen_in))
  else $error("fakeregfile_128x64: unknown write enable");

  a_write_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}))
  else $error("fakeregfile_128x64: write with unknown address or mask");

endmodule
