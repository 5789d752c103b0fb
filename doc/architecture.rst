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
NT buffer                   gk_nt_buffer, gk_nt_route    64 subsector entries, probes, pins, replacement, data store
Near scheduler              gk_near_sched, gk_near_port  Near AXI issue, read sequence numbers, response routing
Far scheduler               gk_far_sched                 Far AXI issue, token buckets, deficit round robin, batching
Registers                   gk_regs                      APB4 register file, counters, error log and interrupt
Response merge              gk_rsp_mux                   Near, fill and NT buffer data into each port's reorder buffer
=========================== ============================ ==========================================================================

The common library (rtl/lib) holds the RAM wrappers gk_ram_1rw and
gk_ram_1r1w, the FIFO, the two-entry register slice, the round-robin,
weighted round-robin and priority encoders, and the SECDED encoder and
decoder. A RAM wrapper keeps an array of up to FLOP_BITS bits (4,096 by
default) in flops and builds a larger one from ASAP7 macros in synthesis.
An instance lowers FLOP_BITS where a smaller table costs fewer cells on a
register-file macro than in flops. A macro-built RAM keeps the last word read in a hold register,
except where its HOLD parameter is 0 because the word is taken only in the
cycle after the read (the tag RAM).

2. Request path
===============

2.1 Stages
----------

A read hit passes the registers below. The cycle in which the slave AR
handshake takes place is cycle 0, and the near AR is presented in cycle 8.

===== ============================= ========================================================
Edge  Register                      Work in the cycle before it
===== ============================= ========================================================
E0    AR intake FIFO                AR handshake (bypassed when the queue is empty)
E1    Port request skid             Split into a piece, partition arbitration
E2    Tracker lookup register (T1)  Bank arbitration, entry number
E3    T2                            Hint table read
E4    Tag RAM output (T3)           Tag RAM, pseudo-LRU and row queue reads
E5    T4                            SECDED decode, row forwarding, tracker and record searches
E6    T5                            Tag compare, victim choice, capacity request
E7    T6                            Capacity approval, decision, credit spend
E8    Near AR register              Dispatch, near port arbitration (an empty queue is bypassed)
===== ============================= ========================================================

An AR that finds the intake queue empty is split in its handshake cycle,
so the piece enters the port's request skid at the end of cycle 0. The
tracker's lookup register is the T1 register of the bank. The tag RAM and
the pseudo-LRU array are addressed from the bank's own T2 register, so
their outputs serve as the T3 row and no copy of the decoded row is held
at T3. The decode and the forwarding of newer rows take the cycle from T3
to T4.

The first piece of a burst is offered to the partition arbiter in the
split cycle only while no burst of the port has a piece left to send, a
condition read from the order unit's registers. The same-ID compare of the
AR against the burst table feeds only the order unit's link and wait
registers, so no AR input reaches the arbiter through it. When another
burst is still sending, the first piece is queued and leaves its queue
once its registered wait allows, one cycle later at the earliest. An idle
port therefore keeps the 8-cycle path above.

2.2 Slave port
--------------

Each AXI burst is split into pieces, one per cycle, at subsector
boundaries and where a WRAP burst wraps. Addresses therefore only increase
inside a piece. AXI forbids an INCR burst from crossing 4 KiB, so every
piece of a burst belongs to one sector.

The first piece is split from the AR inputs in the handshake cycle, so
AxSIZE passes through at most one shift before a compare or an add. The
beats of a piece less one are the inverted byte offset shifted right by
AxSIZE, masked for WRAP by AxLEN, and one compare with the beats left less
one decides whether the burst ends in the piece. The last beat of such a
piece is the aligned offset plus the beats left less one shifted left by
AxSIZE. The window that ends a piece is a byte mask, the subsector for
INCR and AxLEN shifted left by AxSIZE with the beat bits for WRAP, and the
next piece starts at the window base or at the next subsector by the same
mask. These forms rely on the AXI rules that a WRAP burst is aligned to
its size and has 2, 4, 8 or 16 beats, so the split of a burst outside
those rules is undefined.

Read bursts take one of 48 burst entries and their pieces one of 64 piece
entries. The pieces wait in one linked list per partition, threaded
through the piece table. A weighted round robin over the partitions picks the
piece sent to the tracker. A partition is eligible when its head piece's
burst has no older burst of the same ID still sending, the port holds a
tracker token of the partition, and it has reorder space. The reorder
buffer holds 128 slots of 64 bytes. Free slots are found by a priority
encoder at one per cycle and staged four deep, so a piece of up to four
blocks can be sent in one cycle. The stage is not part of eligibility.
Instead, no read piece is sent while any eligible head has fewer staged
slots than blocks, which ends within four cycles and lets a large head
keep its turn against single-block pieces of other partitions. The test
is an OR over the partitions beside the arbiter, so the grant does not
feed it, and the skid keeps the read turn during the wait, so no write
takes it. Each queue head keeps the burst and size
of its piece, and a piece linked behind the tail leaves them in the tail's
entry, so the arbiter reads no piece entry.

The piece table keeps in flops only the bits that select or order an
entry and the fields of the response path: the state bits, the burst and
queue links, the burst number, the first and last block, the received
count and the reorder slots. The fields that are read by one index at a
time sit in three 64-entry RAMs, one per reader, which are placed on
fakeregfile_64x64 macros in synthesis. The candidate and sequencer RAMs
are written at the split, and the slot RAM when the piece is applied.

=============== ======================================= ===========================================
RAM             Fields                                  Read
=============== ======================================= ===========================================
Candidate RAM   Subsector address, first and last block Next head of a queue, when its head is sent
Sequencer RAM   Start offset, beats, size, FIXED flag,  Current piece of the burst that the output
                partition, first block, blocks           sequencer starts, in the start cycle
Slot RAM        Reorder slots of the piece              As the sequencer RAM
=============== ======================================= ===========================================

Each partition queue keeps its head's candidate fields in a register. When
a queued head is sent and another piece is linked behind it, the candidate
RAM is read at the link in that cycle, and its output stands in for the
queue's register in the next cycle, which is the first in which the new
head can be offered. A piece that becomes a head straight from the split
loads the register from the split, and this load takes precedence over a
fetched word in the same cycle. A piece split into an idle port is offered
from the split signals, so no piece waits for a RAM read.

The sequencer RAM is read in the cycle in which a piece is started, and
its word stays on the RAM output until the next start. In the first cycle
of a piece the offset and beat count are taken from the RAM output, and
afterwards from the sequencer's counters. The response side keeps its own
copy of the slots in flops, because a returned beat needs its slot in the
cycle in which it arrives. No RAM is read at an entry written in the same
cycle: a fetched head was split before it was linked, and a started piece
has all its data. A bound checker (gk_port_rd_tables_chk) keeps a copy of
the split fields and compares the fields of every sent and every started
piece with it.

A sent piece takes its staged slots and its partition's reorder space in
the next cycle, so the split and the arbiter never reach those counts in
one cycle. In that cycle the stage count and the space of every partition
seen by the arbiter are already reduced by the size of the piece being
charged, so the arbiter never sees more space than is free. A piece split
in the current cycle is offered at once only if the stage and its
partition's space could take a piece of four blocks, which keeps the
split's size arithmetic off the arbiter's path. A smaller piece that finds
less is queued and offered from its queue by its true size, whatever the
stage. A bound checker (gk_port_rd_stage_chk) asserts that every sent
piece has its slots staged and that no wait for the stage lasts more than
four cycles.

Returned beats are written by piece tag and beat number. A sequencer
returns one 32-byte R beat per cycle and starts a burst only when its first
piece has all its data, so bursts are never interleaved. Each burst holds a
ready bit, set when its current piece has all its data and is either the
burst's last piece or already followed by the next one, and the sequencer's
round robin reads only those bits. A piece becomes ready only by a response
or by the split of its successor, and both events are checked against the
current pieces a cycle later, once the piece state has settled.

Same-ID order is kept by links between bursts. The youngest burst of each
ID holds a tail bit, and a new burst records the tail of its ID and waits
only for that burst, to send until it has sent its last piece and to return
data until it has left. Each burst waited in the same way for the one before
it, so the whole ID stays in order. An error burst has no pieces and counts
as sent from its start, so the send link skips error bursts and follows the
youngest burst of the ID that has pieces. The order unit receives the split
and send events a cycle late, which keeps its per-burst piece counts off
the arbiter's path. A burst can finish sending only in the cycle after one
of those events, so their two burst numbers are held for a cycle and
compared with the links then. Both orders are proved by k-induction on the
order unit at four bursts and any number of IDs (formal/port), and a bound
checker asserts them in every simulation.

