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

The tools are Verilator 5.052, slang, Yosys 0.69 with slang, Icarus Verilog and a C++17 compiler. Rumur, SymbiYosys and OpenROAD-flow-scripts are used by the targets outside CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design and on the library, also with the SRAM macros |
| `make elab` | Yosys elaboration with checks for latches, loops, undriven and multiply driven nets, the clock-gate flop counts, and a check that every output of the units and of `ysl_top` comes from a flop (exceptions in `syn/boundary_exceptions.tsv`, none today) |
| `make test` | unit testbenches, the two-instance link testbench and the CI share of the mutants |
| `make model` | the Murphi models of the retry protocol (Rumur, outside CI) |
| `make formal` | SymbiYosys checks of the retry unit and of two-lane deskew (outside CI) |
| `make mutants` | all 30 planted faults against the tests (outside CI) |
| `make coverage` | line and branch coverage of the RTL over the link tests, per unit and for the design, and the required cover points (outside CI; see the known issues) |
| `make synth` | synthesis, floorplan, timing-driven placement, detailed placement and the clock-tree stage with `repair_timing` through OpenROAD-flow-scripts, then static timing at the slow and fast corners with propagated clocks, and cells per unit from a hierarchical synthesis (outside CI) |
| `make gate-table` | rewrites `dv/tb/gate_flops.h` from the Yosys flop count, which `make elab` checks |

One link test runs alone with `build/dv/tb_link --test NAME --seed N` once `make tb-link` has built it. The list is `dv/tb/tests.list`.

CI runs `.ci/run`, which calls `make -jN -O JOBS=N tb-link lint elab test` with one job per core. On a clean clone on an eight-core machine that was also running other builds it took about 13 minutes.

## Measured results

| Figure | Result | Target | Make target, test |
|---|---|---|---|
| Payload, two lanes at 6.25 Gb/s, all channels saturated with 64- to 4,096-byte packets, 1 µs round trip | 9.32 to 9.34 Gb/s each way on every seed | at least 9.2 Gb/s each way | `make test-link`, `throughput_two_lanes` seeds 21, 5, 7, 11 and 31 |
| Payload with one corrupted word per 20,000 per lane, two lanes | 8.99 Gb/s A to B, 9.13 Gb/s B to A | at least 80% of the figure above | `make test-link`, `word_errors_two_lanes` |
| Error to clean resend, two lanes, one error per 20,000 words | 235 core cycles worst | within 400 | `make test-link`, `word_errors_two_lanes` |
| Error to acceptance of the damaged frame, one lane, one error per 20,000 words | 338 core cycles worst | within 400 | `make test-link`, `error_delay` |
| Payload, two lanes at 6.25 Gb/s, 2.5 µs round trip | 8.14 Gb/s A to B, 8.15 Gb/s B to A | 9.2 Gb/s each way (storage sized for 2.5 µs) | `make test-link`, `long_round_trip_two_lanes` (known issue) |
| Payload, four lanes at 3.125 Gb/s | 9.09 Gb/s A to B, 9.39 Gb/s B to A | none stated | `make test-link`, `four_lanes_3g125` |
| Payload, four lanes at 6.25 Gb/s, core clocks 200 ppm apart, 600,000 cycles | 11.32 Gb/s each way, no error counter moves | no FIFO overflow | `make test-link`, `four_lanes_ppm` |
| Lane loss to the first replayed frame delivered, 1 µs round trip | 223 to 707 core cycles over the lane-loss tests | at most 1,000 | `make test-link`, the lane-loss and lane-reset tests (`RECOVERY` lines) |
| One lane out of standby at 5% load, 500,000 cycles | 99.9% of cycles at each end | at least 90% | `make test-link`, `low_load_power` |
| Storage and pipeline flop-cycles clock-disabled at 5% load, 500,000 cycles | 96.8% at each end | at least 70% | `make test-link`, `low_load_power` |
| Reservation shares, 10,000 frames, all channels saturated | within 0.01 points of each reservation | within 2% | `make test-link`, `qos_shares` |
| Frames started in a barred schedule slot | 0 of 967 | 0 | `make test-link`, `qos_schedule` |
| Setup at 96 MHz, slow corner, synthesized netlist without wires or placement (as runs 1 to 5) | `clk` WNS -2.11 ns, TNS -258 ns; `tx_lane_clk` +2.49 ns; `rx_lane_clk0` to `3` met | no negative slack after the clock tree | synthesis step of `make synth` (run 8), timed by hand with OpenSTA; the full flow has not finished on the reworked RTL (known issue) |

