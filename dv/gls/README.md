# Gate-level checks

`make gls` checks the netlist that `make synth` writes for `thy_top` at the
default build. It runs outside CI and fails when the netlist, a cell model or a
macro model is missing. You need Verilator 5.052, Icarus Verilog 13, the ASAP7
models under `$FLOW_HOME/platforms/asap7/verilog/stdcell` and about 2.5 GB of
memory.

```
make synth
make gls
```

The script prints its progress and ends with one line per check. It exits
non-zero when a check fails.

```
gls: smoke PASS
gls: reset PASS
```

| Check | Simulator | Passes when |
|---|---|---|
| `smoke` | Verilator | The `smoke` case at the default build passes in the top-level testbench with the netlist in place of the RTL. Every record and its cycle, the port latency formula and the counters are checked against the model. |
| `reset` | Icarus | With every flop starting at X and every input idle, each control output is 0 or 1 after every rising edge of the 8 reset cycles and of the 16 cycles after the release. |

The control outputs are `s_axis_tready`, `m_axis_tvalid`, `s_axi_awready`,
`s_axi_wready`, `s_axi_bvalid`, `s_axi_arready`, `s_axi_rvalid`, `pready` and
`pslverr`. The reset check also requires unknown data outputs before the first
edge, which shows that the flops did start at X. It prints the state of the
control outputs after every edge it checks.

## Smoke test

The testbench is built with `THY_GLS` defined. It then leaves out the selector
monitor and the bound checkers of `rtl/chk`, because a flat netlist has none of
the RTL units they bind to. It clocks the netlist 0.1 ns after its own clock
and moves the netlist's reset 0.2 ns after its own, so its monitors always read
the outputs of the cycle before.

The combinational cells use the ASAP7 `*RVT*.v` models and `empty.v` where they
lie, and the macros use the models in `dv/macros`. The flop `DFFHQx4_ASAP7_75t_R`
comes from `thy_gls_cells.v` instead of the library. Verilator runs the
library's flop primitive as soon as the clock rises, so a flop fed straight
from another flop takes the new value in the same cycle. The model in
`thy_gls_cells.v` keeps the library's function with a nonblocking update. The
script fails if the netlist uses another sequential cell.

Verilator cannot build the 236,000 instances of the netlist as one model in
reasonable time or memory. Its inlining time grows as the square of the
instance count, and one model of the whole netlist passed 4 GB after 20
minutes of Verilation. `split_netlist.py` therefore
repackages the netlist into partitions of at most 100,000 instances, grouped by
the unit that each instance's named nets belong to, and writes a `thy_top` with
the original ports that connects them. No cell or connection changes, and the
script traces every pin read back to its driver before it writes the files.
Each partition is verilated on its own as a library (`--lib-create`), and the
testbench links the libraries. A second run reuses the libraries and the
testbench while the netlist and the sources are unchanged.

## Run times

These figures come from `make gls` on the 168,566-instance netlist of the
current RTL, which splits into two partitions, with two cores on a machine
shared with two layouts.

| Step | Time | Peak memory |
|---|---|---|
| Split into partitions | 18 s | |
| Verilate and compile the partitions | 12.4 min | 1.8 GB |
| Build the testbench | 29 s | |
| Simulate the smoke case (222,000 cycles) | 86 s | |
| Reset check in Icarus, compile and run | 47 s | |

## Options

`run_gls.py` takes these options, and `make gls` passes the first two.

| Option | Default | Meaning |
|---|---|---|
| `--netlist` | `build/synth/results/asap7/thy_top/base/1_2_yosys.v` | netlist to check |
| `--build` | `build/gls` | work folder |
| `--checks` | `smoke,reset` | checks to run |
| `--params` | `8,32,7,4` | build the smoke case is generated for, which must be the netlist's |
| `--seed` | 1 | random initial state of the smoke test |
| `--max-cells` | 100000 | instances per partition |
| `--opt` | 1 | C++ optimization level of the models |
| `--timeout` | 14400 | seconds allowed for each step |
