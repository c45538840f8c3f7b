# Aksu IP library

The Aksu library holds SystemVerilog blocks for one 200 Gb/s slice of a
carrier edge router's forwarding chip. The blocks share primitives and
bus-functional models, are verified with one flow and are taken to layout on
ASAP7 with one configuration.

The table below lists the blocks.

| Block    | Function                                                                      | Status         |
|----------|-------------------------------------------------------------------------------|----------------|
| Aksu-LPM | IPv4 longest-prefix match at one lookup per clock, with hitless route updates | Release 1.3    |
| Aksu-ACL | Multi-field ACL classifier with hitless rule update                           | Release 1.1    |
| Aksu-ECMP | Weighted ECMP resolver with consistent hashing and hitless member changes    | Release 1.1    |

## Repository layout

| Path              | Contents |
|-------------------|----------|
| `rtl/common/`     | Primitives of every block: FIFO, register slice, round-robin arbiter, find-first, RAM wrappers, reset synchronizer, clock-gate wrapper, AXI4-Lite slave, bubble intake, command queue, status FIFO, status-code counters and assertion macros, and the lint waivers that apply to every block |
| `rtl/lpm/`        | Aksu-LPM units, packages, tops, file lists (`aks_lpm_single.f`, `aks_lpm_vrf.f`) and lint waivers |
| `rtl/acl/`        | Aksu-ACL units, package, top and file list (`aks_acl.f`) |
| `rtl/ecmp/`       | Aksu-ECMP units, package, top, file list (`aks_ecmp.f`) and lint waivers |
| `dv/common/`      | Bus-functional models of the blocks' ports (stream source, stream sink with backpressure, AXI4-Lite host), behavioural RAM macro models, test settings, the test and coverage summaries, and the mutant draw and run scripts (dv/common/mutants.rst) |
| `dv/lpm/`         | Aksu-LPM testbench, tests, unit testbenches, cover points, proofs, gate-level runs, Murphi models, mutants, coverage waivers and known issues |
| `dv/acl/`         | Aksu-ACL testbench, tests, unit testbenches of the hit counters and the priority resolver, cover points, proofs, gate-level runs, mutants, coverage waivers and known issues |
| `dv/ecmp/`        | Aksu-ECMP testbench, tests, unit testbenches of the flow hash and the activity unit, cover points, proofs, gate-level runs, mutants, coverage waivers and known issues |
| `dv/tests/cases/` | Test inputs written for the blocks |
| `doc/lpm/`        | Aksu-LPM interface specification, design description and design review |
| `doc/acl/`        | Aksu-ACL interface specification, design description and design review |
| `doc/ecmp/`       | Aksu-ECMP interface specification, design description and design review |
| `sw/`             | Register headers |
| `syn/`            | Constraints of each block, and the layout configuration with its hooks |
| `tools/`          | Make includes and scripts of the synthesis, layout, simulation and equivalence tools |

## Build and test

The test command is:

```
make ci
```

It took 26 minutes for the three blocks on an 8-core machine in its last
timed run (.ci/run from a clean clone, 387 tests, with nothing else
running); it has not been timed on fewer cores. It runs these targets, each of which fails the run when a check of
any block fails or cannot run. Each target runs the target of the same name of every
block (`make lint-lpm`, `make test-lpm` and so on run one block alone).