The flop-cycle figure counts the flops behind the `ysl_clock_gate` instances, each gate weighted by its `FLOPS`, which `make elab` checks against the flops Yosys finds on its gated clock. It also counts the storage and pipeline flops on the free-running core clock, as never disabled. It leaves out the control-state flops on free-running clocks (listed in the specification, Clock gating) and the RAM macros, which are enabled only on access. Counting that control state as never disabled as well gives 82.8%.

The line-word budget of the saturated two-lane run is in the specification's Limits section.

## Known issues

| Item | Reason |
|---|---|
| Timing at 96 MHz | Not yet measured after the clock tree. Every unit output, reset and configuration input is now registered (`make elab` checks the outputs), and the largest fanout before repair fell from about 3,000 loads on `rst_n` to 507 on `cg_test_en`, which is a constant in operation, and 219 elsewhere. `make synth` on an intermediate merge of the reworked units (run 8, `3a6cb36`) was stopped during timing-driven global placement, so no placed or clock-tree figure exists. Its synthesized netlist was timed by hand with OpenSTA at the slow corner without wires or placement, as runs 1 to 5 were: `clk` WNS -2.11 ns, TNS -258 ns, worst path inside a lane clock-compensation FIFO read pointer; `tx_lane_clk` +2.49 ns; the recovered lane clocks met. Run 5 gave -38.58 ns in that setting. Selects that still drive more than about 64 mux inputs: each `ln_rx_pop` bit (176 to 209 loads), rxchk's ANLS item order (88), the lane's per-word offset copies (72 to 148). `make synth YSL_TOP=ysl_txfrm` (txfrm alone, through the clock tree and `repair_timing`, on an intermediate state of the unit) met setup with +1.49 ns and hold with +0.20 ns; the other units have not been laid out alone. The TX buffer output select of vcbuf is the one listed exception to the macro-pin rule (unit contracts, Timing exceptions). |
| `long_round_trip_two_lanes` | Two lanes at 6.25 Gb/s over a 2.5 µs round trip carry 8.14 and 8.15 Gb/s against 9.2 Gb/s. The store admits a frame while at most 884 of its 1,024 entries are in use or owed, and the registered boundaries added a few cycles to the ACK loop. Making the store room a limit on the frame length is not done yet. |
| `error_delay_heavy` | At one corrupted word per 2,000 per lane, ten times the specified rate, some damaged frames are accepted later than 400 core cycles (worst 727 and 2,369 cycles). The specified rate (`error_delay`) stays within 400. |
| `lane_enable_two_lanes`, `lane_enable_four_lanes` | Clearing LANE_EN of a lane in use moves both transmitters off it with no replay or break, and the lane goes OFF at that end. The far end's lane goes to STANDBY and then to WAKE without counting a lane loss, and stays there. The change is told to the far end with LFAIL rather than asked with LREQ and LACK, because the far end's own policy can refuse a request. |
| `test-bond` seed 3 (four lanes, skew 8) | Regressed with the reworked lanes and bond: after a lane is lost during an up change, the end that had asked for two lanes fails over to one and never asks again, so its transmitter stays on one lane while the other end's is on two. Listed in `BOND_KNOWN` in `mk/unit_lane.mk`, so the run is reported but does not fail `make test`. Not traced. |
| `stress_random` seeds 5, 6 and 10 | After a lane TX reset of every lane at one end, bond writes to the lane that reaches ACTIVE first without a switch marker, so the far end sees a marker beat on one lane beside a data word on another. Not fixed. |
| Design review of the registered boundaries | RB-2 (txfrm's side of a replay restart), RB-4 (pop fanout), RB-6 (a second NACK reason inside the two-cycle window) and RB-12 (a lane-set control replaced in the cycle it is placed) are open, and most RB rows have no test yet (`doc/design_review.rst`). |
| Formal | `make formal` fails. The retry properties pass as a bounded check of depth 9, which does not reach a full replay, and the unbounded task (abc pdr) does not finish within 300 s. The two-lane deskew properties pass as a bounded check of depth 14 over skews of 0 to 16 words, and its two unbounded tasks do not finish within 900 s. |
| Coverage | `make coverage` has not been run to its end as a make target. Its parts were run by hand on the RTL before the timing rework over 98 of the 107 link runs: 95.3% of line points and 96.3% of branch points. Only four cover points exist, toggle coverage is not reported, and the unit testbenches do not contribute yet. Not in CI. |
| Mutants | 15 rows lost their lines in the timing rework and moved to `dv/mutants/dropped.tsv`. The 15 rows drawn in their place have not been run, so CI runs only the 15 killed rows that remain. |
| Clock-gating classes | `syn/free_running.tsv` classes vcbuf, retry and qos flops register by register, but the lanes, bond, txfrm, rxchk and mgmt still use `*` patterns, which class every new register of those modules as control state without review. The flop counts per unit in the specification's Clock gating section are from before the rework. |
