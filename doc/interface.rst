==========================================
gurkha-slc System Cache Interface
==========================================

.. sectnum::

gurkha-slc is a sectored memory-side system cache. Its data array lives in
near memory behind one or two 512-bit AXI4 master ports, and its tags and
all control state live on die. Far memory is reached through one 512-bit
AXI4 master port. Requests arrive on 256-bit AXI4 slave ports, carry a
partition ID on AxUSER, and are served from near memory, from a small
non-temporal (NT) buffer, or by a fill from far memory. Software programs
per-partition capacity quotas, tracker reserves, ingress weights and
far-bandwidth shares, runs maintenance operations and reads counters
through an APB4 register port.

The cache is organized in sectors of 4 KiB, each divided into sixteen
subsectors of 256 bytes, as in "Sector Cache Design and Performance"
(Section 1). A tag names a sector, and each subsector of the sector has its
own valid and dirty bits. A miss fetches only the subsector it needs, and
an eviction writes back only the dirty subsectors.

The whole block runs on one clock (clk) with one synchronous active-low
reset (rst_n). Its target frequency is 333 MHz on ASAP7.

Builds
======

Two builds ship. They differ only in the parameters below, and the small
build is selected by defining ``GK_BUILD_SMALL``. Defining ``GK_PNR_SETS``
as well reduces the small build to 256 sets for layout.

=================================== ============ ============
Parameter                           Large        Small
=================================== ============ ============
Slave ports (256-bit AXI4)          4            2
Near ports (512-bit AXI4)           2            1
Partitions                          16           8
Ways                                16           8
Sets                                8192         2048 (256)
Capacity                            512 MiB      64 MiB
Tracker entries                     128          32
Fill and eviction buffers           48           48
Write-back records                  16           16
NT buffer entries                   64           64
Hint table entries                  4096         4096
=================================== ============ ============

Ports
=====

Every vector that carries one field per slave port packs port i into bits
[(i+1)*w-1 : i*w], where w is the field width, and the same holds for the
near ports. The widths in the tables are those of the whole vector.

Clock, reset and interrupt
--------------------------

The block has the following global signals.

=============== ====== ===== ===== =========================================
Signal          Dir    Large Small Meaning
=============== ====== ===== ===== =========================================
clk             in     1     1     Clock, rising edge
rst_n           in     1     1     Synchronous reset, active low
irq             out    1     1     Error and completion interrupt, level, active high
=============== ====== ===== ===== =========================================

Slave ports
-----------

Each slave port is an AXI4 slave with 256-bit data, a 48-bit address and
an 8-bit ID. AxUSER carries the partition ID of the burst and RUSER carries
poison. The port signals are listed below.

=============== ====== ===== ===== ======================================================
Signal          Dir    Large Small Meaning
=============== ====== ===== ===== ======================================================
s_awvalid       in     4     2     AW valid
s_awready       out    4     2     AW ready
s_awid          in     32    16    AW ID, 8 bits per port
s_awaddr        in     192   96    AW address, 48 bits per port
s_awlen         in     32    16    AW burst length minus one
s_awsize        in     12    6     AW beat size, 0 to 5
s_awburst       in     8     4     AW burst type
s_awlock        in     4     2     AW lock, treated as a normal access
s_awcache       in     16    8     AW cache attributes, ignored
s_awprot        in     12    6     AW protection, ignored
s_awqos         in     16    8     AW QoS, ignored
s_awuser        in     16    8     AW partition ID, 4 bits per port
s_wvalid        in     4     2     W valid
s_wready        out    4     2     W ready
s_wdata         in     1024  512   W data, 256 bits per port
s_wstrb         in     128   64    W byte strobes, 32 bits per port
s_wlast         in     4     2     W last beat of the burst
s_bvalid        out    4     2     B valid
s_bready        in     4     2     B ready
s_bid           out    32    16    B ID
s_bresp         out    8     4     B response, OKAY or SLVERR
s_arvalid       in     4     2     AR valid
s_arready       out    4     2     AR ready
s_arid          in     32    16    AR ID
s_araddr        in     192   96    AR address
s_arlen         in     32    16    AR burst length minus one
s_arsize        in     12    6     AR beat size, 0 to 5
s_arburst       in     8     4     AR burst type
s_arlock        in     4     2     AR lock, treated as a normal access
s_arcache       in     16    8     AR cache attributes, ignored
s_arprot        in     12    6     AR protection, ignored
s_arqos         in     16    8     AR QoS, ignored
s_aruser        in     16    8     AR partition ID, 4 bits per port
s_rvalid        out    4     2     R valid
s_rready        in     4     2     R ready
s_rid           out    32    16    R ID
s_rdata         out    1024  512   R data
s_rresp         out    8     4     R response, OKAY or SLVERR
s_rlast         out    4     2     R last beat of the burst
s_ruser         out    4     2     R poison, 1 when the beat holds poisoned data
=============== ====== ===== ===== ======================================================

Near-memory ports
-----------------

Each near port is an AXI4 master with 512-bit data and an 8-bit ID. The
near address width is the set, way and offset width of the build (29 bits
in the large build, 26 in the small build and 23 with 256 sets), so the
small-build widths of m_near_awaddr and m_near_araddr below become 23 with
256 sets.

=============== ====== ===== ===== ======================================================
Signal          Dir    Large Small Meaning
=============== ====== ===== ===== ======================================================
m_near_awvalid  out    2     1     AW valid
m_near_awready  in     2     1     AW ready
m_near_awid     out    16    8     AW ID, 8 bits per port
m_near_awaddr   out    58    26    AW byte address in near memory
m_near_awlen    out    16    8     AW burst length minus one, 0 to 3
m_near_awsize   out    6     3     AW beat size, always 6 (64 bytes)
m_near_awburst  out    4     2     AW burst type, always INCR
m_near_wvalid   out    2     1     W valid
m_near_wready   in     2     1     W ready
m_near_wdata    out    1024  512   W data, 512 bits per port
m_near_wstrb    out    128   64    W byte strobes
m_near_wlast    out    2     1     W last
m_near_bvalid   in     2     1     B valid
m_near_bready   out    2     1     B ready
m_near_bid      in     16    8     B ID
m_near_bresp    in     4     2     B response
m_near_arvalid  out    2     1     AR valid
m_near_arready  in     2     1     AR ready
m_near_arid     out    16    8     AR ID
m_near_araddr   out    58    26    AR byte address in near memory
m_near_arlen    out    16    8     AR burst length minus one, 0 to 3
m_near_arsize   out    6     3     AR beat size, always 6
m_near_arburst  out    4     2     AR burst type, always INCR
m_near_rvalid   in     2     1     R valid
m_near_rready   out    2     1     R ready
m_near_rid      in     16    8     R ID
m_near_rdata    in     1024  512   R data
m_near_rresp    in     4     2     R response
m_near_rlast    in     2     1     R last
=============== ====== ===== ===== ======================================================

Far-memory port
---------------

The far port is one AXI4 master with 512-bit data, a 48-bit physical
address and a 6-bit ID in both builds. WUSER and RUSER carry poison, one
bit per beat. Far memory must keep the poison of every beat written with
WUSER 1 and return it as RUSER 1 until the beat is written again.

=============== ====== ===== ===== ======================================================
Signal          Dir    Large Small Meaning
=============== ====== ===== ===== ======================================================
m_far_awvalid   out    1     1     AW valid
m_far_awready   in     1     1     AW ready
m_far_awid      out    6     6     AW ID
m_far_awaddr    out    48    48    AW physical address
m_far_awlen     out    8     8     AW burst length minus one, 0 to 3
m_far_awsize    out    3     3     AW beat size, always 6
m_far_awburst   out    2     2     AW burst type, always INCR
m_far_wvalid    out    1     1     W valid
m_far_wready    in     1     1     W ready
m_far_wdata     out    512   512   W data
m_far_wstrb     out    64    64    W byte strobes
m_far_wlast     out    1     1     W last
m_far_wuser     out    1     1     W poison, 1 when the beat carries poisoned data
m_far_bvalid    in     1     1     B valid
m_far_bready    out    1     1     B ready
m_far_bid       in     6     6     B ID
m_far_bresp     in     2     2     B response
m_far_arvalid   out    1     1     AR valid
m_far_arready   in     1     1     AR ready
m_far_arid      out    6     6     AR ID
m_far_araddr    out    48    48    AR physical address
m_far_arlen     out    8     8     AR burst length minus one, always 3
m_far_arsize    out    3     3     AR beat size, always 6
m_far_arburst   out    2     2     AR burst type, always WRAP
m_far_rvalid    in     1     1     R valid
m_far_rready    out    1     1     R ready
m_far_rid       in     6     6     R ID
m_far_rdata     in     512   512   R data
m_far_rresp     in     2     2     R response
m_far_rlast     in     1     1     R last
m_far_ruser     in     1     1     R poison, 1 when the beat holds poisoned data
=============== ====== ===== ===== ======================================================

Boundary registers
------------------

The R and B channels of every near and far port, and the W channel of
every slave port, enter the block through a register slice of two entries.
Each input bit of those channels loads one flop, and RREADY, BREADY and
WREADY are driven from registers. READY can therefore be low for a cycle
while a slice holds two beats, even when the logic behind it could take
more. A beat taken by a slice is passed on in the next cycle at the
earliest, so the slices add one cycle to every read's data return from
near or far memory and to the intake of every W beat. WREADY is high only
while an AW is queued whose last W beat has not yet been taken, so the
rule that a W beat is accepted only after the AW of its burst still holds.

APB register port
-----------------

The register port is an APB4 slave. Its behaviour is given in the section
on registers.

=============== ====== ===== ===== ======================================================
Signal          Dir    Large Small Meaning
=============== ====== ===== ===== ======================================================
s_apb_psel      in     1     1     Select
s_apb_penable   in     1     1     Enable, access phase
s_apb_pwrite    in     1     1     Write
s_apb_paddr     in     16    16    Byte address
s_apb_pwdata    in     32    32    Write data
s_apb_pstrb     in     4     4     Write strobes, ignored
s_apb_pprot     in     3     3     Protection, ignored
s_apb_pready    out    1     1     Ready, registered, cleared by reset
s_apb_prdata    out    32    32    Read data
s_apb_pslverr   out    1     1     Error, asserted for an unmapped address
=============== ====== ===== ===== ======================================================

Transfers at the slave ports
============================

Every slave port accepts any AXI4 burst that the 256-bit data width
allows. The supported forms are listed below.

=============== ==============================================================
Attribute       Supported values
=============== ==============================================================
AxBURST         INCR (1 to 256 beats), WRAP (2, 4, 8 or 16 beats), FIXED (1 to 16 beats)
AxSIZE          0 to 5 (1 to 32 bytes per beat), narrow beats included
AxADDR          Any address for INCR and FIXED, aligned to AxSIZE for WRAP
WSTRB           Any pattern, including a beat with no strobe set
AxLOCK          Treated as a normal access. EXOKAY is never returned.
AxCACHE, AxPROT Ignored
AxQOS           Ignored. The order of service is set by the partition weights.
AxUSER          Partition ID, 0 to 15 in the large build and 0 to 7 in the small build
=============== ==============================================================

