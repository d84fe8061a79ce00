// Receive buffer of one channel

module mh_unpack_rxbuf
  import mh_pkg::*;
#(
    parameter  int unsigned KIND      = CH_MSG,
    // A power of two from 16 up to RX_BUF_BEATS. The block keeps the default, and a
    // layout run of this unit alone may take a smaller one.
    parameter  int unsigned BEATS     = RX_BUF_BEATS,
    localparam int unsigned SLOT_BITS = $clog2(FLIT_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beats of an accepted flit
    input logic      [FLIT_SLOTS-1:0][BEAT_BITS-1:0] i_wr_beats,
    input logic      [FLIT_SLOTS-1:0]                i_wr_ends,
    input logic      [ SLOT_BITS-1:0]                i_wr_first,
    input logic      [ SLOT_BITS-1:0]                i_wr_count,
    // Only the stream buffer reads the stream end code
    /* verilator lint_off UNUSEDSIGNAL */
    input mh_scode_e                                 i_wr_scode,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                      i_wr_accept,

    // Next complete message
    output logic    o_head_valid,
    output mh_msg_t o_head_msg,
    input  logic    i_retire,

    // Clean-up after a fresh bring-up
    input  logic                  i_clean,
    output logic [RCRED_BITS-1:0] o_clean_free,
    output logic                  o_lost_msg
);

  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_BITS = $clog2(BANKS);
  localparam int unsigned CREDITS = BEATS / MSG_BEATS;
  localparam int unsigned BANK_ROWS = BEATS / BANKS;
  localparam int unsigned ROW_BITS = $clog2(BANK_ROWS);
  localparam int unsigned PTR_BITS = $clog2(BEATS);
  localparam int unsigned COUNT_BITS = $clog2(BEATS + 1);
  localparam int unsigned HEAD_BITS = $clog2(MSG_BEATS);

  // Beat marks, stored beside each beat
  localparam int unsigned MARK_BITS = 2;
  localparam logic [MARK_BITS-1:0] MARK_NONE = MARK_BITS'(0);
  localparam logic [MARK_BITS-1:0] MARK_END = MARK_BITS'(1);
  localparam logic [MARK_BITS-1:0] MARK_LAST = MARK_BITS'(2);
  localparam logic [MARK_BITS-1:0] MARK_NULL = MARK_BITS'(3);

  // The message buffer stores only the end bit of each mark
  localparam int unsigned STORE_BITS = (KIND == CH_STR) ? MARK_BITS : 1;

  // Pointers and counts
  logic [PTR_BITS-1:0] write_ptr_r;
  logic [PTR_BITS-1:0] write_ptr_nxt;
  logic [PTR_BITS-1:0] read_ptr_r;
  logic [PTR_BITS-1:0] read_ptr_nxt;
  logic [COUNT_BITS-1:0] fill_r;
  logic [COUNT_BITS-1:0] fill_nxt;
  logic [COUNT_BITS-1:0] complete_r;
  logic [COUNT_BITS-1:0] complete_nxt;
  logic [RCRED_BITS-1:0] messages_r;
  logic [RCRED_BITS-1:0] messages_nxt;

  // Write routing
  logic accept;
  logic [BANKS-1:0][BEAT_BITS-1:0] slot_beats;
  logic [BANKS-1:0] slot_ends;
  logic [MARK_BITS-1:0] end_mark;
  logic [BANKS-1:0] write_sel;
  logic [BANKS-1:0] write_en;
  logic [BANKS-1:0][ROW_BITS-1:0] write_row;
  logic [BANKS-1:0][BEAT_BITS-1:0] write_data;
  logic [BANKS-1:0][MARK_BITS-1:0] write_mark;
  logic [FLIT_SLOTS-1:0] own_ends;
  logic [SLOT_BITS-1:0] own_end_count;
  logic [SLOT_BITS-1:0] last_end_offset;

  // Read side
  logic [BANKS-1:0][ROW_BITS-1:0] read_row;
  logic [BANKS-1:0][BEAT_BITS-1:0] read_data;
  logic [BANKS-1:0][MARK_BITS-1:0] read_mark;
  logic [MSG_BEATS-1:0][BEAT_BITS-1:0] head_data;
  logic [MSG_BEATS-1:0][MARK_BITS-1:0] head_mark;
  logic [MSG_BEATS-1:0] head_end;
  logic [HEAD_BITS-1:0] head_len;
  logic [MARK_BITS-1:0] head_end_mark;
  logic [SLOT_BITS-1:0] retire_beats;

  // Pad the slots to a full bank count
  always_comb begin
    slot_beats = '0;
    slot_ends = '0;
    slot_beats[FLIT_SLOTS-1:0] = i_wr_beats;
    slot_ends[FLIT_SLOTS-1:0] = i_wr_ends;
  end

  // Map the stream end code onto the end beat
  if (KIND == CH_STR) begin : g_stream_mark
    always_comb begin
      unique case (i_wr_scode)
        SCODE_OPEN: end_mark = MARK_END;
        SCODE_LAST: end_mark = MARK_LAST;
        SCODE_NULL: end_mark = MARK_NULL;
        // Keep the boundary of a reserved code rather than merge two messages
        SCODE_RSVD: end_mark = MARK_END;
      endcase
    end
  end else begin : g_message_mark
    assign end_mark = MARK_END;
  end

  // Route slots to banks from the header and the write pointer
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      logic [BANK_BITS-1:0] offset;
      logic [BANK_BITS-1:0] slot;
      offset = BANK_BITS'(bank) - write_ptr_r[BANK_BITS-1:0];
      slot = i_wr_first + offset;
      write_sel[bank] = offset < i_wr_count;
      write_row[bank] = write_ptr_r[PTR_BITS-1:BANK_BITS] +
          ROW_BITS'(BANK_BITS'(bank) < write_ptr_r[BANK_BITS-1:0]);
      write_data[bank] = slot_beats[slot];
      write_mark[bank] = slot_ends[slot] ? end_mark : MARK_NONE;
    end
  end

  // Gate the bank enables with the late accept only
  assign accept   = i_wr_accept & ~i_clean;
  assign write_en = write_sel & {BANKS{accept}};

  // Find the ends among this channel's own slots
  always_comb begin
    own_end_count   = '0;
    last_end_offset = '0;
    for (int unsigned offset = 0; offset < FLIT_SLOTS; offset++) begin
      own_ends[offset] = (SLOT_BITS'(offset) < i_wr_count) &
          slot_ends[i_wr_first+SLOT_BITS'(offset)];
      own_end_count = own_end_count + SLOT_BITS'(own_ends[offset]);
      if (own_ends[offset]) begin
        last_end_offset = SLOT_BITS'(offset);
      end
    end
  end

  // Store the beats, all eight banks in one cycle
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [STORE_BITS-1:0] stored_mark;

    mh_rf #(
        .WIDTH(BEAT_BITS + STORE_BITS),
        .DEPTH(BANK_ROWS),
        .READS(1)
    ) u_rf (
        .i_clk  (i_clk),
        .i_we   (write_en[bank]),
        .i_waddr(write_row[bank]),
        .i_wdata({write_data[bank], write_mark[bank][STORE_BITS-1:0]}),
        .i_raddr(read_row[bank]),
        .o_rdata({read_data[bank], stored_mark})
    );

    always_comb begin
      read_mark[bank] = MARK_NONE;
      read_mark[bank][STORE_BITS-1:0] = stored_mark;
    end
  end

  // Read each bank at the row of the head or the row after it
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      read_row[bank] = read_ptr_r[PTR_BITS-1:BANK_BITS] +
          ROW_BITS'(BANK_BITS'(bank) < read_ptr_r[BANK_BITS-1:0]);
    end
  end

  // Rotate the first four beats to the head
  // Mask the marks at and above the fill count, because those rows are stale.
  always_comb begin
    for (int unsigned beat = 0; beat < MSG_BEATS; beat++) begin
      logic [BANK_BITS-1:0] bank;
      bank = read_ptr_r[BANK_BITS-1:0] + BANK_BITS'(beat);
      head_data[beat] = read_data[bank];
      head_mark[beat] = read_mark[bank];
      head_end[beat] = (fill_r > COUNT_BITS'(beat)) & (head_mark[beat] != MARK_NONE);
    end
  end

  // Take the message up to the first end beat
  always_comb begin
    head_len      = '0;
    head_end_mark = MARK_NONE;
    for (int unsigned beat = 0; beat < MSG_BEATS; beat++) begin
      if (head_end[beat] && head_end_mark == MARK_NONE) begin
        head_len      = HEAD_BITS'(beat);
        head_end_mark = head_mark[beat];
      end
    end
  end

  assign o_head_valid = |head_end;

  // Zero the beats above the length
  always_comb begin
    for (int unsigned beat = 0; beat < MSG_BEATS; beat++) begin
      o_head_msg.data[beat] = (HEAD_BITS'(beat) <= head_len) ? head_data[beat] : '0;
    end
    o_head_msg.len  = head_len;
    o_head_msg.last = head_end_mark[1];
    o_head_msg.nul  = head_end_mark == MARK_NULL;
  end

  assign retire_beats = i_retire ? SLOT_BITS'(head_len) + 1'b1 : '0;

  // Advance the pointers and counts
  always_comb begin
    read_ptr_nxt  = read_ptr_r + PTR_BITS'(retire_beats);
    write_ptr_nxt = write_ptr_r;
    fill_nxt      = fill_r - COUNT_BITS'(retire_beats);
    complete_nxt  = complete_r - COUNT_BITS'(retire_beats);
    messages_nxt  = messages_r - RCRED_BITS'(i_retire);

    if (i_clean) begin
      write_ptr_nxt = read_ptr_r + complete_r[PTR_BITS-1:0];
      fill_nxt      = complete_r - COUNT_BITS'(retire_beats);
    end else if (accept) begin
      write_ptr_nxt = write_ptr_r + PTR_BITS'(i_wr_count);
      fill_nxt      = fill_r + COUNT_BITS'(i_wr_count) - COUNT_BITS'(retire_beats);
      messages_nxt  = messages_r + RCRED_BITS'(own_end_count) - RCRED_BITS'(i_retire);
      if (|own_ends) begin
        complete_nxt = fill_r + COUNT_BITS'(last_end_offset) + 1'b1 - COUNT_BITS'(retire_beats);
      end
    end
  end

  // Register the pointers and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      fill_r      <= '0;
      complete_r  <= '0;
      messages_r  <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r  <= read_ptr_nxt;
      fill_r      <= fill_nxt;
      complete_r  <= complete_nxt;
      messages_r  <= messages_nxt;
    end
  end

  // Report the clean-up
  assign o_clean_free = RCRED_BITS'(CREDITS) - messages_r;
  assign o_lost_msg   = i_clean & (fill_r != complete_r);

  // Check the sizes
  if (BEATS < 2 * BANKS || (BEATS & (BEATS - 1)) != 0) begin : g_beats_check
    $error("BEATS must be a power of two and at least 16");
  end
  if (CREDITS > RX_CREDITS) begin : g_credits_check
    $error("BEATS must not exceed RX_BUF_BEATS, because the counts are RCRED_BITS wide");
  end

`ifndef SYNTHESIS
  // Widths of the sums checked below
  localparam int unsigned SLOT_SUM_BITS = $clog2(2 * FLIT_SLOTS + 1);
  localparam int unsigned FILL_SUM_BITS = $clog2(2 ** COUNT_BITS + FLIT_SLOTS);

  // Writes only from an accepted flit
  a_write_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |write_en |-> i_wr_accept)
  else $error("receive buffer written without accept");

  a_write_ptr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_wr_accept && !i_clean |=> write_ptr_r == $past(
      write_ptr_r
  ))
  else $error("write pointer moved without accept");

  a_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_accept |->
      SLOT_SUM_BITS'(i_wr_first) + SLOT_SUM_BITS'(i_wr_count) <= SLOT_SUM_BITS'(FLIT_SLOTS))
  else $error("accepted beats outside the flit");

  // Overflow and underflow
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> FILL_SUM_BITS'(fill_r) + FILL_SUM_BITS'(i_wr_count) <= FILL_SUM_BITS'(BEATS))
  else $error("receive buffer overflow");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> o_head_valid)
  else $error("retire without a complete message");

  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= COUNT_BITS'(BEATS))
  else $error("fill count out of range");

  a_complete_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete_r <= fill_r)
  else $error("complete beats above fill");

  // Credits cover the complete messages held
  a_messages_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) messages_r <= RCRED_BITS'(CREDITS))
  else $error("more complete messages than credits");

  a_messages_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (messages_r == 0) == (complete_r == 0))
  else $error("complete beats and message count disagree");

  // A message never runs past four beats
  a_message_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_r >= COUNT_BITS'(MSG_BEATS) |-> o_head_valid)
  else $error("four beats at the head without an end");
`endif

endmodule
