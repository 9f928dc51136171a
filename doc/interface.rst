Interface specification
=======================

Eauze-CABAC codes H.264 High-profile slice data in CABAC and CAVLC. The
encode path turns macroblock records into slice NAL units and the decode path
turns slice NAL units back into records. Both paths run at the same time and
take their jobs from 16 queues. This document fixes everything that is seen at
the ports, in memory and in the registers. Field positions are also given as
localparams in the RTL include file ``rtl/ez_defs.vh`` and, for software, in
``sw/ez_cabac_regs.h``.

Conventions
-----------

* Bit 0 is the least significant bit of a field or bus.
* Memory is byte addressed and little endian. Byte ``i`` of a 16-byte beat is
  ``data[8i+7:8i]``.
* A bitstream is written byte by byte with the first bit in the most
  significant bit of a byte. Header bits and PCM bytes follow the same rule.
* Every buffer address in a descriptor or a register is 16-byte aligned.
  Lengths are in bytes.
* "Zero" for a field means every bit of it is zero.

Ports
-----

There is one clock and one synchronous, active-low reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 480 MHz
   * - ``aresetn``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axil_*``
     - slave
     - 32-bit data, 12-bit address
     - AXI4-Lite register port (``awaddr``, ``awprot``, ``awvalid``,
       ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``,
       ``bvalid``, ``bready``, ``araddr``, ``arprot``, ``arvalid``,
       ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``)
   * - ``m_axi_*``
     - master
     - 128-bit data, 40-bit address, 4-bit ID
     - AXI4 memory port with all five channels. ``awlen``/``arlen`` 8 bits,
       ``awsize``/``arsize`` always 4, ``awburst``/``arburst`` always INCR,
       ``awcache``/``arcache`` 4'b0011, ``awprot``/``arprot`` 0,
       ``awlock``/``arlock`` 0
   * - ``s_axis_*``
     - slave
     - ``tdata`` 128, ``tid`` 4, ``tlast``
     - Encode records from mode decision. ``tid`` names the queue and
       ``tlast`` is on the last beat of a slice's records
   * - ``m_axis_*``
     - master
     - ``tdata`` 128, ``tid`` 4, ``tlast``
     - Decoded records of stream-sink decode queues. ``tlast`` is on the
       slice trailer beat
   * - ``rate_query_valid``
     - in
     - 1
     - A rate query is presented this cycle
   * - ``rate_query_ctx``
     - in
     - 16 x 10
     - ctxIdx of each lane, lane ``k`` in bits ``[10k+9:10k]``
   * - ``rate_query_bin``
     - in
     - 16
     - Bin value of each lane
   * - ``rate_resp_valid``
     - out
     - 1
     - Answer to the query presented three cycles earlier
   * - ``rate_resp_cost``
     - out
     - 16 x 12
     - Cost of each lane in 1/256 bit, lane ``k`` in ``[12k+11:12k]``
   * - ``rate_resp_queue``, ``rate_resp_mb_addr``
     - out
     - 4, 18
     - Queue and MB address of the snapshot that priced the answer
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

The AXI4 master keeps at least 8 read bursts and 8 write bursts in flight.
Bursts are INCR, at most 16 beats, and never cross a 4 KB boundary. Every
client has its own ID (below), so the data of one client returns in order and
the memory may reorder between IDs. A partial last beat of a write has WSTRB
set only on its valid bytes. A read burst is issued only when the client's
buffer has room for all of it, so ``rready`` is always high. A write burst is
issued only when all of its data is in the client's buffer. The first burst
of a command is issued as soon as one beat of it is buffered and carries the
beats buffered at that time, within the limits above. Every later burst
except the command's last is 16 beats long, or shorter only where it ends at
a 4 KB boundary. ``m_axis`` and ``s_axis`` and the AXI channels follow the
AXI rules: a valid stays high with its payload unchanged until it is taken.

.. list-table:: AXI IDs
   :header-rows: 1

   * - ID
     - Reads
     - Writes
   * - 0
     - Descriptors and the first 1,024 header bits
     - Completion records
   * - 1
     - Encode records from DRAM
     - Encode bitstream
   * - 2
     - Decode bitstream
     - Decode records to DRAM
   * - 3
     - Header bits beyond the first 1,024
     - unused

Rate queries
~~~~~~~~~~~~

The rate query port answers every query with ``rate_resp_valid`` exactly three
cycles after ``rate_query_valid``, and a query can be presented in every
cycle. A lane costs ``-256 * log2(p)`` rounded to the nearest integer, where
``p`` is the probability of the lane's bin value in the context's snapshot
state: ``p = 1 - q`` for the MPS and ``q`` for the LPS, with
``q = 0.5 * (0.01875 / 0.5) ^ (pStateIdx / 63)``. The costs run from 7 (MPS
of state 63) to 1,469 (LPS of state 63). Every ctxIdx from 0 to 1023 is
priced, except 276 (end_of_slice_flag), whose lanes cost 0. While the snapshot comes from an I slice, ctxIdx 11 to 59, which
I slices never use and ITU-T Rec. H.264 gives no initial value for there,
hold states that this specification does not fix, so the cost of a lane
that reads them is not fixed either.

The snapshot bank holds one whole set of encode context states and changes
only as a whole, in one cycle, in two cases:

* After the last bin of each MB of a CABAC encode job has been coded, it
  takes the encode bank. The tag becomes the job's queue and the address of
  the MB after that one.
* Once a CABAC encode job has started and its context initialization has
  completed, in whichever order, it takes the initialized bank. The tag
  becomes the job's queue and the address of the slice's first MB. The
  initialization can run before the engine takes the job, while the slice
  ahead of it drains.

So the tag always names the MB that the snapshot prices. A query presented
in cycle ``t`` is priced from the snapshot bank and tag as they stand after
the clock edge that ends cycle ``t``: a snapshot taken in cycle ``t`` is seen
by that query. From reset until the first snapshot, every context has
pStateIdx 0 and valMPS 0 (every lane but those of ctxIdx 276 costs 256)
and the tag is queue 0, MB 0. CAVLC jobs, decode jobs and failed encode jobs
after their failing MB leave the snapshot bank unchanged. An encode job that
was aborted or replaced before the engine took it leaves the snapshot
unchanged too. The snapshot of the last MB of a slice is tagged with the
address after it, which may be pic_size_in_mbs.

Reset
-----

While ``aresetn`` is low every valid and ready output is low and ``irq`` is
low. In the first cycle after ``aresetn`` rises every port may be used. After
reset every queue is disabled, every register holds its reset value (0 unless
the table says otherwise), and no job is running. Beats offered on ``s_axis``
while every queue is disabled are accepted and dropped up to ``tlast``.
A packet cut by reset is not resumed. The first ``s_axis`` beat after reset is
taken as the first beat of a packet.

