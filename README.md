# Mesolite-GNSS

Mesolite-GNSS is a GPS L1 C/A baseband block in SystemVerilog for always-on
positioning in wearables. Samples from any L1 front end are written once into a
2 ms ring in SRAM, and a single correlator lane, 16 samples per core cycle,
works through the ring one 1,024-sample block at a time for whichever of 64
channels has the earliest deadline. A shared, pipelined loop engine closes the
DLL, FLL and PLL of every channel once per coherent window, data extraction
finds bit and frame sync, and an acquisition engine searches 512 code-phase
hypotheses at a time out of the same ring. Epoch, measurement and
navigation-bit records reach system memory through an AXI4 write master. Every
unit after the ring runs on its own clock gate, open only while it has work,
and a duty-cycle sequencer can switch the front end off between short on
intervals, moving every channel across the gap. The core clock is 450 MHz on
ASAP7.

```
 fe_clk                    core_clk (450 MHz)
+-----------+  async   +---------+  word/cycle  +-----------+   16 samples/cycle   +------------+
| front-end |==FIFO===>| sample  |=============>| scheduler |======== job ========>| correlator |
|   port    |  72-bit  |  ring   |              | contexts  |<==== write-back =====|    lane    |
+-----------+          +----+----+              +-----------+                      +-----+------+
 blanking, packing          | capture                ^ start, ack                         | epoch
                            v                   +----+--------+   latch slots  +------+  | records
                     +-------------+  hand-off  | loop engine |<---------------| meas |<-+
                     | acquisition |----------->| DLL FLL PLL |--------------->+------+
                     | 512 hyps    |  (host)    | rate table  |<-- bit sync --+    ^ marked records
                     +------+------+            +------+------+               |    |
                            | results                  | epoch records   +----+----+----+
                            |                          +---------------->| data extraction|
                            v                                            +-------+--------+
                        +---------------------------------------------------------+--------+
                        | host port: AXI4-Lite registers, irq_o | DMA writer: AXI4, 3 rings |
                        +------------------------------------------------------------------+
```

The specification is in `doc/`: `interface.rst` (ports, registers, records,
resets), `numerics.rst`, `navigation.rst`, `acquisition.rst`, `power.rst`,
`architecture.rst` and the unit notes in `doc/design/`. The register map for
software is `include/msl_regs.h`, and `doc/results.rst` has every figure
below in full with the known issues and their reasons.

## Features

- Front-end port on the sample clock: 1-bit real, 2-bit real and 2-bit complex samples, I/Q swap, spectral inversion, pulse blanking from a pin or a detector, an asynchronous FIFO that clears both sides after a reset of either domain.
- Sample ring of 4,096 words with the 64-bit sample-index time base, AGC statistics and stream-break detection.
- Scheduler with 64 contexts in RAM, earliest-deadline pick over a pipelined tree, prefetch and forwarding, overrun and stop handling.
- Correlator lane: LFSR or code-memory codes, 32-bit code and carrier NCOs, 3-bit carrier table, epoch split per tap inside a word, measurement latch.
- Loop engine: one grant per 8-cycle slot, pipelined DLL, FLL and Costas PLL discriminators and filters with four gain profiles, lock detectors, C/N0 estimate, FLL-to-PLL handoff and fall-back, open-loop mode, coherent windows of 1 to 20 ms aligned to the bit edge.
- Data extraction: bit sync, bit sums across edges, preamble search in both polarities with parity and TOW confirmation, navigation-bit records.
- Acquisition engine: capture from ring history or behind the writer, decimation to two samples per chip, 20 ms snapshot, 512 correlators, 64 bins, coherent and non-coherent sums, peak, second peak, threshold and hand-off.
- Host port: AXI4-Lite registers with a bounded wait for every unit answer, interrupts and counters, an AXI4 write master with three record rings and their in-flight status.
- Power control: a clock gate per unit opened by its own request, memory sleep in three groups, the duty-cycle sequencer with propagation of sleeping channels across off intervals, per-unit enable counters.
- Sample-rate switch while channels keep tracking, also armed in an off interval.
- Tracking settings that take effect at a named prompt boundary (`CH_TRACK` with `AT_EPOCH`).

## Building and testing

The test command is `make test`. CI runs `.ci/run`, which checks the tools
and runs `make lint elab test coverage formal mutants`. Outside CI:
`make test-long`, `make formal-long`, `make uc1`, `make uc2`, `make synth`,
`make pnr`, `make power`, `make gate-test` and `make gate-reset`.
`doc/results.rst` describes each target, the tools and the CI times.

## Measured results

Every figure comes from the make target beside it, run on this repository.
The targets are the requirements' figures, and `doc/results.rst` gives each
one in full.

