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
resets), `numerics.rst` (every number the tracking path and the loops
compute), `navigation.rst` (bit sync, frame sync and navigation-bit records),
`acquisition.rst` (every number the acquisition engine computes), `power.rst`
(clock gates, memory sleep, duty cycle, propagation and the rate switch),
`architecture.rst` and the unit notes in `doc/design/`. The register map for
software is `include/msl_regs.h`.

## Features that work

- Front-end port on its own sample clock: 1-bit real, 2-bit real and 2-bit
  complex samples, I/Q swap, spectral inversion, pulse blanking from a pin and
  from a detector with a delay line, lost-sample count, and an asynchronous
  FIFO whose sides clear together after a reset of either domain.
- Sample ring of 4,096 words with the 64-bit sample-index time base, AGC
  statistics, and stream-break detection (front-end reset or stalled clock).
- Scheduler with 64 contexts in RAM, earliest-deadline pick over a pipelined
  comparison tree, context prefetch and forwarding, overrun and stop handling,
  and generation tags.
- Correlator lane: LFSR or code-memory codes, 32-bit code and carrier NCOs,
  3-bit carrier table, per-tap epoch split inside a word, rate and
  configuration carry at the prompt boundary, measurement latch.
- Loop engine: mailboxes and round-robin grant of one channel per 8-cycle
  slot, mailbox reads that own the RAM port in their cycle, so a pending
  channel is granted within 8N cycles, stage registers a slot long, loop state
  in two RAM macros, armed open-loop updates, mode flags and bit-sync reports
  in a channel RAM, `CH_CFG.OPEN_LOOP` forwarded with each write, coherent
  windows of 1 to 20 ms on a 20-epoch grid that restarts at the bit edge once
  bit sync is reported, pipelined DLL (Robertson envelope), FLL (cross and
  dot) and Costas PLL discriminators through one shared pipelined divider and
  shared pipelined multipliers, carrier-aided DLL, FLL and FLL-assisted PLL filters in physical units with
  four gain profiles, FLL and PLL lock detectors, a narrow-wide power ratio
  C/N0 estimate, FLL-to-PLL handoff and fall-back on loss of lock with an
  interrupt, and the open-loop mode.
- Data extraction: 20-position bit-sync histogram, bit sums aligned to the
  edge, preamble search in both polarities with parity, second-preamble and
  TOW confirmation, navigation-bit records on ring 2, bit and TOW fields in
  measurement records, bit position taken from the epoch number.
- Acquisition engine on its own gated clock: capture from ring history or
  behind the writer with carrier wipe-off, decimation to two samples per chip
  and a 2-bit snapshot of up to 20 ms, 512 complex correlators over a
  half-chip delay line, up to 64 bins with coherent and non-coherent sums,
  per-phase maximum table and a one-pass scan for the peak and second peak,
  threshold test and hand-off to a channel through the host.
- AXI4-Lite registers with unit register ports and a timeout for a unit that
  does not answer, interrupts, counters, and the
  AXI4 write master with three record rings, whose records wait in one shared
  RAM behind staging registers that reach it within three cycles (records of
  one source at least 8 cycles apart, checked by assertions). The per-channel window settings live in two RAM macros, and the
  scheduler reads a channel's settings from them at every pick.
- Power control: clock gates for the lane, acquisition engine, loop engine,
  data extraction, measurement unit and DMA writer, each open only while the
  unit has work; memory sleep in three groups with a wake handshake for host
  accesses; the duty-cycle sequencer with whole-block on, off and settling
  intervals and a guard that keeps every measurement latch in on time;
  propagation of every sleeping channel to the first block after the wake
  (code, carrier and epoch number) by a small serial arithmetic unit; the
  scheduler, sample ring, AGC statistics, host channel windows, the window
  RAM's port, the host's AXI4-Lite front, registers and interrupt status, the
  power controller's registers, counters and sequencer, the front-end port's
  core side, the stream monitor, the rate switch, the DMA writer and the
  measurement latch watch on clock gates opened by each unit's own request, so
  that only synchronizers and three short prescalers stay on the free-running
  clock; one settled-awake level per memory group; per-unit enable-cycle and
  on and off block counters.
- Sample-rate switch: the switch block, the `fe_rate_switch_o` strobe, the dead
  interval timed in core cycles, and the rescale of every channel at the
  switch block (increments in use, the carried copy and the rate-table entry,
  phases advanced over the dead interval, the code generator reloaded), the
  loops' rate constant per channel and the measurement latch moved to the new
  time line, while the channels keep tracking, also when the switch is armed
  during an off interval. `RS_CTRL.STROBED` tells software that the front end
  was told to switch, also after a cancel.
