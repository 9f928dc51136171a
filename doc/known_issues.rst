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
   * - Full design 1 ps short of the synthesis margin
     - ``make synth`` builds for 1,875 ps (the clock less its 10% margin).
       On the RTL of release 1.2 its estimate of the layout misses that by
       1 ps. Runs on nearly the same RTL met it with 8 ps to spare and missed
       it by 20 ps and 104 ps, and release 1.1 missed by 115 ps. The
       2,083 ps clock is met in every run. The latest path runs in the decode
       engine's parser, from its inter slot (``type_slot_a_reg``) through
       the arithmetic decoder to ``halted_reg``. The window slots do not hold
       their rLPS rows, so the arithmetic decoder still reads rangeTabLPS
       after the parser's request multiplexer, and the bit buffer hands the
       loop a 64-bit register shifted by the registered used count rather
       than a window selected after both used counts. Holding the rows needs
       request ports through the parser. The decode engine's own layout
       meets the clock at both corners (``make pnr``, +144.3 ps of setup
       slack at WC, +136.8 ps in release 1.1).
   * - Units short of the 208 ps margin before wide nets are buffered
     - In the same ``make synth`` run these worst endpoints are short of
       208 ps against 2,083 ps: the decode engine (-320.6 ps, the residual
       parser's state), the binarizer (-144.0 ps, a residual level), the DMA
       (-83.0 ps, a read client's buffer count), the record reader
       (-48.8 ps), the record emitter (-28.4 ps), the scheduler (-7.6 ps,
       the completion writer's address), the decoder front end (+24.4 ps),
       the arithmetic encoder (+49.8 ps), the CAVLC encoder (+73.5 ps), the
       stream input (+103.9 ps), the decoder's neighbor store (+104.4 ps) and
       the context memory (+185.0 ps). These figures are taken with ideal
       clocks and fan-out wires before any repair, and they move by hundreds
       of picoseconds between runs of nearly the same RTL (the binarizer
       read +80 ps and the DMA +61 ps in the run before, with neither
       changed). The layout estimate of the whole design, which buffers those
       nets, misses 1,875 ps by 1 ps (above), and every unit but the
       scheduler meets the clock in its own layout.
   * - Scheduler misses setup at WC in its own layout
     - ``make pnr PNR_UNIT=ez_sched`` misses setup at WC by 12.6 ps on a
       path that crosses the unit from port to port: the stream head
       (``sx_head_tid``) makes a live stream-fed queue eligible, which
       replaces a batch lookahead job and takes back its header tail through
       ``rd3_rewind`` in the same cycle (``rd1_rewind``, the input's rewind,
       has +23.0 ps). Every other layout check is met and both equivalence
       steps prove. The unit's budget gives each port a third of the period
       and starts every input after the insertion delay of the unit's
       earliest register, so such a path keeps less than a third of the
       period for its logic, and its slack moves by tens of picoseconds
       between layouts of nearly the same RTL (-38.5 ps to +13.6 ps before
       this release's last scheduler changes, +0.9 ps on the RTL before
       them). On the current logic the first layout gave -28.3 ps. Looking
       the stream head's queue up in the eligible live stream-fed queues,
       rather than decoding it, gave -23.5 ps, and passing that part of the
       replacement to the engines apart, so that it enters the rewinds in
       their last gate, gave -12.6 ps, which is the RTL here. Registering
       the eligibility seen by the replacement removes the path but moves
       the cycle from which a live job can no longer replace the lookahead
       job, against the interface specification. A floorplan with the clock
       pin in the middle of the bottom edge and the die at 50% gave +28.2 ps
       and -32.5 ps on two earlier RTL versions and was not taken. The full
       design's synthesis estimate, which times the path between the real
       neighbors, meets 1,875 ps.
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
   * - A queue enabled as batch can replace a lookahead job in its first cycle
     - The replacement reads the class of the eligible queues through a
       register, one cycle late. A single CFG write that enables a queue and
       sets its batch bit while a descriptor is posted therefore lets it
       replace a batch lookahead job in the first enabled cycle, as if it were
       live. The job goes back to its ring, its input is read again at the
       next pick, and the slice gap grows, but every job completes once and
       in order. The same lag lets the packet at the head of the stream
       compete as live, or not, for one cycle after a live stream-fed queue
       is disabled or posted. Writing the class and the enable in two writes
       avoids it. The case was found by reading the scheduler and run in a
       scratch copy of its unit testbench. No listed test runs it.
   * - CI run over half an hour
     - ``.ci/run`` took 48 minutes for 480 checks on 8 cores, and 54 minutes
       for 478 checks in the run before, against 23 minutes for 450 checks
       on the same machine before those. In the latest run ``make test`` took
       48 minutes, coverage 40, planted faults 29 and proofs 19, each about
       twice as long as in the 23-minute run. The 24 test runs and four
       planted faults added between them take about 20 minutes of
       simulation, some 3 minutes of the run on 8 cores, so they do not
       explain it, and the cause was not found. The longest single run is
       ``hi_wide`` (about 10 minutes).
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
