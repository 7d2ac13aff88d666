Results and known issues
========================

This page keeps every measured figure of the block in full, the make targets
that produce them, the CI timing runs and the known issues with their
reasons. The README gives each of them in one line.

Make targets and CI
-------------------

The test command is ``make test``. CI runs ``.ci/run``, which checks the tools and
runs ``make lint elab test coverage formal mutants``. The top-level testbench is
built once, with coverage counters, and each test runs once for its verdict
and its coverage.

.. list-table::
   :header-rows: 1

   * - ``.ci/run`` on a clean clone
     - wall time
     - CPU time (user and system)
   * - eight cores, revision 1342df1, beside ``make uc1``, ``make uc2`` and ``make test-long`` at the lowest priority
     - 18 min 14 s
     - 105 min
   * - eight cores, revision f1a0c40, no other job on the machine
     - 27 min 54 s
     - 168 min
   * - six cores (``taskset -c 2-7``), revision 19ee4d9, beside the two-core run, a gate-level build and a layout
     - 36 min 4 s
     - 163 min
   * - two cores (``taskset -c 0,1``, so ``nproc`` is 2), revision b2d62bd, with the other six cores loaded
     - 82 min 42 s
     - 160 min


Every run in the table passed. On 1342df1: lint and elab clean, ``make test``
116 passed and 0 failed, coverage 97.8% of lines (2,998 of 3,066) and 96.0%
of branches (2,503 of 2,606), ``make formal`` 5 passed, and ``make mutants`` 29
killed with M01 waived. On the older runs: lint and elab clean, ``make test`` 109 passed
and 0 failed (107 on b2d62bd, before the two stress tests), coverage targets
met (97.9% of lines and 96.2% of branches on 19ee4d9), ``make formal`` 5
passed, and ``make mutants`` 29 killed with M01 waived. Revisions b2d62bd and
19ee4d9 differ from f1a0c40 as follows. b2d62bd has neither the proof
checkers of the top-level testbench nor the stress tests, the gate-level
scripts and the layout parts, and 19ee4d9 differs only in documents and a
Makefile comment. An
earlier two-core attempt went red in ``make mutants``, because the script took
its job count and wall-clock limit from all the machine's cores rather than
those it may use, so six mutants shared two cores and one test ran past 600 s.

.. list-table::
   :header-rows: 1

   * - target
     - what it does
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the wrapper build and the full top, waivers in ``lint/verilator.vlt``
   * - ``make elab``
     - Yosys reads the whole design and fails on a latch outside the clock gate, a combinational loop, or an undriven or multiply driven net, and on loop-engine mailboxes that are not exactly one ``fakeram7_64x256``
   * - ``make test``
     - every test in ``dv/tests.list``: unit testbenches and top-level tests against the C++ reference model, the top-level ones on a coverage-instrumented testbench
   * - ``make formal``
     - SymbiYosys jobs under ``formal/``: the sample FIFO (bounded, also with its read side behind a clock gate, and covers of the handshake after a one-side reset), the ring reader, the loop-engine grant (the arbiter at 8 and 64 channels, the engine at 4 and 8) and the scheduler pick
   * - ``make mutants``
     - the planted faults of ``mutants/table.tsv``, each on a copy of the tree, against its catching test
   * - ``make test-long``
     - the tests of ``dv/tests_long.list`` (frame sync over 7 to 20 s of signal, long use-case-4, use-case-5 and rate-switch runs), outside CI
   * - ``make formal-long``
     - the sample-FIFO check to depth 58 with either clock at its fastest, with both clocks at their slowest, and from a running FIFO to depth 32 with free clocks (``running``, ``running_gated``), and the loop grant proof at 16 channels, outside CI
   * - ``make uc1``
     - use case 1 at full length, outside CI
   * - ``make uc2``
     - 40 seeded acquisition trials at 40 dB-Hz over 64 bins and 1 ms coherent, 20 dwells (``UC2_DWELLS=1`` for the search that fits the cycle budget), on the engine's own testbench against the model, with each trial's cycles from START to done, outside CI
   * - ``make synth``
     - ASAP7 synthesis and slow-corner timing of a unit or the top, failing on negative slack in the clock-crossing bound, outside CI (``doc/synthesis.rst``)
   * - ``make pnr``
     - the OpenROAD flow to routing for every unit of ``msl_top`` in turn (or ``UNIT=`` one, ``PNR_UNITS=`` a list; the lane goes as its three sub-units), with cells, area, DRC count, unrouted nets, slack at WC and BC, wall time and peak memory, then ``make power``, outside CI (``doc/synthesis.rst``)
   * - ``make power``
     - use-case-4 dynamic power in OpenSTA ``report_power`` on the synthesized netlists, every cell pin annotated from SAIF windows of a gate-level ``uc4_power`` run, continuous against duty-cycled, failing unless the ratio is below 40% with every unit simulated as gates, outside CI (``doc/power.rst``)
   * - ``make gate-test``
     - one top-level test (``GATE_TEST``, default ``track_4ch``) in Verilator with the synthesized netlists of ``GATE_UNITS`` (default the glue and every unit) against the reference model, outside CI
   * - ``make gate-reset``
     - the synthesized netlist of ``GATE_RESET_TOP`` (default ``msl_top``) in Icarus from unknown state through reset, every named control output known, outside CI
   * - ``make coverage``
     - line and branch coverage of the RTL and the cover points from the data that ``make test`` leaves, against 90% each and the cover-point table of ``doc/test_plan.rst`` (``doc/coverage.rst``)


Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Verible, a
C++17 compiler, Icarus Verilog 13 for ``make gate-reset`` and, for ``make synth``,
OpenROAD-flow-scripts with the ASAP7 platform in ``$FLOW_HOME``. The testbench
takes ``+seed=N``; every registered test runs with a fixed seed and
``+verilator+rand+reset+2``.

