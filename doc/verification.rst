=============================
Malkoha-HN verification
=============================

1 Proofs
========

The properties that simulation misses most easily are proved with
SymbiYosys on the proof build (``MHN_CFG_PROOF``: 4 sets of 2 ways in 2 banks
of 2 rows, 4 victim entries, 4 trackers, 2 back-invalidation slots, 2
CompAck entries). Each proof is a ``.sby`` file in ``formal/`` with a small
harness module beside it. The harness holds the unit under proof, drives its
inputs as the specification lets its neighbours drive them, and states each
property as an immediate assertion, because the Yosys front end takes no
implication or sequence. The same properties are written as concurrent
assertions in bound checkers (section 4), so that every simulation run
checks them as well.

A proof is full when k-induction closes, and bounded otherwise. A bounded
proof holds for every input sequence of the stated number of cycles from
reset, reset cycle included. Every proof file also has a reach task of cover
statements, which shows that the harness reaches the states that the proof
is about within the stated depth.

The proofs are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Properties
     - Kind
   * - ``mhn_dir_inv``
     - ``mhn_dir`` with ``mhn_vic``
     - Invariant 1 of the requirements: a line is in at most one of the two
       directories, in exactly one while a core may hold it, and its entry
       covers every such core. An EX entry names the only core that may hold
       the line. A back-invalidation snoops every holder of its line. A slot
       is started only while free, and an answer reaches only a tracker or
       slot that waits for one. At most three tracker grants pass a waiting
       purge.
     - bounded, 14 cycles (``make formal``)
   * - ``mhn_haz_order``
     - ``mhn_haz``
     - Same-line lookups start in arrival order, with at most one tracker
       head per line. Only a waiting tracker is woken. A waiting tracker
       always has a holder of its line ahead of it, so its wake-up is not
       lost.
     - full (k-induction, depth 3)
   * - ``mhn_dat_lines_own``
     - ``mhn_dat_lines``
     - A buffer line is reserved for one owner at a time, and only once its
       sends and memory write are out. The unit's record of owners and uses
       matches the owners. One memory write per buffer line at a time. An
       idle line is always offered, so no line leaks.
     - full (k-induction, depth 4)

2 Harnesses
===========

2.1 Directory
-------------

The directory proof follows one ghost line and one ghost core, both free
constants of the trace. Lines differ in the set and the two low tag bits,
because the directory compares tags for equality only. The harness holds the
following abstractions of the rest of the slice:

* Two abstract trackers send lookups and replays. A new lookup carries any
  opcode and requester of its class. The ghost core sends ReadShared and
  ReadUnique only while it holds no copy. A new lookup whose line another
  tracker or a slot holds, or a slot starts in that cycle, is cancelled by
  ``trk_dir_kill`` in the next cycle, as a chained request is.
* A tracker answered DONE holds its location as its lock from the next cycle
  until it completes, at any later cycle. PARK, WAIT and REPLAY send it back
  to the port at any later cycle. PARK with ``binv_owner`` waits for the
  CLEARED answer that names it, whose location it then holds as its lock.
* Two abstract back-invalidation slots take every start, show busy and their
  pin from the next cycle, and send their clear at any later cycle. They free
  at the CLEARED answer.
* A purge request holds until it is accepted and never names the ghost core,
  because software takes a core offline only once it holds no line.
* The victim enable bit changes at will. The CompAck entries and trackers 2
  and 3 hold no lock, and no row error is injected.

The ghost core holds the ghost line from a DONE answer that grants it a copy
(``flow.grant`` other than I) until a DONE answer to another requester
carries an invalidating snoop (SnpUnique, SnpInvalidate or SnpUniqueFwd), its
own request ends with no copy, or a back-invalidation of the line sends its
clear. The directory is read as the row array with the pending D4 write laid
over it, and the victim entries, which commit at the end of D3.

2.2 Hazard chains
-----------------

Arrivals come from idle trackers, on two lines. A head releases at any time,
and a slot starts on a line that no busy slot holds and clears at any later
cycle. Hand-over to the CompAck table is not driven. The order properties
close by induction together with invariants of the chains: every waiting
tracker is the successor of exactly one tracker or slot of its line, a
successor arrived after its predecessor, arrival order is a strict total
order, and the tail of a line is its latest arrival.

2.3 Data buffer lines
---------------------

Reservations, frees, sends, memory writes and buffer events come at will,
with the trackers' limits: a tracker frees or sends only a line it owns, keeps
at most three sends of a line pending and enters at most one memory write per
reservation.

3 Running
=========

``make formal`` runs every short task of ``formal/`` two at a time through
``scripts/run_formal.py``, which prints one line per task with its verdict,
time and kind. It fails on a failed, undecided (UNKNOWN), timed-out or
erroneous task, a line it cannot parse, or a missing tool. A task is stopped
after 600 s. Continuous integration runs it after the tests.
``make formal-deep`` runs the deep tasks of the directory proof, outside CI,
with a limit of two hours per task.