A master must keep to the AXI4 rules. An INCR burst must not cross a 4 KiB
boundary, AxSIZE must not exceed 5, and AxBURST must not be 3. The
behaviour for a burst that breaks these rules is undefined and is not
tested.

The port returns OKAY or SLVERR on R and B and never returns EXOKAY or
DECERR. A W beat is accepted only after the AW of its burst. Read data of
different IDs may be interleaved beat by beat, and B responses of different
IDs may return in any order. Responses of one ID return in the order of
their address handshakes (see the section on ordering).

Pieces
------

Every burst is split at subsector boundaries into pieces. Beats are taken
in burst order, and a new piece starts at each beat whose subsector
differs from the subsector of the beat before it, and at the beat where a
WRAP burst wraps to the start of its window. A piece therefore lies within
one subsector, and the addresses of its beats only increase. A WRAP burst
gives one piece when it starts at the base of its window and otherwise two
or three, and a FIXED burst is always one piece. A piece is the unit that
is looked up, counted, and served as a hit or a miss.

A write piece is full when the strobes of its beats together cover all 256
bytes of its subsector, and partial otherwise.

Address decomposition
=====================

A 48-bit physical address (PA) is divided as shown in the table below.

=================== ============ ============ ==============
Field               Large        Small        Small, 256 sets
=================== ============ ============ ==============
Byte in subsector   PA[7:0]      PA[7:0]      PA[7:0]
Subsector           PA[11:8]     PA[11:8]     PA[11:8]
Sector address      PA[47:12]    PA[47:12]    PA[47:12]
Set                 PA[24:12]    PA[22:12]    PA[19:12]
Tag bank            PA[13:12]    PA[13:12]    PA[13:12]
Row within bank     PA[24:14]    PA[22:14]    PA[19:14]
Tag                 PA[47:25]    PA[47:23]    PA[47:20]
=================== ============ ============ ==============

The subsector held in way w of set s is stored in near memory at the byte
address ((s * WAYS + w) * 4096) + subsector * 256. In the large build the
near port is chosen by set bit 0, so near port n serves the sets with
PA[12] = n and the near address on each port is the full address above.
The small build has one near port.

Cache operation
===============

Tag state
---------

Each set has WAYS ways. A way holds the tag, the partition ID of the
request that installed its sector, a valid and a dirty bit for each of the
16 subsectors, and a reuse bit. The two bits of a subsector give the four
states below.

========= ===== ===== ==============================================================
State     Valid Dirty Meaning
========= ===== ===== ==============================================================
Absent    0     0     Not held. Far memory holds the data.
Clean     1     0     Held in near memory and equal to far memory
Dirty     1     1     Held in near memory and newer than far memory
Poisoned  0     1     The data is known to be lost. Reads return poison.
========= ===== ===== ==============================================================

A way is valid while any of its subsectors is not absent. A sector is
present when a valid way of its set holds its tag. Each set also has a
poison flag, which is described in the section on errors.

The NT buffer holds single subsectors outside the main array. Each of its
64 entries holds the sector address, subsector number and partition of one
subsector with valid, dirty and poison bits and its 256 bytes of data. A
subsector is never held both in the NT buffer and in the main array.

Outcome of a piece
------------------

Every piece is looked up in the main array and in the NT buffer at the same
time, and gets exactly one of the outcomes below. A piece that is replayed
is decided once, when it is finally performed.

================= ============================================================ ============================================================================
Outcome           Condition                                                    Action
================= ============================================================ ============================================================================
Hit               Sector present, subsector clean or dirty                     Read from near memory, or write the strobed bytes to near memory
Poisoned hit      Sector present, subsector poisoned                           A read returns poison with no memory read. A write is described below.
NT hit            Subsector held in the NT buffer                              Read from or write into the NT buffer. The entry becomes most recently used.
Subsector miss    Sector present, subsector absent                             Fill the subsector into its way
Sector miss       Sector not present, subsector not in the NT buffer           Install the sector in a victim way, or fill the NT buffer
Poisoned-set miss Set poison flag set, and the piece is none of the hits above No allocation (see the section on errors)
================= ============================================================ ============================================================================

A sector miss is placed in the NT buffer when the hint of the sector for
the requesting partition is non-temporal, or when the victim order finds no
candidate way. Otherwise a victim way is chosen, its sector is evicted, and
the new sector is installed in that way with every subsector absent except
the one being filled. A miss whose chosen way is busy waits for that way
(see the section on busy victim ways) and is never placed elsewhere because
of it. A subsector miss always fills the main array, whatever the hint.

A sector is installed in the main array only when none of its subsectors is
held in the NT buffer. Before the installation, every buffered subsector of
the sector leaves the NT buffer: a dirty or poisoned one is written back to
far memory, charged to the installing partition, and a clean one is dropped
with no far write. The hint table is not changed. The subsector is then
absent in the new way, and its next lookup is a subsector miss whose far
read waits for that write-back, so no read can find two copies.

A fill brings one subsector from far memory. For a read piece the
subsector becomes clean and the piece is answered from the fill. For a
partial write the write data is merged into the fetched subsector under its
strobes, and the subsector becomes dirty. A full write needs no far read,
and the subsector becomes dirty at once. The merged or written subsector is
then written whole to near memory or to the NT buffer.

Every write piece makes its subsector dirty, even when none of its strobes
is set. A full write to a poisoned subsector makes it dirty and clears the
poison. A partial write to a poisoned subsector writes its bytes to near
memory and leaves the subsector poisoned. A poisoned NT buffer entry
behaves in the same way.

Eviction
--------

When a victim way is replaced, its dirty and poisoned subsectors are read
from near memory and written to far memory, and its clean subsectors are
dropped. A victim with no dirty or poisoned subsector leaves with no near
read and no far write. The sector leaves the tag when the new sector is
installed, without waiting for its write-back, and later requests to the
evicted sector see the written-back data (see the section on ordering).

The reuse bit of a way is cleared when a sector is installed, and set when
a lookup (read or write) finds its subsector clean or dirty in that way.
When a victim is evicted, its reuse bit is written to the hint table (see
the section on temporality).

Critical beat first
-------------------

A fill reads the subsector as one WRAP burst of four 64-byte beats that
starts at the critical beat, which is the 64-byte beat holding the first
byte of the piece in burst order. The data of a read piece is forwarded to
the slave port as each far beat arrives, so the first R beat of a missing
piece does not wait for the rest of the subsector.

Memory traffic
==============

Near memory
-----------

Near memory is addressed by set, way and 4 KiB offset (see the section on
address decomposition). Every near burst is INCR with 64-byte beats and
lies within one subsector. The near transfers are the following.

=================== ===== ============================= ====== =============
Cause               Dir   Start address                 Beats  Strobes
=================== ===== ============================= ====== =============
Read hit            Read  First 64-byte block addressed 1 to 4 None
Write hit           Write First 64-byte block addressed 1 to 4 Bytes written
Fill or full write  Write Subsector base                4      All set
Write-back read-out Read  Subsector base                4      None
=================== ===== ============================= ====== =============

A hit covers the 64-byte blocks that the beats of its piece address. A
write hit sends a beat for each of them under the strobes of the piece,
whether or not a strobe of that block is set, and it is sent even when no
strobe of the piece is set. A partial write to a poisoned subsector is
sent as a write hit. Every write-back of a main-array subsector, poisoned
ones included, reads it from near memory first, and a fill is written
whole to near memory even when its far read failed or returned poison. NT
hits, fills into the NT buffer, poisoned read hits and misses in a
poisoned set cause no near traffic. Near IDs are chosen freely by the
block. Near memory may return responses with different IDs in any order,
and must return responses with one ID in order.

Far memory
----------

Every far transfer lies within one subsector. The far transfers are the
following.

============================ ===== ========================== ====== ===== ========== ========================================================================================
Cause                        Dir   Start address              Beats  Burst Strobes    WUSER
============================ ===== ========================== ====== ===== ========== ========================================================================================
Fill                         Read  Critical 64-byte beat      4      WRAP  None       None
Write-back                   Write Subsector base             4      INCR  All set    1 on every beat of a poisoned subsector, and on a beat whose near read returned an error
Write miss in a poisoned set Write First 64-byte beat touched 1 to 4 INCR  As written 1 on every beat whose strobes are not all set
============================ ===== ========================== ====== ===== ========== ========================================================================================

Write-backs come from main-array evictions, from NT buffer entries that are
displaced, and from clean operations. Far IDs are chosen freely by the
block. Far memory may return responses with different IDs in any order.

Ordering
========

Response order
--------------

R data of one ID on one slave port is returned in the order of the ARs,
and B responses of one ID in the order of the AWs. Different IDs and
different ports are independent. A write piece is complete when its data
has been written to near memory (near B received) or to the NT buffer, or,
for a write miss in a poisoned set, when the far B has been received. The
B of a burst is returned when all of its pieces are complete.

A request waits in its partition queue at the port until it is chosen by
the port's ingress arbiter. No read leaves its partition queue ahead of an
older read of the same port with the same ID, and no write leaves ahead of
an older write of the same port with the same ID, whatever their
partitions. Reads and writes are kept apart for this rule.

Blocking at a shared port
-------------------------

An AXI address channel is accepted in order, and the tables that hold a
port's requests are shared by its partitions. They are listed below.

=================== ======= ======================================================
Table               Entries Held
=================== ======= ======================================================
AR intake queue     2       From the AR handshake until the AR is split
Read burst table    48      From the first piece of a burst until its last R beat
Read piece table    64      From the split of a piece until its last R beat
AW intake queue     2       From the AW handshake until its last W beat
Write burst table   16      From the first W beat of a burst until its B
Write data buffer   32      From the first W beat of a piece until it is complete
=================== ======= ======================================================

The AR at the head of the intake queue is split one piece per cycle, and
each piece needs a free read piece entry, and the first piece of a burst a
free read burst entry as well. A W beat that starts a piece needs a free
write burst entry (for the first piece of a burst) and a write data buffer
slot of its partition. Pieces that wait in a partition queue, for a
tracker token, reorder space, an older burst of the same ID or R
backpressure, keep their entries.

One partition's pending pieces stop another partition's AR exactly when the
read burst or read piece table is full at the moment an AR of any partition
is at the head of the AR intake queue. That AR is not split, the ARs
behind it wait, and s_arready falls once the intake queue is full. In the
same way, an AW of another partition waits when the write burst table is
full, or when the AW at the head of the AW channel needs a write data
buffer slot that its partition cannot take. The reorder buffer and the
write data buffer reserve space for each partition, but the burst and piece
tables are not reserved, because on an in-order channel a reserve cannot
help a partition whose AR is queued behind an AR that has no room.

A partition is therefore never stopped by another partition's queued misses
when the upstream keeps the following limit at each port, which AXI gives
the port no means to enforce on one partition alone.

