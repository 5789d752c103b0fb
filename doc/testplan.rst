==============================
gurkha-slc Top-Level Test Plan
==============================

.. sectnum::

Testbench
=========

The top-level testbench drives the slave ports with one AXI4 master agent
per port, answers the near and far ports with memory models of configurable
latency, backpressure, reordering and error injection, and programs the
block through an APB4 master. Expected values come from the transaction-level
reference model over DPI, which is written from the interface specification.
In exact mode one request is outstanding and the model predicts every hit,
miss, victim, write-back and counter. The next request is sent only after
every near write of the last one has been acknowledged, so that the
transfers seen belong to one request. Every fill of an earlier request has
then been issued, so no way is passed over for an unissued fill, and a miss
whose victim way is busy waits for it. Exact-mode placement therefore does
not depend on when fills are issued or end. In concurrent mode the model checks
every returned byte against the values that the ordering rules allow, and a
whole-cache clean ends the test with a comparison of far memory against the
model's image.

Tests are listed in dv/tests/list.txt with their build and fixed seed, and
dv/run_tests.sh builds each build once and runs them. A test passes when
its log ends with GK_RESULT PASS. Performance tests print their figures as
GK_FIGURE lines, with the target and whether it was met. A check that may
fail for a known reason prints GK_CHECK FAIL and its label when it fails.
A test that fails for a known reason stays in the list, and each check that
fails in it is entered in dv/tests/known_issues.txt by test, build, seed
(or any), label and reason. dv/run_tests.sh reports a failed run as KNOWN
only when the test ended with its own GK_RESULT FAIL line and every error
that it counted is a labelled check entered there. Any other error, an
assertion, a watchdog, a time-out or a crash fails the run, and a row that
cannot be parsed or has no reason fails the setup.

Random tests switch the partition of each port by the LRU-stack model of
task switching in "Sector Cache Design and Performance", Section 2.2, with
exponentially distributed quanta of 64 requests on average.

Checks under invalidation and errors
====================================

The reference model cannot follow an invalidate or a far error under
concurrent traffic, so maint_traffic checks those parts with a scoreboard of
its own. Sectors whose tag is 2000 or more are volatile. They never reach
the model, and every far error is armed on them. A read of a volatile byte,
and of any byte while an invalidate outside the volatile sectors runs, must
return either its far-memory value at the last quiescent point or a value
written to it since. RUSER 1 is accepted only on a subsector that a far
error or a poisoned far line could have reached, SLVERR on R only with
RUSER 1, and SLVERR on B only for a write to such a subsector.

Each phase ends at a quiescent point. Far errors are disarmed, a
whole-cache clean compares far memory with the model when no invalidate ran
in the phase, and a whole-cache clean-invalidate leaves far memory as the
only copy. The counters are then checked against the rules of the
specification that hold without the model, as listed below.

=============================== ==========================================================================
Counter or status               Check at the quiescent point
=============================== ==========================================================================
CNT_HITS + CNT_MISSES           Equals the pieces of the bursts sent in the phase, per partition
CNT_FAR_RD, summed              Equals 64 bytes per far R beat in the phase
CNT_FAR_WR, summed              Equals 64 bytes per far W beat in the phase
CNT_OCCUPANCY                   At most PART_MAX before the clean-invalidate, 0 after it
CNT_VALID_SUBSECTORS            At most 16 per held sector before the clean-invalidate, 0 after it
INT_STATUS bits 0 to 6          FAR_RD_ERR, FAR_WR_ERR and PART_ERR set exactly when the phase had the event
irq                             High exactly when an enabled status bit is set, low after the clear
=============================== ==========================================================================

After a window with an invalidate, the model is reset and loaded with far
memory and the partition registers, and the scoreboard starts again from
far memory. The last phase runs no such invalidate, so the final image is
compared with the model.

Tests
=====

The table below lists every test in dv/tests/list.txt, the requirement or
rule of the specification that it checks, and the builds it runs in.

