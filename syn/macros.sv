// Port declarations of the PDK macros, so elaboration can check the nets
// around them. Synthesis takes the macros from their Liberty files.
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
endmodule
