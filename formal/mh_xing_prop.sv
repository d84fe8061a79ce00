// Crossing and sequencer properties on two ratioed clocks

module mh_xing_prop
  import mh_pkg::*;
#(
    parameter int unsigned P = 3,
    parameter int unsigned Q = 4,
    parameter bit STEADY = 1'b0,
    parameter int unsigned FAULTS = 3
) (
    input logic i_clk,
    input logic i_lnk_rst_n,
    input logic i_fab_rst_n,
    input logic i_sync_drop,
    input logic i_switch
);

  // One step is T/P, so link edges come every P steps and fabric edges every
  // Q steps, and both meet at step 0 of each hyperperiod of P * Q steps
  localparam int unsigned STEPS = P * Q;
  localparam int unsigned PHASE_BITS = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam int unsigned TIME_BITS = 10;
  localparam int unsigned SERIAL_BITS = 8;
  localparam int unsigned SLOT_BITS = $clog2(XING_SLOTS);

  logic [PHASE_BITS-1:0] phase_r = '0;
  logic [TIME_BITS-1:0] now_r = '0;
  logic first_r = 1'b1;
  logic lnk_edge;
  logic fab_edge;
  logic sync;

  always_ff @(posedge i_clk) begin
    phase_r <= (phase_r == PHASE_BITS'(STEPS - 1)) ? '0 : phase_r + 1'b1;
    now_r   <= now_r + 1'b1;
    first_r <= 1'b0;
  end

  assign lnk_edge = (32'(phase_r) % P == 0);
  assign fab_edge = (32'(phase_r) % Q == 0);

  // The sync pulse is sampled high by link edge 1 only, and always at 1/1.
  // The solver may drop pulses.
  logic sync_raw;

  assign sync_raw = (Q == 1) || (32'(phase_r) >= 1 && 32'(phase_r) <= P);
  assign sync = sync_raw && !i_sync_drop;

  // Gate the fast clock into the two clocks, as a clock-gating cell would
  logic lnk_en_l;
  logic fab_en_l;
  logic lnk_clk;
  logic fab_clk;

  always_latch begin
    if (!i_clk) begin
      lnk_en_l = lnk_edge;
    end
  end

  always_latch begin
    if (!i_clk) begin
      fab_en_l = fab_edge;
    end
  end

  assign lnk_clk = i_clk & lnk_en_l;
  assign fab_clk = i_clk & fab_en_l;

  // Start with both domains asking for reset
  always_comb begin
    if (first_r) begin
      assume (!i_lnk_rst_n && !i_fab_rst_n);
    end
  end

  // The steady mode has no reset request or sync fault after the first release
  logic lnk_released_r = 1'b0;
  logic fab_released_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (lnk_edge && i_lnk_rst_n) begin
      lnk_released_r <= 1'b1;
    end
    if (fab_edge && i_fab_rst_n) begin
      fab_released_r <= 1'b1;
    end
  end

  if (STEADY) begin : g_steady
    always_comb begin
      if (lnk_released_r) begin
        assume (i_lnk_rst_n);
      end
      if (fab_released_r) begin
        assume (i_fab_rst_n);
      end
      assume (!i_sync_drop);
    end
  end

  // Allow at most FAULTS events: reset requests of either domain after the
  // first release, dropped sync pulses, and ratio switches
  logic lnk_req_r = 1'b0;
  logic fab_req_r = 1'b0;
  logic switch_r = 1'b0;
  logic [2:0] faults_r = '0;
  logic fault;

  assign fault = (lnk_edge && lnk_released_r && !i_lnk_rst_n && !lnk_req_r) ||
      (fab_edge && fab_released_r && !i_fab_rst_n && !fab_req_r) ||
      (lnk_edge && i_sync_drop && sync_raw) || (lnk_edge && i_switch && !switch_r);

  always_ff @(posedge i_clk) begin
    if (lnk_edge) begin
      lnk_req_r <= !i_lnk_rst_n;
      switch_r  <= i_switch;
    end
    if (fab_edge) begin
      fab_req_r <= !i_fab_rst_n;
    end
    if (fault) begin
      faults_r <= faults_r + 1'b1;
    end
  end

  always_comb begin
    if (faults_r == 3'(FAULTS)) begin
      assume (!fault);
    end
  end

  // Units
  logic stop;
  logic stopped;
  logic lnk_rst_n;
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
  logic [SERIAL_BITS-1:0] tx_serial_r = '0;
  logic [SERIAL_BITS-1:0] rx_serial_r = '0;
  logic [SERIAL_BITS-1:0] tx_rd_data;
  logic [SERIAL_BITS-1:0] rx_rd_data;
  logic tx_rd_ok;
  logic rx_rd_ok;

  mh_rstc u_rstc (
      .i_clk    (lnk_clk),
      .i_rst_n  (i_lnk_rst_n),
      .o_stop   (stop),
      .i_stopped(stopped),
      .o_rst_n  (lnk_rst_n),
      .o_out_en ()
  );

  // Ratio switches go to the running ratio, so the clocks stay as they are
  mh_rseq u_rseq (
      .i_lnk_clk    (lnk_clk),
      .i_lnk_rst_n  (lnk_rst_n),
      .i_fab_clk    (fab_clk),
      .i_fab_rst_n  (i_fab_rst_n),
      .i_stop       (stop),
      .o_stopped    (stopped),
      .i_sync       (sync),
      .i_run_p      (RATIO_BITS'(P)),
      .i_run_q      (RATIO_BITS'(Q)),
      .i_pend_valid (1'b1),
      .i_pend_p     (RATIO_BITS'(P)),
      .i_pend_q     (RATIO_BITS'(Q)),
      .i_hold       (1'b0),
      .o_drained    (drained),
      .i_switch     (i_switch),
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

  // Each writer writes a serial number that counts its writes
  mh_xing #(
      .WIDTH(SERIAL_BITS)
  ) u_tx_xing (
      .i_wr_clk  (fab_clk),
      .i_wr_rst_n(i_fab_rst_n),
      .i_wr_en   (fab_run),
      .i_wr_idx  (fab_idx),
      .i_wr_data (tx_serial_r),
      .i_rd_clk  (lnk_clk),
      .i_rd_rst_n(lnk_rst_n),
      .i_rd_en   (tx_rd_en),
      .i_rd_idx  (tx_rd_idx),
      .o_rd_ok   (tx_rd_ok),
      .o_rd_data (tx_rd_data)
  );

  mh_xing #(
      .WIDTH(SERIAL_BITS)
  ) u_rx_xing (
      .i_wr_clk  (lnk_clk),
      .i_wr_rst_n(lnk_rst_n),
      .i_wr_en   (rx_wr_en),
      .i_wr_idx  (rx_wr_idx),
      .i_wr_data (rx_serial_r),
      .i_rd_clk  (fab_clk),
      .i_rd_rst_n(i_fab_rst_n),
      .i_rd_en   (fab_rd_en),
      .i_rd_idx  (fab_idx),
      .o_rd_ok   (rx_rd_ok),
      .o_rd_data (rx_rd_data)
  );

  // A run from a stop after a reset request or a dropped sync pulse that
  // met a running one
  logic hit_r = 1'b0;
  logic restarted_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (fault && xing_run && !(lnk_edge && i_switch && !switch_r)) begin
      hit_r <= 1'b1;
    end
    if (hit_r && lnk_edge && lnk_start && !xing_run) begin
      restarted_r <= 1'b1;
    end
  end

  // Write times of each slot, as seen by this checker
  logic [XING_SLOTS-1:0][TIME_BITS-1:0] tx_time_r;
  logic [XING_SLOTS-1:0][TIME_BITS-1:0] rx_time_r;
  logic [XING_SLOTS-1:0] tx_written_r = '0;
  logic [XING_SLOTS-1:0] rx_written_r = '0;
  logic [SLOT_BITS-1:0] tx_wr_slot;
  logic [SLOT_BITS-1:0] tx_rd_slot;
  logic [SLOT_BITS-1:0] rx_wr_slot;
  logic [SLOT_BITS-1:0] rx_rd_slot;
  logic tx_write;
  logic rx_write;
  logic tx_take;
  logic rx_take;
  logic [TIME_BITS-1:0] tx_age;
  logic [TIME_BITS-1:0] rx_age;

  assign tx_wr_slot = fab_idx[SLOT_BITS-1:0];
  assign tx_rd_slot = tx_rd_idx[SLOT_BITS-1:0];
  assign rx_wr_slot = rx_wr_idx[SLOT_BITS-1:0];
  assign rx_rd_slot = fab_idx[SLOT_BITS-1:0];
  assign tx_write   = fab_edge && fab_run;
  assign rx_write   = lnk_edge && rx_wr_en;
  assign tx_take    = lnk_edge && tx_rd_ok;
  assign rx_take    = fab_edge && rx_rd_ok;
  assign tx_age     = now_r - tx_time_r[tx_rd_slot];
  assign rx_age     = now_r - rx_time_r[rx_rd_slot];

  always_ff @(posedge i_clk) begin
    if (tx_write) begin
      tx_serial_r              <= tx_serial_r + 1'b1;
      tx_time_r[tx_wr_slot]    <= now_r;
      tx_written_r[tx_wr_slot] <= 1'b1;
    end
    if (rx_write) begin
      rx_serial_r              <= rx_serial_r + 1'b1;
      rx_time_r[rx_wr_slot]    <= now_r;
      rx_written_r[rx_wr_slot] <= 1'b1;
    end
  end

  // Link logic out of its power-up state, and the fabric logic past its
  // reset in the first step
  logic reset_seen_r = 1'b0;
  logic live;

  always_ff @(posedge i_clk) begin
    if (lnk_edge && !lnk_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  assign live = !first_r && reset_seen_r;

  // Serials taken by each reader
  logic tx_taken_r = 1'b0;
  logic rx_taken_r = 1'b0;
  logic [SERIAL_BITS-1:0] tx_last_r;
  logic [SERIAL_BITS-1:0] rx_last_r;

  always_ff @(posedge i_clk) begin
    if (live && tx_take) begin
      tx_taken_r <= 1'b1;
      tx_last_r  <= tx_rd_data;
    end
    if (live && rx_take) begin
      rx_taken_r <= 1'b1;
      rx_last_r  <= rx_rd_data;
    end
  end

  // Link edges from a reset request to the internal reset
  localparam int unsigned RESET_BOUND = (2 * Q) / P + 4;

  logic reset_wait_r = 1'b0;
  logic [4:0] reset_edges_r = '0;

  always_ff @(posedge i_clk) begin
    if (lnk_edge) begin
      if (!lnk_rst_n) begin
        reset_wait_r <= 1'b0;
      end else if (!i_lnk_rst_n && !reset_wait_r) begin
        reset_wait_r  <= 1'b1;
        reset_edges_r <= 5'd1;
      end else if (reset_wait_r) begin
        reset_edges_r <= reset_edges_r + 1'b1;
      end
    end
  end

  // Slots a steady run must deliver: every write after the priming lap of
  // the first run, cleared by its good read
  logic [XING_SLOTS-1:0] tx_due_r = '0;
  logic [XING_SLOTS-1:0] rx_due_r = '0;
  logic [2:0] tx_writes_r = '0;
  logic [2:0] rx_writes_r = '0;
  logic tx_must;
  logic rx_must;

  assign tx_must = (tx_writes_r >= 3'(XING_SLOTS));
  assign rx_must = (rx_writes_r >= 3'(XING_SLOTS));

  // Count from the first write after both domains were reset
  always_ff @(posedge i_clk) begin
    if (live && tx_write && !tx_must) begin
      tx_writes_r <= tx_writes_r + 1'b1;
    end
    if (live && rx_write && !rx_must) begin
      rx_writes_r <= rx_writes_r + 1'b1;
    end

    // A read and a write meet in one step when the two edges coincide
    for (int unsigned s = 0; s < XING_SLOTS; s++) begin
      if (tx_write && tx_wr_slot == SLOT_BITS'(s)) begin
        tx_due_r[s] <= tx_must;
      end else if (tx_take && tx_rd_slot == SLOT_BITS'(s)) begin
        tx_due_r[s] <= 1'b0;
      end
      if (rx_write && rx_wr_slot == SLOT_BITS'(s)) begin
        rx_due_r[s] <= rx_must;
      end else if (rx_take && rx_rd_slot == SLOT_BITS'(s)) begin
        rx_due_r[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (live) begin
      // A good read takes a slot written for it one to two link periods
      // before, so it is the paired write and never a stale one
      if (tx_take) begin
        a_tx_fresh : assert (tx_written_r[tx_rd_slot] && tx_age >= P && tx_age < 2 * P);
      end
      if (rx_take) begin
        a_rx_fresh : assert (rx_written_r[rx_rd_slot] && rx_age >= P && rx_age < 2 * P);
      end

      // Good reads come in write order, each at most once
      if (tx_take && tx_taken_r) begin
        a_tx_order : assert (tx_rd_data - tx_last_r - 1'b1 < SERIAL_BITS'(128));
      end
      if (rx_take && rx_taken_r) begin
        a_rx_order : assert (rx_rd_data - rx_last_r - 1'b1 < SERIAL_BITS'(128));
      end

      // No fabric transfer slot while the link logic is in reset
      if (fab_edge) begin
        a_no_run_in_reset : assert (!fab_run || lnk_rst_n);
      end

      // A reset request of any length resets the link logic within the bound
      if (lnk_edge && reset_wait_r) begin
        a_reset_bound : assert (!lnk_rst_n || reset_edges_r < 5'(RESET_BOUND));
      end

      // In a steady run nothing is lost: no slot due for reading is written
      // again, and good reads follow each other without a gap
      if (STEADY) begin
        if (tx_write) begin
          a_tx_no_overrun : assert (!tx_due_r[tx_wr_slot] || (tx_take && tx_rd_slot == tx_wr_slot));
        end
        if (rx_write) begin
          a_rx_no_overrun : assert (!rx_due_r[rx_wr_slot] || (rx_take && rx_rd_slot == rx_wr_slot));
        end
        if (tx_take && tx_taken_r) begin
          a_tx_no_gap : assert (tx_rd_data == tx_last_r + 1'b1);
        end
        if (rx_take && rx_taken_r) begin
          a_rx_no_gap : assert (rx_rd_data == rx_last_r + 1'b1);
        end
      end
    end
  end

  // Reach traffic in both directions and, in the fault mode, a restart
  always_ff @(posedge i_clk) begin
    if (live) begin
      c_tx_take : cover (tx_take && tx_taken_r && tx_must);
      c_rx_take : cover (rx_take && rx_taken_r && rx_must);
      c_switch : cover (switch_done && xing_run);
      c_tx_restart : cover (tx_take && restarted_r);
      c_rx_restart : cover (rx_take && restarted_r);
    end
  end

endmodule
