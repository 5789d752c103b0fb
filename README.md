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
| `make gates` | Synthesizes each unit of `dv/gates/units.txt` in the small build with 256 sets, checks in Icarus that its netlist leaves a one-cycle reset from X with every control output known, and runs `worked_sequences` and `random_traffic` in the small-build testbench with every unit's netlist, flattened onto the liberty cell functions, in place of its RTL (outside CI) |

The runs of `dv/tests/list.txt` keep every test in at least one build
and every small-build run. Every run that measures a target of the requirements keeps the build and conditions that
the target states: `perf_share` measures 200,000 cycles with far memory at
150 cycles in both builds (in the small build once the cache is full),
`perf_bandwidth` uses all four ports and
`perf_isolation` fifteen miss partitions. `perf_isolation` measures the
two arrangements that keep to the specification's upstream limit in one
run and the arrangement above it in a run of its own. The corner-case
tests, the large-only tests and `cap_drop_race` seed 88, which hits the
bank 3 capacity replay cover point, keep a large-build run. Longer
versions, extra seeds and the other large-build runs are in
`dv/tests/list_long.txt` (`make test-long`).

`.ci/run` was run on a clean clone of this version's code with an empty
HOME, pinned to two of the eight cores of the shared 23 GiB machine
(`taskset`, so that it ran with two jobs), and passed in 5,304 s (88.4
min), 1.6 minutes inside the 90 allowed on two cores. Beside it, on the
other cores, ran the top-level suite on the same code and unit layouts.
126 top-level runs passed and 5 failed as listed known issues, lint,
elab, the unit tests, the proofs and coverage passed (99.7% of lines,
4,010 of 4,023, 99.5% of branches, 1,753 of 1,762, and all 114 cover
points), and of the 66 mutant rows 58 were killed, 5 were proved
equivalent by eqy and 3 survived as waived. Only the README, the
specification's text and the review findings changed after the run. An
earlier two-core run of this code, before the fill unit's builds took
turns, reported M17 as not built, because two fill unit builds of over 10
GiB each ran at once beside a layout and one was stopped by the kernel's
out-of-memory killer.

| Phase | Two cores, seconds after the start of `.ci/run` |
|-------|-------------------------------------------------|
| Proofs (all passed by) | 372 |
| First mutant verdict, after both testbench builds | 447 |
| Top-level runs, 131, summary | 3,945 |
| Last mutant verdict | 5,054 |
| Coverage report, end of `make ci` | 5,304 |

`make test-long` was run in part, on the RTL before the port read half
and NT tags were split, with two jobs on the shared machine, and stopped
after 128 minutes. The 82 runs that had ended all passed, which is every
large-build run of `dv/tests/list_long.txt` but 14 short ones. The 45
small-build runs and those 14 did not start. `perf_share` (large, seed
63) gave 94.1% far utilization and at most 0.03% share error,
`wait_bounds` (large) a longest same-set miss wait of 2,694 cycles
against its bound of 12,220, and `nt_traffic` (large, seeds 81 and 82)
2,232 and 2,113 NT fills with 538 and 499 dirty write-backs.
`dv/tests/durations.txt` holds each run's processor
seconds from an earlier two-core run, so the longest runs start first.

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
  masks with one shift by AxSIZE. The piece tables keep their state and
  links in flops. The fields written at the split sit in one register-file
  RAM per reader (the next queue head's address and blocks, and the
  sequencer's offset, beats, size and partition), the sequencer's reorder
  slots in a RAM written when a piece is applied, and the write pieces'
  request fields in a RAM read for the next queue head. A piece that meets
  an empty queue is still offered from the split registers, so no read
  hit waits for a RAM.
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
  applied. The tag bank's T3 sector search also finds the chain's tail,
  which is carried beside the bank's T4 to T6 registers and corrected by
  every decision in between, so each entry compares its sector once a
  cycle and the T6 decision searches no entries. The tracker is built from link search, wakeup, lookup, pool
  and entry-group modules. After a commit that raises reserves beyond the
  free entries, the pool gives no shared token until the free
  entries cover every partition's unmet reserve, so the reserved-tracker
  bound holds counted from the commit (the specification's Reserve changes
  section). A main-array read fill gives its entry back when its fill
  buffer is placed, because the buffer guards the way and the data returns
  by port tag.
- A partition with a piece at the head of one of its queues at a port
  gets one of its reserved tracker entries within
  T_p = 2 x (G_p + 2) x (3 x SLAVE_PORTS + 1) + 2 cycles, where G_p is the
  sum of the other partitions' PART_WEIGHT. At the reset weights T_p is
  444 cycles in the large build and 128 in the small build. The
  specification's Reserved-tracker bound section gives the assumptions,
  and the bound as seen at the ports, T_p + 24 cycles from the AR
  handshake of a read hit to its near AR. A read piece's eligibility does
  not depend on the port's stage of free reorder slots. While an eligible
  piece waits for staged slots, the port loads no other read piece, so
  single-block reads of other partitions cannot keep a larger piece
  waiting (`reserved_wide_read`, 13 cycles from AR handshake to near AR in
  the large build against 468 allowed).
- Four six-stage tag banks with whole-row tag RAM, SECDED on both tag
  codewords, tree pseudo-LRU in a two-port array, same-set forwarding of
  rows, pseudo-LRU accesses and capacity requests into victim choice, and
  the victim classes of the specification. A way whose main-array fill has
  not yet been issued to far memory is no victim candidate, so no miss
  waits for a fill that waits for tokens. A miss whose chosen way is
  otherwise busy waits for that way, so placement does not depend on when
  issued fills end. A waiting miss takes its bank's victim lock or sets a
  waiting bit for its tracker entry, and the holder's last decision hands
  the lock to the next waiting entry in rotating entry order, so every
  waiting miss has the bound that the specification states (Busy victim
  ways). No other
  request streams from, writes, fills or places into a locked way until
  the holder is placed (design review D10). The
  tag and pseudo-LRU RAMs are read from the T2 register, so their outputs
  serve as T3. A lookup pushes its new row into the row-write queue (a
  two-port RAM on register-file macros) at the end of T5, and T6 keeps
  only a one-way patch that the T3 to T5 copies of the set apply, so no
  whole row is carried past T5. In the large build the tag RAM is one row
  of full-depth macros, with no read multiplexer between tiles.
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
  for the four banks, chosen from registered state. The entries keep
  their state, pins, rank and compare address in flops. The victim's
  address and partition come from a register-file RAM read a cycle ahead
  at the oldest entry, and each bank's sector view from a copy of its
  own. A displaced dirty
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
  against every live record, with their payload in a two-port RAM. The
  pending-fill and record fields sit on register-file macros, the
  buffers' pick fields in one small RAM per reader written at allocation,
  each row is compared only with its own bank's search, and the buffer
  and write counts are taken by adder trees off the far grant path.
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
each row) in the previous version's eight-core clean-clone run. The
`perf_latency`, `perf_bandwidth`, `perf_isolation`, `perf_share`,
`reserved_write_hit`, `reserve_shared_one` and `apb_reset` rows and the
coverage rows come from this version's two-core clean-clone run (see
Running). The other rows were not compared again. A large-build figure that comes
from `make test-long` says so.

