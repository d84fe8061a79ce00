// Test plan cover points

// Several checker modules share this file, and a checker sees only the bits it needs.
/* verilator lint_off DECLFILENAME */

// Write the coverage file at the end of simulation
module mh_cov_dump;
  import "DPI-C" function void mh_cov_write();
  final mh_cov_write();
endmodule

// Two-die top, fabric ports, resets and cross-unit corners
module mh_cov_top (
    input logic       i_lnk_clk,
    input logic       i_fab_clk,
    input logic       i_apb_clk,
    input logic       i_lnk_rst_n,
    input logic       i_fab_rst_n,
    input logic       i_apb_rst_n,
    input logic       i_msg_tx_valid,
    input logic       i_msg_tx_ready,
    input logic [1:0] i_msg_tx_len,
    input logic [2:0] i_msg_tx_class,
    input logic       i_msg_rx_valid,
    input logic       i_msg_rx_ready,
    input logic       i_axis_tx_valid,
    input logic       i_axis_tx_ready,
    input logic [3:0] i_axis_tx_keep,
    input logic       i_axis_tx_last,
    input logic       i_axis_rx_valid,
    input logic       i_axis_rx_ready,
    input logic       i_apb_psel,
    input logic       i_phy_link_up,
    input logic       i_link_active,
    input logic       i_xing_run,
    input logic       i_drain_hold,
    input logic [1:0] i_ch_en,
    input logic       i_ll_en,
    input logic [2:0] i_ll_class,
    input logic [5:0] i_act_p,
    input logic [5:0] i_act_q,
    input logic [6:0] i_rem_cred_msg,
    input logic [6:0] i_rem_cred_str,
    input logic       i_replayed_flit,
    input logic       i_crc_err,
    input logic [1:0] i_open_msg
);

  logic msg_take;
  logic axis_take;
  logic credit_out;

  assign msg_take   = i_msg_tx_valid && i_msg_tx_ready;
  assign axis_take  = i_axis_tx_valid && i_axis_tx_ready;
  assign credit_out = (i_rem_cred_msg == '0) || (i_rem_cred_str == '0);

  // Message lengths
  c_msg_len1 :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) msg_take && i_msg_tx_len == 2'd0);
  c_msg_len4 :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) msg_take && i_msg_tx_len == 2'd3);

  // Stream granules and null transfers
  c_axis_sparse_keep :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      axis_take && ((i_axis_tx_keep & (i_axis_tx_keep + 4'd1)) != '0));
  c_axis_null_last :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      axis_take && i_axis_tx_keep == '0 && i_axis_tx_last);
  c_axis_null_drop :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      axis_take && i_axis_tx_keep == '0 && !i_axis_tx_last);

  // Receive backpressure
  c_msg_rx_stall :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      i_msg_rx_valid && !i_msg_rx_ready);
  c_axis_rx_stall :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      i_axis_rx_valid && !i_axis_rx_ready);

  // Transmit ready held low by the queue credits alone
  c_msg_tx_credit_stall :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      i_msg_tx_valid && !i_msg_tx_ready && i_xing_run && i_ch_en[0] && !i_drain_hold);

  // Low-latency class taken
  c_low_latency_take :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      msg_take && i_ll_en && i_msg_tx_class == i_ll_class);

  // Ratios in use
  c_ratio_7_8 :
  cover property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      i_xing_run && i_act_p == 6'd7 && i_act_q == 6'd8);
  c_ratio_1_4 :
  cover property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      i_xing_run && i_act_p == 6'd1 && i_act_q == 6'd4);
  c_ratio_q32 :
  cover property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n) i_xing_run && i_act_q == 6'd32);

  // Remote credits exhausted, and at q = 31
  c_credits_out :
  cover property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n) i_link_active && credit_out);
  c_credits_out_q31 :
  cover property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      i_link_active && credit_out && i_act_q == 6'd31);

  // Ratio change
  c_ratio_change_replay :
  cover property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n) i_drain_hold && i_replayed_flit);

  // CRC error while a message is half received
  c_crc_err_open_msg :
  cover property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      i_link_active && i_crc_err && (i_open_msg != '0));

  // PHY link drop while active
  c_link_drop :
  cover property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n) i_link_active && !i_phy_link_up);

  // One domain reset alone
  c_link_reset_alone :
  cover property (@(posedge i_lnk_clk) $past(i_link_active) && !i_lnk_rst_n && i_fab_rst_n);
  c_fab_reset_alone :
  cover property (@(posedge i_fab_clk) !i_fab_rst_n && i_lnk_rst_n && i_link_active);
  c_apb_reset_alone :
  cover property (@(posedge i_apb_clk) !i_apb_rst_n && i_lnk_rst_n && i_link_active);

  // Access in the first cycle after a reset
  c_msg_valid_after_fab_reset :
  cover property (@(posedge i_fab_clk) $past(!i_fab_rst_n) && i_fab_rst_n && i_msg_tx_valid);
  c_apb_access_after_apb_reset :
  cover property (@(posedge i_apb_clk) $past(!i_apb_rst_n) && i_apb_rst_n && i_apb_psel);
  c_apb_access_in_link_reset :
  cover property (@(posedge i_apb_clk) disable iff (!i_apb_rst_n) i_apb_psel && !i_lnk_rst_n);

