// Lane repair receiver

module mh_lane_rx
  import mh_lane_pkg::*;
#(
    parameter int unsigned LANES = LOGICAL_LANES + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // PHY lanes
    input logic [LANES-1:0][LANE_BITS-1:0] i_lane_rx_data,
    input logic [LANES-1:0]                i_lane_rx_ok,

    // Training and configuration
    input logic                        i_attempt,
    input logic [           LANES-1:0] i_lane_disable,
    input logic [TEST_FRAMES_BITS-1:0] i_test_frames,
    input logic [ERROR_COUNT_BITS-1:0] i_err_limit,
    input logic                        i_ready,

    // Evaluation
    output logic                       o_testing,
    output logic                       o_rx_done,
    output logic                       o_eval,
    output logic                       o_eval_fail,
    output logic [          LANES-1:0] o_rx_mask,
    output logic [LANE_COUNT_BITS-1:0] o_good_count,
    output logic [LANE_COUNT_BITS-1:0] o_newly_bad,

    // Restart causes
    output logic o_far_restart,
    output logic o_lane_down,

    // Far record
    output logic        o_far_valid,
    output far_record_t o_far_record,

    // Data mode
    output logic                 o_sod,
    output logic                 o_data_mode,
    output logic [WORD_BITS-1:0] o_rx_data,
    output logic                 o_rx_valid,

    // Receive map
    output logic [LOGICAL_LANES-1:0][LANE_INDEX_BITS-1:0] o_source,

    // Lane results
    output logic         [LANES-1:0]                       o_lane_locked,
    output lane_reason_e [LANES-1:0]                       o_lane_reason,
    output logic         [LANES-1:0][       SLIP_BITS-1:0] o_lane_slip,
    output logic         [LANES-1:0][      DELAY_BITS-1:0] o_lane_delay,
    output logic         [LANES-1:0][      PHASE_BITS-1:0] o_lane_phase,
    output logic         [LANES-1:0][ERROR_COUNT_BITS-1:0] o_lane_errors
);

  localparam int unsigned SPARE_LANES = LANES - LOGICAL_LANES;
  localparam int unsigned WAIT_BITS = $clog2(LOCK_WAIT_CYCLES);
  localparam int unsigned SETTLE_BITS = 2;

  // The aligner adds a word's errors to its count two cycles after the word, so the
  // evaluation waits one cycle in SETTLE. Its deskew tap follows i_delay at once, so
  // frame sync needs no wait after the delays change.
  localparam logic [SETTLE_BITS-1:0] COUNT_SETTLE_CYCLES = SETTLE_BITS'(1);

  typedef enum logic [2:0] {
    STEP_LOCK,
    STEP_DESKEW,
    STEP_SYNC,
    STEP_REFILL,
    STEP_TEST,
    STEP_SETTLE,
    STEP_EVAL,
    STEP_DONE
  } step_e;

  if (LANES < LOGICAL_LANES || LANES > MAX_LANES) begin : g_lanes_check
    $error("LANES must be between LOGICAL_LANES and MAX_LANES");
  end

  // Receiver steps
  step_e step_r;
  step_e step_nxt;
  logic [PHASE_BITS-1:0] phase_r;
  logic wait_started_r;
  logic [WAIT_BITS-1:0] wait_count_r;
  logic lock_waiting;
  logic lock_end;
  logic lock_end_r;
  logic [SETTLE_BITS-1:0] settle_r;
  logic [WORD_INDEX_BITS-1:0] word_index_nxt;
  logic [WORD_INDEX_BITS-1:0] word_index_r;
  logic frame_sync_nxt;
  logic frame_sync_r;
  logic frame_end;
  logic [TEST_FRAMES_BITS-1:0] test_frames_r;
  logic [TEST_FRAMES_BITS-1:0] test_left_r;
  logic count;
  logic eval_start;

  // Lane state in this attempt
  logic [LANES-1:0] locked_now;
  logic [LANES-1:0] locked_r;
  logic [LANES-1:0] fell_r;
  logic [LANES-1:0] number_bad_r;
  logic [LANES-1:0] voting;

  // Aligners
  logic [LANES-1:0] lane_locked;
  logic [LANES-1:0][SLIP_BITS-1:0] lane_slip;
  logic [LANES-1:0][PHASE_BITS-1:0] lane_phase;
  logic [LANES-1:0][LANE_BITS-1:0] lane_word;
  logic [LANES-1:0] lane_crc_ok;
  logic [LANES-1:0][ERROR_COUNT_BITS-1:0] lane_errors;
  logic [LANES-1:0] lane_number_bad;

  // Deskew
  logic deskew_done;
  logic deskew_pending;
  logic state_valid;
  info_state_t [LANES-1:0] lane_state;
  logic [LANES-1:0][FRAME_NUMBER_BITS-1:0] lane_frame;
  logic [LANES-1:0] window;
  logic [LANES-1:0][DELAY_BITS-1:0] delay;
  logic [PHASE_BITS-1:0] marker_phase;

  // Evaluation and map
  logic [LANES-1:0] frame_bad;
  logic rx_done;
  logic [LANES-1:0] select;
  logic [LOGICAL_LANES-1:0][SPARE_LANES:0] offset;
  logic [LANES-1:0][DELAY_BITS-1:0] delay_result_r;
  logic [LANES-1:0][SLIP_BITS-1:0] slip_result_r;
  logic [LANES-1:0][PHASE_BITS-1:0] phase_result_r;
  logic [LANES-1:0][ERROR_COUNT_BITS-1:0] errors_result_r;

  // Restart causes
  logic [LANE_COUNT_BITS-1:0] fallen_count;
  logic [LANE_COUNT_BITS-1:0] locked_count;
  logic far_restart_r;
  logic lane_down_r;

  // Data mode
  logic [LANES-1:0] sod_hit;
  logic [LANE_COUNT_BITS-1:0] sod_votes;
  logic sod_nxt;
  logic sod_r;
  logic data_mode_nxt;
  logic data_mode_r;
  logic [LOGICAL_LANES-1:0][LANE_BITS-1:0] remap;
  logic [LOGICAL_LANES-1:0][LANE_BITS-1:0] rx_data_r;

  // Count words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + PHASE_BITS'(1);
    end
  end

  // Time the lock wait from the first lane signal of the attempt
  assign lock_waiting = i_attempt && step_r == STEP_LOCK && (wait_started_r || |i_lane_rx_ok);
  assign lock_end     = lock_waiting && wait_count_r == WAIT_BITS'(LOCK_WAIT_CYCLES - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_attempt) begin
      wait_started_r <= 1'b0;
      wait_count_r   <= '0;
      lock_end_r     <= 1'b0;
    end else begin
      lock_end_r <= lock_end;
      if (lock_waiting) begin
        wait_started_r <= 1'b1;
        wait_count_r   <= wait_count_r + WAIT_BITS'(1);
      end
    end
  end

  // Track lanes locked in this attempt. The aligners clear their lock while
  // i_attempt is low, so i_attempt, which arrives late, only gates the register.
  assign locked_now = lane_locked | locked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_attempt) begin
      locked_r <= '0;
    end else begin
      locked_r <= locked_now;
    end
  end

  // Mark locked lanes that lost their signal and test lanes with a wrong number
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_attempt) begin
      fell_r       <= '0;
      number_bad_r <= '0;
    end else begin
      fell_r       <= fell_r | (locked_now & ~i_lane_rx_ok);
      number_bad_r <= number_bad_r | lane_number_bad;
    end
  end

  // Number the deskewed words from the common marker
  assign word_index_nxt = phase_r + PHASE_BITS'(1) - marker_phase;
  assign frame_sync_nxt = i_attempt && deskew_done &&
      (frame_sync_r || (step_r == STEP_SYNC && word_index_nxt == WORD_MARKER));
  assign frame_end = frame_sync_r && word_index_r == WORD_INDEX_BITS'(FRAME_WORDS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_sync_r <= 1'b0;
      word_index_r <= '0;
    end else begin
      frame_sync_r <= frame_sync_nxt;
      word_index_r <= frame_sync_nxt ? word_index_nxt : '0;
    end
  end

  // Step through lock, deskew, test and evaluation
  always_comb begin
    step_nxt = step_r;
    case (step_r)
      STEP_LOCK: begin
        if (lock_end) begin
          step_nxt = STEP_DESKEW;
        end
      end

      STEP_DESKEW: begin
        if (deskew_done) begin
          step_nxt = STEP_SYNC;
        end
      end

      STEP_SYNC: begin
        if (!deskew_done) begin
          step_nxt = STEP_DESKEW;
        end else if (frame_sync_nxt) begin
          step_nxt = STEP_REFILL;
        end
      end

      // Let the first frame refill the PRBS checkers, and sync again when the
      // order check flips the window
      STEP_REFILL: begin
        if (!deskew_done) begin
          step_nxt = STEP_DESKEW;
        end else if (frame_end && !deskew_pending) begin
          step_nxt = STEP_TEST;
        end
      end

      STEP_TEST: begin
        if (frame_end && test_left_r == '0) begin
          step_nxt = STEP_SETTLE;
        end
      end

      STEP_SETTLE: begin
        if (eval_start) begin
          step_nxt = STEP_EVAL;
        end
      end

      STEP_EVAL: begin
        if (o_eval) begin
          step_nxt = STEP_DONE;
        end
      end

      STEP_DONE: step_nxt = STEP_DONE;
      default:   step_nxt = STEP_LOCK;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_attempt) begin
      step_r <= STEP_LOCK;
    end else begin
      step_r <= step_nxt;
    end
  end

  // Wait for the last error counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || step_nxt != step_r) begin
      settle_r <= '0;
    end else if (settle_r != '1) begin
      settle_r <= settle_r + SETTLE_BITS'(1);
    end
  end

  assign eval_start = step_r == STEP_SETTLE && settle_r == COUNT_SETTLE_CYCLES;

  // Sample the test length for the attempt. The register follows TEST_FRAMES until the
  // attempt starts, so it keeps the value of the cycle in which the timeout is loaded.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_frames_r <= TEST_FRAMES_DEFAULT;
    end else if (!i_attempt) begin
      test_frames_r <= i_test_frames;
    end
  end

  // Count the test frames
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_left_r <= '0;
    end else if (step_r == STEP_REFILL) begin
      test_left_r <= test_frames_r - TEST_FRAMES_BITS'(1);
    end else if (step_r == STEP_TEST && frame_end) begin
      test_left_r <= test_left_r - TEST_FRAMES_BITS'(1);
    end
  end

  assign count = step_r == STEP_TEST;

  // Lane aligners
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    mh_lane_align u_align (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_lane       (LANE_INDEX_BITS'(l)),
        .i_data       (i_lane_rx_data[l]),
        .i_ok         (i_lane_rx_ok[l]),
        .i_hunt       (i_attempt),
        .i_phase      (phase_r),
        .i_delay      (delay[l]),
        .i_frame_sync (frame_sync_r),
        .i_word_index (word_index_r),
        .i_count      (count && window[l]),
        .o_locked     (lane_locked[l]),
        .o_slip       (lane_slip[l]),
        .o_phase      (lane_phase[l]),
        .o_word       (lane_word[l]),
        .o_word_crc_ok(lane_crc_ok[l]),
        .o_errors     (lane_errors[l]),
        .o_number_bad (lane_number_bad[l])
    );
  end

  // Choose the deskew window at the end of the lock wait, and check its order with
  // the STATE words of the first common frame
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_state[l] = info_state_t'(lane_word[l][LANE_BITS-1-:INFO_PAYLOAD_BITS]);
      lane_frame[l] = lane_state[l].frame;
    end
  end

  assign state_valid = step_r == STEP_REFILL && frame_sync_r && word_index_r == WORD_INFO_STATE;

  mh_lane_deskew #(
      .LANES(LANES)
  ) u_deskew (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (!i_attempt),
      .i_start       (lock_end_r),
      .i_locked      (locked_now),
      .i_phase       (lane_phase),
      .i_state_valid (state_valid),
      .i_state_frame (lane_frame),
      .i_state_ok    (lane_crc_ok),
      .o_done        (deskew_done),
      .o_pending     (deskew_pending),
      .o_window      (window),
      .o_delay       (delay),
      .o_marker_phase(marker_phase)
  );

  // Read the far record from every frame after deskew
  assign voting = rx_done ? select : window & ~fell_r;

  mh_lane_vote #(
      .LANES(LANES)
  ) u_vote (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (!i_attempt || step_r == STEP_DESKEW),
      .i_word      (lane_word),
      .i_crc_ok    (lane_crc_ok),
      .i_frame_sync(frame_sync_r),
      .i_word_index(word_index_r),
      .i_vote      (!data_mode_r && !sod_r),
      .i_voting    (voting),
      .o_far_valid (o_far_valid),
      .o_far_record(o_far_record),
      .i_check     (count),
      .i_window    (window),
      .o_frame_bad (frame_bad)
  );

  // Evaluate the lanes after the test
  mh_lane_eval #(
      .LANES(LANES)
  ) u_eval (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (!i_attempt),
      .i_start       (eval_start),
      .i_lane_disable(i_lane_disable),
      .i_err_limit   (i_err_limit),
      .i_locked      (locked_now),
      .i_window      (window),
      .i_fell        (fell_r),
      .i_number_bad  (number_bad_r),
      .i_frame_bad   (frame_bad),
      .i_errors      (lane_errors),
      .o_reason      (o_lane_reason),
      .o_eval        (o_eval),
      .o_eval_fail   (o_eval_fail),
      .o_good_count  (o_good_count),
      .o_newly_bad   (o_newly_bad),
      .o_rx_done     (rx_done),
      .o_rx_mask     (o_rx_mask),
      .o_select      (select),
      .o_offset      (offset),
      .o_source      (o_source)
  );

  assign o_rx_done = rx_done;
  assign o_testing = step_r inside {STEP_DESKEW, STEP_SYNC, STEP_REFILL, STEP_TEST, STEP_SETTLE,
      STEP_EVAL} && !o_eval;

  // Keep the lane results of the last evaluation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_result_r  <= '0;
      slip_result_r   <= '0;
      phase_result_r  <= '0;
      errors_result_r <= '0;
    end else if (eval_start) begin
      delay_result_r  <= delay;
      slip_result_r   <= lane_slip;
      phase_result_r  <= lane_phase;
      errors_result_r <= lane_errors;
    end
  end

  assign o_lane_locked = lane_locked;
  assign o_lane_slip   = slip_result_r;
  assign o_lane_delay  = delay_result_r;
  assign o_lane_phase  = phase_result_r;
  assign o_lane_errors = errors_result_r;

  // Restart when most locked lanes lose their signal before the mask is set
  assign fallen_count  = LANE_COUNT_BITS'($countones(locked_now & ~i_lane_rx_ok));
  assign locked_count  = LANE_COUNT_BITS'($countones(locked_now));

  // Report a selected lane down from the mask on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      far_restart_r <= 1'b0;
      lane_down_r   <= 1'b0;
    end else begin
      far_restart_r <= i_attempt && !rx_done && {fallen_count, 1'b0} > {1'b0, locked_count};
      lane_down_r   <= i_attempt && rx_done && |(select & ~i_lane_rx_ok);
    end
  end

  assign o_far_restart = far_restart_r;
  assign o_lane_down   = lane_down_r;

  // Take SOD from most selected lanes in one deskewed word. The compare and the count
  // share one cycle, so that o_rx_valid rises with the word after SOD.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      sod_hit[l] = select[l] && lane_word[l] == SOD_WORD;
    end
  end

  assign sod_votes = LANE_COUNT_BITS'($countones(sod_hit));
  assign sod_nxt = i_attempt && i_ready && rx_done && !data_mode_r && !sod_r &&
      sod_votes >= LANE_COUNT_BITS'(SOD_VOTES);
  assign data_mode_nxt = i_attempt && (data_mode_r || sod_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sod_r       <= 1'b0;
      data_mode_r <= 1'b0;
    end else begin
      sod_r       <= sod_nxt;
      data_mode_r <= data_mode_nxt;
    end
  end

  assign o_sod       = sod_r;
  assign o_data_mode = data_mode_r;
  assign o_rx_valid  = data_mode_r;

  // Remap the selected lanes into the output word
  always_comb begin
    for (int i = 0; i < LOGICAL_LANES; i++) begin
      remap[i] = '0;
      for (int k = 0; k <= SPARE_LANES; k++) begin
        remap[i] |= offset[i][k] ? lane_word[i+k] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !data_mode_nxt) begin
      rx_data_r <= '0;
    end else begin
      rx_data_r <= remap;
    end
  end

  assign o_rx_data = WORD_BITS'(rx_data_r);