The times below were measured by ``make formal`` with two tasks at a time,
on an eight-core machine shared with other work (load average 20 to 50).
The whole run took 82 s of wall time, within the five minutes aimed at. It
was not measured on a quiet machine of two cores.

.. list-table::
   :header-rows: 1

   * - Task
     - Verdict
     - Wall time (s)
   * - ``mhn_dir_inv`` prove
     - PASS, bounded at 14 cycles
     - 79
   * - ``mhn_dir_inv`` reach
     - PASS, every cover within 12 cycles
     - 29
   * - ``mhn_haz_order`` prove
     - PASS, full
     - 18
   * - ``mhn_haz_order`` reach
     - PASS, every cover within 8 cycles
     - 3
   * - ``mhn_dat_lines_own`` prove
     - PASS, full
     - 3
   * - ``mhn_dat_lines_own`` reach
     - PASS, every cover within 12 cycles
     - 4

4 Bound checkers
================

The simulation forms of the properties are the files below, bound to their
units in every testbench that holds them.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Checks
   * - ``dv/chk/mhn_dir_prop.sv``
     - ``mhn_dir``
     - At every D3 decision, for the line of the operation: at most one
       location, exactly one while a core may hold the line, an entry that
       covers every such core, and no holder beside an EX owner. Every
       back-invalidation start covers the holders of its line. Holders are
       followed for every line from the DONE answers as in section 2.1, and
       dropped for the lines of a set with an uncorrectable way.
   * - ``dv/chk/mhn_haz_prop.sv``
     - ``mhn_haz``
     - Arrival order, one head per line, wake-up of waiting trackers only,
       and no waiting tracker without a holder ahead (a CompAck entry of the
       line counts as a holder).
   * - ``dv/chk/mhn_dat_prop.sv``
     - ``mhn_dat_lines``
     - Reservation of unowned idle lines only, frees by owners only, one
       memory write per line at a time, and no leak of idle lines.

5 Limits
========

The open points of the proofs are listed below.

* The directory proof is bounded at 14 cycles in ``make formal``. It covers
  allocation, hits, the answers to a held line and the purge share (the
  reach task finds a DONE answer and a purge at cycle 8 and a ghost holder at
  cycle 9), but a demotion or a promotion of the ghost line needs about three
  lookups of one set, four cycles apart, and is beyond that depth. Invariant 1
  across promotion and demotion is therefore not proved yet.
  ``make formal-deep`` (a bounded proof of 24 cycles and covers of up to 26
  cycles that include the demotion and promotion of a held ghost line) was
  run once for 17 minutes on the shared machine and stopped before it ended.
  By then the bounded proof had found no failure in the first 17 cycles, and
  the reach task had reached a back-invalidation of a held ghost line at
  cycle 18 but no demotion or promotion up to that cycle. The bound checker
  of section 4 checks the invariant in every simulation, demotions and
  promotions included.
* The directory harness drives two of the four trackers, no CompAck entry,
  no re-install and no row error. Lines differ only in the set and two tag
  bits.
* Tracker and CompAck entry allocation and back-invalidation slot allocation
  in ``mhn_trk`` are not proved. The directory proof checks only that the
  directory starts free slots.
* The wake-up of a tracker parked by the directory (PARK without an owner)
  is not proved. The hazard proof covers the wake-up of chained requests,
  without hand-over to the CompAck table.
* The purge bound is proved as a grant count within the bounded depth, not as
  progress of a whole purge.

6 Test lists and regression
===========================

Every test is one line of a test list: name, file list, top module, seed,
plusargs and an optional ``xfail`` mark for a test that measures a missed
target. The tests are split over two lists of that format, and a name may
be in only one of them.

``dv/tests.list`` is run by ``make test`` and by continuous integration. It
holds the following tests:

* every unit test, at one seed;
* every directed top-level test, in the full and in the layout build;
* every test that measures a target: the zero-load latency
  (``top_latency``, ``top_latency_pnr``), the throughput with paced and with
  random arrivals at one seed each (``top_throughput_455``,
  ``top_throughput_poisson_455``) and the overflow ratio (``top_ovf_ratio``);
* one seed of each random test.

``dv/regress.list`` holds the second seeds of the unit tests, the further
seeds of the random top-level tests, the long victim directory churns
(``top_vic_random_2``, ``top_vic_random_3``) and the throughput runs at
other seeds and offered rates. ``make regress`` runs both lists, and
``make test-times`` runs both and rewrites ``scripts/test_times.tsv``, the
processor seconds of each test, by which the runner starts the longest
tests first.

7 Coverage
==========

7.1 Measurement
---------------

Line and branch coverage is measured in Verilator, because the simulator of
the test lists counts none. ``scripts/coverage.py`` builds each testbench
once with line and user coverage (``dv/coverage.vlt`` leaves the testbench
out and keeps the cover properties of the bound checkers), runs each test of
its scope, merges the data and tallies the lines and branches of ``rtl/`` per
unit. The generated C++ is compiled at ``-O0``, because with optimization one of
the two compile units of the top-level bench had not finished after 1,380
processor seconds, against about 430 for the whole bench unoptimized. The
unoptimized runs take three to four times as long as optimized ones.

