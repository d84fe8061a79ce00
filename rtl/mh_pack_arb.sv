// Packer slot arbiter

module mh_pack_arb
  import mh_pkg::*;
#(
    localparam int unsigned COUNT_BITS = $clog2(FLIT_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic [  CHANNELS-1:0][WEIGHT_BITS-1:0] i_weight,
    input logic                                   i_ll_en,
    input logic [CLASS_BITS-1:0]                  i_ll_class,

    // Queue heads and remote credits
    input logic [  CHANNELS-1:0][COUNT_BITS-1:0] i_head_beats,
    input logic [  CHANNELS-1:0][FLIT_SLOTS-1:0] i_head_sop,
    input logic [  CHANNELS-1:0][FLIT_SLOTS-1:0] i_head_eop,
    input logic [FLIT_SLOTS-1:0][CLASS_BITS-1:0] i_msg_class,
    input logic [  CHANNELS-1:0][RCRED_BITS-1:0] i_rem_cred,

    // Decision
    input  logic                                i_advance,
    output logic [CHANNELS-1:0][COUNT_BITS-1:0] o_beats,
    output logic [CHANNELS-1:0][COUNT_BITS-1:0] o_starts
);

  localparam int unsigned WEIGHT_SUM_BITS = WEIGHT_BITS + 1;
  localparam int unsigned SLOTS = FLIT_SLOTS;

  // Size the tables and the balance to their ranges. A product n w is at most 7 x 15, a
  // threshold lies between -90 and 104, and the balance stays within one weight sum.
  // Sums hold the balance and two table entries at full width, with the sign.
  localparam int unsigned MULT_BITS = $clog2(SLOTS * (2 ** WEIGHT_BITS - 1) + 1);
  localparam int unsigned THRESHOLD_BITS = MULT_BITS + 1;
  localparam int unsigned BALANCE_BITS = WEIGHT_SUM_BITS + 1;
  localparam int unsigned SUM_BITS = $clog2(2 ** (BALANCE_BITS - 1) + 2 * 2 ** MULT_BITS) + 1;

  // Weight tables, one cycle behind i_weight
  logic [WEIGHT_SUM_BITS-1:0] weight_sum_r;
  logic signed [THRESHOLD_BITS-1:0] threshold_r[1:SLOTS];
  logic [MULT_BITS-1:0] weight_mult_r[CHANNELS][SLOTS+1];

  // Share balance, message channel ahead when positive
  logic signed [BALANCE_BITS-1:0] balance_r;
  logic signed [SUM_BITS-1:0] balance_sum;
  logic signed [BALANCE_BITS-1:0] balance_nxt;

  // Per-channel sendable beats
  logic [CHANNELS-1:0][SLOTS-1:0] sendable;
  logic [COUNT_BITS-1:0] avail[CHANNELS];
  logic [COUNT_BITS-1:0] starts_upto[CHANNELS][SLOTS];
  logic [COUNT_BITS-1:0] ends_upto[SLOTS];

  // Share and low-latency demand of the message channel
  logic [SLOTS-1:0] share_hit;
  logic [COUNT_BITS-1:0] share;
  logic [SLOTS-1:0] ll_hit;
  logic [COUNT_BITS-1:0] ll_need;
  logic [COUNT_BITS-1:0] want;
  logic [COUNT_BITS-1:0] room;
  logic [COUNT_BITS-1:0] beats_msg;
  logic [COUNT_BITS-1:0] beats_str;

  function automatic logic [WEIGHT_SUM_BITS-1:0] effective_weight(
      input logic [WEIGHT_BITS-1:0] weight);
    return (weight == '0) ? WEIGHT_SUM_BITS'(1) : WEIGHT_SUM_BITS'(weight);
  endfunction

  // Threshold for n message beats, minus one so that a sign test gives "<= 0"
  function automatic logic signed [THRESHOLD_BITS-1:0] threshold(
      input logic [WEIGHT_SUM_BITS-1:0] weight_msg, input logic [WEIGHT_SUM_BITS-1:0] weight_str,
      input logic [COUNT_BITS-1:0] n);
    return THRESHOLD_BITS'(SUM_BITS'(n) * SUM_BITS'(weight_msg + weight_str) -
                           SUM_BITS'(SLOTS) * SUM_BITS'(weight_msg) - SUM_BITS'(1));
  endfunction

  // Register the weight tables
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_sum_r <= WEIGHT_SUM_BITS'(2);
      for (int n = 1; n <= SLOTS; n++) begin
        threshold_r[n] <= threshold(WEIGHT_SUM_BITS'(1), WEIGHT_SUM_BITS'(1), COUNT_BITS'(n));
      end
      for (int c = 0; c < CHANNELS; c++) begin
        for (int n = 0; n <= SLOTS; n++) begin
          weight_mult_r[c][n] <= MULT_BITS'(n);
        end
      end
    end else begin
      weight_sum_r <= effective_weight(i_weight[CH_MSG]) + effective_weight(i_weight[CH_STR]);
      for (int n = 1; n <= SLOTS; n++) begin
        threshold_r[n] <= threshold(effective_weight(i_weight[CH_MSG]),
                                    effective_weight(i_weight[CH_STR]), COUNT_BITS'(n));
      end
      for (int c = 0; c < CHANNELS; c++) begin
        for (int n = 0; n <= SLOTS; n++) begin
          weight_mult_r[c][n] <= MULT_BITS'(n) * MULT_BITS'(effective_weight(i_weight[c]));
        end
      end
    end
  end

  // Mark the beats each channel may send
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      for (int i = 0; i < SLOTS; i++) begin
        starts_upto[c][i] = COUNT_BITS'($countones(i_head_sop[c] & SLOTS'((2 ** (i + 1)) - 1)));
      end
    end
    for (int i = 0; i < SLOTS; i++) begin
      ends_upto[i] = COUNT_BITS'($countones(i_head_eop[CH_STR] & SLOTS'((2 ** (i + 1)) - 1)));
    end

    for (int c = 0; c < CHANNELS; c++) begin
      for (int i = 0; i < SLOTS; i++) begin
        sendable[c][i] = (COUNT_BITS'(i) < i_head_beats[c]) &&
            (RCRED_BITS'(starts_upto[c][i]) <= i_rem_cred[c]);
        if (c == CH_STR) begin
          sendable[c][i] = sendable[c][i] && (ends_upto[i] <= COUNT_BITS'(1));
        end
        if (i > 0) begin
          sendable[c][i] = sendable[c][i] && sendable[c][i-1];
        end
      end
      avail[c] = COUNT_BITS'($countones(sendable[c]));
    end
  end

  // Find the message-channel share from the balance
  always_comb begin
    for (int n = 1; n <= SLOTS; n++) begin
      share_hit[n-1] = (SUM_BITS'(balance_r) + SUM_BITS'(threshold_r[n])) < 0;
    end
    share = COUNT_BITS'($countones(share_hit));
  end

  // Find the low-latency need, past the last such beat in view
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      ll_hit[i] = i_ll_en && sendable[CH_MSG][i] && (i_msg_class[i] == i_ll_class);
    end
    ll_need = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (ll_hit[i]) begin
        ll_need = COUNT_BITS'(i + 1);
      end
    end
  end

  // Split the slots, giving every slot the other channel cannot use away
  always_comb begin
    want = (ll_need > share) ? ll_need : share;
    room = COUNT_BITS'(SLOTS) - avail[CH_STR];
    if (want < room) begin
      want = room;
    end
    beats_msg = (avail[CH_MSG] < want) ? avail[CH_MSG] : want;
    beats_str = COUNT_BITS'(SLOTS) - beats_msg;
    if (avail[CH_STR] < beats_str) begin
      beats_str = avail[CH_STR];
    end
  end

  assign o_beats[CH_MSG] = beats_msg;
  assign o_beats[CH_STR] = beats_str;

  // Count the credits the chosen beats spend
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      o_starts[c] = '0;
      for (int i = 0; i < SLOTS; i++) begin
        if (COUNT_BITS'(i + 1) == o_beats[c]) begin
          o_starts[c] = starts_upto[c][i];
        end
      end
    end
  end

  // Move the balance, clamped to one weight sum either way
  assign balance_sum = SUM_BITS'(balance_r) + signed'(SUM_BITS'(weight_mult_r[CH_STR][beats_msg])) -
      signed'(SUM_BITS'(weight_mult_r[CH_MSG][beats_str]));

  always_comb begin
    balance_nxt = BALANCE_BITS'(balance_sum);
    if (balance_sum > signed'(SUM_BITS'(weight_sum_r))) begin
      balance_nxt = signed'(BALANCE_BITS'(weight_sum_r));
    end else if (balance_sum < -signed'(SUM_BITS'(weight_sum_r))) begin
      balance_nxt = -signed'(BALANCE_BITS'(weight_sum_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      balance_r <= '0;
    end else if (i_advance) begin
      balance_r <= balance_nxt;
    end
  end

`ifndef SYNTHESIS
  // Width of a sum of two slot counts
  localparam int unsigned SLOT_SUM_BITS = $clog2(2 * SLOTS + 1);

  // Slot budget and credits
  a_slot_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (SLOT_SUM_BITS'(o_beats[CH_MSG]) + SLOT_SUM_BITS'(o_beats[CH_STR])) <= SLOT_SUM_BITS'(SLOTS));
  a_within_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beats[CH_MSG] <= avail[CH_MSG] && o_beats[CH_STR] <= avail[CH_STR]);
  a_start_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      RCRED_BITS'(o_starts[CH_MSG]) <= i_rem_cred[CH_MSG] &&
      RCRED_BITS'(o_starts[CH_STR]) <= i_rem_cred[CH_STR]);

  // Work conservation
  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (SLOT_SUM_BITS'(o_beats[CH_MSG]) + SLOT_SUM_BITS'(o_beats[CH_STR])) ==
      ((SLOT_SUM_BITS'(avail[CH_MSG]) + SLOT_SUM_BITS'(avail[CH_STR]) > SLOT_SUM_BITS'(SLOTS)) ?
      SLOT_SUM_BITS'(SLOTS) : SLOT_SUM_BITS'(avail[CH_MSG]) + SLOT_SUM_BITS'(avail[CH_STR])));

  // Balance stays clamped
  localparam int BALANCE_MAX = 2 * ((2 ** WEIGHT_BITS) - 1);

  a_balance_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      balance_r <= BALANCE_BITS'(BALANCE_MAX) && balance_r >= -BALANCE_BITS'(BALANCE_MAX));
`endif

endmodule