- Tracking settings that take effect at a named prompt boundary (`CH_TRACK`
  with `AT_EPOCH`), so spacing, integration length and profile change while
  every other channel keeps tracking.
- Measurement period changes while the latch runs: both halves of
  `MEAS_PERIOD` are copied together at each latch load or advance, and a
  `MEAS_PERIOD_INT` write waits for its `MEAS_PERIOD_FRAC` write, so no latch
  mixes two periods.

## Building and testing

The test command is `make test`. CI runs `.ci/run`, which checks the tools and
runs `make lint elab test coverage formal mutants`. The top-level testbench is
built once, with coverage counters, and each test runs once for its verdict
and its coverage.

| `.ci/run` on a clean clone | wall time | CPU time (user and system) |
|---|---|---|
| eight cores, revision f1a0c40, no other job on the machine | 27 min 54 s | 168 min |
| six cores (`taskset -c 2-7`), revision 19ee4d9, beside the two-core run, a gate-level build and a layout | 36 min 4 s | 163 min |
| two cores (`taskset -c 0,1`, so `nproc` is 2), revision b2d62bd, with the other six cores loaded | 82 min 42 s | 160 min |

Every run in the table passed: lint and elab clean, `make test` 109 passed
and 0 failed (107 on b2d62bd, before the two stress tests), coverage targets
met (97.9% of lines and 96.2% of branches on 19ee4d9), `make formal` 5
passed, and `make mutants` 29 killed with M01 waived. Revisions b2d62bd and
19ee4d9 differ from f1a0c40 as follows. b2d62bd has neither the proof
checkers of the top-level testbench nor the stress tests, the gate-level
scripts and the layout parts, and 19ee4d9 differs only in documents and a
Makefile comment. An
earlier two-core attempt went red in `make mutants`, because the script took
its job count and wall-clock limit from all the machine's cores rather than
those it may use, so six mutants shared two cores and one test ran past 600 s.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the wrapper build and the full top, waivers in `lint/verilator.vlt` |
| `make elab` | Yosys reads the whole design and fails on a latch outside the clock gate, a combinational loop, or an undriven or multiply driven net, and on loop-engine mailboxes that are not exactly one `fakeram7_64x256` |
| `make test` | every test in `dv/tests.list`: unit testbenches and top-level tests against the C++ reference model, the top-level ones on a coverage-instrumented testbench |
| `make formal` | SymbiYosys jobs under `formal/`: the sample FIFO (bounded, also with its read side behind a clock gate, and covers of the handshake after a one-side reset), the ring reader, the loop-engine grant (the arbiter at 8 and 64 channels, the engine at 4 and 8) and the scheduler pick |
| `make mutants` | the planted faults of `mutants/table.tsv`, each on a copy of the tree, against its catching test |
| `make test-long` | the tests of `dv/tests_long.list` (frame sync over 7 to 20 s of signal, long use-case-4, use-case-5 and rate-switch runs), outside CI |
| `make formal-long` | the sample-FIFO check to depth 58 with either clock at its fastest, with both clocks at their slowest, and from a running FIFO to depth 32 with free clocks (`running`, `running_gated`), and the loop grant proof at 16 channels, outside CI |
| `make uc1` | use case 1 at full length, outside CI |
| `make uc2` | 40 seeded acquisition trials at 40 dB-Hz over 64 bins, 1 ms x 20 dwells, on the engine's own testbench against the model, outside CI |
| `make synth` | ASAP7 synthesis and slow-corner timing of a unit or the top, outside CI (`doc/synthesis.rst`) |
| `make pnr` | the OpenROAD flow to routing for every unit of `msl_top` in turn (or `UNIT=` one, `PNR_UNITS=` a list; the lane goes as its three sub-units), with cells, area, DRC count, unrouted nets, slack at WC and BC, wall time and peak memory, then `make power`, outside CI (`doc/synthesis.rst`) |
| `make power` | use-case-4 dynamic power in OpenSTA `report_power` on the synthesized netlists, every cell pin annotated from SAIF windows of a gate-level `uc4_power` run, continuous against duty-cycled, outside CI (`doc/power.rst`) |
| `make gate-test` | one top-level test (`GATE_TEST`, default `track_4ch`) in Verilator with the synthesized netlists of `GATE_UNITS` (default the glue and every unit) against the reference model, outside CI |
| `make gate-reset` | the synthesized netlist of `GATE_RESET_TOP` (default `msl_top`) in Icarus from unknown state through reset, every named control output known, outside CI |
| `make coverage` | line and branch coverage of the RTL and the cover points from the data that `make test` leaves, against 90% each and the cover-point table of `doc/test_plan.rst` (`doc/coverage.rst`) |

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Verible, a
C++17 compiler, Icarus Verilog 13 for `make gate-reset` and, for `make synth`,
OpenROAD-flow-scripts with the ASAP7 platform in `$FLOW_HOME`. The testbench
takes `+seed=N`; every registered test runs with a fixed seed and
`+verilator+rand+reset+2`.

