# Bytownite-T2T

Bytownite-T2T is a fill-triggered delta-hedging engine. It takes option fills
from two redundant 25GBASE-R UDP feeds, applies every fill to its underlying's
position as soon as the fill's quantity has arrived, and sends templated IOC
hedge orders on one AXI4-Stream. The frame's verdict arrives later and either
lets the held last beat of the hedge go or rolls the fill back and aborts the
message. The block runs on one clock at 390.625 MHz and targets ASAP7.

This is release 1.0: every feature of the specification in both builds, with
the sign-off runs of the results below.

The repository also holds the first companion block, the order-entry TCP
engine `btw_tcp_top`, which the hedging engine's order egress can drive
directly. It is described in its own section below.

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
- A verdict-order hold that keeps a line's records ahead of the merge while
  that line's verdict waits behind replays, so a frame's fills never pass the
  verdict of the line's previous frame at any spacing.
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

## Release 1.0

The release contains:

- the RTL of both builds (`rtl/btw.f`), its bound checkers (`rtl/btw_chk.f`)
  and the models of the register file macros;
- the specification (`doc/interface.rst`), the design review with every
  finding and the test or run that covers it, the test plan with its cover
  points, the protocol model notes, and the register header `sw/btw_regs.h`;
- the unit testbenches, the top-level testbench with its C reference model,
  and the frame sets (`dv/`);
- the formal proofs (`formal/`), the protocol models (`model/`), the mutant
  table with its runner and equivalence proof (`mutants/`) and the coverage
  exclusions (`coverage/`);
- the constraints and layout settings (`syn/`) and the tool scripts
  (`tools/`).

Faults found while the release was signed off are rows 30 to 33 of
`doc/design_review.rst`: an order queued while disarmed in the slim build, an
unbounded order queue rebuild, and events lost without a status at the
position buffer and at the event queue's unit FIFOs. Each was fixed in the RTL
and has its test.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design (`btw.f`), bound checkers (`btw_chk.f`), macro models (`macros/btw_macros.f`); the TCP engine in `rtl/tcp` (`btw_tcp.f`, `btw_tcp_chk.f`); cells shared by both blocks in `rtl/common` |
| `dv/` | unit testbenches (`dv/unit`), the top-level testbench (`dv/tb`), the C reference model (`dv/model`), frame sets (`dv/tests/cases`); the TCP engine's unit benches, top-level bench, reference model and venue model in `dv/tcp` |
| `doc/` | specifications, design review, protocol models, test plans with their cover points |
| `model/` | Murphi models of the feed protocol, the window pipeline, the window's parking and replay, and the TCP engine's send side |
| `syn/` | constraints and layout settings |
| `tools/` | the commands of the simulator, synthesis, layout and equivalence tools ([tools/README.rst](tools/README.rst)) |
| `sw/` | the C register headers |

## Running

The test command is `make lint test elab`. `.ci/run` runs it in the same make call as `make signoff` (coverage, formal proofs and mutants), as `make -j signoff test lint elab`, so that the longest jobs start first and the short ones fill the cores beside them.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds and on the TCP engine |
| `make test` | unit tests and the top-level regressions of both blocks in both simulators |
| `make elab` | the synthesis front end on both builds and on the TCP engine: no latch, loop, undriven or multiply driven net |
| `make coverage` | line, branch and cover-point coverage of the unit and top-level tests |
| `make formal` | the formal proofs |
| `make mutants` | every row of the mutant table against its test |
| `make mutant-equiv MUTANT=id` | a proof that a surviving mutant is equivalent to its unit from reset |
| `make model` | the protocol models (outside CI, with the Debian package `rumur`) |
| `make synth` | synthesis and timing of the full design in both builds (outside CI) |
| `make pnr` | layout, unit by unit (outside CI) |
| `make equiv` | equivalence of a synthesized or routed netlist with its RTL (outside CI) |
| `make gate`, `make gate-reset` | a top-level test and the reset-from-unknown test on the synthesized netlist (outside CI) |

## Measured results

