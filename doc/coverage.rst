Coverage
========

Line and branch coverage is collected by Verilator in the same builds and
runs as ``make test``. Every testbench named in ``dv/coverage/benches.txt`` is
built with ``--coverage-line`` and ``--coverage-user``, and each test writes
its own data file to ``build/<bench>/coverage/tests/<test>.dat``. The small
configuration's router, initiator and stream interface libraries are built
with the same options when a covered testbench takes them, so the mesh and
the small top-level testbenches count the RTL inside those libraries.

``make coverage`` merges the data with ``verilator_coverage``, removes the
lines listed in ``dv/coverage/exclusions.txt``, and prints the line and branch
figures of every RTL file, of every RTL folder and of the whole RTL. It then
checks the test plan's cover points against the results of the last test
run. A covered testbench that has no result or no data for a test of its list
is built and run first, so ``make coverage`` also works on a clean build
folder. The merged data is written to ``build/coverage/coverage.dat`` and
``build/coverage/coverage.info`` (lcov format). You can annotate the sources
from it with ``verilator_coverage --annotate``.

Set ``COVERAGE=0`` to build without coverage, for example when you time a
testbench. The run then writes no data and ``make coverage`` runs the
testbenches again.

What is counted
---------------

The figures count the coverage points that Verilator places in the RTL files
under ``rtl/``. Testbench, model and library shell files are left out. A line
is hit when a block that contains it ran at least once in any passing test.
A branch is one arm of an ``if``, ``case`` or conditional operator, as
Verilator reports it in the lcov file. Tests that are listed as known
failures are not merged.

Verilator places points only in code that some testbench elaborates. A
generate branch that no covered testbench selects, and a file that no covered
testbench compiles, add nothing to either total. The report names every
shipped RTL file without points.

The 8x8 testbenches (``top``, ``top_stream`` and ``mesh_default``) are built
without coverage, because their router and interface libraries for the
default configuration would have to be rebuilt with coverage in every CI run.
The default configuration's RTL is therefore counted only where a unit
testbench uses it.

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

Only code that cannot run in any configuration that the testbenches build is
excluded. Each entry of ``dv/coverage/exclusions.txt`` gives the file, the line
range and the reason.

Cover points
------------

``dv/coverage/cover_points.txt`` lists every cover point of the test plans in
:doc:`verification_mesh` and :doc:`verification_top` with the tests that hit
it. A point is hit when at least one of its tests passed in the last run of
its list, from ``make test`` or ``make measure``. ``bench/*`` stands for every
test of that testbench's CI list. :doc:`verification_stream` has no cover-point
table, so the stream build adds no points.
