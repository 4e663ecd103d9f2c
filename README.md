# Mackerel-IOCU

Mackerel-IOCU is an I/O coherence bridge for a data-center accelerator SoC. It
takes AXI4 bursts from a PCIe root port, splits them into 64-byte line
operations and runs each line as one transaction on a sliced coherent fabric
port toward the CPU home nodes. It holds no coherent state. It keeps order:
posted writes of a stream become visible in arrival order at one line per
cycle, and a write that fails aborts every later uncommitted write of its
stream, so a flag never becomes visible over lost data.

```
              +------------------------------------------------------------+
  AXI4 slave  |  mkc_axi_frontend        mkc_order_engine                  |
  AW W AR --->|  skid buffers,           age matrix, commit pick,          |
  B R    <----|  splitters, line         read fences, line hazard CAM      |
  (512 bit)   |  assembly, write buffer                                    |
              |        |                        |                          |  fabric port
              |  mkc_wr_tracker          mkc_rd_tracker                    |  req (2 lanes),
              |  write lines, bursts,    read lines, read buffer,          |<-> rsp, data
              |  B ordering              R reorder                         |  each way,
              |        |                        |                          |  credits
              |  mkc_fabric_port: credits, formatting, RX decode, retry    |
              |                                                            |
  APB4   <--->|  mkc_regs               mkc_containment: timeouts, stream  |
  irq    <----|                         states, abort, error log          |
              +------------------------------------------------------------+
```

## Features

- AXI4 slave with 48-bit addresses and 10-bit IDs; AxUSER carries the stream,
  relaxed-ordering and no-snoop bits; WUSER and RUSER carry poison per 8 bytes.
- INCR, WRAP and FIXED bursts, narrow and unaligned transfers, partial writes
  from strobes.
- 32 ordering streams, early or late B per stream, per-ID order of B and R.
- Fabric port with two request lanes toward the home, credits per channel and
  lane, retry with reserved credit grants.
- SECDED on the write and read buffers, per-stream timeouts, containment,
  error log and interrupt, drain and re-enable through APB4 registers.

The documents in `doc/` are *Mackerel-IOCU interface* (the specification of
everything seen at the ports and registers), *Mackerel-IOCU design* (the
microarchitecture), *Mackerel-IOCU verification* (the test plan), *Design
review* and *Protocol models*. Software uses the register header in `rtl/`.

## Parameters

| parameter | default | tested range |
|---|---|---|
| DATA_WIDTH | 512 | 256, 512 |
| NUM_WR_TRACKERS | 64 | 8 to 128 |
| NUM_RD_TRACKERS | 96 | 8 to 128 |
| NUM_STREAMS | 32 | 1 to 32 |
| NUM_SLICES | 8 | 1, 2, 4, 8 |

## Running

The test command, which CI runs through `.ci/run`:

```
make lint test elab
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped configuration |
| `make test` | unit and top-level tests listed in `dv/tests.list`, on fixed seeds |
| `make elab` | Yosys reads the design through slang and checks for latches, loops and drivers |
| `make model` | the rumur protocol models (outside CI) |
| `make formal` | SymbiYosys proofs on the ordering engine at 4 write and 4 read trackers and 2 streams (outside CI) |
| `make mutants` | the one-line faults of `dv/mutants/table.tsv`, each applied to a copy of the tree (outside CI) |
| `make synth` | the default design through Yosys with the ASAP7 libraries, timed at 333 MHz (outside CI) |

`TESTS=<regex> make test` runs a subset. Build products go to `build/`.
`make mutants MUTANT_ARGS='--units frontend --jobs 2'` runs one unit's mutant rows. A row is found
by its old text, so edits that move lines do not break it, and `dv/mutants/run.sh --relocate`
rewrites the line numbers of moved rows in the table.

## Results

Figures from the runs named in the last column. Each figure names the make target that measured it.

| figure | target | measured | measured by |
|---|---|---|---|
| strictly ordered full-line writes, one stream, 8 slices, completion 30 to 60 cycles | 0.9 lines per cycle | 0.909, tracker lifetime 70.5 cycles | `make test` (`top_wr_throughput_default`) |
| the same with 10% of requests retried | 0.75 lines per cycle | 0.725, tracker lifetime 89.2 cycles (missed) | `make test` (`top_wr_throughput_retry_default`) |
| reads, 16 random IDs, bursts of 1 to 8 lines, latency 60 to 100 | 0.9 lines per cycle | 0.946, slot lifetime 100.3 cycles | `make test` (`top_rd_throughput_default`) |
| strict reads and writes in one stream at once | 0.66 lines per cycle each way | writes 0.698, reads 0.595 (missed) | `make test` (`top_mixed_throughput_default`) |
| commit rate of the ordering engine with every completion present | 1 line per cycle | 1.000 at 8, 32, 64 and 128 write trackers | `make test` (`order_engine_*`) |
| failing completion to interrupt | 16 cycles | not measured yet | |
| default design at 333 MHz, ASAP7, before placement | no negative slack | worst setup slack -0.134 ns at the slow corner (780 endpoints, all in the ordering engine), worst hold slack -0.002 ns at the fast corner (flops into the register-file macros, before clock tree and hold repair), 430,827 cells, 63,704 um2, 49 minutes | `make synth` |
| message model (2 streams, 2 slices, 3 write tags, 1 read tag) | no error, no deadlock | 3,328,046 states, no error | `make model` |
| commit pipeline cycle model (1 stream, 3 tags, 1 fence entry) | no error, no deadlock | 399,254 states, no error | `make model` |
| one-line RTL faults of the mutant table killed by the run each row names | 30, at most 2 waived | 28 killed, 2 waived | `make mutants` |
| ordering engine: age rows, abort vector, commit pick, fence bits, line CAM | proved | all pass by k-induction at depth 1 (4 write and 4 read trackers, 2 streams) | `make formal` |

The first synthesis run gave -0.293 ns on a chain through five units; registering the timeout compare in the containment unit cut it, and the second run above is the best figure so far.

## Known issues

Every failing test, missed target and feature not yet built, a line and a reason each. Failing
runs listed in `dv/known_failures.list` are reported as XFAIL and do not fail `make test`.

Failing tests:

- `top_regs_basic_default`, `top_regs_basic_large`, `top_regs_basic_small`: the B mode and the
  stream state are read when a burst leaves the AW input buffer, not in the cycle of its AW
  handshake as the specification requires, so an `S_CTRL` write that lands while the burst
  still waits changes its mode.
- `top_rand_drop_mixed`: with 1% of home responses dropped, writes younger than a timed-out
  write of the stream get their completions but are never acknowledged, and their lines stay
  blocked at the home until the cycle watchdog fires.
- `top_log_events_mixed`: device poison and buffer single-bit events (types 10 to 12) are
  counted but never written to the error log, which the specification requires, so the
  counters add up to more than the records popped plus those lost.

Missed targets (each is the requirements' figure, measured by `make test`):

- `top_wr_throughput_retry_default`: 0.725 lines per cycle with 10% of requests retried,
  against 0.75; a tracker lives 89.2 cycles where the budget allows about 83.
- `top_mixed_throughput_default`: strict reads reach 0.595 lines per cycle against 0.66 while
  writes reach 0.698; a strict read burst waits about 259 cycles from AR to its first request.
- `make synth`: worst setup slack -0.134 ns at the slow corner after two attempts. Every failing
  endpoint is in the ordering engine, on the path from a decoded fabric completion through the
  failure hold into the read fence FIFOs. Hold at the fast corner misses by 0.002 ns into the
  register-file macros, which the clock tree and hold repair of a layout would address.

Not yet built or not yet run:

- Directed top-level tests of the error paths and corner cases: a retried write older than
  completed successors, a failure after every successor has completed, a timeout in the cycle
  of its late completion, a partial write with a double-bit buffer error, re-enabling a stream
  with reads in flight, drain and re-enable through APB (design review rows R6 to R9 have no
  top-level test yet).
- The failing-completion-to-interrupt latency is checked by an assertion in the containment
  checker (16 cycles) but not measured and printed by a test.
- A directed test for the protocol model's tag-reuse counterexample (*Protocol models*): the
  home obligation is in the specification, and the home model does not yet hold requests on it.
- The mutant table (`dv/mutants/table.tsv`, 30 deliberate test bugs, 15 in control logic) has
  been run. 28 rows are killed by the run each row names, and two survivors are equivalent at
  the ports and waived with their reasons in `dv/mutants/waivers.tsv` (m013 in the read fence,
  m024 in the write tracker). Neither has an equivalence proof, because an eqy setup at the
  default sizes split into about 2,000 partitions and did not finish. No unit's share is in CI
  yet. `make formal` runs outside CI and covers only the ordering engine. `make coverage` and
  `make pnr` do not exist yet.
- An error completion of a write that was already aborted counts as a new failure, so after a
  re-enable it can contain the stream again and abort writes accepted since.
- A log record that waits in its holding register reads its line address when it enters the
  log, so if its tracker was reused meanwhile the record carries the new line.
- The RTL has not been run through `verible-verilog-format`.