.. list-table::
   :header-rows: 1
   :widths: 24 20 9 47

   * - Requirement or specification rule
     - Test
     - Build
     - What it checks
   * - Registers, identification and one access per port
     - smoke
     - large, small
     - ID, BUILD, SETS and CAPACITY values, one write and read back on
       every slave port
   * - Reset and initialization (walk, INIT_BUSY limit)
     - init_walk
     - large, small
     - No READY and no master transfer while INIT_BUSY reads 1, INIT_BUSY
       clear within the walk plus 8 cycles, APB served during the walk, and
       a read presented in the first cycle after reset completes on every
       port. The first cycle after reset is the one that ends at the second
       rising edge that samples rst_n high, because AXI lets a master raise
       VALID at the first such edge at the earliest. The test checks that
       ARVALID is high at that edge on every port
   * - Reset and initialization (reset under traffic)
     - reset_traffic
     - large, small
     - Two resets at random points of random traffic, outputs low during
       reset, no READY before the walk ends, INIT_BUSY limit, a write and a
       read presented in the first cycle after each reset (AWVALID and
       ARVALID checked at that edge) accepted only after the walk and
       completed with the data that the model gives from far memory, final
       image after traffic
   * - Register access rules (no transfer completes in reset)
     - apb_reset
     - large, small
     - Twelve resets of 1, 2 and 5 cycles cut random traffic. A STATUS read
       or an INT_ENABLE write enters its setup phase at the first edge that
       samples rst_n low, or at the first edge that samples it high. PREADY
       must be low at every access edge inside reset, and the held transfer
       must complete within 16 cycles after reset without PSLVERR. A STATUS
       read must return 0x00000001, and the written INT_ENABLE value must
       read back. A transfer that starts in the first cycle after reset
       must complete with no wait state. Traffic data is checked against
       the model. The run ends with a reset without traffic, so its counter
       check starts from an empty cache
   * - Outcome of a piece, sector order
     - read_hit_miss
     - large, small
     - Sector miss, hit and subsector miss predicted exactly by the model,
       data seen across ports
   * - Eviction, write-back of dirty subsectors only
     - victim_clean_dirty
     - large, small
     - A clean victim leaves with no far write, a dirty victim writes back
       only its dirty subsectors, every far write against the model
   * - Pieces, full and partial writes
     - partial_full_write
     - large, small
     - Partial writes to absent subsectors fetch and merge, full writes do
       not fetch, narrow beats that cover a subsector count as full
   * - Critical beat first
     - critical_first
     - large
     - Far fetch starts at the 64-byte beat requested, for reads and partial
       writes
   * - Transfers at the slave ports, pieces
     - burst_types
     - large, small
     - INCR, WRAP and FIXED of every size, unaligned starts and a 128-beat
       burst, against the model
   * - Every read returns the last data written, final image
     - random_traffic
     - large, small
     - Four seeds of random bursts on every port with backpressure,
       reordering memories, partition switching and bad partition IDs, data
       and responses against the model, final image after a full clean
   * - Maintenance under traffic, quota commits, far errors, counters
     - maint_traffic
     - large, small
     - Every maintenance operation in every scope, a quota cut with a
       partition flush, far read and write errors and single-bit tag RAM
       errors, started at random times under random traffic; data,
       responses, counters and interrupts at quiescent points (see the
       section above) and the final image
   * - Corner case: an eviction while another subsector of the same sector
       is filling
     - corner_evict_filling
     - large, small
     - In a one-way partition, a sector miss arrives 5 to 125 cycles after
       the far read of a subsector of the only resident sector, while that
       fill is in flight. The miss waits for the busy way, then evicts the
       resident sector, whose dirty subsector is written back after the
       near B of the fill. No clean subsector is written back, and every
       subsector reads back correctly. In three more rounds another
       partition holds the fill limit with 40 far reads in flight, so the
       fill of the resident sector is not issued, and a full write of a
       new sector of the set follows the fill's AR by 40, 80 or 120
       cycles. The test checks that the limit was held from the write's AW
       to its B. The write must pass over the way and go to the NT buffer,
       the dirty subsector must not be written back, the fill must later
       be written to the way, and the three subsectors must read back as
       hits with no far read
   * - Corner case: a partial write to an absent subsector racing a read
       of it
     - corner_partial_race
     - large, small
     - The write and the read are issued within two cycles of each other
       on two ports, in absent and present sectors. Exactly one far read
       serves both, the read returns all or none of the written bytes, and
       a later read sees the merged data
   * - Corner case: a quota cut with a partition flush under traffic
     - corner_quota_cut
     - large, small
     - A commit cuts the maximum and way mask of a partition holding dirty
       sectors, and the partition is flushed, while every port reads and
       writes. Occupancy stays within the new maximum, COMMIT_STATUS is as
       the model predicts, and no dirty data is lost in the final image
   * - Corner case: an uncorrectable tag error on a dirty sector, review L4
     - none at the top level
     - 
     - Tag RAM error injection is not available at the top level. The tag
       bank unit test injects double errors
   * - Corner case: a dirty buffered subsector evicted while its sector
       refills into the main array
     - nt_refill_displace, l3_nt_displace_write, rc2_hint_recover
     - large, small
     - A dirty NT entry is displaced while its sector refills into the main
       array, and a full write displaces a dirty entry. The installation
       writes back the buffered subsector first. Reads return the written
       data and the final image matches the model
   * - Sector miss whose chosen way is busy
     - nt_all_busy, tag bank unit test
     - large, small
     - A miss in a one-way partition while the fill of that way is in flight
       waits for the way and then evicts the filled sector, which returns
       through the NT buffer. Hit and miss counts follow the placement rule
       and the final image matches. The unit test issues the miss at every
       distance from 1 to 12 cycles and checks that it never goes to the
       NT buffer
   * - Victim way with a fill not yet issued to far memory
     - tag bank unit test (wait_way, wait_distance, random pass with fill
       waits), fill unit test
     - large, small
     - The bench's record stand-in issues each main-array fill a set time
       after its dispatch. A miss whose pseudo-LRU victim holds an unissued
       subsector fill places in another way of its partition at once. In a
       one-way partition a miss at every distance from 1 to 12 cycles
       behind an unissued install either waits for the lookup ahead or goes
       to the NT buffer, and never places in the way. The fill unit test
       checks every search's wait ways against its own list of main-array
       fills dispatched and not yet read from far memory
   * - Misses of one set racing for a busy way, review D10
     - tag bank unit test (victim_lock, lock_rows, lock_yield,
       lock_keeps_way), wait_bounds
     - large, small
     - In a one-way partition four misses wait on one set and three more
       arrive. The first to wait holds the lock, the others set their
       waiting bits, and each placement hands the lock to the next waiting
       entry in rotating entry order. Six misses wait in three rows at
       once, and a miss waits behind the holder right after it in its set.
       In a four-way partition a read hit beside the locked way moves the
       pseudo-LRU choice, and the holder still places in its locked way.
       Decisions and arrays are checked against the bench's model, and the
       checker asserts that no other lookup acts on a locked way, that the
       lock passes in order and that no waiter passes the wait bound of
       the specification. The checker also follows every waiting miss from
       its first waiting decision to the decision that ends its wait, and
       fails when another tracker entry begins a second turn with the lock
       in that time, which the rotating order rules out however many new
       misses wait. At the top level, wait_bounds checks every waiting miss
       against the bound
   * - Memory errors, poison, partition ID out of range, interrupt
     - errors
     - large, small
     - Far read error on one beat of a fill, poisoned reads until a full
       write, poison from far memory, write-back with poison, SLVERR for a
       partition outside the build, INT_STATUS and irq
   * - Worked sequences in a one-way partition
     - worked_sequences
     - large, small
     - Miss counts of (ab)^n and (a^n b)^n against the non-temporal rows of
       the documents
   * - Read-hit latency
     - perf_latency
     - large, small
     - At most 8 cycles from the AR handshake to the near AR, on every port
       and bank
   * - All-hit bandwidth, review B2 and B3
     - perf_bandwidth
     - large, small
     - Four ports (two in the small build) reading hits of 64 and 256 bytes
       spread over 256 sectors at random sets, near memory at 60 cycles
       never stalling, at least 90% of the upstream read bandwidth. The
       same 256-byte reads to one sector are reported beside them, with
       no target
   * - Isolation
     - perf_isolation
     - large, small
     - Partition 0 with a minimum of a quarter of capacity and 16 reserved
       trackers (4 of 32 in the small build) reads a working set in a quarter
       of the ways of 64 sets while every other partition streams sector
       misses into the same sets, far memory at 150 cycles. Hit rate within
       2 points of the solo run and p99 read latency at most 1.3 times solo,
       each arrangement against its own solo run. One run measures
       partition 0 alone on port 0, then partition 0 on every port beside
       miss streams that keep every port within the upstream limit of read
       bursts (2 reads in flight per miss partition and port in the large
       build, 4 in the small build). A second run (large build) measures
       the shared ports with 4 reads per miss partition and port, above
       that limit, where the p99 check is a known issue
   * - Bandwidth sharing and far utilization, review B4
     - perf_share
     - large, small
     - Six partitions with shares of 12, 8, 6, 4, 2 and 0 stream two-fill
       read misses, near memory at 60 cycles and far memory at 150 cycles.
       Far bytes per partition within 3% of its share over 200,000 cycles,
       far port at least 90% busy, then the same with two partitions idle,
       and the far byte counters equal to the far-memory model's count per
       partition. The error is taken relative to the share, as
       abs(f - s) / s, where f is the partition's fraction of all far bytes
       in the window and s its share divided by the sum of the active
       shares. The share-0 partition must get no far byte in the window.
       In the small build each read takes a new sector in a random set,
       the sets dealt once per round from a shuffled deck, and the window
       starts when the occupancy counters show every way valid
       (+GK_FRESH +GK_FULL). The large build, and a small-build run of
       40,000 cycles, measure after a warm-up of 5,000 cycles from reset,
       with each partition coming back to its own 4,096 sectors, so the
       cache never fills. A longer run measures the large build over 1,024
       sets once they are full
   * - Bandwidth sharing with equal reserves
     - perf_share (+GK_ARRANGEMENT=eight)
     - small
     - Eight partitions with shares of 1, 4, 5, 5, 10, 3, 5 and 5 and a
       reserve of 3 each keep 3, 9, 11, 11, 20, 7, 11 and 11 reads of 64
       bytes in flight, each at the start of a random subsector of a new
       sector and sent to a random port with fewer than 48 reads
       outstanding, near memory at 10 cycles and far memory at 150 cycles.
       Far bytes per partition within 3% of its share over 200,000 cycles
       after a warm-up of 4,000 cycles, as above. A longer run repeats it
       with reserves of 1, 3, 3, 3, 6, 2, 3 and 3 (+GK_RESERVES)
   * - Review O1: a refused lookup keeps its chain place
     - o1_replay_order
     - large, small
     - Same-ID writes to one subsector, the first refused for lack of a
       write-back record, are performed in AW order
   * - Review O2, S1: same-ID order across partition queues
     - o2_same_id_partitions
     - large, small
     - Same-ID reads and writes of one port in different partitions leave
       and complete in AXI order
   * - Review O3: read hit, then an eviction of its way
     - o3_read_hit_evict
     - large, small
     - With the near model completing writes ahead of reads, the hit
       returns the old sector's data
   * - Review O4, M1: NT hit racing a displacement
     - o4_nt_pin
     - large, small
     - Hits and displacements meet on one NT entry, and the final image
       matches the model
   * - Review O5: maintenance on a sector that is never idle
     - o5_maint_busy_sector
     - large
     - Clean and clean-invalidate complete while one sector is accessed
       every 32 cycles
   * - Review L1, M3: same-set lookups
     - l1_same_set
     - large
     - A write hit and a same-set read at distances 1 to 8, then the
       eviction, with the written data in far memory
   * - Review L2, B5: fill deadlock at quota
     - l2_fill_deadlock
     - large, small
     - Miss streams over dirty sectors of partitions at their maximum
       complete, with the watchdog armed
   * - Review L3: dirty NT entry displaced by a write
     - l3_nt_displace_write
     - large, small
     - The displaced entry reaches far memory with its data
   * - Review L5, S6: maintenance completion
     - rc6_maint_complete
     - large, small
     - Every write answered before MAINT_CMD is in far memory when the
       operation completes, with other ports writing meanwhile
   * - Review S2: hint recovery
     - rc2_hint_recover
     - large
     - A sector pushed out of the NT buffer turns temporal again
   * - Review S3: victim classes
     - rc3_victim_order
     - large, small
     - Victim choice under minima and maxima, predicted exactly by the
       model
   * - Review S4: reorder reserve
     - rc4_rob_reserve
     - large, small
     - A partition completes a hit through its reserved reorder space while
       another fills the shared part
   * - Review S4: reorder reserve within the upstream limit
     - rc4_rob_limit
     - large, small
     - As rc4_rob_reserve, with the shared part filled by 256-byte hits so
       that the port holds no more read bursts and pieces than the upstream
       limit
   * - Blocking at a shared port: reserved pieces beside another
       partition's waiting fills
     - reserved_write_hit
     - large, small
     - Partition 2, with a reserve of two tracker entries, presents a
       64-byte read hit and a 32-byte write hit of its sector together at
       port 0, first on the idle block and then while partition 1 keeps 40
       read misses of 256 bytes in flight at every slave port, within the
       upstream limit. Near memory answers in 4 cycles. One seed holds far
       ARREADY low for 5,000 cycles with far memory at 30 cycles, and the
       other lets far memory answer in 150 cycles. Every loaded write hit
       must complete within its solo latency plus the reserved-tracker
       bound with no write of another partition at the port (54 cycles in
       the large build and 30 in the small build) plus 8 cycles for one
       fill write ahead of it at the near port. The loaded and solo
       latencies of both hits are reported, and all read data is checked
       against the model
   * - Token buckets: a reserved write hit behind a request of its tag
       bank that waits for far memory
     - dispatch_far_wait
     - large, small
     - Partition 2, with a reserve of two tracker entries, holds one sector
       in set 1064, and partition 1 holds dirty sectors in every way of set
       1000 in the same bank. A 32-byte write hit of partition 2 at port 0
       is timed first on the idle block. With GK_CASE=limit, far memory
       holds ARREADY low while partition 1 keeps 44 single-subsector read
       misses in flight, spread evenly over the ports, so that its fills
       take the 40 buffers of the fill limit. Partition 1 then writes a new
       sector of set 1000 in full at the last port, evicting dirty data.
       With GK_CASE=raw, far memory holds B while partition 1 makes that
       write, so its victim's write-back waits without a B, and partition 1
       then reads the written-back subsector, whose far read must wait for
       that B. Partition 2's write hit follows 300 cycles later. Near
       memory answers in 4 cycles and far memory in GK_FAR_LATENCY cycles
       (30, and 150 for one limit seed). The write hit must complete within
       its solo latency plus the reserved-tracker bound with no write of
       another partition at the port (54 cycles in the large build and 30
       in the small build), both beside the waiting fills or write-back
       alone and behind partition 1's waiting request. Far memory keeps its
       hold for 5,000 cycles, and the write hit's latency is then reported
       beside its solo figure. The refill must not be issued before the B,
       and every subsector written is read back and checked against the
       model
   * - Token buckets: a write hit while its tag bank's dispatches wait
       for write-back records
     - held_dispatch_places
     - large, small
     - Partition 2, with a reserve of two tracker entries, holds one sector
       in set 1064, and partition 1 holds dirty sectors in every way of set
       1000 in the same bank. A 32-byte write hit of partition 2 at port 0
       is timed first on the idle block. Far memory then holds B, and
       partition 1 presents GK_WRITES full 256-byte writes to new sectors
       of set 1000 (24, and 19 for one seed) at the ports other than port
       0, each with an ID of its own and each evicting dirty data. After
       1,000 cycles the 16 write-back records must be live, shown by 16 of
       the writes done and 16 far write-backs waiting for B, and the other
       writes must be waiting. Partition 2's write hit then follows. Near memory
       answers in 4 cycles and far memory in 30. The write hit must
       complete within its solo latency plus the reserved-tracker bound
       with no write of another partition at the port (54 cycles in the
       large build and 30 in the small build) while far memory keeps its
       hold for 5,000 cycles. Its latency and the cycle of its near write
       are reported, and every sector written is read back and checked
       against the model, as is the final image after a full clean
   * - Token buckets: write hits beside a stream of dirty evictions
     - write_hit_far_evict
     - large, small
     - Partition 1 holds dirty sectors in every way of eight sets of bank
       0 (1000 to 1028), and partition 2, with a reserve of two tracker
       entries, holds one sector in set 1064. A 32-byte write hit of
       partition 2 at port 0 is timed first on the idle block. Partition 1
       then keeps 8 full 256-byte writes to new sectors of the eight sets
       in flight at each port other than port 0, so that every write
       evicts dirty data. After 3,000 cycles, partition 2 presents the
       write hit every 150 to 250 cycles for 20,000 cycles, one at a time. Near memory
       answers in 4 cycles and far memory in 150. Every write hit must
       complete within its solo latency plus the reserved-tracker bound
       with no write of another partition at the port, plus 32 cycles for
       four dispatches of the bank ahead of it at near memory, each with a
       four-beat write and a four-beat read-out. The solo, median and worst
       latencies are reported, and the final image after a full clean is
       checked against the model
   * - Data order and meeting points with far memory stalled (refill
       after a write-back, write-backs of one subsector, fill limit)
     - far_stall_traffic
     - large, small
     - Random reads, partial and full writes on every port, with
       partition switching, reserves of 8, 4, 2 and 1 entries (4, 2, 1
       and 1 in the small build), one partition that fills only the NT
       buffer, a two-way mask, a minimum and a small maximum, committed
       while the first traffic starts. Small
       working sets give frequent dirty victims, and some requests go to
       subsectors written lately or whose write-back far memory holds.
       Far memory passes through windows of 200 to 3,000 cycles that hold
       ARREADY low, hold every B and the commit of its data, do both, or
       answer in 400 to 1,500 cycles, with gaps of 100 to 1,500 cycles.
       Data and responses are checked against the model and the final
       image after a full clean. From the far-port log, every far read
       must follow the B of each write-back of its subsector whose AW came
       first, two write-backs of one subsector that overlap must share an
       AXI ID, and no more than 40 far reads may be in flight. The run
       fails unless 40 far reads were in flight at some time and a refill
       followed a held B. The watchdog allows the longest window plus
       20,000 cycles without a response
   * - Review S5: sector held until the near write ends
     - rc5_hold_until_ack
     - large
     - Reads and writes of a subsector whose partial write is still on its
       way to near memory
   * - Review D9: NT write hit meeting the clean's NT walk
     - nt_clean_hit_race
     - large, small
     - WRAP writes whose wrapped pieces hit NT entries pinned by their own
       fills while a whole-cache clean waits on those entries, with the
       final image checked
   * - Narrow bursts under maintenance
     - narrow_bursts
     - large, small
     - INCR and FIXED bursts of every size and length 1 to 16, and WRAP
       bursts of lengths 2 to 16, to absent, clean, dirty and mixed
       subsectors, racing a range clean, a clean-invalidate and a read from
       another port, with the data and the final image checked
   * - NT buffer displacement under full concurrency
     - nt_traffic
     - large, small
     - Bypass partitions with a maximum of 0 beside stream and random
       partitions, cleans and resets under traffic. Bypass reads of sectors
       read once per round are added until the round's NT fills exceed the
       64 entries and its bypass writes together, so every round shows
       clean displacements, which are derived from the far port and must be
       positive in each round
   * - A partition below its minimum never loses a sector to another
       partition's fill
     - cap_drop_race
     - large, small
     - In each round, started from reset, partition A one or two sectors
       above its minimum, with dirty sectors in every way of eight sets,
       while a clean-invalidate of A (by range or by partition) runs beside
       a stream of partition B's read misses into those sets. B's far write
       bytes count the A sectors that its fills evicted, which must not
       exceed the margin, A's count the maintenance drops, and the
       occupancy must equal the sectors less both. Counter snapshots taken
       throughout must never show A below its minimum before the command,
       below its minimum less the drops during the walk, or falling below
       its minimum after completion. A drop and an approval in one cycle
       cannot be told apart from a drop just after the approval at the
       ports or in the snapshots, so that race is not observed. The small
       build runs four rounds, and each large-build seed runs one (range
       scope with a margin of 1, partition scope with a margin of 2)
   * - Victim class of a partition above its maximum, commit walk
     - commit_over_max
     - large, small
     - Partition A fills every way of eight sets at the top of the set range
       with dirty sectors, and a commit sets its minimum and maximum to half
       of that. Partition B then streams read misses of new sectors into
       those sets from every port while the commit walk runs. B's far write
       bytes count the A sectors that its fills evicted and A's count the
       sectors that the walk removed. A's occupancy must equal what it held
       less both, lie at or below its new maximum after the walk, and B may
       evict no more than A's excess. The run fails if B evicted none,
       because the case was then not reached. Data, counters in any order
       and the final image are checked
   * - Capacity approval beside a corrected tag error
     - ce_approval
     - large, small
     - A read of bank 0 finds a corrected error in its row while partition
       B's miss in bank 1, sent 0 to 5 cycles later, must take a way of
       partition A. Each case runs twice on sets with the same history,
       with and without the error, with memories at fixed latencies that
       never stall. B's far read must follow its AR by the same number of
       cycles in both, because only an uncorrectable error holds
       approvals. ERR_CE_COUNT confirms every injected error
   * - Progress of misses waiting for busy victim ways, and of maintenance
       on a pinned NT entry
     - wait_bounds
     - large, small
     - Misses from every port to one set, a third of them partial writes,
       each complete within T_p + N x (2 far + 2 near latencies + 48)
       cycles, where N is the number of requests outstanding at the block.
       A clean or clean-invalidate of a dirty NT entry that every port reads
       back to back completes within 2 x (SETS x WAYS / 4 + 640) + 32 N +
       the near read and far write latencies + 32 cycles, writes the entry
       back exactly once, and no read waits longer than that bound. The
       reads stop at the bound, so a late walk is reported with the cycles
       it took once they stopped. In a third part every port streams read
       misses of new sectors into three sets of one bank, two thirds from a
       partition confined to way 0 and the rest from one confined to the
       other ways, with tags whose hint entries are all distinct so that
       none goes to the NT buffer. A second small-build seed makes every
       third request a full write of another subsector of the port's last
       sector in way 0, so that writes meet the locked way and victims are
       dirty, and only the reads are held to the bound. At least three
       misses of the bank must be seen waiting at once, and each read must
       complete within the specification's wait bound n x 2 x (B + 64 + 8N)
       plus T_p and one fill time. At the ports n is taken as the requests
       of the bank whose lifetimes overlap the read's, N as the requests
       that the ports may keep outstanding, and B as the far read, near read
       and near write latencies plus eight beats, 16N cycles of queueing and
       64 cycles of pipeline, all upper bounds. The large build runs the
       parts as separate seeds, and the small build runs the third part as
       seeds of their own. The longest read and the number of younger reads
       of its set that completed before it are reported, because n grows
       with every miss that waits, so the bound is met even by a read that
       younger reads of its set pass one after another. What tells the
       hand-off apart is the tag bank checker's rule that no other tracker
       entry holds the lock twice while one miss waits, checked on every
       waiting miss of every run. Mutant M44, which frees the lock at the
       holder's last decision for whichever waiting miss reaches T5 first,
       meets the bound and fails that rule
   * - Tracker reserves, a shared part smaller than the slave ports
     - reserve_shared_one
     - large, small
     - A commit sets the reserve of the last partition, which stays idle,
       to TRACKERS.POOL less one, and COMMIT_STATUS must read 1. Single
       reads of the other partitions then go to the ports in ascending,
       descending and three shuffled orders and in sixteen random draws,
       one at a time on an idle block, in pairs of a sector miss and a hit
       of one subsector. Each read must be answered within T_p of the reset
       weights plus 8 cycles, the far and near latencies of 100 and 60
       cycles and 64 cycles (676 cycles in the large build, 360 in the
       small), with data, far and near transfers and hit and miss counts
       checked against the model. A read that is not answered ends the run.
       +GK_SHARED=n leaves n shared entries instead of one
   * - Reserved-tracker bound for a read of several blocks beside
       single-block loads
     - reserved_wide_read
     - large, small
     - Partitions 1 to 3 each hold four subsectors in sets with bit 0 set,
       and partition 0 holds one in a set with bit 0 clear, each written by
       one 256-byte write. A commit sets partition 0's reserve to 4. With
       near memory at 4 cycles and far memory at 30, partitions 1 to 3
       present read hits of their subsectors at port 0 in turn, one AR a
       cycle with an ID each and at most 44 outstanding. Most are 32-byte
       reads, and every eighth is a 64-byte read from offset 32 of a
       64-byte block, so it covers two blocks. 200 cycles later partition
       0 presents one 256-byte read hit at port 0 (ID 5), and the stream
       goes on until 3,000 cycles after that AR. In the large build the
       near AR of the read must come within T_p + 24 cycles of its AR
       handshake (468 at the reset weights), with T_p computed from the
       build and the PART_WEIGHT registers. In the small build, whose one
       near port carries the stream too, the read must be answered while
       the stream runs. Data is checked against the model
   * - Busy victim ways and token buckets: a miss in a set where a
       share-0 partition's fill waits for far memory
     - victim_share_zero
     - large, small
     - Near memory answers in 10 cycles and far memory in 300. PART_SHARE
       is 8 for partition A, 2 for Y, 1 for B and 0 for Z and every other
       partition, PART_RESERVE is half of TRACKERS.POOL for A and 4 for Y,
       and the commit must be accepted. A keeps 40 read misses of 256 bytes
       to new sectors, each in a set of its own, in flight at every slave
       port. 3,000 cycles later Z reads 32 bytes of a new sector of set
       1028 at port 0, and Z's fill must not have been issued when Y's AR
       is taken. 200 cycles later B installs a sector in each other way of
       the set by full writes at port 0, one at a time, and Y, which owns
       no way of the set, then reads 32 bytes of a new sector of it. The
       pseudo-LRU, computed by the test from the specification's rules,
       then points at Z's way. Z's sector and each install must be in the
       ways that it gives, and Y's sector in the way that it gives among
       the candidates without Z's way. Y's far read must come before Z's
       far read, because Z is served only while no eligible partition has
       work. Y's R beat must come while A's stream runs, with every port
       still holding at least 38 of A's reads and A's far reads still
       issued, within the specification's wait bound for busy victim ways
       with n = 1 plus T_p and Y's own fill. B is the floor of 255 cycles,
       because no candidate way is busy, and Y's own fill is taken as the
       far latency plus 48 four-beat far transfers, so the bound is 4,222
       cycles in the large build and 2,626 in the small build. The stream
       then stops, a late read is reported with the cycles it took after
       the stop, and all read data is checked against the model.
       GK_CASE=one gives Z a share of 1. Z's fill must then be issued
       before Y's AR, Y's sector must go to Z's way and its far read must
       follow the near B of Z's fill. B is then the same fill time as Y's
       own, so the bound is 4,696 and 3,100 cycles. +GK_OBSERVE=n keeps the
       stream running up to n cycles after Y's AR