## Measured results

All figures come from the make target named beside them, run on this
repository. Targets are the requirements' figures.

| figure | target | measured | make target |
|---|---|---|---|
| epoch, measurement and navigation-bit records against the reference model | bit-exact | every record of every passing top-level test bit-exact, loop fields included | `make test` |
| 64 channels at 32 MHz, 450 MHz core | no overrun | 256 records bit-exact, no overrun (`track_64ch`); 448 closed-loop records with the one-code-period update assertion (`loop_64ch`) | `make test` |
| lane enable, 12 channels at 8 MHz complex (use case 4) | at most 3% of core cycles | continuous tracking 1.38% and duty-cycled tracking 0.17% of core cycles from `PWR_COUNT` (`uc4_power`); 1.28% from `LANE_CYCLES` (`lane_duty`) | `make test` |
| duty-cycled against continuous dynamic power, same scenario | below 40% | 39.7% (0.1150 mW duty-cycled against 0.2901 mW continuous) for the netlists simulated as gates: glue, power controller, front-end port, rate switch, sample ring, DMA writer, lane and host. Data extraction, measurement, scheduler, loop engine and acquisition engine ran as RTL and are not counted. OpenSTA `report_power` on the synthesis netlists of revision 9ccc121, every cell pin annotated from SAIF windows of the gate-level `uc4_power` run (100%), off, wake and on windows over one whole period of 44, 1 and 5 blocks; the first run, with 3-block windows scaled to those lengths, gave 50.6%. The counter estimate of `uc4_power` (83.6% to 93.7%) is an estimate only | `make power` |
| duty cycle, 12 channels at 8 MHz complex over several off intervals | records bit-exact, no overrun | 108 epoch and 12 measurement records bit-exact, no overrun, off intervals where the model predicts them, the last records before each off interval written before OFF (`duty_12ch`); bit sync across off intervals that are not whole bits, then four more such gaps, records and navigation bits bit-exact (`nav_duty`); latches at the start, middle and end of the guarded window complete on time (`duty_latch`) | `make test` |
| sample-rate switch 16 to 32 MHz and back with 12 channels tracking, dead intervals of 0, 0.3 and 5 µs | records bit-exact, PLL lock held, latch on time | 948 epoch and 36 measurement records bit-exact over three switches, dead interval measured within 0.56 sample of the truth, all 292 records from two blocks before the first switch in PLL lock and the carrier within 0.046 cycle of the truth (`rs_switch`); prompt epochs spanning block B with the carried rates rescaled (`rs_carried`); a switch armed during an off interval (`rs_off`); latches just before, at and after block B converted to the new time line (`rs_latch`, `rs_latch_floor`) | `make test` |
| use case 5: channels added and dropped, spacing and integration length changed while others track, no pause | untouched channels bit-exact | every record of untouched channels bit-exact, and of changed channels too with `AT_EPOCH`; dropped channels a prefix of the model (`uc5_add_drop`, `uc5_spacing`, `uc5_int_len`, `uc5_mixed`; 5,081 records over 117 commands in `uc5_mixed`) | `make test` |
| sample-to-ring latency, ratios 1.5 to 14 | at most 40 sample clocks plus 10 core clocks | at most 94.1% of the bound (1.372 us against 1.458 us at 32 MHz and ratio 1.5), each figure including up to one register read (`ring_latency`) | `make test` |
| lane cycles per block, next job overlapped | at most 72 | every block within 72 with the ring always granting, checked by `dv/unit/lane` (the count itself is not printed) | `make test` |
| use case 1: four channels at 35 dB-Hz, 1-bit real IF at 40/7 MHz, core at 1.5 times the sample clock, 2 s held after the handoff | PLL lock held with no half-cycle slip against the true carrier; fixed-point code-phase rms within 10% of double precision | every channel in PLL lock from its handoff at 1,501 ms to the end at 3.75 s, largest carrier excursion 0.083 cycle; code-phase rms 0.0190 chip in fixed point against 0.0173 chip in double precision (ratio 1.098 over the four channels); all 14,998 design records bit-exact with the model; on revision 615c822, whose RTL simulates exactly as this revision's (27 min 44 s on a loaded machine) | `make uc1` |
| use case 1 shortened: 150 ms of FLL time, 200 ms held | as above | 1,918 records bit-exact, every channel locked, largest excursion 0.120 cycle, code-phase ratio 1.064 (`uc1_short`) | `make test` |
| cold acquisition, one PRN over 64 bins at 1 ms, 64 channels tracking at 32 MHz | at most 560,000 core cycles from start to done | 528,437 cycles from the START write response to `irq_o` (`ACQ_CYCLES` 528,438) in `acq_cold_64ch`, results and 200 tracking records bit-exact | `make test` |
| acquisition results against the reference model | bit-exact | every result register of the acquisition top-level tests and of `dv/unit/acq_trials`, and the hand-off records of `acq_assist` | `make test` |
| acquisition sums at full scale, 20 ms x 1 and 1 ms x 20 | no sum wraps | peaks of 150,700,176,000 (the bound of the width table, below 2^38) and 7,535,008,800, bit-exact (`acq_full_scale`, `dv/unit/acq_trials`) | `make test` |
| use case 2: 40 seeded trials at 40 dB-Hz | at least 38 of 40 in the right bin within half a chip | 39 of 40 in the right bin within half a chip, 40 of 40 within one bin, every trial bit-exact with the model; the miss (seed 22) is 12 Hz from a bin edge and lands in the neighbouring bin with the right phase; on revision 615c822 (69 min 37 s, two trials at a time) | `make uc2` |
| use case 3: records and navigation bits by DMA, frame sync in both polarities | field for field with the model | 15,799 epoch, 12 measurement and 12 navigation-bit records bit-exact, frame sync in both polarities at bit 646 (`nav_frame`, 7.9 s of signal, 1,180 s of simulation); one channel from bit sync to frame sync in 7.2 s of signal, 7,225 epoch records bit-exact (`nav_frame_short`); frame sync in both polarities reached across off intervals and held through three more gaps of 183 ms, 16,741 epoch, 74 measurement and 21 navigation-bit records bit-exact (`nav_duty_frame`); a false preamble rejected by the 300-bit confirmation, 14,549 epoch and 12 navigation-bit records bit-exact (`nav_false_preamble`, 14.55 s of signal, 1,693 s); 180-degree carrier jumps before and after frame sync, the polarity found afresh, 39,498 epoch and 32 navigation-bit records bit-exact (`nav_slip`, 19.75 s of signal, 2,421 s); every test of `make test-long` on revision 615c822, all nine in parallel in 41 min 56 s on a loaded machine, `uc4_power_long` after the fix of its watchdog budget on adfae23 | `make test-long` |
| long runs of use cases 4 and 5 and of the rate switch | as in their short forms | `uc4_power_long` (reset times of 100 on, 890 off and 10 wake blocks): 254 epoch records bit-exact, lane enabled on 1.38% of cycles continuous and 0.14% duty-cycled; `uc5_mixed_long`: 21,205 epoch records over 84 channel runs and 538 commands; `rs_switch_450` (450 MHz core): 1,236 epoch and 72 measurement records bit-exact over three switches, 580 of 580 design records in PLL lock from the first switch, largest excursion 0.073 cycle; `nav_ring_full`: 5,877 epoch records bit-exact with the epoch ring full; revisions as above | `make test-long` |
| loop-engine grant bound | at most 64 x 8 cycles plus latency | met: a pending channel that is not busy is granted within 8N cycles (512 at 64 channels), because a mailbox read owns the RAM port in the cycle after its grant; proved by k-induction on the arbiter at 8 and 64 channels (`arbiter.sby`) and by PDR with the whole engine, datapath as a 4-stage delay, at 4 and 8 channels (16 in `make formal-long`); record to acknowledgement at most 8N + 64 = 576 cycles, at most 567 seen in the 64-channel unit testbench | `make formal` |
| scheduler pick | oldest eligible block, never an inactive channel | proved by k-induction at 4 channels (depth 8) | `make formal` |
| ring reader | no word used twice or skipped, never past the writer | proved by k-induction at a 16-word ring (depth 12) | `make formal` |
| core clock | 450 MHz (2,220 ps) at the slow corner | met by the whole top, synthesized unit by unit and timed linked in OpenSTA with ideal clocks, on revision d479bd7: 147.2 ps of slack, 739,430 cells and 148,807 µm² (1,022,020 cells before the gating and area changes); the scheduler alone misses its own port budget by 4.9 ps on `pwr_i` to `clk_req_o`, a path that meets in the linked top (`doc/synthesis.rst`) | `make synth` |
| flops on the free-running core clock | at most 100 in the whole design | 52 in the netlist of the linked top on revision d479bd7: front-end port 31, glue 13 (reset synchronizer 2, stall prescaler 8, code-memory arbiter owner 3), host 4, power controller 4; the arbiter's owner has since moved behind its own gate, so 49 counted from the RTL | `make synth` |
| placed and routed units | no negative slack at WC and BC, no DRC violation, every net routed | routed clean (0 DRC, 0 unrouted, setup and hold met at WC and BC): `msl_rate_switch` (11,901 cells, hold 50.1 and 22.7 ps), `msl_fe_port` (9,826 cells, setup 1312.3 and 1440.7 ps, hold 37.0 and 17.7 ps, 148 min, 3.9 GB, revision 615c822), and three parts of the large units, `msl_acq_rotator`, `msl_acq_code_fill` and `msl_sched_power` (1,088 to 2,127 cells). The other units and parts were not routed (`doc/synthesis.rst` lists each with its size) | `make pnr UNIT=...` |
| line and branch coverage of the RTL | 90% each | 97.9% of lines (2,875 of 2,936) and 96.2% of branches (2,481 of 2,579) from the top-level tests of CI on revision 19ee4d9, with the exclusions of `lint/coverage_exclusions`; the cover point `HostWaitsForPort` is hit and `WorstWait` is excluded with its reason (`doc/coverage.rst`) | `make test coverage` |
| mutants | 30 in total, at most two waived | 30 live rows: 29 killed, M01 waived as proven equivalent; M09 and M15 left with the scheduler split and the window RAM, and M38 (host) and M39 (scheduler), drawn in their place, are killed by `dv/unit/host` and `dv/unit/sched` | `make mutants` |
| gated units under events, resets and races | every event taken exactly once, registers right with every gate closed, no lost setting | `gates_regs`, `gates_events`, `gates_stall` (stopped `fe_clk` with every gate closed gives the stream break and its interrupt), `gates_rs` (rate switches with 0.3 and 5 µs dead intervals armed with every gate closed, records bit-exact and PLL lock held), `win_race`, `win_lone` and `loop_worst` (64 channels whose records share a block, a rescale of all 64 at one block and a wake with 64 propagations) pass; 21 tests where two requests meet in one cycle or window (`meet_*`), each against the outcome that `doc/interface.rst` states, and `stall_limit_lowered` (a stall limit written below a running gap), pass, with the per-unit gate assertions of `msl_top` on in every top-level test | `make test` |
| seeded stress of host load, searches, DMA backpressure, duty cycle and rate switches | records and registers against the model, no hang | `stress_host` (ten channels started, stopped and restarted at random, searches with hand-off and aborts, interrupts acknowledged at random, AW/W/B stalls of 2,000 to 12,000 cycles) and `stress_power` (duty-cycle phases and rate switches to 5, 8, 10 and 16 MHz) pass at their CI seed; seeds 1 to 15 of `stress_host` and 1 to 13 of `stress_power` passed on earlier revisions of the tests, and one seed found the `AcqGated` fault in the known issues | `make test` |
| proof properties in simulation | every property of `formal/` also as concurrent SVA in the top-level tests | checkers bound to the sample FIFO, the ring reads, the lane jobs and the loop records (`dv/tb/checkers`), on in every top-level test; the loop grant bound and the one-record rule were RTL assertions already; each checker kind shown failing on a hand-edited copy | `make test` |
| DMA writer with every source at its closest spacing (epoch and navigation records 8 cycles apart, measurement records 7), all three lined up, AXI backpressure, full and disabled rings, error responses and ring syncs | no record lost or duplicated outside the drop rules | every burst and drop matched the ring model, about 135,000 checks per seed on three seeds (`dv/unit/host`, bench `tb_dma_flood`) | `make test` |

