# Mackerel-IOCU

Mackerel-IOCU is an I/O coherence bridge for a data-center accelerator SoC. It
takes AXI4 bursts from a PCIe root port, splits them into 64-byte line
operations and runs each line as one transaction on a sliced coherent fabric
port toward the CPU home nodes. It holds no coherent state. Posted writes of a
stream become visible in arrival order at one line per cycle, and a write that
fails aborts every later uncommitted write of its stream, so a flag never
becomes visible over lost data.

The repository also holds the first companion block, Mackerel home
(`mkc_home`): one slice of the CPU cluster's point of coherence, a directory
home node with a snoop filter. It serves the bridge's fabric port unchanged and
caching CPU agents on a caching variant of it. The bridge is release 1.0; the
home node is under construction (see [Home node](#home-node)).

## Bridge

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

Features:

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

| parameter | default | tested range |
|---|---|---|
| DATA_WIDTH | 512 | 256, 512 |
| NUM_WR_TRACKERS | 64 | 8 to 128 |
| NUM_RD_TRACKERS | 96 | 8 to 128 |
| NUM_STREAMS | 32 | 1 to 32 |
| NUM_SLICES | 8 | 2, 4, 8 (1 is allowed and not run) |

The documents are *Mackerel-IOCU interface* (`doc/interface.rst`, everything seen at the
ports and registers), *Mackerel-IOCU design*, *Mackerel-IOCU verification*, *Design review*
and *Protocol models*. Software uses the register header `rtl/mkc_iocu_regs.h`.

## Home node

```
               +----------------------------------------------------------+
  I/O port     |  mkc_hn_ingress          mkc_hn_pipeline                 |
  (bridge) <-->|  RX decode, credits,     hazard CAM and wait chains,     |
               |  tag tables, pools,      4 snoop filter banks, SECDED,   |
  CPU ports <->|  retry and grants        victims, eviction trackers      |
  (caching)    |        |                        |                        |
               |  mkc_hn_tracker: home, bridge write and eviction         |
               |  trackers, every flow, timeouts, link reset              |
               |        |                 |                 |             |
               |  mkc_hn_snoop      mkc_hn_data        mkc_hn_memory      |  AXI4 master
               |  snoops, pending   line buffer,       AR/R, AW/W/B  ---->|  to memory
               |  responses         SECDED, merge                         |
               |  mkc_hn_egress: TX formatting and credits                |
  APB4, irq <->|  mkc_hn_regs: timeouts, error log, counters, interrupts  |
               +----------------------------------------------------------+
```

Features, as specified in *Mackerel home interface* (`doc/home_interface.rst`):

- One I/O port that is the bridge's fabric port unchanged, with its own link reset, and 1 to
  8 caching ports (ReadShared, ReadUnique, CleanUnique, WriteBack, Evict; SnpShared,
  SnpUnique, SnpOnce) with the same credits, retry and credit grant.
- A snoop filter of 4 x 1 to 2048 x 16 entries in four one-port banks with queued update
  writes and forwarding, SECDED, victims that never have a transaction (design review H1),
  and eviction trackers.
- A separate bridge write pool and one reserve tracker per port (H2), the link reset of the
  I/O port with rollback of snooping writes (H3), timeouts that never answer a requester
  that already has its answer (H4).
- Data buffer with SECDED, byte masks and poison, the partial-write merge; AXI4 memory
  master with WSTRB and poison on xUSER; APB4 registers with an error log, counters and
  `irq`/`irq_fatal` (register header `rtl/mkc_home_regs.h`).

| parameter | default | tested range |
|---|---|---|
| DATA_WIDTH | 512 | 256, 512 |
| NUM_CPU_PORTS | 4 | 1 to 8 |
| HOME_TRACKERS | 64 | 8 to 128 |
| IO_WRITE_TRACKERS, IO_WRITE_TAGS | 64 | 8 to 128 |
| EVICT_TRACKERS | 4 | 1 to 4 |
| SF_SETS x SF_WAYS | 1024 x 8 | 4 x 1 to 2048 x 16 |

All eight units are in RTL and wired into `mkc_home`, and seven have a testbench of
their own (the registers are tested through the home's bench). The home's bench has a
bridge-side requester model, caching agents with small caches, a memory model with random
latency, errors and poison, the reference model and a coherence checker. Its run counts are
in the results table, and its failing runs are in the known issues. The system bench
(`dv/system/`: the bridge, eight homes, a memory model per home, caching agents and a CPU
observer) passes its runs and measures the system targets.

The home's documents are *Mackerel home interface*, *Mackerel home design*
(`doc/home_design.rst`) and *Home protocol models*.

## Running

The test command, which CI runs through `.ci/run`:

```
make lint test elab coverage formal mutants
```

A clean clone took 2,152 s through `.ci/run` on 8 cores in its last run (lint 380 s and
elab 563 s beside the instrumented tests 1,237 s, formal 121 s, mutants 784 s).

| target | what it does | where |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on every configuration of both blocks, and `verible-verilog-format --verify` on every RTL file | CI |
| `make test` | unit and top-level tests of `dv/tests.list`, on fixed seeds, from random initial state, with the bound checkers on; runs listed in `dv/known_failures.list` report XFAIL | CI |
| `make elab` | Yosys reads both blocks through slang and checks for latches, loops and drivers | CI |
| `make coverage` | the runs of `make test` with Verilator line and user coverage, then line and branch figures per unit and every cover point of `dv/coverage/cover_points.list` | CI |
| `make formal` | the SymbiYosys proofs of *Mackerel-IOCU verification*, section "Formal proofs" | CI |
| `make mutants` | every row of the one-line fault tables (deliberate test bugs) `dv/mutants/table.tsv` and `dv/mutants/home_table.tsv`, each applied to a copy of the tree and run against the tests its row names, and the eqy proofs of the rows listed as equivalent; prints each table's counts | CI |
| `make model` | the rumur protocol models of both blocks | outside CI |
| `make equiv` | the eqy proofs that mutant rows are equivalent to the design, on their own (`make mutants` runs them too) | outside CI |
| `make synth` | the bridge and the home, each whole at its default size, through Yosys with the ASAP7 libraries and timed at 333 MHz before placement, one after the other, with a summary of each | outside CI |
| `make pnr` | the layout cuts of both blocks through the OpenROAD flow, one after the other (*Mackerel-IOCU design*, section "Layout", and *Mackerel home design*, section "Synthesis and layout"), their report, a failed layout for each home unit without a cut, and the gate-level checks of `dv/gate` on the small bridge and the small home | outside CI |

When `test` and `coverage` are given together, the tests run once, instrumented, inside
`coverage`. `TESTS=<regex> make test` runs a subset, and `MUTANT_ARGS='--units frontend'
make mutants` one unit's rows (`HOME_MUTANT_ARGS` for the home's table). After RTL edits, `dv/mutants/run.sh --relocate` moves the
line numbers of rows whose text has moved. Build products go to `build/`. `make synth` and
`make pnr` need the OpenROAD flow in `$FLOW_HOME`.

## Results

Each figure names the make target that measured it.

| figure | target | measured | measured by |
|---|---|---|---|
| strictly ordered full-line writes, one stream, 8 slices, completion 30 to 60 cycles | 0.9 lines per cycle | 0.918, tracker lifetime 70.0 cycles | `make test` (`top_wr_throughput_default`) |
| the same with 10% of requests retried | 0.75 lines per cycle | 0.770, tracker lifetime 83.8 cycles | `make test` (`top_wr_throughput_retry_default`) |
| reads, 16 random IDs, bursts of 1 to 8 lines, latency 60 to 100 | 0.9 lines per cycle | 0.951, slot lifetime 100.5 cycles | `make test` (`top_rd_throughput_default`) |
| strict reads and writes in one stream at once | 0.66 lines per cycle each way | writes 0.700, reads 0.699 | `make test` (`top_mixed_throughput_default`) |
| commit rate of the ordering engine with every completion present | 1 line per cycle | 1.000 at 8, 32, 64 and 128 write trackers | `make test` (`order_engine_*`) |
| failing completion at the fabric port to `irq` | 16 cycles | 9 cycles, worst over every failing completion of the 52 runs that print it; 5 or less in every run but `top_protocol_order_pair_default` (8) and `_small` (9), whose completions are unexpected messages (counted as `ERR_PROTOCOL`, not as failing completions) | `make test` (`RESULT irq_latency_max`) |
| tests of both blocks | every run passes or is a listed known failure | 369 runs (unit, top level, home, system): in the instrumented build 347 pass and 22 are listed known failures (6 of the bridge, 16 of the home), `home_queues_rand_small` among them, which passes in the plain build; in the plain build the 212 runs outside the home last gave 206 passes and 6 listed failures, and the 157 home runs were not run together on the final tree (each RTL change passed the 145 older home runs with the 12 listed failures, and the 12 queue runs gave 11 passes and 1 listed failure) | `make test`, `make coverage` (the runs of `make test`, instrumented) |
| line and branch coverage of the bridge's RTL, exclusions with reasons | 90% each | lines 98.9% (1,976 of 1,998), branches 99.8% (805 of 807), 2 exclusions; per unit in *Mackerel-IOCU verification*, section "Coverage" | `make coverage` |
| cover points of the test plan | every one hit | 93 of 93 | `make coverage` |
| properties proved at small sizes | every proof passes | 24 of 24 pass: ordering engine (age, fence, CAM, progress, line ownership), containment hold, top-level commit order and responses (BMC, depths 24, 15 and 17), tags, fabric credits and resend, the home's hazard CAM chains and victim rule (BMC, depths 12 and 13), with their cover runs; listed in *Mackerel-IOCU verification*, section "Formal proofs" | `make formal` |
| one-line RTL faults of the bridge's mutant table, each run against its named test | 30, at most 2 waived | 31 rows (30 drawn, m035 added by hand): 30 killed, m013 proved equivalent by eqy in the same run, none waived | `make mutants` |
| one-line RTL faults of the home's mutant table, each run against its named test | 30, at most 2 waived | 33 rows (30 drawn at first, h031 to h034 drawn later, h014, h017 and h023 brought back): 29 killed, h006, h010 and h030 proved equivalent by eqy in the same run, h018 waived | `make mutants` |
| mutant rows equivalent to the design, at small sizes: m013 (ordering engine, 8 write and 8 read trackers, 1 stream), h010 (home tracker, default size), h006 and h030 (home tracker set, 256 bits, 1 port, 2 home, 2 bridge write and 1 eviction tracker) | proof | each proved by eqy | `make mutants` (and `make equiv`) |
| mutant h018 equivalent to the design (home ingress, small size) | proof | proved by eqy in 34 minutes; outside CI, so the row stays waived | `make equiv` |
| bridge message model (2 streams, 2 slices, 3 write tags, 1 read tag) | no error, no deadlock | 3,328,046 states, no error, 43 s | `make model` |
| bridge commit pipeline cycle model (1 stream, 3 tags, 1 fence entry) | no error, no deadlock | 453,206 states, no error, 33 s | `make model` |
| home message model, scenario 1 (one line, link reset in a snooping write) | no error, no deadlock | 825,717 states, no error, 45 s | `make model` |
| home message model, scenario 2 (one-way set, victim line blocked by the bridge) | no error, no deadlock | 337,843 states, no error, 17 s | `make model` |
| home message model, scenario 3 (one-way set, read and write refusals at once) | no error, no deadlock | 454,917 states, no error, 28 s | `make model` |
| home pipeline cycle model (one set of two ways, two trackers, eviction tracker) | no error, no deadlock | 930,940 states, no error, 59 s on two threads; each of its five pipeline rules needed | `make model`, `make -C model pipeline-rules` |
| containment unit alone, default configuration, before placement | under 30,000 cells | 60,862 cells | `make -C syn cut_synth CUT=containment_default` |
| fabric port alone, default configuration, before placement | under 35,000 cells | 33,347 cells (was 59,572) | `make -C syn cut_synth CUT=fabric_port_default` |
| default design at 333 MHz, ASAP7, before placement | no negative slack | not re-run since the containment and fabric port rework; the last run, before them and five smaller fixes, had worst setup slack +0.492 ns (WC), hold -0.002 ns (BC, before clock tree and hold repair) and 519,312 cells | `make synth` |
| default home at 333 MHz, ASAP7, before placement | no negative slack | no result from `make synth` (its run was killed); synthesized alone, the request pipeline misses setup by 5.485 ns (WC) and every other timed unit meets it | `make synth`, `make -C syn cut_synth CUT=<unit cut>` with `syn/timing.tcl` |
| layout of the ordering engine at 16 write and 24 read trackers and 4 streams (36,185 cells), 3,000 ps | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | setup +0.441 ns (WC) and +1.485 ns (BC), hold +0.073 ns (WC) and +0.037 ns (BC), 0 DRC violations, 0 unrouted nets | `make -C syn cut_layout CUT=order_16x24x4` |
| layout of the front end at the small size, 256-bit data, 8 write and 8 read trackers, 1 stream (24,877 cells), 3,000 ps | the same | setup +1.147 ns (WC) and +1.494 ns (BC), hold +0.080 ns (WC) and +0.002 ns (BC), 0 DRC violations, 0 unrouted nets; hold repaired to a 20 ps margin (`syn/config.mk`) | `make -C syn cut_layout CUT=frontend_small` |
| layout of the write tracker at 32 trackers and 8 streams (18,385 cells), 3,000 ps | the same | setup +0.991 ns (WC) and +1.441 ns (BC), hold +0.037 ns (WC) and +0.037 ns (BC), 0 DRC violations, 0 unrouted nets | `make -C syn cut_layout CUT=wr_tracker_32x8` (detail routing restarted once from the global route after the machine ran out of memory) |
| layout of the read tracker at 24 trackers and 4 streams, 256-bit data (29,123 cells), 3,000 ps | the same | setup +0.983 ns (WC) and +1.561 ns (BC), hold +0.067 ns (WC) and +0.037 ns (BC), 0 DRC violations, 0 unrouted nets | `make -C syn cut_layout CUT=rd_tracker_24x4` |
| layout of the containment unit at 32 write and 48 read trackers and 4 streams (33,999 cells), 3,000 ps | the same | setup +0.986 ns (WC) and +1.592 ns (BC), hold +0.039 ns (WC) and +0.027 ns (BC), 0 DRC violations, 0 unrouted nets; 30% utilization for its 4,945 pins (`syn/config.mk`) | `make -C syn cut_layout CUT=containment_mixed` |
| layout of the registers, default configuration (5,899 cells), 3,000 ps | the same | setup +1.282 ns (WC) and +1.565 ns (BC), hold +0.041 ns (WC) and +0.037 ns (BC), 0 DRC violations, 0 unrouted nets | `make -C syn cut_layout CUT=regs_default` |
| layout of the fabric port at the default configuration (33,347 cells), 3,000 ps | the same | no result after five runs; see known issues | `make -C syn cut_layout CUT=fabric_port_default` |
| layout of each home unit, 3,000 ps | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | no finished layout; the ingress and pipeline have no cut, and the other six cuts stopped in routing or were not run; see known issues | `make -C syn cut_layout CUT=<cut>` (cuts in *Mackerel home design*, section "Synthesis and layout") |
| synthesized netlist of the small bridge against the top-level testbench in Verilator, and from X in Icarus | passes | `gate_verilator_rand_small` and `gate_x_reset` pass on the current bridge RTL | `make pnr` (`dv/gate/run.sh`) |
| synthesized netlist of the small home (247,847 cells) against the home testbench in Verilator, and from X in Icarus | passes | `gate_verilator_home_rand_small` and `gate_x_reset_home` passed on the home RTL before the ingress, hazard CAM, deadline, egress and register changes of the layout work; not run since | `make pnr` (`dv/gate/run.sh`) |
| home: one request per cycle into the pipeline over random sets, no eviction, with every update write | 1 per cycle | 1.000 at every seed run (`home_pipeline_h5_throughput_default`, `_2_default`, deepest bank queue 4 and 5 of 12); 1.000 at the home top level | `make test` (`home_pipeline_h5_throughput_*`, `home_h5_alloc_rate_default`) |
| home: the home's top-level runs | every run passes | 97 runs: 86 pass in the plain build (the rx queue and credit runs, every directed flow, eviction, victim, H1, H3, H4, H5, register, memory error, poison, timeout, irq and unexpected-message run, the link reset sweeps and data runs, and random runs at the default, small, one-way and large sizes), the others fail and are listed | `make test` (`home_*`) |
| system: bridge and eight homes | 0.9 lines per cycle of strict writes, with and without CPU copies, and of reads | strict writes without CPU copies 1.000, with every line held by an agent 0.991, reads over 16 IDs 0.998; the producer-consumer and error runs pass with the CPU observer checking. The write figure above the bridge's own 0.918 has not been cross-checked against the bridge bench | `make test` (`system_*`) |

## Known issues

Every failing test, missed target and part not yet run, a line and a reason each. Failing
runs listed in `dv/known_failures.list` are reported as XFAIL and do not fail `make test`. No
known issue of the bridge corrupts data or hangs it while the home keeps its obligations in
*Mackerel-IOCU interface*.

Failing tests of the bridge:

- `top_w_ahead_of_aw_default` and `top_w_ahead_of_aw_small`. Every write commits its own
  data, but W data never completes in the cycle its tag is allocated, so the test's own check
  on that point fails. Line assembly merges the W beats of an op only after the write
  splitter has issued it with its tag (*Mackerel-IOCU design*, section "Line assembly and the
  write buffer"), so the point may not be reachable at all.
- Four random error runs with short timeouts and a slow or single request lane credit
  (`top_rand_timeout_*`, all but `top_rand_timeout_send_*`) fail in the testbench, as far as
  they were traced. The reference model opens a timeout window for a sent write only when the
  home model delays its answer, so a write that waits past its bound for the single data
  credit and times out is reported as an abort that did not fail
  (`top_rand_timeout_data_credit_default`). It keeps a read that timed out unsent among the
  open reads of its line and pairs a younger read's request with it
  (`top_rand_timeout_unsent_read_small`). It pairs a read request with a read of the same line
  that the bridge timed out unsent, and then expects no error on that read
  (`top_rand_timeout_read_pair_default`, not traced further). The CPU observer counts a write
  as lost only if the re-enable came after its AW, so a write accepted in the cycle after the
  re-enable, inside the command's window, is answered SLVERR and the flag behind it is
  reported (`top_rand_timeout_reenable_default`). The last two pass in the instrumented
  build of `make coverage`, which starts from another random initial state.
- `top_rand_timeout_send_default` and `top_rand_timeout_send_small` pass in the plain build
  and fail in the instrumented build, with the message of
  `top_rand_timeout_unsent_read_small` (a read that sent its request after its timeout record
  was logged), not traced separately.

Missed targets and parts not run, bridge:

- Containment is 60,862 cells against its budget of 30,000 after one redesign of its line
  capture (from 123,054). The timeout deadlines of the 160 trackers take about 25,100 of
  them, the line lookups of the log 9,700, the stream lookups of the fabric port's records
  2,700, the log FIFO 5,100 and the log order about 100.
- `make pnr` fails. Neither block fits one layout, so each is laid out unit by unit at the
  sizes given in *Mackerel-IOCU design*, section "Layout", and *Mackerel home design*,
  section "Synthesis and layout". `make pnr` has not run end to end since the home's cuts
  were added; each result comes from its own `make -C syn cut_layout` run. Six of the seven
  bridge cuts have passing layouts. The ordering engine cut was laid out again on the
  current RTL, and the other five units are unchanged since their layouts.
- The fabric port cut (`fabric_port_default`) has no layout after five runs. Its 10,137
  pins did not fit a 40% core on one layer per edge. At 7% the receive registers sat so
  late on the clock tree that hold repair ran out of buffers (-0.265 ns left). With its
  pins on two layers per edge, one track apart, at 25% and a density of 0.60, hold was met
  after the clock tree and global routing failed with 8,322 overflows near the pins of the
  read line addresses. At 22% and a density of 0.45, hold repair needed more buffers than
  the flow allows (9,142, -0.079 ns left), and with a larger allowance it met hold
  (+0.017 ns, 11,111 buffers). That run's global route, kept with its overflow for
  detail routing, was killed when the machine ran out of memory with other layouts
  running, and it has not been repeated. Its paths are timed only before placement.
- The bridge part of `make synth` has not been run since the containment and fabric port
  rework and five smaller fixes. The last run met setup (+0.492 ns) and missed hold before
  clock tree and hold repair by 0.002 ns into the register-file macros.
- The top-level proofs are bounded: commit order at depth 24, B at 15, R at 17. They rule
  out extra, early and misplaced responses, not a missing one, which the reference model
  checks at the end of every top-level test. Line ownership, tags and credits are proved on
  the units that implement them, with their neighbours replaced by assumptions that the
  top-level tests check as assertions. The resend bound is a BMC at depth 14.
- The gate-level checks leave out the bound checkers and the tests that reach into RTL names
  (RAM injection, count presets and the reach counts of directed tests).

Weaknesses of the bridge found by reasoning or by a probe:

- An error completion of a write that was already aborted counts as a new failure, as the
  specification says, so a re-enable before the stream is idle can contain it again.
- A tracker whose late messages never come is never freed, as the specification allows. A
  home that breaks its obligations in this way can use up every tag of a kind.
- The reference model cannot see when an unsent tracker became ready, so it accepts a wide
  window for unsent timeouts and their counters. Its read fence still counts a write that
  failed before the AR, with no completion yet, as part of the fence, which the
  specification treats as dropped; no run has shown the case.
- The reference model holds a sent tracker to its timeout bound, but it is lax elsewhere,
  as found by reading it. A read of a stream in which some write may fail keeps its
  permission to answer SLVERR for good, even once its request is at the port, so only the
  log check catches a wrong SLVERR on such a read, and the random runs do not read the log or
  the counters at their end. A write that may be dropped unsent keeps that permission after
  its request is sent, so the end check no longer asks for its acknowledge. A possible
  failure that is never settled keeps CONTAINED possible for its stream until the run ends.
- The containment checker's earliest-timeout check reads its arming cycles from the design
  (ready and sent events, the resend bit, the stream arrays). It takes the send arm in the
  pick cycle, one cycle before the request is at the port, and judges a timeout presented
  in the cycle of the first send against the ready arm. A tracker armed with T = 0 has no
  bound in it, and it has no upper bound.
- `top_rand_errors_drop_mixed` failed from the release until the reference model learned that
  a strict write accepted after a re-enable does not wait for an older write that failed
  before its AW. The release notes had claimed that every run passed.
- Each fabric receive channel has its own protocol error port, so every unexpected message is
  counted, but a burst on several channels loses more records at the holding registers than
  the shared queue did (three channels for two cycles log 4 of 6). Each lost record is counted
  in `LOG_OVERFLOW`, as the specification allows.
- Row m035 of the bridge's mutant table was added by hand from a probe of the untagged read count, not drawn; the other rows were drawn by `dv/mutants/draw.sh`.

Home node (under construction):

- 11 of the 97 top-level runs of the home fail in the plain build and are listed with the
  symptom of their last diagnosis: requests refused after the home served them (random runs
  at the mixed and minimum-pool sizes, among them the random queue run, H2, and the
  mid-traffic link reset at the mixed size),
  evictions while a set has a free way, no I/O credit within the bound after an idle link
  reset, log records after a main reset, and protocol records lost among messages of several
  ports that reach the registers in one cycle.
- `home_queues_rand_small` (two I/O read-snapshots refused after the home served them) and
  `home_rand_backpressure_small` and `home_reset_main_mid_small` pass in the plain build and
  fail in the instrumented build of `make coverage`, which starts from another random initial
  state.
- The reference model accepts the memory read of an abandoned read within 16 cycles of a link
  reset. A read stuck behind a full memory read queue for longer would be reported, although
  the specification bounds it only with `mem_arready` high.
- The pipeline cycle model runs at two home trackers, where a request that gives up never has
  a waiter behind it; a copy at three trackers (5,181,112 states, 369 s on two threads) passed
  but is over the model's five-minute limit and is not in `make model`.
- Unexpected messages of one type in one cycle now reach the home's registers at once, so
  every one sets its status bit and counts within the bound, and all but one of them are lost
  records counted in `LOG_OVERFLOW`; the reference model expects every record and reports
  those bursts as ordering errors.
- The specification does not say when the home judges whether a message is expected. The
  ingress judges each message one cycle after it is at the port (a CPU data flit two cycles
  after), against the home's state then and the messages ahead of it on its channel, so an
  answer sent while the message waits in its queue does not change the verdict. Nor does it
  say which of a bridge read and a bridge write with the same tag in one cycle is unexpected
  (the home keeps the write), or whether a resend in the cycle of a credit grant matches it
  (the home counts it).
- A bridge resend at the port one cycle before its credit grant reached `io_txreq` was once
  seen accepted and served (trackers full, the I/O reserve tracker free), and a later read
  on another tag then never finished. The specification makes such a resend unexpected. This
  showed in a draft of a test, and no committed run repeats it.
- `home_ingress_101` (the ingress unit bench at the small home size, seed 101) fails with
  "port 0 resend on its busy reserve" at cycle 17,312 and is listed. Whether the bench's pool
  model or the ingress's reserve handling is wrong has not been found. The random ingress runs also never reuse a
  bridge tag before its acknowledge, so only `home_ingress_tag_reuse_11` covers that wait.
- A resend with no credit grant takes no request credit, so a flood of them behind a waiting
  request can overflow its lane queue, and those lost are not logged.
- `home_ref`, the self-test of the home's reference model, fails since the coherence checker
  was changed for the random runs (snoop data held against the copy at the snoop, a store
  after SnpOnce kept as the latest value): six of its legal sequences (three kinds at both
  widths) are rejected. This run passed before the change.
- Targets not yet measured as figures: the home's latency bounds (grant within 6 cycles,
  first message within 9, memory AR within 9, completion 4 cycles after the last data,
  first data flit 4 cycles after memory R, failing memory response to irq within 16). The
  `home_queues_back_to_back_*` runs check the grant, memory AR and completion bounds on
  back-to-back requests, and none of the runs prints them.
- The home misses its layout. The ingress (411,483 cells at the default size) and the
  request pipeline (231,966 cells, setup -5.485 ns at WC before placement) have no layout
  cut, and `make pnr` reports each as a failed layout. The tracker set, snoop unit, data
  buffer, memory port, egress and registers each have a cut (the tracker set, snoop unit and
  registers at reduced tracker counts, the egress with one CPU port), and none has a
  finished layout: five were killed in routing when the machine ran out of memory with
  several layouts at once, after each had met hold after the clock tree, and the registers'
  cut has not been run (*Mackerel home design*, section "Synthesis and layout").
- The pipeline's setup miss before placement is mostly four unbuffered nets that fan out
  from the request register across the hazard CAM's entry modules; its bank queues,
  `pl_tk_alloc` and `pl_sn_snoop` miss as well. It has not been fixed.
- The whole home at its default size is in `make synth`, which has not finished a run of it.
  The one run was killed after 96 minutes, in ABC on the ingress's request unit, when the
  machine ran out of memory with layouts running beside it. The units synthesized alone at the default size (ingress, pipeline, tracker set,
  registers, egress, snoop unit, memory port, data buffer) are 992,703 cells together,
  and every unit timed alone but the pipeline meets setup before placement (the ingress has
  not been timed).
- Mutant h018 is waived in `make mutants` by the argument in `dv/mutants/home_waivers.tsv`.
  Its eqy proof passes in `make equiv` but took 34 minutes, which CI has no room for. The
  home's proofs read the RTL with `read_slang --keep-hierarchy`, which yosys-slang calls
  experimental, and h006 and h030 are proved with only two home and two bridge write
  trackers, their unchanged neighbours as black boxes.
- Coverage of the home (lines 98.5%, branches 96.0% in `make coverage`) is printed but not yet
  held to the 90% targets, and the home's only formal proofs are those of its hazard CAM.
