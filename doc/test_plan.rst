Moosehead-D2D test plan
=======================

The adapter is tested in two kinds of bench. Unit testbenches drive the
hardest units alone (the sequencer with its crossings, the packer, the retry
unit and the register block). The two-die testbench connects two complete
adapters through a PHY model with a set delay and flit corruption, checks
every delivered message against the transaction-level model, and checks
every flit on the wire with zlib's ``crc32``. Every test is self-checking,
runs on a fixed seed from a random initial state, and has its assertions on.

Each feature below names the test from ``dv/tests/list`` that exercises it
and the cover point that shows the test reached it. The cover points are SVA
cover properties in ``dv/coverage/mh_cov_points.sv``. They are bound to the
units, so a point is counted in every build that contains its unit, unit
testbench or top level.


Running the tests
-----------------

``make test`` runs every test of ``dv/tests/list``. A test named in
``dv/tests/known_issues`` still runs, and its failure is reported without
failing the run.

``make coverage`` runs ``dv/coverage/run.sh``. It builds coverage versions of
the unit testbenches and of the two-die testbench under ``build/cov``, runs
every test of the list, merges the data of the tests that passed with
``verilator_coverage``, and reports line and branch coverage per module of
the shipped RTL (the files of ``rtl/mh_d2d.f``). It fails when any of the
following holds:

- line or branch coverage of the shipped RTL is below 90%,
- a cover point named in this plan has no hit in the merged data,
- a cover point of ``dv/coverage/mh_cov_points.sv`` is not named in this plan,
- a test that is not a listed known issue fails, or a step did not run,
- an exclusion matches no source line.

A cover point that only a failing listed known issue reaches is the one
exception to the second rule. Its data stays out of the merge, and the report
prints the point as KNOWN with the names of the tests that reach it. When such
a test stops reaching the point, the run fails.

The unit testbenches are built by their own scripts. The coverage script
puts a wrapper for ``verilator`` first on the path, which adds the coverage
options and the cover points and refuses any build folder outside
``build/cov``. The two-die testbench is built with the compile line of
``dv/tb/run_top.sh`` plus the coverage options. The data of a test that
fails, a listed known issue included, is left out of the merge.

You will find the merged data in ``build/cov/merged.dat``, an annotated copy
of every source in ``build/cov/annotated``, and every source line that holds
an uncovered point in ``build/cov/uncovered.txt``.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one exclusion a line as a file pattern,
a source text and a reason. A source text that starts with ```ifndef``
excludes the whole region up to its ```endif``. The assertions of every
module sit in such a region behind ``SYNTHESIS`` and are excluded.

Note that Verilator counts line coverage on procedural blocks only.
Continuous assignments carry no point, so ``mh_d2d``, which holds only
instances and assignments, and the packages report no lines.


Fabric ports
------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Feature
     - Test
     - Cover point
   * - Messages of one to four beats
     - ``top_msg_lengths``
     - ``c_msg_len1``, ``c_msg_len4``
   * - Stream transfers with null granules, packed on receive
     - ``top_stream_sparse``
     - ``c_axis_sparse_keep``
   * - Null transfer with TLAST, carried as a placeholder
     - ``top_stream_null``
     - ``c_axis_null_last``
   * - Null transfer without TLAST, dropped and counted
     - ``top_stream_null``, and across a fabric reset and ratio changes
       ``top_reset_fabric_null_drop_7_8``, ``top_reset_fabric_null_drop_8_31``
       and ``top_ratio_change_null_drop_7_8``
     - ``c_axis_null_drop``, ``c_null_drop``
   * - Receive ready held low while the other channel keeps its rate
     - ``top_blocked_msg``, ``top_blocked_axis``, ``top_backpressure``
     - ``c_msg_rx_stall``, ``c_axis_rx_stall``
   * - Transmit ready low for want of a transmit-queue credit
     - ``top_throughput_7_8_d8``
     - ``c_msg_tx_credit_stall``
   * - Remote credits exhausted
     - ``top_credits_8_31``
     - ``c_credits_out``
   * - Remote credits of each channel spent to zero and held there while a
       message waits to start
     - ``top_credits_8_31``
     - ``c_credits_zero_wait_msg``, ``c_credits_zero_wait_str``
   * - Remote credits of each channel back at their full value (RX_CREDITS)
       after running out
     - ``top_credits_8_31``
     - ``c_credits_full_msg``, ``c_credits_full_str``
   * - Mixed random traffic on both channels at 1/1 with PHY delays of 32, 0
       and 13, the second with uneven load on the two dies
     - ``top_random_s21``, ``top_random_s22``, ``top_random_s23``
     - none, checked against the model

In every top-level test, the testbench probes both fabric ports of both dies
just before each fabric edge. It flips ``i_msg_tx_valid``,
``i_axis_tx_tvalid``, ``i_msg_rx_ready`` and ``i_axis_rx_tready`` one at a
time and expects ``o_msg_tx_ready``, ``o_axis_tx_tready``,
``o_msg_rx_valid``, ``o_axis_rx_tvalid`` and the receive data, length, TKEEP
and TLAST to keep the values that they have at the driven inputs. Each test
prints how many probed edges had each ready and valid output high, so a run
that never opened a port shows. A two-state simulation sees a dependence only
where it changes an output in the state at hand.


Arbitration
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Feature
     - Test
     - Cover point
   * - Long-run share by the WEIGHTS register
     - ``top_weights_equal``, ``top_weights_4_3``, ``top_weights_3_4``,
       ``top_weights_5_4``, ``top_weights_13_15``, ``top_weights_0_1``
     - ``c_shared_flit``
   * - Seven slots filled from both channels at 7/8
     - ``top_throughput_7_8_d8``
     - ``c_full_flit``
   * - Low-latency class sent ahead of the share
     - ``top_lowlat_1to1``, ``top_lowlat_31_32_8_31``
     - ``c_low_latency_take``, ``c_low_latency_pass``
   * - Low-latency message under stream load at the uncontended latency of its
       phase
     - ``top_lowlat_exact_1to1``, ``top_lowlat_exact_7_8``,
       ``top_lowlat_exact_8_31``, ``top_lowlat_exact_31_32_8_31``,
       ``top_lowlat_d29``, ``top_lowlat_d32`` (known issue)
     - ``c_low_latency_pass``
   * - Low-latency message behind earlier messages of its channel
     - ``top_lowlat_behind_7_8``, ``top_lowlat_behind_heavy_1to1``
     - ``c_low_latency_pass``
   * - Low-latency priority across remote-credit stops and link cycles
       without a new flit
     - ``top_lowlat_credit_stop_1to1``, ``top_lowlat_credit_stop_7_8``,
       ``top_lowlat_stall_1to1``, ``top_lowlat_stall_7_8``,
       ``top_lowlat_window_stop_7_8`` (known issue)
     - ``c_low_latency_pass``

A four-beat port at 1/1 supplies at most four beats a link cycle, so the
shares of ``top_weights_4_3`` and ``top_weights_3_4`` are the most that the
favoured channel can take, and any larger weight ratio gives the same share.
``top_weights_5_4``, ``top_weights_13_15`` and ``top_weights_0_1`` use shares
inside that limit (5/9, 13/28 and 1/2, because a weight of 0 counts as 1).
Every weight case holds the measured share to within 0.001.

