Moosehead-D2D interface specification
======================================

Moosehead-D2D is a die-to-die adapter. One instance, ``mh_d2d``, sits on each
die, and two instances face each other through a 16-lane PHY. Each adapter
carries two fabric channels across the link: a message channel for
coherent-fabric messages of one to four 64-bit beats, and an AXI4-Stream
channel. Both channels share 512-bit flits with a CRC-32, a go-back-N replay
buffer and per-channel credits.

Each die runs its fabric clock at a ratio p/q of the link clock that software
sets at run time. Data crosses between the fabric and link clocks at scheduled
instants only, through short lockstep crossings. There is no asynchronous FIFO
and no synchronizer on the data path.

Each channel delivers every message exactly once and in the order in which
its transmit port accepted it, through replays, ratio changes and retrains.
The two channels are independent, and the order between them is not kept.
Messages are lost only through a reset (see Resets) or a sync error (see
Clocks, ratios and the sync pulse).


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
     - Flit assembly and checking, replay, receive buffers, link control,
       register file
   * - fabric
     - ``i_fab_clk``, p/q of the link clock
     - The message port and the AXI4-Stream port
   * - APB
     - ``i_apb_clk``, unrelated, at most 200 MHz
     - The APB4 slave front end

The link and fabric clocks come from one PLL and are ratioed-synchronous. The
APB clock is asynchronous to both.

The crossings rest on static timing between the link and fabric clocks, so
the two clock pins must stay close. Each fabric edge may be offset from the
link edge that it should meet by up to 40 ps in either direction, of which
up to 25 ps is static skew between ``i_lnk_clk`` and ``i_fab_clk`` and the
rest jitter. The period jitter of each clock must stay within 15 ps. The
timing constraints charge the 40 ps to hold on every path between the two
clocks, 55 ps to setup on those paths (the offset and one period of jitter),
and 15 ps to setup within each clock. The APB clock may run at any frequency
up to 200 MHz, at which its logic and the register crossing are timed.

.. code-block:: text

    fabric domain                           link domain                                   PHY
    msg port  --> mh_chan --> tx mh_xing --\
    axis port --> mh_chan --> tx mh_xing ---> mh_pack --> mh_retry tx --> o_phy_tx_*
    msg port  <-- mh_chan <-- rx mh_xing <-\
    axis port <-- mh_chan <-- rx mh_xing <--- mh_unpack <-- mh_retry rx <-- mh_lctl <-- i_phy_rx_*
                  mh_rseq: transfer enables for the four crossings
                  mh_regs: APB4 registers and counters


Sizes and limits
----------------

The sizes below are fixed in ``mh_pkg`` and ``mh_lctl``. The rest of this
specification refers to them by name.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Name
     - Value
     - Meaning
   * - XING_SLOTS
     - 4
     - Slots of each crossing ring
   * - TXQ_CREDITS
     - 8
     - Messages per channel in the link-side transmit queue (TXQ_BEATS = 32
       beats), one credit per message whatever its length
   * - RX_BUF_BEATS
     - 256
     - Beats per channel in the link-side receive buffer
   * - RX_CREDITS
     - 64
     - Remote credits per channel, one per message of up to four beats
   * - RXO_MSGS
     - 8
     - Messages per channel in the fabric-side receive buffer, counting the
       port's output register
   * - Replay buffer
     - 64
     - Flits, of which at most 63 are outstanding
   * - BRINGUP_QUIET
     - 128
     - Link cycles after entering INIT in which received words are ignored
   * - INIT_TIMEOUT
     - 1,024
     - Link cycles without a good INIT before a retrain
   * - RETRAIN_CYCLES
     - 64
     - Least number of link cycles that ``o_phy_link_en`` stays low after a
       drop
   * - PHY delay D
     - 0 to 32
     - Link cycles, the range for which correctness is specified. At 7/8
       with both channels saturated, every payload slot carries data up to
       D = 28, and at least 97% of them up to D = 29 (see Data path timing).


Ports
-----

All resets are synchronous and active low. A port is sampled and driven on the
rising edge of the clock of its domain. The Reset column gives the value of an
output while its domain is in reset, with the timing set out in Resets.

.. list-table::
   :header-rows: 1
   :widths: 22 6 7 9 12 44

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
   * - ``i_fab_clk``
     - in
     - 1
     - fabric
     - n/a
     - Fabric clock, p/q of the link clock
   * - ``i_fab_rst_n``
     - in
     - 1
     - fabric
     - n/a
     - Fabric-domain reset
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
     - APB-domain reset
   * - ``i_lnk_sync``
     - in
     - 1
     - link
     - n/a
     - PLL sync, high during the first link cycle of every hyperperiod
   * - ``o_ratio_p``
     - out
     - 6
     - link
     - 0
     - Numerator p of the ratio requested from the clock generator, valid with ``o_ratio_load``
   * - ``o_ratio_q``
     - out
     - 6
     - link
     - 0
     - Denominator q of the ratio requested from the clock generator, valid with ``o_ratio_load``
   * - ``o_ratio_load``
     - out
     - 1
     - link
     - 0
     - High in the last link cycle of a hyperperiod to load the new ratio
   * - ``i_ratio_p``
     - in
     - 6
     - link
     - n/a
     - Numerator p of the ratio that the clock generator is running
   * - ``i_ratio_q``
     - in
     - 6
     - link
     - n/a
     - Denominator q of the ratio that the clock generator is running
   * - ``i_msg_tx_valid``
     - in
     - 1
     - fabric
     - n/a
     - Message transmit valid
   * - ``o_msg_tx_ready``
     - out
     - 1
     - fabric
     - 0
     - Message transmit ready
   * - ``i_msg_tx_data``
     - in
     - 256
     - fabric
     - n/a
     - Message beats, beat 0 in bits [63:0]
   * - ``i_msg_tx_len``
     - in
     - 2
     - fabric
     - n/a
     - Message length in beats minus one
   * - ``o_msg_rx_valid``
     - out
     - 1
     - fabric
     - 0
     - Message receive valid
   * - ``i_msg_rx_ready``
     - in
     - 1
     - fabric
     - n/a
     - Message receive ready
   * - ``o_msg_rx_data``
     - out
     - 256
     - fabric
     - not specified
     - Received message beats, beat 0 in bits [63:0]
   * - ``o_msg_rx_len``
     - out
     - 2
     - fabric
     - not specified
     - Received message length in beats minus one
   * - ``i_axis_tx_tvalid``
     - in
     - 1
     - fabric
     - n/a
     - AXI4-Stream transmit TVALID
   * - ``o_axis_tx_tready``
     - out
     - 1
     - fabric
     - 0
     - AXI4-Stream transmit TREADY
   * - ``i_axis_tx_tdata``
     - in
     - 256
     - fabric
     - n/a
     - Transmit TDATA, four 8-byte granules
   * - ``i_axis_tx_tkeep``
     - in
     - 4
     - fabric
     - n/a
     - Transmit TKEEP, one bit per 8-byte granule
   * - ``i_axis_tx_tlast``
     - in
     - 1
     - fabric
     - n/a
     - Transmit TLAST
   * - ``o_axis_rx_tvalid``
     - out
     - 1
     - fabric
     - 0
     - AXI4-Stream receive TVALID
   * - ``i_axis_rx_tready``
     - in
     - 1
     - fabric
     - n/a
     - AXI4-Stream receive TREADY
   * - ``o_axis_rx_tdata``
     - out
     - 256
     - fabric
     - not specified
     - Received TDATA, kept granules packed from granule 0
   * - ``o_axis_rx_tkeep``
     - out
     - 4
     - fabric
     - not specified
     - Received TKEEP, one bit per 8-byte granule
   * - ``o_axis_rx_tlast``
     - out
     - 1
     - fabric
     - not specified
     - Received TLAST
   * - ``o_phy_tx_data``
     - out
     - 512
     - link
     - 0
     - Transmit word. The word is zero while ``o_phy_tx_valid`` is low.
   * - ``o_phy_tx_valid``
     - out
     - 1
     - link
     - 0
     - Transmit word valid
   * - ``i_phy_rx_data``
     - in
     - 512
     - link
     - n/a
     - Receive word, registered on entry
   * - ``i_phy_rx_valid``
     - in
     - 1
     - link
     - n/a
     - Receive word valid, registered on entry
   * - ``o_phy_link_en``
     - out
     - 1
     - link
     - 0
     - Request to bring the PHY link up
   * - ``i_phy_link_up``
     - in
     - 1
     - link
     - n/a
     - The PHY link is up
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
     - APB4 PPROT, ignored
   * - ``o_apb_prdata``
     - out
     - 32
     - APB
     - not specified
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
     - Interrupt, a level


Fabric ports
------------

