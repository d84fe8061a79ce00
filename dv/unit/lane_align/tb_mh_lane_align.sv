// Lane aligner and transmitter testbench

module tb_mh_lane_align;
  import mh_lane_pkg::*;

  parameter int unsigned SPARE_LANES = 2;
  localparam int unsigned LANES = LOGICAL_LANES + SPARE_LANES;

  localparam int HISTORY = 256;
  localparam longint WATCHDOG_CYCLES = 60000;
  localparam int LOCK_ROUNDS = 6;
  localparam int DATA_ROUNDS = 4;
  localparam int MAX_PHY_DELAY = 3;
  localparam int SATURATE_FRAMES = 520;

  // Lock time after i_hunt and i_ok rise: 4 settle cycles, 31 wrong slips that take a
  // frame and 2 settle cycles each, 8 words to the marker at the right slip, 27 words to
  // the last info word of the fourth frame, and the state register.
  localparam int LOCK_BOUND = 4 + 31 * (FRAME_WORDS + 2) + FRAME_WORDS - 1 + 27 + 1;
  localparam int LOCK_MIN = 4 + 27 + 1;

  // Lanes come up within DETECT_MAX of each other and differ by up to 127 UI of skew
  if (LOCK_BOUND + DETECT_MAX + 4 > LOCK_WAIT_CYCLES) begin : g_bound_check
    $error("The lock bound does not fit in the lock wait");
  end

  typedef enum int {
    CHANNEL_NORMAL,
    CHANNEL_STUCK_LOW,
    CHANNEL_STUCK_HIGH,
    CHANNEL_BAD_INFO
  } channel_mode_e;

  bit clk;
  logic rst_n;
  bit started;
  event cycle_done;

  // Transmitter ports
  logic [WORD_BITS-1:0] tx_data;
  logic tx_valid;
  logic frames_on;
  logic link_up;
  logic [FLAG_BITS-1:0] flags;
  logic [LANES-1:0] rx_mask;
  logic [LANES-1:0] tx_mask;
  logic tx_mapped;
  logic data_mode;
  logic [LANES-1:0] tx_select;
  logic [LANES-1:0][LANE_INDEX_BITS-1:0] tx_source;
  logic [LANES-1:0][LANE_BITS-1:0] lane_tx_data;
  logic [LANES-1:0] lane_tx_en;

  // Aligner ports
  logic [LANES-1:0][LANE_BITS-1:0] lane_rx_data;
  logic [LANES-1:0] lane_rx_ok;
  logic hunt;
  logic [PHASE_BITS-1:0] phase;
  logic [LANES-1:0][DELAY_BITS-1:0] delay;
  logic [LANES-1:0] frame_sync;
  logic [LANES-1:0][WORD_INDEX_BITS-1:0] word_index;
  logic [LANES-1:0] count;
  logic [LANES-1:0] locked;
  logic [LANES-1:0][SLIP_BITS-1:0] slip;
  logic [LANES-1:0][PHASE_BITS-1:0] lock_phase;
  logic [LANES-1:0][LANE_BITS-1:0] word;
  logic [LANES-1:0] word_crc_ok;
  logic [LANES-1:0][ERROR_COUNT_BITS-1:0] lane_errors;
  logic [LANES-1:0] number_bad;

  mh_lane_tx #(
      .LANES(LANES)
  ) u_tx (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tx_data     (tx_data),
      .i_tx_valid    (tx_valid),
      .i_frames_on   (frames_on),
      .i_link_up     (link_up),
      .i_flags       (flags),
      .i_rx_mask     (rx_mask),
      .i_tx_mask     (tx_mask),
      .i_tx_mapped   (tx_mapped),
      .o_data_mode   (data_mode),
      .o_select      (tx_select),
      .o_source      (tx_source),
      .o_lane_tx_data(lane_tx_data),
      .o_lane_tx_en  (lane_tx_en)
  );

  for (genvar l = 0; l < LANES; l++) begin : g_align
    mh_lane_align u_align (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_lane       (LANE_INDEX_BITS'(l)),
        .i_data       (lane_rx_data[l]),
        .i_ok         (lane_rx_ok[l]),
        .i_hunt       (hunt),
        .i_phase      (phase),
        .i_delay      (delay[l]),
        .i_frame_sync (frame_sync[l]),
        .i_word_index (word_index[l]),
        .i_count      (count[l]),
        .o_locked     (locked[l]),
        .o_slip       (slip[l]),
        .o_phase      (lock_phase[l]),
        .o_word       (word[l]),
        .o_word_crc_ok(word_crc_ok[l]),
        .o_errors     (lane_errors[l]),
        .o_number_bad (number_bad[l])
    );
  end

  // Run state
  longint cycle;
  int errors;
  int seed;
  int phase_offset;

  // Transmit model
  bit model_frames_prev;
  int model_words;
  logic [FLAG_BITS-1:0] model_flags;
  logic [MAX_LANES-1:0] model_rx_mask;
  logic [MAX_LANES-1:0] model_tx_mask;
  logic [PRBS_BITS-1:0] model_prbs[LANES];
  logic [LANE_BITS-1:0] model_stage[LANES];
  int model_stage_index;
  logic [WORD_BITS-1:0] model_data_stage;
  bit model_data_mode;
  logic [LANES-1:0] map_select;
  int map_source[LANES];
  logic [LANE_BITS-1:0] expect_tx_data[LANES];
  logic [LANES-1:0] expect_tx_en;
  bit expect_data_mode;
  int expect_index;
  bit tx_mapped_prev;
  logic [LANES-1:0] tx_mask_prev;

  // Words by cycle: what the transmitter sent, what the model predicted, and the frame index
  logic [LANE_BITS-1:0] sent_history[LANES][HISTORY];
  logic [LANE_BITS-1:0] model_history[LANES][HISTORY];
  int index_history[HISTORY];
  longint last_marker_cycle;

  // Channels, one per aligner
  int source_lane[LANES];
  int lane_delay_ui[LANES];
  channel_mode_e channel_mode[LANES];
  longint invert_from[LANES];
  logic [LANE_BITS-1:0] flip_mask[longint];

  // Aligner expectations
  bit hunt_prev;
  logic [LANES-1:0][DELAY_BITS-1:0] delay_prev;
  bit expect_lock[LANES];
  longint hunt_start[LANES];
  bit lock_seen[LANES];
  bit lock_late_reported[LANES];
  int lock_time_max;
  bit word_check[LANES];
  bit sync_on[LANES];
  int count_state[LANES];
  int count_frames[LANES];
  int frames_left[LANES];
  logic [PRBS_BITS-1:0] prbs_history[LANES];
  int prbs_history_bits[LANES];
  longint error_total[LANES][4];
  bit number_expect[LANES][4];

  // Results
  longint words_checked;
  longint tx_words_checked;
  longint error_checks;
  longint counted_words;
  longint flips_injected;
  longint expected_errors_seen;
  int locks_checked;
  int slips_seen[32];
  int delays_seen[DESKEW_WORDS];
  int number_flags_seen;
  int saturations_seen;
  int sod_seen;
  int map_checks;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(input string what);
    errors++;
    if (errors <= 30) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // Reference CRC: the payload times x^8, first byte inverted for the preset, modulo 0x107
  function automatic logic [CRC8_BITS-1:0] crc_reference(input logic [23:0] payload);
    logic [31:0] dividend;
    dividend = {payload ^ 24'hFF_0000, 8'h00};
    for (int i = 31; i >= 8; i--) begin
      if (dividend[i]) begin
        dividend[i-:9] = dividend[i-:9] ^ 9'h107;
      end
    end
    return dividend[7:0];
  endfunction

  function automatic bit crc_good(input logic [LANE_BITS-1:0] value);
    return crc_reference(value[31:8]) == value[7:0];
  endfunction

  function automatic logic [LANE_BITS-1:0] make_info(input logic [23:0] payload);
    return {payload, crc_reference(payload)};
  endfunction

  // Reference PRBS-31 generator: bit 0 of the history is the oldest of the last 31 bits
  function automatic logic [LANE_BITS-1:0] prbs_reference(input int lane);
    logic [LANE_BITS-1:0] value;
    for (int j = 0; j < LANE_BITS; j++) begin
      value[j] = model_prbs[lane][0] ^ model_prbs[lane][3];
      model_prbs[lane] = {value[j], model_prbs[lane][30:1]};
    end
    return value;
  endfunction

  function automatic logic [PRBS_BITS-1:0] prbs_start(input int lane);
    logic [30:0] spec_history;
    logic [PRBS_BITS-1:0] history;
    spec_history = {26'h3FF_FFFF, 5'(lane)};
    for (int k = 0; k < 31; k++) begin
      history[30-k] = spec_history[k];
    end
    return history;
  endfunction

  // Build the transmit map of a mask: the i-th good lane carries logical lane i
  task automatic build_map(input logic [LANES-1:0] mask);
    int good;
    good = 0;
    for (int p = 0; p < LANES; p++) begin
      map_select[p] = 1'b0;
      map_source[p] = 0;
      if (mask[p]) begin
        if (good < LOGICAL_LANES) begin
          map_select[p] = 1'b1;
          map_source[p] = good;
        end
        good++;
      end
    end
  endtask

  // Advance the transmit model by the inputs of this cycle
  task automatic model_cycle();
    bit on;
    bit sod;
    int position;
    int frame;
    build_map(tx_mask);
    on = frames_on && model_frames_prev;
    sod = on && link_up && tx_valid && !model_data_mode;
    expect_tx_en = '0;
    expect_index = -1;
    if (on) begin
      expect_tx_en = (model_data_mode || sod) ? map_select : '1;
    end
    for (int p = 0; p < LANES; p++) begin
      expect_tx_data[p] = '0;
      if (expect_tx_en[p]) begin
        if (sod) begin
          expect_tx_data[p] = SOD_WORD;
        end else if (model_data_mode) begin
          expect_tx_data[p] = model_data_stage[LANE_BITS*map_source[p]+:LANE_BITS];
        end else begin
          expect_tx_data[p] = model_stage[p];
        end
      end
    end
    if (on && !sod && !model_data_mode) begin
      expect_index = model_stage_index;
    end
    if (sod) begin
      sod_seen++;
    end
    expect_data_mode = frames_on && (model_data_mode || sod);

    // Form the frame words of this cycle
    if (frames_on) begin
      position = model_words % FRAME_WORDS;
      frame = (model_words / FRAME_WORDS) % 16;
      if (position == 0) begin
        model_flags   = flags;
        model_rx_mask = '0;
        model_tx_mask = '0;
        for (int p = 0; p < LANES; p++) begin
          model_rx_mask[p] = rx_mask[p];
          model_tx_mask[p] = tx_mask[p];
        end
      end
      for (int p = 0; p < LANES; p++) begin
        case (position)
          0: model_stage[p] = 32'hB4F2_1C6D;
          1: model_stage[p] = make_info({5'(p), 4'(frame), model_flags, 12'h000});
          2: model_stage[p] = make_info({4'h0, model_rx_mask});
          3: model_stage[p] = make_info({4'h0, model_tx_mask});
          default: model_stage[p] = prbs_reference(p);
        endcase
      end
      model_stage_index = position;
      model_words++;
    end else begin
      model_words = 0;
      model_stage_index = -1;
      for (int p = 0; p < LANES; p++) begin
        model_prbs[p] = prbs_start(p);
      end
    end
    model_data_stage  = tx_data;
    model_frames_prev = frames_on;
    model_data_mode   = expect_data_mode;
  endtask

  // Compare the transmitter outputs with the model
  task automatic check_tx();
    for (int p = 0; p < LANES; p++) begin
      if (lane_tx_en[p] !== expect_tx_en[p]) begin
        fail($sformatf("tx lane %0d enable %0b, expected %0b", p, lane_tx_en[p], expect_tx_en[p]));
      end
      if (lane_tx_data[p] !== expect_tx_data[p]) begin
        fail($sformatf(
             "tx lane %0d word %08h, expected %08h (frame word %0d)",
             p,
             lane_tx_data[p],
             expect_tx_data[p],
             expect_index
             ));
      end
    end
    tx_words_checked += LANES;
    if (data_mode !== expect_data_mode) begin
      fail($sformatf("tx data mode %0b, expected %0b", data_mode, expect_data_mode));
    end

    // The map follows one cycle after i_tx_mapped
    if (tx_mapped_prev) begin
      build_map(tx_mask_prev);
      for (int p = 0; p < LANES; p++) begin
        if (tx_select[p] !== map_select[p] ||
            (map_select[p] && int'(tx_source[p]) != map_source[p])) begin
          fail($sformatf(
               "tx map lane %0d select %0b source %0d, expected %0b %0d",
               p,
               tx_select[p],
               tx_source[p],
               map_select[p],
               map_source[p]
               ));
        end
      end
      map_checks++;
    end else if (tx_select != '0) begin
      fail("tx map selects lanes before i_tx_mapped");
    end
  endtask

  function automatic int lane_latency(input int lane);
    return lane_delay_ui[lane] / 32 + ((lane_delay_ui[lane] % 32) != 0 ? 1 : 0);
  endfunction

  // Word sent in cycle k as the channel of an aligner carries it
  function automatic logic [LANE_BITS-1:0] channel_word(input int lane, input longint k,
                                                        input bit from_model);
    logic [LANE_BITS-1:0] value;
    if (k < 0 || k <= cycle - HISTORY || k > cycle) begin
      value = '0;
    end else if (from_model) begin
      value = model_history[source_lane[lane]][int'(k%HISTORY)];
    end else begin
      value = sent_history[source_lane[lane]][int'(k%HISTORY)];
    end
    if (flip_mask.exists(k * 32 + lane)) begin
      value = value ^ flip_mask[k*32+lane];
    end
    if (k >= invert_from[lane]) begin
      value = ~value;
    end
    case (channel_mode[lane])
      CHANNEL_STUCK_LOW: value = '0;
      CHANNEL_STUCK_HIGH: value = '1;
      CHANNEL_BAD_INFO: begin
        if (k > cycle - HISTORY && index_history[int'(k%HISTORY)] == 1 + int'((k / 8) % 3)) begin
          value = value ^ (LANE_BITS'(1) << (8 + k % 24));
        end
      end
      default: ;
    endcase
    return value;
  endfunction

  // Delay every lane by its own number of UI
  task automatic drive_lanes();
    for (int a = 0; a < LANES; a++) begin
      for (int j = 0; j < LANE_BITS; j++) begin
        longint position;
        logic [LANE_BITS-1:0] sent;
        position = cycle * 32 + j - lane_delay_ui[a];
        if (position < 0) begin
          lane_rx_data[a][j] = 1'b0;
        end else begin
          sent = channel_word(a, position / 32, 1'b0);
          lane_rx_data[a][j] = sent[position%32];
        end
      end
    end
  endtask

  // Errors of one deskewed word by the test rules, PRBS bits checked one at a time
  function automatic int word_errors(input int lane, input int index,
                                     input logic [LANE_BITS-1:0] value, input bit counted);
    int found;
    found = 0;
    if (index == 0) begin
      found = (value != 32'hB4F2_1C6D) ? 1 : 0;
    end else if (index <= 3) begin
      found = crc_good(value) ? 0 : 1;
    end else begin
      if (counted && prbs_history_bits[lane] < PRBS_BITS) begin
        fail($sformatf("testbench counts lane %0d before its checker is full", lane));
      end
      for (int j = 0; j < LANE_BITS; j++) begin
        if (value[j] != (prbs_history[lane][0] ^ prbs_history[lane][3])) begin
          found++;
        end
        prbs_history[lane] = {value[j], prbs_history[lane][30:1]};
      end
      prbs_history_bits[lane] += LANE_BITS;
    end
    return found;
  endfunction

  // Check the aligner outputs of this cycle
  task automatic check_align();
    int slot;
    int previous;
    int older;
    slot = int'(cycle % 4);
    previous = int'((cycle + 3) % 4);
    older = int'((cycle + 2) % 4);
    for (int a = 0; a < LANES; a++) begin
      longint expect_errors;

      // Cleared a cycle after i_hunt low
      if (!hunt_prev) begin
        if (locked[a] || slip[a] != '0 || lock_phase[a] != '0 || lane_errors[a] != '0 ||
            number_bad[a]) begin
          fail($sformatf("lane %0d not cleared after i_hunt low", a));
        end
      end

      // Lock time, slip and phase
      if (locked[a] && !lock_seen[a]) begin
        longint took;
        int slip_expect;
        int phase_expect;
        lock_seen[a] = 1'b1;
        took = cycle - hunt_start[a];
        slip_expect = (32 - lane_delay_ui[a] % 32) % 32;
        phase_expect = int'((last_marker_cycle + lane_latency(a) + 2 + phase_offset) % 8);
        if (!expect_lock[a]) begin
          fail($sformatf("lane %0d locked, but it must not", a));
        end else if (hunt_start[a] < 0) begin
          fail($sformatf("lane %0d locked without i_hunt and i_ok", a));
        end else if (took > LOCK_BOUND || took < LOCK_MIN) begin
          fail($sformatf(
               "lane %0d locked after %0d cycles, outside %0d to %0d", a, took, LOCK_MIN, LOCK_BOUND
               ));
        end
        if (int'(slip[a]) != slip_expect) begin
          fail($sformatf(
               "lane %0d slip %0d at u = %0d, expected %0d",
               a,
               slip[a],
               lane_delay_ui[a],
               slip_expect
               ));
        end
        if (int'(lock_phase[a]) != phase_expect) begin
          fail($sformatf("lane %0d phase %0d, expected %0d", a, lock_phase[a], phase_expect));
        end
        if (took > lock_time_max) begin
          lock_time_max = int'(took);
        end
        slips_seen[slip[a]]++;
        locks_checked++;
      end
      if (!locked[a] && lock_seen[a] && hunt_prev) begin
        fail($sformatf("lane %0d lost its lock", a));
      end
      if (!hunt_prev) begin
        lock_seen[a] = 1'b0;
      end
      if (!locked[a] && expect_lock[a] && hunt_start[a] >= 0 && !lock_late_reported[a] &&
          cycle - hunt_start[a] > LOCK_BOUND) begin
        lock_late_reported[a] = 1'b1;
        fail($sformatf(
             "lane %0d not locked %0d cycles after the hunt started (u = %0d)",
             a,
             LOCK_BOUND,
             lane_delay_ui[a]
             ));
      end

      // Deskewed word and its CRC flag
      if (word_check[a]) begin
        longint k;
        logic [LANE_BITS-1:0] expect_word;
        k = cycle - lane_latency(a) - 3 - int'(delay_prev[a]);
        expect_word = channel_word(a, k, 1'b1);
        if (word[a] !== expect_word) begin
          fail($sformatf(
               "lane %0d delay %0d word %08h, expected %08h", a, delay_prev[a], word[a], expect_word
               ));
        end
        if (word_crc_ok[a] !== crc_good(expect_word)) begin
          fail($sformatf("lane %0d CRC flag %0b for word %08h", a, word_crc_ok[a], expect_word));
        end
        delays_seen[delay_prev[a]]++;
        words_checked++;
      end

      // Error count two cycles behind, number flag one cycle behind
      expect_errors = error_total[a][older];
      if (expect_errors > 65535) begin
        expect_errors = 65535;
      end
      if (longint'(lane_errors[a]) != expect_errors) begin
        fail($sformatf("lane %0d error count %0d, expected %0d", a, lane_errors[a], expect_errors));
      end
      if (number_bad[a] !== number_expect[a][previous]) begin
        fail($sformatf(
             "lane %0d number flag %0b, expected %0b", a, number_bad[a], number_expect[a][previous]
             ));
      end
      error_checks++;
      error_total[a][slot]   = error_total[a][previous];
      number_expect[a][slot] = number_expect[a][previous];
    end
  endtask

  // Drive frame sync and counting for the word now in each deskewed register
  task automatic drive_test();
    int slot;
    slot = int'(cycle % 4);
    for (int a = 0; a < LANES; a++) begin
      longint k;
      int index;
      logic [LANE_BITS-1:0] value;
      int found;
      k = cycle - lane_latency(a) - 3 - int'(delay_prev[a]);
      index = (k >= 0 && k > cycle - HISTORY) ? index_history[int'(k%HISTORY)] : -1;
      value = channel_word(a, k, 1'b1);
      frame_sync[a] = sync_on[a] && index >= 0;
      word_index[a] = frame_sync[a] ? 3'(index) : 3'(0);

      // Start at a marker after the refill, stop after the set number of frames
      if (frame_sync[a] && index == 0) begin
        if (count_state[a] == 1 && prbs_history_bits[a] >= PRBS_BITS) begin
          count_state[a] = 2;
          frames_left[a] = count_frames[a];
        end else if (count_state[a] == 2) begin
          frames_left[a]--;
          if (frames_left[a] == 0) begin
            count_state[a] = 3;
          end
        end
      end
      count[a] = hunt && frame_sync[a] && count_state[a] == 2;

      if (frame_sync[a]) begin
        found = word_errors(a, index, value, count[a]);
        if (count[a]) begin
          error_total[a][slot] += found;
          expected_errors_seen += found;
          counted_words++;
          if (index == 1 && crc_good(value) && int'(value[31:27]) != a) begin
            number_expect[a][slot] = 1'b1;
          end
        end
      end
    end
  endtask

  // Advance the model with the inputs each edge samples
  always @(posedge clk) begin
    if (started) begin
      model_cycle();
      hunt_prev = hunt;
      delay_prev = delay;
      tx_mapped_prev = tx_mapped;
      tx_mask_prev = tx_mask;
      for (int a = 0; a < LANES; a++) begin
        if (!hunt) begin
          hunt_start[a] = -1;
          lock_late_reported[a] = 1'b0;
          for (int s = 0; s < 4; s++) begin
            error_total[a][s]   = 0;
            number_expect[a][s] = 1'b0;
          end
        end else if (lane_rx_ok[a]) begin
          if (hunt_start[a] < 0) begin
            hunt_start[a] = cycle;
          end
        end else if (!lock_seen[a]) begin
          hunt_start[a] = -1;
        end
      end
    end
  end

  // Check the registers after each edge, then drive the lanes for the next
  always @(negedge clk) begin
    if (started) begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail($sformatf("watchdog: %0d cycles", WATCHDOG_CYCLES));
        finish_run();
      end

      check_tx();
      for (int p = 0; p < LANES; p++) begin
        sent_history[p][int'(cycle%HISTORY)]  = lane_tx_data[p];
        model_history[p][int'(cycle%HISTORY)] = expect_tx_data[p];
      end
      index_history[int'(cycle%HISTORY)] = expect_index;
      if (expect_index == 0) begin
        last_marker_cycle = cycle;
      end

      check_align();
      drive_lanes();
      phase = 3'((cycle + phase_offset) % 8);
      drive_test();
      ->cycle_done;
    end
  end

  task automatic steps(input int n);
    repeat (n) @(cycle_done);
  endtask

  // Change the record at random, as training would
  task automatic shuffle_record();
    if ($urandom_range(0, 3) == 0) begin
      flags   = FLAG_BITS'($urandom());
      rx_mask = LANES'({$urandom(), $urandom()});
      if (!tx_mapped) begin
        tx_mask = LANES'({$urandom(), $urandom()});
      end
    end
  endtask

  task automatic finish_run();
    $display("results: %0d locks (slowest %0d cycles, bound %0d), %0d deskewed words, %0d tx words",
             locks_checked, lock_time_max, LOCK_BOUND, words_checked, tx_words_checked);
    $display("results: %0d counted words, %0d flips, %0d errors expected, %0d count checks",
             counted_words, flips_injected, expected_errors_seen, error_checks);
    $display("results: %0d number flags, %0d saturations, %0d SOD, %0d map checks",
             number_flags_seen, saturations_seen, sod_seen, map_checks);
    if (errors == 0) begin
      $display("PASS tb_mh_lane_align seed %0d spare lanes %0d", seed, SPARE_LANES);
      $finish;
    end else begin
      $display("FAIL tb_mh_lane_align seed %0d spare lanes %0d: %0d errors", seed, SPARE_LANES,
               errors);
      $fatal(1);
    end
  endtask

  // Stop the frames and the hunt, and reset the channels
  task automatic quiet(input int n);
    hunt      = 1'b0;
    frames_on = 1'b0;
    link_up   = 1'b0;
    tx_mapped = 1'b0;
    tx_valid  = 1'b0;
    for (int a = 0; a < LANES; a++) begin
      lane_rx_ok[a]        = 1'b0;
      word_check[a]        = 1'b0;
      sync_on[a]           = 1'b0;
      count_state[a]       = 0;
      prbs_history_bits[a] = 0;
      expect_lock[a]       = 1'b0;
      invert_from[a]       = 64'h7FFF_FFFF_FFFF_FFFF;
      delay[a]             = '0;
    end
    steps(n);
  endtask

  // Start frames, raise i_ok on each lane when its frames arrive, and wait for lock
  task automatic start_and_lock(input bit drop_ok);
    longint frames_start;
    longint ok_at[LANES];
    longint hunt_at;
    longint drop_at;
    int drop_lane;
    bit all_locked;
    phase_offset = int'($urandom_range(0, 7));
    frames_on = 1'b1;
    frames_start = cycle;
    hunt_at = frames_start + longint'($urandom_range(0, 30));
    for (int a = 0; a < LANES; a++) begin
      ok_at[a] = frames_start + 2 + lane_latency(a) + longint'($urandom_range(0, DETECT_MAX));
    end
    drop_lane = int'($urandom_range(0, LANES - 1));
    drop_at = drop_ok ? frames_start + longint'($urandom_range(60, 250)) : -1;
    all_locked = 1'b0;
    while (!all_locked && cycle < frames_start + 300 + LOCK_BOUND) begin
      shuffle_record();
      hunt = (cycle >= hunt_at);
      for (int a = 0; a < LANES; a++) begin
        lane_rx_ok[a] = (cycle >= ok_at[a]);
      end
      if (drop_at >= 0 && cycle >= drop_at && cycle < drop_at + 3 && !locked[drop_lane]) begin
        lane_rx_ok[drop_lane] = 1'b0;
      end
      steps(1);
      all_locked = 1'b1;
      for (int a = 0; a < LANES; a++) begin
        if (expect_lock[a] && !locked[a]) begin
          all_locked = 1'b0;
        end
      end
    end
    if (!all_locked) begin
      fail("some lanes never locked");
    end
  endtask

  // Sync frames and count the test errors for some frames, with bit flips on the way
  task automatic run_test(input int frames, input bit inject);
    longint first;
    longint last;
    for (int a = 0; a < LANES; a++) begin
      delay[a] = DELAY_BITS'($urandom_range(0, DELAY_WORDS));
    end
    steps(2);
    first = cycle + 8;
    last  = cycle + 8 + (frames + 3) * FRAME_WORDS;
    if (inject) begin
      for (longint k = first; k < last; k++) begin
        for (int a = 0; a < LANES; a++) begin
          if ($urandom_range(0, 4) == 0) begin
            logic [LANE_BITS-1:0] bits;
            bits = LANE_BITS'(1) << $urandom_range(0, 31);
            if ($urandom_range(0, 3) == 0) begin
              bits = bits | (LANE_BITS'(1) << $urandom_range(0, 31));
            end
            flip_mask[k*32+a] = bits;
            flips_injected += $countones(bits);
          end
        end
      end
    end
    for (int a = 0; a < LANES; a++) begin
      if (expect_lock[a]) begin
        sync_on[a]           = 1'b1;
        count_state[a]       = 1;
        count_frames[a]      = frames;
        prbs_history_bits[a] = 0;
      end
    end
    while (cycle < last + 20) begin
      shuffle_record();
      steps(1);
    end
    for (int a = 0; a < LANES; a++) begin
      if (expect_lock[a] && count_state[a] != 3) begin
        fail($sformatf("lane %0d did not finish its count", a));
      end
    end
  endtask

  // Lock every lane at its own delay, check the taps, then count errors
  task automatic lock_round(input int round);
    int swap_a;
    int swap_b;
    quiet(6);
    for (int a = 0; a < LANES; a++) begin
      int slip_want;
      source_lane[a] = a;
      channel_mode[a] = CHANNEL_NORMAL;
      slip_want = (round * LANES + a) % 32;
      lane_delay_ui[a] = (round < 2) ? 32 * int'($urandom_range(0, MAX_PHY_DELAY)) +
          (32 - slip_want) % 32 : int'($urandom_range(0, 32 * MAX_PHY_DELAY + 31));
      expect_lock[a] = 1'b1;
    end
    swap_a = int'($urandom_range(0, LANES - 1));
    swap_b = (swap_a + 1 + int'($urandom_range(0, LANES - 2))) % LANES;
    if (round % 2 == 1) begin
      source_lane[swap_a] = swap_b;
      source_lane[swap_b] = swap_a;
    end
    $display("lane_align: round %0d, lock%s", round, (round % 2 == 1) ? $sformatf
             (", lanes %0d and %0d crossed", swap_a, swap_b) : "");
    start_and_lock(round >= 2);

    // Sweep the taps on every lane
    $display("lane_align: round %0d, deskew taps", round);
    for (int a = 0; a < LANES; a++) begin
      word_check[a] = 1'b1;
    end
    for (int pass = 0; pass < 3 * DESKEW_WORDS; pass++) begin
      for (int a = 0; a < LANES; a++) begin
        delay[a] = DELAY_BITS'((pass + a) % DESKEW_WORDS);
      end
      shuffle_record();
      steps(int'($urandom_range(1, 10)));
    end

    // Count errors with flips
    $display("lane_align: round %0d, test count", round);
    run_test(int'($urandom_range(4, 20)), 1'b1);
    if (round % 2 == 1) begin
      if (!number_bad[swap_a] || !number_bad[swap_b]) begin
        fail($sformatf("crossed lanes %0d and %0d not flagged", swap_a, swap_b));
      end
      for (int a = 0; a < LANES; a++) begin
        if (number_bad[a] && a != swap_a && a != swap_b) begin
          fail($sformatf("lane %0d flagged, but it carries its own number", a));
        end
      end
      number_flags_seen++;
    end

    // Drop i_hunt and see everything clear
    for (int a = 0; a < LANES; a++) begin
      word_check[a] = 1'b0;
    end
    hunt = 1'b0;
    steps(3);
  endtask

  // Stuck lanes and lanes without i_ok never lock
  task automatic stuck_round();
    int order[LANES];
    int low_lane;
    int high_lane;
    int dark_lane;
    int info_lane;
    quiet(6);

    // Pick four different lanes
    for (int a = 0; a < LANES; a++) begin
      order[a] = a;
    end
    for (int a = LANES - 1; a > 0; a--) begin
      int other;
      int held;
      other = int'($urandom_range(0, a));
      held = order[a];
      order[a] = order[other];
      order[other] = held;
    end
    low_lane  = order[0];
    high_lane = order[1];
    dark_lane = order[2];
    info_lane = order[3];
    for (int a = 0; a < LANES; a++) begin
      source_lane[a]   = a;
      channel_mode[a]  = CHANNEL_NORMAL;
      lane_delay_ui[a] = int'($urandom_range(0, 32 * MAX_PHY_DELAY + 31));
      expect_lock[a]   = 1'b1;
    end
    channel_mode[low_lane]  = CHANNEL_STUCK_LOW;
    channel_mode[high_lane] = CHANNEL_STUCK_HIGH;
    channel_mode[info_lane] = CHANNEL_BAD_INFO;
    expect_lock[low_lane]   = 1'b0;
    expect_lock[high_lane]  = 1'b0;
    expect_lock[dark_lane]  = 1'b0;
    expect_lock[info_lane]  = 1'b0;
    $display("lane_align: stuck-low lane %0d, stuck-high lane %0d, lane %0d without i_ok",
             low_lane, high_lane, dark_lane);
    $display("lane_align: lane %0d with one bad info word in every frame", info_lane);
    frames_on = 1'b1;
    hunt = 1'b1;
    steps(4);
    for (int a = 0; a < LANES; a++) begin
      lane_rx_ok[a] = (a != dark_lane);
    end
    for (int i = 0; i < LOCK_WAIT_CYCLES + 100; i++) begin
      shuffle_record();
      steps(1);
    end
    for (int a = 0; a < LANES; a++) begin
      if (locked[a] != expect_lock[a]) begin
        fail($sformatf("lane %0d lock %0b, expected %0b", a, locked[a], expect_lock[a]));
      end
    end
    for (int a = 0; a < LANES; a++) begin
      channel_mode[a] = CHANNEL_NORMAL;
    end
    hunt = 1'b0;
    steps(3);
  endtask

  // An inverted lane drives its count to saturation
  task automatic saturate_round();
    int lane;
    quiet(6);
    lane = int'($urandom_range(0, LANES - 1));
    for (int a = 0; a < LANES; a++) begin
      source_lane[a]   = a;
      channel_mode[a]  = CHANNEL_NORMAL;
      lane_delay_ui[a] = int'($urandom_range(0, 32 * MAX_PHY_DELAY + 31));
      expect_lock[a]   = 1'b1;
    end
    $display("lane_align: saturate lane %0d", lane);
    start_and_lock(1'b0);
    invert_from[lane] = cycle + 4;
    run_test(SATURATE_FRAMES, 1'b0);
    if (lane_errors[lane] != '1) begin
      fail($sformatf("lane %0d count %0d did not saturate", lane, lane_errors[lane]));
    end else begin
      saturations_seen++;
    end
    hunt = 1'b0;
    steps(3);
  endtask

  // Apply a mask, send SOD and data, then stop
  task automatic data_round(input int round);
    logic [LANES-1:0] mask;
    int bad;
    int wait_frames;
    int wait_map;
    quiet(int'($urandom_range(1, 6)));
    frames_on   = 1'b1;
    wait_frames = int'($urandom_range(20, 60));
    for (int i = 0; i < wait_frames; i++) begin
      shuffle_record();
      steps(1);
    end

    // Mark up to SPARE_LANES lanes bad
    mask = '1;
    bad  = (round == 0) ? 0 : int'($urandom_range(0, SPARE_LANES));
    for (int i = 0; i < bad; i++) begin
      mask[$urandom_range(0, LANES-1)] = 1'b0;
    end
    $display("lane_align: data round %0d, mask %05h", round, mask);
    tx_mask   = mask;
    tx_mapped = 1'b1;
    wait_map  = int'($urandom_range(10, 40));
    for (int i = 0; i < wait_map; i++) begin
      shuffle_record();
      steps(1);
    end
    link_up = 1'b1;
    for (int i = 0; i < 80; i++) begin
      tx_valid = (data_mode || $urandom_range(0, 3) == 0);
      for (int w = 0; w < WORD_BITS / 32; w++) begin
        tx_data[32*w+:32] = $urandom();
      end
      shuffle_record();
      steps(1);
    end
    if (!data_mode) begin
      fail("data mode not entered");
    end

    // End the attempt the way training does, dropping the mask with the map
    frames_on = 1'b0;
    tx_mapped = 1'b0;
    link_up   = 1'b0;
    tx_mask   = (round % 2 == 0) ? '0 : LANES'({$urandom(), $urandom()});
    steps(3);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("lane_align: seed %0d, %0d lanes", seed, LANES);
    cycle  = 0;
    errors = 0;
    for (int h = 0; h < HISTORY; h++) begin
      index_history[h] = -1;
      for (int p = 0; p < LANES; p++) begin
        sent_history[p][h]  = '0;
        model_history[p][h] = '0;
      end
    end
    model_frames_prev = 1'b0;
    model_data_mode = 1'b0;
    model_words = 0;
    model_stage_index = -1;
    last_marker_cycle = 0;
    lock_time_max = 0;
    for (int a = 0; a < LANES; a++) begin
      source_lane[a]   = a;
      lane_delay_ui[a] = 0;
      channel_mode[a]  = CHANNEL_NORMAL;
      hunt_start[a]    = -1;
      lock_seen[a]     = 1'b0;
      for (int s = 0; s < 4; s++) begin
        error_total[a][s]   = 0;
        number_expect[a][s] = 1'b0;
      end
    end
    tx_data = '0;
    flags = '0;
    rx_mask = '0;
    tx_mask = '0;
    lane_rx_data = '0;
    frame_sync = '0;
    word_index = '0;
    count = '0;
    phase = '0;

    // Reset
    rst_n = 1'b0;
    started = 1'b1;
    quiet(4);
    rst_n = 1'b1;
    steps(2);

    for (int round = 0; round < LOCK_ROUNDS; round++) begin
      lock_round(round);
    end
    stuck_round();
    saturate_round();
    for (int round = 0; round < DATA_ROUNDS; round++) begin
      data_round(round);
    end
    quiet(4);

    // Every kind of check must have run
    for (int s = 0; s < 32; s++) begin
      if (slips_seen[s] == 0) begin
        fail($sformatf("no lock at slip %0d", s));
      end
    end
    for (int d = 0; d < DESKEW_WORDS; d++) begin
      if (delays_seen[d] == 0) begin
        fail($sformatf("no word checked at delay %0d", d));
      end
    end
    if (number_flags_seen == 0 || saturations_seen == 0 || sod_seen == 0 ||
        expected_errors_seen == 0 || map_checks == 0) begin
      fail("a check did not run");
    end
    finish_run();
  end

endmodule