W enters through a register slice of two entries, so each W input bit
loads one flop and WREADY comes from registers. WREADY is high only while
the AW intake queue holds more bursts than there are last beats in the
slice, which keeps every W beat behind its AW without looking at the
beat being taken. The slice adds one cycle to the intake of every beat.

Write pieces take one of 32 write buffer slots of 256 bytes at their first
W beat. Beats to the same 32-byte chunk merge in a staging register, and
a chunk is written whole into one half of a 64-byte row, so the buffer
RAMs need no write mask. The chunk's strobes are kept in the same row. A
chunk is never revisited inside a piece because pieces end at wrap points.
A piece joins its partition's list once its last chunk is written, and
each queue head keeps its piece's burst as on the read side. The request
fields of a piece (subsector address, first and last block) are collected
in a register at its last beat and written into a 32-entry candidate RAM
(fakeregfile_32x46) when the piece is done. Each queue keeps its head's
fields in a register and fetches the next head's fields from the RAM when
the head is sent, as on the read side, and a piece offered in the cycle it
is done takes its fields from the collecting register. B is
returned in AW order per ID once every piece of the burst has completed.

Write bursts are ordered by one link per burst, as read bursts are. A
tail bit marks the youngest write burst of each ID, and a new burst
records that tail and holds two wait bits. The send wait clears once the
previous burst has sent every piece and is no longer waiting itself, so
an error burst, which has no pieces, passes the wait on to the burst
behind it. The B wait clears when the previous burst's B is taken. Both
waits are also cleared when the previous burst leaves, so a link never
follows a reused entry. A bound checker (gk_port_wr_order_chk) asserts
both orders in every simulation.

2.3 Port to tracker interface
-----------------------------

The read and the write side of a port each offer the piece chosen by their
weighted round robin, and the port loads one of them per cycle, in turn,
into a two-entry request skid. A piece is loaded only while the skid held
fewer than two pieces at the start of the cycle, so the tracker's take
reaches only the skid pointers and never the partition arbiters. With two
entries a port still loads and the tracker still takes one piece per
cycle.

A port loads a piece only under a token of its partition. The tracker's
pool keeps, per port, a reserve token bit for each partition and one
shared token bit, and it gives tokens from registered counts: the entries
held by each partition, the pieces loaded at the ports and not yet taken,
and the tokens already given. A reserve token of p is given to a port that
wants p (a registered bit from the port) while those counts for p are below
its reserve, and a shared token while the shared part has room, each in
rotating port order. A load spends the partition's reserve token if the
port holds one and the shared token otherwise, and the pool gives a new
token at the same edge if there is room, so a port with room can load
every cycle. A shared token stays at an idle port, so the first piece of a
read after an idle period loads without waiting and the read-hit budget
keeps its 8 cycles. Once the shared part is smaller than the number of
ports, idle ports could hold all of it while another port waits. A port
therefore counts as waiting when it wants a partition whose reserve token
it neither holds nor is given in this cycle. While a port waits, shared
tokens go only to ports that want one, and when no shared room is left the
tokens of the other ports are cleared at the next edge, so the waiting
port can be given one at the edge after. No token is given beyond the
entries that are neither held nor claimed, so every loaded piece finds a
free entry number and the tracker never refuses it.

The pool also sums the claims against the reserves each cycle. When a
commit raises reserves above what the free entries cover, the pool is in
shortfall. It then gives no shared token, clears the shared token bits at
the next edge, and gives at most one reserve token per cycle (to the
lowest port, and on it the lowest partition, that wants one) while an
unclaimed entry is left. The shortfall ends after enough entries held above their reserves
have been released, and the normal issue resumes in the next cycle.

The signals between the port and the tracker start or end at a register as
listed below.

====================== ================ ==============================================
Signal                 Direction        Register
====================== ================ ==============================================
req_* (skid head)      Port to tracker  Starts at the port's skid
want                   Port to tracker  Starts at the port's want register
load_valid, load_part  Port to tracker  Ends at the pool's token and count registers
port_ok                Tracker to port  Starts at the pool's token registers
req_ready              Tracker to port  Ends at the port's skid pointers
====================== ================ ==============================================

A tracker entry is allocated when a bank arbiter takes a port piece and
freed when the piece is done. The tracker holds the entries less the two
entry numbers kept for maintenance. Each bank arbiter alternates between
its picked entry (a woken chain head or a due replay) and port pieces, and
takes port pieces round robin over the ports. A port piece that wins goes
straight into the bank's lookup register, which is T1, with the entry
number picked in port order from the free entries, so a piece on its first
pass never waits for a RAM read.

An entry keeps in flops only what the tracker searches or selects on. The
rest of the piece is written into a payload RAM when the entry is
allocated, and read back only when the entry looks up again. The storage
is listed below.

==================== ================ =========================================
Field                Storage          Read by
==================== ================ =========================================
State and timers     Flops            Decoded entry selects
Successor links      Flops            Bank's registered decision index
Replay links         Flops            Bank's replay list head
Sector               Flops            T3 sector search
Partition            Flops            Completion release, through done_entry
Allocating port      Flops            Internal pick
Payload (57 bits)    RAM per port     Internal pick
==================== ================ =========================================

The payload is the subsector address, partition, AXI tag, first and last
beat, the full flag and the write flag of the piece.

Every slave port writes the payloads of the entries it allocates into its
own gk_ram_1r1w, which is as deep as the tracker, so no RAM takes more
than one write per cycle (design review D1). Each RAM is one 128 x 64
register-file macro in the large build and one 64 x 64 in the small
build, whose 32 x 57 array is below the wrapper's flop limit, so the
instance lowers that limit to 1,024 bits. A
word is written only when its entry is allocated, and an entry is read
only after its first decision has been applied, so a read never meets
the write of its own entry (checker assertion a_payload_read_not_written),
and a replaying or chained entry never has its word rewritten.
Every index bus (allocation, issue, decision, link, wakeup, replay link
and completion) is decoded once into a one-hot vector, so an entry sees
one select bit per event and compares no entry numbers itself.

Woken heads and due replays are picked once per cycle for all banks, by a
round robin over the waiting heads and the four replay lists, with a
round robin over the entries for the heads. The pick reads every payload
RAM at its entry number, and in the next cycle the entry's port selects
the word. The bank takes it into its lookup register at once, or holds it
in a stage register until its arbiter grants it. A bank holds at most one
picked entry, and an entry in flight from the RAM or held in a stage
register is not picked again. The RAM read costs a woken head or a replay
one cycle on its way to T1. A stream release takes its partition from the
bank's T6 register (dec_part, the partition of the decided lookup), so
the partition flops are read only by completions.

The sector compare of an entry leaves out bits 1:0. Those bits are the
bank, every hit is masked with the members of the searching bank, and a
bank's search bus carries only sectors of that bank. The compares with
the registered decision (the forwarded tail and the search forward) keep
the whole sector. Allocation loads an entry's
sector, partition and port through a mux chain over the ports, because
the pool gives every port a different entry.

The tracker is split into the modules listed below. The entries are
instantiated in groups of at most 32 (four groups in the large build, the
last holding 30 entries), because the synthesis flow flattens each entry
into its parent and would otherwise map all entries as one module.

====================== ========================================================
Module                 Contents
====================== ========================================================
gk_tracker             Index decoders, entry groups, pool, idle
gk_tracker_entries     One group of entries
gk_tracker_entry       State, links, timer, sector, partition and port of one entry
gk_tracker_link        Decision registers, release history, sector search and carried tails
gk_tracker_wake        Payload RAMs, wakeup pick, replay lists, stage registers
gk_tracker_lookup      Bank arbiters and lookup registers
gk_tracker_pool        Entry tokens, reserves and free-entry picks
====================== ========================================================

The free entry numbers are held in one register per port, so allocation
never waits for a search of the entries. Each cycle the picks that were
not taken are kept and the rest are refilled from the free entries
outside them, counting the entries freed in that cycle, in the order
lowest, highest, second lowest, second highest. Each is found by a
prefix OR past the ones before it, and a candidate that repeats the one
before it marks the end of the free entries. A port therefore finds a
pick in exactly the cycles in which it would find a free entry among the
entry states.

Each entry compares its sector once per cycle, with the T3 search of its
bank. The search answers whether another entry of the sector is chained
(srch_chain, registered for T4) and also finds the sector's tail, the
chained entry without a successor. The tail is carried beside the bank's
T4, T5 and T6 registers, because the bank does not stall from T3 to T6.
Only a bank's own decisions change the chains of its sectors, so in every
cycle the registered decision of the bank corrects each carried tail of
the same sector: a chain, or a replay of an entry without a successor,
makes that entry the tail, and a stream or a dispatch of the tail leaves
none. In the T6 cycle the carried tail, corrected once more, is registered
with the decision: whether a tail was found and its entry number. It is
then the tail that a search of the entries would find, which the bound
checker asserts for every carried stage (a_carried_found,
a_carried_tail).

