# Mackerel-IOCU

Mackerel-IOCU is an I/O coherence bridge for a data-center accelerator SoC. It
takes AXI4 bursts from a PCIe root port, splits them into 64-byte line
operations and runs each line as one transaction on a sliced coherent fabric
port toward the CPU home nodes. It holds no coherent state. It keeps order:
posted writes of a stream become visible in arrival order at one line per
cycle, and a write that fails aborts every later uncommitted write of its
stream, so a flag never becomes visible over lost data.

This README describes release 1.0.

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

- AXI4 slave with 48-bit addresses and 10-bit IDs. AxUSER carries the stream,
  relaxed-ordering and no-snoop bits, and WUSER and RUSER carry poison per 8 bytes.
- INCR, WRAP and FIXED bursts, narrow and unaligned transfers, partial writes
  from strobes.
- 32 ordering streams, early or late B per stream, per-ID order of B and R, read fences
  behind the earlier writes of a stream, one operation per line on the fabric.
- Fabric port with read-snapshot, read-no-snoop, write-full, write-partial and
  write-no-snoop requests on two request lanes, completion acknowledges with commit or
  abort, credits per channel and lane, and retry with reserved credit grants.
- SECDED on the write and read buffers (ASAP7 register-file macros), per-stream timeouts,
  abort of the younger writes of a failed stream, containment, error log, counters and
  interrupt, and drain and re-enable through APB4 registers.

The documents in `doc/` are *Mackerel-IOCU interface* (the specification of
everything seen at the ports and registers), *Mackerel-IOCU design* (the
microarchitecture, area and layout), *Mackerel-IOCU verification* (the test plan,
cover points and proofs), *Design review* and *Protocol models*. Software uses the
register header `rtl/mkc_iocu_regs.h`.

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
the top-level tests. The unit benches of the ordering engine also run at 32 and 128 write
trackers, and the proofs at 4 write and 4 read trackers and 2 streams.

## Running

The test command, which CI runs through `.ci/run`:

```
make lint test elab coverage formal mutants
```

| target | what it does | where |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped configuration, and `verible-verilog-format --verify` on every RTL file | CI |
| `make test` | unit and top-level tests listed in `dv/tests.list`, on fixed seeds, from random initial state, with the bound checkers on | CI |
| `make elab` | Yosys reads the design through slang and checks for latches, loops and drivers | CI |
| `make coverage` | the runs of `make test` built with Verilator line and user coverage, then line and branch figures per unit over `rtl/` and every cover point of `dv/coverage/cover_points.list` | CI |
| `make formal` | the SymbiYosys proofs of *Mackerel-IOCU verification*, section "Formal proofs" | CI |
| `make mutants` | the one-line faults of `dv/mutants/table.tsv` and of `dv/mutants/home_table.tsv` (deliberate test bugs), each applied to a copy of the tree and run against the test its row names; the home's rows run for the units listed in `dv/mutants/home_units.list` | CI |
| `make model` | the rumur protocol models | outside CI |
| `make synth` | the default design through Yosys with the ASAP7 libraries, timed at 333 MHz | outside CI |
| `make pnr` | the layout cuts of *Mackerel-IOCU design*, section "Layout", through the OpenROAD flow, their report, and the gate-level checks of `dv/gate` | outside CI |

When `test` and `coverage` are given together, the tests run once, instrumented, inside
`coverage`. A clean-clone `.ci/run` (CI=true, empty HOME) took 31 minutes on the 8-core development
machine, with a niced layout run beside it: `make test coverage` 12 minutes with lint and
elaboration beside it, `make formal` 3.4 minutes, `make mutants` 15 minutes. It printed 322
PASS lines and no FAIL.