Coverage
========

Every top-level run of make test is built with Verilator line and user
coverage and writes its own coverage data file, so make coverage merges the
runs of both builds without simulating again. The figures count the
procedural lines and the decision arms (both arms of every if, every case
item and both arms of every conditional operator) of the RTL, merged over
instances and builds. The bound checkers and the testbench are left out, and
every other exclusion is listed with its reason in
dv/coverage/exclusions.txt. The targets are 90% of lines and 90% of decision
arms.

The cover points below are covergroups in dv/tb/gk_coverage.sv, sampled
inside the design. Every bin must be hit by at least one run.

=================== =====================================================================
Covergroup          Bins
=================== =====================================================================
cg_lookup           State that a slave lookup meets at T5 (sector miss, subsector absent,
                    clean, dirty, poisoned or busy, NT buffer hit, chained behind an
                    owner, poisoned set), crossed with read and write
cg_decision         Every decision kind (stream, dispatch, chain, replay) in every bank
cg_replay           Every replay reason (resource, in flight, capacity) in every bank
cg_victim           Victim class of a sector miss (invalid way, partition above its
                    maximum, own, other above its minimum, own at its maximum, none)
cg_nt               NT fill, read hit, write hit, clean and dirty displacement, and a
                    fill held off by a pinned candidate