* At most 48 read bursts and 64 read pieces are outstanding, counted from
  the AR handshake to the last R beat.
* At most 16 write bursts are outstanding, counted from the AW handshake to
  the B handshake, and the write pieces whose data is buffered fit the
  write data buffer: one slot for each partition and the shared slots for
  the pieces above that.

A partition that keeps within a share of these limits that the upstream
assigns to it (for example an equal share of 3 read bursts and 4 read
pieces per partition in the large build, 6 and 8 in the small build) is
then never blocked by another partition that also keeps to its share. The
guarantee also needs the partitions of a port to use different AXI IDs,
because a read never leaves its partition queue ahead of an older read of
the same ID (see above). Once split, a partition's pieces compete with
other partitions only in the ingress arbiter, which serves each other
eligible partition for at most its weight in pieces before it, for reorder
slots and tracker entries above the partition's reserves, and in the R
sequencer, which takes ready bursts in round robin.

Data order
----------

The pieces to one sector are performed in the order in which they are
decided in the tag pipeline, and that order is called the sector order. A
piece reads or writes all of its bytes at one point of the sector order.
Each byte returned by a read piece is the value written by the last write
piece ahead of it in the sector order, or the far-memory value when no
write has been performed since reset. The sector order among requests that
are not ordered by AXI is free, as described below.

A write whose B has been returned is ahead, in the sector order, of every
read and write whose address handshake comes after that B handshake, on
any port. Writes of one ID on one port to one address are performed in AW
order. A read and a write that are in flight at the same time on different
ports, or with different IDs, or as an AR and an AW of the same ID, are
ordered freely. Each piece of the read then returns either all or none of
the overlapping bytes of each write piece.

Far memory receives the write-backs of one subsector in the order in which
their records were created. A far write-back waits only for older live
write-back records of the same subsector. A far read of a subsector is not issued while
a write-back of that subsector has not been acknowledged (B received), so
a refill always sees the written-back data.

Meeting points
--------------

The table below lists every place where requests can meet on one address
or one resource, and its outcome.

========================================================= ===================================================================================================
Meeting                                                   Outcome
========================================================= ===================================================================================================
Pieces to one sector from several ports or IDs            They form a chain in the sector order. The order among them is free.
Read hits to one sector with no chain                     They stream at the lookup rate and are not serialized.
Read and write of one subsector                           Ordered as above. The read sees all or none of each write piece.
Partial write to an absent subsector and a read           One fill serves both. The read returns the merged data only if the write is ahead of it.
Same-ID writes in different partition queues              Leave the port in AW order and are performed in that order
Same-ID reads in different partition queues               Leave the port in AR order and return data in that order
Lookup refused for capacity, record, NT slot or credit    Replays and keeps its place at the head of its chain, so no younger piece to the sector passes it
Piece whose subsector is still being moved                Replays until that fill, write or read-out has ended
Victim choice against a sector in use                     A busy way is never evicted. The miss waits until the way is no longer busy, then chooses again.
Sector miss whose chosen way is busy                      Waits as above. It is not placed in another way or in the NT buffer because of the busy way. A way whose fill has not been issued is passed over once the record search sees it (see Victim order).
Misses of one bank waiting for busy ways                  One at a time holds the bank's lock, which passes to the next waiter in rotating order of tracker entry. Each is placed within the bound of the section on busy victim ways.
Hit to a way locked by a waiting miss                     Replays while the way is locked, and misses once a holder has evicted its sector
Sector installed while one of its subsectors is buffered  The buffered subsector is written back (dirty or poisoned) or dropped (clean) before the install
Eviction while another subsector of the sector is filling A miss passes over the way until the fill is issued. A miss that chooses it later waits until the fill has ended, and then evicts the sector with that subsector.
Read hit, then an eviction of the same way                The near write of the new sector waits until the read has returned its data
Refill of a sector whose write-back is pending            The far read waits until the far write of that subsector is acknowledged
Dirty NT entry displaced while its sector refills         The refill waits for the write-back, as above
NT entry hit while another bank displaces it              A hit pins the entry until its access is done, so it is not displaced
Read hit to an NT entry, then a write to it               The write's data is placed only after every earlier read hit that pinned the entry has read
Two banks filling the NT buffer in one cycle              Replacements are chosen at one point and never give the same entry twice
NT slot or near location with a read-out pending          No data is written there until the read-out has been read
Maintenance walk and traffic to one sector                A visit to a way in use is retried. Pieces decided before the visit are in the operation
Quota commit under traffic                                New limits apply at once to victim choice. Dirty data removed by the walk is written back.
Reset under traffic                                       Every transfer in flight and all dirty data are lost (see the section on reset)
========================================================= ===================================================================================================

Partitions and quotas
=====================

Every request belongs to the partition named on its AxUSER. Each partition
p has an active minimum MIN_p and maximum MAX_p in sectors, a way mask, a
tracker reserve, an ingress weight and a far-bandwidth share, programmed
through the shadow registers and applied by a commit. The occupancy OCC_p
is the number of valid main-array ways whose partition ID is p. It changes
when a sector is installed or leaves the main array, and NT buffer entries
are not counted. It never saturates or wraps, and the repair of a tag ECC
error keeps it equal to the tag rows as the section on errors states.

Victim order
------------

The candidates for a sector miss are the ways of the set that are in the
requesting partition's way mask, except the ways that hold a main-array
fill not yet issued to far memory (see the section on busy victim ways).
Whether a way is busy for any other reason plays no part in the choice.

When the requester r is at or above its maximum (OCC_r >= MAX_r), the only
candidates are its own valid ways, so a partition at its maximum replaces
only itself. Otherwise the candidates are taken in classes, and the first
class that holds a candidate is used. The classes are listed below in
order.

===== =========================================== ===========================================
Class Requester below its minimum (OCC_r < MIN_r) Requester at or above its minimum
===== =========================================== ===========================================
1     Invalid way                                 Invalid way
2     Way of a partition q with OCC_q > MAX_q     Way of a partition q with OCC_q > MAX_q
3     Way of another q with OCC_q > MIN_q         Way of the requester
4     Way of the requester                        Way of another q with OCC_q > MIN_q
===== =========================================== ===========================================

A way of another partition at or below its minimum is never a candidate,
so a partition below its minimum never loses a sector to another
partition's fill. When no class holds a candidate, the piece is filled into
the NT buffer. The way within the chosen class is picked by the tree
pseudo-LRU below.

Victim choices made by several banks in one cycle are approved together
in rotating bank order, which starts at bank 0 in the first cycle after
reset and advances by one bank every cycle. A choice whose victim belongs
to the requester changes no occupancy and is always approved. Any other
choice is approved when both of the following hold:

* MAX_r - OCC_r - G_r is greater than the number of banks ahead of it in
  this cycle's order whose choice would add a sector to r,
* the victim is invalid, or no tag error drop is pending and
  OCC_q - MIN_q - L_q - D_q is greater than the number of banks ahead of it
  whose choice would take a sector from the victim's partition q plus the
  number of maintenance visits in this cycle that would remove a way of q.

Here OCC is the occupancy after every installation, eviction and drop of
earlier cycles, and G_r and L_q count the choices approved in the cycle
before that add a sector to r or take one from q, as if each of them will
be used. D_q counts the maintenance visits of the cycle before that would
remove a way of q. A visit is counted whether it removes the way or is
retried. A tag error drop is pending from the cycle in which a lookup is
decided that finds a way whose repair decreases OCC_p (see Tag ECC) until
the cycle in which the error log takes the last such way of its row, that
cycle included. A lookup that replays instead of repairing holds
approvals in its decision cycle only. Corrected words and repairs that
leave OCC_p unchanged hold no approval. The quotas are those in force two
cycles before. Choices ahead are counted
whether or not they are approved. A choice that is not approved is
refused, and its lookup replays with its chain place kept. Approvals in one cycle can therefore refuse a choice that a
sequential order would allow, but never allow one that it would refuse.

Lookups of one set are decided in the order in which they reach the tag
bank, and each victim choice sees the installations, removals, pseudo-LRU
accesses and occupancy changes of every lookup of the set decided before
it. A miss is therefore placed where it would be placed if every lookup
decided before it had completed first, with two exceptions (see the
section on busy victim ways). A way whose fill has not been issued is
passed over, so placement can depend on when fills are issued. A miss
that holds a victim lock keeps its locked way while that way is in its
chosen class. With one request outstanding at the block, every fill of an
earlier request has been issued, because a read returns its data and a
write its B only after that, so every placement is the one that
performing its pieces in order gives.

Busy victim ways
----------------

A way is busy while any fill, write or read-out record covers one of its
subsectors, and for a few cycles while an older lookup of the same set that
hit the way or chose it as its victim is still in the tag pipeline. A busy
way is never evicted.

A main-array fill (a read miss or a partial write to an absent subsector)
waits from the decision of its lookup until it is issued to far memory,
when it takes a fill and eviction buffer (see Token buckets). A fill of a
partition with a share of 0 can wait for as long as other partitions keep
the far port busy. While a way holds such a waiting fill it is no
candidate for a sector miss. The way is passed over before the class and
pseudo-LRU choice, and a miss left with no candidate goes to the NT
buffer. A fill into the NT buffer holds no way and passes over none.

A sector miss whose chosen way is busy is not placed. It replays, keeping
its place at the head of its sector's chain, in the same way as a piece
whose subsector is still being moved, and it is looked up again once a
record of its set has ended. A replay that found the way busy only because
of an older lookup in the tag pipeline is looked up again without waiting
for a record. The new lookup makes the whole decision again from the state
of the set at that time, and it may choose another way, hit, or go to the
NT buffer by the rules above. The piece is counted once, when it is
placed. No single record or lookup keeps the way busy for long, because
no record waits for a request's lookup to end, and a lookup leaves the tag
pipeline within a few cycles. Other requests can still keep it busy one
after another, and the victim lock below bounds that.

This applies to every sector miss, including a later piece of a burst
whose chosen way is still busy with the fill of an earlier piece. Apart
from passing over a way whose fill has not been issued, a miss never
moves to another way or to the NT buffer because its way is busy, so
placement does not depend on when issued fills complete.

Each tag bank holds one victim lock, which passes between the misses of
the bank that wait. A sector miss waits when it is not placed because its
chosen way is busy or because a lookup of its set one cycle ahead of it
may install or drop a way. A waiting miss takes the lock when no miss of
its bank holds it, and otherwise it becomes a waiter of the bank. When the
holder is decided as anything other than a waiting miss (it is placed,
hits, goes to the NT buffer or finds its set poisoned), the lock passes at
once to the next waiter of the bank in rotating order of tracker entry,
counted from the holder's entry. The lock is free only while no miss of
the bank waits. The lock names the way that the holder chose at its last
pass, or the previous way when that pass saw an unsure view. A lock that
passes to a waiter keeps naming the previous holder's way until the new
holder's next pass. While a miss holds the lock the rules below apply.

