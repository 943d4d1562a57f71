# Lisburn-HN

Lisburn-HN is a sliced coherent home node for a 16-core chiplet, written in
SystemVerilog. Four address-interleaved slices keep 64-byte lines coherent
under MOESI for 16 requesters with private caches and one I/O-coherent AXI4
port.

```
 16 requesters (REQ/RSP/DAT in, SNP/RSP/DAT out)   AXI4 I/O slave     APB4
         |                                              |               |
  lhn_req_port x16                                lhn_io_port      lhn_cfg
         |_______________ ports 0..15 ______ port 16 ___|               |
                                |                                       |
                           lhn_fabric   (17 -> 4 and 4 -> 17, six classes)
                                |                                       |
      +------------+------------+------------+                          |
  lhn_slice 0  lhn_slice 1  lhn_slice 2  lhn_slice 3  <-- config, events
      |            |            |            |
  AXI4 mem 0   AXI4 mem 1   AXI4 mem 2   AXI4 mem 3
```

## Features

- 16 requester ports with a credited coherent interface: 48-bit addresses,
  6-bit transaction IDs, 256-bit data with byte enables and poison.
- Four slices on an XOR address hash, each with a 64-entry tracker, a
  2,048 x 16 inclusive snoop filter with SECDED and a 1 MiB 16-way SLC with
  SECDED per 64 bits.
- Direct cache-to-cache forwarding, back-invalidation of snoop filter
  victims, and age-ordered retry so that no request starves.
- Far atomics: 32- and 64-bit add, logic operations, signed and unsigned
  min and max, swap and compare-and-swap.
- AXI4 I/O port (64 reads and 64 writes outstanding) whose reads snoop and
  whose writes invalidate.
- One AXI4 memory master per slice (64 reads and 32 writes outstanding).
- APB4 registers for error capture, counters, interrupt, ECC error
  injection, and clean or invalidate by address range or full flush.

The ports, messages, outcomes and registers are specified in
[doc/interface.rst](doc/interface.rst), the design in
[doc/architecture.rst](doc/architecture.rst), and the test plan in
[doc/verification.rst](doc/verification.rst). Open items are in
[doc/known_issues.rst](doc/known_issues.rst). The register header for
software is [sw/lhn_regs.h](sw/lhn_regs.h).

## Use

```
make lint    # lint of the shipped build
make test    # unit and top-level tests, including the targets
make elab    # synthesis read of the whole design
make model   # protocol model check, run outside CI
```

The tools that run each step, and their versions, are listed in
[tools/README.rst](tools/README.rst).

## Results

The targets are the specification's. Their results are given below.

| Target                                        | Result             | Make target |
|-----------------------------------------------|--------------------|-------------|
| SLC-hit read, first beat within 18 cycles     | not yet measured   | `make test` (lat_slc_hit) |
| Forward, at most 8 cycles port to port        | not yet measured   | `make test` (lat_forward) |
| Throughput, at least 80% of 4 x 32 bytes/cycle| not yet measured   | `make test` (bw_slc_hit) |
| One line, 16 requesters, first-arrival order  | not yet measured   | `make test` (fair_one_line) |

## Layout

| Directory  | Contents                                              |
|------------|-------------------------------------------------------|
| rtl/       | RTL, one directory per unit, with .f file lists       |
| dv/        | Unit testbenches, top-level environment and tests     |
| model/     | Murphi models of the protocol                         |
| doc/       | Specification, design, review and test plan           |
| sw/        | Register header                                       |
| syn/       | Constraints and layout settings                       |
| tools/     | Tool-specific make include, scripts and notes         |
