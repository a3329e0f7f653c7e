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

The interface specification is `doc/interface.rst`. The unit contracts are in `doc/microarchitecture.rst`, the design review in `doc/design_review.rst`, the retry models in `doc/models.rst`, the formal checks in `doc/formal.rst`, the mutants in `doc/mutants.rst` and synthesis in `doc/synthesis.rst`.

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

CI runs `.ci/run`, which calls `make -jN -O JOBS=N tb-link lint elab test` with one job per core. On a clean clone on an eight-core machine it took 5 min 42 s.

## Measured results

| Figure | Result | Target | Make target, test |
|---|---|---|---|
| Payload, two lanes at 6.25 Gb/s, all channels saturated with 64- to 4,096-byte packets, 1 µs round trip | 9.33 to 9.34 Gb/s each way on every seed | at least 9.2 Gb/s each way | `make test-link`, `throughput_two_lanes` seeds 21, 5, 7, 11 and 31 |
| Payload with one corrupted word per 20,000 per lane, two lanes | 9.02 Gb/s A to B, 9.15 Gb/s B to A | at least 80% of the figure above | `make test-link`, `word_errors_two_lanes` |
| Error to clean resend, two lanes, one error per 20,000 words | 210 core cycles worst | within 400 | `make test-link`, `word_errors_two_lanes` |
| Error to acceptance of the damaged frame, one lane, one error per 20,000 words | 332 core cycles worst | within 400 | `make test-link`, `error_delay` |
| Payload, two lanes at 6.25 Gb/s, 2.5 µs round trip | 8.43 Gb/s A to B, 8.46 Gb/s B to A | 9.2 Gb/s each way (storage sized for 2.5 µs) | `make test-link`, `long_round_trip_two_lanes` (known issue) |
| Payload, four lanes at 3.125 Gb/s | 9.13 Gb/s A to B, 9.24 Gb/s B to A | none stated | `make test-link`, `four_lanes_3g125` |
| Payload, four lanes at 6.25 Gb/s, core clocks 200 ppm apart, 600,000 cycles | 11.38 Gb/s each way, no error counter moves | no FIFO overflow | `make test-link`, `four_lanes_ppm` |
| One lane out of standby at 5% load, 500,000 cycles | 99.9% of cycles at each end | at least 90% | `make test-link`, `low_load_power` |
| Storage and pipeline flop-cycles clock-disabled at 5% load, 500,000 cycles | 96.8% at each end | at least 70% | `make test-link`, `low_load_power` |
| Reservation shares, 10,000 frames, all channels saturated | within 0.01 points of each reservation | within 2% | `make test-link`, `qos_shares` |
| Frames started in a barred schedule slot | 0 of 967 | 0 | `make test-link`, `qos_schedule` |
| Setup at 96 MHz, slow corner, after placement and `repair_design` (no `repair_timing`, ideal clocks) | fails: `clk` WNS -16.8 ns, TNS -68,426 ns, 13,026 endpoints; `tx_lane_clk` WNS -1.40 ns (107 endpoints); `rx_lane_clk0` to `3` met | no negative slack | `make synth` (run 7 in `doc/synthesis.rst`) |

The flop-cycle figure counts the flops behind the `ysl_clock_gate` instances, each gate weighted by its `FLOPS`, which `make elab` checks against the flops Yosys finds on its gated clock. It also counts the storage and pipeline flops on the free-running core clock, as never disabled. It leaves out the control-state flops on free-running clocks (listed in the specification, Clock gating) and the RAM macros, which are enabled only on access. Counting that control state as never disabled as well gives 83.6%.

The line-word budget of the saturated two-lane run is in the specification's Limits section.

## Known issues

| Item | Reason |
|---|---|
| Timing at 96 MHz | `make synth` run 7 (placed, buffered by `repair_design`, before clock tree and `repair_timing`) fails setup on the core clock in every unit: WNS -16.8 ns, 13,026 endpoints, the best of the seven runs. The worst paths of the lanes, bond and qos start at `rst_n`, which drives about 3,000 synchronous-reset loads and reaches the units 7 to 11 ns late through its buffer tree, and `tx_lane_rst_n` fails the lane TX clock by 1.40 ns the same way. Paths that start at a flop still fail: vcbuf -13.7 ns (qos `grant_chan` through `frm_start` to the TX buffer macro address), txfrm -10.9, lanes -10.3, bond -7.1 and retry -6.9 ns (mgmt `cfg_lane_en` through the lane `enable`), rxchk -7.5 ns (`hold_rd_ptr` into UNFRM), qos -1.7 ns. mgmt fails from the `s_apb_paddr` port (-5.7 ns). The next RTL steps are a registered reset per unit, a registered `frm_start` into the TX buffer read, a registered lane enable and a pipeline stage in bond's pop. Clock tree, routing and the gate-level netlist test have not been run. |
| `long_round_trip_two_lanes` | Two lanes at 6.25 Gb/s over a 2.5 µs round trip carry 8.43 and 8.46 Gb/s against 9.2 Gb/s. A word waits about 3.3 µs for its acknowledgement there, and the store admits a frame while at most 884 of its 1,024 entries are in use or owed. |
| `error_delay_heavy` | At one corrupted word per 2,000 per lane, ten times the specified rate, some damaged frames are accepted later than 400 core cycles (worst 777 and 2,681 cycles, the second through an ACK timeout). The specified rate (`error_delay`) stays within 400. |
| `link_reset_after_up` | A link reset requested in the cycle both ends first show LINK_UP never settles: the far end's trailing INIT3 words with the fresh flag make the end that is already up reset again, and the two ends reset each other without end. |
| `stress_random` seed 5 | After the random faults the link resets never settle (469 at each end where 5 were requested). It looks like `link_reset_after_up` but has not been traced. |
| Recovery after a lane loss | The NACK sent when a lane breaks is lost while the far receiver realigns, so both directions wait for the ACK timeout, about 2,300 core cycles without a delivery (`lane_rx_reset_mid_traffic`, `lane_tx_reset_mid_traffic`). No bound is specified, so the tests pass. |
| Formal | `make formal` fails. The retry properties pass as a bounded check of depth 9, which does not reach a full replay, and the unbounded task (abc pdr) does not finish within 300 s. The two-lane deskew properties pass as a bounded check of depth 13 over skews of 0 to 16 words, which reaches a fully skewed switch only in its last step, and its two unbounded tasks do not finish within 900 s. |
| Clock-gating classes | Free-running flops are classed as control, storage or pipeline by module and name patterns in `syn/free_running.tsv`. A pattern of `*` classes every new register of that module as control state without review. |
| Coverage | No coverage target exists yet. |
