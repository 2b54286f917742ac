===========================
Kayes-INR Microarchitecture
===========================

1. Block structure
==================

The engine is one synchronous block, ``kay_inr``, with one clock (``clk``) and one synchronous active-low reset (``rst_n``).
Contributions enter on PORTS stream ports, are stored whole in a per-port packet buffer, judged, and classified by one chunk tracker.
Accepted packets are drained row by row into PORTS accumulator banks through a periodic Latin-square rotation.
The last contribution to reach a row copies the finished fp32 row into the bank's result-buffer slice.
A group loaded as exact accumulates each element as a 64-bit fixed-point word in a pair of slots, and its last contribution converts the word to fp32 on the way to the slice (section 8.4).
Each egress port copies a finished chunk once through a second rotation, converts it, and sends one packet per member from that copy.
A reduce-scatter result goes only to the port of the chunk's owner, and an all-gather chunk is completed by its owner's contribution alone (sections 4.2 and 9.1).
A tree group can have a second link on each edge, which changes only the ports that its packets leave on and two header fields (section 12).

The units and their owners in the source tree are listed in the following table.

=====================  ===========================================  ==========
Module                 Function                                     Instances
=====================  ===========================================  ==========
``kay_ingress``        Stream slave, header parse, judgement        PORTS
``kay_pkt_buffer``     128-beat packet store, 4-way interleaved     PORTS
``kay_lookup_arb``     Round-robin group-table lookup arbiter       1
``kay_control``        AXI4-Lite registers, group table, counters   1
``kay_chunk_tracker``  Slot CAM, group state, decision pipeline     1
``kay_completion``     Row-done maps, lane counts, timeout scanner  1
``kay_bank_sched``     Lanes, look-ahead window, upcast, rotator    1
``kay_acc_bank``       Accumulator SRAM halves, fp32 and exact      PORTS
                       adders, conversion, result slice
``kay_replicator``     Work items per port, slot free               1
``kay_result_xbar``    Egress rotation over result slices           1
``kay_egress``         Result queue, downcast, NACK merge, stream   PORTS
``kay_phase``          Rotation phase counter                       1
=====================  ===========================================  ==========

Shared primitives sit behind wrappers: ``kay_ram_1r1w`` (every array), ``kay_fifo`` and ``kay_rr_arb``.

2. Conventions
==============

Per-port and per-bank signals of one unit are flattened into one vector, with element ``p`` at ``name[p*W +: W]``.
Widths with a fixed value are named in ``rtl/kay_defs.vh`` (``KAY_SLOT_W`` is 6, ``KAY_COUNT_W`` is 12, ``KAY_RANK_W`` is 6 and so on), so that every unit uses the widths of the largest build and the parameters only size arrays.
``DATA_W`` is LANES times 8.
``RPB`` (rows per bank and slot) is ceil(16 / PORTS) and ``BANK_ROWS`` is SLOTS times RPB.
``phase`` counts 0 to PORTS-1 and wraps; in the cycle with phase t, lane p drives bank (p + t) mod PORTS and egress q reads slice (q + t) mod PORTS.

Every handshake is valid/ready, with the transfer in a cycle where both are high.
Event buses (``*_valid`` without ``*_ready``) are single-cycle pulses that the receiver must take.

3. Primitives
=============

The primitive wrappers have the following ports.

``kay_ram_1r1w #(DEPTH, WIDTH)``: ``clk``, ``wr_en``, ``wr_addr``, ``wr_data``, ``rd_en``, ``rd_addr``, ``rd_data``.
The read data is registered and valid one cycle after ``rd_en``.
A read of the address written in the same cycle returns the old word.
The contents start undefined.

``kay_fifo #(WIDTH, DEPTH)``: ``clk``, ``rst_n``, ``in_valid``, ``in_ready``, ``in_data``, ``out_valid``, ``out_ready``, ``out_data``, ``count``.
It is first-word fall-through with registered outputs, and ``count`` has clog2(DEPTH+1) bits.

``kay_rr_arb #(N)``: ``clk``, ``rst_n``, ``request`` [N], ``advance``, ``grant`` [N].
``grant`` is a combinational one-hot choice among the requests, starting after the last granted one.
The pointer moves past the granted requester when ``advance`` is high.

4. Ingress and packet buffer
============================

4.1 Ingress
-----------

The ingress of port p parses the header beat, sends a lookup for the group, stores the payload in its packet buffer, and judges the packet after ``tlast``.
Each lookup response also starts the packet's chunk owner in the ingress's own ``kay_owner`` (section 4.2), and the packet is judged only after its owner has returned.
A passing packet leaves as a descriptor to the tracker, together with a record for its lane.
The ingress holds NACK_CREDITS (8) credits, one for every entry of its egress NACK queue.
A descriptor takes a credit when one is left and is marked with ``desc_credited``, and it never waits for one.
``desc_credited`` can rise while the descriptor waits for the tracker, because a credit may come back meanwhile, and it is taken with the transfer.
A credit is returned by the top level for every credited decision on this port that sends no NACK, and by the egress of this port for every reply (NACK or acknowledgement) it sends from its queue.
A refusal without a credit is answered through the replicator (section 9).

The payload length follows the header's format code, with four bytes per element for FP32, two for BF16 and FP16, and one for every other code, reserved codes included.
A packet therefore has up to 16 payload beats in an fp8 or MX format, 32 in BF16 or FP16 and 64 in FP32, in one to four blocks of the packet buffer.
A packet that has more payload beats than its header declares is marked as a length fault at the first extra beat.
Its extra beats are accepted and discarded until ``tlast``, so that a lost ``tlast`` can never hold the buffer.

An MX header (format 5 or 6) carries one scale byte per block of 32 elements above its 16 header bytes.
Scale byte k is needed while 32k is below the count, and a needed byte without ``tkeep`` makes the header a keep fault, as a missing header byte does.
The rule applies only to a contribution or result whose header beat is followed by payload beats, so a header-only or reserved opcode, or any packet that ends on its header, needs no scale byte whatever its count field.
The header beat loads the needed bytes into a shift register of 4 x LANES bits, with the bytes of blocks past the count loaded as zero.
Each stored payload beat writes the low LANES/4 bits of the register to ``pb_wr_side`` and shifts it down by as many bits, so payload beat k carries scale bytes k x LANES/32 to k x LANES/32 + LANES/32 - 1, the scales of row k.
A packet of any other format loads zero, and its side words are zero.

The range flag of the header (flags bit 5) is kept in the pending entry of a contribution or a result.
The record carries it on ``rec_range`` for a contribution from a child engine and for a result from the parent, and the flags of a member's contribution are ignored.

Results and NACKs are looked up with ``lookup_req_down`` set, and every other packet by its header group.
A result or NACK whose group is not the uplink group of a local leaf or intermediate group, as in an engine without a parent, comes from a member and is dropped as protocol.
The sender is classed at the lookup response: a rank in the children bitmap of a found group is a child engine, and a rank outside it, or any rank of a group that is not found, is a member.
An acknowledgement from a member is therefore a protocol drop, whatever its group.
A reserved opcode (7 to 15) meets no length condition, whatever its count and number of payload beats.
Its keep check covers the 16 header bytes only, so a reserved packet is dropped for keep when a header byte lacks ``tkeep``, and for protocol otherwise.
A header-only opcode passes the length check with any count field, and its descriptor and record carry count 0.
The epoch is checked for packets from the parent and from child engines only.
``desc_group`` and ``drop_group`` carry the local group, except for a packet from the parent whose uplink group is not mapped, which keeps its header group.
A contribution to a leaf or intermediate group is a partial for the parent, and its record carries ``rec_out_fmt`` FP32 and ``rec_out_scale`` 0, so that its final rows raise no saturation flag.
The saturation check of such a group is made on the result-write ops of the parent's result, which carry the group's own output format and scale.

The operator and the collective are checked together with the format, at the lookup response.
The header reduce field (bits 74:72) and ``lk_reduce`` both hold the operator with the exact flag in bit 2, and they are compared whole.
A contribution from a member or a child engine, or a result from the parent, whose reduce field differs from ``lk_reduce`` or whose coll field (bits 79:78) differs from ``lk_coll`` fails the format check, so it is dropped as format only when every earlier check has passed.
A result from the parent to an exact group must also carry the group's output format in header bits 77:75, and one whose field differs from ``lk_out_fmt`` fails the same check.
No other packet is checked for that field, so a result to an ordinary group and a partial to an exact parent pass with any value there.
NACKs and acknowledgements are not checked, whatever their reduce, output format and coll fields.
The four compares are registered together in the pending entry at the lookup response, so the judgement sees one format bit as before.
The descriptor and the lane record carry the group's operator from the lookup (``desc_reduce`` and ``rec_reduce``), never the header's, and the result-write ops of a parent's result take it from the local group.

A contribution to a group whose ``lk_coll`` is ``KAY_COLL_GATHER`` is marked as an all-gather contribution in its pending entry, and the entry takes a member count of 1 in place of ``lk_member_count``.
Its record carries ``rec_member_count`` 1, so the op of each row is both the first and the final op in its bank (section 8), and the result is the upcast value converted once.
The owner returns to the entry named by its tag, and the entry keeps it for ``desc_owner``.
For an all-gather contribution the entry also notes whether the header rank equals the owner, and its member bitmap is replaced by the owner's bit.
An all-gather contribution from any other rank is dropped for rank, at the place of the rank check.
With the owner's bit as its bitmap, the owner's contribution allocates the slot and is its last member in one tracker decision (section 5.1).
Every other packet keeps ``lk_members``, and its owner only travels with the descriptor to the tracker, which hands it on with the slot to the replicator (section 9.1).

An all-gather contribution whose header beat had no ``tuser``, that passes the protocol, group, rank (owner included) and format checks and that fails the errored, length or keep check is not dropped.
It leaves as a fault descriptor, whose ``desc_fault`` holds the first failing reason in the order of the checks (``KAY_RSN_ERRORED``, ``KAY_RSN_LENGTH`` or ``KAY_RSN_KEEP``), and the tracker decides it with that reason so that the egress can answer it with an abort NACK.
``desc_fault`` is zero on every other descriptor.
The header beat's ``tuser`` is kept in the pending entry for this test, because ``tuser`` on a later beat marks the entry errored in the same way.
A fault descriptor takes a NACK credit and is handed over like a passing one, but it sends no lane record, and its blocks are returned on ``pb_free_mask`` with the transfer.
It raises no ``drop_valid``, so the statistics count it from its decision (section 6.2).
The pass and fault flags are formed for each entry, and ``desc_valid``, ``drop_valid`` and the fault reason are taken from them through the one-hot head.

A drop is held while ``drop_ready`` is low, with its fields stable, and the packets behind it wait in the four pending entries.
Its blocks are returned when the drop is taken.

An entry of a reduce-scatter or all-gather group is judged once its packet is complete and its owner has returned, three cycles after its lookup response.
An allreduce entry starts no owner and is judged from its lookup response, as in release 1.3, so allreduce packets keep their released timing, and its ``desc_owner`` is zero.
With the lookup granted in the cycle it is requested, a strided descriptor or drop can leave no earlier than eight cycles after its header beat was taken (five for allreduce) and two cycles after its last beat.
The cycles from the last beat to ``desc_valid`` or ``drop_valid``, with the lookup granted at once, are listed in the following table.

=====================  =============  ==========================
Payload beats          Allreduce      Reduce-scatter, all-gather
=====================  =============  ==========================
0 (header only)        5              8
1                      4              7
2                      3              6
3                      2              5
4                      2              4
5                      2              3
6 or more              2              2
=====================  =============  ==========================

A full chunk has 16 payload beats or more in every format, so the owner adds no cycle to the latency of full chunks (interface section 11).
A lone final contribution of one to three payload beats to a strided group is judged three cycles later, one of four beats two cycles and one of five beats one cycle.
Each cycle that a lookup waits at the arbiter moves the threshold up by one beat, and when eight headers arrive together the last lookup waits seven cycles, which a 16-beat packet still covers.
An entry is held from its header beat to its descriptor or drop, so the four entries admit at most four strided packets in nine cycles.
A stream of short strided packets is therefore taken at four packets in nine cycles, while longer packets keep their line rate.

The ports of ``kay_ingress #(LANES, MAX_MEMBERS, PORT_INDEX)`` are listed in the following table.

=========================  =====  ===============  ==========================================
Signal                     Dir    Width            Meaning
=========================  =====  ===============  ==========================================
``s_axis_tdata``           in     DATA_W           Stream data
``s_axis_tkeep``           in     LANES            Byte enables
``s_axis_tlast``           in     1                Last beat of a packet
``s_axis_tuser``           in     1                Errored beat
``s_axis_tvalid``          in     1
``s_axis_tready``          out    1
``lookup_req_valid``       out    1                Lookup request
``lookup_req_ready``       in     1
``lookup_req_group``       out    KAY_GROUP_W
``lookup_req_down``        out    1                Packet from the parent (10.1)
``lookup_resp_valid``      in     1                Response for this port
``lk_*``                   in     see 6.1, 10.1    Shared lookup response fields, and those of 12.1
``pb_alloc_avail``         in     1                A free block exists
``pb_alloc_block``         in     KAY_PB_BLOCK_W   Block taken on ``pb_alloc_en``
``pb_alloc_en``            out    1
``pb_wr_en``               out    1                Payload write
``pb_wr_block``            out    KAY_PB_BLOCK_W
``pb_wr_beat``             out    KAY_PB_BEAT_W    Beat within the block
``pb_wr_data``             out    DATA_W
``pb_wr_side``             out    LANES/4          Scale bytes of the row (MX), else zero
``pb_free_mask``           out    KAY_PB_BLOCKS    Blocks of a packet dropped here
``desc_valid``             out    1                Descriptor to the tracker
``desc_ready``             in     1
``desc_opcode``            out    4
``desc_group``             out    KAY_GROUP_W
``desc_chunk``             out    KAY_CHUNK_W
``desc_rank``              out    KAY_RANK_W
``desc_count``             out    KAY_COUNT_W      Elements
``desc_generation``        out    KAY_GEN_W        Context generation at lookup
``desc_members``           out    MAX_MEMBERS      Member bitmap
``desc_quota``             out    KAY_QUOTA_W
``desc_timeout``           out    KAY_TIMEOUT_W
``desc_out_fmt``           out    KAY_FMT_W
``desc_out_scale``         out    KAY_SCALE_W
``desc_sat_policy``        out    1
``desc_credited``          out    1                The descriptor holds a NACK credit
``desc_reduce``            out    KAY_REDUCE_W     Operator of the group
``desc_coll``              out    KAY_COLL_W       Collective of the group
``desc_owner``             out    KAY_RANK_W       Owner of the chunk (4.2)
``desc_fault``             out    KAY_REASON_W     Reason of a fault descriptor, else 0
``desc_wire_group`` ...    out    see 10.2         Tree fields of the descriptor
``desc_parent_port`` ...   out    see 12.2         Second-tree fields of the descriptor
``rec_valid``              out    1                Lane record, with the descriptor transfer
``rec_blocks``             out    4 x 3            Blocks in packet order, first in the low bits
``rec_count``              out    KAY_COUNT_W
``rec_fmt``                out    KAY_FMT_W        Input format
``rec_in_scale``           out    KAY_SCALE_W
``rec_member_count``       out    KAY_MEMBERS_W    1 for an all-gather contribution
``rec_out_fmt``            out    KAY_FMT_W
``rec_out_scale``          out    KAY_SCALE_W
``rec_reduce``             out    KAY_REDUCE_W     Operator of the group
``rec_kind``               out    1                ``KAY_OPK_ADD`` or ``KAY_OPK_RESULT``
``rec_range``              out    1                Range flag of a partial or of the parent's result
``credit_tracker``         in     1                Credit back from a decision
``credit_egress``          in     1                Credit back from a sent NACK
``drop_valid``             out    1                Packet dropped at ingress
``drop_ready``             in     1                The statistics take the drop
``drop_reason``            out    KAY_REASON_W
``drop_group``             out    KAY_GROUP_W
``drop_chunk``             out    KAY_CHUNK_W
``drop_rank``              out    8                Raw header rank
=========================  =====  ===============  ==========================================

