Architecture
============

Eauze-CABAC is the entropy stage of a transcoding chip. An encode path turns
macroblock records into slice NAL units and a decode path turns slice NAL
units back into records. Both run at once from one 480 MHz clock, each taking
jobs (one slice each) from a scheduler that serves 16 descriptor queues.
Every slice starts from its descriptor alone, so slices of different streams
interleave freely. The ports, registers and memory formats are in the
interface specification. This note covers the units and what passes between
them.

Block diagram
-------------

::

                 s_axil                          irq
                   |                              ^
            +------v------------------------------+-----+
            | ez_sched: registers, 16 queues, head      |
            | cache, arbiters, lookahead, completions   |
            +--+---------------+-------------+-------+--+
               | enc job, hdr  | sx head     | dec job
   s_axis +----v-----+   +-----+-----+  +----v---------+
   ------>|ez_axis_in|-->| ez_enc_rec|  | ez_dec_front |<---+
          | filter,  |   | checks,   |  | start code,  |    |
          | buffer   |   | control   |  | EP removal   |    |
          +----------+   +-----+-----+  +----+---------+    |
                               |             | RBSP words   |
                         +-----v-----+  +----v---------+    |
           ez_nbr_store<-| ez_enc_bin|  | ez_dec_cabac |->ez_nbr_store
                         | bundles   |  | two-bin BAD  |    |
                         +-----+-----+  +----+---------+    |
                               |             | MB beats     |
                         +-----v-----+  +----v---------+    |
            ez_ctx_mem<->| ez_enc_bae|  | ez_dec_rec   |--> m_axis
                         +-----+-----+  +----+---------+    |
                               | tokens      |              |
                         +-----v-----+       |              |
                         | ez_packer |       |              |
                         +-----+-----+       |              |
                               |             |              |
            +------------------v-------------v--------------+--+
            | ez_dma: AXI4 master, 4 read and 3 write clients   |--> m_axi
            +---------------------------------------------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ez_sched
     - AXI4-Lite registers, descriptor and completion rings, head cache of
       every enabled queue's descriptor and first 1,024 header bits, one
       arbiter per engine with a one-job lookahead, input prefetch commands,
       completions, interrupt
   * - ez_axis_in
     - ``s_axis`` port filter, 4 KB record buffer, head-of-stream ``tid``
   * - ez_dma
     - AXI4 master, 4 read clients and 3 write clients, 4 KB buffers for
       the streaming clients, at least 8 bursts in flight each way
   * - ez_enc_rec
     - Encode job control, record checks, MB and block beats to the
       binarizer
   * - ez_enc_bin
     - Binarization and context selection of every syntax element, bin
       bundles
   * - ez_nbr_store
     - Left pair registers and a top-row line buffer of 512 columns, each
       entry holding two MB bottom edges and a pair flag, one instance per
       path
   * - ez_ctx_mem
     - Encode, snapshot and decode banks of 1024 contexts, init engine at 32
       contexts per cycle
   * - ez_enc_bae
     - Arithmetic encoder, two regular bins and a bypass group per cycle
   * - ez_packer
     - NAL header, header bits, slice data, emulation prevention, trailing
       bits, 128-bit words
   * - ez_dec_front
     - Start-code search, NAL header check, emulation prevention removal,
       header skip, 32-bit RBSP words
   * - ez_dec_cabac
     - Decode job control, two-bin arithmetic decoder and syntax parser. The
       parser hands inter prediction (sub_mb_type, ref_idx, mvd) and each
       MB's residual to units of their own, which decode from context windows
       so that their bins pair
   * - ez_dec_rec
     - MB buffer, record and trailer output to ``m_axis`` or DMA
   * - ez_cavlc_enc
     - CAVLC slice data from the same record beats as the binarizer, coded
       tokens to the packer. The walker codes one coefficient a cycle and
       gathers a block's run_before string one stage behind the walk
   * - ez_cavlc_dec
     - CAVLC slice data parser beside the CABAC parser in the decode engine,
       record beats to the record emitter. Its residual unit takes the MB's
       blocks in order and keeps each 4x4 block's levels in a shift register
       in ascending scan order, which the beat stage reads at fixed entries
   * - ez_rate_est
     - Bit cost table, 16-lane query port over the snapshot bank, slice
       estimate from the bins the arithmetic encoder codes

CABAC parser
------------

The decoder's parser (``ez_dec_parse``) reads the MB header itself and hands
inter prediction to ``ez_dec_inter`` and the residual to ``ez_dec_mb_resid``.
The parser and the inter unit drive the arithmetic decoder from registers.
Their request names the kind, the context or window slot of the first bin and
of both second-bin candidates, the pair enables and the bypass flags, and none
of it is decoded from a state register in the cycle it is used. The one
exception is the I_PCM alignment request, whose length and valid follow the
engine's bit phase in the same cycle.

