Code coverage
=============

We measure line and branch coverage of the RTL with Verilator, from the
top-level tests of ``dv/tests.list``. Toggle coverage is not collected. The
testbench is rebuilt with ``--coverage-line --coverage-user``, every test
under ``dv/tests/`` runs once with seed 1 and writes its own coverage file, and
``verilator_coverage`` merges the files and annotates the sources.

Running it
----------

``make coverage`` builds the instrumented testbench in ``build/cov/tb``, runs
the tests in parallel (one per core), prints one row per RTL file and per unit,
the total, the cover points hit and the ten largest uncovered regions. The
annotated sources are placed in ``build/cov/annotated``, where an uncovered
line carries a ``%`` and every point is listed below its line. On eight cores
the whole run takes about 90 s when the testbench is already built and about
3 min with a fresh build.

The target fails when the run cannot complete: a build error, a test that
fails or times out (unless the list marks it ``known``), a test that leaves no
coverage file, or an annotated file that does not match its source line for
line. It does not fail on the figures. It prints whether the 90% target for
both line and branch coverage is met.

Note that the testbench never writes coverage itself. The script binds a small
module into ``msl_top`` whose ``final`` block writes the file, and it passes
the coverage options to ``dv/tb/build.sh`` through a shell function that wraps
``verilator``. Neither the testbench nor the build script is changed.

How the figures are counted
---------------------------

A source line counts once when it carries at least one Verilator line point,
and it is covered when every line point listed under it was hit at least once.
A branch is one arm of a decision: each ``if`` and ``else`` arm, each arm of a
``?:`` and each ``case`` item. Branches are counted once per source location
from the merged data, because the annotation repeats a point on every line of
its span. Instances of the same module are merged, so a line or arm counts as
covered when any instance hit it.

Results
-------

The figures below are from the run of the current tree, with the exclusions
applied.

======= =========== ========= ============= =========
Unit    Line (%)    Lines     Branch (%)    Arms
======= =========== ========= ============= =========
common  96.8        61/63     95.3          61/64
fe      100.0       91/91     98.6          73/74
ring    100.0       14/14     100.0         21/21
sched   95.7        133/139   89.9          80/89
lane    99.7        287/288   99.6          230/231
loop    94.4        84/89     91.7          99/108
meas    98.1        105/107   98.2          55/56
host    92.1        325/353   91.6          285/311
total   96.2        1100/1144 94.8          904/954
======= =========== ========= ============= =========

The only user cover point (``SameAddressReadWrite`` in ``msl_ram_1r1w``) is not
hit. ``msl_top.sv`` and the packages carry no points.

Exclusions
----------

``lint/coverage_exclusions`` holds one exclusion per line with its reason.
An entry is either a function name, excluded in every file that defines it,
or a line range (``rtl/ring/msl_sample_ring.sv:161-162``). An entry that
matches nothing fails the run, so stale entries are noticed.

================================ ==============================================
Excluded                         Reason
================================ ==============================================
``macro_depth``, ``macro_width`` Constant functions of ``msl_ram_1p``. They are
                                 evaluated at elaboration and never run.
``cos_table``, ``sin_table``     Verilator does not count a ``case`` item that
                                 returns from a function, although the calling
                                 block runs every cycle.
``msl_sample_ring`` capture arm  ``cap_req_i`` is tied low in ``msl_top``. The
                                 capture port is driven only by the ring unit
                                 testbench.
================================ ==============================================

What is not covered
-------------------

Most of the gap is the open-loop channel mode. No top-level test writes the
open-loop epoch or rate registers, so the open-loop gather in ``msl_host``,
the open-loop fields of ``msl_host_chan`` and the open-loop update of
``msl_loop_engine`` never run. A test that puts a channel in open loop and
checks its code and carrier rates against the model would cover them.

The remaining gaps are small:

* ``msl_sched`` never enters ``JobWait``, because no pick meets a context write
  still in flight for the same channel (``commit_wait``).
* The ``AddrCodeLfsr`` register of ``msl_host_regs`` is never written, so every
  test uses the reset C/A taps.
* In ``msl_async_fifo`` the read side never sees the write side close again
  while it settles after a clear (``RdSettle`` back to ``RdWait``).
* ``msl_meas`` never emits a record of the closing epoch in a cycle that does
  not advance (``emit_closing``), and ``msl_dma_writer`` never saturates its
  drop counter.
* ``test_mode_i`` is held low by every test, so the bypass arm of
  ``msl_sync_reset`` is not taken.

The unit testbenches under ``dv/unit`` are not part of the figures. Their run
scripts fix their Verilator options, so they cannot be instrumented without
changing them.
