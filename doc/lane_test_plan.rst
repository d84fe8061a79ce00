Lane repair test plan
=====================

The lane repair controller ``mh_lane_repair`` is tested in one C++ Verilator
testbench. It connects two controllers, A and B, through two instances of a
lane PHY model, one per direction. Each controller's ``o_lane_tx_data`` and
``o_lane_tx_en`` feed the far controller's ``i_lane_rx_data`` and
``i_lane_rx_ok``. A link-layer model on each side drives ``i_link_en``,
``i_tx_valid`` and a new random ``i_tx_data`` word every valid cycle. A
transaction-level model, written from the specification alone, predicts the
receive mask, the lane results, the latency and the counters. The testbench
reaches the registers through APB from C++, on an APB clock unrelated to the
link clock (2.9 and 3.7 link periods on A and B).

Every case runs from a random initial state (``--x-assign unique
--x-initial unique`` with the case seed) and with the RTL assertions on. An
assertion, a check or the cycle watchdog stops the case with an ``ERROR``
line and a non-zero exit. A case that passes prints ``PASS``. As it runs, a
case prints every attempt start and end with its cause, RX_DONE with the
receive mask, TX_MAPPED, READY, link-up, SOD, the latency of each receive data
mode and the words lost when a data mode ends.


Running the cases
-----------------

``dv/lane/tests/list`` holds one case a line, as a name and the command that
runs it, in the format of ``dv/tests/list``. You run the whole list with the
project's runner::

    dv/run_tests.sh dv/lane/tests/list dv/lane/tests/known_issues

and one case with ``dv/lane/tb/run.sh <case> [seed]``. The script builds the
testbench once for each SPARE_LANES value (``-GSPARE_LANES``) in
``build/lane_tb2/spare<N>``, then runs the case file
``dv/lane/tests/cases/<case>.case``. The case file sets the test routine, the
seed, SPARE_LANES, the PHY delay, detect times, skews, faults, register
values and the length of the run. A case that fails on the present design is
named in ``dv/lane/tests/known_issues`` with its reason, and its failure does
not fail the run.

After a run of the whole list you check the cover points of this plan with::

    dv/lane/tests/cover_check.sh [log folder]

The script reads ``build/logs/<case>.log`` of every listed case, unless you
give another folder, and takes the ``COVER <name>`` lines of the cases that
passed. It prints every point as reached or unreached and fails, naming the
points, when any point is unreached or any listed case has no log. A point
that only a failing case reached counts as unreached.

The model and the PHY model have a self-test that runs without the RTL::

    g++ -O2 -std=c++17 -Idv/lane/model -Idv/lane/tb dv/lane/model/lane_selftest.cpp \
        dv/lane/model/lane_model.cpp dv/lane/tb/lane_phy.cpp -o lane_selftest

It checks the CRC-8 against a byte-wise implementation and the check values
of the specification, the PRBS-31 recurrence and check values, the bit order,
delay, skew and ``i_lane_rx_ok`` timing of the PHY model against an aligner
written as in the specification, every PHY fault, and the model's results for
hand-worked lane sets.


Lane PHY model
--------------

``dv/lane/tb/lane_phy.h`` models one direction of L lanes and can be used in
other benches. Each receive lane l is delayed by 32 D + s_l UI, so stream bit
n of its source lane arrives as bit (n + u_l) mod 32 of the word of cycle
floor((n + u_l) / 32). Its ``i_lane_rx_ok`` follows the source lane's enable
D + detect_l cycles later on both edges. While a transmitter is off its lane
carries 0, or random data when a case asks for it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Fault
     - Effect on the receive lane
   * - dead
     - ``i_lane_rx_ok`` low and data 0
   * - stuck0, stuck1
     - Data all zeros or all ones, ``i_lane_rx_ok`` as usual
   * - biterr
     - Each bit flipped with a set probability (0.01 unless the case says)
   * - swap
     - Two receive lanes take each other's source lane
   * - late
     - 256 UI added to the lane's skew, a whole frame
   * - fail or heal
     - Any fault can start and end at a set cycle
   * - SOD tamper
     - SOD_WORD changed on chosen lanes in the first attempts
   * - READY tamper
     - The three info words of every frame whose STATE carries READY
       changed on chosen lanes
   * - Info spoil
     - The three info words changed on every lane in the frames of one
       frame-number parity within a window of cycles, so that no two
       consecutive frames are valid there