## Known issues

Each line is a feature not yet built, a target not met or not measured, or a
weakness found by a test, a proof or by reading the design.

- The power review (`doc/design_review.rst`, rows P1 to P13) left rules for
  software that the hardware does not check: an off interval shorter than 2^15
  code periods and at least two code periods long, searches started in on time
  only, spacings legal at the new rate before a switch, open-loop increments in
  the units of the rate at their epoch, dead intervals below 10 µs, and one
  pending `AT_EPOCH` setting per channel at a time. `RS_CTRL.STROBED` shows a
  strobe for a switch that did not complete (P11), but a core reset clears it,
  so after a core reset during a switch software takes the rate from the clock
  source. A front-end reset in the core cycle after the strobe, or a stall
  that cancels the switch less than three sample clocks before the last old
  sample, can leave `STROBED` clear although the strobe went out.
- Use case 4's power figure (39.7%, target below 40%) covers only the part of
  the design that `make power` can simulate as gates: the glue, power
  controller, front-end port, rate switch, sample ring, DMA writer, lane and
  host. Data extraction, measurement, scheduler, loop engine and acquisition
  engine ran as RTL and are not counted, because Verilator 5.052 stalls for
  more than ten minutes in its inlining step on netlists of 160,000 cells and
  more. In the off interval the largest terms are the front-end port's 32
  free-running synchronizers (17.4 µW) and its 1,708 flops on `fe_clk_i`,
  which keep capturing samples that are thrown away (16.1 µW), and the sample
  ring's macros, whose clock toggles for every packed word (12.0 µW). The
  fakeram Liberty charges every clock edge whether the macro is selected or
  not. The testbench keeps driving noise on `fe_data_i` during off
  intervals, which a switched-off front end would not (3.5 µW).
