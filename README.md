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
slang, Yosys, SymbiYosys, eqy and Verible are part of the machine image and
are checked, not installed. Verilator's C++ is compiled through ccache, so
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
| `make synth`, `make pnr` | ASAP7 synthesis of the large build and layout of the small build (outside CI); `GK_TOP=<module> bash syn/synth.sh` synthesizes one unit as its own top |

Runs that take longer than CI allows sit in `dv/tests/list_long.txt`
(`bash dv/run_tests.sh -l dv/tests/list_long.txt`), outside CI. The
runs there are longer versions of runs in `list.txt`.

`.ci/run` on a clean clone of this version with an empty HOME and a cold
compiler cache took 30 minutes 17 seconds (204 processor-minutes) on the
8-core, 23 GiB machine, with lint, elab, every unit test, 119 top-level
runs (114 passed, 5 listed as known issues), the 35 mutant rows, the
proofs and the coverage report, against the requirements' aim of thirty
minutes. The longest top-level run took 287 seconds of wall clock
(`exact_random` large seed 77), under the five minutes allowed for one
run. `dv/tests/durations.txt` holds each run's processor seconds, so the
longest runs start first.

## Features

The features below are built and run at the top level in `make test`.

- AXI4 slave ports with INCR, WRAP and FIXED bursts of every size up to 32
  bytes, split into pieces at subsector boundaries, per-partition queues
  with weighted round robin, a 48-entry read burst table, a 128-slot
  reorder buffer with four slots reserved per partition, and per-ID
  ordering of R and B. Same-ID read order is kept by a link from each
  burst to the previous burst of its ID, and a sent piece is charged to the
  slot and space counts one cycle after the split.
- A registered port-to-tracker interface: each port loads pieces into a
  two-entry skid, and the tracker gives reserve and shared entry tokens
  from registered counts and registered free-entry picks, so a presented
  piece is never refused.
- A request tracker with sector chains, replay that keeps a refused
  lookup's place, reserved and shared entries per partition, and two
  entries reserved for maintenance. After a commit that raises reserves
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
  waits for that way, so placement does not depend on when fills end. The
  row-write queue is a two-port RAM.
- Capacity approval at T5 against registered rooms that already count the
  unit's grants of the last cycle, by a parallel rule over the four banks
  in rotating order, so no bank's charge reaches a grant in its own cycle.
- The temporality predictor and the NT buffer: a 4,096-entry hint table
  written at eviction from the reuse bit and read at every sector miss,
  with up to four displacement hints held per slice so none is lost, and a
  64-entry fully associative buffer of subsectors with an LRU rank per
  entry, probed beside the main array, with pins, one replacement point
  for the four banks and four move entries for the incoming address of a
  leaving entry. A sector miss with a non-temporal hint, or with no
  candidate way, fills the NT buffer. A displaced entry is written back
  when dirty and sets its sector's hint to temporal. Before a sector is
  installed, its buffered subsectors are written back or dropped, so no
  read can find two copies.
- Demand fetch of one subsector with the critical 64 bytes first, partial
  writes merged under their strobes, write-back of dirty subsectors only,
  and no far write for a clean victim.
- Near-memory read ordering by sequence number, a read routing table in a
  two-port RAM read in the cycle after each R handshake, four-entry near
  return buffers written straight from R that release beats out of order
  by destination port, and an output register per slave port.
