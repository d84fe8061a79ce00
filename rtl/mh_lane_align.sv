// Lane aligner and deskew tap

module mh_lane_align
  import mh_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lane
    // The lane number is a port rather than a parameter, so that one hardened
    // aligner can serve every lane. It is tied to a constant.
    input logic [LANE_INDEX_BITS-1:0] i_lane,
    input logic [      LANE_BITS-1:0] i_data,
    input logic                       i_ok,

    // Receiver control
    input logic                       i_hunt,
    input logic [     PHASE_BITS-1:0] i_phase,
    input logic [     DELAY_BITS-1:0] i_delay,
    input logic                       i_frame_sync,
    input logic [WORD_INDEX_BITS-1:0] i_word_index,
    input logic                       i_count,

    // Lock
    output logic                  o_locked,
    output logic [ SLIP_BITS-1:0] o_slip,
    output logic [PHASE_BITS-1:0] o_phase,

    // Deskewed word and test results
    output logic [       LANE_BITS-1:0] o_word,
    output logic                        o_word_crc_ok,
    output logic [ERROR_COUNT_BITS-1:0] o_errors,
    output logic                        o_number_bad
);

  localparam int unsigned WINDOW_BITS = 2 * LANE_BITS;
  localparam int unsigned WINDOW_INDEX_BITS = $clog2(WINDOW_BITS);
  localparam int unsigned FRAME_COUNT_BITS = $clog2(LOCK_FRAMES);
  localparam int unsigned WORD_ERROR_BITS = $clog2(LANE_BITS + 1);
  localparam int unsigned SETTLE_BITS = 3;

  // Flags lag the slip register by two cycles, and the first word after i_ok rises
  // by four, so the hunt ignores that many flags after a slip or a start.
  localparam logic [SETTLE_BITS-1:0] SLIP_SETTLE = 3'd2;
  localparam logic [SETTLE_BITS-1:0] START_SETTLE = 3'd4;

  typedef enum logic [1:0] {
    HUNT_SEARCH,
    HUNT_CHECK,
    HUNT_LOCKED
  } hunt_state_e;

  // Input and alignment
  logic [LANE_BITS-1:0] in_r;
  logic [LANE_BITS-1:0] in_rr;
  logic [WINDOW_BITS-1:0] window;
  logic [LANE_BITS-1:0] aligned_r;
  logic aligned_crc_ok;

  // Delay line, tap 0 is the aligned register
  logic [LANE_BITS-1:0] tap[DESKEW_WORDS];
  logic tap_crc_ok[DESKEW_WORDS];
  logic [LANE_BITS-1:0] tap_r[1:DELAY_WORDS];
  logic tap_crc_ok_r[1:DELAY_WORDS];
  logic [LANE_BITS-1:0] word_r;
  logic word_crc_ok_r;

  // Hunt flags, one cycle behind the aligned register
  logic marker_r;
  logic info_crc_ok;
  logic [PHASE_BITS-1:0] seen_phase_r;

  // Hunt and lock
  hunt_state_e state_r;
  hunt_state_e state_nxt;
  logic [SLIP_BITS-1:0] slip_r;
  logic [SLIP_BITS-1:0] slip_nxt;
  logic [SETTLE_BITS-1:0] settle_r;
  logic [SETTLE_BITS-1:0] settle_nxt;
  logic [WORD_INDEX_BITS-1:0] position_r;
  logic [WORD_INDEX_BITS-1:0] position_nxt;
  logic [FRAME_COUNT_BITS-1:0] frames_r;
  logic [FRAME_COUNT_BITS-1:0] frames_nxt;
  logic [PHASE_BITS-1:0] hunt_phase_r;
  logic [PHASE_BITS-1:0] hunt_phase_nxt;
  logic [PHASE_BITS-1:0] phase_r;
  logic [PHASE_BITS-1:0] phase_nxt;
  logic slip_next;

  // Test checks
  logic [PRBS_BITS-1:0] prbs_r;
  logic [LANE_BITS+PRBS_BITS-1:0] prbs_stream;
  logic [LANE_BITS-1:0] prbs_miss;
  logic word_is_prbs;
  logic [WORD_ERROR_BITS-1:0] word_errors;
  logic [WORD_ERROR_BITS-1:0] word_errors_r;
  logic count_r;
  logic [ERROR_COUNT_BITS:0] errors_sum;
  logic [ERROR_COUNT_BITS-1:0] errors_r;
  logic number_bad_r;
  logic [LANE_INDEX_BITS-1:0] word_lane;

  // Register the lane twice
  always_ff @(posedge i_clk) begin
    in_r  <= i_data;
    in_rr <= in_r;
  end

  // Slip the window, which a 32-way mux per bit does in one stage
  assign window = {in_r, in_rr};

  always_ff @(posedge i_clk) begin
    aligned_r <= window[WINDOW_INDEX_BITS'(LANE_BITS)-WINDOW_INDEX_BITS'(slip_r)+:LANE_BITS];
  end

  assign aligned_crc_ok = (crc8(aligned_r[LANE_BITS-1:CRC8_BITS]) == aligned_r[CRC8_BITS-1:0]);

  // Look for the marker
  always_ff @(posedge i_clk) begin
    marker_r     <= (aligned_r == FRAME_MARKER);
    seen_phase_r <= i_phase;
  end

  // Delay the aligned word and its CRC flag
  always_comb begin
    tap[0]        = aligned_r;
    tap_crc_ok[0] = aligned_crc_ok;
    for (int d = 1; d < DESKEW_WORDS; d++) begin
      tap[d]        = tap_r[d];
      tap_crc_ok[d] = tap_crc_ok_r[d];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 1; d < DESKEW_WORDS; d++) begin
      tap_r[d]        <= tap[d-1];
      tap_crc_ok_r[d] <= tap_crc_ok[d-1];
    end
  end

  assign info_crc_ok = tap_crc_ok_r[1];

  // Pick the deskew tap, the last one for any delay past the line
  always_ff @(posedge i_clk) begin
    word_r        <= tap[DELAY_WORDS];
    word_crc_ok_r <= tap_crc_ok[DELAY_WORDS];
    for (int d = 0; d < DELAY_WORDS; d++) begin
      if (i_delay == DELAY_BITS'(d)) begin
        word_r        <= tap[d];
        word_crc_ok_r <= tap_crc_ok[d];
      end
    end
  end

  assign o_word        = word_r;
  assign o_word_crc_ok = word_crc_ok_r;

  // Hunt for the marker one slip per frame, then check LOCK_FRAMES frames
  always_comb begin
    state_nxt      = state_r;
    slip_nxt       = slip_r;
    settle_nxt     = settle_r;
    position_nxt   = position_r;
    frames_nxt     = frames_r;
    hunt_phase_nxt = hunt_phase_r;
    phase_nxt      = phase_r;
    slip_next      = 1'b0;

    if (!i_hunt) begin
      state_nxt      = HUNT_SEARCH;
      slip_nxt       = '0;
      settle_nxt     = START_SETTLE;
      position_nxt   = '0;
      frames_nxt     = '0;
      hunt_phase_nxt = '0;
      phase_nxt      = '0;
    end else if (state_r == HUNT_LOCKED) begin
      state_nxt = HUNT_LOCKED;
    end else if (!i_ok) begin
      state_nxt    = HUNT_SEARCH;
      settle_nxt   = START_SETTLE;
      position_nxt = '0;
      frames_nxt   = '0;
    end else if (settle_r != '0) begin
      settle_nxt = settle_r - 1'b1;
    end else begin
      case (state_r)
        HUNT_SEARCH: begin
          if (marker_r) begin
            state_nxt      = HUNT_CHECK;
            position_nxt   = WORD_INFO_STATE;
            frames_nxt     = '0;
            hunt_phase_nxt = seen_phase_r;
          end else if (position_r == WORD_INDEX_BITS'(FRAME_WORDS - 1)) begin
            slip_next = 1'b1;
          end else begin
            position_nxt = position_r + 1'b1;
          end
        end

        // Expect the marker every FRAME_WORDS words and good info words after it
        HUNT_CHECK: begin
          position_nxt = position_r + 1'b1;
          if (position_r == WORD_MARKER) begin
            slip_next = !marker_r;
          end else if (position_r <= WORD_INFO_TX_MASK) begin
            if (!info_crc_ok) begin
              slip_next = 1'b1;
            end else if (position_r == WORD_INFO_TX_MASK) begin
              if (frames_r == FRAME_COUNT_BITS'(LOCK_FRAMES - 1)) begin
                state_nxt = HUNT_LOCKED;
                phase_nxt = hunt_phase_r;
              end else begin
                frames_nxt = frames_r + 1'b1;
              end
            end
          end
        end

        HUNT_LOCKED: state_nxt = HUNT_LOCKED;
        default: state_nxt = HUNT_SEARCH;
      endcase

      if (slip_next) begin
        state_nxt    = HUNT_SEARCH;
        slip_nxt     = slip_r + 1'b1;
        settle_nxt   = SLIP_SETTLE;
        position_nxt = '0;
        frames_nxt   = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= HUNT_SEARCH;
      slip_r       <= '0;
      settle_r     <= START_SETTLE;
      position_r   <= '0;
      frames_r     <= '0;
      hunt_phase_r <= '0;
      phase_r      <= '0;
    end else begin
      state_r      <= state_nxt;
      slip_r       <= slip_nxt;
      settle_r     <= settle_nxt;
      position_r   <= position_nxt;
      frames_r     <= frames_nxt;
      hunt_phase_r <= hunt_phase_nxt;
      phase_r      <= phase_nxt;
    end
  end

  assign o_locked = (state_r == HUNT_LOCKED);
  assign o_slip = slip_r;
  assign o_phase = phase_r;

  // Check each PRBS bit against the 31 bits received before it
  assign word_is_prbs = i_frame_sync && (i_word_index >= WORD_PRBS_FIRST);

  always_comb begin
    for (int k = 0; k < PRBS_BITS; k++) begin
      prbs_stream[PRBS_BITS-1-k] = prbs_r[k];
    end
    prbs_stream[LANE_BITS+PRBS_BITS-1:PRBS_BITS] = word_r;
    for (int j = 0; j < LANE_BITS; j++) begin
      prbs_miss[j] = word_r[j] ^ prbs_stream[j] ^ prbs_stream[j+PRBS_BITS-PRBS_TAP];
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_is_prbs) begin
      for (int k = 0; k < PRBS_BITS; k++) begin
        prbs_r[k] <= word_r[LANE_BITS-1-k];
      end
    end
  end

  // Count the errors of one word
  always_comb begin
    case (i_word_index)
      WORD_MARKER: word_errors = WORD_ERROR_BITS'(word_r != FRAME_MARKER);
      WORD_INFO_STATE, WORD_INFO_RX_MASK, WORD_INFO_TX_MASK: begin
        word_errors = WORD_ERROR_BITS'(!word_crc_ok_r);
      end
      default: word_errors = WORD_ERROR_BITS'($countones(prbs_miss));
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= 1'b0;
      word_errors_r <= '0;
    end else begin
      count_r       <= i_hunt && i_frame_sync && i_count;
      word_errors_r <= word_errors;
    end
  end

  // Add them to the saturating lane count a cycle later
  assign errors_sum = {1'b0, errors_r} + (ERROR_COUNT_BITS + 1)'(word_errors_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_hunt) begin
      errors_r <= '0;
    end else if (count_r) begin
      errors_r <= errors_sum[ERROR_COUNT_BITS] ? '1 : errors_sum[ERROR_COUNT_BITS-1:0];
    end
  end

  assign o_errors  = errors_r;

  // Flag a STATE word from another lane, whose lane field leads the payload
  assign word_lane = word_r[LANE_BITS-1-:LANE_INDEX_BITS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_hunt) begin
      number_bad_r <= 1'b0;
    end else if (i_count && i_frame_sync && i_word_index == WORD_INFO_STATE && word_crc_ok_r &&
                 word_lane != i_lane) begin
      number_bad_r <= 1'b1;
    end
  end

  assign o_number_bad = number_bad_r;

`ifndef SYNTHESIS
  // Lock holds its slip and phase
  a_slip_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_locked && i_hunt |=> o_locked && $stable(
      o_slip
  ) && $stable(
      o_phase
  ));

  a_slip_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hunt |=> o_slip == $past(
      o_slip
  ) || o_slip == $past(
      o_slip
  ) + 1'b1);

  a_lock_needs_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_locked) |-> $past(i_ok));

  a_lock_after_info :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_locked
  ) |-> $past(
      info_crc_ok
  ) && $past(
      position_r
  ) == WORD_INFO_TX_MASK);

  // Everything clears without the hunt
  a_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_hunt |=> !o_locked && o_slip == '0 && o_phase == '0 && o_errors == '0 && !o_number_bad);

  // Error count only grows during a test
  a_errors_grow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hunt |=> o_errors >= $past(o_errors));

  a_errors_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_errors != $past(
      o_errors
  ) && $past(
      i_hunt
  ) |-> $past(
      count_r
  ));

  a_delay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hunt |-> i_delay <= DELAY_BITS'(DELAY_WORDS));
`endif

endmodule
