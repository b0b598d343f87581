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
- Up to 8 parked copies per line of numbers pending on the other line, replayed
  with a fresh option lookup when the first copy's frame fails, in order
  behind that frame's rollback.
- A 16,384-entry option table with separately protected index and units
  words, and a scrubber.
- A three-stage 20 x 32 signed multiply into 1,024 positions (Q48.16 residual
  and net hedge), forwarding between ops on one underlying, overflow
  detection, and an undo log of 16 entries per line for rollback.
- Exact lot rounding (toward zero, to nearest, away from zero) by reciprocal
  multiply and one correction step, with order and position caps.
- A coalescing order queue, client order ids that advance only at commit, a
  message builder with four fields in either byte order and a held last beat.
- SECDED on every RAM, a rebuild of the order queue after an uncorrectable
  queue word, kill and arm, and an event queue with entries kept for critical
  events.
- Two builds with the same ports: default (both lines, coalescing) and slim
  (line A, no coalescing).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design (`btw.f`), bound checkers (`btw_chk.f`), macro models (`macros/btw_macros.f`) |
| `dv/` | unit testbenches (`dv/unit`), the top-level testbench (`dv/tb`), the C reference model (`dv/model`), frame sets (`dv/tests/cases`) |
| `doc/` | specification, design review, protocol models, test plan with its cover points |
| `model/` | Murphi models of the feed protocol, the window pipeline and the window's parking and replay |
| `syn/` | constraints and layout settings |
| `tools/` | the commands of the simulator, synthesis, layout and equivalence tools ([tools/README.rst](tools/README.rst)) |
| `sw/` | the C register header |

## Running