The entries apply the registered decision in the next cycle (the link, the
new state and the wakeup of the next entry of a chain that loses its
owner), so the OR over the entries ends at a register and the wakeup
starts at one. Because the entries are then one decision late, the T3
search takes the registered decision of its bank into account: an entry
that it takes out of its chain (a stream or a dispatch) is masked out,
and an entry that it makes the sector's tail is matched from the
register. The release history that wakes in-flight replays is one cycle
longer for the same reason.

A lookup refused for a record that is released between its T3 search and
the cycle in which its decision is applied finds the release in that
history and is woken at once, not after the 255-cycle in-flight timeout.
From a release in its T3 cycle, the path through T4 to T6, the decision
register, the wakeup, the pick and the payload RAM read to T1 takes about
eight cycles. The new lookup must therefore be presented to its bank
within 16 cycles of the release when the bank takes a lookup every cycle
and no other entry or port piece waits for it.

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

Row writes wait in an eight-entry queue that holds at most one entry per
set and is written to the tag RAM in cycles with no lookup at T2. The rows
sit in a gk_ram_1r1w, and the set numbers and valid bits in flops. A
lookup pushes its new row at the end of T5, straight from its decision,
so no stage after T5 holds a whole row. The queue is searched at T2 and
its one read port reads the matching row beside the tag RAM read. In other
cycles the read port stages a queued row in its output register, and a
staged row is written to the tag RAM in the next free cycle. The entry of
the set in T5 is neither staged nor drained while that lookup may push,
whatever it decides, so the decision reaches only the queue's write port
and valid bits.

A decision changes at most one way of its row and the set poison flag.
T6 therefore keeps only that change as a patch: the way number, the new
bits of the way and a flag clear. A younger lookup of the same set applies
the patch in whichever of T3, T4 and T5 it is in while the writer is in
T6, and clears its own error vector, because its copy of the row was
decoded from the same RAM word as the writer's. A lookup that reads the
queue in the cycle of a push gets the older word and applies the patch at
T3. A lookup that reads the queue later gets the new row. The pseudo-LRU
word is small and is still forwarded whole: one written in the T2 cycle of
a lookup of the same set is kept in a T3 forwarding register, and one
written in the T3 cycle is taken into the T4 register.

The patch is exact only if both copies come from the same RAM word. A
lost word that the younger lookup's own read shows when it applies a
patch may have struck after the writer's read, so that lookup is blocked
at T5 as if the error drain were busy, and it reads the row again. It
replays once behind the repair of the same lost word as well. The checker
compares every patched copy with the writer's row (a_patch_exact_t3 to
a_patch_exact_t5).

The large build's tag RAM has 2,048 rows and is built from
fakeram7_2048x39 macros (FULL_DEPTH of gk_ram_1rw), one row of tiles with
no read mux, because the mux of the 256-deep tiles costs about 8,900
generic cells (``bash syn/area.sh gk_tag_bank``) for 4% less macro area.
The small build keeps the cheaper tiles. The queued rows are on
register-file macros in both builds, because in the small build they fit
under the flop limit and would cost about 7,000 cells in flops.

Victim choice at T4 sees the pseudo-LRU bits and the capacity margins as a
sequential order would leave them after the lookup in T5. The T5 lookup's
pseudo-LRU access is forwarded before its capacity approval is known, as if
approved, while T5 itself keeps the bits without it, so a refused lookup
leaves no trace in the array. Its capacity request and the charge of the
lookup in T6 are added to the registered margins in the same way. Charges
of other banks reach the margins one or two cycles later.

Ways with a main-array fill not yet issued to far memory (the wait ways
of the record search) are taken out of the way mask before the class and
pseudo-LRU choice, because such a fill can wait for tokens without limit
and a miss that waited for its way would hold the bank's victim lock as
long. The wait ways are a register output like the busy ways, so the mask
costs one AND gate per way at T4. A lookup ahead that is placing a fill
into a way makes that way busy with a short retry, and the retry finds
the fill in the queue.

Other busy ways are not taken out of the choice, so the way chosen is the
one that the sequential order gives. Busy ways are the record search answer
and the ways claimed by the lookups in T5, T6 and the first shadow stage.
A lookup in T6 claims its ways only if it streamed or dispatched, because
a lookup that chained or replayed writes nothing. When the chosen way is
busy, the lookup asks for no approval and replays at T5. The reason is in
flight when a record holds the way, so the tracker wakes it on a record
release of the set, and a resource replay when only a claim holds it,
because no release may follow. The row of the T5 lookup is not seen at T4,
so when that lookup asked for approval (it may install) or is a
maintenance visit (it may drop a way), a sector miss right behind it in
the same set asks for nothing and replays as well. Its next pass sees the
row through the forwarding paths.

The wait for a busy way needs a lock to be bounded. A waiting miss is
looked up again a few cycles after the record release that wakes it, and a
miss of the same set that reaches T4 first in that window finds the way
free and places in it. Write hits and subsector fills of the sector held
in the way can also keep a record on it at every pass of the waiting miss.
In a partition confined to one way, traffic of either kind to one set
starves the miss. Each bank therefore holds one victim lock register with
the row, the way and the tracker entry of its holder, and one waiting bit
per tracker entry. A port lookup that waits at T5, for a busy victim or
behind a stale view, takes the lock when it is free and otherwise sets its
waiting bit. While the lock is held, the rules below apply.

* A port lookup of the locked row from another entry that hits the locked
  way, or chooses it as its victim, replays instead of streaming,
  dispatching or placing. At T4 the locked way counts as busy for it.
* At T4 the holder's victim within the chosen class is the locked way, so
  accesses to other ways of the set do not move its wait. If the way
  leaves the chosen class (a quota or way-mask change, or its owner at its
  minimum), the pseudo-LRU choice is used and the lock moves to that way.
* The holder ignores the T5 claim of a lookup ahead of it on the locked
  way, because that lookup will replay at T5.
* A port lookup at T4 with the holder at T3 in the same row treats its
  view as stale. It asks for no approval and waits, so the holder's view
  at T4 is never stale from a port install one cycle ahead.
* Maintenance visits, fix-ups and poison clears are not held by the lock.
  A fix-up must not wait, because the fill record that it closes may be
  the one that the holder waits for.