- Far-memory regulation: a token bucket and a deficit round robin per
  partition, work-conserving service of partitions without tokens, a
  pending-fill table with one list per partition so a fill that waits for
  tokens holds no buffer, 64 fill entries over 48 data slots with a slot
  released when its data has left, and read and write batching with forced
  write batches.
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
| All-hit read bandwidth, 64-byte reads over random sets | 90% or more | 96.5% | 100.0% | `perf_bandwidth` |
| All-hit read bandwidth, 256-byte reads over random sets | 90% or more | 93.5% | 99.9% | `perf_bandwidth` |
| All ports reading one sector, 64-byte reads | reported beside the above | 50.0% | 99.7% | `perf_bandwidth` |
| Isolation, partition 0 alone on port 0: hit-rate loss | 2 points or fewer | 0.00 | 0.00 | `perf_isolation` |
| Isolation, partition 0 alone on port 0: p99 latency ratio | 1.3 or less | 1.04 | 1.03 | `perf_isolation` |
| Isolation, every port shared, 4 miss reads per partition and port: hit-rate loss | 2 points or fewer | 0.00 | 0.00 | `perf_isolation` |
| Isolation, every port shared, 4 miss reads per partition and port: p99 latency ratio | 1.3 or less | 2.03 | 1.04 | `perf_isolation` |
| Isolation, every port shared within the upstream limit (2 miss reads): p99 latency ratio | 1.3 or less | 1.04 | not run (the row above is within the limit) | `perf_isolation` |
| Far bytes per partition against its share, worst partition | within 3% | 0.02% | 0.06% | `perf_share` |
| Far port utilization, every partition busy | 90% or more | 94.7% | 94.7% | `perf_share` |
| Far port utilization, two partitions idle | 90% or more | 94.7% | 94.7% | `perf_share` |
| Bytes to the share-0 partition while others have tokens | 0% | 0.00% | 0.00% | `perf_share` |
| Misses of (ab)^n and (a^n b)^n in one way | 3 and 4 | 3 and 4 | 3 and 4 | `worked_sequences` |
| Initialization walk | 2056 and 1032 cycles or fewer | 2049 | 1026 | `init_walk` |
| Reserved entry after a commit that raises a reserve, beyond the stated bound | 0 cycles or fewer | -4 | -4 | `reserve_commit` |
| NT fills, displacements and dirty write-backs per run, at the ports | more than 0 each | 1,639 to 1,914, 1,511 to 1,786, 588 to 711 | 396 to 399, 204 to 207, 111 to 122 | `nt_traffic` |
| RTL lines covered, both builds merged | 90% or more | 99.6% (3,686 of 3,699) | merged | `make coverage` |
| RTL branches covered, both builds merged | 90% or more | 99.4% (1,581 of 1,591) | merged | `make coverage` |
| Cover points hit | every one | 110 of 114 | merged | `make coverage` |

`perf_share` measures 200,000 cycles in the large build and 40,000 in the
small build, after warm-up. `nt_traffic` makes hundreds of NT fills,
displacements of clean and dirty entries and pins per run under
maintenance and resets, and fails when any of its counts is zero.

The figures above were measured in a clean-clone run of the integrated
design made before `perf_share` was split into one run per phase. The
split runs keep the 200,000-cycle window and every check of their phase,
and pass in the clean-clone run of this version.
Verilator's line coverage counts procedural statements only, so the line
figure leaves out continuous assignments, and the branch figure counts the
arms of every if, else, case item and conditional operator. The unit tests
are not instrumented, so the figures come from the top-level runs alone.

`make formal` proves, by k-induction with SymbiYosys: tracker exclusivity
and that no entry is lost or duplicated in a sector chain (depth 4, 165 s),
the reserved-tracker bound with reserves that change in any cycle (depth
7, 201 s), both at two ports, two partitions and four entries, and the
slave port's per-ID send and return order at four bursts (depth 6). Each
property is also a concurrent assertion in the bound checkers
(`gk_tracker_chk`, `gk_port_rd_order_chk`) that runs in every top-level
test.

The mutant table `dv/mutants/mutants.tsv` has 35 live rows over ten units,
19 of them in control logic. In the clean-clone run 32 were killed, M21
and M29 were proved equivalent by eqy and M17 is waived with its reason.

## Synthesis and area

`make synth` of the large build was started at the beginning of this
version's work, on the previous version's RTL, and was stopped after 3.9
hours in ABC's per-module mapping with 29 modules mapped, as the run
before it was after three hours. It has not completed on any recent
version, so there is no whole-block slack, cell count or area for this
version. The tracker (392,445 cells in its last unit run) and, before
this version, each slave port (309,832) are single modules well above the
150,000 cells that ABC maps in reasonable time here. The last completed run, on an older design
before the maintenance engine, gave -3,069 ps for 2.09 million cells and
288 RAM macros in 68 minutes.

Single units of the large build were synthesized through the same flow
and report script (`GK_TOP=<module> bash syn/synth.sh`), with the top's
900 ps input and output delays on the unit's ports, so a unit port that
starts or ends at a register at the top is timed pessimistically. The
slack is the worst after `repair_design` (driver sizing without
placement). The budget is the architecture's per-instance cell budget for
the large build.

