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
| `make elab` | Yosys elaboration with checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, the two-instance link testbench and the CI share of the mutants |
| `make model` | the Murphi models of the retry protocol (Rumur, outside CI) |
| `make formal` | SymbiYosys bounded checks of the retry unit (outside CI) |
| `make mutants` | all 30 planted faults against the tests (outside CI) |
| `make synth` | synthesis and static timing through OpenROAD-flow-scripts (outside CI) |

One link test runs alone with `build/dv/tb_link --test NAME --seed N` once `make test-link` has built it. The list is `dv/tb/tests.list`.

CI runs `.ci/run`, which calls `make lint elab test`.

## Measured results

| Figure | Result | Target | Make target, test |
|---|---|---|---|
| Payload, two lanes at 6.25 Gb/s, all channels saturated with 64- to 4,096-byte packets, 1 µs round trip | 9.38 Gb/s A to B, 9.34 Gb/s B to A | at least 9.2 Gb/s each way | `make test-link`, `throughput_two_lanes` |
| Payload with one corrupted word per 20,000 per lane, two lanes | 8.90 and 9.23 Gb/s | at least 80% of the figure above | `make test-link`, `word_errors_two_lanes` |
| Error to clean resend, two lanes, one error per 20,000 words | 214 core cycles worst | within 400 | `make test-link`, `word_errors_two_lanes` |
| Error to acceptance of the damaged frame, one lane, one error per 20,000 words | 327 core cycles worst | within 400 | `make test-link`, `error_delay` |
| One lane out of standby at 5% load, 500,000 cycles | 99.9% of cycles at each end | at least 90% | `make test-link`, `low_load_power` |
| Flop-cycles clock-disabled at 5% load, 500,000 cycles | 98.0% at each end | at least 70% | `make test-link`, `low_load_power` |
| Reservation shares, 10,000 frames, all channels saturated | within 0.01 points of each reservation | within 2% | `make test-link`, `qos_shares` |
| Frames started in a barred schedule slot | 0 of 966 | 0 | `make test-link`, `qos_schedule` |
| Setup at 96 MHz, slow corner, after synthesis | fails, worst slack -38.6 ns before buffering | no negative slack | `make synth` (run 5 in `doc/synthesis.rst`) |

The flop-cycle figure counts the flops behind `ysl_clock_gate` instances, weighted by each gate's flop count. It leaves out the flops on free-running clocks (about 13% of all flops) and the RAM macros, which are enabled only on access.

## Known issues

| Item | Reason |
|---|---|
| Timing at 96 MHz | `make synth` fails setup on the core clock after two rounds of RTL fixes. The worst paths of run 5 start at the 830-load `link_reset` net and at `rx_set` in bond, on a netlist without buffer trees (`doc/synthesis.rst`). Layout (`make pnr`) and the gate-level netlist test have not been run. |
| `error_delay_heavy` | At one corrupted word per 2,000 per lane, ten times the specified rate, some damaged frames are accepted later than 400 core cycles (worst 703 and 2,301 cycles). The test fails and is listed in `dv/tb/known_issues.txt`. |
| Throughput margin | `throughput_two_lanes` gives 9.20 to 9.47 Gb/s over the seeds tried (21, 5 and 7), so the margin over 9.2 Gb/s is small. |
| Formal depth | The retry properties pass as a bounded check of 9 cycles only, which does not reach a full replay. No unbounded proof ran, and the two-lane deskew proof has not been written. |
| Mutant survivors | M13, M24, M29 and M30 survive (`doc/mutants.rst`). The CI share of the mutants takes about 6.6 minutes on two cores. |
| Coverage | No coverage target exists yet. |
| Untested corners | Four lanes at 6.25 Gb/s with core clocks 200 ppm apart (the empty-beat rule under load), a corrupted FILL on a bonded lane, and the QoS grant held across a replay are not forced by any test. |