Measured results
----------------

Every figure comes from the make target named beside it, run on this
repository. The targets are the requirements' figures.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
     - make target
   * - epoch, measurement and navigation-bit records against the reference model
     - bit-exact
     - every record of every passing top-level test bit-exact, loop fields included
     - ``make test``
   * - 64 channels at 32 MHz, 450 MHz core
     - no overrun
     - 256 records bit-exact, no overrun (``track_64ch``); 448 closed-loop records with the one-code-period update assertion (``loop_64ch``)
     - ``make test``
   * - lane enable, 12 channels at 8 MHz complex (use case 4)
     - at most 3% of core cycles
     - continuous tracking 1.38% and duty-cycled tracking 0.17% of core cycles from ``PWR_COUNT`` (``uc4_power``); 1.28% from ``LANE_CYCLES`` (``lane_duty``)
     - ``make test``
   * - duty-cycled against continuous dynamic power, same scenario
     - below 40%
     - not met, no figure for the whole design, and ``make power`` fails because five units ran as RTL. Best figure: 39.5% (0.1182 mW duty-cycled against 0.2993 mW continuous) for the netlists simulated as gates, which are the glue, power controller, front-end port, rate switch, sample ring, DMA writer, lane and host. Data extraction, measurement, scheduler, loop engine and acquisition engine are not counted. OpenSTA ``report_power`` on the synthesis netlists of revision a5e095c, every cell pin annotated from SAIF windows of the gate-level ``uc4_power`` run (100%), off, wake and on windows over one whole period of 44, 1 and 5 blocks; on revision a5e095c (about 20 min beside two layouts). The counter estimate of ``uc4_power`` (83.6% to 93.7%) is an estimate only
     - ``make power``
   * - duty cycle, 12 channels at 8 MHz complex over several off intervals
     - records bit-exact, no overrun
     - 108 epoch and 12 measurement records bit-exact, no overrun, off intervals where the model predicts them, the last records before each off interval written before OFF (``duty_12ch``); bit sync across off intervals that are not whole bits, then four more such gaps, records and navigation bits bit-exact (``nav_duty``); latches at the start, middle and end of the guarded window complete on time (``duty_latch``)
     - ``make test``
   * - sample-rate switch 16 to 32 MHz and back with 12 channels tracking, dead intervals of 0, 0.3 and 5 µs
     - records bit-exact, PLL lock held, latch on time
     - 948 epoch and 36 measurement records bit-exact over three switches, dead interval measured within 0.56 sample of the truth, all 292 records from two blocks before the first switch in PLL lock and the carrier within 0.046 cycle of the truth (``rs_switch``); prompt epochs spanning block B with the carried rates rescaled (``rs_carried``); a switch armed during an off interval (``rs_off``); latches just before, at and after block B converted to the new time line (``rs_latch``, ``rs_latch_floor``)
     - ``make test``
   * - use case 5: channels added and dropped, spacing and integration length changed while others track, no pause
     - untouched channels bit-exact
     - every record of untouched channels bit-exact, and of changed channels too with ``AT_EPOCH``; dropped channels a prefix of the model (``uc5_add_drop``, ``uc5_spacing``, ``uc5_int_len``, ``uc5_mixed``; 5,081 records over 117 commands in ``uc5_mixed``)
     - ``make test``
   * - sample-to-ring latency, ratios 1.5 to 14
     - at most 40 sample clocks plus 10 core clocks
     - at most 94.1% of the bound (1.372 us against 1.458 us at 32 MHz and ratio 1.5), each figure including up to one register read (``ring_latency``)
     - ``make test``
   * - lane cycles per block, next job overlapped
     - at most 72
     - every block within 72 with the ring always granting, checked by ``dv/unit/lane`` (the count itself is not printed)
     - ``make test``
   * - use case 1: four channels at 35 dB-Hz, 1-bit real IF at 40/7 MHz, core at 1.5 times the sample clock, 2 s held after the handoff
     - PLL lock held with no half-cycle slip against the true carrier; fixed-point code-phase rms within 10% of double precision
     - every channel in PLL lock from its handoff at 1,501 ms to the end at 3.75 s, largest carrier excursion 0.083 cycle; code-phase rms 0.0190 chip in fixed point against 0.0173 chip in double precision (ratio 1.098 over the four channels); all 14,998 design records bit-exact with the model; on revision 1342df1 (24 min 15 s at the lowest priority beside CI and the other long runs)
     - ``make uc1``
   * - use case 1 shortened: 150 ms of FLL time, 200 ms held
     - as above
     - 1,918 records bit-exact, every channel locked, largest excursion 0.120 cycle, code-phase ratio 1.064 (``uc1_short``)
     - ``make test``
   * - cold acquisition, one PRN over 64 bins at 1 ms, 64 channels tracking at 32 MHz
     - at most 560,000 core cycles from start to done
     - 528,437 cycles at 1 ms x 1 dwell from the START write response to ``irq_o`` (``ACQ_CYCLES`` 528,438) in ``acq_cold_64ch``, results and 200 tracking records bit-exact
     - ``make test``
   * - acquisition results against the reference model
     - bit-exact
     - every result register of the acquisition top-level tests and of ``dv/unit/acq_trials``, and the hand-off records of ``acq_assist``
     - ``make test``
   * - acquisition sums at full scale, 20 ms x 1 and 1 ms x 20
     - no sum wraps
     - peaks of 150,700,176,000 (the bound of the width table, below 2^38) and 7,535,008,800, bit-exact (``acq_full_scale``, ``dv/unit/acq_trials``)
     - ``make test``
   * - use case 2 with the search that fits the cycle budget: 40 seeded trials at 40 dB-Hz, 64 bins at 1 ms x 1 dwell
     - at least 38 of 40 in the right bin within half a chip
     - not met: 4 of 40 in the right bin within half a chip (seeds 18, 19, 22 and 32), 5 of 40 within one bin, every trial bit-exact with the model, 527,097 cycles from the START write to ``done_o`` in every trial; on revision 6f77ba6
     - ``make uc2 UC2_DWELLS=1``
   * - use case 2 with the search that reaches the detection rate: one PRN over 64 bins at 1 ms x 20 dwells
     - at most 560,000 core cycles from start to done
     - not met: 10,514,182 cycles from the START write to ``done_o`` in every trial; 39 of 40 in the right bin within half a chip, 40 of 40 within one bin, every trial bit-exact with the model, the miss (seed 22) 12 Hz from a bin edge and in the neighbouring bin with the right phase; on revision 7f9c252 (19 min 57 s, three trials at a time)
     - ``make uc2``
   * - use case 3: records and navigation bits by DMA, frame sync in both polarities
     - field for field with the model
     - 15,799 epoch, 12 measurement and 12 navigation-bit records bit-exact, frame sync in both polarities at bit 646 (``nav_frame``, 7.9 s of signal, 1,664 s of simulation); one channel from bit sync to frame sync in 7.2 s of signal, 7,225 epoch records bit-exact (``nav_frame_short``, with 15 measurement and 6 navigation-bit records); frame sync in both polarities reached across off intervals and held through three more gaps of 183 ms, 16,741 epoch, 74 measurement and 21 navigation-bit records bit-exact (``nav_duty_frame``); a false preamble rejected by the 300-bit confirmation, 14,549 epoch and 12 navigation-bit records bit-exact (``nav_false_preamble``, 14.55 s of signal, 2,043 s); 180-degree carrier jumps before and after frame sync, the polarity found afresh, 39,498 epoch and 32 navigation-bit records bit-exact (``nav_slip``, 19.75 s of signal, 2,557 s); every test of ``make test-long`` on revision 1342df1, all nine in parallel in 44 min 10 s at the lowest priority beside CI, ``make uc1`` and ``make uc2``
     - ``make test-long``
   * - long runs of use cases 4 and 5 and of the rate switch
     - as in their short forms
     - ``uc4_power_long`` (reset times of 100 on, 890 off and 10 wake blocks): 254 epoch records bit-exact, lane enabled on 1.38% of cycles continuous and 0.14% duty-cycled; ``uc5_mixed_long``: 21,205 epoch records over 84 channel runs and 538 commands; ``rs_switch_450`` (450 MHz core): 1,236 epoch and 72 measurement records bit-exact over three switches, 580 of 580 design records in PLL lock from the first switch, largest excursion 0.073 cycle; ``nav_ring_full``: 5,877 epoch records bit-exact with the epoch ring full; on revision 1342df1
     - ``make test-long``
   * - loop-engine grant bound
     - at most 64 x 8 cycles plus latency
     - met: a pending channel that is not busy is granted within 8N cycles (512 at 64 channels), because a mailbox read owns the RAM port in the cycle after its grant; proved by k-induction on the arbiter at 8 and 64 channels (``arbiter.sby``) and by PDR with the whole engine, datapath as a 4-stage delay, at 4 and 8 channels (16 in ``make formal-long``); record to acknowledgement at most 8N + 64 = 576 cycles, at most 567 seen in the 64-channel unit testbench
     - ``make formal``
   * - scheduler pick
     - oldest eligible block, never an inactive channel
     - proved by k-induction at 4 channels (depth 8)
     - ``make formal``
   * - ring reader
     - no word used twice or skipped, never past the writer
     - proved by k-induction at a 16-word ring (depth 12)
     - ``make formal``
   * - core clock
     - 450 MHz (2,220 ps) at the slow corner
     - met by the whole top, synthesized unit by unit and timed linked in OpenSTA with ideal clocks, on revision a5e095c (the current RTL): 397.5 ps of slack, 756,895 cells; every clock crossing within its bound of one core period, 1,835.7 ps of slack and no failing endpoint in the ``path delay`` group; the scheduler alone misses its own port budget by 48.9 ps on ``write_block_i`` to ``clk_req_o``, a path that meets in the linked top (``doc/synthesis.rst``)
     - ``make synth``
   * - flops on the free-running core clock
     - at most 100 in the whole design
     - 51 in the netlist of the linked top on revision a5e095c: front-end port 33, glue 10, host 4, power controller 4
     - ``make synth``
   * - placed and routed units
     - no negative slack at WC and BC, no DRC violation, every net routed
     - routed clean on revision 17c35cf, whose RTL is that of a5e095c (0 DRC, 0 unrouted, setup, hold and the clock-crossing bound met at WC and BC, slacks as worst over every path group): ``msl_fe_port`` (10,009 cells, setup 399.3 and 665.3 ps, hold 47.7 and 20.2 ps, bound 1,180.7 and 1,386.6 ps), ``msl_rate_switch`` (11,687 cells, setup 258.3 and 584.5 ps, hold 44.0 and 18.2 ps), ``msl_meas`` (24,373 cells, setup 54.6 and 503.7 ps, hold 41.4 and 7.2 ps), ``msl_dma_writer`` (19,215 cells, setup 264.5 and 639.9 ps, hold 35.5 and 14.3 ps), and three parts of the large units, ``msl_acq_rotator``, ``msl_acq_code_fill`` and ``msl_sched_power``. The other units and parts were not routed (``doc/synthesis.rst`` lists each with its size and gives every figure)
     - ``make pnr UNIT=...``
   * - line and branch coverage of the RTL
     - 90% each
     - 97.8% of lines (2,998 of 3,066) and 96.0% of branches (2,503 of 2,606) from the top-level tests of CI on revision 1342df1, with the exclusions of ``lint/coverage_exclusions``; the cover point ``HostWaitsForPort`` is hit and ``WorstWait`` is excluded with its reason (``doc/coverage.rst``)
     - ``make test coverage``
   * - mutants
     - 30 in total, at most two waived
     - 30 live rows: 29 killed, M01 waived as proven equivalent; M09 and M15 left with the scheduler split and the window RAM, and M38 (host) and M39 (scheduler), drawn in their place, are killed by ``dv/unit/host`` and ``dv/unit/sched``
     - ``make mutants``
   * - gated units under events, resets and races
     - every event taken exactly once, registers right with every gate closed, no lost setting
     - ``gates_regs``, ``gates_events``, ``gates_stall`` (stopped ``fe_clk`` with every gate closed gives the stream break and its interrupt), ``gates_rs`` (rate switches with 0.3 and 5 µs dead intervals armed with every gate closed, records bit-exact and PLL lock held), ``win_race``, ``win_lone`` and ``loop_worst`` (64 channels whose records share a block, a rescale of all 64 at one block and a wake with 64 propagations) pass; 21 tests where two requests meet in one cycle or window (``meet_*``), each against the outcome that ``doc/interface.rst`` states, and ``stall_limit_lowered`` (a stall limit written below a running gap), pass, with the per-unit gate assertions of ``msl_top`` on in every top-level test
     - ``make test``
   * - seeded stress of host load, searches, DMA backpressure, duty cycle and rate switches
     - records and registers against the model, no hang
     - ``stress_host`` (ten channels started, stopped and restarted at random, searches with hand-off and aborts, interrupts acknowledged at random, AW/W/B stalls of 2,000 to 12,000 cycles) and ``stress_power`` (duty-cycle phases and rate switches to 5, 8, 10 and 16 MHz) pass at their CI seed; seeds 1 to 15 of ``stress_host`` and 1 to 13 of ``stress_power`` passed on earlier revisions of the tests, and one seed found the ``AcqGated`` fault in the known issues
     - ``make test``
   * - proof properties in simulation
     - every property of ``formal/`` also as concurrent SVA in the top-level tests
     - checkers bound to the sample FIFO, the ring reads, the lane jobs and the loop records (``dv/tb/checkers``), on in every top-level test; the loop grant bound and the one-record rule were RTL assertions already; each checker kind shown failing on a hand-edited copy
     - ``make test``
   * - DMA writer with every source at its closest spacing (epoch and navigation records 8 cycles apart, measurement records 7), all three lined up, AXI backpressure, full and disabled rings, error responses and ring syncs
     - no record lost or duplicated outside the drop rules
     - every burst and drop matched the ring model, about 135,000 checks per seed on three seeds (``dv/unit/host``, bench ``tb_dma_flood``)
     - ``make test``
   * - ring re-enabled while bursts are in flight, with and without waiting for ``RING_STATUS.BUSY``, old bursts answered OKAY and SLVERR
     - write index and every record as ``doc/interface.rst`` states
     - ``ring_reenable``; the flood testbench of ``dv/unit/host`` with 150 re-enables without waiting, 150 with error responses and 90 with base and size moved
     - ``make test``
   * - error response with two and with three later bursts of the ring in flight
     - write index held at the failed slot, every record in flight at the error counted in ``RING_DROPS``, a restart ignored while BUSY reads 1, the next record in the failed slot
     - ``ring_error_inflight`` (SLVERR at index 32 with three later bursts, then DECERR with two and with three, write responses 5,000 cycles after their bursts, every slot up to the write index against the bus and every record against the model) and ``tb_dma_writer`` of ``dv/unit/host`` pass
     - ``make test``
   * - register access to a unit that never answers
     - SLVERR after 64 cycles, counted, interrupt, late answer dropped
     - checked cycle by cycle with silent bench units in ``dv/unit/host``
     - ``make test``
   * - ``MEAS_PERIOD`` written while the latch runs
     - taken whole at the next load or advance
     - changes just after, between and across advances, swept over 20 cycles, every latch and record against the model (``meas_period_live``)
     - ``make test``
   * - ``CODE_LFSR.STAGES`` written outside 2 to 10
     - stored clamped, lane and acquisition engine agree
     - every value read back, tracking and searches bit-exact on 7, 9 and clamped stages (``code_stages``, ``code_stages_acq``)
     - ``make test``
   * - acquisition abort meeting a capture word from the ring
     - no event at a shut gate, results and records against the model
     - 32 aborts swept over a word period, one meeting the grant (``acq_abort_capture``)
     - ``make test``
   * - starts near an off interval
     - records as ``doc/power.rst`` states
     - starts before, at and after the end of WAKE and in OFF before ``Boff`` against the model (``duty_start_wake_end``, ``duty_start_off_early``)
     - ``make test``