| Figure | Target | Large build | Small build | Measured by |
|--------|--------|-------------|-------------|-------------|
| Read-hit latency, AR handshake to near AR handshake | 8 cycles or fewer | 8 | 8 | `perf_latency` |
| All-hit read bandwidth, 64-byte reads over random sets | 90% or more | 96.9% | 100.0% | `perf_bandwidth` |
| All-hit read bandwidth, 256-byte reads over random sets | 90% or more | 93.0% | 99.8% | `perf_bandwidth` |
| All ports reading one sector, 256-byte reads | reported, no target | 50.0% | 99.8% | `perf_bandwidth` |
| Isolation, partition 0 alone on port 0: hit-rate loss | 2 points or fewer | 0.00 | 0.00 | `perf_isolation` |
| Isolation, partition 0 alone on port 0: p99 latency ratio | 1.3 or less | 1.04 | 1.03 | `perf_isolation` |
| Isolation, every port shared within the upstream limit (2 miss reads per partition and port, 4 in the small build): hit-rate loss | 2 points or fewer | 0.00 | 0.00 | `perf_isolation` |
| Isolation, every port shared within the upstream limit: p99 latency ratio | 1.3 or less | 1.03 | 1.05 | `perf_isolation` |
| Isolation, every port shared above the upstream limit (4 miss reads per partition and port): hit-rate loss | 2 points or fewer | 0.00 | no such arrangement | `perf_isolation` |
| Isolation, every port shared above the upstream limit: p99 latency ratio | 1.3 or less | 2.33, missed (Known issues) | no such arrangement | `perf_isolation` |
| Solo p99 read latency of partition 0 | reported | 78 cycles | 78 cycles | `perf_isolation` |
| Far bytes per partition against its share, worst partition | within 3% | 0.01% | 0.05% | `perf_share` |
| The same in the small build on a full cache, every partition busy | within 3% | in `make test-long` only | 0.01% | `perf_share` |
| The same on a full cache, two partitions idle | within 3% | in `make test-long` only | 0.01% | `perf_share` |
| Bytes to the share-0 partition on a full cache | 0% | in `make test-long` only | 0.00% (see Known issues) | `perf_share` |
| Far bytes against share, eight partitions with a reserve of 3 each, worst partition | within 3% | no such arrangement | 0.05% | `perf_share` |
| Far port utilization, every partition busy | 90% or more | 94.1% | 94.1%, 91.0% on a full cache | `perf_share` |
| Far port utilization, two partitions idle | 90% or more | 94.1% | 94.1%, 90.5% on a full cache | `perf_share` |
| Bytes to the share-0 partition while others have tokens | 0% | 0.00% | 0.00% | `perf_share` |
| Write hit of a reserved partition while 40 misses of another wait at every port, far ARREADY held 5,000 cycles: latency, solo in brackets | within the test's bound (94 and 70 cycles) | 32 (32) | 32 (32) | `reserved_write_hit` |
| The same with far memory at 150 cycles | within the test's bound (94 and 70 cycles) | 44 (32) | 44 (32) | `reserved_write_hit` |
| Read of a reserve-free partition with one shared tracker entry, worst answer | within the test's bound (676 and 360 cycles) | 126 | 126 | `reserve_shared_one` |
| APB transfers completed inside reset, 12 resets under traffic | 0 | 0 | 0 | `apb_reset` |
| Misses of (ab)^n and (a^n b)^n in one way | 3 and 4 | 3 and 4 | 3 and 4 | `worked_sequences` |
| Initialization walk | 2056 and 1032 cycles or fewer | 2049 | 1026 | `init_walk` |
| Reserved entry after a commit that raises a reserve, beyond the stated bound | 0 cycles or fewer | -4 | -4 | `reserve_commit` |
| NT fills, displacements and dirty write-backs per run | more than 0 each | in `make test-long` only | 884, 670, 130 | `nt_traffic` |
| Longest wait of a miss for busy victim ways in one set | within the test's bound (6,016 cycles, small) | in `make test-long` only | 1,273 and 1,486 | `wait_bounds` |
| Longest wait of a miss for the victim lock, several misses of one bank waiting | within the specification's wait bound | 6,637 (bound 423,020) | 3,807 and 2,792 (bounds 84,240 and 79,920) | `wait_bounds` |
| Clean of a dirty NT entry under back-to-back read hits | within the test's bound (10,176 cycles, small) | in `make test-long` only | 5,688 and 5,691 | `wait_bounds` |
| RTL lines covered, both builds merged | 90% or more | 99.7% (4,010 of 4,023) | merged | `make coverage` |
| RTL branches covered, both builds merged | 90% or more | 99.5% (1,753 of 1,762) | merged | `make coverage` |
| Cover points hit | every one | 114 of 114 | merged | `make coverage` |