`TESTS=<regex> make test` runs a subset, and `MUTANT_BLOCKS=bridge MUTANT_ARGS='--units frontend'
make mutants` one unit's rows. The scripts in `dv/mutants/` take `--block home` for the home's
table. After RTL edits, `dv/mutants/run.sh --relocate` (with `--block home` for the home) moves
the line numbers of rows whose text has moved. A home unit is added to
`dv/mutants/home_units.list` once all of its unit runs pass, apart from those listed in
`dv/known_failures.list`. Build products go to `build/`. `make synth` and `make pnr` need
the OpenROAD flow in `$FLOW_HOME`.

## Results

Each figure names the make target that measured it.

| figure | target | measured | measured by |
|---|---|---|---|
| strictly ordered full-line writes, one stream, 8 slices, completion 30 to 60 cycles | 0.9 lines per cycle | 0.918, tracker lifetime 70.0 cycles | `make test` (`top_wr_throughput_default`) |
| the same with 10% of requests retried | 0.75 lines per cycle | 0.774, tracker lifetime 83.4 cycles | `make test` (`top_wr_throughput_retry_default`) |
| reads, 16 random IDs, bursts of 1 to 8 lines, latency 60 to 100 | 0.9 lines per cycle | 0.951, slot lifetime 100.5 cycles | `make test` (`top_rd_throughput_default`) |
| strict reads and writes in one stream at once | 0.66 lines per cycle each way | writes 0.700, reads 0.699, AR to first read request 74 cycles | `make test` (`top_mixed_throughput_default`) |
| commit rate of the ordering engine with every completion present | 1 line per cycle | 1.000 at 8, 32, 64 and 128 write trackers | `make test` (`order_engine_*`) |
| failing completion at the fabric port to `irq` | 16 cycles | 4 cycles, worst over every failing completion of 34 runs | `make test` (`RESULT irq_latency_max`) |
| tests | every run passes | 157 runs (unit and top level, four configurations), 157 pass, no known failure | `make test` |
| line and branch coverage over `rtl/`, exclusions with reasons | 90% each | lines 99.8% (1,942 of 1,945), branches 99.4% (812 of 817), 2 exclusions; per unit below | `make coverage` |
| cover points of the test plan | every one hit | 90 of 90 | `make coverage` |
| properties proved at small sizes | every proof passes | 19 proofs pass, listed below | `make formal` |
| one-line RTL faults of the mutant table, each run against its named test | 30, at most 2 waived | 28 killed, 2 waived with reasons (m013, m024) | `make mutants` |
| message model (2 streams, 2 slices, 3 write tags, 1 read tag) | no error, no deadlock | 3,328,046 states, no error | `make model` |
| commit pipeline cycle model (1 stream, 3 tags, 1 fence entry) | no error, no deadlock | 453,206 states, no error | `make model` |
| default design at 333 MHz, ASAP7, before placement | no negative slack | worst setup slack +0.492 ns at the slow corner (write tracker line state through the write timeout deadlines and the write request lane into the retry lists), worst hold slack -0.002 ns at the fast corner (flops into the register-file macros, before clock tree and hold repair), 519,312 cells, 60,698 flops, 72,990 um2, 22 macros, 59 minutes on a shared machine (cells per unit in *Mackerel-IOCU design*, section "Area"); run before five small RTL fixes (read line status, read buffer error count, full log, reserved mask bits, one data credit per flit), which have not been synthesized | `make synth` |
| layout of the ordering engine at 16 write and 24 read trackers and 4 streams (35,963 cells after synthesis, 37,850 after layout), 3,000 ps | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | setup +0.406 ns (WC) and +1.442 ns (BC), hold +0.063 ns (WC) and +0.037 ns (BC), 0 DRC violations, 0 unrouted nets, 5,589 um2 at 42.2% utilization, detail routing 1 hour 39 minutes at 14 GB | `make pnr` (cut `order_16x24x4`) |
| layout of the front end at the small size (24,877 cells after synthesis, with its register-file macros) | the same | not finished: the first run stopped in floorplan, and the second was stopped in its first detail routing iteration when this release was cut. After global routing its worst setup slack at the slow corner was +1.109 ns (estimated wires) | `make pnr` (cut `frontend_small`) |
| synthesized netlist of the small configuration (97,307 cells) against the top-level testbench in Verilator | passes | `top_rand_small` passes (the same seed and checks as the RTL run; the bound checkers and the tests that reach into RTL names are left out) | `make pnr` (`dv/gate/run.sh`) |
| the same netlist started from X in Icarus | every control output known after reset | all 14 valid, ready, credit, `pready` and `irq` outputs known from the release of reset through the next 64 cycles | `make pnr` (`dv/gate/run.sh`) |