Known issues
------------

Each item is a feature not yet built, a target not met or not measured, or a
weakness found by a test, a proof or by reading the design.

- The power review (``doc/design_review.rst``, rows P1 to P13) left rules for
  software that the hardware does not check: an off interval shorter than 2^15
  code periods and at least two code periods long, searches started in on time
  only, spacings legal at the new rate before a switch, open-loop increments in
  the units of the rate at their epoch, dead intervals below 10 µs, and one
  pending ``AT_EPOCH`` setting per channel at a time. ``RS_CTRL.STROBED`` shows a
  strobe for a switch that did not complete (P11), but a core reset clears it,
  so after a core reset during a switch software takes the rate from the clock
  source. A front-end reset in the core cycle after the strobe, or a stall
  that cancels the switch less than three sample clocks before the last old
  sample, can leave ``STROBED`` clear although the strobe went out.
- Use case 4's power target (below 40%) is not met, because no figure covers
  the whole design, and ``make power`` (so also a whole-top ``make pnr``)
  fails on it. The best figure, 39.5%, covers only the part of the design
  that ``make power`` can simulate as gates: the glue, power controller,
  front-end port, rate switch, sample ring, DMA writer, lane and host. Data
  extraction, measurement, scheduler, loop engine and acquisition engine ran
  as RTL and are not counted, because Verilator 5.052 stalls for more than
  ten minutes in its inlining step on netlists of 160,000 cells and more. In
  the off interval of the run on revision 9ccc121 the largest terms were the
  front-end port's 32 free-running synchronizers (17.4 µW) and its 1,708
  flops on ``fe_clk_i``, which keep capturing samples that are thrown away
  (16.1 µW), and the sample ring's macros, whose clock toggles for every
  packed word (12.0 µW). The
  fakeram Liberty charges every clock edge whether the macro is selected or
  not. The testbench keeps driving noise on ``fe_data_i`` during off
  intervals, which a switched-off front end would not (3.5 µW).
