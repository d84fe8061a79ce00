# Moosehead-D2D

Moosehead-D2D is a die-to-die adapter in SystemVerilog. One `mh_d2d` sits on
each die. It carries a coherent-fabric message channel and an AXI4-Stream
channel as 512-bit CRC-protected flits over a 16-lane link, with go-back-N
replay and per-channel credits. Each die runs its fabric clock at its own ratio
p/q of the 320 MHz link clock (1/4 to 1, q up to 32), and data crosses between
the clocks through scheduled lockstep crossings with no asynchronous FIFO.

```
 fabric clock (p/q)                  link clock (320 MHz)                          PHY
 msg port  --> mh_chan --> tx mh_xing --\
 axis port --> mh_chan --> tx mh_xing ---> mh_pack --> mh_retry (CRC, replay) --> o_phy_tx_*
 msg port  <-- mh_chan <-- rx mh_xing <-\
 axis port <-- mh_chan <-- rx mh_xing <--- mh_unpack <-- mh_retry (check) <-- mh_lctl <-- i_phy_rx_*
               mh_rseq: Bresenham transfer enables for all four crossings
               mh_rstc: link reset applied once the fabric ports are closed
               mh_regs: APB4 registers, counters, interrupt (APB clock)
               mh_probe: latency probe
```

## Features

- 512-bit flits: a 32-bit header, seven 64-bit payload beats and zlib's CRC-32.
- Message port of one to four 64-bit beats and an AXI4-Stream port with TKEEP
  in 8-byte granules, TLAST and null transfers.
- Beat-granular weighted round robin between the channels, with a low-latency
  message class that passes queued stream traffic.
- Go-back-N replay from a 64-flit buffer, NAK once per error episode, replay
  timeout and replay limit, piggybacked acknowledgement.
- Message credits per channel, returned in flit headers.
- Bring-up with a fresh/cleaned INIT exchange, retrain on link drop, protocol
  error, replay limit, INIT timeout or software request.
- Run-time ratio change per die with drain, load at a hyperperiod boundary and
  restart. Sync errors stop the crossings at once and relock.
- Each clock domain can be reset alone. A link reset of any length is latched
  and applied once the fabric ports are closed.
- APB4 registers with status, error and event counters, an interrupt and a
  latency probe, and a C register header in `sw/mh_d2d_regs.h`.

The interface is specified in `doc/interface.rst`. The design review of the
plan is kept in `doc/design_review.rst`, and the test plan in
`doc/test_plan.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, one module per file, and `mh_d2d.f` |
| `dv/tb/`, `dv/model/` | the two-die C++ Verilator testbench and the transaction-level model |
| `dv/tests/` | test list, known issues and top-level test cases |
| `dv/unit/` | unit testbenches of the sequencer with the crossing, the retry unit, the packer and the register crossing |
| `dv/protocol/` | rumur models of the link protocol |
| `dv/coverage/`, `dv/mutants/` | coverage flow and cover points, mutant table and runner |
| `formal/` | SymbiYosys proofs |
| `syn/` | elaboration checks, synthesis configuration, constraints and timing script |
| `sw/` | the C register header |
| `doc/` | specification, design review and test plan |

## Build and test

You need Verilator 5.052 or later, slang, Yosys with the slang front end,
SymbiYosys with yices, a C++ compiler, Python 3 and zlib. The CI entry point
`.ci/run` installs the Debian packages it uses and runs the test command:

```
make lint elab test formal coverage mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and the synthesis build |
| `make elab` | Yosys elaboration, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit and top-level test of `dv/tests/list`, ending with a line `N passed, N failed` |
| `make formal` | SymbiYosys bounded proofs of the sequencer, the reset controller and the crossings |
| `make coverage` | line, branch and cover-point coverage over the test list |
| `make mutants` | the 30 drawn RTL faults, each on a copy against its named test |
| `make latency` | the worst uncontended latency for every tested ratio pair |
| `make synth` | synthesis for ASAP7 with the OpenROAD flow and static timing at both corners (outside CI) |
| `make model` | the rumur protocol and register-crossing models (outside CI) |
| `make gate` | the two-die testbench on the synthesized netlist, and reset from X on it in Icarus (outside CI) |

Each test writes its log to `build/logs/`. A test named in
`dv/tests/known_issues` still runs, but its failure does not fail the run.

## Measured results

| Target | Requirement | Measured | Make target, case |
|---|---|---|---|
| Uncontended latency, PHY delay excluded, 36 ratio pairs of 1/1, 7/8, 1/4, 31/32, 8/31 and 1/2 | at most 8T plus 2 fabric cycles, both readings | every pair below 8T + T_fabB; worst 11.18 T at 7/8 to 8/31 (bound 11.875 T) | `make latency` |
| Repeated uncontended messages at one ratio pair and sync phase | identical latency | identical | `make test`, `top_latency_*` |
| Payload beats carrying data, 7/8, both channels saturated, PHY delay 8 | at least 97% over 20,000 flits | 100.00% over 22,000 flits per direction | `make test`, `top_throughput_7_8_d8` |
| The same at PHY delay 12 | at least 97% | 100.00% | `make test`, `top_throughput_7_8_d12` |
| Goodput with 1 flit in 1,000 corrupted, 7/8 | at least 90% of error-free | 96.9% | `make test`, `top_recovery_7_8` |
| Longest channel stall, 20 ratio changes under full traffic | at most 96 link cycles | 39.9 link cycles | `make test`, `top_ratio_change_20` |
| Probe sum against the true latency, every ratio | within one link cycle | within 0.060 link cycles | `make test`, `unit_regs` |
| Probe sum at 1/1, 7/8 and 8/31, top level | within one link cycle | within 0.060 link cycles | `make test`, `top_probe_1to1`, `top_probe_7_8`, `top_probe_8_31` |