cg_maint            Every maintenance operation in every scope, and the commit walk,
                    started within 256 cycles of a slave handshake
cg_error            Every tag error kind of the error log, far read and write errors,
                    and a partition ID out of range
cg_reset            Reset asserted within 256 cycles of a slave handshake, and an AR or
                    AW presented in the first cycle after reset (sampled at the second
                    rising edge with rst_n high)
cg_regulator        Far grants for reads and writes with and without tokens, and a
                    forced write batch
=================== =====================================================================

Gate-level checks
=================

make gates synthesizes every module that gk_slc instantiates, in the small
build with 256 sets, through the OpenROAD flow with syn/config.mk, and runs
two checks on each synthesis netlist (1_2_yosys.v). dv/gates/units.txt
lists the units with the parameters of their instances in gk_slc, and the
run fails before any synthesis when gk_slc instantiates a module that the
list lacks. The tag bank is synthesized once for each value of BANK,
because its four instances differ in that parameter. The whole block does
not synthesize in reasonable time on the 8-core machine, so the netlists
are made unit by unit, two at a time, and the top-level tests use all of
them together. make gates is not part of CI.

Reset from X
------------

The testbench dv/gates/gk_gates_reset_tb.v runs one netlist in Icarus
Verilog with the ASAP7 standard-cell Verilog models of the flow's platform
directory, read where they lie, and the project's own macro models in
dv/unit/lib/asap7. Every flop and macro output starts at X. The instance,
the input drive and the output checks are written from the netlist's port
declarations. rst_n is held low for one rising edge, the shortest reset
that the specification allows. Every control output listed for the unit in
dv/gates/units.txt must then be 0 or 1 at every falling edge for 1,200
cycles, which covers the 1,024 cycles of the initialization walk. A field
that qualifies a transfer is checked only while the transfer's valid is 1,
because it comes from a payload register without reset. Where the valid is
a vector, each lane of the field is checked with its own valid bit. The
run is made twice, once with every input at 0 and once with every input
other than the clock and reset drawn from $random after each edge. The
macro contents start random, as in the macro models, and not at X. A
unit's reset check runs while the next unit is synthesized.