- The clock requests of the gated units were read against every flop they
  guard. ``msl_top`` now checks on the free-running clock, in every top-level
  test, that each gated unit sees no event while its gate is shut and that its
  registered outputs hold, and the power sequencer checks that no next-state
  value is lost. Outputs that a unit forms from its inputs are not covered, the
  formal harnesses leave ``clk_req_o`` open, and the ring unit testbench holds
  the ring awake.
  The RAM wrappers' four-cycle wake check also checks little for the lane,
  loop engine, data extraction, measurement and acquisition memories, whose
  clocks are usually stopped when their memories go to sleep.
- The whole top was synthesized and timed on revision a5e095c, whose RTL is
  the current one. The only gate-level runs on that RTL are the three
  ``uc4_power`` groups of ``make power``. The core reset is unbuffered until
  placement, so the top's timing treats it as ideal.
  The scheduler alone misses its own port budget by 48.9 ps on
  ``write_block_i`` to ``clk_req_o``, a path that meets in the linked top.
- The loop engine is 96,016 cells against the architecture's estimate of
  about 50,000, after two rounds of reduction (200,375 and 160,072 before).
  The rate table (4,096 flops and two 64-way read multiplexers) stays in
  flops because the scheduler reads it combinationally at its commit. Moving
  it into the channel RAM needs the scheduler to take the entry a cycle later.
  The channel RAM's write queue depth of 4 is argued and asserted, not proved,
  and words of channels that never had a report read as unknown values that
  no output uses.
