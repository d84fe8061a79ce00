// Link control: PHY interface, bring-up and ratio-change drain

module mh_lctl
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // PHY
    output logic                 o_phy_link_en,
    input  logic                 i_phy_link_up,
    input  logic [FLIT_BITS-1:0] i_phy_rx_data,
    input  logic                 i_phy_rx_valid,
    output logic [FLIT_BITS-1:0] o_rx_word,
    output logic                 o_rx_valid,

    // Link layer
    output logic                o_link_active,
    output logic                o_send_init,
    output logic                o_init_fresh,
    output logic                o_init_cleaned,
    output logic                o_clean,
    output logic                o_replay_req,
    output logic [SEQ_BITS-1:0] o_replay_seq,
    input  logic                i_rx_good,
    input  logic                i_rx_init,
    input  mh_init_t            i_rx_init_info,
    input  logic                i_retrain_req,
    input  logic [         1:0] i_proto_err,

    // Registers
    input  logic           i_link_en,
    input  logic           i_sw_retrain,
    output mh_link_state_e o_state,
    output logic           o_evt_retrain,

    // Ratio-change drain
    input  logic i_ratio_pend,
    output logic o_hold,
    input  logic i_drained,
    output logic o_switch,
    input  logic i_switch_done,
    input  logic i_xing_run
);
endmodule