Registers
---------

The register file is 4 KB of 32-bit registers. Reads of unmapped addresses
return 0 and writes to them are ignored. Every access completes with OKAY.
Writes honour ``wstrb`` per byte. A write takes effect in the cycle after its
W and AW handshakes have both completed, and its B response follows.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ID
     - RO
     - 0x455A4301
   * - 0x004
     - IRQ_STATUS
     - W1C
     - Bit ``q``: queue ``q`` wrote a completion. Bit ``16+q``: that
       completion's status was not OK. A hardware set in the same cycle as a
       clear wins
   * - 0x008
     - IRQ_ENABLE
     - RW
     - Same bits as IRQ_STATUS
   * - 0x00C
     - ENC_STATUS
     - RO
     - ``[0]`` job running, ``[1]`` lookahead job held, ``[7:4]`` queue of
       the running job, or of the last one while ``[0]`` is 0
   * - 0x010
     - DEC_STATUS
     - RO
     - As ENC_STATUS for the decode path

Queue ``q`` has 64 bytes of registers at ``0x100 + 0x40*q``.

.. list-table:: Queue registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x00
     - CFG
     - RW
     - ``[0]`` enable, ``[1]`` decode queue, ``[2]`` batch class (0 is live),
       ``[3]`` stream (records on s_axis for encode, on m_axis for decode),
       ``[11:8]`` weight in slices per turn (0 counts as 1), ``[31]`` abort
       (write 1, reads 0)
   * - 0x04
     - DESC_BASE_LO
     - RW
     - Descriptor ring address ``[31:0]``, bits ``[3:0]`` ignored
   * - 0x08
     - DESC_BASE_HI
     - RW
     - Descriptor ring address ``[39:32]`` in ``[7:0]``
   * - 0x0C
     - DESC_SIZE
     - RW
     - ``[3:0]`` log2 of the ring's entries, 1 to 12
   * - 0x10
     - DESC_TAIL
     - RW
     - Index of the next slot the host fills, ``[15:0]``
   * - 0x14
     - DESC_HEAD
     - RO
     - Index of the next descriptor the hardware takes
   * - 0x18
     - CPL_BASE_LO
     - RW
     - Completion ring address ``[31:0]``, taken up at the next CPL_BASE_HI
       write
   * - 0x1C
     - CPL_BASE_HI
     - RW
     - Completion ring address ``[39:32]``. A write sets the whole CPL_BASE
       from this value and the last CPL_BASE_LO value
   * - 0x20
     - CPL_SIZE
     - RW
     - ``[3:0]`` log2 of the completion ring's entries, 1 to 12
   * - 0x24
     - CPL_TAIL
     - RO
     - Index of the next completion slot the hardware writes. A completion
       is counted only after its write response, with IRQ_STATUS
   * - 0x28
     - CPL_HEAD
     - RW
     - Index of the next completion the host reads
   * - 0x2C
     - ERR
     - RO, write clears
     - ``[7:0]`` status of the last failed job, ``[25:8]`` its MB address
   * - 0x30
     - DROP_COUNT
     - RO, write clears
     - ``s_axis`` beats dropped by the port filter for this queue
   * - 0x34
     - STATUS
     - RO
     - ``[0]`` enabled, ``[1]`` head descriptor cached, ``[2]`` a job of this
       queue is running, ``[3]`` a job of this queue is the lookahead job

DESC_BASE, DESC_SIZE, CPL_BASE, CPL_SIZE and the direction, class and stream
bits of CFG are written only while the queue is disabled. Writes to them
while it is enabled are ignored. Ring indices count modulo the ring size, and
a ring holds at most its size minus one entries: the descriptor ring is empty
when DESC_HEAD equals DESC_TAIL, and the completion ring is empty when
CPL_HEAD equals CPL_TAIL. Writing DESC_SIZE sets DESC_HEAD and DESC_TAIL to
0, and writing CPL_SIZE sets CPL_HEAD and CPL_TAIL to 0. The host must not
move CPL_HEAD past CPL_TAIL.

A new CPL_BASE takes effect whole at the CPL_BASE_HI write, so the host
writes CPL_BASE_LO and then CPL_BASE_HI, also when the high half is
unchanged. Until then the completion writer keeps the old base. Each of the
two registers reads back the value last written to it. At a CPL_SIZE or
CPL_BASE_HI write, every completion not yet counted in CPL_TAIL goes to the
ring at the new CPL_BASE, from slot 0 after a CPL_SIZE write and from slot
CPL_TAIL after a CPL_BASE_HI write. These are the completions of a disabled
queue's running or lookahead jobs and any record whose write response has not
returned. The host must not write CPL_SIZE while more completions are owed
(jobs picked, up to DESC_HEAD, not yet counted in CPL_TAIL) than the new ring
holds.

Jobs and queues
---------------

One job is one slice. The host writes descriptors into a queue's ring, then
writes DESC_TAIL. The hardware takes descriptors in ring order, runs each as a
job on the queue's engine (encode or decode) and writes exactly one
completion record per picked job into the queue's completion ring, in the
order the queue's jobs were picked.

* Enabling a queue (CFG bit 0 from 0 to 1) fetches its head descriptor and
  header bits into the head cache again, even if they were cached before.
* A queue may have a job picked only while it is enabled, its head
  descriptor is cached, a descriptor is posted, and its unread completions
  plus its picked but uncompleted jobs are fewer than its completion ring
  size minus one.
* Disabling a queue (writing CFG bit 0 as 0) stops new picks at once. Jobs
  already picked run to completion. The queue's head-cache entry and any
  refill in flight are dropped.
* A queue whose direction is changed while it is disabled is not eligible on
  its new engine until every job picked on the other engine (lookahead or
  running) has its completion record written. Completions of the queue then
  stay in pick order.
* Abort (CFG bit 31) disables the queue and ends its running job and its
  lookahead job with status ABORTED. A job that had not started is completed
  as ABORTED without running. Writes already issued for the running job
  complete before its completion record is written. Descriptors not yet
  picked stay in the ring and DESC_HEAD points to the first of them.
* An encode job is running until the engine reports it done, so an abort
  that arrives after its last record beat has passed to the binarizer still
  ends it as ABORTED. Its slice is then coded and written in full, and the
  completion gives mb_count, out_bytes, bins and the estimate of the whole
  slice, with err_mb equal to the slice's last MB. The host must not use the
  output of a job that completed as ABORTED, whatever it holds. Stream-fed
  and DRAM-fed jobs behave alike, and the engine's next job is not affected.
  A decode job whose last MB has been decoded is no longer running, because
  the decode engine has taken its next job, so it completes as without the
  abort.