endmodule

// Retry unit
module mh_cov_retry (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_crc_err,
    input logic i_nak_sent,
    input logic i_rx_nak,
    input logic i_timeout_fire,
    input logic i_replay_start,
    input logic i_dup,
    input logic i_gap,
    input logic i_window_full,
    input logic i_seq_wrap,
    input logic i_rsvd,
    input logic i_ack_err,
    input logic i_limit_hit,
    input logic i_lost_flits
);

  c_crc_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_crc_err);
  c_nak_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_nak_sent);
  c_nak_replay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_nak && i_replay_start);
  c_timeout_replay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_timeout_fire && !i_rx_nak && i_replay_start);
  c_nak_with_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout_fire && i_rx_nak);
  c_duplicate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dup);
  c_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_gap);
  c_window_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_window_full);
  c_seq_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_seq_wrap);
  c_reserved_fmt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rsvd);
  c_ack_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_err);
  c_replay_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_limit_hit);
  c_lost_flits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lost_flits);

endmodule

// Link control
module mh_cov_lctl (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,
    input logic i_rx_init,
    input logic i_init_cleaned,
    input logic i_clean,
    input logic i_replay_req,
    input logic i_sw_retrain,
    input logic i_proto_err,
    input logic i_retrain,
    input logic i_hold
);

  c_fresh_cleanup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clean);
  c_bringup_replay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_req);
  c_late_init_ignored :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_active && i_rx_init && i_init_cleaned);
  c_init_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_active && i_rx_init && !i_init_cleaned);
  c_sw_retrain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_active && i_sw_retrain);
  c_proto_retrain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_active && i_proto_err);
  c_retrain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_retrain);
  c_ratio_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hold);

endmodule

// Packer and arbiter
module mh_cov_pack (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_body_valid,
    input logic [2:0] i_n0,
    input logic [2:0] i_n1,
    input logic i_proto_err,
    input logic i_null_drop,
    input logic i_lost_msg,
    input logic i_clean,
    input logic [1:0] i_credits_zero,
    input logic [1:0] i_credits_full,
    input logic [1:0] i_start_waiting
);

  logic [1:0] zero_r;
  logic       clean_r;
  logic [1:0] ran_out_r;

  c_full_flit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_body_valid && (i_n0 + i_n1) == 3'd7);
  c_shared_flit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_body_valid && i_n0 != '0 && i_n1 != '0);
  c_credit_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_proto_err);
  c_null_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_null_drop);
  c_lost_msg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lost_msg);

  // Credits spent to zero and held there with a message start waiting. A clean-up also
  // zeroes them, so the cycle before must not be one.
  c_credits_zero_wait_msg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_credits_zero[0] && !i_clean) ##1 (i_credits_zero[0] && i_start_waiting[0]) [*2]);
  c_credits_zero_wait_str :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_credits_zero[1] && !i_clean) ##1 (i_credits_zero[1] && i_start_waiting[1]) [*2]);

  // Mark credits that ran out since the last clean-up
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_r    <= '1;
      clean_r   <= 1'b0;
      ran_out_r <= '0;
    end else begin
      zero_r    <= i_credits_zero;
      clean_r   <= i_clean;
      ran_out_r <= i_clean ? '0 : ran_out_r | (i_credits_zero & ~zero_r & {2{!clean_r}});
    end
  end

  // Remote credits back at their full value after running out. A die holds its full
  // credits soon after every bring-up, so the value alone says little.
  c_credits_full_msg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ran_out_r[0] && i_credits_full[0]);
  c_credits_full_str :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ran_out_r[1] && i_credits_full[1]);