| Target          | What it does |
|-----------------|--------------|
| `make lint`     | Verilator -Wall and slang on each shipped build, waivers with their reasons in rtl/common/lint/waivers.vlt and in each block's lint folder (rtl/lpm/lint/waivers.vlt) |
| `make test`     | The unit testbenches and every top-level test of each build in the simulator and in Verilator, with assertions on; one line per test of every block and a final line `N passed, N failed`. For Aksu-LPM these are the unit testbenches of the completion buffer and the range-write engine and the top-level tests of both builds, and static_group also runs on the RTL of the macro build with the behavioural macro models of dv/common/gls. For Aksu-ACL these are the unit testbenches of the hit counters and the priority resolver, and the top-level tests at 512 entries in both simulators and at 64, 128, 256 and 1,024 entries and one and eight banks in the simulator, and all_match and random_rules also run on the RTL of the macro build with the macro models and the platform's clock-gate cell model. For Aksu-ECMP these are the unit testbenches of the flow hash and the activity unit, and the top-level tests at the shipped size in both simulators and at 64 groups and 1,024 buckets, 256 groups and 4,096 buckets, and 4,096 groups and 1,024 buckets in the simulator (random_traffic and random_init also in Verilator at the smallest size), and smoke and region_switch also run on the RTL of the macro build with the macro models |
| `make elab`     | The synthesis tool's check for latches, combinational loops and undriven or multiply driven nets |
| `make coverage` | Line and branch coverage in Verilator over a set of tests, against 90%, with the test plan's cover points; exclusions and their reasons are in each block's waivers (dv/lpm/coverage_waivers, dv/acl/coverage_waivers, dv/ecmp/coverage_waivers) |
| `make formal`   | SymbiYosys proofs at small sizes and the same properties as assertions in the simulator. For Aksu-LPM these cover the FIFO, register slice, ID pool, arbiter, quarantine order and retirement, group ownership and counts, range exclusivity, completion order and read-ID lifetime (dv/lpm/formal/README.rst). For Aksu-ACL they cover the hit counters against a plain counter array, the priority resolver against a linear search, the clock-gate model, and the bubble order, result flow and status order of the units wired together (dv/acl/formal/README.rst). For Aksu-ECMP they cover the activity unit against a plain bit array, the bubble order, request and result flow, status order and the offset formula (dv/ecmp/formal/README.rst) |
| `make mutants`  | Each block's 30 mutants, each on a copy of the RTL against its test, by dv/common/mutants.sh (dv/lpm/mutants/, dv/acl/mutants/ and dv/ecmp/mutants/, each with its table, draw settings and README). The tables are drawn by dv/common/mutants_draw.py, and both scripts are described in dv/common/mutants.rst |

A failing test that is on its block's known-issues list
([dv/lpm/known_issues.txt](dv/lpm/known_issues.txt),
[dv/acl/known_issues.txt](dv/acl/known_issues.txt),
[dv/ecmp/known_issues.txt](dv/ecmp/known_issues.txt)) is reported but does not
fail the run. Results go to `build/<block>/`, or below the folder that `BUILD`
names.

Targets outside CI:

| Target                | What it does |
|-----------------------|--------------|
| `make synth`          | Synthesis of every top at full size on ASAP7, with a summary of slack, worst paths, cells, area and macros |
| `make pnr`            | Release sign-off of the Aksu-LPM tops, of aks_acl at 512 entries and of aks_ecmp, each at full size: synthesis, placement and routing under OpenROAD-flow-scripts on ASAP7 from one configuration (syn/layout.mk) and the block's synthesis SDC, a check of the layout reports (syn/layout_check.py), the equivalence checker on each routed netlist against its RTL, and one top-level test (static_group for Aksu-LPM, all_match for Aksu-ACL, smoke for Aksu-ECMP) and a reset from X on each synthesized netlist in the simulator. One build alone is signed off with `make layout-BUILD equiv-routed-BUILD gate-test-BUILD gate-reset-BUILD` (builds single, vrf, acl512 and ecmp) |
| `make equiv-synth`    | The equivalence checker on each synthesized netlist against its RTL |
| `make exhaustion-full`| Aksu-LPM group exhaustion at the full 65,536 groups (about 9.6 million cycles) |
| `make model`          | The Murphi models of the Aksu-LPM update protocol (needs the rumur package) |

The tools behind each target and their versions are listed in
[tools/README.rst](tools/README.rst).

## Aksu-LPM

Aksu-LPM is an IPv4 longest-prefix-match engine. It resolves one destination
address per clock at 320 MHz against a DIR-24-8 table held in external HBM
behind four AXI4 ports, and it changes routes while lookups run. Every lookup
returns the match under the route set as it stood before or after each update
that overlapped it.