Random inputs can break the protocol of a unit's neighbour. An answer that
names a request by its tag or buffer makes the unit read that request's
fields, which are written only when the request is made, so a random tag
reads a payload register that was never written. The inputs below are
therefore held at 0 in the random run too, and units.txt gives the reason
above each unit. The paths behind them are exercised by the top-level
tests only.

============== ==================================================== ===========================================
Unit           Inputs held at 0                                     Field read for a request never made
============== ==================================================== ===========================================
gk_slave_port  rsp_valid, wdone_valid                               Piece slot, burst and partition
gk_fill_engine frr_valid, fb_valid, nb_valid, ntb_valid, nrr_valid  Buffer operation, near location, subsector
gk_fill_engine fq_grant_valid                                       Link of the partition's waiting fill list
gk_nt_buffer   take_valid                                           Entry owner
============== ==================================================== ===========================================

The far scheduler grants a read only to a partition whose fq_rd_work bit
is set, so a random grant pops an empty list. A take is held because the
tag bank takes a hit only on a valid entry that its probe matched, and
never in the cycle in which its own fill is granted. The NT buffer's maint_busy is read from read address registers
without reset, and the tag bank uses it only together with maint_valid, so
it is checked as a field of maint_valid.

Top-level tests
---------------

The top-level testbench is built once with Verilator in the small build
with 256 sets (GK_PNR_SETS), with every unit's netlist and the macro models
in place of the units' RTL files. The units' bound checkers and the cover
points are left out because they read signals inside the units, and under
GK_GATES the testbench top also drops its tag and hint array access. The
worked_sequences test therefore reports its hint table comparison as not
run.

