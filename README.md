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

The specification is in `doc/interface.rst`, the microarchitecture in
`doc/design.rst`, the test plan in `doc/verification.rst`, the design review
in `doc/design_review.rst` and the protocol model results in
`doc/protocol_models.rst`. Software uses `rtl/mkc_iocu_regs.h`.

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
| `make synth` | the default design through Yosys with the ASAP7 libraries, timed at 333 MHz (outside CI) |

`TESTS=<regex> make test` runs a subset. Build products go to `build/`.

## Results

## Known issues
