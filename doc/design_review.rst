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
     - dv/tests/gk_test_o4_nt_pin.sv (passes. The large build's earlier
       wrong final image was fault T1 below),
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
       only. The capacity unit registers each partition's room below its
       maximum and above its minimum, counting every charge and drop
       presented so far and its own grants of the cycle as if used, and a
       request is granted when that room exceeds the number of requests
       ahead of it in rotating order for the same partition. No charge or
       drop reaches a grant in the cycle it is presented
       (architecture 2.7).
     - ``GK_TOP=gk_capacity bash syn/synth.sh`` (large build): worst slack
       +445.9 ps (request input to grant output, with 900 ps port delays),
       register to register +1,810.6 ps, 17,650 cells. With the serial
       chain the same run gave -1,495 ps from a charge input to a grant
       output. tb_gk_capacity checks every grant against a model of the
       rule (passes).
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
     - dv/tests/gk_test_perf_share.sv (passes in both builds),
       dv/unit/far (passes)
   * - B5
     - Full-rate fills need 43 buffers, and one fully dirty victim needs 16
       more, which exceeds the 48 buffers.
     - Target miss, hang
     - As L2. Fills hold at most 40 buffers, which gives 94% of the far
       port.
     - dv/tests/gk_test_l2_fill_deadlock.sv, dv/tests/gk_test_perf_share.sv
       (94.7% of the far port in both builds), dv/unit/far (passes, forced
       batches)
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
       proved by k-induction at four entries, with reserve changes)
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

Faults found in simulation
==========================

The faults below were found by top-level tests, or by reading the RTL,
after the NT buffer was built. Each is listed with its fix and the tests
that cover it.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A fill displaces dirty NT entry E, which keeps its old address until
       its data is read out. A lookup of the incoming subsector in that
       window (a full write from another port, or the second piece of a
       WRAP burst) finds no match and places a second copy in another
       entry. One copy is later written back over the other, or a read
       fills stale far data.
     - Data corruption
     - A leaving entry also matches the subsector that will take it, so the
       lookup finds it busy and replays. The end of a read-out drops no
       match, because the fill that takes the entry still pins it. A
       checker assertion fails any fill of a subsector already held.
     - dv/tests/gk_test_o4_nt_pin.sv (passes),
       dv/tests/gk_test_rc6_maint_complete.sv (large build passes),
       dv/tests/gk_test_exact_random.sv (known issue)
   * - T2
     - The first piece of a burst displaces an NT entry of its own sector,
       which writes the sector's hint temporal. The second piece, one cycle
       behind, read the hint before that write and is placed in the NT
       buffer, where a sequential order installs the sector.
     - Wrong placement
     - The hint is checked again at T5 against a history of the slice's
       last six writes and the displacement write still waiting.
     - dv/tests/gk_test_exact_random.sv (known issue, not yet rerun), tag
       bank unit test (large build passes)
   * - T3
     - A lookup that wants an NT fill finds another subsector of its sector
       in the LRU entry. Its visit of that entry blocked the grant of the
       same entry, and the candidate never moved, so the lookup replayed
       forever.
     - Hang
     - Only an entry taken by a visit in the same cycle is withheld from a
       fill.
     - dv/tests/gk_test_exact_random.sv (small build, seed 77: the hang
       was traced to this case, the fix is not yet rerun)
   * - T4
     - A two-bit error in the state word of an empty way, found by any
       lookup of the set. The way became valid with every subsector
       poisoned and was charged to nobody, so a later invalidate or
       eviction of it took its partition's occupancy below zero. The
       capacity unit saturated the count at zero and hid the fault.
     - Wrong count
     - The identity word carries a present bit and the state word a copy
       of the partition ID. A lost state word poisons a present way and
       leaves an empty one empty, with no charge or drop, and a lost
       identity word drops the partition named by the state word. The
       count no longer saturates, and the capacity checker compares each
       count with a shadow count and fails a count below zero.
     - Tag bank unit test, case ecc_empty_way (fails on the earlier RTL,
       passes), dv/tests/gk_test_tag_ue_clean.sv, _dirty and _both
       (pass)
   * - T5
     - Two NT fills in consecutive cycles displace entries whose sectors
       map to one hint slice while eviction updates of that bank hold the
       slice's write port. The second displacement replaced the first in
       the slice's one-entry holding register, so the first sector's hint
       stayed non-temporal and its later misses kept going to the NT
       buffer.
     - Wrong placement
     - The slice holds four displacements and reports room while it holds
       at most two. The NT buffer withholds a valid candidate from every
       fill while a slice lacks room. An eviction update of the same
       table entry replaces a held displacement, because it is newer.
     - NT buffer unit test case hint_burst (passes; with the one-entry
       register it failed with 10 of 24 hints lost), checker assertions in
       gk_tag_hint_chk and gk_nt_buffer_chk
   * - T6
     - With one request outstanding, the first piece of a burst to an
       absent sector replays to remove a buffered subsector of the sector
       from the NT buffer first, and the later pieces chain behind it. A chained piece
       in T6 still claims the victim way, so the replay sees that way busy
       and installs the sector in another way (large build, seed 77, set
       200: way 13 instead of 10), or finds no candidate in a one-way
       partition and fills the NT buffer (seed 79, set 203), where the
       sequential model places it in the way.
     - Wrong placement
     - Busy ways stay candidates for victim choice. A miss whose chosen way
       is busy replays and chooses again once the way is free, and never
       goes to another way or the NT buffer because of it. A lookup that
       chains or replays claims no way. A way whose main-array fill has not
       been issued to far memory is the one exception and is no candidate
       (interface specification, Busy victim ways).
     - dv/tests/gk_test_exact_random.sv (seeds 77 and 79 pass in both
       builds), tag bank unit test (busy victim case, passes in both
       builds), dv/tests/gk_test_nt_all_busy.sv and
       dv/tests/gk_test_corner_evict_filling.sv (expectations changed to
       the waiting rule)

