=====================================
Kayes-INR Interface Specification
=====================================

1. Design
=========

Kayes-INR sums gradient contributions from the members of a reduction group and returns the sum to every member.
Contributions are fp8 (E4M3 or E5M2), block-scaled fp8 with one shared scale per 32 elements, bf16 or fp16 (section 4.3).
A group can instead reduce by minimum or maximum, element by element (section 6.5).
A member sends one packet per chunk.
A chunk holds up to 16 rows of LANES elements (2,048 elements at the default build).
The engine accumulates the contributions in fp32 as they arrive, in any order, and when the last member of the chunk has been added it converts the sum to the group's output format and sends one result packet to every member.
An E5M2 sum group can instead be loaded as exact.
Its chunks are then accumulated in wide fixed point in a pair of slots, and the result is the exact sum rounded once, whatever the arrival order (section 6.7).
Up to SLOTS chunks are accumulated at a time, from up to 256 groups.

Groups are loaded by the host over AXI4-Lite.
A group's context names its members, the port each member is attached to, the reduction operator, the input and output formats and scales, the saturation policy, a timeout and a slot quota.

A group's collective is allreduce, reduce-scatter or all-gather (section 5.9).
In a reduce-scatter group every member contributes to every chunk and only the chunk's owner receives the result.
In an all-gather group only the chunk's owner contributes, and every member receives its contribution converted to the output format.
The owner of chunk c is the member of rank c mod N, so consecutive chunks are strided over the N members.

Engines can be joined into a reduction tree.
A leaf or intermediate engine sends its fp32 partial sum up to a parent engine and later returns the parent's result to its own members, and a root returns the sum of its members and child engines (section 5.8).

Every packet that cannot be added is dropped and counted under exactly one reason.
A contribution that needs a new slot when none is free within its group's quota is refused at once with a busy NACK, and the member sends it again later.

2. Parameters
=============

The build parameters are listed in the following table.

=============  ===========  =========  ================================================
Parameter      Range        Default    Meaning
=============  ===========  =========  ================================================
PORTS          2 to 8       8          Stream ports in each direction
LANES          32 to 128    128        Bytes per beat, and elements per row
SLOTS          8 to 64      64         Chunks accumulated at a time
MAX_MEMBERS    8 to 64      64         Members per group, and ranks 0 to MAX_MEMBERS-1
=============  ===========  =========  ================================================

The number of groups is fixed at 256.
The beat width DATA_W is LANES times 8 bits.

3. Ports
========

The top level ``kay_inr`` has the ports listed in the following table.
Stream ports are flattened, with port p at ``s_axis_tdata[p*DATA_W +: DATA_W]``, ``s_axis_tkeep[p*LANES +: LANES]`` and bit p of the one-bit signals.

====================  =====  ===============  ===============================================
Signal                Dir    Width            Meaning
====================  =====  ===============  ===============================================
``clk``               in     1                Clock, 450 MHz
``rst_n``             in     1                Synchronous reset, active low
``s_axis_tdata``      in     PORTS x DATA_W   Ingress data
``s_axis_tkeep``      in     PORTS x LANES    Ingress byte enables
``s_axis_tlast``      in     PORTS            Last beat of a packet
``s_axis_tuser``      in     PORTS            Errored beat
``s_axis_tvalid``     in     PORTS
``s_axis_tready``     out    PORTS
``m_axis_tdata``      out    PORTS x DATA_W   Egress data
``m_axis_tkeep``      out    PORTS x LANES
``m_axis_tlast``      out    PORTS
``m_axis_tuser``      out    PORTS            Result copied with an uncorrectable error
``m_axis_tvalid``     out    PORTS
``m_axis_tready``     in     PORTS
``s_axil_awaddr``     in     16               AXI4-Lite write address (bytes)
``s_axil_awvalid``    in     1
``s_axil_awready``    out    1
``s_axil_wdata``      in     32
``s_axil_wstrb``      in     4                Ignored, every write is a full word
``s_axil_wvalid``     in     1
``s_axil_wready``     out    1
``s_axil_bresp``      out    2                OKAY, or SLVERR for an unmapped address
``s_axil_bvalid``     out    1
``s_axil_bready``     in     1
``s_axil_araddr``     in     16
``s_axil_arvalid``    in     1
``s_axil_arready``    out    1
``s_axil_rdata``      out    32
``s_axil_rresp``      out    2
``s_axil_rvalid``     out    1
``s_axil_rready``     in     1
``irq``               out    1                Interrupt, level, active high
====================  =====  ===============  ===============================================

The stream ports follow AXI4-Stream.
A sender may hold ``tvalid`` low between beats, and the engine may hold ``tready`` low at any beat.
The egress holds ``tdata``, ``tkeep``, ``tlast`` and ``tuser`` stable while ``tvalid`` is high and ``tready`` is low.

4. Packets
==========

4.1 Header beat
---------------

Every packet starts with one header beat.
The header occupies the low 128 bits of ``tdata``, so it fits the 256-bit beat of the smallest build, and the rest of the beat is ignored on ingress and zero on egress.
The header fields are listed in the following table.

==========  ========  =====================================================================
Bits        Field     Meaning
==========  ========  =====================================================================
3:0         opcode    Packet kind (table in 4.2)
7:4         format    Element format of the payload (table in 4.3)
15:8        group     Reduction group, 0 to 255
31:16       chunk     Chunk sequence number, 16-bit serial arithmetic
39:32       rank      Member rank within the group
55:40       count     Element count of the chunk, 1 to 16 x LANES
63:56       flags     Result and status flags (table in 4.4), zero in other packets
71:64       epoch     Tree epoch of the group (section 5.8)
73:72       reduce    Reduction operator of the group (0 sum, 1 minimum, 2 maximum)
74          exact     Exact flag of the group (section 6.7)
77:75       out_fmt   Output format of the group in results, replays and partials, zero in
                      NACKs, acknowledgements and status packets
79:78       coll      Collective of the group (0 allreduce, 1 reduce-scatter, 2 all-gather)
80          held      Abort NACK to a child engine only, set when the aborted attempt had
                      accepted that child's partial (section 5.10), zero in other packets
82:81       link_gen  Link generation of the sending group in every partial, first send and
                      resends (section 5.10), zero in other packets
127:83      --        Reserved, zero
==========  ========  =====================================================================

Bits 74:72 can be read as one three-bit reduce code, in which 4 is an exact sum.
The out_fmt field holds the output format loaded into the group (CFG0 and CFG2), not the element format of the packet, which is FP32 in a partial or a result to a child engine.
The header beat's ``tkeep`` bits 15:0 must be set.
A packet with payload in an MX format (codes 5 and 6) also carries its block scales in the header beat, whatever its opcode.
Scale byte k sits at bits 128 + 8k and covers elements 32k to 32k + 31 of the chunk, for ceil(count / 32) blocks, so bytes 0 to 15 + ceil(count / 32) of the header beat must have ``tkeep`` set.
At most 4 x LANES bits of scales are needed, which fit above the header at every LANES.
Scale bytes above the last block, and the rest of the beat, are ignored.
The engine sends header beats with every ``tkeep`` bit set and no scale bytes.
A group without an enabled second parent port sends link_gen 0, because its generation never moves.
The ingress checks neither held nor link_gen, and uses them only as section 5.10 describes.

4.2 Opcodes
-----------

The opcodes are listed in the following table.

======  ==============  ==========  =======================================================
Code    Name            Direction   Meaning
======  ==============  ==========  =======================================================
0       contribution    in, out     One member's data for one chunk, or a child engine's
                                    fp32 partial sum (out on the current uplink)
1       result          out, in     The sum of a chunk, one packet per member (in from the
                                    parent on either parent port)
2       busy NACK       out, in     No slot within quota, resend later
3       abort NACK      out, in     The chunk was aborted, resend
4       draining NACK   out, in     The group is being torn down, do not resend
5       acknowledge     out, in     A child engine holds a good copy of the chunk's result
6       status          out         The group's teardown has ended (completion record)
======  ==============  ==========  =======================================================

Other codes are reserved.
On ingress, a member may send only contributions, a child engine contributions and acknowledgements, and the parent results and NACKs (section 5.2); any other packet is dropped as protocol.
NACKs, acknowledgements and status packets are header-only packets (``tlast`` on the header beat) with format 0 and count 0.
A NACK carries the group, chunk and rank of the packet it answers and flags 0.
An abort NACK that a timeout, an uncorrectable error or a local abort sends answers no single packet, and carries the rank of the member it is sent to.
An abort NACK to a child engine also carries the held flag of section 5.10.
A busy NACK with the all-chunks flag (flags bit 2) answers no single packet.
It carries chunk 0 and the rank of the member it is sent to, and asks that member to resend every chunk of the group that it has sent and holds no result for (section 5.3).
A result packet's rank field holds the rank of the member it is sent to.
Every packet the engine sends for a group carries the group's epoch, reduction operator, exact flag and collective, and members may ignore them.
A member sends the operator, the exact flag and the collective of its group in every contribution.
The reduce, exact and coll fields of NACKs and acknowledgements are not checked on ingress.
The out_fmt field is checked only in a result from the parent to an exact group (section 5.2).

4.3 Formats and payload
-----------------------

The format codes are listed in the following table.

======  =======  =========  ===================================================================
Code    Name     Bytes      Use
======  =======  =========  ===================================================================
0       E4M3     1          Contributions and results (float8_e4m3fn)
1       E5M2     1          Contributions and results
2       FP32     4          Results, and partials and results between engines
3       BF16     2          Contributions and results
4       FP16     2          Contributions and results (IEEE 754 binary16)
5       MX E4M3  1          Contributions, E4M3 elements with an E8M0 scale per 32 elements
6       MX E5M2  1          Contributions, E5M2 elements with an E8M0 scale per 32 elements
======  =======  =========  ===================================================================

