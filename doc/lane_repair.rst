Lane repair and deskew controller
=================================

``mh_lane_repair`` sits between a link layer, such as the adapter ``mh_d2d``,
and a PHY with L = 16 + SPARE_LANES physical lanes in each direction. Each lane
carries a 32-bit word per link cycle each way. On the link-layer side the
block presents the adapter's PHY interface mirrored, with a 512-bit word and
a valid in each direction and a link-enable and link-up handshake. Any link
layer that drives a 512-bit word per link cycle with that handshake can use
it, and the block works alone without the adapter.

Before it carries data, each pair of controllers trains the link. Every
physical lane sends training frames. Each receiver locks its lanes to bit
and word boundaries, removes the skew between them, tests them and builds a
receive mask of good lanes. The two sides then exchange their masks through
the frames, so that each transmitter uses exactly the lanes that the far
receiver chose. Once both sides agree, the link comes up, the link layer
starts sending, and a start-of-data word marks the first data word on every
selected lane. In data mode the 16 logical lanes of the 512-bit word travel on
the 16 lowest-numbered good lanes of each direction, so up to SPARE_LANES bad
lanes per direction are repaired. Each direction has its own mask and map.

Any fault in data mode, or a restart of the far side, ends the attempt. The
block then turns every transmitter off for a fixed time, which the far side
sees as every lane down, and both sides train again.


Clock domains
-------------

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Domain
     - Clock
     - Contents
   * - link
     - ``i_lnk_clk``, 320 MHz
     - Transmitter, lane aligners, receiver, training state machine,
       register file
   * - APB
     - ``i_apb_clk``, unrelated, at most 200 MHz
     - The APB4 slave front end

The PHY presents received lane words already retimed to the link clock, so
everything but the APB front end runs on the link clock. The APB clock may
run at any frequency up to 200 MHz, at which its logic and the register
crossing are timed.

.. code-block:: text

    link layer                  mh_lane_repair                                      PHY lanes
    i_tx_data/valid  --> mh_lane_tx: frames, SOD, remap      --> o_lane_tx_data[L], o_lane_tx_en[L]
    o_rx_data/valid  <-- mh_lane_rx: deskew, votes, remap    <-- mh_lane_align x L <-- i_lane_rx_data[L], i_lane_rx_ok[L]
    i_link_en        --> mh_lane_train: attempts, exchange, restarts
    o_link_up        <--
                         mh_lane_regs: APB4 registers, counters, interrupt


Sizes and limits
----------------

The constants are fixed in ``mh_lane_pkg``. The rest of this specification
refers to them by name.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Name
     - Value
     - Meaning
   * - SPARE_LANES
     - 0 to 4, default 2
     - Parameter of ``mh_lane_repair``, spare lanes per direction
   * - LANES
     - 16 + SPARE_LANES
     - Physical lanes per direction, so at most 20
   * - FRAME_WORDS
     - 8
     - Lane words per training frame
   * - TX_OFF_CYCLES
     - 128
     - Link cycles that every transmitter stays off at the start of each
       attempt
   * - LOCK_FRAMES
     - 4
     - Consecutive frames with a marker at one slip and good info CRCs that
       lock a lane
   * - LOCK_WAIT_CYCLES
     - 512
     - Link cycles of the lock wait
   * - DESKEW_WORDS
     - 5
     - Marker phases in the deskew window, so the delay line holds 0 to 4
       words
   * - TEST_FRAMES
     - 96 to 65,535, default 128
     - Frames of the lane test (register). The lower limit TEST_FRAMES_MIN
       makes the test outlast a far side's restart and its whole lock wait,
       8 x 96 = 768 > TX_OFF_CYCLES + LOCK_WAIT_CYCLES + 2 (D + DETECT_MAX +
       REACTION_CYCLES) = 758 at D = 32, which the model of Model-checked
       rules needs to bound the restarts
   * - ERR_LIMIT
     - 0 to 65,535, default 0
     - Most errors that a good lane may show in the test (register)
   * - TRAIN_TIMEOUT
     - 1 to 1,048,575, default 16,384
     - Link cycles from the start of the lock wait to the start of data
       (register)
   * - SOD_VOTES
     - 9
     - Selected lanes that must show the start-of-data word in one word
   * - REACTION_CYCLES
     - 3
     - Link cycles from a restart cause to the outputs going low
   * - DETECT_MAX
     - 24
     - Link cycles within which the PHY must report a change of the far
       transmit enable, beyond the PHY delay (see PHY requirements)
   * - PHY delay D
     - 0 to 32
     - Link cycles, the range for which correctness is specified
   * - Skew
     - 0 to 127 UI
     - Lane-to-lane skew within one direction, with 32 UI per link cycle
   * - TX_LATENCY
     - 2
     - Link cycles from ``i_tx_data`` to ``o_lane_tx_data``
   * - RX_LATENCY
     - 4
     - Link cycles from the latest lane's word at ``i_lane_rx_data`` to
       ``o_rx_data``


Ports
-----

All resets are synchronous and active low. A port is sampled and driven on
the rising edge of the clock of its domain. The Reset column gives the value
of an output while its domain is in reset (see Resets). The lane ports are
packed arrays ``logic [LANES-1:0][31:0]``, with physical lane l in element l.