The ``lowlat`` tests hold every low-latency message with no earlier message
of its channel ahead of it to an exact figure rather than to the uncontended
bound, because at 1/1 a message that loses the pass arrives one link cycle
late and still meets the bound. Both dies send four-beat messages next to
four-beat stream transfers at full rate, with weights 1 and 15. Without the
pass the packer then has three free slots for the message and sends its last
beat one flit later.

After the loaded window the test drains the link and sends two uncontended
messages from every accept phase (modulo the least common multiple of the two
q) at which a low-latency message was accepted. The two must see the same
latency, below 8T + T_fabB, and equal to the figure that the steps of the
specification's Data path timing give: the transmit queue written at the
first link edge at or after F + T, the receive buffer written 4 + D link
edges later, and the message valid from the first fabric edge of the
receiving die at or after the second link edge after that write. A
low-latency message of the loaded window with latency L and uncontended
latency U at its phase must then have L = U when no earlier message of its
channel was taken at the receiving port after the message's uncontended time
(accept + D + U). The test counts the messages taken ahead of a low-latency
one from the fabric edge at which the receiving port took each message, so a
port that holds ready low is allowed for.

A low-latency message behind earlier messages of its channel is held to no
latency figure. Instead the tests follow each transmit queue from the messages
that the sending port accepted. A message is queued from the first link edge
at or after its accept time plus T, the flit body built in the link cycle that
this edge starts leaves as the word two link edges later, and a credit return
counts from the far die's check stage, D + 2 link edges after its word. Every
flit body built while a low-latency message has a beat among the a0 sendable
message beats must carry message beats at least up to the last such beat,
which the tests read from fmt of the new flit's header. A flit with more
message beats than the queue can send, or with an end mark that does not fall
on a message end, fails the test too, because the queue that the test follows
is then not the one that the packer saw.

A returned credit counts as usable from the flit body after the stage that
checks its word, which is the next cycle of the specification. A body that
leaves after link cycles without a new flit may have been built in any of
them, so it must meet the priority of at least one of its possible build
cycles. A message held back by a credit stop or a held body is excused from
the exact-latency check, as the Arbitration section allows. The tests fail
when fewer messages than ``min_lowlat`` (no earlier message at the port) or
``min_behind`` (at least one) were seen, and the ``top_lowlat_credit_stop_*``
and ``top_lowlat_stall_*`` cases also fail when fewer bodies than
``min_credit_stops`` or ``min_stall_bodies`` met a credit stop or a held body.
With 64 remote credits the credit loop at PHY delay 20 no longer runs out on
its own, so in the ``top_lowlat_credit_stop_*`` cases each receiving message
port holds ready low for 70 of every 400 fabric edges, and the far sender runs
out of credits while no credit comes back. ``top_lowlat_window_stop_7_8`` runs
at PHY delay 32, where the replay window fills as well.

At 8/31 on both dies, a message one flit late is seen late only at the accept
phases where a receiving fabric edge falls in the link cycle that the flit
moves, and at sync phases 7 and 19 there is none. ``top_lowlat_exact_8_31``
therefore runs at sync phases 7 and 5, where about half the phases show it.
You can check that a case depends on the pass by adding ``ll_enable_a = 0``
and ``ll_enable_b = 0`` to a copy, which clears LL_EN while the bench still
sends and checks the class. Each of the four ``top_lowlat_exact_*`` cases then
fails, and the two ``top_lowlat_behind_*`` cases fail on flit bodies short of
the priority as well as on late messages.


Link protocol
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Feature
     - Test
     - Cover point
   * - CRC-32 against zlib
     - ``unit_retry``, and every top-level test on the wire
     - none, checked on every flit
   * - Bad CRC discarded, one NAK per episode
     - ``top_corrupt_1to1``, ``top_corrupt_7_8``
     - ``c_crc_err``, ``c_nak_sent``
   * - Gap and duplicate sequence numbers
     - ``top_corrupt_7_8``
     - ``c_gap``, ``c_duplicate``
   * - Replay on a NAK
     - ``top_corrupt_1to1``
     - ``c_nak_replay``
   * - Replay on the timeout after a lost NAK
     - ``top_corrupt_tail_nak``
     - ``c_timeout_replay``
   * - A corrupted idle word, then a corrupted flit after good NULs, recovered
       by a NAK with no timeout
     - ``unit_retry_idle_nak``
     - none, checked by the test
   * - Replay timer held through every replay and restarted at its end, at an
       ack advance and at the first outstanding flit
     - ``top_replay_timer_7_8``
     - none, checked by the testbench
   * - 63 flits outstanding, window full
     - ``unit_retry``
     - ``c_window_full``
   * - Sequence numbers wrap, with replays across the wrap
     - ``top_corrupt_7_8``, ``top_seq_wrap_d32``
     - ``c_seq_wrap``
   * - Replay limit, then retrain
     - ``unit_retry``
     - ``c_replay_limit``
   * - Replay limit exceeded under corruption of one direction at 7/8 and 1/1,
       and of both directions with split messages open both ways, then
       retrain and recovery without loss
     - ``top_replay_limit_7_8``, ``top_replay_limit_1to1``,
       ``top_replay_limit_split_7_8``
     - none, checked by the test
   * - Replays without ack progress up to REPLAY_LIMIT and no further, with
       no retrain
     - ``top_replay_limit_short_7_8``
     - none, checked by the test
   * - Replay limit exceeded again after the bring-up replay and exactly
       REPLAY_LIMIT full replays, with no flit accepted since the first retrain
     - ``top_replay_limit_twice_7_8``
     - none, checked by the test
   * - Replays after a limit retrain's bring-up replay up to REPLAY_LIMIT and
       no further, with no second retrain
     - ``top_replay_limit_cleared_7_8``
     - none, checked by the test
   * - Second limit retrain on die B, and limit hits in consecutive link cycles
     - ``top_replay_limit_twice_b_8_31``, ``top_limit_adjacent_3_4``
     - none, checked by the test
   * - Reserved fmt and an ack outside the window
     - ``unit_retry``
     - ``c_reserved_fmt``, ``c_ack_error``
   * - Credits returned beyond RX_CREDITS
     - ``unit_pack``
     - ``c_credit_overflow``
   * - Protocol error retrains the link
     - ``top_proto_retrain_7_8``
     - ``c_proto_retrain``
   * - NAK and replay timeout in the same cycle, one replay counted as a NAK
       replay
     - ``unit_retry_nak_timeout``, ``top_nak_timeout_7_8``
     - ``c_nak_with_timeout``
   * - Ack that advances acked in the cycle in which the replay timer
       expires, with no replay and no timeout counted
     - ``unit_retry_ack_timeout``
     - none, aimed by the test
   * - REPLAY_TIMEOUT lowered while a flit waits, timing out from the flit's
       own wait and not from the change
     - ``unit_retry_timeout_write``
     - ``c_timeout_replay``
   * - Corrupted words while a stream consumer holds its receive buffer full,
       and a lost NAK recovered by the timeout
     - ``top_corrupt_blocked``, ``top_stall_full_corrupt``
     - ``c_axis_rx_stall``, ``c_timeout_replay``
   * - Error and replay counters against the words on the wire, also at a PHY
       delay of 0
     - ``top_counters_7_8``, ``top_phy_d0_corrupt``, ``top_stall_full_corrupt``
     - none, counted by the testbench
   * - Goodput with one flit in 1,000 corrupted at 7/8
     - ``top_recovery_7_8``
     - none, measured by the test