* Each engine holds one running job and one lookahead job. The lookahead job
  is picked when the running job starts, and its input and header tail are
  fetched behind the running job's at once, whatever the class of either
  queue. The encode engine takes it when the running job is done. The decode
  engine takes it as soon as the running job's last MB has been decoded,
  while that job's records still drain, so the next slice's start-code
  search and context init overlap the drain. A lookahead job whose queue
  is aborted before the engine takes it is never replaced and completes as
  ABORTED without running. Its reads are taken back from the read clients
  as on a replacement and it writes no output. A job of a stream queue is
  handed over marked as aborted instead, so that the engine drains its
  ``s_axis`` packet or sends its ``m_axis`` trailer. An abort that arrives
  while the engine takes the job, or later, ends it after the hand-over
  with the same completion, as for any running job. Dones and completions
  of an engine stay in pick order.
* A job whose descriptor fails its checks, or whose descriptor read or first
  header read (ID 0) fails, completes without running and without any DMA
  transfer beyond the head cache's read of its descriptor and, for encode,
  its first header bits. A refused descriptor completes with DESC_ERR even
  when that header read fails. A stream-fed job that ends so leaves its
  ``s_axis`` packet to the queue's next job.

Scheduling
~~~~~~~~~~

Each engine has its own arbiter over the queues of its direction. Live queues
win strictly over batch queues. Live queues share by round robin, one slice
per turn whatever their weight.

Batch queues share by weighted round robin. Turns go to the eligible batch
queues in ascending queue number, wrapping, starting after the queue that had
the last turn. A turn lasts ``weight`` slices (weight 0 counts as 1) while
the queue stays eligible. A queue that stops being eligible, because its
descriptor ring empties, its completion ring fills or it is disabled, loses
the rest of its turn. Live picks in between neither end a batch turn nor count
in it, and neither does a replaced pick (below). A stream-fed queue is not
eligible while the packet of its picked job is still at the head of the
stream, so its turns last one slice. Three more rules hold:

* The weight is read at the pick that begins a turn. A weight written while
  the queue holds its turn therefore takes effect at the queue's next turn.
* A replaced pick is given back to the turn it was picked in. When it began
  the turn, the turn stays begun with the weight that pick read, even when
  the pick had emptied the ring. The queue's next batch pick then continues
  that turn.
* The shares are exact. While a set of batch queues with weights ``w_i`` all
  stay eligible, every round gives each queue one turn, so over ``N`` whole
  rounds queue ``i`` gets exactly ``N * w_i`` slices (``N`` for weight 0),
  in the order above.