.. list-table::
   :header-rows: 1
   :widths: 22 6 14 9 9 40

   * - Port
     - Dir
     - Width
     - Domain
     - Reset
     - Meaning
   * - ``i_lnk_clk``
     - in
     - 1
     - link
     - n/a
     - Link clock, 320 MHz
   * - ``i_lnk_rst_n``
     - in
     - 1
     - link
     - n/a
     - Link-domain reset
   * - ``i_apb_clk``
     - in
     - 1
     - APB
     - n/a
     - APB clock
   * - ``i_apb_rst_n``
     - in
     - 1
     - APB
     - n/a
     - APB-domain reset, which also resets the register file
   * - ``i_tx_data``
     - in
     - 512
     - link
     - n/a
     - Word from the link layer (the adapter's ``o_phy_tx_data``)
   * - ``i_tx_valid``
     - in
     - 1
     - link
     - n/a
     - Word valid (``o_phy_tx_valid``)
   * - ``o_rx_data``
     - out
     - 512
     - link
     - 0
     - Word to the link layer (``i_phy_rx_data``), 0 while ``o_rx_valid``
       is low
   * - ``o_rx_valid``
     - out
     - 1
     - link
     - 0
     - Word valid (``i_phy_rx_valid``), high in every cycle of receive data
       mode
   * - ``i_link_en``
     - in
     - 1
     - link
     - n/a
     - Request to bring the link up (``o_phy_link_en``)
   * - ``o_link_up``
     - out
     - 1
     - link
     - 0
     - The link is up (``i_phy_link_up``)
   * - ``o_lane_tx_data``
     - out
     - [LANES-1:0][31:0]
     - link
     - 0
     - Transmit word of each physical lane, 0 while its enable is low
   * - ``o_lane_tx_en``
     - out
     - [LANES-1:0]
     - link
     - 0
     - Drive the lane
   * - ``i_lane_rx_data``
     - in
     - [LANES-1:0][31:0]
     - link
     - n/a
     - Receive word of each physical lane, retimed to the link clock
   * - ``i_lane_rx_ok``
     - in
     - [LANES-1:0]
     - link
     - n/a
     - Signal detected and receiver locked, per lane
   * - ``i_apb_psel``
     - in
     - 1
     - APB
     - n/a
     - APB4 PSEL
   * - ``i_apb_penable``
     - in
     - 1
     - APB
     - n/a
     - APB4 PENABLE
   * - ``i_apb_pwrite``
     - in
     - 1
     - APB
     - n/a
     - APB4 PWRITE
   * - ``i_apb_paddr``
     - in
     - 12
     - APB
     - n/a
     - APB4 PADDR, a byte address
   * - ``i_apb_pwdata``
     - in
     - 32
     - APB
     - n/a
     - APB4 PWDATA
   * - ``i_apb_pstrb``
     - in
     - 4
     - APB
     - n/a
     - APB4 PSTRB, one bit per byte of PWDATA
   * - ``i_apb_pprot``
     - in
     - 3
     - APB
     - n/a
     - APB4 PPROT, accepted and ignored
   * - ``o_apb_prdata``
     - out
     - 32
     - APB
     - 0
     - APB4 PRDATA
   * - ``o_apb_pready``
     - out
     - 1
     - APB
     - 0
     - APB4 PREADY
   * - ``o_apb_pslverr``
     - out
     - 1
     - APB
     - 0
     - APB4 PSLVERR
   * - ``o_irq``
     - out
     - 1
     - link
     - 0
     - Interrupt, a level. It is 0 while the register file is in reset and
       keeps its value through a link reset.


Lanes
-----

Lane map
~~~~~~~~

In data mode logical lane i (0 to 15) carries bits [32i+31:32i] of the
512-bit word. Each receiver decides a receive mask, the set of its good
physical lanes, and selects the 16 lowest-numbered of them. Logical lane i is
received from the i-th good lane counting from 0, which is physical lane
i + (number of bad lanes below it). The far transmitter applies the same mask,
so its physical lane p carries logical lane j = (number of good lanes below
p) when p is good and j < 16. Only selected lanes carry data. Each logical
lane therefore has SPARE_LANES + 1 possible physical lanes.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Receive mask (LANES = 18)
     - Physical lanes of logical lanes 0 to 15
     - Unselected lanes
   * - all good
     - 0 to 15
     - 16, 17
   * - lane 3 bad
     - 0 to 2, 4 to 16
     - 17
   * - lanes 0 and 9 bad
     - 1 to 8, 10 to 17
     - none

Bit order, delay and slip
~~~~~~~~~~~~~~~~~~~~~~~~~

Bit 0 of a lane word goes on the wire first. Each lane is a bit stream in
which bit b of the word sent in cycle t is stream bit 32t + b. The PHY delays
lane l by u_l = 32D + s_l UI, where D is the PHY delay in link cycles and s_l
the lane's skew in UI. Stream bit n therefore arrives as bit (n + u_l) mod 32
of the word that ``i_lane_rx_data`` shows in cycle floor((n + u_l) / 32).

Each lane's aligner registers its input twice, in in_r and then in in_rr, and
forms the aligned word as ``{in_r, in_rr}[32 - slip +: 32]``. With slip 0
that is in_r itself. The slip (0 to 31) is the number of bits of a lane word
that arrived in the earlier of the two received words, so a lane that is
locked has slip = (32 - (u_l mod 32)) mod 32. The aligned word is
registered, then passes a delay line of 0 to 4 words, and the deskewed word
is registered again.

The receive pipeline runs as follows, counting from cycle c, in which the
last bit of a lane word is on ``i_lane_rx_data``, with d the lane's delay in
words.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Register output
   * - c + 1
     - in_r holds the received word
   * - c + 2
     - The aligned register holds the aligned word (delay-line tap 0)
   * - c + 2 + d
     - Delay-line tap d
   * - c + 3 + d
     - The deskewed register holds the tap that the lane's delay selects
   * - c + 4 + d
     - ``o_rx_data`` holds the remap of the 16 selected lanes

The latest lane of the deskew window has delay 0, and every other lane is
delayed to match it.


Training frames
---------------

During training every lane carries frames of FRAME_WORDS lane words. All lanes
send in lockstep from one frame counter, so word k of a frame is on every lane
in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Word
     - Name
     - Contents
   * - 0
     - FRAME_MARKER
     - 0xB4F21C6D
   * - 1
     - STATE
     - Info word with the lane number, frame number and flags
   * - 2
     - RX_MASK
     - Info word with the sender's receive mask
   * - 3
     - TX_MASK
     - Info word with the mask that the sender's transmitter applies
   * - 4 to 7
     - PRBS
     - PRBS-31 words

Info words
~~~~~~~~~~

An info word holds a 24-bit payload in bits [31:8] and its CRC-8 in bits
[7:0]. The CRC-8 has the polynomial x^8 + x^2 + x + 1 (0x07) and the initial
value 0xFF, with no reflection and no final XOR. It runs over the 24 payload
bits from bit 23 down to bit 0 (function ``crc8`` of ``mh_lane_pkg``).

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 52

   * - Word
     - Payload bits
     - Field
     - Value
   * - STATE
     - [23:19]
     - lane
     - The physical lane on which the word is sent
   * -
     - [18:15]
     - frame
     - Frame number, 0 in the first frame of an attempt, plus 1 per frame,
       wrapping at 16
   * -
     - [12]
     - RX_DONE
     - The sender's receive mask is decided
   * -
     - [13]
     - TX_MAPPED
     - The sender's transmitter applies a far mask
   * -
     - [14]
     - READY
     - The sender is READY (see Exchange)
   * -
     - [11:0]
     - zero
     -
   * - RX_MASK
     - [19:0]
     - rx_mask
     - The sender's receive mask, bit l for physical lane l, 0 before
       RX_DONE
   * -
     - [23:20]
     - zero
     -
   * - TX_MASK
     - [19:0]
     - tx_mask
     - The mask that the sender's transmitter applies, 0 before TX_MAPPED
   * -
     - [23:20]
     - zero
     -

Masks are zero-extended to 20 bits. The flags and masks are sampled once per
frame, in the cycle in which the marker is formed, so all lanes and all three
info words of one frame carry one record.

Neither FRAME_MARKER nor SOD_WORD is a valid info word. The following check
values follow from the definitions above.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Info word
     - Value
   * - STATE, lane 0, frame 0, no flags
     - 0x0000002B
   * - STATE, lane 5, frame 3, RX_DONE
     - 0x299000B3
   * - RX_MASK, mask 0x3FFFF
     - 0x03FFFFB2

PRBS words
~~~~~~~~~~

Words 4 to 7 carry a PRBS-31 with b[n] = b[n-31] xor b[n-28]
(x^31 + x^28 + 1), and word bit 0 is the earliest bit. Each physical lane
runs its own generator. At the start of every attempt it is seeded with the
31-bit history {26'h3FFFFFF, lane[4:0]}, in which history bit k is the bit
sent k + 1 places before the next (functions ``prbs_seed`` and ``prbs_word``
of ``mh_lane_pkg``). The generator advances only in words 4 to 7, so the
sequence runs on across frames, 128 bits per frame.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Lane
     - Words 4 to 7 of frame 0
   * - 0
     - 0x03800000, 0x01F80000, 0x00E38000, 0x007FF800
   * - 1
     - 0x4B800000, 0x21780000, 0x12AB8000, 0x087F7800

Start-of-data word
~~~~~~~~~~~~~~~~~~

SOD_WORD = 0x5A0F96E1 marks the start of data on each selected lane (see
Start of data).


Training
--------

A training attempt runs through the states below, which STATUS.STATE shows.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Value
     - State
     - Meaning
   * - 0
     - OFF
     - Every transmitter off for TX_OFF_CYCLES link cycles
   * - 1
     - WAIT_EN
     - Transmitters off, waiting for ``i_link_en``
   * - 2
     - LOCK
     - Frames are sent. The lanes hunt for their markers until the end of
       the lock wait.
   * - 3
     - TEST
     - Deskew, lane test and evaluation
   * - 4
     - EXCHANGE
     - From RX_DONE until READY
   * - 5
     - READY
     - READY, with ``o_link_up`` low
   * - 6
     - LINKED
     - ``o_link_up`` high, before receive data mode
   * - 7
     - DATA
     - Receive data mode

Attempt and transmitter
~~~~~~~~~~~~~~~~~~~~~~~

After a link reset the state is OFF. Every attempt, the first after reset
included, starts in OFF with every transmitter off for exactly TX_OFF_CYCLES
link cycles, and then waits in WAIT_EN, still with every transmitter off,
until ``i_link_en`` is high. The attempt then starts, and CNT_ATTEMPTS counts
it. In this specification the attempt starts TX_LATENCY cycles before its
first word is on the lanes. That word is the marker of frame 0, and it goes
out on all LANES lanes together, with every ``o_lane_tx_en`` rising in the
same cycle. The frame number starts at 0 and the PRBS generators start from
their seeds. Every lane sends frames until the start of data.

The receiver is cleared in OFF and WAIT_EN and starts its steps when the
attempt starts. A lane takes part while its ``i_lane_rx_ok`` is high.

Lock
~~~~

The lock wait starts in the first cycle of the attempt in which any lane has
``i_lane_rx_ok`` high, and lasts LOCK_WAIT_CYCLES link cycles. A side whose
far side never transmits therefore stays in LOCK.

Each lane with ``i_lane_rx_ok`` high hunts for its marker. It watches the
aligned words at its current slip, and if no FRAME_MARKER has appeared within
8 words at this slip, it moves to slip + 1 (mod 32). After a marker it
expects the next one exactly 8 words later. The lane is locked once the
marker has appeared at one slip in LOCK_FRAMES consecutive frames, each with
all three info-word CRCs good. A missing marker or a bad info CRC before
lock restarts the hunt at the next slip. A locked lane keeps its slip for the
rest of the attempt and never relocks. A lane spends FRAME_WORDS + 2 link
cycles at each slip, because its marker flag settles for two cycles after a
slip, so with a clean signal it locks within 341 link cycles (43 frames) of
the start of its hunt, unless a marker pattern at a wrong slip costs it one
more frame.

At lock the lane records its marker phase, the value (0 to 7) of the
receiver's free-running 3-bit word counter in the cycle in which its marker
is in its aligned register. Its markers keep that phase for the attempt.
LANE_STATUS.LOCKED reads 1 from the lock until the attempt ends, whatever
``i_lane_rx_ok`` does afterwards.

Deskew
~~~~~~

At the end of the lock wait the receiver chooses the deskew window among the
lanes that are locked. A window is DESKEW_WORDS consecutive phases modulo 8,
w to w + 4 for a start w of 0 to 7. The receiver takes the window that holds
the most locked lanes, and on a tie the one with the smallest w. Locked lanes
outside it are bad (SKEW). With no lane locked the window is w = 0 and the
attempt goes on to fail at the evaluation.

With rel(p) = (p - w) mod 8 and late the largest rel of a lane in the window,
each window lane gets the delay late - rel(phase), 0 to 4 words. After the
delays are applied, the markers of all window lanes leave the delay line in
the same cycle, the common marker, every 8 cycles. A skew of s UI spreads the
markers over at most floor(s / 32) + 2 phases, so every skew up to 127 UI
fits into the window, whatever the bit offset of the earliest lane. A lane
that locks only after the end of the lock wait is not in the window and is
bad (SKEW).

The phases alone cannot order two groups of lanes exactly four phases apart,
as when one group is 97 to 127 UI later than another and no lane lies
between them. The windows w and w + 4 mod 8 then hold the same lanes, and the
one with the smaller w may put the later group first. The receiver checks
the order at the first common marker after the delays are applied, whenever
the window w + 4 mod 8 holds as many locked lanes as w and the window lanes sit
at rel 0 and rel 4. If the bitwise majority of the frame numbers of the rel 4
lanes, over their STATE words with a good CRC, is one more (mod 16) than that
of the rel 0 lanes, the rel 4 lanes are in fact the earlier ones. The
receiver then takes the window w + 4 mod 8, applies its delays, and starts
the test at the second common marker after them. Otherwise the window w stays.
Either way the test starts within 40 link cycles of the end of the lock
wait.

Test
~~~~

The test starts at the second common marker after the delays are applied,
because the first frame refills the PRBS checkers, and lasts TEST_FRAMES
frames. It starts within 40 link cycles of the end of the lock wait (see Deskew). For each
window lane the receiver counts errors on the deskewed words as follows:

- word 0 other than FRAME_MARKER counts 1,
- an info word with a bad CRC counts 1, and
- in words 4 to 7, each bit that differs from the PRBS bit predicted from the
  31 PRBS bits received before it on that lane counts 1. The check is
  self-synchronizing, so one flipped bit counts up to 3 errors.

The count saturates at 0xFFFF, and lanes outside the window count nothing.
In every test frame the receiver also checks the STATE word of each window
lane that has a good CRC:

- a lane field other than the physical lane number marks the lane bad
  (NUMBER), and
- a frame number other than the reference marks the lane bad (FRAME). The
  reference is the bitwise majority of the frame numbers over the window
  lanes whose STATE word has a good CRC, with a tie in a bit giving 0.

Evaluation
~~~~~~~~~~

The evaluation follows within 3 link cycles of the end of the test. A lane
is good unless one of the reasons below applies, and LANE_STATUS.REASON shows
the first that does.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Value
     - Reason
     - The lane is bad because
   * - 0
     - GOOD
     - The lane is good
   * - 1
     - DISABLED
     - Its bit is set in LANE_DISABLE
   * - 2
     - NO_LOCK
     - It never locked in this attempt
   * - 3
     - SKEW
     - It locked outside the deskew window
   * - 4
     - FELL
     - Its ``i_lane_rx_ok`` was low in a cycle after it locked in this
       attempt
   * - 5
     - NUMBER
     - It showed a wrong lane number in the test
   * - 6
     - FRAME
     - It showed a wrong frame number in the test
   * - 7
     - ERRORS
     - Its error count exceeds ERR_LIMIT

LANE_DISABLE acts only here. A disabled lane still locks, joins the deskew
window and votes like any other lane until the evaluation.

The receive mask is the set of good lanes. With 16 or more good lanes the
receiver sets RX_DONE, and the mask and the receive map are frozen for the
rest of the attempt. The selected lanes are the 16 lowest-numbered good
lanes. With fewer than 16 good lanes the attempt fails with FEW_LANES and
restarts (see Restarts and ends).

Exchange
~~~~~~~~

Each side reads the far side's record (flags, rx_mask and tx_mask) from the
deskewed info words by a vote of its lanes. Before RX_DONE the voting lanes
are the window lanes that are locked and have not fallen, and from RX_DONE on
they are the 16 selected lanes. Votes start at the first common marker after
the deskew.

In each frame, a voting lane contributes when its three info words all have
good CRCs and its lane field is right. The frame's record is the bitwise
majority over the contributing lanes, with a tie in a bit giving 0. The
frame is valid when at least ceil(V / 2) contributing lanes carry exactly
that record, V being the number of voting lanes. A record is read when two
consecutive frames are valid with the same record, and every further frame
that is valid with the same record reads it again.

The side moves on as follows. Each flag, once set, stays set until the
attempt ends.

#. TX_MAPPED. When a read record has RX_DONE and its rx_mask has at least 16
   bits set below bit LANES, the transmitter applies that rx_mask and sets
   TX_MAPPED. Bits at and above LANES are ignored. This happens once per
   attempt, and later reads do not change the applied mask. The transmit map
   is built from it, and TX_MASK shows it.
#. READY. The side is READY when RX_DONE and TX_MAPPED are set and a read
   record has TX_MAPPED with a tx_mask equal to this side's receive mask.
#. Link up. ``o_link_up`` rises when the side is READY and a read record has
   READY, or when the side takes SOD.

TX_MAPPED can be set before the side's own RX_DONE.

Start of data
~~~~~~~~~~~~~

The first cycle c in which ``o_link_up`` and ``i_tx_valid`` are both high
starts transmit data mode. The transmitter puts SOD_WORD on each of the 16
selected lanes of its applied mask in cycle c + 1, in place of whatever frame
word was due, and the link-layer word of cycle c is on the lanes in cycle
c + 2. From then on the word of every cycle follows TX_LATENCY cycles later.
From cycle c + 1 on, ``o_lane_tx_en`` is high only on the 16 selected lanes,
and the unselected lanes are off with data 0. Transmit data mode lasts until
the attempt ends. STATUS.TX_DATA shows it.

A READY receiver takes SOD when at least SOD_VOTES of its 16 selected lanes
show SOD_WORD in the same deskewed word. It takes SOD in the link cycle after
that word, the cycle before ``o_rx_valid`` rises. SOD wins a tie with the
timeout in that cycle. ``o_rx_valid`` is high from the next word on, in every cycle until the attempt ends, and the first valid word is
the far link layer's first word. This is receive data mode, which
STATUS.RX_DATA and the state DATA show. In data mode every word is carried,
with no framing, scrambling or gap.

Restarts and ends
~~~~~~~~~~~~~~~~~

Each cause below ends the attempt and starts a new one in OFF, with its off
time. The attempt ends in data mode when the cause is present in a cycle
after the cycle in which the receiver took SOD, and before data mode
otherwise. An attempt that ends before data mode is counted in CNT_FAILED,
and LAST_FAIL shows its cause. An attempt that ends in data mode is counted
in the CNT_END counter of its cause, and LAST_END shows the cause.

.. list-table::
   :header-rows: 1
   :widths: 26 38 18 18

   * - Cause
     - When it acts
     - Before data mode
     - In data mode
   * - ``i_link_en`` low
     - LOCK and later states
     - LINK_EN
     - LINK_EN
   * - ``i_tx_valid`` low
     - In transmit data mode
     - LINK_EN
     - LINK_EN
   * - Software retrain (a 1 written to CTRL.RETRAIN)
     - LOCK and later states
     - RETRAIN
     - RETRAIN
   * - Far restart, when F of the N lanes that locked in this attempt have
       ``i_lane_rx_ok`` low and 2F > N
     - Before RX_DONE (LOCK, TEST)
     - FAR_RESTART
     - n/a
   * - Lane down, when a selected lane has ``i_lane_rx_ok`` low, as a level
     - From RX_DONE on
     - LANE_DOWN
     - LANE_DOWN
   * - Timeout, when TRAIN_TIMEOUT link cycles have passed since the start
       of the lock wait without SOD
     - From the start of the lock wait until the receiver takes SOD
     - TIMEOUT
     - n/a
   * - Fewer than 16 good lanes
     - At the evaluation
     - FEW_LANES
     - n/a

The timeout is reached in cycle s + TRAIN_TIMEOUT, where s is the first cycle
of the lock wait, unless the receiver took SOD in that cycle or before. An
attempt that times out is counted in CNT_TIMEOUT as well as in CNT_FAILED.
The timer keeps running while the side is READY or LINKED, so a side that
never receives the far side's SOD restarts.

Before RX_DONE, a fall of ``i_lane_rx_ok`` on a lane that locked only marks
that lane FELL, unless the far-restart rule fires, and a fall on a lane that
has not locked is ignored. From RX_DONE on, unselected lanes are ignored,
because the far transmitter turns them off at its start of data. In OFF
and WAIT_EN no cause acts, and a retrain request is dropped.

When several causes are present in one cycle, one restart follows and is
counted once, with the cause that comes first in this order: ``i_link_en``
or ``i_tx_valid`` low, software retrain, lane down or far restart, timeout,
fewer than 16 good lanes.

A cause is present in cycle c when the condition of its row holds in cycle c
at the block's inputs, as with ``i_link_en`` low or a selected lane's
``i_lane_rx_ok`` low in cycle c, when the register file performs the retrain
write in cycle c, when the timeout is reached in cycle c, or when an
evaluation with fewer than 16 good lanes takes place in cycle c. From cycle c + REACTION_CYCLES at the
latest, ``o_link_up``, ``o_rx_valid`` and every ``o_lane_tx_en`` are low,
and ``o_rx_data`` is 0. Every transmitter stays off for at least
TX_OFF_CYCLES cycles, counted from the first cycle in which all are low.
While ``i_link_en`` stays high, they stay off for at most TX_OFF_CYCLES + 4
cycles, because OFF lasts exactly TX_OFF_CYCLES cycles and is followed by
WAIT_EN and the transmit pipeline.

Note that the far receiver goes on delivering words for a while after one
side ends data mode. It stays in data mode until its selected lanes show
``i_lane_rx_ok`` low, up to D + DETECT_MAX + REACTION_CYCLES link cycles
after the enables fall, and it delivers what it receives meanwhile with
``o_rx_valid`` high. These words are not link-layer words. The words on the
selected lanes from the cause until the enables fall are not specified, and
after that the PHY delivers whatever an idle lane gives. The link layer must
therefore check what it receives, as the adapter does with its CRC.


PHY requirements
----------------

The PHY must meet the following requirements, on which the restart rules
rely.

- ``i_lane_rx_ok`` follows the far side's ``o_lane_tx_en`` of the same lane,
  on either edge, within D + DETECT_MAX link cycles.
- The PHY delay D is the same for all lanes of a direction, and the skew
  between lanes of one direction is at most 127 UI.
- ``i_lane_rx_data`` is retimed to the link clock and delivers the lane's
  bits in order, as set out in Bit order, delay and slip.

Every restart of one side reaches the far side as a fall of ``i_lane_rx_ok``
on every lane, which ends the far attempt too, and the far side's own off
time must then reach back before this side's off time ends. The loop closes
because TX_OFF_CYCLES > 2 (D + DETECT_MAX + REACTION_CYCLES), which holds for
every D up to 32.


Latency
-------

In data mode the block passes one 512-bit word per link cycle in each
direction with no bubble, and adds a fixed delay.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Direction
     - Added delay
   * - transmit
     - TX_LATENCY. A word on ``i_tx_data`` in cycle t is on the lanes in
       cycle t + 2.
   * - receive
     - RX_LATENCY from the cycle in which the last bit of the word of the
       latest window lane is on ``i_lane_rx_data`` to ``o_rx_data``

A word on side A's ``i_tx_data`` in cycle t is on side B's ``o_rx_data`` in
cycle t + 2 + D + floor((31 + s_late) / 32) + 4, where s_late is the largest
skew among the lanes of B's deskew window. With no skew that is t + 6 + D.
Repeated attempts over the same lane delays give the same latency. LATENCY
reads the two constants, and LANE_STATUS gives each lane's slip and delay
after each evaluation.


Link-up time
------------

With good lanes, default registers, a PHY delay D of 0 to 32, a detect time
of at most DETECT_MAX and skew up to 127 UI, let t0 be the first cycle in
which both sides' ``i_link_en`` are high and stay high. Then ``o_link_up`` is
high on both sides by t0 + T_UP, with

.. code-block:: text

    T_UP = TX_OFF_CYCLES + LOCK_WAIT_CYCLES + 8 TEST_FRAMES + 4D + DETECT_MAX + 200

which is 2,016 link cycles at D = 32, below the 4,096 link cycles that the
requirements allow. The bound is derived below and is a requirement on the
design, not a measured figure. It assumes that each side is in
OFF or WAIT_EN at t0, or in an attempt whose lanes all have ``i_lane_rx_ok``
low. It does not hold when a side's attempt was already under way before t0
while the far side was transmitting.
The terms add up as follows.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Link cycles, at most
   * - Each side starts its attempt
     - TX_OFF_CYCLES + 1 after t0
   * - Its frames reach the far lanes' ``i_lane_rx_ok``
     - TX_LATENCY + D + DETECT_MAX
   * - Lock wait
     - LOCK_WAIT_CYCLES
   * - Deskew, the order check of Deskew and the refill frame
     - 40
   * - Test
     - 8 TEST_FRAMES
   * - Evaluation
     - 3
   * - Three exchange steps (RX_DONE read to TX_MAPPED, TX_MAPPED read to
       READY, READY read to link up)
     - 3 (35 + D)

Each exchange step takes 1 cycle to register the flag, up to FRAME_WORDS
cycles to the next frame, 3 info words, TX_LATENCY, D, 5 for skew and slip, 4
for the aligner and deskew stages, FRAME_WORDS for the second frame of the
vote, and 4 for the vote, which is 35 + D. The fixed terms add up to 151, so
the bound keeps 49 cycles of margin.


Resets
------

Each domain has its own reset, and each can be reset alone.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Reset
     - Cleared
     - Kept
   * - link
     - Training state (OFF), transmitter, receiver, the lane results of
       LANE_STATUS, the live fields of STATUS and TX_MASK
     - The register file with its configuration, counters, IRQ_STATUS,
       GOOD_LANES, LAST_FAIL, LAST_END and RX_MASK. ``o_irq`` keeps its value.
   * - APB
     - The APB front end and, through a synchronizer, the register file,
       which returns to its reset values (configuration defaults, counters 0,
       IRQ_STATUS 0)
     - Training, which goes on with the configuration it has sampled

A link reset turns every transmitter off and holds ``o_link_up`` and
``o_rx_valid`` low from the first edge that samples ``i_lnk_rst_n`` low,
because these outputs are registered and cleared by the reset. The state is
OFF. A link reset ends the attempt without any count or interrupt. After it,
the first attempt begins with its off time, counted from the first cycle
after the reset. The far side sees every lane fall and restarts.

An APB access during a link reset completes normally, because the register
file is not in the link reset. A read of a live field returns its reset
value, so STATUS.STATE reads OFF. An access that starts in the first cycle
after the link reset ends also completes normally. It reads OFF in
STATUS.STATE unless it reaches the register file more than TX_OFF_CYCLES
link cycles after the reset, as it can with a slow APB clock.

An APB reset sets the register file to its reset values through a
synchronizer into the link domain. The register file leaves the APB reset at
most 24 APB cycles plus 28 link cycles after the first APB edge that samples
``i_apb_rst_n`` high, and events before then are not counted. Training is not
disturbed, and the default configuration takes effect as set out in
Configuration writes. An
access cut short by an APB reset may or may not have been performed. An
access that starts in the first APB cycle after the APB reset ends waits with
PREADY low until the register file has left reset, and then completes
normally on the reset register file. ``o_apb_pready`` and ``o_apb_pslverr``
are low from the first APB edge that samples ``i_apb_rst_n`` low.


Registers
---------

The APB4 slave decodes a 4 KB space of 32-bit registers. Only whole words are
decoded, so PADDR[1:0] is ignored, and PSTRB applies to every writable field.
PPROT is accepted and ignored. The register file sits in the link domain and
is reached through a toggle handshake, so PREADY is low for a few cycles of
both clocks on every access. The register file performs one access at a time,
in one link cycle, and a read returns the register as it stood at the start
of that link cycle.

An access to an unmapped word and a write to a read-only register end with
PSLVERR and change nothing. The mapped words are 0x000 to 0x030, 0x040 to
0x058, and 0x100 + 4l for each lane l below LANES. PRDATA is 0 in the PREADY
cycle of a write and of every access that ends with PSLVERR.

The access types are RO, RW, W1C (a 1 written to a bit clears it) and WO (a
1 written to the bit acts once, and the bit reads as 0). CTRL, which holds
only a WO field, is not read-only. Bits that the table does not list read as
0, and a write to them is ignored. A reset value of live means that the field
follows the training logic, which a link reset clears to 0. Every other field
sits in the register file and is reset only by the APB reset. The counters
are 32-bit event counters that saturate at 0xFFFFFFFF, and a write loads the
bytes that PSTRB selects. You will find every offset, field and reset value
in the C header ``sw/mh_lane_regs.h``.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 13 6 11 38

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - [31:0]
     - ID
     - RO
     - 0x4D4C0100
     - Identification
   * - 0x004
     - CTRL
     - [0]
     - RETRAIN
     - WO
     - 0
     - Write 1 to request a retrain
   * - 0x008
     - LANE_DISABLE
     - [LANES-1:0]
     - LANE_DISABLE
     - RW
     - 0
     - Lanes that the evaluation marks bad (DISABLED), bit l for physical
       lane l
   * - 0x00C
     - TEST_FRAMES
     - [15:0]
     - TEST_FRAMES
     - RW
     - 128
     - Test length in frames. A write that would leave a value below
       TEST_FRAMES_MIN = 96 ends with PSLVERR and changes nothing.
   * - 0x010
     - ERR_LIMIT
     - [15:0]
     - ERR_LIMIT
     - RW
     - 0
     - Most errors that a good lane may show in the test
   * - 0x014
     - TRAIN_TIMEOUT
     - [19:0]
     - TRAIN_TIMEOUT
     - RW
     - 16384
     - Link cycles from the start of the lock wait to SOD. A write that would
       leave 0 ends with PSLVERR and changes nothing.
   * - 0x018
     - IRQ_ENABLE
     - [2:0]
     - FAIL, LINK_DOWN, LANE_BAD
     - RW
     - 0
     - Enable of the IRQ_STATUS bit at the same position
   * - 0x01C
     - IRQ_STATUS
     - [0]
     - FAIL
     - W1C
     - 0
     - An attempt failed with FEW_LANES, TIMEOUT, FAR_RESTART or LANE_DOWN
   * -
     -
     - [1]
     - LINK_DOWN
     - W1C
     - 0
     - Receive data mode ended
   * -
     -
     - [2]
     - LANE_BAD
     - W1C
     - 0
     - An evaluation found a lane newly bad (see CNT_LANES_BAD)
   * - 0x020
     - STATUS
     - [2:0]
     - STATE
     - RO
     - live
     - Training state (see Training)
   * -
     -
     - [4]
     - LINK_UP
     - RO
     - live
     - ``o_link_up``
   * -
     -
     - [5]
     - RX_DATA
     - RO
     - live
     - Receive data mode
   * -
     -
     - [6]
     - TX_DATA
     - RO
     - live
     - Transmit data mode
   * -
     -
     - [12:8]
     - GOOD_LANES
     - RO
     - 0
     - Number of good lanes at the last evaluation
   * -
     -
     - [18:16]
     - LAST_FAIL
     - RO
     - 0
     - Cause of the last attempt that ended before data mode: 0 NONE,
       1 FEW_LANES, 2 TIMEOUT, 3 FAR_RESTART, 4 LANE_DOWN, 5 RETRAIN,
       6 LINK_EN
   * -
     -
     - [21:20]
     - LAST_END
     - RO
     - 0
     - Cause of the last end of data mode: 0 LINK_EN, 1 LANE_DOWN,
       2 RETRAIN. It is valid once a CNT_END counter has counted.
   * - 0x024
     - RX_MASK
     - [LANES-1:0]
     - RX_MASK
     - RO
     - 0
     - Good lanes at the last evaluation, whether it passed or failed
   * - 0x028
     - TX_MASK
     - [LANES-1:0]
     - TX_MASK
     - RO
     - live
     - Mask that the transmitter applies, 0 until TX_MAPPED in each attempt
   * - 0x02C
     - LATENCY
     - [3:0]
     - TX
     - RO
     - 2
     - TX_LATENCY in link cycles
   * -
     -
     - [7:4]
     - RX
     - RO
     - 4
     - RX_LATENCY in link cycles
   * - 0x030
     - LANES
     - [2:0]
     - SPARE_LANES
     - RO
     - SPARE_LANES
     - Spare lanes per direction
   * -
     -
     - [12:8]
     - LANES
     - RO
     - LANES
     - Physical lanes per direction
   * - 0x040
     - CNT_ATTEMPTS
     - [31:0]
     - CNT_ATTEMPTS
     - RW
     - 0
     - Attempts started
   * - 0x044
     - CNT_FAILED
     - [31:0]
     - CNT_FAILED
     - RW
     - 0
     - Attempts that ended before receive data mode, for any cause
   * - 0x048
     - CNT_TIMEOUT
     - [31:0]
     - CNT_TIMEOUT
     - RW
     - 0
     - Attempts ended by TRAIN_TIMEOUT
   * - 0x04C
     - CNT_END_LINK_EN
     - [31:0]
     - CNT_END_LINK_EN
     - RW
     - 0
     - Ends of data mode by ``i_link_en`` or ``i_tx_valid`` low
   * - 0x050
     - CNT_END_LANE
     - [31:0]
     - CNT_END_LANE
     - RW
     - 0
     - Ends of data mode by a selected lane down
   * - 0x054
     - CNT_END_RETRAIN
     - [31:0]
     - CNT_END_RETRAIN
     - RW
     - 0
     - Ends of data mode by a software retrain
   * - 0x058
     - CNT_LANES_BAD
     - [31:0]
     - CNT_LANES_BAD
     - RW
     - 0
     - Lanes newly marked bad. Each evaluation adds the number of lanes that
       are bad now and were good at the previous evaluation since the link
       reset. Before the first one, every lane counts as good.
   * - 0x100 + 4l
     - LANE_STATUS[l]
     - [0]
     - LOCKED
     - RO
     - live
     - Lane l locked in this attempt
   * -
     -
     - [3:1]
     - REASON
     - RO
     - live
     - Reason of the last evaluation (see Evaluation)
   * -
     -
     - [8:4]
     - SLIP
     - RO
     - live
     - Slip at the last evaluation
   * -
     -
     - [11:9]
     - DELAY
     - RO
     - live
     - Delay-line words at the last evaluation
   * -
     -
     - [14:12]
     - PHASE
     - RO
     - live
     - Marker phase at the last evaluation
   * -
     -
     - [31:16]
     - ERRORS
     - RO
     - live
     - Error count of the last test

GOOD_LANES is the number of bits set in RX_MASK. LANE_STATUS fields other
than LOCKED keep the values of the last evaluation while a new attempt runs,
until its own evaluation. SLIP and PHASE are not specified for a lane that
was not locked at the evaluation. DELAY and ERRORS are 0 for a lane outside
the deskew window, and ERRORS is not specified for a lane that fell. After a
link reset, GOOD_LANES, RX_MASK, LAST_FAIL and LAST_END keep the values of
the last evaluation or attempt before the reset, while LANE_STATUS reads 0
until the next evaluation. PHASE is counted from an internal counter, so only
the differences between the phases of the lanes carry meaning.

Interrupt
~~~~~~~~~

IRQ_STATUS.FAIL is set when an attempt ends before data mode with FEW_LANES,
TIMEOUT, FAR_RESTART or LANE_DOWN. An end by LINK_EN or RETRAIN is counted in
CNT_FAILED but sets no interrupt. IRQ_STATUS.LINK_DOWN is set when receive
data mode ends, for any cause. IRQ_STATUS.LANE_BAD is set when an evaluation
finds one or more lanes newly bad, even when CNT_LANES_BAD has saturated.
``o_irq`` is the OR over the bits of IRQ_STATUS AND IRQ_ENABLE, from a
register, so it is high one link cycle after a bit is set in both.

Configuration writes
~~~~~~~~~~~~~~~~~~~~

The register file executes a write in one link cycle, W, and the new value
takes effect as follows. An APB reset acts in the same way on every field
that it returns to its default.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Takes effect
   * - CTRL.RETRAIN
     - In W, as a restart cause (see Restarts and ends)
   * - LANE_DISABLE, ERR_LIMIT
     - At the next evaluation, which samples them
   * - TEST_FRAMES, TRAIN_TIMEOUT
     - From the next attempt, which samples them when it starts
   * - IRQ_ENABLE
     - ``o_irq`` follows from the link cycle after W


Errors
------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Error
     - Action
     - Reported by
   * - Missing marker or bad info CRC before lock
     - Hunt on at the next slip
     - Nothing
   * - Marker, info CRC or PRBS error in the test
     - Count, and the lane is bad when the count exceeds ERR_LIMIT
     - LANE_STATUS.ERRORS, REASON ERRORS
   * - Wrong lane number or frame number in the test
     - The lane is bad
     - REASON NUMBER or FRAME
   * - Lane outside the deskew window
     - The lane is bad
     - REASON SKEW
   * - ``i_lane_rx_ok`` falls on a locked lane before RX_DONE
     - The lane is bad, or the attempt restarts under the far-restart rule
     - REASON FELL, or LAST_FAIL FAR_RESTART
   * - Fewer than 16 good lanes
     - Restart
     - CNT_FAILED, LAST_FAIL FEW_LANES, IRQ_STATUS.FAIL
   * - A selected lane down from RX_DONE on
     - Restart
     - LAST_FAIL or LAST_END LANE_DOWN, CNT_FAILED or CNT_END_LANE,
       IRQ_STATUS.FAIL or LINK_DOWN
   * - No SOD within TRAIN_TIMEOUT
     - Restart
     - CNT_TIMEOUT, CNT_FAILED, LAST_FAIL TIMEOUT, IRQ_STATUS.FAIL
   * - A lane newly bad
     - Left out of the map
     - CNT_LANES_BAD, IRQ_STATUS.LANE_BAD
   * - APB access to an unmapped word, a write to a read-only register, a
       write that leaves TEST_FRAMES below 96, or a write of 0 to
       TRAIN_TIMEOUT
     - No effect
     - PSLVERR

No wait of the training lasts for ever once the far side transmits. Every
step has a fixed length, and the timeout covers every wait for the far side
from the start of the lock wait to SOD.


Simultaneous events
-------------------

Register accesses reach the register file one at a time, so two register
writes never meet.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Events in the same cycle
     - Outcome
   * - Two or more restart causes
     - One restart, counted once with the cause that comes first in the
       order of Restarts and ends
   * - The receiver takes SOD, and the timeout is reached
     - SOD wins and no timeout occurs
   * - The receiver takes SOD, and another restart cause
     - The attempt ends before data mode and is counted in CNT_FAILED
   * - An event counter written by APB and its event
     - The counter loads the written value plus the event count, and
       saturates at 0xFFFFFFFF
   * - A hardware event and a write-one-to-clear of the same IRQ_STATUS bit
     - The bit stays set
   * - A register read, and an event or state change of a field it returns
     - The read returns the value from before the event
   * - A write of 1 to CTRL.RETRAIN in OFF or WAIT_EN
     - Ignored, and nothing is counted
   * - A flag or mask change in the cycle in which a frame's marker is formed
     - The frame carries the values sampled in that cycle, and every lane
       and info word of the frame carries the same record


Model-checked rules
-------------------

The training and exchange rules above are checked with a rumur model
(``make model``, outside CI). The model and the training RTL were written at
the same time from the same rules. The model has two
controllers, A and B, and the lanes in both directions between them. Each
direction has 4 physical lanes, a link needs 3 good lanes in place of 16, and
a receiver takes the start-of-data word when 2 of its 3 selected lanes show
it, in place of 9 of 16. Each direction therefore has one spare lane.

Each side goes through OFF, WAIT_EN, the lock wait, the test and the
exchange. The model follows the rules as stated: the lock wait starts at the
first lane with ``i_lane_rx_ok`` high, a locked lane that falls before
RX_DONE is marked FELL, and more than half of the locked lanes low is a far
restart. At the evaluation the receive mask freezes, and from then on only the
selected lanes vote, and a selected lane low restarts the attempt as a level.
A record is read from two consecutive valid frames that carry the same
record, and a frame is valid when at least half of the voting lanes, rounded
up, deliver it. TX_MAPPED, READY and link up follow from the records read.
The transmitter sends the start-of-data word on its selected lanes and turns
the others off, and a READY receiver takes it on its own selected lanes. Each
lane's ``i_lane_rx_ok`` follows the far transmitter's enable after any delay,
and frames already sent keep arriving after the far side has turned off until
its lanes fall.

A run allows a set number of faults, each of any kind below. Once the faults
are used up, the run goes on without them.

- A lane dies and stays low, at any time and in data mode too, while its
  direction keeps 3 live lanes.
- A frame is lost, because too few voting lanes deliver it with good CRCs.
- A lock wait ends with lanes still unlocked.
- A lane fails its test.
- The start-of-data word is corrupted on any number of selected lanes.
- Every READY frame of one side is lost for the rest of its attempt.
- A side restarts on its own (retrain, ``i_tx_valid`` low, or ``i_link_en``
  low for any time).

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 15 50

   * - Check
     - Kind
     - Meaning
   * - Data taken with a map that the far transmitter does not use
     - invariant
     - While a side is in receive data mode and the far side in transmit data
       mode, the far side's applied transmit mask equals this side's receive
       mask. The same is checked when a side takes the start-of-data word,
       against the mask the word was sent with.
   * - Data sent with a mask that the far receiver does not use
     - invariant
     - While a side is in transmit data mode and the far side is past RX_DONE,
       the two masks are equal.
   * - Restarts without end
     - error
     - More than 4 restarts after the last fault.
   * - Both sides in data mode on live lanes once faults stop
     - liveness
     - From every reachable state, a state can be reached in which no fault
       is left, both sides are in receive data mode, and every selected lane
       is up.

rumur checks liveness as reachability from every state, so a state that
waits for something that never comes, with no timeout or restart to leave
it, fails the check. Deadlock detection is off, because the linked state has
nothing left to do, and the liveness check covers every other stuck state.
The model does not search for cycles, so a livelock is found only through
the restart count. Because the liveness check asks for live selected lanes,
it also fails when a selected lane that dies stays in use, which a run by
hand without the restart on a selected lane low showed.

Seven bring-up cases must also be reached: both sides in data mode, one side
READY while the other is not, a spare lane low while the start-of-data word
is on its way, a start-of-data word missed by a READY side, frames of an
ended attempt still arriving at a voting side, a selected lane dead between
RX_DONE and the start of data, and a selected lane dead in data mode.

Runs
~~~~

``make model`` runs the lane model as the checkers below. The seeded faults
are written into a copy of the model by the run script, and each of those
runs passes only when it reports the failure named. A seeded run that passes
makes ``make model`` fail. You can run the lane checkers alone with ``make -C
dv/protocol lane``, which writes beside the adapter's model folder. The
states and times below were measured by ``make -C dv/protocol``, the step of
``make model`` that runs these models, with two threads on a machine loaded
by other jobs. The times leave out compiling.

.. list-table::
   :header-rows: 1
   :widths: 22 38 22 18

   * - Checker
     - Size and faults
     - Result
     - States, time
   * - lane_one_fault
     - 4 lanes, one fault, checks, covers and liveness
     - passes
     - 332,652 states, 40 s
   * - lane_two_faults
     - 3 lanes needing 2, two faults, invariants and restart count
     - passes
     - 466,371 states, 18 s
   * - lane_mask_unfrozen
     - 4 lanes, no fault, the receive mask follows lane falls after RX_DONE
     - data sent with a mask that the far receiver does not use
     - 3,409 states, 0 s
   * - lane_timeout_ready
     - 3 lanes needing 2, one fault, TRAIN_TIMEOUT stops at READY
     - liveness fails
     - 39,812 states, 5 s
   * - lane_off_one_way
     - 4 lanes, one fault, the off time ends once this side's falls have
       reached the far side
     - restarts without end
     - 48,130 states, 1 s
   * - lane_short_test
     - 3 lanes needing 2, one fault, a test that may end before a far lock
       wait
     - restarts without end
     - 58,682 states, 3 s

The six checkers took 2 minutes 45 seconds together in that run, compiling
included, and 2 minutes 52 seconds in a run of ``make -C dv/protocol lane``.
An earlier run of ``make -C dv/protocol`` under heavier load, before the
liveness check asked for live lanes, took 4 minutes 10 seconds for them. The seeded runs stop at the first
failure found by either thread, so their state counts and times vary from
run to run (the off-time run has also taken 22 seconds).

In lane_mask_unfrozen, both sides reach READY, and A links up, sends the
start-of-data word and turns its spare lane off. B sees the spare lane fall,
drops it from its mask and no longer matches the mask that A transmits with.
In lane_timeout_ready, both sides reach READY, and B links up and sends the
start-of-data word, which reaches A corrupted on one of its two selected
lanes. A gets no more frames from B, so it never links up or sends its own
start-of-data word, and B waits for that word. With TRAIN_TIMEOUT stopped at
READY, neither side leaves. In lane_off_one_way, B restarts during A's lock
wait. A's off time no longer waits for the loop of two, so A locks a lane
that is still high from B's ended attempt, sees it fall and restarts again,
once for each lane.

Timing decisions
~~~~~~~~~~~~~~~~

Time in the model is abstract. Every lane, frame and timer event may come at
any point, except where the lengths of the design order them. The model
writes these orders down as follows.

- An off time ends only once this side's falls have reached the far side,
  the far side has reacted to them, and the far side's own falls have come
  back. This is what TX_OFF_CYCLES buys within the PHY detect bound.
- A lock wait ends only after this side's own lanes have risen at the far
  side, because the wait starts no earlier than the attempt and lasts far
  longer than the detect time.
- A lock wait that starts while the far side is off with ``i_link_en`` high
  lasts until that side has started again and its lanes have locked. If the
  far side starts a new attempt during a wait that began on its earlier
  attempt, the wait may end with those lanes unlocked.
- A test lasts long enough for a far side that is off at its start to start
  again, and then for a whole lock wait. A far side that is off with
  ``i_link_en`` high at the test start starts again within the first part of
  the test, and a far lock wait under way at the test start, or begun in its
  first part, ends before the evaluation. This holds for TEST_FRAMES of 81
  or more, because such a far side is back within TX_OFF_CYCLES and its lock
  wait then ends within LOCK_WAIT_CYCLES.
- TRAIN_TIMEOUT is far longer than a clean bring-up, so it expires only after
  both sides have passed RX_DONE, and only in an attempt that a fault has
  touched.

With these orders, at most 4 restarts follow the last fault. A run by hand
with a bound of 3 fails, because a side that restarts with ``i_link_en`` held
low during the far side's lock wait can be followed by a FEW_LANES restart on
each side and then a far restart.

Three points the rules leave open were decided as follows. TX_MAPPED, READY
and link up stay set until the attempt ends. A frame with no voting lanes is
not valid, where the rules would read an all-zero record from it, which
changes nothing. A receiver counts the start-of-data word only on lanes that
both its own mask and the far transmitter's mask select, since other lanes
carry no such word.

Open issues
~~~~~~~~~~~

The model bounds the restarts only for TEST_FRAMES of 81 or more, which is
why the register refuses a value below TEST_FRAMES_MIN = 96. With a shorter test, lane_short_test shows the
two sides restarting each other without end after one fault. In one of its
traces, B's only locked lane dies, so the far restart rule restarts B. A's
lock wait, which began on B's ended attempt, runs out before B's new frames
lock, and A's short test fails with FEW_LANES while B's new lock wait is still
young. B's wait then runs out in the same way, and so on. Whether real lanes
lose their lock this way depends on the bit slip they need and on whether the
hunt keeps its slip while ``i_lane_rx_ok`` is low, which the rules leave open.
With the lower limit, the model bounds the restarts.

TRAIN_TIMEOUT also runs through the lock wait and the test, so an attempt
times out before its evaluation whenever TRAIN_TIMEOUT is shorter than
LOCK_WAIT_CYCLES + 8 * TEST_FRAMES. At the default TRAIN_TIMEOUT of 16,384
this happens for TEST_FRAMES above about 1,980, and then the link never comes
up. The register file does not check the relation, so you must keep
TRAIN_TIMEOUT above T_UP for the TEST_FRAMES you set. The model assumes it.

The far restart rule counts only the lanes locked so far. When the first
lane to lock falls before any other has locked, one dead lane restarts the
attempt. The restart count stays bounded, but a lane that keeps locking first
and then dropping would restart every attempt.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

The model leaves out bit slip, deskew and the test counters (lock and test
faults stand for them), LANE_DISABLE, the frame number, the data words, the
reaction and detect times, and lanes that come back after they die. Progress
is checked with one fault, and with two faults only the invariants and the
restart count are checked, on 3 lanes. A run with 4 lanes, two faults and
liveness, started by hand outside ``make``, did not finish within five
minutes.


Known issues
------------

- A receiver that missed SOD, because it was corrupted on more than
  16 - SOD_VOTES selected lanes, stays READY or LINKED while the far side
  sends data, until the timeout. A data word that carries SOD_WORD on
  SOD_VOTES or more selected lanes in that time is taken as SOD, and data
  mode then starts in the middle of the far side's stream.