4.2 Chunk owner
---------------

``kay_owner #(MAX_MEMBERS, TAG_W)`` returns the owner of a chunk, c mod N for the 16-bit chunk number c and the member count N, without a divider.
It takes one start per cycle and returns each owner three cycles later, in order, with the tag it was started with.
Each ingress starts its own instance at every lookup response of a reduce-scatter or all-gather group, with ``lk_member_count`` and the index of the pending entry as the tag.
Its ports are listed in the following table.

===============  =====  ==============  ============================================
Signal           Dir    Width           Meaning
===============  =====  ==============  ============================================
``start_valid``  in     1               Start
``start_chunk``  in     KAY_CHUNK_W     Chunk number c
``start_count``  in     KAY_MEMBERS_W   Member count N, 1 to MAX_MEMBERS
``start_tag``    in     TAG_W           Returned with the owner
``owner_valid``  out    1               Three cycles after ``start_valid``
``owner_rank``   out    KAY_RANK_W      c mod N
``owner_tag``    out    TAG_W           Tag of the start
===============  =====  ==============  ============================================

The pipeline is listed in the following table.

=====  ==========================================================================
Stage  Step
=====  ==========================================================================
1      Reciprocal R = floor((2^16 - 1) / N), 16 bits, read from a constant table
       of 128 entries by N, and registered with c, N and the tag
2      Partial products c x R[7:0] and c x R[15:8], each 16 x 8 bits, and
       bits 22:8 of the first and bits 14:0 of the second registered with
       c[6:0] and N
3      Sum of the two, whose bits 14:8 are the low seven bits of the estimate
       q = floor(c x R / 2^16), multiply back q x N, subtract it from c[6:0],
       subtract N again when the difference is N or more, and register the
       low six bits as the owner
=====  ==========================================================================

The table is generated from MAX_MEMBERS, and its entry 0 and the entries above MAX_MEMBERS hold zero.
It is read ahead of the first register so that the multiplies start from registers.
A 16 x 16 multiply does not fit one period, so the product is split by the byte of R over stages 2 and 3.
Because c x R is 2^8 (c x R[15:8]) + c x R[7:0], q equals floor((c x R[15:8] + floor(c x R[7:0] / 2^8)) / 2^8), so the low byte of the first product is dropped without changing q.
Only q mod 2^7 is used, so the sum is kept to its low 15 bits, and stage 3 works in KAY_MEMBERS_W (7) bits throughout.
Only the valid bits are reset, and ``owner_valid`` qualifies the data registers.

The owner is exact for every 16-bit chunk and every N from 1 to 64.
N x R is 2^16 - 1 - r, where r = (2^16 - 1) mod N is at most N - 1, so c / N - c x R / 2^16 = c (1 + r) / (N x 2^16), which is below 1 because c is below 2^16 and 1 + r is at most N.
The estimate q is therefore floor(c / N) or one less, and c - q x N lies between 0 and 2N - 1.
For N up to 64 this is at most 127, which seven bits hold, so the difference of the low seven bits of c and of q x N is the true difference, and one subtraction of N gives c mod N.
The estimate is one short for 1,257,634 of the 4,194,304 pairs of c and N, so the correction is needed.
The difference reaches 127 at N = 64, so the seven bits have none to spare, and a build with more than 64 members would need an eighth.
The unit test ``owner`` checks every chunk at every count up to 64, and ``owner_members8`` does the same at MAX_MEMBERS = 8.

4.3 Packet buffer
-----------------

The packet buffer holds 8 blocks of 16 beats in four ``kay_ram_1r1w`` arrays of 32 words, so that beat i of a block is in array i mod 4.
Block b, beat i sits at word 4b + i div 4 of its array.
A read returns the four beats of the aligned group that holds ``rd_beat``, with beat k of the group at ``rd_data[k*DATA_W +: DATA_W]``, one cycle after ``rd_en``.
A row of any format (one fp8 or MX beat, two BF16 or FP16 beats, four FP32 beats) is therefore read in one cycle.
A free list of 8 bits is set by either free mask and cleared by ``alloc_en``.

Each word also holds the side word of its beat (``wr_side``, LANES/4 bits) above the data, and a read returns the side words of the group on ``rd_side`` in the order of ``rd_data``.
A word of DATA_W + LANES/4 bits takes as many register-file tiles as the data alone at every LANES (23 tiles of 46 bits at the default build), so the side column costs no array and no flip-flops.

``kay_pkt_buffer #(LANES)`` has ``clk``, ``rst_n``, ``alloc_avail``, ``alloc_block``, ``alloc_en``, ``wr_en``, ``wr_block``, ``wr_beat``, ``wr_data``, ``wr_side``, ``free_mask_ingress``, ``free_mask_lane``, ``rd_en``, ``rd_block``, ``rd_beat``, ``rd_data`` (4 x DATA_W) and ``rd_side`` (4 x LANES/4).

4.4 Lookup arbiter
------------------

``kay_lookup_arb #(PORTS)`` grants one lookup request per cycle in round robin and forwards it to the group table.
Its ports are ``req_valid`` [PORTS], ``req_ready`` [PORTS], ``req_group`` [PORTS x 8], ``lk_valid``, ``lk_ready``, ``lk_group``, ``lk_port``, ``lk_resp_valid``, ``lk_resp_port`` and ``resp_valid`` [PORTS], the one-hot decode of the response port.

5. Chunk tracker and completion
===============================

5.1 Tracker
-----------

The tracker takes one event per cycle.
Descriptors are chosen round robin over ports, and internal requests (control, abort, free) round robin among themselves.
When both classes wait, they alternate.
The decision for a descriptor is broadcast on the ``dec_*`` bus, at most one per cycle, four cycles after the descriptor was taken.
The tracker only carries ``desc_credited`` to ``dec_credited`` and decides the same way with or without a credit.
No request is taken while ``rst_n`` is low, and requests are taken from the first cycle after it rises.
The ports of ``kay_chunk_tracker #(PORTS, SLOTS, MAX_MEMBERS)`` are listed in the following table.

======================  =====  ====================  ============================================
Signal                  Dir    Width                 Meaning
======================  =====  ====================  ============================================
``desc_*``              in     PORTS x field         Descriptors, fields as in 4.1, 10.2 and 12.2
``desc_valid``          in     PORTS
``desc_ready``          out    PORTS
``ctl_valid``           in     1                     Load or teardown from the group table
``ctl_ready``           out    1
``ctl_op``              in     1                     ``KAY_CTL_LOAD`` or ``KAY_CTL_TEARDOWN``
``ctl_group``           in     KAY_GROUP_W
``ctl_generation``      in     KAY_GEN_W             New generation, for a load
``ctl_base``            in     KAY_CHUNK_W           First chunk of the window, for a load
``ctl_done_valid``      out    1                     Control request applied
``ctl_done_group``      out    KAY_GROUP_W
``freed_valid``         out    1                     A draining group has no slot left
``freed_group``         out    KAY_GROUP_W
``abreq_valid``         in     1                     Abort request from completion
``abreq_ready``         out    1
``abreq_slot``          in     KAY_SLOT_W
``abreq_alloc``         in     KAY_ALLOC_W
``abreq_force``         in     1                     Poisoned chunk, abort even when full
``free_valid``          in     1                     Free request from the replicator
``free_ready``          out    1
``free_slot``           in     KAY_SLOT_W
``free_alloc``          in     KAY_ALLOC_W
``free_completed``      in     1                     Chunk completed, set its done bit
``phase_valid``         in     1                     Slot phase from completion (10.3)
``phase_slot``          in     KAY_SLOT_W
``phase_alloc``         in     KAY_ALLOC_W
``phase_state``         in     2                     ``KAY_PHASE_WAITING`` or ``KAY_PHASE_RETAINED``
``dec_valid``           out    1                     Decision
``dec_port``            out    KAY_PORT_W
``dec_outcome``         out    KAY_REASON_W          ``KAY_RSN_*``
``dec_slot``            out    KAY_SLOT_W
``dec_alloc``           out    KAY_ALLOC_W
``dec_group``           out    KAY_GROUP_W
``dec_chunk``           out    KAY_CHUNK_W
``dec_rank``            out    KAY_RANK_W
``dec_credited``        out    1                     The descriptor held a NACK credit
``dec_opcode``          out    4                     Opcode of the descriptor
``dec_wire_group``      out    KAY_GROUP_W           Group field as received
``dec_epoch``           out    KAY_EPOCH_W
``dec_reduce``          out    KAY_REDUCE_W          Operator and exact flag of the descriptor
``dec_coll``            out    KAY_COLL_W            Collective of the descriptor's group
``dec_fault``           out    1                     Fault decision, ``dec_outcome`` holds the
                                                     ingress drop reason
``dec_ecc_flag``        out    1                     Result with the ecc_error flag
``dec_held``            out    1                     Held flag of the decided packet (12.3)
``dec_ack_mirror``      out    1                     An acknowledgement copy leaves on
                                                     ``dec_ack_port`` (12.3)
``dec_ack_moved``       out    1                     The packet's own acknowledgement does not
                                                     leave on ``dec_port``
``dec_ack_port``        out    KAY_PORT_W            Port of the acknowledgement copy
``alloc_valid``         out    1                     Slot allocated
``alloc_slot``          out    KAY_SLOT_W
``alloc_alloc``         out    KAY_ALLOC_W           New allocation number
``alloc_group``         out    KAY_GROUP_W
``alloc_chunk``         out    KAY_CHUNK_W
``alloc_count``         out    KAY_COUNT_W
``alloc_timeout``       out    KAY_TIMEOUT_W
``alloc_out_fmt``       out    KAY_FMT_W
``alloc_out_scale``     out    KAY_SCALE_W
``alloc_sat_policy``    out    1
``alloc_role``          out    2
``alloc_children``      out    MAX_MEMBERS
``alloc_ptimeout``      out    KAY_TIMEOUT_W
``alloc_retry_limit``   out    KAY_RETRY_W
``alloc_retry_delay``   out    KAY_DELAY_W
``alloc_owner``         out    KAY_RANK_W            Owner of the chunk (``desc_owner``)
``alloc_parent_port``   out    KAY_PORT_W            Parent port of the allocating descriptor
``alloc_parent2_port``  out    KAY_PORT_W            Its second parent port
``alloc_parent2_en``    out    1                     Its enable
``full_valid``          out    1                     Last member accepted
``full_slot``           out    KAY_SLOT_W
``full_alloc``          out    KAY_ALLOC_W
``abort_valid``         out    1                     Abort applied, slot left the CAM
``abort_slot``          out    KAY_SLOT_W
``abort_alloc``         out    KAY_ALLOC_W
``abort_ranks``         out    MAX_MEMBERS           Rank bitmap of the aborted slot (12.3)
``link_current``        in     256                   Current uplink of every group, from completion
``pbit_wr_valid``       out    1                     Port bit word written (12.3)
``pbit_wr_group``       out    KAY_GROUP_W
``pbit_wr_bits``        out    PORTS                 Port bit of each port
``pbit_wr_gens``        out    2 x PORTS             Generation of port p at bits 2p + 1 to 2p
======================  =====  ====================  ============================================

An alloc event is issued in the same cycle as the accepting decision or earlier.
The banks and the completion unit apply it within two cycles, and no op of the slot reaches a bank earlier than four cycles after the decision.

The tree fields, the operator, the collective, the owner and the fault reason of a descriptor are carried unchanged to the decision and allocation outputs, and the decision latency stays four cycles.
The tree flag (role other than root, or a non-empty children bitmap) is formed for each port ahead of the grant.

The tracker decides every collective by the same rows.
The ingress gives an all-gather contribution the owner's bit as its member bitmap, so the owner's accepted contribution allocates the slot and is its last member in the same decision, and a second copy is dropped as late by rows 10 and 11 of interface section 5.3.
LOAD refuses the exact flag and tree roles for all-gather groups, so an all-gather chunk always takes a single slot.

A descriptor with a non-zero ``desc_fault`` is an all-gather contribution that the ingress dropped after a clean header.
It is decided ahead of every row, with ``dec_outcome`` equal to ``desc_fault`` and ``dec_fault`` set, and it writes no slot record, CAM entry, group count, window base or done bit.
Its other decision fields are formed as for any descriptor, ``dec_credited`` included, and it keeps its place among the decisions of its port.

5.1.1 Slot states
^^^^^^^^^^^^^^^^^

Each slot record holds one of the states in the following table.

============  ==================================================================
State         Meaning
============  ==================================================================
accepting     Allocated, members still missing
full          Last member accepted
aborting      Abort applied, out of the CAM until the free
waiting       Partial handed to the parent, set by a phase event
holding       Parent's result accepted, set by the tracker's own decision
retained      Result handed to the children, set by a phase event
============  ==================================================================

A phase event is registered and written in the following cycle.
It is dropped when the slot is free, holds another allocation number, is accepting, or is being aborted.
A decision that writes the same slot in that cycle takes precedence over the phase event, which only an abort or a free can do.
A descriptor taken in the cycle before the phase event or later is decided with the new phase, so a decision output three or more cycles after ``phase_valid`` sees it.
A forced abort request (``abreq_force``) takes a full or waiting slot and changes nothing in any other state.
A holding slot has accepted the parent's result, which then wins over a local abort asked before it, and a retained slot is never aborted, because completion frees it.

5.1.2 Tree decisions
^^^^^^^^^^^^^^^^^^^^

The tree rows of interface section 5.3 are decided as written, with the following additions.
Results and NACKs for a root group are dropped as protocol, because a root has no parent, so a group without children decides exactly as before tree mode.
Opcodes that are neither a result, a NACK nor an acknowledgement are decided as contributions.
An accepted acknowledgement does not change the slot, because completion keeps the record of the children that have acknowledged.
The count of a result is not compared with the slot's count.
Every decision that hits a slot names it on ``dec_slot`` and ``dec_alloc``, which completion needs for outcomes 0, 12 and 14.

5.1.3 Slot pairs
^^^^^^^^^^^^^^^^

A contribution with the exact bit of ``desc_reduce`` (``KAY_REDUCE_EXACT_BIT``) that misses allocates a pair of slots 2i and 2i + 1.
The chunk is known by its even slot on every output, and the odd slot is reserved while the chunk holds it.
A reserved slot is in use, so no allocation takes it, and it is never in the CAM, so no descriptor hits it.
Each slot record holds a pair bit, which is set in the even slot of an exact chunk and in its reserved partner.
Every commit of an even slot with the pair bit also writes the in-use and pair bits of the odd slot, so the allocation reserves it and the free of the chunk gives back both slots.
A free, abort or phase event that names a reserved slot is ignored, because completion never names it and such an event can only be stale.

An exact chunk counts two slots against its group's quota, so the group's slot count rises by two at the allocation and falls by two at the free.
An exact miss is refused busy when the count plus two exceeds the quota or when no pair is wholly free, even if single slots are free.
The window's base chunk of a tree group may take a pair beyond the quota, under the same condition as a single slot.

An ordinary miss takes a free slot whose partner is in use (a half-used slot) before a slot of a free pair, so that free pairs stay available for exact chunks.
Stage 2 searches three vectors of the in-use flops side by side, each for its lowest and highest entry, as listed in the following table.

