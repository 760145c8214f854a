Coverage
========

Line and branch coverage is collected by Verilator in the same builds and runs
as ``make test``. Every testbench named in ``dv/coverage/benches.txt`` is
built with ``--coverage-line`` and ``--coverage-user``, and each test writes
its own data file to ``build/<bench>/coverage/tests/<test>.dat``. When a
covered testbench takes the router, an initiator, target or stream interface,
or the network side of a stream interface from a library, the library is built
with the same options, so the mesh and the small top-level testbenches count the
RTL inside it.

``make coverage`` merges the data with ``verilator_coverage``, drops the lines
listed in ``dv/coverage/exclusions.txt``, and prints the line and branch
figures of every RTL file, of every RTL folder and of the whole RTL. It then
checks the test plan's cover points against the results of the last test run.
A covered testbench that has no result or no data for a test of its list is
built and run first, so ``make coverage`` also works on a clean build folder.
The merged data is written to ``build/coverage/coverage.dat`` and, in lcov
format, to ``build/coverage/coverage.info``. You can annotate the sources from
the merged data.

.. code-block:: sh

   make test
   make coverage
   verilator_coverage --annotate build/annotated --annotate-min 1 build/coverage/coverage.dat

Set ``COVERAGE=0`` to build the testbenches without coverage, for example when
you time them. Those runs write no data, and ``make coverage`` then runs the
covered testbenches again.

What is counted
---------------

The figures count the coverage points that Verilator places in the files under
``rtl/``. Testbench, model and library shell files are left out, and so are
the results of tests listed as known failures. A line is hit when a block that
contains it ran in a passing test. Verilator places line points only in
procedural code (``always`` blocks, functions and tasks), so continuous
assignments and instance connections are not counted, and a file made of them
alone has no points. The report names every shipped RTL file without points.

The branches are the branch records that ``verilator_coverage`` writes to the
lcov file, one for each arm of an ``if``, ``case`` or conditional operator and
for each block that shares a line with another. Each is counted once for every
parameter set of its module in every testbench. An arm that one
parameter set can never take therefore counts as missed, for example the
flush arm of a FIFO whose flush input is tied low. Such arms are not excluded,
because the exclusion list works on source lines.

Only code that some covered testbench elaborates has points. A generate
branch that no covered testbench selects adds nothing to either total.

The 8x8 testbenches (``top``, ``top_stream`` and ``mesh_default``) are built
without coverage. Their default-configuration libraries would otherwise have to
carry coverage as well. The default configuration's RTL is therefore counted
only where a unit testbench builds it. Toggle and expression coverage are not
collected.

Pass and fail
-------------

The stage fails when:

- a covered testbench fails to build, or one of its tests fails;
- ``verilator_coverage`` or a data file is missing;
- a line of the merged lcov file, of the merged data file, of a result tally or
  of the exclusion list cannot be parsed;
- an exclusion holds no coverage point, which happens when the RTL moves under
  it;
- a cover point has no passing test.

The targets are 90% of the RTL's lines and 90% of its branches. The report
prints each figure with ``MET`` or ``MISSED``. A missed target does not fail
the stage and is listed in :doc:`known_issues`.

Exclusions
----------

An exclusion is allowed only for code that cannot run in simulation in any
configuration that the testbenches build. Each entry of
``dv/coverage/exclusions.txt`` gives the file, the line range and the reason.
The list holds the package and region-wrapper functions that the RTL calls
only to set localparams, which Verilator evaluates at elaboration, and one
package function that nothing calls.

Cover points
------------