The MX formats follow the OCP Microscaling Formats (MX) Specification version 1.0.
Their scales are E8M0, an unsigned byte S that stands for 2^(S - 127), and S = 255 is NaN.
The payload follows the header in ceil(count x bytes / LANES) beats, with element i of the chunk in bytes i x bytes to i x bytes + bytes - 1 of the payload, little endian, and beat k holding payload bytes k x LANES to k x LANES + LANES - 1.
A chunk has at most 16 x LANES elements in every format, so an fp8 or MX packet has up to 16 payload beats, a bf16 or fp16 packet up to 32 and an fp32 packet up to 64.
Every payload beat but the last has all ``tkeep`` bits set.
The last payload beat has exactly the low count x bytes - (beats - 1) x LANES bits of ``tkeep`` set, and the bytes above them are ignored.
``tuser`` may be set on any beat and marks the whole packet errored.
For the length check a reserved format code (7 to 15) counts one byte per element, and the packet is then dropped for its format.

4.4 Result flags
----------------

The result flags are listed in the following table.

=====  ===========  ==================================================================
Bit    Name         Meaning
=====  ===========  ==================================================================
0      saturated    At least one element overflowed the output format (section 6.4)
1      ecc_error    An uncorrectable error was found while the result was copied
2      all_chunks   Busy NACK only: resend every unfinished chunk of the group
3      aborted      Status only: at least one chunk of the group was aborted
4      tree_error   Status only: a tree exchange of the group reached its retry limit
5      range        A value of the chunk left fp32's range or the exact grid (section 6.6)
=====  ===========  ==================================================================

In a status packet, saturated, ecc_error and range are the sticky flags of the group's completion record (section 9.5).

Every packet sent from a copy in which an uncorrectable error was found has ``tuser`` set on its last beat.
The ``ecc_error`` flag is set in every such packet whose header left after the error was found, so the first packet of a copy may carry ``tuser`` alone, because its header can leave before the whole chunk is read.

5. Groups, chunks and slots
===========================

5.1 Normal operation
--------------------

A member's contribution is checked at ingress against the packet rules and the group's context, and then decided by the chunk tracker.
The first accepted contribution to a chunk allocates a slot.
Later contributions to the same chunk hit that slot and are added.
When every member in the group's bitmap has been accepted, the slot stops accepting, and when its last row has been added the chunk is complete.
The engine then sends the result to every member, and frees the slot once every egress port has copied the result.
Each member's contribution is added exactly once.

5.2 Ingress checks
------------------

A packet is judged after its last beat and its group lookup, which the ports take one per cycle in a free order, so packets of different ports are judged in a free order.
The checks are made in the order of the following table, and the first that fails names the reason and counter.
A dropped packet is counted and nothing else is sent.

=====  ==============  ===================================================================
Order  Reason          Condition
=====  ==============  ===================================================================
1      errored         ``tuser`` on any beat
2      length          a header-only opcode (2 to 6) with payload beats; or for opcodes 0 and 1,
                       count is 0 or above 16 x LANES, or the number of payload beats differs
                       from section 4.3
3      keep            a ``tkeep`` pattern differs from sections 4.1 and 4.3, including an MX
                       scale byte of the header beat without ``tkeep``; for a reserved opcode
                       only the 16 header bytes are checked
4      protocol        opcode is reserved or status; or the sender may not send it: a member
                       other than contribution, a child engine other than contribution or
                       acknowledgement, a packet from the parent other than result or NACK
5      unknown group   group is neither active nor draining; for a packet from a child engine
                       or the parent, epoch differs from the group's epoch
6      rank            rank >= MAX_MEMBERS, or not in the member bitmap, or not attached to this
                       port (the child engine of port p is also attached to an enabled alt(p),
                       section 5.10); for a packet from the parent, rank differs from the
                       uplink rank or the port is neither the parent port nor the enabled
                       second parent port; for a contribution to an all-gather group, rank is
                       not the chunk's owner (section 5.9)
7      format          format differs from the group's input format (contribution from a
                       member), or is not FP32 (contribution from a child engine, result);
                       or reduce, exact or coll differs from the group's operator, exact flag
                       or collective (contribution, result); or out_fmt differs from the
                       group's output format (result from the parent to an exact group)
=====  ==============  ===================================================================

A packet from the parent is one with opcode result or a NACK opcode whose group field is the uplink group of an active or draining leaf or intermediate group (the group table keeps the reverse map).
Its group field names the group in the parent engine.
A result or NACK whose group is no such uplink group is taken as sent by a member and dropped as protocol.
A packet from a child engine is one whose rank is in the group's children bitmap.

A packet with more payload beats than its count requires is a length fault from the first extra beat, and its extra beats are accepted and discarded until ``tlast``.
A lost ``tlast`` therefore costs the packets it merges but never holds a port.

A contribution to an all-gather group that is dropped as errored, length or keep is answered with an abort NACK when its header beat had no ``tuser`` and its header passes checks 4 to 7 (section 5.9).
Every other dropped packet gets no answer.

5.3 Tracker decisions
---------------------

A packet that passes the ingress checks is decided by the tracker.
The tracker takes one decision per cycle for the whole engine, and the decisions of one port are taken in the port's arrival order.
Outcomes are checked in the order of the following table, and the first that matches is taken.
The window and serial arithmetic are defined in section 5.4.

=====  ============================================================  =================  ===========  =========
Order  Condition                                                     Action             Counter      Outcome
=====  ============================================================  =================  ===========  =========
1      Group loaded again since the ingress lookup, or group free    Drop               unknown      5
2      Result hitting a waiting slot                                 Accept, acknowl-   accepted     0
                                                                     edge to parent
3      Result hitting a slot that holds the parent's result or is    Acknowledge again  late         13
       retained, or missing for a chunk before the window base or
       done within the window
4      Other result                                                  Drop               protocol     4
5      NACK from the parent hitting a waiting slot                   Apply (5.8)        parent_nack  14
6      Other NACK from the parent                                    Drop               late         9
7      Acknowledgement hitting a retained slot                       Record             accepted     0
8      Other acknowledgement                                         Drop               late         9
9      Contribution from a child engine hitting a retained slot      Replay result      late         12
10     Chunk before the window base, or done within the window       Drop               late         9
11     Hit on a slot whose last member was accepted                  Drop               late         9
12     Hit, rank already accepted in this slot                       Drop               duplicate    8
13     Hit, count differs from the slot's count                      Drop               length       2
14     Hit                                                           Accept             accepted     0
15     Miss, group draining                                          Draining NACK      draining     11
16     Miss, slots in use plus the chunk's slots (two if exact)      Busy NACK          busy         10
       above quota (except the window's base chunk in a tree
       group), no free slot (free pair if exact), or beyond window
17     Miss                                                          Allocate, accept   accepted     0
=====  ============================================================  =================  ===========  =========

The outcome column gives the code on the decision bus and in the first-error capture.
The counter column names the per-port counter, except that results and acknowledgements accepted by rows 2 and 7 count only in the per-group counter accepted (section 9.4).
An all-gather contribution answered for an ingress fault (section 5.9) also passes through the tracker, ahead of every row of the table.
It is decided with its drop reason (1 errored, 2 length or 3 keep) as its outcome, is answered with an abort NACK, and changes no slot, window or quota.
A tree group is one whose role is not root or whose children bitmap is not empty.

