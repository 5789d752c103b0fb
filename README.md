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

The test command is `make ci`, and `.ci/run` calls it with `JOBS` set to
the number of cores after installing what is missing (make, a C compiler,
Python, patch, ccache and flock). Verilator, verilator_coverage, slang,
Yosys, SymbiYosys, eqy, Verible and, for `make gates`, Icarus Verilog and
the OpenROAD flow are part of the machine image and are checked, not
installed. Every output line of `.ci/run` starts with the seconds since
the start, so the time of each phase can be read from the log.

`make ci` runs in two steps under one job server of `JOBS` slots each.
The first builds both top-level testbenches, with line, branch and
cover-point counters, and runs the proofs. The second runs the top-level
runs (longest first), the mutants, the unit tests, lint, elab and the
coverage report. The testbenches are shared by the runs, the mutants and
the coverage report, and Verilator's C++ is compiled through ccache, so
the mutant copies reuse the object files of the unchanged modules.

| Target | What it does |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang (warnings as errors) on both builds, with waivers and reasons in `rtl/lint/waivers.vlt`, and a check that every RTL file is in the Verible format (the include files are left out because the formatter drops the aligned columns of their defines) |
| `make test` | Unit tests and the reference model test, and the top-level runs of `dv/tests/list.txt` on both builds, longest runs first |
| `make unit-<unit>` | One unit testbench (`bash dv/unit/run.sh <unit>`), with the lint, builds, tests and seeds listed in `dv/unit/<unit>/list.txt` |
| `make test-long` | The runs of `dv/tests/list_long.txt`, outside CI |
| `make elab` | Yosys (read_slang) on both builds; fails on a latch, logic loop, undriven or multiply driven net |
| `make formal` | Every `formal/*/run.sh`: SymbiYosys proofs of the tracker at four entries and of the slave port's read order at four bursts; an undecided or timed-out proof fails |
| `make mutants` | Applies each row of an enabled unit in `dv/mutants/mutants.tsv` to a copy and runs its test (unit tests without their lint steps); a row whose test ends in `.eqy` is an eqy equivalence proof |
| `make coverage` | Merges the coverage data of every top-level run of both builds and checks RTL lines and branches against 90% and every cover point of `dv/tb/gk_coverage.sv`; exclusions are in `dv/coverage/exclusions.txt` and cover points not yet hit in `dv/coverage/unhit.txt`, each with its reason |
| `make model` | Murphi models of the sector protocol (outside CI, needs the `rumur` package) |
| `make area` | Cells, flop bits and macros per unit from a generic Yosys synthesis of each unit with the hierarchy kept, both builds (`AREA_BUILDS` selects), followed by each unit's child modules two levels deep with their cells per instance and in total (outside CI) |
| `make synth`, `make pnr` | ASAP7 synthesis of the large build, and layout of the small build at 256 sets unit by unit from `syn/pnr_units.txt`, one unit after another, ending with one summary row per unit and failing when any unit did not finish (outside CI); `GK_TOP=<module> bash syn/synth.sh` synthesizes one unit as its own top, and `GK_TOP=<module> bash syn/pnr.sh <stage>` runs one unit of the small build to one stage |
| `make gates` | Synthesizes each unit of `dv/gates/units.txt` in the small build with 256 sets, checks in Icarus that its netlist leaves a one-cycle reset from X with every control output known, and runs `worked_sequences` and `random_traffic` in the small-build testbench with the netlists of the units of `syn/pnr_units.txt` in place of their RTL (outside CI) |

The runs of `dv/tests/list.txt` keep every test in at least one build
and every small-build run. Every run that measures a target of the requirements keeps the build and conditions that
the target states: `perf_share` measures 200,000 cycles in the large build
with far memory at 150 cycles, `perf_bandwidth` uses all four ports and
`perf_isolation` fifteen miss partitions. The corner-case tests, the
large-only tests and `cap_drop_race` seed 88, which hits the bank 3
capacity replay cover point, keep a large-build run. Longer versions,
extra seeds and the other large-build runs are in
`dv/tests/list_long.txt` (`make test-long`).

`.ci/run` was run twice on clean clones of this version, each with an
empty HOME, at the same time on the shared 8-core, 23 GiB machine, while
`make synth` of the large build and a unit layout also ran (load average
6 to 14): once held to two cores (`taskset -c 0,1`, so `JOBS` was 2) and
once on all eight cores, which shared cores 0 and 1 with the first. Both
passed. The documents changed after those runs, and no RTL or test did.
The table below gives each phase's span in seconds after the start of
`make ci`, read from the time stamps of the two logs. The phases share
the job slots, so they overlap.