Transaction-level model
-----------------------

For each direction and attempt the model takes the PHY settings that held
from the start of the attempt to RX_DONE, the receiver's TEST_FRAMES as the
attempt sampled it at its start, and LANE_DISABLE and ERR_LIMIT as its
evaluation sampled them. The testbench keeps every configuration write with
the link cycles of its APB access, which bound the cycle W in which the
register file performs it. The evaluation falls within s + 511 + 8
TEST_FRAMES to s + 555 + 8 TEST_FRAMES, with s the first cycle of the lock
wait (Lock, Deskew, Test and Evaluation of the specification). A write that
may fall on either side of that window leaves the lanes whose LANE_DISABLE
bit it changes open to DISABLED, and ERR_LIMIT anywhere between the two
values. It gives each lane the set of results it may
have, in the order of precedence of the specification: DISABLED, NO_LOCK for
a dead or stuck lane, SKEW for a lane outside every window the receiver can
choose, NUMBER for a swapped lane, FRAME for a lane whose words leave the
delay line a frame apart from the rest, and ERRORS. It computes the deskew
window for every value of the receiver's free-running word counter, since
the phase origin is not visible, so a tie that the counter decides leaves the
lanes involved open. Two lane groups exactly four phases apart are the
exception. For them the model applies the order check of the specification
(Deskew). It takes the majority arrival of the rel 0 and of the rel 4 lanes,
which stands for their frame numbers, and moves the window to w + 4 when the
rel 4 lanes are four words earlier. The result is then the same for every
phase origin, so the mask, the delays and the latency are predicted exactly.
When no arrival holds a strict majority in a group, both windows stay open. A lane with bit errors is bad for sure when the chance
of at most ERR_LIMIT flips in the test is below 1e-9, and may be either
otherwise. A lane that dies at least LOCK_WAIT_CYCLES after the start of the
lock wait and more than 16 cycles before RX_DONE has locked and fallen, so it
must be FELL, or SKEW when the window may leave it out. Any other lane whose
fault starts or ends within the attempt may have any result.

From the lanes that must be good the model predicts the slip, the delay and
the latency t + 2 + D + floor((31 + s_late) / 32) + 4 of the window lanes,
and whether the attempt must pass or must fail. It predicts the counters,
IRQ_STATUS, LAST_FAIL and LAST_END from the sequence of attempts and causes
that the testbench applied.