- The scheduler reads a channel's settings when it commits a pick, up to about
  60 cycles before the lane starts that block, so an ``AT_EPOCH`` write must be
  answered before the block holding its boundary is picked, not only before it
  starts. Tests write three epochs ahead.
- The DMA writer relies on its sources keeping records of one source at
  least 8 cycles apart (7 for measurement records), which the loop engine's
  one grant per 8-cycle slot gives. Assertions at its inputs check it in every
  test, and its staging is safe down to 5 cycles. Its W channel carries one
  record per 10 cycles at most, so a long run at the closest spacing with a
  slow bus fills the 8-record buffers and drops records (counted in
  ``RING_DROPS``). No register shows whether a ring still has bursts in flight,
  which the rule for rewriting ``RING_CFG.ENABLE`` needs.
- The loop engine takes a lane record only every other cycle (``RecordsApart``
  asserts it). The lane posts at most one record per block, so this holds,
  and the loop unit testbench was changed to post no faster. The engine-level
  grant proofs run with the datapath as a 4-stage delay.
- No duty-cycle gap in the data tests holds a subframe boundary, because that
  needs more than 12 s of signal (``nav_duty``, ``nav_duty_frame``).
- The sequencer decides on block numbers, but a few outcomes also depend on
  timing: the measurement latch advancing within a block or two of the
  decision with a guard above about 66,560 samples (the reset guard is now
  67,584), a search or switch ending during a postponement, and entry to OFF
  after the writer has already reached ``Bon``. Records do not depend on them.