Faults found after the first top-level runs
===========================================

The faults below were found by reading the RTL and the specification
against the requirements after every unit ran at the top level.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Partitions 1 to 15 hold every tracker entry as shared entries, and
       a commit raises partition 0's reserve from 0 to 4. The pool gave
       partition 0's port a reserve token at once, and the loaded piece
       was presented with no free entry and held the port's request queue,
       so pieces of other partitions behind it waited too. Shared tokens
       still held at other ports loaded pieces that could take the
       released entries first. The specification gave no bound until every
       entry held above the new reserves had been released.
     - Isolation
     - No token is given beyond the unclaimed entries, so a loaded piece
       always has an entry. While the unclaimed entries do not cover every
       unmet reserve, the pool gives no shared token, withdraws those held
       and gives one reserve token per cycle. The bound is counted from the
       commit and waits for at most as many releases above reserve as the
       raise.
     - Tracker unit test (commit case), make formal (bound with reserve
       changes), tracker checker assertions in every top-level test
   * - R2
     - Partition 15 reserves every pool entry but one (PART_RESERVE 125 in
       the large build) and stays idle, so the shared part is one entry.
       The port given the shared token after the commit kept it while
       idle, and a single read of partition 0 at any other port never got
       a token. In the small build (PART_RESERVE 29 for partition 7) reads
       at the two ports in turn were answered until the token rested at
       the port that was not used next.
     - Hang
     - A port that wants a partition whose reserve token it neither holds
       nor is given waits for a shared token. While a port waits, shared
       tokens go only to ports that want one, and when no shared room is
       left the tokens of the other ports are withdrawn at the next edge.
       The specification bounds the wait for a shared token.
     - Tracker unit test (shared_one case, fails on the earlier RTL), make
       formal (shared-token progress), tracker checker assertion
       a_shared_progress, dv/tests/gk_test_reserve_shared_one.sv (fails
       on the earlier RTL in both builds, passes)

Review of the area and timing restructuring
===========================================

