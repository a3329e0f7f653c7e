# Yonne-SLC

Yonne-SLC is a serial link controller for spacecraft payload networks. It carries eight AXI4-Stream virtual channels and a broadcast channel in each direction over one to four 8b/10b PHY lanes, with frame CRC and go-back-N retry, credit flow control, QoS arbitration and lanes that can sleep when traffic falls. The RTL is Verilog-2005 for IHP SG13G2 with a 96 MHz core clock.

```
            chip side                                              line side
  s_axis[0..7] ──►┌────────┐   ┌─────┐   ┌────────┐   ┌──────┐   ┌──────────┐
  s_bc ──────────►│        │──►│ qos │──►│        │──►│      │──►│ ysl_lane │──► PHY lane 0
                  │        │   └─────┘   │ txfrm  │   │      │   │   x4     │──► PHY lane 1..3
                  │ vcbuf  │────────────►│        │   │ bond │   │ CDC FIFO │
                  │        │             └──▲──┬──┘   │      │   │ init     │
                  │        │      ┌───────┐ │  │      │      │   │ standby  │
                  │        │      │ retry │◄┼──┘      │      │   │          │
                  │        │      └───▲───┘ │         │      │   │          │
  m_axis[0..7] ◄──│        │◄──┐      │     │ ACK/NACK│      │◄──│          │◄── PHY lanes
  m_bc ◄──────────│        │   │  ┌───┴─────┴──┐      │      │   └──────────┘
                  └────────┘   └──│   rxchk    │◄─────│      │
                                  └────────────┘      └──────┘
  APB4, irq ◄──► mgmt: registers, counters, link reset, escalation, lane-count policy
```

## Features

- Eight 64-bit AXI4-Stream channels and a 64-bit broadcast port each way, with TLAST, TKEEP on the last beat and TUSER as an error end.
- Data frames of up to 64 words with CRC-16, broadcast frames, idle frames sent once after traffic and then once per idle interval (no idle streaming).
- Sequence numbers with polarity, cumulative ACKs, NACK, RETRY, replay from 1,024-word, 16-message and 64-token retry stores, ACK timeout and FULL.
- A four-stage receive check (DEMUX, UNFRM, ANLS, JUDGE) with one shared CRC-8 checker, and a hold buffer so frames reach the receive buffers only once judged.
- Credit in tokens of 64 words per data channel and 8 messages for broadcast.
- QoS by priority, frame-counted reservation credit and a 64-slot schedule.
- APB4 registers with a C header (`include/ysl_regs.h`), saturating counters, one level interrupt, and escalation to a link reset.
- Lanes with word alignment from any byte offset, lane initialization, clock-compensation FIFOs and error counts.
- Lane sets of one, two or four lanes with marker beats, deskew, a two-ended lane-set handshake, failover to the surviving lanes, standby with PHY power-down and wake.
- A lane-count policy from transmit-buffer occupancy with watermarks and hold times, and clock gates in front of every flop storage group and pipeline stage.

The interface specification is `doc/interface.rst`. The unit contracts are in `doc/microarchitecture.rst`, the design review in `doc/design_review.rst`, the retry models in `doc/models.rst`, the formal checks in `doc/formal.rst`, the mutants in `doc/mutants.rst`, the test plan in `doc/testplan.rst` and synthesis in `doc/synthesis.rst`.

## Running the checks

The tools are Verilator 5.052, slang, Yosys 0.69 with slang, SymbiYosys with yices and bitwuzla, eqy, Icarus Verilog and a C++17 compiler. Rumur and OpenROAD-flow-scripts are used by the targets outside CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design and on the library, also with the SRAM macros |
| `make elab` | Yosys elaboration with checks for latches, loops, undriven and multiply driven nets, the clock-gate flop counts, and a check that every output of the units and of `ysl_top` comes from a flop (exceptions in `syn/boundary_exceptions.tsv`, none today) |
| `make test` | unit testbenches, the two-instance link testbench, and every planted fault against its fastest killing run (`make test-mutants`) |
| `make model` | the Murphi models of the retry protocol (Rumur, outside CI) |
| `make formal` | SymbiYosys proofs and bounded checks of the retry unit at a reduced size, two-lane deskew and receive credit, every task side by side with its own time limit; tasks listed in `formal/known_failures.txt` are reported with their reason and do not fail the target |
| `make mutants` | every planted fault against its unit's tests, with the clean runs and the eqy proof of M38 (outside CI, about 20 minutes) |
| `make coverage` | line and branch coverage of the RTL over 92 link runs and the retry, rxchk and vcbuf unit tests, per unit and for the design, at least 90% each, and the test plan's cover points; points listed in `dv/cov/known_misses.txt` are reported with their reason and do not fail the target |
| `make synth` | synthesis, floorplan, timing-driven placement, detailed placement and the clock-tree stage with `repair_timing` through OpenROAD-flow-scripts, then static timing of setup, hold and the clock-crossing bounds at the slow and fast corners with propagated clocks, and cells per unit from a hierarchical synthesis (outside CI) |
| `make pnr` | every unit laid out alone from the config and SDC of `make synth`, through routing, extraction and static timing at the slow and fast corners, with checks of routing, router DRC, slew and capacitance; then the gate-level checks of the synthesized `ysl_top` from `make synth`: reset from X in Icarus (`make gate-reset`) and `two_lane_traffic` on the netlist in the link testbench (`make gate-link`) (outside CI, run after `make synth`) |
| `make gate-table` | rewrites `dv/tb/gate_flops.h` from the Yosys flop count, which `make elab` checks |