A hit is a slot holding the same group and chunk.
An exact chunk hits only on its even slot (section 5.5).
An aborted slot leaves the set of hits in the same decision that aborts it, so the members' resends allocate a new slot.
A NACK or acknowledgement is sent on the port the packet came in on, except for the acknowledgements of a group with a second parent port (section 5.10.3).
Each port holds eight NACK credits, one for every NACK that may wait at its egress.
A packet takes a credit, when one is left, before it goes to the tracker, and no packet ever waits for a credit.
Acknowledgements use the same credits.
A packet refused while it holds no credit (because its port's egress is held) gets no NACK of its own.
Instead its group is marked on that port, and when the port serves the mark every member of the group attached to that port receives one busy NACK with the all-chunks flag.
Refusals that find the mark set add nothing to it, and a refusal after the mark was served sets it again, so a member whose port stays held can receive up to one all-chunks busy NACK for each refusal that held no credit.
Hits and allocations therefore go ahead on a port whose egress is held, and no refusal is ever left without an answer.
A result accepted without a credit is acknowledged when the parent sends it again (5.8).

5.4 Completion window
---------------------

Each group keeps a window of 64 chunk numbers starting at its base.
The base is loaded from the BASE_CHUNK register when the group is loaded.
For a chunk c, the offset is (c - base) mod 2^16.
An offset of 2^15 or more is before the base (late), an offset below 64 is inside the window, and any other offset is beyond it (busy).
A chunk is marked done when its slot is freed after completion.
The base then advances over every done chunk, so it always names the oldest chunk that is not done.
An aborted chunk is not marked done, so a resend allocates it again.

5.5 Slots and quota
-------------------

A group may hold at most its quota of slots (1 to SLOTS) at a time.
A slot is held from allocation until it is freed.
A completed slot is freed after every egress port that has members of the group has copied the result, which for a reduce-scatter chunk is the owner's port alone (section 5.9).
An aborted slot is freed after its accepted packets have left the accumulator pipeline and its abort NACKs are queued.

A chunk of an exact group takes a pair of slots 2i and 2i + 1, and is known everywhere by its even slot 2i.
The odd slot holds only the upper half of the chunk's accumulator words (section 6.7).
It never hits, is never scanned for a timeout, and is not allocated to another chunk while the exact chunk holds it.
The completion, result copy, timers, row and arrival tracking, range flag and result buffer of the chunk all use the even slot.
An exact chunk counts two slots against its group's quota.
Its miss is refused with a busy NACK when the group's slots in use plus two exceed the quota, or when no pair is wholly free, even if single slots are free.
Freeing an exact chunk frees both slots, so at most SLOTS/2 exact chunks are held at a time.

An ordinary allocation takes a free slot whose partner is in use before a slot of a free pair, so that free pairs are kept for exact chunks where possible.

5.6 Timeout and abort
---------------------

A slot that has not received its last member within the group's timeout (in cycles from allocation) is aborted.
The timeout is checked by a scanner that visits one slot per cycle.
A slot is never aborted before its timeout, and an abort that does not meet others in the tracker lands within timeout + SLOTS + 16 cycles of allocation.
When n slots time out together, their aborts are applied one at a time.
Each then takes at most PORTS + 7 cycles, even with a descriptor on every tracker cycle.
The tracker first decides the waiting descriptors of the same chunk (at most PORTS), and then takes the abort within three internal requests (control, abort and free in turn), each after a descriptor.
Every abort of such a burst therefore lands within timeout + SLOTS + 16 + (n - 1) x (PORTS + 7) cycles of its allocation, which is timeout + 1,025 cycles when all 64 slots of the default build time out together.
A contribution of the same chunk that was already waiting for the tracker when the abort was raised is decided first, so a last member that reaches the tracker in the same cycle as the timeout completes the chunk, and the abort is then dropped.
A packet still waiting at ingress for a NACK credit is not yet waiting for the tracker.
An aborted chunk sends one abort NACK to every member of the group, including those that were accepted.
Members resend on an abort NACK, and because every member sends the same data on every attempt, the result equals that of an attempt without the abort.
An aborted slot counts against its group's quota until it is freed, so a resend that arrives before the free gets a busy NACK.
A chunk whose accumulator operand shows an uncorrectable error is aborted in the same way.

5.7 Teardown
------------

A teardown command moves an active group to draining.
Chunks that hold a slot keep accepting their members and run to completion or timeout.
A contribution that misses while the group drains is answered with a draining NACK.
When the group's last slot is freed, the group becomes free and the group-freed interrupt is raised.
The generation changes only when a group is loaded, so a member whose packet was looked up before the teardown is still added.
A packet looked up before a load of the same group is dropped as unknown group.
When the drain ends, every member of the group that is not a child engine receives one status packet on its port (section 7.1).

5.8 Tree mode
-------------

A group's role is root, intermediate or leaf.
A root returns the sum to its members.
A leaf or intermediate engine is itself a member of a group in a parent engine, named by its uplink group and uplink rank, and reached through its parent port.
A root or intermediate engine may have child engines, which are the ranks of its children bitmap.
A child engine sends its fp32 partial sum as a contribution of format FP32, and the parent adds it like any other member's contribution, without scale.
In a minimum or maximum group the partial is the child's fp32 minimum or maximum, and the parent applies its own operator to it.
Partials and results carry the operator and exact flag of the group that sent them, and one whose operator or exact flag differs from the receiving group's is dropped as format, so every engine of a tree must be loaded with the same operator and exact flag.
A child whose operator or exact flag differs from its parent's therefore never receives a result; its waiting slots end by the parent timeout and the retry limit as local aborts, each counted as a tree error.
Packets between engines carry the tree epoch that the host loads into every engine of the tree, and a packet from another epoch is dropped as unknown group.

The exchange for one chunk of a leaf or intermediate group runs as follows.

1. When every member has been accepted and every row added, the engine sends its partial sum to the parent on its current uplink (section 5.10.2): opcode contribution, format FP32, the uplink group, the chunk, the uplink rank, the count, and the epoch, with no scale and no saturation check.
   The partial's flags carry the range flag of the engine's own sum (section 6.6), and its other flags are zero.
   The slot then waits, and the partial stays in the result buffer.
2. The parent's result arrives as a result packet (format FP32) on the parent port, or on either parent port when a second one is enabled.
   When it hits the waiting slot it is accepted, an acknowledgement (opcode 5, the uplink group, chunk and uplink rank) is sent on the current uplink, and the result is written into the slot's result buffer unchanged, except that an fp32 subnormal is read as zero of its sign in every group.
   A partial whose header has not started to leave by then is not sent, and the result goes on to step 3 without waiting for it, so every partial carries the engine's own sum and a held uplink never delays the results to the members and children.
   The slot is freed only once such a partial has left the uplink's queues, so a held uplink can delay the free of the slot, and the end of a teardown's drain.
3. The engine then sends the result to its own members in their output format with the output scale, and to its own children in fp32 without scale.
   The saturated flag of each packet describes that packet's own conversion, so the fp32 results to the children carry it clear, and the ecc_error and range flags of the parent's result are passed on.

A waiting slot of a group without a second parent port reacts to the parent as listed in the following table, and section 5.10.2 gives the rules of a group with one.
Each resend, whatever its cause, counts against the group's retry limit (PTIMEOUT.retries), and an event that would resend beyond the limit aborts the chunk locally instead.

==========================================  ==================================================================
Event at a waiting slot                     Action
==========================================  ==================================================================
Busy NACK from the parent                   Resend the partial RETRY.delay cycles later
Abort NACK from the parent                  Resend the partial at once and restart the parent timeout
Draining NACK from the parent               Abort the chunk locally
Parent timeout (PTIMEOUT.timeout cycles     Resend the partial and restart the parent timeout
since the partial was last sent)
An uncorrectable error in the partial       Abort the chunk locally (the partial leaves with ``tuser``)
==========================================  ==================================================================

A local abort sends an abort NACK to every member and child and frees the slot without marking the chunk done, so the members' resends start a new attempt, and counts a tree error for the group.
A local abort and the parent's result meet in the order of the engine's decisions (section 5.3).
A result accepted before the abort takes the slot ends the local abort, and the chunk goes on to step 3 with no abort NACK and no tree error.
A result that comes after it is dropped as protocol (row 4) without an acknowledgement, and the members' resends and the parent's replay then complete the chunk.
The parent timeout must exceed the parent's own timeout plus the round trip, so that the parent's result or abort normally arrives first.

A root or intermediate engine with children keeps the slot and its result after sending the result (the slot is retained) until every child has acknowledged it.
Acknowledgements are recorded per child, and the slot is freed and the chunk marked done when the last child has acknowledged.
A contribution from a child that hits the retained slot (because it lost the result, or its acknowledgement was lost) is dropped as late and the result is sent again to every child that has not acknowledged.
The retained result also has an acknowledgement timer of TIMEOUT cycles, started when the result is handed to the egress and restarted at each resend.
On expiry the result is sent again to every child that has not acknowledged.
Replays of one slot merge, so at most one replay per slot is pending at a time.
When a resend would exceed the retry limit, the slot is freed, the chunk is marked done, and a tree error is counted.
A child acknowledges every result for a chunk it has completed, so a lost acknowledgement is recovered by the next resend.
A result for a chunk that the child has not completed and holds no slot for (after a local abort, for example) is dropped without an acknowledgement.
The parent then keeps its retained slot, and its replay after the child's next partial delivers the result.

A result found with an uncorrectable error while the parent copies it to a child is sent with the ecc_error flag and without ``tuser`` when the error is known before the header leaves, and with ``tuser`` otherwise (the child drops it and the acknowledgement timer resends it).
Once a copy of a retained result has found the error, every later copy of it carries the ecc_error flag from its header on and goes to the children without ``tuser``.
The child accepts a flagged result, acknowledges it, and sets the ecc_error flag in its own result packets and completion record.

In a tree group the window's base chunk may take a free slot beyond the group's quota, or a free pair in an exact group, so that children that hold their quotas in waiting slots can still complete the oldest chunk.

In an exact tree every engine is loaded with the exact flag and E5M2 input.
A leaf or intermediate engine sends its exact sum up as an fp32 partial rounded to nearest even (section 6.7).
The parent places each partial on its own grid, which is exact when every engine of the tree has the same input scale.
A partial off the parent's grid is rounded and sets the range flag.
The root rounds its result for its output format, and the result goes down the tree as fp32 as before.
Every engine of an exact tree must therefore be loaded with the same output format.
Results carry it in the out_fmt field, and a child drops a result whose out_fmt differs from its own output format as format (section 5.2).
Its waiting slot then ends by the parent timeout and the retry limit as a local abort.

Each engine sums its own members' contributions and its children's rounded partials exactly, and rounds that sum once, to its partial or, at the root, to the result.
Neither depends on the arrival order at any engine.
The result can differ from the correctly rounded sum of every member of the tree by one rounding per level of the tree.
The expected result is computed level by level in the same way, from the leaves to the root.

5.9 Reduce-scatter and all-gather
---------------------------------

A group's collective is loaded in CFG2.coll and is allreduce unless the host sets it.
A reduce-scatter or all-gather group has N members with ranks 0 to N - 1, attached to any ports, and is never a tree group (LOAD refuses both, section 9.2).
Chunk c belongs to its owner, the member of rank c mod N, where c is the 16-bit chunk number whatever the group's base.
Member r therefore owns the chunks whose 16-bit number is congruent to r mod N.
Where N does not divide 65,536 the pattern restarts at the wrap, so that with N = 3 chunk 65,535 belongs to rank 0 and the next chunk, 0, to rank 0 again.
The collectives differ in who contributes to a chunk, who receives its result and who receives its abort NACK, as listed in the following table.

==============  ============================  ======================  =======================
Collective      Contributors of chunk c       Result sent to          Abort NACK sent to
==============  ============================  ======================  =======================
Allreduce       every member                  every member            every member
Reduce-scatter  every member                  the owner only          every member
All-gather      the owner only                every member            the owner only
==============  ============================  ======================  =======================

Busy and draining NACKs go to the sender of the refused packet, and status packets to every member (section 7.1), for every collective.
A result packet never goes to a member that the table does not name.

A reduce-scatter chunk is accumulated exactly as an allreduce chunk is, with any input format, operator, output format and exact flag, and only its result's destination differs.
Only the owner's port copies the result of a reduce-scatter chunk (section 7), so an uncorrectable error in the result buffer is found and counted once, by that port.

An all-gather chunk has exactly one contribution, so the owner's accepted contribution completes the chunk at once.
Its result is the contribution's upcast value (section 6.1) converted once to the output format by section 6.3, with the output scale and the saturation policy, and carries the saturated and range flags as any result does.
With the same input and output format and an output scale that is the negative of the input scale, the result returns the contribution as listed in the following table.

======================  ========================================================================
Input element           Returned element
======================  ========================================================================
E4M3, E5M2 or FP16      The same bits, for every finite value, signed zero and infinity
BF16                    The same bits for every infinity and signed zero, and for every finite
                        value whose scaled magnitude lies from 2^-126 to the largest finite fp32
                        value; a scaled magnitude below 2^-126 returns zero of its sign, and one
                        of 2^128 or more is clamped to 0x7F7FFFFF by section 6.1 and then scaled
                        back and rounded by section 6.3, both with the range flag
Any NaN                 The format's NaN of section 6.3 (E4M3 0x7F, E5M2 0x7E, BF16 0x7FC0,
                        FP16 0x7E00), whatever the NaN's sign and payload