`ifndef SYNTHESIS
  logic [TEST_FRAMES_BITS-1:0] test_frames_run_r;

  // Data mode follows SOD within the attempt
  a_valid_in_attempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_valid |-> $past(i_attempt));

  a_valid_after_sod :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_rx_valid) |-> $past(o_sod));

  a_data_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rx_valid |-> o_rx_data == '0);

  a_sod_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sod_nxt |-> i_ready && rx_done);

  a_sod_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sod |-> !o_data_mode);

  a_data_mode_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_data_mode |-> rx_done);

  // Mask and map hold after RX_DONE
  a_mask_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_done && i_attempt |=> $stable(
      {o_rx_mask, o_source, offset}
  ));

  // Restart causes in their own phases
  a_far_restart_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_far_restart |-> $past(!rx_done));

  a_lane_down_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lane_down |-> $past(rx_done));

  // Steps stay in order
  a_test_frames_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_REFILL |-> test_frames_r != '0);

  a_window_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (window & ~locked_now) == '0);

  a_test_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count |-> deskew_done && !deskew_pending);

  a_count_synced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count |-> frame_sync_r);

  a_eval_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eval |-> step_r == STEP_EVAL);

  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    a_delay_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) delay[l] <= DELAY_BITS'(DELAY_WORDS));

    a_result_delay_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_lane_delay[l] <= DELAY_BITS'(DELAY_WORDS));

    a_locked_sticky :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_attempt && locked_r[l] |=> locked_r[l]);

    // Error counts are final before the evaluation samples them
    a_errors_final :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r == STEP_EVAL |-> $stable(
        lane_errors[l]
    ));
  end

  // Count the frames of the running test
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || step_r != STEP_TEST) begin
      test_frames_run_r <= '0;
    end else if (frame_end) begin
      test_frames_run_r <= test_frames_run_r + TEST_FRAMES_BITS'(1);
    end
  end

  // The test runs the length sampled at the attempt start
  a_test_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_TEST && step_nxt != STEP_TEST |->
      test_frames_run_r + TEST_FRAMES_BITS'(1) == test_frames_r);

  // The sampled length holds through the attempt
  a_test_frames_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_attempt |=> $stable(test_frames_r));
`endif

endmodule