A live queue that becomes eligible while the lookahead job is a batch job
replaces that job, until the engine asks for its next job. The encode engine
asks in the cycle in which its running job is done, and the decode engine as
soon as the running job's last MB has been decoded. From that cycle on the
lookahead job is no longer replaced. A stream-fed encode queue that becomes
eligible because its ``s_axis`` packet reaches the head of the stream can
replace the lookahead job only from the cycle after, so it does not replace it
when the packet reaches the head in the cycle before the ask or later. A
packet that is discarded because its queue was disabled or aborted never makes
that queue eligible, also when the queue is enabled again before the packet
has been discarded. A live lookahead job and one whose
queue is aborted are never replaced, and neither is a job whose ring slot the
host has posted over since the pick (DESC_TAIL equal to the job's index),
because moving DESC_HEAD back would make the full ring read empty, or a job
picked before a DESC_SIZE write or a disable of its queue. Such a job runs
on the engine that picked it, even when its queue has been enabled again
since. On a replacement:

* The read client of the engine's input frees the replaced job's buffer
  space at once. Its write pointer goes back to the end of the running job's
  input, beats of the replaced job still in flight are dropped as they
  return, and the live job's reads are issued at once. A read of the
  replaced job's header tail is ended the same way.
* The replaced descriptor goes back to the head of its queue (DESC_HEAD
  moves back) and the queue's head-cache entry is loaded again from that
  slot, also when the entry had already been refilled with the next
  descriptor. The job's completion slot is released and no weight is
  charged.
* The replaced pick gets no completion. When the job is picked again its
  input and header tail are read again, which is harmless because reads of
  memory have no side effects.
* A stream-fed encode job that is replaced has read nothing from
  ``s_axis``. Its packet stays buffered at the head of the stream for the
  job's next pick.

Every started job gets exactly one completion. A live job of a queue that
becomes eligible before the engine asks (for a stream-fed queue made eligible
by its packet, two cycles before the ask or earlier) waits at most for the
running slice,
or also for the lookahead slice when that job is one of those never replaced
(a live job, or a job whose queue was aborted, disabled or resized or whose
ring was posted full after the pick).
The slice gap bound holds for a next job that was ready (picked, or eligible
to replace the lookahead job) at least one memory round trip before the
running slice's last bin. A job that becomes ready later cannot have its
input in time.

The head cache holds one descriptor per queue. Back-to-back slices of one
queue therefore wait for a refill of the head entry (a descriptor read and a
header read) when a slice is shorter than those two memory round trips.

A stream-fed encode queue is eligible only when the first beat of the next
``s_axis`` packet names it. While any enabled live stream-fed encode queue has
a descriptor posted, the packet at the head of the stream competes as live,
whatever the class of its queue. Packets of different ``tid`` never
interleave on ``s_axis``. A packet at the head of the stream whose queue
cannot be picked (its completion ring full, or no descriptor posted) holds
back every stream-fed queue until that queue can be picked. A producer must
enable a queue before it sends beats for it. Beats whose ``tid`` names a
disabled queue, or a queue that is not a stream-fed encode queue, are
accepted and dropped up to ``tlast`` and counted in the queue's DROP_COUNT.
When a queue is disabled or aborted, the port filter drops the rest of its
packet in flight, the beats of that packet already buffered are discarded,
and so are whole packets of that queue that are buffered but not picked. A
running job whose queue is disabled without an abort while its packet still
arrives therefore completes as ENC_SHORT. Other queues' packets are never
touched.

Ordering where requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - DESC_TAIL write and a pick of the same queue in one cycle
     - The pick sees the old tail. A descriptor made visible by the write is
       picked later. The host must have written the descriptor to memory
       before it writes DESC_TAIL
   * - CPL_HEAD write and a completion of the same queue
     - The eligibility check sees the new CPL_HEAD from the cycle after the
       write. A completion slot is reserved when the job is picked, so a
       completion never waits for the host
   * - CPL_SIZE or CPL_BASE_HI write and a completion record of the same
       queue whose write response has not been counted
     - The record is written again at its slot in the new ring and counted
       after that write's response. Its first write may still land in the
       old ring, and the response of that write, an error included, is
       discarded. A completion counted in the cycle of the register write is
       counted before it, in the old ring
   * - Completion record and the job's data writes
     - The completion record is issued after every write response of the
       job's data has returned. IRQ_STATUS is set after the completion's own
       write response
   * - Completions of the two engines
     - Order between the two engines is free. Completions of one queue are in
       pick order
   * - Enable with the other direction while the old engine still holds
       jobs of the queue
     - The queue is enabled at once but is not eligible on its new engine
       until the cycle after CPL_TAIL counts the last of those jobs
   * - Clients of both engines on ``m_axi``
     - Order between clients is free (round robin on AR and AW). Within a
       client, bursts are issued and complete in order
   * - Stream-fed and DRAM-fed picks on the encode engine
     - A DRAM-fed job may be picked while no ``s_axis`` packet head names an
       eligible stream-fed queue. Otherwise the two compete by class as in
       Scheduling
   * - Abort and a pick of the same queue in one cycle
     - The picked job is aborted too
   * - Abort of the queue of a running encode job in the cycle in which its
       last record beat passes to the binarizer
     - The job completes as ABORTED with its whole slice coded, as for a
       later abort. An abort in an earlier cycle ends it at its last MB
   * - A live queue becoming eligible while the lookahead job is a batch
       job, before the engine asks for its next job
     - The live queue replaces the lookahead job (see Scheduling)
   * - A live queue becoming eligible in the cycle in which the engine asks
       for its next job, with a batch lookahead job
     - The ask wins. The lookahead job is not replaced and is handed over,
       and the live job is picked after it
   * - The packet at the head of the stream making a live stream-fed encode
       queue eligible, or starting to compete as live, in the cycle before the
       encode engine asks for its next job, with a batch lookahead job
     - The ask wins, as in the row above, because the replacement sees the
       head of the stream a cycle late. A packet that reaches the head two
       cycles before the ask or earlier replaces the lookahead job, unless
       that job is one of those never replaced
   * - Abort of the queue of a batch lookahead job in the cycle in which a
       live queue would replace it (for a stream-fed queue made eligible by
       its packet, the cycle after the packet reaches the head)
     - The abort wins. The job is not replaced, DESC_HEAD stays past it,
       its reads are taken back once and it completes as ABORTED after the
       jobs picked before it. The live job is picked when the lookahead is
       free
   * - Abort of the queue of a lookahead job in the cycle in which the engine
       asks for its next job
     - The abort wins as for any lookahead job that the engine has not
       taken (see Jobs and queues)
   * - Abort of the live queue in the cycle in which it would replace the
       lookahead job
     - The live queue is disabled in that cycle, so no replacement is made
       and the lookahead job stays
   * - Replacement in the cycle in which the head cache refills the
       replaced job's queue (refill data or a refill in flight)
     - The replacement wins. The refill is dropped and the entry is loaded
       again from the moved-back DESC_HEAD
   * - Abort of a queue in the cycle in which the head cache refills its
       entry (refill data or a refill in flight)
     - The abort wins. The refill is dropped, and the entry is loaded again
       when the queue is enabled
   * - The engine asking for its next job in the cycle in which the head
       cache refills the lookahead job's queue
     - Both take effect. The lookahead job was copied out of the entry at
       its pick, so the refill only prepares the queue's next pick
   * - Replacement in the cycle in which the engine's running job is
       aborted
     - Both take effect. The running job's input is flushed up to its end
       and the replaced job's buffer space is freed, each once
   * - Replacement and a pick of the replacing live queue
     - The replacement frees the lookahead in that cycle, and the live job
       is picked in a later cycle
   * - CFG weight write and the pick that begins that queue's batch turn
     - The pick uses the weight in effect in its cycle. A write whose
       handshakes complete in the cycle of the pick takes effect at the
       queue's next turn, and one that completes a cycle earlier sets the
       weight of this turn
   * - IRQ_STATUS clear and set of the same bit in one cycle
     - The bit stays set
   * - Writes to DESC_TAIL and CFG abort of the same queue
     - Each takes effect in its own write cycle. A tail written after the
       abort is kept, and the descriptors are picked after the queue is
       enabled again

Descriptor
----------

A descriptor is 64 bytes, aligned to 64 bytes. The table gives bit positions
within the 512-bit little-endian vector.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - entropy
     - 0 CABAC, 1 CAVLC
   * - 3:2
     - slice_type
     - 0 P, 1 B, 2 I
   * - 5:4
     - cabac_init_idc
     - 0 to 2, ignored in I slices and CAVLC slices
   * - 11:6
     - slice_qp
     - SliceQPY bits 5:0. SliceQPY is a 7-bit two's complement value from
       -QpBdOffsetY to 51, with bit 6 in descriptor bit 48
   * - 13:12
     - chroma_array_type
     - ChromaArrayType: 0 (4:0:0, or one colour plane of a picture coded
       with separate_colour_plane_flag 1), 1 (4:2:0), 2 (4:2:2), 3 (4:4:4)
   * - 14
     - transform_8x8_mode_flag
     -
   * - 15
     - direct_8x8_inference_flag
     -
   * - 20:16
     - num_ref_idx_l0_active_minus1
     -
   * - 25:21
     - num_ref_idx_l1_active_minus1
     -
   * - 27:26
     - nal_ref_idc
     - Written to the NAL header (encode)
   * - 28
     - idr
     - nal_unit_type 5 if set, else 1 (encode)
   * - 29
     - zero_byte
     - Write a zero_byte before the start code (encode)
   * - 30
     - field_pic_flag
     - The slice belongs to a field picture (top or bottom field)
   * - 31
     - mbaff_frame_flag
     - MbaffFrameFlag: mb_adaptive_frame_field_flag of the SPS with
       field_pic_flag 0
   * - 41:32
     - pic_width_in_mbs
     - 1 to 512
   * - 44:42
     - bit_depth_luma_minus8
     - 0 to 6
   * - 47:45
     - bit_depth_chroma_minus8
     - 0 to 6. The chroma depth of a slice with chroma_array_type 0 is not
       used, but a value above 6 is still refused
   * - 48
     - slice_qp_sign
     - SliceQPY bit 6
   * - 81:64
     - pic_size_in_mbs
     - PicSizeInMbs of the picture being coded, so a field has half the MB
       rows of its frame
   * - 113:96
     - first_mb_in_slice
     - As in the slice header, so in MB pairs for an MBAFF slice, whose first
       MB is 2 * first_mb_in_slice
   * - 140:128
     - header_bits
     - Encode: slice header length in bits, 1 to 8,191. Decode: bit offset of
       slice_data() in the RBSP, counted from the first bit after the NAL
       header byte
   * - 199:160
     - header_addr
     - Encode: slice header bits in memory
   * - 263:224
     - in_addr
     - Encode from DRAM: records. Decode: the NAL unit
   * - 319:288
     - in_len
     - Bytes at in_addr (records: a multiple of 16)
   * - 359:320
     - out_addr
     - Encode: bitstream. Decode to DRAM: records and trailer
   * - 415:384
     - out_cap
     - Bytes available at out_addr
   * - 447:416
     - user_tag
     - Copied into the completion
   * - others
     - reserved
     - Zero

A descriptor with a field out of range completes with DESC_ERR without
running. The cases are:

* slice_type 3, or pic_width_in_mbs 0 or above 512,
* cabac_init_idc 3 in a CABAC P or B slice,
* a bit depth above 14 (bit_depth_luma_minus8 or bit_depth_chroma_minus8
  above 6), or SliceQPY outside -QpBdOffsetY to 51, where QpBdOffsetY is
  6 * bit_depth_luma_minus8,
* a first MB (first_mb_in_slice, or 2 * first_mb_in_slice in MBAFF) not
  below pic_size_in_mbs,
* header_bits 0 for an encode job, in_len 0 for a decode job or a DRAM-fed
  encode job,
* field_pic_flag and mbaff_frame_flag both set,
* mbaff_frame_flag set with an odd number of MB rows (pic_size_in_mbs not
  a multiple of 2 * pic_width_in_mbs),
* direct_8x8_inference_flag 0 with field_pic_flag or mbaff_frame_flag set,
  because the standard requires it for any stream that is not frames only,
* num_ref_idx_l0_active_minus1 or num_ref_idx_l1_active_minus1 above 15 with
  field_pic_flag 0 (field slices allow up to 31).

Completion record
-----------------

A completion is 32 bytes, aligned to 32 bytes.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 7:0
     - status
     - Status code (below)
   * - 11:8
     - queue
     -
   * - 31:16
     - index
     - Ring slot of the job's descriptor
   * - 49:32
     - mb_count
     - MBs coded (encode) or MBs output (decode)
   * - 81:64
     - err_mb
     - MB address of the failing MB, 0 when the status is OK
   * - 95:82
     - est_bits[45:32]
     - High bits of the slice estimate
   * - 127:96
     - out_bytes
     - Bytes written at out_addr, or sent on m_axis
   * - 159:128
     - est_bits[31:0]
     - Slice estimate in 1/256 bit (encode CABAC), exact coded bits of
       slice_data() and the rbsp_stop_one_bit times 256 (encode CAVLC), 0 for
       decode. A job that stops at a failing MB reports a partial estimate,
       which is not defined. The field is 46 bits and never wraps
       (bits 95:82 hold the rest). A regular bin
       is priced like a rate query lane, from the context state that the
       arithmetic encoder reads for that bin. A terminate bin of 0 costs 2.
       A terminate bin of 1 costs nothing beside the ten flush bits that
       follow it, which carry its information. A bypass
       bin and every slice-data bit that is not a bin count 256: the
       cabac_alignment_one_bits, the pcm alignment bits and PCM samples, and
       ten bits for the flush after each terminate bin of 1 (the last of
       them is the stop bit at the end of the slice)
   * - 191:160
     - bins
     - Bins coded or decoded (CABAC), 0 for CAVLC
   * - 223:192
     - cycles
     - Cycles from the job's first bin to its last bin (CABAC), from its
       first record beat to the end of its slice data (CAVLC encode), 0 for
       CAVLC decode
   * - 255:224
     - user_tag
     - From the descriptor

The estimate never wraps. An MB has at most 49,152 bins and plain bits (768
coefficients of a 4:4:4 MB, each with at most 58 bins at a coeff_abs_level_minus1
of 2^21 - 1, make 44,544, and the rest of the MB stays well below the other
4,608), and no bin costs more than 1,469, so a slice of 2^18 MBs sums to at
most 2^18 * 49,152 * 1,469, about 1.9 * 10^13, which is below 2^45.

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0x00
     - OK
     -
   * - 0x01
     - ABORTED
     - Host abort
   * - 0x02
     - BUS_ERR
     - SLVERR or DECERR on any burst of the job
   * - 0x03
     - DESC_ERR
     - Descriptor field out of range
   * - 0x10
     - ENC_RECORD
     - Invalid record
   * - 0x11
     - ENC_SHORT
     - Records end inside a record, or before the first record
   * - 0x12
     - ENC_OVERFLOW
     - The NAL unit does not fit in out_cap
   * - 0x20
     - DEC_SYNTAX
     - A syntax element outside its range or illegal for the slice, or a zero
       cabac_alignment_one_bit
   * - 0x21
     - DEC_TRUNC
     - The NAL unit ends before its header byte, or the RBSP ends before
       end_of_slice_flag (CABAC) or before the slice's data is complete
       (CAVLC)
   * - 0x22
     - DEC_OVERRUN
     - The slice runs past MB pic_size_in_mbs - 1
   * - 0x23
     - DEC_OUT_OVERFLOW
     - Records do not fit in out_cap
   * - 0x24
     - DEC_START_CODE
     - No start code before the NAL header
   * - 0x25
     - DEC_NAL_HDR
     - forbidden_zero_bit set, or nal_unit_type not 1 or 5

An encode job whose NAL unit does not fit still codes every record of the
slice and drops the bytes past out_cap. Its completion reports ENC_OVERFLOW,
mb_count counts every MB coded and err_mb is the address of the slice's last
MB. A record error after the output has passed out_cap ends the job with
ENC_RECORD at that MB, and out_bytes is out_cap. Any other failing job stops
at the failing MB. Records of the MBs before it have been output, the failing
MB's records never are. The rest of the job's input is discarded and the
engine starts its next job. The other engine never waits.
A decode job whose slice goes on past MB pic_size_in_mbs - 1 (a skip run, or
an end_of_slice_flag of 0 at the last MB) outputs the records of the MBs up
to pic_size_in_mbs - 1 and ends with DEC_OVERRUN and err_mb equal to
pic_size_in_mbs.
The queue's ERR register takes the status and err_mb, and IRQ_STATUS bit
``16+q`` is set with the completion. A completion write answered with SLVERR
or DECERR still counts in CPL_TAIL and sets ERR to BUS_ERR with err_mb 0 and
IRQ_STATUS bit ``16+q``. The record in memory may be lost.

Encode jobs
-----------

An encode job reads the slice header bits from header_addr and the records of
the slice from ``s_axis`` (stream queues, one packet) or from in_addr. It
writes one NAL unit at out_addr: an optional zero_byte, the start code
0x000001, the NAL header byte (forbidden_zero_bit 0, nal_ref_idc, and
nal_unit_type 5 or 1), the header bits, then slice_data() and the
rbsp_slice_trailing_bits. For CABAC, cabac_alignment_one_bits follow the
header up to a byte boundary. Emulation prevention is applied over the whole
NAL unit after its header byte. A CABAC slice ends with end_of_slice_flag
equal to 1 on the last record, the arithmetic coder's flush, and zero bits up
to the byte boundary. No cabac_zero_words are written. out_bytes counts every
byte written, zero_byte and start code included. Bytes of the last beat past
the end are not written.

Records must arrive with consecutive MB addresses starting at the slice's
first MB (first_mb_in_slice, or 2 * first_mb_in_slice in MBAFF), and the last
one must be below pic_size_in_mbs. A record is invalid (ENC_RECORD) if:

* a tagged beat has the wrong tag for its position,
* its MB address is out of sequence (err_mb is the address due there),
* it comes after MB pic_size_in_mbs - 1 (err_mb is pic_size_in_mbs),
* mb_type or sub_mb_type is out of range for the slice type, or mb_skip_flag
  is set in an I slice,
* mb_type is 4 (P_8x8ref0) in a CABAC P slice, which CABAC cannot code,
* transform_size_8x8_flag is set where the syntax does not code it (an inter
  MB with a luma CBP of 0 included),
* in a CABAC slice of ChromaArrayType 0 to 2, an MB with
  transform_size_8x8_flag set has a luma CBP bit set but no category 5 block
  for that 8x8 block, because such an 8x8 block carries no coded_block_flag
  (CAVLC codes it as four empty 4x4 blocks, and 4:4:4 CABAC codes its
  coded_block_flag as 0),
* a block beat names a category or index that the MB type and CBP do not
  allow, repeats or goes back in syntax order, or has a zero significance
  map or bits at or above the category's coefficient count,
* a level is zero, or outside the range of its component's bit depth (see
  4:2:2 and 4:4:4 coding),