One link test runs alone with `build/dv/tb_link --test NAME --seed N` once `make tb-link` has built it. The list is `dv/tb/tests.list`.

CI runs `.ci/run`, which calls `make -jN -O JOBS=N tb-link formal lint elab test coverage` with one job per core. On a clean clone on an otherwise idle eight-core machine it took 20 minutes.

## Measured results

| Figure | Result | Target | Make target, test |
|---|---|---|---|
| Payload, two lanes at 6.25 Gb/s, all channels saturated with 64- to 4,096-byte packets, 1 µs round trip | 9.31 to 9.34 Gb/s each way on every seed | at least 9.2 Gb/s each way | `make test-link`, `throughput_two_lanes` seeds 21, 5, 7, 11 and 31 |
| Payload with one corrupted word per 20,000 per lane, two lanes | 9.05 Gb/s A to B, 9.13 Gb/s B to A | at least 80% of the figure above | `make test-link`, `word_errors_two_lanes` |
| Error to clean resend, two lanes, one error per 20,000 words | 235 core cycles worst | within 400 | `make test-link`, `word_errors_two_lanes` |
| Error to acceptance of the damaged frame, one lane, one error per 20,000 words | 338 core cycles worst | within 400 | `make test-link`, `error_delay` |
| Payload, two lanes at 6.25 Gb/s, 2.5 µs round trip | 8.14 Gb/s A to B, 8.15 Gb/s B to A | 9.2 Gb/s each way (storage sized for 2.5 µs) | `make test-link`, `long_round_trip_two_lanes` (known issue) |
| Payload, four lanes at 3.125 Gb/s | 9.09 Gb/s A to B, 9.36 Gb/s B to A | none stated | `make test-link`, `four_lanes_3g125` |
| Payload, four lanes at 6.25 Gb/s, core clocks 200 ppm apart, 600,000 cycles | 11.32 Gb/s each way, no error counter moves | no FIFO overflow | `make test-link`, `four_lanes_ppm` |
| Lane loss to the first replayed frame delivered, 1 µs round trip | 222 to 539 core cycles over the lane-loss tests | at most 1,000 | `make test-link`, the lane-loss and lane-reset tests (`RECOVERY` lines) |
| One lane out of standby at 5% load, 500,000 cycles | 99.8% of cycles at each end | at least 90% | `make test-link`, `low_load_power` |
| Storage and pipeline flop-cycles clock-disabled at 5% load, 500,000 cycles | 95.2% at each end | at least 70% | `make test-link`, `low_load_power` |
| Reservation shares, 10,000 frames, all channels saturated | within 0.01 points of each reservation | within 2% | `make test-link`, `qos_shares` |
| Frames started in a barred schedule slot | 0 of 967 | 0 | `make test-link`, `qos_schedule` |
| Setup at 96 MHz, full-size `ysl_top` after the clock tree and `repair_timing`, propagated clocks | slow corner: `clk` +0.001 ns, lane clocks +5.587 ns or more. Fast corner: `clk` +4.380 ns, lane clocks +7.266 ns or more | no negative slack at either corner | `make synth` run 14 (RTL and SDC of `837a9ec`) |
| Hold, full-size `ysl_top` after the clock tree and hold repair, propagated clocks | slow corner: `clk` +0.201 ns, lane clocks +0.417 ns or more. Fast corner: `clk` +0.169 ns, lane clocks +0.200 ns or more | no negative slack at either corner | `make synth` run 14 (RTL and SDC of `837a9ec`) |
| Clock crossings against their data-path bounds | every crossing bounded, worst +7.821 ns at the slow corner and +9.196 ns at the fast corner | no negative slack, no unbounded crossing | `make synth` run 14 (RTL and SDC of `837a9ec`) |
| Units laid out alone, routed and timed with extracted wires at both corners | `ysl_lane`, `ysl_mgmt`, `ysl_qos` pass (worst setup +0.674 ns, worst hold +0.116 ns, no router DRC violation); `ysl_txfrm` and `ysl_bond` fail global routing; `ysl_vcbuf`, `ysl_retry` and `ysl_rxchk` not finished | every unit routed with no DRC violation and no negative slack | `make pnr` units (known issue) |
| Reset from X, synthesized `ysl_top` in Icarus | every control output known in each of 20,000 core cycles after reset | every control output known | `make gate-reset` on the netlist of run 14 |
| Link test on the synthesized `ysl_top` | `two_lane_traffic` seed 23 passes: 136 packets each way checked end to end, 20,939 core cycles | passes | `make gate-link` on the netlist of run 14 |
| Line and branch coverage of the RTL, design | 99.1% of lines, 98.7% of branches; every unit at least 95.4% of lines and 94.4% of branches | at least 90% each | `make coverage` |
| Cover points of the test plan | 80 of 85 hit; the other 5 are listed known misses | every point hit | `make coverage` |
| Planted faults, 30 rows (15 control, 15 datapath) | 28 killed, each by its unit's own test; M38 proved equivalent by eqy; M32 waived | every row killed or proved, at most two waived | `make test-mutants` (and `make mutants`) |

