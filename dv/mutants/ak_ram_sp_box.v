// Port shell of the RAM wrapper for equivalence proofs
(* blackbox *)
module ak_ram_sp #(
    parameter integer DEPTH = 16,
    parameter integer WIDTH = 8
) (
    input wire ak_clk,
    input wire ak_en,
    input wire ak_we,
    input wire [$clog2(DEPTH)-1:0] ak_addr,
    input wire [WIDTH-1:0] ak_wdata,
    output wire [WIDTH-1:0] ak_rdata
);
endmodule