* mb_qp_delta is outside -(26 + QpBdOffsetY / 2) to 25 + QpBdOffsetY / 2,
  which is -26 to 25 at 8 bits,
* a PCM sample is not below 2^BitDepth of its component,
* a ref_idx that the syntax codes is above the MB's range (see Interlaced
  coding),
* mb_field_decoding_flag is set outside an MBAFF slice,
* in MBAFF, the bottom MB's mb_field_decoding_flag differs from the top
  MB's, or both MBs of a pair are skipped and the flag is not the inferred
  one (the error is at the bottom MB in both cases),
* in MBAFF, the slice's records end after a top MB (the error is at the top
  MB),
* a PCM MB has the wrong beat count for its format (this is framing, see
  ENC_SHORT).

Fields that the syntax does not code are ignored by the encoder, except
mb_type and mb_qp_delta. Their rules above hold on every MB, so a skipped MB
whose mb_type is out of range for the slice type, or is 4 in a CABAC P
slice, and an MB that codes no mb_qp_delta but carries one outside its range,
are invalid records.

Decode jobs
-----------

A decode job reads in_len bytes at in_addr. They hold one NAL unit: zero
bytes, the start code 0x000001, the NAL header byte and the EBSP. A byte
other than zero before the start code is DEC_START_CODE. The decoder
removes emulation prevention bytes, skips header_bits bits of the RBSP and
decodes slice_data() with the descriptor's parameters. For CABAC the
cabac_alignment_one_bits up to the next byte boundary must be ones. A CABAC
slice ends at end_of_slice_flag equal to 1, and what follows in the NAL unit
is not read. A CAVLC slice ends when no more MB data is present before the
rbsp_slice_trailing_bits.

