# Formal proofs

`make formal` calls `dv/formal/run.sh`, which runs from the repository root
every proof and every harness simulation of `dv/formal/` and of each
`dv/formal_*/` folder. While you work on one folder, you can set
`FORMAL_FOLDERS` to a space-separated list of folders (for example
`dv/formal_mesh`) to run only those. The script then says so in its output,
and such a run does not stand for `make formal`.

## Proofs

- Every `*.sby` file of those folders is run, every task of its `[tasks]`
  section. A file without a `[tasks]` section runs once as a single task.
- `sby` is started from the repository root as
  `sby -f -d <build>/formal/<folder>/<file>_<task> <folder>/<file>.sby <task>`.
  SymbiYosys resolves `[files]` entries relative to the working directory,
  so name them from the repository root (`rtl/router/cld_router.sv`,
  `dv/formal_mesh/...`).
- A task passes only when its `status` file reads `PASS`. FAIL, ERROR,
  UNKNOWN, a missing status and a time-out all fail it. Each task has
  `TASK_TIMEOUT` seconds (default 1200) of wall time.
- Tasks and simulations run `FORMAL_JOBS` at a time (default: the cores
  the script may use, as `nproc` reports them), each on one core, so a task
  must not start more than one solver.

## Simulations

- A folder lists its Verilator runs in `sim.txt`, one run per line:
  `<top module> <file list> [plusargs...]`. The file list is named relative
  to the folder, and the paths inside it are relative to the repository
  root. Blank lines and lines starting with `#` are ignored.
- Each run is built with
  `verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style`
  and the top named on its line, with the generated C++ and the runtime
  compiled at `OPT_FAST` (default `-O1`), then run with `+verilator+seed+1`
  and the line's plusargs.
- Simulations share the pool of `FORMAL_JOBS` jobs with the proof tasks and
  are started after every proof task has been started. Each build uses one
  compile job.
- A folder may list Verilator libraries in `libraries.txt`, one per line:
  `<library top module> <file list>`. Before its simulations are built, each
  library is built with `--lib-create`, named from the top with `_lib`
  replaced by `_prot`, and its wrapper and archive are added to the sources
  of every simulation of the folder. The mesh harness takes its routers from
  such a library through the shell `dv/formal_mesh/lib/cld_router.sv`,
  because Verilator writes the code of each of its sixteen router instances
  out separately and the build took more than seven minutes.
- The simulations compile through `ccache` when it is installed, with the
  cache in `CCACHE_DIR` (the Makefile keeps it in the build folder), so the
  Verilator runtime is compiled once for the testbenches and simulations of
  a run.
- A run passes when it exits with status 0, one of its last five output
  lines contains the word `PASS`, and its log holds no `%Error`. Each run
  has `SIM_TIMEOUT` seconds (default 600).
- A folder with neither a `.sby` file nor a `sim.txt` is reported as a
  failure, because an empty proof folder is a check that cannot run.

## Results

The script prints one `[pass]` or `[FAIL]` line per task and per run, with
its wall time and processor time (user and system, of the job and its
children), and ends with `N passed, M failed`. It exits non-zero when
anything failed.
