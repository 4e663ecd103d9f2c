# Gate-level checks

We run two checks on a netlist of the bridge (`mkc_iocu`) or the home (`mkc_home`) from the synthesis step of the OpenROAD flow (`1_2_yosys.v` in the flow's results folder). Both are started by one script:

```
dv/gate/run.sh <netlist> <config> [run name...]
```

The configuration is a name from `dv/configs.list` and must be the one the netlist was synthesized for. A configuration named `home_<size>` selects the home, and any other the bridge. Run names are top-level lines of `dv/tests.list` for that configuration (bench `top` or `home`), and `top_rand_<config>` or `home_rand_<size>` is run when none is given. `make pnr` runs the script on the `small` and `home_small` netlists. `JOBS` sets the Verilator threads and compile jobs (4 when unset). The script prints one `PASS` or `FAIL` line per check and exits non-zero if any line is `FAIL`. A missing netlist, tool or run line, a build failure, a crash or a time-out is reported as `FAIL`. `BUILD` selects the build folder, as for `make test`.

| Line | Tool | Check |
| --- | --- | --- |
| `gate_x_reset` | Icarus | bridge control outputs known after reset, starting from X |
| `gate_x_reset_home` | Icarus | home control outputs known after reset, starting from X |
| `gate_verilator_<run>` | Verilator | top-level testbench run against the netlist (`top_` is dropped from the run name) |

## Top-level testbench on the netlist

The testbench, its tests, the reference model and the home model are built as for the RTL runs, with the same Verilator options, seed and plusargs, and the same pass rule. The RAM macros are the models in `dv/models`, which the RTL runs also use when `MKC_ASAP7_MACROS` is defined. The netlist's top module is renamed `mkc_iocu_netlist` or `mkc_home_netlist`, and `mkc_iocu_shell.sv` or `mkc_home_shell.sv` takes the place of the top so that the testbench can still set its parameters. Yosys turns each unpacked CPU port array of the home into one vector with port 0 in its top bits, and the home's shell packs and unpacks the arrays in that order.

The stock ASAP7 cell models cannot be used in Verilator. Their flops are UDP tables fed by the delayed nets of `$setuphold` checks in specify blocks, and Verilator ignores specify blocks, so those nets are left undriven. The cell models are instead written by Yosys from the `function`, `ff` and `latch` groups of the TT Liberty files (`read_liberty` then `write_verilog`). Cells without a function in the Liberty files, such as the clock gates, are not modelled. The flow does not use them.

Some parts of the RTL runs are left out:

- The bound checkers, the read probe and the RAM injection hooks are not built, because they bind to RTL module and signal names that the netlist does not keep. The home's port checker is the exception. It sees only the ports of `mkc_home`, so it is bound to the shell and checks the netlist's ports.
- The forces on registers and the reads of checker hit counts by RTL name are compiled only when `MKC_TB_RTL_NAMES` is defined, as the RAM injection code is only with `MKC_TB_RAM_INJECT`. The gate-level build defines neither, so a test that needs them fails at once on a netlist and is not run.
- Only the data width, and on the home the CPU port count, can be seen at the ports. The script checks them against the configuration, but a netlist with other tracker, stream or snoop filter sizes is not detected before the run.

## X from reset

`tb_gate_reset.sv` instantiates the bridge's netlist with the stock cell models, whose flops start at X in Icarus. Every input is driven: valids, credits and `apb_psel` are low, the ready inputs are high and every payload carries a fixed pattern. The clock runs for three cycles with every flop at X, and `rst_n` is then held low for four cycles and released between clock edges. The following outputs must be 0 or 1 in the rest of that cycle and in each of the next 64 cycles:

- `axi_awready`, `axi_wready`, `axi_bvalid`, `axi_arready`, `axi_rvalid`
- `fab_txreq_rd_valid`, `fab_txreq_wr_valid`, `fab_txrsp_valid`, `fab_txdat_valid`
- `fab_rxreq_credit`, `fab_rxrsp_credit`, `fab_rxdat_credit`
- `apb_pready`, `irq`

`tb_gate_reset_home.sv` does the same for the home. Its valids and credits are low, `mem_awready`, `mem_wready` and `mem_arready` are high, `slice_id` is 0, and `io_link_rst_n` is asserted and released with `rst_n`. The outputs that must be known are:

- `io_rxreq_rd_credit`, `io_rxreq_wr_credit`, `io_rxrsp_credit`, `io_rxdat_credit`
- `io_txreq_valid`, `io_txrsp_valid`, `io_txdat_valid`
- `cpu_rxreq_credit`, `cpu_rxrsp_credit`, `cpu_rxdat_credit`, every bit
- `cpu_txreq_valid`, `cpu_txrsp_valid`, `cpu_txdat_valid`, every bit
- `mem_awvalid`, `mem_wvalid`, `mem_bready`, `mem_arvalid`, `mem_rready`
- `apb_pready`, `irq`, `irq_fatal`

Either bench also fails when none of these outputs is X before reset, because the check would then prove nothing. Icarus cannot read the packages, so the widths of the fabric and CPU port structs are written into the benches. A port width that differs from the netlist is a failure.

## Size and run time

The small bridge configuration synthesizes to about 97,000 cells. Its Verilator build takes about 8 minutes on four jobs, with a peak of about 2.3 GB in Verilator and about 1.2 GB for each C++ compile, and each top-level run then takes seconds. The Icarus check takes under two minutes. Verilator's time and memory grow roughly with the cell count, so the default configuration (about 545,000 cells) needs about 13 GB and should not be built next to a layout run. It has not been built yet.

The small home configuration synthesizes to 247,847 cells. For an earlier form of its RTL (about 273,000 cells), synthesis took about 18 minutes, the Verilator build 31 minutes on two jobs with a peak of about 5 GB in Verilator, the `home_rand_small` run 13 seconds and the Icarus check about a minute.