The throughput figure is the share of payload slots that carry message data,
measured on the wire after zlib's CRC check of every word.

## Verification

The transaction-level model in `dv/model/` was written from the specification
without the RTL. It predicts every delivered message per channel and the
latency bounds, and it checks every word on the wire with zlib's crc32. Every
test starts from random initial state with assertions on.

`make formal` runs bounded proofs: the sequencer with the reset controller at
10 ratios (depth 80 link cycles, 200 at 8/31 and 31/32) and the crossings with
the sequencer on two ratioed clocks at 1/1, 1/2, 2/3, 3/4, 1/4 and 3/5 (depth
40 to 100 link cycles, with up to three resets, dropped sync pulses or ratio
switches). The proofs do not cover a switch to a different ratio, wrong-phase
sync pulses, or q above 5 in the crossing proof. The unit testbench
`unit_rseq_xing` simulates all 245 valid ratios.

`make coverage` reaches 99.6% of the RTL's lines (1,387 of 1,392) and 99.6%
of its branches (1,380 of 1,385) over the whole test list, with the assertion
blocks excluded. Of the 58 cover points of the test plan, 56 are hit by
passing tests. The other two, `c_nak_with_timeout` and `c_init_restart`, are
reached only by the failing tests listed below, whose data stays out of the
merge. `make mutants` applies 30 deliberate one-line faults drawn from the RTL
to copies: 27 are killed by their tests, one survivor is proved equivalent by
a miter proof (`dv/mutants/proofs/prove_m16.sh`), and two are waived with the
reasons given in `dv/mutants/table.tsv`.

`make model` checks the replay, acknowledgement, credit and bring-up protocol,
its transmit-receive pipeline and the register crossing handshake in rumur.
What the models found and what they leave out is in `doc/interface.rst`,
section Model-checked rules.

## Synthesis

`make synth` maps the design to ASAP7 with the replay buffer on two
fakeram7_64x256 macros. On an earlier revision of this RTL (before the reset
controller and the probe reached their present form) it gave 203,652 cells
with 32,554 flip-flops, a worst setup slack of +461 ps at the slow corner at
320 MHz, and 456 hold violations of at most 1.9 ps at the fast corner on the
replay-RAM data pins, which is before clock-tree synthesis and hold repair.
These are pre-placement figures without wire delay. No layout has been run.

`make gate` checks the synthesized netlist with the platform's cell models
(see the test plan, section Netlist checks). On the netlist of the present RTL
(203,759 cells), the two-die testbench passed `gate_1to1` in Verilator: 3,012
messages over 2,100 link cycles at 1/1, each checked against the model, in
258 s. Building it took about 18 minutes of Verilator at 4.7 GB and 13 minutes
of compiling. The reset check fails in Icarus at 1/1 and at 1/4. From X, the
reset controller's internal link reset never becomes known, because
`mh_rstc` enters its reset state only once `i_stopped` is high, and
`i_stopped` comes from `mh_rseq` registers that only that internal reset
clears. The link-domain outputs therefore stay unknown through and after the
reset, and the fabric and APB outputs turn unknown a few cycles after their
resets end. The two-state RTL simulation cannot show this, because every
register starts at 0 or 1 there.

## Known issues

| Item | Reason |
|---|---|
| Recovery stalls | A flit whose NAK is corrupted too waits for the replay timeout, which stalled the ports of die B for up to 281 link cycles in `top_ratio_change_replay_s2050` (`make test`). No figure of the specification bounds such a stall. The ratio-change tests report it apart from the change's own stall, as the Ratio change section of the specification describes. |
| `top_reset_link_split_1_4` fails | After a link reset of die A at 1/4, die B does not count the unfinished message head it held as lost. |
| `top_ratio_change_replay_s2050` fails | The message port stalls 266 link cycles after a ratio change with 1/100 corruption. The stall starts over 300 link cycles after the change and may come from a lost NAK waiting for the 256-cycle replay timeout rather than from the change; this has not been separated. |
| Register-crossing model undecided | `make model` does not decide the register crossing handshake at its six flush steps within five minutes, so that check fails. At four steps it finds the known failure. |
| `make gate` reset from X fails | From X, the netlist's internal link reset never becomes known, so the control outputs are unknown after reset at 1/1 and 1/4 (see Synthesis). |
| Power-up outputs | Until the first link reset has taken effect (at most floor(2q/p) + 4 link cycles), the link-domain outputs other than `o_ratio_load` come from unreset logic. |
| `unit_retry_nak_timeout` and `top_nak_timeout_7_8` fail | A NAK that arrives in the cycle in which the replay timeout expires starts one replay from the NAK's ack + 1, as specified, but the retry unit also raises its timeout event, so TIMEOUT counts a replay that the specification counts as a NAK replay only. |
| Layout | `make pnr` is not written, and the design (about 204,000 cells) is past the flow's 40,000-cell limit for one run. |
| Synthesis figures | The figures above come from an earlier revision of the RTL. |