===========  ============================================  ======================================
Vector       Entry                                         Candidate of
===========  ============================================  ======================================
Free         Any free slot                                 Ordinary miss without a half-used slot
Half-used    Free slot whose partner is in use             Ordinary miss
Pair         Even slot of a pair whose two slots are free  Exact miss
===========  ============================================  ======================================

The decision corrects these candidates for the commit of the previous decision, which the stage 2 view does not hold.
That commit takes or gives back one slot or one pair, so it removes at most one candidate of each vector.
It can also make one candidate, because the partner of a slot it took becomes half-used, and the slot it gave back is half-used or completes a free pair.
The in-use bit and allocation number of that partner are read from the slot flops in the decision cycle, where the previous commit has already landed.
The decision therefore sees the slots exactly as they are, so an ordinary miss takes a half-used slot whenever one is free, and an exact miss is refused for want of a pair only when none is free.

5.2 Completion
--------------

``kay_completion #(PORTS, LANES, SLOTS, MAX_MEMBERS)`` keeps, per slot, the allocation number, the allocation time, the row count (ceil(count / LANES)), a 16-bit row-done map, the saturated, range and poison bits, the full bit and the lane count.
For tree groups it also keeps the role, the children not yet acknowledged, the retry count and limit, and whether a request is at the replicator.
Its ports are the tracker's ``alloc_*``, ``full_*``, ``abort_*`` and ``dec_*`` outputs as inputs, and those in the following table.
The per-slot local state (rows, lanes, abort drain, timeout and poison requests) is held in ``kay_completion_local`` and the tree exchange state (waiting, holding and retained phases, children pending, retries and resend triggers) in ``kay_completion_tree``.
A slot handed to the tree exchange sits in a local state of its own until the tree module hands it back, so each phase is held in one place only.
The request stage is ``kay_completion_request``, the free and event stage ``kay_completion_finish`` and the timeout scanner ``kay_completion_timer``.
The current uplink of each group with a second parent port is kept in ``kay_completion_link`` (section 12.4).

======================  =====  ====================  ============================================
Signal                  Dir    Width                 Meaning
======================  =====  ====================  ============================================
``retire_valid``        in     PORTS                 Lane retired a packet
``retire_slot``         in     PORTS x 6
``row_valid``           in     PORTS                 Final op of a row, one per bank
``row_slot``            in     PORTS x 6
``row_alloc``           in     PORTS x 4
``row_index``           in     PORTS x 4             Chunk row
``row_saturated``       in     PORTS
``row_range``           in     PORTS                 Range flag of the row, with ``row_saturated``
``poison_valid``        in     PORTS                 Uncorrectable operand seen
``poison_slot``         in     PORTS x 6
``poison_alloc``        in     PORTS x 4
``abreq_*``             out                          Abort request to the tracker
``rep_valid``           out    1                     Request to the replicator
``rep_ready``           in     1
``rep_slot``            out    KAY_SLOT_W
``rep_alloc``           out    KAY_ALLOC_W
``rep_kind``            out    KAY_WORK_W            Result, abort, partial or replay
``rep_group``           out    KAY_GROUP_W
``rep_chunk``           out    KAY_CHUNK_W
``rep_count``           out    KAY_COUNT_W
``rep_out_fmt``         out    KAY_FMT_W
``rep_out_scale``       out    KAY_SCALE_W
``rep_sat_policy``      out    1
``rep_flags``           out    8                     Saturated, ecc_error and range of a result or
                                                     replay, range of a partial
``rep_members``         out    MAX_MEMBERS           Children to replay to, zero for other kinds
``rep_owner``           out    KAY_RANK_W            Owner of the chunk, with every kind
``rep_link``            out    1                     Uplink of a partial, 1 for the second parent
                                                     port (12.4.5)
``rep_link_gen``        out    2                     Link generation of a partial
``rep_ranks``           out    MAX_MEMBERS           Rank bitmap of an abort
``copied_*``            in                           Copies of the slot's request taken (10.4)
``rep_seq``             out    1                     Sequence bit of the slot after this request's pick
``partial_void``        out    SLOTS                 Parent's result accepted, partials of the slot are not sent
``partial_owed``        in     SLOTS                 Voided partial of the slot still owes copies
``phase_*``             out                          Slot phase change (10.3)
``free_*``              out                          Free request to the tracker (5.1)
``gev_*``               out                          Group event to the statistics (10.4)
``link_*``              in                           LOAD or LINK of a group (12.1)
``link_current``        out    256                   Current uplink of every group (12.4.1)
``link_gen``            out    512                   Link generation of group g at bits 2g + 1
                                                     to 2g
``tog_*``               out                          Toggle event to the statistics (12.4.1)
======================  =====  ====================  ============================================

