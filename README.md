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
tests, elaboration and the mutants under one job server of `JOBS` slots
(`.ci/run` passes the number of cores), building each top-level
testbench once per build and sharing it between the runs and the
mutants. `.ci/run` installs what is missing (make, a C compiler, Python,
patch, ccache and flock) and calls it. Verilator, slang, Yosys, eqy and
Verible are part of the machine image and are checked, not installed.
Verilator's C++ is compiled through ccache, so the mutant copies reuse the
object files of the unchanged modules.

| Target | What it does |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang (warnings as errors) on both builds, with waivers and reasons in `rtl/lint/waivers.vlt`, and a check that every RTL file is in the Verible format (the include files are left out because the formatter drops the aligned columns of their defines) |
| `make test` | Unit tests (`dv/unit/*`, the reference model test) and the top-level tests in `dv/tests/list.txt` on both builds, longest runs first |
| `make elab` | Yosys (read_slang) on both builds; fails on a latch, logic loop, undriven or multiply driven net |
| `make mutants` | Applies each row of an enabled unit in `dv/mutants/mutants.tsv` to a copy and runs its test; a row whose test ends in `.eqy` is an eqy equivalence proof |
| `make model` | Murphi models of the sector protocol (outside CI, needs the `rumur` package) |
| `make formal` | SymbiYosys proofs of the tracker at four entries (outside CI) |
| `make area` | Cells and flop bits per unit from a generic Yosys synthesis of each unit, both builds (outside CI) |
| `make synth`, `make pnr` | ASAP7 synthesis of the large build and layout of the small build (outside CI); `GK_TOP=<module> bash syn/synth.sh` synthesizes one unit as its own top |

`.ci/run` on a clean clone with an empty HOME and a cold compiler cache
took 1,955 s (33 minutes) on the 8-core, 23 GiB machine, before the NT
buffer's four mutant rows joined, against the
requirements' aim of ten minutes, with a `make synth` running beside it
at low priority. The top-level runs alone take about one processor-hour,
nearly all of it in the large build, and `maint_traffic` in the large
build takes 14 minutes by itself, so the aim cannot be reached by
scheduling. `dv/tests/durations.txt` holds each run's processor seconds
from that run, so the longest runs start first.

## Features

The features below are built and run at the top level in `make test`.

- AXI4 slave ports with INCR, WRAP and FIXED bursts of every size up to 32
  bytes, split into pieces at subsector boundaries, per-partition queues
  with weighted round robin, a 48-entry read burst table, a 128-slot
  reorder buffer with four slots reserved per partition, and per-ID
  ordering of R and B.
- A registered port-to-tracker interface: each port loads pieces into a
  two-entry skid, and the tracker gives reserve and shared entry tokens
  from registered counts and registered free-entry picks, so a presented
  piece is never refused.
- A request tracker with sector chains, replay that keeps a refused
  lookup's place, reserved and shared entries per partition, and two
  entries reserved for maintenance. A main-array read fill gives its
  entry back when its fill buffer is placed, because the buffer guards
  the way and the data returns by port tag.
- Four six-stage tag banks with whole-row tag RAM, SECDED on both tag
  codewords, tree pseudo-LRU in a two-port array, same-set forwarding of
  rows, pseudo-LRU accesses and capacity requests into victim choice, the
  victim classes of the specification, and a capacity approval that is
  requested at T4, approved at T5 from registers and charged at T6. The
  row-write queue is a two-port RAM.
- The temporality predictor and the NT buffer: a 4,096-entry hint table
  written at eviction from the reuse bit and read at every sector miss, and
  a 64-entry fully associative buffer of subsectors with true LRU, probed
  beside the main array, with pins and one replacement point for the four
  banks. A sector miss with a non-temporal hint, or with no candidate way
  (a partition at its maximum, or every candidate busy), fills the NT
  buffer, so no miss replays for capacity without end. A displaced entry
  is written back when dirty and sets its sector's hint to temporal.
  Before a sector is installed, its buffered subsectors are written back or
  dropped, so no read can find two copies.
- Demand fetch of one subsector with the critical 64 bytes first, partial
  writes merged under their strobes, write-back of dirty subsectors only,
  and no far write for a clean victim.
- Near-memory read ordering by sequence number, and near return buffers
  that release beats out of order by destination port.
- Far-memory regulation: a token bucket and a deficit round robin per
  partition, work-conserving service of partitions without tokens, a
  pending-fill table with one list per partition so a fill that waits for
  tokens holds no buffer, 64 fill entries over 48 data slots with a slot
  released when its data has left, and read and write batching with forced
  write batches.
- Far read errors that return SLVERR with RUSER 1 and poison the subsector
  through a tag fix-up, write misses in a poisoned set sent to far memory
  with B after the far B, POISON_CLEAR completing after the row rewrite,
  and valid-subsector counts charged to the way's partition.
- Clean, invalidate and clean-invalidate by range, partition and whole
  cache (NT buffer entries included), and the commit walk that applies new
  quotas.
