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
               mh_regs: APB4 registers, counters, interrupt (APB clock)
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
  error, replay limit or software request.
- Run-time ratio change per die with drain, load at a hyperperiod boundary and
  restart.
- APB4 registers with status, error and event counters and an interrupt, and a
  C register header in `sw/mh_d2d_regs.h`.

The interface is specified in `doc/interface.rst`, and the design review of
the plan is kept in `doc/design_review.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, one module per file, and `mh_d2d.f` |
| `dv/tb/`, `dv/model/` | the two-die C++ Verilator testbench and the transaction-level model |
| `dv/tests/` | test list, known issues and top-level test cases |
| `dv/unit/` | unit testbenches of the sequencer with the crossing, the retry unit, the packer and the register crossing |
| `dv/protocol/` | rumur models of the link protocol |
| `formal/` | SymbiYosys proofs |
| `syn/` | elaboration checks, synthesis configuration and constraints |
| `sw/` | the C register header |
| `doc/` | specification and design review |

## Build and test

You need Verilator 5.052 or later, slang, Yosys with the slang front end, a C++
compiler and zlib. The CI entry point `.ci/run` installs the Debian packages it
uses and runs the test command:

```
make lint elab test
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and the synthesis build |
| `make elab` | Yosys elaboration, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit and top-level test of `dv/tests/list`, ending with a line `N passed, N failed` |
| `make model` | the rumur protocol models (outside CI) |

Each test writes its log to `build/logs/`. A test named in
`dv/tests/known_issues` still runs, but its failure does not fail the run.

## Measured results

All figures come from `make test`, from the log of the named test case.

| Target | Requirement | Measured | Test case |
|---|---|---|---|
| Uncontended latency, 1/1 to 1/1, PHY delay excluded | below 8T + 2 fabric cycles | 7 T | `top_latency_1to1` |
| Uncontended latency, 7/8 to 7/8 | below 8T + 2 fabric cycles | 7.29 to 8.71 T | `top_latency_7_8` |
| Uncontended latency, 1/4 to 7/8 | both readings of the bound | 7.14 to 10.57 T | `top_latency_1_4` |
| Uncontended latency, 31/32 to 8/31 | both readings of the bound | 7.16 to 11.34 T | `top_latency_31_32_8_31` |
| Payload beats carrying data, 7/8, both channels saturated, PHY delay 8 | at least 97% over 20,000 flits | 100.00% over 22,000 flits | `top_throughput_7_8_d8` |
| The same at PHY delay 12 | at least 97% | 100.00% | `top_throughput_7_8_d12` |
| Goodput with 1 flit in 1,000 corrupted, 7/8 | at least 90% of error-free | 96.3% | `top_recovery_7_8` |
| Longest channel stall, 20 ratio changes under full traffic | at most 96 link cycles | 39.9 link cycles | `top_ratio_change_20` |

## Known issues

| Item | Reason |
|---|---|
| `unit_rseq_xing_first_lap` fails | A run that starts right after a reset can take a stale crossing slot from an earlier run that ended inside its first lap. |
| `top_ratio_refuse` fails | The ratio change completes before the test's shadow-ratio write, so the refusal during a pending change is not exercised. |
| Register crossing reset handshake | A rumur model of the APB handshake finds a case where a link-domain reset shortly after an earlier reset handshake lets a write that ended with PSLVERR be performed afterwards. |
| Link-domain reset and the fabric ports | The transmit ports stop only after a synchronizer delay, so messages accepted in that window are lost with the transmit queue. |
| Not yet built | The latency probe, coverage, mutation testing, the crossing proof and synthesis timing. |
