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
    output logic     o_window_stall,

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
    input  logic     [FLIT_BITS-1:0] i_rx_word,
    input  logic                     i_rx_valid,
    output logic                     o_rx_accept,
    output logic                     o_rx_good,
    output logic                     o_rx_init,
    output mh_init_t                 o_rx_init_info,

    // Configuration
    input logic [REPLAY_TIMEOUT_BITS-1:0] i_replay_timeout,
    input logic [  REPLAY_LIMIT_BITS-1:0] i_replay_limit,

    // Status and events
    output logic              o_retrain_req,
    output logic              o_proto_err,
    output logic              o_evt_crc_err,
    output logic              o_evt_nak_sent,
    output logic              o_evt_nak_rcvd,
    output logic              o_evt_replay,
    output logic              o_evt_replayed_flit,
    output logic              o_evt_timeout,
    output logic [SEQ_BITS:0] o_evt_lost_flits
);

  localparam int unsigned RHDR_BITS = $bits(mh_rhdr_t);
  localparam int unsigned FMT_SUM_BITS = $clog2(2 * FLIT_SLOTS + 1);
  localparam logic [REPLAY_TIMEOUT_BITS-1:0] TIMEOUT_DEFAULT = REPLAY_TIMEOUT_BITS'(256);
  localparam logic [SEQ_BITS-1:0] SEQ_ONE = SEQ_BITS'(1);
  localparam logic [SEQ_BITS-1:0] SEQ_LAST = '1;

  // Sequence state
  logic     [           SEQ_BITS-1:0] next_seq_r;
  logic     [           SEQ_BITS-1:0] next_seq_nxt;
  logic     [           SEQ_BITS-1:0] acked_r;
  logic     [           SEQ_BITS-1:0] acked_nxt;
  logic     [           SEQ_BITS-1:0] exp_r;
  logic     [           SEQ_BITS-1:0] exp_nxt;
  logic                               episode_r;
  logic                               episode_nxt;
  logic                               nak_pend_r;
  logic                               nak_pend_nxt;
  logic     [           SEQ_BITS-1:0] outstanding;
  logic                               window_full;
  logic                               ack_may_move;

  // Replay state
  logic                               replay_r;
  logic                               replay_nxt;
  logic     [           SEQ_BITS-1:0] replay_ptr_r;
  logic     [           SEQ_BITS-1:0] replay_ptr_nxt;
  logic                               replay_data_r;
  logic                               replay_data_nxt;
  logic     [           SEQ_BITS-1:0] replay_seq_r;
  logic     [           SEQ_BITS-1:0] replay_seq_nxt;
  logic     [REPLAY_TIMEOUT_BITS-1:0] timer_r;
  logic     [REPLAY_TIMEOUT_BITS-1:0] timer_nxt;
  logic     [  REPLAY_LIMIT_BITS-1:0] replay_count_r;
  logic     [  REPLAY_LIMIT_BITS-1:0] replay_count_nxt;

  // Receive decode
  // The payload fields of the header are decoded in mh_pack and mh_unpack.
  /* verilator lint_off UNUSEDSIGNAL */
  mh_hdr_t                            rx_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [           CRC_BITS-1:0] rx_crc;
  logic                               rx_crc_ok;
  logic                               rx_bad_crc;
  logic                               rx_good;
  logic                               rx_is_nul;
  logic                               rx_is_init;
  logic     [       FMT_SUM_BITS-1:0] rx_slot_sum;
  logic                               rx_is_seqd;
  logic                               rx_rsvd;
  logic                               rx_check;
  logic     [           SEQ_BITS-1:0] rx_seq_dist;
  logic                               rx_gap;
  logic                               rx_in_order;
  logic                               rx_loss;
  logic     [           SEQ_BITS-1:0] rx_ack_dist;
  logic                               rx_ack_ok;
  logic                               rx_ack_err;
  logic                               rx_ack_apply;
  logic                               rx_nak;

  // Replay triggers
  logic     [           SEQ_BITS-1:0] req_ack;
  logic                               req_ok;
  logic                               req_err;
  logic                               ack_moved;
  logic     [REPLAY_TIMEOUT_BITS-1:0] timeout_limit;
  logic                               timeout_fire;
  logic                               timeout_started;
  logic                               trigger;
  logic     [           SEQ_BITS-1:0] trigger_start;
  logic                               replay_start;
  logic     [  REPLAY_LIMIT_BITS-1:0] count_base;
  logic                               limit_hit;

  // Replay reads
  logic                               tx_open;
  logic     [           SEQ_BITS-1:0] ptr_dist;
  logic     [           SEQ_BITS-1:0] read_seq;
  logic                               read_issue;
  logic                               ram_en;
  logic                               ram_we;
  logic     [           SEQ_BITS-1:0] ram_addr;
  logic     [        REPLAY_BITS-1:0] ram_wdata;
  logic     [        REPLAY_BITS-1:0] ram_rdata;
  mh_rhdr_t                           body_rhdr;
  mh_rhdr_t                           ram_rhdr;

  // Transmit word
  logic                               body_take;
  logic                               send_replay;
  logic                               nak_sent;
  logic     [           SEQ_BITS-1:0] nul_seq;
  mh_init_t                           tx_init;
  mh_hdr_t                            tx_hdr;
  logic     [       PAYLOAD_BITS-1:0] tx_payload;
  logic     [           CRC_BITS-1:0] tx_crc;
  logic                               tx_valid_nxt;
  logic     [          FLIT_BITS-1:0] tx_word_r;
  logic                               tx_valid_r;

  // Event registers
  logic                               evt_crc_err_r;
  logic                               evt_nak_sent_r;
  logic                               evt_nak_rcvd_r;
  logic                               evt_replay_r;
  logic                               evt_replayed_flit_r;
  logic                               evt_timeout_r;
  logic     [             SEQ_BITS:0] evt_lost_flits_r;
  logic                               proto_err_r;
  logic                               retrain_req_r;

  assign outstanding = next_seq_r - acked_r - SEQ_ONE;
  assign window_full = outstanding == SEQ_BITS'(REPLAY_WINDOW);
  assign tx_open     = i_link_active & ~i_send_init;

  // Check the received word
  mh_crc32 u_rx_crc (
      .i_data(i_rx_word[BODY_BITS-1:0]),
      .o_crc (rx_crc)
  );

  assign rx_hdr         = mh_hdr_t'(i_rx_word[HDR_BITS-1:0]);
  assign rx_crc_ok      = rx_crc == i_rx_word[BODY_BITS+:CRC_BITS];
  assign rx_bad_crc     = i_rx_valid & ~rx_crc_ok;
  assign rx_good        = i_rx_valid & rx_crc_ok;
  assign rx_is_nul      = {rx_hdr.n0, rx_hdr.n1} == FMT_NUL;
  assign rx_is_init     = {rx_hdr.n0, rx_hdr.n1} == FMT_INIT;
  assign rx_slot_sum    = FMT_SUM_BITS'(rx_hdr.n0) + FMT_SUM_BITS'(rx_hdr.n1);
  assign rx_is_seqd     = rx_slot_sum <= FMT_SUM_BITS'(FLIT_SLOTS);
  assign rx_rsvd        = rx_good & ~rx_is_nul & ~rx_is_init & ~rx_is_seqd;

  assign o_rx_good      = rx_good & (rx_is_nul | rx_is_seqd);
  assign o_rx_init      = rx_good & rx_is_init;
  assign o_rx_init_info = mh_init_t'(i_rx_word[HDR_BITS+:BEAT_BITS]);

  // Keep the accept shallow because it gates the receive buffer writes
  assign o_rx_accept    = rx_good & rx_is_seqd & (rx_hdr.seq == exp_r) & i_link_active;

  // Classify sequence numbers, gap ahead or duplicate behind
  assign rx_check       = o_rx_good & i_link_active;
  assign rx_seq_dist    = rx_hdr.seq - exp_r;
  assign rx_gap         = rx_check & (rx_seq_dist != '0) & ~rx_seq_dist[SEQ_BITS-1];
  assign rx_loss        = (rx_bad_crc & i_link_active) | rx_gap;

  // Mark a good word at exp, which ends the episode. The sender puts exp in a word after
  // a lost flit only once it replays from there, so no loss is NAKed twice.
  assign rx_in_order    = rx_check & (rx_seq_dist == '0);

  // Apply ack and nak of every good flit
  assign rx_ack_dist    = rx_hdr.ack - acked_r;
  assign rx_ack_ok      = rx_ack_dist <= outstanding;
  assign rx_ack_err     = rx_check & ~rx_ack_ok;
  assign rx_ack_apply   = rx_check & rx_ack_ok & ~i_replay_req & ~i_clean;
  assign rx_nak         = rx_ack_apply & rx_hdr.nak;

  // Check the bring-up replay point against the window
  assign req_ack        = i_replay_seq - SEQ_ONE;
  assign req_ok         = (req_ack - acked_r) <= outstanding;
  assign req_err        = i_replay_req & ~i_clean & ~req_ok;

  always_comb begin
    acked_nxt = acked_r;
    if (i_clean) begin
      acked_nxt = SEQ_LAST;
    end else if (i_replay_req) begin
      if (req_ok) begin
        acked_nxt = req_ack;
      end
    end else if (rx_ack_apply) begin
      acked_nxt = rx_hdr.ack;
    end
  end

  assign ack_moved = acked_nxt != acked_r;

  // Time out the oldest outstanding flit
  assign timeout_limit = (i_replay_timeout == '0) ? TIMEOUT_DEFAULT : i_replay_timeout;
  assign timeout_fire = i_link_active & ~replay_r & (outstanding != '0) & ~ack_moved &
      (timer_r >= timeout_limit);

  // Pick the replay start, bring-up request first
  always_comb begin
    trigger       = 1'b0;
    trigger_start = next_seq_r;
    if (i_clean) begin
      trigger = 1'b0;
    end else if (i_replay_req) begin
      trigger       = req_ok;
      trigger_start = i_replay_seq;
    end else if (rx_nak) begin
      trigger       = 1'b1;
      trigger_start = rx_hdr.ack + SEQ_ONE;
    end else if (timeout_fire) begin
      trigger       = 1'b1;
      trigger_start = acked_r + SEQ_ONE;
    end
  end

  assign replay_start = trigger & (trigger_start != next_seq_r);

  // Count a timeout only where it, and no NAK or bring-up request, starts the replay
  assign timeout_started = timeout_fire & ~i_replay_req & ~rx_nak;

  // Count replays without ack progress
  assign count_base = ack_moved ? '0 : replay_count_r;
  assign limit_hit = replay_start & ~i_replay_req & (count_base >= i_replay_limit);

  always_comb begin
    replay_count_nxt = count_base;
    if (i_clean || i_replay_req) begin
      replay_count_nxt = '0;
    end else if (replay_start && count_base != '1) begin
      replay_count_nxt = count_base + 1'b1;
    end
  end

  always_comb begin
    timer_nxt = timer_r + 1'b1;
    if (i_clean || ack_moved || trigger || replay_r || !i_link_active || outstanding == '0) begin
      timer_nxt = '0;
    end else if (timer_r == '1) begin
      timer_nxt = timer_r;
    end
  end

  // Skip flits acknowledged while the replay runs
  assign ptr_dist   = replay_ptr_r - acked_r - SEQ_ONE;
  assign read_seq   = (ptr_dist > outstanding) ? acked_r + SEQ_ONE : replay_ptr_r;
  assign read_issue = replay_r & tx_open & (read_seq != next_seq_r);

  // Advance the replay, pausing while the link is closed
  always_comb begin
    replay_nxt      = replay_r;
    replay_ptr_nxt  = replay_ptr_r;
    replay_data_nxt = 1'b0;
    replay_seq_nxt  = read_seq;
    if (i_clean) begin
      replay_nxt = 1'b0;
    end else if (trigger) begin
      replay_nxt     = replay_start;
      replay_ptr_nxt = trigger_start;
    end else if (!tx_open) begin
      if (replay_data_r) begin
        replay_ptr_nxt = replay_seq_r;
      end
    end else begin
      replay_nxt      = read_issue;
      replay_data_nxt = read_issue;
      if (read_issue) begin
        replay_ptr_nxt = read_seq + SEQ_ONE;
      end
    end
  end

  // Store new flits by sequence number
  assign body_rhdr = '{
          scode: i_body.hdr.scode,
          cred1: i_body.hdr.cred1,
          cred0: i_body.hdr.cred0,
          ends: i_body.hdr.ends,
          n0: i_body.hdr.n0,
          n1: i_body.hdr.n1
      };

  assign ram_we = body_take;
  assign ram_en = body_take | read_issue;
  assign ram_addr = body_take ? next_seq_r : read_seq;
  assign ram_wdata = {i_body.beats, body_rhdr};

  mh_ram_sp #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH(REPLAY_BITS)
  ) u_replay_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  assign ram_rhdr = mh_rhdr_t'(ram_rdata[RHDR_BITS-1:0]);

  // Hold new flits in the cycle of a bring-up request, whose replay must go out first
  assign o_body_ready = tx_open & ~i_clean & ~i_replay_req & ~replay_r & ~window_full;

  // Choose the next word, INIT first
  assign body_take = i_body_valid & o_body_ready;
  assign send_replay = tx_open & replay_data_r;
  assign nak_sent = tx_open & nak_pend_r;

  // Tell the packer that the window stays full in the next cycle, so that it builds no body
  // that would wait there. The ack is compared before the CRC check to keep the path short,
  // so a corrupted word can only cause a body to be built too early.
  assign ack_may_move = i_clean | i_replay_req | (i_rx_valid & (rx_hdr.ack != acked_r));
  assign o_window_stall = ~ack_may_move &
      (window_full | ((outstanding == SEQ_BITS'(REPLAY_WINDOW - 1)) & body_take));

  // Promise the seq of the next sequenced flit, which a bring-up request resets
  always_comb begin
    nul_seq = next_seq_r;
    if (i_replay_req) begin
      nul_seq = i_replay_seq;
    end else if (replay_r) begin
      nul_seq = read_seq;
    end
  end

  assign tx_valid_nxt = i_send_init | i_link_active;

  assign tx_init = '{
          rsvd: '0,
          cleaned: i_init_cleaned,
          fresh: i_init_fresh,
          rsvd_lo: '0,
          exp_seq: exp_r
      };

  always_comb begin
    tx_hdr     = '0;
    tx_payload = '0;
    if (i_send_init) begin
      {tx_hdr.n0, tx_hdr.n1} = FMT_INIT;
      tx_payload[BEAT_BITS-1:0] = tx_init;
    end else begin
      if (send_replay) begin
        tx_hdr.scode = ram_rhdr.scode;
        tx_hdr.cred1 = ram_rhdr.cred1;
        tx_hdr.cred0 = ram_rhdr.cred0;
        tx_hdr.ends  = ram_rhdr.ends;
        tx_hdr.seq   = replay_seq_r;
        tx_hdr.n0    = ram_rhdr.n0;
        tx_hdr.n1    = ram_rhdr.n1;
        tx_payload   = ram_rdata[REPLAY_BITS-1:RHDR_BITS];
      end else if (body_take) begin
        tx_hdr     = i_body.hdr;
        tx_hdr.seq = next_seq_r;
        tx_payload = PAYLOAD_BITS'(i_body.beats);
      end else begin
        {tx_hdr.n0, tx_hdr.n1} = FMT_NUL;
        tx_hdr.seq = nul_seq;
      end
      tx_hdr.ack = exp_r - SEQ_ONE;
      tx_hdr.nak = nak_pend_r;
    end
  end

  mh_crc32 u_tx_crc (
      .i_data({tx_payload, tx_hdr}),
      .o_crc (tx_crc)
  );

  // Update receive state, closing an episode on a good word at exp
  always_comb begin
    exp_nxt      = exp_r;
    episode_nxt  = episode_r;
    nak_pend_nxt = nak_pend_r & ~nak_sent;
    if (i_clean || !i_link_active) begin
      episode_nxt  = 1'b0;
      nak_pend_nxt = 1'b0;
      if (i_clean) begin
        exp_nxt = '0;
      end
    end else if (rx_in_order) begin
      if (o_rx_accept) begin
        exp_nxt = exp_r + SEQ_ONE;
      end
      episode_nxt  = 1'b0;
      nak_pend_nxt = 1'b0;
    end else if (rx_loss) begin
      episode_nxt = 1'b1;
      if (!episode_r) begin
        nak_pend_nxt = 1'b1;
      end
    end
  end

  always_comb begin
    next_seq_nxt = next_seq_r;
    if (i_clean) begin
      next_seq_nxt = '0;
    end else if (body_take) begin
      next_seq_nxt = next_seq_r + SEQ_ONE;
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_seq_r     <= '0;
      acked_r        <= SEQ_LAST;
      exp_r          <= '0;
      episode_r      <= 1'b0;
      nak_pend_r     <= 1'b0;
      replay_r       <= 1'b0;
      replay_ptr_r   <= '0;
      replay_data_r  <= 1'b0;
      replay_seq_r   <= '0;
      timer_r        <= '0;
      replay_count_r <= '0;
      tx_valid_r     <= 1'b0;
    end else begin
      next_seq_r     <= next_seq_nxt;
      acked_r        <= acked_nxt;
      exp_r          <= exp_nxt;
      episode_r      <= episode_nxt;
      nak_pend_r     <= nak_pend_nxt;
      replay_r       <= replay_nxt;
      replay_ptr_r   <= replay_ptr_nxt;
      replay_data_r  <= replay_data_nxt;
      replay_seq_r   <= replay_seq_nxt;
      timer_r        <= timer_nxt;
      replay_count_r <= replay_count_nxt;
      tx_valid_r     <= tx_valid_nxt;
    end
  end

  // Load the word only when one is sent
  always_ff @(posedge i_clk) begin
    if (tx_valid_nxt) begin
      tx_word_r <= {tx_crc, tx_payload, tx_hdr};
    end
  end

  assign o_tx_word  = tx_word_r;
  assign o_tx_valid = tx_valid_r;

  // Register events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_crc_err_r       <= 1'b0;
      evt_nak_sent_r      <= 1'b0;
      evt_nak_rcvd_r      <= 1'b0;
      evt_replay_r        <= 1'b0;
      evt_replayed_flit_r <= 1'b0;
      evt_timeout_r       <= 1'b0;
      evt_lost_flits_r    <= '0;
      proto_err_r         <= 1'b0;
      retrain_req_r       <= 1'b0;
    end else begin
      evt_crc_err_r       <= rx_bad_crc;
      evt_nak_sent_r      <= nak_sent;
      evt_nak_rcvd_r      <= rx_nak;
      evt_replay_r        <= replay_start;
      evt_replayed_flit_r <= send_replay;
      evt_timeout_r       <= timeout_started;
      evt_lost_flits_r    <= i_clean ? {1'b0, outstanding} : '0;
      proto_err_r         <= rx_rsvd | rx_ack_err | req_err;
      retrain_req_r       <= limit_hit;
    end
  end

  assign o_evt_crc_err       = evt_crc_err_r;
  assign o_evt_nak_sent      = evt_nak_sent_r;
  assign o_evt_nak_rcvd      = evt_nak_rcvd_r;
  assign o_evt_replay        = evt_replay_r;
  assign o_evt_replayed_flit = evt_replayed_flit_r;
  assign o_evt_timeout       = evt_timeout_r;
  assign o_evt_lost_flits    = evt_lost_flits_r;
  assign o_proto_err         = proto_err_r;
  assign o_retrain_req       = retrain_req_r;

`ifndef SYNTHESIS
  // Transmit window and replay reads
  a_window_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_take |-> !window_full);

  a_window_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_window_stall |=> window_full);

  a_replay_ptr_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_issue |-> (read_seq - acked_r - SEQ_ONE) < outstanding);

  // Receive checks
  a_accept_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_accept |-> rx_in_order);

  a_accept_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rx_accept |-> i_rx_valid && rx_crc_ok && rx_is_seqd && rx_hdr.seq == exp_r);

  // Replay exclusion
  a_no_body_in_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_r |-> !o_body_ready);

  a_replay_data_in_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_data_r |-> replay_r);

  a_ram_single_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_we && read_issue));

  // Timer held at zero through a replay
  a_timer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_r |-> timer_r == '0);

  a_timeout_replays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_timeout |-> o_evt_replay);

  // One NAK per episode, none off the active link
  a_nak_in_episode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nak_pend_r |-> episode_r);

  a_episode_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_link_active |=> !episode_r && !nak_pend_r);

  // Link control inputs
  a_clean_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clean |-> !i_link_active);

  // Body hand-over
  a_body_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_body_valid && !o_body_ready && !i_clean |=> i_body_valid && $stable(
      i_body
  ));

`endif

endmodule
