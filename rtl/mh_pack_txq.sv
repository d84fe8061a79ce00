// Packer transmit queue

module mh_pack_txq
  import mh_pkg::*;
#(
    parameter  int unsigned KIND       = CH_MSG,
    // A power of two from 16 up to TXQ_BEATS. The block keeps the default, and a
    // layout run of mh_pack may take a smaller one.
    parameter  int unsigned BEATS      = TXQ_BEATS,
    localparam int unsigned COUNT_BITS = $clog2(FLIT_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Message read from the transmit crossing
    input logic    i_wr_en,
    // The message queue ignores the last and null flags
    /* verilator lint_off UNUSEDSIGNAL */
    input mh_msg_t i_wr_msg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Transmit-queue credit
    input  logic                  i_xing_start,
    output logic [LCRED_BITS-1:0] o_cred_total,

    // Body build, hand-over and clean-up
    input  logic                  i_build,
    input  logic [COUNT_BITS-1:0] i_build_beats,
    input  logic                  i_take,
    input  logic                  i_clean,
    output logic                  o_lost_msg,

    // Next beats at the build pointer
    output logic      [COUNT_BITS-1:0]                 o_head_beats,
    output logic      [FLIT_SLOTS-1:0][ BEAT_BITS-1:0] o_head_data,
    output logic      [FLIT_SLOTS-1:0][CLASS_BITS-1:0] o_head_class,
    output mh_scode_e [FLIT_SLOTS-1:0]                 o_head_scode,
    output logic      [FLIT_SLOTS-1:0]                 o_head_sop,
    output logic      [FLIT_SLOTS-1:0]                 o_head_eop
);

  localparam int unsigned BANKS = 8;
  localparam int unsigned ROWS = BEATS / BANKS;
  localparam int unsigned BANK_BITS = $clog2(BANKS);
  localparam int unsigned ROW_BITS = $clog2(ROWS);
  localparam int unsigned ADDR_BITS = BANK_BITS + ROW_BITS;
  localparam int unsigned PTR_BITS = ADDR_BITS + 1;
  localparam int unsigned CREDITS = BEATS / MSG_BEATS;
  localparam int unsigned MESSAGE_BITS = $clog2(CREDITS + 1);
  localparam int unsigned TAIL_BEATS = MSG_BEATS - 1;

  // Read ports of each bank
  localparam int unsigned BANK_READS = 3;
  localparam int unsigned READ_HEAD = 0;
  localparam int unsigned READ_NEXT = 1;
  localparam int unsigned READ_TAIL = 2;

  localparam int unsigned VIEW = 2 * FLIT_SLOTS;
  localparam int unsigned VIEW_BITS = $clog2(VIEW);

  // Beat tag, the class in the message queue and the end code in the stream queue
  localparam int unsigned TAG_BITS = (KIND == CH_MSG) ? CLASS_BITS : $bits(mh_scode_e);

  typedef struct packed {
    logic [TAG_BITS-1:0] tag;
    logic                sop;
    logic                eop;
  } flags_t;

  typedef struct packed {
    logic [BEAT_BITS-1:0] data;
    flags_t               flags;
  } beat_t;

  // Write, build and take pointers
  logic [PTR_BITS-1:0] wr_ptr_r;
  logic [PTR_BITS-1:0] wr_ptr_nxt;
  logic [PTR_BITS-1:0] build_ptr_r;
  logic [PTR_BITS-1:0] build_ptr_nxt;
  logic [PTR_BITS-1:0] take_ptr_r;
  logic [PTR_BITS-1:0] take_ptr_nxt;
  logic [PTR_BITS-1:0] unbuilt_r;
  logic [PTR_BITS-1:0] unbuilt_nxt;
  logic [MESSAGE_BITS-1:0] messages_r;
  logic [MESSAGE_BITS-1:0] messages_nxt;
  logic [COUNT_BITS-1:0] built_ends_r;
  logic [COUNT_BITS-1:0] built_ends_nxt;
  logic [COUNT_BITS-1:0] build_ends;
  logic [COUNT_BITS-1:0] freed;
  logic [LCRED_BITS-1:0] cred_total_r;
  logic [LCRED_BITS-1:0] cred_total_nxt;
  logic lost_r;

  // Bank write lanes
  logic [BANK_BITS-1:0] wr_bank;
  logic [BANK_BITS-1:0] wr_offset[BANKS];
  logic [BANKS-1:0] wr_bank_en;
  logic [ROW_BITS-1:0] wr_row[BANKS];
  beat_t wr_beat[BANKS];
  logic [TAG_BITS-1:0] wr_tag;

  // Head read lanes
  logic [BANK_BITS-1:0] build_bank;
  logic [ROW_BITS-1:0] rd_row[BANKS];
  logic [ROW_BITS-1:0] next_row[BANKS];
  beat_t bank_out[BANKS];
  flags_t bank_next[BANKS];

  // Flag window at the build pointer
  flags_t window_r[FLIT_SLOTS];
  flags_t window_nxt[FLIT_SLOTS];
  flags_t view[VIEW];
  logic reload_r;
  logic [COUNT_BITS-1:0] shift;

  // Clean-up tail
  logic [PTR_BITS-1:0] tail_ptr;
  logic [BANK_BITS-1:0] tail_bank;
  logic [ROW_BITS-1:0] tail_row[BANKS];
  flags_t bank_tail[BANKS];
  flags_t tail[TAIL_BEATS];
  logic tail_pending;
  logic [PTR_BITS-1:0] tail_skip;

  // Flag the beats written at this edge by offset
  function automatic flags_t written_flags(input logic [PTR_BITS-1:0] offset);
    flags_t flags;
    flags.tag = wr_tag;
    flags.sop = (offset == '0);
    flags.eop = (offset == PTR_BITS'(i_wr_msg.len));
    return flags;
  endfunction

  // Spread the message over the banks from the write pointer
  assign wr_bank = wr_ptr_r[BANK_BITS-1:0];

  // Tag the beats with the class or the stream end code
  if (KIND == CH_MSG) begin : g_wr_class
    assign wr_tag = i_wr_msg.data[0][CLASS_BITS-1:0];
  end else begin : g_wr_scode
    always_comb begin
      if (i_wr_msg.nul) begin
        wr_tag = SCODE_NULL;
      end else if (i_wr_msg.last) begin
        wr_tag = SCODE_LAST;
      end else begin
        wr_tag = SCODE_OPEN;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      wr_offset[b] = BANK_BITS'(b) - wr_bank;
      wr_bank_en[b] = i_wr_en && (wr_offset[b] <= BANK_BITS'(i_wr_msg.len));
      wr_row[b] = wr_ptr_r[ADDR_BITS-1:BANK_BITS] + ROW_BITS'(BANK_BITS'(b) < wr_bank);
      wr_beat[b].data = i_wr_msg.data[wr_offset[b][LEN_BITS-1:0]];
      wr_beat[b].flags = written_flags(PTR_BITS'(wr_offset[b]));
    end
  end

  // Store the beats in one register file per bank
  // The rows are not reset. The window and the tail look-up can read rows never written,
  // and ignore them because they lie at or past the write pointer.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [BANK_READS-1:0][ROW_BITS-1:0] read_row;
    logic [BANK_READS-1:0][$bits(beat_t)-1:0] read_data;
    beat_t read_beat[BANK_READS];

    mh_rf #(
        .WIDTH($bits(beat_t)),
        .DEPTH(ROWS),
        .READS(BANK_READS)
    ) u_rf (
        .i_clk  (i_clk),
        .i_we   (wr_bank_en[b]),
        .i_waddr(wr_row[b]),
        .i_wdata(wr_beat[b]),
        .i_raddr(read_row),
        .o_rdata(read_data)
    );

    // Read the head row, the row after it and the tail row
    assign read_row[READ_HEAD] = rd_row[b];
    assign read_row[READ_NEXT] = next_row[b];
    assign read_row[READ_TAIL] = tail_row[b];
    for (genvar port = 0; port < BANK_READS; port++) begin : g_port
      assign read_beat[port] = read_data[port];
    end

    // Take whole beats at the head and only the flags elsewhere
    assign bank_out[b]  = read_beat[READ_HEAD];
    assign bank_next[b] = read_beat[READ_NEXT].flags;
    assign bank_tail[b] = read_beat[READ_TAIL].flags;
  end

  // Select each bank's row, then rotate the banks into head order
  assign build_bank = build_ptr_r[BANK_BITS-1:0];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      rd_row[b]   = build_ptr_r[ADDR_BITS-1:BANK_BITS] + ROW_BITS'(BANK_BITS'(b) < build_bank);
      next_row[b] = rd_row[b] + 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < FLIT_SLOTS; i++) begin
      o_head_data[i] = bank_out[build_bank+BANK_BITS'(i)].data;
    end
  end

  // Pick the next flag window from fourteen beats by the count built, and bypass the beats
  // written at this edge. The window is registered so that the arbiter starts from flops.
  always_comb begin
    logic [PTR_BITS-1:0] offset;
    for (int k = 0; k < VIEW; k++) begin
      if (k < FLIT_SLOTS && !reload_r) begin
        view[k] = window_r[k];
      end else if (k < BANKS) begin
        view[k] = bank_out[build_bank+BANK_BITS'(k)].flags;
      end else begin
        view[k] = bank_next[build_bank+BANK_BITS'(k)];
      end
      offset = PTR_BITS'(k) - unbuilt_r;
      if (i_wr_en && PTR_BITS'(k) >= unbuilt_r && offset <= PTR_BITS'(i_wr_msg.len)) begin
        view[k] = written_flags(offset);
      end
    end

    shift = i_build ? i_build_beats : '0;
    for (int i = 0; i < FLIT_SLOTS; i++) begin
      window_nxt[i] = '0;
      for (int k = 0; k < VIEW; k++) begin
        if (VIEW_BITS'(i) + VIEW_BITS'(shift) == VIEW_BITS'(k)) begin
          window_nxt[i] = view[k];
        end
      end
    end
  end

  // Register the window flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < FLIT_SLOTS; i++) begin
        window_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < FLIT_SLOTS; i++) begin
        window_r[i] <= window_nxt[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < FLIT_SLOTS; i++) begin
      o_head_sop[i] = window_r[i].sop;
      o_head_eop[i] = window_r[i].eop;
    end
  end

  if (KIND == CH_MSG) begin : g_head_class
    always_comb begin
      for (int i = 0; i < FLIT_SLOTS; i++) begin
        o_head_class[i] = window_r[i].tag;
        o_head_scode[i] = SCODE_OPEN;
      end
    end
  end else begin : g_head_scode
    always_comb begin
      for (int i = 0; i < FLIT_SLOTS; i++) begin
        o_head_class[i] = '0;
        o_head_scode[i] = mh_scode_e'(window_r[i].tag);
      end
    end
  end

  // Offer nothing while the window reloads, which costs nothing after a clean-up
  // because remote credits are zero then
  assign o_head_beats = reload_r ? '0 : (unbuilt_r > PTR_BITS'(FLIT_SLOTS)) ?
      COUNT_BITS'(FLIT_SLOTS) : unbuilt_r[COUNT_BITS-1:0];

  // Count message ends going into the new body
  always_comb begin
    build_ends = '0;
    for (int i = 0; i < FLIT_SLOTS; i++) begin
      if (COUNT_BITS'(i) < i_build_beats && window_r[i].eop) begin
        build_ends = build_ends + 1'b1;
      end
    end
  end

  // Find the unsent tail of a message already started on the link
  assign tail_ptr  = i_take ? build_ptr_r : take_ptr_r;
  assign tail_bank = tail_ptr[BANK_BITS-1:0];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      tail_row[b] = tail_ptr[ADDR_BITS-1:BANK_BITS] + ROW_BITS'(BANK_BITS'(b) < tail_bank);
    end
    for (int i = 0; i < TAIL_BEATS; i++) begin
      tail[i] = bank_tail[tail_bank+BANK_BITS'(i)];
    end
  end

  assign tail_pending = (wr_ptr_r != tail_ptr) && !tail[0].sop;

  always_comb begin
    tail_skip = '0;
    if (tail_pending) begin
      for (int i = TAIL_BEATS - 1; i >= 0; i--) begin
        if (tail[i].eop) begin
          tail_skip = PTR_BITS'(i + 1);
        end
      end
    end
  end

  // Advance the pointers
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    if (i_wr_en) begin
      wr_ptr_nxt = wr_ptr_r + PTR_BITS'(i_wr_msg.len) + 1'b1;
    end

    if (i_clean) begin
      take_ptr_nxt   = tail_ptr + tail_skip;
      build_ptr_nxt  = tail_ptr + tail_skip;
      built_ends_nxt = '0;
    end else begin
      take_ptr_nxt   = i_take ? build_ptr_r : take_ptr_r;
      build_ptr_nxt  = build_ptr_r;
      built_ends_nxt = i_take ? '0 : built_ends_r;
      if (i_build) begin
        build_ptr_nxt  = build_ptr_r + PTR_BITS'(i_build_beats);
        built_ends_nxt = build_ends;
      end
    end

    unbuilt_nxt = wr_ptr_nxt - build_ptr_nxt;
  end

  // Count messages and the credit total
  assign freed = (i_take ? built_ends_r : '0) + COUNT_BITS'(i_clean && tail_pending);

  always_comb begin
    messages_nxt = messages_r + MESSAGE_BITS'(i_wr_en) - MESSAGE_BITS'(freed);
    if (i_xing_start) begin
      cred_total_nxt = LCRED_BITS'(CREDITS) - messages_nxt;
    end else begin
      cred_total_nxt = cred_total_r + LCRED_BITS'(freed);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      build_ptr_r <= '0;
      take_ptr_r <= '0;
      unbuilt_r <= '0;
      messages_r <= '0;
      built_ends_r <= '0;
      cred_total_r <= LCRED_BITS'(CREDITS);
      lost_r <= 1'b0;
      reload_r <= 1'b1;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      build_ptr_r <= build_ptr_nxt;
      take_ptr_r <= take_ptr_nxt;
      unbuilt_r <= unbuilt_nxt;
      messages_r <= messages_nxt;
      built_ends_r <= built_ends_nxt;
      cred_total_r <= cred_total_nxt;
      lost_r <= i_clean && tail_pending;
      reload_r <= i_clean;
    end
  end

  // Drive the total after this edge, so that the slot written with the run start already
  // carries the rebased value that the fabric side counts from
  assign o_cred_total = cred_total_nxt;
  assign o_lost_msg   = lost_r;

  // Check the sizes
  if (BEATS < 2 * BANKS || (BEATS & (BEATS - 1)) != 0) begin : g_beats_check
    $error("BEATS must be a power of two and at least 16");
  end
  if (CREDITS > TXQ_CREDITS) begin : g_credits_check
    $error("BEATS must not exceed TXQ_BEATS, because the credit totals are LCRED_BITS wide");
  end

`ifndef SYNTHESIS
  // Queue bounds
  a_beats_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_ptr_r - take_ptr_r) <= PTR_BITS'(BEATS));
  a_msgs_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) messages_r <= MESSAGE_BITS'(CREDITS));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> (messages_r - MESSAGE_BITS'(freed)) < MESSAGE_BITS'(CREDITS));
  a_build_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (build_ptr_r - take_ptr_r) <= (wr_ptr_r - take_ptr_r));
  a_unbuilt_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unbuilt_r == (wr_ptr_r - build_ptr_r));

  // No underflow
  a_build_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_build |-> i_build_beats <= o_head_beats);
  a_take_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take |-> MESSAGE_BITS'(built_ends_r) <= messages_r);

  // Flag window matches the stored beats
  for (genvar i = 0; i < FLIT_SLOTS; i++) begin : g_assert_window
    a_window_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!reload_r && PTR_BITS'(i) < unbuilt_r) |->
        window_r[i] == bank_out[build_bank+BANK_BITS'(i)].flags);
  end

  // Started tail lies within one message
  a_tail_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clean && tail_pending) |-> (tail_skip != '0 &&
      (wr_ptr_r - tail_ptr) >= tail_skip));

  // No stream flags in the message queue
  if (KIND == CH_MSG) begin : g_assert_message
    a_no_stream_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_en |-> !i_wr_msg.last && !i_wr_msg.nul);
  end
`endif

endmodule