Checks on every cycle
---------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Check
     - Rule
   * - ``o_rx_data`` while ``o_rx_valid`` is low
     - All zero
   * - ``o_lane_tx_data`` of a lane whose enable is low
     - Zero
   * - Transmitter off time at each restart
     - At least TX_OFF_CYCLES from the first cycle all enables are low, and
       at most TX_OFF_CYCLES + 4 while ``i_link_en`` stays high
   * - Attempt start
     - Every lane enabled in the same cycle
   * - Every training word on the wire
     - Marker, STATE with its lane and frame number, RX_MASK and TX_MASK with
       good CRCs and zero reserved bits, one record on every lane of a frame,
       PRBS-31 words from the lane's seed
   * - RX_DONE, TX_MAPPED, READY in the frames
     - The receive mask matches the model and has 16 or more lanes, it never
       changes within the attempt, and the applied transmit mask equals the
       far receive mask
   * - First TX_MAPPED of an attempt
     - Sent only after two consecutive far frames with RX_DONE and one record,
       neither of them spoiled, whose markers reached the receive ports after
       the lock wait ended and whose second TX_MASK word was received before
       the STATE word that carries TX_MAPPED
   * - SOD
     - On the 16 selected lanes in the cycle after the first cycle with
       ``o_link_up`` and ``i_tx_valid`` high, with the other lanes off
   * - Data on the wire
     - Each selected lane carries its logical lane of the word of two cycles
       before
   * - Reaction
     - ``o_link_up``, ``o_rx_valid`` and every enable low 3 cycles after
       ``i_tx_valid`` low in data mode or a selected lane's ``i_lane_rx_ok``
       low after RX_DONE, 3 cycles after the APB response of a retrain, and
       from 3 cycles after ``i_link_en`` falls for as long as it stays low
   * - Link reset
     - Every output low after each edge that samples the reset
   * - Link-up time
     - Both sides up by t0 + T_UP when the model predicts a first attempt
       that must pass
   * - Receive data
     - Every word exactly once, in order, at one latency per data mode that
       lies within the model's range, with ``o_rx_valid`` high in every cycle
       and the first word being the first of the far link layer's data mode
   * - APB
     - PRDATA 0 in the PREADY cycle of a write or of PSLVERR
   * - APB reset
     - PREADY and PSLVERR low after every APB edge that sampled
       ``i_apb_rst_n`` low
   * - Timeout
     - Transmitters off in the cycles s + TRAIN_TIMEOUT + 1 to
       s + TRAIN_TIMEOUT + REACTION_CYCLES, with s the first cycle of the
       lock wait

At the end of each data mode the testbench prints the words that were sent
and not delivered. These are the words still on the way when the receiver
left data mode and the words the link layer offered after the far
transmitter stopped, which the specification allows to be lost. A receiver
that goes on delivering after the far transmitter has stopped delivers words
that no link layer sent. The testbench counts them and does not compare
them, because the reaction check on the receiver bounds how long this lasts.

At the end of each case the testbench reads every counter, IRQ_STATUS and
STATUS of both sides and compares them with the model, and reads the
LANE_STATUS of every lane: the reason must be one the model allows and agree
with RX_MASK, a locked clean lane must show the model's slip, a good lane its
delay and no errors, and the phases of the good lanes must differ as their
arrivals do. A lane that reads ERRORS must show more errors than ERR_LIMIT,
and a window lane with bit errors throughout the attempt must show at least
one error whenever the chance of no flipped bit in the test is below 1e-9.


