==========================================
gk_slc microarchitecture
==========================================

1. Overview
===========

gk_slc is built from the units in the table below. Every unit runs on the
one clock and is reset by the one synchronous, active-low reset. The
external behaviour of the block is specified in the interface
specification; this document describes how the RTL produces it.

=========================== ============================ ==========================================================================
Unit                        Module                       Function
=========================== ============================ ==========================================================================
Slave port (one per port)   gk_slave_port                AXI intake, split into pieces, partition queues, reorder and write buffers
Request tracker             gk_tracker                   Entries, reserves, sector chains, replay, bank arbitration
Tag bank (four)             gk_tag_bank                  Six-stage lookup, decision, row update, pseudo-LRU, hints, SECDED
Capacity unit               gk_capacity                  Occupancy counters, victim classes, approval across banks
Fill and eviction engine    gk_fill_engine               48 buffers, records, fills, merges, read-outs and write-backs
Near scheduler              gk_near_sched, gk_near_port  Near AXI issue, read sequence numbers, response routing
Far scheduler               gk_far_sched                 Far AXI issue, token buckets, deficit round robin, batching
Registers                   gk_regs                      APB4 register file, counters, error log and interrupt
Response merge              gk_rsp_mux                   Near and fill data into each port's reorder buffer
=========================== ============================ ==========================================================================

The common library (rtl/lib) holds the RAM wrappers gk_ram_1rw and
gk_ram_1r1w, the FIFO, the round-robin, weighted round-robin and priority
encoders, and the SECDED encoder and decoder. A RAM wrapper keeps an array
of up to 4,096 bits in flops and builds a larger one from ASAP7 macros in
synthesis.

2. Request path
===============

2.1 Stages
----------

A read hit passes the registers below. The cycle in which the slave AR
handshake takes place is cycle 0, and the near AR is presented in cycle 8.

===== ============================= =====================================================
Edge  Register                      Work in the cycle before it
===== ============================= =====================================================
E0    AR intake FIFO                AR handshake
E1    Port candidate register       Split into a piece, partition arbitration
E2    Tracker lookup register (T1)  Allocation, bank arbitration
E3    Tag RAM output (T2)           Tag RAM read, pseudo-LRU read
E4    T3                            SECDED decode, tracker and record searches issued
E5    T4                            Tag compare, victim choice, forwarding
E6    T5                            Decision, capacity approval, credit spend
E7    T6                            Dispatch, decision to the tracker, row update queued
E8    Near AR register              Near port arbitration (an empty queue is bypassed)
===== ============================= =====================================================

The tracker's lookup register is the T1 register of the bank, so the bank
drives the tag RAM address straight from it.

2.2 Slave port
--------------

Each AXI burst is split into pieces, one per cycle, at subsector
boundaries and where a WRAP burst wraps. Addresses therefore only increase
inside a piece. AXI forbids an INCR burst from crossing 4 KiB, so every
piece of a burst belongs to one sector.

Read pieces wait in one linked list per partition, threaded through a
64-entry piece table. A weighted round robin over the partitions picks the
piece sent to the tracker. A partition is eligible when its head piece's
burst has no older burst of the same ID still sending, its alloc_ok bit is
set, and it has reorder space. The reorder buffer holds 128 slots of 64
bytes. Free slots are found by a priority encoder at one per cycle and
staged four deep, so a piece of up to four blocks can be sent in one
cycle. Returned beats are written by piece tag and beat number. A
sequencer returns one 32-byte R beat per cycle and starts a burst only
when its first piece has all its data, so bursts are never interleaved.
Same-ID order is kept by a dependency vector per burst, taken when the
burst enters and cleared as older bursts finish.

Write pieces take one of 32 write buffer slots of 256 bytes at their first
W beat. Beats to the same 32-byte chunk merge in a staging register, and
a chunk is written whole into one half of a 64-byte row, so the buffer
RAMs need no write mask. A chunk is never revisited inside a piece because
pieces end at wrap points. A piece joins its partition's list once its last
chunk is written. B is returned in AW order per ID once every piece of the
burst has completed.