======================  ========================================================================

A second copy of the owner's contribution is dropped as late (section 5.3, rows 10 and 11), a contribution from any other rank is dropped as rank, and a miss with no slot within quota is refused busy.
Because no other contribution would allocate the chunk and start its timeout, an owner's contribution lost to a payload fault would otherwise stop the group's window at that chunk.
An all-gather contribution whose header beat has no ``tuser``, whose header passes the protocol, group, rank (owner included) and format checks of section 5.2, and that is dropped as errored (``tuser`` on a later beat), length or keep, is therefore answered at once with an abort NACK to its sender on its port.
It takes a NACK credit as a passing packet does, touches no slot, and is counted under its drop reason (section 9.4).
When its port holds no credit, its group is marked on that port as for a busy refusal, and the members of the group on that port receive an all-chunks busy NACK.
A contribution whose header beat carries ``tuser`` cannot be trusted and is dropped without an answer, so the member's own resend time recovers it.

The window, quota, busy and draining NACKs, teardown, timeouts and exact slot pairs of sections 5.3 to 5.7 apply to both collectives unchanged.
A reduce-scatter chunk that times out or is aborted sends an abort NACK to every member, and every member resends.
An all-gather chunk completes in the tracker decision that accepts it, and its single contribution is the first arrival of every row, which writes the result buffer and reads no accumulator word.
An all-gather chunk is therefore never aborted by a timeout or an uncorrectable accumulator error, and an uncorrectable error in its result buffer flags its result packets as in section 7, to every member.
As for allreduce, the host must load each job's base past the chunk numbers of the group's previous job, so that a member's stale resend from that job falls before the base and is dropped as late.

5.10 Second tree
----------------

A tree group can be given a second tree, which carries its chunks around a failed link.
A failed link is a path between two engines that loses some or all of its packets, in one or both directions, for any length of time.
The second tree has the same engines, groups, ranks, roles and epoch as the first, and a second link on any of its edges.
A child engine reaches its parent through its parent port or through its second parent port.
A parent reaches the child engine of port p through p or through a second port, alt(p), which the switch routes to the same child by another path.
Both links of an edge end in the same parent group, so a chunk is reduced once, in one slot of the parent, whichever links its packets take.
The link changes only the port that a packet leaves on, and never a sum, a window, a slot or a header field other than held and link_gen.
A tree may mix edges with and without a second link.
A group without second ports behaves as in release 1.4.
An intermediate engine applies the child rules to its own uplink and the parent rules to its children.

5.10.1 Configuration
^^^^^^^^^^^^^^^^^^^^

The second parent port of a leaf or intermediate group is loaded in CFG1 bits 6:4 with its enable in bit 7.
The second port of each port p of a root or intermediate group is loaded in ALT_PORTS with its own enable (section 9.2).
The host must load the child's second parent port and the parent's alt(p) as the two ends of one link.
LOAD enforces that a port with a second port carries exactly one child engine and that a second port carries no member of the group, and refuses the other settings listed in section 9.2.
An accepted LOAD makes the parent port the group's current uplink, clears its link generation, its port bits and their generations, and ends any hold-off.

5.10.2 Child side
^^^^^^^^^^^^^^^^^

The current uplink of a leaf or intermediate group is its parent port, or its second parent port when one is enabled and the group has moved to it.
A group with an enabled second parent port also keeps a two-bit link generation and the time of its last toggle or LINK command.
Every partial of the group leaves on the current uplink as it stands when the send is requested, and carries the link generation in header bits 82:81.
This holds for the first send and for every resend, whatever its cause.
Each waiting slot records the uplink of its last send.
A result or NACK from the parent is accepted on either parent port and applied to the waiting slot whichever port it came in on.

A toggle moves the current uplink to the other parent port and increments the link generation modulo 4.
It is counted in GROUP_TOGGLES and in the uplink_left counter of the port that the group left (section 9.4), and it raises the link_toggle interrupt cause.
No toggle is made while fewer than PTIMEOUT.timeout cycles have passed since the group's last toggle or LINK command, and this hold-off keeps a late abort, which answers a send on the old uplink, from moving the group back.
Events of one group in the same cycle toggle it at most once.
A LINK command (section 9.2) moves the current uplink as a toggle does and starts the same hold-off, but it is not counted and raises no interrupt.

The events at a waiting slot are listed in the following table.
An event marked "if due" toggles the group when the slot's last send was on the current uplink and the group is not in its hold-off.
A resend leaves on the current uplink after any toggle of its own event.
The last column shows whether the event counts against the group's retry limit, PTIMEOUT.retries.

=====  =============================================  ==========  ================================================  =======
Row    Event at a waiting slot                        Toggle      Resend                                            Counted
=====  =============================================  ==========  ================================================  =======
1      Parent timeout                                 If due      At once, and the parent timeout restarts          Yes
2      Abort NACK with the held flag clear            If due      At once, and the parent timeout restarts          Yes
3      Abort NACK with the held flag set              Never       At once, and the parent timeout restarts          No
4      Busy NACK                                      Never       RETRY.delay cycles later                          No
5      Scanner visit to a slot whose last send was    Never       At once, and the parent timeout restarts          No
       on the other uplink
6      Draining NACK                                  Never       None, the chunk is aborted locally                --
7      Result on either parent port                   Never       None, the result is accepted (section 5.8)        --
8      (PTIMEOUT.retries + 1) x PTIMEOUT.timeout      Never       None, the chunk is aborted locally                --
       cycles since the partial was first sent
=====  =============================================  ==========  ================================================  =======

A child toggles only on evidence that its own partial did not reach the parent.
A partial lost on the way up leaves the parent waiting until its own timeout, after which the parent aborts the chunk down the link that still works.
The parent sets the held flag in that abort NACK only for a child whose partial it had accepted, so a healthy child that receives it resends on the same uplink and never toggles.
A busy NACK shows that the partial arrived and that the way down works, so it never toggles.

The timeout scanner (section 5.6) resends at its next visit every waiting slot of the group whose last send was on the other uplink, after a toggle or a LINK command, without waiting for the slot's own parent timeout.
A burst of timeouts and aborts caused by one failure therefore toggles the group once, and the group toggles at most once per parent timeout.
When the new uplink fails as well, the first event of row 1 or 2 after the hold-off toggles the group again.

A counted event that would resend beyond the retry limit aborts the chunk locally and counts a tree error, as in section 5.8, and does not toggle the group.
Rows 3 to 5 are not counted, so that a healthy child does not end its chunks while another child of the same parent is switching, and row 8 bounds the slot in time instead.
A local abort by row 6 or 8 counts a tree error as well, and an uncorrectable error in the partial aborts the chunk locally as in section 5.8.

5.10.3 Acknowledgements
^^^^^^^^^^^^^^^^^^^^^^^

In a group with an enabled second parent port the acknowledgement of an accepted result (outcome 0) leaves on the current uplink, whichever parent port the result came in on.
An acknowledgement sent again (outcome 13, for a chunk that the group has completed or no longer tracks) leaves on both parent ports.
A lost acknowledgement is thus recovered even when the current uplink has failed in the upward direction and the child has no partial in flight that would show it.

A copy that leaves on a port other than the one the result came in on takes no NACK credit.
It waits in a queue of its own at that port's egress, which holds at least two copies, and a copy that finds the queue full is not sent.
The parent's acknowledgement timer then sends the result again, and the acknowledgement that answers it leaves on both parent ports.
An acknowledgement counts as ack_sent on every port that sends it.

5.10.4 Parent side
^^^^^^^^^^^^^^^^^^

A parent group keeps, for each port p, a port bit naming the port on which the child engine of p was last heard (0 for p, 1 for alt(p)) and the link generation that set it.
The ingress accepts every packet of the child engine of p on p or on the enabled alt(p).

Every contribution from a child engine that reaches the tracker and is decided against the group's current context sets the port bit of its port p from its arrival port and stores its link_gen, in decision order and whatever the decision.
The decision can be an accepted, duplicate, late or replayed contribution, a busy or draining refusal, or any other, but not a drop because the group was loaded again after the packet's lookup, and a packet dropped by the ingress checks never reaches the tracker.
A contribution whose link_gen is exactly one behind the stored generation, (stored - link_gen) mod 4 = 1, changes neither the bit nor the generation.
A stale partial that the old link delivers after a switch is therefore ignored, while the resends on the new link move the bit.
Acknowledgements, results and NACKs never change a port bit.

Results and abort NACKs to the child engine of p leave on the port that its port bit names when their work item is queued.
Replays to that child (outcome 12 and the acknowledgement timer) leave on both p and alt(p).
A child that has completed the chunk sends nothing more that would move the port bit, so a replay on the named port alone would stay on a link that failed after the result went down, and the retained slot would end as a tree error.
The child accepts the first copy that reaches it and acknowledges the other as outcome 13.
An item already queued stays on its port when the bit changes.
Members that are not child engines never move.
Busy and draining NACKs leave, as in release 1.4, on the port that the refused packet came in on, which can be alt(p).
A refusal on alt(p) without a NACK credit marks the group on alt(p), and the all-chunks busy NACK of that mark goes to the child engine of p on alt(p).

A result lost on the way down is recovered by the replay rule of section 5.8.
The child's parent timeout toggles its uplink and resends the partial on the other link, the port bit follows the arrival port, and the partial that hits the retained slot replays the result on both ports.

