# Gate-level checks

`make gls` checks the netlist that `make synth` writes for `thy_top` at the
default build. It runs outside CI, and it fails when the netlist, a cell model
or a macro model is missing. You need Verilator 5.052, Icarus Verilog 13, the
ASAP7 cell models under `$FLOW_HOME/platforms/asap7/verilog/stdcell` and about
2.5 GB of memory.

```
make synth
make gls
```

The script prints its progress and ends with one line per check:

```
gls: smoke PASS
gls: reset PASS
```

| Check | Simulator | What passes |
|---|---|---|
| `smoke` | Verilator | The `smoke` case at the default build passes in the top-level testbench with the netlist in place of the RTL: every record and its cycle, the port latency formula and the counters against the model. |
| `reset` | Icarus | With every flop starting at X and every input idle, each control output is 0 or 1 after every rising edge of the 8 reset cycles and the 16 cycles after the release. |

The control outputs are `s_axis_tready`, `m_axis_tvalid`, `s_axi_awready`,
`s_axi_wready`, `s_axi_bvalid`, `s_axi_arready`, `s_axi_rvalid`, `pready` and
`pslverr`. The reset check also requires data outputs to be unknown before the
first edge, which shows that the flops did start at X.

## Smoke test

The cell models are the ASAP7 `*RVT*.v` files and `empty.v`, read where they
lie, and the macros use the models in `dv/macros`. The testbench is built with
`THY_GLS` defined. It then leaves out the selector monitor and the bound
checkers of `rtl/chk`, because a flat netlist has none of the RTL units they
bind to. It also clocks the netlist 0.1 ns after its own clock and
releases the netlist's reset 0.2 ns after its own, because Verilator updates a
cell flop as soon as its clock rises and a monitor on the same edge would
otherwise see the new value.

Verilator cannot build the flat netlist as one model in reasonable time or
memory. Inlining 236,000 cell instances grows as the square of their number,
and the build passes 4 GB before inlining ends. `split_netlist.py` therefore
repackages the netlist into partitions of at most 100,000 instances, grouped
by the unit each instance's named nets belong to, and writes a `thy_top` with
the original ports that connects them. No cell or connection changes, and the
script traces every pin read back to its driver before it writes the files.
Each partition is verilated on its own as a library (`--lib-create`), and the
testbench links the libraries.

## Options

`run_gls.py` takes these options, and `make gls` passes the first two.

| Option | Default | Meaning |
|---|---|---|
| `--netlist` | `build/synth/results/asap7/thy_top/base/1_2_yosys.v` | netlist to check |
| `--build` | `build/gls` | work folder |
| `--checks` | `smoke,reset` | checks to run |
| `--seed` | 1 | random initial state of the smoke test |
| `--max-cells` | 100000 | instances per partition |
| `--opt` | 1 | C++ optimization level of the models |
| `--timeout` | 14400 | seconds allowed for each step |

A second run reuses the partition libraries and the testbench while the
netlist and the sources are unchanged.
