# gurkha-slc

gurkha-slc (`gk_slc`) is a sectored memory-side system cache. It sits between
the fabric and far memory, keeps its tags on die and its data in near memory
addressed as set x way x 4 KiB, and serves four 256-bit AXI4 slave ports with
sixteen partitions. Sectors are 4 KiB with sixteen 256-byte subsectors, each
with its own valid and dirty bit, so a miss fetches one subsector and an
eviction writes back only dirty subsectors.

```
            s_* AXI4 x4 (x2)                    APB4         irq
                  |                               |            ^
        +---------v----------+              +-----v------------+----+
        | slave ports        |              | registers, counters,  |
        | split, partition   |              | error log             |
        | queues, reorder    |              +-----------+-----------+
        +---------+----------+                          | configuration
                  | pieces                              v
        +---------v----------+   lookups   +-------------------------+
        | request tracker    +------------>| tag banks x4 (T1..T6)   |<--> capacity unit
        | chains, reserves   |<------------+ SECDED, pseudo-LRU,     |
        +--------------------+  decisions  | hints, forwarding       |<--> NT buffer
                                           +----+---------------+----+     64 subsectors
                                    read hits   |               | owner dispatch
                                   +------------v---+   +-------v------------------+
                                   | near scheduler |<->| fill and eviction engine |
                                   +------------+---+   | 48 data slots, records   |
                                                |       +-------+------------------+
                                  m_near_* x2 (x1)              |
                                                        +-------v--------+
                                                        | far scheduler  |
                                                        | token buckets  |
                                                        +-------+--------+
                                                                |
                                                             m_far_*
```

## Builds

Two builds ship, selected by one define (`GK_BUILD_SMALL`).

