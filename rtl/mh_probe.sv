// Latency probe

module mh_probe
  import mh_pkg::*;
#(
    parameter int unsigned STAMP_BITS = 16,
    parameter int unsigned FRAC_BITS  = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // Hyperperiod phase and the ratio of the current link cycle
    input logic                  i_sync,
    input logic [RATIO_BITS-1:0] i_act_p,
    input logic [RATIO_BITS-1:0] i_act_q,

    // Control from the registers
    input logic                  i_arm,
    input logic                  i_channel,
    input logic [CLASS_BITS-1:0] i_class,

    // Only the class bits of each message, and the ownership and end marks of each flit,
    // are read from the taps
    /* verilator lint_off UNUSEDSIGNAL */

    // Transmit crossing read and flit body hand-over
    input logic        [CHANNELS-1:0] i_txs_ok,
    input mh_tx_slot_t [CHANNELS-1:0] i_txs,
    input logic                       i_body_valid,
    input logic                       i_body_ready,
    input mh_body_t                   i_body,

    // Accepted receive word
    input logic     i_rx_accept,
    input mh_body_t i_rx_body,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     i_clean,

    // Results in units of 2**-FRAC_BITS link cycles
    output logic                            o_tx_done,
    output logic [STAMP_BITS+FRAC_BITS-1:0] o_tx_time,
    output logic                            o_rx_done,
    output logic [STAMP_BITS+FRAC_BITS-1:0] o_rx_time
);

  // Event offsets from the cycle of each tap. A transmit read at link edge e pairs with a
  // fabric edge in (e-2, e-1], so a fabric event reported through the transmit slot (the
  // marker's acceptance, or its load into the receive port's output register) is stamped
  // e-1. A taken body reaches the word register one edge later, and an accepted word was on
  // the PHY input one edge before it was registered.
  localparam logic [STAMP_BITS-1:0] DEPART_OFFSET = STAMP_BITS'(1);
  localparam logic [STAMP_BITS-1:0] WIRE_OFFSET = STAMP_BITS'(1);
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_TX = 0;
  localparam int unsigned HALF_RX = 1;
  localparam int unsigned STEP_BITS = unsigned'($clog2(FRAC_BITS + 1));
  localparam int unsigned REM_BITS = RATIO_BITS + 1;

  logic [STAMP_BITS-1:0] now_r;
  logic [RATIO_BITS-1:0] phase_r;
  logic [RATIO_BITS-1:0] accum_r;
  logic [RATIO_BITS:0] accum_sum;
  logic [RATIO_BITS-1:0] edge_dist;
  logic [RATIO_BITS-1:0] last_dist_r;
  logic [RATIO_BITS-1:0] last_p_r;
  logic armed_r;
  logic channel_r;
  logic [CLASS_BITS-1:0] class_r;
  logic [CHANNELS-1:0] tx_open_r;
  logic [CHANNELS-1:0] rx_open_r;
  logic [CHANNELS-1:0] tx_open_nxt;
  logic [CHANNELS-1:0] rx_open_nxt;
  logic [CHANNELS-1:0] tx_marker;
  logic [CHANNELS-1:0] rx_marker;
  logic body_take;
  logic accept_seen;
  logic depart_seen;
  logic arrive_seen;
  logic valid_seen;
  logic accept_take;
  logic depart_take;
  logic arrive_take;
  logic valid_take;
  logic accepted_r;
  logic departed_r;
  logic arrived_r;
  logic valid_r;
  logic [STAMP_BITS-1:0] accept_stamp_r;
  logic [STAMP_BITS-1:0] arrive_stamp_r;
  logic [STAMP_BITS-1:0] tx_cycles_r;
  logic [STAMP_BITS-1:0] rx_cycles_r;
  logic [HALVES-1:0] frac_start;
  logic [HALVES-1:0][RATIO_BITS-1:0] frac_num;
  logic [HALVES-1:0][RATIO_BITS-1:0] frac_den;
  logic [HALVES-1:0] frac_ready;
  logic [HALVES-1:0][FRAC_BITS-1:0] frac;

  assign body_take = i_body_valid && i_body_ready;

  // Free-running link cycle count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // Follow the Bresenham accumulator of the current link cycle, a = kp mod q at phase k.
  // The sync pulse is sampled at the edge that opens phase 1, and the ratio changes only
  // at a boundary, where the accumulator restarts at zero.
  assign accum_sum = {1'b0, accum_r} + {1'b0, i_act_p};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      accum_r <= '0;
    end else if (i_sync) begin
      phase_r <= (i_act_q == RATIO_BITS'(1)) ? '0 : RATIO_BITS'(1);
      accum_r <= (i_act_p == i_act_q) ? '0 : i_act_p;
    end else if ({1'b0, phase_r} + 1'b1 >= {1'b0, i_act_q}) begin
      phase_r <= '0;
      accum_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
      accum_r <= (accum_sum >= {1'b0, i_act_q}) ? RATIO_BITS'(accum_sum - {1'b0, i_act_q}) :
          accum_sum[RATIO_BITS-1:0];
    end
  end

  // A fabric edge in this cycle lies (q - a)/p after its opening link edge, or on it when
  // a is zero. The distance is kept in units of 1/p link cycle.
  assign edge_dist = (accum_r == '0) ? '0 : i_act_q - accum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_dist_r <= '0;
      last_p_r    <= RATIO_BITS'(1);
    end else begin
      last_dist_r <= edge_dist;
      last_p_r    <= i_act_p;
    end
  end

  // Find message starts of the marker class in the beats of one channel, and whether
  // that channel ends the flit inside a message
  function automatic logic [1:0] scan(input mh_body_t body, input int unsigned ch, input logic open,
                                      input logic [CLASS_BITS-1:0] marker_class);
    int unsigned base;
    int unsigned count;
    logic start;
    logic found;
    logic still_open;
    base       = (ch == CH_MSG) ? 0 : int'(body.hdr.n0);
    count      = (ch == CH_MSG) ? int'(body.hdr.n0) : int'(body.hdr.n1);
    found      = 1'b0;
    still_open = open;
    for (int unsigned slot = 0; slot < FLIT_SLOTS; slot++) begin
      if (slot >= base && slot < base + count) begin
        start = (slot == base) ? !still_open : body.hdr.ends[slot-1];
        if (start && body.beats[slot][CLASS_BITS-1:0] == marker_class) begin
          found = 1'b1;
        end
        still_open = !body.hdr.ends[slot];
      end
    end
    return {still_open, found};
  endfunction

  always_comb begin
    for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
      {tx_open_nxt[ch], tx_marker[ch]} = scan(i_body, ch, tx_open_r[ch], class_r);
      {rx_open_nxt[ch], rx_marker[ch]} = scan(i_rx_body, ch, rx_open_r[ch], class_r);
    end
  end

  // Track open messages per channel
  // A clean-up drops the rest of every open message, so it closes them all.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clean) begin
      tx_open_r <= '0;
      rx_open_r <= '0;
    end else begin
      if (body_take) begin
        tx_open_r <= tx_open_nxt;
      end
      if (i_rx_accept) begin
        rx_open_r <= rx_open_nxt;
      end
    end
  end

  // Events of the armed channel
  assign accept_seen = i_txs_ok[channel_r] && i_txs[channel_r].valid &&
                       (i_txs[channel_r].msg.data[0][CLASS_BITS-1:0] == class_r);
  assign depart_seen = body_take && tx_marker[channel_r];
  assign arrive_seen = i_rx_accept && rx_marker[channel_r];
  assign valid_seen  = i_txs_ok[channel_r] && i_txs[channel_r].out_load &&
                       (i_txs[channel_r].out_class == class_r);

  // Take the first marker after arming on each side
  assign accept_take = armed_r && !i_arm && !accepted_r && accept_seen;
  assign depart_take = !i_arm && accepted_r && !departed_r && depart_seen;
  assign arrive_take = armed_r && !i_arm && !arrived_r && arrive_seen;
  assign valid_take = !i_arm && arrived_r && !valid_r && valid_seen;

  // Stay idle from reset until the first arm. The channel and class reset to class 0 of
  // the message channel, which would otherwise match the first such message.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
    end else if (i_arm) begin
      armed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      channel_r  <= 1'b0;
      class_r    <= '0;
      accepted_r <= 1'b0;
      departed_r <= 1'b0;
      arrived_r  <= 1'b0;
      valid_r    <= 1'b0;
    end else if (i_arm) begin
      channel_r  <= i_channel;
      class_r    <= i_class;
      accepted_r <= 1'b0;
      departed_r <= 1'b0;
      arrived_r  <= 1'b0;
      valid_r    <= 1'b0;
    end else begin
      accepted_r <= accepted_r || accept_take;
      departed_r <= departed_r || depart_take;
      arrived_r  <= arrived_r || arrive_take;
      valid_r    <= valid_r || valid_take;
    end
  end

  // Stamp events and count whole cycles
  // These flops have no reset because the done flags qualify them.
  always_ff @(posedge i_clk) begin
    if (accept_take) begin
      accept_stamp_r <= now_r;
    end
    if (depart_take) begin
      tx_cycles_r <= now_r + DEPART_OFFSET - accept_stamp_r;
    end
    if (arrive_take) begin
      arrive_stamp_r <= now_r - WIRE_OFFSET;
    end
    if (valid_take) begin
      rx_cycles_r <= now_r - arrive_stamp_r - STAMP_BITS'(edge_dist != '0);
    end
  end

  // Transmit fraction, from the accepting edge up to the link edge it was stamped at. A read
  // in a cycle that opens on a fabric edge is for that edge, otherwise for the edge inside
  // the cycle before, which lies p - (q - a) units of 1/p before the stamp.
  assign frac_start[HALF_TX] = accept_take;
  assign frac_num[HALF_TX]   = (edge_dist == '0) ? '0 : last_p_r - last_dist_r;
  assign frac_den[HALF_TX]   = last_p_r;

  // Receive fraction, up to the loading fabric edge. Unless the stamped cycle opens on that
  // edge, it lies inside the cycle before, q - a units of 1/p after that cycle's opening edge.
  assign frac_start[HALF_RX] = valid_take;
  assign frac_num[HALF_RX]   = (edge_dist == '0) ? '0 : last_dist_r;
  assign frac_den[HALF_RX]   = last_p_r;

  // Divide each fraction serially, one quotient bit per cycle, rounding down
  for (genvar half = 0; half < HALVES; half++) begin : g_frac
    logic [ STEP_BITS-1:0] steps_r;
    logic                  busy_r;
    logic                  ready_r;
    logic [RATIO_BITS-1:0] rem_r;
    logic [RATIO_BITS-1:0] den_r;
    logic [ FRAC_BITS-1:0] quot_r;
    logic [  REM_BITS-1:0] shifted;
    logic                  fits;

    assign shifted = {rem_r, 1'b0};
    assign fits    = (shifted >= {1'b0, den_r});

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_arm) begin
        steps_r <= '0;
        busy_r  <= 1'b0;
        ready_r <= 1'b0;
      end else if (frac_start[half]) begin
        steps_r <= '0;
        busy_r  <= 1'b1;
        ready_r <= 1'b0;
      end else if (busy_r) begin
        steps_r <= steps_r + 1'b1;
        if (steps_r == STEP_BITS'(FRAC_BITS - 1)) begin
          busy_r  <= 1'b0;
          ready_r <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (frac_start[half]) begin
        rem_r  <= frac_num[half];
        den_r  <= frac_den[half];
        quot_r <= '0;
      end else if (busy_r) begin
        rem_r  <= fits ? RATIO_BITS'(shifted - {1'b0, den_r}) : shifted[RATIO_BITS-1:0];
        quot_r <= {quot_r[FRAC_BITS-2:0], fits};
      end
    end

    assign frac_ready[half] = ready_r;
    assign frac[half]       = quot_r;
  end

  assign o_tx_done = departed_r && frac_ready[HALF_TX];
  assign o_tx_time = o_tx_done ? {tx_cycles_r, frac[HALF_TX]} : '0;
  assign o_rx_done = valid_r && frac_ready[HALF_RX];
  assign o_rx_time = o_rx_done ? {rx_cycles_r, frac[HALF_RX]} : '0;

`ifndef SYNTHESIS
  a_tx_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_done |-> accepted_r);

  a_rx_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_done |-> arrived_r);

  a_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_arm && o_tx_done |=> o_tx_done && $stable(
      o_tx_time
  ));

  a_rx_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_arm && o_rx_done |=> o_rx_done && $stable(
      o_rx_time
  ));

  // A fraction is below one link cycle
  for (genvar half = 0; half < HALVES; half++) begin : g_frac_check
    a_frac_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frac_start[half] |-> frac_den[half] != '0 && frac_num[half] < frac_den[half]);
  end

  a_accum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accum_r < i_act_q || i_act_q == '0);

  // Idle from reset until the first arm
  a_idle_until_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !armed_r |-> !accepted_r && !arrived_r && !o_tx_done && !o_rx_done);
`endif

endmodule