### Block diagram

```
            key streams (AXI4-Stream, 64 bit)                 result streams
                   |                                                ^
                   v                                                |
           +---------------+    slot alloc     +--------------------+--+
           |  key intake   |------------------>|   completion buffer   |
           | credit, slots |<------------------| lane RAMs, re-issue   |
           +-------+-------+   credit return   | in-order release      |
                   | first-level reads         +----+-------------^----+
                   v                     group reads |             | lookup responses
           +-------------------------------------------v-------------+----+
           |                      read scheduler                          |
           |  per port: three queues, arbiter, 256 IDs, ID table, R lanes |
           +---------+---------------------------------------^------------+
                     | AR                        R            | update reads
                     v                                        v
      AXI4 x4 <==================================>  +----------------------+  AW, W, B
      (256-bit data, 34-bit address)               |  range-write engine  |=========> AXI4 x4
                                                   |  four contexts       |
           +--------------+    +---------------+   +---+-----------+------+
           |    group     |<-->|    epoch      |<------+           |
           |  allocator   |    |   tracker     |                   | commands, status
           +--------------+    +---------------+       +-----------+------+
                                                       |  control/status  |<== AXI4-Lite
                                                       +------------------+==> irq_o
```

### Builds

| Top            | Key streams | VRF tables | Completion slots per stream |
|----------------|-------------|------------|-----------------------------|
| aks_lpm_single | 1           | 1          | 1,024                       |
| aks_lpm_vrf    | 2           | 16         | 512                         |

Both tops have the parameter GROUP_COUNT (65,536 in the shipped builds, lower
for exhaustion tests). The ports, registers, formats and error outcomes are
specified in [doc/lpm/interface.rst](doc/lpm/interface.rst), the
microarchitecture is described in [doc/lpm/design.rst](doc/lpm/design.rst), and
the design review's findings with their covering tests are in
[doc/lpm/design_review.rst](doc/lpm/design_review.rst).
Software sees the block through the register header
[sw/aks_lpm_regs.h](sw/aks_lpm_regs.h).

### Release

Aksu-LPM is at release 1.3; the BUILD register reads version 0x0103. The
completion buffer keeps a result RAM per lookup lane and takes every lane in
every cycle, so lookup beats never wait for each other, and each read port
passes update beats into a FIFO of their own and lookup beats into a
response register of their own, so update beats never delay a lookup. The
control port takes the AW and W of a write in one cycle, so a reset of
the block between them can no longer shift later writes. The reads of e have
their own queue, AXI IDs and response FIFO at each read port, and fill
writes are ordered by when each command's read of e was answered, so the
worked update latency bound is within the target under the conditions of the
interface specification, section 10. Both tops were
synthesized, placed and routed whole at full size by the targets of
`make pnr` on the released RTL, and their figures are in the measured
results below. What was run for the release and what was not is listed in
doc/lpm/design.rst, section 12.5.

### Features

- One key per clock over one stream, or over two independent streams with 16
  VRF tables selected per key, results in key order per stream.
- DIR-24-8 table in external memory over four 256-bit AXI4 masters with an
  address interleave, 256 read IDs per port (four of them for the reads of
  e) and out-of-order responses.
- Hitless add and delete commands through AXI4-Lite: up to four commands in
  flight with a range hazard check, depth-compare read-modify-write with
  WSTRB, group creation with fill before publish, collapse of uniform groups
  with quarantine until every lookup that could hold the old pointer has
  retired, and default routes changed through an epoch marker.
- Memory errors end lookups with status memory error and commands with
  MEMORY_ERROR, with the group accounting of the specification.
- Counters, a 16-entry command FIFO, a 16-entry status FIFO with sequence
  numbers, and an interrupt.

### Measured results