* No other request streams from the locked way, writes or fills it, or
  places a sector in it. A hit or a sector miss of another request that
  would act on the way waits as if the way were busy, and a hit that
  waits in this way becomes a miss once the holder has evicted the sector.
* The holder's victim is the locked way whenever that way is in the class
  that the victim order chooses, whatever the pseudo-LRU bits. Otherwise
  the holder chooses by the rules above, and if it waits again the lock
  moves to the way that it chose.
* A sector miss of another request in the holder's set that would be
  decided one cycle ahead of a pass of the holder waits instead, so an
  install into another way of the set never makes the holder wait.
* Maintenance visits are not held by the lock.

A turn is the time for which one miss holds the lock. For a miss M that
waits, let n be the number of sector misses of its bank that wait at some
time during M's wait, M included, N the number of port requests
outstanding at the block, and B the longest time during M's wait that one
transfer keeps a candidate way of the bank busy, or 255 cycles if that is
longer. The parts of B are listed below.

* A fill counts from its issue until the near-memory B of its write. This
  covers the wait of its far AR behind earlier far ARs and write batches,
  the far-memory latency and the near write. The time a fill waits for
  far-memory tokens and for the far port before its issue is not counted,
  because its way is no candidate then, so B does not depend on the
  shares.
* A write counts from the decision of its lookup until the near-memory B
  of its write, including the time it is held in the fill and eviction
  engine for a buffer, an entry or a write-back record.
* A write-back read-out counts until its near-memory read data has
  returned.

The 255 cycles cover a miss whose chosen way was dispatched on one cycle
before the miss's record search, too late to be seen by it. The miss
waits for a record of its set. When that dispatch is a fill that waits
for far memory, no record of the set may end, and the miss is looked up
again 255 cycles after its decision.

No other miss holds the lock twice while M waits, so M holds it after at
most n - 1 turns of other misses, and every turn ends within
2 x (B + 64 + 8N) cycles. M is therefore decided as something other than
a waiting miss within

  W = n x 2 x (B + 64 + 8N) cycles

of the decision of its first wait. Measured at the ports, the wait starts
after the address handshake and the piece's first lookup, and the
response follows the placement. The bound holds while the conditions
below are met, and a test can arrange every one of them.

* No maintenance operation runs, no tag ECC error is found in the bank
  and far memory returns no read error. A maintenance visit or an error
  repair of the holder's set can make the holder wait again.
* No capacity approval of a waiting miss is refused. A choice whose victim
  belongs to the requester is always approved, one whose victim is
  invalid is approved while MAX_r - OCC_r is at least 8, and any other
  while OCC_q - MIN_q is at least 8 as well.
* No subsector of the holder's sector is in the NT buffer. Each buffered
  subsector is written back or dropped on a pass of its own before the
  install.
* The holder never waits for a dispatch place of its bank. The fill and
  eviction engine holds at most four dispatches of a bank, at most three
  of them in the wait class (see Token buckets), and frees a place as each
  one leaves. A holder that is a fill or evicts dirty data needs one of those three. A dispatch outside the class
  leaves as soon as a fill and eviction entry and a data slot are free,
  and later dispatches of the bank pass one that waits for far memory
  unless they name its sector or the sector that it writes back.

With one request outstanding no other lookup meets the lock, and the
holder chooses its pseudo-LRU victim on every pass, so placement is
unchanged.

Tree pseudo-LRU
---------------

Each set has W-1 pseudo-LRU bits for its W ways (15 in the large build and
7 in the small build), held in heap order. Node 0 is the root and node i
has children 2i+1 on the left and 2i+2 on the right. The leaves below the
last level of nodes are the ways 0 to W-1 from left to right, so in the
large build node 7 is above ways 0 and 1 and node 14 is above ways 14 and
15. A node bit of 0 points left and 1 points right, and the pointed side is
the side to replace next. Every bit resets to 0.

An access sets every node on the path from the root to the accessed way so
that it points away from that way. The accesses are every read or write
piece decided as a hit or a poisoned hit, and every installation of a
sector. A subsector miss, an NT buffer hit, a maintenance lookup and a
poisoned-set miss make no access.

A choice among candidate ways starts at the root. At each node it follows
the pointed side if that subtree holds a candidate, and the other side
otherwise, until it reaches a way.

Tracker reserves
----------------

Each piece holds one tracker entry from its allocation, when the bank
arbiter grants it, until it is done. A read hit is done when it is
dispatched to near memory, and a read miss is done when its far read is
issued, whether it fills the main array or the NT buffer. Both return
their data through the port's reorder buffer. Every other piece is done
when the fill and eviction engine reports it complete. The pool that
partitions can use is TRACKERS.POOL, which is the number of entries less
the two that the maintenance engine reserves. The shared part of the pool
is the pool less the sum of PART_RESERVE. A port may send a piece of
partition p when the entries of p, the pieces of p sent and not yet
allocated, and the reserve tokens of p at the ports number fewer than
PART_RESERVE_p, or when the port holds a shared token. An idle port keeps
its shared token, so that the first piece of a burst loads without
waiting, until the token is withdrawn by the rules of the section on the
reserved-tracker bound.

Ingress arbitration
-------------------

Each slave port keeps a read queue and a write queue for every partition,
filled in the order of the AR and AW channels. One piece per cycle is sent
from the port to the tracker. The port chooses among partitions by
weighted round robin, in which a partition keeps the grant for up to
PART_WEIGHT consecutive pieces before the grant moves on, and partitions
with no eligible piece are skipped. Reads and writes are arbitrated this
way separately, and the port takes the read and the write choice in turn
when both are present. A piece at the head of its queue is eligible only
when all of the following hold.

* The port holds a tracker token of its partition (see the section on the
  reserved-tracker bound).
* A read piece has space in the port's read reorder buffer, and a write
  piece has space for its data in the port's write data buffer.
* No older request of the same port, ID and direction waits in another
  partition queue.

The port keeps up to four free reorder slots staged and stages one more in
every cycle in which it holds fewer. A read piece is sent only when the
stage holds a slot for each 64-byte block that it touches, but its
eligibility does not depend on the stage. While any eligible read piece
lacks staged slots, the port loads no read piece and keeps the read turn,
so no write is loaded in its place either. Such a wait ends within four
cycles, because the space of the waiting piece's partition means that
enough free slots exist. A read piece that is split in a cycle in which its
partition queue is empty is sent in that cycle only if the stage and its
partition's space could take a piece of four blocks. Otherwise it is
queued and is eligible from the next cycle.

Each port's read reorder buffer holds 128 slots of 64 bytes. Four slots
(one subsector) are reserved for each partition of the build and the rest
are shared, which leaves 64 shared slots in the large build and 96 in the
small build. A read piece takes one slot for each 64-byte block it touches,
from its partition's reserved slots first, and frees them when its last R
beat has left the port. The write data buffer of each port holds 32 slots
of 256 bytes, one slot per piece. One slot is reserved for each partition
of the build and the rest are shared, which leaves 16 shared slots in the
large build and 24 in the small build. A write piece takes its slot at its
first W beat and frees it when the piece is complete.

Reserved-tracker bound
----------------------

A port loads a piece for the tracker only while it holds a token of the
piece's partition, and a loaded piece is never refused. The tracker keeps
a claim C_q for every partition q, which is the number of entries of q,
pieces of q loaded at the ports and not yet allocated, and reserve tokens
of q held by the ports. The unmet reserve of q is PART_RESERVE_q - C_q when
that is positive and 0 otherwise. The free part is TRACKERS.POOL less the
sum of the claims and less the shared tokens held by the ports. The
shortfall is the sum of the unmet reserves less the free part.

Tokens are given from registered counts by the rules below.

* A reserve token of q is given to a port that has a piece of q waiting
  while C_q is below PART_RESERVE_q.
* A shared token, valid for any partition, is given only while the
  shortfall is below zero. Each port holds at most one.
* A port waits for a shared token while it has a piece waiting of a
  partition whose reserve token it neither holds nor is given. While a port
  waits, shared tokens are given only to ports with such a piece, in
  rotating port order, and otherwise also to ports that hold none.
* While a port waits and the shortfall is zero, the shared tokens of the
  ports with no such piece are withdrawn at the next edge.
* A port that waits for a shared token gets one at most
  2 * SLAVE_PORTS + 1 cycles after its piece reaches the head of its queue
  (9 cycles in the large build and 5 in the small build), provided that in
  each of those cycles the reserves do not change and an entry of the
  shared part is free or held as a shared token by another port with no
  piece that needs it.
* No token is given beyond the free part, so every loaded piece has an
  entry.

While the shortfall is zero or less, a reserve token arrives at most two
cycles after the piece of q reaches the head of its queue.

A partition p with a piece at the head of one of its queues at a port gets
a tracker entry within T_p cycles, where::

    T_p = 2 * (G_p + 2) * (3 * SLAVE_PORTS + 1) + 2
    G_p = sum of max(PART_WEIGHT_q, 1) over the partitions q other than p

Each bank arbiter rotates over three kinds of requester (woken chain heads,
due replays and port requests) and takes port requests round robin over the
ports, so the piece at the head of a port's two-entry request queue is
taken within 3 * SLAVE_PORTS + 1 cycles. Once p holds its token, the port's
weighted round robin loads at most G_p pieces of other partitions of the
same direction before p, and the port alternates between its read and its
write choice, so at most 2 * G_p + 1 pieces are loaded ahead of p's piece,
behind at most two pieces already queued. The piece is therefore taken
after at most 2 * G_p + 4 takes. The two further cycles are the token. The
bound is counted from the cycle in which the piece reaches the head of its
queue to the cycle in which its entry is allocated.

A wait for staged reorder slots loads no piece, so it does not change that
count, and it lasts at most four cycles. A piece is therefore loaded at
most five cycles after the later of the load of the piece ahead of it and
the take that frees its entry in the two-entry queue. Let B be
3 * SLAVE_PORTS + 1, and let t_j and l_j be the cycles in which the j-th
piece is taken and loaded. Suppose that t_j <= t_0 + j * B and
l_j <= t_0 + (j - 1) * B for every j up to k. Then piece k + 1 is loaded by
t_0 + (k - 1) * B + 5, which is no later than t_0 + k * B because B is at
least 5 in both builds. It is therefore queued when piece k is taken, and
t_(k+1) <= t_0 + (k + 1) * B. The waits for the stage are hidden behind
the takes, and T_p holds with no further cycles. The bound holds under
these assumptions.

* C_p + W_p <= PART_RESERVE_p while the piece waits, where W_p is the
  number of ports at which a piece of p is at the head of a queue.
* The reserved reorder slots (or the reserved write data slot) of p at that
  port are free.
* No older request of the same port, ID and direction waits in another
  partition queue.
* Every bank accepts one lookup per cycle.
* The weights do not change while the piece waits, and the shortfall is
  zero or less. A commit that raises the reserves is covered below.