- The APB4 register file with shadowed quotas and shares, counters with
  snapshot, the error log and the interrupt.
- A testbench-only hook that flips tag RAM and pseudo-LRU bits, with
  top-level tests of corrected and uncorrectable tag errors, and a check of
  every partition's counters against the reference model at the end of
  every top-level test.

## Measured results

The figures below were measured by `make test` (the top-level test named in
each row) on both builds, and by `make synth` for timing.

| Figure | Target | Large build | Small build | Measured by |
|--------|--------|-------------|-------------|-------------|
| Read-hit latency, AR handshake to near AR handshake | 8 cycles or fewer | 8 | 8 | `perf_latency` |
| All-hit read bandwidth, 64-byte reads over random sets | 90% or more | 96.9% | 99.9% | `perf_bandwidth` |
| All-hit read bandwidth, 256-byte reads over random sets | 90% or more | 96.0% | 99.9% | `perf_bandwidth` |
| All ports reading one sector, 64-byte reads | reported beside the above | 50.0% | 99.8% | `perf_bandwidth` |
| Isolation, partition 0 alone on port 0: hit-rate loss | 2 points or fewer | 0.00 | 0.00 | `perf_isolation` |
| Isolation, partition 0 alone on port 0: p99 latency ratio | 1.3 or less | 1.03 | 1.03 | `perf_isolation` |
| Isolation, every port shared, 4 miss reads per partition and port: hit-rate loss | 2 points or fewer | 0.00 | 0.00 | `perf_isolation` |
| Isolation, every port shared, 4 miss reads per partition and port: p99 latency ratio | 1.3 or less | 2.53 | 1.04 | `perf_isolation` |
| Isolation, every port shared within the upstream limit (2 miss reads): p99 latency ratio | 1.3 or less | 1.04 | not run (the row above is within the limit) | `perf_isolation` |
| Far bytes per partition against its share, worst partition | within 3% | 0.01% | 0.11% | `perf_share` |
| Far port utilization, every partition busy | 90% or more | 94.7% | 94.7% | `perf_share` |
| Far port utilization, two partitions idle | 90% or more | 94.7% | 94.7% | `perf_share` |
| Bytes to the share-0 partition while others have tokens | 0% | 0.00% | 0.00% | `perf_share` |
| Misses of (ab)^n and (a^n b)^n in one way | 3 and 4 | 3 and 4 | 3 and 4 | `worked_sequences` |
| Initialization walk | 2056 and 1032 cycles or fewer | 2049 | 1026 | `init_walk` |
| Worst setup slack at 3,000 ps, slow corner | 0 ps or more | not measured on this version (run stopped in ABC) | not measured on this version (run stopped in ABC) | `make synth` |

`perf_share` measures 200,000 cycles in the large build and 40,000 in the
small build, after warm-up. The random tests report their NT events: the
four `random_traffic` runs make 6 to 13 NT fills and 0 to 4 NT hits each,
and no displacement.

`make synth` has not completed on this version. The last run was stopped
after three hours, while ABC was still
mapping the large build module by module (29 modules done); the small
build's run had mapped 160 modules by then. Earlier runs on this design
were stopped in Yosys for lack of memory or time. The last completed run,
on an older design before the maintenance engine, gave -3,069 ps for 2.09
million cells and 288 RAM macros in 68 minutes. Single units of the large
build were synthesized through the same flow and report script
(`GK_TOP=<module> bash syn/synth.sh`), with the top's 900 ps input and
output delays on the unit's ports, so a unit port that starts or ends at
a register at the top is timed pessimistically. The report gives the slack
by path group and again after `repair_design` (driver sizing without
placement). The rows below were measured on this version unless the last
column says otherwise.

| Unit | Cells | RAM macros | Worst slack | Register to register | Version |
|------|-------|------------|-------------|----------------------|---------|
| `gk_slave_port` | 309,832 | 16 | -2,027.3 ps (AR pins to the reorder-space count) | -1,260.6 ps | this version, before sizing |
| `gk_capacity` | 15,403 | 0 | -1,495.0 ps (charge input to grant output, design review B1) | +1,348.5 ps | this version, after sizing |
| `gk_far_sched` | 27,482 | 0 | +445.1 ps | +1,769.1 ps | this version, after sizing |
| `gk_tag_bank` | 75,813 | 68 | -70.7 ps | +532.7 ps | before the tracker picks were registered |
| `gk_tracker` | 392,445 | 0 | -2,463.4 ps | -825.3 ps | before the tracker picks were registered |
| `gk_near_sched` | 117,584 | 0 | -51.9 ps | +776.6 ps | before the tracker picks were registered |

`make area` (generic Yosys cells, flop bits and macros per unit, large
build) gave the figures below on this version. The fill and eviction
engine's run stopped in ABC and the tracker's did not finish, so they have
no row.