The table below gives the figures against the requirements' targets, with the
make target that measured each.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Keys accepted per cycle, 100,000 keys, latency 40 to 250, 30% in groups, aks_lpm_single | 0.98 | 1.0000 | `make test` (throughput) |
| The same, aks_lpm_vrf, both streams | 0.98 | 1.0000 | `make test` (throughput) |
| The same, aks_lpm_vrf, one stream alone | 0.98 | 0.9987 to 0.9990 | `make test` (throughput_one) |
| The same with a /25 to /32 update every 400 cycles, single / vrf / vrf one stream | 0.98 | 1.0000 / 1.0000 / 0.9983 | `make test` (update_throughput, update_throughput_one) |
| Unblocked direct-entry lookup, cycles beyond its memory latency | 16 | 12 | `make test` (latency) |
| The same, behind an update beat of its port while three update lanes hold responses of e | 16 | 12 | `make test` (lookup_latency_urgent) |
| The same, behind one to eight update beats of its port, single / vrf | 16 | 12 / 12 | `make test` (lookup_behind_updates) |
| The same, behind later keys whose slots agree with its own in bits [1:0] answered just ahead of it, k = 0 to 3 on its port and one such key per cycle on each other port, worst, single / vrf | 16 | 12 / 12 | `make test` (lookup_bank_burst) |
| The same, with later keys whose slots agree with its own in bits [1:0] answered on the other ports in the same cycles and none ahead on its port, single / vrf | 16 | 12 / 13 | `make test` (lookup_behind_lookups) |
| A direct-entry lookup blocked by earlier keys of its stream answered just before it, on its port or the others, whose results leave ahead of its own, worst, single / vrf | none (blocked) | L + 69 / L + 130 | `make test` (lookup_behind_lookups) |
| Group-creating add, cycles beyond read of e + slowest fill + pointer write | 64 | 29 to 30 | `make test` (update_latency_40, update_latency_250, update_throughput, update_throughput_one) |
| The same, two and four group-creating adds pushed back to back, single / vrf | 64 | 29 / 29 | `make test` (update_fill_overlap) |
| The same, four group-creating adds whose fills start in one cycle, single / vrf | 64 | 53 / 53 | `make test` (update_fill_aligned) |
| The same, beside range updates of the other three contexts whose every read changes its beat, single / vrf | 64 | 35 / 35 | `make test` (update_fill_contention) |
| The same, responses of e answered beside lookup beats of keys whose slots agree in bits [1:0] while three other adds fill, single / vrf | 64 | 53 / 53 | `make test` (update_bound_fill) |
| The same, read of e on a port whose lookup queues are busy while the other contexts' reads wait there, single / vrf | 64 | 30 / 30 to 31 | `make test` (update_bound_reads) |
| Worst setup slack at 3.125 ns, slow corner, the synthesis tool's layout estimate, single / vrf | 0 ps | +275.1 / +87.6 ps | `make synth` |
| Worst setup slack at 3.125 ns after routing, slow (WC) / fast (BC) corner, single | 0 ps | +1241.8 / +1842.4 ps | `make pnr` |
| The same, vrf | 0 ps | +1293.1 / +1933.7 ps | `make pnr` |
| Worst hold slack after routing, slow (WC) / fast (BC) corner, single | 0 ps | +57.2 / +20.4 ps | `make pnr` |
| The same, vrf | 0 ps | +54.6 / +17.1 ps | `make pnr` |
| Unrouted nets and router DRC violations, single / vrf | 0 | 0 and 0 / 0 and 0 | `make pnr` |
| Standard cells after routing, single / vrf | | 295,278 / 307,758 | `make pnr` |
| Standard-cell area, single / vrf | | 40,904 / 42,488 µm² | `make pnr` |
| Macros, each top | | 26 (9,815 µm²) | `make pnr` |
| Core utilization, single / vrf | | 48.7% / 49.0% | `make pnr` |
| Routed wire length, single / vrf | | 1.77 m / 1.76 m | `make pnr` |
| Routed netlist equal to the RTL, single / vrf | proof | equivalent / equivalent | `make pnr` |
| Synthesized netlist equal to the RTL, single / vrf | proof | equivalent / equivalent | `make equiv-synth` |
| static_group and reset from X on the synthesized netlist, single / vrf | pass | pass / pass | `make pnr` |
| Line / branch coverage of the RTL | 90% | 98.9% / 96.5% | `make coverage` |
| Mutants killed, of 30 | 28, at most two waived | 28 killed, 2 waived | `make mutants` |