Every decoded element must lie in the range that ITU-T Rec. H.264 gives it
(ref_idx within the MB's range of its list, mb_qp_delta from
-(26 + QpBdOffsetY / 2) to 25 + QpBdOffsetY / 2, levels within the range of
their component's bit depth). In a CAVLC MBAFF slice, slice data that ends after
a top MB (the RBSP has no more data where a bottom MB must follow) is
DEC_SYNTAX at the bottom MB. An mvd component must also fit the record's 16-bit
field, from -32768 to 32767. An element outside its range ends the job with
DEC_SYNTAX at its MB, and so does an Exp-Golomb code with more than 31
leading zeros, mb_skip_run included.

In CAVLC a code that no entry of its table starts with (a coeff_token,
total_zeros or run_before) is refused at the first bit that no entry
continues, and a level_prefix above 19 + bit_depth_minus8 of the block's
component is refused at its last zero bit, because no suffix brings such a
level into range. A refused code or out-of-range element whose bits all lie
before the rbsp_stop_one_bit is DEC_SYNTAX. One that would need the stop bit
or bits after it is DEC_TRUNC.

Each decoded MB is emitted as one record, in MB address order, only after all
of it has been decoded. In MBAFF the record of a skipped top MB is held until
the pair's mb_field_decoding_flag is known (after the bottom MB's
mb_skip_flag, and its mb_field_decoding_flag when coded) and carries that
flag. If the job fails in the bottom MB of such a pair, the held top record is
dropped and err_mb is the top MB's address, so the records output are exactly
those of the MBs below err_mb, and mb_count counts them. This holds for every
failure in the bottom MB, DEC_OUT_OVERFLOW included. A held top record is
checked against out_cap together with its bottom MB's record, so when the
pair's records do not fit the held top record is dropped even if it would fit
alone, and a bottom MB that fails for another reason reports that status
whatever out_cap is. After the last record the engine emits the trailer
beat with ``tlast`` (stream queues) or writes it after the records
(DRAM queues). Every job handed to the engine emits a trailer, an aborted
or failed one too. A DRAM decode job whose out_cap is below 16 writes nothing
and completes as DEC_OUT_OVERFLOW with out_bytes 0. A job completed without
running (a descriptor error, a failed descriptor read, or an abort of a DRAM
queue before the engine took the job) emits none.

Records
-------

A record describes one macroblock at syntax level, as 128-bit beats in this
order:

1. the MB header beat,
2. the intra beat (I_NxN only), or the inter beat (every inter MB that is not
   skipped and not B_Direct_16x16),
3. MVD beats (inter MBs with motion vector differences),
4. for I_PCM, the PCM beats of the slice's format (below), and nothing else,
5. for every residual block with at least one nonzero coefficient, in syntax
   order, a block beat and then its level beats.

Every record has exactly one valid encoding. A field that the syntax does not
code for the MB is zero, and decoded records always follow this rule. A
skipped MB (``mb_skip_flag`` 1) is a header beat alone. Beats that carry a tag
have it in ``[127:124]``.

