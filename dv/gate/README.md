# Gate-level checks

We run two checks on a netlist from the synthesis step of the OpenROAD flow (`1_2_yosys.v` in the flow's results folder). Both are started by one script:

```
dv/gate/run.sh <netlist> <config> [run name...]
```

The configuration is a name from `dv/configs.list` and must be the one the netlist was synthesized for. Run names are top-level lines of `dv/tests.list` for that configuration, and `top_rand_<config>` is run when none is given. The script prints one `PASS` or `FAIL` line per check and exits non-zero if any line is `FAIL`. A missing netlist, tool or run line, a build failure, a crash or a time-out is reported as `FAIL`. `BUILD` selects the build folder, as for `make test`.

| Line | Tool | Check |
| --- | --- | --- |
| `gate_x_reset` | Icarus | control outputs known after reset, starting from X |
| `gate_verilator_<run>` | Verilator | top-level testbench run against the netlist |

## Top-level testbench on the netlist

The testbench, its tests, the reference model and the home model are built as for the RTL runs, with the same Verilator options, seed and plusargs, and the same pass rule. The RAM macros are the models in `dv/models`, which the RTL runs also use when `MKC_ASAP7_MACROS` is defined. The netlist's top module is renamed `mkc_iocu_netlist`, and `mkc_iocu_shell.sv` takes the place of `mkc_iocu` so that the testbench can still set its parameters.

The stock ASAP7 cell models cannot be used in Verilator. Their flops are UDP tables fed by the delayed nets of `$setuphold` checks in specify blocks, and Verilator ignores specify blocks, so those nets are left undriven. The cell models are instead written by Yosys from the `function`, `ff` and `latch` groups of the TT Liberty files (`read_liberty` then `write_verilog`). Cells without a function in the Liberty files, such as the clock gates, are not modelled. The flow does not use them.

Some parts of the RTL runs are left out:

- The bound checkers, the read probe and the RAM injection hooks are not built, because they bind to RTL module and signal names that the netlist does not keep.
- The forces on registers and the reads of checker hit counts by RTL name are compiled only when `MKC_TB_RTL_NAMES` is defined, as the RAM injection code is only with `MKC_TB_RAM_INJECT`. The gate-level build defines neither, so a test that needs them fails at once on a netlist and is not run.
- Only the data width can be seen at the ports. The script checks it against the configuration, but a netlist with other tracker or stream counts is not detected before the run.

## X from reset

`tb_gate_reset.sv` instantiates the netlist with the stock cell models, whose flops start at X in Icarus. Every input is driven: valids, credits and `apb_psel` are low, the ready inputs are high and every payload carries a fixed pattern. The clock runs for three cycles with every flop at X, and `rst_n` is then held low for four cycles and released between clock edges. The following outputs must be 0 or 1 in the rest of that cycle and in each of the next 64 cycles:

- `axi_awready`, `axi_wready`, `axi_bvalid`, `axi_arready`, `axi_rvalid`
- `fab_txreq_rd_valid`, `fab_txreq_wr_valid`, `fab_txrsp_valid`, `fab_txdat_valid`
- `fab_rxreq_credit`, `fab_rxrsp_credit`, `fab_rxdat_credit`
- `apb_pready`, `irq`

The bench also fails when none of these outputs is X before reset, because the check would then prove nothing. Icarus cannot read `mkc_pkg`, so the widths of the fabric structs are written into the bench. A port width that differs from the netlist is a failure.

## Size and run time

The small configuration synthesizes to about 97,000 cells. Its Verilator build takes about 8 minutes on four jobs, with a peak of about 2.3 GB in Verilator and about 1.2 GB for each C++ compile, and each top-level run then takes seconds. The Icarus check takes under two minutes. Verilator's time and memory grow roughly with the cell count, so the default configuration (about 545,000 cells) needs about 13 GB and should not be built next to a layout run. It has not been built yet.