We keep the sequence of each unit in a combinational step module
(``ez_dec_parse_step``, ``ez_dec_inter_step``). One copy of the step takes the
real bins and updates the unit's registers. Seven more copies take the
outcomes of the current request as constants and each forms the request that
would follow:

- no bin
- a first bin of 0 or of 1 alone
- a pair, with each of the four values of its two bins

All eight copies of each unit are one generate loop in ``ez_dec_parse_next``
or ``ez_dec_inter_next``, and the decoded bins only select one of the seven
candidates into the request registers. Element boundaries, neighbor-based
ctxIdxInc and reads of the context bank all happen in the copies, a cycle
before the request is made.
Registers also select the unit that drives the engine, which is the parser,
the inter unit or the residual unit. The residual unit still forms its
request from its own state in the cycle it is used.

The errors of the residual and inter units are left out of the candidates.
They come from the bins of those units and only move the parser from
P_RESID or P_INTER to P_HALT, and a request of either unit is held back
while the parser is halted.

The pairs are those of the engine interface:

- mb_skip_flag with the first mb_type bin
- a later mb_type prefix bin, a sub_mb_type bin or a ref_idx bin with the next
- an mvd prefix bin with the next prefix bin, the first suffix bin or the
  sign
- two bypass bins of an mvd suffix and sign

The skip and later prefix contexts sit in a six-entry window
(``ez_dec_type_window``) and the inter contexts in a 32-entry window. Each
slot of a window reads one fixed context of the bank when the window is
loaded, with the two pending writes forwarded, so no request indexes the
1024-entry bank. The arithmetic decoder works on the selected requester's
states even in cycles when it has no valid request, so the inter window
follows the bank in every idle cycle and the residual window reads as zero
until its first load. Those bins are never taken, but an unloaded window
would carry unknown values into the next request in gate-level simulation.

The inter unit and the binarizer's inter unit (``ez_bin_inter``) share three
modules. ``ez_inter_part_blocks`` gives the first 4x4 block and the block
mask of each partition and sub-macroblock partition. ``ez_inter_plan`` gives the partition shapes, the list use of each
partition and sub-macroblock, ref_idx above 0 in each 8x8 block and the
ref_idx and mvd elements the MB codes. ``ez_mvd_ctx_inc`` gives the sum of
absMvdComp of the left and top 4x4 blocks and the ctxIdxInc of the first mvd
prefix bin.

Encode pipeline
---------------

The binarizer's MB, residual and inter units write up to four bin entries a
cycle. Their lanes pass one skid buffer on the way to the 16-entry bin
queue, so the queue's room reaches the writers as a register and not
through their lane logic. The writers work out their counts late in the
cycle, so the buffer takes their lanes in every cycle, with a count of zero
where they write none. Only while the MB unit sends special bundles (I_PCM
align and samples, or the fail bundle) does it take nothing, and a special
bundle is sent only when the buffer is empty, which keeps it behind the
lanes written before it. The significance map of a block beat is counted as
the beat enters the binarizer, a cycle before the residual unit needs the
count. The residual unit keeps levels as sign and magnitude less one, and
holds the current and next level with their prefix and item counts in
registers.

In an MBAFF slice the MB unit takes the pair's mb_field_decoding_flag from
the top record. It asks the neighbor store for the inferred interpretation
for the skip flags coded before the pair's flag, codes
mb_field_decoding_flag in the lane after mb_skip_flag (alone in I slices),
and asks again with the pair's flag when the two differ, which costs a few
cycles in such a pair.

The arithmetic encoder is one pipeline that moves as a whole on ``adv``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Stage
     - Work
   * - Input
     - Skid buffer on the bundle port
   * - 1, contexts
     - Bank read with forwarding of the writes in flight, update and write
       back. transIdxLPS comes from ``ez_trans_lps_rom``, which is also read
       for both indexes that bin 0 can leave, so a bin 1 of the same context
       does not wait for bin 0's update.
   * - 2, rangeTabLPS
     - rangeTabLPS and the renormalized LPS range of all four quadrants,
       registered in the table stage
   * - Table stage
     - For each quadrant q0 of the range: the base 256 + 64 q0 - rLPS of
       bin 0, bin 1 coded in full after an LPS on bin 0, and for each of the
       three 32-wide blocks that bin 0's MPS range can fall in, bin 1's
       quadrant and the constant from which its range follows
   * - 3, range loop
     - Adds the low six bits of ``range_reg`` to the constants of every
       quadrant and chooses the block and then the quadrant, so the loop is
       one short add followed by selects
   * - 4 to 8, low
     - Addends, bypass product, carry-save sum and the low register
   * - 9 and 10, carry
     - Outstanding bits and tokens, then the output skid buffer