``dv/coverage/cover_points.txt`` lists every cover point of the test plans in
:doc:`verification_mesh`, :doc:`verification_top` and
:doc:`verification_stream` with the tests named for it. A point is hit when at least one of its tests passed in the last run of
its list, from ``make test`` or ``make measure``, in the same build folder.
``bench/*`` stands for every test of that testbench's CI list. The RTL and testbenches hold no SVA ``cover`` property or
covergroup, so the report prints ``0/0`` for them.

Results
-------

The figures below come from the test stage of one run of ``.ci/run`` on two
cores on the current design, in which all twelve covered testbenches passed,
merged and reported by ``make coverage`` with the exclusion list as it stands.

.. list-table:: Coverage after exclusions
   :header-rows: 1

   * - RTL folder
     - Lines
     - Branches
   * - ``rtl/cfg``
     - 109/109 (100.0%)
     - 551/552 (99.8%)
   * - ``rtl/common``
     - 295/295 (100.0%)
     - 2,725/2,876 (94.7%)
   * - ``rtl/ni``
     - 1,856/1,888 (98.3%)
     - 5,041/5,174 (97.4%)
   * - ``rtl/router``
     - 615/616 (99.8%)
     - 3,669/3,698 (99.2%)
   * - ``rtl/top``
     - 49/49 (100.0%)
     - 174/183 (95.1%)
   * - Total
     - 2,924/2,957 (98.9%), target 90% met
     - 12,160/12,483 (97.4%), target 90% met

The exclusions remove 83 lines and 182 branches, most of them in the
functions that number the stages of the configuration tree. A line point is
hit as soon as its block runs, so the branch figure is the one that shows
untested logic. The files with the lowest branch figures are
``cld_ni_net_regs`` (66.3%) and ``cld_ni_net_decode`` (77.8%), whose
table-building functions do not take every arm for every configuration,
``cld_pkg`` (82.3%), whose run-time functions are called with few argument
values, and ``cld_fifo`` (90.1%), whose tied-off flush and single-entry
pointer arms count as missed. All 40 cover points of the three test plans
had a passing test in that run.

Earlier figures were higher because the top-level and mesh testbenches wrote
their coverage data after the final blocks of their library wrappers had
deleted the library models, so the library counters were read from freed
memory and most of them counted as hit. Each passing test of those
testbenches now writes its data just before ``$finish``
(``dv/common/cld_coverage.cpp``), and the instrumented and uninstrumented
builds of ``top_small`` then give the same count at every RTL point.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the sources and runs the one test that the row names on that copy. A row is
killed when the test fails, by its own checks, an assertion or the cycle
watchdog. A build error or a wall-clock time-out counts as broken, not as a
kill. The drawing rules, the enabled units and the waiver limit are given in
``dv/mutants/README.md``. For every killed row the run prints the first
failure line of the test log.

Router rows M42 to M51
~~~~~~~~~~~~~~~~~~~~~~

Rows M42 to M51 come from one draw of ten rows over the five router units,
the configuration tree stage, the node status combiner and the reset release
stage. All ten drawn lines lie in ``cld_input_unit`` and ``cld_route``. The
results below are from one run of the ten rows on two cores
(``MUTANT_ONLY="M42 M43 M44 M45 M46 M47 M48 M49 M50 M51" taskset -c 0,1 make
mutants``).

.. list-table:: Router mutant rows M42 to M51
   :header-rows: 1
   :widths: 7 15 7 30 15 26

   * - Row
     - Unit
     - Line
     - Fault
     - Killing test
     - Seen failure
   * - M42
     - ``cld_input_unit``
     - 466
     - ``&&`` to ``||`` in the body-without-open-packet check
     - ``random``
     - Assertion: body flit arrived with no packet open on its VC
   * - M43
     - ``cld_input_unit``
     - 465
     - ``&&`` to ``||`` in the head-into-open-packet check
     - ``random``
     - Assertion: head flit interleaved into an open packet
   * - M44
     - ``cld_input_unit``
     - 491
     - ``==`` to ``!=`` in the decoded input VC check
     - ``random``
     - Assertion: decoded input VC differs from the input register
   * - M45
     - ``cld_route``
     - 113
     - ``==`` to ``!=`` on the node of a neighbour copy write
     - ``random``
     - Testbench: a head carries a next-hop route that differs from the
       neighbour's entry
   * - M46
     - ``cld_input_unit``
     - 99
     - Reset value of the input register's head bit, 0 to 1
     - none (waived)
     - Survives ``random``, ``reset`` and ``reset_traffic``
   * - M47
     - ``cld_route``
     - 138
     - ``<`` to ``<=`` on the entries that drive ``dest_valid_o``
     - none (waived)
     - Survives ``random`` and ``reduced_table``
   * - M48
     - ``cld_route``
     - 162
     - ``==`` to ``!=`` on the ports that take their route from the own
       table
     - ``random``
     - Testbench: a head from a router link leaves with a schedule stamp
       that is not its own advanced by three
   * - M49
     - ``cld_route``
     - 160
     - ``<`` to ``<=`` on the destinations held in the own table
     - ``reduced_table``
     - Testbench: a local head to node 4 resolves as routable through
       entry 0
   * - M50
     - ``cld_route``
     - 184
     - ``&&`` to ``||`` in the escape port check
     - ``unroutable``
     - Assertion: head left by a port its loaded entry does not allow
   * - M51
     - ``cld_input_unit``
     - 235
     - Reset value of the buffered-front flag, 0 to 1
     - ``random``
     - Assertion: front control differs from the buffer entry

Four rows survived the bench's random test. M50 only differs when an entry
names an ejection port as the escape port of a destination elsewhere, which
the tables of ``random`` never do, and ``unroutable`` loads such entries. M47 and
M49 only differ when the table holds fewer entries than there are nodes,
which only the reduced layout build does. The ``reduced_table`` test was
written for them.

M46 is waived. Every reader of the head bit also takes the input register's
valid bit, which resets to zero, and the first clock edge after reset
overwrites the head bit, so nothing at the router's ports or in its
assertions can see the change. This was argued from the source and checked
with three tests, not proved with eqy, because the input unit's own front
output does differ while in reset.

M47 is waived as well. With 64 entries the mutant elaborates to the same
logic as the source. With four entries, as in the reduced layout build and
the ``reduced_table`` route unit, it drives one ``dest_valid_o`` bit from the
entry one past the table. Verilator warns (``SELRANGE``) and reads the select
as zero, which is what the bit holds without the fault, so no simulation can
tell the two apart. Slang rejects the same select as an error, so the reduced
layout build would fail to elaborate, and a build error is not a kill. An eqy
run of the full-size route unit spent 13 minutes partitioning the design and
was stopped while it proved the parts, which is too long for the mutant
stage.

M46 and M47 are the two waived rows that the table allows. The earlier waiver
of M28 (the depth check of ``cld_async_fifo``) was replaced by a proof: a
row whose test is ``eqy/<module>`` is proved equal to the source with eqy,
at the module's default parameters, by the sat strategy, and the run reports
it as equivalent. M28 takes about 10 s of processor time that way.

One run of the ten rows took 1,046 s on two cores and 1,234 s of processor
time, on a machine that other jobs kept busy, against 287 s for the 30 rows
before them. Every row rebuilds the router testbench. M43, M47 and M48, whose
change reaches the largest generated files, took about 245 s of processor
time each, and the other rows 59 to 87 s. The tests themselves take about a
second. Compiling the rebuilt files at ``-O0`` instead of ``-O1`` took M48
from 248 s to 135 s of processor time, so ``make mutants`` now compiles the
files that a fault changes at ``-O0`` for every row.

.. list-table:: Router tests written for the mutant rows
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``reduced_table``, ``reduced_table_edge``,
       ``reduced_table_access_point``
     - A ``cld_route`` built with four table entries sits beside the router
       at node 45, 8 or 29, with a table bus and flit inputs of its own. The
       test writes all 64 destinations of its own table and of each
       neighbour copy, then expects every read to be acknowledged with the
       entry for destinations 0 to 3 and with zero past them,
       ``dest_valid_o`` to follow the request valid bits of the four
       entries and be low above them, and the route of a local head and
       the lookahead through each neighbour copy, in both classes, to follow
       the entry, or to be unroutable past the table.

Access-point region bound, row M52
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Row M52 changes the region bound of the access-point table decode in
``cld_ni_net_regs`` (line 103) from ``<`` to ``<=``. With the fault the
initiator registers also answer the table of region R, where R is the number
of regions. That table reads 0 and refuses every write with PSLVERR, so only a
read can tell it from an offset that no unit answers, which completes with
PSLVERR. The ``registers`` test reads every AP_TABLE entry of the regions
past the last, up to region 3, and expects PSLVERR and 0.

.. list-table:: Row M52
   :header-rows: 1

   * - Test
     - Seen failure with the fault
   * - ``top_small/registers`` (table row)
     - ``read 100820: PSLVERR 0, expected 1``, region 1 of the 4x4 build
   * - ``top/registers``
     - ``read 100840: PSLVERR 0, expected 1``, region 2 of the 8x8 build

The table names the 4x4 test because its rebuild is the cheaper one. After a
``make test`` build, ``MUTANT_ONLY=M52 JOBS=2 MUTANT_PARALLEL=1 taskset -c 0,1
dv/mutants/run.sh`` killed the row in 59 s and 106 s of processor time, spent
rebuilding the three small-configuration libraries and the bench. The 8x8
result came from the same fault applied to a copy of the sources with
``dv/mutants/apply.py``.