| figure | target | measured | make target |
|---|---|---|---|
| records against the reference model | bit-exact | every epoch, measurement and navigation-bit record of every top-level test | `make test` |
| 64 channels at 32 MHz, 450 MHz core | no overrun | 256 records bit-exact (`track_64ch`), 448 closed-loop records (`loop_64ch`) | `make test` |
| lane enable, use case 4 | at most 3% of core cycles | 1.38% continuous, 0.17% duty-cycled (`uc4_power`) | `make test` |
| duty-cycled against continuous dynamic power, use case 4 | below 40% | not met: `make power` fails because five units ran as RTL; best figure 39.5% for the eight units simulated as gates (netlists of revision a5e095c) | `make power` |
| duty cycle over several off intervals | records bit-exact, no overrun | `duty_12ch`, `nav_duty`, `duty_latch`, and starts near an off interval (`duty_start_wake_end`, `duty_start_off_early`) | `make test` |
| sample-rate switch with 12 channels tracking | records bit-exact, PLL lock held | 948 epoch and 36 measurement records over three switches, lock held (`rs_switch`) | `make test` |
| use case 5, run-time changes | untouched channels bit-exact | 5,081 records over 117 commands (`uc5_mixed`) and three directed tests | `make test` |
| sample-to-ring latency | at most 40 sample plus 10 core clocks | at most 94.1% of the bound (`ring_latency`) | `make test` |
| lane cycles per block | at most 72 | every block within 72 (`dv/unit/lane`) | `make test` |
| use case 1, four channels, 2 s after handoff | PLL lock held, code-phase rms within 10% of double precision | every channel in PLL lock from the handoff at 1,501 ms, largest excursion 0.083 cycle, code-phase ratio 1.098, 14,998 records bit-exact (revision 1342df1) | `make uc1` |
| cold acquisition, 64 bins at 1 ms | at most 560,000 core cycles | 528,437 cycles at 1 ms x 1 dwell (`acq_cold_64ch`) | `make test` |
| use case 2 with the search that fits the cycle budget (1 ms x 1 dwell) | at least 38 of 40 in the right bin within half a chip | not met: 4 of 40, 5 within one bin, every trial bit-exact, 527,097 cycles each (revision 6f77ba6) | `make uc2 UC2_DWELLS=1` |
| use case 2 with the search that reaches the rate (1 ms x 20 dwells) | at most 560,000 core cycles | not met: 10,514,182 cycles; 39 of 40 in the right bin within half a chip, 40 within one bin, every trial bit-exact (revision 7f9c252) | `make uc2` |
| use case 3, records and bits by DMA, frame sync in both polarities | field for field | frame sync in both polarities, across off intervals and after carrier slips, every record of the nine long tests bit-exact (revision 1342df1) | `make test-long` |
| ring re-enabled with bursts in flight, error response with later bursts in flight, register access to a silent unit, period written while the latch runs, latch loaded with records pending or while the lane takes it, core reset with samples flowing, abort meeting a capture word | as `doc/interface.rst` states | `ring_reenable`, `ring_error_inflight`, `dv/unit/host`, `meas_period_live`, `meas_reload`, `meas_load_close`, `fe_core_reset`, `acq_abort_capture` | `make test` |
| loop-engine grant bound | 8N cycles plus latency | proved at 8 and 64 channels (arbiter) and 4 and 8 (engine) | `make formal` |
| scheduler pick and ring reader | oldest eligible block; no word used twice or skipped | proved at 4 channels and a 16-word ring | `make formal` |
| core clock | 450 MHz at the slow corner | 397.5 ps of slack in the linked top, 756,895 cells; clock crossings within one core period with 1,835.7 ps of slack, no failing endpoint (revision a5e095c, the current RTL) | `make synth` |
| flops on the free-running core clock | at most 100 | 51 (revision a5e095c) | `make synth` |
| layout | every net routed, no DRC, no negative slack at WC and BC | seven units or parts routed clean, clock-crossing bound included (revision 17c35cf, the current RTL), the rest not routed | `make pnr` |
| line and branch coverage | 90% each | 97.8% of lines, 96.0% of branches (revision 1342df1) | `make coverage` |
| mutants | 30, at most two waived | 29 killed, M01 waived | `make mutants` |

## Known issues

One line each; `doc/results.rst` gives the reason and the detail of every
item.