The packer takes tokens through a skid buffer, so both encoders see a
registered ready. Bit tokens are left-aligned as they enter it, and run
tokens bring their length compares. A chunk is taken whenever the
accumulator holds less than a word or emulation prevention takes the word,
so the take never waits for the chunk's length. Every chunk reaches the
accumulator left-aligned and is shifted by the fill, which is known early,
and not by its own length.

Jobs and lookahead
------------------

The scheduler keeps the head descriptor and the first 1,024 header bits of
every enabled queue in a head cache, refilled when the tail moves or the head
is taken. When an engine starts job N, its arbiter picks job N+1 from the
cache and issues the DMA read of its input at once, so N+1's records or
bitstream are queued behind N's in the client buffer, with the client's
``last`` flag as the boundary. The encode engine takes the next job from
``enc_job_valid`` once the last one is done. The decode engine takes it as
soon as the parser has handed the running job's trailer to the record
emitter, which keeps the finished job's status until its last record beat
has left, so its done and completion still come in order. A lookahead job that
is aborted before it starts is handed to the engine with the abort bit set,
and the engine drains its input up to the boundary and reports ABORTED. An
aborted lookahead job of a DRAM-fed queue is instead completed by the
scheduler without running, and the read client takes back its reads. The
scheduler issues the output write command when it hands a job to the engine
and writes the completion after the engine's done and the write command's
done have both arrived.

The completion writer keeps every record from its pick until its write
response is counted, in four slots, as many as it has in flight. The
register block holds a CPL_BASE_LO value aside until the CPL_BASE_HI write,
which sets the whole base, so the writer never forms an address from two
bases. A CPL_BASE_HI or CPL_SIZE write marks the queue's records whose address is already formed
as stale. A stale record's response is dropped, and the record is written
again at its slot in the new ring. Records owed a write go oldest first, and
no new record is taken while any is stale or owed, so a queue's records are
still counted in pick order.

The encode bank is loaded for the next job before that job is taken. Once
the arithmetic encoder has written back the last contexts of a CABAC slice,
the record reader starts the context init for the picked job
(``enc_look_valid``) while the slice's last tokens still drain through the
packer. This matters most for a slice that ends in an I_PCM MB. Its raw
tokens fill the arithmetic encoder's pipeline, about 16 of them, and the
packer takes each in 4 cycles, so the init of 34 cycles would otherwise come
after some 64 cycles of drain. The picked job can still be replaced, so the
job that is taken reuses the bank only when its init inputs (I slice,
cabac_init_idc, SliceQPY) equal those of the early init, and the bank is
loaded again otherwise.

The lookahead job's input and header tail are read at its pick, whatever
its class. A live queue that becomes eligible before the engine asks for its
next job replaces a batch lookahead job. The replacement reads the class in
the same cycle as the queue's enable, and sees the head of the stream through
a register of its own, a cycle late, so no path runs from the scheduler's
stream-head input to the read clients' rewind within a cycle. The read client
that feeds the
engine (clients 1 to 3 build their data buffer as ``ez_dma_rd_buf``) then
moves its write pointer back to the end of the running job's input, drops the replaced job's
beats still in flight as they return and frees their space at once, so the
live job's reads go out in the next cycles. The replaced descriptor goes
back to DESC_HEAD and its head-cache entry is loaded again from that slot.

Each arbiter keeps the batch turn (queue and
remaining slices) in two registers. A turn starts with the weight the queue
has at its first pick and ends early in any cycle in which the queue is not
eligible as a batch queue. A replacement gives the slice back and restores
the turn, and the turn is not ended in the cycle after, whose registered
eligibility still shows the ring before DESC_HEAD moved back.

CABAC decoder
-------------

The arithmetic decoder (``ez_dec_bad``) decodes up to two bins per request.
The second bin is computed for both values of the first and selected at the
end, and it may be regular or bypass in either order. A second regular bin
is paired only when its state comes from the requester's window or it
follows the first bin's own context. For that shared context the rLPS rows
and LPS successors of both states the first bin can leave are looked up in
parallel, so the bins only select a row.

A request is served from the decode bank only when the requester holds no
window for it. Such a bin decodes alone, from a slot that the engine loads
in the cycle before with the state, its rLPS row and its LPS successor, so
it takes one more cycle. Because a requester holds its request until it is
taken, readiness only checks that the slot was loaded and compares no
context indices, and a bound checker asserts that the slot's context is the
request's. The bank is never read by context index inside the bin loop.