`perf_share` measures 200,000 cycles in the large build after a warm-up of
5,000 cycles. The small build measures 200,000 cycles once every way of the
cache holds a sector, and 40,000 cycles after the same warm-up as the large
build. One sector read by all four ports is bounded
at 50% in the large build, because every read of a sector goes to one
bank and one near port, which carries half of the upstream bandwidth.
`nt_traffic` makes hundreds of NT fills, displacements of clean and dirty
entries and pins per run under maintenance and resets, and fails when
any of its counts is zero. The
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

The mutant table `dv/mutants/mutants.tsv` has 66 live rows over ten units,
34 of them in control logic, and says that they are deliberate test bugs.
M44 was written by hand, not drawn. It restores the victim lock rule that
the hand-off replaced, and `wait_bounds` fails on it in both builds. M45
to M52 were drawn from the lock's waiting bits, the capacity unit's drop
refusal and announced drops, and the register slice, and M53 to M55
beside M29, M39 and M43, whose loop bounds over fixed arrays change no
decision. M56 to M65 were drawn from the write-back record links and
their payload RAM and from the tracker's link search, wakeup, lookup and
entry modules, and M66 to M76 from the lines that the restructured port,
tag bank and NT tables changed. `draw.sh` draws from given line ranges
and skips loop headers and lines that already have a row. Rows whose
lines moved into new modules point at their new lines.

M21, M29, M53, M65 and M67 are proved equivalent by eqy. M65 and M67 are
proved through a view of their module that forces one reset cycle and
shows a field only while its valid is set, so each proof states the rule
of the module's neighbour that it rests on. M59 is caught by the
tracker unit test's `inflight_release` case, which bounds the retry of a
lookup whose in-flight record is released during its lookup at 16 cycles
(it takes 260 cycles on the mutant), and M72 by the tag unit test's
`idle_row` case. M17, M70 and M75 are waived with their reasons, one past
the two waivers that the mutant rules allow (see Known issues).

## Synthesis and area

`make synth` synthesizes the large build whole through the OpenROAD flow
(Yosys with read_slang, ABC with the area script, every module's
hierarchy kept) and times it at the WC corner with the top's SDC, before
and after `repair_design` (driver sizing without placement). `rst_n` is
timed apart, because its buffer tree is built only at placement. On this
version it ran to the end once, on the RTL after the fill engine's
write-count change (Section 6.3 of the architecture document) and before
the restructured slave port, tag bank, tracker, NT buffer and fill
engine tables were merged. The machine was shared with eight other
builds and a layout throughout (load average 15 to 45), so Yosys used
about half a core on average. The whole block was not synthesized again
after the restructured units were merged, and their own syntheses are
given below.

| Figure | Previous version | This version, before the unit restructuring |
|--------|------------------|---------------------------------------------|
| Yosys synthesis, wall time | 55.9 min, 3.9 GB | 131.7 min (67 min of processor time), 3.8 GB |
| Whole `make synth`, wall time | 72 min | 185 min |
| Standard cells | 1,764,848 | 1,766,279 |
| RAM macros | 442 | 442 |
| Area, standard cells and macros (um^2) | 220,336 and 509,392 | 220,401 and 509,392 |
| Worst setup slack, WC (ps) | -2,067.6 | +61.1 |
| Total negative slack, WC (ps) | -13,857 | 0 |
| Input to register (ps) | +61.1 | +61.1 |
| Register to register (ps) | -2,067.6 | +113.9 |
| Register to output (ps) | +1,547.6 | +1,547.6 |
| Input to output (ps) | +1,034.7 | +1,034.7 |
| Worst setup slack after `repair_design` (ps) | -2,067.6 | +61.1 |

The one failing path group of the previous version ran inside the fill
engine, from a write-back record bit of the buffer table through the pop
unit's pending choice and the far grant into the write queue count. The
count now takes every ready write from an adder tree and subtracts one
for a grant, so the grant no longer passes the write arbiter and a chain
of 64 adders, and the buffer counts behind the read room are adder trees
too. The worst path of the block is now an input, from `s_arvalid` into
a slave port's read queue heads.

Each restructured unit was then synthesized alone on the merged RTL
(`GK_TOP=<unit> bash syn/synth.sh`, with the top's port delays on its
ports), in both builds. The table gives its cells against the
architecture's budget per instance (Section 9.1 Area of the plan) and
its worst setup slack at the slow corner in the large build. The small
tag bank figure is for 256 sets (`GK_TOP=gk_tag_bank bash syn/pnr.sh
synth`). Macros are not counted in the cells.

| Unit | Large cells | Large budget | Small cells | Small budget | Worst setup slack, large |
|------|-------------|--------------|-------------|--------------|--------------------------|
| Slave port, per port | 103,031 (122,481 before) | 60,000 | 92,222 (119,240) | 60,000 | -36.9 ps, `init_busy` input to `load_part` output |
| Tag bank, per bank | 76,712 (99,799) | 60,000 | 46,842 (49,410) | 40,000 | +14.1 ps, +274.7 ps after sizing |
| Tracker | 196,180 (259,887) | 120,000 | 49,169 (59,614) | 40,000 | +172.8 ps |
| NT buffer and NT route | 69,074 (77,591) | 60,000 | 65,480 | 60,000 | +95.3 ps |
| Fill and eviction engine | 332,277 before its table restructuring (326,887) | 120,000 | 213,590 | 100,000 | +350.9 ps, before its table restructuring |