The flop-cycle figure counts the flops behind the `ysl_clock_gate` instances, each gate weighted by its `FLOPS`, which `make elab` checks against the flops Yosys finds on its gated clock. It also counts the storage and pipeline flops on the free-running core clock, as never disabled. It leaves out the control-state flops on free-running clocks (listed in the specification, Clock gating) and the RAM macros, which are enabled only on access. Counting that control state as never disabled as well gives 81.1%. The ingress registers of the eight AXI4-Stream channel ports (592 flops) run on the free-running clock and count as never disabled.

The line-word budget of the saturated two-lane run is in the specification's Limits section.

## Known issues

| Item | Reason |
|---|---|
| Layout (`make pnr`) | `make pnr` fails. Of the eight units laid out alone, `ysl_lane`, `ysl_mgmt` and `ysl_qos` pass every check (routed, no router DRC violation, setup and hold met at both corners, no slew or capacitance violator). `ysl_txfrm` and `ysl_bond` fail in global routing on congestion: txfrm with an overflow of 125 after 100 rounds, bond with 4,480 at a core of 20% and more at 35%, near the corner of its lane ports. `ysl_vcbuf` failed global routing at a core of 50% (overflow 12,357, most of its 1,921 pins packed between the SRAM macros on one edge), and its run at 35% with the pins spread was stopped unfinished, as were `ysl_retry` (6,089 router violations after two passes) and `ysl_rxchk` (22,722 after one). The full-size `make synth` run 14 meets setup and hold at both corners with the slowest `clk` path at +0.001 ns, from a vcbuf RX buffer macro to its output ring, and lists 5 slew and 5 capacitance violators after the clock tree, which the flow repairs only after global routing. Details in `doc/synthesis.rst`, Layout results and run 14. |
| `long_round_trip_two_lanes` | Two lanes at 6.25 Gb/s over a 2.5 µs round trip carry 8.14 and 8.15 Gb/s against 9.2 Gb/s. An entry is held for the 333-cycle ACK loop (specification, Limits), full rate needs about 1,040 entries held, and a frame is admitted while at most 884 of the 1,024 entries are in use or owed. Making the store room a limit on the frame length reached 8.75 and 8.82 Gb/s but corrupted packets after replays in `stress_random` seeds 1 and 7 in its one-entry-a-word case, so it was not kept (design review LW-18). |
| `error_delay_heavy` | At one corrupted word per 2,000 per lane, ten times the specified rate, some damaged frames are accepted later than 400 core cycles: 727 cycles where a replay is hit again, and 2,369 where a corrupted lane marker makes the far receiver drop a NACK of an end that is itself recovering, so recovery waits for the ACK timeout (LW-16). The specified rate (`error_delay`) stays within 400. |
| Raised marker count on a quiet line | A lane marker whose count is damaged upward is held while the receiver realigns, until 24 words have been dropped on the other lanes of its set or 100 core cycles have passed. On a lightly loaded line a real marker with that count may arrive first, and the set would then be aligned on the wrong words until the next marker beat. A link probe that is not kept in the repository saw a second bond break for 2 of 24 damaged markers, both raised counts with light traffic. Each still cost one NACK and one replay, because the receiver was recovering. The cause given here was reasoned from the RTL and not traced, and no test of the suite covers the case. |
| Transmit sets left apart after a dropped change | Found by reasoning, with no test that reaches it now. When one end drops its part of an up change (its wake timeout, or a target lane that the far end commits to standby) after the other end has switched, the two transmit sets stay in line but different, and neither end asks again, because each end compares only its own transmit set with the size it wants. `test-bond` run 4:4:5 once ended this way in the phase `two after the lost change` (side 0 on lanes 0011, side 1 on 0001), and passes with the present timing. The path it took was not traced. |
| Clock-compensation FIFO overflow at full skew, `test-bond` | Run 3:4:8 (16 words of skew at 6.25 Gb/s) fails. In a two-lane set the early lane holds the skew, so its clock-compensation FIFO stays at 24 to 28 of its 32 words as its write side sees them. bond drains a lane by at most 2 words a cycle from the four-word head, against about 1.6 words a cycle from the line, so the few cycles in which a break, a hunt or a held marker stops that lane overflow it. The lane drops the words that find a full bank and sets the error flag of the next word only, which bond cannot tell from a code error, so the set goes on with words out of order and no break. The run fails in the phase `two after the lost change` (side 1 after the loss of lane 1) and, once past it, in `damaged markers on two lanes` after the lowered count on lane 0. With 16 entries per bank in a copy of the lane built outside the repository, the whole run passed. The remedy lies in the lane (a deeper FIFO, or an overflow reported as a lane loss) and is not made here. |
| `far_second_nack_reason` | RB-6 of the design review fails: a receiver recovering after a lost RETRY repeats its NACK at `NACK_TIMEOUT`, and a good item of the new polarity judged within a few cycles of that repeat ends the recovery with a gap, but no NACK follows for over 1,000 cycles. |
| `clock_gates_forced_open` | With `cg_test_en` high, the flops of qos behind clock gates load in every cycle, so the reservation credits change without a grant and the link never comes up. The specification states that `cg_test_en` is for scan only and must be low in operation, so the test drives an input it forbids. |
| Late fresh INIT words | Found by reasoning, with no test. After this end has answered a link reset of the far end and is up, the far end's last fresh INIT words can still arrive. If one of them is corrupted so that it reads as a data word, as a control word with a known K symbol or as an INIT word without the fresh flag, the lane takes the far end as up, and the late fresh words that follow start a second link reset at this end. The reserved bits of an INIT word's flag byte are not checked. |
| First lane set | Found by reasoning, with no test. While the link is down a lane other than the lowest enabled one is taken only after 64 cycles ACTIVE, so a lowest healthy lane that keeps dropping sooner keeps the link down, and nothing times out before the link is up. When the far end picks another first lane than this end guessed and its first marker is lost, its words are dropped until its next marker and retry recovers them. The formal wrapper of the deskew proof does not constrain the new first-set flag or the marker-wait counters (`bond_bmc` passes to depth 9). |
| Standby commitment | A transmit set that already uses a lane when the far end commits it to standby switches off it with LFAIL. No test reaches that path while another healthy lane is left, and the `test-bond` case of a woken committed lane forces a commitment its own logic would not make. A commitment of the far end that this end has not answered and that crosses a planned change costs a sleep, a wake and 255 cycles of hold-off. `standby_answered_then_withdrawn` writes the two-lane LANE_CFG once both ends' STANDBY words on lane 1 are on the line, so it checks a withdrawn STANDBY and the power-down, but both ends vote on their own a few cycles apart and neither strictly answers the other. In OP_LOST a woken lane stays the wake target while it is enabled and not committed, so a lane that never comes back (its far end has the lane turned off and it waits in WAKE) keeps other lanes in standby from being tried, and the link fails at `WAKE_TIMEOUT`. Found by reasoning, with no test. While the last far-committed lane of the set drains to standby, `retry_hold` stays low, so the ACK timeout can run during that wake. |
| Alignment of the two transmit sets | The rule is reached by the `first_lanes_differ` tests for one-lane sets only. Sets of two sizes with the smaller not inside the larger have no link test. A receiver that hunts keeps its old receive set, and the alignment rule does not look at the hunt, so a hunt of 256 cycles or more could start a move from a stale set, though only onto settled lanes. After a lost set the restart takes a returning lane before it has settled. All three were found by reasoning. |
| Far end's lane after a cleared `LANE_EN` bit | Found by review of the specification, with no test. When the far end had already committed the lane, it goes to standby without a count and looks like any sleeping lane. Its lane-count policy can then name it in a change up, wake it and wait in WAKE without signal until the change is dropped at `WAKE_TIMEOUT`, and ask again, so it may never reach the set it wants through its other sleeping lanes. In OP_LOST the same lane can be the wake target (see Standby commitment). A lane that went to standby by a loss of signal without a received STANDBY would have to be kept out of new sets and wake targets until its signal detect rises. |
| Standby lane beside a far lane in ALIGN | Found by review of the specification, with no test. A lane that has sent STANDBY while the far end still uses it goes to standby when its own PHY ready drops or its recovered clock stops, while the far lane, which has not sent STANDBY, counts a loss and waits in ALIGN sending INIT1. The far signal never drops, so signal detect gives no rising edge, and only a local request wakes this end's lane. Both PHYs of the far lane stay powered meanwhile. |
| Counts of a frame hit on its SDF or EDF | Found by review of the specification, with no test. The specification does not state the counts when a damaged frame whose EDF was hit is closed by the next SDF, or when an SDF hit by a code error leaves its data words outside a frame, where each could count in `FRAMING_ERR`. The link tests cover invalid EDF, data, ACK and EOP words of a frame that the far end's RETRY then discards. |
| Standby wake edge | A lane in standby wakes on a rising edge of signal detect. A far end whose power-down lasts less than the two-flop synchronizer of signal detect can leave it asleep while the far lane sends INIT1. Found by reasoning, with no test. |
| Counts of damaged frames | Events of one kind in one cycle give one count, so two frames damaged by invalid words in one sub-beat, or a damaged frame and a CRC error of the sub-beat before it, add 1 to `CRC_ERR` where the specification counts 2. Two CRC errors in one sub-beat merge in the same way. It needs two errors within a few words. |
| Idle frame after a failover | A light-traffic variant of `lane_loss_before_standby` seed 1, not kept, made the line checker report two idle frames 74 cycles apart with only ACK, LFAIL and NACK between them after a failover, on the design before and after the repairs of the lane-set rules. Whether the specification's "while nothing else is sent" allows the second one was not settled. |
| Crossing bounds | The data-path bounds of `syn/constraints.sdc` leave out the skew between the two clock trees. The FIFO row bounds leave one period for it, and the pointer, flag and mode-word bounds leave none. The lane status bits are synchronized one by one and bounded to arrive within one core cycle of each other, and the lane control logic combines them as levels. `tx_lane_clk` is timed at its nominal period, because the requirements give no tolerance for it. |
| Design review | RB-2 (txfrm's side of a replay restart), RB-4 (pop fanout) and RB-12 (a lane-set control replaced in the cycle it is placed) are open, RB-6 fails its test, and RB-12 has no test, because it needs a lane loss in the exact cycle an LREQ is placed (`doc/design_review.rst`). |
| Formal | `make formal` passes with one listed failure: the unbounded two-lane deskew task (`bond_prove`) does not finish, so deskew order is checked only to depth 9, where the switch is reached with small skews only. The retry replay order and content are proved at a reduced size (16-entry store, 4-row seq table) by k-induction, and the bound on the first group after `rp_start` only to depth 13. Receive credit is proved for the channel buffers, not for the broadcast FIFO. See `doc/formal.rst`. |
| Coverage | Five cover points are not reached by any run of the coverage list: an APB access in the first cycle after a lane TX reset or after the RX reset of lanes 0 and 3, a flow-control error with escalation off, and an ACK and a NACK held together while retry is busy. `dv/cov/known_misses.txt` lists them, and lists lanes 1 and 2 beside lanes 0 and 3, because the run reaches a lane's point only by the phase of its recovered clock. Toggle coverage is not measured in CI, because it makes the runs about six times slower (`make coverage COV_TOGGLE=1` adds it). |
| Mutants | M32 is waived: it declares link failure one cycle after `WAKE_TIMEOUT`, which no port shows to the cycle and the specification does not bound exactly (reason in `dv/mutants/mutants.tsv`). |