The design's worked bound on the update latency is 63 cycles beyond the
memory latencies in its worst case, three other adds filling ahead of an
add whose response of e and theirs showed RVALID together (doc/lpm/design.rst,
section 4.5).

The completion buffer takes a lookup beat from every lane in every cycle, so
an unblocked direct-entry lookup takes L + 12 whatever lookup or update
beats are ahead of it, and L + 13 in aks_lpm_vrf, where the other stream can
take one turn at the intake or release arbiter. A lookup whose earlier keys
of its stream are answered just before it is blocked as the interface
specification, section 10, defines it, because their results leave ahead of
its own, one per cycle, so the target does not apply to it
(doc/lpm/design_review.rst, row 30).

### Known issues

Open items are listed, one line each with its reason, in
[dv/lpm/known_issues.txt](dv/lpm/known_issues.txt).

## Aksu-ACL

Aksu-ACL is a multi-field access-control-list classifier. It classifies one
packet header per clock at 320 MHz against up to 512 ternary rules of 144
bits, and returns in key order the action of the matching rule of lowest
priority value. The host adds, replaces and removes rules, range checkers and
the default action while keys flow. Every change is applied between two keys,
so each result is the classification under the rule set before or after each
change that overlapped its key, and successive keys never see an older rule
set.

### Block diagram

```
   key stream (128-bit TDATA, 32-bit TUSER)                      result stream (64 bit)
         |                                                                ^
         v                                                                |
  +--------------+   +-------------+   +----------------+   +-------------+-----+
  |  key intake  |-->| match array |-->|   priority     |-->|   result stage    |
  | I: credits,  | K | M: entries  |   |   resolver     | A | action RAM,       |
  |    bubbles   |-->|  in banks,  |   | T1: priorities |-->| R: default action,|
  | K: 16 range  |   |  ternary    |   | T1..Tn: tree   |   |    result FIFO    |
  |    checkers  |   |  compare    |   +-------+--------+   +---------+---------+
  +------^-------+   +-------------+           |                      | credit return
         |  ^                                  v                      |
         |  +----------------------------------|----------------------+
         |                             +-------+--------+
         | bubbles                     |  hit counters  |
  +------+---------+   completion      | C0..C3, read,  |
  | command engine |<------------------+ add, forward,  |
  | FIFO, issue    |   and payload     | write, sweep   |
  +------+---------+                   +----------------+
         | statuses
  +------+-----------+
  | control/status   |<== AXI4-Lite
  +------------------+==> irq_o
```

### Build

The top, aks_acl, has the parameters ENTRY_COUNT (64 to 1,024, power of two,
512 in the shipped build) and BANK_COUNT (1 to 8, power of two, 4 shipped),
and 16 range checkers. The ports, formats, commands, registers, ordering
rules and error outcomes are specified in
[doc/acl/interface.rst](doc/acl/interface.rst), the pipeline and its budgets
are described in [doc/acl/design.rst](doc/acl/design.rst), and the design
review's findings with their covering tests are in
[doc/acl/design_review.rst](doc/acl/design_review.rst). Software sees the
block through [sw/aks_acl_regs.h](sw/aks_acl_regs.h). The BUILD register reads
version 0x0101, release 1.1, whose control port takes the AW and W of a
write in one cycle.

### Features