- The reset loop profile (1 ms windows, FLL of about 10 Hz) does not hold PLL
  lock at 35 dB-Hz with 1-bit samples in the model, because the FLL hands over
  several hertz of error, more than the PLL's lock-in range. Use case 1
  programs its own profile (``doc/test_plan.rst``).
- The use-case-1 code-phase figure is judged on the rms over the four channels
  together. Per channel the fixed-to-double ratio over 2 s ranges from 0.87 to
  1.49, because a 1 Hz DLL gives few independent errors in that time, and the
  pooled ratio of 1.098 is close to its limit of 1.1.
- The C/N0 field of the epoch record carries the smoothed narrow-wide power
  ratio (units of 2^-10), and software converts it to dB-Hz with the formula
  in ``doc/numerics.rst``.
- ``loop_restart`` stops a channel while its last block may be in the lane or
  its record in the loop engine and accepts either outcome. Whether a stop met
  a record inside the loop engine is not observed.
- Use case 2 is not met, because no one search meets both of its figures. The
  search that fits 560,000 core cycles (1 ms x 1 dwell over 64 bins, 527,097
  cycles on the engine's testbench and 528,437 in ``acq_cold_64ch``) finds 4
  of 40 trials in the right bin within half a chip. The search that finds 39
  of 40 (1 ms x 20 dwells) takes 10,514,182 cycles. A second dwell would
  already double the search term past the budget. With 500 Hz bins and 1 ms
  coherent sums a Doppler near a bin edge goes to the neighbouring bin a few
  percent of the time, so the 20-dwell result has a margin of one trial.
- An abort of an acquisition that arrives after the hand-off has been offered
  is ignored, as specified. The capture compares the low 32 bits of the word
  index, so a snapshot start more than about 1,070 s ahead of the writer is
  not supported.
- Data extraction follows one frame-sync candidate at a time, and a gap of
  6,000 epochs or more drops frame sync.
- Frame sync needs at least 7 s of signal, 20 to 40 minutes of simulation
  each, so the frame-sync tests are in ``make test-long``, outside CI.
  ``nav_bits``, ``nav_duty`` and ``nav_resets`` run in CI, and ``nav_ring_full``
  moved to ``make test-long`` because shorter CI tests reach its case
  (``doc/test_plan.rst``). ``make uc1`` and ``make test-long`` ran on
  revision 1342df1, whose RTL and testbench are those of this revision.
- ``make pnr`` does not pass. Routed clean on the current RTL:
  ``msl_fe_port``, ``msl_rate_switch``, ``msl_meas``, ``msl_dma_writer`` and
  three small parts (``msl_acq_rotator``, ``msl_acq_code_fill``,
  ``msl_sched_power``). Not routed: ``msl_pwr``, ``msl_data``, ``msl_host``,
  the lane's three parts, and the other parts of the scheduler (at 32
  channels where needed), loop engine and acquisition engine
  (``msl_acq_corr`` at 32 correlators). ``msl_sample_ring`` stopped in
  detailed routing on an earlier run. Some logic is in no part: the top levels of the three
  large units, ``msl_sched_store`` and the loop datapath's delay rings.