Both fabric ports use the same valid and ready handshake, and the rules
below hold for the message port and the AXI4-Stream port alike. A transfer
takes place at a fabric edge at which valid and ready are both high.
``o_msg_tx_ready`` and ``o_axis_tx_tready`` come from registers and never
depend on the valid or ready input of either port, so a transmit ready does
not wait for valid. The adapter takes nothing from a transmit port outside a
transfer, so a source may lower valid or change its data before ready. On
receive, ``o_msg_rx_valid`` and ``o_axis_rx_tvalid`` come from registers and
never depend on the valid or ready input of either port, and neither do the
data, length, TKEEP and TLAST outputs. Once valid is high it stays high, with
every other output of the port stable, until the transfer. Note that the
ready and valid outputs of both ports are also gated by ``i_fab_rst_n``, to
close the ports in the first cycle of a fabric reset, so there is a
combinational path from that input to them.

Message port
~~~~~~~~~~~~

A message is one to four 64-bit beats, transferred whole in one handshake on
the 256-bit port. ``i_msg_tx_len`` gives the length in beats minus one, and
beat b is in bits [64b+63:64b]. Beats above the length are ignored on
transmit and are zero on receive.

The message class is bits [2:0] of beat 0. It travels as data. When the
low-latency class is enabled, a message whose class equals the low-latency
class register is sent ahead of queued stream beats (see Arbitration).

AXI4-Stream port
~~~~~~~~~~~~~~~~

Every AXI4-Stream transfer is carried as one message made of its kept 8-byte
granules. Null granules are removed and the kept granules are packed from
granule 0 in their original order, which AXI4-Stream allows. The receiver
presents TKEEP with the low n bits set for n kept granules, the granules
above them zero, and the TLAST of the original transfer.

.. list-table::
   :header-rows: 1
   :widths: 20 10 35 35

   * - TKEEP
     - TLAST
     - Carried as
     - Presented by the far die
   * - non-zero, n bits set
     - 0 or 1
     - one message of n beats
     - TKEEP = low n bits set, packed TDATA, same TLAST
   * - 0
     - 1
     - one-beat placeholder marked null
     - TKEEP = 0, TDATA = 0, TLAST = 1
   * - 0
     - 0
     - nothing, because the transfer is accepted and dropped
     - nothing, and CNT_NULL_DROP counts the transfer

A dropped null transfer is accepted like any other transfer, so TREADY
follows the same rules for it. CNT_NULL_DROP counts the drop when the link side
reads the crossing slot of the fabric edge that accepted the transfer. Both
sides restart their count of drops at every start of the crossings, including
the restart of a ratio change, so no reset or ratio change adds a count. A drop
in a slot that a sync error or a fabric reset leaves unread is not counted, in
the same way as a message in such a slot is lost.

Flow control
~~~~~~~~~~~~

A transmit port is ready only when the crossings are running, the channel is
enabled, no ratio change is draining, and the channel holds a transmit-queue
credit, of which there are TXQ_CREDITS per channel. Ready can therefore drop
after TXQ_CREDITS messages even when the link is idle, for the short time
until the transmit queue has passed them on. The consumer of a receive port
can hold its ready low for as long as it likes, because the port is backed by
the fabric-side receive buffer of RXO_MSGS messages. Nothing is lost, and the other
channel keeps its full rate, because every buffer behind a port is protected
by credits.


Clocks, ratios and the sync pulse
---------------------------------

Time is counted in link periods T. The fabric clock runs at p/q of the link
clock with p and q in lowest terms, 1/4 <= p/q <= 1 and q <= 32. A
hyperperiod is q link cycles, and the fabric has exactly p edges in it. Link
edge k (k = 0 .. q-1) of a hyperperiod and fabric edge j (j = 0 .. p-1) fall
at kT and j(q/p)T, so a link edge and a fabric edge coincide at the start of
every hyperperiod, the boundary.

The PLL drives ``i_lnk_sync`` high during link cycle 0 of every hyperperiod.
It rises just after the boundary edge and falls just after the next link
edge. At 1/1 it is high all the time. After a link-domain reset the adapter
issues no transfer until it sees the first sync pulse, and locks to it.
Afterwards a sync pulse at any other phase, or a missing one, is a sync error.

Once locked, the adapter checks every link cycle that ``i_lnk_sync`` is high
exactly in link cycle 0 of each hyperperiod. On a mismatch it stops every
link-side transfer from the next link edge, stops the fabric side within three
fabric edges through a synchronizer, counts a sync error, and locks again on
the next sync pulse. It does not drain on the old phase, because after a phase
slip the old schedule no longer gives a full link period. Messages in the
crossings at that moment may be lost, at most XING_SLOTS per crossing. A
pulse one cycle late counts two sync errors, one for the missing pulse and one
for the late one. In the first link cycle after a ratio strobe, the adapter
also checks that ``i_ratio_p`` and ``i_ratio_q`` show the ratio it strobed,
and it handles a mismatch as a sync error.

The clock generator follows this contract:

- ``i_ratio_p`` and ``i_ratio_q`` report the ratio it runs, and change only at
  a boundary.
- When ``o_ratio_load`` is high at a link edge, that edge ends the last link
  cycle of the hyperperiod, and the generator runs the ratio on
  ``o_ratio_p`` and ``o_ratio_q`` from that boundary on.
- The generator keeps its ratio through a link-domain reset. The sequencer
  adopts ``i_ratio_p`` and ``i_ratio_q`` when the reset ends.

Outside a ratio change, ``o_ratio_p`` and ``o_ratio_q`` show the ratio that
the generator runs, taken from ``i_ratio_p`` and ``i_ratio_q`` when the link
logic leaves reset and from the pending register at each change. They are zero
while the link logic is in reset (see Resets).

Transfer schedule
~~~~~~~~~~~~~~~~~

Every fabric edge is a transfer slot in both directions. The sequencer pairs
each fabric edge F with one link edge.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Direction
     - Link edge paired with fabric edge F
     - Margin
   * - fabric to link (transmit)
     - the first link edge at or after F + T
     - at least T, below 2T
   * - link to fabric (receive)
     - the last link edge at or before F - T
     - at least T, below 2T

A fabric edge lies in link cycle [k, k+1) exactly when a = kp mod q is 0 (the
edge falls on link edge k) or a + p > q. The sequencer keeps a and k as
running counts, so it needs no divider. There are exactly p link-side
transfer enables of each kind per q link cycles, so every path between the
link and fabric domains that carries data has a full link period, which is the
timing constraint that static timing checks for the fabric clock.

Each crossing is a ring of XING_SLOTS slots. The fabric side writes or
reads the slot of fabric edge j, and the link side reads or writes the same
slot at the paired link edge. Every slot carries its write index, and a
reader ignores a slot that was not written for the index it expects. A
crossing has no full or empty state. Flow control lives in the credits.

A run of the crossings that starts after they were stopped begins at slot
index 0 with a priming lap. For the first four fabric edges both sides write
their slots and neither reads them, so no stale slot from an earlier run can
match, and a transmit port first accepts at the sixth fabric edge of the run.
A ratio change restarts a running run at its boundary with the index counting
on and no priming lap.

The crossing latency is T in both directions when p = 1 (1/1, 1/2, 1/3 and
1/4), because then every fabric edge falls on a link edge. Otherwise it is
between T and 2T, and the register figures report 2 link cycles.


Flit format
-----------

The PHY word is 512 bits, bytes 0 to 63, with byte k in bits [8k+7:8k].

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bytes
     - Bits
     - Contents
   * - 0 to 3
     - [31:0]
     - Header
   * - 4 + 8i to 11 + 8i
     - [32+64i+63:32+64i]
     - Payload slot i (i = 0 .. 6), one 64-bit beat, little-endian
   * - 60 to 63
     - [511:480]
     - CRC-32, little-endian

The CRC is the IEEE 802.3 CRC-32 as zlib's ``crc32`` computes it over bytes 0
to 59, byte 0 first (reflected polynomial 0xEDB88320, initial value and final
XOR 0xFFFFFFFF).

Header
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 12 56 20

   * - Bits
     - Field
     - Meaning
     - Replay
   * - [5:0]
     - fmt
     - {n0[2:0], n1[2:0]}. If n0 + n1 <= 7 the flit is sequenced and carries
       n0 message beats in slots 0 .. n0-1 and n1 stream beats in slots
       n0 .. n0+n1-1. {7,7} is NUL and {7,6} is INIT. Other codes are
       reserved.
     - replayed
   * - [11:6]
     - seq
     - Sequence number. In a NUL, the number that the next sequenced flit
       from this side will carry.
     - replayed
   * - [17:12]
     - ack
     - The last sequence number received in order (expected minus one)
     - fresh
   * - [18]
     - nak
     - The flit after ack was lost
     - fresh
   * - [25:19]
     - end
     - One bit per slot, set on the last beat of a message
     - replayed
   * - [27:26]
     - cred0
     - Message-channel credits returned, 0 to 3 messages
     - replayed
   * - [29:28]
     - cred1
     - Stream-channel credits returned, 0 to 3 messages
     - replayed
   * - [31:30]
     - scode
     - End code of the one stream message that ends in this flit: 0 ends
       without TLAST, 1 ends with TLAST, 2 is a null transfer with TLAST
       whose single beat is a placeholder, 3 is reserved. 0 when no stream
       message ends here.
     - replayed