2.3 Tracker and bank arbitration
--------------------------------

A tracker entry is allocated when the tracker accepts a piece and freed
when the piece is done. The tracker holds the entries less the two entry
numbers kept for maintenance. A partition may allocate while it holds
fewer entries than its reserve, or while the shared part of the pool has a
free entry. The alloc_ok bits only steer the ports' partition choice; the
tracker itself refuses a piece whose partition cannot allocate. Each bank
arbiter rotates over woken chain heads, due replays and new port pieces,
and takes port pieces round robin over the ports. A port piece that wins
goes straight into the bank's lookup register, which is T1.

2.4 Sector chains and ownership
-------------------------------

The pieces to one sector form a chain in the order of their T5 decisions.
The head of the chain owns the sector. At T5 a lookup that is not a head
and finds a chain joins it. A read hit that finds no chain streams. Any
other lookup becomes the owner, and its ownership ends when its T6
dispatch is made. The next entry of the chain is then woken and looks up
again. A refused lookup keeps the head and replays.

Data that is still moving after ownership ends is guarded by the records
of the fill and eviction engine. A record covers one subsector of one way
from dispatch until its near write is acknowledged, or until its read-out
has returned. A lookup whose hit subsector is covered by a record replays
until the record ends, and a way with any record is never chosen as a
victim. A write-back record keyed by sector and subsector holds far reads
and far writes of that subsector until its far write is acknowledged.

2.5 Searches and forwarding
---------------------------

At T3 each bank sends the sector of its lookup to the tracker and the set
and subsector to the fill and eviction engine. Each answers from registers
in the next cycle, counting every event presented before the search was
issued. The bank forwards its own younger events: the decisions and
dispatches of the older lookups that were in T4 to T6 when the search was
issued, held in two shadow stages after T6. The same forwarding covers the
tag row and the pseudo-LRU bits of the set. The row used at T5 reflects
every update decided before the lookup: the RAM read is combined with the
newest queued row of the set, and every row update of the set made after
that read is forwarded, so a lookup never writes a row from an older copy.

2.6 Dispatch credits
--------------------

The near scheduler and the fill and eviction engine keep a queue per bank,
eight and four entries deep. A bank spends a credit at T5 and gets it back
when the receiver pops the entry, so a T6 dispatch is never refused. A
lookup that finds no credit replays.

3. Near memory
==============

Each near port numbers its reads as they enter, read hits first in bank
order and then read-outs. The number is the AR ID, and a table indexed by
it routes each returned beat to its slave port or fill buffer. A bitmap of
returned reads and a head pointer track the oldest read not yet returned.
A near write takes the next number when it enters and is issued only after
the head pointer has reached it, so every read that entered before it has
returned its data. This covers a read hit followed by an eviction of its
way, and a read-out followed by the refill of the same location. W beats
are passed only after their AW has been issued. When one dispatch creates
both a read-out and a near write of the same location, the fill and
eviction engine presents the read-out first.

4. Maintenance
==============

The maintenance engine runs one walker per bank. Each walker visits every
(set, way) of its bank once per operation and keeps up to eight visits in
flight. A visit enters the bank as an internal lookup beside the tracker's
lookups, as the set-poison clear does. At T5 the bank answers retry when
the way is busy, and otherwise cleans, invalidates or clean-invalidates the
way through the normal T6 row update. A clean sends a write-back-only
dispatch to the fill and eviction engine under a maintenance entry number,
charged to the way's partition, and the tracker ignores completions of
those numbers. The commit walk clean-invalidates a way outside its
partition's way mask or of a partition above its maximum. When every
walker has finished, the engine waits until the fill and eviction engine
has taken every queued dispatch, takes a snapshot of its live write-back
records and completes the operation when all of them have ended.

5. Far memory
=============

5.1 Pending fills and buffers
-----------------------------