Cases
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - What it does and checks
   * - ``lane_clean_d0``, ``lane_clean_d8``, ``lane_clean_d32``
     - Clean lanes at D = 0, 8 and 32, with data and the link-up bound
   * - ``lane_skew_random``
     - Random skews up to 127 UI in both directions, with noise on idle lanes
   * - ``lane_skew_127``
     - 32 attempts with skews of 96 to 127 UI, the earliest lane at each bit
       offset 0 to 31, each checked for mask, slip, delay, latency and bound.
       Then ten attempts with lanes 0 to 8 and lanes 9 to 17 four words
       apart, the earliest lane at 0, 2, 9, 17 and 31 UI, each direction
       taking the other order in the same attempt. Every lane must be good
       with the model's exact delay and latency, which needs the order check.
   * - ``lane_skew_out``
     - Three attempts with one lane per direction 5, 6 and 7 words after the
       earliest lane, and two lanes at each of the five arrivals before it.
       The far lane must read SKEW and the link must come up on the other 17
   * - ``lane_fell``
     - One lane per direction dies 600 and 640 cycles after its lock wait
       started, in the test. It must read FELL with LOCKED set, be left out
       of the mask, and both sides must come up in their first attempt
   * - ``lane_frame_late``
     - One lane per direction 256 UI late, which must be FRAME
   * - ``lane_fault_<kind>_1``, ``lane_fault_<kind>_2``
     - One and two faulty lanes of kind dead, stuck0, stuck1, biterr at
       random positions in each direction, and one and two swapped pairs
       (SPARE_LANES 4 for two pairs), all bad with the model's reason
   * - ``lane_too_few``
     - Three dead lanes from A to B: FEW_LANES in STATUS with 15 good lanes,
       ``o_irq``, W1C clearing, CNT_FAILED over three retries, then a lane
       heals and the link comes up
   * - ``lane_fail_in_data``
     - A selected lane fails in data mode: LANE_DOWN ends on both sides, the
       next attempt leaves it out, and data resumes
   * - ``lane_die_before_sod``
     - A selected lane dies after RX_DONE and before SOD: FAIL_LANE_DOWN, then
       a link without it
   * - ``lane_ready_apart_ab``, ``lane_ready_apart_ba``
     - One side enables 3,000 cycles later and tests 1,000 frames, so the
       other waits long in EXCHANGE, in both orders
   * - ``lane_far_absent``
     - B enables 20,000 cycles after A, and A waits in LOCK with no timeout
   * - ``lane_sod_corrupt_half``
     - SOD corrupted on 8 of 16 lanes: B times out once, and both recover
   * - ``lane_sod_corrupt_7``
     - SOD corrupted on 7 of 16 lanes: B takes SOD on 9 votes in the first
       attempt. Then every lane from B to A dies, and A is retrained four
       times once its TX_MAPPED is out. In each attempt the lanes to A come
       back only after B has reached RX_DONE, so A's first votes meet the
       record that its previous attempt read last. Every other frame of B is
       spoiled around A's first votes, and the first TX_MAPPED check must
       hold. A clean attempt then brings the link up
   * - ``lane_ready_frames_corrupt``
     - Every READY frame of A corrupted: both sides come up within T_UP
   * - ``lane_restart_{a,b}_{train,data}_d32``
     - At D = 32 and detect 24, one side restarts alone in the test or in
       data mode, by retrain or by a link-enable toggle; both return with at
       most three more attempts each. In ``lane_restart_a_data_d32`` the
       link enable stays low for 400 cycles, and A must read WAIT_EN in
       STATUS with CNT_FAILED unchanged while it waits
   * - ``lane_enable_toggle``
     - Random enable toggles on both sides for 20,000 cycles, then both high
   * - ``lane_retrain_sw``
     - A write of 0 to CTRL does nothing, a retrain of each side in data
       mode, and CTRL reads 0 right after each retrain write and again in
       data mode
   * - ``lane_disable_mask``
     - Disabled lanes are DISABLED and unused by the far transmitter, a new
       mask waits for the next attempt
   * - ``lane_cfg_lock_wait``, ``lane_cfg_lock_wait_spare0_d0``,
       ``lane_cfg_lock_wait_spare4_d32``
     - TEST_FRAMES 300 is written on A at s + 250 in its lock wait, at
       SPARE_LANES 2, 0 and 4 and D = 8, 0 and 32. The write must end without
       PSLVERR and read back. The RX_MASK word that first carries A's RX_DONE
       must leave A's lanes within s + 511 + 8 x 128 to s + 568 + 8 x 128,
       the evaluation window plus 13 cycles for the flag to reach the next
       frame (1 to register it, FRAME_WORDS, TX_LATENCY and two words), and
       the attempt must reach data mode. A retrain then starts an attempt
       whose RX_DONE must fall in the window for 300 frames
   * - ``lane_cfg_timeout``
     - TRAIN_TIMEOUT 700 on A. The default written at s + 250 leaves the
       attempt to time out with the transmitters off in s + 701 to s + 703.
       700 written at s + 250 of the next attempt leaves that attempt to
       reach data mode. After a retrain the attempt times out at s + 700
       again, although the default is written in its lock wait
   * - ``lane_cfg_eval``
     - One lane from B to A has bit errors at a rate of 0.001 from the start
       of each test of A to its RX_DONE, so it locks cleanly. In A's test,
       at least 32 cycles before the earliest evaluation, LANE_DISABLE is set
       to one lane and ERR_LIMIT to 0xFFFF. The evaluation must mark that
       lane DISABLED and the noisy lane GOOD with errors. At least 32 cycles
       after the latest evaluation, LANE_DISABLE moves to another lane and
       ERR_LIMIT returns to 0. The attempt must reach data mode with RX_MASK
       and LANE_STATUS unchanged. After a retrain the first lane is GOOD,
       the second DISABLED and the noisy lane ERRORS
   * - ``lane_spare0``, ``lane_spare2``, ``lane_spare4``
     - SPARE_LANES 0, 2 and 4 with TEST_FRAMES 96, with SPARE_LANES bad lanes
       in both directions where there are spares
   * - ``lane_reset_link_data``
     - Link reset of A in data mode: STATUS reads OFF during it, TEST_FRAMES
       and CNT_ATTEMPTS keep their values, an access right after it
   * - ``lane_reset_apb_data``
     - APB reset of A in data mode for 6 APB cycles, which cuts short a
       write to an unmapped word while it waits for PREADY. PREADY and
       PSLVERR stay low in the reset, the cut access never completes, an
       access in the first APB cycle after the reset reads the default,
       training is not disturbed, and the counters and IRQ_ENABLE are cleared
   * - ``lane_regs``
     - Reset values, PSLVERR rules, field widths, PSTRB writes to TRAIN_TIMEOUT,
       ERR_LIMIT, LANE_DISABLE, TEST_FRAMES and IRQ_ENABLE (a TEST_FRAMES
       write that would leave 0 is refused), counter byte writes, STATUS in
       data mode, LANE_STATUS with fixed skews, a dead lane and a late lane
       from A to B and a lane with bit errors (rate 0.001) from B to A,
       IRQ_STATUS W1C and the ``o_irq`` timing below. Last, on each side and
       at APB periods of 2.9, 3.7 and 0.7 link periods, an APB reset cuts a
       write to ERR_LIMIT short after its setup or its first access phase,
       while the bus carries a CTRL write with RETRAIN under PSEL low. The
       link must stay in data mode without a new attempt, ERR_LIMIT must read
       0 or the cut value, and every other register its reset value
   * - ``lane_timeout``
     - TRAIN_TIMEOUT 700 on B: three FAIL_TIMEOUT, each at the cycle of the
       timeout check, then the default restored
   * - ``lane_tx_valid_drop``
     - ``i_tx_valid`` low for one cycle in data mode ends it with LINK_EN
   * - ``lane_random_s<N>``, ``lane_random_spare4_s606``
     - Random delay, detect times, skews and up to SPARE_LANES faults, then
       six random events: retrain, enable toggle, lane failure or heal,
       ``i_tx_valid`` drop, link reset


