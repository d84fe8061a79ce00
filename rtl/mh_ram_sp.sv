// Single-port RAM wrapper

module mh_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 467,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 i_clk,
    input  logic                 i_en,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_addr,
    input  logic [    WIDTH-1:0] i_wdata,
    output logic [    WIDTH-1:0] o_rdata
);
endmodule