| Build | Slave ports | Near ports | Partitions | Ways | Capacity | Sets | Trackers |
|-------|-------------|------------|------------|------|----------|------|----------|
| Large | 4 | 2 | 16 | 16 | 512 MiB | 8192 | 128 |
| Small | 2 | 1 | 8 | 8 | 64 MiB | 2048 | 32 |

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst`, the
protocol models `doc/models.rst`, and the register header `sw/gk_slc_regs.h`.

## Running

The test command is `make ci`. It runs lint, the unit and top-level
tests, elaboration, the proofs, the mutants and coverage under one job
server of `JOBS` slots (`.ci/run` passes the number of cores), building
each top-level testbench once per build, with line, branch and cover-point
counters, and sharing it between the runs, the mutants and the coverage
report. `.ci/run` installs what is missing (make, a C compiler, Python,
patch, ccache and flock) and calls it. Verilator, verilator_coverage,
slang, Yosys, SymbiYosys, eqy, Verible and, for `make gates`, Icarus
Verilog and the OpenROAD flow are part of the machine image and are
checked, not installed. Verilator's C++ is compiled through ccache, so
the mutant copies reuse the object files of the unchanged modules.

| Target | What it does |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang (warnings as errors) on both builds, with waivers and reasons in `rtl/lint/waivers.vlt`, and a check that every RTL file is in the Verible format (the include files are left out because the formatter drops the aligned columns of their defines) |
| `make test` | Unit tests (`dv/unit/*`, the reference model test) and the top-level tests in `dv/tests/list.txt` on both builds, longest runs first |
| `make elab` | Yosys (read_slang) on both builds; fails on a latch, logic loop, undriven or multiply driven net |
| `make formal` | Every `formal/*/run.sh`: SymbiYosys proofs of the tracker at four entries and of the slave port's read order at four bursts; an undecided or timed-out proof fails |
| `make mutants` | Applies each row of an enabled unit in `dv/mutants/mutants.tsv` to a copy and runs its test; a row whose test ends in `.eqy` is an eqy equivalence proof |
| `make coverage` | Merges the coverage data of every top-level run of both builds and checks RTL lines and branches against 90% and every cover point of `dv/tb/gk_coverage.sv`; exclusions are in `dv/coverage/exclusions.txt` and cover points not yet hit in `dv/coverage/unhit.txt`, each with its reason |
| `make model` | Murphi models of the sector protocol (outside CI, needs the `rumur` package) |
| `make area` | Cells and flop bits per unit from a generic Yosys synthesis of each unit, both builds (outside CI) |
| `make synth`, `make pnr` | ASAP7 synthesis of the large build, and layout of the small build at 256 sets unit by unit from `syn/pnr_units.txt` with one summary row per unit (outside CI); `GK_TOP=<module> bash syn/synth.sh` synthesizes one unit as its own top, and `GK_TOP=<module> bash syn/pnr.sh <stage>` runs one unit of the small build to one stage |
| `make gates` | Synthesizes each unit of `dv/gates/units.txt` in the small build with 256 sets, checks in Icarus that its netlist leaves a one-cycle reset from X with every control output known, and runs two top-level tests with the netlists of the units listed for layout in place of their RTL (outside CI) |

Runs that take longer than CI allows sit in `dv/tests/list_long.txt`
(`bash dv/run_tests.sh -l dv/tests/list_long.txt`), outside CI. The
runs there are longer versions of runs in `list.txt`.

`.ci/run` on a clean clone of this version's integrated tree, with an
empty HOME, took 75 minutes (4,505 seconds) on the 8-core, 23 GiB
machine, with unit layouts and `make gates` running beside it, and
passed. It ran lint, elab, every unit test, the proofs, the 35 mutant
rows, 134 top-level runs and the coverage report. Of the runs, 130 passed
and 4 failed as listed known issues. The top-level runs took 167
processor-minutes, and the longest took 484 seconds of wall clock
(`maint_traffic` large seed 75) on the loaded machine, where the previous
measurement with one layout job beside it gave 303 seconds.
`dv/tests/durations.txt` holds each run's processor seconds from that
run, so the longest runs start first. After that run, the two `wait_bounds`
lines of the known-issues list, which had been written against the
design before the NT walk hold and which passed, and the two cover points
that the run hit for the first time were taken off their lists.

## Features

The features below are built and run at the top level in `make test`.

- AXI4 slave ports with INCR, WRAP and FIXED bursts of every size up to 32
  bytes, split into pieces at subsector boundaries, per-partition queues
  with weighted round robin, a 48-entry read burst table, a 128-slot
  reorder buffer with four slots reserved per partition, and per-ID
  ordering of R and B. Same-ID order is kept on both sides by a link from
  each burst to the previous burst of its ID, with no burst-by-burst
  dependency matrix, and a sent piece is charged to the slot and space
  counts one cycle after the split. The same-ID compare of a new AR feeds
  only the order registers, so a first piece goes to the partition
  arbiter in its split cycle only while no other burst is still sending.
  The split takes the piece length, last beat and next offset from byte
  masks with one shift by AxSIZE.
- A registered port-to-tracker interface: each port loads pieces into a
  two-entry skid, and the tracker gives reserve and shared entry tokens
  from registered counts and registered free-entry picks, so a presented
  piece is never refused.
- A request tracker with sector chains, replay that keeps a refused
  lookup's place, reserved and shared entries per partition, and two
  entries reserved for maintenance. Entries keep their state, links,
  sector and partition in flops and the rest of the piece in one payload
  RAM per slave port, read a cycle ahead for woken heads and replays, and
  each bank's decision is registered with its link search before it is
  applied. After a commit that raises reserves
  beyond the free entries, the pool gives no shared token until the free
  entries cover every partition's unmet reserve, so the reserved-tracker
  bound holds counted from the commit (the specification's Reserve changes
  section). A main-array read fill gives its entry back when its fill
  buffer is placed, because the buffer guards the way and the data returns
  by port tag.
- Four six-stage tag banks with whole-row tag RAM, SECDED on both tag
  codewords, tree pseudo-LRU in a two-port array, same-set forwarding of
  rows, pseudo-LRU accesses and capacity requests into victim choice, and
  the victim classes of the specification. A miss whose chosen way is busy
  waits for that way, so placement does not depend on when fills end. A
  waiting miss takes its bank's victim lock or sets a waiting bit for its
  tracker entry, and the holder's last decision hands the lock to the next
  waiting entry in rotating entry order, so every waiting miss has the
  bound that the specification states (Busy victim ways). No other
  request streams from, writes, fills or places into a locked way until
  the holder is placed (design review D10). The
  tag and pseudo-LRU RAMs are read from the T2 register, so their outputs
  serve as T3, and the row-write queue is a two-port RAM.
- Capacity approval at T5 against registered rooms that already count the
  unit's grants of the last cycle, by a parallel rule over the four banks
  in rotating order, so no bank's charge reaches a grant in its own cycle.
  Banks announce every occupancy drop at T5, where it counts against the
  approvals of its own cycle and the rooms of the next. A bank that
  announces a drop is refused approval in that cycle by the capacity unit
  itself, and takes are held only while a tag error repair that drops a
  counted sector has not yet landed, so corrected errors hold nothing
  (design review D6).
- The temporality predictor and the NT buffer: a 4,096-entry hint table
  written at eviction from the reuse bit and read at every sector miss,
  with up to four displacement hints held per slice so none is lost, and a
  64-entry fully associative buffer of subsectors with an LRU rank per
  entry, probed beside the main array, with pins and one replacement point
  for the four banks, chosen from registered state. A displaced dirty
  entry takes the incoming address at its grant, and its old address waits
  in a four-entry leaving table until it is written back. A maintenance
  visit waits while another bank's lookup matches its entry, and a walk
  visit that has waited holds its entry against every new access until
  its retry takes it, so the walk goes in at most 32 cycles after the
  accesses already on the entry end. A sector miss with a non-temporal
  hint, or with no candidate way, fills the NT buffer. A displaced entry is written back
  when dirty and sets its sector's hint to temporal. Before a sector is
  installed, its buffered subsectors are written back or dropped, so no
  read can find two copies.
- Demand fetch of one subsector with the critical 64 bytes first, partial
  writes merged under their strobes, write-back of dirty subsectors only,
  and no far write for a clean victim.
- Near-memory read ordering by sequence number, a read routing table in a
  two-port RAM, near return buffers of four entries per near port that
  take returned beats directly and release them out of order by
  destination port, and an output register per slave port. The R and B
  channels of the near and far ports and the W channel of every slave
  port enter through two-entry register slices with a registered ready,
  so each of those input bits loads one flop, at one cycle more of read
  return. Near read-out beats pass one more slice between the near return
  buffers and the fill store.
- Far-memory regulation: a token bucket and a deficit round robin per
  partition, work-conserving service of partitions without tokens, a
  pending-fill table with one list per partition so a fill that waits for
  tokens holds no buffer, 64 fill entries over 48 data slots with a slot
  released when its data has left, and read and write batching with forced
  write batches. Write-back records of one sector are ordered by a link
  from each record to the previous one, resolved a cycle after allocation
  against every live record, with their payload in a two-port RAM.
- Tag ECC that keeps occupancy equal to the tag rows: the identity word
  holds a present bit and the state word a copy of the partition ID, so
  either word alone tells whether a way is counted and for whom. Far read
  errors return SLVERR with RUSER 1 and poison the subsector through a tag
  fix-up, write misses in a poisoned set go to far memory with B after the
  far B, and POISON_CLEAR completes after the row rewrite.
- Clean, invalidate and clean-invalidate by range, partition and whole
  cache (NT buffer entries included), and the commit walk that applies new
  quotas.
- The APB4 register file with shadowed quotas and shares, counters with
  snapshot, the error log and the interrupt.
- Testbench hooks that flip tag RAM and pseudo-LRU bits and read the hint
  table, with top-level tests of corrected and uncorrectable tag errors
  under traffic, a check of every partition's counters against the
  reference model at the end of every top-level test, and a comparison of
  the hint table with the model's at the end of the NT tests in which the
  model predicts it.

## Measured results

The figures below were measured by `make test` (the top-level test named in
each row) on both builds.

| Figure | Target | Large build | Small build | Measured by |
|--------|--------|-------------|-------------|-------------|
| Read-hit latency, AR handshake to near AR handshake | 8 cycles or fewer | 8 | 8 | `perf_latency` |
| All-hit read bandwidth, 64-byte reads over random sets | 90% or more | 97.0% | 100.0% | `perf_bandwidth` |
| All-hit read bandwidth, 256-byte reads over random sets | 90% or more | 93.1% | 99.9% | `perf_bandwidth` |
| All ports reading one sector, 64-byte reads | reported beside the above | 50.0% | 99.8% | `perf_bandwidth` |
| Isolation, partition 0 alone on port 0: hit-rate loss | 2 points or fewer | 0.00 | 0.00 | `perf_isolation` |
| Isolation, partition 0 alone on port 0: p99 latency ratio | 1.3 or less | 1.03 | 1.03 | `perf_isolation` |
| Isolation, every port shared, 4 miss reads per partition and port: hit-rate loss | 2 points or fewer | 0.00 | 0.00 | `perf_isolation` |
| Isolation, every port shared, 4 miss reads per partition and port: p99 latency ratio | 1.3 or less | 2.31 | 1.05 | `perf_isolation` |
| Isolation, every port shared within the upstream limit (2 miss reads): p99 latency ratio | 1.3 or less | 1.05 | not run (the row above is within the limit) | `perf_isolation` |
| Far bytes per partition against its share, worst partition | within 3% | 0.02% | 0.07% | `perf_share` |
| Far port utilization, every partition busy | 90% or more | 94.7% | 94.7% | `perf_share` |
| Far port utilization, two partitions idle | 90% or more | 94.7% | 94.7% | `perf_share` |
| Bytes to the share-0 partition while others have tokens | 0% | 0.00% | 0.00% | `perf_share` |
| Misses of (ab)^n and (a^n b)^n in one way | 3 and 4 | 3 and 4 | 3 and 4 | `worked_sequences` |
| Initialization walk | 2056 and 1032 cycles or fewer | 2049 | 1026 | `init_walk` |
| Reserved entry after a commit that raises a reserve, beyond the stated bound | 0 cycles or fewer | -4 | -4 | `reserve_commit` |
| NT fills, displacements and dirty write-backs per run | more than 0 each | 2,944 to 3,167, 2,774 to 3,014, 695 to 808 | 886 to 943, 674 to 737, 137 to 157 | `nt_traffic` |
| Longest wait of a miss for busy victim ways in one set | within the test's bound (12,220 and 6,016 cycles) | 1,460 | 1,294 | `wait_bounds` |
| Clean of a dirty NT entry under back-to-back read hits | within the test's bound (68,032 and 10,176 cycles) | 42,552 | 5,688 | `wait_bounds` |
| RTL lines covered, both builds merged | 90% or more | 99.7% (3,819 of 3,831) | merged | `make coverage` |
| RTL branches covered, both builds merged | 90% or more | 99.5% (1,665 of 1,673) | merged | `make coverage` |
| Cover points hit | every one | 112 of 114 | merged | `make coverage` |

`perf_share` measures 200,000 cycles in the large build and 40,000 in the
small build, after warm-up. `nt_traffic` makes hundreds of NT fills,
displacements of clean and dirty entries and pins per run under
maintenance and resets, and fails when any of its counts is zero.

The figures above were measured in the clean-clone run of this version
described under Running.
Verilator's line coverage counts procedural statements only, so the line
figure leaves out continuous assignments, and the branch figure counts the
arms of every if, else, case item and conditional operator. The unit tests
are not instrumented, so the figures come from the top-level runs alone.

`make formal` proves, by k-induction with SymbiYosys: tracker exclusivity
and that no entry is lost or duplicated in a sector chain (depth 4, 121 s in the loaded CI run),
the reserved-tracker bound with reserves that change in any cycle (depth
7, 161 s), both at two ports, two partitions and four entries, and the
slave port's per-ID send and return order at four bursts (depth 6). Each
property is also a concurrent assertion in the bound checkers
(`gk_tracker_chk`, `gk_port_rd_order_chk`) that runs in every top-level
test.

The mutant table `dv/mutants/mutants.tsv` has 35 live rows over ten units,
19 of them in control logic. M32 to M35 left it because their lines are
gone from the restructured NT tags, and M40 to M43 were drawn for the NT
buffer in their place. In the clean-clone run 32 were killed, M21 and M29
were proved equivalent by eqy and M17 is waived with its reason.

## Synthesis and area

`make synth` of the large build was run twice on recent versions and
stopped both times in ABC's per-module mapping, after three hours and
after 3.9 hours, so there is no whole-block slack, cell count or area.
The tracker of the large build (229,454 generic cells by `make area`) is
one module above the size that ABC maps in reasonable time here. The
last completed run, on an older design before the maintenance engine,
gave -3,069 ps for 2.09 million cells and 288 RAM macros.

Single units were synthesized through the same flow and report script
(`GK_TOP=<module> bash syn/synth.sh`, with `GK_BUILD=small` for the small
build), with the top's 900 ps input and output delays on the unit's
ports, so a unit port that starts or ends at a register at the top is
timed pessimistically. The slack is the worst after `repair_design`
(driver sizing without placement), and the budget is the architecture's
per-instance cell budget. The table gives the latest run of each unit.

| Unit | Build | RTL | Cells | RAM macros | Worst slack | Budget |
|------|-------|-----|-------|------------|-------------|--------|
| `gk_slave_port` | large | this version | 121,247 | 18 | +31.5 ps (`init_busy` through the partition arbiter into a read queue's head register), register to register +625.9 ps | 60,000 |
| `gk_nt_buffer` | large | this version | 78,217 | 16 | +160.7 ps (the registered grant through the rank tree) | 60,000 |
| `gk_tag_bank` | large | before the victim lock and drop announcements | 97,413 | 77 | +407.8 ps (a displaced hint's sector input through the T5 hint recheck into the T4 victim choice), register to register +807.9 ps | 60,000 |
| `gk_near_sched` | large | this version | 52,833 | 4 | +677.8 ps | 50,000 |
| `gk_near_sched` | small | this version | 29,432 | 2 | +707.4 ps | 30,000 |
| `gk_tracker` | small | this version | 59,614 | 0 | +613.0 ps (`sp_req_part` through the pool's pick into `sp_req_ready`) | 40,000 |
| `gk_capacity` | small | this version | 8,767 | 0 | +435.3 ps (`req_victim_part` to `grant`) | 15,000 with `gk_maint` and two `gk_rsp_mux` |
| `gk_capacity` | large | before the drop announcements | 17,650 | 0 | +445.9 ps | 20,000 with `gk_maint` and four `gk_rsp_mux` |
| `gk_far_sched` | large | this version | 27,482 | 0 | +445.1 ps | 30,000 |

The fill and eviction engine has no figure. Its synthesis in the layout
flow was stopped after two hours in ABC, to give the machine's memory to
the other runs.

## Layout and gate-level checks

`make pnr` lays out the small build at 256 sets unit by unit, because the
whole does not synthesize in reasonable time here, from the one
`syn/config.mk` and `syn/constraints.sdc`: a 3,000 ps clock, 900 ps
maximum and 40 ps minimum input delays, and 900 ps maximum and -20 ps
minimum output delays on every data port, with no timing exception. The
units, their parameters and any lowered core utilization are listed in
`syn/pnr_units.txt`. Two units have more pins than a die edge at 30%
utilization holds, so they are placed at 10% (response mux, 2,106 pins)
and 2% (NT route, 3,486 pins). `syn/pnr_summary.py` ends the run with the
table below and fails on a missing report or an unparsed line. Units past
40,000 cells are not laid out, because this machine cannot route them in
memory. The microarchitecture document gives the plan and the cell counts
in its Layout section.

The rows below were printed by `syn/pnr_summary.py` after each unit was
run by `syn/pnr.sh` (the script that `make pnr` runs for each unit) on
this version's RTL. Slack is in ps, and total negative slack is 0 in
every row.

| Unit | Stage | Cells | Utilization | WC setup | WC hold | BC setup | BC hold | Nets | Unrouted | DRC | Result |
|------|-------|-------|-------------|----------|---------|----------|---------|------|----------|-----|--------|
| `gk_far_sched` | finish | 18,291 | 30.7% | +442.1 | +32.5 | +799.3 | +21.7 | 19,501 | 0 | 0 | pass |
| `gk_capacity` | finish | 8,571 | 31.5% | +306.7 | +12.8 | +789.2 | +13.8 | 8,865 | 0 | 0 | pass |
| `gk_maint` | finish | 3,970 | 33.4% | +1,537.7 | +9.2 | +1,835.0 | +19.2 | 4,095 | 0 | 0 | pass |
| `gk_rsp_mux` | finish | 4,354 | 13.9% | +530.1 | +27.4 | +861.3 | +30.6 | 5,931 | 0 | 0 | pass |
| `gk_nt_route` | finish | 2,813 | 2.2% | +573.7 | +32.5 | +870.3 | +26.0 | 4,521 | 0 | 0 | pass |
| `gk_regs` | clock tree | 36,636 | 32.4% | +456.5 | +71.2 | +972.7 | +0.1 | - | - | - | fail, detailed routing not finished |
| `gk_near_sched` | placement | 29,350 | 30.3% | +383.7 | +32.5 | +817.0 | +26.0 | - | - | - | fail, hold repair at clock tree synthesis |

The registers passed clock tree synthesis and global routing, and their
detailed routing was stopped by the machine's memory limit after 49
minutes in its first pass, at 10.6 GB, while CI ran beside it. The near
scheduler stops at clock tree synthesis: its 5,147 hold endpoints, most
of them return buffer and read order flops loaded straight from
`m_near_rdata` and the other near inputs, were left at -243 ps after the
resizer's limit of 6,403 hold buffers. An input register on those buses,
or minimum input delays that include the launching register's clock
insertion delay, would remove them; neither is made in this version.
`make pnr` therefore fails on two of its seven units.

`make gates` synthesizes each unit of `dv/gates/units.txt` in the small
build at 256 sets and checks in Icarus with the ASAP7 cell models that
its netlist leaves a one-cycle reset from X with every control output
known for 1,200 cycles (inputs held at 0 and driven randomly). Fields
that travel with a valid are checked only while their valid is set. It
then builds the small-build testbench once with the netlists of all seven
units of `syn/pnr_units.txt` in place of their RTL, and runs
`worked_sequences` (seed 62) and `random_traffic` (seed 13) against the
reference model. The tag bank is not laid out, so its four netlists (one
per BANK value) get the reset check only.

The results below are from one run of `make gates` on this version,
which passed in 45 minutes on the shared machine.

| Unit | Cells | Macros | From X | Top-level tests |
|------|-------|--------|--------|-----------------|
| `gk_far_sched` | 18,399 | 0 | pass | pass |
| `gk_capacity` | 8,192 | 0 | pass | pass |
| `gk_maint` | 3,405 | 0 | pass | pass |
| `gk_rsp_mux` | 2,480 | 0 | pass | pass |
| `gk_regs` | 33,763 | 0 | pass | pass |
| `gk_near_sched` | 28,705 | 2 | pass | pass |
| `gk_nt_route` | 2,543 | 0 | pass | pass |
| `gk_tag_bank`, one netlist per bank | 49,373 to 49,459 | 37 | pass | not run |

The slave port, tracker, fill engine and NT buffer are not checked at
gate level.

## Release 1.0

This version is release 1.0. Every feature listed above is built and
runs at the top level, and no data corruption or hang is known: the
corruption of design review D9 is fixed, the capacity race of D6 is
closed by the drop announcements, and the NT walk that read hits could
starve is bounded by the walk hold, which `wait_bounds` measures. The
layout and full-size synthesis targets are not met. After two rounds of
layout runs, five of the seven units of `make pnr` pass and two fail,
four units are too large to lay out here, and `make synth` of the large
build has not completed in two attempts. Those misses are listed below
with their best figures, as the project's rule for a release allows.

What was run for this release: `.ci/run` on a clean clone (lint, elab,
unit tests, proofs, mutants, 134 top-level runs and coverage, described
under Running), `syn/pnr.sh` on each unit of `syn/pnr_units.txt` and
`syn/pnr_summary.py` on the results, `make gates`, and the unit
syntheses named in the synthesis table. What was not run: `make synth`
of the whole block, layout of the tag bank, tracker, NT buffer, slave
port and fill engine, the protocol models (`make model`), the long runs
of `dv/tests/list_long.txt`, and any gate-level simulation with delays.

## Known issues

The failing top-level tests are listed with their reasons in
`dv/tests/known_issues.txt`. They run in CI and are reported without
failing it.

- With every port shared between partition 0 and fifteen miss partitions
  that keep 4 reads each in flight per port, partition 0's p99 read
  latency is 2.31 times solo in the large build (`perf_isolation`). That
  arrangement holds 60 miss bursts per port, above the specification's
  upstream limit of 48 read bursts and 64 read pieces per port, and AXI
  gives the port no way to refuse one partition's AR alone. Within the
  limit the ratio is 1.05. The guarantee at a shared port also needs
  different AXI IDs per partition, as the specification states.
- `rc4_rob_reserve` keeps 68 (large) or 100 (small) read bursts
  outstanding at one port, above the upstream limit, so partition 2 waits
  on the in-order AR channel. `rc4_rob_limit` checks the same reserve
  within the limit and passes.
- With 64-byte reads one sector read by all four ports is bounded at 50%
  in the large build, because every read of a sector goes to one bank and
  one near port (`perf_bandwidth`).
- Timing is not measured for the whole block, because `make synth` has
  not completed. The slave port's `load_valid` and `load_part` outputs
  reach the tracker from the partition arbiter without a register,
  because the tracker spends its token in the same cycle, and `load_part`
  meets its output delay by 53.9 ps at the unit level. The tag bank with
  the victim lock and the drop announcements has not been synthesized,
  and the capacity grant now starts at the tag bank's T6 row register
  through the T5 announcement, which is timed in neither unit alone.
- Area is over the architecture's budgets: slave port 121,247 cells
  against 60,000, NT buffer 78,217 against 60,000, tag bank 97,413
  against 60,000 (49,410 against 40,000 in the small build at 256 sets),
  near scheduler 52,833 against 50,000, tracker 59,614 against 40,000 in
  the small build and 229,454 generic cells against 120,000 in the large
  build (`make area`), registers 33,763 against 30,000 in the small
  build, and capacity, maintenance and response muxes 16,557 together
  against 15,000 in the small build. In the small build the tracker's two
  payload RAMs are flops (10,454 cells each for 32 words of 57 bits),
  because they are below the size at which the wrapper uses a macro.
- `make pnr` fails on two of its seven units. The registers' detailed
  routing was stopped by the memory limit (10.6 GB after 49 minutes in
  the first pass) while other jobs ran, and the near scheduler stops at
  clock tree synthesis with hold at -243 ps on the flops loaded straight
  from the near read data inputs (see Layout). The tag bank (49,410 cells
  in the small build at 256 sets), tracker, NT buffer and slave port are
  past 40,000 cells and are not laid out, and the fill engine's cell count
  is not known. These misses stand after the second round of layout
  runs.
- `make synth` of the large build has not completed in two attempts (see
  Synthesis and area), so the whole block has no slack or area figure.
- The near return buffer holds 4 entries per near port in both builds,
  which lowers the large build's all-hit bandwidth with 256-byte reads
  from 98.0% to the figure above.
- A drop announcement leaves out the blocking terms of the visit, so a
  visit that is retried narrows approvals from its partition for two
  cycles, and any pending tag error event, corrected ones included, stops
  takes from other partitions in every bank until the error log has taken
  it. The counts are exact only because a bank never announces a drop and
  asks for approval in the same cycle, which an assertion checks and the
  logic does not enforce. `cap_drop_race` cannot tell at the ports a drop
  in the approval cycle from one a cycle later, so the capacity unit test
  is the check of the D6 fix.
- When both words of a way are uncorrectable, occupancy can be one off,
  and after an uncorrectable state word the valid-subsector count uses the
  damaged valid bits, as the specification states.
- Each tag bank holds one victim lock, so a miss that waits for a busy
  way while another miss of its bank holds the lock has no bound until it
  takes the lock itself, and the holder can still be replayed by a stale
  view, a capacity refusal, missing credits or an NT flush. Back-to-back
  misses to one set still alternate between placing and replaying. In
  `wait_bounds` the longest such wait was 1,541 cycles (large) against
  the test's bound of 12,220.
- The NT buffer cannot see the scope of a maintenance walk, so a visit of
  a dirty entry outside the scope also holds that entry until the walk's
  next visit, up to 32 cycles, and hits to it replay meanwhile. The NT
  buffer knows walk visits by the maintenance engine's two tracker entry
  numbers.
- `nt_clean_hit_race` needs a replay and a visit retry to meet, which
  seed 87 gives in the small build. The NT unit test's `visit_race` case
  is the deterministic check of that fix. `narrow_bursts` does not create
  evictions or quota cuts.
- The hint table is compared with the model's only at the end of
  `worked_sequences`, `l3_nt_displace_write`, `rc2_hint_recover`,
  `nt_lost_hint` and `hint_table`. The other NT tests run concurrent
  traffic, after which the model does not predict hints, and they print a
  `GK_NOTRUN` line. `nt_lost_hint` did not reproduce the lost hint on the
  design before the hint queue; the NT unit test's `hint_burst` case did
  (10 of 24 hints lost).
- The reserved-tracker bound after a commit that raises reserves waits,
  by the specification, for as many releases of entries held above their
  reserves as the raise, and how long those take depends on far memory
  and the holders' regulation. The formal bound is at two ports, two
  partitions and four entries and does not cover the port's weighted
  round robin, and the exclusivity proof holds reserves fixed. The port
  order proof covers the order unit against assumptions taken from the
  read side of the port.
- The gate-level checks are functional only: no delays are annotated and
  the cell models' timing blocks are ignored. The reset check runs 1,200
  cycles with one seed. The slave port, tracker, fill engine and NT
  buffer have no gate-level check, and the tag bank only the reset check.
- Two cover points are not hit by any top-level run; they are
  listed with their reasons in `dv/coverage/unhit.txt`. The unit tests
  are not instrumented for coverage. The covergroups read internal signal
  names in the tag bank, NT buffer and far scheduler.
- CI aims at thirty minutes and took 75 minutes with layouts beside it in the run described
  under Running.
- Files over the 600-line guide: `gk_tracker.v` (about 711 lines of
  logic), and `gk_fill_engine.v` and `gk_slc.v`, which hold port lists and
  instance wiring only.
