# Moosehead-D2D

Moosehead-D2D is a die-to-die adapter in SystemVerilog, with a lane repair and
deskew controller for the same PHY interface as a second block of the same
repository. Each block has its own file list, specification and tests, and
each can be used alone. One `mh_d2d` sits on
each die. It carries a coherent-fabric message channel and an AXI4-Stream
channel as 512-bit CRC-protected flits over a 16-lane link, with go-back-N
replay and per-channel credits. Each die runs its fabric clock at its own ratio
p/q of the 320 MHz link clock (1/4 to 1, q up to 32), and data crosses between
the clocks through scheduled lockstep crossings with no asynchronous FIFO.

The adapter's RTL has every feature in the table below, and the known-issues
list holds no data corruption and no hang. Release 1.0 passed `make pnr` in
every unit run. The present RTL has receive buffers of 256 beats per channel,
which carry full rate to a PHY delay of 28, and builds no flit body into a full
replay window. The laid-out units whose logic changed, mh_retry, mh_pack_arb,
mh_regs and the receive buffer at 64 beats, have passed `make pnr` again under
the present clock constraints, and `.ci/run` passes on a clean clone. Some
units laid out before the clock uncertainty was added were not repeated (see
Known issues). The lane repair controller, `mh_lane_repair`, is described in its
own section below. It is built and tested, but not yet laid out.

```
 fabric clock (p/q)                  link clock (320 MHz)                          PHY
 msg port  --> mh_chan --> tx mh_xing --\
 axis port --> mh_chan --> tx mh_xing ---> mh_pack --> mh_retry (CRC, replay) --> o_phy_tx_*
 msg port  <-- mh_chan <-- rx mh_xing <-\
 axis port <-- mh_chan <-- rx mh_xing <--- mh_unpack <-- mh_retry (check) <-- mh_lctl <-- i_phy_rx_*
               mh_rseq: Bresenham transfer enables for all four crossings
               mh_rstc: link reset applied once the fabric ports are closed
               mh_regs: APB4 front end (APB clock), register file, counters, interrupt
               mh_probe: latency probe
```

## Adapter features

| Feature | State |
|---|---|
| 512-bit flits of a 32-bit header, seven 64-bit payload beats and zlib's CRC-32 | built and tested |
| Message port of one to four 64-bit beats | built and tested |
| AXI4-Stream port with TKEEP in 8-byte granules, TLAST and null transfers | built and tested |
| Beat-granular weighted round robin, low-latency message class | built and tested |
| Go-back-N replay from a 64-flit buffer, one NAK per error episode, replay timeout and replay limit, piggybacked acknowledgement | built and tested |
| Message credits per channel, returned in flit headers | built and tested |
| Bring-up with a fresh and cleaned INIT exchange and a quiet window against stale words, retrain on link drop, protocol error, replay limit, INIT timeout or software request | built and tested |
| Run-time ratio change per die with drain, load at a hyperperiod boundary and restart | built and tested |
| Sync error detection with stop and relock | built and tested |
| Reset of each clock domain alone, with link-domain outputs quiet from the first reset edge | built and tested |
| APB4 registers, status, error and event counters, interrupt | built and tested |
| Latency probe | built and tested |
| C register header `sw/mh_d2d_regs.h` | written, used by the testbench |

The interface is specified in `doc/interface.rst`. The design review of the
plan is kept in `doc/design_review.rst`, and the test plan in
`doc/test_plan.rst`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | the RTL of both blocks, one module per file, with the file lists `mh_d2d.f` and `mh_lane_repair.f` |
| `dv/tb/`, `dv/model/` | the adapter's two-die C++ Verilator testbench and transaction-level model |
| `dv/tests/` | the adapter's test list, known issues, top-level test cases and the random soak driver |
| `dv/lane/` | the lane repair controller's lane PHY model, transaction-level model, two-controller testbench, two-adapter testbench, test lists, known issues and cases |
| `dv/unit/` | unit testbenches of the sequencer with the crossing, the retry unit, the packer, the register crossing, and the lane aligner with the lane transmitter |
| `dv/protocol/` | rumur models of the link protocol and of the lane training exchange |
| `dv/coverage/`, `dv/mutants/` | coverage flow and cover points, mutant table and runner |
| `dv/gate/` | netlist checks and the simulation model of the replay-buffer macro |
| `formal/` | SymbiYosys proofs and their known issues |
| `syn/` | elaboration checks, synthesis and layout configuration, constraints, timing and report checks |
| `sw/` | the C register headers of both blocks |
| `doc/` | specifications, design review and test plans of both blocks |

## Build and test

You need Verilator 5.052 or later, slang, Yosys with the slang front end,
SymbiYosys with yices, a C++ compiler, Python 3 and zlib. `make lint` and the
layout, synthesis and netlist targets also need `FLOW_HOME` set to the
OpenROAD flow with its ASAP7 platform, `make model` needs rumur, and `make
gate` needs Icarus Verilog. Where ccache is installed, the testbench builds
use it. The CI entry point `.ci/run` installs the Debian packages it uses and
runs `make lint`, `elab`, `test`, `formal`, `coverage` and `mutants` as one
step each, ending with a line `N passed, N failed`. You can run the same
targets by hand:

```
make lint elab test formal coverage mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and the synthesis build of each block |
| `make elab` | Yosys elaboration of each block, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | every test of `dv/tests/list`, `dv/lane/tests/list` and `dv/lane/tests/list_d2d` on coverage builds, each list with its own known issues, ending with a line `N passed, N failed` |
| `make formal` | SymbiYosys bounded proofs of the sequencer, the reset controller and the crossings |
| `make coverage` | line, branch and cover-point coverage of each block over its test lists, from the data of the last `make test` when nothing has changed since |
| `make mutants` | the 60 drawn RTL faults, 30 per block, each on a copy against its named test |
| `make latency` | the worst uncontended latency for every tested ratio pair |
| `make model` | the rumur protocol, lane training and register-crossing models (outside CI) |
| `make synth` | synthesis of the whole block for ASAP7 with the OpenROAD flow, and static timing at both corners, the adapter by default and the lane repair controller with `BLOCK=lane` (outside CI) |
| `make synth-units` | synthesis of each unit alone with the same flow, for cells and flip-flops per unit (outside CI) |
| `make pnr` | layout of the block unit by unit with the OpenROAD flow, each run checked from its reports (outside CI) |
| `make gate` | the block's testbench on the synthesized netlist in Verilator, and reset from X on it in Icarus (outside CI) |

Every target runs as many jobs as `nproc` reports, and `JOBS` sets another
count (`make test JOBS=4`).

`make test` first builds each testbench once with the coverage options under
`build/cov`, and then runs the tests in parallel, the longest of the previous
run first (on a fresh tree, in list order, which starts with the unit tests).
Each test writes its log to `build/logs/` and its coverage data to
`build/cov/data/`. `make coverage` merges and reports that data when the test
list, the known issues and every file under `rtl/`, `dv/` and `sw/` are the
same as in that run, and runs the test list itself otherwise. The coverage
options do not change what a test does. On the RTL and testbench of revision
390bb21, the log of every test of `make test` matched the log of the same test
on plain builds line for line, apart from build folders, run times and the
order of the register unit test's progress lines.

A unit test script builds into `BUILD_DIR` under a lock, so that parallel
cases share one build, and stops after the build when `BUILD_ONLY` is set,
which `make test` uses to build every testbench before its cases. `make
formal` runs each proof task as a SymbiYosys run of its own. `make mutants`
runs every row on its own copy of the tree, and ccache recompiles only the
generated files that the row's one-line change touches.

A test named in `dv/tests/known_issues`, or a proof task named in
`formal/known_issues`, still runs, but its failure does not fail the run
unless it timed out or is listed twice. A list line without a command, and an
empty list, fail the run. The random soak runs as `dv/tests/soak.py RUNS
FIRST_SEED JOBS` on the testbench that `dv/tb/run_top.sh` builds, which is
that of `make test` without the coverage options.

### CI run time

`.ci/run` was measured twice on fresh clones with an empty `HOME`: of
revision e8f0a56 on eight idle cores (load average 0.2 at its start), and of
revision 08e4f86, which changes only this section, pinned with `taskset` to
two cores of the same machine, so that the run's own `nproc` gave 2. Each
step prints its wall-clock and processor time (user and system), given here
in seconds.

| Step | What it runs | Eight cores, wall / processor | Two cores, wall / processor |
|---|---|---|---|
| `make lint` | Verilator and slang on both builds of both blocks | 8 / 8 | 9 / 8 |
| `make elab` | Yosys elaboration of both blocks | 7 / 7 | 8 / 8 |
| `make test` | coverage builds of every testbench, then the 235 tests of the three lists | 280 / 1,598 | 583 / 1,157 |
| `make formal` | the 39 proof tasks of the adapter, one solver process each | 428 / 1,847 | 522 / 1,043 |
| `make coverage` | merge and report of the data of `make test`, both blocks | 6 / 5 | 4 / 3 |
| `make mutants` | the unmutated tests that the rows name, then the 60 rows | 436 / 2,891 | 1,014 / 1,531 |

Both runs passed with `239 passed, 0 failed`, in 1,171 s (19.5 minutes) on
eight cores and 2,147 s (35.8 minutes) on two, within the targets of 35 and
100 minutes. The two-core run had the memory and caches of the eight-core
machine to itself, which a two-core machine may not have. The largest costs
are the three builds of the lane repair testbench, one per SPARE_LANES value,
in `make test`, the longest crossing proofs in `make formal`, and the rebuild
of a testbench for each mutant row.

## Adapter measured results

| Target | Requirement or specification | Measured | Make target, case |
|---|---|---|---|
| Uncontended latency, PHY delay excluded, 36 ratio pairs of 1/1, 7/8, 1/4, 31/32, 8/31 and 1/2 | at most 8T plus 2 fabric cycles, both readings | every pair below 8T + T_fabB, the worst 11.056 T at 31/32 to 8/31 (bound 11.875 T) | `make latency` |
| Repeated uncontended messages at one ratio pair and sync phase | identical latency | identical | `make test`, `top_latency_*` |
| Payload beats carrying data, 7/8, both channels saturated, PHY delay 8 | at least 97% over 20,000 flits | 100.00% over 22,000 flits per direction | `make test`, `top_throughput_7_8_d8` |
| The same at PHY delay 12 | at least 97% | 100.00% over 22,000 flits per direction | `make test`, `top_throughput_7_8_d12` |
| The same at PHY delay 18, which the adapter sees over the lane repair controller at a PHY delay of 8 | at least 97% | 100.00% over 22,000 flits per direction | `make test`, `top_throughput_7_8_d18` |
| The same at PHY delay 24 | at least 97% | 100.00% over 22,000 flits per direction | `make test`, `top_throughput_7_8_d24` |
| The same at PHY delay 29, the largest at which 97% holds | at least 97% | 98.44% over 22,000 flits per direction | `make test`, `top_throughput_7_8_d29` |
| Goodput with 1 flit in 1,000 corrupted in both directions, 7/8, PHY delay 8 | at least 90% of error-free, nothing lost | 97.5% of the error-free 7.0 beats per link cycle, nothing lost, duplicated or reordered | `make test`, `top_recovery_7_8` |
| Longest channel stall, 20 ratio changes under full traffic | at most 96 link cycles | 40.8 link cycles | `make test`, `top_ratio_change_20` |
| Probe sum against the true latency L, every ratio | the specification's bound, L - 60/992 to L link cycles | within 0.060 link cycles | `make test`, `unit_regs` |
| Probe sum at 1/1, 7/8 and 8/31, top level | the specification's bound, L - 60/992 to L link cycles | within 0.040 link cycles | `make test`, `top_probe_1to1`, `top_probe_7_8`, `top_probe_8_31` |
| Four-beat low-latency messages beside saturated stream traffic with weights 1 and 15, at 1/1, 7/8, 8/31 and 31/32 to 8/31 | the specification's rule, the uncontended latency at the same ratio pair and phase | equal for all 2,304 messages with no earlier message ahead at the port | `make test`, `top_lowlat_exact_*` |

The throughput figure is the share of payload slots that carry message data,
measured on the wire after zlib's CRC check of every word.

## Adapter verification

The transaction-level model in `dv/model/` was written from the specification
without the RTL. It predicts every delivered message per channel, the losses
that each reset may cause and the latency bounds, and it checks every word on
the wire with zlib's crc32. Every test starts from random
initial state with assertions on, including the block invariants at the end
of `mh_d2d`. The test plan names the test and cover point of each feature.

| Check | Make target | Result |
|---|---|---|
| Unit and top-level tests | `make test` | 10 unit tests and 169 top-level cases, of which `top_lowlat_d32` is a listed known issue (178 passed, 0 failed at revision f1321ac, in the run of every list) |
| Sequencer proofs with the reset controller | `make formal` | 13 tasks at 10 ratios, bounded at 80 link cycles (200 at 8/31 and 31/32), in 56 s |
| Crossing proofs with the sequencer and the ratio-change drain | `make formal` | 26 tasks at 7 ratios and through changes between 2/3 and 3/4 and between 1/2 and 1/1, in 537 s at four jobs |
| Line, branch and cover-point coverage | `make coverage` | 99.8% of lines (1,417 of 1,420), 99.7% of branches (1,478 of 1,482), all 62 cover points of the test plan |
| Mutants, rounds 1 to 3 of the table | `make mutants` | 27 of 30 killed, m16 proved equivalent by `dv/mutants/proofs/prove_m16.sh`, m12 and m28 waived with the reasons in `dv/mutants/table.tsv` |
| Link protocol and register crossing models | `make model` | every checker decides within five minutes (the longest, the pipeline model with the full-window build stall, in 148 s on a loaded machine), the runs that must fail find their failures, and `pipe_full_window_timer` fails as a listed run (see Known issues, replayed duplicates) |
| Random soak | none, run by `dv/tests/soak.py` | four soaks and short runs on fixed seeds, 112,688 cases in all on earlier RTL, every failure traced, with the counts and causes in the test plan. On the present RTL, 400 cases of every kind from seed 70001 and 400 of the aimed kinds from seed 71001 all passed |

Mutants m19 and m20 are not in the table. The line of m19 went when the
transmit queue's storage moved into `mh_rf`, and m32 was drawn in its place.
m20 does not build, because with its line stuck `window_nxt` is unused and
the unit bench's lint stops the build, and m31 was drawn in round 2. The bounded proofs, the rumur models and the
soak leave out what the test plan and the specification's Model-checked rules
list.

## Adapter synthesis

`make synth` maps the whole block to ASAP7, with the replay buffer on two
fakeram7_64x256 macros, and times the netlist at both corners before
placement, so without wire delay and with ideal clocks. The figures below come
from the RTL of revision e64ad0b, which is the present RTL.

| Figure (`make synth`) | Value |
|---|---|
| Cells / flip-flops / macros | 299,281 / 49,455 / 2 fakeram7_64x256 |
| Worst setup slack, WC / BC | +397.3 ps / +508.3 ps |
| Worst hold slack, WC / BC | +47.9 ps / -1.9 ps (total -722.0 ps) |
| Worst register-to-register setup slack at WC, link / fabric / link to fabric / fabric to link | +1,577.4 / +2,331.9 / +2,253.7 / +2,183.9 ps |
| Worst hold slack between the link and fabric clocks, WC / BC, link to fabric and fabric to link | +62.3 / +10.1 ps and +69.9 / +13.0 ps |
| Worst setup slack at WC, APB to link / link to APB (bounded to one link period) | +2,956.0 / +2,946.3 ps |

The constraints charge 55 ps of setup and 40 ps of hold uncertainty to every
path between the link and fabric clocks, 15 ps of setup uncertainty within
each of them, and time the APB clock at 200 MHz. `syn/sta.tcl` reads the
uncertainty, capture edge and crossing bound back from the worst path of each
clock pair and fails the run where one differs from the constraints. No
endpoint between the link and fabric clocks has negative hold slack at either
corner. The two tightest, +10.1 ps and +13.0 ps at BC, are synchronizer inputs
in mh_rseq with over 1,600 ps of setup slack, which layout hold repair
covers.

The worst setup path runs from `i_lnk_sync` to `o_ratio_load`, a
port-to-port path that holds the ratio strobe back in a link cycle whose sync
pulse is wrong, with 20% of the period left to it by the port delays. The next
ones run from `i_fab_rst_n` to the fabric ports' valid and ready outputs,
through the gates that close the ports in reset. The hold misses at BC all
end on 463 replay-RAM data pins (`wd_in`, hold 50 ps), before clock-tree
synthesis and hold repair, and no other endpoint misses hold (an OpenSTA query
of the same netlist). The APB clock is unrelated to the PLL, so its crossings are cut
for hold and held for setup to the shorter of one link period and two APB
periods, which is shorter than the synchronizer delay that the toggle
handshake leaves before the far side samples the request or response fields.

`make synth-units` synthesizes each unit alone with the same script,
configuration and constraints, and a unit with parameters takes the values
that the block gives it. The rows of mh_unpack, mh_unpack_rxbuf, mh_pack,
mh_pack_arb, mh_retry and mh_regs come from the present RTL (revision
6517588), mh_rseq and mh_probe from revision c4ba3fa, and the others from
revision 8507030. The RTL of those units differs from the present one only in
comments, assertions and named widths, and their rows were taken without the
clock uncertainty, which changes timing but not the cell count.

| Unit (`make synth-units`) | In the block | Cells | Flip-flops |
|---|---|---|---|
| mh_unpack | 1 | 195,731 | 33,635 |
| mh_unpack_rxbuf | 2 in mh_unpack | 96,885 | 16,681 |
| mh_pack | 1 | 41,267 | 5,125 |
| mh_pack_txq | 2 in mh_pack | 17,530 | 2,280 |
| mh_pack_arb | 1 in mh_pack | 1,624 | 97 |
| mh_xing (271-bit slots) | 4 | 5,375 | 1,100 |
| mh_chan, message / stream | 1 each | 10,142 / 10,522 | 2,090 / 2,104 |
| mh_retry | 1 | 10,228 | 585 |
| mh_crc32 | 2 in mh_retry | 3,494 | 0 |
| mh_regs | 1 | 6,452 | 752 |
| mh_probe | 1 | 1,492 | 161 |
| mh_rseq | 1 | 1,041 | 122 |
| mh_lctl | 1 | 751 | 556 |
| mh_rstc | 1 | 276 | 18 |

The buffers cost 91% of the cells and 94% of the flip-flops. The two receive
buffers of 256 beats take 193,770 cells and 33,362 flip-flops, about six
cells per stored bit, because every bank is eight-way written and read through
a 32-row multiplexer. The two transmit queues take 35,060 cells, the four
crossings 21,500, and the two channels with their fabric-side receive buffers
20,664. The receive buffers and transmit queues keep their storage in the flop
register file `mh_rf`, and the replay buffer sits in the macros.

## Adapter physical layout

`make pnr` lays the block out unit by unit with the stock OpenROAD flow and
the same `syn/config.mk` and `syn/constraints.sdc` as `make synth`, because
the block is past the flow's limit of 40,000 cells for one run.
`syn/pnr_check.tcl` fails a run on an unrouted net, a router DRC violation,
negative setup or hold slack at WC or BC, a clock or port delay missing from
the constraints, or a missing report. Both PLL clocks are constrained at
3,125 ps, and every port has its own minimum and maximum delay, with 30% of
the period given to the unit on the far side. mh_pack and mh_unpack are past
the limit, so their sub-units are run instead, the receive buffer at 64
beats, a quarter of its depth in the block. A run takes 5 to 90 minutes on
four to six cores.

| Run (`make pnr`) | RTL | Constraints | Cells | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | Unrouted | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| mh_retry | f1321ac | present | 10,228 | +279.8 | +116.4 | +790.7 | +43.0 | 0 | 0 | pass, present RTL |
| mh_pack_arb | f1321ac | present | 1,624 | +77.2 | +49.7 | +703.8 | +23.5 | 0 | 0 | pass, present RTL |
| mh_regs | f1321ac | present | 6,452 | +1,072.2 | +43.3 | +1,652.6 | +18.9 | 0 | 0 | pass, present RTL |
| mh_unpack_rxbuf, 64 beats | f1321ac | present | 29,006 | +879.4 | +65.3 | +1,158.2 | +28.6 | 0 | 0 | pass, present RTL |
| mh_rseq | 79ae22a | present | 1,041 | +539.2 | +33.1 | +930.6 | +16.7 | 0 | 0 | pass, present RTL |
| mh_chan, message | 79ae22a | present | 10,142 | +815.8 | +39.9 | +1,056.2 | +19.7 | 0 | 0 | pass, present RTL |
| mh_xing, 271-bit slots | 79ae22a | 40 ps of setup between the clocks | 5,375 | +653.9 | +46.4 | +951.8 | +19.8 | 0 | 0 | pass, present RTL |
| mh_chan, stream | 390bb21 | before the uncertainty | 10,522 | +605.2 | +42.9 | +947.9 | +20.2 | 0 | 0 | pass, present RTL |
| mh_pack_txq | eee7fa3 | before the uncertainty | 17,530 | +224.4 | +59.6 | +772.1 | +24.2 | 0 | 0 | pass, same logic as now |
| mh_rstc | c4ba3fa | before the uncertainty | 276 | +1,077.3 | +54.0 | +1,175.2 | +27.6 | 0 | 0 | pass, present RTL |
| mh_lctl | 961c4ed | before the uncertainty | 751 | +1,764.9 | +6.8 | +1,993.8 | +10.0 | 0 | 0 | pass, same logic as now |
| mh_probe | c4ba3fa | before the uncertainty | 1,492 | +1,293.8 | +46.5 | +1,782.1 | +23.8 | 0 | 0 | pass, present RTL |

Present constraints are those of `syn/constraints.sdc` now: 55 ps of setup
and 40 ps of hold uncertainty between the link and fabric clocks, 15 ps of
setup uncertainty within each, and the APB clock at 200 MHz. The mh_xing run
had 40 ps of setup uncertainty between the clocks, so its WC setup slack under
the present constraints is at least +638.9 ps, and that run was not repeated.
The runs marked before the uncertainty had none and an APB clock of 100 MHz.
Each of them is a single-clock unit without APB ports, so the present
constraints add only the 15 ps of setup jitter, which its WC setup slack
covers. They were not repeated. A run marked present RTL was made on logic
equal to the present RTL, and a run marked same logic comes from an earlier
revision whose RTL of that unit differs from the present one only in
comments, assertions, formatting and named widths of the same value.

mh_retry passed on its fourth attempt under the earlier RTL, and on its first
under the present one. The first stopped on routing congestion beside a
macro, fixed with a wider macro halo. The second and third missed hold at BC
by 6.8 ps and 1.0 ps on a path from an input straight to a replay-RAM `wd_in`
pin, because the flow repairs hold after global routing but not after
detailed routing. `syn/config.mk` now repairs hold to a margin of 60 ps for
mh_retry and 20 ps for the other units. The first run of mh_chan for the
message channel, at 60 ps, stopped in clock-tree synthesis when hold repair
reached the flow's buffer limit (RSZ-0060), and its second run, at 20 ps,
passed. The margin counts on top of the clock uncertainty.

The mh_xing run has both clocks at the same period with aligned edges, the
1/1 case and the tightest, and times the fabric-to-link path from a slot
register to the read data. The receive crossing mirrors it. The runs leave out
whole paths between units, which are timed only before placement by `make
synth`, skew between the units' clock trees, mh_pack's flit assembly and
mh_unpack's logic outside its buffers, the receive buffer's rows past 64 beats,
and the block's own port-to-port paths.

## Adapter netlist checks

`make gate` runs the two-die testbench on the synthesized netlist in Verilator
with the platform's cell models, and the reset of the netlist from X in Icarus
at 1/1 and 1/4 (the test plan, section Netlist checks, gives the rules). The
netlist checked is that of the present RTL, which `make synth` wrote at
revision 44bcb36 with the figures of the Adapter synthesis section, and every
check of revision 6db47ae passes on it.

| Check (`make gate`) | Result |
|---|---|
| Two-die testbench, `gate_1to1` | pass: 3,011 messages at 1/1 over 2,234 link cycles, each delivered message checked against the model and each word on the wire against zlib's crc32 |
| Reset from X at 1/1 and at 1/4 | pass: every control output known from the first edge of its domain that samples its reset low, each one with a specified reset value at that value while its reset is low, and the ID read after release returns 0x4D480100 without PSLVERR in 19 APB cycles, within the bound of 28 link cycles plus 28 APB cycles |

The testbench build takes 45 minutes of Verilator at 7.1 GB of memory, and
the run 5.5 minutes. The one test that reads an RTL register by name
(`apb_reset`) fails at once on a netlist build, which has no such name.

## Lane repair and deskew controller

`mh_lane_repair` sits between a link layer and a PHY with 16 + SPARE_LANES
physical lanes per direction (SPARE_LANES 0 to 4, default 2), each carrying
32 bits per link cycle. On the link-layer side its ports mirror the adapter's
PHY interface, a 512-bit word and valid per link cycle in each direction and
the link-enable and link-up handshake, so `mh_d2d` connects to it directly. It
trains every lane with framed PRBS-31 patterns, aligns each lane to the bit,
deskews the lanes by whole words, tests them, exchanges the receive masks
with the far side and then maps the 16 logical lanes onto the lowest 16 good
lanes of each direction. A lane that fails is left out at the next training
attempt. The block runs on the link clock, except its APB4 front end. The
specification is `doc/lane_repair.rst`, the file list `rtl/mh_lane_repair.f`
and the register header `sw/mh_lane_regs.h`.

```
 link layer                          mh_lane_repair                                    PHY lanes
 i_tx_data/valid   --> mh_lane_tx (frames, SOD, map) ------------------------------> o_lane_tx_data/en [L]
 o_rx_data/valid   <-- mh_lane_rx (map) <-- mh_lane_vote, mh_lane_eval, mh_lane_deskew
                                       <-- mh_lane_align x L (slip, lock, delay line) <-- i_lane_rx_data/ok [L]
 i_link_en, o_link_up <-> mh_lane_train (attempts, off time, exchange, restarts)
                          mh_lane_regs, mh_lane_regs_apb: APB4, status, counters, interrupt
