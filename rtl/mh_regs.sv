// APB4 registers, counters and status

module mh_regs
  import mh_pkg::*;
(
    input logic i_apb_clk,
    input logic i_apb_rst_n,
    input logic i_lnk_clk,
    input logic i_lnk_rst_n,

    // APB4 slave
    input  logic                     i_psel,
    input  logic                     i_penable,
    input  logic                     i_pwrite,
    input  logic [APB_ADDR_BITS-1:0] i_paddr,
    input  logic [APB_DATA_BITS-1:0] i_pwdata,
    input  logic [              3:0] i_pstrb,
    input  logic [              2:0] i_pprot,
    output logic [APB_DATA_BITS-1:0] o_prdata,
    output logic                     o_pready,
    output logic                     o_pslverr,
    output logic                     o_irq,

    // Configuration, link domain
    output logic                                 o_link_en,
    output logic                                 o_sw_retrain,
    output logic [CHANNELS-1:0]                  o_ch_en,
    output logic [CHANNELS-1:0][WEIGHT_BITS-1:0] o_weight,
    output logic                                 o_ll_en,
    output logic [              CLASS_BITS-1:0]  o_ll_class,
    output logic [                        15:0]  o_replay_timeout,
    output logic [                         7:0]  o_replay_limit,

    // Ratio change
    output logic                  o_pend_valid,
    output logic [RATIO_BITS-1:0] o_pend_p,
    output logic [RATIO_BITS-1:0] o_pend_q,
    input  logic                  i_switch_done,

    // Status
    input mh_link_state_e                             i_link_state,
    input logic                                       i_phy_link_up,
    input logic                                       i_locked,
    input logic                                       i_xing_run,
    input logic           [RATIO_BITS-1:0]            i_act_p,
    input logic           [RATIO_BITS-1:0]            i_act_q,
    input logic           [           1:0]            i_tx_lat,
    input logic           [           1:0]            i_rx_lat,
    input logic           [  CHANNELS-1:0][RCRED_BITS-1:0] i_rem_cred,

    // Counter events
    input logic                i_evt_crc_err,
    input logic                i_evt_nak_sent,
    input logic                i_evt_nak_rcvd,
    input logic                i_evt_replay,
    input logic                i_evt_replayed_flit,
    input logic                i_evt_timeout,
    input logic                i_evt_retrain,
    input logic                i_evt_sync_err,
    input logic [         1:0] i_evt_proto_err,
    input logic                i_evt_null_drop,
    input logic [SEQ_BITS:0]   i_evt_lost_flits,
    input logic [         3:0] i_evt_lost_msg
);
endmodule