5.10.5 Held flag
^^^^^^^^^^^^^^^^

An abort NACK to the child engine of a port p with an enabled alt(p) carries the held flag in header bit 80, on whichever of the two ports it leaves.
The flag is set when the aborted attempt had accepted that child's partial, that is when the child's rank is in the slot's rank bitmap at the abort.
A port with a second port carries exactly one child engine, so the flag is that child's own.
This holds for every cause of abort, a timeout, an uncorrectable error and an intermediate engine's local abort included.
Abort NACKs to other child engines and to members that are not child engines, and every other packet, carry the flag as 0, so a tree without second links sends the packets of release 1.4.
A child engine without an enabled second parent port ignores the flag.

5.10.6 Timing rules and settings
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A second tree protects a group only when the timeouts of its engines follow the rules in the following table.
R is the round trip between the two engines of an edge, over either link, in cycles.

=====  ===================================================================================
Rule   Setting
=====  ===================================================================================
1      A child's PTIMEOUT.timeout exceeds its parent's TIMEOUT plus R (section 5.8)
2      The parent's retained life, its PTIMEOUT.retries x its TIMEOUT, exceeds the child's
       PTIMEOUT.timeout plus 2R
3      A child of an intermediate engine has a PTIMEOUT.timeout that exceeds the
       intermediate's TIMEOUT plus the intermediate's own PTIMEOUT.timeout plus 2R
4      A child with an enabled second parent port has PTIMEOUT.retries of at least 2
5      Either link of an edge delivers a partial within the child's PTIMEOUT.timeout of its
       send
6      The parent's TIMEOUT exceeds the member skew of the chunk and the child's RETRY.delay
       plus R
7      The host sends at most one LINK command to a group between two partials of the group
=====  ===================================================================================

Rule 2 keeps the parent's result until a child that lost it has switched and resent its partial.
Rule 3 holds because a child under an intermediate waits, after its own partial, for the intermediate's whole exchange with its parent, a switch of the intermediate's uplink included.
LOAD enforces rule 4, so that the retry limit leaves room for a switch.
Rule 5 keeps a stale partial within one generation of the stored one, because toggles are at least one parent timeout apart.
Rule 6 keeps the parent's timeout from aborting a chunk whose partial is late only because a child's members or its busy delay held it back, since such an abort carries the held flag clear and toggles a child whose link works.
Rule 7 keeps the generation of the next partial within two of the parent's stored one: three changes with no partial between them make that partial look exactly one behind, and the parent then ignores the group's partials until its next toggle.
Replays started by partials that hit the retained slot count against the parent's retry limit, as in section 5.8, so stale partials and the resends of other children shorten the retained life, and rule 2 must leave room for them.

The recommended settings for a tree of up to three levels are listed in the following table, for a TIMEOUT T of at least 8R at every engine.

====================================  =========  ================  ================
Engine                                TIMEOUT    PTIMEOUT.timeout  PTIMEOUT.retries
====================================  =========  ================  ================
Root                                  T          --                3
Intermediate                          T          T + 2R            3
Leaf under the root                   T          T + 2R            3
Leaf under an intermediate            T          2T + 5R           3
====================================  =========  ================  ================

For example, with R = 100 and T = 1,000, a leaf under the root waits 1,200 cycles for its parent and a leaf under an intermediate 2,500.
The leaf under the root meets rule 1 (1,200 > 1,100) and rule 2 at the root (3,000 > 1,400).
The leaf under an intermediate meets rule 3 (2,500 > 2,400) and rule 2 at the intermediate (3,000 > 2,700).
A waiting slot of the first leaf ends locally after (3 + 1) x 1,200 = 4,800 cycles, and one of the second after 10,000.

5.10.7 Failures outside the second tree
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A second tree covers the failure of one link of an edge, in one or both directions.
A failed engine, or both links of one edge failing together, still ends chunks by the rules of section 5.8, as local aborts and tree errors, and the host must then load a new tree.
A link that delays a partial beyond rule 5 is not covered either, because its partial can move the port bit back.

6. Arithmetic
=============

6.1 Upcast
----------

Each element is converted exactly to its real value and multiplied by 2^in_scale, with in_scale from -64 to +63.
An MX element is also multiplied by 2^(S - 127), where S is the scale byte of its block.
The element formats are listed in the following table.

=========  ====================================================  ==================  ================
Format     Encoding                                              Largest finite      Infinity
=========  ====================================================  ==================  ================
E4M3       float8_e4m3fn, S.1111.111 is NaN                      448                 none
E5M2       IEEE 754 conventions, 5 exponent and 2 fraction bits  57344               yes
BF16       the upper 16 bits of an fp32 value                    (2 - 2^-7) x 2^127  yes
FP16       IEEE 754 binary16                                     65504               yes
MX E4M3    E4M3 element x 2^(S - 127)                            448 x 2^127         none
MX E5M2    E5M2 element x 2^(S - 127)                            57344 x 2^127       yes
=========  ====================================================  ==================  ================

Subnormal elements of every format are converted exactly.
NaN becomes the default NaN 0x7FC00000, infinity stays infinity of its sign, and zeros keep their sign, whatever the scales.
A scale byte of 255 makes every element of its block the default NaN.

The scaled value is then placed in fp32 by the range rule.
A finite non-zero value of magnitude below 2^-126 becomes zero of its sign, and a finite value of magnitude 2^128 or more becomes fp32's largest finite value, (2 - 2^-23) x 2^127 (0x7F7FFFFF), with its sign.
Either case sets the range flag of the chunk (section 6.6).
Every other value is an fp32 normal number or zero, and is exact.
E4M3, E5M2 and FP16 elements with the in_scale range never meet the range rule, so their upcast is exact.
BF16 and MX elements can leave fp32's normal range, so their upcast is not exact for such values, and the range flag reports it.
Elements past the chunk's count are zero.

6.2 Accumulation
----------------

Contributions are added in fp32 with round-to-nearest-even, in the order the accumulator receives them, which is free.
An exact group adds in fixed point instead (section 6.7).
The first contribution to reach a row is written unchanged, so a lone -0 stays -0.
Any NaN operand, or infinities of opposite sign, give the default NaN.
+0 plus -0 is +0, and x plus -x is +0.
Sections 6.2, 6.5 and 6.7 apply to sum groups without the exact flag, to minimum or maximum groups and to exact groups respectively.
A sum whose magnitude after rounding is below 2^-126 is replaced by zero of the sum's sign.
A sum of finite operands whose rounded magnitude is above fp32's largest finite value becomes that value with its sign, not infinity.
Either case sets the range flag of the chunk (section 6.6).
An infinite sum therefore comes only from an infinite input, and a NaN only from a NaN input or from infinities of opposite sign.

The accuracy of a sum depends on the input format, as listed in the following table.
The bound is taken against the exact sum of the upcast values, after the range rule of section 6.1, and holds whenever the chunk's range flag is clear.

===========================  =======================================================================
Input format                 Sum
===========================  =======================================================================
E4M3, up to 64 members       Exact, so it does not depend on arrival order, because every partial sum
                             is a multiple of 2^(in_scale-9) of magnitude below 2^(in_scale+15)
E5M2, exact group            Exact, and the result is the exact sum rounded once to the output format
                             (section 6.7), so it does not depend on arrival order; in tree mode one
                             rounding per level (section 5.8)
Other E5M2, BF16, FP16, MX   Within the recursive-summation bound, (members - 1) x 2^-24 x the sum of
                             the magnitudes, and may depend on arrival order
===========================  =======================================================================

E4M3, E5M2 and FP16 sums never set the range flag, except for a partial off the grid of an exact parent (section 6.7).

6.3 Downcast
------------

The fp32 sum v is converted to the output format as x = v x 2^out_scale, rounded once to nearest even, with subnormal results in the target format and underflow to zero of x's sign.
out_scale ranges from -64 to +63 and also applies to fp32 output.
NaN becomes the format's NaN (fp32 0x7FC00000, bf16 0x7FC0, fp16 0x7E00, E4M3 0x7F, E5M2 0x7E).
Infinity stays infinity in fp32, bf16, fp16 and E5M2, and becomes NaN of the same sign in E4M3 (0x7F or 0xFF).
The smallest fp16 subnormal is 2^-24.

6.4 Overflow and saturation
---------------------------

A finite element overflows when its rounded magnitude exceeds the format's largest finite value.
The exact thresholds on the magnitude of x are listed in the following table.

=======  ========================  ======================  =================  =================
Format   Overflow when abs(x)      Largest finite value    Default policy     Non-saturating
=======  ========================  ======================  =================  =================
E4M3     > 464                     448 (0x7E)              448                NaN (0x7F/0xFF)
E5M2     >= 61440                  57344 (0x7B)            57344              infinity
BF16     >= (2 - 2^-8) x 2^127     0x7F7F                  largest            infinity
FP16     >= 65520                  65504 (0x7BFF)          65504              infinity
FP32     >= (2 - 2^-24) x 2^127    0x7F7FFFFF              largest            infinity
=======  ========================  ======================  =================  =================

Under the default policy an overflowed element becomes the largest finite value with its sign.
Under the non-saturating policy (CFG0.sat_policy = 1) it becomes infinity, or NaN for E4M3, with its sign.
The saturated flag of a result is set when any element of the chunk overflows, under either policy.
The expected fp8 values are those of ml_dtypes casts (float8_e4m3fn, float8_e5m2) of x after clamping to the largest finite value under the default policy, and of x itself under the non-saturating policy.
The expected fp16 values are NumPy float16 casts taken the same way.

6.5 Minimum and maximum
-----------------------

A group whose operator is minimum or maximum keeps, element by element, the smallest or largest of its members' upcast values, following the minimum and maximum operations of IEEE 754-2019.
Each step compares the value held for the row with the next contribution, in the order the accumulator receives them, as listed in the following table.

