Code coverage
=============

We measure line and branch coverage of the RTL, and the cover points, with
Verilator from the top-level tests of ``dv/tests.list``. Toggle coverage is not
collected. The top-level testbench is always built with ``--coverage-line
--coverage-user``, so the tests that ``make test`` runs for their verdicts also
give the coverage, and no test runs twice in CI. Every test writes its own file
(``build/tests/<test>/coverage.dat``), and ``make coverage`` merges the files
with ``verilator_coverage``, annotates the sources and checks the result.

Running it
----------

CI runs ``make test coverage``. ``make coverage`` takes the files of the last
``make test`` when they are current, which means that the testbench is newer
than every source it is built from and every file is newer than the testbench.
Otherwise it runs the top-level tests itself (with ``TEST_JOBS`` of them side by
side) through ``scripts/run_tests.sh``, which also rebuilds the testbench. It
prints one row per RTL file and per unit, the total, the largest uncovered
regions and every cover point. The annotated sources are placed in
``build/cov/annotated``, where an uncovered line carries a ``%`` and every point
is listed below its line.

The target fails when any of the following holds:

* line or branch coverage of the RTL is below 90%;
* a cover point is neither hit nor excluded, or the cover points of the RTL and
  the table in :doc:`test_plan` differ;
* a top-level test failed (unless the list marks it ``known``) or left no
  coverage file;
* ``verilator_coverage`` fails, a line of the data file or of an annotated
  source cannot be parsed, or an annotated file does not match its source line
  for line;
* an exclusion has no reason, matches nothing, or its text anchor matches more
  than one line.

The testbench writes the file from the destructor of ``Tb`` after the model's
final blocks have run, pass or fail, to the path that ``dv/tests/run_top.sh``
gives with ``+verilator+coverage+file+``. A test run by hand writes
``build/tb/top/coverage.dat``. ``MSL_TB_COVERAGE=0 dv/tb/build.sh <dir>`` builds
a testbench without the counters.

Cost of the counters
--------------------

We build one testbench, with the counters, and run every top-level test on it
once. The alternative, a plain testbench for the verdicts and an instrumented
one for coverage, costs a second build and a second run of every top-level
test, while the counters themselves cost little. The figures below are CPU
times (user and system) of ``dv/tb/build.sh``, with ``MSL_TB_COVERAGE=0`` for
the plain build, and of each test's ``run.sh``, taken on revision 010ff01. Other
jobs were loading the machine heavily at the time, so the wall times were
several times longer.

========================= ============= ============= ==========
Run                       Plain (s)     Counters (s)  Change
========================= ============= ============= ==========
testbench build, -j2      279           295           +6%
``track_4ch``             8.1           8.1           0%
``loop_real1``            41.6          50.6          +22%
========================= ============= ============= ==========

The instrumented build is only this cheap because the slow code (model
construction, run once) is compiled at -O0. With the counters on, Verilator
puts about 20,000 coverage registrations into one function, and gcc at -O1 had
spent more than five minutes of CPU on that one file, without finishing, when
we stopped it. The plain build
above was compiled at -O1 throughout, as before.

How the figures are counted
---------------------------

A source line counts once when it carries at least one Verilator line point,
and it is covered when every line point listed under it was hit at least once.
A branch is one arm of a decision: each ``if`` and ``else`` arm, each arm of a
``?:`` and each ``case`` item. Branches are counted once per source location
from the merged data, because the annotation repeats a point on every line of
its span. Instances of the same module are merged, so a line or arm counts as
covered when any instance hit it. The unit testbenches under ``dv/unit`` are
not part of the figures, because their run scripts build their own models.

Results
-------

The figures below come from ``make test`` followed by ``make coverage`` on
revision 010ff01, which had 63 top-level tests, with the exclusions of that
revision applied. Later revisions add top-level tests and change the
exclusions, and the table has not been measured again.

======= =========== ========= ============= =========
Unit    Line (%)    Lines     Branch (%)    Arms
======= =========== ========= ============= =========
top     100.0       5/5       100.0         5/5
common  97.9        93/95     96.8          91/94
fe      100.0       96/96     97.8          88/90
ring    100.0       17/17     100.0         25/25
sched   99.1        323/326   98.1          206/210
lane    99.6        278/279   99.6          228/229
loop    97.4        529/543   93.8          335/357
data    93.2        136/146   85.2          161/189
meas    97.8        177/181   97.4          113/116
acq     97.3        547/562   94.5          379/401
host    98.4        419/426   96.9          339/350
pwr     99.1        115/116   98.2          109/111
rs      98.6        70/71     96.5          83/86
total   98.0        2805/2863 95.5          2162/2263
======= =========== ========= ============= =========

Of the two cover points, ``HostWaitsForPort`` in ``msl_host_chan`` must be
hit, and ``WorstWait`` in ``msl_loop_arbiter`` is excluded (:doc:`test_plan`).
Merging and checking the 63 files took about 3 s.

Exclusions
----------

``lint/coverage_exclusions`` holds every exclusion, one per line with its
reason. An entry is a function name, excluded in every file that defines it, a
cover point (``cover:<name>``), or a text anchor
(``rtl/ring/msl_sample_ring.sv:/cap_rsp_o.gnt  = /+2``) that excludes the one line
holding the text and the given number of lines after it. Anchors follow the
code when lines move, and an anchor that matches no line or several lines fails
the run.

=================================== ==========================================
Excluded                            Reason
=================================== ==========================================
``macro_depth``, ``macro_width``    Constant functions of ``msl_ram_1p``. They
                                    are evaluated at elaboration and never run.
Wake counter of ``msl_ram_1p``      Code under ``ifndef SYNTHESIS`` that feeds
                                    only the ``NoAccessWaking`` assertion. No
                                    top-level test reaches it, because a unit's
                                    clock is usually stopped while its
                                    memories sleep.
``cover:WorstWait``                 The arbiter's wait reaches 8N - 1 only
                                    with request patterns the engine cannot
                                    make, because a granted channel stays
                                    busy through the datapath. The formal
                                    cover of ``formal/loop/arbiter.sby``
                                    reaches it.
=================================== ==========================================

What is not covered
-------------------

The largest gaps left are these:

* ``msl_data_step`` (85% of arms) has the preamble, subframe and TOW paths
  that only frame sync reaches. Frame sync needs 7 s of signal, so those
  tests run in ``make test-long`` and do not feed the figures.
* In ``msl_loop_filter``, ``msl_loop_lock`` and ``msl_loop_window`` the arms
  that return from a function (the frequency and term clamps, the lock count
  test) show no hit. We have not checked whether this is a Verilator limit on
  ``case`` items that return from a function or a real gap, so they are not
  excluded.
* ``msl_acq_decim`` never writes a partly filled last word (``flush_q``), and
  ``msl_acq_code_fill`` never holds a start that comes while it is filling
  (``start_pending_q``).
* ``msl_sched`` never forwards a write-back to a pick in the same cycle
  (``forward_hit`` in the commit), ``msl_meas`` never emits the closing epoch
  in a cycle that does not advance (``emit_closing``), and the DMA writer never
  saturates its drop counter.
* ``test_mode_i`` is held low by every test, so the bypass arm of
  ``msl_sync_reset`` is not taken.

The annotated sources in ``build/cov/annotated`` list the rest.