endmodule

module mh_cov_pack_arb (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,
    input logic i_ll_over_share
);

  c_low_latency_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_advance && i_ll_over_share);

endmodule

// Sequencer and crossings
module mh_cov_rseq (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ratio_load,
    input logic i_switch_done,
    input logic i_sync_err
);

  c_ratio_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ratio_load);
  c_switch_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_switch_done);
  c_sync_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sync_err);

endmodule

module mh_cov_xing (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rd_en,
    input logic i_rd_ok
);

  c_stale_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en && !i_rd_ok);

endmodule

// Registers
module mh_cov_regs (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pready,
    input logic i_pslverr
);

  c_pslverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pready && i_pslverr);

endmodule

module mh_cov_regs_file (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_err_clear_hit,
    input logic i_ratio_invalid,
    input logic i_ratio_busy
);

  c_err_set_and_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_err_clear_hit);
  c_ratio_invalid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ratio_invalid);
  c_ratio_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ratio_busy);

endmodule

// Bind the checkers
bind mh_d2d mh_cov_top u_cov_top (
    .i_lnk_clk      (i_lnk_clk),
    .i_fab_clk      (i_fab_clk),
    .i_apb_clk      (i_apb_clk),
    .i_lnk_rst_n    (i_lnk_rst_n),
    .i_fab_rst_n    (i_fab_rst_n),
    .i_apb_rst_n    (i_apb_rst_n),
    .i_msg_tx_valid (i_msg_tx_valid),
    .i_msg_tx_ready (o_msg_tx_ready),
    .i_msg_tx_len   (i_msg_tx_len),
    .i_msg_tx_class (i_msg_tx_data[2:0]),
    .i_msg_rx_valid (o_msg_rx_valid),
    .i_msg_rx_ready (i_msg_rx_ready),
    .i_axis_tx_valid(i_axis_tx_tvalid),
    .i_axis_tx_ready(o_axis_tx_tready),
    .i_axis_tx_keep (i_axis_tx_tkeep),
    .i_axis_tx_last (i_axis_tx_tlast),
    .i_axis_rx_valid(o_axis_rx_tvalid),
    .i_axis_rx_ready(i_axis_rx_tready),
    .i_apb_psel     (i_apb_psel),
    .i_phy_link_up  (i_phy_link_up),
    .i_link_active  (link_active),
    .i_xing_run     (xing_run),
    .i_drain_hold   (drain_hold),
    .i_ch_en        (ch_en),
    .i_ll_en        (ll_en),
    .i_ll_class     (ll_class),
    .i_act_p        (act_p),
    .i_act_q        (act_q),
    .i_rem_cred_msg (rem_cred[CH_MSG]),
    .i_rem_cred_str (rem_cred[CH_STR]),
    .i_replayed_flit(evt_replayed_flit),
    .i_crc_err      (evt_crc_err),
    .i_open_msg     ({
      u_unpack.g_ch[1].u_rxbuf.fill_r != u_unpack.g_ch[1].u_rxbuf.complete_r,
      u_unpack.g_ch[0].u_rxbuf.fill_r != u_unpack.g_ch[0].u_rxbuf.complete_r
    })
);