The slave port's failing path runs from one input to one output of the
unit through the read queue's head choice, with the top's 900 ps delays
on both ends. In the block `init_busy` comes from a register and
`load_part` ends at the tracker, and that path has not been timed in
the whole since the port changed.

The cells of every unit in the previous version's whole synthesis are
given below, counted by instance path in the synthesized database,
against the architecture's budget per instance. The units that were not
restructured in this version (near scheduler, far scheduler, registers,
capacity, maintenance and response muxes) keep these figures, except the
far scheduler, whose regulator now keeps quanta for partitions that hold
tracker entries. Synthesized alone in the large build
(`GK_TOP=gk_far_sched bash syn/synth.sh`) it has 32,268 cells against
31,947 before and the budget of 30,000, with +345.3 ps setup slack.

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
builds. It was not run on the integrated version. Generic figures
measured by `bash syn/area.sh <unit>` on each unit's own change, before
integration, large and small: slave port 71,508 and 63,401 (85,292 and
80,586 before), tracker 152,121 and 33,296 before its last change to the
entry picks (180,715 and 50,219 before), NT buffer 68,979 and 68,355
(86,239 before), fill engine 248,945 and 155,786 (280,407 and 186,611
before). The tag bank's generic figures were taken with its hint slice on
macros and do not apply to the merged RTL.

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
states the assumption, and top-level timing must confirm it.

A port bit that meets a register elsewhere in the block with no logic
between takes a 300 ps maximum delay instead, because the other half of
its path is only a clock-to-Q or setup time and a wire. `syn/pnr_check.sh`
finds these bits in the RTL hierarchy (Section 10 of the architecture
document gives the rule), and `syn/pnr.sh` hands each unit's list to the
SDC. With 900 ps on both ends, the tag resolve unit's path from the
compare unit's T5 registers to the row queue's RAM failed by 522 ps at
synthesis and by 745 ps after clock tree repair. Hold is repaired to a
20 ps margin, because detailed routing took up to 4 ps from
input-to-macro hold paths that global routing had left just above zero
(`gk_tracker_wake`, -3.9 ps at BC before the margin). There is no timing
exception. The units, their parameters and any lowered core utilization
are listed in `syn/pnr_units.txt`, and `syn/pnr_summary.py` ends the run
with the table below and fails on a missing report or an unparsed line.

`make pnr` first runs `syn/pnr_check.sh`, which reads the small build at
256 sets with Yosys and fails when a module instance lies in no unit of
the list or its parameters differ from its line. A unit past 40,000
cells is listed by its children, each laid out in its place: the slave
port and its read half, the tracker and its entry groups, the tag bank,
the NT buffer and its tags, and the fill engine and its data path. The
port read half and the NT tags held most of their logic themselves, so
in this version that logic moved into modules of its own (the read
half's piece table and burst table, and the NT tags' entry state, two
compare key halves and visit views). eqy proved each of them equivalent
before against after, flattened with the RAMs as black boxes or flop
models, in the small build and, for the NT tags, the large build too.
The far scheduler, capacity unit, maintenance engine, response mux,
registers, near scheduler, NT route and the near read-out slice are
listed whole. The list gives one run per value of a value list (the four
tag bank numbers and the two NT key halves), 50 runs in all, one after
another (`make pnr PNR_DRY=echo` prints them). Units whose pins would
crowd the die edge at 30% are placed at a lower utilization, so that
the edge holds no more than about 8 pins per micron.

The rows below come from `syn/pnr.sh finish` runs of each unit on this
version, several at a time on the shared 8-core machine beside other
builds, and not from one `make pnr`, which was not run as a whole.
Memory allowed one layout of about 25,000 cells at a time, and three
detailed routings (`gk_tag_front` bank 0, `gk_tag_compare` and
`gk_nt_store`) were stopped by the kernel's out-of-memory killer at 8 to
11 GB in an earlier version. The fill queue (the wait class of
dispatches), fill search (the wait ways of unissued fills), tag resolve
unit (wait credits), tag compare unit (the wait ways and the order behind
waiting dispatches), far scheduler (held partitions keep their quanta)
and tracker pool (the registered `part_held`) were laid out on this
version's RTL after their changes, one or two at a time beside a CI run
and the test suite, as were the NT store and NT entries (the read fill
pin). The fill search, tag compare, NT store and NT entries finished for
the first time, the last three with 4 cores. The fill table (NT read
fills done at far issue) changed after its row was taken, which is
marked earlier RTL, and it was not laid out to the end on this
version. The
six rows of the earlier layout are from an earlier version, on RTL
unchanged since, with 900 ps on every port and no hold margin. The
registered delays only relax setup and the margin only adds hold
buffers, so those passes stand, but they were not rerun. A row that did
not finish gives the last stage reached, and its setup slack at
synthesis is before placement and sizing. Slack is in ps. 35 of the 50
runs pass on this version's RTL.

