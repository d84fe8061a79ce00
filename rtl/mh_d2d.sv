// Moosehead-D2D adapter top

module mh_d2d
  import mh_pkg::*;
(
    // Clocks and resets
    input logic i_lnk_clk,
    input logic i_lnk_rst_n,
    input logic i_fab_clk,
    input logic i_fab_rst_n,
    input logic i_apb_clk,
    input logic i_apb_rst_n,

    // PLL sync and clock generator
    input  logic                  i_lnk_sync,
    output logic [RATIO_BITS-1:0] o_ratio_p,
    output logic [RATIO_BITS-1:0] o_ratio_q,
    output logic                  o_ratio_load,
    input  logic [RATIO_BITS-1:0] i_ratio_p,
    input  logic [RATIO_BITS-1:0] i_ratio_q,

    // Message port, transmit
    input  logic                 i_msg_tx_valid,
    output logic                 o_msg_tx_ready,
    input  logic [PORT_BITS-1:0] i_msg_tx_data,
    input  logic [ LEN_BITS-1:0] i_msg_tx_len,

    // Message port, receive
    output logic                 o_msg_rx_valid,
    input  logic                 i_msg_rx_ready,
    output logic [PORT_BITS-1:0] o_msg_rx_data,
    output logic [ LEN_BITS-1:0] o_msg_rx_len,

    // AXI4-Stream, transmit
    input  logic                 i_axis_tx_tvalid,
    output logic                 o_axis_tx_tready,
    input  logic [PORT_BITS-1:0] i_axis_tx_tdata,
    input  logic [KEEP_BITS-1:0] i_axis_tx_tkeep,
    input  logic                 i_axis_tx_tlast,

    // AXI4-Stream, receive
    output logic                 o_axis_rx_tvalid,
    input  logic                 i_axis_rx_tready,
    output logic [PORT_BITS-1:0] o_axis_rx_tdata,
    output logic [KEEP_BITS-1:0] o_axis_rx_tkeep,
    output logic                 o_axis_rx_tlast,

    // PHY
    output logic [FLIT_BITS-1:0] o_phy_tx_data,
    output logic                 o_phy_tx_valid,
    input  logic [FLIT_BITS-1:0] i_phy_rx_data,
    input  logic                 i_phy_rx_valid,
    output logic                 o_phy_link_en,
    input  logic                 i_phy_link_up,

    // APB4
    input  logic                     i_apb_psel,
    input  logic                     i_apb_penable,
    input  logic                     i_apb_pwrite,
    input  logic [APB_ADDR_BITS-1:0] i_apb_paddr,
    input  logic [APB_DATA_BITS-1:0] i_apb_pwdata,
    input  logic [              3:0] i_apb_pstrb,
    input  logic [              2:0] i_apb_pprot,
    output logic [APB_DATA_BITS-1:0] o_apb_prdata,
    output logic                     o_apb_pready,
    output logic                     o_apb_pslverr,

    // Interrupt
    output logic o_irq
);

  // Link-domain reset
  logic lnk_rst_n;
  logic lnk_stop;
  logic lnk_out_en;
  logic fab_stopped;

  // Link-domain outputs before the reset gating
  logic [FLIT_BITS-1:0] tx_word;
  logic tx_valid;
  logic phy_link_en;
  logic [RATIO_BITS-1:0] ratio_p;
  logic [RATIO_BITS-1:0] ratio_q;

  // Sequencer outputs
  logic xing_lnk_start;
  logic tx_rd_en;
  logic [XING_IDX_BITS-1:0] tx_rd_idx;
  logic rx_wr_en;
  logic [XING_IDX_BITS-1:0] rx_wr_idx;
  logic fab_run;
  logic fab_start;
  logic [XING_IDX_BITS-1:0] fab_idx;
  logic fab_rd_en;
  logic seq_locked;
  logic xing_run;
  logic sync_err;
  logic drained;
  logic switch_done;
  logic [RATIO_BITS-1:0] act_p;
  logic [RATIO_BITS-1:0] act_q;
  logic [1:0] tx_lat;
  logic [1:0] rx_lat;

  // Crossing slots
  mh_tx_slot_t [CHANNELS-1:0] tx_slot_wr;
  mh_tx_slot_t [CHANNELS-1:0] tx_slot_rd;
  logic [CHANNELS-1:0] tx_slot_ok;
  mh_rx_slot_t [CHANNELS-1:0] rx_slot_wr;
  mh_rx_slot_t [CHANNELS-1:0] rx_slot_rd;
  logic [CHANNELS-1:0] rx_slot_ok;
  logic [CHANNELS-1:0][LCRED_BITS-1:0] rxo_cred_total;

  // Packer and unpacker
  logic body_valid;
  mh_body_t body;
  logic body_ready;
  logic window_stall;
  logic [CHANNELS-1:0][LCRED_BITS-1:0] txq_cred_total;
  logic [CHANNELS-1:0] rxs_valid;
  mh_msg_t [CHANNELS-1:0] rxs_msg;
  logic [CHANNELS-1:0] cred_free;
  logic [CHANNELS-1:0][RCRED_BITS-1:0] clean_free;
  logic [CHANNELS-1:0][RCRED_BITS-1:0] rem_cred;
  logic pack_proto_err;
  logic [CHANNELS-1:0] pack_lost_msg;
  logic [CHANNELS-1:0] unpack_lost_msg;
  logic pack_null_drop;

  // Retry and link control
  logic [FLIT_BITS-1:0] rx_word;
  logic rx_valid;
  logic rx_accept;
  logic rx_good;
  logic rx_init;
  mh_init_t rx_init_info;
  logic link_active;
  logic send_init;
  logic init_fresh;
  logic init_cleaned;
  logic link_clean;
  logic replay_req;
  logic [SEQ_BITS-1:0] replay_seq;
  logic retry_retrain_req;
  logic retry_proto_err;
  logic evt_crc_err;
  logic evt_nak_sent;
  logic evt_nak_rcvd;
  logic evt_replay;
  logic evt_replayed_flit;
  logic evt_timeout;
  logic [SEQ_BITS:0] evt_lost_flits;
  mh_link_state_e link_state;
  logic evt_retrain;
  logic drain_hold;
  logic ratio_switch;

  // Register outputs
  logic link_en;
  logic sw_retrain;
  logic [CHANNELS-1:0] ch_en;
  logic [CHANNELS-1:0][WEIGHT_BITS-1:0] weight;
  logic ll_en;
  logic [CLASS_BITS-1:0] ll_class;
  logic [REPLAY_TIMEOUT_BITS-1:0] replay_timeout;
  logic [REPLAY_LIMIT_BITS-1:0] replay_limit;
  logic pend_valid;
  logic [RATIO_BITS-1:0] pend_p;
  logic [RATIO_BITS-1:0] pend_q;

  // Latency probe
  logic probe_arm;
  logic probe_channel;
  logic [CLASS_BITS-1:0] probe_class;
  logic probe_tx_done;
  logic [mh_regs_pkg::PROBE_TIME_BITS-1:0] probe_tx_time;
  logic probe_rx_done;
  logic [mh_regs_pkg::PROBE_TIME_BITS-1:0] probe_rx_time;

  // Link-domain reset, applied once the fabric ports are closed
  mh_rstc u_rstc (
      .i_clk    (i_lnk_clk),
      .i_rst_n  (i_lnk_rst_n),
      .i_run_p  (i_ratio_p),
      .i_run_q  (i_ratio_q),
      .o_stop   (lnk_stop),
      .i_stopped(fab_stopped),
      .o_rst_n  (lnk_rst_n),
      .o_out_en (lnk_out_en)
  );

  // Sequencer
  mh_rseq u_rseq (
      .i_lnk_clk    (i_lnk_clk),
      .i_lnk_rst_n  (lnk_rst_n),
      .i_fab_clk    (i_fab_clk),
      .i_fab_rst_n  (i_fab_rst_n),
      .i_stop       (lnk_stop),
      .o_stopped    (fab_stopped),
      .i_sync       (i_lnk_sync),
      .i_run_p      (i_ratio_p),
      .i_run_q      (i_ratio_q),
      .i_pend_valid (pend_valid),
      .i_pend_p     (pend_p),
      .i_pend_q     (pend_q),
      .i_hold       (drain_hold),
      .o_drained    (drained),
      .i_switch     (ratio_switch),
      .o_ratio_load (o_ratio_load),
      .o_ratio_p    (ratio_p),
      .o_ratio_q    (ratio_q),
      .o_switch_done(switch_done),
      .o_locked     (seq_locked),
      .o_xing_run   (xing_run),
      .o_sync_err   (sync_err),
      .o_act_p      (act_p),
      .o_act_q      (act_q),
      .o_tx_lat     (tx_lat),
      .o_rx_lat     (rx_lat),
      .o_lnk_start  (xing_lnk_start),
      .o_tx_rd_en   (tx_rd_en),
      .o_tx_rd_idx  (tx_rd_idx),
      .o_rx_wr_en   (rx_wr_en),
      .o_rx_wr_idx  (rx_wr_idx),
      .o_fab_run    (fab_run),
      .o_fab_start  (fab_start),
      .o_fab_idx    (fab_idx),
      .o_fab_rd_en  (fab_rd_en)
  );

  // Channels and their crossings
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_ch
    mh_xing #(
        .WIDTH($bits(mh_tx_slot_t))
    ) u_tx_xing (
        .i_wr_clk  (i_fab_clk),
        .i_wr_rst_n(i_fab_rst_n),
        .i_wr_en   (fab_run),
        .i_wr_idx  (fab_idx),
        .i_wr_data (tx_slot_wr[ch]),
        .i_rd_clk  (i_lnk_clk),
        .i_rd_rst_n(lnk_rst_n),
        .i_rd_en   (tx_rd_en),
        .i_rd_idx  (tx_rd_idx),
        .o_rd_ok   (tx_slot_ok[ch]),
        .o_rd_data (tx_slot_rd[ch])
    );

    mh_xing #(
        .WIDTH($bits(mh_rx_slot_t))
    ) u_rx_xing (
        .i_wr_clk  (i_lnk_clk),
        .i_wr_rst_n(lnk_rst_n),
        .i_wr_en   (rx_wr_en),
        .i_wr_idx  (rx_wr_idx),
        .i_wr_data (rx_slot_wr[ch]),
        .i_rd_clk  (i_fab_clk),
        .i_rd_rst_n(i_fab_rst_n),
        .i_rd_en   (fab_rd_en),
        .i_rd_idx  (fab_idx),
        .o_rd_ok   (rx_slot_ok[ch]),
        .o_rd_data (rx_slot_rd[ch])
    );

    assign rx_slot_wr[ch].txq_cred_total = txq_cred_total[ch];
    assign rx_slot_wr[ch].ch_en          = ch_en[ch];
    assign rx_slot_wr[ch].hold           = drain_hold;
    assign rx_slot_wr[ch].valid          = rxs_valid[ch];
    assign rx_slot_wr[ch].msg            = rxs_msg[ch];
    assign rxo_cred_total[ch]            = tx_slot_rd[ch].rxo_cred_total;
  end

  mh_chan #(
      .KIND(CH_MSG)
  ) u_chan_msg (
      .i_fab_clk   (i_fab_clk),
      .i_fab_rst_n (i_fab_rst_n),
      .i_tx_valid  (i_msg_tx_valid),
      .o_tx_ready  (o_msg_tx_ready),
      .i_tx_data   (i_msg_tx_data),
      .i_tx_len    (i_msg_tx_len),
      .i_tx_keep   ('1),
      .i_tx_last   (1'b0),
      .o_rx_valid  (o_msg_rx_valid),
      .i_rx_ready  (i_msg_rx_ready),
      .o_rx_data   (o_msg_rx_data),
      .o_rx_len    (o_msg_rx_len),
      // The message port has no TKEEP or TLAST
      // verilator lint_off PINCONNECTEMPTY
      .o_rx_keep   (),
      .o_rx_last   (),
      // verilator lint_on PINCONNECTEMPTY
      .i_run       (fab_run),
      .i_start     (fab_start),
      .o_tx_slot   (tx_slot_wr[CH_MSG]),
      .i_rx_slot_ok(rx_slot_ok[CH_MSG]),
      .i_rx_slot   (rx_slot_rd[CH_MSG])
  );

  mh_chan #(
      .KIND(CH_STR)
  ) u_chan_str (
      .i_fab_clk   (i_fab_clk),
      .i_fab_rst_n (i_fab_rst_n),
      .i_tx_valid  (i_axis_tx_tvalid),
      .o_tx_ready  (o_axis_tx_tready),
      .i_tx_data   (i_axis_tx_tdata),
      .i_tx_len    ('0),
      .i_tx_keep   (i_axis_tx_tkeep),
      .i_tx_last   (i_axis_tx_tlast),
      .o_rx_valid  (o_axis_rx_tvalid),
      .i_rx_ready  (i_axis_rx_tready),
      .o_rx_data   (o_axis_rx_tdata),
      // The stream port carries its length as TKEEP
      // verilator lint_off PINCONNECTEMPTY
      .o_rx_len    (),
      // verilator lint_on PINCONNECTEMPTY
      .o_rx_keep   (o_axis_rx_tkeep),
      .o_rx_last   (o_axis_rx_tlast),
      .i_run       (fab_run),
      .i_start     (fab_start),
      .o_tx_slot   (tx_slot_wr[CH_STR]),
      .i_rx_slot_ok(rx_slot_ok[CH_STR]),
      .i_rx_slot   (rx_slot_rd[CH_STR])
  );

  // Flit assembly
  mh_pack u_pack (
      .i_clk           (i_lnk_clk),
      .i_rst_n         (lnk_rst_n),
      .i_txs_ok        (tx_slot_ok),
      .i_txs           (tx_slot_rd),
      .i_xing_start    (xing_lnk_start),
      .o_txq_cred_total(txq_cred_total),
      .i_weight        (weight),
      .i_ll_en         (ll_en),
      .i_ll_class      (ll_class),
      .i_rx_accept     (rx_accept),
      .i_rx_hdr        (mh_hdr_t'(rx_word[HDR_BITS-1:0])),
      .i_cred_free     (cred_free),
      .i_clean         (link_clean),
      .i_clean_free    (clean_free),
      .o_body_valid    (body_valid),
      .o_body          (body),
      .i_body_ready    (body_ready),
      .i_window_stall  (window_stall),
      .o_rem_cred      (rem_cred),
      .o_proto_err     (pack_proto_err),
      .o_lost_msg      (pack_lost_msg),
      .o_null_drop     (pack_null_drop)
  );

  // Flit reassembly
  mh_unpack u_unpack (
      .i_clk           (i_lnk_clk),
      .i_rst_n         (lnk_rst_n),
      .i_rx_word       (rx_word),
      .i_rx_accept     (rx_accept),
      .i_xing_start    (xing_lnk_start),
      .i_rx_wr_en      (rx_wr_en),
      .o_rxs_valid     (rxs_valid),
      .o_rxs_msg       (rxs_msg),
      .i_txs_ok        (tx_slot_ok),
      .i_rxo_cred_total(rxo_cred_total),
      .i_hold          (drain_hold),
      .o_cred_free     (cred_free),
      .i_clean         (link_clean),
      .o_clean_free    (clean_free),
      .o_lost_msg      (unpack_lost_msg)
  );

  // Replay and CRC
  mh_retry u_retry (
      .i_clk              (i_lnk_clk),
      .i_rst_n            (lnk_rst_n),
      .i_body_valid       (body_valid),
      .i_body             (body),
      .o_body_ready       (body_ready),
      .o_window_stall     (window_stall),
      .i_link_active      (link_active),
      .i_send_init        (send_init),
      .i_init_fresh       (init_fresh),
      .i_init_cleaned     (init_cleaned),
      .i_clean            (link_clean),
      .i_replay_req       (replay_req),
      .i_replay_seq       (replay_seq),
      .o_tx_word          (tx_word),
      .o_tx_valid         (tx_valid),
      .i_rx_word          (rx_word),
      .i_rx_valid         (rx_valid),
      .o_rx_accept        (rx_accept),
      .o_rx_good          (rx_good),
      .o_rx_init          (rx_init),
      .o_rx_init_info     (rx_init_info),
      .i_replay_timeout   (replay_timeout),
      .i_replay_limit     (replay_limit),
      .o_retrain_req      (retry_retrain_req),
      .o_proto_err        (retry_proto_err),
      .o_evt_crc_err      (evt_crc_err),
      .o_evt_nak_sent     (evt_nak_sent),
      .o_evt_nak_rcvd     (evt_nak_rcvd),
      .o_evt_replay       (evt_replay),
      .o_evt_replayed_flit(evt_replayed_flit),
      .o_evt_timeout      (evt_timeout),
      .o_evt_lost_flits   (evt_lost_flits)
  );

  // Link control
  mh_lctl u_lctl (
      .i_clk         (i_lnk_clk),
      .i_rst_n       (lnk_rst_n),
      .o_phy_link_en (phy_link_en),
      .i_phy_link_up (i_phy_link_up),
      .i_phy_rx_data (i_phy_rx_data),
      .i_phy_rx_valid(i_phy_rx_valid),
      .o_rx_word     (rx_word),
      .o_rx_valid    (rx_valid),
      .o_link_active (link_active),
      .o_send_init   (send_init),
      .o_init_fresh  (init_fresh),
      .o_init_cleaned(init_cleaned),
      .o_clean       (link_clean),
      .o_replay_req  (replay_req),
      .o_replay_seq  (replay_seq),
      .i_rx_good     (rx_good),
      .i_rx_init     (rx_init),
      .i_rx_init_info(rx_init_info),
      .i_retrain_req (retry_retrain_req),
      .i_proto_err   ({pack_proto_err, retry_proto_err}),
      .i_link_en     (link_en),
      .i_sw_retrain  (sw_retrain),
      .o_state       (link_state),
      .o_evt_retrain (evt_retrain),
      .i_ratio_pend  (pend_valid),
      .o_hold        (drain_hold),
      .i_drained     (drained),
      .o_switch      (ratio_switch),
      .i_switch_done (switch_done),
      .i_xing_run    (xing_run)
  );

  // Latency probe
  mh_probe #(
      .STAMP_BITS(mh_regs_pkg::PROBE_STAMP_BITS),
      .FRAC_BITS (mh_regs_pkg::PROBE_FRAC_BITS)
  ) u_probe (
      .i_clk       (i_lnk_clk),
      .i_rst_n     (lnk_rst_n),
      .i_sync      (i_lnk_sync),
      .i_act_p     (act_p),
      .i_act_q     (act_q),
      .i_arm       (probe_arm),
      .i_channel   (probe_channel),
      .i_class     (probe_class),
      .i_txs_ok    (tx_slot_ok),
      .i_txs       (tx_slot_rd),
      .i_body_valid(body_valid),
      .i_body_ready(body_ready),
      .i_body      (body),
      .i_rx_accept (rx_accept),
      .i_rx_body   (mh_body_t'(rx_word[BODY_BITS-1:0])),
      .i_clean     (link_clean),
      .o_tx_done   (probe_tx_done),
      .o_tx_time   (probe_tx_time),
      .o_rx_done   (probe_rx_done),
      .o_rx_time   (probe_rx_time)
  );

  // Registers
  mh_regs u_regs (
      .i_apb_clk          (i_apb_clk),
      .i_apb_rst_n        (i_apb_rst_n),
      .i_lnk_clk          (i_lnk_clk),
      .i_lnk_rst_n        (lnk_rst_n),
      .i_lnk_stop         (lnk_stop),
      .i_psel             (i_apb_psel),
      .i_penable          (i_apb_penable),
      .i_pwrite           (i_apb_pwrite),
      .i_paddr            (i_apb_paddr),
      .i_pwdata           (i_apb_pwdata),
      .i_pstrb            (i_apb_pstrb),
      .i_pprot            (i_apb_pprot),
      .o_prdata           (o_apb_prdata),
      .o_pready           (o_apb_pready),
      .o_pslverr          (o_apb_pslverr),
      .o_irq              (o_irq),
      .o_link_en          (link_en),
      .o_sw_retrain       (sw_retrain),
      .o_ch_en            (ch_en),
      .o_weight           (weight),
      .o_ll_en            (ll_en),
      .o_ll_class         (ll_class),
      .o_replay_timeout   (replay_timeout),
      .o_replay_limit     (replay_limit),
      .o_pend_valid       (pend_valid),
      .o_pend_p           (pend_p),
      .o_pend_q           (pend_q),
      .i_switch_done      (switch_done),
      .i_link_state       (link_state),
      .i_phy_link_up      (i_phy_link_up),
      .i_locked           (seq_locked),
      .i_xing_run         (xing_run),
      .i_act_p            (act_p),
      .i_act_q            (act_q),
      .i_tx_lat           (tx_lat),
      .i_rx_lat           (rx_lat),
      .i_rem_cred         (rem_cred),
      .o_probe_arm        (probe_arm),
      .o_probe_channel    (probe_channel),
      .o_probe_class      (probe_class),
      .i_probe_tx_done    (probe_tx_done),
      .i_probe_tx_time    (probe_tx_time),
      .i_probe_rx_done    (probe_rx_done),
      .i_probe_rx_time    (probe_rx_time),
      .i_evt_crc_err      (evt_crc_err),
      .i_evt_nak_sent     (evt_nak_sent),
      .i_evt_nak_rcvd     (evt_nak_rcvd),
      .i_evt_replay       (evt_replay),
      .i_evt_replayed_flit(evt_replayed_flit),
      .i_evt_timeout      (evt_timeout),
      .i_evt_retrain      (evt_retrain),
      .i_evt_sync_err     (sync_err),
      .i_evt_proto_err    ({pack_proto_err, retry_proto_err}),
      .i_evt_null_drop    (pack_null_drop),
      .i_evt_lost_flits   (evt_lost_flits),
      .i_evt_lost_msg     ({unpack_lost_msg, pack_lost_msg}),
      .i_evt_replay_limit (retry_retrain_req)
  );

  // Gate the PHY and clock generator outputs from the first edge of a link
  // reset until the link logic leaves it. The word is zero whenever its valid
  // is low, so the PHY never sees state that was not reset. o_ratio_load is
  // held low inside mh_rseq, and o_irq inside mh_regs_file.
  assign o_phy_tx_valid = tx_valid && lnk_out_en;
  assign o_phy_tx_data  = o_phy_tx_valid ? tx_word : '0;
  assign o_phy_link_en  = phy_link_en && lnk_out_en;
  assign o_ratio_p      = lnk_out_en ? ratio_p : '0;
  assign o_ratio_q      = lnk_out_en ? ratio_q : '0;

`ifndef SYNTHESIS
  // Credit counts of the units, by channel
  logic [CHANNELS-1:0][31:0] own_buffer_claims;
  logic [CHANNELS-1:0][31:0] txq_claims;
  logic [CHANNELS-1:0][31:0] rxo_claims;
  logic [CHANNELS-1:0][LCRED_BITS-1:0] txq_credit_fab;
  logic [CHANNELS-1:0][31:0] rxo_fill_fab;

  assign txq_credit_fab[CH_MSG] = u_chan_msg.txq_credit_now;
  assign txq_credit_fab[CH_STR] = u_chan_str.txq_credit_now;
  assign rxo_fill_fab[CH_MSG]   = 32'(u_chan_msg.rx_fill);
  assign rxo_fill_fab[CH_STR]   = 32'(u_chan_str.rx_fill);

  // From a fabric reset until the link side has stopped the crossings, or the
  // fabric half has joined a run again
  logic fab_reset_unseen_r;

  always_ff @(posedge i_lnk_clk) begin
    if (!lnk_rst_n) begin
      fab_reset_unseen_r <= 1'b0;
    end else if (!i_fab_rst_n) begin
      fab_reset_unseen_r <= 1'b1;
    end else if (!xing_run || fab_run) begin
      fab_reset_unseen_r <= 1'b0;
    end
  end

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_assert
    // Credits owed to the far die plus what the own receive buffer holds,
    // counting a partly received message, which was paid for at its start
    assign own_buffer_claims[ch] = 32'(u_pack.owed_r[ch]) +
        32'(u_unpack.g_ch[ch].u_rxbuf.messages_r) +
        32'(u_unpack.g_ch[ch].u_rxbuf.fill_r != u_unpack.g_ch[ch].u_rxbuf.complete_r);

    // Transmit-queue credit that the fabric side holds plus the messages queued
    assign txq_claims[ch] = 32'(txq_credit_fab[ch]) + 32'(u_pack.g_txq[ch].u_txq.messages_r);

    // Fabric-side receive credit that the link side holds plus the messages held
    assign rxo_claims[ch] = 32'(u_unpack.rxo_credit[ch]) + rxo_fill_fab[ch];

    // Remote credits
    a_remote_credit_max :
    assert property (@(posedge i_lnk_clk) disable iff (!lnk_rst_n) 32'(rem_cred[ch]) <= RX_CREDITS)
    else $error("remote credits above the far receive buffer");
    a_remote_return_max :
    assert property (@(posedge i_lnk_clk) disable iff (!lnk_rst_n)
        rx_accept |-> 32'(u_pack.remote_sum[ch]) <= RX_CREDITS)
    else $error("far die returned more credits than its receive buffer holds");
    a_own_buffer_claims :
    assert property (@(posedge i_lnk_clk) disable iff (!lnk_rst_n)
        own_buffer_claims[ch] <= RX_CREDITS)
    else $error("credits owed and messages held exceed the receive buffer");

    // Local credits, sampled where the spender reads them
    a_txq_credit_max :
    assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n || !lnk_rst_n)
        rx_slot_ok[ch] |-> txq_claims[ch] <= TXQ_CREDITS)
    else $error("transmit-queue credit and queued messages exceed the queue");
    a_rxo_credit_max :
    assert property (@(posedge i_lnk_clk) disable iff (!lnk_rst_n || !i_fab_rst_n)
        rxo_claims[ch] <= RXO_MSGS)
    else $error("fabric-side receive credit and held messages exceed the buffer");

    // Every crossing read finds the slot written for its index, so no slot
    // was overwritten before its read or read before its write. The link side
    // reads on while a link reset closes the fabric half, and until a fabric
    // reset reaches it through the synchronizer, so those windows are left out.
    a_tx_read_paired :
    assert property (@(posedge i_lnk_clk)
        disable iff (!lnk_rst_n || !i_fab_rst_n || lnk_stop || fab_reset_unseen_r)
        tx_rd_en |-> tx_slot_ok[ch])
    else $error("transmit crossing read missed its paired write");

    // After a sync error the link side stops writing at once and the fabric
    // half reads on for a few edges until the stop reaches it. Those reads
    // find no slot for their index and are dropped by the tag check, so the
    // receive check covers only reads while the link side runs the crossings.
    // A stale slot taken in that window is caught by the crossing's own
    // freshness check.
    a_rx_read_paired :
    assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n || !lnk_rst_n || !xing_run)
        fab_rd_en |-> rx_slot_ok[ch])
    else $error("receive crossing read missed its paired write");
  end

  // No transmit port accepts while the link logic is in reset
  a_no_accept_link_reset :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      ((i_msg_tx_valid && o_msg_tx_ready) || (i_axis_tx_tvalid && o_axis_tx_tready)) |-> lnk_rst_n)
  else $error("transmit port accepted while the link logic was in reset");

  // Link-domain control outputs are quiet from the first edge of a link reset
  // until the link logic has left reset
  a_lnk_outputs_quiet :
  assert property (@(posedge i_lnk_clk) lnk_stop |=> !o_phy_tx_valid && !o_phy_link_en && !o_irq
      && !o_ratio_load);

`endif

endmodule
