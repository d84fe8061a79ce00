Design review
=============

Rows R1 to R12 are cases that failed in the plan before design work, and rows
S1 to S10 cases that failed in later changes to the architecture. Each row
gives the fix that the design carries and the test or run that covers it.
Test names are those of ``dv/tests/list``, run by ``make test``, and the rumur
models are run by ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix, or the reason for none
     - Covered by
   * - R1
     - At 7/8 the receive write for the first fabric edge of a hyperperiod
       fell one link edge before the boundary at which both ring indices
       started at zero, so every link write met the wrong fabric read. At 1/4
       the crossing took 13T.
     - high
     - The link side derives its ring index from the pairing, for start, stop
       and ratio change alike. Every slot carries its write index.
     - ``unit_rseq_xing`` (every valid ratio), ``top_ratio_7_8``,
       ``top_ratio_1_4``, ``top_ratio_31_32_8_31``, ``make formal``
   * - R2
     - A stream packet closed by a null transfer (TKEEP = 0, TLAST = 1) lost
       its boundary, so two packets merged.
     - high
     - The stream end code marks a one-beat placeholder for a null transfer
       with TLAST. At most one stream message ends per flit.
     - ``top_stream_null``, ``top_stream_sparse``
   * - R3
     - 2/4 passed the ratio check, the PLL pulsed sync every 2 link cycles,
       and the sequencer saw a sync error every hyperperiod.
     - high
     - Only ratios in lowest terms are accepted.
     - ``unit_regs`` (all 4,096 settings), ``top_ratio_refuse``
   * - R4
     - With a receive buffer full, a corrupted flit whose fmt decoded to
       beats for that channel overwrote the oldest undelivered message.
     - high
     - Every bank write enable is gated by the accept decision of the same
       stage.
     - ``top_stall_full_corrupt``, ``top_corrupt_blocked``
   * - R5
     - Both local credits were placed in ``mh_chan``, but one is spent in the
       link domain.
     - low
     - Each local credit counter sits on the side that spends it.
     - Credit assertions of ``mh_chan``, ``mh_unpack`` and ``mh_d2d``, on in
       every top-level test
   * - R6
     - A die leaving reset D + 3 cycles after the other never saw an INIT
       showing that it had been seen, so bring-up hung. One corrupted INIT did
       the same.
     - high
     - A side that has cleaned up also becomes active on any good NUL or
       sequenced flit. An active side ignores late INITs and retrains on one
       from a new bring-up.
     - Link message model, ``top_reset_skew``, ``top_bring_up_corrupt_init``
   * - R7
     - After the far die's link reset, the survivor kept beats of a message
       whose tail never came, and sent the unsent tail of a message without a
       credit.
     - high
     - A fresh bring-up drops unsent tails and incomplete received messages,
       counts them as lost, and restarts credits from real free space.
     - Link message model, ``top_reset_link_split_7_8``,
       ``top_reset_link_split_1_4``
   * - R8
     - A link-domain reset alone put the sequencer at 1/1 while the clock
       generator still ran 7/8.
     - high
     - The sequencer adopts the running ratio from ``i_ratio_p`` and
       ``i_ratio_q`` after a link reset.
     - ``unit_rseq_xing``, ``top_reset_link_8_31_mid``
   * - R9
     - A fabric reset refreshed the transmit-queue credit while the queue
       still held 8 messages, so 16 messages went into an 8-message queue.
     - high
     - After any restart the spending side starts with no credit, and the
       owner advertises its real free space as a running total.
     - ``top_reset_fabric_full_7_8``, ``top_reset_fabric_full_1_4``
   * - R10
     - A shadow-ratio write during the drain put an invalid ratio into the
       register that loads at the boundary.
     - medium
     - Apply copies the checked ratio into a pending register, which alone
       loads. Writes while a change is pending are refused.
     - ``unit_regs``, ``top_ratio_refuse``
   * - R11
     - With 32 credits the credit loop carries full rate only for a PHY
       delay up to 12 link cycles. Over the lane repair controller, which
       adds about 10 link cycles, payload use at 7/8 falls to 79.8%.
     - medium
     - RX_BUF_BEATS is 256, so RX_CREDITS is 64 and every credit count is
       seven bits wide. The specification states the PHY delay range for
       full rate.
     - ``top_throughput_7_8_d8``, ``top_throughput_7_8_d12``,
       ``top_throughput_7_8_d18``, ``top_throughput_7_8_d24``,
       ``top_throughput_7_8_d29``
   * - R12
     - At a ratio-change restart one sideband slot was skipped, so every
       change leaked one local credit.
     - high
     - Local credit returns travel as wrapping running totals.
     - ``top_ratio_change_20``
   * - S1
     - After a link reset of one die, the survivor used the sequence number
       and credits of INITs sent before its own clean-up, so it overran the
       far receive buffer or never sent again.
     - high
     - A bring-up is fresh when either INIT says so, and both sides clean up.
       Only an INIT marked cleaned carries a usable exp_seq. Credits restart
       at zero.
     - Link message model, ``top_reset_link_far_full_7_8``,
       ``top_reset_link_far_full_1_4``
   * - S2
     - A fabric reset alone let the link side read a slot that the fabric
       side had stopped writing, so an old message went out twice.
     - high
     - Slot storage has no reset and carries its write index, and a reader
       ignores a stale slot. The fabric side learns that it may run through a
       synchronizer.
     - ``unit_rseq_xing``, ``top_reset_fabric_full_7_8``,
       ``top_reset_fabric_full_1_4``, ``make formal``
   * - S3
     - A link reset left the fabric ports accepting for a synchronizer delay,
       and a one-cycle reset could pass unseen, so accepted messages were
       lost.
     - high
     - The link reset is latched and reaches the link logic only once the
       fabric ports are closed.
     - ``top_reset_link_split_7_8``, ``top_reset_link_one_cycle_1_4``,
       ``top_reset_full_link_one_cycle_7_8``
   * - S4
     - A link drop during bring-up, after one side went active, made that
       side discard flits that the other side was never reset to lose.
     - medium
     - A cleaned side holds no remote credits until the far side is active,
       so the flits it may discard carry only credit returns, which the
       clean-up restores.
     - Link message model, ``top_bring_up_drop``
   * - S5
     - A reset of either side of the APB toggle handshake repeated a register
       write or completed one without performing it.
     - high
     - After either reset, each side waits for six echoes of a flush bit
       before it opens. Holding each half of the handshake during the far
       reset was rejected, because the register crossing model then executed
       an access after it had ended with PSLVERR.
     - Register crossing model, ``unit_regs``, ``top_reset_apb_odd_7_8``,
       ``top_reset_apb_even_1_4``, ``top_reset_link_odd_7_8``,
       ``top_reset_link_even_20_7_8``
   * - S6
     - After a sync pulse one cycle late, draining on the old phase wrote and
       read slots less than a link period apart.
     - high
     - A sync error stops every link-side enable at once, stops the fabric
       side through a synchronizer, and restarts only after relocking.
     - ``unit_rseq_xing``, ``top_sync_late_3_4``, ``top_sync_missing_7_8``,
       ``make formal``
   * - S7
     - With 64 credits at 7/8, the 63-flit replay window, and no longer the
       credits, ends full rate. The acknowledgement round trip of about
       2D + 9 link cycles exceeds it from D = 28, and payload use is 95.5%
       at D = 30.
     - medium
     - None in the design. The specification names the window as the limit
       and gives the PHY delays up to which full rate and 97% hold.
     - ``top_throughput_7_8_d29``
   * - S8
     - Every count that can reach 64 needs seven bits. A six-bit count of
       credits to return reads 64 as 0 after a fresh bring-up with an empty
       buffer, so the far side gets no credit and the channel hangs. A 0x3F
       register mask reads 64 as 0.
     - high
     - RCRED_BITS follows from RX_CREDITS, REM_CRED has seven-bit fields,
       and the register header's masks are 0x7F.
     - ``top_credits_8_31``, ``top_reset_link_far_full_7_8``, and the
       REM_CRED check of the cases that read the registers when idle
   * - S9
     - With the stream at full rate at D = 30 to 32, every word of the die
       that returns its credits is a sequenced flit and its window stays
       full. A body built before a low-latency message reached the transmit
       queue then waited in the body register and left without it, so the
       message arrived up to 11 link cycles after its accept at 1/1 and
       D = 32, above the requirement's 10.
     - medium
     - No flit body is built while the window stays full, so the body that
       leaves when it opens is built from that cycle's queues. The
       low-latency bound is still missed by a link cycle at D = 30 to 32
       (Known issues of the README).
     - ``top_lowlat_window_stop_7_8``, ``top_lowlat_d29``,
       ``top_lowlat_d32`` (known issue), the pipeline model
   * - S10
     - The timing constraints charged no skew or jitter between the link and
       fabric clocks, though every crossing slot is a hold path between
       them, and the APB clock had no stated limit.
     - medium
     - The specification states the offset and jitter that the crossings
       tolerate and the highest APB clock. The constraints charge 40 ps to
       hold and 55 ps to setup between the two clocks, 15 ps to setup within
       each, and time the APB clock at 200 MHz.
     - ``make synth``, ``make pnr`` of mh_xing and mh_rseq