bind mh_retry mh_cov_retry u_cov_retry (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_crc_err     (o_evt_crc_err),
    .i_nak_sent    (o_evt_nak_sent),
    .i_rx_nak      (rx_nak),
    .i_timeout_fire(timeout_fire),
    .i_replay_start(replay_start),
    .i_dup         (rx_check && rx_seq_dist[SEQ_BITS-1]),
    .i_gap         (rx_gap),
    .i_window_full (window_full),
    .i_seq_wrap    (next_seq_r == SEQ_LAST && next_seq_nxt == '0),
    .i_rsvd        (rx_rsvd),
    .i_ack_err     (rx_ack_err),
    .i_limit_hit   (limit_hit),
    .i_lost_flits  (o_evt_lost_flits != '0)
);

bind mh_lctl mh_cov_lctl u_cov_lctl (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_active      (o_link_active),
    .i_rx_init     (i_rx_init),
    .i_init_cleaned(i_rx_init_info.cleaned),
    .i_clean       (o_clean),
    .i_replay_req  (o_replay_req),
    .i_sw_retrain  (i_sw_retrain),
    .i_proto_err   (i_proto_err != '0),
    .i_retrain     (o_evt_retrain),
    .i_hold        (o_hold)
);

bind mh_pack mh_cov_pack u_cov_pack (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_body_valid   (o_body_valid),
    .i_n0           (o_body.hdr.n0),
    .i_n1           (o_body.hdr.n1),
    .i_proto_err    (o_proto_err),
    .i_null_drop    (o_null_drop),
    .i_lost_msg     (o_lost_msg != '0),
    .i_clean        (i_clean),
    .i_credits_zero ({remote_r[CH_STR] == '0, remote_r[CH_MSG] == '0}),
    .i_credits_full ({
      remote_r[CH_STR] == RCRED_BITS'(RX_CREDITS), remote_r[CH_MSG] == RCRED_BITS'(RX_CREDITS)
    }),
    .i_start_waiting({
      head_beats[CH_STR] != '0 && head_sop[CH_STR][0],
      head_beats[CH_MSG] != '0 && head_sop[CH_MSG][0]
    })
);

bind mh_pack_arb mh_cov_pack_arb u_cov_pack_arb (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_advance      (i_advance),
    .i_ll_over_share(ll_need > share)
);

bind mh_rseq mh_cov_rseq u_cov_rseq (
    .i_clk        (i_lnk_clk),
    .i_rst_n      (i_lnk_rst_n),
    .i_ratio_load (o_ratio_load),
    .i_switch_done(o_switch_done),
    .i_sync_err   (o_sync_err)
);

bind mh_xing mh_cov_xing u_cov_xing (
    .i_clk  (i_rd_clk),
    .i_rst_n(i_rd_rst_n),
    .i_rd_en(i_rd_en),
    .i_rd_ok(o_rd_ok)
);

bind mh_regs mh_cov_regs u_cov_regs (
    .i_clk    (i_apb_clk),
    .i_rst_n  (i_apb_rst_n),
    .i_pready (o_pready),
    .i_pslverr(o_pslverr)
);

bind mh_regs_file mh_cov_regs_file u_cov_regs_file (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_err_clear_hit(wr && sel_err_status && ((err_set & wbits[ERR_BITS-1:0]) != '0)),
    .i_ratio_invalid(ratio_err_set[RATIO_ERR_INVALID]),
    .i_ratio_busy   (ratio_err_set[RATIO_ERR_BUSY])
);

// One dump per build, every adapter and lane build holds at least one of these
bind mh_crc32 mh_cov_dump u_cov_dump ();
bind mh_pack mh_cov_dump u_cov_dump ();
bind mh_regs mh_cov_dump u_cov_dump ();
bind mh_rseq mh_cov_dump u_cov_dump ();
bind mh_lane_tx mh_cov_dump u_cov_dump ();