The restructured plan was reviewed before it was complete in the RTL, by a
reviewer who had no part in it and read only the requirements and the
changed plan: payload tables in two-port RAMs read a cycle ahead, per-ID
order by a link to the previous burst of the ID, shared NT buffer
comparators with a side table for leaving entries, capacity approval
against registered rooms with a parallel rule over the banks, and the near
routing table in a two-port RAM behind an R intake register. Each finding
is listed with its state in this version. D9 was found later by a top-level
run of the restructured NT buffer, and D10 by tracing the wait for a busy
victim way through the tag bank and the tracker's replay order.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Four bank arbiters allocate tracker entries in one cycle, and a
       single two-port payload RAM takes one write per cycle, so three
       payloads are lost, or allocation falls to one per cycle and the
       64-byte all-hit target is missed.
     - Data corruption or target miss
     - One payload RAM per slave port, each as deep as the tracker. An
       entry is allocated by one port, so each RAM takes at most one
       write per cycle, and the entry's port number chooses the RAM on a
       read. Only woken heads and replays read the payload, one per cycle
       for all banks, so a single read port per RAM is enough.
     - Tracker unit test in three configurations (address, tag, beats and
       partition of every reissued lookup), same_set_misses and
       exact_random in the small build (pass). The large-build top-level
       runs were not made on this version.
   * - D2
     - Two banks take near sequence numbers on one near port in one cycle.
       A routing table written when the number is taken would need two
       writes per cycle.
     - Data corruption
     - The routing entry is written when the read enters the near AR
       register, one per port and cycle, and read when a beat is taken,
       which AXI allows only after the AR handshake.
     - perf_bandwidth, random_traffic, l2_fill_deadlock (pass)
   * - D3
     - Back-to-back beats of one read update a beat count held in the
       routing RAM, and the second beat reads the count before the first
       beat's update.
     - Data corruption
     - The two-bit beat count per sequence number stays in flops, read and
       written through the R ID only.
     - perf_bandwidth, critical_first, random_traffic (pass)
   * - D4
     - A burst waits on a link to the previous burst of its ID, and that
       burst's entry is freed and reused by a younger burst before the
       waiter sees it finish, so the ID never returns data again.
     - Hang
     - A finishing burst broadcasts its entry number, and every burst
       linked to it clears its wait in that cycle. No burst polls its
       link's entry.
     - make formal (port send and return order), port unit test,
       o2_same_id_partitions (pass)
   * - D5
     - Same-ID reads in two partition queues fill the reorder buffer with
       pieces of the younger burst, and the older burst's next piece never
       fits.
     - Hang
     - Already in the specification: same-ID reads leave the port in AR
       order.
     - o2_same_id_partitions, rc4_rob_limit (pass)
   * - D6
     - Partition 2 is one sector above its minimum. Two maintenance
       invalidations of its sectors decided at T5 land at T6 in the cycle
       in which another partition's fill is approved against the room
       registered before them, so the fill takes a sector of a partition
       that is then below its minimum.
     - Capacity rule
     - Banks announce every occupancy drop at T5, in the cycle of its
       decision. The unit counts a maintenance drop as a take ahead of
       every request of that cycle and as a grant in the next cycle's
       rooms, and refuses without counting a request from a bank that
       announces a drop in the same cycle. An ECC repair that drops a
       sector is reported later by the error drain, so no take from
       another partition is granted from its decision until the drain has
       reported that drop. Corrected errors hold nothing. An announced
       visit that is then blocked refuses takes from its partition for two
       cycles without dropping a sector.
     - Capacity unit test drop cases and take floor assertion (fail
       before the fix, pass), same-bank announcement cases (fail with the
       unit before the refusal, pass), error drain cases (pass),
       corner_quota_cut, maint_traffic, share_commit, random_traffic
       (pass)
   * - D7
     - A probe hit on an NT buffer entry in T3 or T4 while another bank's
       fill is given the same entry as its replacement, so the probe's
       access and the fill meet on one slot.
     - Data corruption
     - Entries matched by a lookup at T5 and taken by maintenance are
       excluded from the candidate, and a leaving entry keeps matching its
       old subsector. The T3 and T4 window was not traced in the RTL for
       this review.
     - o4_nt_pin, nt_refill_displace, nt_traffic (pass), which make
       hundreds of displacements under concurrency
   * - D8
     - The R intake and slave port output registers add two cycles to the
       hit loop, and two near ports can offer one slave port two beats in
       one cycle, which the reviewer's crossbar estimate puts at 87.5% of
       upstream bandwidth for 64-byte reads.
     - Target miss
     - None needed at the measured figures. The loop is covered by the
       reorder buffers, and the two near ports are steered to different
       slave ports by the near scheduler's destination choice.
     - perf_bandwidth (96.8% and 97.3% large, 99.9% and 99.8% small)
   * - D9
     - A WRAP write wraps inside one beat of an absent NT subsector. Its
       first piece fills an NT entry and pins it, and its wrapped piece
       replays as a write hit. A whole-cache clean's NT walk waits on the
       pinned entry, and when the fill ends the walk's visit in bank 0 and
       the write hit in the entry's own bank reach T5 in the same cycle.
       Neither sees the other. The visit reads the entry out before the
       hit's data arrives and then clears its dirty bit, so the wrapped
       bytes are lost when the entry is displaced as clean
       (rc6_maint_complete, large build, seed 55).
     - Data corruption
     - A visit treats an entry as busy while another bank's lookup in T5
       has matched it, as replacement already does, and retries it. Hits
       from other banks in every cycle would then keep a walk visit
       waiting without end, so a walk visit that could act and takes
       nothing holds its entry. No lookup, fill or other visit takes a
       held entry, and the walk takes it at its first retry after the
       accesses already on it have ended. The hold lapses after 32 cycles
       without a walk visit, and a checker assertion fails a walk that
       returns to an entry after its hold has lapsed.
     - dv/tests/gk_test_nt_clean_hit_race.sv (3 subsectors lose the 18
       wrapped bytes in the small build before the fix, passes after it),
       NT buffer unit test (visit_race, and visit_starve, in which another
       bank takes the entry whenever it reads free and the walk must take
       it at its first retry after the write in flight is done, in eight
       rounds with retries every 4 to 11 cycles, and a hold that the walk
       leaves must lapse after 32 cycles; on the previous version all
       eight visits starve for the 1,000 cycles of the case). With the
       hold, nt_clean_hit_race, rc6_maint_complete, o4_nt_pin,
       nt_refill_displace and nt_traffic (seed 81) pass in both builds,
       and in the small build the walk takes 21, 28 and 26 held entries in
       the first three (NT figures). rc6_maint_complete (passes in both
       builds, seed 55), corner_quota_cut (small build, seed 302, which lost
       the wrapped bytes of a WRAP write under a quota-cut flush on the
       previous version and passes on this one; that the fix alone cures
       it has not been checked)
   * - D10
     - Partition 6 is confined to one way of a set. Miss B finds that way
       busy with the fill of A and waits for a record release of the set.
       When the fill ends, B is woken and reaches T4 a few cycles later,
       but miss C of the same set arrives from a port in that window,
       finds the way free and places in it, so B waits again. With a new
       miss arriving at every release, or with write hits to A keeping a
       record on the way at each of B's passes, B never completes.
     - Hang
     - Each bank holds one victim lock and a waiting bit per tracker
       entry. A miss that waits, for a busy way or behind a stale view,
       takes the free lock or sets its bit, and the holder's last decision
       hands the lock to the next waiting entry after its own in rotating
       order. No other lookup streams from, dispatches on or places into
       the locked way, the holder keeps that way while it stays in the
       chosen class, and a miss of the holder's set one cycle ahead of it
       waits instead of asking for approval, so the holder's view is never
       stale from a port install. No entry holds the lock twice while
       another waits, which bounds every waiter (interface specification,
       Busy victim ways). Maintenance, tag errors, capacity refusals,
       buffered subsectors and a dispatch queue held by the fill engine
       stay outside the bound, as the specification states.
     - Tag bank unit test (victim_lock with four waiting misses of one set
       and three more arriving, lock_rows with six misses in three rows,
       lock_yield, lock_keeps_way, decisions checked against the bench's model), tag
       bank checker assertions a_lock_exclusive, a_handoff_order,
       a_waiter_has_holder, a_turn_bound, a_wait_bound, a_wait_leaves_lock
       and a_lock_held_until_decided in every run. In the small build
       wait_bounds, same_set_misses, b2b_victims, rc3_victim_order,
       o3_read_hit_evict, worked_sequences, random_traffic, exact_random,
       nt_all_busy, corner_evict_filling, maint_traffic and cap_drop_race
       pass with the hand-off, and every other small-build run of the list
       passes or fails only as its listed known issue. In the large build
       the same runs pass except exact_random and maint_traffic, which
       were not run there. The longest wait in wait_bounds rose from 1,460
       to 2,626 cycles in the large build (bound 12,220) and fell from
       1,294 to 1,233 in the small build (bound 6,016).

Review of the tracker and fill engine table organisation
========================================================

The table organisations that were to bring the request tracker and the
fill and eviction engine to their cell budgets were read before their RTL
was written, by a reviewer who had no part in them, against the
specification and the RTL of the time. For each restructured table the
reviewer worked a payload written and read in one cycle, back-to-back
reads of one entry and a replay while its entry is rewritten, and also a
chain whose head leaves, a full table, a reset in mid-operation and the
read-hit latency path. The RAM wrapper returns the old word when one
address is written and read in one cycle. The slave port, tag bank and NT
buffer were not restructured and were not part of this review.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Dirty Y.3 (sector Y in bank 2) is evicted and its write-back record
       waits for a write batch. A full write puts new data for Y.3 in an NT
       entry, and an NT walk visit through bank 0 (or an NT fill in bank 0
       that displaces the entry) creates a second record of Y.3. With the
       record compare limited to the head of the record's own bank, the
       second record gets no link, its far write overtakes the first, and
       far memory ends with the older data.
     - Data corruption
     - The link of a new record is found against every live tail record,
       whatever its bank. Bank selection is kept only for the far read
       holds, where the compared set carries the bank bits.
     - Fill unit test ntx (main-array and NT write-backs of one
       subsector, the NT ones through banks 0 and 1 while the sector is in
       bank 2) and the fill engine checker's one-tail assertion, which a
       planted missing NT link fails (applied to a copy)
   * - A2
     - Two NT fills in banks 0 and 1 displace dirty Y.3 and Y.7 in
       consecutive cycles. The second record's compare was registered
       before the first record became live, so both records are tails of
       Y, and a later record of Y.3 links to Y.7 only and can reach far
       memory before the older record of Y.3.
     - Data corruption
     - The link is resolved in the cycle after allocation, from a
       registered copy of the new record's sector compared with every live
       tail record, and the record's far write waits until then. A checker
       assertion allows at most one tail record per sector.
     - Fill unit tests tight (record allocated behind a live record of its
       sector, read-out in the first cycle after the write, reads of one
       record in consecutive cycles) and waw, and the one-tail assertion in
       every run
   * - A3
     - A write-around is popped into one buffer in the same cycle in which
       a read-out takes another. Both write far-write fields, and a
       two-port RAM takes one write per cycle, so one buffer's far write
       uses the other's address.
     - Data corruption
     - No fix needed in this version, because the buffer table was not
       moved to RAMs. The rule stands for that change: read-out buffers
       keep their far-write fields apart from the fills, so every table
       RAM takes at most one write per cycle.
     - Not applicable until the buffer table is restructured
   * - A4
     - The fill engine's modules add up to about 194,000 generic cells in
       the small build. With every saving the plan expected, about 133,000
       remain against the budget of 100,000, and the data store,
       forwarding, data slots and reports have no plan.
     - Area
     - Not fixed. The record table was restructured (one link per record,
       payload in a RAM), which took the small engine from 203,744 to
       188,681 generic cells. The excess is listed among the known issues.
     - ``make area`` (generic cells, hierarchy kept)
   * - A5
     - The tracker changes save about 24,000 generic cells in the large
       build and 4,000 in the small build, which leaves both far above
       120,000 and 40,000.
     - Area
     - Not fixed. The tracker was split into kept modules (the largest is
       an entry group of 24,856 generic cells in the large build) and its
       entries were narrowed. The suggested link from the T3 sector search
       was not built, and the excess is listed among the known issues.
     - ``make area`` and the tracker's share of ``make synth``

Review of the second table organisation
=======================================

The new table organisations of the slave port, the tag bank, the NT buffer,
the request tracker and the fill and eviction engine were read before their
RTL was written, by a reviewer who had no part in them, against the
specification and the RTL of the time, and each plan's cell savings were
recomputed against the unit's budget. For the tag bank
the reviewer worked a row pushed and found in one cycle, lookups of one row
at distances one to four behind a row write, a replay whose row is
rewritten, a repair and a soft error between two reads, a full row queue, a
reset in mid-operation and the read-hit path. For the slave port the
reviewer worked a candidate word written and read in one cycle,
back-to-back sends of one queue, the tail sent while a new piece joins,
entry reuse after a piece ends, the write side's join, a full piece table, a
reset in mid-operation, the read-hit path and the all-hit R rate. For the NT
buffer the reviewer worked probes of all four banks against entries and
leaving entries of other banks, a grant of the entry being read, a kept
replacement candidate, a walk visit that meets a grant of its entry, a full
buffer and a reset in mid-operation, and found no fault. For the request
tracker the reviewer worked a sector tail found at T3 and carried to T6
against every decision in between, back-to-back chains of one sector, a
chain whose head leaves, a tail entry freed and reused, a replaying head
that re-searches, a payload read while its entry is rewritten, the free
entry picks with fewer free entries than ports, a reset in mid-operation
and the read-hit path, and found no fault other than the budget. For the
fill and eviction engine the reviewer worked an allocation and a pick of one
buffer in one cycle, an allocation beside a read-out take, a buffer freed
and reused after its last report, a far read, near write or far write held
while its buffer is rewritten, the copy and fix-up registers, the pending
payload on a macro, a reset in mid-operation and the per-bank search of
every row. Every RAM wrapper returns the old word when one address is
written and read in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A6
     - The tag RAM of the small build at 2,048 sets (512 rows per bank,
       652-bit rows) is restricted to macros at least as deep as the array.
       Only the 2048 x 39 macro qualifies, so each bank takes 17 of them
       (70,567 um^2 with halo) instead of six 256 x 256 macros
       (19,668 um^2), to save a 2:1 mux of about 660 cells.
     - Area
     - The full-depth choice is made only where the bank has 2,048 rows
       (large build).
     - ``GK_TOP=gk_tag_bank bash syn/pnr.sh synth`` (small build, 256 sets), whose tag RAM macros are unchanged
   * - A7
     - With the row queue pushed at the T5 edge, the capacity and NT grants
       reach the queue's staging choice through a priority encoder into the
       queue RAM's read address, and the lookup ready through the queue
       count. Both started at T6 registers before. A T5 lookup is also
       counted twice in the queue count.
     - Timing
     - The staging exclusion and the kept test use the registered match of
       the T5 row against the queued rows whenever T5 holds a lookup, so the
       decision reaches only the write enable and the valid bits. The T6
       push term leaves the queue count.
     - Tag unit case test_queue_full and the unit synthesis slack (``GK_TOP=gk_tag_bank bash syn/synth.sh``)
   * - A8
     - With the first three steps of the plan the large tag bank is about
       51,000 generic cells, about 78,500 ASAP7 cells at the unit's flow
       ratio of 1.54, against 60,000, and about 72,000 with the hint slice
       step. The small build at 256 sets reaches about 38,500 against
       40,000.
     - Area
     - Not fixed. The hint slice stays in flops, because on eight 128 x 64
       register files with one bit of each word used it would take about
       3,720 um^2 of macros per bank, several times the area of the flops.
       The excess of both builds is listed among the known issues.
     - ``GK_TOP=gk_tag_bank bash syn/synth.sh`` and ``make synth``
   * - A9
     - A partition's read queue holds H then M. H is sent and the candidate
       RAM is read for M. In the next cycle M, the tail, is sent while a new
       piece N of the partition is split and becomes the head. The head
       payload register is loaded at one edge from the RAM (M) and from the
       split (N), and with the RAM load last N is sent with M's address.
     - Data corruption
     - The split load wins, and the RAM word loads the register only when
       its queue's head is not sent in that cycle. A checker compares the
       head payload with the table copy of the head entry.
     - Port unit case tables in both builds and the assertion a_head_fields of gk_port_rd_tables_chk in every run
   * - A10
     - A write piece joins its queue when the staging register flushes its
       last chunk, a cycle or more after its last beat, when the split
       already holds the next piece's address. An empty queue also offers
       the piece in that cycle. With the address only in a RAM written at
       the join, the write data and the direct offer have no source, and a
       same-cycle read returns the entry's previous address.
     - Data corruption
     - The piece address travels with the staging register and feeds the
       RAM write, the direct offer and the head payload at the join.
     - Port unit runs random, stress and o2 and the assertions a_head_fields and a_head_done_fields of gk_port_wr_tables_chk
   * - A11
     - With every step of the plan the slave port is about 98,000 ASAP7
       cells in the large build and 93,000 in the small build, against
       60,000 in both (after step 1 alone, about 106,000 and 102,000).
     - Area
     - None within the plan. The excess is listed among the known issues
       with the slot lists and the write side's tables as the largest items
       left.
     - ``GK_TOP=gk_slave_port bash syn/synth.sh`` and ``make synth``
   * - A12
     - With every change of the plan the large tracker keeps about 213,000
       to 227,000 ASAP7 cells against 120,000. A generic synthesis gives the
       whole pool 13,085 cells and the entries 117,760, so the new free-entry
       picks remove at most about 10,000. The small tracker comes to about
       34,000 generic cells, about 40,400 ASAP7 cells, on its budget of
       40,000 with no margin.
     - Area
     - Not fixed. The pick change was built last and its saving was not
       measured, and the excess is listed among the known issues. Central
       decoding of the decision buses was costed and saves nothing.
     - ``GK_TOP=gk_tracker bash syn/synth.sh`` and ``make synth``
   * - A13
     - A search row compared only with its own bank's search needs a 4:1
       select and one compare in place of four compares, about a third
       less, and the OR trees into each bank's busy-way vector stay as they
       are. The step saves about 10,000 generic cells in the large build
       and 4,000 in the small build, against 40,000 to 50,000 and 15,000
       expected.
     - Area
     - The step is kept, since it is exact, and counted at its true saving.
       The OR trees need a different organisation of the busy-way answer.
     - Fill unit runs busy and tight, and the assertion a_search_own_bank
       of the fill engine checker in every run
   * - A14
     - With every step of the plan the fill and eviction engine keeps about
       293,000 ASAP7 cells in the large build against 120,000 and about
       183,000 in the small build against 100,000. Four of the eleven new
       register files (396 um^2 each) hold the 7-bit write-done tags, which
       stay in flops for the far R path, and each removes only a select of
       about 440 cells.
     - Area
     - The write-done tag reads are left as they are, and the excess is
       listed among the known issues with its figure.
     - ``bash syn/area.sh gk_fill_engine`` and ``make synth``
   * - A15
     - Partition 1 keeps 40 read misses outstanding at every slave port
       while far memory holds ARREADY low, so its fills hold 40 data slots
       of the fill and eviction engine. A write hit of partition 2 then
       waits at the head of its bank's dispatch queue with 24 entries and
       8 data slots free, because every buffered pop that needed no far
       read was held once 39 slots held anything but a read-out, and the
       bank's queue and credits stall behind it until far memory answers.
     - Isolation
     - The fill limit counts only fills, write-arounds and entries that
       still wait for the read-out of their own record. Any other buffered
       pop needs only a free entry and data slot. Every slot outside the
       count ends with its own near or NT store write, and a read-out
       still takes the last free slot ahead of a pop, so the read-outs
       that the limit protects still get a slot.
     - reserved_write_hit, both builds, with far ARREADY held and with far
       memory at 150 cycles (fails on the earlier RTL, passes), fill unit
       test held (fails on the earlier RTL, passes), and the checker's
       a_fill_limit assertion in every fill run

Isolation faults in far-memory waits
====================================

The faults below were found by top-level runs of tenants that wait for far
memory beside tenants that do not. Each is listed with its fix and the
tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - Partition X fills the 16 write-back records with evictions of dirty
       data while far memory holds B, and four more of its writes that
       evict dirty data wait in one tag bank's dispatch queue for a record.
       A write hit of partition Y in another set of that bank is never
       dispatched, because the bank's four dispatch places are all held.
     - Isolation, hang
     - Each bank keeps one of its four places for dispatches that can never
       wait for far memory. Fills, write-arounds, dispatches with a
       write-back and dispatches ordered behind one of these form a wait
       class that takes at most three places, counted by wait credits in
       the tag bank, and the bank's sector search classes a dispatch behind
       a queued member of the class.
     - held_dispatch_places, both builds (fails on the earlier RTL,
       passes), fill unit test places, write_hit_far_evict (improved, still
       a known issue for another cause), and the fill queue checker
   * - F2
     - Partition Z has share 0 and its fill waits for the far port while
       partition A keeps it busy. Y's read miss in the same set picks Z's
       way by pseudo-LRU, finds it busy and waits with the bank's victim
       lock, so Y and every waiting miss of the bank wait as long as A's
       stream runs.
     - Isolation, hang
     - A way that holds a main-array fill not yet issued to far memory is
       no candidate for a sector miss. Issuing such a fill ahead of the
       shares was rejected, because it gives a share-0 partition far bytes.
     - victim_share_zero, both builds (fails on the earlier RTL, passes),
       corner_evict_filling pass-over rounds, tag unit test wait-way cases,
       and the tag bank checker's a_victim_not_waiting
   * - F3
     - Small build, shares 12, 8, 6, 4, 2 and 0 on a full cache: about 40%
       of the fills go to the NT buffer and each keeps its tracker entry
       until it is written, so the share-12 partition has a far read
       waiting in only 70% of cycles and gets 34.2% of the far bytes
       against 37.5%. With eight partitions of a reserve of 3 the share-10
       partition gets 24.0% against 26.3%.
     - Performance (shares target)
     - An NT read fill is done at its far issue, and its NT entry stays
       pinned until its data is written. A partition that holds tracker
       entries but has no far read waiting at a quantum renewal still
       gains its quantum, below one quantum, by the same eligibility rule
       as the partitions with work.
     - perf_share small seeds 181, 182 and 183 over 200,000 cycles on a
       full cache (fail on the earlier RTL, pass), far unit test two-idle
       case, NT unit test and fill unit test ntfill

Review of the far-memory isolation changes
==========================================

The three changes above were reviewed by a reviewer who had no part in
them and read only the requirements and the changed specification. Each
finding is listed with its state in this version. R1, R2 and R4 were
checked against the RTL by reading, and the text was corrected where it
had left the point open.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 30 17

   * - ID
     - Failing case
     - Severity
     - Fix or state
     - Covered by
   * - R1
     - Three share-0 read misses in one tag bank wait for tokens while
       another partition keeps the far port busy, take the bank's three
       wait-class places, and a read miss of a partition with a share is
       refused a place for as long as the stream runs.
     - Hang (as read from the text)
     - No fault. A fill leaves its bank's places when it starts to wait for
       far issue (the pending lists of the fill engine), so a fill that
       waits for tokens holds no place. Token buckets now says so.
     - victim_share_zero and perf_share (share-0 fills wait for tokens
       beside every other partition's misses)
   * - R2
     - A full write of the sector that a share-0 fill writes back is
       ordered behind that fill and keeps its new way busy for as long as
       the fill waits for tokens.
     - Hang (as read from the text)
     - No fault, for the reason of R1. The write stays behind the fill only
       while the fill is queued, which its own holds bound (a free
       write-back record, a write-back's far B).
     - dispatch_far_wait, far_stall_traffic
   * - R3
     - A whole-cache clean, or a commit walk after a way mask change,
       visits a way or NT entry that a share-0 fill keeps busy or pinned
       while it waits for tokens, and retries it for as long as other
       partitions keep the far port busy.
     - Hang of maintenance
     - Not fixed. Listed among the known issues of the README. It was
       present before these changes.
     - None
   * - R4
     - An NT read fill is done at its far issue. A temporal miss of another
       subsector of its sector then installs the sector and drops the
       buffered subsector before the fill's data is written.
     - Data corruption (as read from the text)
     - No fault. The install writes back or drops a buffered subsector on a
       pass of its own, and that pass waits while the entry is pinned,
       which a read fill's entry is until its data is written.
     - NT unit test and the fill unit test ntfill, nt_traffic
   * - R5
     - The meeting-points row said that a way with an unissued fill is
       never chosen, while Busy victim ways lets a miss choose a way whose
       fill was dispatched too late for its record search.
     - Documentation
     - The row now says that such a way is passed over once the record
       search sees it.
     - Not applicable
   * - R6
     - The text said that a lock holder is a fill, but a full write that
       evicts no dirty data can hold the lock, and write-around was not
       defined where the wait class lists it.
     - Documentation
     - Both corrected.
     - Not applicable
   * - R7
     - The held-partition gain asks for eligibility, which is defined by the
       cost of a next transfer that a held partition does not have.
     - Documentation
     - The cost of a four-beat transfer is used, as the RTL does.
     - Far unit test two-idle case
   * - R8
     - The performance section gave near memory at 60 cycles for every
       arrangement, and two rows shared one name.
     - Documentation
     - Each arrangement row names its latency where it differs, and the
       equal-reserve row has a name of its own.
     - Not applicable
