# Mesolite-GNSS

Mesolite-GNSS is a GPS L1 C/A baseband block in SystemVerilog for always-on
positioning in wearables. Samples from any L1 front end are written once into a
2 ms ring in SRAM, and a single correlator lane, 16 samples per core cycle,
works through the ring one 1,024-sample block at a time for whichever of 64
channels has the earliest deadline. A shared loop engine acknowledges each 1 ms
epoch and owns the NCO rate table, and epoch and measurement records reach
system memory through an AXI4 write master. The core clock is 450 MHz on ASAP7.

```
 fe_clk                    core_clk (450 MHz)
+-----------+  async   +---------+  word/cycle  +-----------+   16 samples/cycle   +------------+
| front-end |==FIFO===>| sample  |=============>| scheduler |======== job ========>| correlator |
|   port    |  72-bit  |  ring   |              | contexts  |<==== write-back =====|    lane    |
+-----------+          +---------+              +-----------+                      +-----+------+
 blanking, packing      time base, AGC,              ^ start, ack                        | epoch
                        stream monitor          +----+--------+   latch slots  +------+  | records
                                                | loop engine |<---------------| meas |<-+
                                                | rate table  |--------------->+------+
                                                +------+------+   marked records    |
                                                       | epoch records              | measurement records
                                                       v                            v
                        +-------------------------------------------------------------------+
                        | host port: AXI4-Lite registers, irq_o | DMA writer: AXI4, 3 rings  |
                        +-------------------------------------------------------------------+
```

The specification is in `doc/`: `interface.rst` (ports, registers, records,
resets), `numerics.rst` (every number the tracking path computes),
`navigation.rst` (bit sync, frame sync and navigation-bit records),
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
- Loop-engine framework: mailboxes, round-robin grant, start arithmetic,
  open-loop rates. Measurement unit with latch sequence and record join.
- Data extraction: 20-position bit-sync histogram, bit sums aligned to the
  edge, preamble search in both polarities with parity, second-preamble and
  TOW confirmation, navigation-bit records on ring 2, bit position taken from
  the epoch number across skipped epochs.
- AXI4-Lite registers, interrupts, counters, and the AXI4 write master with
  three record rings.

## Building and testing

The test command is `make test`. CI runs `.ci/run`, which checks the tools and
runs `make lint elab test formal mutants`. On an eight-core machine the whole
run takes about 20 minutes, most of it in `make test` and `make mutants`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the wrapper build and the full top, waivers in `lint/verilator.vlt` |
| `make elab` | Yosys reads the whole design and fails on a latch outside the clock gate, a combinational loop, or an undriven or multiply driven net |
| `make test` | every test in `dv/tests.list`: unit testbenches and top-level tests against the C++ reference model |
| `make formal` | SymbiYosys proofs under `formal/`: the sample FIFO (bounded), the ring reader and the loop-engine grant |
| `make mutants` | the planted faults of `mutants/table.tsv`, each on a copy of the tree, against its catching test |
| `make synth` | ASAP7 synthesis and slow-corner timing of a unit or the top, outside CI (`doc/synthesis.rst`) |
| `make pnr` | the OpenROAD flow for one unit, outside CI |
| `make coverage` | line and branch coverage from the top-level tests, outside CI |
| `make test-long` | the frame-sync tests of `dv/tests_long.list` (8 to 20 s of signal each), outside CI |

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Verible, a
C++17 compiler and, for `make synth`, OpenROAD-flow-scripts with the ASAP7
platform in `$FLOW_HOME`. The testbench takes `+seed=N`; every registered test runs with
a fixed seed and `+verilator+rand+reset+2`.

## Measured results

All figures come from the make target named beside them, run on this
repository. Targets are the requirements' figures.

| figure | target | measured | make target |
|---|---|---|---|
| epoch and measurement records against the reference model | bit-exact | every record of every top-level test bit-exact | `make test` |
| 64 channels at 32 MHz, 450 MHz core | no overrun | 256 records bit-exact, no overrun (`track_64ch`) | `make test` |
| lane enable, 12 channels at 8 MHz complex | at most 3% of core cycles | 1.28% (16,700 of 1,302,846 cycles, `lane_duty`) | `make test` |
| sample-to-ring latency, ratios 1.5 to 14 | at most 40 sample clocks plus 10 core clocks | at most 94.1% of the bound (1.372 us against 1.458 us at 32 MHz and ratio 1.5), each figure including up to one register read (`ring_latency`) | `make test` |
| lane cycles per block, next job overlapped | at most 72 | every block within 72 with the ring always granting, checked by `dv/unit/lane` (the count itself is not printed) | `make test` |
| loop-engine grant bound | at most 64 x 8 cycles plus latency | proved at 4 channels: every pending channel granted within 20 cycles, never two grants of one channel in flight | `make formal` |
| ring reader | no word used twice or skipped, never past the writer | proved by k-induction at a 16-word ring (depth 12) | `make formal` |
| core clock | 450 MHz (2,220 ps) at the slow corner | every unit meets after synthesis with ideal clocks; the lane has 397.1 ps since its sum stage was split. Before that split the flat top met with 41 ps and the placed and globally routed lane missed by 57.8 ps; neither has been run again | `make synth`, `make pnr UNIT=msl_corr_lane` |
| line and branch coverage of the RTL | 90% each | 96.2% of lines and 94.8% of branches from the top-level tests alone (`doc/coverage.rst`) | `make coverage` |
| mutants | 30 in total, at most two waived | 25 live rows of the built units: 24 killed, 1 waived as proven equivalent | `make mutants` |

