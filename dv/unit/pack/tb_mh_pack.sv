// mh_pack unit testbench

module tb_mh_pack;
  import mh_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 30000;
  localparam int unsigned SHARE_CYCLES = 20000;
  localparam int unsigned LL_CYCLES = 10000;
  localparam int unsigned EFFICIENCY_WARMUP = 500;
  localparam int unsigned EFFICIENCY_FLITS = 20000;
  localparam real EFFICIENCY_TARGET = 97.0;
  localparam real SHARE_TOLERANCE = 0.01;
  localparam real SATURATION_MIN = 0.98;
  localparam int SLOTS = FLIT_SLOTS;

  typedef enum int {
    PHASE_RANDOM,
    PHASE_SHARE,
    PHASE_LL,
    PHASE_EFFICIENCY,
    PHASE_DRAIN,
    PHASE_IDLE
  } phase_e;

  typedef struct {
    logic [BEAT_BITS-1:0] data;
    logic [CLASS_BITS-1:0] cls;
    mh_scode_e scode;
    bit sop;
    bit eop;
  } beat_t;

  // Snapshot of the model at a body build
  typedef struct {
    beat_t beats[CHANNELS][FLIT_SLOTS];
    int count[CHANNELS];
    int rem[CHANNELS];
    int owed[CHANNELS];
    bit ll_en;
    logic [CLASS_BITS-1:0] ll_class;
    int weight[CHANNELS];
  } snapshot_t;

  logic clk;
  logic rst_n;

  // Unit ports
  logic [CHANNELS-1:0] txs_ok;
  mh_tx_slot_t [CHANNELS-1:0] txs;
  logic xing_start;
  logic [CHANNELS-1:0][LCRED_BITS-1:0] txq_cred_total;
  logic [CHANNELS-1:0][WEIGHT_BITS-1:0] weight;
  logic ll_en;
  logic [CLASS_BITS-1:0] ll_class;
  logic rx_accept;
  mh_hdr_t rx_hdr;
  logic [CHANNELS-1:0] cred_free;
  logic clean;
  logic [CHANNELS-1:0][RCRED_BITS-1:0] clean_free;
  logic body_valid;
  mh_body_t body;
  logic body_ready;
  logic window_stall;
  logic [CHANNELS-1:0][RCRED_BITS-1:0] rem_cred;
  logic proto_err;
  logic [CHANNELS-1:0] lost_msg;
  logic null_drop;

  mh_pack u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_txs_ok        (txs_ok),
      .i_txs           (txs),
      .i_xing_start    (xing_start),
      .o_txq_cred_total(txq_cred_total),
      .i_weight        (weight),
      .i_ll_en         (ll_en),
      .i_ll_class      (ll_class),
      .i_rx_accept     (rx_accept),
      .i_rx_hdr        (rx_hdr),
      .i_cred_free     (cred_free),
      .i_clean         (clean),
      .i_clean_free    (clean_free),
      .o_body_valid    (body_valid),
      .o_body          (body),
      .i_body_ready    (body_ready),
      .i_window_stall  (window_stall),
      .o_rem_cred      (rem_cred),
      .o_proto_err     (proto_err),
      .o_lost_msg      (lost_msg),
      .o_null_drop     (null_drop)
  );

  // Share runs
  int share_weights[2][2] = '{'{5, 2}, '{3, 4}};
  real share_want_list[2] = '{5.0 / 7.0, 3.0 / 7.0};

  // Stimulus knobs
  phase_e phase;
  int ready_pct;
  int write_pct[CHANNELS];
  int ok_pct;
  int fixed_len[CHANNELS];
  bit unlimited_credit;
  bit pattern_78;
  bit allow_clean;
  bit allow_restart;
  bit force_ready;
  bit inject_excess;
  bit clean_once;

  // Model state
  mh_msg_t expect_q[CHANNELS][$];
  beat_t untaken_q[CHANNELS][$];
  int built[CHANNELS];
  logic [BEAT_BITS-1:0] partial[CHANNELS][$];
  int rem_model[CHANNELS];
  int owed_model[CHANNELS];
  int consumed[CHANNELS];
  bit have_total[CHANNELS];
  int queued_msgs[CHANNELS];
  int supply[CHANNELS];
  bit build_pending;
  snapshot_t snapshot;
  bit lost_pending[CHANNELS];
  logic [NDROP_BITS-1:0] drop_total[CHANNELS];
  logic [NDROP_BITS-1:0] drop_last[CHANNELS];
  bit start_seen;
  int drop_restart_wait;
  int weight_seen[CHANNELS];
  int balance;

  // Results
  int errors;
  longint cycle;
  longint delivered[CHANNELS];
  longint lost_count[CHANNELS];
  longint drops_expected;
  longint drops_seen;
  longint proto_seen;
  longint ll_flits;
  longint ll_beats;
  longint share_beats[CHANNELS];
  longint share_flits;
  longint share_unsaturated;
  longint efficiency_cycles;
  longint efficiency_beats;
  longint checked_builds;
  longint full_builds;
  longint restarts;
  longint cleans;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int min_int(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // Build a random message for one channel
  function automatic mh_msg_t random_msg(input int ch);
    mh_msg_t msg;
    int beats;
    msg   = '0;
    beats = (fixed_len[ch] != 0) ? fixed_len[ch] : 1 + int'($urandom_range(0, MSG_BEATS - 1));
    for (int b = 0; b < beats; b++) begin
      msg.data[b] = {$urandom(), $urandom()};
    end
    msg.len = LEN_BITS'(beats - 1);
    if (ch == CH_STR) begin
      msg.last = ($urandom_range(0, 3) == 0);
      if (fixed_len[ch] == 0 && $urandom_range(0, 15) == 0) begin
        msg = '0;
        msg.last = 1'b1;
        msg.nul = 1'b1;
      end
    end
    return msg;
  endfunction

  function automatic mh_scode_e msg_scode(input logic last, input logic nul);
    if (nul) return SCODE_NULL;
    if (last) return SCODE_LAST;
    return SCODE_OPEN;
  endfunction

  // Beats a channel may send from a snapshot, by the packing rules
  function automatic int sendable(input snapshot_t s, input int ch);
    int starts;
    int ends;
    int n;
    starts = 0;
    ends = 0;
    n = 0;
    for (int i = 0; i < s.count[ch]; i++) begin
      if (s.beats[ch][i].sop) begin
        if (starts == s.rem[ch]) break;
        starts++;
      end
      if (ch == CH_STR && s.beats[ch][i].eop) begin
        if (ends == 1) break;
        ends++;
      end
      n++;
    end
    return n;
  endfunction

  // Check a freshly built body against the model
  task automatic check_build();
    int n[CHANNELS];
    int avail[CHANNELS];
    int starts[CHANNELS];
    int stream_ends;
    int ll_need;
    mh_scode_e scode_expect;
    bit want_valid;
    int cred_expect;
    int cred_got;
    int weight_sum;
    int share;
    int want_msg;
    int expect_n[CHANNELS];

    n[CH_MSG] = int'(body.hdr.n0);
    n[CH_STR] = int'(body.hdr.n1);
    checked_builds++;

    // Valid only with a beat or a credit return
    want_valid = (n[CH_MSG] + n[CH_STR] > 0) || (body.hdr.cred0 != 0) || (body.hdr.cred1 != 0);
    if (body_valid != want_valid)
      fail($sformatf("body valid %0b, content says %0b", body_valid, want_valid));

    // Fields mh_retry fills
    if (body.hdr.seq != 0 || body.hdr.ack != 0 || body.hdr.nak != 0)
      fail("seq, ack or nak not zero");
    if (n[CH_MSG] + n[CH_STR] > SLOTS) begin
      fail($sformatf("n0 %0d + n1 %0d above 7", n[CH_MSG], n[CH_STR]));
      return;
    end

    // Credit returns
    for (int ch = 0; ch < CHANNELS; ch++) begin
      cred_expect = min_int(CRET_MAX, snapshot.owed[ch]);
      cred_got = (ch == CH_MSG) ? int'(body.hdr.cred0) : int'(body.hdr.cred1);
      if (cred_got != cred_expect)
        fail($sformatf("ch%0d credit return %0d, expected %0d", ch, cred_got, cred_expect));
    end

    // Slot contents, ends and zero padding
    for (int s = 0; s < SLOTS; s++) begin
      int ch;
      int i;
      if (s < n[CH_MSG]) begin
        ch = CH_MSG;
        i  = s;
      end else if (s < n[CH_MSG] + n[CH_STR]) begin
        ch = CH_STR;
        i  = s - n[CH_MSG];
      end else begin
        ch = -1;
        i  = 0;
      end
      if (ch < 0) begin
        if (body.beats[s] != '0 || body.hdr.ends[s]) fail($sformatf("unused slot %0d not zero", s));
      end else if (i >= snapshot.count[ch]) begin
        fail($sformatf(
             "slot %0d takes ch%0d beat %0d of only %0d queued", s, ch, i, snapshot.count[ch]));
      end else begin
        if (body.beats[s] != snapshot.beats[ch][i].data)
          fail($sformatf("slot %0d data differs from ch%0d beat %0d", s, ch, i));
        if (body.hdr.ends[s] != snapshot.beats[ch][i].eop)
          fail($sformatf("slot %0d end mark wrong", s));
      end
    end

    // Credits spent, stream ends and the stream end code
    stream_ends  = 0;
    scode_expect = SCODE_OPEN;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      starts[ch] = 0;
      for (int i = 0; i < min_int(n[ch], snapshot.count[ch]); i++) begin
        if (snapshot.beats[ch][i].sop) starts[ch]++;
        if (ch == CH_STR && snapshot.beats[ch][i].eop) begin
          stream_ends++;
          scode_expect = snapshot.beats[ch][i].scode;
        end
      end
      if (starts[ch] > snapshot.rem[ch])
        fail($sformatf(
             "ch%0d starts %0d messages holding %0d credits", ch, starts[ch], snapshot.rem[ch]));
    end
    if (stream_ends > 1) fail($sformatf("%0d stream ends in one flit", stream_ends));
    if (body.hdr.scode != scode_expect)
      fail($sformatf("scode %0d, expected %0d", body.hdr.scode, scode_expect));

    // Work conservation
    for (int ch = 0; ch < CHANNELS; ch++) begin
      avail[ch] = min_int(SLOTS, sendable(snapshot, ch));
      if (n[ch] > avail[ch])
        fail($sformatf("ch%0d sends %0d beats, only %0d sendable", ch, n[ch], avail[ch]));
    end
    if (n[CH_MSG] + n[CH_STR] < SLOTS && (n[CH_MSG] != avail[CH_MSG] || n[CH_STR] != avail[CH_STR]))
      fail($sformatf(
           "slot left empty: n0 %0d n1 %0d with %0d and %0d sendable",
           n[CH_MSG],
           n[CH_STR],
           avail[CH_MSG],
           avail[CH_STR]
           ));
    if (n[CH_MSG] + n[CH_STR] == SLOTS) full_builds++;

    // Low-latency pass up to the last low-latency beat in view
    ll_need = 0;
    if (snapshot.ll_en) begin
      for (int i = 0; i < avail[CH_MSG]; i++) begin
        if (snapshot.beats[CH_MSG][i].cls == snapshot.ll_class) ll_need = i + 1;
      end
    end
    if (n[CH_MSG] < ll_need)
      fail($sformatf("low-latency pass: n0 %0d below %0d", n[CH_MSG], ll_need));
    if (ll_need > 0) begin
      ll_flits++;
      ll_beats += longint'(ll_need);
    end

    // Exact split by the weighted round robin
    weight_sum = snapshot.weight[CH_MSG] + snapshot.weight[CH_STR];
    share = 0;
    for (int k = 1; k <= SLOTS; k++) begin
      if (balance + k * weight_sum - SLOTS * snapshot.weight[CH_MSG] <= 0) share = k;
    end
    want_msg = share;
    if (ll_need > want_msg) want_msg = ll_need;
    if (SLOTS - avail[CH_STR] > want_msg) want_msg = SLOTS - avail[CH_STR];
    expect_n[CH_MSG] = min_int(avail[CH_MSG], want_msg);
    expect_n[CH_STR] = min_int(avail[CH_STR], SLOTS - expect_n[CH_MSG]);
    if (n[CH_MSG] != expect_n[CH_MSG] || n[CH_STR] != expect_n[CH_STR])
      fail($sformatf(
           "split n0 %0d n1 %0d, round robin gives %0d and %0d (balance %0d)",
           n[CH_MSG],
           n[CH_STR],
           expect_n[CH_MSG],
           expect_n[CH_STR],
           balance
           ));
    balance += n[CH_MSG] * snapshot.weight[CH_STR] - n[CH_STR] * snapshot.weight[CH_MSG];
    if (balance > weight_sum) balance = weight_sum;
    if (balance < -weight_sum) balance = -weight_sum;

    // Share statistics
    if (phase == PHASE_SHARE && cycle > 0) begin
      share_flits++;
      share_beats[CH_MSG] += longint'(n[CH_MSG]);
      share_beats[CH_STR] += longint'(n[CH_STR]);
      if (avail[CH_MSG] < SLOTS || avail[CH_STR] < MSG_BEATS) share_unsaturated++;
    end

    // Apply the build to the model
    for (int ch = 0; ch < CHANNELS; ch++) begin
      built[ch] = n[ch];
      rem_model[ch] -= starts[ch];
    end
    owed_model[CH_MSG] -= int'(body.hdr.cred0);
    owed_model[CH_STR] -= int'(body.hdr.cred1);
  endtask

  // Reassemble a taken body as a receiver would
  task automatic take_body();
    int slot;
    int n[CHANNELS];
    n[CH_MSG] = int'(body.hdr.n0);
    n[CH_STR] = int'(body.hdr.n1);
    slot = 0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int i = 0; i < n[ch]; i++) begin
        beat_t beat;
        if (untaken_q[ch].size() == 0) begin
          fail($sformatf("ch%0d beat taken from an empty queue", ch));
          slot++;
          continue;
        end
        beat = untaken_q[ch].pop_front();
        if (body.beats[slot] != beat.data) fail($sformatf("taken slot %0d data wrong", slot));
        partial[ch].push_back(body.beats[slot]);
        if (body.hdr.ends[slot]) begin
          mh_msg_t got;
          mh_msg_t want;
          got = '0;
          for (int b = 0; b < partial[ch].size() && b < MSG_BEATS; b++) begin
            got.data[b] = partial[ch][b];
          end
          got.len = LEN_BITS'(partial[ch].size() - 1);
          if (ch == CH_STR) begin
            got.last = (body.hdr.scode == SCODE_LAST) || (body.hdr.scode == SCODE_NULL);
            got.nul  = (body.hdr.scode == SCODE_NULL);
          end
          if (partial[ch].size() > MSG_BEATS) fail($sformatf("ch%0d message too long", ch));
          if (expect_q[ch].size() == 0) begin
            fail($sformatf("ch%0d message delivered that was never written", ch));
          end else begin
            want = expect_q[ch].pop_front();
            if (got != want)
              fail($sformatf(
                   "ch%0d message %0d differs (len %0d/%0d last %0b/%0b nul %0b/%0b)",
                   ch,
                   delivered[ch],
                   got.len,
                   want.len,
                   got.last,
                   want.last,
                   got.nul,
                   want.nul
                   ));
          end
          delivered[ch]++;
          queued_msgs[ch]--;
          partial[ch].delete();
        end
        slot++;
      end
    end
    built[CH_MSG] = 0;
    built[CH_STR] = 0;
  endtask

  // Drop the rest of started messages at a clean-up, unsent bodies go again
  task automatic do_clean();
    cleans++;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      built[ch] = 0;
      lost_pending[ch] = (partial[ch].size() != 0);
      if (partial[ch].size() != 0) begin
        void'(expect_q[ch].pop_front());
        partial[ch].delete();
        lost_count[ch]++;
        queued_msgs[ch]--;
        while (untaken_q[ch].size() != 0) begin
          beat_t beat;
          beat = untaken_q[ch].pop_front();
          if (beat.eop) break;
        end
      end
      rem_model[ch]  = 0;
      owed_model[ch] = int'(clean_free[ch]) + int'(cred_free[ch]);
    end
  endtask

  // Queue a written message in the model
  task automatic write_model(input int ch, input mh_msg_t msg);
    expect_q[ch].push_back(msg);
    for (int b = 0; b <= int'(msg.len); b++) begin
      beat_t beat;
      beat.data  = msg.data[b];
      beat.cls   = msg.data[0][CLASS_BITS-1:0];
      beat.scode = msg_scode(msg.last, msg.nul);
      beat.sop   = (b == 0);
      beat.eop   = (b == int'(msg.len));
      untaken_q[ch].push_back(beat);
    end
    consumed[ch]++;
    queued_msgs[ch]++;
    if (queued_msgs[ch] > TXQ_CREDITS)
      fail($sformatf("ch%0d holds %0d messages, queue credit overspent", ch, queued_msgs[ch]));
  endtask

  function automatic int txq_credit(input int ch);
    logic [LCRED_BITS-1:0] credit;
    if (!have_total[ch]) return 0;
    credit = txq_cred_total[ch] - LCRED_BITS'(consumed[ch]);
    return int'(credit);
  endfunction

  // Check, update the model and drive the next inputs every link cycle
  task automatic step();
    bit take;
    bit load;
    int returned[CHANNELS];

    cycle++;

    // Reset
    if (!rst_n) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        expect_q[ch].delete();
        untaken_q[ch].delete();
        partial[ch].delete();
        built[ch] = 0;
        rem_model[ch] = 0;
        owed_model[ch] = 0;
        consumed[ch] = 0;
        have_total[ch] = 1'b1;
        queued_msgs[ch] = 0;
        supply[ch] = 0;
        lost_pending[ch] = 1'b0;
        drop_total[ch] = '0;
        drop_last[ch] = '0;
        weight_seen[ch] = 1;
      end
      balance = 0;
      build_pending = 1'b0;
      start_seen = 1'b0;
      drop_restart_wait = 0;
      return;
    end

    // Check the body built at the previous edge
    if (build_pending) check_build();
    build_pending = 1'b0;

    // Check events of the previous edge
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (lost_msg[ch] != lost_pending[ch])
        fail($sformatf(
             "ch%0d lost-message pulse %0b, expected %0b", ch, lost_msg[ch], lost_pending[ch]));
      lost_pending[ch] = 1'b0;
    end
    if (null_drop) drops_seen++;
    if (proto_err) proto_seen++;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (int'(rem_cred[ch]) != rem_model[ch])
        fail($sformatf("ch%0d remote credit %0d, model %0d", ch, rem_cred[ch], rem_model[ch]));
    end

    // Hand-over at this edge
    take = body_valid && body_ready;
    load = !body_valid || body_ready;
    if (take && clean) fail("testbench drove a take together with a clean");
    if (take) take_body();
    if (phase == PHASE_EFFICIENCY && cycle > 0) begin
      efficiency_cycles++;
      if (take) efficiency_beats += longint'(body.hdr.n0) + longint'(body.hdr.n1);
    end

    // Clean-up at this edge
    if (clean) do_clean();

    // Snapshot for the build at this edge
    if (load && !clean && !window_stall) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        snapshot.count[ch] = min_int(SLOTS, untaken_q[ch].size() - built[ch]);
        for (int i = 0; i < snapshot.count[ch]; i++)
        snapshot.beats[ch][i] = untaken_q[ch][built[ch]+i];
        snapshot.rem[ch]  = rem_model[ch];
        snapshot.owed[ch] = owed_model[ch];
      end
      snapshot.ll_en = ll_en;
      snapshot.ll_class = ll_class;
      snapshot.weight = weight_seen;
      build_pending = 1'b1;
    end

    // Weights reach the arbiter one cycle late
    for (int ch = 0; ch < CHANNELS; ch++) begin
      weight_seen[ch] = (weight[ch] == 0) ? 1 : int'(weight[ch]);
    end

    // Credit returns and frees at this edge, a clean-up overrides both
    if (rx_accept && !clean) begin
      returned[CH_MSG] = int'(rx_hdr.cred0);
      returned[CH_STR] = int'(rx_hdr.cred1);
      for (int ch = 0; ch < CHANNELS; ch++) begin
        rem_model[ch] += returned[ch];
        if (rem_model[ch] > RX_CREDITS) rem_model[ch] = RX_CREDITS;
      end
    end
    if (!clean) begin
      for (int ch = 0; ch < CHANNELS; ch++) owed_model[ch] += int'(cred_free[ch]);
    end

    // Messages read from the crossing at this edge
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (txs_ok[ch] && txs[ch].valid) write_model(ch, txs[ch].msg);
      // The reads at a start and one edge after it are of the previous run
      if (xing_start) begin
        drop_last[ch] = '0;
      end else if (txs_ok[ch] && !start_seen) begin
        drops_expected += longint'(NDROP_BITS'(txs[ch].null_drop_total - drop_last[ch]));
        drop_last[ch] = txs[ch].null_drop_total;
      end
    end
    start_seen = xing_start;

    // Run start at this edge
    if (xing_start) begin
      restarts++;

      // The slot written at the start edge carries the total after that edge
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (int'(txq_cred_total[ch]) != ((TXQ_CREDITS - queued_msgs[ch]) & 15))
          fail($sformatf(
               "ch%0d queue credit rebased to %0d with %0d messages queued",
               ch,
               txq_cred_total[ch],
               queued_msgs[ch]
               ));
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        consumed[ch]   = 0;
        have_total[ch] = 1'b0;
      end
    end else begin
      for (int ch = 0; ch < CHANNELS; ch++) have_total[ch] = 1'b1;
    end

    drive();
  endtask

  // Pick the inputs for the next edge
  task automatic drive();
    bit start_next;
    bit clean_next;
    int outstanding;

    start_next = allow_restart && ($urandom_range(0, 999) == 0);
    clean_next = clean_once ||
        (allow_clean && (($urandom_range(0, 999) == 0) || (clean && $urandom_range(0, 1) == 0)));
    clean_once = 1'b0;

    // Crossing reads
    for (int ch = 0; ch < CHANNELS; ch++) begin
      mh_tx_slot_t slot;
      bit want;
      slot = '0;
      slot.rxo_cred_total = LCRED_BITS'($urandom());
      if (pattern_78) begin
        if (cycle % 8 != 7) supply[ch]++;
        want = (supply[ch] > 0);
      end else begin
        want = (int'($urandom_range(0, 99)) < write_pct[ch]);
      end
      if (want && !start_next && !xing_start && txq_credit(ch) > 0) begin
        slot.valid = 1'b1;
        slot.msg   = random_msg(ch);
        if (pattern_78) supply[ch]--;
        txs_ok[ch] <= 1'b1;
      end else begin
        txs_ok[ch] <= (int'($urandom_range(0, 99)) < ok_pct);
        if ($urandom_range(0, 1) == 0) slot.msg = random_msg(ch);
      end

      // Restart the totals with the run, two reads after the start as mh_chan does
      if (drop_restart_wait == 1) drop_total[ch] = '0;

      // Add one stream null drop to a slot that is read, one fabric edge per read
      if (ch == CH_STR && phase == PHASE_RANDOM && drop_restart_wait == 0 && !start_next &&
          !xing_start && $urandom_range(0, 19) == 0) begin
        drop_total[ch] = drop_total[ch] + NDROP_BITS'(1);
        txs_ok[ch] <= 1'b1;
      end
      slot.null_drop_total = drop_total[ch];
      txs[ch] <= slot;
    end
    xing_start <= start_next;
    if (start_next) begin
      drop_restart_wait = 2;
    end else if (drop_restart_wait > 0) begin
      drop_restart_wait--;
    end

    // Credit returns from the far side, never above its buffer
    rx_hdr <= mh_hdr_t'($urandom());
    rx_accept <= 1'b0;
    if (inject_excess) begin
      mh_hdr_t hdr;
      hdr = mh_hdr_t'($urandom());
      hdr.cred0 = CRET_BITS'(1);
      hdr.cred1 = '0;
      rx_hdr <= hdr;
      rx_accept <= 1'b1;
      inject_excess = 1'b0;
    end else if (unlimited_credit || $urandom_range(0, 2) == 0) begin
      mh_hdr_t hdr;
      hdr = mh_hdr_t'($urandom());
      outstanding = RX_CREDITS - rem_model[CH_MSG];
      hdr.cred0 = CRET_BITS
          '(min_int(unlimited_credit ? CRET_MAX : int'($urandom_range(0, 3)), outstanding));
      outstanding = RX_CREDITS - rem_model[CH_STR];
      hdr.cred1 = CRET_BITS
          '(min_int(unlimited_credit ? CRET_MAX : int'($urandom_range(0, 3)), outstanding));
      rx_hdr <= hdr;
      rx_accept <= 1'b1;
    end

    // Frees in the local receive buffer
    for (int ch = 0; ch < CHANNELS; ch++) begin
      cred_free[ch] <= (owed_model[ch] < RX_CREDITS - 2) && ($urandom_range(0, 3) == 0);
    end

    // Clean-up and the body handshake
    clean <= clean_next;
    for (int ch = 0; ch < CHANNELS; ch++) clean_free[ch] <= RCRED_BITS'($urandom_range(0, 28));
    if (clean_next || window_stall) begin
      body_ready <= 1'b0;
    end else if (force_ready) begin
      body_ready <= 1'b1;
    end else begin
      body_ready <= (int'($urandom_range(0, 99)) < ready_pct);
    end

    // Stall the window now and then, which holds the body not ready in the next cycle
    window_stall <= !clean_next && !force_ready && ($urandom_range(0, 9) == 0);
  endtask

  always @(posedge clk) step();

  // Wait a number of cycles
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_phase(input phase_e next, input string name);
    phase = next;
    $display("phase %s from cycle %0d", name, cycle);
  endtask

  // Stop traffic and let every queued message go out
  task automatic drain(input string name);
    set_phase(PHASE_DRAIN, name);
    write_pct = '{0, 0};
    pattern_78 = 1'b0;
    allow_clean = 1'b0;
    allow_restart = 1'b0;
    unlimited_credit = 1'b1;
    force_ready = 1'b1;
    wait_cycles(200);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (expect_q[ch].size() != 0 || untaken_q[ch].size() != 0 || partial[ch].size() != 0)
        fail($sformatf(
             "ch%0d not drained: %0d messages, %0d beats left",
             ch,
             expect_q[ch].size(),
             untaken_q[ch].size()
             ));
      if (txq_credit(ch) != TXQ_CREDITS)
        fail($sformatf("ch%0d queue credit %0d after drain", ch, txq_credit(ch)));
    end

    // Clean up an empty queue, which must lose nothing
    clean_once = 1'b1;
    wait_cycles(10);
    unlimited_credit = 1'b1;
    wait_cycles(20);
  endtask

  initial begin
    int  seed;
    real share;
    real share_want;
    real efficiency;
    real saturated;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("mh_pack unit test, seed %0d", seed);

    errors = 0;
    cycle = 0;
    phase = PHASE_IDLE;
    ready_pct = 70;
    write_pct = '{40, 40};
    ok_pct = 50;
    fixed_len = '{0, 0};
    unlimited_credit = 1'b0;
    pattern_78 = 1'b0;
    allow_clean = 1'b0;
    allow_restart = 1'b0;
    force_ready = 1'b0;
    inject_excess = 1'b0;
    clean_once = 1'b0;

    // Reset with idle inputs
    rst_n = 1'b0;
    txs_ok = '0;
    txs = '0;
    xing_start = 1'b0;
    weight = '{4'd2, 4'd3};
    ll_en = 1'b0;
    ll_class = '0;
    rx_accept = 1'b0;
    rx_hdr = '0;
    cred_free = '0;
    clean = 1'b0;
    clean_free = '0;
    body_ready = 1'b0;
    window_stall = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;

    // Random traffic with backpressure, restarts and clean-ups
    set_phase(PHASE_RANDOM, "random");
    allow_clean   = 1'b1;
    allow_restart = 1'b1;
    for (int block = 0; block < 10; block++) begin
      weight[CH_MSG] <= WEIGHT_BITS'($urandom());
      weight[CH_STR] <= WEIGHT_BITS'($urandom());
      ll_en <= ($urandom_range(0, 1) == 1);
      ll_class <= CLASS_BITS'($urandom());
      ready_pct = int'($urandom_range(20, 100));
      write_pct[CH_MSG] = int'($urandom_range(10, 100));
      write_pct[CH_STR] = int'($urandom_range(10, 100));
      unlimited_credit = ($urandom_range(0, 2) == 0);
      wait_cycles(RANDOM_CYCLES / 10);
    end
    $display("random: %0d builds checked, %0d full, %0d restarts, %0d clean-ups", checked_builds,
             full_builds, restarts, cleans);
    $display("random: delivered %0d message and %0d stream messages, lost %0d and %0d",
             delivered[CH_MSG], delivered[CH_STR], lost_count[CH_MSG], lost_count[CH_STR]);
    drain("drain after random");
    if (drops_seen != drops_expected)
      fail($sformatf("null-drop pulses %0d, expected %0d", drops_seen, drops_expected));
    $display("null drops: %0d pulses, %0d expected", drops_seen, drops_expected);
    if (lost_count[CH_MSG] + lost_count[CH_STR] == 0) fail("no clean-up dropped a message");

    // Weighted round robin shares over saturated runs
    foreach (share_want_list[k]) begin
      set_phase(PHASE_SHARE, $sformatf("share %0d:%0d", share_weights[k][0], share_weights[k][1]));
      weight[CH_MSG] <= WEIGHT_BITS'(share_weights[k][0]);
      weight[CH_STR] <= WEIGHT_BITS'(share_weights[k][1]);
      ll_en <= 1'b0;
      fixed_len = '{MSG_BEATS, MSG_BEATS};
      write_pct = '{100, 100};
      ready_pct = 50;
      force_ready = 1'b0;
      unlimited_credit = 1'b1;
      wait_cycles(100);
      share_flits = 0;
      share_unsaturated = 0;
      share_beats = '{0, 0};
      wait_cycles(SHARE_CYCLES);
      share = real'(share_beats[CH_MSG]) / real'(share_beats[CH_MSG] + share_beats[CH_STR]);
      share_want = share_want_list[k];
      saturated = 1.0 - real'(share_unsaturated) / real'(share_flits);
      $display(
          "share %0d:%0d: message channel %.4f of %0d beats in %0d flits, want %.4f, %.1f%% saturated",
          share_weights[k][0], share_weights[k][1], share,
          share_beats[CH_MSG] + share_beats[CH_STR], share_flits, share_want, 100.0 * saturated);
      if (saturated < SATURATION_MIN) fail("share run was not saturated");
      if (share < share_want - SHARE_TOLERANCE || share > share_want + SHARE_TOLERANCE)
        fail($sformatf("share %.4f outside %.4f +- %.2f", share, share_want, SHARE_TOLERANCE));
      drain("drain after share");
    end

    // Low-latency pass against a heavy stream
    set_phase(PHASE_LL, "low-latency");
    weight[CH_MSG] <= 4'd1;
    weight[CH_STR] <= 4'd15;
    ll_en <= 1'b1;
    ll_class <= 3'd5;
    fixed_len = '{0, MSG_BEATS};
    write_pct = '{30, 100};
    ready_pct = 80;
    unlimited_credit = 1'b1;
    ll_flits = 0;
    ll_beats = 0;
    wait_cycles(LL_CYCLES);
    $display("low-latency: %0d flits had a low-latency message in view, %0d beats passed",
             ll_flits, ll_beats);
    if (ll_flits < 100) fail("low-latency pass hardly exercised");
    drain("drain after low-latency");

    // Payload efficiency at 7/8 with unlimited credits
    set_phase(PHASE_EFFICIENCY, "efficiency 7/8");
    weight[CH_MSG] <= 4'd1;
    weight[CH_STR] <= 4'd1;
    ll_en <= 1'b0;
    fixed_len = '{MSG_BEATS, MSG_BEATS};
    pattern_78 = 1'b1;
    force_ready = 1'b1;
    unlimited_credit = 1'b1;
    supply = '{0, 0};
    wait_cycles(EFFICIENCY_WARMUP);
    efficiency_cycles = 0;
    efficiency_beats  = 0;
    wait_cycles(EFFICIENCY_FLITS);
    efficiency = 100.0 * real'(efficiency_beats) / real'(SLOTS * efficiency_cycles);
    $display("efficiency 7/8: %0d payload beats in %0d flits = %.2f%% (target %.1f%%)",
             efficiency_beats, efficiency_cycles, efficiency, EFFICIENCY_TARGET);
    if (efficiency < EFFICIENCY_TARGET) fail("payload efficiency below target");
    drain("drain after efficiency");

    // Returned credits above the receive buffer
    set_phase(PHASE_IDLE, "protocol error");
    if (proto_seen != 0) fail($sformatf("%0d protocol errors during legal traffic", proto_seen));
    if (rem_cred[CH_MSG] != RCRED_BITS'(RX_CREDITS)) fail("remote credits not full after drain");
    unlimited_credit = 1'b0;
    force_ready = 1'b0;
    ready_pct = 0;
    wait_cycles(5);
    proto_seen = 0;
    inject_excess = 1'b1;
    wait_cycles(5);
    if (proto_seen != 1) fail($sformatf("%0d protocol errors, expected 1", proto_seen));
    if (rem_cred[CH_MSG] != RCRED_BITS'(RX_CREDITS)) fail("remote credits not clamped");
    $display("protocol error: %0d pulse, remote credits %0d", proto_seen, rem_cred[CH_MSG]);

    if (errors == 0) begin
      $display("PASS mh_pack seed %0d (%0d builds checked)", seed, checked_builds);
      $finish;
    end else begin
      $display("FAIL mh_pack seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
  end

endmodule