Verilator is not given the ASAP7 Verilog cell models, because a build with
them was stopped after 83 minutes. Yosys first flattens each netlist onto
the logic functions that the ASAP7 liberty files (RVT, typical corner)
give its cells, and writes it out as assignments and flops. The flattened
netlist goes through constant folding, merging of identical gates and
removal of unused ones, and nothing else. A cell without a function in the
liberty files stays undefined, so its netlist fails. The netlist has no
parameters, so the parameter overrides on the units' instances in gk_slc
are waived (PINNOTFOUND), and the units list gives the values with which
each unit is synthesized, equal to those overrides. A unit with one
netlist per value of a parameter gets a wrapper with its own module header
that selects the netlist of each instance by that value. Given unit names,
dv/gates/run.sh checks only those units and builds the top level with
their netlists alone.

The tests worked_sequences (exact mode, in which the reference model
predicts every hit, miss and victim) and random_traffic (concurrent mode,
data and final memory image checked) are run with the small-build seed and
plusargs of dv/tests/list.txt. A test passes when its log ends with
GK_RESULT PASS. A missing tool, model, liberty file, netlist or list entry,
an unparsed line of the units list, a crash and a time-out (30 minutes for
a simulation, 90 minutes for the top-level build) all fail the run.

Results
-------

The results of the last run of make gates on this version are listed
below. Cells are the ASAP7 standard cells of the synthesis netlist, and
macros are counted apart. Reset is the check from X with inputs at 0 and
with random inputs. Both top-level tests passed in one build with all
sixteen netlists (713,743 cells), worked_sequences in 5 s and
random_traffic in 4 s, so they are not repeated per row. The slave port
netlist serves both of its instances.

