Design review
=============

Each row below is a case that failed in the design as first planned, with its
severity, the fix that the design carries, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix or reason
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
     - ``unit_rseq_xing`` (every valid ratio), ``top_ratio_7_8``,
       ``top_ratio_1_4``, ``top_ratio_31_32_8_31``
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
     - ``a_txq_credit_max``, ``a_txq_no_overspend`` and ``a_rxo_credit`` in
       ``mh_chan``, ``a_deliver_credit`` and ``a_credit_bound`` in
       ``mh_unpack``, and ``a_txq_credit_max`` and ``a_rxo_credit_max`` in
       ``mh_d2d``, which run in every ``top_*`` test of ``dv/tests/list``,
       among them ``top_throughput_7_8_d8``, ``top_blocked_msg`` and
       ``top_reset_full_fabric_7_8``
   * - R6
     - A die leaving reset D + 3 cycles after the other never saw an INIT
       showing that it had been seen, so bring-up hung. One corrupted INIT did
       the same.
     - high
     - A side that has cleaned up also becomes active on any good NUL or
       sequenced flit. An active side ignores late INITs and retrains on one
       from a new bring-up.
     - rumur message model, ``top_reset_skew``,
       ``top_bring_up_corrupt_init``
   * - R7
     - After the far die's link reset, the survivor kept beats of a message
       whose tail never came and sent the unsent tail of a message without
       a credit.
     - high
     - A fresh bring-up drops unsent tails and incomplete received messages,
       counts them as lost, and restarts credits from real free space.
     - rumur message model, ``top_reset_link_split_7_8``,
       ``top_reset_link_split_1_4``
   * - R8
     - A link-domain reset alone put the sequencer at 1/1 while the clock
       generator still ran 7/8.
     - high
     - The sequencer adopts the running ratio from ``i_ratio_p`` and
       ``i_ratio_q`` after a link reset.
     - ``unit_rseq_xing`` (link reset alone), ``top_reset_link_8_31_mid``
   * - R9
     - A fabric reset refreshed the transmit-queue credit while the queue
       still held 8 messages, so 16 messages went into an 8-message queue.
     - high
     - After any restart the spending side starts with no credit and the
       owner advertises its real free space, as a running total.
     - ``top_reset_fabric_full_7_8``, ``top_reset_fabric_full_1_4``
   * - R10
     - A shadow-ratio write during the drain put an invalid ratio into the
       register that loads at the boundary.
     - medium
     - Apply copies the checked ratio into a pending register, which alone
       loads. Writes while pending are refused.
     - ``unit_regs``, ``top_ratio_refuse``
   * - R11
     - With 32 credits the credit loop carries full rate only for a PHY
       delay up to 12 link cycles.
     - medium
     - The specification states the PHY delay range for full rate.
       Throughput is measured at D = 8 and D = 12.
     - ``top_throughput_7_8_d8``, ``top_throughput_7_8_d12``
   * - R12
     - At a ratio-change restart one sideband slot was skipped, so every
       change leaked one local credit.
     - high
     - Local credit returns travel as wrapping running totals.
     - ``top_ratio_change_20``

   * - S1
     - After a link reset of one die, the survivor followed the non-fresh
       rule with the sequence number and credits of INITs sent before its own
       clean-up, so it either overran the far receive buffer or never sent
       again.
     - high
     - A bring-up is fresh when either side's INIT says so, both sides clean
       up, and only INITs marked cleaned carry a usable exp_seq. Credits
       restart at zero and come back as returns of real free space.
     - rumur message model, ``top_reset_link_far_full_7_8``,
       ``top_reset_link_far_full_1_4``
   * - S2
     - A fabric reset alone let the link side read a slot that the fabric
       side had stopped writing, so an old message went out twice, and a
       reset could change a slot less than a link period before its read.
     - high
     - Slot storage has no reset and carries its write index, so a reader
       ignores a stale slot and a reset never changes a slot off schedule.
       The fabric side learns that it may run only through a synchronizer.
     - ``unit_rseq_xing`` (each reset alone), ``top_reset_fabric_full_7_8``,
       ``top_reset_fabric_full_1_4``
   * - S3
     - A link reset left the fabric ports accepting for a synchronizer delay,
       and a one-cycle reset could pass unseen, so messages were lost after a
       completed handshake.
     - high
     - The link reset is latched and applied to the link logic only once the
       fabric ports are closed.
     - ``top_reset_link_split_7_8`` checks that no port accepts while its
       link logic is in reset
   * - S4
     - A link drop during bring-up, after one side went active, made that
       side discard flits that the other side was never reset to lose.
     - medium
     - A cleaned side holds no remote credits until the far side is active
       and returns them, so the flits it may discard carry only credit
       returns, which the clean-up restores.
     - rumur message model (cover point), ``top_bring_up_drop``
   * - S5
     - A reset of either side of the APB toggle handshake repeated a register
       write or completed one without performing it.
     - high
     - After either reset, each side flips a flush bit and waits for six
       echoes before it opens, so no toggle from before the reset is taken as
       a request. Holding each half of the handshake while the far reset flag
       was raised was rejected, because the register crossing model then showed
       an access executed after it had ended with PSLVERR. This happened after
       a second reset of one side during the handshake, and, with a wait for a
       low acknowledge added, after a reset that cut a raise short.
     - ``unit_regs`` (each reset alone after an odd and an even number of
       accesses, double resets), ``top_reset_apb_odd_7_8``,
       ``top_reset_apb_even_1_4``, ``top_reset_link_odd_7_8``,
       ``top_reset_link_even_20_7_8``, and the register crossing model
       ``dv/unit/regs/mh_regs_handshake.m``, which ``make model`` runs through
       ``dv/unit/regs/run_model.sh`` (safety with one reset of each side and
       two accesses, progress within 56 rounds after one reset of either
       side), and which finds no error at six flush steps and finds the stale
       echo at four
   * - S6
     - After a sync pulse one cycle late, draining on the old phase wrote and
       read slots less than a link period apart, so messages were duplicated,
       lost or corrupted.
     - high
     - A sync error stops every link-side enable at once, stops the fabric
       side through a synchronizer, and restarts only after relocking. There
       is no drain.
     - ``unit_rseq_xing`` (1T slip at 3/4), ``top_sync_late_3_4``,
       ``top_sync_missing_7_8``