The bit buffer drops the bits a request used one cycle late. The used count
is registered, and at the start of the next cycle the buffer is shifted by
it and the count of valid bits and the bit phase take it off, in parallel
with the request. The bin loop therefore ends at the used count.

The residual block parser keeps the contexts of the block it decodes in a
window of 64 slots, so its bins never read the bank by context index. Slots
0 to 14 hold the significance contexts, 15 to 29 the last contexts, 30 to 39
the level contexts and slot 40 the block's coded_block_flag context. The
slots above 40 read as zero. The slot map of each residual category
(ctxBlockCat 0 to 13, frame and field coding, and the 8x8 coded_block_flag
contexts of 4:4:4) is a table of constant ctxIdx, so a window load is a
choice among 28 groups per slot, with the bank's two
pending writes compared against the chosen ctxIdx. Every window update is
also written back to the bank, which keeps its ctxIdx order.

The residual block parser drives the engine from registers. The request
being decoded has seven outcomes: not taken, taken alone with a first bin
of 0 or 1, or paired with any two bins. For each outcome the next state
and the request that follows it are formed from registers, together with
the window states of that request, and a window slot written in the same
cycle is forwarded by a slot compare. The bins select one outcome. The
states that the bins write are formed in the parser from its registered
request states, for every bin value, and a bound checker compares them
with the arithmetic decoder's.

transIdxLPS is read from ``ez_trans_lps_rom`` for every state a bin can
start from: the first bin's state and both of its successors, the window
states of both second-bin candidates and the bank slot as it loads. The
bins then only select among the looked-up states.

Coder probe points
------------------

The testbench counts the slice gap at the coders through these handshakes.
A job's count starts at the coder's job start.

.. list-table::
   :header-rows: 1

   * - Path
     - Instance
     - One bin or element
     - Job start
   * - CABAC encode
     - ``u_enc_bae`` (``ez_enc_bae``)
     - ``bnd_valid && bnd_ready``, one bundle into the arithmetic encoder
     - ``job_start``
   * - CAVLC encode
     - ``u_cavlc_enc.u_pack`` (``ez_cavlc_enc_pack``)
     - ``cd_valid && cd_ready``, one coded syntax element
     - ``job_start``
   * - CABAC decode
     - ``u_dec_cabac.u_bad`` (``ez_dec_bad``)
     - ``req_valid && req_ready``, one bin or a pair
     - ``flush``
   * - CAVLC decode
     - ``u_dec_cabac.u_cavlc`` (``ez_cavlc_dec``)
     - ``beat_valid && beat_ready``, one record beat to the record emitter
     - ``start`` or ``kill``

Internal interfaces
-------------------

Every stream below uses a valid and ready handshake with the AXI rules.
Field positions are in the include file.

The scheduler takes the reset on two inputs, tied together at the top:
``aresetn`` for its registers and ``port_resetn`` for the readies of its
register port alone. Those readies follow the reset in the same cycle, and
on the second input their path from the port does not pass the buffer tree
that reaches every register of the unit.

DMA read client ``k`` (0 descriptors and header, 1 encode records, 2 decode
bitstream, 3 header tail)::

  rdK_cmd_valid, rdK_cmd_ready, rdK_cmd_addr[39:0], rdK_cmd_len[31:0]
  rdK_valid, rdK_ready, rdK_data[127:0], rdK_last, rdK_bytes[4:0], rdK_err
  rdK_flush

Beats of a command arrive in order. ``rdK_last`` marks the command's last
beat and ``rdK_bytes`` is the number of valid bytes in it (16 on other
beats). ``rdK_err`` on the last beat reports a bus error on any burst of the
command. A one-cycle ``rdK_flush`` discards the rest of the oldest command
whose last beat has not been taken, including beats not yet returned. A
client holds at most two commands. A command has a length of at least 1.

DMA write client ``k`` (0 completions, 1 encode bitstream, 2 decode
records)::

  wrK_cmd_valid, wrK_cmd_ready, wrK_cmd_addr[39:0]
  wrK_valid, wrK_ready, wrK_data[127:0], wrK_last, wrK_bytes[4:0]
  wrK_done_valid, wrK_done_err, wrK_done_bytes[31:0]

A command names the start address. Its data follows on the data channel and
ends with ``wrK_last``, with ``wrK_bytes`` valid bytes (0 to 16) in the last
beat. A last beat with 0 bytes writes nothing. ``wrK_done_valid`` pulses
once per command when every write response of it has returned, with the
byte count and a bus error flag. Bursts are issued when their data is in the
client buffer.

