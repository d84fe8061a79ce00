// mh_probe unit testbench

module tb_mh_probe;
  import mh_pkg::*;

  localparam int unsigned STAMP_BITS = 16;
  localparam int unsigned FRAC_BITS = 5;
  localparam int unsigned TIME_BITS = STAMP_BITS + FRAC_BITS;
  localparam int unsigned STEPS = 1 << FRAC_BITS;
  localparam int unsigned DIES = 2;
  localparam int unsigned DIE_A = 0;
  localparam int unsigned DIE_B = 1;
  localparam int unsigned CYCLES = 1000000;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned DONE_WAIT = 40;
  localparam int unsigned PHY_DELAY_MAX = 32;

  typedef struct {
    int unsigned p;
    int unsigned q;
  } ratio_t;

  // One fabric edge at num/den link cycles, with the ratio of its hyperperiod
  typedef struct {
    longint num;
    longint den;
    int unsigned p;
    int unsigned q;
    bit after_change;
  } edge_t;

  // Inputs of one link cycle
  typedef struct {
    bit accept;
    bit accept_marker;
    bit take;
    bit take_marker;
    bit rx_accept;
    bit rx_marker;
    bit load;
    bit load_marker;
  } drive_t;

  ratio_t ratios[$];

  // Schedules, one entry per link cycle
  bit sync_at[DIES][CYCLES];
  bit read_at[DIES][CYCLES];
  byte unsigned p_at[DIES][CYCLES];
  byte unsigned q_at[DIES][CYCLES];
  edge_t edges[DIES][$];

  drive_t plan[DIES][int unsigned];

  logic clk;
  logic rst_n;
  int unsigned cyc;
  int unsigned seed;
  int unsigned errors;
  int unsigned tests;
  int unsigned late_reads;
  int unsigned unpaired_reads;
  int unsigned changed_tx;
  int unsigned changed_rx;
  bit pair_seen[256][256];
  int unsigned cursor[DIES];
  real worst_error;

  logic [DIES-1:0] sync;
  logic [DIES-1:0][RATIO_BITS-1:0] act_p;
  logic [DIES-1:0][RATIO_BITS-1:0] act_q;
  logic [DIES-1:0] arm;
  logic channel;
  logic [CLASS_BITS-1:0] marker_class;
  logic [DIES-1:0][CHANNELS-1:0] txs_ok;
  mh_tx_slot_t [DIES-1:0][CHANNELS-1:0] txs;
  logic [DIES-1:0] body_valid;
  logic [DIES-1:0] body_ready;
  mh_body_t [DIES-1:0] body;
  logic [DIES-1:0] rx_accept;
  mh_body_t [DIES-1:0] rx_body;
  logic [DIES-1:0] tx_done;
  logic [DIES-1:0][TIME_BITS-1:0] tx_time;
  logic [DIES-1:0] rx_done;
  logic [DIES-1:0][TIME_BITS-1:0] rx_time;

  // Die A sends the marker and die B receives it
  for (genvar die = 0; die < DIES; die++) begin : g_die
    mh_probe #(
        .STAMP_BITS(STAMP_BITS),
        .FRAC_BITS (FRAC_BITS)
    ) u_probe (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_sync      (sync[die]),
        .i_act_p     (act_p[die]),
        .i_act_q     (act_q[die]),
        .i_arm       (arm[die]),
        .i_channel   (channel),
        .i_class     (marker_class),
        .i_txs_ok    (txs_ok[die]),
        .i_txs       (txs[die]),
        .i_body_valid(body_valid[die]),
        .i_body_ready(body_ready[die]),
        .i_body      (body[die]),
        .i_rx_accept (rx_accept[die]),
        .i_rx_body   (rx_body[die]),
        .i_clean     (1'b0),
        .o_tx_done   (tx_done[die]),
        .o_tx_time   (tx_time[die]),
        .o_rx_done   (rx_done[die]),
        .o_rx_time   (rx_time[die])
    );
  end

  initial begin
    clk = 1'b0;
    forever #1000 clk = !clk;
  end

  function automatic int unsigned gcd(int unsigned a, int unsigned b);
    while (b != 0) begin
      int unsigned t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cyc, what);
  endtask

  // Every ratio of the specification
  task automatic build_ratios();
    for (int unsigned q = 1; q <= Q_MAX; q++) begin
      for (int unsigned p = 1; p <= q; p++) begin
        if (gcd(p, q) == 1 && 4 * p >= q) ratios.push_back('{p, q});
      end
    end
  endtask

  // Split the time line of each die into runs of one to three hyperperiods at one ratio.
  // Die A steps through the ratio list and die B picks at random.
  task automatic build_schedule(input int unsigned die);
    int unsigned start;
    int unsigned segment;
    int unsigned last_p;
    start   = 0;
    segment = 0;
    last_p  = 0;
    while (start < CYCLES) begin
      ratio_t r;
      int unsigned periods;
      r = (die == DIE_A) ? ratios[segment%ratios.size()] : ratios[$urandom_range(ratios.size()-1)];
      periods = $urandom_range(3, 1);
      for (int unsigned hp = 0; hp < periods; hp++) begin
        for (int unsigned k = 0; k < r.q && start + k < CYCLES; k++) begin
          sync_at[die][start+k] = (k == 0);
          p_at[die][start+k]    = byte'(r.p);
          q_at[die][start+k]    = byte'(r.q);
        end
        for (int unsigned j = 0; j < r.p; j++) begin
          longint num;
          longint read_cycle;
          num = longint'(start) * r.p + longint'(j) * r.q;
          edges[die].push_back('{num, longint'(r.p), r.p, r.q, (hp == 0) && (r.p != last_p)});

          // Mark the cycle whose inputs the link edge at or after F + T samples
          read_cycle = (num + longint'(r.p) - 1) / longint'(r.p);
          if (read_cycle < longint'(CYCLES)) read_at[die][int'(read_cycle)] = 1'b1;
        end
        start += r.q;
      end
      last_p = r.p;
      segment++;
    end
  endtask

  function automatic longint floor_div(input longint num, input longint den);
    longint quot = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) quot--;
    return quot;
  endfunction

  // Link cycle whose inputs the transmit read of a fabric edge samples
  function automatic longint ceil_cycle(input edge_t fabric_edge);
    return -floor_div(-fabric_edge.num, fabric_edge.den);
  endfunction

  // First fabric edge whose floor or ceiling is at least the given cycle. Requests only
  // move forward, so the search resumes where the last one ended.
  function automatic int edge_from(input int unsigned die, input longint cycle, input bit ceiling);
    for (int unsigned index = cursor[die]; index < edges[die].size(); index++) begin
      longint whole;
      whole = ceiling ? -floor_div(-edges[die][index].num, edges[die][index].den) :
          floor_div(edges[die][index].num, edges[die][index].den);
      if (whole >= cycle) begin
        cursor[die] = index;
        return int'(index);
      end
    end
    return -1;
  endfunction

  // Flit bodies and slots with or without the marker class
  function automatic mh_body_t make_body(input bit marker, input logic ch);
    mh_body_t flit;
    flit = '0;
    if (ch == 1'(CH_MSG)) begin
      flit.hdr.n0 = 3'd1;
    end else begin
      flit.hdr.n1 = 3'd1;
    end
    flit.hdr.ends[0]              = 1'b1;
    flit.beats[0][CLASS_BITS-1:0] = marker ? marker_class : marker_class + 1'b1;
    flit.beats[0][BEAT_BITS-1:8]  = (BEAT_BITS - 8)'({$urandom, $urandom});
    return flit;
  endfunction

  function automatic mh_msg_t make_msg(input bit marker);
    mh_msg_t msg;
    msg = '0;
    msg.data[0][CLASS_BITS-1:0] = marker ? marker_class : marker_class + 1'b1;
    return msg;
  endfunction

  // Drive the inputs of the cycle that starts now
  task automatic drive_cycle();
    for (int unsigned die = 0; die < DIES; die++) begin
      drive_t now;
      now             = plan[die].exists(cyc) ? plan[die][cyc] : '{default: 1'b0};

      // Refuse a transmit read in a cycle that pairs with no fabric edge
      if ((now.accept || now.load) && !read_at[die][cyc]) begin
        unpaired_reads++;
        fail($sformatf("die %0d transmit read in link cycle %0d, which pairs with no fabric edge",
                       die, cyc));
      end
      sync[die]       = sync_at[die][cyc];
      act_p[die]      = RATIO_BITS'(p_at[die][cyc]);
      act_q[die]      = RATIO_BITS'(q_at[die][cyc]);
      txs_ok[die]     = '0;
      txs[die]        = '0;
      body_valid[die] = now.take;
      body_ready[die] = now.take || ($urandom_range(1) == 1);
      body[die]       = make_body(now.take_marker, channel);
      rx_accept[die]  = now.rx_accept;
      rx_body[die]    = make_body(now.rx_marker, channel);
      if (now.accept) begin
        txs_ok[die][channel]    = 1'b1;
        txs[die][channel].valid = 1'b1;
        txs[die][channel].msg   = make_msg(now.accept_marker);
      end
      if (now.load) begin
        txs_ok[die][channel]        = 1'b1;
        txs[die][channel].out_load  = 1'b1;
        txs[die][channel].out_class = now.load_marker ? marker_class : marker_class + 1'b1;
      end
    end
  endtask

  always @(posedge clk) begin
    #1;
    cyc++;
    if (cyc < CYCLES) drive_cycle();
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic wait_until(input int unsigned cycle);
    while (cyc < cycle) @(posedge clk);
    #2;
  endtask

  // Put one more event into the plan of a die
  task automatic add_event(input int unsigned die, input int unsigned cycle, input string kind,
                           input bit marker);
    drive_t now;
    now = plan[die].exists(cycle) ? plan[die][cycle] : '{default: 1'b0};
    case (kind)
      "accept": begin
        now.accept        = 1'b1;
        now.accept_marker = marker;
      end
      "take": begin
        now.take        = 1'b1;
        now.take_marker = marker;
      end
      "rx_accept": begin
        now.rx_accept = 1'b1;
        now.rx_marker = marker;
      end
      "load": begin
        now.load        = 1'b1;
        now.load_marker = marker;
      end
      default: begin
        fail($sformatf("unknown event kind %s", kind));
      end
    endcase
    plan[die][cycle] = now;
  endtask

  // One marker from die A to die B. The read of the accepting edge, the flit hand-over,
  // the arrival after D link cycles, and the read of the edge that loads the marker into
  // die B's port register follow the crossing pairing. One marker in 16 waits up to 300
  // link cycles for a port that is not ready.
  task automatic run_one();
    int start;
    int index_a;
    int index_b;
    edge_t edge_a;
    edge_t edge_b;
    longint read_cycle;
    int second_read;
    longint depart;
    longint take_cycle;
    longint arrive;
    longint load_cycle;
    longint wait_cycles_b;
    int unsigned delay;
    longint expect_tx;
    longint expect_rx;
    longint got_tx;
    longint got_rx;
    longint slack;
    real error;

    channel      = 1'($urandom_range(1));
    marker_class = CLASS_BITS'($urandom_range(7));
    arm          = '1;
    wait_cycles(1);
    arm = '0;
    start = int'(cyc) + 2;

    // A decoy of another class ahead of the marker
    index_a = edge_from(DIE_A, longint'(start) + longint'($urandom_range(8)), 1);
    if (index_a < 0) begin
      fail("no fabric edge left on die A");
      return;
    end
    edge_a     = edges[DIE_A][index_a];
    read_cycle = -floor_div(-edge_a.num, edge_a.den);
    if (index_a > 0) begin
      longint decoy_cycle;
      decoy_cycle = ceil_cycle(edges[DIE_A][index_a-1]);
      if (decoy_cycle >= longint'(start)) add_event(DIE_A, int'(decoy_cycle), "accept", 1'b0);
    end
    add_event(DIE_A, int'(read_cycle), "accept", 1'b1);
    if (read_cycle != floor_div(edge_a.num, edge_a.den)) late_reads++;
    if (edge_a.after_change) changed_tx++;

    // Departure, a second marker that must be ignored, and the PHY delay
    take_cycle = read_cycle + 1 + longint'($urandom_range(12));
    depart     = take_cycle + 1;
    add_event(DIE_A, int'(take_cycle), "take", 1'b1);
    second_read = read_from(int'(take_cycle) + 1);
    if (second_read < 0) begin
      fail("no fabric edge left on die A for the second marker");
      return;
    end
    add_event(DIE_A, second_read, "accept", 1'b1);
    add_event(DIE_A, second_read + 1, "take", 1'b1);
    delay  = $urandom_range(PHY_DELAY_MAX);
    arrive = depart + longint'(delay);
    add_event(DIE_B, int'(arrive) + 1, "rx_accept", 1'b1);

    // Load into the port register at a fabric edge at least two cycles after the check stage
    wait_cycles_b = ($urandom_range(15) == 0) ? longint'($urandom_range(300)) :
        longint'($urandom_range(16));
    index_b = edge_from(DIE_B, arrive + 4 + wait_cycles_b, 0);
    if (index_b < 0) begin
      fail("no fabric edge left on die B");
      return;
    end
    edge_b     = edges[DIE_B][index_b];
    load_cycle = -floor_div(-edge_b.num, edge_b.den);
    if (index_b > 0) begin
      longint decoy_cycle;
      decoy_cycle = ceil_cycle(edges[DIE_B][index_b-1]);
      if (decoy_cycle >= arrive + 3) add_event(DIE_B, int'(decoy_cycle), "load", 1'b0);
    end
    add_event(DIE_B, int'(load_cycle), "load", 1'b1);
    if (index_b + 1 >= edges[DIE_B].size()) begin
      fail("no fabric edge left on die B for the second load");
      return;
    end
    add_event(DIE_B, int'(ceil_cycle(edges[DIE_B][index_b+1])), "load", 1'b1);
    if (edge_b.after_change || (int'(q_at[DIE_B][int'(load_cycle)]) != int'(edge_b.q)) ||
        (int'(p_at[DIE_B][int'(load_cycle)]) != int'(edge_b.p))) begin
      changed_rx++;
    end

    wait_until(int'(load_cycle) + DONE_WAIT);
    if (!tx_done[DIE_A] || !rx_done[DIE_B]) begin
      fail($sformatf("probe not done, tx %0b rx %0b", tx_done[DIE_A], rx_done[DIE_B]));
      return;
    end

    // Each half is the exact time rounded down to 1/32 link cycle
    expect_tx = floor_div(STEPS * (depart * edge_a.den - edge_a.num), edge_a.den);
    expect_rx = floor_div(STEPS * (edge_b.num - arrive * edge_b.den), edge_b.den);
    got_tx    = longint'(tx_time[DIE_A]);
    got_rx    = longint'(rx_time[DIE_B]);
    if (got_tx != expect_tx) begin
      fail($sformatf(
           "PROBE_TX %0d, expected %0d at %0d/%0d, edge %0d/%0d, depart %0d",
           got_tx,
           expect_tx,
           edge_a.p,
           edge_a.q,
           edge_a.num,
           edge_a.den,
           depart
           ));
    end
    if (got_rx != expect_rx) begin
      fail($sformatf(
           "PROBE_RX %0d, expected %0d at %0d/%0d, edge %0d/%0d, arrive %0d",
           got_rx,
           expect_rx,
           edge_b.p,
           edge_b.q,
           edge_b.num,
           edge_b.den,
           arrive
           ));
    end

    // The sum against F_B - F_A - D, scaled by both denominators
    slack = STEPS * (edge_b.num * edge_a.den - edge_a.num * edge_b.den -
                     longint'(delay) * edge_a.den * edge_b.den) -
        (got_tx + got_rx) * edge_a.den * edge_b.den;
    if (slack < 0 || slack >= 2 * edge_a.den * edge_b.den) begin
      fail($sformatf("sum %0d is not within 2/32 below the latency", got_tx + got_rx));
    end
    error = real'(slack) / real'(edge_a.den * edge_b.den) / real'(STEPS);
    if (error > worst_error) worst_error = error;
    pair_seen[ratio_index(edge_a.p, edge_a.q)][ratio_index(edge_b.p, edge_b.q)] = 1'b1;
    tests++;
  endtask

  // Arm one or both dies for the cycle that starts now
  task automatic arm_now(input logic [DIES-1:0] dies);
    arm = dies;
    wait_cycles(1);
    arm = '0;
  endtask

  // Link cycle of the transmit read for the first fabric edge of die A at or after a cycle
  function automatic int read_from(input int cycle);
    int index;
    index = edge_from(DIE_A, longint'(cycle), 1);
    if (index < 0) return -1;
    return int'(-floor_div(-edges[DIE_A][index].num, edges[DIE_A][index].den));
  endfunction

  // Link cycle of the transmit read that reports a load at the first fabric edge of die B
  // at or after a cycle
  function automatic int load_from(input int cycle);
    int index;
    index = edge_from(DIE_B, longint'(cycle), 0);
    if (index < 0) return -1;
    return int'(-floor_div(-edges[DIE_B][index].num, edges[DIE_B][index].den));
  endfunction

  // Plan a marker that completes both halves, with its acceptance and load on fabric edges
  task automatic plan_marker(input int from, input bit marker, output int read_cycle,
                             output int load_cycle);
    read_cycle = read_from(from);
    load_cycle = load_from(read_cycle + 4);
    if (read_cycle < 0 || load_cycle < 0) begin
      fail("no fabric edge left for the marker");
      return;
    end
    add_event(DIE_A, read_cycle, "accept", marker);
    add_event(DIE_A, read_cycle + 2, "take", marker);
    add_event(DIE_B, read_cycle, "rx_accept", marker);
    add_event(DIE_B, load_cycle, "load", marker);
  endtask

  // Expect the done bits of die A's transmit half and die B's receive half
  task automatic expect_done(input bit expected, input string what);
    if (tx_done[DIE_A] !== expected || rx_done[DIE_B] !== expected) begin
      fail($sformatf("%s: tx done %0b, rx done %0b, expected %0b", what, tx_done[DIE_A],
                     rx_done[DIE_B], expected));
    end
  endtask

  // An arm against events of the old arm in its own cycle, and field changes while armed
  task automatic run_arm_corners();
    int read_cycle;
    int load_cycle;
    int decoy_cycle;
    int tx_rise;
    int rx_rise;
    edge_t load_edge;
    longint expect_rx;
    logic [CLASS_BITS-1:0] armed_class;

    $display("phase: arm against events in the same cycle");
    channel      = 1'b0;
    marker_class = 3'd5;
    arm_now('1);

    // Time a marker without any arm in its way
    plan_marker(int'(cyc) + 4, 1'b1, read_cycle, load_cycle);
    tx_rise = -1;
    rx_rise = -1;
    while (cyc < load_cycle + DONE_WAIT) begin
      wait_cycles(1);
      if (tx_rise < 0 && tx_done[DIE_A]) tx_rise = int'(cyc) - read_cycle;
      if (rx_rise < 0 && rx_done[DIE_B]) rx_rise = int'(cyc) - load_cycle;
    end
    $display("  done bits rise %0d cycles after the read and %0d after the load", tx_rise, rx_rise);
    if (tx_rise < 0 || rx_rise < 0) fail("the timing marker was never measured");

    // Arm again in the cycle whose edge would raise each done bit
    arm_now('1);
    plan_marker(int'(cyc) + 4, 1'b1, read_cycle, load_cycle);
    while (cyc < load_cycle + DONE_WAIT) begin
      arm[DIE_A] = (int'(cyc) == read_cycle + tx_rise - 1);
      arm[DIE_B] = (int'(cyc) == load_cycle + rx_rise - 1);
      wait_cycles(1);
    end
    arm = '0;
    expect_done(1'b0, "done bit rising in the arm cycle");

    // Acceptance and arrival in the arm cycle are not the marker, the next message is
    decoy_cycle = read_from(int'(cyc) + 4);
    load_cycle  = load_from(decoy_cycle + 4);
    if (decoy_cycle < 0 || load_cycle < 0) begin
      fail("no fabric edge left for the decoy");
      return;
    end
    add_event(DIE_A, decoy_cycle, "accept", 1'b1);
    add_event(DIE_B, decoy_cycle, "rx_accept", 1'b1);
    add_event(DIE_A, decoy_cycle + 2, "take", 1'b1);
    add_event(DIE_B, load_cycle, "load", 1'b1);
    wait_until(decoy_cycle);
    arm_now('1);
    wait_until(load_cycle + DONE_WAIT);
    expect_done(1'b0, "marker taken in the arm cycle");
    plan_marker(int'(cyc) + 4, 1'b1, read_cycle, load_cycle);
    wait_until(load_cycle + DONE_WAIT);
    expect_done(1'b1, "first marker after the arm");

    // Change CHANNEL and CLASS without an arm. Events that match only the new fields are
    // ignored, and a message of the armed channel and class is still the marker.
    $display("phase: channel and class changed while armed");
    armed_class  = 3'd2;
    marker_class = armed_class;
    channel      = 1'b1;
    arm_now('1);
    channel      = 1'b0;
    marker_class = armed_class - 1'b1;
    plan_marker(int'(cyc) + 4, 1'b1, read_cycle, load_cycle);
    wait_until(load_cycle + DONE_WAIT);
    expect_done(1'b0, "events of the new channel and class");
    channel     = 1'b1;
    decoy_cycle = read_from(int'(cyc) + 4);
    read_cycle  = read_from(decoy_cycle + 1);
    load_cycle  = load_from(read_cycle + 4);
    if (decoy_cycle < 0 || read_cycle < 0 || load_cycle < 0) begin
      fail("no fabric edge left for the armed class");
      return;
    end
    // Keep the edge that load_from found, where the cursor of die B rests
    load_edge = edges[DIE_B][cursor[DIE_B]];
    add_event(DIE_A, decoy_cycle, "accept", 1'b1);
    add_event(DIE_A, read_cycle, "accept", 1'b0);
    add_event(DIE_A, read_cycle + 3, "take", 1'b0);
    add_event(DIE_B, read_cycle, "rx_accept", 1'b0);
    add_event(DIE_B, load_cycle, "load", 1'b0);
    wait_until(load_cycle + DONE_WAIT);
    expect_done(1'b1, "message of the armed channel and class");
    if (tx_time[DIE_A][TIME_BITS-1:FRAC_BITS] != STAMP_BITS'(4)) begin
      fail($sformatf("PROBE_TX measured %0d whole cycles, expected 4 from the armed class",
                     tx_time[DIE_A][TIME_BITS-1:FRAC_BITS]));
    end

    // Check the receive half from the word accepted at read_cycle to the load edge
    expect_rx = floor_div(STEPS * (load_edge.num - (longint'(read_cycle) - 1) * load_edge.den),
                          load_edge.den);
    if (longint'(rx_time[DIE_B]) != expect_rx) begin
      fail($sformatf(
           "PROBE_RX %0d, expected %0d from the armed class at %0d/%0d",
           rx_time[DIE_B],
           expect_rx,
           load_edge.p,
           load_edge.q
           ));
    end
  endtask

  // Plan one class 0 message on the message channel from a sender to the other die, with
  // its acceptance and load on fabric edges, and give the link cycle of the load
  task automatic plan_unarmed(input int unsigned sender, input int from, output int load_cycle);
    int unsigned receiver;
    int index;
    int read_cycle;
    receiver   = DIES - 1 - sender;
    load_cycle = -1;
    index      = edge_from(sender, longint'(from), 1);
    if (index < 0) return;
    read_cycle = int'(ceil_cycle(edges[sender][index]));
    index      = edge_from(receiver, longint'(read_cycle) + 4, 0);
    if (index < 0) return;
    load_cycle = int'(ceil_cycle(edges[receiver][index]));
    add_event(sender, read_cycle, "accept", 1'b1);
    add_event(sender, read_cycle + 2, "take", 1'b1);
    add_event(receiver, read_cycle, "rx_accept", 1'b1);
    add_event(receiver, load_cycle, "load", 1'b1);
  endtask

  // Send class 0 messages on the message channel both ways without an arm, and expect
  // both halves idle on both dies
  task automatic run_unarmed(input string when);
    int load_cycle;
    $display("phase: class 0 messages both ways without an arm %s", when);
    channel      = 1'(CH_MSG);
    marker_class = '0;
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned sender = 0; sender < DIES; sender++) begin
        plan_unarmed(sender, int'(cyc) + 4, load_cycle);
        if (load_cycle < 0) begin
          fail("no fabric edge left for a message without an arm");
          return;
        end
        wait_until(load_cycle + DONE_WAIT);
      end
    end
    for (int unsigned die = 0; die < DIES; die++) begin
      $display("  die %0d: tx done %0b, rx done %0b, PROBE_TX %0d, PROBE_RX %0d", die,
               tx_done[die], rx_done[die], tx_time[die], rx_time[die]);
      if (tx_done[die] !== 1'b0 || rx_done[die] !== 1'b0 || tx_time[die] !== '0 ||
          rx_time[die] !== '0) begin
        fail($sformatf("die %0d measured a message %s", die, when));
      end
    end
  endtask

  // Check the probes idle after power-up and after a second reset, then arm them for the
  // same channel and class and expect the next message measured
  task automatic run_unarmed_resets();
    int read_cycle;
    int load_cycle;
    run_unarmed("after power-up");
    rst_n = 1'b0;
    wait_cycles(RESET_CYCLES);
    rst_n = 1'b1;
    wait_cycles(2 * Q_MAX);
    run_unarmed("after a reset");

    $display("phase: class 0 message on the message channel after an arm");
    arm_now('1);
    plan_marker(int'(cyc) + 4, 1'b1, read_cycle, load_cycle);
    wait_until(load_cycle + DONE_WAIT);
    expect_done(1'b1, "message after the arm");
  endtask

  // Markers from die A to die B over the whole schedule, then the arm corners
  task automatic run_markers();
    int unsigned ratio_seen_a;
    int unsigned pairs;

    $display("phase: markers from die A to die B");
    while (cyc + 1000 < CYCLES && errors < 20) begin
      run_one();
      if (tests % 4000 == 0 && tests != 0) $display("  %0d markers, %0d errors", tests, errors);
    end

    ratio_seen_a = 0;
    pairs        = 0;
    foreach (pair_seen[a, b]) begin
      if (pair_seen[a][b]) pairs++;
    end
    for (int unsigned a = 0; a < ratios.size(); a++) begin
      for (int unsigned b = 0; b < ratios.size(); b++) begin
        if (pair_seen[a][b]) begin
          ratio_seen_a++;
          break;
        end
      end
    end
    $display("  markers %0d, transmit ratios %0d of %0d, ratio pairs %0d", tests, ratio_seen_a,
             ratios.size(), pairs);
    $display("  late transmit reads %0d, edges after a ratio change %0d sent, %0d received",
             late_reads, changed_tx, changed_rx);
    $display("  worst PROBE_TX + PROBE_RX below the latency: %0.4f link cycles", worst_error);
    $display("  transmit reads in cycles that pair with no fabric edge %0d", unpaired_reads);
    run_arm_corners();
    if (ratio_seen_a != ratios.size()) fail("not every ratio was measured on the transmit side");
    if (late_reads == 0 || changed_tx == 0 || changed_rx == 0) fail("a corner was not reached");
  endtask

  function automatic int unsigned ratio_index(input int unsigned p, input int unsigned q);
    foreach (ratios[index]) begin
      if (ratios[index].p == p && ratios[index].q == q) return index;
    end
    return 0;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors       = 0;
    tests        = 0;
    late_reads   = 0;
    unpaired_reads = 0;
    changed_tx   = 0;
    changed_rx   = 0;
    worst_error  = 0.0;
    cyc          = 0;
    arm          = '0;
    channel      = 1'b0;
    marker_class = '0;

    build_ratios();
    $display("phase: schedules for %0d ratios over %0d link cycles", ratios.size(), CYCLES);
    build_schedule(DIE_A);
    build_schedule(DIE_B);
    drive_cycle();

    rst_n = 1'b0;
    wait_cycles(RESET_CYCLES);
    rst_n = 1'b1;
    wait_cycles(2 * Q_MAX);
    cursor = '{default: 0};

    // Run the unarmed checks alone when asked, so the marker runs keep their stimulus
    if ($test$plusargs("unarmed")) begin
      run_unarmed_resets();
    end else begin
      run_markers();
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
