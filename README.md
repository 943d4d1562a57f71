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
RTL as shipped (commit a38bb6c) by the named top-level tests, with the runner
of `make test`, on seeds 1 to 19 and the seed of each test's line in
`dv/top/tests.txt`, in Verilator and in the second simulator. Both
simulators gave the same figure on every seed. The latency rows give the
worst figure over the seeds, and the throughput rows the minimum, median and
maximum. The clock was measured
by `make synth` on the full top at the slow corner of the reference flow, and
the layouts by `make pnr`. Open items are in
[doc/known_issues.rst](doc/known_issues.rst).

| Target                                                 | Limit                           | Measured                            | Measured by                            |
|--------------------------------------------------------|---------------------------------|-------------------------------------|----------------------------------------|
| SLC-hit read, first beat after acceptance              | 18 cycles                       | 18 cycles                           | lat_slc_hit, seeds 1 to 19 and 201     |
| Forward, port to port beyond the owner's time          | 8 cycles                        | 8 cycles                            | lat_forward, seeds 1 to 19 and 202     |
| Forward, whole read less the owner's time              | 26 cycles                       | 24 cycles                           | lat_forward, seeds 1 to 19 and 202     |
| Random SLC-hit reads, 16 outstanding per requester     | 3.2 beats per cycle             | 4.00, 4.00, 4.00                    | bw_slc_hit, seeds 1 to 19 and 203      |
| Random SLC-hit reads, 32 outstanding per requester     | 3.2 beats per cycle             | 3.97, 3.98, 3.98                    | bw_slc_hit_d32, seeds 1 to 19 and 216  |
| Random SLC-hit reads, 64 outstanding per requester     | 3.2 beats per cycle             | 3.20, 3.22 to 3.23, 3.25 (missed on seed 4) | bw_slc_hit_d64, seeds 1 to 19 and 217  |
| 16 RD_UNIQUE to one line, order and retries            | 0 out of order, 1 retry at most | 0 out of order, 0 retries           | fair_one_line, seeds 1 to 19 and 204   |
| 16 RD_UNIQUE and ATOMIC to one line, order and retries | 0 out of order, 1 retry at most | 0 out of order, 0 retries           | fair_one_line_atomic, seeds 1 to 19 and 205 |
| Clock at the slow corner, full top                     | 480 MHz (2,083 ps)              | met, 2.3 ps of slack (estimate)     | make synth                             |
| Clock at both corners, each unit laid out              | 480 MHz (2,083 ps)              | 10 of 11 units met; lhn_tracker -301.5 ps at WC | make pnr                               |

The slices were also measured with every requester streaming SLC misses over
80 lines of its own at 16, 32 and 64 reads outstanding, with resends sent
behind new requests. The specification sizes the tracker for 36 memory reads
in flight per slice, which one pipeline pass per cycle cannot reach (known
issue 21). The figures of the listed seeds, the same in both simulators, are
given below.

| Depth | Memory reads in flight per slice | DAT out beats per cycle | Longest run with a retried request waiting | Measured by               |
|-------|----------------------------------|-------------------------|---------------------------------------------|---------------------------|
| 16    | 25.1 to 25.4                     | 2.67                    | 0 cycles                                    | bw_mem_stream_d16, seed 222 |
| 32    | 25.1 to 25.7                     | 2.68                    | 0 cycles                                    | bw_mem_stream_d32, seed 223 |
| 64    | 24.1 to 25.1                     | 2.50                    | 258 to 300 cycles                           | bw_mem_stream_d64, seed 224 |
| 64, window after 5,000 cycles | 25.1 to 25.8             | 2.68                    | 0 cycles                                    | bw_mem_stream_d64_settled, seed 226 |

At depth 64 the requesters' own load swings for about 4,000 cycles after they
start, and the window of the stated test conditions falls in that swing
(known issue 23). With 64 reads outstanding per requester the SLC-hit
throughput target is met with no margin, and seed 4 measured just under 3.2
in both simulators (known issue 22). The SLC-hit read meets its limit with no
margin. The clock figure of the full top is the synthesis estimate after
buffering, from one run, and the full top has not been laid out. The
synthesis and layout figures, with their paths and the commit of the RTL
that each was made on, are given in [syn/README.rst](syn/README.rst).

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