Completion takes ``alloc_owner`` with the other allocation fields and keeps it in the request record of the slot, so every request reads it back on ``rep_owner`` with the group and chunk.
A chunk is complete when its row-done map covers its rows.
A timed-out or poisoned slot is sent to the tracker as an abort request.
After the tracker's abort event, the slot waits until its lane count is zero and ``BANK_DRAIN`` (15) further cycles have passed, then goes to the replicator as an abort.
A slot has at most one request at the replicator, and its next request is picked only after ``copied_valid`` for the previous one, with one exception.
A partial request whose slot has ``partial_void`` set (the parent's result was accepted while the partial was outstanding) no longer holds the slot back, so the slot's next request (its result or abort) is picked without waiting for that partial's copies, and it is reported copied by itself.
Each slot keeps a sequence bit that is inverted at every pick and sent on ``rep_seq``, and a ``copied_valid`` whose ``copied_seq`` differs from the slot's bit belongs to the voided partial alone and is ignored.
A completed or aborted flat slot is freed once the copies of its request are taken.
No slot is freed while its ``partial_owed`` bit is set, which the replicator keeps while copies of a voided partial are still owed (section 9.1).
The flat free, the free of a retained slot and the free of an aborted slot wait for the bit to fall, while results, replays and group events go on, and the waiting slot holds back no other slot.
The bit is registered on input, so the replicator must raise it no later than it reports the copies of the request that passed the partial.
Acknowledgements are not counted in the lane count, so a lane must not report a header-only record as retired.

The slot states are listed in the following table.

==========  ======================================================================================
State       Slot
==========  ======================================================================================
Idle        Never allocated since reset
Open        Accumulating, watched by the allocation timeout until full
Aborted     Abort applied by the tracker, draining the lanes and banks
Ready       Waiting for the replicator with a result, partial or abort request
Sent        Last request handed, free follows its copies
Waiting     Partial sent to the parent, parent timer or busy delay running
Holding     Parent's result accepted, its rows being written
Retained    Result sent to members and children, waiting for every child's acknowledgement
==========  ======================================================================================

Each slot has one tree timer, which is either the hand-off timer (PTIMEOUT in waiting, TIMEOUT in retained, started at each hand-off of a partial, result or replay) or the busy delay (RETRY.delay, started by a busy NACK).
Both sit in RAMs beside the allocation deadlines and are checked by the same scanner, so a tree timer expires up to SLOTS cycles after its deadline.
A resend of the partial is counted when it falls due (parent abort NACK, expiry of either timer), and resends that fall due while one is already due merge into it.
A slot of a group with an enabled second parent port counts only its parent timeouts and abort NACKs without the held flag, and is bounded in time instead (section 12.4).
When a resend falls due, or a busy NACK arrives, with the count at the retry limit, the chunk is aborted locally: completion sends a forced abort request, sends no more partials, and aborts the slot as above at the tracker's abort event.
A draining NACK, the time bound of a second-tree slot and an uncorrectable error in the partial's copy end the chunk locally in the same way.
The tracker applies the request only to a waiting slot, so a result that it accepts first wins.
Completion then takes the slot to holding at the result's decision, clears its tree error, and withdraws the request if its abort arbiter has not picked it yet.
A request already picked reaches the tracker after the result's decision, because one decided before it would have made the result a protocol drop, and the tracker drops it.
A local abort that falls due in the cycle of the result's decision is not asked.
A busy NACK while a resend is due is dropped, because that resend answers it.
A result that the tracker accepts in a waiting slot sets the slot's ``partial_void`` bit in the next cycle, and the bit stays set until the slot is allocated again.
No partial is picked for a slot whose bit is set, so a resend that falls due after the decision is not sent.
A partial picked in the cycle of the decision still reaches the replicator.
The egress drops every partial item of a slot whose bit is set before its header leaves (section 9.3), so a partial never carries the parent's result.
Replays are counted against the retry limit in the same way, whether from outcome 12 or the acknowledgement timer, starting from zero when the result is handed off, and a replay names the children that have not acknowledged when it is picked.
A retained slot that reaches the limit is freed as completed once the copies of its last request are taken.
A retained slot also keeps an error bit, which is set when the copies of its result or of a replay report ``copied_ecc``.
Every later replay request of the slot carries the ecc_error flag in ``rep_flags``, so the child's packet is flagged from its header on and leaves without ``tuser``.
Without the bit, a replay would again find the error only after its header had left, and the child would drop every resend.

Group events are held per slot and picked in round robin, one per cycle, so none is lost.
The event of a slot leaves no later than its free, because the tracker may allocate the slot again after the free.
A completed event (with the saturated and range flags and the ecc flag of the parent's result or of any port's copy) is sent when the copies of the chunk's result request are taken.
An aborted event is sent when the copies of the abort request are taken, with the ecc flag when the slot saw an uncorrectable operand or the partial's copy had one, and with the tree error flag for a local abort.
A retained slot that reaches its retry limit sends an event with the tree error flag alone.

5.2.1 Range flag
^^^^^^^^^^^^^^^^

The range bit of a slot is cleared at allocation and set by every row event of the allocation that carries ``row_range``, in the open state and, for a tree slot, while it waits or holds.
Unlike the saturated bit, it is kept when the partial is handed off, so after the result-write rows of the parent's result it is the OR of the own sum's flag and the parent's.
It is read when a request is picked and placed in bit 5 of ``rep_flags`` for results, replays and partials, and it goes with the completed event on ``gev_range``.
Abort requests and aborted events never carry it.

6. Control
==========

6.1 Group table and registers
-----------------------------

``kay_control #(PORTS, LANES, SLOTS, MAX_MEMBERS)`` holds the AXI4-Lite slave (``s_axil_*``), the staging registers, the group table, the per-port counters and the interrupt.
The group-table lookup answers ``KAY_LOOKUP_LAT`` (2) cycles after ``lk_valid`` and ``lk_ready`` with ``lk_resp_valid``, ``lk_resp_port`` and the fields in the following table.

======================  ===============  ================================================
Field                   Width            Meaning
======================  ===============  ================================================
``lk_group_valid``      1                Group active or draining
``lk_draining``         1                Group draining
``lk_generation``       KAY_GEN_W
``lk_members``          MAX_MEMBERS      Member bitmap
``lk_port_members``     MAX_MEMBERS      Members attached to the requesting port, or to
                                         the port p whose alt(p) it is (12.1)
``lk_children``         MAX_MEMBERS      Members that are child engines
``lk_role``             2
``lk_parent_port``      KAY_PORT_W
``lk_in_fmt``           KAY_FMT_W
``lk_out_fmt``          KAY_FMT_W
``lk_in_scale``         KAY_SCALE_W
``lk_out_scale``        KAY_SCALE_W
``lk_sat_policy``       1
``lk_quota``            KAY_QUOTA_W
``lk_member_count``     KAY_MEMBERS_W    Members in the bitmap
``lk_timeout``          KAY_TIMEOUT_W
``lk_reduce``           KAY_REDUCE_W     Operator with the exact flag in bit 2, sum for a
                                         free group
``lk_coll``             KAY_COLL_W       Collective, allreduce for a free group
======================  ===============  ================================================

A load first writes the context and the replicator's mask copy (``rep_wr_*``), then sends ``ctl_*`` to the tracker, and makes the context visible to lookups only after ``ctl_done_valid``.
The counter inputs are the ingress ``drop_*`` events, the tracker's ``dec_*`` bus, the egress events (``ev_result_sent``, ``ev_abort_sent``, ``ev_nack_sent``, ``ev_ecc_flagged``, each PORTS wide) and the ECC pulses (``ecc_corr`` and ``ecc_uncorr``, each 2 x PORTS wide, banks in the low half and egress ports in the high half).

The LOAD checks run in ``kay_load_check`` over the two cycles after the command, including the tree and second-tree checks of interface section 9.2 (section 12.1) and the wait for the group's status packets.
A root keeps no uplink, so its CFG1 bits 23:0 and PTIMEOUT.timeout are stored as zero and a READ returns them as zero.
The operator is staged in CFG2, which is held like the other staging registers while a command is busy.
CFG2 bits 1:0 and bit 6 (the exact flag) are staged as one reduce field of ``KAY_REDUCE_W`` (3) bits, with the exact flag in bit 2, and the context word, ``rep_wr_reduce`` and ``lk_reduce`` carry all three bits.
``kay_load_check`` refuses operator code 3, and the exact flag unless in_fmt is E5M2, the operator is sum and the quota is at least 2, because an exact chunk counts two slots against the quota.
An accepted LOAD stores the field in the context word and writes it to the replicator's copy on ``rep_wr_reduce``, beside ``rep_wr_epoch``.
A READ returns it in CFG2, the exact flag in bit 6.
The formats are staged as three-bit codes, bits 1:0 from CFG0 and bit 2 from CFG2 (bits 4 and 5), and are stored and read back whole.
``kay_load_check`` refuses in_fmt FP32 and 7 and out_fmt 5 to 7.
The uplink map is a flop array of 256 valid bits and local groups.
A down lookup reads the map in the cycle of ``lk_valid`` and ``lk_ready`` and addresses the context array with the local group, which keeps the lookup latency at two cycles.

The collective is staged from CFG2 bits 9:8 in a register of ``KAY_COLL_W`` (2) bits, which reset sets to ``KAY_COLL_ALLREDUCE``.
A READ loads it from the context, and CFG2 returns it in the same bits.
The context word holds it in its top field (``CTX_COLL``), above the reduce field.
An accepted LOAD writes it to the replicator's copy on ``rep_wr_coll``, beside ``rep_wr_reduce``, and a lookup returns it on ``lk_coll``, as allreduce when the lookup misses.
``kay_load_check`` makes the collective checks of interface section 9.2 in the same check cycle as the other field checks, as listed in the following table.

========================  ==================================================================
Fault                     Refused when
========================  ==================================================================
Collective code           CFG2.coll is 3
Tree                      CFG2.coll is 1 or 2, and the role is not root or the children
                          bitmap is not empty
Ranks                     CFG2.coll is 1 or 2, and the member bitmap has a clear bit below a
                          set one
All-gather operator       CFG2.coll is 2, and the reduce field is not ``KAY_REDUCE_SUM``
========================  ==================================================================

The rank check compares neighbouring bits, ANDing each of bits 63:1 of the member bitmap with the inverse of the bit below it, and refuses the LOAD when any of the 63 results is set.
A non-empty bitmap that passes is therefore ranks 0 to N - 1, and an empty one is refused by the member check.
Testing that the bitmap shares no bit with the bitmap plus one would give the same answer, but with a 64-bit carry chain in the check cycle.
The all-gather compare covers the three reduce bits, so it refuses minimum, maximum and the exact flag.
The four faults are registered together in ``collective_fault_reg`` and join the context fault beside the registered field faults, so the LOAD checks still take two cycles.

6.2 Statistics
--------------

``kay_stats`` takes every event in the cycle it arrives and registers it once.
The per-port counters of both sets are flops, and a decision counts in the first set as follows.
Outcome 0 counts as accepted only for a contribution, outcomes 12 and 13 count as late, and outcome 14 counts as parent_nack in the second set.
Every other outcome counts in the counter of its own code, so a fault decision, whose outcome is its drop reason, counts as errored, length or keep.

The per-group counters are kept by three ``kay_stats_rmw`` pipelines, fed as listed in the following table.

===============  ============================================  ======================================
Pipeline         Events                                        Counters
===============  ============================================  ======================================
Drops            Ingress drops, one per cycle in round robin   Fault, ingress part
Decisions        The decision bus                              Accepted, fault (tracker part),
                                                               redundant, nacked
Group events     ``gev_*``                                     Completed, aborted, saturated,
                                                               tree_error
===============  ============================================  ======================================

A pipeline reads its 256-word array in the first cycle, adds in the second and writes in the third, and the words of the two events ahead of it are forwarded, so back-to-back events of one group are all counted.
Each group has a presence bit that COUNTER_CLR clears in one cycle, and a word whose bit is clear reads as zero.
An event in the cycle of the clear is counted from zero, and events already in the pipeline are dropped.
The fault counter reads as the saturating sum of its two parts.
The decision pipeline counts outcomes 1 to 5 (errored, length, keep, protocol and unknown) in its part, so a fault decision, for which the ingress raised no drop, is counted once, for its descriptor's group.
The tracker gives outcomes 1 and 3 only to fault decisions.
The first-error capture takes a fault decision as it takes any tracker drop, with its reason as the outcome.

Host reads use a second copy of each array, written with the same words, so a read never holds an event back.
A read takes the same forwarding as an event and returns every event taken before it, three cycles after the read starts.

Each port queues up to four drops in a ``kay_fifo`` and ``drop_ready`` is low while the queue is full or the unit is in reset.
The per-port counters and the first-error capture take a drop at its handshake, and the fault counter takes it when it leaves the queue.
Drops still queued when COUNTER_CLR arrives are discarded, because they were taken before the clear.

The completion record flags are flops, and GROUP_DONE and GROUP_ABRT are kept by a fourth ``kay_stats_rmw`` whose presence bit is cleared by LOAD, and GROUP_TOGGLES by a fifth (section 12.8).
An accepted result from the parent that carries the ecc_error flag also sets the record's ecc_error flag.
The range flag (GROUP_REC bit 4) is set by a completed group event with ``gev_range``, and the status request carries it in bit 5 of ``status_flags``.
The parent's range flag reaches a child's record through the completed event, because completion merges it into the slot.
The status request of a freed group leaves four cycles after ``freed_valid`` with the flags as they then stand.
LOAD is refused while ``status_pending`` shows the group or the group was freed within the last eight cycles, which covers the request and the replicator's marking.

The first-error capture takes the lowest port's drop, then the decision, then the uncorrectable errors of the banks (lowest first) and then those of the egress ports (lowest first), then the tree error.
ERR_CLR clears valid and more and leaves the other fields as they were.

7. Bank scheduler, upcast and rotation
======================================

``kay_bank_sched #(PORTS, LANES, SLOTS)`` holds one lane per port and the rotator.
A lane keeps a FIFO of 8 records from its ingress and pairs each decision for its port with the oldest record.
Records with count 0 and decisions whose ``dec_opcode`` is an acknowledgement or a NACK are not kept, because those packets hold no blocks, and only the eight blocks bound the records in flight.
A decision with ``dec_fault`` set is not kept either, because the ingress sends no record for a fault descriptor and returns its blocks itself.
A dropped packet's blocks are returned on ``pb_free_mask``.
An accepted packet joins the lane's look-ahead window of four packets.
The rotator routes with the phase of its output cycle, so the mapping holds at the bank input.
When connected to bank b, a lane issues the oldest pending row for bank b over all window packets and rows whose accumulator row is not blocked.
A row is blocked while an op to the same bank row was issued at the bank input in either of the last ``KAY_BLOCK_CYCLES`` - 1 (2) cycles.
A packet retires when its last row has been issued, which frees its blocks and pulses ``retire_valid``.
Row r of a chunk goes to bank r mod PORTS at bank row slot x RPB + r div PORTS.

The lane reads the packet buffer (one cycle), upcasts (``KAY_UPCAST_LAT``, one cycle) and registers the op in the rotator, so an op reaches the bank input three cycles after the lane chose it.
This depth is the same for every format, because the lane chooses a row for the bank that the rotation connects it to three cycles later.
The op bus to bank b carries ``op_valid``, ``op_kind``, ``op_slot``, ``op_alloc``, ``op_row`` (chunk row), ``op_addr`` (bank row, clog2(BANK_ROWS) bits), ``op_member_count``, ``op_out_fmt``, ``op_out_scale``, ``op_in_scale``, ``op_reduce``, ``op_range`` and ``op_data`` (LANES x 32).
The operator of a packet rides in its record and window entry beside the output format and is staged with the op through the buffer read and upcast cycles, so ``op_reduce`` is aligned with ``op_out_fmt`` at the bank input.
``op_reduce`` holds the exact flag in bit 2.
``op_in_scale`` is the record's input scale, staged beside the scale that the upcast used one cycle earlier, and the bank places an exact op on the grid of that scale.
It is selected with the other fields of the chosen entry and adds nothing to the row choice.
Packets of different operators or formats can share a window, because every op carries its own fields.
Other ports are the ingress ``rec_*`` (PORTS wide, including ``rec_range``), the tracker's ``dec_*``, the buffer read ports ``pb_rd_en``, ``pb_rd_block``, ``pb_rd_beat``, ``pb_rd_data``, ``pb_rd_side`` and ``pb_free_mask`` (PORTS wide), ``phase``, and ``retire_valid`` and ``retire_slot``.

7.1 Rows of each format
-----------------------

A packet has ceil(count / LANES) rows in every format, and the lane reads any row in one cycle.
Row r of a packet is held in the beats listed in the following table, where the block is the index into the record's four block numbers and the beat counts within that block.

=============================  ============  ==========  ============  ==========================
Format                         Packet beats  Block       First beat    Ways of the read group
=============================  ============  ==========  ============  ==========================
E4M3, E5M2, MX E4M3, MX E5M2   r             0           r             r mod 4
BF16, FP16                     2r, 2r+1      r div 8     2 (r mod 8)   2 (r mod 2) and the next
FP32                           4r to 4r+3    r div 4     4 (r mod 4)   0 to 3
=============================  ============  ==========  ============  ==========================

A row never spans two aligned groups of four beats, so one buffer read returns it whole.
The upcast receives the way of the row's first beat in its low DATA_W bits and a 16-bit row's second beat above it, so element i of a 16-bit row is in bytes 2i and 2i+1.
An fp32 row takes the four ways in order.
The way of the first beat is registered with the read (``s1_way_reg``).

A packet holds block 0, and also block k when it has row 8k (16-bit) or row 4k (fp32).
These blocks are returned on ``pb_free_mask`` when the packet retires or is dropped.

The row, block and beat of every candidate in the window are formed from ``bank_reg`` and the window entry in parallel with the row choice, and the one-hot pick selects among them.
The format of the chosen entry therefore adds no logic after the pick on the path from ``bank_reg`` to ``pb_rd_block``.

7.2 Block scales and the range flag
-----------------------------------

The packet buffer keeps a side word of LANES / 4 bits beside each beat, which holds the E8M0 scale bytes of an MX row.
For an MX row the lane passes the side word of the beat it read (``pb_rd_side``, way r mod 4) to the upcast's ``in_scales``, and byte j of that word scales elements 32j to 32j + 31 of the row.
``in_scales`` is zero for every other format.

``rec_range`` is the range flag of a partial from a child or of a result from the parent, as the ingress read it from the header.
It rides in the record and window entry and is staged with the op.
``op_range`` is that flag ORed with the upcast's ``out_range``, which leaves the upcast register with ``op_data``, so both arrive at the bank input together.

7.3 Upcast
----------

``kay_upcast #(LANES)`` holds one ``kay_upcast_elem`` per lane and registers their results.
Its ports are listed in the following table.

=============  =====  ===========  ==============================================================
Signal         Dir    Width        Meaning
=============  =====  ===========  ==============================================================
``in_data``    in     LANES x 32   Row: bytes of an fp8 or MX row, halves of a 16-bit row, words
                                   of an fp32 row, each from bit 0
``in_fmt``     in     3            Input format of the row
``in_scale``   in     7            in_scale of the group, two's complement
``in_count``   in     8            Elements of the row; higher lanes give zero
``in_scales``  in     LANES / 4    Block scale byte k for lanes 32k to 32k + 31
``out_data``   out    LANES x 32   fp32 elements, one cycle after the inputs
``out_range``  out    1            A lane of the row was clamped or flushed, with ``out_data``
=============  =====  ===========  ==============================================================

An element is decoded to a sign, the exponent of its leading one and a 23-bit fraction, and a subnormal element is normalized on its leading one.
BF16 and FP16 share one decoder, in which the seven bf16 mantissa bits sit at the top of the ten fp16 ones.
One add forms the biased fp32 exponent from the element's exponent, in_scale and a base, which is the block scale S for an MX element and 127 for the others.
A biased exponent below 1 flushes the element to zero of its sign, and one above 254 clamps it to 0x7F7FFFFF with its sign.
Either case sets the lane's range flag, and ``out_range`` is the OR of the flags over the row.
A zero, an infinity, a NaN, an element of a block whose scale is 255 (which becomes 0x7FC00000) and a lane past ``in_count`` never set it.
FP32 words pass unscaled and unchanged.

The exponents that each format can reach are listed in the following table, and they fit the 10-bit signed sum of the element exponent and the scales.

==========  ===================  ======================================
Format      Element exponents    After in_scale and the block scale
==========  ===================  ======================================
E4M3        -9 to 8              -73 to 71
E5M2        -16 to 15            -80 to 78
FP16        -24 to 15            -88 to 78
BF16        -133 to 127          -197 to 190
MX E4M3     -9 to 8              -200 to 198
MX E5M2     -16 to 15            -207 to 205
==========  ===================  ======================================

Only BF16 and the MX formats can therefore leave the normal fp32 range of -126 to 127.

7.4 Synthesis
-------------

The scheduler was synthesized alone at the default build with ``make build/syn/kay_bank_sched/results.txt`` (slow corner, 450 MHz), with the results listed in the following table.
The upcast kept its single stage, so the lane's issue lead and the latency are those of release 1.1.

=====================================  =============================================================
Figure                                 Value
=====================================  =============================================================
Cells                                  554,070 (389,894 in release 1.1)
Registers                              74,395 (74,003 in release 1.1)
Area                                   74,260 um2 (57,180 in release 1.1)
Setup slack, layout estimate           +5 ps (+29 ps in release 1.1)
Setup slack, ideal clock               -500 ps (fan-out nets before repair)
Latest path                            ``s1_way_reg`` through the read-way select, an element
                                       decode, the exponent add and the OR over the lanes into
                                       ``out_range_reg`` of the upcast
Path from ``bank_reg``                 to ``pb_rd_beat``, +40 ps
Run time and peak memory               131 s on 3 threads, 4.3 GB
=====================================  =============================================================

Synthesis estimates, without loads, that a build for speed would have about 824 ps to spare, so the small slack is area traded for time.
The 1,024 element converters account for most of the added cells.

8. Accumulator bank
===================

``kay_acc_bank #(PORTS, LANES, SLOTS)`` owns an accumulator array in two halves and one result-buffer slice, each a ``kay_ram_1r1w`` of words of LANES x 39 bits (SECDED per 32-bit lane).
The even half (``u_even_ram``) holds the rows of even slots and the odd half (``u_odd_ram``) those of odd slots, ceil(SLOTS / 2) x RPB words each, and the result slice (``u_result_ram``) holds BANK_ROWS words.
The pipeline of an op presented at the bank input in cycle t is listed in the following table.

==========  ==================================================================
Cycle       Step
==========  ==================================================================
t           Arrival counter read and incremented, SRAM read of one or both
            halves issued
t+1         SRAM words out, half of an ordinary op selected, grid conversion
            of an exact op's data started
t+2         SECDED correction, registered
t+3         Operand select, adder stage 1 (fp32 and exact lanes)
t+4         Adder stage 2
t+5         Adder stage 3, result and range output registered
t+6         Write stage: accumulator write and the row's range flag set
t+7 to t+9  Conversion stages of a final op or a result write, result-slice
            write at t+9
t+10        Row event
==========  ==================================================================

The operand of an op is the result of the youngest older op to the same row whose write the SRAM read did not see, else the corrected SRAM word.
Ops spaced 3 to 6 cycles apart need forwarding, because an op 6 cycles ahead writes in the cycle of the read.
The write stage feeds the operand select (spacing 3), the correction stage (spacing 4) and the raw word register (spacing 5), and one code-word history register covers spacing 6.
An op whose counter read zero adds -0 instead, under every operator, so its value is written unchanged (section 8.1).
When the new count equals ``op_member_count``, the op is final: the accumulator is not written, and its sum passes the conversion stages to the result slice (section 8.4).
``row_valid`` then pulses with the slot, allocation number, row, the compare-only saturation flag (``kay_sat_check``) and the range flag (section 8.2).
Ops of kind ``KAY_OPK_RESULT`` write their data to the result slice and report the row without adding, at the same depth.
SECDED is checked only when the SRAM word is the operand.
A double-bit error pulses ``poison_valid``; a corrected error pulses ``ecc_corr``.
``alloc_valid`` and ``alloc_slot`` clear the slot's RPB arrival counters and range flags.
The result slice is read through ``rb_rd_en``, ``rb_rd_addr`` and ``rb_rd_data`` (raw code words, one cycle).

8.1 Lane operator
-----------------

Each lane is a ``kay_fp32_add``, which takes a reduction operator on ``reduce`` beside its two operands and returns the sum, the minimum or the maximum with the same three-cycle latency.
``op_reduce`` travels with the op through issue stages 1 and 2, and stage 2 loads ``s3_lane_reduce_reg``, which drives every lane at adder entry.
Blocking, forwarding, SECDED, the saturation check and the row events do not depend on the operator.

The minimum and maximum are chosen in adder stage 1 from the magnitude compare that already orders the operands for the sum.
Operands of opposite sign are ordered by sign, so -0 is below +0, and operands of one sign by magnitude, reversed for negative values.
Subnormal operands enter the compare as zeros of their sign, and a NaN operand gives the default NaN.
The chosen operand, as read, is loaded into the special-value register of stage 1 with the special flag set, so it passes stages 2 and 3 unchanged as an infinite or NaN sum does.
No register is added to the adder, but its special-value registers of stages 1 and 2 now carry 32 live bits, where synthesis kept only the sign and the quiet bit while they held infinities and NaNs alone.
This costs 60 registers per lane, 7,680 in a bank of the default build.

A first arrival or a result write enters the lanes as a sum with -0, whatever the group's operator, and so writes its value unchanged.
A minimum with -0 would turn a row of positive values into -0.
The operator is forced to sum when stage 3 is loaded, a cycle ahead of the operand select, so the select and its -0 constant are those of release 1.0.

A sum of finite operands whose rounded exponent reaches 255 leaves as 0x7F7FFFFF with the sum's sign instead of infinity.
Only the constant of the overflow arm of the stage-3 result mux changes, which leaves the depth of the mux as it was.
The lane raises ``range`` with such a clamp, and with a flush of a non-zero sum below 2^-126 to zero of its sign.
The bit is decoded from the same overflow and underflow terms as the mux and held in a register of its own beside ``sum_reg``.
A sum that cancels exactly and a sum of zeros or subnormals, which the adder reads as zeros, are not flushes.
Infinities, NaNs, minima and maxima leave by the special-value path and never raise ``range``.

8.2 Range flag
--------------

The bank keeps one range flag per bank row (``range_flags_reg``, BANK_ROWS bits).
Its ports are listed in the following table.

==============  =====  =====  ====================================================================
Signal          Dir    Width  Meaning
==============  =====  =====  ====================================================================
``op_range``    in     1      The upcast clamped or flushed an element of the op's row, or the
                              op's partial or result header carried the range flag
``row_range``   out    1      Range flag of the row, valid with ``row_valid``
==============  =====  =====  ====================================================================

``op_range`` is staged with the op to the write stage.
An exact op ORs the ``out_range`` outputs of its grid conversions into it when stage 4 is loaded.
At the write stage the op's own bit is this bit ORed with the ``range`` outputs of its lanes, the exact lanes for an exact op and the fp32 lanes otherwise, and every op, final or not, ORs it into its row's flag.
Ops to one row reach the write stage in issue order and at least three cycles apart, so when a final op arrives there the flag already holds the bits of every older op of the row.
The flag is therefore never read at issue and needs no forwarding.
The row event reports the flag ORed with the op's own bit, taken at the write stage and carried beside the conversion stages to ``row_range``.
A result write reports its ``op_range`` ORed with the flag, which in a leaf or intermediate engine holds the bits of the slot's own sum.
The flags are cleared with the arrival counters, one cycle after ``alloc_valid``, and reset.
The flag update is written as a decoded row mask gated by the write, so an unknown row address of an empty write stage never reaches the flags in simulation.

8.3 Saturation check and fp16 output
------------------------------------

``kay_sat_check`` in the bank and ``kay_downcast`` in the egress share ``kay_sat_check_elem``, so the saturated flag of a row and the overflow of its converted elements follow one compare.
Each threshold is held as a biased fp32 exponent and a 24-bit fraction limit on the scaled magnitude, and the fp16 threshold of 65520 is exponent 142 with fraction 0x7FF000.

FP16 output (``KAY_FMT_FP16``) is converted by the downcast path of the fp8 formats.
It takes the exponent offset of E5M2 (-112, bias 15), keeps 10 fraction bits, and shifts results below 2^-14 further right, down to the subnormal step of 2^-24, so one rounding to nearest even covers normal and subnormal results.
A rounding carry moves into the exponent field.
An overflowed element becomes 0x7BFF under the default policy and 0x7C00 under the non-saturating one, with its sign, and NaN becomes 0x7E00.
Each fp16 element takes the low 16 bits of its lane's word and is packed like bf16, LANES x 16 bits of payload per row.

8.4 Slot pairs and exact sums
-----------------------------

An op whose ``op_reduce`` bit 2 is set belongs to an exact chunk, which holds a pair of slots 2i and 2i + 1 and is named by its even slot.
Row r of slot s sits at half address (s >> 1) x RPB + r div PORTS, which the bank forms as ``op_addr`` less ceil(s / 2) x RPB so that no divider is needed.
The input that sets the grid is listed in the following table.

===============  =====  =====  ==================================================================
Signal           Dir    Width  Meaning
===============  =====  =====  ==================================================================
``op_in_scale``  in     7      in_scale of the op's group, which sets the grid of an exact op
===============  =====  =====  ==================================================================

An ordinary op reads and writes only the half of its slot's parity.
The two slots of a pair therefore share half addresses but never a word, and while an exact chunk holds the pair its odd slot takes no other chunk.
Each lane of an exact row holds a 64-bit word, with bits 31:0 in the even half and bits 63:32 (the state and the upper count bits) in the odd half, each as a 32-bit lane word with its own SECDED code.
An exact op reads both halves at issue and writes both at the write stage.
An ordinary sum is placed in the data of both halves and only its own half is enabled, so the low word after correction serves every ordinary op.
The half of an ordinary op's read is picked before the raw word register, and the decode stage gains no mux.
A single-bit error in either half of an exact word is corrected and counted on ``ecc_corr``, and a double-bit error in either half pulses ``poison_valid``.
The odd half is judged only for exact ops and, as for ordinary words, only when the SRAM word becomes the operand.

Each lane has a ``kay_exact_grid``, which converts the op's fp32 data to a word between stage 1 and adder entry, and a ``kay_exact_add`` beside the fp32 adder, with the same three-cycle latency.
The blocking distance and the forwarding spacings are therefore those of the fp32 lanes.
A first arrival adds the zero word, so its converted value is written unchanged.
Ordinary and exact ops never share a row, so each adder takes only its own sum at spacing 3, and the correction, raw word and history registers carry both 32-bit halves.
The exact operand has selects of its own (``s3_exact_zero_reg`` and ``s3_exact_ahead_reg``), settled a stage early, so that neither operand mux gains a level and the fp32 selects keep their fan-out.
The exact operand is the zero word for every ordinary op.

Every op that writes the result slice, final ops of every mode and result writes alike, passes KAY_CONV_LAT (3) stages of ``kay_exact_round`` per lane after the write stage.
A final exact op is rounded to odd unless its ``op_out_fmt`` is FP32, and to nearest even otherwise, which covers every partial because the lane gives partial-producing ops FP32.
Every other op passes the stages unchanged.
The result slice's own SECDED encoder, the saturation check and the row event follow the conversion, so result writes and row events keep one depth for every op, three cycles later than in release 1.2.
The accumulator write and the forwarding stay at the write stage.
The row fields and the row's range bit wait beside the conversion in a register of three stages.

8.5 Synthesis
-------------

The bank was synthesized alone at the default build with ``make build/syn/kay_acc_bank/results.txt`` (slow corner, 450 MHz), with the results listed in the following table.

=====================================  =============================================================
Figure                                 Value
=====================================  =============================================================
Cells                                  624,819 (248,267 in release 1.2)
Registers                              130,625 (54,272 in release 1.2)
Area                                   160,450 um2 (107,439 in release 1.2)
Setup slack, layout estimate           +18 ps (+4 ps in release 1.2)
Setup slack, ideal clock               -508 ps (fan-out nets before repair)
Latest path                            Stage 2 of ``kay_exact_add``, the upper count add with the
                                       carry of stage 1
Run time and peak memory               93 s, 4.1 GB
=====================================  =============================================================

The exact lanes add about 2,900 cells and 600 registers per lane: the grid conversion, the exact adder and the conversion stages, the 64-bit operand select, and the decoders, encoders and correction registers of the second half.
The two array halves take 156 register-file tiles of 64 x 64, as many as the single array of release 1.2, and the bank 312 with its result slice.
The range logic adds 263 registers to a bank: one range register per lane, BANK_ROWS flags, six stage registers and the event register.
The estimate moves by a few picoseconds between netlists, and a build of the same bank with an earlier conversion module gave -7 ps on the same adder path.

8.6 Exact arithmetic
--------------------

The arithmetic of exact groups (interface section 6.7) sits in three modules, one of each per lane.
They have no reset and no valid input, because the bank stages the valid bit of an op beside them, and every output is registered.
The modules are listed in the following table.

=====================  =======  ==========================================================
Module                 Latency  Function
=====================  =======  ==========================================================
``kay_exact_grid``     2        fp32 operand to a grid word, with a range bit
``kay_exact_add``      3        Sum of two grid words, with a range bit (``KAY_ADD_LAT``)
``kay_exact_round``    3        Grid word to fp32, or an fp32 word passed through
                                (``KAY_CONV_LAT``)
=====================  =======  ==========================================================

A grid word holds a two's-complement count of u = 2^(in_scale - 16) in bits 61:0 and a state in bits 63:62 (``KAY_XST_*``), and its count is zero in every state other than finite.
The ports are listed in the following table.

=====================  ==============  =====  =====  ===================================================
Module                 Signal          Dir    Width  Meaning
=====================  ==============  =====  =====  ===================================================
``kay_exact_grid``     ``in_data``     in     32     Operand as the upcast made it, or a child's partial
                       ``in_scale``    in     7      in_scale of the op, two's complement
                       ``out_word``    out    64     Grid word of the operand
                       ``out_range``   out    1      Operand rounded to the grid or clamped
``kay_exact_add``      ``a``           in     64     Grid word of the op
                       ``b``           in     64     Accumulator word, all zeros for a first arrival
                       ``sum``         out    64     Grid word of the sum
                       ``range``       out    1      Sum clamped
``kay_exact_round``    ``in_exact``    in     1      Convert ``in_word``, else pass ``in_data``
                       ``in_odd``      in     1      Round to odd, else to nearest even
                       ``in_scale``    in     7      in_scale of the op, two's complement
                       ``in_word``     in     64     Grid word of the row
                       ``in_data``     in     32     fp32 word of an op that is not exact
                       ``out_data``    out    32     fp32 result
=====================  ==============  =====  =====  ===================================================

A normal operand with biased exponent e and 24-bit significand m is m x 2^d units, where d = e - 134 - in_scale.
Stage 1 of the grid forms d and -d with two 10-bit adds side by side and negates m into a 25-bit signed mantissa, so that stage 2 only shifts.
Stage 2 shifts the mantissa left by d when d is 0 to 37, or right by -d with a guard and a sticky bit and rounds the quotient to nearest even with a 25-bit increment.
Right distances above 31 are taken as 31, which leaves a quotient of 0 or -1 that rounds to zero as the whole distance would.
A distance above 37 gives a count of at least 2^61, which is clamped.

The adder adds the counts in two parts.
Stage 1 decodes the result state and adds bits 20:0, and stage 2 adds the upper bits, sign-extended to 42, with the low carry.
Stage 3 clamps the 63-bit total to +-(2^61 - 1) and registers the word.
Stage 1 is kept to a 21-bit add because the bank's forwarding select drives ``b`` in the same cycle.
A total of -2^61 fits the count field but lies beyond the clamp, so the clamp test includes a zero check of bits 60:0, split over stages 2 and 3.

Stage 1 of the conversion takes the magnitude of the count with a 62-bit conditional negate, flags a zero count and forms in_scale + 172, the biased exponent of a leading one at bit 61.
Stage 2 normalizes in six levels of 32 down to 1 bit, each on a zero check of the top bits, and subtracts the total shift from the exponent.
Each level drops the bits that can no longer reach bits 61:29 into a sticky bit, so the last levels are 33 bits wide.
Stage 3 takes the significand from bits 61:38 and the guard from bit 37.
It rounds to nearest even with a 24-bit increment, whose carry moves into the exponent, or to odd by ORing the guard and sticky bits into the last bit, and then selects the special value, +0 or the packed result.
A word that is passed through enters stage 1 as a set marker bit, ``in_data`` and 29 zeros, so the normalization leaves it in place and stage 3 takes it from bits 60:29.
The passed word therefore shares every register of the exact path.

Each module was synthesized alone at the default build (slow corner, 450 MHz) with the flow's per-unit target, with the results listed in the following table.

=====================  =====  =========  ==========  ==========  ==============================================
Module                 Cells  Registers  Area (um2)  Slack (ps)  Latest path
=====================  =====  =========  ==========  ==========  ==============================================
``kay_exact_grid``     773    106        96.4        +197        ``s1_right_amount_reg`` through the right shift
                                                                 and the rounding increment into ``out_word_reg``
``kay_exact_add``      615    237        101.7       +18         ``s1_a_upper_reg`` through the 42-bit add into
                                                                 ``s2_total_reg``
``kay_exact_round``    890    156        118.5       +27         ``s1_value_reg`` through the normalizing levels
                                                                 and the exponent subtract into ``s2_exp_reg``
=====================  =====  =========  ==========  ==========  ==============================================

The slack is that of the layout estimate, with a quarter of the period taken at each port.
By the estimate of synthesis, a build for speed would leave 1,336 ps, 1,076 ps and 1,121 ps to spare, so the small slacks are area traded for time.
A bank of the default build holds 128 of each module, which by these figures come to 291,584 cells, 63,872 registers and 40,520 um2.

9. Replicator, result crossbar and egress
=========================================

9.1 Replicator
--------------

``kay_replicator #(PORTS, SLOTS, MAX_MEMBERS)`` keeps its own copy of each group's per-port members, children, parent port, uplink group, uplink rank, epoch, operator and collective, written by ``rep_wr_*`` (``rep_wr_role`` is not needed and is ignored).
Every work item carries the group's epoch, operator and collective on ``work_epoch``, ``work_reduce`` and ``work_coll``, whatever its kind.
For each ``rep_*`` request it reads the copy once and hands a slot reference to every port that receives the request, as listed in the following table.

=========================  ===========================================  =====================================  =====================================
Kind                       Ports                                        ``work_members``                       ``work_children``
=========================  ===========================================  =====================================  =====================================
``KAY_WORK_RESULT``        Ports with members or children               Members that are not children          Children
``KAY_WORK_ABORT``         Ports with members or children               Members that are not children          Children
``KAY_WORK_PARTIAL``       The uplink of the request (section 12.5)     None                                   None
``KAY_WORK_REPLAY``        Ports with a child in ``rep_members``        None                                   Children in ``rep_members``
``KAY_WORK_GROUP_BUSY``    Port of the mark                             Every member on the port               None
``KAY_WORK_STATUS``        Ports with a member that is not a child      Members that are not children          None
=========================  ===========================================  =====================================  =====================================

A reduce-scatter result and an all-gather abort go to the chunk's owner alone.
For these two the members and children of every port are ANDed with the owner's bit, decoded from ``rep_owner``, and only a port that holds the owner receives the item, with the owner as its one receiver.
The owner is always a member, because LOAD requires ranks 0 to N - 1, so exactly one port receives the item.
Every other result and abort goes to the ports and receivers of the table.
In a group with second ports the results and aborts of a child engine can move to the second port of its port, and its replays also go there (section 12.5).

The owner is registered with the other request fields as the mask copy is read, so its bit is decoded from a register in parallel with the RAM's read data.
Only the collective comes from the mask word, and the path from the read data gains a two-bit compare, which selects between the owner's bit and all ones, an AND on each receiver mask and a select on each port's push.

The request fields are written once per slot into a slot table, and each port (``kay_work_port``) keeps a queue of SLOTS slot indices and a RAM of SLOTS member and child masks.
A slot is in a port's queue at most once, because completion hands over the next request of a slot only after every copy of the previous one is taken, and a port takes its copy only after the egress has taken the item.
The one exception is the request that follows a voided partial, and it never meets that partial in one queue, because LOAD keeps members and children off both parent ports.
A request taken while the slot still owes copies of a voided partial passes it, and the copies still owed are set aside as described below, so the later request is reported as soon as its own copies are taken.
A port's mask RAM keeps a partial bit beside the masks of each slot, and ``work_partial`` carries it with the item, because the slot table may already hold the later request's fields when a voided partial reaches the head of its queue.
The queue therefore never refuses a push, and ``rep_ready`` is low only while a served mark takes the read port of the mask copy, for at most one cycle in a row.
The queue holds at most SLOTS - 1 slots, because the fetch register takes the head within PORTS cycles, long before a slot that has left the port can come back.
The spare entry is kept, because the depth of SLOTS needs no timing argument and the entry costs one slot index per port.
A held port comes close to the limit, and in the held-port test at 16 slots (``top_work_full``) the queue reached 10, while the work and fetch registers held two slots and the egress had taken the other four.
A port holds one work item in its output register.
An item for a port whose queue is empty goes straight to that register in the cycle after the read, so the first header leaves four cycles after the request.
Otherwise the head slot is fetched from the mask RAM and from the slot table, a ``kay_ram_1r1w`` whose one read port the ports with a waiting queue share in round robin.
Slot items and group items take turns at the output register while both wait.

Group items are kept as marks, one flop per port and group for each of the two kinds.
A busy, draining or fault decision without a credit sets the busy mark of its group on its port, and a write to the mask copy (a LOAD) clears the group's busy marks on every port.
An all-gather fault decision without a credit is therefore answered, as a busy refusal is, by an all-chunks busy NACK to every member of the group on that port.
A mark set in the cycle it is served stays set, so that refusal is answered again, but a LOAD wins over a refusal in the same cycle, which can only belong to the old context.
A status request sets the status mark of its group on every port with a member that is not a child, and its flags are held in a 256-entry array until they are read at the serve.
Each port keeps a candidate for each kind, the first mark at or after a rotating pointer, found by a two-level search over blocks of 16 groups and registered.
A candidate is not offered in the cycle after its serve or after its mark was cleared, and on a port with both kinds waiting, busy and status serves alternate.
A candidate dropped by a LOAD or a release moves the pointer on as a serve does, and the candidate found in the cycle of a move is not offered.
One port per cycle is served, round robin, when its group item register is free, and serves and completion requests take turns on the read port while both wait.
A serve reads the group's members, epoch, operator, collective and flags, and a port without a receiver for it gets no item.
A busy mark is cleared at its serve.
A status mark stays set until the egress reports ``status_done``, when the last packet of the item has left, and each port has one status item in flight at a time.
``status_pending`` is the OR over ports of the status marks, so it covers status packets that wait at a held egress port.

Each slot keeps the ports that still owe a ``copy_taken_valid`` and the OR of their ``copy_taken_ecc``.
When no port owes one, the slot is reported on ``copied_valid``, ``copied_slot``, ``copied_ecc`` and ``copied_seq``, one slot per cycle in round robin.
Each slot also keeps the ``rep_seq`` of its last staged request, written at the stage, and ``copied_seq`` repeats it.

Only a voided partial can still owe copies when the next request of its slot is staged, and then on its one parent port.
At that stage the ports still owing move to a second vector of SLOTS x PORTS bits (void_owed), the new request's ports become the slot's owed set, and its error OR starts clear.
A ``copy_taken_valid`` of port q for slot s clears void_owed of s and q when it is set, and the owed bit otherwise, because the voided item is ahead of any later item of the slot in q's queue.
The ``copy_taken_ecc`` of a take against void_owed is never ORed into the slot's report.
``partial_owed`` (SLOTS bits) is the OR of each slot's void_owed bits, read from the register, so it rises in the cycle after the stage.
The report of the later request is granted no earlier than that cycle and leaves a cycle later, and completion registers ``partial_owed`` and keeps the slot allocated while it is set (section 5.2).
The round robin reads the slot's state of the cycle before the stage, so a report granted in the cycle of the later request's stage, or earlier, covers the earlier request alone and carries its sequence bit.
A request that no port receives, such as a replay that names no child, is reported copied without an error in the cycles after it is taken.
Group items take no part in this bookkeeping.

9.2 Result crossbar
-------------------

``kay_result_xbar #(PORTS, LANES, SLOTS)`` connects egress q to slice (q + phase) mod PORTS.
An egress request (``rq_en``, ``rq_addr``) in the cycle with phase t reads slice (q + t) mod PORTS, and its raw words return on ``rs_data`` after the crossbar's fixed latency.

9.3 Egress
----------

``kay_egress #(PORTS, LANES, SLOTS, MAX_MEMBERS, PORT_INDEX)`` takes work items in order and turns each into a job for the sender and, for kinds with data, a copy.
A copy reads the chunk's rows through the crossbar, corrects them, converts them with ``kay_downcast`` and writes them into the 128-beat result queue, four beats per cycle at most, and the first packet of a copy may start while the copy is still arriving.
The jobs are listed in the following table.

=========================  ====================================================  =================================================
Kind                       Copy                                                  Packets, one per receiver in ascending rank
=========================  ====================================================  =================================================
``KAY_WORK_RESULT``        Output format and scale for members, then fp32        Result to each member, then to each child
                           without scale for children
``KAY_WORK_ABORT``         None                                                  Abort NACK to each member and child
``KAY_WORK_PARTIAL``       fp32 without scale                                    One contribution to the parent
``KAY_WORK_REPLAY``        fp32 without scale                                    Result to each child in ``work_children``
``KAY_WORK_GROUP_BUSY``    None                                                  All-chunks busy NACK to each member
``KAY_WORK_STATUS``        None                                                  Status packet to each member
=========================  ====================================================  =================================================

A result for a port with both members and children takes two intake cycles and two copies in turn, so on such a port the chunk's member packets leave before its child packets, each set in ascending rank.
An abort item with the held flag on such a port is split in the same way, without copies, and every other abort item sends its NACKs in ascending rank over members and children together (section 12.6).

A work item is taken only when both the four-entry job queue and the four-entry copy queue have room, and it enters both in the same cycle.
A row of the copy takes four beats in fp32, two in bf16 or fp16 and one in E4M3 or E5M2, so a 16-row fp16 copy fills 32 beats and its packets have 33 beats with the header.
The row reader starts a copy only when the result queue has room for all of it, counted in quad words of four beats, of which a copy needs 16 at most and the queue holds 32.
The sender removes a job when the last beat of its last packet is sent, which needs the copy's last row, and returns the copy's quad words at the same clock edge.
The copy queue therefore never holds more than three copies.
Every copy in it belongs to a job in the job queue, so four copies would need the head job's copy to be waiting behind a full job queue.
A copy that enters an empty job queue is started in the next cycle, while it is still the only copy.
A copy that enters behind other jobs is started no later than the cycle in which the job just ahead of it finishes, because every earlier copy has been read by then, so the reader is idle and the result queue holds at most that job's 16 quad words.
The most that can wait is thus the copies of the three jobs behind the head, which happens when the head job's copy is a long one still being read (a 16-row fp32 copy that follows a short packet).
The copy queue is kept at four entries, equal to the job queue, so that it never stops the intake on its own.
Three entries would behave the same, because the copy queue holds three copies only while the job queue is full, and the saving of one entry per port is not taken.

A partial carries opcode contribution, format FP32, the uplink group, the chunk, the uplink rank, the count, the epoch, the operator, the group's output format and the range flag of ``work_flags`` as its only flag, and the group's link generation (section 12.6).
Every packet carries ``work_epoch`` in header bits 71:64, ``work_reduce`` (the operator with the exact flag) in bits 74:72 and ``work_coll`` (the collective) in bits 79:78, and header-only packets carry format 0 and count 0.
Replies from the reply queue and acknowledgement copies carry the epoch, operator and collective of their decision in the same bits, so every packet sent names the group's collective.
The sender forms header bits 82:0, of which bits 80 to 82 carry the held flag and the link generation of section 12.6 and are zero in the packets that do not carry them.
Results, replays and partials carry the group's configured output format (``work_out_fmt``) in bits 77:75, although their element format is FP32 when they go to a child or the parent.
The job queue holds this field beside the element format, and the sender places it only in packets with a copy, so NACKs, acknowledgements and status packets carry zero there.
The field is a plain mux input of the header, as the element format is, and adds no logic to the downcast path.
The operator and the collective travel in the job queue with the epoch, so items of groups with different operators or collectives can wait on one port together.
The egress sends to the receivers that each item names, so it needs the collective only for the header.
A partial and a result or replay to a child carry the operator and exact flag of the group that sends them, and the receiving engine drops one that differs from its own group's.
A child of an exact group also drops a result whose output format field differs from its own group's.
A member result carries the saturated flag of ``work_flags``, and a result to a child carries saturated 0, because fp32 without scale cannot overflow.
Every result carries the ecc_error flag of ``work_flags`` (passed on from the parent's result, or set by completion after an earlier copy of a retained result found an error).
Every result and replay, to members and children alike, carries the range flag of ``work_flags``.

An uncorrectable error in a copy is marked as listed in the following table.

=====================  ============================================================================
Receiver               Marking
=====================  ============================================================================
Member                 ``tuser`` on the last beat, and the ecc_error flag if the header left after the error was found
Child                  The ecc_error flag without ``tuser`` if the header carries the flag (from ``work_flags``, or the error was found before the header left), else ``tuser``
Parent (partial)       ``tuser`` on the last beat, no ecc_error flag
=====================  ============================================================================

``copy_taken_valid`` and ``copy_taken_slot`` are reported when the last copy of an item is complete, with ``copy_taken_ecc`` set when either copy found an uncorrectable error, except as described below for a voided partial.
A partial (an item with ``work_partial`` set) whose slot had ``partial_void`` set in the cycle before the item is taken is dropped at once, with no job, copy or packet, and reported as taken, as an abort is.
The bit of the item's slot is looked up into a register, so a partial item is taken from its second cycle in the work register on, when that register holds its own slot's bit.
A partial job otherwise starts its header only when its copy is complete.
It is removed without a packet, returning its quad words, when ``partial_void`` of its slot was set in any cycle from the one after its push to the one before it would start.
Each job queue entry keeps the slot of its job and this sticky bit, looked up from registers in every cycle, and the sender reads the head entry's bit.
The copy of a partial is reported taken when it is complete, as for the other kinds, so the slot can be freed and allocated again, which clears ``partial_void``, while the job still waits at a held port.
The sticky bit keeps such a job from being sent once ``partial_void`` no longer shows that the parent's result overwrote its rows.
The bit is set in the cycle after ``partial_void`` rises, and the slot is freed only after the copies of the request that passed the partial are reported, many cycles later, so no queued partial job of the slot is without its bit when the slot is allocated again.
A partial's copy carries its job queue entry through the copy pipeline, and when the job's sticky bit is set in the cycle the copy completes, ``copy_taken_ecc`` is reported clear.
The error is still counted on ``ecc_uncorr``, so it reaches the statistics, but not the slot's report, because the partial is never sent.
A partial that leaves was therefore copied whole before the cycle after its result decision, and no result-write op reaches a bank earlier than four cycles after the decision (section 5.1), so its rows are the engine's own sum.
The wait costs a partial up to one copy's time of latency and no bandwidth, because the next copy runs during the current packet.
In the unit test a lone 16-row partial leaves its header 31 cycles after its request at the reduced build and 36 cycles at the default build, where a result leaves its header after 4, and partials back to back leave at line rate without an idle cycle.
An abort and a dropped partial are reported as they are taken, with ``copy_taken_ecc`` clear, and group items are not reported.

Decisions for this port with ``dec_credited`` set for which ``KAY_DEC_REPLIES(dec_outcome, dec_opcode, dec_fault)`` holds, and whose ``dec_ack_moved`` is clear, wait in an 8-entry reply queue and go out only between packets.
A fault decision (``dec_fault`` set) sends an abort NACK, a busy decision a busy NACK, a draining decision a draining NACK, and outcomes 0 and 13 send an acknowledgement, each with group ``dec_wire_group``, chunk ``dec_chunk``, rank ``dec_rank``, epoch ``dec_epoch``, operator ``dec_reduce`` and collective ``dec_coll``.
The fault test comes first, because a fault decision carries a drop reason as its outcome.
Each reply sent from this queue pulses ``credit_egress`` for the ingress, so the queue never overflows, and the top level returns no credit of its own for a decision that the macro names, unless its acknowledgement was moved (section 12.7).
The acknowledgement copies of a group with a second parent port wait in a FIFO of their own and hold no credit (section 12.6).

The events pulse in the cycle after the last beat of a packet leaves, one per packet, as listed in the following table.

=============================================  ======================  ==================================
Packet                                         Event                   Does not pulse
=============================================  ======================  ==================================
Result to a member or a child                  ``ev_result_sent``
Replay to a child                              ``ev_replay_sent``      ``ev_result_sent``
Partial to the parent                          ``ev_partial_sent``     ``ev_result_sent``
Abort NACK, of an item or a fault decision     ``ev_abort_sent``
Busy, draining or all-chunks busy NACK         ``ev_nack_sent``
Acknowledgement                                ``ev_ack_sent``         ``ev_nack_sent``
Status packet                                  ``ev_status_sent``      ``ev_nack_sent``
=============================================  ======================  ==================================

An abort NACK that answers a fault decision therefore counts as abort_sent on its port (interface section 9.4).
``ev_ecc_flagged`` pulses with ``ev_result_sent`` or ``ev_replay_sent`` for a result whose header carries the ecc_error flag, so the first packet of a copy that leaves with ``tuser`` alone is not counted.
``status_done`` pulses with ``ev_status_sent`` for the last status packet of an item.

10. Tree mode, statistics and work queues
=========================================

This section lists the signals that tree mode, the per-group statistics and the work queues add to the units above, and the signals whose meaning changes.
Every added field travels with the handshake or event of the bus it is listed under.

10.1 Lookup
-----------

Each ingress sends ``lookup_req_down`` with its request, set for a packet from the parent (opcode result or a NACK opcode).
The lookup arbiter forwards it as ``lk_down``.
For a down lookup the group table first maps the header group through its reverse map of uplink groups (256 entries of a valid bit and a local group, in flops, written at LOAD and cleared when the group becomes free) and then reads the context of the local group.
The response keeps ``KAY_LOOKUP_LAT`` and adds the fields in the following table.

======================  ===============  ================================================
Field                   Width            Meaning
======================  ===============  ================================================
``lk_local_group``      KAY_GROUP_W      Local group (the looked-up group when not down)
``lk_epoch``            KAY_EPOCH_W      Tree epoch
``lk_uplink_rank``      KAY_RANK_W       Own rank in the parent group
``lk_ptimeout``         KAY_TIMEOUT_W    Parent timeout
``lk_retry_limit``      KAY_RETRY_W      Retry limit
``lk_retry_delay``      KAY_DELAY_W      Busy retry delay
======================  ===============  ================================================

For a down lookup whose header group is not mapped, ``lk_group_valid`` is low.
``lk_children``, ``lk_role`` and ``lk_parent_port`` carry the loaded values.

10.2 Descriptors and decisions
------------------------------

The descriptor from ingress to tracker adds the fields in the following table.
``desc_group`` carries the local group.

========================  ===============  ================================================
Field                     Width            Meaning
========================  ===============  ================================================
``desc_wire_group``       KAY_GROUP_W      Group field as received
``desc_epoch``            KAY_EPOCH_W      Group's epoch (from the context)
``desc_child``            1                Sender is a child engine
``desc_ecc_flag``         1                Result with the ecc_error flag
``desc_role``             2                Group's role
``desc_children``         MAX_MEMBERS      Children bitmap
``desc_ptimeout``         KAY_TIMEOUT_W
``desc_retry_limit``      KAY_RETRY_W
``desc_retry_delay``      KAY_DELAY_W
========================  ===============  ================================================

Header-only packets (acknowledgements and NACKs from the parent) also go to the tracker as descriptors, with count 0, and send a lane record with ``rec_count`` 0 and no blocks.
The lane discards such a record and, by ``dec_opcode``, its decision, and issues nothing.
A result from the parent sends a record with ``rec_kind`` ``KAY_OPK_RESULT`` and ``rec_fmt`` FP32, and an accepted result issues result-write ops.

The decision bus adds ``dec_opcode`` (4), ``dec_wire_group``, ``dec_epoch`` and ``dec_ecc_flag``, and ``dec_outcome`` takes the codes 12 (replay), 13 (acknowledge again) and 14 (parent NACK) of the interface specification.
A decision is answered on its port's egress when ``KAY_DEC_REPLIES(dec_outcome, dec_opcode, dec_fault)`` holds, ``dec_credited`` is set and ``dec_ack_moved`` is clear, and the egress queues it.
The top level returns the credit of every other credited decision.
A queued reply is an abort NACK (for a fault decision), a busy NACK, a draining NACK or an acknowledgement (for outcomes 0 and 13 with opcode result), with group ``dec_wire_group``, chunk ``dec_chunk``, rank ``dec_rank`` and epoch ``dec_epoch``.

The tracker's allocation event adds ``alloc_role``, ``alloc_children``, ``alloc_ptimeout``, ``alloc_retry_limit`` and ``alloc_retry_delay``.

10.3 Slot phases
----------------

The tracker keeps a phase per slot: accepting, full, waiting, holding and retained.
Completion reports a phase change with ``phase_valid``, ``phase_slot``, ``phase_alloc`` and ``phase_state`` (``KAY_PHASE_WAITING`` or ``KAY_PHASE_RETAINED``), an event the tracker must take, ignored when the allocation number differs.
Completion sends waiting in the cycle it hands the first partial request of the slot to the replicator, and retained in the cycle it hands a result request of a slot with children.
The tracker moves a waiting slot to holding itself when it accepts the parent's result.
It applies a phase event to every descriptor taken from the cycle before the event on (5.1.1).

10.4 Completion
---------------

Completion adds the inputs ``dec_opcode``, ``dec_rank`` and ``dec_ecc_flag`` and the allocation fields of 10.2.
It frees slots itself: the replicator reports ``copied_valid``, ``copied_slot`` and ``copied_ecc`` (an uncorrectable error in any port's copy) when every port has taken its copy of a request, and completion sends ``free_valid``, ``free_ready``, ``free_slot``, ``free_alloc`` and ``free_completed`` to the tracker.
It hands at most one request per slot to the replicator at a time, and the next only after the copies of the previous one are taken, except that a partial voided by ``partial_void`` does not hold back the slot's next request (5.2).
``copied_seq`` comes with ``copied_valid`` and repeats the ``rep_seq`` of the last request of the slot that the report covers.
``rep_kind`` is ``KAY_WORK_W`` bits wide, and ``rep_members`` (MAX_MEMBERS) names the children to replay for ``KAY_WORK_REPLAY`` and is zero otherwise.
``rep_flags`` carries the saturated, ecc_error and range flags of a result or replay and the range flag of a partial, and a replay's ecc_error flag is also set once any copy of the retained result has found an uncorrectable error.
``copied_valid`` for a request must come at least one cycle after its hand-off, and the free of a flat slot leaves two cycles after ``copied_valid``.

Completion reports group events to the statistics with ``gev_valid``, ``gev_group``, ``gev_chunk``, ``gev_completed``, ``gev_aborted``, ``gev_saturated``, ``gev_range``, ``gev_ecc`` and ``gev_tree_error``, at most one per cycle, which the statistics must take.
One event can carry completed and tree_error together (a retained slot that reaches its retry limit while its result is still being copied), and each flag is counted.

10.5 Replicator and work queues
-------------------------------

The replicator's requests are never refused for lack of room.
Each port keeps a queue of slot references, one entry per slot, with the request's fields held once per slot, and the group items (all-chunks busy and status) as marks, one per group.
``rep_ready`` may be low for at most two cycles in a row.
The mask copy (``rep_wr_*``) adds ``rep_wr_parent_port``, ``rep_wr_role``, ``rep_wr_uplink_group``, ``rep_wr_uplink_rank`` and ``rep_wr_epoch``, and ``rep_wr_coll`` for the collectives.
Requests add ``rep_owner``, the chunk's owner from completion, and the decision inputs add ``dec_fault``, which sets a busy mark as a refusal does when the decision held no credit.
A write to the mask copy (a LOAD) clears the group's all-chunks marks on every port.
A status request (``status_valid``, ``status_group``, ``status_flags`` of 8 bits) from the statistics, sent when a group's drain ends, marks the group on every port that has a member of it that is not a child.
``status_pending`` (256 bits) shows the groups that are marked on any port, and a mark stays set until the egress of its port reports ``status_done`` (one bit per port) for the last packet of the status item.
Work items add ``work_epoch``, ``work_coll``, ``work_uplink_group`` and ``work_uplink_rank``, and ``work_members`` and ``work_children`` name, for each kind, the members and the children that receive a packet on that port.
``work_partial`` (one bit per port) marks a partial item from the port's mask RAM, and an item with it set may carry the fields of the slot's next request in place of its own once the slot's ``partial_void`` is set (9.1).
``copy_taken_valid`` and ``copy_taken_slot`` add ``copy_taken_ecc`` per port.
Requests add ``rep_seq``, and the copied report adds ``copied_seq`` (10.4).
The request after a voided partial does not wait for that partial's copies, which are owed aside and shown on ``partial_owed`` (SLOTS bits) until they are taken (9.1).

The work kinds are listed in the following table.

=========================  =====  ==========================================================
Kind                       Code   Work on the port
=========================  =====  ==========================================================
``KAY_WORK_RESULT``        0      Copy the chunk, send a result packet to every member in the output format and to every child in fp32,
                                  or to the owner alone in a reduce-scatter group
``KAY_WORK_ABORT``         1      Send an abort NACK to every member and child, or to the owner alone in an all-gather group
``KAY_WORK_GROUP_BUSY``    2      Send an all-chunks busy NACK to every member
``KAY_WORK_PARTIAL``       3      Copy the chunk in fp32 and send the partial to the parent (on the uplink of the request)
``KAY_WORK_REPLAY``        4      Copy the chunk in fp32 and send a result packet to every child in ``work_children``
``KAY_WORK_STATUS``        5      Send a status packet with ``work_flags`` to every member in ``work_members``
=========================  =====  ==========================================================

10.6 Egress
-----------

The egress adds the events ``ev_partial_sent``, ``ev_ack_sent``, ``ev_status_sent`` and ``ev_replay_sent`` and the outputs ``copy_taken_ecc`` and ``status_done``.
Its decision inputs add ``dec_opcode``, ``dec_wire_group`` (in place of ``dec_group``), ``dec_epoch``, ``dec_coll`` and ``dec_fault``, and its work items add ``work_coll`` and ``work_partial``.
It takes ``partial_void`` (SLOTS bits) from completion, the same vector at every port, and drops or removes the partials of a voided slot (9.3).
Its reply queue takes the decisions of 10.2, fault decisions included, and holds the opcode and the collective with each entry.
Section 12.6 adds the held flag, the link generation and the acknowledgement copies.

10.7 Statistics
---------------

``kay_stats`` adds the per-group counters, the completion records, the first-error capture and the second set of per-port counters.
Its inputs are the ingress drops (``drop_valid`` with ``drop_ready`` back to each ingress, which holds its next drop while ``drop_ready`` is low), the decision bus, the group events of 10.4, the egress events, the ECC pulses, ``freed_valid`` and ``freed_group``, and the load events.
It sends the status request of 10.5 for every freed group, four cycles after ``freed_valid``.
A group event of the group's last slots must therefore reach the statistics no later than the tracker's ``freed_valid`` for the group.

11. Egress queue sizing
=======================

The egress result queue and NACK queue are sized with the finite-buffer discrete-time queue model of the reference thesis on the multicast cross-path switch (section 4.4.2, Output Stage Delay, and section 4.5.1, Cell Loss due to Buffer Overflow).
The model follows one output queue of b places through time slots of one packet.
The slot's arrivals take the free places and the rest are blocked, then one packet leaves, and the queue is solved as a finite Markov chain.
Blocking is the share of the offered load that finds no place.
``dv/model/kay_queue_model.py`` computes it, and reproduces the thesis's own figures for its switch (2.3 x 10^-2 at 8 places and 3.5 x 10^-3 at 16, load 0.9, 32 sources).

For the result queue a place is one copy of a chunk.
The 128-beat queue holds eight E4M3 or E5M2 copies of 16 beats, four bf16 or fp16 copies or two fp32 copies.
In the throughput scenario each egress port receives one copy for every completed chunk of 32 groups, so the arrivals of a slot of 17 cycles are binomial over 32 sources, and the port's load equals the accepted share of the offered load.
A port with k members of a group receives one copy per chunk and sends k packets from it, so its slot is k packet times long and the same table applies to it with the same load.
The blocking figures for 32 sources are listed in the following table (``python3 dv/model/kay_queue_model.py --sizes 2,4,8,16``).

======  ==========  ==========  ==========  ==========
Places  Load 0.90   Load 0.94   Load 0.97   Load 1.00
======  ==========  ==========  ==========  ==========
2       1.7e-01     1.9e-01     2.0e-01     2.1e-01
4       7.4e-02     8.8e-02     1.0e-01     1.1e-01
8       2.3e-02     3.4e-02     4.5e-02     5.8e-02
16      3.5e-03     9.3e-03     1.7e-02     3.0e-02
======  ==========  ==========  ==========  ==========

A blocked copy is not lost in this engine.
Its work item waits in the port's work queue, which has an entry for every slot, so blocking only delays the free of the slot by the time the queue needs to make room.
At eight places and the throughput scenario's load about 4.5% of copies wait, each for at most one packet time per copy ahead of it, which adds well under one slot to the occupancy of 51 estimated in the architecture's budget.
Sixteen places would halve that share at the cost of 128 more beats of 1,024 bits per port, so the result queue stays at 128 beats.
The two places for fp32 copies give about 20% blocking, but fp32 copies only carry tree traffic, whose parent link is the limit (section 10).

For the NACK queue a place is one NACK.
A port refuses at most one packet per packet time of its ingress, and the egress sends a waiting NACK between every two packets, so at most one NACK arrives and at least one leaves in every slot, and the model gives no blocking for any size of one place or more.
The eight places serve the held port instead, whose refusals wait there until it is released (section 9), and NACK credits keep the queue from overflowing.

The long runs print the highest fill of both queues from their level signals.
In the throughput scenario the result queue reached 64 of its 128 beats and the reply queue one entry, and in the soak, with held ports, 96 beats and all eight entries.

12. Second tree
===============

The second tree (interface section 5.10) adds a second link to the edges of a tree.
It changes only the port that a packet leaves on and header bits 80 to 82, so the accumulator banks, the bank scheduler and the result crossbar are untouched.
The child side sits in the completion unit, which already keeps the waiting slots' timers, and its new module ``kay_completion_link`` owns the current uplink of every group.
The parent side is the tracker's port bits, kept by its new module ``kay_tracker_links``, and the replicator's move of a child engine's items to its second port.
Every rule applies only to a group whose second parent port or some alt(p) is enabled, and every other group takes the release 1.4 paths.
None of the additions has been synthesized, so their timing and area are not measured.

The state that the feature adds is listed in the following table, with the widths of the default build (PORTS = 8, SLOTS = 64, MAX_MEMBERS = 64).

=====================================================  ============  ======  ==========================================
State                                                  Width         Per     Kept in
=====================================================  ============  ======  ==========================================
Second parent port and its enable                      4             Group   Context, replicator mask copy
ALT_PORTS                                              4 x PORTS     Group   Context, replicator mask copy
Arrival map (the p whose alt(p) is each port)          4 x PORTS     Group   Context
LINK allowed (second parent port enabled)              1             Group   Group table flops
Current uplink                                         1             Group   Completion flops
Link generation                                        2             Group   Completion flops
Time of the last toggle or LINK                        24            Group   Completion RAM
Era bits of that time                                  2             Group   Completion flops
Port bits and their generations                        3 x PORTS     Group   Tracker group-state RAM
Copy of the port bits                                  PORTS         Group   Replicator RAM, control RAM
Port bits written since reset                          1             Group   Control flops
Group, PTIMEOUT.timeout and both parent ports          38            Slot    Completion RAM (link unit)
Second-tree flag, link of the last send, bound armed   3             Slot    Completion flops
Retry limit and second-tree flag                       5             Slot    Completion request record
End of the time bound                                  30            Slot    Scanner RAM
Group of the slot                                      8             Slot    Scanner RAM
Rank bitmap of the last abort                          MAX_MEMBERS   Slot    Completion RAM (request stage)
Held flag of a queued item                             1             Slot    Mask RAM of each work port
Acknowledgement copies                                 2 x 43        Port    Egress FIFO
=====================================================  ============  ======  ==========================================

The wrapper ``kay_ram_1r1w`` builds an array of more than 4,096 bits from register-file tiles and keeps a smaller one in flops (implementation document, section 3).
Of the new arrays only the time RAM (256 x 24) is above that size, and it takes four tiles of 64 x 64.
The arrays that grow are listed in the following table.

=============================  ===========  ===========  ====================
Array                          Release 1.4  Now          Tile columns
=============================  ===========  ===========  ====================
Group context                  256 x 791    256 x 859    13, now 14
Replicator mask copy           256 x 606    256 x 642    10, now 11
Member masks of a work port    64 x 128     64 x 129     2, now 3
Tracker group state            256 x 95     256 x 119    2
Completion request record      64 x 101     64 x 106     2
=============================  ===========  ===========  ====================

A column of a 256-word array is four tiles, so the context and the mask copy each take four tiles more and every work port one more.
The held bit alone opens the third column of a work port's mask RAM, and two bits open the eleventh column of the mask copy.

12.1 Group table, registers and LOAD checks
-------------------------------------------

The context word of ``kay_group_table`` gains the second parent port, its enable, the ALT_PORTS word and the arrival map, 68 bits at the default build.
A root stores its second parent port and enable as zero, as it does the rest of CFG1 bits 23:0, and the mask copy (``rep_wr_parent2_port``, ``rep_wr_parent2_en`` and ``rep_wr_alt``) takes the same values.
``kay_regs`` stores CFG1 bits 7:4 with the other CFG1 fields and the ALT_PORTS staging register at 0x012C, which keeps only the 4 x PORTS bits of the built ports, and READ returns both as loaded.

``kay_load_check`` makes the eleven refusals of interface section 9.2 in its check cycle and registers them with its other faults, so the LOAD checks still take two cycles.
The rule that port p carries exactly one rank is tested without a carry chain.
Each byte of the 64-bit mask gives a flag for any set bit and a flag for two set bits, and the mask holds one rank when some byte is non-zero, no byte holds two set bits and no two bytes are non-zero.
The compares of each alt(p) with p, PORTS, both parent ports and every other enabled alt(q) are 3-bit compares over at most 8 x 8 pairs.
The same cycle forms the arrival map, which holds for each port q an enable and the port p whose enabled alt(p) is q, in the ALT_PORTS layout.
LOAD refuses two ports with the same second port, so at most one p matches each q.

The lookup adds the fields in the following table.

======================  ===============  =========================================================
Field                   Width            Meaning
======================  ===============  =========================================================
``lk_parent2_port``     KAY_PORT_W       Second parent port, zero when the lookup misses
``lk_parent2_en``       1                Its enable
``lk_alt_valid``        1                The arrival port (``lk_resp_port``) is the enabled alt(p)
                                         of some port p of the group
``lk_alt_of``           KAY_PORT_W       That p
======================  ===============  =========================================================

The lookup reads the arrival port's entry of the map from the context word and, when the entry is enabled, selects the port mask of p in place of the arrival port's own.
``lk_port_members`` is therefore p's child engine for a packet that arrives on alt(p), and the mask of the arrival port otherwise.
LOAD leaves alt(p) without members, so this equals the union of the two port masks.
The select of the map entry by the arrival port comes ahead of the port-mask select in the same cycle, and the lookup keeps its latency of ``KAY_LOOKUP_LAT`` cycles.

The command sequencer keeps one flop per group, set by a LOAD that enables a second parent port in a leaf or intermediate group and cleared by any other LOAD.
A LINK (``KAY_CMD_LINK``) passes CHECK and SUM like the other commands, and SUM refuses it when the group is free or the flop is clear.
An accepted LINK completes in DECIDE and sends ``link_valid`` with ``link_load`` clear and ``link_value`` from CMD[8].
Completion orders it in its uplink lane with the group's toggles, and leaves a group that is already on the named uplink as it is, without a hold-off.
Every LOAD, of any role, sends ``link_valid`` with ``link_load`` set in its DECIDE cycle, when it writes the context, and completion resets the group's uplink state.
CMD_STATUS.done of a LINK rises in DECIDE, before the uplink changes in the fifth cycle after ``link_valid`` (section 12.4.1).

GROUP_LINK is formed from completion's ``link_current`` and ``link_gen`` and from the control's copy of the port bits, a 256 x PORTS RAM written by the tracker's ``pbit_wr_*`` stream.
The control ignores ``pbit_wr_gens``.
A flop per group marks a word written since reset, so a group whose bits were never written reads them as zero, and the RAM needs no clear.

12.2 Ingress
------------

A down lookup is accepted on the parent port and, when ``lk_parent2_en`` is set, on ``lk_parent2_port``.
A packet from the parent on any other port fails the rank check with the release 1.4 reason.
A packet from the child engine of port p that arrives on alt(p) passes the rank check through ``lk_port_members``, and every other check is unchanged.
Header bits 80 and 82:81 are not checked.
Each pending entry keeps both header fields from the header beat and the parent ports and link fields from the lookup response, 14 bits per entry.

The descriptor adds the fields in the following table, packed per port like the other ``desc_*`` buses.

========================  ===============  ================================================
Field                     Width            Meaning
========================  ===============  ================================================
``desc_parent_port``      KAY_PORT_W       Parent port, from the lookup
``desc_parent2_port``     KAY_PORT_W       Second parent port, from the lookup
``desc_parent2_en``       1                Its enable
``desc_held``             1                Header bit 80
``desc_link_gen``         2                Header bits 82:81
``desc_link``             1                The packet arrived on alt(p) (``lk_alt_valid``)
``desc_link_port``        KAY_PORT_W       p (``lk_alt_of``), or the arrival port when
                                           ``desc_link`` is clear
========================  ===============  ================================================

12.3 Tracker
------------

The descriptor's second-tree fields join the word that the tracker carries from the pick to its outputs, so ``dec_held`` and the allocation fields ``alloc_parent_port``, ``alloc_parent2_port`` and ``alloc_parent2_en`` leave with the decision and keep its latency of four cycles.
At every abort the tracker sends the slot's rank bitmap on ``abort_ranks`` with ``abort_valid``.
An abort writes the bitmap back unchanged, so the commit bypass register holds exactly the ranks that the aborted attempt had accepted, and ``abort_ranks`` is taken from it.

The port bits and their generations, 3 x PORTS bits per group, sit in spare columns of the tracker's group-state RAM, with the bit of port p at bit p and its generation at bits PORTS + 2p + 1 to PORTS + 2p.
They are read with the group's other state in stage 2 and updated in the decision stage by ``kay_tracker_links``.
Every commit writes the whole RAM word, and the part that the decision does not change is written as the decision stage sees it, so neither part needs the other's bypass.

Every contribution of a child engine (``desc_child``) that is not a fault descriptor and is decided against the group's current context updates the word, whatever its outcome.
Port ``desc_link_port`` takes bit ``desc_link`` and generation ``desc_link_gen``, unless (stored - ``desc_link_gen``) mod 4 is 1, in which case the word is written unchanged.
A packet dropped because its group was loaded again after its lookup does not update the word.
A LOAD that reaches the tracker (``ctl_*`` load) writes the word as zero, before any descriptor of the new context can be decided, so the RAM needs no clear.

Two bypasses cover the read latency of the RAM, as listed in the following table.

=================  ===================================================  ===================================
Stage              Hazard                                               Bypass
=================  ===================================================  ===================================
Read (stage 2)     A write in the cycle of the read returns the old     The written word, when its group
                   word                                                 matches
Decision           The previous decision's write is not in the word     The previous word, when its group
                   that was read                                        matches
=================  ===================================================  ===================================

The written word is registered and sent whole on ``pbit_wr_valid``, ``pbit_wr_group``, ``pbit_wr_bits`` and ``pbit_wr_gens`` one cycle after its commit, even when it is unchanged, and at most once per cycle, because decisions are one per cycle.

``kay_tracker_links`` also forms the acknowledgement routing of interface section 5.10.3, as listed in the following table.
It takes ``link_current`` (256 bits) from completion, and the port of the current uplink is the second parent port when the group's bit is set and the parent port otherwise.
The outputs are registered with the decision and are 0 for a group whose second parent port is not enabled.

===============================================  ==================  =================  ==============================
Decision                                         ``dec_ack_mirror``  ``dec_ack_moved``  ``dec_ack_port``
===============================================  ==================  =================  ==============================
Accepted result (outcome 0) on a port other      1                   1                  Port of the current uplink
than the current uplink's
Acknowledge again (outcome 13)                   1                   0                  The parent port that is not
                                                                                        ``dec_port``
Any other                                        0                   0                  Not used
===============================================  ==================  =================  ==============================

A toggle can land between the decision and the departure of its acknowledgement, which then leaves on the uplink that was current at the decision, and the parent accepts it on either port.

12.4 Completion
---------------

Completion registers the new inputs with its others and marks a slot as a second-tree slot at its allocation when ``alloc_parent2_en`` is set and the role is not root.
Only such slots follow the rules of this section.
``kay_completion_link`` keeps the per-group state, and the per-slot state is spread over the tree module, the request stage and the scanner, as listed in section 12.

12.4.1 Uplink decisions
^^^^^^^^^^^^^^^^^^^^^^^

``kay_completion_link`` owns ``link_current`` (256 flops), ``link_gen`` (512 flops) and the time of each group's last toggle or LINK.
It decides one event per cycle in a lane of four stages, as listed in the following table.
A waiting slot asks for a decision (``ask``) when an event that can toggle its group arrives, and the control's LOAD and LINK commands enter the lane one cycle after ``link_valid``.
A command takes the lane ahead of the slots, whose requests are picked in round robin.

=====  =========================================================================
Stage  Step
=====  =========================================================================
1      Pick a command or a slot's request, and read the slot's record (group,
       PTIMEOUT.timeout and both parent ports) from a SLOTS-entry RAM written
       at allocation
2      Read the time of the group's last change from a 256-entry RAM
3      Form the age of that change as it will be in stage 4
4      Decide, update the group's uplink, generation and time, and register
       the toggle event
=====  =========================================================================

In stage 4 a slot's request toggles the group when the slot's last send was on the current uplink (``sent_link``) and the group is not in its hold-off.
A LINK changes the group when its value differs from the current uplink, and a LOAD clears the uplink, the generation and the hold-off.
A toggle or a LINK flips ``link_current``, increments ``link_gen`` and writes the low 24 bits of the cycle count into the time RAM.
A toggle also sends ``tog_valid``, ``tog_group`` and ``tog_port`` (the parent port that the group left, from the slot's record) to the statistics one cycle later, and a LINK or LOAD sends no event.
A LOAD or LINK takes effect in the fifth cycle after ``link_valid``.

The hazards of the lane are listed in the following table.

=====================================================  ==============================================================
Hazard                                                 Resolution
=====================================================  ==============================================================
A change in the two cycles before a decision is not    Two registers hold the group of each of the last two changes
in the time read in stage 2                            and LOADs. A match decides the hold-off, which a change
                                                       starts and a LOAD ends.
A second toggling event of a group, decided in the     It finds the hold-off through the same registers, so the group
cycle after the first                                  toggles once
A slot's request in the cycle of a command             The command goes first. A LINK that changes the uplink starts
                                                       the hold-off, and the request behind it does not toggle.
A slot allocated again while its request waits or its  The allocation clears the request and drops the decision in
decision is in flight                                  flight
A slot's resend before its decision lands              ``busy`` holds the resend while the request waits or is in
                                                       stages 1 to 3
=====================================================  ==============================================================

The registers of the first row make every hold-off last at least two cycles, which matters only for a parent timeout below 3.
A decision lands at the end of stage 4, so a resend picked in that cycle reads the new uplink with its record in the next cycle.
A toggle in the same cycle as a LINK of its group cannot occur, because the lane decides one event per cycle.
A LINK that enters the lane in the cycle of a slot's request is the case of interface section 8 in which the LINK wins.

12.4.2 Hold-off across the wrap
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The cycle count is 25 bits wide, one bit above PTIMEOUT.timeout, and the timeout scanner keeps it and hands it to the uplink unit.
The time RAM holds the low 24 bits of the count at a group's last change.
Bit 24, the era, is kept as one of two flops per group, one for each era, which a change in that era sets.
Every flop of an era is cleared in the last cycle before that era begins again, so a flop stays set for 2^24 to 2^25 cycles after its change.
While a flop is set, the era and the stored bits give the 25-bit time of the change, and the age, the count minus that time, is exact.
Once both flops are clear the age is at least 2^24 cycles, above every parent timeout, so the group is out of its hold-off.
A group therefore needs 24 RAM bits and two flops, and no wide counter.
The hold-off compares the age with the PTIMEOUT.timeout of the slot whose request is decided, which every slot of a group shares.

12.4.3 Waiting slots
^^^^^^^^^^^^^^^^^^^^

The events at a waiting second-tree slot are handled as listed in the following table.

=========================================  =====================  ======================  =======
Event                                      Source                 Asks for a decision     Counted
=========================================  =====================  ======================  =======
Parent timeout                             Scanner                Yes                     Yes
Abort NACK, ``dec_held`` clear             Decision, outcome 14   Yes                     Yes
Abort NACK, ``dec_held`` set               Decision, outcome 14   No                      No
Busy NACK, and the expiry of its delay     Decision, scanner      No                      No
Link bit differs from ``link_current``     Scanner                No                      No
Time bound passed                          Scanner                No, local abort         No
=========================================  =====================  ======================  =======

The retry count of such a slot counts only the first two rows.
A counted event with the count at the limit aborts the chunk locally as before and asks for no decision, so the uplink stays as it is.
The scanner reports with each expiry whether it was the busy delay (``expire_delay``), so that its resend is not counted.
Every resend that follows a request waits for the decision, and its pick then reads the uplink that the decision left.
A pick in the cycle of such an event reads the uplink before the decision, so the slot resends once more after it.

The scanner's link check compares the slot's link bit with the bit of ``link_current`` of the slot's group, which it reads from a SLOTS-entry RAM written at allocation.
It checks only a waiting second-tree slot with no resend due and no request at the replicator, and a mismatch raises ``expire_link``, which resends at once without a count.
A toggle thus moves every other waiting slot of the group to the new uplink at the scanner's next visit of that slot.

12.4.4 Time bound
^^^^^^^^^^^^^^^^^

The bound (PTIMEOUT.retries + 1) x PTIMEOUT.timeout of a second-tree slot is formed after the hand-off of its first partial, from the retry limit and the parent timeout in the request record.
Two registered adds form it by shift and add over the four bits of the limit, and three cycles after the hand-off the scanner stores the count plus the bound as the end of the bound, in a SLOTS-entry RAM.
The bound reaches 16 parent timeouts, 28 bits, so the end is kept on a 30-bit count, the 25-bit cycle count with five bits above it, and compared in serial arithmetic like the other deadlines.
A waiting second-tree slot whose bound has passed raises ``expire_bound`` at the scanner's visit and is aborted locally with a tree error, as at the retry limit.

12.4.5 Requests
^^^^^^^^^^^^^^^

Every partial request of a second-tree slot (first send, busy resend, abort, timeout or scanner resend) reads the group's bits of ``link_current`` and ``link_gen`` in the cycle after its pick, with the request record.
It carries them on ``rep_link`` and ``rep_link_gen``, and the same cycle writes the uplink into the slot's link bit.
Other request kinds, and the partials of other groups, carry both as zero.
At every abort event the unit writes ``abort_ranks`` into a SLOTS x MAX_MEMBERS RAM, and an abort request reads the word at its pick and carries it on ``rep_ranks``.
Every other kind carries zero there.

12.5 Replicator
---------------

The mask copy adds ``rep_wr_parent2_port``, ``rep_wr_parent2_en`` and ``rep_wr_alt`` (4 x PORTS).
A partial goes to the second parent port when ``rep_link`` is set and the second parent port is enabled, and to the parent port otherwise, and its item carries ``work_link_gen`` from ``rep_link_gen``.

The replicator keeps its own copy of the port bits, a 256 x PORTS RAM written by ``pbit_wr_*`` and read with the mask copy when a request is taken.
A write in the cycle of the read is forwarded, because the RAM returns the old word.
The items of a port p whose alt(p) is enabled are placed as listed in the following table.

=============  ================  ================
Kind           Port bit clear    Port bit set
=============  ================  ================
Result         p                 alt(p)
Abort          p                 alt(p)
Replay         p and alt(p)      p and alt(p)
=============  ================  ================

Partial, status and group items are not moved.
A partial on the second parent port is voided, dropped and passed as one on the parent port is (9.1), because LOAD keeps members and children off both parent ports.
LOAD leaves port p with its one child engine and alt(p) without members, so an item moves whole onto a port that has no item of its own.
The move is an OR of each source port's item into the port that its ALT_PORTS field names, formed in the stage cycle from the mask word and the port bits, without a register stage of its own.
The ports that owe a copy are taken from the moved items, so a replay on two ports waits for two copies.
An item already in a port's queue stays there when the bit changes, because the move is made once, when the request is read.

An abort item for a port p whose alt(p) is enabled carries ``work_held`` when the child engine of p is in ``rep_ranks``, and the flag moves with the item.
Every other item carries it clear, so a tree without second ports sends the packets of release 1.4.
Each work port keeps the flag beside the item's masks in its mask RAM.

A busy item served on a port q that is the enabled alt(p) of its group goes to the members of p as well, because a refused packet of p's child engine may have come in on q.
Status items are unchanged.

12.6 Egress
-----------

The job queue carries the held flag and the link generation of each job, and the sender forms an 83-bit header, where it formed 80 bits before.
A partial carries ``work_link_gen`` in header bits 82:81, and an abort NACK to a child carries ``work_held`` in bit 80.
Every other packet, and every reply from the reply queue or the copy FIFO, carries zero in both.
A partial on either uplink, whatever its link generation, is dropped or removed by the rule of 9.3.

An abort item with the held flag on a port with both members and children takes two intake cycles, as a result does, so that the members' NACKs leave first without the flag and the children's NACKs follow with it.
LOAD gives the flag only to ports that carry one child engine and no member, so the split is not reached in the engine.

Each egress keeps a FIFO of two acknowledgement copies beside its reply queue, 43 bits an entry.
It pushes a copy when ``dec_valid`` and ``dec_ack_mirror`` are set and ``dec_ack_port`` names this port, whatever ``dec_credited``, and drops the copy when the FIFO is full.
The reply queue of the decided port pushes only when ``dec_ack_moved`` is clear.
The sender takes replies between packets as before, from the reply queue first, because its entries hold ingress credits, and from the copy FIFO when the reply queue is empty.
A copy sends an acknowledgement with the decision's group, chunk, rank, epoch, operator and collective, pulses ``ev_ack_sent`` and returns no credit on ``credit_egress``.

12.7 Top level
--------------

The top level returns the credit of a moved acknowledgement, so ``credit_tracker[p]`` is ``dec_valid && dec_port == p && dec_credited && !(KAY_DEC_REPLIES(...) && !dec_ack_moved)``.

12.8 Statistics
---------------

``kay_stats`` registers ``tog_valid``, ``tog_group`` and ``tog_port`` with its other events and counts a toggle in the uplink_left counter (``KAY_CNT2_UPLINK_LEFT``) of port ``tog_port``, with ``KAY_PORT_COUNTERS2`` raised to 6.
GROUP_TOGGLES is kept by a fifth ``kay_stats_rmw`` of one counter beside GROUP_DONE and GROUP_ABRT, whose presence bit LOAD clears.
The registered toggle also sets the link_toggle interrupt cause.
A LINK command sends no toggle event, so it reaches none of them.