- The clock requests of the gated units were read against every flop they
  guard. `msl_top` now checks on the free-running clock, in every top-level
  test, that each gated unit sees no event while its gate is shut and that its
  registered outputs hold, and the power sequencer checks that no next-state
  value is lost. Outputs that a unit forms from its inputs are not covered, the
  formal harnesses leave `clk_req_o` open, and the ring unit testbench holds
  the ring awake.
  The RAM wrappers' four-cycle wake check also checks little for the lane,
  loop engine, data extraction, measurement and acquisition memories, whose
  clocks are usually stopped when their memories go to sleep.
- The whole top was synthesized and timed on revision d479bd7. The later
  commits rename constants, add assertions, give the DMA writer's staging
  priority over its fetch and let the acquisition engine's busy flag cover its
  done pulse, add the RAM wrapper's hold register for the macros (one flop
  per bit of the word of every macro-mapped RAM) and bound the clock
  crossings, and were not synthesized again as a whole. The core reset is
  unbuffered until placement, so the top's timing treats it as ideal.
- The loop engine is 96,016 cells against the architecture's estimate of
  about 50,000, after two rounds of reduction (200,375 and 160,072 before).
  The rate table (4,096 flops and two 64-way read multiplexers) stays in
  flops because the scheduler reads it combinationally at its commit. Moving
  it into the channel RAM needs the scheduler to take the entry a cycle later.
  The channel RAM's write queue depth of 4 is argued and asserted, not proved,
  and words of channels that never had a report read as unknown values that
  no output uses.
