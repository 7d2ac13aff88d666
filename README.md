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
- AXI4-Lite registers, interrupts, counters, and the AXI4 write master with
  three record rings.

## Building and testing

The test command is `make test`. CI runs `.ci/run`, which checks the tools and
runs `make lint elab test formal`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the wrapper build and the full top, waivers in `lint/verilator.vlt` |
| `make elab` | Yosys reads the whole design and fails on a latch outside the clock gate, a combinational loop, or an undriven or multiply driven net |
| `make test` | every test in `dv/tests.list`: unit testbenches and top-level tests against the C++ reference model |
| `make formal` | SymbiYosys proofs under `formal/` |
| `make mutants` | the mutation table in `mutants/`, outside CI |
| `make synth` | ASAP7 synthesis and timing of a unit, outside CI |

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Verible and a
C++17 compiler. The testbench takes `+seed=N`; every registered test runs with
a fixed seed and `+verilator+rand+reset+2`.

## Measured results

All figures come from the make target named beside them, run on this
repository. Targets are the requirements' figures.

| figure | target | measured | make target |
|---|---|---|---|
| epoch and measurement records against the reference model | bit-exact | every record of every top-level test bit-exact | `make test` |
| 64 channels at 32 MHz, 450 MHz core | no overrun | 256 records bit-exact, no overrun (`track_64ch`) | `make test` |
| lane enable, 12 channels at 8 MHz complex | at most 3% of core cycles | 1.28% (16,700 of 1,302,846 cycles, `lane_duty`) | `make test` |
| lane cycles per block, next job overlapped | at most 72 | 69 with the ring always granting (`dv/unit/lane`) | `make test` |
| loop-engine grant bound | at most 64 x 8 cycles plus latency | proved at 4 channels: every pending channel granted within 20 cycles, never two grants of one channel in flight | `make formal` |
| ring reader | no word used twice or skipped, never past the writer | proved by k-induction at a 16-word ring (depth 12) | `make formal` |
| core clock | 450 MHz (2,220 ps) at the slow corner | every unit and the flat top meet after synthesis with ideal clocks, worst slack 41 ps in the lane; the lane placed and globally routed misses by 57.8 ps | `make synth`, `make pnr UNIT=msl_corr_lane` |
| mutants | 30 in total, at most two waived | 25 live rows of the built units: 24 killed, 1 waived as proven equivalent | `make mutants` |

Not measured, because the units are not built: PLL lock at 35 dB-Hz and the
code-phase error against the double-precision model, cold acquisition in
560,000 cycles and the 40 acquisition trials, navigation-bit records and frame
sync, and duty-cycled power below 40% of continuous.

## Known issues

KNOWN_ISSUES
