// Deskew window, order check and delay line properties

module mh_lane_deskew_prop
  import mh_lane_pkg::*;
#(
    parameter int unsigned LANES = 6,
    parameter bit ALIGN = 1'b1,
    parameter bit TIE = 1'b0
) (
    input logic i_clk,
    input logic i_start,
    input logic i_state_valid,

    // Free constants, taken in the first cycle
    input logic [LANES-1:0]                 i_locked,
    input logic [LANES-1:0]                 i_state_ok,
    input logic [LANES-1:0][PHASE_BITS-1:0] i_skew,
    input logic [PHASE_BITS-1:0]            i_base
);

  localparam int unsigned PHASES = FRAME_WORDS;
  localparam int unsigned SERIAL_BITS = 8;
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam logic [PHASE_BITS-1:0] HALF_TURN = PHASE_BITS'(DELAY_WORDS);

  // Word of the transmitted stream with serial number n. The frame number
  // sits in the STATE field and n in the reserved bits, so that the words
  // with n mod 8 = 0 stand for the markers.
  function automatic logic [LANE_BITS-1:0] stream_word(input logic [SERIAL_BITS-1:0] serial);
    info_state_t state;
    state = '0;
    state.frame = serial[WORD_INDEX_BITS+:FRAME_NUMBER_BITS];
    state.reserved[SERIAL_BITS-1:0] = serial;
    return {state, CRC8_BITS'(0)};
  endfunction

  // Reset in the first cycle only
  logic first_r = 1'b1;
  logic rst_n;
  logic [3:0] age_r = '0;
  logic settled;
  logic [SERIAL_BITS-1:0] time_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    time_r  <= time_r + 1'b1;
    if (age_r != '1) begin
      age_r <= age_r + 1'b1;
    end
  end

  assign rst_n   = !first_r;
  assign settled = age_r >= 4'(SETTLE_CYCLES);

  // Free constants: the lock bits, the word skew of each lane, the phase of a
  // word without skew, and which STATE words have a good CRC
  logic [LANES-1:0] locked_r;
  logic [LANES-1:0] state_ok_r;
  logic [LANES-1:0][PHASE_BITS-1:0] skew_r;
  logic [PHASE_BITS-1:0] base_r;

  always_ff @(posedge i_clk) begin
    if (first_r) begin
      locked_r   <= i_locked;
      state_ok_r <= i_state_ok;
      skew_r     <= i_skew;
      base_r     <= i_base;
    end
  end

  // Marker phase of each lane
  logic [LANES-1:0][PHASE_BITS-1:0] phase;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      phase[l] = base_r + skew_r[l];
    end
  end

  // Spread of the locked lanes' skews, and two groups exactly four apart
  logic [PHASE_BITS-1:0] skew_min;
  logic [PHASE_BITS-1:0] skew_max;
  logic between;
  logic min_ok;
  logic max_ok;
  logic in_range;
  logic tie;

  always_comb begin
    skew_min = '1;
    skew_max = '0;
    for (int l = 0; l < LANES; l++) begin
      if (locked_r[l] && skew_r[l] < skew_min) begin
        skew_min = skew_r[l];
      end
      if (locked_r[l] && skew_r[l] > skew_max) begin
        skew_max = skew_r[l];
      end
    end
    between = 1'b0;
    min_ok  = 1'b0;
    max_ok  = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      between |= locked_r[l] && skew_r[l] > skew_min && skew_r[l] < skew_max;
      min_ok  |= locked_r[l] && state_ok_r[l] && skew_r[l] == skew_min;
      max_ok  |= locked_r[l] && state_ok_r[l] && skew_r[l] == skew_max;
    end
  end

  assign in_range = locked_r == '0 || skew_max - skew_min < PHASE_BITS'(DESKEW_WORDS);
  assign tie = locked_r != '0 && skew_max - skew_min == HALF_TURN && !between;

  // Each group of a tie shows at least one good STATE word, which the order
  // check needs. The task with TIE set takes only ties.
  always_ff @(posedge i_clk) begin
    if (rst_n && tie) begin
      assume (min_ok && max_ok);
    end
    if (rst_n && TIE) begin
      assume (tie);
    end
  end

  // Start the deskew once after reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (i_start && rst_n) begin
      started_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r || !rst_n) begin
      assume (!i_start);
    end
  end

  // Deskew
  logic done;
  logic pending;
  logic [LANES-1:0] window;
  logic [LANES-1:0][DELAY_BITS-1:0] delay;
  logic [PHASE_BITS-1:0] marker_phase;
  logic [LANES-1:0][FRAME_NUMBER_BITS-1:0] state_frame;

  mh_lane_deskew #(
      .LANES(LANES)
  ) u_deskew (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_clear       (1'b0),
      .i_start       (i_start),
      .i_locked      (locked_r),
      .i_phase       (phase),
      .i_state_valid (i_state_valid),
      .i_state_frame (state_frame),
      .i_state_ok    (state_ok_r),
      .o_done        (done),
      .o_pending     (pending),
      .o_window      (window),
      .o_delay       (delay),
      .o_marker_phase(marker_phase)
  );

  // Deskewed words settle one cycle after the delays are placed. The order
  // check reads the STATE words only then, in any frame after it.
  logic done_r = 1'b0;
  logic words_ready;

  always_ff @(posedge i_clk) begin
    done_r <= rst_n && done;
  end

  assign words_ready = rst_n && done && done_r && settled;

  always_ff @(posedge i_clk) begin
    if (!(words_ready && time_r[PHASE_BITS-1:0] == marker_phase + PHASE_BITS'(WORD_INFO_STATE))) begin
      assume (!i_state_valid);
    end
  end

  // Locked lanes of each phase and of each window start
  logic [PHASES-1:0][LANE_COUNT_BITS-1:0] histogram_ref;
  logic [PHASES-1:0][LANE_COUNT_BITS-1:0] span_ref;
  logic [PHASES-1:0][LANES-1:0] members;

  always_comb begin
    for (int w = 0; w < PHASES; w++) begin
      histogram_ref[w] = '0;
      for (int l = 0; l < LANES; l++) begin
        histogram_ref[w] += LANE_COUNT_BITS'(locked_r[l] && phase[l] == PHASE_BITS'(w));
        members[w][l] = locked_r[l] && PHASE_BITS'(phase[l] - PHASE_BITS'(w)) < PHASE_BITS'(DESKEW_WORDS);
      end
    end
    for (int w = 0; w < PHASES; w++) begin
      span_ref[w] = '0;
      for (int k = 0; k < DESKEW_WORDS; k++) begin
        span_ref[w] += histogram_ref[(w+k)%PHASES];
      end
    end
  end

  // Every locked lane's phase within one span of five phases
  logic phases_in_span;

  always_comb begin
    phases_in_span = 1'b0;
    for (int w = 0; w < PHASES; w++) begin
      phases_in_span |= members[w] == locked_r;
    end
  end

  // Window start that the deskew uses, and the one it placed first, before
  // any turn by the order check
  logic [PHASE_BITS-1:0] start;
  logic [PHASE_BITS-1:0] first_start_r;
  logic [PHASE_BITS-1:0] turned_start;
  logic tie_first;

  assign start = u_deskew.start_r;

  always_ff @(posedge i_clk) begin
    if (u_deskew.start_valid_r && !u_deskew.order_checked_r) begin
      first_start_r <= start;
    end
  end

  assign turned_start = first_start_r + HALF_TURN;
  assign tie_first = span_ref[turned_start] == span_ref[first_start_r] &&
      histogram_ref[first_start_r] != '0 && histogram_ref[turned_start] != '0;

  // Delays and common marker of the window in use
  logic [LANES-1:0][PHASE_BITS-1:0] relative;
  logic [PHASE_BITS-1:0] late;
  logic [LANES-1:0][DELAY_BITS-1:0] delay_ref;

  always_comb begin
    late = '0;
    for (int l = 0; l < LANES; l++) begin
      relative[l] = phase[l] - start;
      if (members[start][l] && relative[l] > late) begin
        late = relative[l];
      end
    end
    for (int l = 0; l < LANES; l++) begin
      delay_ref[l] = members[start][l] ? DELAY_BITS'(late - relative[l]) : '0;
    end
  end

  logic placed;

  assign placed = rst_n && done && !pending;

  // Any lock bits and phases: the lowest fullest window first, a turn by
  // four only on a tie, delays that bring every window marker to one phase
  always_ff @(posedge i_clk) begin
    if (rst_n && done) begin
      a_window : assert (window == members[start]);
      a_delays : assert (delay == delay_ref);
      a_marker_phase : assert (marker_phase == start + late + PHASE_BITS'(1));
      a_turn : assert (start == first_start_r || (tie_first && start == turned_start));
    end
    if (rst_n && pending) begin
      a_pending : assert (start == first_start_r && tie_first);
    end
  end

  for (genvar w = 0; w < PHASES; w++) begin : g_start
    always_ff @(posedge i_clk) begin
      if (rst_n && done) begin
        a_fullest : assert (span_ref[w] <= span_ref[first_start_r]);
      end
    end

    if (w < PHASES - 1) begin : g_lower
      always_ff @(posedge i_clk) begin
        if (rst_n && done && PHASE_BITS'(w) < first_start_r) begin
          a_lowest : assert (span_ref[w] < span_ref[first_start_r]);
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    always_ff @(posedge i_clk) begin
      if (rst_n && done) begin
        a_delay_range : assert (delay[l] <= DELAY_BITS'(DELAY_WORDS));
        if (window[l]) begin
          a_marker_aligned : assert (phase[l] + PHASE_BITS'(delay[l]) + PHASE_BITS'(1) == marker_phase);
        end
      end
    end

    // With the phases within one span every locked lane is in the window once
    // the order is settled. With the skews within five words the delays also
    // line up the same frame on every lane.
    always_ff @(posedge i_clk) begin
      if (placed && phases_in_span) begin
        a_all_in_window : assert (window[l] == locked_r[l]);
      end
      if (placed && in_range && locked_r[l] && (TIE || !tie)) begin
        a_frame_aligned : assert (delay[l] == DELAY_BITS'(skew_max - skew_r[l]));
      end
    end
  end

  // Invariants on the deskew stages that let induction close
  logic stages_busy;

  assign stages_busy = u_deskew.histogram_valid_r || u_deskew.span_valid_r ||
      u_deskew.start_valid_r || u_deskew.order_a_r || u_deskew.order_b_r;

  always_ff @(posedge i_clk) begin
    if (rst_n && !started_r) begin
      a_idle : assert (!done && !pending && !stages_busy && !u_deskew.order_checked_r);
    end
    if (rst_n && started_r) begin
      a_snapshot : assert (u_deskew.locked_r == locked_r && u_deskew.phase_r == phase &&
                           u_deskew.histogram_r == histogram_ref);
    end
    if (rst_n && started_r && !u_deskew.histogram_valid_r) begin
      a_spans : assert (u_deskew.span_r == span_ref);
    end
    if (rst_n && (u_deskew.order_a_r || u_deskew.order_b_r)) begin
      a_order_pending : assert (pending && done);
    end
    if (rst_n && u_deskew.order_checked_r) begin
      a_order_checked : assert (!pending && (done || u_deskew.start_valid_r));
    end
  end

  // STATE frame numbers from the delay lines, or from a model of them
  if (ALIGN) begin : g_align
    logic [LANES-1:0][LANE_BITS-1:0] lane_word;
    logic [LANES-1:0][DELAY_BITS-1:0] delay_r;

    always_ff @(posedge i_clk) begin
      delay_r <= delay;
    end

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic [SERIAL_BITS-1:0] serial;
      logic [SERIAL_BITS-1:0] serial_out;
      logic locked;
      logic [SLIP_BITS-1:0] slip;
      logic [PHASE_BITS-1:0] hunt_phase;
      logic crc_ok;
      logic [ERROR_COUNT_BITS-1:0] errors;
      logic number_bad;
      info_state_t state;

      // Words reach the lane two cycles ahead of the aligned register, later by the skew
      assign serial = time_r + SERIAL_BITS'(2) - SERIAL_BITS'(base_r) - SERIAL_BITS'(skew_r[l]);
      assign serial_out = time_r - SERIAL_BITS'(1) - SERIAL_BITS'(delay_r[l]) - SERIAL_BITS'(base_r) -
          SERIAL_BITS'(skew_r[l]);

      // Hold the hunt off, so that the slip stays 0
      mh_lane_align u_align (
          .i_clk        (i_clk),
          .i_rst_n      (rst_n),
          .i_lane       (LANE_INDEX_BITS'(l)),
          .i_data       (stream_word(serial)),
          .i_ok         (1'b0),
          .i_hunt       (1'b0),
          .i_phase      (time_r[PHASE_BITS-1:0]),
          .i_delay      (delay[l]),
          .i_frame_sync (1'b0),
          .i_word_index ('0),
          .i_count      (1'b0),
          .o_locked     (locked),
          .o_slip       (slip),
          .o_phase      (hunt_phase),
          .o_word       (lane_word[l]),
          .o_word_crc_ok(crc_ok),
          .o_errors     (errors),
          .o_number_bad (number_bad)
      );

      assign state = info_state_t'(lane_word[l][LANE_BITS-1-:INFO_PAYLOAD_BITS]);
      assign state_frame[l] = state.frame;

      // Each lane leaves the delay line with the word its delay selects, the
      // window markers at the common marker phase, and in range every locked
      // lane with the latest lane's word
      always_ff @(posedge i_clk) begin
        if (rst_n && settled) begin
          a_tap : assert (lane_word[l] == stream_word(serial_out));
        end
        if (words_ready && window[l]) begin
          a_marker_out : assert ((lane_word[l][CRC8_BITS+:PHASE_BITS] == '0) ==
                                 (time_r[PHASE_BITS-1:0] == marker_phase));
        end
        if (words_ready && !pending && in_range && locked_r[l] && (TIE || !tie)) begin
          a_word_aligned : assert (lane_word[l] == stream_word(time_r - SERIAL_BITS'(1) -
                                   SERIAL_BITS'(base_r) - SERIAL_BITS'(skew_max)));
        end
      end

`ifndef SYNTHESIS
      a_sva_tap :
      assert property (@(posedge i_clk) disable iff (!rst_n) settled |-> lane_word[l] == stream_word(serial_out));

      a_sva_word_aligned :
      assert property (@(posedge i_clk) disable iff (!rst_n)
          words_ready && !pending && in_range && locked_r[l] |->
          lane_word[l] == stream_word(time_r - SERIAL_BITS'(1) - SERIAL_BITS'(base_r) - SERIAL_BITS'(skew_max)));
`endif
    end
  end else begin : g_line_model
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic [SERIAL_BITS-1:0] serial_out;

      assign serial_out = time_r - SERIAL_BITS'(1) - SERIAL_BITS'(delay[l]) - SERIAL_BITS'(base_r) -
          SERIAL_BITS'(skew_r[l]);
      assign state_frame[l] = serial_out[WORD_INDEX_BITS+:FRAME_NUMBER_BITS];
    end
  end

  // Reach a window spread over five phases, a tie that turns the window, and
  // a lane left out
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      c_spread : cover (placed && in_range && !tie && skew_max - skew_min == HALF_TURN);
      c_tie_turned : cover (placed && tie && start == turned_start);
      c_tie_kept : cover (placed && tie && start == first_start_r && u_deskew.order_checked_r);
      c_outside : cover (placed && (locked_r & ~window) != '0);
    end
  end

`ifndef SYNTHESIS
  // The window members, the turn and the frame alignment for simulation.
  // The unit checks the window size, its lock bits and the marker phase.
  a_sva_window :
  assert property (@(posedge i_clk) disable iff (!rst_n) done |-> window == members[start]);

  a_sva_turn :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      done |-> start == first_start_r || (tie_first && start == turned_start));

  a_sva_all_in_window :
  assert property (@(posedge i_clk) disable iff (!rst_n) placed && phases_in_span |-> window == locked_r);

  for (genvar l = 0; l < LANES; l++) begin : g_sva_lane
    a_sva_frame_aligned :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        placed && in_range && locked_r[l] |-> delay[l] == DELAY_BITS'(skew_max - skew_r[l]));
  end
`endif

endmodule