Scheduler to engine::

  enc_job_valid, enc_job_ready, enc_job[EZ_JOB_W-1:0]
  enc_look_valid, enc_abort
  enc_done_valid, enc_done_status[7:0], enc_done_mb_count[17:0],
  enc_done_err_mb[17:0], enc_done_out_bytes[31:0], enc_done_est[31:0],
  enc_done_bins[31:0], enc_done_cycles[31:0]

and the same with ``dec_``, except ``enc_look_valid``, which is high while
``enc_job`` holds the picked job before it is offered. ``enc_abort`` ends
the running job. The done pulse follows the engine's last data beat on its
write client. The scheduler also streams the running encode job's header
bits to the packer (``enc_hdr_valid``, ``enc_hdr_ready``,
``enc_hdr_data[127:0]``, ``enc_hdr_last``) in memory byte order,
``ceil(header_bits/128)`` beats.

Stream input to the encode engine::

  sx_valid, sx_ready, sx_data[127:0], sx_last, sx_cut, sx_active
  sx_head_valid, sx_head_tid[3:0]        (to the scheduler)
  sx_q_enabled[15:0], sx_purge[15:0], sx_purge_keep, sx_drop_inc[15:0]

A beat with ``sx_cut`` set carries no data and ends a packet that the port
filter cut. ``sx_active`` is high while the encode engine is inside a
packet, which is then never purged. The scheduler pulses ``sx_purge`` in
the cycle after a disable or abort, and the stream input counts the queue's
buffered packets in that cycle, so packets that arrive later are never
purged. ``sx_purge_keep`` comes with the pulse when the packet at the head
belongs to a picked job of that queue, which the engine drains itself, and
exempts that packet. ``sx_head_valid`` is high while the
buffer's next beat is the first beat of a packet.