The ``top_replay_limit`` tests set REPLAY_LIMIT and REPLAY_TIMEOUT on one die
and keep the far die's words from getting through to it. The ``_7_8`` and
``_1to1`` cases corrupt a run of consecutive words of the limited die only,
given as ``corrupt_run_a`` or ``corrupt_run_b`` with the index of the first
word and a count. The ``_split_7_8`` case corrupts every word both ways from
a link cycle in which both dies have a message split over two flits, until the
first link-enable drop.

The test counts the replays that the limited die sends on the wire from the
first corrupted word. It expects exactly REPLAY_LIMIT of them before the die
drops ``o_phy_link_en``, because the replay that exceeds the limit sends only
its NUL. The limited die must drop its enable first and the far die must
follow on the PHY link drop. Each enable must stay low for at least 64 link
cycles, and each die must read LINK_STATE as RETRAIN meanwhile. While the link
is down, the limited die must read CNT_REPLAY one above the replays on the
wire for each limit retrain so far, CNT_REPLAYED_FLIT equal to the replayed
flits on the wire, and CNT_REPLAY_LIMIT and CNT_RETRAIN equal to the limit
retrains so far. With split messages, both dies must
hold the head of a message whose tail has not arrived when the link drops.

Neither die is reset, so neither bring-up is fresh. After the link is back
and the traffic has drained, every message must have arrived once and in
order and every remote credit must be home. Each die must then count one
retrain and one link-enable drop per limit retrain, and only the limited die must count the
limit in CNT_REPLAY_LIMIT and ERR_STATUS.REPLAY_LIMIT. CNT_REPLAY of the
limited die must exceed the replays on the wire by one for each limit retrain,
and on either die by one for each NAK replay started in the last active
cycle, which sends nothing. CNT_TIMEOUT of the limited die must equal
CNT_REPLAY less one bring-up replay per retrain and less the NAKs that found
flits to resend. CNT_CRC_ERR, CNT_NAK_SENT, CNT_NAK_RCVD, CNT_REPLAY of the
far die and CNT_REPLAYED_FLIT must match the wire, and no flit, message or
protocol error may be counted.

The testbench tells from the wire which NAKs a die acts on and which of them
find flits to resend (the specification, section Replay). It follows every
good NAK word that it delivers to the link cycle that checks it. The NAK is
acted on when the word that the die registers at the end of that cycle is a
NUL or a sequenced flit, unless it is the first such word of a bring-up
without a fresh side. It finds flits to resend when a new flit past its ack
was on the die's wire in that cycle or before. The testbench takes the ack of
every NAK word as valid, because the wire monitor fails a test on an ack
beyond the flits sent or moving back. CNT_NAK_RCVD must equal the NAKs acted
on in every test that compares the counters with the wire, for each die
without a link reset. Where no link-enable drop or INIT restart took place,
CNT_TIMEOUT must equal CNT_REPLAY less the NAKs that found flits to resend.

``top_nak_bringup_request`` drops the PHY link under traffic and, in the
bring-up after the drop, corrupts every cleaned INIT of die B and every second
one of die A. Die B goes active on a good cleaned INIT of die A and checks a
corrupted one in its first active cycle, so the word after its first NUL
carries a NAK. Die A goes active on that NUL and checks the NAK in the cycle of
its bring-up replay request. The test fails unless a NAK reached a die in such
a cycle, and CNT_NAK_RCVD must leave it out.

A corruption run must cover the first flit of the last replay that is sent
in full. Its last word must also reach the far die inside the quiet window of
the bring-up after the last retrain, unless the case corrupts that bring-up
on purpose. The test fails when either does not hold, so adjust the count when
you change the traffic, the timeout or the PHY delay.

``top_replay_limit_short_7_8`` sets REPLAY_LIMIT to 3 and corrupts the first
flits of the first two replays, so the third replay goes through. It expects
exactly three replays without ack progress, and no retrain, no link-enable
drop and no CNT_REPLAY_LIMIT count on either die.

``top_replay_limit_twice_7_8`` repeats ``top_replay_limit_7_8``. From the
bring-up replay after the retrain, the testbench corrupts every word of die A
through the first flit of the second replay that follows
(``bringup_corrupt_replays``). Die B accepts nothing meanwhile, but the
bring-up replay request clears the count. The test therefore expects the
bring-up replay and then exactly REPLAY_LIMIT replays in full, followed by a
limit replay that sends only its NUL and starts a second retrain. Each die
must count two retrains and die A two limit hits. The test fails when die B
accepts the flit again before the second retrain.

``top_replay_limit_cleared_7_8`` corrupts the words of die A from the bring-up
replay after the retrain through the first flit of the next replay only. The
test expects die B to accept the flit from the second replay after the
bring-up replay, with no second retrain, so exactly two replays must be sent
in full after the bring-up replay. A count that survived the retrain would
have retrained the link at the first of them. The quiet-window check does not
apply to this case, because it corrupts the bring-up replay on purpose.

A bring-up replay with no flit to resend does not start (the specification,
section Replay), and the tests hold CNT_REPLAY to the replays seen on the wire
plus one limit replay per retrain.

``top_replay_limit_twice_b_8_31`` repeats the second limit retrain on die B at
8/31 with a limit of 3. ``top_limit_adjacent_3_4`` sets the limit to 0 and
sweeps REPLAY_TIMEOUT across the NAK round trip, so that at one setting the
timeout and the NAK reach the limit in consecutive link cycles. Every step
must give one limit hit, one CNT_REPLAY_LIMIT count and one link-enable drop
per retrain. In every step CNT_NAK_RCVD must grow by the NAKs acted on, which
leaves out a NAK that arrives once die A has left the active state, and
CNT_REPLAY by the replays on the wire, one limit replay per retrain and the
NAK replays that sent nothing. At the setting where the two requests meet,
the NAK must be acted on and start a replay that sends nothing.


Bring-up and retrain
--------------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Feature
     - Test
     - Cover point
   * - Fresh bring-up with clean-up
     - ``top_smoke_1to1``, ``top_bring_up_corrupt_init``
     - ``c_fresh_cleanup``
   * - Clean-up discards outstanding flits and partial messages
     - ``unit_retry``, ``unit_pack``, ``top_reset_link_split_*``
     - ``c_lost_flits``, ``c_lost_msg``
   * - Late INIT with cleaned = 1 ignored while active
     - ``top_smoke_1to1``
     - ``c_late_init_ignored``
   * - PHY link drop under traffic, retrain without loss
     - ``top_link_drop``
     - ``c_link_drop``, ``c_retrain``
   * - Bring-up without a fresh side replays from the far exp_seq
     - ``top_link_drop``, ``top_bring_up_drop``
     - ``c_bringup_replay``
   * - NAK checked in the cycle of a bring-up replay request, neither acted
       on nor counted
     - ``top_nak_bringup_request``
     - none, checked by the test
   * - INIT with cleaned = 0 while active restarts bring-up without a
       link-enable drop, on one die or on both in the same link cycle
     - ``top_init_restart_d32``, ``top_init_restart_both_d32``
     - ``c_init_restart``
   * - PHY link drop during bring-up with the words in flight held by the PHY,
       drained by the quiet window without an INIT restart
     - ``top_held_words_drop``, ``top_held_words_drop_d12``,
       ``top_held_words_drop_d32``
     - ``c_link_drop``
   * - Software retrain
     - ``top_sw_retrain_7_8``
     - ``c_sw_retrain``
   * - LINK_EN cleared with RETRAIN set in the same write, then set again with
       RETRAIN set while the link is down, with no retrain counted
     - ``top_link_en_clear_7_8``
     - none, checked by the test
   * - LINK_STATE DOWN after a link reset until ``o_phy_link_en`` rises 65
       link cycles after the release
     - ``top_link_en_clear_7_8``
     - none, checked by the test