.. list-table:: MB header beat (tag 1)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 17:0
     - mb_addr
     - CurrMbAddr
   * - 23:18
     - mb_type
     - The mb_type value as coded for the slice type (I 0 to 25, P 0 to 30,
       B 0 to 48)
   * - 24
     - mb_skip_flag
     -
   * - 25
     - transform_size_8x8_flag
     - Zero when not coded
   * - 31:26
     - coded_block_pattern
     - Luma in ``[29:26]``, chroma in ``[31:30]``. Zero for I_16x16 (whose
       pattern is in mb_type), I_PCM and skipped MBs. Chroma is zero in 4:0:0
       and 4:4:4. Chroma 3 is forbidden, and the encoder's output for it is
       undefined
   * - 38:32
     - mb_qp_delta
     - Two's complement, zero when not coded
   * - 40:39
     - intra_chroma_pred_mode
     - Zero for inter MBs, I_PCM, 4:0:0 and 4:4:4
   * - 47:41
     - pcm_alignment_bits
     - I_PCM only. The pcm_alignment_zero_bit values as coded, the first in
       bit 47. Bits past the coded count are zero. The encoder writes the
       first ``n`` of them, where ``n`` brings the bitstream to a byte
       boundary
   * - 53:48
     - block_count
     - Number of block beats in the record
   * - 54
     - mb_field_decoding_flag
     - MBAFF only, zero otherwise. The flag in force for the MB's pair, so both
       records of a pair carry the same value. For a pair whose two MBs are
       skipped it is the inferred value
   * - 127:124
     - tag
     - 1

.. list-table:: Intra beat (tag 2)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 4i+3
     - prev_intra_pred_mode_flag
     - Of 4x4 block ``i`` (0 to 15) or 8x8 block ``i`` (0 to 3)
   * - 4i+2:4i
     - rem_intra_pred_mode
     - Zero when the flag is 1
   * - 127:124
     - tag
     - 2

.. list-table:: Inter beat (tag 3)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 4i+3:4i
     - sub_mb_type[i]
     - P_8x8, P_8x8ref0 and B_8x8 only
   * - 16+5i+4:16+5i
     - ref_idx_l0[i]
     - Partition ``i`` (mbPartIdx, or the 8x8 index for sub-MB types)
   * - 36+5i+4:36+5i
     - ref_idx_l1[i]
     -
   * - 127:124
     - tag
     - 3

MVD beats carry four pairs each, pair ``k`` with mvd x in ``[32k+15:32k]``
and mvd y in ``[32k+31:32k+16]``, both two's complement. The pairs follow the
syntax order of mb_pred() or sub_mb_pred(): every mvd_l0, then every mvd_l1.
A record has ``ceil(pairs/4)`` MVD beats and unused pairs are zero.

.. list-table:: Block beat (tag 4)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 63:0
     - significance
     - Bit ``i`` set when coefficient ``i`` in scan order is nonzero, ``i``
       below the category's coefficient count (16, 15, 16, 4 in 4:2:0 or 8
       in 4:2:2, 15 and 64 for categories 0 to 5, and 16, 15, 16 and 64 for
       the DC, AC, 4x4 and 8x8 categories of Cb and Cr)
   * - 67:64
     - category
     - ctxBlockCat: 0 Intra16x16DC, 1 Intra16x16AC, 2 luma 4x4, 3 chroma DC,
       4 chroma AC, 5 luma 8x8, and in 4:4:4 6 to 9 for Cb and 10 to 13 for
       Cr (Intra16x16DC, Intra16x16AC, 4x4, 8x8)
   * - 71:68
     - index
     - luma4x4BlkIdx or luma8x8BlkIdx, also for the Cb and Cr categories,
       iCbCr for chroma DC, ``NumC4x4 * iCbCr + chroma4x4BlkIdx`` for chroma AC
       (NumC4x4 is 4 in 4:2:0 and 8 in 4:2:2), 0 for the DC categories
   * - 127:124
     - tag
     - 4

Level beats follow the block beat. Level ``j`` is the ``j``-th nonzero
coefficient in ascending scan order. In a narrow record, ``ceil(n/8)`` level
beats hold ``n`` levels as 16-bit two's complement values, level ``j`` in
``[16(j%8)+15:16(j%8)]`` of beat ``j/8``. In a wide record, ``ceil(n/4)``
level beats hold them as 32-bit two's complement values, level ``j`` in
``[32(j%4)+31:32(j%4)]`` of beat ``j/4``. Unused lanes are zero. Block beats
follow the order of residual(): Intra16x16DC, then luma blocks by index,
then in 4:2:0 and 4:2:2 chroma DC Cb and Cr and chroma AC Cb 0 to
NumC4x4 - 1 and Cr 0 to NumC4x4 - 1, and in 4:4:4 the Cb blocks (category 6,
then 7, 8 or 9 by index) and then the Cr blocks (10, then 11, 12 or 13). An
8x8 block in a CAVLC slice is carried as one 8x8 block in 8x8 scan order,
the same as in CABAC.

PCM beats carry pcm_sample_luma[0..255] and then pcm_sample_chroma (Cb, then
Cr). In a narrow record sample ``s`` is in byte ``s%16`` of PCM beat
``s/16``. In a wide record it is a zero-extended 16-bit value in
``[16(s%8)+15:16(s%8)]`` of PCM beat ``s/8``.

.. list-table:: PCM beats
   :header-rows: 1

   * - chroma_array_type
     - Narrow
     - Wide
   * - 0
     - 16
     - 32
   * - 1
     - 24
     - 48
   * - 2
     - 32
     - 64
   * - 3
     - 48
     - 96

A record is narrow when both bit depths of the slice are 8 (only the luma
depth counts in 4:0:0) and wide otherwise, and every record of a slice has
the same width. The largest record is 256 beats, a wide 4:4:4 I_16x16 MB with
every block full, and 154 beats in a narrow one.

.. list-table:: Decode slice trailer beat (tag 15)
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - status
   * - 25:8
     - mb_count
   * - 43:26
     - err_mb
   * - 47:44
     - queue
   * - 63:48
     - index
   * - 127:124
     - tag, 15

Stream sink queues send each job's records and trailer as one ``m_axis``
packet with ``tid`` equal to the queue.

Interlaced coding
-----------------

Both paths code field pictures (field_pic_flag 1) and MBAFF frames
(mbaff_frame_flag 1) in CABAC and CAVLC, following ITU-T Rec. H.264. A field
MB is every MB of a field picture and every MB of an MBAFF frame whose pair
has mb_field_decoding_flag 1. A field picture uses the neighbor rules of a
progressive frame over its own MB grid. In an MBAFF frame the MBs of a slice
come in pairs, top MB ``2p`` and bottom MB ``2p+1``, and a slice holds whole
pairs. The coding differs from a progressive frame as follows.

