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

Status: PENDING_HOME_STATUS

The home's documents are *Mackerel home interface*, *Mackerel home design*
(`doc/home_design.rst`) and *Home protocol models*.

## Running

The test command, which CI runs through `.ci/run`:

```
make lint test elab coverage formal mutants
```

| target | what it does | where |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on every configuration of both blocks, and `verible-verilog-format --verify` on every RTL file | CI |
| `make test` | unit and top-level tests of `dv/tests.list`, on fixed seeds, from random initial state, with the bound checkers on; runs listed in `dv/known_failures.list` report XFAIL | CI |
| `make elab` | Yosys reads both blocks through slang and checks for latches, loops and drivers | CI |
| `make coverage` | the runs of `make test` with Verilator line and user coverage, then line and branch figures per unit and every cover point of `dv/coverage/cover_points.list` | CI |
| `make formal` | the SymbiYosys proofs of *Mackerel-IOCU verification*, section "Formal proofs" | CI |
| `make mutants` | the one-line faults (deliberate test bugs) of `dv/mutants/table.tsv` and of `dv/mutants/home_table.tsv` for the units listed in `dv/mutants/home_units.list`, each applied to a copy of the tree and run against the test its row names | CI |
| `make model` | the rumur protocol models of both blocks | outside CI |
| `make equiv` | the eqy proofs that mutant rows are equivalent to the design | outside CI |
| `make synth` | the default bridge through Yosys with the ASAP7 libraries, timed at 333 MHz | outside CI |
| `make pnr` | the layout cuts of *Mackerel-IOCU design*, section "Layout", through the OpenROAD flow, their report, and the gate-level checks of `dv/gate` | outside CI |

When `test` and `coverage` are given together, the tests run once, instrumented, inside
`coverage`. `TESTS=<regex> make test` runs a subset, and `MUTANT_ARGS='--units frontend'
make mutants` one unit's rows. After RTL edits, `dv/mutants/run.sh --relocate` moves the
line numbers of rows whose text has moved. Build products go to `build/`. `make synth` and
`make pnr` need the OpenROAD flow in `$FLOW_HOME`.

## Results

Each figure names the make target that measured it.

PENDING_RESULTS

## Known issues

Every failing test, missed target and part not yet run, a line and a reason each. Failing
runs listed in `dv/known_failures.list` are reported as XFAIL and do not fail `make test`. No
known issue of the bridge corrupts data or hangs it while the home keeps its obligations in
*Mackerel-IOCU interface*.

PENDING_KNOWN