Interrupt timing
----------------

The specification places the rise of ``o_irq`` one link cycle after a status
bit is set with its enable, and its change one cycle after the write cycle W
of IRQ_ENABLE. Neither the setting of a status bit nor W is visible at the
ports, so ``lane_regs`` checks the windows that the ports allow.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - ``o_irq`` must change exactly once, in the cycles
   * - End of data mode by ``i_link_en`` low in cycle c (side A), or by a
       selected lane's ``i_lane_rx_ok`` low in cycle c (side B)
     - c + 1 to c + REACTION_CYCLES + 1
   * - IRQ_ENABLE write, or W1C write of IRQ_STATUS
     - From the link cycle after the APB setup to the link cycle after
       PREADY
   * - No change of IRQ_STATUS or IRQ_ENABLE
     - ``o_irq`` equals the OR of IRQ_STATUS AND IRQ_ENABLE as read

Cover points
------------

There is no coverage build of the lane block. Each case prints a line
``COVER <name>`` the first time it reaches a point, and
``dv/lane/tests/cover_check.sh`` requires every point below in a passing case
of the list.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Reached when
     - Cases expected to reach it
   * - ``fault_dead``, ``fault_stuck0``, ``fault_stuck1``, ``fault_biterr``
     - A lane with that fault over the whole attempt is bad with a reason
       the model allows
     - ``lane_fault_<kind>_1``, ``lane_fault_<kind>_2``
   * - ``fault_swap``, ``fault_late``
     - A swapped lane reads NUMBER, a lane 256 UI late reads FRAME
     - ``lane_fault_swap_1``, ``lane_frame_late``
   * - ``fail_few_lanes``, ``fail_timeout``, ``fail_far_restart``,
       ``fail_lane_down``, ``fail_retrain``, ``fail_link_en``
     - An attempt ends before data mode with that cause, as the testbench
       classifies it
     - ``lane_too_few``, ``lane_timeout``, ``lane_restart_a_train_d32``,
       ``lane_die_before_sod``, ``lane_restart_a_train_d32``,
       ``lane_restart_b_train_d32``
   * - ``end_link_en``, ``end_tx_valid``, ``end_lane_down``, ``end_retrain``
     - Data mode ends by ``i_link_en`` low, by ``i_tx_valid`` low, by a
       selected lane down or by a software retrain
     - ``lane_restart_a_data_d32``, ``lane_tx_valid_drop``,
       ``lane_fail_in_data``, ``lane_retrain_sw``
   * - ``reason_disabled``, ``reason_no_lock``, ``reason_skew``,
       ``reason_fell``, ``reason_number``, ``reason_frame``,
       ``reason_errors``
     - A lane reads that REASON and the model allows it
     - ``lane_disable_mask``, ``lane_fault_dead_1``, ``lane_skew_out``,
       ``lane_fell``, ``lane_fault_swap_1``, ``lane_frame_late``,
       ``lane_fault_biterr_1``
   * - ``spare_both_directions``
     - Both sides are in data mode with SPARE_LANES bad lanes each
     - ``lane_spare2``, ``lane_spare4``
   * - ``sod_votes_9``
     - A receiver enters data mode on a SOD that was intact on exactly 9 of
       the 16 selected lanes
     - ``lane_sod_corrupt_7``
   * - ``deskew_order_low_early``, ``deskew_order_high_early``
     - Two lane groups four words apart pass with lanes 0 to 8, or lanes 9
       to 17, as the earlier group
     - ``lane_skew_127``


