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
| NUM_SLICES | 8 | 2, 4, 8 (1 is allowed and not run) |

The four configurations of `dv/configs.list` (default; 8 trackers of each kind, 1 stream and
256 bits; 128 of each with 32 streams; 32 and 48 trackers, 4 streams and 256 bits) each run
the top-level tests.

## Running

The test command, which CI runs through `.ci/run`:

```
make lint test elab coverage formal mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped configuration, and `verible-verilog-format --verify` on every RTL file |
| `make test` | unit and top-level tests listed in `dv/tests.list`, on fixed seeds |
| `make elab` | Yosys reads the design through slang and checks for latches, loops and drivers |
| `make mutants` | the one-line faults of `dv/mutants/table.tsv` (deliberate test bugs), each applied to a copy of the tree and run against the test its row names |
| `make model` | the rumur protocol models (outside CI) |
| `make formal` | SymbiYosys proofs on the ordering engine and the failure hold of the containment unit at 4 write and 4 read trackers and 2 streams (outside CI) |
| `make synth` | the default design through Yosys with the ASAP7 libraries, timed at 333 MHz (outside CI) |

A clean-clone `.ci/run` took 16 minutes on the 8-core development machine while one
synthesis run shared it (`make lint test elab` about 8 minutes, `make mutants` about 8).

`TESTS=<regex> make test` runs a subset, and `MUTANT_ARGS='--units frontend' make mutants`
one unit's rows. After RTL edits, `dv/mutants/run.sh --relocate` moves the line numbers of
rows whose text has moved. Build products go to `build/`.

## Results

Each figure names the make target that measured it.

| figure | target | measured | measured by |
|---|---|---|---|
| strictly ordered full-line writes, one stream, 8 slices, completion 30 to 60 cycles | 0.9 lines per cycle | 0.918, tracker lifetime 70.0 cycles | `make test` (`top_wr_throughput_default`) |
| the same with 10% of requests retried | 0.75 lines per cycle | 0.774, tracker lifetime 83.4 cycles | `make test` (`top_wr_throughput_retry_default`) |
| reads, 16 random IDs, bursts of 1 to 8 lines, latency 60 to 100 | 0.9 lines per cycle | 0.951, slot lifetime 100.5 cycles | `make test` (`top_rd_throughput_default`) |
| strict reads and writes in one stream at once | 0.66 lines per cycle each way | writes 0.700, reads 0.699, AR to first read request 74 cycles | `make test` (`top_mixed_throughput_default`) |
| commit rate of the ordering engine with every completion present | 1 line per cycle | 1.000 at 8, 32, 64 and 128 write trackers | `make test` (`order_engine_*`) |
| failing completion at the fabric port to `irq` | 16 cycles | 4 cycles, worst over every failing completion of 24 runs | `make test` (`RESULT irq_latency_max`) |
| default design at 333 MHz, ASAP7, before placement | no negative slack | worst setup slack +0.492 ns at the slow corner (write tracker line state through the write timeout deadlines and the write request lane into the retry lists), worst hold slack -0.002 ns at the fast corner (flops into the register-file macros, before clock tree and hold repair), 519,312 cells, 60,698 flops, 72,990 um2, 59 minutes on a shared machine (cells per unit in *Mackerel-IOCU design*, section "Area") | `make synth` |
| message model (2 streams, 2 slices, 3 write tags, 1 read tag) | no error, no deadlock | 3,328,046 states, no error | `make model` |
| commit pipeline cycle model (1 stream, 3 tags, 1 fence entry) | no error, no deadlock | 453,206 states, no error | `make model` |
| ordering engine: age rows, abort vector, commit pick, dead writes, no commit after an older failure, fence bits, line CAM; containment: failure hold and abort queue | proved | all six proofs pass by k-induction at depth 1 (4 write and 4 read trackers, 2 streams), every cover reached | `make formal` |
| one-line RTL faults of the mutant table, each run against its named test | 30, at most 2 waived | 28 killed, 2 waived with reasons (m013, m024) | `make mutants` |

The write throughput tests also print where the cycles of a write tag go, as seen at the
ports (`RESULT lifetime_*`). A line op starts at the later of its AW handshake and the last
acknowledge on its tag, and ends when the tag starts its next line op. Averages in cycles from
`top_wr_throughput_retry_default`:

| segment | unretried writes | retried writes |
|---|---|---|
| start to request | 5.7 | 5.6 |
| request to completion | 47.6 | 67.2 |
| completion to acknowledge | 29.1 | 12.4 |
| acknowledge to the next start on the tag | 0.0 | 0.0 |

A retried write spends 2.5 cycles from request to retry, 16.0 from the retry to its credit
grant, 1.0 from the grant to the resend and 47.7 from the resend to its completion. The
unretried writes wait most of their 29.1 cycles between completion and acknowledge for older
retried writes of the stream. The bridge's own pipeline takes about 4 cycles from start to
request and 4 from completion to acknowledge.

The synthesis runs before this one missed: -0.293 ns on a chain through five units; -0.134 ns
and -0.128 ns on the path from a decoded fabric completion through containment's same-cycle
failure term into the ordering engine; then, with the failure hold taken from flops, -0.180 ns
from the read tracker state through the fabric port's request pick into the first-send arm of
the read timeout deadlines. That arm is now taken one cycle late, and the ordering engine has
+0.990 ns.

## Known issues

Every failing test, missed target and feature not yet built, a line and a reason each. Failing
runs listed in `dv/known_failures.list` are reported as XFAIL and do not fail `make test`; the
list is empty.

Missed targets:

- `make synth`: hold at the fast corner misses by 0.002 ns into the register-file macros
  before placement. Setup is met (+0.492 ns). The clock tree and hold repair of a layout
  address hold, which `make synth` does not run.

Not yet built or not yet run:

- `make coverage` does not exist, so line, branch and cover-point figures are not measured.
- `make formal` runs outside CI and covers the ordering engine and the containment unit's
  failure hold. Single ownership of a line across both tracker kinds, nothing lost or
  duplicated and bounded progress are not proved yet.
- `make pnr` and the gate-level checks do not exist.
- No test injects flips into the read buffer, so its single and double bit error paths are
  not exercised. The write buffer is covered by `top_wbuf_ded_*` and the front-end bench.
- The two waived mutants (m013, m024) are argued in `dv/mutants/waivers.tsv`, not proved
  equivalent: an eqy run at the default size did not finish.

Weaknesses found by reasoning or by a probe, not by a failing test:

- An error completion of a write that was already aborted counts as a new failure, as the
  specification says, so a re-enable before the stream is idle can contain it again.
- A tracker whose late messages never come is never freed, as the specification allows. Enough
  lost trackers use up every tag of their kind.
- The reference model cannot see when an unsent tracker became ready, so it accepts a wide
  window for unsent timeouts and their counters (for example 4 to 42 write timeouts in
  `top_rand_errors_late_mixed`), and its upper bound on such a timeout has fired once.
- No test has two untagged read ops of one burst arriving before the burst is picked for R. A
  fault in that count survived every random top-level run tried; the read burst table's bound
  checker would flag it, but no stimulus reaches it.
- The containment unit grew to about 122,000 cells when log records started to capture their
  line address at the event (one tracker-address multiplexer per error source), and the fabric
  port to about 59,000 with the ready-order queues. Both are larger than their function needs.
