// Flit packer

module mh_pack
  import mh_pkg::*;
#(
    // Depth of each transmit queue. The block keeps the default, and a layout run
    // of this unit alone may take a smaller one.
    parameter int unsigned QUEUE_BEATS = TXQ_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Transmit crossing reads
    input  logic        [CHANNELS-1:0]                 i_txs_ok,
    input  mh_tx_slot_t [CHANNELS-1:0]                 i_txs,
    input  logic                                       i_xing_start,
    output logic        [CHANNELS-1:0][LCRED_BITS-1:0] o_txq_cred_total,

    // Configuration
    input logic [  CHANNELS-1:0][WEIGHT_BITS-1:0] i_weight,
    input logic                                   i_ll_en,
    input logic [CLASS_BITS-1:0]                  i_ll_class,

    // Credits
    input logic                                   i_rx_accept,
    // Only the credit-return fields of the received header are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input mh_hdr_t                                i_rx_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [CHANNELS-1:0]                 i_cred_free,
    input logic                                   i_clean,
    input logic    [CHANNELS-1:0][RCRED_BITS-1:0] i_clean_free,

    // Flit body to mh_retry
    output logic     o_body_valid,
    output mh_body_t o_body,
    input  logic     i_body_ready,
    input  logic     i_window_stall,

    // Status and events
    output logic [CHANNELS-1:0][RCRED_BITS-1:0] o_rem_cred,
    output logic                                o_proto_err,
    output logic [CHANNELS-1:0]                 o_lost_msg,
    output logic                                o_null_drop
);

  localparam int unsigned COUNT_BITS = $clog2(FLIT_SLOTS + 1);
  localparam int unsigned SUM_BITS = RCRED_BITS + 1;
  // Leave one bit above NDROP_BITS for the pending pulses plus one step of a total
  localparam int unsigned DROP_BITS = NDROP_BITS + 1;

  // Queue heads
  logic [CHANNELS-1:0] wr_en;
  logic [CHANNELS-1:0][COUNT_BITS-1:0] head_beats;
  logic [CHANNELS-1:0][FLIT_SLOTS-1:0][BEAT_BITS-1:0] head_data;
  logic [CHANNELS-1:0][FLIT_SLOTS-1:0][CLASS_BITS-1:0] head_class;
  mh_scode_e [CHANNELS-1:0][FLIT_SLOTS-1:0] head_scode;
  logic [CHANNELS-1:0][FLIT_SLOTS-1:0] head_sop;
  logic [CHANNELS-1:0][FLIT_SLOTS-1:0] head_eop;

  // Arbitration
  logic load;
  logic build;
  logic take;
  logic [CHANNELS-1:0][COUNT_BITS-1:0] beats;
  logic [CHANNELS-1:0][COUNT_BITS-1:0] starts;

  // Next body
  logic [FLIT_SLOTS-1:0][BEAT_BITS-1:0] next_beats;
  mh_hdr_t next_hdr;
  logic next_valid;
  logic [CHANNELS-1:0][CRET_BITS-1:0] cred_return;

  // Body register
  logic body_valid_r;
  mh_hdr_t body_hdr_r;
  logic [FLIT_SLOTS-1:0][BEAT_BITS-1:0] body_beats_r;

  // Credits
  logic [CHANNELS-1:0][RCRED_BITS-1:0] remote_r;
  logic [CHANNELS-1:0][RCRED_BITS-1:0] remote_nxt;
  logic [CHANNELS-1:0][SUM_BITS-1:0] remote_sum;
  logic [CHANNELS-1:0] remote_over;
  logic [CHANNELS-1:0][SUM_BITS-1:0] owed_r;
  logic [CHANNELS-1:0][SUM_BITS-1:0] owed_nxt;
  logic proto_err_r;

  // Null-transfer drops
  logic start_r;
  logic [CHANNELS-1:0] drop_read;
  logic [CHANNELS-1:0][NDROP_BITS-1:0] drop_last_r;
  logic [CHANNELS-1:0][NDROP_BITS-1:0] drop_delta;
  logic [DROP_BITS-1:0] drop_sum;
  logic [DROP_BITS-1:0] drop_pending_r;
  logic null_drop_r;

  // Hand the body over
  assign take  = body_valid_r && i_body_ready;
  assign load  = !body_valid_r || i_body_ready;

  // Build no body while the replay window stays full. The body sent when the window opens
  // is then built in the cycle before, from the queues of that cycle, and carries any
  // low-latency message that arrived during the wait.
  assign build = load && !i_clean && !i_window_stall;

  // Queue each channel's messages
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_txq
    assign wr_en[ch] = i_txs_ok[ch] && i_txs[ch].valid;

    mh_pack_txq #(
        .KIND (ch),
        .BEATS(QUEUE_BEATS)
    ) u_txq (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_wr_en      (wr_en[ch]),
        .i_wr_msg     (i_txs[ch].msg),
        .i_xing_start (i_xing_start),
        .o_cred_total (o_txq_cred_total[ch]),
        .i_build      (build),
        .i_build_beats(beats[ch]),
        .i_take       (take),
        .i_clean      (i_clean),
        .o_lost_msg   (o_lost_msg[ch]),
        .o_head_beats (head_beats[ch]),
        .o_head_data  (head_data[ch]),
        .o_head_class (head_class[ch]),
        .o_head_scode (head_scode[ch]),
        .o_head_sop   (head_sop[ch]),
        .o_head_eop   (head_eop[ch])
    );
  end

  // Share the slots
  mh_pack_arb u_arb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_weight    (i_weight),
      .i_ll_en     (i_ll_en),
      .i_ll_class  (i_ll_class),
      .i_head_beats(head_beats),
      .i_head_sop  (head_sop),
      .i_head_eop  (head_eop),
      .i_msg_class (head_class[CH_MSG]),
      .i_rem_cred  (remote_r),
      .i_advance   (build),
      .o_beats     (beats),
      .o_starts    (starts)
  );

  // Place message beats first, then stream beats
  always_comb begin
    logic [COUNT_BITS-1:0] pos;
    next_hdr   = '0;
    next_beats = '0;
    for (int s = 0; s < FLIT_SLOTS; s++) begin
      pos = COUNT_BITS'(s) - beats[CH_MSG];
      if (COUNT_BITS'(s) < beats[CH_MSG]) begin
        next_beats[s] = head_data[CH_MSG][s];
        next_hdr.ends[s] = head_eop[CH_MSG][s];
      end else if (pos < beats[CH_STR]) begin
        for (int i = 0; i < FLIT_SLOTS; i++) begin
          if (pos == COUNT_BITS'(i)) begin
            next_beats[s] = head_data[CH_STR][i];
            next_hdr.ends[s] = head_eop[CH_STR][i];
          end
        end
      end
    end

    for (int i = 0; i < FLIT_SLOTS; i++) begin
      if (COUNT_BITS'(i) < beats[CH_STR] && head_eop[CH_STR][i]) begin
        next_hdr.scode = head_scode[CH_STR][i];
      end
    end

    for (int ch = 0; ch < CHANNELS; ch++) begin
      cred_return[ch] = (owed_r[ch] > SUM_BITS'(CRET_MAX)) ? CRET_BITS'(CRET_MAX) :
          owed_r[ch][CRET_BITS-1:0];
    end
    next_hdr.cred0 = cred_return[CH_MSG];
    next_hdr.cred1 = cred_return[CH_STR];
    next_hdr.n0 = beats[CH_MSG];
    next_hdr.n1 = beats[CH_STR];

    next_valid = (beats[CH_MSG] != '0) || (beats[CH_STR] != '0) || (cred_return != '0);
  end

  // Register the body
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      body_valid_r <= 1'b0;
      body_hdr_r   <= '0;
    end else if (i_clean) begin
      // Drop an unsent body at a clean-up. Its beats are still queued and are built again.
      body_valid_r <= 1'b0;
    end else if (load) begin
      body_valid_r <= build && next_valid;
      body_hdr_r   <= next_hdr;
    end
  end

  // Register the payload without a reset, because it is read only while the body is valid
  always_ff @(posedge i_clk) begin
    if (build) begin
      body_beats_r <= next_beats;
    end
  end

  assign o_body_valid = body_valid_r;
  assign o_body.hdr   = body_hdr_r;
  assign o_body.beats = body_beats_r;

  // Update remote credits and credits owed to the far side
  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      remote_sum[ch] = SUM_BITS'(remote_r[ch]);
      if (i_rx_accept) begin
        remote_sum[ch] = remote_sum[ch] +
            SUM_BITS'((ch == CH_MSG) ? i_rx_hdr.cred0 : i_rx_hdr.cred1);
      end
      remote_over[ch] = remote_sum[ch] > SUM_BITS'(RX_CREDITS);
      remote_nxt[ch]  = remote_over[ch] ? RCRED_BITS'(RX_CREDITS) : remote_sum[ch][RCRED_BITS-1:0];
      if (build) begin
        remote_nxt[ch] = remote_nxt[ch] - RCRED_BITS'(starts[ch]);
      end

      owed_nxt[ch] = owed_r[ch] + SUM_BITS'(i_cred_free[ch]);
      if (build) begin
        owed_nxt[ch] = owed_nxt[ch] - SUM_BITS'(cred_return[ch]);
      end
      if (i_clean) begin
        remote_nxt[ch] = '0;
        owed_nxt[ch]   = SUM_BITS'(i_clean_free[ch]) + SUM_BITS'(i_cred_free[ch]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remote_r <= '0;
      owed_r <= '0;
      proto_err_r <= 1'b0;
    end else begin
      remote_r <= remote_nxt;
      owed_r <= owed_nxt;
      proto_err_r <= !i_clean && (remote_over != '0);
    end
  end

  assign o_rem_cred  = remote_r;
  assign o_proto_err = proto_err_r;

  // Turn changes of the null-drop totals into pulses. The baseline restarts at zero with
  // each run, as the fabric-side total does. Skip the slots read in the start cycle and
  // the one after it, because they belong to the previous run.
  always_comb begin
    drop_sum = drop_pending_r;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      drop_read[ch]  = i_txs_ok[ch] && !i_xing_start && !start_r;
      drop_delta[ch] = '0;
      if (drop_read[ch]) begin
        drop_delta[ch] = i_txs[ch].null_drop_total - drop_last_r[ch];
      end
      drop_sum = drop_sum + DROP_BITS'(drop_delta[ch]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
      drop_last_r <= '0;
      drop_pending_r <= '0;
      null_drop_r <= 1'b0;
    end else begin
      start_r <= i_xing_start;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (i_xing_start) begin
          drop_last_r[ch] <= '0;
        end else if (drop_read[ch]) begin
          drop_last_r[ch] <= i_txs[ch].null_drop_total;
        end
      end
      null_drop_r <= (drop_sum != '0);
      drop_pending_r <= drop_sum - DROP_BITS'(drop_sum != '0);
    end
  end

  assign o_null_drop = null_drop_r;

`ifndef SYNTHESIS
  // Width of the slot-count sum
  localparam int unsigned FMT_SUM_BITS = $clog2(2 * FLIT_SLOTS + 1);

  // Body hand-over
  a_body_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (body_valid_r && !i_body_ready && !i_clean) |=> (body_valid_r && $stable(
      o_body
  )));
  a_empty_in_full_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load && i_window_stall && !i_clean) |=> !body_valid_r);
  a_body_fmt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      body_valid_r |->
      (FMT_SUM_BITS'(body_hdr_r.n0) + FMT_SUM_BITS'(body_hdr_r.n1)) <= FMT_SUM_BITS'(FLIT_SLOTS));
  a_body_fresh_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      body_valid_r |-> (body_hdr_r.seq == '0 && body_hdr_r.ack == '0 && !body_hdr_r.nak));

  // One stream end per flit
  logic [FLIT_SLOTS-1:0] stream_ends;
  assign stream_ends = body_hdr_r.ends >> body_hdr_r.n0;

  a_one_stream_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      body_valid_r |-> (stream_ends & (stream_ends - 1'b1)) == '0);

  // Remote credits
  a_remote_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      remote_r[CH_MSG] <= RCRED_BITS'(RX_CREDITS) &&
      remote_r[CH_STR] <= RCRED_BITS'(RX_CREDITS));
  a_start_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      build |-> (RCRED_BITS'(starts[CH_MSG]) <= remote_r[CH_MSG] &&
      RCRED_BITS'(starts[CH_STR]) <= remote_r[CH_STR]));
  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owed_r[CH_MSG] <= SUM_BITS'(RX_CREDITS) && owed_r[CH_STR] <= SUM_BITS'(RX_CREDITS));

  // Drop pulses keep up
  localparam int unsigned DROP_PENDING_MAX = (1 << NDROP_BITS) - 1;

  a_drop_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_pending_r <= DROP_BITS'(DROP_PENDING_MAX));

  // One read covers one fabric edge, which drops at most one transfer
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_drop_assert
    a_drop_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        drop_read[ch] |-> drop_delta[ch] <= NDROP_BITS'(1));
  end
`endif

endmodule