Two adapters over lane repair
-----------------------------

A second testbench in ``dv/lane/d2d/`` places each ``mh_d2d`` on its own
``mh_lane_repair`` (SPARE_LANES = 2) and joins the two controllers through two
lane PHY models, one per direction. A small wrapper, ``mh_d2d_lane``, wires
the adapter's PHY ports to the controller's link-layer ports, and the
testbench drives everything else. It reuses the adapter's two-die testbench
for the fabric clocks, the traffic generators, the adapter's APB master, the
wire checks and the transaction-level model, and the lane PHY model above for
the lanes.

Both dies run their fabric clock at 7/8 of the link clock, with the sync
phases three link cycles apart. Every lane gets a random skew of 0 to 127 UI
and a random detect time of 1 to 24 link cycles. The PHY delay D is 8 link
cycles unless you give another. One lane per direction is dead from the
start, so each receiver runs with one spare in use, and the lane PHY sends
random data on a lane whose transmitter is off.

You run a case with ``dv/lane/d2d/run.sh <case> [seed] [+delay=D]
[+max_skew=UI]``. The script builds the testbench once under
``build/lane_d2d`` with assertions on and runs it from a random initial
state. The cases are listed in ``dv/lane/tests/list_d2d``, and known failing
cases go in ``dv/lane/tests/known_issues_d2d``, which is empty. A build after
an RTL change takes about seven minutes with two build jobs, and a case then
runs in a few seconds.

