// Flit unpacker and receive buffers

module mh_unpack
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Received word and accept decision of the same stage
    input logic [FLIT_BITS-1:0] i_rx_word,
    input logic                 i_rx_accept,

    // Receive crossing writes
    input  logic                     i_xing_start,
    input  logic                     i_rx_wr_en,
    output logic    [CHANNELS-1:0]   o_rxs_valid,
    output mh_msg_t [CHANNELS-1:0]   o_rxs_msg,

    // Fabric-side receive buffer credit
    input logic [CHANNELS-1:0]                 i_txs_ok,
    input logic [CHANNELS-1:0][LCRED_BITS-1:0] i_rxo_cred_total,
    input logic                                i_hold,

    // Credits to return
    output logic [CHANNELS-1:0]                 o_cred_free,
    input  logic                                i_clean,
    output logic [CHANNELS-1:0][RCRED_BITS-1:0] o_clean_free,
    output logic [CHANNELS-1:0]                 o_lost_msg
);
endmodule