Clocks and ratio changes
------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Feature
     - Test
     - Cover point
   * - Fractional ratios 7/8 and 1/4
     - ``top_ratio_7_8``, ``top_ratio_1_4``
     - ``c_ratio_7_8``, ``c_ratio_1_4``
   * - q = 32 on one die and q = 31 on the other
     - ``top_ratio_31_32_8_31``
     - ``c_ratio_q32``
   * - Crossing reader skips a slot not written for its index
     - ``unit_rseq_xing``
     - ``c_stale_slot``
   * - Missing sync pulse followed within 0 to 5 link cycles by a link reset,
       with no sync error left after the reset and the sequencer locked again
     - ``top_sync_link_reset_3_4``
     - ``c_sync_err``
   * - Run cut short in its first lap by a fabric reset, a link reset or a
       missing sync pulse one to three hyperperiods after the restart
     - ``unit_rseq_xing_first_lap``
     - none, checked by the testbench assertions
   * - Mixed random traffic at the ratio pairs 3/5 and 11/13, 5/17 and 9/32,
       and 1/2 and 29/31
     - ``top_random_3_5_11_13``, ``top_random_5_17_9_32``,
       ``top_random_1_2_29_31``
     - none, checked against the model
   * - Ratio change under traffic, loaded at a boundary
     - ``top_ratio_change_7_8``, ``top_ratio_change_8_31``, ``top_ratio_change_20``,
       ``top_ratio_change_1_1_7_8``
     - ``c_ratio_hold``, ``c_ratio_load``, ``c_switch_done``
   * - Fabric reset while a ratio change is pending, with the load during the
       reset and the restart at the new ratio
     - ``top_fabric_reset_ratio_8_31``, ``top_fabric_reset_ratio_short_7_8``,
       ``unit_rseq_xing``
     - ``c_ratio_load``
   * - Invalid ratio refused
     - ``unit_regs``, ``top_ratio_refuse``
     - ``c_ratio_invalid``
   * - Ratio write while a change is pending refused
     - ``top_ratio_refuse``
     - ``c_ratio_busy``
   * - Shadow write and apply in the link cycle that completes a change,
       refused as busy, and IRQ_STATUS.ERR set by a refused ratio
     - ``unit_regs``
     - ``c_ratio_busy``
   * - Sync pulse at a wrong phase, or missing
     - ``top_sync_late_3_4``, ``top_sync_missing_7_8``, ``top_sync_late_1_2``,
       ``top_sync_late_1_4``, ``top_sync_late_8_31``, ``top_sync_missing_1_2``
     - ``c_sync_err``
   * - Sync pulse late or missing while slow consumers leave messages in the
       fabric-side receive buffer, each of which must be delivered
     - ``top_sync_held_7_8``, ``top_sync_held_8_31``
     - ``c_sync_err``
   * - Sync pulse in the strobe cycle of a ratio change, 3/4 to 7/8, and a
       strobe that the clock generator misses, 3/4 to 2/3
     - ``unit_rseq_xing``
     - none, checked by the testbench
   * - Strobe that the clock generator misses on a change from above 1/2 to
       between 1/3 and 1/2 (3/4 to 1/2, 7/8 to 3/8, 31/32 to 11/32 and 16/31
       to 11/31), with every good crossing read at least one link period after
       its write
     - ``unit_rseq_xing_strobe_margin``
     - none, checked by the testbench
   * - Uncontended latency within 8 link cycles plus 2 fabric cycles
     - ``top_latency_1to1``, ``top_latency_7_8``, ``top_latency_1_4``,
       ``top_latency_31_32_8_31``, ``top_latency_d0``, ``top_latency_d32``
     - none, measured by the test
   * - 97% payload use at 7/8
     - ``top_throughput_7_8_d8``, ``top_throughput_7_8_d12``,
       ``top_throughput_7_8_d18``, ``top_throughput_7_8_d24``,
       ``top_throughput_7_8_d29``
     - none, measured by the test


The ratio-change tests measure the stall of each port of the changing die as
the Ratio change section of the interface specification describes, and hold
the change's own part to 96 link cycles. The bench follows every corrupted
word as a replay recovery. A recovery names the flit that the word carried,
or for a NUL or a duplicate the first flit that the receiver had not accepted
when the word reached it. It stays open until the receiver has accepted that
flit and the sender has finished every replay that the receiver's NAKs asked
for meanwhile, because new flits wait until a replay is complete. A NAK
replay holds the ports just as a timeout replay does, so both are set apart
from the change:

- a gap that waited on a recovery before the apply counts from the apply,
- a gap that began before the restart counts up to the moment a recovery
  holds it at or after the restart, and
- a later gap counts up to the moment a recovery opens inside it.

The rest is reported as a recovery stall with the words that caused it. A
port that has not moved when the measurement ends is waited for, up to the
watchdog. Before the idle credit check, the bench stops corrupting and waits
for every recovery to end. The replay timeout counter must reach the number
of recovery stalls that replay runs without a NAK ended.

