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
| `make formal` | SymbiYosys proofs on the ordering engine and the failure hold of the containment unit at 4 write and 4 read trackers and 2 streams (outside CI) |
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
| strictly ordered full-line writes, one stream, 8 slices, completion 30 to 60 cycles | 0.9 lines per cycle | 0.918, tracker lifetime 70.0 cycles | `make test` (`top_wr_throughput_default`) |
| the same with 10% of requests retried | 0.75 lines per cycle | 0.763, tracker lifetime 84.5 cycles | `make test` (`top_wr_throughput_retry_default`) |
| reads, 16 random IDs, bursts of 1 to 8 lines, latency 60 to 100 | 0.9 lines per cycle | 0.951, slot lifetime 100.5 cycles | `make test` (`top_rd_throughput_default`) |
| strict reads and writes in one stream at once | 0.66 lines per cycle each way | writes 0.700, reads 0.699, AR to first read request 77 cycles | `make test` (`top_mixed_throughput_default`) |
| commit rate of the ordering engine with every completion present | 1 line per cycle | 1.000 at 8, 32, 64 and 128 write trackers | `make test` (`order_engine_*`) |
| failing completion to interrupt | 16 cycles | 4 cycles, worst over every failing completion of the error runs | `make test` (`top_rand_errors_*`, `top_fail_after_completed_*`, `top_relaxed_fence_*`, `top_reenable_reads_*`) |
| default design at 333 MHz, ASAP7, before placement | no negative slack | worst setup slack -0.128 ns at the slow corner (738 endpoints, all in the ordering engine, worst path from the fabric port's RX decode through the write tracker and containment into the read fence FIFO), worst hold slack -0.002 ns at the fast corner (flops into the register-file macros, before clock tree and hold repair), 432,259 cells, 63,861 um2, 87 minutes on a shared machine (cells per unit in *Mackerel-IOCU design*, section "Area") | `make synth` |
| message model (2 streams, 2 slices, 3 write tags, 1 read tag) | no error, no deadlock | 3,328,046 states, no error | `make model` |
| commit pipeline cycle model (1 stream, 3 tags, 1 fence entry) | no error, no deadlock | 453,206 states, no error | `make model` |
| ordering engine: age rows, abort vector, commit pick, no commit after an older failure, fence bits, line CAM; containment: failure hold and abort queue | proved | all pass by k-induction at depth 1 (4 write and 4 read trackers, 2 streams), every cover reached | `make formal` |

The write throughput tests also print where the cycles of a write tag go, as seen at the
ports (`RESULT lifetime_*`). A line op starts at the later of its AW handshake and the last
acknowledge on its tag, and ends when the tag starts its next line op. Averages in cycles from
`top_wr_throughput_retry_default`, over the writes acknowledged between the 10th and 90th
percentile:

| segment | unretried writes | retried writes |
|---|---|---|
| start to request | 5.6 | 5.8 |
| request to completion | 47.2 | 68.1 |
| completion to acknowledge | 30.7 | 12.8 |
| acknowledge to the next start on the tag | 0.0 | 0.0 |

A retried write spends 4.9 cycles from request to retry, 14.9 from the retry to its credit
grant, 1.0 from the grant to the resend and 47.2 from the resend to its completion. The
unretried writes wait most of their 30.7 cycles between completion and acknowledge for older
retried writes of the stream. The bridge's own pipeline takes 4 cycles from start to request
(allocation, W data into the buffer and the request pick, as in `top_wr_throughput_default`)
and 4 from completion to acknowledge. The rest of start to request is the write lane's wait
behind resends.

The first synthesis run gave -0.293 ns on a chain through five units; registering the timeout compare in the containment unit cut it, and the third run, above, is the best figure so far.

## Known issues

Every failing test, missed target and feature not yet built, a line and a reason each. Failing
runs listed in `dv/known_failures.list` are reported as XFAIL and do not fail `make test`.

Failing tests:

- `top_reenable_fence_mixed`: a write dropped by containment while it waits on its line behind a
  read that never finishes stays in the fence of a strict read accepted after the re-enable, so
  the read never goes out.
- `top_rand_drop_mixed`: the reference model does not yet follow the rule for a tracker that
  times out before its request is sent (*Mackerel-IOCU interface*, section "Timeouts"), so it
  flags those failures and waits for their acknowledges.
- `top_rand_errors_default`, `top_rand_errors_late_mixed`: because the stream state is read
  when a burst leaves the AW input buffer (as for `top_regs_basic_*`), a burst accepted while
  its stream is contained reaches the fabric after a later re-enable and gets an OKAY B.
- `top_rand_errors_drop_default`: a write burst accepted before a failure and not yet split is
  not marked, the stream reads idle while it waits, and after the re-enable its lines commit
  about 400 cycles after the failure.
- `top_rand_errors_late_default`, `top_rand_errors_mixed`, `top_rand_errors_drop_large`:
  `S_STATUS` reads idle while an accepted burst of the stream still waits for its response,
  for example a read burst 18 cycles after its AR.
- `top_rand_errors_poison_default`, `top_rand_errors_poison_large`: `EVT_DEV_POISON` events
  are counted but never written to the log, and `LOG_OVERFLOW` does not count them.
- `top_rand_errors_range_mixed`: an `ERR_STREAM_RANGE` record of an AR carries fabric tag
  `NUM_WR_TRACKERS` although its tag valid bit is 0.
- `top_fail_after_completed_default`, `top_fail_after_completed_mixed`: `irq` falls in the third
  cycle after an `INT_CLEAR` write, one cycle later than the specification allows. An
  `INT_MASK` write takes effect in time.
- `top_wbuf_ded_default`, `top_wbuf_ded_mixed`: the write buffer injection hook is not yet built
  into the top-level bench, so the partial write with a double-bit error cannot run.

Missed targets (each is the requirements' figure, measured by `make test`):

- `make synth`: worst setup slack -0.128 ns at the slow corner. Every failing
  endpoint is in the ordering engine, on the path from a decoded fabric completion through the
  failure hold into the read fence FIFOs. Hold at the fast corner misses by 0.002 ns into the
  register-file macros, which the clock tree and hold repair of a layout would address.

Not yet built or not yet run:

- The mutant table (`dv/mutants/table.tsv`, 30 deliberate test bugs, 15 in control logic) is
  drawn but has not been run, and no unit's share is in CI yet. `make formal` runs
  outside CI and covers only the ordering engine and the containment unit's failure hold. `make coverage` and `make pnr` do not exist yet.
- An error completion of a write that was already aborted counts as a new failure, so after a
  re-enable it can contain the stream again and abort writes accepted since.
- A write that failed and never gets its late completion stays in the age rows and read fences
  of its stream, so after a re-enable a strict write of the stream holding an OK completion, or
  a strict read fenced on it, waits on it forever.
- The RTL has not been run through `verible-verilog-format`.
