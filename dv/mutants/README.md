# Mutant table

`mutants.tsv` lists deliberate test bugs: one-line faults that are applied to
a copy of the RTL, never to the product, to show that the named test catches
them. `draw.py` drew the 30 lines once with `shuf` on a fixed seed across the
unit sources, half of them in control logic, and picked each fault from its
fixed list of operators. The table was committed before any run. A row leaves
it only if it does not build or its line is gone, and later draws only add
rows.

Rows M42 to M51 come from one later draw of ten rows, made with the default
seed over the router units, the configuration tree stage, the node status
combiner and the reset release stage:

```sh
dv/mutants/draw.py --seed 2026 --count 10 --first 42 --tests dv/mutants/tests.tsv \
  rtl/router/cld_input_unit.sv rtl/router/cld_route.sv rtl/router/cld_vc_alloc.sv \
  rtl/router/cld_sw_alloc_xbar.sv rtl/router/cld_router.sv rtl/top/cld_cfg_stage.sv \
  rtl/top/cld_node_status.sv rtl/common/cld_rst_stage.sv
```

Of the 244 candidate lines in those files, 15 lie in the three
configuration and reset files, and all ten drawn lines fell in the router
units.

Row M52 was not drawn. It is the access-point region bound of
`cld_ni_net_regs` (`<` to `<=` on the number of regions), which the register
test kills by reading the access-point table of a region past the last.
`draw.py` never offers its line, because a continuation line holds no
assignment.

`make mutants` runs every row whose file or folder is listed in
`enabled.txt`. A row is killed when its test fails, including by the
testbench's cycle watchdog or an assertion. A build error or a wall-clock
time-out is not a kill. A row whose test is `eqy/<module>` is an equivalent
mutant: the run proves that module of the copy equal to the source with eqy
at its default parameters, and fails the row if the proof does not close. A
survivor fails the run unless the table gives a waiver with its reason, and
at most two rows are waived.

Rows are enabled unit by unit once the unit's own tests pass and its rows are
killed.
