# Gate-level checks

`make gls` checks the netlists that `make synth` writes at the default build,
first the engine (`thy_top`) and then the coincidence processor
(`thy_coin_top`). `make gls-engine` and `make gls-coin` check one block each.
The checks run outside CI and fail when the netlist, a cell model or a macro
model is missing. You need Verilator 5.052, Icarus Verilog 13, the ASAP7 models
under `$FLOW_HOME/platforms/asap7/verilog/stdcell` and about 3.5 GB of memory.

```
make synth
make gls
```

The script prints its progress and ends with one line per check, and the
lines of the coincidence processor name the block. It exits non-zero when a
check fails, and `make gls` runs the second block even when the first fails.

```
gls: smoke PASS
gls: reset PASS
gls: coin smoke PASS
gls: coin reset PASS
```

| Check | Simulator | Passes when |
|---|---|---|
| `smoke` | Verilator | The `smoke` case at the default build passes in the top-level testbench with the netlist in place of the RTL. Every record and its cycle, the port latency formula and the counters are checked against the model. |
| `reset` | Icarus | With every flop starting at X and every input idle, each control output is 0 or 1 after every rising edge of the 8 reset cycles and of the 16 cycles after the release. |
| `coin smoke` | Verilator | The coincidence processor `smoke` case at the default build passes in its top-level testbench with the netlist in place of the RTL, and `dv/coin/model/check.py` passes the run as in the RTL regression. |
| `coin reset` | Icarus | As `reset`, for the coincidence processor's control outputs. |

The control outputs are `s_axis_tready`, `m_axis_tvalid`, `s_axi_awready`,
`s_axi_wready`, `s_axi_bvalid`, `s_axi_arready`, `s_axi_rvalid`, `pready` and
`pslverr`. The coincidence processor's are every bit of `s_axis_tready`,
`m_axis_tvalid`, `pready` and `pslverr`. The reset check also requires unknown
data outputs (`m_axis_tdata`, `prdata` and, for the engine, `s_axi_rdata`)
before the first edge, which shows that the flops did start at X. It prints
the state of the control outputs after every edge it checks.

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

Verilator cannot build a whole netlist as one model in reasonable time or
memory. Its inlining time grows as the square of the instance count, and one
model of an earlier 236,000-instance engine netlist passed 4 GB after 20
minutes of Verilation. `split_netlist.py` therefore repackages the netlist
into partitions of at most 100,000 instances, grouped by the unit that each
instance's named nets belong to, and writes a `thy_top` with the original ports
that connects them. No cell or connection changes, and the
script traces every pin read back to its driver before it writes the files.
Each partition is verilated on its own as a library (`--lib-create`), and the
testbench links the libraries. A second run reuses the libraries and the
testbench while the netlist and the sources are unchanged.

## Coincidence processor

The coincidence processor testbench in `dv/coin/tb` has no gate-level build.
`thy_coin_gls_top.sv` therefore takes the name `thy_coin_top`, delays the clock
by 0.1 ns and the reset by 0.2 ns, and instantiates the netlist, which the
split renames to `thy_coin_gls_netlist`. The netlist is split and its
partitions are built as libraries as for the engine, with the same flop model.
`dv/coin/tb/run_tests.py` then builds the testbench with `--dut` on the shell,
the rebuilt top and the libraries, runs the case and calls the checker. The
bound checkers of `rtl/coin/chk` are left out, because `--dut` replaces the
file list.

The coincidence processor's partitions are compiled with `-O0`. At `-O1` GCC
spent about 15 minutes on one 8 MB file of a 90,000-instance partition, and
48 s on a file of the same size at `-O0`. The smoke case is only 3,017 cycles
long, so the slower model costs little. Before it compiles a model, the script removes the objects and the
precompiled header left by another optimization level, because make does not
see the change.

The script fails the smoke check when the runner fails, when the first line of
the runner's `build.log` names `rtl/coin/thy_coin_top.sv` or lacks the shell,
when `sim.log` reports other build sizes, or when the run took no single or
gave no record. A netlist whose `s_axis_tvalid` width differs from the stream
count of `--params` fails both checks before anything is built. The reset
harness `thy_coin_gls_reset.v` takes the stream count from the macro
`THY_COIN_N_STREAMS`, which the script sets from `--params`.

To check a netlist of another build, give its build name, for example:

```
python3 dv/gls/run_gls.py --top thy_coin_top --params small \
    --netlist WORK/results/asap7/thy_coin_top/base/1_2_yosys.v --build build/gls_coin_small
```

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

The coincidence processor's figures come from `run_gls.py --top thy_coin_top`
on the 323,258-instance netlist of the default build, which splits into four
partitions, with two cores on a machine shared with a layout and a synthesis.
The whole run took 18 minutes.

| Step | Time | Peak memory |
|---|---|---|
| Split into partitions | 29 s | |
| Verilate and compile the partitions at `-O0` | 14.9 min | 1.7 GB |
| Build the testbench | 46 s | |
| Simulate the smoke case (3,017 cycles) | 30 s | |
| Reset check in Icarus, compile and run | 115 s | 3.2 GB |

## Options

`run_gls.py` takes these options. `make gls-engine` passes `--netlist`,
`--flow-home` and `--build`, and `make gls-coin` also passes `--top` and
`--params`.

| Option | Default | Meaning |
|---|---|---|
| `--top` | `thy_top` | design the netlist holds, `thy_top` or `thy_coin_top` |
| `--netlist` | `build/synth/results/asap7/TOP/base/1_2_yosys.v` | netlist to check |
| `--build` | `build/gls`, or `build/gls_coin` for `thy_coin_top` | work folder |
| `--flow-home` | `$FLOW_HOME`, else `/opt/orfs/flow` | OpenROAD flow folder that holds the ASAP7 cell models |
| `--checks` | `smoke,reset` | checks to run |
| `--params` | `8,32,7,4`, or `default` for `thy_coin_top` | build the smoke case is generated for, which must be the netlist's, a build name for `thy_coin_top` |
| `--seed` | 1 | random initial state of the smoke test |
| `--max-cells` | 100000 | instances per partition |
| `--opt` | 1, or 0 for `thy_coin_top` | C++ optimization level of the models |
| `--timeout` | 14400 | seconds allowed for each step |