Each figure names the `make` target that measured it and the commit it was
measured on. Synthesis and layout figures are at the slow corner of ASAP7 at
2.56 ns unless stated. The release commit differs from 8e6e053, where
`.ci/run` was measured, only in this README and in a refactor of the order
queue's unit testbench, after which `unit-orders` gives the same check counts
(577,735 and 570,528 passed, 0 failed). The RTL at 8e6e053 differs
from db6ca82, where synthesis, layout, equivalence and the netlist tests ran,
only by a lint waiver comment in `rtl/if/btw_evt_if.sv`. The five units whose
RTL did not change after 007621b (rx_parse, seq_win, opt_tbl, lot_round,
tx_build) were laid out on that commit. The event interface gained a signal
since then, outside the modports these units use.

| Figure | Target | Measured | `make` target | Commit |
| --- | --- | --- | --- | --- |
| continuous integration | about half an hour | 1,284 s (21 minutes) on a clean clone with an empty HOME on 8 cores, every check passed; a protocol model run and a netlist test ran beside it for part of that time | `.ci/run` | 8e6e053 |
| quantity beat to first hedge beat, egress idle | at most 20 cycles | 18 cycles (maximum over every hedge of the 106 top-level runs that measure it) at seed 1; 19 cycles in `random_ab` at seeds 7, 11, 13, 16, 17 and 20, in a run of six randomized tests at seeds 2 to 21 through `make tb-run-sim` and `make tb-run-vl` (440 runs, all passed, on 007621b) | `test` | 8e6e053 |
| quantity beat of the missing record to the release of the gap inhibit | at most 4 cycles | 4 cycles, asserted by the early-release checker for records taken on arrival or after one merge slot, and the one-slot wait asserted too (`unit-seq_win` and every top-level test) | `test` | 8e6e053 |
| quantity beat of the missing record to the first beat of an order held by a gap | at most 6 cycles at the ports, for the order at the head of the queue | 6 cycles (68 gap closes in `resume`, 9 in `rollback_gap`, 28 in `random_ab`, seed 1, both simulators) | `test` | 8e6e053 |
| top-level regression | every test passes | 139 passed, 0 failed, none listed as a known issue (69 runs in each simulator over both builds at seed 1, and the model's self-test) | `test` | 8e6e053 |
| verdict-order hold at the ports | 0 engagements expected | 0 in all 138 top-level runs | `test` | 8e6e053 |
| unit tests | every test passes | every unit target passed; the window bench 41 of 41 scenarios on seeds 1 and 7 (default build) and 8 of 8 (slim); every lot value 1 to 65,535 with edge and random dividends, 5,113,368 decisions checked exactly (`unit-lot_round`) | `test` | 8e6e053 |
| line and branch coverage | 90% each | 99.0% lines (863 of 872), 98.5% branches (764 of 776); lowest unit the window, 98.0% and 95.2% | `coverage` | 8e6e053 |
| cover points of the test plan | every one hit or listed | 44 of 46 hit; the two verdict-order hold points stayed at 0 and are listed in `coverage/unmet.txt` with their reason | `coverage` | 8e6e053 |
| formal proofs | all proved | 24 of 24 tasks passed: the FIFO, SECDED, undo log, egress and order queue proofs and their reach tasks unbounded, the window's four property tasks bounded at 12, 16, 10 and 20 cycles, and its reach task | `formal` | 8e6e053 |
| mutants | every one killed or proved equivalent, at most two waived | 61 of 62 rows killed; M23 survives `unit-orders` and is proved equivalent to its unit from reset by `make mutant-equiv` (abc pdr, unbounded), so no row is waived | `mutants` | 8e6e053 |
| protocol models | no error | feed model 2,652,510 states, window pipeline model 2,035, window parking model with the hold 307,822, its short-gap copy 225,056, no error; six faulted copies each give a counterexample, one of them the parking model without the hold. The feed model took 654 s on 2 threads beside other runs | `model` | 8e6e053 |
| setup slack of the whole design after synthesis | at least 0 | +72.0 ps default build (228,316 cells, 44,574 registers, 107,783 um2); +46.0 ps slim build (197,288 cells, 41,859 registers, 104,054 um2); layout estimate | `synth` | db6ca82 |
| synthesized netlist, top-level tests from unknown values | passes | `smoke` 15,734 checks and `random_a` 185,981 checks passed, 0 failed | `gate` | db6ca82 |
| netlist outputs after a reset from unknown values | every handshake output and `irq` known | 275,006 checks passed, 0 failed, over 25,000 cycles after a reset of 1 cycle, and the same after 8 cycles | `gate-reset` | db6ca82 |
| layout, unit by unit | every net routed, no DRC, no negative slack at both corners | 8 of 8 units pass; worst setup +60.0 ps (seq_win, slow corner), worst hold +3.0 ps (ctrl, fast corner) | `pnr` | db6ca82 (hedge_q, pos_mac, ctrl), 007621b (the other five) |
| equivalence of the routed units | proved | all eight routed unit netlists proved equal to their RTL; the window took 1,376 s, every other unit at most 75 s | `equiv UNIT=... ROUTED=1` | db6ca82 (hedge_q, pos_mac, ctrl), 007621b (the other five) |
| equivalence of the synthesized whole design | proved | the default build proved equal to its RTL at all 8,307 compare points (119 outputs, 8,188 macro pins) in 1,075 s, peak memory 7.6 GB, with the synthesis stages as hints | `equiv` | db6ca82 |

The worst paths after synthesis, by the layout estimate:

| Build | Start | End | Slack ps |
| --- | --- | --- | --- |
| default | `u_pos_mac.u_pipe.s1_undo` | `u_pos_mac.u_pipe.s2_partial_low[35]` | +72.0 |
| default | `u_seq_win.u_merge.g_line[0].u_queue.head_ptr[2]` | `u_seq_win.u_merge.op[10]` | +76.5 |
| default | `u_seq_win.u_merge.g_line[1].u_queue.head_ptr[2]` | `u_seq_win.u_core.gap_inhibit` | +80.7 |
| slim | `u_seq_win.u_merge.op[149]` | `u_seq_win.u_core.ses_sel_q[124]` | +46.0 |
| slim | `u_seq_win.u_merge.g_line[0].u_queue.head_ptr[0]` | `u_seq_win.u_merge.op[10]` | +57.2 |
| slim | `u_seq_win.u_merge.g_line[0].u_queue.head_ptr[0]` | `u_seq_win.u_core.gap_inhibit` | +58.6 |

Layout per unit (`make pnr`, slack in ps at 2.56 ns, area of cells and macros):

| Unit | Setup slow | Hold slow | Setup fast | Hold fast | Cells | Macros | Area um2 | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| rx_parse | 581.9 | 60.3 | 1446.5 | 13.8 | 9,299 | 0 | 1,102.9 | 007621b |
| seq_win | 60.0 | 44.2 | 753.9 | 12.0 | 104,150 | 0 | 13,595.6 | 007621b |
| opt_tbl | 370.9 | 82.6 | 746.9 | 31.1 | 3,983 | 16 | 54,599.9 | 007621b |
| pos_mac | 108.2 | 24.8 | 561.8 | 4.8 | 35,251 | 16 | 8,964.3 | db6ca82 |
| lot_round | 132.0 | 33.6 | 984.2 | 8.8 | 36,451 | 4 | 16,118.3 | 007621b |
| hedge_q | 176.4 | 87.4 | 1006.8 | 15.2 | 28,360 | 24 | 10,091.3 | db6ca82 |
| tx_build | 726.0 | 32.8 | 877.3 | 8.8 | 8,250 | 0 | 997.2 | 007621b |
| ctrl | 300.1 | 59.9 | 755.2 | 3.0 | 55,742 | 3 | 7,805.3 | db6ca82 |

Every unit has zero router and final DRC violations, no open and no dead end,
and its routed netlist is proved equal to its RTL.

The whole design has about 228,000 cells, past the 40,000 at which a layout
is taken unit by unit, so `make pnr` lays out each unit from one config and
one SDC. The tools that run each step are listed in
[tools/README.rst](tools/README.rst).

## Known issues

None of the rows below corrupts data, loses or duplicates a record, or hangs.

| Issue | Reason |
| --- | --- |
| The 6-cycle figure at the ports holds for the order at the head of the queue when the gap inhibit clears. An order behind withdrawn (slim build: voided) places starts one cycle later for each such place, and one more to read its order word. | The record that fills the last hole can itself withdraw the head's order. The queue keeps withdrawn places, and the next order's word is read from the RAM. The 4-cycle release of the inhibit is not affected. |
| The early release of the inhibit predicts only a record taken into the merge on arrival or after one merge slot. A record that waits longer, or is held by the verdict-order hold, releases it later than 4 cycles, never earlier. | At the ports a record waits at most one slot (proved at the reduced size to depth 20, and asserted in every top-level test). Predicting a second held token put the whole design 33.8 ps short of the clock. |
| At the ports' timing the verdict-order hold can delay one record by one cycle, in one corner: a line's verdict waits one merge slot behind the other line's rollback with 8 replays, and both lines' next records arrive at the minimum spacing. That record's hedge then takes at most 19 cycles, and the inhibit release it causes 5 cycles (its held order's first beat 7). | The hold is what keeps the verdict order at any spacing. The corner is built in the window unit bench and was not reached in the top-level regression. |
| A session command or a loss declaration of the gap timer can enter the merge ahead of a record held by the verdict-order hold. | Both use merge cycles without an eligible token, and every outcome follows merge order. A hold lasts at most one cycle at the ports. |
| The window proofs are bounded (12, 16, 10 and 20 cycles from reset) at two sessions, a 16-slot window and 2 parked copies per line. The verdict-order fault needs a verdict behind 8 replays, which that size cannot build. | No unbounded proof finished in 900 s. The same properties run at full size as concurrent assertions in the window unit bench and every top-level test. |
| The tests that flip or read RAM words by name do not run on the synthesized netlist. | The macro tiles are not at the RTL paths in the netlist. |
| Hold margins at the fast corner are small in units laid out alone (ctrl +3.0 ps, pos_mac +4.8 ps, lot_round and tx_build +8.8 ps). | Port delays are relative to an ideal clock, so the figures hold for each unit alone, not for the whole design. |
| The register file macros are covered on M4 before routing, and the final DRC checks against that cover. | The macros' abstracts leave a strip of M4 beside the pins that the router could not use cleanly. |
| The 1R1W arrays are still tiled on 128 x 64 register files, so the 1,024 x 16 order queue uses a quarter of each of its eight tiles. | Area only. Every unit routes. |
| An order queue rebuild takes at least 1,024 cycles and pauses in each cycle in which a decision queues an underlying below the sweep point, up to 2,048 cycles plus one for each underlying that leaves the head meanwhile. An underlying queued for the first time during the sweep may start ahead of the re-queued ones. | The sweep walks the queued flags one underlying a cycle, to avoid searching them in one cycle, and the queue has one write port. |
| The 16-event depth of the position event buffer rests on the ports' worst case worked out from the specification (8 replays of one failed frame with the live fills that can fall between them). No assertion or proof bounds the fill of the buffer. | An event that does not fit sets `STATUS.evq_overflow` and inhibits hedging, so no event is lost without the host seeing it. |
| The window's formal apply property has no exemption for a live fill that passes the other line's decided rollback, which the specification allows. It holds at its depth of 12 cycles, and a deeper run could report such a case. | The simulation checker has the exemption and runs in every window and top-level test. |
| The reference model returns no error flags from `OPT_READ`, so no top-level test reads a damaged option entry through `OPT_READ`. | The flags are checked in the position unit's bench only. |
| That a kill drops queued `ARM` commands and that an `ARM` stopped by a kill completes as rejected is checked in `unit-ctrl` only. | The reference model executes each command when it is written and has no command queue. |