- The clock crossings are bounded to one core period without the clock
  latencies instead of cut (``syn/constraint.sdc``). The linked top of
  revision a5e095c meets the bound with 1,835.7 ps of slack. No layout of
  the linked top exists, so among routed designs only ``msl_fe_port`` has
  crossings to time against the bound.
- A fakeram macro drives its read word only in the cycle after the read: a
  write loads the old word and a cycle without select leaves the output
  unknown. The RAM wrapper's macro build relied on the word holding, which
  the DMA writer's W beats and the acquisition search need, so the netlists
  of every synthesis before revision c338482 could send wrong record data.
  The wrapper now holds the word in a register of its own, and the DMA
  benches run on the macro build with models that behave like the macros.
  The netlists of ``make synth`` on revision a5e095c have the register, and
  the gate-level ``uc4_power`` runs of ``make power`` on them pass. Of the
  routed units only ``msl_meas`` and ``msl_dma_writer`` contain a RAM.
- ``make gate-reset`` passes on the whole top (glue and twelve unit netlists of
  an older synthesis, revision acdb58c, before the hold register above) in
  Icarus: 12 named control outputs known from the last reset cycle to 256
  cycles after release. ``make gate-test`` has not run to the end on the whole
  top: Verilator's conversion of the flattened whole top used 10 minutes of
  CPU and 5.4 GB (44 minutes of wall time at low priority on a loaded
  machine) and was stopped unfinished. ``track_4ch`` passes with the glue,
  rate switch and power controller as flattened netlists, and the three
  groups of the power run pass with the present models on the netlists of
  revision a5e095c. A gate-level run with netlists from before revision
  c338482 needs the macro models of before the wrapper change, because those
  netlists lack the hold register.
- Coverage is measured from the top-level tests only. The unit testbenches
  build their own models without counters, and the frame-sync paths of data
  extraction are reached only by ``make test-long``. Several clamp arms of the
  loop filter, lock and window functions show no hits and are not excluded.