Resets and registers
--------------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Feature
     - Test
     - Cover point
   * - Dies leaving reset at different times
     - ``top_reset_skew``
     - none
   * - Link reset alone in mid-traffic
     - ``top_reset_link_split_7_8``, ``top_reset_link_split_1_4``,
       ``top_reset_link_split_8_31``, ``top_reset_link_split_d0``,
       ``top_reset_link_split_1_2_1to1``, ``top_reset_link_far_full_7_8``,
       ``top_reset_link_far_full_1_4``, ``top_reset_link_8_31_mid``,
       ``top_reset_link_null_copy_1_2``
     - ``c_link_reset_alone``
   * - Link reset alone while slow consumers leave messages in the
       fabric-side receive buffer, each of which must be delivered
     - ``top_reset_link_held_7_8``, ``top_reset_link_held_1_4``
     - ``c_link_reset_alone``
   * - Link reset alone with a full transmit queue and a full fabric-side
       receive buffer
     - ``top_reset_full_link_7_8``, ``top_reset_full_link_1_4``,
       ``top_reset_full_link_8_31``, ``top_reset_full_link_one_cycle_7_8``
     - ``c_link_reset_alone``
   * - Fabric reset alone in mid-traffic
     - ``top_reset_fabric_full_7_8``, ``top_reset_fabric_full_1_4``,
       ``top_reset_full_fabric_7_8``, ``top_reset_full_fabric_1_4``
     - ``c_fab_reset_alone``
   * - Fabric reset while both transmit ports accept, for 40 cycles and for
       one, and one that loses a null placeholder in the crossing with
       another following it
     - ``top_reset_fabric_now_1to1``, ``top_reset_fabric_short_1to1``,
       ``top_reset_fabric_sparse_7_8_16_23``
     - ``c_fab_reset_alone``
   * - Fabric reset in mid-traffic at PHY delay 1 with a far die whose
       messages still enter the receive crossing after the request, at
       9/32 against 8/31 and 6/23 against 5/18
     - ``top_reset_fabric_slow_far_8_31``, ``top_reset_fabric_slow_far_5_18``
     - ``c_fab_reset_alone``
   * - APB reset alone, cutting off an access
     - ``top_reset_apb_7_8``, ``top_reset_apb_1_4``,
       ``top_reset_full_apb_7_8``, ``top_reset_full_apb_1_4``
     - ``c_apb_reset_alone``
   * - Link-domain control outputs low from the first edge of a link reset,
       at power-up and in mid-traffic, at 1/4 and 1/1, for a 40-cycle and a
       one-cycle request, each on seeds 1 to 3
     - ``top_reset_quiet_1_4_s1`` to ``_s3``, ``top_reset_quiet_1to1_s1`` to
       ``_s3``, ``top_reset_quiet_short_1_4_s1`` to ``_s3``
     - none, checked by the testbench
   * - Transfer offered in the first fabric cycle after a reset
     - ``top_reset_full_*``
     - ``c_msg_valid_after_fab_reset``
   * - APB or link reset alone after an odd and after an even number of
       accesses, with an APB read in the first cycle after the reset
     - ``top_reset_apb_odd_7_8``, ``top_reset_apb_even_1_4``,
       ``top_reset_link_odd_7_8``, ``top_reset_link_even_20_7_8``,
       ``top_reset_link_even_7_8``, ``top_reset_link_one_cycle_1_4``,
       ``top_reset_link_two_cycles_1_4``, ``unit_regs``
     - none
   * - APB access in the first cycle after an APB reset
     - ``top_reset_full_apb_7_8``, ``top_reset_full_apb_1_4``
     - ``c_apb_access_after_apb_reset``
   * - APB access while the link domain is in reset
     - ``top_apb_reset_1_1``, ``top_apb_reset_7_8``
     - ``c_apb_access_in_link_reset``
   * - PSLVERR on an unmapped address
     - ``unit_regs``
     - ``c_pslverr``
   * - PRDATA zero in the PREADY cycle of every write and of every access
       that ends with PSLVERR
     - ``unit_regs``, and every top-level test that makes an APB access
     - none, checked by the tests
   * - Hardware event and write-one-to-clear of the same status bit
     - ``unit_regs``
     - ``c_err_set_and_clear``
   * - Latency probe, marker message time-stamped end to end
     - ``unit_regs``, ``top_probe_1to1``, ``top_probe_7_8``, ``top_probe_8_31``
     - none, checked by the tests
   * - Probe armed in the cycle of a marker event or a rising done bit, and
       CHANNEL and CLASS written without ARM while armed
     - ``unit_regs``
     - none, checked by the test
   * - Unlisted register bits read as 0 and ignore writes
     - ``unit_regs``
     - none, checked by the test
   * - Configuration outputs at the written value from the link cycle after
       the write, with RETRAIN and ARM as one-cycle pulses
     - ``unit_regs``
     - none, checked by the test
   * - Latency probe, marker queued behind a message held on a blocked port
       for 0, 100 and 300 more link cycles
     - ``top_probe_stall_0``, ``top_probe_stall_100``, ``top_probe_stall_300``
     - none, checked by the tests
   * - Probe not armed since power-up or a link reset, with messages of class
       0 on the message channel in both directions
     - ``unit_regs``, ``top_probe_unarmed``
     - none, checked by the tests
   * - APB write that meets a one-cycle link reset request 0 to 14 link
       cycles after it starts, at 1/1 and 7/8
     - ``top_apb_reset_1_1``, ``top_apb_reset_7_8``
     - none, checked by the tests
   * - APB write still waiting for the flush of one link reset when a second
       one starts, performed after a reset of 1 link cycle and ended with
       PSLVERR after one of 40 (APB period 10 ns) or 8 (APB period 1.4 ns)
     - ``unit_regs``
     - none, checked by the test

The ``top_reset_full_*`` tests stall every consumer until both dies have
spent their remote credits, and check from the model that the reset die holds
8 messages in each transmit queue and 40 undelivered messages per channel (32
in the receive buffer and 8 in the fabric-side buffer) before the reset. The
model then allows exactly the losses of the Resets section and expects all of
them. A link reset loses the 8 queued messages and the 32 in the receive
buffer, a fabric reset loses the 8 in the fabric-side buffer, and an APB reset
loses none. The bench offers a transfer on both transmit ports and is ready
on both receive ports in the first fabric cycle after a fabric reset, in the
first cycle the ports may accept again after a link reset, and in the first
fabric cycle it drives after an APB reset. A transmit port must not accept
there after a link or fabric reset, and a receive port must present a message
unless the fabric-side buffer was reset. An APB read of ID starts in the first
APB cycle after each reset and must end without PSLVERR. After a link reset
that first cycle is the one after the latest edge at which the link logic may
leave reset, which is floor(2q/p) + 8 link edges after the first edge that
samples the request, or the release if that comes later.

A link reset request of one to three cycles ends before the link logic enters
reset, so the bench predicts the closed ports from the latched request. The
ports must stay closed from the latest edge at which the link logic enters
reset until the fifth fabric edge after the first sync pulse that the link
logic can see, which falls no sooner than four link cycles after the first
edge that samples the request. That fifth edge is still inside the priming
lap, so the window holds for a request of any length.

After a link reset of one die, the lost-message counters of the far die are
checked against what the far die really accepted. The bench follows the words
that the PHY delivers to each die and applies the receive rules of the link
protocol to them. At the far die's first clean-up after the reset it notes, per
channel, whether the far die held the head of a message whose end had not
arrived, and whether a message of the far die's own had its first beat sent
and its rest not. Each of these counts as one lost message, and the counter
must match exactly. The ``top_reset_link_split_*`` cases aim the reset at an
open head on the far die and fail if the far die holds none at its clean-up.
Whether the far die's own message is still open depends on flits that it
sends after the request, so you will see that half on some seeds only.

The model lets a reset or a sync error lose one unbroken run of messages per
channel and direction, and it bounds that run from both ends with what the
ports and the wire show. After a link reset, the far die's messages whose
credit the reset die had returned at least 16 link cycles before the request
had left its link-side receive buffer, so they sit in the fabric-side buffer
or were delivered, and none of them may be lost. The ``top_reset_link_held_*``
cases slow the reset die's consumers so that this buffer holds messages at the
request. After a fabric reset or a sync error, only the last XING_SLOTS
messages that the die's transmit ports accepted may be lost on their way out.
A fabric reset loses the oldest messages not yet delivered on the way in,
those in the fabric-side buffer and the receive crossing, so a loss there must
begin at the first message that the port had not delivered.
A sync error fixes the end of that run six fabric edges after the missing
pulse, when the transmit ports have closed, so a message that the restarted
crossings take must arrive. The crossing is read in order, so the run must
also end with the last message accepted before the ports closed. On the way in, a sync error may lose only
messages that had reached the far die's wire when it struck, and none that
the credit returns place in the fabric-side buffer, as for a link reset. The
``expect_held`` cases fail when that buffer held nothing at the event.