| Unit | RTL and delays | Stage | Cells | Utilization | WC setup | WC hold | BC setup | BC hold | Nets | Unrouted | DRC | Result |
|------|----------------|-------|-------|-------------|----------|---------|----------|---------|------|----------|-----|--------|
| `gk_far_sched` | this version | finish | 24,089 | 30.8% | +586.0 | +32.5 | +929.0 | +26.0 | 25,247 | 0 | 0 | pass |
| `gk_capacity` | earlier layout, same RTL | finish | 8,016 | 31.6% | +304.4 | +94.7 | +791.8 | +43.6 | 8,311 | 0 | 0 | pass |
| `gk_maint` | earlier layout, same RTL | finish | 3,524 | 31.3% | +1,514.9 | +76.3 | +1,842.7 | +43.2 | 3,649 | 0 | 0 | pass |
| `gk_rsp_mux` | earlier layout, same RTL | finish | 4,354 | 13.9% | +530.1 | +72.8 | +861.3 | +55.6 | 5,931 | 0 | 0 | pass |
| `gk_regs` | this version | finish | 33,296 | 30.7% | +335.9 | +66.1 | +985.2 | +32.5 | 33,406 | 0 | 0 | pass |
| `gk_near_sched` | earlier layout, same RTL | finish | 36,026 | 31.4% | +385.7 | +32.5 | +850.0 | +26.0 | 37,018 | 0 | 0 | pass |
| `gk_nt_route` | earlier layout, same RTL | finish | 2,813 | 2.2% | +573.7 | +32.5 | +870.3 | +26.0 | 4,521 | 0 | 0 | pass |
| `gk_reg_slice` | this version | finish | 6,525 | 34.3% | +1,251.8 | +63.7 | +1,675.6 | +42.6 | 6,996 | 0 | 0 | pass |
| `gk_port_rd_intake` | this version | finish | 1,978 | 33.3% | +371.6 | +65.8 | +829.9 | +45.6 | 2,152 | 0 | 0 | pass |
| `gk_port_rd_queues` | this version | finish | 5,662 | 30.8% | +102.1 | +87.2 | +703.7 | +52.3 | 5,913 | 0 | 0 | pass |
| `gk_port_rd_pieces` | this version | synth | 20,819 | - | +618.5 | - | - | - | - | - | - | not laid out |
| `gk_port_rd_bursts` | this version | synth | 18,374 | - | +799.4 | - | - | - | - | - | - | not laid out |
| `gk_port_rd_order` | this version | synth | 10,320 | - | +833.4 | - | - | - | - | - | - | not laid out |
| `gk_port_rd_slots` | this version | finish | 3,841 | 30.7% | +1,052.9 | +100.8 | +1,491.2 | +45.5 | 3,875 | 0 | 0 | pass |
| `gk_port_rd_out` | this version | finish | 8,121 | 31.1% | +1,374.9 | +58.0 | +1,739.8 | +18.5 | 9,103 | 0 | 0 | pass |
| `gk_port_wr` | this version | synth | 23,563 | - | -464.0 | - | - | - | - | - | - | not laid out |
| `gk_tracker_entry` | this version | finish | 1,290 | 35.4% | +894.8 | +72.9 | +1,059.5 | +45.0 | 1,568 | 0 | 0 | pass |
| `gk_tracker_link` | this version | finish | 6,525 | 16.8% | +834.7 | +19.1 | +1,031.6 | +22.5 | 7,226 | 0 | 0 | pass |
| `gk_tracker_wake` | this version | finish | 6,203 | 32.4% | +452.9 | +26.0 | +870.9 | +6.5 | 6,897 | 0 | 0 | pass |
| `gk_tracker_lookup` | this version | finish | 2,887 | 35.7% | +684.4 | +73.2 | +978.6 | +44.8 | 3,293 | 0 | 0 | pass |
| `gk_tracker_pool` | this version | finish | 4,556 | 31.7% | +874.2 | +95.0 | +1,061.0 | +44.4 | 4,730 | 0 | 0 | pass |
| `gk_tag_front_BANK0` | this version | synth | 26,574 | - | +1,003.0 | - | - | - | - | - | - | not laid out |
| `gk_tag_front_BANK1` | this version | synth | 26,581 | - | +969.4 | - | - | - | - | - | - | not laid out |
| `gk_tag_front_BANK2` | this version | synth | 26,581 | - | +969.4 | - | - | - | - | - | - | not laid out |
| `gk_tag_front_BANK3` | this version | synth | 26,533 | - | +1,009.6 | - | - | - | - | - | - | not laid out |
| `gk_tag_compare` | this version | finish | 10,682 | 9.4% | +181.8 | +19.0 | +1,195.0 | +25.7 | 11,810 | 0 | 0 | pass |
| `gk_tag_resolve` | this version | finish | 11,353 | 30.6% | +39.1 | +34.3 | +669.8 | +31.3 | 12,180 | 0 | 0 | pass |
| `gk_tag_nt_check` | this version | finish | 1,252 | 36.7% | +641.6 | +32.5 | +949.0 | +26.0 | 1,642 | 0 | 0 | pass |
| `gk_tag_err_drain` | this version | finish | 1,018 | 34.3% | +954.7 | +53.1 | +1,088.2 | +44.1 | 1,153 | 0 | 0 | pass |
| `gk_tag_fixup_BANK0` | this version | finish | 319 | 33.6% | +951.7 | +71.5 | +1,084.6 | +45.6 | 366 | 0 | 0 | pass |
| `gk_tag_fixup_BANK1` | this version | finish | 321 | 33.7% | +1,043.3 | +70.6 | +1,127.8 | +45.7 | 368 | 0 | 0 | pass |
| `gk_tag_fixup_BANK2` | this version | finish | 322 | 33.7% | +1,045.7 | +71.6 | +1,128.6 | +46.0 | 368 | 0 | 0 | pass |
| `gk_tag_fixup_BANK3` | this version | finish | 322 | 35.3% | +1,010.7 | +67.4 | +1,113.5 | +46.2 | 369 | 0 | 0 | pass |
| `gk_nt_entries` | this version | finish | 24,383 | 31.0% | +27.3 | +74.8 | +652.1 | +34.9 | 24,812 | 0 | 0 | pass |
| `gk_nt_match_BASE0` | this version | synth | 16,710 | - | +1,336.8 | - | - | - | - | - | - | not laid out |
| `gk_nt_match_BASE32` | this version | synth | 16,711 | - | +1,335.7 | - | - | - | - | - | - | not laid out |
| `gk_nt_visit` | this version | finish | 5,265 | 31.8% | +488.4 | +31.5 | +846.3 | +21.6 | 5,990 | 0 | 0 | pass |
| `gk_nt_store` | this version | finish | 13,996 | 26.3% | +1,299.7 | +61.0 | +1,683.5 | +39.5 | 15,614 | 0 | 0 | pass |
| `gk_fill_table` | earlier RTL | synth | 39,474 | - | +817.4 | - | - | - | - | - | - | not laid out |
| `gk_fill_search` | this version | finish | 19,933 | 15.9% | +874.2 | +104.9 | +1,533.2 | +45.7 | 21,740 | 0 | 0 | pass |
| `gk_fill_issue` | this version | route | 10,638 | - | - | - | - | - | - | - | - | stopped in detailed routing |
| `gk_fill_slots` | this version | synth | 29,733 | - | +444.0 | - | - | - | - | - | - | not laid out |
| `gk_fill_pop` | this version | finish | 14,086 | 31.3% | +134.8 | +59.6 | +787.7 | +15.9 | 14,832 | 0 | 0 | pass |
| `gk_fill_report` | this version | finish | 9,481 | 24.5% | +250.3 | +40.4 | +775.2 | +13.6 | 10,980 | 0 | 0 | pass |
| `gk_fill_forward` | this version | synth | 20,179 | - | +591.2 | - | - | - | - | - | - | not laid out |
| `gk_fill_dslot` | this version | finish | 8,673 | 32.4% | +751.3 | +66.5 | +999.6 | +46.5 | 9,195 | 0 | 0 | pass |
| `gk_fill_reader` | this version | finish | 13,609 | 20.7% | +1,283.4 | +73.5 | +1,702.9 | +41.5 | 15,841 | 0 | 0 | pass |
| `gk_fill_store` | this version | synth | 34,863 | - | +558.8 | - | - | - | - | - | - | not laid out |
| `gk_fill_queue` | this version | finish | 5,928 | 31.9% | +1,251.0 | +57.6 | +1,564.7 | +44.8 | 6,100 | 0 | 0 | pass |
| `gk_fill_fixup` | this version | finish | 671 | 16.1% | +1,100.5 | +29.2 | +1,154.1 | +9.6 | 829 | 0 | 0 | pass |