- The scheduler reads a channel's settings when it commits a pick, up to about
  60 cycles before the lane starts that block, so an `AT_EPOCH` write must be
  answered before the block holding its boundary is picked, not only before it
  starts. Tests write three epochs ahead.
- The DMA writer relies on its sources keeping records of one source at
  least 8 cycles apart (7 for measurement records), which the loop engine's
  one grant per 8-cycle slot gives. Assertions at its inputs check it in every
  test, and its staging is safe down to 5 cycles. Its W channel carries one
  record per 10 cycles at most, so a long run at the closest spacing with a
  slow bus fills the 8-record buffers and drops records (counted in
  `RING_DROPS`). No register shows whether a ring still has bursts in flight,
  which the rule for rewriting `RING_CFG.ENABLE` needs.
- The loop engine takes a lane record only every other cycle (`RecordsApart`
  asserts it). The lane posts at most one record per block, so this holds,
  and the loop unit testbench was changed to post no faster. The engine-level
  grant proofs run with the datapath as a 4-stage delay.
- No duty-cycle gap in the data tests holds a subframe boundary, because that
  needs more than 12 s of signal (`nav_duty`, `nav_duty_frame`).
- The sequencer decides on block numbers, but a few outcomes also depend on
  timing: the measurement latch advancing within a block or two of the
  decision with a guard above about 66,560 samples (the reset guard is now
  67,584), a search or switch ending during a postponement, and entry to OFF
  after the writer has already reached `Bon`. Records do not depend on them.
