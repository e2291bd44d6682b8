// Ports of the sorting network as a black box for the proof of M76
(* blackbox *)
module bpf_sort_network #(
    parameter int unsigned COUNT = 16,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned KEY_W = WIDTH
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        in_valid_i,
    input  logic [COUNT-1:0][WIDTH-1:0] elements_i,
    output logic                        out_valid_o,
    output logic [COUNT-1:0][WIDTH-1:0] elements_o
);
endmodule