| Unit | Instances | Cells | Flop bits | RAM macros |
|------|-----------|-------|-----------|------------|
| `gk_slave_port` | 4 | 259,933 | 29,647 | 16 |
| `gk_nt_buffer` | 1 | 211,144 | 12,661 | 16 |
| `gk_near_sched` | 1 | 66,103 | 21,770 | 0 |
| `gk_tag_bank` | 4 | 58,430 | 9,059 | 68 |
| `gk_regs` | 1 | 43,077 | 10,554 | 0 |
| `gk_far_sched` | 1 | 15,133 | 2,539 | 0 |
| `gk_capacity` | 1 | 12,959 | 642 | 0 |
| `gk_maint` | 1 | 2,059 | 816 | 0 |
| `gk_nt_route` | 1 | 622 | 21 | 0 |
| `gk_rsp_mux` | 4 | 534 | 2 | 0 |

Cells and flop bits are per instance. The largest contributors are the
slave port's 64-entry piece table and two 48 x 48 dependency matrices, the
near scheduler's 256-entry read routing table kept in flops, the NT
buffer's four-port probes and 64-way view selectors over 64 entries, the
tag bank's row copies in T3 to T6, and the registers' 48-bit counters with
their snapshots.

## Known issues

The failing top-level tests are listed with their reasons in
`dv/tests/known_issues.txt`; they run in CI and are reported without
failing it.

- With every port shared between partition 0 and fifteen miss partitions
  that keep 4 reads each in flight per port, partition 0's p99 read
  latency is 2.53 times solo in the large build (`perf_isolation`). That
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
- `exact_random` fails in the large build: data and the final image are
  correct, but a later piece of a multi-piece burst that finds a way busy
  with an earlier piece's fill is placed differently from the sequential
  model (another way or the NT buffer). The test stops at its first
  difference, so later differences would be hidden.
- The random tests make too few NT fills to displace an entry, so NT
  displacement under full concurrency is exercised only by the directed
  tests (`l3_nt_displace_write`, `nt_refill_displace`, `o4_nt_pin`).
- Two NT weaknesses found by reading: a second displacement hint that
  arrives while the first still waits replaces it, so one hint write can
  be lost, and the NT flush of buffered subsectors before an installation
  adds a cross-bank path into the NT grant that has not been timed.
- Timing is not met and not measured for the whole block on this
  version. The unit runs above show the slave port's AR split feeding the
  slot and reorder-space counts in one cycle (-2,027 ps at the unit's
  ports, -1,261 ps from registers), the capacity unit's approval chain
  from the banks' requests to the grants (-1,495 ps at the unit's ports,
  design review B1), the tracker's decision path (sector link compare, the
  OR over 128 entries and the wake-up), and the near return buffer's pick
  driving the response merge without a register (-51.9 ps). The fill
  engine, registers, NT buffer and maintenance engine have not been
  synthesized alone: the fill engine's run spends most of its time in
  Yosys's resource sharing, over 848 shift-based way decodes.
- In the small build the near scheduler sets a port's wanted destination
  from that port's oldest destination, and the near port computes both
  the oldest destination and the pick for the wanted one in one
  combinational block, which makes a false loop through the two modules.
  Simulation settles it today, but a build with other instrumentation
  failed the `a_offer` assertion in several small-build runs.
- Area: the near scheduler's read routing table (256 entries of 18 bits
  per near port) is split into two flop arrays that each stay under 4,096
  bits instead of going through `gk_ram_1r1w`, and it is read through a
  256-way selector by the R ID.
- `make pnr` of the whole small build is too large for the flow here;
  only `gk_far_sched` has been laid out alone (before the regulator was
  added). The gate-level check from X in Icarus has not been run.
- The reserved-tracker bound holds only while the committed reserves fit
  the free entries; a commit that raises reserves above them can make a
  loaded piece wait.
- A state-word error on an empty way makes it present and fully poisoned
  without raising occupancy, so a later invalidate of that way takes the
  partition's occupancy below zero. The capacity unit saturates the count,
  but its checker computes the margin from the unsaturated count, and a
  random test with two-bit tag errors stopped on that disagreement. ERR_CE_COUNT saturation, an event in the same
  cycle as its clear, and a far B error on a poisoned-set write have no
  test.
- Files over the 600-line guide: `gk_fill_engine.v` and `gk_slc.v`, which
  hold port lists and instance wiring only.
- Mutants: the table has 31 rows (M12, M26, M27 and M30 left it because
  their lines are gone or the mutant does not build). The rows of lib,
  regs, sched, tag, the slave port, the tracker, the fill and eviction
  engine and the NT buffer run in CI, M21 and M29 as eqy proofs of
  equivalence, and M17 is waived with its reason in
  `dv/mutants/waivers.tsv`. The NT buffer's rows joined after the NT unit
  test gained a case in which maintenance takes the fill candidate in the
  cycle that a fill asks for it, which kills M32. The capacity unit has no
  row left.
- Coverage and formal are not in CI yet, although every unit now runs at
  the top level. `make formal` proves tracker exclusivity by k-induction
  (depth 4) and the reserved-tracker bound to 20 cycles from reset, both
  rerun on this version's tracker and passing; the bound proof alone took
  32 minutes on a loaded machine. Line and branch coverage of the RTL has
  not been measured.