- The reset loop profile (1 ms windows, FLL of about 10 Hz) does not hold PLL
  lock at 35 dB-Hz with 1-bit samples in the model, because the FLL hands over
  several hertz of error, more than the PLL's lock-in range. Use case 1
  programs its own profile (`doc/test_plan.rst`).
- The use-case-1 code-phase figure is judged on the rms over the four channels
  together. Per channel the fixed-to-double ratio over 2 s ranges from 0.87 to
  1.49, because a 1 Hz DLL gives few independent errors in that time, and the
  pooled ratio of 1.098 is close to its limit of 1.1.
- The C/N0 field of the epoch record carries the smoothed narrow-wide power
  ratio (units of 2^-10), and software converts it to dB-Hz with the formula
  in `doc/numerics.rst`.
- `loop_restart` stops a channel while its last block may be in the lane or
  its record in the loop engine and accepts either outcome. Whether a stop met
  a record inside the loop engine is not observed.
- With 500 Hz bins and 1 ms coherent sums a Doppler near a bin edge goes to the
  neighbouring bin a few percent of the time, so the use-case-2 result of 39
  of 40 has a margin of one trial.
- An abort of an acquisition that arrives after the hand-off has been offered
  is ignored, as specified. The capture compares the low 32 bits of the word
  index, so a snapshot start more than about 1,070 s ahead of the writer is
  not supported.
- Data extraction follows one frame-sync candidate at a time, and a gap of
  6,000 epochs or more drops frame sync.
- Frame sync needs at least 7 s of signal, 20 to 40 minutes of simulation
  each, so the frame-sync tests are in `make test-long`, outside CI.
  `nav_bits`, `nav_duty` and `nav_resets` run in CI, and `nav_ring_full`
  moved to `make test-long` because shorter CI tests reach its case
  (`doc/test_plan.rst`). `make uc1`, `make uc2` and `make test-long` ran on
  revision 615c822. Later revisions change the RTL only in the macro build of
  the RAM wrapper, which simulation does not compile, and change the
  testbench (proof checkers, new tests). On 615c822 `uc4_power_long` tripped
  its own watchdog 0.4 block before the first record after a 890-block off
  interval, because the budget left out the stream gaps of the driver and
  allowed too little for the epochs either side of the interval. The budget
  is fixed in the test, and it passes on adfae23.
- `make pnr` does not pass. Routed clean: `msl_rate_switch`, `msl_fe_port`
  and three small parts (`msl_acq_rotator`, `msl_acq_code_fill`,
  `msl_sched_power`). Not routed: `msl_pwr`, `msl_dma_writer`, `msl_meas`,
  `msl_data`, `msl_host`, the lane's three parts, and the other parts of
  the scheduler (at 32 channels where needed), loop engine and acquisition
  engine (`msl_acq_corr` at 32 correlators). `msl_sample_ring` stopped in
  detailed routing on an earlier run. The routed units took 29 to 148
  minutes each at the machine's load, so one unit at a time leaves most of
  them for later. Some logic is in no part: the top levels of the three
  large units, `msl_sched_store` and the loop datapath's delay rings.
- The clock crossings are now bounded to one core period without the clock
  latencies instead of cut (`syn/constraint.sdc`). `msl_fe_port` was routed
  while they were still cut, and no synthesis has been timed with the bound
  in the linked top.
- A fakeram macro drives its read word only in the cycle after the read: a
  write loads the old word and a cycle without select leaves the output
  unknown. The RAM wrapper's macro build relied on the word holding, which
  the DMA writer's W beats and the acquisition search need, so the netlists
  of every synthesis before revision c338482 could send wrong record data.
  The wrapper now holds the word in a register of its own, and the DMA
  benches run on the macro build with models that behave like the macros.
  No synthesis, layout or gate-level run has been made since that change.
- `make gate-reset` passes on the whole top (glue and twelve unit netlists of
  an older synthesis, revision acdb58c, before the hold register above) in
  Icarus: 12 named control outputs known from the last reset cycle to 256
  cycles after release. `make gate-test` has not run to the end on the whole
  top: Verilator's conversion of the flattened whole top used 10 minutes of
  CPU and 5.4 GB (44 minutes of wall time at low priority on a loaded
  machine) and was stopped unfinished. `track_4ch` passes with the glue,
  rate switch and power controller as flattened netlists, and the groups of the power run passed before the cell
  models were rewritten, which they have not been run with since. A gate-level
  run with the old netlists needs the macro models of before the wrapper
  change, because those netlists lack the hold register.