==============================================  =====================  =====================
Operands a and b                                minimum(a, b)          maximum(a, b)
==============================================  =====================  =====================
Either is NaN                                   0x7FC00000             0x7FC00000
-0 and +0, in either order                      -0                     +0
-infinity and any other non-NaN x               -infinity              x
+infinity and any other non-NaN x               x                      +infinity
Other values                                    the smaller            the larger
==============================================  =====================  =====================

An fp32 subnormal operand, which only a child engine's partial or a parent's result can carry, is read as zero of its sign.
The result is one of the operands as read, bit for bit, so no rounding takes place.
The first contribution to reach a row is written unchanged, as for sums, so a one-member group returns its member's values.
Because minimum and maximum are associative and commutative over the upcast values, including the order of -0 below +0, the result is exactly the smallest or largest upcast value for every input format and does not depend on arrival order, in tree mode too.
The upcast values are those after the range rule of section 6.1, so a BF16 or MX element clamped or flushed there is compared as clamped or flushed, and sets the range flag.
The output scale, downcast, saturation check and result flags of sections 6.3 and 6.4 apply to the minimum or maximum as they do to a sum.

6.6 Range flag
--------------

The range flag of a chunk is set when a value of the chunk left fp32's range: an element clamped or flushed by the upcast's range rule (section 6.1), or a sum clamped or flushed in the accumulator (section 6.2).
In an exact group it is also set by an operand off the grid or beyond 2^61 - 1 units, and by a sum clamped to 2^61 - 1 units (section 6.7).
E5M2 contributions to an exact group never set it on one engine.
An element past the chunk's count, a zero, an infinity and a NaN never set it.
The flag is carried in bit 5 of every result packet of the chunk, whatever the output format, and it is sticky in the group's completion record (section 9.5).
It is independent of the saturated flag, which describes the downcast of section 6.4.

In tree mode the flag travels both ways.
A child's partial carries the flag of the child's own sum, and the parent sets the flag of its chunk when it accepts a partial that carries it.
The parent's result and every replay carry the flag of the parent's chunk.
A child sets the flag of its chunk when it accepts a result that carries it, and its results to its own members and children then carry it.
A range event at any engine of a tree therefore reaches the results of every engine.
The flag of an aborted chunk is dropped with the chunk.

6.7 Exact accumulation
----------------------

A sum group loaded with the exact flag and E5M2 input accumulates each element as a fixed-point count of the grid unit u = 2^(in_scale - 16).
Every E5M2 element times 2^in_scale is an integer multiple of u of magnitude below 2^32 u (57,344 is 1.75 x 2^31 u), so the contributions of a chunk add without rounding.

Each element of an exact chunk is held as a 64-bit word, whose fields are listed in the following table.

=======  =======  =========================================================================
Bits     Field    Meaning
=======  =======  =========================================================================
61:0     count    Two's-complement count of u, zero in every state other than finite
63:62    state    0 finite, 1 +infinity, 2 -infinity, 3 NaN
=======  =======  =========================================================================

The word is split over the chunk's slot pair.
Each bank's accumulator memory has an even half and an odd half, each of SLOTS/2 x RPB words, where RPB = ceil(16 / PORTS), and row r of slot s sits at address (s >> 1) x RPB + floor(r / PORTS) of the half of its slot's parity.
An ordinary chunk reads and writes only the half of its own slot.
An exact chunk holds bits 31:0 of each element in the even half and bits 63:32 (the state and count bits 61:32) in the odd half, as 32-bit lane words that each carry their own SECDED code, as ordinary fp32 words do.
A single-bit error in either half is corrected and counted, and an uncorrectable error in either half aborts the chunk (section 5.6).
As for ordinary words, errors are checked only where the word is read as the accumulator operand.
The result buffer holds fp32 values for exact chunks too.

Each operand is an fp32 value, either an E5M2 element after the upcast of section 6.1 or a child's partial without scale.
It is converted to a word as listed in the following table.

===============================  ==========================================================================
Operand x                        Word
===============================  ==========================================================================
NaN                              state NaN
+infinity or -infinity           state +infinity or -infinity
Zero or fp32 subnormal           count 0
Other                            count x / u, rounded to the nearest integer with ties to even, and clamped
                                 to +-(2^61 - 1) when its magnitude exceeds 2^61 - 1
===============================  ==========================================================================

Rounding (x not a multiple of u) and clamping each set the range flag of the chunk.
A zero or subnormal operand does not.
E5M2 contributions are never rounded or clamped.

The first operand to reach a row writes its own word.
Each later operand is added to the word held for the row as listed in the following table.

=================================================  ================================================
Operands                                           Sum
=================================================  ================================================
Either is NaN, or +infinity with -infinity         NaN
One or both infinite, of one sign                  That infinity
Both finite                                        The counts added exactly, and a sum beyond
                                                   +-(2^61 - 1) clamped to +-(2^61 - 1)
=================================================  ================================================

A clamped sum sets the range flag.

When the chunk is complete, each word is converted to fp32 as listed in the following table.

==================  ===========================================================================
Word                fp32 value
==================  ===========================================================================
NaN                 0x7FC00000
+infinity           0x7F800000
-infinity           0xFF800000
Count 0             +0 (0x00000000), even for a lone -0 contribution
Other count         count x u rounded once to 24 significant bits, to nearest even for FP32
                    output and for every partial, and to odd otherwise
==================  ===========================================================================

Rounding to odd truncates to 24 significant bits and sets the last bit when any discarded bit is set.
The value is always a normal fp32 number, because u >= 2^-80 and the magnitude of the sum is below 2^108.
The downcast of section 6.3 then applies the output scale and rounds once to nearest even.
For E4M3, E5M2, BF16 and FP16 output the result is therefore the exact sum correctly rounded once, and the overflow check and saturated flag of section 6.4 decide as for the exact value.
For FP32 output the result is the exact sum rounded to nearest even, with the output scale applied by section 6.3.

7. Results and NACKs
====================

A complete chunk is sent to every member of the group, one packet per member, on the port the member is attached to.
A child engine with a second link receives it on the port that its port bit names (section 5.10.4).
In a reduce-scatter group it is sent to the chunk's owner only, and the abort NACKs of an all-gather chunk go to its owner only (section 5.9).
Its header carries opcode result, the output format, the group, the chunk, the member's rank, the count and the flags.
Result packets of one member leave in completion order, and the packets of one chunk to the members of one port leave in ascending rank order.
Results of different chunks may complete in any order.
Busy and draining NACKs, and the abort NACKs that answer an all-gather contribution's fault (section 5.9), leave between packets on the port the refused packet came in on, in decision order.
All-chunks busy NACKs leave in the order of the replicator's work items for that port, one per member of the group on the port.
Abort NACKs leave in place of the result packets of the aborted chunk.
A slot's result is read once from the accumulator banks by each port that has members, and every packet on that port is sent from that port's copy.
Egress backpressure delays only the packets of the held port.
Each port's work queue holds one entry for every slot and one mark for every group, so a completion or abort is taken at once whatever the state of the ports, and results to open ports are never delayed by a held one.
A held port can delay the free of a slot whose members include that port, and so the allocation of later chunks of that group, but it never stops accumulation.

A member must expect the following, because NACKs and results of different attempts can cross:

* an abort NACK for a chunk it has not sent, which it ignores;
* a busy, abort or draining NACK for a chunk whose result it already has, which it ignores;
* a result for a chunk it is about to resend, which it accepts, because an earlier copy of its contribution may have been added;
* an all-chunks busy NACK, after which it resends every chunk of the group it has sent without a result, and the copies of chunks that were already accepted are dropped as duplicate or late.

7.1 Status packets
------------------

When a group's drain after teardown ends, every member that is not a child engine receives one status packet on its port: opcode status, the group, chunk 0, the member's rank, count 0, format 0, the epoch, and the flags saturated, ecc_error, aborted, tree_error and range of the group's completion record as it stood when the drain ended.
Status packets leave between packets like NACKs and are never dropped.
A LOAD of the group is refused while one of its status packets still waits at an egress port.

8. Requests that meet
=====================

The cases where requests can meet on one resource are listed in the following table with their outcome.

===========================================================================  ============================================================================================================
Case                                                                         Outcome
===========================================================================  ============================================================================================================
Several members of one chunk arrive in the same cycle                        Decisions are taken one per cycle in a free order; the first allocates, the rest hit; the sum is the same
Contributions to one row from several ports                                  Added in a free order; E4M3 and exact E5M2 sums are exact, the others within the bound;
                                                                             minimum and maximum are exact in any order
Timeout in the same cycle as the last member                                 The last member is decided first and the chunk completes
Contribution while the slot's result is being copied                         Dropped as late (the slot is full)
Contribution after the slot was freed                                        Dropped as late (the chunk is done)
Teardown against contributions in flight                                     Hits are added; misses get a draining NACK
Load or read-back against lookups                                            Each lookup sees the whole old or the whole new context
Host counter read against events                                             The read returns the value before or after the event's count
Refusal while the port's egress is held                                      Eight NACKs wait; later refusals mark the group for an all-chunks busy NACK
Acknowledgement from a child against the ack timer                           Whichever the tracker sees first; a resend after the last
                                                                             acknowledgement is answered by the child with another acknowledgement
Acknowledgement against the free of its retained slot                        Recorded (section 5.3, row 7) or dropped as late (row 8), and
                                                                             the choice is free
Parent result against the parent timeout                                     A result decided before the resend is accepted; a resend that
                                                                             crosses the result reaches the retained or freed slot and is dropped
Parent abort NACK against the partial it crossed                             The child resends; the parent's new attempt adds it once
Parent result against a local abort of the waiting slot                      Whichever the engine decides first. A result first is accepted
                                                                             and sent to the members, and the abort is not applied. A result
                                                                             after the abort is dropped without an acknowledgement
Counter events of several ports for one group                                Every event is counted; see 9.4 for the rate at which drops are taken
Counter read against counter events                                          The read returns the value before or after each event's count
COUNTER_CLR against counter events                                           An event in the cycle of the clear counts from zero
First errors of several sources in one cycle                                 The lowest port's ingress drop, else the tracker decision, else the
                                                                             uncorrectable error, else the tree error is captured