Coverage per unit, from `make coverage`. Verilator counts procedural lines and the arms of
every `if`, `case` and `?:`; continuous assignments carry no points. A point counts when any
run of any configuration hits it.

| unit | lines | branches |
|---|---|---|
| front end | 100.0% (298/298) | 100.0% (124/124) |
| ordering engine | 99.4% (314/316) | 99.3% (145/146) |
| write tracker | 100.0% (162/162) | 98.6% (69/70) |
| read tracker | 100.0% (366/366) | 100.0% (150/150) |
| fabric port | 100.0% (410/410) | 100.0% (146/146) |
| containment | 99.5% (209/210) | 96.6% (85/88) |
| registers | 100.0% (118/118) | 100.0% (53/53) |
| common | 100.0% (65/65) | 100.0% (40/40) |

The proofs of `make formal` (4 write and 4 read trackers, 2 streams, 2 slices and 256 bits
where the top level is involved). A bounded proof says nothing past its depth.

| proof | property | level | method |
|---|---|---|---|
| `formal_mkc_oe_age`, `_fence`, `_cam`, `_cover` | age rows, abort vector, commit pick, dead writes, no commit after an older failure, fence bits, line CAM | ordering engine | k-induction, depth 1; cover |
| `formal_mkc_cu_hold`, `_cover` | failure hold and abort queue of containment | containment | k-induction, depth 1; cover |
| `formal_mkc_top_order`, `_cover` | a strict commit acknowledge only after every older write of its stream is acknowledged, dropped, failed or aborted; no commit of a younger write from F+4 after a failure; every acknowledge names a live write; the acknowledge bound at the ports | top | BMC, depth 24; cover, depth 23 |
| `formal_mkc_top_resp_b`, `_r`, `_cover` | no extra, early or misplaced B, RLAST exactly on the last beat of the oldest open burst, responses held until taken, per watched ID | top | BMC, depths 15 and 17; cover, depth 17 |
| `formal_mkc_oe_progress`, `_cover` | a commit candidate is picked within 2 x `NUM_WR_TRACKERS` - 1 cycles while the response credit is there | commit selection | k-induction, depth 8; cover |
| `formal_mkc_own_line`, `_cover` | at most one operation of either kind holds a line on the fabric | ordering engine, neighbours as assumptions | k-induction, depth 1; cover, depth 7 |
| `formal_mkc_tags` | every write tag freed once per allocation, every read tag released and read out once | write tracker, read tag table | k-induction, depth 4 |
| `formal_mkc_fp_credit` | credits handed out equal the counter plus the messages holding one, on every channel | fabric port | k-induction, depth 2 |
| `formal_mkc_fp_resend`, `_cover` | a refused request is resent within the bound of the specification, and never without its retry and grant | fabric port | BMC, depth 14; cover, depth 14 |

Every property also runs as a concurrent assertion in the checkers bound at the top
(`mkc_iocu_order_props`, `mkc_iocu_ownership_props`) in every top-level test, and so do the
assumptions the unit proofs make about their neighbours.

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

The unretried writes wait most of their 29.1 cycles between completion and acknowledge for
older retried writes of the stream. The bridge's own pipeline takes about 4 cycles from start
to request and 4 from completion to acknowledge.

