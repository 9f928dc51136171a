Known issues
============

Each entry is a feature not yet built, a target not yet met, a check not yet
run or a test that fails. A failing test named here is listed in
``dv/known_failures.txt``, stays in the test list and is reported as a known
failure by ``make test``, which does not fail on it. A release may carry
missed figures and checks that are only bounded, but no missing feature and
no known data corruption or hang, and none of the entries below is of those
kinds.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and figure
   * - est_bits above bit 40 not reached, and bits 45:32 not set at the top level
     - est_bits is 46 bits, and the model and the scoreboard compare all 46.
       A slice needs more than 16,777,215 bits of estimate (about 2 MB of
       slice data) to set bit 32, which would take millions of cycles, so no
       top-level test sets the upper field (completion bits 95:82), and
       ``est_swing`` stays far below that size. The rate estimator's unit
       test ``rate_wide_1`` drives about 58 million taps through its own
       port and compares all 46 bits with a sum kept in the testbench, at
       the end of two jobs whose upper fields end at 0xAA and 0x155, so
       every bit from 32 to 40 is seen set and clear. Bits 41 to 45 are set
       by no test. The specification's largest slice (2^18 MBs, about
       9.46 * 10^12) sets bit 43, and reaching it takes about 216 million
       taps, which the coverage build runs in over ten minutes.
   * - Estimate of slices under 1,024 bits outside 2%
     - The estimate prices bins from probabilities, so a slice of a few
       bins can miss by more than 2% however it is priced. After the
       terminate pricing was corrected the largest error below 1,024 bits
       in ``make test`` is 14.41% on a 9-bit slice, and 0.72% at 1,024 bits
       and above. A ``rate_query`` run under Verilator on a seed outside the
       list saw 22.14% on a 9-bit slice. Interlaced tests on seeds outside the lists
       saw 22.79% on a 9-bit slice (``il_narrow`` seed 7025). Such slices are reported, not
       failed.
   * - CAVLC encoder below one coefficient per cycle
     - The walker codes a block of n coefficients in n cycles, but MB header
       items and MB boundaries take cycles of their own. The heavy libx264
       CAVLC slices of ``cavlc_perf`` (I slices, and P slices in which most
       MBs are intra, with 99% to 100% of their blocks coded) reach 0.95
       nonzero coefficients per cycle at the lowest, counted over the same
       span as bins per cycle. No listed test measures lighter or smaller
       slices, and they fall lower: the 2-MB 4:0:0 and 12-MB libx264 I
       slices gave 0.76 to 0.85 in a ``cavlc_perf`` run on those fixtures
       outside the test lists. The CAVLC decoder takes one coeff_token, level,
       total_zeros or run_before per cycle, which is 0.54 coefficients per
       cycle on the ``cavlc_perf`` slices. On random heavy MBAFF and
       field slices at QP 12 to 22 (``il_cavlc_perf``, seed 314) the lowest
       slice gives 0.933 on encode and 0.589 on decode. Those are P slices,
       and no I slice falls below 0.974 on encode or 0.622 on decode.
   * - Bank-served decode bins take two cycles
     - A bin whose context is in no requester's window waits one cycle
       while the arithmetic decoder loads it into a slot, so that the bank
       is never read inside the bin loop, and a second bin that would need
       the bank is not paired (the first mb_type bin after mb_skip_flag in
       P and B slices). This costs 1% to 7% of the decode rate. The lowest
       slice of ``perf_dec`` and ``perf_dec_p`` falls from 1.63 to 1.59 bins
       per cycle, and the heavy I-slice fixtures from 1.81 to 1.70.
       Loading the slot a cycle earlier needs the parser to form its next
       bank request one cycle ahead.
   * - Read client rewind outside the formal proofs
     - The bounded proof of the DMA read client elaborates the client
       without its rewind, as client 0 of the design is built, and the
       bound twins of its properties do not model a rewind, so the unit run
       with them (``dma_sva_1``) turns rewinds off. The rewind of clients 1
       to 3 is checked only by simulation: ``dma_1`` to ``dma_3`` compare
       every beat read after a rewind with memory, and ``sched_1`` to
       ``sched_3`` check the scheduler's side of it.
   * - Units short of the 208 ps margin before wide nets are buffered
     - In the latest ``make synth`` run these worst endpoints are short of
       208 ps against 2,083 ps: the decode engine (-228.5 ps, the residual
       parser's state), the scheduler (-120.7 ps, the head cache's fill
       arbiter), the record reader (-38.7 ps), the binarizer (+7.1 ps, a
       residual level), the DMA (+12.4 ps, a read client's owed slot), the
       record emitter (+67.5 ps), the CAVLC encoder (+71.8 ps), the decoder's
       neighbor store (+76.2 ps), the decoder front end (+90.6 ps), the stream
       input (+110.6 ps) and the arithmetic encoder (+143.3 ps). These figures
       are taken with ideal clocks and fan-out wires before any repair, and
       they move by hundreds of picoseconds between runs of nearly the same
       RTL (the decode engine read -320.6 ps and the scheduler -7.6 ps in an
       earlier run). The layout estimate of the whole design, which buffers
       those nets, meets 1,875 ps with 3 ps to spare, on the decode engine's
       parser, and every unit meets the clock in its own layout.
   * - Whole-scheduler order proved only near reset
     - The whole-scheduler proofs (``ez_sched_ring2``, ``ez_sched_ring4``)
       are bounded at 31 steps from reset. That reaches the first job of each
       queue on both engines, but no replacement and no second completion of
       one queue. Ring order across several jobs, the replacement rules and
       single ownership after a replacement are held by the scheduler job
       checker in simulation only (``sched_job_1``, ``sched_job_2``). A
       deeper or full proof did not finish: each step past 31 takes minutes,
       and a 25-minute PDR run proved nothing, because the 16-queue state
       stays in the model (the scheduler has no queue-count parameter) and an
       encode load alone takes 12 cycles.
   * - Live start bound not proved
     - The whole-scheduler proof states the rule: a live job ready for 24
       cycles when the engine asks is handed over next, within 6 cycles,
       with memory answering within 2 cycles. No such ask lies within its 31
       steps, so only the simulation checker holds it, counting its wait in
       cycles when the engine and its command ports are free. Readiness
       counts only once the queue's head descriptor is cached, because a
       queue stays eligible while its head is fetched and head-cache fills
       can queue behind other queues' fills.
   * - Scheduler order checkers drop a queue whose ring is rewritten
     - ``ez_sched_order_chk`` and ``ez_sched_job_chk`` stop following a
       queue once its ring size is written after first use, and the order
       checker also once its completion base is, because the completion
       writer then writes owed records again. So a queue that
       a test sets up again (as the scheduler's unit test does between its
       phases) is checked only by ``ez_sched_chk`` and the testbench. The
       direction-change case of design review row 36 was missed by them for
       this reason and is now run on a queue whose rings are never resized.
       The job checker also runs only in the scheduler's unit tests, not in
       the top-level tests.
   * - Arithmetic decoder bank slots start unknown
     - The decoder's bank-served slot registers (``ez_dec_bad``) have no
       reset. Synthesis reports that after power-up their unknown value
       reaches the parser's reset request contexts for a few cycles, until
       the first slot load. No output or handshake depends on them before
       that load, and ``make gate-test`` passes from X, but no proof covers
       it.
   * - Interlaced logic proved only in three units, and only bounded
     - The neighbor store's MBAFF response order and line buffer use are
       proved bounded at 30 steps (``ez_nbr_store``), on pictures one to
       three pairs wide. The record emitter's held skipped top MB is proved
       bounded at 13 steps (``ez_dec_rec``): sent once after its bottom MB's
       header, or dropped with it. Each step past 13 takes minutes, so that
       proof reaches the first pairs of a job, and longer slices rest on its
       twin in ``dec_rec_sva_1``. The record reader's pair, flag and address
       checks and its end after a top MB are proved bounded at 16 steps
       (``ez_enc_rec``), for one job of one-beat records on pictures one to
       three MBs wide and up to four rows, which reaches the done of a slice
       of two pairs but not of a slice failing in its second pair. Its
       ref_idx check is not proved, and ``il_enc_errors`` holds it. No proof
       covers the rest of the interlaced logic, for example the binarizer's
       and the decoder's field contexts. Rows M62 to
       M73 of the planted-fault table lie on the interlaced lines, and
       simulation and the bound checkers are the other checks.
   * - Neighbor edges of an unavailable MBAFF neighbor not checked
     - The users of the neighbor store read an edge only when its neighbor
       is available, and ``nbr_mbaff_1`` and ``nbr_mbaff_2`` do not check
       the edge of an unavailable neighbor in MBAFF responses.
   * - Branches reached only before reset count as covered
     - The top-level coverage runs start every register at a random value,
       so a branch that only a value from before the first reset edge can
       take is counted as reached. The parser's default state item
       (``ez_dec_parse_step``) is one, reached about ten times in each of
       20 top-level runs and never after reset. Such points lift the line
       and branch figure by a few points in thousands.
   * - Two 4:2:2 and 4:4:4 timing tests do not prove what they arrange
     - ``hi_interleave`` releases both engines together so that their
       context inits of 1,024 contexts meet, but it does not check at the
       ports that the two inits overlapped. ``dec_ring_gap`` on seed 501
       (8-bit 4:2:0) gives the same gap with the record ring as with the
       two-slot buffer it replaced, so only its 4:2:2 and 4:4:4 seeds
       (502, 503) would fail on the old buffer.
   * - I_PCM slices at depths that ffmpeg does not decode are checked by the model alone
     - ffmpeg decodes 8, 9, 10, 12 and 14 bits with equal luma and chroma
       depths. Slice data without I_PCM does not depend on the depth, so the
       ffmpeg check wraps such slices at the lowest depth it decodes at or
       above both of their own. A slice with I_PCM at 11 or 13 bits, or with
       unequal depths, is not wrapped, and the random 4:2:2 and 4:4:4 tests
       give I_PCM only at depths that ffmpeg decodes. Such slices are checked
       against the model on both paths and in loopback only.
   * - Refused CAVLC level_prefix tested only at the refusal length
     - ``dec_rules_refused`` ends 8-bit slices in a level_prefix of 20 zeros
       with the stop bit 20 to 22 bits after its first bit, and
       ``cavlc_dec_1`` refuses one at 20 zeros. No test ends a slice inside
       the suffix of a level_prefix that is still in range (DEC_TRUNC), or
       refuses one at a depth above 8 bits.
   * - Planted fault M39 proved only to 8 steps
     - M39 changes the reset value of the CAVLC encoder's
       ``beats_done_reg``, which the MB layer loads from the header beat
       before any read. Its miter proof with ``abc pdr`` passed on release
       1.1's MB layer in about 730 s, but the layer grew for 4:2:2 and 4:4:4
       and the proof had no answer after 1,180 s of processor time, the
       limit of ``make mutants``. The row is now checked by a bounded run of
       8 steps from an all-zero state with reset and job starts free in
       every step, which covers a reset or job start followed by the first
       header beat.
