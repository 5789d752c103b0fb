=================================
gurkha-slc Design Review Findings
=================================

.. sectnum::

The architecture was reviewed before design work by reviewers who had no
part in it and read only the requirements and the plan. Each finding below
was shown with a concrete failing case, and the plan was changed before the
RTL was written. Findings are grouped as ordinary operation (O), limits,
errors and mode changes (L), and budgets (B). A second review of the
revised plan gave the cases S1 to S6.

Findings
========

The findings, their fixes and the tests that cover them are listed below.
Each test named below is in the suite; its result is the one measured by make test.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - Two same-ID writes to one subsector of an absent sector. The first is
       refused at T5 (no write-back record, or capacity margin lost to
       another bank) and replays. The second installs the sector and
       writes, then the first writes, and the subsector ends with the older
       data.
     - Data corruption
     - A lookup takes its place in the sector chain at T5 whatever its
       outcome, and a refused one replays as the chain head.
     - dv/tests/gk_test_o1_replay_order.sv (passes), tracker unit test
   * - O2
     - A port issues a write with ID 3 in partition 2 and then a write
       with ID 3 in partition 5 to the same address. The ingress arbiter
       grants partition 5 first, and the address ends with the older data.
     - Data corruption
     - No request leaves its partition queue ahead of an older request of
       the same port, ID and direction.
     - dv/tests/gk_test_o2_same_id_partitions.sv (passes),
       dv/tests/gk_test_random_traffic.sv (passes), port unit test
   * - O3
     - In a partition confined to one way, a read hit of A is followed by a
       full write to B in the same set. B's fill takes A's way and its near
       write overtakes A's near read, so the read returns B's data.
     - Data corruption
     - Near reads take a sequence number and a near write waits for every
       earlier near read on its port. Ways chosen by older lookups of the
       set are busy.
     - dv/tests/gk_test_o3_read_hit_evict.sv (passes), with the near model
       completing writes ahead of reads
   * - O4
     - A write hits a dirty NT buffer entry in one bank while a miss in
       another bank displaces that entry, or two banks fill the buffer in
       one cycle and both take the same entry.
     - Data corruption
     - A hit pins its entry until the access is done. Replacements are
       chosen at one point, at most one per bank per cycle and never the
       same entry twice.
     - dv/tests/gk_test_o4_nt_pin.sv (passes in the small build. In the
       large build every read is correct, but after the closing clean far
       memory holds wrong data for four subsectors written by NT fills),
       NT buffer unit test (passes, one grant per cycle and no slot twice),
       NT buffer checker assertions
   * - O5
     - A sector read every 32 cycles is always busy, and a clean of its
       partition skips it forever.
     - Hang
     - Maintenance lookups join the chain of a busy sector and wait.
     - dv/tests/gk_test_o5_maint_busy_sector.sv (passes). Maintenance retries a visit to a busy way instead of joining the chain
   * - L1
     - A write hit to X queues its row write. A read of Y in the same set
       has read the row before that write and rewrites it from the old
       copy, clearing X's dirty bit, so X is later evicted as clean.
     - Data corruption
     - Same-set forwarding into T4 from every older lookup in T2 to T6 and
       from the row write queue, for tag rows and pseudo-LRU bits.
     - Tag bank unit test (passes, distances 1 to 8 and a full queue),
       dv/tests/gk_test_l1_same_set.sv (passes)
   * - L2
     - The cache is full of dirty sectors and read misses stream. Fills
       hold all 48 buffers while waiting for victim read-outs that need a
       buffer.
     - Hang
     - Fills hold at most 40 of the 48 buffers, and a forced write batch
       drains write-back data whatever the tokens and watermarks.
     - dv/tests/gk_test_l2_fill_deadlock.sv (passes), with the far port
       oversubscribed
   * - L3
     - A dirty NT entry holding Y.0 is displaced by a full write to Z.1,
       which writes the slot at once. The later read-out sends Z's data to
       Y's far address.
     - Data corruption
     - No data is written into an NT slot or near location while its
       read-out is pending.
     - dv/tests/gk_test_l3_nt_displace_write.sv (passes), NT buffer
       checker (no slot write while its entry is leaving)
   * - L4
     - The identity word of dirty X is uncorrectable and the set poison
       flag is set. A read of X.3 returns poison but then fills stale far
       data as clean, and the next read hits it without poison.
     - Silent corruption
     - While the set poison flag is set a miss allocates nothing. Reads
       return poison and writes go to far memory with poison on partly
       written beats.
     - No top-level test yet (tag RAM error injection is missing); the tag bank unit test injects double errors
   * - L5
     - During a whole-cache clean, a fill evicts dirty X before the walk
       reaches its set. The clean completes while X's write-back is still
       queued.
     - Ordering
     - An operation completes only when every write-back record live at
       the end of its walk has been acknowledged.
     - dv/tests/gk_test_rc6_maint_complete.sv (passes)
   * - B1
     - Victim choice (about 1.1 ns), four-bank approval with 18-bit
       compares (about 2.4 ns) and the claim (0.3 ns) in one stage need
       3.8 ns against a 3.0 ns cycle.
     - Timing
     - Victim choice moves to T4 beside the tag compare. The approval
       request is registered at T4, and approval at T5 runs from registers
       only, on margins clipped to four that count every charge before the
       cycle. Grants are charged from the bank's T6 register one cycle
       later, and a same-cycle grant counts against later banks only where
       it narrows their margins (architecture 2.7).
     - make synth: before the two-stage approval the worst tag bank path,
       T6 through the capacity approval, had -987 ps slack at 3,000 ps.
       The two-stage approval has not been synthesized yet.
   * - B2
     - Each read hit held the chain head until its near AR issued, so four
       ports reading one sector got 256 bytes per 7 cycles (36.6 bytes per
       cycle).
     - Target miss
     - A read hit that finds no chain streams without joining one.
     - dv/tests/gk_test_perf_bandwidth.sv, one-sector case (50% in the
       large build with 64-byte reads, the one bank's lookup rate)
   * - B3
     - With 64-byte reads the all-hit target needs 137 tracker entries
       (128 exist) and 1.8 lookups per cycle, and pseudo-LRU in the tag row
       made most hits write the row.
     - Target miss
     - Read hits free their tracker entry at dispatch, pseudo-LRU moves to
       a 1R1W array, and the target is measured at 64 and 256 bytes.
     - dv/tests/gk_test_perf_bandwidth.sv (82% large and 86% small at
       64 bytes, a known issue)
   * - B4
     - With shares of 50, 25, 12.5 and 12.5% and the far port at 90%,
       plain round robin among token holders gives 44.4, 27.8, 13.9 and
       13.9%.
     - Target miss
     - Deficit round robin with quanta in proportion to the shares.
     - dv/tests/gk_test_perf_share.sv (not yet run in its current form,
       listed as a known issue), dv/unit/far (passes)
   * - B5
     - Full-rate fills need 43 buffers, and one fully dirty victim needs 16
       more, which exceeds the 48 buffers.
     - Target miss, hang
     - As L2. Fills hold at most 40 buffers, which gives 94% of the far
       port.
     - dv/tests/gk_test_l2_fill_deadlock.sv and dv/tests/gk_test_perf_share.sv
       (both known issues), dv/unit/far (passes, forced batches)
   * - S1
     - A port issues a read with ID 4 in partition 2 and then one with ID 4
       in partition 5. The younger read leaves first and takes the last
       reorder slots, and its data must wait behind the older read, which
       cannot get slots.
     - Hang
     - Reads obey the same-ID rule of O2, kept apart from writes.
     - dv/tests/gk_test_o2_same_id_partitions.sv (passes), port unit test
       case review9 (passes)
   * - S2
     - A sector evicted once with its reuse bit clear gets a non-temporal
       hint. Its later misses all go to the NT buffer, so it is never
       evicted from the main array again and its hint never returns to
       temporal, however often it is reused.
     - Target miss
     - When an entry is displaced from the NT buffer, the hint of its
       sector and partition is written temporal.
     - dv/tests/gk_test_rc2_hint_recover.sv (passes)
   * - S3
     - A partition below its minimum takes its own ways ahead of ways of a
       partition above its minimum, so it recycles its few sectors and
       never reaches its minimum while others hold spare capacity.
     - Quota violation
     - When the requester is below its minimum, a way of another partition
       above its minimum comes before its own way. Otherwise its own way
       comes first. A way of a partition at or below its minimum is never
       taken by another partition.
     - dv/tests/gk_test_rc3_victim_order.sv (passes), predicted by the
       reference model
   * - S4
     - The reorder buffer was unsized and shared. One partition's reads
       fill it, and a partition with a free reserved tracker cannot issue,
       so the reserved-tracker bound fails. The port arbiter could also
       pick a request with no space and block the port.
     - Isolation, hang
     - 8 KiB reorder buffer per port (128 slots of 64 bytes) with 4 slots
       reserved per partition. The arbiter picks only requests with buffer
       space and a tracker entry.
     - dv/tests/gk_test_rc4_rob_reserve.sv (fails, a known issue, because
       it holds more read bursts than the upstream limit),
       dv/tests/gk_test_rc4_rob_limit.sv (passes),
       dv/tests/gk_test_perf_isolation.sv, make formal (bound
       proved to 20 cycles at four entries)
   * - S5
     - A write held its sector until its near write was acknowledged, so a
       sequential write stream to one sector ran at one piece per near
       round trip, and an early release without guards let a later lookup
       read a subsector still in motion.
     - Target miss, data corruption
     - Ownership is released at T6 dispatch. Every subsector in motion has
       a record, a lookup that hits one replays until it ends, ways with a
       record are never victims, and far reads and writes of a subsector
       in a live write-back record wait for its far write.
     - dv/tests/gk_test_rc5_hold_until_ack.sv (passes)
   * - S6
     - A maintenance walk revisited each set until no match remained.
       Under a steady write stream to the partition a set always had a new
       dirty match, so the operation never completed.
     - Hang
     - Each way of a set is visited once per operation, waiting in the
       chain when its sector is busy. Later writes and fills are outside
       the operation.
     - dv/tests/gk_test_rc6_maint_complete.sv (passes)

Protocol model counterexamples
==============================

The sector protocol (chains, ownership, replay, records, far holds and
near read sequence numbers) is checked by Murphi models before and during
the tracker RTL (see the protocol model document). Each counterexample they
found is recorded below in the same form as the findings above, with the
directed test made from it.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - A read hit to an NT buffer entry pins it, and a full write hit to the
       same subsector from another port is decided in the next cycle. The
       write's data reaches the NT data store before the read has read it,
       and the read returns the new data although it was ordered first.
     - Data corruption
     - A write into an NT slot waits until every read hit that pinned the
       entry before it has read its data.
     - dv/tests/gk_test_m1_nt_read_write.sv (passes). Every NT
       hit owns its sector, so the write waits in the chain until the read
       hit is done.
   * - M2
     - Two reads of one absent subsector reach one bank three slots apart.
       The second one's T3 search runs in the cycle of the first one's T6
       dispatch and misses the new fill record, and forwarding from T5 and
       T6 alone also misses it. The second read streams as a hit while the
       fill is in flight and returns stale near data.
     - Data corruption
     - The bank forwards from T5, T6 and the shadow stages after T6, so
       every event presented after the search was issued is covered.
     - Tag bank unit test (same-set and same-sector distances 1 to 8);
       no directed top-level test yet
   * - M3
     - A write hit sets the dirty bit of X.s, and its row write leaves the
       queue before a younger lookup of the same set reaches T4. The
       younger lookup decides from the row it read at T1 and later
       rewrites the row without the dirty bit, so X leaves as clean.
     - Data corruption
     - The T1 read is combined with the newest queued row of the set, and
       every row update of the set decided after that read is forwarded.
     - dv/tests/gk_test_l1_same_set.sv (passes)
