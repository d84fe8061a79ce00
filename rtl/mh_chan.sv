// Fabric channel port

module mh_chan
  import mh_pkg::*;
#(
    parameter int unsigned KIND = CH_MSG
) (
    input logic i_fab_clk,
    input logic i_fab_rst_n,

    // Transmit port
    input  logic                 i_tx_valid,
    output logic                 o_tx_ready,
    input  logic [PORT_BITS-1:0] i_tx_data,
    // The message kind reads only the length and the stream kind only TKEEP and TLAST
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ LEN_BITS-1:0] i_tx_len,
    input  logic [KEEP_BITS-1:0] i_tx_keep,
    input  logic                 i_tx_last,
    // verilator lint_on UNUSEDSIGNAL

    // Receive port
    output logic                 o_rx_valid,
    input  logic                 i_rx_ready,
    output logic [PORT_BITS-1:0] o_rx_data,
    output logic [ LEN_BITS-1:0] o_rx_len,
    output logic [KEEP_BITS-1:0] o_rx_keep,
    output logic                 o_rx_last,

    // Sequencer, fabric half
    input logic i_run,
    input logic i_start,

    // Crossings
    output mh_tx_slot_t o_tx_slot,
    input  logic        i_rx_slot_ok,
    input  mh_rx_slot_t i_rx_slot
);

  // The output register is one of the RXO_MSGS places, the queue holds the rest
  localparam int unsigned QUEUE_DEPTH = RXO_MSGS - 1;
  localparam int unsigned PTR_BITS = $clog2(QUEUE_DEPTH);
  localparam int unsigned FILL_BITS = $clog2(RXO_MSGS + 1);
  localparam logic [PTR_BITS-1:0] PTR_LAST = PTR_BITS'(QUEUE_DEPTH - 1);

  // Message-port entries leave out the last and null flags at the bottom of
  // mh_msg_t, because mh_unpack never sets them on the message channel
  localparam int unsigned MSG_BITS = $bits(mh_msg_t);
  localparam int unsigned ENTRY_BITS = (KIND == CH_STR) ? MSG_BITS : MSG_BITS - 2;

  typedef logic [ENTRY_BITS-1:0] entry_t;

  // Transmit state
  logic                      tx_ready_r;
  logic                      tx_ready_nxt;
  logic    [ LCRED_BITS-1:0] txq_spent_r;
  logic    [ LCRED_BITS-1:0] txq_spent_base;
  logic    [ LCRED_BITS-1:0] txq_spent_nxt;
  logic    [ LCRED_BITS-1:0] txq_credit_nxt;
  logic    [ NDROP_BITS-1:0] null_drop_r;
  logic    [ NDROP_BITS-1:0] null_drop_base;
  logic    [ NDROP_BITS-1:0] null_drop_nxt;

  // Transmit handshake
  logic                      tx_take;
  logic                      tx_drop;
  logic                      tx_send;
  mh_msg_t                   tx_msg;

  // Receive queue and output register
  entry_t  [QUEUE_DEPTH-1:0] queue_r;
  logic    [   PTR_BITS-1:0] queue_rd_r;
  logic    [   PTR_BITS-1:0] queue_rd_nxt;
  logic    [   PTR_BITS-1:0] queue_wr_r;
  logic    [   PTR_BITS-1:0] queue_wr_nxt;
  logic    [   PTR_BITS-1:0] queue_fill_r;
  logic                      queue_empty;
  logic                      queue_push;
  logic                      queue_pop;
  logic                      out_valid_r;
  logic                      out_valid_nxt;
  logic    [  PORT_BITS-1:0] out_data_r;
  logic    [   LEN_BITS-1:0] out_len_r;
  logic    [   LEN_BITS-1:0] out_len_nxt;
  logic    [  KEEP_BITS-1:0] out_keep_r;
  logic    [  KEEP_BITS-1:0] out_keep_nxt;
  logic                      out_last_r;
  logic                      out_last_nxt;
  logic                      out_free;
  logic                      out_load;
  mh_msg_t                   queue_head;
  mh_msg_t                   out_msg;
  logic    [  KEEP_BITS-1:0] out_keep;

  // Receive handshake and credit
  logic                      rx_arrive;
  logic                      rx_leave;
  logic    [  FILL_BITS-1:0] rx_fill;
  logic    [ LCRED_BITS-1:0] rxo_total_r;
  logic    [ LCRED_BITS-1:0] rxo_total_nxt;

  // Open the port only at a transfer slot
  // The reset term closes the port in the first reset cycle too, because tx_ready_r and
  // i_run clear only at the first reset edge.
  assign o_tx_ready = tx_ready_r & i_run & i_fab_rst_n;
  assign tx_take    = i_tx_valid & o_tx_ready;
  assign tx_send    = tx_take & ~tx_drop;

  // Build the message from the port
  if (KIND == CH_STR) begin : g_tx_stream
    logic [MSG_BEATS-1:0][LEN_BITS-1:0] position;
    logic [LEN_BITS:0] kept;

    // Place each kept granule after the kept granules below it
    always_comb begin
      kept = '0;
      for (int unsigned g = 0; g < MSG_BEATS; g++) begin
        position[g] = kept[LEN_BITS-1:0];
        kept        = kept + (LEN_BITS + 1)'(i_tx_keep[g]);
      end
    end

    always_comb begin
      tx_msg.data = '0;
      for (int unsigned b = 0; b < MSG_BEATS; b++) begin
        for (int unsigned g = b; g < MSG_BEATS; g++) begin
          if (i_tx_keep[g] && position[g] == LEN_BITS'(b)) begin
            tx_msg.data[b] = tx_msg.data[b] | i_tx_data[g*BEAT_BITS+:BEAT_BITS];
          end
        end
      end
      tx_msg.len  = (kept == '0) ? '0 : LEN_BITS'(kept - 1'b1);
      tx_msg.last = i_tx_last;
      tx_msg.nul  = (kept == '0);
    end

    // Drop a null transfer without TLAST
    assign tx_drop = (i_tx_keep == '0) & ~i_tx_last;
  end else begin : g_tx_message
    always_comb begin
      for (int unsigned b = 0; b < MSG_BEATS; b++) begin
        tx_msg.data[b] = (LEN_BITS'(b) <= i_tx_len) ? i_tx_data[b*BEAT_BITS+:BEAT_BITS] : '0;
      end
      tx_msg.len  = i_tx_len;
      tx_msg.last = 1'b0;
      tx_msg.nul  = 1'b0;
    end

    assign tx_drop = 1'b0;
  end

  // Count spent transmit-queue credits from the run start
  assign txq_spent_base = i_start ? '0 : txq_spent_r;
  assign txq_spent_nxt  = txq_spent_base + LCRED_BITS'(tx_send);
  assign txq_credit_nxt = i_rx_slot.txq_cred_total - txq_spent_nxt;

  // Decide ready for the next edge from the slot read at this one
  assign tx_ready_nxt   = i_rx_slot_ok & i_rx_slot.ch_en & ~i_rx_slot.hold & (txq_credit_nxt != '0);

  // Count dropped null transfers from the run start
  assign null_drop_base = i_start ? '0 : null_drop_r;
  assign null_drop_nxt  = null_drop_base + NDROP_BITS'(tx_take & tx_drop);

  always_ff @(posedge i_fab_clk) begin
    if (!i_fab_rst_n) begin
      tx_ready_r  <= 1'b0;
      txq_spent_r <= '0;
      null_drop_r <= '0;
    end else begin
      tx_ready_r  <= tx_ready_nxt;
      txq_spent_r <= txq_spent_nxt;
      null_drop_r <= null_drop_nxt;
    end
  end

  // Fill the transmit slot
  always_comb begin
    o_tx_slot.rxo_cred_total  = rxo_total_nxt;
    o_tx_slot.null_drop_total = null_drop_nxt;
    o_tx_slot.valid           = tx_send;
    o_tx_slot.msg             = tx_msg;
    o_tx_slot.out_load        = out_load;
    o_tx_slot.out_class       = out_msg.data[0][CLASS_BITS-1:0];
  end

  // Receive handshakes
  assign o_rx_valid  = out_valid_r & i_fab_rst_n;
  assign rx_leave    = o_rx_valid & i_rx_ready;
  assign rx_arrive   = i_rx_slot_ok & i_rx_slot.valid;

  // Refill the output register from the queue, or straight from the slot
  assign queue_empty = (queue_fill_r == '0);
  assign out_free    = ~out_valid_r | rx_leave;
  assign queue_pop   = out_free & ~queue_empty;
  assign out_load    = queue_pop | (out_free & rx_arrive);
  assign queue_push  = rx_arrive & ~(out_free & queue_empty);
  assign out_msg     = queue_empty ? i_rx_slot.msg : queue_head;

  // Select the queue head
  always_comb begin
    queue_head = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (queue_rd_r == PTR_BITS'(i)) begin
        queue_head[MSG_BITS-1-:ENTRY_BITS] = queue_r[i];
      end
    end
  end

  // Expand the length into TKEEP
  always_comb begin
    for (int unsigned g = 0; g < KEEP_BITS; g++) begin
      out_keep[g] = ~out_msg.nul & (LEN_BITS'(g) <= out_msg.len);
    end
  end

  // Load the output register
  assign out_valid_nxt = out_free ? out_load : out_valid_r;
  assign out_len_nxt   = out_load ? out_msg.len : out_len_r;
  assign out_keep_nxt  = out_load ? out_keep : out_keep_r;
  assign out_last_nxt  = out_load ? out_msg.last : out_last_r;

  always_ff @(posedge i_fab_clk) begin
    if (!i_fab_rst_n) begin
      out_valid_r <= 1'b0;
      out_len_r   <= '0;
      out_keep_r  <= '0;
      out_last_r  <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
      out_len_r   <= out_len_nxt;
      out_keep_r  <= out_keep_nxt;
      out_last_r  <= out_last_nxt;
    end
  end

  // Load the output data
  // These flops have no reset because o_rx_valid qualifies them.
  always_ff @(posedge i_fab_clk) begin
    if (out_load) begin
      out_data_r <= PORT_BITS'(out_msg.data);
    end
  end

  assign o_rx_data = out_data_r;
  assign o_rx_len  = out_len_r;
  assign o_rx_keep = out_keep_r;
  assign o_rx_last = out_last_r;

  // Advance the queue pointers
  always_comb begin
    queue_rd_nxt = queue_rd_r;
    queue_wr_nxt = queue_wr_r;
    if (queue_pop) begin
      queue_rd_nxt = (queue_rd_r == PTR_LAST) ? '0 : queue_rd_r + 1'b1;
    end
    if (queue_push) begin
      queue_wr_nxt = (queue_wr_r == PTR_LAST) ? '0 : queue_wr_r + 1'b1;
    end
  end

  always_ff @(posedge i_fab_clk) begin
    if (!i_fab_rst_n) begin
      queue_rd_r   <= '0;
      queue_wr_r   <= '0;
      queue_fill_r <= '0;
    end else begin
      queue_rd_r   <= queue_rd_nxt;
      queue_wr_r   <= queue_wr_nxt;
      queue_fill_r <= queue_fill_r + PTR_BITS'(queue_push) - PTR_BITS'(queue_pop);
    end
  end

  // Store queued messages
  always_ff @(posedge i_fab_clk) begin
    if (queue_push) begin
      queue_r[queue_wr_r] <= i_rx_slot.msg[MSG_BITS-1-:ENTRY_BITS];
    end
  end

  // Keep the credit total for the receive buffer
  // At a run start the total restarts from the space that is free once this edge's leaving
  // message is gone, because the spender restarts from zero.
  assign rx_fill = FILL_BITS'(out_valid_r) + FILL_BITS'(queue_fill_r);
  assign rxo_total_nxt = i_start ?
      LCRED_BITS'(RXO_MSGS) - rx_fill + LCRED_BITS'(rx_leave) :
      rxo_total_r + LCRED_BITS'(rx_leave);

  always_ff @(posedge i_fab_clk) begin
    if (!i_fab_rst_n) begin
      rxo_total_r <= LCRED_BITS'(RXO_MSGS);
    end else begin
      rxo_total_r <= rxo_total_nxt;
    end
  end

`ifndef SYNTHESIS
  logic [LCRED_BITS-1:0] txq_credit_now;
  logic [LCRED_BITS-1:0] rxo_arrived_r;
  logic [FILL_BITS-1:0] rx_fill_nxt;
  logic [PORT_BITS+LEN_BITS+KEEP_BITS:0] rx_port;
  logic [PORT_BITS+LEN_BITS+KEEP_BITS:0] rx_port_r;

  assign txq_credit_now = i_rx_slot.txq_cred_total - txq_spent_base;

  // Count arrivals from the run start
  always_ff @(posedge i_fab_clk) begin
    if (!i_fab_rst_n) begin
      rxo_arrived_r <= '0;
    end else begin
      rxo_arrived_r <= (i_start ? '0 : rxo_arrived_r) + LCRED_BITS'(rx_arrive);
    end
  end

  assign rx_fill_nxt = rx_fill + FILL_BITS'(rx_arrive) - FILL_BITS'(rx_leave);
  assign rx_port = {o_rx_data, o_rx_len, o_rx_keep, o_rx_last};

  always_ff @(posedge i_fab_clk) begin
    rx_port_r <= rx_port;
  end

  // Sequencer inputs
  a_start_in_run :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) i_start |-> i_run);
  a_slot_ok_in_run :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) i_rx_slot_ok |-> i_run);

  // Transmit credit
  a_txq_credit_max :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      i_rx_slot_ok |-> txq_credit_now <= LCRED_BITS'(TXQ_CREDITS));
  a_txq_no_overspend :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      i_rx_slot_ok |-> txq_credit_nxt <= LCRED_BITS'(TXQ_CREDITS));

  // Receive port holds an untaken message
  a_rx_stable :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      o_rx_valid && !i_rx_ready |=> o_rx_valid && rx_port == rx_port_r);

  // Receive buffer bounds
  a_rx_overflow :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      rx_fill_nxt <= FILL_BITS'(RXO_MSGS));
  a_queue_overflow :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      queue_push && !queue_pop |-> queue_fill_r < PTR_BITS'(QUEUE_DEPTH));
  a_queue_behind_output :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) !out_valid_r |-> queue_empty);

  // Receive credit handed out matches the free space
  a_rxo_credit :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      rxo_total_r - rxo_arrived_r == LCRED_BITS'(RXO_MSGS) - rx_fill);

  // Cases worth seeing
  c_rx_bypass :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) rx_arrive && !queue_push);
  c_rx_full :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) rx_fill == FILL_BITS'(RXO_MSGS));
  c_tx_drop :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) tx_take && tx_drop);
  c_tx_placeholder :
  cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) tx_send && tx_msg.nul);

  // Message-port entries have no room for the stream flags
  if (KIND == CH_MSG) begin : g_assert_message
    a_no_stream_flags :
    assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
        rx_arrive |-> !i_rx_slot.msg.last && !i_rx_slot.msg.nul);
  end
`endif

endmodule
