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
- a cover point of this plan has no hit,
- a test that is not a listed known issue fails, or a step did not run,
- an exclusion matches no source line.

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
     - ``top_stream_null``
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


Arbitration
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Feature
     - Test
     - Cover point
   * - Long-run share by the WEIGHTS register
     - ``top_weights_equal``, ``top_weights_4_3``, ``top_weights_3_4``
     - ``c_shared_flit``
   * - Seven slots filled from both channels at 7/8
     - ``top_throughput_7_8_d8``
     - ``c_full_flit``
   * - Low-latency class sent ahead of the share
     - ``top_lowlat_1to1``
     - ``c_low_latency_take``, ``c_low_latency_pass``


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
   * - 63 flits outstanding, window full
     - ``unit_retry``
     - ``c_window_full``
   * - Sequence numbers wrap, with replays across the wrap
     - ``top_corrupt_7_8``, ``top_seq_wrap_d32``
     - ``c_seq_wrap``
   * - Replay limit, then retrain
     - ``unit_retry``
     - ``c_replay_limit``
   * - Reserved fmt and an ack outside the window
     - ``unit_retry``
     - ``c_reserved_fmt``, ``c_ack_error``
   * - Credits returned beyond RX_CREDITS
     - ``unit_pack``
     - ``c_credit_overflow``
   * - Protocol error retrains the link
     - ``top_proto_retrain_7_8``
     - ``c_proto_retrain``
   * - NAK and replay timeout in the same cycle
     - no test
     - ``c_nak_with_timeout``
   * - Goodput with one flit in 1,000 corrupted at 7/8
     - ``top_recovery_7_8``
     - none, measured by the test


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
     - ``unit_retry``, ``unit_pack``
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
   * - INIT with cleaned = 0 while active starts a retrain
     - no test
     - ``c_init_restart``
   * - Software retrain
     - ``top_sw_retrain_7_8``
     - ``c_sw_retrain``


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
   * - Ratio change under traffic, loaded at a boundary
     - ``top_ratio_change_7_8``, ``top_ratio_change_8_31``, ``top_ratio_change_20``
     - ``c_ratio_hold``, ``c_ratio_load``, ``c_switch_done``
   * - Invalid ratio refused
     - ``unit_regs``, ``top_ratio_refuse``
     - ``c_ratio_invalid``
   * - Ratio write while a change is pending refused
     - ``top_ratio_refuse`` (known issue)
     - ``c_ratio_busy``
   * - Sync pulse at a wrong phase, or missing
     - ``top_sync_late_3_4``, ``top_sync_missing_7_8``
     - ``c_sync_err``
   * - Uncontended latency within 8 link cycles plus 2 fabric cycles
     - ``top_latency_1to1``, ``top_latency_7_8``, ``top_latency_1_4``,
       ``top_latency_31_32_8_31``, ``top_latency_d0``
     - none, measured by the test
   * - 97% payload use at 7/8
     - ``top_throughput_7_8_d8``, ``top_throughput_7_8_d12``
     - none, measured by the test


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
     - ``top_reset_link_split_7_8``, ``top_reset_link_far_full_7_8``,
       ``top_reset_link_far_full_1_4``, ``top_reset_link_8_31_mid``,
       ``top_reset_link_split_1_4`` (a listed known issue)
     - ``c_link_reset_alone``
   * - Fabric reset alone in mid-traffic
     - ``top_reset_fabric_full_7_8``, ``top_reset_fabric_full_1_4``
     - ``c_fab_reset_alone``
   * - APB reset alone, cutting off an access
     - ``top_reset_apb_7_8``, ``top_reset_apb_1_4``
     - ``c_apb_reset_alone``
   * - Transfer offered in the first fabric cycle after a reset
     - no test in the list
     - ``c_msg_valid_after_fab_reset``
   * - APB access in the first cycle after an APB reset
     - no test in the list
     - ``c_apb_access_after_apb_reset``
   * - APB access while the link domain is in reset
     - no test at the top level
     - ``c_apb_access_in_link_reset``
   * - PSLVERR on an unmapped address
     - ``unit_regs``
     - ``c_pslverr``
   * - Hardware event and write-one-to-clear of the same status bit
     - no test
     - ``c_err_set_and_clear``
   * - Latency probe, marker message time-stamped end to end
     - ``unit_regs``, ``top_probe_1to1``, ``top_probe_7_8``, ``top_probe_8_31``
     - none, checked by the tests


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
     - ``top_ratio_change_replay``, ``top_ratio_change_replay_s2050``
       (known issue)
     - ``c_ratio_change_replay``
   * - A corrupted flit that carries the tail of a split message
     - ``top_corrupt_tail_nak``
     - ``c_crc_err_open_msg``
   * - A corrupted acknowledgement that forces a timeout
     - ``top_corrupt_tail_nak``
     - ``c_timeout_replay``
   * - q = 31 near 1/4 with credits exhausted
     - ``top_credits_8_31``
     - ``c_credits_out_q31``
   * - A sync pulse arriving mid-hyperperiod after reset
     - ``top_reset_link_8_31_mid`` (known issue), ``top_sync_late_3_4``
     - ``c_sync_err``

Note that 1/4 cannot be written with q = 31, so the q = 31 case runs at 8/31,
the nearest legal ratio above 1/4. ``c_crc_err_open_msg`` is reached when a
CRC error arrives while a receive buffer holds part of a message. It shows
that the lost flit carried a continuation, which is the tail in almost every
case, but it does not decode the lost word.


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
       and an ID read after the release returns 0x4D480100 without PSLVERR
       within 28 link cycles plus 28 APB cycles

The testbench builds unchanged against the netlist, because it reaches the
design through its ports only. Both simulators read the same stock RVT cell
models of the platform and ``empty.v``.

The reset bench holds all three resets low from time zero for
floor(2q/p) + 8 link cycles. That covers the longest time a link reset takes
to take effect and its shortest stay in reset. Each reset is released just
after an edge of its own clock, and the APB clock (100 MHz) is unrelated to
the other two. The control outputs are checked in the middle of every cycle
of their domain:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Domain
     - Outputs
   * - link
     - ``o_phy_tx_valid``, ``o_phy_link_en``, ``o_irq``, ``o_ratio_load``
   * - fabric
     - ``o_msg_tx_ready``, ``o_msg_rx_valid``, ``o_axis_tx_tready``,
       ``o_axis_rx_tvalid``, ``o_axis_rx_tlast``
   * - APB
     - ``o_apb_pready``, ``o_apb_pslverr``

The bench also expects the fabric ready and valid outputs low at every edge
that samples the fabric reset low, and PREADY and PSLVERR low at every edge
that samples the APB reset low. It prints the first 40 unknown samples with
their edge, and for each output the edges it checked and the first and last
edge at which it was unknown. Note that the rule for the link outputs is
stricter than the power-up clause of the Resets section of the interface
specification, which lets them stay unknown until the first link reset has
taken effect.