The holder is known at T5 by its entry alone. Its decision ends its turn
when it is anything other than a replay, or a replay while it no longer
wants a way of the main array (it hits, finds its subsector in the NT
buffer or finds the set poisoned). Its replays for a stale view, credits,
capacity or an NT flush keep the lock, and a replay with a fresh victim
moves the lock to the holder's row and victim way. Any other lookup's
decision of that kind clears its waiting bit. At the end of a turn the
lock passes to the first waiting entry after the holder's entry in
rotating order, found by two priority encoders over the waiting bits
(those above the holder's entry, then all of them), and that entry's bit
is cleared. The row and way stay as they were until the new holder's next
pass, which binds its own row and way. A handed-on lock therefore keeps
protecting the old way for a few cycles, and in the usual case of misses
of one set waiting for one way it protects the way for the next holder
across the hand-off. The lock is free only when no waiting bit is set.

Once way V is locked, no lookup of another entry streams from V,
dispatches on V or places into V (checker assertion a_lock_exclusive).
V then stays busy only for the records that were live when it was locked,
which end without waiting for any lookup, for at most one maintenance
clean of its sector per operation, and for the few cycles in which a
lookup already in the pipeline claims it. No lookup but the holder
dispatches a main-array fill on V while it is locked (a_lock_no_new_fill),
so V gains no unissued fill under the lock. It can still hold one that a
lookup decided just before the lock dispatched, and the holder's next pass
then passes over V. The holder is woken by a record
release of its set, by the 7-cycle retry of a resource replay or by the
255-cycle in-flight timeout. The timeout is the only wake of a miss whose
victim was dispatched on by the lookup in the first shadow stage when that
dispatch is a fill still waiting for far memory, because the shadow
dispatch counts as a record and no record of the set may end. A holder handed the lock in another row, or
for another way, is not protected until its first pass, so a turn covers
at most two record lifetimes and two wake-ups, which gives the turn limit
of the specification. Because the hand-off searches forward from the
holder's entry, no entry holds the lock twice while another entry waits,
and a waiter holds it after at most one turn of every other miss that
waits meanwhile. The checker keeps its own copy of the waiting entries
from the T5 decisions and asserts the hand-off order (a_handoff_order),
that the lock is held while any miss waits (a_waiter_has_holder), the
turn limit (a_turn_bound) and each waiter's bound at every turn change
(a_wait_bound). The record lifetime B is not visible in the bank, so the
checker takes it from +GK_WAIT_BUSY (65,536 cycles unless a test sets it)
and counts every tracker entry for N. Turns with a maintenance lookup, a
tag error or a holder replay for capacity, credits or an NT flush fall
outside the specification's conditions and are not timed.

With one request outstanding no other lookup meets the lock, and the
holder chooses its pseudo-LRU victim on every pass, so placement is
unchanged. The waiting bits are the only flops added for the hand-off:
128 per bank in the large build and 32 in the small build. The generic
synthesis of make area, run for the small build alone, gives the tag bank
53,331 cells and 12,573 flop bits, against 52,746 and 12,541 before the
hand-off. The large build was not measured.

2.6 Dispatch credits
--------------------

The near scheduler and the fill and eviction engine keep a queue per bank,
eight and four entries deep. A bank spends a credit at T5 and gets it back
when the receiver pops the entry, so a T6 dispatch is never refused. A
lookup that finds no credit replays.

A bank also has three wait credits for the fill and eviction engine. A
dispatch in the wait class (see gurkha-slc System Cache Interface, Token
buckets) spends a wait credit beside its dispatch credit, carries its
class bit on fe_wait, and the queue returns both credits when the entry
pops. So at most three of the four queue places hold dispatches that can
wait for far memory. A lookup is ordered behind a waiting dispatch when
its sector is named by a waiting entry in the queue, which the fill engine
answers at T4 from the T3 search on fsrch_sector, or by a waiting dispatch
of a lookup ahead that the search could not see. The lookups two and three
ahead are compared at T4, and the one in T6 is compared at T5 from
registers, so the T5 decision only selects the credit that a path needs.

2.7 Capacity approval
---------------------

Approval takes two stages so that no bank decision feeds the approval. At T4 a bank asks for approval for every lookup that misses, has a
victim, is not held behind a chain and is not in a poisoned set, and it
registers the requester, the victim's partition and whether the victim is
valid. At T5 the capacity unit approves the requests of the four banks in
rotating order from registers only, and the bank installs if it is
approved, still needs to install, and sees the same victim. The bank
reports the installation from its T6 register, and the unit charges it to
the occupancy counters in that cycle.

The unit keeps, for every partition, the margins above the minimum and
below the maximum, registered from the occupancy one cycle early and
clipped to 24 (six times the banks). Each cycle it adds the change of the
last cycle and the charges and drops presented in this one, and subtracts
the grants it gives in this cycle where they narrow a margin: a gain of
the requester against its maximum, a loss of the victim's partition
against its minimum. The results are registered as thermometers of four
bits (bit k set when the margin exceeds k), so the next cycle's approval
starts from margins that already count every grant that the banks are
about to charge. No charge or drop presented in a cycle reaches a grant of
that cycle.

The approval rule is parallel. A request that takes no sector from
another partition is granted. Any other request is granted when the
thermometer bit of its requester, indexed by the number of requests ahead
of it in rotating order that gain for the same partition, is set, and the
same holds for its victim's partition and the requests ahead that take
from it. Requests ahead are counted whether or not they are granted, so
the grants of one cycle do not depend on each other. A request can
therefore be refused behind one that was itself refused, and it then
replays. A grant that goes unused can refuse another request for one
cycle and never admits one wrongly.

A bank announces every occupancy drop at T5, in the cycle its decision is
made. A maintenance visit that will remove a present way in scope raises
cap_announce_valid with the way's partition, and the drop lands on
cap_drop_valid one cycle later. The unit counts an announced drop as a
request ahead of every bank that takes from the same partition, and
subtracts it from the next cycle's loss margins like a grant. The
announcement leaves out the terms that can block the visit (busy sector,
stale view, ECC errors, credits, a busy error drain), so a blocked visit
narrows its partition's margin in two cycles without dropping a sector.
An ECC repair drops a sector only for a counted way whose identity word is
uncorrectable. The error drain reports that drop some cycles after the
decision, one event per cycle, so the unit cannot know in advance the
cycle or the partition in which it lands. The bank holds cap_announce_any
from the T5 decision of a lookup that finds such a way, through the
drain's load, until the cycle in which the drain reports the last such
drop of the row. The unit grants no take from another partition while any
bank holds it. Corrected words, an uncorrectable state word and an
uncorrectable identity word of an uncounted way drop no sector and hold
no approval. The hold is the AND of the decision's own bound (a T5
lookup with an uncorrectable word, a load or a busy drain) and the
drain's flag of drops still to land, which is taken from the T5 error
record before a newer forwarded row can mask it.

A request from a bank that announces a drop in the same cycle is refused
by the unit and counted as no request. Each bank therefore adds at most
one to any count, and the counts fit the four-bit thermometers. A
maintenance visit never asks for approval, so the present banks never
reach this refusal.

The margins for victim choice are registered every cycle, clipped to plus
or minus 3, from the same sums. The table below lists the signals between
a bank and the unit.

======================== ========= ==============================================
Signal                   Stage     Meaning
======================== ========= ==============================================
cap_room_min, _max       register  Margins above minimum and below maximum
cap_req_valid, _part     T5 reg    Approval asked at T4, requester
cap_req_victim_valid     T5 reg    Victim way valid, and its partition
cap_grant                T5        Approval from registers, by the parallel rule
cap_charge_valid, _part  T6 reg    Installation made, requester and victim
cap_drop_valid, _part    T6 reg    Sector released by maintenance or an error
cap_announce_valid       T5        Maintenance drop decided
cap_announce_part        T5        Partition of that drop
cap_announce_any         T5        ECC drop decided and not yet reported
======================== ========= ==============================================

The grant is the only combinational path from the unit to the banks. It
starts at the banks' T5 registers, the unit's margin registers and the
announcements, and ends at the bank's T6 registers. A maintenance
announcement is decoded from the maintenance way of the forwarded T5 row,
so the T6 row register that forwards into T5 also starts a grant path. The
charges and drops of a cycle reach only the unit's registers.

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

The R and B channels of each near port enter through a register slice of
two entries (gk_reg_slice). Every R and B input bit loads only the slice's
front register, which samples the bus in each cycle in which RREADY or
BREADY is high. READY is a register that is high while the slice's second
entry is empty. This keeps the hold repair of the inputs at layout to one buffer per
bit, and it costs one cycle on every near read. B leaves its slice in the
cycle after it is taken, because nothing behind it stalls.

Beats leaving the R slice enter a return buffer of four entries per near
port. The data of a beat is written into a free entry in the cycle it
leaves the slice, and the entry becomes valid in the next cycle, when the
routing table has been read. The slice's output is therefore taken only
while one entry is free beside the one still waiting for its route. A beat is held
until its slave port's reorder buffer or the fill and eviction engine
takes it. The buffer releases beats out of order across destinations and
oldest first for each destination, so a beat whose slave port is busy does
not hold up the beats behind it. The pick is one-hot, so the data leaves
through an AND-OR of the entries. Each cycle the scheduler names one destination per
near port. The port named first alternates between cycles and takes the
destination of its oldest beat, unless the other port holds beats for that
slave port only. The second port avoids the first port's slave port
whenever it holds a beat for another destination. A slave port that is
still offered beats by both near ports takes them round robin into its
output register.

Each slave port's response merge (gk_rsp_mux) takes the near scheduler's
output register, the fill and eviction engine's forwarded beats and the NT
store's beats round robin. Its grant is one-hot, so the payload is an
AND-OR of the three sources. The merge holds no register, because every
source presents its beat from a register and the reorder buffer write ends
at one.

4. NT buffer
============

4.1 Entries and probes
----------------------

gk_nt_tags holds the 64 entries in its child modules. gk_nt_entries keeps
the state of every entry, the leaving table, the LRU ranks and the
replacement choice and grant. Two gk_nt_match instances keep the compare
keys of 32 entries each and answer the probes for them, and gk_nt_visit
gives the entry views of the visit ports. Only the bits that choose an
entry are kept in flops, and the payload that a single reader needs is
kept in RAMs written at the grant. The fields of an entry are listed
below.

=====================  ====  =======  ====================================================
Field                  Bits  Held in  Meaning
=====================  ====  =======  ====================================================
Address                40    Flops    Subsector address, compared by the probes
Address, partition     44    RAMs     Payload of the victim and visit views
Valid, dirty, poison   3     Flops    State of the held subsector
Pin                    1     Flops    Held by a hit or fill until its access is done
Fill pin               1     Flops    Pin of a read fill, released when the store has written the entry
Owner                  7     Flops    Tracker entry that holds the pin
Leave                  1     Flops    Read-out of the old data pending
New state              3     Flops    Valid, dirty and poison taken when the read-out ends
Changed                1     Flops    Address or validity changed at the last edge
Rank                   6     Flops    LRU rank, 0 for the least recently used entry
=====================  ====  =======  ====================================================