The test command is `make lint test elab`, which `.ci/run` calls before `make signoff` (coverage, formal proofs and mutants).

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit tests and the top-level regression in both simulators |
| `make elab` | the synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make coverage` | line, branch and cover-point coverage of the unit and top-level tests |
| `make formal` | the formal proofs |
| `make mutants` | every row of the mutant table against its test |
| `make model` | the protocol models (outside CI) |
| `make synth` | synthesis and timing of the full design (outside CI) |
| `make pnr` | layout, unit by unit (outside CI) |
| `make equiv` | equivalence of a synthesized or routed netlist with its RTL (outside CI) |
| `make gate`, `make gate-reset` | a top-level test and the reset-from-unknown test on the synthesized netlist (outside CI) |

## Measured results

Figures were measured on the design as committed, with the `make` target
named in each row. Synthesis and layout figures are at the slow corner of
ASAP7 at 2.56 ns unless stated.

| Figure | Target | Measured | `make` target |
| --- | --- | --- | --- |
| quantity beat to first hedge beat, egress idle | at most 20 cycles | 18 cycles (maximum over every hedge of the regression) | `test` |
| quantity beat of the missing record to the release of the gap inhibit | at most 4 cycles | 4 cycles, asserted by the window's bound checker for records taken on arrival or behind one or two merge slots (`unit-seq_win` and every top-level test) | `test` |
| quantity beat of the missing record to the first beat of an order held by a gap | at most 6 cycles at the ports, for the order at the head of the queue | 6 cycles (68 gap closes in `resume`, 9 in `rollback_gap`, 28 in `random_ab`, seed 1, both simulators) | `test` |
| top-level regression | every test passes | 111 passed, 0 failed, none listed as a known issue (both builds, both simulators, seed 1) | `test` |
| window unit test | every scenario passes | 38 of 38 scenarios (default build), 7 of 7 (slim), seed 1 | `test` (`unit-seq_win`) |
| lot division | exact | every lot value 1 to 65,535 with edge and random dividends, 5.16 million decisions | `test` (`unit-lot_round`) |
| line and branch coverage | 90% each | 98.8% lines, 98.2% branches (lowest unit: the window, 97.2% and 94.4%) | `coverage` |
| cover points of the test plan | every one hit | 44 of 44 hit: 40 in a full run before the top-level flip tests of the order and event queue RAMs joined, and those 4 in the runs of `bitflip_queue`, `bitflip_fifo` and `bitflip_events` | `coverage` |
| formal proofs | all proved | 19 of 19 tasks, all unbounded | `formal` |
| mutants | every one killed, at most two waived | 61 of 62 live rows killed (13 in the controller and 19 in the window added by a later draw), M23 waived as equivalent; 4 rows that did not build replaced by later draws | `mutants` |
| protocol models | no error | feed model 2.65 million states, window pipeline model 2,035 states, window parking model 1.79 million states, no error; five faulted copies each give a counterexample | `model` |
| setup slack of the whole design after synthesis | at least 0 | −33.8 ps (layout estimate), 227,996 cells, 42,375 registers, 107,417 um2; one negative path, in the window (see known issues) | `synth` |
| synthesized netlist, one top-level test from unknown values | passes | `smoke` 15,734 checks and `random_a` 185,981 checks passed, 0 failed | `gate` |
| netlist outputs after an 8-cycle reset from unknown values | every handshake output and `irq` known | 275,006 checks passed, 0 failed over 25,000 cycles; a copy with one reset connection removed fails | `gate-reset` |
| layout, unit by unit | every net routed, no DRC, no negative slack at both corners | 8 of 8 units pass; worst setup +42.5 ps (seq_win, slow corner), worst hold +2.6 ps (ctrl, fast corner) | `pnr` |
| equivalence | proved | routed netlists of all eight units; synthesized whole design, rx_parse, opt_tbl and lot_round from an earlier tree | `equiv` |

Layout per unit (`make pnr`, slack in ps at 2.56 ns, area of cells and macros):

| Unit | Setup slow | Hold slow | Setup fast | Hold fast | Cells | Macros | Area um2 |
| --- | --- | --- | --- | --- | --- | --- | --- |
| rx_parse | 581.9 | 60.3 | 1446.5 | 13.8 | 9,299 | 0 | 1,102.9 |
| seq_win | 42.5 | 43.5 | 697.3 | 11.1 | 114,048 | 0 | 14,359.0 |
| opt_tbl | 370.9 | 82.6 | 746.9 | 31.1 | 3,983 | 16 | 54,599.9 |
| pos_mac | 143.0 | 35.4 | 577.6 | 14.6 | 30,796 | 16 | 8,349.6 |
| lot_round | 132.0 | 33.6 | 984.2 | 8.8 | 36,451 | 4 | 16,118.3 |
| hedge_q | 333.4 | 42.8 | 1070.1 | 12.5 | 27,045 | 24 | 9,948.6 |
| tx_build | 726.0 | 32.8 | 877.3 | 8.8 | 8,250 | 0 | 997.2 |
| ctrl | 302.9 | 63.5 | 761.1 | 2.6 | 53,617 | 3 | 7,493.6 |

Every unit has zero router and final DRC violations, no open and no dead end.
The window was laid out as committed, with parking and the early inhibit
release. `hedge_q` was laid out before its queue rebuild, and the other units
as they are committed.

The whole design has about 230,000 cells, past the 40,000 at which a layout
is taken unit by unit, so `make pnr` lays out each unit from one config and
one SDC. The tools that run each step are listed in
[tools/README.rst](tools/README.rst).

## Known issues

| Issue | Reason |
| --- | --- |
| Whole-design synthesis misses the clock by 33.8 ps (layout estimate, `make synth`) on one path, from the window's selected session state (`ses_sel_q`) through the hole count of the op in the merge slot to the early release of `gap_inhibit`. | Two restructurings of the release compare were tried, and both came out worse (−443 ps and −293 ps), so neither was kept. The window laid out alone meets the clock (+42.5 ps), but the target is the whole design. |
| The 6-cycle figure at the ports holds for the order at the head of the queue when the gap inhibit clears. An order behind withdrawn (slim build: voided) places starts one cycle later for each such place, and one more to read its order word. | The record that fills the last hole can itself withdraw the head's order. The queue keeps withdrawn places, and the next order's word is read from the RAM. The 4-cycle release of the inhibit is not affected. |
| A line's verdict reaches the positions before the first fill of that line's next frame because the frame format keeps a line's next record at least 9 cycles behind its verdict. Nothing holds a line's record back while that line's verdict waits, so with 8 replays of one line and the other line's verdict 1 or 2 cycles behind, the order holds with no cycle to spare (`sc_replay_backlog` in `unit-seq_win` passes at port spacing). | The parking model breaks the order when the gap is no longer than the parked copies per line (shown at 2 to 4 copies). The window unit test's random scenario, which starts frames 6 cycles after a verdict, trips the checker on seed 3. |
| The early release of the inhibit predicts only records that are taken into the merge on arrival or wait one or two slots. A record behind three or more slots releases it later than the figure, never earlier. | At the ports a record waits at most one slot. Predicting more held tokens would lengthen the release path. |
| The window's checkers fire under record rates denser than the ports deliver (a line's records closer than 4 cycles apart). | Seen in unit stress runs outside the specification's timing, and in the window unit test's random scenario on seed 3 (the seed that CI runs is 1). |
| With a reset of a single cycle, the synthesized netlist's `irq` is unknown in simulation from the sixth cycle after reset. Two cycles or more pass. | The window's selected session state has no reset, and the event logic of an empty merge slot still reads it. Likely simulation pessimism only, not shown either way. |
| The tests that flip or read RAM words by name do not run on the synthesized netlist. | The macro tiles are not at the RTL paths in the netlist. |
| Hold margins at the fast corner are small in units laid out alone (ctrl +2.6 ps, lot_round and tx_build +8.8 ps). | Port delays are relative to an ideal clock, so the figures hold for each unit alone, not for the whole design. |
| The register file macros are covered on M4 before routing, and the final DRC checks against that cover. | The macros' abstracts leave a strip of M4 beside the pins that the router could not use cleanly. |
| The 1R1W arrays are still tiled on 128 x 64 register files, so the 1,024 x 16 order queue uses a quarter of each of its eight tiles. | Area only. Every unit routes. |
| An order queue rebuild takes at least 1,024 cycles and moves only in cycles without a decision, so continuous decisions stretch it. An underlying queued for the first time during the sweep may start ahead of the re-queued ones. | The sweep walks the queued flags one underlying a cycle, to avoid searching them in one cycle. |
| Mutant M23 is waived as equivalent by argument, not by a proof. | No equivalence run was made for it. |
| The equivalence of the whole synthesized design was last proved before parking, and `hedge_q` was laid out before its queue rebuild. | Not rerun. Every routed unit netlist is proved equal to the RTL it was laid out from. |
