// Ratioed-synchronous crossing

module mh_xing
  import mh_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input logic                     i_wr_clk,
    input logic                     i_wr_rst_n,
    input logic                     i_wr_en,
    input logic [XING_IDX_BITS-1:0] i_wr_idx,
    input logic [        WIDTH-1:0] i_wr_data,

    input  logic                     i_rd_clk,
    input  logic                     i_rd_rst_n,
    input  logic                     i_rd_en,
    input  logic [XING_IDX_BITS-1:0] i_rd_idx,
    output logic                     o_rd_ok,
    output logic [        WIDTH-1:0] o_rd_data
);
endmodule