## Order-entry TCP engine

`btw_tcp_top` carries order messages from an application to a trading venue
over TCP on one 25GBASE-R MAC and delivers the venue's byte stream back. It is
a block of its own, with its own top level, file lists (`rtl/btw_tcp.f`,
`rtl/btw_tcp_chk.f`), specification
([doc/tcp_interface.rst](doc/tcp_interface.rst)), test plan
([doc/tcp_test_plan.rst](doc/tcp_test_plan.rst)), register header
([sw/btw_tcp_regs.h](sw/btw_tcp_regs.h)), reference model and testbench
(`dv/tcp`). It shares only `rtl/common` with the hedging engine, whose order
egress drives its message port unchanged (`tdest` tied to the hedge venue's
connection, `tuser[1]` low).

```
 app messages --> btw_tcp_msg_in --+--> btw_tcp_sndbuf (8 x 8 KiB, SECDED) --+
 (s_msg)          (grammar, NXT,   |                                         | resend reads
                   payload sum)    +----------> btw_tcp_tx <-----------------+
 message status <--+                            (two payload slots, scheduler,
                                                 frame builder, checksums) --> MAC tx
                          btw_tcp_conn <-------- classified segments
                          (states, UNA, window,
                           timers)      --------> resend and control frame requests
 MAC rx --> btw_tcp_rx (parse, match, checksums, RCV.NXT) --> app rx stream (m_rx)
 host AXI4-Lite <--> btw_tcp_ctrl (configuration, commands, counters, events)
```