Encode job control (ez_enc_rec) to the rest of the encode path::

  ej_start, ej_job[EZ_JOB_W-1:0]         (pulse and the job, held)
  ej_first_mb[EZ_MB_ADDR_W-1:0]          (address of the slice's first MB)
  ej_ctx_init_start, ej_ctx_init_busy, ej_ctx_free
  ej_snap_hold, ej_snap_load
  pk_done_valid, pk_done_bytes[31:0], pk_done_overflow
  bae_done_valid, bae_done_bins[31:0], bae_done_cycles[31:0]
  est_done_valid, est_done_bits[31:0]
  cv_done_valid, cv_done_bits[31:0], cv_done_cycles[31:0]

Binarizer to arithmetic encoder: ``bnd_valid``, ``bnd_ready``,
``bnd[EZ_BND_W-1:0]``. A bins bundle holds up to two regular or terminate
bins and one group of up to 16 bypass bins, in stream order: the bypass
group sits after ``byp_pos`` of the regular bins. A terminate bin with value
1 makes the encoder flush and then re-initialize, which serves both the end
of the slice and I_PCM. An I_PCM MB sends its terminate bin, one align
bundle with the pcm alignment bits and one raw bundle for each PCM beat of
the record. A raw bundle carries ``EZ_BND_RAW_BYTES`` bytes: 16 for a narrow
beat, and for a wide beat its eight samples of BitDepth bits packed most
significant bit first, which makes BitDepth bytes. A bundle of kind
3 ends a failed job without a flush. Every job ends with exactly one bundle
that has the slice end bit or is of kind 3. The top MB of an MBAFF pair has
no end_of_slice_flag, so its MB end bit can come in a bins bundle that holds
no bin (register count and bypass count 0).

Arithmetic encoder to packer: ``tok_valid``, ``tok_ready``,
``tok[EZ_TOK_W-1:0]``. Bit tokens carry 1 to 32 bits, run tokens carry a
count of equal bits of any length, raw tokens carry 1 to 16 bytes
(``EZ_T_RAW_BYTES``), and an align
token carries the pcm alignment bits. Every job ends with one end token.

Context memory. The banks are flops and each is read as a whole vector
(``enc_state``, ``dec_state``, ``snap_state``, 1024 x 7 bits). The init
engine writes 32 contexts per cycle from a registered row of the m and n
table, so one bank takes 32 cycles and the two banks at most 64 in turn. Each bank has
two write ports (``*_wr_en[1:0]``, ``*_wr_addr0/1``, ``*_wr_data0/1``).
``enc_init_start`` and ``dec_init_start`` request initialization of a bank
for (I slice, cabac_init_idc, SliceQPY). ``*_init_busy`` is high from the
cycle after the request until the bank has been written. The snapshot bank
is a copy of the encode bank and is only ever loaded whole, in one of these
cycles:

* the cycle after ``enc_init_busy`` falls while ``snap_hold`` is low, when
  the tag becomes the running job's queue and the address of the slice's
  first MB, 2 * first_mb_in_slice in MBAFF (``snap_job_queue``,
  ``snap_job_first_mb``, held by the record reader for the whole job),
* the cycle of ``snap_load``, the job start of a job whose bank was loaded
  before it was taken, with the same tag,
* the cycle of ``snap_take`` from the arithmetic encoder, when the tag becomes
  the job's queue and ``snap_take_mb_addr``, the MB after the one just coded.

``snap_hold`` is high while the bank is loaded for a job that has not been
taken, so the snapshot keeps the last slice's states and tag until the next
job that uses the bank starts. The arithmetic encoder writes the encode bank no earlier than two
cycles after the busy flag falls or ``snap_load``, so the first copy holds
the initialized states alone. ``snap_queue`` and ``snap_mb_addr`` give the
tag. The record reader starts no context init for a CAVLC job or a job
handed over already aborted, and such a job leaves an early init and the
hold in place, so neither moves the snapshot.

Arithmetic encoder to rate estimator. The estimator prices each bundle as it
leaves the encoder's context stage (``est_valid``, one cycle per bundle), so
a regular bin is priced from exactly the state that the range stage uses,
forwarded writes of the bundle ahead included::

  est_valid, est_bins[1:0], est_state0[5:0], est_lps0, est_state1[5:0],
  est_lps1, est_flushes[1:0], est_bypass[4:0], est_raw
  est_align_valid, est_align_bits[2:0]

``est_state0/1`` and ``est_lps0/1`` are the pStateIdx read for each of the
``est_bins`` bins and whether the bin is the LPS. A terminate bin is given as
pStateIdx 63, which no regular context reaches, with its value as the LPS
flag, and the estimator prices it by that state. ``est_flushes`` counts the
terminate bins of value 1, ``est_bypass`` the bypass bins and ``est_raw``
marks a PCM sample bundle, which counts its byte count times 8 bits. The number of pcm alignment bits depends on the
bit position, which only the token stream knows. The encoder therefore
tracks the position modulo 8 over the tokens the packer takes and reports
the count with ``est_align_valid`` one cycle after the align token. The
encoder's ``done_valid`` closes the job. The estimator adds each bundle's
cost in a four-stage pipeline, starting from the cabac_alignment_one_bits
that header_bits implies. The encoder's end token leaves at least five
cycles after its last bundle was tapped, so the sum is complete by then and
``est_done_valid`` follows the encoder's done by one cycle. The record
reader completes a CABAC job only after it.

The query port reads the snapshot bank in two stages. A query is registered
at the port, each lane's 7-bit state is selected within its block of 64
contexts in the next cycle, then among the 16 blocks in the third together
with the tag, the cost table and the zero cost of ctxIdx 276.

Neighbor store::

  slice_start, slice_first_mb[17:0], slice_width_mbs[9:0], slice_mbaff, slice_chroma[1:0]
  req_valid, req_ready, req_mb_addr[17:0], req_field, req_infer
  rsp_valid, rsp_ready, rsp_left_avail, rsp_top_avail,
  rsp_left[EZ_NBR_W-1:0], rsp_top[EZ_NBR_W-1:0], rsp_field,
  rsp_left_pair_field, rsp_top_pair_field, rsp_inferred_field
  upd_valid, upd_ready, upd_mb_addr[17:0],
  upd_right[EZ_NBR_W-1:0], upd_bottom[EZ_NBR_W-1:0], upd_field

Requests come in MB order within a slice and may run one MB ahead of the
updates. The response for an MB is given once the updates of every MB below
it in the slice have been taken, so pictures one and two MBs wide need no
special handling by the user. An update carries the MB's right-column edge
(the next MB's left neighbor) and bottom-row edge (the top neighbor of the MB
below), each in the MB's own frame or field rows. ``slice_first_mb`` is the
address of the slice's first MB (2 * first_mb_in_slice in MBAFF), and
``slice_mbaff`` is held with ``slice_start``.

Outside MBAFF ``req_field`` and ``req_infer`` are ignored, the pair outputs
are zero and each MB has one request. In an MBAFF slice each line buffer
entry holds the bottom edges of both MBs of the pair above and that pair's
flag, and the left registers hold the right edges of both MBs of the left
pair and its flag. The store reads the column's entry at the pair's first
request and writes it after the bottom MB's update, whose ``upd_field``
gives the pair's flag (the top MB's is ignored, because a decoder that skips
the top MB does not know it yet). A request names its MB and the
interpretation that the requester wants: field when ``req_field`` is set, or
the pair's inferred flag when ``req_infer`` is set. An MB may have a second
request with the other interpretation before its update, and that request
reads no RAM. ``rsp_field`` is the interpretation used.
``rsp_inferred_field`` is the inferred flag of the current pair (the left
pair's flag if that pair is in the slice, else the flag of the pair above if
in the slice, else 0), and ``rsp_left_pair_field`` and ``rsp_top_pair_field``
are set when that pair is in the slice and is a field pair, which is the
ctxIdxInc of mb_field_decoding_flag.

