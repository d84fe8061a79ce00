// Sequencer schedule properties

module mh_rseq_prop
  import mh_pkg::*;
#(
    parameter int unsigned P = 7,
    parameter int unsigned Q = 8
) (
    input logic i_clk,
    input logic i_lnk_rst_n,
    input logic i_fab_rst_n,
    input logic i_hold
);

  // Fabric edge inside link cycle k, and fabric edge on the edge opening it
  function automatic logic [Q-1:0] edge_mask(input bit on_only);
    logic [Q-1:0] mask;
    for (int unsigned k = 0; k < Q; k++) begin
      mask[k] = ((k * P) % Q == 0) || (!on_only && ((k * P) % Q + P > Q));
    end
    return mask;
  endfunction

  localparam logic [Q-1:0] IN_MASK = edge_mask(1'b0);
  localparam logic [Q-1:0] ON_MASK = edge_mask(1'b1);
  localparam int unsigned PHASE_BITS = (Q > 1) ? $clog2(Q) : 1;

  // Link cycle index, cycle 0 follows the boundary edge
  logic [PHASE_BITS-1:0] phase_r = '0;
  logic first_r = 1'b1;
  logic sync;

  assign sync = (phase_r == '0);

  always_ff @(posedge i_clk) begin
    phase_r <= (phase_r == PHASE_BITS'(Q - 1)) ? '0 : phase_r + 1'b1;
    first_r <= 1'b0;
  end

  // Start from reset in both domains
  always_comb begin
    if (first_r) begin
      assume (!i_lnk_rst_n && !i_fab_rst_n);
    end
  end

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
  logic stop;
  logic stopped;
  logic lnk_rst_n;
  logic out_en;

  // The link reset request goes through the reset controller as in the top
  mh_rstc u_rstc (
      .i_clk    (i_clk),
      .i_rst_n  (i_lnk_rst_n),
      .i_run_p  (RATIO_BITS'(P)),
      .i_run_q  (RATIO_BITS'(Q)),
      .o_stop   (stop),
      .i_stopped(stopped),
      .o_rst_n  (lnk_rst_n),
      .o_out_en (out_en)
  );

  // The fabric half runs on the link clock here, which only serves the handshake
  mh_rseq u_rseq (
      .i_lnk_clk    (i_clk),
      .i_lnk_rst_n  (lnk_rst_n),
      .i_fab_clk    (i_clk),
      .i_fab_rst_n  (i_fab_rst_n),
      .i_stop       (stop),
      .o_stopped    (stopped),
      .i_sync       (sync),
      .i_run_p      (RATIO_BITS'(P)),
      .i_run_q      (RATIO_BITS'(Q)),
      .i_pend_valid (1'b0),
      .i_pend_p     (RATIO_BITS'(P)),
      .i_pend_q     (RATIO_BITS'(Q)),
      .i_hold       (i_hold),
      .o_drained    (drained),
      .i_switch     (1'b0),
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

  // Check only once the link logic has left its power-up state through a reset
  logic reset_seen_r = 1'b0;
  logic checking;

  always_ff @(posedge i_clk) begin
    if (!lnk_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  assign checking = !first_r && reset_seen_r;

  // Phase of the cycles two ahead and one behind
  logic [PHASE_BITS-1:0] ahead2;
  logic [PHASE_BITS-1:0] behind1;

  always_comb begin
    ahead2  = PHASE_BITS'((32'(phase_r) + 2) % Q);
    behind1 = PHASE_BITS'((32'(phase_r) + Q - 1) % Q);
  end

  // Receive writes in the last three cycles
  logic [2:0] wr_hist_r = '0;
  logic [2:0][XING_IDX_BITS-1:0] wr_idx_r;
  logic [XING_IDX_BITS-1:0] last_wr_idx_r;
  logic run_seen_r = 1'b0;
  logic [2:0] run_writes_r = '0;

  always_ff @(posedge i_clk) begin
    wr_hist_r <= {wr_hist_r[1:0], rx_wr_en};
    wr_idx_r  <= {wr_idx_r[1:0], rx_wr_idx};
    if (rx_wr_en) begin
      last_wr_idx_r <= rx_wr_idx;
    end
    if (!lnk_rst_n) begin
      run_seen_r <= 1'b0;
    end else if (lnk_start) begin
      run_seen_r <= 1'b1;
    end

    // Count receive writes of the run up to one past its priming lap
    if (!lnk_rst_n || (lnk_start && !xing_run)) begin
      run_writes_r <= 3'(lnk_start);
    end else if (rx_wr_en && run_writes_r <= 3'(XING_SLOTS)) begin
      run_writes_r <= run_writes_r + 1'b1;
    end
  end

  // Position of each fabric edge in its run, counted to the end of the priming lap
  logic fab_ran_r = 1'b0;
  logic [2:0] fab_lap_r = '0;
  logic [2:0] fab_pos;

  assign fab_pos = (fab_run && !fab_ran_r) ? '0 : fab_lap_r;

  always_ff @(posedge i_clk) begin
    fab_ran_r <= fab_run;
    if (!fab_run) begin
      fab_lap_r <= '0;
    end else if (fab_pos < 3'(XING_SLOTS)) begin
      fab_lap_r <= fab_pos + 1'b1;
    end else begin
      fab_lap_r <= fab_pos;
    end
  end

  // Receive writes of a priming lap in the last three cycles
  logic [2:0] wr_prime_r = '0;
  logic wr_prime;

  assign wr_prime = rx_wr_en && ((lnk_start && !xing_run) || (run_writes_r < 3'(XING_SLOTS)));

  always_ff @(posedge i_clk) begin
    wr_prime_r <= {wr_prime_r[1:0], wr_prime};
  end

  // Stop seen through while it is held
  logic closed_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!stop) begin
      closed_r <= 1'b0;
    end else if (stopped) begin
      closed_r <= 1'b1;
    end
  end

  // Hyperperiod counts while the crossings run
  logic [6:0] tx_count_r = '0;
  logic [6:0] rx_count_r = '0;
  logic [2:0] steady_r = '0;
  logic steady_now_r = 1'b0;
  logic [6:0] prev_tx_count_r = '0;
  logic [6:0] prev_rx_count_r = '0;

  always_ff @(posedge i_clk) begin
    if (phase_r == '0) begin
      tx_count_r      <= 7'(tx_rd_en);
      rx_count_r      <= 7'(rx_wr_en);
      prev_tx_count_r <= tx_count_r;
      prev_rx_count_r <= rx_count_r;
      steady_r        <= {steady_r[1:0], steady_now_r};
      steady_now_r    <= xing_run && lnk_rst_n && (run_writes_r > 3'(XING_SLOTS));
    end else begin
      tx_count_r   <= tx_count_r + 7'(tx_rd_en);
      rx_count_r   <= rx_count_r + 7'(rx_wr_en);
      steady_now_r <= steady_now_r && xing_run && lnk_rst_n;
    end
  end

  always_ff @(posedge i_clk) begin
    if (checking) begin
      // Receive write only one to two link periods before a fabric edge
      a_rx_margin : assert (!rx_wr_en || IN_MASK[ahead2]);

      // Transmit read only one to two link periods after a fabric edge
      a_tx_margin :
      assert (!tx_rd_en || ON_MASK[phase_r] || (IN_MASK[behind1] && !ON_MASK[behind1]));

      // A run starts with the receive write for the boundary fabric edge
      a_start_bound : assert (!lnk_start || (rx_wr_en && rx_wr_idx == '0 && ahead2 == '0));

      // Receive write indices count up by one within a run
      a_rx_idx_step :
      assert (!rx_wr_en || lnk_start || !run_seen_r || rx_wr_idx == last_wr_idx_r + 1'b1);

      // Each transmit read pairs with the receive write of its fabric edge
      a_tx_pair :
      assert (!tx_rd_en ||
          (ON_MASK[phase_r] ? (wr_hist_r[1] && wr_idx_r[1] == tx_rd_idx) :
                              (wr_hist_r[2] && wr_idx_r[2] == tx_rd_idx)));

      // Exactly p enables of each kind in a hyperperiod between two run ones
      if (phase_r == '0 && steady_now_r && steady_r[0] && steady_r[1]) begin
        a_count_tx : assert (prev_tx_count_r == 7'(P));
        a_count_rx : assert (prev_rx_count_r == 7'(P));
      end

      // No enable before lock
      a_locked : assert (locked || (!tx_rd_en && !rx_wr_en));

      // Once the stop is seen through, the fabric half stays stopped, and the
      // link logic is reset only then
      a_stop_closed : assert (!closed_r || !fab_run);
      a_reset_closed : assert (lnk_rst_n || !fab_run);

      // The first lap of a run from a stop is written but not read
      a_fab_prime : assert (!fab_run || (fab_rd_en == (fab_pos >= 3'(XING_SLOTS))));

      a_tx_prime : assert (!tx_rd_en || (ON_MASK[phase_r] ? !wr_prime_r[1] : !wr_prime_r[2]));
    end
  end

  // Request sampled at the last edge
  logic request_r = 1'b0;

  always_ff @(posedge i_clk) begin
    request_r <= !i_lnk_rst_n;
  end

  // Outputs off from the first edge of a request until the link logic leaves
  // reset, checked from power-up
  always_ff @(posedge i_clk) begin
    if (!first_r) begin
      a_out_en_request : assert (!request_r || !out_en);
      a_out_en_reset : assert (lnk_rst_n || !out_en);
      a_load_quiet : assert (out_en || !ratio_load);
    end
  end

  // Reach a steady run
  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_steady : cover (phase_r == '0 && steady_now_r && steady_r[0] && steady_r[1]);
    end
  end

endmodule
