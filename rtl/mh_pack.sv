// Flit packer

module mh_pack
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Transmit crossing reads
    input  logic        [CHANNELS-1:0]                 i_txs_ok,
    input  mh_tx_slot_t [CHANNELS-1:0]                 i_txs,
    input  logic                                       i_xing_start,
    output logic        [CHANNELS-1:0][LCRED_BITS-1:0] o_txq_cred_total,

    // Configuration
    input logic [CHANNELS-1:0][WEIGHT_BITS-1:0] i_weight,
    input logic                                 i_ll_en,
    input logic [              CLASS_BITS-1:0]  i_ll_class,

    // Credits
    input logic                                 i_rx_accept,
    input mh_hdr_t                              i_rx_hdr,
    input logic [CHANNELS-1:0]                  i_cred_free,
    input logic                                 i_clean,
    input logic [CHANNELS-1:0][RCRED_BITS-1:0]  i_clean_free,

    // Flit body to mh_retry
    output logic     o_body_valid,
    output mh_body_t o_body,
    input  logic     i_body_ready,

    // Status and events
    output logic [CHANNELS-1:0][RCRED_BITS-1:0] o_rem_cred,
    output logic                                o_proto_err,
    output logic [CHANNELS-1:0]                 o_lost_msg,
    output logic                                o_null_drop
);
endmodule