| Phase | Two cores | Eight cores |
|-------|-----------|-------------|
| Proofs and both testbench builds | 0 to 659 | 0 to 207 |
| Top-level runs, 98 | 659 to 3,241 | 207 to 1,371 |
| Mutants, 35 rows | 659 to 2,693 | 207 to 1,312 |
| Unit tests and reference model test | 2,693 to 3,324 | 207 to 731 |
| Lint | 3,324 to 3,354 | 731 to 850 |
| Elab | 3,354 to 3,393 | 850 to 931 |
| Coverage report | 3,378 | 1,373 |
| Whole `make ci` | 3,393 (56.6 min) | 1,373 (22.9 min) |
| Whole `.ci/run` | 56.6 min | 22.9 min |

In both runs 94 top-level runs passed and 4 failed as listed known
issues, 32 mutant rows were killed, 2 proved equivalent and 1 waived,
and coverage reached 99.6% of lines and 99.4% of branches with all 114
cover points hit. `dv/tests/durations.txt` holds each run's processor
seconds from an earlier two-core run, so the longest runs start first.
A third `.ci/run` on a clean clone of this version, alone on the idle
machine, passed on eight cores in 12.0 minutes (`make ci` 720 s) with
the same results.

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
  applied. The tracker is built from link search, wakeup, lookup, pool
  and entry-group modules. After a commit that raises reserves beyond the
  free entries, the pool gives no shared token until the free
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
each row) in the eight-core clean-clone run described under Running. A
large-build figure that comes from `make test-long` says so, and
`make test-long` was not run on this version.

| Figure | Target | Large build | Small build | Measured by |
|--------|--------|-------------|-------------|-------------|
| Read-hit latency, AR handshake to near AR handshake | 8 cycles or fewer | 8 | 8 | `perf_latency` |
| All-hit read bandwidth, 64-byte reads over random sets | 90% or more | 96.5% | 100.0% | `perf_bandwidth` |
| All-hit read bandwidth, 256-byte reads over random sets | 90% or more | 94.1% | 99.8% | `perf_bandwidth` |
| All ports reading one sector, 64-byte reads | reported beside the above | 50.0% | 99.8% | `perf_bandwidth` |
| Isolation, partition 0 alone on port 0: hit-rate loss | 2 points or fewer | 0.00 | 0.00 | `perf_isolation` |
| Isolation, partition 0 alone on port 0: p99 latency ratio | 1.3 or less | 1.04 | 1.03 | `perf_isolation` |
| Isolation, every port shared, 4 miss reads per partition and port: hit-rate loss | 2 points or fewer | 0.00 | 0.00 | `perf_isolation` |
| Isolation, every port shared, 4 miss reads per partition and port: p99 latency ratio | 1.3 or less | 2.08 | 1.05 | `perf_isolation` |
| Isolation, every port shared within the upstream limit (2 miss reads): p99 latency ratio | 1.3 or less | 1.05 | not run (the row above is within the limit) | `perf_isolation` |
| Solo p99 read latency of partition 0 | reported | 78 cycles | 78 cycles | `perf_isolation` |
| Far bytes per partition against its share, worst partition | within 3% | 0.01% | 0.12% | `perf_share` |
| Far port utilization, every partition busy | 90% or more | 94.1% | 94.1% | `perf_share` |
| Far port utilization, two partitions idle | 90% or more | 94.1% | 94.1% | `perf_share` |
| Bytes to the share-0 partition while others have tokens | 0% | 0.00% | 0.00% | `perf_share` |
| Misses of (ab)^n and (a^n b)^n in one way | 3 and 4 | 3 and 4 | 3 and 4 | `worked_sequences` |
| Initialization walk | 2056 and 1032 cycles or fewer | 2049 | 1026 | `init_walk` |
| Reserved entry after a commit that raises a reserve, beyond the stated bound | 0 cycles or fewer | -4 | -4 | `reserve_commit` |
| NT fills, displacements and dirty write-backs per run | more than 0 each | in `make test-long` only | 860, 641, 135 | `nt_traffic` |
| Longest wait of a miss for busy victim ways in one set | within the test's bound (6,016 cycles, small) | in `make test-long` only | 1,273 and 1,486 | `wait_bounds` |
| Longest wait of a miss for the victim lock, several misses of one bank waiting | within the specification's wait bound | 7,002 (bound 414,188) | 3,605 and 2,792 (bounds 113,040 and 79,920) | `wait_bounds` |
| Clean of a dirty NT entry under back-to-back read hits | within the test's bound (10,176 cycles, small) | in `make test-long` only | 5,688 and 5,691 | `wait_bounds` |
| RTL lines covered, both builds merged | 90% or more | 99.6% (3,866 of 3,880) | merged | `make coverage` |
| RTL branches covered, both builds merged | 90% or more | 99.4% (1,690 of 1,700) | merged | `make coverage` |
| Cover points hit | every one | 114 of 114 | merged | `make coverage` |