=================== ======= ====== ============= ===============
Netlist             Cells   Macros Reset, zero   Reset, random
=================== ======= ====== ============= ===============
gk_fill_engine      211,488 45     pass          fail
gk_slave_port       92,222  22     pass          pass
gk_nt_buffer        62,931  22     pass          pass
gk_tracker          46,157  2      pass          pass
gk_tag_bank, BANK 0 46,842  37     pass          pass
gk_tag_bank, BANK 1 46,900  37     pass          pass
gk_tag_bank, BANK 2 46,900  37     pass          pass
gk_tag_bank, BANK 3 46,922  37     pass          pass
gk_far_sched        23,378  0      pass          pass
gk_capacity         7,638   0      pass          pass
gk_maint            3,405   0      pass          pass
gk_rsp_mux          2,480   0      pass          pass
gk_regs             33,763  0      pass          pass
gk_near_sched       34,992  2      pass          pass
gk_nt_route         2,543   0      pass          pass
gk_reg_slice        5,182   0      pass          pass
=================== ======= ====== ============= ===============

The run took 56 minutes on the shared machine. Synthesis and the reset
checks of all units took 1,255 s, two at a time, the flattening 306 s, and
the top-level build 1,817 s, of which Verilator took 604 s and at most
8.0 GiB in one process, and the C++ compile the rest.

The fill engine fails with random inputs because its frr_ready is unknown
from cycle 10 while frr_valid is 0. gk_fill_forward decodes the operation
and port of the buffer that frr_buf names whether a beat is offered or
not, and that buffer's fields were never written. At the top level frr_buf
comes from the far R register slice, whose data register has no reset, so
frr_ready is unknown there too while a copy from a write data buffer runs
before the first far read. Every user of frr_ready takes it together with
frr_valid, so no state becomes unknown, but the check fails as it should.
The run above did not yet hold fq_grant_valid, and its fill engine also
showed unknown outputs from cycle 37 (24,521 unknown values in all). The
random check of the fill engine alone was repeated with fq_grant_valid
held and gave 22 unknown values, and the 20 that the testbench reports are
all frr_ready.