- 144-bit ternary match (the key's 128 TDATA bits and 16 range-checker bits)
  over every entry in parallel, in banks with a key copy each, with entry
  storage written through one clock gate per entry.
- Lowest priority value wins, ties to the lower entry index, resolved by a
  pipelined tree of at most three levels per stage, whose stage count follows
  ENTRY_COUNT.
- 16 port range checkers on the source or destination port.
- Action RAM and a default action set by command, so rule and default changes
  are ordered with each other.
- 64-bit packet and byte counters per entry, with forwarding across the three
  writes a read cannot see, returned and reset by every replace or clear.
- Commands WRITE_ENTRY, CLEAR_ENTRY, READ_COUNTERS (with or without clear),
  WRITE_RANGE and SET_DEFAULT, each carried by a bubble that writes every
  piece of state in the stage that reads it. Bubbles take idle cycles, or are
  forced after UPDATE_WAIT cycles (1 to 32).
- A 4-entry command FIFO, a 16-entry status FIFO with a 128-bit payload and a
  status credit for every issued command, counters and an interrupt.

### Measured results

The table below gives the figures against the specification's targets, with
the make target that measured each.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Keys accepted per cycle, 100,000 keys, no commands, ENTRY_COUNT 64 / 512 / 1,024 | 1.0 | 1.0000 / 1.0000 / 1.0000 | `make test` (throughput) |
| The same at 512 with a WRITE_ENTRY every 400 cycles and a READ_COUNTERS every 1,000 | 0.99 | 0.9965 | `make test` (throughput_commands) |
| Key handshake to result valid, ENTRY_COUNT 64 / 512 / 1,024, cycles | 16 | 7 / 8 / 9 | `make test` (latency) |
| COMMAND write to its status, bursts of four at UPDATE_WAIT 1 to 32, worst, cycles | 64 | 46 | `make test` (command_latency) |
| Worst setup slack at 3.125 ns, slow corner, the synthesis tool's layout estimate | 0 ps | +50.2 ps | `make synth` |
| Standard cells, registers, area after synthesis | | 386,252 cells, 168,165 registers, 73,467 µm² | `make synth` |
| Worst setup slack at 3.125 ns after routing, slow (WC) / fast (BC) corner | 0 ps | +845.0 / +1755.8 ps | `make pnr` |
| Worst hold slack after routing, slow (WC) / fast (BC) corner | 0 ps | +44.9 / +21.7 ps | `make pnr` |
| Unrouted nets and router DRC violations | 0 | 0 and 0 | `make pnr` |
| Standard cells and their area after routing | | 438,672 cells, 75,385 µm² | `make pnr` |
| Macros | | 2 fakeram7_256x32, 8 fakeregfile_128x64 (2,949 µm²) | `make pnr` |
| Core utilization, routed wire length | | 48.0%, 2.54 m | `make pnr` |
| Routed netlist equal to the RTL, clock gates included | proof | equivalent | `make pnr` |
| Synthesized netlist equal to the RTL, clock gates included | proof | equivalent | `make equiv-synth` |
| all_match and reset from X on the synthesized netlist | pass | pass / pass | `make pnr` |
| Line / branch coverage of the RTL | 90% | 97.4% / 95.0% | `make coverage` |
| Test-plan cover points hit | 22 of 22 | 22 of 22 | `make coverage` |
| Proofs of the counters, the resolver, bubble order, flow and status order | pass | 6 proofs passed, all covers reached | `make formal` |
| Mutants killed, of 30 | 28, at most two waived | 29 killed, 1 waived (A31, proved equivalent at 8 entries) | `make mutants` |

The command latency is measured to the CMD_LEVEL read that first shows the
status, so it can exceed the true figure by the length of one read. The
block is laid out whole at 512 entries, the shipped size, because it routes
clean there: the requirements allow reduced sizes past 40,000 cells, and none
was needed. The synthesis netlist timed with an ideal clock and without
buffer trees shows -51.0 ps on tree stage T1, which the buffering and sizing
of layout remove: no path of the routed block has less than +845.0 ps of
setup slack at the slow corner.

### Known issues

Open items are listed, one line each with its reason, in
[dv/acl/known_issues.txt](dv/acl/known_issues.txt). None of them is a known
fault of the RTL. They state what the proofs, the macro models and the
Verilator runs leave unchecked.

## Aksu-ECMP

Aksu-ECMP is a weighted equal-cost multipath resolver. For each packet of an
ECMP group it hashes the flow fields, maps the hash onto the group's region
of the bucket table and returns the next hop that the bucket holds, one
request per clock at 320 MHz, with results in request order. Weights are
bucket shares that the host writes. Member changes are hitless: every
command is applied between two requests, a group can switch to a new region
with one descriptor write, and a conditional bucket write moves a bucket
only if no request has read it since its activity bit was cleared.

### Block diagram

```
   request stream (128-bit TDATA, 32-bit TUSER)                          result stream (64 bit)
         |                                                                          ^
         v                                                                          |
  +-------------+   +-------------+   +---------------+   +-----------+   +---------+------+
  |   intake    |   |  flow hash  |   |  group stage  |   |  bucket   |   |  result stage  |
  | I: credits, |-->| H: CRC-32C  |-->| H: descriptor |-->| B: bucket |-->| R: result,     |
  |    bubbles, |   | S: seed mix |   | X: offset     |   |    RAM    |   |    FIFO        |
  |    sweep    |   +-------------+   | Y: bucket     |   +-----^-----+   +--^-------+--+--+
  +---^-----^---+                     +-------+-------+         | idle       |       |  |
      |     |                                 |           +-----+------+     | row   |  |
      |     |                                 +---------->|  activity  |-----+       |  |
      |     |                                             | Y to R,    |             |  |
      |     |          credit return                      | forwarding |             |  |
      |     +---------------------------------------------+------------+-------------+  |
      | bubbles                                                                         |
  +---+------------+        done, ACTIVE and payload                                    |
  | command engine |<-------------------------------------------------------------------+
  +---+------------+
      | statuses
  +---+--------------+
  | control/status   |<== AXI4-Lite
  +------------------+==> irq_o
```

### Build

The top, aks_ecmp, has the parameters GROUP_COUNT (64 to 4,096, power of
two, 1,024 in the shipped build) and BUCKET_COUNT (1,024 to 16,384, power of
two, 8,192 shipped). A region holds 1 to 4,096 buckets. The ports, formats,
the hash, commands, registers, ordering rules, error outcomes and the host
procedures are specified in [doc/ecmp/interface.rst](doc/ecmp/interface.rst),
the pipeline and its budgets are described in
[doc/ecmp/design.rst](doc/ecmp/design.rst), and the design review's findings
with their covering tests are in
[doc/ecmp/design_review.rst](doc/ecmp/design_review.rst). Software sees the
block through [sw/aks_ecmp_regs.h](sw/aks_ecmp_regs.h). The BUILD register
reads version 0x0101, release 1.1, whose control port takes the AW and W of
a write in one cycle.

### Features

- CRC-32C over the five flow fields in network byte order, with one enable
  per field and both ports zeroed for fragments, then a seeded non-linear
  mix, ((crc XOR seed) x 0x9E3779B1) mod 2^32, whose top 16 bits are the
  hash.
- Group descriptors (valid, base, size of 1 to 4,096) and buckets (valid,
  24-bit next hop) in single-port RAM macros; the bucket is base +
  ((hash x size) >> 16), with no divide, and results carry OK, NO_GROUP or
  NO_BUCKET.
- An activity bit per bucket, set by every request with a valid group, in a
  register file read and written with forwarding from the three writes a
  read cannot see.
- Commands WRITE_GROUP, WRITE_BUCKET, WRITE_BUCKET_IF_IDLE, READ_ACTIVITY
  (with a 64-bit clear mask) and SET_HASH, each carried by a bubble that
  writes every piece of state in the stage that reads it. Bubbles take idle
  cycles, or are forced after UPDATE_WAIT cycles (1 to 32).
- A 4-entry command FIFO, a 16-entry status FIFO with a 64-bit payload and a
  status credit for every issued command, counters and an interrupt.
- A sweep after reset that clears every descriptor, bucket and activity row.
- Built on the shared AXI4-Lite slave, bubble intake, command queue, status
  FIFO and status-code counters of rtl/common, which Aksu-ACL also uses.

### Measured results

The table below gives the figures against the specification's targets, with
the make target that measured each. Where two figures are given for a test,
they are from the simulator and from Verilator.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Requests accepted per cycle, 100,000 requests, result stream always ready, no commands | 1.0 | 1.0000 | `make test` (throughput) |
| The same with a WRITE_BUCKET and a WRITE_BUCKET_IF_IDLE every 400 cycles each, a READ_ACTIVITY every 1,000 and a WRITE_GROUP every 2,000 | 0.99 | 0.9935 | `make test` (throughput_commands) |
| Request handshake to result valid, result stream ready, cycles | 16 | 8 | `make test` (latency) |
| COMMAND write to its status, bursts of four at UPDATE_WAIT 1 to 32, worst, cycles | 64 | 43 | `make test` (command_latency) |
| Weight accuracy, 1,000 buckets with weights 1, 2, 3, 4, 100,000 flows, worst member's distance from its weight share | 1 point | 0.107 / 0.232 points | `make test` (weight_accuracy) |
| Seed independence, groups of 2 and 4 members, 20,000 flows, seeds 0x1234ABCD and 0x9E3779B9, worst distance from an even split | 5 points | 2.071 / 2.097 points | `make test` (seed_independence) |
| Worst setup slack at 3.125 ns, slow corner, the synthesis tool's layout estimate | 0 ps | +1055.5 ps | `make synth` |
| Standard cells, registers, area after synthesis | | 21,956 cells, 6,253 registers, 18,619 µm² | `make synth` |
| Worst setup slack at 3.125 ns after routing, slow (WC) / fast (BC) corner | 0 ps | +1351.7 / +2026.8 ps | `make pnr` |
| Worst hold slack after routing, slow (WC) / fast (BC) corner | 0 ps | +65.4 / +19.7 ps | `make pnr` |
| Unrouted nets and router DRC violations | 0 | 0 and 0 | `make pnr` |
| Standard cells and their area after routing | | 25,738 cells, 3,884 µm² | `make pnr` |
| Macros | | 4 fakeram7_2048x39, 4 fakeram7_256x32, 1 fakeregfile_128x64 (15,233 µm²) | `make pnr` |
| Core utilization, routed wire length | | 45.9%, 0.13 m | `make pnr` |
| Routed netlist equal to the RTL | proof | equivalent | `make pnr` |
| smoke and reset from X on the synthesized netlist | pass | pass / pass | `make pnr` |
| Line / branch coverage of the RTL | 90% | 100% / 100% | `make coverage` |
| Test-plan cover points hit | 26 of 26 | 26 of 26 | `make coverage` |
| Proofs of the activity unit, bubble order, request flow, status order and offset formula | pass | 9 proofs passed, all covers reached | `make formal` |
| Mutants killed, of 30 | 28, at most two waived | 30 killed | `make mutants` |

The command latency is measured to the CMD_LEVEL read that first shows the
status, so it can exceed the true figure by the length of one read. The
block is laid out whole at the shipped size, 25,738 cells after routing.
The sign-off figures are from `make layout-ecmp equiv-routed-ecmp
equiv-synth-ecmp gate-test-ecmp gate-reset-ecmp`, the ECMP's part of
`make pnr` and `make equiv-synth`, run on the released RTL.

### Known issues

Open items are listed, one line each with its reason, in
[dv/ecmp/known_issues.txt](dv/ecmp/known_issues.txt). None of them is a
known fault of the RTL. They state what the proofs leave to simulation, how
the command latency is read, and that the seeded mix keeps two tiers apart
only when their seeds differ in many bits, so the host must draw seeds at
random.