Every bank compares the address of its T4 lookup with all 64 entries
through one sector comparator per entry, whose result also gates the
subsector compare, and the match and entry number are registered into T5
beside the tag compare, so the read-hit path gains no stage. The probe
address is taken straight from the bank's T4 register and the results
enter its T5 registers, so the probe has the whole cycle at the top level.
A subsector is held by at most one entry, so the probe returns the OR of
the numbers of the matching entries instead of a priority choice, and a
checker assertion fails any probe that matches twice, or whose answer
differs from a compare of every entry and leaving table entry. The sector
match takes the lowest matching entry.

A fill that displaces a dirty or poisoned entry writes its own address and
partition into the entry at the grant and moves the old address into one
of four leaving table entries until the read-out ends. The probes compare
the leaving table as well, so a leaving entry matches both its old
subsector and the one that will take it. A lookup of either finds the
entry busy and cannot place a second copy while the old data is read out.
The grant of a dirty victim waits while every leaving table entry is in
use. Address and partition are written only at a grant, and a clean
operation keeps the entry's address and takes no leaving table entry. At
T5 the bank drops a match on an entry that a clean replacement gave a new
address at the last edge, and treats a pinned or leaving entry as busy.
The end of a read-out changes no match, because the fill that takes the
entry still pins it. An NT fill of the same subsector decided by an older
lookup of the bank in T6 or the two shadow stages also counts as busy,
because the tracker's chain does not show it yet.

4.2 Decisions and replacement
-----------------------------

The T5 decision adds three outcomes: an NT hit, which pins its entry, an
NT fill and a replay while the entry is busy. A sector miss goes to the NT
buffer when its hint is non-temporal or when no victim class holds a
candidate, so no miss replays for capacity without end. A miss whose chosen
way is busy waits for it (see section 2.5). The hint is read
from the bank's slice at T1 and carried to T5. At T5 it is replaced by the
newest write to its table entry that the read could not see, taken from a
six-entry history of the slice's writes and the displacements still
held, so a piece sees the hint written by the piece ahead of it. A miss
whose hint turns temporal at T5 has asked for no capacity approval and
replays once.

The same T4 compare also reports, per bank, the first entry that holds any
subsector of the lookup's sector. A lookup that would install its sector
while such an entry exists (or while an older lookup of the bank in T6 or
the shadow stages has just placed one) does not install. It visits that
entry through its bank's entry visit port, as maintenance does, and
replays with its chain place kept. A dirty or poisoned entry is written
back through a one-subsector record under a maintenance entry number,
charged to the requester, and a clean one is invalidated. Each pass
removes one entry, and no new entry of the sector can appear meanwhile,
because the lookup holds the sector's chain. Writing the subsector back
was chosen over moving it into the new way: a move needs a copy from the
NT store into near memory and a second subsector update in the installing
row write, while the write-back reuses the maintenance path, and the
refill's far read already waits for the record. Bank 0's maintenance visit
wins over another bank's visit of the same entry. Every bank visits the
entry that its T4 probe found by sector. That view takes the sector from
the probe, and the subsector and partition from a copy of those fields
per bank (a 64 x 8-bit gk_ram_1r1w written at every grant and placed on
a register-file macro, which is smaller than 512 flops and their
multiplexers), read at T4 at the entry that the sector match names. Only bank 0 visits for
maintenance, and a walk visit names its entry in the set field, which is
bit 11 to bit 6 of bank 0's T4 probe address. The walk view is therefore
read at T4 at that entry from a 64 x 44-bit gk_ram_1r1w of address and
partition, on a register-file macro. A visit of an entry that neither read
named finds it busy, and a checker assertion fails a walk visit without
its read. A grant in the cycle of the read gives the old word, but the
entry is then pinned and changed or leaving at T5, so the visit finds it
busy and its retry reads the new word. Checker assertions fail a visit
that acts with an address other than the entry's compare key, and a visit
of another bank that takes an entry of a different sector.

A visit waits while its entry is pinned, leaving or just changed, and
while another bank's lookup in T5 matches the entry, because that lookup
may pin and write the entry in the same cycle. Hits from other banks in
every cycle could therefore keep a maintenance visit waiting at every
retry. To bound the wait, a walk visit that could act on its entry but
takes nothing holds the entry. A held entry reads busy to every lookup,
fill and other visit and is left out of the replacement candidates, so no
T5 match can take it and the walk's own visit stops waiting on T5 matches.
The walk's next retry after the accesses already on the entry have ended
(their pins and any read-out) takes it. The NT buffer recognizes a walk
visit by its entry number, one of the two that belong to the maintenance
engine. The buffer cannot see the walk's scope, so a visit out of scope
also holds its entry, until the walk's next visit. The hold moves to the
entry of the next walk visit and lapses after 32 cycles without one, which
frees the entry of a last visit that was out of scope. The walk repeats a
refused visit as soon as its answer returns, well within 32 cycles, and
checker assertions fail a walk visit that returns to a lapsed entry and a
held entry that stays free for more than 32 cycles without a walk visit. A
maintenance visit of an NT entry therefore waits at most until the
accesses that held the entry when it first waited have ended, plus 32
cycles and any wait for a write-back credit.

A true LRU order is kept as a 6-bit rank per entry, a permutation with 0
for the least recently used entry. A hit or a grant is a use of its entry,
at most one per bank and cycle. Uses enter an eight-entry queue in bank
order and one leaves it per cycle, so the ranks are read through one
index. The NT store serves one access at a time, so uses arrive far more
slowly than that on average. The used entry takes the newest rank, and
every entry that ranked above it moves down by one. A queued entry is
pinned and also reported busy, so applying its use a few cycles late never
changes which candidate is the oldest. While the queue could not take a
use from every bank in the next cycle, every entry is reported busy and
nothing is granted, so the lookups replay.

Two replacement candidates are registered each cycle from registered state
only. The first is the lowest invalid entry, otherwise the oldest entry
that is not pinned, leaving, queued or held for a visit. The second is
chosen in the same way with the current candidate left out. A grant
selects the second candidate for the next cycle, so fills in consecutive
cycles get different entries, and neither a visit nor a grant reaches the
rank tree in the cycle in which it happens. One tree of rank compares
serves both candidates. It leaves the current candidate out, and the first
candidate is the better of its result and the current candidate, whose
rank is registered with it and aged by the use applied in the cycle. An
entry hit, granted or visited in a cycle is pinned, leaving or changed in
the next one, and the grant then waits a cycle for a fresh candidate. One
NT fill per cycle, chosen in rotating bank order, is granted the candidate
unless a T5 lookup has matched it or a visit takes it in that cycle. The
grant returns to the bank in the same cycle as the capacity approval does.
A clean victim is replaced at once. A dirty or poisoned victim sets its
leave bit, so lookups of both subsectors replay, and the fill's dispatch
carries a write-back record of one subsector that reads the slot out. When
the read-out ends the entry takes the state of the new subsector.

The victim's address and partition, needed in the grant cycle for its
write-back record and its displaced hint, come from a second 64 x 44-bit
gk_ram_1r1w on a register-file macro. It is read every cycle at the
oldest valid entry that the rank tree finds with the current candidate
left out. In the next cycle the candidate is either that entry, a free
entry whose payload is not needed, or the current candidate, whose
payload is kept in a register. Free entries are left out of the read
address, which keeps the free-entry choice off the rank tree's critical
path. The tree leaves out the current candidate, which
is the only entry that a grant writes, so the RAM never reads an entry in
the cycle in which it is written, and a checker assertion fails a grant
whose victim address differs from the entry's compare key.

The hint entry of a displaced sector is written temporal in the slice of
its own bank. The slice holds up to four displacements until a cycle with
no eviction update, and an eviction update of the same table entry
replaces a held displacement because it is newer. A slice reports room
while it holds at most two, since a displacement reaches it one cycle
after its grant, and the NT buffer withholds a valid candidate from every
fill while any slice lacks room. A displacement hint is therefore never
dropped, and a fill that finds no room replays.