`perf_share` measures 200,000 cycles in the large build and 40,000 in the
small build, after warm-up. `nt_traffic` makes hundreds of NT fills,
displacements of clean and dirty entries and pins per run under
maintenance and resets, and fails when any of its counts is zero. The
boundary registers add one cycle to read return, which shows in the solo
p99 latency (77 cycles before them), and `perf_latency` does not change,
because it ends at the near AR handshake.

Verilator's line coverage counts procedural statements only, so the line
figure leaves out continuous assignments, and the branch figure counts the
arms of every if, else, case item and conditional operator. The unit tests
are not instrumented, so the figures come from the top-level runs alone.

`make formal` proves, by k-induction with SymbiYosys: tracker exclusivity
and that no entry is lost or duplicated in a sector chain (depth 4, 29 s
in the eight-core CI run), the reserved-tracker bound with reserves that
change in any cycle (depth 7, 39 s), both at two ports, two partitions
and four entries, and the slave port's per-ID send and return order at
four bursts (depth 6). Each property is also a concurrent assertion in the
bound checkers (`gk_tracker_chk`, `gk_port_rd_order_chk`) that runs in
every top-level test.

The mutant table `dv/mutants/mutants.tsv` has 35 live rows over ten units,
19 of them in control logic. M32 to M35 left it because their lines are
gone from the restructured NT tags, and M40 to M43 were drawn for the NT
buffer in their place. In the eight-core clean-clone run 32 were killed,
M21 and M29 were proved equivalent by eqy and M17 is waived with its
reason. No row was drawn for the lines added in this version (victim lock
hand-off, capacity refusal, register slices, write-back record links).

## Synthesis and area

`make synth` synthesizes the large build whole through the OpenROAD flow
(Yosys with read_slang, ABC with the area script, every module's
hierarchy kept) and times it at the WC corner with the top's SDC, before
and after `repair_design` (driver sizing without placement). `rst_n` is
timed apart, because its buffer tree is built only at placement. It ran
to the end twice on this machine, the first time on the previous version
and the second on this version's RTL, each with CI runs and layouts on
the machine beside it. No module held ABC for long in either run.

| Figure | Previous version | This version |
|--------|------------------|--------------|
| Yosys synthesis, wall time | 34.7 min, 3.8 GB | 55.9 min, 3.9 GB |
| Whole `make synth`, wall time | 56 min | 72 min |
| Standard cells | 1,716,897 | 1,764,848 |
| RAM macros | 442 | 442 |
| Area, standard cells and macros (um^2) | 213,281 and 509,392 | 220,336 and 509,392 |
| Worst setup slack, WC (ps) | -2,116.0 | -2,067.6 |
| Total negative slack, WC (ps) | -108,676 | -13,857 |
| Input to register (ps) | -120.8 | +61.1 |
| Register to register (ps) | -2,116.0 | -2,067.6 |
| Register to output (ps) | -389.8 | +1,547.6 |
| Input to output (ps) | +350.9 | +1,034.7 |
| Worst setup slack after `repair_design` (ps) | -2,116.0 | -2,067.6 |

On the previous version 443 endpoints failed besides `rst_n`. The worst
was inside the fill engine. The others ran from the near return buffers'
release choice through the fill store and the fill engine's forwarding,
into the far read byte counters (-679.3 ps, 421 endpoints), the far R
ready output (-389.8 ps) and the slave ports' write data buffers
(-321.5 ps), and from `s_wvalid` into the W skid (-120.8 ps). This
version registers the far R and B and slave W inputs in register slices
with a registered ready, counts far read bytes at the R handshake, and
registers near read-out beats between the near return buffers and the
fill store, and all of those paths now pass.

The one failing path group left is inside the fill engine: from a
write-back record bit of the buffer table through the pop unit's pending
choice and the far regulator's grant into the issue unit's write queue
count (`fq_wr_waiting`), 5,047.6 ps against 2,979.9 ps, on seven
endpoints. It is listed among the known issues.