At the ports the bound is seen on a read hit. Let the AR of a read burst
of p complete its handshake in cycle h, at a port where no other read of p
and no other read with the same ID is outstanding. If the first piece of
the burst is a hit, its near AR is presented (m_near_arvalid asserted) in
cycle h + T_p + 24 at the latest, which is 468 cycles in the large build
and 152 in the small build at the reset weights. The 24 cycles are at most
16 for the split of an AR ahead of it in the intake queue, one for the
piece to reach the head of its queue, and 7 from the allocation through
the tag pipeline to the near AR. This holds under the assumptions above
and the conditions below.

* The port keeps the upstream limits given in the section on blocking at
  a shared port.
* No other request to the sector of the piece is in flight, no tag ECC
  error is found in its bank, and no maintenance operation, commit walk or
  poison clear runs.
* The near port of the piece has no other read outstanding, and it
  presents no other AR, from cycle h until the near AR of the piece.

A miss shows its allocation at no port within a bound, because its far
read also waits for far tokens and fill buffers.

The bound for the reset weights and for one weighted case is given below.

===================================== ============ ============
Weights                               Large build  Small build
===================================== ============ ============
All 1 (reset)                         444 cycles   128 cycles
All 15                                5,904 cycles 1,500 cycles
===================================== ============ ============

Reserve changes
---------------

A commit that raises reserves can make the shortfall positive, because the
entries that partitions hold above their old reserves cannot be taken back.
From the cycle in which the commit takes effect and while the shortfall is
positive, the tracker gives no shared token, withdraws at the next edge
every shared token that a port holds, and gives at most one reserve token
per cycle, only while the free part is not empty. A piece that a port
loads under a shared token in the cycle in which the commit takes effect
is counted in its partition's claim and is allocated as usual. Once the
shortfall is zero or less, shared tokens are again given and withdrawn by
the rules of the section on the reserved-tracker bound.

The shortfall then falls by one for every shared token withdrawn and for
every entry released by a partition whose claim exceeds its reserve, and
nothing else raises it before the next commit. Let S be the shortfall in
the cycle after the commit takes effect. S is at most the shortfall just
before the commit plus the sum over the partitions of the amount by which
the commit raised PART_RESERVE. The shortfall just before a commit is zero
or less unless an earlier commit left it positive.

A piece of p that is at the head of one of its queues when the commit
takes effect, or that reaches it later, gets a tracker entry within T_p
cycles counted from the latest of these cycles, under the assumptions
above other than the shortfall:

* the cycle in which the commit takes effect,
* the cycle in which the piece reaches the head of its queue,
* when S is positive, the cycle of the S-th release after the commit of
  an entry held by a partition whose claim exceeds its reserve.

For example, in the large build with the reset weights and S at zero or
less, a piece of p that waits at the commit is allocated at most 444 cycles
after it. An entry is released when its piece is done (see the section on tracker
reserves), so the time those releases take depends on far memory and on
the regulation of the partitions that hold the entries, and it is not
bounded by the tracker.


Far-memory bandwidth shares
===========================

Every far byte is charged to one partition. A fill is charged to the
requester. A write-back of a main-array victim, or of a displaced NT buffer
entry, is charged to the partition whose fill caused it. A write-back made
by a clean operation or a commit walk is charged to the partition of the
sector, and a write miss in a poisoned set to the requester.

Token buckets
-------------

Let SUM be the sum of PART_SHARE over the partitions of the build. Each
partition p has a token bucket that gains PART_SHARE_p tokens every cycle
and holds at most 64 * SUM tokens. A far transfer of b beats costs b * SUM
tokens, so a partition's tokens pay for PART_SHARE_p / SUM of the 64 bytes
per cycle that the far port carries. A partition is eligible when its
bucket holds the cost of its next transfer. The cost is taken from the
bucket when the transfer is issued, and a bucket never goes below zero.

Eligible partitions with work are served by deficit round robin with
quanta in proportion to their shares, so the bytes delivered stay in
proportion to the shares even when the far port delivers less than its
peak. When no eligible partition has work, the partitions with work are
served in the same proportion without waiting for tokens, so the port
never idles while work waits. A partition with a share of 0 is served only
in that case. A partition that holds tracker entries but has no far transfer
waiting when the quanta are renewed still gains its quantum while its
deficit is below one quantum, so it never holds two. Its next miss is then
on its way, and a short gap between its misses must not give its turns to
the others. The partition must be eligible for this gain, with the cost
of a four-beat transfer (4 x SUM tokens) as its next cost, unless no
eligible partition has work and the quanta go to every partition with
work. Other details of the deficit round robin are free.

Fills take a fill and eviction buffer when they are issued, so a fill that
waits for tokens holds no buffer. A fill leaves its tag bank's dispatch
places when it starts to wait for far issue, so it holds no place then
either. Only the holds below, or no free fill and eviction entry, keep a
dispatch in its place. Fills hold at most 40 of the 48 buffers.
Write-arounds, and writes that evict dirty data until that data has been
read out, count against the same 40, and such a write is held back while
39 or more buffers count against the limit. A fill or write-around is
also held back while a write-back of its subsector is unacknowledged (see
Data order), and a dispatch that carries a write-back while no write-back
record is free. The later dispatches of the same tag bank pass a dispatch
that is held back in these ways, except those that name its sector or the
sector that it writes back, which keep their order.

Each tag bank may have four dispatches in the fill and eviction engine.
At most three of them may be in the wait class, which holds every
dispatch that can be held back for far memory:

* a fill, including a fill of the NT buffer,
* a write-around (a write miss in a poisoned set, which is written to
  far memory and not placed),
* a dispatch that carries a write-back (an eviction of dirty data, a clean
  by maintenance, a write-back from the NT buffer),
* a dispatch that names, as its sector, the sector or the write-back
  sector of a dispatch of its bank in the class that is still queued.

One place of each bank is therefore always free for, or taken by, a
dispatch outside the class. A write hit, a full write or NT write that
evicts no dirty data, a poison read and an NT buffer hit are outside the
class unless they are ordered behind a queued dispatch in it. Such a
dispatch is held back only while no buffer or fill and eviction entry is
free, whatever the fills hold. A dispatch in the class, for example
another partition's fill, can still wait for one of the three places
while other dispatches in the class that are held back for far memory
take them.

Read and write batching
-----------------------

The far port alternates between read batches and write batches, because
every change of direction costs far memory a turnaround. A write batch
starts when 8 or more write-back subsectors wait in buffers, or when no
read is waiting. It ends when no write waits, or when fewer than 2 wait
and a read is eligible. A write batch is also forced when the buffers kept
for write-back read-outs are full or a fill waits behind a write-back
record. A forced batch ignores tokens and watermarks until the condition
has cleared, so the buffers cannot deadlock.

Temporality and the NT buffer
=============================

The bypass path follows "On effective data supply for multi-issue
processors" (Section 3). A sector is temporal when one of its subsectors
was found valid again during its lifetime in the main array, and the hint
recorded at its eviction decides whether its next miss is placed in the
main array or in the NT buffer.

Hint table
----------

