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
- APB4 registers for error capture per class, counters, interrupt and ECC
  error injection.
- Maintenance walks in every slice at once: clean, invalidate, or clean and
  invalidate by address range, and a full flush.

The ports, messages, outcomes and registers are specified in
[doc/interface.rst](doc/interface.rst), the design in
[doc/architecture.rst](doc/architecture.rst), and the test plan in
[doc/verification.rst](doc/verification.rst). Open items are in
[doc/known_issues.rst](doc/known_issues.rst). The register header for
software is [sw/lhn_regs.h](sw/lhn_regs.h).

## Use

```
make lint      # lint of the shipped build
make test      # unit and top-level tests, including the targets
make coverage  # line, branch and cover point coverage of the test runs
make elab      # synthesis read of the whole design
make formal    # proofs of small units
make mutants   # planted faults against their tests
make model     # protocol model check, run outside CI
make sweep     # random tests on many seeds, run outside CI
make synth     # synthesis of the full top, run outside CI
make pnr       # layout of each unit, run outside CI
make gatesim   # top-level tests on the synthesized netlist, run outside CI
```

CI runs `bash .ci/run`, which installs what it uses (ccache and gcc 14
among them), runs the test stage with Verilator coverage and checks that
coverage from the same runs.

The tools that run each step, and their versions, are listed in
[tools/README.rst](tools/README.rst).

## Results

The targets are the specification's. The figures below were measured on the
RTL of commit ea8118d by the named top-level tests, on seeds 1 to 19 and the
seed of each test's line in `dv/top/tests.txt`, with the runner of `make
test`, in Verilator and in the second simulator. Both simulators gave the same
figure on every seed. The latency rows give the worst figure over the seeds,
and the throughput rows the minimum, median and maximum. The figures of each
run are in the Lisburn-HN Verification Plan (seed runs of the targets). The
clock was measured by `make synth` on the full top at the slow corner of the
reference flow. Open items are in [doc/known_issues.rst](doc/known_issues.rst).

| Target                                                    | Limit                           | Measured                    | Measured by                               |
|-----------------------------------------------------------|---------------------------------|-----------------------------|-------------------------------------------|
| SLC-hit read, first beat after acceptance                 | 18 cycles                       | 18 cycles                   | lat_slc_hit, seeds 1 to 19 and 201        |
| Forward, port to port beyond the owner's time             | 8 cycles                        | 8 cycles                    | lat_forward, seeds 1 to 19 and 202        |
| Forward, whole read less the owner's time                 | 26 cycles                       | 24 cycles                   | lat_forward, seeds 1 to 19 and 202        |
| Random SLC-hit reads, 16 outstanding per requester        | 3.2 beats per cycle             | 4.00, 4.00, 4.00            | bw_slc_hit, seeds 1 to 19 and 203         |
| Random SLC-hit reads, 32 outstanding per requester        | 3.2 beats per cycle             | 3.97, 3.98, 3.98            | bw_slc_hit_d32, seeds 1 to 19 and 216     |
| Random SLC-hit reads, 64 outstanding per requester        | 3.2 beats per cycle             | 3.20, 3.22, 3.25 (missed on seed 4) | bw_slc_hit_d64, seeds 1 to 19 and 217 |
| 16 RD_UNIQUE to one line, order and retries               | 0 out of order, 1 retry at most | 0 out of order, 0 retries   | fair_one_line, seed 204                   |
| 16 RD_UNIQUE and ATOMIC to one line, order and retries    | 0 out of order, 1 retry at most | 0 out of order, 0 retries   | fair_one_line_atomic, seed 205            |
| Clock at the slow corner                                  | 480 MHz (2,083 ps)              | met, 10.2 ps of slack       | make synth                                |

With 64 reads outstanding per requester the throughput target is met with
no margin, and seed 4 measured just under 3.2 in both simulators (known issue
22). The slice keeps fewer memory reads in flight than the specification's
sizing when requesters stream SLC misses (bw_mem_stream, known issue 21).
The SLC-hit read meets its limit with
no margin. The clock figure is the synthesis estimate after buffering, from
one run. The full top has not been laid out. The synthesis figures of the
full top are given with their paths in [syn/README.rst](syn/README.rst), and
the layout of each unit by `make pnr` beside them, each with the commit of
the RTL it was made on.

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
