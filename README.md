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

The targets are the specification's. The figures below were measured by the
named top-level tests in the second simulator. The tests are in `make test`,
where lat_slc_hit and fair_one_line still fail in Verilator on a reset fault
and bw_slc_hit fails outright, so they are listed as known issues
(doc/known_issues.rst).

| Target                                          | Limit        | Measured                | Test (`make test`) |
|-------------------------------------------------|--------------|-------------------------|--------------------|
| SLC-hit read, first beat after acceptance       | 18 cycles    | 15 cycles               | lat_slc_hit        |
| Forward, port to port                           | 8 cycles     | 7 cycles                | lat_forward        |
| Forward, whole read less the owner's time       | 26 cycles    | 21 cycles               | lat_forward        |
| Random SLC-hit reads, DAT out beats per cycle   | 3.2          | 0.32, not met           | bw_slc_hit         |
| 16 RD_UNIQUE to one line, order and retries     | 0 out of order, 1 retry at most | 0 out of order, 0 retries | fair_one_line |
| 16 ATOMIC to one line, order and retries        | 0 out of order, 1 retry at most | not measured, atomics not executed | fair_one_line_atomic |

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
