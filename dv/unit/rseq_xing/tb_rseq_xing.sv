// Sequencer and crossing testbench

`timescale 1ps / 1ps

module tb_rseq_xing;
  import mh_pkg::*;

  localparam int unsigned HISTORY = 8;
  localparam int unsigned PRINT_LIMIT = 30;
  localparam int unsigned STALL_LIMIT = 96;

  // Crossing word of the test traffic
  typedef struct packed {
    logic valid;
    logic hold;
    logic [29:0] seq;
  } word_t;

  // One scheduled write, waiting for its paired read
  typedef struct {
    logic [XING_IDX_BITS-1:0] idx;
    longint unsigned time_ps;
    bit prime;
    word_t data;
  } transfer_t;

  // Clocks, resets and clock generator
  logic lnk_clk = 1'b0;
  logic fab_clk = 1'b0;
  logic lnk_rst_n = 1'b0;
  logic fab_rst_n = 1'b0;
  logic sync = 1'b0;
  int unsigned cur_p = 1;
  int unsigned cur_q = 1;
  longint unsigned tick = 2;
  longint unsigned clk_tick = 2;
  int unsigned hp_no = 0;
  int unsigned lnk_k = 0;
  int unsigned lnk_hp = 0;
  int unsigned fab_j = 0;
  int unsigned fab_hp = 0;
  int unsigned slip_hp = 0;
  int unsigned spurious_hp = 0;
  int unsigned spurious_k = 0;
  int unsigned missing_hp = 0;
  bit pulse_at_strobe = 1'b0;
  bit ignore_strobe = 1'b0;
  int unsigned strobes_ignored = 0;
  bit strobe_next = 1'b0;
  int unsigned strobe_pulses = 0;
  int unsigned hp_p[HISTORY];
  int unsigned hp_q[HISTORY];
  bit hp_slip[HISTORY];

  // Link control stand-in
  logic pend_valid = 1'b0;
  logic [RATIO_BITS-1:0] pend_p = '0;
  logic [RATIO_BITS-1:0] pend_q = '0;
  logic hold = 1'b0;
  logic switch_req = 1'b0;

  // Reset controller outputs
  logic lnk_int_rst_n;
  logic stop;
  logic stopped;

  // Sequencer outputs
  logic drained;
  logic ratio_load;
  logic [RATIO_BITS-1:0] ratio_p;
  logic [RATIO_BITS-1:0] ratio_q;
  logic switch_done;
  logic locked;
  logic xing_run;
  logic sync_err;
  logic [RATIO_BITS-1:0] act_p;
  logic [RATIO_BITS-1:0] act_q;
  logic [1:0] tx_lat;
  logic [1:0] rx_lat;
  logic lnk_start;
  logic tx_rd_en;
  logic [XING_IDX_BITS-1:0] tx_rd_idx;
  logic rx_wr_en;
  logic [XING_IDX_BITS-1:0] rx_wr_idx;
  logic fab_run;
  logic fab_start;
  logic [XING_IDX_BITS-1:0] fab_idx;
  logic fab_rd_en;

  // Crossing data
  word_t tx_wr_data;
  word_t tx_rd_data;
  logic tx_rd_ok;
  word_t rx_wr_data;
  word_t rx_rd_data;
  logic rx_rd_ok;

  // Traffic models
  logic [29:0] fab_seq = '0;
  logic tx_valid_r = 1'b0;
  logic fab_hold_r = 1'b0;
  logic [29:0] lnk_seq = '0;
  logic lnk_valid_r = 1'b0;
  logic lnk_open_r = 1'b0;
  bit fab_ran = 1'b0;
  logic [XING_IDX_BITS-1:0] lnk_last_idx = '0;
  logic [XING_IDX_BITS-1:0] fab_last_idx = '0;
  bit fab_priming = 1'b0;
  int unsigned fab_prime_left = 0;
  logic [29:0] tx_expect = '0;
  logic [29:0] rx_expect = '0;
  bit model_clear = 1'b0;
  bit tx_resync = 1'b0;
  bit rx_resync = 1'b0;
  bit tx_gap_ok = 1'b0;
  bit rx_gap_ok = 1'b0;

  // Pairing records
  transfer_t tx_queue[$];
  transfer_t rx_queue[$];
  word_t last_fab_data[16];
  longint unsigned last_fab_time[16];
  bit fab_written[16];
  word_t last_lnk_data[16];
  longint unsigned last_lnk_time[16];
  bit lnk_written[16];

  // Per-hyperperiod counts
  int unsigned count_tx[HISTORY];
  int unsigned count_rx[HISTORY];
  bit strict_all[HISTORY];
  bit fab_all[HISTORY];

  // Check state and results
  bit lnk_ready = 1'b0;
  bit fab_ready = 1'b0;
  bit checking = 1'b0;
  bit quiet_after_error = 1'b0;
  longint unsigned fab_reset_time = 0;
  bit fab_reset_watch = 1'b0;
  bit fab_reset_seen = 1'b0;
  int unsigned fab_run_after_link_reset = 0;
  bit link_reset_watch = 1'b0;
  longint unsigned link_reset_time = 0;
  int unsigned errors = 0;
  int unsigned hp_checked = 0;
  longint unsigned tx_pairs = 0;
  longint unsigned rx_pairs = 0;
  longint unsigned tx_msgs = 0;
  longint unsigned rx_msgs = 0;
  longint unsigned lost_msgs = 0;
  int unsigned sync_errs_seen = 0;
  bit drained_seen = 1'b0;
  int unsigned last_lnk_start_hp = 0;
  int unsigned last_fab_start_hp = 0;
  int unsigned prev_lnk_hp = 0;
  bit sync_stop_watch = 1'b0;
  int unsigned fab_run_after_sync_err = 0;
  int unsigned stall_max = 0;

  // Link reset delay and port close
  bit rx_paused = 1'b0;
  longint unsigned lnk_edges = 0;
  bit reset_pending = 1'b0;
  longint unsigned reset_asked = 0;
  int unsigned reset_delay_max = 0;
  int unsigned reset_delay_test_max = 0;
  int unsigned reset_delays = 0;


  assign tx_wr_data = '{valid: tx_valid_r, hold: 1'b0, seq: fab_seq};
  assign rx_wr_data = '{valid: lnk_valid_r && lnk_open_r && !hold, hold: hold, seq: lnk_seq};

  // Units under test
  mh_rstc u_rstc (
      .i_clk    (lnk_clk),
      .i_rst_n  (lnk_rst_n),
      .i_run_p  (RATIO_BITS'(cur_p)),
      .i_run_q  (RATIO_BITS'(cur_q)),
      .o_stop   (stop),
      .i_stopped(stopped),
      .o_rst_n  (lnk_int_rst_n),
      .o_out_en ()
  );

  mh_rseq u_rseq (
      .i_lnk_clk    (lnk_clk),
      .i_lnk_rst_n  (lnk_int_rst_n),
      .i_fab_clk    (fab_clk),
      .i_fab_rst_n  (fab_rst_n),
      .i_stop       (stop),
      .o_stopped    (stopped),
      .i_sync       (sync),
      .i_run_p      (RATIO_BITS'(cur_p)),
      .i_run_q      (RATIO_BITS'(cur_q)),
      .i_pend_valid (pend_valid),
      .i_pend_p     (pend_p),
      .i_pend_q     (pend_q),
      .i_hold       (hold),
      .o_drained    (drained),
      .i_switch     (switch_req),
      .o_ratio_load (ratio_load),
      .o_ratio_p    (ratio_p),
      .o_ratio_q    (ratio_q),
      .o_switch_done(switch_done),
      .o_locked     (locked),
      .o_xing_run   (xing_run),
      .o_sync_err   (sync_err),
      .o_act_p      (act_p),
      .o_act_q      (act_q),
      .o_tx_lat     (tx_lat),
      .o_rx_lat     (rx_lat),
      .o_lnk_start  (lnk_start),
      .o_tx_rd_en   (tx_rd_en),
      .o_tx_rd_idx  (tx_rd_idx),
      .o_rx_wr_en   (rx_wr_en),
      .o_rx_wr_idx  (rx_wr_idx),
      .o_fab_run    (fab_run),
      .o_fab_start  (fab_start),
      .o_fab_idx    (fab_idx),
      .o_fab_rd_en  (fab_rd_en)
  );

  mh_xing #(
      .WIDTH($bits(word_t))
  ) u_tx_xing (
      .i_wr_clk  (fab_clk),
      .i_wr_rst_n(fab_rst_n),
      .i_wr_en   (fab_run),
      .i_wr_idx  (fab_idx),
      .i_wr_data (tx_wr_data),
      .i_rd_clk  (lnk_clk),
      .i_rd_rst_n(lnk_int_rst_n),
      .i_rd_en   (tx_rd_en),
      .i_rd_idx  (tx_rd_idx),
      .o_rd_ok   (tx_rd_ok),
      .o_rd_data (tx_rd_data)
  );

  mh_xing #(
      .WIDTH($bits(word_t))
  ) u_rx_xing (
      .i_wr_clk  (lnk_clk),
      .i_wr_rst_n(lnk_int_rst_n),
      .i_wr_en   (rx_wr_en),
      .i_wr_idx  (rx_wr_idx),
      .i_wr_data (rx_wr_data),
      .i_rd_clk  (fab_clk),
      .i_rd_rst_n(fab_rst_n),
      .i_rd_en   (fab_rd_en),
      .i_rd_idx  (fab_idx),
      .o_rd_ok   (rx_rd_ok),
      .o_rd_data (rx_rd_data)
  );

  // Fabric edges of the current fabric run, up to the end of its priming lap
  logic [2:0] fab_run_edges = '0;
  logic fab_lap_done;

  always @(posedge fab_clk) begin
    if (!fab_run) begin
      fab_run_edges <= '0;
    end else if (fab_run_edges != 3'(XING_SLOTS)) begin
      fab_run_edges <= fab_run_edges + 1'b1;
    end
  end

  assign fab_lap_done = fab_run && (fab_run_edges == 3'(XING_SLOTS));

  // Pairing checks of both crossings
  logic strict;

  assign strict = checking && !rx_paused;

  tb_xing_check #(
      .WIDTH     ($bits(word_t)),
      .FAB_WRITES(1'b1)
  ) u_tx_check (
      .i_wr_clk      (fab_clk),
      .i_wr_en       (fab_run),
      .i_wr_idx      (fab_idx),
      .i_wr_data     (tx_wr_data),
      .i_rd_clk      (lnk_clk),
      .i_rd_en       (tx_rd_en),
      .i_rd_idx      (tx_rd_idx),
      .i_rd_ok       (tx_rd_ok),
      .i_rd_data     (tx_rd_data),
      .i_fab_lap_done(fab_lap_done),
      .i_period      (tick),
      .i_strict      (strict)
  );

  tb_xing_check #(
      .WIDTH     ($bits(word_t)),
      .FAB_WRITES(1'b0)
  ) u_rx_check (
      .i_wr_clk      (lnk_clk),
      .i_wr_en       (rx_wr_en),
      .i_wr_idx      (rx_wr_idx),
      .i_wr_data     (rx_wr_data),
      .i_rd_clk      (fab_clk),
      .i_rd_en       (fab_rd_en),
      .i_rd_idx      (fab_idx),
      .i_rd_ok       (rx_rd_ok),
      .i_rd_data     (rx_rd_data),
      .i_fab_lap_done(fab_lap_done),
      .i_period      (tick),
      .i_strict      (strict)
  );

  // Report a failed check
  function automatic void fail(input string message);
    errors++;
    if (errors <= PRINT_LIMIT) begin
      $display("[%0t] ERROR: %s", $time, message);
    end
  endfunction

  // Longest delay from a link reset request to the internal reset, in link
  // edges: two fabric periods through the allow synchronizer, then the echo
  // and the controller
  function automatic int unsigned reset_delay_bound(input int unsigned p, input int unsigned q);
    return (2 * q) / p + 4;
  endfunction

  // Check one message of a stream
  function automatic void check_seq(inout logic [29:0] expect_seq, inout bit gap_ok,
                                    input logic [29:0] seq, input string name);
    if (seq == expect_seq) begin
      expect_seq = seq + 1'b1;
    end else if (seq > expect_seq) begin
      if (checking && !gap_ok) begin
        fail($sformatf("%s message %0d lost, next was %0d", name, expect_seq, seq));
      end
      lost_msgs += 64'(seq - expect_seq);
      expect_seq = seq + 1'b1;
    end else begin
      fail($sformatf("%s message %0d repeated or out of order, expected %0d", name, seq, expect_seq
           ));
    end
    gap_ok = 1'b0;
  endfunction

  // Generate one hyperperiod of both clocks with the PLL sync pulse. The half
  // periods come from the ratio of each test case and are never zero.
  /* verilator lint_off ZERODLY */
  task automatic clock_hyperperiod();
    int unsigned p;
    int unsigned q;
    int unsigned slot;
    longint unsigned link_half;
    longint unsigned fab_half;
    bit load_seen;

    p = cur_p;
    q = cur_q;
    clk_tick = tick;
    link_half = tick / 2;
    fab_half = tick * q / (2 * p);
    hp_no++;
    slot = hp_no % HISTORY;
    hp_p[slot] = p;
    hp_q[slot] = q;
    hp_slip[slot] = (slip_hp == hp_no);
    load_seen = 1'b0;

    fork
      begin
        for (int unsigned k = 0; k < q; k++) begin
          lnk_k   = k;
          lnk_hp  = hp_no;
          lnk_clk = 1'b1;
          sync <= (k == 0 && missing_hp != hp_no) || (spurious_hp == hp_no && spurious_k == k) ||
              (pulse_at_strobe && strobe_next);
          if (pulse_at_strobe && strobe_next) begin
            pulse_at_strobe = 1'b0;
            strobe_pulses++;
          end
          #(link_half);
          lnk_clk = 1'b0;
          if (k == q - 1) begin
            load_seen = ratio_load;
          end

          // The strobe falls only in a cycle whose sync level is the true one
          if (lnk_ready && ratio_load && sync != (k == 0)) begin
            fail($sformatf("ratio strobe in link cycle %0d of %0d with a wrong sync pulse", k, q));
          end
          strobe_next = u_rseq.plan_r.load;
          #(link_half);
        end
      end
      begin
        for (int unsigned j = 0; j < p; j++) begin
          fab_j   = j;
          fab_hp  = hp_no;
          fab_clk = 1'b1;
          #(fab_half);
          fab_clk = 1'b0;
          #(fab_half);
        end
      end
    join

    // Follow the load strobe at this boundary, unless told to miss one
    if (load_seen && ignore_strobe) begin
      ignore_strobe = 1'b0;
      strobes_ignored++;
    end else if (load_seen) begin
      cur_p = int'(ratio_p);
      cur_q = int'(ratio_q);
    end

    // Slip one link period with no fabric edge, so the phase moves by 1T
    if (slip_hp == hp_no) begin
      lnk_k   = q;
      lnk_hp  = hp_no;
      lnk_clk = 1'b1;
      sync <= 1'b0;
      #(link_half);
      lnk_clk = 1'b0;
      #(link_half);
    end
  endtask
  /* verilator lint_on ZERODLY */

  // Hold the assertions off from before the first clock edge
  initial begin : clock_generator
    $assertoff;
    forever begin
      clock_hyperperiod();
    end
  end

  // Link side: pairing, counts, start and stream checks
  always @(posedge lnk_clk) begin : link_side
    longint unsigned now;
    transfer_t due;
    bit due_found;
    int unsigned slot;
    int unsigned check_slot;
    int unsigned prev_slot;
    int unsigned next_slot;
    int unsigned delay;

    // Outputs are defined from the first internal reset edge on. The link
    // logic runs from its random power-up state until the controller has
    // closed the fabric ports, so the assertions are switched on only then.
    lnk_edges++;
    if (!lnk_ready) begin
      lnk_ready = !lnk_int_rst_n;
      if (lnk_ready) begin
        $asserton;
      end
    end else begin
      now  = $time;
      slot = lnk_hp % HISTORY;

      // Measure the delay from a reset request to the internal reset
      if (reset_pending) begin
        delay = int'(lnk_edges - reset_asked);
        if (!lnk_int_rst_n) begin
          reset_pending = 1'b0;
          reset_delays++;
          if (delay > reset_delay_max) begin
            reset_delay_max = delay;
          end
          if (delay > reset_delay_test_max) begin
            reset_delay_test_max = delay;
          end
          if (delay > reset_delay_bound(hp_p[slot], hp_q[slot])) begin
            fail($sformatf(
                 "link reset applied %0d link edges after the request at %0d/%0d",
                 delay,
                 hp_p[slot],
                 hp_q[slot]
                 ));
          end
        end else if (delay > reset_delay_bound(hp_p[slot], hp_q[slot])) begin
          fail($sformatf("link reset request not applied after %0d link edges", delay));
          reset_pending = 1'b0;
        end
      end
      if (!lnk_rst_n && lnk_int_rst_n && !reset_pending) begin
        reset_pending = 1'b1;
        reset_asked   = lnk_edges;
      end

      // Messages lost in a fault may leave a gap before the first one of the restarted run
      if (lnk_start && tx_resync) begin
        tx_gap_ok = 1'b1;
        tx_resync = 1'b0;
      end

      // Pair each transmit read with the fabric write it belongs to
      while (tx_queue.size() > 0 && tx_queue[0].time_ps + 2 * tick <= now) begin
        if (checking) begin
          fail($sformatf(
               "transmit slot %0d written at %0t was never read",
               tx_queue[0].idx,
               tx_queue[0].time_ps
               ));
        end
        void'(tx_queue.pop_front());
      end
      due_found = 1'b0;
      if (tx_queue.size() > 0 && tx_queue[0].time_ps + tick <= now) begin
        due = tx_queue.pop_front();
        due_found = 1'b1;
      end
      if (checking) begin
        if (due_found && due.prime) begin
          if (tx_rd_en) begin
            fail($sformatf("transmit read of slot %0d in the priming lap", tx_rd_idx));
          end
        end else if (due_found) begin
          if (!tx_rd_en) begin
            fail($sformatf("no transmit read for the fabric write of slot %0d", due.idx));
          end else if (tx_rd_idx != due.idx) begin
            fail($sformatf(
                 "transmit read of slot %0d paired with a write of slot %0d", tx_rd_idx, due.idx));
          end else if (!tx_rd_ok) begin
            fail($sformatf("transmit read of slot %0d not ok", tx_rd_idx));
          end else if (tx_rd_data != due.data) begin
            fail($sformatf("transmit slot %0d data differs", tx_rd_idx));
          end else begin
            tx_pairs++;
          end
        end else if (tx_rd_en && (!rx_paused || tx_rd_ok)) begin
          // While the ports close for a link reset, the reader may run past
          // the stopped writer, but never take a slot
          fail($sformatf("transmit read of slot %0d with no fabric write due", tx_rd_idx));
        end
      end

      // Open the receive writer on the first good transmit slot of a run
      if (!xing_run) begin
        lnk_open_r <= 1'b0;
      end else if (tx_rd_en && tx_rd_ok) begin
        lnk_open_r <= 1'b1;
      end

      // Never take a stale slot
      if (tx_rd_en && tx_rd_ok) begin
        if (!fab_written[tx_rd_idx] || tx_rd_data != last_fab_data[tx_rd_idx] ||
            now - last_fab_time[tx_rd_idx] >= 4 * tick) begin
          fail($sformatf("stale transmit slot %0d taken", tx_rd_idx));
        end
        if (tx_rd_data.valid) begin
          check_seq(tx_expect, tx_gap_ok, tx_rd_data.seq, "transmit");
          tx_msgs++;
        end
      end

      // No enable before lock, and none between a sync error and the restart
      if (lnk_int_rst_n && !locked && (tx_rd_en || rx_wr_en)) begin
        fail("link enable while not locked");
      end
      if (sync_err) begin
        sync_errs_seen++;
        quiet_after_error = 1'b1;
        sync_stop_watch = 1'b1;
        fab_run_after_sync_err = 0;
      end

      // Drained means no message is left in either crossing
      if (drained && !drained_seen) begin
        foreach (tx_queue[i]) begin
          if (tx_queue[i].data.valid) begin
            fail($sformatf(
                 "drained with transmit message %0d still in slot %0d",
                 tx_queue[i].data.seq,
                 tx_queue[i].idx
                 ));
          end
        end
        foreach (rx_queue[i]) begin
          if (rx_queue[i].data.valid) begin
            fail($sformatf(
                 "drained with receive message %0d still in slot %0d",
                 rx_queue[i].data.seq,
                 rx_queue[i].idx
                 ));
          end
        end
        if (xing_run && !fab_hold_r) begin
          fail("drained before the fabric side saw the hold");
        end
      end
      drained_seen = drained;
      // Both halves restart at the boundary of a ratio change
      if (switch_done && xing_run && (last_fab_start_hp != prev_lnk_hp || last_lnk_start_hp + 1 != prev_lnk_hp))
          begin
        fail("no restart at the boundary of the ratio change");
      end
      if (lnk_start) begin
        quiet_after_error = 1'b0;
        last_lnk_start_hp = lnk_hp;
      end
      if (quiet_after_error && (tx_rd_en || rx_wr_en)) begin
        fail("link enable after a sync error before the restart");
      end

      // Link side stops soon after a fabric reset
      if (fab_reset_seen && now > fab_reset_time + 3 * tick && !lnk_start &&
          (tx_rd_en || rx_wr_en)) begin
        fail("link enable more than 3 link periods after a fabric reset");
      end
      if (lnk_start) begin
        fab_reset_watch = 1'b0;
        fab_reset_seen  = 1'b0;
      end

      // A run starts with the receive write at link edge q-1, at index zero
      // from a stop and at the next index through a ratio switch
      if (lnk_start && (!rx_wr_en || lnk_k != hp_q[slot] - 1)) begin
        fail($sformatf("run start at link edge %0d of %0d", lnk_k, hp_q[slot]));
      end
      if (rx_wr_en && !xing_run && (!lnk_start || rx_wr_idx != '0)) begin
        fail($sformatf("run from a stop starts at slot index %0d", rx_wr_idx));
      end
      if (rx_wr_en && xing_run && rx_wr_idx != lnk_last_idx + 1'b1) begin
        fail($sformatf("receive write index %0d follows %0d", rx_wr_idx, lnk_last_idx));
      end
      if (rx_wr_en) begin
        lnk_last_idx = rx_wr_idx;
      end

      // Receive writer
      if (rx_wr_en) begin
        rx_queue.push_back('{idx: rx_wr_idx, time_ps: now, prime: 1'b0, data: rx_wr_data});
        last_lnk_data[rx_wr_idx] = rx_wr_data;
        last_lnk_time[rx_wr_idx] = now;
        lnk_written[rx_wr_idx]   = 1'b1;
      end
      if (model_clear) begin
        lnk_seq <= '0;
      end else if (rx_wr_en && rx_wr_data.valid) begin
        lnk_seq <= lnk_seq + 1'b1;
      end
      lnk_valid_r <= ($urandom_range(3) != 0);

      // Count enables per hyperperiod and check the one two back
      if (lnk_k == 0) begin
        count_tx[slot]   = 0;
        count_rx[slot]   = 0;
        strict_all[slot] = checking;
        if (lnk_hp >= 4) begin
          check_slot = (lnk_hp - 2) % HISTORY;
          prev_slot  = (lnk_hp - 3) % HISTORY;
          next_slot  = (lnk_hp - 1) % HISTORY;
          if (strict_all[prev_slot] && strict_all[check_slot] && strict_all[next_slot] &&
              fab_all[prev_slot] && fab_all[check_slot] && fab_all[next_slot] &&
              !hp_slip[prev_slot] && !hp_slip[check_slot] && !hp_slip[next_slot] &&
              hp_p[prev_slot] == hp_p[check_slot] && hp_p[next_slot] == hp_p[check_slot] &&
              hp_q[prev_slot] == hp_q[check_slot] && hp_q[next_slot] == hp_q[check_slot]) begin
            if (count_tx[check_slot] != hp_p[check_slot] ||
                count_rx[check_slot] != hp_p[check_slot]) begin
              fail($sformatf(
                   "%0d transmit and %0d receive enables in %0d link cycles at %0d/%0d",
                   count_tx[check_slot],
                   count_rx[check_slot],
                   hp_q[check_slot],
                   hp_p[check_slot],
                   hp_q[check_slot]
                   ));
            end
            hp_checked++;
          end
        end
      end else if (lnk_k >= hp_q[slot]) begin
        strict_all[slot] = 1'b0;
      end
      strict_all[slot] = strict_all[slot] && checking;
      count_tx[slot] += int'(tx_rd_en) + int'(due_found && due.prime && !tx_rd_en);
      count_rx[slot] += int'(rx_wr_en);
      prev_lnk_hp = lnk_hp;

    end
  end

  // Follow the ratio change that the sequencer has been asked for
  logic change_open = 1'b0;
  always @(posedge lnk_clk) begin
    if (!lnk_int_rst_n) begin
      change_open <= 1'b0;
    end else if (switch_req) begin
      change_open <= 1'b1;
    end else if (switch_done) begin
      change_open <= 1'b0;
    end
  end

  // Link side: load strobe, requested and active ratio, latency figures
  always @(negedge lnk_clk) begin : link_status
    int unsigned slot;
    if (checking && lnk_rst_n && lnk_int_rst_n && !change_open && !switch_req &&
        (int'(ratio_p) != cur_p || int'(ratio_q) != cur_q)) begin
      fail($sformatf(
           "requested ratio %0d/%0d outside a change while the clock runs %0d/%0d",
           ratio_p, ratio_q, cur_p, cur_q
           ));
    end
    slot = lnk_hp % HISTORY;
    if (lnk_ready && ratio_load && lnk_k != hp_q[slot] - 1) begin
      fail($sformatf("ratio load in link cycle %0d of %0d", lnk_k, hp_q[slot]));
    end
    if (lnk_rst_n && !hp_slip[slot] &&
        (int'(act_p) != hp_p[slot] || int'(act_q) != hp_q[slot])) begin
      fail($sformatf(
           "active ratio %0d/%0d while the clock runs %0d/%0d", act_p, act_q, hp_p[slot], hp_q[slot]
           ));
    end
    if (lnk_rst_n && (tx_lat != ((act_p == 1) ? 2'd1 : 2'd2) || rx_lat != tx_lat)) begin
      fail($sformatf("latency figures %0d and %0d at %0d/%0d", tx_lat, rx_lat, act_p, act_q));
    end
  end

  // Fabric side: pairing, start and stream checks
  always @(posedge fab_clk) begin : fabric_side
    longint unsigned now;
    transfer_t due;
    bit due_found;
    int unsigned slot;

    // Outputs are defined from the first reset edge of both domains on
    if (!fab_ready || !lnk_ready) begin
      fab_ready = fab_ready || !fab_rst_n;
    end else begin
      now  = $time;
      slot = fab_hp % HISTORY;

      // A run from a stop begins with a priming lap of XING_SLOTS fabric edges
      if (fab_run) begin
        if (!fab_ran) begin
          fab_prime_left = XING_SLOTS;
        end
        fab_priming = (fab_prime_left != 0);
        if (fab_prime_left != 0) begin
          fab_prime_left--;
        end
      end else begin
        fab_priming = 1'b0;
      end

      // No transfer slot once the link logic is in reset
      if (fab_run && !lnk_int_rst_n) begin
        fail($sformatf("fabric transfer slot %0d while the link logic is in reset", fab_idx));
      end

      // Messages lost in a fault may leave a gap before the first one of the restarted run
      if (fab_start && rx_resync) begin
        rx_gap_ok = 1'b1;
        rx_resync = 1'b0;
      end

      // Pair each fabric read with the receive write it belongs to
      while (rx_queue.size() > 0 && rx_queue[0].time_ps + 2 * tick <= now) begin
        if (checking && !rx_paused) begin
          fail(
              $sformatf(
              "receive slot %0d written at %0t was never read", rx_queue[0].idx, rx_queue[0].time_ps
              ));
        end
        void'(rx_queue.pop_front());
      end
      due_found = 1'b0;
      if (rx_queue.size() > 0 && rx_queue[0].time_ps + tick <= now) begin
        due = rx_queue.pop_front();
        due_found = 1'b1;
      end
      if (checking && !rx_paused) begin
        if (due_found && fab_priming) begin
          if (fab_rd_en || rx_rd_ok) begin
            fail($sformatf("fabric read of slot %0d in the priming lap", fab_idx));
          end
        end else if (due_found) begin
          if (!fab_run || !fab_rd_en) begin
            fail($sformatf("no fabric read for the receive write of slot %0d", due.idx));
          end else if (fab_idx != due.idx) begin
            fail($sformatf(
                 "fabric read of slot %0d paired with a write of slot %0d", fab_idx, due.idx));
          end else if (!rx_rd_ok) begin
            fail($sformatf("fabric read of slot %0d not ok", fab_idx));
          end else if (rx_rd_data != due.data) begin
            fail($sformatf("receive slot %0d data differs", fab_idx));
          end else begin
            rx_pairs++;
          end
        end else if (fab_run) begin
          fail($sformatf("fabric read of slot %0d with no receive write due", fab_idx));
        end
      end
      if (checking && fab_run && (fab_rd_en == fab_priming)) begin
        fail($sformatf(
             "fabric read enable %0d at slot %0d, priming lap %0d", fab_rd_en, fab_idx, fab_priming
             ));
      end

      // Never take a stale slot
      if (fab_rd_en && rx_rd_ok) begin
        if (!lnk_written[fab_idx] || rx_rd_data != last_lnk_data[fab_idx] ||
            now - last_lnk_time[fab_idx] >= 4 * tick) begin
          fail($sformatf("stale receive slot %0d taken", fab_idx));
        end
        if (rx_rd_data.valid) begin
          check_seq(rx_expect, rx_gap_ok, rx_rd_data.seq, "receive");
          rx_msgs++;
        end
      end

      // A run starts at the boundary fabric edge, at index zero from a stop,
      // and counts on by one through a ratio switch
      if (fab_start && (!fab_run || fab_j != 0)) begin
        fail($sformatf("fabric start at fabric edge %0d", fab_j));
      end
      if (fab_run && !fab_ran && (!fab_start || fab_idx != '0)) begin
        fail($sformatf("fabric run from a stop starts at slot index %0d", fab_idx));
      end
      if (fab_run && fab_ran && fab_idx != fab_last_idx + 1'b1) begin
        fail($sformatf("fabric slot index %0d follows %0d", fab_idx, fab_last_idx));
      end
      if (fab_run) begin
        fab_last_idx = fab_idx;
      end

      // Note the fabric edge that samples a fabric reset
      if (fab_reset_watch && !fab_reset_seen && !fab_rst_n) begin
        fab_reset_time = now;
        fab_reset_seen = 1'b1;
      end

      // Fabric half stops soon after a sync error and stays stopped until the restart
      if (fab_start) begin
        sync_stop_watch   = 1'b0;
        last_fab_start_hp = fab_hp;
      end
      if (sync_stop_watch && fab_run) begin
        fab_run_after_sync_err++;
        if (fab_run_after_sync_err > 3) begin
          fail("fabric half still running 4 fabric edges after a sync error");
        end
      end

      // Fabric half stops soon after a link reset
      if (link_reset_watch && fab_run && now > link_reset_time) begin
        fab_run_after_link_reset++;
        if (fab_run_after_link_reset > 3) begin
          fail("fabric half still running 4 fabric edges after a link reset");
        end
      end

      // Every fabric edge of the hyperperiod ran
      if (fab_j == 0) begin
        fab_all[slot] = fab_run;
      end else begin
        fab_all[slot] = fab_all[slot] && fab_run;
      end

      // Transmit writer, which stops offering once it reads the hold
      if (fab_run) begin
        tx_queue.push_back('{idx: fab_idx, time_ps: now, prime: fab_priming, data: tx_wr_data});
        last_fab_data[fab_idx] = tx_wr_data;
        last_fab_time[fab_idx] = now;
        fab_written[fab_idx]   = 1'b1;
      end
      if (model_clear) begin
        fab_seq <= '0;
      end else if (fab_run && tx_wr_data.valid) begin
        fab_seq <= fab_seq + 1'b1;
      end
      if (!fab_rst_n) begin
        fab_hold_r <= 1'b0;
        tx_valid_r <= 1'b0;
      end else begin
        if (fab_rd_en && rx_rd_ok) begin
          fab_hold_r <= rx_rd_data.hold;
        end

        // Offer a message only after a good receive slot, as the port credit does
        tx_valid_r <= ($urandom_range(3) != 0) && fab_rd_en && rx_rd_ok && !rx_rd_data.hold;
      end

    end
    fab_ran = fab_run;
  end

  // Sequencer rules as concurrent assertions: the load strobe in the last
  // link cycle, the active ratio, the stop and relock after a sync error,
  // and the link reset bound
  logic sync_quiet = 1'b0;
  logic fab_quiet = 1'b0;
  logic [2:0] fab_quiet_runs = '0;
  logic relock_wait = 1'b0;
  logic [RATIO_BITS:0] relock_edges = '0;
  logic reset_wait = 1'b0;
  logic [5:0] reset_edges = '0;

  always @(posedge lnk_clk) begin
    if (!lnk_int_rst_n || lnk_start) begin
      sync_quiet <= 1'b0;
    end else if (sync_err) begin
      sync_quiet <= 1'b1;
    end
    if (!lnk_int_rst_n || locked) begin
      relock_wait  <= 1'b0;
      relock_edges <= '0;
    end else if (sync_err || relock_wait) begin
      relock_wait  <= 1'b1;
      relock_edges <= relock_edges + 1'b1;
    end
    if (!lnk_int_rst_n) begin
      reset_wait <= 1'b0;
    end else if (!lnk_rst_n && !reset_wait) begin
      reset_wait  <= 1'b1;
      reset_edges <= 6'd1;
    end else if (reset_wait) begin
      reset_edges <= reset_edges + 1'b1;
    end
  end

  always @(posedge fab_clk) begin
    if (fab_start || !fab_rst_n) begin
      fab_quiet <= 1'b0;
    end else if (sync_quiet) begin
      fab_quiet <= 1'b1;
    end
    if (!fab_quiet) begin
      fab_quiet_runs <= '0;
    end else if (fab_run && fab_quiet_runs != 3'd7) begin
      fab_quiet_runs <= fab_quiet_runs + 1'b1;
    end
  end

  a_load_last_cycle :
  assert property (@(negedge lnk_clk) disable iff (!lnk_ready)
      ratio_load |-> (lnk_k == hp_q[lnk_hp % HISTORY] - 1));

  // RATIO_ACTIVE shows the ratio that the clocks run, also after a missed strobe
  a_act_ratio :
  assert property (@(negedge lnk_clk) disable iff (!lnk_ready)
      (lnk_rst_n && !hp_slip[lnk_hp % HISTORY]) |->
      (int'(act_p) == hp_p[lnk_hp % HISTORY] && int'(act_q) == hp_q[lnk_hp % HISTORY]));

  a_sync_stop_link :
  assert property (@(posedge lnk_clk) disable iff (!lnk_ready)
      ((sync_quiet || sync_err) && !lnk_start) |-> !tx_rd_en && !rx_wr_en);

  a_sync_stop_fab :
  assert property (@(posedge fab_clk) disable iff (!lnk_ready)
      (fab_quiet && fab_run && !fab_start) |-> (fab_quiet_runs < 3'd3));

  a_relock :
  assert property (@(posedge lnk_clk) disable iff (!lnk_ready)
      relock_wait |-> (relock_edges <= (RATIO_BITS + 1)'(cur_q)));

  a_reset_bound :
  assert property (@(posedge lnk_clk) disable iff (!lnk_ready)
      reset_wait |-> (!lnk_int_rst_n || reset_edges < 6'(reset_delay_bound(cur_p, cur_q))));

  a_no_run_in_reset :
  assert property (@(posedge fab_clk) disable iff (!lnk_ready) fab_run |-> lnk_int_rst_n);

  // Launch-to-capture time of every good crossing read, watched in the margin mode. A
  // write is logged after its edge, so a read at the same instant sees the slot before it.
  // The link period of the running hyperperiod is logged with each write, and the shorter
  // of the two periods is the limit, because a restart can change the period in between.
  bit margin_watch = 1'b0;
  int unsigned margin_reads = 0;
  int unsigned margin_short = 0;
  longint unsigned rx_write_time[XING_SLOTS];
  longint unsigned rx_write_period[XING_SLOTS];
  longint unsigned tx_write_time[XING_SLOTS];
  longint unsigned tx_write_period[XING_SLOTS];

  function automatic void check_margin(input string name, input int unsigned idx,
                                       input longint unsigned written,
                                       input longint unsigned write_period);
    longint unsigned age;
    longint unsigned limit;
    age   = longint'($time) - written;
    limit = (write_period < clk_tick) ? write_period : clk_tick;
    margin_reads++;
    if (age < limit) begin
      margin_short++;
      fail($sformatf("%s slot %0d read %0d ps after its write, below the link period %0d", name,
                     idx, age, limit));
    end
  endfunction

  always @(posedge lnk_clk) begin
    if (rx_wr_en) begin
      rx_write_time[rx_wr_idx[1:0]]   <= $time;
      rx_write_period[rx_wr_idx[1:0]] <= clk_tick;
    end
    if (margin_watch && tx_rd_en && tx_rd_ok) begin
      check_margin("transmit", int'(tx_rd_idx), tx_write_time[tx_rd_idx[1:0]],
                   tx_write_period[tx_rd_idx[1:0]]);
    end
  end

  always @(posedge fab_clk) begin
    if (fab_run) begin
      tx_write_time[fab_idx[1:0]]   <= $time;
      tx_write_period[fab_idx[1:0]] <= clk_tick;
    end
    if (margin_watch && fab_rd_en && rx_rd_ok) begin
      check_margin("receive", int'(fab_idx), rx_write_time[fab_idx[1:0]],
                   rx_write_period[fab_idx[1:0]]);
    end
  end

  // Wait for hyperperiods
  task automatic wait_hp(input int unsigned count);
    int unsigned target;
    target = hp_no + count;
    while (hp_no < target) begin
      @(posedge lnk_clk);
    end
  endtask

  // Wait for a signal with a time-out in link cycles
  task automatic wait_link_for(ref logic signal, input int unsigned limit, input string what,
                               output int unsigned cycles);
    cycles = 0;
    while (!signal && cycles < limit) begin
      @(posedge lnk_clk);
      cycles++;
    end
    if (!signal) begin
      fail($sformatf("time-out after %0d link cycles waiting for %s", limit, what));
    end
  endtask

  // Reset both domains, set the clock ratio and clear the traffic models
  task automatic restart_all(input int unsigned p, input int unsigned q,
                             input longint unsigned new_tick);
    int unsigned cycles;
    checking = 1'b0;
    @(posedge lnk_clk);
    lnk_rst_n <= 1'b0;
    hold <= 1'b0;
    switch_req <= 1'b0;
    pend_valid <= 1'b0;
    @(posedge fab_clk);
    fab_rst_n <= 1'b0;
    wait_hp(2);
    cur_p = p;
    cur_q = q;
    tick  = new_tick;
    wait_hp(2);

    // Clear the models while nothing runs
    model_clear = 1'b1;
    @(posedge lnk_clk);
    @(posedge fab_clk);
    @(posedge lnk_clk);
    model_clear = 1'b0;
    tx_queue.delete();
    rx_queue.delete();
    tx_expect = '0;
    rx_expect = '0;
    quiet_after_error = 1'b0;
    fab_reset_watch = 1'b0;
    fab_reset_seen = 1'b0;
    link_reset_watch = 1'b0;
    tx_resync = 1'b0;
    rx_resync = 1'b0;
    tx_gap_ok = 1'b0;
    rx_gap_ok = 1'b0;
    checking = 1'b1;

    // Release the resets at arbitrary phases of the hyperperiod
    repeat ($urandom_range(q + 1)) @(posedge lnk_clk);
    lnk_rst_n <= 1'b1;
    repeat ($urandom_range(p + 2)) @(posedge fab_clk);
    fab_rst_n <= 1'b1;
    wait_link_for(xing_run, 8 * Q_MAX, "the first run", cycles);
  endtask

  // Leave strict checking until the crossings have run clean again
  task automatic settle_after_fault(input string what);
    int unsigned cycles;
    cycles = 0;
    while (xing_run && cycles < 8 * Q_MAX) begin
      @(posedge lnk_clk);
      cycles++;
    end
    if (xing_run) begin
      fail($sformatf("%s: crossings never stopped", what));
    end
    wait_link_for(locked, 8 * Q_MAX, {what, ": relock"}, cycles);
    wait_link_for(xing_run, 8 * Q_MAX, {what, ": restart"}, cycles);
    wait_hp(3);
    repeat (2 * Q_MAX) @(posedge lnk_clk);
    checking  = 1'b1;
    rx_paused = 1'b0;
  endtask

  // Greatest common divisor
  function automatic int unsigned gcd(input int unsigned a, input int unsigned b);
    int unsigned x;
    int unsigned y;
    int unsigned r;
    x = a;
    y = b;
    while (y != 0) begin
      r = x % y;
      x = y;
      y = r;
    end
    return x;
  endfunction

  // Run at every valid ratio from reset
  task automatic test_sweep();
    int unsigned ratios;
    int unsigned first_hp;
    ratios   = 0;
    first_hp = hp_checked;
    $display("sweep: every ratio p/q with q <= %0d, 4p >= q, in lowest terms", Q_MAX);
    for (int unsigned q = 1; q <= Q_MAX; q++) begin
      int unsigned at_q;
      at_q = 0;
      for (int unsigned p = (q + 3) / 4; p <= q; p++) begin
        int unsigned hp_before;
        longint unsigned tx_before;
        longint unsigned rx_before;
        if (gcd(p, q) != 1) begin
          continue;
        end
        hp_before = hp_checked;
        tx_before = tx_msgs;
        rx_before = rx_msgs;
        restart_all(p, q, 2 * p);
        wait_hp((q < 4) ? 40 : 12);
        if (hp_checked - hp_before < 6 || tx_msgs == tx_before || rx_msgs == rx_before) begin
          fail($sformatf(
               "ratio %0d/%0d ran too little: %0d hyperperiods, %0d and %0d messages",
               p,
               q,
               hp_checked - hp_before,
               tx_msgs - tx_before,
               rx_msgs - rx_before
               ));
        end
        ratios++;
        at_q++;
      end
      $display("sweep: q = %0d done, %0d ratios, errors so far %0d", q, at_q, errors);
    end
    $display("sweep: %0d ratios, %0d hyperperiods counted", ratios, hp_checked - first_hp);
  endtask

  // Lock on a sync pulse that arrives in the middle of a hyperperiod
  task automatic test_mid_sync();
    int unsigned cycles;
    int unsigned release_k;
    $display("mid sync: link reset released at link edge 17 of 31 at 8/31");
    restart_all(8, 31, 16);
    checking  = 1'b0;
    tx_resync = 1'b1;
    rx_resync = 1'b1;
    @(posedge lnk_clk);
    lnk_rst_n <= 1'b0;
    wait_hp(2);
    checking = 1'b1;
    while (lnk_k != 17) begin
      @(posedge lnk_clk);
    end
    lnk_rst_n <= 1'b1;
    release_k = lnk_k;
    // The lock flop is set at edge 1 and seen here one edge later
    wait_link_for(locked, 2 * Q_MAX, "lock", cycles);
    if (lnk_k != 2) begin
      fail($sformatf("locked at link edge %0d instead of 1", lnk_k - 1));
    end
    wait_link_for(lnk_start, 4 * Q_MAX, "the first receive write", cycles);
    $display("mid sync: released at edge %0d, locked at edge 1, first write at edge %0d",
             release_k, lnk_k);
    wait_hp(6);
  endtask

  // Sync pulse in the wrong link cycle, with no phase change
  task automatic test_sync_spurious();
    int unsigned errs_before;
    $display("sync error: extra sync pulse in link cycle 4 at 7/8");
    restart_all(7, 8, 14);
    wait_hp(4);
    errs_before = sync_errs_seen;
    checking = 1'b0;
    tx_resync = 1'b1;
    rx_resync = 1'b1;
    spurious_hp = hp_no + 2;
    spurious_k = 4;
    wait_hp(3);
    if (sync_errs_seen != errs_before + 1) begin
      fail($sformatf("%0d sync errors reported for one bad pulse", sync_errs_seen - errs_before));
    end
    settle_after_fault("sync error");
    wait_hp(6);
    $display("sync error: relocked and running, %0d messages lost so far", lost_msgs);
  endtask

  // One sync pulse missing, with no phase change
  task automatic test_sync_missing();
    int unsigned errs_before;
    $display("sync error: one sync pulse missing at 5/7");
    restart_all(5, 7, 10);
    wait_hp(4);
    errs_before = sync_errs_seen;
    checking = 1'b0;
    tx_resync = 1'b1;
    rx_resync = 1'b1;
    missing_hp = hp_no + 2;
    wait_hp(4);
    if (sync_errs_seen != errs_before + 1) begin
      fail($sformatf("%0d sync errors reported for one missing pulse", sync_errs_seen - errs_before
           ));
    end
    settle_after_fault("missing sync");
    wait_hp(6);
    $display("sync error: relocked after the missing pulse, %0d messages lost so far", lost_msgs);
  endtask

  // PLL phase slip: the sync pulse and every fabric edge arrive 1T late
  task automatic test_sync_slip();
    int unsigned errs_before;
    $display("sync error: phase slip of one link period at 3/4");
    restart_all(3, 4, 6);
    wait_hp(4);
    errs_before = sync_errs_seen;
    checking = 1'b0;
    tx_resync = 1'b1;
    rx_resync = 1'b1;
    slip_hp = hp_no + 2;
    wait_hp(4);
    if (sync_errs_seen != errs_before + 1) begin
      fail($sformatf("%0d sync errors reported for one slip", sync_errs_seen - errs_before));
    end
    settle_after_fault("slip");
    wait_hp(8);
    $display("sync error: relocked after the slip, %0d messages lost so far", lost_msgs);
  endtask

  // Ratio changes under traffic through hold, drain and switch
  task automatic test_switch();
    int unsigned plan_p[8] = '{7, 1, 31, 8, 3, 5, 1, 7};
    int unsigned plan_q[8] = '{8, 4, 32, 31, 4, 7, 1, 8};
    int unsigned cycles;
    int unsigned stall;
    longint unsigned lost_before;
    $display("ratio change: 1/1 then 7/8, 1/4, 31/32, 8/31, 3/4, 5/7, 1/1, 7/8 under traffic");
    restart_all(1, 1, 2 * 7 * 31 * 8 * 3 * 5);
    wait_hp(40);
    lost_before = lost_msgs;
    for (int i = 0; i < 8; i++) begin
      @(posedge lnk_clk);
      pend_valid <= 1'b1;
      pend_p <= RATIO_BITS'(plan_p[i]);
      pend_q <= RATIO_BITS'(plan_q[i]);
      hold <= 1'b1;
      stall = 0;
      @(posedge lnk_clk);
      wait_link_for(drained, 4 * Q_MAX, "drained", cycles);
      stall += cycles + 1;
      switch_req <= 1'b1;
      @(posedge lnk_clk);
      wait_link_for(switch_done, 4 * Q_MAX, "switch done", cycles);
      stall += cycles + 1;
      switch_req <= 1'b0;
      pend_valid <= 1'b0;
      hold <= 1'b0;
      if (stall > stall_max) begin
        stall_max = stall;
      end
      if (stall > STALL_LIMIT) begin
        fail($sformatf("hold to switch done took %0d link cycles", stall));
      end
      wait_hp(3);
      if (cur_p != plan_p[i] || cur_q != plan_q[i]) begin
        fail($sformatf(
             "clock runs %0d/%0d after a change to %0d/%0d", cur_p, cur_q, plan_p[i], plan_q[i]));
      end
      wait_hp((cur_q < 4) ? 40 : 8);
      $display("ratio change: now %0d/%0d, hold to switch done %0d link cycles", cur_p, cur_q,
               stall);
    end
    if (lost_msgs != lost_before) begin
      fail($sformatf("%0d messages lost across ratio changes", lost_msgs - lost_before));
    end
  endtask

  // Ratio change while the fabric domain is held in reset
  task automatic test_switch_in_fabric_reset();
    int unsigned cycles;
    $display("ratio change: 7/8 to 3/4 while the fabric domain is in reset");
    restart_all(7, 8, 2 * 7 * 3);
    wait_hp(4);
    checking  = 1'b0;
    tx_resync = 1'b1;
    rx_resync = 1'b1;
    @(posedge fab_clk);
    fab_rst_n <= 1'b0;
    wait_hp(2);
    @(posedge lnk_clk);
    pend_valid <= 1'b1;
    pend_p <= RATIO_BITS'(3);
    pend_q <= RATIO_BITS'(4);
    hold <= 1'b1;
    @(posedge lnk_clk);
    wait_link_for(drained, 4 * Q_MAX, "drained", cycles);
    switch_req <= 1'b1;
    @(posedge lnk_clk);
    wait_link_for(switch_done, 4 * Q_MAX, "switch done", cycles);
    switch_req <= 1'b0;
    pend_valid <= 1'b0;
    hold <= 1'b0;
    wait_hp(2);
    if (xing_run) begin
      fail("crossings ran while the fabric domain was in reset");
    end
    @(posedge fab_clk);
    fab_rst_n <= 1'b1;
    settle_after_fault("ratio change in fabric reset");
    if (cur_p != 3 || cur_q != 4) begin
      fail($sformatf("clock runs %0d/%0d after a change to 3/4", cur_p, cur_q));
    end
    wait_hp(8);
    $display("ratio change: running at %0d/%0d after the fabric reset", cur_p, cur_q);
  endtask

  // Ratio change pending while the sequencer relocks on a pulse one link
  // cycle late. The late lock is revealed by the next true pulse, and the
  // change must still happen, at a true boundary.
  task automatic test_switch_late_sync();
    int unsigned cycles;
    int unsigned errs_before;
    int unsigned fault_hp;
    $display("ratio change: 3/4 to 2/3 while the sequencer locks on a pulse one cycle late");
    restart_all(3, 4, 12);
    wait_hp(4);
    @(posedge lnk_clk);
    pend_valid <= 1'b1;
    pend_p <= RATIO_BITS'(2);
    pend_q <= RATIO_BITS'(3);
    hold <= 1'b1;
    @(posedge lnk_clk);
    wait_link_for(drained, 4 * Q_MAX, "drained", cycles);

    // Drop the pulse of one hyperperiod and raise it one cycle late
    errs_before = sync_errs_seen;
    checking = 1'b0;
    tx_resync = 1'b1;
    rx_resync = 1'b1;
    fault_hp = hp_no + 2;
    missing_hp = fault_hp;
    spurious_hp = fault_hp;
    spurious_k = 1;

    // Request the switch so that the sequencer plans it just after the late lock
    while (!(lnk_hp == fault_hp - 1 && lnk_k == 1)) begin
      @(posedge lnk_clk);
    end
    switch_req <= 1'b1;
    wait_link_for(switch_done, 8 * Q_MAX, "switch done", cycles);
    switch_req <= 1'b0;
    pend_valid <= 1'b0;
    hold <= 1'b0;
    if (sync_errs_seen != errs_before + 2) begin
      fail($sformatf(
           "%0d sync errors reported for a missing and a late pulse", sync_errs_seen - errs_before
           ));
    end
    settle_after_fault("late sync with a change pending");
    if (cur_p != 2 || cur_q != 3) begin
      fail($sformatf("clock runs %0d/%0d after a change to 2/3", cur_p, cur_q));
    end
    wait_hp(8);
    $display("ratio change: running at %0d/%0d after the late lock", cur_p, cur_q);
  endtask


  // Ratio change whose strobe cycle carries a sync pulse one cycle early. The strobe must
  // be held back, the sequencer relocks, and the change is made only after the relock, so
  // the clocks run the new ratio when the switch is reported done.
  task automatic test_switch_sync_at_strobe();
    int unsigned cycles;
    int unsigned errs_before;
    int unsigned dones;
    $display("ratio change: 3/4 to 7/8 with a sync pulse in the strobe cycle");
    restart_all(3, 4, 2 * 7 * 3);
    wait_hp(4);
    @(posedge lnk_clk);
    pend_valid <= 1'b1;
    pend_p <= RATIO_BITS'(7);
    pend_q <= RATIO_BITS'(8);
    hold <= 1'b1;
    @(posedge lnk_clk);
    wait_link_for(drained, 4 * Q_MAX, "drained", cycles);

    // Raise a pulse in the cycle that the sequencer plans for its strobe
    errs_before = sync_errs_seen;
    checking = 1'b0;
    tx_resync = 1'b1;
    rx_resync = 1'b1;
    strobe_pulses = 0;
    pulse_at_strobe = 1'b1;
    switch_req <= 1'b1;
    wait_link_for(switch_done, 8 * Q_MAX, "switch done", cycles);
    dones = 1;
    if (strobe_pulses != 1) begin
      fail("no sync pulse was raised in a strobe cycle");
    end
    if (cur_p != 7 || cur_q != 8) begin
      fail($sformatf("switch reported done while the clock runs %0d/%0d", cur_p, cur_q));
    end
    switch_req <= 1'b0;
    pend_valid <= 1'b0;
    hold <= 1'b0;

    // Expect no second done pulse, and the pulse counted as a sync error
    repeat (4 * Q_MAX) begin
      @(posedge lnk_clk);
      if (switch_done) begin
        dones++;
      end
    end
    if (dones != 1) begin
      fail($sformatf("%0d switch done pulses for one change", dones));
    end
    if (sync_errs_seen == errs_before) begin
      fail("the pulse in the strobe cycle was not counted as a sync error");
    end

    // Check strictly again once the crossings run at the new ratio
    wait_link_for(xing_run, 8 * Q_MAX, "restart after the change", cycles);
    wait_hp(3);
    repeat (2 * Q_MAX) @(posedge lnk_clk);
    checking  = 1'b1;
    rx_paused = 1'b0;
    if (cur_p != 7 || cur_q != 8 || act_p != 7 || act_q != 8) begin
      fail($sformatf("clock runs %0d/%0d and RATIO_ACTIVE shows %0d/%0d after a change to 7/8",
                     cur_p, cur_q, act_p, act_q));
    end
    wait_hp(8);
    $display("ratio change: running at %0d/%0d after the pulse in the strobe cycle", cur_p, cur_q);
  endtask

  // Ratio change whose strobe the clock generator misses. The sequencer must see the old
  // ratio on i_run_p and i_run_q after the strobe, take it as a sync error, and make the
  // change after the relock, so the clocks run the new ratio when the switch is reported done.
  task automatic test_switch_strobe_missed();
    int unsigned cycles;
    int unsigned errs_before;
    int unsigned dones;
    $display("ratio change: 3/4 to 2/3 with the first strobe missed by the clock generator");
    restart_all(3, 4, 12);
    wait_hp(4);
    @(posedge lnk_clk);
    pend_valid <= 1'b1;
    pend_p <= RATIO_BITS'(2);
    pend_q <= RATIO_BITS'(3);
    hold <= 1'b1;
    @(posedge lnk_clk);
    wait_link_for(drained, 4 * Q_MAX, "drained", cycles);
    errs_before = sync_errs_seen;
    checking = 1'b0;
    tx_resync = 1'b1;
    rx_resync = 1'b1;
    strobes_ignored = 0;
    ignore_strobe = 1'b1;
    switch_req <= 1'b1;
    wait_link_for(switch_done, 8 * Q_MAX, "switch done", cycles);
    dones = 1;
    if (strobes_ignored != 1) begin
      fail("the clock generator missed no strobe");
    end
    if (cur_p != 2 || cur_q != 3) begin
      fail($sformatf("switch reported done while the clock runs %0d/%0d", cur_p, cur_q));
    end
    switch_req <= 1'b0;
    pend_valid <= 1'b0;
    hold <= 1'b0;
    repeat (4 * Q_MAX) begin
      @(posedge lnk_clk);
      if (switch_done) begin
        dones++;
      end
    end
    if (dones != 1) begin
      fail($sformatf("%0d switch done pulses for one change", dones));
    end
    if (sync_errs_seen == errs_before) begin
      fail("the missed strobe was not reported as a sync error");
    end
    wait_link_for(xing_run, 8 * Q_MAX, "restart after the change", cycles);
    wait_hp(3);
    repeat (2 * Q_MAX) @(posedge lnk_clk);
    checking  = 1'b1;
    rx_paused = 1'b0;
    if (cur_p != 2 || cur_q != 3 || act_p != 2 || act_q != 3) begin
      fail($sformatf("clock runs %0d/%0d and RATIO_ACTIVE shows %0d/%0d after a change to 2/3",
                     cur_p, cur_q, act_p, act_q));
    end
    wait_hp(8);
    $display("ratio change: running at %0d/%0d after the missed strobe", cur_p, cur_q);
  endtask

  // Ratio change from above 1/2 to between 1/3 and 1/2 whose first strobe the clock
  // generator misses, with every good crossing read timed from its write. The change
  // plans a receive write for the third cycle of the new hyperperiod, which under the
  // old ratio pairs with the first fabric edge after the boundary.
  task automatic test_strobe_missed_margin(input int unsigned old_p, input int unsigned old_q,
                                           input int unsigned new_p, input int unsigned new_q,
                                           input longint unsigned new_tick);
    int unsigned cycles;
    int unsigned short_before;
    int unsigned reads_before;
    $display("strobe margin: %0d/%0d to %0d/%0d with the first strobe missed", old_p, old_q,
             new_p, new_q);
    restart_all(old_p, old_q, new_tick);
    wait_hp(4);
    short_before = margin_short;
    reads_before = margin_reads;
    margin_watch = 1'b1;
    @(posedge lnk_clk);
    pend_valid <= 1'b1;
    pend_p <= RATIO_BITS'(new_p);
    pend_q <= RATIO_BITS'(new_q);
    hold <= 1'b1;
    @(posedge lnk_clk);
    wait_link_for(drained, 4 * Q_MAX, "drained", cycles);
    checking = 1'b0;
    tx_resync = 1'b1;
    rx_resync = 1'b1;
    strobes_ignored = 0;
    ignore_strobe = 1'b1;
    switch_req <= 1'b1;
    wait_link_for(switch_done, 8 * Q_MAX, "switch done", cycles);
    if (strobes_ignored != 1) begin
      fail("the clock generator missed no strobe");
    end
    switch_req <= 1'b0;
    pend_valid <= 1'b0;
    hold <= 1'b0;
    wait_link_for(xing_run, 8 * Q_MAX, "restart after the change", cycles);
    wait_hp(4);
    margin_watch = 1'b0;
    if (cur_p != new_p || cur_q != new_q) begin
      fail($sformatf("clock runs %0d/%0d after a change to %0d/%0d", cur_p, cur_q, new_p, new_q));
    end
    $display("strobe margin: %0d good reads timed, %0d below one link period",
             margin_reads - reads_before, margin_short - short_before);
    checking  = 1'b1;
    rx_paused = 1'b0;
  endtask

  // Link reset request of one cycle at each offset after a switch request
  // at 1/1. Some offsets fall between the planned switch and its strobe,
  // where the sequencer must abort the switch and keep the running ratio.
  int unsigned load_cuts = 0;

  always @(posedge lnk_clk) begin
    if (lnk_int_rst_n && u_rseq.load_cut) begin
      load_cuts++;
    end
  end

  task automatic test_switch_link_reset();
    int unsigned cycles;
    int unsigned cuts_before;
    int unsigned kept;
    $display("ratio change: 1/1 to 1/2 met by a link reset request at offsets 0 to 5");
    cuts_before = load_cuts;
    kept = 0;
    for (int unsigned offset = 0; offset <= 5; offset++) begin
      restart_all(1, 1, 2);
      wait_hp(40);
      @(posedge lnk_clk);
      pend_valid <= 1'b1;
      pend_p <= RATIO_BITS'(1);
      pend_q <= RATIO_BITS'(2);
      hold <= 1'b1;
      @(posedge lnk_clk);
      wait_link_for(drained, 4 * Q_MAX, "drained", cycles);
      switch_req <= 1'b1;
      repeat (offset) @(posedge lnk_clk);

      // An aborted switch halts the link side at once, so the empty slots
      // that the fabric side still writes during the drain hold go unread
      checking = 1'b0;
      rx_paused = 1'b1;
      tx_resync = 1'b1;
      rx_resync = 1'b1;
      fab_run_after_link_reset = 0;
      link_reset_watch = 1'b1;
      link_reset_time = $time;
      lnk_rst_n <= 1'b0;
      @(posedge lnk_clk);
      lnk_rst_n <= 1'b1;
      cycles = 0;
      while (lnk_int_rst_n && cycles < 4 * Q_MAX) begin
        @(posedge lnk_clk);
        cycles++;
      end
      link_reset_watch = 1'b0;
      if (lnk_int_rst_n) begin
        fail("a link reset request during a ratio change never reset the link logic");
      end

      // The register file drops the pending change with the link reset
      switch_req <= 1'b0;
      pend_valid <= 1'b0;
      hold <= 1'b0;
      settle_after_fault("link reset during a ratio change");
      if (cur_q == 1) begin
        kept++;
      end
      $display("ratio change: reset %0d cycles after the request, running at %0d/%0d", offset,
               cur_p, cur_q);
      wait_hp(8);
    end
    if (load_cuts == cuts_before) begin
      fail("no link reset request fell between a planned switch and its strobe");
    end
    $display("ratio change: %0d switches aborted by a link reset, %0d of 6 kept 1/1",
             load_cuts - cuts_before, kept);
  endtask

  // Link-domain reset alone in mid-traffic
  task automatic test_link_reset(input int unsigned p, input int unsigned q);
    $display("link reset: five resets in mid-traffic at %0d/%0d", p, q);
    restart_all(p, q, 2 * p);
    for (int i = 0; i < 5; i++) begin
      wait_hp(3);
      repeat ($urandom_range(q)) @(posedge lnk_clk);

      // Every message the fabric side wrote must still reach the link side,
      // so only the receive direction is excused
      rx_paused = 1'b1;
      fab_run_after_link_reset = 0;
      link_reset_watch = 1'b1;
      link_reset_time = $time;
      rx_resync = 1'b1;
      lnk_rst_n <= 1'b0;
      repeat (1 + $urandom_range(20)) @(posedge lnk_clk);
      lnk_rst_n <= 1'b1;
      @(posedge lnk_clk);
      link_reset_watch = 1'b0;
      settle_after_fault("link reset");
      wait_hp(4);
    end
    $display("link reset: done, %0d messages lost so far", lost_msgs);
  endtask

  // Link reset request of one link cycle, at random phases of the hyperperiod
  task automatic test_short_link_reset(input int unsigned p, input int unsigned q,
                                       input int unsigned count);
    int unsigned cycles;
    int unsigned delays_before;
    longint unsigned tx_before;
    $display("short link reset: %0d requests of one link cycle at %0d/%0d", count, p, q);
    restart_all(p, q, 2 * p);
    delays_before = reset_delays;
    reset_delay_test_max = 0;
    for (int i = 0; i < count; i++) begin
      wait_hp(3);
      repeat ($urandom_range(q + 3)) @(posedge lnk_clk);
      tx_before = tx_msgs;
      rx_paused = 1'b1;
      rx_resync = 1'b1;
      fab_run_after_link_reset = 0;
      link_reset_watch = 1'b1;
      link_reset_time = $time;
      lnk_rst_n <= 1'b0;
      @(posedge lnk_clk);
      lnk_rst_n <= 1'b1;

      // The reset must take effect although the request has gone
      cycles = 0;
      while (lnk_int_rst_n && cycles < 2 * reset_delay_bound(
          p, q
      )) begin
        @(posedge lnk_clk);
        cycles++;
      end
      link_reset_watch = 1'b0;
      if (lnk_int_rst_n) begin
        fail("a link reset request of one cycle never reset the link logic");
      end
      @(posedge lnk_clk);
      if (locked || xing_run) begin
        fail("the sequencer kept its lock through the internal reset");
      end
      settle_after_fault("short link reset");
      if (tx_msgs == tx_before) begin
        fail("no transmit message crossed around a short link reset");
      end
    end
    if (reset_delays - delays_before < count) begin
      fail($sformatf(
           "%0d reset delays measured for %0d requests", reset_delays - delays_before, count));
    end
    $display("short link reset: done, longest request to reset %0d link edges (bound %0d)",
             reset_delay_test_max, reset_delay_bound(p, q));
  endtask

  // Fabric-domain reset alone in mid-traffic
  task automatic test_fabric_reset(input int unsigned p, input int unsigned q);
    $display("fabric reset: five resets in mid-traffic at %0d/%0d", p, q);
    restart_all(p, q, 2 * p);
    for (int i = 0; i < 5; i++) begin
      wait_hp(3);
      repeat ($urandom_range(p)) @(posedge fab_clk);
      checking = 1'b0;
      fab_rst_n <= 1'b0;
      fab_reset_watch = 1'b1;
      tx_resync = 1'b1;
      rx_resync = 1'b1;
      repeat (1 + $urandom_range(10)) @(posedge fab_clk);
      fab_rst_n <= 1'b1;
      settle_after_fault("fabric reset");
      wait_hp(4);
    end
    $display("fabric reset: done, %0d messages lost so far", lost_msgs);
  endtask

  // Fabric reset in the last cycle before a scheduled start, after a run cut short in its
  // first lap
  task automatic test_first_lap_probe();
    int unsigned cycles;
    $display("first-lap probe: fabric reset just before a start at 1/1");
    restart_all(1, 1, 2);
    wait_hp(40);

    // Cut a run short in its first lap
    checking  = 1'b0;
    tx_resync = 1'b1;
    rx_resync = 1'b1;
    @(posedge fab_clk);
    fab_rst_n <= 1'b0;
    @(posedge fab_clk);
    fab_rst_n <= 1'b1;
    wait_link_for(lnk_start, 8 * Q_MAX, "restart", cycles);
    @(posedge fab_start);
    @(posedge fab_clk);
    @(posedge fab_clk);
    fab_rst_n <= 1'b0;
    @(posedge fab_clk);
    fab_rst_n <= 1'b1;

    // Reset the fabric again as soon as the next start is planned
    @(posedge lnk_start);
    fab_rst_n = 1'b0;
    @(posedge fab_clk);
    @(posedge fab_clk);
    fab_rst_n <= 1'b1;
    settle_after_fault("first-lap probe");
    wait_hp(40);
  endtask

  // Link reset at the first fabric edge of a run, after a run cut short in its first lap
  task automatic test_link_first_lap_probe();
    int unsigned cycles;
    int unsigned errors_before;
    errors_before = errors;
    $display("first-lap probe: link reset at the first fabric edge of a run at 1/1");
    restart_all(1, 1, 2);
    wait_hp(40);

    // Cut a run short in its first lap
    checking  = 1'b0;
    tx_resync = 1'b1;
    rx_resync = 1'b1;
    @(posedge fab_clk);
    fab_rst_n <= 1'b0;
    @(posedge fab_clk);
    fab_rst_n <= 1'b1;
    wait_link_for(lnk_start, 8 * Q_MAX, "restart", cycles);
    @(posedge fab_start);
    @(posedge fab_clk);
    @(posedge fab_clk);
    fab_rst_n <= 1'b0;
    @(posedge fab_clk);
    fab_rst_n <= 1'b1;

    // Reset the link domain right after the boundary of the next run
    @(posedge fab_start);
    @(posedge lnk_clk);
    lnk_rst_n <= 1'b0;
    @(posedge lnk_clk);
    @(posedge lnk_clk);
    lnk_rst_n <= 1'b1;
    settle_after_fault("first-lap probe");
    wait_hp(40);
    $display("first-lap probe: link reset case, %0d errors", errors - errors_before);
  endtask

  // Sync error at the boundary of a run, after a run cut short in its first
  // lap, so the link side stops writing while the fabric side still reads
  task automatic test_sync_first_lap_probe(input int unsigned offset);
    int unsigned cycles;
    int unsigned errors_before;
    errors_before = errors;
    $display("first-lap probe: missing sync pulse %0d after a start at 1/1", offset);
    restart_all(1, 1, 2);
    wait_hp(40);

    // Cut a run short in its first lap
    checking  = 1'b0;
    tx_resync = 1'b1;
    rx_resync = 1'b1;
    @(posedge fab_clk);
    fab_rst_n <= 1'b0;
    @(posedge fab_clk);
    fab_rst_n <= 1'b1;
    wait_link_for(lnk_start, 8 * Q_MAX, "restart", cycles);
    @(posedge fab_start);
    fab_rst_n <= 1'b0;
    @(posedge fab_clk);
    fab_rst_n <= 1'b1;

    // Drop a sync pulse early in the next run
    @(posedge lnk_start);
    missing_hp = hp_no + offset;
    cycles = 0;
    while (!sync_err && cycles < 4 * Q_MAX) begin
      @(posedge lnk_clk);
      cycles++;
    end
    if (!sync_err) begin
      fail("the first-lap probe raised no sync error");
    end
    $display("first-lap probe: sync error reported %0d link edges after the start", cycles);
    settle_after_fault("first-lap probe");
    wait_hp(20);
    $display("first-lap probe: sync error case, %0d errors", errors - errors_before);
  endtask

  initial begin : main
    int unsigned seed;
    string mode;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_rseq_xing: seed %0d", seed);

    if ($test$plusargs("strobe_margin")) begin
      mode = " strobe margin";
      test_strobe_missed_margin(3, 4, 1, 2, 12);
      test_strobe_missed_margin(7, 8, 3, 8, 42);
      test_strobe_missed_margin(31, 32, 11, 32, 682);
      test_strobe_missed_margin(16, 31, 11, 31, 352);
    end else if ($test$plusargs("first_lap_probe")) begin
      mode = " first-lap probe";
      test_first_lap_probe();
      test_link_first_lap_probe();
      for (int unsigned offset = 1; offset <= 3; offset++) begin
        test_sync_first_lap_probe(offset);
      end
    end else begin
      mode = "";
      test_sweep();
      test_mid_sync();
      test_sync_spurious();
      test_sync_missing();
      test_sync_slip();
      test_switch();
      test_switch_in_fabric_reset();
      test_switch_late_sync();
      test_switch_sync_at_strobe();
      test_switch_strobe_missed();
      test_switch_link_reset();
      test_link_reset(7, 8);
      test_link_reset(1, 4);
      test_short_link_reset(1, 4, 12);
      test_short_link_reset(7, 8, 6);
      test_short_link_reset(1, 1, 6);
      test_fabric_reset(7, 8);
      test_fabric_reset(1, 4);
      test_fabric_reset(1, 1);
    end

    $display("results: %0d hyperperiods counted, %0d transmit and %0d receive pairs checked",
             hp_checked, tx_pairs, rx_pairs);
    $display("results: %0d transmit and %0d receive messages, %0d lost around faults", tx_msgs,
             rx_msgs, lost_msgs);
    $display("results: longest hold to switch done %0d link cycles (limit %0d)", stall_max,
             STALL_LIMIT);
    $display("results: %0d link reset requests, longest delay to the internal reset %0d link edges",
             reset_delays, reset_delay_max);
    if (errors != 0) begin
      $display("FAIL: tb_rseq_xing%s, %0d errors", mode, errors);
      $fatal(1);
    end
    $display("PASS: tb_rseq_xing%s", mode);
    $finish;
  end

endmodule