- Coverage is measured from the top-level tests only. The unit testbenches
  build their own models without counters, and the frame-sync paths of data
  extraction are reached only by `make test-long`. Several clamp arms of the
  loop filter, lock and window functions show no hits and are not excluded.
- The sample-FIFO check is bounded, not a proof. From reset with free clocks,
  a one-side reset's handshake first ends at step 53 (read side) and 61 (write
  side), deeper than `make formal` reaches (depth 48). `make formal-long`
  starts from any running state instead, with one reset of either side at any
  time, and holds every property to depth 32 (`running`, `running_gated`,
  about 35 minutes each), which covers the whole handshake when the reset
  comes early in the window. That rests on every such start state being
  reachable. No upper bound on the handshake length was found, and skew
  between the bits of a crossing vector is not modelled.
- Period writes while the latch runs are checked against the rule of
  `doc/interface.rst` in the unit testbench `tb_msl_meas_switch` only (between
  advances, in the advance cycle, with a lone `MEAS_PERIOD_INT`, and a load
  with the hold set). No top-level test writes the period while
  `MEAS_CTRL.ENABLE` is set.
- The proof properties run as bound checkers in every top-level test
  (`dv/tb/checkers`). Some were shown failing only on hand-edited copies of a
  few of them (`doc/test_plan.rst`), and the scheduler's wait for a block still
  in the lane and the loop rule for a stopping channel with records in flight
  are not stressed by any test: removing either went undetected.
- The scheduler's earliest-deadline pick is proved at 4 channels only. At 64
  channels it rests on simulation. A channel that becomes eligible within the
  four-cycle tree latency is outside the proved ordering, and a cover in
  `formal/sched` shows that a younger channel can then win. Whether such a
  channel is still served before its block is overrun depends on the lane load
  and is checked only in simulation (`doc/test_plan.rst`).
- `stress_host` on seed 8, on one revision of the test, had the acquisition
  engine's gate shut while an event reached it (`AcqGated` in `msl_top`):
  a search with hand-off to a running channel, aborted about 13,000 cycles
  after START while its snapshot was being captured, with DMA backpressure.
  The cause has not been found. The test's timing has moved since, so the
  seed no longer reaches the case.
- Starts near an off interval (`doc/power.rst`) are checked at the top level
  only by `duty_start_wake_end` and `duty_start_off_early` at their CI seed,
  and the stress tests keep clear of them. A propagation in ON whose wake
  block moves before its answer (a start inside the last interval taken just
  as the next one is decided) is dropped and redone in the next WAKE, which
  no test reaches.
- A read of the whole RTL for release found faults not yet fixed in this
  revision: `msl_top` still past 600 lines of logic (649 non-blank lines that
  are not only a comment, with most unit interfaces already in packed
  structs), and record images packed by bit positions. Re-enabling a ring
  while bursts are in flight inflates its write index, and a unit that never
  answers a register request hangs the host port (its 15-cycle bound is a
  simulation assertion only).
- Control and data labels of the mutants come from signal names, so some are
  rough. M01 is waived as equivalent on a Yosys `equiv_induct` proof whose
  script is not committed. One row is kept for power control.
- When the core leaves reset before the front end, the FIFO clear handshake
  takes two rounds, and a few samples are counted as lost at power-up and
  after resets. No sample is delivered out of its stream.
- The static-field and code-memory checks of the host port are registered, so
  a channel that has only just become idle can be refused once.
- The reference model decides whether a start is overrun from the writer's
  position at the start, but it takes the lane to keep up with every channel.
  An overrun of a running channel through lane load depends on scheduling and
  is not modeled. `overrun_load` checks such overruns only by their status
  bits and by records that are a prefix of the model's. Most top-level tests
  pause the samples before host actions. The use-case-5 tests and the starts
  of `overrun` and `stream_gap` are the ones that race host writes against the
  lane while samples flow.
- The lane matches the latch sample on the low 32 bits of the block number,
  and the measurement unit offers a latch only while it lies within 2^26
  blocks ahead of the writer. No test reaches a 38-hour sample index to show
  the aliasing cannot happen.
- `ring_latency` sees a word become readable only through `SAMPLE_INDEX`
  reads, so each latency it reports is an upper bound that includes up to one
  register read. It runs with a sample on every sample clock, because with gaps
  the delay line waits for samples and the bound does not apply.
- The `prn_sweep` check that a present PRN has eight times the prompt power of
  an absent one has only about 1.5 times of headroom on the seeds tried.