Fresh fields are rewritten every time a flit is sent, including a replay, and
the CRC is computed after them. A receiver takes the reserved end code 3 as an
end without TLAST. A sequenced flit carries at most one stream
message end. Unused slots, their end bits, and unused header fields are zero.
A sequenced flit may carry no beat at all when it returns credits. A NUL
carries only fmt, seq, ack and nak, with zero payload.

INIT
~~~~

An INIT has a zero header apart from fmt, zero payload apart from slot 0, and
a valid CRC. Slot 0 carries:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [5:0]
     - exp_seq
     - The sequence number that the sender expects to receive next
   * - [8]
     - fresh
     - The sender's link state was reset since its link was last active
   * - [9]
     - cleaned
     - The sender has seen an INIT of this bring-up and has finished its
       clean-up, so exp_seq is final


Link protocol
-------------

Sequence numbers and acknowledgement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sequence numbers are 6 bits wide. A side may have at most 63 sequenced flits
outstanding (sent and not yet acknowledged), and it keeps every outstanding
flit in its replay buffer. Every flit that it sends, NUL and replay
included, carries the current ack and nak.

A receiver keeps the sequence number it expects next, exp, and handles a word
with ``i_phy_rx_valid`` high as follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Received
     - Action
   * - bad CRC
     - Discard. Count a CRC error. Send a NAK unless one was already sent in
       this episode.
   * - good CRC, reserved fmt
     - Discard. Protocol error.
   * - good INIT
     - Handled by bring-up, without sequence processing.
   * - good NUL or sequenced flit
     - Apply its ack, then its nak.
   * - sequenced, seq = exp, link active
     - Accept. Its beats enter the receive buffers and its credit returns
       are applied. exp advances. Any NAK episode ends.
   * - NUL, seq = exp, link active
     - Nothing is missing. Any NAK episode ends.
   * - sequenced or NUL, (seq - exp) mod 64 in 1 .. 31
     - A gap, which means that flits were lost. Discard. Send a NAK unless
       one was already sent in this episode.
   * - sequenced or NUL, (seq - exp) mod 64 in 32 .. 63
     - A duplicate from a replay. Discard silently.

An ack is valid when (ack - acked) mod 64 is at most the number of
outstanding flits, where acked is the last acknowledged sequence number. A
valid ack frees the replay buffer up to it. Any other ack is a protocol
error, and the ack and nak of that word are ignored. With a full window, an ack
of acked - 1 acknowledges all 63 flits.

Acceptance, ack and nak handling and gap detection take place only while the
link is active. CRC errors, INITs and reserved formats are reported in every
state. The flit that makes a side active is therefore not accepted, and comes
back through the NAK that the next flit's gap causes.

Replay
~~~~~~

A side replays every outstanding flit, in order and back to back, starting at
acked + 1:

- when it receives a NAK (the NAK's ack is applied first),
- when the oldest outstanding flit has waited REPLAY_TIMEOUT link cycles
  without being acknowledged (the timer restarts from zero when the ack
  advances, is held at zero from a replay trigger until the replay has sent
  its last flit, and counts again from the cycle after that), and
- after a bring-up without a fresh side, from the far side's exp_seq.

New flits wait until the replay is complete. A replay starts in the link
cycle after its trigger with one NUL, then sends one flit per link cycle and
skips flits that are acknowledged meanwhile. A new trigger during a replay
restarts it. A lost NAK is recovered by the timeout.

A side checks a received word in the link cycle after the edge that samples
it from ``i_phy_rx_data``. It acts on the nak bit of a good NUL or sequenced
flit, and CNT_NAK_RCVD counts that NAK, when the side is active in that cycle
and the ack of the word is valid. A NAK checked after the side has left the
active state is ignored and not counted, and so is a NAK checked in the first
active cycle of a bring-up without a fresh side, where the bring-up replay
request takes the place of the word's ack and nak. The word that a side
registers for ``o_phy_tx_data`` at the end of a link cycle shows its state in
that cycle: an INIT in INIT and CLEANED, a NUL or sequenced flit while active,
and no word in the other states.

A NAK that is acted on finds flits to resend when a new flit past its ack has
been on ``o_phy_tx_data`` in the cycle in which the NAK is checked or before.
Every such NAK starts a replay. A NAK or a bring-up replay request whose start
is the next new sequence number finds no flit to resend, so it starts no
replay and holds back no new flit. CNT_REPLAY does not count it, and it does
not count towards REPLAY_LIMIT. CNT_NAK_RCVD still counts such a NAK, which
follows a corrupted word while the sender was idle.

The timer runs only while flits are outstanding and the link is active, and a
REPLAY_TIMEOUT of 0 is taken as 256. With a REPLAY_LIMIT of L, the (L+1)-th NAK
or timeout replay since the count last cleared starts and requests a retrain.
The count clears when the ack advances, at a clean-up and at every bring-up
replay request, so each bring-up, a retrain's included, allows L more replays
before the next retrain.
The retrain closes the transmit path before the first replayed flit, so only
the leading NUL of that replay goes out. The replay of the following bring-up
resends the flits, unless the bring-up is fresh and discards them. CNT_REPLAY
counts the replay that reached the limit, and CNT_REPLAYED_FLIT counts none of
its words. The bring-up replay is counted in both like any other replay.

A side whose NAK or timeout triggers a limit replay in link cycle c is still
active in cycle c + 1, in which it builds the replay's NUL, and leaves the
active state at the end of it, when ``o_phy_link_en`` falls. A NAK checked in cycle c + 1 that finds flits to resend starts a second
replay, which puts no word on the wire. A timeout cannot start it, because the
timer is held at zero from the first trigger. In that case CNT_NAK_RCVD counts
the NAK, CNT_REPLAY counts both replays, CNT_TIMEOUT counts the first one if
the timeout started it, and CNT_REPLAYED_FLIT counts no word of either.
CNT_REPLAY_LIMIT and CNT_RETRAIN count one, and ERR_STATUS.REPLAY_LIMIT is set
once, because both requests lead to the same retrain.

A NAK or timeout acted on in the last active cycle starts a replay that puts no
word on the wire and is counted like any other.

A NAK episode starts with a bad CRC or a gap while the link is active. It ends
on a good NUL or sequenced flit whose seq equals exp, at a clean-up, or when the
link leaves the active state. A NAK that is still waiting to be sent when such
a word arrives is dropped. The ack and nak in a word reflect the receive state
at the start of the cycle in which the word is registered, so an accept shows
up in the following word.

Every word that a sender builds after a lost flit carries a seq past that
flit, until the sender replays from it, because a NUL carries the next
sequence number. A word at exp therefore arrives only once the lost flit is
being resent, and a loss is never NAKed twice. A corrupted word while the far
side is idle opens an episode that the next good NUL closes, so the next loss
is again recovered by a NAK rather than by the replay timeout.

A NUL carries the sequence number of the next sequenced flit: the replay start
in the cycle of a bring-up replay request, the next replay flit during a replay,
and the next new sequence number otherwise.

Credits
~~~~~~~

Each channel has RX_BUF_BEATS of receive buffer and RX_CREDITS remote
credits, so one credit covers a message of up to four beats. The sender spends a credit at a message's first beat.
The receiver returns a credit when the message leaves its receive buffer, in
the credit fields of its next sequenced flits, at most three per channel per
flit. A flit is sequenced when it carries a beat or a credit return. Credit
returns are replayed fields and are applied only when their flit is accepted
in sequence, so every credit arrives exactly once.

A side starts with no remote credits after its reset and after a fresh
bring-up. The far side then returns its real free space, RX_CREDITS less the
complete messages still held in its buffer, through the same credit fields.
Credits returned beyond RX_CREDITS are a protocol error.

Bring-up
~~~~~~~~

A side raises ``o_phy_link_en`` when the link-enable register is set, and
waits for ``i_phy_link_up``. It then sends INIT words until it is active.
Words received while ``i_phy_link_up`` is low are ignored.

#. Each side sends INIT with its fresh flag and cleaned = 0.
#. For its first BRINGUP_QUIET link cycles in INIT, a side ignores every
   word that it checks. CRC errors and reserved formats are still reported.
#. On the first good INIT after the quiet window, a side decides whether the
   bring-up is fresh. It is fresh when either INIT so far carries fresh = 1
   (its own or the far side's). The side enters CLEANED in the next link
   cycle, in which a fresh bring-up cleans up (see below). It sends INIT with
   cleaned = 1 and its exp_seq from that cycle, or after a clean-up from the
   cycle after it.
#. A side that has cleaned up becomes active on a good INIT with cleaned = 1,
   or on any good NUL or sequenced flit, because the far side sends those only
   when it is active. Before its own clean-up it ignores them.
#. A side that becomes active clears its fresh flag. Without a fresh
   bring-up, it replays its outstanding flits from the far side's exp_seq.

A side that receives no good INIT for INIT_TIMEOUT link cycles while in INIT or
CLEANED retrains. The INITs that it ignores in the quiet window do not count.
An active side ignores an INIT with cleaned = 1, which is a late copy from
the same bring-up, and retrains on an INIT with cleaned = 0, which shows that
the far side has started a new bring-up.

The quiet window drains the words that the far side sent before it received
this side's first INIT: words from the far side's earlier bring-up or active
period, and words that the PHY held across a link drop. Without it, a side
that enters INIT can go active within a few cycles on the far side's old INITs
and NULs, or decide its clean-up from a fresh flag that is no longer true.
The INITs that it sent meanwhile then reach the far side after the far side
went active in the same way, restart it, and the two sides keep restarting
each other. Words arrive in order, so the window is long enough when it
exceeds the round trip from this side's first INIT to the far side's answer,
about 2D + 6 link cycles, which is 70 at the largest PHY delay for which
correctness is specified. The rest of the window covers a few corrupted
INITs. A PHY that holds words across a drop must deliver them in order within
D link cycles of raising ``i_phy_link_up`` again.

The clean-up of a fresh bring-up is done once per bring-up:

- the replay buffer is emptied and the discarded flits are counted as lost,
- sequence numbers restart at 0 in both directions,
- the unsent rest of a message whose first beat was already sent is dropped
  and counted as lost,
- receive-buffer beats of a message whose end never arrived are dropped and
  counted as lost,
- remote credits are set to zero, and the credits to return are set to the
  real free space of the receive buffer.

Messages that were complete in a receive buffer, and messages queued for
transmit whose first beat was not yet sent, are kept.

The link-enable output stays low for at least RETRAIN_CYCLES after every drop,
including the first enable after a link-domain reset. Clearing LINK_EN sends
the link to the DOWN state at once and is not counted as a retrain.

Retrain
~~~~~~~

A retrain drops ``o_phy_link_en`` for at least RETRAIN_CYCLES and then repeats
bring-up. Its causes are a fall of ``i_phy_link_up``, a software request, a
protocol error and the replay limit. They act in the INIT, CLEANED and ACTIVE
states. In WAIT_UP only a software request retrains, and in DOWN and RETRAIN
none does. An INIT with cleaned = 0 received while active sends the link back
to INIT without dropping ``o_phy_link_en``, and counts as a retrain. The quiet
window applies to this restart as well, so the link is back no sooner than
BRINGUP_QUIET link cycles plus a round trip later. Flits waiting for replay
survive a retrain unless the next bring-up is fresh. Nothing sequenced is sent
while the link is not active.


Model-checked rules
~~~~~~~~~~~~~~~~~~~

The replay, acknowledgement, credit and bring-up rules above were checked with
two rumur models before the retry and link-control RTL was written (``make
model``, outside CI). The message model has two link ends over two lossy
channels, with sequence numbers modulo 4, a window of 3, a receive buffer of a
few one-beat messages, at most one corrupted word and at most one link-domain
reset or PHY link drop per run. Words stay in flight across an INIT restart,
and a PHY link drop either flushes the channels or holds their words until
the link is up again. The pipeline model follows the transmit and
receive pipeline cycle by cycle (credit spend at the flit body, sequence number
and replay-buffer write at the transmit word, acceptance with credit and ack
application at the check stage). Both check delivery exactly once and in order,
credits that never exceed the receive buffer, acks inside the window, and that
no state meets a word it does not expect. The pipeline model also checks that
the receiver sends a second NAK only after a new corrupted word or an accept,
and covers a good NUL at exp that ends an episode. ``make model`` runs it once
more with episodes that end on any good word, and passes only if that run
sends such a second NAK. Liveness is checked as "from every reachable state,
all messages can be delivered once faults stop". The pipeline model also
includes the full-window build stall of Arbitration, with a corrupted word
whose ack may differ from the last one applied. Its two credits never fill the
window, so ``make model`` runs it once more with four credits, one corrupted
word, no replay timer and no liveness check, and passes only if a build is
held and a corrupted word lets a body be built into a full window. With the
replay timer added, that run fails: a replay resends flits that the receiver
has already accepted, and one that lags exp by more than half the sequence
space reads as a gap, so the receiver sends a NAK without a new loss. In the
design that takes a replay of over 32 accepted flits, as after a NAK for a
corrupted idle word that reaches the sender after a long burst. It costs a
replay and leaves a loss within the false episode to the replay timeout, and
it loses or repeats no message.

The message model has no timer for the quiet window. It lets the window end
at any point after the far side has received an INIT of the current bring-up
and every word still in flight towards this side was sent after that, which
is what the window's length provides within the specified PHY delay. A word
sent before its sender had received an INIT of the receiver's current
bring-up is stale. The model checks that a stale word never decides a
clean-up and never completes a bring-up, and it reports a livelock when a run
has more than three INIT restarts. ``make model`` also runs the model without
the quiet window and passes only if both failures are found: a clean-up
decided from a stale INIT, and, with both sides starting from valid link
state and one PHY link drop that holds its words, two sides that restart each
other without end.

The rules below were settled while writing the models.

- Gap and duplicate distances scale with the modulus M: a flit shows a gap
  when (seq - exp) mod M is 1 to M/2 - 1 and is a duplicate when it is M/2 to
  M - 1, and the window is M - 1.
- The replay request of a bring-up acts as an ack of the far side's exp_seq - 1
  and is checked like any ack. With a full window it equals acked, which is
  valid and means that every outstanding flit arrived. The first run of the
  model rejected this case, and the top-level test with a full window before a
  link drop covers it.
- INIT carries no credits. A model variant in which INIT advertised free
  credits lost one credit whenever a receive slot was freed between sending
  the INIT and the clean-up. Credits therefore restart at zero and come back
  through the ordinary credit fields.
- A cleaned side has no remote credits until the far side is active and
  returns them. The flits it discards in a later fresh bring-up carry only
  credit returns, which the clean-up restores, so no message is lost when the
  link drops during bring-up after one side went active.
- The first good INIT after the quiet window moves a side from INIT to
  CLEANED, even when it is marked cleaned, and a CLEANED side ignores INITs
  marked not cleaned.
- Without the quiet window, a stale INIT with fresh = 1 makes one side clean
  up on its own, which loses the far side's replay state, and stale INITs and
  NULs complete a restarted bring-up at once, which gives the restart
  livelock. A bring-up tag in INIT that the far side echoes needs no delay
  limit for INITs, but NULs carry no tag and the INIT format would change, so
  the timed window was chosen.

The models leave out split messages, the crossings and ratio changes, more
than one fault of each kind in one run, and liveness with two faults. The
message model's replay limit is 1. To decide within the five-minute limit,
its runs are cut as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Size and faults
   * - faults, with covers
     - one message each way, channels one word deep, one corruption and one
       reset or drop
   * - order
     - two messages each way, channels one word deep, one corruption
   * - deep
     - one message each way, channels two words deep, one reset or drop
   * - progress
     - one message each way, channels one word deep, one corruption or one
       reset or drop

Delivery order is therefore checked only with one corruption and no link
fault, and progress only with one-word channels. A run with two messages each
way, two-word channels and both faults did not decide within five minutes.
The livelock check counts INIT restarts and does not search for cycles, so a
livelock made of retrains that drop the link enable would not be reported.
The pipeline model
corrupts only one direction and has a PHY delay of one cycle.

The register crossing has a third rumur model, run by ``make model``. It
follows both domains edge by edge in any order, lets every synchronized bit
that changed since the last edge of its receiving domain be captured old or
new on its own, and lets a reset of either side fall between any two edges.
The full model did not decide within the five-minute limit, so it runs as the
checkers below, each at the largest size that decides with margin. You can
run them alone with ``bash dv/unit/regs/run_model.sh``.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Checker
     - Size after power-on
     - Checks
   * - safety
     - one link reset, one APB reset, two accesses
     - an access that ends without PSLVERR was executed exactly once, an
       access that ends with PSLVERR was not executed or was cleared by a
       link reset, no access is executed after it ended or out of order, and
       the request fields are stable when they are captured
   * - progress, link
     - one link reset, one access
     - the safety rules, and both sides open with no access outstanding
       within 56 rounds of the last reset or of a later access start
   * - progress, APB
     - one APB reset, one access
     - as for the link

A round is a link edge with at least one APB edge since the previous round, so
the bound holds at any clock ratio. Progress is checked as this bounded
response rather than with rumur's liveness property, because it also excludes a
schedule that never settles, and because the liveness search with a reset of
each side and one access did not finish within the limit. The bound of 56
rounds is the smallest that holds at both progress sizes, because 55 rounds
fail after a link reset. A seeded run shows that 51 rounds fail from power-on
alone, where 52 hold.

The checkers leave out the following:

- read data, address decode and the register contents, which only follow an
  executed access
- the link's in-reset flag and the give-up timer, because ending a pending
  access with PSLVERR changes nothing in the crossing and an access may start
  at any edge
- runs with two resets of one side or three resets in all, three or more
  accesses in the safety checker, and progress after resets of both sides
- accesses more than one launch apart, because only two access identifiers
  are told apart
- the hold of every access from the first link edge of a link reset request
  (see Resets), which the model does not contain

At four flush steps the safety checker finds a stale echo that lets an old
toggle through, so an access is executed after it completed or completes
without being executed. This run is part of ``make model`` and must fail.


Data path timing
----------------

The adapter's uncontended latency is measured from the fabric edge on die A
at which the first beat of a message is accepted to the fabric edge on die B
after which that beat is valid on the port, minus the PHY delay of D link
cycles. The path is as follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Step
     - Time
   * - transmit crossing
     - below 2T from the accepting fabric edge to the link edge that writes
       the transmit queue
   * - flit body register
     - 1 link cycle
   * - transmit word register
     - 1 link cycle, after which the word is on ``o_phy_tx_data``
   * - PHY
     - D link cycles
   * - receive word register
     - 1 link cycle
   * - check and receive buffer write
     - 1 link cycle
   * - receive crossing, including the wait for its slot
     - below T + T_fabB after the next link edge

The bound is below 8T + T_fabB at every ratio pair, which meets both readings
of the requirement's 8 link cycles plus 2 fabric cycles (8T + T_fabA + T_fabB
and 8T + 2T_fabB) with at least one link period to spare. Repeated
uncontended messages at one ratio pair and one sync phase see identical
latency, because every step is a fixed schedule.

Full rate at 7/8 on both channels needs RX_CREDITS to cover a credit loop of
about 2D + 12 link cycles, and the 63-flit replay window to cover an
acknowledgement round trip of about 2D + 9. The window is the tighter limit,
and it sets the PHY delays given in Sizes and limits. Beyond them the adapter
still delivers everything, at a lower rate.


Arbitration
-----------

Every link cycle the packer fills up to seven slots from the two channels'
transmit queues. A channel may continue a message it has started, and may
start a new message only while it holds a remote credit. Slots are shared by
weighted round robin at beat granularity with the weights of the WEIGHTS
register, and the arbitration is work-conserving, so a slot stays empty only
when neither channel can fill it. The weights w0 (message) and w1 (stream)
take effect as given in Configuration writes, and a weight of 0 counts as 1.

The packer keeps a signed balance B, zero after reset. For each flit body, a0
and a1 are the beats each channel can send. They are its queued beats up to
seven, stopping before a message start without a remote credit and, for the
stream channel, before a second message end. The message channel's share d is
the largest n in 0 .. 7 with B + n(w0 + w1) - 7w0 <= 0. The flit then carries
n0 = min(a0, max(d, need, 7 - a1)) message beats and n1 = min(a1, 7 - n0)
stream beats, where need is the low-latency demand below (0 without one).
Afterwards B grows by n0 w1 - n1 w0 and is clamped to plus or minus (w0 + w1).
While both channels stay saturated, the message channel gets w0 / (w0 + w1) of
the slots to within one beat.

When the low-latency class is enabled and a message of that class has beats
among the message channel's a0 sendable beats, need is the position just past
the last such beat. Messages are split across flits freely. Because n0 is at
least need, every flit body built while a low-latency message has a beat among
the a0 sendable beats carries message beats at least up to the last beat of
that message, or in all seven slots when the message reaches past them. This
is the priority that the class is given on the wire.

A message written into the transmit queue at link edge E is queued for the
flit body built in the link cycle that starts at E (see Data path timing). A
low-latency message with no earlier message of its channel ahead of it and a
remote credit in hand therefore goes into the first flit body built after it
reaches the transmit queue, whatever stream beats are queued, and under stream
load it sees the uncontended latency of Data path timing.

No flit body is built in a link cycle in which the replay window is full, or
is filled by the flit that leaves, unless the word received in that cycle
carries an ack other than the last one applied. That ack is compared before
the word's CRC check, so a corrupted word can let a body be built. The body
that leaves when the window opens is therefore built in the link cycle before,
from the transmit queues of that cycle. A full window delays such a
low-latency message by at most the link cycles that the window stays full. A
body held back by a replay leaves as it was built.

The class does not pass earlier messages of the message channel. While seven
or more beats of earlier messages are sendable ahead of a low-latency message,
or a0 stops before it for want of a remote credit, it has no beat among the a0
sendable beats and adds nothing to need. The earlier messages then move at the
share that d, a1 and the credits give them, and the receiving port presents
one message per fabric edge. A low-latency message behind earlier messages of
its channel is therefore held to no latency bound, only to the priority above
and to the order of its channel.


Ratio change
------------

A ratio change is local to one die. You write the new ratio to RATIO_SHADOW
and then write 1 to RATIO_APPLY. An invalid ratio is refused with RATIO_ERR.INVALID set and the
old ratio kept. A ratio is invalid when p = 0, p > q, q > 32, 4p < q, or p/q is
not in lowest terms (2/4 and 16/32 are refused). A valid ratio is copied to the
pending register, and only that copy is loaded. While a change is pending, a
write to the shadow ratio and a second apply are refused with RATIO_ERR.BUSY
set, and the shadow and pending ratios keep their values. A refused write
still ends without PSLVERR.

While the change is pending the adapter holds both transmit ports not ready and
stops writing the receive crossings. Once every slot written before the hold
has been read, the sequencer strobes ``o_ratio_load`` in the last link cycle of
a hyperperiod, runs the new ratio from that boundary, and restarts the
crossings there. The hold is then released and the pending register clears.
The link keeps running throughout, and the receive buffers absorb what arrives.
A change stalls a channel for at most 96 link cycles.

The strobe falls only in the last link cycle of a hyperperiod of the clocks
that run, and the crossings move to the new schedule at exactly the boundary
that the strobe marks. A sync pulse in a wrong link cycle while the sequencer
waits for lock gives a lock at the wrong phase, which only the next pulse
reveals. Until then the crossings run on a schedule that does not match the
clocks, so their transfers have no guaranteed margin and messages in them may
be corrupted. Such a pulse is a PLL fault that the adapter reports as a sync
error but cannot mask. The sequencer therefore loads a ratio only once a sync pulse has
arrived at its expected phase after the last lock. After a reset or a sync
error a change waits for that pulse, which adds at most one hyperperiod.

No strobe is issued in a link cycle whose sync pulse is wrong, because the
clocks may then be in another cycle of their hyperperiod. A sync error before
or in the strobe cycle postpones the change to a boundary after the relock,
and so does a strobe that the clocks did not take, which shows as a sync error
in the next cycle. A strobe held back by a wrong sync pulse skips the
receive-crossing write of the strobe cycle, and a strobe that the clocks did not
take skips the write of the next cycle. Both writes were planned for the new
ratio, and skipping them keeps a full link period between every write and the
fabric edge that reads it. The pending register clears and RATIO_DONE is set only once
``i_ratio_p`` and ``i_ratio_q`` show the new ratio, so a change is made in full
or not at all. RATIO_ACTIVE shows the ratio that the clocks run, so after a
strobe that they did not take it keeps the old ratio, and the probe's
fractions use it too.

The stall of a change is measured on each fabric port of the changing die as a
gap between two transfers, less one fabric period at the slower of the two
ratios. Every gap that ends after apply is written and begins before the
port's first transfer after the restart counts, and so does every later gap,
except for the recovery stalls below.

A replay recovery can hold the same ports idle, because new flits wait until
a replay is complete. A recovery starts when a word is corrupted on the link.
It ends when the receiver has accepted the flit that the word carried (for a
NUL or a duplicate, the first flit not yet accepted) and the sender has
finished every replay that the receiver's NAKs asked for meanwhile, whether a
NAK or the replay timeout started them. A change can neither cause nor shorten
such a recovery, so:

- a gap that waited on a recovery before the apply counts against the change
  from the apply,
- a gap that began before the restart counts against the change up to the
  moment a recovery holds it at or after the restart, and
- a gap that begins after the port's first transfer following the restart
  counts up to the moment a recovery opens inside it.

The rest of such a gap is a recovery stall.

A recovery stall is reported with the words that caused it, and the 96 link
cycles do not apply to it. The change itself still ends at the restart, so
RATIO_PEND is clear and XING_RUN is set while the recovery goes on.


Resets
------

Each domain has its own reset, and each can be reset alone.

.. list-table::
   :header-rows: 1
   :widths: 12 38 50

   * - Reset
     - Lost
     - Rest of the adapter
   * - link
     - Replay buffer, transmit queues, receive buffers, the messages in the
       crossings, link state, the register file
     - The transmit ports stop accepting before the link logic enters reset,
       and accept again only once the crossings have restarted at the running
       ratio. The fabric-side receive buffers keep their messages, and the
       receive ports go on presenting them. The far die sees a fresh INIT and
       cleans up.
   * - fabric
     - The fabric-side receive buffers (up to RXO_MSGS messages per
       channel) and the messages in the crossings
     - The link side stops the crossings, holds delivery in its receive
       buffers and keeps the link up. The crossings restart at a boundary
       after the reset ends.
   * - APB
     - An APB access in progress
     - The register file keeps its contents.

A link-domain reset of die X may lose the messages in X's transmit queues and
replay buffer that die Y had not yet accepted, and Y's messages that had
reached a flit but were not yet in X's fabric-side receive buffer. Every other
message arrives exactly once and in order.

A fabric-domain reset of any length, even one fabric cycle, reaches the link
side through a synchronizer. The link side reads no transmit slot from the third
link edge after the first fabric edge that samples ``i_fab_rst_n`` low until
the crossings restart. A slot that it reads before then was not written for
its index and is ignored, so no message is taken twice or out of order. The
restart is a run from a stop with its priming lap, planned for the first
boundary after the link side has seen the reset end.

After any restart of the crossings, a side that spends a local credit starts
with none, and the side that owns the buffer advertises its real free space.
A port that is in reset, or whose link-side logic is in reset, never accepts a
transfer. A link-domain reset therefore takes effect in two steps. Once the
first reset after power-up has ended, a request of any length, even one link
cycle, is latched. The adapter first stops the
fabric side of the crossings and then resets the link logic, at most
floor(2q/p) + 4 link edges after the first edge that samples ``i_lnk_rst_n``
low (12 at 1/4, 6 at 7/8 and 1/1). If the link logic has not seen the fabric
side stop by then, as at power-up before its own flops are reset, it enters
reset anyway, because the fabric side has stopped by that edge at the ratio on
``i_ratio_p`` and ``i_ratio_q``. The link logic stays in reset for at least
4 link cycles and until ``i_lnk_rst_n`` is high. The transmit ports may accept
until the link logic enters reset, and those messages are lost with the
transmit queues. The fabric clock must run while ``i_lnk_rst_n`` is low.

At power-up the reset controller's stop wait and reset count start from
unknown values, so a short first request can end the link reset early. Hold
``i_lnk_rst_n`` low for at least 16 link cycles at power-up, with the fabric
clock running. That fills the stop wait of at most 12 link edges and the 4
reset cycles at every ratio. The rules above for a request of any length hold
from the end of that first reset on.

From the first link edge that samples ``i_lnk_rst_n`` low until the link logic
leaves reset, ``o_phy_tx_valid``, ``o_phy_link_en``, ``o_irq`` and
``o_ratio_load`` are low, and ``o_ratio_p`` and ``o_ratio_q`` are zero. This
holds at power-up too, before any other link-domain flop has been reset. It adds no cycle to normal operation. The fabric ports'
ready and valid outputs are low in every cycle in which ``i_fab_rst_n`` is low,
and ``o_apb_pready`` and ``o_apb_pslverr`` are low from the first APB edge that
samples ``i_apb_rst_n`` low.

A ratio change whose strobe would fall after the first link edge that samples
``i_lnk_rst_n`` low is abandoned. The sequencer stops the crossings at once and
keeps the ratio that the clocks run. The pending change is lost with the
register file, so you must apply it again after the reset. No message is lost
by this stop, because the change has already drained the crossings.

A fabric-domain reset does not cancel a pending ratio change. The stopped
crossings count as drained, so the sequencer strobes ``o_ratio_load`` at the
next boundary at which it may load, whether or not the fabric reset has ended.
RATIO_PEND then clears and IRQ_STATUS.RATIO_DONE is set. The crossings restart
at the new ratio as after any fabric reset, and XING_RUN stays 0 until they
do. The fabric reset loses the messages in the crossings as it does at any
other time.

After a reset of either domain, the register crossing stays closed until the
other domain has echoed six flips of a flush bit, so no request from before the
reset is ever executed. An access that starts after the register file's link
reset has ended never ends with PSLVERR. It waits at most 28 link cycles plus
28 APB cycles.

From the first link edge that samples ``i_lnk_rst_n`` low, the register file
performs no access and holds its acknowledge. An access that meets a link reset
ends according to how far it had gone:

- An access that the register file performed before that edge can still end
  without PSLVERR, because its acknowledge may reach the APB side first. Its
  effect is then lost with the rest of the register file.
- An access that had been passed to the link domain but not performed ends
  with PSLVERR once the APB side sees the register file closed by the reset.
- An access that was still waiting to be passed to the link domain, because
  it started during the reset or during the flush of an earlier reset, ends
  with PSLVERR once the APB side has seen the link logic in reset in 8
  consecutive APB cycles. If the link logic leaves reset before that, as with
  a short link reset and a slow APB clock, the access waits for the new flush
  and is then performed on the reset register file, so it ends without
  PSLVERR and takes effect.

An access that ends with PSLVERR in these cases was either not performed or
performed before the reset, which then cleared its effect with the rest of the
register file.


Registers
---------

The APB4 slave decodes a 4 KB space of 32-bit registers. Only whole words are
decoded, so PADDR[1:0] is ignored, and PSTRB applies to every writable field.
PPROT is accepted and ignored. The register file sits in the link domain and
is reached through a request and acknowledge handshake, so PREADY is low for a
few cycles of both clocks on every access. The register file performs one
access at a time, in one link cycle, and a read returns the register as it
stood at the start of that link cycle.

An access to an unmapped word and a write to a read-only register end with
PSLVERR and change nothing. Resets gives the outcome of an access that meets a
link-domain reset. PRDATA is zero in the PREADY cycle of a write and of every
access that ends with PSLVERR. After a reset of either domain, an access waits
with PREADY low for the reset handshake of Resets. An access cut short by an
APB reset may or may not have been performed.

The access types are RO (read-only), RW (read and write), W1C (a 1 written to
a bit clears it, a 0 leaves it) and WO (a 1 written to the bit acts once, and
the bit reads as 0). A register with a WO field is not read-only. Bits that
the table below does not list read as 0 in every register. A write to such a
bit is ignored, and it does not end with PSLVERR unless the register is
read-only. A reset value of live means that the field follows the hardware
state and has no reset value of its own. The counters at 0x100 to 0x134 are
32-bit event counters that saturate at 0xFFFFFFFF, and a write loads the
bytes that PSTRB selects. You will find every offset, field and configuration
reset value in the C header ``sw/mh_d2d_regs.h``.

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
     - 0x4D480100
     - Identification
   * - 0x004
     - CTRL
     - [0]
     - LINK_EN
     - RW
     - 1
     - Link enable (see Bring-up)
   * -
     -
     - [1]
     - RETRAIN
     - WO
     - 0
     - Write 1 to request a retrain
   * -
     -
     - [5:4]
     - CH_EN
     - RW
     - 0x3
     - Channel enables, bit 4 for the message channel and bit 5 for the stream channel
   * -
     -
     - [8]
     - LL_EN
     - RW
     - 0
     - Low-latency class enable
   * - 0x008
     - STATUS
     - [2:0]
     - LINK_STATE
     - RO
     - live
     - Link state: 0 DOWN, 1 WAIT_UP, 2 INIT, 3 CLEANED, 4 ACTIVE, 5 RETRAIN
   * -
     -
     - [4]
     - PHY_UP
     - RO
     - live
     - Level of ``i_phy_link_up``
   * -
     -
     - [5]
     - LOCKED
     - RO
     - 0
     - The sequencer is locked to the sync pulse
   * -
     -
     - [6]
     - XING_RUN
     - RO
     - 0
     - The crossings are running
   * -
     -
     - [7]
     - RATIO_PEND
     - RO
     - 0
     - A ratio change is pending
   * - 0x00C
     - WEIGHTS
     - [3:0]
     - MSG
     - RW
     - 1
     - Message-channel weight w0
   * -
     -
     - [7:4]
     - STR
     - RW
     - 1
     - Stream-channel weight w1
   * - 0x010
     - LL_CLASS
     - [2:0]
     - LL_CLASS
     - RW
     - 0
     - Low-latency class, compared with bits [2:0] of beat 0
   * - 0x014
     - REPLAY_TIMEOUT
     - [15:0]
     - REPLAY_TIMEOUT
     - RW
     - 0x0100
     - Replay timeout in link cycles (see Replay)
   * - 0x018
     - REPLAY_LIMIT
     - [7:0]
     - REPLAY_LIMIT
     - RW
     - 0x08
     - Replays without ack progress before a retrain (see Replay)
   * - 0x020
     - RATIO_SHADOW
     - [5:0]
     - P
     - RW
     - 1
     - Numerator of the next ratio
   * -
     -
     - [13:8]
     - Q
     - RW
     - 1
     - Denominator of the next ratio
   * - 0x024
     - RATIO_APPLY
     - [0]
     - APPLY
     - WO
     - 0
     - Write 1 to check the shadow ratio and make it pending
   * - 0x028
     - RATIO_PENDING
     - [5:0]
     - P
     - RO
     - 1
     - Numerator of the pending ratio
   * -
     -
     - [13:8]
     - Q
     - RO
     - 1
     - Denominator of the pending ratio
   * -
     -
     - [31]
     - VALID
     - RO
     - 0
     - A change to this ratio is pending
   * - 0x02C
     - RATIO_ACTIVE
     - [5:0]
     - P
     - RO
     - ``i_ratio_p``
     - Numerator of the ratio of the current hyperperiod
   * -
     -
     - [13:8]
     - Q
     - RO
     - ``i_ratio_q``
     - Denominator of the ratio of the current hyperperiod
   * - 0x030
     - RATIO_ERR
     - [0]
     - INVALID
     - W1C
     - 0
     - An apply found the shadow ratio invalid
   * -
     -
     - [1]
     - BUSY
     - W1C
     - 0
     - A shadow write or an apply came while a change was pending
   * - 0x034
     - XING_LAT
     - [1:0]
     - TX
     - RO
     - live
     - Worst-case transmit crossing latency in link cycles (see Transfer schedule)
   * -
     -
     - [9:8]
     - RX
     - RO
     - live
     - Worst-case receive crossing latency in link cycles
   * - 0x038
     - REM_CRED
     - [6:0]
     - MSG
     - RO
     - 0
     - Remote credits of the message channel, in messages
   * -
     -
     - [14:8]
     - STR
     - RO
     - 0
     - Remote credits of the stream channel, in messages
   * - 0x040
     - IRQ_STATUS
     - [0]
     - ERR
     - W1C
     - 0
     - An event set an ERR_STATUS bit, even one that was already set
   * -
     -
     - [1]
     - LINK_UP
     - W1C
     - 0
     - The link state became ACTIVE
   * -
     -
     - [2]
     - LINK_DOWN
     - W1C
     - 0
     - The link state left ACTIVE
   * -
     -
     - [3]
     - RATIO_DONE
     - W1C
     - 0
     - A ratio change completed
   * - 0x044
     - IRQ_ENABLE
     - [3:0]
     - ERR, LINK_UP, LINK_DOWN, RATIO_DONE
     - RW
     - 0
     - Enable of the IRQ_STATUS bit at the same position
   * - 0x048
     - ERR_STATUS
     - [0]
     - CRC
     - W1C
     - 0
     - A received word had a bad CRC
   * -
     -
     - [1]
     - PROTO
     - W1C
     - 0
     - Protocol error
   * -
     -
     - [2]
     - SYNC
     - W1C
     - 0
     - Sync error
   * -
     -
     - [3]
     - REPLAY_LIMIT
     - W1C
     - 0
     - The replay limit was exceeded
   * -
     -
     - [4]
     - RATIO
     - W1C
     - 0
     - A ratio write or apply was refused
   * - 0x050
     - PROBE_CTRL
     - [0]
     - ARM
     - WO
     - 0
     - Write 1 to arm the probe
   * -
     -
     - [4]
     - CHANNEL
     - RW
     - 0
     - Marker channel, 0 message, 1 stream
   * -
     -
     - [10:8]
     - CLASS
     - RW
     - 0
     - Marker class, compared with bits [2:0] of beat 0
   * - 0x054
     - PROBE_STATUS
     - [0]
     - TX_DONE
     - RO
     - 0
     - PROBE_TX holds a result
   * -
     -
     - [1]
     - RX_DONE
     - RO
     - 0
     - PROBE_RX holds a result
   * - 0x058
     - PROBE_TX
     - [20:0]
     - TIME
     - RO
     - 0
     - Transmit half in 1/32 link cycle, made of CYCLES and FRAC
   * -
     -
     - [4:0]
     - FRAC
     - RO
     - 0
     - Fraction of a link cycle, in 1/32
   * -
     -
     - [20:5]
     - CYCLES
     - RO
     - 0
     - Whole link cycles
   * - 0x05C
     - PROBE_RX
     - [20:0]
     - TIME
     - RO
     - 0
     - Receive half in 1/32 link cycle, made of CYCLES and FRAC
   * -
     -
     - [4:0]
     - FRAC
     - RO
     - 0
     - Fraction of a link cycle, in 1/32
   * -
     -
     - [20:5]
     - CYCLES
     - RO
     - 0
     - Whole link cycles
   * - 0x100
     - CNT_CRC_ERR
     - [31:0]
     - CNT_CRC_ERR
     - RW
     - 0
     - Received words with a bad CRC
   * - 0x104
     - CNT_NAK_SENT
     - [31:0]
     - CNT_NAK_SENT
     - RW
     - 0
     - Words sent with the nak bit set, which is one word per NAK
   * - 0x108
     - CNT_NAK_RCVD
     - [31:0]
     - CNT_NAK_RCVD
     - RW
     - 0
     - NAKs received and acted on, with or without flits to resend (see
       Replay)
   * - 0x10C
     - CNT_REPLAY
     - [31:0]
     - CNT_REPLAY
     - RW
     - 0
     - Replays started, for any cause
   * - 0x110
     - CNT_REPLAYED_FLIT
     - [31:0]
     - CNT_REPLAYED_FLIT
     - RW
     - 0
     - Flits resent from the replay buffer, without the NUL that starts each
       replay
   * - 0x114
     - CNT_TIMEOUT
     - [31:0]
     - CNT_TIMEOUT
     - RW
     - 0
     - Replays started by the replay timeout
   * - 0x118
     - CNT_RETRAIN
     - [31:0]
     - CNT_RETRAIN
     - RW
     - 0
     - Retrains
   * - 0x11C
     - CNT_SYNC_ERR
     - [31:0]
     - CNT_SYNC_ERR
     - RW
     - 0
     - Sync errors
   * - 0x120
     - CNT_PROTO_ERR
     - [31:0]
     - CNT_PROTO_ERR
     - RW
     - 0
     - Protocol errors
   * - 0x124
     - CNT_NULL_DROP
     - [31:0]
     - CNT_NULL_DROP
     - RW
     - 0
     - Null transfers without TLAST, dropped on transmit
   * - 0x128
     - CNT_LOST_FLITS
     - [31:0]
     - CNT_LOST_FLITS
     - RW
     - 0
     - Replay-buffer flits that a clean-up discards, including flits that carried only credit returns, whose credits the clean-up restores
   * - 0x12C
     - CNT_LOST_MSG_MSG
     - [31:0]
     - CNT_LOST_MSG_MSG
     - RW
     - 0
     - Message-channel messages dropped by the packer and the unpacker
   * - 0x130
     - CNT_LOST_MSG_STR
     - [31:0]
     - CNT_LOST_MSG_STR
     - RW
     - 0
     - Stream-channel messages dropped by the packer and the unpacker
   * - 0x134
     - CNT_REPLAY_LIMIT
     - [31:0]
     - CNT_REPLAY_LIMIT
     - RW
     - 0
     - Replays that exceeded REPLAY_LIMIT and requested a retrain, counting
       requests in consecutive link cycles once (see Replay)

``o_irq`` is high one link cycle after any bit is set in both IRQ_STATUS and
IRQ_ENABLE.

After a link-domain reset, STATUS.LINK_STATE is DOWN. With LINK_EN at its
reset value it moves to WAIT_UP, and ``o_phy_link_en`` rises, 65 link cycles
after the link logic leaves reset. Note that the first access after the reset
waits for the reset handshake (see Resets), so with a slow APB clock the first
value that you read can be WAIT_UP or a later state.

Configuration writes
~~~~~~~~~~~~~~~~~~~~

The register file executes a write in one link cycle, and the register holds
the new value from the next link cycle, W. The new value takes effect as
follows.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Takes effect
   * - CTRL.LINK_EN
     - In W. After a clear, LINK_STATE reads DOWN and ``o_phy_link_en`` is
       low from the link cycle after W.
   * - CTRL.RETRAIN
     - As a request in W only, which acts in the states listed in Retrain.
   * - CTRL.CH_EN
     - At the transmit port. Each receive-crossing slot carries the value to
       the fabric side, so ready follows it after the first fabric edge at
       least 2 link cycles after the start of W, while the crossings run. A
       message accepted up to that edge is sent. The receive port is not
       affected.
   * - CTRL.LL_EN, LL_CLASS
     - For every flit body built from W on, including the messages already
       queued.
   * - WEIGHTS
     - For every flit body built from the link cycle after W on.
   * - REPLAY_TIMEOUT
     - In W, against the timer that is already running. The write does not
       restart the timer, so a flit that has already waited the new value
       times out in W.
   * - REPLAY_LIMIT
     - In W, against the count of NAK and timeout replays since the ack last
       advanced. The write does not clear the count, so if the count has
       already reached the new value, the next such replay starts a retrain.
   * - IRQ_ENABLE
     - ``o_irq`` follows from the link cycle after W.
   * - PROBE_CTRL
     - An arm acts in W, with the CHANNEL and CLASS of the same write. A write
       without ARM changes the value that PROBE_CTRL reads, but the probe keeps
       the channel and class of its last arm until it is armed again.


Latency probe
~~~~~~~~~~~~~

The probe measures the latency of one marker message. Writing PROBE_CTRL with
ARM set clears both done bits, and the next message on the chosen channel
whose beat 0 bits [2:0] equal CLASS is the marker. Arm the probe on both dies
while no marker message is queued or in flight. After any reset of the link
domain, power-up included, the probe is idle until it is armed. It takes no
marker, so PROBE_STATUS, PROBE_TX and PROBE_RX read 0 whatever traffic passes.
On the transmitting die, PROBE_TX is the time from the fabric edge that
accepted the marker to the link edge after which the flit carrying its first
beat is on ``o_phy_tx_data``. On the receiving die, PROBE_RX is the time from
the link edge after which that flit is on ``i_phy_rx_data`` to the fabric edge
after which the first beat is valid on the port. Fabric edges are placed on
the link time line through the sequencer's schedule. In link cycle k of a
hyperperiod, with a = kp mod q, a fabric edge lies (q - a)/p link periods
after the cycle's opening edge, or on it when a = 0.

Each half is rounded down to a multiple of 1/32 link cycle, so PROBE_TX of the
transmitting die plus PROBE_RX of the receiving die is between L - 60/992 and
L link cycles for an end-to-end latency of L link cycles without the PHY delay.
A done bit rises up to 8 link cycles after its event, and the halves wrap at
65,536 link cycles. PROBE_TX and PROBE_RX read 0 while their done bit is 0.

The marker can wait in the receiving die's fabric-side buffer behind earlier
messages while the port is not ready, and PROBE_RX includes that wait. The
receiving die learns that the marker has been loaded into the port's output
register through the transmit crossing. If that load falls while the
crossings are stopped or in the priming lap of a restart, RX_DONE does not
rise, and you must arm the probe again.


Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Error
     - Action
     - Reported by
   * - bad CRC
     - discard, NAK once per episode
     - CNT_CRC_ERR, ERR_STATUS.CRC
   * - reserved fmt with good CRC
     - discard, retrain
     - CNT_PROTO_ERR, ERR_STATUS.PROTO
   * - ack outside the window, or a bring-up exp_seq whose ack (exp_seq - 1)
       is outside it
     - ignore the ack, retrain
     - CNT_PROTO_ERR, ERR_STATUS.PROTO
   * - credits returned beyond RX_CREDITS
     - clamp, retrain
     - CNT_PROTO_ERR, ERR_STATUS.PROTO
   * - replay limit exceeded
     - retrain
     - CNT_RETRAIN, CNT_REPLAY_LIMIT, ERR_STATUS.REPLAY_LIMIT
   * - sync pulse at a wrong phase, or missing, or a ratio strobe that the
       clocks did not take
     - stop all transfers at once, relock on the next pulse, restart
     - CNT_SYNC_ERR, ERR_STATUS.SYNC
   * - invalid ratio, or a ratio write while one is pending
     - refuse, keep the old values
     - RATIO_ERR.INVALID or RATIO_ERR.BUSY, ERR_STATUS.RATIO
   * - APB access to an unmapped address, or a write to a read-only register
     - no effect
     - PSLVERR
   * - APB access that meets a link-domain reset
     - as set out in Resets
     - PSLVERR, except as set out in Resets
   * - reserved stream end code (3)
     - taken as an end without TLAST
     - nothing

Every error that sets an ERR_STATUS bit also sets IRQ_STATUS.ERR, and a
refused ratio request is no exception. CNT_PROTO_ERR counts a reserved fmt
or a bad ack apart from a credit overflow, so it can grow by two in one link
cycle. A credit overflow counts once whether one channel or both overflow.


Simultaneous events
-------------------

Where two events meet on one resource in one cycle, the outcome is as follows.
Register accesses reach the register file one at a time through the APB
slave, so two register writes never meet. Requests that meet a change already
in progress are described with the change itself (see Replay, Ratio change and
Resets).

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Events in the same cycle
     - Outcome
   * - credit return accepted, and a message start that spends a credit
     - Both apply. A returned credit can be spent from the next cycle on.
   * - message leaves the receive buffer, and a credit return is put into
       an outgoing flit
     - Both count. The new credit goes out in a later flit.
   * - transmit queue written and read
     - Both take place. A message written in a cycle is sent at the earliest
       in the next flit body.
   * - receive buffer written by an accepted flit, and a message leaving it
     - Both take place. A message whose end arrives in a cycle leaves at the
       earliest in the next cycle.
   * - two or more replay triggers
     - One replay starts. A clean-up wins over a bring-up replay, which wins
       over a NAK, which wins over the timeout.
   * - NAK received and replay timeout
     - One replay starts, from the NAK's ack + 1. It counts as a NAK replay,
       so CNT_REPLAY and CNT_NAK_RCVD count it, CNT_TIMEOUT does not, and it
       counts once towards REPLAY_LIMIT.
   * - replay timer reaching REPLAY_TIMEOUT, and an ack that advances acked
     - No replay starts and CNT_TIMEOUT does not count. The timer restarts
       from 0 for the new oldest flit, and the count towards REPLAY_LIMIT is
       cleared.
   * - software retrain, PHY link drop, protocol error, replay limit
     - One retrain, counted once in CNT_RETRAIN. Each error is still reported
       as in Errors.
   * - INIT with cleaned = 0 received while active, and any retrain cause
       above
     - The retrain wins. The link goes to RETRAIN, not INIT, so
       ``o_phy_link_en`` drops for at least RETRAIN_CYCLES, and CNT_RETRAIN
       counts one retrain.
   * - LINK_EN cleared, and a retrain cause, RETRAIN = 1 in the same write or
       an INIT restart
     - The link goes to DOWN. CNT_RETRAIN does not count, and a protocol
       error or a replay limit is still reported as in Errors. RETRAIN = 1
       written together with LINK_EN = 1 while the link is DOWN is ignored
       as well.
   * - shadow ratio write or apply, and the link cycle after the
       ``o_ratio_load`` strobe of the pending change
     - The change completes, so RATIO_PEND clears and IRQ_STATUS.RATIO_DONE is
       set. The write is refused as one that came while a change was pending,
       with RATIO_ERR.BUSY, ERR_STATUS.RATIO and IRQ_STATUS.ERR set. Repeat it
       once RATIO_PEND reads 0.
   * - PROBE_CTRL write with ARM set, and a probe event of the old arm (a
       marker accepted, sent, received or presented, or a done bit rising)
     - The arm wins. The event is discarded, and both done bits stay 0 until
       the new marker has been measured. A message that the link side takes
       from the transmit crossing, or receives, in the link cycle of the arm is
       not a marker, so the next one of the chosen channel and class is.
   * - sync error, and a link-domain reset request
     - Both act. A sync error before the link logic enters reset is counted,
       but the reset then clears CNT_SYNC_ERR and ERR_STATUS.SYNC with the
       rest of the register file, so only a read that completes before that
       shows it. While the link logic is in reset no sync error is detected,
       and afterwards the sequencer locks on the first sync pulse.
   * - sync error, and the restart of the crossings after a fabric reset
     - The sync error is handled as at any other time (see Clocks, ratios and
       the sync pulse), and the restart is abandoned. The crossings start
       again from a stop, with a new priming lap, at a boundary after the
       relock.
   * - a hardware event and a write-one-to-clear of the same status bit
     - The bit stays set.
   * - an event counter written by APB and its event
     - The counter loads the written value plus the event count, and
       saturates at 0xFFFFFFFF.
   * - a register read, and a hardware event or state change of a field it
       returns
     - The read returns the value from before the event. The event shows in
       the next read.
   * - messages of both channels ready in one link cycle
     - The arbitration of Arbitration decides. Each channel keeps its own
       order, and the order between the channels is free.