- `make pnr` does not pass: seven units or parts are routed clean (front-end port, rate switch, measurement, DMA writer and three small parts), the others are not routed, and the large units' top levels are in no layout.
- Use-case-4 power is not met: `make power` (and so a whole-top `make pnr`) fails because data extraction, measurement, scheduler, loop engine and acquisition engine ran as RTL; the best figure is 39.5% for the units simulated as gates.
- No one search meets use case 2: 1 ms x 1 dwell fits 560,000 cycles but finds 4 of 40, and 1 ms x 20 dwells finds 39 of 40 in 10,514,182 cycles.
- In an off interval the front-end port keeps capturing on `fe_clk_i`, 32 synchronizers stay on the free-running clock, and the ring macros are clocked for every word.
- The scheduler alone misses its own port budget by 48.9 ps on a path that meets in the linked top.
- `make gate-test` has not run on the whole top as gates, and `make gate-reset` ran on netlists from before the RAM wrapper's hold register.
- The gate checks do not cover outputs that a gated unit forms from its inputs, and the formal harnesses leave `clk_req_o` open.
- No layout of the linked top exists, so the clock crossings are timed against their bound in the linked synthesis and in the routed front-end port only.
- The loop engine is 96,016 cells against the architecture's estimate of about 50,000.
- Software rules that the hardware does not check remain from the power review (rows P1 to P13 of `doc/design_review.rst`).
- An `AT_EPOCH` setting must be written before the block holding its boundary is picked, up to about 60 cycles before the lane starts it.
- The DMA writer relies on its sources keeping records of one source at least 8 cycles apart, and a long run at that spacing on a slow bus drops records (`RING_DROPS`).
- The loop engine takes a lane record only every other cycle (asserted).
- No duty-cycle gap in the data tests holds a subframe boundary.
- A few sequencer outcomes depend on timing within a block or two of a decision; records do not.
- The reset loop profile does not hold PLL lock at 35 dB-Hz with 1-bit samples; use case 1 programs its own.
- The use-case-1 code-phase ratio is judged over the four channels together and is close to its limit.
- The C/N0 field carries the narrow-wide power ratio, converted to dB-Hz by software.
- Whether a stop met a record inside the loop engine is not observed by `loop_restart`.
- A Doppler near a 500 Hz bin edge lands in the neighbouring bin a few percent of the time, so the 20-dwell search has a margin of one trial.
- A snapshot start more than about 1,070 s ahead of the writer is not supported.
- Data extraction follows one frame-sync candidate at a time, and a gap of 6,000 epochs or more drops frame sync.
- Frame sync needs at least 7 s of signal, so its tests run in `make test-long`, outside CI.
- Coverage is measured from the top-level tests only; several clamp arms of the loop functions show no hits and are not excluded.
- The sample-FIFO check is bounded, not a proof, and skew between the bits of a crossing vector is not modelled.
- The reset stages of the sample FIFO's taken count are written out in `msl_async_fifo` instead of `msl_sync_reset`, whose pin checks fail at the first edge when the pin comes from a flop that starts low in simulation.
- The words a clear finds in the sample FIFO are counted by the unit benches (`dv/unit/fifo`, `dv/unit/ring`); `fe_core_reset` checks only that no word enters during a core reset.
- A load with a latch sample, `MEAS_FIRST` or one that it advances to, less than 131,072 samples after a latch sample that the writer has reached breaks a software rule that the hardware does not check. A channel holding a record then skips the new latch, and in the few blocks after the marked record of its held latch posts, whether it takes the new latch depends on timing; `meas_load_close` keeps its latches out of those blocks.
- A channel restarted while its old slot waits for a record still in data extraction could take a latch in its new generation and overwrite that slot. A restart takes far longer than data extraction, which is argued and not proved.
- The testbench's marker check accepts a missing partner record after a restart only when it saw the restart as a `CH_CMD` write, so a channel started by an acquisition hand-off is not treated as restarted.
- Two checker rules (the scheduler's wait for a block in the lane, the loop rule for a stopping channel with records in flight) are stressed by no test.
- The scheduler's earliest-deadline pick is proved at 4 channels only.
- M01 is waived on a Yosys `equiv_induct` proof whose script is not committed.
- When the core leaves reset before the front end, a few samples are counted as lost.
- A channel that has only just become idle can be refused once by the registered static-field check.
- An overrun of a running channel through lane load is not modelled; `overrun_load` checks it by status bits and record prefixes.
- No test reaches a 38-hour sample index to show that the 32-bit latch block match cannot alias.
- `ring_latency` reports upper bounds that include up to one register read.
- The `prn_sweep` power ratio check has about 1.5 times of headroom.
- `msl_top` has 652 lines of logic against the limit of 600 after two rounds of reduction; it holds only connections.
- A unit that timed out stays refused until its late answer or a core reset, and a timed-out write may still be applied late.
- `MEAS_PERIOD_INT` must be written before `MEAS_PERIOD_FRAC` while the latch runs.
- An abort that meets a capture word adds one cycle to the acquisition engine's enable count.
- A channel started in WAKE that reaches `Boff` after WAKE is propagated with the old rate if a rate switch goes at that moment.
- Starts near an off interval are checked only by `duty_start_wake_end` and `duty_start_off_early`, and a propagation in ON overtaken by the next decision is reached by no test.