The cells of each unit in the second run are given below, counted by
instance path in the synthesized database, against the architecture's
budget per instance (Section 9.1 Area of the plan). Macros are not
counted in the cells.

| Unit | Instances | Cells per instance | Macros per instance | Budget |
|------|-----------|--------------------|---------------------|--------|
| Slave port | 4 | 122,481 | 18 | 60,000 |
| Tracker | 1 | 259,887 | 4 | 120,000 |
| Tag bank | 4 | 99,799 | 77 | 60,000 |
| NT buffer and NT route | 1 | 77,591 | 16 | 60,000 |
| Fill and eviction engine | 1 | 326,887 | 38 | 120,000 |
| Near scheduler | 1 | 62,811 | 4 | 50,000 |
| Far scheduler and regulator | 1 | 31,947 | 0 | 30,000 |
| Registers and counters | 1 | 68,599 | 0 | 50,000 |
| Capacity, maintenance and response muxes | 1, 1 and 4 | 33,147 together | 0 | 20,000 |
| Top module logic (near read-out slices) | 1 | 14,855 | 0 | none |
| Whole block | 1 | 1,764,848 | 442 | 1,000,000 |

`make area` gives generic Yosys cells per unit and per child module, both
builds. It was not run on the integrated version. Generic small-build
figures measured on each unit's own change, before integration: tracker
57,817 flat (63,275 by the same method before the split and the narrowed
entries), fill engine 188,681 with the hierarchy kept (203,744 before),
tag bank 53,331 with the lock's waiting bits (52,746 before). The near
scheduler with its register slices is 34,992 ASAP7 cells in the small
build at 256 sets (`syn/pnr.sh synth`, 28,705 before).

## Layout and gate-level checks

`make pnr` lays out the small build at 256 sets unit by unit, because the
whole does not fit this machine's layout memory, from the one
`syn/config.mk` and `syn/constraints.sdc`: a 3,000 ps clock, 900 ps
maximum and 40 ps minimum input delays, and 900 ps maximum and -20 ps
minimum output delays on every data port. The port delays are taken from
the clock arrival at one of the unit's own register clock pins rather
than the ideal edge, because the registers on the other side of every
port sit on the same balanced clock tree. Taken from the ideal edge, the
40 ps input hold fell about 300 ps inside the unit's clock insertion
delay, and the near scheduler's layout stopped at clock tree synthesis
with 3,070 hold endpoints even with its R and B register slices. The SDC
states the assumption, and top-level timing must confirm it. There is no
other timing exception. The units, their parameters and any lowered core
utilization are listed in `syn/pnr_units.txt`, and `syn/pnr_summary.py`
ends the run with the table below and fails on a missing report or an
unparsed line. Units past 40,000 cells are not laid out.

The rows below were printed by `syn/pnr_summary.py` after each unit was
run by `syn/pnr.sh`. The near scheduler and the maintenance engine were
run on this version with the referenced port delays. The other rows are
from the previous version's RTL with port delays from the ideal edge, and
were not rerun. Slack is in ps, and total negative slack is 0 in every
row.

| Unit | RTL and delays | Stage | Cells | Utilization | WC setup | WC hold | BC setup | BC hold | Nets | Unrouted | DRC | Result |
|------|----------------|-------|-------|-------------|----------|---------|----------|---------|------|----------|-----|--------|
| `gk_near_sched` | this version | finish | 36,026 | 31.4% | +385.7 | +32.5 | +850.0 | +26.0 | 37,018 | 0 | 0 | pass |
| `gk_maint` | this version | finish | 3,524 | 31.3% | +1,514.9 | +76.3 | +1,842.7 | +43.2 | 3,649 | 0 | 0 | pass |
| `gk_far_sched` | previous | finish | 18,291 | 30.7% | +442.1 | +32.5 | +799.3 | +21.7 | 19,501 | 0 | 0 | pass |
| `gk_capacity` | previous | finish | 8,571 | 31.5% | +306.7 | +12.8 | +789.2 | +13.8 | 8,865 | 0 | 0 | pass |
| `gk_rsp_mux` | previous | finish | 4,354 | 13.9% | +530.1 | +27.4 | +861.3 | +30.6 | 5,931 | 0 | 0 | pass |
| `gk_nt_route` | previous | finish | 2,813 | 2.2% | +573.7 | +32.5 | +870.3 | +26.0 | 4,521 | 0 | 0 | pass |
| `gk_regs` | previous | clock tree | 36,636 | 32.4% | +456.5 | +71.2 | +972.7 | +0.1 | - | - | - | fail, detailed routing not finished |

