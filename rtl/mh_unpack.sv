// Flit unpacker and receive buffers

module mh_unpack
  import mh_pkg::*;
#(
    // Depth of each receive buffer. The block keeps the default, and a layout run
    // of this unit alone may take a smaller one.
    parameter int unsigned BUFFER_BEATS = RX_BUF_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Received word and accept decision of the same stage
    // The CRC bits are checked in mh_retry.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [FLIT_BITS-1:0] i_rx_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 i_rx_accept,

    // Receive crossing writes
    input  logic                   i_xing_start,
    input  logic                   i_rx_wr_en,
    output logic    [CHANNELS-1:0] o_rxs_valid,
    output mh_msg_t [CHANNELS-1:0] o_rxs_msg,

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

  localparam int unsigned SLOT_BITS = $clog2(FLIT_SLOTS + 1);

  // Received flit fields
  // The sequence, acknowledgement and credit fields are read in mh_retry and mh_pack.
  /* verilator lint_off UNUSEDSIGNAL */
  mh_body_t body;
  /* verilator lint_on UNUSEDSIGNAL */

  // Channel slot ranges
  logic [CHANNELS-1:0][SLOT_BITS-1:0] first_slot;
  logic [CHANNELS-1:0][SLOT_BITS-1:0] slot_count;
  mh_scode_e [CHANNELS-1:0] end_code;

  // Head messages and delivery
  logic [CHANNELS-1:0] head_valid;
  mh_msg_t [CHANNELS-1:0] head_msg;
  logic [CHANNELS-1:0] deliver;

  // Fabric-side receive buffer credit
  logic start_r;
  logic [CHANNELS-1:0][LCRED_BITS-1:0] rxo_total_r;
  logic [CHANNELS-1:0][LCRED_BITS-1:0] rxo_used_r;
  logic [CHANNELS-1:0][LCRED_BITS-1:0] rxo_credit;

  assign body = mh_body_t'(i_rx_word[BODY_BITS-1:0]);

  // Split the slots by ownership
  assign first_slot[CH_MSG] = '0;
  assign slot_count[CH_MSG] = body.hdr.n0;
  assign end_code[CH_MSG] = SCODE_OPEN;
  assign first_slot[CH_STR] = body.hdr.n0;
  assign slot_count[CH_STR] = body.hdr.n1;
  assign end_code[CH_STR] = body.hdr.scode;

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_ch
    mh_unpack_rxbuf #(
        .KIND (ch),
        .BEATS(BUFFER_BEATS)
    ) u_rxbuf (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_wr_beats  (body.beats),
        .i_wr_ends   (body.hdr.ends),
        .i_wr_first  (first_slot[ch]),
        .i_wr_count  (slot_count[ch]),
        .i_wr_scode  (end_code[ch]),
        .i_wr_accept (i_rx_accept),
        .o_head_valid(head_valid[ch]),
        .o_head_msg  (head_msg[ch]),
        .i_retire    (deliver[ch]),
        .i_clean     (i_clean),
        .o_clean_free(o_clean_free[ch]),
        .o_lost_msg  (o_lost_msg[ch])
    );
  end

  // Deliver one complete message per receive enable
  always_comb begin
    for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
      rxo_credit[ch] = rxo_total_r[ch] - rxo_used_r[ch];
      deliver[ch] = i_rx_wr_en & ~i_hold & ~i_xing_start & head_valid[ch] & (rxo_credit[ch] != '0);
    end
  end

  assign o_rxs_valid = deliver;
  assign o_rxs_msg   = head_msg;
  assign o_cred_free = deliver;

  // Track the fabric-side credit of the current run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r     <= 1'b0;
      rxo_total_r <= '0;
      rxo_used_r  <= '0;
    end else begin
      start_r <= i_xing_start;
      for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
        if (i_xing_start) begin
          rxo_total_r[ch] <= '0;
          rxo_used_r[ch]  <= '0;
        end else begin
          // Skip the slot read one edge after the start. It belongs to the previous run
          // and still carries that run's total.
          if (i_txs_ok[ch] && !start_r) begin
            rxo_total_r[ch] <= i_rxo_cred_total[ch];
          end
          if (deliver[ch]) begin
            rxo_used_r[ch] <= rxo_used_r[ch] + 1'b1;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Width of the slot-count sum
  localparam int unsigned FMT_SUM_BITS = $clog2(2 * FLIT_SLOTS + 1);

  // Accepted flits are sequenced
  a_accept_fmt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_accept |->
      FMT_SUM_BITS'(body.hdr.n0) + FMT_SUM_BITS'(body.hdr.n1) <= FMT_SUM_BITS'(FLIT_SLOTS))
  else $error("accepted flit with a non-sequenced fmt");

  a_clean_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clean && i_rx_accept))
  else $error("clean-up in the cycle of an accepted flit");

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_assert
    // Deliveries only on an enable outside the hold
    a_deliver_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rxs_valid[ch] |-> i_rx_wr_en && !i_hold)
    else $error("delivery outside a receive enable");

    a_deliver_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rxs_valid[ch] |-> rxo_credit[ch] != '0)
    else $error("delivery without fabric-side credit");

    // Credit never below zero
    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rxo_credit[ch] <= LCRED_BITS'(RXO_MSGS))
    else $error("fabric-side credit out of range");
  end
`endif

endmodule
