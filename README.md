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
        +--------------------+  decisions  | hints, forwarding       |
                                           +----+---------------+----+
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

The test command is `make ci`, which runs `lint`, `test` and `elab` three
at a time and then `mutants`; `.ci/run` installs what is missing (make, a
C compiler, Python, patch and ccache) and calls it. Verilator, slang, Yosys
and Verible are part of the machine image and are checked, not installed.
Verilator's C++ is compiled through ccache, so the mutant copies reuse the
object files of the unchanged modules.

| Target | What it does |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang (warnings as errors) on both builds, with waivers and reasons in `rtl/lint/waivers.vlt`, and a check that every RTL file is in the Verible format (the include files are left out because the formatter drops the aligned columns of their defines) |
| `make test` | Unit tests (`dv/unit/*`, the reference model test) and the top-level tests in `dv/tests/list.txt` on both builds |
| `make elab` | Yosys (read_slang) on both builds; fails on a latch, logic loop, undriven or multiply driven net |
| `make mutants` | Applies each enabled row of `dv/mutants/mutants.tsv` to a copy and runs its test; a row whose test ends in `.eqy` is an eqy equivalence proof |
| `make model` | Murphi models of the sector protocol (outside CI, needs the `rumur` package) |
| `make formal` | SymbiYosys proofs of the tracker at four entries (outside CI) |
| `make area` | Cells and flop bits per unit from a generic Yosys synthesis of each unit, both builds (outside CI) |
| `make synth`, `make pnr` | ASAP7 synthesis of the large build and layout of the small build (outside CI) |

The whole `.ci/run` has not been timed on a clean clone of this version.
The previous version took 25 minutes on an 8-core machine; this one runs
more top-level tests (84 runs), so it takes longer than the ten-minute aim.

## Features

The features below are built and run at the top level in `make test`.

- AXI4 slave ports with INCR, WRAP and FIXED bursts of every size up to 32
  bytes, split into pieces at subsector boundaries, per-partition queues
  with weighted round robin, a 128-slot reorder buffer with four slots
  reserved per partition, and per-ID ordering of R and B.
- A registered port-to-tracker interface: each port loads pieces into a
  two-entry skid, and the tracker gives reserve and shared entry tokens
  from registered counts, so a presented piece is never refused.
- A request tracker with sector chains, replay that keeps a refused
  lookup's place, reserved and shared entries per partition, and two
  entries reserved for maintenance.
- Four six-stage tag banks with whole-row tag RAM, SECDED on both tag
  codewords, tree pseudo-LRU in a two-port array, same-set forwarding of
  rows, pseudo-LRU accesses and capacity requests into victim choice, the
  victim classes of the specification, the hint table, and a capacity
  approval that is requested at T4, approved at T5 from registers and
  charged at T6. The row-write queue is a two-port RAM.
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
  cache, and the commit walk that applies new quotas.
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
| All-hit read bandwidth, 64-byte reads over random sets | 90% or more | 83.2% | 85.8% | `perf_bandwidth` |
| All-hit read bandwidth, 256-byte reads over random sets | 90% or more | 95.4% | 99.9% | `perf_bandwidth` |
| All ports reading one sector, 64-byte reads | reported beside the above | 50.0% | 99.8% | `perf_bandwidth` |
| Isolation, partition 0 alone on port 0: hit-rate loss | 2 points or fewer | 0.00 | 0.00 | `perf_isolation` |
| Isolation, partition 0 alone on port 0: p99 latency ratio | 1.3 or less | 1.03 | 1.03 | `perf_isolation` |
| Isolation, every port shared: hit-rate loss | 2 points or fewer | 0.00 | 0.00 | `perf_isolation` |
| Isolation, every port shared: p99 latency ratio | 1.3 or less | 1.99 | 1.37 | `perf_isolation` |
| Far bytes per partition against its share | within 3% | within 0.02% | up to 100% off | `perf_share` |
| Far port utilization, every partition busy | 90% or more | 94.7% | 37.5% | `perf_share` |
| Far port utilization, two partitions idle | 90% or more | 94.7% | 27.7% | `perf_share` |
| Initialization walk | 2056 and 1032 cycles or fewer | 2049 | 1026 | `init_walk` |
| Worst setup slack at 3,000 ps, slow corner | 0 ps or more | not measured on this version | not run | `make synth` |