Two copies of an all-gather chunk from its owner                             The first decided is accepted and completes the chunk; the other is
                                                                             dropped as late
All-gather fault answer while the egress is held                             Eight NACKs wait; later fault answers mark the group for an
                                                                             all-chunks busy NACK
Toggling events of one group in one cycle                                    The group toggles once, and every slot of those events resends on
                                                                             the new current uplink
LINK command near a toggle of its group                                      The two are applied in the order they reach the completion
                                                                             unit, a toggle first is counted as usual, a toggle after the LINK
                                                                             falls within its hold-off, and the group ends on the uplink that
                                                                             the LINK names
Timeout or abort within the hold-off of a LINK                               No toggle, and the slot resends on the uplink that the LINK set
Abort NACK answering a send on the old uplink, after a toggle                No toggle, because the slot's last send was on the other uplink or
                                                                             the hold-off runs, and the slot resends on the current uplink
Result on the uplink that the child has left                                 Accepted, and its acknowledgement leaves on the current uplink
Stale partial of an older link generation against a newer one at the parent  Decided in either order. The port bit follows the newer
                                                                             generation, and the partial decided first is added once, the
                                                                             other dropped as duplicate or late
===========================================================================  ============================================================================================================

9. Registers
============

9.1 Map
-------

The registers are 32 bits wide at byte addresses on the AXI4-Lite port.
Unmapped addresses answer SLVERR, and reserved registers read as zero and ignore writes.
Every address that no table of section 9 lists is unmapped, the port masks and counters of ports at or above PORTS included.
The general registers are listed in the following table.

========  ==============  ======  ===============================================================
Address   Name            Access  Contents
========  ==============  ======  ===============================================================
0x0000    ID              RO      0x4B415931
0x0004    BUILD           RO      [3:0] PORTS, [15:8] LANES, [23:16] SLOTS, [31:24] MAX_MEMBERS
0x0008    STATUS          RO      [0] ready
0x000C    VERSION         RO      [15:8] major and [7:0] minor release number, 0x00000104 (1.4)
0x0010    INT_STATUS      W1C     Interrupt causes (table in 9.3)
0x0014    INT_ENABLE      RW      Interrupt enables, same bits
0x0018    CMD             WO      [31:28] command, [8] uplink of a LINK command, [7:0] group
0x001C    CMD_STATUS      RO      [0] busy, [1] refused, [2] done
0x0020    GROUP_SEL       RW      [7:0] group shown in GROUP_STATE
0x0024    GROUP_STATE     RO      [1:0] status (0 free, 1 active, 2 draining), [15:8] generation
0x0028    COUNTER_CLR     WO      [0] clears every counter
0x0030    ECC_CORR        RO      Corrected single-bit errors
0x0034    ECC_UNCORR      RO      Uncorrectable errors
0x0040    ERR_INFO        RO      First-error capture (9.6)
0x0044    ERR_CHUNK       RO      [15:0] chunk of the captured error
0x0048    ERR_CLR         WO      [0] clears the capture and re-arms it
0x0050    GROUP_REC       RO      Completion record flags of the group in GROUP_SEL (9.5)
0x0054    GROUP_DONE      RO      Chunks completed since the group's LOAD
0x0058    GROUP_ABRT      RO      Chunks aborted since the group's LOAD
0x005C    GROUP_LINK      RO      [0] current uplink (0 parent port, 1 second parent port),
                                  [3:2] link generation, [8+p] port bit of port p, of the group
                                  in GROUP_SEL (section 5.10)
0x0060    GROUP_TOGGLES   RO      Toggles of the current uplink since the group's LOAD (9.4)
========  ==============  ======  ===============================================================

The other bits of GROUP_LINK read as zero.
Its port bit of port p is 1 when the child engine of port p was last heard on alt(p).

9.2 Group context
-----------------

A context is written into staging registers and loaded with a command, so it changes atomically.
The staging registers are listed in the following table.

============  ===============  ================================================================
Address       Name             Contents
============  ===============  ================================================================
0x0100        MEMBER_LO        Member bitmap, ranks 0 to 31
0x0104        MEMBER_HI        Member bitmap, ranks 32 to 63
0x0108        CHILD_LO         Children bitmap (ranks that are child engines), ranks 0 to 31
0x010C        CHILD_HI         Children bitmap, ranks 32 to 63
0x0110        CFG0             [1:0] role (0 root, 1 intermediate, 2 leaf), [3:2] in_fmt, [5:4] out_fmt, [6] sat_policy, [14:8] in_scale, [22:16] out_scale, [30:24] quota
0x0114        CFG1             [2:0] parent port, [6:4] second parent port, [7] its enable, [13:8] uplink rank, [23:16] uplink group, [31:24] epoch
0x0118        TIMEOUT          [23:0] timeout in cycles (also the acknowledgement timer of retained results)
0x011C        PTIMEOUT         [23:0] parent timeout in cycles, [27:24] retries (retry limit)
0x0120        BASE_CHUNK       [15:0] first chunk of the window
0x0124        RETRY            [15:0] delay in cycles before a partial is resent after a busy NACK
0x0128        CFG2             [1:0] reduce, the reduction operator (0 sum, 1 minimum, 2 maximum), [4] bit 2 of in_fmt, [5] bit 2 of out_fmt, [6] exact (section 6.7), [9:8] coll, the collective (0 allreduce, 1 reduce-scatter, 2 all-gather, section 5.9)
0x012C        ALT_PORTS        [4p+2:4p] alt(p), the second port of port p, and [4p+3] its enable, for each port p (section 5.10)
0x0140 + 8p   PORT_MASK_LO(p)  Members attached to port p, ranks 0 to 31
0x0144 + 8p   PORT_MASK_HI(p)  Members attached to port p, ranks 32 to 63
============  ===============  ================================================================

Scales are seven-bit two's complement.
The formats are three-bit codes of section 4.3, with bits 1:0 in CFG0 and bit 2 in CFG2, so that software that writes CFG2 as zero loads codes 0 to 3 as before.
The commands are listed in the following table.

=====  ==========  ===========================================================================
Code   Command     Action
=====  ==========  ===========================================================================
1      LOAD        Copy the staging registers into the group, increment its generation, make it active
2      READ        Copy the group's context into the staging registers
3      TEARDOWN    Move an active group to draining
4      LINK        Make CMD[8] the current uplink of the group (0 parent port, 1 second parent port)
=====  ==========  ===========================================================================

LOAD is refused when the group is not free, when in_fmt is FP32 or 7, when out_fmt is above 4 (an MX format or 7), when CFG2.reduce is 3, when the member bitmap is empty or names a rank at or above MAX_MEMBERS, when the port masks overlap or their union differs from the member bitmap, when quota is 0 or above SLOTS, or when a status packet of the group still waits (7.1).
The tree fields are checked as well, and LOAD is refused when the role is 3, when the children bitmap is not inside the member bitmap, when a leaf has children or an intermediate has none, or, for a leaf or intermediate, when the parent port is at or above PORTS, the parent port carries members of the group, PTIMEOUT.timeout or PTIMEOUT.retries is 0, or another active or draining leaf or intermediate group has the same uplink group.
A root with children needs PTIMEOUT.retries above 0 and TIMEOUT above 0.
With CFG2.exact set, LOAD is also refused when in_fmt is not E5M2 (code 1), when CFG2.reduce is not sum, or when quota is below 2.
LOAD is refused when CFG2.coll is 3.
A reduce-scatter or all-gather group (CFG2.coll 1 or 2) is also refused when it is a tree group (role not root, or a children bitmap that is not empty), or when its member bitmap is not exactly ranks 0 to N - 1 for some N from 1 to MAX_MEMBERS.
An all-gather group is also refused when CFG2.reduce is not sum or CFG2.exact is set.
For a root, CFG1 bits 23:0 and PTIMEOUT.timeout are ignored, and READ returns them as zero, but a root with CFG1 bit 7 set is refused (table below).
READ returns ALT_PORTS as loaded.

The second tree adds the LOAD refusals in the following table, checked in the order of the table.
Any one of them refuses the LOAD, and every other LOAD rule is unchanged.
A second parent port counts only when CFG1 bit 7 is set, and an alt(p) only when its enable is set.

=====  ==========================================================================================
Order  LOAD is refused when
=====  ==========================================================================================
1      The second parent port is enabled in a root group
2      The second parent port is at or above PORTS
3      The second parent port equals the parent port
4      The second parent port carries members of the group (any rank in its port mask)
5      PTIMEOUT.retries is below 2 and the second parent port is enabled
6      alt(p) is enabled and port p's mask is not exactly one rank that is also in the children
       bitmap
7      alt(p) equals p
8      alt(p) is at or above PORTS
9      alt(p) carries members of the group
10     alt(p) equals the parent port of a leaf or intermediate group, or the enabled second
       parent port
11     alt(p) equals the enabled alt(q) of another port q
=====  ==========================================================================================

ALT_PORTS keeps the fields of ports 0 to PORTS - 1 only, and the fields of the other ports are reserved, read as zero and ignore writes, so no alt(p) of a port at or above PORTS is ever enabled.
TEARDOWN is refused when the group is not active.
LINK is refused when the group is free or has no enabled second parent port.
A LINK that names the current uplink changes nothing and completes.
Any other accepted LINK sets the current uplink, increments the link generation and starts the hold-off, exactly as a toggle does (section 5.10.2), but it is not counted in GROUP_TOGGLES or uplink_left and raises no interrupt.
A refused command sets CMD_STATUS.refused and the command-refused interrupt.
READ is refused when the group is free, and command codes other than 1 to 4 are refused.
CMD_STATUS.busy is set from the command write until the command has taken effect.
A LINK takes effect in the completion unit up to eight cycles after CMD_STATUS.done rises, and GROUP_LINK shows its uplink from then on.
A command written while none is busy clears refused and done, and then sets refused if it is refused or done when it completes.
A command written while one is busy is refused and sets refused, and leaves done to the running command, which goes on.
A write to a staging register while a command is busy is held, and its response is delayed until the command ends, so LOAD and READ copy a consistent context.