The near scheduler's clock tree and global-route repairs found no hold
violation and inserted no hold buffer, and its detailed routing reached
no violation after 7 iterations in 36 minutes, at 13.4 GB. The far
scheduler, capacity unit, response mux, NT route unit and registers have
not been laid out with the referenced delays. Their input-to-register
setup margins shrink by about the insertion delay, so the capacity unit
(+306.7 ps) is the likeliest to change. The registers' detailed routing
was stopped by the memory limit (10.6 GB after 49 minutes) while other
jobs shared the machine, and has not been repeated.

`make gates` synthesizes each unit of `dv/gates/units.txt` in the small
build at 256 sets and checks in Icarus with the ASAP7 cell models that
its netlist leaves a one-cycle reset from X with every control output
known for 1,200 cycles (inputs held at 0 and driven randomly). Fields
that travel with a valid are checked only while their valid is set. It
then builds the small-build testbench once with the netlists of the units
of `syn/pnr_units.txt` in place of their RTL, and runs `worked_sequences`
(seed 62) and `random_traffic` (seed 13) against the reference model.
`make gates` was not run on this version. On the previous version it
passed for the seven units of `syn/pnr_units.txt`, and the four tag bank
netlists passed the reset check. The slave port, tracker, fill engine and
NT buffer have no gate-level check.

## Release status

Release 1.0 is not made. The requirements make a release pass `make pnr`,
with `make synth` run to the end. `make synth` now runs to the end, and
`make pnr` does not yet pass. Every feature listed above is built and runs at the top level, and
no data corruption or hang is known within the conditions that the
specification states. A release still needs the following.

- `make pnr` passing on every unit of the small build at 256 sets, each
  unit laid out whole or by its child modules: the far scheduler,
  capacity unit, response mux and NT route again with the referenced
  port delays, the registers' detailed routing, and the tag bank,
  tracker, NT buffer, slave port and fill engine, which are not laid out
  at all.
- Setup slack of zero or more at 3,000 ps in `make synth` of the large
  build, which now runs to the end (see Synthesis and area).
- The units inside their cell budgets, which the layout of the large
  units depends on.
- `make gates` over every unit, with the slave port, tracker, fill engine,
  NT buffer and tag bank netlists in the top-level testbench.
- `make model` and the runs of `dv/tests/list_long.txt` on the release
  version, with their results given here. Neither was run on this
  version.

## Known issues

The failing top-level tests are listed with their reasons in
`dv/tests/known_issues.txt`. They run in CI and are reported without
failing it.

- With every port shared between partition 0 and fifteen miss partitions
  that keep 4 reads each in flight per port, partition 0's p99 read
  latency is 2.08 times solo in the large build (`perf_isolation`). That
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
- Setup timing of the large build is not met at 3,000 ps (`make synth`,
  see Synthesis and area). One path group inside the fill engine fails,
  at -2,067.6 ps on seven endpoints: a write-back record bit of the
  buffer table, through the pop unit's pending choice and the far
  regulator's grant, into the issue unit's write queue count. The paths
  between units that failed on the previous version pass. The timing of
  the referenced port delays of the layout SDC (see Layout) has not been
  checked at the top level.
- Area is over the architecture's budgets in the flow's own synthesis of
  the large build (`make synth`, table under Synthesis and area): slave
  port, tracker, tag bank, NT buffer, fill engine, registers, near
  scheduler, and capacity with maintenance and response muxes, and the
  whole block. The restructuring of this version (tracker split into
  kept modules and narrowed entries, write-back records ordered by links
  with their payload in a RAM) saved about 8,000 and 15,000 generic cells
  in the small tracker and fill engine (`make area`), far short of the
  budgets. The buffer table, pending table and data store of the fill
  engine, the slave port's piece table, the tag bank and the NT tags
  were not restructured. The boundary register slices added about 6,300
  cells to the small near scheduler (34,994 against 30,000 at 256 sets).
  In the small build the tracker's two payload RAMs are flops, because
  they are below the size at which the wrapper uses a macro.
