// Free value in every cycle, made a cut point by the proof script.
(* blackbox *)
module rmr_formal_free #(
    parameter int unsigned Bits = 1
) (
    input  logic            clk_i,
    output logic [Bits-1:0] value_o
);
endmodule