The hint table has 4,096 one-bit entries (1 is non-temporal), in four
slices of 1,024, one per tag bank. The entry for sector address PA[47:12]
and partition p lies in slice PA[13:12] at index::

    PA[23:14] ^ PA[33:24] ^ PA[43:34] ^ {PA[47:44], p[3:0], 2'b00}.

Every entry resets to temporal (0). The table is written and read at the
points below.

======================================= =============================================================
Event                                   Action on the hint table
======================================= =============================================================
Sector miss                             Read the entry of the sector and the requesting partition
Victim evicted from the main array      Write the entry of the victim sector and its partition: 1 if its reuse bit is clear, 0 if set
NT buffer entry displaced               Write 0 to the entry of the displaced sector and its partition
Maintenance or error invalidation       No change
======================================= =============================================================

NT buffer
---------

The NT buffer is a 64-entry fully associative buffer of subsectors, probed
by every lookup in parallel with the main array. A fill replaces an
invalid entry if there is one, and otherwise the least recently used entry
that is not pinned. A hit (read or write) or a fill makes an entry the most
recently used. An entry is pinned from the lookup that hits or fills it
until that access is done, and an entry filled by a read miss until its
data has been written into the buffer. A lookup that finds its subsector
in a pinned entry replays. When every valid entry is pinned and none is
invalid, the lookup is refused and replays. At most one fill in the whole
block is given an entry in a cycle, and a fill refused for that reason
replays.

A displaced entry that is dirty or poisoned is written back to far memory,
charged to the partition whose fill displaced it, and a clean one is
dropped with no far write. A dirty or poisoned entry keeps its subsector
until its data has been read out for the write-back, and lookups of that
subsector replay meanwhile. The new subsector is written into the entry
only after that read-out.

Every NT hit and NT fill takes ownership of its sector, so accesses to one
buffered subsector are performed one at a time in the sector order. A
write to an entry is therefore placed only after every earlier read hit of
that entry has read its data.

Worked sequences
----------------

In a partition whose way mask holds one way, with two sectors a and b of
one set, the sequence (ab)^n gives three misses. The first a and b miss,
b evicts a with its reuse bit clear, so the second a is placed in the NT
buffer, and every later access hits. The sequence (a^n b)^n gives four
misses, two for a and two for b, which matches the non-temporal rows of
Tables 1 and 2 in "On effective data supply for multi-issue processors"
(Section 3.3).

Maintenance
===========

Operations
----------

A maintenance operation acts on every main-array way and every NT buffer
entry in its scope. The scope is a range of sector addresses, the sectors
of one partition (by the partition ID held with the way or entry), or the
whole cache. The effect on each subsector of a way in scope is given below.

================ ======================== ===================================== =============== ======================================
Operation        Dirty subsector          Poisoned subsector                    Clean subsector Way afterwards
================ ======================== ===================================== =============== ======================================
Clean            Written back, then clean Written back with poison, then absent Unchanged       Valid unless every subsector is absent
Invalidate       Discarded                Discarded                             Discarded       Invalid
Clean-invalidate Written back             Written back with poison              Discarded       Invalid
================ ======================== ===================================== =============== ======================================

An NT buffer entry in scope is treated as a way with one subsector.
Maintenance does not change the hint table, the pseudo-LRU bits, the reuse
bits or the set poison flags, and its lookups are not counted as hits or
misses. Its write-backs are charged to the partition of the sector.

Walk
----

The maintenance engine visits every way of every set once per operation,
in all four banks at once. Each visit enters its bank's pipeline as an
internal lookup beside the port traffic, and its write-backs use one of
the two tracker entry numbers reserved for maintenance. A visit to a way
that is in use (a fill, write or read-out still moving its data, or a
lookup that has claimed it) is retried later, and the walk moves on
meanwhile. A piece decided after the visit of its way is outside the
operation. The order in which ways are visited and the time a walk takes
are free. With no traffic a walk takes about SETS * WAYS / 4 cycles.

After the sets, the walk visits the 64 NT buffer entries one at a time. A
visit to an entry that is pinned or whose data is still being read out is
repeated until the entry is free. A clean of a dirty or poisoned entry
writes it back, and the entry is busy until its data has been read out.
The NT buffer part of a walk is not counted in the cycles above and takes
about 64 * 10 cycles with no traffic.

Completion
----------

An operation is complete when the walk has ended and every write-back
record that was live at that moment, whatever created it, has been
acknowledged by far memory. At completion, every write whose B was
returned before MAINT_CMD was written, to a sector in scope, has reached
far memory (clean and clean-invalidate) or has been discarded
(invalidate). After a whole-cache clean with no traffic, far memory holds
the same data as the reference image.

Commit walk
-----------

An accepted commit applies its new limits at once and then walks every
set of the main array. A sector of partition p in a way outside p's new
way mask is clean-invalidated. While OCC_p is above p's new maximum, every
sector of p that the walk visits is clean-invalidated. Which sectors of an
over-maximum partition are removed is free. A partition at its maximum
replaces only its own ways, so at the end of the walk every partition lies
inside its way mask and at or below its maximum, and no dirty data has been
lost. The walk completes as a maintenance operation does. It is shown only
in STATUS.COMMIT_BUSY and INT_STATUS.COMMIT_DONE, and MAINT_BUSY,
MAINT_STATUS and INT_STATUS.MAINT_DONE do not change. Tracker reserves,
weights and shares need no walk. A partition holding more tracker entries
than its new reserve keeps them until they are done.

Errors
======

Partition ID out of range
-------------------------

A burst whose AxUSER is not a partition of the build is answered at the
port and never enters the tracker. A read gets one R beat per beat of the
burst with SLVERR, data zero and RUSER 0. A write has its W beats accepted
and discarded, and gets one B with SLVERR. The responses keep the per-ID
order of the port. INT_STATUS.PART_ERR is set, and no counter changes.

Memory errors
-------------

An error response is SLVERR or DECERR. When RUSER is 1 on a slave R beat,
the data of that beat is undefined. Memory errors are handled as listed
below. A B of a slave write burst is SLVERR when any of its pieces got an
error, and OKAY otherwise.

=================================== =============================================================================================== ================== ===========
Event                               Response at the slave port                                                                      Cache state        Interrupt
=================================== =============================================================================================== ================== ===========
Far R error on a fill               SLVERR and RUSER 1 on each R beat with data from the failed beat, SLVERR on B of a merged write Subsector poisoned FAR_RD_ERR
Far R beat with RUSER 1             OKAY and RUSER 1 on each R beat with data from that beat                                        Subsector poisoned None
Far B error on a write-back         None                                                                                            Unchanged          FAR_WR_ERR
Far B error on a poisoned-set write SLVERR on B                                                                                     Unchanged          FAR_WR_ERR
Near R error on a read hit          SLVERR and RUSER 1 on each R beat with data from the failed near beat                           Unchanged          NEAR_RD_ERR
Near R error on a read-out          None, and the far write beat carries WUSER 1                                                    Unchanged          NEAR_RD_ERR
Near B error                        SLVERR on B for every write piece in that near write                                            Unchanged          NEAR_WR_ERR
=================================== =============================================================================================== ================== ===========

After a near B error the content of that near location is undefined until
it is written again, because near memory carries no poison. Near-memory
data protection is not part of this design. After a far B error the far
content of that subsector is what far memory holds, and a later refill
returns it unmarked. FAR_WR_ERR is the only report.

Tag ECC
-------

Each way of a tag row holds two SECDED codewords, the identity word (tag,
partition ID and a present bit) and the state word (valid bits, dirty bits,
reuse bit and a copy of the partition ID), and each row has a third
codeword for its set poison flag. The present bit is 1 while the way is
valid. Both copies of the partition ID and the present bit are written
with every row, so either word alone tells whether the way is counted in
the occupancy and to which partition. Every
lookup decodes every codeword of the row it reads, so an error is found
in any way of the set, whichever sector the lookup is for.

The row of set s is held in tag bank s[1:0] at RAM address s >> 2. Way w
occupies bits [w*C+C-1 : w*C] of the row, and the poison flag codeword
follows the last way at bit WAYS*C. The fields of a way are placed as
below, where I is the width of the identity data (the tag width, the
4-bit partition ID and the present bit). The order of the bits inside a
data field and the
check matrix are left to the implementation, so a test that injects
errors relies only on which bits belong to which codeword.

====================== =========== ======= ======= ==============
Field                  Offset      Large   Small   Small, 256 sets
====================== =========== ======= ======= ==============
Identity data          0           28      30      33
Identity check bits    I           7       7       7
State data             I + 7       37      37      37
State check bits       I + 44      7       7       7
Way field (C)                      79      81      84
Poison flag            WAYS*C      1       1       1
Poison flag check bits WAYS*C + 1  3       3       3
Row                                1268    652     676
====================== =========== ======= ======= ==============

The pseudo-LRU bits of set s are held in a separate array of bank s[1:0]
at address s >> 2, with node i in bit i.

A single-bit error in any codeword is corrected, the row is rewritten with
the corrected word, ERR_CE_COUNT is increased by one and INT_STATUS.TAG_CE
is set. Each error is counted once. A double-bit error is uncorrectable. It
is logged in ERR_LOG with the type, set and way given in the register
section, INT_STATUS.TAG_UE is set, and the way is repaired as the table
below states. A way that is invalidated leaves the main array with no
write-back. An empty way is repaired and logged like any other.

The repair and its effect on the occupancy OCC_p are given below for each
combination of the two words of a way. A good word is one that is correct
or corrected. A dirty bit is the dirty bit of any subsector, so a poisoned
subsector (valid 0, dirty 1) counts as dirty here, because its data is lost
and the copy in far memory is stale.

============== ============== ================ ======================================== ====================================== ====
Identity word  State word     Way as written   Repair                                   OCC_p                                  TYPE
============== ============== ================ ======================================== ====================================== ====
Good           Uncorrectable  Present bit 1    Every subsector poisoned, reuse bit 0    Unchanged, the way stays counted       3
Good           Uncorrectable  Present bit 0    The way stays empty                      Unchanged, the way stays uncounted     3
Uncorrectable  Good           Empty            The way stays empty                      Unchanged                              1
Uncorrectable  Good           No dirty bit     Invalidated                              Decreased by 1 for the state word's p  1
Uncorrectable  Good           Some dirty bit   Invalidated, set poison flag set         Decreased by 1 for the state word's p  2
Uncorrectable  Uncorrectable  Any              Invalidated, set poison flag set         See below                              4
============== ============== ================ ======================================== ====================================== ====

When both words of a way are uncorrectable, nothing that the row holds
tells reliably whether the way was counted or for which partition. OCC_p
is then decreased by 1 when the present bit and both partition IDs, as
read from the damaged words, name a valid way of partition p, and is left
unchanged otherwise. Both words fail only with at least two bit errors in
each, so OCC_p is exact for every error of up to three bits in a way
field, and a way whose two words both fail can leave it one off, as
ERR_LOG type 4 reports.

The valid-subsector count loses the valid subsectors of a way that is
invalidated or poisoned whole. When the state word is uncorrectable its
valid bits are unknown, and the count is decreased by the number of valid
bits as read from the damaged word, so it may be wrong for that partition
until the way is next invalidated.

Poison
------

A poisoned subsector is read as poison. Every R beat of a read piece that
hits it returns OKAY with RUSER 1, and no memory is read. It is written
back to far memory with WUSER 1 on all four beats. A full write clears the
poison.

While the poison flag of a set is set, a piece that does not hit (in the
main array or the NT buffer) allocates nothing in either. A read piece
returns OKAY with RUSER 1 on every beat and makes no far read. A write piece
is sent to far memory as a write of the 64-byte beats it touches, under
its own strobes, with WUSER 1 on every beat whose strobes are not all set,
and its B follows the far B. Hits in a poisoned set behave as usual. The
flag stays set until software writes POISON_CLEAR with the set, after
which misses allocate again. Clearing the flag does not change any way.

Counters
========

The per-partition counters follow the rules below exactly. A piece is
counted once, when it is decided, whatever the number of replays before.
Lookups made by maintenance, by a commit walk, by a poison clear or for an
internal fix-up are not counted, and bursts rejected for their partition ID
are not counted.

==================== =================================================================================== =========================================================
Counter              Increased by                                                                        Decreased by
==================== =================================================================================== =========================================================
CNT_HITS             1 for each read or write piece of p decided as a hit, poisoned hit or NT hit        Never
CNT_MISSES           1 for each piece of p decided as a subsector miss, sector miss or poisoned-set miss Never
CNT_FAR_RD           64 for each far R beat of a fill charged to p, error beats included                 Never
CNT_FAR_WR           64 for each far W beat charged to p, whatever its strobes                           Never
CNT_OCCUPANCY        1 when a sector of p is installed in the main array                                 1 when a way of p becomes invalid
CNT_VALID_SUBSECTORS 1 for each subsector of p that becomes clean or dirty from absent or poisoned       1 for each subsector of p that stops being clean or dirty
==================== =================================================================================== =========================================================

A way becomes invalid when it is evicted, invalidated by maintenance or by
an uncorrectable identity word, or cleaned while every subsector is
poisoned. An uncorrectable state word with a good identity word never
makes a way valid or invalid. The state counts change when the tag row
update is decided, so a filled subsector is counted valid before its data
has arrived. When no request is in flight, each count equals the value
that these rules give from reset or from the last clear, and
CNT_OCCUPANCY of p equals the number of valid ways of p in the tag rows
(the exception for a way with both words uncorrectable is given in the
section on errors).

Reset and initialization
========================

rst_n is sampled on the rising edge of clk and must be held low for at
least one cycle. From the first rising edge that samples rst_n low until
the first that samples it high, every VALID and READY output of the AXI
ports, PREADY and irq are low. Reset may be asserted at any cycle, in the
middle of traffic.

Reset returns every register to its reset value and clears the counters,
the snapshot copy, the error log and the interrupt status. It empties the
tracker, the port queues and buffers, the fill and eviction buffers and
records, and the NT buffer, and it clears the hint table. Every transfer in
flight is dropped with no response. Dirty data held in the cache is lost,
and far memory keeps only what reached it before reset. Near memory is not
cleared. The fabric masters and the memory controllers must be reset
together with the block, because a response that arrives after reset for
a transfer issued before it is not expected.

When reset ends, the initialization walk clears every tag row (all ways
invalid, with correct check bits, and the set poison flag clear), every
pseudo-LRU bit and every hint table entry. It writes one row and one hint
entry per cycle in each bank, with all four banks in parallel, so it takes
W = max(SETS / 4, 1024) cycles, as listed below. STATUS.INIT_BUSY reads 1
from reset until the walk has ended, and clears no later than W + 8 cycles
after the first rising edge at which rst_n is sampled high.

=================== ============ ==================
Build               Walk         INIT_BUSY at most
=================== ============ ==================
Large               2048 cycles  2056 cycles
Small               1024 cycles  1032 cycles
Small, 256 sets     1024 cycles  1032 cycles
=================== ============ ==================

No slave port asserts AWREADY, WREADY or ARREADY while INIT_BUSY is 1, and
no master port issues a transfer. A request presented in the first cycle
after reset waits, with its VALID held, until the walk ends. The APB port
works during the walk. A commit or a maintenance command written then is
rejected as busy, and a POISON_CLEAR is ignored.

Performance
===========

The read-hit latency is counted from the rising edge at which the AR
handshake completes on a slave port to the rising edge at which the near
AR handshake can first complete. It is at most 8 cycles for a read hit in
an otherwise idle block, with reorder space free and m_near_arready high.

The targets below are measured by the top-level tests.

================= ========================================================================================================================================================================================== =============================================================================================
Target            Conditions                                                                                                                                                                                 Required
================= ========================================================================================================================================================================================== =============================================================================================
Read-hit latency  Idle block, one read hit                                                                                                                                                                   8 cycles or fewer
All-hit bandwidth Large build, four ports reading hits spread evenly over the sets, 64-byte and 256-byte reads, near memory returning every read 60 cycles after its AR, in AR order, with READY always high 90% of 128 bytes per cycle or more
Isolation         Partition 0 holds a quarter of capacity and 16 reserved trackers and runs a reuse stream that fits it, while 15 partitions stream misses at full rate, arranged upstream as below          Hit rate within 2 points of its solo run, 99th-percentile read latency at most 1.3 times solo
Bandwidth sharing Far port oversubscribed, far memory at 150 cycles, over 200,000 cycles, arranged upstream as below                                                                                         Far bytes of each partition within 3% of its share
Far utilization   As above, with some partitions idle                                                                                                                                                        90% of the far port or more
================= ========================================================================================================================================================================================== =============================================================================================

The isolation and bandwidth-sharing results depend on the traffic upstream
of the block. Their targets apply when the upstream keeps the limits given
in the section on blocking at a shared port, with AXI IDs of its own for
each partition at a port, and when each partition keeps enough misses of
its own outstanding to use its share. The tests measure them with the
arrangements below, far memory at 150 cycles and near memory at 60 cycles
unless a row gives another latency. The bandwidth-sharing target is
measured in the six-partition arrangement and in the equal-reserve
arrangement (Equal reserves below), and far utilization in the
six-partition one.

================= ========================================================================================================================================================================================================================================================================================================================================================
Target            Upstream arrangement
================= ========================================================================================================================================================================================================================================================================================================================================================
Isolation         Every port carries partition 0 and the 15 miss partitions. Each miss partition keeps 2 reads of one piece in flight at each port (4 in the small build, which has 7 miss partitions). Partition 0 sends a 64-byte read every 4 cycles to the ports in turn, with at most 16 in flight at a port.
Bandwidth sharing Six partitions with shares 12, 8, 6, 4, 2 and 0 and reserves 28, 22, 18, 14, 10 and 0 (8, 6, 5, 4, 3 and 0 in the small build) keep at most 16, 10, 10, 6, 4 and 4 reads in flight. Each read is 64 bytes across a subsector boundary and needs two fills. In the small build each read takes a new sector and the window starts once the cache is full.
Equal reserves    Small build, near memory at 10 cycles. Eight partitions with shares 1, 4, 5, 5, 10, 3, 5 and 5 and a reserve of 3 each keep at most 3, 9, 11, 11, 20, 7, 11 and 11 reads of 64 bytes in flight, each in one subsector of a new sector.
================= ========================================================================================================================================================================================================================================================================================================================================================

Behaviour left free
===================

The points below are left to the implementation, and a test must accept
any choice.

* The order among pieces to one sector that AXI does not order, as stated
  in the section on ordering.
* Interleaving of R beats of different IDs, and the order of B responses of
  different IDs.
* The near and far IDs, and the order of near and far transfers other than
  what the ordering section requires.
* The data of an R beat with RUSER 1, other than a beat answered for a bad
  partition ID.
* The details of the deficit round robin, and the order within a batch.
* The order in which a maintenance or commit walk visits sets, the time it
  takes, and which sectors of an over-maximum partition a commit removes.
* Which invalid NT buffer entry a fill takes.

Registers
=========

The register file is an APB4 slave with a 16-bit byte address and 32-bit
data. Every register is one aligned 32-bit word.

Access rules
------------

PREADY comes from a register that is cleared at every rising edge that
samples rst_n low and set at every edge that samples it high. No transfer
can therefore complete at an edge after the first one that samples rst_n
low, up to and including the first one that samples it high. Outside reset
every transfer completes in its access phase with no wait state. PSTRB and
PPROT are ignored, and a write always writes all 32 bits.

A master may keep a transfer in its access phase through reset. The
transfer then completes at the end of the first cycle after reset (the
cycle that ends at the second rising edge that samples rst_n high), and it
is served as if it had been set up after reset, so a write takes effect. A
transfer whose access phase ends at the first edge that samples rst_n low
completes there, ahead of the reset, which then undoes a write. A transfer
set up in the first cycle after reset has no wait state, and the registers
can be read during the initialization walk.

A read returns the value that the register holds in the setup phase. A read
held across reset returns the value held in the cycle that ends at the
first rising edge that samples rst_n high, which is the register's reset
value.

PSLVERR is asserted with PREADY, in the last cycle of a transfer, for an
address that is not listed in the tables below. This covers holes inside a
block, the register blocks of partitions that do not exist in the build,
and an address with PADDR[1:0] not zero. A read that gets PSLVERR returns
zero and a write that gets PSLVERR has no effect. A write to a read-only
register is ignored without an error, and a read of a write-only register
returns zero.

The access types used in the tables are the following.

====== ==================================================================
Access Meaning
====== ==================================================================
RO     Read only. Writes are ignored.
RW     Read and write. Reads return the last value written.
WO     Write only. A write performs an action and the register reads 0.
W1C    Read, and write 1 to clear a bit. Writing 0 leaves a bit unchanged.
====== ==================================================================

Fields not listed are reserved. They read 0 and writes to them are ignored.
Register bits above a field's defined width are reserved in the same way,
so a value written beyond the field width cannot be read back.

Address map
-----------

The map is divided into four blocks.

=============== ======================================================
Address range   Contents
=============== ======================================================
0x0000..0x00FF  Identification, control, maintenance, errors, interrupt
0x0100..0x02FF  Per-partition configuration, stride 0x20
0x0400..0x07FF  Per-partition counters, stride 0x40
other           Unmapped (PSLVERR)
=============== ======================================================

The global registers are listed below.

======= ================ ====== ===================================================
Offset  Name             Access Contents
======= ================ ====== ===================================================
0x0000  ID               RO     Identification constant
0x0004  BUILD            RO     Ports, partitions and ways of the build
0x0008  SETS             RO     Number of sets
0x000C  CAPACITY         RO     Capacity in sectors
0x0010  TRACKERS         RO     Tracker entries and shared pool size
0x0014  RESOURCES        RO     Fill buffers, NT buffer entries, write-back records
0x0020  STATUS           RO     Initialization walk, commit, maintenance busy
0x0024  COMMIT           WO     Start a quota commit
0x0028  COMMIT_STATUS    RO     Result of the last commit
0x0030  CNT_SNAPSHOT     WO     Copy live counters into the readable copy
0x0040  MAINT_CMD        WO     Start a maintenance operation
0x0044  MAINT_START_LO   RW     Range start, PA[31:12]
0x0048  MAINT_START_HI   RW     Range start, PA[47:32]
0x004C  MAINT_END_LO     RW     Range end, PA[31:12]
0x0050  MAINT_END_HI     RW     Range end, PA[47:32]
0x0054  MAINT_STATUS     RO     Maintenance busy, done and rejected
0x0060  ERR_LOG          RO     First uncorrectable tag error
0x0064  ERR_CE_COUNT     RO     Corrected tag errors
0x0068  ERR_CLEAR        WO     Clear the error log or the corrected count
0x006C  POISON_CLEAR     WO     Clear the poison flag of one set
0x0070  INT_STATUS       W1C    Interrupt status
0x0074  INT_ENABLE       RW     Interrupt enable
======= ================ ====== ===================================================

Identification and build configuration
--------------------------------------

These registers are constants of the build. Their values for each build
are given in the table below, in which the small build with 256 sets is
the reduced configuration used for layout (``GK_PNR_SETS``).

=========== ============= =============== ============ ============ ============
Register    Field         Bits            Large        Small        Small, 256
=========== ============= =============== ============ ============ ============
ID          VALUE         [31:0]          0x474B0100   0x474B0100   0x474B0100
BUILD       SLAVE_PORTS   [3:0]           4            2            2
BUILD       NEAR_PORTS    [7:4]           2            1            1
BUILD       PARTITIONS    [12:8]          16           8            8
BUILD       WAYS          [20:16]         16           8            8
BUILD       SMALL         [31]            0            1            1
SETS        COUNT         [15:0]          8192         2048         256
CAPACITY    SECTORS       [17:0]          131072       16384        2048
TRACKERS    TOTAL         [7:0]           128          32           32
TRACKERS    POOL          [15:8]          126          30           30
RESOURCES   FILL_BUFFERS  [7:0]           48           48           48
RESOURCES   NT_ENTRIES    [15:8]          64           64           64
RESOURCES   WB_RECORDS    [23:16]         16           16           16
=========== ============= =============== ============ ============ ============

The whole BUILD word reads 0x00101024 in the large build and 0x80080812 in
the small build. CAPACITY is SETS times WAYS. TRACKERS.POOL is the number of
tracker entries that partitions can reserve or share. The two remaining
entries are reserved for the maintenance engine.

Control and status
------------------

STATUS reports the long-running activities of the block. It resets to
0x00000001 because the initialization walk starts when reset ends.

===== ================= ========================================================
Bits  Field             Meaning
===== ================= ========================================================
[0]   INIT_BUSY         The initialization walk is running. No slave port accepts a transfer.
[1]   COMMIT_BUSY       A quota commit is being checked or applied.
[2]   MAINT_BUSY        A maintenance operation is running.
[3]   POISON_CLEAR_BUSY A set poison flag is being cleared.
===== ================= ========================================================

Per-partition configuration
---------------------------

Each partition p of the build has one block of six shadow registers at
0x0100 + 0x20 * p. Partitions 8 to 15 do not exist in the small build, and
their blocks are unmapped. Offsets 0x18 and 0x1C of every block are
unmapped.

A write changes only the shadow copy, and a read returns the shadow copy.
The active copy used by the hardware is loaded from every shadow register
at once by an accepted commit. The reset values make the block usable
without a commit, and the active and shadow copies reset to the same
values.

====== ============= ====== ======= ========================== ==================================================
Offset Name          Access Bits    Reset                      Meaning
====== ============= ====== ======= ========================== ==================================================
0x00   PART_MIN      RW     [17:0]  0                          Minimum capacity in sectors
0x04   PART_MAX      RW     [17:0]  CAPACITY                   Maximum capacity in sectors
0x08   PART_WAY_MASK RW     [W-1:0] all ones (0xFFFF, 0x00FF)  Ways the partition may fill, bit w for way w
0x0C   PART_RESERVE  RW     [7:0]   0                          Tracker entries reserved for the partition
0x10   PART_WEIGHT   RW     [3:0]   1                          Ingress weight at every slave port, 1 to 15
0x14   PART_SHARE    RW     [7:0]   1                          Far-bandwidth share, relative to the sum of shares
====== ============= ====== ======= ========================== ==================================================

W is the number of ways of the build, so PART_WAY_MASK holds 16 bits in
the large build and 8 bits in the small build.

Commit
------

Writing COMMIT with GO (bit 0) set starts a commit. A write with GO clear
has no effect. The commit first checks the shadow registers of every
partition of the build against the rules below. If any rule fails, nothing
changes and the commit is rejected. Otherwise every active register is
loaded from its shadow in one cycle and the maintenance engine walks the
cache to enforce the new way masks and maxima (see the section on
maintenance). The commit ends when that walk is complete.

The rejection rules are listed below. Every rule that fails sets its bit
in COMMIT_STATUS.

=============== ===== ==================================================================
Field           Bit   Rejected when
=============== ===== ==================================================================
ERR_BUSY        8     INIT_BUSY, COMMIT_BUSY or MAINT_BUSY is set when COMMIT is written
ERR_MIN_MAX     9     PART_MIN > PART_MAX for some partition
ERR_MAX_CAP     10    PART_MAX > CAPACITY for some partition
ERR_MIN_SUM     11    The sum of PART_MIN over all partitions exceeds CAPACITY
ERR_RESERVE_SUM 12    The sum of PART_RESERVE over all partitions exceeds TRACKERS.POOL
ERR_SHARE_ZERO  13    The sum of PART_SHARE over all partitions is zero
ERR_MASK_ZERO   14    PART_WAY_MASK is zero for some partition
ERR_WEIGHT_ZERO 15    PART_WEIGHT is zero for some partition
=============== ===== ==================================================================

A commit that is rejected for ERR_BUSY is checked no further and does not
disturb the commit or maintenance operation already running. COMMIT_BUSY
is set in the cycle after a write to COMMIT that is not rejected for
ERR_BUSY, and is cleared when the result is reported. The checks take at most 32 cycles, so a rejection
other than ERR_BUSY is reported within 32 cycles of the write. A rejection
for ERR_BUSY is reported in the cycle after the write and leaves
COMMIT_BUSY as it was.

COMMIT_STATUS holds the result of the last commit reported. RESULT, the
error bits and PART are cleared when a commit starts. Each report replaces
the whole register, so the report of a running commit replaces an ERR_BUSY
rejection. When an ERR_BUSY rejection and the report of the running commit
fall in the same cycle, the register keeps the rejection, and the running
commit's result shows only in INT_STATUS.

======= ============ ===================================================================
Bits    Field        Meaning
======= ============ ===================================================================
[1:0]   RESULT       0 no commit since reset, 1 accepted and applied, 2 rejected
[15:8]  ERR_*        Rejection reasons, as in the table above
[19:16] PART         Lowest partition that fails ERR_MIN_MAX, ERR_MAX_CAP, ERR_MASK_ZERO or ERR_WEIGHT_ZERO, otherwise 0
======= ============ ===================================================================

An accepted commit sets INT_STATUS.COMMIT_DONE when its walk is complete,
and a rejected commit sets INT_STATUS.COMMIT_REJECT. Shadow registers may
be written while a commit runs. The new values take effect only at the
next commit.

Maintenance registers
---------------------

Writing MAINT_CMD starts a maintenance operation with the operands held in
MAINT_START and MAINT_END. Its fields are listed below.

======= ======= =====================================================================
Bits    Field   Meaning
======= ======= =====================================================================
[1:0]   OP      1 clean, 2 invalidate, 3 clean-invalidate, 0 rejected
[5:4]   SCOPE   0 address range, 1 partition, 2 whole cache, 3 rejected
[11:8]  PART    Partition for SCOPE 1
======= ======= =====================================================================

The range is given in sectors and is inclusive at both ends. It covers
every sector whose sector address PA[47:12] lies between the start and the
end. The range registers hold the address fields as follows, and their
bits [11:0] read 0.

=============== ======= ======= ===========================================
Register        Bits    Reset   Contents
=============== ======= ======= ===========================================
MAINT_START_LO  [31:12] 0       PA[31:12] of the first sector
MAINT_START_HI  [15:0]  0       PA[47:32] of the first sector
MAINT_END_LO    [31:12] 0       PA[31:12] of the last sector
MAINT_END_HI    [15:0]  0       PA[47:32] of the last sector
=============== ======= ======= ===========================================

A command is rejected when INIT_BUSY, COMMIT_BUSY or MAINT_BUSY is set,
when OP is 0 or SCOPE is 3, when SCOPE is 1 and PART is not a partition of
the build, or when SCOPE is 0 and the end lies below the start. A rejected
command changes nothing except MAINT_STATUS.REJECTED and
INT_STATUS.MAINT_REJECT.

MAINT_STATUS reports the operation.

===== ========= =======================================================================
Bits  Field     Meaning
===== ========= =======================================================================
[0]   BUSY      The operation is running (the same bit as STATUS.MAINT_BUSY)
[1]   DONE      The last accepted operation is complete. Cleared when an operation starts.
[2]   REJECTED  The last command was rejected. Cleared when an operation starts.
===== ========= =======================================================================

BUSY is set in the cycle after an accepted write. When the operation is
complete, BUSY is cleared and DONE and INT_STATUS.MAINT_DONE are set in the
same cycle.

Counter snapshot
----------------

The counter registers never show live values. They read a snapshot copy,
which is loaded from the live counters of every partition in one cycle, so
a set of counters read after one snapshot is always consistent. Writing
CNT_SNAPSHOT with TAKE (bit 0) set loads the copy. Writing CLEAR (bit 1)
set zeroes the live hit, miss and far-byte counters of every partition.
When both bits are set the copy is taken first, so no event is lost
between two intervals. The occupancy and valid-subsector counts are state
and are never cleared by software.

The snapshot holds every event counted before the cycle in which
CNT_SNAPSHOT is written. An event in that cycle is counted in the new
interval. Both copies reset to zero.

Per-partition counters
----------------------

Each partition p of the build has one block of counter registers at
0x0400 + 0x40 * p. The blocks of partitions that do not exist in the build,
and offsets 0x28 to 0x3C of every block, are unmapped. Every register is
RO and resets to zero. Event counters are 48 bits wide and wrap to zero.
The update rules are given in the section on counters.

====== ==================== ======= ===============================================
Offset Name                 Bits    Contents
====== ==================== ======= ===============================================
0x00   CNT_HITS_LO          [31:0]  Hits, bits 31:0
0x04   CNT_HITS_HI          [15:0]  Hits, bits 47:32
0x08   CNT_MISSES_LO        [31:0]  Misses, bits 31:0
0x0C   CNT_MISSES_HI        [15:0]  Misses, bits 47:32
0x10   CNT_FAR_RD_LO        [31:0]  Far read bytes, bits 31:0
0x14   CNT_FAR_RD_HI        [15:0]  Far read bytes, bits 47:32
0x18   CNT_FAR_WR_LO        [31:0]  Far write bytes, bits 31:0
0x1C   CNT_FAR_WR_HI        [15:0]  Far write bytes, bits 47:32
0x20   CNT_OCCUPANCY        [17:0]  Sectors held in the main array
0x24   CNT_VALID_SUBSECTORS [21:0]  Valid subsectors in the sectors held
====== ==================== ======= ===============================================

Sector utilization is CNT_VALID_SUBSECTORS / (16 * CNT_OCCUPANCY).

Error log and corrected errors
------------------------------

ERR_LOG holds the first uncorrectable tag error since the log was last
cleared. A later uncorrectable error sets OVERFLOW and leaves the other
fields unchanged.

======== ========= ================================================================
Bits     Field     Meaning
======== ========= ================================================================
[2:0]    TYPE      Kind of error, as in the table below
[7:4]    WAY       Way of the entry (0 for TYPE 5)
[28:16]  SET       Set of the entry
[30]     OVERFLOW  A further uncorrectable error was found while VALID was set
[31]     VALID     The log holds an error
======== ========= ================================================================

The error types are the following. The actions are described in the
section on errors.

==== ========= ========================================================================
TYPE Name      Error and action
==== ========= ========================================================================
1    ID_CLEAN  Identity word uncorrectable, no dirty bit set. The way is invalidated.
2    ID_DIRTY  Identity word uncorrectable, some dirty bit set (dirty or poisoned subsector). The way is invalidated and the set poison flag is set.
3    STATE     State word uncorrectable, identity word good. A valid way has every subsector poisoned, an empty way stays empty.
4    BOTH      Both words uncorrectable. The way is invalidated and the set poison flag is set.
5    FLAG      The set poison flag codeword is uncorrectable. The flag is taken as set.
==== ========= ========================================================================

ERR_CE_COUNT (bits [15:0]) counts corrected single-bit errors, one per
codeword corrected, and saturates at 0xFFFF.

Writing ERR_CLEAR with LOG (bit 0) set clears ERR_LOG to zero, and with
CE_COUNT (bit 1) set clears ERR_CE_COUNT. An error found in the same cycle
as the clear is recorded after it.

Writing POISON_CLEAR starts clearing the set poison flag of the set given
in SET (bits [12:0]). The clear is carried out as a lookup of that set
through the normal bank arbitration, and STATUS.POISON_CLEAR_BUSY is set
from the cycle after the write until the row has been written. A write is
ignored while POISON_CLEAR_BUSY or INIT_BUSY is set, or when SET is not
below SETS. Clearing the flag does not change the state of any way.

Interrupt
---------

The irq output is high while any bit is set in both INT_STATUS and
INT_ENABLE. It is driven from a register, so it rises in the cycle after
the status bit is set and falls in the cycle after the last enabled bit is
cleared. A status bit is set by its event whatever its enable, and an
event in the same cycle as a write that clears its bit leaves the bit set.

==== ============== =============================================================
Bit  Field          Set when
==== ============== =============================================================
0    TAG_UE         An uncorrectable tag error is found (logged or overflowed)
1    TAG_CE         A single-bit tag error is corrected
2    FAR_RD_ERR     A far R beat returns SLVERR or DECERR
3    FAR_WR_ERR     A far B returns SLVERR or DECERR
4    NEAR_RD_ERR    A near R beat returns SLVERR or DECERR
5    NEAR_WR_ERR    A near B returns SLVERR or DECERR
6    PART_ERR       A burst with a partition ID outside the build is answered SLVERR
7    MAINT_DONE     A maintenance operation completes
8    MAINT_REJECT   A maintenance command is rejected
9    COMMIT_DONE    An accepted commit completes
10   COMMIT_REJECT  A commit is rejected
==== ============== =============================================================

INT_STATUS resets to 0. INT_ENABLE has the same fields and resets to
0x0000007D, which enables the error bits 0 and 2 to 6 and leaves the
corrected-error and completion bits disabled.
