// Lane training state machine

module mh_lane_train
  import mh_lane_pkg::*;
#(
    parameter int unsigned LANES = LOGICAL_LANES + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Link layer, PHY and configuration
    input logic                    i_link_en,
    input logic                    i_tx_valid,
    input logic [       LANES-1:0] i_lane_rx_ok,
    input logic                    i_retrain,
    input logic [TIMEOUT_BITS-1:0] i_train_timeout,

    // Transmitter and receiver
    input logic                    i_tx_data_mode,
    input logic                    i_rx_testing,
    input logic                    i_rx_done,
    input logic                    i_eval_fail,
    input logic        [LANES-1:0] i_rx_mask,
    input logic                    i_far_restart,
    input logic                    i_lane_down,
    input logic                    i_far_valid,
    input far_record_t             i_far_record,
    input logic                    i_sod,
    input logic                    i_rx_data_mode,

    // Training control
    output train_state_e                 o_state,
    output logic                         o_frames_on,
    output logic                         o_attempt,
    output logic         [FLAG_BITS-1:0] o_flags,
    output logic         [    LANES-1:0] o_tx_mask,
    output logic                         o_tx_mapped,
    output logic                         o_ready,
    output logic                         o_link_up,

    // Events for the counters and the interrupt
    output logic         o_event_attempt,
    output logic         o_event_fail,
    output fail_reason_e o_fail_reason,
    output logic         o_event_timeout,
    output logic         o_event_end,
    output end_cause_e   o_end_cause
);

  localparam int unsigned OFF_BITS = $clog2(TX_OFF_CYCLES);
  localparam logic [OFF_BITS-1:0] OFF_LAST = OFF_BITS'(TX_OFF_CYCLES - 1);
  localparam logic [LANE_COUNT_BITS-1:0] MIN_MASK_LANES = LANE_COUNT_BITS'(LOGICAL_LANES);

  // State and off time
  train_state_e state_r;
  train_state_e state_nxt;
  logic [OFF_BITS-1:0] off_count_r;
  logic in_attempt;
  logic attempt_start;
  logic attempt_nxt;

  // Causes that end an attempt
  logic stop_link_en;
  logic stop_timeout;
  logic stop;
  fail_reason_e fail_reason;
  end_cause_e end_cause;

  // Training timeout
  logic lock_wait_r;
  logic lock_wait_start;
  logic timer_run_r;
  logic timer_run_nxt;
  logic [TIMEOUT_BITS-1:0] timer_r;
  logic [TIMEOUT_BITS-1:0] timer_nxt;
  logic timeout_r;

  // Exchange
  logic [LANE_COUNT_BITS-1:0] far_mask_lanes;
  logic map_set;
  logic mapped;
  logic [MAX_LANES-1:0] rx_mask_wide;
  logic ready_set;
  logic ready;
  logic link_up_set;
  logic tx_mapped_r;
  logic [LANES-1:0] tx_mask_r;
  logic ready_r;
  logic link_up_r;

  // Events
  logic event_attempt_r;
  logic event_fail_r;
  logic event_timeout_r;
  logic event_end_r;
  fail_reason_e fail_reason_r;
  end_cause_e end_cause_r;

  function automatic logic [LANE_COUNT_BITS-1:0] count_lanes(input logic [LANES-1:0] mask);
    logic [LANE_COUNT_BITS-1:0] count;
    count = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      count = count + LANE_COUNT_BITS'(mask[lane]);
    end
    return count;
  endfunction

  assign in_attempt = (state_r != TRAIN_OFF) && (state_r != TRAIN_WAIT_EN);
  assign attempt_start = (state_r == TRAIN_WAIT_EN) && i_link_en;

  // Collect the causes that end the attempt. SOD taken in the cycle the timeout is
  // reached wins over it.
  assign stop_link_en = !i_link_en || (i_tx_data_mode && !i_tx_valid);
  assign stop_timeout = timeout_r && !i_sod;
  assign stop = in_attempt &&
      (stop_link_en || i_retrain || i_lane_down || i_far_restart || stop_timeout || i_eval_fail);

  // Rank the causes
  always_comb begin
    fail_reason = FAIL_FEW_LANES;
    end_cause   = END_LANE_DOWN;
    if (stop_link_en) begin
      fail_reason = FAIL_LINK_EN;
      end_cause   = END_LINK_EN;
    end else if (i_retrain) begin
      fail_reason = FAIL_RETRAIN;
      end_cause   = END_RETRAIN;
    end else if (i_lane_down) begin
      fail_reason = FAIL_LANE_DOWN;
    end else if (i_far_restart) begin
      fail_reason = FAIL_FAR_RESTART;
    end else if (stop_timeout) begin
      fail_reason = FAIL_TIMEOUT;
    end
  end

  // Turn the transmitters and the receiver off in the cycle a cause is seen, so that
  // their own stages fit in REACTION_CYCLES. Every receiver and transmitter output
  // used here comes from a register, so this closes no loop.
  assign o_frames_on = in_attempt && !stop;
  assign o_attempt   = in_attempt && !stop;

  always_comb begin
    attempt_nxt = in_attempt;
    if (attempt_start) begin
      attempt_nxt = 1'b1;
    end
    if (stop) begin
      attempt_nxt = 1'b0;
    end
  end

  // Count the off time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != TRAIN_OFF) begin
      off_count_r <= '0;
    end else begin
      off_count_r <= off_count_r + 1'b1;
    end
  end

  // Load the timeout when the attempt starts, run it from the lock wait and stop it
  // at SOD. It reaches zero TRAIN_TIMEOUT cycles after the first lock-wait cycle.
  assign lock_wait_start = in_attempt && !lock_wait_r && |i_lane_rx_ok;
  assign timer_run_nxt   = attempt_nxt && (lock_wait_start || (timer_run_r && !i_sod));

  always_comb begin
    timer_nxt = timer_r;
    if (attempt_start) begin
      timer_nxt = i_train_timeout - 1'b1;
    end else if (timer_run_r && timer_r != '0) begin
      timer_nxt = timer_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_wait_r <= 1'b0;
      timer_run_r <= 1'b0;
      timer_r     <= '0;
      timeout_r   <= 1'b0;
    end else begin
      lock_wait_r <= attempt_nxt && (lock_wait_r || lock_wait_start);
      timer_run_r <= timer_run_nxt;
      timer_r     <= timer_nxt;
      timeout_r   <= timer_run_nxt && (timer_nxt == '0);
    end
  end

  // Apply the far receive mask once it is read with RX_DONE
  assign far_mask_lanes = count_lanes(i_far_record.rx_mask[LANES-1:0]);
  assign map_set = in_attempt && i_far_valid && !tx_mapped_r &&
      i_far_record.flags[FLAG_RX_DONE] && (far_mask_lanes >= MIN_MASK_LANES);
  assign mapped = tx_mapped_r || map_set;

  // Become ready once the far side shows this side's mask applied
  always_comb begin
    rx_mask_wide = '0;
    rx_mask_wide[LANES-1:0] = i_rx_mask;
  end

  assign ready_set = in_attempt && i_far_valid && !ready_r && i_rx_done && mapped &&
      i_far_record.flags[FLAG_TX_MAPPED] && (i_far_record.tx_mask == rx_mask_wide);
  assign ready = ready_r || ready_set;

  // Raise the link when both sides are ready, or when the far side's data starts
  assign link_up_set = in_attempt &&
      ((i_far_valid && ready && i_far_record.flags[FLAG_READY]) || i_sod);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !attempt_nxt) begin
      tx_mapped_r <= 1'b0;
      tx_mask_r   <= '0;
      ready_r     <= 1'b0;
      link_up_r   <= 1'b0;
    end else begin
      if (map_set) begin
        tx_mapped_r <= 1'b1;
        tx_mask_r   <= i_far_record.rx_mask[LANES-1:0];
      end
      if (ready_set) begin
        ready_r <= 1'b1;
      end
      if (link_up_set) begin
        link_up_r <= 1'b1;
      end
    end
  end

  // Next state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      TRAIN_OFF: begin
        if (off_count_r == OFF_LAST) begin
          state_nxt = TRAIN_WAIT_EN;
        end
      end

      TRAIN_WAIT_EN: begin
        if (i_link_en) begin
          state_nxt = TRAIN_LOCK;
        end
      end

      TRAIN_LOCK, TRAIN_TEST, TRAIN_EXCHANGE, TRAIN_READY, TRAIN_LINKED, TRAIN_DATA: begin
        if (stop) begin
          state_nxt = TRAIN_OFF;
        end else if (i_sod || i_rx_data_mode || state_r == TRAIN_DATA) begin
          state_nxt = TRAIN_DATA;
        end else if (link_up_r || link_up_set) begin
          state_nxt = TRAIN_LINKED;
        end else if (ready) begin
          state_nxt = TRAIN_READY;
        end else if (i_rx_done) begin
          state_nxt = TRAIN_EXCHANGE;
        end else if (i_rx_testing) begin
          state_nxt = TRAIN_TEST;
        end else begin
          state_nxt = TRAIN_LOCK;
        end
      end

      default: state_nxt = TRAIN_OFF;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TRAIN_OFF;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Register the events. Data mode for the counters is receive data mode.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_attempt_r <= 1'b0;
      event_fail_r    <= 1'b0;
      event_timeout_r <= 1'b0;
      event_end_r     <= 1'b0;
      fail_reason_r   <= FAIL_NONE;
      end_cause_r     <= END_LINK_EN;
    end else begin
      event_attempt_r <= attempt_start;
      event_fail_r    <= stop && !i_rx_data_mode;
      event_timeout_r <= stop && !i_rx_data_mode && fail_reason == FAIL_TIMEOUT;
      event_end_r     <= stop && i_rx_data_mode;
      if (stop) begin
        fail_reason_r <= fail_reason;
        end_cause_r   <= end_cause;
      end
    end
  end

  assign o_state                 = state_r;
  assign o_flags[FLAG_RX_DONE]   = i_rx_done;
  assign o_flags[FLAG_TX_MAPPED] = tx_mapped_r;
  assign o_flags[FLAG_READY]     = ready_r;
  assign o_tx_mask               = tx_mask_r;
  assign o_tx_mapped             = tx_mapped_r;
  assign o_ready                 = ready_r;
  assign o_link_up               = link_up_r;
  assign o_event_attempt         = event_attempt_r;
  assign o_event_fail            = event_fail_r;
  assign o_fail_reason           = fail_reason_r;
  assign o_event_timeout         = event_timeout_r;
  assign o_event_end             = event_end_r;
  assign o_end_cause             = end_cause_r;

`ifndef SYNTHESIS
  // Nothing is sent or raised outside an attempt
  a_quiet_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !in_attempt |-> !o_frames_on && !o_attempt && !o_link_up && !o_tx_mapped && !o_ready);

  a_frames_in_attempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frames_on |-> o_attempt);

  // The off time lasts exactly TX_OFF_CYCLES
  a_off_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == TRAIN_OFF && state_nxt != TRAIN_OFF |-> off_count_r == OFF_LAST);

  a_off_from_attempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_attempt && !attempt_nxt |=> state_r == TRAIN_OFF && off_count_r == '0);

  // The link is up exactly in LINKED and DATA
  a_link_up_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_link_up == (state_r == TRAIN_LINKED || state_r == TRAIN_DATA));

  // Flags build on each other
  a_ready_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> o_tx_mapped);

  a_link_up_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_link_up |-> o_ready);

  // The applied mask holds at least 16 lanes and stays for the attempt
  a_tx_mask_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_mapped |-> count_lanes(
      o_tx_mask
  ) >= MIN_MASK_LANES);

  a_tx_mask_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_tx_mapped |-> o_tx_mask == '0);

  a_tx_mask_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_mapped |=> state_r == TRAIN_OFF || (o_tx_mapped && $stable(
      o_tx_mask
  )));

  // One end event per attempt, and the timeout is a failure
  a_fail_or_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_event_fail && o_event_end));

  a_timeout_fail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event_timeout |-> o_event_fail && o_fail_reason == FAIL_TIMEOUT);

  a_end_from_attempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event_fail || o_event_end |-> state_r == TRAIN_OFF && off_count_r == '0);

  // The timeout loaded at the attempt start only counts down through the attempt
  a_timer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_attempt |-> timer_nxt == timer_r || timer_nxt == timer_r - 1'b1);
`endif

endmodule