Each slice is the 1,024 x 1-bit gk_ram_1r1w u_table of the bank's
gk_tag_hint. In simulation, entry i of bank b is
g_bank[b].u_bank.u_front.u_hint.u_table.g_flop.mem[i] below gk_slc, reached
in the same way as the tag RAM. A sector with base address PA and
partition P is held in bank PA[13:12] at entry PA[23:14] ^ PA[33:24] ^
PA[43:34] ^ {PA[47:44], P, 2'b00}, and 1 means non-temporal. Held
displacements are not yet in the table, so it is compared only once the
block is idle.

4.3 Data paths
--------------

NT hits and fills are owner dispatches to the fill and eviction engine
with their own op codes, whose low bits name the main-array op with the
same data flow. Fills and writes use fill buffers as usual, and their
near write carries the slot number instead of a near address. gk_nt_route
sends those writes and their data, which ride on near port 0's data
stream, to the NT store, and sends record read-outs of NT slots there as
well. Their data returns through near port 0's read-out path. An NT read
hit takes no buffer. The engine hands it to the NT store, which returns
its beats through a third input of the port's response merge and reports
it done to the tracker beside the engine's completions.

gk_nt_store keeps the data in a 256 x 512-bit gk_ram_1r1w (128 Kibit,
macros in synthesis). One sequencer serves read-outs first, then writes,
then read hits, one command at a time. A write beat is read, merged under
its strobes and written back in the next cycle. A new subsector is written
only after the record read-out of the old one, because the fill's buffer
waits for its linked record as a main-array fill does.

5. Maintenance
==============

The maintenance engine runs one walker per bank. Each walker visits every
(set, way) of its bank once per operation and keeps up to eight visits in
flight. A visit enters the bank as an internal lookup beside the tracker's
lookups, as the set-poison clear does. At T5 the bank answers retry when
the way is busy, and otherwise cleans, invalidates or clean-invalidates
the way through the normal T6 row update. A clean sends a write-back-only
dispatch to the fill and eviction engine under a maintenance entry number,
charged to the way's partition, and the tracker ignores completions of
those numbers. The commit walk clean-invalidates a way outside its
partition's way mask or of a partition above its maximum. After the
walkers, the engine visits the 64 NT buffer entries one at a time through
bank 0, with the entry number in the set field, and repeats a visit that
is answered with a retry. The NT buffer holds the entry of a repeated
visit against new accesses (section 4.2). A clean of a dirty entry sends a
write-back dispatch whose record reads the slot, and the entry stays busy
until that read-out ends. When the NT visits have finished, the engine
waits until the fill and eviction engine has taken every queued dispatch,
takes a snapshot of its live write-back records and completes the
operation when all of them have ended.

6. Far memory
=============

The far port's R and B channels enter through register slices as the near
ports' do, so a far read's critical beat reaches the fill and eviction
engine one cycle after its R handshake, and RREADY no longer follows the
engine's ready in the same cycle. The far-byte monitor alone takes the R
handshake at the port, ahead of the slice, so a beat is counted in the
cycle of its handshake as the counter snapshot rule requires. At the top
level the R valid and ID inputs therefore also reach the far read
counters.

6.1 Pending fills and buffers
-----------------------------

Each dispatch queue offers one entry a cycle to the pop, chosen in the
cycle before from registers: the oldest entry that waits for no
far-memory condition and names no sector of an older entry, or the oldest
entry when there is none. The far-memory conditions are the fill limit
for a buffered write with a write-back or a write-around, a full set of
write-back records for an entry that carries a write-back, and a live
write-back of the subsector of a fill or write-around. Each entry records
at its arrival which older entries name its sector or its write-back
sector, either way round, and it is not offered while one of them is
queued. An age matrix of the four entries gives the oldest. The pop
checks every condition of the offered entry again, so the offer only
decides which entry is looked at.

A fill leaves its bank's dispatch queue once no live write-back record
still has a far write of its subsector outstanding, and waits in the
pending-fill table without a buffer. The table has one row per tracker entry, so it never fills and a
fill that waits for tokens blocks neither its bank's queue nor the fills
of other partitions. Rows are threaded into one list per partition, oldest
first. The fields of a row are kept in a two-port RAM, and the set,
subsector and way in flops, so a waiting fill keeps its way busy in the
record search like a fill buffer. A fill takes a table entry and a data
slot in the cycle after the far scheduler grants its partition.

NT read and write fills wait in the same table and are regulated and
charged as main-array fills are. Their row carries the NT slot, and it
guards no way because the fill holds no near location.

The fill and eviction engine has 64 table entries and 48 data slots of
256 bytes. The entry number is the far ARID, the near write ID and the
read-out ID. A data slot is released when the last beat of its near write,
or of its far write for a read-out or a write-around, has left the store. The entry stays
until the write is acknowledged and its reports are sent, so it keeps
guarding the way.

Fills may hold at most 40 data slots, so that 8 are left for read-outs.
Write-arounds and entries whose near write waits for the read-out of
their own record count against the same limit, because they too wait for
a far transfer or a read-out. A write hit, full write or NT write without
a record ends with its own near write, which needs no read-out or far
transfer, so it takes any free slot whatever the fills hold. A dispatch
under the limit is popped only while fewer than 39 slots are counted,
which keeps a slot for a fill granted in the same cycle.

With far memory at 150 cycles a fill holds its slot for about 150 cycles
of far latency, 4 beats of data, and about 10 cycles from the near write
request to its last data beat, about 170 cycles in all. The 40 slots of
the fills then carry 40 x 256 / 170 = 60 bytes per cycle, or 94 % of the
far port. Before the early release a slot was held until the near write
was acknowledged, about 60 cycles more with near memory at 60 cycles, and
the far port was 69 % used. The entries left after the data slots are
released cover the near write latency of about 17 fills.

A read fill reports its tracker entry done when it is placed in the
table, because its data reaches the slave port by port tag. For a fill of
the main array the table entry guards the way from then on. An NT buffer
slot stays pinned until the NT store has written it, and that pin is
released by the slot number, because the tracker entry number may be
taken again before the write. The tracker entry is then held for about 10
cycles from allocation to placement, plus the wait for tokens, so the
tracker holds mainly the fills that wait for the regulator. Held to the
near write acknowledgement, about 235 cycles with near memory at 60
cycles, the entries would have to cover 235 / 4.4 = 53 fills in flight at
90 % of the far port, one fill starting every 4.4 cycles, and the 30
entries of the small build gave 37.5 %. Write fills keep their entry
until the near write is acknowledged, because the write completes only
then.

Each bank searches only sets of its own, so every pending row, buffer and
record is compared with the search of the bank named by its own set bits,
and the match is steered into that bank's busy ways.

The search also answers the wait ways of the set (fsrch_wait_ways): the
ways of main-array fills in the bank's dispatch queue and of the live
pending rows. A fill is popped from the queue into the pending table in
one edge, so at every edge an unissued fill is in one of the two, and the
answer is registered with the busy ways. A pending row stays live until
its table entry takes over the way, a cycle after the grant.

The pending-fill fields sit on register-file macros in both builds. The
buffer table keeps in flops what is tested for every buffer at once or
read in the cycle of an event: the state bits, the beat masks, the op, the
set, subsector, way, partition and slave port, the links to the record and
the data slot, and the tag, beats and NT slot that the far R path reads
when a beat arrives. The fields that a single pick reads are written at
allocation into small two-port RAMs, one per reader, as the table below
shows.

======================= =================================== ============= ===============
RAM                     Fields                              Written by    Read by
======================= =================================== ============= ===============
Far read                Address, first beat, partition      Allocation    Far read pick
Near write              Set, subsector, way, beats, NT slot Allocation    Near write pick
Far write of a fill     Address, beats                      Allocation    Far write pick
Far write of a read-out Address                             Read-out take Far write pick
Done                    Tracker entry                       Allocation    Done pick
Fix-up                  Address, way                        Allocation    Fix-up start
======================= =================================== ============= ===============

A pick reads its RAM in the cycle it loads, and the RAM output register
takes the place of the request register, so no request gains a cycle, and
a stalled request keeps its fields because the RAM is read only at the
next load. A buffer is picked only after a state bit set at its
allocation, so a row is never read in the cycle that writes it. A buffered
pop and a read-out take can allocate two buffers in one cycle, so the
read-out's far write address has a RAM of its own, and each RAM takes at
most one write per cycle.

6.2 Regulation
--------------

The far scheduler grants one transfer per cycle, a fill in a read batch
or a write-back in a write batch, to one partition. Each partition has a
token bucket and a deficit counter. The share registers, their sum SUM,
the cost 4 x SUM of a transfer and the cap 64 x SUM pass through two
register stages, so every rate of a commit takes effect in the same
cycle, two cycles after the commit. A commit keeps every bucket and every
deficit counter, and a bucket above the new cap is cut to it in the next
cycle. In each cycle a bucket gains its share, is cut to the cap, and pays
the cost if its partition is granted, with a floor of zero. Whether the
new value holds the cost is found for both outcomes before the grant and
registered beside the bucket, so the grant path starts at that register
and holds no token compare.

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

In a read batch a partition that has no fill waiting but holds tracker
entries also gains its quantum at a refill while its deficit is below one
quantum. Like a candidate, it must have the cost in its bucket unless no
partition with work has tokens. The tracker registers for
every partition whether it holds an entry (``part_held``). A partition
whose misses reach the regulator one or two at a time, as with a reserve
of three entries, would otherwise miss every refill that falls in the gap
after its last grant and fall short of its share. The gain is bounded, so
a partition whose entries never turn into far reads takes less than two
quanta when it next has work.

A fill is granted only when the engine can place it in the next cycle:
fewer than 40 data slots counted against the fill limit, including the
placement still to come, and at least three free table entries and data
slots. Far writes that are ready are counted per partition, and a write
grant picks one of the granted partition's ready writes. A write-back
belongs to the partition of its record and a write-around to the
partition of its request.

6.3 Batching
------------

Reads are issued as 4-beat WRAP bursts from the critical beat, and the
beat number of each returned beat is rebuilt from the start beat. A write
batch starts when 8 or more write-backs wait, when no read waits, when a
batch is forced, or when a write-back has waited 511 cycles. It ends when
no write-back waits, or when fewer than 2 wait and a partition with a
read waiting has tokens. The age limit keeps maintenance completion live
under a steady read stream. A batch is forced, and ignores tokens, while
write-backs hold 8 or more data slots or a fill or a write-around waits at
its bank's queue behind a write-back record.

The engine gives the far scheduler its writes from registers: the
partitions with a far write ready (``fq_wr_work``) and the number of
writes ready (``fq_wr_waiting``). Both leave out the write picked in the
cycle of its grant, so a grant always finds a write of its partition. The
count is taken over every ready write by an adder tree that does not
depend on the grant, and one is subtracted when a write is granted. In
the grant cycle only the partition compare, a 64-input OR and that select
lie between the grant and the count register, so neither the write
arbiter nor the adder tree is on the grant path. The buffer and data slot
counts behind the read room (``fq_rd_room``) are adder trees for the same
reason, because the room feeds the grant.

6.4 Write-back records
----------------------

The engine holds 16 write-back records. A record is allocated when a
dispatch carries a write-back, and it is freed when every subsector of
its mask has been read out, written to far memory and acknowledged. The
fields of a record are placed as in the table below.

=========================== ========== ==================================================
Field                       Storage    Readers
=========================== ========== ==================================================
Live, NT, release pending   Flops      Every record at once
To-do, out and far masks    Flops      Every record at once
Sector and way              Flops      Every record at once, and two indexes
Tail, link valid, link      Flops      Far write order
Partition, poison, NT slot  1R1W RAM   The read-out, when it is issued
=========================== ========== ==================================================

The flop fields are those compared or tested for every record in one
cycle, by the hazard compare, the record search, freeing and the
read-out choice. Sector and way are also read by the chosen read-out and
by the release report.

The RAM is read only when a read-out is issued, so its output holds the
NT slot while the near read waits. Partition and poison reach the
read-out buffer in the next cycle, and the buffer also takes the full
subsector address, so the far write reads nothing from the record. A
record is never read out in the cycle of its allocation, because it
becomes live at the end of that cycle.

Write-backs of one sector reach far memory in the order of their
records. Each record keeps a link to the youngest older record of its
sector, and its far writes wait while the link is valid. The link is
found in the cycle after allocation by comparing the new record's sector
with every live record that holds the tail bit, because records of one
sector can come from different banks (an NT buffer entry is written back
through bank 0 by maintenance) and in consecutive cycles. Far writes of
the new record also wait for that cycle. A record frees only after its
own far writes, so the records of a sector free in chain order and a link
to the previous record is enough.

The far-pending compare looks at every entry of the dispatch queue of the
record's own bank only, because the fills and write-arounds that wait on
it always belong to a set of their bank.

7. Errors and poison
====================

A fill whose far data carries an error or RUSER poison marks its buffer
for a fix-up. The fill engine sends one fix-up at a time, naming the
subsector and the way, to the bank of the set. The bank enters it as an
internal lookup through the maintenance input of its front, and at T5
turns the subsector of that way into poisoned (valid 0, dirty 1) when the
way still holds the sector. The buffer stays live, and its subsector
stays busy for the record search, until the bank reports the fix-up
decided at T6. A later lookup of the subsector therefore replays until
then and sees the poisoned state. A fix-up meets an unreported ECC
event in the row the same way a poison clear does, and is entered again.

An NT fill whose far data carries an error or poison sends no fix-up,
because its subsector has no way. The fill engine marks the NT buffer
entry poisoned instead. When the entry is still leaving, the mark goes to
the state the entry takes after its read-out. Later NT hits then return
poison, and a displacement or clean writes the subsector back with poison.

A write that misses in a set with the poison flag set is dispatched as a
write-around. It takes a fill buffer, copies its beats from the write
buffer with their strobes, and is sent to the far scheduler as a write of
the beats it touches. The far write data path sets WUSER on every beat
whose strobes are not all set, which only a write-around can have because
write-back beats are stored with every strobe set. The write completes to
the slave port with the far B, and waits at dispatch like a fill while a
write-back record of the same subsector is live.

The row decoder repairs an uncorrectable word as it reads the row, and
the repaired row is written back by the lookup that found it. Each way
carries its presence in the identity word and its partition in both
words, both derived from the row by the encoder, so the decoder knows
which partition a way was counted for whenever one word survives. A lost
state word therefore changes no count: a way whose identity shows it
present is poisoned whole and stays counted, and one that shows it empty
stays empty. A lost identity word invalidates the way, and the error
drain reports the drop to the partition named by the state word one event
per cycle. The capacity unit adds and subtracts without saturation, and
its checker fails any count that would go below zero.

A poison clear reports completion to the register file when its lookup
leaves T6, with its row update queued. The valid-subsector count is
charged to the partition held in the way, both when a subsector becomes
valid and when one is lost by eviction, invalidation or fix-up.

8. Sizes
========

The sizes of the main queues and tables are listed below.

================================= ======== ==========================================
Structure                         Entries  Note
================================= ======== ==========================================
Request skid per port             2        Pieces loaded for the tracker
Read pieces per port              64       Tags of the reorder buffer
Read bursts per port              48
Reorder slots per port            128      64 bytes each, 4 reserved per partition
Write buffer slots per port       32       256 bytes each, 1 reserved per partition
Write bursts per port             16
Tracker entries                   126, 30  Large and small build, two numbers kept for maintenance
Tracker payload RAMs              4, 2     One per slave port, 126 and 30 words of 57 bits
Near hit queue per bank           8        Credits of the bank
Fill engine queue per bank        4        Credits of the bank
Near read numbers per port        256      At most 192 outstanding
Near return buffer per port       4        Both builds
Far read and write queues         8 each
NT buffer entries                 64       One subsector each, 16 KiB of data
NT store command queues           4 each   Writes, read-outs and read hits
Pending-fill table                128, 32  One row per tracker entry
Fill engine table entries         64       48 data slots of 256 bytes
================================= ======== ==========================================

9. Budgets
==========

9.1 All-hit read bandwidth
--------------------------

A slave port returns 32 bytes per cycle and a near port delivers 64, so in
the large build the two near ports exactly match the four slave ports, and
in the small build the one near port matches the two slave ports. A cycle
in which a near port cannot pass a beat on is therefore lost to the slave
ports for good.

A 64-byte read hit holds its slave port's resources for about 77 cycles
from the AR handshake to its last R beat: 8 cycles to the near AR, 60
cycles of near-memory latency and about 9 cycles through the R boundary
register, the return buffer, the reorder buffer and the R queue. A 256-byte read holds them
about 8 cycles longer. The table below gives what is needed in flight for
full upstream bandwidth and what the design provides.

=============================== ============================= ========== =========== ===========
Resource                        Held                          64 B reads 256 B reads Provided
=============================== ============================= ========== =========== ===========
Read bursts per slave port      AR handshake to last R beat   39         11          48
Read pieces per slave port      AR handshake to last R beat   39         11          64
Reorder slots per slave port    Piece sent to last R beat     39         43          128
Tracker entries (all ports)     Piece taken to near AR        14         4           126, 30
Near read credits per bank      T5 to near AR                 3          3           8
Near read numbers per near port Near AR to last beat returned 63         16          192
=============================== ============================= ========== =========== ===========

A partition that runs alone may use its 4 reserved reorder slots and the
shared ones, 68 slots in the large build and 100 in the small build, which
covers the need. A burst table of 32 entries limited 64-byte reads to
32 / 76 x 2 beats, about 84 % of upstream bandwidth, so the table holds 48
bursts. That is the 39 of a 77-cycle hit with a quarter in hand for hits
that wait at a busy bank or near port, and it keeps 64-byte reads at full
rate up to a hit latency of 96 cycles. The 64-entry piece table already
covers 48 single-piece bursts.

Beats from the two near ports that target one slave port in the same cycle
are merged into its reorder buffer, which takes one 64-byte beat per
cycle. With a plain two-entry buffer per near port, a beat waiting for its
slave port blocked every beat behind it, and the near ports lost about
17 % of their cycles with 256-byte reads (about 6 % with 64-byte reads).
The out-of-order return buffer of Section 3 removes that blocking. With
four entries per near port it keeps both read sizes above the target.

All reads to one sector use one bank and therefore one near port, so in
the large build they are limited to half of upstream bandwidth.

10. Layout
==========

The small build is laid out on ASAP7 unit by unit, with the tag arrays
cut to 256 sets (``GK_PNR_SETS``), because the whole small build does not
synthesize in reasonable time on the 8-core, 23 GB build machine. Each
unit listed in ``syn/pnr_units.txt`` is taken through the stock OpenROAD
flow as its own top, from synthesis to the final database, with the one
flow configuration ``syn/config.mk`` and the one constraint file
``syn/constraints.sdc``. A unit takes the small-build defaults of its
module parameters, or the parameters of its instance in gk_slc where the
list gives them. ``make pnr`` lays out the listed units in turn and ends
with one summary row per unit. ``GK_TOP=<unit> bash syn/pnr.sh <stage>``
runs one unit to one stage.

The clock is 3,000 ps. Every data port has the top's delays on it, a
maximum of 900 ps and a minimum of 40 ps on inputs, and a maximum of
900 ps and a minimum of -20 ps on outputs, and no path carries a timing
exception. A path between two units is therefore checked in two halves
at the unit boundary. Where the other side of a port bit is a register
with no logic between, that half needs only the register's clock-to-Q
delay or setup time and a wire, so the bit takes a maximum delay of
300 ps instead. ``syn/pnr_check.sh`` finds these bits in the small build
after ``proc`` and ``opt_dff``, with the hierarchy kept: an input driven
by a flop, a clocked RAM read port or another module's registered
output, and an output whose every load is a flop's data, enable or reset
pin, a RAM write or clocked read port, or a macro input. A bit counts
only when it is registered in every instance of the unit.
``syn/port_budget.py`` writes the list of each unit, and ``syn/pnr.sh``
passes it to the SDC. Hold is repaired to a margin of 20 ps, because
detailed routing took up to 4 ps from input-to-macro hold paths that
global routing had left just above zero.

A unit passes when every signal net is routed, the
detailed router leaves no violation, and no setup or hold slack is
negative at the slow (WC) or fast (BC) corner on the extracted
parasitics.

The port delays are measured from the clock arrival at one register
clock pin of the unit, the first in name order, and not from the ideal
clock edge. This assumes that the register launching each input and the
register capturing each output are on the same balanced clock tree as
the unit, so that their clock arrives within the tree's skew of the
unit's own registers. Top-level timing must confirm this. Measured from
the ideal edge, the 40 ps input hold lies about 300 ps inside the
insertion delay at the capturing flops, and the resizer would have to
delay every input bit by that much. Before clock tree synthesis the
reference arrival is the ideal edge.

OpenSTA keeps one reference per port and clock, so the maximum delays
are measured from the same arrival. Against the ideal edge, an input
path loses the insertion delay and an output path gains it, and the sum
of the two halves of a path between units is unchanged. The layout
report gives the reference pin, its clock arrival, and the range of
clock arrivals over every register clock pin.

10.1 Cell counts
----------------

A unit is laid out only at 40,000 cells or fewer after synthesis. About
30,000 cells route in an hour on an idle machine, and about 60,000 cells
take 18 GB of memory in the flow, which the build machine cannot give. A
unit past that size is listed in ``syn/pnr_units.txt`` by its child
modules, each laid out in its place, and ``syn/pnr_check.sh`` confirms
from the RTL hierarchy that every module instance lies in one listed
unit. The port read half (gk_port_rd) and the NT tags (gk_nt_tags) keep
little more than their child instances. The port read half's piece table
(gk_port_rd_pieces) and its burst table with the output sequencer
(gk_port_rd_bursts) are modules of their own, and the NT tags are split
into their entry state, two compare key halves and visit views, so both
are listed by their children.
The table below gives each unit's standard cells from the flow's own
synthesis of the unit as its top (``GK_TOP=<unit> bash syn/synth.sh``,
with ``GK_BUILD=small`` for the small build), measured on this version's
RTL, beside its budget of Section 9.1 Area. Macros are not counted. The
small build's units do not depend on the set count, except the tag bank,
whose small figure is for 256 sets (``GK_TOP=gk_tag_bank bash
syn/pnr.sh synth``). Units not restructured in this version keep the
small-build figures of their last layout or synthesis. A unit whose
layout cannot finish here is over its budget, and its area is the first
thing to cut before it is laid out.

========================== ============ ============ ============ ============ ===========================
Unit                       Large cells  Large budget Small cells  Small budget Worst setup slack, large
========================== ============ ============ ============ ============ ===========================
gk_slave_port (per port)   103,031      60,000       92,222       60,000       -36.9 ps (input to output)
gk_tag_bank (per bank)     76,712       60,000       46,842       40,000       +14.1 ps
gk_tracker                 196,180      120,000      49,169       40,000       +172.8 ps
gk_nt_buffer, gk_nt_route  69,074       60,000       65,480       60,000       +95.3 ps
gk_fill_engine             332,277 (2)  120,000      213,590      100,000      +350.9 ps (2)
gk_far_sched and regulator 32,268       30,000       18,399       20,000       +345.3 ps
gk_capacity                not run      20,000 (1)   8,016        15,000 (1)
gk_maint                   not run      20,000 (1)   3,405        15,000 (1)
gk_rsp_mux (per port)      not run      20,000 (1)   2,480        15,000 (1)
gk_regs                    not run      50,000       33,763       30,000
gk_near_sched              not run      50,000       34,992       30,000
========================== ============ ============ ============ ============ ===========================

(1) The capacity unit, the maintenance engine and the response muxes
share one budget.

(2) Measured after the write-count change of Section 6.3 and before the
fill engine's table restructuring. The large synthesis of the merged
fill engine did not finish in time for this version.

The large build is synthesized whole by ``make synth``, which keeps
every module's hierarchy. The table below gives each unit's standard
cells per instance from that run, counted by instance path in the
synthesized database, against the large-build budget of Section 9.1 Area.
The figures are from the version with the boundary register slices, the
victim lock hand-off and the split tracker, before the restructuring of
the slave port, tag bank, tracker, NT buffer and fill engine tables whose
own figures are given above. Logic that sits in the top module itself,
such as the near read-out slices, is counted apart. The whole block was
synthesized again after the fill engine's write-count change of Section
6.3 and before the table restructuring, with 1,766,279 cells and 442
macros, and met the 3,000 ps clock at the WC corner with +61.1 ps of
setup slack.

============================== ========= ======= =========
Unit (instances)               Cells     Macros  Budget
============================== ========= ======= =========
gk_slave_port (4)              122,481   18      60,000
gk_tracker                     259,887   4       120,000
gk_tag_bank (4)                99,799    77      60,000
gk_nt_buffer and gk_nt_route   77,591    16      60,000
gk_fill_engine                 326,887   38      120,000
gk_near_sched                  62,811    4       50,000
gk_far_sched                   31,947    0       30,000
gk_regs                        68,599    0       50,000
Capacity, maintenance, muxes   33,147    0       20,000
Top module logic               14,855    0       none
Whole block                    1,764,848 442     1,000,000
============================== ========= ======= =========

10.2 Results
------------

The last stage and figures of every listed unit are given in the
README's layout table, as printed by ``syn/pnr_summary.py``. Each unit
was run by ``syn/pnr.sh``. The near scheduler stopped at clock tree
synthesis with the port delays measured from the ideal clock edge: the
resizer found 3,070 hold endpoints at up to -328.7 ps, most of them the
R slice's front register, and stopped at its limit of 7,658 hold buffers
with -173.8 ps left. With the referenced port delays, clock tree
synthesis and global routing found no hold violation in it, and the
detailed router reached no violations after seven iterations, in 36
minutes at a peak of 13.4 GB.

The clock arrivals that the referenced delays rest on are given in the
table below for the final databases, over both corners, in ps after the
ideal clock edge.

============== ============================== ============== ===============
Unit           Reference pin                  Reference      Register clocks
============== ============================== ============== ===============
gk_maint       ``_5623_/CLK``                 66.0 to 139.1  62.7 to 141.6
gk_near_sched  ``g_np[0].u_port/_39100_/CLK`` 170.3 to 298.9 154.4 to 321.0
============== ============================== ============== ===============