9.3 Interrupts
--------------

The interrupt causes are listed in the following table.
``irq`` is high while any enabled cause is set.

=====  ===============  ==========================================
Bit    Cause            Set when
=====  ===============  ==========================================
0      group_freed      A draining group became free
1      cmd_refused      A command was refused
2      ecc_corr         A single-bit error was corrected
3      ecc_uncorr       An uncorrectable error was found
4      first_error      An error was captured (9.6)
5      tree_error       A tree exchange reached its retry limit
6      link_toggle      A group's current uplink toggled (5.10.2)
=====  ===============  ==========================================

9.4 Counters
------------

Each port has sixteen 32-bit saturating counters at 0x1000 + 0x40 x p + 4 x c, cleared by COUNTER_CLR.
Every dropped or refused packet lands in exactly one counter of the port it came in on.
The counters are listed in the following table.

=====  ==============  ================================================================
c      Name            Counts
=====  ==============  ================================================================
0      accepted        Contributions accepted
1      errored         Dropped for ``tuser``
2      length          Dropped for length (ingress or tracker)
3      keep            Dropped for ``tkeep``
4      protocol        Dropped for opcode
5      unknown         Dropped for unknown group
6      rank            Dropped for rank
7      format          Dropped for format
8      duplicate       Dropped as duplicate
9      late            Dropped as late, including outcomes 12 and 13
10     busy            Refused with a busy NACK
11     draining        Refused with a draining NACK
12     abort_sent      Abort NACKs sent on this port, including those that answer an
                       all-gather contribution's fault (section 5.9)
13     result_sent     Result packets sent on this port
14     nack_sent       Busy (including all-chunks) and draining NACKs sent on this port
15     ecc_flagged     Result packets sent with the ecc_error flag
=====  ==============  ================================================================

Each port has a second set of sixteen counters at 0x1200 + 0x40 x p + 4 x c, listed in the following table, and counters 6 to 15 of the set read as zero.

=====  ==============  ================================================================
c      Name            Counts
=====  ==============  ================================================================
0      partial_sent    Partials sent to the parent on this port
1      ack_sent        Acknowledgements sent on this port
2      status_sent     Status packets sent on this port
3      replay_sent     Results sent again to a child engine on this port
4      parent_nack     NACKs from the parent applied to a waiting slot (outcome 14)
5      uplink_left     Toggles that moved a group's current uplink off this port
=====  ==============  ================================================================

GROUP_TOGGLES counts the toggles of the group in GROUP_SEL since its LOAD and saturates at 2^32 - 1, as GROUP_DONE does.
A toggle is a move of the current uplink by a parent timeout or an abort NACK (section 5.10.2), and a LINK command is counted neither there nor in uplink_left.

Each group has eight 32-bit saturating counters at 0x2000 + 0x20 x g + 4 x c, listed in the following table.

=====  ==============  ================================================================
c      Name            Counts
=====  ==============  ================================================================
0      accepted        Contributions, results and acknowledgements accepted
1      fault           Packets dropped for errored, length, keep, protocol, unknown,
                       rank or format, by the group in their header
2      redundant       Packets dropped as duplicate or late (outcomes 8, 9, 12, 13)
3      nacked          Busy and draining NACK decisions
4      completed       Chunks completed (results handed to the egress)
5      aborted         Chunks aborted, locally or by timeout or error
6      saturated       Completed chunks with the saturated flag
7      tree_error      Tree exchanges that reached their retry limit
=====  ==============  ================================================================

A packet from the parent whose uplink group is not found is counted under the group in its header.
An all-gather contribution answered for a fault (section 5.9) is counted once, under its drop reason in its port's counters and in its group's fault counter, when the tracker decides it.
The collective adds no counter: a collective mismatch counts as format, a non-owner's all-gather contribution as rank, and a late copy of an all-gather chunk as late.
The per-group counters are kept in memory and updated at one event per counter per cycle.
The ingress drops of all ports share the fault counter and are taken one per cycle in round robin.
Each port holds up to four drops that are not yet counted, and its ingress stops accepting beats while four wait, so a port that drops a packet on every cycle is slowed to its share of that rate, and no event is ever lost.
A read of a per-group counter returns its value with every event counted that was decided before the read was taken.
COUNTER_CLR clears every per-port, per-group and ECC counter, and an event in the cycle of the clear counts from zero.

9.5 Completion record
---------------------

Each group keeps a completion record, cleared by LOAD and read through GROUP_SEL.
GROUP_REC holds [0] saturated (a completed chunk of the group overflowed its output format), [1] ecc_error (an uncorrectable error aborted a chunk of the group or was found in one of its results, or the parent's result carried the flag), [2] aborted (a chunk was aborted), [3] tree_error (a tree exchange reached its retry limit) and [4] range (a completed chunk of the group carried the range flag).
GROUP_DONE and GROUP_ABRT count completed and aborted chunks since the LOAD and saturate at 2^32 - 1.
The status packet of section 7.1 carries the flags as they stand when the drain ends.

9.6 First-error capture
-----------------------

The capture holds the first error after it was last cleared, and sets the first_error interrupt cause.
An error is a packet dropped at ingress or by the tracker (every outcome other than 0, 10, 11 and 14), an uncorrectable error in a bank or an egress copy, or a tree error.
ERR_INFO holds [3:0] the outcome or drop reason, [5:4] the kind (0 drop, 1 uncorrectable error, 2 tree error), [6] more (another error followed), [7] valid, [10:8] the port (for an uncorrectable error, the bank or egress port), [23:16] the group and [31:24] the rank as received, except that the group of a packet from the parent dropped by the ingress checks (5.2) is the engine's own group whose uplink group the packet carries; ERR_CHUNK holds the chunk.
Fields that do not apply to the kind read as zero.
A tree error holds the group and the chunk.
When several errors happen in one cycle, the ingress drop of the lowest port is captured, else the tracker decision, else the uncorrectable error (banks before egress ports, lowest first), else the tree error, and more is set.
Packets that end in one cycle on different ports can be judged in different cycles, so which of their drops is captured is free.
ERR_CLR clears valid and more; an error in the cycle of the clear is captured.
An interrupt cause raised in the same cycle as its write-1-to-clear stays set.

10. Reset
=========

The block has one clock domain and one synchronous reset.
While ``rst_n`` is low, ``s_axis_tready``, ``m_axis_tvalid``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` are low.
A reset frees every group and slot, clears every counter, interrupt status and enable, and drops every packet inside the engine, including a packet partly received; a sender must start a new packet after reset.
Every port accepts transfers from the first cycle after ``rst_n`` rises, and STATUS.ready reads 1 from then on.
The array contents are not cleared and need not be, because every slot and group is written before use.

11. Performance
===============

Every row written to the result buffer passes through three conversion stages after the accumulator write, for every group and mode, and the stages pass the value unchanged where there is nothing to convert.
Every result therefore leaves three cycles later than in release 1.2, and the latency limits below include these stages.
The targets are measured in test and are listed in the following table.

=============  ======================================================================================  =========
Target         Condition                                                                               Limit
=============  ======================================================================================  =========
Throughput     All eight ports offer back-to-back 2,048-element E4M3 contributions for 32 groups of     >= 97%
               eight members (one member per port), member skew up to 800 cycles, E4M3 output,
               egress open, 20,000 cycles; accepted packets over offered packets
Latency        From the last beat of the final contribution to the first result beat on every          <= 64
               member's port, egress open; for a lone final contribution, and for all members          cycles
               arriving in one cycle
Throughput     The same with MX E4M3 contributions, and with BF16 contributions (33-beat packets)      >= 97%
of formats
Latency        A lone final contribution in each input format, to a group of each operator             <= 64
of formats                                                                                             cycles
Throughput     The first throughput condition with E5M2 contributions to exact groups, member skew     >= 97%
exact E5M2     up to 400 cycles; also reported at member skew 800 cycles, without a limit
Latency        A lone final contribution to an exact E5M2 group                                        <= 64
exact E5M2                                                                                             cycles
Robustness     16 groups of eight members, four of them faulty, quota 4 and TIMEOUT 3,000 in every     >= 95%
               group, 6,000 cycles. Member models corrupt 2% of all offered packets, carried by the
               faulty groups; no result is wrong, every fault lands in its own counter; goodput of
               the clean groups against the fault-free run
Throughput     The first throughput condition with every group a reduce-scatter group                  >= 97%
Throughput     Eight all-gather members, one per port, in one group; each sends exactly one of its      >= 97%
               own chunks in every period of 136 cycles at a random offset within the period,
               member skew up to 400 cycles, 20,000 cycles; result beats delivered over result
               beats offered (N result packets per accepted chunk)
Latency        A lone final contribution to a reduce-scatter chunk, to the first result beat on        <= 64
               the owner's port, and the one contribution of an all-gather chunk, to the first          cycles
               result beat on every member's port, egress open
Link failure   Two leaves and a root with a second link on every edge, at the recommended settings     No local
               of section 5.10.6, with every chunk sent at once. One link of any edge fails in one     abort, no
               or both directions at any moment, and every chunk completes at every member with        tree error
               its correct result
=============  ======================================================================================  =========

A member skew of up to S cycles means that each member starts after its own random delay of 0 to S cycles, and each port then sends its members' ready contributions back to back in chunk order.
The clean groups keep their goodput only while the quotas of all groups sum to at most SLOTS, because a chunk with a corrupted contribution holds its slot until its timeout.

The extra latency of the chunks in flight at a link failure and the throughput after the switch are reported without a limit, and a group without second ports keeps every target of the table.
All-gather is also measured, without a limit, with random gaps at exactly line rate, with every member offering its chunks back to back (busy NACKs hold the members back), and with 2% of packets corrupted, where no result may be wrong and no chunk may hang.