`gk_port_wr` fails setup at synthesis by 464 ps on its path from
`init_busy` to `cand_full`, an input-to-output path through the unit
(`init_busy` is the OR of the four banks' initialization registers, and
`cand_full` goes through the skid's multiplexer to its register), which
the registered delays do not cover. It was not laid out. The tag fronts
(about 26,500 cells and 37 macros each), the fill table and store
(39,474 and 34,863 cells), the NT entries and key halves, the port
read half's piece table, burst table and order unit, and the fill
search, slots and forward units were not laid out for lack of time and
memory. The fill issue unit was still in detailed routing when the runs
were stopped. The pop unit's count of the buffers under the fill limit
starts at a flag register of the fill table, because with the op decode
in front of it the path from the buffer ops to `alloc_last` failed by
359 ps after placement.

`make gates` synthesizes every module that gk_slc instantiates in the
small build at 256 sets (`dv/gates/units.txt`, which the script checks
against the RTL), two at a time, and checks in Icarus with the ASAP7 cell
models that each netlist leaves a one-cycle reset from X with every
control output known for 1,200 cycles (inputs held at 0, then driven
randomly). Fields that travel with a valid are checked only while their
valid is set, and the answers that name a request by its tag or buffer
(listed with their reasons in `units.txt`) are held at 0 in the random
run too, because a random tag reads a payload that was never written. A
wrapper picks one of the four tag bank netlists by its BANK parameter.
The small-build testbench is then built once with every unit's netlist
in place of its RTL, each flattened by Yosys onto the logic functions of
the ASAP7 liberty cells, because a Verilator build over the ASAP7
Verilog cell models was stopped after 83 minutes. It runs
`worked_sequences` (seed 62) and `random_traffic` (seed 13) against the
reference model. The netlists are synthesized, not laid out, and no
delays are annotated.

`make gates` ran to the end once, on the RTL before the port read half
and the NT tags were split and before the fill forward change below, in
56 minutes on the shared machine (units 1,255 s, flattening 306 s, and
the top-level build 1,817 s at a peak of 8.0 GiB). Both top-level tests
passed with all sixteen netlists (713,743 cells): `worked_sequences`
checked 54 beats and gave its miss counts of 3 and 4 on target, and
`random_traffic` checked 2,308 beats and a final image of 992 beats.
Every netlist passed the reset check with inputs at 0 and at random,
except the fill engine with random inputs, whose `frr_ready` was unknown
from cycle 10 while `frr_valid` was 0. The fill forward decoded the
operation of the buffer that `frr_buf` names whether or not a beat was
offered, and at the top level `frr_buf` comes from the far R slice's
data register, which has no reset. Its merge and forward flags are now
qualified with `frr_valid`, and on the RTL before the fill limit stopped
counting write hits and full writes, `dv/gates/run.sh gk_fill_engine`
(55 minutes on the shared machine) passed the fill engine's reset check
from X with inputs at 0 and at random, and both top-level tests with its
netlist in place of its RTL. It was not rerun after that change, and the
register unit and the tracker, which also changed in this version, were
not rerun at gate level either. The per-unit
results of the whole run are in the test plan's gate-level section.

## Release status

Release 1.0 is not made. The requirements make a release pass `make pnr`,
with `make synth` run to the end. `make synth` runs to the end and met
3,000 ps before the unit restructuring of this version, and `make pnr`
does not yet pass. Every feature listed above is built and runs at the
top level, and no data corruption or hang is known within the conditions
that the specification states. A release still needs the following.

- `make pnr` passing on every unit of `syn/pnr_units.txt`, run as the
  one target. The units that do not yet pass are listed under Known
  issues.
- `make synth` of the merged RTL, with setup slack of zero or more at
  3,000 ps and a run under two hours.
- The units inside their cell budgets, which the layout of the large
  units depends on.
- `make gates` over every unit on the release version.
- `make model` and every run of `dv/tests/list_long.txt` on the release
  version, with their results given here.

## Known issues

Every check that fails in a top-level run for a known reason is listed
by its label, with the reason, in `dv/tests/known_issues.txt`. These runs
stay in CI and are reported as known issues without failing it, but any
other failure in them fails CI (see the test plan's Testbench section).

- With every port shared between partition 0 and fifteen miss partitions
  that keep 4 reads each in flight per port, partition 0's p99 read
  latency is 2.33 times solo in the large build (`perf_isolation`, seed
  66, check `over_p99`). That arrangement holds 60 miss bursts per port,
  above the specification's upstream limit of 48 read bursts and 64 read
  pieces per port, and AXI gives the port no way to refuse one
  partition's AR alone. Within the limit the ratio is 1.03. The guarantee
  at a shared port also needs different AXI IDs per partition, as the
  specification states.
- A share-0 partition is served whenever no partition with a share has a
  fill waiting at the far regulator, as the specification's token bucket
  rules require so that the port never idles while work waits. On a full
  small-build cache with every partition busy it got no far bytes in the
  window on this version (`perf_share`, seed 181), but it got 1,024 bytes
  (0.01%) on the same seed before the regulator's held-partition gain
  followed the token rule, so a zero is not guaranteed by the design.
- A maintenance walk (a whole-cache clean, or a commit walk after a way
  mask change) retries a visit to a way or NT entry that a waiting fill
  keeps busy or pinned. A fill of a share-0 partition can wait for tokens
  for as long as other partitions keep the far port busy, so such a walk
  can take as long. No test covers it.
- `rc4_rob_reserve` keeps 68 (large) or 100 (small) read bursts
  outstanding at one port, above the upstream limit, so partition 2 waits
  on the in-order AR channel. `rc4_rob_limit` checks the same reserve
  within the limit and passes.
- `make synth` met 3,000 ps (+61.1 ps at WC) on the RTL after the fill
  engine's write-count change, but it has not been run on the merged RTL
  with the restructured units, whose own syntheses leave the slave port's
  `init_busy` to `load_part` path at -36.9 ps between the unit's ports
  (see Synthesis and area). That run took 185 minutes, with Yosys at
  131.7 minutes, past the two hours asked of `make synth`, on a machine
  shared with eight other builds and a layout. The previous version's
  run took 72 minutes. The timing of the referenced port delays of the
  layout SDC (see Layout) has not been checked at the top level.
- Area is over the architecture's budgets. This version restructured
  the slave port, tag bank, fill engine, tracker and NT buffer a second
  time (payload fields in register-file RAMs read for the one index that
  needs them, the tracker's chain tail found by the T3 search, tag rows
  pushed at T5 with one-way patches forwarded). The flow's own synthesis
  of each unit (`GK_TOP=<unit> bash syn/synth.sh`, table under Synthesis
  and area) leaves every one of the five over its budget except that the
  NT buffer and NT route come within 10,000 cells of theirs. The
  largest parts left are the slave port's order unit, response slot list
  and burst state, the tracker's per-entry sector compare and four-port
  allocation mux (about 90,000 generic cells in the large build), the
  fill engine's pending-fill search, store and buffer search, and the tag
  bank's row decode, compare and T5 decision. The hint slice of each tag
  bank stays in flops (about 7,000 cells in the small build), because
  register-file macros with one bit of each word used would take several
  times its area. Registers, near scheduler, and capacity with
  maintenance and response muxes were not restructured and stay over as
  before (registers 33,763 against 30,000 and near scheduler 34,992
  against 30,000 in the small build at 256 sets). Splitting the NT tags
  into modules for layout grew them from 52,811 to 61,515 cells in the
  small build (`GK_TOP=gk_nt_tags bash syn/pnr.sh synth`), because
  logic is no longer shared across the new boundaries. The port read
  half's children add up to 67,929 cells against 67,398 before its split.
- `make pnr` fails, and the whole target was not run on this version
  (see Layout). 35 of its 50 runs pass on this version's RTL. `gk_port_wr` fails setup at
  synthesis by 464 ps on its `init_busy` to `cand_full` path through the
  unit. The tag fronts, NT key halves, the port read half's piece
  table, burst table and order unit,
  and the fill table, store, slots, forward and issue units were not laid
  out to the end, for lack of time and of memory beside the other
  builds. The units laid out by their children are timed
  alone, with the registered delays only where a register meets the
  port, so paths that cross several children (such as `init_busy`
  through the port read half's intake and queues) are not timed in one
  piece, and top-level timing of the layouts was not run.
- The tag compare unit, synthesized alone in the large build with the wait
  ways of unissued fills (`GK_TOP=gk_tag_compare bash syn/synth.sh`), had
  17,012 cells and -21.5 ps setup slack at the slow corner, on a path from
  its `t6_sector` input through the row patch, the victim classes and the
  pseudo-LRU pick to `t5_victim_busy_reg`. The input carries the top's
  900 ps delay there, although it comes from a register of the tag bank,
  and the new mask is not on that path. Laid out in the small build at
  256 sets with the order check against waiting dispatches added after it,
  the unit meets timing (+181.8 ps at WC, see Layout), but the large build
  was not synthesized again.
- `make gates` over every unit was run on the RTL before the port read
  half and NT tags were split and before the fill forward qualified its
  flags with `frr_valid`. Only the fill engine was rerun since, and it
  passed, on the RTL before this version's changes to the fill limit,
  the register unit's PREADY and the tracker's shared tokens, none of
  which were rerun at gate level. The splits were proved equivalent by
  eqy before against after, which does not cover the RAM macro contents.
  The gate-level checks are functional only, and nothing checks that the
  liberty functions match the ASAP7 Verilog cell models. The testbench
  cannot read the hint table inside a netlist, so `worked_sequences`
  reports that comparison as not run.
- The all-hit bandwidth of 256-byte reads in the large build is 93.0%
  on this version (`perf_bandwidth`), 3.0 points above the 90% target.
  It fell from 94.1% to 91.6% with the previous version's tag bank
  restructuring, and it changed again in this version, where only the
  tracker's shared tokens and the timing of the register port changed on
  its path. Neither change was examined, so the margin should be taken
  as small.
- Three mutant rows are waived, one past the limit of two. M17 (a reset
  value in the fill forward) and M70 (the `patch_way` select of the tag
  decision) are not observable by reasoning, because M17's register is
  read only while a valid that resets to 0 is set, and M70 changes a
  fix-up's way only if its sector were present in two ways of one set. M75 (the kept flag of a free
  NT candidate) changes only payloads that their qualifiers hide. eqy
  cannot prove M70 at its module, because the one-way-per-sector rule
  holds over the tag RAM outside it, and the M17 and M75 proofs in the
  style of M65 did not finish at full size within the 600 s that a
  mutant row is given. The tag unit test drives no fix-up or
  maintenance visit, so M70 is reached only at the top level.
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
  miss's wait, so it is loose. On mutant M44, which restores the rule
  before the hand-off, a read in `wait_bounds` (`+GK_PARTS=c`, small
  build, seed 91) was passed by 65 younger reads of its set and still met
  the bound. The tag bank checker tells the two rules apart instead
  (`a_one_turn_per_entry`): while one miss waits, no other tracker entry
  may hold the lock twice. That check fails on M44 in both builds and
  holds on the design, where at most 16 (small) and 29 (large) turns
  passed before one waiting miss. A waiter without the lock can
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
- `.ci/run` took 88.4 minutes on two cores, beside other work on the
  other cores, against the 90 allowed, so the margin is small. The fill
  engine's unit testbench compiles one C++ file of about 100 MB, which
  takes over 10 GiB and about 3.5 minutes for each of its builds and for
  each of the 10 fill mutants, and it now builds in turns across the
  mutant copies to stay inside the memory. Moving runs to
  `dv/tests/list_long.txt`, or splitting the testbench's test program so
  that Verilator does not inline every task into one function, would be
  needed to grow the suite.
- While an eligible read head waits for staged reorder slots, the port
  loads no read piece, and the test looks at every eligible head rather
  than the granted one, to keep the grant off the send path. A port that
  mixes reads of one block with reads of several can therefore load reads
  at up to half its rate while a large head waits (up to four cycles at a
  time). No performance test measures such mixed sizes. The stage test
  makes the slave port's read valid later, and neither `gk_slave_port`
  nor the whole block was synthesized with it; only the read queues were
  laid out again. The bound argument for the stage wait is by reasoning,
  the port unit test's `stage` case and the checker
  `gk_port_rd_stage_chk`, not by a proof.
- The shared-token wait bound (2 * SLAVE_PORTS + 1 cycles) is proved at
  two ports only. At four ports it is checked by the tracker checker's
  assertion in simulation.
- A write that evicts dirty data, and a write-around, count against the
  fill limit of 40 data slots until the read-out of the write-back, so
  they wait while fills hold 39 or 40 slots. They are kept inside the
  limit so that they cannot take the slots that the read-outs need. Later
  dispatches of the same tag bank pass such a held dispatch, and also a
  fill or write-around that waits for a write-back's far B and a dispatch
  that waits for a free write-back record, unless they name its sector or
  the sector that it writes back (`dispatch_far_wait`, both builds: the
  reserved partition's write hit took 31 to 32 cycles behind either,
  against 31 solo). A dispatch also stays behind every older queued
  dispatch that shares its sector, even for another subsector.
- A dispatch that may wait for far memory (a fill, a write-around, one
  that carries a write-back or one ordered behind such a dispatch), for
  example another partition's fill, can still wait for one of the three
  places per tag bank that other such dispatches hold.
- With far memory at 150 cycles and another partition's full writes
  evicting dirty data in the same tag bank, a few write hits still take
  longer than the bound of `write_hit_far_evict` (large build 1 of 98,
  worst 123 against 118 cycles; small build 5 of 98, worst 127 against
  94; medians 45 and 44 against 32 solo). They leave the fill queue in 2
  to 3 cycles. Their write data then waits behind the other partition's
  NT buffer writes, which share near port 0's write data stream and its
  four job places and which the NT store takes one command at a time
  (traced with a temporary probe on seed 162). The specification does not
  bound this wait. A separate data stream for NT writes, or letting a
  near job pass a stalled NT job, would remove it.
- Every entry of the four dispatch queues is now compared with the
  write-back records for the far-write hazard, which grew `gk_fill_slots`
  from 17,969 to 29,733 cells in the small build at 256 sets
  (`GK_TOP=gk_fill_slots bash syn/synth.sh`). The fill engine was already
  over its cell budget. A held entry whose condition clears pops one cycle
  later than before, because the queue's offer is chosen a cycle ahead.
- The near memory model returns an error for a whole burst, so the rule
  that a near R error marks only the R beats with data from the failed
  beat is not exercised by any test.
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
  which was run only in part on this version (see Running).
- The reset check from X runs 1,200 cycles with one seed, and the
  random run holds the answers that name a request at 0, so the paths
  behind them are exercised by the top-level tests only.
- The unit tests are not instrumented for coverage. The covergroups read
  internal signal names in the tag bank, NT buffer and far scheduler.
- Files over the 600-line guide: `gk_fill_engine.v` and `gk_slc.v`, which
  hold port lists and instance wiring only, and `gk_tag_resolve.v` (800
  lines), `gk_tag_bank.v` (761), `gk_near_port.v` (749),
  `gk_port_wr.v` (718) and `gk_nt_entries.v` (672), counted with their
  declarations and comments, which were not split.