| Unit | Cells | RAM macros | Worst slack | Register to register | Budget | Version |
|------|-------|------------|-------------|----------------------|--------|---------|
| `gk_slave_port` | 123,837 | 18 | -362.0 ps (`s_arid` through the 48-entry same-ID compare into the partition arbiter) | +54.2 ps | 60,000 | this version |
| `gk_nt_buffer` | 82,475 | 16 | -157.1 ps (a bank's visit slot through the grant into the replacement candidate) | +473.1 ps | 60,000 | this version |
| `gk_near_sched` | 52,833 | 4 | +677.8 ps | +1,164.7 ps | 50,000 | this version |
| `gk_capacity` | 17,650 | 0 | +445.9 ps | +1,810.6 ps | 20,000 with `gk_maint` (4,645) and four `gk_rsp_mux` (1,708 each, +959.7 ps), 29,127 together | this version (capacity and maintenance RTL unchanged) |
| `gk_tracker`, small build | 74,120 | 0 | +244.2 ps | +1,282.7 ps | 40,000 | this version |
| `gk_tracker` | 392,445 | 0 | -2,463.4 ps | -825.3 ps | 120,000 | earlier version |
| `gk_tag_bank` | 97,413 | 77 | +407.8 ps (a displaced hint's sector input through the T5 hint recheck and pseudo-LRU forward into the T4 victim choice and its busy select) | +807.9 ps | 60,000 | this version |
| `gk_far_sched` | 27,482 | 0 | +445.1 ps | +1,769.1 ps | 30,000 | this version (RTL unchanged) |

The slave port was 309,832 cells with -2,027.3 ps before this version, the
NT buffer 211,144 generic cells, the near scheduler 79,125 cells with
+337.4 ps (117,584 cells with -51.9 ps before that), the tag bank 100,396
cells with +412.5 ps (-396.0 ps before sizing, from `lk_valid` into the
tag RAM address), and the capacity unit -1,495.0 ps from a bank's charge
input to another bank's grant (design review B1).

`make area` (generic Yosys cells and flop bits per instance, large build)
gave the figures below. Rows marked as earlier were not rerun on this
version.

| Unit | Instances | Cells | Flop bits | RAM macros | Version |
|------|-----------|-------|-----------|------------|---------|
| `gk_slave_port` | 4 | 87,736 | 18,668 | 18 | this version |
| `gk_nt_buffer` | 1 | 97,423 | 6,503 | 16 | this version |
| `gk_near_sched` | 1 | 32,057 | 10,344 | 4 | this version |
| `gk_tag_bank` | 4 | 58,430 | 9,059 | 68 | earlier |
| `gk_regs` | 1 | 43,077 | 10,554 | 0 | earlier |
| `gk_far_sched` | 1 | 15,133 | 2,539 | 0 | earlier |
| `gk_capacity` | 1 | 12,959 | 642 | 0 | earlier |
| `gk_maint` | 1 | 2,059 | 816 | 0 | earlier |
| `gk_nt_route` | 1 | 622 | 21 | 0 | earlier |
| `gk_rsp_mux` | 4 | 534 | 2 | 0 | earlier |

The fill and eviction engine's run stopped in ABC and the tracker's did
not finish, so they have no row. The largest remaining contributors are
the slave port's piece table (about 40,000 cells of `gk_port_rd`), the NT
buffer's entry state and 64-way selectors, the tag bank's SECDED decode
and encode of 32 codewords and its full row copies at T4 to T6 and in the
T3 forwarding register, and the registers' 48-bit counters with their
snapshots.

## Known issues

The failing top-level tests are listed with their reasons in
`dv/tests/known_issues.txt`; they run in CI and are reported without
failing it.

- Data corruption in `rc6_maint_complete` in the large build, seed 55:
  one read returns 12 wrong bytes and the final image has 2 wrong bytes.
  They are the bytes written by the beats after the wrap of an earlier
  WRAP write of sixteen 2-byte beats, which hold older data, while the
  beats before the wrap landed.
  The run passes with each of this version's unit changes alone on the
  previous version (the victim placement change in an earlier state) and
  fails with all of them merged, so the cause has not been found. Until it is, this version is not a release.
- With every port shared between partition 0 and fifteen miss partitions
  that keep 4 reads each in flight per port, partition 0's p99 read
  latency is 2.03 times solo in the large build (`perf_isolation`). That
  arrangement holds 60 miss bursts per port, above the specification's
  upstream limit of 48 read bursts and 64 read pieces per port, and AXI
  gives the port no way to refuse one partition's AR alone. Within the
  limit the ratio is 1.04. The guarantee at a shared port also needs
  different AXI IDs per partition, as the specification states.
- `rc4_rob_reserve` keeps 68 (large) or 100 (small) read bursts
  outstanding at one port, above the upstream limit, so partition 2 waits
  on the in-order AR channel. `rc4_rob_limit` checks the same reserve
  within the limit and passes.
- With 64-byte reads one sector read by all four ports is bounded at 50%
  in the large build, because every read of a sector goes to one bank and
  one near port (`perf_bandwidth`).
- Timing is not met and not measured for the whole block. `make synth`
  has not completed (see above). At the unit level the slave port fails
  by 362.0 ps from `s_arid` through the same-ID compare into the partition
  arbiter (-307.5 ps input to output), the NT buffer by 157.1 ps on the
  flush path from one bank's visit through the grant into the next
  replacement candidate (-28.1 ps from the probe address to the probe
  slot), and the tracker's decision path (sector compare, the OR over 128
  entries and the wake-up) has not been registered or resynthesized in
  the large build. The fill engine, registers and maintenance engine have
  not been synthesized alone.
- Area is over the architecture's budgets: slave port 123,837 cells
  against 60,000 (its piece and burst payloads are still in flops, and
  the write side still has 16 x 16 dependency matrices), NT buffer 82,475
  against 60,000, near scheduler 52,833 against 50,000, tracker 74,120
  against 40,000 in the small build and 392,445 against 120,000 in the
  large build (earlier version), tag bank 97,413 against 60,000, and
  capacity, maintenance and response mux 29,127 together against 20,000.
  The small build's near scheduler, tag bank and capacity group have not
  been synthesized against their small-build budgets. The tracker's payload has not moved to a RAM, and a
  single payload RAM would take four writes per cycle (design review D1).
- Capacity approval counts a bank's occupancy drop (a maintenance
  invalidation or an uncorrectable identity word) only in the cycle after
  it lands, so a fill approved in that cycle can take a sector of a
  partition that the drop has just brought to its minimum (design review
  D6). The specification states the order.