The adapter testbench's own PHY path is kept as a reference. It carries every
word that an adapter sends to the far adapter's unused PHY inputs, delayed by
the latency through both controllers, 2 + D + a + 4 link cycles, where a is
the arrival in whole words of the latest good lane. With skews up to 127 UI
a is 4 for both seeds, which gives 18 link cycles at D = 8. In every link
cycle the testbench compares the word that each adapter receives from its
controller with the reference word. Because the reference path has one delay
for both directions, the skews are drawn again until both directions, before
and after a repair, have the same latest arrival.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Fails when
   * - Messages
     - The adapter's model sees a message lost, duplicated, reordered or
       changed, or messages remain undelivered after the drain
   * - Wire
     - The adapter testbench's wire checks fail (CRC, format, replay copies,
       acks, credits, a fresh INIT without a link reset)
   * - Reference word
     - An adapter receives a word that differs from the reference word,
       receives a word where the reference has none, or misses a reference
       word, outside the window from a lane fault to the link's return
   * - Idle outputs
     - ``o_rx_data`` is not zero while ``o_rx_valid`` is low, or a lane's
       ``o_lane_tx_data`` is not zero while its enable is low
   * - Link-up time
     - A controller's ``o_link_up`` has not risen T_UP link cycles after both
       adapters' ``o_phy_link_en`` rose (1,920 at D = 8)
   * - Reaction
     - ``o_link_up``, ``o_rx_valid`` or an ``o_lane_tx_en`` is still high
       REACTION_CYCLES after a selected lane's ``i_lane_rx_ok`` fell in data
       mode, or the transmitters come back on sooner than TX_OFF_CYCLES
   * - Registers
     - RX_MASK, the far side's TX_MASK, the REASON of each dead lane
       (NO_LOCK), CNT_ATTEMPTS, CNT_FAILED, CNT_LANES_BAD or the three
       CNT_END counters differ from the expected values
   * - Adapter counters
     - CNT_RETRAIN differs from the number of link drops (0 or 1), or
       CNT_LOST_FLITS, CNT_LOST_MSG_MSG, CNT_LOST_MSG_STR, CNT_PROTO_ERR or
       CNT_SYNC_ERR is not zero
   * - Assertions
     - Any assertion of either design fires
   * - Watchdogs
     - No message is accepted or delivered for 8,000 link cycles while
       messages are outstanding, or the case runs past its cycle limit

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Stimulus and expected result
   * - ``lane_d2d_7_8``
     - Seed 71. Training, then four-beat messages offered at full rate on
       both channels of both adapters for 20,000 link cycles, then a drain.
       Both controllers come up once with 17 good lanes, and every message
       arrives.
   * - ``lane_d2d_lane_fail``
     - Seed 72. The same traffic for 24,000 link cycles. After 8,000 cycles
       a selected lane from A to B dies. B's controller leaves data mode with
       LANE_DOWN, A's follows when B's transmitters go off, and both adapters
       retrain. The next attempt leaves the dead lane out, so B runs on both
       spares. The adapter specification (Bring-up and Retrain) keeps every
       flit waiting for replay across a retrain that is not fresh, so the
       model allows no loss. The case also requires that the fault cost
       words at B and that A replayed flits.

Goodput is the payload beats of delivered messages per link cycle in each
direction over the whole traffic window. It is given as a share of the seven
beats of a full flit and, for the lane fault, as a share of the goodput of
the same run before the fault.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Case (D = 8)
     - Result
     - Goodput each way
   * - ``lane_d2d_7_8``
     - PASS
     - 5.58 beats per link cycle, 0.80 of 7
   * - ``lane_d2d_lane_fail``
     - PASS
     - 5.12 beats per link cycle, 0.73 of 7 and 0.92 of the 5.56 before
       the fault

These figures were measured on RTL revision 0fddb37 with
``dv/lane/d2d/run.sh <case>``, the command of each list line, because there
is no make target for this list. Both cases also passed at seeds 1 to 10 and
at D = 0, 4, 12, 16, 22 and 32. In the lane fault case each controller went
down within two cycles of its first selected lane falling, its transmitters
stayed off for 131 cycles, and the second attempt came up about 1,730 link
cycles after both link enables rose (bound 1,920).