* mb_field_decoding_flag is coded (ctxIdx 70 to 72 in CABAC, u(1) in CAVLC)
  for the top MB when it is not skipped, else for the bottom MB when that is
  not skipped. When both MBs are skipped the flag is inferred: the left pair's
  flag if that pair is in the slice, else the flag of the pair above if in the
  slice, else 0. Its ctxIdxInc counts the left pair and the pair above, each
  1 when it is in the slice and a field pair.
* A CABAC MBAFF slice codes end_of_slice_flag after bottom MBs only.
* Every mb_skip_flag coded before the pair's flag is known (the top MB's, and
  the bottom MB's after a skipped top) takes its ctxIdxInc with the pair
  treated as having the inferred flag. Every later element of the pair uses
  the pair's flag.
* A field MB codes its significance maps with the field ctxIdxOffsets (277
  and 338, and 436 and 451 for 8x8 blocks) and the field column of the 8x8
  significance ctxIdxInc table. Levels arrive in the scan order of the MB,
  so the field scan is the producer's business.
* ref_idx_lX is present when num_ref_idx_lX_active_minus1 is above 0 or the
  MB is a field MB of an MBAFF frame, because the standard infers the flag
  equal to field_pic_flag outside MBAFF. A field picture with one active
  reference therefore codes no ref_idx. The MB's range is 0 to
  num_ref_idx_lX_active_minus1, or 0 to 2 * num_ref_idx_lX_active_minus1 + 1
  for a field MB of an MBAFF frame, and CAVLC codes te() over that range.
* In an MBAFF frame the neighbors A and B of an MB, of each 4x4 and 8x8 luma
  block and of each chroma block are those of the standard's neighbor
  locations in MBAFF frames (its Table 6-4). The vertical absMvdComp of a
  neighbor is doubled when the current MB is a frame MB and the neighbor a
  field MB, and halved in the opposite case. A frame MB takes a field
  neighbor's refIdxZeroFlag from ref_idx above 1.

The ref_idx fields of the inter beat are 5 bits and hold 0 to 31.

4:2:2 and 4:4:4 coding
----------------------

The record format, the descriptor and the rules below cover ChromaArrayType 0
to 3 and bit depths from 8 to 14, following ITU-T Rec. H.264 for the High 10,
High 4:2:2 and High 4:4:4 Predictive profiles. A picture coded with
separate_colour_plane_flag 1 is sent as one job of chroma_array_type 0 for
each slice of each colour plane, because each plane uses the 4:0:0 syntax.
The transform bypass of lossless coding changes no syntax element.

Coding differs from 8-bit 4:2:0 as follows, in both entropy modes unless
stated.

* Every context from 0 to 1023 is initialized for a CABAC slice, with
  SliceQPY clipped to 0 to 51.
* A level lies within -2^(7+BitDepth) to 2^(7+BitDepth) - 1, with BitDepth
  the luma depth for categories 0, 1, 2 and 5 and the chroma depth for the
  others, so coeff_abs_level_minus1 reaches 2^21 - 1 at 14 bits.
* mb_qp_delta lies within -(26 + QpBdOffsetY / 2) to 25 + QpBdOffsetY / 2.
* Each PCM sample is coded with the bit depth of its component.
* In 4:2:2 each chroma DC block has 8 coefficients. CABAC takes its
  significant_coeff_flag and last_significant_coeff_flag ctxIdxInc as
  Min(i / 2, 2) for coefficient ``i``, and CAVLC codes its coeff_token with
  nC equal to -2 and total_zeros from the table for 8 coefficients. Each
  component has 8 chroma AC blocks, whose neighbors are found in a chroma MB
  16 samples high.
* In 4:4:4 the Cb and Cr blocks are coded as luma blocks, under
  CodedBlockPatternLuma and transform_size_8x8_flag, with categories 6 to 13
  and their own ctxIdxOffsets (ctxIdx 460 to 1011). No intra_chroma_pred_mode
  and no chroma part of coded_block_pattern is coded, and CAVLC maps
  coded_block_pattern as for 4:0:0. CAVLC takes nC of a Cb or Cr block from
  the blocks of its own component.
* CABAC codes coded_block_flag of 8x8 blocks (categories 5, 9 and 13,
  ctxIdx 1012 to 1023) in 4:4:4 only. A neighboring 8x8 block counts for its
  ctxIdxInc only when its MB used the 8x8 transform with the block's CBP bit
  set. The 4x4 coded_block_flag that an 8x8-transform MB leaves to its
  neighbors is its coded 8x8 flag in 4:4:4 and its CBP bit otherwise.
* In an MBAFF frame the chroma rows of 4:2:2 and 4:4:4 MBs take their
  neighbors A as luma rows do, because MbHeightC is 16.

Performance
-----------

Throughput is counted at the ports and the slice gap at the coders, per
slice, in clock cycles.

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted from
     - Counted to
   * - Encode bins per cycle
     - the cycle in which the job's first record beat is taken (``s_axis``,
       or the first R beat on ID 1)
     - the cycle in which the W beat with the job's last bitstream byte is
       taken
   * - Decode bins per cycle
     - the cycle in which the first R beat of the job's bitstream (ID 2) is
       taken
     - the cycle in which the job's last record beat is taken (the trailer
       on ``m_axis``, or the last W beat on ID 2)
   * - Slice gap
     - the last bin or syntax element of one slice at the engine's coder
     - the first bin or syntax element of the next slice on the same engine,
       when the two slices belong to different queues
   * - First output
     - the job's first input beat, as for its throughput
     - the job's first output beat (``m_axis``, or the first W beat of its
       output)

The coders are the arithmetic encoder, the CAVLC encoder's packer, the
arithmetic decoder and the CAVLC decoder. The architecture note names the
handshake counted at each. The first output is reported with no target. It
holds the coding of the slice's first MB, which the throughput count
already holds.

The lookahead reads a slice's input while the slice before it is still being
coded, so a slice's throughput count starts at the later of its first input
beat and the cycle after the last output beat of the slice before it on the
same path. Every cycle of a run of back-to-back slices is then counted
exactly once, and a run's cycles are the sum of its slices' cycles. The
figures are defined for runs whose slices use one output port (all to
memory, or all to ``m_axis``), and a count never starts before the
DESC_TAIL write that posted the job.

The slice gap target of 100 cycles holds for a next job that was ready
(picked, or eligible to replace the lookahead job) at least one memory round
trip before the running slice's last bin. A job that becomes ready later
cannot have its input in time.

The bins of a slice are those of the CABAC syntax of its slice data, regular,
bypass and terminate, as the reference model counts them. The targets hold
with 10% random stall on the output port (``m_axis`` ready, or W ready for
the bitstream).
