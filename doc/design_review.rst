Design review
=============

The plan was reviewed before design work by reviewers who took no part in it
and had only the requirements and the plan. Each finding below came with a
concrete failing case. The plan was fixed as shown, and the table names the
test or run that covers each fix. A row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At 7/8 the receive write for the first fabric edge of a hyperperiod
       falls one link edge before the boundary at which both ring indices had
       started at zero, so every link write met the wrong fabric read. At 1/4
       the crossing took 13T.
     - high
     - The link side derives its ring index from the pairing, not from the
       boundary, for start, stop and ratio change alike. Every slot carries
       its write index.
     - ``rseq_xing`` unit sweep (every valid ratio); top-level fractional
       pairs not yet written
   * - R2
     - A stream packet closed by a null transfer (TKEEP = 0, TLAST = 1) lost
       its boundary, so two packets merged.
     - high
     - The stream end code marks a one-beat placeholder for a null transfer
       with TLAST. At most one stream message ends per flit.
     - top-level ``stream_null`` test
   * - R3
     - 2/4 passed the ratio check, the PLL pulsed sync every 2 link cycles,
       and the sequencer saw a sync error every hyperperiod.
     - high
     - Only ratios in lowest terms are accepted.
     - register check in ``mh_regs``; the register test is not yet written
   * - R4
     - With a receive buffer full, a corrupted flit whose fmt decoded to
       beats for that channel overwrote the oldest undelivered message.
     - high
     - Every bank write enable is gated by the accept decision of the same
       stage.
     - assertion in ``mh_unpack``; the top-level test with a stalled
       consumer and corruption is not yet written
   * - R5
     - Both local credits were placed in ``mh_chan``, but one is spent in the
       link domain.
     - low
     - Each local credit counter sits on the side that spends it.
     - local-credit assertions in ``mh_chan`` and ``mh_unpack``
   * - R6
     - A die leaving reset D + 3 cycles after the other never saw an INIT
       showing that it had been seen, so bring-up hung. One corrupted INIT did
       the same.
     - high
     - A side that has cleaned up also becomes active on any good NUL or
       sequenced flit. An active side ignores late INITs and retrains on one
       from a new bring-up.
     - rumur model of bring-up; top-level skewed-reset test not yet written
   * - R7
     - After the far die's link reset, the survivor kept beats of a message
       whose tail never came and sent the unsent tail of a message without
       a credit.
     - high
     - A fresh bring-up drops unsent tails and incomplete received messages,
       counts them as lost, and restarts credits from real free space.
     - rumur model; top-level link-reset test not yet written
   * - R8
     - A link-domain reset alone put the sequencer at 1/1 while the clock
       generator still ran 7/8.
     - high
     - The sequencer adopts the running ratio from ``i_ratio_p`` and
       ``i_ratio_q`` after a link reset.
     - ``rseq_xing`` unit test (link reset alone); top-level test not yet
       written
   * - R9
     - A fabric reset refreshed the transmit-queue credit while the queue
       still held 8 messages, so 16 messages went into an 8-message queue.
     - high
     - After any restart the spending side starts with no credit and the
       owner advertises its real free space, as a running total.
     - credit assertions; top-level reset tests not yet written
   * - R10
     - A shadow-ratio write during the drain put an invalid ratio into the
       register that loads at the boundary.
     - medium
     - Apply copies the checked ratio into a pending register, which alone
       loads. Writes while pending are refused.
     - register test not yet written
   * - R11
     - With 32 credits the credit loop carries full rate only for a PHY
       delay up to 12 link cycles.
     - medium
     - The specification states the PHY delay range for full rate.
       Throughput is measured at D = 8 and D = 12.
     - throughput test not yet written
   * - R12
     - At a ratio-change restart one sideband slot was skipped, so every
       change leaked one local credit.
     - high
     - Local credit returns travel as wrapping running totals.
     - ``rseq_xing`` unit test; top-level 20-change test not yet written