### Features

- 8 client connections over IPv4 with an optional 802.1Q tag each, the nine
  TCP states, OPEN, CLOSE and ABORT, and MSS sent in the SYN and taken from the
  SYN-ACK.
- A message grammar with three endings (commit, hold for a decision beat,
  abort), so a message goes on the wire before the application decides. An
  aborted message's frame ends with the MAC error flag and uses no sequence
  space.
- A fast path that starts a message's frame within 4 cycles of its last beat,
  and stretches a frame whose decision is late up to a configured length.
- A 64 KiB send buffer with SECDED in 16-byte words, written in even and read
  in odd cycles, from which deferred data, retransmissions and window probes
  are resent.
- Retransmission timeout with backoff and a retry limit, fast retransmit after
  three duplicate ACKs with recovery, zero-window probes, the RFC 793 window
  update rule.
- Cut-through delivery of in-order received data into a 2 KiB `m_rx` FIFO,
  with a discard flag for a failed verdict and a lone discard beat after
  every reset.
- Limits of the design, written as such in the specification: no congestion
  control, no window scaling, timestamps or SACK, and out-of-order segments
  dropped.

### Running

| Target | What it does |
| --- | --- |
| `make lint-verilator-tcp lint-slang-tcp` | lint of the block and its checkers (part of `make lint`) |
| `make elab-tcp` | the synthesis front end on the block (part of `make elab`) |
| `make tcp-regress` | every top-level test in both simulators, with the model and venue self-tests (part of `make test`) |
| `make tcp-tb-run-sim TEST=name`, `make tcp-tb-run-vl TEST=name` | one top-level test |
| `make unit-tcp-msg_in` (and `-sndbuf`, `-tx`, `-rx`, `-conn`, `-ctrl`) | the unit benches (part of `make test`) |
| `make coverage-tcp` | line, branch and cover point coverage of the block (part of `make coverage`) |
| `make synth-tcp` | synthesis and timing of the block (outside CI) |