The response edges keep the edge format, rebuilt by the neighbor locations
of ITU-T Rec. H.264 Table 6-4 for the requested interpretation, so that the
users apply the progressive rules to them.

The edge format is the same for every chroma format. Each component has four
chroma entries for the 4x4 coded_block_flag and the CAVLC TotalCoeff. 4:2:0
uses two of them on each edge, 4:2:2 uses four on the right edge and two on
the bottom, and in 4:4:4 they hold the Cb and Cr blocks as luma's are held.
``EZ_N_CBF_8X8`` carries the 8x8 coded_block_flag of each component's two
edge 8x8 blocks. The store takes the slice's ChromaArrayType (``slice_chroma``) with
``slice_start`` and, in an MBAFF slice of 4:2:2 or 4:4:4, remaps the chroma
rows as luma rows, because MbHeightC is 16 there.

* MB-level fields of ``rsp_left`` come from the MB holding luma location
  (-1, 0), and those of ``rsp_top`` from the MB holding (0, -1), as the
  standard derives mbAddrA and mbAddrB.
* Each row field of ``rsp_left`` comes from the MB and row that hold the
  first sample of that row of the current MB: luma 4x4 rows at y 0, 4, 8 and
  12 (coded_block_flag, absMvdComp, TotalCoeff), 8x8 rows at y 0 and 8
  (refIdx, and CBP luma bits 1 and 3, with bits 0 and 2 taken from the same
  MB and row as bits 1 and 3), and chroma 4x4 rows at chroma y 0 and 4.
  One MB's left rows can come from both MBs of the left pair.
* ``rsp_top`` is the bottom edge of one MB: the bottom MB of the pair above
  for a top frame MB and for a bottom field MB, the top MB of the own pair
  for a bottom frame MB, and for a top field MB the top MB of the pair above
  when that pair is a field pair, else its bottom MB.
* The vertical absMvdComp of a neighbor row is doubled (saturating at
  ``EZ_N_MVD_MAX``) when the current interpretation is frame and the
  neighbor is a field MB, and halved when the current is field and the
  neighbor frame. ``EZ_N_REF_GT0_*`` of the response carries ref_idx above 1
  (from ``EZ_N_REF_GT1_*``) when the current is frame and the neighbor field,
  else ref_idx above 0. ``EZ_N_REF_GT1_*`` of a response is zero.
* ``rsp_top_avail`` is 1 for a bottom frame MB, whose top neighbor is in its
  own pair.

Every user saturates absMvdComp at ``EZ_N_MVD_MAX`` in its updates, so that
half of a saturated neighbor still counts above 32 in the mvd ctxIdxInc.

Decoder front end to decoder: ``rbsp_valid``, ``rbsp_ready``,
``rbsp_data[31:0]`` (first bit in bit 31), ``rbsp_last``, ``rbsp_bits[5:0]``
(valid bits in the last word), starting at the first bit of slice_data()
after the cabac_alignment_one_bits. ``fe_drain`` discards the rest of the
job's input. ``fe_err_valid``, ``fe_err_code[7:0]`` report start-code,
NAL-header, alignment and bus errors.

Parser to record emitter (``ez_dec_parse`` or ``ez_cavlc_dec`` to
``ez_dec_rec``, through the decode engine)::

  beat_valid, beat_ready, beat_data[127:0], beat_kind[1:0]

A parser sends the beats of one MB that follow its header beat (intra,
inter, MVD, PCM, block and level beats, in record order) with kind 0 and
then the MB header beat with kind 1, which commits the MB. The record
emitter releases an MB only once its header beat has arrived, so a parser
that stops inside an MB leaves nothing of it at the output. The emitter keeps
MBs in a ring of 512 beats, twice the largest record, allocated by the beat.
Body beats are written as they arrive and the header goes to the MB's first
place when it comes, which commits the MB. The output reads only committed
beats, so a new MB, of this slice or the next, starts as soon as one beat is
free and the parser stalls in mid-MB only on a full ring. A dropped MB gives
its beats back by moving the write pointer back to the end of the last
committed MB. No MB exceeds half the ring, so a full ring always holds a
complete MB to send and cannot deadlock. A header beat
with bit 120 (``EZ_DEC_HOLD``) set is the skipped top MB of an MBAFF pair.
The emitter keeps it until the next header beat releases both MBs, and a
drop discards it with the bottom MB's beats. The bit is cleared before the
beat is stored.