```

| Feature | State |
|---|---|
| 16 logical lanes over 16 + SPARE_LANES physical lanes, SPARE_LANES 0 to 4 | built and tested at 0, 2 and 4 |
| Training frames with a marker, three CRC-8 info words and PRBS-31 per lane | built and tested |
| Bit lock over a 64-bit slip window, deskew over 5 marker phases with a 4-word delay line, frame-number check | built and tested |
| Lane test with PRBS, CRC and lane-number checks, evaluation with a reason per lane, lane disable mask | built and tested |
| Mask exchange by vote over two frames, TX_MAPPED, READY, start-of-data word on 9 of 16 lanes | built and tested |
| Restarts with a 128-cycle off time, training timeout, ends of data mode on link enable, lane down and software retrain | built and tested |
| APB4 registers, per-lane status, counters, interrupt | built and tested |

### Measured results

| Target | Requirement or specification | Measured | Make target, case |
|---|---|---|---|
| Words per link cycle in data mode, each direction | one 512-bit word, no bubble | every cycle of data mode carried a word, checked exactly once and in order | `make test`, every `lane_*` case |
| Added latency | at most 2 link cycles on transmit, 4 from the latest lane's word to `o_rx_data` | 2 and 4, the end-to-end latency equal to the model's t + 6 + D without skew (6, 14 and 38 link cycles at D = 0, 8 and 32) and to the skewed figure with skew, equal to the LATENCY register | `make test`, `lane_clean_d0`, `_d8`, `_d32`, `lane_skew_random` |
| Link up after both link enables, good lanes, default registers | at most 4,096 link cycles, and the specification's T_UP | 1,746, 1,778 and 1,898 link cycles at D = 0, 8 and 32 (T_UP 1,888, 1,920 and 2,016) | `make test`, `lane_clean_d0`, `_d8`, `_d32` |
| Bad lanes per direction | up to SPARE_LANES in any positions at full rate | 1 and 2 bad lanes of each fault kind in each direction, and SPARE_LANES bad lanes in both directions at SPARE_LANES 2 and 4 | `make test`, `lane_fault_*`, `lane_spare*` |
| Lane-to-lane skew | up to 127 UI at full rate | random skews up to 127 UI both ways, 96 to 127 UI with the earliest lane at every bit offset, and two groups four words apart in both orders | `make test`, `lane_skew_random`, `lane_skew_127` |
| Two adapters over two controllers at 7/8, both channels loaded, D = 8, one spare lane in use each way | nothing lost, duplicated or reordered | nothing lost, duplicated or reordered; goodput 6.99 payload beats per link cycle each way (0.998 of a full flit), with the adapter's credit loop seeing D + 10 link cycles | `make test`, `lane_d2d_7_8` |
| The same with a selected lane failing under traffic | the link comes back with the lane repaired, nothing lost | repaired at the next attempt, nothing lost, duplicated or reordered; goodput 6.42 beats per link cycle over the run, 0.92 of the same run before the fault | `make test`, `lane_d2d_lane_fail` |

### Verification

The transaction-level model in `dv/lane/model/` and the two-controller
testbench in `dv/lane/tb/` were written from the specification without the
RTL. The lane PHY model delays each lane by a whole number of UI, raises
`i_lane_rx_ok` a set detect time after the far transmitter's enable, and
injects dead, stuck, noisy, swapped, late, failing and healing lanes and
corrupted words. The model predicts the receive masks with each lane's
reason, the maps, the latency, the link-up bound, the status and the
counters. `dv/lane/d2d/` puts two adapters on two controllers and checks every
message with the adapter's own model. The test plan is
`doc/lane_test_plan.rst`.

| Check | Make target | Result |
|---|---|---|
| Top-level cases, the aligner unit bench and the two-adapter cases | `make test` | 53 two-controller cases, the aligner and transmitter bench (3 seeds at each of SPARE_LANES 0, 2 and 4) and 2 two-adapter cases, all 56 passing at revision f1321ac, with no known issue |
| Training exchange model, rumur | `make model` | 2 checkers pass (one fault with liveness on 4 lanes, two faults on 3 lanes) and the 4 seeded faults are found, in about 3 minutes for the lane model |
| Map and deskew proofs | `sby` by hand, not yet `make formal` | `formal/mh_lane_map.sby` proves the transmit and receive maps at 18 and 20 lanes for any mask, and `formal/mh_lane_deskew.sby` the deskew window, delays and order check at 4 lanes (with the real delay lines) and 6 lanes, all 12 tasks passing, the prove tasks by k-induction at depth 6 (maps) and 10 (deskew), in 94 s and 1,106 s on a loaded machine. They are not yet run by `make formal` (see Known issues), and the block's invariants run as concurrent assertions in every test |
| Line, branch and cover-point coverage | `make coverage` | 99.5% of lines (1,008 of 1,013) and 99.6% of branches (1,145 of 1,150) of `rtl/mh_lane_*.sv`, and all 27 cover points of the test plan, at revision 8263c9a. The 5 lines left are `default` arms of case statements |
| Mutants, round 4 of the table | `make mutants` | rows m33 to m62: 27 killed, m60 proved equivalent by `dv/mutants/proofs/prove_m60.sh`, m34 and m45 waived with the reasons in `dv/mutants/table.tsv`. 23 rows were killed in the first run, and m33, m40, m52 and m62 after checks from the specification were added to their named tests |

### Synthesis

`make synth BLOCK=lane` maps the block at SPARE_LANES 2 to ASAP7 and times
it before placement at 320 MHz, with 40% of the period outside the block as
the maximum and 5% as the minimum delay of every port, under the same clock
constraints as the adapter (15 ps of setup uncertainty on the link clock, the
APB clock at 200 MHz). On the RTL of revision d2f0dac, which is the present
lane RTL, it has 71,143 cells and 12,657 flip-flops, with worst setup slack of
+1,071.7 ps at WC and +1,486.0 ps at BC and worst hold slack of +73.8 ps at
WC and +36.7 ps at BC. The APB crossings have +2,956.1 ps (APB to link) and
+2,919.3 ps (link to APB) against one link period at WC. The deepest paths
start at input ports (`i_lane_rx_ok` to the far-restart register). At
SPARE_LANES 0 the block has 61,393 cells (revision fb7ed5f).
`make synth-units BLOCK=lane` gives the units alone (revision d482f62, whose
unit logic differs from the present RTL in `mh_lane_train`, `mh_lane_regs` and
the test-length register of `mh_lane_rx`).

| Unit (`make synth-units BLOCK=lane`) | In the block | Cells | Flip-flops |
|---|---|---|---|
| mh_lane_rx, with its aligners | 1 | 56,986 | 9,722 |
| mh_lane_align | 18 in mh_lane_rx | 1,868 | 342 |
| mh_lane_vote | 1 in mh_lane_rx | 11,780 | 1,842 |
| mh_lane_deskew | 1 in mh_lane_rx | 4,389 | 394 |
| mh_lane_eval | 1 in mh_lane_rx | 2,905 | 288 |
| mh_lane_tx | 1 | 9,621 | 2,423 |
| mh_lane_regs | 1 | 4,406 | 535 |
| mh_lane_train | 1 | 487 | 63 |

The block is past the 40,000-cell limit of one layout run even at
SPARE_LANES 0, so it will be laid out unit by unit like the adapter. No lane
layout has been run yet. `make gate BLOCK=lane` passed on the netlist of
revision d482f62, whose lane RTL differs from the present one in the lower
limit of TEST_FRAMES, one comparison of the training unit and the register
that holds TEST_FRAMES for an attempt. It was not run on the present netlist.
On that netlist, reset from X in Icarus leaves every output known with every
transmitter off, `o_link_up`, `o_rx_valid` and `o_irq` low and the first
transmitter on 131 cycles after reset, the ID reads 0x4D4C0100, and
`lane_clean_d8` passes on the netlist in Verilator (6,348 link cycles).

## Known issues

The adapter has these known issues.

| Item | Reason |
|---|---|
| Layouts not repeated under the present constraints | The units laid out before the clock uncertainty was added (mh_chan for the stream channel, mh_pack_txq, mh_rstc, mh_lctl, mh_probe) and mh_xing, laid out with 40 ps instead of 55 ps of setup uncertainty between the clocks, were not repeated (`make pnr`, Adapter physical layout). Their WC setup slack covers the difference. |
| Hold at BC before placement | `make synth` reports -1.9 ps of hold slack at BC on 463 replay-RAM data pins, before clock-tree synthesis and hold repair. |
| Low-latency class at PHY delay 30 to 32 | `top_lowlat_d32` fails (`make test`, listed known issue). With the far die's stream at full rate, every word of the near die returns credits, and from D = 30 the acknowledgement round trip exceeds the 63-flit replay window, which then stays full. A low-latency message waits for it to open and arrives one link cycle over its bound: 9 link cycles against the bound below 9 at 1/1 and D = 30 and 32, and 10 at D = 31, which is still within the requirement's 8 link cycles plus 2 fabric cycles. The case passes at PHY delays up to 29 (`top_lowlat_d29`). |
| Replayed duplicates read as a gap | The receiver tells a gap from a duplicate by the sequence distance from exp, so a replayed flit that it has already accepted and that lags exp by more than 32 reads as a gap, and it sends a NAK without a new loss. A replay of over 32 accepted flits happens when a NAK for a corrupted idle word reaches the sender after a long burst, at PHY delays of about 14 and more at full rate. The false episode costs a replay and leaves a loss inside it to the replay timeout, and no message is lost or repeated. Found by the pipeline model's run with four credits and the replay timer (`make model`, `pipe_full_window_timer`, a listed failing run) and carried to the RTL by reasoning, not simulated. |
| Recovery stalls | A flit whose NAK is corrupted too waits for the replay timeout, which stalled the ports of die B for up to 280 link cycles in `top_ratio_change_replay_s2050` (`make test`). No figure of the specification bounds such a stall. The ratio-change tests report it apart from the change's own stall. |
| Ratio-change stall attribution | The Ratio change section of the specification sets every replay recovery apart from a change's stall, NAK replays included, and counts a gap that waited on a recovery before the apply only from the apply, because the change neither causes nor shortens a recovery. An earlier version of the rule set apart only recoveries that the replay timeout ended and counted such a gap from its beginning. Under that rule 7 of 40 seeds (100 to 139) of `ratio_change_replay`, 3 of 20 of `ratio_change_replay_8_31` and 37 of 42,020 soak seeds exceeded 96 link cycles, the longest gap 374.7 link cycles, all with replays in flight. `top_ratio_change_replay_s111`, `_s112` and four cases cut down from the soak keep such seeds in `make test`. |
| Bring-up assumptions | The quiet window assumes in-order delivery, a PHY delay of at most 32 link cycles, and held words delivered within that delay after link-up (the specification, section Bring-up). Each bring-up takes 128 link cycles longer. |
| Sync pulse in a wrong cycle before lock | A sync pulse in a wrong link cycle while the sequencer waits for lock after a reset or a sync error makes it lock at the wrong phase until the next pulse reveals it as a sync error. Crossing transfers in that hyperperiod have no guaranteed margin (the specification, section Ratio change). Such a pulse is a PLL fault outside the conditions of operation, which the adapter reports but cannot mask. Found by reading the RTL, and not simulated. |
| Testbench limits | The fabric-reset loss window accepts a message that was still on the wire when the crossings stopped, and no run reaches its bound of 12 messages. A NUL is held to the seq of the next sequenced word or of a later NUL, with a skip allowed only over flits that an ack received 8 link cycles before the NUL covers (no run has needed it), and a NUL followed only by an INIT is not checked. The fabric-port probe flips each valid and ready input of both ports alone and checks the ready, valid and receive outputs, and a two-state probe sees a dependence only where it changes an output in the state at hand. CNT_TIMEOUT is exact only in runs without a retrain and in the replay-limit tests, the testbench takes every NAK's ack as valid, and a NAK that meets a bring-up replay request is reached only by `top_nak_bringup_request`. A low-latency flit body that leaves after link cycles without a new flit is held to the most lenient of its possible build cycles. Limit requests in consecutive link cycles are covered only for die A at 3/4 with a limit of 0, and the second limit retrain for die A at 7/8 with a limit of 2 and die B at 8/31 with a limit of 3. A listed known issue counts as its known failure whatever check it fails on. The error-counter comparison with the wire is skipped for a die that had a link reset in the case, because the reset clears its counters. The testbench gives each replay run the oldest NAK unanswered for at most 8 link cycles, a margin that is assumed (3 cycles were seen). The unit benches in SystemVerilog have no cycle watchdog, so a mutant that hangs one counts as a survivor after the wall-clock limit. An APB access still waiting when a link reset starts is checked in the register unit bench only, not in the block. The cover point `c_credits_out` is reached at bring-up before any credit is spent, and exhaustion is shown by `c_credits_zero_wait_*`. The low-latency checker reports bodies short of the priority when words are corrupted, at PHY delays 24 and 28, with the same counts whether or not the design builds bodies into a full window, so no case runs it with corruption. |
| Checks left loose | The INIT `exp_seq` is not compared with the sender's receive state, the ack field is held only to at most the last flit sent and never moving back, the nak bit is not checked to follow only a bad CRC or a gap once per episode, and credit fields are bounded but not checked for exact amounts or prompt return. After a link reset, far-die messages freed in the last 16 link cycles before the request may be lost or kept, and the reset die's own lost run need not start at the head of its transmit queue. The incoming loss of a sync error is not anchored, and that of a fabric reset is bounded by the far wire position at the crossing stop. Null placeholders are all alike, so a duplicated placeholder beside a lost one inside an open loss window passes. CNT_NULL_DROP is exact only in the counter cases. Latency bounds are checked only in the latency, low-latency and latency-table cases, at each case's starting ratios. Inside an open loss window the model matches identical null placeholders by trying one explanation at a time, so it can report a false failure. |
| Assertions that cannot fire here | The X checks of `mh_rf` and `mh_ram_sp` do nothing in two-state Verilator, and their range checks are built only for depths that are not a power of two, which the block does not use. |
| `apb_reset` reads an internal name | `top_apb_reset_*` reads the register file's acknowledge toggle by its Verilator name, because no port shows a write performed one cycle before a link reset request. |

The lane repair controller has these known issues.

| Item | Reason |
|---|---|
| No layout yet | The block has 71,143 cells at SPARE_LANES 2 and 61,393 at SPARE_LANES 0 (`make synth BLOCK=lane`), past the 40,000-cell limit of one layout run, so `make pnr BLOCK=lane` stops after synthesis. The layout will run unit by unit, and `mh_lane_rx` alone is past the limit too, so its sub-units will run instead. |
| Lane proofs not in `make formal` yet | The SymbiYosys proofs of the lane maps and the deskew in `formal/mh_lane_map.sby` and `formal/mh_lane_deskew.sby` pass when run by hand with `sby`, but `make formal` and CI do not run them yet. Their property wrappers read internal RTL names, and the aligners run with the hunt off, the lock bits and phases as free fixed inputs, and no attempt end, so the proofs leave out lock and restarts. |
| Model written beside the RTL | The rumur model of the training exchange and the training RTL were written at the same time from the same rules, not the model first. Its one counterexample to the rules, two sides restarting each other without end when the test is shorter than a far lock wait, led to the lower limit of 96 on TEST_FRAMES. Liveness is checked with one fault on 4 lanes, and two faults only for the invariants and the restart count on 3 lanes. The model leaves out bit slip, deskew, the test counters and the frame number (the specification, section Model-checked rules). |
| SOD in data after a missed SOD | A receiver that missed SOD on more than 7 of its 16 selected lanes takes a later data word that carries SOD_WORD on 9 or more of them as SOD until its timeout, and data mode then starts in the middle of the far stream (the specification, section Known issues). Found while writing the specification, not simulated. |
| Words after the far side stops | After the far side ends data mode, `o_rx_valid` stays high for up to D + DETECT_MAX + 3 link cycles, until the selected lanes are seen down, and the words in that window are not link-layer words. The adapter rejects them by their CRC. |
| One dead lane can restart an attempt | The far-restart rule counts only the lanes locked so far, so when the first lane to lock falls before any other locks, the attempt restarts. The restart count stays bounded. Found by the model's writer by reasoning. |
| TRAIN_TIMEOUT against TEST_FRAMES | An attempt times out before its evaluation when TRAIN_TIMEOUT is shorter than the lock wait and the test, which at the default of 16,384 happens for TEST_FRAMES above about 1,980. The register file does not check the relation. |
| Two mutants waived | m34 and m45 are waived as equivalent by reasoning, with the reasons in `dv/mutants/table.tsv`, because their miters did not decide within 20 minutes of abc pdr. |
| Testbench limits | The first-read rule that kills m40 depends on the vote timing of the case's seed, and the cut-short APB write that kills m33 shows only at the fastest of the three APB clocks tried. `o_irq` and the timeout restart are checked within windows of a few cycles, because the ports do not show the cycle of the event. The cover points of failed attempts follow the testbench's own reading of the cause, which cannot tell FAR_RESTART from LANE_DOWN in the cycles after RX_DONE. The deskew order check is exercised on clean lanes only. The two-adapter cases use one dead lane in one direction, and at PHY delays above 22 the adapter sees more than its specified 32 link cycles. `make lint` checks the lane block at SPARE_LANES 2, and the builds at 0 and 4 are only those of the tests. The configuration-write cases know the link cycle of a write only to within its APB access, about 24 cycles, and take the earliest evaluation as the lock wait plus the test frames, which the specification does not state. Their TRAIN_TIMEOUT, LANE_DISABLE and ERR_LIMIT checks have not been seen to fail, because no design fault of that kind was at hand. |
| APB reset crossing | The three link-domain flops that carry the APB reset into the register file have no reset of their own, and the hold of six handshake echoes rests on a worst-case argument in the RTL, not on a metastability test. |