Not measured, because the units are not built: PLL lock at 35 dB-Hz and the
code-phase error against the double-precision model, cold acquisition in
560,000 cycles and the 40 acquisition trials, navigation-bit records and frame
sync, and duty-cycled power below 40% of continuous.

## Known issues

Each line is a feature not yet built, a target not met or not measured, or a
weakness found by a test, a proof or by reading the design.

- Acquisition, the loop discriminators and filters (DLL, FLL, PLL, lock
  detectors, C/N0), power control beyond the lane clock gate
  (per-unit clock enables, SRAM sleep, duty-cycle sequencer), the sample-rate
  switch and the propagation and rescale commands are not built. Their
  registers answer SLVERR, `fe_rate_switch_o` is never asserted, and epoch
  records carry loop mode 0, lock 0 and C/N0 0. The rules they must follow are in `doc/architecture.rst` and
  their cases in `doc/test_plan.rst`.
- Not measured, since those units are missing: PLL lock for two seconds at
  35 dB-Hz, fixed-point code-phase error within 10% of the double-precision
  model, cold acquisition in 560,000 cycles, 95% of 40 acquisition trials,
  and duty-cycled power below 40% of continuous.
- The data-extraction tests compare every epoch record, and the lane's early
  sum is wrong when an epoch starts on the first sample of a block (channel
  37 of `nav_bits`, epochs 471 and 472), so `nav_bits`, `nav_ring_full` and
  `nav_frame` fail on those early sums until the lane fix is merged. With it
  they pass, as do `nav_resets` and `nav_false_preamble`. `nav_slip` (20 s of
  signal) has not been run to the end. Its model side is covered by the
  data-extraction model's self-test.
- The bit-sync report of data extraction is not yet taken by the loop engine,
  so coherent windows do not restart at bit edges. Skipped epochs and loss of
  lock reach data extraction only in its unit test, because the duty-cycle
  sequencer and the loop filters that produce them are not built.
- The lane missed 450 MHz after placement and global routing by 57.8 ps at the
  slow corner (`make pnr UNIT=msl_corr_lane`, stopped after timing repair on
  global routes). Its sum stage has since been split, which raised its
  synthesis slack from 56 ps to 397 ps, but placement has not been run again.
  No unit has been detail routed, so there is no DRC count and no routed setup
  or hold figure at either corner.
- `make pnr` has not been run to the end for any unit, the power run from VCD
  windows does not exist, and the synthesized netlist has not been simulated
  from unknown state in Icarus.
- Coverage is measured from the top-level tests only, by `make coverage`,
  which is not yet part of CI. It joins CI when every unit runs at the top
  level. The cover point for a same-address read and write of the flop RAM is
  never hit.
- The sample-FIFO proof is bounded at depth 48. It covers the first clear
  handshake and a reset in the middle of a handshake at fast clock ratios, but
  not a complete handshake started by a reset of one side, nor any complete
  handshake with both clocks at their slowest. A full proof was not reached.
- The loop-engine grant bound is proved at 4 channels only. At 64 channels the
  bound rests on the argument in `doc/design/loop.rst` and on simulation, which
  saw at most 136 cycles from record to acknowledgement.
- The scheduler's earliest-deadline pick has simulation assertions but no
  proof.
- 25 of the 30 mutants are drawn. Five are kept for the units not yet built.
  Control and data labels come from signal names, so some are rough. M01 is
  waived as equivalent on a Yosys `equiv_induct` proof whose script is not
  committed.
- When the core leaves reset before the front end, the FIFO clear handshake
  takes two rounds, and a few samples are counted as lost at power-up and
  after resets. No sample is delivered out of its stream.
- The static-field and code-memory checks of the host port are registered, so
  a channel that has only just become idle can be refused once.
- The reference model decides whether a start is overrun from the writer's
  position at the start, but it takes the lane to keep up with every channel.
  An overrun of a running channel through lane load depends on scheduling and
  is not modeled. `overrun_load` checks such overruns only by their status
  bits and by records that are a prefix of the model's. Top-level tests pause
  the samples before most host actions, so host writes racing the lane are
  stressed only by the starts that `overrun` and `stream_gap` make while
  samples flow.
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