`make synth` has not completed on this version. On the previous version it
stopped at the flow's 4,096-bit memory check on the tag bank's row-write
queue (now a two-port RAM); the last completed run, on an older design
before the maintenance engine, gave -3,069 ps for 2.09 million cells and
288 RAM macros in 68 minutes. `make area` gives, for the tag bank of the
large build, 50,131 generic cells and 7,451 flop bits, down from 81,723
and 14,387 before the row-write queue and the rows carried through the
pipeline were reduced.

## Known issues

The failing top-level tests are listed with their reasons in
`dv/tests/known_issues.txt`; they run in CI and are reported without
failing it.

- The NT buffer is not built. Without it, `worked_sequences`,
  `l3_nt_displace_write` and `rc2_hint_recover` fail, and the hint table is
  written but not read.
- A miss of a partition at its maximum in a set where it holds no way has
  no victim and replays for capacity without end (`l2_fill_deadlock`
  hangs). `corner_quota_cut` in the large build and `exact_random` in the
  large build also end on the watchdog, with causes not found.
- `maint_traffic` finds one 64-byte beat of far memory that differs from
  its checker after the closing clean, under maintenance, quota commits
  and far errors. It is not yet known whether a write is lost or the
  checker is too strict after an invalidate.
- Victim choice differs from the reference model in some cases:
  `exact_random` (small build), `same_set_misses` (small build) and
  `b2b_victims`.
- All-hit read bandwidth with 64-byte reads is 83.2% (large) and 85.8%
  (small) against 90%, limited by the port's 32-entry read burst table
  (`perf_bandwidth`). With 64-byte reads one sector is bounded at 50% in
  the large build, because all its reads use one near port.
- With every port shared between partition 0 and miss streams, partition
  0's p99 read latency is 1.99 (large) and 1.37 (small) times solo against
  1.3 (`perf_isolation`). The specification states what a shared port
  guarantees.
- `perf_share` meets the share and utilization targets in the large build
  but its end-of-test counter check fails (hit, miss and far-read byte
  counts short of the traffic), and in the small build utilization is
  37.5% with shares far off.
- `rc4_rob_reserve` keeps more read bursts outstanding than the
  specification's upstream limit of 32 bursts and 64 pieces per port, so
  partition 2 waits on the in-order AR channel.
- Timing is not known to be met. The registered port-to-tracker
  interface and the pipelined capacity approval (design review B1) address
  the two worst paths of the last completed run (-3,069 ps), but `make
  synth` has not completed on this version, and new paths that have not
  been timed are the port's token path into the pool, the pseudo-LRU
  forwarding from T5 into victim choice, the near return buffer's pick and
  the fill engine's placement check.
- `make pnr` of the whole small build is too large for the flow here;
  only `gk_far_sched` has been laid out alone (before the regulator was
  added). The gate-level check from X in Icarus has not been run.
- The new reserved-tracker bound holds only while the committed reserves
  fit the free entries; a commit that raises reserves above them can make
  a loaded piece wait.
- A state-word error on an empty way makes it present and fully poisoned
  without raising occupancy. ERR_CE_COUNT saturation, an event in the same
  cycle as its clear, and a far B error on a poisoned-set write have no
  test.
- Files over the 600-line guide: `gk_fill_engine.v` and `gk_slc.v` (port
  and instance wiring) and `gk_port_wr.v`.
- Mutants: the table has 28 rows (M12, M26 and M27 left it because their
  lines are gone). The rows of lib, regs, sched and tag run in CI. Those of
  the slave port, tracker and fill and eviction engine are not yet in CI:
  the eqy proofs of M29 and M30 did not finish within 1,800 s, M21 (fill)
  cannot be killed by a test because every extra loop assignment is
  overwritten and needs a proof or a waiver, and M31 is not yet confirmed
  killed. M17 is waived with its reason in `dv/mutants/waivers.tsv`.
- Coverage and formal are not in CI yet. `make formal` proves tracker
  exclusivity by k-induction and the reserved-tracker bound to a depth of
  20 cycles, both run on the registered port-to-tracker interface.
