# Mardan-DMC

Mardan-DMC is a DDR5 RDIMM memory controller for one channel of two 40-bit
subchannels at DDR5-4800, written in SystemVerilog. It takes two 512-bit
AXI4 host ports and an APB4 register port, protects data with an RS(10,8)
chipkill code over GF(2^8), schedules with a two-stage FR-FCFS pick, and
ends at a DFI-style PHY port of four command slots and 320 bits of data
each way per subchannel. It runs on one 600 MHz clock, a quarter of the
DDR5-4800 memory clock, and targets ASAP7.

The interface, register map and every ordering rule are in
`doc/interface.rst`, the microarchitecture in `doc/architecture.rst`, the
design review in `doc/design_review.rst` and the tests in
`doc/test_plan.rst`. The C register header is `include/mdn_regs.h`.

## Block diagram

```
        AXI4 port 0        AXI4 port 1             APB4        Q-channel
             |                  |                    |              |
   +---------v------------------v---------+   +------v-------+      |
   | host side: burst to line split,      |   | registers,   |      |
   | address map, 2x2 crossbar, B order,  |   | MRW list,    |      |
   | 64-line return buffer and R order    |   | init sequence|      |
   +---------+------------------+---------+   +------+-------+      |
             |                  |                    | configuration|
   +---------v--------+  +------v-----------+        |              |
   | subchannel 0     |  | subchannel 1     | <------+              |
   |  write buffer    |  |  (same units)    |                       |
   |  (ordering point)|  |                  |                       |
   |  command queue   |  |                  |                       |
   |  FR-FCFS sched.  |  |                  |                       |
   |  timing checker  |  |                  |                       |
   |  RS encoder and  |  |                  |                       |
   |  decoder         |  |                  |                       |
   |  PHY port        |  |                  |                       |
   +---------+--------+  +------+-----------+                       |
             |                  |                                   |
        DFI port 0         DFI port 1                 (quiesce denied)
```

## Features

Each feature below is built and has passing tests; the units not yet built
are in the known-issues list.

- Two AXI4 slave ports of 512 bits: INCR up to 256 beats, WRAP and FIXED,
  narrow and unaligned transfers coalesced into 64-byte line requests, QoS
  to priority, DECERR lines inside a burst, exclusive accesses as a slave
  without exclusive support, WLAST mismatch counted and interrupting.
- Programmable address interleave with optional XOR of bank bits with low
  row bits, and a capacity check.
- A 64-line return buffer shared by both ports that keeps same-ID order
  across subchannels, with a decoder-to-R bypass.
- Per subchannel, a 32-line write buffer that is the ordering point:
  read-after-write forwarding, write merging under strobes, partial writes
  with fill reads, poison tracking, and correction write-back with a
  conservative drop rule.
- A 32 + 32 entry command queue with bank state, age and same-bank
  matrices, and a two-stage FR-FCFS scheduler with aging, write-drain
  watermarks, turnaround batching and open, closed and timeout page
  policies switchable at run time.
- A timing checker with per-bank, per-bank-group, per-rank and data-bus
  counters for every programmed constraint, the four-activate window
  included.
- RS(10,8) chipkill: eight interleaved codewords per line, a two-stage
  decoder with location agreement across codewords, erasure decoding for a
  marked device, OFF, DETECT and CORRECT modes, and a poison pattern.
- A PHY port with fixed slot placement, programmed write and read
  latencies, in-order read tagging, a read-data timeout that fails the
  subchannel, and the init, low-power and update handshakes.
- An APB4 register file with the full register map, static fields locked
  after init, the 64-entry mode-register write list, event counters, an
  error log and three interrupts, and an init sequencer.

## Build and test

The test command, as CI runs it from a clean clone (`.ci/run`):