A fill leaves its bank's dispatch queue once no live write-back record
still has a far write of its subsector outstanding, and waits in the
pending-fill table without a buffer. The table has one row per tracker entry, so it never fills and a
fill that waits for tokens blocks neither its bank's queue nor the fills
of other partitions. Rows are threaded into one list per partition, oldest
first. The fields of a row are kept in a two-port RAM, and the set,
subsector and way in flops, so a waiting fill keeps its way busy in the
record search like a fill buffer. A fill takes a table entry and a data
slot in the cycle after the far scheduler grants its partition.

The fill and eviction engine has 64 table entries and 48 data slots of
256 bytes. The entry number is the far ARID, the near write ID and the
read-out ID. A data slot is released when the last beat of its near write,
or of its far write for a read-out, has left the store. The entry stays
until the write is acknowledged and its reports are sent, so it keeps
guarding the way. Fills may hold at most 40 data slots.

With far memory at 150 cycles a fill holds its slot for about 150 cycles
of far latency, 4 beats of data, and about 10 cycles from the near write
request to its last data beat, about 170 cycles in all. The 40 slots of
the fills then carry 40 x 256 / 170 = 60 bytes per cycle, or 94 % of the
far port. Before the early release a slot was held until the near write
was acknowledged, about 60 cycles more with near memory at 60 cycles, and
the far port was 69 % used. The entries left after the data slots are
released cover the near write latency of about 17 fills.

5.2 Regulation
--------------

The far scheduler grants one transfer per cycle, a fill in a read batch
or a write-back in a write batch, to one partition. Each partition has a
token bucket and a deficit counter. The share registers, their sum SUM,
the cost 4 x SUM of a transfer and the cap 64 x SUM pass through two
register stages, so every rate of a commit takes effect in the same
cycle, two cycles after the commit. A commit keeps every bucket and every
deficit counter, and a bucket above the new cap is cut to it in the next
cycle. In each cycle a bucket gains its share, is cut to the cap, and pays
the cost if its partition is granted, with a floor of zero.

The candidates are the partitions with work in the batch's direction
whose bucket holds the cost. When none of them has tokens, or in a forced
write batch, the candidates are all partitions with work. A candidate
whose deficit holds 4 beats is funded, and the funded candidates are
granted in round-robin order, each grant taking 4 beats from the deficit.
When no candidate is funded, every candidate gains its quantum in one
cycle without a grant. The quantum is the share shifted left by 0, 1 or
2, so that the largest candidate quantum covers one transfer. A share-0
candidate is funded only when every candidate has share 0, and those
candidates then gain 4 beats each.

A fill is granted only when the engine can place it in the next cycle:
fewer than 40 data slots held by fills counting the placement still to
come, and at least three free table entries and data slots. Write-backs
that are ready are counted per partition, and a write grant picks one of
the granted partition's ready write-backs.

5.3 Batching
------------

Reads are issued as 4-beat WRAP bursts from the critical beat, and the
beat number of each returned beat is rebuilt from the start beat. A write
batch starts when 8 or more write-backs wait, when no read waits, when a
batch is forced, or when a write-back has waited 511 cycles. It ends when
no write-back waits, or when fewer than 2 wait and a partition with a
read waiting has tokens. The age limit keeps maintenance completion live
under a steady read stream. A batch is forced, and ignores tokens, while
write-backs hold 8 or more data slots or a fill waits at its bank's queue
behind a write-back record.

6. Sizes
========

The sizes of the main queues and tables are listed below.

================================= ======== ==========================================
Structure                         Entries  Note
================================= ======== ==========================================
Read pieces per port              64       Tags of the reorder buffer
Read bursts per port              32
Reorder slots per port            128      64 bytes each, 4 reserved per partition
Write buffer slots per port       32       256 bytes each, 1 reserved per partition
Write bursts per port             16
Tracker entries                   126, 30  Large and small build, two numbers kept for maintenance
Near hit queue per bank           8        Credits of the bank
Fill engine queue per bank        4        Credits of the bank
Near read numbers per port        256      At most 192 outstanding
Far read and write queues         8 each
Pending-fill table                128, 32  One row per tracker entry
Fill engine table entries         64       48 data slots of 256 bytes
================================= ======== ==========================================
