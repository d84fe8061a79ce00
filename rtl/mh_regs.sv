// APB4 registers, counters and status

module mh_regs
  import mh_pkg::*;
  import mh_regs_pkg::*;
(
    input logic i_apb_clk,
    input logic i_apb_rst_n,
    input logic i_lnk_clk,
    input logic i_lnk_rst_n,
    input logic i_lnk_stop,

    // APB4 slave
    input  logic                     i_psel,
    input  logic                     i_penable,
    input  logic                     i_pwrite,
    input  logic [APB_ADDR_BITS-1:0] i_paddr,
    input  logic [APB_DATA_BITS-1:0] i_pwdata,
    input  logic [              3:0] i_pstrb,
    // Protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [              2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_BITS-1:0] o_prdata,
    output logic                     o_pready,
    output logic                     o_pslverr,
    output logic                     o_irq,

    // Configuration, link domain
    output logic                                            o_link_en,
    output logic                                            o_sw_retrain,
    output logic [           CHANNELS-1:0]                  o_ch_en,
    output logic [           CHANNELS-1:0][WEIGHT_BITS-1:0] o_weight,
    output logic                                            o_ll_en,
    output logic [         CLASS_BITS-1:0]                  o_ll_class,
    output logic [REPLAY_TIMEOUT_BITS-1:0]                  o_replay_timeout,
    output logic [  REPLAY_LIMIT_BITS-1:0]                  o_replay_limit,

    // Ratio change
    output logic                  o_pend_valid,
    output logic [RATIO_BITS-1:0] o_pend_p,
    output logic [RATIO_BITS-1:0] o_pend_q,
    input  logic                  i_switch_done,

    // Status
    input mh_link_state_e                                  i_link_state,
    input logic                                            i_phy_link_up,
    input logic                                            i_locked,
    input logic                                            i_xing_run,
    input logic           [RATIO_BITS-1:0]                 i_act_p,
    input logic           [RATIO_BITS-1:0]                 i_act_q,
    input logic           [           1:0]                 i_tx_lat,
    input logic           [           1:0]                 i_rx_lat,
    input logic           [  CHANNELS-1:0][RCRED_BITS-1:0] i_rem_cred,

    // Latency probe
    output logic                       o_probe_arm,
    output logic                       o_probe_channel,
    output logic [     CLASS_BITS-1:0] o_probe_class,
    input  logic                       i_probe_tx_done,
    input  logic [PROBE_TIME_BITS-1:0] i_probe_tx_time,
    input  logic                       i_probe_rx_done,
    input  logic [PROBE_TIME_BITS-1:0] i_probe_rx_time,

    // Counter events
    input logic                      i_evt_crc_err,
    input logic                      i_evt_nak_sent,
    input logic                      i_evt_nak_rcvd,
    input logic                      i_evt_replay,
    input logic                      i_evt_replayed_flit,
    input logic                      i_evt_timeout,
    input logic                      i_evt_retrain,
    input logic                      i_evt_sync_err,
    input logic [PROTO_ERR_BITS-1:0] i_evt_proto_err,
    input logic                      i_evt_null_drop,
    input logic [        SEQ_BITS:0] i_evt_lost_flits,
    input logic [ LOST_MSG_BITS-1:0] i_evt_lost_msg,
    input logic                      i_evt_replay_limit
);

  logic                       req_toggle;
  logic [  REG_WORD_BITS-1:0] req_word;
  logic                       req_write;
  logic [  APB_DATA_BITS-1:0] req_wdata;
  logic [APB_DATA_BITS/8-1:0] req_strb;
  logic                       ack_toggle;
  logic [  APB_DATA_BITS-1:0] rsp_rdata;
  logic                       rsp_err;
  logic                       apb_open;
  logic                       apb_hs;
  logic                       apb_echo;
  logic                       lnk_in_reset;
  logic                       lnk_open;
  logic                       lnk_hs;
  logic                       lnk_echo;

  // APB front end
  mh_regs_apb u_apb (
      .i_clk         (i_apb_clk),
      .i_rst_n       (i_apb_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_req_toggle  (req_toggle),
      .o_req_word    (req_word),
      .o_req_write   (req_write),
      .o_req_wdata   (req_wdata),
      .o_req_strb    (req_strb),
      .i_ack_toggle  (ack_toggle),
      .i_rsp_rdata   (rsp_rdata),
      .i_rsp_err     (rsp_err),
      .o_open        (apb_open),
      .o_hs          (apb_hs),
      .o_echo        (apb_echo),
      .i_far_in_reset(lnk_in_reset),
      .i_far_open    (lnk_open),
      .i_far_hs      (lnk_hs),
      .i_far_echo    (lnk_echo)
  );

  // Link-domain register file
  mh_regs_file u_file (
      .i_clk              (i_lnk_clk),
      .i_rst_n            (i_lnk_rst_n),
      .i_stop             (i_lnk_stop),
      .i_req_toggle       (req_toggle),
      .i_req_word         (req_word),
      .i_req_write        (req_write),
      .i_req_wdata        (req_wdata),
      .i_req_strb         (req_strb),
      .o_ack_toggle       (ack_toggle),
      .o_rsp_rdata        (rsp_rdata),
      .o_rsp_err          (rsp_err),
      .o_in_reset         (lnk_in_reset),
      .o_open             (lnk_open),
      .o_hs               (lnk_hs),
      .o_echo             (lnk_echo),
      .i_far_open         (apb_open),
      .i_far_hs           (apb_hs),
      .i_far_echo         (apb_echo),
      .o_link_en          (o_link_en),
      .o_sw_retrain       (o_sw_retrain),
      .o_ch_en            (o_ch_en),
      .o_weight           (o_weight),
      .o_ll_en            (o_ll_en),
      .o_ll_class         (o_ll_class),
      .o_replay_timeout   (o_replay_timeout),
      .o_replay_limit     (o_replay_limit),
      .o_irq              (o_irq),
      .o_pend_valid       (o_pend_valid),
      .o_pend_p           (o_pend_p),
      .o_pend_q           (o_pend_q),
      .i_switch_done      (i_switch_done),
      .i_link_state       (i_link_state),
      .i_phy_link_up      (i_phy_link_up),
      .i_locked           (i_locked),
      .i_xing_run         (i_xing_run),
      .i_act_p            (i_act_p),
      .i_act_q            (i_act_q),
      .i_tx_lat           (i_tx_lat),
      .i_rx_lat           (i_rx_lat),
      .i_rem_cred         (i_rem_cred),
      .o_probe_arm        (o_probe_arm),
      .o_probe_channel    (o_probe_channel),
      .o_probe_class      (o_probe_class),
      .i_probe_tx_done    (i_probe_tx_done),
      .i_probe_tx_time    (i_probe_tx_time),
      .i_probe_rx_done    (i_probe_rx_done),
      .i_probe_rx_time    (i_probe_rx_time),
      .i_evt_crc_err      (i_evt_crc_err),
      .i_evt_nak_sent     (i_evt_nak_sent),
      .i_evt_nak_rcvd     (i_evt_nak_rcvd),
      .i_evt_replay       (i_evt_replay),
      .i_evt_replayed_flit(i_evt_replayed_flit),
      .i_evt_timeout      (i_evt_timeout),
      .i_evt_retrain      (i_evt_retrain),
      .i_evt_sync_err     (i_evt_sync_err),
      .i_evt_proto_err    (i_evt_proto_err),
      .i_evt_null_drop    (i_evt_null_drop),
      .i_evt_lost_flits   (i_evt_lost_flits),
      .i_evt_lost_msg     (i_evt_lost_msg),
      .i_evt_replay_limit (i_evt_replay_limit)
  );

endmodule