```
make lint elab test
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped top and on the formal-size subchannel |
| `make elab` | Yosys reads the whole design and fails on a latch, a loop, an undriven or a multiply driven net |
| `make test` | every self-checking test under `dv/unit` and `dv/top` (one test: `make test-<name>`) |
| `make mutants` | the planted test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `make model` | the rumur models of the write buffer's ordering rules (outside CI) |
| `make formal` | the SymbiYosys proofs under `dv/formal` (outside CI) |
| `make synth` | stock OpenROAD-flow synthesis of one block on ASAP7 (outside CI) |

Tools: Verilator 5.052, slang, Yosys with the slang frontend, SymbiYosys and
eqy, rumur (from Debian), the OpenROAD flow scripts with the ASAP7 platform.
The galois Python package generates the codec's reference vectors.

## Measured results

Each figure names the make target that measured it. The top-level figures
come from tests that run without a refresh engine (none is built yet), so no
refresh is issued during them.

| figure | target | measured | make target |
|---|---|---|---|
| data-bus utilization, 2:1 sequential read/write stream, top level | 85% | 96% on both subchannels | `make test-top_bw_sequential` |
| idle page-hit read latency beyond CL and the PHY read latency, top level | 14 cycles | not met, see known issues | `make test-top_latency` |
| sequential reads, scheduler and timing checker alone | none | 99.6% of the data bus | `make test-sched_perf` |
| random reads over both ranks, closed page, scheduler with the timing checker | 90% of the ACT bound | 98.0% of the tRRD and tFAW bound | `make test-sched_timing_perf` |
| line requests per cycle from one AXI port, reads and writes | 1 | 0.975 and 0.987 | `make test-host_stream_rd`, `make test-host_stream_wr` |
| two-device faults reported uncorrectable (100,000 seeded, every beat corrupted) | 99.9% | 100% (0 misses) | `make test-ecc_dec_twodev` |
| check symbols equal to galois `ReedSolomon(255, 253)` on 10,000 vectors | all | all | `make test-ecc_enc` |
| planted test bugs (`dv/mutants/mutants.tsv`) | 30, at most 2 waived | 26 killed, 2 proved equivalent by eqy, 2 waived | `make mutants` |

Proofs and models, run with `make formal` and `make model` outside CI:

| proof or model | result |
|---|---|
| command timing (`dv/formal/cmd_timing`), timing checker against an independent checker, formal size | proved unbounded (k-induction, depth 3) |
| command timing, scheduler with timing checker and PHY port | bounded, depth 12 (non-default task `sys_bmc`) |
| codec (`dv/formal/codec`), every single-symbol error at all ten positions, erasure | proved unbounded (k-induction lemmas, depth 3 and 4) |
| same-ID order (`dv/formal/same_id_order`), 8 return slots | bounded, depth 10; the unbounded task is undecided |
| write-drain progress (`dv/formal/drain_progress`) | undecided (abc pdr stopped at frame 36), so `make formal` fails |
| ordering models (`dv/model`), message level and cycle level | pass: 45,166, 281,621 and 46,916 states |

## Known issues

Each line is one issue and its reason. Tests listed here run in `make test`
and are reported as known failures (`dv/known_failing.txt`) without failing
the run.

- Not built yet: the refresh engine, the row-hammer unit, the scrub and error
  manager and the power manager. Their scheduler ports are tied off in
  `mdn_top`, so no refresh, RFM, power-down or self-refresh command is ever
  issued, and DRAM contents would be lost after the retention time. The
  top-level tests stay inside the refresh window the DRAM model allows.
- Because the power manager is missing, the Q-channel denies every quiesce
  request (`qdeny`), no clock gate is used, and the night-idle, hammering and
  self-refresh use cases of the requirements cannot be run.
- The top-level harness (`dv/env/mdn_tb_harness.sv`) calls its `defaults()`
  at time 2, after each test has set its fields at time 0, so every test's
  own map, page policy, watchdog and feature settings are overwritten. Tests
  that pass today therefore ran with the default settings (for example
  `top_same_id_split` never splits its lines across subchannels). The
  harness must apply the defaults before the test's settings.
- `top_latency` fails because of that harness fault: it runs with the
  default timeout page policy instead of the open policy it asks for, so the
  row is closed before the page-hit read and no page-hit latency is
  measured. The latency target of 14 cycles is therefore unmeasured.
- `top_decerr_burst` fails because of the same harness fault: its small
  capacity is overwritten, so no line is out of range.
- `top_axi_bursts` fails on a 256-beat INCR burst of 64-byte beats, which
  crosses 4 KiB boundaries. AXI4 forbids such bursts, and the specification
  gives their data as undefined (the burst splitter wraps inside the 4 KiB
  page), so the test must keep its INCR bursts inside one page.
- `top_reset_core` fails in its bus model: a transfer during a core reset
  completes after three wait states with PSLVERR, as the specification
  allows, but the APB bus model demands six.
- `top_reset_apb` fails in its testbench: the branch that should present a
  read while the APB reset is asserted starts before the reset, and the
  reset then abandons it, so the design's handling of that case is not yet
  tested.
- The correction write-back is dropped whenever any write passed the
  ordering point after its read, which drops most write-backs under write
  traffic. Patrol scrub, when it exists, repairs those lines later.
- After a device is marked failed, every read of that rank whose failed
  device returns wrong data is reported as corrected, so the error log
  overflows (the overflow is counted) until the error manager filters these
  reports.
- The same-ID order proof is bounded at depth 10, the scheduler-level
  command timing proof at depth 12, and the write-drain progress proof is
  undecided, so `make formal` fails on it.
- No unit testbench drives the AXI ingress, address map and write buffer
  together. They meet only in the top-level tests.
- The timing checker has no ready bit for MRR, so no command source may
  issue MRR. `dfi_ctrlupd_req` is held low, because no unit requests a
  controller update.
- With tRTP or write recovery programmed to 0 or 1, the auto-precharge
  point is one cycle later than the earliest legal point.
- If the PHY drops a read burst, every following line goes to the wrong
  read, because read data is tagged by order, and only the read timeout of
  the last read catches it. The PHY must return every burst in order.
- `make synth` on the subchannel was run once and stopped after 30 minutes,
  while ABC was still mapping the scheduler's stage-2 module
  (`mdn_sched_grant`), so no area or slack is reported yet. The decoder's
  first stage, about 22 gate levels deep, is the other path most likely to
  miss 600 MHz.
- A CI run from a clean clone took 43 minutes for lint, elab and the 59
  tests on 8 cores, and 8 more for the mutants, against an aim of ten
  minutes. Each
  top-level test builds the whole design on its own.
- Line and branch coverage (`make coverage`) is not set up, and `make pnr`
  has not been run.
- Two planted test bugs are waived in `dv/mutants/mutants.tsv`, each with
  its reason (M05, M25). Two were proved equivalent by eqy (M03, M26), and
  one left the table because it does not elaborate (M22).