After a link reset, the far die's CNT_LOST_FLITS must equal the flits that
it had sent and not seen acknowledged by the last word it took before the
PHY link dropped, because its clean-up discards exactly those. The reset
die's own lost-flit and lost-message counters must read zero, because the
reset emptied its buffers.

The wire monitor also holds every credit return to the messages it frees. A
sequenced flit may bring a channel's returned credits to at most RX_CREDITS
plus the messages of that channel that ended in flits up to the flit's own
ack, because a credit returns only once its message has been accepted and has
left the receive buffer.

To find a split message at any ratio pair and PHY delay, the aim offers
four-beat messages on every port at every fabric edge, with every consumer
ready. Where the two channels reach the transmit queue in different link
cycles, the link sends each message whole, so the aim also holds the far
consumers until the reset die has spent its remote credits and then releases
them. The returned credits then start one message on each channel in the same
flit. The reset is driven in the cycle in which the word sent D link cycles
earlier left a head open, so that this word is the last one the far die
takes. The aim asks for an open message on the far die's own wire as well for
the first half of its wait, and settles for the head alone after that.

The top level carries assertions of the block invariants, on in every test.
They check that the remote credits never exceed RX_CREDITS, that the credits
owed to the far die plus the messages held never exceed the receive buffer,
that the transmit-queue and fabric-side receive credits plus the messages
held never exceed TXQ_CREDITS and RXO_MSGS, and that every crossing read
finds the slot written for its index. The transmit crossing check is off
while a link reset closes the fabric half, because the link side reads on
until it sees the fabric half stopped.

The two-die testbench checks the reset rules of the specification on both
dies in every top-level test. At each link edge that samples ``i_lnk_rst_n``
low, and at the four edges after the first one, it expects
``o_phy_tx_valid``, ``o_phy_link_en``, ``o_irq``, ``o_ratio_load``,
``o_ratio_p`` and ``o_ratio_q`` to be zero. At every link edge it expects
``o_phy_tx_data`` to be zero while ``o_phy_tx_valid`` is low. It also checks
the fabric ready and valid outputs at each fabric edge that samples
``i_fab_rst_n`` low, and PREADY and PSLVERR at each APB edge that samples
``i_apb_rst_n`` low. The power-up reset is checked from the first edge, where
the state of every flop is random. The ``top_reset_quiet`` cases set every
IRQ_ENABLE bit before the mid-traffic link reset, and they fail unless
``o_phy_tx_valid``, ``o_phy_link_en`` and ``o_irq`` were high when the request
came. Note that no test has a ratio load due when a link reset starts, so
``o_ratio_load`` is seen low in a reset but is never cut off by one.


Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Corner case
     - Test
     - Cover point
   * - A ratio change on one die while the other streams and a replay is
       in flight
     - ``top_ratio_change_replay``, ``top_ratio_change_replay_s2050``,
       ``top_ratio_change_nak_chain``, ``top_ratio_change_timeout_1_30``,
       ``top_ratio_change_replay_8_31``, ``top_ratio_change_replay_s111``,
       ``top_ratio_change_replay_s112``, ``top_ratio_change_nak_d31``,
       ``top_ratio_change_timeout_open``, ``top_ratio_change_timeout_closed``,
       ``top_ratio_change_nak_timeout_d30``, ``top_ratio_change_nak_pair``
     - ``c_ratio_change_replay``
   * - A corrupted flit that carries the tail of a split message
     - ``top_corrupt_tail_nak``, ``top_corrupt_tail_8_31``
     - ``c_crc_err_open_msg``
   * - A corrupted acknowledgement that forces a timeout
     - ``top_corrupt_tail_nak``
     - ``c_timeout_replay``
   * - q = 31 near 1/4 with credits exhausted
     - ``top_credits_8_31``, ``top_credits_8_31_corrupt``
     - ``c_credits_out_q31``
   * - A sync pulse arriving mid-hyperperiod after reset
     - ``top_reset_link_8_31_mid``, ``top_sync_late_3_4``,
       ``top_sync_after_reset_8_31``, ``top_sync_after_reset_3_4``
     - ``c_sync_err``

In ``top_sync_after_reset_8_31`` and ``top_sync_after_reset_3_4`` the first
sync pulse after a link reset of an idle die comes 15 or 2 link cycles after
the boundary. The die locks at that phase, and the next pulse must give
exactly one sync error and a new lock, after which the traffic must arrive in
full. ``top_ratio_change_replay_s111`` and ``top_ratio_change_replay_s112``
keep two seeds whose stall begins before the apply while replays are in
flight. They pass because the stall rule of the specification counts such a
gap against the change only from the apply.

Note that 1/4 cannot be written with q = 31, so the q = 31 case runs at 8/31,
the nearest legal ratio above 1/4. ``c_crc_err_open_msg`` is reached when a
CRC error arrives while a receive buffer holds part of a message. It shows
that the lost flit carried a continuation, which is the tail in almost every
case, but it does not decode the lost word.


Aimed corner cases
------------------

Three cover points need an event in one exact cycle.

``unit_regs`` writes ones to clear each ERR_STATUS bit from CRC to
REPLAY_LIMIT and raises that bit's event in the link cycle that executes the
write, found from the register file's write strobe. The bit must read back
as 1. It then does the same for IRQ_STATUS.ERR. In the same way it raises the
switch-done input in the cycle that executes a shadow ratio write, and again
for an apply, and expects the write refused as busy.

``unit_retry_nak_timeout`` corrupts one flit on an idle link, measures the
cycles from the flit to the NAK on the retry unit's own timer, and sets
REPLAY_TIMEOUT to that figure. In each of 20 runs the NAK then arrives as the
timeout expires, and the test expects one replay from the NAK's ack + 1, one
NAK and no timeout event.

``top_nak_timeout_7_8`` does the same through the registers of the two-die
testbench, without knowing the timer. It sweeps die A's REPLAY_TIMEOUT one
link cycle at a time from 6 below to 6 above the measured round trip, with
one corrupted flit per step, and reads REPLAY, NAK_RCVD and TIMEOUT after
each. Every step must give either no timeout and one replay, or as many
replays as timeouts plus the NAK's own. Because the sweep must see both kinds,
one step meets the NAK's cycle, where the single replay counts as the NAK's.

``unit_retry_ack_timeout`` aims an ack, in place of a NAK, at the expiring
timer. It sends one flit on an idle link, measures the cycles until its ack
advances acked, and sets REPLAY_TIMEOUT to that figure. In each of 20 runs the ack then
arrives as the timeout expires, and the test expects no replay and no timeout
event.

``top_held_words_drop`` sets the PHY model's ``phy_hold`` option. With it the
PHY keeps the words that are in flight when the link drops and delivers them
with their old spacing once the link is up again. The case drops
the link during bring-up once one die is active, so that each die first
receives INITs or flits from the earlier bring-up. The test counts every INIT
that a die sends after active words with its link enable held high, which is a
restart on an INIT marked not cleaned. It expects at least one held word to
arrive after the link is up again, no restart at all, because the quiet window
drains the held words, one link-enable drop and a RETRAIN counter equal to the
drops plus the restarts on each die, and every message delivered once and in
order. The ``_d12`` and ``_d32`` cases do the same at 7/8 and 8/31 with PHY
delays of 12 and 32. ``c_init_restart`` is reached by ``top_init_restart_d32``
and ``top_init_restart_both_d32`` instead, which deliver an INIT marked not
cleaned to one active die or to both in the same link cycle.