Earlier synthesis runs missed: -0.293 ns on a chain through five units; -0.134 ns and
-0.128 ns on the path from a decoded fabric completion through containment's same-cycle
failure term into the ordering engine; then, with the failure hold taken from flops, -0.180 ns
from the read tracker state through the fabric port's request pick into the first-send arm of
the read timeout deadlines. That arm is now taken one cycle late.

## Known issues

Every failing test, missed target and part not yet run, a line and a reason each. Failing
runs listed in `dv/known_failures.list` are reported as XFAIL and do not fail `make test`; the
list is empty. No known issue corrupts data or hangs the bridge while the home keeps its
obligations in *Mackerel-IOCU interface*.

Missed targets:

- `make synth`: hold at the fast corner misses by 0.002 ns into the register-file macros
  before placement. The last run predates five small RTL fixes, which have not been
  synthesized. Setup is met (+0.492 ns). `make synth` runs no clock tree or hold repair;
  the layout cuts below do.
- `make pnr` has not run end to end in one invocation. Its steps ran one at a time: the
  ordering engine cut meets every layout target, and the gate-level checks pass on the small
  netlist. The front-end cut (`frontend_small`) has no result, because its first run
  stopped in floorplan and the second was stopped in detail routing to cut this release.
- No layout covers the ordering engine at its default 64 write and 96 read trackers and 32
  streams (126,000 to 145,000 cells), which does not fit this machine's memory. The
  containment unit, the fabric port, both trackers and the registers are not laid out at any
  size, and their paths are timed before placement only, by `make synth`.

Not run or not proved:

- The top-level proofs are bounded: commit order at depth 24, B at 15, R at 17. They rule
  out extra, early and misplaced responses, not a missing one. That every accepted burst gets
  its B or R burst is checked by the reference model at the end of every top-level test, not
  proved.
- Line ownership, tags and credits are proved on the units that implement them, with their
  neighbours replaced by assumptions that the top-level tests check as assertions. A
  top-level ownership BMC reached only step 13 of the about 20 a second operation on a line
  needs. The ownership proof does not drop writes that time out before their request, which
  only simulation covers. The resend bound is a BMC at depth 14.
- The gate-level checks run on the netlist of the small configuration (97,307 cells). The
  default netlist (about 519,000 cells) would need about 13 GB to verilate, which this machine
  cannot spare beside a layout. The bound checkers and the tests that reach into RTL names
  (RAM injection, the log overflow test) are left out of the gate-level build.
- The two waived mutants (m013, m024) are argued in `dv/mutants/waivers.tsv`, not proved
  equivalent: an eqy run at the default size did not finish.

Reachable code that no test hits (from `make coverage`):

- A new operation's hazard lookup in the cycle a read that is the tail of its line leaves
  (`mkc_oe_hazard_cam`).
- A write line whose W data is complete in the cycle its tracker is allocated
  (`mkc_wt_line`).
- A fabric protocol error that names an in-range write tag (`mkc_containment`).
- Saturation of the 32-bit `COUNTER` and the 16-bit stream error count, which need 2^32 and
  65,536 events.

Weaknesses found by reasoning or by a probe, not by a failing test:

- An error completion of a write that was already aborted counts as a new failure, as the
  specification says, so a re-enable before the stream is idle can contain it again.
- A tracker whose late messages never come is never freed, as the specification allows. A
  home that breaks its obligations in this way can use up every tag of a kind, and each
  operation behind it is then answered by its own timeout.
- The reference model cannot see when an unsent tracker became ready, so it accepts a wide
  window for unsent timeouts and their counters (for example 4 to 42 write timeouts in
  `top_rand_errors_late_mixed`).
- No test has two untagged read ops of one burst arriving before the burst is picked for R. A
  fault in that count survived every random top-level run tried; the read burst table's bound
  checker would flag it, but no stimulus reaches it.
- The containment unit takes about 123,000 cells, mostly the tracker-address multiplexer
  behind each error source that lets log records capture their line address at the event,
  and the fabric port about 60,000 with its ready-order queues. Both are larger than their
  function needs.
