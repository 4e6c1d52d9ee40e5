// Flag table stand-in for mutant proofs

// The proof compares the inputs of every table instead, so equal inputs mean equal contents.
module sam_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 128
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  assign rdata = '0;

endmodule