- When both words of a way are uncorrectable, occupancy can be one off,
  and after an uncorrectable state word the valid-subsector count uses the
  damaged valid bits, as the specification states.
- The wait of a miss for a busy victim way has no bound while the way
  stays busy, and back-to-back misses to one set alternate between placing
  and replaying.
- The NT buffer's LRU rank logic reads four touched ranks by variable
  index, above the two that the architecture allows, and its four move
  entries are filled only by the NT unit test, never in the top-level
  runs.
- The hint table is compared with the model's only at the end of
  `worked_sequences`, `l3_nt_displace_write`, `rc2_hint_recover`,
  `nt_lost_hint` and `hint_table`. The other NT tests run concurrent
  traffic, after which the model does not predict hints, and they print a
  `GK_NOTRUN` line. `nt_lost_hint` did not reproduce the lost hint on the
  previous design; the NT unit test's `hint_burst` case did (10 of 24
  hints lost).
- The reserved-tracker bound after a commit that raises reserves waits,
  by the specification, for as many releases of entries held above their
  reserves as the raise, and how long those take depends on far memory
  and the holders' regulation. The formal bound is at two ports, two
  partitions and four entries and does not cover the port's weighted
  round robin, and the exclusivity proof holds reserves fixed. The port
  order proof covers the order unit against assumptions taken from the
  read side of the port.
- Four cover points are not hit by any top-level run; they are listed with
  their reasons in `dv/coverage/unhit.txt`. The unit tests are not
  instrumented for coverage. The covergroups read internal signal names
  in the tag bank, NT buffer and far scheduler.
- `make pnr` of the small build has not been run on this version; only
  `gk_far_sched` has been laid out alone (before the regulator was
  added). The gate-level check from X in Icarus has not been run.
- Files over the 600-line guide: `gk_fill_engine.v` and `gk_slc.v`, which
  hold port lists and instance wiring only.