Every register starts at zero in these runs. Verilator has two states, so a
reset driven low at time zero may have no edge, and from a random start the
asynchronously reset flops would keep their random values until the first
clock. The random start states are run by ``make test``. A test's seed is
passed to Verilator plus one, because seed 0 lets it draw its own. The tests
marked ``xfail`` are left out.

``make coverage`` fails in each of the following cases:

* the line or the branch figure is below 90 % of the RTL;
* a cover point is not hit and not listed in ``dv/coverage_exclusions.txt``;
* a test fails under Verilator, or a build fails or passes its time limit;
* a section of the report is missing: no line or branch point of the RTL, no
  cover point, or no point of a folder of ``rtl/`` that holds procedural
  code;
* an exclusion matches nothing (unless tests are named on the command line),
  a line of an input file does not parse, or a tool is missing.

The full-configuration directory bench (``dv/unit/dir/tb_mhn_dir.f``) is left
out of every scope by a test exclusion. With coverage, Verilator turned it
into 526 MB of C++, and a later attempt used more than 7 GB of memory and
had not finished writing the C++ after 250 processor seconds. Its tests run
in ``make test``, and the same RTL is covered by the layout-build directory
bench (outside the CI scope) and every top-level test.

7.2 Scopes
----------

``COVERAGE_SCOPE`` selects the tests of a run, as listed in the table below.

.. list-table::
   :header-rows: 1

   * - Scope
     - Tests
     - Use
   * - ``ci`` (default)
     - The tests of ``dv/tests.list`` named in ``dv/coverage_ci.txt``
     - Continuous integration
   * - ``test``
     - Every test of ``dv/tests.list``
     - On demand
   * - ``regress``
     - Every test of both lists
     - With the regression

The CI scope is the part of the CI list named in ``dv/coverage_ci.txt``,
chosen so that coverage fits the time of continuous integration. It holds
the directed top-level tests of the full build that take under about 12
processor seconds in the simulator, three victim directory tests of the
layout build, whose 16 victim entries fill while all 8 back-invalidation
slots drain, and the atomic ALU and intake benches. The long random tests,
the target measurements, the other layout-build tests and the other unit
benches run in ``make test`` only. The layout-build directory bench is left
out of the CI scope because its build with coverage had used 254 processor
seconds to write the C++ and more than 970 to compile one unit of it, at 6 GB
of memory, when it was stopped unfinished. Every test of the CI scope also runs in the
simulator in ``make test``, so each CI test keeps its verdict from the
simulator, and the coverage step adds the Verilator verdict of the tests it runs.

8 Continuous integration
========================

``bash .ci/run`` installs the packages it uses, checks that the tools are on
the path and runs the steps in the table below, in order, each under a time
limit. It ends with one ``N passed, N failed`` line, in which each test of
``make test`` counts once and each other step counts as one. The install and
the step limits add up to 115 minutes, under the 120 minutes within which a
run must finish. Each step prints its wall and processor seconds.

.. list-table::
   :header-rows: 1

   * - Step
     - Make target
     - Limit (s)
   * - Install
     - (apt packages)
     - 300
   * - Lint
     - ``make lint``
     - 300
   * - Elaboration
     - ``make elab``
     - 300
   * - Tests of ``dv/tests.list``
     - ``make test``
     - 2,400
   * - Coverage, CI scope
     - ``make coverage``
     - 1,800
   * - Formal proofs
     - ``make formal``
     - 900
   * - Mutants
     - ``make mutants``
     - 900

The run time was measured by ``bash .ci/run`` on a clean clone pinned to two
cores (``taskset -c 0,1``) of an eight-core machine that other work kept at a
load average of 30 to 50. Other processes took part of those two cores, so
the wall times are longer than on a quiet machine of two cores, and the
processor seconds are the better guide. During the test step the clone was
brought forward to a commit that changed only ``dv/coverage_ci.txt`` and
this document. The results are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall (s)
     - Processor (s)
     - Result
   * - Lint
     - 85
     - 46
     - PASS
   * - Elaboration
     - 3
     - 1
     - PASS
   * - Tests
     - 1,724
     - 2,045
     - 203 passed, 0 failed, ``top_ovf_ratio`` a known issue
   * - Coverage, CI scope
     - 1,235
     - 1,458 (builds 891, runs 565)
     - FAIL, see below
   * - Formal proofs
     - 45
     - 68
     - PASS, 6 tasks
   * - Mutants
     - 190
     - 364
     - PASS, 31 killed of 43
   * - Whole run
     - 3,283
     - 3,984
     - 207 passed, 1 failed

The 3,984 processor seconds of the run take at least 33 minutes on two
cores, within the limit of 45 minutes but above the half hour aimed at. The
run took 55 minutes of wall time on the loaded machine. The coverage step
reached 97.6 % of the lines and 95.7 % of the branches over its 65 tests,
with every test passing under Verilator. It failed on eight cover points
that no test of the CI scope hit and no exclusion lists, and on a missing
row for ``rtl/top``, a folder of wiring alone that has no coverage point and
is no longer expected.