- `make pnr` fails. The near scheduler and the maintenance engine pass
  with the referenced port delays (see Layout), and the far scheduler,
  capacity unit, response mux and NT route passed only on the previous
  version with delays from the ideal edge. The registers' last run was
  stopped in detailed routing by the memory limit and was not repeated
  on a quiet machine. The tag bank, tracker, NT buffer, slave port and
  fill engine are past 40,000 cells, no layout of them or of their child
  modules was run, and `syn/pnr_units.txt` does not yet list child
  modules for them. The whole `make pnr` was not run on this version.
- `make gates` was not run on this version. It checks the slave port,
  tracker, fill engine and NT buffer at gate level not at all, and the tag
  bank only from X.
- The near return buffer holds 4 entries per near port in both builds,
  which lowers the large build's all-hit bandwidth with 256-byte reads
  from 98.0% to the figure above.
- A drop announcement leaves out the blocking terms of the visit, so a
  visit that is retried narrows approvals from its partition for two
  cycles. A tag error repair that drops a counted sector (an
  uncorrectable identity word) stops takes from every partition in every
  bank from its decision until the error log has taken that drop,
  because the hold carries no partition. When a newer forwarded row
  replaces a lookup's row at T5, the error drain still sees the old error
  bits and can hold takes one cycle longer. The capacity unit's refusal
  of a bank that announces a drop and asks for approval in one cycle is
  reached only in the capacity unit test, because maintenance visits
  never ask for approval. `cap_drop_race` cannot tell at the ports a drop
  in the approval cycle from one a cycle later, so the capacity unit test
  is the check of the D6 fix.
- When both words of a way are uncorrectable, occupancy can be one off,
  and after an uncorrectable state word the valid-subsector count uses the
  damaged valid bits, as the specification states.
- The victim lock passes in rotating order of tracker entry, not in age
  order as the architecture plan describes, because an age queue of entry
  numbers would cost about 900 flops per large-build bank against the 128
  waiting bits. The wait bound of the specification holds only with no
  maintenance, no tag ECC or far-read error, no refused capacity
  approval, no buffered subsector of the holder's sector and no dispatch
  held back by the fill engine, and its constant term (64 + 8N cycles per
  turn) was worked out from the tracker's logic, not measured at its
  worst. The bound counts every miss of the bank that waits during a
  miss's wait, so it is loose: in `wait_bounds` (`+GK_PARTS=c`) one read
  was passed by 65 younger reads of its set on the design before the
  hand-off and still met it, so the run cannot tell the two designs
  apart and reports the figures instead. A waiter without the lock can
  still lose its way to a newer miss of its set. A handed-on lock names
  the previous holder's way until the new holder's next pass, so hits to
  that way replay briefly. The checker reads the busy time from
  `+GK_WAIT_BUSY` (65,536 cycles by default) and counts every tracker
  entry as outstanding. The longest miss wait in `wait_bounds` in the
  large build rose from 1,460 to 2,626 cycles with the hand-off (run on
  the tag bank's own branch, bound 12,220).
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
  round robin, and the exclusivity proof holds reserves fixed. The
  tracker's sector search answer is not covered by the proofs, because
  the harness issues no search. The port order proof covers the order
  unit against assumptions taken from the read side of the port.
- The fill engine relies on every write-back record having a non-empty
  mask and on every waiting fill or write-around lying in a set of its
  own bank. Both are checker assertions, not handled cases. The fill unit
  test covers NT clean write-backs but not NT fills or hits.
- Some inputs still load more than one flop: the AR and AW ready inputs
  of the near and far ports (up to 134 flops for `m_far_arready`), the
  tag bank inputs of the near scheduler, and `s_bready`. `m_far_rvalid`
  and `m_far_rid` reach the far read byte counters through logic at the
  top, because those bytes are counted at the R handshake itself.
- `ce_approval` compares two runs and assumes that a corrected error in
  bank 0 changes no other timing in bank 1. `commit_over_max` needs the
  commit walk to reach the top sets late, an order that the
  specification leaves free, and fails with "case not reached" if the
  walk order changes.
- The bank 3 capacity replay cover point is hit once, by one large-build
  seed of `cap_drop_race`.
- CI keeps every test in at least one build, and 30 tests now run only in
  the small build. Their large-build runs are in `dv/tests/list_long.txt`,
  which was not run on this version.
- The gate-level checks are functional only: no delays are annotated and
  the cell models' timing blocks are ignored. The reset check runs 1,200
  cycles with one seed.
- The unit tests are not instrumented for coverage. The covergroups read
  internal signal names in the tag bank, NT buffer and far scheduler.
- Files over the 600-line guide: `gk_fill_engine.v` and `gk_slc.v`, which
  hold port lists and instance wiring only.