- The sample-FIFO check is bounded, not a proof. From reset with free clocks,
  a one-side reset's handshake first ends at step 53 (read side) and 61 (write
  side), deeper than ``make formal`` reaches (depth 48). ``make formal-long``
  starts from any running state instead, with one reset of either side at any
  time, and holds every property to depth 32 (``running``, ``running_gated``,
  about 35 minutes each), which covers the whole handshake when the reset
  comes early in the window. That rests on every such start state being
  reachable. No upper bound on the handshake length was found, and skew
  between the bits of a crossing vector is not modelled.
- The proof properties run as bound checkers in every top-level test
  (``dv/tb/checkers``). Some were shown failing only on hand-edited copies of a
  few of them (``doc/test_plan.rst``), and the scheduler's wait for a block still
  in the lane and the loop rule for a stopping channel with records in flight
  are not stressed by any test: removing either went undetected.
- The scheduler's earliest-deadline pick is proved at 4 channels only. At 64
  channels it rests on simulation. A channel that becomes eligible within the
  four-cycle tree latency is outside the proved ordering, and a cover in
  ``formal/sched`` shows that a younger channel can then win. Whether such a
  channel is still served before its block is overrun depends on the lane load
  and is checked only in simulation (``doc/test_plan.rst``).
- Starts near an off interval (``doc/power.rst``) are checked at the top level
  only by ``duty_start_wake_end`` and ``duty_start_off_early`` at their CI seed,
  and the stress tests keep clear of them. A propagation in ON whose wake
  block moves before its answer (a start inside the last interval taken just
  as the next one is decided) is dropped and redone in the next WAKE, which
  no test reaches.
- Control and data labels of the mutants come from signal names, so some are
  rough. M01 is waived as equivalent on a Yosys ``equiv_induct`` proof whose
  script is not committed. One row is kept for power control.
- When the core leaves reset before the front end, the FIFO clear handshake
  takes two rounds, and a few samples are counted as lost at power-up and
  after resets. No sample is delivered out of its stream.
- The static-field and code-memory checks of the host port are registered, so
  a channel that has only just become idle can be refused once.
- The reference model decides whether a start is overrun from the writer's
  position at the start, but it takes the lane to keep up with every channel.
  An overrun of a running channel through lane load depends on scheduling and
  is not modeled. ``overrun_load`` checks such overruns only by their status
  bits and by records that are a prefix of the model's. Most top-level tests
  pause the samples before host actions. The use-case-5 tests and the starts
  of ``overrun`` and ``stream_gap`` are the ones that race host writes against the
  lane while samples flow.
- The lane matches the latch sample on the low 32 bits of the block number,
  and the measurement unit offers a latch only while it lies within 2^26
  blocks ahead of the writer. No test reaches a 38-hour sample index to show
  the aliasing cannot happen.
- ``ring_latency`` sees a word become readable only through ``SAMPLE_INDEX``
  reads, so each latency it reports is an upper bound that includes up to one
  register read. It runs with a sample on every sample clock, because with gaps
  the delay line waits for samples and the bound does not apply.
- The ``prn_sweep`` check that a present PRN has eight times the prompt power of
  an absent one has only about 1.5 times of headroom on the seeds tried.
- A unit that has timed out on a register access stays refused, and keeps the
  host front's clock gate open, until its late answer arrives or a core reset.
  Software cannot clear ``UNIT_TIMEOUT.OWED``, and a timed-out write may still be
  applied by the unit when it answers late, as ``doc/interface.rst`` states. No
  top-level test makes a unit go silent; the host unit testbench does.
- ``MEAS_PERIOD_INT`` must be written before ``MEAS_PERIOD_FRAC`` while the latch
  runs. Written the other way round, one step can take the new fraction with
  the old integer, and the hardware cannot see the order.
- When an abort meets a capture word returning from the ring, the
  acquisition engine's enable-cycle count (``PWR_COUNT`` index 2) counts one
  cycle more. Only ``acq_abort_capture`` reaches the case, by its fixed clock
  ratio, and the cover point ``CaptureWordAfterSearch`` shows that it did.
- A channel started in WAKE whose blocks reach ``Boff`` only after WAKE has
  ended is not yet held while it runs those blocks, so a rate switch that
  goes at that moment propagates it with the old rate. No test reaches the
  case.
- ``msl_top`` holds only connections but has 652 lines of logic against the
  limit of 600, after two rounds (the split into ``msl_clock_ctrl`` and the
  bound checker left 829, and bundling 25 interfaces into packed structs
  left 652). Its 49 pin declarations and about 470 port connections of 17
  instances remain. The register ports of the units, data extraction's
  outputs to the host and its bit-sync pair are the largest groups not yet
  bundled.
