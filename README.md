# Bytownite-T2T

Bytownite-T2T is a fill-triggered delta-hedging engine. It takes option fills
from two redundant 25GBASE-R UDP feeds, applies every fill to its underlying's
position as soon as the fill's quantity has arrived, and sends templated IOC
hedge orders on one AXI4-Stream. The frame's verdict arrives later and either
lets the held last beat of the hedge go or rolls the fill back and aborts the
message. The block runs on one clock at 390.625 MHz and targets ASAP7.

```
 MAC A rx --> btw_rx_parse (A) --+                  +--> btw_opt_tbl (lookup, scrub)
                                 +--> btw_seq_win --+
 MAC B rx --> btw_rx_parse (B) --+                  +--> btw_pos_mac --> btw_lot_round --> btw_hedge_q --> btw_tx_build --> TCP engine
                                                         ^  (undo log)                          |                |
                                                         +------- start, commit, abort ops -----+----------------+
 host AXI4-Lite <--> btw_ctrl (registers, command queue, event queue) <--> every unit
```

The specification of the ports, registers, commands and events is
[doc/interface.rst](doc/interface.rst). The register map for software is
[sw/btw_regs.h](sw/btw_regs.h).

## Features

- Ethernet with an optional 802.1Q tag, IPv4 with its header checksum, UDP
  matched to 8 sessions per line, records extracted at any byte lane and issued
  before the frame's verdict.
- A sequence window per session with a 512-slot bitmap, duplicate drop, gap
  detection with an exact early clear of the hedge inhibit, a gap timer that
  declares only verdicted holes lost, and a stale state beyond the window.
- A 16,384-entry option table with separately protected index and units
  words, and a scrubber.
- A three-stage 20 x 32 signed multiply into 1,024 positions (Q48.16 residual
  and net hedge), forwarding between ops on one underlying, overflow
  detection, and an undo log of 16 entries per line for rollback.
- Exact lot rounding (toward zero, to nearest, away from zero) by reciprocal
  multiply and one correction step, with order and position caps.
- A coalescing order queue, client order ids that advance only at commit, a
  message builder with four fields in either byte order and a held last beat.
- SECDED on every RAM, kill and arm, and an event queue with entries kept for
  critical events.
- Two builds with the same ports: default (both lines, coalescing) and slim
  (line A, no coalescing).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design (`btw.f`), bound checkers (`btw_chk.f`), macro models (`macros/btw_macros.f`) |
| `dv/` | unit testbenches (`dv/unit`), the top-level testbench (`dv/tb`), the C reference model (`dv/model`), frame sets (`dv/tests/cases`) |
| `doc/` | specification, design review, protocol models |
| `model/` | Murphi models of the feed protocol and the window pipeline |
| `syn/` | constraints and layout settings |
| `tools/` | the commands of the simulator, synthesis, layout and equivalence tools ([tools/README.rst](tools/README.rst)) |
| `sw/` | the C register header |

## Running

The test command is `make lint test elab`, which `.ci/run` calls.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit tests and the top-level regression in both simulators |
| `make elab` | the synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make model` | the protocol models (outside CI) |
| `make synth` | synthesis and timing of the full design (outside CI) |
| `make pnr` | layout (outside CI) |

## Measured results

Figures were measured on the design as committed, with the `make` target
named in each row. Synthesis and layout figures are at the slow corner of
ASAP7 at 2.56 ns unless stated.

| Figure | Target | Measured | `make` target |
| --- | --- | --- | --- |
| quantity beat to first hedge beat, egress idle | at most 20 cycles | 18 cycles (maximum over every hedge of the regression) | `test` |
| quantity beat of the missing record to the first beat of an order held by a gap | at most 6 cycles at the ports (4 to the inhibit) | within 6 cycles in the `gap` test; see known issues for the cases that take one cycle more | `test` |
| top-level regression | every test passes | 79 passed, 0 failed, 6 runs listed as known issues | `test` |
| lot division | exact | every lot value 1 to 65,535 with edge and random dividends, 5.16 million decisions | `test` (`unit-lot_round`) |
| line and branch coverage | 90% each | 98.7% lines, 97.9% branches (lowest unit: the window, 95.9% and 90.0%) | `coverage` |
| formal proofs | all proved | 19 of 19 tasks, all unbounded | `formal` |
| mutants | every one killed, at most two waived | 29 of 30 killed, 1 waived as equivalent, 1 row that did not build replaced | `mutants` |
| protocol models | no error | feed model 2.65 million states, window pipeline model 2,035 states, no error; three faulted copies each give a counterexample | `model` |
| setup slack of the whole design after synthesis | at least 0 | +10.5 ps (layout estimate), 190,732 cells, 37,023 registers, 102,742 um2 | `synth` |
| layout, unit by unit | every net routed, no DRC, no negative slack at both corners | 6 of 8 units pass (rx_parse, seq_win, opt_tbl, lot_round, tx_build, ctrl); hedge_q and pos_mac do not route | `pnr` |
| equivalence | proved | synthesized whole design, rx_parse, opt_tbl and lot_round; routed ctrl and lot_round | `equiv` |

The whole design has about 190,000 cells, past the 40,000 at which a layout
is taken unit by unit, so `make pnr` lays out each unit from one config and
one SDC. The tools that run each step are listed in
[tools/README.rst](tools/README.rst).

## Known issues

| Issue | Reason |
| --- | --- |
| The window does not yet park a copy that is pending on the other line, or replay it when the first copy fails. Such a copy is dropped as a duplicate. | Not built yet. The tests `random_ab`, `both_fail` and `dup_b` fail in the default build and are listed in `dv/tests/known_issues.txt`. |
| The inhibit clears 5 cycles after the MAC beat (one more than the figure) when the op just ahead of the filling token in the merge is a failed verdict, a session command or a loss declaration of the same session, or when the token waits two merge slots. | The early-clear check looks one op ahead only. Never early while a hole remains. |
| The window raises `GAP_CLOSE` when a session in gap is disabled or resynced, and keeps raising gap events in a stale session. | Differs from the specification. No test covers it yet. |
| `hedge_q` and `pos_mac` do not route: DRC violations next to the pins of the `fakeregfile_128x64` tiles. | The tiling of the 1R1W arrays needs fewer, larger tiles or a placed arrangement. |
| An uncorrectable word in the order queue's FIFO RAM loses its underlying's place, and that underlying's orders do not start until a kill or reset. | The underlying index itself is the lost word. A hang for that underlying. |
| The setup margin after synthesis is small (+10.5 ps on the whole design, +7.6 ps in `hedge_q`). | Estimates before layout. Routed units that pass keep at least 100 ps. |
| The test plan has no cover points. | Coverage is line and branch only. |
| The use case 4 test writes from the host every 4 to 5 cycles, and line B trails line A so that no copy needs parking. | Parking is not built. |
| Top-level bit flips reach the option, position and lot RAMs only. | The order and event queue RAMs are flipped in their unit tests. |
| No mutant is drawn in `btw_ctrl` or `btw_seq_win`. | They were committed after the draw. A later draw adds their rows. |