Random soak
-----------

``dv/tests/soak.py`` runs random cases of the two-die testbench over ratios,
PHY delays, corruption rates, traffic, ratio changes and resets, each on its
own seed. No make target runs it, and it is not part of ``make test``. The
soaks below ran on fixed seeds, and every failure was traced.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Run and seeds
     - Cases
     - Failures and causes
   * - first soak, seeds not recorded
     - 614
     - 4, traced to the testbench, the model and two assertion windows
   * - second soak, 300000 to 308399 without 304396 to 304399
     - 8,396
     - 15, traced to the testbench and the model
   * - rerun, 308400 to 317399, on the corrected testbench
     - 9,000
     - none
   * - third soak, 200000 to 242019, on the testbench before those
       corrections
     - 42,020
     - 47, none with lost or corrupted data, as listed below
   * - reset rerun, 400000 to 400299 and 410000 to 412999, on the corrected
       testbench
     - 3,300
     - none
   * - fourth soak, 7100000 to 7101999 over the default kinds, then
       7200000 to 7202655, 7300000 to 7316819 and 7400000 to 7419472
       weighted toward the corner cases of the requirements
     - 40,949
     - 4, a model fault and a testbench fault (both fixed and kept as
       ``top_reset_link_null_copy_1_2`` and ``top_ratio_change_nak_pair``),
       a fault of the case generator (fixed), and a low-latency message over
       its bound at PHY delay 31, the class of ``top_lowlat_d32``
   * - short soaks beside RTL and testbench changes, in the ranges from
       500000, 510000, 700000, 710000, 720000, 730000, 740000, 760000,
       950000, 960000 and 980000
     - 8,409
     - none
   * - on 256-beat receive buffers and the full-window build stall, 70001
       to 70400 over the default kinds and 71001 to 71400 over the aimed
       kinds with ``corrupt`` and ``ratio_change``
     - 800
     - none

The second soak lifted three testbench limits: NAK replays during a ratio
change at corruption rates up to one word in 30, split-message link resets at
any ratio pair and PHY delay, and link resets of one to three cycles under
full queues. The 47 failures of the 42,020 cases were these:

- 37 ratio-change stalls over 96 link cycles, each with a replay recovery in
  the gap. Four cases cut down from them (``top_ratio_change_nak_d31``,
  ``top_ratio_change_timeout_open``, ``top_ratio_change_timeout_closed`` and
  ``top_ratio_change_nak_timeout_d30``) show the same gap without a change,
  and they pass under the stall rule of the specification, which sets replay
  recoveries apart. The other 33 seeds were not run again.
- 2 low-latency messages one link cycle over the bound at PHY delay 32, kept
  as ``top_lowlat_d32``, a listed known issue.
- 6 fabric resets with a slow far die at PHY delays of 1 to 3, in which the
  testbench fixed the loss window at the reset request instead of at the
  crossing stop. The corrected testbench passes all six, and two of them are
  ``top_reset_fabric_slow_far_8_31`` and ``top_reset_fabric_slow_far_5_18``.
- 2 sync-error runs (seeds 211706 and 227456) in which the model matched two
  identical null placeholders to each other. Both pass on the present model.

The fourth soak added the kinds ``ratio_change_replay``, ``corrupt_tail``,
``corrupt_ack``, ``credits_8_31`` and ``sync_after_reset``, which run only
when named, and PHY delays of 28 to 32 in half of their cases. About 5,500 of
its cases ran at PHY delay 31 or 32. ``corrupt_ack`` forces its timeout with a
run of corrupted words, not a single corrupted acknowledgement, and
``sync_after_reset`` delays the first pulse after a link-domain reset only.


Formal proofs
-------------

``make formal`` runs ``formal/run.sh``, which runs every task of
``formal/mh_rseq.sby`` and ``formal/mh_xing.sby`` with SymbiYosys. Every
proof is bounded, so a pass means that no trace up to the stated depth breaks
a property. A task fails the run unless it passes, or it finds a
counterexample and is listed in ``formal/known_issues``.

The sequencer proof checks ``mh_rseq`` with ``mh_rstc`` at ten fixed ratios.
It runs on the link clock alone, so its depth counts link cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Tasks of ``formal/mh_rseq.sby``
     - Kind
     - Depth, link cycles
     - Count
   * - ``r1_1``, ``r1_2``, ``r2_3``, ``r3_4``, ``r5_7``, ``r7_8``, ``r1_4``,
       ``r3_5``
     - bmc
     - 80
     - 8
   * - ``r8_31``, ``r31_32``
     - bmc
     - 200
     - 2
   * - ``r1_1_cover``, ``r7_8_cover``
     - cover
     - 80
     - 2
   * - ``r31_32_cover``
     - cover
     - 200
     - 1

The crossing proof connects ``mh_rstc``, ``mh_rseq`` and both ``mh_xing``
crossings to a clock generator model that follows the contract in the
interface specification. Its ratio runs from a boundary on once
``o_ratio_load`` has been sampled there, and ``i_ratio_p`` and ``i_ratio_q``
report it. A copy of the drain state machine of ``mh_lctl`` and a model of the
pending ratio register drive the hold and the switch, as in ``mh_d2d``. The
model steps from one clock edge to the next, so a depth counts clock events
(a link edge, a fabric edge, or both at once), and the table gives the link
cycles that the depth covers at least.

Each task starts with both domains in reset. A fault task allows up to three
events of these kinds: a reset request of either domain, a missing sync pulse,
a sync pulse in a wrong link cycle, and a ratio change to either ratio of the
task. A steady task allows only ratio changes after the first release of both
resets.

The properties are checked at every clock event once the link logic has been
reset:

- a good read takes the slot that its paired write filled one to two link
  periods before, with the data of that write,
- good reads come in write order and each write is taken at most once,
- no fabric transfer slot runs while the link logic is in reset, and a link
  reset request takes effect within floor(2q/p) + 4 link edges,
- ``o_ratio_load`` is sampled only by a boundary edge, carries the pending
  ratio, and the active ratio equals the ratio that the clocks run,
- the schedule moves to another ratio only in the cycle of the load strobe,
  and after a lock on a true pulse it runs the ratio that the clocks run,
- after a sync fault met while locked, no link-side enable is issued from the
  next link edge until the restart, the fabric side runs on at most three
  fabric edges, and the sequencer locks again on the next true pulse,
- in a steady task every write after the priming lap is read at its paired
  edge, no slot is written again before its read, and good reads follow each
  other without a gap, through every ratio change.

The same rules run as concurrent assertions in ``unit_rseq_xing``, in
``tb_xing_check`` for each crossing and in the assertion block of the
testbench for the sequencer rules.

