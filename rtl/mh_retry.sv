// Link retry: CRC, sequence numbers and go-back-N replay

module mh_retry
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Flit body from mh_pack
    input  logic     i_body_valid,
    input  mh_body_t i_body,
    output logic     o_body_ready,

    // Link control
    input logic                i_link_active,
    input logic                i_send_init,
    input logic                i_init_fresh,
    input logic                i_init_cleaned,
    input logic                i_clean,
    input logic                i_replay_req,
    input logic [SEQ_BITS-1:0] i_replay_seq,

    // Transmit word register, drives the PHY
    output logic [FLIT_BITS-1:0] o_tx_word,
    output logic                 o_tx_valid,

    // Received word, registered by mh_lctl
    input  logic [FLIT_BITS-1:0] i_rx_word,
    input  logic                 i_rx_valid,
    output logic                 o_rx_accept,
    output logic                 o_rx_good,
    output logic                 o_rx_init,
    output mh_init_t             o_rx_init_info,

    // Configuration
    input logic [15:0] i_replay_timeout,
    input logic [ 7:0] i_replay_limit,

    // Status and events
    output logic                o_retrain_req,
    output logic                o_proto_err,
    output logic                o_evt_crc_err,
    output logic                o_evt_nak_sent,
    output logic                o_evt_nak_rcvd,
    output logic                o_evt_replay,
    output logic                o_evt_replayed_flit,
    output logic                o_evt_timeout,
    output logic [SEQ_BITS:0]   o_evt_lost_flits
);
endmodule