CAVLC encoder (``ez_cavlc_enc``)::

  ej_start, ej_job[EZ_JOB_W-1:0]
  rb_valid, rb_ready, rb_data[127:0], rb_kind[2:0], rb_mb_last, rb_slice_last
  nbr_req_*, nbr_rsp_*, nbr_upd_*           (the neighbor store, see above)
  tok_valid, tok_ready, tok[EZ_TOK_W-1:0]
  done_valid, done_bits[31:0], done_cycles[31:0]

The record reader sends the record beats of a CAVLC job to the CAVLC encoder
and those of a CABAC job to the binarizer, with the same kinds and flags. The
encode path has one neighbor store, inside the binarizer, and the binarizer
connects it to the CAVLC encoder's ``nbr_*`` ports for the length of a CAVLC
job. The CAVLC encoder sends bit tokens to the packer through the same token
input as the arithmetic encoder and ends every job with one end token, with
the stop bit for a complete slice and without it after an ``EZ_RB_FAIL``
beat. ``done_valid`` pulses once per job after the end token has been taken,
with ``done_bits``, the number of slice_data() bits coded plus the stop
bit, and ``done_cycles``, the cycles from the job's first
record beat to its end token. The CAVLC encoder codes a 4x4 block that the
syntax carries but the record omits (every coefficient zero) as a coeff_token
of TotalCoeff 0.

In an MBAFF slice the CAVLC encoder takes the pair's mb_field_decoding_flag
from the top MB's record. It asks the neighbor store for that interpretation
(``req_field``) for both MBs of the pair and never for the inferred one,
because no CAVLC element depends on it, and it sends the flag in
``upd_field``. The flag is coded as u(1) before the top MB's mb_type, or
before the bottom MB's when a skip run precedes it.

CAVLC decoder (``ez_cavlc_dec``)::

  kill, start, slice_type[1:0], first_mb[17:0], pic_size[17:0], chroma,
  t8x8_mode, direct8x8, nref0[4:0], nref1[4:0], field_pic, mbaff,
  bit_phase[2:0]
  rbsp_valid, rbsp_ready, rbsp_data[31:0], rbsp_last, rbsp_bits[5:0]
  req_*, rsp_*, upd_*                        (the neighbor store, see above)
  beat_valid, beat_ready, beat_data[127:0], beat_kind[1:0]
  mb_addr[17:0], idle, slice_end, syntax_error, overrun, trunc

The decode engine starts the CAVLC decoder instead of the CABAC parser for a
job with the entropy bit set, and for that job connects the front end's RBSP
words and the decode neighbor store to it. The job parameters are held from
``start`` to the end of the job. ``first_mb`` is the address of the slice's
first MB (2 * first_mb_in_slice in MBAFF). ``bit_phase`` is header_bits modulo 8, the
position of the first slice_data() bit within its byte, which the decoder
needs to find the pcm alignment bits because the front end hands over CAVLC
words already aligned to slice_data(). ``start`` is a one-cycle pulse with the RBSP
at the first bit of slice_data(). ``slice_end`` pulses once when the slice
ends without error, after the last MB's header beat has been taken.
``syntax_error``, ``overrun`` and ``trunc`` are held from the failing MB until
``kill``, ``mb_addr`` names the MB being decoded, and ``idle`` is high when
the decoder has stopped and holds no beat. ``kill`` ends the job at once.

In an MBAFF slice the decoder reads mb_field_decoding_flag before the
neighbor request of the MB that codes it, so a coded MB has one request,
with ``req_field`` set to the pair's flag. A skipped MB asks with
``req_infer`` while the pair's flag is not known (the top MB, and the bottom
MB after a skipped top), and a skipped top MB takes ``rsp_inferred_field``
as the pair's flag until the bottom MB decides it. The header of a skipped
top MB goes out with the hold bit as soon as the bottom MB's flag is read,
or without it just ahead of a skipped bottom MB's header. While a top MB is
held, ``mb_addr`` names the top MB, so a failure in the bottom MB is
reported there. A field picture is decoded as a progressive frame.

Neighbor store updates and the context banks. The decoder's neighbor update
for an MB is taken after the last context write of that MB has reached the
decode bank and before any write of the next MB, so the bank in the cycle
after the update handshake holds the states after that MB. On the encode
side ``snap_take`` marks the same point for the encode bank.