.. list-table::
   :header-rows: 1
   :widths: 28 20 18 17 17

   * - Task
     - Ratios
     - Kind
     - Depth, events
     - Depth, link cycles
   * - ``r1_1_fault``
     - 1/1
     - fault
     - 40
     - 40
   * - ``r1_2_fault``
     - 1/2
     - fault
     - 64
     - 64
   * - ``r2_3_fault``
     - 2/3
     - fault
     - 80
     - 60
   * - ``r3_4_fault``
     - 3/4
     - fault
     - 80
     - 53
   * - ``r1_4_fault``
     - 1/4
     - fault
     - 100
     - 100
   * - ``r3_5_fault``
     - 3/5
     - fault
     - 75
     - 53
   * - ``r7_8_fault``
     - 7/8
     - fault
     - 74
     - 42
   * - ``s2_3_3_4_fault``
     - 2/3, 3/4
     - fault
     - 52
     - 34
   * - ``s1_2_1_1_fault``
     - 1/2, 1/1
     - fault
     - 40
     - 40
   * - ``r1_1_steady``
     - 1/1
     - steady
     - 48
     - 48
   * - ``r1_2_steady``
     - 1/2
     - steady
     - 80
     - 80
   * - ``r2_3_steady``
     - 2/3
     - steady
     - 80
     - 60
   * - ``r3_4_steady``
     - 3/4
     - steady
     - 80
     - 53
   * - ``r1_4_steady``
     - 1/4
     - steady
     - 100
     - 100
   * - ``r3_5_steady``
     - 3/5
     - steady
     - 75
     - 53
   * - ``r7_8_steady``
     - 7/8
     - steady
     - 74
     - 42
   * - ``s2_3_3_4_steady``
     - 2/3, 3/4
     - steady
     - 52
     - 34
   * - ``s1_2_1_1_steady``
     - 1/2, 1/1
     - steady
     - 40
     - 40
   * - ``r3_4_race``
     - 3/4
     - race
     - 80
     - 53
   * - ``s1_2_1_1_race``
     - 1/2, 1/1
     - race
     - 40
     - 40
   * - ``r1_1_cover``
     - 1/1
     - cover
     - 40
     - 40
   * - ``r3_4_cover``
     - 3/4
     - cover
     - 60
     - 40
   * - ``r1_4_cover``
     - 1/4
     - cover
     - 60
     - 60
   * - ``r7_8_cover``
     - 7/8
     - cover
     - 60
     - 34
   * - ``s2_3_3_4_cover``
     - 2/3, 3/4
     - cover
     - 48
     - 32
   * - ``s1_2_1_1_cover``
     - 1/2, 1/1
     - cover
     - 40
     - 40

A task with one ratio changes only to that ratio. A task with two starts at
the first, and each change goes to either ratio, so both directions are
reached. The cover tasks show how deep the interesting traces are. At 2/3 and
3/4 the first lap after a change is complete at event 34 and a change back at
event 44, and at 1/2 and 1/1 at events 23 and 27. At 7/8 the first change is
done at event 44, because the sequencer loads a ratio only once the sync pulse
after its lock has confirmed it. The proof depths add at least one hyperperiod
of boundary wait to those. The link reset bound of a task with two ratios is
the larger of the two.

At p = 1 and q > 1 every fabric edge falls on link edge 0 of its hyperperiod
and every transmit read on link edge 1. A transmit read therefore never meets
a receive read in one clock event, and the last transmit read after a fabric
reset comes at the first link edge after it, not the third. ``r1_4_cover``
cannot reach :code:`c_sync_restart` and :code:`c_fab_reset_read` for that reason. It
covers :code:`c_sync_restart_apart` (a receive read and then a transmit read after
a sync restart) and :code:`c_fab_reset_last_read` (a transmit read at the first
link edge after a fabric reset) in their place.

The fault tasks leave out two races, which only the tasks ending in ``_race``
allow:

- a sync pulse in a wrong link cycle while the sequencer waits for lock, which
  gives a lock at the wrong phase while a ratio change is pending,
- a link reset request between the cycle in which the sequencer plans a ratio
  load and its strobe.

The proofs do not cover ratio pairs other than those in the table, q above 8
in the crossing proof, a PLL phase slip of the clocks themselves, a ratio
strobe that the clock generator misses, more than three events in one trace,
or any depth beyond the table. The missed strobe is checked in simulation by
``unit_rseq_xing`` and ``unit_rseq_xing_strobe_margin``. The drain state
machine is a copy of the one in ``mh_lctl``, not that module.


Netlist checks
--------------

``make gate`` runs ``dv/gate/run.sh`` on the netlist that ``make synth``
writes, or on the one you name with ``NETLIST=``. It runs outside CI, because
it needs a synthesized netlist and the ASAP7 cell models of the OpenROAD flow
(``FLOW_HOME``). The script copies the netlist into ``build/gate`` first, so a
new synthesis run cannot change it under the checks, and it fails when a tool,
the netlist or a cell model is missing.

The fakeram7_64x256 macros of the replay buffer have no simulation model in
the PDK, so ``dv/gate/fakeram7_64x256_model.v`` stands in for them. It
registers the read data at the clock edge and holds it through a write, as the
wrapper's own RTL model does. An unknown enable or write address turns
everything the access may have touched into X, so that an unknown control pin
is seen downstream instead of passing as an idle cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Check
     - Simulator and start
     - Passes when
   * - Two-die testbench, case ``gate_1to1``
     - Verilator, random initial state
     - every message of 1,500 link cycles of traffic on both channels at 1/1
       is delivered as the transaction-level model predicts, and the ID and
       counter reads match
   * - Reset from X, ``dv/gate/mh_gate_reset_tb.sv``, at 1/1 and 1/4
     - Icarus, every flip-flop and macro word X
     - every control output is known from the first edge of its own domain
       that samples its reset low, through 200 link cycles after the release,
       every output with a specified reset value has it while its reset is
       low, and an ID
       read after the release returns 0x4D480100 without PSLVERR and ends
       within 28 link cycles plus 28 APB cycles of its setup phase

The testbench builds unchanged against the netlist, because it reaches the
design through its ports only. Both simulators read the same stock RVT cell
models of the platform and ``empty.v``.

The reset bench holds all three resets low from time zero for the longer of
the 16 link cycles of a power-up reset and floor(2q/p) + 8 link cycles, the
longest time a link reset takes to take effect plus its shortest stay in
reset. Both give 16 at 1/1 and 1/4. Each reset is released just
after an edge of its own clock, and the APB clock (100 MHz) is unrelated to
the other two. The control outputs are checked in the middle of every cycle
of their domain:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Domain
     - Outputs
   * - link
     - ``o_phy_tx_valid``, ``o_phy_link_en``, ``o_irq``, ``o_ratio_load``,
       ``o_ratio_p``, ``o_ratio_q``
   * - fabric
     - ``o_msg_tx_ready``, ``o_msg_rx_valid``, ``o_axis_tx_tready``,
       ``o_axis_rx_tvalid``, ``o_axis_rx_tlast``
   * - APB
     - ``o_apb_pready``, ``o_apb_pslverr``

The bench also expects the link outputs of this table low and the ratio
outputs zero at every edge that samples the link reset low, the fabric ready
and valid outputs low at every edge that samples the fabric reset low, and
PREADY and PSLVERR low at every edge that samples the APB reset low.
``o_axis_rx_tlast`` has no specified reset value, and the bench requires only
that it is known. These are the reset values of the Resets section of the interface
specification. The bench prints the first 40 unknown or wrong samples with
their time, and for each output the edges it checked and the first and last
edge at which it was unknown.
