# Formal proofs

`make formal` calls `dv/formal/run.sh`, which runs from the repository root
every proof and every harness simulation of `dv/formal/` and of each
`dv/formal_*/` folder.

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
- A run passes when it exits with status 0, one of its last five output
  lines contains the word `PASS`, and its log holds no `%Error`. Each run
  has `SIM_TIMEOUT` seconds (default 600).
- A folder with neither a `.sby` file nor a `sim.txt` is reported as a
  failure, because an empty proof folder is a check that cannot run.

## Results

The script prints one `[pass]` or `[FAIL]` line per task and per run, with
its wall time, and ends with `N passed, M failed`. It exits non-zero when
anything failed.