Through the two controllers the adapter sees a PHY delay of L = D + 6 to
D + 10 link cycles, 18 at D = 8 with skews up to 127 UI. The goodput is then
limited by the adapter's credits, not by the lanes, and the adapter's full
rate at 7/8 holds only up to a PHY delay of 12 (adapter specification, Sizes
and limits). The table gives ``lane_d2d_7_8`` at seed 71 and several delays,
measured with the same command, the same in both directions to within 0.002.
Every point lies within 1% of 32 credits of four-beat messages per channel
over a credit round trip of 2L + 10 link cycles, capped at 7 beats.

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - D
     - L
     - Goodput (beats per link cycle)
     - Share of 7
   * - 0
     - 10
     - 6.99
     - 0.999
   * - 4
     - 14
     - 6.69
     - 0.956
   * - 8
     - 18
     - 5.58
     - 0.797
   * - 12
     - 22
     - 4.78
     - 0.683
   * - 16
     - 26
     - 4.17
     - 0.595
   * - 22
     - 32
     - 3.47
     - 0.496
   * - 32
     - 42
     - 2.70
     - 0.386

Note that above D = 22 the adapter sees more than the 32 link cycles of PHY
delay for which its correctness is specified, so the passing runs at D = 32
lie outside the adapter's specified range.


Limits of the model and the testbenches
---------------------------------------

- The model does not follow the exchange votes frame by frame. It checks the
  records through what each transmitter sends and the link-up through the
  flags, not the vote count of each frame.
- A restart cause is found from the stimulus of the last six cycles before
  the transmitters go off. When a lane falls in the few cycles between the
  receiver's RX_DONE and the first frame that carries it, the model accepts
  FAR_RESTART or LANE_DOWN as LAST_FAIL. The ``fail_*`` and ``end_*`` cover
  points follow this classification, and only CNT_FAILED, the CNT_END
  counters and the last LAST_FAIL and LAST_END confirm it in the registers.
- An evaluation that ends in FEW_LANES is not visible in the frames, so
  CNT_LANES_BAD for it comes from the model, with a range where lanes are
  open.
- The retrain reaction is checked against the APB response, which comes some
  cycles after the register file performs the write, so that check is looser
  than REACTION_CYCLES.
- The timeout check takes the attempt start as TX_LATENCY cycles before the
  enables rise. Since REACTION_CYCLES is only an upper bound, a restart that
  comes one or two cycles late but reacts faster than the bound still passes.
- The ``o_irq`` timing is checked in windows, as set out in Interrupt timing.
- The ``lane_cfg_*`` cases know the cycle W of a write only within its APB
  access, about 24 link cycles. They check RX_DONE on the wire, not the
  evaluation cycle, and keep their writes at least 32 cycles clear of the
  45-cycle evaluation window that the specification leaves open.
- The model leaves the deskew window open on a tie between windows that the
  phase origin decides, except for two groups four phases apart.
- The order check is exercised with clean lanes only. Its frame-number vote
  over STATE words with bad CRCs is not tested.
- In ``lane_reset_apb_data`` an access cut short by the APB reset is only
  checked not to complete. ``lane_regs`` reads back the registers after its
  cut writes, and since the APB reset clears the register file, a wrong write
  performed before the reset reaches it leaves no trace there. Only a retrain
  or a write performed after that shows.
- The first TX_MAPPED check bounds the vote start by the end of the lock
  wait, not by the first common marker, which the ports do not show. It
  catches a read from one frame only where frames are spoiled around the
  first votes, as in ``lane_sod_corrupt_7``.
- Garbage words delivered after the far transmitter stopped are counted, not
  compared, since the specification leaves them unspecified.
- In the two-adapter testbench the reference comparison stops while the
  reference link is down, which the adapter testbench takes down as soon as
  either adapter lowers ``o_phy_link_en``. The count of words lost at the
  fault is therefore a lower bound, and the adapters' replay and the model
  cover the loss.
- The two-adapter skew draw is not uniform over every skew set, because
  draws whose directions differ in their latest arrival are drawn again.
- The two-adapter cases inject one dead lane in one direction only. Stuck and
  noisy lanes, faults during training and software retrains are left to the
  lane testbench. Their reaction check covers the first fall of a selected
  lane in each data mode, and the upper bound on the off time is not checked
  because the adapters lower their link enable at every retrain.