### Measured results

The TCP engine is new in this repository and has not been released. Each
figure names the `make` target that measured it; the figures are the
specification's, measured on every message or event that they apply to.

| Figure | Target | Measured | `make` target |
| --- | --- | --- | --- |
| committing last beat to the frame's first beat, MAC ready, window open, nothing ahead | at most 4 cycles | 4 cycles (maximum over every such message of 22 top-level tests, both simulators, seed 1, at df43a67) | `tcp-regress` |
| holding last beat to the frame's first beat, same conditions | at most 4 cycles | 4 cycles (8 tests, among them `figures`, `spec` and `len_512_513`) | `tcp-regress` |
| decision beat to the last beat of a stretching frame | at most 2 cycles | 2 cycles (`figures`, `spec`, `reset_mid`) | `tcp-regress` |
| back-to-back committed 64-byte messages on one connection, MAC always ready | each sent once, at most 1 idle cycle | each sent once, 0 idle cycles (`b2b_tx`, `t1_fast_path`) | `tcp-regress` |
| back-to-back 64-byte received frames, `m_rx` ready | none dropped | none dropped (`b2b_rx`) | `tcp-regress` |
| third duplicate ACK's tlast to the resend's first beat, no other frame between | at most 96 cycles | 81 cycles with the wire idle and 81 under full-rate writes to a connection with a closed window (512-byte resends; `fast_retrans`, `t1_fast_path`, `faults`) | `tcp-regress` |
| continuous integration | about half an hour | 1,706 s (28 minutes) on a clean clone of 0709e6a with an empty HOME on 8 cores, every check of both blocks passed, a synthesis run beside it for its first minutes | `.ci/run` |
| top-level regression | every test passes | 56 passed, 0 failed (27 tests in each simulator at seed 1, and the model and venue self-tests), none listed as a known issue | `tcp-regress` |
| unit benches | every bench passes | all six passed in both simulators (`unit-tcp-tx` at seeds 1 to 4) | `unit-tcp-*` |
| line and branch coverage | 90% each | 99.5% lines (737 of 741), 98.1% branches (671 of 684) at 0709e6a; lowest unit the receive unit, 98.8% and 95.9% | `coverage-tcp` |
| cover points of the test plan | every one hit or listed | 65 of 65 hit | `coverage-tcp` |
| formal proofs | all proved | the m_rx FIFO (k-induction), the round-robin arbiter, the payload slot manager and the send buffer's write and read cycles (abc pdr), all unbounded, each under 15 s | `formal` |
| mutants | every one killed or proved equivalent, at most two waived | 29 of the block's 30 rows killed by their unit benches; M91 waived (see the known issues); three rows that did not build were replaced by later draws | `mutants` |
| send-side protocol model | no error | 34,276 states, no error; five faulted copies (T1, T2, T3 and two of SCH's fall back) each give a counterexample | `model` |
| setup slack after synthesis | at least 0 | +28.1 ps by the layout estimate at 0709e6a (101,454 cells, 22,747 registers, 42,605 um2); the synthesis trades spare time for area, and reports about 636 ps to spare for a build for speed | `synth-tcp` |

After repair the latest path runs inside the receive parser, from its tag
flag to its header gap count (`u_rx.u_parse.tag_q` to
`u_rx.u_parse.gap_small`). Before repair the worst endpoints were the
transmit unit's window room per slot, reached from `s_msg_tdest`
(`u_tx.u_slots.room`, -191.6 ps), which the repair closed without an RTL
change.

### Known issues

None of the rows below corrupts data, loses or duplicates a byte, or hangs.

| Issue | Reason |
| --- | --- |
| A fast retransmit waits behind frames already on the wire or ahead of it by the scheduling rule, so with other traffic it takes longer than 96 cycles (up to 142 cycles behind 3 frames in `faults`, and up to 182 cycles behind another connection's 512-byte retransmission). | The frame cannot start before its whole payload is read for the checksum, and the send buffer serves one resend at a time. The 96-cycle figure holds with no other frame between, as the specification defines it. |
| The scheduling bound (two frames of other kinds) and the order of one connection's frames are checked in the transmit unit's bench only. | No bound checker asserts them at the top level. |
| The slot manager's proof assumes that the frame path drops a held message only while its frame is stretching. | The assumption is asserted in simulation by the slot checker, and held in every run. |
| The send-side protocol model covers one connection and leaves out timers, probes, window updates, ABORT, moves to CLOSED and send buffer errors. | A second connection and these features were not modelled. The simulation tests cover them. |
| The TCP engine has no layout, equivalence or netlist run. Its synthesis met the clock by 28.1 ps at the layout estimate. | Only synthesis and timing of the block were run (`synth-tcp`). |
| The cover module of the TCP bench reaches unit internals by name, and the coverage exclusions of functions' return arms name line numbers. | A rename or an edit of those lines breaks the coverage build or leaves an exclusion on the wrong line until it is updated. |
| Mutant M91 is waived. | It changes only the reset value of `ctl.sent_conn`, which is defined only with `ctl.sent` and read by no unit. |
| The directed cases of `rx_drops`, `lifecycle`, `endings`, `t3_close_race` and `bitflip` ran at seed 1 only. | The regression runs every test at seed 1. |
| No system test yet runs the hedging engine's egress into the TCP engine. | The two blocks are tested at their own ports. |