Lane repair and deskew controller
---------------------------------

Rows L1 to L5 are cases that failed in the plan of the lane repair
controller before design work. Each row gives the fix that the design
carries and the test or run that covers it. Test names are those of the lane
controller's test list, which runs two controllers through a lane-level PHY
model, and the rumur model of the training exchange is run by ``make model``.
Row L6 was found in the fix of L1 while the specification was written.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix, or the reason for none
     - Covered by
   * - L1
     - Lanes 0 to 8 at 40 UI and lanes 9 to 17 at 160 UI, a skew of 120 UI,
       left their markers at phases 1 and 5. No window of four phases held
       both groups, so every attempt failed and the link never came up.
     - high
     - The deskew window is DESKEW_WORDS = 5 phases with a delay line of 4
       words, because a skew of s UI spreads the markers over up to
       floor(s / 32) + 2 phases. The frame-number check catches a lane a
       whole frame late. Two groups exactly four phases apart are ordered
       as in row L6.
     - ``lane_skew_127`` (skews of 96 to 127 UI with the earliest lane at
       every bit offset), ``lane_frame_late`` (a lane 8 words late, which
       must be marked bad)
   * - L2
     - At D = 32 with a PHY detect time of 40 link cycles, A's restart
       reached B, and B's restart reached A 17 cycles after A's off time had
       ended, so the two sides restarted each other every 146 cycles for
       ever. The off time covered one round trip, not the loop of two.
     - high
     - TX_OFF_CYCLES exceeds 2 (D + DETECT_MAX + REACTION_CYCLES), and the
       specification bounds the PHY detect time at DETECT_MAX = 24. A fall
       counts only on a lane that locked in this attempt.
     - ``lane_restart_a_train_d32``, ``lane_restart_b_train_d32``,
       ``lane_restart_a_data_d32``, ``lane_restart_b_data_d32`` (D = 32,
       detect time 24), the rumur model (``make model``)
   * - L3
     - B was READY first. A went READY, linked up and sent SOD while it
       switched its spare lanes off. B saw those lanes fall before it took
       the SOD, marked them bad, changed its mask, dropped READY and ignored
       the SOD, so no attempt in which the sides went READY at different
       times brought the link up. Freezing the mask alone carried a selected
       lane that died before SOD into data mode, where only a fall was
       watched.
     - high
     - The mask and the map freeze at RX_DONE. From then on unselected lanes
       are ignored, and ``i_lane_rx_ok`` low on a selected lane, as a level,
       restarts the attempt in training and in data mode alike.
     - ``lane_ready_apart_ab``, ``lane_ready_apart_ba``,
       ``lane_die_before_sod``, the rumur model
   * - L4
     - B was READY and A linked up and sent data. A's one SOD word was
       corrupted on 8 of its 16 lanes. B never saw another SOD or READY and
       waited for ever, and so did A for B's SOD, because TRAIN_TIMEOUT
       stopped at READY.
     - medium
     - TRAIN_TIMEOUT runs until this side's receiver has taken SOD.
     - ``lane_sod_corrupt_half``, ``lane_ready_frames_corrupt``
   * - L5
     - Two info words of 24 payload bits held the lane number, frame number,
       flags and two masks for at most 18 lanes, so 4 spare lanes could not
       be encoded.
     - medium
     - Three info words per frame, with masks of 20 bits.
     - ``lane_spare0``, ``lane_spare2``, ``lane_spare4`` (builds and a short
       training at SPARE_LANES of 0, 2 and 4)
   * - L6
     - Lanes 0 to 8 at 0 UI and lanes 9 to 17 at 127 UI left their markers
       at phases p and p + 4 mod 8 with no lane between. The windows w = p
       and w = p + 4 held the same lanes, the tie took the smaller start, and
       where that was p + 4 the later group got no delay and the earlier one
       four words. The markers then lined up a whole frame apart, the
       frame-number check marked half the lanes bad, and attempts could fail
       in the same way each time.
     - high
     - On such a tie the receiver compares the frame numbers of the two
       groups at the first common marker, takes the other window when the
       rel 4 group is a frame ahead, and starts the test after the new
       delays (lane repair specification, section Deskew).
     - ``lane_skew_127``, the deskew proof of ``make formal``
