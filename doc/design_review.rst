Design review
=============

The plan was read by reviewers who had no part in it, with only the
requirements and the plan in hand. Each row is a failing case they worked
through, its severity, the change the plan took and what covers it now. A
second reading added rows 11 to 16, and a review of the CAVLC units, the
rate estimator, the scheduling changes and the port-counted figures added
rows 17 to 26. Rows 27 to 29 come from the review of the lookahead
replacement and the width of est_bits, and rows 30 to 33 from the review of
the decode loop's rebuild and of the replacement. Row 34 is a hang that the
scheduler's unit test found under the coverage build, and row 35 one that a
seed of ``abort`` found under Verilator. Row 36 is an ordering fault that the
whole-scheduler proof's checker found in simulation. Rows 37 and 38 come from
the review of interlaced coding (MBAFF frames and field pictures), which also
worked through the skipped-pair inference, the skip flags' contexts before a
pair's flag is known, the field context offsets, mvd scaling, the ref_idx
rule for a frame MB with a field neighbor, the missing end_of_slice_flag
after top MBs, te() ranges and the Table 6-4 neighbor selection, and found
them sound. Row 39 is a handshake fault that a hunt over new seeds of the
interlaced error tests found through the binarizer's checker, and row 40 a
data fault that directed cases of every interlaced rule found. Rows 41 and
42 come from the review of 4:2:2 and 4:4:4 syntax, which also worked through
the context index ranges and decode windows of the new categories, the 8x8
coded_block_flag of 4:4:4 and the flags an 8x8-transform MB leaves on its
edges, the 4:2:2 chroma DC contexts and chroma AC neighbors with the MBAFF
remap, the CAVLC chroma DC and 4:4:4 rules, the record and PCM sizes, the
level, suffix, level code and mb_qp_delta limits, separate colour planes, the
init and gap figures and the 1024-entry multiplexers, and found them sound.
Row 43 is a completion lost at the ports when the host moved a completion
ring while a record's write response was outstanding.
"Not yet" means the covering test or run
does not exist in the repository, with the reason.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1. Two stream-fed live queues send A0, B0, A1. The lookahead picks A1
       at A0's start, then waits for tid A behind B0, and the encode path
       hangs or codes B0 under A1's header
     - High
     - A stream-fed queue is eligible only when the first beat of the next
       buffered packet names it. DRAM-fed jobs may be picked meanwhile
     - Test ``stream_interleave``
   * - 2. The descriptor of job N+1 and then its data are fetched after N
       starts, two dependent round trips. A 144-MB all-skip slice ends
       first and the gap is about 121 cycles
     - High
     - Head cache of every enabled queue's descriptor and first 1,024 header
       bits, so a pick needs no memory read
     - Gap metrics of tests ``gap``, ``perf_enc`` and ``perf_dec``
   * - 3. A queue is aborted with its packet half delivered and its producer
       keeps sending. Nothing consumes the beats and ``s_axis`` stalls for
       every queue
     - High
     - A port filter drops beats of disabled queues up to ``tlast`` and
       counts them
     - Tests ``abort``, ``cut`` and ``drop``
   * - 4. A queue with one free completion slot gets job A and lookahead job
       B. B overwrites an unread completion or stalls all completions
     - High
     - A completion slot is reserved at pick time
     - Test ``cpl_slow``
   * - 5. In a picture one MB wide the top neighbor of MB n+1 is MB n, but
       the prefetch reads the stale entry. At two MBs wide a write and a
       read meet on one address
     - High
     - The neighbor store forwards the current MB's edge and bypasses a
       write to a read of the same entry
     - Tests ``enc_dram``, ``dec_dram`` and ``loopback``, whose random
       pictures are 1 to 6 MBs wide
   * - 6. A 40-MB slice with one I_PCM MB. Sample, alignment and flush bits
       are not summed and the estimate is 16% low. The first MB is priced
       with the previous slice's states
     - High
     - Bits that are not bins count 256 each. Context init writes the
       snapshot bank
     - The scoreboard compares every CABAC encode completion's est_bits
       with the model and with the slice data written (tests ``enc_dram``
       and ``enc_inter``, whose random intra MBs are I_PCM at 5%, and
       ``perf_enc``), and ``rate_query`` checks the snapshot after each
       context init. ``init_abort`` checks that a lookahead job aborted
       after its early init leaves the snapshot as the slice before it
       left it
   * - 7. One chained two-bin decode loop with window select and state
       lookup takes about 3.0 ns against 2.083 ns
     - High
     - Each candidate context carries its rLPS values and successor states,
       registered, and the second bin is computed for both outcomes of the
       first
     - ``make synth`` meets 2,083 ps by the synthesis estimate. ``make pnr``
       has run only on an earlier RTL and does not close (see the known
       issues)
   * - 8. With regular-regular and bypass-bypass pairs only, a 4x4 block
       with seven coefficients decodes at 1.39 bins per cycle and a P block
       at 1.21
     - High
     - A regular bin pairs with a bypass bin in either order, and the window
       holds every context of the block category
     - Decode throughput metrics of tests ``perf_dec`` (I slices) and
       ``perf_dec_p`` (P slices), and of the decoder's own tests
       ``dec_pb_1`` and ``dec_pb_2``
   * - 9. libx264 sets the last bit of a slice and the pcm alignment bits
       from a constant. A strict check rejects 17 of 32 frames and re-encode
       of I_PCM is not exact
     - High
     - A CABAC slice ends at end_of_slice_flag equal to 1. The I_PCM record
       carries its alignment bits as coded
     - Tests ``dec_fixtures`` and ``reencode`` for the slice end, and
       ``dec_dram`` and ``loopback`` for I_PCM MBs with random alignment bits
   * - 10. A monochrome I_PCM MB has 256 samples, but 24 beats were planned
     - High
     - 16 PCM beats in 4:0:0 and 24 in 4:2:0
     - Tests ``enc_dram``, ``dec_dram`` and ``loopback``, with random
       chroma_format_idc and I_PCM
   * - 11. A queue is aborted while its first beats wait in the record buffer
       with no job picked. The beats block every stream-fed queue, and the
       cut packet has no end for a drain to stop at
     - High
     - Abort and disable discard the queue's buffered packets that no job is
       reading. The port filter writes an end marker when it cuts a packet
     - Tests ``abort``, ``cut`` and ``reenable_quick``
   * - 12. A queue is aborted with a descriptor in the head cache. The host
       rewrites that descriptor and enables the queue, and the stale copy
       runs
     - High
     - Disable and abort drop the head-cache entry and any refill in flight.
       Enable fetches the head again
     - Test ``reenable`` for a disable, and ``abort_cached_head`` for an
       abort, on both engines, of an idle queue and of one with a running and
       a lookahead job
   * - 13. A batch packet at the head of the stream is never picked because
       a live DRAM-fed queue always wins, and a live stream-fed queue behind
       it starves
     - High
     - While a live stream-fed queue has a descriptor posted, the head
       packet competes as live
     - Test ``stream_batch_head``
   * - 14. The slice estimate prices every bin of an MB from the state at the
       MB's start. One block with eight large levels in one context is off by
       43 bits, more than 2% of a slice below 2,100 bits
     - High
     - The slice total is priced from the state that the arithmetic encoder
       reads for each bin. The snapshot bank serves the query port only
     - The exact est_bits compare with the model on every CABAC encode
       completion, and the 2% check against the slice data written, with
       the largest error reported by ``make test``
   * - 15. A P slice with 16 references and explicit weights has a header of
       about 1,500 bits, more than the 1,024 the head cache holds
     - Medium
     - Headers up to 8,191 bits. The first 1,024 come from the head cache
       and the rest are read at the hand-over by read client 3
     - Test ``long_header`` (1,024 to 8,191 bits, compared with the model
       bit for bit)
   * - 16. A stream-fed live queue sends slices back to back while a batch
       queue is always ready. The pick at each slice start sees no live
       packet yet and gives batch every second slot
     - High
     - A live pick replaces a batch lookahead job that has not started. The
       batch descriptor stays at the head of its queue
     - The scheduler's unit tests ``sched_1`` to ``sched_3`` and the
       top-level test ``live_first``
   * - 17. Live queue 1 is enabled and empty. A batch job with 4 MB of input
       is picked as the lookahead and deferred, then its queue is aborted.
       Handed over with its abort bit, it either has its whole input read
       only to be dropped, delaying the next live job, or waits for a last
       beat that was never requested
     - High
     - A deferred job aborted before its input read goes out is completed
       ABORTED by the scheduler in pick order, with no hand-over and no
       read. Since batch lookahead jobs are no longer deferred (row 27), an
       aborted lookahead job of a DRAM-fed queue is completed so and the read
       client takes back its reads
     - The scheduler's unit test and the top-level tests
       ``sched_deferred_abort`` and ``abort_handover``
   * - 18. A deferred batch job with a 1,500-bit header is replaced by a
       live job with a 1,200-bit header. If the batch job's header tail had
       been read at pick time, the live job's NAL unit would take it
     - High
     - Read client 3 reads a header tail at the hand-over, so a replaced job
       has made no read. Since the tail is read at the pick (row 27), a
       replacement takes back the replaced job's header tail read as it
       takes back its input
     - The scheduler's unit tests ``sched_1`` to ``sched_3``, which replace
       a batch job with a 1,500-bit header by a live job with a 1,200-bit
       one, and the top-level test ``replace_long_header``, which does the
       same with the batch job's header tail in flight and returned
   * - 19. A 1-MB P slice whose only MB is skipped codes 9 bits, but a
       terminate bin of 1 priced at 1,469 plus ten flush bits gives 16.4.
       The terminate bin's own renormalization bits are counted twice, about
       9 bits too many per slice
     - High
     - A terminate bin of 1 costs 0 beside its ten flush bits, and a
       terminate bin of 0 costs 2
     - The exact est_bits compare with the model and the 2% check, with the
       largest error of slices under 1,024 bits reported by ``make test``
   * - 20. est_bits is 32 bits in 1/256 bit and saturates at 16,777,215
       bits, which a single-slice picture 8,192 by 4,320 at QP 22 can pass
     - Medium
     - est_bits is 46 bits, with bits 45:32 in completion bits 95:82 (row 29)
     - The unit tests ``rate_1`` and ``rate_2``, which drive the estimator
       past 32 bits, ``rate_wide_1``, which sets and clears every bit from 32
       to 40, and ``est_swing``
   * - 21. A CAVLC decode yields a record that CABAC cannot code: an 8x8
       transform MB with a luma CBP bit and no coefficients in that 8x8
       block, or P_8x8ref0. Re-encoding it in a CABAC job had no defined
       outcome
     - Medium
     - Both are ENC_RECORD for CABAC jobs, which the record reader already
       did, and the specification now lists them
     - Test ``cabac_cavlc_records``
   * - 22. The running job ends in the cycle in which a DESC_TAIL write makes
       a live queue eligible, with a deferred batch job as the lookahead.
       Hand-over and replacement were both possible
     - Medium
     - The hand-over wins on both engines
     - The scheduler's unit tests ``sched_1`` to ``sched_3``
   * - 23. A decode slice writes its records to memory and the next one
       streams them to ``m_axis``. The second slice's last beat can leave
       before the first slice's last W beat, so its count goes negative
     - Medium
     - The figures hold for runs whose slices use one output port, and a
       count never starts before the DESC_TAIL write that posted the job
     - Tests ``gap`` (one run to ``m_axis``, one to memory) and ``perf_*``
   * - 24. A weight is written while a replaced pick had begun a turn, or in
       the cycle of a turn's first pick. Either weight fit the text
     - Low
     - A replaced pick that began a turn keeps the turn and its weight. A
       write in the cycle of a turn's first pick applies from the next turn
     - The scheduler's unit tests ``sched_1`` to ``sched_3`` and
       ``qos_weights_enc``, ``qos_weights_dec``
   * - 25. The context compare after an I slice sees ctxIdx 11 to 59 and 276,
       whose states the standard does not fix there, left over from other
       slices
     - Low
     - The compare masks ctxIdx 276 always and 11 to 59 in I slices, and the
       rate query leaves their cost unfixed
     - The context checker of every top-level test, and ``rate_query``
   * - 26. A CAVLC skip run reaches past the last MB of the picture. Both
       DEC_SYNTAX at the run and DEC_OVERRUN after the skipped MBs fit the
       status table
     - Low
     - The records up to the last MB are output and the job ends with
       DEC_OVERRUN and err_mb equal to pic_size_in_mbs, for CAVLC and CABAC
     - Tests ``cavlc_errors`` and ``dec_pb_errors``
   * - 27. A live job replaces the batch lookahead job late in a long
       slice. The batch job's input already fills the read client's buffer,
       so the live job's reads wait for room and the gap runs past 100
       cycles
     - High
     - The read client moves its write pointer back to the running job's
       end marker, drops the replaced job's beats still in flight and
       issues the live job's reads at once. The gap bound holds for a job
       that was ready one memory round trip before the running slice's last
       bin
     - Tests ``replace_points`` (posts up to one round trip before the last
       bin and after it), ``replace_wait`` and ``gap``
   * - 28. A replaced job is skipped, because the head cache of its queue
       had already been refilled with the next descriptor when the job went
       back
     - High
     - The descriptor goes back to the head of its queue and its head-cache
       entry is loaded again from that slot, its completion slot is released
       and no weight is charged. An abort of its queue in the same cycle
       wins, and every job is flushed once
     - The scheduler's unit tests ``sched_1`` to ``sched_3`` (replacement
       before and after the refill, four in a row on a four-entry completion
       ring, and an abort in the same cycle), and the top-level tests
       ``replace_refill``, ``replace_ring``, ``replace_abort`` and
       ``replace_abort_meet``. The top-level tests cannot see at the ports
       which side of the refill a replacement fell on
   * - 29. The estimate total wraps or saturates on a large slice, and
       est_bits then reads low
     - Medium
     - est_bits is 46 bits, sized from the most bins of an MB at the highest
       bin cost times the MB count that the address field allows. It never
       wraps or saturates
     - The unit tests ``rate_1`` and ``rate_2`` (past the old 32-bit limit),
       ``rate_wide_1`` (past 2^40), ``est_swing`` and the estimate compare of
       every CABAC encode completion
   * - 30. A pair can use 14 bits, and with the buffer shift moved a cycle
       late the next cycle needs the bits after this cycle's as well as its
       own. A 16-bit window lacks up to 12 of them, and at the end of every
       slice fewer than 16 bits remain, so a buffer that offers only a full
       window hangs on the last MB
     - Medium
     - The bits a request used are dropped by a shift at the start of the
       next cycle, from a registered used count, and the loop reads a 64-bit
       buffer with a valid count that is zero-padded past the job's end. The
       window selected after both used counts is not built (see the known
       issues)
     - The decoder's unit tests ``dec_1``, ``dec_2``, ``dec_pb_1`` and
       ``dec_pb_2``, which count pairs using 14 bits or more in consecutive
       cycles, a pair followed at once by an element boundary, and slices
       ending inside a pair
   * - 31. A run of coeff_abs_level_minus1 prefix bins shares one context,
       so the next cycle needs the rLPS row of a state two transitions on. A
       table read after the bins adds about 0.6 ns to the loop
     - Medium
     - transIdxLPS is looked up for every state a bin can start from, and
       the rLPS rows of both successors of a shared context are looked up in
       parallel, so the bins only select. The window slots do not yet hold
       their rows registered
     - ``make synth`` (the decode loop's worst endpoint) and the decoder's
       unit tests ``dec_1``, ``dec_2``, ``dec_pb_1`` and ``dec_pb_2``
   * - 32. The two-bin decode loop misses the clock by the layout estimate
     - High
     - Requests come from registers in the parser, the inter unit and the
       residual parser, windows load by group, the bank is never read inside
       the loop, and synthesis builds for the clock less its margin. The
       estimate then meets 2,083 ps with 183 ps to spare, but the decode
       engine's worst endpoint before wide nets are buffered is -149 ps
     - ``make synth``, and ``perf_dec`` and ``perf_dec_p`` for the rate
       (1.59 bins per cycle at the lowest)
   * - 33. After a batch pick the host posts descriptors until the ring is
       full, so DESC_TAIL stands on the picked job's slot. A live job then
       replaces that job, DESC_HEAD moves back onto DESC_TAIL, and the full
       ring reads empty, which stalls the queue
     - High
     - Such a job is not replaced, and the live job waits for it
     - Test ``replace_full_ring`` (a full ring and one short of full, on
       both engines)
   * - 34. A DRAM-fed queue is aborted while its descriptor is loaded into
       the lookahead slot of an idle engine. The load skips the input and
       header tail reads, because an aborted lookahead job is dropped, but
       the idle engine is offered the job in the next cycle and the drop
       only happens while no offer stands. Handed over with its abort bit,
       the job waits for input and header beats that were never requested,
       and the engine takes no further job
     - High
     - A DRAM-fed job marked aborted at its load is never offered. It is
       dropped in the next cycle and completed ABORTED in pick order, on
       both engines. The scheduler's checker fails on any DRAM-fed job
       offered with its abort bit
     - The scheduler's unit test, whose abort sweep covers every cycle from
       two after the pick to past the load on both engines, and ``sched_3``
       under the coverage build. At the top level, ``abort_load`` aborts
       a queue at every cycle from 0 to 160 after the DESC_TAIL write, on
       encode with a long and a short header and on decode
   * - 35. A stream queue is aborted in the cycle that the record reader
       passes its running job's last beat. The abort won over the last
       beat, so the reader sent a fail item after the binarizer already had
       the whole slice. The binarizer finished the slice and left the item
       unread, the next job took it as its own fail, and the job after that
       had its own fail item consumed in place of its first header, so the
       encode engine stalled with that job's packet inside the design
     - High
     - A last beat that passes in the cycle of an abort ends the job as it
       would in J_WAIT, so the job completes ABORTED and no fail item is
       sent
     - Test ``abort`` seed 3024 under Verilator, and ``end_abort`` for an
       abort that lands after the last MB while the slice drains, on a
       stream-fed and a DRAM-fed job, with the next jobs checked
   * - 36. A queue is disabled while its encode job runs, set to decode and
       enabled again. The decode engine picks the queue's next job and
       completes it first, into the completion slot reserved for the
       running job, so the host reads the queue's completions out of pick
       order
     - Medium
     - A queue whose direction was changed while disabled is not eligible on
       its new engine until every job picked on the old engine has its
       completion written
     - The scheduler's unit test, whose last phase changes a queue's
       direction under a running job (``sched_1`` to ``sched_3``,
       ``sched_order_1``, ``sched_order_2``, ``sched_job_1``, ``sched_job_2``)
   * - 37. A field P slice with one active reference codes a P_L0_16x16 MB
       whose record carries mb_field_decoding_flag 0. A presence rule of
       "the flag differs from field_pic_flag" codes ref_idx_l0 (an extra
       CABAC bin, or a CAVLC te() over an empty range). The RTL decoder
       follows the same rule, so loopback passes while ffmpeg rejects the
       slice and the decoder loses sync on real field slices
     - High
     - ref_idx is present when num_ref_idx_lX_active_minus1 is above 0 or
       the MB is a field MB of an MBAFF frame, because the standard infers
       the flag equal to field_pic_flag outside MBAFF
     - Test ``il_single_ref`` (single-reference field P and B slices, CABAC
       and CAVLC, on both paths, with the ffmpeg check), and the model's
       self-check ``model_interlaced``, which decodes such slices in ffmpeg
   * - 38. An MBAFF frame 8,192 pixels wide has 512 pair columns and needs
       both bottom edges of every pair above. A line buffer of 512 one-MB
       entries addressed as 1,024 edges aliases columns 256 and up, and
       limiting MBAFF to 256 columns misses the width
     - High
     - Each line buffer has 512 entries of two MB bottom edges with the
       wider mvd and ref_idx fields and the pair flag, read once at the
       start of a pair and written once after its bottom MB
     - Tests ``nbr_mbaff_1``, ``nbr_mbaff_2`` and the neighbor store's unit
       test (widths up to 512 pairs, one picture whose pair rows alternate),
       ``il_wide`` (an 8,192-pixel MBAFF frame whose pairs alternate field
       and frame, both paths, both entropy modes), and
       ``make pnr PNR_UNIT=ez_nbr_store``
   * - 39. The record reader refuses a record while the binarizer's request
       to the neighbor store waits for its ready (at the start of an MBAFF
       slice the store is still working out the first pair's column). The
       binarizer took the fail item and dropped the request before it was
       taken, which breaks the handshake rule of every internal stream
     - Low
     - The request stays up until the store takes it. Its response is never
       read, and the next slice start clears the store
     - The binarizer checker's ``req_held`` assertion in ``il_enc_errors``
       seed 5110, which failed before the fix
   * - 40. A CABAC MBAFF P slice with one reference per list codes no
       ref_idx for a frame MB, and the encoder ignores fields that the syntax
       does not code. A frame MB whose record carries ref_idx_l0 1 there
       wrote ref_idx above 0 into its neighbor edges, so a field MB beside it,
       which codes its ref_idx, took another context than a decoder does
     - High
     - The binarizer takes a ref_idx of a list that the MB does not code as
       0 in its own contexts and in the edges it writes
     - Tests ``il_rules`` seed 314 and ``il_rules_faults`` seed 315, which
       failed before the fix
   * - 41. A 10-bit 4:2:2 slice whose second-to-last MB is a full I_16x16
       (172 beats) and whose last MB is P_Skip. The large MB drains from one
       of two fixed MB slots at one beat per cycle while the skipped MB fills
       the other, and the next slice's first MB has no slot until the large
       one has gone: about 190 cycles of gap with 10% m_axis stall, 280 for
       4:4:4 above 8 bits and about 95 already for an 8-bit 4:2:0 I_16x16.
       A gap counted only to the next slice's first bin misses the stall
     - High
     - The record emitter's MB buffer is a ring of 512 beats, twice the
       largest record, allocated by the beat. A new MB starts as soon as any
       beat is free, the output reads only complete MBs, and an aborted MB
       is dropped by moving the write pointer back. No MB exceeds half the
       ring and complete MBs always drain, so it cannot deadlock
     - Test ``dec_ring_gap`` seed 501 (8-bit 4:2:0 P slices ending in a full
       I_16x16 and a skipped MB, four queues, 10% m_axis stall), which adds
       the stall of the next slice's first MB at the record emitter's input
       to the gap from the bin probe. Seeds 502 (4:2:2) and 503 (4:4:4) wait
       for those formats to open at the top level. The bounded proof
       ``ez_dec_rec`` and its simulation twin
   * - 42. An RTL-encoded 11-bit 4:2:2 slice, or one with 8-bit luma and
       10-bit chroma, goes to the ffmpeg check, which decodes only 8, 9, 10,
       12 and 14 bits with equal luma and chroma depths, so the required
       check fails on every such slice
     - Low
     - Slice data without I_PCM does not depend on the depth, because a
       higher depth only widens the legal ranges and context init clips the
       QP. The testbench wraps each slice at the lowest depth that ffmpeg
       decodes at or above both of its own. Slices with I_PCM at a depth
       that ffmpeg does not decode are checked by the model alone
     - The ffmpeg check of ``make test``, which marks slices with I_PCM and
       fails one that would need another depth, and the model's own
       selftest, which wraps random 4:2:2 and 4:4:4 slices at every depth
       pair. I_PCM at 11 and 13 bits is in the known issues
   * - 43. A completion record of a queue is written at CPL_BASE + 32n and
       its write response is held. The host sees STATUS 0x1, disables the
       queue, moves the completion ring to a new 4-entry ring and writes
       CPL_SIZE. When the response returns, CPL_TAIL reads 1 while slot 0 of
       the new ring holds no record, and the record lies in slot n of the old
       ring. With CPL_BASE written alone, CPL_TAIL counts slot n of the ring
       at the new base, which holds no record
     - High
     - The completion writer keeps each record until it is counted. A
       CPL_BASE or CPL_SIZE write marks the queue's records already issued
       as stale, their responses are dropped, and the records are written
       again at their slots in the new ring, oldest first, before any new
       record
     - Tests ``cpl_move_owed`` seeds 701 to 706, ``ring_move_probe`` seeds
       711 to 738 and ``ring_move_held_pair``, whose completion ring cases
       failed before the fix, the scheduler's unit test (``sched_1`` to
       ``sched_3``), the bound check ``cpl_counted_at_tail`` and the proof
       ``ez_sched_cpl``
   * - 44. A completion record's write response is held while the host
       disables the queue and writes CPL_BASE_LO of a ring whose high half
       differs. When the response returns, the record is written again at
       the new low half under the old high half and counted there, before
       CPL_BASE_HI is written, so the host finds no completion in either
       ring
     - High
     - CPL_BASE_LO is held aside until the CPL_BASE_HI write, which sets the
       whole base and alone moves the owed records
     - Test ``cpl_base_halves`` seeds 771 to 782, which failed before the
       fix, the scheduler's unit test (``sched_1`` to ``sched_3``) and the
       bound check ``record_in_whole_ring``
   * - 45. A batch lookahead job is picked, and its queue is disabled,
       turned to the other direction or given a new descriptor ring, and
       enabled again. A live job then replaces it, so the other engine runs
       the encode descriptor as a decode job, or the new ring's slot runs
       and the picked job never completes
     - High
     - A disable of the queue marks its lookahead job, which is then never
       replaced, whatever the host writes before enabling the queue again
     - Test ``lookahead_disable`` seeds 791 to 802, which failed before the
       fix, the scheduler's unit test (``sched_1`` to ``sched_3``) and the
       bound checks ``enc_kept_not_replaced`` and ``dec_kept_not_replaced``
